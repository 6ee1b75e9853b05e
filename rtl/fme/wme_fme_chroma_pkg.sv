// Types, schedule and geometry of fme's chroma engine
package wme_fme_chroma_pkg;

  import wme_pkg::*;

  // Each module uses its own subset
  /* verilator lint_off UNUSEDPARAM */

  // Levels, slots and neighbour order of select's passes: 16x16, the 16x8 pair,
  // the 8x16 pair and the 8x8 quad, each candidate as eight neighbours
  localparam int unsigned ChromaLevels = 4;
  localparam int unsigned ChromaSlots = 4;
  localparam int unsigned ChromaNeighbours = 8;
  localparam int unsigned ChromaPassCycles = 2 * ChromaLevels * ChromaNeighbours;
  localparam int unsigned ChromaQuadrants = 4;

  // Block-relative chroma coordinates, wide enough for any centre and best
  localparam int unsigned CoordWidth = 18;
  typedef logic signed [CoordWidth-1:0] coord_t;

  // Exact filter sums: a four-tap horizontal sum of 10-bit samples takes 21 bits
  // with its sign, a vertical pair of products 29 and the rounded total 30
  localparam int unsigned RawWidth = 21;
  localparam int unsigned HalfSumWidth = 29;
  localparam int unsigned VerWidth = 30;
  typedef logic signed [RawWidth-1:0] raw_t;
  typedef logic signed [HalfSumWidth-1:0] half_sum_t;
  typedef logic signed [VerWidth-1:0] ver_t;

  typedef struct packed {
    raw_t cr;
    raw_t cb;
  } raw_pair_t;

  typedef logic [ChromaTaps-1:0][TapWidth-1:0] tap_set_t;

  // Fetched samples of one level: 16 rows by 16 pairs, two row groups of eight and
  // two column groups of eight for the smaller partitions
  localparam int unsigned RegionRows = 16;
  localparam int unsigned RegionCols = 16;
  typedef pair_t [RegionRows-1:0][RegionCols-1:0] level_region_t;
  typedef level_region_t [ChromaLevels-1:0] region_t;

  // Horizontal sums of one phase over a level: 16 rows by 8 pair columns
  localparam int unsigned PlaneRows = 16;
  localparam int unsigned PlaneCols = ChromaBlockSize;
  typedef raw_pair_t [PlaneRows-1:0][PlaneCols-1:0] plane_t;
  localparam int unsigned WidePlanes = 3;

  // Horizontal vector component of each plane and slot
  typedef mv_comp_t [WidePlanes-1:0][ChromaSlots-1:0] plane_x_t;

  // Chroma SAD of a partition (at most 128 samples of 10 bits) and of four pairs of
  // a row (8 samples)
  localparam int unsigned ChromaSadWidth = 17;
  localparam int unsigned GroupWidth = 13;
  typedef logic [ChromaSadWidth-1:0] chroma_sad_t;
  typedef logic [GroupWidth-1:0] group_sum_t;

  // Window reads of one search: three four-row reads for 12-row regions, two for
  // 8-row ones, over the nine partitions
  localparam int unsigned ChromaReads = 21;
  localparam int unsigned ReadStepWidth = 5;

  // Schedule in pass counts (select's count, 0 to 63). Slot k of the wide filter
  // runs at counts 8k to 8k + 7 and its lanes LaneLag later. The narrow lane runs
  // the integer best of level k from count NarrowStart + 8k + 1 and the bip
  // prediction from BipLaneStart + 1. The half best of level L is sampled at
  // HalfBestCount + 8L, the final 16x16 vector by FinalLatest.
  localparam int unsigned SlotCycles = 8;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned CountWidth = $clog2(ChromaPassCycles);
  localparam int unsigned LaneLag = 8;
  localparam int unsigned LaneStages = 6;
  localparam int unsigned TermLatency = LaneLag + LaneStages;
  localparam int unsigned NarrowStart = 4;
  localparam int unsigned NarrowStages = 13;
  localparam int unsigned IntTermCount = NarrowStart + 1 + NarrowStages;
  localparam int unsigned HalfBestCount = 31;
  localparam int unsigned FinalLatest = 57;
  localparam int unsigned BipHorStart = 58;
  localparam int unsigned BipHorSteps = 6;
  localparam int unsigned BipLaneStart = 60;
  localparam int unsigned PredStages = 11;
  localparam int unsigned PredCount = BipLaneStart + 1 + PredStages;
  /* verilator lint_on UNUSEDPARAM */

  // One search as fme holds it for the chroma term
  typedef struct packed {
    window_id_t window;
    logic chained;
    seq_t seq_left;
    block_coord_t bx;
    block_coord_t by;
    pel_coord_t win_x0;
    pel_coord_t win_y0;
    mv_t center;
    logic [6:0] range_x;
    logic [4:0] range_y;
    logic depth10;
    logic [ChromaWeightWidth-1:0] weight;
    mv_t [NumPartitions-1:0] best;
    chroma_block_t cur;
  } chroma_search_t;

  // The fields the lanes keep per held buffer
  typedef struct packed {
    mv_t [NumPartitions-1:0] best;
    chroma_block_t cur;
    logic [ChromaWeightWidth-1:0] weight;
    logic depth10;
  } chroma_held_t;

  function automatic int unsigned chroma_level_part(logic [1:0] level, int unsigned slot);
    case (level)
      2'd0: return 0;
      2'd1: return 1 + slot;
      2'd2: return 3 + slot;
      default: return 5 + slot;
    endcase
  endfunction

  function automatic bit chroma_slot_exists(logic [1:0] level, int unsigned slot);
    case (level)
      2'd0: return slot == 0;
      2'd1, 2'd2: return slot < 2;
      default: return 1'b1;
    endcase
  endfunction

  function automatic int chroma_neighbour_x(int unsigned index);
    case (index)
      0, 3, 5: return -1;
      1, 6: return 0;
      default: return 1;
    endcase
  endfunction

  function automatic int chroma_neighbour_y(int unsigned index);
    case (index)
      0, 1, 2: return -1;
      3, 4: return 0;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned part_level(int unsigned part);
    if (part == 0) return 0;
    if (part <= 2) return 1;
    if (part <= 4) return 2;
    return 3;
  endfunction

  // Chroma sizes and offsets of a partition, in pairs and chroma rows
  function automatic int unsigned chroma_x0(int unsigned part);
    case (part)
      4, 6, 8: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned chroma_y0(int unsigned part);
    case (part)
      2, 7, 8: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned chroma_cols(int unsigned part);
    return (part <= 2) ? 8 : 4;
  endfunction

  function automatic int unsigned chroma_rows(int unsigned part);
    return (part == 0 || part == 3 || part == 4) ? 8 : 4;
  endfunction

  // Fetched region of a partition: its size plus four, the filter margin of one
  // before and two after and one more for the second integer base
  function automatic int unsigned region_cols(int unsigned part);
    return chroma_cols(part) + 4;
  endfunction

  function automatic int unsigned region_reads(int unsigned part);
    return (chroma_rows(part) + 4) / ChromaRegionRows;
  endfunction

  function automatic int unsigned read_part(int unsigned step);
    int unsigned first;
    first = 0;
    for (int unsigned part = 0; part < NumPartitions; part++) begin
      if (step < first + region_reads(part)) return part;
      first += region_reads(part);
    end
    return NumPartitions - 1;
  endfunction

  function automatic int unsigned read_index(int unsigned step);
    int unsigned first;
    first = 0;
    for (int unsigned part = 0; part < NumPartitions; part++) begin
      if (step < first + region_reads(part)) return step - first;
      first += region_reads(part);
    end
    return 0;
  endfunction

  // Which entries of a level's region a partition fills
  function automatic bit region_used(int unsigned level, int unsigned row, int unsigned col);
    case (level)
      0: return row < 12 && col < 12;
      1: return col < 12;
      2: return row < 12;
      default: return 1'b1;
    endcase
  endfunction

  // Integer base of a chroma component and its eighth-pel phase
  function automatic coord_t chroma_int(mv_comp_t v);
    return coord_t'(v) >>> 3;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] chroma_phase(mv_comp_t v);
    return v[2:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lower integer base of the candidates of a partition, which lie within three
  // quarter samples of its integer best. The region starts one before it.
  function automatic coord_t region_base(mv_comp_t best);
    return (coord_t'(best) - coord_t'(3)) >>> 3;
  endfunction

  // Slot of plane row r, plane column c, and of block pair (w, u)
  function automatic int unsigned plane_slot(logic [1:0] level, int unsigned row, int unsigned col);
    case (level)
      2'd0: return 0;
      2'd1: return row / 8;
      2'd2: return col / 4;
      default: return (row / 8) * 2 + col / 4;
    endcase
  endfunction

  function automatic int unsigned block_slot(logic [1:0] level, int unsigned row, int unsigned col);
    case (level)
      2'd0: return 0;
      2'd1: return row / 4;
      2'd2: return col / 4;
      default: return (row / 4) * 2 + col / 4;
    endcase
  endfunction

  // First plane row of block row w (levels 1 and 3 keep each row group in eight rows)
  function automatic int unsigned plane_row(logic [1:0] level, int unsigned row);
    return (level == 2'd1 || level == 2'd3) ? (row / 4) * 8 + row % 4 : row;
  endfunction

  // First region column of plane column c
  function automatic int unsigned region_col(logic [1:0] level, int unsigned col);
    return (level >= 2'd2) ? 8 * (col / 4) + col % 4 : col;
  endfunction

  // Products are formed at the width of the sum, so no tool truncates them
  function automatic raw_t hor_sum(tap_set_t taps, pixel_t s0, pixel_t s1, pixel_t s2, pixel_t s3);
    return raw_t'($signed(taps[0])) * raw_t'({1'b0, s0}) + raw_t'($signed(taps[1])) *
        raw_t'({1'b0, s1}) + raw_t'($signed(taps[2])) * raw_t'({1'b0, s2}) +
        raw_t'($signed(taps[3])) * raw_t'({1'b0, s3});
  endfunction

  function automatic half_sum_t ver_half(logic [TapWidth-1:0] tap0, logic [TapWidth-1:0] tap1,
                                         raw_t a0, raw_t a1);
    return half_sum_t'($signed(tap0)) * half_sum_t'(a0) +
        half_sum_t'($signed(tap1)) * half_sum_t'(a1);
  endfunction

  // Rounded, shifted and clipped to the depth
  function automatic pixel_t ver_final(half_sum_t low, half_sum_t high,
                                       logic [ChromaShiftWidth-1:0] shift, logic depth10);
    ver_t sum;
    ver_t round;
    ver_t shifted;
    ver_t limit;
    round = (shift == '0) ? '0 : ver_t'(1) <<< (2 * shift - 1);
    sum = ver_t'(low) + ver_t'(high) + round;
    shifted = sum >>> (2 * shift);
    limit = depth10 ? ver_t'(1023) : ver_t'(255);
    if (shifted < 0) return '0;
    if (shifted > limit) return pixel_t'(limit);
    return pixel_t'(shifted);
  endfunction

  function automatic logic [SampleWidth-1:0] abs_diff(pixel_t a, pixel_t b);
    return (a > b) ? a - b : b - a;
  endfunction

  // The weighted term of the cost
  localparam int unsigned TermProductWidth = ChromaSadWidth + ChromaWeightWidth;
  function automatic cost_t weighted(logic [ChromaWeightWidth-1:0] weight, chroma_sad_t sad);
    logic [TermProductWidth-1:0] product;
    product = TermProductWidth'(weight) * TermProductWidth'(sad) + TermProductWidth'(8);
    return cost_t'(product >> 4);
  endfunction

endpackage
