// Narrow lane of the chroma engine: one block row (16 samples) a cycle. In the half
// pass it filters the integer best of each level from the middle plane of that
// level's slot and sums its chroma SAD over the eight rows. In the quarter pass it
// filters the bip prediction at the final 16x16 vector from the prediction plane.
module wme_fme_chroma_narrow (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input wme_fme_chroma_pkg::tap_set_t [wme_pkg::ChromaPhases-1:0] taps_i,
    input logic [wme_pkg::ChromaShiftWidth-1:0] shift_i,
    input wme_fme_chroma_pkg::plane_t [1:0][wme_fme_chroma_pkg::WidePlanes-1:0] planes_i,
    input wme_fme_chroma_pkg::plane_t bip_plane_i,
    input wme_fme_chroma_pkg::chroma_held_t [1:0] held_i,

    // Row issue, rows 0 to 7 of one job
    input logic                                                    row_valid_i,
    input logic                                                    row_buffer_i,
    input logic              [                                1:0] row_level_i,
    input logic                                                    row_bip_i,
    input logic              [                                2:0] row_index_i,
    input logic                                                    row_parity_i,
    input wme_pkg::mv_comp_t [wme_fme_chroma_pkg::ChromaSlots-1:0] row_y_i,
    input wme_pkg::mv_comp_t [wme_fme_chroma_pkg::ChromaSlots-1:0] row_base_i,

    // Weighted terms of the integer best of a level
    output logic                                                 int_valid_o,
    output logic                                                 int_buffer_o,
    output logic           [                                1:0] int_level_o,
    output wme_pkg::cost_t [wme_fme_chroma_pkg::ChromaSlots-1:0] int_term_o,

    // The 8x8 Cb and Cr prediction for bip
    output logic                   pred_valid_o,
    output logic                   pred_buffer_o,
    output wme_pkg::chroma_block_t pred_o,
    output logic                   busy_o
);

  import wme_pkg::*;
  import wme_fme_chroma_pkg::*;

  localparam int unsigned Stages = 4;
  localparam int unsigned Groups = 2;
  localparam int unsigned GroupPairs = ChromaBlockSize / Groups;

  typedef struct packed {
    logic parity;
    logic bip;
    logic [1:0] level;
    logic [2:0] row;
    logic [ChromaSlots-1:0] offset;
    tap_set_t [ChromaSlots-1:0] taps;
  } select_t;

  typedef struct packed {
    logic buffer;
    logic [1:0] level;
    logic bip;
    logic [2:0] row;
    logic depth10;
    logic [ChromaWeightWidth-1:0] weight;
  } tag_t;

  typedef half_sum_t [1:0] halves_t;
  typedef struct packed {
    halves_t cr;
    halves_t cb;
  } pair_halves_t;

  logic [Stages:1] valid_q;
  tag_t [Stages:1] tag_q;
  select_t select_q;
  logic [ChromaShiftWidth-1:0] shift_q;
  pair_halves_t [ChromaBlockSize-1:0] halves_q;
  pair_t [ChromaBlockSize-1:0] pred_row_q;
  group_sum_t [Groups-1:0] group_q;
  chroma_sad_t [ChromaSlots-1:0] sad_q;
  logic sum_valid_q;
  logic sum_buffer_q;
  logic [1:0] sum_level_q;
  logic [ChromaWeightWidth-1:0] sum_weight_q;
  logic int_valid_q;
  logic int_buffer_q;
  logic [1:0] int_level_q;
  cost_t [ChromaSlots-1:0] int_term_q;
  chroma_block_t pred_block_q;
  logic pred_valid_q;
  logic pred_buffer_q;
  logic pred_zero_q;

  // Stage 1: selects
  always_ff @(posedge clk_i) begin
    select_q.parity <= row_parity_i;
    select_q.bip <= row_bip_i;
    select_q.level <= row_level_i;
    select_q.row <= row_index_i;
    for (int slot = 0; slot < ChromaSlots; slot++) begin
      select_q.offset[slot] <= 1'(chroma_int(row_y_i[slot]) - region_base(row_base_i[slot]));
      select_q.taps[slot]   <= taps_i[chroma_phase(row_y_i[slot])];
    end
    shift_q <= shift_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (flush_i) valid_q <= '0;
    else valid_q <= {valid_q[Stages-1:1], row_valid_i};
  end

  always_ff @(posedge clk_i) begin
    tag_q[1].buffer <= row_buffer_i;
    tag_q[1].level <= row_level_i;
    tag_q[1].bip <= row_bip_i;
    tag_q[1].row <= row_index_i;
    tag_q[1].depth10 <= held_i[row_buffer_i].depth10;
    tag_q[1].weight <= held_i[row_buffer_i].weight;
    for (int stage = 2; stage <= Stages; stage++) tag_q[stage] <= tag_q[stage-1];
  end

  // Stage 2: plane rows and the halves of each vertical sum
  always_ff @(posedge clk_i) begin
    for (int col = 0; col < ChromaBlockSize; col++) begin
      int unsigned slot;
      int unsigned first;
      raw_pair_t [ChromaTaps-1:0] taps_in;
      slot  = block_slot(select_q.level, int'(select_q.row), col);
      first = plane_row(select_q.level, int'(select_q.row)) + int'(select_q.offset[slot]);
      for (int tap = 0; tap < ChromaTaps; tap++) begin
        taps_in[tap] = select_q.bip ? bip_plane_i[first+tap][col] :
            planes_i[select_q.parity][1][first+tap][col];
      end
      halves_q[col].cb[0] <= ver_half(
          select_q.taps[slot][0], select_q.taps[slot][1], taps_in[0].cb, taps_in[1].cb
      );
      halves_q[col].cb[1] <= ver_half(
          select_q.taps[slot][2], select_q.taps[slot][3], taps_in[2].cb, taps_in[3].cb
      );
      halves_q[col].cr[0] <= ver_half(
          select_q.taps[slot][0], select_q.taps[slot][1], taps_in[0].cr, taps_in[1].cr
      );
      halves_q[col].cr[1] <= ver_half(
          select_q.taps[slot][2], select_q.taps[slot][3], taps_in[2].cr, taps_in[3].cr
      );
    end
  end

  // Stage 3: samples
  always_ff @(posedge clk_i) begin
    for (int col = 0; col < ChromaBlockSize; col++) begin
      pred_row_q[col].cb <= ver_final(
          halves_q[col].cb[0], halves_q[col].cb[1], shift_q, tag_q[2].depth10
      );
      pred_row_q[col].cr <= ver_final(
          halves_q[col].cr[0], halves_q[col].cr[1], shift_q, tag_q[2].depth10
      );
    end
  end

  // Stage 4: row groups, and the prediction rows
  always_ff @(posedge clk_i) begin
    for (int group = 0; group < Groups; group++) begin
      group_sum_t sum;
      sum = '0;
      for (int col = GroupPairs * group; col < GroupPairs * (group + 1); col++) begin
        sum += GroupWidth'(abs_diff(
            pred_row_q[col].cb, held_i[tag_q[3].buffer].cur[tag_q[3].row][col].cb
        ));
        sum += GroupWidth'(abs_diff(
            pred_row_q[col].cr, held_i[tag_q[3].buffer].cur[tag_q[3].row][col].cr
        ));
      end
      group_q[group] <= sum;
    end
    if (valid_q[3] && tag_q[3].bip) pred_block_q[tag_q[3].row] <= pred_row_q;
  end

  // Stage 5: sums over the rows of each partition
  always_ff @(posedge clk_i) begin
    if (valid_q[Stages] && !tag_q[Stages].bip) begin
      for (int slot = 0; slot < ChromaSlots; slot++) begin
        chroma_sad_t sum;
        sum = (tag_q[Stages].row == '0) ? '0 : sad_q[slot];
        for (int group = 0; group < Groups; group++) begin
          if (block_slot(
                  tag_q[Stages].level, int'(tag_q[Stages].row), GroupPairs * group
              ) == slot) begin
            sum += ChromaSadWidth'(group_q[group]);
          end
        end
        sad_q[slot] <= sum;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q  <= 1'b0;
      int_valid_q  <= 1'b0;
      pred_valid_q <= 1'b0;
    end else if (flush_i) begin
      sum_valid_q  <= 1'b0;
      int_valid_q  <= 1'b0;
      pred_valid_q <= 1'b0;
    end else begin
      sum_valid_q  <= valid_q[Stages] && !tag_q[Stages].bip && tag_q[Stages].row == 3'd7;
      int_valid_q  <= sum_valid_q;
      pred_valid_q <= valid_q[3] && tag_q[3].bip && tag_q[3].row == 3'd7;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_buffer_q <= tag_q[Stages].buffer;
    sum_level_q  <= tag_q[Stages].level;
    sum_weight_q <= tag_q[Stages].weight;
    int_buffer_q <= sum_buffer_q;
    int_level_q  <= sum_level_q;
    if (valid_q[3] && tag_q[3].bip && tag_q[3].row == 3'd7) begin
      pred_buffer_q <= tag_q[3].buffer;
      pred_zero_q   <= tag_q[3].weight == '0;
    end
  end

  // Stage 6: weighted terms
  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      for (int slot = 0; slot < ChromaSlots; slot++) begin
        if (sum_weight_q == '0 || !chroma_slot_exists(sum_level_q, slot)) int_term_q[slot] <= '0;
        else int_term_q[slot] <= weighted(sum_weight_q, sad_q[slot]);
      end
    end
  end

  assign int_valid_o = int_valid_q;
  assign int_buffer_o = int_buffer_q;
  assign int_level_o = int_level_q;
  assign int_term_o = int_term_q;
  assign pred_valid_o = pred_valid_q;
  assign pred_buffer_o = pred_buffer_q;
  assign pred_o = pred_zero_q ? '0 : pred_block_q;
  assign busy_o = (valid_q != '0) || sum_valid_q || int_valid_q || pred_valid_q;

`ifndef SYNTHESIS
  for (genvar slot = 0; slot < ChromaSlots; slot++) begin : gen_slot_check
    row_offset_in_region :
    assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && chroma_slot_exists(
        row_level_i, slot
    ) |-> chroma_int(
        row_y_i[slot]
    ) - region_base(
        row_base_i[slot]
    ) inside {0, 1});
  end
  // Rows of a job come one a cycle, in order
  rows_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      row_valid_i && row_index_i != 3'd7 |=> row_valid_i && row_index_i == $past(
      row_index_i
  ) + 3'd1);
  bip_at_level0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && row_bip_i |->
                   row_level_i == 2'd0);
`endif

endmodule
