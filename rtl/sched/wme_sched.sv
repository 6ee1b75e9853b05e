// Job walker. Picks the next job from the table and walks it stripe by stripe: a stripe
// request to mvp, fill commands to swm once the centres are back, block commands to cur and one
// search per block and reference to mvp. The next job starts as soon as the previous one has
// requested its last stripe, so its predictor reads and first fills run while the previous
// job's last stripe is searched. Two job contexts hold the jobs in flight, and each stage reads
// the context of the stripe or job it works on.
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
    input  wme_pkg::search_param_t param_i,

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

  // Job state
  logic load_q;
  logic go_q;
  slot_t slot_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the walk uses part of the entry
  job_entry_t entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  job_ctx_t [NumContexts-1:0] ctx_q;
  ctx_id_t free_ctx_q;
  ctx_id_t new_ctx_q;
  ctx_id_t walk_ctx_q;
  logic [NumContexts-1:0] walk_busy_q;
  logic [OwedWidth-1:0] owed_q;

  // Current block walk, one job after the other
  logic [NumContexts-1:0] cur_wait_q;
  ctx_id_t cur_next_q;
  ctx_id_t cur_ctx_q;
  logic cur_go_q;
  logic cur_running_q;
  logic cur_launch;
  logic [NumContexts-1:0] ctx_busy;

  logic allow;
  logic requests_done;
  logic stripe_started;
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
  job_ctx_t ctx;

  for (genvar c = 0; c < NumContexts; c++) begin : gen_ctx_busy
    assign ctx_busy[c] = walk_busy_q[c] || cur_wait_q[c] ||
        (cur_running_q && cur_ctx_q == ctx_id_t'(c));
  end

  // A new job needs the stripe requests of the previous one sent and a free context
  assign allow = !job_start_valid_o && !load_q && !go_q && requests_done && !ctx_busy[free_ctx_q];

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

  assign param_req_valid_o = 1'b0;
  assign param_req_slot_o = '0;
  assign param_req_search_o = '0;

  // Job context, derived the cycle after the entry is latched
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // the walk uses part of the descriptor
    job_t job;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NumSearches-1:0] present;
    logic wide;

    job = entry_q.job;
    ctx = '0;
    ctx.slot = slot_q;
    ctx.level_cplus = job.level_cplus;
    ctx.two_walks = job.pair && !job.pairing;
    ctx.depth10 = job.depth10;
    ctx.width = job.width;
    ctx.height = job.height;
    ctx.stride = job.stride;
    ctx.bw = col_count_t'(({1'b0, job.width} + ($bits(job.width) + 1)'(BlockSize - 1)) >> 4);
    ctx.bh = block_coord_t'(({1'b0, job.height} + ($bits(job.height) + 1)'(BlockSize - 1)) >> 4);
    ctx.bw_last = ctx.bw - 1'b1;
    ctx.bh_last = ctx.bh - 1'b1;
    ctx.bh_before_last = ctx.bh - 8'd2;
    ctx.rx_tiles =
        $bits(ctx.rx_tiles)'(({1'b0, job.range_x} + ($bits(job.range_x) + 1)'(TileCols - 1)) >> 4);
    ctx.span = {ctx.rx_tiles, 1'b0};
    ctx.num_cols = ctx.bw + col_count_t'(ctx.span);
    ctx.range_y = job.range_y;
    ctx.rows_one = 7'd16 + {1'b0, job.range_y, 1'b0};
    ctx.rows_two = 7'd32 + {1'b0, job.range_y, 1'b0};
    ctx.ref_addr = job.ref_addr;
    ctx.pos_scale_y = job.pos_scale_y;
    ctx.src_blocks_y = job.src_blocks_y;

    for (int s = 0; s < NumSearches; s++) begin
      present[s] = search_present(job, s);
    end
    wide = job.merged || (job.range_x > 7'd32);
    if (ctx.two_walks) begin
      ctx.walk[0] = plan_walk(present & 4'b0011, 1'b0, wide, 1'b0, job.ref_addr, ctx.bw);
      ctx.walk[1] = plan_walk(present & 4'b1100, 1'b0, wide, 1'b1, job.ref_addr, ctx.bw);
    end else begin
      ctx.walk[0] = plan_walk(present, job.pair && job.pairing, wide, 1'b0, job.ref_addr, ctx.bw);
      ctx.walk[1] = ctx.walk[0];
    end

    // Producers and their slots while they are in the table
    for (int source = 0; source < NumSources; source++) begin
      for (int s = 0; s < NumSearches; s++) begin
        producer_t producer;
        logic enabled;
        logic [7:0] offset;
        producer = '0;
        producer.temporal = (source == 1);
        producer.search = search_id_t'(s);
        if (source == 0) begin
          enabled = |job.pred_enable[6:2];
          offset = job.spatial_producer[s];
          producer.index = entry_q.spatial_source_index[s];
        end else begin
          enabled = job.pred_enable[7];
          offset = job.temporal_producer[s];
          producer.index = entry_q.temporal_source_index[s];
        end
        producer.needed = present[s] && enabled && (offset != ProducerNone);
        for (int j = 0; j < JobSlots; j++) begin
          if (job_table_i[j].valid && job_table_i[j].ring_index == producer.index) begin
            producer.found = 1'b1;
            producer.slot  = slot_t'(j);
          end
        end
        ctx.producer[source*NumSearches+s] = producer;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
      go_q <= 1'b0;
      free_ctx_q <= '0;
      new_ctx_q <= '0;
      walk_ctx_q <= '0;
      walk_busy_q <= '0;
    end else if (abort_i) begin
      load_q <= 1'b0;
      go_q <= 1'b0;
      free_ctx_q <= '0;
      new_ctx_q <= '0;
      walk_ctx_q <= '0;
      walk_busy_q <= '0;
    end else begin
      load_q <= job_start_valid_o;
      go_q   <= load_q;
      if (job_start_valid_o) begin
        new_ctx_q  <= free_ctx_q;
        free_ctx_q <= !free_ctx_q;
      end
      // Contexts are walked in start order
      if (job_issued) begin
        walk_busy_q[walk_ctx_q] <= 1'b0;
        walk_ctx_q <= !walk_ctx_q;
      end
      if (job_start_valid_o) walk_busy_q[free_ctx_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start_valid_o) begin
      slot_q  <= job_start_slot_o;
      entry_q <= job_table_i[job_start_slot_o];
    end
    if (load_q) ctx_q[new_ctx_q] <= ctx;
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
      .go_i(go_q),
      .go_ctx_id_i(new_ctx_q),
      .stripe_started_i(stripe_started),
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
  assign idle_o = (ctx_busy == '0) && !job_start_valid_o && !load_q && !go_q && !cur_go_q &&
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

  at_most_two_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_valid_o |-> !(walk_busy_q[0] && walk_busy_q[1]));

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
