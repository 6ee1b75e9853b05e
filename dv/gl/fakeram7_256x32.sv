// Simulation model of the ASAP7 single-port RAM macro at its Liberty pins, for
// gate-level runs only. A cycle with ce_in high writes when we_in is high and
// reads otherwise. The read data holds through writes and idle cycles. Any x
// on ce_in, we_in or the address of an enabled cycle spoils the memory or the
// read data.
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
