// Difference lanes of the half- and quarter-pel passes. The planes live here, two
// copies for levels 0 and 1 and one shared copy for levels 2 and 3; every cycle the
// 256 lanes sample one candidate offset for
// each partition of one level, average the two even positions it names, and
// reduce the differences to the SADs of the level's partitions four cycles
// later. A separate sampler forms the 16x16 prediction at the final vector.
module wme_fme_sad
  import wme_pkg::*;
  import wme_fme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Plane rows from the filter
    input logic                                      row_write_i,
    input logic                                      row_buffer_i,
    input part_t                                     row_part_i,
    input logic                                      row_strip_i,
    input logic       [FetchRows-1:0]                row_enable_i,
    input row_index_t [FetchRows-1:0]                row_index_i,
    input pixel_t     [FetchRows-1:0][ StripInt-1:0] int_rows_i,
    input pixel_t     [FetchRows-1:0][StripHalf-1:0] hor_rows_i,
    input logic       [FetchRows-1:0]                ver_enable_i,
    input row_index_t [FetchRows-1:0]                ver_index_i,
    input pixel_t     [FetchRows-1:0][ StripInt-1:0] ver_rows_i,
    input logic                                      dia_write_i,
    input logic                                      dia_buffer_i,
    input part_t                                     dia_part_i,
    input logic                                      dia_strip_i,
    input logic       [FetchRows-1:0]                dia_enable_i,
    input row_index_t [FetchRows-1:0]                dia_index_i,
    input pixel_t     [FetchRows-1:0][StripHalf-1:0] dia_rows_i,

    // Candidate of one level
    input logic                         lane_valid_i,
    input logic        [           1:0] lane_level_i,
    input logic                         lane_buffer_i,
    input sample_sel_t [LevelSlots-1:0] lane_sel_i,
    input block_t      [           1:0] cur_i,

    // Partition SADs, four cycles after the candidate
    output logic [LevelSlots-1:0][SadWidth-1:0] slot_sad_o,

    // 16x16 prediction, one cycle after the request
    input  logic        pred_valid_i,
    input  logic        pred_buffer_i,
    input  sample_sel_t pred_sel_i,
    output block_t      pred_o
);

  localparam int unsigned Quads = BlockSize / 4;
  localparam int unsigned QuadSumWidth = 12;

  int_plane_t int_plane[2][NumPartitions];
  hor_plane_t hor_plane[2][NumPartitions];
  ver_plane_t ver_plane[2][NumPartitions];
  dia_plane_t dia_plane[2][NumPartitions];

  logic stage2_valid_q;
  logic [1:0] stage2_level_q;
  logic stage2_buffer_q;
  block_t stage2_sample_q;

  logic stage3_valid_q;
  logic [1:0] stage3_level_q;
  block_t stage3_diff_q;

  logic stage4_valid_q;
  logic [1:0] stage4_level_q;
  logic [Quads-1:0][Quads-1:0][QuadSumWidth-1:0] stage4_quad_q;

  logic [LevelSlots-1:0][SadWidth-1:0] slot_sad_q;
  block_t pred_q;

  // Plane storage; a shared copy sits at index 0 and serves both buffers
  for (genvar part = 0; part < NumPartitions; part++) begin : gen_part
    localparam int unsigned Copies = part_double(part) ? 2 : 1;

    for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy
      logic selected_rows;
      logic selected_dia;
      assign selected_rows = row_write_i && (Copies == 1 || row_buffer_i == copy) &&
          (row_part_i == part_t'(part));
      assign selected_dia = dia_write_i && (Copies == 1 || dia_buffer_i == copy) &&
          (dia_part_i == part_t'(part));

      wme_fme_planes #(
          .Width (part_width(part)),
          .Height(part_height(part))
      ) u_planes (
          .clk_i       (clk_i),
          .row_write_i (selected_rows),
          .row_strip_i (row_strip_i),
          .row_enable_i(row_enable_i),
          .row_index_i (row_index_i),
          .int_rows_i  (int_rows_i),
          .hor_rows_i  (hor_rows_i),
          .ver_write_i (selected_rows),
          .ver_enable_i(ver_enable_i),
          .ver_index_i (ver_index_i),
          .ver_rows_i  (ver_rows_i),
          .dia_write_i (selected_dia),
          .dia_strip_i (dia_strip_i),
          .dia_enable_i(dia_enable_i),
          .dia_index_i (dia_index_i),
          .dia_rows_i  (dia_rows_i),
          .int_plane_o (int_plane[copy][part]),
          .hor_plane_o (hor_plane[copy][part]),
          .ver_plane_o (ver_plane[copy][part]),
          .dia_plane_o (dia_plane[copy][part])
      );
    end

    if (Copies == 1) begin : gen_shared
      assign int_plane[1][part] = '0;
      assign hor_plane[1][part] = '0;
      assign ver_plane[1][part] = '0;
      assign dia_plane[1][part] = '0;
    end
  end

  // Half-pel grid of a partition: even indices are integer samples, odd ones
  // the half samples between them
  function automatic pixel_t grid(logic buffer, part_t part, int unsigned row, int unsigned col);
    logic copy;
    copy = part_double(int'(part)) ? buffer : 1'b0;
    unique case ({
      row[0], col[0]
    })
      2'b00:   return int_plane[copy][part][row/2][col/2];
      2'b01:   return hor_plane[copy][part][row/2][col/2];
      2'b10:   return ver_plane[copy][part][row/2][col/2];
      default: return dia_plane[copy][part][row/2][col/2];
    endcase
  endfunction

  function automatic pixel_t sample (logic buffer, part_t part, int unsigned x, int unsigned y,
                                     sample_sel_t sel);
    pixel_t first;
    pixel_t second;
    first  = grid(buffer, part, 2 * y + int'(sel.row1), 2 * x + int'(sel.col1));
    second = grid(buffer, part, 2 * y + int'(sel.row2), 2 * x + int'(sel.col2));
    return pixel_t'((9'(first) + 9'(second) + 9'd1) >> 1);
  endfunction

  // Stage 2: samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage2_valid_q <= 1'b0;
    else if (flush_i) stage2_valid_q <= 1'b0;
    else stage2_valid_q <= lane_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (lane_valid_i) begin
      stage2_level_q  <= lane_level_i;
      stage2_buffer_q <= lane_buffer_i;
    end
  end

  // Every lane knows its partition at each level, so only the buffer, the level
  // and the shared position selects are dynamic
  for (genvar y = 0; y < BlockSize; y++) begin : gen_lane_row
    for (genvar x = 0; x < BlockSize; x++) begin : gen_lane
      localparam int unsigned Slot1 = lane_slot(2'd1, x, y);
      localparam int unsigned Slot2 = lane_slot(2'd2, x, y);
      localparam int unsigned Slot3 = lane_slot(2'd3, x, y);
      localparam int unsigned Part1 = level_part(2'd1, Slot1);
      localparam int unsigned Part2 = level_part(2'd2, Slot2);
      localparam int unsigned Part3 = level_part(2'd3, Slot3);

      pixel_t lane_sample;

      always_comb begin
        unique case (lane_level_i)
          2'd0: lane_sample = sample (lane_buffer_i, part_t'(Part16x16), x, y, lane_sel_i[0]);
          2'd1:
          lane_sample = sample (lane_buffer_i, part_t'(Part1), x - part_x0(Part1),
                                y - part_y0(Part1), lane_sel_i[Slot1]);
          2'd2:
          lane_sample = sample (lane_buffer_i, part_t'(Part2), x - part_x0(Part2),
                                y - part_y0(Part2), lane_sel_i[Slot2]);
          default:
          lane_sample = sample (lane_buffer_i, part_t'(Part3), x - part_x0(Part3),
                                y - part_y0(Part3), lane_sel_i[Slot3]);
        endcase
      end

      always_ff @(posedge clk_i) begin
        if (lane_valid_i) stage2_sample_q[y][x] <= lane_sample;
      end
    end
  end

  // Stage 3: absolute differences
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage3_valid_q <= 1'b0;
    else if (flush_i) stage3_valid_q <= 1'b0;
    else stage3_valid_q <= stage2_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (stage2_valid_q) begin
      stage3_level_q <= stage2_level_q;
      for (int y = 0; y < BlockSize; y++) begin
        for (int x = 0; x < BlockSize; x++) begin
          pixel_t current;
          pixel_t predicted;
          current   = cur_i[stage2_buffer_q][y][x];
          predicted = stage2_sample_q[y][x];
          stage3_diff_q[y][x] <= (current > predicted) ? current - predicted : predicted - current;
        end
      end
    end
  end

  // Stage 4: 4x4 sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage4_valid_q <= 1'b0;
    else if (flush_i) stage4_valid_q <= 1'b0;
    else stage4_valid_q <= stage3_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (stage3_valid_q) begin
      stage4_level_q <= stage3_level_q;
      for (int quad_y = 0; quad_y < Quads; quad_y++) begin
        for (int quad_x = 0; quad_x < Quads; quad_x++) begin
          logic [QuadSumWidth-1:0] sum;
          sum = '0;
          for (int y = 0; y < 4; y++) begin
            for (int x = 0; x < 4; x++) begin
              sum += QuadSumWidth'(stage3_diff_q[4*quad_y+y][4*quad_x+x]);
            end
          end
          stage4_quad_q[quad_y][quad_x] <= sum;
        end
      end
    end
  end

  // Stage 5: SADs of the level's partitions
  always_ff @(posedge clk_i) begin
    if (stage4_valid_q) begin
      logic [1:0][1:0][SadWidth-1:0] eighth;
      for (int half_y = 0; half_y < 2; half_y++) begin
        for (int half_x = 0; half_x < 2; half_x++) begin
          eighth[half_y][half_x] = SadWidth'(stage4_quad_q[2*half_y][2*half_x]) +
              SadWidth'(stage4_quad_q[2*half_y][2*half_x+1]) +
              SadWidth'(stage4_quad_q[2*half_y+1][2*half_x]) +
              SadWidth'(stage4_quad_q[2*half_y+1][2*half_x+1]);
        end
      end
      unique case (stage4_level_q)
        2'd0: begin
          slot_sad_q[0] <= eighth[0][0] + eighth[0][1] + eighth[1][0] + eighth[1][1];
          slot_sad_q[1] <= '0;
          slot_sad_q[2] <= '0;
          slot_sad_q[3] <= '0;
        end
        2'd1: begin
          slot_sad_q[0] <= eighth[0][0] + eighth[0][1];
          slot_sad_q[1] <= eighth[1][0] + eighth[1][1];
          slot_sad_q[2] <= '0;
          slot_sad_q[3] <= '0;
        end
        2'd2: begin
          slot_sad_q[0] <= eighth[0][0] + eighth[1][0];
          slot_sad_q[1] <= eighth[0][1] + eighth[1][1];
          slot_sad_q[2] <= '0;
          slot_sad_q[3] <= '0;
        end
        default: begin
          slot_sad_q[0] <= eighth[0][0];
          slot_sad_q[1] <= eighth[0][1];
          slot_sad_q[2] <= eighth[1][0];
          slot_sad_q[3] <= eighth[1][1];
        end
      endcase
    end
  end

  assign slot_sad_o = slot_sad_q;

  // Prediction of the reported 16x16 vector
  always_ff @(posedge clk_i) begin
    if (pred_valid_i) begin
      for (int y = 0; y < BlockSize; y++) begin
        for (int x = 0; x < BlockSize; x++) begin
          pred_q[y][x] <= sample (pred_buffer_i, part_t'(Part16x16), x, y, pred_sel_i);
        end
      end
    end
  end

  assign pred_o = pred_q;

`ifndef SYNTHESIS
  localparam int unsigned MaxDiff = 255;
  localparam int unsigned QuadPixels = 16;

  // SAD register stage, followed for the checks
  logic stage5_valid_q;
  logic [1:0] stage5_level_q;
  logic pred_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage5_valid_q <= 1'b0;
      pred_valid_q   <= 1'b0;
    end else begin
      stage5_valid_q <= stage4_valid_q && !flush_i;
      pred_valid_q   <= pred_valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage4_valid_q) stage5_level_q <= stage4_level_q;
  end

  function automatic int unsigned slot_pixels(logic [1:0] level);
    unique case (level)
      2'd0: return BlockSize * BlockSize;
      2'd1, 2'd2: return BlockSize * BlockSize / 2;
      default: return BlockSize * BlockSize / 4;
    endcase
  endfunction

  for (genvar quad_y = 0; quad_y < Quads; quad_y++) begin : gen_quad_row
    for (genvar quad_x = 0; quad_x < Quads; quad_x++) begin : gen_quad
      quad_in_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage4_valid_q && !$isunknown(stage4_quad_q[quad_y][quad_x]) |->
          32'(stage4_quad_q[quad_y][quad_x]) <= MaxDiff * QuadPixels);
    end
  end

  // Slots without a partition at the level stay zero, the others within range
  for (genvar slot = 0; slot < LevelSlots; slot++) begin : gen_slot
    slot_sad_level :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage5_valid_q && !slot_exists(stage5_level_q, slot) |-> slot_sad_q[slot] == '0);

    slot_sad_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage5_valid_q && !$isunknown(slot_sad_q[slot]) |->
        32'(slot_sad_q[slot]) <= MaxDiff * slot_pixels(stage5_level_q));
  end

  level_sum_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage5_valid_q && !$isunknown(slot_sad_q) |->
      32'(slot_sad_q[0]) + 32'(slot_sad_q[1]) + 32'(slot_sad_q[2]) + 32'(slot_sad_q[3]) <=
        MaxDiff * BlockSize * BlockSize);

  // The reported 16x16 vector lies inside the window area, so its prediction is known
  prediction_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pred_valid_q |-> !$isunknown(pred_q));

  // Plane fills: a fill of a copy starts with plane row 0 of its first strip and ends
  // with the last diagonal row of its last strip. Lanes and the prediction read only
  // complete copies, and a shared copy only for the buffer that filled it.
  logic [NumPartitions-1:0][1:0] plane_done_q;
  logic [NumPartitions-1:0] plane_owner_q;

  for (genvar part = 0; part < NumPartitions; part++) begin : gen_fill_track
    for (genvar copy = 0; copy < 2; copy++) begin : gen_copy_track
      logic starts;
      logic ends;
      assign starts = row_write_i && row_part_i == part_t'(part) && !row_strip_i &&
          (!part_double(part) || row_buffer_i == copy) &&
          row_enable_i[FetchRows-1] && row_index_i[FetchRows-1] == 0;
      assign ends = dia_write_i && dia_part_i == part_t'(part) &&
          dia_strip_i == 1'(part_strips(part) - 1) &&
          (!part_double(part) || dia_buffer_i == copy) &&
          dia_enable_i[FetchRows-1] && dia_index_i[FetchRows-1] == row_index_t'(part_height(part));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) plane_done_q[part][copy] <= 1'b0;
        else if (starts) plane_done_q[part][copy] <= 1'b0;
        else if (ends) plane_done_q[part][copy] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) plane_owner_q[part] <= 1'b0;
      else if (row_write_i && row_part_i == part_t'(part)) plane_owner_q[part] <= row_buffer_i;
    end
  end

  for (genvar slot = 0; slot < LevelSlots; slot++) begin : gen_read_checks
    lanes_read_filled_planes :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      lane_valid_i && slot_exists(lane_level_i, slot) |->
        plane_done_q[level_part(lane_level_i, slot)][
            part_double(level_part(lane_level_i, slot)) ? lane_buffer_i : 1'b0] &&
        (part_double(level_part(lane_level_i, slot)) ||
         plane_owner_q[level_part(lane_level_i, slot)] == lane_buffer_i));
  end

  prediction_reads_filled_plane :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    pred_valid_i |-> plane_done_q[Part16x16][pred_buffer_i]);

  lane_level_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_valid_i |-> !$isunknown({lane_level_i, lane_buffer_i}));
`endif

endmodule
