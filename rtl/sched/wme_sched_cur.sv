// Current block commands. Walks the blocks of a pass in search order, one command per block
// and picture of the pass, as fast as cur takes them, so cur fetches well ahead of the searches.
module wme_sched_cur (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    /* verilator lint_off UNUSEDSIGNAL */  // each stage uses part of the pass
    input wme_sched_pkg::pass_ctx_t ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    go_i,

    output logic              cur_cmd_valid_o,
    input  logic              cur_cmd_ready_i,
    output wme_pkg::cur_cmd_t cur_cmd_o,

    output logic done_o
);

  import wme_pkg::*;
  import wme_sched_pkg::*;

  localparam int unsigned CurDepth = 2;

  logic active_q;
  block_coord_t row0_q;
  block_coord_t bx_q;
  logic bottom_q;
  logic picture_q;

  logic push;
  logic push_ready;
  logic pop_valid;
  logic two_rows;
  logic last_picture;
  logic last_block;
  logic last_col;
  logic pass_last;
  cur_cmd_t cmd;

  assign push = active_q && push_ready;
  assign two_rows = ctx_i.level_cplus && (row0_q != ctx_i.bh_last);
  assign last_picture = picture_q || !ctx_i.has_picture_b;
  assign last_block = (bottom_q == two_rows);
  assign last_col = (col_count_t'(bx_q) == ctx_i.bw_last);
  assign pass_last = two_rows ? (row0_q == ctx_i.bh_before_last) : (row0_q == ctx_i.bh_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      row0_q <= '0;
      bx_q <= '0;
      bottom_q <= 1'b0;
      picture_q <= 1'b0;
    end else if (abort_i) begin
      active_q <= 1'b0;
      row0_q <= '0;
      bx_q <= '0;
      bottom_q <= 1'b0;
      picture_q <= 1'b0;
    end else if (go_i) begin
      active_q <= 1'b1;
      row0_q <= '0;
      bx_q <= '0;
      bottom_q <= 1'b0;
      picture_q <= !ctx_i.has_picture_a;
    end else if (push) begin
      if (!last_picture) begin
        picture_q <= 1'b1;
      end else begin
        picture_q <= !ctx_i.has_picture_a;
        if (!last_block) begin
          bottom_q <= 1'b1;
        end else begin
          bottom_q <= 1'b0;
          if (!last_col) begin
            bx_q <= bx_q + 1'b1;
          end else begin
            bx_q <= '0;
            if (!pass_last) begin
              row0_q <= row0_q + (two_rows ? 8'd2 : 8'd1);
            end else begin
              active_q <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    cmd = '0;
    cmd.slot = ctx_i.slot;
    cmd.picture = picture_q;
    cmd.bx = bx_q;
    cmd.by = row0_q + block_coord_t'(bottom_q);
    cmd.depth10 = ctx_i.depth10;
  end

  wme_fifo #(
      .data_t(cur_cmd_t),
      .Depth (CurDepth)
  ) u_cur_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i(cmd),
      .pop_valid_o(pop_valid),
      .pop_ready_i(cur_cmd_ready_i),
      .pop_data_o(cur_cmd_o),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cur_cmd_valid_o = pop_valid;
  assign done_o = !active_q && !pop_valid;

`ifndef SYNTHESIS
  cur_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_cmd_valid_o && !cur_cmd_ready_i && !abort_i |=> cur_cmd_valid_o && $stable(
      cur_cmd_o
  ));

  go_only_when_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_i |-> !active_q);

  picture_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> (picture_q ? ctx_i.has_picture_b : ctx_i.has_picture_a));
`endif

endmodule
