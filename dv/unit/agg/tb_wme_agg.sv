// Unit testbench of wme_agg
module tb_wme_agg;

  import wme_pkg::*;
  import tb_wme_agg_pkg::*;

  // Depth of the area record queue, to compare the default with a deeper one
  parameter int unsigned AreaQueueDepth = WmeDefaultCfg.AreaQueueDepth;

  function automatic wme_cfg_t make_cfg();
    wme_cfg_t cfg;
    cfg = WmeDefaultCfg;
    cfg.AreaQueueDepth = AreaQueueDepth;
    return cfg;
  endfunction

  localparam wme_cfg_t Cfg = make_cfg();
  // Least queue depth that keeps ready_o high through four record closes in a row
  localparam int unsigned FullRateDepth = 8;
  localparam longint MaxCycles = 4000000;
  // ime loads its own 66-cycle cost table for a new job before the job's first pass,
  // so a job is in the table at least this long before its first beat
  localparam int LeadCycles = 70;
  localparam int OutstandingSearches = 3;
  localparam int MaxReports = 40;
  localparam int BeatBudget = 24000;

  // Contract values: idle_o is high again within IdleBound cycles of the last beat and
  // the last area record, and ready_o stays high while first beats are at least
  // PassSpacing cycles apart and area_ready_i is high
  localparam int IdleBound = 64;
  localparam int PassSpacing = 32;

  // idle_o may come from a register, so a beat sampled in cycle n must show in cycle n + 2
  localparam int IdleLag = 2;

  typedef enum int {
    ReadyAlways,
    ReadyRandom,
    ReadyStalls
  } ready_mode_e;

  // A search started in ime whose pass has not begun
  typedef struct {
    int job;
    int pass;
    longint due;
  } started_t;

  // Beats of the last cycles, for the repeat distance cover
  typedef struct {
    longint cycle;
    int uid;
    int search;
    int bx;
    int by;
    int vx;
    int vy;
    int lanes;
  } recent_t;

  logic clk;
  logic rst_n;
  job_entry_t [JobSlots-1:0] job_table;
  logic [JobSlots-1:0] job_aggregate;
  engine_cfg_t engine_cfg;
  logic sad_valid;
  sad_beat_t sad_beat;
  logic ready;
  logic area_valid;
  logic area_ready;
  area_record_t area;
  logic abort;
  logic idle;
  logic search_start;

  wme_agg #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_table_i    (job_table),
      .job_aggregate_i(job_aggregate),
      .engine_cfg_i   (engine_cfg),
      .sad_valid_i    (sad_valid),
      .sad_i          (sad_beat),
      .ready_o        (ready),
      .area_valid_o   (area_valid),
      .area_ready_i   (area_ready),
      .area_o         (area),
      .abort_i        (abort),
      .idle_o         (idle)
  );

  // Clock and watchdog
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
  end

  // Results
  int passed;
  int failed;
  int reports;
  bit armed;
  string phase;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MaxReports) $error("[%0d] %s: %s", cycle, phase, what);
      reports++;
    end
  endfunction

  // Cover counters
  int cover_empty;
  int cover_short;
  int cover_repeat;
  int cover_adjacent;
  int cover_right;
  int cover_bottom;
  int cover_four;
  int cover_high_cost;
  int cover_ten_bit;
  int cover_later_walk;

  // Scoreboard of area records by slot and byte address
  area_expect expected[longint];
  int left_of_job[int];
  int pending;
  agg_job slot_job[JobSlots];
  longint release_due[JobSlots];
  longint released_at[JobSlots];
  int next_uid;
  int next_slot;

  // Records whose area's last block has streamed, until they are taken
  area_expect due[$];
  longint quiet_from;

  function automatic longint record_key(int slot, addr_t addr);
    return (longint'(slot) << 40) | longint'(addr);
  endfunction

  // Expected records of a job, computed when it enters the table
  function automatic void expect_job(agg_job job);
    area_model model;
    left_of_job[job.uid] = 0;
    if (!job.aggregate) return;
    model = new(job, engine_cfg.cost_table);
    for (int s = 0; s < JobSearches; s++) begin
      if (!job.present(s)) continue;
      for (int r = 0; r < job.ah; r++) begin
        for (int a = 0; a < job.aw; a++) begin
          area_expect e;
          longint key;
          e = model.area(s, a, r);
          key = record_key(job.slot, e.addr);
          if (expected.exists(key)) $fatal(1, "testbench: two area records at %h", e.addr);
          expected[key] = e;
          left_of_job[job.uid]++;
          pending++;
        end
      end
    end
  endfunction

  function automatic string partition_diff(area_expect e, logic [RecordBits-1:0] data);
    string text;
    text = "";
    for (int p = 0; p < 9; p++) begin
      int seen_x;
      int seen_y;
      int seen_cost;
      bit seen_valid;
      seen_x = int'($signed(data[32*p+:16]));
      seen_y = int'($signed(data[32*p+16+:16]));
      seen_cost = int'({data[486+2*p+:2], data[288+LowCostBits*p+:LowCostBits]});
      seen_valid = data[477+p];
      if (data[32*p+:32] !== e.data[32*p+:32] ||
          data[288+LowCostBits*p+:LowCostBits] !== e.data[288+LowCostBits*p+:LowCostBits] ||
          data[486+2*p+:2] !== e.data[486+2*p+:2] || data[477+p] !== e.data[477+p]) begin
        text = {
          text,
          $sformatf(
              "\n    p%0d expected valid %0d q (%0d, %0d) cost %0d, seen valid %0d q (%0d, %0d) cost %0d",
              p,
              e.valid[p],
              e.qx[p],
              e.qy[p],
              e.cost[p],
              seen_valid,
              seen_x,
              seen_y,
              seen_cost
          )
        };
      end
    end
    if (data[RecordBits-1:504] !== '0) text = {text, "\n    reserved bits 511:504 not zero"};
    text = {text, $sformatf("\n    64x32-top candidates %0d, lambda %0d, pattern %s, blocks:",
                            e.list_size, e.job.lambda, e.job.area_pattern(e.search, e.a, e.r).name())};
    for (int dy = 0; dy < 4; dy++) begin
      text = {text, "\n     "};
      for (int dx = 0; dx < 4; dx++) begin
        int bx;
        int by;
        int i;
        bx = 4 * e.a + dx;
        by = 4 * e.r + dy;
        if (bx >= e.job.bw || by >= e.job.bh) continue;
        i = e.job.index(e.search, bx, by);
        text = {text, $sformatf(" (%0d,%0d) region (%0d,%0d) P (%0d,%0d)", bx, by,
                                e.job.origin_x[i], e.job.origin_y[i], e.job.pred_x[i],
                                e.job.pred_y[i])};
      end
    end
    return text;
  endfunction

  function automatic void take_record(area_record_t rec);
    longint key;
    area_expect e;
    key = record_key(int'(rec.slot), rec.addr);
    if (!expected.exists(key)) begin
      string other;
      other = "";
      for (int k = 0; k < JobSlots; k++) begin
        if (expected.exists(record_key(k, rec.addr))) other = $sformatf(" (expected in slot %0d)", k);
      end
      check(1'b0, $sformatf("unexpected area record slot %0d addr %h last %0d%s", rec.slot, rec.addr,
                            rec.last, other));
      return;
    end
    e = expected[key];
    if (e.seen) begin
      check(1'b0, {"second record of ", e.describe()});
      return;
    end
    e.seen = 1'b1;
    pending--;
    left_of_job[e.job.uid]--;
    quiet_from = cycle;
    for (int n = 0; n < due.size(); n++) begin
      if (due[n] == e) begin
        due.delete(n);
        break;
      end
    end
    check(e.closed, {"record before the last block of its area was streamed: ", e.describe()});
    check(rec.data === e.data, {"area record data of ", e.describe(), partition_diff(e, rec.data)});
    // Cost bits 22:21 and the reserved bits stay zero for an 8-bit job
    if (!e.job.depth10) begin
      check(rec.data[RecordBits-1:486] === '0, {"high cost bits set in the 8-bit record of ",
                                                e.describe()});
    end
    check(rec.last === e.last, $sformatf("last %0d, expected %0d, on %s", rec.last, e.last,
                                         e.describe()));
    if (e.last) begin
      check(left_of_job[e.job.uid] == 0, $sformatf(
            "last set while %0d area records of the job are still to come: %s",
            left_of_job[e.job.uid],
            e.describe()
            ));
    end
    if (rec.data === e.data) begin
      if (e.job.search_walk[e.search] > 0) cover_later_walk++;
      if (e.empty_hit) cover_empty++;
      if (e.short_hit) cover_short++;
      if (e.right_edge) cover_right++;
      if (e.bottom_edge) cover_bottom++;
      if (e.job.depth10) cover_ten_bit++;
      if (rec.data[503:486] != '0) cover_high_cost++;
    end
  endfunction

  // Record monitor
  int abort_cycles;
  bit abort_reported;
  bit quiet;
  bit held_valid;
  bit held_ready;
  bit held_abort;
  area_record_t held_area;

  // idle_o monitor
  logic [IdleLag-1:0] beat_history;
  bit quiet_period;
  bit quiet_reported;
  int cover_idle_beat;
  int cover_idle_due;
  int cover_idle_quiet;
  int cover_job_end;
  int cover_open_pause;

  // Conditions of the steady ready_o check, and searches started
  longint first_beat_at;
  bit spacing_held;
  int starts_seen;

  always @(posedge clk) begin
    if (armed) begin
      if ($isunknown({area_valid, ready, idle})) check(1'b0, "area_valid_o, ready_o or idle_o unknown");
      if (abort) begin
        if (abort_cycles >= 2 && area_valid && !abort_reported) begin
          check(1'b0, $sformatf("area record offered in cycle %0d of an abort", abort_cycles + 1));
          abort_reported = 1'b1;
        end
        abort_cycles++;
      end else begin
        abort_cycles = 0;
        abort_reported = 1'b0;
        if (quiet && area_valid) begin
          check(1'b0, $sformatf("area record addr %h offered after an abort", area.addr));
          quiet = 1'b0;
        end
        if (area_valid && area_ready) take_record(area);
      end
      if (idle && area_valid) check(1'b0, "idle_o high with an area record offered");
      if (held_valid && !held_ready && !held_abort && !abort) begin
        if (!area_valid || area !== held_area) begin
          check(1'b0, $sformatf("area record addr %h withdrawn or changed before ready",
                                held_area.addr));
        end
      end

      // idle_o low after every beat and while a record is due, high once quiet
      if (abort) begin
        beat_history = '0;
        quiet_period = 1'b0;
        quiet_reported = 1'b0;
      end else begin
        area_expect late;
        late = null;
        foreach (due[n]) if (late == null && cycle >= due[n].due_at + IdleLag) late = due[n];
        if (beat_history[IdleLag-1]) begin
          cover_idle_beat++;
          if (idle !== 1'b0) begin
            check(1'b0, $sformatf("idle_o not low %0d cycles after a beat", IdleLag));
          end
        end
        if (late != null) begin
          cover_idle_due++;
          if (idle !== 1'b0) begin
            check(1'b0, $sformatf("idle_o not low %0d cycles after the close of %s",
                                  cycle - late.due_at, late.describe()));
          end
        end
        if (!area_valid && due.size() == 0 && cycle >= quiet_from + IdleBound) begin
          if (!quiet_period) cover_idle_quiet++;
          if (idle !== 1'b1 && !quiet_reported) begin
            check(1'b0, $sformatf("idle_o low %0d cycles after the last beat and area record",
                                  cycle - quiet_from));
            quiet_reported = 1'b1;
          end
          quiet_period = 1'b1;
        end else begin
          quiet_period = 1'b0;
          quiet_reported = 1'b0;
        end
      end
      if (sad_valid) quiet_from = cycle;
      beat_history = {beat_history[IdleLag-2:0], sad_valid && job_aggregate[sad_beat.slot]};

      // Starts only while ready_o is high
      if (search_start) begin
        starts_seen++;
        if (ready !== 1'b1) check(1'b0, "search started while ready_o low");
      end
      if (sad_valid && sad_beat.first) begin
        if (cycle < first_beat_at + PassSpacing) spacing_held = 1'b0;
        first_beat_at = cycle;
      end
      if (area_ready !== 1'b1) spacing_held = 1'b0;

      held_valid = area_valid;
      held_ready = area_ready;
      held_abort = abort;
      held_area  = area;
    end
  end

  // Write-side back-pressure
  ready_mode_e ready_mode;
  int ready_percent;
  int stall_left;
  int run_left;

  always @(negedge clk) begin
    case (ready_mode)
      ReadyAlways: area_ready = 1'b1;
      ReadyRandom: area_ready = ($urandom_range(99) < ready_percent);
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          area_ready = 1'b0;
        end else if (run_left > 0) begin
          run_left--;
          area_ready = 1'b1;
        end else begin
          stall_left = urand(200, 2500);
          run_left = urand(10, 300);
          area_ready = 1'b0;
        end
      end
    endcase
  end

  // Slot release once a job is streamed and every one of its records is taken
  function automatic void service_slots();
    for (int k = 0; k < JobSlots; k++) begin
      agg_job job;
      job = slot_job[k];
      if (job == null || !job.streamed || left_of_job[job.uid] != 0) continue;
      if (release_due[k] < 0) begin
        release_due[k] = cycle + urand(1, 12);
      end else if (cycle >= release_due[k]) begin
        release_slot(k);
      end
    end
  endfunction

  function automatic void release_slot(int k);
    agg_job job;
    longint keys[$];
    job = slot_job[k];
    foreach (expected[key]) if (expected[key].job == job) keys.push_back(key);
    foreach (keys[n]) begin
      if (!expected[keys[n]].seen) pending--;
      expected.delete(keys[n]);
    end
    left_of_job.delete(job.uid);
    job_table[k].valid = 1'b0;
    job_aggregate[k] = $urandom_range(1);
    slot_job[k] = null;
    release_due[k] = -1;
    released_at[k] = cycle;
  endfunction

  function automatic bit slot_free(int k);
    return slot_job[k] == null && cycle >= released_at[k] + 2;
  endfunction

  function automatic void install(agg_job job, int k);
    job.slot = k;
    job.install_cycle = cycle;
    slot_job[k] = job;
    release_due[k] = -1;
    job_table[k] = job.entry();
    job_aggregate[k] = job.aggregate;
    expect_job(job);
  endfunction

  // Stream bookkeeping: passes begun per area, and open areas per search
  int area_passes[longint];
  int open_areas[longint];
  int searches_open;
  recent_t recent[$];

  function automatic longint area_key(agg_job job, int s, int a, int r);
    return (longint'(job.uid) << 32) | longint'((s << 24) | (r << 12) | a);
  endfunction

  function automatic int area_blocks(agg_job job, int a, int r);
    return (imin(4 * a + 4, job.bw) - 4 * a) * (imin(4 * r + 4, job.bh) - 4 * r);
  endfunction

  // Bookkeeping at the first beat of a pass
  function automatic void begin_pass(agg_job job, pass_t p);
    longint key;
    longint search_key;
    int a;
    int r;
    area_expect e;
    if (!job.aggregate) return;
    a = p.bx / 4;
    r = p.by / 4;
    key = area_key(job, p.search, a, r);
    search_key = (longint'(job.uid) << 4) | longint'(p.search);
    if (!area_passes.exists(key)) area_passes[key] = 0;
    if (!open_areas.exists(search_key)) open_areas[search_key] = 0;
    if (area_passes[key] == 0) begin
      if (open_areas[search_key] == 0) searches_open++;
      open_areas[search_key]++;
    end
    area_passes[key]++;
    if (searches_open >= 4) cover_four++;
    if (area_passes[key] == area_blocks(job, a, r)) begin
      open_areas[search_key]--;
      if (open_areas[search_key] == 0) searches_open--;
    end

    key = record_key(job.slot, job.area_addr(p.search, a, r));
    if (!expected.exists(key)) return;
    e = expected[key];
    if (area_passes[area_key(job, p.search, a, r)] == area_blocks(job, a, r)) e.closed = 1'b1;
  endfunction

  // The record of an area is due from the last beat of its last block
  function automatic void end_pass(agg_job job, pass_t p);
    longint key;
    area_expect e;
    if (!job.aggregate) return;
    key = record_key(job.slot, job.area_addr(p.search, p.bx / 4, p.by / 4));
    if (!expected.exists(key)) return;
    e = expected[key];
    if (!e.closed || e.seen || e.due_at >= 0) return;
    e.due_at = cycle;
    due.push_back(e);
  endfunction

  // A job has ended once it is streamed and its records are taken. idle_o must then be
  // high IdleBound cycles after the later of its last beat and its last record.
  function automatic bit job_ended(agg_job job);
    if (!job.streamed) return 1'b0;
    if (left_of_job.exists(job.uid) && left_of_job[job.uid] != 0) return 1'b0;
    if (cycle <= quiet_from + IdleBound) return 1'b0;
    if (!job.end_checked) begin
      check(idle === 1'b1, $sformatf("idle_o low %0d cycles after the end of %s job %0d",
                                     cycle - quiet_from, job.name, job.uid));
      job.end_checked = 1'b1;
      cover_job_end++;
    end
    return 1'b1;
  endfunction

  function automatic sad_beat_t make_beat(agg_job job, pass_t p, int k);
    sad_beat_t b;
    int i;
    int row;
    int group;
    i = job.index(p.search, p.bx, p.by);
    row = k / job.groups();
    group = k % job.groups();
    b.slot = slot_t'(job.slot);
    b.search = search_id_t'(p.search % 4);
    b.member = member_t'(p.member);
    b.record_addr = line_addr_t'(job.record_addr[p.search]);
    b.bx = block_coord_t'(p.bx);
    b.by = block_coord_t'(p.by);
    b.job_last = p.job_last;
    b.pass_last = p.walk_last;
    b.cost_pred.x = mv_comp_t'(job.pred_x[i]);
    b.cost_pred.y = mv_comp_t'(job.pred_y[i]);
    b.region.x = mv_comp_t'(job.origin_x[i]);
    b.region.y = mv_comp_t'(job.origin_y[i]);
    b.refine_x = 7'(job.rx);
    b.refine_y = 5'(job.ry);
    b.vector.x = mv_comp_t'(job.origin_x[i] + 4 * group);
    b.vector.y = mv_comp_t'(job.origin_y[i] + row);
    if (group < job.groups() - 1) b.lanes = 4'b1111;
    else b.lanes = (job.rx % 2 == 0) ? 4'b0001 : 4'b0111;
    b.first = (k == 0);
    b.last = (k == job.beats() - 1);
    for (int l = 0; l < 4; l++) begin
      if (b.lanes[l]) begin
        b.sad[l] = sad16_t'(job.sad(p.search, p.bx, p.by, job.origin_x[i] + 4 * group + l,
                                    job.origin_y[i] + row));
      end else begin
        b.sad[l] = ($urandom_range(1) == 0) ? '0 : sad16_t'($urandom());
      end
    end
    return b;
  endfunction

  // Repeat of a vector of one search within three cycles
  function automatic void note_repeat(agg_job job, int search, sad_beat_t b);
    int lanes;
    bit hit;
    bit adjacent;
    if (!job.aggregate) return;
    lanes = $countones(b.lanes);
    hit = 1'b0;
    adjacent = 1'b0;
    while (recent.size() > 0 && recent[0].cycle < cycle - 3) void'(recent.pop_front());
    foreach (recent[n]) begin
      if (recent[n].uid == job.uid && recent[n].search == search &&
          (recent[n].bx != int'(b.bx) || recent[n].by != int'(b.by)) &&
          recent[n].vy == int'(b.vector.y) && recent[n].vx <= int'(b.vector.x) + lanes - 1 &&
          int'(b.vector.x) <= recent[n].vx + recent[n].lanes - 1) begin
        hit = 1'b1;
        if (recent[n].cycle == cycle - 1) adjacent = 1'b1;
      end
    end
    if (hit) cover_repeat++;
    if (adjacent) cover_adjacent++;
    recent.push_back('{cycle, job.uid, search, int'(b.bx), int'(b.by), int'(b.vector.x),
                       int'(b.vector.y), lanes});
  endfunction

  function automatic void drive_idle();
    logic [255:0] junk;
    junk = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
            $urandom()};
    sad_valid = 1'b0;
    sad_beat = sad_beat_t'(junk[$bits(sad_beat_t)-1:0]);
  endfunction

  // The ime side. Searches start only while ready_o is high, at most three ahead of
  // their passes, and each pass streams at full rate unless the job asks for gaps.
  // A settling job starts after the job before it has ended, and a pausing job lets the
  // stream fall quiet before the first search of each later stripe.
  int steady_low;
  longint steady_first;
  string steady_where;
  int ready_low;
  int held_low;

  task automatic stream(agg_job jobs[$], bit check_steady, int abort_beat);
    started_t started[$];
    int installed;
    int start_job;
    int start_pass;
    bit streaming;
    started_t current;
    int beat;
    int beats_sent;
    bit first_start;
    bit hold;
    longint pass_began;
    longint paused;
    installed = 0;
    start_job = 0;
    start_pass = 0;
    streaming = 1'b0;
    beat = 0;
    beats_sent = 0;
    first_start = 1'b0;
    steady_low = 0;
    ready_low = 0;
    held_low = 0;
    pass_began = -longint'(PassSpacing);
    paused = -1;
    spacing_held = 1'b1;
    first_beat_at = -longint'(PassSpacing);
    while (1) begin
      agg_job job;
      @(negedge clk);
      search_start = 1'b0;
      service_slots();

      // Jobs enter the table in order
      while (installed < jobs.size() && slot_free(next_slot)) begin
        install(jobs[installed], next_slot);
        installed++;
        next_slot = (next_slot + 1) % JobSlots;
      end

      if (abort_beat >= 0 && beats_sent >= abort_beat) begin
        run_abort(jobs);
        return;
      end

      // Beats
      if (!streaming && started.size() > 0 && started[0].due <= cycle &&
          cycle >= pass_began + jobs[started[0].job].pass_spacing &&
          $urandom_range(99) >= jobs[started[0].job].gap_between) begin
        current = started.pop_front();
        streaming = 1'b1;
        beat = 0;
        pass_began = cycle;
        begin_pass(jobs[current.job], jobs[current.job].passes[current.pass]);
      end
      if (streaming && (beat == 0 || $urandom_range(99) >= jobs[current.job].gap_inside)) begin
        job = jobs[current.job];
        sad_valid = 1'b1;
        sad_beat = make_beat(job, job.passes[current.pass], beat);
        note_repeat(job, job.passes[current.pass].search, sad_beat);
        quiet = 1'b0;
        beat++;
        beats_sent++;
        if (beat == job.beats()) begin
          streaming = 1'b0;
          end_pass(job, job.passes[current.pass]);
          if (job.passes[current.pass].job_last) job.streamed = 1'b1;
        end
      end else begin
        drive_idle();
      end

      // Starts. The array is held when it has no started search left to run while
      // ready_o is low and later passes wait.
      if (first_start) begin
        if (!ready) ready_low++;
        if (!ready && !streaming && started.size() == 0 && start_job < jobs.size()) held_low++;
        if (!ready && check_steady) begin
          if (steady_low == 0) begin
            steady_first = cycle;
            steady_where = streaming ? $sformatf(
                "%s job %0d search %0d block (%0d, %0d) beat %0d",
                jobs[current.job].name,
                jobs[current.job].uid,
                jobs[current.job].passes[current.pass].search,
                jobs[current.job].passes[current.pass].bx,
                jobs[current.job].passes[current.pass].by,
                beat
            ) : "no pass";
          end
          steady_low++;
        end
      end
      hold = 1'b0;
      if (start_pass == 0 && start_job > 0 && start_job < jobs.size() &&
          jobs[start_job].settle) begin
        hold = !job_ended(jobs[start_job-1]);
      end
      if (start_job < installed && jobs[start_job].stripe_pause &&
          jobs[start_job].passes[start_pass].stripe_first &&
          paused != (longint'(start_job) << 32 | longint'(start_pass))) begin
        hold = 1'b1;
        if (started.size() == 0 && !streaming && due.size() == 0 && !area_valid &&
            cycle > quiet_from + IdleBound) begin
          check(idle === 1'b1, $sformatf(
                "idle_o low %0d cycles before row %0d of %s job %0d, %0d searches open",
                cycle - quiet_from,
                jobs[start_job].passes[start_pass].by,
                jobs[start_job].name,
                jobs[start_job].uid,
                searches_open
                ));
          if (searches_open > 0) cover_open_pause++;
          paused = longint'(start_job) << 32 | longint'(start_pass);
        end
      end
      if (ready && !hold && start_job < installed && started.size() < jobs[start_job].ahead) begin
        job = jobs[start_job];
        if (cycle >= job.install_cycle + LeadCycles && $urandom_range(99) >= job.start_holdoff)
        begin
          started.push_back('{start_job, start_pass, cycle + 1 + urand(0, job.latency_max)});
          search_start = 1'b1;
          first_start = 1'b1;
          start_pass++;
          if (start_pass == job.passes.size()) begin
            start_job++;
            start_pass = 0;
          end
        end
      end

      if (start_job == jobs.size() && started.size() == 0 && !streaming) break;
    end
    @(negedge clk);
    search_start = 1'b0;
    drive_idle();
    if (check_steady) begin
      check(spacing_held, $sformatf(
            "ready_o not checked: first beats closer than %0d cycles or area_ready_i low",
            PassSpacing));
      if (spacing_held) begin
        check(steady_low == 0, $sformatf(
              "ready_o low for %0d cycles with spaced passes, first in cycle %0d at %s",
              steady_low,
              steady_first,
              steady_where
              ));
      end
    end
  endtask

  function automatic void forget_stream();
    area_passes.delete();
    open_areas.delete();
    searches_open = 0;
    recent.delete();
  endfunction

  // Abort in mid-stream. abort_i stays high until idle_o, then every job leaves the table
  task automatic run_abort(agg_job jobs[$]);
    longint start;
    int low;
    drive_idle();
    abort = 1'b1;
    start = cycle;
    repeat (urand(3, 10)) @(negedge clk);
    while (idle !== 1'b1 && cycle <= start + IdleBound) @(negedge clk);
    check(idle === 1'b1, $sformatf("idle_o not high %0d cycles into an abort", cycle - start));
    repeat (urand(0, 3)) @(negedge clk);
    abort = 1'b0;
    quiet = 1'b1;
    for (int k = 0; k < JobSlots; k++) begin
      if (slot_job[k] != null) release_slot(k);
    end
    due.delete();
    forget_stream();
    low = 0;
    repeat (urand(20, 60)) begin
      @(negedge clk);
      if (idle !== 1'b1) low++;
    end
    check(low == 0, $sformatf("idle_o low for %0d cycles after an abort with no beat since", low));
    check(area_valid === 1'b0, "area record offered after an abort with no beat since");
  endtask

  // Waits for every expected record, then for idle_o
  task automatic drain(int guard);
    longint start;
    start = cycle;
    while ((pending > 0 || slot_busy()) && cycle - start < guard) begin
      @(negedge clk);
      service_slots();
    end
    if (pending > 0) begin
      int shown;
      shown = 0;
      foreach (expected[key]) begin
        if (!expected[key].seen && shown < 6) begin
          check(1'b0, {"area record missing after ", $sformatf("%0d", guard), " cycles: ",
                       expected[key].describe()});
          shown++;
        end
      end
      check(1'b0, $sformatf("%0d area records missing in all", pending));
      for (int k = 0; k < JobSlots; k++) begin
        if (slot_job[k] != null) begin
          left_of_job[slot_job[k].uid] = 0;
          release_slot(k);
        end
      end
      pending = 0;
      due.delete();
    end else begin
      check(1'b1, "");
    end
    while (idle !== 1'b1 && cycle <= quiet_from + IdleBound) @(negedge clk);
    check(idle === 1'b1, $sformatf("idle_o low %0d cycles after the last beat and area record",
                                   cycle - quiet_from));
    forget_stream();
  endtask

  function automatic bit slot_busy();
    for (int k = 0; k < JobSlots; k++) if (slot_job[k] != null) return 1'b1;
    return 1'b0;
  endfunction

  // Cost table, changed only while the unit is idle
  function automatic void set_cost_table(int mode);
    for (int i = 0; i < CostTableEntries; i++) begin
      case (mode)
        0: engine_cfg.cost_table[i] = 8'($urandom());
        1: engine_cfg.cost_table[i] = 8'(imin(255, i * i / 8 + 2 * i));
        2: engine_cfg.cost_table[i] = 8'd255;
        3: engine_cfg.cost_table[i] = 8'd0;
        default: engine_cfg.cost_table[i] = 8'd5;
      endcase
    end
    engine_cfg.taps = {$urandom(), $urandom()};
    engine_cfg.filter_shift = 4'($urandom());
    engine_cfg.filter_length = 4'($urandom());
  endfunction

  function automatic int random_lambda();
    case ($urandom_range(2))
      0: return 0;
      1: return urand(1, 64);
      default: return urand(0, 4095);
    endcase
  endfunction

  function automatic agg_job new_job(string name);
    agg_job job;
    job = new(next_uid, name);
    next_uid++;
    job.lambda = random_lambda();
    job.ahead = OutstandingSearches;
    return job;
  endfunction

  // Refinement ranges within the candidate limit and a beat budget
  function automatic void pick_region(agg_job job, int budget);
    int max_beats;
    int passes;
    passes = job.bw * job.bh * job.searches();
    max_beats = imax(1, budget / passes);
    for (int attempt = 0; attempt < 40; attempt++) begin
      job.rx = urand(0, urand(0, ($urandom_range(3) == 0) ? 96 : 48));
      job.ry = urand(0, urand(0, 24));
      if ((2 * job.rx + 1) * (2 * job.ry + 1) <= AggregateMaxCandidates &&
          job.beats() <= max_beats)
        return;
    end
    job.rx = urand(0, 3);
    job.ry = 0;
  endfunction

  function automatic void pick_spread(agg_job job);
    if ($urandom_range(3) == 0) begin
      job.spread_x = urand(0, 2 * job.rx + 2);
      job.spread_y = urand(0, 2 * job.ry + 2);
    end else begin
      job.spread_x = urand(0, 3);
      job.spread_y = urand(0, 3);
    end
    job.spread_x = imin(job.spread_x, 96 - job.rx);
    job.spread_y = imin(job.spread_y, 24 - job.ry);
  endfunction

  function automatic void pick_base(agg_job job);
    if ($urandom_range(3) == 0) begin
      job.base_x = 16 * urand(-180, 180);
      job.base_y = 4 * urand(-200, 200);
    end else begin
      job.base_x = 16 * urand(-3, 3);
      job.base_y = 4 * urand(-3, 3);
    end
  endfunction

  // Picture sizes with every block-count remainder, and the ladder's tall shapes
  function automatic void pick_size(agg_job job, int shape);
    int bw;
    int bh;
    case (shape)
      0: begin
        job.set_size(992, imax(16, 16 * urand(1, 4) - urand(0, 15)));
        return;
      end
      1: begin
        job.set_size(imax(16, 16 * urand(1, 2) - urand(0, 15)), 2160);
        return;
      end
      2: begin
        job.set_size(imax(16, 16 * urand(1, 3) - urand(0, 15)), 1080);
        return;
      end
      3: begin
        job.set_size(16 * urand(2, 5) - urand(0, 15), 540);
        return;
      end
      default: begin
        bw = 4 * urand(0, 3) + (shape - 4) % 4;
        bh = 4 * urand(0, 3) + ((shape - 4) + (shape - 4) / 4) % 4;
        if (bw == 0) bw = 4;
        if (bh == 0) bh = 4;
        job.set_size(imax(16, 16 * bw - urand(0, 15)), imax(16, 16 * bh - urand(0, 15)));
      end
    endcase
  endfunction

  // One search, two references or a pair, and in some jobs further references
  function automatic void pick_searches(agg_job job);
    case ($urandom_range(4))
      0, 1: job.set_searches(1, 0);
      2: job.set_searches(2, 0);
      3: job.set_searches(urand(1, 2), urand(1, 2));
      default: job.set_searches(2, 2);
    endcase
    job.pairing = $urandom_range(1);
    if ($urandom_range(2) == 0) job.set_more_refs(urand(0, 3), urand(0, 3), urand(0, 3), urand(0, 3));
  endfunction

  task automatic run_jobs(agg_job jobs[$], bit check_steady);
    foreach (jobs[n]) jobs[n].build();
    stream(jobs, check_steady, -1);
    drain(200000);
  endtask

  // Name, back-pressure and cost table of a phase; a negative percent keeps the last one
  function automatic void begin_phase(string name, ready_mode_e mode, int percent,
                                      int cost_mode);
    phase = name;
    ready_mode = mode;
    if (percent >= 0) ready_percent = percent;
    set_cost_table(cost_mode);
  endfunction

  // A new job, already queued; the caller sets its fields before the jobs are built
  function automatic agg_job add_job(ref agg_job jobs[$], input string name);
    agg_job job = new_job(name);
    jobs.push_back(job);
    return job;
  endfunction

  // Four searches with pairing, each pass issued as soon as possible
  function automatic void fast_pairs(agg_job job);
    job.set_searches(2, 2);
    job.pairing = 1'b1;
    job.place = PlaceMixed;
    job.latency_max = 0;
    job.ahead = OutstandingSearches - 1;
  endfunction

  // Regions centred on zero with zero predictors, all placed alike
  function automatic void centred(agg_job job, pattern_e pattern);
    job.set_spread(0, 0);
    job.centre_jitter = 0;
    job.pattern = pattern;
    job.predict = PredictZero;
    job.place = PlaceSame;
  endfunction

  // Random jobs of every size class
  task automatic phase_random(int count, ready_mode_e mode);
    agg_job jobs[$];
    phase = (mode == ReadyAlways) ? "random jobs, always ready" : "random jobs, back-pressure";
    ready_mode = mode;
    ready_percent = urand(40, 95);
    set_cost_table($urandom_range(1));
    for (int n = 0; n < count; n++) begin
      agg_job job = add_job(jobs, "random");
      pick_size(job, (mode == ReadyAlways) ? n : 8 + n);
      pick_searches(job);
      pick_region(job, BeatBudget);
      pick_spread(job);
      pick_base(job);
      job.centre_jitter = $urandom_range(1);
      job.place = ($urandom_range(1) == 0) ? PlaceJitter : PlaceMixed;
      if ($urandom_range(3) == 0) job.pattern = pattern_e'($urandom_range(6));
      job.gap_between = ($urandom_range(2) == 0) ? urand(0, 30) : 0;
      job.gap_inside = ($urandom_range(4) == 0) ? urand(1, 10) : 0;
      job.latency_max = ($urandom_range(3) == 0) ? urand(0, 40) : urand(0, 3);
      job.start_holdoff = ($urandom_range(3) == 0) ? urand(0, 50) : 0;
      job.settle = ($urandom_range(3) == 0);
      job.stripe_pause = ($urandom_range(7) == 0);
    end
    run_jobs(jobs, 1'b0);
  endtask

  // Whole range at the candidate limit in both orientations, and the other extreme
  // region shapes (35 by 35, 193 by 5 and 1 by 49)
  task automatic phase_full_search();
    agg_job jobs[$];
    int shape_rx[6] = '{24, 12, 24, 17, 96, 0};
    int shape_ry[6] = '{12, 24, 12, 17, 2, 24};
    int shape_w[6] = '{64, 80, 64, 48, 64, 64};
    int shape_h[6] = '{64, 48, 32, 64, 32, 64};
    begin_phase("full search", ReadyAlways, -1, 1);
    for (int n = 0; n < 6; n++) begin
      agg_job job = add_job(jobs, "full search");
      job.set_size(shape_w[n], shape_h[n]);
      job.set_searches(n == 2 ? 2 : 1, 0);
      job.set_region(shape_rx[n], shape_ry[n]);
      job.set_spread(0, 0);
      job.centre_jitter = (n == 0) ? 0 : 1;
      job.place = PlaceJitter;
      job.pattern = (n == 0) ? PatternBowl : PatternMixed;
      job.latency_max = 1;
      job.pass_spacing = PassSpacing;
    end
    run_jobs(jobs, 1'b1);
  endtask

  // Top-stripe regions that meet in one vector, two or three, or none
  task automatic phase_directed();
    agg_job jobs[$];
    begin_phase("single, short and empty intersections", ReadyRandom, 80, 0);
    for (int n = 0; n < 4; n++) begin
      agg_job job = add_job(jobs, "intersections");
      job.set_size(16 * urand(8, 9), 16 * urand(4, 6));
      job.set_searches(urand(1, 2), 0);
      job.rx = urand(n == 2 ? 1 : 0, 3);
      job.ry = urand(0, 3);
      job.set_spread(2, 2);
      job.place = (n == 0) ? PlaceSingle : (n == 1) ? PlaceEmpty : (n == 2) ? PlaceShort : PlaceMixed;
      job.settle = 1'b1;
      job.stripe_pause = (n % 2 == 1);
    end
    run_jobs(jobs, 1'b0);
  endtask

  // One search per job with one- and two-beat passes: the same vectors a cycle apart
  task automatic phase_bypass();
    agg_job jobs[$];
    begin_phase("back-to-back blocks", ReadyAlways, -1, 0);
    for (int n = 0; n < 4; n++) begin
      agg_job job = add_job(jobs, "back to back");
      job.set_size(256 - urand(0, 15), 64 + 16 * (n % 2));
      job.set_searches(1, 0);
      job.set_region((n == 1) ? 1 : (n == 2) ? 2 : 0, (n == 3) ? 1 : 0);
      job.set_spread(1, 1);
      job.place = (n == 3) ? PlaceMixed : PlaceSame;
      job.latency_max = 0;
    end
    run_jobs(jobs, 1'b0);
  endtask

  // Pair jobs with two references per picture, pairing on and off. Dense short passes
  // may close one area for four searches within a record's time in the unit, so ready_o
  // may fall here. Spaced passes must keep it high.
  task automatic phase_four_searches(bit spaced);
    agg_job jobs[$];
    int starts;
    begin_phase(spaced ? "four searches, spaced passes" : "four searches, dense passes",
                ReadyAlways, -1, 1);
    for (int n = 0; n < 2; n++) begin
      agg_job job = add_job(jobs, "four searches");
      job.set_size(80 - urand(0, 15), 80 - urand(0, 15));
      job.set_searches(2, 2);
      job.pairing = (n == 0);
      job.rx = urand(3, 5);
      job.ry = urand(1, 3);
      job.place = PlaceMixed;
      job.latency_max = 1;
      job.pass_spacing = spaced ? PassSpacing : 0;
    end
    starts = starts_seen;
    run_jobs(jobs, spaced);
    check(starts_seen > starts, "no search start was checked against ready_o");
    $display("%s: ready_o low for %0d cycles", phase, ready_low);
  endtask

  // Searches of lists A and B, pairing (drawn when negative), further references of
  // each list, and the passes the job must plan
  typedef struct {
    int refs_a;
    int refs_b;
    int pairing;
    int more_refs[4];
    int walks;
  } passes_case_t;

  // Jobs with further references, walked in two or more passes of up to four members.
  // Each pass starts its members' state afresh, and every record goes to the field of
  // its own search.
  task automatic phase_passes();
    passes_case_t cases[6] = '{
      // List 0 and list 1 of four references each: index groups 0 and 1, then 2 and 3
      '{2, 0, 0, '{3, 3, 0, 0}, 2},
      // A pair with pairing and two references per list: one index group a pass
      '{2, 2, 1, '{1, 1, 1, 1}, 2},
      // Without pairing: two passes of picture A, then one of picture B
      '{2, 2, 0, '{3, 3, 1, 1}, 3},
      // One list of four references in one pass
      '{1, 0, 0, '{3, 0, 0, 0}, 1},
      // Index groups of four, two and one searches: the first fills a pass of its own,
      // the other two share one
      '{2, 2, 1, '{2, 0, 1, 0}, 2},
      '{2, 2, -1, '{3, 3, 3, 3}, 4}
    };
    agg_job jobs[$];
    int later_before;
    begin_phase("passes of four members", ReadyRandom, 80, 0);
    foreach (cases[n]) begin
      agg_job job = add_job(jobs, "passes");
      job.set_size(96 - urand(0, 15), 80 - urand(0, 15));
      job.set_searches(cases[n].refs_a, cases[n].refs_b);
      job.pairing = cases[n].pairing < 0 ? 1'($urandom_range(1)) : 1'(cases[n].pairing);
      job.set_more_refs(cases[n].more_refs[0], cases[n].more_refs[1], cases[n].more_refs[2],
                        cases[n].more_refs[3]);
      job.rx = urand(1, 4);
      job.ry = urand(0, 2);
      job.place = PlaceMixed;
      job.latency_max = urand(0, 3);
      job.gap_between = urand(0, 20);
      job.settle = (n == 3);
    end
    later_before = cover_later_walk;
    foreach (jobs[n]) jobs[n].build();
    foreach (jobs[n]) begin
      int full;
      full = 0;
      for (int w = 0; w < jobs[n].walks(); w++) begin
        int size;
        size = jobs[n].walk_members[w].size();
        check(size <= 4, $sformatf("job %0d plans a pass of %0d searches", n, size));
        if (size == 4) full++;
      end
      check(jobs[n].walks() == cases[n].walks, $sformatf("job %0d plans %0d passes, expected %0d",
                                                         n, jobs[n].walks(), cases[n].walks));
      if (n <= 1) check(full == 2, $sformatf("job %0d has %0d passes of four", n, full));
    end
    stream(jobs, 1'b0, -1);
    drain(200000);
    check(cover_later_walk > later_before, "no area record of a later pass was checked");
  endtask

  // Aggregating and plain jobs back to back. The plain ones may use Level C and a region
  // above the candidate limit.
  task automatic phase_on_off();
    agg_job jobs[$];
    begin_phase("aggregation on and off", ReadyRandom, 70, 0);
    for (int n = 0; n < 6; n++) begin
      agg_job job = add_job(jobs, (n % 2 == 0) ? "aggregate on" : "aggregate off");
      job.aggregate = (n % 2 == 0);
      if (n == 1) begin
        job.level_cplus = 1'b0;
        job.set_size(32, 16);
        job.set_searches(1, 0);
        job.set_region(30, 20);
      end else if (n == 3) begin
        job.level_cplus = 1'b0;
        job.set_size(96, 40);
        job.set_searches(2, 0);
        job.set_region(2, 1);
      end else begin
        job.set_size(16 * urand(3, 6), 16 * urand(3, 6));
        pick_searches(job);
        job.rx = urand(0, 3);
        job.ry = urand(0, 2);
      end
      job.place = PlaceMixed;
      job.settle = 1'b1;
      job.stripe_pause = (n == 2 || n == 3);
    end
    run_jobs(jobs, 1'b0);
  endtask

  // Largest costs: 64x64 SADs near 2^20 and saturated vector costs
  task automatic phase_wide_costs();
    agg_job jobs[$];
    begin_phase("wide costs", ReadyRandom, 60, 2);
    for (int n = 0; n < 2; n++) begin
      agg_job job = add_job(jobs, "wide costs");
      job.set_size(64, 64);
      job.set_searches(2, 0);
      job.lambda = 4095;
      job.set_region(2, 2);
      job.pattern = (n == 0) ? PatternMax : PatternWide;
      job.predict = PredictAny;
      job.place = PlaceSame;
      job.base_x = 16 * urand(-400, 400);
      job.base_y = 4 * urand(-500, 500);
    end
    run_jobs(jobs, 1'b0);

    // Flat or symmetric vector costs around regions centred on zero, so that cost ties
    // and the magnitude, y and x decide
    phase = "ties";
    set_cost_table(3);
    jobs.delete();
    for (int n = 0; n < 4; n++) begin
      agg_job job = add_job(jobs, "ties");
      job.set_size(64 + 16 * (n % 2), 64 + 16 * (n / 2));
      job.set_searches(1, 1);
      job.lambda = urand(0, 4095);
      job.rx = urand(3, 5);
      job.ry = urand(2, 3);
      centred(job, (n == 0) ? PatternEqual : (n == 1) ? PatternTies : PatternMirror);
    end
    run_jobs(jobs, 1'b0);
    set_cost_table(0);
    jobs.delete();
    for (int n = 0; n < 2; n++) begin
      agg_job job = add_job(jobs, "mirror");
      job.set_size(64, 64);
      job.set_searches(2, 0);
      job.rx = urand(3, 5);
      job.ry = urand(2, 3);
      centred(job, PatternMirror);
    end
    run_jobs(jobs, 1'b0);
  endtask

  // Abort in mid-stream, then a clean job
  task automatic phase_abort();
    agg_job jobs[$];
    int total;
    begin_phase("abort", ReadyRandom, 30, 0);
    for (int n = 0; n < 2; n++) begin
      agg_job job = add_job(jobs, "aborted");
      job.set_size(128, 96);
      job.set_searches(2, 0);
      job.set_region(2, 2);
      job.place = PlaceMixed;
      job.build();
    end
    total = jobs[0].total_beats() + jobs[1].total_beats();
    stream(jobs, 1'b0, urand(total / 4, total * 3 / 4));
    check(pending == 0, "records still expected after the abort");

    phase = "clean job after abort";
    jobs.delete();
    begin
      agg_job job = add_job(jobs, "after abort");
      job.set_size(64 + urand(0, 32), 64);
      job.set_searches(2, 0);
      job.rx = urand(0, 3);
      job.ry = urand(0, 3);
      job.place = PlaceMixed;
    end
    ready_percent = 80;
    run_jobs(jobs, 1'b0);
  endtask

  // Long write stalls, which must throttle ready_o and lose no record
  task automatic phase_stalls();
    agg_job jobs[$];
    int low;
    phase = "long write stalls";
    ready_mode = ReadyStalls;
    stall_left = 0;
    run_left = 0;
    set_cost_table(0);
    for (int n = 0; n < 2; n++) begin
      agg_job job = add_job(jobs, "stalls");
      if (n == 0) begin
        job.set_size(992, 64);
        job.set_searches(2, 2);
        job.set_region(0, 0);
      end else begin
        job.set_size(256, 128);
        job.set_searches(1, 0);
        job.set_region(1, 1);
      end
      job.place = PlaceMixed;
    end
    foreach (jobs[n]) jobs[n].build();
    stream(jobs, 1'b0, -1);
    low = ready_low;
    drain(400000);
    check(low > 0, "ready_o never fell during long write stalls");
    ready_mode = ReadyAlways;
  endtask

  // 10-bit jobs. White against black with the largest vector costs takes the 64x64 and
  // 64x32 costs past 2^21, beside the same job at 8 bits. Random 10-bit jobs follow,
  // alternating with 8-bit ones.
  task automatic phase_ten_bit();
    agg_job jobs[$];
    int high;
    begin_phase("10-bit white against black", ReadyRandom, 70, 2);
    high = cover_high_cost;
    for (int n = 0; n < 4; n++) begin
      agg_job job = add_job(jobs, (n == 1) ? "8-bit white against black" :
                                             "10-bit white against black");
      job.depth10 = (n != 1);
      job.set_size((n == 3) ? 80 : 64, (n == 3) ? 72 : 64);
      job.set_searches(2, 0);
      job.lambda = 4095;
      job.set_region(2, 2);
      job.pattern = PatternWhite;
      job.predict = PredictAny;
      job.place = (n == 2) ? PlaceMixed : PlaceSame;
      job.base_x = 16 * urand(-400, 400);
      job.base_y = 4 * urand(-500, 500);
    end
    run_jobs(jobs, 1'b0);
    check(cover_high_cost > high, "no area record with cost bits 22:21 set");

    begin_phase("10-bit random", ReadyRandom, 80, 1);
    jobs.delete();
    for (int n = 0; n < 8; n++) begin
      agg_job job = add_job(jobs, (n % 2 == 0) ? "random 10-bit" : "random 8-bit");
      job.depth10 = (n % 2 == 0);
      pick_size(job, 4 + n);
      pick_searches(job);
      pick_region(job, BeatBudget / 2);
      pick_spread(job);
      pick_base(job);
      job.place = PlaceMixed;
      if (n == 2) job.pattern = PatternWide;
      if (n == 4) job.pattern = PatternMax;
    end
    run_jobs(jobs, 1'b0);
  endtask

  // Four searches that close one area, each pass of L beats after P predictor reads, so
  // a pass begins every L + P cycles as in ime at full rate. ime holds two started
  // searches beside the one in the array. Reports the cycles of ready_o low and those in
  // which no started search was left. Passes that begin at least PassSpacing cycles apart
  // must never be held, and with a queue of FullRateDepth no pass may be.
  task automatic phase_short_passes();
    agg_job jobs[$];
    int pass_rx[7] = '{0, 4, 6, 4, 12, 14, 8};
    int pass_ry[7] = '{0, 0, 1, 2, 1, 1, 2};
    int predictor_reads[2] = '{1, 8};
    ready_mode = ReadyAlways;
    set_cost_table(0);
    for (int reads = 0; reads < 2; reads++) begin
      for (int n = 0; n < 7; n++) begin
        agg_job job;
        int spacing;
        jobs.delete();
        job = add_job(jobs, "short passes");
        job.set_size(128, 64);
        fast_pairs(job);
        job.set_region(pass_rx[n], pass_ry[n]);
        spacing = job.beats() + predictor_reads[reads];
        job.pass_spacing = spacing;
        phase = $sformatf("short passes, L %0d, P %0d", job.beats(), predictor_reads[reads]);
        run_jobs(jobs, 1'b0);
        $display("%s: ready_o low for %0d cycles, array held for %0d cycles in %0d passes", phase,
                 ready_low, held_low, job.passes.size());
        if (spacing >= PassSpacing || Cfg.AreaQueueDepth >= FullRateDepth) begin
          check(ready_low == 0 && held_low == 0, $sformatf(
                "ready_o low for %0d cycles with passes %0d cycles apart, queue of %0d", ready_low,
                spacing, Cfg.AreaQueueDepth));
        end
      end
    end
  endtask

  // Smallest regions at the highest pass rate: one beat a pass after one predictor read,
  // four searches with pairing, every residue of bw and bh modulo four. Two jobs of each
  // shape run back to back, so the closes at the end of the first meet the start of the
  // second. The last area column of bw % 4 == 1 and the last stripe of an odd bh bring
  // eight closes within sixteen passes or fewer. ready_o must never fall and no pass may
  // wait.
  task automatic phase_smallest_regions();
    agg_job jobs[$];
    ready_mode = ReadyAlways;
    set_cost_table(0);
    for (int width_residue = 0; width_residue < 4; width_residue++) begin
      for (int height_residue = 0; height_residue < 4; height_residue++) begin
        int spacing;
        jobs.delete();
        for (int n = 0; n < 2; n++) begin
          agg_job job = add_job(jobs, "smallest regions");
          job.set_size(16 * (8 + width_residue) - urand(0, 15),
                       16 * (4 + height_residue) - urand(0, 15));
          fast_pairs(job);
          job.set_region(0, 0);
          job.pass_spacing = job.beats() + 1;
        end
        spacing = jobs[0].pass_spacing;
        phase = $sformatf("smallest regions, bw %0d, bh %0d", jobs[0].bw, jobs[0].bh);
        run_jobs(jobs, 1'b0);
        $display("%s: ready_o low for %0d cycles, array held for %0d cycles", phase, ready_low,
                 held_low);
        if (Cfg.AreaQueueDepth >= FullRateDepth) begin
          check(ready_low == 0 && held_low == 0, $sformatf(
                "ready_o low for %0d cycles with passes %0d cycles apart, queue of %0d", ready_low,
                spacing, Cfg.AreaQueueDepth));
        end
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    reports = 0;
    armed = 1'b0;
    cycle = 0;
    phase = "reset";
    pending = 0;
    next_uid = 1;
    next_slot = 0;
    quiet_from = 0;
    beat_history = '0;
    quiet_period = 1'b0;
    quiet_reported = 1'b0;
    cover_idle_beat = 0;
    cover_idle_due = 0;
    cover_idle_quiet = 0;
    cover_job_end = 0;
    cover_open_pause = 0;
    first_beat_at = 0;
    spacing_held = 1'b0;
    starts_seen = 0;
    searches_open = 0;
    abort_cycles = 0;
    abort_reported = 1'b0;
    quiet = 1'b0;
    held_valid = 1'b0;
    held_ready = 1'b0;
    held_abort = 1'b0;
    held_area = '0;
    cover_empty = 0;
    cover_short = 0;
    cover_repeat = 0;
    cover_adjacent = 0;
    cover_right = 0;
    cover_bottom = 0;
    cover_four = 0;
    cover_high_cost = 0;
    cover_ten_bit = 0;
    cover_later_walk = 0;
    ready_mode = ReadyAlways;
    ready_percent = 100;
    stall_left = 0;
    run_left = 0;
    for (int k = 0; k < JobSlots; k++) begin
      slot_job[k] = null;
      release_due[k] = -1;
      released_at[k] = -10;
    end
    job_table = '0;
    job_aggregate = '0;
    engine_cfg = '0;
    sad_valid = 1'b0;
    sad_beat = '0;
    abort = 1'b0;
    search_start = 1'b0;
    area_ready = 1'b1;

    // Reset falls after the first edge so that it is seen from any start state;
    // the checks wait for it because the state before it is arbitrary
    $assertoff;
    rst_n = 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    $asserton;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    armed = 1'b1;
    @(negedge clk);

    phase_random(16, ReadyAlways);
    phase_full_search();
    phase_directed();
    phase_bypass();
    phase_four_searches(1'b0);
    phase_four_searches(1'b1);
    phase_passes();
    phase_on_off();
    phase_random(16, ReadyRandom);
    phase_wide_costs();
    phase_abort();
    phase_stalls();
    phase_ten_bit();
    phase_short_passes();
    phase_smallest_regions();

    phase = "end";
    $display("%0d jobs in %0d cycles", next_uid - 1, cycle);
    $display("cover: empty intersection %0d, list below four %0d, repeat within three cycles %0d",
             cover_empty, cover_short, cover_repeat);
    $display("cover: repeat in the next cycle %0d", cover_adjacent);
    $display("cover: right edge close %0d, bottom edge close %0d, four searches open %0d",
             cover_right, cover_bottom, cover_four);
    $display("cover: idle_o low after a beat %0d, with a record due %0d", cover_idle_beat,
             cover_idle_due);
    $display("cover: idle_o high in quiet periods %0d, at job ends %0d, with areas open %0d",
             cover_idle_quiet, cover_job_end, cover_open_pause);
    check(cover_empty > 0, "no empty intersection was checked");
    check(cover_short > 0, "no list below four was checked");
    check(cover_repeat > 0, "no vector repeated within three cycles");
    check(cover_adjacent > 0, "no vector repeated in the next cycle");
    check(cover_right > 0, "no area closed at the right edge was checked");
    check(cover_bottom > 0, "no area closed at the bottom edge was checked");
    check(cover_four > 0, "never four searches with open areas");
    $display("cover: 10-bit records %0d, records with cost bits 22:21 set %0d", cover_ten_bit,
             cover_high_cost);
    check(cover_ten_bit > 0, "no 10-bit area record was checked");
    $display("cover: area records of a later pass %0d", cover_later_walk);
    check(cover_idle_beat > 0, "idle_o was never checked after a beat");
    check(cover_idle_due > 0, "idle_o was never checked with a record due");
    check(cover_idle_quiet > 0, "idle_o was never checked in a quiet period");
    check(cover_job_end > 0, "idle_o was never checked at the end of a job");
    check(cover_open_pause > 0, "idle_o was never checked with areas open between stripes");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wme_agg failed");
    $finish;
  end

endmodule
