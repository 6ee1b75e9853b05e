// Concurrent assertions of the slot table, twins of the wme_swm_slots formal job
module wme_swm_slots_sva #(
    parameter int unsigned SeqWidth = wme_pkg::SeqWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                      [wme_swm_pkg::NumRings-1:0] ring_chained_i,
    input logic                      [wme_swm_pkg::NumRings-1:0] ring_slot_free_o,
    input wme_swm_pkg::slot_id_t     [wme_swm_pkg::NumRings-1:0] ring_slot_o,
    input logic                                                  start_valid_i,
    input wme_pkg::window_id_t                                   start_ring_i,
    input wme_swm_pkg::event_count_t                             start_events_i,

    input logic                  event_valid_i,
    input wme_swm_pkg::slot_id_t event_slot_i,

    input logic                                                          release_valid_i,
    input wme_pkg::window_id_t                                           release_ring_i,
    input logic                [             SeqWidth-1:0]               release_seq_i,
    input logic                [wme_swm_pkg::NumRings-1:0][SeqWidth-1:0] filled_seq_o
);

  import wme_swm_pkg::*;

  typedef logic [SeqWidth-1:0] seq_t;

  function automatic logic seq_before(seq_t earlier, seq_t later);
    seq_t difference;
    difference = earlier - later;
    return difference[SeqWidth-1];
  endfunction

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || flush_i);

  // Shadow of the slots, kept from the ports alone
  logic [NumSlots-1:0] held_q;
  event_count_t [NumSlots-1:0] remaining_q;
  wme_pkg::window_id_t [NumSlots-1:0] owner_q;
  seq_t [NumSlots-1:0] seq_q;
  seq_t [NumRings-1:0] next_seq_q;
  seq_t [NumRings-1:0] target_q;

  slot_id_t start_slot;
  logic [NumSlots-1:0] released;

  assign start_slot = ring_slot_o[start_ring_i];

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      released[slot] = seq_before(seq_q[slot], target_q[owner_q[slot]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      next_seq_q <= '0;
      target_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
      next_seq_q <= '0;
      target_q <= '0;
    end else begin
      if (start_valid_i) begin
        held_q[start_slot] <= 1'b1;
        next_seq_q[start_ring_i] <= next_seq_q[start_ring_i] + 1'b1;
      end
      if (release_valid_i) target_q[release_ring_i] <= release_seq_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      remaining_q[start_slot] <= start_events_i;
      owner_q[start_slot] <= start_ring_i;
      seq_q[start_slot] <= next_seq_q[start_ring_i];
    end
    if (event_valid_i) remaining_q[event_slot_i] <= remaining_q[event_slot_i] - 1'b1;
  end

  // Environment. In the unit the fill sequencer, the write side and the testbench's
  // releases drive these inputs, so the formal assumptions are checked here.
  // reset_first is left out because the testbench owns the reset.
  chained_even :
  assert property (ring_chained_i[1] == 1'b0 && ring_chained_i[3] == 1'b0);
  start_free :
  assert property (start_valid_i |-> ring_slot_free_o[start_ring_i]);
  start_counted :
  assert property (start_valid_i |-> start_events_i != '0);
  event_expected :
  assert property (event_valid_i |->
      held_q[event_slot_i] && remaining_q[event_slot_i] != '0 &&
      !(start_valid_i && start_slot == event_slot_i));

  // Slot reuse
  no_refill_while_held :
  assert property (start_valid_i |-> !held_q[start_slot] || released[start_slot]);

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    filled_not_past_incomplete :
    assert property (held_q[slot] && remaining_q[slot] != '0 |-> !seq_before(
        seq_q[slot], filled_seq_o[owner_q[slot]]
    ));
  end

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_ring
    logic [RingIndexWidth-1:0] index;

    assign index = ring_chained_i[ring] ? next_seq_q[ring][3:0] : {1'b0, next_seq_q[ring][2:0]};

    release_filled :
    assert property (release_valid_i && release_ring_i == wme_pkg::window_id_t'(ring) |->
        seq_t'(release_seq_i - target_q[ring]) <= seq_t'(filled_seq_o[ring] - target_q[ring]));
    slot_by_number :
    assert property (ring_slot_o[ring] == slot_id_t'(ring * SlotsPerWindow) + slot_id_t'(index));
  end

  // Reachability
  refill_seen :
  cover property (start_valid_i && held_q[start_slot] && released[start_slot]);
  filled_moves :
  cover property (filled_seq_o[2] == seq_t'(3));

endmodule

bind wme_swm_slots wme_swm_slots_sva #(
    .SeqWidth(SeqWidth)
) u_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_i(flush_i),
    .ring_chained_i(ring_chained_i),
    .ring_slot_free_o(ring_slot_free_o),
    .ring_slot_o(ring_slot_o),
    .start_valid_i(start_valid_i),
    .start_ring_i(start_ring_i),
    .start_events_i(start_events_i),
    .event_valid_i(event_valid_i),
    .event_slot_i(event_slot_i),
    .release_valid_i(release_valid_i),
    .release_ring_i(release_ring_i),
    .release_seq_i(release_seq_i),
    .filled_seq_o(filled_seq_o)
);
