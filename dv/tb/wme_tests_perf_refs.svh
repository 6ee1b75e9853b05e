// Cycles, occupancy and traffic of jobs with further references, each beside the same
// searches run as jobs without them

// One search of a measured set, with the walk it belongs to
typedef struct {
  int job;
  int s;
  int ref_time;
  int pred_x;
  int pred_y;
  bit [31:0] record;
  int walk;
} perf_search_t;

// One pass of a job, or one walk of a job without further references
typedef struct {
  int job;
  int members[$];
  bit [1:0] pictures;
  int window_of[$];
  int windows;
} perf_walk_t;

// Figures of one set
typedef struct {
  int jobs;
  int walks;
  int searches;
  real steady;
  real span;
  real busy;
  longint unsigned ref_bytes;
  longint unsigned cur_bytes;
  int window_reads;
} perf_figures_t;

// Margins of a pass over its comparison. Inside a stripe both run the same search, so
// 1% only covers a median that lands on a stripe still filling. With boundaries, 2% of
// a run at 256 rows is 1,600 to 3,300 cycles, less than the about 5,000 that a pass
// would lose waiting for the first stripe of its four windows.
localparam real PerfSteadyMargin = 0.01;
localparam real PerfSpanMargin = 0.02;
localparam real PerfBusyMargin = 0.02;

typedef int perf_lists_t[4][$];

perf_search_t perf_searches[$];
perf_walk_t perf_walks[$];
bit perf_watching;

// Top-rung fields of the GOP-8 ladder jobs on GOP pictures by time. lists[s] holds the
// times of list s, index 0 first; cur_b below zero leaves picture B out.
function wme_desc perf_refs_job(int cur_a, int cur_b, int lists[4][$], bit pairing, int job);
  wme_desc d;
  int entries;
  int e;
  maddr_t base;
  d = new();
  d.width = gop_width;
  d.height = gop_height;
  d.stride = (gop_width + 15) / 16;
  d.layer = 1;
  d.level_cplus = 1;
  d.pairing = pairing;
  d.frac_enable = 1;
  d.lambda = 20;
  d.range_x = 16;
  d.range_y = 16;
  d.refine_x = 6;
  d.refine_y = 6;
  d.pred_enable = 8'hFF;
  d.src_blocks_x = (d.blocks_x() + 1) / 2;
  d.src_blocks_y = (d.blocks_y() + 1) / 2;
  d.mv_scale_x = 512;
  d.mv_scale_y = 512;
  d.cur_a = pic(cur_a);
  d.refs_a = lists[1].size() > 0 ? 2 : 1;
  if (cur_b >= 0) begin
    d.pair = 1;
    d.cur_b = pic(cur_b);
    d.refs_b = lists[3].size() > 0 ? 2 : 1;
  end
  for (int s = 0; s < 4; s++) begin
    int distance;
    if (!d.present(s)) continue;
    distance = (s < 2 ? cur_a : cur_b) - lists[s][0];
    d.ref_pic[s] = pic(lists[s][0]);
    d.more_refs[s] = lists[s].size() - 1;
    d.record[s] = refs_field(d);
    d.spatial[s] = perf_spatial(d, distance);
    d.temporal[s] = env.vector_field(d.blocks_x() * d.blocks_y(), 2 * distance, distance);
    perf_add_search(job, s, lists[s][0], distance, d.record[s]);
  end

  // Table by index, then by list
  entries = d.table_entries();
  d.search_table = entries == 0 ? 0 : env.alloc(64 * ((entries + 1) / 2));
  e = 0;
  for (int i = 1; i <= 3; i++)
  for (int s = 0; s < 4; s++) begin
    int distance;
    bit [31:0] record;
    if (!d.present_at(s, i)) continue;
    distance = (s < 2 ? cur_a : cur_b) - lists[s][i];
    record = refs_field(d);
    base = entry_at(d, e);
    env.sw_write32(base, pic(lists[s][i]));
    env.sw_write32(base + 4, record);
    env.sw_write32(base + 8, perf_spatial(d, distance));
    env.sw_write32(base + 12, env.vector_field(d.blocks_x() * d.blocks_y(), 2 * distance, distance));
    env.sw_write32(base + 16, {2'b00, 6'd1, 2'b00, 6'd1, ProducerNone, ProducerNone});
    env.sw_write32(base + 20, SumPattern);
    env.sw_write32(base + 24, BiPattern);
    env.sw_write32(base + 28, ReservedPattern | 32'(e));
    perf_add_search(job, s, lists[s][i], distance, record);
    e++;
  end
  d.cookie = 32'(job);
  return d;
endfunction

// Picture t is moved by (t / 2, t / 4) pixels, so a distance d is (2 d, d) quarter
// pels, and the lower rung's field holds half of that. The temporal fields hold the
// whole vector at a distance of 1, because rule 11 allows at most 16.
function bit [31:0] perf_spatial(wme_desc d, int distance);
  return env.vector_field(d.src_blocks_x * d.src_blocks_y, distance, distance / 2);
endfunction

// The primary predictor is the spatial vector scaled by 2.0
function void perf_add_search(int job, int s, int ref_time, int distance, bit [31:0] record);
  perf_search_t search;
  search.job = job;
  search.s = s;
  search.ref_time = ref_time;
  search.pred_x = 2 * distance;
  search.pred_y = 2 * (distance / 2);
  search.record = record;
  search.walk = -1;
  perf_searches.push_back(search);
endfunction

// Walks and windows of one job by the specification. With further references the
// index groups are planned by first fit into passes of at most eight searches and four
// references, and the searches of a pass on one reference share its window. Without
// them a search of picture B shares the first untaken window of picture A on its
// reference when pairing is set, and every other search has a window of its own.
function void perf_plan(wme_desc d, int job);
  int units[$];
  int members[2][4][$];
  perf_walk_t walk;
  perf_walk_t empty;
  if (!d.pair || d.pairing) units = '{3};
  else units = '{1, 2};
  foreach (perf_searches[k]) begin
    int i;
    if (perf_searches[k].job != job) continue;
    i = 0;
    foreach (perf_searches[m])
    if (m < k && perf_searches[m].job == job && perf_searches[m].s == perf_searches[k].s) i++;
    members[units.size() == 2 && perf_searches[k].s >= 2][i].push_back(k);
  end
  foreach (units[u]) begin
    bit taken[4];
    if (!d.further()) begin
      walk = empty;
      walk.job = job;
      walk.members = members[u][0];
      perf_window_release12(walk, d.pairing);
      perf_walks.push_back(walk);
      continue;
    end
    taken = '{default: 0};
    for (int first = 0; first < 4; first++) begin
      if (taken[first] || members[u][first].size() == 0) continue;
      walk = empty;
      walk.job = job;
      for (int i = first; i < 4; i++) begin
        int trial[$];
        if (taken[i] || members[u][i].size() == 0) continue;
        trial = {walk.members, members[u][i]};
        if (trial.size() > 8 || perf_distinct_refs(trial) > 4) continue;
        walk.members = trial;
        taken[i] = 1;
      end
      foreach (walk.members[m]) begin
        int k;
        int w;
        k = walk.members[m];
        walk.pictures[perf_searches[k].s / 2] = 1'b1;
        w = -1;
        for (int n = 0; n < m; n++)
        if (perf_searches[walk.members[n]].ref_time == perf_searches[k].ref_time)
          w = walk.window_of[n];
        if (w < 0) w = walk.windows++;
        walk.window_of.push_back(w);
      end
      perf_walks.push_back(walk);
    end
  end
  foreach (perf_walks[w])
  foreach (perf_walks[w].members[m]) perf_searches[perf_walks[w].members[m]].walk = w;
endfunction

function int perf_distinct_refs(int members[$]);
  int seen[int];
  foreach (members[m]) seen[perf_searches[members[m]].ref_time] = 1;
  return seen.num();
endfunction

function void perf_window_release12(ref perf_walk_t walk, input bit pairing);
  bit taken[int];
  walk.window_of = {};
  foreach (walk.members[m]) walk.window_of.push_back(-1);
  foreach (walk.members[m]) begin
    int k;
    k = walk.members[m];
    if (pairing && perf_searches[k].s >= 2)
      foreach (walk.members[n]) begin
        int a;
        a = walk.members[n];
        if (perf_searches[a].s < 2 && !taken.exists(n) &&
            perf_searches[a].ref_time == perf_searches[k].ref_time) begin
          taken[n] = 1;
          walk.window_of[m] = walk.window_of[n];
          break;
        end
      end
    if (walk.window_of[m] < 0) walk.window_of[m] = walk.windows++;
    walk.pictures[perf_searches[k].s / 2] = 1'b1;
  end
endfunction

// Reference bytes of every picture time in every stripe, from the window centres and the
// tile ranges of the traffic rules
function void perf_expected_reads(wme_desc d, output longint unsigned ref_bytes,
                                  output longint unsigned cur_bytes,
                                  output longint unsigned per_ref[int]);
  int bw;
  int bh;
  int tile_cols;
  int tile_rows;
  per_ref.delete();
  ref_bytes = 0;
  cur_bytes = 0;
  bw = d.blocks_x();
  bh = d.blocks_y();
  tile_cols = (d.width + 15) / 16;
  tile_rows = (d.height + 3) / 4;
  foreach (perf_walks[w]) begin
    cur_bytes += 256 * bw * bh * ((perf_walks[w].pictures[0] ? 1 : 0) +
                                  (perf_walks[w].pictures[1] ? 1 : 0));
    for (int r0 = 0; r0 < bh; r0 += 2) begin
      int rows;
      int n;
      int y0;
      int h;
      int cx[$];
      int cy[$];
      rows = bh - r0 < 2 ? bh - r0 : 2;
      n = bw * rows;
      y0 = 16 * r0;
      h = 16 * rows;

      // Own clamped centre of each member
      foreach (perf_walks[w].members[m]) begin
        perf_search_t search;
        longint recip;
        int ax;
        int ay;
        search = perf_searches[perf_walks[w].members[m]];
        recip = (longint'(1) << 24) / n;
        ax = int'((longint'(n * search.pred_x) * recip) >>> 24);
        ay = int'((longint'(n * search.pred_y) * recip) >>> 24);
        cx.push_back(clamp(16 * ((ax + 32) >>> 6), 16 * ceil_div(-d.range_x - 15, 16),
                           16 * floor_div(d.width - 1 - 16 * (bw - 1) + d.range_x, 16)));
        cy.push_back(clamp(4 * ((ay + 8) >>> 4), 4 * ceil_div(-(y0 + h + d.range_y - 1), 4),
                           4 * floor_div(d.height - 1 - y0 + d.range_y, 4)));
      end

      // Shared centre and tiles of each window
      for (int win = 0; win < perf_walks[w].windows; win++) begin
        int sx;
        int sy;
        int count;
        int wx;
        int wy;
        int col_lo;
        int col_hi;
        int row_lo;
        int row_hi;
        longint unsigned bytes;
        int ref_time;
        sx = 0;
        sy = 0;
        count = 0;
        foreach (perf_walks[w].members[m])
        if (perf_walks[w].window_of[m] == win) begin
          sx += cx[m];
          sy += cy[m];
          count++;
          ref_time = perf_searches[perf_walks[w].members[m]].ref_time;
        end
        wx = 16 * floor_div(sx, 16 * count);
        wy = 4 * floor_div(sy, 4 * count);
        col_lo = clamp(wx / 16 - ceil_div(d.range_x, 16), 0, tile_cols - 1);
        col_hi = clamp(bw - 1 + wx / 16 + ceil_div(d.range_x, 16), 0, tile_cols - 1);
        row_lo = floor_div(y0 + wy - d.range_y, 4);
        row_hi = floor_div(y0 + h + wy + d.range_y - 1, 4);
        row_lo = row_lo < 0 ? 0 : row_lo;
        row_hi = row_hi > tile_rows - 1 ? tile_rows - 1 : row_hi;
        bytes = row_hi < row_lo ? 0 : 64 * (col_hi - col_lo + 1) * (row_hi - row_lo + 1);
        ref_bytes += bytes;
        if (!per_ref.exists(ref_time)) per_ref[ref_time] = 0;
        per_ref[ref_time] += bytes;
      end
    end
  end
endfunction

// Runs one set of jobs from idle and measures it from the record writes and counters
task perf_refs_set(string label, wme_desc jobs[$], int expected_walks, int expected_reads,
                   output perf_figures_t f);
  longint unsigned busy;
  longint unsigned stripe_cycles;
  longint unsigned value;
  longint unsigned first_cycle[int];
  longint unsigned last_cycle[int];
  longint unsigned set_first;
  longint unsigned set_last;
  longint unsigned expect_ref;
  longint unsigned expect_cur;
  longint unsigned per_ref[int];
  int count[int];
  int first;
  string stripe_rates;
  real per_stripe[$];
  int records;

  perf_walks.delete();
  foreach (jobs[j]) perf_plan(jobs[j], j);
  f.jobs = jobs.size();
  f.walks = perf_walks.size();
  f.window_reads = 0;
  foreach (perf_walks[w]) f.window_reads += perf_walks[w].windows;
  env.check(f.walks == expected_walks && f.window_reads == expected_reads, $sformatf(
            "%s: %0d walks with %0d window reads a stripe planned, the specification gives %0d and %0d",
            label, f.walks, f.window_reads, expected_walks, expected_reads));

  env.clear_counters();
  env.slave.read_log.delete();
  env.slave.write_log.delete();
  perf_aw_cycle.delete();
  perf_aw_addr.delete();
  first = env.desc_prod;
  run_refs(jobs);
  env.check_counters();
  foreach (jobs[j])
  if (jobs[j].further())
    env.check(result_at(first + j).passes.size() == perf_walks.size(), $sformatf(
              "%s: the model plans %0d passes", label, result_at(first + j).passes.size()));
  env.read_counter(RegBusyCyc, busy);
  env.read_counter(RegStripeCyc, stripe_cycles);
  env.read_counter(RegRdRef, f.ref_bytes);
  env.read_counter(RegRdCur, f.cur_bytes);
  f.busy = stripe_cycles == 0 ? 0.0 : real'(busy) / stripe_cycles;

  // Record writes by walk and stripe; every stripe has two block rows
  records = 0;
  foreach (perf_aw_addr[i]) begin
    maddr_t field_base;
    int block;
    int key;
    int k;
    k = -1;
    foreach (perf_searches[m]) begin
      field_base = maddr_t'(perf_searches[m].record) << 6;
      if (perf_aw_addr[i] >= field_base &&
          perf_aw_addr[i] < field_base + maddr_t'(64 * jobs[0].blocks_x() * jobs[0].blocks_y())) begin
        k = m;
        block = int'((perf_aw_addr[i] - field_base) >> 6);
      end
    end
    if (k < 0) continue;
    key = perf_searches[k].walk * 1024 + block / jobs[0].blocks_x() / 2;
    if (!count.exists(key)) begin
      count[key] = 0;
      first_cycle[key] = perf_aw_cycle[i];
      last_cycle[key] = perf_aw_cycle[i];
    end
    if (perf_aw_cycle[i] < first_cycle[key]) first_cycle[key] = perf_aw_cycle[i];
    if (perf_aw_cycle[i] > last_cycle[key]) last_cycle[key] = perf_aw_cycle[i];
    if (records == 0 || perf_aw_cycle[i] < set_first) set_first = perf_aw_cycle[i];
    if (records == 0 || perf_aw_cycle[i] > set_last) set_last = perf_aw_cycle[i];
    count[key]++;
    records++;
  end
  f.searches = perf_searches.size() * jobs[0].blocks_x() * jobs[0].blocks_y();
  env.check(records == f.searches, $sformatf(
            "%s: %0d record writes seen for %0d searches", label, records, f.searches));

  // Steady rate inside each stripe, and the whole set with its boundaries
  foreach (count[key])
  if (count[key] > 1) per_stripe.push_back(real'(last_cycle[key] - first_cycle[key]) / (count[key] - 1));
  stripe_rates = "";
  foreach (per_stripe[i]) stripe_rates = {stripe_rates, $sformatf(" %0.2f", per_stripe[i])};
  per_stripe.sort();
  f.steady = per_stripe.size() == 0 ? 0.0 : per_stripe[per_stripe.size()/2];
  f.span = records < 2 ? 0.0 : real'(set_last - set_first) / (records - 1);

  // Bytes against the traffic rules, in all and per reference picture
  perf_expected_reads(jobs[0], expect_ref, expect_cur, per_ref);
  env.check(f.ref_bytes == expect_ref, $sformatf(
            "%s: RD_REF %0d, the traffic rules give %0d", label, f.ref_bytes, expect_ref));
  env.check(f.cur_bytes == expect_cur, $sformatf(
            "%s: RD_CUR %0d, the traffic rules give %0d", label, f.cur_bytes, expect_cur));
  foreach (per_ref[t]) begin
    maddr_t lo;
    lo = maddr_t'(gop_pics[t].base) << 6;
    value = 64 * env.reads_in(lo, lo + maddr_t'(gop_pics[t].bytes()) - 1);
    env.check(value == per_ref[t], $sformatf(
              "%s: %0d bytes read of the reference at time %0d, the traffic rules give %0d",
              label, value, t, per_ref[t]));
  end

  $display("perf refs: %s: %0d jobs, %0d walks, %0d window reads a stripe, %0d searches, %0.2f cycles per search, %0.2f with boundaries, busy %0.3f, reference bytes %0d, current bytes %0d",
           label, f.jobs, f.walks, f.window_reads, f.searches, f.steady, f.span, f.busy,
           f.ref_bytes, f.cur_bytes);
  $display("perf refs: %s: cycles per search in each stripe of each walk:%s", label, stripe_rates);
endtask

// One configuration: the job with further references, then the comparison jobs, each
// from idle, and the checks that a pass costs no more than a job of the same searches
task perf_refs_config(string name, int cur_a, int cur_b, int lists[4][$], bit pairing,
                      int passes, int reads, perf_lists_t beside[$], int beside_walks,
                      int beside_reads);
  wme_desc jobs[$];
  perf_figures_t multi;
  perf_figures_t comparison;

  perf_searches.delete();
  jobs.push_back(perf_refs_job(cur_a, cur_b, lists, pairing, 0));
  perf_refs_set(name, jobs, passes, reads, multi);

  perf_searches.delete();
  jobs.delete();
  foreach (beside[j]) jobs.push_back(perf_refs_job(cur_a, cur_b, beside[j], pairing, j));
  perf_refs_set({name, " beside"}, jobs, beside_walks, beside_reads, comparison);

  env.check(multi.searches == comparison.searches, $sformatf(
            "%s: %0d searches beside %0d", name, multi.searches, comparison.searches));
  env.check(multi.steady <= comparison.steady * (1.0 + PerfSteadyMargin), $sformatf(
            "%s: %0.2f cycles per search in a stripe, %0.2f beside", name, multi.steady,
            comparison.steady));
  env.check(multi.span <= comparison.span * (1.0 + PerfSpanMargin), $sformatf(
            "%s: %0.2f cycles per search with boundaries, %0.2f beside", name, multi.span,
            comparison.span));
  env.check(multi.busy >= comparison.busy - PerfBusyMargin, $sformatf(
            "%s: array busy %0.3f of the stripe cycles, %0.3f beside", name, multi.busy,
            comparison.busy));
  env.check(multi.ref_bytes <= comparison.ref_bytes, $sformatf(
            "%s: %0d reference bytes, %0d beside", name, multi.ref_bytes, comparison.ref_bytes));
endtask

task perf_refs_bring_up();
  int width;
  int height;
  width = 320;
  height = 256;
  void'($value$plusargs("perf_width=%d", width));
  void'($value$plusargs("perf_height=%d", height));
  env.bring_up(16, 64);
  env.slave.log_on = 1;
  env.slave.read_latency = 300;
  env.slave.read_spread = 60;
  env.slave.aw_ready_pct = 100;
  env.slave.w_ready_pct = 100;
  new_gop(width, height);
  if (!perf_watching) begin
    perf_watching = 1;
    fork
      perf_watch_writes();
    join_none
  end
endtask

// Lists of a comparison job, one reference each; a time below -100 leaves the search out
function perf_lists_t perf_lists(int l0, int l1, int l2 = -1000, int l3 = -1000);
  perf_lists_t lists;
  int times[4];
  times = '{l0, l1, l2, l3};
  foreach (times[s]) if (times[s] > -100) lists[s].push_back(times[s]);
  return lists;
endfunction

// P picture with four references beside two P jobs of two; B picture with two per list
// beside two B jobs of one
task t_perf_refs_p();
  int lists[4][$];
  perf_lists_t beside[$];
  perf_refs_bring_up();
  lists[0] = '{-4, -8, -12, -16};
  beside = '{perf_lists(-4, -8), perf_lists(-12, -16)};
  perf_refs_config("p_four", 0, -1, lists, 0, 1, 4, beside, 2, 4);
  lists[0] = '{0, -4};
  lists[1] = '{8, 12};
  beside = '{perf_lists(0, 8), perf_lists(-4, 12)};
  perf_refs_config("b_two", 4, -1, lists, 0, 1, 4, beside, 2, 4);
endtask

// B picture with four per list over four pictures (one pass) and over eight (two),
// each beside four B jobs of one per list
task t_perf_refs_b();
  int lists[4][$];
  perf_lists_t beside[$];
  perf_refs_bring_up();
  lists[0] = '{0, -8, 8, 16};
  lists[1] = '{8, 16, 0, -8};
  beside.delete();
  for (int i = 0; i < 4; i++) beside.push_back(perf_lists(lists[0][i], lists[1][i]));
  perf_refs_config("b_four", 4, -1, lists, 0, 1, 4, beside, 4, 8);
  lists[0] = '{0, -8, -16, -24};
  lists[1] = '{8, 16, 24, 32};
  beside.delete();
  for (int i = 0; i < 4; i++) beside.push_back(perf_lists(lists[0][i], lists[1][i]));
  perf_refs_config("b_eight", 4, -1, lists, 0, 2, 8, beside, 4, 8);
endtask

// The pair (B1, B3) on five references of Traffic with passes, at twice its times so
// that every distance is even, with pairing set and clear, beside the two pair jobs of
// index 0 and index 1
task t_perf_refs_pair();
  int lists[4][$];
  perf_lists_t beside[$];
  perf_refs_bring_up();
  lists[0] = '{0, -16};
  lists[1] = '{4, 8};
  lists[2] = '{4, 0};
  lists[3] = '{8, 16};
  beside.delete();
  for (int i = 0; i < 2; i++)
    beside.push_back(perf_lists(lists[0][i], lists[1][i], lists[2][i], lists[3][i]));
  perf_refs_config("pair_paired", 2, 6, lists, 1, 2, 7, beside, 2, 7);
  perf_refs_config("pair_unpaired", 2, 6, lists, 0, 2, 8, beside, 4, 8);
endtask

task run_perf_refs(string name, output bit found);
  found = 1;
  case (name)
    "perf_refs_p": t_perf_refs_p();
    "perf_refs_b": t_perf_refs_b();
    "perf_refs_pair": t_perf_refs_pair();
    default: found = 0;
  endcase
endtask
