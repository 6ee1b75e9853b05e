// Register-file macro of 32 words at its Liberty pins, for gate-level runs
module fakeregfile_32x46 (
    input logic rclk,
    input logic wclk,

    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,

    input logic        wen_in,
    input logic [ 4:0] waddr_in,
    input logic [45:0] wdata_in,
    input logic [45:0] wmask_in
);

  localparam int unsigned Words = 32;
  localparam int unsigned Bits = 46;

  logic [Bits-1:0] storage[Words];

  // Write port. An x on the enable or on an enabled address spoils every word.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      for (int bit_index = 0; bit_index < Bits; bit_index++) begin
        if (wmask_in[bit_index] !== 1'b0) begin
          storage[waddr_in][bit_index] <= (wmask_in[bit_index] === 1'b1) ?
              wdata_in[bit_index] : 1'bx;
        end
      end
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < Words; word++) storage[word] <= 'x;
    end
  end

  // Read port. The data holds until the next read. A read of the word written
  // at the same edge gives x, since the wrapper leaves it undefined.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      if (wen_in !== 1'b0 && (waddr_in === raddr_in || $isunknown(waddr_in))) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= storage[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
