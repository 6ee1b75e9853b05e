// Types and geometry shared by the fractional refinement modules
package wme_fme_pkg;

  import wme_pkg::*;

  // Plane view of one partition, 16x16 at most
  localparam int unsigned IntDim = BlockSize + 2;
  localparam int unsigned HalfDim = BlockSize + 1;
  localparam int unsigned FetchRows = FmeRegionRows;
  // Strip of eight partition columns and the filter input it needs
  localparam int unsigned StripCols = 8;
  localparam int unsigned StripInt = StripCols + 2;
  localparam int unsigned StripHalf = StripCols + 1;
  localparam int unsigned StripInputCols = StripHalf + NumTaps - 1;
  localparam int unsigned FilterMargin = NumTaps / 2;
  localparam int unsigned HistoryRows = NumTaps - 1;
  localparam int unsigned NumLevels = 4;
  localparam int unsigned LevelSlots = 4;
  localparam int unsigned NumNeighbours = 8;
  localparam int unsigned PassCycles = 2 * NumLevels * NumNeighbours;
  // Window reads of one search, over the strips of all nine partitions
  localparam int unsigned NumReads = 56;
  localparam int unsigned NumSegments = 12;
  localparam int unsigned StepWidth = $clog2(NumReads);
  localparam int unsigned PartWidth = 4;
  // Exact filter sums: eight products of a sample and a tap, then of such a sum
  // and a tap; the diagonal sum with its rounding term fits the 32 bits
  localparam int unsigned HrawWidth = SampleWidth + TapWidth + $clog2(NumTaps);
  localparam int unsigned DrawWidth = 32;
  localparam int unsigned SadWidth = Sad16Width;
  localparam int unsigned SelWidth = 3;
  // Schedule of the shared planes (levels 2 and 3). A search is accepted once the
  // previous pass has reached ShareFreeCount, and a pass starts once its fetch is
  // ReadyStep reads in; both follow from the filter and lane latencies.
  localparam int unsigned ShareFreeCount = 21;
  localparam int unsigned ReadyStep = 37;

  typedef pixel_t [IntDim-1:0][IntDim-1:0] int_plane_t;
  typedef pixel_t [IntDim-1:0][HalfDim-1:0] hor_plane_t;
  typedef pixel_t [HalfDim-1:0][IntDim-1:0] ver_plane_t;
  typedef pixel_t [HalfDim-1:0][HalfDim-1:0] dia_plane_t;

  localparam int unsigned FetchColWidth = 8;
  localparam int unsigned WinRowWidth = 10;

  typedef logic [PartWidth-1:0] part_t;
  typedef logic signed [5:0] row_index_t;
  typedef logic [FetchColWidth-1:0] fetch_col_t;
  typedef logic signed [WinRowWidth-1:0] win_row_t;

  // Read tag that travels with the window data
  typedef struct packed {
    logic buffer;
    part_t part;
    logic strip;
    logic [2:0] read;
    logic signed [3:0] shift;
    logic depth10;
    logic last;
  } fetch_tag_t;

  // Even sample positions of one candidate, half-pel index 0 to 4 per axis
  typedef struct packed {
    logic [SelWidth-1:0] row1;
    logic [SelWidth-1:0] col1;
    logic [SelWidth-1:0] row2;
    logic [SelWidth-1:0] col2;
  } sample_sel_t;

  // Candidate vector minus the cost predictor, per component
  typedef logic signed [MvWidth+1:0] diff_t;
  typedef struct packed {
    diff_t y;
    diff_t x;
  } mv_diff_t;

  // Window-area checks of one partition: fractional x or y with the integer
  // part one below the integer best (minus) or at it (plus)
  typedef struct packed {
    logic x_minus;
    logic x_plus;
    logic y_minus;
    logic y_plus;
  } area_ok_t;

  // Fetch origins, window-area checks and cost-predictor offsets of each
  // partition of a held search
  typedef struct packed {
    area_ok_t [NumPartitions-1:0]        area_ok;
    fetch_col_t [NumPartitions-1:0][1:0] col;
    win_row_t [NumPartitions-1:0]        row;
    mv_diff_t [NumPartitions-1:0]        pred_diff;
  } geometry_t;

  function automatic int unsigned part_x0(int unsigned part);
    case (part)
      4, 6, 8: return 8;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned part_y0(int unsigned part);
    case (part)
      2, 7, 8: return 8;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned part_width(int unsigned part);
    return (part <= 2) ? 16 : 8;
  endfunction

  function automatic int unsigned part_height(int unsigned part);
    return (part == 0 || part == 3 || part == 4) ? 16 : 8;
  endfunction

  function automatic int unsigned part_strips(int unsigned part);
    return part_width(part) / StripCols;
  endfunction

  // Levels 0 and 1 keep a plane copy per held search, levels 2 and 3 share one
  function automatic bit part_double(int unsigned part);
    return part <= 2;
  endfunction

  // Four-row reads of one strip: its height plus the filter margins
  function automatic int unsigned part_reads(int unsigned part);
    return (part_height(part) + NumTaps) / FetchRows;
  endfunction

  // Segments are the strips in partition order
  function automatic int unsigned seg_part(int unsigned seg);
    int unsigned count;
    count = 0;
    for (int unsigned part = 0; part < NumPartitions; part++) begin
      if (seg >= count && seg < count + part_strips(part)) return part;
      count += part_strips(part);
    end
    return NumPartitions;
  endfunction

  function automatic int unsigned seg_strip(int unsigned seg);
    int unsigned count;
    count = 0;
    for (int unsigned part = 0; part < NumPartitions; part++) begin
      if (seg >= count && seg < count + part_strips(part)) return seg - count;
      count += part_strips(part);
    end
    return 0;
  endfunction

  function automatic int unsigned seg_first_step(int unsigned seg);
    int unsigned step;
    step = 0;
    for (int unsigned index = 0; index < seg; index++) step += part_reads(seg_part(index));
    return step;
  endfunction

  // Partition levels: 16x16, 16x8 pair, 8x16 pair, 8x8 quad
  function automatic int unsigned level_part(logic [1:0] level, int unsigned slot);
    case (level)
      2'd0: return 0;
      2'd1: return 1 + slot;
      2'd2: return 3 + slot;
      default: return 5 + slot;
    endcase
  endfunction

  function automatic bit slot_exists(logic [1:0] level, int unsigned slot);
    case (level)
      2'd0: return slot == 0;
      2'd1, 2'd2: return slot < 2;
      default: return 1'b1;
    endcase
  endfunction

  // Slot of block pixel (x, y) at a level
  function automatic int unsigned lane_slot(logic [1:0] level, int unsigned x, int unsigned y);
    case (level)
      2'd0: return 0;
      2'd1: return y / 8;
      2'd2: return x / 8;
      default: return (y / 8) * 2 + x / 8;
    endcase
  endfunction

  // Neighbour offsets, -1 to 1 per axis
  function automatic int neighbour_x(int unsigned index);
    case (index)
      0, 3, 5: return -1;
      1, 6: return 0;
      default: return 1;
    endcase
  endfunction

  function automatic int neighbour_y(int unsigned index);
    case (index)
      0, 1, 2: return -1;
      3, 4: return 0;
      default: return 1;
    endcase
  endfunction

  // Half-pel indices of the two even positions averaged for a quarter offset
  function automatic logic [SelWidth-1:0] low_index(int offset);
    return SelWidth'((offset - (offset & 1) + 4) / 2);
  endfunction

  function automatic logic [SelWidth-1:0] high_index(int offset);
    return SelWidth'((offset + (offset & 1) + 4) / 2);
  endfunction

  function automatic sample_sel_t offset_sel(int offset_x, int offset_y);
    sample_sel_t sel;
    sel.row1 = low_index(offset_y);
    sel.col1 = low_index(offset_x);
    sel.row2 = high_index(offset_y);
    sel.col2 = high_index(offset_x);
    return sel;
  endfunction

  // Select of one plane view: the two even positions as indices, and whether the
  // view is read at all. Views of other levels and of the other buffer's copy stay
  // inactive, so a lane ORs its views without a priority.
  typedef struct packed {
    logic active;
    sample_sel_t sel;
  } view_sel_t;

  // Lane regions. The 16x16 lanes split into four 8x8 quadrants, and each quadrant
  // reads six plane views: both copies of levels 0 and 1 and the shared copy of
  // levels 2 and 3. The selects are registered once per quadrant and view.
  localparam int unsigned Quadrants = 4;
  localparam int unsigned QuadViews = 6;
  localparam int unsigned QuadSize = BlockSize / 2;

  function automatic logic [1:0] view_level(int unsigned view);
    return (view < 4) ? 2'(view / 2) : 2'(view - 2);
  endfunction

  function automatic logic view_copy(int unsigned view);
    return (view < 4) ? 1'(view % 2) : 1'b0;
  endfunction

  function automatic int unsigned quad_x0(int unsigned quad);
    return (quad % 2) * QuadSize;
  endfunction

  function automatic int unsigned quad_y0(int unsigned quad);
    return (quad / 2) * QuadSize;
  endfunction

  // Vector-cost table index of one component difference
  function automatic logic [5:0] diff_index(diff_t diff);
    diff_t magnitude;
    magnitude = (diff < 0) ? -diff : diff;
    return (magnitude > 63) ? 6'd63 : magnitude[5:0];
  endfunction

endpackage
