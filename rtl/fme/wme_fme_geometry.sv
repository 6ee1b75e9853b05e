// Fetch geometry of each accepted search: the window-area checks of the fractional
// candidates, the ring column and window row each partition is fetched from, and the
// cost-predictor offsets. A 16-wide partition has a second ring column for its right
// strip. The per-search bounds and origins are registered at accept
// straight from the job table, so the cycle after accept holds only one add or
// compare per partition field before the geometry of the buffer is stored.
module wme_fme_geometry #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_i,
    input logic                [                   3:0] filter_length_i,

    // Search accepted into a plane buffer
    input logic             accept_i,
    input logic             accept_buffer_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the window placement is used
    input wme_pkg::search_t search_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Integer bests and cost predictors held with each buffer
    input wme_pkg::mv_t [1:0][wme_pkg::NumPartitions-1:0] best_i,
    input wme_pkg::mv_t [1:0]                             cost_pred_i,

    // Geometry being stored, the cycle after accept
    output logic valid_o,
    output logic buffer_o,

    output wme_fme_pkg::geometry_t [1:0] geometry_o
);

  import wme_pkg::*;
  import wme_fme_pkg::*;

  localparam int unsigned SlotCols = TileCols;
  localparam int unsigned BoundWidth = MvWidth + 2;

  typedef logic signed [BoundWidth-1:0] bound_t;
  typedef fetch_col_t col_t;

  // Per-axis limits of a partition's first and last pixel: the search area of the
  // accepted search, less the filter margin on each side. Then x_minus needs
  // first >= low and last <= high + 1, and x_plus needs first >= low - 1 and
  // last <= high.
  typedef struct packed {
    bound_t low;
    bound_t high;
  } limits_t;

  logic [2:0] margin_q;
  logic valid_q;
  logic buffer_q;
  limits_t area_x_q;
  limits_t area_y_q;
  limits_t limits_x;
  limits_t limits_y;
  col_t [1:0] col_origin_q;
  col_t col_mask_q;
  win_row_t row_origin_q;
  geometry_t geometry;
  geometry_t [1:0] geometry_q;

  // Filter margin. We register the length port here, because it fans out across
  // the unit, and fold the margin into the limits a clock after accept, so that
  // it still comes from the length seen at accept. Below length 2 no tap is used,
  // but a quarter sample still averages an integer pixel one column or row past
  // the margins, so those lengths take the margins of length 2.
  always_ff @(posedge clk_i) begin
    margin_q <= (filter_length_i[3:1] == '0) ? 3'd1 : filter_length_i[3:1];
  end

  // Bounds and origins at accept
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      buffer_q <= 1'b0;
    end else if (abort_i) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= accept_i;
      if (accept_i) buffer_q <= accept_buffer_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      bound_t range_x;
      bound_t range_y;
      col_t ring_mask;
      col_t ring_base;
      range_x = bound_t'(job_table_i[search_i.slot].job.range_x);
      range_y = bound_t'(job_table_i[search_i.slot].job.range_y);
      area_x_q.low <= bound_t'(search_i.center.x) - range_x;
      area_x_q.high <= bound_t'(search_i.center.x) + range_x + bound_t'(BlockSize - 1);
      area_y_q.low <= bound_t'(search_i.center.y) - range_y;
      area_y_q.high <= bound_t'(search_i.center.y) + range_y + bound_t'(BlockSize - 1);
      ring_mask = search_i.chained ? col_t'(2 * Cfg.WindowSlots - 1) :
          col_t'(Cfg.WindowSlots - 1);
      ring_base = col_t'(search_i.seq_left) & ring_mask;
      for (int strip = 0; strip < 2; strip++) begin
        col_origin_q[strip] <= col_t'(ring_base * SlotCols) + col_t'(search_i.bx * BlockSize) -
            col_t'(search_i.win_x0) + col_t'(strip * StripCols) - col_t'(FilterMargin);
      end
      col_mask_q <= col_t'((32'(ring_mask) + 1) * SlotCols - 1);
      row_origin_q <= win_row_t'(search_i.by * BlockSize) - win_row_t'(search_i.win_y0) -
          win_row_t'(FilterMargin);
    end
  end

  // Per-partition fields of the buffer accepted in the previous cycle
  always_comb begin
    limits_x.low = area_x_q.low + bound_t'(margin_q);
    limits_x.high = area_x_q.high - bound_t'(margin_q);
    limits_y.low = area_y_q.low + bound_t'(margin_q);
    limits_y.high = area_y_q.high - bound_t'(margin_q);
    for (int part = 0; part < NumPartitions; part++) begin
      mv_t best;
      bound_t best_x;
      bound_t best_y;
      bound_t first_x;
      bound_t last_x;
      bound_t first_y;
      bound_t last_y;
      best = best_i[buffer_q][part];
      best_x = bound_t'(best.x) >>> 2;
      best_y = bound_t'(best.y) >>> 2;
      first_x = bound_t'(part_x0(part)) + best_x;
      last_x = bound_t'(part_x0(part) + part_width(part) - 1) + best_x;
      first_y = bound_t'(part_y0(part)) + best_y;
      last_y = bound_t'(part_y0(part) + part_height(part) - 1) + best_y;
      geometry.area_ok[part].x_minus = (first_x >= limits_x.low) &&
          (last_x <= limits_x.high + bound_t'(1));
      geometry.area_ok[part].x_plus = (first_x >= limits_x.low - bound_t'(1)) &&
          (last_x <= limits_x.high);
      geometry.area_ok[part].y_minus = (first_y >= limits_y.low) &&
          (last_y <= limits_y.high + bound_t'(1));
      geometry.area_ok[part].y_plus = (first_y >= limits_y.low - bound_t'(1)) &&
          (last_y <= limits_y.high);
      for (int strip = 0; strip < 2; strip++) begin
        geometry.col[part][strip] = (col_origin_q[strip] + col_t'(first_x)) & col_mask_q;
      end
      geometry.row[part] = row_origin_q + win_row_t'(first_y);
      geometry.pred_diff[part].x = diff_t'(best.x) - diff_t'(cost_pred_i[buffer_q].x);
      geometry.pred_diff[part].y = diff_t'(best.y) - diff_t'(cost_pred_i[buffer_q].y);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) geometry_q[buffer_q] <= geometry;
  end

  // The margins need only the half length
  logic unused_length;
  assign unused_length = filter_length_i[0];

  assign valid_o = valid_q;
  assign buffer_o = buffer_q;
  assign geometry_o = geometry_q;

`ifndef SYNTHESIS
  accept_not_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> !accept_i);

  geometry_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q |-> !$isunknown({area_x_q, area_y_q, margin_q, col_origin_q, row_origin_q,
                             best_i[buffer_q], cost_pred_i[buffer_q]}));
`endif

endmodule
