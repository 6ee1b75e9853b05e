// Stripe requests to mvp. Walks the stripes of a pass, works out how many rows each producer
// must have written for the stripe, and sends the request once the watermarks show them and the
// searches are at most two stripes behind. The lookahead counts stripes of every pass and job, so
// the first stripes of the next pass are requested while the previous pass's last stripe is
// searched. Every request also queues its stripe for the window stage, which pairs it with the
// centres that come back.
module wme_sched_stripe (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the job
    input wme_sched_pkg::pass_ctx_t [wme_sched_pkg::NumContexts-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [wme_sched_pkg::NumContexts-1:0]                     ctx_ready_i,
    input logic                                                     go_i,
    input wme_sched_pkg::ctx_id_t                                   go_ctx_id_i,
    input logic                                                     stripe_started_i,
    input logic                                                     walk_hold_i,

    input wme_pkg::job_entry_t   [wme_pkg::JobSlots-1:0] job_table_i,
    input wme_pkg::block_coord_t [wme_pkg::JobSlots-1:0] watermark_i,

    output logic                 stripe_req_valid_o,
    input  logic                 stripe_req_ready_i,
    output wme_pkg::stripe_req_t stripe_req_o,

    output logic                        info_valid_o,
    input  logic                        info_ready_i,
    output wme_sched_pkg::stripe_info_t info_o,

    output logic requests_done_o,
    output logic idle_o
);

  import wme_pkg::*;
  import wme_sched_pkg::*;

  localparam int unsigned Lookahead = 2;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned PosWidth = 12;
  localparam int unsigned ScaleShift = 20;
  localparam int unsigned ProductWidth = PosWidth + 16;

  // Row counts up to the source field height
  typedef logic [BlockCoordWidth:0] row_count_t;

  // A stripe needs its last co-located row and the one below
  localparam row_count_t RowsPastLast = 2;

  typedef enum logic [2:0] {
    ReqIdle,
    ReqRow,
    ReqMultiply,
    ReqNeed,
    ReqCheck,
    ReqWait
  } req_state_e;

  typedef logic [StripeCountWidth-1:0] stripe_count_t;

  req_state_e state_q;
  ctx_id_t ctx_id_q;
  block_coord_t row0_q;
  block_coord_t last_row_q;
  logic [PosWidth-1:0] position_q;
  block_coord_t spatial_row_q;
  row_count_t need_spatial_q;
  row_count_t need_temporal_q;
  logic producers_ready_q;
  stripe_count_t requested_q;
  stripe_count_t started_q;
  stripe_count_t ahead;

  logic two_rows;
  logic pass_last;
  logic job_last;
  logic send;
  logic req_push_ready;
  logic info_push_ready;
  logic req_pop_valid;
  logic req_hold;
  logic shown_q;
  logic [1:0] taken_q;
  logic info_pop_valid;
  // Stripe request as queued
  typedef struct packed {
    ctx_id_t ctx_id;
    block_coord_t row0;
    logic two_rows;
    logic first;
    logic last;
    logic four_windows;
  } req_entry_t;

  req_entry_t req;
  req_entry_t req_out;
  stripe_info_t info;
  /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the pass
  pass_ctx_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctx = ctx_i[ctx_id_q];
  assign two_rows = ctx.level_cplus && (row0_q != ctx.bh_last);
  assign pass_last = two_rows ? (row0_q == ctx.bh_before_last) : (row0_q == ctx.bh_last);
  assign job_last = pass_last && ctx.job_last;

  // Rows needed from the producers
  row_count_t spatial_row;
  row_count_t spatial_row_max;
  row_count_t temporal_need;

  always_comb begin
    spatial_row_max = row_count_t'(ctx.src_blocks_y) - 1'b1;
    spatial_row = row_count_t'(spatial_row_q);
    if (spatial_row > spatial_row_max) spatial_row = spatial_row_max;
    temporal_need = row_count_t'(last_row_q) + RowsPastLast;
    if (temporal_need > row_count_t'(ctx.bh)) temporal_need = row_count_t'(ctx.bh);
  end

  // Producer readiness
  logic producers_ready;

  always_comb begin
    producers_ready = 1'b1;
    for (int p = 0; p < NumProducers; p++) begin
      producer_t producer;
      logic live;
      row_count_t need;
      producer = ctx.producer[p];
      live = job_table_i[producer.slot].valid && !job_table_i[producer.slot].done &&
          job_table_i[producer.slot].ring_index == producer.index;
      need = producer.temporal ? need_temporal_q : need_spatial_q;
      if (producer.needed && producer.found && live &&
          row_count_t'(watermark_i[producer.slot]) < need) begin
        producers_ready = 1'b0;
      end
    end
  end

  // Stripes requested and not yet walked, across pass and job boundaries. The members'
  // sources arrive while the first stripe's needs are worked out. A context is marked ready
  // with its last source, at least a cycle after its last producer, so the registered
  // readiness has seen every producer by then.
  assign ahead = requested_q - started_q;
  assign send = (state_q == ReqWait) && ctx_ready_i[ctx_id_q] && producers_ready_q &&
      req_push_ready && info_push_ready && (ahead < stripe_count_t'(Lookahead));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ReqIdle;
      ctx_id_q <= '0;
      row0_q <= '0;
      requested_q <= '0;
      started_q <= '0;
      producers_ready_q <= 1'b0;
    end else if (abort_i) begin
      state_q <= ReqIdle;
      row0_q <= '0;
      requested_q <= '0;
      started_q <= '0;
      producers_ready_q <= 1'b0;
    end else begin
      producers_ready_q <= producers_ready;
      if (stripe_started_i) started_q <= started_q + 1'b1;
      unique case (state_q)
        ReqIdle: begin
          if (go_i) begin
            state_q  <= ReqRow;
            ctx_id_q <= go_ctx_id_i;
            row0_q   <= '0;
          end
        end
        ReqRow: state_q <= ReqMultiply;
        ReqMultiply: state_q <= ReqNeed;
        ReqNeed: state_q <= ReqCheck;
        // One cycle for the registered readiness to see the new needs
        ReqCheck: state_q <= ReqWait;
        ReqWait: begin
          if (send) begin
            requested_q <= requested_q + 1'b1;
            if (!pass_last) begin
              row0_q  <= row0_q + (two_rows ? 8'd2 : 8'd1);
              state_q <= ReqRow;
            end else begin
              state_q <= ReqIdle;
            end
          end
        end
        default: state_q <= ReqIdle;
      endcase
    end
  end

  // Need pipeline: last block row, co-located source row, rows needed
  always_ff @(posedge clk_i) begin
    if (state_q == ReqRow) begin
      last_row_q <= row0_q + block_coord_t'(two_rows);
      position_q <= {row0_q + block_coord_t'(two_rows), 4'b1000};
    end
    if (state_q == ReqMultiply) begin
      spatial_row_q <= block_coord_t'(
          (ProductWidth'(position_q) * ProductWidth'(ctx.pos_scale_y)) >> ScaleShift);
    end
    if (state_q == ReqNeed) begin
      need_spatial_q  <= (spatial_row + RowsPastLast > row_count_t'(ctx.src_blocks_y)) ?
          row_count_t'(ctx.src_blocks_y) : spatial_row + RowsPastLast;
      need_temporal_q <= temporal_need;
    end
  end

  // Request and its stripe. The queue holds the stripe only; the members come from the
  // context, which stays loaded until its pass has issued its last search.
  always_comb begin
    req = '0;
    req.ctx_id = ctx_id_q;
    req.row0 = row0_q;
    req.two_rows = two_rows;
    req.first = (row0_q == '0);
    req.last = pass_last;
    req.four_windows = (ctx.num_windows == 3'd4);

    info = '0;
    info.ctx_id = ctx_id_q;
    info.job_first = (row0_q == '0) && ctx.job_first;
    info.row0 = row0_q;
    info.two_rows = two_rows;
    info.pass_last = pass_last;
    info.job_last = job_last;
  end

  wme_fifo #(
      .data_t(req_entry_t),
      .Depth (2)
  ) u_req_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(send),
      .push_ready_o(req_push_ready),
      .push_data_i(req),
      .pop_valid_o(req_pop_valid),
      .pop_ready_i(stripe_req_ready_i && !req_hold),
      .pop_data_o(req_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wme_fifo #(
      .data_t(stripe_info_t),
      .Depth (InfoDepth)
  ) u_info_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(send),
      .push_ready_o(info_push_ready),
      .push_data_i(info),
      .pop_valid_o(info_pop_valid),
      .pop_ready_i(info_ready_i),
      .pop_data_o(info_o),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    stripe_req_o = '0;
    stripe_req_o.slot = ctx_i[req_out.ctx_id].slot;
    stripe_req_o.picture = ctx_i[req_out.ctx_id].picture;
    stripe_req_o.member_valid = ctx_i[req_out.ctx_id].member_valid;
    stripe_req_o.member_search = ctx_i[req_out.ctx_id].member_search;
    stripe_req_o.member_source = ctx_i[req_out.ctx_id].source;
    stripe_req_o.row0 = req_out.row0;
    stripe_req_o.two_rows = req_out.two_rows;
    stripe_req_o.first = req_out.first;
    stripe_req_o.last = req_out.last;
  end

  // Requests taken by mvp ahead of the walker: 0 while the walker is on the stripe
  // before the head request, 1 or 2 while it is further behind. A request of a pass on
  // four windows waits for the walker to reach the stripe before it, and a request
  // behind a walked stripe on four windows waits for the walker's hold. Once shown, a
  // request stays valid.
  assign req_hold = !shown_q && ((taken_q != '0) ? req_out.four_windows : walk_hold_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      shown_q <= 1'b0;
    end else if (abort_i) begin
      taken_q <= '0;
      shown_q <= 1'b0;
    end else begin
      taken_q <= taken_q + 2'(stripe_req_valid_o && stripe_req_ready_i) - 2'(stripe_started_i);
      shown_q <= stripe_req_valid_o && !stripe_req_ready_i;
    end
  end

  assign stripe_req_valid_o = req_pop_valid && !req_hold;
  assign info_valid_o = info_pop_valid;
  assign requests_done_o = (state_q == ReqIdle) && !req_pop_valid;
  assign idle_o = (state_q == ReqIdle) && !req_pop_valid && !info_pop_valid;

`ifndef SYNTHESIS
  stripe_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stripe_req_valid_o && !stripe_req_ready_i && !abort_i |=>
      stripe_req_valid_o && $stable(
      stripe_req_o
  ));

  go_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_i |-> state_q == ReqIdle);

  lookahead_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead <= stripe_count_t'(Lookahead));

  taken_within_lookahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q <= 2'(Lookahead));

  stripe_start_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      stripe_started_i |-> taken_q != '0);

  started_not_past_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      stripe_started_i |-> ahead != '0);
`endif

endmodule
