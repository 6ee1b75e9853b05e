// One-read one-write RAM wrapper with a registered read port.
// Arrays above 4,096 bits map to the ASAP7 register-file macros when
// WME_ASAP7_MACROS is defined; everything else is a behavioural array.
// ShallowMacro puts an array of at most 32 words in 32 x 46 register files
// rather than 128 x 64 ones.
// RegisterAddress makes a behavioural array register its read address and select
// the word after the edge, as the macros do, so that a late address ends at a
// register and the word select has the next cycle to itself. Its read data then
// follow a write to the held address until the next read.
// A read of the address written in the same cycle returns undefined data.
module wme_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter bit ShallowMacro = 1'b0,
    parameter bit RegisterAddress = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,

    input logic                 read_enable_i,
    input logic [AddrWidth-1:0] read_addr_i,
    output logic [Width-1:0]    read_data_o,

    input logic                 write_enable_i,
    input logic [AddrWidth-1:0] write_addr_i,
    input logic [Width-1:0]     write_data_i
);

`ifdef WME_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro && ShallowMacro && Depth <= 32) begin : gen_shallow_macro
    // Tiles of 32 words by 46 bits, side by side
    localparam int unsigned MacroDepth = 32;
    localparam int unsigned MacroWidth = 46;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);

    logic [Cols*MacroWidth-1:0] write_wide;
    logic [Cols*MacroWidth-1:0] read_wide;
    logic [MacroAddrWidth-1:0] read_addr;
    logic [MacroAddrWidth-1:0] write_addr;

    assign read_addr  = MacroAddrWidth'(read_addr_i);
    assign write_addr = MacroAddrWidth'(write_addr_i);
    assign write_wide = (Cols * MacroWidth)'(write_data_i);

    for (genvar col = 0; col < Cols; col++) begin : gen_col
      fakeregfile_32x46 u_macro (
          .rclk(clk_i),
          .wclk(clk_i),
          .ren_in(read_enable_i),
          .raddr_in(read_addr),
          .rdata_out(read_wide[col*MacroWidth+:MacroWidth]),
          .wen_in(write_enable_i),
          .waddr_in(write_addr),
          .wdata_in(write_wide[col*MacroWidth+:MacroWidth]),
          .wmask_in({MacroWidth{1'b1}})
      );
    end

    assign read_data_o = read_wide[Width-1:0];

    if (Cols * MacroWidth > Width) begin : gen_spare
      logic unused_spare;
      assign unused_spare = ^read_wide[Cols*MacroWidth-1:Width];
    end
  end else if (UseMacro) begin : gen_macro
    // Tiles of 128 words by 64 bits
    localparam int unsigned MacroDepth = 128;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowSelWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned WideAddrWidth = (AddrWidth > MacroAddrWidth) ? AddrWidth :
        MacroAddrWidth;

    logic [Cols*MacroWidth-1:0] write_wide;
    logic [Rows-1:0][Cols*MacroWidth-1:0] read_wide;
    logic [RowSelWidth-1:0] read_row_q;
    logic [WideAddrWidth-1:0] read_addr;
    logic [WideAddrWidth-1:0] write_addr;

    // A shallow array still takes a whole macro, so its address is zero-extended
    assign read_addr  = WideAddrWidth'(read_addr_i);
    assign write_addr = WideAddrWidth'(write_addr_i);
    assign write_wide = (Cols * MacroWidth)'(write_data_i);

    always_ff @(posedge clk_i) begin
      if (read_enable_i) read_row_q <= RowSelWidth'(read_addr >> MacroAddrWidth);
    end

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      for (genvar col = 0; col < Cols; col++) begin : gen_col
        fakeregfile_128x64 u_macro (
            .rclk(clk_i),
            .wclk(clk_i),
            .ren_in(read_enable_i && ((read_addr >> MacroAddrWidth) == row)),
            .raddr_in(read_addr[MacroAddrWidth-1:0]),
            .rdata_out(read_wide[row][col*MacroWidth+:MacroWidth]),
            .wen_in(write_enable_i && ((write_addr >> MacroAddrWidth) == row)),
            .waddr_in(write_addr[MacroAddrWidth-1:0]),
            .wdata_in(write_wide[col*MacroWidth+:MacroWidth]),
            .wmask_in({MacroWidth{1'b1}})
        );
      end
    end

    assign read_data_o = Width'(read_wide[read_row_q]);
  end else begin : gen_model
    logic [Width-1:0] storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (write_enable_i) storage_q[write_addr_i] <= write_data_i;
    end

    if (RegisterAddress) begin : gen_address_first
      logic [AddrWidth-1:0] read_addr_q;

      always_ff @(posedge clk_i) begin
        if (read_enable_i) read_addr_q <= read_addr_i;
      end

      assign read_data_o = storage_q[read_addr_q];
    end else begin : gen_data_first
      always_ff @(posedge clk_i) begin
        if (read_enable_i) read_data_o <= storage_q[read_addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  read_addr_in_range :
  assert property (@(posedge clk_i) read_enable_i |-> int'(read_addr_i) < int'(Depth));
  write_addr_in_range :
  assert property (@(posedge clk_i) write_enable_i |-> int'(write_addr_i) < int'(Depth));
`endif

endmodule
