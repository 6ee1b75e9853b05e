// SAD array of four horizontally adjacent candidates. A region captured from the
// window port is compared with the current block in 1,024 absolute differences,
// compressed in carry-save form to the sixteen 4x4 sums of every lane, and added up
// to the nine partition SADs over four more stages.
module wme_ime_sad_tree (
    input logic clk_i,
    // Only the assertions use the reset
    input logic rst_ni,

    input logic                    capture_i,
    input wme_pkg::ime_region_t    region_i,
    input wme_pkg::block_t         block_i,
    input wme_ime_pkg::lane_mask_t lanes_i,

    output wme_ime_pkg::partition_sads_t [wme_ime_pkg::Lanes-1:0] sad_o
);

  import wme_pkg::*;
  import wme_ime_pkg::*;

  localparam int unsigned ExtraCols = ImeRegionCols - BlockSize;

  typedef logic [SubBlockWidth-1:0] sub_t;
  typedef logic [Sad8Width-1:0] sad8_t;

  // 4:2 compressor built from two full-adder rows
  function automatic logic [1:0][SadWidth-1:0] compress4(
      logic [SadWidth-1:0] a, logic [SadWidth-1:0] b, logic [SadWidth-1:0] c,
      logic [SadWidth-1:0] d);
    logic [SadWidth-1:0] sum_first;
    logic [SadWidth-1:0] carry_first;
    logic [SadWidth-1:0] sum_second;
    logic [SadWidth-1:0] carry_second;
    sum_first = a ^ b ^ c;
    carry_first = ((a & b) | (a & c) | (b & c)) << 1;
    sum_second = sum_first ^ carry_first ^ d;
    carry_second = ((sum_first & carry_first) | (sum_first & d) | (carry_first & d)) << 1;
    return {carry_second, sum_second};
  endfunction

  function automatic pixel_t abs_diff(pixel_t a, pixel_t b);
    logic [SampleWidth:0] diff;
    diff = {1'b0, a} - {1'b0, b};
    return diff[SampleWidth] ? SampleWidth'(-diff) : diff[SampleWidth-1:0];
  endfunction

  // Capture, with the columns of masked lanes forced to zero
  ime_region_t region_q;
  block_t block_q;

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      block_q <= block_i;
      for (int row = 0; row < ImeRegionRows; row++) begin
        for (int col = 0; col < BlockSize; col++) begin
          region_q[row][col] <= region_i[row][col];
        end
        for (int extra = 0; extra < ExtraCols; extra++) begin
          region_q[row][BlockSize+extra] <= lanes_i[extra+1] ? region_i[row][BlockSize+extra] : '0;
        end
      end
    end
  end

  // Absolute differences and 4x4 carry-save sums
  logic [Lanes-1:0][SubBlocks-1:0][1:0][SubBlockWidth-1:0] sub_save_d;
  logic [Lanes-1:0][SubBlocks-1:0][1:0][SubBlockWidth-1:0] sub_save_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int sub = 0; sub < SubBlocks; sub++) begin
        logic [15:0][SadWidth-1:0] diffs;
        logic [ 7:0][SadWidth-1:0] level_one;
        logic [ 3:0][SadWidth-1:0] level_two;
        logic [ 1:0][SadWidth-1:0] level_three;
        for (int pixel = 0; pixel < 16; pixel++) begin
          int row;
          int col;
          row = (sub / 4) * 4 + pixel / 4;
          col = (sub % 4) * 4 + pixel % 4;
          diffs[pixel] = SadWidth'(abs_diff(region_q[row][col+lane], block_q[row][col]));
        end
        for (int group = 0; group < 4; group++) begin
          level_one[2*group+:2] =
              compress4(diffs[4*group], diffs[4*group+1], diffs[4*group+2], diffs[4*group+3]);
        end
        for (int group = 0; group < 2; group++) begin
          level_two[2*group+:2] = compress4(level_one[4*group], level_one[4*group+1],
                                            level_one[4*group+2], level_one[4*group+3]);
        end
        level_three = compress4(level_two[0], level_two[1], level_two[2], level_two[3]);
        sub_save_d[lane][sub][0] = SubBlockWidth'(level_three[0]);
        sub_save_d[lane][sub][1] = SubBlockWidth'(level_three[1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sub_save_q <= sub_save_d;
  end

  // 4x4 sums
  sub_t [Lanes-1:0][SubBlocks-1:0] sub_sum_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int sub = 0; sub < SubBlocks; sub++) begin
        sub_sum_q[lane][sub] <= sub_save_q[lane][sub][0] + sub_save_q[lane][sub][1];
      end
    end
  end

  // 8x8 sums, quadrants in raster order
  sad8_t [Lanes-1:0][3:0] sad8_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        logic [1:0][SadWidth-1:0] saved;
        int base;
        base = (quadrant / 2) * 8 + (quadrant % 2) * 2;
        saved = compress4(
          SadWidth'(sub_sum_q[lane][base]),
          SadWidth'(sub_sum_q[lane][base+1]),
          SadWidth'(sub_sum_q[lane][base+4]),
          SadWidth'(sub_sum_q[lane][base+5])
        );
        sad8_q[lane][quadrant] <= Sad8Width'(saved[0]) + Sad8Width'(saved[1]);
      end
    end
  end

  // Partition SADs
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [1:0][SadWidth-1:0] saved;
      saved = compress4(
        SadWidth'(sad8_q[lane][0]),
        SadWidth'(sad8_q[lane][1]),
        SadWidth'(sad8_q[lane][2]),
        SadWidth'(sad8_q[lane][3])
      );
      sad_o[lane][Part16x16] <= saved[0] + saved[1];
      sad_o[lane][Part16x8Top] <= SadWidth'(sad8_q[lane][0]) + SadWidth'(sad8_q[lane][1]);
      sad_o[lane][Part16x8Bottom] <= SadWidth'(sad8_q[lane][2]) + SadWidth'(sad8_q[lane][3]);
      sad_o[lane][Part8x16Left] <= SadWidth'(sad8_q[lane][0]) + SadWidth'(sad8_q[lane][2]);
      sad_o[lane][Part8x16Right] <= SadWidth'(sad8_q[lane][1]) + SadWidth'(sad8_q[lane][3]);
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        sad_o[lane][int'(Part8x8TopLeft)+quadrant] <= SadWidth'(sad8_q[lane][quadrant]);
      end
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned TreeStages = 5;
  localparam int unsigned SumStage = 3;
  localparam int unsigned MaxDiff = 2 ** SampleWidth - 1;

  // Captures followed through the stages, with their lane masks
  logic [TreeStages:1] stage_valid_q;
  lane_mask_t [TreeStages:1] stage_lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[TreeStages-1:1], capture_i};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_lanes_q <= {stage_lanes_q[TreeStages-1:1], lanes_i};
  end

  function automatic int unsigned part_pixels(int unsigned part);
    if (part == int'(Part16x16)) return BlockSize * BlockSize;
    if (part <= int'(Part8x16Right)) return BlockSize * BlockSize / 2;
    return BlockSize * BlockSize / 4;
  endfunction

  // Masked lanes see zero columns, so every captured lane has a known result
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane_checks
    logic at_output;
    logic [SadWidth:0] top;
    logic [SadWidth:0] bottom;
    logic [SadWidth:0] left;
    logic [SadWidth:0] right;
    assign at_output = stage_valid_q[TreeStages] && stage_lanes_q[TreeStages][lane];
    assign top = (SadWidth + 1)'(sad_o[lane][Part8x8TopLeft]) +
        (SadWidth + 1)'(sad_o[lane][Part8x8TopRight]);
    assign bottom = (SadWidth + 1)'(sad_o[lane][Part8x8BottomLeft]) +
        (SadWidth + 1)'(sad_o[lane][Part8x8BottomRight]);
    assign left = (SadWidth + 1)'(sad_o[lane][Part8x8TopLeft]) +
        (SadWidth + 1)'(sad_o[lane][Part8x8BottomLeft]);
    assign right = (SadWidth + 1)'(sad_o[lane][Part8x8TopRight]) +
        (SadWidth + 1)'(sad_o[lane][Part8x8BottomRight]);

    sad_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) at_output |-> !$isunknown(sad_o[lane]));

    // The carry-save 16x16 path against plain sums of the 8x8 quadrants
    halves_from_quadrants :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      at_output |->
        top == (SadWidth + 1)'(sad_o[lane][Part16x8Top]) &&
        bottom == (SadWidth + 1)'(sad_o[lane][Part16x8Bottom]) &&
        left == (SadWidth + 1)'(sad_o[lane][Part8x16Left]) &&
        right == (SadWidth + 1)'(sad_o[lane][Part8x16Right]));

    whole_from_halves :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      at_output |->
        (SadWidth + 1)'(sad_o[lane][Part16x16]) == top + bottom &&
        (SadWidth + 1)'(sad_o[lane][Part16x16]) == left + right);

    for (genvar part = 0; part < NumPartitions; part++) begin : gen_part_bound
      sad_in_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        at_output |-> 32'(sad_o[lane][part]) <= MaxDiff * part_pixels(part));
    end

    for (genvar sub = 0; sub < SubBlocks; sub++) begin : gen_sub_bound
      sub_sum_in_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_valid_q[SumStage] && stage_lanes_q[SumStage][lane] |->
          32'(sub_sum_q[lane][sub]) <= MaxDiff * 16);
    end
  end
`endif

endmodule
