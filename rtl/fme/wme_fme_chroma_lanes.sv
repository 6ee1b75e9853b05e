// Wide lanes of the chroma engine: one candidate-level a cycle, 128 chroma samples
// (Cb and Cr of the whole block, each pair filtered for the vector of its
// partition). A candidate is issued with its vertical phase and integer row offset
// per slot, takes its horizontal phase from one of the three planes of its slot, and
// leaves six cycles later as the weighted chroma term of each of its partitions.
module wme_fme_chroma_lanes (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input wme_fme_chroma_pkg::tap_set_t [wme_pkg::ChromaPhases-1:0] taps_i,
    input logic [wme_pkg::ChromaShiftWidth-1:0] shift_i,
    input wme_fme_chroma_pkg::plane_t [1:0][wme_fme_chroma_pkg::WidePlanes-1:0] planes_i,
    input wme_fme_chroma_pkg::chroma_held_t [1:0] held_i,

    // Candidate issue
    input logic                                                    lane_valid_i,
    input logic                                                    lane_buffer_i,
    input logic              [                                1:0] lane_level_i,
    input logic                                                    lane_quarter_i,
    input logic              [                                2:0] lane_neighbour_i,
    input logic                                                    lane_parity_i,
    input wme_pkg::mv_comp_t [wme_fme_chroma_pkg::ChromaSlots-1:0] lane_y_i,
    input wme_pkg::mv_comp_t [wme_fme_chroma_pkg::ChromaSlots-1:0] lane_base_i,

    // Weighted chroma terms of the candidate's partitions, zero in unused slots
    output logic                                                 term_valid_o,
    output logic                                                 term_buffer_o,
    output logic           [                                1:0] term_level_o,
    output logic                                                 term_quarter_o,
    output logic           [                                2:0] term_neighbour_o,
    output wme_pkg::cost_t [wme_fme_chroma_pkg::ChromaSlots-1:0] term_o,
    output logic                                                 busy_o
);

  import wme_pkg::*;
  import wme_fme_chroma_pkg::*;

  localparam int unsigned Groups = 2;
  localparam int unsigned GroupPairs = ChromaBlockSize / Groups;
  localparam int unsigned SelectCopies = ChromaQuadrants;

  // Selects of one candidate, copied once per quadrant of the block
  typedef struct packed {
    logic parity;
    logic [WidePlanes-1:0] plane;
    logic [1:0] level;
    logic [ChromaSlots-1:0] offset;
    tap_set_t [ChromaSlots-1:0] taps;
  } select_t;

  typedef struct packed {
    logic buffer;
    logic [1:0] level;
    logic quarter;
    logic [2:0] neighbour;
    logic depth10;
    logic [ChromaWeightWidth-1:0] weight;
  } tag_t;

  typedef half_sum_t [1:0] halves_t;
  typedef struct packed {
    halves_t cr;
    halves_t cb;
  } pair_halves_t;

  logic [LaneStages:1] valid_q;
  tag_t [LaneStages:1] tag_q;
  (* keep *) select_t [SelectCopies-1:0] select_q;
  (* keep *) logic [SelectCopies-1:0][ChromaShiftWidth-1:0] shift_q;
  pair_halves_t [ChromaBlockSize-1:0][ChromaBlockSize-1:0] halves_q;
  pair_t [ChromaBlockSize-1:0][ChromaBlockSize-1:0] pred_q;
  group_sum_t [ChromaBlockSize-1:0][Groups-1:0] group_q;
  chroma_sad_t [ChromaSlots-1:0] sad_q;
  cost_t [ChromaSlots-1:0] term_q;

  // Stage 1: selects
  always_ff @(posedge clk_i) begin
    for (int copy = 0; copy < SelectCopies; copy++) begin
      select_q[copy].parity <= lane_parity_i;
      select_q[copy].plane  <= WidePlanes'(1 << (chroma_neighbour_x(int'(lane_neighbour_i)) + 1));
      select_q[copy].level  <= lane_level_i;
      for (int slot = 0; slot < ChromaSlots; slot++) begin
        select_q[copy].offset[slot] <= 1'(chroma_int(
            lane_y_i[slot]
        ) - region_base(
            lane_base_i[slot]
        ));
        select_q[copy].taps[slot] <= taps_i[chroma_phase(lane_y_i[slot])];
      end
      shift_q[copy] <= shift_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (flush_i) valid_q <= '0;
    else valid_q <= {valid_q[LaneStages-1:1], lane_valid_i};
  end

  always_ff @(posedge clk_i) begin
    tag_q[1].buffer <= lane_buffer_i;
    tag_q[1].level <= lane_level_i;
    tag_q[1].quarter <= lane_quarter_i;
    tag_q[1].neighbour <= lane_neighbour_i;
    tag_q[1].depth10 <= held_i[lane_buffer_i].depth10;
    tag_q[1].weight <= held_i[lane_buffer_i].weight;
    for (int stage = 2; stage <= LaneStages; stage++) tag_q[stage] <= tag_q[stage-1];
  end

  // Stage 2: plane rows and the two halves of each vertical sum
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < ChromaBlockSize; row++) begin
      for (int col = 0; col < ChromaBlockSize; col++) begin
        select_t select;
        int unsigned slot;
        int unsigned first;
        raw_pair_t [ChromaTaps-1:0] taps_in;
        select = select_q[(row/4)*2+col/4];
        slot   = block_slot(select.level, row, col);
        first  = plane_row(select.level, row) + int'(select.offset[slot]);
        // The plane select is one-hot, so its three planes are ORed
        for (int tap = 0; tap < ChromaTaps; tap++) begin
          taps_in[tap] = '0;
          for (int plane = 0; plane < WidePlanes; plane++) begin
            if (select.plane[plane]) taps_in[tap] |= planes_i[select.parity][plane][first+tap][col];
          end
        end
        halves_q[row][col].cb[0] <= ver_half(
            select.taps[slot][0], select.taps[slot][1], taps_in[0].cb, taps_in[1].cb
        );
        halves_q[row][col].cb[1] <= ver_half(
            select.taps[slot][2], select.taps[slot][3], taps_in[2].cb, taps_in[3].cb
        );
        halves_q[row][col].cr[0] <= ver_half(
            select.taps[slot][0], select.taps[slot][1], taps_in[0].cr, taps_in[1].cr
        );
        halves_q[row][col].cr[1] <= ver_half(
            select.taps[slot][2], select.taps[slot][3], taps_in[2].cr, taps_in[3].cr
        );
      end
    end
  end

  // Stage 3: rounded, shifted and clipped samples
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < ChromaBlockSize; row++) begin
      for (int col = 0; col < ChromaBlockSize; col++) begin
        logic [ChromaShiftWidth-1:0] shift;
        shift = shift_q[(row/4)*2+col/4];
        pred_q[row][col].cb <= ver_final(
            halves_q[row][col].cb[0], halves_q[row][col].cb[1], shift, tag_q[2].depth10
        );
        pred_q[row][col].cr <= ver_final(
            halves_q[row][col].cr[0], halves_q[row][col].cr[1], shift, tag_q[2].depth10
        );
      end
    end
  end

  // Stage 4: absolute differences, summed over four pairs of a row
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < ChromaBlockSize; row++) begin
      for (int group = 0; group < Groups; group++) begin
        group_sum_t sum;
        sum = '0;
        for (int col = GroupPairs * group; col < GroupPairs * (group + 1); col++) begin
          sum += GroupWidth'(abs_diff(
              pred_q[row][col].cb, held_i[tag_q[3].buffer].cur[row][col].cb
          ));
          sum += GroupWidth'(abs_diff(
              pred_q[row][col].cr, held_i[tag_q[3].buffer].cur[row][col].cr
          ));
        end
        group_q[row][group] <= sum;
      end
    end
  end

  // Stage 5: partition sums
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < ChromaSlots; slot++) begin
      chroma_sad_t sum;
      sum = '0;
      for (int row = 0; row < ChromaBlockSize; row++) begin
        for (int group = 0; group < Groups; group++) begin
          if (block_slot(tag_q[4].level, row, GroupPairs * group) == slot) begin
            sum += ChromaSadWidth'(group_q[row][group]);
          end
        end
      end
      sad_q[slot] <= sum;
    end
  end

  // Stage 6: weighted terms
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < ChromaSlots; slot++) begin
      if (tag_q[5].weight == '0 || !chroma_slot_exists(tag_q[5].level, slot)) term_q[slot] <= '0;
      else term_q[slot] <= weighted(tag_q[5].weight, sad_q[slot]);
    end
  end

  assign term_valid_o = valid_q[LaneStages];
  assign term_buffer_o = tag_q[LaneStages].buffer;
  assign term_level_o = tag_q[LaneStages].level;
  assign term_quarter_o = tag_q[LaneStages].quarter;
  assign term_neighbour_o = tag_q[LaneStages].neighbour;
  assign term_o = term_q;
  assign busy_o = valid_q != '0;

`ifndef SYNTHESIS
  for (genvar slot = 0; slot < ChromaSlots; slot++) begin : gen_slot_check
    row_offset_in_region :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid_i && chroma_slot_exists(
        lane_level_i, slot
    ) |-> chroma_int(
        lane_y_i[slot]
    ) - region_base(
        lane_base_i[slot]
    ) inside {0, 1});
  end
  plane_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> $onehot(
      select_q[0].plane
  ));
  select_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] |-> select_q == {SelectCopies{select_q[0]}} && shift_q == {SelectCopies{shift_q[0]}});
  // One candidate a cycle, eight to a slot
  neighbours_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      lane_valid_i && lane_neighbour_i != 3'd7 |=> lane_valid_i && lane_neighbour_i == $past(
      lane_neighbour_i
  ) + 3'd1);
`endif

endmodule
