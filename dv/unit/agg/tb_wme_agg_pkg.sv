// Jobs, SAD source and area reference model of the wme_agg testbench
package tb_wme_agg_pkg;

  import wme_pkg::*;

  // SAD pattern of an area
  typedef enum int {
    PatternRandom,
    PatternWide,
    PatternEqual,
    PatternBowl,
    PatternTies,
    PatternSmall,
    PatternMax,
    PatternMirror,
    PatternMixed,
    PatternWhite
  } pattern_e;

  // Region placement of an area
  typedef enum int {
    PlaceJitter,
    PlaceSame,
    PlaceSingle,
    PlaceEmpty,
    PlaceShort,
    PlaceMixed
  } place_e;

  // Cost predictor of a block
  typedef enum int {
    PredictZero,
    PredictNear,
    PredictWide,
    PredictAny,
    PredictMixed
  } predict_e;

  // One block of one search, as ime streams its region. search is the job search
  // k = 4 * index + s, and walk the pass of the job that walks it.
  typedef struct {
    int search;
    int member;
    int walk;
    int bx;
    int by;
    bit job_last;
    bit walk_last;
    bit stripe_first;
  } pass_t;

  localparam int JobSearches = 16;

  typedef int int_queue_t[$];

  // Partition p covers the block offsets x_lo..x_hi, y_lo..y_hi of its area
  localparam int PartXLo[9] = '{0, 0, 0, 0, 2, 0, 2, 0, 2};
  localparam int PartXHi[9] = '{3, 3, 3, 1, 3, 1, 3, 1, 3};
  localparam int PartYLo[9] = '{0, 0, 2, 0, 0, 0, 0, 2, 2};
  localparam int PartYHi[9] = '{3, 1, 3, 3, 3, 1, 1, 3, 3};

  localparam int MaxSad16 = 255 * 256;
  localparam int MaxSad16Ten = 1023 * 256;
  localparam int LowCostBits = 21;

  function automatic int unsigned mix(int unsigned x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic int unsigned hash4(int unsigned a, int unsigned b, int unsigned c,
                                        int unsigned d);
    return mix(mix(mix(mix(a) ^ b) ^ c) ^ d);
  endfunction

  function automatic int urand(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic int iabs(int v);
    return (v < 0) ? -v : v;
  endfunction

  function automatic int imin(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Key order of two quarter-pel candidates: cost, |x| + |y|, y, x
  function automatic bit key_less(int cost_a, int x_a, int y_a, int cost_b, int x_b, int y_b);
    int mag_a;
    int mag_b;
    if (cost_a != cost_b) return cost_a < cost_b;
    mag_a = iabs(x_a) + iabs(y_a);
    mag_b = iabs(x_b) + iabs(y_b);
    if (mag_a != mag_b) return mag_a < mag_b;
    if (y_a != y_b) return y_a < y_b;
    return x_a < x_b;
  endfunction

  class agg_job;
    string name;
    int uid;
    int slot;
    bit aggregate;
    bit level_cplus;
    bit pair;
    bit pairing;
    int refs_a;
    int refs_b;
    int width;
    int height;
    int bw;
    int bh;
    int aw;
    int ah;
    int lambda;
    int rx;
    int ry;
    int spread_x;
    int spread_y;
    int base_x;
    int base_y;
    int centre_jitter;
    int more_refs[4];
    int unsigned record_addr[JobSearches];
    int unsigned seed;
    bit depth10;
    pattern_e pattern;
    place_e place;
    predict_e predict;

    // Stream shaping: percentages of idle cycles, the start-to-pass latency, the least
    // distance between first beats, whether the job waits for the one before to end, and
    // whether the stream falls quiet before each stripe after the first
    int gap_inside;
    int gap_between;
    int start_holdoff;
    int latency_max;
    int pass_spacing;
    int ahead;
    bit settle;
    bit stripe_pause;

    int origin_x[];
    int origin_y[];
    int pred_x[];
    int pred_y[];
    pass_t passes[$];

    // Walks of the job: the searches of each in member order, and the walk of each
    // search
    int walk_members[$][$];
    int search_walk[JobSearches];

    // Run state
    longint install_cycle;
    bit streamed;
    bit end_checked;

    function new(int uid, string name);
      this.uid = uid;
      this.name = name;
      slot = -1;
      aggregate = 1'b1;
      level_cplus = 1'b1;
      pair = 1'b0;
      pairing = 1'b0;
      refs_a = 1;
      refs_b = 0;
      lambda = 0;
      rx = 2;
      ry = 1;
      spread_x = 1;
      spread_y = 1;
      base_x = 0;
      base_y = 0;
      centre_jitter = 1;
      seed = $urandom();
      depth10 = 1'b0;
      pattern = PatternMixed;
      place = PlaceJitter;
      predict = PredictMixed;
      gap_inside = 0;
      gap_between = 0;
      start_holdoff = 0;
      latency_max = 2;
      pass_spacing = 0;
      ahead = 3;
      settle = 1'b0;
      stripe_pause = 1'b0;
      streamed = 1'b0;
      end_checked = 1'b0;
      // Each search's fields lie in a 64K-line range of their own
      for (int k = 0; k < JobSearches; k++) begin
        record_addr[k] = ($urandom() & 32'hFFF0_0000) + 32'(k) * 32'h1_0000 +
            32'($urandom_range(255));
      end
      foreach (more_refs[s]) more_refs[s] = 0;
      set_size(64, 64);
    endfunction

    function void set_size(int w, int h);
      width = w;
      height = h;
      bw = (w + 15) / 16;
      bh = (h + 15) / 16;
      aw = (bw + 3) / 4;
      ah = (bh + 3) / 4;
    endfunction

    function void set_region(int rx, int ry);
      this.rx = rx;
      this.ry = ry;
    endfunction

    function void set_spread(int x, int y);
      spread_x = x;
      spread_y = y;
    endfunction

    function void set_searches(int refs_a, int refs_b);
      this.refs_a = refs_a;
      this.refs_b = refs_b;
      pair = (refs_b != 0);
    endfunction

    // Further references of each list, as far as the job has the list
    function void set_more_refs(int more0, int more1, int more2, int more3);
      more_refs[0] = more0;
      more_refs[1] = (refs_a == 2) ? more1 : 0;
      more_refs[2] = pair ? more2 : 0;
      more_refs[3] = (pair && refs_b == 2) ? more3 : 0;
    endfunction

    // Search k of the job, k = 4 * index + s
    function bit present(int k);
      int s;
      s = k % 4;
      if (k / 4 > more_refs[s]) return 1'b0;
      if (s < 2) return (s % 2) < refs_a;
      return pair && ((s % 2) < refs_b);
    endfunction

    function int searches();
      int n;
      n = 0;
      for (int k = 0; k < JobSearches; k++) if (present(k)) n++;
      return n;
    endfunction

    function int index(int k, int bx, int by);
      return (k * bh + by) * bw + bx;
    endfunction

    function int groups();
      return (2 * rx + 4) / 4;
    endfunction

    function int beats();
      return (2 * ry + 1) * groups();
    endfunction

    function int total_beats();
      return passes.size() * beats();
    endfunction

    function int stripe(int by);
      return level_cplus ? by / 2 : by;
    endfunction

    function pattern_e area_pattern(int s, int a, int r);
      if (pattern != PatternMixed) return pattern;
      return pattern_e'(hash4(seed ^ 32'h5a5a, 32'(s), 32'(a), 32'(r)) % 8);
    endfunction

    // The 16x16 SAD that ime would stream for block (bx, by) at vector (vx, vy)
    function int sad(int s, int bx, int by, int vx, int vy);
      int unsigned h;
      int unsigned hb;
      int a;
      int r;
      int target_x;
      int target_y;
      int value;
      h  = hash4(seed ^ (32'(s) << 28), (32'(bx) << 16) | 32'(by), 32'(vx), 32'(vy));
      hb = hash4(seed + 32'd77, 32'(s), 32'(bx), 32'(by));
      a  = bx / 4;
      r  = by / 4;
      case (area_pattern(s, a, r))
        PatternRandom: value = int'(hb % 20000) + int'(h % 4096);
        PatternWide: value = int'(h % (MaxSad16 + 1));
        PatternEqual: value = int'(hb % 60000);
        PatternBowl: begin
          int unsigned ht;
          ht = hash4(seed, 32'(s), 32'(a), 32'(r) + 32'd1000);
          target_x = origin_x[index(s, 4 * a, 4 * r)] + int'(ht % (2 * rx + 1));
          target_y = origin_y[index(s, 4 * a, 4 * r)] + int'((ht >> 12) % (2 * ry + 1));
          value = int'(hb % 3000) + 61 * (iabs(vx - target_x) + iabs(vy - target_y)) +
              int'(h % 4);
        end
        PatternTies:
        value = int'(hb % 20000) + 16 * int'(hash4(seed, 32'(s), 32'(vx), 32'(vy)) % 3);
        PatternSmall: value = int'(h % 4);
        PatternMirror: value = mirror(s, a, r, vx, vy) ? int'(hb % 20000) :
            int'(hb % 20000) + 300 + int'(h % 64);
        PatternWhite: return max_sad();
        default: value = MaxSad16 - int'(h % 4);
      endcase
      // A 10-bit job scales the 8-bit pattern, with its own low bits
      if (depth10) value = 4 * value + int'((h >> 28) % 4);
      return imin(value, max_sad());
    endfunction

    // Largest 16x16 SAD of the job's sample depth (white against black)
    function int max_sad();
      return depth10 ? MaxSad16Ten : MaxSad16;
    endfunction

    // Two vectors of equal magnitude that tie on SAD, mirrored in x or y or swapped, so
    // that y or x breaks the tie
    function bit mirror(int s, int a, int r, int vx, int vy);
      int unsigned h;
      int tx;
      int ty;
      h  = hash4(seed, 32'(s), 32'(a), 32'(r) + 32'd2000);
      tx = 1 + int'(h % 3);
      ty = int'((h >> 8) % 5) - 2;
      case ((h >> 16) % 3)
        0: return iabs(vx) == tx && vy == ty;
        1: return vx == tx && iabs(vy) == imax(1, iabs(ty));
        default: return (vx == tx && vy == ty) || (vx == ty && vy == tx);
      endcase
    endfunction

    // Region origins, cost predictors and the walk
    function void build();
      int n;
      n = JobSearches * bw * bh;
      origin_x = new[n];
      origin_y = new[n];
      pred_x = new[n];
      pred_y = new[n];
      for (int s = 0; s < JobSearches; s++) begin
        int centre_x[];
        int centre_y[];
        int stripes;
        if (!present(s)) continue;
        stripes = stripe(bh - 1) + 1;
        centre_x = new[stripes];
        centre_y = new[stripes];
        for (int t = 0; t < stripes; t++) begin
          centre_x[t] = base_x + 16 * urand(-centre_jitter, centre_jitter);
          centre_y[t] = base_y + 4 * urand(-centre_jitter, centre_jitter);
        end
        for (int r = 0; r < ah; r++) begin
          for (int a = 0; a < aw; a++) place_area(s, a, r, centre_x, centre_y);
        end
        for (int by = 0; by < bh; by++) begin
          for (int bx = 0; bx < bw; bx++) place_predictor(s, bx, by);
        end
      end
      walk();
    endfunction

    function void place_area(int s, int a, int r, int centre_x[], int centre_y[]);
      place_e mode;
      int x0;
      int y0;
      int cut_x;
      int cut_y;
      bit empty_in_x;
      mode = place;
      if (mode == PlaceMixed) begin
        case ($urandom_range(5))
          0, 1: mode = PlaceJitter;
          2: mode = PlaceSame;
          3: mode = PlaceSingle;
          4: mode = PlaceEmpty;
          default: mode = PlaceShort;
        endcase
      end
      x0 = centre_x[stripe(4 * r)] - rx - spread_x + urand(0, 2 * spread_x);
      y0 = centre_y[stripe(4 * r)] - ry - spread_y + urand(0, 2 * spread_y);

      // A short list leaves two or three vectors in the top-stripe intersection
      cut_x = 0;
      cut_y = 0;
      if (mode == PlaceShort) begin
        if (rx >= 1 && (ry == 0 || $urandom_range(1) == 0)) cut_x = urand(1, imin(2, 2 * rx));
        else if (ry >= 1) cut_y = urand(1, imin(2, 2 * ry));
        else mode = PlaceSingle;
      end
      empty_in_x = $urandom_range(1);

      for (int dy = 0; dy < 4; dy++) begin
        for (int dx = 0; dx < 4; dx++) begin
          int bx;
          int by;
          int ox;
          int oy;
          int low_x;
          int low_y;
          bx = 4 * a + dx;
          by = 4 * r + dy;
          if (bx >= bw || by >= bh) continue;
          low_x = centre_x[stripe(by)] - rx - spread_x;
          low_y = centre_y[stripe(by)] - ry - spread_y;
          case (mode)
            PlaceJitter: begin
              ox = low_x + urand(0, 2 * spread_x);
              oy = low_y + urand(0, 2 * spread_y);
            end
            PlaceSame: begin
              ox = x0;
              oy = y0;
            end
            default: begin
              if (dy >= 2) begin
                ox = x0 + urand(-1, 2 * rx);
                oy = y0 + urand(-1, 2 * ry);
              end else if (dx == 0 && dy == 0) begin
                ox = x0;
                oy = y0;
              end else if (dx == 0 && dy == 1) begin
                // The next block of this search in the walk
                if (mode == PlaceSingle) begin
                  ox = x0 + 2 * rx;
                  oy = y0 + 2 * ry;
                end else if (mode == PlaceEmpty) begin
                  ox = empty_in_x ? x0 + 2 * rx + 1 : x0 + urand(0, 2 * rx);
                  oy = empty_in_x ? y0 + urand(0, 2 * ry) : y0 + 2 * ry + 1;
                end else begin
                  ox = x0 + 2 * rx - cut_x;
                  oy = y0 + 2 * ry - cut_y;
                end
              end else begin
                ox = x0 + urand(0, 2 * rx - cut_x);
                oy = y0 + urand(0, 2 * ry - cut_y);
              end
            end
          endcase
          origin_x[index(s, bx, by)] = ox;
          origin_y[index(s, bx, by)] = oy;
        end
      end
    endfunction

    function void place_predictor(int s, int bx, int by);
      predict_e mode;
      int i;
      i = index(s, bx, by);
      mode = predict;
      if (mode == PredictMixed) mode = predict_e'($urandom_range(3));
      case (mode)
        PredictZero: begin
          pred_x[i] = 0;
          pred_y[i] = 0;
        end
        PredictNear: begin
          pred_x[i] = 4 * (origin_x[i] + rx) + urand(-9, 9);
          pred_y[i] = 4 * (origin_y[i] + ry) + urand(-9, 9);
        end
        PredictWide: begin
          pred_x[i] = urand(-2000, 2000);
          pred_y[i] = urand(-1000, 1000);
        end
        default: begin
          pred_x[i] = urand(-32768, 32767);
          pred_y[i] = urand(-32768, 32767);
        end
      endcase
    endfunction

    // Walks of the job. Index groups go to walks in index order, each walk taking the
    // lowest group left and every later one that keeps it within its searches (four with
    // aggregation, eight without); a group is never split. A pair without pairing plans
    // picture A's walks and then picture B's. Members are numbered in walk order:
    // picture A before B, index before index, list 0 before list 1.
    function void plan_walks();
      int units;
      walk_members.delete();
      units = (pair && !pairing) ? 2 : 1;
      for (int unit = 0; unit < units; unit++) begin
        int groups[$][$];
        int left[$];
        for (int i = 0; i < 4; i++) begin
          int group[$];
          for (int s = 0; s < 4; s++) begin
            if (units == 2 && s / 2 != unit) continue;
            if (present(4 * i + s)) group.push_back(4 * i + s);
          end
          groups.push_back(group);
          if (group.size() > 0) left.push_back(i);
        end
        while (left.size() > 0) begin
          int members[$];
          int taken[$];
          int held;
          int rest[$];
          held = 0;
          foreach (left[n]) begin
            if (n == 0 || held + groups[left[n]].size() <= (aggregate ? 4 : 8)) begin
              taken.push_back(left[n]);
              held += groups[left[n]].size();
            end else begin
              rest.push_back(left[n]);
            end
          end
          members = order_members(groups, taken);
          foreach (members[m]) search_walk[members[m]] = walk_members.size();
          walk_members.push_back(members);
          left = rest;
        end
      end
    endfunction

    function int_queue_t order_members(int groups[$][$], int taken[$]);
      int members[$];
      foreach (taken[n]) members = {members, groups[taken[n]]};
      members.sort() with ((item % 4 / 2) * 64 + (item / 4) * 4 + item % 2);
      return members;
    endfunction

    // Each walk covers the stripes top to bottom, columns left to right, top block then
    // bottom block, each with the walk's searches in member order
    function void walk();
      int rows;
      passes.delete();
      plan_walks();
      rows = level_cplus ? 2 : 1;
      foreach (walk_members[w]) begin
        int members[$];
        members = walk_members[w];
        for (int row0 = 0; row0 < bh; row0 += rows) begin
          for (int bx = 0; bx < bw; bx++) begin
            for (int by = row0; by < imin(row0 + rows, bh); by++) begin
              foreach (members[m]) begin
                pass_t p;
                p.search = members[m];
                p.member = m;
                p.walk = w;
                p.bx = bx;
                p.by = by;
                p.job_last = 1'b0;
                p.walk_last = 1'b0;
                p.stripe_first = (bx == 0 && by == row0 && passes.size() > 0 &&
                                  passes[passes.size()-1].by != by);
                passes.push_back(p);
              end
            end
          end
        end
        passes[passes.size()-1].walk_last = 1'b1;
      end
      passes[passes.size()-1].job_last = 1'b1;
    endfunction

    function int last_search();
      return passes[passes.size()-1].search;
    endfunction

    function int walks();
      return walk_members.size();
    endfunction

    // Table entry with every field the unit does not need left random
    function job_entry_t entry();
      job_entry_t e;
      logic [$bits(job_entry_t)-1:0] bits;
      bits = '0;
      for (int i = 0; i < $bits(job_entry_t); i += 32) begin
        bits = (bits << 32) | $bits(job_entry_t)'($urandom());
      end
      e = job_entry_t'(bits);
      e.valid = 1'b1;
      e.runnable = 1'b1;
      e.started = 1'b1;
      e.done = 1'b0;
      e.failed = 1'b0;
      e.job.width = 13'(width);
      e.job.height = 12'(height);
      e.job.level_cplus = level_cplus;
      e.job.pair = pair;
      e.job.pairing = pairing;
      e.job.refs_a = 2'(refs_a);
      e.job.refs_b = 2'(refs_b);
      e.job.lambda = LambdaWidth'(lambda);
      e.job.depth10 = depth10;
      e.job.refine_x = 7'(rx);
      e.job.refine_y = 5'(ry);
      e.job.range_x = 7'(rx + spread_x);
      e.job.range_y = 5'(imin(ry + spread_y, 24));
      e.job.merged = (rx + spread_x > 48);
      for (int s = 0; s < 4; s++) e.job.more_refs[s] = 2'(more_refs[s]);
      // The record field addresses of the table stay random: records go to the
      // address each beat carries
      return e;
    endfunction

    function addr_t area_addr(int k, int a, int r);
      return (addr_t'(record_addr[k]) << 6) + addr_t'(bw * bh + r * aw + a) * 64;
    endfunction
  endclass

  // One expected area record
  class area_expect;
    agg_job job;
    int search;
    int a;
    int r;
    addr_t addr;
    logic [RecordBits-1:0] data;
    bit last;
    bit seen;
    bit closed;
    longint due_at;
    bit valid[9];
    int qx[9];
    int qy[9];
    int cost[9];
    int list_size;
    bit empty_hit;
    bit short_hit;
    bit right_edge;
    bit bottom_edge;

    function string describe();
      return $sformatf("%s (job %0d slot %0d %0dx%0d rx %0d ry %0d) search %0d area (%0d, %0d)",
                       job.name, job.uid, job.slot, job.width, job.height, job.rx, job.ry,
                       search, a, r);
    endfunction
  endclass

  // Area records straight from the partition aggregation rules, by brute force
  class area_model;
    agg_job job;
    logic [CostTableEntries-1:0][TableWidth-1:0] cost_table;

    function new(agg_job job, logic [CostTableEntries-1:0][TableWidth-1:0] cost_table);
      this.job = job;
      this.cost_table = cost_table;
    endfunction

    function int table_cost(int index);
      return (job.lambda * int'(cost_table[index])) % (1 << 20);
    endfunction

    function int mv_cost(int qx, int qy, int px, int py);
      int dx;
      int dy;
      dx = imin(iabs(qx - px), 63);
      dy = imin(iabs(qy - py), 63);
      return (table_cost(dx) + table_cost(dy) + 8) >> 4;
    endfunction

    function bit exists(int s, int a, int r, int p);
      return (4 * a + PartXHi[p] < job.bw) && (4 * r + PartYHi[p] < job.bh);
    endfunction

    function int part_sad(int s, int a, int r, int p, int vx, int vy);
      int sum;
      sum = 0;
      for (int dy = PartYLo[p]; dy <= PartYHi[p]; dy++) begin
        for (int dx = PartXLo[p]; dx <= PartXHi[p]; dx++) begin
          sum += job.sad(s, 4 * a + dx, 4 * r + dy, vx, vy);
        end
      end
      return sum;
    endfunction

    function int part_cost(int s, int a, int r, int p, int vx, int vy);
      int i;
      i = job.index(s, 4 * a + PartXLo[p], 4 * r + PartYLo[p]);
      return part_sad(s, a, r, p, vx, vy) + mv_cost(4 * vx, 4 * vy, job.pred_x[i], job.pred_y[i]);
    endfunction

    // Vectors common to the regions of a partition's blocks, as x0..x1 by y0..y1
    function void common_region(int s, int a, int r, int p, output int x0, output int x1,
                                output int y0, output int y1);
      x0 = -(1 << 30);
      y0 = -(1 << 30);
      x1 = 1 << 30;
      y1 = 1 << 30;
      for (int dy = PartYLo[p]; dy <= PartYHi[p]; dy++) begin
        for (int dx = PartXLo[p]; dx <= PartXHi[p]; dx++) begin
          int i;
          i  = job.index(s, 4 * a + dx, 4 * r + dy);
          x0 = imax(x0, job.origin_x[i]);
          y0 = imax(y0, job.origin_y[i]);
          x1 = imin(x1, job.origin_x[i] + 2 * job.rx);
          y1 = imin(y1, job.origin_y[i] + 2 * job.ry);
        end
      end
    endfunction

    function area_expect area(int s, int a, int r);
      area_expect e;
      int list_x[$];
      int list_y[$];
      int list_cost[$];
      e = new();
      e.job = job;
      e.search = s;
      e.a = a;
      e.r = r;
      e.addr = job.area_addr(s, a, r);
      e.last = (s == job.last_search()) && (a == job.aw - 1) && (r == job.ah - 1);
      e.due_at = -1;
      e.right_edge = (a == job.aw - 1) && (job.bw % 4 != 0);
      e.bottom_edge = (r == job.ah - 1) && (job.bh % 4 != 0);
      e.list_size = 0;
      for (int p = 0; p < 9; p++) begin
        e.valid[p] = 1'b0;
        e.qx[p] = 0;
        e.qy[p] = 0;
        e.cost[p] = 0;
      end

      // Partitions of one stripe, and the carried list from the 64x32 top
      for (int p = 0; p < 9; p++) begin
        int x0;
        int x1;
        int y0;
        int y1;
        if (p == 0 || p == 3 || p == 4) continue;
        if (!exists(s, a, r, p)) continue;
        common_region(s, a, r, p, x0, x1, y0, y1);
        if (x0 > x1 || y0 > y1) begin
          e.empty_hit = 1'b1;
          continue;
        end
        e.valid[p] = 1'b1;
        for (int vy = y0; vy <= y1; vy++) begin
          for (int vx = x0; vx <= x1; vx++) begin
            int c;
            c = part_cost(s, a, r, p, vx, vy);
            if (vx == x0 && vy == y0 || key_less(c, 4 * vx, 4 * vy, e.cost[p], e.qx[p], e.qy[p]))
            begin
              e.cost[p] = c;
              e.qx[p] = 4 * vx;
              e.qy[p] = 4 * vy;
            end
            if (p == 1) insert_list(list_x, list_y, list_cost, c, vx, vy);
          end
        end
        if (p == 1) e.list_size = (x1 - x0 + 1) * (y1 - y0 + 1);
      end
      e.short_hit = e.valid[1] && e.list_size < AreaListLength;

      // Partitions across both stripes take their candidates from the list
      for (int p = 0; p < 9; p++) begin
        int filter;
        bit any;
        if (!(p == 0 || p == 3 || p == 4)) continue;
        if (!exists(s, a, r, p) || list_x.size() == 0) continue;
        filter = (p == 0) ? 2 : (p == 3) ? 7 : 8;
        any = 1'b0;
        foreach (list_x[k]) begin
          int x0;
          int x1;
          int y0;
          int y1;
          int c;
          common_region(s, a, r, filter, x0, x1, y0, y1);
          if (list_x[k] < x0 || list_x[k] > x1 || list_y[k] < y0 || list_y[k] > y1) continue;
          c = part_cost(s, a, r, p, list_x[k], list_y[k]);
          if (!any || key_less(c, 4 * list_x[k], 4 * list_y[k], e.cost[p], e.qx[p], e.qy[p]))
          begin
            e.cost[p] = c;
            e.qx[p] = 4 * list_x[k];
            e.qy[p] = 4 * list_y[k];
          end
          any = 1'b1;
        end
        e.valid[p] = any;
        if (!any) e.empty_hit = 1'b1;
      end

      e.data = pack(e);
      return e;
    endfunction

    // Keeps the AreaListLength least keys in increasing order
    function void insert_list(ref int list_x[$], ref int list_y[$], ref int list_cost[$], input int c,
                              input int vx, input int vy);
      int at;
      at = list_x.size();
      for (int k = 0; k < list_x.size(); k++) begin
        if (key_less(c, 4 * vx, 4 * vy, list_cost[k], 4 * list_x[k], 4 * list_y[k])) begin
          at = k;
          break;
        end
      end
      if (at >= AreaListLength) return;
      list_x.insert(at, vx);
      list_y.insert(at, vy);
      list_cost.insert(at, c);
      if (list_x.size() > AreaListLength) begin
        void'(list_x.pop_back());
        void'(list_y.pop_back());
        void'(list_cost.pop_back());
      end
    endfunction

    function logic [RecordBits-1:0] pack(area_expect e);
      logic [RecordBits-1:0] d;
      d = '0;
      for (int p = 0; p < 9; p++) begin
        if (!e.valid[p]) continue;
        d[32*p+:16] = 16'(e.qx[p]);
        d[32*p+16+:16] = 16'(e.qy[p]);
        d[288+LowCostBits*p+:LowCostBits] = LowCostBits'(e.cost[p]);
        d[477+p] = 1'b1;
        d[486+2*p+:2] = 2'(e.cost[p] >> LowCostBits);
      end
      return d;
    endfunction
  endclass

endpackage
