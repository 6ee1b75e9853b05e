// Chroma copy of the window memory, a submodule of swm with a layout of its own. It
// takes the chroma part of each fill start and the chroma beats of the fill, writes
// the 40 chroma rows of the slot with the picture's edges replicated, and reports
// each slot whose chroma rows are all written, so that swm can count the slot valid
// once its luma rows are too. fme's chroma engine reads 12 pairs by 4 rows a cycle.
module wme_swm_chroma (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Chroma part of each fill start, with the write side's room
    input logic start_valid_i,
    input wme_swm_chroma_pkg::chroma_start_t start_i,
    output wme_swm_chroma_pkg::chroma_credit_t repeat_credits_o,
    output logic [wme_swm_chroma_pkg::ChromaRings-1:0][1:0] edge_ready_o,
    output logic [wme_swm_chroma_pkg::ChromaRings-1:0] pad_ready_o,

    // Chroma beats
    input logic                             beat_valid_i,
    input wme_swm_chroma_pkg::chroma_beat_t beat_i,

    // Slots whose chroma rows are all written
    output logic                             complete_valid_o,
    output wme_swm_chroma_pkg::chroma_slot_t complete_slot_o,

    // Chroma port of fme, one 12x4 region a cycle
    input  logic                    read_valid_i,
    input  wme_pkg::chroma_read_t   read_i,
    output wme_pkg::chroma_region_t read_data_o,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_swm_chroma_pkg::*;

  logic write_valid;
  chroma_write_t write;
  logic event_valid;
  logic complete;
  logic write_busy;

  logic [ChromaSlots-1:0] filling_q;
  chroma_events_t [ChromaSlots-1:0] remaining_q;
  chroma_events_t start_events;
  chroma_events_t repeat_rows;
  logic complete_valid_q;
  chroma_slot_t complete_slot_q;

  if (SwmFmeLatency != 2 || ChromaRegionRows != 4 || ChromaRegionCols != 12 ||
      ChromaRows != 40 || SlotPairs != 8) begin : gen_cfg_check
    $error("chroma window geometry is not supported");
  end

  // Events of a fill: every beat, kept or dropped, and every repeated or padded row,
  // repeated rows once per plane at 10 bits
  assign repeat_rows = chroma_events_t'(start_i.geometry.top_rows) +
      (start_i.geometry.bottom_repeat ?
       chroma_events_t'(start_i.geometry.rows) - 1'b1 -
       chroma_events_t'(start_i.geometry.last_row) : '0);
  assign start_events = (start_i.kind == ChromaFillTiles) ?
      (chroma_events_t'(start_i.tiles) << 2) + (chroma_events_t'(start_i.low_tiles) << 2) +
      (repeat_rows << start_i.geometry.depth10) : chroma_events_t'(start_i.geometry.rows);

  assign complete = event_valid && remaining_q[write.slot] == chroma_events_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= '0;
      complete_valid_q <= 1'b0;
    end else if (flush_i) begin
      filling_q <= '0;
      complete_valid_q <= 1'b0;
    end else begin
      for (int slot = 0; slot < ChromaSlots; slot++) begin
        if (start_valid_i && start_i.slot == chroma_slot_t'(slot)) filling_q[slot] <= 1'b1;
        else if (complete && write.slot == chroma_slot_t'(slot)) filling_q[slot] <= 1'b0;
      end
      complete_valid_q <= complete;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i) remaining_q[start_i.slot] <= start_events;
    if (event_valid) remaining_q[write.slot] <= remaining_q[write.slot] - 1'b1;
    if (complete) complete_slot_q <= write.slot;
  end

  assign complete_valid_o = complete_valid_q;
  assign complete_slot_o  = complete_slot_q;

  // Beats, repeated rows and padding
  wme_swm_chroma_write u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .start_valid_i(start_valid_i),
      .start_i(start_i),
      .repeat_credits_o(repeat_credits_o),
      .edge_ready_o(edge_ready_o),
      .pad_ready_o(pad_ready_o),
      .beat_valid_i(beat_valid_i),
      .beat_i(beat_i),
      .write_valid_o(write_valid),
      .write_o(write),
      .event_valid_o(event_valid),
      .complete_i(complete),
      .busy_o(write_busy)
  );

  // Storage and read port
  wme_swm_chroma_copy u_copy (
      .clk_i(clk_i),
      .write_valid_i(write_valid),
      .write_i(write),
      .read_valid_i(read_valid_i),
      .read_i(read_i),
      .read_data_o(read_data_o)
  );

  assign busy_o = write_busy || filling_q != '0 || complete_valid_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the lint counts disable iff as a synchronous reset use
  // A window starts on an odd luma row only at odd Ry, at most 23, so 40 chroma rows hold it
  start_rows_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_i |-> start_i.geometry.rows != '0 &&
      start_i.geometry.rows <= chroma_row_t'(ChromaRows));
  start_into_idle_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_i |-> !filling_q[start_i.slot]);
  start_events_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_i |-> start_events != '0);
  start_tiles_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_i && start_i.kind == ChromaFillTiles |-> start_i.tiles != '0 &&
      start_i.tiles <= chroma_tile_t'(11) && start_i.low_tiles <= chroma_low_tile_t'(4) &&
      (start_i.low_tiles == '0) == !start_i.geometry.depth10);
  start_write_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_i && event_valid |-> start_i.slot != write.slot);
  event_of_filling_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      event_valid |-> filling_q[write.slot]);
  // A beat in the cycle of a flush is dropped, so it may belong to a dropped fill
  beat_of_filling_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && !flush_i |-> filling_q[beat_i.slot] && !$isunknown(
      {beat_i.slot, beat_i.tile, beat_i.beat, beat_i.low}
  ));
  read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i |-> !$isunknown(read_i));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
