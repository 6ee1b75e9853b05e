// Separable interpolation of the fetched reference rows. Each window read brings
// four rows of 24 pixels; we filter them horizontally at once and vertically
// against the seven rows before them, so every read completes four rows of the
// integer, horizontal, vertical and diagonal planes of its partition. The
// diagonal plane filters the unrounded horizontal sums two stages later.
module wme_fme_filter
  import wme_pkg::*;
  import wme_fme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic [NumTaps-1:0][TapWidth-1:0] taps_i,
    input logic [3:0] shift_i,
    input logic [3:0] length_i,

    // Window data with its tag
    input logic        read_valid_i,
    input fetch_tag_t  read_tag_i,
    input fme_region_t read_data_i,

    // Integer, horizontal and vertical rows
    output logic                                    row_write_o,
    output logic                                    row_buffer_o,
    output part_t                                   row_part_o,
    output logic       [FetchRows-1:0]              row_enable_o,
    output row_index_t [FetchRows-1:0]              row_index_o,
    output pixel_t     [FetchRows-1:0][ IntDim-1:0] int_rows_o,
    output pixel_t     [FetchRows-1:0][HalfDim-1:0] hor_rows_o,
    output logic       [FetchRows-1:0]              ver_enable_o,
    output row_index_t [FetchRows-1:0]              ver_index_o,
    output pixel_t     [FetchRows-1:0][ IntDim-1:0] ver_rows_o,

    // Diagonal rows
    output logic                                    dia_write_o,
    output logic                                    dia_buffer_o,
    output part_t                                   dia_part_o,
    output logic       [FetchRows-1:0]              dia_enable_o,
    output row_index_t [FetchRows-1:0]              dia_index_o,
    output pixel_t     [FetchRows-1:0][HalfDim-1:0] dia_rows_o,

    // Last read of a search has left the filter
    output logic done_o,
    output logic done_buffer_o,

    output logic busy_o
);

  localparam int unsigned WindowRows = HistoryRows + FetchRows;
  localparam int unsigned ProductWidth = 2 * TapWidth;
  localparam int unsigned DiaProductWidth = HrawWidth + TapWidth;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [DiaProductWidth-1:0] dia_product_t;
  typedef logic signed [HrawWidth-1:0] hraw_t;
  typedef logic signed [DrawWidth-1:0] draw_t;

  logic [NumTaps-1:0] tap_used;
  logic [3:0] half_length;

  logic stage1_valid_q;
  fetch_tag_t stage1_tag_q;
  pixel_t [FetchRows-1:0][FetchCols-1:0] stage1_rows_q;
  pixel_t [HistoryRows-1:0][FetchCols-1:0] pixel_history_q;
  pixel_t [WindowRows-1:0][FetchCols-1:0] pixel_window;

  logic stage2_valid_q;
  fetch_tag_t stage2_tag_q;
  product_t [FetchRows-1:0][HalfDim-1:0][NumTaps-1:0] stage2_hor_q;
  product_t [FetchRows-1:0][IntDim-1:0][NumTaps-1:0] stage2_ver_q;
  pixel_t [FetchRows-1:0][IntDim-1:0] stage2_int_q;

  logic stage3_valid_q;
  fetch_tag_t stage3_tag_q;
  hraw_t [FetchRows-1:0][HalfDim-1:0] stage3_hraw_q;
  hraw_t [FetchRows-1:0][IntDim-1:0] stage3_vraw_q;
  pixel_t [FetchRows-1:0][IntDim-1:0] stage3_int_q;
  hraw_t [HistoryRows-1:0][HalfDim-1:0] hraw_history_q;
  hraw_t [WindowRows-1:0][HalfDim-1:0] hraw_window;

  logic stage4_valid_q;
  fetch_tag_t stage4_tag_q;
  dia_product_t [FetchRows-1:0][HalfDim-1:0][NumTaps-1:0] stage4_dia_q;

  logic stage5_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the row shift is spent in stage 1
  fetch_tag_t stage5_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  draw_t [FetchRows-1:0][HalfDim-1:0] stage5_draw_q;

  // Taps outside the filter length count as zero
  assign half_length = ((length_i >> 1) > 4'd4) ? 4'd4 : ((length_i >> 1) == 4'd0) ? 4'd1 :
      length_i >> 1;

  always_comb begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      tap_used[tap] = (tap >= 4 - int'(half_length)) && (tap <= 3 + int'(half_length));
    end
  end

  function automatic pixel_t round_clip(draw_t value, logic [4:0] shift);
    draw_t rounded;
    rounded = (shift == '0) ? value : (value + (draw_t'(1) <<< (shift - 1'b1))) >>> shift;
    if (rounded < 0) return '0;
    if (rounded > 255) return 8'd255;
    return pixel_t'(rounded);
  endfunction

  // Stage 1: rows aligned to the requested rows after the row clamp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage1_valid_q <= 1'b0;
    else if (flush_i) stage1_valid_q <= 1'b0;
    else stage1_valid_q <= read_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      stage1_tag_q <= read_tag_i;
      for (int row = 0; row < FetchRows; row++) begin
        int source;
        source = row - int'(read_tag_i.shift);
        if (source < 0) source = 0;
        if (source > FetchRows - 1) source = FetchRows - 1;
        stage1_rows_q[row] <= read_data_i[source];
      end
    end
  end

  always_comb begin
    for (int row = 0; row < HistoryRows; row++) pixel_window[row] = pixel_history_q[row];
    for (int row = 0; row < FetchRows; row++) pixel_window[HistoryRows+row] = stage1_rows_q[row];
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      for (int row = 0; row < HistoryRows; row++) begin
        pixel_history_q[row] <= pixel_window[row+FetchRows];
      end
    end
  end

  // Stage 2: tap products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage2_valid_q <= 1'b0;
    else if (flush_i) stage2_valid_q <= 1'b0;
    else stage2_valid_q <= stage1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      stage2_tag_q <= stage1_tag_q;
      for (int row = 0; row < FetchRows; row++) begin
        for (int col = 0; col < HalfDim; col++) begin
          for (int tap = 0; tap < NumTaps; tap++) begin
            pixel_t pixel;
            pixel = tap_used[tap] ? stage1_rows_q[row][col+tap] : '0;
            stage2_hor_q[row][col][tap] <= product_t'($signed(
                {1'b0, pixel}
            )) * product_t'($signed(
                taps_i[tap]
            ));
          end
        end
        for (int col = 0; col < IntDim; col++) begin
          stage2_int_q[row][col] <= stage1_rows_q[row][col+FilterMargin-1];
          for (int tap = 0; tap < NumTaps; tap++) begin
            pixel_t pixel;
            pixel = tap_used[tap] ? pixel_window[row+tap][col+FilterMargin-1] : '0;
            stage2_ver_q[row][col][tap] <= product_t'($signed(
                {1'b0, pixel}
            )) * product_t'($signed(
                taps_i[tap]
            ));
          end
        end
      end
    end
  end

  // Stage 3: sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage3_valid_q <= 1'b0;
    else if (flush_i) stage3_valid_q <= 1'b0;
    else stage3_valid_q <= stage2_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (stage2_valid_q) begin
      stage3_tag_q <= stage2_tag_q;
      stage3_int_q <= stage2_int_q;
      for (int row = 0; row < FetchRows; row++) begin
        for (int col = 0; col < HalfDim; col++) begin
          hraw_t sum;
          sum = '0;
          for (int tap = 0; tap < NumTaps; tap++) sum += hraw_t'(stage2_hor_q[row][col][tap]);
          stage3_hraw_q[row][col] <= sum;
        end
        for (int col = 0; col < IntDim; col++) begin
          hraw_t sum;
          sum = '0;
          for (int tap = 0; tap < NumTaps; tap++) sum += hraw_t'(stage2_ver_q[row][col][tap]);
          stage3_vraw_q[row][col] <= sum;
        end
      end
    end
  end

  always_comb begin
    for (int row = 0; row < HistoryRows; row++) hraw_window[row] = hraw_history_q[row];
    for (int row = 0; row < FetchRows; row++) hraw_window[HistoryRows+row] = stage3_hraw_q[row];
  end

  always_ff @(posedge clk_i) begin
    if (stage3_valid_q) begin
      for (int row = 0; row < HistoryRows; row++) begin
        hraw_history_q[row] <= hraw_window[row+FetchRows];
      end
    end
  end

  // Integer, horizontal and vertical rows leave from stage 3
  assign row_write_o  = stage3_valid_q;
  assign row_buffer_o = stage3_tag_q.buffer;
  assign row_part_o   = stage3_tag_q.part;

  always_comb begin
    for (int row = 0; row < FetchRows; row++) begin
      int plane_row;
      int ver_row;
      plane_row = FetchRows * int'(stage3_tag_q.read) + row - (FilterMargin - 1);
      ver_row = FetchRows * int'(stage3_tag_q.read) + row - HistoryRows;
      row_enable_o[row] = (plane_row >= 0) && (plane_row < IntDim);
      row_index_o[row] = row_index_t'(plane_row);
      ver_enable_o[row] = (ver_row >= 0) && (ver_row < HalfDim);
      ver_index_o[row] = row_index_t'(ver_row);
      int_rows_o[row] = stage3_int_q[row];
      for (int col = 0; col < HalfDim; col++) begin
        hor_rows_o[row][col] = round_clip(draw_t'(stage3_hraw_q[row][col]), {1'b0, shift_i});
      end
      for (int col = 0; col < IntDim; col++) begin
        ver_rows_o[row][col] = round_clip(draw_t'(stage3_vraw_q[row][col]), {1'b0, shift_i});
      end
    end
  end

  // Stage 4: diagonal products of the unrounded horizontal sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage4_valid_q <= 1'b0;
    else if (flush_i) stage4_valid_q <= 1'b0;
    else stage4_valid_q <= stage3_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (stage3_valid_q) begin
      stage4_tag_q <= stage3_tag_q;
      for (int row = 0; row < FetchRows; row++) begin
        for (int col = 0; col < HalfDim; col++) begin
          for (int tap = 0; tap < NumTaps; tap++) begin
            hraw_t value;
            value = tap_used[tap] ? hraw_window[row+tap][col] : '0;
            stage4_dia_q[row][col][tap] <= dia_product_t'(value) * dia_product_t'($signed(
                taps_i[tap]
            ));
          end
        end
      end
    end
  end

  // Stage 5: diagonal sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage5_valid_q <= 1'b0;
    else if (flush_i) stage5_valid_q <= 1'b0;
    else stage5_valid_q <= stage4_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (stage4_valid_q) begin
      stage5_tag_q <= stage4_tag_q;
      for (int row = 0; row < FetchRows; row++) begin
        for (int col = 0; col < HalfDim; col++) begin
          draw_t sum;
          sum = '0;
          for (int tap = 0; tap < NumTaps; tap++) sum += draw_t'(stage4_dia_q[row][col][tap]);
          stage5_draw_q[row][col] <= sum;
        end
      end
    end
  end

  assign dia_write_o  = stage5_valid_q;
  assign dia_buffer_o = stage5_tag_q.buffer;
  assign dia_part_o   = stage5_tag_q.part;

  always_comb begin
    for (int row = 0; row < FetchRows; row++) begin
      int ver_row;
      ver_row = FetchRows * int'(stage5_tag_q.read) + row - HistoryRows;
      dia_enable_o[row] = (ver_row >= 0) && (ver_row < HalfDim);
      dia_index_o[row] = row_index_t'(ver_row);
      for (int col = 0; col < HalfDim; col++) begin
        dia_rows_o[row][col] = round_clip(stage5_draw_q[row][col], {shift_i, 1'b0});
      end
    end
  end

  assign done_o = stage5_valid_q && stage5_tag_q.last;
  assign done_buffer_o = stage5_tag_q.buffer;
  assign busy_o = stage1_valid_q || stage2_valid_q || stage3_valid_q || stage4_valid_q ||
      stage5_valid_q;

`ifndef SYNTHESIS
  shift_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i |-> read_tag_i.shift >= -4 && read_tag_i.shift <= 4);
`endif

endmodule
