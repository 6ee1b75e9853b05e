// Single-port RAM macro at its Liberty pins, for gate-level runs
module fakeram7_256x32 (
    input logic clk,

    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned Words = 256;

  logic [31:0] storage[Words];

  // The read data holds through writes and idle cycles. An x on a control or
  // on the address of an enabled cycle spoils the memory or the read data.
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      // idle
    end else if (ce_in !== 1'b1 || $isunknown(we_in) || $isunknown(addr_in)) begin
      if (we_in !== 1'b0) begin
        for (int word = 0; word < Words; word++) storage[word] <= 'x;
      end
      rd_out <= 'x;
    end else if (we_in) begin
      storage[addr_in] <= wd_in;
    end else begin
      rd_out <= storage[addr_in];
    end
  end

endmodule
