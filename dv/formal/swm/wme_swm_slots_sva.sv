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
    input logic                [wme_swm_pkg::NumRings-1:0][SeqWidth-1:0] filled_seq_o,

    // Internal state of the table, for the inductive invariants
    input logic                      [wme_swm_pkg::NumSlots-1:0][         1:0] slot_state_i,
    input wme_pkg::window_id_t       [wme_swm_pkg::NumSlots-1:0]               slot_owner_i,
    input logic                      [wme_swm_pkg::NumSlots-1:0][SeqWidth-1:0] slot_seq_i,
    input wme_swm_pkg::event_count_t [wme_swm_pkg::NumSlots-1:0]               slot_remaining_i,
    input logic                      [wme_swm_pkg::NumRings-1:0][SeqWidth-1:0] next_ptr_i,
    input logic                      [wme_swm_pkg::NumRings-1:0][SeqWidth-1:0] released_ptr_i,
    input logic                      [wme_swm_pkg::NumRings-1:0][SeqWidth-1:0] target_ptr_i
);

  import wme_swm_pkg::*;

  localparam int unsigned RingCapacity = 2 * SlotsPerWindow;

  localparam logic [1:0] StateFree = 2'd0;
  localparam logic [1:0] StateFilling = 2'd1;
  localparam logic [1:0] StateValid = 2'd2;

  typedef logic [SeqWidth-1:0] seq_t;

  function automatic logic seq_before(seq_t earlier, seq_t later);
    seq_t difference;
    difference = earlier - later;
    return difference[SeqWidth-1];
  endfunction

  function automatic slot_id_t short_slot(wme_pkg::window_id_t ring, seq_t seq);
    return {ring, seq[2:0]};
  endfunction

  function automatic slot_id_t long_slot(wme_pkg::window_id_t ring, seq_t seq);
    if (ring[0]) return {ring, seq[2:0]};
    return {ring, 3'b000} + slot_id_t'(seq[3:0]);
  endfunction

  function automatic logic slot_holds(logic [1:0] state, wme_pkg::window_id_t owner, seq_t seq,
                                      wme_pkg::window_id_t ring, seq_t number);
    return state != StateFree && owner == ring && seq == number;
  endfunction

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || flush_i);

  // Shadow of the slots, kept from the ports alone. A slot is held from its start
  // until a release of its ring names a later number.
  logic [NumSlots-1:0] held_q;
  logic [NumSlots-1:0] used_q;
  event_count_t [NumSlots-1:0] remaining_q;
  wme_pkg::window_id_t [NumSlots-1:0] owner_q;
  seq_t [NumSlots-1:0] seq_q;
  seq_t [NumRings-1:0] next_seq_q;
  seq_t [NumRings-1:0] target_q;

  slot_id_t start_slot;
  logic [NumSlots-1:0] released_now;

  assign start_slot = ring_slot_o[start_ring_i];

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      released_now[slot] = release_valid_i && owner_q[slot] == release_ring_i &&
          seq_before(seq_q[slot], release_seq_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      used_q <= '0;
      next_seq_q <= '0;
      target_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
      used_q <= '0;
      next_seq_q <= '0;
      target_q <= '0;
    end else begin
      held_q <= held_q & ~released_now;
      if (start_valid_i) begin
        held_q[start_slot] <= 1'b1;
        used_q[start_slot] <= 1'b1;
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
  assert property (start_valid_i |-> !held_q[start_slot]);

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    wme_pkg::window_id_t ring;
    seq_t number;
    logic live;
    slot_id_t near;
    slot_id_t far;
    logic near_holds;

    assign ring = slot_owner_i[slot];
    assign number = slot_seq_i[slot];
    assign live = slot_state_i[slot] != StateFree;
    assign near = short_slot(ring, number);
    assign far = long_slot(ring, number);
    assign near_holds = slot_holds(
        slot_state_i[near], slot_owner_i[near], slot_seq_i[near], ring, number
    );

    filled_not_past_incomplete :
    assert property (held_q[slot] && remaining_q[slot] != '0 |-> !seq_before(
        seq_q[slot], filled_seq_o[owner_q[slot]]
    ));

    // Inductive invariants of the formal job
    slot_state_known :
    assert property (slot_state_i[slot] != 2'd3 &&
        (slot_state_i[slot] != StateFilling || slot_remaining_i[slot] != '0) &&
        (slot_state_i[slot] != StateValid || slot_remaining_i[slot] == '0));
    slot_matches_shadow :
    assert property (live |-> ring == owner_q[slot] && number == seq_q[slot] &&
        slot_remaining_i[slot] == remaining_q[slot]);
    held_slot_live :
    assert property (held_q[slot] |-> live);
    live_slot_held :
    assert property (live && seq_t'(number - target_ptr_i[ring]) <
        seq_t'(next_ptr_i[ring] - target_ptr_i[ring]) |-> held_q[slot]);
    held_slot_not_released :
    assert property (held_q[slot] |-> seq_t'(number - released_ptr_i[ring]) >=
        seq_t'(target_ptr_i[ring] - released_ptr_i[ring]));
    live_slot_in_window :
    assert property (live |-> seq_t'(number - released_ptr_i[ring]) <
        seq_t'(next_ptr_i[ring] - released_ptr_i[ring]));
    live_slot_placed :
    assert property (live |-> slot_id_t'(slot) == near || slot_id_t'(slot) == far);
    live_slot_once :
    assert property (live && slot_id_t'(slot) != near |-> !near_holds);
    filled_slots_complete :
    assert property (live && seq_t'(number - released_ptr_i[ring]) <
        seq_t'(filled_seq_o[ring] - released_ptr_i[ring]) |-> slot_state_i[slot] == StateValid);
  end

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_ring
    localparam wme_pkg::window_id_t Ring = wme_pkg::window_id_t'(ring);

    logic [RingIndexWidth-1:0] index;
    seq_t to_target;
    seq_t to_filled;
    seq_t to_next;

    assign index = ring_chained_i[ring] ? next_seq_q[ring][3:0] : {1'b0, next_seq_q[ring][2:0]};
    assign to_target = target_ptr_i[ring] - released_ptr_i[ring];
    assign to_filled = filled_seq_o[ring] - released_ptr_i[ring];
    assign to_next = next_ptr_i[ring] - released_ptr_i[ring];

    release_filled :
    assert property (release_valid_i && release_ring_i == Ring |->
        seq_t'(release_seq_i - target_q[ring]) <= seq_t'(filled_seq_o[ring] - target_q[ring]));
    slot_by_number :
    assert property (ring_slot_o[ring] == slot_id_t'(ring * SlotsPerWindow) + slot_id_t'(index));

    // Inductive invariants of the formal job
    pointers_in_order :
    assert property (to_target <= to_filled && to_filled <= to_next &&
        to_next <= seq_t'(RingCapacity));
    pointers_match_shadow :
    assert property (next_ptr_i[ring] == next_seq_q[ring] && target_ptr_i[ring] == target_q[ring]);

    for (genvar offset = 0; offset < RingCapacity; offset++) begin : gen_offset
      seq_t number;
      slot_id_t near;
      slot_id_t far;
      logic placed;

      assign number = released_ptr_i[ring] + seq_t'(offset);
      assign near = short_slot(Ring, number);
      assign far = long_slot(Ring, number);
      assign placed = slot_holds(
          slot_state_i[near], slot_owner_i[near], slot_seq_i[near], Ring, number
      ) || slot_holds(
          slot_state_i[far], slot_owner_i[far], slot_seq_i[far], Ring, number
      );

      fills_in_place :
      assert property (seq_t'(offset) < to_next |-> placed);
    end
  end

  // Reachability
  refill_seen :
  cover property (start_valid_i && used_q[start_slot] && !held_q[start_slot]);
  filled_moves :
  cover property (filled_seq_o[2] == seq_t'(3));
  alternate_sets_seen :
  cover property (start_valid_i && start_ring_i == 2'd2 && ring_chained_i[2] &&
      held_q[RingCapacity-1:0] != '0);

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
    .filled_seq_o(filled_seq_o),
    .slot_state_i(state_q),
    .slot_owner_i(owner_q),
    .slot_seq_i(seq_q),
    .slot_remaining_i(remaining_q),
    .next_ptr_i(next_seq_q),
    .released_ptr_i(released_q),
    .target_ptr_i(release_target_q)
);
