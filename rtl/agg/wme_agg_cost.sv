// Vector costs of the four lanes of a beat against two cost predictors, the block's
// quadrant's own and the left quadrant's. Lambda distributes over the table sum, so
// (lambda * (COST_TABLE[dx] + COST_TABLE[dy]) + 8) >> 4 equals the cost of the
// specification with one 12x9 multiply. Five stages: differences, table indices,
// table sum, product, rounding.
module wme_agg_cost (
    input logic clk_i,

    input wme_pkg::job_entry_t  [wme_pkg::JobSlots-1:0] job_table_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the cost table is used here
    input wme_pkg::engine_cfg_t                         engine_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Quarter-pel lane vectors and predictors
    input wme_pkg::slot_t                             slot_i,
    input wme_pkg::mv_comp_t [wme_agg_pkg::Lanes-1:0] x_i,
    input wme_pkg::mv_comp_t                          y_i,
    input wme_pkg::mv_t                               own_pred_i,
    input wme_pkg::mv_t                               left_pred_i,

    // Five cycles later
    output wme_agg_pkg::vector_cost_t [wme_agg_pkg::Lanes-1:0] own_cost_o,
    output wme_agg_pkg::vector_cost_t [wme_agg_pkg::Lanes-1:0] left_cost_o
);

  import wme_pkg::*;
  import wme_agg_pkg::*;

  localparam int unsigned IndexWidth = $clog2(CostTableEntries);
  localparam int unsigned DiffWidth = MvWidth + 1;
  localparam int unsigned Preds = 2;

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [EntrySumWidth-1:0] entry_sum_t;
  typedef logic [ProductWidth-1:0] product_t;

  // Magnitude of a difference, limited to the last table entry
  function automatic index_t saturate_index(diff_t diff);
    logic high_ones;
    logic high_zeros;
    high_ones  = &diff[DiffWidth-1:IndexWidth];
    high_zeros = ~|diff[DiffWidth-1:IndexWidth];
    if (diff[DiffWidth-1]) begin
      if (high_ones && |diff[IndexWidth-1:0]) return index_t'(-diff[IndexWidth-1:0]);
      return '1;
    end
    return high_zeros ? diff[IndexWidth-1:0] : '1;
  endfunction

  mv_t [Preds-1:0] pred;

  assign pred[0] = own_pred_i;
  assign pred[1] = left_pred_i;

  // Differences
  diff_t [Preds-1:0][Lanes-1:0] diff_x_q;
  diff_t [Preds-1:0] diff_y_q;
  logic [LambdaWidth-1:0] lambda_q;

  always_ff @(posedge clk_i) begin
    for (int set = 0; set < Preds; set++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        diff_x_q[set][lane] <= DiffWidth'(x_i[lane]) - DiffWidth'(pred[set].x);
      end
      diff_y_q[set] <= DiffWidth'(y_i) - DiffWidth'(pred[set].y);
    end
    lambda_q <= job_table_i[slot_i].job.lambda;
  end

  // Table indices
  index_t [Preds-1:0][Lanes-1:0] index_x_q;
  index_t [Preds-1:0] index_y_q;
  logic [LambdaWidth-1:0] index_lambda_q;

  always_ff @(posedge clk_i) begin
    for (int set = 0; set < Preds; set++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        index_x_q[set][lane] <= saturate_index(diff_x_q[set][lane]);
      end
      index_y_q[set] <= saturate_index(diff_y_q[set]);
    end
    index_lambda_q <= lambda_q;
  end

  // Table sum
  entry_sum_t [Preds-1:0][Lanes-1:0] sum_q;
  logic [LambdaWidth-1:0] sum_lambda_q;

  always_ff @(posedge clk_i) begin
    for (int set = 0; set < Preds; set++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        sum_q[set][lane] <= EntrySumWidth'(engine_cfg_i.cost_table[index_x_q[set][lane]]) +
            EntrySumWidth'(engine_cfg_i.cost_table[index_y_q[set]]);
      end
    end
    sum_lambda_q <= index_lambda_q;
  end

  // Product
  product_t [Preds-1:0][Lanes-1:0] product_q;

  always_ff @(posedge clk_i) begin
    for (int set = 0; set < Preds; set++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        product_q[set][lane] <= ProductWidth'(sum_lambda_q) * ProductWidth'(sum_q[set][lane]);
      end
    end
  end

  // Rounding
  vector_cost_t [Preds-1:0][Lanes-1:0] cost_q;

  always_ff @(posedge clk_i) begin
    for (int set = 0; set < Preds; set++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        cost_q[set][lane] <= VectorCostWidth'((product_q[set][lane] + ProductWidth'(8)) >> 4);
      end
    end
  end

  assign own_cost_o  = cost_q[0];
  assign left_cost_o = cost_q[1];

endmodule
