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

  // Shadow of the slots
  logic started_q = 1'b0;
  logic [NumSlots-1:0] held_q;
  logic [NumSlots-1:0][1:0] remaining_q;
  wme_pkg::window_id_t [NumSlots-1:0] owner_q;
  seq_t [NumSlots-1:0] seq_q;
  seq_t [NumRings-1:0] next_seq_q;
  seq_t [NumRings-1:0] target_q;

  slot_id_t start_slot;
  logic [NumSlots-1:0] released;
  logic [NumSlots-1:0] refill_held;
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
      released[slot] = seq_before(seq_q[slot], target_q[owner_q[slot]]);
      refill_held[slot] = start_valid_i && start_slot == slot_id_t'(slot) && held_q[slot] &&
          !released[slot];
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
      next_seq_q <= '0;
      target_q <= '0;
    end else begin
      if (start_valid_i) begin
        held_q[start_slot] <= 1'b1;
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
  assert property (@(posedge clk_i) !rst_ni || flush_i || refill_held == '0);
  // The filled pointer of a ring never passes a fill that still waits for events
  filled_not_past_incomplete :
  assert property (@(posedge clk_i) !rst_ni || flush_i || filled_passes == '0);
  // Reachability: a released slot is filled again, a filled pointer moves
  refill_seen :
  cover property (@(posedge clk_i) rst_ni && start_valid_i && held_q[start_slot] &&
      released[start_slot]);
  filled_moves :
  cover property (@(posedge clk_i) rst_ni && filled_seq[2] == seq_t'(3));

  // Fill k of a ring lands in slot k mod capacity
  slot_by_number :
  assert property (@(posedge clk_i) !rst_ni || flush_i || slot_mismatch == '0);

endmodule
