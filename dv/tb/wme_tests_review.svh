// Tie-breaks, aggregation under abort and the rate of short passes at the top level

// Watchdog of one test, unless the run names its own limit
function void review_watchdog(longint unsigned limit);
  if (!$test$plusargs("max_cycles=")) env.max_cycles = vif.cycle + limit;
endfunction

// Tie-breaks

localparam int ReviewTieSize = 192;
localparam int ReviewTieRange = 2;
localparam int ReviewTieLambda = 23;

// Strictly increasing, so a longer vector never costs less than a shorter one
function void review_cost_table(output bit [7:0] values[64]);
  for (int i = 0; i < 64; i++) values[i] = 8'(3 * i);
endfunction

// Checkerboard of 0 and the largest sample, or its inverse. Against the inverse every
// vector with odd x + y matches away from the edges. The 10-bit inverse holds 1 and
// 1022 instead, so that every pixel adds one to the SAD through its low bits and a
// search of the MSB plane alone gives other costs.
function wme_picture review_checker(int size, bit invert, bit depth10);
  wme_picture p;
  int white;
  int inset;
  white = depth10 ? 1023 : 255;
  inset = (invert && depth10) ? 1 : 0;
  p = depth10 ? env.new_picture10(size, size) : env.new_picture(size, size);
  for (int y = 0; y < size; y++)
  for (int x = 0; x < size; x++) p.set(x, y, (((x + y) % 2 != 0) != invert) ? white - inset : inset);
  env.put_picture(p);
  return p;
endfunction

// Key of the spec with y before x, or the other way round when x_first is set
function bit review_before(longint cost_a, longint ax, longint ay, longint cost_b, longint bx,
                           longint by, bit x_first);
  if (cost_a != cost_b) return cost_a < cost_b;
  if (abs64(ax) + abs64(ay) != abs64(bx) + abs64(by))
    return abs64(ax) + abs64(ay) < abs64(bx) + abs64(by);
  if (x_first && ax != bx) return ax < bx;
  if (ay != by) return ay < by;
  return ax < bx;
endfunction

// Vector cost of quarter-pel q against a zero cost predictor
function longint review_mvcost(bit [7:0] table_values[64], int lambda, longint qx, longint qy);
  int dx;
  int dy;
  dx = int'(min2(abs64(qx), 63));
  dy = int'(min2(abs64(qy), 63));
  return (longint'(lambda) * table_values[dx] + longint'(lambda) * table_values[dy] + 8) >> 4;
endfunction

// 8x8 SADs of block (bx, by) at integer vector (vx, vy), in raster order of the quadrants
function void review_quads(wme_picture cur, wme_picture ref_pic, int bx, int by, int vx, int vy,
                           output longint quad[4]);
  longint w;
  longint h;
  longint x;
  longint y;
  int cx;
  int cy;
  int rx;
  int ry;
  int diff;
  w = cur.width;
  h = cur.height;
  foreach (quad[i]) quad[i] = 0;
  for (int v = 0; v < 16; v++)
  for (int u = 0; u < 16; u++) begin
    x = 16 * bx + u;
    y = 16 * by + v;
    cx = int'(min2(x, w - 1));
    cy = int'(min2(y, h - 1));
    rx = int'(clamp(x + vx, 0, w - 1));
    ry = int'(clamp(y + vy, 0, h - 1));
    diff = cur.get(cx, cy) - ref_pic.get(rx, ry);
    quad[2*(v/8)+u/8] += longint'(diff < 0 ? -diff : diff);
  end
endfunction

// Partitions 0 to 8 of a block from its quadrants
function longint review_part(longint quad[4], int p);
  case (p)
    0: return quad[0] + quad[1] + quad[2] + quad[3];
    1: return quad[0] + quad[1];
    2: return quad[2] + quad[3];
    3: return quad[0] + quad[2];
    4: return quad[1] + quad[3];
    default: return quad[p-5];
  endcase
endfunction

// One tie-break job on the two checkerboards. Every predictor and window centre is
// zero, so every region is the whole range of +-2 by +-2 and the cost predictor of
// every block and area is (0, 0).
function wme_desc review_tie_job(wme_picture cur, wme_picture ref_pic, bit aggregate);
  wme_desc d;
  d = new();
  d.width = cur.width;
  d.height = cur.height;
  d.stride = cur.stride;
  d.depth10 = cur.depth10;
  d.refs_a = 1;
  d.range_x = ReviewTieRange;
  d.range_y = ReviewTieRange;
  d.refine_x = ReviewTieRange;
  d.refine_y = ReviewTieRange;
  d.lambda = ReviewTieLambda;
  d.pred_enable = aggregate ? 8'h00 : 8'h03;
  d.frac_enable = 0;
  d.cur_a = cur.base;
  d.ref_pic[0] = ref_pic.base;
  d.cookie = $urandom();
  if (aggregate) agg_on(d);
  else d.record[0] = env.new_field(d.blocks_x(), d.blocks_y());
  return d;
endfunction

// Best vector of one candidate list under either order, in quarter pel
function void review_best(longint cost[], int qx[], int qy[], int list[$], bit x_first,
                          output int best);
  best = -1;
  foreach (list[i])
  if (best < 0 || review_before(cost[list[i]], qx[list[i]], qy[list[i]], cost[best], qx[best],
                                 qy[best], x_first))
    best = list[i];
endfunction

// Compares a vector and cost of a record written by the block and of the model's
// record with our own result
function void review_compare(string where, bit [15:0] seen_x, bit [15:0] seen_y,
                             longint seen_cost, bit [15:0] model_x, bit [15:0] model_y,
                             longint model_cost, int qx, int qy, longint cost);
  env.check(sext16(seen_x) == qx && sext16(seen_y) == qy && seen_cost == cost, $sformatf(
            "%s: block wrote (%0d,%0d) cost %0d, the key selects (%0d,%0d) cost %0d", where,
            sext16(seen_x), sext16(seen_y), seen_cost, qx, qy, cost));
  env.check(sext16(model_x) == qx && sext16(model_y) == qy && model_cost == cost, $sformatf(
            "%s: model gives (%0d,%0d) cost %0d, the key selects (%0d,%0d) cost %0d", where,
            sext16(model_x), sext16(model_y), model_cost, qx, qy, cost));
endfunction

// Block records of the last job against our own search of the whole range. Returns
// the 16x16 SAD of every block and vector for the area check, and counts the
// partitions where the order of y and x decides.
function void review_tie_blocks(string what, wme_desc d, wme_picture cur, wme_picture ref_pic,
                                bit [7:0] table_values[64], ref longint sad16[], ref int qx[],
                                ref int qy[], output int split, output int interior);
  wme_job_result r;
  longint quad[4];
  longint cost[];
  longint part_sad[][9];
  int all[$];
  int best;
  int other;
  int nv;
  int bw;
  int bh;
  int k;
  bit [511:0] seen;
  bit [511:0] model;
  string where;
  r = env.model.results[env.model.ring(env.desc_prod-1)];
  bw = d.blocks_x();
  bh = d.blocks_y();
  nv = (2 * d.refine_x + 1) * (2 * d.refine_y + 1);
  qx = new[nv];
  qy = new[nv];
  cost = new[nv];
  part_sad = new[nv];
  sad16 = new[bw * bh * nv];
  k = 0;
  for (int vy = -d.refine_y; vy <= d.refine_y; vy++)
  for (int vx = -d.refine_x; vx <= d.refine_x; vx++) begin
    qx[k] = 4 * vx;
    qy[k] = 4 * vy;
    all.push_back(k);
    k++;
  end
  split = 0;
  interior = 0;
  for (int b = 0; b < bw * bh; b++) begin
    for (int i = 0; i < nv; i++) begin
      review_quads(cur, ref_pic, b % bw, b / bw, qx[i] / 4, qy[i] / 4, quad);
      for (int p = 0; p < 9; p++) part_sad[i][p] = review_part(quad, p);
      sad16[b*nv+i] = part_sad[i][0];
    end
    seen  = env.mem.read512(r.record_addr(0, b));
    model = r.search[0].rec[b];
    for (int p = 0; p < 9; p++) begin
      for (int i = 0; i < nv; i++)
      cost[i] = part_sad[i][p] + review_mvcost(table_values, d.lambda, qx[i], qy[i]);
      review_best(cost, qx, qy, all, 0, best);
      review_best(cost, qx, qy, all, 1, other);
      if (best != other) split++;
      where = $sformatf("%s: block (%0d,%0d) partition %0d", what, b % bw, b / bw, p);
      review_compare(where, seen[32*p+:16], seen[32*p+16+:16], longint'(seen[288+20*p+:20]),
                     model[32*p+:16], model[32*p+16+:16], longint'(model[288+20*p+:20]), qx[best],
                     qy[best], cost[best]);

      // Away from the edges the four unit vectors tie and (0, -1) wins
      if (p == 0 && b % bw > 0 && b % bw < bw - 1 && b / bw > 0 && b / bw < bh - 1) begin
        interior++;
        env.check(qx[best] == 0 && qy[best] == -4 && qx[other] == -4 && qy[other] == 0,
                  $sformatf("%s: inner block chooses (%0d,%0d), with x first (%0d,%0d)", where,
                            qx[best], qy[best], qx[other], qy[other]));
      end
    end
  end
endfunction

// Area records of the last job against our own aggregation of the 16x16 SADs. With
// every region the same, C(p) is the whole range for partitions 1, 2 and 5 to 8, and
// the carried list for partitions 0, 3 and 4.
function void review_tie_areas(string what, wme_desc d, bit [7:0] table_values[64],
                               longint sad16[], int qx[], int qy[], output int split);
  wme_job_result r;
  longint cost[];
  longint top_cost[];
  int all[$];
  int carried[2][$];
  int best[2];
  int nv;
  int bw;
  int aw;
  int b;
  bit [511:0] seen;
  bit [511:0] model;
  string where;
  r = env.model.results[env.model.ring(env.desc_prod-1)];
  bw = d.blocks_x();
  aw = d.areas_x();
  nv = qx.size();
  cost = new[nv];
  top_cost = new[nv];
  for (int i = 0; i < nv; i++) all.push_back(i);
  split = 0;
  env.check(d.width % 64 == 0 && d.height % 64 == 0, {what, ": areas must be whole"});
  for (int a = 0; a < aw * d.areas_y(); a++) begin
    // Carried list of the 64x32 top in either order
    for (int i = 0; i < nv; i++) begin
      top_cost[i] = review_mvcost(table_values, d.lambda, qx[i], qy[i]);
      for (int by = 0; by < 2; by++)
      for (int bx = 0; bx < 4; bx++) begin
        b = (4 * (a / aw) + by) * bw + 4 * (a % aw) + bx;
        top_cost[i] += sad16[b*nv+i];
      end
    end
    for (int order = 0; order < 2; order++) begin
      int rest[$];
      rest = all;
      carried[order].delete();
      repeat (AreaListLength) begin
        int pick;
        review_best(top_cost, qx, qy, rest, order != 0, pick);
        carried[order].push_back(pick);
        foreach (rest[j])
        if (rest[j] == pick) begin
          rest.delete(j);
          break;
        end
      end
    end

    seen  = env.mem.read512(r.area_addr(0, a));
    model = r.search[0].area[a];
    for (int p = 0; p < 9; p++) begin
      for (int i = 0; i < nv; i++) begin
        cost[i] = review_mvcost(table_values, d.lambda, qx[i], qy[i]);
        for (int by = AggRow0[p]; by <= AggRow1[p]; by++)
        for (int bx = AggCol0[p]; bx <= AggCol1[p]; bx++) begin
          b = (4 * (a / aw) + by) * bw + 4 * (a % aw) + bx;
          cost[i] += sad16[b*nv+i];
        end
      end
      for (int order = 0; order < 2; order++)
      if (p == 0 || p == 3 || p == 4) review_best(cost, qx, qy, carried[order], order != 0,
                                                  best[order]);
      else review_best(cost, qx, qy, all, order != 0, best[order]);
      if (best[0] != best[1]) split++;
      where = $sformatf("%s: area (%0d,%0d) partition %0d", what, a % aw, a / aw, p);
      env.check(seen[477+p] && model[477+p], $sformatf(
                "%s: valid bit %0d from the block, %0d from the model", where, seen[477+p],
                model[477+p]));
      review_compare(where, seen[32*p+:16], seen[32*p+16+:16],
                     longint'({seen[486+2*p+:2], seen[288+21*p+:21]}), model[32*p+:16],
                     model[32*p+16+:16], longint'({model[486+2*p+:2], model[288+21*p+:21]}),
                     qx[best[0]], qy[best[0]], cost[best[0]]);
    end
  end
endfunction

// Checkerboard against its inverse, once at Level C without aggregation and once
// aggregating, both with fractional search off
task t_review_tiebreak(bit depth10);
  wme_picture cur;
  wme_picture ref_pic;
  wme_desc d;
  bit [7:0] table_values[64];
  longint sad16[];
  int qx[];
  int qy[];
  int split;
  int interior;
  int area_split;
  string what;
  env.bring_up();
  review_watchdog(600000);
  review_cost_table(table_values);
  env.set_cost_table(table_values);
  ref_pic = review_checker(ReviewTieSize, 0, depth10);
  cur = review_checker(ReviewTieSize, 1, depth10);
  for (int aggregate = 0; aggregate < 2; aggregate++) begin
    what = $sformatf("%0d-bit %s", depth10 ? 10 : 8, aggregate ? "aggregating" : "Level C");
    d = review_tie_job(cur, ref_pic, aggregate);
    agg_run_one(what, d);
    review_tie_blocks(what, d, cur, ref_pic, table_values, sad16, qx, qy, split, interior);
    $display("tiebreak: %s: %0d block partitions decided by y before x, %0d inner blocks", what,
             split, interior);
    env.check(split > 0 && interior > 0, {what, ": no block partition decided by y before x"});
    if (aggregate) begin
      review_tie_areas(what, d, table_values, sad16, qx, qy, area_split);
      $display("tiebreak: %s: %0d area partitions decided by y before x", what, area_split);
      env.check(area_split > 0, {what, ": no area partition decided by y before x"});
    end
  end
  env.check_counters();
endtask

// Rate of short passes

// Aggregation may add at most 1% to the cycles per search. Repeat runs must agree
// within half of that, or the bound would not resolve a change.
localparam real ReviewRateBound = 0.01;

// Pair job of two references per picture at Level C+. With a refinement of zero the
// regions are one vector and the windows exactly the stripe, so a pass is a few beats
// and the read port is lightly loaded. With pairing both pictures search the same two
// windows.
function wme_desc review_rate_job(wme_picture pics[4], bit pairing, int refine, bit aggregate);
  wme_desc d;
  d = new();
  d.width = pics[0].width;
  d.height = pics[0].height;
  d.stride = pics[0].stride;
  d.pair = 1;
  d.refs_a = 2;
  d.refs_b = 2;
  d.level_cplus = 1;
  d.pairing = pairing;
  d.range_x = refine;
  d.range_y = refine;
  d.refine_x = refine;
  d.refine_y = refine;
  d.lambda = 20;
  d.pred_enable = 8'h01;
  d.cur_a = pics[0].base;
  d.cur_b = pics[1].base;
  d.ref_pic[0] = pics[2].base;
  d.ref_pic[1] = pics[3].base;
  d.ref_pic[2] = pics[2].base;
  d.ref_pic[3] = pics[3].base;
  d.cookie = $urandom();
  if (aggregate) agg_on(d);
  else for (int s = 0; s < 4; s++) d.record[s] = agg_field(d);
  return d;
endfunction

// One job alone: the steady cycles per search inside stripes from the record writes,
// as in t_perf, and the counters per search
task review_rate_run(wme_desc d, output real steady, output real stripe_per,
                     output real busy_per, output real port_per, output longint unsigned cycles);
  longint unsigned first_cycle[int];
  longint unsigned last_cycle[int];
  int count[int];
  real per_search[$];
  longint unsigned busy;
  longint unsigned stripe_cycles;
  longint unsigned start;
  longint unsigned ar_start;
  int searches;
  int bw;
  int bh;
  maddr_t base;
  int block;
  int group;
  bw = d.blocks_x();
  bh = d.blocks_y();
  env.clear_counters();
  perf_aw_cycle.delete();
  perf_aw_addr.delete();
  start = vif.cycle;
  ar_start = env.slave.ar_count;
  run_one(d);
  cycles = vif.cycle - start;
  agg_expect_reason("rate", 1);
  env.check_counters();
  env.read_counter(RegBusyCyc, busy);
  env.read_counter(RegStripeCyc, stripe_cycles);

  // Block records by walk and stripe
  searches = 0;
  foreach (perf_aw_addr[i])
  for (int s = 0; s < 4; s++) begin
    base = maddr_t'(d.record[s]) << 6;
    if (perf_aw_addr[i] < base || perf_aw_addr[i] >= base + maddr_t'(64 * bw * bh)) continue;
    block = int'((perf_aw_addr[i] - base) >> 6);
    group = (d.pairing ? 0 : s / 2) * 4096 + block / bw / 2;
    if (!count.exists(group)) begin
      count[group] = 0;
      first_cycle[group] = perf_aw_cycle[i];
      last_cycle[group] = perf_aw_cycle[i];
    end
    if (perf_aw_cycle[i] < first_cycle[group]) first_cycle[group] = perf_aw_cycle[i];
    if (perf_aw_cycle[i] > last_cycle[group]) last_cycle[group] = perf_aw_cycle[i];
    count[group]++;
    searches++;
  end
  env.check(searches == 4 * bw * bh, $sformatf(
            "rate: %0d block record writes for %0d searches", searches, 4 * bw * bh));
  foreach (count[g])
  if (count[g] > 1) per_search.push_back(real'(last_cycle[g] - first_cycle[g]) / (count[g] - 1));
  per_search.sort();
  steady = per_search.size() == 0 ? 0.0 : per_search[per_search.size()/2];
  stripe_per = real'(stripe_cycles) / searches;
  busy_per = real'(busy) / searches;
  port_per = 64.0 * (env.slave.ar_count - ar_start) / searches;
endtask

// Aggregation off, on and off again on the same pictures, with shared and with own
// windows and one-vector regions, then with 13x13 regions whose passes fill most of
// the 64-cycle search spacing and 17x17 regions whose passes exceed it, so that a
// hold of ime shows there first. The memory
// answers every request at once and after a fixed latency, so the repeat run measures
// what is left of the noise.
task t_review_agg_rate();
  wme_picture pics[4];
  wme_desc d;
  real steady[3];
  real stripe_per[3];
  real busy_per[3];
  real port_per[3];
  longint unsigned cycles[3];
  real noise;
  real stripe_noise;
  real change;
  real stripe_change;
  string shape;
  env.bring_up(16, 64);
  review_watchdog(1500000);
  env.slave.read_latency = 100;
  env.slave.read_spread = 0;
  env.slave.ar_ready_pct = 100;
  env.slave.aw_ready_pct = 100;
  env.slave.w_ready_pct = 100;
  for (int k = 0; k < 4; k++) begin
    pics[k] = env.new_picture(256, 128);
    env.fill_scene(pics[k], scene, k < 2 ? 3 - 5 * k : 0, k < 2 ? 1 + k : 8 * (k - 2));
  end
  fork
    perf_watch_writes();
  join_none

  for (int variant = 0; variant < 4; variant++) begin
    bit pairing;
    int refine;
    pairing = variant != 1;
    refine = variant < 2 ? 0 : 2 * variant + 2;
    shape = $sformatf("%s, %0dx%0d regions", pairing ? "shared windows" : "own windows",
                      2 * refine + 1, 2 * refine + 1);
    for (int run = 0; run < 3; run++) begin
      d = review_rate_job(pics, pairing, refine, run == 1);
      review_rate_run(d, steady[run], stripe_per[run], busy_per[run], port_per[run], cycles[run]);
    end
    noise = steady[0] == 0.0 ? 1.0 : (steady[2] > steady[0] ? steady[2] - steady[0] :
                                      steady[0] - steady[2]) / steady[0];
    stripe_noise = stripe_per[0] == 0.0 ? 1.0 : (stripe_per[2] > stripe_per[0] ?
        stripe_per[2] - stripe_per[0] : stripe_per[0] - stripe_per[2]) / stripe_per[0];
    change = steady[0] == 0.0 ? 1.0 : (steady[1] - steady[0]) / steady[0];
    stripe_change = stripe_per[0] == 0.0 ? 1.0 : (stripe_per[1] - stripe_per[0]) / stripe_per[0];
    $display(
        "agg_rate: %s: cycles per search off %0.3f on %0.3f repeat %0.3f change %0.2f%% noise %0.2f%%",
        shape, steady[0], steady[1], steady[2], 100.0 * change, 100.0 * noise);
    $display(
        "agg_rate: %s: stripe cycles per search off %0.3f on %0.3f repeat %0.3f change %0.2f%% noise %0.2f%%",
        shape, stripe_per[0], stripe_per[1], stripe_per[2], 100.0 * stripe_change,
        100.0 * stripe_noise);
    $display("agg_rate: %s: busy cycles per search off %0.3f on %0.3f repeat %0.3f", shape,
             busy_per[0], busy_per[1], busy_per[2]);
    $display("agg_rate: %s: port bytes per search off %0.1f on %0.1f repeat %0.1f", shape,
             port_per[0], port_per[1], port_per[2]);
    $display("agg_rate: %s: job cycles off %0d on %0d repeat %0d", shape, cycles[0], cycles[1],
             cycles[2]);
    env.check(noise <= ReviewRateBound / 2, $sformatf(
              "agg_rate: %s: repeat runs differ by %0.2f%%, too much to resolve %0.1f%%", shape,
              100.0 * noise, 100.0 * ReviewRateBound));
    env.check(stripe_noise <= ReviewRateBound / 2, $sformatf(
              "agg_rate: %s: repeat stripe counters differ by %0.2f%%, too much to resolve %0.1f%%",
              shape, 100.0 * stripe_noise, 100.0 * ReviewRateBound));
    env.check(change <= ReviewRateBound, $sformatf(
              "agg_rate: %s: aggregation adds %0.2f%% cycles per search (%0.3f to %0.3f)", shape,
              100.0 * change, steady[0], steady[1]));
    env.check(stripe_change <= ReviewRateBound, $sformatf(
              "agg_rate: %s: aggregation adds %0.2f%% stripe cycles per search (%0.3f to %0.3f)",
              shape, 100.0 * stripe_change, stripe_per[0], stripe_per[1]));
  end
endtask

// Abort in the middle of an area

// Every block record of rows row0 to row1 of search s issued by a cycle
function bit review_rows_written(wme_desc d, int s, int row0, int row1, longint unsigned cutoff);
  bit seen[int];
  maddr_t base;
  int block;
  base = maddr_t'(d.record[s]) << 6;
  foreach (perf_aw_addr[i]) begin
    if (perf_aw_cycle[i] > cutoff || perf_aw_addr[i] < base) continue;
    block = int'((perf_aw_addr[i] - base) >> 6);
    if (block < row0 * d.blocks_x() || block >= (row1 + 1) * d.blocks_x()) continue;
    seen[block] = 1;
  end
  return seen.num() == (row1 - row0 + 1) * d.blocks_x();
endfunction

// Area records of area row 0 of any search issued by a cycle
function int review_row0_areas(wme_desc d, longint unsigned cutoff);
  int n;
  maddr_t base;
  n = 0;
  for (int s = 0; s < 4; s++) begin
    if (!d.present(s)) continue;
    base = (maddr_t'(d.record[s]) << 6) + maddr_t'(64 * d.blocks_x() * d.blocks_y());
    foreach (perf_aw_addr[i])
    if (perf_aw_cycle[i] <= cutoff && perf_aw_addr[i] >= base &&
        perf_aw_addr[i] < base + maddr_t'(64 * d.areas_x()))
      n++;
  end
  return n;
endfunction

// Aborts an aggregating job once block row 2 starts, while area row 0 holds its top
// stripe. The aborted job is taken back by moving DESC_PROD to DESC_CONS, so the next
// job the block runs is a new one on the same record fields with other pictures.
task t_review_agg_abort();
  wme_desc old_job;
  wme_desc new_job;
  wme_job_result old_result;
  wme_job_result r;
  wme_scene saved;
  bit [31:0] value;
  bit [31:0] cons;
  longint unsigned abort_cycle;
  maddr_t row2_field;
  int first;
  int ok_start;
  int held;
  int differ;
  int areas;
  env.bring_up();
  review_watchdog(1500000);
  first = env.desc_prod;
  ok_start = env.sb.completions_ok;
  old_job = p_job(256, 128, 3, -2, 2);
  old_job.frac_enable = 1;
  add_temporal(old_job, 10, -6);
  agg_on(old_job);
  perf_aw_cycle.delete();
  perf_aw_addr.delete();
  fork
    perf_watch_writes();
  join_none
  env.submit_one(old_job);

  // First block record of block row 2
  row2_field = 0;
  while (row2_field == 0) begin
    @(posedge vif.clk);
    foreach (perf_aw_addr[i])
    for (int s = 0; s < 2; s++) begin
      maddr_t field;
      field = maddr_t'(old_job.record[s]) << 6;
      if (perf_aw_addr[i] >= field + maddr_t'(64 * 2 * old_job.blocks_x()) &&
          perf_aw_addr[i] < field + maddr_t'(64 * 3 * old_job.blocks_x()))
        row2_field = field;
    end
  end
  env.write_reg(RegCtrl, CtrlAbort);
  abort_cycle = env.lite.last_w_cycle;

  // The abort must fall inside area row 0
  held = 0;
  for (int s = 0; s < 2; s++)
  if (review_rows_written(old_job, s, 0, 1, abort_cycle) &&
      !review_rows_written(old_job, s, 2, 3, abort_cycle))
    held++;
  env.check(held > 0, "abort: no search had its top stripe written and its bottom stripe open");
  areas = review_row0_areas(old_job, abort_cycle);
  env.check(areas == 0, $sformatf("abort: %0d area records of area row 0 issued before it", areas));
  $display("abort: at cycle %0d, %0d searches hold area row 0, %0d of its area records issued",
           abort_cycle, held, areas);

  env.wait_status_clear(StAborting);
  read_irq(value);
  env.check(value[2] == 1'b1, "ABORT_DONE not set");
  env.check(env.slave.outstanding() == 0, "bursts outstanding after the abort");
  env.check(env.sb.completions_ok == ok_start, "aborted job completed");
  env.read_reg(RegDescCons, cons);
  env.check(int'(cons) == env.model.ring(first), $sformatf(
            "DESC_CONS %0d after the abort, expected %0d", cons, env.model.ring(first)));
  read_expect(RegCtrl, 0, "CTRL after abort");
  env.write_reg(RegIrqStatus, IrqAbortDone);

  // Take the job back and put a new one in its entry
  old_result = env.model.results[env.model.ring(first)];
  env.write_reg(RegDescProd, cons);
  env.desc_prod = int'(cons);
  env.sb.flush();
  saved = scene;
  scene = new(7, 5);
  new_job = p_job(256, 128, -4, 3, 2);
  scene = saved;
  new_job.frac_enable = 1;
  add_temporal(new_job, -8, 4);
  agg_on(new_job);
  for (int s = 0; s < 2; s++) new_job.record[s] = old_job.record[s];
  env.submit_one(new_job);
  env.enable();
  env.wait_completions(ok_start + 1);
  agg_expect_reason("after abort", 1);

  // Every area record against the model, and the old job's row 0 would have shown
  r = env.model.results[env.model.ring(first)];
  differ = 0;
  for (int s = 0; s < 2; s++)
  for (int a = 0; a < r.aw * r.ah; a++) begin
    bit [511:0] seen;
    seen = env.mem.read512(r.area_addr(s, a));
    env.check(seen == r.search[s].area[a], $sformatf(
              "after abort: area (%0d,%0d) search %0d differs from the model", a % r.aw,
              a / r.aw, s));
    if (a < r.aw && old_result.search[s].area[a] != r.search[s].area[a]) differ++;
  end
  env.check(differ > 0, "after abort: old and new pictures give the same area records");
  $display("abort: %0d area records checked, %0d of area row 0 differ from the aborted job's",
           2 * r.aw * r.ah, differ);
endtask

task run_review(string name, output bit found);
  found = 1;
  case (name)
    "review_tiebreak": t_review_tiebreak(0);
    "review_tiebreak10": t_review_tiebreak(1);
    "review_agg_rate": t_review_agg_rate();
    "review_agg_abort": t_review_agg_abort();
    default: found = 0;
  endcase
endtask
