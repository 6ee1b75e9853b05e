// Window stage. Takes the centres of each stripe from mvp, forms the shared centre of paired
// searches, and sends one fill command per window to swm. The ring fill counters run exactly
// like swm's, so the count before a command is the sequence number of the stripe's first
// column. Each stripe starts on the ring after the previous stripe's last one, so the rings
// that a stripe leaves unused are the first its successor fills while it is searched. The
// stripe then goes to the walker with the window of every search.
module wme_sched_window (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the job
    input wme_sched_pkg::job_ctx_t [wme_sched_pkg::NumContexts-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                        info_valid_i,
    output logic                        info_ready_o,
    input  wme_sched_pkg::stripe_info_t info_i,

    input  logic                    stripe_center_valid_i,
    output logic                    stripe_center_ready_o,
    input  wme_pkg::stripe_center_t stripe_center_i,

    output logic                         window_valid_o,
    input  logic                         window_ready_i,
    output wme_sched_pkg::window_entry_t window_o,

    output wme_pkg::seq_t [wme_pkg::NumWindows-1:0] fill_count_o,

    output logic                       stripe_valid_o,
    input  logic                       stripe_ready_i,
    output wme_sched_pkg::stripe_ctx_t stripe_o,

    output logic idle_o
);

  import wme_pkg::*;
  import wme_sched_pkg::*;

  localparam int unsigned StripeDepth = 2;
  localparam int unsigned WindowDepth = 2;

  typedef enum logic [2:0] {
    WinIdle,
    WinPair,
    WinPlace,
    WinIssue,
    WinPush
  } win_state_e;

  win_state_e state_q;
  stripe_info_t info_q;
  mv_t [NumSearches-1:0] search_center_q;
  mv_t [NumSearches-1:0] center_q;
  pel_coord_t y_base_q;
  pel_coord_t [NumSearches-1:0] tile_col0_q;
  pel_coord_t [NumSearches-1:0] row0_q;
  seq_t [NumSearches-1:0] base_q;
  window_index_t window_q;
  seq_t [NumWindows-1:0] fill_count_q;
  window_id_t next_ring_q;
  window_id_t first_ring_q;
  stripe_number_t stripe_number_q;

  /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the job and plan
  job_ctx_t ctx;
  walk_plan_t plan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic accept;
  logic issue;
  logic push;
  logic stripe_push_ready;
  logic window_push_ready;
  logic stripe_pop_valid;
  logic window_pop_valid;
  window_id_t ring;
  window_entry_t entry;
  stripe_ctx_t stripe;

  assign ctx = ctx_i[info_q.ctx_id];
  assign plan = ctx.walk[info_q.walk];
  assign ring = ring_of(plan.chained, first_ring_q, window_q);

  // Space in the walker queue is held from here on, only this stage pushes
  assign accept = (state_q == WinIdle) && info_valid_i && stripe_center_valid_i && stripe_push_ready;
  assign info_ready_o = accept;
  assign stripe_center_ready_o = accept;
  assign issue = (state_q == WinIssue) && window_push_ready;
  // The walker gets the stripe only after swm has taken all of its commands
  assign push = (state_q == WinPush) && !window_pop_valid;

  // Centre of each window, shared by a pair of searches when the job pairs them
  mv_t [NumSearches-1:0] center;

  always_comb begin
    for (int k = 0; k < NumSearches; k++) begin
      mv_t first;
      mv_t second;
      logic signed [MvWidth:0] sum_x;
      logic signed [MvWidth:0] sum_y;
      first = search_center_q[plan.window_search[k]];
      second = search_center_q[plan.window_partner[k]];
      sum_x = (MvWidth + 1)'(first.x) + (MvWidth + 1)'(second.x);
      sum_y = (MvWidth + 1)'(first.y) + (MvWidth + 1)'(second.y);
      center[k] = first;
      if (plan.window_shared[k]) begin
        center[k].x = mv_comp_t'({sum_x >>> 5, 4'b0000});
        center[k].y = mv_comp_t'({sum_y >>> 3, 2'b00});
      end
    end
  end

  // Window placement
  pel_coord_t [NumSearches-1:0] tile_col0;
  pel_coord_t [NumSearches-1:0] row0;

  always_comb begin
    for (int k = 0; k < NumSearches; k++) begin
      tile_col0[k] = pel_coord_t'(center_q[k].x >>> 4) - pel_coord_t'(ctx.rx_tiles);
      row0[k] = y_base_q + pel_coord_t'(center_q[k].y);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WinIdle;
      window_q <= '0;
      fill_count_q <= '0;
      next_ring_q <= '0;
      first_ring_q <= '0;
      stripe_number_q <= '0;
    end else if (abort_i) begin
      state_q <= WinIdle;
      window_q <= '0;
      fill_count_q <= '0;
      next_ring_q <= '0;
      first_ring_q <= '0;
      stripe_number_q <= '0;
    end else begin
      unique case (state_q)
        WinIdle: if (accept) state_q <= WinPair;
        WinPair: begin
          state_q <= WinPlace;
          first_ring_q <= first_ring(plan.chained, next_ring_q);
          next_ring_q <= ring_after(
              plan.chained, first_ring(plan.chained, next_ring_q), plan.num_windows[1:0]
          );
        end
        WinPlace: begin
          state_q  <= WinIssue;
          window_q <= '0;
        end
        WinIssue: begin
          if (issue) begin
            fill_count_q[ring] <= fill_count_q[ring] + seq_t'(ctx.num_cols);
            if (3'(window_q) == plan.num_windows - 1'b1) begin
              state_q <= WinPush;
            end else begin
              window_q <= window_q + 1'b1;
            end
          end
        end
        WinPush: begin
          if (push) begin
            state_q <= WinIdle;
            stripe_number_q <= stripe_number_q + 1'b1;
          end
        end
        default: state_q <= WinIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      info_q <= info_i;
      search_center_q <= stripe_center_i.center;
      y_base_q <= pel_coord_t'({info_i.row0, 4'b0000}) - pel_coord_t'(ctx_i[info_i.ctx_id].range_y);
    end
    if (state_q == WinPair) center_q <= center;
    if (state_q == WinPlace) begin
      tile_col0_q <= tile_col0;
      row0_q <= row0;
    end
    if (issue) base_q[window_q] <= fill_count_q[ring];
  end

  // Fill command of window k
  always_comb begin
    entry = '0;
    entry.cmd.slot = ctx.slot;
    entry.cmd.window = ring;
    entry.cmd.chained = plan.chained;
    entry.cmd.ref_base = addr_t'(ctx.ref_addr[plan.window_search[window_q]]) << 6;
    entry.cmd.stride = ctx.stride;
    entry.cmd.width = ctx.width;
    entry.cmd.height = ctx.height;
    entry.cmd.tile_col0 = tile_col0_q[window_q];
    entry.cmd.num_cols = ctx.num_cols;
    entry.cmd.row0 = row0_q[window_q];
    entry.cmd.num_rows = info_q.two_rows ? ctx.rows_two : ctx.rows_one;
    entry.cmd.stripe = stripe_number_q;
    entry.cmd.depth10 = ctx.depth10;
    entry.stripe_first = (window_q == '0);
    entry.searches = info_q.two_rows ? {plan.row_searches[StripeSearchWidth-2:0], 1'b0} :
        plan.row_searches;
  end

  // Window of every search
  always_comb begin
    stripe = '0;
    stripe.info = info_q;
    for (int s = 0; s < NumSearches; s++) begin
      window_index_t k;
      k = plan.search_window[s];
      stripe.search[s].ring = ring_of(plan.chained, first_ring_q, k);
      stripe.search[s].base = base_q[k];
      stripe.search[s].tile_col0 = tile_col0_q[k];
      stripe.search[s].row0 = row0_q[k];
      stripe.search[s].center = center_q[k];
    end
  end

  wme_fifo #(
      .data_t(window_entry_t),
      .Depth (WindowDepth)
  ) u_window_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(issue),
      .push_ready_o(window_push_ready),
      .push_data_i(entry),
      .pop_valid_o(window_pop_valid),
      .pop_ready_i(window_ready_i),
      .pop_data_o(window_o),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wme_fifo #(
      .data_t(stripe_ctx_t),
      .Depth (StripeDepth)
  ) u_stripe_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(push),
      .push_ready_o(stripe_push_ready),
      .push_data_i(stripe),
      .pop_valid_o(stripe_pop_valid),
      .pop_ready_i(stripe_ready_i),
      .pop_data_o(stripe_o),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign window_valid_o = window_pop_valid;
  assign stripe_valid_o = stripe_pop_valid;
  assign fill_count_o = fill_count_q;
  assign idle_o = (state_q == WinIdle) && !window_pop_valid && !stripe_pop_valid;

`ifndef SYNTHESIS
  window_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_valid_o && !window_ready_i && !abort_i |=> window_valid_o && $stable(
      window_o
  ));

  center_matches_stripe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> stripe_center_i.search_mask == ctx_i[info_i.ctx_id].walk[info_i.walk].mask &&
                 stripe_center_i.slot == ctx_i[info_i.ctx_id].slot);

  no_center_without_stripe :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      stripe_center_valid_i |-> info_valid_i);

  walker_space_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> stripe_push_ready);

  windows_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == WinIssue |-> 3'(window_q) < plan.num_windows);

  // A chained pair starts on an even ring
  chained_on_even_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == WinIssue && plan.chained |-> !ring[0]);

  // The next stripe starts where this one ends
  rings_rotate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      state_q == WinPair |=> next_ring_q == ring_after(
      plan.chained, first_ring_q, plan.num_windows[1:0]
  ));
`endif

endmodule
