// Functional cover points of the test plan

// Read burst seen at the master port
class wme_cover_read;
  int id;
  maddr_t addr;
  int beats;
  bit error_seen;
endclass

// Write burst seen at the master port
class wme_cover_write;
  maddr_t addr;
  int len;
  int beats;
  longint unsigned last_cycle;
  int index;
endclass

// Address range of a picture, field or record of a job
class wme_cover_region;
  maddr_t lo;
  maddr_t hi;
  string kind;
  int index;
endclass

// Hits are plain counters, because Verilator's covergroups report nothing. The
// port monitor counts bus, register and interrupt events; jobs are analysed
// against the model when they are expected and counted when their completion
// entry is checked.
class wme_cover;
  virtual wme_tb_if vif;
  wme_model model;
  wme_tally tally;
  string names[$];
  longint unsigned hits[string];

  // Jobs
  bit marks[string];
  string last_layout;
  int last_aggregate = -1;
  int last_depth10 = -1;
  string job_points[int][$];
  wme_job_result analysed[int];
  wme_cover_region regions[$];
  wme_cover_region open_records[$];

  // Tie analysis repeats the integer and fractional search, so it stops at a budget
  // of candidate evaluations per test
  localparam longint unsigned TieBudget = 1_000_000;
  localparam longint unsigned TieBudgetPerf = 50_000;
  longint unsigned tie_budget;
  longint unsigned tie_spent;
  int tie_blocks;
  int tie_blocks_skipped;
  int block_pixels[256];
  int window_pixels[];
  int window_width;

  // Clip analysis evaluates the filter sums behind the reported fractional vectors of
  // 10-bit jobs, within its own budget of sums per test
  localparam longint unsigned ClipBudget = 300_000;
  localparam longint unsigned ClipBudgetPerf = 20_000;
  longint unsigned clip_budget;
  longint unsigned clip_spent;

  // Master port
  wme_cover_read reads[$];
  wme_cover_write aws[$];
  wme_cover_write bwait[$];

  // Register port and the registers software wrote
  bit lw_addr_valid;
  bit lw_data_valid;
  bit [11:0] lw_addr;
  bit [31:0] lw_data;
  bit [3:0] lw_strb;
  bit lr_pending;
  bit [11:0] lr_addr;
  bit [31:0] regs[bit [11:0]];
  int desc_cons;
  int cmpl_prod;
  int cmpl_last_slot;
  bit out_of_reset;
  bit irq_prev;

  function new(virtual wme_tb_if vif, wme_model model, wme_tally tally);
    string test_name;
    this.vif   = vif;
    this.model = model;
    this.tally = tally;
    if (!$value$plusargs("cover_tie_budget=%d", tie_budget)) begin
      tie_budget = TieBudget;
      // The full budget measured about a fifth more CPU time on perf_small
      if ($value$plusargs("test=%s", test_name) && test_name.substr(0, 4) == "perf_")
        tie_budget = TieBudgetPerf;
    end
    clip_budget = ClipBudget;
    if ($value$plusargs("test=%s", test_name) && test_name.substr(0, 4) == "perf_")
      clip_budget = ClipBudgetPerf;
    declare_points();
    clear_port();
  endfunction

  function void declare(string name);
    names.push_back(name);
    hits[name] = 0;
  endfunction

  function void hit(string name);
    if (!hits.exists(name)) begin
      tally.check(0, {"cover point not declared: ", name});
      return;
    end
    hits[name]++;
  endfunction

  function void declare_points();
    string list[$];
    list = '{
        // Job shapes
        "job_p",
        "job_b",
        "job_pair",
        "job_pair_two_refs",
        "two_lists_same_reference",
        "frac_on",
        "frac_off",
        "level_c",
        "level_cplus",
        "level_cplus_short_stripe",
        "pairing_shared",
        "pairing_two_shared",
        "pairing_crossed",
        "pairing_unshared",
        "pair_independent",
        "merged_p",
        "merged_pair",
        "merged_range_wide",
        "window_layout_change",
        "layer_0",
        "layer_1",
        "layer_2",
        "layer_3",
        "gop_flat",
        "gop_16",
        "gop_level_top",
        "gop_level_mid",
        "size_width_not_16",
        "size_height_not_16",
        "size_width_not_4",
        "size_height_not_4",
        "size_one_block",
        "stride_padded",
        "filter_h264",
        "filter_hevc",
        "filter_bilinear",
        "lambda_large",
        "cost_table_zero",
        // Ranges and predictors
        "range_x_limit",
        "range_x_merged_limit",
        "range_y_limit",
        "range_x_zero",
        "range_y_zero",
        "refine_whole",
        "refine_zero",
        "pred_none",
        "pred_zero",
        "pred_centre",
        "pred_spatial_colocated",
        "pred_spatial_left",
        "pred_spatial_right",
        "pred_spatial_up",
        "pred_spatial_down",
        "pred_temporal",
        "pred_spatial_edge",
        "pred_clamp_left",
        "pred_clamp_right",
        "pred_clamp_top",
        "pred_clamp_bottom",
        "pred_saturated",
        "centre_clamp_left",
        "centre_clamp_right",
        "centre_clamp_top",
        "centre_clamp_bottom",
        "temporal_distance_16",
        "temporal_negative",
        "tie_magnitude",
        "tie_vertical",
        "tie_horizontal",
        "tie_fractional",
        // Partition aggregation
        "area_empty_candidates",
        "area_short_list",
        "area_right_edge",
        "area_bottom_edge",
        "aggregate_four_searches",
        "aggregate_then_plain",
        "plain_then_aggregate",
        // Further references
        "passes_1",
        "passes_2",
        "passes_3",
        "passes_4",
        "passes_5",
        "passes_6",
        "passes_7",
        "passes_8",
        "window_shared_in_picture",
        "sum_write",
        "bipred_index_1",
        "bipred_index_2",
        "bipred_index_3",
        "reason_further_references",
        // Sample depth
        "depth_8",
        "depth_10",
        "depth10_pair",
        "depth10_pairing_shared",
        "depth10_merged",
        "depth10_aggregate",
        "depth10_level_cplus",
        "depth10_frac",
        "depth_8_then_10",
        "depth_10_then_8",
        "clip_low_10",
        "clip_high_10",
        // Validation and producers
        "reason_size",
        "reason_stride",
        "reason_references",
        "reason_range",
        "reason_refinement",
        "reason_merged",
        "reason_gop",
        "reason_layer",
        "reason_scale",
        "reason_own_field",
        "reason_distance",
        "reason_producer",
        "reason_aggregate_level",
        "reason_aggregate_region",
        "producer_earlier",
        "producer_later",
        "producer_mutual",
        "producer_inflight",
        // Completions and errors
        "status_valid",
        "status_invalid",
        "status_read_error",
        "status_write_error",
        "status_source_failed",
        "read_error_reference",
        "read_error_current",
        "read_error_source",
        "read_error_descriptor",
        "read_error_lsb",
        "write_error_record",
        "write_error_completion",
        "resp_slverr",
        "resp_decerr",
        "fault_descriptor_read",
        "fault_completion_write",
        "status_halted",
        "ctrl_init",
        // Abort and reset
        "abort_reads_inflight",
        "abort_writes_stalled",
        "abort_responses_pending",
        "abort_completion_inflight",
        "abort_no_traffic",
        "abort_zero_strobe",
        "status_aborting",
        "reset_in_traffic",
        "reset_first_cycle_access",
        // Rings and interrupts
        "desc_ring_full",
        "desc_ring_wrap",
        "cmpl_ring_full",
        "cmpl_ring_wrap",
        "status_cmpl_full",
        "irq_raised",
        "irq_cleared",
        "irq_completion",
        "irq_job_error",
        "irq_abort_done",
        "irq_fault",
        "irq_w1c",
        // Registers and counters
        "reg_partial_strobe",
        "reg_unmapped",
        "reg_same_cycle_read_write",
        "counters_cleared",
        "counters_read",
        // Memory timing
        "read_out_of_order",
        "read_interleaved",
        "read_ar_backpressure",
        "read_outstanding_32",
        "read_outstanding_64",
        "write_aw_backpressure",
        "write_w_backpressure",
        "write_b_delay"
    };
    foreach (list[i]) declare(list[i]);
  endfunction

  function void report();
    foreach (names[i]) $display("cover: %s %0d", names[i], hits[names[i]]);
    $display("cover note: ties analysed in %0d block searches, %0d skipped over the budget",
             tie_blocks, tie_blocks_skipped);
  endfunction

  // Jobs

  function void mark(string name);
    marks[name] = 1;
  endfunction

  function void add_region(maddr_t lo, longint unsigned bytes, string kind, int index);
    wme_cover_region region;
    region = new();
    region.lo = lo;
    region.hi = lo + maddr_t'(bytes) - 1;
    region.kind = kind;
    region.index = index;
    regions.push_back(region);
    if (kind == "record") open_records.push_back(region);
  endfunction

  function string region_kind(maddr_t addr);
    string order[3] = '{"source", "reference", "current"};
    foreach (order[k])
    foreach (regions[i])
    if (regions[i].kind == order[k] && addr >= regions[i].lo && addr <= regions[i].hi)
      return order[k];
    return "";
  endfunction

  // A job handed to the scoreboard
  function void on_expect(wme_job_result r);
    wme_desc d;
    longint unsigned picture_bytes;
    longint unsigned lsb_bytes;
    d = r.desc;
    analyse(r);
    if (r.reason != 0) return;
    picture_bytes = longint'((d.height + 3) / 4) * d.stride * 64;
    lsb_bytes = longint'((d.height + 15) / 16) * d.stride * 64;
    if (d.depth10) picture_bytes += lsb_bytes;
    add_region(maddr_t'(d.cur_a) << 6, picture_bytes, "current", r.index);
    if (d.pair) add_region(maddr_t'(d.cur_b) << 6, picture_bytes, "current", r.index);
    if (d.depth10) begin
      add_region(maddr_t'(lsb_plane(d.cur_a, d.stride, d.height)) << 6, lsb_bytes, "lsb", r.index);
      if (d.pair)
        add_region(maddr_t'(lsb_plane(d.cur_b, d.stride, d.height)) << 6, lsb_bytes, "lsb",
                   r.index);
    end
    for (int s = 0; s < 4; s++) begin
      if (!d.present(s)) continue;
      add_region(maddr_t'(d.ref_pic[s]) << 6, picture_bytes, "reference", r.index);
      if (d.depth10)
        add_region(maddr_t'(lsb_plane(d.ref_pic[s], d.stride, d.height)) << 6, lsb_bytes, "lsb",
                   r.index);
      add_region(maddr_t'(d.record[s]) << 6, 64 * d.blocks_x() * d.blocks_y(), "record", r.index);
      if (d.spatial_on())
        add_region(maddr_t'(d.spatial[s]) << 6, 64 * d.src_blocks_x * d.src_blocks_y, "source",
                   r.index);
      if (d.temporal_on())
        add_region(maddr_t'(d.temporal[s]) << 6, 64 * d.blocks_x() * d.blocks_y(), "source",
                   r.index);
    end
  endfunction

  // A job whose completion entry was checked
  function void on_completion(wme_job_result r, bit [7:0] status);
    string points[$];
    if (status[0]) hit("status_valid");
    if (status[1]) hit("status_invalid");
    if (status[2]) hit("status_read_error");
    if (status[3]) hit("status_write_error");
    if (status[4]) hit("status_source_failed");
    if (!analysed.exists(r.index) || analysed[r.index] != r) analyse(r);
    points = job_points[r.index];
    foreach (points[i]) hit(points[i]);
    if (r.reason == 0 && r.records_defined) begin
      if (last_layout != "" && layout(r.desc) != last_layout) hit("window_layout_change");
      last_layout = layout(r.desc);
      if (last_aggregate == 1 && !r.desc.aggregate) hit("aggregate_then_plain");
      if (last_aggregate == 0 && r.desc.aggregate) hit("plain_then_aggregate");
      last_aggregate = int'(r.desc.aggregate);
      if (last_depth10 == 0 && r.desc.depth10) hit("depth_8_then_10");
      if (last_depth10 == 1 && !r.desc.depth10) hit("depth_10_then_8");
      last_depth10 = int'(r.desc.depth10);
    end
  endfunction

  // Windows of a job: merged or not, stripe height, and searches less shared windows
  function string layout(wme_desc d);
    int partner [4];
    int windows;
    windows = 0;
    for (int s = 0; s < 4; s++) if (d.present(s)) windows++;
    windows -= shared_windows(d, partner);
    return $sformatf("%0d %0d %0d", d.merged, d.level_cplus, windows);
  endfunction

  // A search of B shares the first untaken search of A on its reference
  function int shared_windows(wme_desc d, output int partner[4]);
    int shares;
    for (int s = 0; s < 4; s++) partner[s] = -1;
    shares = 0;
    if (!d.pair || !d.pairing) return 0;
    for (int b = 2; b < 4; b++) begin
      if (!d.present(b)) continue;
      for (int a = 0; a < 2; a++) begin
        if (partner[b] < 0 && d.present(a) && partner[a] < 0 && d.ref_pic[a] == d.ref_pic[b]) begin
          partner[a] = b;
          partner[b] = a;
          shares++;
        end
      end
    end
    return shares;
  endfunction

  function void analyse(wme_job_result r);
    string reasons[16] = '{
        "",
        "reason_size",
        "reason_stride",
        "reason_references",
        "reason_range",
        "reason_refinement",
        "reason_merged",
        "reason_gop",
        "reason_layer",
        "reason_scale",
        "reason_own_field",
        "reason_distance",
        "reason_producer",
        "reason_aggregate_level",
        "reason_aggregate_region",
        "reason_further_references"
    };
    marks.delete();
    if (r.reason > 0 && r.reason <= 15) mark(reasons[r.reason]);
    producers(r);
    if (r.reason == 0 && r.records_defined) begin
      job_modes(r);
      predictors(r);
      ties(r);
      areas(r);
      clips(r);
    end
    analysed[r.index] = r;
    job_points[r.index].delete();
    foreach (marks[name]) job_points[r.index].push_back(name);
  endfunction

  function void job_modes(wme_job_result r);
    wme_desc d;
    int partner[4];
    int shares;
    bit [7:0] table_or;
    string preds[8] = '{
        "pred_zero",
        "pred_centre",
        "pred_spatial_colocated",
        "pred_spatial_left",
        "pred_spatial_right",
        "pred_spatial_up",
        "pred_spatial_down",
        "pred_temporal"
    };
    d = r.desc;

    // References and pictures
    if (!d.pair && d.refs_a == 1) mark("job_p");
    if (d.refs_a == 2 || (d.pair && d.refs_b == 2)) mark("job_b");
    if (d.pair) mark("job_pair");
    if (d.pair && (d.refs_a == 2 || d.refs_b == 2)) mark("job_pair_two_refs");
    if ((d.refs_a == 2 && d.ref_pic[0] == d.ref_pic[1]) ||
        (d.pair && d.refs_b == 2 && d.ref_pic[2] == d.ref_pic[3]))
      mark("two_lists_same_reference");
    mark(d.frac_enable ? "frac_on" : "frac_off");
    mark(d.level_cplus ? "level_cplus" : "level_c");
    if (d.level_cplus && d.blocks_y() % 2 == 1) mark("level_cplus_short_stripe");
    mark(d.depth10 ? "depth_10" : "depth_8");
    if (d.depth10) begin
      if (d.pair) mark("depth10_pair");
      if (d.merged) mark("depth10_merged");
      if (d.aggregate) mark("depth10_aggregate");
      if (d.level_cplus) mark("depth10_level_cplus");
      if (d.frac_enable) mark("depth10_frac");
    end

    // Window sharing
    shares = shared_windows(d, partner);
    if (d.pair && d.pairing) begin
      if ((d.present(2) && partner[2] < 0) || (d.present(3) && partner[3] < 0))
        mark("pairing_unshared");
      if (shares >= 1) mark("pairing_shared");
      if (shares >= 1 && d.depth10) mark("depth10_pairing_shared");
      if (shares == 2) mark("pairing_two_shared");
      if (partner[2] == 1 || partner[3] == 0) mark("pairing_crossed");
    end
    if (d.pair && !d.pairing) mark("pair_independent");

    // Passes, windows shared by searches of one picture, bi-prediction of each index
    if (r.passes.size() >= 1 && r.passes.size() <= 8)
      mark($sformatf("passes_%0d", r.passes.size()));
    foreach (r.passes[p])
    foreach (r.passes[p].windows[w]) begin
      int per_picture[2];
      per_picture = '{0, 0};
      foreach (r.passes[p].windows[w].searches[m])
        per_picture[r.passes[p].windows[w].searches[m] % 4 / 2]++;
      if (per_picture[0] > 1 || per_picture[1] > 1) mark("window_shared_in_picture");
    end
    for (int i = 1; i <= 3; i++)
    if ((r.present(4 * i) && r.present(4 * i + 1)) ||
        (r.present(4 * i + 2) && r.present(4 * i + 3)))
      mark($sformatf("bipred_index_%0d", i));
    if (r.sum_writes.size() > 0) mark("sum_write");
    if (d.merged) mark(d.pair ? "merged_pair" : "merged_p");
    if (d.merged && d.range_x > 48) mark("merged_range_wide");

    // Ladder and GOP
    mark($sformatf("layer_%0d", d.layer));
    if (d.gop_log2 == 0) mark("gop_flat");
    if (d.gop_log2 == 4) mark("gop_16");
    if (d.gop_log2 > 0 && d.gop_level == d.gop_log2) mark("gop_level_top");
    if (d.gop_level > 0 && d.gop_level < d.gop_log2) mark("gop_level_mid");

    // Sizes
    if (d.width % 16 != 0) mark("size_width_not_16");
    if (d.height % 16 != 0) mark("size_height_not_16");
    if (d.width % 4 != 0) mark("size_width_not_4");
    if (d.height % 4 != 0) mark("size_height_not_4");
    if (d.blocks_x() == 1 && d.blocks_y() == 1) mark("size_one_block");
    if (d.stride > d.blocks_x()) mark("stride_padded");

    // Filter and costs in the model when the job was computed
    if (same_filter(TapsH264, 5, 6)) mark("filter_h264");
    if (same_filter(TapsHevc, 6, 8)) mark("filter_hevc");
    if (same_filter(TapsBilinear, 1, 2)) mark("filter_bilinear");
    if (d.lambda >= 2048) mark("lambda_large");
    table_or = 0;
    foreach (model.cost_table[i]) table_or |= model.cost_table[i];
    if (table_or == 0) mark("cost_table_zero");

    // Ranges
    if (d.range_x == 48 && !d.merged) mark("range_x_limit");
    if (d.range_x == 96 && d.merged) mark("range_x_merged_limit");
    if (d.range_y == 24) mark("range_y_limit");
    if (d.range_x == 0) mark("range_x_zero");
    if (d.range_y == 0) mark("range_y_zero");
    if (d.refine_x == d.range_x && d.refine_y == d.range_y) mark("refine_whole");
    if (d.refine_x == 0 && d.refine_y == 0) mark("refine_zero");

    // Predictors
    if (d.pred_enable == 0) mark("pred_none");
    for (int i = 0; i < 8; i++) if (d.pred_enable[i]) mark(preds[i]);
    if (d.temporal_on()) begin
      for (int s = 0; s < 4; s++) begin
        if (!d.present(s)) continue;
        if (abs64(d.dist_cur[s]) == 16 || abs64(d.dist_src[s]) == 16) mark("temporal_distance_16");
        if (d.dist_cur[s] < 0 || d.dist_src[s] < 0) mark("temporal_negative");
      end
    end
  endfunction

  // Area records of an aggregating job: edges, empty candidate sets and short lists.
  // A list of one to three vectors is short; an empty one is an empty set of the 64x32 top.
  function void areas(wme_job_result r);
    wme_desc d;
    int searches;
    d = r.desc;
    if (!d.aggregate) return;
    if (d.blocks_x() % 4 != 0) mark("area_right_edge");
    if (d.blocks_y() % 4 != 0) mark("area_bottom_edge");
    searches = 0;
    for (int s = 0; s < 4; s++) begin
      if (!d.present(s)) continue;
      searches++;
      foreach (r.search[s].area_empty[a]) begin
        if (r.search[s].area_empty[a] != 0) mark("area_empty_candidates");
        if (r.search[s].list_length[a] > 0 && r.search[s].list_length[a] < AreaListLength)
          mark("area_short_list");
      end
    end
    if (searches == 4) mark("aggregate_four_searches");
  endfunction

  function bit same_filter(int taps[8], int shift, int length);
    foreach (taps[k]) if (model.taps[k] != taps[k]) return 0;
    return model.filter_shift == shift && model.filter_length == length;
  endfunction

  // Producer offset of a search and source kind, zero when unused
  function int producer_offset(wme_desc d, int s, int kind);
    bit [7:0] raw;
    if (!d.present(s) || (kind == 0 ? !d.spatial_on() : !d.temporal_on())) return 0;
    raw = kind == 0 ? d.spatial_prod[s] : d.temporal_prod[s];
    return raw == ProducerNone ? 0 : sext8(raw);
  endfunction

  // Producer offsets, and producers that name the job in turn
  function void producers(wme_job_result r);
    wme_desc d;
    wme_desc other;
    int offset;
    d = r.desc;
    for (int s = 0; s < 4; s++) begin
      for (int kind = 0; kind < 2; kind++) begin
        offset = producer_offset(d, s, kind);
        if (offset == 0) continue;
        if (r.reason == 0) mark(offset < 0 ? "producer_earlier" : "producer_later");
        if (!model.results.exists(model.ring(r.index + offset))) continue;
        other = model.results[model.ring(r.index+offset)].desc;
        for (int t = 0; t < 4; t++)
        for (int back = 0; back < 2; back++) begin
          if (producer_offset(other, t, back) == 0) continue;
          if (model.ring(r.index + offset + producer_offset(other, t, back)) == r.index)
            mark("producer_mutual");
        end
      end
    end
  endfunction

  // Spatial and temporal scaling before saturation
  function bit saturates(longint value);
    return value < -32768 || value > 32767;
  endfunction

  // Predictor clamps, saturation and spatial edges per block, centre clamps per stripe
  function void predictors(wme_job_result r);
    wme_desc d;
    int bw;
    int bh;
    int rows;
    int nrows;
    int n;
    int block;
    longint qx;
    longint qy;
    longint vx;
    longint vy;
    longint px;
    longint py;
    longint sx;
    longint sy;
    longint scaled_x;
    longint scaled_y;
    longint ax;
    longint ay;
    longint cx;
    longint cy;
    longint f;
    longint sbx;
    longint sby;
    longint lo;
    longint hi;
    maddr_t field;
    d = r.desc;
    bw = d.blocks_x();
    bh = d.blocks_y();
    rows = d.level_cplus ? 2 : 1;
    for (int s = 0; s < 4; s++) begin
      if (!d.present(s)) continue;
      for (int r0 = 0; r0 < bh; r0 += rows) begin
        nrows = int'(min2(rows, bh - r0));
        n = bw * nrows;

        // Stripe centre before its clamp
        sx = 0;
        sy = 0;
        for (int by = r0; by < r0 + nrows; by++)
        for (int bx = 0; bx < bw; bx++) begin
          model.primary(d, s, bx, by, px, py);
          sx += px;
          sy += py;
        end
        ax = (sx * ((longint'(1) << 24) / n)) >>> 24;
        ay = (sy * ((longint'(1) << 24) / n)) >>> 24;
        cx = 16 * ((ax + 32) >>> 6);
        cy = 4 * ((ay + 8) >>> 4);
        lo = 16 * ceil_div(-d.range_x - 15, 16);
        hi = 16 * floor_div(d.width - 1 - 16 * (bw - 1) + d.range_x, 16);
        if (cx < lo) mark("centre_clamp_left");
        if (cx > hi) mark("centre_clamp_right");
        lo = 4 * ceil_div(-(16 * r0 + 16 * nrows + d.range_y - 1), 4);
        hi = 4 * floor_div(d.height - 1 - 16 * r0 + d.range_y, 4);
        if (cy < lo) mark("centre_clamp_top");
        if (cy > hi) mark("centre_clamp_bottom");

        // Predictors of each block against the range around the centre used
        for (int by = r0; by < r0 + nrows; by++)
        for (int bx = 0; bx < bw; bx++) begin
          cx = r.search[s].cx[by];
          cy = r.search[s].cy[by];
          for (int i = 2; i < 8; i++) begin
            if (!d.pred_enable[i]) continue;
            model.predictor(d, s, bx, by, i, qx, qy);
            vx = (qx + 2) >>> 2;
            vy = (qy + 2) >>> 2;
            if (vx < cx - d.range_x) mark("pred_clamp_left");
            if (vx > cx + d.range_x) mark("pred_clamp_right");
            if (vy < cy - d.range_y) mark("pred_clamp_top");
            if (vy > cy + d.range_y) mark("pred_clamp_bottom");
            if (i == 7) begin
              block = by * bw + bx;
              field = maddr_t'(d.temporal[s]);
              f = longint'(d.dist_cur[s]) * (d.dist_src[s] < 0 ? -1 : 1) *
                  Recip[abs64(d.dist_src[s])];
              scaled_x = (model.source_vector(field, block, 0) * f + 8192) >>> 14;
              scaled_y = (model.source_vector(field, block, 1) * f + 8192) >>> 14;
              if (saturates(scaled_x) || saturates(scaled_y)) mark("pred_saturated");
            end else begin
              block = model.spatial_block(d, bx, by, i, 0);
              field = maddr_t'(d.spatial[s]);
              scaled_x = (model.source_vector(field, block, 0) * d.mv_scale_x + 128) >>> 8;
              scaled_y = (model.source_vector(field, block, 1) * d.mv_scale_y + 128) >>> 8;
              if (saturates(scaled_x) || saturates(scaled_y)) mark("pred_saturated");
              sbx = min2(((16 * longint'(bx) + 8) * d.pos_scale_x) >> 20, d.src_blocks_x - 1);
              sby = min2(((16 * longint'(by) + 8) * d.pos_scale_y) >> 20, d.src_blocks_y - 1);
              if ((i == 3 && sbx == 0) || (i == 4 && sbx == d.src_blocks_x - 1) ||
                  (i == 5 && sby == 0) || (i == 6 && sby == d.src_blocks_y - 1))
                mark("pred_spatial_edge");
            end
          end
        end
      end
    end
  endfunction

  // Filter sum of an even quarter position before its clip, from the model's plane
  function longint unclipped(wme_plane plane, longint a, longint b);
    longint x;
    longint y;
    longint sum;
    x = a >>> 2;
    y = b >>> 2;
    clip_spent++;
    if (a[1] == 1'b1 && b[1] == 1'b0) return plane.round_shift(plane.hraw(x, y), plane.shift);
    sum = 0;
    if (a[1] == 1'b0) begin
      for (int k = -3; k <= 4; k++)
      if (plane.tap_used(k)) sum += longint'(plane.taps[k+3]) * plane.at(x, y + k);
      return plane.round_shift(sum, plane.shift);
    end
    for (int m = -3; m <= 4; m++)
    if (plane.tap_used(m)) sum += longint'(plane.taps[m+3]) * plane.hraw(x, y + m);
    return plane.round_shift(sum, 2 * plane.shift);
  endfunction

  // Clips at 0 and at 1023 among the half samples behind the reported fractional
  // vectors of a 10-bit job's block records
  function void clips(wme_job_result r);
    wme_desc d;
    wme_plane ref_plane;
    bit [15:0] qx;
    bit [15:0] qy;
    longint a[2];
    longint b[2];
    longint raw;
    int uses;
    int x0;
    int y0;
    bit seen[longint];
    d = r.desc;
    if (!d.depth10 || !d.frac_enable) return;
    for (int s = 0; s < 4; s++) begin
      if (!d.present(s) || clip_spent >= clip_budget) continue;
      ref_plane = new();
      ref_plane.taps = model.taps;
      ref_plane.shift = model.filter_shift;
      ref_plane.length = model.filter_length;
      ref_plane.load(model.mem, d.ref_pic[s], d.stride, d.width, d.height, 1);
      seen.delete();
      foreach (r.search[s].rec[block])
      for (int p = 0; p < 9; p++) begin
        if (clip_spent >= clip_budget) break;
        qx = r.search[s].rec[block][32*p+:16];
        qy = r.search[s].rec[block][32*p+16+:16];
        if (qx[1:0] == 2'b00 && qy[1:0] == 2'b00) continue;
        x0 = 16 * (block % r.bw) + PartU[p];
        y0 = 16 * (block / r.bw) + PartW[p];
        for (int w = 0; w < PartHeight[p]; w++)
        for (int u = 0; u < PartWidth[p]; u++) begin
          a[0] = 4 * (x0 + u) + sext16(qx);
          b[0] = 4 * (y0 + w) + sext16(qy);
          uses = 1;
          if (a[0][0] == 1'b1 || b[0][0] == 1'b1) begin
            uses = 2;
            a[1] = a[0] + (a[0][0] ? 1 : 0);
            b[1] = b[0] + (b[0][0] ? 1 : 0);
            a[0] = a[0] - (a[0][0] ? 1 : 0);
            b[0] = b[0] - (b[0][0] ? 1 : 0);
          end
          for (int k = 0; k < uses; k++) begin
            if (a[k][1] == 1'b0 && b[k][1] == 1'b0) continue;
            if (seen.exists((a[k] << 24) + b[k])) continue;
            seen[(a[k]<<24)+b[k]] = 1;
            raw = unclipped(ref_plane, a[k], b[k]);
            if (raw < 0) mark("clip_low_10");
            if (raw > 1023) mark("clip_high_10");
          end
        end
      end
    end
  endfunction

  // Ties: the key of the best candidate against every other candidate of equal cost,
  // for the integer search and both fractional passes of each partition
  function void ties(wme_job_result r);
    wme_desc d;
    wme_plane cur[2];
    wme_plane refs[4];
    int bw;
    int bh;
    d  = r.desc;
    bw = d.blocks_x();
    bh = d.blocks_y();
    for (int s = 0; s < 4; s++) begin
      if (!d.present(s)) continue;
      for (int block = 0; block < bw * bh; block++) begin
        if (tie_spent >= tie_budget) begin
          tie_blocks_skipped++;
          continue;
        end
        if (refs[s] == null) begin
          refs[s] = new();
          refs[s].taps = model.taps;
          refs[s].shift = model.filter_shift;
          refs[s].length = model.filter_length;
          refs[s].load(model.mem, d.ref_pic[s], d.stride, d.width, d.height, d.depth10);
        end
        if (cur[s/2] == null) begin
          cur[s/2] = new();
          cur[s/2].load(model.mem, s < 2 ? d.cur_a : d.cur_b, d.stride, d.width, d.height,
                        d.depth10);
        end
        block_ties(r, s, block % bw, block / bw, cur[s/2], refs[s]);
        tie_blocks++;
      end
    end
  endfunction

  // Current block and the replicated window area in plain arrays, so a candidate's
  // SAD costs one read per pixel
  function void load_block(wme_plane cur, wme_plane ref_plane, int x0, int y0, longint xlo,
                           longint xhi, longint ylo, longint yhi);
    int height;
    window_width = int'(xhi - xlo) + 16;
    height = int'(yhi - ylo) + 16;
    window_pixels = new[window_width * height];
    for (int w = 0; w < 16; w++)
    for (int u = 0; u < 16; u++) block_pixels[16*w+u] = cur.cur_at(x0 + u, y0 + w);
    for (int y = 0; y < height; y++)
    for (int x = 0; x < window_width; x++)
    window_pixels[y*window_width+x] = ref_plane.at(x0 + xlo + x, y0 + ylo + y);
  endfunction

  // SADs of the four 8x8 quadrants at a vector inside the window area
  function void quadrant_sads(longint xlo, longint ylo, longint vx, longint vy,
                              output longint quad[4]);
    int origin;
    int diff;
    for (int q = 0; q < 4; q++) quad[q] = 0;
    origin = int'(vy - ylo) * window_width + int'(vx - xlo);
    for (int w = 0; w < 16; w++)
    for (int u = 0; u < 16; u++) begin
      diff = block_pixels[16*w+u] - window_pixels[origin+w*window_width+u];
      quad[(w/8)*2+u/8] += diff < 0 ? -diff : diff;
    end
  endfunction

  function void key_level(longint cost_a, longint ax, longint ay, longint cost_b, longint bx,
                          longint by);
    if (cost_a != cost_b || (ax == bx && ay == by)) return;
    if (abs64(ax) + abs64(ay) != abs64(bx) + abs64(by)) mark("tie_magnitude");
    else if (ay != by) mark("tie_vertical");
    else mark("tie_horizontal");
  endfunction

  function void block_ties(wme_job_result r, int s, int bx, int by, wme_plane cur,
                           wme_plane ref_plane);
    wme_desc d;
    int x0;
    int y0;
    longint cx;
    longint cy;
    longint xlo;
    longint xhi;
    longint ylo;
    longint yhi;
    longint px;
    longint py;
    longint qx;
    longint qy;
    longint vx;
    longint vy;
    longint bpx;
    longint bpy;
    longint bp_cost;
    longint rx0;
    longint ry0;
    longint quad[4];
    longint sad[9];
    longint cost;
    longint cand_x[$];
    longint cand_y[$];
    longint ux[$];
    longint uy[$];
    longint costs[$];
    bit seen[longint];
    int best;
    longint best_cost;
    longint best_x;
    longint best_y;
    longint step;
    longint start_x;
    longint start_y;
    longint nx;
    longint ny;
    d   = r.desc;
    x0  = 16 * bx;
    y0  = 16 * by;
    cx  = r.search[s].cx[by];
    cy  = r.search[s].cy[by];
    xlo = cx - d.range_x;
    xhi = cx + d.range_x;
    ylo = cy - d.range_y;
    yhi = cy + d.range_y;
    model.primary(d, s, bx, by, px, py);
    load_block(cur, ref_plane, x0, y0, xlo, xhi, ylo, yhi);

    // Enabled predictors, then the region around the best of them
    bpx = cx;
    bpy = cy;
    bp_cost = -1;
    for (int i = 0; i < 8; i++) begin
      if (!d.pred_enable[i]) continue;
      if (i == 1) begin
        qx = 4 * cx;
        qy = 4 * cy;
      end else begin
        model.predictor(d, s, bx, by, i, qx, qy);
      end
      vx = clamp((qx + 2) >>> 2, xlo, xhi);
      vy = clamp((qy + 2) >>> 2, ylo, yhi);
      cand_x.push_back(vx);
      cand_y.push_back(vy);
      quadrant_sads(xlo, ylo, vx, vy, quad);
      tie_spent++;
      cost = quad[0] + quad[1] + quad[2] + quad[3] + model.mvcost(d.lambda, 4 * vx, 4 * vy, px, py);
      if (bp_cost < 0 || key_less(cost, 4 * vx, 4 * vy, bp_cost, 4 * bpx, 4 * bpy)) begin
        bp_cost = cost;
        bpx = vx;
        bpy = vy;
      end
    end
    rx0 = clamp(bpx - d.refine_x, xlo, xhi - 2 * d.refine_x);
    ry0 = clamp(bpy - d.refine_y, ylo, yhi - 2 * d.refine_y);
    for (longint y = ry0; y <= ry0 + 2 * d.refine_y; y++)
    for (longint x = rx0; x <= rx0 + 2 * d.refine_x; x++) begin
      cand_x.push_back(x);
      cand_y.push_back(y);
    end

    // Nine partition costs of every distinct candidate
    foreach (cand_x[c]) begin
      if (seen.exists((cand_x[c] << 20) + cand_y[c])) continue;
      seen[(cand_x[c]<<20)+cand_y[c]] = 1;
      ux.push_back(cand_x[c]);
      uy.push_back(cand_y[c]);
      quadrant_sads(xlo, ylo, cand_x[c], cand_y[c], quad);
      tie_spent++;
      model.partition_sads(quad, sad);
      for (int p = 0; p < 9; p++)
      costs.push_back(sad[p] + model.mvcost(d.lambda, 4 * cand_x[c], 4 * cand_y[c], px, py));
    end

    for (int p = 0; p < 9; p++) begin
      // The key over every candidate, then each candidate of equal cost against it
      best = 0;
      foreach (ux[c])
      if (key_less(costs[9*c+p], 4 * ux[c], 4 * uy[c], costs[9*best+p], 4 * ux[best], 4 * uy[best]))
        best = c;
      foreach (ux[c])
      key_level(costs[9*best+p], 4 * ux[best], 4 * uy[best], costs[9*c+p], 4 * ux[c], 4 * uy[c]);
      if (!d.frac_enable) continue;

      // Half pass, then quarter pass, from the integer best
      best_cost = costs[9*best+p];
      best_x = 4 * ux[best];
      best_y = 4 * uy[best];
      for (int pass = 0; pass < 2; pass++) begin
        step = (pass == 0) ? 2 : 1;
        start_x = best_x;
        start_y = best_y;
        for (longint dy = -1; dy <= 1; dy++)
        for (longint dx = -1; dx <= 1; dx++) begin
          if (dx == 0 && dy == 0) continue;
          nx = start_x + dx * step;
          ny = start_y + dy * step;
          if (!model.axis_inside(nx, x0 + PartU[p], PartWidth[p], x0 + xlo, x0 + xhi + 15))
            continue;
          if (!model.axis_inside(ny, y0 + PartW[p], PartHeight[p], y0 + ylo, y0 + yhi + 15))
            continue;
          cost = model.frac_sad(cur, ref_plane, x0, y0, p, nx, ny) +
              model.mvcost(d.lambda, nx, ny, px, py);
          tie_spent++;
          if (cost == best_cost) mark("tie_fractional");
          if (key_less(cost, nx, ny, best_cost, best_x, best_y)) begin
            best_cost = cost;
            best_x = nx;
            best_y = ny;
          end
        end
      end
    end
  endfunction

  // Master and register ports

  function void clear_port();
    reads.delete();
    aws.delete();
    bwait.delete();
    open_records.delete();
    regs.delete();
    lw_addr_valid = 0;
    lw_data_valid = 0;
    lr_pending = 0;
    desc_cons = 0;
    cmpl_prod = 0;
    cmpl_last_slot = -1;
    irq_prev = 0;
  endfunction

  function int outstanding();
    return reads.size() + aws.size() + bwait.size();
  endfunction

  function longint unsigned reg_value(bit [11:0] addr);
    return regs.exists(addr) ? longint'(regs[addr]) : 0;
  endfunction

  function maddr_t desc_base();
    return (maddr_t'(reg_value(RegDescBaseHi) & 'hFF) << 32) |
        maddr_t'(reg_value(RegDescBaseLo) & 'hFFFF_FFC0);
  endfunction

  function maddr_t cmpl_base();
    return (maddr_t'(reg_value(RegCmplBaseHi) & 'hFF) << 32) |
        maddr_t'(reg_value(RegCmplBaseLo) & 'hFFFF_FFE0);
  endfunction

  function bit in_desc_ring(maddr_t addr);
    return addr >= desc_base() && addr < desc_base() + 128 * maddr_t'(reg_value(RegDescSize));
  endfunction

  function bit in_cmpl_ring(maddr_t addr);
    return addr >= cmpl_base() && addr < cmpl_base() + 32 * maddr_t'(reg_value(RegCmplSize));
  endfunction

  function bit mapped(bit [11:0] addr);
    return addr <= RegDescCons || (addr >= RegCmplBaseLo && addr <= RegCmplCons) ||
        (addr >= RegFilterTaps0 && addr <= RegFilterCtrl) ||
        (addr >= RegRdRef && addr <= RegStripeCyc + 4) ||
        (addr >= RegCostTable && addr < RegCostTable + 256);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      observe();
    end
  endtask

  function void observe();
    wme_pkg::axi_req_t req;
    wme_pkg::axi_rsp_t rsp;
    bit ar_now;
    bit w_now;
    req = vif.mem_req;
    rsp = vif.mem_rsp;

    // Reset
    if (vif.rst_n !== 1'b1) begin
      if (out_of_reset && outstanding() > 0) hit("reset_in_traffic");
      clear_port();
      out_of_reset = 0;
      return;
    end
    if (!out_of_reset && (vif.reg_req.ar_valid || vif.reg_req.aw_valid))
      hit("reset_first_cycle_access");
    out_of_reset = 1;

    // Interrupt line
    if (vif.irq === 1'b1 && !irq_prev) hit("irq_raised");
    if (vif.irq === 1'b0 && irq_prev) hit("irq_cleared");
    irq_prev = vif.irq === 1'b1;

    // Register port
    ar_now = vif.reg_req.ar_valid && vif.reg_rsp.ar_ready;
    w_now = vif.reg_req.w_valid && vif.reg_rsp.w_ready;
    if (vif.reg_req.aw_valid && vif.reg_rsp.aw_ready) begin
      lw_addr = vif.reg_req.aw_addr;
      lw_addr_valid = 1;
    end
    if (w_now) begin
      lw_data = vif.reg_req.w_data;
      lw_strb = vif.reg_req.w_strb;
      lw_data_valid = 1;
    end
    if (ar_now) begin
      if (w_now && lw_addr_valid && lw_addr == vif.reg_req.ar_addr)
        hit("reg_same_cycle_read_write");
      lr_addr = vif.reg_req.ar_addr;
      lr_pending = 1;
    end
    if (lw_addr_valid && lw_data_valid) begin
      reg_write(lw_addr, lw_data, lw_strb, req, rsp);
      lw_addr_valid = 0;
      lw_data_valid = 0;
    end
    if (lr_pending && vif.reg_rsp.r_valid && vif.reg_req.r_ready) begin
      reg_read(lr_addr, vif.reg_rsp.r_data);
      lr_pending = 0;
    end

    read_channels(req, rsp);
    write_channels(req, rsp);
  endfunction

  function void reg_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, wme_pkg::axi_req_t req,
                          wme_pkg::axi_rsp_t rsp);
    bit [31:0] mask;
    bit [31:0] value;
    int size;
    int prod;
    int previous;
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
    if (strb != 4'hF) hit("reg_partial_strobe");
    if (!mapped(addr)) hit("reg_unmapped");
    previous = int'(reg_value(addr));
    value = (32'(reg_value(addr)) & ~mask) | (data & mask);
    case (addr)
      RegCtrl: begin
        if (strb[0] && data[1]) on_abort(req, rsp);
        if (strb[0] && data[2]) begin
          hit("ctrl_init");
          desc_cons = 0;
          cmpl_prod = 0;
        end
        if (strb[0] && data[3]) hit("counters_cleared");
      end
      RegIrqStatus: if ((data & mask & 32'hF) != 0) hit("irq_w1c");
      RegDescBaseLo, RegDescBaseHi, RegDescSize, RegCmplBaseLo, RegCmplBaseHi, RegCmplSize,
          RegCmplCons:
      regs[addr] = value;
      RegDescProd: begin
        regs[addr] = value;
        size = int'(reg_value(RegDescSize));
        prod = int'(value);
        if (prod < previous) hit("desc_ring_wrap");
        if (size >= 2 && prod < size && ((prod - desc_cons + size) % size) == size - 1)
          hit("desc_ring_full");
      end
      default: ;
    endcase
  endfunction

  function void reg_read(bit [11:0] addr, bit [31:0] data);
    if (!mapped(addr)) hit("reg_unmapped");
    case (addr)
      RegStatus: begin
        if (data[1]) hit("status_halted");
        if (data[2]) hit("status_aborting");
        if (data[3]) hit("status_cmpl_full");
      end
      RegIrqStatus: begin
        if (data[0]) hit("irq_completion");
        if (data[1]) hit("irq_job_error");
        if (data[2]) hit("irq_abort_done");
        if (data[3]) hit("irq_fault");
      end
      RegFaultStatus: begin
        if (data[0]) hit("fault_descriptor_read");
        if (data[1]) hit("fault_completion_write");
      end
      default: ;
    endcase
    if (addr >= RegRdRef && addr <= RegStripeCyc + 4 && data != 0) hit("counters_read");
  endfunction

  // State of the master port when ABORT is written
  function void on_abort(wme_pkg::axi_req_t req, wme_pkg::axi_rsp_t rsp);
    bit completion;
    if (reads.size() > 0) hit("abort_reads_inflight");
    if (aws.size() > 0 && req.w_valid && !rsp.w_ready) hit("abort_writes_stalled");
    if (bwait.size() > 0) hit("abort_responses_pending");
    if (outstanding() == 0) hit("abort_no_traffic");
    completion = 0;
    foreach (aws[i]) if (in_cmpl_ring(aws[i].addr)) completion = 1;
    foreach (bwait[i]) if (in_cmpl_ring(bwait[i].addr)) completion = 1;
    if (completion) hit("abort_completion_inflight");
  endfunction

  function void read_channels(wme_pkg::axi_req_t req, wme_pkg::axi_rsp_t rsp);
    wme_cover_read burst;
    int k;
    if (req.ar_valid && !rsp.ar_ready) hit("read_ar_backpressure");

    // Read data: order against the oldest burst, interleaving against partial bursts
    if (rsp.r_valid && req.r_ready) begin
      k = -1;
      foreach (reads[i]) if (k < 0 && reads[i].id == int'(rsp.r.id)) k = i;
      if (k >= 0) begin
        burst = reads[k];
        if (k != 0) hit("read_out_of_order");
        foreach (reads[i])
        if (i != k && reads[i].beats > 0) begin
          hit("read_interleaved");
          break;
        end
        if (rsp.r.resp != RespOkay && !burst.error_seen) begin
          burst.error_seen = 1;
          hit(rsp.r.resp == RespSlvErr ? "resp_slverr" : "resp_decerr");
          if (in_desc_ring(burst.addr)) hit("read_error_descriptor");
          else if (region_kind(burst.addr) != "") hit({"read_error_", region_kind(burst.addr)});
          foreach (regions[i])
          if (regions[i].kind == "lsb" && burst.addr >= regions[i].lo && burst.addr <= regions[i].hi)
          begin
            hit("read_error_lsb");
            break;
          end
        end
        burst.beats++;
        if (burst.beats == 4) reads.delete(k);
      end
    end

    // Read address, and source reads of a producer that has not completed
    if (req.ar_valid && rsp.ar_ready) begin
      burst = new();
      burst.id = int'(req.ar.id);
      burst.addr = maddr_t'(req.ar.addr);
      reads.push_back(burst);
      if (reads.size() >= 32) hit("read_outstanding_32");
      if (reads.size() >= 64) hit("read_outstanding_64");
      foreach (open_records[i])
      if (burst.addr >= open_records[i].lo && burst.addr <= open_records[i].hi) begin
        hit("producer_inflight");
        break;
      end
    end
  endfunction

  function void write_channels(wme_pkg::axi_req_t req, wme_pkg::axi_rsp_t rsp);
    wme_cover_write burst;
    int slot;
    int size;
    longint unsigned now;
    now = vif.cycle;
    if (req.aw_valid && !rsp.aw_ready) hit("write_aw_backpressure");
    if (req.w_valid && !rsp.w_ready) hit("write_w_backpressure");
    if (req.aw_valid && rsp.aw_ready) begin
      burst = new();
      burst.addr = maddr_t'(req.aw.addr);
      burst.len = int'(req.aw.len);
      burst.index = -1;
      aws.push_back(burst);
    end
    if (req.w_valid && rsp.w_ready && aws.size() > 0) begin
      burst = aws[0];
      if (req.w.strb == '0) hit("abort_zero_strobe");
      if (burst.beats == 0 && in_cmpl_ring(burst.addr)) burst.index = int'(req.w.data[15:0]);
      burst.beats++;
      if (burst.beats > burst.len) begin
        burst.last_cycle = now;
        bwait.push_back(aws.pop_front());
      end
    end

    // Responses: delay after the last data beat, errors by class, completions
    if (rsp.b_valid && req.b_ready && bwait.size() > 0) begin
      burst = bwait.pop_front();
      if (now - burst.last_cycle >= 8) hit("write_b_delay");
      if (rsp.b.resp != RespOkay) begin
        hit(rsp.b.resp == RespSlvErr ? "resp_slverr" : "resp_decerr");
        hit(in_cmpl_ring(burst.addr) ? "write_error_completion" : "write_error_record");
      end else if (in_cmpl_ring(burst.addr)) begin
        size = int'(reg_value(RegCmplSize));
        slot = int'((burst.addr - cmpl_base()) / 32);
        if (slot == 0 && cmpl_last_slot == size - 1) hit("cmpl_ring_wrap");
        cmpl_last_slot = slot;
        cmpl_prod = (slot + 1) % size;
        if ((cmpl_prod + 1) % size == int'(reg_value(RegCmplCons)) % size) hit("cmpl_ring_full");
        if (burst.index >= 0 && reg_value(RegDescSize) >= 2) begin
          desc_cons = (burst.index + 1) % int'(reg_value(RegDescSize));
          for (int i = open_records.size() - 1; i >= 0; i--)
          if (open_records[i].index == burst.index) open_records.delete(i);
        end
      end
    end
  endfunction
endclass
