// Job walker. Picks the next job from the table and walks it pass by pass, each pass stripe by
// stripe: a stripe request to mvp, fill commands to swm once the centres are back, block commands
// to cur and one search per block and member to mvp. A pass is loaded into a free context like a
// job, reading its members' parameters from ctl, as soon as the previous pass has requested its
// last stripe, so its predictor reads and first fills run while that stripe is searched. Two
// contexts hold the passes in flight, and each stage reads the context of its stripe or pass.
module wme_sched #(
    /* verilator lint_off UNUSEDPARAM */  // the walker has no configurable sizes
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertions samples the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job table
    input wme_pkg::job_entry_t   [wme_pkg::JobSlots-1:0] job_table_i,
    input wme_pkg::block_coord_t [wme_pkg::JobSlots-1:0] watermark_i,

    // Search parameters of a pass, from ctl one cycle after the request
    output logic                   param_req_valid_o,
    output wme_pkg::slot_t         param_req_slot_o,
    output wme_pkg::job_search_t   param_req_search_o,
    /* verilator lint_off UNUSEDSIGNAL */  // producers come from the entry's needed flags
    input  wme_pkg::search_param_t param_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Job start, to ctl and wdma
    output logic           job_start_valid_o,
    output wme_pkg::slot_t job_start_slot_o,
    output logic           job_start_stalled_o,

    // Stripe predictors, to and from mvp
    output logic                    stripe_req_valid_o,
    input  logic                    stripe_req_ready_i,
    output wme_pkg::stripe_req_t    stripe_req_o,
    input  logic                    stripe_center_valid_i,
    output logic                    stripe_center_ready_o,
    input  wme_pkg::stripe_center_t stripe_center_i,

    // Window fills, to swm
    output logic                 window_cmd_valid_o,
    input  logic                 window_cmd_ready_i,
    output wme_pkg::window_cmd_t window_cmd_o,

    // Current blocks, to cur
    output logic              cur_cmd_valid_o,
    input  logic              cur_cmd_ready_i,
    output wme_pkg::cur_cmd_t cur_cmd_o,

    // Searches, to mvp
    output logic             search_valid_o,
    input  logic             search_ready_i,
    output wme_pkg::search_t search_o,

    // Searches leaving ime
    input logic             ime_done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // searches finish in issue order, only the pulse counts
    input wme_pkg::search_t ime_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic stripe_active_o,

    input  logic abort_i,
    output logic idle_o

);

  import wme_pkg::*;
  import wme_sched_pkg::*;

  typedef enum logic [1:0] {
    LoadIdle,
    LoadPlan,
    LoadParam,
    LoadFinish
  } load_state_e;

  // Job and pass state
  load_state_e load_state_q;
  logic go_q;
  slot_t slot_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the walk uses part of the entry
  job_entry_t entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pass_id_t pass_q;
  logic more_passes_q;
  pass_ctx_t [NumContexts-1:0] ctx_q;
  logic [NumContexts-1:0] ctx_ready_q;
  ctx_id_t free_ctx_q;
  ctx_id_t new_ctx_q;
  ctx_id_t walk_ctx_q;
  logic [NumContexts-1:0] walk_busy_q;
  logic [OwedWidth-1:0] owed_q;

  // Parameter reads of the pass being loaded
  logic req_pending_q;
  member_t req_member_q;
  logic resp_valid_q;
  member_t resp_member_q;
  logic [NumWindows-1:0] window_picture_b_q;
  logic [NumWindows-1:0] window_taken_q;

  // Current block walk, one pass after the other
  logic [NumContexts-1:0] cur_wait_q;
  ctx_id_t cur_next_q;
  ctx_id_t cur_ctx_q;
  logic cur_go_q;
  logic cur_running_q;
  logic cur_launch;
  logic [NumContexts-1:0] ctx_busy;

  logic allow;
  logic pass_start;
  logic load_start;
  logic requests_done;
  logic stripe_started;
  logic request_hold;
  logic pass_issued;
  logic job_issued;
  logic cur_done;
  logic stripe_idle;
  logic window_idle;
  logic walk_idle;
  logic info_valid;
  logic info_ready;
  stripe_info_t info;
  logic stripe_valid;
  logic stripe_ready;
  stripe_ctx_t stripe;
  window_entry_t window_entry;
  seq_t [NumWindows-1:0] fill_count;
  pass_ctx_t plan_ctx;
  member_count_t plan_members;

  for (genvar c = 0; c < NumContexts; c++) begin : gen_ctx_busy
    assign ctx_busy[c] = walk_busy_q[c] || cur_wait_q[c] ||
        (cur_running_q && cur_ctx_q == ctx_id_t'(c));
  end

  // A new job or pass needs the stripe requests of the previous pass sent and a free context
  assign allow = !job_start_valid_o && load_state_q == LoadIdle && !more_passes_q &&
      requests_done && !ctx_busy[free_ctx_q];
  assign pass_start = !job_start_valid_o && load_state_q == LoadIdle && more_passes_q &&
      requests_done && !ctx_busy[free_ctx_q] && !abort_i;
  assign load_start = job_start_valid_o || pass_start;

  wme_sched_start u_start (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table_i),
      .allow_i(allow),
      .abort_i(abort_i),
      .start_valid_o(job_start_valid_o),
      .start_slot_o(job_start_slot_o),
      .stalled_o(job_start_stalled_o)
  );

  // Pass context: geometry, members in walk order and their flags
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // the walk uses part of the descriptor
    job_t job;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NumJobSearches-1:0] mask;

    job = entry_q.job;
    mask = entry_q.plan.mask[pass_q];
    plan_ctx = '0;
    plan_ctx.slot = slot_q;
    plan_ctx.pass = pass_q;
    plan_ctx.job_first = (pass_q == '0);
    plan_ctx.job_last = (pass_q == entry_q.plan.last_pass);
    plan_ctx.level_cplus = job.level_cplus;
    plan_ctx.depth10 = job.depth10;
    plan_ctx.width = job.width;
    plan_ctx.height = job.height;
    plan_ctx.stride = job.stride;
    plan_ctx.bw = col_count_t'(({1'b0, job.width} + ($bits(job.width) + 1)'(BlockSize - 1)) >> 4);
    plan_ctx.bh =
        block_coord_t'(({1'b0, job.height} + ($bits(job.height) + 1)'(BlockSize - 1)) >> 4);
    plan_ctx.bw_last = plan_ctx.bw - 1'b1;
    plan_ctx.bh_last = plan_ctx.bh - 1'b1;
    plan_ctx.bh_before_last = plan_ctx.bh - 8'd2;
    plan_ctx.rx_tiles = $bits(plan_ctx.rx_tiles)'(
        ({1'b0, job.range_x} + ($bits(job.range_x) + 1)'(TileCols - 1)) >> 4);
    plan_ctx.span = {plan_ctx.rx_tiles, 1'b0};
    plan_ctx.num_cols = plan_ctx.bw + col_count_t'(plan_ctx.span);
    plan_ctx.range_y = job.range_y;
    plan_ctx.rows_one = 7'd16 + {1'b0, job.range_y, 1'b0};
    plan_ctx.rows_two = 7'd32 + {1'b0, job.range_y, 1'b0};
    plan_ctx.pos_scale_y = job.pos_scale_y;
    plan_ctx.src_blocks_y = job.src_blocks_y;

    // Members are the searches of the pass by picture, index and list
    plan_members = '0;
    for (int position = 0; position < NumJobSearches; position++) begin
      job_search_t k;
      k = search_at(4'(position));
      if (mask[k]) begin
        plan_ctx.member_valid[plan_members[2:0]] = 1'b1;
        plan_ctx.member_search[plan_members[2:0]] = k;
        plan_members = plan_members + 1'b1;
      end
    end
    plan_ctx.last_member = member_t'(plan_members - 1'b1);
    for (int m = 0; m < PassSearches; m++) begin
      job_search_t k;
      k = plan_ctx.member_search[m];
      plan_ctx.bi_hold[m] = plan_ctx.member_valid[m] && !k[0] && mask[k^4'd1];
      plan_ctx.bi_pair[m] = plan_ctx.member_valid[m] && k[0] && mask[k^4'd1];
      plan_ctx.cur_new[m] = plan_ctx.member_valid[m] &&
          (m == 0 || k[1] != plan_ctx.member_search[(m+PassSearches-1)%PassSearches][1]);
    end
    plan_ctx.has_picture_a = |(mask & 16'h3333);
    plan_ctx.has_picture_b = |(mask & 16'hcccc);
    plan_ctx.picture = !plan_ctx.has_picture_a;
  end

  // Producer of the member being requested
  producer_t [NumSources-1:0] req_producer;

  always_comb begin
    job_search_t k;
    k = ctx_q[new_ctx_q].member_search[req_member_q];
    for (int source = 0; source < NumSources; source++) begin
      req_producer[source] = '0;
      req_producer[source].temporal = (source == 1);
      if (source == 0) begin
        req_producer[source].needed = entry_q.spatial_needed[k];
        req_producer[source].index  = entry_q.spatial_source_index[k];
      end else begin
        req_producer[source].needed = entry_q.temporal_needed[k];
        req_producer[source].index  = entry_q.temporal_source_index[k];
      end
      for (int j = 0; j < JobSlots; j++) begin
        if (job_table_i[j].valid && job_table_i[j].ring_index == req_producer[source].index) begin
          req_producer[source].found = 1'b1;
          req_producer[source].slot  = slot_t'(j);
        end
      end
    end
  end

  // Window of the member whose parameters arrive. Without further references a picture B
  // search takes the first untaken picture A window on its reference when the job pairs;
  // with them every member on a reference of the pass shares its window.
  logic further_refs;
  logic resp_join;
  window_index_t resp_window;
  logic resp_picture_b;

  assign further_refs = |entry_q.job.more_refs;
  assign resp_picture_b = ctx_q[new_ctx_q].member_search[resp_member_q][1];

  always_comb begin
    logic pair_share;
    pair_share = entry_q.job.pair && entry_q.job.pairing && resp_picture_b;
    resp_join = 1'b0;
    resp_window = window_index_t'(ctx_q[new_ctx_q].num_windows);
    for (int w = NumWindows - 1; w >= 0; w--) begin
      if (3'(w) < ctx_q[new_ctx_q].num_windows && ctx_q[new_ctx_q].window_ref[w] == param_i.ref_addr &&
          (further_refs || (pair_share && !window_picture_b_q[w] && !window_taken_q[w]))) begin
        resp_join = 1'b1;
        resp_window = window_index_t'(w);
      end
    end
  end

  // Last member of each window in a block
  logic [PassSearches-1:0] release_last;
  logic wide;

  always_comb begin
    for (int m = 0; m < PassSearches; m++) begin
      release_last[m] = ctx_q[new_ctx_q].member_valid[m];
      for (int later = m + 1; later < PassSearches; later++) begin
        if (ctx_q[new_ctx_q].member_valid[later] &&
            ctx_q[new_ctx_q].member_window[later] == ctx_q[new_ctx_q].member_window[m]) begin
          release_last[m] = 1'b0;
        end
      end
    end
  end

  assign wide = entry_q.job.merged || (entry_q.job.range_x > 7'd32);

  assign param_req_valid_o = (load_state_q == LoadParam) && req_pending_q;
  assign param_req_slot_o = slot_q;
  assign param_req_search_o = ctx_q[new_ctx_q].member_search[req_member_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_state_q <= LoadIdle;
      go_q <= 1'b0;
      more_passes_q <= 1'b0;
      req_pending_q <= 1'b0;
      resp_valid_q <= 1'b0;
      free_ctx_q <= '0;
      new_ctx_q <= '0;
      walk_ctx_q <= '0;
      walk_busy_q <= '0;
      ctx_ready_q <= '0;
    end else if (abort_i) begin
      load_state_q <= LoadIdle;
      go_q <= 1'b0;
      more_passes_q <= 1'b0;
      req_pending_q <= 1'b0;
      resp_valid_q <= 1'b0;
      free_ctx_q <= '0;
      new_ctx_q <= '0;
      walk_ctx_q <= '0;
      walk_busy_q <= '0;
      ctx_ready_q <= '0;
    end else begin
      go_q <= (load_state_q == LoadPlan);
      resp_valid_q <= param_req_valid_o;
      unique case (load_state_q)
        LoadIdle: if (load_start) load_state_q <= LoadPlan;
        LoadPlan: begin
          load_state_q  <= LoadParam;
          req_pending_q <= 1'b1;
          more_passes_q <= !plan_ctx.job_last;
        end
        LoadParam: begin
          if (param_req_valid_o && req_member_q == ctx_q[new_ctx_q].last_member) begin
            req_pending_q <= 1'b0;
          end
          // The stripe requests need the sources only; the window stage reads the
          // window flags of the finish step no earlier than the centres of the first stripe
          if (resp_valid_q && resp_member_q == ctx_q[new_ctx_q].last_member) begin
            load_state_q <= LoadFinish;
            ctx_ready_q[new_ctx_q] <= 1'b1;
          end
        end
        LoadFinish: load_state_q <= LoadIdle;
        default: load_state_q <= LoadIdle;
      endcase
      if (load_start) begin
        new_ctx_q <= free_ctx_q;
        free_ctx_q <= !free_ctx_q;
        walk_busy_q[free_ctx_q] <= 1'b1;
        ctx_ready_q[free_ctx_q] <= 1'b0;
      end
      // Contexts are walked in start order
      if (pass_issued) begin
        walk_busy_q[walk_ctx_q] <= 1'b0;
        walk_ctx_q <= !walk_ctx_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start_valid_o) begin
      slot_q  <= job_start_slot_o;
      entry_q <= job_table_i[job_start_slot_o];
      pass_q  <= '0;
    end else if (pass_start) begin
      pass_q <= pass_q + 1'b1;
    end
    if (load_state_q == LoadPlan) begin
      ctx_q[new_ctx_q] <= plan_ctx;
      req_member_q <= '0;
      window_picture_b_q <= '0;
      window_taken_q <= '0;
    end
    if (param_req_valid_o) begin
      req_member_q <= req_member_q + 1'b1;
      resp_member_q <= req_member_q;
      ctx_q[new_ctx_q].producer[req_member_q] <= req_producer[0];
      ctx_q[new_ctx_q].producer[PassSearches+int'(req_member_q)] <= req_producer[1];
    end
    if (resp_valid_q) begin
      ctx_q[new_ctx_q].record_addr[resp_member_q] <= param_i.record_addr;
      ctx_q[new_ctx_q].source[resp_member_q] <= '{
          spatial_addr: param_i.spatial_addr,
          temporal_addr: param_i.temporal_addr,
          dist_cur: param_i.dist_cur,
          dist_src: param_i.dist_src
      };
      ctx_q[new_ctx_q].member_window[resp_member_q] <= resp_window;
      ctx_q[new_ctx_q].window_members[resp_window][resp_member_q] <= 1'b1;
      ctx_q[new_ctx_q].row_searches <=
          ctx_q[new_ctx_q].row_searches + stripe_searches_t'(ctx_q[new_ctx_q].bw);
      if (resp_join) begin
        ctx_q[new_ctx_q].window_count[resp_window] <=
            ctx_q[new_ctx_q].window_count[resp_window] + 1'b1;
        window_taken_q[resp_window] <= 1'b1;
      end else begin
        ctx_q[new_ctx_q].window_ref[resp_window] <= param_i.ref_addr;
        ctx_q[new_ctx_q].window_count[resp_window] <= member_count_t'(1);
        ctx_q[new_ctx_q].num_windows <= ctx_q[new_ctx_q].num_windows + 1'b1;
        window_picture_b_q[resp_window] <= resp_picture_b;
      end
    end
    if (load_state_q == LoadFinish) begin
      ctx_q[new_ctx_q].release_last <= release_last;
      ctx_q[new_ctx_q].chained <= wide && (ctx_q[new_ctx_q].num_windows <= 3'd2);
    end
  end

  // The block command walk of a job starts once the previous job's walk has ended
  assign cur_launch = cur_wait_q[cur_next_q] && !cur_running_q && !cur_go_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_wait_q <= '0;
      cur_next_q <= '0;
      cur_ctx_q <= '0;
      cur_go_q <= 1'b0;
      cur_running_q <= 1'b0;
    end else if (abort_i) begin
      cur_wait_q <= '0;
      cur_next_q <= '0;
      cur_ctx_q <= '0;
      cur_go_q <= 1'b0;
      cur_running_q <= 1'b0;
    end else begin
      cur_go_q <= cur_launch;
      if (go_q) cur_wait_q[new_ctx_q] <= 1'b1;
      if (cur_launch) begin
        cur_wait_q[cur_next_q] <= 1'b0;
        cur_ctx_q <= cur_next_q;
        cur_next_q <= !cur_next_q;
        cur_running_q <= 1'b1;
      end else if (!cur_go_q && cur_done) begin
        cur_running_q <= 1'b0;
      end
    end
  end

  wme_sched_stripe u_stripe (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_i),
      .ctx_i(ctx_q),
      .ctx_ready_i(ctx_ready_q),
      .go_i(go_q),
      .go_ctx_id_i(new_ctx_q),
      .stripe_started_i(stripe_started),
      .walk_hold_i(request_hold),
      .job_table_i(job_table_i),
      .watermark_i(watermark_i),
      .stripe_req_valid_o(stripe_req_valid_o),
      .stripe_req_ready_i(stripe_req_ready_i),
      .stripe_req_o(stripe_req_o),
      .info_valid_o(info_valid),
      .info_ready_i(info_ready),
      .info_o(info),
      .requests_done_o(requests_done),
      .idle_o(stripe_idle)
  );

  wme_sched_window u_window (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_i),
      .ctx_i(ctx_q),
      .info_valid_i(info_valid),
      .info_ready_o(info_ready),
      .info_i(info),
      .stripe_center_valid_i(stripe_center_valid_i),
      .stripe_center_ready_o(stripe_center_ready_o),
      .stripe_center_i(stripe_center_i),
      .window_valid_o(window_cmd_valid_o),
      .window_ready_i(window_cmd_ready_i),
      .window_o(window_entry),
      .fill_count_o(fill_count),
      .stripe_valid_o(stripe_valid),
      .stripe_ready_i(stripe_ready),
      .stripe_o(stripe),
      .idle_o(window_idle)
  );

  assign window_cmd_o = window_entry.cmd;

  wme_sched_walk u_walk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_i),
      .ctx_i(ctx_q),
      .stripe_valid_i(stripe_valid),
      .stripe_ready_o(stripe_ready),
      .stripe_i(stripe),
      .search_valid_o(search_valid_o),
      .search_ready_i(search_ready_i),
      .search_o(search_o),
      .stripe_started_o(stripe_started),
      .request_hold_o(request_hold),
      .pass_issued_o(pass_issued),
      .job_issued_o(job_issued),
      .idle_o(walk_idle)
  );

  wme_sched_cur u_cur (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_i),
      .ctx_i(ctx_q[cur_ctx_q]),
      .go_i(cur_go_q),
      .cur_cmd_valid_o(cur_cmd_valid_o),
      .cur_cmd_ready_i(cur_cmd_ready_i),
      .cur_cmd_o(cur_cmd_o),
      .done_o(cur_done)
  );

  // Searches owed by ime for stripes whose windows are on their way
  logic stripe_opened;
  logic [OwedWidth-1:0] owed_add;

  assign stripe_opened = window_cmd_valid_o && window_cmd_ready_i && window_entry.stripe_first;
  assign owed_add = stripe_opened ? OwedWidth'(window_entry.searches) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (abort_i) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + owed_add - OwedWidth'(ime_done_valid_i);
    end
  end

  assign stripe_active_o = (owed_q != '0);
  assign idle_o = (ctx_busy == '0) && !job_start_valid_o && load_state_q == LoadIdle &&
      !more_passes_q && !go_q && !cur_go_q &&
      stripe_idle && window_idle && walk_idle && cur_done && (owed_q == '0);

`ifndef SYNTHESIS
  logic after_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_last_q <= 1'b1;
    end else if (abort_i || job_issued) begin
      after_last_q <= 1'b1;
    end else if (search_valid_o && search_ready_i) begin
      after_last_q <= 1'b0;
    end
  end

  slot_t [NumContexts-1:0] ctx_slot;

  for (genvar c = 0; c < NumContexts; c++) begin : gen_ctx_slot
    assign ctx_slot[c] = ctx_q[c].slot;
  end

  // Arguments are sampled with the property, the body reads nothing else
  function automatic logic slot_in_flight(slot_t slot, logic [NumContexts-1:0] busy,
                                          slot_t [NumContexts-1:0] slots);
    for (int c = 0; c < NumContexts; c++) begin
      if (busy[c] && slots[c] == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  start_into_free_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_valid_o |-> !ctx_busy[free_ctx_q] && requests_done);

  at_most_two_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_start |-> !(walk_busy_q[0] && walk_busy_q[1]));

  pass_into_free_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_start |-> !ctx_busy[free_ctx_q] && requests_done);

  // Passes of a job are loaded in order, and the next job waits for the last one
  pass_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_start |-> pass_q < entry_q.plan.last_pass);

  job_after_last_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_valid_o |-> !more_passes_q);

  members_per_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_state_q == LoadPlan |-> plan_members != '0 &&
                                   plan_members <= member_count_t'(PassSearches));

  windows_per_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_valid_q && !resp_join |-> ctx_q[new_ctx_q].num_windows < 3'(NumWindows));

  // The finish step writes window flags that the window stage reads from the first centres
  centres_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      info_valid && info_ready |-> !(load_state_q == LoadFinish && info.ctx_id == new_ctx_q));

  searches_of_walked_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_valid_o |-> search_o.pass == ctx_q[walk_ctx_q].pass &&
                         search_o.record_addr == ctx_q[walk_ctx_q].record_addr[search_o.member]);

  job_last_in_last_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_valid_o && (search_o.last || search_o.row_end) |-> ctx_q[walk_ctx_q].job_last);

  contexts_hold_other_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_valid_o |-> !slot_in_flight(
      job_start_slot_o, ctx_busy, ctx_slot
  ));

  searches_of_walked_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_valid_o |-> walk_busy_q[walk_ctx_q] && search_o.slot == ctx_q[walk_ctx_q].slot);

  first_search_of_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_valid_o |-> search_o.first == after_last_q);

  search_fills_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_valid_o |->
      seq_t'(fill_count[search_o.window] - search_o.seq_right - 1'b1) < seq_t'(16'h8000));

  release_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_valid_o && search_o.release_valid |->
      search_o.release_seq == search_o.seq_left + 1'b1 ||
      search_o.release_seq == search_o.seq_right + 1'b1);

  owed_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      ime_done_valid_i |-> owed_q != '0 || stripe_opened);

  window_of_job_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_cmd_valid_o |-> slot_in_flight(
      window_cmd_o.slot, ctx_busy, ctx_slot
  ));

  cur_of_job_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_cmd_valid_o |-> slot_in_flight(
      cur_cmd_o.slot, ctx_busy, ctx_slot
  ));

  cur_launch_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_go_q |-> ctx_busy[cur_ctx_q] && cur_done);

  stripe_req_of_job_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stripe_req_valid_o |-> slot_in_flight(
      stripe_req_o.slot, ctx_busy, ctx_slot
  ));

  // Every fill, block and search carries the depth of the job it belongs to
  window_depth_of_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      window_cmd_valid_o |-> window_cmd_o.depth10 == job_table_i[window_cmd_o.slot].job.depth10);

  cur_depth_of_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      cur_cmd_valid_o |-> cur_cmd_o.depth10 == job_table_i[cur_cmd_o.slot].job.depth10);

  search_depth_of_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      search_valid_o |-> search_o.depth10 == job_table_i[search_o.slot].job.depth10);

  outputs_quiet_in_reset :
  assert property (@(posedge clk_i)
      !rst_ni |-> !job_start_valid_o && !stripe_req_valid_o && !stripe_center_ready_o &&
                  !window_cmd_valid_o && !cur_cmd_valid_o && !search_valid_o);
`endif

endmodule
