// Search-window memory. Window commands from sched are turned into tile reads and
// replicated rows that fill the slots of four windows, kept in an IME copy and an
// FME copy that are read through their own ports every cycle. Slots are handed out
// per ring by sequence number and come back when fme releases them.
module wme_swm #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Stripe window commands from sched
    input  logic                 window_cmd_valid_i,
    output logic                 window_cmd_ready_o,
    input  wme_pkg::window_cmd_t window_cmd_i,

    // Tile reads through rdma
    output logic                fill_req_valid_o,
    input  logic                fill_req_ready_i,
    output wme_pkg::read_req_t  fill_req_o,
    input  logic                fill_beat_valid_i,
    input  wme_pkg::read_beat_t fill_beat_i,

    // Slot bookkeeping, per ring (first window of a chained pair)
    output wme_pkg::seq_t       [wme_pkg::NumWindows-1:0] filled_seq_o,
    input  logic                                          release_valid_i,
    input  wme_pkg::window_id_t                           release_window_i,
    input  wme_pkg::seq_t                                 release_seq_i,

    // IME port, one 19x16 region a cycle
    input  logic                  ime_read_valid_i,
    input  wme_pkg::window_read_t ime_read_i,
    output wme_pkg::ime_region_t  ime_read_data_o,

    // FME port, one 24x4 region a cycle
    input  logic                  fme_read_valid_i,
    input  wme_pkg::window_read_t fme_read_i,
    output wme_pkg::fme_region_t  fme_read_data_o,

    input  logic abort_i,
    output logic idle_o
);

  import wme_pkg::*;
  import wme_swm_pkg::*;

  localparam int unsigned CommandDepth = 2;

  logic cmd_push_ready;
  logic cmd_valid;
  logic cmd_ready;
  window_cmd_t cmd;
  logic [$clog2(CommandDepth+1)-1:0] cmd_count;

  logic [NumRings-1:0] ring_chained;
  logic [NumRings-1:0] ring_slot_free;
  slot_id_t [NumRings-1:0] ring_slot;
  ring_position_t [NumRings-1:0] ring_index;
  logic start_valid;
  fill_start_t start;

  credit_t repeat_credits;
  logic [NumRings-1:0][1:0] edge_ready;
  logic [NumRings-1:0] pad_ready;

  logic write_valid;
  row_write_t write;
  logic event_valid;
  logic complete;

  /* verilator lint_off UNUSEDSIGNAL */  // only the ahead flag is read here
  tile_tag_t beat_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ahead_return;

  logic fill_busy;
  logic write_busy;
  logic filling;

  // The slot and row layout and the read latency are fixed by the banking of the copies
  if (Cfg.WindowRows != WindowRows || Cfg.WindowSlots != SlotsPerWindow ||
      SwmImeLatency != 2 || SwmFmeLatency != 2) begin : gen_cfg_check
    $error("window geometry of the configuration is not supported");
  end

  if ($bits(tile_tag_t) != ReadTagWidth) begin : gen_tag_check
    $error("tile tag does not fill the read tag");
  end

  // Command queue
  wme_fifo #(
      .data_t(window_cmd_t),
      .Depth (CommandDepth)
  ) u_cmd_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(window_cmd_valid_i && !abort_i),
      .push_ready_o(cmd_push_ready),
      .push_data_i(window_cmd_i),
      .pop_valid_o(cmd_valid),
      .pop_ready_i(cmd_ready),
      .pop_data_o(cmd),
      .count_o(cmd_count)
  );

  assign window_cmd_ready_o = cmd_push_ready && !abort_i;

  // Last beats of ahead reads
  assign beat_tag = tile_tag_t'(fill_beat_i.tag);
  assign ahead_return = fill_beat_valid_i && !abort_i && fill_beat_i.beat == 2'd3 &&
      beat_tag.ahead;

  // Fill sequencing and tile reads
  wme_swm_fill #(
      .AheadBursts(Cfg.ReadBursts / 2)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i(cmd),
      .ring_chained_o(ring_chained),
      .ring_slot_free_i(ring_slot_free),
      .ring_slot_i(ring_slot),
      .ring_index_i(ring_index),
      .start_valid_o(start_valid),
      .start_o(start),
      .repeat_credits_i(repeat_credits),
      .edge_ready_i(edge_ready),
      .pad_ready_i(pad_ready),
      .fill_req_valid_o(fill_req_valid_o),
      .fill_req_ready_i(fill_req_ready_i),
      .fill_req_o(fill_req_o),
      .ahead_return_i(ahead_return),
      .busy_o(fill_busy)
  );

  // Slot table
  wme_swm_slots u_slots (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .ring_chained_i(ring_chained),
      .ring_slot_free_o(ring_slot_free),
      .ring_slot_o(ring_slot),
      .ring_index_o(ring_index),
      .start_valid_i(start_valid),
      .start_ring_i(start.ring),
      .start_events_i(start.events),
      .event_valid_i(event_valid),
      .event_slot_i(write.slot),
      .complete_o(complete),
      .release_valid_i(release_valid_i && !abort_i),
      .release_ring_i(release_window_i),
      .release_seq_i(release_seq_i),
      .filled_seq_o(filled_seq_o),
      .filling_o(filling)
  );

  // Beats, repeated rows and padding
  wme_swm_write u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .start_valid_i(start_valid),
      .start_i(start),
      .repeat_credits_o(repeat_credits),
      .edge_ready_o(edge_ready),
      .pad_ready_o(pad_ready),
      .beat_valid_i(fill_beat_valid_i),
      .beat_i(fill_beat_i),
      .write_valid_o(write_valid),
      .write_o(write),
      .event_valid_o(event_valid),
      .complete_i(complete),
      .busy_o(write_busy)
  );

  // IME and FME copies
  wme_swm_copy #(
      .RowBanks  (16),
      .RegionRows(ImeRegionRows),
      .RegionCols(ImeRegionCols)
  ) u_ime_copy (
      .clk_i(clk_i),
      .write_valid_i(write_valid),
      .write_i(write),
      .read_valid_i(ime_read_valid_i),
      .read_i(ime_read_i),
      .read_data_o(ime_read_data_o)
  );

  wme_swm_copy #(
      .RowBanks  (4),
      .RegionRows(FmeRegionRows),
      .RegionCols(FmeRegionCols)
  ) u_fme_copy (
      .clk_i(clk_i),
      .write_valid_i(write_valid),
      .write_i(write),
      .read_valid_i(fme_read_valid_i),
      .read_i(fme_read_i),
      .read_data_o(fme_read_data_o)
  );

  assign idle_o = cmd_count == '0 && !fill_busy && !write_busy && !filling;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the lint counts disable iff as a synchronous reset use
  command_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_cmd_valid_i && !window_cmd_ready_o && !abort_i |=>
      abort_i || (window_cmd_valid_i && $stable(
      window_cmd_i
  )));
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_req_valid_o && !fill_req_ready_i && !abort_i |=>
      abort_i || (fill_req_valid_o && $stable(
      fill_req_o
  )));
  quiet_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i |-> !window_cmd_ready_o && !fill_req_valid_o);
  release_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_i |-> !$isunknown(
      {release_window_i, release_seq_i}
  ));
  beat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_beat_valid_i && !abort_i |-> !$isunknown(
      fill_beat_i.tag
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
