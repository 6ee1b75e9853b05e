// Ten-bit pictures at the top level

localparam longint unsigned DepthBatchLimit = 600000;
localparam int DepthWhite = 1023;

// Sharpening filter of sum 128 whose side lobes overshoot a black to white edge
localparam int TapsSharp[8] = '{-10, 20, -40, 94, 94, -40, 20, -10};

// Read and write addresses at the master port
bit depth_watching;
bit depth_logging;
bit depth_counting;
int depth_reads[maddr_t];
longint unsigned depth_ar_cycle[$];
maddr_t depth_ar_addr[$];

task depth_watch_reads();
  maddr_t addr;
  forever begin
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1 && vif.mem_req.ar_valid && vif.mem_rsp.ar_ready) begin
      addr = maddr_t'(vif.mem_req.ar.addr);
      if (depth_counting) begin
        if (depth_reads.exists(addr)) depth_reads[addr]++;
        else depth_reads[addr] = 1;
      end
      if (depth_logging) begin
        depth_ar_cycle.push_back(vif.cycle);
        depth_ar_addr.push_back(addr);
      end
    end
  end
endtask

task depth_start(int desc_size = 16, int cmpl_size = 64);
  env.bring_up(desc_size, cmpl_size);
  if (!depth_watching) begin
    depth_watching = 1;
    fork
      depth_watch_reads();
    join_none
  end
  if (!fill_watching) begin
    fill_watching = 1;
    fork
      perf_watch_writes();
    join_none
  end
endtask

// Job builders

function wme_picture depth_scene_picture(int w, int h, int dx, int dy, int stride = 0);
  wme_picture p;
  p = env.new_picture10(w, h, stride);
  env.fill_scene(p, scene, dx, dy);
  return p;
endfunction

// The 10-bit twin of p_job
function wme_desc depth_job(int w, int h, int pan_x, int pan_y, int refs = 1, int stride = 0);
  wme_desc d;
  wme_picture cur;
  wme_picture ref_pic;
  d = new();
  d.depth10 = 1;
  d.width = w;
  d.height = h;
  d.stride = stride == 0 ? (w + 15) / 16 : stride;
  d.refs_a = refs;
  d.range_x = 16;
  d.range_y = 8;
  d.refine_x = 4;
  d.refine_y = 4;
  d.lambda = 23;
  d.pred_enable = 8'h03;
  d.group = 0;
  cur = depth_scene_picture(w, h, pan_x, pan_y, d.stride);
  d.cur_a = cur.base;
  for (int s = 0; s < refs; s++) begin
    ref_pic = depth_scene_picture(w, h, 0, 0, d.stride);
    d.ref_pic[s] = ref_pic.base;
    d.record[s]  = env.new_field(d.blocks_x(), d.blocks_y());
  end
  d.cookie = $urandom();
  return d;
endfunction

function void depth_add_b(wme_desc d, int pan_x, int pan_y, int refs);
  wme_picture cur;
  wme_picture ref_pic;
  d.pair = 1;
  d.refs_b = refs;
  cur = depth_scene_picture(d.width, d.height, pan_x, pan_y, d.stride);
  d.cur_b = cur.base;
  for (int s = 2; s < 2 + refs; s++) begin
    ref_pic = depth_scene_picture(d.width, d.height, 0, 0, d.stride);
    d.ref_pic[s] = ref_pic.base;
    d.record[s]  = env.new_field(d.blocks_x(), d.blocks_y());
  end
endfunction

// Submits jobs behind one doorbell and waits for them under the batch limit. The
// model must accept every job at the depth it was built for, or a case could pass
// without running what it was written for.
task depth_run(string what, wme_desc jobs[$]);
  wme_job_result r;
  int first;
  int target;
  first  = env.desc_prod;
  target = env.sb.completions_ok + jobs.size();
  env.submit(jobs);
  env.wait_completions(target, DepthBatchLimit);
  foreach (jobs[k]) begin
    r = env.model.results[env.model.ring(first+k)];
    env.check(r.reason == 0 && r.desc.depth10 == jobs[k].depth10, $sformatf(
              "%s: model gives job %0d reason %0d at depth10 %0d", what, r.index, r.reason,
              r.desc.depth10));
  end
endtask

task depth_run_one(string what, wme_desc d);
  wme_desc jobs[$];
  jobs.push_back(d);
  depth_run(what, jobs);
endtask

function wme_job_result depth_result(int back);
  return env.model.results[env.model.ring(env.desc_prod-back)];
endfunction

// Clips of index10.txt, 16-bit little-endian samples, smallest rung first
function int depth_load_clips(ref int widths[4], ref int heights[4], ref wme_picture pics[4][]);
  int fd;
  int index_fd;
  int frames;
  int count;
  int rung;
  int low;
  int high;
  string dir;
  string line;
  string files[4];
  if (!$value$plusargs("clips=%s", dir)) dir = "dv/tests/cases";
  index_fd = $fopen({dir, "/index10.txt"}, "r");
  if (index_fd == 0) begin
    $error("cannot open %s/index10.txt", dir);
    return 0;
  end
  rung = 4;
  while (rung > 0 && $fgets(
      line, index_fd
  ) > 0) begin
    if (line.len() == 0 || line[0] == "#") continue;
    rung--;
    files[rung] = "";
    if ($sscanf(line, "%s %d %d %d", files[rung], widths[rung], heights[rung], count) != 4) begin
      $error("%s/index10.txt: cannot read line '%s'", dir, line);
      return 0;
    end
  end
  $fclose(index_fd);
  if (rung != 0) begin
    $error("%s/index10.txt lists fewer than four clips", dir);
    return 0;
  end
  frames = count;
  for (int r = 0; r < 4; r++) begin
    fd = $fopen({dir, "/", files[r]}, "rb");
    if (fd == 0) begin
      $error("cannot open %s/%s", dir, files[r]);
      return 0;
    end
    pics[r] = new[frames];
    for (int f = 0; f < frames; f++) begin
      pics[r][f] = env.new_picture10(widths[r], heights[r]);
      for (int y = 0; y < heights[r]; y++)
      for (int x = 0; x < widths[r]; x++) begin
        low  = $fgetc(fd);
        high = $fgetc(fd);
        if (low < 0 || high < 0 || high > 3) begin
          $error("%s ends early or holds a sample above 1023", files[r]);
          return 0;
        end
        pics[r][f].set(x, y, 256 * high + low);
      end
      env.put_picture(pics[r][f]);
    end
    $fclose(fd);
  end
  return frames;
endfunction

// Clip ladder of t_ladder at 10 bits. The first frame step has Level C on the two
// small rungs and Level C+ on the others, the second Level C throughout and the third
// Level C+ throughout.
task t_depth_ladder();
  int widths[4];
  int heights[4];
  wme_picture pics[4][];
  wme_desc jobs[$];
  wme_desc d;
  bit [31:0] prev_field[4];
  int frames;
  int blocks;
  longint unsigned start;
  longint unsigned busy;
  longint unsigned stripe;
  depth_start();
  frames = depth_load_clips(widths, heights, pics);
  if (frames < 2) begin
    env.check(0, "10-bit clips missing");
    return;
  end
  env.clear_counters();
  start  = vif.cycle;
  blocks = 0;
  for (int f = 1; f < frames; f++) begin
    jobs.delete();
    for (int rung = 0; rung < 4; rung++) begin
      d = new();
      d.depth10 = 1;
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
      case (f % 3)
        1: d.level_cplus = rung >= 2;
        2: d.level_cplus = 0;
        default: d.level_cplus = 1;
      endcase
      d.pred_enable = 8'h01;
      d.cur_a = pics[rung][f].base;
      d.ref_pic[0] = pics[rung][f-1].base;
      d.record[0] = env.new_field(d.blocks_x(), d.blocks_y());
      d.cookie = 32'(f * 16 + rung);
      if (rung > 0) chain(d, jobs[rung-1], -1);
      if (f > 1) begin
        d.pred_enable[7] = 1'b1;
        d.temporal[0] = prev_field[rung];
        d.temporal_prod[0] = ProducerNone;
        d.dist_cur[0] = 1;
        d.dist_src[0] = 1;
      end
      jobs.push_back(d);
      blocks += d.blocks_x() * d.blocks_y();
    end
    for (int rung = 0; rung < 4; rung++) prev_field[rung] = jobs[rung].record[0];
    depth_run($sformatf("ladder frame %0d", f), jobs);
  end
  env.read_counter(RegBusyCyc, busy);
  env.read_counter(RegStripeCyc, stripe);
  $display("depth ladder: %0d blocks in %0d cycles, array busy %0d of %0d stripe cycles", blocks,
           vif.cycle - start, busy, stripe);
  env.check_counters();
endtask

// Pair jobs: shared, crossed, own and independent windows at both stripe heights,
// then the GOP-8 pair jobs of the performance tests at a reduced size
task t_depth_pair();
  wme_desc jobs[$];
  wme_desc d;
  wme_picture gop[9];
  depth_start();
  for (int variant = 0; variant < 4; variant++) begin
    d = depth_job(96, 64, 3 - variant, variant - 1, variant == 0 || variant == 3 ? 1 : 2);
    depth_add_b(d, 1 - variant, 2, d.refs_a);
    case (variant)
      0: begin
        d.ref_pic[2] = d.ref_pic[0];
        d.pairing = 1;
        d.level_cplus = 1;
      end
      1: begin
        d.ref_pic[2] = d.ref_pic[1];
        d.ref_pic[3] = d.ref_pic[0];
        d.pairing = 1;
      end
      2: begin
        d.ref_pic[2] = d.ref_pic[0];
        d.ref_pic[3] = d.ref_pic[1];
        d.level_cplus = 1;
      end
      default: d.pairing = 1;
    endcase
    d.frac_enable = variant != 2;
    d.range_x = 24;
    add_temporal(d, 10 - 6 * variant, 4 * variant - 6);
    jobs.push_back(d);
  end
  depth_run("pairs", jobs);

  for (int k = 0; k < 9; k++) gop[k] = depth_scene_picture(96, 64, 2 * k, k);
  jobs.delete();
  for (int kind = 0; kind < 4; kind++) jobs.push_back(perf_job(kind, gop, kind % 2, 1, 1, 2, 1));
  depth_run("GOP pairs", jobs);
  env.check_counters();
endtask

// Merged windows at +-96: one and two references, and a merged pair on two windows
task t_depth_merged();
  wme_desc jobs[$];
  wme_desc d;
  depth_start();
  d = depth_job(160, 48, 40, 3, 1);
  d.merged = 1;
  d.level_cplus = 1;
  d.range_x = 96;
  d.refine_x = 12;
  add_temporal(d, 160, 12);
  jobs.push_back(d);
  d = depth_job(128, 48, -60, 2, 2);
  d.merged = 1;
  d.range_x = 96;
  d.range_y = 24;
  d.refine_x = 8;
  d.refine_y = 8;
  d.frac_enable = 1;
  d.pred_enable = 8'h81;
  add_temporal(d, -240, 8);
  jobs.push_back(d);
  d = depth_job(128, 64, 20, 1, 2);
  depth_add_b(d, 22, -1, 2);
  d.ref_pic[2] = d.ref_pic[0];
  d.ref_pic[3] = d.ref_pic[1];
  d.merged = 1;
  d.pairing = 1;
  d.level_cplus = 1;
  d.range_x = 96;
  d.refine_x = 6;
  d.frac_enable = 1;
  add_temporal(d, 80, 4);
  jobs.push_back(d);
  depth_run("merged", jobs);
  env.check_counters();
endtask

// Filter output at an even quarter position before its clip, in the replicated
// picture, computed here from the filter rules and the testbench's own picture

function int depth_pel(wme_picture p, longint x, longint y);
  return p.get(int'(clamp(x, 0, p.width - 1)), int'(clamp(y, 0, p.height - 1)));
endfunction

function bit depth_tap_used(int length, int k);
  return k >= -(length / 2 - 1) && k <= length / 2;
endfunction

function longint depth_round(longint v, int s);
  if (s == 0) return v;
  return (v + (longint'(1) << (s - 1))) >>> s;
endfunction

function longint depth_hraw(wme_picture p, int taps[8], int length, longint x, longint y);
  longint sum;
  sum = 0;
  for (int k = -3; k <= 4; k++)
  if (depth_tap_used(length, k)) sum += longint'(taps[k+3]) * depth_pel(p, x + k, y);
  return sum;
endfunction

function longint depth_unclipped(wme_picture p, int taps[8], int shift, int length, longint a,
                                 longint b);
  longint x;
  longint y;
  longint sum;
  x = a >>> 2;
  y = b >>> 2;
  if (a[1] == 1'b1 && b[1] == 1'b0) return depth_round(depth_hraw(p, taps, length, x, y), shift);
  sum = 0;
  if (a[1] == 1'b0) begin
    for (int k = -3; k <= 4; k++)
    if (depth_tap_used(length, k)) sum += longint'(taps[k+3]) * depth_pel(p, x, y + k);
    return depth_round(sum, shift);
  end
  for (int m = -3; m <= 4; m++)
  if (depth_tap_used(length, m)) sum += longint'(taps[m+3]) * depth_hraw(p, taps, length, x, y + m);
  return depth_round(sum, 2 * shift);
endfunction

// Half samples below zero and above the largest sample among those that the samples
// at quarter vector (qx, qy) of every pixel take
function void depth_count_clips(wme_picture p, int taps[8], int shift, int length, int qx, int qy,
                                output int low, output int high);
  longint a[2];
  longint b[2];
  longint raw;
  longint top;
  int uses;
  bit seen[longint];
  low = 0;
  high = 0;
  top = p.depth10 ? 1023 : 255;
  for (int y = 0; y < p.height; y++)
  for (int x = 0; x < p.width; x++) begin
    a[0] = 4 * x + qx;
    b[0] = 4 * y + qy;
    uses = 1;
    if (a[0][0] == 1'b1 || b[0][0] == 1'b1) begin
      uses = 2;
      a[1] = a[0] + (a[0][0] ? 1 : 0);
      b[1] = b[0] + (b[0][0] ? 1 : 0);
      a[0] = a[0] - (a[0][0] ? 1 : 0);
      b[0] = b[0] - (b[0][0] ? 1 : 0);
    end
    for (int k = 0; k < uses; k++) begin
      if (a[k][1] == 1'b0 && b[k][1] == 1'b0) continue;
      if (seen.exists((a[k] << 24) + b[k])) continue;
      seen[(a[k]<<24)+b[k]] = 1;
      raw = depth_unclipped(p, taps, shift, length, a[k], b[k]);
      if (raw < 0) low++;
      if (raw > top) high++;
    end
  end
endfunction

// Every half sample of a picture under a filter, in x, y and diagonally
function void depth_picture_clips(wme_picture p, int taps[8], int shift, int length,
                                  output int low, output int high);
  int l;
  int h;
  low  = 0;
  high = 0;
  for (int phase = 0; phase < 3; phase++) begin
    depth_count_clips(p, taps, shift, length, phase == 1 ? 0 : 2, phase == 0 ? 0 : 2, l, h);
    low  += l;
    high += h;
  end
endfunction

// Filter clips at both limits

localparam int DepthClipKinds = 6;

int depth_clip_phase;
int depth_clip_jobs;
int depth_clip_fractional;
int depth_clip_low;
int depth_clip_high;

function int depth_clip_content(int kind, int x, int y);
  case (kind)
    0: return DepthWhite;
    1: return (((x / 8) + (y / 8)) % 2) * DepthWhite;
    2: return (x % 2) * DepthWhite;
    3: return (y % 2) * DepthWhite;
    4: return ((x + y) % 2) * DepthWhite;
    default: return ((x % 12) < 3 || (y % 12) < 3) ? 0 : DepthWhite;
  endcase
endfunction

// The current picture is the reference sampled at quarter vector (qx, qy) by the
// model's plane under the filter just set, so the best candidate lies at that vector
// and takes the clipped samples there
function wme_desc depth_clip_job(int kind, int qx, int qy, output wme_picture ref_pic);
  wme_desc d;
  wme_picture cur;
  wme_plane plane;
  d = new();
  d.depth10 = 1;
  d.width = 32;
  d.height = 32;
  d.stride = 2;
  d.refs_a = 1;
  d.range_x = 16;
  d.range_y = 8;
  d.refine_x = 4;
  d.refine_y = 4;
  d.lambda = 23;
  d.pred_enable = 8'h03;
  d.frac_enable = 1;
  ref_pic = env.new_picture10(d.width, d.height);
  for (int y = 0; y < d.height; y++)
  for (int x = 0; x < d.width; x++) ref_pic.set(x, y, depth_clip_content(kind, x, y));
  env.put_picture(ref_pic);
  plane = new();
  plane.load(env.model.mem, ref_pic.base, ref_pic.stride, ref_pic.width, ref_pic.height, 1);
  plane.taps = env.model.taps;
  plane.shift = env.model.filter_shift;
  plane.length = env.model.filter_length;
  cur = env.new_picture10(d.width, d.height);
  for (int y = 0; y < d.height; y++)
  for (int x = 0; x < d.width; x++) cur.set(x, y, plane.sample(4 * x + qx, 4 * y + qy));
  env.put_picture(cur);
  d.cur_a = cur.base;
  d.ref_pic[0] = ref_pic.base;
  d.record[0] = env.new_field(d.blocks_x(), d.blocks_y());
  d.cookie = $urandom();
  return d;
endfunction

// One job per content kind of the mask, each on the next fractional phase. Bit 0 of
// wanted asks for a clip at zero and bit 1 for one at 1023 among the samples the
// current picture was made of.
task depth_clip_case(string name, int taps[8], int shift, int length, int mask, int wanted);
  int phases[10][2] = '{
      '{2, 0},
      '{0, 2},
      '{2, 2},
      '{1, 0},
      '{0, 3},
      '{3, 1},
      '{1, 2},
      '{2, 3},
      '{3, 3},
      '{1, 1}
  };
  wme_desc jobs[$];
  wme_picture ref_pic;
  wme_job_result r;
  int qx[$];
  int qy[$];
  int first;
  int phase;
  int low;
  int high;
  int case_low;
  int case_high;
  bit [15:0] vx;
  bit [15:0] vy;
  bit fractional;
  string kinds;
  env.wait_status_clear(StBusy);
  env.set_filter(taps, shift, length);
  kinds = "";
  case_low = 0;
  case_high = 0;
  // The first job of a case takes a horizontal or vertical half phase, because a
  // diagonal sample of taps of one sign never goes below zero
  for (int kind = 0; kind < DepthClipKinds; kind++) begin
    if (mask[kind] == 1'b0) continue;
    phase = qx.size() == 0 ? depth_clip_phase % 2 : depth_clip_phase;
    qx.push_back(4 * (int'($urandom_range(2)) - 1) + phases[phase][0]);
    qy.push_back(4 * (int'($urandom_range(2)) - 1) + phases[phase][1]);
    depth_clip_phase = (depth_clip_phase + 3) % 10;
    jobs.push_back(depth_clip_job(kind, qx[$], qy[$], ref_pic));
    depth_count_clips(ref_pic, taps, shift, length, qx[$], qy[$], low, high);
    case_low  += low;
    case_high += high;
    kinds = {kinds, $sformatf(" [kind %0d at (%0d,%0d): %0d low, %0d high]", kind, qx[$], qy[$], low,
                              high)};
  end
  first = env.desc_prod;
  depth_run(name, jobs);
  $display("depth clip: %s shift %0d length %0d:%s", name, shift, length, kinds);
  if (wanted[0]) env.check(case_low > 0, {name, ": no sample clipped at zero"});
  if (wanted[1]) env.check(case_high > 0, {name, ": no sample clipped at 1023"});
  depth_clip_low  += case_low;
  depth_clip_high += case_high;

  // Fractional bests in the model
  foreach (jobs[j]) begin
    r = env.model.results[env.model.ring(first+j)];
    fractional = 0;
    foreach (r.search[0].rec[b])
    for (int p = 0; p < 9; p++) begin
      vx = r.search[0].rec[b][32*p+:16];
      vy = r.search[0].rec[b][32*p+16+:16];
      if (vx[1:0] != 2'b00 || vy[1:0] != 2'b00) fractional = 1;
    end
    depth_clip_jobs++;
    if (fractional) depth_clip_fractional++;
  end
endtask

task t_depth_filter_clip();
  depth_start();
  depth_clip_phase = int'($urandom_range(9));

  // Taps of 127 on white: shift 10 stays below 1023 (1015), shift 9 and below clip
  depth_clip_case("taps all 127", TapsMax, 10, 8, 'b100001, 0);
  depth_clip_case("taps all 127", TapsMax, 9, 8, 'b100011, 2);
  depth_clip_case("taps all 127", TapsMax, 0, 8, 'b000011, 2);
  depth_clip_case("taps all 127", TapsMax, 15, 8, 'b000001, 0);
  depth_clip_case("taps all -128", TapsMin, 9, 8, 'b000011, 1);

  // Alternating and sharpening taps on black and white edges
  depth_clip_case("taps 127 -128", TapsAlternate, 8, 8, 'b011100, 3);
  depth_clip_case("taps -128 127", TapsAlternateLow, 8, 8, 'b011100, 3);
  depth_clip_case("sharpening", TapsSharp, 7, 8, 'b100010, 3);
  depth_clip_case("HEVC eight-tap", TapsHevc, 6, 8, 'b100010, 3);
  depth_clip_case("H.264 six-tap", TapsH264, 5, 6, 'b100110, 3);

  env.check(depth_clip_low > 0 && depth_clip_high > 0, $sformatf(
            "filter clip: %0d samples clipped at zero and %0d at 1023", depth_clip_low,
            depth_clip_high));
  env.check(2 * depth_clip_fractional >= depth_clip_jobs, $sformatf(
            "filter clip: only %0d of %0d jobs have a fractional best in the model",
            depth_clip_fractional, depth_clip_jobs));
  $display("depth clip: %0d jobs, %0d with a fractional best, %0d clips at zero, %0d at 1023",
           depth_clip_jobs, depth_clip_fractional, depth_clip_low, depth_clip_high);
  use_taps(0);
endtask

// Bi-prediction rounding on flat pictures, where the bi cost is known without the
// model: 256 |cur - ((ref0 + ref1 + 1) >> 1)| with lambda zero. Every pair of
// references has an odd sum, so a truncating average is off by one per pixel.
task t_depth_bipred();
  int flats[5][3] = '{
      '{600, 511, 700},
      '{1023, 1023, 1022},
      '{0, 0, 1},
      '{513, 258, 769},
      '{1022, 1023, 1020}
  };
  wme_desc jobs[$];
  wme_desc d;
  wme_picture p;
  wme_job_result r;
  bit [511:0] rec;
  int expected;
  depth_start();
  use_taps(0);
  for (int k = 0; k < 5; k++) begin
    d = depth_job(48, 32, 0, 0, 2);
    p = env.new_picture10(48, 32);
    env.fill_flat(p, flats[k][0]);
    d.cur_a = p.base;
    for (int s = 0; s < 2; s++) begin
      p = env.new_picture10(48, 32);
      env.fill_flat(p, flats[k][1+s]);
      d.ref_pic[s] = p.base;
    end
    d.lambda = 0;
    d.frac_enable = k % 2;
    jobs.push_back(d);
  end
  depth_run("flat bi-prediction", jobs);
  for (int k = 0; k < 5; k++) begin
    r = depth_result(5 - k);
    expected = 256 * int'(abs64(flats[k][0] - ((flats[k][1] + flats[k][2] + 1) >> 1)));
    foreach (r.search[1].rec[b]) begin
      rec = env.mem.read512(r.record_addr(1, b));
      env.check(rec[488] == 1'b1 && int'(rec[468+:20]) == expected, $sformatf(
                "flat bi-prediction %0d block %0d: bi cost %0d valid %0d, expected %0d", k, b,
                rec[468+:20], rec[488], expected));
    end
    env.check(r.bi_sum[0] == longint'(expected) * r.bw * r.bh, $sformatf(
              "flat bi-prediction %0d: model bi sum %0d, expected %0d", k, r.bi_sum[0],
              expected * r.bw * r.bh));
  end

  // Scene references one step apart, on both pictures of a pair
  jobs.delete();
  for (int k = 0; k < 2; k++) begin
    d = depth_job(64, 48, 2 - k, 1, 2);
    depth_add_b(d, -1, k, 2);
    for (int s = 0; s < 4; s++) begin
      if (s % 2 == 0) continue;
      p = env.new_picture10(64, 48);
      for (int y = 0; y < 48; y++)
      for (int x = 0; x < 64; x++) p.set(x, y, int'(min2(scene.value10(x, y) + 1, DepthWhite)));
      env.put_picture(p);
      d.ref_pic[s] = p.base;
    end
    d.frac_enable = k;
    d.level_cplus = k;
    add_temporal(d, 4 - 8 * k, 2);
    jobs.push_back(d);
  end
  depth_run("scene bi-prediction", jobs);
endtask

// Flat pictures whose low bits are not zero: every candidate of the whole range has
// the same cost, pixels times |cur - ref| plus a vector cost that a constant table
// makes the same for every vector
task t_depth_flat();
  int values[4][2] = '{'{513, 513}, '{513, 770}, '{1023, 1}, '{2, 1021}};
  bit [7:0] table_values[64];
  wme_desc d;
  wme_picture p;
  wme_job_result r;
  bit [511:0] rec;
  int diff;
  int entry;
  longint mv;
  longint expected;
  depth_start();
  use_taps(0);
  for (int round = 0; round < 4; round++) begin
    entry = (round % 2) * 7;
    for (int i = 0; i < 64; i++) table_values[i] = 8'(entry);
    env.set_cost_table(table_values);
    d = depth_job(48, 32, 0, 0, 2);
    p = env.new_picture10(48, 32);
    env.fill_flat(p, values[round][0]);
    d.cur_a = p.base;
    if (values[round][1] != values[round][0]) begin
      p = env.new_picture10(48, 32);
      env.fill_flat(p, values[round][1]);
    end
    d.ref_pic[0] = p.base;
    d.ref_pic[1] = p.base;
    d.range_x = 48;
    d.range_y = 24;
    d.refine_x = 48;
    d.refine_y = 24;
    d.lambda = 300;
    d.frac_enable = round >= 1;
    d.level_cplus = round == 3;
    add_temporal(d, -37, 23);
    depth_run_one($sformatf("flat round %0d", round), d);

    // Costs of the records written, against our own sums
    r = depth_result(1);
    diff = int'(abs64(values[round][0] - values[round][1]));
    mv = (2 * longint'(d.lambda) * entry + 8) >> 4;
    for (int s = 0; s < 2; s++)
    foreach (r.search[s].rec[b]) begin
      rec = env.mem.read512(r.record_addr(s, b));
      for (int part = 0; part < 9; part++) begin
        expected = longint'(PartWidth[part] * PartHeight[part]) * diff + mv;
        env.check(longint'(rec[288+20*part+:20]) == expected, $sformatf(
                  "flat round %0d search %0d block %0d partition %0d: cost %0d, expected %0d",
                  round, s, b, part, rec[288+20*part+:20], expected));
      end
      if (s == 1)
        env.check(longint'(rec[468+:20]) == 256 * diff + 2 * mv, $sformatf(
                  "flat round %0d block %0d: bi cost %0d, expected %0d", round, b, rec[468+:20],
                  256 * diff + 2 * mv));
    end
  end
endtask

// Traffic of a job from the traffic rules, with window centres from the spec's own
// formulas. Counts are per 64-byte tile address.

// Primary predictor of a block: temporal when enabled, else zero. Spatial sources are
// not used by the jobs counted here.
function void depth_primary(wme_desc d, int s, int bx, int by, output longint px,
                            output longint py);
  bit [31:0] word;
  longint f;
  px = 0;
  py = 0;
  if (!d.pred_enable[7]) return;
  word = env.mem.read32((maddr_t'(d.temporal[s]) << 6) + maddr_t'(64 * (by * d.blocks_x() + bx)));
  f = longint'(d.dist_cur[s]) * (d.dist_src[s] < 0 ? -1 : 1) * Recip[abs64(d.dist_src[s])];
  px = sat16((longint'(sext16(word[15:0])) * f + 8192) >>> 14);
  py = sat16((longint'(sext16(word[31:16])) * f + 8192) >>> 14);
endfunction

function void depth_centres(wme_desc d, int r0, int nrows, output longint cx[4],
                            output longint cy[4], output int partner[4]);
  longint sx;
  longint sy;
  longint px;
  longint py;
  longint recip;
  longint ax;
  longint ay;
  longint shared_x;
  longint shared_y;
  int bw;
  int h;
  int y0;
  bw = d.blocks_x();
  h = 16 * nrows;
  y0 = 16 * r0;
  recip = (longint'(1) << 24) / (bw * nrows);
  for (int s = 0; s < 4; s++) begin
    partner[s] = -1;
    cx[s] = 0;
    cy[s] = 0;
    if (!d.present(s)) continue;
    sx = 0;
    sy = 0;
    for (int by = r0; by < r0 + nrows; by++)
    for (int bx = 0; bx < bw; bx++) begin
      depth_primary(d, s, bx, by, px, py);
      sx += px;
      sy += py;
    end
    ax = (sx * recip) >>> 24;
    ay = (sy * recip) >>> 24;
    cx[s] = clamp(16 * ((ax + 32) >>> 6), 16 * ceil_div(-d.range_x - 15, 16),
                  16 * floor_div(d.width - 1 - 16 * (bw - 1) + d.range_x, 16));
    cy[s] = clamp(4 * ((ay + 8) >>> 4), 4 * ceil_div(-(y0 + h + d.range_y - 1), 4),
                  4 * floor_div(d.height - 1 - y0 + d.range_y, 4));
  end

  // Each search of B takes the first untaken search of A on its reference
  if (!(d.pair && d.pairing)) return;
  for (int b = 2; b < 4; b++) begin
    if (!d.present(b)) continue;
    for (int a = 0; a < 2; a++) begin
      if (partner[b] >= 0 || !d.present(a) || partner[a] >= 0 || d.ref_pic[a] != d.ref_pic[b])
        continue;
      partner[a] = b;
      partner[b] = a;
      shared_x = 16 * floor_div(cx[a] + cx[b], 32);
      shared_y = 4 * floor_div(cy[a] + cy[b], 8);
      cx[a] = shared_x;
      cx[b] = shared_x;
      cy[a] = shared_y;
      cy[b] = shared_y;
    end
  end
endfunction

int depth_expected[maddr_t];

function void depth_add_tile(bit [31:0] plane, int stride, int col, int row);
  maddr_t addr;
  addr = (maddr_t'(plane) << 6) + maddr_t'(row * stride * 64 + col * 64);
  if (depth_expected.exists(addr)) depth_expected[addr]++;
  else depth_expected[addr] = 1;
endfunction

// Windows whose rows start inside an LSB tile row, and windows that reach the partly
// used last LSB tile row, seen by depth_expected_reads
int depth_inner_starts;
int depth_bottom_partial;

function void depth_expected_reads(wme_desc d, wme_job_result r);
  longint cx[4];
  longint cy[4];
  int partner[4];
  int bw;
  int bh;
  int rows;
  int nrows;
  int h;
  int y0;
  int col_lo;
  int col_hi;
  int row_lo;
  int row_hi;
  int msb_rows;
  int lsb_rows;
  bit [31:0] pictures[2];
  depth_expected.delete();
  bw = d.blocks_x();
  bh = d.blocks_y();
  msb_rows = (d.height + 3) / 4;
  lsb_rows = (d.height + 15) / 16;
  rows = d.level_cplus ? 2 : 1;
  for (int r0 = 0; r0 < bh; r0 += rows) begin
    nrows = int'(min2(rows, bh - r0));
    h = 16 * nrows;
    y0 = 16 * r0;
    depth_centres(d, r0, nrows, cx, cy, partner);
    for (int s = 0; s < 4; s++) begin
      if (!d.present(s)) continue;
      env.check(cx[s] == r.search[s].cx[r0] && cy[s] == r.search[s].cy[r0], $sformatf(
                "job %0d stripe %0d search %0d: centre (%0d,%0d) here, (%0d,%0d) in the model",
                r.index, r0, s, cx[s], cy[s], r.search[s].cx[r0], r.search[s].cy[r0]));
      if (s >= 2 && partner[s] >= 0) continue;
      col_lo = int'(max2(cx[s] / 16 - ceil_div(d.range_x, 16), 0));
      col_hi = int'(min2(bw - 1 + cx[s] / 16 + ceil_div(d.range_x, 16), bw - 1));
      row_lo = int'(max2(floor_div(y0 + cy[s] - d.range_y, 4), 0));
      row_hi = int'(min2(floor_div(y0 + h + cy[s] + d.range_y - 1, 4), msb_rows - 1));
      for (int row = row_lo; row <= row_hi; row++)
      for (int col = col_lo; col <= col_hi; col++)
      depth_add_tile(d.ref_pic[s], d.stride, col, row);
      if (!d.depth10) continue;
      row_lo = int'(max2(floor_div(y0 + cy[s] - d.range_y, 16), 0));
      row_hi = int'(min2(floor_div(y0 + h + cy[s] + d.range_y - 1, 16), lsb_rows - 1));
      if (y0 + cy[s] - d.range_y > 0 && (y0 + cy[s] - d.range_y) % 16 != 0) depth_inner_starts++;
      if (d.height % 16 != 0 && row_hi == lsb_rows - 1) depth_bottom_partial++;
      for (int row = row_lo; row <= row_hi; row++)
      for (int col = col_lo; col <= col_hi; col++)
      depth_add_tile(lsb_plane(d.ref_pic[s], d.stride, d.height), d.stride, col, row);
    end
  end

  // Four MSB tiles and one LSB tile per current block and picture
  pictures[0] = d.cur_a;
  pictures[1] = d.cur_b;
  for (int pic = 0; pic < (d.pair ? 2 : 1); pic++)
  for (int by = 0; by < bh; by++)
  for (int bx = 0; bx < bw; bx++) begin
    for (int k = 0; k < 4; k++)
    depth_add_tile(pictures[pic], d.stride, bx, int'(min2(4 * by + k, msb_rows - 1)));
    if (d.depth10)
      depth_add_tile(lsb_plane(pictures[pic], d.stride, d.height), d.stride, bx, by);
  end
endfunction

// Runs one job alone and compares the reads of every tile of its pictures at the
// port with the rules. The pictures are allocated as 10-bit pictures even for an
// 8-bit job, so an LSB read of an 8-bit job lands in a picture range too.
task depth_count_job(string what, wme_desc d);
  maddr_t lo[$];
  maddr_t hi[$];
  bit [31:0] pictures[$];
  wme_job_result r;
  longint unsigned msb_bytes;
  longint unsigned lsb_bytes;
  int seen;
  int bad;
  bit in_picture;
  bit lsb;
  depth_reads.delete();
  depth_counting = 1;
  depth_run_one(what, d);
  depth_counting = 0;
  r = depth_result(1);
  depth_expected_reads(d, r);

  pictures.push_back(d.cur_a);
  if (d.pair) pictures.push_back(d.cur_b);
  for (int s = 0; s < 4; s++) if (d.present(s)) pictures.push_back(d.ref_pic[s]);
  foreach (pictures[i]) begin
    lo.push_back(maddr_t'(pictures[i]) << 6);
    hi.push_back((maddr_t'(pictures[i]) << 6) + maddr_t'(
                 ((d.height + 3) / 4 + (d.height + 15) / 16) * d.stride * 64) - 1);
  end

  bad = 0;
  msb_bytes = 0;
  lsb_bytes = 0;
  foreach (depth_reads[addr]) begin
    in_picture = 0;
    lsb = 0;
    foreach (lo[i])
    if (addr >= lo[i] && addr <= hi[i]) begin
      in_picture = 1;
      lsb = addr >= maddr_t'(lsb_plane(pictures[i], d.stride, d.height)) << 6;
    end
    if (!in_picture) continue;
    seen = depth_reads[addr];
    if (lsb) lsb_bytes += 64 * seen;
    else msb_bytes += 64 * seen;
    if (!depth_expected.exists(addr)) begin
      if (bad++ < 4)
        env.check(0, $sformatf("%s: %s tile at %h read %0d times, never by the rules", what,
                               lsb ? "LSB" : "MSB", addr, seen));
    end else if (seen != depth_expected[addr]) begin
      if (bad++ < 4)
        env.check(0, $sformatf("%s: %s tile at %h read %0d times, the rules give %0d", what,
                               lsb ? "LSB" : "MSB", addr, seen, depth_expected[addr]));
    end
  end
  foreach (depth_expected[addr])
  if (!depth_reads.exists(addr) && bad++ < 4)
    env.check(0, $sformatf("%s: tile at %h never read, the rules give %0d", what, addr,
                           depth_expected[addr]));
  env.check(bad == 0, $sformatf("%s: %0d tiles read other than by the rules", what, bad));
  $display("depth tiles: %s: %0d MSB and %0d LSB picture bytes, model reference bytes %0d", what,
           msb_bytes, lsb_bytes, r.ref_bytes);
endtask

// Widths and heights off the 16-pixel grid, padded strides, and windows whose rows
// start between LSB tile rows. Centres are multiples of four and every range_y is
// odd, so y0 + cy - Ry is never a multiple of 16.
task t_depth_sizes();
  int shapes[7][6] = '{
      '{37, 23, 0, 5, 0, 0},
      '{50, 41, 1, 7, 8, 1},
      '{83, 70, 0, 7, -12, 0},
      '{16, 31, 2, 3, 20, 1},
      '{45, 45, 0, 11, 6, 1},
      '{100, 20, 0, 13, 9, 0},
      '{70, 99, 1, 9, -5, 1}
  };
  wme_desc d;
  depth_start();
  depth_inner_starts = 0;
  depth_bottom_partial = 0;
  env.clear_counters();
  for (int i = 0; i < 7; i++) begin
    d = depth_job(shapes[i][0], shapes[i][1], i - 3, 2 - i,
                  1 + i % 2, (shapes[i][0] + 15) / 16 + shapes[i][2]);
    d.range_y = shapes[i][3];
    d.refine_y = int'(min2(4, d.range_y));
    d.level_cplus = shapes[i][5];
    d.frac_enable = i % 3 != 1;
    add_temporal(d, 4 * (i - 2), 4 * shapes[i][4]);
    depth_count_job($sformatf("size %0dx%0d", d.width, d.height), d);
  end
  env.check(depth_inner_starts > 0, "no window started inside an LSB tile row");
  env.check(depth_bottom_partial > 0, "no window reached a partly used bottom LSB tile row");
  $display("depth sizes: %0d windows start inside an LSB tile row, %0d reach a partial bottom row",
           depth_inner_starts, depth_bottom_partial);
  env.check_counters();
endtask

// Reads per MSB and LSB tile at the port: Level C against Level C+, shared windows of
// a pair against independent ones on the same reference, merged windows, and an
// 8-bit job on the MSB plane of 10-bit pictures, which must read no LSB tile
task t_depth_tile_reads();
  wme_desc d;
  wme_job_result r;
  longint unsigned bytes[4];
  depth_start();
  env.clear_counters();
  for (int cplus = 0; cplus < 2; cplus++) begin
    d = depth_job(80, 56, 2, -1, 1);
    d.range_y = 7;
    d.level_cplus = cplus;
    d.frac_enable = 1;
    add_temporal(d, 8, 24);
    depth_count_job(cplus ? "P Level C+" : "P Level C", d);
    r = depth_result(1);
    bytes[cplus] = r.ref_bytes;
  end
  for (int pairing = 0; pairing < 2; pairing++) begin
    d = depth_job(96, 48, 3, 1, 1);
    depth_add_b(d, -2, 1, 1);
    d.ref_pic[2] = d.ref_pic[0];
    d.pairing = pairing;
    d.level_cplus = 1;
    add_temporal(d, -6, 10);
    depth_count_job(pairing ? "pair shared" : "pair independent", d);
    r = depth_result(1);
    bytes[2+pairing] = r.ref_bytes;
  end
  d = depth_job(64, 40, 1, 2, 2);
  depth_add_b(d, 2, -1, 2);
  d.ref_pic[2] = d.ref_pic[1];
  d.ref_pic[3] = d.ref_pic[0];
  d.pairing = 1;
  add_temporal(d, 12, -4);
  depth_count_job("pair crossed", d);
  d = depth_job(128, 48, 30, 2, 1);
  d.merged = 1;
  d.level_cplus = 1;
  d.range_x = 64;
  d.range_y = 5;
  add_temporal(d, 120, 8);
  depth_count_job("merged", d);

  // The 8-bit job names the bases of 10-bit pictures
  d = depth_job(64, 48, 1, 1, 1);
  d.depth10 = 0;
  add_temporal(d, 4, 4);
  depth_count_job("8-bit on 10-bit pictures", d);

  $display("depth tiles: Level C+ reads %0d reference bytes against %0d for Level C", bytes[1],
           bytes[0]);
  $display("depth tiles: pairing reads %0d reference bytes against %0d independent", bytes[3],
           bytes[2]);
  env.check_counters();
endtask

// Area costs above 2^21 on white against black. Every vector has the SAD of the
// partition's pixels times 1023, and a constant table gives every vector the vector
// cost (2 lambda t + 8) >> 4, so the cost of area partition p is known here.
task t_depth_agg_area();
  int cases[4][3] = '{'{1023, 0, 0}, '{0, 1023, 0}, '{1023, 0, 255}, '{0, 1023, 128}};
  bit [7:0] table_values[64];
  wme_desc d;
  wme_picture cur;
  wme_picture ref_pic;
  wme_job_result r;
  bit [511:0] area;
  longint expected;
  longint seen;
  longint mv;
  int high_bits_seen[4];
  depth_start();
  foreach (high_bits_seen[i]) high_bits_seen[i] = 0;
  for (int k = 0; k < 4; k++) begin
    for (int i = 0; i < 64; i++) table_values[i] = 8'(cases[k][2]);
    env.set_cost_table(table_values);
    d = depth_job(k < 2 ? 64 : 128, k < 2 ? 64 : 80, 0, 0, 1);
    cur = env.new_picture10(d.width, d.height);
    env.fill_flat(cur, cases[k][0]);
    ref_pic = env.new_picture10(d.width, d.height);
    env.fill_flat(ref_pic, cases[k][1]);
    d.cur_a = cur.base;
    d.ref_pic[0] = ref_pic.base;
    d.lambda = cases[k][2] == 0 ? 0 : 4095;
    d.frac_enable = k % 2;
    add_temporal(d, 800, -40);
    agg_on(d);
    depth_run_one($sformatf("area case %0d", k), d);

    r = depth_result(1);
    mv = (2 * longint'(d.lambda) * cases[k][2] + 8) >> 4;
    for (int a = 0; a < r.aw * r.ah; a++) begin
      area = env.mem.read512(r.area_addr(0, a));
      for (int p = 0; p < 9; p++) begin
        if (!area[477+p]) continue;
        expected = longint'(AreaCols[p] * AreaRows[p]) * 256 * 1023 + mv;
        seen = longint'({area[486+2*p+:2], area[288+21*p+:21]});
        env.check(seen == expected, $sformatf(
                  "area case %0d area %0d partition %0d: cost %0d, expected %0d", k, a, p, seen,
                  expected));
        high_bits_seen[expected[22:21]]++;
      end
      if (4 * (a % r.aw) + 3 < r.bw && 4 * (a / r.aw) + 3 < r.bh)
        env.check(area[477], $sformatf("area case %0d area %0d: 64x64 not valid", k, a));
    end
  end
  $display("depth area: valid partitions with cost bits 22:21 of 0, 1 and 2: %0d, %0d, %0d",
           high_bits_seen[0], high_bits_seen[1], high_bits_seen[2]);
  env.check(high_bits_seen[1] > 0 && high_bits_seen[2] > 0, $sformatf(
            "area costs with bits 22:21 of 1 in %0d and of 2 in %0d partitions", high_bits_seen[1],
            high_bits_seen[2]));
endtask

// Depth changes between jobs in both orders, queued behind one doorbell with
// fractional search on, so the next job fills while the previous one runs its last
// stripe. Bars of black and white at the right edge make the sharpening filter clip
// at zero and at the largest sample at both depths.
function wme_picture depth_bar_picture(bit depth10, int w, int h, int dx, int dy);
  wme_picture p;
  int top;
  p = depth10 ? env.new_picture10(w, h) : env.new_picture(w, h);
  top = depth10 ? 1023 : 255;
  for (int y = 0; y < h; y++)
  for (int x = 0; x < w; x++) begin
    if (x + dx >= w - 24) p.set(x, y, ((x + dx) / 4) % 2 == 0 ? 0 : top);
    else if (depth10) p.set(x, y, scene.value10(x + dx, y + dy));
    else p.set(x, y, scene.value(x + dx, y + dy));
  end
  env.put_picture(p);
  return p;
endfunction

function wme_desc depth_mixed_job(bit depth10, int refs, bit pair, bit cplus, int pan,
                                  ref wme_picture refs_made[$]);
  wme_desc d;
  wme_picture p;
  d = new();
  d.depth10 = depth10;
  d.width = 96;
  d.height = 64;
  d.stride = 6;
  d.refs_a = refs;
  d.pair = pair;
  d.refs_b = pair ? refs : 0;
  d.pairing = pair;
  d.level_cplus = cplus;
  d.frac_enable = 1;
  d.range_x = 16;
  d.range_y = 8;
  d.refine_x = 4;
  d.refine_y = 4;
  d.lambda = 16;
  d.pred_enable = 8'h03;
  d.cur_a = depth_bar_picture(depth10, 96, 64, pan, 1).base;
  if (pair) d.cur_b = depth_bar_picture(depth10, 96, 64, -pan, 2).base;
  for (int s = 0; s < 4; s++) begin
    if (!d.present(s)) continue;
    if (s >= 2) begin
      d.ref_pic[s] = d.ref_pic[s-2];
    end else begin
      p = depth_bar_picture(depth10, 96, 64, 0, 0);
      refs_made.push_back(p);
      d.ref_pic[s] = p.base;
    end
    d.record[s] = env.new_field(d.blocks_x(), d.blocks_y());
  end
  d.cookie = $urandom();
  return d;
endfunction

task t_depth_mixed();
  bit depths[6] = '{0, 1, 1, 0, 1, 0};
  int refs[6] = '{2, 1, 2, 1, 2, 1};
  bit pairs[6] = '{0, 0, 1, 1, 0, 0};
  bit cplus[6] = '{1, 1, 0, 1, 0, 1};
  wme_desc jobs[$];
  wme_picture refs_made[$];
  longint unsigned since;
  longint unsigned first_read[6];
  longint unsigned last_record[6];
  maddr_t base;
  maddr_t lo;
  maddr_t hi;
  int low;
  int high;
  int clips[2][2];
  depth_start();
  env.slave.read_latency = 300;
  env.slave.aw_ready_pct = 60;
  env.slave.w_ready_pct = 60;
  env.set_filter(TapsSharp, 7, 8);
  for (int k = 0; k < 6; k++)
    jobs.push_back(depth_mixed_job(depths[k], refs[k], pairs[k], cplus[k], k + 1, refs_made));

  // Clips of the references at their own depth
  for (int depth = 0; depth < 2; depth++) begin
    clips[depth][0] = 0;
    clips[depth][1] = 0;
  end
  foreach (refs_made[i]) begin
    depth_picture_clips(refs_made[i], TapsSharp, 7, 8, low, high);
    clips[refs_made[i].depth10][0] += low;
    clips[refs_made[i].depth10][1] += high;
  end
  for (int depth = 0; depth < 2; depth++) begin
    $display("depth mixed: %0d-bit references: %0d half samples clip at zero, %0d at the top",
             8 + 2 * depth, clips[depth][0], clips[depth][1]);
    env.check(clips[depth][0] > 0 && clips[depth][1] > 0, $sformatf(
              "%0d-bit references do not clip at both limits", 8 + 2 * depth));
  end

  depth_ar_cycle.delete();
  depth_ar_addr.delete();
  depth_logging = 1;
  since = vif.cycle;
  env.clear_counters();
  depth_run("mixed depths", jobs);
  depth_logging = 0;
  env.check_counters();

  // Each next job's first reference read against the previous job's last record
  foreach (jobs[k]) begin
    first_read[k]  = 0;
    last_record[k] = 0;
    for (int s = 0; s < 4; s++) begin
      if (!jobs[k].present(s)) continue;
      lo = maddr_t'(jobs[k].ref_pic[s]) << 6;
      hi = lo + maddr_t'(jobs[k].depth10 ? 16 * 6 * 64 + 4 * 6 * 64 : 16 * 6 * 64) - 1;
      foreach (depth_ar_addr[i])
      if (depth_ar_addr[i] >= lo && depth_ar_addr[i] <= hi &&
          (first_read[k] == 0 || depth_ar_cycle[i] < first_read[k]))
        first_read[k] = depth_ar_cycle[i];
      base = maddr_t'(jobs[k].record[s]) << 6;
      foreach (perf_aw_addr[i])
      if (perf_aw_cycle[i] >= since && perf_aw_addr[i] >= base &&
          perf_aw_addr[i] < base + maddr_t'(64 * 24) && perf_aw_cycle[i] > last_record[k])
        last_record[k] = perf_aw_cycle[i];
    end
  end
  for (int k = 1; k < 6; k++) begin
    $display("depth mixed: job %0d (%0d-bit) first reference read at %0d, job %0d (%0d-bit) last record at %0d",
             k, 8 + 2 * depths[k], first_read[k], k - 1, 8 + 2 * depths[k-1], last_record[k-1]);
    env.check(first_read[k] != 0 && first_read[k] < last_record[k-1], $sformatf(
              "depth mixed: job %0d did not fill before the last record of job %0d", k, k - 1));
  end
  use_taps(0);
endtask

// Abort while LSB bursts are outstanding, then the aborted jobs again and a normal
// 10-bit job behind them
task t_depth_abort();
  wme_desc jobs[$];
  wme_desc d;
  maddr_t lsb_lo[$];
  maddr_t lsb_hi[$];
  bit [31:0] value;
  bit [31:0] cons;
  wme_job_result result;
  bit seen;
  int first;
  int done;
  int ok_start;
  longint unsigned start;
  depth_start();
  env.sb.ignore_unknown = 1;
  first = env.desc_prod;
  ok_start = env.sb.completions_ok;
  for (int k = 0; k < 4; k++) begin
    d = depth_job(96, 64, k, -k, 1 + k % 2);
    d.frac_enable = k % 2;
    d.level_cplus = k >= 2;
    jobs.push_back(d);
    for (int s = 0; s < 2; s++) begin
      if (!d.present(s)) continue;
      lsb_lo.push_back(maddr_t'(lsb_plane(d.ref_pic[s], d.stride, d.height)) << 6);
      lsb_hi.push_back(lsb_lo[$] + maddr_t'(4 * d.stride * 64) - 1);
    end
    lsb_lo.push_back(maddr_t'(lsb_plane(d.cur_a, d.stride, d.height)) << 6);
    lsb_hi.push_back(lsb_lo[$] + maddr_t'(4 * d.stride * 64) - 1);
  end
  env.submit(jobs);

  // Several reads outstanding, one of them an LSB burst
  seen = 0;
  start = vif.cycle;
  while (!seen && vif.cycle - start < 200000) begin
    @(posedge vif.clk);
    if (env.slave.reads.size() < 4) continue;
    foreach (env.slave.reads[i])
    foreach (lsb_lo[j])
    if (env.slave.reads[i].addr >= lsb_lo[j] && env.slave.reads[i].addr <= lsb_hi[j]) seen = 1;
  end
  env.check(seen, "no LSB burst outstanding before the first completion");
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
  $display("depth abort: %0d of 4 jobs completed before the abort", done);

  env.sb.flush();
  env.sb.ignore_unknown = 0;
  env.model.run(int'(cons), 4 - done);
  env.sb.expect_jobs(int'(cons), 4 - done);
  env.enable();
  d = depth_job(80, 48, 2, 1, 2);
  d.frac_enable = 1;
  add_temporal(d, 10, -6);
  env.submit_one(d);
  env.wait_completions(ok_start + 5, DepthBatchLimit);
  result = depth_result(1);
  env.check(result.reason == 0, "model rejects the job after the abort");
endtask

// Read error on one LSB burst only: a reference tile, a current tile and the partly
// used last LSB tile row of a reference. The job completes with read error and the
// job behind it, of either depth, is unaffected.
task t_depth_lsb_error();
  wme_desc jobs[$];
  wme_desc bad;
  wme_desc next;
  wme_range r;
  wme_job_result result;
  bit [31:0] picture;
  int col;
  int row;
  depth_start();
  for (int side = 0; side < 3; side++) begin
    bad = depth_job(64, side == 2 ? 72 : 64, 1 - side, 1, 1);
    bad.frac_enable = 1;
    bad.level_cplus = side == 2;
    add_temporal(bad, 6, -4);
    picture = side == 1 ? bad.cur_a : bad.ref_pic[0];
    col = side == 1 ? 2 : 1;
    row = side == 2 ? 4 : (side == 1 ? 0 : 1);
    r = new();
    r.resp = side == 0 ? RespSlvErr : RespDecErr;
    r.lo = (maddr_t'(lsb_plane(picture, bad.stride, bad.height)) << 6) +
        maddr_t'((row * bad.stride + col) * 64);
    r.hi = r.lo + 63;
    env.check(r.lo >= maddr_t'(lsb_plane(picture, bad.stride, bad.height)) << 6 &&
                  r.hi < (maddr_t'(picture) << 6) + maddr_t'(
                  ((bad.height + 3) / 4 + (bad.height + 15) / 16) * bad.stride * 64),
              "error range outside the LSB plane");
    env.slave.read_errors.push_back(r);
    env.model.injected[env.desc_prod] = StatusReadError;
    if (side == 1) begin
      next = p_job(64, 48, 2, -1, 1);
      next.frac_enable = 1;
    end else begin
      next = depth_job(64, 48, -1, 2, 2);
      next.frac_enable = 1;
    end
    jobs.delete();
    jobs.push_back(bad);
    jobs.push_back(next);
    depth_run($sformatf("LSB read error %0d", side), jobs);
    result = depth_result(2);
    env.check((result.status & StatusReadError) != 0, "model does not mark the read error");
    result = depth_result(1);
    env.check((result.status & StatusErrors) == 0, "model marks the job behind");
    env.slave.read_errors.delete();
  end
endtask

// The 10-bit twin of one_block, small enough for the gate-level runs
task t_depth_one_block();
  wme_desc d;
  env.bring_up();
  for (int kind = 0; kind < 3; kind++) begin
    use_taps(kind);
    d = depth_job(16, 16, 2 - kind, kind, 1);
    d.frac_enable = 1;
    run_one(d);
  end
  d = depth_job(16, 16, 1, 1, 2);
  run_one(d);
endtask

task run_depth(string name, output bit found);
  found = 1;
  case (name)
    "depth_one_block": t_depth_one_block();
    "depth_ladder": t_depth_ladder();
    "depth_pair": t_depth_pair();
    "depth_merged": t_depth_merged();
    "depth_filter_clip": t_depth_filter_clip();
    "depth_bipred": t_depth_bipred();
    "depth_flat": t_depth_flat();
    "depth_sizes": t_depth_sizes();
    "depth_tile_reads": t_depth_tile_reads();
    "depth_agg_area": t_depth_agg_area();
    "depth_mixed": t_depth_mixed();
    "depth_abort": t_depth_abort();
    "depth_lsb_error": t_depth_lsb_error();
    "perf_top10": t_perf(name, 320, 720, 0, 1, 1, 4, 100, 1);
    "perf_top_c10": t_perf(name, 320, 720, 0, 0, 1, 4, 100, 1);
    "perf_top_nopair10": t_perf(name, 320, 720, 0, 1, 0, 4, 100, 1);
    "perf_small10": t_perf(name, 128, 188, 1, 1, 1, 4, 100, 1);
    "perf_occupancy10": t_perf(name, 320, 720, 0, 1, 1, 4, 50, 1);
    default: found = 0;
  endcase
endtask
