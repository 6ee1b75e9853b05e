// Window stage. Takes the member centres of each stripe from mvp, forms the centre of every
// window as the floored mean of its members' centres, and sends one fill command per window to
// swm. Means over 3, 5, 6 or 7 members take one more cycle per window through a reciprocal
// divider; the others are shifts. The ring fill counters run exactly like swm's, so the count
// before a command is the sequence number of the stripe's first column. Each stripe starts on
// the ring after the previous stripe's last one, so the rings that a stripe leaves unused are
// the first its successor fills while it is searched. The stripe then goes to the walker with
// its windows.
module wme_sched_window (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the pass
    input wme_sched_pkg::pass_ctx_t [wme_sched_pkg::NumContexts-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                        info_valid_i,
    output logic                        info_ready_o,
    input  wme_sched_pkg::stripe_info_t info_i,

    input  logic                    stripe_center_valid_i,
    output logic                    stripe_center_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the echo of the members is checked only
    input  wme_pkg::stripe_center_t stripe_center_i,
    /* verilator lint_on UNUSEDSIGNAL */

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
    WinSum,
    WinDivide,
    WinPlace,
    WinIssue,
    WinPush
  } win_state_e;

  win_state_e state_q;
  stripe_info_t info_q;
  mv_t [PassSearches-1:0] member_center_q;
  center_sum_t [NumWindows-1:0] sum_x_q;
  center_sum_t [NumWindows-1:0] sum_y_q;
  logic [NumWindows-1:0] divide_q;
  mv_t [NumWindows-1:0] center_q;
  pel_coord_t y_base_q;
  pel_coord_t [NumWindows-1:0] tile_col0_q;
  pel_coord_t [NumWindows-1:0] row0_q;
  seq_t [NumWindows-1:0] base_q;
  window_index_t window_q;
  seq_t [NumWindows-1:0] fill_count_q;
  window_id_t next_ring_q;
  window_id_t first_ring_q;
  stripe_number_t stripe_number_q;

  /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the pass
  pass_ctx_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic accept;
  logic issue;
  logic push;
  logic last_window;
  logic stripe_push_ready;
  logic window_push_ready;
  logic stripe_pop_valid;
  logic window_pop_valid;
  window_id_t ring;
  window_entry_t entry;
  stripe_ctx_t stripe;

  assign ctx = ctx_i[info_q.ctx_id];
  assign ring = ring_of(ctx.chained, first_ring_q, window_q);
  assign last_window = (3'(window_q) == ctx.num_windows - 1'b1);

  // Space in the walker queue is held from here on, only this stage pushes
  assign accept = (state_q == WinIdle) && info_valid_i && stripe_center_valid_i && stripe_push_ready;
  assign info_ready_o = accept;
  assign stripe_center_ready_o = accept;
  assign issue = (state_q == WinIssue) && window_push_ready;
  // The walker gets the stripe only after swm has taken all of its commands
  assign push = (state_q == WinPush) && !window_pop_valid;

  // Member sums of each window, and the centres that need no division
  center_sum_t [NumWindows-1:0] sum_x;
  center_sum_t [NumWindows-1:0] sum_y;
  mv_t [NumWindows-1:0] shift_center;
  logic [NumWindows-1:0] divide;

  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      sum_x[w] = '0;
      sum_y[w] = '0;
      for (int m = 0; m < PassSearches; m++) begin
        if (ctx.window_members[w][m]) begin
          sum_x[w] = sum_x[w] + center_sum_t'(member_center_q[m].x);
          sum_y[w] = sum_y[w] + center_sum_t'(member_center_q[m].y);
        end
      end
      divide[w] = 1'b0;
      unique case (ctx.window_count[w])
        member_count_t'(2): begin
          shift_center[w].x = mv_comp_t'({sum_x[w] >>> 5, 4'b0000});
          shift_center[w].y = mv_comp_t'({sum_y[w] >>> 3, 2'b00});
        end
        member_count_t'(4): begin
          shift_center[w].x = mv_comp_t'({sum_x[w] >>> 6, 4'b0000});
          shift_center[w].y = mv_comp_t'({sum_y[w] >>> 4, 2'b00});
        end
        member_count_t'(8): begin
          shift_center[w].x = mv_comp_t'({sum_x[w] >>> 7, 4'b0000});
          shift_center[w].y = mv_comp_t'({sum_y[w] >>> 5, 2'b00});
        end
        member_count_t'(1), member_count_t'(0): begin
          shift_center[w].x = mv_comp_t'(sum_x[w]);
          shift_center[w].y = mv_comp_t'(sum_y[w]);
        end
        default: begin
          shift_center[w] = '0;
          divide[w] = 1'b1;
        end
      endcase
    end
  end

  // Centre of window window_q over 3, 5, 6 or 7 members: n = 2^a * d with d odd
  mv_t divide_center;

  always_comb begin
    center_sum_t sum_x_window;
    center_sum_t sum_y_window;
    logic signed [17:0] value_x;
    logic signed [17:0] value_y;
    logic [2:0] divisor;
    logic half;
    sum_x_window = sum_x_q[window_q];
    sum_y_window = sum_y_q[window_q];
    half = (ctx.window_count[window_q] == member_count_t'(6));
    divisor = half ? 3'd3 : 3'(ctx.window_count[window_q]);
    value_x = 18'(sum_x_window >>> (half ? 5 : 4));
    value_y = 18'(sum_y_window >>> (half ? 3 : 2));
    divide_center.x = mv_comp_t'({floor_divide(value_x, divisor), 4'b0000});
    divide_center.y = mv_comp_t'({floor_divide(value_y, divisor), 2'b00});
  end

  // Window placement
  pel_coord_t [NumWindows-1:0] tile_col0;
  pel_coord_t [NumWindows-1:0] row0;

  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      tile_col0[w] = pel_coord_t'(center_q[w].x >>> 4) - pel_coord_t'(ctx.rx_tiles);
      row0[w] = y_base_q + pel_coord_t'(center_q[w].y);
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
        WinIdle: if (accept) state_q <= WinSum;
        WinSum: begin
          state_q <= (divide != '0) ? WinDivide : WinPlace;
          window_q <= '0;
          first_ring_q <= first_ring(ctx.chained, next_ring_q);
          next_ring_q <= ring_after(
              ctx.chained, first_ring(ctx.chained, next_ring_q), ctx.num_windows[1:0]
          );
        end
        WinDivide: begin
          if (last_window) begin
            state_q <= WinPlace;
          end else begin
            window_q <= window_q + 1'b1;
          end
        end
        WinPlace: begin
          state_q  <= WinIssue;
          window_q <= '0;
        end
        WinIssue: begin
          if (issue) begin
            fill_count_q[ring] <= fill_count_q[ring] + seq_t'(ctx.num_cols);
            if (last_window) begin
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
      member_center_q <= stripe_center_i.member_center;
      y_base_q <= pel_coord_t'({info_i.row0, 4'b0000}) - pel_coord_t'(ctx_i[info_i.ctx_id].range_y);
    end
    if (state_q == WinSum) begin
      sum_x_q <= sum_x;
      sum_y_q <= sum_y;
      divide_q <= divide;
      center_q <= shift_center;
    end
    if (state_q == WinDivide && divide_q[window_q]) center_q[window_q] <= divide_center;
    if (state_q == WinPlace) begin
      tile_col0_q <= tile_col0;
      row0_q <= row0;
    end
    if (issue) base_q[window_q] <= fill_count_q[ring];
  end

  // Fill command of window window_q
  always_comb begin
    entry = '0;
    entry.cmd.slot = ctx.slot;
    entry.cmd.window = ring;
    entry.cmd.chained = ctx.chained;
    entry.cmd.ref_base = addr_t'(ctx.window_ref[window_q]) << 6;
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
    entry.searches = info_q.two_rows ? {ctx.row_searches[StripeSearchWidth-2:0], 1'b0} :
        ctx.row_searches;
  end

  // Windows of the stripe
  always_comb begin
    stripe = '0;
    stripe.info = info_q;
    for (int w = 0; w < NumWindows; w++) begin
      if (3'(w) < ctx.num_windows) begin
        stripe.window[w].ring = ring_of(ctx.chained, first_ring_q, window_index_t'(w));
        stripe.window[w].base = base_q[w];
        stripe.window[w].tile_col0 = tile_col0_q[w];
        stripe.window[w].row0 = row0_q[w];
        stripe.window[w].center = center_q[w];
      end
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
      accept |-> stripe_center_i.member_valid == ctx_i[info_i.ctx_id].member_valid &&
                 stripe_center_i.slot == ctx_i[info_i.ctx_id].slot);

  no_center_without_stripe :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      stripe_center_valid_i |-> info_valid_i);

  walker_space_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> stripe_push_ready);

  windows_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == WinIssue || state_q == WinDivide |-> 3'(window_q) < ctx.num_windows);

  // A chained pair starts on an even ring
  chained_on_even_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == WinIssue && ctx.chained |-> !ring[0]);

  // The next stripe starts where this one ends
  rings_rotate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      state_q == WinSum |=> next_ring_q == ring_after(
      ctx.chained, first_ring_q, ctx.num_windows[1:0]
  ));

  // A shared centre lies between its members' centres, so it never leaves their clamp
  // interval, whose ends are multiples of 16 and 4
  function automatic logic center_between(mv_t center, logic [PassSearches-1:0] members,
                                          mv_t [PassSearches-1:0] centers);
    logic [3:0] seen;
    seen = '0;
    for (int m = 0; m < PassSearches; m++) begin
      if (members[m]) begin
        if (center.x >= (centers[m].x & ~16'sd15)) seen[0] = 1'b1;
        if (center.x <= centers[m].x) seen[1] = 1'b1;
        if (center.y >= (centers[m].y & ~16'sd3)) seen[2] = 1'b1;
        if (center.y <= centers[m].y) seen[3] = 1'b1;
      end
    end
    return &seen;
  endfunction

  for (genvar w = 0; w < NumWindows; w++) begin : gen_center_checks
    center_within_members :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q == WinPlace && 3'(w) < ctx.num_windows |->
        center_between(center_q[w], ctx.window_members[w], member_center_q));
  end
`endif

endmodule
