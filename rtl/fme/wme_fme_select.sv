// Candidate sequencing and winner selection of the fractional passes. A pass
// runs 64 cycles: eight half-pel neighbours of each of the four levels, then
// eight quarter-pel neighbours around each partition's half-pel best. The
// candidates' vector costs are formed alongside the lanes from the cost table and
// the lambda held with each search, and the running
// minimum of every partition starts from its integer best and ends as the
// reported vector.
module wme_fme_select
  import wme_pkg::*;
  import wme_fme_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Pass start
    input  logic start_i,
    input  logic start_buffer_i,
    output logic start_ready_o,

    // Search fields of both buffers
    input mv_t      [                 1:0][NumPartitions-1:0] best_i,
    input cost_t    [                 1:0][NumPartitions-1:0] cost_i,
    input mv_diff_t [                 1:0][NumPartitions-1:0] pred_diff_i,
    input area_ok_t [                 1:0][NumPartitions-1:0] area_ok_i,
    input logic     [                 1:0]                    frac_enable_i,
    input logic     [                 1:0][  LambdaWidth-1:0] lambda_i,
    input logic     [CostTableEntries-1:0][   TableWidth-1:0] cost_table_i,

    // Lanes
    output logic                                      lane_valid_o,
    output logic      [           1:0]                lane_level_o,
    output logic                                      lane_buffer_o,
    output view_sel_t [ Quadrants-1:0][QuadViews-1:0] lane_view_o,
    input  logic      [LevelSlots-1:0][ SadWidth-1:0] slot_sad_i,

    // Final vectors of a level
    output logic                   final_valid_o,
    output logic  [           1:0] final_level_o,
    output logic                   final_buffer_o,
    output mv_t   [LevelSlots-1:0] final_vec_o,
    output cost_t [LevelSlots-1:0] final_cost_o,

    // The pass no longer needs the shared planes from the next cycle's count on
    output logic share_free_o,
    output logic busy_o
);

  localparam int unsigned CountWidth = $clog2(PassCycles);
  localparam int unsigned Stages = 6;

  typedef struct packed {
    logic [1:0] level;
    logic buffer;
    logic first;
    logic half_last;
    logic last;
    mv_t [LevelSlots-1:0] vec;
    logic [LevelSlots-1:0] used;
  } cand_t;

  logic pass_valid_q;
  logic [CountWidth-1:0] pass_count_q;
  logic pass_buffer_q;

  // Stage valids and candidate fields, index 1 to 6
  logic [Stages:1] valid_q;
  cand_t [Stages:1] cand_q;
  // Equal copies serve separate lane quadrants and must stay apart in synthesis
  (* keep *) view_sel_t [Quadrants-1:0][QuadViews-1:0] lane_view_q;
  mv_diff_t [LevelSlots-1:0] diff_q;
  logic [LevelSlots-1:0][1:0][TableWidth-1:0] entry_q;
  lambda_cost_t [LevelSlots-1:0][1:0] product_q;
  cost_t [LevelSlots-1:0] mv_cost_q[4:5];
  cand_key_t [LevelSlots-1:0] key_q;
  cost_t [LevelSlots-1:0] cost_q;

  cand_t cand0;
  sample_sel_t [LevelSlots-1:0] sel0;
  view_sel_t [Quadrants-1:0][QuadViews-1:0] view0;
  mv_diff_t [LevelSlots-1:0] diff0;

  cand_key_t [1:0][NumPartitions-1:0] int_key_q;
  cand_key_t [NumPartitions-1:0] min_key_q;
  mv_t [NumPartitions-1:0] min_vec_q;
  mv_t [NumPartitions-1:0] half_vec_q;
  cost_t [NumPartitions-1:0] min_cost_q;

  cand_key_t [LevelSlots-1:0] new_key;
  mv_t [LevelSlots-1:0] new_vec;
  cost_t [LevelSlots-1:0] new_cost;

  // Pass counter
  assign start_ready_o = !pass_valid_q || (pass_count_q == CountWidth'(PassCycles - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q  <= 1'b0;
      pass_count_q  <= '0;
      pass_buffer_q <= 1'b0;
    end else if (flush_i) begin
      pass_valid_q <= 1'b0;
      pass_count_q <= '0;
    end else if (start_i && start_ready_o) begin
      pass_valid_q  <= 1'b1;
      pass_count_q  <= '0;
      pass_buffer_q <= start_buffer_i;
    end else if (pass_valid_q) begin
      pass_count_q <= pass_count_q + 1'b1;
      if (pass_count_q == CountWidth'(PassCycles - 1)) pass_valid_q <= 1'b0;
    end
  end

  // Stage 0: offsets of the candidate in every slot of the level
  always_comb begin
    logic quarter;
    int unsigned neighbour;
    quarter = pass_count_q[CountWidth-1];
    neighbour = int'(pass_count_q[2:0]);
    cand0.level = pass_count_q[4:3];
    cand0.buffer = pass_buffer_q;
    cand0.first = !quarter && (pass_count_q[2:0] == '0);
    cand0.half_last = !quarter && (pass_count_q[2:0] == 3'd7);
    cand0.last = quarter && (pass_count_q[2:0] == 3'd7);
    for (int slot = 0; slot < LevelSlots; slot++) begin
      int unsigned part;
      int offset_x;
      int offset_y;
      mv_t base;
      area_ok_t area;
      part = level_part(cand0.level, slot);
      base = best_i[pass_buffer_q][part];
      area = area_ok_i[pass_buffer_q][part];
      if (quarter) begin
        offset_x = int'($signed(3'(half_vec_q[part].x - base.x))) + neighbour_x(neighbour);
        offset_y = int'($signed(3'(half_vec_q[part].y - base.y))) + neighbour_y(neighbour);
      end else begin
        offset_x = 2 * neighbour_x(neighbour);
        offset_y = 2 * neighbour_y(neighbour);
      end
      cand0.vec[slot].x = base.x + mv_comp_t'(offset_x);
      cand0.vec[slot].y = base.y + mv_comp_t'(offset_y);
      cand0.used[slot] = frac_enable_i[pass_buffer_q] && slot_exists(cand0.level, slot) &&
          (offset_x == 0 || (offset_x < 0 ? area.x_minus : area.x_plus)) &&
          (offset_y == 0 || (offset_y < 0 ? area.y_minus : area.y_plus));
      sel0[slot] = offset_sel(offset_x, offset_y);
      diff0[slot].x = pred_diff_i[pass_buffer_q][part].x + diff_t'(offset_x);
      diff0[slot].y = pred_diff_i[pass_buffer_q][part].y + diff_t'(offset_y);
    end

    // Selects per quadrant and plane view; views of other levels and of the other
    // buffer's copy are inactive
    for (int quad = 0; quad < Quadrants; quad++) begin
      for (int view = 0; view < QuadViews; view++) begin
        logic [1:0] level;
        level = view_level(view);
        view0[quad][view].active = cand0.level == level &&
            (level >= 2'd2 || pass_buffer_q == view_copy(view));
        view0[quad][view].sel = sel0[lane_slot(level, quad_x0(quad), quad_y0(quad))];
      end
    end
  end

  // Candidate pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (flush_i) valid_q <= '0;
    else valid_q <= {valid_q[Stages-1:1], pass_valid_q};
  end

  always_ff @(posedge clk_i) begin
    cand_q[1] <= cand0;
    lane_view_q <= view0;
    diff_q <= diff0;
    for (int stage = 2; stage <= Stages; stage++) cand_q[stage] <= cand_q[stage-1];
  end

  assign lane_valid_o  = valid_q[1];
  assign lane_level_o  = cand_q[1].level;
  assign lane_buffer_o = cand_q[1].buffer;
  assign lane_view_o   = lane_view_q;

  // Vector costs: table entries, lambda products, then the sum
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < LevelSlots; slot++) begin
      entry_q[slot][0] <= cost_table_i[diff_index(diff_q[slot].x)];
      entry_q[slot][1] <= cost_table_i[diff_index(diff_q[slot].y)];
      for (int axis = 0; axis < 2; axis++) begin
        product_q[slot][axis] <= LambdaCostWidth'(lambda_i[cand_q[2].buffer]) *
            LambdaCostWidth'(entry_q[slot][axis]);
      end
      mv_cost_q[4][slot] <= vector_cost(product_q[slot][0], product_q[slot][1]);
    end
    mv_cost_q[5] <= mv_cost_q[4];
  end

  // Stage 6: cost and key
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < LevelSlots; slot++) begin
      cost_t cost;
      cost = CostWidth'(slot_sad_i[slot]) + mv_cost_q[5][slot];
      cost_q[slot] <= cost;
      key_q[slot]  <= make_key(cost, mv_magnitude(cand_q[5].vec[slot]), cand_q[5].vec[slot]);
    end
  end

  // Keys of the integer bests; the buffers hold still for the whole fetch, so
  // these are ready long before a pass starts
  always_ff @(posedge clk_i) begin
    for (int buffer = 0; buffer < 2; buffer++) begin
      for (int part = 0; part < NumPartitions; part++) begin
        int_key_q[buffer][part] <= make_key(
            cost_i[buffer][part], mv_magnitude(best_i[buffer][part]), best_i[buffer][part]);
      end
    end
  end

  // Running minima; the first half-pel candidate of a level starts from the
  // integer best. The half-pel best is kept apart because the quarter pass
  // moves the minimum while its later candidates still need the centre.
  always_comb begin
    for (int slot = 0; slot < LevelSlots; slot++) begin
      int unsigned part;
      cand_key_t base_key;
      mv_t base_vec;
      cost_t base_cost;
      part = level_part(cand_q[6].level, slot);
      if (cand_q[6].first) begin
        base_vec  = best_i[cand_q[6].buffer][part];
        base_cost = cost_i[cand_q[6].buffer][part];
        base_key  = int_key_q[cand_q[6].buffer][part];
      end else begin
        base_vec  = min_vec_q[part];
        base_cost = min_cost_q[part];
        base_key  = min_key_q[part];
      end
      if (cand_q[6].used[slot] && key_q[slot] < base_key) begin
        new_key[slot]  = key_q[slot];
        new_vec[slot]  = cand_q[6].vec[slot];
        new_cost[slot] = cost_q[slot];
      end else begin
        new_key[slot]  = base_key;
        new_vec[slot]  = base_vec;
        new_cost[slot] = base_cost;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[Stages]) begin
      for (int slot = 0; slot < LevelSlots; slot++) begin
        if (slot_exists(cand_q[6].level, slot)) begin
          min_key_q[level_part(cand_q[6].level, slot)]  <= new_key[slot];
          min_vec_q[level_part(cand_q[6].level, slot)]  <= new_vec[slot];
          min_cost_q[level_part(cand_q[6].level, slot)] <= new_cost[slot];
          if (cand_q[6].half_last) half_vec_q[level_part(cand_q[6].level, slot)] <= new_vec[slot];
        end
      end
    end
  end

  assign final_valid_o = valid_q[Stages] && cand_q[6].last;
  assign final_level_o = cand_q[6].level;
  assign final_buffer_o = cand_q[6].buffer;
  assign final_vec_o = new_vec;
  assign final_cost_o = new_cost;

  assign share_free_o = pass_valid_q && (pass_count_q == CountWidth'(ShareFreeCount - 1));
  assign busy_o = pass_valid_q || (valid_q != '0);

`ifndef SYNTHESIS
  // Samples of a used candidate come from inside the window area only; the
  // testbench returns unknown pixels outside it
  for (genvar slot = 0; slot < LevelSlots; slot++) begin : gen_used_known
    used_cost_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[Stages] && cand_q[Stages].used[slot] |-> !$isunknown(
        cost_q[slot]
    ));
  end
  // Every copy of the lane selects matches the candidate's own select, and
  // exactly one view of a quadrant is active
  sample_sel_t [LevelSlots-1:0] sel_check_q;
  logic [1:0] level_check_q;
  logic buffer_check_q;

  always_ff @(posedge clk_i) begin
    sel_check_q <= sel0;
    level_check_q <= cand0.level;
    buffer_check_q <= pass_buffer_q;
  end

  for (genvar quad = 0; quad < Quadrants; quad++) begin : gen_quad_check
    logic [QuadViews-1:0] view_active;

    for (genvar view = 0; view < QuadViews; view++) begin : gen_view_check
      localparam logic [1:0] Level = view_level(view);
      localparam int unsigned Slot = lane_slot(Level, quad_x0(quad), quad_y0(quad));
      localparam bit Shared = !part_double(level_part(Level, Slot));
      logic active;
      view_sel_t expected;
      assign active = level_check_q == Level && (Shared || buffer_check_q == view_copy(view));
      assign expected = '{active: active, sel: sel_check_q[Slot]};
      assign view_active[view] = lane_view_q[quad][view].active;

      lane_copy_matches :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          valid_q[1] |-> lane_view_q[quad][view] == expected);
    end

    lane_one_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> $onehot(view_active));
  end

  // A running pass takes exactly PassCycles cycles
  pass_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      pass_valid_q && pass_count_q == '0 |-> ##(PassCycles - 1)
      pass_valid_q && pass_count_q == CountWidth'(PassCycles - 1));
`endif

endmodule
