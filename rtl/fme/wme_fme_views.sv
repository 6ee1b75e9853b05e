// Planes and lane samples of the partition levels FirstLevel to LastLevel. wme_fme_sad
// keeps level 0, whose planes the prediction also reads, and two of these hold levels
// 1 to 3, so each one holds about a third of the planes and can be laid out on its
// own. A lane's sample is the OR of its views, because an inactive view gives zero.
// The samples are registered here at the end of the lane stage and are zero while
// the candidate is of another level, so sad ORs them with its own level-0 registers
// at the head of the next stage and the outputs leave from flops.
module wme_fme_views
  import wme_pkg::*;
  import wme_fme_pkg::*;
#(
    parameter logic [1:0] FirstLevel = 2'd1,
    parameter logic [1:0] LastLevel  = 2'd3
) (
    input logic clk_i,

    // Plane rows from the filter
    input  logic                                      row_write_i,
    /* verilator lint_off UNUSEDSIGNAL */  // levels 2 and 3 have one copy
    input  logic                                      row_buffer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  part_t                                     row_part_i,
    input  logic                                      row_strip_i,
    input  logic       [FetchRows-1:0]                row_enable_i,
    input  row_index_t [FetchRows-1:0]                row_index_i,
    input  pixel_t     [FetchRows-1:0][ StripInt-1:0] int_rows_i,
    input  pixel_t     [FetchRows-1:0][StripHalf-1:0] hor_rows_i,
    input  logic       [FetchRows-1:0]                ver_enable_i,
    input  row_index_t [FetchRows-1:0]                ver_index_i,
    input  pixel_t     [FetchRows-1:0][ StripInt-1:0] ver_rows_i,
    input  logic                                      dia_write_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                      dia_buffer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  part_t                                     dia_part_i,
    input  logic                                      dia_strip_i,
    input  logic       [FetchRows-1:0]                dia_enable_i,
    input  row_index_t [FetchRows-1:0]                dia_index_i,
    input  pixel_t     [FetchRows-1:0][StripHalf-1:0] dia_rows_i,

    // Candidate; only the selects of our levels' views are read
    input  logic                                       lane_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  view_sel_t  [ Quadrants-1:0][QuadViews-1:0] lane_view_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lane samples, one cycle after the candidate
    output block_t                                     first_o,
    output block_t                                     second_o
);

  int_plane_t int_plane[2][NumPartitions];
  hor_plane_t hor_plane[2][NumPartitions];
  ver_plane_t ver_plane[2][NumPartitions];
  dia_plane_t dia_plane[2][NumPartitions];

  block_t first_q;
  block_t second_q;

  function automatic bit own_level(logic [1:0] level);
    return int'(level) >= int'(FirstLevel) && int'(level) <= int'(LastLevel);
  endfunction

  function automatic logic [1:0] part_level(int unsigned part);
    return (part == 0) ? 2'd0 : (part <= 2) ? 2'd1 : (part <= 4) ? 2'd2 : 2'd3;
  endfunction

  // Plane storage of our levels' partitions; a shared copy sits at index 0
  for (genvar part = 0; part < NumPartitions; part++) begin : gen_part
    localparam int unsigned Copies = !own_level(part_level(part)) ? 0 : part_double(part) ? 2 : 1;

    for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy
      logic selected_rows;
      logic selected_dia;
      assign selected_rows = row_write_i && (!part_double(part) || row_buffer_i == copy) &&
          (row_part_i == part_t'(part));
      assign selected_dia = dia_write_i && (!part_double(part) || dia_buffer_i == copy) &&
          (dia_part_i == part_t'(part));

      wme_fme_planes #(
          .Width (part_width(part)),
          .Height(part_height(part))
      ) u_planes (
          .clk_i       (clk_i),
          .row_write_i (selected_rows),
          .row_strip_i (row_strip_i),
          .row_enable_i(row_enable_i),
          .row_index_i (row_index_i),
          .int_rows_i  (int_rows_i),
          .hor_rows_i  (hor_rows_i),
          .ver_write_i (selected_rows),
          .ver_enable_i(ver_enable_i),
          .ver_index_i (ver_index_i),
          .ver_rows_i  (ver_rows_i),
          .dia_write_i (selected_dia),
          .dia_strip_i (dia_strip_i),
          .dia_enable_i(dia_enable_i),
          .dia_index_i (dia_index_i),
          .dia_rows_i  (dia_rows_i),
          .int_plane_o (int_plane[copy][part]),
          .hor_plane_o (hor_plane[copy][part]),
          .ver_plane_o (ver_plane[copy][part]),
          .dia_plane_o (dia_plane[copy][part])
      );
    end

    for (genvar copy = Copies; copy < 2; copy++) begin : gen_empty
      assign int_plane[copy][part] = '0;
      assign hor_plane[copy][part] = '0;
      assign ver_plane[copy][part] = '0;
      assign dia_plane[copy][part] = '0;
    end
  end

  // One even position of a view at lane (x, y) of the partition, as in wme_fme_sad
  function automatic pixel_t pick(logic copy, part_t part, int unsigned x, int unsigned y,
                                  logic active, logic [SelWidth-1:0] row,
                                  logic [SelWidth-1:0] col);
    int unsigned int_row;
    int unsigned int_col;
    int unsigned half_row;
    int unsigned half_col;
    if (!active) return '0;
    int_row  = y + (row[2] ? 2 : int'(row[1]));
    int_col  = x + (col[2] ? 2 : int'(col[1]));
    half_row = y + int'(row[1]);
    half_col = x + int'(col[1]);
    unique case ({
      row[0], col[0]
    })
      2'b00:   return int_plane[copy][part][int_row][int_col];
      2'b01:   return hor_plane[copy][part][int_row][half_col];
      2'b10:   return ver_plane[copy][part][half_row][int_col];
      default: return dia_plane[copy][part][half_row][half_col];
    endcase
  endfunction

  // Lane samples of our views
  for (genvar y = 0; y < BlockSize; y++) begin : gen_lane_row
    for (genvar x = 0; x < BlockSize; x++) begin : gen_lane
      localparam int unsigned Quad = (y / QuadSize) * 2 + x / QuadSize;

      pixel_t first;
      pixel_t second;

      always_comb begin
        first  = '0;
        second = '0;
        for (int view = 0; view < QuadViews; view++) begin
          logic copy;
          int unsigned part;
          int unsigned local_x;
          int unsigned local_y;
          if (own_level(view_level(view))) begin
            copy = view_copy(view);
            part = level_part(view_level(view), lane_slot(view_level(view), x, y));
            local_x = x - part_x0(part);
            local_y = y - part_y0(part);
            first |= pick(copy, part_t'(part), local_x, local_y, lane_view_i[Quad][view].active,
                          lane_view_i[Quad][view].sel.row1, lane_view_i[Quad][view].sel.col1);
            second |= pick(copy, part_t'(part), local_x, local_y, lane_view_i[Quad][view].active,
                           lane_view_i[Quad][view].sel.row2, lane_view_i[Quad][view].sel.col2);
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (lane_valid_i) begin
          first_q[y][x]  <= first;
          second_q[y][x] <= second;
        end
      end
    end
  end

  assign first_o  = first_q;
  assign second_o = second_q;

endmodule
