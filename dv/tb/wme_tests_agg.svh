// Partition aggregation at the top level

// Record field of a search with room for its area records
function bit [31:0] agg_field(wme_desc d);
  int areas;
  areas = ((d.blocks_x() + 3) / 4) * ((d.blocks_y() + 3) / 4);
  return env.alloc(64 * (d.blocks_x() * d.blocks_y() + areas));
endfunction

// Aggregation needs Level C+. Fields are allocated again at their new size, so this
// must run after the searches are known and before another job names the fields.
function void agg_on(wme_desc d);
  d.aggregate   = 1;
  d.level_cplus = 1;
  for (int s = 0; s < 4; s++) if (d.present(s)) d.record[s] = agg_field(d);
endfunction

// The model must give each of the last count jobs the expected reason, or a case can
// pass without running what it was written for
function void agg_expect_reason(string what, int count, int reason = 0);
  wme_job_result r;
  for (int k = 0; k < count; k++) begin
    r = env.model.results[env.model.ring(env.desc_prod-count+k)];
    env.check(r.reason == reason, $sformatf(
              "%s: model gives job %0d reason %0d, expected %0d", what, r.index, r.reason, reason));
  end
endfunction

task agg_run(string what, wme_desc jobs[$]);
  run_jobs(jobs);
  agg_expect_reason(what, jobs.size());
endtask

task agg_run_one(string what, wme_desc d);
  wme_desc jobs[$];
  jobs.push_back(d);
  agg_run(what, jobs);
endtask

// Clip ladder of t_ladder with every rung at Level C+ and aggregating: spatial chain
// across rungs, temporal across frames
task t_agg_ladder();
  int widths[4];
  int heights[4];
  wme_picture pics[4][];
  wme_desc jobs[$];
  wme_desc d;
  bit [31:0] prev_field[4];
  int frames;
  env.bring_up(16, 64);
  env.slave.read_latency = 100;
  frames = load_clips(widths, heights, pics);
  if (frames < 2) begin
    env.check(0, "clips missing");
    return;
  end
  env.clear_counters();
  for (int f = 1; f < frames; f++) begin
    jobs.delete();
    for (int rung = 0; rung < 4; rung++) begin
      d = new();
      d.width = widths[rung];
      d.height = heights[rung];
      d.stride = (d.width + 15) / 16;
      d.layer = rung;
      d.group = f;
      d.refs_a = 1;
      d.range_x = 32;
      d.range_y = 16;
      d.refine_x = 3;
      d.refine_y = 3;
      d.lambda = 20;
      d.frac_enable = 1;
      d.pred_enable = 8'h01;
      d.cur_a = pics[rung][f].base;
      d.ref_pic[0] = pics[rung][f-1].base;
      d.cookie = 32'(f * 16 + rung);
      agg_on(d);
      if (rung > 0) chain(d, jobs[rung-1], -1);
      if (f > 1) begin
        d.pred_enable[7] = 1'b1;
        d.temporal[0] = prev_field[rung];
        d.temporal_prod[0] = ProducerNone;
        d.dist_cur[0] = 1;
        d.dist_src[0] = 1;
      end
      jobs.push_back(d);
    end
    for (int rung = 0; rung < 4; rung++) prev_field[rung] = jobs[rung].record[0];
    agg_run($sformatf("ladder frame %0d", f), jobs);
  end
  env.check_counters();
endtask

// GOP-8 pair jobs of the performance tests at reduced size: the top-rung shape
// (every predictor, 13x13 regions) and the 960x540 shape (full search, 1,225 vectors)
task t_agg_gop();
  wme_picture gop[9];
  wme_desc jobs[$];
  wme_desc d;
  int sizes[2][2] = '{'{96, 64}, '{48, 48}};
  env.bring_up(16, 64);
  env.slave.read_latency = 100;
  for (int shape = 0; shape < 2; shape++) begin
    for (int k = 0; k < 9; k++) begin
      gop[k] = env.new_picture(sizes[shape][0], sizes[shape][1]);
      env.fill_scene(gop[k], scene, 2 * k, k);
    end
    jobs.delete();
    for (int kind = 0; kind < 4; kind++) begin
      d = perf_job(kind, gop, shape == 1, 1, 1, 2, 1);
      agg_on(d);
      jobs.push_back(d);
    end
    agg_run(shape == 1 ? "gop low rung" : "gop top rung", jobs);
  end
  env.check_counters();
endtask

// Two pictures of two references each, with shared, crossed and own windows
task t_agg_pair();
  wme_desc jobs[$];
  wme_desc d;
  env.bring_up();
  for (int variant = 0; variant < 3; variant++) begin
    d = p_job(variant == 2 ? 96 : 128, 64, 3 - variant, variant - 2, 2);
    add_picture_b(d, -2 + variant, 1, 2);
    if (variant < 2) begin
      d.ref_pic[2] = d.ref_pic[variant];
      d.ref_pic[3] = d.ref_pic[1-variant];
      d.pairing = 1;
    end
    d.frac_enable = variant != 1;
    d.range_x = 24;
    d.refine_x = 3 + variant;
    d.refine_y = 2 + variant;
    add_temporal(d, 12 - 8 * variant, -8 + 4 * variant);
    agg_on(d);
    jobs.push_back(d);
  end
  agg_run("pair", jobs);
  env.check_counters();
endtask

// Merged windows at +-96, one and two references, and a merged pair on two windows
task t_agg_merged();
  wme_desc jobs[$];
  wme_desc d;
  env.bring_up();
  d = p_job(160, 64, 40, 3, 1);
  d.merged = 1;
  d.range_x = 96;
  d.range_y = 8;
  d.refine_x = 16;
  d.refine_y = 8;
  add_temporal(d, 160, 12);
  agg_on(d);
  jobs.push_back(d);
  d = p_job(128, 64, -60, 2, 2);
  d.merged = 1;
  d.range_x = 96;
  d.range_y = 24;
  d.refine_x = 17;
  d.refine_y = 17;
  d.frac_enable = 1;
  d.pred_enable = 8'h81;
  add_temporal(d, -240, 8);
  agg_on(d);
  jobs.push_back(d);
  d = p_job(128, 64, 20, 1, 2);
  add_picture_b(d, 22, -1, 2);
  d.ref_pic[2] = d.ref_pic[0];
  d.ref_pic[3] = d.ref_pic[1];
  d.merged = 1;
  d.pairing = 1;
  d.range_x = 64;
  d.refine_x = 6;
  add_temporal(d, 80, 4);
  agg_on(d);
  jobs.push_back(d);
  agg_run("merged", jobs);
  env.check_counters();
endtask

// Whole-range regions of exactly 1,225 vectors, wide and tall
task t_agg_full();
  wme_desc jobs[$];
  wme_desc d;
  env.bring_up();
  d = p_job(64, 64, 10, -5, 1);
  d.range_x = 24;
  d.range_y = 12;
  d.refine_x = 24;
  d.refine_y = 12;
  d.frac_enable = 1;
  add_temporal(d, 40, -20);
  agg_on(d);
  jobs.push_back(d);
  d = p_job(64, 64, -6, 9, 1);
  d.range_x = 12;
  d.range_y = 24;
  d.refine_x = 12;
  d.refine_y = 24;
  d.pred_enable = 8'h83;
  add_temporal(d, -24, 36);
  agg_on(d);
  jobs.push_back(d);
  d = p_job(48, 64, 3, 3, 2);
  d.range_x = 24;
  d.range_y = 12;
  d.refine_x = 24;
  d.refine_y = 12;
  agg_on(d);
  jobs.push_back(d);
  agg_run("full search", jobs);
  env.check_counters();
endtask

// Regions placed by one predictor per block

// Vectors in integer pel; every block not listed has (0, 0). Area 0 has two adjacent
// regions offset by (2 rx, 2 ry), so the 64x32 top and the 32x32 top-left have one
// vector. Area 1 has them one further apart, which empties its top stripe, and the
// same in y in its bottom right. Area 2 carries a single-vector list that the bottom
// stripe misses on the left.
function void agg_region_vectors(wme_desc d, ref int vx[], ref int vy[]);
  int bw;
  int rx;
  int ry;
  bw = d.blocks_x();
  rx = d.refine_x;
  ry = d.refine_y;
  vx = new[bw * d.blocks_y()];
  vy = new[bw * d.blocks_y()];
  foreach (vx[b]) begin
    vx[b] = 0;
    vy[b] = 0;
  end
  vx[0] = -rx;
  vy[0] = -ry;
  vx[1] = rx;
  vy[1] = ry;
  vx[4] = -rx - 1;
  vx[5] = rx + 1;
  vy[2*bw+6] = -ry - 1;
  vy[3*bw+6] = ry + 1;
  vx[8] = 2 * rx;
  vy[8] = 2 * ry;
  vx[3*bw+9] = -rx;
  vy[3*bw+9] = -ry;
endfunction

// Top-left corner of the refinement region of every block of a one-reference Level C+
// job whose only predictor is the block's own source vector at scale one
function void agg_region_corners(wme_desc d, int vx[], int vy[], ref int left[], ref int top[]);
  int bw;
  int bh;
  int rows;
  int n;
  longint sx;
  longint sy;
  longint recip;
  longint ax;
  longint ay;
  longint cx;
  longint cy;
  longint px;
  longint py;
  longint lo;
  longint hi;
  int y0;
  int h;
  bw   = d.blocks_x();
  bh   = d.blocks_y();
  left = new[bw * bh];
  top  = new[bw * bh];
  for (int r0 = 0; r0 < bh; r0 += 2) begin
    rows = (r0 + 1 < bh) ? 2 : 1;
    n = bw * rows;
    y0 = 16 * r0;
    h = 16 * rows;
    sx = 0;
    sy = 0;
    for (int b = r0 * bw; b < (r0 + rows) * bw; b++) begin
      sx += 4 * vx[b];
      sy += 4 * vy[b];
    end
    recip = (longint'(1) << 24) / n;
    ax = floor_div(sx * recip, longint'(1) << 24);
    ay = floor_div(sy * recip, longint'(1) << 24);
    cx = 16 * floor_div(ax + 32, 64);
    cy = 4 * floor_div(ay + 8, 16);
    lo = 16 * ceil_div(-d.range_x - 15, 16);
    hi = 16 * floor_div(d.width - 1 - 16 * (bw - 1) + d.range_x, 16);
    cx = clamp(cx, lo, hi);
    lo = 4 * ceil_div(-(y0 + h + d.range_y - 1), 4);
    hi = 4 * floor_div(d.height - 1 - y0 + d.range_y, 4);
    cy = clamp(cy, lo, hi);
    for (int b = r0 * bw; b < (r0 + rows) * bw; b++) begin
      px = clamp(floor_div(4 * vx[b] + 2, 4), cx - d.range_x, cx + d.range_x);
      py = clamp(floor_div(4 * vy[b] + 2, 4), cy - d.range_y, cy + d.range_y);
      left[b] = int'(clamp(px - d.refine_x, cx - d.range_x, cx + d.range_x - 2 * d.refine_x));
      top[b] = int'(clamp(py - d.refine_y, cy - d.range_y, cy + d.range_y - 2 * d.refine_y));
    end
  end
endfunction

// Block columns and rows of each area partition, relative to the area
localparam int AggCol0[9] = '{0, 0, 0, 0, 2, 0, 2, 0, 2};
localparam int AggCol1[9] = '{3, 3, 3, 1, 3, 1, 3, 1, 3};
localparam int AggRow0[9] = '{0, 0, 2, 0, 0, 0, 0, 2, 2};
localparam int AggRow1[9] = '{3, 1, 3, 3, 3, 1, 1, 3, 3};

// Common part of the regions of a block set, as an inclusive rectangle
function void agg_common(wme_desc d, int left[], int top[], int a, int r, int p, output int x0,
                         output int x1, output int y0, output int y1, output bit exists);
  int b;
  x0 = -100000;
  y0 = -100000;
  x1 = 100000;
  y1 = 100000;
  exists = 1;
  for (int by = 4 * r + AggRow0[p]; by <= 4 * r + AggRow1[p]; by++)
  for (int bx = 4 * a + AggCol0[p]; bx <= 4 * a + AggCol1[p]; bx++) begin
    if (bx >= d.blocks_x() || by >= d.blocks_y()) begin
      exists = 0;
      continue;
    end
    b  = by * d.blocks_x() + bx;
    x0 = int'(max2(x0, left[b]));
    y0 = int'(max2(y0, top[b]));
    x1 = int'(min2(x1, left[b] + 2 * d.refine_x));
    y1 = int'(min2(y1, top[b] + 2 * d.refine_y));
  end
endfunction

// Expected valid bit of each area partition: 1, 0, or -1 where it depends on which
// vectors of a 64x32 top set of more than four the keys pick. Counts the partitions
// whose blocks exist but whose candidate set is empty, and those with one vector.
function void agg_expected_valid(wme_desc d, int left[], int top[], int a, int r,
                                 output int valid[9], inout int empty, inout int single);
  int x0[9];
  int x1[9];
  int y0[9];
  int y1[9];
  bit exists[9];
  longint size[9];
  int bottom[3];
  int p;
  int ix0;
  int ix1;
  int iy0;
  int iy1;
  for (int k = 0; k < 9; k++) begin
    agg_common(d, left, top, a, r, k, x0[k], x1[k], y0[k], y1[k], exists[k]);
    size[k] = (x1[k] < x0[k] || y1[k] < y0[k]) ? 0 : longint'(x1[k] - x0[k] + 1) * (y1[k] - y0[k] + 1);
  end
  foreach (valid[k]) valid[k] = 0;
  foreach (valid[k]) if (k != 0 && k != 3 && k != 4) valid[k] = exists[k] && size[k] > 0;

  // 64x64 against the bottom stripe, 32x64 left and right against their bottom 32x32
  bottom = '{2, 7, 8};
  for (int i = 0; i < 3; i++) begin
    p = i == 0 ? 0 : i + 2;
    if (!exists[p] || !valid[1]) continue;
    ix0 = int'(max2(x0[1], x0[bottom[i]]));
    ix1 = int'(min2(x1[1], x1[bottom[i]]));
    iy0 = int'(max2(y0[1], y0[bottom[i]]));
    iy1 = int'(min2(y1[1], y1[bottom[i]]));
    if (ix1 < ix0 || iy1 < iy0) valid[p] = 0;
    else if (size[1] <= 4 || (ix0 == x0[1] && ix1 == x1[1] && iy0 == y0[1] && iy1 == y1[1]))
      valid[p] = 1;
    else valid[p] = -1;
    if (valid[p] == 1 && (size[1] == 1 || (ix0 == ix1 && iy0 == iy1))) single++;
  end
  for (int k = 0; k < 9; k++) begin
    if (exists[k] && valid[k] == 0) empty++;
    if (k != 0 && k != 3 && k != 4 && exists[k] && size[k] == 1) single++;
  end
endfunction

// One P job at 192x64 on the vectors above, as temporal or spatial predictor. The
// current picture moves each block by its own vector.
function wme_desc agg_region_build(bit spatial, int rx, int ry, bit frac, ref int vx[],
                                   ref int vy[]);
  wme_desc d;
  wme_picture cur;
  wme_picture ref_pic;
  bit [31:0] field;
  int bw;
  int bh;
  int b;
  d = new();
  d.width = 192;
  d.height = 64;
  d.stride = 12;
  d.range_x = 16;
  d.range_y = 8;
  d.refine_x = rx;
  d.refine_y = ry;
  d.lambda = 8;
  d.frac_enable = frac;
  d.cookie = $urandom();
  bw = d.blocks_x();
  bh = d.blocks_y();
  agg_region_vectors(d, vx, vy);

  ref_pic = env.new_picture(d.width, d.height);
  env.fill_scene(ref_pic, scene, 0, 0);
  cur = env.new_picture(d.width, d.height);
  for (int y = 0; y < d.height; y++)
  for (int x = 0; x < d.width; x++) begin
    b = (y / 16) * bw + x / 16;
    cur.pix[y*d.width+x] = byte'(scene.value(x + vx[b], y + vy[b]));
  end
  env.put_picture(cur);
  d.cur_a = cur.base;
  d.ref_pic[0] = ref_pic.base;

  field = env.alloc(64 * bw * bh);
  for (int k = 0; k < bw * bh; k++)
  env.sw_write32((maddr_t'(field) << 6) + maddr_t'(64 * k), {16'(4 * vy[k]), 16'(4 * vx[k])});
  if (spatial) begin
    d.layer = 1;
    d.pred_enable = 8'h04;
    d.src_blocks_x = bw;
    d.src_blocks_y = bh;
    d.pos_scale_x = 65535;
    d.pos_scale_y = 65535;
    d.spatial[0] = field;
  end else begin
    d.pred_enable = 8'h80;
    d.temporal[0] = field;
  end
  agg_on(d);
  return d;
endfunction

// Compares the valid bits of the area records in a memory with the regions, and
// fails without an empty candidate set or a set of one vector
function void agg_region_check(string what, wme_desc d, int vx[], int vy[], wme_mem mem);
  int left[];
  int top[];
  int valid[9];
  int bw;
  int bh;
  int empty;
  int single;
  int unknown;
  int seen;
  bit [511:0] area;
  bw = d.blocks_x();
  bh = d.blocks_y();
  agg_region_corners(d, vx, vy, left, top);
  empty = 0;
  single = 0;
  unknown = 0;
  seen = 0;
  for (int r = 0; r < (bh + 3) / 4; r++)
  for (int a = 0; a < (bw + 3) / 4; a++) begin
    agg_expected_valid(d, left, top, a, r, valid, empty, single);
    area = mem.read512((maddr_t'(d.record[0]) << 6) +
                       maddr_t'(64 * (bw * bh + r * ((bw + 3) / 4) + a)));
    for (int p = 0; p < 9; p++) begin
      if (valid[p] < 0) begin
        unknown++;
        continue;
      end
      seen++;
      env.check(area[477+p] == valid[p][0], $sformatf(
                "%s: area (%0d,%0d) partition %0d valid %0d, the regions give %0d",
                what,
                a,
                r,
                p,
                area[477+p],
                valid[p]
                ));
    end
  end
  $display(
      "regions: %s: %0d area partitions invalid with an empty candidate set, %0d with one vector, %0d valid bits compared, %0d left to the keys",
      what, empty, single, seen, unknown);
  env.check(empty > 0, {what, ": no area partition was invalid for an empty candidate set"});
  env.check(single > 0, {what, ": no candidate set of exactly one vector"});
endfunction

task agg_region_job(bit spatial, int rx, int ry, bit frac);
  wme_desc d;
  int vx[];
  int vy[];
  string what;
  what = $sformatf("%s predictor, %0dx%0d regions", spatial ? "spatial" : "temporal", 2 * rx + 1,
                   2 * ry + 1);
  d = agg_region_build(spatial, rx, ry, frac, vx, vy);
  agg_run_one(what, d);
  agg_region_check(what, d, vx, vy, env.mem);
endtask

task t_agg_regions();
  env.bring_up();
  agg_region_job(0, 2, 2, 0);
  agg_region_job(1, 3, 1, 1);
  env.check_counters();
endtask

// Heights by bh mod 4, on pictures four blocks wide
task t_agg_heights(bit tall);
  wme_desc jobs[$];
  wme_desc d;
  int heights[$];
  env.bring_up();
  if (tall) heights = '{2160, 112, 176, 48, 40};
  else heights = '{1080, 540, 20};
  foreach (heights[i]) begin
    d = p_job(64, heights[i], 2 - i, 1 + i % 3, 1);
    d.range_x = 8;
    d.range_y = 8;
    d.refine_x = 2;
    d.refine_y = 2;
    d.pred_enable = 8'h81;
    add_temporal(d, 4 * i - 8, 6 - 2 * i);
    agg_on(d);
    jobs.push_back(d);
  end
  agg_run(tall ? "tall heights" : "heights", jobs);
  env.check_counters();
endtask

// Widths by bw mod 4, a wide one of 62 blocks and widths off the 16-pixel grid
task t_agg_widths();
  wme_desc jobs[$];
  wme_desc d;
  int sizes[7][2] = '{
      '{992, 64},
      '{80, 64},
      '{96, 48},
      '{112, 80},
      '{1000, 16},
      '{200, 48},
      '{120, 64}
  };
  env.bring_up();
  for (int i = 0; i < 7; i++) begin
    d = p_job(sizes[i][0], sizes[i][1], i - 3, 2 - i % 4, 1 + i % 2);
    d.refine_x = 2 + i % 3;
    d.refine_y = 1 + i % 2;
    d.frac_enable = i % 3 == 0;
    if (i % 2) add_temporal(d, 8 * i - 20, 4 - i);
    agg_on(d);
    jobs.push_back(d);
  end
  agg_run("widths", jobs);
  env.check_counters();
endtask

// Block records of a producer's field hold far vectors before the producer runs, so
// a consumer that reads ahead of the watermark takes other predictors
function void agg_stale_field(wme_desc d);
  maddr_t base;
  base = maddr_t'(d.record[0]) << 6;
  for (int k = 0; k < d.blocks_x() * d.blocks_y(); k++)
  env.sw_write32(base + maddr_t'(64 * k), {16'(-100 - k), 16'(300 + 2 * k)});
endfunction

// Producer still writing its last block rows while its consumer starts, as in
// t_producer_inflight, once through a spatial and once through a temporal source
task t_agg_chain();
  wme_desc jobs[$];
  wme_desc top;
  wme_desc low;
  wme_desc a;
  wme_desc b;
  env.bring_up();
  env.slave.aw_ready_pct = 20;
  low = p_job(64, 64, 3, 2);
  low.range_x = 48;
  low.refine_x = 24;
  low.refine_y = 8;
  agg_on(low);
  agg_stale_field(low);
  top = p_job(128, 128, 6, 4);
  agg_on(top);
  chain(top, low, -1);
  jobs.push_back(low);
  jobs.push_back(top);
  agg_run("spatial chain", jobs);

  // Temporal source of the previous group
  a = p_job(96, 96, 4, -2);
  a.group = 1;
  a.range_x = 40;
  a.refine_x = 20;
  a.refine_y = 8;
  agg_on(a);
  agg_stale_field(a);
  b = p_job(96, 96, 5, -1);
  b.group = 2;
  b.pred_enable = 8'h81;
  agg_on(b);
  b.temporal[0] = a.record[0];
  b.temporal_prod[0] = 8'hFF;
  b.dist_cur[0] = 1;
  b.dist_src[0] = 1;
  jobs.delete();
  jobs.push_back(a);
  jobs.push_back(b);
  agg_run("temporal chain", jobs);
  env.check_counters();
endtask

// Abort once the first job has written a given number of records, then the aborted
// jobs run again from DESC_CONS and a clean job follows
task t_agg_abort(int records);
  wme_desc jobs[$];
  wme_desc d;
  bit [31:0] value;
  bit [31:0] cons;
  int first;
  int ok_start;
  int done;
  longint unsigned aw_start;
  env.bring_up();
  env.sb.ignore_unknown = 1;
  first = env.desc_prod;
  ok_start = env.sb.completions_ok;
  for (int k = 0; k < 3; k++) begin
    d = p_job(128, 96, k + 1, -k, 1 + k % 2);
    d.frac_enable = k == 0;
    add_temporal(d, 8 - 4 * k, 4);
    agg_on(d);
    jobs.push_back(d);
  end
  aw_start = env.slave.aw_count;
  env.submit(jobs);
  wait (env.slave.aw_count >= aw_start + records);
  env.check(env.sb.completions_ok == ok_start, "first job completed before the abort");
  env.write_reg(RegCtrl, CtrlAbort | CtrlEnable);
  env.read_reg(RegStatus, value);
  env.check(value[2] == 1'b1, "ABORTING not set");
  env.wait_status_clear(StAborting);
  read_irq(value);
  env.check(value[2] == 1'b1, "ABORT_DONE not set");
  env.check(env.slave.outstanding() == 0, "bursts outstanding after the abort");
  done = env.sb.completions_ok - ok_start;
  env.read_reg(RegDescCons, cons);
  env.check(int'(cons) == env.model.ring(first + done), $sformatf(
            "DESC_CONS %0d after %0d completions", cons, done));
  read_expect(RegCtrl, 0, "CTRL after abort");
  env.write_reg(RegIrqStatus, IrqAbortDone);
  $display("abort: after %0d records, %0d of 3 jobs completed", records, done);

  env.sb.flush();
  env.sb.ignore_unknown = 0;
  env.model.run(int'(cons), 3 - done);
  env.sb.expect_jobs(int'(cons), 3 - done);
  env.enable();
  d = p_job(96, 64, -2, 2, 2);
  d.frac_enable = 1;
  agg_on(d);
  env.submit_one(d);
  env.wait_completions(ok_start + 4);
  agg_expect_reason("after abort", 4 - done);
endtask

// Read errors in the second stripe, on a reference tile and on a current tile, each
// followed by a clean job
task t_agg_read_error();
  wme_desc  jobs[$];
  wme_desc  bad;
  wme_desc  d;
  wme_range r;
  env.bring_up();
  for (int side = 0; side < 2; side++) begin
    bad = p_job(128, 96, 2 - side, 1, 1 + side);
    bad.frac_enable = 1;
    add_temporal(bad, 6, -2);
    agg_on(bad);
    r = new();
    r.resp = side ? RespDecErr : RespSlvErr;
    r.lo = (maddr_t'(side ? bad.cur_a : bad.ref_pic[0]) << 6) + maddr_t'((10 * bad.stride + 3) * 64);
    r.hi = r.lo + 63;
    env.slave.read_errors.push_back(r);
    env.model.injected[env.desc_prod] = StatusReadError;
    d = p_job(96, 64, 1, -1, 1);
    d.frac_enable = 1;
    agg_on(d);
    jobs.delete();
    jobs.push_back(bad);
    jobs.push_back(d);
    agg_run(side ? "current read error" : "reference read error", jobs);
    env.check((env.model.results[env.model.ring(env.desc_prod-2)].status & StatusReadError) != 0,
              "model does not mark the read error");
    env.slave.read_errors.delete();
  end
endtask

// Aggregation switched on and off from job to job, with no pause between them. The
// fields of every job have room for area records, so a stray one is a write to an
// address no job owns.
task t_agg_toggle();
  wme_desc jobs[$];
  wme_desc d;
  env.bring_up();
  for (int k = 0; k < 8; k++) begin
    d = p_job(64 + 16 * (k % 3), 48 + 16 * (k % 2), k - 4, 2 - k % 3, 1 + k % 2);
    if (k % 4 == 2) begin
      add_picture_b(d, k - 3, 1, 1);
      d.ref_pic[2] = d.ref_pic[0];
      d.pairing = 1;
    end
    d.frac_enable = k % 3 == 1;
    d.level_cplus = k % 4 != 1;
    if (k % 2) add_temporal(d, 4 * k, -2 * k);
    agg_on(d);
    if (k % 2) begin
      d.aggregate   = 0;
      d.level_cplus = k % 4 != 1;
    end
    jobs.push_back(d);
  end
  agg_run("toggle", jobs);
  env.check_counters();
endtask

// Reasons 13 and 14 with their neighbours in the rule order, and regions at the
// 1,225 limit that pass. Each case is followed by a normal aggregating job.
task t_agg_validation();
  wme_desc d;
  int reason;
  env.bring_up();
  for (int c = 0; c < 13; c++) begin
    d = p_job(48, 32, 1, 1, 1);
    agg_on(d);
    reason = 0;
    case (c)
      0: begin
        d.level_cplus = 0;
        reason = 13;
      end
      1: begin
        d.range_x = 24;
        d.range_y = 24;
        d.refine_x = 17;
        d.refine_y = 18;
        reason = 14;
      end
      2: begin
        d.range_x = 24;
        d.range_y = 13;
        d.refine_x = 24;
        d.refine_y = 13;
        reason = 14;
      end
      3: begin
        d.range_x = 24;
        d.range_y = 13;
        d.refine_x = 24;
        d.refine_y = 13;
        d.level_cplus = 0;
        reason = 13;
      end
      4: begin
        d.refine_x = 17;
        d.level_cplus = 0;
        reason = 5;
      end
      5: begin
        d.range_x  = 24;
        d.range_y  = 17;
        d.refine_x = 17;
        d.refine_y = 17;
      end
      6: begin
        d.range_x  = 24;
        d.range_y  = 12;
        d.refine_x = 24;
        d.refine_y = 12;
      end
      7: begin
        d.range_x  = 12;
        d.range_y  = 24;
        d.refine_x = 12;
        d.refine_y = 24;
      end
      8: begin
        d.merged = 1;
        d.range_x = 96;
        d.range_y = 3;
        d.refine_x = 96;
        d.refine_y = 3;
        reason = 14;
      end
      9: begin
        d.merged   = 1;
        d.range_x  = 96;
        d.range_y  = 2;
        d.refine_x = 96;
        d.refine_y = 2;
      end
      10: begin
        d.aggregate = 0;
        d.level_cplus = 0;
        d.range_x = 24;
        d.range_y = 24;
        d.refine_x = 24;
        d.refine_y = 24;
      end
      11: begin
        d.refine_x = 0;
        d.refine_y = 0;
      end
      default: begin
        d.range_y = 25;
        d.level_cplus = 0;
        reason = 4;
      end
    endcase
    run_one(d);
    agg_expect_reason($sformatf("validation case %0d", c), 1, reason);
    d = p_job(32, 32, 0, 1, 1);
    agg_on(d);
    agg_run_one("after validation", d);
  end
endtask

// Constrained-random aggregating jobs. Regions stay within 1,225 vectors, and whole
// ranges are kept to small pictures so the model stays fast.
task t_agg_random(int count);
  wme_job_shape shape;
  wme_desc d;
  bit [7:0] table_values[64];
  bit merged;
  bit pairing;
  bit shared;
  bit full_region;
  env.bring_up();
  shape = new();
  shape.c_size.constraint_mode(0);
  shape.c_range.constraint_mode(0);
  for (int k = 0; k < count; k++) begin
    merged = $urandom_range(0, 3) == 0;
    pairing = $urandom_range(0, 1);
    shared = $urandom_range(0, 3) != 0;
    full_region = $urandom_range(0, 4) == 0;
    if (!shape.randomize() with {
          range_x inside {[0 : 48]} || (merged && range_x inside {[49 : 96]});
          range_y inside {[0 : 24]};
          refine_x <= range_x;
          refine_y <= range_y;
          (2 * refine_x + 1) * (2 * refine_y + 1) <= 1225;
          if (full_region) {
            refine_x == range_x;
            refine_y == range_y;
            width inside {[16 : 48]};
            height inside {[16 : 48]};
            !pair;
          } else {
            refine_x inside {[0 : 8]};
            refine_y inside {[0 : 8]};
            width inside {[16 : 160]};
            height inside {[16 : 96]};
          }
        })
      env.check(0, "randomize failed");

    // Filter, table and memory timing between batches
    if (k % 3 == 0) begin
      env.wait_status_clear(StBusy);
      use_taps(shape.taps_kind);
      for (int i = 0; i < 64; i++) table_values[i] = 8'($urandom_range(0, 255));
      if (k % 6 == 0)
        for (int i = 1; i < 64; i++)
        if (table_values[i] < table_values[i-1]) table_values[i] = table_values[i-1];
      env.set_cost_table(table_values);
      env.slave.read_latency = $urandom_range(10, 400);
      env.slave.read_spread  = $urandom_range(0, 100);
      env.slave.ar_ready_pct = $urandom_range(30, 100);
      env.slave.aw_ready_pct = $urandom_range(20, 100);
      env.slave.w_ready_pct  = $urandom_range(20, 100);
    end

    d = p_job(shape.width, shape.height, shape.pan_x, shape.pan_y, 1 + shape.two_refs);
    d.range_x = shape.range_x;
    d.range_y = shape.range_y;
    d.refine_x = shape.refine_x;
    d.refine_y = shape.refine_y;
    d.lambda = shape.lambda;
    d.frac_enable = shape.frac;
    d.merged = merged;
    d.pred_enable = 8'(shape.pred_bits) & 8'h83;

    // A merged pair with pairing must fit in two windows, so it shares references
    if (shape.pair) begin
      add_picture_b(d, shape.pan_x + 1, shape.pan_y - 1, 1 + shape.two_refs);
      d.pairing = pairing;
      if (pairing && (shared || merged)) begin
        d.ref_pic[2] = d.ref_pic[0];
        if (shape.two_refs) d.ref_pic[3] = d.ref_pic[1];
      end
    end

    if (d.pred_enable[7]) add_temporal(d, shape.vec_x, shape.vec_y);
    if (shape.pred_bits[2]) begin
      d.layer = 1;
      d.pred_enable[6:2] = 5'(shape.pred_bits >> 2);
      d.src_blocks_x = (d.blocks_x() + 1) / 2;
      d.src_blocks_y = (d.blocks_y() + 1) / 2;
      d.pos_scale_x = 32768;
      d.pos_scale_y = 32768;
      d.mv_scale_x = 512;
      d.mv_scale_y = 512;
      for (int s = 0; s < 4; s++)
      if (d.present(s))
        d.spatial[s] = env.vector_field(
            d.src_blocks_x * d.src_blocks_y, shape.vec_y, shape.vec_x / 2
        );
    end
    agg_on(d);
    $display("agg_random: job %0d, %0dx%0d, +-%0d by +-%0d, region %0d by %0d, refs %0d", k,
             d.width, d.height, d.range_x, d.range_y, 2 * d.refine_x + 1, 2 * d.refine_y + 1,
             d.refs_a);
    $display("agg_random: pair %0d, pairing %0d, merged %0d, frac %0d, predictors %h", d.pair,
             d.pairing, d.merged, d.frac_enable, d.pred_enable);
    agg_run_one($sformatf("random job %0d", k), d);
  end
  env.check_counters();
endtask

// The measurement tests of t_perf with aggregation set on every job by +aggregate
task t_perf_agg(string name, int width, int height, bit low_rung, bit pairing, int write_ready_pct);
  wme_job_result r;
  env.check($test$plusargs("aggregate"), {name, ": needs +aggregate"});
  t_perf(name, width, height, low_rung, 1, pairing, 4, write_ready_pct);
  r = env.model.results[env.model.ring(env.desc_prod-1)];
  env.check(r.desc.aggregate && r.reason == 0, $sformatf(
            "%s: last job aggregate %0d, reason %0d", name, r.desc.aggregate, r.reason));
endtask

// One whole area of one search, small enough for the gate-level run
task t_agg_one_area();
  wme_desc d;
  env.bring_up();
  d = p_job(64, 64, 1, -1, 1);
  agg_on(d);
  agg_run_one("one area", d);
endtask

task run_agg(string name, output bit found);
  int count;
  found = 1;
  case (name)
    "agg_ladder": t_agg_ladder();
    "agg_gop": t_agg_gop();
    "agg_pair": t_agg_pair();
    "agg_merged": t_agg_merged();
    "agg_full": t_agg_full();
    "agg_regions": t_agg_regions();
    "agg_heights": t_agg_heights(0);
    "agg_tall": t_agg_heights(1);
    "agg_widths": t_agg_widths();
    "agg_chain": t_agg_chain();
    "agg_abort": begin
      if (!$value$plusargs("records=%d", count)) count = 20;
      t_agg_abort(count);
    end
    "agg_read_error": t_agg_read_error();
    "agg_toggle": t_agg_toggle();
    "agg_one_area": t_agg_one_area();
    "agg_validation": t_agg_validation();
    "agg_random": begin
      if (!$value$plusargs("jobs=%d", count)) count = 6;
      t_agg_random(count);
    end
    "perf_agg_top": t_perf_agg(name, 320, 720, 0, 1, 100);
    "perf_agg_top_nopair": t_perf_agg(name, 320, 720, 0, 0, 100);
    "perf_agg_small": t_perf_agg(name, 128, 188, 1, 1, 100);
    "perf_agg_occupancy": t_perf_agg(name, 320, 720, 0, 1, 50);
    default: found = 0;
  endcase
endtask
