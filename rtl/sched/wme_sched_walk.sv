// Search walker. Issues the searches of each stripe column by column: top block, bottom block,
// and in each block the searches of the walk in order. Sequence numbers, window columns and
// block indices are counters stepped once per column, so a search leaves every cycle. Stripes
// carry the context of their job, so the next job's first stripe follows the previous job's
// last one directly.
module wme_sched_walk (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the job
    input wme_sched_pkg::job_ctx_t [wme_sched_pkg::NumContexts-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                       stripe_valid_i,
    output logic                       stripe_ready_o,
    input  wme_sched_pkg::stripe_ctx_t stripe_i,

    output logic             search_valid_o,
    input  logic             search_ready_i,
    output wme_pkg::search_t search_o,

    output logic stripe_started_o,
    output logic job_issued_o,
    output logic idle_o
);

  import wme_pkg::*;
  import wme_sched_pkg::*;

  localparam int unsigned SearchDepth = 2;

  typedef logic [15:0] block_index_t;

  logic active_q;
  logic first_pending_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the walker ends stripes by column, not by flag
  stripe_info_t info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  window_id_t [NumSearches-1:0] ring_q;
  mv_t [NumSearches-1:0] center_q;
  pel_coord_t [NumSearches-1:0] row0_q;
  seq_t [NumSearches-1:0] seq_left_q;
  seq_t [NumSearches-1:0] seq_right_q;
  seq_t [NumSearches-1:0] release_next_q;
  seq_t [NumSearches-1:0] release_end_q;
  pel_coord_t [NumSearches-1:0] win_x0_q;
  block_coord_t bx_q;
  logic bottom_q;
  search_id_t search_q;
  block_index_t next_row_base_q;
  block_index_t block_top_q;
  block_index_t block_bottom_q;

  /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the job and plan
  job_ctx_t ctx;
  job_ctx_t load_ctx;
  walk_plan_t plan;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // only the first search of the next stripe's walk
  walk_plan_t load_plan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic push;
  logic search_push_ready;
  logic search_pop_valid;
  logic last_col;
  logic last_block;
  logic last_search;
  logic stripe_end;
  logic load;
  logic final_walk;
  search_id_t next_search;
  logic has_next_search;
  search_t search;
  block_index_t load_row_base;

  assign ctx = ctx_i[info_q.ctx_id];
  assign load_ctx = ctx_i[stripe_i.info.ctx_id];
  assign plan = ctx.walk[info_q.walk];
  assign load_plan = load_ctx.walk[stripe_i.info.walk];
  assign last_col = (col_count_t'(bx_q) == ctx.bw_last);
  assign last_block = (bottom_q == info_q.two_rows);
  assign last_search = (search_q == plan.last_search);
  assign stripe_end = last_col && last_block && last_search;
  assign final_walk = !ctx.two_walks || info_q.walk;
  assign push = active_q && search_push_ready;

  // The walker takes the next stripe as the current one issues its last search
  assign load = stripe_valid_i && (!active_q || (push && stripe_end));
  assign stripe_ready_o = load;
  assign load_row_base = (stripe_i.info.row0 == '0) ? '0 : next_row_base_q;

  // Next search of the walk after search_q
  always_comb begin
    next_search = plan.first_search;
    has_next_search = 1'b0;
    for (int s = NumSearches - 1; s >= 0; s--) begin
      if (plan.mask[s] && search_id_t'(s) > search_q) begin
        next_search = search_id_t'(s);
        has_next_search = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      first_pending_q <= 1'b0;
    end else if (abort_i) begin
      active_q <= 1'b0;
      first_pending_q <= 1'b0;
    end else begin
      if (load) first_pending_q <= stripe_i.info.job_first;
      else if (push) first_pending_q <= 1'b0;
      if (load) active_q <= 1'b1;
      else if (push && stripe_end) active_q <= 1'b0;
    end
  end

  // Walk position and per-column counters
  always_ff @(posedge clk_i) begin
    if (load) begin
      info_q <= stripe_i.info;
      bx_q <= '0;
      bottom_q <= 1'b0;
      search_q <= load_plan.first_search;
      block_top_q <= load_row_base;
      block_bottom_q <= load_row_base + block_index_t'(load_ctx.bw);
      next_row_base_q <= load_row_base + (stripe_i.info.two_rows ?
          block_index_t'({load_ctx.bw, 1'b0}) : block_index_t'(load_ctx.bw));
      for (int s = 0; s < NumSearches; s++) begin
        ring_q[s] <= stripe_i.search[s].ring;
        center_q[s] <= stripe_i.search[s].center;
        row0_q[s] <= stripe_i.search[s].row0;
        seq_left_q[s] <= stripe_i.search[s].base;
        seq_right_q[s] <= stripe_i.search[s].base + seq_t'(load_ctx.span);
        release_next_q[s] <= stripe_i.search[s].base + 1'b1;
        release_end_q[s] <= stripe_i.search[s].base + seq_t'(load_ctx.span) + 1'b1;
        win_x0_q[s] <= pel_coord_t'({stripe_i.search[s].tile_col0, 4'b0000});
      end
    end else if (push) begin
      if (has_next_search) begin
        search_q <= next_search;
      end else begin
        search_q <= plan.first_search;
        if (!last_block) begin
          bottom_q <= 1'b1;
        end else begin
          bottom_q <= 1'b0;
          bx_q <= bx_q + 1'b1;
          block_top_q <= block_top_q + 1'b1;
          block_bottom_q <= block_bottom_q + 1'b1;
          for (int s = 0; s < NumSearches; s++) begin
            seq_left_q[s] <= seq_left_q[s] + 1'b1;
            seq_right_q[s] <= seq_right_q[s] + 1'b1;
            release_next_q[s] <= release_next_q[s] + 1'b1;
            release_end_q[s] <= release_end_q[s] + 1'b1;
            win_x0_q[s] <= win_x0_q[s] + pel_coord_t'(BlockSize);
          end
        end
      end
    end
  end

  // Search fields
  always_comb begin
    search = '0;
    search.slot = ctx.slot;
    search.search = search_q;
    search.bx = bx_q;
    search.by = info_q.row0 + block_coord_t'(bottom_q);
    search.window = ring_q[search_q];
    search.chained = plan.chained;
    search.seq_left = seq_left_q[search_q];
    search.seq_right = seq_right_q[search_q];
    search.win_x0 = win_x0_q[search_q];
    search.win_y0 = row0_q[search_q];
    search.center = center_q[search_q];
    search.cur_new = plan.cur_new[search_q];
    search.release_valid = last_block && plan.release_last[search_q];
    search.release_seq = last_col ? release_end_q[search_q] : release_next_q[search_q];
    search.bi_pair = plan.bi_pair[search_q];
    search.block_index = bottom_q ? block_bottom_q : block_top_q;
    search.row_end = final_walk && stripe_end;
    search.rows_done = info_q.row0 + (info_q.two_rows ? 8'd2 : 8'd1);
    search.depth10 = ctx.depth10;
    search.first = first_pending_q;
    search.last = info_q.job_last && stripe_end;
  end

  wme_fifo #(
      .data_t(search_t),
      .Depth (SearchDepth)
  ) u_search_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(push),
      .push_ready_o(search_push_ready),
      .push_data_i(search),
      .pop_valid_o(search_pop_valid),
      .pop_ready_i(search_ready_i),
      .pop_data_o(search_o),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign search_valid_o = search_pop_valid;
  assign stripe_started_o = load;
  assign job_issued_o = search_valid_o && search_ready_i && search_o.last;
  assign idle_o = !active_q && !search_pop_valid;

`ifndef SYNTHESIS
  logic previous_valid_q;
  block_coord_t previous_bx_q;
  block_coord_t previous_by_q;
  search_id_t previous_search_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      previous_bx_q <= '0;
      previous_by_q <= '0;
      previous_search_q <= '0;
    end else if (abort_i || (load && stripe_i.info.job_first)) begin
      previous_valid_q <= 1'b0;
    end else if (push) begin
      previous_valid_q <= 1'b1;
      previous_bx_q <= search.bx;
      previous_by_q <= search.by;
      previous_search_q <= search.search;
    end
  end

  // Each search follows the previous one in the block, column, stripe or walk
  walk_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && previous_valid_q |->
      (search.bx == previous_bx_q && search.by == previous_by_q &&
       search.search > previous_search_q) ||
      (search.bx == previous_bx_q && search.by == previous_by_q + 1'b1 && bottom_q) ||
      (search.bx == previous_bx_q + 1'b1 && !bottom_q &&
       previous_by_q == search.by + block_coord_t'(info_q.two_rows)) ||
      (search.bx == '0 && col_count_t'(previous_bx_q) == ctx.bw_last));

  search_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_valid_o && !search_ready_i && !abort_i |=> search_valid_o && $stable(
      search_o
  ));

  search_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> plan.mask[search_q]);

  column_in_picture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> col_count_t'(bx_q) <= ctx.bw_last);

  row_in_picture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> info_q.row0 + block_coord_t'(bottom_q) <= ctx.bh_last);

  bottom_only_in_two_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q && bottom_q |-> info_q.two_rows);

  window_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> search.seq_right - search.seq_left == seq_t'(ctx.span));

  first_of_job_at_stripe_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && first_pending_q |-> bx_q == '0 && !bottom_q && search_q == plan.first_search &&
                                   info_q.job_first);

  job_first_after_job_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && active_q |-> stripe_i.info.job_first == info_q.job_last);
`endif

endmodule
