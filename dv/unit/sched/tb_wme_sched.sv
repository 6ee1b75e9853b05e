// Unit testbench of wme_sched
module tb_wme_sched;

  import wme_pkg::*;

  localparam wme_cfg_t Cfg = WmeDefaultCfg;
  localparam int MaxJobs = 64;
  localparam int NumJobs = 48;
  localparam int StartLatency = 4;
  localparam int HistoryLength = 8;
  localparam int WatchdogCycles = 20000;
  localparam int MaxCycles = 600000;
  localparam int StartMissLimit = 16;
  localparam int StripeMissLimit = 40;
  localparam int RingSlots = 8;
  localparam int MaxReported = 20;

  logic clk;
  logic rst_n;

  job_entry_t [JobSlots-1:0] job_table;
  block_coord_t [JobSlots-1:0] watermark;
  logic param_req_valid;
  slot_t param_req_slot;
  job_search_t param_req_search;
  search_param_t param;
  logic job_start_valid;
  slot_t job_start_slot;
  logic stripe_req_valid;
  logic stripe_req_ready;
  stripe_req_t stripe_req;
  logic stripe_center_valid;
  logic stripe_center_ready;
  stripe_center_t stripe_center;
  logic window_cmd_valid;
  logic window_cmd_ready;
  window_cmd_t window_cmd;
  logic cur_cmd_valid;
  logic cur_cmd_ready;
  cur_cmd_t cur_cmd;
  logic search_valid;
  logic search_ready;
  search_t search;
  logic ime_done_valid;
  search_t ime_done;
  logic stripe_active;
  logic abort;
  logic idle;

  wme_sched #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_table_i(job_table),
      .watermark_i(watermark),
      .param_req_valid_o(param_req_valid),
      .param_req_slot_o(param_req_slot),
      .param_req_search_o(param_req_search),
      .param_i(param),
      .job_start_valid_o(job_start_valid),
      .job_start_slot_o(job_start_slot),
      .stripe_req_valid_o(stripe_req_valid),
      .stripe_req_ready_i(stripe_req_ready),
      .stripe_req_o(stripe_req),
      .stripe_center_valid_i(stripe_center_valid),
      .stripe_center_ready_o(stripe_center_ready),
      .stripe_center_i(stripe_center),
      .window_cmd_valid_o(window_cmd_valid),
      .window_cmd_ready_i(window_cmd_ready),
      .window_cmd_o(window_cmd),
      .cur_cmd_valid_o(cur_cmd_valid),
      .cur_cmd_ready_i(cur_cmd_ready),
      .cur_cmd_o(cur_cmd),
      .search_valid_o(search_valid),
      .search_ready_i(search_ready),
      .search_o(search),
      .ime_done_valid_i(ime_done_valid),
      .ime_done_i(ime_done),
      .stripe_active_o(stripe_active),
      .abort_i(abort),
      .idle_o(idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  localparam int OddCounts[3] = '{3, 5, 7};

  // Results and run state
  int passed;
  int failed;
  int cycle;
  int last_progress;
  int start_miss;
  int stripe_miss;
  int abort_at_job;
  int abort_left;
  bit abort_armed;
  int abort_quiet;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReported) $display("MISMATCH at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Scenario: the descriptor ring
  int ring_size;
  int num_jobs;
  job_t jobs[MaxJobs];
  int job_ring[MaxJobs];
  bit job_invalid[MaxJobs];
  int job_spatial_offset[MaxJobs][NumJobSearches];
  int shape_windows[MaxJobs];
  bit shape_chained[MaxJobs];
  int shape_height[MaxJobs];
  int job_temporal_offset[MaxJobs][NumJobSearches];

  // Further references: parameters of every search k, the pass plan and the directed cases
  search_param_t job_param[MaxJobs][NumJobSearches];
  pass_plan_t job_plan[MaxJobs];
  bit job_aggregate[MaxJobs];
  int job_case[MaxJobs];
  int case_passes[MaxJobs];
  int case_windows[MaxJobs][MaxPasses];
  int case_members[MaxJobs][MaxPasses];

  function automatic int floor_div(int a, int b);
    if (a >= 0) return a / b;
    return -((-a + b - 1) / b);
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int blocks_x(job_t job);
    return ceil_div(int'(job.width), 16);
  endfunction

  function automatic int blocks_y(job_t job);
    return ceil_div(int'(job.height), 16);
  endfunction

  function automatic bit present(job_t job, int s);
    if (s < 2) return (s % 2) < int'(job.refs_a);
    return job.pair && ((s % 2) < int'(job.refs_b));
  endfunction

  // Search k = 4 i + s of a job
  function automatic bit present_k(job_t job, int k);
    return present(job, k % 4) && (k / 4) <= int'(job.more_refs[k%4]);
  endfunction

  function automatic bit further(job_t job);
    return job.more_refs != '0;
  endfunction

  function automatic int walk_key(int k);
    return 8 * ((k % 4) / 2) + 2 * (k / 4) + (k % 2);
  endfunction

  function automatic bit source_enabled(job_t job, int source);
    return (source == 0) ? (|job.pred_enable[6:2]) : job.pred_enable[7];
  endfunction

  function automatic logic [7:0] offset_byte(int offset);
    if (offset == 0) return ProducerNone;
    return 8'(offset);
  endfunction

  function automatic ring_index_t resolve(int ring, int offset);
    return ring_index_t'((ring + offset + 16 * ring_size) % ring_size);
  endfunction

  // One job of a group; producers are offsets into the ring, zero for none
  function automatic void make_job(int n, int group, int layer, int spatial_offset,
                                   int temporal_offset, int src_rows);
    job_t job;
    int refs_pool[3];
    int bare_picture;
    job = '0;
    job.layer = 2'(layer);
    job.group = 8'(group);
    job.level_cplus = $urandom_range(0, 1);
    job.pair = $urandom_range(0, 1);
    job.pairing = job.pair && $urandom_range(0, 1);
    job.merged = ($urandom_range(0, 3) == 0);
    job.frac_enable = $urandom_range(0, 1);
    // Directed jobs alternate in depth, the others draw it
    job.depth10 = (shape_windows[n] > 0) ? n[0] : 1'($urandom_range(0, 1));
    job.refs_a = 2'($urandom_range(1, 2));
    job.refs_b = job.pair ? 2'($urandom_range(1, 2)) : 2'd0;
    case ($urandom_range(
        0, 5
    ))
      0: begin
        job.width  = 13'($urandom_range(1, 16));
        job.height = 12'($urandom_range(1, 16));
      end
      1: begin
        job.width  = 13'(16 * $urandom_range(1, 12));
        job.height = 12'(16 * $urandom_range(1, 6));
      end
      default: begin
        job.width  = 13'($urandom_range(17, 300));
        job.height = 12'($urandom_range(17, 120));
      end
    endcase
    job.range_x = 7'($urandom_range(0, job.merged ? 96 : 48));
    job.range_y = 5'($urandom_range(0, 24));
    job.refine_x = 7'($urandom_range(0, int'(job.range_x)));
    job.refine_y = 5'($urandom_range(0, int'(job.range_y)));
    job.lambda = 12'($urandom);
    job.stride = 16'(blocks_x(job) + $urandom_range(0, 4));
    job.pred_enable = 8'($urandom);
    if (layer == 0) job.pred_enable[6:2] = '0;
    if (spatial_offset != 0 && job.pred_enable[6:2] == '0) job.pred_enable[2] = 1'b1;
    if (temporal_offset != 0) job.pred_enable[7] = 1'b1;
    job.mv_scale_x = 12'h200;
    job.mv_scale_y = 12'h200;
    job.src_blocks_x = 9'($urandom_range(1, 256));
    job.src_blocks_y = 8'(src_rows);
    job.pos_scale_x = 16'($urandom);
    job.pos_scale_y = 16'($urandom_range(1 << 12, 65535));
    job.gop_log2 = 3'd2;
    job.gop_level = 4'd1;
    job.cookie = 32'(n);

    // Walk shape of a directed job: windows and chaining set by pairing, references and
    // range, one block wide and Level C
    if (shape_windows[n] > 0) begin
      job.level_cplus = 1'b0;
      job.merged = 1'b0;
      job.pair = shape_windows[n] >= 3;
      job.pairing = job.pair;
      job.refs_a = 2'(shape_windows[n] == 1 ? 1 : 2);
      job.refs_b = job.pair ? 2'd2 : 2'd0;
      job.width = 13'(16);
      job.height = 12'(shape_height[n]);
      job.range_x = 7'(shape_chained[n] ? 40 : 16);
      job.refine_x = 7'(8);
      job.stride = 16'(blocks_x(job) + 1);
    end

    // Few distinct references, so equal addresses are common
    refs_pool[0] = 32'h1000 + 64 * $urandom_range(0, 3);
    refs_pool[1] = 32'h1000 + 64 * $urandom_range(0, 3);
    refs_pool[2] = 32'h1000 + 64 * $urandom_range(0, 3);
    for (int s = 0; s < NumSearches; s++) begin
      job.ref_addr[s] = line_addr_t'(refs_pool[$urandom_range(0, 2)]);
      // Distinct references, except that a three-window pair shares list 0
      if (shape_windows[n] > 0) begin
        job.ref_addr[s] = line_addr_t'(32'h1000 + 64 * s);
        if (shape_windows[n] == 3 && s == 2) job.ref_addr[s] = line_addr_t'(32'h1000);
      end
      job.record_addr[s] = line_addr_t'(32'h80000 + 4096 * n + 1024 * s);
      job.spatial_addr[s] = line_addr_t'(32'h40000 + 1024 * s);
      job.temporal_addr[s] = line_addr_t'(32'h50000 + 1024 * s);
      job.dist_cur[s] = 6'd1;
      job.dist_src[s] = 6'd2;
    end
    job.cur_a_addr = 32'h2000;
    job.cur_b_addr = 32'h3000;

    // Absent searches carry producer offsets that name real entries; they must be ignored.
    // In some pair jobs one picture has no spatial producer.
    bare_picture   = job.pair ? $urandom_range(0, 2) : 0;
    for (int s = 0; s < NumSearches; s++) begin
      if (!present(job, s)) begin
        job_spatial_offset[n][s]  = -1;
        job_temporal_offset[n][s] = -1;
      end else begin
        job_spatial_offset[n][s] = (s == 1 && $urandom_range(0, 3) == 0) ? 0 : spatial_offset;
        if ((s < 2 && bare_picture == 1) || (s >= 2 && bare_picture == 2)) begin
          job_spatial_offset[n][s] = 0;
        end
        job_temporal_offset[n][s] = temporal_offset;
      end
      job.spatial_producer[s]  = offset_byte(job_spatial_offset[n][s]);
      job.temporal_producer[s] = offset_byte(job_temporal_offset[n][s]);
    end

    // Merged and paired jobs have at most two distinct references
    if (job.merged && job.pairing) begin
      for (int s = 0; s < NumSearches; s++) job.ref_addr[s] = line_addr_t'(refs_pool[s%2]);
    end

    // Further references on some jobs. Merged and paired jobs keep two references per
    // index group, the others draw from a few.
    job_aggregate[n] = 1'b0;
    job_case[n] = 0;
    if (shape_windows[n] == 0 && $urandom_range(0, 2) == 0) begin
      for (int s = 0; s < NumSearches; s++) begin
        if (present(job, s)) job.more_refs[s] = 2'($urandom_range(0, 3));
      end
      job.table_addr = line_addr_t'(32'h60000 + 8 * n);
      job_aggregate[n] = ($urandom_range(0, 2) == 0);
      // Sometimes only the table searches name the producers
      if (job.more_refs != '0 && $urandom_range(0, 1) == 0) begin
        for (int s = 0; s < NumSearches; s++) begin
          if (present(job, s)) begin
            job_spatial_offset[n][s] = 0;
            job_temporal_offset[n][s] = 0;
            job.spatial_producer[s] = ProducerNone;
            job.temporal_producer[s] = ProducerNone;
          end
        end
      end
    end
    for (int k = NumSearches; k < NumJobSearches; k++) begin
      int s;
      s = k % NumSearches;
      job_param[n][k] = '0;
      job_param[n][k].ref_addr = (job.merged && job.pairing) ?
          line_addr_t'(refs_pool[s%2]) : line_addr_t'(32'h1000 + 64 * $urandom_range(0, 5));
      job_param[n][k].record_addr = line_addr_t'(32'h90000 + 4096 * n + 256 * k);
      job_param[n][k].spatial_addr = line_addr_t'(32'h40000 + 1024 * s + 64 * (k / 4));
      job_param[n][k].temporal_addr = line_addr_t'(32'h50000 + 1024 * s + 64 * (k / 4));
      job_param[n][k].dist_cur = 6'($urandom_range(1, 16));
      job_param[n][k].dist_src = 6'($urandom_range(1, 16));
      // A table search names the job's producers or none, whatever index 0 of its list names
      if (!present_k(job, k)) begin
        job_spatial_offset[n][k]  = -1;
        job_temporal_offset[n][k] = -1;
      end else begin
        job_spatial_offset[n][k] = $urandom_range(0, 1) ? spatial_offset : 0;
        job_temporal_offset[n][k] = $urandom_range(0, 1) ? temporal_offset : 0;
      end
    end
    jobs[n] = job;
    job_invalid[n] = 1'b0;
    descriptor_params(n);
  endfunction

  // Index 0 of each list comes from the descriptor
  function automatic void descriptor_params(int n);
    for (int k = 0; k < NumJobSearches; k++) begin
      if (k < NumSearches) begin
        job_param[n][k].ref_addr = jobs[n].ref_addr[k];
        job_param[n][k].record_addr = jobs[n].record_addr[k];
        job_param[n][k].spatial_addr = jobs[n].spatial_addr[k];
        job_param[n][k].temporal_addr = jobs[n].temporal_addr[k];
        job_param[n][k].dist_cur = jobs[n].dist_cur[k];
        job_param[n][k].dist_src = jobs[n].dist_src[k];
      end
      job_param[n][k].spatial_producer = offset_byte(job_spatial_offset[n][k]);
      job_param[n][k].temporal_producer = offset_byte(job_temporal_offset[n][k]);
    end
  endfunction

  // Distinct references of a set of searches
  function automatic int distinct_refs(int n, logic [NumJobSearches-1:0] mask);
    line_addr_t seen[$];
    for (int k = 0; k < NumJobSearches; k++) begin
      if (mask[k] && !(job_param[n][k].ref_addr inside {seen})) begin
        seen.push_back(job_param[n][k].ref_addr);
      end
    end
    return seen.size();
  endfunction

  // Pass plan by the rule of the specification: index groups in order, each pass opened by the
  // lowest group left and filled with every later group that keeps it within the limits. A
  // pair without pairing plans picture A's groups, then picture B's.
  function automatic void plan_passes(int n);
    job_t job;
    logic [NumJobSearches-1:0] groups[$];
    int group_picture[$];
    bit used[$];
    pass_plan_t plan;
    int passes;
    int max_searches;
    int max_windows;
    job = jobs[n];
    max_searches = job_aggregate[n] ? 4 : 8;
    max_windows = job.merged ? 2 : 4;
    for (int picture = 0; picture < ((job.pair && !job.pairing) ? 2 : 1); picture++) begin
      for (int i = 0; i < NumRefIndexes; i++) begin
        logic [NumJobSearches-1:0] group;
        group = '0;
        for (int s = 0; s < NumSearches; s++) begin
          if ((job.pair && !job.pairing) && (s / 2 != picture)) continue;
          if (present_k(job, 4 * i + s)) group[4*i+s] = 1'b1;
        end
        if (group != '0) begin
          groups.push_back(group);
          group_picture.push_back(picture);
          used.push_back(1'b0);
        end
      end
    end
    plan = '0;
    passes = 0;
    foreach (groups[g]) begin
      logic [NumJobSearches-1:0] mask;
      if (used[g]) continue;
      mask = groups[g];
      used[g] = 1'b1;
      for (int h = g + 1; h < groups.size(); h++) begin
        if (!used[h] && group_picture[h] == group_picture[g] &&
            $countones(mask | groups[h]) <= max_searches &&
            distinct_refs(n, mask | groups[h]) <= max_windows) begin
          mask = mask | groups[h];
          used[h] = 1'b1;
        end
      end
      plan.mask[passes] = mask;
      passes++;
    end
    plan.last_pass = pass_id_t'(passes - 1);
    job_plan[n] = plan;
  endfunction

  // Reference pictures of the directed cases by distance
  function automatic line_addr_t picture_at(int distance);
    return line_addr_t'(32'h8000 + 64 * (distance + 64));
  endfunction

  // Directed further-reference jobs from the specification's examples, with their expected
  // windows and members per pass; case 0 is a job without further references
  function automatic void set_case(int n, int kind);
    job_t job;
    int refs[NumJobSearches];
    job = jobs[n];
    job_case[n] = kind;
    job_aggregate[n] = 1'b0;
    job.more_refs = '0;
    job.pair = 1'b0;
    job.pairing = 1'b0;
    job.merged = 1'b0;
    job.refs_a = 2'd2;
    job.refs_b = 2'd0;
    job.width = 13'($urandom_range(17, 64));
    job.height = 12'($urandom_range(17, 48));
    job.stride = 16'(blocks_x(job) + 1);
    job.range_x = 7'($urandom_range(0, 48));
    job.refine_x = 7'($urandom_range(0, int'(job.range_x)));
    job.table_addr = line_addr_t'(32'h60000 + 8 * n);
    for (int k = 0; k < NumJobSearches; k++) refs[k] = 0;
    case_passes[n] = 1;
    unique case (kind)
      1, 2: begin
        // List 0 {P0, P-8, P8, P16} and list 1 {P8, P16, P0, P-8}
        job.more_refs = {2'd0, 2'd0, 2'd3, 2'd3};
        refs = '{0, 8, 0, 0, -8, 16, 0, 0, 8, 0, 0, 0, 16, -8, 0, 0};
        job_aggregate[n] = (kind == 2);
        case_passes[n] = (kind == 2) ? 2 : 1;
        case_windows[n] = '{4, 4, 0, 0, 0, 0, 0, 0};
        case_members[n] = (kind == 2) ? '{4, 4, 0, 0, 0, 0, 0, 0} : '{8, 0, 0, 0, 0, 0, 0, 0};
      end
      3: begin
        // List 0 {P0, P-8, P-16, P-24} and list 1 {P8, P16, P24, P32}
        job.more_refs = {2'd0, 2'd0, 2'd3, 2'd3};
        refs = '{0, 8, 0, 0, -8, 16, 0, 0, -16, 24, 0, 0, -24, 32, 0, 0};
        case_passes[n] = 2;
        case_windows[n] = '{4, 4, 0, 0, 0, 0, 0, 0};
        case_members[n] = '{4, 4, 0, 0, 0, 0, 0, 0};
      end
      4, 5: begin
        // Pair (B1, B3): B1 on {P0, P-8} and {B2, B4}, B3 on {B2, P0} and {B4, P8}
        job.pair = 1'b1;
        job.pairing = (kind == 4);
        job.refs_b = 2'd2;
        job.more_refs = {2'd1, 2'd1, 2'd1, 2'd1};
        refs = '{0, 102, 102, 104, -8, 104, 0, 8, 0, 0, 0, 0, 0, 0, 0, 0};
        case_passes[n] = 2;
        case_windows[n] = (kind == 4) ? '{3, 4, 0, 0, 0, 0, 0, 0} : '{4, 4, 0, 0, 0, 0, 0, 0};
        case_members[n] = '{4, 4, 0, 0, 0, 0, 0, 0};
      end
      6: begin
        // Merged pair without pairing, four references per list, all different
        job.pair = 1'b1;
        job.merged = 1'b1;
        job.refs_b = 2'd2;
        job.more_refs = {2'd3, 2'd3, 2'd3, 2'd3};
        job.range_x = 7'($urandom_range(0, 96));
        job.refine_x = 7'($urandom_range(0, int'(job.range_x)));
        for (int k = 0; k < NumJobSearches; k++) refs[k] = 8 * k - 60;
        case_passes[n] = 8;
        case_windows[n] = '{2, 2, 2, 2, 2, 2, 2, 2};
        case_members[n] = '{2, 2, 2, 2, 2, 2, 2, 2};
      end
      7: begin
        // Three searches of one list on one reference
        job.refs_a = 2'd1;
        job.more_refs = {2'd0, 2'd0, 2'd0, 2'd2};
        case_windows[n] = '{1, 0, 0, 0, 0, 0, 0, 0};
        case_members[n] = '{3, 0, 0, 0, 0, 0, 0, 0};
      end
      8: begin
        // Four searches of two lists on one reference
        job.more_refs = {2'd0, 2'd0, 2'd1, 2'd1};
        case_windows[n] = '{1, 0, 0, 0, 0, 0, 0, 0};
        case_members[n] = '{4, 0, 0, 0, 0, 0, 0, 0};
      end
      9: begin
        // Two searches of list 0 on one reference; the table search names the producer
        job.refs_a = 2'd1;
        job.more_refs = {2'd0, 2'd0, 2'd0, 2'd1};
        case_windows[n] = '{1, 0, 0, 0, 0, 0, 0, 0};
        case_members[n] = '{2, 0, 0, 0, 0, 0, 0, 0};
      end
      default: begin
        job_case[n] = 0;
      end
    endcase
    for (int k = 0; k < NumJobSearches; k++) begin
      if (k < NumSearches) job.ref_addr[k] = picture_at(refs[k]);
      else job_param[n][k].ref_addr = picture_at(refs[k]);
      job_spatial_offset[n][k]  = present_k(job, k) ? 0 : -1;
      job_temporal_offset[n][k] = present_k(job, k) ? 0 : -1;
      if (k < NumSearches) begin
        job.spatial_producer[k]  = offset_byte(job_spatial_offset[n][k]);
        job.temporal_producer[k] = offset_byte(job_temporal_offset[n][k]);
      end
    end
    if (kind == 9) job_spatial_offset[n][4] = -1;
    jobs[n] = job;
    descriptor_params(n);
  endfunction

  // Further-reference cases in the order they run, each after or before a plain job
  localparam int FurtherCases[12] = '{1, 0, 3, 4, 0, 5, 6, 0, 2, 7, 8, 0};

  // Windows of the directed jobs, plus 10 when chained
  localparam int DirectedShapes[8] = '{1, 3, 11, 3, 11, 4, 12, 1};

  // Groups of the ring. Some put a lower layer later in the ring than the job that uses it.
  function automatic void make_scenario();
    int n;
    int group;
    int kind;
    int start;
    int base;
    int index;
    ring_size = $urandom_range(7, 12);
    num_jobs = NumJobs;
    n = 0;
    base = $urandom_range(0, 200);
    index = 0;

    // One-stripe jobs whose layouts change as one window, three, one chained, three, then
    // one chained, four, two chained, and a one-block-wide walk of one window over four
    // stripes, each a group of its own
    for (int i = 0; i < MaxJobs; i++) shape_windows[i] = 0;
    foreach (DirectedShapes[k]) begin
      shape_windows[n] = DirectedShapes[k] % 10;
      shape_chained[n] = DirectedShapes[k] >= 10;
      shape_height[n]  = (k == $size(DirectedShapes) - 1) ? 64 : 16;
      make_job(n, base + index % 2, 0, 0, 0, 3);
      index++;
      n++;
    end

    foreach (FurtherCases[c]) begin
      make_job(n, base + index % 2, 0, 0, 0, 3);
      set_case(n, FurtherCases[c]);
      index++;
      n++;
    end

    // A consumer whose only producer is named by its table search, right behind it
    make_job(n, base + index % 2, 0, 0, 0, 3);
    set_case(n, 0);
    make_job(n + 1, base + index % 2, 1, -1, 0, blocks_y(jobs[n]));
    set_case(n + 1, 9);
    index++;
    n += 2;

    while (n < num_jobs) begin
      // Tags alternate, so a later group can carry the tag of the oldest one
      group = base + index % 2;
      index++;
      start = n;
      kind  = $urandom_range(0, 9);
      if (n + 3 > num_jobs) kind = 0;
      case (kind)
        1: begin
          // L0, L1, L2 each using the one before
          make_job(n, group, 0, 0, temporal_back(n, start), 4);
          make_job(n + 1, group, 1, -1, 0, blocks_y(jobs[n]));
          make_job(n + 2, group, 2, -1, temporal_back(n + 2, start), blocks_y(jobs[n+1]));
          n += 3;
        end
        2: begin
          // L1 ahead of its producer L0
          make_job(n + 1, group, 0, 0, 0, 4);
          make_job(n, group, 1, 1, 0, blocks_y(jobs[n+1]));
          n += 2;
        end
        3: begin
          // L2, L1, L0, each using the next
          make_job(n + 2, group, 0, 0, temporal_back(n + 2, start), 4);
          make_job(n + 1, group, 1, 1, 0, blocks_y(jobs[n+2]));
          make_job(n, group, 2, 1, 0, blocks_y(jobs[n+1]));
          n += 3;
        end
        4: begin
          // L0, L2, L1: L2 uses L1 after it, L1 uses L0 before
          make_job(n, group, 0, 0, 0, 4);
          make_job(n + 2, group, 1, -2, 0, blocks_y(jobs[n]));
          make_job(n + 1, group, 2, 1, 0, blocks_y(jobs[n+2]));
          n += 3;
        end
        5: begin
          // L1 and L0 without producers, the lower layer later in the ring
          make_job(n, group, 1, 0, 0, 3);
          make_job(n + 1, group, 0, 0, 0, 3);
          n += 2;
        end
        6: begin
          // L2 using L0 two entries on, L1 free in between
          make_job(n + 2, group, 0, 0, 0, 4);
          make_job(n + 1, group, 1, 0, 0, 3);
          make_job(n, group, 2, 2, 0, blocks_y(jobs[n+2]));
          n += 3;
        end
        7: begin
          // Equal layers go in ring order
          make_job(n, group, 1, 0, 0, 3);
          make_job(n + 1, group, 1, 0, 0, 3);
          make_job(n + 2, group, 0, 0, 0, 3);
          n += 3;
        end
        8: begin
          // Three one-job groups, the first and last with the same tag
          make_job(n, group, 1, 0, 0, 3);
          make_job(n + 1, base + index % 2, 1, 0, 0, 3);
          index++;
          make_job(n + 2, base + index % 2, 0, 0, 0, 3);
          index++;
          n += 3;
        end
        default: begin
          make_job(n, group, $urandom_range(0, 1), 0, temporal_back(n, start), 3);
          if ($urandom_range(0, 5) == 0) job_invalid[n] = 1'b1;
          n += 1;
        end
      endcase
    end
    for (int i = 0; i < num_jobs; i++) begin
      job_ring[i] = i % ring_size;
      plan_passes(i);
      if (job_case[i] > 0) begin
        check(int'(job_plan[i].last_pass) + 1 == case_passes[i], $sformatf(
              "case %0d plans %0d passes", job_case[i], int'(job_plan[i].last_pass) + 1));
      end
    end
  endfunction

  // Temporal producer in an earlier group, or none
  function automatic int temporal_back(int n, int group_start);
    int back;
    if (group_start == 0 || $urandom_range(0, 2) == 0) return 0;
    back = n - group_start + $urandom_range(1, 2);
    if (back > ring_size - 4 || back > n || job_invalid[n-back]) return 0;
    return -back;
  endfunction

  // Fake ctl: the job table
  job_entry_t tbl[JobSlots];
  int slot_job[JobSlots];
  longint slot_seq[JobSlots];
  int slot_ready_at[JobSlots];
  int slot_done_at[JobSlots];
  int slot_retire_at[JobSlots];
  bit retired[MaxJobs];
  bit searches_done[MaxJobs];
  int fetch_next;
  int fetch_wait;
  longint fetch_seq;
  int pending_start_slot;

  function automatic bit all_retired();
    for (int i = 0; i < num_jobs; i++) if (!retired[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int table_count();
    int count = 0;
    for (int i = 0; i < JobSlots; i++) if (tbl[i].valid) count++;
    return count;
  endfunction

  function automatic void fetch_job(int slot, int n);
    job_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.done = job_invalid[n];
    entry.failed = job_invalid[n];
    entry.ring_index = ring_index_t'(job_ring[n]);
    for (int k = 0; k < NumJobSearches; k++) begin
      entry.spatial_source_index[k] = resolve(job_ring[n], job_spatial_offset[n][k]);
      entry.temporal_source_index[k] = resolve(job_ring[n], job_temporal_offset[n][k]);
      entry.present[k] = present_k(jobs[n], k);
      entry.spatial_needed[k] = entry.present[k] && source_enabled(jobs[n], 0) &&
          job_spatial_offset[n][k] != 0;
      entry.temporal_needed[k] = entry.present[k] && source_enabled(jobs[n], 1) &&
          job_temporal_offset[n][k] != 0;
    end
    entry.plan = job_plan[n];
    entry.job = jobs[n];
    tbl[slot] = entry;
    slot_job[slot] = n;
    slot_seq[slot] = fetch_seq++;
    slot_ready_at[slot] = cycle + $urandom_range(1, 6);
    slot_done_at[slot] = -1;
    slot_retire_at[slot] = -1;
  endfunction

  // Positive producers must be in the table before the job is runnable
  function automatic bit forward_producers_fetched(int n);
    for (int k = 0; k < NumJobSearches; k++) begin
      if (!present_k(jobs[n], k)) continue;
      if (source_enabled(
              jobs[n], 0
          ) && job_spatial_offset[n][k] > 0 && fetch_next <= n + job_spatial_offset[n][k])
        return 1'b0;
      if (source_enabled(
              jobs[n], 1
          ) && job_temporal_offset[n][k] > 0 && fetch_next <= n + job_temporal_offset[n][k])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Expected start pick from one table state, by fetch age
  typedef struct packed {
    job_entry_t [JobSlots-1:0] entry;
    logic [JobSlots-1:0][63:0] seq;
  } table_state_t;

  table_state_t history[HistoryLength];

  function automatic bit eligible(job_entry_t entry);
    return entry.valid && entry.runnable && !entry.started && !entry.done;
  endfunction

  function automatic bit producers_started(table_state_t state, int i);
    job_t job;
    job = state.entry[i].job;
    for (int k = 0; k < NumJobSearches; k++) begin
      if (!present_k(job, k)) continue;
      for (int source = 0; source < 2; source++) begin
        bit named;
        ring_index_t index;
        named = (source == 0) ? (state.entry[i].spatial_needed[k] == 1'b1) :
            (state.entry[i].temporal_needed[k] == 1'b1);
        index = (source == 0) ? state.entry[i].spatial_source_index[k] :
            state.entry[i].temporal_source_index[k];
        if (!named) continue;
        for (int k = 0; k < JobSlots; k++) begin
          if (state.entry[k].valid && state.entry[k].ring_index == index &&
              !state.entry[k].started && !state.entry[k].done)
            return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic int expected_pick(table_state_t state);
    int oldest;
    int best;
    logic [7:0] group;
    oldest = -1;
    for (int i = 0; i < JobSlots; i++) begin
      if (eligible(state.entry[i]) && (oldest < 0 || state.seq[i] < state.seq[oldest])) oldest = i;
    end
    if (oldest < 0) return -1;
    group = state.entry[oldest].job.group;
    best  = -1;
    for (int i = 0; i < JobSlots; i++) begin
      bit in_run;
      if (!eligible(state.entry[i]) || state.seq[i] < state.seq[oldest]) continue;
      in_run = (state.entry[i].job.group == group);
      for (int k = 0; k < JobSlots; k++) begin
        if (state.entry[k].valid && state.seq[k] > state.seq[oldest] &&
            state.seq[k] < state.seq[i] && state.entry[k].job.group != group)
          in_run = 1'b0;
      end
      if (!in_run || !producers_started(state, i)) continue;
      if (best < 0 || state.entry[i].job.layer < state.entry[best].job.layer ||
          (state.entry[i].job.layer == state.entry[best].job.layer &&
           state.seq[i] < state.seq[best]))
        best = i;
    end
    return best;
  endfunction

  // Expected traffic of the walked job
  typedef struct packed {
    int job;
    int slot;
    int pass;
    logic [NumJobSearches-1:0] mask;
    int row0;
    int rows;
    bit last_pass;
    bit pass_last;
    bit job_last;
  } stripe_plan_t;

  typedef struct packed {
    window_cmd_t cmd;
    bit first;
    int stripe;
  } window_expect_t;

  typedef struct packed {
    search_t search;
    bit stripe_first;
    bit stripe_last;
    int stripe;
    bit request_hold;
    int hold_last;
  } search_expect_t;

  typedef struct packed {
    search_t search;
    bit stripe_last;
    int due;
  } ime_entry_t;

  stripe_req_t expect_stripe_req[$];
  stripe_plan_t expect_stripe_plan[$];
  stripe_plan_t centre_plan[$];
  cur_cmd_t expect_cur[$];
  int expect_cur_unit[$];
  window_expect_t expect_window[$];
  search_expect_t expect_search[$];
  int ring_fill[NumWindows];
  int stripe_serial;
  int window_number;
  int next_ring;
  int last_window_job;
  int rotated_stripes;
  int directed_stripes;
  int rotated_job_starts;
  int three_window_rotations;
  int wide_walk_stripes;
  int chained_rounded;
  int open_stripes;
  int walked_job;
  int stripes_requested;
  int stripes_searched;
  bit walk_hold;
  int walk_hold_last;
  int held_request_cycles;
  bit walk_active;
  int flight[$];
  bit last_issued[MaxJobs];
  int cur_left[MaxJobs];
  bit unit_issued[MaxJobs*MaxPasses];
  int unit_cur_left[MaxJobs*MaxPasses];
  int overlapped_starts;

  // Further reference coverage
  int multi_pass_jobs;
  int pass_starts_overlapped;
  int eight_member_stripes;
  int divided_centres;
  int case_stripes[16];
  int param_reads;
  int table_only_stalls;

  // Passes started whose last search or last block command has not left
  function automatic bit unit_done(int unit);
    return unit_issued[unit] && unit_cur_left[unit] == 0;
  endfunction

  function automatic int units_in_flight();
    int count;
    count = 0;
    foreach (flight[u]) if (!unit_done(flight[u])) count++;
    return count;
  endfunction

  // Passes before this one that are still in flight; the pass can load with one of them left
  function automatic int units_before(int unit);
    int count;
    count = 0;
    foreach (flight[u]) begin
      if (flight[u] == unit) break;
      if (!unit_done(flight[u])) count++;
    end
    return count;
  endfunction

  // Members of a pass in walk order: picture, index, list
  function automatic void pass_members(logic [NumJobSearches-1:0] mask, ref int members[$]);
    members.delete();
    for (int key = 0; key < NumJobSearches; key++) begin
      for (int k = 0; k < NumJobSearches; k++) begin
        if (mask[k] && walk_key(k) == key) members.push_back(k);
      end
    end
  endfunction

  // Window of each member, in order of first use. Without further references a picture B
  // search shares the first untaken picture A window on its reference when the job pairs;
  // with them every search on one reference shares.
  function automatic int pass_windows(int n, int members[$], ref int window_of[$],
                                      ref int window_count[$], ref line_addr_t window_ref[$]);
    job_t job;
    bit owner_b[$];
    bit taken[$];
    job = jobs[n];
    window_of.delete();
    window_count.delete();
    window_ref.delete();
    foreach (members[m]) begin
      int k;
      int w;
      k = members[m];
      w = -1;
      foreach (window_ref[v]) begin
        if (w < 0 && window_ref[v] == job_param[n][k].ref_addr) begin
          if (further(job) ||
              (job.pair && job.pairing && k % 4 >= 2 && !owner_b[v] && !taken[v])) begin
            w = v;
          end
        end
      end
      if (w < 0) begin
        w = window_ref.size();
        window_ref.push_back(job_param[n][k].ref_addr);
        window_count.push_back(0);
        owner_b.push_back(k % 4 >= 2);
        taken.push_back(1'b0);
      end else begin
        taken[w] = 1'b1;
      end
      window_count[w]++;
      window_of.push_back(w);
    end
    return window_ref.size();
  endfunction

  // Stripe requests, stripe plans and current blocks of one job, pass by pass
  function automatic void plan_job(int n, int slot);
    job_t job;
    int   bw;
    int   bh;
    job = jobs[n];
    bw = blocks_x(job);
    bh = blocks_y(job);
    for (int pass = 0; pass <= int'(job_plan[n].last_pass); pass++) begin
      logic [NumJobSearches-1:0] mask;
      int members[$];
      int unit;
      bit has_a;
      bit has_b;
      mask = job_plan[n].mask[pass];
      pass_members(mask, members);
      unit = n * MaxPasses + pass;
      unit_issued[unit] = 1'b0;
      unit_cur_left[unit] = 0;
      flight.push_back(unit);
      has_a = (mask & 16'h3333) != '0;
      has_b = (mask & 16'hcccc) != '0;
      for (int row0 = 0; row0 < bh;) begin
        int rows;
        stripe_req_t req;
        stripe_plan_t plan;
        rows = (job.level_cplus && row0 + 1 < bh) ? 2 : 1;
        req = '0;
        req.slot = slot_t'(slot);
        req.picture = !has_a;
        foreach (members[m]) begin
          req.member_valid[m] = 1'b1;
          req.member_search[m] = job_search_t'(members[m]);
          req.member_source[m].spatial_addr = job_param[n][members[m]].spatial_addr;
          req.member_source[m].temporal_addr = job_param[n][members[m]].temporal_addr;
          req.member_source[m].dist_cur = job_param[n][members[m]].dist_cur;
          req.member_source[m].dist_src = job_param[n][members[m]].dist_src;
        end
        req.row0 = block_coord_t'(row0);
        req.two_rows = (rows == 2);
        req.first = (row0 == 0);
        req.last = (row0 + rows >= bh);
        expect_stripe_req.push_back(req);
        plan.job = n;
        plan.slot = slot;
        plan.pass = pass;
        plan.mask = mask;
        plan.row0 = row0;
        plan.rows = rows;
        plan.last_pass = (pass == int'(job_plan[n].last_pass));
        plan.pass_last = (row0 + rows >= bh);
        plan.job_last = plan.last_pass && plan.pass_last;
        expect_stripe_plan.push_back(plan);
        for (int bx = 0; bx < bw; bx++) begin
          for (int b = 0; b < rows; b++) begin
            for (int picture = 0; picture < 2; picture++) begin
              cur_cmd_t cmd;
              if (!(picture == 0 ? has_a : has_b)) continue;
              cmd.slot = slot_t'(slot);
              cmd.picture = picture[0];
              cmd.bx = block_coord_t'(bx);
              cmd.by = block_coord_t'(row0 + b);
              cmd.depth10 = job.depth10;
              expect_cur.push_back(cmd);
              expect_cur_unit.push_back(unit);
              cur_left[n]++;
              unit_cur_left[unit]++;
            end
          end
        end
        row0 += rows;
      end
    end
  endfunction

  // Window commands and searches of a stripe once its centres are known
  function automatic void expect_stripe(stripe_plan_t plan, mv_t [PassSearches-1:0] centre);
    job_t job;
    int members[$];
    int window_of[$];
    int window_count[$];
    line_addr_t window_ref[$];
    int windows;
    bit chained;
    int ring[NumWindows];
    int cx[NumWindows];
    int cy[NumWindows];
    int tile_col0[NumWindows];
    int row0[NumWindows];
    int base[NumWindows];
    int tiles;
    int num_cols;
    int bw;
    int serial;
    bit stripe_first;
    int first;
    int last_member;

    job = jobs[plan.job];
    bw = blocks_x(job);
    tiles = ceil_div(int'(job.range_x), 16);
    num_cols = bw + 2 * tiles;
    serial = stripe_serial++;
    pass_members(plan.mask, members);
    last_member = members.size() - 1;
    windows = pass_windows(plan.job, members, window_of, window_count, window_ref);
    chained = (windows <= 2) && (job.merged || job.range_x > 32);
    if (members.size() == 8) eight_member_stripes++;
    if (shape_windows[plan.job] > 0) begin
      directed_stripes++;
      check(windows == shape_windows[plan.job] && chained == shape_chained[plan.job], $sformatf(
            "directed job %0d walks %0d windows, chained %0d", plan.job, windows, chained));
    end
    if (job_case[plan.job] > 0) begin
      case_stripes[job_case[plan.job]]++;
      check(windows == case_windows[plan.job][plan.pass] &&
            members.size() == case_members[plan.job][plan.pass], $sformatf(
            "case %0d pass %0d has %0d windows and %0d members", job_case[plan.job], plan.pass,
            windows, members.size()));
    end

    // Each stripe starts on the ring after the previous stripe's last one, a chained
    // pair on the next even ring
    first = next_ring;
    if (chained && first % 2 == 1) begin
      first = (first + 1) % 4;
      chained_rounded++;
    end
    next_ring = (first + (chained ? 2 * windows : windows)) % 4;
    if (windows >= 3) wide_walk_stripes++;
    if (first != 0) begin
      rotated_stripes++;
      if (windows >= 3) three_window_rotations++;
      if (last_window_job >= 0 && last_window_job != plan.job) rotated_job_starts++;
    end
    last_window_job = plan.job;

    for (int w = 0; w < windows; w++) begin
      window_expect_t item;
      int sum_x;
      int sum_y;
      sum_x = 0;
      sum_y = 0;
      foreach (members[m]) begin
        if (window_of[m] == w) begin
          sum_x += int'(centre[m].x);
          sum_y += int'(centre[m].y);
        end
      end
      ring[w] = (first + (chained ? 2 * w : w)) % 4;
      cx[w] = 16 * floor_div(sum_x, 16 * window_count[w]);
      cy[w] = 4 * floor_div(sum_y, 4 * window_count[w]);
      if (window_count[w] inside {3, 5, 6, 7}) divided_centres++;
      // The two centre examples of the specification
      if (job_case[plan.job] == 7) check(cx[w] == 0 && cy[w] == 0, "centre of three members");
      if (job_case[plan.job] == 8) check(cx[w] == -16 && cy[w] == 4, "centre of four members");
      tile_col0[w] = floor_div(cx[w], 16) - tiles;
      row0[w] = 16 * plan.row0 + cy[w] - int'(job.range_y);
      base[w] = ring_fill[ring[w]];
      ring_fill[ring[w]] = (ring_fill[ring[w]] + num_cols) % 65536;

      item = '0;
      item.cmd.slot = slot_t'(plan.slot);
      item.cmd.window = window_id_t'(ring[w]);
      item.cmd.chained = chained;
      item.cmd.ref_base = addr_t'(window_ref[w]) * 64;
      item.cmd.stride = job.stride;
      item.cmd.width = job.width;
      item.cmd.height = job.height;
      item.cmd.tile_col0 = pel_coord_t'(tile_col0[w]);
      item.cmd.num_cols = 9'(num_cols);
      item.cmd.row0 = pel_coord_t'(row0[w]);
      item.cmd.num_rows = 7'(16 * plan.rows + 2 * int'(job.range_y));
      item.cmd.stripe = stripe_number_t'(window_number);
      item.cmd.depth10 = job.depth10;
      item.first = (w == 0);
      item.stripe = serial;
      expect_window.push_back(item);
    end
    window_number++;

    stripe_first = 1'b1;
    for (int bx = 0; bx < bw; bx++) begin
      for (int b = 0; b < plan.rows; b++) begin
        foreach (members[m]) begin
          search_expect_t item;
          search_t srch;
          int k;
          int w;
          bit later_same_window;
          bit end_of_stripe;
          k = members[m];
          w = window_of[m];
          later_same_window = 1'b0;
          for (int later = m + 1; later < members.size(); later++) begin
            if (window_of[later] == w) later_same_window = 1'b1;
          end
          end_of_stripe = bx == bw - 1 && b == plan.rows - 1 && m == last_member;
          srch = '0;
          srch.slot = slot_t'(plan.slot);
          srch.search = search_id_t'(k % 4);
          srch.index = ref_index_t'(k / 4);
          srch.member = member_t'(m);
          srch.pass = pass_id_t'(plan.pass);
          srch.pass_last = plan.pass_last && end_of_stripe;
          srch.bi_hold = (k % 2 == 0) && plan.mask[k+1];
          srch.record_addr = job_param[plan.job][k].record_addr;
          srch.bx = block_coord_t'(bx);
          srch.by = block_coord_t'(plan.row0 + b);
          srch.window = window_id_t'(ring[w]);
          srch.chained = chained;
          srch.seq_left = seq_t'(base[w] + bx);
          srch.seq_right = seq_t'(base[w] + bx + 2 * tiles);
          srch.win_x0 = pel_coord_t'(16 * (tile_col0[w] + bx));
          srch.win_y0 = pel_coord_t'(row0[w]);
          srch.center.x = mv_comp_t'(cx[w]);
          srch.center.y = mv_comp_t'(cy[w]);
          srch.cur_new = (m == 0) || (members[m-1] % 4 / 2 != k % 4 / 2);
          srch.release_valid = (b == plan.rows - 1) && !later_same_window;
          srch.release_seq = (bx == bw - 1) ? seq_t'(base[w] + num_cols) : seq_t'(base[w] + bx + 1);
          srch.bi_pair = (k % 2 == 1) && plan.mask[k-1];
          srch.block_index = 16'((plan.row0 + b) * bw + bx);
          srch.row_end = plan.last_pass && end_of_stripe;
          srch.rows_done = block_coord_t'(plan.row0 + plan.rows);
          srch.depth10 = job.depth10;
          srch.first = stripe_first && plan.row0 == 0 && plan.pass == 0;
          srch.last = plan.job_last && end_of_stripe;
          item.search = srch;
          item.stripe_first = stripe_first;
          stripe_first = 1'b0;
          item.stripe_last = end_of_stripe;
          item.stripe = serial;
          item.request_hold = (windows == 4) && (2 * tiles <= RingSlots - 2);
          item.hold_last = RingSlots - 2 - 2 * tiles;
          expect_search.push_back(item);
        end
      end
    end
  endfunction

  // Whether the next stripe request may wait for the walk
  function automatic bit request_held(stripe_plan_t plan);
    int members[$];
    int window_of[$];
    int window_count[$];
    line_addr_t window_ref[$];
    if (stripes_searched < stripes_requested) begin
      pass_members(plan.mask, members);
      return pass_windows(plan.job, members, window_of, window_count, window_ref) == 4;
    end
    return walk_hold;
  endfunction

  // Rows each producer must have written before a stripe is requested
  function automatic bit stripe_producers_ready(stripe_plan_t plan, output bit in_flight);
    job_t job;
    int   last_row;
    int   bh;
    bit   ready;
    job = jobs[plan.job];
    bh = blocks_y(job);
    last_row = plan.row0 + plan.rows - 1;
    ready = 1'b1;
    in_flight = 1'b0;
    for (int k = 0; k < NumJobSearches; k++) begin
      if (!plan.mask[k]) continue;
      for (int source = 0; source < 2; source++) begin
        int offset;
        int need;
        ring_index_t index;
        offset = (source == 0) ? job_spatial_offset[plan.job][k] : job_temporal_offset[plan.job][k];
        if (!source_enabled(job, source) || offset == 0) continue;
        index = resolve(job_ring[plan.job], offset);
        if (source == 1) begin
          need = (last_row + 2 < bh) ? last_row + 2 : bh;
        end else begin
          longint product;
          int sby;
          product = longint'(16 * last_row + 8) * longint'(job.pos_scale_y);
          sby = int'(product >> 20);
          if (sby > int'(job.src_blocks_y) - 1) sby = int'(job.src_blocks_y) - 1;
          need = (sby + 2 < int'(job.src_blocks_y)) ? sby + 2 : int'(job.src_blocks_y);
        end
        for (int k = 0; k < JobSlots; k++) begin
          if (job_table[k].valid && job_table[k].ring_index == index && !job_table[k].done) begin
            in_flight = 1'b1;
            if (int'(watermark[k]) < need) ready = 1'b0;
          end
        end
      end
    end
    return ready;
  endfunction

  // Fake mvp, swm, cur, ime and wdma state
  stripe_req_t mvp_pending[$];
  int mvp_due[$];
  bit centre_busy;
  ime_entry_t ime_queue[$];
  int ime_last_due;
  int wm_due[$];
  int wm_slot[$];
  int wm_rows[$];
  int wm_job[$];
  block_coord_t wm[JobSlots];

  // Coverage of the cases the test is meant to reach
  int stall_cycles;
  int in_flight_stripes;
  int reordered_starts;
  int shared_windows;
  int chained_stripes;
  int aborts_done;
  int starts;
  int started_level_cplus;
  int started_level_c;
  int started_one_block;
  int started_ragged;
  int started_paired;
  int started_two_walks;
  int started_two_refs;
  int started_one_ref;

  // Depth coverage: commands after one of the other depth, and fills issued for a job of
  // the other depth while the previous job's searches still go out
  int last_search_job;
  int last_cur_depth;
  int last_search_depth;
  int depth_checks;
  int cur_depth_changes;
  int search_depth_changes;
  int window_depth_changes;
  int last_window_depth;
  int early_fills_other_depth;
  int started_depth[2];


  function automatic void clear_after_abort();
    expect_stripe_req.delete();
    expect_stripe_plan.delete();
    centre_plan.delete();
    expect_cur.delete();
    expect_cur_unit.delete();
    expect_window.delete();
    expect_search.delete();
    mvp_pending.delete();
    mvp_due.delete();
    ime_queue.delete();
    wm_due.delete();
    wm_slot.delete();
    wm_rows.delete();
    wm_job.delete();
    centre_busy = 1'b0;
    for (int r = 0; r < NumWindows; r++) ring_fill[r] = 0;
    window_number = 0;
    next_ring = 0;
    last_window_job = -1;
    last_search_job = -1;
    for (int i = 0; i < JobSlots; i++) begin
      tbl[i] = '0;
      wm[i]  = '0;
    end
    open_stripes = 0;
    walk_active  = 1'b0;
    flight.delete();
    stripes_requested = 0;
    stripes_searched = 0;
    walk_hold = 1'b0;
    ime_last_due = 0;
    // Fetch resumes at the first job without a completion
    fetch_next = num_jobs;
    for (int i = num_jobs - 1; i >= 0; i--) begin
      if (!retired[i]) fetch_next = i;
    end
    for (int i = 0; i < num_jobs; i++) begin
      searches_done[i] = 1'b0;
      last_issued[i] = 1'b0;
      cur_left[i] = 0;
    end
    for (int u = 0; u < MaxJobs * MaxPasses; u++) begin
      unit_issued[u] = 1'b0;
      unit_cur_left[u] = 0;
    end
  endfunction

  // Values the fake units drive in the next cycle
  logic next_stripe_req_ready;
  logic next_center_valid;
  stripe_center_t next_center;
  logic next_window_ready;
  logic next_cur_ready;
  logic next_search_ready;
  logic next_done_valid;
  search_t next_done;
  logic next_abort;
  search_param_t next_param;

  // Checks on everything that happened in the cycle that just ended
  task automatic observe();
    table_state_t state;
    int pick;

    cycle++;
    for (int h = HistoryLength - 1; h > 0; h--) history[h] = history[h-1];
    state.entry = job_table;
    for (int i = 0; i < JobSlots; i++) state.seq[i] = 64'(slot_seq[i]);
    history[0] = state;

    // Stripe activity, from the events of earlier cycles
    if (!abort) check(stripe_active == (open_stripes > 0), "stripe_active");

    // Job start
    if (job_start_valid) begin
      int slot;
      last_progress = cycle;
      slot = int'(job_start_slot);
      pick = expected_pick(history[StartLatency]);
      check(!abort, "start during abort");
      check(expect_stripe_req.size() == 0,
            "start before the last stripe request of the previous job");
      check(units_in_flight() < 2, "start with two passes in flight");
      if (walk_active) overlapped_starts++;
      if (pick != slot) check(1'b0, $sformatf("start slot %0d, expected %0d", slot, pick));
      else check(1'b1, "");
      check(eligible(history[1].entry[slot]), "start of an ineligible entry");
      for (int i = 0; i < JobSlots; i++) begin
        if (eligible(
                history[StartLatency].entry[i]
            ) && history[StartLatency].seq[i] < history[StartLatency].seq[slot]) begin
          reordered_starts++;
          break;
        end
      end
      tbl[slot].started = 1'b1;
      wm[slot] = '0;
      walked_job = slot_job[slot];
      walk_active = 1'b1;
      starts++;
      if (job_plan[slot_job[slot]].last_pass != '0) multi_pass_jobs++;
      begin
        job_t job;
        job = jobs[slot_job[slot]];
        if (job.level_cplus) started_level_cplus++;
        else started_level_c++;
        if (blocks_x(job) == 1 && blocks_y(job) == 1) started_one_block++;
        if (job.width % 16 != 0 && job.height % 16 != 0) started_ragged++;
        if (job.pair && job.pairing) started_paired++;
        if (job.pair && !job.pairing) started_two_walks++;
        if (job.refs_a == 2) started_two_refs++;
        else started_one_ref++;
        started_depth[job.depth10]++;
      end
      plan_job(slot_job[slot], slot);
    end

    // Stripe requests
    if (expect_stripe_plan.size() > 0 && !abort) begin
      bit in_flight;
      stripe_plan_t plan;
      plan = expect_stripe_plan[0];
      if (!stripe_producers_ready(plan, in_flight)) begin
        stall_cycles++;
        plan.mask = plan.mask & 16'h000f;
        if (stripe_producers_ready(plan, in_flight)) table_only_stalls++;
      end
    end
    if (stripe_req_valid && stripe_req_ready && !abort) begin
      last_progress = cycle;
      if (expect_stripe_req.size() == 0) begin
        check(1'b0, "unexpected stripe request");
      end else begin
        stripe_req_t want;
        stripe_plan_t plan;
        bit in_flight;
        want = expect_stripe_req.pop_front();
        plan = expect_stripe_plan.pop_front();
        if (stripe_req != want) begin
          check(1'b0, $sformatf("stripe request %p, expected %p", stripe_req, want));
        end else begin
          check(1'b1, "");
        end
        check(stripe_producers_ready(plan, in_flight), "stripe requested before its producers");
        check(stripes_requested <= stripes_searched + 2,
              "stripe requested more than two stripes ahead of the searches");
        stripes_requested++;
        if (in_flight) in_flight_stripes++;
        if (plan.pass > 0 && plan.row0 == 0 && !unit_issued[plan.job*MaxPasses+plan.pass-1]) begin
          pass_starts_overlapped++;
        end
        centre_plan.push_back(plan);
        mvp_pending.push_back(stripe_req);
        mvp_due.push_back(cycle + $urandom_range(1, 12));
      end
    end

    // Centres
    if (stripe_center_valid && stripe_center_ready) begin
      stripe_plan_t plan;
      last_progress = cycle;
      if (centre_plan.size() == 0) begin
        check(1'b0, "centre without a stripe");
      end else begin
        plan = centre_plan.pop_front();
        if (jobs[plan.job].pair && jobs[plan.job].pairing) shared_windows++;
        if (jobs[plan.job].merged || jobs[plan.job].range_x > 32) chained_stripes++;
        expect_stripe(plan, stripe_center.member_center);
      end
      centre_busy = 1'b0;
    end

    // Window commands
    if (window_cmd_valid && window_cmd_ready && !abort) begin
      last_progress = cycle;
      if (expect_window.size() == 0) begin
        check(1'b0, "unexpected window command");
      end else begin
        window_expect_t want;
        int job_of_fill;
        want = expect_window.pop_front();
        job_of_fill = slot_job[window_cmd.slot];
        check(job_of_fill >= 0 && window_cmd.depth10 == jobs[job_of_fill].depth10, $sformatf(
              "window command of slot %0d has depth10 %0d", window_cmd.slot, window_cmd.depth10));
        depth_checks++;
        if (last_window_depth >= 0 && int'(window_cmd.depth10) != last_window_depth) begin
          window_depth_changes++;
        end
        last_window_depth = int'(window_cmd.depth10);
        if (last_search_job >= 0 && last_search_job != job_of_fill &&
            !last_issued[last_search_job] &&
            jobs[last_search_job].depth10 != window_cmd.depth10) begin
          early_fills_other_depth++;
        end
        if (window_cmd != want.cmd) begin
          check(1'b0, $sformatf("window command %p, expected %p", window_cmd, want.cmd));
        end else begin
          check(1'b1, "");
        end
        if (want.first) open_stripes++;
      end
    end

    // Current blocks
    if (cur_cmd_valid && cur_cmd_ready && !abort) begin
      last_progress = cycle;
      if (expect_cur.size() == 0) begin
        check(1'b0, "unexpected current block command");
      end else begin
        cur_cmd_t want;
        want = expect_cur.pop_front();
        check(slot_job[cur_cmd.slot] >= 0 &&
              cur_cmd.depth10 == jobs[slot_job[cur_cmd.slot]].depth10, $sformatf(
              "cur command of slot %0d has depth10 %0d", cur_cmd.slot, cur_cmd.depth10));
        depth_checks++;
        if (last_cur_depth >= 0 && int'(cur_cmd.depth10) != last_cur_depth) cur_depth_changes++;
        last_cur_depth = int'(cur_cmd.depth10);
        cur_left[slot_job[want.slot]]--;
        unit_cur_left[expect_cur_unit.pop_front()]--;
        if (cur_cmd != want) begin
          check(1'b0, $sformatf("cur command %p, expected %p", cur_cmd, want));
        end else begin
          check(1'b1, "");
        end
      end
    end

    // Searches
    if (search_valid && search_ready && !abort) begin
      last_progress = cycle;
      if (expect_search.size() == 0) begin
        check(1'b0, "unexpected search");
      end else begin
        search_expect_t want;
        ime_entry_t entry;
        want = expect_search.pop_front();
        check(expect_window.size() == 0 || expect_window[0].stripe > want.stripe,
              "search ahead of its window commands");
        check(slot_job[search.slot] >= 0 &&
              search.depth10 == jobs[slot_job[search.slot]].depth10, $sformatf(
              "search of slot %0d has depth10 %0d", search.slot, search.depth10));
        depth_checks++;
        if (last_search_depth >= 0 && int'(search.depth10) != last_search_depth) begin
          search_depth_changes++;
        end
        last_search_depth = int'(search.depth10);
        last_search_job = slot_job[search.slot];
        if (search != want.search) begin
          check(1'b0, $sformatf("search %p, expected %p", search, want.search));
        end else begin
          check(1'b1, "");
        end
        if (want.stripe_first) stripes_searched++;
        if (want.stripe_first) begin
          walk_hold = want.request_hold;
          walk_hold_last = want.hold_last;
        end
        if (want.stripe_last || int'(search.bx) > walk_hold_last) walk_hold = 1'b0;
        entry.search = search;
        entry.stripe_last = want.stripe_last;
        ime_last_due = (ime_last_due > cycle ? ime_last_due : cycle) + $urandom_range(1, 4);
        entry.due = ime_last_due;
        ime_queue.push_back(entry);
        if (search.pass_last) begin
          unit_issued[slot_job[search.slot] * MaxPasses + int'(search.pass)] = 1'b1;
        end
        if (search.last) begin
          last_issued[slot_job[search.slot]] = 1'b1;
          walk_active = 1'b0;
          foreach (flight[u]) if (!unit_issued[flight[u]]) walk_active = 1'b1;
        end
      end
    end

    // Finished searches
    if (ime_done_valid && ime_queue.size() > 0) begin
      ime_entry_t entry;
      entry = ime_queue.pop_front();
      if (entry.stripe_last) open_stripes--;
      if (entry.search.row_end) begin
        wm_due.push_back(cycle + $urandom_range(0, 200));
        wm_slot.push_back(int'(entry.search.slot));
        wm_rows.push_back(int'(entry.search.rows_done));
        wm_job.push_back(slot_job[entry.search.slot]);
      end
      if (entry.search.last) searches_done[slot_job[entry.search.slot]] = 1'b1;
    end

    // Abort: outputs go quiet and the unit reports idle
    if (abort) begin
      abort_quiet++;
      if (abort_quiet > 1) begin
        check(
            !stripe_req_valid && !window_cmd_valid && !cur_cmd_valid && !search_valid &&
              !job_start_valid && !stripe_center_ready,
            "outputs during abort");
        check(idle, "idle during abort");
      end
    end

    // Search parameters of a pass being loaded
    if (param_req_valid && !abort) begin
      int n;
      n = slot_job[param_req_slot];
      param_reads++;
      check(n >= 0 && tbl[param_req_slot].started && present_k(jobs[n], int'(param_req_search)),
            $sformatf("parameters of search %0d of slot %0d", param_req_search, param_req_slot));
    end

    // A stripe whose producers are ready must be requested soon, once its pass can be
    // loaded into a free context. Behind a stripe on four windows the request waits until
    // the walk has left the columns whose fills could not start ahead, and a request of a
    // pass on four windows waits for the walk to reach the stripe before it.
    if (expect_stripe_plan.size() > 0 && !abort && mvp_pending.size() < 3 &&
        units_before(expect_stripe_plan[0].job * MaxPasses + expect_stripe_plan[0].pass) <= 1 &&
        stripes_requested < stripes_searched + 2 && request_held(expect_stripe_plan[0])) begin
      held_request_cycles++;
      stripe_miss = 0;
    end else if (expect_stripe_plan.size() > 0 && !abort && mvp_pending.size() < 3 &&
        units_before(expect_stripe_plan[0].job * MaxPasses + expect_stripe_plan[0].pass) <= 1 &&
        stripes_requested < stripes_searched + 2 &&
        !(stripe_req_valid && stripe_req_ready)) begin
      bit in_flight;
      if (stripe_producers_ready(expect_stripe_plan[0], in_flight)) stripe_miss++;
      else stripe_miss = 0;
    end else begin
      stripe_miss = 0;
    end
    if (stripe_miss == StripeMissLimit) begin
      check(1'b0, "no stripe request although its producers are ready");
    end

    // A ready job must start soon once the previous job's stripes are requested
    pick = expected_pick(history[0]);
    if (expect_stripe_req.size() == 0 && units_in_flight() < 2 && !abort && pick >= 0 &&
        !job_start_valid) begin
      start_miss++;
    end else begin
      start_miss = 0;
    end
    if (start_miss == StartMissLimit) check(1'b0, "no start although a job is ready");
  endtask

  // Fake ctl and wdma
  task automatic drive_ctl();
    // Watermarks move on the write responses of row_end records
    while (wm_due.size() > 0 && wm_due[0] <= cycle) begin
      int slot;
      slot = wm_slot.pop_front();
      if (slot_job[slot] == wm_job[0]) wm[slot] = block_coord_t'(wm_rows[0]);
      void'(wm_due.pop_front());
      void'(wm_rows.pop_front());
      void'(wm_job.pop_front());
    end
    if (abort) return;

    // Fetch into a free slot
    if (fetch_wait > 0) fetch_wait--;
    if (fetch_wait == 0 && fetch_next < num_jobs && table_count() < JobSlots) begin
      int slot;
      slot = -1;
      for (int i = 0; i < JobSlots; i++) begin
        if (!tbl[i].valid && (slot < 0 || $urandom_range(0, 1) == 0)) slot = i;
      end
      fetch_job(slot, fetch_next);
      fetch_next++;
      fetch_wait = $urandom_range(1, 30);
    end

    for (int i = 0; i < JobSlots; i++) begin
      int n;
      if (!tbl[i].valid) continue;
      n = slot_job[i];
      // Validation
      if (!tbl[i].runnable && !tbl[i].done && cycle >= slot_ready_at[i] &&
          forward_producers_fetched(
              n
          )) begin
        tbl[i].runnable = 1'b1;
      end
      // Done after the last record's response
      // ime pops a block for each search, so a job cannot end before its block commands leave
      if (!tbl[i].done && searches_done[n] && cur_left[n] == 0 && slot_done_at[i] < 0) begin
        bit pending;
        pending = 1'b0;
        foreach (wm_job[w]) if (wm_job[w] == n) pending = 1'b1;
        if (!pending) slot_done_at[i] = cycle + $urandom_range(1, 20);
      end
      if (!tbl[i].done && slot_done_at[i] >= 0 && cycle >= slot_done_at[i]) tbl[i].done = 1'b1;
    end

    // Completions in ring order
    begin
      int oldest;
      oldest = -1;
      for (int i = 0; i < JobSlots; i++) begin
        if (tbl[i].valid && (oldest < 0 || slot_seq[i] < slot_seq[oldest])) oldest = i;
      end
      if (oldest >= 0 && tbl[oldest].done) begin
        if (slot_retire_at[oldest] < 0) slot_retire_at[oldest] = cycle + $urandom_range(1, 10);
        if (cycle >= slot_retire_at[oldest]) begin
          tbl[oldest].valid = 1'b0;
          retired[slot_job[oldest]] = 1'b1;
        end
      end
    end
  endtask

  // Fake mvp, swm, cur and ime
  task automatic drive_units();
    next_stripe_req_ready = !abort && (mvp_pending.size() < 3) && ($urandom_range(0, 3) != 0);
    next_window_ready = ($urandom_range(0, 2) != 0);
    next_cur_ready = ($urandom_range(0, 1) != 0);
    next_search_ready = ($urandom_range(0, 4) != 0);

    // Centres of the oldest request, held until taken
    next_center = stripe_center;
    if (!abort && !centre_busy && mvp_pending.size() > 0 && mvp_due[0] <= cycle) begin
      stripe_req_t req;
      req = mvp_pending.pop_front();
      void'(mvp_due.pop_front());
      next_center = '0;
      next_center.slot = req.slot;
      next_center.member_valid = req.member_valid;
      for (int m = 0; m < PassSearches; m++) begin
        if (req.member_valid[m] && $urandom_range(0, 7) == 0) begin
          next_center.member_center[m].x = mv_comp_t'(16 * ($urandom_range(0, 512) - 256));
          next_center.member_center[m].y = mv_comp_t'(4 * ($urandom_range(0, 1200) - 600));
        end else if (req.member_valid[m]) begin
          next_center.member_center[m].x = mv_comp_t'(16 * ($urandom_range(0, 8) - 4));
          next_center.member_center[m].y = mv_comp_t'(4 * ($urandom_range(0, 12) - 6));
        end else begin
          next_center.member_center[m] = mv_t'($urandom);
        end
      end
      // The centre examples of the specification
      if (job_case[slot_job[req.slot]] == 7) begin
        next_center.member_center[2:0] = {mv_t'({16'sd4, -16'sd32}), mv_t'({-16'sd4, 16'sd48}),
                                          mv_t'({16'sd8, 16'sd16})};
      end
      if (job_case[slot_job[req.slot]] == 8) begin
        next_center.member_center[3:0] = {mv_t'({16'sd12, -16'sd32}), mv_t'({-16'sd8, 16'sd16}),
                                          mv_t'({16'sd8, -16'sd16}), mv_t'({16'sd4, -16'sd16})};
      end
      centre_busy = 1'b1;
    end
    next_center_valid = centre_busy && !abort;

    // ctl's parameter port answers in the next cycle and holds nothing beyond it
    next_param = search_param_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    if (param_req_valid && slot_job[param_req_slot] >= 0) begin
      next_param = job_param[slot_job[param_req_slot]][param_req_search];
    end

    // ime finishes searches in order
    next_done_valid = 1'b0;
    next_done = ime_done;
    if (!abort && ime_queue.size() > 0 && ime_queue[0].due <= cycle) begin
      next_done_valid = 1'b1;
      next_done = ime_queue[0].search;
      ime_queue[0].due = 1 << 30;
    end
  endtask

  // One abort in the middle of a walk
  task automatic drive_abort();
    next_abort = abort;
    if (abort_left > 0) begin
      abort_left--;
      // The table is empty when the abort ends
      if (abort_left == 2) begin
        for (int i = 0; i < JobSlots; i++) tbl[i] = '0;
      end
      if (abort_left == 0) begin
        clear_after_abort();
        next_abort = 1'b0;
        aborts_done++;
      end
    end else if (abort_armed && walk_active && walked_job >= abort_at_job &&
                 expect_search.size() > 0 && $urandom_range(
            0, 40
        ) == 0) begin
      abort_armed = 1'b0;
      abort_left  = $urandom_range(4, 16);
      abort_quiet = 0;
      next_abort  = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      stripe_req_ready <= 1'b0;
      stripe_center_valid <= 1'b0;
      stripe_center <= '0;
      window_cmd_ready <= 1'b0;
      cur_cmd_ready <= 1'b0;
      search_ready <= 1'b0;
      ime_done_valid <= 1'b0;
      ime_done <= '0;
      abort <= 1'b0;
      param <= '0;
    end else begin
      observe();
      drive_ctl();
      drive_units();
      drive_abort();
      if (cycle - last_progress > WatchdogCycles) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog: no progress for %0d cycles", WatchdogCycles);
      end
      stripe_req_ready <= next_stripe_req_ready;
      stripe_center_valid <= next_center_valid;
      stripe_center <= next_center;
      window_cmd_ready <= next_window_ready;
      cur_cmd_ready <= next_cur_ready;
      search_ready <= next_search_ready;
      ime_done_valid <= next_done_valid;
      ime_done <= next_done;
      abort <= next_abort;
      param <= next_param;
      for (int i = 0; i < JobSlots; i++) begin
        job_table[i] <= tbl[i];
        watermark[i] <= wm[i];
      end
    end
  end

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    last_progress = 0;
    start_miss = 0;
    stripe_miss = 0;
    stall_cycles = 0;
    in_flight_stripes = 0;
    reordered_starts = 0;
    shared_windows = 0;
    chained_stripes = 0;
    aborts_done = 0;
    starts = 0;
    overlapped_starts = 0;
    multi_pass_jobs = 0;
    pass_starts_overlapped = 0;
    eight_member_stripes = 0;
    divided_centres = 0;
    param_reads = 0;
    table_only_stalls = 0;
    for (int c = 0; c < 16; c++) case_stripes[c] = 0;
    last_search_job = -1;
    last_cur_depth = -1;
    last_search_depth = -1;
    last_window_depth = -1;
    depth_checks = 0;
    cur_depth_changes = 0;
    search_depth_changes = 0;
    window_depth_changes = 0;
    early_fills_other_depth = 0;
    started_depth = '{0, 0};
    started_level_cplus = 0;
    started_level_c = 0;
    started_one_block = 0;
    started_ragged = 0;
    started_paired = 0;
    started_two_walks = 0;
    started_two_refs = 0;
    started_one_ref = 0;
    stripe_serial = 0;
    held_request_cycles = 0;
    rotated_stripes = 0;
    directed_stripes = 0;
    rotated_job_starts = 0;
    three_window_rotations = 0;
    wide_walk_stripes = 0;
    chained_rounded = 0;
    fetch_seq = 0;
    fetch_wait = 5;
    abort_left = 0;
    abort_armed = 1'b1;
    // The window stage's divider over its whole input range
    begin
      int divider_errors;
      divider_errors = 0;
      for (int value = -(1 << 17); value < (1 << 17); value++) begin
        foreach (OddCounts[d]) begin
          if (int'(wme_sched_pkg::floor_divide(18'(value), 3'(OddCounts[d]))) !=
              floor_div(value, OddCounts[d])) begin
            divider_errors++;
          end
        end
      end
      check(divider_errors == 0, $sformatf("%0d divider results wrong", divider_errors));
    end
    make_scenario();
    abort_at_job = num_jobs / 3 + $urandom_range(0, num_jobs / 3);
    for (int i = 0; i < MaxJobs; i++) begin
      retired[i] = 1'b0;
      searches_done[i] = 1'b0;
    end
    clear_after_abort();
    for (int h = 0; h < HistoryLength; h++) history[h] = '0;
    for (int i = 0; i < JobSlots; i++) begin
      slot_job[i] = -1;
      slot_seq[i] = 0;
    end
    job_table = '0;
    watermark = '0;
    // A reset edge before the first clock, so a random start state is cleared
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    while (!all_retired() && cycle < MaxCycles) @(posedge clk);
    repeat (50) @(posedge clk);

    check(all_retired(), "every job completed");
    check(idle, "idle at the end");
    check(!stripe_active, "no stripe active at the end");
    check(
        expect_search.size() == 0 && expect_window.size() == 0 && expect_cur.size() == 0 &&
          expect_stripe_req.size() == 0,
        "every expected command seen");
    check(stall_cycles > 0, "watermark stalls were exercised");
    check(in_flight_stripes > 0, "stripes with producers in flight were exercised");
    check(reordered_starts > 0, "starts out of ring order were exercised");
    check(started_level_c > 0 && started_level_cplus > 0, "Level C and C+ were exercised");
    check(started_one_block > 0 && started_ragged > 0, "picture sizes were exercised");
    check(started_paired > 0 && started_two_walks > 0, "pair jobs were exercised");
    check(started_one_ref > 0 && started_two_refs > 0, "reference counts were exercised");
    check(chained_stripes > 0, "chained windows were exercised");
    check(rotated_stripes > 0, "stripes on rotated rings were exercised");
    check(directed_stripes >= 11, "every stripe of the directed layout orders was walked");
    check(rotated_job_starts > 0, "rotated rings at a job start were exercised");
    check(chained_rounded > 0, "chained stripes after an odd ring were exercised");
    check(aborts_done == 1, "abort was exercised");
    check(overlapped_starts > 0, "starts during the previous job's walk were exercised");
    check(started_depth[0] > 0 && started_depth[1] > 0, "jobs of both depths were exercised");
    check(multi_pass_jobs > 0 && pass_starts_overlapped > 0,
          "jobs of several passes, loaded during the previous pass, were exercised");
    check(table_only_stalls > 0, "stripes waiting for a producer of table searches only");
    check(eight_member_stripes > 0 && divided_centres > 0 && param_reads > 0,
          "passes of eight members and centres of 3, 5, 6 or 7 members were exercised");
    for (int c = 1; c <= 9; c++) begin
      check(case_stripes[c] > 0, $sformatf("further reference case %0d was walked", c));
    end
    $display(
        "passes: %0d jobs of several passes, %0d passes loaded during a walk, %0d stripes of eight members, %0d divided centres, %0d parameter reads, %0d stall cycles for table searches only",
        multi_pass_jobs, pass_starts_overlapped, eight_member_stripes, divided_centres,
        param_reads, table_only_stalls);
    check(cur_depth_changes > 0 && search_depth_changes > 0 && window_depth_changes > 0,
          "depth changes between consecutive commands and searches were exercised");
    check(early_fills_other_depth > 0,
          "fills for a job of the other depth during the previous job's walk were exercised");
    $display(
        "depth: %0d 8-bit and %0d 10-bit starts, %0d checks, changes in %0d fills, %0d blocks, %0d searches, %0d fills of the other depth during a walk",
        started_depth[0], started_depth[1], depth_checks, window_depth_changes, cur_depth_changes,
        search_depth_changes, early_fills_other_depth);
    $display(
        "coverage: %0d starts, %0d during a walk, %0d reordered, %0d stall cycles, %0d stripes with producers in flight, %0d paired stripes, %0d chained stripes, ring size %0d",
        starts, overlapped_starts, reordered_starts, stall_cycles, in_flight_stripes,
        shared_windows, chained_stripes, ring_size);
    $display(
        "rings: %0d rotated stripes, %0d at a job start, %0d of three or four windows (of %0d), %0d chained after an odd ring, %0d cycles of a held stripe request",
        rotated_stripes, rotated_job_starts, three_window_rotations, wide_walk_stripes,
        chained_rounded, held_request_cycles);
    $display(
        "jobs: %0d Level C, %0d Level C+, %0d one-block, %0d ragged, %0d paired, %0d walked twice, %0d one reference, %0d two references",
        started_level_c, started_level_cplus, started_one_block, started_ragged, started_paired,
        started_two_walks, started_one_ref, started_two_refs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wme_sched failed");
    $finish;
  end

endmodule
