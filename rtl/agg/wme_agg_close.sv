// Quadrant and 64x32 closes. The map values of a quadrant's last block are the 32x32
// SADs of its lanes, whose keys feed one running minimum. The right quadrant's last
// block also has the left quadrant's SADs, and each lane keeps its four least 64x32
// keys in a sorted list that is merged after the block. Only one block streams at a
// time, so this one set serves every search.
module wme_agg_close (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Beat at stage 5
    input wme_agg_pkg::tag_t                                tag_i,
    input wme_agg_pkg::lanes_t                              lanes_i,
    input logic                    [wme_agg_pkg::Lanes-1:0] half_i,
    input wme_agg_pkg::magnitude_t [wme_agg_pkg::Lanes-1:0] magnitude_i,
    input wme_agg_pkg::lane_t                               own_rotation_i,
    input wme_agg_pkg::lane_t                               left_rotation_i,

    // Bank values at stage 8 and vector costs at stage 9
    input wme_agg_pkg::entry_t       [wme_agg_pkg::NumMaps-1:0][wme_agg_pkg::Banks-1:0] value_i,
    input wme_agg_pkg::vector_cost_t [  wme_agg_pkg::Lanes-1:0]                         own_cost_i,
    input wme_agg_pkg::vector_cost_t [  wme_agg_pkg::Lanes-1:0]                         left_cost_i,

    // Beat at stage 17 with the results of its block, valid on the last beat
    output wme_agg_pkg::tag_t                                  tag_o,
    output wme_agg_pkg::lanes_t                                lanes_o,
    output wme_agg_pkg::entry_t       [wme_agg_pkg::Lanes-1:0] quad_o,
    output wme_agg_pkg::area_result_t                          quad_result_o,
    output wme_agg_pkg::list_t                                 list_o,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_agg_pkg::*;

  localparam int unsigned FirstStage = 5;
  localparam int unsigned LastStage = 17;
  localparam int unsigned SadStage = 9;
  localparam int unsigned ResultStage = 14;

  // Tags of stages 6 to 17
  tag_t [  LastStage:FirstStage] tag_q;

  tag_t [LastStage:FirstStage+1] tag_stage_q;

  always_comb begin
    tag_q[FirstStage] = tag_i;
    for (int stage = FirstStage + 1; stage <= LastStage; stage++) tag_q[stage] = tag_stage_q[stage];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_stage_q <= '0;
    end else begin
      for (int stage = FirstStage + 1; stage <= LastStage; stage++) begin
        tag_stage_q[stage] <= tag_q[stage-1];
        tag_stage_q[stage].valid <= tag_q[stage-1].valid && !abort_i;
      end
    end
  end

  // Lanes and rotations to the map values
  typedef struct packed {
    lanes_t lanes;
    logic [Lanes-1:0] half;
    magnitude_t [Lanes-1:0] magnitude;
    lane_t own_rotation;
    lane_t left_rotation;
  } lane_info_t;

  lane_info_t [SadStage-1:FirstStage+1] info_q;

  always_ff @(posedge clk_i) begin
    info_q[FirstStage+1] <= '{
        lanes: lanes_i,
        half: half_i,
        magnitude: magnitude_i,
        own_rotation: own_rotation_i,
        left_rotation: left_rotation_i
    };
    for (int stage = FirstStage + 2; stage < SadStage; stage++) info_q[stage] <= info_q[stage-1];
  end

  // Stage 9: map values back in lane order, 64x32 SADs
  lanes_t [LastStage:SadStage] sad_lanes_q;
  entry_t [LastStage:SadStage][Lanes-1:0] quad_q;
  entry_t [Lanes-1:0] left_q;
  half_t [Lanes-1:0] half_sad_q;
  logic [Lanes-1:0] half_q;
  magnitude_t [Lanes-1:0] magnitude_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      entry_t own_value;
      entry_t left_value;
      own_value  = value_i[tag_q[SadStage-1].right][info_q[SadStage-1].own_rotation+lane_t'(lane)];
      left_value = value_i[LeftMap][info_q[SadStage-1].left_rotation+lane_t'(lane)];
      quad_q[SadStage][lane] <= own_value;
      left_q[lane] <= left_value;
      half_sad_q[lane] <= HalfWidth'(own_value) + HalfWidth'(left_value);
    end
    sad_lanes_q[SadStage] <= info_q[SadStage-1].lanes;
    half_q <= info_q[SadStage-1].half;
    magnitude_q <= info_q[SadStage-1].magnitude;
    for (int stage = SadStage + 1; stage <= LastStage; stage++) begin
      sad_lanes_q[stage] <= sad_lanes_q[stage-1];
      quad_q[stage] <= quad_q[stage-1];
    end
  end

  // Stage 10: costs. The quadrant costs against its own predictor, the 64x32 SAD and
  // the left SAD against the left quadrant's.
  area_cost_t [Lanes-1:0] quad_cost_q;
  area_cost_t [Lanes-1:0] half_cost_q;
  area_cost_t [Lanes-1:0] left_cost_q;
  magnitude_t [Lanes-1:0] key_magnitude_q;
  lanes_t key_lanes_q;
  logic [Lanes-1:0] key_half_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      quad_cost_q[lane] <= AreaCostWidth'(quad_q[SadStage][lane]) +
          AreaCostWidth'(own_cost_i[lane]);
      half_cost_q[lane] <= AreaCostWidth'(half_sad_q[lane]) + AreaCostWidth'(left_cost_i[lane]);
      left_cost_q[lane] <= AreaCostWidth'(left_q[lane]) + AreaCostWidth'(left_cost_i[lane]);
    end
    key_magnitude_q <= magnitude_q;
    key_lanes_q <= sad_lanes_q[SadStage];
    key_half_q <= half_q;
  end

  localparam int unsigned KeyStage = SadStage + 1;

  area_key_t [Lanes-1:0] quad_key;
  area_key_t [Lanes-1:0] half_key;
  logic [Lanes-1:0] quad_valid;
  logic [Lanes-1:0] half_valid;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      mv_t vector;
      vector.x = key_lanes_q.x[lane];
      vector.y = key_lanes_q.y;
      quad_key[lane] = area_key(quad_cost_q[lane], key_magnitude_q[lane], vector);
      half_key[lane] = area_key(half_cost_q[lane], key_magnitude_q[lane], vector);
      quad_valid[lane] = tag_q[KeyStage].valid && tag_q[KeyStage].quad_close &&
          key_lanes_q.active[lane];
      half_valid[lane] = tag_q[KeyStage].valid && tag_q[KeyStage].quad_close &&
          tag_q[KeyStage].right && key_half_q[lane];
    end
  end

  // Quadrant minimum: lane pairs, best lane, running minimum
  logic [1:0] pair_valid_q;
  area_key_t [1:0] pair_key_q;
  logic best_valid_q;
  area_key_t best_key_q;
  logic minimum_valid_q;
  area_key_t minimum_key_q;

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < 2; pair++) begin
      logic take_high;
      take_high = key_before(quad_valid[2*pair+1], quad_key[2*pair+1], quad_valid[2*pair],
                             quad_key[2*pair]);
      pair_valid_q[pair] <= quad_valid[2*pair] || quad_valid[2*pair+1];
      pair_key_q[pair]   <= take_high ? quad_key[2*pair+1] : quad_key[2*pair];
    end
  end

  always_ff @(posedge clk_i) begin
    logic take_high;
    take_high = key_before(pair_valid_q[1], pair_key_q[1], pair_valid_q[0], pair_key_q[0]);
    best_valid_q <= pair_valid_q[0] || pair_valid_q[1];
    best_key_q   <= take_high ? pair_key_q[1] : pair_key_q[0];
  end

  localparam int unsigned MinimumStage = KeyStage + 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      minimum_valid_q <= 1'b0;
    end else if (tag_q[MinimumStage].valid && tag_q[MinimumStage].quad_close) begin
      if (tag_q[MinimumStage].first) minimum_valid_q <= best_valid_q;
      else if (best_valid_q) minimum_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[MinimumStage].valid && tag_q[MinimumStage].quad_close &&
        (tag_q[MinimumStage].first ||
         key_before(
            best_valid_q, best_key_q, minimum_valid_q, minimum_key_q
        ))) begin
      minimum_key_q <= best_key_q;
    end
  end

  // The minimum is final in the cycle after the last beat's update
  area_result_t [LastStage:ResultStage] quad_result_q;

  always_ff @(posedge clk_i) begin
    quad_result_q[ResultStage] <= key_result(minimum_valid_q, minimum_key_q);
    for (int stage = ResultStage + 1; stage <= LastStage; stage++) begin
      quad_result_q[stage] <= quad_result_q[stage-1];
    end
  end

  // Lane lists of the 64x32 candidates, cleared by the block's first beat
  list_t [Lanes-1:0] lists_q;

  function automatic list_t insert(list_t list, list_entry_t entry);
    list_t updated;
    logic [ListLength-1:0] ahead;
    for (int place = 0; place < ListLength; place++) begin
      ahead[place] = key_before(entry.valid, entry.key, list[place].valid, list[place].key);
    end
    updated = list;
    for (int place = 0; place < ListLength; place++) begin
      if (ahead[place]) updated[place] = (place == 0 || !ahead[place-1]) ? entry : list[place-1];
    end
    return updated;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int place = 0; place < ListLength; place++) lists_q[lane][place].valid <= 1'b0;
      end
    end else if (tag_q[KeyStage].valid && tag_q[KeyStage].quad_close && tag_q[KeyStage].right) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        list_t base;
        list_entry_t entry;
        base = lists_q[lane];
        if (tag_q[KeyStage].first) begin
          for (int place = 0; place < ListLength; place++) base[place].valid = 1'b0;
        end
        entry.valid = half_valid[lane];
        entry.key = half_key[lane];
        entry.left_cost = left_cost_q[lane];
        entry.right_cost = quad_cost_q[lane];
        lists_q[lane] <= insert(base, entry);
      end
    end
  end

  // The lists are final while the last beat is one stage on
  localparam int unsigned ListStage = KeyStage + 1;

  logic merge_start;
  logic merge_valid;

  assign merge_start = tag_q[ListStage].valid && tag_q[ListStage].last &&
      tag_q[ListStage].quad_close && tag_q[ListStage].right;

  wme_agg_merge u_merge (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .abort_i(abort_i),
      .valid_i(merge_start),
      .lists_i(lists_q),
      .valid_o(merge_valid),
      .list_o (list_o)
  );

  assign tag_o = tag_q[LastStage];
  assign lanes_o = sad_lanes_q[LastStage];
  assign quad_o = quad_q[LastStage];
  assign quad_result_o = quad_result_q[LastStage];

  always_comb begin
    busy_o = merge_valid;
    for (int stage = FirstStage + 1; stage <= LastStage; stage++) begin
      if (tag_q[stage].valid) busy_o = 1'b1;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertions samples the reset

  // The merge delay ends where the results leave
  merge_with_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_valid |-> tag_o.valid && tag_o.last && tag_o.quad_close && tag_o.right);

  // A running minimum never rises within a block
  // verilog_format: off
  minimum_never_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_q[MinimumStage].valid && tag_q[MinimumStage].quad_close && !tag_q[MinimumStage].first |=>
      !key_before($past(minimum_valid_q), $past(minimum_key_q), minimum_valid_q, minimum_key_q));
  // verilog_format: on

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane_checks
    for (genvar place = 1; place < ListLength; place++) begin : gen_place_checks
      lane_list_sorted :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !key_before(
          lists_q[lane][place].valid,
          lists_q[lane][place].key,
          lists_q[lane][place-1].valid,
          lists_q[lane][place-1].key
      ));
    end

    // The 64x32 lanes are quadrant lanes whose vector also lies in the left quadrant
    half_within_quadrant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) half_valid[lane] |-> quad_valid[lane]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
