// Descriptor and search table reads of wme_ctl. A fetch reads the descriptor of one
// slot as two 64-byte bursts, tagged with the slot and half. Once both have
// returned and the descriptor passes the rules that come before the table, its
// table follows in ceil(E / 2) bursts, and only then may the next descriptor go.
// We track which bursts still owe beats. An error beat drops the descriptor, and
// the first one while the block runs is a fault that stops fetch in its own cycle.
module wme_ctl_fetch #(
    parameter int unsigned MaxWidth  = 4096,
    parameter int unsigned MaxHeight = 2304
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic clear_i,
    input logic halted_i,

    // Next descriptor
    input  logic                    room_i,
    input  wme_pkg::slot_t          slot_i,
    input  wme_ctl_pkg::ring_pos_t  index_i,
    input  wme_ctl_pkg::desc_line_t base_i,
    output logic                    start_o,

    // Slots that wait for their descriptor, and the descriptor of the slot being read
    input  logic           [wme_pkg::JobSlots-1:0] fetching_i,
    input  logic           [wme_pkg::JobSlots-1:0] loaded_i,
    output wme_pkg::slot_t                         current_slot_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the early rules read only some of the fields
    input  wme_pkg::job_t                          current_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [wme_pkg::JobSlots-1:0] hold_o,

    // Reads through rdma
    output logic                desc_req_valid_o,
    input  logic                desc_req_ready_i,
    output wme_pkg::read_req_t  desc_req_o,
    input  logic                desc_beat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // data is stored by the slot table
    input  wme_pkg::read_beat_t desc_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Beats for the slots
    output logic           store_o,
    output logic           table_store_o,
    output wme_pkg::slot_t store_slot_o,
    output logic [2:0]     store_part_o,
    output logic           error_o,
    output logic           error_table_o,
    output logic           fault_o,
    output logic           busy_o
);

  import wme_pkg::*;
  import wme_ctl_pkg::*;

  typedef enum logic [1:0] {
    FetchIdle,
    FetchDesc,
    FetchWait,
    FetchTable
  } fetch_state_e;

  fetch_state_e state_q;
  logic request_half_q;
  slot_t request_slot_q;
  desc_line_t request_line_q;
  logic [2:0] burst_q;
  logic [2:0] bursts_q;
  logic request_last;
  logic request_done;
  logic [1:0] outstanding_q[JobSlots];
  logic [MaxTableBursts-1:0] table_outstanding_q[JobSlots];
  logic [JobSlots-1:0] stuck_q;
  desc_tag_t beat_tag;
  logic beat_accept;
  logic [3:0] entries;
  logic [2:0] bursts;
  logic table_needed;

  // Table of the loaded descriptor, read only when rules 1, 2, 3 and 15 pass
  assign entries = table_entry_count(current_job_i);
  assign bursts = 3'((entries + 4'd1) >> 1);
  assign table_needed = entries != '0 && early_rules(current_job_i, MaxWidth, MaxHeight) == '0;

  // Requests. A request that rdma has not taken yet ends with its handshake instead
  // of going on once the block halts, because the link does not allow a valid to drop.
  assign start_o = room_i && !halted_i && !abort_i && !fault_o && state_q == FetchIdle;
  assign request_done = desc_req_valid_o && desc_req_ready_i;
  assign request_last = halted_i || fault_o ||
      (state_q == FetchDesc ? request_half_q : burst_q + 3'd1 == bursts_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FetchIdle;
      request_half_q <= 1'b0;
      request_slot_q <= '0;
      request_line_q <= '0;
      burst_q <= '0;
      bursts_q <= '0;
      stuck_q <= '0;
    end else if (clear_i || abort_i) begin
      state_q <= FetchIdle;
      if (clear_i) stuck_q <= '0;
    end else begin
      unique case (state_q)
        FetchIdle: begin
          if (start_o) begin
            state_q <= FetchDesc;
            request_half_q <= 1'b0;
            request_slot_q <= slot_i;
            request_line_q <= base_i + DescLineWidth'({index_i, 1'b0});
          end
        end
        FetchDesc: begin
          if (request_done) begin
            if (request_last) begin
              state_q <= (halted_i || fault_o) && !request_half_q ? FetchIdle : FetchWait;
            end else begin
              request_half_q <= 1'b1;
              request_line_q <= request_line_q + DescLineWidth'(1);
            end
          end
        end
        // A table that can no longer be read keeps its slot from being checked
        FetchWait: begin
          if (!fetching_i[request_slot_q]) begin
            state_q <= FetchIdle;
          end else if (loaded_i[request_slot_q]) begin
            if (!table_needed) begin
              state_q <= FetchIdle;
            end else if (halted_i || fault_o) begin
              state_q <= FetchIdle;
              stuck_q[request_slot_q] <= 1'b1;
            end else begin
              state_q <= FetchTable;
              burst_q <= '0;
              bursts_q <= bursts;
              request_line_q <= DescLineWidth'(current_job_i.table_addr);
            end
          end
        end
        FetchTable: begin
          if (request_done) begin
            if (request_last) begin
              state_q <= FetchIdle;
              if (burst_q + 3'd1 != bursts_q) stuck_q[request_slot_q] <= 1'b1;
            end else begin
              burst_q <= burst_q + 3'd1;
              request_line_q <= request_line_q + DescLineWidth'(1);
            end
          end
        end
        default: state_q <= FetchIdle;
      endcase
    end
  end

  assign desc_req_valid_o = (state_q == FetchDesc || state_q == FetchTable) && !abort_i;
  assign current_slot_o = request_slot_q;

  always_comb begin
    desc_req_o = '0;
    desc_req_o.addr = {request_line_q, 6'd0};
    desc_req_o.slot = request_slot_q;
    desc_req_o.tag = ReadTagWidth'(desc_tag_t'{
        table_read: state_q == FetchTable,
        slot: request_slot_q,
        part: state_q == FetchTable ? burst_q : {2'd0, request_half_q}
    });
  end

  // Beats
  assign beat_tag = desc_tag_t'(desc_beat_i.tag[$bits(desc_tag_t)-1:0]);
  assign beat_accept = desc_beat_valid_i && !abort_i && fetching_i[beat_tag.slot];
  assign store_slot_o = beat_tag.slot;
  assign store_part_o = beat_tag.part;
  assign store_o = beat_accept && !beat_tag.table_read;
  assign table_store_o = beat_accept && beat_tag.table_read;
  assign error_o = beat_accept && desc_beat_i.error;
  assign error_table_o = beat_tag.table_read;
  assign fault_o = error_o && !halted_i;

  // Bursts in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < JobSlots; slot++) begin
        outstanding_q[slot] <= '0;
        table_outstanding_q[slot] <= '0;
      end
    end else if (clear_i) begin
      for (int slot = 0; slot < JobSlots; slot++) begin
        outstanding_q[slot] <= '0;
        table_outstanding_q[slot] <= '0;
      end
    end else begin
      if (request_done && state_q == FetchDesc) begin
        outstanding_q[request_slot_q][request_half_q] <= 1'b1;
      end
      if (request_done && state_q == FetchTable) begin
        table_outstanding_q[request_slot_q][burst_q] <= 1'b1;
      end
      if (desc_beat_valid_i && !abort_i && desc_beat_i.beat == LastBeat) begin
        if (beat_tag.table_read) begin
          table_outstanding_q[beat_tag.slot][beat_tag.part] <= 1'b0;
        end else begin
          outstanding_q[beat_tag.slot][beat_tag.part[0]] <= 1'b0;
        end
      end
    end
  end

  // A slot is loaded once its descriptor and table have returned
  always_comb begin
    busy_o = state_q != FetchIdle;
    for (int slot = 0; slot < JobSlots; slot++) begin
      if (outstanding_q[slot] != '0 || table_outstanding_q[slot] != '0) busy_o = 1'b1;
      hold_o[slot] = stuck_q[slot] || table_outstanding_q[slot] != '0 ||
          (request_slot_q == slot_t'(slot) && (state_q == FetchDesc || state_q == FetchTable ||
          (state_q == FetchWait && !(loaded_i[slot] && !table_needed))));
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_req_valid_o && !desc_req_ready_i |=> abort_i ||
      (desc_req_valid_o && $stable(
      desc_req_o
  )));
  beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_o |-> outstanding_q[store_slot_o][store_part_o[0]]);
  table_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_store_o |-> table_outstanding_q[store_slot_o][store_part_o]);
  beat_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_beat_valid_i && !abort_i |->
      (beat_tag.table_read ? table_outstanding_q[beat_tag.slot][beat_tag.part] :
                             outstanding_q[beat_tag.slot][beat_tag.part[0]]));
  no_fetch_when_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(desc_req_valid_o) |-> !halted_i);
  no_request_after_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_o |=> !(state_q inside {FetchDesc, FetchTable}) || $stable(state_q));
  fetch_ends_when_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      halted_i && desc_req_valid_o && desc_req_ready_i |=> !desc_req_valid_o);
  table_bursts_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FetchTable |-> bursts_q != '0 && bursts_q <= 3'(MaxTableBursts));
  beat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_beat_valid_i |-> !$isunknown(
      desc_beat_i.tag
  ) && !$isunknown(
      desc_beat_i.beat
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
