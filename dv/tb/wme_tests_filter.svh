// Filter corners: saturating taps, shifts 0 to 15, every length, saturating pictures

localparam int FilterLimit = 400000;
localparam int FilterWidth = 32;
localparam int FilterHeight = 32;
localparam int FilterKinds = 6;

localparam int TapsMax[8] = '{127, 127, 127, 127, 127, 127, 127, 127};
localparam int TapsMin[8] = '{-128, -128, -128, -128, -128, -128, -128, -128};
localparam int TapsAlternate[8] = '{127, -128, 127, -128, 127, -128, 127, -128};
localparam int TapsAlternateLow[8] = '{-128, 127, -128, 127, -128, 127, -128, 127};

int filter_kind;
int filter_phase;
int filter_jobs;
int filter_fractional;
bit filter_stuck;

// Reference content
function int filter_pattern(int kind, int x, int y);
  case (kind)
    0: return 255;
    1: return 0;
    2: return ((x + y) % 2) * 255;
    3: return (x % 2) * 255;
    4: return (y % 2) * 255;
    default: return int'($urandom_range(255));
  endcase
endfunction

function string filter_kind_name(int kind);
  case (kind)
    0: return "all 255";
    1: return "all 0";
    2: return "checkerboard";
    3: return "vertical stripes";
    4: return "horizontal stripes";
    default: return "random";
  endcase
endfunction

// The current picture is the reference sampled at the quarter-pel vector (qx, qy) under
// the filter just set, so that the fractional candidate there has a SAD of zero and the
// reported cost depends on every filtered sample the block computes near it.
function void filter_match(wme_picture cur, wme_picture ref_pic, int qx, int qy);
  wme_plane plane;
  plane = new();
  plane.load(env.model.mem, ref_pic.base, ref_pic.stride, ref_pic.width, ref_pic.height);
  plane.taps   = env.model.taps;
  plane.shift  = env.model.filter_shift;
  plane.length = env.model.filter_length;
  for (int y = 0; y < cur.height; y++)
  for (int x = 0; x < cur.width; x++)
  cur.pix[y*cur.width+x] = byte'(plane.sample(4 * x + qx, 4 * y + qy));
  env.put_picture(cur);
endfunction

function wme_desc filter_job(int kind, int qx, int qy);
  wme_desc d;
  wme_picture cur;
  wme_picture ref_pic;
  d = new();
  d.width = FilterWidth;
  d.height = FilterHeight;
  d.stride = (FilterWidth + 15) / 16;
  d.refs_a = 1;
  d.range_x = 16;
  d.range_y = 8;
  d.refine_x = 4;
  d.refine_y = 4;
  d.lambda = 23;
  d.pred_enable = 8'h03;
  d.group = 0;
  d.frac_enable = 1;

  ref_pic = env.new_picture(d.width, d.height);
  for (int y = 0; y < d.height; y++)
  for (int x = 0; x < d.width; x++) ref_pic.pix[y*d.width+x] = byte'(filter_pattern(kind, x, y));
  env.put_picture(ref_pic);
  cur = env.new_picture(d.width, d.height);
  filter_match(cur, ref_pic, qx, qy);

  d.cur_a = cur.base;
  d.ref_pic[0] = ref_pic.base;
  d.record[0] = env.new_field(d.blocks_x(), d.blocks_y());
  d.cookie = $urandom();
  return d;
endfunction

// Filter registers, written while idle and read back against our own packing
task filter_set(int taps[8], int shift, int length);
  bit [31:0] word;
  env.wait_status_clear(StBusy);
  env.set_filter(taps, shift, length);
  for (int i = 0; i < 4; i++) word[8*i+:8] = 8'(taps[i]);
  read_expect(RegFilterTaps0, word, "filter taps 0 to 3");
  for (int i = 0; i < 4; i++) word[8*i+:8] = 8'(taps[4+i]);
  read_expect(RegFilterTaps1, word, "filter taps 4 to 7");
  read_expect(RegFilterCtrl, 32'(16 * length + shift), "filter shift and length");
endtask

// Bit k of a kind mask selects content kind k
function int filter_kinds(int first, int count);
  int mask;
  mask = 0;
  for (int j = 0; j < count; j++) mask |= 1 << ((first + j) % FilterKinds);
  return mask;
endfunction

// One job per content kind in the mask under one filter, each on the next quarter phase
task filter_case(string name, int taps[8], int shift, int length, int mask);
  wme_desc jobs[$];
  wme_job_result r;
  string kinds;
  int first;
  int target;
  int qx;
  int qy;
  bit [15:0] vx;
  bit [15:0] vy;
  bit fractional;
  if (filter_stuck) return;
  filter_set(taps, shift, length);

  kinds = "";
  for (int kind = 0; kind < FilterKinds; kind++) begin
    if (mask[kind] == 1'b0) continue;
    qx = 4 * (int'($urandom_range(2)) - 1) + filter_phase % 4;
    qy = 4 * (int'($urandom_range(2)) - 1) + (filter_phase / 4) % 4;
    jobs.push_back(filter_job(kind, qx, qy));
    kinds = {kinds, $sformatf(" [%s at (%0d,%0d)]", filter_kind_name(kind), qx, qy)};
    filter_phase = (filter_phase + 5) % 16;
  end

  first  = env.desc_prod;
  target = env.sb.completions_ok + jobs.size();
  env.submit(jobs);
  env.wait_completions(target, FilterLimit);
  if (env.sb.completions_ok < target) begin
    filter_stuck = 1;
    $display("filter: stuck in %s shift %0d length %0d", name, shift, length);
    return;
  end

  // Model outcome of each job
  for (int j = 0; j < jobs.size(); j++) begin
    r = env.model.results[env.model.ring(first+j)];
    env.check(
        r.reason == 0 && r.records_defined, $sformatf(
        "filter job %0d: model gives reason %0d, the test expects a valid job", r.index, r.reason));
    fractional = 0;
    foreach (r.search[0].rec[b])
    for (int p = 0; p < 9; p++) begin
      vx = r.search[0].rec[b][32*p+:16];
      vy = r.search[0].rec[b][32*p+16+:16];
      if (vx[1:0] != 2'b00 || vy[1:0] != 2'b00) fractional = 1;
    end
    filter_jobs++;
    if (fractional) filter_fractional++;
  end
  $display("filter: %s shift %0d length %0d:%s", name, shift, length, kinds);
endtask

task t_filter_extreme();
  int shifts[3] = '{9, 11, 13};
  int taps[8];
  int every;
  int flat;
  int striped;
  every = (1 << FilterKinds) - 1;
  // All 255, checkerboard and random
  flat = 'b100101;
  // Checkerboard and both stripes
  striped = 'b011100;
  filter_kind = int'($urandom_range(FilterKinds - 1));
  filter_phase = int'($urandom_range(15));
  env.bring_up();

  // Saturating taps at the shift limits on every content
  for (int s = 0; s <= 15; s += 15) begin
    filter_case("taps all 127", TapsMax, s, 8, every);
    filter_case("taps all -128", TapsMin, s, 8, every);
    filter_case("taps 127 -128", TapsAlternate, s, 8, every);
    filter_case("taps -128 127", TapsAlternateLow, s, 8, every);
  end

  // Shifts that bring the largest sums into 0 to 255, on the content that makes them
  foreach (shifts[i]) begin
    filter_case("taps all 127", TapsMax, shifts[i], 8, flat);
    filter_case("taps all -128", TapsMin, shifts[i], 8, flat);
    filter_case("taps 127 -128", TapsAlternate, shifts[i], 8, striped);
    filter_case("taps -128 127", TapsAlternateLow, shifts[i], 8, striped);
  end

  // Usual filters at the shift limits
  for (int s = 0; s <= 15; s += 15) begin
    filter_case("H.264 six-tap", TapsH264, s, 6, filter_kinds(filter_kind + s / 5, 3));
    filter_case("HEVC eight-tap", TapsHevc, s, 8, filter_kinds(filter_kind + s / 5 + 1, 3));
    filter_case("bilinear", TapsBilinear, s, 2, filter_kinds(filter_kind + s / 5 + 2, 3));
  end

  // Every length the field holds
  for (int n = 0; n < 16; n++) begin
    if (n % 2 != 0) taps = TapsAlternate;
    else taps = TapsMax;
    filter_case(n % 2 != 0 ? "taps 127 -128" : "taps all 127", taps, (7 * n + 3) % 16, n,
                filter_kinds(filter_kind + n, 2));
  end

  env.check(!filter_stuck, "filter: the block stopped completing");
  env.check(2 * filter_fractional >= filter_jobs, $sformatf(
            "filter: only %0d of %0d jobs have a fractional best in the model",
            filter_fractional,
            filter_jobs
            ));
  $display("filter: %0d jobs, %0d with a fractional best", filter_jobs, filter_fractional);
endtask

task run_filter(string name, output bit found);
  found = 1;
  case (name)
    "filter_extreme": t_filter_extreme();
    default: found = 0;
  endcase
endtask
