// Window fills across stripe and job boundaries

localparam int FillWriteReady = 50;

bit fill_watching;

// Bring-up with the port monitor, 300-cycle reads and random write backpressure
task fill_start(int desc_size = 16, int cmpl_size = 64);
  env.bring_up(desc_size, cmpl_size);
  stage_lo.delete();
  stage_hi.delete();
  stage_kinds.delete();
  stage_search.delete();
  stage_tags.delete();
  stage_desc_tag.delete();
  if (!stage_running) begin
    stage_running = 1;
    fork
      stage_monitor();
      stage_poisoner();
    join_none
  end
  if (!fill_watching) begin
    fill_watching = 1;
    fork
      perf_watch_writes();
    join_none
  end
  env.slave.read_latency = 300;
  env.slave.read_spread  = 60;
  env.slave.aw_ready_pct = FillWriteReady;
  env.slave.w_ready_pct  = FillWriteReady;
endtask

// Shared windows of a pair: partner[s] is the search whose window search s shares,
// or -1
function void fill_partners(wme_desc d, output int partner[4]);
  foreach (partner[s]) partner[s] = -1;
  if (!(d.pair && d.pairing)) return;
  for (int a = 0; a < 2; a++) begin
    if (!d.present(a)) continue;
    for (int b = 2; b < 4; b++) begin
      if (!d.present(b) || partner[b] >= 0 || partner[a] >= 0) continue;
      if (d.ref_pic[a] == d.ref_pic[b]) begin
        partner[a] = b;
        partner[b] = a;
      end
    end
  end
endfunction

// Reference bursts of every stripe fill of a job, in walk order (picture A and then
// picture B when a pair is walked twice). Each window reads its tiles once per
// stripe, so once more reads than all units before u have been accepted, one of
// them belongs to unit u or a later one.
function void fill_units(wme_job_result r, ref int reads[$]);
  wme_desc d;
  int partner[4];
  int walks;
  int rows;
  int h;
  int y0;
  int cx;
  int cy;
  longint unsigned bytes;
  d = r.desc;
  reads.delete();
  fill_partners(d, partner);
  walks = (d.pair && !d.pairing) ? 2 : 1;
  rows  = d.level_cplus ? 2 : 1;
  for (int w = 0; w < walks; w++) begin
    for (int row = 0; row < r.bh; row += rows) begin
      h = 16 * ((r.bh - row) < rows ? r.bh - row : rows);
      y0 = 16 * row;
      bytes = 0;
      for (int s = 0; s < 4; s++) begin
        if (!d.present(s)) continue;
        if (walks == 2 && s / 2 != w) continue;
        if (s >= 2 && partner[s] >= 0) continue;
        cx = r.search[s].cx[row];
        cy = r.search[s].cy[row];
        bytes += env.model.tile_bytes(d.width, d.height,
                                      cx / 16 - ceil_div(d.range_x, 16),
                                      r.bw - 1 + cx / 16 + ceil_div(d.range_x, 16),
                                      floor_div(y0 + cy - d.range_y, 4),
                                      floor_div(y0 + h + cy + d.range_y - 1, 4));
      end
      reads.push_back(int'(bytes / 64));
    end
  end
endfunction

// Reference reads of a job before fill unit u
function int fill_reads_before(int tag, int unit_index);
  wme_job_result r;
  int reads[$];
  int sum;
  r = env.model.results[env.model.ring(stage_first + tag)];
  fill_units(r, reads);
  sum = 0;
  for (int k = 0; k < unit_index && k < reads.size(); k++) sum += reads[k];
  return sum;
endfunction

function int fill_unit_count(int tag);
  wme_job_result r;
  int reads[$];
  r = env.model.results[env.model.ring(stage_first + tag)];
  fill_units(r, reads);
  return reads.size();
endfunction

function string fill_unit_name(int unit_index);
  if (unit_index == -1) return "the job's last fill unit";
  if (unit_index == -2) return "the job's last read";
  return $sformatf("the job's fill unit %0d", unit_index);
endfunction

// Records of a job whose write address was accepted, from the port
function int fill_records_seen(int tag);
  int n;
  n = 0;
  for (int s = 0; s < 4; s++) n += int'(stage_count(tag, StageEvRecAw + s));
  return n;
endfunction

// Cycles from the last record of each job to the first record of the next, from the
// record write addresses at the port. A negative gap means the records overlap.
function void fill_print_boundaries(string name, wme_desc jobs[$], longint unsigned since);
  longint unsigned first[$];
  longint unsigned last[$];
  int count[$];
  string gaps;
  maddr_t base;
  foreach (jobs[j]) begin
    first.push_back(0);
    last.push_back(0);
    count.push_back(0);
  end
  foreach (perf_aw_addr[i]) begin
    if (perf_aw_cycle[i] < since) continue;
    foreach (jobs[j]) begin
      for (int s = 0; s < 4; s++) begin
        if (!jobs[j].present(s)) continue;
        base = maddr_t'(jobs[j].record[s]) << 6;
        if (perf_aw_addr[i] < base ||
            perf_aw_addr[i] >= base + maddr_t'(64 * jobs[j].blocks_x() * jobs[j].blocks_y()))
          continue;
        if (count[j] == 0 || perf_aw_cycle[i] < first[j]) first[j] = perf_aw_cycle[i];
        if (count[j] == 0 || perf_aw_cycle[i] > last[j]) last[j] = perf_aw_cycle[i];
        count[j]++;
      end
    end
  end
  gaps = "";
  for (int j = 0; j + 1 < jobs.size(); j++) begin
    int k;
    k = j + 1;
    while (k < jobs.size() && count[k] == 0) k++;
    if (count[j] == 0 || k >= jobs.size()) continue;
    gaps = {gaps, $sformatf(" %0d", longint'(first[k]) - longint'(last[j]))};
  end
  $display("fill: %s: job boundary cycles:%s", name, gaps);
endfunction

// Submits jobs queued in the ring before one doorbell and scores them. Every read
// beat reaches a unit when there is no abort, so the port's read bytes must equal
// the four read counters.
task fill_run(string what, wme_desc jobs[$], output bit ok);
  longint unsigned ar_start;
  longint unsigned port_bytes;
  longint unsigned counted;
  longint unsigned value;
  int target;
  ar_start = env.slave.ar_count;
  target = env.sb.completions_ok + jobs.size();
  stage_submit(jobs);
  stage_wait_done(what, target, ok);
  if (!ok) return;
  env.check_counters();
  port_bytes = 64 * (env.slave.ar_count - ar_start);
  counted = 0;
  for (bit [11:0] a = RegRdRef; a <= RegRdDesc; a += 8) begin
    env.read_counter(a, value);
    counted += value;
  end
  env.check(port_bytes == counted, $sformatf(
            "%s: %0d bytes read at the port, %0d counted", what, port_bytes, counted));
endtask

function void fill_expect_reason(string what, int tag, int reason);
  int seen;
  seen = env.model.results[env.model.ring(stage_first + tag)].reason;
  env.check(seen == reason, $sformatf(
            "%s: model gives reason %0d to job %0d, the test expects %0d", what, seen, tag, reason));
endfunction

// Job shapes
function wme_desc fill_merged_p(int w, int h, int refs, int range_x, bit cplus, int pan_x);
  wme_desc d;
  d = p_job(w, h, pan_x, 3, refs);
  d.merged = 1;
  d.range_x = range_x;
  d.refine_x = 8;
  d.level_cplus = cplus;
  d.frac_enable = 1;
  add_temporal(d, 4 * pan_x, 12);
  return d;
endfunction

// Pair on two references each; picture B gets references of its own unless shared
function wme_desc fill_paired_b(int w, int h, bit cplus, bit shared);
  wme_desc d;
  d = p_job(w, h, 5, -2, 2);
  add_picture_b(d, -4, 3, 2);
  if (shared) begin
    d.ref_pic[2] = d.ref_pic[0];
    d.ref_pic[3] = d.ref_pic[1];
  end
  d.pairing = 1;
  d.level_cplus = cplus;
  d.frac_enable = 1;
  add_temporal(d, 20, -8);
  return d;
endfunction

// Pair with pairing on three windows: picture B shares list 0 and has a reference of
// its own on list 1, or has one reference of its own
function wme_desc fill_three(int w, int h, int refs_b, bit cplus);
  wme_desc d;
  d = p_job(w, h, 4, 2, 2);
  add_picture_b(d, -3, -2, refs_b);
  if (refs_b == 2) d.ref_pic[2] = d.ref_pic[0];
  d.pairing = 1;
  d.level_cplus = cplus;
  d.frac_enable = !cplus;
  add_temporal(d, 16, 8);
  return d;
endfunction

function wme_desc fill_pair(int w, int h, int refs, bit cplus, bit pairing);
  wme_desc d;
  d = p_job(w, h, -3, 2, refs);
  add_picture_b(d, 4, -1, refs);
  if (pairing) begin
    d.ref_pic[2] = d.ref_pic[0];
    if (refs == 2) d.ref_pic[3] = d.ref_pic[1];
  end
  d.pairing = pairing;
  d.level_cplus = cplus;
  d.frac_enable = cplus;
  add_temporal(d, -12, 6);
  return d;
endfunction

// Shapes of the stage sweep, all on layer 1 so that jobs start in ring order
function wme_desc fill_job(int shape, int w, int h);
  wme_desc d;
  d = stage_job(shape, w, h);
  d.layer = 1;
  return d;
endfunction

// Merged P jobs and paired B jobs on four windows back to back, the layouts going
// from chained rings to four rings and back
task t_fill_layouts();
  wme_desc jobs[$];
  wme_desc d;
  longint unsigned since;
  string what;
  bit ok;
  fill_start();
  for (int round = 0; round < 4; round++) begin
    what = round == 0 ? "merged P first" : round == 1 ? "paired B first" :
        round == 2 ? "two-window jobs on alternating sets" : "three-window walks";
    stage_begin(what);
    jobs.delete();
    if (round == 3) begin
      jobs.push_back(fill_three(112, 96, 2, 0));
      jobs.push_back(fill_three(112, 96, 1, 1));
      jobs.push_back(fill_merged_p(112, 96, 1, 80, 0, 20));
      jobs.push_back(fill_three(112, 96, 2, 1));
      jobs.push_back(p_job(112, 96, 3, -1, 1));
      jobs.push_back(fill_three(112, 96, 1, 0));
    end else if (round == 2) begin
      // Two unchained windows, then jobs of one or two chained windows on the same set
      jobs.push_back(p_job(112, 64, 4, -2, 2));
      jobs.push_back(fill_merged_p(112, 64, 1, 96, 0, 26));
      d = p_job(112, 64, -6, 3, 1);
      d.range_x = 40;
      d.refine_x = 6;
      jobs.push_back(d);
      jobs.push_back(fill_pair(112, 64, 2, 1, 1));
      jobs.push_back(fill_merged_p(112, 64, 1, 72, 1, -22));
      jobs.push_back(p_job(112, 64, 2, 1, 2));
    end else if (round == 0) begin
      jobs.push_back(fill_merged_p(112, 80, 1, 96, 1, 24));
      jobs.push_back(fill_paired_b(112, 80, 1, 0));
      jobs.push_back(fill_merged_p(112, 80, 1, 64, 1, -20));
      jobs.push_back(fill_paired_b(112, 80, 0, 0));
      jobs.push_back(fill_merged_p(112, 80, 2, 80, 0, 30));
      jobs.push_back(fill_paired_b(112, 80, 1, 1));
    end else begin
      jobs.push_back(fill_paired_b(96, 64, 0, 0));
      jobs.push_back(fill_merged_p(96, 64, 1, 96, 0, -28));
      jobs.push_back(fill_paired_b(96, 64, 1, 0));
      jobs.push_back(fill_merged_p(96, 64, 2, 48, 1, 16));
      jobs.push_back(fill_paired_b(96, 64, 0, 1));
    end
    since = vif.cycle;
    fill_run(what, jobs, ok);
    if (!ok) return;
    foreach (jobs[k]) fill_expect_reason(what, k, 0);
    fill_print_boundaries(what, jobs, since);
  end
endtask

// Jobs of exactly one stripe, each followed directly by another job
task t_fill_one_stripe();
  wme_desc jobs[$];
  wme_desc d;
  longint unsigned since;
  string what;
  bit ok;
  fill_start();
  for (int round = 0; round < 2; round++) begin
    what = round == 0 ? "one-stripe jobs among others" : "one-stripe jobs back to back";
    stage_begin(what);
    jobs.delete();
    if (round == 0) begin
      // One Level C+ stripe of two block rows
      d = p_job(96, 32, 3, -2, 2);
      d.level_cplus = 1;
      d.frac_enable = 1;
      add_temporal(d, 12, -8);
      jobs.push_back(d);
      jobs.push_back(fill_pair(80, 48, 2, 1, 1));
      // One Level C stripe
      d = p_job(96, 16, -4, 1, 2);
      add_temporal(d, -16, 4);
      jobs.push_back(d);
      jobs.push_back(fill_merged_p(80, 48, 1, 64, 0, 20));
      // Level C+ with a short single stripe, and a pair of one stripe
      d = fill_pair(64, 27, 2, 1, 1);
      jobs.push_back(d);
      d = p_job(80, 48, 1, 1, 1);
      jobs.push_back(d);
    end else begin
      jobs.push_back(fill_merged_p(96, 32, 1, 96, 1, -24));
      d = p_job(64, 16, 2, 2, 1);
      d.range_x = 40;
      jobs.push_back(d);
      jobs.push_back(fill_pair(64, 16, 1, 0, 0));
      d = p_job(96, 16, 2, -1, 2);
      d.level_cplus = 1;
      jobs.push_back(d);
      jobs.push_back(fill_paired_b(64, 32, 1, 0));
      jobs.push_back(fill_pair(80, 64, 2, 0, 1));
    end
    since = vif.cycle;
    fill_run(what, jobs, ok);
    if (!ok) return;
    foreach (jobs[k]) fill_expect_reason(what, k, 0);
    fill_print_boundaries(what, jobs, since);
  end
endtask

// One-block-wide and one-block-high pictures. Sizes below 16 fail validation with
// reason 1, so the 13-pixel jobs run as invalid jobs between the others.
task t_fill_thin();
  wme_desc jobs[$];
  wme_desc d;
  longint unsigned since;
  string what;
  bit ok;
  fill_start();
  for (int round = 0; round < 2; round++) begin
    what = round == 0 ? "thin pictures, Level C" : "thin pictures, Level C+";
    stage_begin(what);
    jobs.delete();
    d = p_job(16, 45, 2, -3, 2);
    d.range_x = 24;
    jobs.push_back(d);
    jobs.push_back(fill_pair(16, 61, 2, 0, round == 0));
    jobs.push_back(p_job(13, 40, 1, 1, 1));
    jobs.push_back(fill_pair(77, 16, 1, 0, round != 0));
    d = fill_merged_p(45, 16, 1, 64, 0, 18);
    jobs.push_back(d);
    jobs.push_back(p_job(40, 13, 1, 1, 1));
    jobs.push_back(fill_pair(16, 16, 2, 0, round == 0));
    d = fill_merged_p(16, 33, 2, 48, 0, -10);
    jobs.push_back(d);
    d = p_job(100, 16, -5, 2, 2);
    d.range_x = 48;
    d.refine_x = 6;
    jobs.push_back(d);
    foreach (jobs[k]) jobs[k].level_cplus = round;
    since = vif.cycle;
    fill_run(what, jobs, ok);
    if (!ok) return;
    foreach (jobs[k]) fill_expect_reason(what, k, (k == 2 || k == 5) ? 1 : 0);
    fill_print_boundaries(what, jobs, since);
  end

  // Tall one-block-wide pictures, more than 128 stripes in a job
  what = "tall thin pictures";
  stage_begin(what);
  jobs.delete();
  d = p_job(16, 2304, 3, -2, 1);
  add_temporal(d, 12, -8);
  jobs.push_back(d);
  d = fill_pair(16, 2290, 2, 1, 1);
  jobs.push_back(d);
  d = p_job(16, 2100, -2, 1, 2);
  d.range_y = 24;
  jobs.push_back(d);
  since = vif.cycle;
  fill_run(what, jobs, ok);
  if (!ok) return;
  foreach (jobs[k]) fill_expect_reason(what, k, 0);
  fill_print_boundaries(what, jobs, since);

  // One-block-high jobs, each reading the field of the job before it
  what = "one-block-high producer chain";
  stage_begin(what);
  jobs.delete();
  d = p_job(40, 16, 2, 1, 1);
  d.group = 5;
  jobs.push_back(d);
  for (int k = 1; k < 4; k++) begin
    d = p_job(40 + 37 * k, 16, 2 + k, 1, 1);
    d.level_cplus = k % 2;
    chain(d, jobs[k-1], -1);
    d.pos_scale_y = 65535;
    jobs.push_back(d);
  end
  since = vif.cycle;
  fill_run(what, jobs, ok);
  if (!ok) return;
  foreach (jobs[k]) fill_expect_reason(what, k, 0);
  fill_print_boundaries(what, jobs, since);
endtask

// Records of every fill unit, in the same walk order as fill_units
function int fill_records_before(int tag, int unit_index);
  wme_job_result r;
  wme_desc d;
  int walks;
  int rows;
  int searches;
  int k;
  int sum;
  r = env.model.results[env.model.ring(stage_first + tag)];
  d = r.desc;
  walks = (d.pair && !d.pairing) ? 2 : 1;
  rows = d.level_cplus ? 2 : 1;
  k = 0;
  sum = 0;
  for (int w = 0; w < walks; w++) begin
    searches = 0;
    for (int s = 0; s < 4; s++) if (d.present(s) && (walks == 1 || s / 2 == w)) searches++;
    for (int row = 0; row < r.bh; row += rows) begin
      if (k >= unit_index) return sum;
      sum += searches * r.bw * ((r.bh - row) < rows ? r.bh - row : rows);
      k++;
    end
  end
  return sum;
endfunction

// Where an abort is placed
typedef enum int {
  FillAtReads,      // reference read of the job's fill unit u, plus extra reads
  FillAtNextReads,  // reference read 1 + extra of the job behind
  FillAtRecords     // extra records before the first record of unit u, so the
                    // last columns of the unit before it are being searched
} fill_hook_e;

// Abort while the next stripe may fill. The aborted jobs then run again from
// DESC_CONS with a new job behind them, all scored against the model.
task t_fill_abort_case(int shape, int next_shape, int w, int h, fill_hook_e hook,
                       int unit_index, int extra);
  wme_desc jobs[$];
  wme_desc next[$];
  string what;
  int units;
  int nth;
  int records;
  int reads_before;
  int done;
  bit ok;
  stage_begin("abort at a fill");
  jobs.push_back(fill_job(shape, w, h));
  jobs.push_back(fill_job(next_shape, 64, 48));
  stage_submit(jobs);
  units = fill_unit_count(0);
  if (unit_index < 0 || unit_index >= units) unit_index = units - 1;
  reads_before = fill_reads_before(0, hook == FillAtNextReads ? units : unit_index);
  what = $sformatf("abort %0d %s fill unit %0d of %0d, %s", extra,
                   hook == FillAtReads ? "reads into" :
                   hook == FillAtNextReads ? "reads into the next job, at" :
                   "records before", unit_index, units, stage_shape_name(shape));
  $display("fill: case: %s", what);
  ok = 1;
  case (hook)
    FillAtReads: stage_wait_event(what, 0, int'(StageRef), reads_before + 1 + extra, ok);
    FillAtNextReads: stage_wait_event(what, 1, int'(StageRef), 1 + extra, ok);
    default: begin
      nth = fill_records_before(0, unit_index) - extra;
      while (fill_records_seen(0) < nth) @(posedge vif.clk);
    end
  endcase
  if (!ok) return;
  records = fill_records_seen(0);
  stage_abort(shape % 2 ? CtrlAbort | CtrlEnable : CtrlAbort);
  $display("fill: %s: abort at cycle %0d with %0d records and %0d reference reads of the job (%0d before the unit or in all), %0d of the next job",
           what, stage_abort_cycle, records, stage_count(0, int'(StageRef)), reads_before,
           stage_count(1, int'(StageRef)));
  stage_check_abort(what, done);
  stage_release();
  next.push_back(stage_next_job(shape));
  stage_resume(what, next);
endtask

// Positions move with the seed
task t_fill_abort();
  fill_start();
  t_fill_abort_case(1, 0, 96, 96, FillAtRecords, -1, 4 + $urandom_range(0, 8));
  if (env.tally.failed != 0) return;
  t_fill_abort_case(0, 2, 128, 64, FillAtRecords, -1, 1 + $urandom_range(0, 2));
  if (env.tally.failed != 0) return;
  t_fill_abort_case(2, 0, 96, 64, FillAtNextReads, 0, $urandom_range(0, 3));
  if (env.tally.failed != 0) return;
  // A pair walked twice: picture B's first stripe follows picture A's last
  t_fill_abort_case(3, 1, 96, 48, FillAtRecords, 3, 1 + $urandom_range(0, 3));
  if (env.tally.failed != 0) return;
  t_fill_abort_case(4, 3, 96, 48, FillAtNextReads, 0, $urandom_range(0, 6));
  if (env.tally.failed != 0) return;
  t_fill_abort_case(1, 4, 96, 96, FillAtReads, -1, $urandom_range(0, 2));
  if (env.tally.failed != 0) return;
  t_fill_abort_case(0, 1, 112, 48, FillAtReads, 1, $urandom_range(0, 4));
endtask

// Read error on a reference read of a next-stripe fill. With tag 0 the error is on
// the first read of fill unit u of the first job (plus extra); unit -2 puts it on the
// job's last reference read, while the next job fills. With tag 1 it is on read
// 1 + extra of the job behind. The job owning the read completes with read error,
// the other exactly as the model says.
task t_fill_rderr_case(int shape, int next_shape, int w, int h, int tag, int unit_index,
                       int extra, bit [1:0] code, bit last_only);
  wme_desc jobs[$];
  string what;
  int units;
  int target;
  bit ok;
  bit [31:0] value;
  what = $sformatf("%s on reference read %0d from %s%s, %s",
                   code == RespSlvErr ? "SLVERR" : "DECERR", extra + 1,
                   tag == 0 ? fill_unit_name(unit_index) : "the next job",
                   last_only ? ", last beat" : "", stage_shape_name(shape));
  stage_begin(what);
  jobs.push_back(fill_job(shape, w, h));
  jobs.push_back(fill_job(next_shape, 64, 48));
  env.model.injected[env.model.ring(env.desc_prod + tag)] = StatusReadError;
  stage_submit(jobs, 0);
  env.model.injected.delete();
  units = fill_unit_count(0);
  stage_poison_kind = StageRef;
  stage_poison_tag = tag;
  stage_poison_code = code;
  stage_poison_by_addr = 0;
  stage_poison_last_only = last_only;
  if (tag != 0) stage_poison_nth = 1 + extra;
  else if (unit_index == -2) stage_poison_nth = fill_reads_before(0, units);
  else stage_poison_nth = fill_reads_before(0, unit_index < 0 ? units - 1 : unit_index) + 1 + extra;
  stage_poison_armed = 1;
  env.write_reg(RegIrqEnable, IrqJobError);
  target = env.sb.completions_ok + 2;
  env.write_reg(RegDescProd, env.desc_prod);
  stage_wait_done(what, target, ok);
  if (!ok) return;
  env.check(stage_poison_fired, $sformatf(
            "%s: reference read %0d of job %0d never came (%0d seen)", what, stage_poison_nth, tag,
            stage_poison_seen));
  env.wait_cycles(4);
  read_expect(RegStatus, 0, {what, ": STATUS"});
  read_expect(RegFaultStatus, 0, {what, ": FAULT_STATUS"});
  env.read_reg(RegIrqStatus, value);
  env.check(value == (IrqCompletion | IrqJobError), $sformatf("%s: IRQ_STATUS %h", what, value));
  env.check(vif.irq === 1'b1, {what, ": irq low with JOB_ERROR enabled and pending"});
  env.check_counters();
  env.write_reg(RegIrqStatus, 32'hF);
  env.write_reg(RegIrqEnable, 0);
  $display("fill: %s: error on the read at %h", what, stage_poison_fired_addr);
endtask

task t_fill_rderr();
  fill_start();
  t_fill_rderr_case(1, 0, 96, 96, 0, -1, $urandom_range(0, 2), RespSlvErr, 0);
  if (env.tally.failed != 0) return;
  t_fill_rderr_case(0, 2, 128, 64, 1, 0, $urandom_range(0, 3), RespDecErr, 0);
  if (env.tally.failed != 0) return;
  t_fill_rderr_case(3, 0, 96, 48, 0, 3, $urandom_range(0, 2), RespDecErr, 1);
  if (env.tally.failed != 0) return;
  t_fill_rderr_case(4, 1, 96, 48, 1, 0, 1 + $urandom_range(0, 4), RespSlvErr, 1);
  if (env.tally.failed != 0) return;
  t_fill_rderr_case(2, 4, 96, 64, 0, -2, 0, RespSlvErr, 0);
  if (env.tally.failed != 0) return;
  t_fill_rderr_case(0, 1, 112, 48, 0, 1, $urandom_range(0, 6), RespDecErr, 0);
endtask

// The last stripe of the last job in the ring, a doorbell rung during that stripe,
// and a ring that wraps inside a batch
task t_fill_ring_end();
  wme_desc jobs[$];
  wme_desc late[$];
  longint unsigned ar_done;
  longint unsigned since;
  string what;
  int total;
  int nth;
  bit ok;

  // Nothing behind the job: after its completion the block stays idle and reads nothing
  fill_start();
  what = "last job in the ring";
  stage_begin(what);
  jobs.push_back(fill_job(1, 96, 80));
  fill_run(what, jobs, ok);
  if (!ok) return;
  ar_done = env.slave.ar_count;
  env.wait_cycles(3000);
  env.check(env.slave.ar_count == ar_done, $sformatf(
            "%s: %0d reads after the last completion", what, env.slave.ar_count - ar_done));
  read_expect(RegStatus, 0, {what, ": STATUS"});

  // Doorbell once the last stripe's fills have started, and once its records are out
  for (int variant = 0; variant < 2; variant++) begin
    what = variant == 0 ? "doorbell at the last stripe's first fill" :
        "doorbell at the last stripe's last records";
    stage_begin(what);
    jobs.delete();
    jobs.push_back(fill_job(variant == 0 ? 0 : 2, 96, 64));
    late.delete();
    late.push_back(fill_job(variant == 0 ? 4 : 1, 64, 48));
    since = vif.cycle;
    stage_submit(jobs);
    if (variant == 0) begin
      nth = fill_reads_before(0, fill_unit_count(0) - 1) + 1;
      stage_wait_event(what, 0, int'(StageRef), nth, ok);
    end else begin
      total = 0;
      for (int s = 0; s < 4; s++)
        if (jobs[0].present(s)) total += jobs[0].blocks_x() * jobs[0].blocks_y();
      while (fill_records_seen(0) < total - 2 && env.sb.completions_ok == stage_done_first)
        @(posedge vif.clk);
      ok = 1;
    end
    if (!ok) return;
    stage_submit(late);
    stage_wait_done(what, stage_done_first + 2, ok);
    if (!ok) return;
    env.check_counters();
    jobs.push_back(late[0]);
    fill_print_boundaries(what, jobs, since);
  end

  // A descriptor ring of eight and a completion ring of four, a batch across the wrap
  fill_start(8, 4);
  what = "ring wrap";
  stage_begin(what);
  jobs.delete();
  for (int k = 0; k < 5; k++) jobs.push_back(fill_job(k, 48, 32));
  fill_run({what, ", first batch"}, jobs, ok);
  if (!ok) return;
  stage_begin(what);
  jobs.delete();
  for (int k = 0; k < 6; k++) jobs.push_back(fill_job(k + 2, 64, 48));
  since = vif.cycle;
  fill_run({what, ", batch across the wrap"}, jobs, ok);
  if (!ok) return;
  read_expect(RegDescCons, 3, {what, ": DESC_CONS"});
  read_expect(RegCmplProd, 3, {what, ": CMPL_PROD"});
  fill_print_boundaries(what, jobs, since);
endtask

// Memory held back while the next stripe or job fills: write data stalled or write
// responses held for a while, from the last columns of a stripe or from the next
// job's first reference read, and a slow read address channel throughout
task t_fill_stall_case(int shape, int next_shape, int w, int h, fill_hook_e hook, bit hold_b,
                       int cycles);
  wme_desc jobs[$];
  string what;
  int units;
  int nth;
  int target;
  bit ok;
  what = $sformatf("%s held %0d cycles from %s, %s", hold_b ? "write responses" : "write data",
                   cycles, hook == FillAtNextReads ? "the next job's first read" :
                   "the last columns before the last stripe", stage_shape_name(shape));
  stage_begin(what);
  jobs.push_back(fill_job(shape, w, h));
  jobs.push_back(fill_job(next_shape, 64, 48));
  jobs.push_back(fill_job(shape + 1, 48, 32));
  target = env.sb.completions_ok + jobs.size();
  stage_submit(jobs);
  units = fill_unit_count(0);
  ok = 1;
  if (hook == FillAtNextReads) begin
    stage_wait_event(what, 1, int'(StageRef), 1, ok);
  end else begin
    nth = fill_records_before(0, units - 1) - 3;
    while (fill_records_seen(0) < nth) @(posedge vif.clk);
  end
  if (!ok) return;
  if (hold_b) stage_hold_b = 1;
  else env.slave.w_stall = 1;
  env.wait_cycles(cycles);
  stage_release();
  stage_wait_done(what, target, ok);
  if (!ok) return;
  env.check_counters();
  foreach (jobs[k]) fill_expect_reason(what, k, 0);
endtask

task t_fill_stall();
  wme_desc jobs[$];
  bit ok;
  fill_start();
  t_fill_stall_case(1, 2, 96, 96, FillAtRecords, 0, 4000);
  if (env.tally.failed != 0) return;
  t_fill_stall_case(2, 1, 96, 64, FillAtNextReads, 0, 3000);
  if (env.tally.failed != 0) return;
  t_fill_stall_case(4, 3, 112, 48, FillAtRecords, 1, 3000);
  if (env.tally.failed != 0) return;
  t_fill_stall_case(0, 4, 128, 48, FillAtNextReads, 1, 2500);
  if (env.tally.failed != 0) return;
  // Read addresses taken one cycle in six
  stage_begin("slow read address channel");
  env.slave.ar_ready_pct = 15;
  jobs.push_back(fill_merged_p(96, 64, 1, 96, 1, 24));
  jobs.push_back(fill_paired_b(96, 64, 0, 0));
  jobs.push_back(fill_three(96, 64, 2, 1));
  jobs.push_back(fill_pair(96, 64, 1, 0, 0));
  fill_run("slow read address channel", jobs, ok);
  env.slave.ar_ready_pct = 90;
endtask

// ENABLE cleared at the next job's first fill, then a completion ring of two entries
// that software drains slowly while the jobs behind the waiting entry fill and run
task t_fill_control();
  wme_desc jobs[$];
  string what;
  int done;
  int target;
  bit ok;
  bit [31:0] value;
  longint unsigned cleared;

  fill_start();
  what = "ENABLE cleared at the next job's first fill";
  stage_begin(what);
  for (int k = 0; k < 7; k++) jobs.push_back(fill_job(k, 96, 48));
  target = env.sb.completions_ok + jobs.size();
  stage_submit(jobs);
  stage_wait_event(what, 1, int'(StageRef), 1, ok);
  if (!ok) return;
  env.write_reg(RegCtrl, 0);
  cleared = env.lite.last_w_cycle;
  env.wait_status_clear(StBusy, StageJobLimit);
  done = env.sb.completions_ok - stage_done_first;
  env.check(done >= 2 && done < jobs.size(), $sformatf(
            "%s: %0d of %0d jobs completed with fetch stopped", what, done, jobs.size()));
  env.check(stage_last_new_desc_ar <= cleared + StageSlack, $sformatf(
            "%s: descriptor read offered %0d cycles after ENABLE was cleared", what,
            longint'(stage_last_new_desc_ar) - longint'(cleared)));
  read_expect(RegDescCons, env.model.ring(stage_first + done), {what, ": DESC_CONS"});
  env.enable();
  stage_wait_done(what, target, ok);
  if (!ok) return;
  env.check_counters();

  fill_start(16, 2);
  what = "completion ring of two entries";
  stage_begin(what);
  env.auto_consume = 0;
  jobs.delete();
  for (int k = 0; k < 5; k++) jobs.push_back(fill_job(k + 1, 96, 48));
  target = env.sb.completions_ok + jobs.size();
  stage_submit(jobs);
  for (int k = 0; k + 1 < jobs.size(); k++) begin
    env.wait_status_set(StCmplFull, StageJobLimit);
    env.wait_cycles($urandom_range(200, 3000));
    env.check(env.sb.completions_ok == stage_done_first + k + 1, $sformatf(
              "%s: %0d completions with one entry free in the ring", what,
              env.sb.completions_ok - stage_done_first));
    env.consume();
  end
  env.auto_consume = 1;
  stage_wait_done(what, target, ok);
  if (!ok) return;
  env.check_counters();
  env.read_reg(RegStatus, value);
  env.check(value == 0, $sformatf("%s: STATUS %h at the end", what, value));
endtask

// Random job of any window layout that passes validation
function wme_desc fill_random_job();
  wme_desc d;
  int w;
  int h;
  int refs_a;
  int refs_b;
  bit merged;
  w = $urandom_range(0, 3) == 0 ? 16 : $urandom_range(16, 144);
  h = $urandom_range(0, 3) == 0 ? 16 : $urandom_range(16, 112);
  refs_a = $urandom_range(1, 2);
  merged = $urandom_range(0, 3) == 0;
  d = p_job(w, h, $urandom_range(0, 40) - 20, $urandom_range(0, 16) - 8, refs_a);
  d.level_cplus = $urandom_range(0, 1);
  d.frac_enable = $urandom_range(0, 1);
  d.merged = merged;
  d.range_x = merged ? $urandom_range(16, 96) : $urandom_range(0, 48);
  d.range_y = $urandom_range(0, 24);
  d.refine_x = $urandom_range(0, d.range_x < 8 ? d.range_x : 8);
  d.refine_y = $urandom_range(0, d.range_y < 6 ? d.range_y : 6);
  if ($urandom_range(0, 1)) begin
    refs_b = $urandom_range(1, 2);
    add_picture_b(d, $urandom_range(0, 20) - 10, $urandom_range(0, 8) - 4, refs_b);
    d.pairing = $urandom_range(0, 1);
    // A merged pair with pairing fits two windows only when picture B shares them all
    if (merged) begin
      d.pairing = 1;
      if (refs_b > refs_a) d.refs_b = refs_a;
      for (int s = 0; s < d.refs_b; s++) d.ref_pic[2+s] = d.ref_pic[s];
    end else if (d.pairing) begin
      case ($urandom_range(0, 2))
        0: d.ref_pic[2] = d.ref_pic[0];
        1: if (refs_b == 2) d.ref_pic[3] = d.ref_pic[refs_a - 1];
        default: ;
      endcase
    end
  end
  if ($urandom_range(0, 2) != 0) add_temporal(d, $urandom_range(0, 160) - 80, $urandom_range(0, 60) - 30);
  return d;
endfunction

// Batches of random jobs, each batch queued before its doorbell
task t_fill_random(int batches);
  wme_desc jobs[$];
  string what;
  bit ok;
  fill_start();
  for (int b = 0; b < batches; b++) begin
    what = $sformatf("random batch %0d", b);
    stage_begin(what);
    // Every other batch on memory timing of its own
    if (b % 2 == 1) begin
      env.slave.read_latency = $urandom_range(10, 600);
      env.slave.read_spread  = $urandom_range(0, 100);
      env.slave.ar_ready_pct = $urandom_range(30, 100);
      env.slave.aw_ready_pct = $urandom_range(30, 100);
      env.slave.w_ready_pct  = $urandom_range(30, 100);
    end else begin
      env.slave.read_latency = 300;
      env.slave.read_spread  = 60;
      env.slave.ar_ready_pct = 90;
      env.slave.aw_ready_pct = FillWriteReady;
      env.slave.w_ready_pct  = FillWriteReady;
    end
    jobs.delete();
    repeat ($urandom_range(3, 6)) jobs.push_back(fill_random_job());
    $display("fill: %s: read latency %0d, ready AR %0d%%, AW %0d%%, W %0d%%", what,
             env.slave.read_latency, env.slave.ar_ready_pct, env.slave.aw_ready_pct,
             env.slave.w_ready_pct);
    foreach (jobs[k])
      $display("fill: %s: job %0d, %0dx%0d, pair %0d, refs %0d+%0d, pairing %0d, merged %0d, +-%0d by +-%0d, c+ %0d",
               what, k, jobs[k].width, jobs[k].height, jobs[k].pair, jobs[k].refs_a, jobs[k].refs_b,
               jobs[k].pairing, jobs[k].merged, jobs[k].range_x, jobs[k].range_y,
               jobs[k].level_cplus);
    fill_run(what, jobs, ok);
    if (!ok) return;
    foreach (jobs[k]) fill_expect_reason(what, k, 0);
  end
endtask

task run_fill(string name, output bit found);
  int count;
  found = 1;
  case (name)
    "fill_layouts": t_fill_layouts();
    "fill_one_stripe": t_fill_one_stripe();
    "fill_thin": t_fill_thin();
    "fill_abort": t_fill_abort();
    "fill_rderr": t_fill_rderr();
    "fill_ring_end": t_fill_ring_end();
    "fill_b40": t_range_perf(name, 320, 720, 2, 40, 24, 0);
    "fill_b33": t_range_perf(name, 320, 720, 2, 33, 24, 0);
    "fill_stall": t_fill_stall();
    "fill_control": t_fill_control();
    "fill_random": begin
      if (!$value$plusargs("batches=%d", count)) count = 6;
      t_fill_random(count);
    end
    default: found = 0;
  endcase
endtask
