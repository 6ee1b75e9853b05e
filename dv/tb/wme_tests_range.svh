// Wide-range and occupancy measurements

// Picture k of the sequence is the scene moved by k steps. The current picture is
// picture 2, list 0 refers to picture 1 and list 1 to picture 3, so the true
// vectors are plus and minus one step.
localparam int RangeStepX = 20;
localparam int RangeStepY = 6;
localparam real RangeBusyMin = 0.90;

// Job of the top-rung search shape (every predictor, 13x13 region, fractional on,
// Level C+) with a wide window
function wme_desc range_perf_job(int width, int height, int refs, int range_x, int range_y,
                                 bit merged, wme_picture seq[4]);
  wme_desc d;
  int direction;
  d = new();
  d.width = width;
  d.height = height;
  d.stride = seq[0].stride;
  d.layer = 1;
  d.refs_a = refs;
  d.level_cplus = 1;
  d.merged = merged;
  d.frac_enable = 1;
  d.range_x = range_x;
  d.range_y = range_y;
  d.refine_x = 6;
  d.refine_y = 6;
  d.lambda = 20;
  d.pred_enable = 8'hFF;
  d.src_blocks_x = (d.blocks_x() + 1) / 2;
  d.src_blocks_y = (d.blocks_y() + 1) / 2;
  d.mv_scale_x = 512;
  d.mv_scale_y = 512;
  d.cur_a = seq[2].base;
  for (int s = 0; s < refs; s++) begin
    direction = (s == 0) ? 1 : -1;
    d.ref_pic[s] = seq[2-direction].base;
    d.record[s] = env.new_field(d.blocks_x(), d.blocks_y());
    d.temporal[s] = env.vector_field(d.blocks_x() * d.blocks_y(), 4 * RangeStepX, 4 * RangeStepY);
    d.dist_cur[s] = direction;
    d.dist_src[s] = 1;
    d.spatial[s] = env.vector_field(d.src_blocks_x * d.src_blocks_y, 2 * direction * RangeStepX,
                                    2 * direction * RangeStepY);
  end
  d.cookie = $urandom();
  return d;
endfunction

// Runs one job at 300 cycles of read latency and random write backpressure, scores
// it against the model and fails when the array is busy below the requirement.
// Cycles per search and per stripe come from the record write addresses.
task t_range_perf(string name, int width, int height, int refs, int range_x, int range_y,
                  bit merged);
  wme_picture seq[4];
  wme_desc d;
  longint unsigned busy;
  longint unsigned stripe_cycles;
  longint unsigned ref_bytes;
  longint unsigned read_bytes;
  longint unsigned value;
  longint unsigned start;
  longint unsigned cycles;
  longint unsigned first_cycle[];
  longint unsigned last_cycle[];
  int count[];
  real per_search[$];
  real per_stripe[$];
  real steady;
  real period;
  real ratio;
  int stripes;
  int searches;
  int expected_searches;
  int write_ready;
  longint unsigned ar_start;
  longint unsigned port_bytes;
  write_ready = 50;
  void'($value$plusargs("perf_width=%d", width));
  void'($value$plusargs("perf_height=%d", height));
  void'($value$plusargs("range_x=%d", range_x));
  void'($value$plusargs("range_y=%d", range_y));
  void'($value$plusargs("write_ready=%d", write_ready));
  env.bring_up(16, 64);
  env.slave.read_latency = 300;
  env.slave.read_spread  = 60;
  void'($value$plusargs("read_latency=%d", env.slave.read_latency));
  env.slave.aw_ready_pct = write_ready;
  env.slave.w_ready_pct  = write_ready;
  for (int k = 0; k < 4; k++) begin
    seq[k] = env.new_picture(width, height);
    env.fill_scene(seq[k], scene, RangeStepX * k, RangeStepY * k);
  end
  d = range_perf_job(width, height, refs, range_x, range_y, merged, seq);
  env.clear_counters();
  perf_aw_cycle.delete();
  perf_aw_addr.delete();
  fork
    perf_watch_writes();
  join_none
  start = vif.cycle;
  ar_start = env.slave.ar_count;
  run_one(d);
  cycles = vif.cycle - start;
  port_bytes = 64 * (env.slave.ar_count - ar_start);
  env.check(env.model.results[env.model.ring(env.desc_prod-1)].reason == 0,
            "model rejects the measurement job");
  env.check_counters();
  env.read_counter(RegBusyCyc, busy);
  env.read_counter(RegStripeCyc, stripe_cycles);
  env.read_counter(RegRdRef, ref_bytes);
  read_bytes = ref_bytes;
  for (bit [11:0] a = RegRdCur; a <= RegRdDesc; a += 8) begin
    env.read_counter(a, value);
    read_bytes += value;
  end

  // First and last record write of every stripe
  stripes = (d.blocks_y() + 1) / 2;
  first_cycle = new[stripes];
  last_cycle = new[stripes];
  count = new[stripes];
  searches = 0;
  foreach (perf_aw_addr[i]) begin
    for (int s = 0; s < refs; s++) begin
      maddr_t base;
      int block;
      int t;
      base = maddr_t'(d.record[s]) << 6;
      if (perf_aw_addr[i] < base ||
        perf_aw_addr[i] >= base + maddr_t'(64 * d.blocks_x() * d.blocks_y()))
        continue;
      block = int'((perf_aw_addr[i] - base) >> 6);
      t = block / d.blocks_x() / 2;
      if (count[t] == 0 || perf_aw_cycle[i] < first_cycle[t]) first_cycle[t] = perf_aw_cycle[i];
      if (count[t] == 0 || perf_aw_cycle[i] > last_cycle[t]) last_cycle[t] = perf_aw_cycle[i];
      count[t]++;
      searches++;
    end
  end
  expected_searches = refs * d.blocks_x() * d.blocks_y();
  env.check(searches == expected_searches, $sformatf(
            "%0d record writes seen for %0d searches", searches, expected_searches));

  // Medians over the full stripes
  for (int t = 0; t < stripes; t++) begin
    if (count[t] > 1 && count[t] == 2 * refs * d.blocks_x())
      per_search.push_back(real'(last_cycle[t] - first_cycle[t]) / (count[t] - 1));
    if (t + 1 < stripes && count[t] > 0 && count[t+1] > 0)
      per_stripe.push_back(real'(first_cycle[t+1] - first_cycle[t]));
  end
  per_search.sort();
  per_stripe.sort();
  steady = per_search.size() == 0 ? 0.0 : per_search[per_search.size()/2];
  period = per_stripe.size() == 0 ? 0.0 : per_stripe[per_stripe.size()/2];
  ratio  = stripe_cycles == 0 ? 0.0 : real'(busy) / stripe_cycles;
  env.check(per_search.size() > 0 && per_stripe.size() > 0, "no full stripe measured");

  $display("range: test: %s", name);
  $display("range: window: +-%0d by +-%0d, %0d reference(s), merged %0d", range_x, range_y, refs,
           merged);
  $display("range: picture: %0d by %0d", width, height);
  $display("range: searches: %0d", searches);
  $display("range: cycles: %0d", cycles);
  $display("range: cycles per search: %0.2f", steady);
  $display("range: cycles per stripe: %0.1f (%0d searches)", period, 2 * refs * d.blocks_x());
  $display("range: busy cycles: %0d", busy);
  $display("range: stripe cycles: %0d", stripe_cycles);
  $display("range: busy: %0.1f%%", 100.0 * ratio);
  $display("range: stripe overhead cycles: %0.1f", period - 2 * refs * d.blocks_x() * steady);
  $display("range: reference bytes: %0d", ref_bytes);
  $display("range: read bytes: %0d, %0.1f per search, %0.2f per stripe cycle", read_bytes,
           real'(read_bytes) / searches,
           stripe_cycles == 0 ? 0.0 : real'(read_bytes) / stripe_cycles);
  print_port_bound("range", port_bytes, searches, busy);
  env.check(ratio >= RangeBusyMin, $sformatf(
            "%s: array busy %0.1f%% of stripe cycles, below %0.0f%%",
            name,
            100.0 * ratio,
            100.0 * RangeBusyMin
            ));
endtask

// Constrained-random jobs whose range x is above 32, in every mode. A whole-range
// region is kept to one or two blocks so the model stays fast.
task t_range_random(int count);
  wme_job_shape shape;
  wme_desc d;
  bit [7:0] table_values[64];
  bit merged;
  bit pairing;
  bit shared;
  bit crossed;
  bit full_region;
  int first_ref;
  int reason;
  shape = new();
  shape.c_size.constraint_mode(0);
  shape.c_range.constraint_mode(0);
  shape.c_misc.constraint_mode(0);
  env.bring_up();
  for (int k = 0; k < count; k++) begin
    merged = $urandom_range(0, 3) == 0;
    pairing = $urandom_range(0, 1);
    shared = $urandom_range(0, 3) != 0;
    crossed = $urandom_range(0, 1);
    full_region = ($urandom() % 6) == 0;
    if (!shape.randomize() with {
          range_x inside {[33 : 48]} || (merged && range_x inside {[49 : 96]});
          range_y dist {
            [0 : 11] :/ 1,
            [12 : 23] :/ 2,
            24 := 2
          };
          if (full_region) {
            refine_x == range_x;
            refine_y == range_y;
            width inside {[16 : 32]};
            height inside {[16 : 24]};
            !pair;
          } else {
            refine_x inside {[0 : 8]};
            refine_y inside {[0 : 8]};
            refine_y <= range_y;
            width inside {[16 : 96]};
            height inside {[16 : 64]};
          }
          lambda inside {[0 : 4095]};
          pan_x inside {[-48 : 48]};
          pan_y inside {[-16 : 16]};
          taps_kind inside {[0 : 2]};
          pred_bits inside {[0 : 255]};
          vec_x inside {[-400 : 400]};
          vec_y inside {[-120 : 120]};
        })
      env.check(0, "randomize failed");

    // Filter, table and memory timing between batches
    if (k % 4 == 0) begin
      env.wait_status_clear(StBusy);
      use_taps(shape.taps_kind);
      for (int i = 0; i < 64; i++) table_values[i] = 8'($urandom_range(0, 255));
      if (k % 8 == 0)
        for (int i = 1; i < 64; i++)
        if (table_values[i] < table_values[i-1]) table_values[i] = table_values[i-1];
      env.set_cost_table(table_values);
      env.slave.read_latency = $urandom_range(10, 400);
      env.slave.read_spread  = $urandom_range(0, 100);
      env.slave.ar_ready_pct = $urandom_range(30, 100);
      env.slave.aw_ready_pct = $urandom_range(30, 100);
      env.slave.w_ready_pct  = $urandom_range(30, 100);
    end

    d = p_job(shape.width, shape.height, shape.pan_x, shape.pan_y, 1 + shape.two_refs);
    d.range_x = shape.range_x;
    d.range_y = shape.range_y;
    d.refine_x = shape.refine_x;
    d.refine_y = shape.refine_y;
    d.lambda = shape.lambda;
    d.frac_enable = shape.frac;
    d.level_cplus = shape.cplus;
    d.merged = merged;
    d.pred_enable = 8'(shape.pred_bits) & 8'h83;

    // Pairs mostly share references, and always when merged, because a merged pair
    // with pairing must fit in two windows
    if (shape.pair) begin
      add_picture_b(d, shape.pan_x + 1, shape.pan_y - 1, 1 + shape.two_refs);
      d.pairing = pairing;
      if (pairing && (shared || merged)) begin
        first_ref = int'(crossed && shape.two_refs);
        d.ref_pic[2] = d.ref_pic[first_ref];
        if (shape.two_refs) d.ref_pic[3] = d.ref_pic[1-first_ref];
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
    $display("range_random: job %0d, %0dx%0d, +-%0d by +-%0d, region %0d by %0d, refs %0d", k,
             d.width, d.height, d.range_x, d.range_y, d.refine_x, d.refine_y, d.refs_a);
    $display("range_random: pair %0d, pairing %0d, shared %0d, merged %0d, c+ %0d, frac %0d",
             d.pair, d.pairing, d.pairing && (shared || merged), d.merged, d.level_cplus,
             d.frac_enable);
    run_one(d);
    reason = env.model.results[env.model.ring(env.desc_prod-1)].reason;
    env.check(reason == 0, $sformatf("model rejects random job %0d with reason %0d", k, reason));
  end
  env.check_counters();
endtask

task run_range(string name, output bit found);
  int count;
  found = 1;
  case (name)
    "range_p48": t_range_perf(name, 320, 720, 1, 48, 24, 0);
    "range_p40": t_range_perf(name, 320, 720, 1, 40, 24, 0);
    "range_p33": t_range_perf(name, 320, 720, 1, 33, 24, 0);
    "range_b48": t_range_perf(name, 320, 720, 2, 48, 24, 0);
    "range_merged96": t_range_perf(name, 320, 720, 1, 96, 24, 1);
    "range_random": begin
      if (!$value$plusargs("jobs=%d", count)) count = 20;
      t_range_random(count);
    end
    default: found = 0;
  endcase
endtask
