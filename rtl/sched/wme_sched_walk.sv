// Search walker. Issues the searches of each stripe column by column: top block, bottom block,
// and in each block the members of the pass in order. Sequence numbers, window columns and
// block indices are counters stepped once per column, so a search leaves every cycle. Stripes
// carry the context of their pass, so the next pass's first stripe follows the previous pass's
// last one directly.
module wme_sched_walk (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the pass
    input wme_sched_pkg::pass_ctx_t [wme_sched_pkg::NumContexts-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                       stripe_valid_i,
    output logic                       stripe_ready_o,
    input  wme_sched_pkg::stripe_ctx_t stripe_i,

    output logic             search_valid_o,
    input  logic             search_ready_i,
    output wme_pkg::search_t search_o,

    output logic stripe_started_o,
    output logic request_hold_o,
    output logic pass_issued_o,
    output logic job_issued_o,
    output logic idle_o
);

  import wme_pkg::*;
  import wme_sched_pkg::*;

  localparam int unsigned SearchDepth = 2;

  typedef logic [15:0] block_index_t;

  logic active_q;
  logic first_pending_q;
  stripe_info_t info_q;
  window_id_t [NumWindows-1:0] ring_q;
  mv_t [NumWindows-1:0] center_q;
  pel_coord_t [NumWindows-1:0] row0_q;
  seq_t [NumWindows-1:0] seq_left_q;
  seq_t [NumWindows-1:0] seq_right_q;
  seq_t [NumWindows-1:0] release_next_q;
  seq_t [NumWindows-1:0] release_end_q;
  pel_coord_t [NumWindows-1:0] win_x0_q;
  block_coord_t bx_q;
  logic bottom_q;
  member_t member_q;
  block_index_t next_row_base_q;
  block_index_t block_top_q;
  block_index_t block_bottom_q;
  logic request_hold_q;
  col_count_t hold_last_q;

  /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the pass
  pass_ctx_t ctx;
  pass_ctx_t load_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic push;
  logic search_push_ready;
  logic search_pop_valid;
  logic last_col;
  logic last_block;
  logic last_member;
  logic stripe_end;
  logic load;
  search_t search;
  block_index_t load_row_base;
  window_index_t window;
  job_search_t k;

  assign ctx = ctx_i[info_q.ctx_id];
  assign load_ctx = ctx_i[stripe_i.info.ctx_id];
  assign last_col = (col_count_t'(bx_q) == ctx.bw_last);
  assign last_block = (bottom_q == info_q.two_rows);
  assign last_member = (member_q == ctx.last_member);
  assign stripe_end = last_col && last_block && last_member;
  assign push = active_q && search_push_ready;
  assign window = ctx.member_window[member_q];
  assign k = ctx.member_search[member_q];

  // The walker takes the next stripe as the current one issues its last search
  assign load = stripe_valid_i && (!active_q || (push && stripe_end));
  assign stripe_ready_o = load;
  assign load_row_base = (stripe_i.info.row0 == '0) ? '0 : next_row_base_q;

  // A stripe on four windows shares every ring with the stripe before it, which leaves
  // room ahead for RingSlots - span - 1 of its columns in each ring. The span + 1 columns
  // after those start filling only when the stripe before it ends, and the last of them
  // is first read by block column RingSlots - span - 1. We hold the next stripe request
  // to mvp until the walk reaches that column, because the request's source reads would
  // otherwise take half the read port from those fills.
  logic hold_stripe;
  col_count_t hold_last;

  assign hold_stripe = load_ctx.num_windows == 3'd4 && load_ctx.span <= 4'(RingSlots - 2);
  assign hold_last = col_count_t'(RingSlots - 2) - col_count_t'(load_ctx.span);

  always_ff @(posedge clk_i) begin
    if (load) hold_last_q <= hold_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      first_pending_q <= 1'b0;
      request_hold_q <= 1'b0;
    end else if (abort_i) begin
      active_q <= 1'b0;
      first_pending_q <= 1'b0;
      request_hold_q <= 1'b0;
    end else begin
      if (load) first_pending_q <= stripe_i.info.job_first;
      else if (push) first_pending_q <= 1'b0;
      if (load) active_q <= 1'b1;
      else if (push && stripe_end) active_q <= 1'b0;
      if (load) begin
        request_hold_q <= hold_stripe;
      end else if (push && last_member && last_block &&
                   (last_col || col_count_t'(bx_q) == hold_last_q)) begin
        request_hold_q <= 1'b0;
      end
    end
  end

  // Walk position and per-column counters
  always_ff @(posedge clk_i) begin
    if (load) begin
      info_q <= stripe_i.info;
      bx_q <= '0;
      bottom_q <= 1'b0;
      member_q <= '0;
      block_top_q <= load_row_base;
      block_bottom_q <= load_row_base + block_index_t'(load_ctx.bw);
      next_row_base_q <= load_row_base + (stripe_i.info.two_rows ?
          block_index_t'({load_ctx.bw, 1'b0}) : block_index_t'(load_ctx.bw));
      for (int w = 0; w < NumWindows; w++) begin
        ring_q[w] <= stripe_i.window[w].ring;
        center_q[w] <= stripe_i.window[w].center;
        row0_q[w] <= stripe_i.window[w].row0;
        seq_left_q[w] <= stripe_i.window[w].base;
        seq_right_q[w] <= stripe_i.window[w].base + seq_t'(load_ctx.span);
        release_next_q[w] <= stripe_i.window[w].base + 1'b1;
        release_end_q[w] <= stripe_i.window[w].base + seq_t'(load_ctx.span) + 1'b1;
        win_x0_q[w] <= pel_coord_t'({stripe_i.window[w].tile_col0, 4'b0000});
      end
    end else if (push) begin
      if (!last_member) begin
        member_q <= member_q + 1'b1;
      end else begin
        member_q <= '0;
        if (!last_block) begin
          bottom_q <= 1'b1;
        end else begin
          bottom_q <= 1'b0;
          bx_q <= bx_q + 1'b1;
          block_top_q <= block_top_q + 1'b1;
          block_bottom_q <= block_bottom_q + 1'b1;
          for (int w = 0; w < NumWindows; w++) begin
            seq_left_q[w] <= seq_left_q[w] + 1'b1;
            seq_right_q[w] <= seq_right_q[w] + 1'b1;
            release_next_q[w] <= release_next_q[w] + 1'b1;
            release_end_q[w] <= release_end_q[w] + 1'b1;
            win_x0_q[w] <= win_x0_q[w] + pel_coord_t'(BlockSize);
          end
        end
      end
    end
  end

  // Search fields
  always_comb begin
    search = '0;
    search.slot = ctx.slot;
    search.search = search_id_t'(k[1:0]);
    search.index = ref_index_t'(k[3:2]);
    search.member = member_q;
    search.pass = ctx.pass;
    search.pass_last = info_q.pass_last && stripe_end;
    search.bi_hold = ctx.bi_hold[member_q];
    search.record_addr = ctx.record_addr[member_q];
    search.bx = bx_q;
    search.by = info_q.row0 + block_coord_t'(bottom_q);
    search.window = ring_q[window];
    search.chained = ctx.chained;
    search.seq_left = seq_left_q[window];
    search.seq_right = seq_right_q[window];
    search.win_x0 = win_x0_q[window];
    search.win_y0 = row0_q[window];
    search.center = center_q[window];
    search.cur_new = ctx.cur_new[member_q];
    search.release_valid = last_block && ctx.release_last[member_q];
    search.release_seq = last_col ? release_end_q[window] : release_next_q[window];
    search.bi_pair = ctx.bi_pair[member_q];
    search.block_index = bottom_q ? block_bottom_q : block_top_q;
    // Watermarks move with the job's last pass only
    search.row_end = ctx.job_last && stripe_end;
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
  assign request_hold_o = request_hold_q;
  assign pass_issued_o = search_valid_o && search_ready_i && search_o.pass_last;
  assign job_issued_o = search_valid_o && search_ready_i && search_o.last;
  assign idle_o = !active_q && !search_pop_valid;

`ifndef SYNTHESIS
  logic previous_valid_q;
  block_coord_t previous_bx_q;
  block_coord_t previous_by_q;
  member_t previous_member_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      previous_bx_q <= '0;
      previous_by_q <= '0;
      previous_member_q <= '0;
    end else if (abort_i || (load && stripe_i.info.job_first)) begin
      previous_valid_q <= 1'b0;
    end else if (push) begin
      previous_valid_q <= 1'b1;
      previous_bx_q <= search.bx;
      previous_by_q <= search.by;
      previous_member_q <= search.member;
    end
  end

  // Each search follows the previous one in the block, column, stripe or pass, and the
  // members of a block go in member order
  walk_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && previous_valid_q |->
      (search.bx == previous_bx_q && search.by == previous_by_q &&
       search.member == previous_member_q + 1'b1) ||
      (search.bx == previous_bx_q && search.by == previous_by_q + 1'b1 && bottom_q) ||
      (search.bx == previous_bx_q + 1'b1 && !bottom_q &&
       previous_by_q == search.by + block_coord_t'(info_q.two_rows)) ||
      (search.bx == '0 && col_count_t'(previous_bx_q) == ctx.bw_last));

  search_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_valid_o && !search_ready_i && !abort_i |=> search_valid_o && $stable(
      search_o
  ));

  member_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> ctx.member_valid[member_q] && member_q <= ctx.last_member);

  // Members of a block go by picture, then index, then list
  member_in_walk_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && member_q != '0 |->
      walk_position(ctx.member_search[member_q-1'b1]) < walk_position(k));

  member_window_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> 3'(window) < ctx.num_windows);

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
      push && first_pending_q |-> bx_q == '0 && !bottom_q && member_q == '0 && info_q.job_first);

  job_first_after_job_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && active_q |-> stripe_i.info.job_first == info_q.job_last);
`endif

endmodule
