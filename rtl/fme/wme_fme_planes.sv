// Integer and half-pel planes of one partition in one buffer
module wme_fme_planes
  import wme_pkg::*;
  import wme_fme_pkg::*;
(
    input logic clk_i,

    // Integer and horizontal rows, four at a time
    input logic                                    row_write_i,
    input logic       [FetchRows-1:0]              row_enable_i,
    input row_index_t [FetchRows-1:0]              row_index_i,
    input pixel_t     [FetchRows-1:0][ IntDim-1:0] int_rows_i,
    input pixel_t     [FetchRows-1:0][HalfDim-1:0] hor_rows_i,

    // Vertical rows
    input logic                                   ver_write_i,
    input logic       [FetchRows-1:0]             ver_enable_i,
    input row_index_t [FetchRows-1:0]             ver_index_i,
    input pixel_t     [FetchRows-1:0][IntDim-1:0] ver_rows_i,

    // Diagonal rows
    input logic                                    dia_write_i,
    input logic       [FetchRows-1:0]              dia_enable_i,
    input row_index_t [FetchRows-1:0]              dia_index_i,
    input pixel_t     [FetchRows-1:0][HalfDim-1:0] dia_rows_i,

    output int_plane_t int_plane_o,
    output hor_plane_t hor_plane_o,
    output ver_plane_t ver_plane_o,
    output dia_plane_t dia_plane_o
);

  int_plane_t int_plane_q;
  hor_plane_t hor_plane_q;
  ver_plane_t ver_plane_q;
  dia_plane_t dia_plane_q;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < FetchRows; slot++) begin
      if (row_write_i && row_enable_i[slot]) begin
        int_plane_q[row_index_i[slot]] <= int_rows_i[slot];
        hor_plane_q[row_index_i[slot]] <= hor_rows_i[slot];
      end
      if (ver_write_i && ver_enable_i[slot]) ver_plane_q[ver_index_i[slot]] <= ver_rows_i[slot];
      if (dia_write_i && dia_enable_i[slot]) dia_plane_q[dia_index_i[slot]] <= dia_rows_i[slot];
    end
  end

  assign int_plane_o = int_plane_q;
  assign hor_plane_o = hor_plane_q;
  assign ver_plane_o = ver_plane_q;
  assign dia_plane_o = dia_plane_q;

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
`endif

endmodule
