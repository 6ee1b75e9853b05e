// Counter clears, table-read faults and small aggregating pictures, checked at the ports

// Handshakes seen at the master port and the CTRL writes seen at the register port
longint unsigned port_w_cycle[$];
longint unsigned port_r_cycle[$];
maddr_t port_r_addr[$];
bit [1:0] port_r_resp[$];
maddr_t port_ar_addr[$];
longint unsigned port_ar_cycle[$];
maddr_t port_id_addr[64];
longint unsigned port_ctrl_aw_cycle[$];
longint unsigned port_ctrl_w_cycle[$];
bit port_write_done;

// Reader of each address range: 0 references, 1 current pictures, 2 predictor
// sources, 3 descriptors and tables, the order of the read counters
maddr_t port_lo[$];
maddr_t port_hi[$];
int port_kind[$];

function void port_clear();
  port_w_cycle.delete();
  port_r_cycle.delete();
  port_r_addr.delete();
  port_r_resp.delete();
  port_ar_addr.delete();
  port_ar_cycle.delete();
  port_ctrl_aw_cycle.delete();
  port_ctrl_w_cycle.delete();
endfunction

// W beats with a non-zero strobe, R beats with the address of their burst, and every
// AR presentation once, from the cycle its ARVALID rises
task port_watch();
  bit ar_held;
  ar_held = 0;
  forever begin
    @(posedge vif.clk);
    if (vif.rst_n !== 1'b1) begin
      ar_held = 0;
      continue;
    end
    if (vif.mem_req.ar_valid && !ar_held) begin
      port_ar_addr.push_back(maddr_t'(vif.mem_req.ar.addr));
      port_ar_cycle.push_back(vif.cycle);
    end
    ar_held = vif.mem_req.ar_valid && !vif.mem_rsp.ar_ready;
    if (vif.mem_req.ar_valid && vif.mem_rsp.ar_ready)
      port_id_addr[int'(vif.mem_req.ar.id)] = maddr_t'(vif.mem_req.ar.addr);
    if (vif.mem_rsp.r_valid && vif.mem_req.r_ready) begin
      port_r_cycle.push_back(vif.cycle);
      port_r_addr.push_back(port_id_addr[int'(vif.mem_rsp.r.id)]);
      port_r_resp.push_back(vif.mem_rsp.r.resp);
    end
    if (vif.mem_req.w_valid && vif.mem_rsp.w_ready && vif.mem_req.w.strb != '0)
      port_w_cycle.push_back(vif.cycle);
    if (vif.reg_req.aw_addr == RegCtrl) begin
      if (vif.reg_req.aw_valid && vif.reg_rsp.aw_ready) port_ctrl_aw_cycle.push_back(vif.cycle);
      if (vif.reg_req.w_valid && vif.reg_rsp.w_ready) port_ctrl_w_cycle.push_back(vif.cycle);
    end
  end
endtask

function void port_range(bit [31:0] unit, int bytes, int kind);
  port_lo.push_back(maddr_t'(unit) << 6);
  port_hi.push_back((maddr_t'(unit) << 6) + maddr_t'(bytes) - 1);
  port_kind.push_back(kind);
endfunction

function int port_kind_of(maddr_t addr);
  foreach (port_lo[i]) if (addr >= port_lo[i] && addr <= port_hi[i]) return port_kind[i];
  return -1;
endfunction

function void port_job_ranges(wme_desc d);
  int bytes;
  bytes = ((d.height + 3) / 4) * d.stride * 64;
  port_range(d.cur_a, bytes, 1);
  for (int s = 0; s < 4; s++) begin
    if (!d.present(s)) continue;
    port_range(d.ref_pic[s], bytes, 0);
    if (d.pred_enable[7]) port_range(d.temporal[s], d.blocks_x() * d.blocks_y() * 64, 2);
  end
endfunction

// Bytes of every counter from the beats at the port after cycle t
function void port_expected(longint unsigned t, output longint unsigned bytes[5],
                            output int unknown);
  int kind;
  foreach (bytes[i]) bytes[i] = 0;
  unknown = 0;
  foreach (port_r_cycle[i]) begin
    if (port_r_cycle[i] <= t) continue;
    kind = port_kind_of(port_r_addr[i]);
    if (kind < 0) unknown++;
    else bytes[kind] += 16;
  end
  foreach (port_w_cycle[i]) if (port_w_cycle[i] > t) bytes[4] += 16;
endfunction

task port_check_counters(string what, longint unsigned t);
  string names[5] = '{"RD_REF", "RD_CUR", "RD_PRED", "RD_DESC", "WR"};
  longint unsigned expected[5];
  longint unsigned value;
  int unknown;
  port_expected(t, expected, unknown);
  env.check(unknown == 0, $sformatf("%s: %0d read beats at no known address", what, unknown));
  for (int i = 0; i < 5; i++) begin
    env.read_counter(RegRdRef + 12'(8 * i), value);
    env.check(value == expected[i], $sformatf(
              "%s: %s expected %0d, seen %0d", what, names[i], expected[i], value));
  end
endtask

// Handshake cycles of one port relative to t, for the log
function string port_relative(bit reads, longint unsigned t, longint unsigned from);
  string text;
  text = "";
  if (reads) begin
    foreach (port_r_cycle[i])
      if (port_r_cycle[i] >= from)
        text = {text, $sformatf(" %0d", longint'(port_r_cycle[i]) - longint'(t))};
  end else begin
    foreach (port_w_cycle[i])
      if (port_w_cycle[i] >= from)
        text = {text, $sformatf(" %0d", longint'(port_w_cycle[i]) - longint'(t))};
  end
  return text;
endfunction

function int port_beats_at(bit reads, longint unsigned cycle);
  int n;
  n = 0;
  if (reads) begin
    foreach (port_r_cycle[i]) if (port_r_cycle[i] == cycle) n++;
  end else begin
    foreach (port_w_cycle[i]) if (port_w_cycle[i] == cycle) n++;
  end
  return n;
endfunction

function int port_beats_after(bit reads, longint unsigned cycle);
  int n;
  n = 0;
  if (reads) begin
    foreach (port_r_cycle[i]) if (port_r_cycle[i] > cycle) n++;
  end else begin
    foreach (port_w_cycle[i]) if (port_w_cycle[i] > cycle) n++;
  end
  return n;
endfunction

function bit presented_at(longint unsigned cycle);
  foreach (port_ar_cycle[i]) if (port_ar_cycle[i] == cycle) return 1;
  return 0;
endfunction

function int due_reads();
  int n;
  n = 0;
  foreach (env.slave.reads[i]) if (env.slave.reads[i].due <= vif.cycle) n++;
  return n;
endfunction

// Stall flags are changed half a cycle ahead, so that the slave sees them at the
// next edge and the port changes in the cycle after it
function void set_stall(bit reads, bit value);
  if (reads) env.slave.r_stall = value;
  else env.slave.w_stall = value;
endfunction

// One clear against the beats of one port. Beats are held back until there is a
// backlog, then the port's WREADY or RVALID is let high for cycles start + offset to
// start + offset + length - 1, while the CTRL write is presented from cycle start.
// The other port stays stopped, so every counter can be checked once both are.
task clear_point(bit reads, int offset, int length, output longint unsigned t,
                 output bit straddled);
  longint unsigned start;
  longint unsigned limit;
  longint first;
  string what;
  what = $sformatf("clear against %s beats, offset %0d, length %0d", reads ? "R" : "W",
                   offset, length);

  // Backlog
  env.slave.w_stall = 1;
  if (reads) env.slave.r_stall = 1;
  limit = vif.cycle + 20000;
  @(negedge vif.clk);
  if (reads) while (due_reads() < 8 && vif.cycle < limit) @(negedge vif.clk);
  else while (!vif.mem_req.w_valid && vif.cycle < limit) @(negedge vif.clk);
  env.check(vif.cycle < limit, {what, ": no backlog of beats to release"});
  if (!reads) env.wait_cycles(40);
  env.slave.r_stall = 1;
  env.wait_cycles(8);

  // Clear and release
  port_clear();
  port_write_done = 0;
  @(negedge vif.clk);
  start = vif.cycle + 8;
  first = longint'(start) + offset;
  while (!port_write_done || longint'(vif.cycle) < first + length + 2) begin
    if (vif.cycle == start)
      fork
        begin
          env.lite.write(RegCtrl, CtrlEnable | CtrlClearCounters);
          port_write_done = 1;
        end
      join_none
    if (longint'(vif.cycle) + 1 == first) set_stall(reads, 0);
    if (longint'(vif.cycle) + 1 == first + length) set_stall(reads, 1);
    @(negedge vif.clk);
  end

  // Counters once both ports are quiet
  env.wait_cycles(8);
  t = 0;
  straddled = 0;
  env.check(port_ctrl_aw_cycle.size() == 1 && port_ctrl_w_cycle.size() == 1, $sformatf(
            "%s: %0d address and %0d data handshakes of the CTRL write", what,
            port_ctrl_aw_cycle.size(), port_ctrl_w_cycle.size()));
  if (port_ctrl_aw_cycle.size() == 0) return;
  t = port_ctrl_aw_cycle[0];
  env.check(port_ctrl_w_cycle.size() > 0 && port_ctrl_w_cycle[0] == t, {
            what, ": CTRL address and data accepted in different cycles"});
  $display("counter clear: %s: clear at cycle %0d (%0d after start), beats at%s", what, t,
           t - start, port_relative(reads, t, start - 20));
  port_check_counters(what, t);
  straddled = port_beats_at(reads, t - 2) > 0 && port_beats_at(reads, t - 1) > 0 &&
      port_beats_at(reads, t) > 0 && port_beats_after(reads, t) == 1;
  env.slave.w_stall = 0;
  env.slave.r_stall = 0;
endtask

// Clears in the middle of record writes and of read streams, swept against the
// beats around the CTRL write, then every counter once the jobs are done
task t_counter_clear();
  wme_desc jobs[$];
  wme_desc d;
  longint unsigned t;
  bit straddled;
  bit straddled_seen[2];
  int lengths[3] = '{1, 4, 7};
  int target;
  env.bring_up();
  env.slave.read_latency = 40;
  env.slave.read_spread = 0;
  env.slave.ar_ready_pct = 100;
  env.slave.aw_ready_pct = 100;
  env.slave.w_ready_pct = 100;
  port_lo.delete();
  port_hi.delete();
  port_kind.delete();
  port_range(32'(env.desc_base >> 6), 128 * env.desc_size, 3);
  for (int k = 0; k < 8; k++) begin
    d = p_job(96, 64, k - 3, 2 - k % 3, 2);
    add_temporal(d, 6 - 2 * k, k - 4);
    port_job_ranges(d);
    jobs.push_back(d);
  end
  fork
    port_watch();
  join_none
  target = env.sb.completions_ok + jobs.size();
  env.submit(jobs);
  env.wait_cycles(1000);

  straddled_seen = '{0, 0};
  for (int reads = 0; reads < 2; reads++)
  foreach (lengths[i])
  for (int offset = -6; offset <= 2; offset++) begin
    clear_point(reads, offset, lengths[i], t, straddled);
    if (straddled) straddled_seen[reads] = 1;
    env.wait_cycles(100);
  end
  env.check(straddled_seen[0],
            "no clear with W beats in the two cycles before it, in its own and one after it");
  env.check(straddled_seen[1],
            "no clear with R beats in the two cycles before it, in its own and one after it");

  env.wait_completions(target);
  env.wait_cycles(50);
  port_check_counters("after the jobs", t);
endtask

// Three jobs of one table burst each behind one doorbell, the first job's table read
// answered with SLVERR d cycles late, for every d up to 47. Once the first error beat
// is accepted in cycle e, the fault is taken in e + 2 and no descriptor or table read
// is requested after it. A read requested by then is presented from e + 3 on, behind
// at most one other queued read, and ARREADY is always high here, so the read ahead
// leaves in its own first cycle: a descriptor or table read may first show in e + 3,
// or in e + 4 behind a read shown in e + 3, and never later. A job behind the fault
// may run only when its descriptor and table had returned by e + 2.
task t_table_fault_sweep();
  int lists[4][$];
  wme_desc jobs[$];
  wme_desc d;
  wme_range range;
  wme_job_result r;
  maddr_t fault;
  maddr_t table_addr[3];
  maddr_t desc_lo;
  maddr_t desc_hi;
  maddr_t addr;
  wme_write_burst wb;
  longint unsigned e;
  longint unsigned done;
  bit [31:0] value;
  bit found;
  int written;
  int total;
  int late;
  string what;
  string seen;
  fork
    port_watch();
  join_none
  for (int delay = 0; delay < 48; delay++) begin
    what = $sformatf("table fault, %0d cycles late", delay);
    env.bring_up();
    env.slave.read_latency = 20;
    env.slave.read_spread = 0;
    env.slave.read_in_order = 1;
    env.slave.read_whole_bursts = 1;
    env.slave.ar_ready_pct = 100;
    env.slave.aw_ready_pct = 100;
    env.slave.w_ready_pct = 100;
    env.slave.log_on = 1;
    env.slave.read_log.delete();
    env.slave.write_log.delete();
    env.slave.read_errors.delete();
    env.sb.ignore_unknown = 1;
    env.write_reg(RegIrqEnable, IrqFault);

    new_gop(32, 16);
    lists[0] = '{0, -8};
    jobs.delete();
    for (int k = 0; k < 3; k++) begin
      d = refs_job(4, -1, lists);
      put_table(d, lists);
      table_addr[k] = maddr_t'(d.search_table) << 6;
      jobs.push_back(d);
    end
    fault = table_addr[0];
    range = new();
    range.resp = RespSlvErr;
    range.lo = fault;
    range.hi = fault + 63;
    range.delay = delay;
    env.slave.read_errors.push_back(range);
    desc_lo = env.desc_base;
    desc_hi = env.desc_base + maddr_t'(128 * env.desc_size) - 1;

    port_clear();
    env.submit(jobs);
    for (int k = 0; k < 3; k++)
      env.check(result_at(k).reason == 0 && result_at(k).table_read, $sformatf(
                "%s: model gives job %0d reason %0d, table read %0d", what, k,
                result_at(k).reason, result_at(k).table_read));
    env.wait_status_set(StHalted, 20000);
    env.wait_cycles(1500);

    // First error beat of the faulting burst
    found = 0;
    e = 0;
    foreach (port_r_cycle[i])
      if (!found && port_r_addr[i] == fault && port_r_resp[i] == RespSlvErr) begin
        found = 1;
        e = port_r_cycle[i];
      end
    env.check(found, {what, ": no error beat of the table burst seen"});

    // Descriptor and table reads presented at the port, relative to e
    late = 0;
    seen = "";
    foreach (port_ar_addr[i]) begin
      addr = port_ar_addr[i];
      if (!(addr >= desc_lo && addr <= desc_hi) && addr != table_addr[0] &&
          addr != table_addr[1] && addr != table_addr[2])
        continue;
      seen = {seen, $sformatf(" %s%0d@%0d", addr >= desc_lo && addr <= desc_hi ? "desc" : "table",
                              addr >= desc_lo && addr <= desc_hi ? int'((addr - desc_lo) / 128) :
                              addr == table_addr[0] ? 0 : addr == table_addr[1] ? 1 : 2,
                              longint'(port_ar_cycle[i]) - longint'(e))};
      if (port_ar_cycle[i] > e + 4 || (port_ar_cycle[i] == e + 4 && !presented_at(e + 3)))
        late++;
    end
    $display("table fault: d %0d, error beat at cycle %0d, reads relative to it:%s", delay, e,
             seen);
    env.check(late == 0, $sformatf(
              "%s: %0d descriptor or table reads presented after the fault (%s)", what, late,
              seen));

    // Fault registers, status and interrupt
    read_expect(RegFaultStatus, 32'h00000009, {what, ": FAULT_STATUS"});
    read_expect(RegFaultAddrLo, fault[31:0], {what, ": FAULT_ADDR_LO"});
    read_expect(RegFaultAddrHi, {24'd0, fault[39:32]}, {what, ": FAULT_ADDR_HI"});
    env.read_reg(RegStatus, value);
    env.check(value[1], $sformatf("%s: STATUS %h without HALTED", what, value));
    read_irq(value);
    env.check(value[3], $sformatf("%s: IRQ_STATUS %h without FAULT", what, value));
    env.check(vif.irq === 1'b1, {what, ": irq low with FAULT enabled and pending"});
    read_expect(RegCmplProd, 0, {what, ": CMPL_PROD"});
    read_expect(RegDescCons, 0, {what, ": DESC_CONS"});
    env.check(env.sb.completions == 0, $sformatf(
              "%s: %0d completion entries written", what, env.sb.completions));

    // Records. The faulting job writes none; a job behind it writes all of its records,
    // as the model has them, or none, and only when its reads returned by e + 2.
    for (int k = 0; k < 3; k++) begin
      r = result_at(k);
      written = 0;
      total = 0;
      for (int s = 0; s < Searches; s++) begin
        if (!r.present(s)) continue;
        for (int b = 0; b < r.bw * r.bh; b++) begin
          addr = r.record_addr(s, b);
          total++;
          if (!env.sb.rec_writes.exists(addr) || env.sb.rec_writes[addr].size() == 0) continue;
          written++;
          wb = env.sb.rec_writes[addr][0];
          void'(env.sb.compare_record($sformatf(
                "%s: job %0d block %0d search %s", what, k, b, env.sb.search_name(s)),
                r.search[s].rec[b], wb.data));
        end
      end
      if (k == 0) begin
        env.check(written == 0, $sformatf("%s: %0d records of the faulting job", what, written));
        foreach (env.slave.write_log[i])
          if (env.slave.write_log[i].addr >= table_addr[0] &&
              env.slave.write_log[i].addr < table_addr[0] + 64)
            env.check(0, $sformatf("%s: sum write at %h by the faulting job", what,
                                   env.slave.write_log[i].addr));
        continue;
      end
      $display("table fault: d %0d, job %0d wrote %0d of %0d records", delay, k, written, total);
      if (written == 0) continue;
      env.check(written == total, $sformatf(
                "%s: job %0d wrote %0d of its %0d records", what, k, written, total));
      done = 0;
      found = 1;
      foreach (env.slave.read_log[i]) begin
        addr = env.slave.read_log[i].addr;
        if (addr != desc_lo + maddr_t'(128 * k) && addr != desc_lo + maddr_t'(128 * k + 64) &&
            addr != table_addr[k])
          continue;
        if (env.slave.read_log[i].done_cycle == 0) found = 0;
        if (env.slave.read_log[i].done_cycle > done) done = env.slave.read_log[i].done_cycle;
      end
      env.check(found && done <= e + 2, $sformatf(
                "%s: job %0d ran, but its descriptor and table returned at cycle %0d, %s",
                what, k, done, "after the fault"));
    end
  end

  // The jobs behind the fault never complete
  env.reset();
  env.slave.read_errors.delete();
endtask

// Aggregating Level C+ jobs on pictures of fewer than four block columns or of one
// block row, each alone and then together
task t_agg_small_pictures();
  int sizes[3][2] = '{'{32, 32}, '{48, 48}, '{80, 16}};
  wme_desc jobs[$];
  wme_desc d;
  env.bring_up();
  for (int round = 0; round < 2; round++) begin
    jobs.delete();
    for (int i = 0; i < 3; i++) begin
      d = p_job(sizes[i][0], sizes[i][1], 2 - i + round, i - 1, 1);
      d.range_x = 8;
      d.range_y = 8;
      d.refine_x = 4;
      d.refine_y = 4;
      d.frac_enable = round;
      agg_on(d);
      if (round == 0) agg_run_one($sformatf("%0dx%0d", sizes[i][0], sizes[i][1]), d);
      else jobs.push_back(d);
    end
    if (round == 1) agg_run("small pictures together", jobs);
  end
  env.check_counters();
endtask

task run_defects(string name, output bit found);
  found = 1;
  case (name)
    "counter_clear": t_counter_clear();
    "table_fault_sweep": t_table_fault_sweep();
    "agg_small_pictures": t_agg_small_pictures();
    default: found = 0;
  endcase
endtask
