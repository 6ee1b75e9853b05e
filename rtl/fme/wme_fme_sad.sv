// Difference lanes of the half- and quarter-pel passes. Every cycle the 256 lanes
// sample the two even positions of one candidate offset for each partition of one
// level, average them in the next stage with the difference, and reduce the
// differences to the SADs of the level's partitions four cycles later. The planes
// of level 0 live here and those of levels 1 to 3 in two view modules; each source
// registers its own samples, and the next stage ORs the three registers, because a
// source outside the candidate's level holds zero. A separate sampler forms the
// 16x16 prediction at the final vector in two cycles.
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
    input logic                                     lane_valid_i,
    input logic      [          1:0]                lane_level_i,
    input logic                                     lane_buffer_i,
    input view_sel_t [Quadrants-1:0][QuadViews-1:0] lane_view_i,
    input block_t    [          1:0]                cur_i,

    // Partition SADs, four cycles after the candidate
    output logic [LevelSlots-1:0][SadWidth-1:0] slot_sad_o,

    // 16x16 prediction, two cycles after the request; valid and selects come once
    // per quadrant, the selects once per plane copy
    input  logic      [Quadrants-1:0]      pred_valid_i,
    input  logic                           pred_buffer_i,
    input  view_sel_t [Quadrants-1:0][1:0] pred_view_i,
    output block_t                         pred_o
);

  localparam int unsigned Quads = BlockSize / 4;
  localparam int unsigned StripSumWidth = SampleWidth + 5;

  int_plane_t int_plane[2][NumPartitions];
  hor_plane_t hor_plane[2][NumPartitions];
  ver_plane_t ver_plane[2][NumPartitions];
  dia_plane_t dia_plane[2][NumPartitions];

  logic stage2_valid_q;
  logic [1:0] stage2_level_q;
  // Buffer select of the current block, one copy per quadrant
  (* keep *) logic [Quadrants-1:0] stage2_buffer_q;
  block_t level0_first_q;
  block_t level0_second_q;

  logic stage3_valid_q;
  logic [1:0] stage3_level_q;
  logic [BlockSize-1:0][BlockSize-1:0][SampleWidth-1:0] stage3_diff_q;

  // Sums over 8x4 strips, two per quadrant
  logic stage4_valid_q;
  logic [1:0] stage4_level_q;
  logic [Quads-1:0][1:0][StripSumWidth-1:0] stage4_strip_q;

  logic [LevelSlots-1:0][SadWidth-1:0] slot_sad_q;
  block_t pred_first_q;
  block_t pred_second_q;
  logic [Quadrants-1:0] pred_average_q;
  block_t pred_q;

  // Plane storage of level 0; wme_fme_views holds the planes of the other levels
  for (genvar part = 0; part < NumPartitions; part++) begin : gen_part
    localparam int unsigned Copies = (part == Part16x16) ? 2 : 0;

    for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy
      logic selected_rows;
      logic selected_dia;
      assign selected_rows = row_write_i && (row_buffer_i == copy) &&
          (row_part_i == part_t'(part));
      assign selected_dia = dia_write_i && (dia_buffer_i == copy) &&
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

    for (genvar copy = Copies; copy < 2; copy++) begin : gen_empty
      assign int_plane[copy][part] = '0;
      assign hor_plane[copy][part] = '0;
      assign ver_plane[copy][part] = '0;
      assign dia_plane[copy][part] = '0;
    end
  end

  // One even position of a view at lane (x, y) of the partition; an inactive view
  // gives zero. A half-pel index (0 to 4) steps 0, 1 or 2 whole samples in the
  // integer rows or columns and 0 or 1 in the half ones, and each read is written
  // with its own step so that it takes exactly the positions an index can name.
  function automatic pixel_t pick(logic copy, part_t part, int unsigned x, int unsigned y,
                                  logic active, logic [SelWidth-1:0] row,
                                  logic [SelWidth-1:0] col);
    int unsigned int_row;
    int unsigned int_col;
    int unsigned half_row;
    int unsigned half_col;
    if (!active) return '0;
    int_row  = y + (row[2] ? 2 : int'(row[1]));
    int_col  = x + (col[2] ? 2 : int'(col[1]));
    half_row = y + int'(row[1]);
    half_col = x + int'(col[1]);
    unique case ({
      row[0], col[0]
    })
      2'b00:   return int_plane[copy][part][int_row][int_col];
      2'b01:   return hor_plane[copy][part][int_row][half_col];
      2'b10:   return ver_plane[copy][part][half_row][int_col];
      default: return dia_plane[copy][part][half_row][half_col];
    endcase
  endfunction

  function automatic pixel_t average(pixel_t first, pixel_t second);
    logic [SampleWidth:0] sum;
    sum = (SampleWidth + 1)'(first) + (SampleWidth + 1)'(second) + 1'b1;
    return pixel_t'(sum >> 1);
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
      stage2_buffer_q <= {Quadrants{lane_buffer_i}};
    end
  end

  // Registered samples of levels 1 to 3
  block_t [1:0] views_first;
  block_t [1:0] views_second;

  wme_fme_views_level1 u_views_level1 (
      .clk_i       (clk_i),
      .row_write_i (row_write_i),
      .row_buffer_i(row_buffer_i),
      .row_part_i  (row_part_i),
      .row_strip_i (row_strip_i),
      .row_enable_i(row_enable_i),
      .row_index_i (row_index_i),
      .int_rows_i  (int_rows_i),
      .hor_rows_i  (hor_rows_i),
      .ver_enable_i(ver_enable_i),
      .ver_index_i (ver_index_i),
      .ver_rows_i  (ver_rows_i),
      .dia_write_i (dia_write_i),
      .dia_buffer_i(dia_buffer_i),
      .dia_part_i  (dia_part_i),
      .dia_strip_i (dia_strip_i),
      .dia_enable_i(dia_enable_i),
      .dia_index_i (dia_index_i),
      .dia_rows_i  (dia_rows_i),
      .lane_valid_i(lane_valid_i),
      .lane_view_i (lane_view_i),
      .first_o     (views_first[0]),
      .second_o    (views_second[0])
  );

  wme_fme_views_levels23 u_views_levels23 (
      .clk_i       (clk_i),
      .row_write_i (row_write_i),
      .row_buffer_i(row_buffer_i),
      .row_part_i  (row_part_i),
      .row_strip_i (row_strip_i),
      .row_enable_i(row_enable_i),
      .row_index_i (row_index_i),
      .int_rows_i  (int_rows_i),
      .hor_rows_i  (hor_rows_i),
      .ver_enable_i(ver_enable_i),
      .ver_index_i (ver_index_i),
      .ver_rows_i  (ver_rows_i),
      .dia_write_i (dia_write_i),
      .dia_buffer_i(dia_buffer_i),
      .dia_part_i  (dia_part_i),
      .dia_strip_i (dia_strip_i),
      .dia_enable_i(dia_enable_i),
      .dia_index_i (dia_index_i),
      .dia_rows_i  (dia_rows_i),
      .lane_valid_i(lane_valid_i),
      .lane_view_i (lane_view_i),
      .first_o     (views_first[1]),
      .second_o    (views_second[1])
  );

  // Samples of level 0. The selects of a lane's quadrant are all it needs, and
  // views of other levels and copies are inactive.
  for (genvar y = 0; y < BlockSize; y++) begin : gen_lane_row
    for (genvar x = 0; x < BlockSize; x++) begin : gen_lane
      localparam int unsigned Quad = (y / QuadSize) * 2 + x / QuadSize;

      pixel_t first;
      pixel_t second;

      always_comb begin
        first  = '0;
        second = '0;
        for (int view = 0; view < QuadViews; view++) begin
          if (view_level(view) == 2'd0) begin
            first |= pick(view_copy(view), part_t'(Part16x16), x, y, lane_view_i[Quad][view].active,
                          lane_view_i[Quad][view].sel.row1, lane_view_i[Quad][view].sel.col1);
            second |= pick(view_copy(view), part_t'(Part16x16), x, y, lane_view_i[Quad][view].active,
                           lane_view_i[Quad][view].sel.row2, lane_view_i[Quad][view].sel.col2);
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (lane_valid_i) begin
          level0_first_q[y][x]  <= first;
          level0_second_q[y][x] <= second;
        end
      end
    end
  end

  // Samples of the candidate's level; the other sources hold zero
  block_t stage2_first;
  block_t stage2_second;

  assign stage2_first  = level0_first_q | views_first[0] | views_first[1];
  assign stage2_second = level0_second_q | views_second[0] | views_second[1];

  // Stage 3: averages and absolute differences. The OR of the sources leaves the
  // stage no room for pair sums, so stage 4 adds all 32 differences of a strip.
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
          current = cur_i[stage2_buffer_q[(y/QuadSize)*2+x/QuadSize]][y][x];
          predicted = average(stage2_first[y][x], stage2_second[y][x]);
          stage3_diff_q[y][x] <= (current > predicted) ? current - predicted : predicted - current;
        end
      end
    end
  end

  // Stage 4: 8x4 strip sums; every partition is a union of strips
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage4_valid_q <= 1'b0;
    else if (flush_i) stage4_valid_q <= 1'b0;
    else stage4_valid_q <= stage3_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (stage3_valid_q) begin
      stage4_level_q <= stage3_level_q;
      for (int strip_y = 0; strip_y < Quads; strip_y++) begin
        for (int strip_x = 0; strip_x < 2; strip_x++) begin
          logic [StripSumWidth-1:0] sum;
          sum = '0;
          for (int y = 4 * strip_y; y < 4 * strip_y + 4; y++) begin
            for (int x = 8 * strip_x; x < 8 * strip_x + 8; x++) begin
              sum += StripSumWidth'(stage3_diff_q[y][x]);
            end
          end
          stage4_strip_q[strip_y][strip_x] <= sum;
        end
      end
    end
  end

  // Stage 5: SADs of the level's partitions. Each slot sums its strips in one tree
  // rather than through the 8x8 sums, to keep the stage short.
  always_ff @(posedge clk_i) begin
    if (stage4_valid_q) begin
      for (int slot = 0; slot < LevelSlots; slot++) begin
        logic [SadWidth-1:0] sum;
        sum = '0;
        for (int strip_y = 0; strip_y < Quads; strip_y++) begin
          for (int strip_x = 0; strip_x < 2; strip_x++) begin
            logic member;
            member = slot_exists(stage4_level_q, slot) &&
                (lane_slot(stage4_level_q, 8 * strip_x, 4 * strip_y) == slot);
            if (member) sum += SadWidth'(stage4_strip_q[strip_y][strip_x]);
          end
        end
        slot_sad_q[slot] <= sum;
      end
    end
  end

  assign slot_sad_o = slot_sad_q;

  // Prediction of the reported 16x16 vector
  for (genvar y = 0; y < BlockSize; y++) begin : gen_pred_row
    for (genvar x = 0; x < BlockSize; x++) begin : gen_pred
      localparam int unsigned Quad = (y / QuadSize) * 2 + x / QuadSize;

      pixel_t first;
      pixel_t second;

      always_comb begin
        first  = '0;
        second = '0;
        for (int copy = 0; copy < 2; copy++) begin
          first |= pick(1'(copy), part_t'(Part16x16), x, y, pred_view_i[Quad][copy].active,
                        pred_view_i[Quad][copy].sel.row1, pred_view_i[Quad][copy].sel.col1);
          second |= pick(1'(copy), part_t'(Part16x16), x, y, pred_view_i[Quad][copy].active,
                         pred_view_i[Quad][copy].sel.row2, pred_view_i[Quad][copy].sel.col2);
        end
      end

      always_ff @(posedge clk_i) begin
        if (pred_valid_i[Quad]) begin
          pred_first_q[y][x]  <= first;
          pred_second_q[y][x] <= second;
        end
        if (pred_average_q[Quad]) pred_q[y][x] <= average(pred_first_q[y][x], pred_second_q[y][x]);
      end
    end
  end

  // The average of the prediction follows its samples a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pred_average_q <= '0;
    else if (flush_i) pred_average_q <= '0;
    else pred_average_q <= pred_valid_i;
  end

  assign pred_o = pred_q;

`ifndef SYNTHESIS
  localparam int unsigned MaxDiff = 2 ** SampleWidth - 1;
  localparam int unsigned StripPixels = 32;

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
      pred_valid_q   <= pred_average_q[0] && !flush_i;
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

  for (genvar strip_y = 0; strip_y < Quads; strip_y++) begin : gen_strip_row
    for (genvar strip_x = 0; strip_x < 2; strip_x++) begin : gen_strip
      strip_in_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage4_valid_q && !$isunknown(stage4_strip_q[strip_y][strip_x]) |->
          32'(stage4_strip_q[strip_y][strip_x]) <= MaxDiff * StripPixels);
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
    pred_valid_i[0] |-> plane_done_q[Part16x16][pred_buffer_i]);

  // The prediction of each quadrant reads the filled copy alone
  for (genvar quad = 0; quad < Quadrants; quad++) begin : gen_pred_checks
    prediction_selects_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_valid_i[quad] |-> pred_view_i[quad][pred_buffer_i].active &&
        !pred_view_i[quad][!pred_buffer_i].active);
  end

  // Each source holds zero outside its own level, which the OR of stage 3 needs
  level0_zero_elsewhere :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage2_valid_q && stage2_level_q != 2'd0 |-> level0_first_q == '0 && level0_second_q == '0);

  level1_view_zero_elsewhere :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage2_valid_q && stage2_level_q != 2'd1 |-> views_first[0] == '0 && views_second[0] == '0);

  levels23_view_zero_elsewhere :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage2_valid_q && stage2_level_q < 2'd2 |-> views_first[1] == '0 && views_second[1] == '0);

  stage2_buffer_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage2_valid_q |-> stage2_buffer_q == '0 || stage2_buffer_q == '1);

  lane_level_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_valid_i |-> !$isunknown({lane_level_i, lane_buffer_i}));
`endif

endmodule
