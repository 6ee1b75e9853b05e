// Transaction-level reference model of the motion estimation block
package wme_model_pkg;

  typedef longint unsigned maddr_t;

  // Completion status bits
  localparam bit [7:0] StatusValid = 8'h01;
  localparam bit [7:0] StatusInvalid = 8'h02;
  localparam bit [7:0] StatusReadError = 8'h04;
  localparam bit [7:0] StatusWriteError = 8'h08;
  localparam bit [7:0] StatusSourceFailed = 8'h10;
  localparam bit [7:0] StatusErrors = 8'h1E;
  // Faults of a producer that give its consumers source failed
  localparam bit [7:0] StatusFaults = 8'h0E;

  localparam bit [7:0] ProducerNone = 8'h80;
  localparam int TableJobs = 4;

  // Search table: searches are numbered k = 4 i + s for reference index i of list s
  localparam int MoreRefsMax = 3;
  localparam int Searches = 16;
  localparam int TableEntryBytes = 32;
  localparam int PassSearches = 8;
  localparam int PassSearchesAggregate = 4;
  localparam int PassWindows = 4;
  localparam int PassWindowsMerged = 2;
  localparam bit [15:0] SumStrobe = 16'h0FF0;

  // Reciprocals of the temporal distances 1 to 16
  // verilog_format: off
  localparam int Recip[17] = '{
      0, 16384, 8192, 5461, 4096, 3277, 2731, 2341, 2048, 1820, 1638, 1489, 1365, 1260, 1170,
      1092, 1024
  };
  // verilog_format: on

  // Partition geometry: left, top, width, height
  localparam int PartU[9] = '{0, 0, 0, 0, 8, 0, 8, 0, 8};
  localparam int PartW[9] = '{0, 0, 8, 0, 0, 0, 0, 8, 8};
  localparam int PartWidth[9] = '{16, 16, 16, 8, 8, 8, 8, 8, 8};
  localparam int PartHeight[9] = '{16, 8, 8, 16, 16, 8, 8, 8, 8};

  // Area partition geometry in blocks: first column, first row, columns, rows
  localparam int AreaCol[9] = '{0, 0, 0, 0, 2, 0, 2, 0, 2};
  localparam int AreaRow[9] = '{0, 0, 2, 0, 0, 0, 0, 2, 2};
  localparam int AreaCols[9] = '{4, 4, 4, 2, 2, 2, 2, 2, 2};
  localparam int AreaRows[9] = '{4, 2, 2, 4, 4, 2, 2, 2, 2};
  localparam int AreaListLength = 4;
  localparam int AggregateMaxCandidates = 1225;

  // Chroma term
  localparam int ChromaPhases = 8;
  localparam int ChromaTaps = 4;
  localparam int ReasonChroma = 16;

  // Arithmetic helpers
  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint ceil_div(longint a, longint b);
    return -floor_div(-a, b);
  endfunction

  function automatic longint clamp(longint v, longint lo, longint hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint abs64(longint a);
    return (a < 0) ? -a : a;
  endfunction

  function automatic longint sat16(longint v);
    return clamp(v, -32768, 32767);
  endfunction

  function automatic int sext6(bit [5:0] v);
    return int'($signed(v));
  endfunction

  function automatic int sext8(bit [7:0] v);
    return int'($signed(v));
  endfunction

  function automatic int sext16(bit [15:0] v);
    return int'($signed(v));
  endfunction

  // Candidate order: cost, then |x| + |y|, then y, then x
  function automatic bit key_less(longint cost_a, longint ax, longint ay, longint cost_b,
                                  longint bx, longint by);
    if (cost_a != cost_b) return cost_a < cost_b;
    if (abs64(ax) + abs64(ay) != abs64(bx) + abs64(by))
      return abs64(ax) + abs64(ay) < abs64(bx) + abs64(by);
    if (ay != by) return ay < by;
    return ax < bx;
  endfunction

  // Sparse byte memory, unwritten bytes read as zero
  class wme_mem;
    byte unsigned data[maddr_t];

    function byte unsigned read8(maddr_t addr);
      if (data.exists(addr)) return data[addr];
      return 8'h00;
    endfunction

    function void write8(maddr_t addr, byte unsigned value);
      data[addr] = value;
    endfunction

    function bit [31:0] read32(maddr_t addr);
      bit [31:0] value;
      for (int i = 0; i < 4; i++) value[8*i+:8] = read8(addr + maddr_t'(i));
      return value;
    endfunction

    function void write32(maddr_t addr, bit [31:0] value);
      for (int i = 0; i < 4; i++) write8(addr + maddr_t'(i), value[8*i+:8]);
    endfunction

    function bit [511:0] read512(maddr_t addr);
      bit [511:0] value;
      for (int i = 0; i < 64; i++) value[8*i+:8] = read8(addr + maddr_t'(i));
      return value;
    endfunction

    function void write512(maddr_t addr, bit [511:0] value);
      for (int i = 0; i < 64; i++) write8(addr + maddr_t'(i), value[8*i+:8]);
    endfunction

    function void copy_from(wme_mem other);
      data = other.data;
    endfunction
  endclass

  // Picture job descriptor
  class wme_desc;
    int layer;
    bit pair;
    bit level_cplus;
    bit pairing;
    bit merged;
    bit frac_enable;
    bit aggregate;
    bit [7:0] pred_enable;
    int refs_a;
    int refs_b;
    int gop_log2;
    bit depth10;
    int gop_level;
    int width;
    int height;
    int range_x;
    int range_y;
    int refine_x;
    int refine_y;
    int lambda;
    int stride;
    int mv_scale_x;
    int mv_scale_y;
    int pos_scale_x;
    int pos_scale_y;
    int src_blocks_x;
    int src_blocks_y;
    int group;
    bit [7:0] spatial_prod[4];
    bit [7:0] temporal_prod[4];
    int dist_cur[4];
    int dist_src[4];
    bit [31:0] cur_a;
    bit [31:0] cur_b;
    bit [31:0] ref_pic[4];
    bit [31:0] record[4];
    bit [31:0] spatial[4];
    bit [31:0] temporal[4];
    bit [31:0] search_table;
    int more_refs[4];
    int chroma_weight;
    bit [31:0] cookie;

    function new();
      refs_a = 1;
      width = 16;
      height = 16;
      stride = 1;
      lambda = 16;
      mv_scale_x = 256;
      mv_scale_y = 256;
      pos_scale_x = 32768;
      pos_scale_y = 32768;
      for (int s = 0; s < 4; s++) begin
        spatial_prod[s] = ProducerNone;
        temporal_prod[s] = ProducerNone;
        dist_cur[s] = 1;
        dist_src[s] = 1;
      end
    endfunction

    function void unpack(bit [31:0] w[32]);
      layer = int'(w[0][1:0]);
      pair = w[0][2];
      level_cplus = w[0][3];
      pairing = w[0][4];
      merged = w[0][5];
      frac_enable = w[0][6];
      aggregate = w[0][7];
      pred_enable = w[0][15:8];
      refs_a = int'(w[0][17:16]);
      refs_b = int'(w[0][19:18]);
      gop_log2 = int'(w[0][22:20]);
      depth10 = w[0][23];
      gop_level = int'(w[0][27:24]);
      width = int'(w[1][12:0]);
      height = int'(w[1][27:16]);
      range_x = int'(w[2][6:0]);
      range_y = int'(w[2][12:8]);
      refine_x = int'(w[2][22:16]);
      refine_y = int'(w[2][28:24]);
      lambda = int'(w[3][11:0]);
      stride = int'(w[3][31:16]);
      mv_scale_x = int'(w[4][11:0]);
      mv_scale_y = int'(w[4][27:16]);
      pos_scale_x = int'(w[5][15:0]);
      pos_scale_y = int'(w[5][31:16]);
      src_blocks_x = int'(w[6][8:0]);
      src_blocks_y = int'(w[6][23:16]);
      group = int'(w[6][31:24]);
      for (int s = 0; s < 4; s++) begin
        spatial_prod[s] = w[7][8*s+:8];
        temporal_prod[s] = w[8][8*s+:8];
        dist_cur[s] = sext6(w[9][8*s+:6]);
        dist_src[s] = sext6(w[10][8*s+:6]);
        ref_pic[s] = w[13+s];
        record[s] = w[17+s];
        spatial[s] = w[21+s];
        temporal[s] = w[25+s];
      end
      for (int s = 0; s < 4; s++) more_refs[s] = int'(w[30][2*s+:2]);
      chroma_weight = int'(w[30][13:8]);
      cur_a = w[11];
      cur_b = w[12];
      search_table = w[29];
      cookie = w[31];
    endfunction

    function void pack(output bit [31:0] w[32]);
      for (int i = 0; i < 32; i++) w[i] = '0;
      w[0][1:0] = layer[1:0];
      w[0][2] = pair;
      w[0][3] = level_cplus;
      w[0][4] = pairing;
      w[0][5] = merged;
      w[0][6] = frac_enable;
      w[0][7] = aggregate;
      w[0][15:8] = pred_enable;
      w[0][17:16] = refs_a[1:0];
      w[0][19:18] = refs_b[1:0];
      w[0][22:20] = gop_log2[2:0];
      w[0][23] = depth10;
      w[0][27:24] = gop_level[3:0];
      w[1][12:0] = width[12:0];
      w[1][27:16] = height[11:0];
      w[2][6:0] = range_x[6:0];
      w[2][12:8] = range_y[4:0];
      w[2][22:16] = refine_x[6:0];
      w[2][28:24] = refine_y[4:0];
      w[3][11:0] = lambda[11:0];
      w[3][31:16] = stride[15:0];
      w[4][11:0] = mv_scale_x[11:0];
      w[4][27:16] = mv_scale_y[11:0];
      w[5][15:0] = pos_scale_x[15:0];
      w[5][31:16] = pos_scale_y[15:0];
      w[6][8:0] = src_blocks_x[8:0];
      w[6][23:16] = src_blocks_y[7:0];
      w[6][31:24] = group[7:0];
      for (int s = 0; s < 4; s++) begin
        w[7][8*s+:8] = spatial_prod[s];
        w[8][8*s+:8] = temporal_prod[s];
        w[9][8*s+:6] = dist_cur[s][5:0];
        w[10][8*s+:6] = dist_src[s][5:0];
        w[13+s] = ref_pic[s];
        w[17+s] = record[s];
        w[21+s] = spatial[s];
        w[25+s] = temporal[s];
      end
      for (int s = 0; s < 4; s++) w[30][2*s+:2] = more_refs[s][1:0];
      w[30][13:8] = chroma_weight[5:0];
      w[11] = cur_a;
      w[12] = cur_b;
      w[29] = search_table;
      w[31] = cookie;
    endfunction

    function bit present(int s);
      if (s < 2) return (s % 2) < refs_a;
      return pair && ((s % 2) < refs_b);
    endfunction

    // Search (s, i): index 0 is the descriptor's, the others come from the table
    function bit present_at(int s, int i);
      return present(s) && i <= more_refs[s];
    endfunction

    function bit further();
      return more_refs[0] + more_refs[1] + more_refs[2] + more_refs[3] > 0;
    endfunction

    function int table_entries();
      return more_refs[0] + more_refs[1] + more_refs[2] + more_refs[3];
    endfunction

    // Entries go by index, then by list
    function int entry_of(int s, int i);
      int e;
      e = 0;
      for (int j = 1; j < i; j++) for (int t = 0; t < 4; t++) if (j <= more_refs[t]) e++;
      for (int t = 0; t < s; t++) if (i <= more_refs[t]) e++;
      return e;
    endfunction

    function bit chroma_on();
      return chroma_weight != 0;
    endfunction

    function bit spatial_on();
      return pred_enable[6:2] != 0;
    endfunction

    function bit temporal_on();
      return pred_enable[7];
    endfunction

    function int blocks_x();
      return (width + 15) / 16;
    endfunction

    function int blocks_y();
      return (height + 15) / 16;
    endfunction

    function int areas_x();
      return (blocks_x() + 3) / 4;
    endfunction

    function int areas_y();
      return (blocks_y() + 3) / 4;
    endfunction

    function int region_vectors();
      return (2 * refine_x + 1) * (2 * refine_y + 1);
    endfunction
  endclass

  // One entry of a search table
  class wme_table_entry;
    bit [31:0] ref_pic;
    bit [31:0] record;
    bit [31:0] spatial;
    bit [31:0] temporal;
    bit [7:0] spatial_prod;
    bit [7:0] temporal_prod;
    int dist_cur;
    int dist_src;

    function new();
      spatial_prod = ProducerNone;
      temporal_prod = ProducerNone;
      dist_cur = 1;
      dist_src = 1;
    endfunction

    // Words 0 to 4; the sums and the reserved word are left to the caller
    function void unpack(bit [31:0] w[5]);
      ref_pic = w[0];
      record = w[1];
      spatial = w[2];
      temporal = w[3];
      spatial_prod = w[4][7:0];
      temporal_prod = w[4][15:8];
      dist_cur = sext6(w[4][21:16]);
      dist_src = sext6(w[4][29:24]);
    endfunction

    function void pack(output bit [31:0] w[5]);
      w[0] = ref_pic;
      w[1] = record;
      w[2] = spatial;
      w[3] = temporal;
      w[4] = '0;
      w[4][7:0] = spatial_prod;
      w[4][15:8] = temporal_prod;
      w[4][21:16] = dist_cur[5:0];
      w[4][29:24] = dist_src[5:0];
    endfunction

    // The job's descriptor with the fields of list s taken from this entry
    function wme_desc view(wme_desc d, int s);
      wme_desc v;
      v = new d;
      v.ref_pic[s] = ref_pic;
      v.record[s] = record;
      v.spatial[s] = spatial;
      v.temporal[s] = temporal;
      v.spatial_prod[s] = spatial_prod;
      v.temporal_prod[s] = temporal_prod;
      v.dist_cur[s] = dist_cur;
      v.dist_src[s] = dist_src;
      return v;
    endfunction
  endclass

  // Byte of sample (x, y) in the MSB plane, or the only plane of an 8-bit picture
  function automatic maddr_t msb_byte(bit [31:0] base, int stride, int x, int y);
    return (maddr_t'(base) << 6) +
        maddr_t'((y / 4) * stride * 64 + (x / 16) * 64 + (y % 4) * 16 + (x % 16));
  endfunction

  // LSB plane of a 10-bit picture, in 64-byte units
  function automatic bit [31:0] lsb_plane(bit [31:0] base, int stride, int h);
    return base + 32'(stride) * 32'((h + 3) / 4);
  endfunction

  // Byte holding the low bits of sample (x, y), at bits 2 (x % 4) + 1 : 2 (x % 4)
  function automatic maddr_t lsb_byte(bit [31:0] base, int stride, int h, int x, int y);
    return (maddr_t'(lsb_plane(base, stride, h)) << 6) + maddr_t'
        ((y / 16) * stride * 64 + (x / 16) * 64 + ((y % 16) / 4) * 16 + (y % 4) * 4 + (x % 16) / 4);
  endfunction

  // Reference or current picture held as a plain array, with the filter
  class wme_plane;
    int width;
    int height;
    int depth;
    shortint unsigned pix[];
    int taps[8];
    int shift;
    int length;
    int memo[longint];

    function new();
      depth = 8;
    endfunction

    function void load(wme_mem mem, bit [31:0] base, int stride, int w, int h, bit depth10 = 0);
      int msb;
      int lsb;
      width = w;
      height = h;
      depth = depth10 ? 10 : 8;
      pix = new[w * h];
      for (int y = 0; y < h; y++)
      for (int x = 0; x < w; x++) begin
        msb = int'(mem.read8(msb_byte(base, stride, x, y)));
        if (depth10) begin
          lsb = int'(mem.read8(lsb_byte(base, stride, h, x, y)) >> (2 * (x % 4))) & 3;
          pix[y*w+x] = shortint'(4 * msb + lsb);
        end else begin
          pix[y*w+x] = shortint'(msb);
        end
      end
      memo.delete();
    endfunction

    // Replicated integer sample
    function int at(longint x, longint y);
      return int'(pix[clamp(y, 0, height-1)*width+clamp(x, 0, width-1)]);
    endfunction

    // Current pixel, repeating the last column and row
    function int cur_at(longint x, longint y);
      return int'(pix[min2(y, height-1)*width+min2(x, width-1)]);
    endfunction

    function bit tap_used(int k);
      return (k >= -(length / 2 - 1)) && (k <= length / 2);
    endfunction

    function longint round_shift(longint v, int s);
      if (s == 0) return v;
      return (v + (longint'(1) << (s - 1))) >>> s;
    endfunction

    function int clip(longint v);
      return int'(clamp(v, 0, (longint'(1) << depth) - 1));
    endfunction

    function longint hraw(longint x, longint y);
      longint sum;
      sum = 0;
      for (int k = -3; k <= 4; k++) if (tap_used(k)) sum += longint'(taps[k+3]) * at(x + k, y);
      return sum;
    endfunction

    // Sample at an even quarter position (integer or half)
    function int even_sample(longint a, longint b);
      longint x;
      longint y;
      longint sum;
      x = a >>> 2;
      y = b >>> 2;
      if (a[1] == 1'b0 && b[1] == 1'b0) return at(x, y);
      if (a[1] == 1'b1 && b[1] == 1'b0) return clip(round_shift(hraw(x, y), shift));
      sum = 0;
      if (a[1] == 1'b0) begin
        for (int k = -3; k <= 4; k++) if (tap_used(k)) sum += longint'(taps[k+3]) * at(x, y + k);
        return clip(round_shift(sum, shift));
      end
      for (int m = -3; m <= 4; m++) if (tap_used(m)) sum += longint'(taps[m+3]) * hraw(x, y + m);
      return clip(round_shift(sum, 2 * shift));
    endfunction

    // Sample at any quarter position (a, b) in quarter units
    function int sample (longint a, longint b);
      longint key;
      int value;
      key = ((a + 65536) << 24) + (b + 65536);
      if (memo.exists(key)) return memo[key];
      if (a[0] == 1'b0 && b[0] == 1'b0) value = even_sample(a, b);
      else if (b[0] == 1'b0) value = (even_sample(a - 1, b) + even_sample(a + 1, b) + 1) >> 1;
      else if (a[0] == 1'b0) value = (even_sample(a, b - 1) + even_sample(a, b + 1) + 1) >> 1;
      else value = (even_sample(a - 1, b - 1) + even_sample(a + 1, b + 1) + 1) >> 1;
      memo[key] = value;
      return value;
    endfunction
  endclass

  // Chroma plane after the luma planes, in 64-byte units
  function automatic bit [31:0] chroma_plane(bit [31:0] base, int stride, int h, bit depth10);
    bit [31:0] plane;
    plane = base + 32'(stride) * 32'((h + 3) / 4);
    if (depth10) plane += 32'(stride) * 32'((h + 15) / 16);
    return plane;
  endfunction

  // LSB plane of a 10-bit picture's chroma, after its chroma plane
  function automatic bit [31:0] chroma_lsb_plane(bit [31:0] base, int stride, int h);
    return chroma_plane(base, stride, h, 1) + 32'(stride) * 32'(((h + 1) / 2 + 3) / 4);
  endfunction

  // Byte of component c (0 Cb, 1 Cr) of chroma pair (u, y)
  function automatic maddr_t chroma_byte(bit [31:0] base, int stride, int h, bit depth10, int c,
                                         int u, int y);
    return msb_byte(chroma_plane(base, stride, h, depth10), stride, 2 * u + c, y);
  endfunction

  // Byte holding the low bits of component c of chroma pair (u, y). The chroma LSB
  // plane follows its chroma plane as the luma LSB plane follows the luma plane, so
  // lsb_byte finds it from the chroma plane and the chroma height.
  function automatic maddr_t chroma_lsb_byte(bit [31:0] base, int stride, int h, int c, int u,
                                             int y);
    return lsb_byte(chroma_plane(base, stride, h, 1), stride, (h + 1) / 2, 2 * u + c, y);
  endfunction

  // Units of memory a picture needs, with its chroma planes
  function automatic longint picture_units(int stride, int h, bit depth10, bit chroma);
    longint rows;
    longint chroma_rows;
    rows = (h + 3) / 4;
    chroma_rows = chroma ? ((h + 1) / 2 + 3) / 4 : 0;
    if (depth10) begin
      rows += (h + 15) / 16;
      if (chroma) chroma_rows += ((h + 1) / 2 + 15) / 16;
    end
    return longint'(stride) * (rows + chroma_rows);
  endfunction

  // Chroma of a reference or current picture: Cb and Cr planes of ceil(W/2) by
  // ceil(H/2) samples, and the chroma filter
  class wme_chroma;
    int width;
    int height;
    int depth;
    shortint unsigned pix[];
    int taps[ChromaPhases][ChromaTaps];
    int shift;
    // Chroma window area of the block being searched
    longint area_x0;
    longint area_x1;
    longint area_y0;
    longint area_y1;
    int memo[longint];

    function new();
      depth = 8;
    endfunction

    function void load(wme_mem mem, bit [31:0] base, int stride, int w, int h, bit depth10 = 0);
      int msb;
      int lsb;
      width = (w + 1) / 2;
      height = (h + 1) / 2;
      depth = depth10 ? 10 : 8;
      pix = new[2 * width * height];
      for (int c = 0; c < 2; c++)
      for (int y = 0; y < height; y++)
      for (int u = 0; u < width; u++) begin
        msb = int'(mem.read8(chroma_byte(base, stride, h, depth10, c, u, y)));
        if (depth10) begin
          lsb = int'(mem.read8(chroma_lsb_byte(base, stride, h, c, u, y)) >> (2 * ((2 * u + c) % 4))
              ) & 3;
          pix[(c*height+y)*width+u] = shortint'(4 * msb + lsb);
        end else begin
          pix[(c*height+y)*width+u] = shortint'(msb);
        end
      end
      area_x0 = 0;
      area_x1 = width - 1;
      area_y0 = 0;
      area_y1 = height - 1;
      memo.delete();
    endfunction

    function int pel(int c, longint u, longint y);
      return int'(pix[(c*height+y)*width+u]);
    endfunction

    // Current sample, repeating the last column and row
    function int cur_at(int c, longint u, longint y);
      return pel(c, min2(u, width - 1), min2(y, height - 1));
    endfunction

    // Clamp into the window area first, then replicate the picture's edge
    function int at(int c, longint u, longint y);
      return pel(c, clamp(clamp(u, area_x0, area_x1), 0, width - 1),
                 clamp(clamp(y, area_y0, area_y1), 0, height - 1));
    endfunction

    function void set_area(longint x0, longint x1, longint y0, longint y1);
      if (x0 == area_x0 && x1 == area_x1 && y0 == area_y0 && y1 == area_y1) return;
      area_x0 = x0;
      area_x1 = x1;
      area_y0 = y0;
      area_y1 = y1;
      memo.delete();
    endfunction

    function longint craw(int c, int px, longint u, longint y);
      longint sum;
      sum = 0;
      for (int k = -1; k <= 2; k++) sum += longint'(taps[px][k+1]) * at(c, u + k, y);
      return sum;
    endfunction

    // Sample at eighth-pel position (a, b) of component c
    function int sample (int c, longint a, longint b);
      longint key;
      longint u;
      longint y;
      longint sum;
      int px;
      int py;
      int value;
      key = (((a + (longint'(1) << 22)) << 25) + ((b + (longint'(1) << 22)) << 1)) + c;
      if (memo.exists(key)) return memo[key];
      u = a >>> 3;
      y = b >>> 3;
      px = int'(a & 7);
      py = int'(b & 7);
      sum = 0;
      for (int m = -1; m <= 2; m++) sum += longint'(taps[py][m+1]) * craw(c, px, u, y + m);
      if (shift > 0) sum = (sum + (longint'(1) << (2 * shift - 1))) >>> (2 * shift);
      value = int'(clamp(sum, 0, (longint'(1) << depth) - 1));
      memo[key] = value;
      return value;
    endfunction
  endclass

  // Result of one search of a job
  class wme_search_result;
    bit present;
    int list;
    int index;
    // Table entry, -1 for the descriptor's own search
    int entry;
    int pass;
    // Descriptor whose fields of this list are those of the search
    wme_desc view;
    bit [511:0] rec[];
    bit [511:0] area[];
    longint unsigned cost_sum;
    longint unsigned bi_sum;
    // Window centre of each block row
    int cx[];
    int cy[];

    // Kept for aggregation: the refinement region of each block, its 16x16 SADs in
    // raster order and the block's cost predictor
    int region_x[];
    int region_y[];
    int sad16[];
    longint pred_x[];
    longint pred_y[];

    // Per area: partitions whose blocks exist but whose candidate set is empty, and
    // the length of the carried list
    bit [8:0] area_empty[];
    int list_length[];
  endclass

  // Passes, windows and sum writes are structs rather than classes: every object a
  // simulator creates draws on the calling thread's random numbers, and the stimulus
  // of the existing tests must stay as it was.

  // Searches that share one window of a pass, on one reference
  typedef struct {
    bit [31:0] ref_pic;
    int searches[$];
    longint unsigned ref_bytes;
  } wme_window_t;

  // One walk over the stripes of its pictures; bit 0 of pictures is A, bit 1 is B
  typedef struct {
    int groups[$];
    int searches[$];
    bit [1:0] pictures;
    wme_window_t windows[$];
    longint unsigned ref_bytes;
    longint unsigned cur_bytes;
  } wme_pass_t;

  // Sum write of one table search: one beat with strobes on bytes 4 to 11
  typedef struct {
    maddr_t addr;
    bit [127:0] data;
    bit [15:0] strobe;
    int entry;
    int search;
    int pass;
  } wme_sum_write_t;

  // Result of one job
  class wme_job_result;
    int index;
    bit [31:0] words[32];
    wme_desc desc;
    int reason;
    bit [7:0] status;
    bit records_defined;
    bit computed;
    bit resolved;
    bit started;
    bit completed;
    wme_search_result search[Searches];
    wme_table_entry entries[$];
    bit table_read;
    wme_pass_t passes[$];
    wme_sum_write_t sum_writes[$];
    longint unsigned bi_sum[2];
    int bw;
    int bh;
    int aw;
    int ah;
    longint unsigned ref_bytes;
    longint unsigned cur_bytes;
    longint unsigned pred_bytes;
    longint unsigned pred_bytes_min;
    longint unsigned write_bytes;
    longint unsigned table_bytes;
    // Chroma tiles of the reference and current bytes above, counted in them as well
    longint unsigned chroma_ref_bytes;
    longint unsigned chroma_cur_bytes;
    int producers[$];

    // Table searches are created with the table, so that a job without one creates
    // as many objects as before
    function new();
      desc = new();
      for (int k = 0; k < 4; k++) search[k] = new();
    endfunction

    function bit present(int k);
      return search[k] != null && search[k].present;
    endfunction

    function bit [255:0] completion();
      bit [255:0] entry;
      entry = '0;
      entry[15:0] = index[15:0];
      entry[23:16] = status;
      entry[31:24] = reason[7:0];
      entry[63:32] = desc.cookie;
      if (status[1] == 1'b0) begin
        for (int s = 0; s < 4; s++) entry[64+32*s+:32] = search[s].cost_sum[31:0];
        entry[192+:32] = bi_sum[0][31:0];
        entry[224+:32] = bi_sum[1][31:0];
      end
      return entry;
    endfunction

    // Fields of search k, index 0 from the descriptor
    function wme_desc view(int k);
      if (search[k] == null || search[k].view == null) return desc;
      return search[k].view;
    endfunction

    function bit [31:0] ref_addr(int k);
      return view(k).ref_pic[k%4];
    endfunction

    function maddr_t record_addr(int k, int block);
      return (maddr_t'(view(k).record[k%4]) << 6) + maddr_t'(block) * 64;
    endfunction

    // Area records follow the block records of the field
    function maddr_t area_addr(int k, int area);
      return record_addr(k, bw * bh + area);
    endfunction

    // Table entry e, as a byte address
    function maddr_t entry_addr(int e);
      return (maddr_t'(desc.search_table) << 6) + maddr_t'(TableEntryBytes * e);
    endfunction
  endclass

  // Reference model of the block
  class wme_model;
    wme_mem mem;
    bit [7:0] cost_table[64];
    int taps[8];
    int filter_shift;
    int filter_length;
    int chroma_taps[ChromaPhases][ChromaTaps];
    int chroma_shift;
    maddr_t desc_base;
    int desc_size;
    wme_job_result results[int];
    bit [7:0] injected[int];
    bit verbose;
    int fetch_position[int];
    int table_jobs[$];
    int walk_fetch;
    int walk_end;
    bit walk_live;
    int start_log[$];
    int completion_log[$];

    function new();
      mem = new();
      for (int i = 0; i < 64; i++) cost_table[i] = 0;
      set_filter('{0, 1, -5, 20, 20, -5, 1, 0}, 5, 6);
      reset_chroma_filter();
      desc_size = 2;
    endfunction

    function void set_filter(int t[8], int s, int n);
      taps = t;
      filter_shift = s;
      filter_length = n;
    endfunction

    // Register images of the filter
    function bit [31:0] taps_word(int half);
      bit [31:0] w;
      for (int i = 0; i < 4; i++) w[8*i+:8] = taps[4*half+i][7:0];
      return w;
    endfunction

    function bit [31:0] filter_ctrl_word();
      return {24'd0, filter_length[3:0], filter_shift[3:0]};
    endfunction

    // Chroma filter: taps h[p][k] of offsets k = -1 to 2 at index k + 1
    function void set_chroma_filter(int t[ChromaPhases][ChromaTaps], int s);
      chroma_taps  = t;
      chroma_shift = s;
    endfunction

    // Reset value, the bilinear filter (0, 8 - p, p, 0) with shift 3
    function void reset_chroma_filter();
      for (int p = 0; p < ChromaPhases; p++) chroma_taps[p] = '{0, 8 - p, p, 0};
      chroma_shift = 3;
    endfunction

    // Register images: CHROMA_TAPS[p] and CHROMA_CTRL
    function bit [31:0] chroma_taps_word(int p);
      bit [31:0] w;
      for (int k = 0; k < ChromaTaps; k++) w[8*k+:8] = chroma_taps[p][k][7:0];
      return w;
    endfunction

    function bit [31:0] chroma_ctrl_word();
      return {29'd0, chroma_shift[2:0]};
    endfunction

    function int ring(int index);
      return ((index % desc_size) + desc_size) % desc_size;
    endfunction

    function wme_desc desc_at(int index);
      bit [31:0] w[32];
      wme_desc d;
      if (results.exists(index)) return results[index].desc;
      for (int i = 0; i < 32; i++) w[i] = mem.read32(desc_base + maddr_t'(index) * 128 + 4 * i);
      d = new();
      d.unpack(w);
      return d;
    endfunction

    // Entries p to p + offset carry one group tag, so they are of one unbroken run
    function bit same_group(int p, int offset);
      int tag;
      tag = desc_at(p).group;
      if (offset < 0) begin
        for (int k = offset; k < 0; k++) if (desc_at(ring(p + k)).group != tag) return 0;
      end else begin
        for (int k = 1; k <= offset; k++) if (desc_at(ring(p + k)).group != tag) return 0;
      end
      return 1;
    endfunction

    // Entry index + offset was fetched after entry index in the current walk
    function bit fetched_after(int index, int offset);
      int named;
      named = ring(index + offset);
      if (!fetch_position.exists(index) || !fetch_position.exists(named)) return 0;
      return fetch_position[named] == fetch_position[index] + offset;
    endfunction

    // Producer rule of one offset: 0 passes, 12 fails, -1 while the named entry is not fetched
    function int check_producer(int index, bit [7:0] raw);
      int offset;
      int named;
      wme_desc me;
      wme_desc other;
      if (raw == ProducerNone) return 0;
      offset = sext8(raw);
      if (!((offset >= -15 && offset <= -1) || (offset >= 1 && offset <= 3))) return 12;
      named = ring(index + offset);
      me = desc_at(index);
      other = desc_at(named);
      if (offset < 0) begin
        // An entry not fetched since reset or INIT is of another group
        if (!fetch_position.exists(named)) return 0;
        if (same_group(index, offset) && other.layer >= me.layer) return 12;
        return 0;
      end
      if (!fetched_after(index, offset)) return -1;
      if (!(same_group(index, offset) && other.layer < me.layer)) return 12;
      return 0;
    endfunction

    // Rules 1, 2, 3 and 15, which come before any read of the search table
    function int early_reason(wme_desc d);
      if (d.width < 16 || d.width > 4096 || d.height < 16 || d.height > 2304) return 1;
      if (d.stride < d.blocks_x()) return 2;
      if (!(d.refs_a == 1 || d.refs_a == 2)) return 3;
      if (d.pair && !(d.refs_b == 1 || d.refs_b == 2)) return 3;
      if (!d.pair && d.refs_b != 0) return 3;
      if (d.more_refs[1] > 0 && d.refs_a != 2) return 15;
      if ((d.more_refs[2] > 0 || d.more_refs[3] > 0) && !d.pair) return 15;
      if (d.more_refs[3] > 0 && d.refs_b != 2) return 15;
      return 0;
    endfunction

    // Validation reason, zero for a valid job and -1 while a later producer is not fetched
    function int validate(int index);
      wme_job_result r;
      wme_desc d;
      wme_desc v;
      bit pending;
      int verdict;
      int members[$];
      r = results[index];
      d = r.desc;
      verdict = early_reason(d);
      if (verdict != 0) return verdict;
      if (d.range_y > 24 || d.range_x > (d.merged ? 96 : 48)) return 4;
      if (d.refine_x > d.range_x || d.refine_y > d.range_y) return 5;
      if (d.merged && d.pairing && d.pair) begin
        for (int i = 0; i <= MoreRefsMax; i++) begin
          group_members(r, i, 3, members);
          if (window_count(r, members) > 2) return 6;
        end
      end
      if (d.gop_log2 > 4 || d.gop_level > d.gop_log2) return 7;
      if (d.layer == 0 && d.spatial_on()) return 8;
      if (d.spatial_on() && (d.src_blocks_x < 1 || d.src_blocks_x > 256 ||
                             d.src_blocks_y < 1 || d.src_blocks_y > 144))
        return 9;

      // Rules over every present search, table searches included
      for (int k = 0; k < Searches; k++) begin
        if (!r.present(k)) continue;
        v = r.view(k);
        for (int o = 0; o < Searches; o++) begin
          if (!r.present(o)) continue;
          if (d.spatial_on() && v.spatial[k%4] == r.view(o).record[o%4]) return 10;
          if (d.temporal_on() && v.temporal[k%4] == r.view(o).record[o%4]) return 10;
        end
      end
      if (d.temporal_on()) begin
        for (int k = 0; k < Searches; k++) begin
          if (!r.present(k)) continue;
          v = r.view(k);
          if (v.dist_cur[k%4] == 0 || abs64(v.dist_cur[k%4]) > 16) return 11;
          if (v.dist_src[k%4] == 0 || abs64(v.dist_src[k%4]) > 16) return 11;
        end
      end
      pending = 0;
      for (int k = 0; k < Searches; k++) begin
        if (!r.present(k)) continue;
        v = r.view(k);
        if (d.spatial_on()) begin
          verdict = check_producer(index, v.spatial_prod[k%4]);
          if (verdict > 0) return 12;
          if (verdict < 0) pending = 1;
        end
        if (d.temporal_on()) begin
          verdict = check_producer(index, v.temporal_prod[k%4]);
          if (verdict > 0) return 12;
          if (verdict < 0) pending = 1;
        end
      end
      if (pending) return -1;
      if (d.aggregate && !d.level_cplus) return 13;
      if (d.aggregate && d.region_vectors() > AggregateMaxCandidates) return 14;
      if (d.chroma_on() && !d.frac_enable) return ReasonChroma;
      return 0;
    endfunction

    // Ring indices of the producers of a valid job
    function void find_producers(wme_job_result r);
      wme_desc d;
      wme_desc v;
      bit [7:0] raw;
      int q;
      bit dup;
      d = r.desc;
      r.producers.delete();
      for (int k = 0; k < Searches; k++) begin
        if (!r.present(k)) continue;
        v = r.view(k);
        for (int kind = 0; kind < 2; kind++) begin
          if (kind == 0 && !d.spatial_on()) continue;
          if (kind == 1 && !d.temporal_on()) continue;
          raw = (kind == 0) ? v.spatial_prod[k%4] : v.temporal_prod[k%4];
          if (raw == ProducerNone) continue;
          q   = ring(r.index + sext8(raw));
          dup = 0;
          foreach (r.producers[i]) if (r.producers[i] == q) dup = 1;
          if (!dup) r.producers.push_back(q);
        end
      end
    endfunction

    // Reset or INIT: the table is empty and earlier descriptors are forgotten
    function void init();
      fetch_position.delete();
      table_jobs.delete();
      start_log.delete();
      completion_log.delete();
      walk_live = 0;
    endfunction

    // Entries first to first + count - 1 are submitted; the walk goes as far as it can
    function void run(int first, int count);
      int index;
      wme_job_result r;
      if (results.num() == 0) init();
      // After an abort fetch resumes at DESC_CONS with an empty table
      if (!walk_live || ring(first) != ring(walk_end)) begin
        table_jobs.delete();
        walk_fetch = first;
        walk_end   = first;
        walk_live  = 1;
      end
      for (int k = 0; k < count; k++) begin
        index = ring(first + k);
        r = new();
        r.index = index;
        for (int i = 0; i < 32; i++)
        r.words[i] = mem.read32(desc_base + maddr_t'(index) * 128 + 4 * i);
        r.desc.unpack(r.words);
        r.status = StatusValid;
        r.records_defined = 1;
        r.write_bytes = 32;
        r.bw = r.desc.blocks_x();
        r.bh = r.desc.blocks_y();
        r.aw = r.desc.aggregate ? r.desc.areas_x() : 0;
        r.ah = r.desc.aggregate ? r.desc.areas_y() : 0;
        read_table(r);
        setup_searches(r);
        results[index] = r;
      end
      walk_end += count;
      walk();
    endfunction

    // Four-job table: fetch in ring order, start by the job-order rule, complete in ring order
    function void walk();
      int pick;
      forever begin
        while (table_jobs.size() < TableJobs && walk_fetch != walk_end) begin
          fetch_position[ring(walk_fetch)] = walk_fetch;
          table_jobs.push_back(ring(walk_fetch));
          walk_fetch++;
        end
        resolve();
        pick = next_start();
        if (pick >= 0) begin
          start(pick);
        end else if (table_jobs.size() > 0 && results[table_jobs[0]].started) begin
          results[table_jobs[0]].completed = 1;
          completion_log.push_back(table_jobs.pop_front());
        end else if (table_jobs.size() == TableJobs) begin
          fail_oldest();
        end else begin
          return;
        end
      end
    endfunction

    // Validation of every fetched job whose later producers are now fetched
    function void resolve();
      wme_job_result r;
      int reason;
      foreach (table_jobs[i]) begin
        r = results[table_jobs[i]];
        if (r.resolved) continue;
        reason = validate(r.index);
        if (reason < 0) continue;
        r.resolved = 1;
        r.reason   = reason;
        if (reason != 0) begin
          // An invalid job counts as started and completed with an error
          r.status |= StatusInvalid;
          r.records_defined = 0;
          r.started = 1;
          r.computed = 1;
        end else begin
          find_producers(r);
          plan_passes(r);
        end
      end
    endfunction

    // A producer still in the table must have started; one that left it or was never
    // fetched is ready
    function bit producers_started(wme_job_result r);
      foreach (r.producers[i]) begin
        if (r.producers[i] == r.index) continue;
        foreach (table_jobs[k])
        if (table_jobs[k] == r.producers[i] && !results[table_jobs[k]].started) return 0;
      end
      return 1;
    endfunction

    // Table slot of the next job to start, -1 for none
    function int next_start();
      int oldest;
      int pick;
      int tag;
      wme_job_result r;
      oldest = -1;
      foreach (table_jobs[i]) begin
        r = results[table_jobs[i]];
        if (r.resolved && r.reason == 0 && !r.started) begin
          oldest = i;
          break;
        end
      end
      if (oldest < 0) return -1;
      tag  = results[table_jobs[oldest]].desc.group;
      pick = -1;
      for (int i = oldest; i < table_jobs.size(); i++) begin
        r = results[table_jobs[i]];
        if (r.desc.group != tag) break;
        if (!r.resolved || r.reason != 0 || r.started || !producers_started(r)) continue;
        if (pick < 0 || r.desc.layer < results[table_jobs[pick]].desc.layer) pick = i;
      end
      return pick;
    endfunction

    // A job starts and is searched at once; its producers have finished by then
    function void start(int slot);
      wme_job_result r;
      wme_job_result p;
      r = results[table_jobs[slot]];
      r.started = 1;
      start_log.push_back(r.index);
      foreach (r.producers[i]) begin
        if (!fetch_position.exists(r.producers[i]) || !results.exists(r.producers[i])) continue;
        p = results[r.producers[i]];
        if ((p.status & StatusFaults) != 0) r.status |= StatusSourceFailed;
        if (p.reason == 0 && (!p.records_defined || (p.status & StatusErrors) != 0))
          r.records_defined = 0;
      end
      if (injected.exists(r.index)) begin
        r.status |= injected[r.index];
        if ((injected[r.index] & (StatusReadError | StatusWriteError)) != 0) r.records_defined = 0;
      end
      compute(r);
      r.computed = 1;
    endfunction

    // Full table with nothing to start: the oldest job fails with reason 12
    function void fail_oldest();
      wme_job_result r;
      r = results[table_jobs[0]];
      r.resolved = 1;
      r.reason = 12;
      r.status = StatusValid | StatusInvalid;
      r.records_defined = 0;
      r.started = 1;
      r.computed = 1;
      r.producers.delete();
    endfunction

    // Vector cost of quarter-pel vector q against predictor p
    function longint mvcost(int lambda, longint qx, longint qy, longint px, longint py);
      longint dx;
      longint dy;
      dx = min2(abs64(qx - px), 63);
      dy = min2(abs64(qy - py), 63);
      return (longint'(lambda) * cost_table[dx] + longint'(lambda) * cost_table[dy] + 8) >> 4;
    endfunction

    function longint source_vector(maddr_t field, int block, bit y);
      bit [31:0] w;
      w = mem.read32((field << 6) + maddr_t'(block) * 64);
      return y ? sext16(w[31:16]) : sext16(w[15:0]);
    endfunction

    function longint scale_spatial(longint v, int scale);
      return sat16((v * scale + 128) >>> 8);
    endfunction

    function longint scale_temporal(longint v, int dist_cur, int dist_src);
      longint f;
      f = longint'(dist_cur) * ((dist_src < 0) ? -1 : 1) * Recip[abs64(dist_src)];
      return sat16((v * f + 8192) >>> 14);
    endfunction

    function int spatial_block(wme_desc d, int bx, int by, int kind, bit y);
      longint sbx;
      longint sby;
      sbx = min2(((16 * longint'(bx) + 8) * d.pos_scale_x) >> 20, d.src_blocks_x - 1);
      sby = min2(((16 * longint'(by) + 8) * d.pos_scale_y) >> 20, d.src_blocks_y - 1);
      case (kind)
        3: sbx = max2(sbx - 1, 0);
        4: sbx = min2(sbx + 1, d.src_blocks_x - 1);
        5: sby = max2(sby - 1, 0);
        6: sby = min2(sby + 1, d.src_blocks_y - 1);
        default: ;
      endcase
      return int'(sby * d.src_blocks_x + sbx);
    endfunction

    // Predictor i of a block before rounding, except the window centre
    function void predictor(wme_desc d, int s, int bx, int by, int i, output longint qx,
                            output longint qy);
      int block;
      qx = 0;
      qy = 0;
      if (i >= 2 && i <= 6) begin
        block = spatial_block(d, bx, by, i, 0);
        qx = scale_spatial(source_vector(maddr_t'(d.spatial[s]), block, 0), d.mv_scale_x);
        qy = scale_spatial(source_vector(maddr_t'(d.spatial[s]), block, 1), d.mv_scale_y);
      end else if (i == 7) begin
        block = by * d.blocks_x() + bx;
        qx = scale_temporal(source_vector(maddr_t'(d.temporal[s]), block, 0), d.dist_cur[s],
                            d.dist_src[s]);
        qy = scale_temporal(source_vector(maddr_t'(d.temporal[s]), block, 1), d.dist_cur[s],
                            d.dist_src[s]);
      end
    endfunction

    function void primary(wme_desc d, int s, int bx, int by, output longint px, output longint py);
      px = 0;
      py = 0;
      if (d.pred_enable[2]) predictor(d, s, bx, by, 2, px, py);
      else if (d.pred_enable[7]) predictor(d, s, bx, by, 7, px, py);
    endfunction

    // SADs of the four 8x8 quadrants at an integer vector
    function void quadrant_sads(wme_plane cur, wme_plane ref_plane, int x0, int y0, longint vx,
                                longint vy, output longint sad[4]);
      int q;
      for (int i = 0; i < 4; i++) sad[i] = 0;
      for (int w = 0; w < 16; w++)
      for (int u = 0; u < 16; u++) begin
        q = (w / 8) * 2 + (u / 8);
        sad[q] += abs64(cur.cur_at(x0 + u, y0 + w) - ref_plane.at(x0 + u + vx, y0 + w + vy));
      end
    endfunction

    function void partition_sads(longint quad[4], output longint sad[9]);
      sad[0] = quad[0] + quad[1] + quad[2] + quad[3];
      sad[1] = quad[0] + quad[1];
      sad[2] = quad[2] + quad[3];
      sad[3] = quad[0] + quad[2];
      sad[4] = quad[1] + quad[3];
      sad[5] = quad[0];
      sad[6] = quad[1];
      sad[7] = quad[2];
      sad[8] = quad[3];
    endfunction

    function longint frac_sad(wme_plane cur, wme_plane ref_plane, int x0, int y0, int p, longint qx,
                              longint qy);
      longint sum;
      sum = 0;
      for (int w = PartW[p]; w < PartW[p] + PartHeight[p]; w++)
      for (int u = PartU[p]; u < PartU[p] + PartWidth[p]; u++)
      sum += abs64(
          cur.cur_at(
              x0 + u, y0 + w
          ) - ref_plane.sample(
              4 * longint'(x0 + u) + qx, 4 * longint'(y0 + w) + qy)
      );
      return sum;
    endfunction

    // Window-area rule on one axis
    function bit axis_inside(longint q, int start, int size, longint lo, longint hi);
      longint first;
      longint last;
      int margin_length;
      margin_length = (filter_length < 2) ? 2 : filter_length;
      first = start + (q >>> 2);
      last  = first + size - 1;
      // Lengths below 2 keep the margins of length 2
      if (q[1:0] != 2'b00) begin
        first = first - (margin_length / 2 - 1);
        last  = last + margin_length / 2;
      end
      return first >= lo && last <= hi;
    endfunction

    // Weighted chroma term of the cost
    function longint chroma_term(wme_desc d, longint sad);
      return (longint'(d.chroma_weight) * sad + 8) >> 4;
    endfunction

    // Chroma window area of block (bx, by): the chroma samples under its luma window area
    function void set_chroma_area(wme_chroma plane, wme_desc d, int bx, int by, longint cx,
                                  longint cy);
      plane.set_area(floor_div(16 * bx + cx - d.range_x, 2),
                     floor_div(16 * bx + cx + d.range_x + 15, 2),
                     floor_div(16 * by + cy - d.range_y, 2),
                     floor_div(16 * by + cy + d.range_y + 15, 2));
    endfunction

    // Chroma SAD of partition p at quarter-pel vector q, read in eighth pel
    function longint chroma_sad(wme_chroma cur, wme_chroma ref_plane, int bx, int by, int p,
                                longint qx, longint qy);
      longint sum;
      sum = 0;
      for (int c = 0; c < 2; c++)
      for (int w = PartW[p] / 2; w < (PartW[p] + PartHeight[p]) / 2; w++)
      for (int u = PartU[p] / 2; u < (PartU[p] + PartWidth[p]) / 2; u++)
      sum += abs64(
          cur.cur_at(
              c, 8 * bx + u, 8 * by + w
          ) - ref_plane.sample(
              c, 8 * longint'(8 * bx + u) + qx, 8 * longint'(8 * by + w) + qy)
      );
      return sum;
    endfunction

    // Search of one block, returning its record. With keep given, the region and its
    // 16x16 SADs are stored there for aggregation.
    function bit [511:0] search_block(wme_desc d, wme_plane cur, wme_plane ref_plane, int bx,
                                      int by, longint cx, longint cy, longint pred_q[8][2],
                                  longint px,
                                  longint py,
                                  wme_search_result keep = null,
                                  int block = 0,
                                  wme_chroma cur_chroma = null,
                                  wme_chroma ref_chroma = null);
      bit [511:0] rec;
      int x0;
      int y0;
      longint xlo;
      longint xhi;
      longint ylo;
      longint yhi;
      longint cand_x[$];
      longint cand_y[$];
      longint quad[4];
      longint sad[9];
      longint cost;
      longint best_cost[9];
      longint best_x[9];
      longint best_y[9];
      longint bpx;
      longint bpy;
      longint bp_cost;
      bit have_pred;
      longint vx;
      longint vy;
      longint rx0;
      longint ry0;
      longint cq_x;
      longint cq_y;
      longint step;
      longint start_x;
      longint start_y;
      int predictors;
      int span;

      x0 = 16 * bx;
      y0 = 16 * by;
      xlo = cx - d.range_x;
      xhi = cx + d.range_x;
      ylo = cy - d.range_y;
      yhi = cy + d.range_y;

      // Predictor candidates and the best predictor
      have_pred = 0;
      bp_cost = 0;
      bpx = cx;
      bpy = cy;
      for (int i = 0; i < 8; i++) begin
        if (!d.pred_enable[i]) continue;
        vx = clamp((pred_q[i][0] + 2) >>> 2, xlo, xhi);
        vy = clamp((pred_q[i][1] + 2) >>> 2, ylo, yhi);
        cand_x.push_back(vx);
        cand_y.push_back(vy);
        quadrant_sads(cur, ref_plane, x0, y0, vx, vy, quad);
        cost = quad[0] + quad[1] + quad[2] + quad[3] + mvcost(d.lambda, 4 * vx, 4 * vy, px, py);
        if (!have_pred || key_less(cost, 4 * vx, 4 * vy, bp_cost, 4 * bpx, 4 * bpy)) begin
          have_pred = 1;
          bp_cost = cost;
          bpx = vx;
          bpy = vy;
        end
      end

      // Refinement region
      rx0 = clamp(bpx - d.refine_x, xlo, xhi - 2 * d.refine_x);
      ry0 = clamp(bpy - d.refine_y, ylo, yhi - 2 * d.refine_y);
      predictors = cand_x.size();
      span = d.region_vectors();
      if (keep != null) begin
        keep.region_x[block] = int'(rx0);
        keep.region_y[block] = int'(ry0);
      end
      for (longint y = ry0; y <= ry0 + 2 * d.refine_y; y++)
      for (longint x = rx0; x <= rx0 + 2 * d.refine_x; x++) begin
        cand_x.push_back(x);
        cand_y.push_back(y);
      end

      // Integer best per partition
      foreach (cand_x[c]) begin
        quadrant_sads(cur, ref_plane, x0, y0, cand_x[c], cand_y[c], quad);
        partition_sads(quad, sad);
        if (keep != null && c >= predictors) keep.sad16[block*span+c-predictors] = int'(sad[0]);
        for (int p = 0; p < 9; p++) begin
          cost = sad[p] + mvcost(d.lambda, 4 * cand_x[c], 4 * cand_y[c], px, py);
          if (c == 0 || key_less(
                  cost, 4 * cand_x[c], 4 * cand_y[c], best_cost[p], best_x[p], best_y[p]
              )) begin
            best_cost[p] = cost;
            best_x[p] = 4 * cand_x[c];
            best_y[p] = 4 * cand_y[c];
          end
        end
      end

      // Half and quarter passes. With chroma on, the integer best's cost takes its
      // chroma term before the half pass compares it.
      if (d.frac_enable) begin
        if (ref_chroma != null) set_chroma_area(ref_chroma, d, bx, by, cx, cy);
        for (int p = 0; p < 9; p++) begin
          if (ref_chroma != null)
            best_cost[p] += chroma_term(
                d, chroma_sad(cur_chroma, ref_chroma, bx, by, p, best_x[p], best_y[p])
            );
          for (int pass = 0; pass < 2; pass++) begin
            step = (pass == 0) ? 2 : 1;
            start_x = best_x[p];
            start_y = best_y[p];
            for (longint dy = -1; dy <= 1; dy++)
            for (longint dx = -1; dx <= 1; dx++) begin
              if (dx == 0 && dy == 0) continue;
              cq_x = start_x + dx * step;
              cq_y = start_y + dy * step;
              if (!axis_inside(cq_x, x0 + PartU[p], PartWidth[p], x0 + xlo, x0 + xhi + 15))
                continue;
              if (!axis_inside(cq_y, y0 + PartW[p], PartHeight[p], y0 + ylo, y0 + yhi + 15))
                continue;
              cost = frac_sad(cur, ref_plane, x0, y0, p, cq_x, cq_y) +
                  mvcost(d.lambda, cq_x, cq_y, px, py);
              if (ref_chroma != null)
                cost += chroma_term(
                    d, chroma_sad(cur_chroma, ref_chroma, bx, by, p, cq_x, cq_y)
                );
              if (key_less(cost, cq_x, cq_y, best_cost[p], best_x[p], best_y[p])) begin
                best_cost[p] = cost;
                best_x[p] = cq_x;
                best_y[p] = cq_y;
              end
            end
          end
        end
      end

      rec = '0;
      for (int p = 0; p < 9; p++) begin
        rec[32*p+:16] = best_x[p][15:0];
        rec[32*p+16+:16] = best_y[p][15:0];
        rec[288+20*p+:20] = best_cost[p][19:0];
      end
      rec[489] = d.frac_enable;
      rec[490] = d.chroma_on();
      return rec;
    endfunction

    // Partition aggregation

    function bit area_blocks_exist(wme_job_result r, int a, int ar, int p);
      return 4 * a + AreaCol[p] + AreaCols[p] <= r.bw && 4 * ar + AreaRow[p] + AreaRows[p] <= r.bh;
    endfunction

    function int area_block(wme_job_result r, int a, int ar, int p, int k);
      return (4 * ar + AreaRow[p] + k / AreaCols[p]) * r.bw + 4 * a + AreaCol[p] + k % AreaCols[p];
    endfunction

    // Vector inside the refinement region of every block of partition p
    function bit in_regions(wme_job_result r, int s, int a, int ar, int p, longint vx, longint vy);
      int block;
      longint left;
      longint top;
      for (int k = 0; k < AreaCols[p] * AreaRows[p]; k++) begin
        block = area_block(r, a, ar, p, k);
        left = r.search[s].region_x[block];
        top = r.search[s].region_y[block];
        if (vx < left || vx > left + 2 * r.desc.refine_x) return 0;
        if (vy < top || vy > top + 2 * r.desc.refine_y) return 0;
      end
      return 1;
    endfunction

    // Sum of the kept 16x16 SADs over the blocks of partition p
    function longint area_sad(wme_job_result r, int s, int a, int ar, int p, longint vx,
                              longint vy);
      wme_search_result sr;
      int block;
      int offset;
      longint sum;
      sr  = r.search[s];
      sum = 0;
      for (int k = 0; k < AreaCols[p] * AreaRows[p]; k++) begin
        block = area_block(r, a, ar, p, k);
        offset = int'(vy - sr.region_y[block]) * (2 * r.desc.refine_x + 1) +
            int'(vx - sr.region_x[block]);
        sum += sr.sad16[block*r.desc.region_vectors()+offset];
      end
      return sum;
    endfunction

    // Area records of one search
    function void aggregate_search(wme_job_result r, int s);
      int order[9] = '{1, 2, 5, 6, 7, 8, 0, 3, 4};
      wme_search_result sr;
      wme_desc d;
      int area;
      int p;
      int block;
      int corner;
      int bottom;
      longint xlo;
      longint xhi;
      longint ylo;
      longint yhi;
      longint px;
      longint py;
      longint cost;
      longint cand_x[$];
      longint cand_y[$];
      longint top_cost[$];
      longint list_x[$];
      longint list_y[$];
      bit taken[$];
      int pick;
      bit valid;
      longint best_cost;
      longint best_x;
      longint best_y;
      bit [511:0] rec;
      sr = r.search[s];
      d = r.desc;
      sr.area = new[r.aw * r.ah];
      sr.area_empty = new[r.aw * r.ah];
      sr.list_length = new[r.aw * r.ah];
      for (int ar = 0; ar < r.ah; ar++)
      for (int a = 0; a < r.aw; a++) begin
        area = ar * r.aw + a;
        rec = '0;
        sr.area_empty[area] = '0;
        list_x.delete();
        list_y.delete();
        foreach (order[i]) begin
          p = order[i];
          if (!area_blocks_exist(r, a, ar, p)) continue;
          cand_x.delete();
          cand_y.delete();

          // Candidate set
          if (p == 0 || p == 3 || p == 4) begin
            bottom = (p == 0) ? 2 : (p == 3) ? 7 : 8;
            foreach (list_x[k])
            if (in_regions(r, s, a, ar, bottom, list_x[k], list_y[k])) begin
              cand_x.push_back(list_x[k]);
              cand_y.push_back(list_y[k]);
            end
          end else begin
            xlo = -(longint'(1) << 40);
            ylo = xlo;
            xhi = longint'(1) << 40;
            yhi = xhi;
            for (int k = 0; k < AreaCols[p] * AreaRows[p]; k++) begin
              block = area_block(r, a, ar, p, k);
              xlo = max2(xlo, sr.region_x[block]);
              ylo = max2(ylo, sr.region_y[block]);
              xhi = min2(xhi, sr.region_x[block] + 2 * d.refine_x);
              yhi = min2(yhi, sr.region_y[block] + 2 * d.refine_y);
            end
            for (longint y = ylo; y <= yhi; y++)
            for (longint x = xlo; x <= xhi; x++) begin
              cand_x.push_back(x);
              cand_y.push_back(y);
            end
          end
          if (cand_x.size() == 0) begin
            // An empty list only counts when the 64x32 top had its blocks
            if (p == 1 || p == 2 || p >= 5 || area_blocks_exist(r, a, ar, 1))
              sr.area_empty[area][p] = 1'b1;
            continue;
          end

          // Least key against the top-left block's cost predictor
          corner = area_block(r, a, ar, p, 0);
          px = sr.pred_x[corner];
          py = sr.pred_y[corner];
          valid = 0;
          top_cost.delete();
          foreach (cand_x[c]) begin
            cost = area_sad(r, s, a, ar, p, cand_x[c], cand_y[c]) +
                mvcost(d.lambda, 4 * cand_x[c], 4 * cand_y[c], px, py);
            if (p == 1) top_cost.push_back(cost);
            if (!valid || key_less(
                    cost, 4 * cand_x[c], 4 * cand_y[c], best_cost, best_x, best_y
                )) begin
              valid = 1;
              best_cost = cost;
              best_x = 4 * cand_x[c];
              best_y = 4 * cand_y[c];
            end
          end
          rec[32*p+:16] = best_x[15:0];
          rec[32*p+16+:16] = best_y[15:0];
          rec[288+21*p+:21] = best_cost[20:0];
          rec[477+p] = 1'b1;
          rec[486+2*p+:2] = best_cost[22:21];

          // Carried list: the least 64x32-top keys, in key order
          if (p == 1) begin
            taken.delete();
            foreach (cand_x[c]) taken.push_back(0);
            while (list_x.size() < AreaListLength && list_x.size() < cand_x.size()) begin
              pick = -1;
              foreach (cand_x[c]) begin
                if (taken[c]) continue;
                if (pick < 0 || key_less(
                        top_cost[c],
                        4 * cand_x[c],
                        4 * cand_y[c],
                        top_cost[pick],
                        4 * cand_x[pick],
                        4 * cand_y[pick]
                    ))
                  pick = c;
              end
              taken[pick] = 1;
              list_x.push_back(cand_x[pick]);
              list_y.push_back(cand_y[pick]);
            end
          end
        end
        sr.list_length[area] = list_x.size();
        sr.area[area] = rec;
      end
    endfunction

    // More references per list

    // Entries of the search table, read only when the early rules pass
    function void read_table(wme_job_result r);
      wme_table_entry entry;
      bit [31:0] w[5];
      int count;
      r.entries.delete();
      r.table_read  = 0;
      r.table_bytes = 0;
      if (!r.desc.further() || early_reason(r.desc) != 0) return;
      count = r.desc.table_entries();
      for (int e = 0; e < count; e++) begin
        for (int j = 0; j < 5; j++) w[j] = mem.read32(r.entry_addr(e) + maddr_t'(4 * j));
        entry = new();
        entry.unpack(w);
        r.entries.push_back(entry);
      end
      r.table_read  = 1;
      r.table_bytes = 64 * ((count + 1) / 2);
    endfunction

    function void setup_searches(wme_job_result r);
      wme_search_result sr;
      wme_desc d;
      d = r.desc;
      foreach (r.search[k]) begin
        if (k >= 4 && !(r.table_read && d.present_at(k % 4, k / 4))) continue;
        if (r.search[k] == null) r.search[k] = new();
        sr = r.search[k];
        sr.list = k % 4;
        sr.index = k / 4;
        sr.pass = -1;
        sr.entry = -1;
        sr.view = d;
        sr.present = d.present(sr.list);
        if (sr.index > 0) begin
          sr.entry = d.entry_of(sr.list, sr.index);
          sr.view  = r.entries[sr.entry].view(d, sr.list);
        end
      end
    endfunction

    // Present searches of index group i on the pictures of a mask (bit 0 A, bit 1 B)
    function void group_members(wme_job_result r, int i, bit [1:0] pictures, output int members[$]);
      members.delete();
      for (int s = 0; s < 4; s++)
      if (pictures[s/2] && r.present(4 * i + s)) members.push_back(4 * i + s);
    endfunction

    // Windows of a set of searches in search order. With further references every
    // search on one reference shares; without them only a search of picture B joins
    // the first lone search of picture A on its reference, as in release 1.2.
    function void make_windows(wme_job_result r, int members[$], output wme_window_t windows[$]);
      wme_window_t w;
      int target;
      bit [31:0] ref_pic;
      windows.delete();
      foreach (members[m]) begin
        ref_pic = r.ref_addr(members[m]);
        target = -1;
        foreach (windows[j]) begin
          if (target >= 0 || windows[j].ref_pic != ref_pic) continue;
          if (r.desc.further()) target = j;
          else if (r.desc.pair && r.desc.pairing && members[m] % 4 >= 2 &&
                   windows[j].searches.size() == 1 && windows[j].searches[0] % 4 < 2)
            target = j;
        end
        if (target < 0) begin
          w.ref_pic = ref_pic;
          w.searches.delete();
          w.ref_bytes = 0;
          windows.push_back(w);
          target = windows.size() - 1;
        end
        windows[target].searches.push_back(members[m]);
      end
    endfunction

    function int window_count(wme_job_result r, int members[$]);
      wme_window_t windows[$];
      make_windows(r, members, windows);
      return windows.size();
    endfunction

    function bit pass_fits(wme_job_result r, int members[$]);
      if (members.size() > (r.desc.aggregate ? PassSearchesAggregate : PassSearches)) return 0;
      return window_count(r, members) <= (r.desc.merged ? PassWindowsMerged : PassWindows);
    endfunction

    // First fit of whole index groups, picture A apart from B when pairing is clear
    function void plan_passes(wme_job_result r);
      bit [1:0] units[$];
      int left[$];
      int members[$];
      int trial[$];
      int slot;
      wme_pass_t p;
      r.passes.delete();
      if (r.desc.pair && !r.desc.pairing) units = '{2'b01, 2'b10};
      else units = '{2'b11};
      foreach (units[u]) begin
        left.delete();
        for (int i = 0; i <= MoreRefsMax; i++) begin
          group_members(r, i, units[u], members);
          if (members.size() > 0) left.push_back(i);
        end
        while (left.size() > 0) begin
          p.groups.delete();
          p.pictures = '0;
          p.ref_bytes = 0;
          p.cur_bytes = 0;
          p.groups.push_back(left.pop_front());
          group_members(r, p.groups[0], units[u], members);
          p.searches = members;
          slot = 0;
          while (slot < left.size()) begin
            group_members(r, left[slot], units[u], members);
            trial = {p.searches, members};
            if (pass_fits(r, trial)) begin
              p.groups.push_back(left[slot]);
              p.searches = trial;
              left.delete(slot);
            end else begin
              slot++;
            end
          end
          foreach (p.searches[m]) begin
            p.pictures[p.searches[m]%4/2] = 1'b1;
            r.search[p.searches[m]].pass = r.passes.size();
          end
          make_windows(r, p.searches, p.windows);
          r.passes.push_back(p);
        end
      end
    endfunction

    // Centre of a window shared by n searches, from the sums of their clamped centres
    function void shared_centre(longint sum_x, longint sum_y, int n, output longint cx,
                                output longint cy);
      cx = 16 * floor_div(sum_x, 16 * n);
      cy = 4 * floor_div(sum_y, 4 * n);
    endfunction

    // Sum writes of the table searches, pass by pass, also into the model's memory
    function void table_sums(wme_job_result r);
      wme_sum_write_t sw;
      wme_search_result sr;
      r.sum_writes.delete();
      foreach (r.passes[p]) begin
        foreach (r.passes[p].searches[m]) begin
          sr = r.search[r.passes[p].searches[m]];
          if (sr.index == 0) continue;
          sw.addr = r.entry_addr(sr.entry) + 16;
          sw.data = '0;
          sw.data[32+:32] = sr.cost_sum[31:0];
          sw.data[64+:32] = sr.bi_sum[31:0];
          sw.strobe = SumStrobe;
          sw.entry = sr.entry;
          sw.search = r.passes[p].searches[m];
          sw.pass = p;
          r.sum_writes.push_back(sw);
          mem.write32(sw.addr + 4, sr.cost_sum[31:0]);
          mem.write32(sw.addr + 8, sr.bi_sum[31:0]);
          r.write_bytes += 16;
        end
      end
    endfunction

    // Bytes of the tiles of a window that lie in the picture, with rows of tile_rows pixels
    function longint tile_bytes(int w, int h, longint col_lo, longint col_hi, longint row_lo,
                            longint row_hi, int tile_rows = 4);
      longint cols;
      longint rows;
      cols = min2(col_hi, (w + 15) / 16 - 1) - max2(col_lo, 0) + 1;
      rows = min2(row_hi, (h + tile_rows - 1) / tile_rows - 1) - max2(row_lo, 0) + 1;
      if (cols <= 0 || rows <= 0) return 0;
      return cols * rows * 64;
    endfunction

    function void compute(wme_job_result r);
      wme_desc d;
      wme_desc v;
      wme_search_result sr;
      wme_plane cur[2];
      wme_plane planes[bit [31:0]];
      wme_plane refs[Searches];
      wme_chroma cur_chroma[2];
      wme_chroma chroma_planes[bit [31:0]];
      wme_chroma ref_chroma[Searches];
      bit chroma;
      int chroma_pred[8][8];
      longint chroma_bisad;
      int bw;
      int bh;
      int rows_per_stripe;
      int r0;
      int nrows;
      int n;
      int h;
      int y0;
      int k;
      int k0;
      longint cx[Searches];
      longint cy[Searches];
      longint sx;
      longint sy;
      longint ax;
      longint ay;
      longint recip;
      longint px;
      longint py;
      longint pq[8][2];
      longint pred_x[Searches][];
      longint pred_y[Searches][];
      longint shared_x;
      longint shared_y;
      longint col_lo;
      longint col_hi;
      longint row_first;
      longint row_last;
      longint bytes;
      longint chroma_bytes;
      int block;
      int picture;
      bit [511:0] rec;
      bit [31:0] sources[longint];
      bit [31:0] job_sources[Searches][longint];
      longint q0x;
      longint q0y;
      longint q1x;
      longint q1y;
      longint bisad;
      longint bicost;

      d = r.desc;
      chroma = d.chroma_on();
      bw = d.blocks_x();
      bh = d.blocks_y();
      r.bw = bw;
      r.bh = bh;
      r.aw = d.aggregate ? d.areas_x() : 0;
      r.ah = d.aggregate ? d.areas_y() : 0;
      if (r.passes.size() == 0) plan_passes(r);

      // Pictures, one plane per search as in release 1.2, or per reference address
      for (int j = 0; j < Searches; j++) begin
        sr = r.search[j];
        if (sr == null) continue;
        sr.cost_sum = 0;
        sr.bi_sum = 0;
        if (!sr.present) continue;
        sr.rec = new[bw * bh];
        sr.cx = new[bh];
        sr.cy = new[bh];
        if (d.aggregate) begin
          sr.region_x = new[bw * bh];
          sr.region_y = new[bw * bh];
          sr.sad16 = new[bw * bh * d.region_vectors()];
        end
        if (!d.further() || !planes.exists(r.ref_addr(j))) begin
          refs[j] = new();
          refs[j].taps = taps;
          refs[j].shift = filter_shift;
          refs[j].length = filter_length;
          refs[j].load(mem, r.ref_addr(j), d.stride, d.width, d.height, d.depth10);
          planes[r.ref_addr(j)] = refs[j];
        end
        refs[j] = planes[r.ref_addr(j)];

        // Chroma planes only for a job with the term, so that a luma job creates no
        // object it did not create before
        if (chroma) begin
          if (!d.further() || !chroma_planes.exists(r.ref_addr(j))) begin
            ref_chroma[j] = new();
            ref_chroma[j].taps = chroma_taps;
            ref_chroma[j].shift = chroma_shift;
            ref_chroma[j].load(mem, r.ref_addr(j), d.stride, d.width, d.height, d.depth10);
            chroma_planes[r.ref_addr(j)] = ref_chroma[j];
          end
          ref_chroma[j] = chroma_planes[r.ref_addr(j)];
        end
        pred_x[j] = new[bw * bh];
        pred_y[j] = new[bw * bh];
      end
      r.bi_sum[0] = 0;
      r.bi_sum[1] = 0;
      for (int pic = 0; pic < 2; pic++) begin
        if (pic == 1 && !d.pair) continue;
        cur[pic] = new();
        cur[pic].load(mem, pic == 0 ? d.cur_a : d.cur_b, d.stride, d.width, d.height, d.depth10);
        if (chroma) begin
          cur_chroma[pic] = new();
          cur_chroma[pic].load(mem, pic == 0 ? d.cur_a : d.cur_b, d.stride, d.width, d.height,
                               d.depth10);
        end
      end

      // Primary predictors read before any record of this job is written
      for (int j = 0; j < Searches; j++) begin
        if (!r.present(j)) continue;
        for (int by = 0; by < bh; by++)
        for (int bx = 0; bx < bw; bx++) begin
          primary(r.view(j), j % 4, bx, by, px, py);
          pred_x[j][by*bw+bx] = px;
          pred_y[j][by*bw+bx] = py;
        end
      end

      rows_per_stripe = d.level_cplus ? 2 : 1;
      foreach (r.passes[p]) begin

        // Tile addresses are clamped, so every block reads four, and a 10-bit block one more.
        // Chroma adds two tiles, and at 10 bits their LSB tile.
        for (int pic = 0; pic < 2; pic++) begin
          if (!r.passes[p].pictures[pic]) continue;
          r.passes[p].cur_bytes += (d.depth10 ? 5 : 4) * 64 * bw * bh;
          if (chroma) begin
            r.passes[p].cur_bytes += (d.depth10 ? 3 : 2) * 64 * bw * bh;
            r.chroma_cur_bytes += (d.depth10 ? 3 : 2) * 64 * bw * bh;
          end
        end
        r.cur_bytes += r.passes[p].cur_bytes;

        for (int row = 0; row < bh; row += rows_per_stripe) begin
          r0 = row;
          nrows = int'(min2(rows_per_stripe, bh - r0));
          n = bw * nrows;
          h = 16 * nrows;
          y0 = 16 * r0;
          recip = (longint'(1) << 24) / n;

          // Clamped centre of each search
          foreach (r.passes[p].searches[m]) begin
            k  = r.passes[p].searches[m];
            sx = 0;
            sy = 0;
            for (int by = r0; by < r0 + nrows; by++)
            for (int bx = 0; bx < bw; bx++) begin
              sx += pred_x[k][by*bw+bx];
              sy += pred_y[k][by*bw+bx];
            end
            ax = (sx * recip) >>> 24;
            ay = (sy * recip) >>> 24;
            cx[k] = 16 * ((ax + 32) >>> 6);
            cy[k] = 4 * ((ay + 8) >>> 4);
            cx[k] = clamp(cx[k], 16 * ceil_div(-d.range_x - 15, 16),
                          16 * floor_div(d.width - 1 - 16 * (bw - 1) + d.range_x, 16));
            cy[k] = clamp(cy[k], 4 * ceil_div(-(y0 + h + d.range_y - 1), 4),
                          4 * floor_div(d.height - 1 - y0 + d.range_y, 4));
          end

          // One centre per window, and the window's reference tiles
          foreach (r.passes[p].windows[w]) begin
            sx = 0;
            sy = 0;
            foreach (r.passes[p].windows[w].searches[m]) begin
              sx += cx[r.passes[p].windows[w].searches[m]];
              sy += cy[r.passes[p].windows[w].searches[m]];
            end
            shared_centre(sx, sy, r.passes[p].windows[w].searches.size(), shared_x, shared_y);
            foreach (r.passes[p].windows[w].searches[m]) begin
              cx[r.passes[p].windows[w].searches[m]] = shared_x;
              cy[r.passes[p].windows[w].searches[m]] = shared_y;
            end
            col_lo = shared_x / 16 - ceil_div(d.range_x, 16);
            col_hi = bw - 1 + shared_x / 16 + ceil_div(d.range_x, 16);
            row_first = y0 + shared_y - d.range_y;
            row_last = y0 + h + shared_y + d.range_y - 1;
            bytes = tile_bytes(d.width, d.height, col_lo, col_hi, floor_div(row_first, 4),
                               floor_div(row_last, 4));
            if (d.depth10)
              bytes += tile_bytes(d.width, d.height, col_lo, col_hi, floor_div(row_first, 16),
                                  floor_div(row_last, 16), 16);

            // Chroma rows under the window's luma rows, in the same tile columns
            if (chroma) begin
              chroma_bytes = tile_bytes(2 * ((d.width + 1) / 2), (d.height + 1) / 2, col_lo,
                                        col_hi, floor_div(floor_div(row_first, 2), 4),
                                        floor_div(floor_div(row_last, 2), 4));
              if (d.depth10)
                chroma_bytes += tile_bytes(2 * ((d.width + 1) / 2), (d.height + 1) / 2, col_lo,
                                           col_hi, floor_div(floor_div(row_first, 2), 16),
                                           floor_div(floor_div(row_last, 2), 16), 16);
              bytes += chroma_bytes;
              r.chroma_ref_bytes += chroma_bytes;
            end
            r.passes[p].windows[w].ref_bytes += bytes;
            r.passes[p].ref_bytes += bytes;
            r.ref_bytes += bytes;
          end

          // Source records of each search
          foreach (r.passes[p].searches[m]) begin
            k = r.passes[p].searches[m];
            v = r.view(k);
            sources.delete();
            for (int by = r0; by < r0 + nrows; by++)
            for (int bx = 0; bx < bw; bx++) begin
              for (int i = 2; i <= 6; i++)
              if (d.pred_enable[i])
                sources[(longint'(v.spatial[k%4])<<6)+64*spatial_block(d, bx, by, i, 0)] = 1;
              if (d.pred_enable[7]) sources[(longint'(v.temporal[k%4])<<6)+64*(by*bw+bx)] = 1;
            end
            r.pred_bytes += 64 * sources.num();
            foreach (sources[a]) job_sources[k][a] = 1;
          end

          // Searches of the stripe
          for (int by = r0; by < r0 + nrows; by++)
          for (int bx = 0; bx < bw; bx++) begin
            block = by * bw + bx;
            foreach (r.passes[p].searches[m]) begin
              k = r.passes[p].searches[m];
              v = r.view(k);
              picture = (k % 4) / 2;
              r.search[k].cx[by] = int'(cx[k]);
              r.search[k].cy[by] = int'(cy[k]);
              for (int i = 0; i < 8; i++) begin
                if (i == 1) begin
                  pq[i][0] = 4 * cx[k];
                  pq[i][1] = 4 * cy[k];
                end else begin
                  predictor(v, k % 4, bx, by, i, pq[i][0], pq[i][1]);
                end
              end
              rec = search_block(
                  d,
                  cur[picture],
                  refs[k],
                  bx,
                  by,
                  cx[k],
                  cy[k],
                  pq,
                  pred_x[k][block],
                  pred_y[k][block],
                  d.aggregate ? r.search[k] : null,
                  block,
                  cur_chroma[picture],
                  ref_chroma[k]
              );
              r.search[k].rec[block] = rec;
            end

            // Bi-prediction of each picture and index with both lists
            foreach (r.passes[p].searches[m]) begin
              k = r.passes[p].searches[m];
              k0 = k - 1;
              if (k % 2 == 0 || !r.present(k0)) continue;
              picture = (k % 4) / 2;
              q0x = sext16(r.search[k0].rec[block][15:0]);
              q0y = sext16(r.search[k0].rec[block][31:16]);
              q1x = sext16(r.search[k].rec[block][15:0]);
              q1y = sext16(r.search[k].rec[block][31:16]);
              bisad = 0;
              for (int w = 0; w < 16; w++)
              for (int u = 0; u < 16; u++)
              bisad += abs64(
                  cur[picture].cur_at(
                      16 * bx + u, 16 * by + w
                  ) - ((refs[k0].sample(
                      4 * (16 * bx + u) + q0x, 4 * (16 * by + w) + q0y
                  ) + refs[k].sample(
                      4 * (16 * bx + u) + q1x, 4 * (16 * by + w) + q1y) + 1) >> 1)
              );
              bicost = bisad + mvcost(d.lambda, q0x, q0y, pred_x[k0][block], pred_y[k0][block]) +
                  mvcost(d.lambda, q1x, q1y, pred_x[k][block], pred_y[k][block]);

              // Chroma of the average of the two 16x16 chroma predictions, each from its
              // own window area
              if (chroma) begin
                chroma_bisad = 0;
                for (int c = 0; c < 2; c++) begin
                  set_chroma_area(ref_chroma[k0], d, bx, by, cx[k0], cy[k0]);
                  for (int w = 0; w < 8; w++)
                  for (int u = 0; u < 8; u++)
                  chroma_pred[w][u] = ref_chroma[k0].sample(
                      c, 8 * longint'(8 * bx + u) + q0x, 8 * longint'(8 * by + w) + q0y
                  );
                  set_chroma_area(ref_chroma[k], d, bx, by, cx[k], cy[k]);
                  for (int w = 0; w < 8; w++)
                  for (int u = 0; u < 8; u++)
                  chroma_bisad += abs64(
                      cur_chroma[picture].cur_at(
                          c, 8 * bx + u, 8 * by + w
                      ) - ((chroma_pred[w][u] + ref_chroma[k].sample(
                          c, 8 * longint'(8 * bx + u) + q1x, 8 * longint'(8 * by + w) + q1y
                      ) + 1) >> 1)
                  );
                end
                bicost += chroma_term(d, chroma_bisad);
              end
              r.search[k].rec[block][468+:20] = bicost[19:0];
              r.search[k].rec[block][488] = 1'b1;
              r.search[k].bi_sum = min2(r.search[k].bi_sum + bicost, 64'hFFFF_FFFF);
            end
          end
        end
      end

      // Sums, traffic and the records in memory
      for (int j = 0; j < Searches; j++) begin
        if (!r.present(j)) continue;
        sr = r.search[j];
        r.pred_bytes_min += 64 * job_sources[j].num();
        for (int b = 0; b < bw * bh; b++) begin
          sr.cost_sum = min2(sr.cost_sum + sr.rec[b][288+:20], 64'hFFFF_FFFF);
          mem.write512(r.record_addr(j, b), sr.rec[b]);
        end
        r.write_bytes += 64 * bw * bh;

        // Area records after the block records
        if (d.aggregate) begin
          sr.pred_x = pred_x[j];
          sr.pred_y = pred_y[j];
          aggregate_search(r, j);
          foreach (sr.area[a]) mem.write512(r.area_addr(j, a), sr.area[a]);
          r.write_bytes += 64 * r.aw * r.ah;
        end
      end
      r.bi_sum[0] = r.search[1].bi_sum;
      r.bi_sum[1] = r.search[3].bi_sum;
      table_sums(r);
      if (verbose)
        $display(
            "model: job %0d status %02x passes %0d bytes ref %0d cur %0d pred %0d",
            r.index,
            r.status,
            r.passes.size(),
            r.ref_bytes,
            r.cur_bytes,
            r.pred_bytes
        );
    endfunction
  endclass

endpackage
