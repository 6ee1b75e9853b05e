// Job order, producer chains and groups

// Plain 32x32 job of one group and layer
function wme_desc order_job(int group, int layer, int pan_x, int pan_y, int refs = 1);
  wme_desc d;
  d = p_job(32, 32, pan_x, pan_y, refs);
  d.group = group;
  d.layer = layer;
  return d;
endfunction

function wme_job_result order_result(int index);
  return env.model.results[env.model.ring(index)];
endfunction

// Model outcome of one job, against what the test was written for
function void order_expect(int index, int reason, bit [7:0] status, string what);
  wme_job_result r;
  r = order_result(index);
  env.check(r.reason == reason && r.status == status, $sformatf(
            "%s: model gives entry %0d reason %0d status %02x, the test expects %0d and %02x",
            what,
            r.index,
            r.reason,
            r.status,
            reason,
            status
            ));
endfunction

// Submits jobs and waits for them, failing after OrderLimit cycles instead of hanging
localparam int OrderLimit = 200000;

bit order_stuck;

task order_run(wme_desc jobs[$]);
  int target;
  target = env.sb.completions_ok + jobs.size();
  env.submit(jobs);
  order_wait(target);
endtask

// Later phases are skipped once the block stops completing
task order_wait(int target);
  bit [31:0] cons;
  int written[int];
  env.wait_completions(target, OrderLimit);
  if (env.sb.completions_ok >= target) return;
  order_stuck = 1;
  env.read_reg(RegDescCons, cons);
  $display("order: stuck with DESC_CONS %0d, %0d completions", cons, env.sb.completions_ok);
  foreach (env.sb.rec_writes[addr]) begin
    if (env.sb.rec_writes[addr].size() > 0 && env.sb.rec_job.exists(addr))
      written[env.sb.rec_job[addr].index]++;
  end
  foreach (written[index])
    $display("order: entry %0d has %0d records written", index, written[index]);
endtask

task order_run_one(wme_desc d);
  wme_desc jobs[$];
  jobs.push_back(d);
  order_run(jobs);
endtask

// Entry p (group 1, layer 2) names p+2 (group 1, layer 0) across p+1 (group 2), so the
// groups are not one run and p fails; with p+1 in group 1 the same ring runs
task t_order_groups();
  wme_desc jobs[$];
  int first;
  env.bring_up();
  for (int split = 1; split >= 0; split--) begin
    jobs.delete();
    first = env.desc_prod;
    jobs.push_back(order_job(1, 2, 2, 1));
    jobs.push_back(order_job(split ? 2 : 1, 0, -1, 2));
    jobs.push_back(order_job(1, 0, 1, -2));
    chain(jobs[0], jobs[2], 2);
    jobs[0].layer = 2;
    jobs[0].level_cplus = 1;
    order_run(jobs);
    if (order_stuck) return;
    order_expect(first, split ? 12 : 0, split ? StatusValid | StatusInvalid : StatusValid,
                 split ? "groups 1, 2, 1" : "groups 1, 1, 1");
    order_expect(first + 1, 0, StatusValid, "middle entry");
    order_expect(first + 2, 0, StatusValid, "producer");
  end
  // A fourth job behind them still runs
  order_run_one(order_job(3, 0, 0, 0));
endtask

// Negative offsets to entries not fetched since reset or INIT name another group
task t_order_history();
  wme_desc jobs[$];
  wme_desc d;
  wme_desc ghost;
  bit [31:0] w[32];
  env.bring_up(4, 64);

  // Entry 3 holds a descriptor of group 0 that was never fetched
  ghost = order_job(0, 3, 0, 0);
  ghost.pack(w);
  for (int i = 0; i < 32; i++) env.sw_write32(env.desc_base + 3 * 128 + maddr_t'(4 * i), w[i]);
  d = order_job(0, 0, 1, 1);
  add_temporal(d, 4, -4);
  d.temporal_prod[0] = 8'hFF;
  order_run_one(d);
  if (order_stuck) return;
  order_expect(0, 0, StatusValid, "offset -1 to an entry never fetched");

  // Entries 1 to 3: entry 2 names entry 1 of the same group and layer, so it fails
  jobs.push_back(order_job(5, 1, 2, 0));
  d = order_job(5, 1, -1, 1);
  add_temporal(d, 0, 0);
  d.temporal_prod[0] = 8'hFF;
  jobs.push_back(d);
  jobs.push_back(order_job(5, 1, 0, 2));
  order_run(jobs);
  if (order_stuck) return;
  order_expect(2, 12, StatusValid | StatusInvalid, "offset -1 to a fetched entry");

  // After INIT, offset -1 from entry 0 names entry 3 (group 5, layer 1), now forgotten
  env.write_reg(RegCtrl, 0);
  env.wait_status_clear(StBusy);
  env.write_reg(RegCtrl, CtrlInit);
  read_expect(RegDescCons, 0, "DESC_CONS after INIT");
  read_expect(RegCmplProd, 0, "CMPL_PROD after INIT");
  env.write_reg(RegCmplCons, 0);
  env.cmpl_cons = 0;
  env.model.init();
  env.enable();
  d = order_job(5, 1, 1, -1);
  add_temporal(d, 0, 0);
  d.temporal_prod[0] = 8'hFF;
  order_run_one(d);
  if (order_stuck) return;
  order_expect(0, 0, StatusValid, "offset -1 to an entry fetched before INIT");
  order_run_one(order_job(5, 2, 0, 1));
endtask

// Ring p (layer 2) names p+1 (+1), p+1 (layer 1) names p+4 (+3) and p+3 (layer 3)
// names p (-3). The table fills with p to p+3, so p fails with reason 12 and p+3
// reports source failed; the rest run once p+4 is fetched.
task t_order_full_table();
  wme_desc jobs[$];
  int first;
  env.bring_up();
  first = env.desc_prod;
  for (int k = 0; k < 5; k++) jobs.push_back(order_job(4, 0, k - 2, 2 - k));
  chain(jobs[1], jobs[4], 3);
  chain(jobs[0], jobs[1], 1);
  chain(jobs[3], jobs[0], -3);
  order_run(jobs);
  if (order_stuck) return;
  order_expect(first, 12, StatusValid | StatusInvalid, "oldest of a full table");
  order_expect(first + 1, 0, StatusValid, "producer of the failed job");
  order_expect(first + 2, 0, StatusValid, "independent job");
  order_expect(first + 3, 0, StatusValid | StatusSourceFailed, "consumer of the failed job");
  order_expect(first + 4, 0, StatusValid, "last producer");
  read_expect(RegDescCons, env.model.ring(first + 5), "DESC_CONS");
  order_run_one(order_job(5, 0, 1, 1));
endtask

// Producer not yet submitted: the consumer waits, then runs once the entry is there
task t_order_wait();
  wme_desc upper;
  wme_desc lower;
  bit [31:0] value;
  int first;
  env.bring_up();
  first = env.desc_prod;
  lower = order_job(6, 0, 3, -1);
  upper = order_job(6, 0, 2, 1);
  chain(upper, lower, 1);
  env.submit_one(upper);
  env.wait_cycles(6000);
  env.check(env.sb.completions_ok == 0, "consumer completed before its producer was submitted");
  env.read_reg(RegStatus, value);
  env.check(value[0], "BUSY clear while the consumer waits");
  read_expect(RegCmplProd, 0, "CMPL_PROD while the consumer waits");
  env.submit_one(lower);
  order_wait(2);
  if (order_stuck) return;
  order_expect(first, 0, StatusValid, "consumer after the wait");
  order_expect(first + 1, 0, StatusValid, "producer submitted later");
  order_run_one(order_job(7, 0, -2, 0));
endtask

// Producer p+1 fails late in its run, on the reads of its last current block or on
// its last record write. Consumer p needs only the producer's top block row, so it
// can finish first, but its entry must wait for the producer's status.
task t_order_late_error();
  wme_desc upper;
  wme_desc lower;
  wme_desc jobs[$];
  wme_range bad;
  int first;
  int last;
  env.bring_up();
  env.slave.aw_ready_pct = 40;
  for (int write_side = 0; write_side < 2; write_side++) begin
    jobs.delete();
    first = env.desc_prod;
    lower = p_job(64, 64, 2 - write_side, 1);
    lower.group = 2 + write_side;
    upper = p_job(16, 16, 1, write_side);
    chain(upper, lower, 1);
    // Only the top block row of the producer is needed
    upper.pos_scale_x = 4096;
    upper.pos_scale_y = 4096;
    bad = new();
    bad.resp = RespSlvErr;
    if (write_side) begin
      last   = lower.blocks_x() * lower.blocks_y() - 1;
      bad.lo = (maddr_t'(lower.record[0]) << 6) + maddr_t'(64 * last);
      env.slave.write_errors.push_back(bad);
    end else begin
      bad.lo = (maddr_t'(lower.cur_a) << 6) + maddr_t'((64 / 4 - 1) * lower.stride * 64 + 3 * 64);
      env.slave.read_errors.push_back(bad);
    end
    bad.hi = bad.lo + 63;
    env.model.injected[env.model.ring(first+1)] = write_side ? StatusWriteError : StatusReadError;
    jobs.push_back(upper);
    jobs.push_back(lower);
    order_run(jobs);
    if (order_stuck) return;
    env.slave.read_errors.delete();
    env.slave.write_errors.delete();
    env.model.injected.delete();
    order_expect(first, 0, StatusValid | StatusSourceFailed, "consumer of a failing producer");
    order_expect(first + 1, 0, StatusValid | (write_side ? StatusWriteError : StatusReadError),
                 "producer with a late error");
  end
  order_run_one(p_job(32, 16, 1, 1));
endtask

// Copy of a result that hides one search from the scoreboard's record check
// Source failed is not passed on: e2 takes it from the invalid e0, and e1, which
// names e2 by a positive offset, reports none
task t_order_chain_failed();
  wme_desc jobs[$];
  int first;
  env.bring_up();
  first = env.desc_prod;
  jobs.push_back(order_job(6, 0, 1, -1));
  jobs.push_back(order_job(6, 2, -2, 1));
  jobs.push_back(order_job(6, 1, 2, 2));
  jobs[0].range_y = 30;
  chain(jobs[1], jobs[2], 1);
  chain(jobs[2], jobs[0], -2);
  order_run(jobs);
  if (order_stuck) return;
  order_expect(first, 4, StatusValid | StatusInvalid, "invalid producer");
  order_expect(first + 1, 0, StatusValid, "consumer of a source-failed producer");
  order_expect(first + 2, 0, StatusValid | StatusSourceFailed, "consumer of the invalid job");
  order_run_one(order_job(7, 0, 1, 1));
endtask

function wme_job_result order_hide(wme_job_result r, int search);
  wme_job_result view;
  view = new r;
  view.search[search] = new r.search[search];
  view.search[search].present = 0;
  return view;
endfunction

// Entry p (layer 1) names p+1 (+1) as producer, and both write field F (p's list 0
// and p+1's list 1). p+1 starts first, so F ends up with p's records. The scoreboard
// pairs record writes with jobs in completion order, so F is checked here instead.
task t_order_same_field();
  wme_desc jobs[$];
  wme_desc upper;
  wme_desc lower;
  wme_job_result r[2];
  wme_write_burst writes[$];
  maddr_t addr;
  bit [31:0] field;
  int first;
  int blocks;
  int differ;
  int starts;
  env.bring_up();
  env.slave.aw_ready_pct = 50;
  first = env.desc_prod;
  lower = p_job(32, 32, 3, -2, 2);
  lower.group = 3;
  upper = p_job(32, 32, -2, 1);
  chain(upper, lower, 1);
  field = lower.record[1];
  upper.record[0] = field;
  jobs.push_back(upper);
  jobs.push_back(lower);
  env.put_descriptors(jobs, first);
  env.model.run(first, 2);
  r[0] = order_result(first);
  r[1] = order_result(first + 1);
  env.sb.expected.push_back(order_hide(r[0], 0));
  env.sb.expected.push_back(order_hide(r[1], 1));
  for (int k = 0; k < 2; k++) begin
    for (int s = 0; s < 4; s++) begin
      if (!r[k].search[s].present) continue;
      for (int b = 0; b < r[k].bw * r[k].bh; b++) env.sb.rec_job[r[k].record_addr(s, b)] = r[k];
    end
  end
  env.desc_prod = env.model.ring(first + 2);
  env.submitted += 2;
  env.write_reg(RegDescProd, env.desc_prod);
  order_wait(2);
  if (order_stuck) return;

  starts = env.model.start_log.size();
  env.check(starts >= 2 && env.model.start_log[starts-2] == r[1].index &&
            env.model.start_log[starts-1] == r[0].index, "model does not start the producer first");
  order_expect(first, 0, StatusValid, "consumer writing F");
  order_expect(first + 1, 0, StatusValid, "producer writing F");
  blocks = r[0].bw * r[0].bh;
  differ = 0;
  for (int b = 0; b < blocks; b++) begin
    addr = r[0].record_addr(0, b);
    if (r[0].search[0].rec[b] != r[1].search[1].rec[b]) differ++;
    writes.delete();
    if (env.sb.rec_writes.exists(addr)) writes = env.sb.rec_writes[addr];
    env.check(writes.size() == 2, $sformatf(
              "block %0d of F: %0d writes, expected 2", b, writes.size()));
    if (writes.size() == 2) begin
      env.check(writes[0].data == r[1].search[1].rec[b], $sformatf(
                "block %0d of F: first write is not the producer's record", b));
      env.check(writes[1].data == r[0].search[0].rec[b], $sformatf(
                "block %0d of F: last write is not the consumer's record", b));
    end
    env.check(env.mem.read512(addr) == r[0].search[0].rec[b], $sformatf(
              "block %0d of F in memory is not the later-starting job's record", b));
    env.sb.rec_writes.delete(addr);
  end
  env.check(differ > 0, "records of the two jobs on F are equal, the test cannot tell them apart");
  order_run_one(p_job(32, 16, 0, 1));
endtask

// Filter lengths 0 and 1 use no taps, so every half sample is zero. On a dark
// current picture the zero samples win and the quarter pass averages them.
task t_order_short_filter();
  wme_desc d;
  wme_picture dark;
  int lengths[4] = '{0, 1, 1, 0};
  int shifts[4] = '{5, 0, 6, 3};
  env.bring_up();
  for (int k = 0; k < 8; k++) begin
    // The coverage build takes no unpacked array through ?:
    if (k % 2 != 0) env.set_filter(TapsHevc, shifts[k%4], lengths[k%4]);
    else env.set_filter(TapsH264, shifts[k%4], lengths[k%4]);
    d = p_job(48, 32, 1 + k % 4, 2 - k % 4);
    d.frac_enable = 1;
    d.refine_x = 2;
    d.refine_y = 2;
    if (k % 4 >= 2) add_temporal(d, 6 - 4 * k, 2 * k - 3);
    if (k >= 4) begin
      dark = env.new_picture(d.width, d.height);
      env.fill_flat(dark, 2 * k - 7);
      d.cur_a = dark.base;
    end
    order_run_one(d);
    if (order_stuck) return;
  end
  env.set_filter(TapsH264, 5, 6);
  d = p_job(32, 32, 1, 1);
  d.frac_enable = 1;
  order_run_one(d);
endtask

task run_order(string name, output bit found);
  found = 1;
  case (name)
    "order_chain_failed": t_order_chain_failed();
    "order_groups": t_order_groups();
    "order_history": t_order_history();
    "order_full_table": t_order_full_table();
    "order_wait": t_order_wait();
    "order_late_error": t_order_late_error();
    "order_same_field": t_order_same_field();
    "order_short_filter": t_order_short_filter();
    default: found = 0;
  endcase
endtask
