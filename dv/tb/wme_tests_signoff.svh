// Aggregation rate where the last area of a row is one block column wide

// Widths of 5 and 9 blocks (bw % 4 == 1). Five block rows give a two-row bottom stripe,
// where eight closes come within twelve passes, and a one-row last stripe, where they
// come within eight.
localparam int SignoffRateWidths[2] = '{80, 144};
localparam int SignoffRateHeight = 80;

// Four-search pair job with shared windows at one-vector regions, run with aggregation
// off and on at each width. Every run starts from reset, and the memory answers reads
// and writes after fixed delays, returns whole bursts oldest first and never holds a
// channel. A run then depends on its descriptor alone and repeats cycle for cycle, so
// the tolerance is zero. At the first width a third run with aggregation off checks
// that premise and must give exactly the figures of the first.
task t_signoff_agg_rate();
  wme_picture pics[4];
  wme_desc d;
  int widths[$];
  int width;
  real steady[3];
  real stripe_per[3];
  real busy_per[3];
  real port_per[3];
  longint unsigned cycles[3];
  int runs;
  string shape;
  if ($value$plusargs("width=%d", width)) widths.push_back(width);
  else foreach (SignoffRateWidths[i]) widths.push_back(SignoffRateWidths[i]);

  // Fixed memory timing. Completions are not polled, because the poll would fall on
  // other cycles of each run, and the ring of 64 entries holds the one job of a run.
  env.slave.read_latency = 100;
  env.slave.read_spread = 0;
  env.slave.read_in_order = 1;
  env.slave.ar_ready_pct = 100;
  env.slave.aw_ready_pct = 100;
  env.slave.w_ready_pct = 100;
  env.slave.b_delay_max = 1;
  env.auto_consume = 0;
  fork
    perf_watch_writes();
  join_none

  foreach (widths[w]) begin
    for (int k = 0; k < 4; k++) begin
      pics[k] = env.new_picture(widths[w], SignoffRateHeight);
      env.fill_scene(pics[k], scene, k < 2 ? 3 - 5 * k : 0, k < 2 ? 1 + k : 8 * (k - 2));
    end
    shape = $sformatf("%0dx%0d, bw %0d", widths[w], SignoffRateHeight, pics[0].stride);

    runs = w == 0 ? 3 : 2;
    for (int run = 0; run < runs; run++) begin
      env.bring_up(16, 64);
      d = review_rate_job(pics, 1, 0, run == 1);
      // Four times the cycles of a search every 64 cycles, and the fills
      review_watchdog(20000 + 256 * 4 * d.blocks_x() * d.blocks_y());
      review_rate_run(d, steady[run], stripe_per[run], busy_per[run], port_per[run], cycles[run]);
    end

    $display("signoff_rate: %s: cycles per search off %0.3f on %0.3f", shape, steady[0],
             steady[1]);
    $display("signoff_rate: %s: stripe cycles per search off %0.3f on %0.3f", shape,
             stripe_per[0], stripe_per[1]);
    $display("signoff_rate: %s: busy cycles per search off %0.3f on %0.3f", shape, busy_per[0],
             busy_per[1]);
    $display("signoff_rate: %s: port bytes per search off %0.1f on %0.1f", shape, port_per[0],
             port_per[1]);
    $display("signoff_rate: %s: job cycles off %0d on %0d", shape, cycles[0], cycles[1]);
    if (runs == 3) begin
      $display("signoff_rate: %s: repeat with aggregation off: %0.3f cycles per search, %0.3f stripe cycles per search, %0d job cycles",
               shape, steady[2], stripe_per[2], cycles[2]);
      env.check(steady[2] == steady[0] && stripe_per[2] == stripe_per[0] &&
                cycles[2] == cycles[0], $sformatf(
                "signoff_rate: %s: the repeat run differs, so the tolerance of zero does not hold",
                shape));
    end

    env.check(steady[0] > 0.0, {"signoff_rate: ", shape, ": no stripe gave a rate"});
    env.check(steady[1] == steady[0], $sformatf(
              "signoff_rate: %s: cycles per search %0.3f with aggregation off, %0.3f on", shape,
              steady[0], steady[1]));
    env.check(stripe_per[1] == stripe_per[0], $sformatf(
              "signoff_rate: %s: stripe cycles per search %0.3f with aggregation off, %0.3f on",
              shape, stripe_per[0], stripe_per[1]));
  end
endtask

task run_signoff(string name, output bit found);
  found = 1;
  case (name)
    "signoff_agg_rate": t_signoff_agg_rate();
    default: found = 0;
  endcase
endtask
