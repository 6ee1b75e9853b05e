// Centre arithmetic of the stripe engine. Sums the primary predictors of one member over the
// stripe's blocks, multiplies the sums by the reciprocal of the block count one multiplier bit a
// cycle (most significant first), rounds to the centre grid and clamps into the stripe's bounds.
// The stripe engine sequences the steps, and every step takes the previous step's registers.
module wme_mvp_center (
    input logic clk_i,
    input logic rst_ni,

    // Sums
    input logic         clear_i,
    input logic         add_i,
    input wme_pkg::mv_t vector_i,

    // Multiply by the reciprocal
    input logic                               load_i,
    input logic [wme_mvp_pkg::RecipWidth-1:0] multiplier_i,
    input logic                               step_i,

    // Round and clamp into the centre of one member
    input logic                round_i,
    input logic                clamp_i,
    input wme_pkg::member_t    member_i,
    input wme_pkg::mv_comp_t   bound_x_low_i,
    input wme_pkg::mv_comp_t   bound_x_high_i,
    input wme_pkg::mv_comp_t   bound_y_low_i,
    input wme_pkg::mv_comp_t   bound_y_high_i,

    input  logic                                    reset_centers_i,
    output wme_pkg::mv_t [wme_pkg::PassSearches-1:0] centers_o
);

  import wme_pkg::*;
  import wme_mvp_pkg::*;

  logic signed [SumWidth-1:0] sum_x_q;
  logic signed [SumWidth-1:0] sum_y_q;
  logic signed [ProductWidth-1:0] product_x_q;
  logic signed [ProductWidth-1:0] product_y_q;
  logic [RecipWidth-1:0] multiplier_q;
  logic signed [CenterWidth-1:0] center_x_q;
  logic signed [CenterWidth-1:0] center_y_q;
  mv_t [PassSearches-1:0] centers_q;

  // Sums of the stripe's primary predictors
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      sum_x_q <= '0;
      sum_y_q <= '0;
    end else if (add_i) begin
      sum_x_q <= sum_x_q + SumWidth'(vector_i.x);
      sum_y_q <= sum_y_q + SumWidth'(vector_i.y);
    end
  end

  // Serial multiply of the sums by R, most significant bit first
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      product_x_q  <= '0;
      product_y_q  <= '0;
      multiplier_q <= multiplier_i;
    end else if (step_i) begin
      product_x_q <= (product_x_q <<< 1) +
          (multiplier_q[RecipWidth-1] ? ProductWidth'(sum_x_q) : '0);
      product_y_q <= (product_y_q <<< 1) +
          (multiplier_q[RecipWidth-1] ? ProductWidth'(sum_y_q) : '0);
      multiplier_q <= multiplier_q << 1;
    end
  end

  // Rounding and clamp
  always_ff @(posedge clk_i) begin
    if (round_i) begin
      center_x_q <= round_center_x(product_x_q);
      center_y_q <= round_center_y(product_y_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centers_q <= '0;
    end else if (reset_centers_i) begin
      centers_q <= '0;
    end else if (clamp_i) begin
      centers_q[member_i].x <= clamp_center(center_x_q, bound_x_low_i, bound_x_high_i);
      centers_q[member_i].y <= clamp_center(center_y_q, bound_y_low_i, bound_y_high_i);
    end
  end

  assign centers_o = centers_q;

`ifndef SYNTHESIS
  // The steps follow one another, and the sums hold still while they are multiplied
  steps_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {clear_i, load_i || step_i, round_i, clamp_i}
  ));

  sums_stable_in_multiply :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i |-> !add_i && !clear_i);
`endif

endmodule
