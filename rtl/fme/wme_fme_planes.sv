// Integer and half-pel planes of one partition in one copy, sized by its shape. The
// outputs show the planes in a 16x16 frame; entries past the shape read as zero.
module wme_fme_planes
  import wme_pkg::*;
  import wme_fme_pkg::*;
#(
    parameter int unsigned Width  = BlockSize,
    parameter int unsigned Height = BlockSize
) (
    input logic clk_i,

    // Integer and horizontal rows, four at a time
    input logic                                      row_write_i,
    input logic                                      row_strip_i,
    input logic       [FetchRows-1:0]                row_enable_i,
    input row_index_t [FetchRows-1:0]                row_index_i,
    input pixel_t     [FetchRows-1:0][ StripInt-1:0] int_rows_i,
    input pixel_t     [FetchRows-1:0][StripHalf-1:0] hor_rows_i,

    // Vertical rows
    input logic                                     ver_write_i,
    input logic       [FetchRows-1:0]               ver_enable_i,
    input row_index_t [FetchRows-1:0]               ver_index_i,
    input pixel_t     [FetchRows-1:0][StripInt-1:0] ver_rows_i,

    // Diagonal rows
    input logic                                      dia_write_i,
    input logic                                      dia_strip_i,
    input logic       [FetchRows-1:0]                dia_enable_i,
    input row_index_t [FetchRows-1:0]                dia_index_i,
    input pixel_t     [FetchRows-1:0][StripHalf-1:0] dia_rows_i,

    output int_plane_t int_plane_o,
    output hor_plane_t hor_plane_o,
    output ver_plane_t ver_plane_o,
    output dia_plane_t dia_plane_o
);

  localparam int unsigned IntRows = Height + 2;
  localparam int unsigned IntCols = Width + 2;
  localparam int unsigned HalfRows = Height + 1;
  localparam int unsigned HalfCols = Width + 1;

  pixel_t [ IntRows-1:0][ IntCols-1:0] int_plane_q;
  pixel_t [ IntRows-1:0][HalfCols-1:0] hor_plane_q;
  pixel_t [HalfRows-1:0][ IntCols-1:0] ver_plane_q;
  pixel_t [HalfRows-1:0][HalfCols-1:0] dia_plane_q;

  // Row writes at the strip's column offset; rows past the shape are dropped
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < FetchRows; slot++) begin
      int row;
      int ver_row;
      int dia_row;
      row = int'(row_index_i[slot]);
      ver_row = int'(ver_index_i[slot]);
      dia_row = int'(dia_index_i[slot]);
      for (int col = 0; col < StripInt; col++) begin
        int int_col;
        int_col = col + (row_strip_i ? StripCols : 0);
        if (row_write_i && row_enable_i[slot] && row < IntRows && int_col < IntCols) begin
          int_plane_q[row][int_col] <= int_rows_i[slot][col];
        end
        if (ver_write_i && ver_enable_i[slot] && ver_row < HalfRows && int_col < IntCols) begin
          ver_plane_q[ver_row][int_col] <= ver_rows_i[slot][col];
        end
      end
      for (int col = 0; col < StripHalf; col++) begin
        int hor_col;
        int dia_col;
        hor_col = col + (row_strip_i ? StripCols : 0);
        dia_col = col + (dia_strip_i ? StripCols : 0);
        if (row_write_i && row_enable_i[slot] && row < IntRows && hor_col < HalfCols) begin
          hor_plane_q[row][hor_col] <= hor_rows_i[slot][col];
        end
        if (dia_write_i && dia_enable_i[slot] && dia_row < HalfRows && dia_col < HalfCols) begin
          dia_plane_q[dia_row][dia_col] <= dia_rows_i[slot][col];
        end
      end
    end
  end

  // 16x16 view
  always_comb begin
    int_plane_o = '0;
    hor_plane_o = '0;
    ver_plane_o = '0;
    dia_plane_o = '0;
    for (int row = 0; row < IntRows; row++) begin
      for (int col = 0; col < IntCols; col++) int_plane_o[row][col] = int_plane_q[row][col];
      for (int col = 0; col < HalfCols; col++) hor_plane_o[row][col] = hor_plane_q[row][col];
    end
    for (int row = 0; row < HalfRows; row++) begin
      for (int col = 0; col < IntCols; col++) ver_plane_o[row][col] = ver_plane_q[row][col];
      for (int col = 0; col < HalfCols; col++) dia_plane_o[row][col] = dia_plane_q[row][col];
    end
  end

`ifndef SYNTHESIS
  for (genvar slot = 0; slot < FetchRows; slot++) begin : gen_checks
    row_in_range :
    assert property (@(posedge clk_i) row_write_i && row_enable_i[slot] |->
        row_index_i[slot] >= 0 && row_index_i[slot] < row_index_t'(IntDim));
    ver_in_range :
    assert property (@(posedge clk_i) ver_write_i && ver_enable_i[slot] |->
        ver_index_i[slot] >= 0 && ver_index_i[slot] < row_index_t'(HalfDim));
    dia_in_range :
    assert property (@(posedge clk_i) dia_write_i && dia_enable_i[slot] |->
        dia_index_i[slot] >= 0 && dia_index_i[slot] < row_index_t'(HalfDim));
  end
  if (Width <= StripCols) begin : gen_one_strip
    one_strip :
    assert property (@(posedge clk_i)
        !((row_write_i && row_strip_i) || (dia_write_i && dia_strip_i)));
  end
`endif

endmodule
