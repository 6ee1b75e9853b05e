// Horizontal stage of the chroma engine. In each 8-cycle slot it filters two region
// rows a cycle into three planes, one per horizontal phase of the slot's candidates,
// for the lanes of the next slot, and the planes alternate between two copies by slot.
// A fourth, single plane takes the final 16x16 vector's phase for the bip prediction.
module wme_fme_chroma_filter (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input wme_fme_chroma_pkg::tap_set_t [wme_pkg::ChromaPhases-1:0] taps_i,
    input wme_fme_chroma_pkg::region_t  [                      1:0] region_i,

    // Slot rows: two a cycle, step 0 to 7
    input logic hor_valid_i,
    input logic hor_buffer_i,
    input logic [1:0] hor_level_i,
    input logic [2:0] hor_step_i,
    input logic hor_parity_i,
    input wme_fme_chroma_pkg::plane_x_t hor_x_i,
    input wme_pkg::mv_comp_t [wme_fme_chroma_pkg::ChromaSlots-1:0] hor_base_i,

    // Prediction rows: two a cycle, step 0 to 5
    input logic                    bip_valid_i,
    input logic                    bip_buffer_i,
    input logic              [2:0] bip_step_i,
    input wme_pkg::mv_comp_t       bip_x_i,
    input wme_pkg::mv_comp_t       bip_base_i,

    output wme_fme_chroma_pkg::plane_t [1:0][wme_fme_chroma_pkg::WidePlanes-1:0] planes_o,
    output wme_fme_chroma_pkg::plane_t                                           bip_plane_o,
    output logic                                                                 busy_o
);

  import wme_pkg::*;
  import wme_fme_chroma_pkg::*;

  localparam int unsigned StepRows = 2;

  typedef pair_t [StepRows-1:0][RegionCols-1:0] step_rows_t;

  logic hor_valid_q;
  logic hor_parity_q;
  logic [1:0] hor_level_q;
  logic [2:0] hor_step_q;
  step_rows_t hor_rows_q;
  tap_set_t [WidePlanes-1:0][ChromaSlots-1:0] hor_taps_q;
  logic [WidePlanes-1:0][ChromaSlots-1:0] hor_offset_q;

  logic bip_valid_q;
  logic [2:0] bip_step_q;
  step_rows_t bip_rows_q;
  tap_set_t bip_taps_q;
  logic bip_offset_q;

  plane_t [1:0][WidePlanes-1:0] planes_q;
  plane_t bip_plane_q;

  // Issue: region rows, the taps of each plane and slot, and the column offset of
  // each plane's integer base from the region's
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hor_valid_q <= 1'b0;
      bip_valid_q <= 1'b0;
    end else if (flush_i) begin
      hor_valid_q <= 1'b0;
      bip_valid_q <= 1'b0;
    end else begin
      hor_valid_q <= hor_valid_i;
      bip_valid_q <= bip_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hor_valid_i) begin
      hor_parity_q <= hor_parity_i;
      hor_level_q  <= hor_level_i;
      hor_step_q   <= hor_step_i;
      for (int row = 0; row < StepRows; row++) begin
        hor_rows_q[row] <= region_i[hor_buffer_i][hor_level_i][StepRows*hor_step_i+row];
      end
      for (int plane = 0; plane < WidePlanes; plane++) begin
        for (int slot = 0; slot < ChromaSlots; slot++) begin
          hor_taps_q[plane][slot] <= taps_i[chroma_phase(hor_x_i[plane][slot])];
          hor_offset_q[plane][slot] <= 1'(chroma_int(
              hor_x_i[plane][slot]
          ) - region_base(
              hor_base_i[slot]
          ));
        end
      end
    end
    if (bip_valid_i) begin
      bip_step_q <= bip_step_i;
      for (int row = 0; row < StepRows; row++) begin
        bip_rows_q[row] <= region_i[bip_buffer_i][0][StepRows*bip_step_i+row];
      end
      bip_taps_q   <= taps_i[chroma_phase(bip_x_i)];
      bip_offset_q <= 1'(chroma_int(bip_x_i) - region_base(bip_base_i));
    end
  end

  // Sums into the planes
  always_ff @(posedge clk_i) begin
    if (hor_valid_q) begin
      for (int plane = 0; plane < WidePlanes; plane++) begin
        for (int row = 0; row < StepRows; row++) begin
          for (int col = 0; col < PlaneCols; col++) begin
            logic [1:0] slot;
            int unsigned first;
            tap_set_t taps;
            raw_pair_t sum;
            slot = 2'(plane_slot(hor_level_q, StepRows * int'(hor_step_q) + row, col));
            taps = hor_taps_q[plane][slot];
            first = region_col(hor_level_q, col) + int'(hor_offset_q[plane][slot]);
            sum.cb = hor_sum(
              taps,
              hor_rows_q[row][first].cb,
              hor_rows_q[row][first+1].cb,
              hor_rows_q[row][first+2].cb,
              hor_rows_q[row][first+3].cb
            );
            sum.cr = hor_sum(
              taps,
              hor_rows_q[row][first].cr,
              hor_rows_q[row][first+1].cr,
              hor_rows_q[row][first+2].cr,
              hor_rows_q[row][first+3].cr
            );
            planes_q[hor_parity_q][plane][StepRows*hor_step_q+row][col] <= sum;
          end
        end
      end
    end
    if (bip_valid_q) begin
      for (int row = 0; row < StepRows; row++) begin
        for (int col = 0; col < PlaneCols; col++) begin
          int unsigned first;
          raw_pair_t   sum;
          first = col + int'(bip_offset_q);
          sum.cb = hor_sum(
            bip_taps_q,
            bip_rows_q[row][first].cb,
            bip_rows_q[row][first+1].cb,
            bip_rows_q[row][first+2].cb,
            bip_rows_q[row][first+3].cb
          );
          sum.cr = hor_sum(
            bip_taps_q,
            bip_rows_q[row][first].cr,
            bip_rows_q[row][first+1].cr,
            bip_rows_q[row][first+2].cr,
            bip_rows_q[row][first+3].cr
          );
          bip_plane_q[StepRows*bip_step_q+row][col] <= sum;
        end
      end
    end
  end

  assign planes_o = planes_q;
  assign bip_plane_o = bip_plane_q;
  assign busy_o = hor_valid_q || bip_valid_q;

`ifndef SYNTHESIS
  // Every plane's integer base is the region's lower base or the one above it
  for (genvar plane = 0; plane < WidePlanes; plane++) begin : gen_plane_check
    for (genvar slot = 0; slot < ChromaSlots; slot++) begin : gen_slot_check
      hor_base_in_region :
      assert property (@(posedge clk_i) disable iff (!rst_ni) hor_valid_i && chroma_slot_exists(
          hor_level_i, slot
      ) |-> chroma_int(
          hor_x_i[plane][slot]
      ) - region_base(
          hor_base_i[slot]
      ) inside {0, 1});
    end
  end
  bip_base_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bip_valid_i |-> chroma_int(
      bip_x_i
  ) - region_base(
      bip_base_i
  ) inside {0, 1});
  bip_rows_of_level0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bip_valid_i |-> bip_step_i < 3'd6);
  // The slot rows and the prediction rows never come from a buffer being written
  hor_steps_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      hor_valid_i && hor_step_i != 3'd7 |=> hor_valid_i && hor_step_i == $past(
      hor_step_i
  ) + 3'd1);
`endif

endmodule
