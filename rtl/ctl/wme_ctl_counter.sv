// 64-bit event counter built from two 32-bit halves. An event reaches the counter
// EventDelay cycles after the cycle it counts in (a beat at the AXI port), and one
// more register stage follows inside. A clear zeroes the count and drops every event
// still on its way, so afterwards the counter holds exactly the events of the cycles
// after the clear.
module wme_ctl_counter #(
    parameter int unsigned Step       = 1,
    parameter int unsigned EventDelay = 0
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
  logic drop;

  assign low_wraps = &low_q[31:StepBits];
  assign value_o   = {high_q, low_q};

  // Events of the clear's cycle and earlier still in flight
  if (EventDelay == 0) begin : gen_no_delay
    assign drop = clear_i;
  end else begin : gen_delay
    logic [EventDelay-1:0] clear_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clear_q <= '0;
      end else begin
        clear_q <= EventDelay'({clear_q, clear_i});
      end
    end

    assign drop = clear_i || clear_q != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= 1'b0;
      low_q   <= '0;
      high_q  <= '0;
    end else begin
      event_q <= event_i && !drop;
      if (clear_i) begin
        low_q  <= '0;
        high_q <= '0;
      end else if (event_q) begin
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
  cleared_counter_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> value_o == '0);
`endif

endmodule
