// Formal harness of the slot table: a shadow of every slot, kept from the ports
// alone, against which reuse and the filled pointers are checked
module wme_swm_slots_formal (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic [wme_swm_pkg::NumRings-1:0] ring_chained_i,
    input logic start_valid_i,
    input wme_pkg::window_id_t start_ring_i,
    input logic [1:0] start_events_i,
    input logic event_valid_i,
    input wme_swm_pkg::slot_id_t event_slot_i,
    input logic release_valid_i,
    input wme_pkg::window_id_t release_ring_i,
    input logic [5:0] release_seq_i
);

  import wme_swm_pkg::*;

  // Sequence numbers are cut to six bits, still four times the largest ring
  localparam int unsigned SeqWidth = 6;
  localparam int unsigned RingCapacity = 2 * SlotsPerWindow;

  localparam logic [1:0] StateFree = 2'd0;
  localparam logic [1:0] StateFilling = 2'd1;
  localparam logic [1:0] StateValid = 2'd2;

  typedef logic [SeqWidth-1:0] seq_t;

  logic [NumRings-1:0] ring_slot_free;
  slot_id_t [NumRings-1:0] ring_slot;
  ring_position_t [NumRings-1:0] ring_index;
  logic complete;
  seq_t [NumRings-1:0] filled_seq;
  logic filling;

  wme_swm_slots #(
      .SeqWidth(SeqWidth)
  ) u_slots (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .ring_chained_i(ring_chained_i),
      .ring_slot_free_o(ring_slot_free),
      .ring_slot_o(ring_slot),
      .ring_index_o(ring_index),
      .start_valid_i(start_valid_i),
      .start_ring_i(start_ring_i),
      .start_events_i(event_count_t'(start_events_i)),
      .event_valid_i(event_valid_i),
      .event_slot_i(event_slot_i),
      .complete_o(complete),
      .release_valid_i(release_valid_i),
      .release_ring_i(release_ring_i),
      .release_seq_i(release_seq_i),
      .filled_seq_o(filled_seq),
      .filling_o(filling)
  );

  // Shadow of the slots. A slot is held from its start until a release of its ring
  // names a later number; used marks every slot started since the flush.
  logic started_q = 1'b0;
  logic [NumSlots-1:0] held_q;
  logic [NumSlots-1:0] used_q;
  logic [NumSlots-1:0][1:0] remaining_q;
  wme_pkg::window_id_t [NumSlots-1:0] owner_q;
  seq_t [NumSlots-1:0] seq_q;
  seq_t [NumRings-1:0] next_seq_q;
  seq_t [NumRings-1:0] target_q;

  slot_id_t start_slot;
  logic [NumSlots-1:0] released_now;
  logic [NumSlots-1:0] filled_passes;
  logic [NumRings-1:0] slot_mismatch;
  logic [NumRings-1:0] release_ahead;

  function automatic logic seq_before(seq_t earlier, seq_t later);
    seq_t difference;
    difference = earlier - later;
    return difference[SeqWidth-1];
  endfunction

  assign start_slot = ring_slot[start_ring_i];

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      released_now[slot] = release_valid_i && owner_q[slot] == release_ring_i &&
          seq_before(seq_q[slot], seq_t'(release_seq_i));
      filled_passes[slot] = held_q[slot] && remaining_q[slot] != '0 &&
          seq_before(seq_q[slot], filled_seq[owner_q[slot]]);
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      logic [3:0] index;
      index = ring_chained_i[ring] ? next_seq_q[ring][3:0] : {1'b0, next_seq_q[ring][2:0]};
      slot_mismatch[ring] = ring_slot[ring] != slot_id_t'(ring * SlotsPerWindow) + slot_id_t'(index);
      release_ahead[ring] = release_valid_i && release_ring_i == wme_pkg::window_id_t'(ring) &&
          seq_t'(release_seq_i - target_q[ring]) > seq_t'(filled_seq[ring] - target_q[ring]);
    end
  end

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni || flush_i) begin
      held_q <= '0;
      used_q <= '0;
      next_seq_q <= '0;
      target_q <= '0;
    end else begin
      held_q <= held_q & ~released_now;
      if (start_valid_i) begin
        held_q[start_slot] <= 1'b1;
        used_q[start_slot] <= 1'b1;
        remaining_q[start_slot] <= start_events_i;
        owner_q[start_slot] <= start_ring_i;
        seq_q[start_slot] <= next_seq_q[start_ring_i];
        next_seq_q[start_ring_i] <= next_seq_q[start_ring_i] + 1'b1;
      end
      if (event_valid_i) remaining_q[event_slot_i] <= remaining_q[event_slot_i] - 1'b1;
      if (release_valid_i) target_q[release_ring_i] <= release_seq_i;
    end
  end

  // Environment: reset first, starts only into a slot the table calls free, events
  // only for fills still waiting for them, releases only of filled fills
  reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  chained_even :
  assume property (@(posedge clk_i) ring_chained_i[1] == 1'b0 && ring_chained_i[3] == 1'b0);
  start_free :
  assume property (@(posedge clk_i) !start_valid_i || ring_slot_free[start_ring_i]);
  start_counted :
  assume property (@(posedge clk_i) !start_valid_i || start_events_i != '0);
  event_expected :
  assume property (@(posedge clk_i)
      !event_valid_i || (held_q[event_slot_i] && remaining_q[event_slot_i] != '0 &&
      !(start_valid_i && start_slot == event_slot_i)));
  release_filled :
  assume property (@(posedge clk_i) release_ahead == '0);

  // A slot is refilled only after its fill was released
  no_refill_while_held :
  assert property (@(posedge clk_i) !rst_ni || flush_i || !(start_valid_i && held_q[start_slot]));
  // The filled pointer of a ring never passes a fill that still waits for events. We
  // state it once per bank of eight slots, so the bounded tasks can check the banks
  // apart. The four banks alone take less than half the solver time of all 32 slots.
  for (genvar bank = 0; bank < NumRings; bank++) begin : gen_bank
    filled_not_past_incomplete :
    assert property (@(posedge clk_i) !rst_ni || flush_i ||
        filled_passes[bank*SlotsPerWindow+:SlotsPerWindow] == '0);
  end
  // Reachability: a released slot is filled again, a filled pointer moves
  refill_seen :
  cover property (@(posedge clk_i) rst_ni && start_valid_i && used_q[start_slot] &&
      !held_q[start_slot]);
  filled_moves :
  cover property (@(posedge clk_i) rst_ni && filled_seq[2] == seq_t'(3));
  // Alternating window sets: a chained fill of ring 2 starts while ring 0's pair holds one
  alternate_sets_seen :
  cover property (@(posedge clk_i) rst_ni && start_valid_i && start_ring_i == 2'd2 &&
      ring_chained_i[2] && held_q[RingCapacity-1:0] != '0);

  // Fill k of a ring lands in slot k mod capacity
  slot_by_number :
  assert property (@(posedge clk_i) !rst_ni || flush_i || slot_mismatch == '0);

`ifdef SLOT_INVARIANTS
  // Inductive invariants, compiled in the prove task only because they slow the
  // bounded check down. They tie the table's state to the shadow, so the checks
  // above hold without a bound. Fill s of ring r lives in the slot of r and s mod 8
  // or of r and s mod 16, every fill between the released and the next number is
  // in one of them, and those before the filled pointer are complete.
  logic [NumSlots-1:0][1:0] slot_state;
  wme_pkg::window_id_t [NumSlots-1:0] slot_owner;
  seq_t [NumSlots-1:0] slot_seq;
  event_count_t [NumSlots-1:0] slot_remaining;
  seq_t [NumRings-1:0] next_ptr;
  seq_t [NumRings-1:0] filled_ptr;
  seq_t [NumRings-1:0] released_ptr;
  seq_t [NumRings-1:0] target_ptr;

  assign slot_state = u_slots.state_q;
  assign slot_owner = u_slots.owner_q;
  assign slot_seq = u_slots.seq_q;
  assign slot_remaining = u_slots.remaining_q;
  assign next_ptr = u_slots.next_seq_q;
  assign filled_ptr = u_slots.filled_q;
  assign released_ptr = u_slots.released_q;
  assign target_ptr = u_slots.release_target_q;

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

  logic [NumRings-1:0] pointers_apart;
  logic [NumRings-1:0] pointers_shadowed;
  logic [NumRings-1:0][RingCapacity-1:0] fill_missing;
  logic [NumSlots-1:0] slot_unknown;
  logic [NumSlots-1:0] slot_unshadowed;
  logic [NumSlots-1:0] held_not_live;
  logic [NumSlots-1:0] live_not_held;
  logic [NumSlots-1:0] held_behind;
  logic [NumSlots-1:0] live_outside;
  logic [NumSlots-1:0] live_misplaced;
  logic [NumSlots-1:0] live_twice;
  logic [NumSlots-1:0] passed_incomplete;

  always_comb begin
    for (int ring = 0; ring < NumRings; ring++) begin
      seq_t to_target;
      seq_t to_filled;
      seq_t to_next;
      to_target = target_ptr[ring] - released_ptr[ring];
      to_filled = filled_ptr[ring] - released_ptr[ring];
      to_next = next_ptr[ring] - released_ptr[ring];
      pointers_apart[ring] = !(to_target <= to_filled && to_filled <= to_next &&
          to_next <= seq_t'(RingCapacity));
      pointers_shadowed[ring] = next_ptr[ring] != next_seq_q[ring] ||
          target_ptr[ring] != target_q[ring];
      for (int offset = 0; offset < RingCapacity; offset++) begin
        seq_t number;
        slot_id_t near;
        slot_id_t far;
        number = released_ptr[ring] + seq_t'(offset);
        near = short_slot(wme_pkg::window_id_t'(ring), number);
        far = long_slot(wme_pkg::window_id_t'(ring), number);
        fill_missing[ring][offset] = seq_t'(offset) < to_next &&
            !slot_holds(slot_state[near], slot_owner[near], slot_seq[near],
                        wme_pkg::window_id_t'(ring), number) && !slot_holds(
            slot_state[far], slot_owner[far], slot_seq[far], wme_pkg::window_id_t'(ring), number);
      end
    end

    for (int slot = 0; slot < NumSlots; slot++) begin
      logic live;
      wme_pkg::window_id_t ring;
      seq_t number;
      slot_id_t near;
      live = slot_state[slot] != StateFree;
      ring = slot_owner[slot];
      number = slot_seq[slot];
      near = short_slot(ring, number);
      slot_unknown[slot] = slot_state[slot] == 2'd3 ||
          (slot_state[slot] == StateFilling && slot_remaining[slot] == '0) ||
          (slot_state[slot] == StateValid && slot_remaining[slot] != '0);
      slot_unshadowed[slot] = live && (ring != owner_q[slot] || number != seq_q[slot] ||
          slot_remaining[slot] != event_count_t'(remaining_q[slot]));
      held_not_live[slot] = held_q[slot] && !live;
      live_not_held[slot] = live && !held_q[slot] &&
          seq_t'(number - target_ptr[ring]) < seq_t'(next_ptr[ring] - target_ptr[ring]);
      held_behind[slot] = held_q[slot] &&
          seq_t'(number - released_ptr[ring]) < seq_t'(target_ptr[ring] - released_ptr[ring]);
      live_outside[slot] = live &&
          !(seq_t'(number - released_ptr[ring]) < seq_t'(next_ptr[ring] - released_ptr[ring]));
      live_misplaced[slot] = live && slot_id_t'(slot) != near &&
          slot_id_t'(slot) != long_slot(ring, number);
      live_twice[slot] = live && slot_id_t'(slot) != near &&
          slot_holds(slot_state[near], slot_owner[near], slot_seq[near], ring, number);
      passed_incomplete[slot] = live && slot_state[slot] != StateValid &&
          seq_t'(number - released_ptr[ring]) < seq_t'(filled_ptr[ring] - released_ptr[ring]);
    end
  end

  pointers_in_order :
  assert property (@(posedge clk_i) !rst_ni || flush_i || pointers_apart == '0);
  pointers_match_shadow :
  assert property (@(posedge clk_i) !rst_ni || flush_i || pointers_shadowed == '0);
  fills_in_place :
  assert property (@(posedge clk_i) !rst_ni || flush_i || fill_missing == '0);
  slot_state_known :
  assert property (@(posedge clk_i) !rst_ni || flush_i || slot_unknown == '0);
  slot_matches_shadow :
  assert property (@(posedge clk_i) !rst_ni || flush_i || slot_unshadowed == '0);
  held_slot_live :
  assert property (@(posedge clk_i) !rst_ni || flush_i || held_not_live == '0);
  live_slot_held :
  assert property (@(posedge clk_i) !rst_ni || flush_i || live_not_held == '0);
  held_slot_not_released :
  assert property (@(posedge clk_i) !rst_ni || flush_i || held_behind == '0);
  live_slot_in_window :
  assert property (@(posedge clk_i) !rst_ni || flush_i || live_outside == '0);
  live_slot_placed :
  assert property (@(posedge clk_i) !rst_ni || flush_i || live_misplaced == '0);
  live_slot_once :
  assert property (@(posedge clk_i) !rst_ni || flush_i || live_twice == '0);
  filled_slots_complete :
  assert property (@(posedge clk_i) !rst_ni || flush_i || passed_incomplete == '0);
`endif

endmodule
