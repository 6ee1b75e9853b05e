// 64-bit event counter built from two 32-bit halves
module wme_ctl_counter #(
    parameter int unsigned Step = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic event_i,

    output logic [63:0] value_o
);

  // The step is a power of two, so the low half wraps exactly when its bits above
  // the step are all ones. The high half then increments in parallel with the low
  // half, which keeps every adder at 32 bits and the value coherent in each cycle.
  localparam int unsigned StepBits = $clog2(Step);

  logic event_q;
  logic [31:0] low_q;
  logic [31:0] high_q;
  logic low_wraps;

  assign low_wraps = &low_q[31:StepBits];
  assign value_o   = {high_q, low_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= 1'b0;
      low_q   <= '0;
      high_q  <= '0;
    end else if (clear_i) begin
      // The event of the previous cycle is still added, so only the event of the
      // clearing cycle itself is lost
      event_q <= 1'b0;
      low_q   <= event_q ? 32'(Step) : '0;
      high_q  <= '0;
    end else begin
      event_q <= event_i;
      if (event_q) begin
        low_q <= low_q + 32'(Step);
        if (low_wraps) high_q <= high_q + 32'd1;
      end
    end
  end

`ifndef SYNTHESIS
  step_power_of_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (Step & (Step - 1)) == 0);
  low_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) low_q % Step == 0);
`endif

endmodule
