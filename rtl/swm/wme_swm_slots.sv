// Slot table of the window memory. Every physical slot carries its state, owner ring,
// sequence number and the events still to come, which are row writes and tile beats,
// so a slot is not reused while beats of its last fill are on the way. The filled and
// released pointers of each ring walk the sequence numbers one fill a cycle and find
// the slot by owner and number, so a ring may change layout while older fills of the
// other layout are still held.
module wme_swm_slots #(
    parameter int unsigned SeqWidth = wme_pkg::SeqWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Allocation, one ring a cycle
    input  logic                        [wme_swm_pkg::NumRings-1:0] ring_chained_i,
    output logic                        [wme_swm_pkg::NumRings-1:0] ring_slot_free_o,
    output wme_swm_pkg::slot_id_t       [wme_swm_pkg::NumRings-1:0] ring_slot_o,
    output wme_swm_pkg::ring_position_t [wme_swm_pkg::NumRings-1:0] ring_index_o,
    input  logic                                                    start_valid_i,
    input  wme_pkg::window_id_t                                     start_ring_i,
    input  wme_swm_pkg::event_count_t                               start_events_i,

    // Row writes and dropped beats
    input  logic                  event_valid_i,
    input  wme_swm_pkg::slot_id_t event_slot_i,
    output logic                  complete_o,

    // Release and filled pointers
    input  logic                                                          release_valid_i,
    input  wme_pkg::window_id_t                                           release_ring_i,
    input  logic                [             SeqWidth-1:0]               release_seq_i,
    output logic                [wme_swm_pkg::NumRings-1:0][SeqWidth-1:0] filled_seq_o,

    output logic filling_o
);

  import wme_swm_pkg::*;

  typedef logic [SeqWidth-1:0] seq_t;

  typedef enum logic [1:0] {
    SlotFree,
    SlotFilling,
    SlotValid
  } slot_state_e;

  slot_state_e [NumSlots-1:0] state_q;
  wme_pkg::window_id_t [NumSlots-1:0] owner_q;
  seq_t [NumSlots-1:0] seq_q;
  event_count_t [NumSlots-1:0] remaining_q;

  seq_t [NumRings-1:0] next_seq_q;
  seq_t [NumRings-1:0] filled_q;
  seq_t [NumRings-1:0] released_q;
  seq_t [NumRings-1:0] release_target_q;

  slot_id_t start_slot;
  logic [NumRings-1:0] filled_advance;
  logic [NumRings-1:0] release_advance;
  slot_id_t [NumRings-1:0] release_slot;

  // Slot of a ring's fill: ring base plus the number modulo 8, or modulo 16 for an
  // even ring whose layout was chained
  function automatic slot_id_t short_slot(wme_pkg::window_id_t ring, logic [2:0] low);
    return {ring, low};
  endfunction

  function automatic slot_id_t long_slot(wme_pkg::window_id_t ring, logic [3:0] low);
    if (!ring[0]) return {ring, 3'b0} + slot_id_t'(low);
    return short_slot(ring, low[2:0]);
  endfunction

  // Modular order of two sequence numbers
  function automatic logic seq_before(seq_t earlier, seq_t later);
    seq_t difference;
    difference = earlier - later;
    return difference[SeqWidth-1];
  endfunction

  // Whether a slot holds the complete fill seq of a ring
  function automatic logic holds(slot_state_e state, wme_pkg::window_id_t owner, seq_t slot_seq,
                                 wme_pkg::window_id_t ring, seq_t seq);
    return state == SlotValid && owner == ring && slot_seq == seq;
  endfunction

  // Next slot of each ring
  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_ring
    localparam wme_pkg::window_id_t Ring = wme_pkg::window_id_t'(ring);

    slot_id_t filled_short;
    slot_id_t filled_long;
    slot_id_t released_short;
    slot_id_t released_long;
    logic released_in_long;

    assign ring_index_o[ring] = ring_chained_i[ring] ? next_seq_q[ring][3:0] :
        {1'b0, next_seq_q[ring][2:0]};
    assign ring_slot_o[ring] = slot_id_t'(ring * SlotsPerWindow) + slot_id_t'(ring_index_o[ring]);
    assign ring_slot_free_o[ring] = state_q[ring_slot_o[ring]] == SlotFree;

    // Filled pointer
    assign filled_short = short_slot(Ring, filled_q[ring][2:0]);
    assign filled_long = long_slot(Ring, filled_q[ring][3:0]);
    assign filled_advance[ring] = holds(
        state_q[filled_short], owner_q[filled_short], seq_q[filled_short], Ring, filled_q[ring]
    ) || holds(
        state_q[filled_long], owner_q[filled_long], seq_q[filled_long], Ring, filled_q[ring]
    );

    // Released pointer
    assign released_short = short_slot(Ring, released_q[ring][2:0]);
    assign released_long = long_slot(Ring, released_q[ring][3:0]);
    assign released_in_long = holds(
        state_q[released_long], owner_q[released_long], seq_q[released_long], Ring, released_q[ring]
    );
    assign release_slot[ring] = released_in_long ? released_long : released_short;
    assign release_advance[ring] = released_q[ring] != release_target_q[ring] && holds(
        state_q[release_slot[ring]],
        owner_q[release_slot[ring]],
        seq_q[release_slot[ring]],
        Ring,
        released_q[ring]
    );
  end

  assign start_slot   = ring_slot_o[start_ring_i];
  assign complete_o   = event_valid_i && remaining_q[event_slot_i] == event_count_t'(1);
  assign filled_seq_o = filled_q;

  // Ring pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
      filled_q <= '0;
      released_q <= '0;
      release_target_q <= '0;
    end else if (flush_i) begin
      next_seq_q <= '0;
      filled_q <= '0;
      released_q <= '0;
      release_target_q <= '0;
    end else begin
      for (int ring = 0; ring < NumRings; ring++) begin
        if (start_valid_i && start_ring_i == wme_pkg::window_id_t'(ring)) begin
          next_seq_q[ring] <= next_seq_q[ring] + 1'b1;
        end
        if (filled_advance[ring]) filled_q[ring] <= filled_q[ring] + 1'b1;
        if (release_advance[ring]) released_q[ring] <= released_q[ring] + 1'b1;
        if (release_valid_i && release_ring_i == wme_pkg::window_id_t'(ring)) begin
          release_target_q[ring] <= release_seq_i;
        end
      end
    end
  end

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumSlots{SlotFree}};
    end else if (flush_i) begin
      state_q <= {NumSlots{SlotFree}};
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (start_valid_i && start_slot == slot_id_t'(slot)) begin
          state_q[slot] <= SlotFilling;
        end else if (complete_o && event_slot_i == slot_id_t'(slot)) begin
          state_q[slot] <= SlotValid;
        end
        for (int ring = 0; ring < NumRings; ring++) begin
          if (release_advance[ring] && release_slot[ring] == slot_id_t'(slot)) begin
            state_q[slot] <= SlotFree;
          end
        end
      end
    end
  end

  // Owner, number and event count of each slot, only meaningful while not free
  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      owner_q[start_slot] <= start_ring_i;
      seq_q[start_slot] <= next_seq_q[start_ring_i];
      remaining_q[start_slot] <= start_events_i;
    end
    if (event_valid_i) remaining_q[event_slot_i] <= remaining_q[event_slot_i] - 1'b1;
  end

  always_comb begin
    filling_o = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (state_q[slot] == SlotFilling) filling_o = 1'b1;
    end
  end

`ifndef SYNTHESIS
  start_into_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_i |-> state_q[start_slot] == SlotFree);
  start_events_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_i |-> start_events_i != '0);
  write_into_filling_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      event_valid_i |-> state_q[event_slot_i] == SlotFilling);
  start_write_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_i && event_valid_i |-> start_slot != event_slot_i);
  chained_on_even_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ring_chained_i & 4'b1010) == '0);

  // A filling slot is never behind the filled pointer of its ring
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot_check
    for (genvar ring = 0; ring < NumRings; ring++) begin : gen_ring_check
      filled_behind_incomplete :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          state_q[slot] == SlotFilling && owner_q[slot] == wme_pkg::window_id_t'(ring) |->
          !seq_before(
          seq_q[slot], filled_q[ring]
      ));
    end
  end
  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_pointer_check
    released_behind_filled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        filled_q[ring] - released_q[ring] <= seq_t'(16));
  end
`endif

endmodule
