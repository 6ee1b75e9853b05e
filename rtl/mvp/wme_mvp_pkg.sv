// Types and arithmetic shared by the predictor unit
package wme_mvp_pkg;

  import wme_pkg::*;

  localparam int unsigned Buffers = 2;
  localparam int unsigned BufferIndexWidth = $clog2(Buffers);
  localparam int unsigned StripeRows = 2;
  localparam int unsigned SourceRows = 4;
  localparam int unsigned ReadTags = 32;
  localparam int unsigned RecipWidth = 25;
  localparam int unsigned ScaleWidth = 20;
  localparam int unsigned SumWidth = 26;
  localparam int unsigned ProductWidth = SumWidth + RecipWidth + 1;
  localparam int unsigned CenterWidth = 28;
  localparam int unsigned DistWidth = 6;

  localparam int unsigned DestColWidth = $clog2(MaxBlocksX);

  // Where a source record's scaled vector goes in the buffer
  typedef struct packed {
    logic temporal;
    member_t member;
    logic [1:0] row;
    logic [DestColWidth-1:0] col;
  } dest_t;

  // Stripe held in a vector buffer
  typedef struct packed {
    slot_t slot;
    block_coord_t row0;
    logic two_rows;
    logic [PassSearches-1:0] member_valid;
    member_t last_member;
    logic [StripeRows-1:0][7:0] sby;
  } buffer_meta_t;

  // round(16384 / k)
  function automatic logic [14:0] distance_recip(logic [DistWidth-1:0] magnitude);
    unique case (magnitude)
      6'd1: return 15'd16384;
      6'd2: return 15'd8192;
      6'd3: return 15'd5461;
      6'd4: return 15'd4096;
      6'd5: return 15'd3277;
      6'd6: return 15'd2731;
      6'd7: return 15'd2341;
      6'd8: return 15'd2048;
      6'd9: return 15'd1820;
      6'd10: return 15'd1638;
      6'd11: return 15'd1489;
      6'd12: return 15'd1365;
      6'd13: return 15'd1260;
      6'd14: return 15'd1170;
      6'd15: return 15'd1092;
      6'd16: return 15'd1024;
      default: return 15'd0;
    endcase
  endfunction

  // f = dist_cur * sign(dist_src) * recip[|dist_src|]
  function automatic logic signed [ScaleWidth-1:0] temporal_factor(logic [DistWidth-1:0] dist_cur,
                                                                   logic [DistWidth-1:0] dist_src);
    logic [DistWidth-1:0] magnitude;
    logic signed [ScaleWidth-1:0] recip;
    magnitude = dist_src[DistWidth-1] ? DistWidth'(-dist_src) : dist_src;
    recip = ScaleWidth'($signed({1'b0, distance_recip(magnitude)}));
    if (dist_src[DistWidth-1]) recip = -recip;
    return ScaleWidth'($signed(dist_cur)) * recip;
  endfunction

  // Saturation from the sign extension bits, to keep a compare off the rounding add
  function automatic mv_comp_t saturate(logic signed [ScaleWidth+MvWidth-1:0] value);
    logic [ScaleWidth:0] upper;
    upper = value[ScaleWidth+MvWidth-1:MvWidth-1];
    if (!(&upper) && (|upper)) return value[ScaleWidth+MvWidth-1] ? 16'sh8000 : 16'sh7FFF;
    return value[MvWidth-1:0];
  endfunction

  // Temporal: sat16((v * f + 8192) >>> 14); spatial: sat16((v * s + 128) >>> 8)
  function automatic mv_comp_t round_scaled(logic signed [ScaleWidth+MvWidth-1:0] product,
                                            logic temporal);
    logic signed [ScaleWidth+MvWidth-1:0] rounded;
    if (temporal) rounded = (product + (ScaleWidth + MvWidth)'(8192)) >>> 14;
    else rounded = (product + (ScaleWidth + MvWidth)'(128)) >>> 8;
    return saturate(rounded);
  endfunction

  // Centre x: 16 * ((A + 32) >>> 6), centre y: 4 * ((A + 8) >>> 4), A = (S * R) >>> 24
  function automatic logic signed [CenterWidth-1:0] round_center_x(
      logic signed [ProductWidth-1:0] product);
    logic signed [CenterWidth-1:0] average;
    average = CenterWidth'(product >>> 24);
    return ((average + CenterWidth'(32)) >>> 6) <<< 4;
  endfunction

  function automatic logic signed [CenterWidth-1:0] round_center_y(
      logic signed [ProductWidth-1:0] product);
    logic signed [CenterWidth-1:0] average;
    average = CenterWidth'(product >>> 24);
    return ((average + CenterWidth'(8)) >>> 4) <<< 2;
  endfunction

  function automatic mv_comp_t clamp_center(logic signed [CenterWidth-1:0] center, mv_comp_t low,
                                            mv_comp_t high);
    if (center < CenterWidth'(low)) return low;
    if (center > CenterWidth'(high)) return high;
    return MvWidth'(center);
  endfunction

endpackage
