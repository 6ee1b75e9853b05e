// Planes and lane samples of levels 2 and 3 (8x16 and 8x8), a layout piece of its own
module wme_fme_views_levels23
  import wme_pkg::*;
  import wme_fme_pkg::*;
(
    input  logic clk_i,
    input  logic row_write_i,
    input  logic row_buffer_i,
    input  part_t row_part_i,
    input  logic row_strip_i,
    input  logic [FetchRows-1:0] row_enable_i,
    input  row_index_t [FetchRows-1:0] row_index_i,
    input  pixel_t [FetchRows-1:0][StripInt-1:0] int_rows_i,
    input  pixel_t [FetchRows-1:0][StripHalf-1:0] hor_rows_i,
    input  logic [FetchRows-1:0] ver_enable_i,
    input  row_index_t [FetchRows-1:0] ver_index_i,
    input  pixel_t [FetchRows-1:0][StripInt-1:0] ver_rows_i,
    input  logic dia_write_i,
    input  logic dia_buffer_i,
    input  part_t dia_part_i,
    input  logic dia_strip_i,
    input  logic [FetchRows-1:0] dia_enable_i,
    input  row_index_t [FetchRows-1:0] dia_index_i,
    input  pixel_t [FetchRows-1:0][StripHalf-1:0] dia_rows_i,
    input  logic lane_valid_i,
    input  view_sel_t [Quadrants-1:0][QuadViews-1:0] lane_view_i,
    output block_t first_o,
    output block_t second_o
);

  wme_fme_views #(
      .FirstLevel(2'd2),
      .LastLevel (2'd3)
  ) u_views (
      .clk_i        (clk_i),
      .row_write_i  (row_write_i),
      .row_buffer_i (row_buffer_i),
      .row_part_i   (row_part_i),
      .row_strip_i  (row_strip_i),
      .row_enable_i (row_enable_i),
      .row_index_i  (row_index_i),
      .int_rows_i   (int_rows_i),
      .hor_rows_i   (hor_rows_i),
      .ver_enable_i (ver_enable_i),
      .ver_index_i  (ver_index_i),
      .ver_rows_i   (ver_rows_i),
      .dia_write_i  (dia_write_i),
      .dia_buffer_i (dia_buffer_i),
      .dia_part_i   (dia_part_i),
      .dia_strip_i  (dia_strip_i),
      .dia_enable_i (dia_enable_i),
      .dia_index_i  (dia_index_i),
      .dia_rows_i   (dia_rows_i),
      .lane_valid_i (lane_valid_i),
      .lane_view_i  (lane_view_i),
      .first_o      (first_o),
      .second_o     (second_o)
  );

endmodule
