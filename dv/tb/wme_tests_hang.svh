// Window layout changes between jobs of one or two stripes

// Layouts: one to four unchained windows, or one or two chained windows
typedef enum int {
  HangU1,
  HangU2,
  HangU3,
  HangU4,
  HangC1,
  HangC2
} hang_layout_e;

function string hang_layout_name(hang_layout_e layout);
  case (layout)
    HangU1: return "u1";
    HangU2: return "u2";
    HangU3: return "u3";
    HangU4: return "u4";
    HangC1: return "c1";
    default: return "c2";
  endcase
endfunction

// Job of a layout. Unchained layouts keep range x at 32 or below. Chained ones are
// merged, or go above 32 without merging. Paired jobs reach three or four windows
// through picture B references of their own.
function wme_desc hang_job(hang_layout_e layout, int w, int h, int range_x, bit merged = 0);
  wme_desc d;
  case (layout)
    HangU1: d = p_job(w, h, 3, -2, 1);
    HangU2: d = p_job(w, h, -2, 1, 2);
    HangU3: begin
      d = p_job(w, h, 4, 2, 2);
      add_picture_b(d, -3, -2, 2);
      d.ref_pic[2] = d.ref_pic[0];
      d.pairing = 1;
    end
    HangU4: begin
      d = p_job(w, h, 5, -2, 2);
      add_picture_b(d, -4, 3, 2);
      d.pairing = 1;
    end
    HangC1: d = p_job(w, h, 2, 3, 1);
    default: d = p_job(w, h, -3, 2, 2);
  endcase
  d.merged = merged;
  d.range_x = range_x;
  if (d.refine_x > range_x) d.refine_x = range_x;
  return d;
endfunction

function string hang_describe(wme_desc d, hang_layout_e layout);
  return $sformatf("%s %0dx%0d%s%s, refs %0d+%0d, +-%0d by +-%0d, c+ %0d, frac %0d",
                   hang_layout_name(layout), d.width, d.height, d.pair ? " pair" : " P",
                   d.merged ? " merged" : "", d.refs_a, d.refs_b, d.range_x, d.range_y,
                   d.level_cplus, d.frac_enable);
endfunction

// Prints each completion, so a log that ends at the watchdog shows how far the jobs got
task hang_watch(string what, int first, int count);
  int done;
  done = first;
  while (done < first + count) begin
    @(posedge vif.clk);
    while (done < env.sb.completions_ok && done < first + count) begin
      $display("hang: %s: job %0d completed at cycle %0d", what, done - first, vif.cycle);
      done++;
    end
  end
endtask

// Queues every job before one doorbell and waits without a limit of its own. A hang
// runs into the testbench watchdog, which fails the test.
task hang_run(string what, wme_desc jobs[$], hang_layout_e layouts[$]);
  int first;
  int done_first;
  int target;
  first = env.desc_prod;
  done_first = env.sb.completions_ok;
  target = done_first + jobs.size();
  foreach (jobs[k]) $display("hang: %s: job %0d, %s", what, k, hang_describe(jobs[k], layouts[k]));
  fork
    hang_watch(what, done_first, jobs.size());
  join_none
  env.clear_counters();
  env.submit(jobs);
  env.wait_completions(target);
  env.check_counters();
  foreach (jobs[k]) begin
    int reason;
    reason = env.model.results[env.model.ring(first + k)].reason;
    env.check(reason == 0, $sformatf("%s: model gives reason %0d to job %0d", what, reason, k));
  end
  $display("hang: %s: all %0d jobs completed by cycle %0d", what, jobs.size(), vif.cycle);
endtask

// Bring-up with write backpressure and one of three read timings: 300-cycle reads,
// short reads of fixed latency, and long reads that return far out of order
task hang_start(int timing = 0, int desc_size = 16);
  int latency[3] = '{300, 40, 600};
  int spread[3] = '{60, 0, 300};
  env.bring_up(desc_size, 64);
  env.slave.read_latency = latency[timing];
  env.slave.read_spread  = spread[timing];
  env.slave.ar_ready_pct = 90;
  env.slave.aw_ready_pct = 50;
  env.slave.w_ready_pct  = 50;
endtask

function string hang_timing_name(int timing);
  return $sformatf("reads %0d+%0d", timing == 0 ? 300 : timing == 1 ? 40 : 600,
                   timing == 0 ? 60 : timing == 1 ? 0 : 300);
endfunction

// The chained window of one reference, merged at +-64 or unmerged at +-48
function wme_desc hang_c1(bit merged);
  wme_desc d;
  d = hang_job(HangC1, 16, 16, merged ? 64 : 48, merged);
  if (!merged) d.range_y = 16;
  return d;
endfunction

// One-stripe jobs of three windows, a chained window and three windows again, after
// a 64-pixel one-window job
task t_hang_u1u3c1u3();
  wme_desc jobs[$];
  hang_layout_e layouts[$];
  for (int timing = 0; timing < 3; timing++) begin
    for (int merged = 1; merged >= 0; merged--) begin
      hang_start(timing);
      jobs.delete();
      jobs.push_back(hang_job(HangU1, 64, 16, 32));
      jobs.push_back(hang_job(HangU3, 16, 16, 32));
      jobs.push_back(hang_c1(merged));
      jobs.push_back(hang_job(HangU3, 16, 16, 32));
      layouts = '{HangU1, HangU3, HangC1, HangU3};
      hang_run({"u1 u3 c1 u3, ", hang_timing_name(timing)}, jobs, layouts);
    end
  end
endtask

// A chained window, four windows, then two references at +-48 by +-24
function void hang_c1u4c2(ref wme_desc jobs[$], ref hang_layout_e layouts[$], input bit merged);
  wme_desc d;
  jobs.push_back(hang_c1(merged));
  jobs.push_back(hang_job(HangU4, 16, 16, 32));
  d = hang_job(HangC2, 16, 16, 48);
  d.range_y = 24;
  jobs.push_back(d);
  layouts.push_back(HangC1);
  layouts.push_back(HangU4);
  layouts.push_back(HangC2);
endfunction

function void hang_u3c1u3(ref wme_desc jobs[$], ref hang_layout_e layouts[$], input bit merged);
  jobs.push_back(hang_job(HangU3, 16, 16, 32));
  jobs.push_back(hang_c1(merged));
  jobs.push_back(hang_job(HangU3, 16, 16, 32));
  layouts.push_back(HangU3);
  layouts.push_back(HangC1);
  layouts.push_back(HangU3);
endfunction

task t_hang_c1u4c2();
  wme_desc jobs[$];
  hang_layout_e layouts[$];
  for (int timing = 0; timing < 3; timing++) begin
    for (int merged = 1; merged >= 0; merged--) begin
      hang_start(timing);
      jobs.delete();
      layouts.delete();
      hang_c1u4c2(jobs, layouts, merged);
      hang_run({"c1 u4 c2, ", hang_timing_name(timing)}, jobs, layouts);
    end
  end
endtask

// The same orders behind zero to three one-window jobs of one stripe, so the window
// pointer after reset stands at each of its four values when the layouts change
task t_hang_lead(bit chained_first, int lead);
  wme_desc jobs[$];
  hang_layout_e layouts[$];
  string what;
  for (int timing = 0; timing < 3; timing++) begin
    for (int merged = 1; merged >= 0; merged--) begin
      hang_start(timing);
      jobs.delete();
      layouts.delete();
      for (int k = 0; k < lead; k++) begin
        jobs.push_back(hang_job(HangU1, 16 + 16 * k, 16, 16));
        layouts.push_back(HangU1);
      end
      if (chained_first) hang_c1u4c2(jobs, layouts, merged);
      else hang_u3c1u3(jobs, layouts, merged);
      what = $sformatf("%0d u1 then %s, %s", lead, chained_first ? "c1 u4 c2" : "u3 c1 u3",
                       hang_timing_name(timing));
      hang_run(what, jobs, layouts);
    end
  end
endtask

// Random job of a layout, one or two stripes, 16 to 64 pixels a side
function wme_desc hang_random_job(hang_layout_e layout, int stripes = 0);
  wme_desc d;
  int w;
  int h;
  bit cplus;
  bit merged;
  int range_x;
  w = $urandom_range(16, 64);
  if (stripes == 0) stripes = $urandom_range(1, 2);
  cplus = $urandom_range(0, 1);
  if (stripes == 1) h = cplus ? $urandom_range(16, 32) : 16;
  else h = cplus ? $urandom_range(33, 64) : $urandom_range(17, 32);
  merged = 0;
  if (layout == HangC1 || layout == HangC2) begin
    merged = $urandom_range(0, 1);
    range_x = merged ? $urandom_range(33, 96) : $urandom_range(33, 48);
  end else begin
    range_x = $urandom_range(0, 32);
  end
  d = hang_job(layout, w, h, range_x, merged);
  // Two shared windows of a pair also make a two-window walk
  if (layout == HangU2 && $urandom_range(0, 1)) begin
    d = hang_job(HangU4, w, h, range_x);
    d.ref_pic[2] = d.ref_pic[0];
    d.ref_pic[3] = d.ref_pic[1];
  end
  d.level_cplus = cplus;
  d.range_y = $urandom_range(0, 24);
  d.refine_x = $urandom_range(0, range_x < 8 ? range_x : 8);
  d.refine_y = $urandom_range(0, d.range_y < 6 ? d.range_y : 6);
  d.frac_enable = $urandom_range(0, 1);
  if ($urandom_range(0, 2) != 0)
    add_temporal(d, $urandom_range(0, 160) - 80, $urandom_range(0, 60) - 30);
  return d;
endfunction

task t_hang_random();
  wme_desc jobs[$];
  hang_layout_e layouts[$];
  hang_layout_e layout;
  int count;
  if (!$value$plusargs("jobs=%d", count)) count = $urandom_range(20, 40);
  hang_start(0, 64);
  env.slave.read_latency = $urandom_range(100, 500);
  env.slave.read_spread  = $urandom_range(0, 100);
  $display("hang: random: %0d jobs, read latency %0d, spread %0d", count,
           env.slave.read_latency, env.slave.read_spread);
  for (int k = 0; k < count; k++) begin
    layout = hang_layout_e'($urandom_range(0, 5));
    jobs.push_back(hang_random_job(layout));
    layouts.push_back(layout);
  end
  hang_run("random", jobs, layouts);
endtask

// Every order of three layouts in one batch of one-stripe jobs. The layouts follow a
// de Bruijn sequence, built by appending the highest layout that makes a new triple.
task t_hang_triples();
  wme_desc jobs[$];
  hang_layout_e layouts[$];
  bit seen[6][6][6];
  int order[$];
  int next;
  order = '{0, 0};
  do begin
    next = -1;
    for (int x = 5; x >= 0 && next < 0; x--)
      if (!seen[order[$-1]][order[$]][x]) next = x;
    if (next >= 0) begin
      seen[order[$-1]][order[$]][next] = 1;
      order.push_back(next);
    end
  end while (next >= 0);
  env.check(order.size() == 6 * 6 * 6 + 2, $sformatf(
            "layout sequence of %0d jobs, expected %0d", order.size(), 6 * 6 * 6 + 2));
  hang_start(0, 256);
  foreach (order[k]) begin
    layouts.push_back(hang_layout_e'(order[k]));
    jobs.push_back(hang_random_job(layouts[k], 1));
  end
  hang_run("every order of three layouts", jobs, layouts);
endtask

task run_hang(string name, output bit found);
  int lead;
  found = 1;
  if (!$value$plusargs("lead=%d", lead)) lead = 0;
  case (name)
    "hang_u1u3c1u3": t_hang_u1u3c1u3();
    "hang_c1u4c2": t_hang_c1u4c2();
    "hang_lead_u3c1u3": t_hang_lead(0, lead);
    "hang_lead_c1u4c2": t_hang_lead(1, lead);
    "hang_random": t_hang_random();
    "hang_triples": t_hang_triples();
    default: found = 0;
  endcase
endtask
