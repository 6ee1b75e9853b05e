// Chroma term in the cost

localparam longint unsigned ChromaBatchLimit = 400000;
localparam longint unsigned ChromaMaxCycles = 1500000;

// Picture kinds of the job builders
localparam int ChromaNone = 0;
localparam int ChromaScene = 1;
localparam int ChromaPoison = 2;

// Pictures with chroma planes by base, for the read checks
wme_picture chroma_pics[bit [31:0]];

task chroma_start();
  env.bring_up();
  env.slave.log_on = 1;
  env.max_cycles   = ChromaMaxCycles;
endtask

// Job builders

function wme_picture chroma_picture(int w, int h, int dx, int dy, int stride, bit depth10,
                                    int kind);
  wme_picture p;
  if (kind == ChromaNone) begin
    p = depth10 ? env.new_picture10(w, h, stride) : env.new_picture(w, h, stride);
    env.fill_scene(p, scene, dx, dy);
    return p;
  end
  p = env.new_chroma_picture(w, h, stride, depth10);
  env.fill_scene(p, scene, dx, dy);
  if (kind == ChromaScene) env.fill_chroma_scene(p, scene, dx, dy);
  else env.put_chroma(p, 0);
  chroma_pics[p.base] = p;
  return p;
endfunction

// p_job with fractional search on, a chroma weight and pictures of the given kind
function wme_desc chroma_job(int w, int h, int pan_x, int pan_y, int refs, bit depth10, int wc,
                             int kind = ChromaScene);
  wme_desc d;
  wme_picture cur;
  wme_picture ref_pic;
  d = new();
  d.depth10 = depth10;
  d.width = w;
  d.height = h;
  d.stride = (w + 15) / 16;
  d.refs_a = refs;
  d.range_x = 16;
  d.range_y = 8;
  d.refine_x = 4;
  d.refine_y = 4;
  d.lambda = 23;
  d.pred_enable = 8'h03;
  d.frac_enable = 1;
  d.chroma_weight = wc;
  cur = chroma_picture(w, h, pan_x, pan_y, d.stride, depth10, kind);
  d.cur_a = cur.base;
  for (int s = 0; s < refs; s++) begin
    ref_pic = chroma_picture(w, h, 0, 0, d.stride, depth10, kind);
    d.ref_pic[s] = ref_pic.base;
    d.record[s] = env.new_field(d.blocks_x(), d.blocks_y());
  end
  d.cookie = $urandom();
  return d;
endfunction

function void chroma_add_b(wme_desc d, int pan_x, int pan_y, int refs, int kind = ChromaScene);
  wme_picture cur;
  wme_picture ref_pic;
  d.pair = 1;
  d.refs_b = refs;
  cur = chroma_picture(d.width, d.height, pan_x, pan_y, d.stride, d.depth10, kind);
  d.cur_b = cur.base;
  for (int s = 2; s < 2 + refs; s++) begin
    ref_pic = chroma_picture(d.width, d.height, 0, 0, d.stride, d.depth10, kind);
    d.ref_pic[s] = ref_pic.base;
    d.record[s] = env.new_field(d.blocks_x(), d.blocks_y());
  end
endfunction

// The same job on the same pictures into record fields of its own
function wme_desc chroma_twin(wme_desc d, int wc);
  wme_desc twin;
  bit [31:0] w[32];
  twin = new();
  d.pack(w);
  twin.unpack(w);
  twin.chroma_weight = wc;
  for (int s = 0; s < 4; s++)
  if (twin.present(s))
    twin.record[s] = env.new_field(
        twin.blocks_x() * twin.blocks_y() + (twin.aggregate ? twin.areas_x() * twin.areas_y() : 0),
        1
    );
  twin.cookie = $urandom();
  return twin;
endfunction

// Word 30 as the descriptor table gives it
function void chroma_check_packing(wme_desc d);
  bit [31:0] w[32];
  bit [31:0] expected;
  d.pack(w);
  expected = 32'(d.chroma_weight & 63) << 8;
  for (int s = 0; s < 4; s++) expected |= 32'(d.more_refs[s] & 3) << (2 * s);
  env.check(
      w[30] == expected, $sformatf(
      "descriptor word 30 for weight %0d: expected %h, packed %h", d.chroma_weight, expected, w[30]
      ));
endfunction

// Submits behind one doorbell and waits under the batch limit. A job with the term must
// read chroma in the model and a job without it none.
task chroma_run(string what, wme_desc jobs[$]);
  wme_job_result r;
  int first;
  int target;
  first  = env.desc_prod;
  target = env.sb.completions_ok + jobs.size();
  foreach (jobs[k]) chroma_check_packing(jobs[k]);
  env.submit(jobs);
  foreach (jobs[k]) begin
    r = env.model.results[env.model.ring(first+k)];
    if (r.reason != 0) continue;
    if (jobs[k].chroma_weight > 0)
      env.check(r.chroma_ref_bytes > 0 && r.chroma_cur_bytes > 0, $sformatf(
                "%s: model reads %0d and %0d chroma bytes for job %0d at weight %0d",
                what,
                r.chroma_ref_bytes,
                r.chroma_cur_bytes,
                r.index,
                jobs[k].chroma_weight
                ));
    else
      env.check(r.chroma_ref_bytes == 0 && r.chroma_cur_bytes == 0, $sformatf(
                "%s: model reads chroma for job %0d at weight zero", what, r.index));
  end
  env.wait_completions(target, ChromaBatchLimit);
endtask

task chroma_run_one(string what, wme_desc d);
  wme_desc jobs[$];
  jobs.push_back(d);
  chroma_run(what, jobs);
endtask

function wme_job_result chroma_result(int back);
  return env.model.results[env.model.ring(env.desc_prod-back)];
endfunction

// Read bursts into the chroma planes of a picture, from the read log
function int chroma_reads(bit [31:0] base);
  wme_picture p;
  if (!chroma_pics.exists(base)) return 0;
  p = chroma_pics[base];
  return env.reads_in(
      maddr_t'(p.chroma_base()) << 6, (maddr_t'(p.base) << 6) + maddr_t'(p.bytes()) - 1
  );
endfunction

// Luma bytes of a picture of the job
function int luma_bytes(wme_desc d);
  return ((d.height + 3) / 4 + (d.depth10 ? (d.height + 15) / 16 : 0)) * d.stride * 64;
endfunction

function void add_count(ref int counts[int], input int key, input int n);
  if (counts.exists(key)) counts[key] += n;
  else counts[key] = n;
endfunction

function bit in_chroma(bit [31:0] base, maddr_t addr);
  wme_picture p;
  if (!chroma_pics.exists(base)) return 0;
  p = chroma_pics[base];
  return addr >= (maddr_t'(p.chroma_base()) << 6) &&
         addr < (maddr_t'(p.base) << 6) + maddr_t'(p.bytes());
endfunction

// Offsets from the base of the luma reads of a picture, in log order
function void luma_offsets(bit [31:0] base, int bytes, output maddr_t offsets[$]);
  maddr_t lo;
  lo = maddr_t'(base) << 6;
  offsets.delete();
  foreach (env.slave.read_log[i])
  if (env.slave.read_log[i].addr >= lo && env.slave.read_log[i].addr < lo + maddr_t'(bytes))
    offsets.push_back(env.slave.read_log[i].addr - lo);
  offsets.sort();
endfunction

// Tests

// Weight zero on pictures whose chroma planes hold only poison, against the same jobs
// on pictures without chroma planes: records, completion words, counters and the luma
// reads of every picture must agree, and no chroma byte may be read.
task t_chroma_zero();
  wme_desc twins[2];
  wme_job_result r[2];
  longint unsigned counts[2][2];
  bit [255:0] entries[2];
  maddr_t offsets[2][$];
  maddr_t picture_offsets[$];
  bit [31:0] pics[2][$];
  int bad;
  string what;
  chroma_start();
  for (int k = 0; k < 4; k++) begin
    what = $sformatf("%s %0d bits", k % 2 ? "B" : "P", k / 2 ? 10 : 8);
    for (int t = 0; t < 2; t++) begin
      twins[t] =
          chroma_job(48, 32, 3 - k, k - 1, 1 + k % 2, k / 2, 0, t == 0 ? ChromaPoison : ChromaNone);
      if (k % 2) chroma_add_b(twins[t], -2, 1, 1, t == 0 ? ChromaPoison : ChromaNone);
      twins[t].pred_enable = 8'h83;
      add_temporal(twins[t], 6 - 4 * k, 2 * k - 3);
      env.slave.read_log.delete();
      env.clear_counters();
      chroma_run_one(what, twins[t]);
      r[t] = chroma_result(1);
      entries[t] = env.sb.seen_entries[$];
      env.check_counters();
      env.read_counter(RegRdRef, counts[t][0]);
      env.read_counter(RegRdCur, counts[t][1]);
      pics[t].delete();
      pics[t].push_back(twins[t].cur_a);
      if (twins[t].pair) pics[t].push_back(twins[t].cur_b);
      for (int s = 0; s < 4; s++) if (twins[t].present(s)) pics[t].push_back(twins[t].ref_pic[s]);
      // Luma reads by picture and offset, before the log goes for the next run
      offsets[t].delete();
      for (int i = 0; i < pics[t].size(); i++) begin
        env.check(
            chroma_reads(pics[t][i]) == 0, $sformatf(
            "%s: %0d reads in the chroma planes of picture %0d", what, chroma_reads(pics[t][i]), i
            ));
        luma_offsets(pics[t][i], luma_bytes(twins[t]), picture_offsets);
        foreach (picture_offsets[j]) offsets[t].push_back((maddr_t'(i) << 32) | picture_offsets[j]);
      end
      env.check(r[t].reason == 0, $sformatf("%s: model gives reason %0d", what, r[t].reason));
    end

    // Twin against twin
    env.check(counts[0][0] == counts[1][0] && counts[0][1] == counts[1][1], $sformatf(
              "%s: RD_REF %0d and RD_CUR %0d with chroma planes, %0d and %0d without",
              what,
              counts[0][0],
              counts[0][1],
              counts[1][0],
              counts[1][1]
              ));
    env.check(entries[0][255:64] == entries[1][255:64], $sformatf(
              "%s: completion %h with chroma planes, %h without",
              what,
              entries[0][255:64],
              entries[1][255:64]
              ));
    env.check(offsets[0].size() > 0 && offsets[0] == offsets[1], $sformatf(
              "%s: %0d luma reads with chroma planes, %0d without, or at other offsets",
              what,
              offsets[0].size(),
              offsets[1].size()
              ));
    bad = 0;
    for (int s = 0; s < 4; s++) begin
      if (!twins[0].present(s)) continue;
      for (int b = 0; b < r[0].bw * r[0].bh; b++) begin
        if (r[0].search[s].rec[b] != r[1].search[s].rec[b]) bad++;
        if (env.mem.read512(r[0].record_addr(s, b)) != env.mem.read512(r[1].record_addr(s, b)))
          bad++;
      end
    end
    env.check(bad == 0, $sformatf(
              "%s: %0d records differ between the jobs with and without chroma planes", what, bad));
  end
endtask

// Chroma partition samples of each partition, per component
function int chroma_samples(int p);
  return p == 0 ? 64 : p < 5 ? 32 : 16;
endfunction

// White against black chroma and smooth chroma at weights 16 and 63. On flat chroma
// every candidate carries the same term, so the model's records must be those of the
// weight zero twin with the term added to every cost.
task t_chroma_weights();
  wme_desc d;
  wme_desc twin;
  wme_desc jobs[$];
  wme_job_result r;
  wme_job_result r0;
  bit [7:0] table_values[64];
  int white;
  int wc;
  int bad;
  longint term;
  chroma_start();
  for (int k = 0; k < 4; k++) begin
    wc = k % 2 ? 63 : 16;
    white = k / 2 ? 1023 : 255;
    jobs.delete();
    jobs.push_back(chroma_job(32, 32, 2 + k, 1 - k, 1, k / 2, wc));
    d = chroma_job(32, 32, 3 - k, k, 1, k / 2, wc);
    env.fill_chroma_flat(chroma_pics[d.cur_a], white, white);
    env.fill_chroma_flat(chroma_pics[d.ref_pic[0]], 0, 0);
    jobs.push_back(d);
    twin = chroma_twin(d, 0);
    jobs.push_back(twin);
    chroma_run($sformatf("weight %0d at %0d bits", wc, k / 2 ? 10 : 8), jobs);
    r   = chroma_result(2);
    r0  = chroma_result(1);
    bad = 0;
    for (int b = 0; b < r.bw * r.bh; b++)
    for (int p = 0; p < 9; p++) begin
      term = (longint'(wc) * 2 * chroma_samples(p) * white + 8) >>> 4;
      if (r.search[0].rec[b][32*p+:32] != r0.search[0].rec[b][32*p+:32] ||
          longint'(r.search[0].rec[b][288+20*p+:20]) !=
          longint'(r0.search[0].rec[b][288+20*p+:20]) + term ||
          r.search[0].rec[b][490] != 1'b1 || r0.search[0].rec[b][490] != 1'b0)
        bad++;
    end
    env.check(bad == 0, $sformatf(
              "weight %0d at %0d bits: %0d model partitions on flat chroma differ from the twin %s",
              wc,
              k / 2 ? 10 : 8,
              bad,
              "plus the term"
              ));
  end

  // Largest costs: white against black in luma and chroma, the dearest vectors
  for (int i = 0; i < 64; i++) table_values[i] = 8'hFF;
  env.set_cost_table(table_values);
  d = chroma_job(32, 32, 0, 0, 2, 1, 63);
  foreach (d.ref_pic[s]) begin
    if (s >= 2) continue;
    env.fill_flat(chroma_pics[d.ref_pic[s]], 0);
    env.fill_chroma_flat(chroma_pics[d.ref_pic[s]], 0, 0);
  end
  env.fill_flat(chroma_pics[d.cur_a], 1023);
  env.fill_chroma_flat(chroma_pics[d.cur_a], 1023, 1023);
  d.lambda   = 4095;
  d.range_x  = 48;
  d.refine_x = 4;
  add_temporal(d, 4 * 40, 4 * 7);
  chroma_run_one("largest costs", d);
  r = chroma_result(1);
  env.check(r.search[0].rec[0][288+:20] > 20'd600000, $sformatf(
            "largest costs: model's 16x16 cost %0d", r.search[0].rec[0][288+:20]));
endtask

// Independent filter of one chroma sample of a picture, edges replicated, no clip
function longint chroma_unclipped(wme_picture p, int c, int taps[ChromaPhases][ChromaTaps],
                                  int shift, int a, int b);
  longint sum;
  longint row;
  int u;
  int w;
  sum = 0;
  for (int m = -1; m <= 2; m++) begin
    row = 0;
    for (int k = -1; k <= 2; k++) begin
      u = (a >>> 3) + k;
      w = (b >>> 3) + m;
      u = u < 0 ? 0 : u >= p.chroma_width() ? p.chroma_width() - 1 : u;
      w = w < 0 ? 0 : w >= p.chroma_height() ? p.chroma_height() - 1 : w;
      row += longint'(taps[a&7][k+1]) * p.get_chroma(c, u, w);
    end
    sum += longint'(taps[b&7][m+1]) * row;
  end
  if (shift > 0) sum = (sum + (longint'(1) << (2 * shift - 1))) >>> (2 * shift);
  return sum;
endfunction

// Black and white bars in chroma, moved by the pan
function void chroma_bars(wme_picture p, int dx, int dy);
  int white;
  white = p.depth10 ? 1023 : 255;
  for (int c = 0; c < 2; c++)
  for (int w = 0; w < p.chroma_height(); w++)
  for (int u = 0; u < p.chroma_width(); u++)
  p.set_chroma(c, u, w, (((2 * u + dx) / 6 + (2 * w + dy) / 4 + c) % 2) ? white : 0);
  env.put_chroma(p);
endfunction

// Reset filter, then programmed four-tap filters that overshoot both clip limits on
// bars, including shift zero and the widest taps
task t_chroma_filter();
  int taps[ChromaPhases][ChromaTaps];
  int shift;
  int low;
  int high;
  longint value;
  wme_desc d;
  wme_picture ref_pic;
  bit [31:0] word;
  chroma_start();
  for (int kind = 0; kind < 4; kind++) begin
    case (kind)
      1: begin
        for (int p = 0; p < ChromaPhases; p++) taps[p] = '{-4, 12 - p, 4 + p, -4};
        shift = 3;
      end
      2: begin
        for (int p = 0; p < ChromaPhases; p++) taps[p] = '{-1, 2 - p % 2, 1 + p % 2, -1};
        shift = 0;
      end
      3: begin
        for (int p = 0; p < ChromaPhases; p++) taps[p] = '{-64, 127 - p, 65 + p, 0};
        shift = 7;
      end
      default: begin
        for (int p = 0; p < ChromaPhases; p++) taps[p] = '{0, 8 - p, p, 0};
        shift = 3;
      end
    endcase
    if (kind > 0) env.set_chroma_filter(taps, shift);
    for (int depth = 0; depth < (kind == 0 ? 1 : 2); depth++) begin
      d = chroma_job(32, 32, 1 + kind, depth - kind, 1, depth, 16 + 15 * kind);
      chroma_bars(chroma_pics[d.cur_a], 1 + kind, depth - kind);
      ref_pic = chroma_pics[d.ref_pic[0]];
      chroma_bars(ref_pic, 0, 0);
      // The programmed filters must leave the range on both sides over the picture
      if (kind > 0) begin
        low  = 0;
        high = 0;
        for (int b = 0; b < 8 * ref_pic.chroma_height(); b += 3)
        for (int a = 0; a < 8 * ref_pic.chroma_width(); a += 1) begin
          value = chroma_unclipped(ref_pic, a % 2, taps, shift, a, b);
          if (value < 0) low++;
          if (value > (depth ? 1023 : 255)) high++;
        end
        env.check(low > 0 && high > 0, $sformatf(
                  "filter %0d: %0d samples below and %0d above the clip range", kind, low, high));
      end
      chroma_run_one($sformatf("filter %0d at %0d bits", kind, depth ? 10 : 8), d);
    end
  end

  // Registers last, so that the jobs run whatever they read
  for (int p = 0; p < ChromaPhases; p++) begin
    word = {taps[p][3][7:0], taps[p][2][7:0], taps[p][1][7:0], taps[p][0][7:0]};
    read_expect(RegChromaTaps + 12'(4 * p), word, $sformatf("CHROMA_TAPS[%0d]", p));
  end
  read_expect(RegChromaCtrl, 32'(shift), "CHROMA_CTRL");
  env.reset();
  for (int p = 0; p < ChromaPhases; p++)
    read_expect(RegChromaTaps + 12'(4 * p), 32'(p << 16 | (8 - p) << 8), "CHROMA_TAPS after reset");
  read_expect(RegChromaCtrl, 32'h3, "CHROMA_CTRL after reset");
endtask

// Odd sizes, with integer bests on the edges of the window area
task t_chroma_edges();
  int sizes[4][2] = '{'{37, 23}, '{45, 45}, '{17, 31}, '{63, 21}};
  int pans[4][2] = '{'{8, 4}, '{-8, -4}, '{8, -4}, '{-8, 4}};
  wme_desc d;
  wme_job_result r;
  int edges;
  chroma_start();
  edges = 0;
  for (int k = 0; k < 4; k++) begin
    d = chroma_job(sizes[k][0], sizes[k][1], pans[k][0], pans[k][1], 1, k % 2, 24 + 8 * k);
    d.range_x = 8;
    d.range_y = 4;
    d.refine_x = 8;
    d.refine_y = 4;
    d.pred_enable = 8'h01;
    chroma_run_one($sformatf("%0dx%0d", sizes[k][0], sizes[k][1]), d);
    r = chroma_result(1);
    for (int b = 0; b < r.bw * r.bh; b++)
    if (abs64(
            sext16(r.search[0].rec[b][15:0])
        ) >= 30 || abs64(
            sext16(r.search[0].rec[b][31:16])
        ) >= 14)
      edges++;
  end
  env.check(edges > 0, "no 16x16 vector of the model near the edge of its range");
  env.check_counters();
endtask

// Odd Ry, Level C and C+
task t_chroma_odd_ry();
  wme_desc d;
  chroma_start();
  for (int k = 0; k < 3; k++) begin
    d = chroma_job(48, 48, 2 - k, 11 - 7 * k, 1, k == 2, 20 + 10 * k);
    d.range_y = 23;
    d.refine_y = 8;
    d.level_cplus = k > 0;
    d.pred_enable = 8'h81;
    add_temporal(d, 4 - 3 * k, 40 - 30 * k);
    chroma_run_one($sformatf("Ry 23, case %0d", k), d);
  end
  env.check_counters();
endtask

// Level C and C+, pairing on and off, merged windows of +-96
task t_chroma_modes();
  wme_desc jobs[$];
  wme_desc d;
  chroma_start();
  d = chroma_job(64, 32, 5, -2, 2, 0, 12);
  jobs.push_back(d);
  d = chroma_job(64, 32, -3, 2, 2, 0, 40);
  d.level_cplus = 1;
  jobs.push_back(d);
  for (int pairing = 0; pairing < 2; pairing++) begin
    d = chroma_job(64, 32, 2, 1, 1, pairing, 20);
    chroma_add_b(d, -4, 2, 1);
    d.ref_pic[2] = d.ref_pic[0];
    d.pairing = pairing;
    d.level_cplus = pairing;
    jobs.push_back(d);
  end
  d = chroma_job(80, 48, 20, 3, 2, 0, 33);
  d.level_cplus = 1;
  d.merged = 1;
  d.range_x = 96;
  d.refine_x = 8;
  add_temporal(d, 70, 10);
  jobs.push_back(d);
  chroma_run("modes", jobs);
  env.check_counters();
endtask

// GOP picture t with chroma, the scene moved by (t / 2, t / 4) in both
function void chroma_gop(int times[$]);
  foreach (times[i]) begin
    if (gop_pics.exists(times[i])) continue;
    gop_pics[times[i]] = chroma_picture(gop_width, gop_height, times[i] >>> 1, times[i] >>> 2, 0,
                                        gop_depth10, ChromaScene);
  end
endfunction

// Bi-prediction with chroma: two references, further references per list and a job
// of two passes
task t_chroma_bi();
  int lists[4][$];
  wme_desc d;
  refs_bring_up();
  env.max_cycles = ChromaMaxCycles;
  d = chroma_job(48, 32, 3, 1, 2, 0, 16);
  d.pred_enable = 8'h81;
  add_temporal(d, 12, 4);
  chroma_run_one("two references", d);
  d = chroma_job(32, 32, -2, 3, 2, 1, 48);
  chroma_add_b(d, 4, -1, 2);
  chroma_run_one("pair, two references each", d);

  new_gop(32, 32);
  chroma_gop('{4, 0, -8, 8, 16});
  lists[0] = '{0, -8, 8};
  lists[1] = '{8, 16};
  d = refs_job(4, -1, lists);
  d.frac_enable = 1;
  d.chroma_weight = 20;
  put_table(d, lists);
  chroma_check_packing(d);
  run_refs_one(d);

  chroma_gop('{-16, 24});
  lists[0] = '{0, -8, -16, 8};
  lists[1] = '{8, 16, 24, 0};
  d = refs_job(4, -1, lists);
  d.frac_enable = 1;
  d.chroma_weight = 36;
  put_table(d, lists);
  chroma_check_packing(d);
  run_refs_one(d);
  env.check(result_at(env.desc_prod - 1).passes.size() == 2, $sformatf(
            "model plans %0d passes for four references per list, expected 2",
            result_at(
                env.desc_prod - 1
            ).passes.size()
            ));
  env.check(result_at(env.desc_prod - 1).chroma_ref_bytes > 0,
            "model reads no chroma for the job of two passes");
endtask

// Aggregation: the area records are those of the job with weight zero
task t_chroma_agg();
  wme_desc jobs[$];
  wme_desc d;
  wme_job_result r;
  wme_job_result r0;
  int bad;
  chroma_start();
  for (int depth = 0; depth < 2; depth++) begin
    jobs.delete();
    d = chroma_job(64, 64, 3 - 5 * depth, 2, 2 - depth, depth, 24 + 30 * depth);
    d.level_cplus = 1;
    d.aggregate = 1;
    d.refine_x = 3;
    d.refine_y = 3;
    for (int s = 0; s < d.refs_a; s++)
    d.record[s] = env.new_field(d.blocks_x() * d.blocks_y() + 1, 1);
    jobs.push_back(d);
    jobs.push_back(chroma_twin(d, 0));
    chroma_run($sformatf("aggregation at %0d bits", depth ? 10 : 8), jobs);
    r   = chroma_result(2);
    r0  = chroma_result(1);
    bad = 0;
    for (int s = 0; s < d.refs_a; s++) begin
      env.check(
          r.search[s].area.size() == 1 && r0.search[s].area.size() == 1, $sformatf(
          "model gives %0d and %0d area records", r.search[s].area.size(), r0.search[s].area.size()
          ));
      foreach (r.search[s].area[a]) if (r.search[s].area[a] != r0.search[s].area[a]) bad++;
    end
    env.check(bad == 0, $sformatf("%0d model area records differ from those of weight zero", bad));
  end
endtask

// Chroma and luma jobs back to back, both orders, behind one doorbell
task t_chroma_mixed();
  wme_desc jobs[$];
  int weights[6] = '{20, 0, 0, 45, 0, 63};
  chroma_start();
  for (int k = 0; k < 6; k++)
    jobs.push_back(chroma_job(
                   32,
                   32,
                   k - 2,
                   2 - k,
                   1 + k % 2,
                   k / 3 == 1,
                   weights[k],
                   weights[k] == 0 ? ChromaNone : ChromaScene
                   ));
  chroma_run("mixed", jobs);
  env.check_counters();
endtask

// Records of a job on flat chroma against its twin of weight zero: the same vectors,
// and every cost and the bi cost raised by the term of its samples, which differ by
// diff per Cb and Cr pair
function int chroma_flat_mismatches(wme_job_result r, wme_job_result r0, int wc, int diff);
  int bad;
  longint term;
  bad = 0;
  for (int s = 0; s < 4; s++) begin
    if (!r.present(s)) continue;
    for (int b = 0; b < r.bw * r.bh; b++) begin
      for (int p = 0; p < 9; p++) begin
        term = (longint'(wc) * chroma_samples(p) * diff + 8) >>> 4;
        if (r.search[s].rec[b][32*p+:32] != r0.search[s].rec[b][32*p+:32] ||
            longint'(r.search[s].rec[b][288+20*p+:20]) !=
            longint'(r0.search[s].rec[b][288+20*p+:20]) + term)
          bad++;
      end
      term = (longint'(wc) * 64 * diff + 8) >>> 4;
      if (r.search[s].rec[b][488] != r0.search[s].rec[b][488] ||
          (r0.search[s].rec[b][488] && longint'(r.search[s].rec[b][468+:20]) !=
           longint'(r0.search[s].rec[b][468+:20]) + term))
        bad++;
    end
  end
  return bad;
endfunction

// Flat pictures with flat chroma: every candidate of the range costs the same
task t_chroma_flat();
  wme_desc d;
  wme_desc jobs[$];
  wme_picture p;
  bit [7:0] table_values[64];
  int bad;
  chroma_start();
  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < 64; i++) table_values[i] = 8'(round * 7);
    env.set_cost_table(table_values);
    d = chroma_job(48, 32, 0, 0, 2, round, 40, ChromaNone);
    p = env.new_chroma_picture(48, 32, 0, round);
    env.fill_flat(p, round ? 500 : 128);
    env.fill_chroma_flat(p, round ? 300 : 90, round ? 700 : 170);
    chroma_pics[p.base] = p;
    d.ref_pic[0] = p.base;
    d.ref_pic[1] = p.base;
    // Same luma, other chroma, so that every candidate carries the same nonzero term
    p = env.new_chroma_picture(48, 32, 0, round);
    env.fill_flat(p, round ? 500 : 128);
    env.fill_chroma_flat(p, round ? 340 : 130, round ? 640 : 110);
    chroma_pics[p.base] = p;
    d.cur_a = p.base;
    d.range_x = 48;
    d.range_y = 24;
    d.refine_x = 48;
    d.refine_y = 24;
    d.lambda = 300;
    add_temporal(d, -37, 23);
    jobs.delete();
    jobs.push_back(d);
    jobs.push_back(chroma_twin(d, 0));
    chroma_run($sformatf("flat, round %0d", round), jobs);
    bad = chroma_flat_mismatches(chroma_result(2), chroma_result(1), 40, 100);
    env.check(bad == 0, $sformatf(
              "flat, round %0d: %0d model records differ from the twin plus the term", round, bad));
  end
endtask

// Read errors on chroma bursts, then an abort while chroma is read
task t_chroma_errors();
  wme_desc jobs[$];
  wme_desc bad;
  wme_range r;
  bit [31:0] cons;
  bit [31:0] value;
  int first;
  int done_before;
  int target;
  int fill_start;
  longint unsigned limit;
  bit chroma_seen;
  chroma_start();
  for (int side = 0; side < 2; side++) begin
    jobs.delete();
    bad = chroma_job(48, 32, 1, 1, 1, side, 30);
    r = new();
    r.resp = side ? RespDecErr : RespSlvErr;
    r.lo = maddr_t'(chroma_pics[side?bad.cur_a : bad.ref_pic[0]].chroma_base()) << 6;
    r.lo += maddr_t'(64 * side);
    r.hi = r.lo + 63;
    env.slave.read_errors.push_back(r);
    env.model.injected[env.desc_prod] = StatusReadError;
    jobs.push_back(bad);
    jobs.push_back(chroma_job(48, 32, -1, 2, 1, side, 30));
    chroma_run(side ? "current chroma read error" : "reference chroma read error", jobs);
  end

  // Abort with four chroma jobs in flight, which then run again
  env.sb.ignore_unknown = 1;
  first = env.desc_prod;
  jobs.delete();
  for (int k = 0; k < 4; k++) jobs.push_back(chroma_job(64, 32, k, -k, 1, k % 2, 10 + 10 * k));
  env.submit(jobs);
  // Abort once chroma is being read. A block that never reads chroma fails the check
  // and is aborted at the same point anyway, so that the rest still runs.
  fill_start = env.slave.read_log.size();
  limit = vif.cycle + 20000;
  chroma_seen = 0;
  while (!chroma_seen && vif.cycle < limit) begin
    @(posedge vif.clk);
    for (int i = fill_start; i < env.slave.read_log.size(); i++)
    foreach (jobs[k])
    if (in_chroma(jobs[k].ref_pic[0], env.slave.read_log[i].addr)) chroma_seen = 1;
    fill_start = env.slave.read_log.size();
  end
  env.check(chroma_seen, "no chroma read of the four jobs within 20000 cycles of the doorbell");
  env.write_reg(RegCtrl, CtrlAbort | CtrlEnable);
  env.wait_status_clear(StAborting);
  read_irq(value);
  env.check(value[2] == 1'b1, "ABORT_DONE not set");
  env.check(env.slave.outstanding() == 0, "bursts outstanding after the abort");
  env.read_reg(RegDescCons, cons);
  done_before = int'(cons) - first;
  if (done_before < 0) done_before += env.desc_size;
  env.write_reg(RegIrqStatus, IrqAbortDone);
  env.sb.flush();
  env.sb.ignore_unknown = 0;
  target = env.sb.completions_ok + 4 - done_before + 1;
  env.model.run(int'(cons), 4 - done_before);
  env.sb.expect_jobs(int'(cons), 4 - done_before);
  env.enable();
  chroma_run_one("after the abort", chroma_job(32, 32, 1, 1, 1, 0, 25));
  env.wait_completions(target, ChromaBatchLimit);
endtask

// Reason 16 and its place after the other rules
task t_chroma_validation();
  int lists[4][$];
  wme_desc jobs[$];
  wme_desc d;
  int reasons[4] = '{16, 13, 0, 16};
  refs_bring_up();
  env.max_cycles = ChromaMaxCycles;
  d = chroma_job(32, 32, 1, 1, 1, 0, 5);
  d.frac_enable = 0;
  jobs.push_back(d);
  d = chroma_job(32, 32, 1, 1, 1, 1, 63);
  d.frac_enable = 0;
  d.aggregate = 1;
  jobs.push_back(d);
  jobs.push_back(chroma_job(32, 32, -1, 2, 1, 0, 1));
  new_gop(32, 32);
  chroma_gop('{4, 0, -8, 8});
  lists[0] = '{0, -8, 8};
  d = refs_job(4, -1, lists);
  d.chroma_weight = 1;
  put_table(d, lists);
  jobs.push_back(d);
  foreach (jobs[k]) chroma_check_packing(jobs[k]);
  run_refs(jobs);
  foreach (jobs[k])
    env.check(result_at(env.desc_prod - 4 + k).reason == reasons[k], $sformatf(
              "case %0d: model gives reason %0d, expected %0d",
              k,
              result_at(
                  env.desc_prod - 4 + k
              ).reason,
              reasons[k]
              ));
endtask

// Chroma tile reads of a picture by tile index from the chroma base, LSB plane after
function void chroma_tiles(wme_picture p, output int seen[int]);
  maddr_t lo;
  maddr_t hi;
  seen.delete();
  lo = maddr_t'(p.chroma_base()) << 6;
  hi = (maddr_t'(p.base) << 6) + maddr_t'(p.bytes());
  foreach (env.slave.read_log[i])
  if (env.slave.read_log[i].addr >= lo && env.slave.read_log[i].addr < hi)
    seen[int'((env.slave.read_log[i].addr-lo)/64)]++;
endfunction

// Reads of each chroma tile of a reference against windows per stripe, and of each
// current chroma tile against passes, worked out from the traffic rules. The zero
// predictor alone keeps every window centre at zero.
function void chroma_check_tiles(wme_desc d, string what, bit [31:0] ref_base, int windows,
                                 bit [31:0] cur_base, int passes, output int ref_total,
                                 output int cur_total);
  wme_picture p;
  int seen[int];
  int expected[int];
  int rows;
  int lsb_rows;
  int step;
  int y0;
  int h;
  int bad;
  int tile;
  int count;
  p = chroma_pics[ref_base];
  rows = (p.chroma_height() + 3) / 4;
  lsb_rows = (p.chroma_height() + 15) / 16;
  step = d.level_cplus ? 2 : 1;
  ref_total = 0;
  cur_total = 0;
  for (int r0 = 0; r0 < d.blocks_y(); r0 += step) begin
    y0 = 16 * r0;
    h  = 16 * (d.blocks_y() - r0 < step ? d.blocks_y() - r0 : step);
    for (
        int row = floor_div(y0 - d.range_y, 8); row <= floor_div(y0 + h + d.range_y - 1, 8); row++
    ) begin
      if (row < 0 || row >= rows) continue;
      for (int col = 0; col < p.stride; col++) add_count(expected, row * p.stride + col, windows);
    end
    if (!d.depth10) continue;
    for (
        int row = floor_div(y0 - d.range_y, 32); row <= floor_div(y0 + h + d.range_y - 1, 32); row++
    ) begin
      if (row < 0 || row >= lsb_rows) continue;
      for (int col = 0; col < p.stride; col++)
      add_count(expected, (rows + row) * p.stride + col, windows);
    end
  end
  chroma_tiles(p, seen);
  foreach (expected[t]) ref_total += expected[t];
  bad = 0;
  foreach (expected[t]) begin
    count = seen.exists(t) ? seen[t] : 0;
    if (count != expected[t]) begin
      if (bad == 0)
        env.check(0, $sformatf(
                  "%s: reference chroma tile %0d read %0d times, expected %0d",
                  what,
                  t,
                  count,
                  expected[t]
                  ));
      bad++;
    end
  end
  foreach (seen[t]) if (!expected.exists(t)) bad++;
  env.check(bad == 0, $sformatf(
            "%s: %0d reference chroma tiles read other than %0d a stripe", what, bad, windows));

  // Current picture: two chroma tiles a block, and at 10 bits the LSB tile of its
  // block pair, once per pass
  p = chroma_pics[cur_base];
  expected.delete();
  for (int by = 0; by < d.blocks_y(); by++)
  for (int bx = 0; bx < d.blocks_x(); bx++) begin
    for (int k = 0; k < 2; k++) begin
      tile = (2 * by + k < rows ? 2 * by + k : rows - 1) * p.stride + bx;
      add_count(expected, tile, passes);
    end
    // Blocks 2 j and 2 j + 1 of a column each read their common LSB tile
    if (d.depth10) add_count(expected, (rows + by / 2) * p.stride + bx, passes);
  end
  chroma_tiles(p, seen);
  foreach (expected[t]) cur_total += expected[t];
  bad = 0;
  foreach (expected[t]) if ((seen.exists(t) ? seen[t] : 0) != expected[t]) bad++;
  foreach (seen[t]) if (!expected.exists(t)) bad++;
  env.check(bad == 0, $sformatf(
            "%s: %0d current chroma tiles read other than %0d times", what, bad, passes));
endfunction

// Chroma tile reads per stripe: Level C+, pairing on and off, 8 and 10 bits
task t_chroma_traffic();
  wme_desc d;
  wme_job_result r;
  int ref_tiles;
  int cur_tiles;
  int more_tiles;
  chroma_start();
  for (int k = 0; k < 4; k++) begin
    d = chroma_job(64, 64, 2 - k, k - 1, 1, k == 1, 20);
    d.pred_enable = 8'h01;
    d.level_cplus = k < 3;
    if (k >= 2) begin
      chroma_add_b(d, 1, -2, 1);
      d.ref_pic[2] = d.ref_pic[0];
      d.pairing = k == 2;
    end
    env.slave.read_log.delete();
    chroma_run_one($sformatf("traffic %0d", k), d);
    r = chroma_result(1);
    chroma_check_tiles(d, $sformatf("traffic %0d", k), d.ref_pic[0], k == 3 ? 2 : 1, d.cur_a, 1,
                       ref_tiles, cur_tiles);
    if (k >= 2) begin
      chroma_check_tiles(d, $sformatf("traffic %0d, picture B", k), d.ref_pic[0], k == 3 ? 2 : 1,
                         d.cur_b, 1, ref_tiles, more_tiles);
      cur_tiles += more_tiles;
    end

    // The model's chroma bytes against the same rules
    env.check(r.chroma_ref_bytes == 64 * ref_tiles && r.chroma_cur_bytes == 64 * cur_tiles,
              $sformatf(
              "traffic %0d: model reads %0d and %0d chroma bytes, the rules %0d and %0d",
              k,
              r.chroma_ref_bytes,
              r.chroma_cur_bytes,
              64 * ref_tiles,
              64 * cur_tiles
              ));
  end
  env.check_counters();
endtask

task run_chroma(string name, output bit found);
  found = 1;
  case (name)
    "chroma_zero": t_chroma_zero();
    "chroma_weights": t_chroma_weights();
    "chroma_filter": t_chroma_filter();
    "chroma_edges": t_chroma_edges();
    "chroma_odd_ry": t_chroma_odd_ry();
    "chroma_modes": t_chroma_modes();
    "chroma_bi": t_chroma_bi();
    "chroma_agg": t_chroma_agg();
    "chroma_mixed": t_chroma_mixed();
    "chroma_flat": t_chroma_flat();
    "chroma_errors": t_chroma_errors();
    "chroma_validation": t_chroma_validation();
    "chroma_traffic": t_chroma_traffic();
    default: found = 0;
  endcase
endtask
