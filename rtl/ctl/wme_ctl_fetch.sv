// Descriptor reads of wme_ctl. A fetch reads the descriptor of one slot as two
// 64-byte bursts, tagged with the slot and half, and we track which bursts still owe
// beats. An error beat drops the descriptor, and the first one while the block runs
// is a fault that stops fetch in its own cycle.
module wme_ctl_fetch (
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

    // Slots that wait for their descriptor
    input logic [wme_pkg::JobSlots-1:0] fetching_i,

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
    output wme_pkg::slot_t store_slot_o,
    output logic           store_half_o,
    output logic           error_o,
    output logic           fault_o,
    output logic           busy_o
);

  import wme_pkg::*;
  import wme_ctl_pkg::*;

  logic request_valid_q;
  logic request_half_q;
  slot_t request_slot_q;
  desc_line_t request_line_q;
  logic request_last;
  logic [1:0] outstanding_q[JobSlots];
  desc_tag_t beat_tag;
  logic beat_accept;

  // Requests. A request that rdma has not taken yet ends with its handshake instead
  // of going on to its second half once the block halts, because the link does not
  // allow a valid to drop.
  assign start_o = room_i && !halted_i && !abort_i && !fault_o && !request_valid_q;
  assign request_last = request_half_q || halted_i || fault_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      request_half_q  <= 1'b0;
      request_slot_q  <= '0;
      request_line_q  <= '0;
    end else if (clear_i || abort_i) begin
      request_valid_q <= 1'b0;
    end else if (start_o) begin
      request_valid_q <= 1'b1;
      request_half_q  <= 1'b0;
      request_slot_q  <= slot_i;
      request_line_q  <= base_i + DescLineWidth'({index_i, 1'b0});
    end else if (request_valid_q && desc_req_ready_i) begin
      if (request_last) begin
        request_valid_q <= 1'b0;
      end else begin
        request_half_q <= 1'b1;
        request_line_q <= request_line_q + DescLineWidth'(1);
      end
    end
  end

  assign desc_req_valid_o = request_valid_q && !abort_i;

  always_comb begin
    desc_req_o = '0;
    desc_req_o.addr = {request_line_q, 6'd0};
    desc_req_o.slot = request_slot_q;
    desc_req_o.tag = ReadTagWidth'(desc_tag_t'{slot: request_slot_q, half: request_half_q});
  end

  // Beats
  assign beat_tag = desc_tag_t'(desc_beat_i.tag[$bits(desc_tag_t)-1:0]);
  assign beat_accept = desc_beat_valid_i && !abort_i;
  assign store_slot_o = beat_tag.slot;
  assign store_half_o = beat_tag.half;
  assign store_o = beat_accept && fetching_i[beat_tag.slot];
  assign error_o = store_o && desc_beat_i.error;
  assign fault_o = error_o && !halted_i;

  // Bursts in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < JobSlots; slot++) outstanding_q[slot] <= '0;
    end else if (clear_i) begin
      for (int slot = 0; slot < JobSlots; slot++) outstanding_q[slot] <= '0;
    end else begin
      if (desc_req_valid_o && desc_req_ready_i) begin
        outstanding_q[request_slot_q][request_half_q] <= 1'b1;
      end
      if (beat_accept && desc_beat_i.beat == LastBeat) begin
        outstanding_q[beat_tag.slot][beat_tag.half] <= 1'b0;
      end
    end
  end

  always_comb begin
    busy_o = request_valid_q;
    for (int slot = 0; slot < JobSlots; slot++) begin
      if (outstanding_q[slot] != '0) busy_o = 1'b1;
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
      store_o |-> outstanding_q[store_slot_o][store_half_o]);
  beat_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_accept |-> outstanding_q[beat_tag.slot][beat_tag.half]);
  no_fetch_when_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(desc_req_valid_o) |-> !halted_i);
  fetch_ends_when_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      halted_i && desc_req_valid_o && desc_req_ready_i |=> !desc_req_valid_o);
  beat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_beat_valid_i |-> !$isunknown(
      desc_beat_i.tag
  ) && !$isunknown(
      desc_beat_i.beat
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
