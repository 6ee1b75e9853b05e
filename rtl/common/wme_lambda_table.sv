// Per-job table of lambda times the vector-cost entry. A load walks the 64
// entries through one registered multiplier, so the table is ready 66 cycles
// after load_i; ready_o stays low in between.
module wme_lambda_table (
    input logic clk_i,
    input logic rst_ni,

    input logic                                     load_i,
    input logic [wme_pkg::LambdaWidth-1:0]          lambda_i,
    input logic [wme_pkg::CostTableEntries-1:0][wme_pkg::TableWidth-1:0] cost_table_i,

    output logic                  ready_o,
    output wme_pkg::lambda_table_t table_o
);

  import wme_pkg::*;

  localparam int unsigned IndexWidth = $clog2(CostTableEntries);

  logic busy_q;
  logic [IndexWidth-1:0] index_q;
  logic [LambdaWidth-1:0] lambda_q;
  logic product_valid_q;
  logic [IndexWidth-1:0] product_index_q;
  lambda_cost_t product_q;

  // Entry walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      index_q <= '0;
      lambda_q <= '0;
    end else if (load_i) begin
      busy_q <= 1'b1;
      index_q <= '0;
      lambda_q <= lambda_i;
    end else if (busy_q) begin
      index_q <= index_q + 1'b1;
      if (index_q == IndexWidth'(CostTableEntries - 1)) busy_q <= 1'b0;
    end
  end

  // Multiplier stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_index_q <= '0;
      product_q <= '0;
    end else begin
      product_valid_q <= busy_q && !load_i;
      product_index_q <= index_q;
      product_q <= LambdaCostWidth'(lambda_q) * LambdaCostWidth'(cost_table_i[index_q]);
    end
  end

  // Table and ready flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_o <= '0;
      ready_o <= 1'b0;
    end else begin
      if (product_valid_q) table_o[product_index_q] <= product_q;
      if (load_i) ready_o <= 1'b0;
      else if (product_valid_q && product_index_q == IndexWidth'(CostTableEntries - 1))
        ready_o <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  ready_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |-> !busy_q);
`endif

endmodule
