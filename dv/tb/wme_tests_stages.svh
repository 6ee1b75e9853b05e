// Error and abort at every pipeline stage

// Address classes at the master port
typedef enum int {
  StageRef,
  StageCur,
  StagePred,
  StageDesc,
  StageRecord,
  StageCmpl,
  StageOther
} stage_kind_e;

// Port events, counted per job tag and for all tags together. Codes 0 to 6 are
// read address handshakes by class.
localparam int StageEvRecAw = 7;  // plus the search, 7 to 10
localparam int StageEvRecAwValid = 11;
localparam int StageEvCmplAwValid = 12;
localparam int StageEvCmplAw = 13;
localparam int StageEvB = 14;
localparam int StageRingTag = 14;
localparam int StageAnyTag = 15;

// Actions taken by the monitor in the cycle of an event
typedef enum int {
  StageActNone,
  StageActStallW,
  StageActHoldB,
  StageActHoldAw
} stage_action_e;

// An abort is expected to stop new bursts within this many cycles of the register write
localparam int StageSlack = 16;
localparam longint unsigned StageJobLimit = 600000;

// Address ranges of every job and ring of the test
maddr_t stage_lo[$];
maddr_t stage_hi[$];
stage_kind_e stage_kinds[$];
int stage_search[$];
int stage_tags[$];
int stage_desc_tag[int];

// Monitor state
bit stage_running;
longint unsigned stage_ev[int];
stage_kind_e stage_id_kind[64];
longint unsigned stage_rbytes[7];
longint unsigned stage_rsnap[7];
longint unsigned stage_snap_at;
bit stage_snapped;
longint unsigned stage_wbytes;
longint unsigned stage_last_new_ar;
longint unsigned stage_last_new_aw;
longint unsigned stage_last_new_desc_ar;
longint unsigned stage_last_strobe_first;
stage_kind_e stage_w_kinds[$];
longint unsigned stage_w_aw_cycles[$];
longint unsigned stage_cmpl_strobe_aw[$];
int stage_cmpl_written;
bit stage_hold_b;
bit stage_hold_cmpl_aw;

// Read error injection: the nth read of a class and tag, or the read of one address
bit stage_poison_armed;
stage_kind_e stage_poison_kind;
int stage_poison_tag;
int stage_poison_nth;
int stage_poison_seen;
bit stage_poison_by_addr;
maddr_t stage_poison_addr;
bit stage_poison_last_only;
bit [1:0] stage_poison_code;
bit stage_poison_fired;
maddr_t stage_poison_fired_addr;
longint unsigned stage_poison_beat_cycle;
bit [1:0] stage_poison_id[64];
bit stage_poison_id_last[64];

// Action at an event
stage_action_e stage_action;
int stage_action_key;
longint unsigned stage_action_count;
bit stage_action_done;

// Case bookkeeping
int stage_first;
int stage_cmpl_first;
int stage_done_first;
int stage_cmpl_seen;
int stage_jobs;
longint unsigned stage_abort_cycle;
int stage_cases;

function int stage_key(int tag, int code);
  return tag * 16 + code;
endfunction

function longint unsigned stage_count(int tag, int code);
  int key;
  key = stage_key(tag, code);
  return stage_ev.exists(key) ? stage_ev[key] : 0;
endfunction

function void stage_bump(int tag, int code);
  int key;
  key = stage_key(tag, code);
  if (stage_ev.exists(key)) stage_ev[key]++;
  else stage_ev[key] = 1;
  key = stage_key(StageAnyTag, code);
  if (stage_ev.exists(key)) stage_ev[key]++;
  else stage_ev[key] = 1;
endfunction

function void stage_add_range(maddr_t unit_addr, int bytes, stage_kind_e kind, int search, int tag);
  stage_lo.push_back(unit_addr << 6);
  stage_hi.push_back((unit_addr << 6) + maddr_t'(bytes) - 1);
  stage_kinds.push_back(kind);
  stage_search.push_back(search);
  stage_tags.push_back(tag);
endfunction

function stage_kind_e stage_classify(maddr_t addr, output int search, output int tag);
  search = 0;
  tag = StageRingTag;
  if (addr >= env.desc_base && addr < env.desc_base + maddr_t'(env.desc_size) * 128) begin
    int index;
    index = int'((addr - env.desc_base) / 128);
    if (stage_desc_tag.exists(index)) tag = stage_desc_tag[index];
    return StageDesc;
  end
  if (addr >= env.cmpl_base && addr < env.cmpl_base + maddr_t'(env.cmpl_size) * 32)
    return StageCmpl;
  for (int i = stage_lo.size() - 1; i >= 0; i--) begin
    if (addr >= stage_lo[i] && addr <= stage_hi[i]) begin
      search = stage_search[i];
      tag = stage_tags[i];
      return stage_kinds[i];
    end
  end
  return StageOther;
endfunction

// Every picture and field of a job, under the job's tag
function void stage_register(wme_desc d, int tag);
  int picture_bytes;
  int field_bytes;
  picture_bytes = ((d.height + 3) / 4) * d.stride * 64;
  field_bytes   = d.blocks_x() * d.blocks_y() * 64;
  stage_add_range(d.cur_a, picture_bytes, StageCur, 0, tag);
  if (d.pair) stage_add_range(d.cur_b, picture_bytes, StageCur, 2, tag);
  for (int s = 0; s < 4; s++) begin
    if (!d.present(s)) continue;
    stage_add_range(d.ref_pic[s], picture_bytes, StageRef, s, tag);
    stage_add_range(d.record[s], field_bytes, StageRecord, s, tag);
    if (d.temporal_on()) stage_add_range(d.temporal[s], field_bytes, StagePred, s, tag);
    if (d.spatial_on())
      stage_add_range(d.spatial[s], d.src_blocks_x * d.src_blocks_y * 64, StagePred, s, tag);
  end
endfunction

// Master port monitor. It samples both directions at the clock edge, counts the
// events the cases wait for and takes the action armed for an event in its cycle.
task stage_monitor();
  wme_pkg::axi_req_t req;
  wme_pkg::axi_rsp_t rsp;
  bit ar_wait;
  bit aw_wait;
  bit w_wait;
  bit w_strobed;
  longint unsigned w_first;
  longint unsigned now;
  stage_kind_e kind;
  int search;
  int tag;
  maddr_t addr;
  ar_wait = 0;
  aw_wait = 0;
  w_wait = 0;
  w_first = 0;
  w_strobed = 0;
  forever begin
    @(posedge vif.clk);
    if (vif.rst_n !== 1'b1) begin
      ar_wait = 0;
      aw_wait = 0;
      w_wait = 0;
      w_strobed = 0;
      stage_w_kinds.delete();
      stage_w_aw_cycles.delete();
      continue;
    end
    req = vif.mem_req;
    rsp = vif.mem_rsp;
    now = vif.cycle;

    // Read address
    if (req.ar_valid && !ar_wait) begin
      stage_last_new_ar = now;
      addr = maddr_t'(req.ar.addr);
      if (stage_classify(addr, search, tag) == StageDesc) stage_last_new_desc_ar = now;
    end
    ar_wait = req.ar_valid && !rsp.ar_ready;
    if (req.ar_valid && rsp.ar_ready) begin
      addr = maddr_t'(req.ar.addr);
      kind = stage_classify(addr, search, tag);
      stage_id_kind[req.ar.id] = kind;
      stage_bump(tag, int'(kind));
      if (stage_poison_armed && kind == stage_poison_kind &&
          (stage_poison_tag == StageAnyTag || stage_poison_tag == tag)) begin
        stage_poison_seen++;
        if (stage_poison_by_addr ? addr == stage_poison_addr :
            stage_poison_seen == stage_poison_nth) begin
          stage_poison_armed = 0;
          stage_poison_fired = 1;
          stage_poison_fired_addr = addr;
          stage_poison_id[req.ar.id] = stage_poison_code;
          stage_poison_id_last[req.ar.id] = stage_poison_last_only;
        end
      end
    end

    // Read data
    if (rsp.r_valid && req.r_ready) begin
      kind = stage_id_kind[rsp.r.id];
      stage_rbytes[kind] += 16;
      if (stage_poison_id[rsp.r.id] != 0) begin
        if (rsp.r.resp != RespOkay && stage_poison_beat_cycle == 0) stage_poison_beat_cycle = now;
        if (rsp.r.last) stage_poison_id[rsp.r.id] = 0;
      end
    end

    // Write address
    if (req.aw_valid) begin
      addr = maddr_t'(req.aw.addr);
      kind = stage_classify(addr, search, tag);
      if (!aw_wait) begin
        stage_last_new_aw = now;
        if (kind == StageCmpl) stage_bump(StageRingTag, StageEvCmplAwValid);
        if (kind == StageRecord) stage_bump(tag, StageEvRecAwValid);
      end
      if (rsp.aw_ready) begin
        if (kind == StageRecord) stage_bump(tag, StageEvRecAw + search);
        if (kind == StageCmpl) stage_bump(StageRingTag, StageEvCmplAw);
        stage_w_kinds.push_back(kind);
        stage_w_aw_cycles.push_back(now);
      end
    end
    aw_wait = req.aw_valid && !rsp.aw_ready;

    // Write data; a beat's strobe is fixed in the first cycle it is offered
    if (req.w_valid && !w_wait) w_first = now;
    w_wait = req.w_valid && !rsp.w_ready;
    if (req.w_valid && rsp.w_ready) begin
      if (req.w.strb != 0) begin
        stage_wbytes += 16;
        w_strobed = 1;
        if (stage_w_kinds.size() > 0 && stage_w_kinds[0] == StageRecord &&
            w_first > stage_last_strobe_first)
          stage_last_strobe_first = w_first;
        if (stage_w_kinds.size() > 0 && stage_w_kinds[0] == StageCmpl)
          stage_cmpl_strobe_aw.push_back(stage_w_aw_cycles[0]);
      end
      if (req.w.last && stage_w_kinds.size() > 0) begin
        if (stage_w_kinds[0] == StageCmpl && w_strobed) stage_cmpl_written++;
        void'(stage_w_kinds.pop_front());
        void'(stage_w_aw_cycles.pop_front());
        w_strobed = 0;
      end
    end

    // Write response
    if (rsp.b_valid && req.b_ready) stage_bump(StageRingTag, StageEvB);

    // Armed action
    if (stage_action != StageActNone && !stage_action_done && (stage_ev.exists(
            stage_action_key
        ) ? stage_ev[stage_action_key] : 0) >= stage_action_count) begin
      case (stage_action)
        StageActStallW: env.slave.w_stall = 1;
        StageActHoldB: stage_hold_b = 1;
        StageActHoldAw: stage_hold_cmpl_aw = 1;
        default: ;
      endcase
      stage_action_done = 1;
    end
    if (stage_hold_b) foreach (env.slave.bq[i]) env.slave.bq[i].due = now + 1_000_000;

    // Read bytes at the port up to a little after the abort
    if (stage_snap_at != 0 && !stage_snapped && now >= stage_snap_at) begin
      stage_rsnap   = stage_rbytes;
      stage_snapped = 1;
    end
  end
endtask

// Changes what the memory model drives for the coming edge: the response of chosen
// beats becomes an error, and held write channels get their ready cleared. It runs
// on the falling edge, after the memory model has driven its outputs, so the block
// samples the change and the hold starts in the first cycle of a completion address.
task stage_poisoner();
  int id;
  int search;
  int tag;
  forever begin
    @(negedge vif.clk);
    if (vif.rst_n !== 1'b1) continue;
    if (vif.mem_rsp.r_valid) begin
      id = int'(vif.mem_rsp.r.id);
      if (stage_poison_id[id] != 0 && (!stage_poison_id_last[id] || vif.mem_rsp.r.last))
        vif.mem_rsp.r.resp = stage_poison_id[id];
    end
    if (stage_hold_cmpl_aw && vif.mem_req.aw_valid && stage_classify(
            maddr_t'(vif.mem_req.aw.addr), search, tag
        ) == StageCmpl) begin
      vif.mem_rsp.aw_ready   = 1'b0;
      env.slave.cur.aw_ready = 1'b0;
    end
    if (env.slave.w_stall) begin
      vif.mem_rsp.w_ready   = 1'b0;
      env.slave.cur.w_ready = 1'b0;
    end
  end
endtask

// Bring-up with the monitor running and the rings known to it
task stage_start();
  env.bring_up(16, 64);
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
endtask

function void stage_zero();
  stage_ev.delete();
  foreach (stage_rbytes[i]) stage_rbytes[i] = 0;
  foreach (stage_rsnap[i]) stage_rsnap[i] = 0;
  stage_snap_at = 0;
  stage_snapped = 0;
  stage_wbytes = 0;
  stage_last_new_ar = 0;
  stage_last_new_aw = 0;
  stage_last_new_desc_ar = 0;
  stage_last_strobe_first = 0;
  stage_action = StageActNone;
  stage_action_done = 0;
  stage_poison_armed = 0;
  stage_poison_fired = 0;
  stage_poison_seen = 0;
  stage_poison_beat_cycle = 0;
  stage_cmpl_seen = env.sb.completions;
  stage_cmpl_written = 0;
  stage_cmpl_strobe_aw.delete();
endfunction

// Start of a case with the block idle: counters and interrupts cleared, indices read
task stage_begin(string what);
  bit [31:0] value;
  stage_cases++;
  $display("stage: case %0d: %s", stage_cases, what);
  env.clear_counters();
  env.write_reg(RegIrqStatus, 32'hF);
  env.write_reg(RegIrqEnable, 0);
  env.read_reg(RegDescCons, value);
  env.check(int'(value) == env.desc_prod, $sformatf(
            "%s: DESC_CONS %0d at the start, DESC_PROD %0d", what, value, env.desc_prod));
  stage_first = env.desc_prod;
  env.read_reg(RegCmplProd, value);
  stage_cmpl_first = int'(value);
  stage_done_first = env.sb.completions_ok;
  stage_jobs = 0;
  stage_zero();
endtask

// Descriptors into the ring, each job under its position in the case as tag
task stage_submit(wme_desc jobs[$], bit ring_doorbell = 1);
  foreach (jobs[k]) begin
    stage_register(jobs[k], stage_jobs + k);
    stage_desc_tag[env.model.ring(env.desc_prod+k)] = stage_jobs + k;
  end
  stage_jobs += jobs.size();
  env.submit(jobs, ring_doorbell);
endtask

task stage_arm(stage_action_e action, int tag, int code, longint unsigned count);
  stage_action_key = stage_key(tag, code);
  stage_action_count = count;
  stage_action_done = 0;
  stage_action = action;
endtask

// Waits for the count of an event; a miss is a failure
task stage_wait_event(string what, int tag, int code, longint unsigned count, output bit ok);
  longint unsigned start;
  start = vif.cycle;
  ok = 1;
  while (stage_count(
      tag, code
  ) < count) begin
    @(posedge vif.clk);
    if (vif.cycle - start > StageJobLimit) begin
      env.check(0, $sformatf(
                "%s: event %0d of tag %0d reached %0d of %0d",
                what,
                code,
                tag,
                stage_count(
                    tag, code
                ),
                count
                ));
      ok = 0;
      return;
    end
  end
endtask

task stage_wait_irq(string what, longint unsigned limit, output bit ok);
  longint unsigned start;
  start = vif.cycle;
  ok = 1;
  while (vif.irq !== 1'b1) begin
    @(posedge vif.clk);
    if (vif.cycle - start > limit) begin
      env.check(0, $sformatf("%s: interrupt not raised within %0d cycles", what, limit));
      ok = 0;
      return;
    end
  end
endtask

task stage_wait_done(string what, int count, output bit ok);
  int failed_before;
  failed_before = env.tally.failed;
  env.wait_completions(count, StageJobLimit);
  ok = env.tally.failed == failed_before;
  if (!ok) $display("stage: %s: the block did not complete its jobs", what);
endtask

task stage_abort(bit [31:0] ctrl);
  env.write_reg(RegCtrl, ctrl);
  stage_abort_cycle = env.lite.last_w_cycle;
  stage_snap_at = stage_abort_cycle + StageSlack;
endtask

// Releases everything the memory was told to hold back
task stage_release();
  env.slave.w_stall  = 0;
  stage_hold_cmpl_aw = 0;
  if (stage_hold_b) begin
    stage_hold_b = 0;
    foreach (env.slave.bq[i]) env.slave.bq[i].due = vif.cycle;
  end
endtask

// Holds back one side of the memory for a while during the abort, which must not end
task stage_hold_during_abort(string what, int cycles);
  bit [31:0] value;
  env.wait_cycles(cycles);
  env.read_reg(RegStatus, value);
  env.check(value[2] == 1'b1, $sformatf(
            "%s: ABORTING clear while the memory holds a burst (STATUS %h)", what, value));
  env.read_reg(RegIrqStatus, value);
  env.check(value[2] == 1'b0, $sformatf(
            "%s: ABORT_DONE while the memory holds a burst (IRQ_STATUS %h)", what, value));
  stage_release();
endtask

// Everything the specification fixes once an abort has ended
task stage_check_abort(string what, output int done);
  bit [31:0] value;
  bit ok;
  longint unsigned counter;
  longint unsigned low[4];
  longint unsigned late;
  wme_job_result r;
  env.write_reg(RegIrqEnable, IrqAbortDone);
  stage_wait_irq({what, ": ABORT_DONE"}, StageJobLimit, ok);
  if (!ok) return;
  env.check(env.slave.outstanding() == 0, $sformatf(
            "%s: %0d bursts outstanding at ABORT_DONE", what, env.slave.outstanding()));
  done = env.sb.completions_ok - stage_done_first;
  env.wait_cycles(4);
  read_expect(RegStatus, 0, {what, ": STATUS after the abort"});
  read_expect(RegCtrl, 0, {what, ": CTRL after the abort"});
  read_expect(RegFaultStatus, 0, {what, ": FAULT_STATUS after the abort"});
  read_expect(RegDescCons, env.model.ring(stage_first + done), {what, ": DESC_CONS"});
  read_expect(RegCmplProd, (stage_cmpl_first + done) % env.cmpl_size, {what, ": CMPL_PROD"});
  env.read_reg(RegIrqStatus, value);
  env.check(value[2] == 1'b1 && value[3] == 1'b0 && value[1] == 1'b0 && value[0] == (done > 0),
            $sformatf("%s: IRQ_STATUS %h after the abort with %0d completions", what, value, done));
  env.check(vif.irq === 1'b1, {what, ": irq low with ABORT_DONE enabled and pending"});
  env.check(stage_cmpl_written == env.sb.completions - stage_cmpl_seen, $sformatf(
            "%s: %0d completion entries written with strobes, %0d seen by the scoreboard",
            what,
            stage_cmpl_written,
            env.sb.completions - stage_cmpl_seen
            ));

  // No new burst once the abort has taken effect
  env.check(stage_last_new_ar <= stage_abort_cycle + StageSlack, $sformatf(
            "%s: read address offered %0d cycles after the abort",
            what,
            longint'(stage_last_new_ar) - longint'(stage_abort_cycle)
            ));
  env.check(stage_last_new_aw <= stage_abort_cycle + StageSlack, $sformatf(
            "%s: write address offered %0d cycles after the abort",
            what,
            longint'(stage_last_new_aw) - longint'(stage_abort_cycle)
            ));
  late = 0;
  foreach (stage_cmpl_strobe_aw[i])
    if (stage_cmpl_strobe_aw[i] > late) late = stage_cmpl_strobe_aw[i];
  env.check(late <= stage_abort_cycle + 2, $sformatf(
            "%s: completion entry written whose address was accepted %0d cycles after the abort",
            what,
            longint'(late) - longint'(stage_abort_cycle)
            ));
  env.check(stage_last_strobe_first <= stage_abort_cycle + StageSlack, $sformatf(
            "%s: record beat with a strobe offered %0d cycles after the abort",
            what,
            longint'(stage_last_strobe_first) - longint'(stage_abort_cycle)
            ));

  // Written bytes are exact at the port; read bytes at most what arrived before the
  // abort and at least the traffic of the jobs that completed
  foreach (low[i]) low[i] = 0;
  for (int k = 0; k < done; k++) begin
    r = env.model.results[env.model.ring(stage_first+k)];
    low[0] += r.ref_bytes;
    low[1] += r.cur_bytes;
    low[2] += r.pred_bytes_min;
    low[3] += 128;
  end
  if (!stage_snapped) stage_rsnap = stage_rbytes;
  env.read_counter(RegWr, counter);
  env.check(counter == stage_wbytes, $sformatf(
            "%s: WR %0d, port saw %0d bytes with a strobe", what, counter, stage_wbytes));
  env.read_counter(RegRdRef, counter);
  env.check(counter >= low[0] && counter <= stage_rsnap[StageRef], $sformatf(
            "%s: RD_REF %0d outside %0d to %0d", what, counter, low[0], stage_rsnap[StageRef]));
  env.read_counter(RegRdCur, counter);
  env.check(counter >= low[1] && counter <= stage_rsnap[StageCur], $sformatf(
            "%s: RD_CUR %0d outside %0d to %0d", what, counter, low[1], stage_rsnap[StageCur]));
  env.read_counter(RegRdPred, counter);
  env.check(counter >= low[2] && counter <= stage_rsnap[StagePred], $sformatf(
            "%s: RD_PRED %0d outside %0d to %0d", what, counter, low[2], stage_rsnap[StagePred]));
  env.read_counter(RegRdDesc, counter);
  env.check(counter >= low[3] && counter <= stage_rsnap[StageDesc], $sformatf(
            "%s: RD_DESC %0d outside %0d to %0d", what, counter, low[3], stage_rsnap[StageDesc]));

  env.write_reg(RegIrqStatus, 32'hF);
  env.wait_cycles(3);
  env.check(vif.irq === 1'b0, {what, ": irq high after clearing every bit"});
  $display("stage: %s: abort at cycle %0d, %0d of %0d jobs completed", what, stage_abort_cycle,
           done, stage_jobs);
endtask

// After an abort: the jobs without a completion run again from DESC_CONS, then the
// new jobs, all scored record by record, with exact counters
task stage_resume(string what, wme_desc next[$]);
  int cons;
  int again;
  int target;
  bit ok;
  bit [31:0] value;
  wme_job_result r;
  // The jobs from the block's own DESC_CONS, so a wrong index is reported once and
  // the jobs behind it are still scored
  env.read_reg(RegDescCons, value);
  cons  = int'(value);
  again = stage_jobs - env.model.ring(cons - stage_first);
  if (again < 0) again = 0;
  env.sb.flush();
  env.clear_counters();
  if (again > 0) begin
    env.model.run(cons, again);
    env.sb.expect_jobs(cons, again);
    for (int k = 0; k < again; k++) begin
      r = env.model.results[env.model.ring(cons+k)];
      env.expect_bytes[0] += r.ref_bytes;
      env.expect_bytes[1] += r.cur_bytes;
      env.expect_bytes[2] += r.pred_bytes_min;
      env.expect_bytes[3] += r.pred_bytes;
      env.expect_bytes[4] += 128;
      env.expect_bytes[5] += r.write_bytes;
    end
  end
  target = env.sb.completions_ok + again + next.size();
  env.write_reg(RegIrqEnable, IrqJobError | IrqFault | IrqAbortDone);
  env.enable();
  if (next.size() > 0) stage_submit(next);
  stage_wait_done({what, ": jobs after the abort"}, target, ok);
  if (!ok) return;
  env.check_counters();
  env.read_reg(RegIrqStatus, value);
  env.check(value == IrqCompletion, $sformatf("%s: IRQ_STATUS %h after the jobs", what, value));
  env.check(vif.irq === 1'b0, {what, ": irq high with only COMPLETION pending"});
  read_expect(RegStatus, 0, {what, ": STATUS after the jobs"});
endtask

// Job shapes of the sweep
function void stage_spatial(wme_desc d, int vx, int vy);
  d.layer = 1;
  d.pred_enable[2] = 1'b1;
  d.pred_enable[4] = 1'b1;
  d.src_blocks_x = (d.blocks_x() + 1) / 2;
  d.src_blocks_y = (d.blocks_y() + 1) / 2;
  d.pos_scale_x = 32768;
  d.pos_scale_y = 32768;
  d.mv_scale_x = 512;
  d.mv_scale_y = 512;
  for (int s = 0; s < 4; s++)
  if (d.present(s)) d.spatial[s] = env.vector_field(d.src_blocks_x * d.src_blocks_y, vx, vy);
endfunction

function string stage_shape_name(int shape);
  case (shape % 5)
    0: return "Level C, P, fractional off";
    1: return "Level C+, pair with pairing, two references, fractional on";
    2: return "Level C+, merged P, two references, spatial, fractional on";
    3: return "Level C, pair without pairing, spatial, fractional off";
    default: return "Level C, merged pair on two shared windows, fractional on";
  endcase
endfunction

function wme_desc stage_job(int shape, int w, int h);
  wme_desc d;
  case (shape % 5)
    0: begin
      d = p_job(w, h, 3, -2, 1);
      add_temporal(d, 12, -8);
    end
    1: begin
      d = p_job(w, h, 2, 1, 2);
      add_picture_b(d, -3, 2, 2);
      d.ref_pic[2] = d.ref_pic[0];
      d.ref_pic[3] = d.ref_pic[1];
      d.level_cplus = 1;
      d.pairing = 1;
      d.frac_enable = 1;
      add_temporal(d, 8, 4);
    end
    2: begin
      d = p_job(w, h, 18, 3, 2);
      d.merged = 1;
      d.range_x = 64;
      d.refine_x = 8;
      d.level_cplus = 1;
      d.frac_enable = 1;
      stage_spatial(d, 36, 6);
      add_temporal(d, 70, 10);
    end
    3: begin
      d = p_job(w, h, -4, 2, 2);
      add_picture_b(d, 5, -1, 1);
      d.ref_pic[2] = d.ref_pic[0];
      stage_spatial(d, -8, 4);
      add_temporal(d, -16, 8);
    end
    default: begin
      d = p_job(w, h, 6, -3, 2);
      add_picture_b(d, -5, 2, 2);
      d.ref_pic[2] = d.ref_pic[1];
      d.ref_pic[3] = d.ref_pic[0];
      d.merged = 1;
      d.pairing = 1;
      d.range_x = 40;
      d.frac_enable = 1;
      add_temporal(d, 24, -12);
    end
  endcase
  return d;
endfunction

// The normal job behind a case: two references on picture A, so bi-prediction runs
function wme_desc stage_next_job(int shape);
  wme_desc d;
  d = stage_job(shape % 2 == 0 ? 1 : 4, 48, 32);
  d.frac_enable = shape % 3 != 0;
  return d;
endfunction

// Abort points
typedef enum int {
  StagePtDesc,
  StagePtPred,
  StagePtFill,
  StagePtSlots,
  StagePtBipred,
  StagePtWStall,
  StagePtBHold,
  StagePtCmplAw,
  StagePtCmplW,
  StagePtCmplB,
  StagePtQueued
} stage_point_e;

// One abort case: jobs submitted, the abort placed at a port event, checks once it
// ends, then the aborted jobs again and a new job
task t_stage_abort_case(stage_point_e point, int shape, int nth);
  wme_desc jobs[$];
  wme_desc next[$];
  wme_desc d;
  string what;
  int done;
  int blocks;
  bit ok;
  bit [31:0] value;
  what = $sformatf("%s, %s, event %0d", point.name(), stage_shape_name(shape), nth);
  stage_begin(what);
  d = stage_job(shape, 64, 64);
  if (point == StagePtBipred && d.refs_a != 2) d = stage_job(1, 64, 64);
  blocks = d.blocks_x() * (d.level_cplus ? 2 : 1);
  jobs.push_back(d);
  if (point == StagePtQueued || point == StagePtDesc) begin
    jobs.push_back(stage_job(shape + 1, 48, 32));
    jobs.push_back(stage_job(shape + 2, 32, 32));
  end
  if (point == StagePtCmplAw || point == StagePtCmplW || point == StagePtCmplB)
    jobs.push_back(stage_job(shape + 3, 64, 48));
  if (point == StagePtDesc && shape % 2 == 1) begin
    // Late doorbell: the next descriptors are fetched while the first job fills
    next.push_back(jobs.pop_front());
    stage_submit(next);
    next.delete();
    stage_wait_event(what, 0, int'(StageRef), 2, ok);
    if (!ok) return;
  end
  stage_submit(jobs);

  // The event
  ok = 1;
  case (point)
    StagePtDesc: begin
      if (shape % 2 == 1) stage_wait_event(what, 1, int'(StageDesc), nth % 2 + 1, ok);
      else stage_wait_event(what, StageAnyTag, int'(StageDesc), nth, ok);
    end
    StagePtPred: stage_wait_event(what, 0, int'(StagePred), nth, ok);
    StagePtFill: stage_wait_event(what, 0, int'(StageRef), nth, ok);
    StagePtSlots: stage_wait_event(what, 0, StageEvRecAw, blocks + nth, ok);
    StagePtBipred: stage_wait_event(what, 0, StageEvRecAw, nth, ok);
    StagePtWStall: begin
      stage_arm(StageActStallW, 0, StageEvRecAwValid, nth);
      stage_wait_event(what, 0, StageEvRecAwValid, nth, ok);
      env.wait_cycles(20);
      if (ok)
        env.check(env.slave.aws.size() > 0, {what, ": no record address waiting for its data"});
    end
    StagePtBHold: begin
      stage_arm(StageActHoldB, 0, StageEvRecAw, nth);
      stage_wait_event(what, 0, StageEvRecAw, nth + 2, ok);
    end
    StagePtCmplAw: begin
      stage_arm(StageActHoldAw, StageAnyTag, 0, 0);
      stage_wait_event(what, StageRingTag, StageEvCmplAwValid, 1, ok);
      if (ok)
        env.check(stage_count(StageRingTag, StageEvCmplAw) == 0, {
                  what, ": completion address accepted while held"});
    end
    StagePtCmplW: begin
      stage_arm(StageActStallW, StageRingTag, StageEvCmplAwValid, 1);
      stage_wait_event(what, StageRingTag, StageEvCmplAw, 1, ok);
    end
    StagePtCmplB: begin
      stage_arm(StageActHoldB, StageRingTag, StageEvCmplAw, 1);
      stage_wait_event(what, StageRingTag, StageEvCmplAw, 1, ok);
    end
    StagePtQueued: stage_wait_event(what, 0, StageEvRecAw, nth, ok);
    default: ;
  endcase
  if (!ok) return;
  if (point == StagePtBipred)
    env.check(stage_count(0, StageEvRecAw + 1) < d.blocks_x() * d.blocks_y(), $sformatf(
              "%s: every list-1 record written before the abort", what));
  if (point <= StagePtFill) env.wait_cycles($urandom_range(0, 12));

  // The abort, with ENABLE written alongside on odd shapes
  stage_abort(shape % 2 ? CtrlAbort | CtrlEnable : CtrlAbort);
  env.read_reg(RegCtrl, value);
  env.check(value == CtrlAbort || (value == 0 && env.slave.outstanding() == 0), $sformatf(
            "%s: CTRL %h during the abort", what, value));
  if (stage_action != StageActNone) stage_hold_during_abort(what, 300);
  stage_check_abort(what, done);
  if (point == StagePtCmplAw)
    env.check(done == 0, $sformatf(
              "%s: %0d jobs completed though the completion address was held", what, done));
  if (point == StagePtCmplW || point == StagePtCmplB)
    env.check(done >= 1, $sformatf(
              "%s: the job whose completion address was accepted did not complete", what));
  stage_release();
  next.push_back(stage_next_job(shape));
  stage_resume(what, next);
endtask

// Abort in the gap between jobs, with and without ENABLE, and with a doorbell rung
// while the abort runs
task t_stage_abort_idle(int shape);
  wme_desc next[$];
  string what;
  int done;
  bit ok;
  longint unsigned traffic;
  for (int variant = 0; variant < 3; variant++) begin
    what = $sformatf("idle gap %0d, %s", variant, stage_shape_name(shape + variant));
    // A job runs to its end first, so COMPLETION is pending when the abort comes
    stage_begin(what);
    next.delete();
    next.push_back(stage_job(shape + variant, 48, 32));
    stage_submit(next);
    stage_wait_done(what, stage_done_first + 1, ok);
    if (!ok) return;
    if (variant == 1) env.write_reg(RegCtrl, 0);
    traffic = stage_count(StageAnyTag, int'(StageDesc)) + stage_count(StageAnyTag, int'(StageRef)) +
        stage_count(StageAnyTag, StageEvB);
    stage_abort(variant == 2 ? CtrlAbort | CtrlEnable : CtrlAbort);
    if (variant == 2) begin
      // Doorbell during the abort: nothing may be fetched until ENABLE is set again
      next.delete();
      next.push_back(stage_next_job(shape));
      stage_register(next[0], 1);
      stage_desc_tag[env.desc_prod] = 1;
      env.submit(next);
      stage_jobs++;
      env.wait_cycles(200);
      env.check(stage_count(StageAnyTag, int'(StageDesc)) + stage_count(StageAnyTag, int'(StageRef)
                ) + stage_count(StageAnyTag, StageEvB) == traffic, {
                what, ": descriptor fetched after the abort cleared ENABLE"});
    end
    stage_check_abort(what, done);
    env.check(stage_count(StageAnyTag, int'(StageDesc)) + stage_count(StageAnyTag, int'(StageRef)
              ) + stage_count(StageAnyTag, StageEvB) == traffic, {
              what, ": bus traffic during an abort with no job"});
    // The first job completed before the abort
    env.check(done == 1, $sformatf("%s: %0d completions in the case", what, done));
    next.delete();
    if (variant != 2) next.push_back(stage_next_job(shape + variant));
    stage_resume(what, next);
  end
endtask

// Abort with no job at all: right after bring-up, with ENABLE clear and set
task t_stage_abort_nojob(int shape);
  wme_desc next[$];
  string what;
  int done;
  for (int variant = 0; variant < 2; variant++) begin
    what = $sformatf("no job, ENABLE %0d", variant);
    stage_begin(what);
    if (variant == 0) env.write_reg(RegCtrl, 0);
    stage_abort(variant == 0 ? CtrlAbort : CtrlAbort | CtrlEnable);
    stage_check_abort(what, done);
    env.check(stage_count(StageAnyTag, int'(StageDesc)) == 0 && done == 0, {
              what, ": traffic or completions during an abort with no job"});
    next.delete();
    next.push_back(stage_next_job(shape + variant));
    stage_resume(what, next);
  end
endtask

// A doorbell and ENABLE in the first cycles after ABORT_DONE is seen at the pin
task t_stage_abort_doorbell(int shape);
  wme_desc jobs[$];
  wme_desc next[$];
  string what;
  bit ok;
  int done;
  int cons;
  int target;
  bit [31:0] value;
  wme_job_result r;
  for (int variant = 0; variant < 2; variant++) begin
    what = $sformatf(
        "doorbell at ABORT_DONE, %s first, %s",
        variant ? "ENABLE" : "DESC_PROD",
        stage_shape_name(
            shape + variant
        )
    );
    stage_begin(what);
    jobs.delete();
    jobs.push_back(stage_job(shape + variant, 64, 64));
    stage_submit(jobs);
    stage_wait_event(what, 0, int'(StageRef), 3 + 5 * variant, ok);
    if (!ok) return;
    // The next descriptor is in the ring before the abort
    next.delete();
    next.push_back(stage_next_job(shape + variant));
    stage_register(next[0], 1);
    stage_desc_tag[env.desc_prod] = 1;
    env.put_descriptors(next, env.desc_prod);
    env.write_reg(RegIrqEnable, IrqAbortDone);
    stage_abort(CtrlAbort);
    stage_wait_irq({what, ": ABORT_DONE"}, StageJobLimit, ok);
    if (!ok) return;
    env.check(env.slave.outstanding() == 0, $sformatf(
              "%s: %0d bursts outstanding at ABORT_DONE", what, env.slave.outstanding()));
    if (variant == 0) begin
      env.write_reg(RegDescProd, env.model.ring(env.desc_prod + 1));
      env.write_reg(RegCtrl, CtrlEnable);
    end else begin
      env.write_reg(RegCtrl, CtrlEnable);
      env.write_reg(RegDescProd, env.model.ring(env.desc_prod + 1));
    end
    done = env.sb.completions_ok - stage_done_first;
    env.check(stage_last_new_aw <= stage_abort_cycle + StageSlack, {
              what, ": write address offered after the abort"});
    // Scoring: the aborted job again, then the new one
    cons = env.model.ring(stage_first + done);
    env.sb.flush();
    env.model.run(cons, 2 - done);
    env.sb.expect_jobs(cons, 2 - done);
    env.desc_prod = env.model.ring(env.desc_prod + 1);
    stage_jobs++;
    target = env.sb.completions_ok + 2 - done;
    env.write_reg(RegIrqStatus, IrqAbortDone);
    stage_wait_done(what, target, ok);
    if (!ok) return;
    env.read_reg(RegIrqStatus, value);
    env.check(value == IrqCompletion, $sformatf("%s: IRQ_STATUS %h after the jobs", what, value));
    read_expect(RegDescCons, env.desc_prod, {what, ": DESC_CONS after the jobs"});
  end
endtask

// Two aborts back to back: a second ABORT write while the first runs, then one in
// the first cycle after ABORT_DONE
task t_stage_abort_twice(int shape);
  wme_desc jobs[$];
  wme_desc next[$];
  string what;
  bit ok;
  int done;
  bit [31:0] value;
  for (int variant = 0; variant < 2; variant++) begin
    what = $sformatf(
        "two aborts, %s, %s",
        variant ? "second at ABORT_DONE" : "second while aborting",
        stage_shape_name(
            shape + variant
        )
    );
    stage_begin(what);
    jobs.delete();
    jobs.push_back(stage_job(shape + variant, 64, 64));
    jobs.push_back(stage_job(shape + variant + 1, 32, 32));
    stage_submit(jobs);
    stage_wait_event(what, 0, int'(StageRef), 6, ok);
    if (!ok) return;
    stage_abort(CtrlAbort);
    if (variant == 0) begin
      env.write_reg(RegCtrl, CtrlAbort);
      read_expect(RegCtrl, CtrlAbort, {what, ": CTRL during the abort"});
      stage_check_abort(what, done);
    end else begin
      env.write_reg(RegIrqEnable, IrqAbortDone);
      stage_wait_irq({what, ": first ABORT_DONE"}, StageJobLimit, ok);
      if (!ok) return;
      env.write_reg(RegCtrl, CtrlAbort);
      stage_check_abort(what, done);
      // A third abort after the bit is clear must set it again
      env.write_reg(RegIrqEnable, IrqAbortDone);
      env.write_reg(RegCtrl, CtrlAbort);
      stage_wait_irq({what, ": third ABORT_DONE"}, 2000, ok);
      if (!ok) return;
      read_expect(RegStatus, 0, {what, ": STATUS after the third abort"});
      env.write_reg(RegIrqStatus, IrqAbortDone);
    end
    env.check(stage_last_new_ar <= stage_abort_cycle + StageSlack, {
              what, ": read address offered after the aborts"});
    next.delete();
    next.push_back(stage_next_job(shape + variant));
    stage_resume(what, next);
  end
endtask

// Read error on one read class: early, in the middle and on the last beat of the
// job's last read of that class, each with the job behind it scored
task t_stage_read_error_case(stage_kind_e kind, int position, bit [1:0] code, int shape);
  wme_desc jobs[$];
  wme_desc bad;
  wme_job_result r;
  string what;
  int count;
  int target;
  bit ok;
  bit [31:0] value;
  what = $sformatf(
      "%s error on %s, position %0d, %s",
      code == RespSlvErr ? "SLVERR" : "DECERR",
      kind.name(),
      position,
      stage_shape_name(
          shape
      )
  );
  stage_begin(what);
  // DECERR cases run on slow memory, so searches wait on window slots
  env.slave.read_latency = code == RespDecErr ? 900 : 300;
  env.slave.read_spread = code == RespDecErr ? 200 : 60;
  bad = stage_job(shape, 64, 48);
  jobs.push_back(bad);
  jobs.push_back(stage_next_job(shape));
  env.model.injected[env.desc_prod] = StatusReadError;
  stage_submit(jobs, 0);
  env.model.injected.delete();
  r = env.model.results[env.model.ring(stage_first)];
  case (kind)
    StageRef: count = int'(r.ref_bytes / 64);
    StageCur: count = int'(r.cur_bytes / 64);
    default:  count = int'(r.pred_bytes_min / 64);
  endcase
  stage_poison_kind = kind;
  stage_poison_tag = 0;
  stage_poison_code = code;
  stage_poison_by_addr = 0;
  stage_poison_last_only = 0;
  case (position)
    0: stage_poison_nth = 1;
    1: stage_poison_nth = (count + 1) / 2;
    default: begin
      stage_poison_last_only = 1;
      if (kind == StagePred) begin
        // The last record of the temporal field is needed by the last stripe alone
        stage_poison_by_addr = 1;
        stage_poison_addr = (maddr_t'(bad.temporal[0]) << 6) +
            maddr_t'(bad.blocks_x() * bad.blocks_y() - 1) * 64;
      end else begin
        stage_poison_nth = count;
      end
    end
  endcase
  stage_poison_armed = 1;
  env.write_reg(RegIrqEnable, IrqJobError);
  target = env.sb.completions_ok + 2;
  env.write_reg(RegDescProd, env.desc_prod);
  stage_wait_done(what, target, ok);
  if (!ok) return;
  env.check(
      stage_poison_fired, $sformatf(
      "%s: the read chosen for the error never came (%0d of %0d)", what, stage_poison_seen, count));
  env.wait_cycles(4);
  read_expect(RegStatus, 0, {what, ": STATUS"});
  read_expect(RegFaultStatus, 0, {what, ": FAULT_STATUS"});
  env.read_reg(RegIrqStatus, value);
  env.check(value == (IrqCompletion | IrqJobError), $sformatf("%s: IRQ_STATUS %h", what, value));
  env.check(vif.irq === 1'b1, {what, ": irq low with JOB_ERROR enabled and pending"});
  env.check_counters();
  env.write_reg(RegIrqStatus, 32'hF);
  env.write_reg(RegIrqEnable, 0);
  $display("stage: %s: error on the read at %h", what, stage_poison_fired_addr);
endtask

// Descriptor read error: a fault. The block halts; abort and INIT recover it and
// the ring runs again from entry zero.
task t_stage_desc_error_case(int position, bit [1:0] code, int shape);
  wme_desc jobs[$];
  wme_desc next[$];
  string what;
  int job;
  int half;
  int done;
  int done_at_fault;
  int target;
  bit ok;
  bit [31:0] value;
  maddr_t where;
  job = position;
  half = position == 0 ? 0 : 1;
  what = $sformatf(
      "%s on descriptor %0d burst %0d%s, %s",
      code == RespSlvErr ? "SLVERR" : "DECERR",
      job,
      half,
      position == 2 ? " last beat" : "",
      stage_shape_name(
          shape
      )
  );
  stage_begin(what);
  for (int k = 0; k < 3; k++) jobs.push_back(stage_job(shape + k, 48, 32));
  where = env.desc_base + maddr_t'(env.model.ring(env.desc_prod + job)) * 128 + 64 * half;
  stage_poison_kind = StageDesc;
  stage_poison_tag = StageAnyTag;
  stage_poison_code = code;
  stage_poison_by_addr = 1;
  stage_poison_addr = where;
  stage_poison_last_only = position == 2;
  stage_poison_armed = 1;
  env.write_reg(RegIrqEnable, IrqFault);
  stage_submit(jobs);
  stage_wait_irq({what, ": FAULT"}, StageJobLimit, ok);
  if (!ok) return;
  env.check(stage_poison_fired, {what, ": the descriptor read chosen for the error never came"});
  done_at_fault = env.sb.completions_ok - stage_done_first;
  env.wait_cycles(3000);
  done = env.sb.completions_ok - stage_done_first;
  env.check(done == done_at_fault && done <= job, $sformatf(
            "%s: %0d completions at the fault, %0d after", what, done_at_fault, done));
  env.check(stage_last_new_desc_ar <= stage_poison_beat_cycle + StageSlack, $sformatf(
            "%s: descriptor read offered %0d cycles after the error",
            what,
            longint'(stage_last_new_desc_ar) - longint'(stage_poison_beat_cycle)
            ));
  env.read_reg(RegStatus, value);
  env.check(value[1] == 1'b1, $sformatf("%s: HALTED clear (STATUS %h)", what, value));
  read_expect(RegFaultStatus, 32'h1 | (32'(code) << 2), {what, ": FAULT_STATUS"});
  read_expect(RegFaultAddrLo, where[31:0], {what, ": FAULT_ADDR_LO"});
  read_expect(RegFaultAddrHi, {24'd0, where[39:32]}, {what, ": FAULT_ADDR_HI"});
  read_expect(RegDescCons, env.model.ring(stage_first + done), {what, ": DESC_CONS after fault"});
  read_expect(RegCmplProd, (stage_cmpl_first + done) % env.cmpl_size, {
              what, ": CMPL_PROD after fault"});
  env.read_reg(RegIrqStatus, value);
  env.check(value[3] == 1'b1 && value[1] == 1'b0, $sformatf(
            "%s: IRQ_STATUS %h after the fault", what, value));

  // Recovery
  env.write_reg(RegIrqEnable, IrqAbortDone);
  stage_abort(CtrlAbort);
  stage_wait_irq({what, ": ABORT_DONE"}, StageJobLimit, ok);
  if (!ok) return;
  env.check(env.slave.outstanding() == 0, {what, ": bursts outstanding at ABORT_DONE"});
  env.wait_cycles(4);
  read_expect(RegStatus, StHalted, {what, ": STATUS after the abort"});
  env.write_reg(RegCtrl, CtrlInit);
  read_expect(RegStatus, 0, {what, ": STATUS after INIT"});
  read_expect(RegFaultStatus, 0, {what, ": FAULT_STATUS after INIT"});
  read_expect(RegFaultAddrLo, 0, {what, ": FAULT_ADDR_LO after INIT"});
  read_expect(RegFaultAddrHi, 0, {what, ": FAULT_ADDR_HI after INIT"});
  read_expect(RegDescCons, 0, {what, ": DESC_CONS after INIT"});
  read_expect(RegCmplProd, 0, {what, ": CMPL_PROD after INIT"});
  env.write_reg(RegIrqStatus, 32'hF);

  // The ring from entry zero with new jobs
  env.sb.flush();
  env.write_reg(RegCmplCons, 0);
  env.write_reg(RegDescProd, 0);
  env.desc_prod = 0;
  env.cmpl_cons = 0;
  env.clear_counters();
  stage_zero();
  stage_first = 0;
  stage_cmpl_first = 0;
  stage_done_first = env.sb.completions_ok;
  stage_jobs = 0;
  env.enable();
  next.push_back(stage_next_job(shape));
  next.push_back(stage_job(shape + 1, 32, 32));
  target = env.sb.completions_ok + 2;
  stage_submit(next);
  stage_wait_done(what, target, ok);
  if (!ok) return;
  env.check_counters();
  env.read_reg(RegIrqStatus, value);
  env.check(value == IrqCompletion, $sformatf("%s: IRQ_STATUS %h after INIT", what, value));
endtask

// Sweeps
task t_stage_abort(stage_point_e point);
  int nth[4];
  stage_start();
  case (point)
    StagePtDesc: nth = '{1, 2, 3, 5};
    StagePtPred: nth = '{1, 2, 4, 1};
    StagePtFill: nth = '{1, 4, 12, 30};
    StagePtSlots: begin
      env.slave.read_latency = 900;
      env.slave.read_spread = 200;
      nth = '{1, 2, 3, 2};
    end
    StagePtBipred: nth = '{1, 3, 6, 2};
    StagePtWStall: nth = '{1, 4, 9, 2};
    StagePtBHold: nth = '{1, 5, 2, 8};
    StagePtQueued: nth = '{1, 3, 1, 6};
    default: nth = '{1, 1, 1, 1};
  endcase
  for (int shape = 0; shape < 4; shape++) begin
    t_stage_abort_case(point, shape + (point == StagePtBipred ? 1 : 0), nth[shape]);
    if (env.tally.failed != 0) return;
  end
endtask

task t_stage_read_errors(stage_kind_e kind);
  stage_start();
  for (int position = 0; position < 3; position++) begin
    for (int code = 0; code < 2; code++) begin
      t_stage_read_error_case(kind, position, code ? RespDecErr : RespSlvErr, 2 * position + code);
      if (env.tally.failed != 0) return;
    end
  end
endtask

task t_stage_desc_errors();
  stage_start();
  for (int position = 0; position < 3; position++) begin
    for (int code = 0; code < 2; code++) begin
      t_stage_desc_error_case(position, code ? RespDecErr : RespSlvErr, position + code);
      if (env.tally.failed != 0) return;
    end
  end
endtask

task run_stages(string name, output bit found);
  found = 1;
  case (name)
    "stage_abort_desc": t_stage_abort(StagePtDesc);
    "stage_abort_pred": t_stage_abort(StagePtPred);
    "stage_abort_fill": t_stage_abort(StagePtFill);
    "stage_abort_slots": t_stage_abort(StagePtSlots);
    "stage_abort_bipred": t_stage_abort(StagePtBipred);
    "stage_abort_wstall": t_stage_abort(StagePtWStall);
    "stage_abort_bhold": t_stage_abort(StagePtBHold);
    "stage_abort_cmpl_aw": t_stage_abort(StagePtCmplAw);
    "stage_abort_cmpl_w": t_stage_abort(StagePtCmplW);
    "stage_abort_cmpl_b": t_stage_abort(StagePtCmplB);
    "stage_abort_queued": t_stage_abort(StagePtQueued);
    "stage_abort_idle": begin
      stage_start();
      t_stage_abort_idle(0);
    end
    "stage_abort_nojob": begin
      stage_start();
      t_stage_abort_nojob(1);
    end
    "stage_abort_doorbell": begin
      stage_start();
      t_stage_abort_doorbell(2);
    end
    "stage_abort_twice": begin
      stage_start();
      t_stage_abort_twice(0);
    end
    "stage_rderr_ref": t_stage_read_errors(StageRef);
    "stage_rderr_cur": t_stage_read_errors(StageCur);
    "stage_rderr_pred": t_stage_read_errors(StagePred);
    "stage_rderr_desc": t_stage_desc_errors();
    default: found = 0;
  endcase
endtask
