// Single-port RAM wrapper with a registered read.
// Arrays above 4,096 bits map to the ASAP7 fakeram macros when
// WME_ASAP7_MACROS is defined; everything else is a behavioural array.
module wme_ram_1rw #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,

    input  logic                 enable_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [Width-1:0]     write_data_i,
    output logic [Width-1:0]     read_data_o
);

`ifdef WME_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
    // Tiles of 256 words by 32 bits
    localparam int unsigned MacroDepth = 256;
    localparam int unsigned MacroWidth = 32;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowSelWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned WideAddrWidth = (AddrWidth > MacroAddrWidth) ? AddrWidth :
        MacroAddrWidth;

    logic [Cols*MacroWidth-1:0] write_wide;
    logic [Rows-1:0][Cols*MacroWidth-1:0] read_wide;
    logic [RowSelWidth-1:0] read_row_q;
    logic [WideAddrWidth-1:0] addr;

    // A shallow array still takes a whole macro, so its address is zero-extended
    assign addr = WideAddrWidth'(addr_i);
    assign write_wide = (Cols * MacroWidth)'(write_data_i);

    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) read_row_q <= RowSelWidth'(addr >> MacroAddrWidth);
    end

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      for (genvar col = 0; col < Cols; col++) begin : gen_col
        fakeram7_256x32 u_macro (
            .clk(clk_i),
            .ce_in(enable_i && ((addr >> MacroAddrWidth) == row)),
            .we_in(write_i),
            .addr_in(addr[MacroAddrWidth-1:0]),
            .wd_in(write_wide[col*MacroWidth+:MacroWidth]),
            .rd_out(read_wide[row][col*MacroWidth+:MacroWidth])
        );
      end
    end

    assign read_data_o = Width'(read_wide[read_row_q]);
  end else begin : gen_model
    logic [Width-1:0] storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (enable_i && write_i) storage_q[addr_i] <= write_data_i;
    end

    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) read_data_o <= storage_q[addr_i];
    end
  end

`ifndef SYNTHESIS
  addr_in_range :
  assert property (@(posedge clk_i) enable_i |-> int'(addr_i) < int'(Depth));
`endif

endmodule
