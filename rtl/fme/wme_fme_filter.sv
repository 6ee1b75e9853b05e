// Separable interpolation of the fetched reference rows, one 8-column strip of a
// partition at a time. Each window read brings four rows, of which we filter the
// first 16 pixels horizontally at once and vertically against the seven rows before
// them, so every read completes four rows of the integer, horizontal, vertical and
// diagonal planes of its strip (112 interpolated samples). The diagonal plane
// filters the unrounded horizontal sums two stages later. Every
// filter sum is a carry-save tree over the partial products of its eight taps, so
// only the sum and carry are registered. The next stage adds them together with the
// rounding term, shifts, clips to the depth of the row's own search and registers
// the sample, because the samples have a whole cycle of wire ahead of them to the
// planes.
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
    /* verilator lint_off UNUSEDSIGNAL */  // a strip needs 16 of the 24 columns
    input fme_region_t read_data_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Integer, horizontal and vertical rows
    output logic                                      row_write_o,
    output logic                                      row_buffer_o,
    output part_t                                     row_part_o,
    output logic                                      row_strip_o,
    output logic       [FetchRows-1:0]                row_enable_o,
    output row_index_t [FetchRows-1:0]                row_index_o,
    output pixel_t     [FetchRows-1:0][ StripInt-1:0] int_rows_o,
    output pixel_t     [FetchRows-1:0][StripHalf-1:0] hor_rows_o,
    output logic       [FetchRows-1:0]                ver_enable_o,
    output row_index_t [FetchRows-1:0]                ver_index_o,
    output pixel_t     [FetchRows-1:0][ StripInt-1:0] ver_rows_o,

    // Diagonal rows
    output logic                                      dia_write_o,
    output logic                                      dia_buffer_o,
    output part_t                                     dia_part_o,
    output logic                                      dia_strip_o,
    output logic       [FetchRows-1:0]                dia_enable_o,
    output row_index_t [FetchRows-1:0]                dia_index_o,
    output pixel_t     [FetchRows-1:0][StripHalf-1:0] dia_rows_o,

    output logic busy_o
);

  localparam int unsigned WindowRows = HistoryRows + FetchRows;
  localparam int unsigned PixelWidth = $bits(pixel_t);
  localparam int unsigned NarrowDepth = 8;
  // One partial product per tap bit in both sums, reduced by 4:2 compressors
  localparam int unsigned Operands = NumTaps * TapWidth;
  localparam int unsigned CompressLevels = $clog2(Operands) - 1;
  // A horizontal or vertical sum plus its rounding term needs one bit more than the sum
  localparam int unsigned PairWidth = HrawWidth + 1;
  // Eight products of a horizontal sum and a tap
  localparam int unsigned DiaSumWidth = HrawWidth + TapWidth + $clog2(NumTaps);

  typedef logic signed [HrawWidth-1:0] hraw_t;
  typedef logic signed [PairWidth-1:0] pair_sum_t;
  typedef logic signed [DiaSumWidth-1:0] dia_sum_t;
  typedef logic signed [DrawWidth-1:0] draw_t;
  typedef logic [TapWidth-1:0] tap_t;
  typedef draw_t [Operands-1:0] operands_t;
  typedef logic [$clog2(NumTaps+1)-1:0] negated_count_t;

  // The top-bit product of every pixel tap is 2^17 and every sample partial product
  // 2^20 too large, times its shift; these constants take the excess off, modulo the
  // sum width
  localparam longint PixelExcessSum =
      longint'(NumTaps) * (longint'(1) << (PixelWidth + TapWidth - 1));
  localparam longint SampleExcessSum =
      longint'(NumTaps) * ((longint'(1) << TapWidth) - 1) * (longint'(1) << (HrawWidth - 1));
  localparam draw_t PixelExcess =
      draw_t'(-PixelExcessSum) & draw_t'((longint'(1) << PairWidth) - 1);
  localparam draw_t SampleExcess =
      draw_t'(-SampleExcessSum) & draw_t'((longint'(1) << DiaSumWidth) - 1);

  typedef struct packed {
    draw_t carry;
    draw_t sum;
  } draw_pair_t;

  typedef struct packed {
    pair_sum_t carry;
    pair_sum_t sum;
  } pixel_pair_t;

  typedef struct packed {
    dia_sum_t carry;
    dia_sum_t sum;
  } dia_pair_t;

  // Rounding of a sum: the shift s, and 2^(s-1) as one flag for each s from 1 to
  // 15. The diagonal sums shift by 2s.
  localparam int unsigned ShiftWidth = 4;
  localparam int unsigned HalfWidth = 2 ** ShiftWidth - 1;
  localparam int unsigned RoundWidth = 2 * HalfWidth;

  typedef struct packed {
    logic [ShiftWidth-1:0] shift;
    logic [HalfWidth-1:0]  half;
  } round_t;

  typedef tap_t [NumTaps-1:0] taps_t;

  typedef struct packed {
    taps_t taps;
    negated_count_t negated;
  } weights_t;

  typedef struct packed {
    weights_t weights;
    round_t   round;
  } settings_t;

  logic [NumTaps-1:0] tap_used;
  logic [3:0] half_length;
  settings_t settings;
  settings_t settings_q;

  weights_t [FetchRows-1:0] stage2_weights;
  weights_t [FetchRows-1:0] stage4_weights;
  round_t [FetchRows-1:0] hor_round;
  round_t [FetchRows-1:0] ver_round;
  round_t [FetchRows-1:0] dia_round;

  logic stage1_valid_q;
  fetch_tag_t stage1_tag_q;
  pixel_t [FetchRows-1:0][StripInputCols-1:0] stage1_rows_q;
  pixel_t [HistoryRows-1:0][StripInputCols-1:0] pixel_history_q;
  pixel_t [WindowRows-1:0][StripInputCols-1:0] pixel_window;

  logic stage2_valid_q;
  fetch_tag_t stage2_tag_q;
  pixel_pair_t [FetchRows-1:0][StripHalf-1:0] stage2_hor_q;
  pixel_pair_t [FetchRows-1:0][StripInt-1:0] stage2_ver_q;
  pixel_t [FetchRows-1:0][StripInt-1:0] stage2_int_q;

  logic stage3_valid_q;
  fetch_tag_t stage3_tag_q;
  hraw_t [FetchRows-1:0][StripHalf-1:0] stage3_hraw_q;
  pixel_t [FetchRows-1:0][StripHalf-1:0] stage3_hor_q;
  pixel_t [FetchRows-1:0][StripInt-1:0] stage3_ver_q;
  pixel_t [FetchRows-1:0][StripInt-1:0] stage3_int_q;
  hraw_t [HistoryRows-1:0][StripHalf-1:0] hraw_history_q;
  hraw_t [WindowRows-1:0][StripHalf-1:0] hraw_window;

  logic stage4_valid_q;
  fetch_tag_t stage4_tag_q;
  dia_pair_t [FetchRows-1:0][StripHalf-1:0] stage4_dia_q;

  logic stage5_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the row shift is spent in stage 1, the last flag in fme
  fetch_tag_t stage5_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pixel_t [FetchRows-1:0][StripHalf-1:0] stage5_dia_q;

  // Taps outside the filter length count as zero, all of them below length 2
  assign half_length = length_i >> 1;

  always_comb begin
    settings.weights.negated = '0;
    for (int tap = 0; tap < NumTaps; tap++) begin
      tap_used[tap] = (tap >= 4 - int'(half_length)) && (tap <= 3 + int'(half_length));
      settings.weights.taps[tap] = tap_used[tap] ? taps_i[tap] : '0;
      settings.weights.negated += negated_count_t'(settings.weights.taps[tap][TapWidth-1]);
    end
    settings.round.shift = shift_i;
    settings.round.half  = '0;
    if (shift_i != '0) settings.round.half[shift_i-1] = 1'b1;
  end

  // The settings come from a port that reaches every filter tree and every
  // rounding of the unit, which is far too wide a fan-out for the slow corner. We
  // register them once at the port and again in one copy per row and stage, each
  // loaded every clock and placed by its readers. The two clocks of delay do not
  // matter because the filter may change only while the block is idle. Every copy
  // is marked keep, as synthesis may otherwise join equal registers into one.
  always_ff @(posedge clk_i) begin
    settings_q <= settings;
  end

  for (genvar row = 0; row < FetchRows; row++) begin : gen_row_settings
    (* keep *) weights_t stage2_weights_q;
    (* keep *) weights_t stage4_weights_q;
    (* keep *) round_t hor_round_q;
    (* keep *) round_t ver_round_q;
    (* keep *) round_t dia_round_q;

    always_ff @(posedge clk_i) begin
      stage2_weights_q <= settings_q.weights;
      stage4_weights_q <= settings_q.weights;
      hor_round_q <= settings_q.round;
      ver_round_q <= settings_q.round;
      dia_round_q <= settings_q.round;
    end

    assign stage2_weights[row] = stage2_weights_q;
    assign stage4_weights[row] = stage4_weights_q;
    assign hor_round[row] = hor_round_q;
    assign ver_round[row] = ver_round_q;
    assign dia_round[row] = dia_round_q;
  end

  // 4:2 compressor levels, from the operands to one sum and carry pair
  function automatic draw_pair_t compress(operands_t operands);
    operands_t values;
    values = operands;
    for (int level = 0; level < CompressLevels; level++) begin
      for (int group = 0; group < (Operands >> (level + 2)); group++) begin
        draw_t first;
        draw_t second;
        draw_t third;
        draw_t fourth;
        draw_t sum_first;
        draw_t carry_first;
        first = values[4*group];
        second = values[4*group+1];
        third = values[4*group+2];
        fourth = values[4*group+3];
        sum_first = first ^ second ^ third;
        carry_first = ((first & second) | (first & third) | (second & third)) << 1;
        values[2*group] = sum_first ^ carry_first ^ fourth;
        values[2*group+1] = ((sum_first & carry_first) | (sum_first & fourth) |
                             (carry_first & fourth)) << 1;
      end
    end
    return '{carry: values[1], sum: values[0]};
  endfunction

  // Partial products of unsigned pixels and signed taps, one per tap bit, so that a
  // wider pixel widens the products but keeps their number. The top tap bit weighs
  // minus 2^7, so its product takes the inverted pixel with ones in the seven free
  // bits below it, plus a bit above the pixel that is set unless the tap is
  // negative, which makes that product 2^17 too large for every tap. The missing
  // ones, one per negative tap, ride in the free low bits of the tap 0 bit 6
  // product, and the excess constant in free high bits of the first.
  function automatic pixel_pair_t pixel_sum(pixel_t [NumTaps-1:0] pixels, weights_t weights);
    operands_t operands;
    draw_pair_t pair;
    for (int tap = 0; tap < NumTaps; tap++) begin
      for (int bit_index = 0; bit_index < TapWidth; bit_index++) begin
        logic [PixelWidth:0] product;
        draw_t low_ones;
        product  = '0;
        low_ones = '0;
        if (bit_index == TapWidth - 1) begin
          product[PixelWidth] = !weights.taps[tap][bit_index];
          if (weights.taps[tap][bit_index]) begin
            product[PixelWidth-1:0] = ~pixels[tap];
            low_ones = draw_t'(2 ** (TapWidth - 1) - 1);
          end
        end else if (weights.taps[tap][bit_index]) begin
          product[PixelWidth-1:0] = pixels[tap];
        end
        operands[tap*TapWidth+bit_index] = (draw_t'(product) << bit_index) | low_ones;
      end
    end
    operands[0] = operands[0] | PixelExcess;
    operands[TapWidth-2] = operands[TapWidth-2] | draw_t'(weights.negated);
    pair = compress(operands);
    return '{carry: pair_sum_t'(pair.carry), sum: pair_sum_t'(pair.sum)};
  endfunction

  // Partial products of signed horizontal sums and signed taps, one per tap bit,
  // in the same form. The top tap bit weighs minus 2^7, so its product takes the
  // inverted sum with ones in the seven free bits below it, and the missing ones,
  // one per negative tap, ride in the free low bits of the tap 0 bit 6 product.
  function automatic dia_pair_t sample_sum(hraw_t [NumTaps-1:0] samples,
                                           tap_t [NumTaps-1:0] weights, negated_count_t negated);
    operands_t operands;
    draw_pair_t pair;
    for (int tap = 0; tap < NumTaps; tap++) begin
      for (int bit_index = 0; bit_index < TapWidth; bit_index++) begin
        hraw_t product;
        draw_t low_ones;
        product = '0;
        low_ones = '0;
        if (weights[tap][bit_index]) begin
          product = (bit_index == TapWidth - 1) ? ~samples[tap] : samples[tap];
          if (bit_index == TapWidth - 1) low_ones = draw_t'(2 ** (TapWidth - 1) - 1);
        end
        product[HrawWidth-1] = !product[HrawWidth-1];
        operands[tap*TapWidth+bit_index] = (draw_t'(unsigned'(product)) << bit_index) | low_ones;
      end
    end
    operands[0] = operands[0] | SampleExcess;
    operands[TapWidth-2] = operands[TapWidth-2] | draw_t'(negated);
    pair = compress(operands);
    return '{carry: dia_sum_t'(pair.carry), sum: dia_sum_t'(pair.sum)};
  endfunction

  // 2^(2s-1) from the flags of 2^(s-1)
  function automatic logic [RoundWidth-1:0] double_half(logic [HalfWidth-1:0] half);
    logic [RoundWidth-1:0] spread;
    spread = '0;
    for (int index = 0; index < HalfWidth; index++) spread[2*index+1] = half[index];
    return spread;
  endfunction

  // Sum, carry and rounding term in one 3:2 step and one carry-propagate add
  function automatic draw_t add_three(draw_t first, draw_t second, draw_t third);
    draw_t sum;
    draw_t carry;
    sum   = first ^ second ^ third;
    carry = ((first & second) | (first & third) | (second & third)) << 1;
    return sum + carry;
  endfunction

  function automatic draw_t pixel_shifted(pixel_pair_t pair, round_t round);
    pair_sum_t total;
    total = pair_sum_t'(add_three(draw_t'(unsigned'(pair.sum)), draw_t'(unsigned'(pair.carry)),
                                  draw_t'(round.half)));
    return draw_t'(total) >>> round.shift;
  endfunction

  // The total keeps the width of the diagonal sum, which holds it exactly even with
  // the rounding term of s = 15
  function automatic draw_t diagonal_shifted(dia_pair_t pair, round_t round);
    dia_sum_t total;
    total = dia_sum_t'(add_three(draw_t'(unsigned'(pair.sum)), draw_t'(unsigned'(pair.carry)),
                                 draw_t'(double_half(round.half))));
    return draw_t'(total) >>> {round.shift, 1'b0};
  endfunction

  // Clip to 0 .. 255 or 0 .. 1023. The limits are all ones, so the high test is a
  // reduction over the bits above the depth.
  function automatic pixel_t clip(draw_t value, logic depth10);
    logic high;
    high = (|value[DrawWidth-2:PixelWidth]) ||
        (!depth10 && (|value[PixelWidth-1:NarrowDepth]));
    if (value[DrawWidth-1]) return '0;
    if (high) return depth10 ? '1 : pixel_t'(2 ** NarrowDepth - 1);
    return pixel_t'(value);
  endfunction

  // Stage 1: rows aligned to the requested rows after the row clamp. The strip's
  // filter input is the first 16 columns of the region.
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
        stage1_rows_q[row] <= read_data_i[source][StripInputCols-1:0];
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

  // Stage 2: carry-save tap sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage2_valid_q <= 1'b0;
    else if (flush_i) stage2_valid_q <= 1'b0;
    else stage2_valid_q <= stage1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      stage2_tag_q <= stage1_tag_q;
      for (int row = 0; row < FetchRows; row++) begin
        for (int col = 0; col < StripHalf; col++) begin
          pixel_t [NumTaps-1:0] pixels;
          for (int tap = 0; tap < NumTaps; tap++) pixels[tap] = stage1_rows_q[row][col+tap];
          stage2_hor_q[row][col] <= pixel_sum(pixels, stage2_weights[row]);
        end
        for (int col = 0; col < StripInt; col++) begin
          pixel_t [NumTaps-1:0] pixels;
          for (int tap = 0; tap < NumTaps; tap++) begin
            pixels[tap] = pixel_window[row+tap][col+FilterMargin-1];
          end
          stage2_int_q[row][col] <= stage1_rows_q[row][col+FilterMargin-1];
          stage2_ver_q[row][col] <= pixel_sum(pixels, stage2_weights[row]);
        end
      end
    end
  end

  // Stage 3: sums and rounded horizontal and vertical samples. The depth of the
  // tag reaches only the clips, after the add and shift, so one flag serves every
  // sample of the stage.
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
        for (int col = 0; col < StripHalf; col++) begin
          stage3_hraw_q[row][col] <= hraw_t'(stage2_hor_q[row][col].sum) +
              hraw_t'(stage2_hor_q[row][col].carry);
          stage3_hor_q[row][col] <= clip(pixel_shifted(stage2_hor_q[row][col], hor_round[row]),
                                         stage2_tag_q.depth10);
        end
        for (int col = 0; col < StripInt; col++) begin
          stage3_ver_q[row][col] <= clip(pixel_shifted(stage2_ver_q[row][col], ver_round[row]),
                                         stage2_tag_q.depth10);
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
  assign row_strip_o  = stage3_tag_q.strip;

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
      hor_rows_o[row] = stage3_hor_q[row];
      ver_rows_o[row] = stage3_ver_q[row];
    end
  end

  // Stage 4: carry-save diagonal sums of the unrounded horizontal sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage4_valid_q <= 1'b0;
    else if (flush_i) stage4_valid_q <= 1'b0;
    else stage4_valid_q <= stage3_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (stage3_valid_q) begin
      stage4_tag_q <= stage3_tag_q;
      for (int row = 0; row < FetchRows; row++) begin
        for (int col = 0; col < StripHalf; col++) begin
          hraw_t [NumTaps-1:0] samples;
          for (int tap = 0; tap < NumTaps; tap++) samples[tap] = hraw_window[row+tap][col];
          stage4_dia_q[row][col] <= sample_sum(samples, stage4_weights[row].taps,
                                               stage4_weights[row].negated);
        end
      end
    end
  end

  // Stage 5: rounded diagonal samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage5_valid_q <= 1'b0;
    else if (flush_i) stage5_valid_q <= 1'b0;
    else stage5_valid_q <= stage4_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (stage4_valid_q) begin
      stage5_tag_q <= stage4_tag_q;
      for (int row = 0; row < FetchRows; row++) begin
        for (int col = 0; col < StripHalf; col++) begin
          stage5_dia_q[row][col] <= clip(
              diagonal_shifted(stage4_dia_q[row][col], dia_round[row]), stage4_tag_q.depth10);
        end
      end
    end
  end

  assign dia_write_o  = stage5_valid_q;
  assign dia_buffer_o = stage5_tag_q.buffer;
  assign dia_part_o   = stage5_tag_q.part;
  assign dia_strip_o  = stage5_tag_q.strip;

  always_comb begin
    for (int row = 0; row < FetchRows; row++) begin
      int ver_row;
      ver_row = FetchRows * int'(stage5_tag_q.read) + row - HistoryRows;
      dia_enable_o[row] = (ver_row >= 0) && (ver_row < HalfDim);
      dia_index_o[row] = row_index_t'(ver_row);
      dia_rows_o[row] = stage5_dia_q[row];
    end
  end

  assign busy_o = stage1_valid_q || stage2_valid_q || stage3_valid_q || stage4_valid_q ||
      stage5_valid_q;

`ifndef SYNTHESIS
  if ($clog2(NumTaps + 1) > TapWidth - 2 || DiaSumWidth > DrawWidth ||
      PixelWidth + TapWidth > PairWidth || (PixelExcess & draw_t'(2 ** PixelWidth - 1)) != 0 ||
      (SampleExcess & draw_t'(2 ** HrawWidth - 1)) != 0) begin : gen_operand_check
    $error("partial products do not fit the operand layout");
  end

  for (genvar row = 0; row < FetchRows; row++) begin : gen_settings_checks
    copies_equal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage2_weights[row] == stage2_weights[0] && stage4_weights[row] == stage2_weights[0] &&
        hor_round[row] == hor_round[0] && ver_round[row] == hor_round[0] &&
        dia_round[row] == hor_round[0]);
  end

  copies_load_every_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage4_weights[0] == $past(settings_q.weights) &&
      hor_round[0] == $past(settings_q.round));

  // The copies trail the port by two clocks, so it must hold still while rows
  // are in the filter
  settings_held_while_filtering :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o |-> settings == settings_q && settings_q == $past(settings_q));

  shift_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i |-> read_tag_i.shift >= -4 && read_tag_i.shift <= 4);

  // Clip events of the rows leaving stages 3 and 5, from the unclipped values of
  // each row, counted only where the row is written
  function automatic int unsigned depth_limit(logic depth10);
    return depth10 ? 2 ** PixelWidth - 1 : 2 ** NarrowDepth - 1;
  endfunction

  typedef struct packed {
    logic low;
    logic high;
  } clip_event_t;

  function automatic clip_event_t clip_event(draw_t value, logic depth10);
    clip_event_t result;
    result.low  = !$isunknown(value) && value < 0;
    result.high = !$isunknown(value) && value > draw_t'(depth_limit(depth10));
    return result;
  endfunction

  clip_event_t [FetchRows-1:0] hor_clip_q;
  clip_event_t [FetchRows-1:0] ver_clip_q;
  clip_event_t [FetchRows-1:0] dia_clip_q;
  logic row_clip_low;
  logic row_clip_high;
  logic dia_clip_low;
  logic dia_clip_high;

  always_ff @(posedge clk_i) begin
    if (stage2_valid_q) begin
      for (int row = 0; row < FetchRows; row++) begin
        clip_event_t hor_event;
        clip_event_t ver_event;
        hor_event = '0;
        ver_event = '0;
        for (int col = 0; col < StripHalf; col++) begin
          hor_event |= clip_event(pixel_shifted(stage2_hor_q[row][col], hor_round[row]),
                                  stage2_tag_q.depth10);
        end
        for (int col = 0; col < StripInt; col++) begin
          ver_event |= clip_event(pixel_shifted(stage2_ver_q[row][col], ver_round[row]),
                                  stage2_tag_q.depth10);
        end
        hor_clip_q[row] <= hor_event;
        ver_clip_q[row] <= ver_event;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage4_valid_q) begin
      for (int row = 0; row < FetchRows; row++) begin
        clip_event_t dia_event;
        dia_event = '0;
        for (int col = 0; col < StripHalf; col++) begin
          dia_event |= clip_event(diagonal_shifted(stage4_dia_q[row][col], dia_round[row]),
                                  stage4_tag_q.depth10);
        end
        dia_clip_q[row] <= dia_event;
      end
    end
  end

  always_comb begin
    row_clip_low  = 1'b0;
    row_clip_high = 1'b0;
    dia_clip_low  = 1'b0;
    dia_clip_high = 1'b0;
    for (int row = 0; row < FetchRows; row++) begin
      row_clip_low |= (row_enable_o[row] && hor_clip_q[row].low) ||
          (ver_enable_o[row] && ver_clip_q[row].low);
      row_clip_high |= (row_enable_o[row] && hor_clip_q[row].high) ||
          (ver_enable_o[row] && ver_clip_q[row].high);
      dia_clip_low |= dia_enable_o[row] && dia_clip_q[row].low;
      dia_clip_high |= dia_enable_o[row] && dia_clip_q[row].high;
    end
  end

  // Every filtered sample of an 8-bit search stays within 0 .. 255
  localparam int unsigned RowSamples = FetchRows * StripInt;

  function automatic bit narrow_samples(logic [RowSamples-1:0][PixelWidth-1:0] samples,
                                        int unsigned count);
    for (int index = 0; index < count; index++) begin
      if (!$isunknown(samples[index]) && samples[index] >= PixelWidth'(2 ** NarrowDepth)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  narrow_rows_clipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_write_o && !stage3_tag_q.depth10 |->
      narrow_samples(ver_rows_o, RowSamples) &&
      narrow_samples((RowSamples * PixelWidth)'(hor_rows_o), FetchRows * StripHalf));

  narrow_diagonal_clipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dia_write_o && !stage5_tag_q.depth10 |->
      narrow_samples((RowSamples * PixelWidth)'(dia_rows_o), FetchRows * StripHalf));

  for (genvar depth = 0; depth < 2; depth++) begin : gen_clip_covers
    row_clip_low_seen :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        row_write_o && stage3_tag_q.depth10 == 1'(depth) && row_clip_low);
    row_clip_high_seen :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        row_write_o && stage3_tag_q.depth10 == 1'(depth) && row_clip_high);
    diagonal_clip_low_seen :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        dia_write_o && stage5_tag_q.depth10 == 1'(depth) && dia_clip_low);
    diagonal_clip_high_seen :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        dia_write_o && stage5_tag_q.depth10 == 1'(depth) && dia_clip_high);
  end

  row_depth_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i |-> !$isunknown(read_tag_i.depth10));
`endif

endmodule
