// Input stages of partition aggregation. Each beat of an aggregating job is placed in
// its area and quadrant, the block's region is intersected with the regions of the
// quadrant's earlier blocks, and every lane inside the intersection becomes one access
// of the quadrant map bank that holds its vector. The right quadrant's last block also
// reads the left map at the vectors that lie in both quadrants.
module wme_agg_front (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_i,
    input logic                [wme_pkg::JobSlots-1:0] job_aggregate_i,

    input logic               sad_valid_i,
    input wme_pkg::sad_beat_t sad_i,

    // First beats of a block that will write an area record: arriving, and again a
    // cycle later to reserve its place, each with the record's width
    output logic arrive_o,
    output logic arrive_wide_o,
    output logic reserve_o,
    output logic reserve_wide_o,

    output wme_agg_pkg::geometry_t [wme_pkg::JobSlots-1:0] geometry_o,

    // Vector cost inputs, stage 4
    output wme_pkg::slot_t                             cost_slot_o,
    output wme_pkg::mv_comp_t [wme_agg_pkg::Lanes-1:0] cost_x_o,
    output wme_pkg::mv_comp_t                          cost_y_o,
    output wme_pkg::mv_t                               own_pred_o,
    output wme_pkg::mv_t                               left_pred_o,

    // Map accesses and the beat, stage 5
    output wme_agg_pkg::bank_op_t [wme_agg_pkg::NumMaps-1:0][wme_agg_pkg::Banks-1:0] bank_op_o,
    output wme_agg_pkg::tag_t tag_o,
    output wme_agg_pkg::lanes_t lanes_o,
    output logic [wme_agg_pkg::Lanes-1:0] half_o,
    output wme_agg_pkg::magnitude_t [wme_agg_pkg::Lanes-1:0] magnitude_o,
    output wme_agg_pkg::lane_t own_rotation_o,
    output wme_agg_pkg::lane_t left_rotation_o,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_agg_pkg::*;

  typedef struct packed {
    rect_t rect;
    mv_t   origin;
    mv_t   pred;
  } map_state_t;

  function automatic logic in_rect(mv_comp_t x, mv_comp_t y, rect_t rect);
    return x >= rect.x0 && x <= rect.x1 && y >= rect.y0 && y <= rect.y1;
  endfunction

  function automatic rect_t overlap(rect_t a, rect_t b);
    rect_t meet;
    meet.x0 = (a.x0 > b.x0) ? a.x0 : b.x0;
    meet.x1 = (a.x1 < b.x1) ? a.x1 : b.x1;
    meet.y0 = (a.y0 > b.y0) ? a.y0 : b.y0;
    meet.y1 = (a.y1 < b.y1) ? a.y1 : b.y1;
    return meet;
  endfunction

  // Place of a block in its area. A quadrant is complete when all four of its blocks
  // exist, and the area's stripe closes at its last walked block. The record is wide
  // when the area has a 64x32 top or a 32x64 left, the partitions that need the fewest
  // blocks after the 32x32 top left.
  /* verilator lint_off UNUSEDSIGNAL */  // the place needs the block and the edges only
  function automatic tag_t decode(sad_beat_t beat, block_coord_t last_x, block_coord_t last_y);
    tag_t tag;
    block_coord_t odd_x;
    block_coord_t odd_y;
    block_coord_t left_odd_x;
    block_coord_t right_odd_x;
    block_coord_t top_odd_y;
    block_coord_t bottom_odd_y;
    block_coord_t bottom_row;
    logic last_column;
    logic last_row;
    odd_x = {beat.bx[BlockCoordWidth-1:1], 1'b1};
    odd_y = {beat.by[BlockCoordWidth-1:1], 1'b1};
    left_odd_x = {beat.bx[BlockCoordWidth-1:2], 2'b01};
    right_odd_x = {beat.bx[BlockCoordWidth-1:2], 2'b11};
    top_odd_y = {beat.by[BlockCoordWidth-1:2], 2'b01};
    bottom_odd_y = {beat.by[BlockCoordWidth-1:2], 2'b11};
    bottom_row = {beat.by[BlockCoordWidth-1:2], 2'b10};
    last_column = (beat.bx[1:0] == 2'b11) || (beat.bx == last_x);
    last_row = beat.by[0] || (beat.by == last_y);
    tag.valid = 1'b1;
    tag.first = beat.first;
    tag.last = beat.last;
    tag.slot = beat.slot;
    tag.member = member_id_t'(beat.member);
    tag.record_addr = beat.record_addr;
    tag.job_last = beat.job_last;
    tag.pass_last = beat.pass_last;
    tag.area_x = beat.bx[BlockCoordWidth-1:2];
    tag.area_y = beat.by[BlockCoordWidth-1:2];
    tag.top = !beat.by[1];
    tag.right = beat.bx[1];
    tag.block = {beat.bx[0], beat.by[0]};
    tag.complete = (odd_x <= last_x) && (odd_y <= last_y);
    tag.quad_close = tag.complete && (tag.block == 2'd3);
    tag.left_complete = (left_odd_x <= last_x) && (odd_y <= last_y);
    tag.close = last_column && last_row;
    tag.record_close = tag.close && (beat.by[1] || bottom_row > last_y);
    tag.wide = (right_odd_x <= last_x && top_odd_y <= last_y) ||
        (left_odd_x <= last_x && bottom_odd_y <= last_y);
    return tag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Area counts of each slot for the record address, refreshed every cycle from the
  // job table, which is fixed while a job runs
  geometry_t [JobSlots-1:0] geometry_q;
  logic [JobSlots-1:0][8:0] blocks_x_q;
  logic [JobSlots-1:0][7:0] blocks_y_q;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < JobSlots; slot++) begin
      logic [12:0] slot_width_last;
      logic [11:0] slot_height_last;
      slot_width_last  = job_table_i[slot].job.width - 13'd1;
      slot_height_last = job_table_i[slot].job.height - 12'd1;
      blocks_x_q[slot] <= 9'(slot_width_last >> 4) + 9'd1;
      blocks_y_q[slot] <= 8'(slot_height_last >> 4) + 8'd1;
      geometry_q[slot].areas_x <= (AreaCoordWidth + 1)'(slot_width_last >> 6) + 1'b1;
      geometry_q[slot].blocks <= 16'(blocks_x_q[slot]) * 16'(blocks_y_q[slot]);
    end
  end

  assign geometry_o = geometry_q;

  // Stage 0: accepted beat and its place
  logic accept;
  logic [12:0] width_last;
  logic [11:0] height_last;
  tag_t in_tag;

  assign accept = sad_valid_i && job_aggregate_i[sad_i.slot] && !abort_i;
  assign width_last = job_table_i[sad_i.slot].job.width - 13'd1;
  assign height_last = job_table_i[sad_i.slot].job.height - 12'd1;
  assign in_tag = decode(
      sad_i, BlockCoordWidth'(width_last >> 4), BlockCoordWidth'(height_last >> 4)
  );
  assign arrive_o = accept && sad_i.first && in_tag.record_close;
  assign arrive_wide_o = arrive_o && in_tag.wide;

  typedef struct packed {
    mv_t cost_pred;
    mv_t region;
    logic [6:0] refine_x;
    logic [4:0] refine_y;
    mv_t vector;
    logic [3:0] lanes;
    sad16_t [3:0] sad;
  } beat_data_t;

  tag_t s0_tag_q;
  beat_data_t s0_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_tag_q <= '0;
    end else begin
      s0_tag_q <= in_tag;
      s0_tag_q.valid <= accept;
    end
  end

  assign reserve_o = s0_tag_q.valid && s0_tag_q.first && s0_tag_q.record_close;
  assign reserve_wide_o = reserve_o && s0_tag_q.wide;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s0_beat_q <= '{
          cost_pred: sad_i.cost_pred,
          region: sad_i.region,
          refine_x: sad_i.refine_x,
          refine_y: sad_i.refine_y,
          vector: sad_i.vector,
          lanes: sad_i.lanes,
          sad: sad_i.sad
      };
    end
  end

  // Stage 1: region corners, lane vectors, words per map row
  tag_t s1_tag_q;
  rect_t s1_region_q;
  mv_comp_t [Lanes-1:0] s1_x_q;
  mv_comp_t s1_y_q;
  logic [Lanes-1:0] s1_lanes_q;
  sad16_t [Lanes-1:0] s1_sad_q;
  mv_t s1_pred_q;
  logic [GroupWidth-1:0] s1_groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_tag_q <= '0;
    end else begin
      s1_tag_q <= s0_tag_q;
      s1_tag_q.valid <= s0_tag_q.valid && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_region_q.x0 <= s0_beat_q.region.x;
    s1_region_q.x1 <= s0_beat_q.region.x + mv_comp_t'({s0_beat_q.refine_x, 1'b0});
    s1_region_q.y0 <= s0_beat_q.region.y;
    s1_region_q.y1 <= s0_beat_q.region.y + mv_comp_t'({s0_beat_q.refine_y, 1'b0});
    for (int lane = 0; lane < Lanes; lane++) begin
      s1_x_q[lane] <= s0_beat_q.vector.x + mv_comp_t'(lane);
    end
    s1_y_q <= s0_beat_q.vector.y;
    s1_lanes_q <= s0_beat_q.lanes;
    s1_sad_q <= s0_beat_q.sad;
    s1_pred_q <= s0_beat_q.cost_pred;
    s1_groups_q <= GroupWidth'((8'(s0_beat_q.refine_x) + 8'd2) >> 1);
  end

  // Stage 2: quadrant state of each member. The first beat of a quadrant's first block
  // starts its map, the first beat of every later block narrows the intersection, and
  // the other beats read the state their block's first beat left.
  map_state_t [Members-1:0][NumMaps-1:0] state_q;
  map_state_t own_state;
  map_state_t left_state;
  map_state_t own_now;
  logic starts_map;

  assign own_state  = state_q[s1_tag_q.member][s1_tag_q.right];
  assign left_state = state_q[s1_tag_q.member][LeftMap];
  assign starts_map = s1_tag_q.first && (s1_tag_q.block == 2'd0);

  always_comb begin
    own_now = own_state;
    if (starts_map) begin
      own_now.rect = s1_region_q;
      own_now.origin.x = s1_region_q.x0;
      own_now.origin.y = s1_region_q.y0;
      own_now.pred = s1_pred_q;
    end else if (s1_tag_q.first) begin
      own_now.rect = overlap(own_state.rect, s1_region_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_tag_q.valid && s1_tag_q.first && s1_tag_q.complete) begin
      state_q[s1_tag_q.member][s1_tag_q.right] <= own_now;
    end
  end

  tag_t s2_tag_q;
  map_state_t s2_own_q;
  map_state_t s2_left_q;
  mv_comp_t [Lanes-1:0] s2_x_q;
  mv_comp_t s2_y_q;
  logic [Lanes-1:0][MvWidth-1:0] s2_abs_x_q;
  logic [MvWidth-1:0] s2_abs_y_q;
  logic [Lanes-1:0] s2_lanes_q;
  sad16_t [Lanes-1:0] s2_sad_q;
  logic [GroupWidth-1:0] s2_groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_tag_q <= '0;
    end else begin
      s2_tag_q <= s1_tag_q;
      s2_tag_q.valid <= s1_tag_q.valid && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_own_q <= own_now;
    s2_left_q <= left_state;
    s2_x_q <= s1_x_q;
    s2_y_q <= s1_y_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      s2_abs_x_q[lane] <= component_magnitude(s1_x_q[lane]);
    end
    s2_abs_y_q <= component_magnitude(s1_y_q);
    s2_lanes_q <= s1_lanes_q;
    s2_sad_q <= s1_sad_q;
    s2_groups_q <= s1_groups_q;
  end

  // Stage 3: lanes inside the intersections, offsets into the maps, magnitudes
  logic is_right_last;

  assign is_right_last = s2_tag_q.quad_close && s2_tag_q.right;

  tag_t s3_tag_q;
  logic [Lanes-1:0] s3_own_q;
  logic [Lanes-1:0] s3_half_q;
  logic [RowWidth-1:0] s3_own_row_q;
  logic [RowWidth-1:0] s3_left_row_q;
  logic [ColWidth-1:0] s3_own_col_q;
  logic [ColWidth-1:0] s3_left_col_q;
  mv_comp_t [Lanes-1:0] s3_x_q;
  mv_comp_t s3_y_q;
  magnitude_t [Lanes-1:0] s3_magnitude_q;
  sad16_t [Lanes-1:0] s3_sad_q;
  logic [GroupWidth-1:0] s3_groups_q;
  mv_t s3_own_pred_q;
  mv_t s3_left_pred_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_tag_q <= '0;
    end else begin
      s3_tag_q <= s2_tag_q;
      s3_tag_q.valid <= s2_tag_q.valid && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic own_in;
      own_in = s2_tag_q.complete && s2_lanes_q[lane] &&
          in_rect(s2_x_q[lane], s2_y_q, s2_own_q.rect);
      s3_own_q[lane] <= own_in;
      s3_half_q[lane] <= own_in && is_right_last && in_rect(s2_x_q[lane], s2_y_q, s2_left_q.rect);
      s3_x_q[lane] <= s2_x_q[lane] <<< 2;
      s3_magnitude_q[lane] <= (MagWidth'(s2_abs_x_q[lane]) + MagWidth'(s2_abs_y_q)) << 2;
    end
    s3_y_q <= s2_y_q <<< 2;
    s3_own_row_q <= RowWidth'(s2_y_q - s2_own_q.origin.y);
    s3_left_row_q <= RowWidth'(s2_y_q - s2_left_q.origin.y);
    s3_own_col_q <= ColWidth'(s2_x_q[0] - s2_own_q.origin.x);
    s3_left_col_q <= ColWidth'(s2_x_q[0] - s2_left_q.origin.x);
    s3_sad_q <= s2_sad_q;
    s3_groups_q <= s2_groups_q;
    s3_own_pred_q <= s2_own_q.pred;
    s3_left_pred_q <= s2_left_q.pred;
  end

  // Stage 4: row starts and lane columns
  tag_t s4_tag_q;
  logic [Lanes-1:0] s4_own_q;
  logic [Lanes-1:0] s4_half_q;
  logic [RowWordWidth-1:0] s4_own_row_q;
  logic [RowWordWidth-1:0] s4_left_row_q;
  logic [Lanes-1:0][ColWidth-1:0] s4_own_col_q;
  logic [Lanes-1:0][ColWidth-1:0] s4_left_col_q;
  mv_comp_t [Lanes-1:0] s4_x_q;
  mv_comp_t s4_y_q;
  magnitude_t [Lanes-1:0] s4_magnitude_q;
  sad16_t [Lanes-1:0] s4_sad_q;
  mv_t s4_own_pred_q;
  mv_t s4_left_pred_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_tag_q <= '0;
    end else begin
      s4_tag_q <= s3_tag_q;
      s4_tag_q.valid <= s3_tag_q.valid && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_own_q <= s3_own_q;
    s4_half_q <= s3_half_q;
    s4_own_row_q <= RowWordWidth'(s3_own_row_q) * RowWordWidth'(s3_groups_q);
    s4_left_row_q <= RowWordWidth'(s3_left_row_q) * RowWordWidth'(s3_groups_q);
    for (int lane = 0; lane < Lanes; lane++) begin
      s4_own_col_q[lane]  <= s3_own_col_q + ColWidth'(lane);
      s4_left_col_q[lane] <= s3_left_col_q + ColWidth'(lane);
    end
    s4_x_q <= s3_x_q;
    s4_y_q <= s3_y_q;
    s4_magnitude_q <= s3_magnitude_q;
    s4_sad_q <= s3_sad_q;
    s4_own_pred_q <= s3_own_pred_q;
    s4_left_pred_q <= s3_left_pred_q;
  end

  assign cost_slot_o = s4_tag_q.slot;
  assign cost_x_o = s4_x_q;
  assign cost_y_o = s4_y_q;
  assign own_pred_o = s4_own_pred_q;
  assign left_pred_o = s4_left_pred_q;

  // Stage 5: bank accesses. Lane l of a beat sits in bank (column + l) mod 4 of a map,
  // so the four lanes always use four different banks. A block outside every complete
  // quadrant has no lane in a map, and its rotation comes from a map state that may
  // never have been written. The empty lane test keeps its accesses off in simulation,
  // where that state is unknown.
  lane_t own_rotation;
  lane_t left_rotation;
  map_addr_t [Lanes-1:0] own_addr;
  map_addr_t [Lanes-1:0] left_addr;
  bank_op_t [Banks-1:0] own_op;
  bank_op_t [Banks-1:0] left_op;
  logic is_first_block;

  assign own_rotation   = s4_own_col_q[0][1:0];
  assign left_rotation  = s4_left_col_q[0][1:0];
  assign is_first_block = s4_tag_q.block == 2'd0;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      own_addr[lane] = MapAddrWidth'(s4_own_row_q +
                                     RowWordWidth'(s4_own_col_q[lane][ColWidth-1:2]));
      left_addr[lane] = MapAddrWidth'(s4_left_row_q +
                                      RowWordWidth'(s4_left_col_q[lane][ColWidth-1:2]));
    end
    for (int bank = 0; bank < Banks; bank++) begin
      lane_t own_lane;
      lane_t left_lane;
      own_lane = lane_t'(bank) - own_rotation;
      left_lane = lane_t'(bank) - left_rotation;
      own_op[bank].valid = s4_tag_q.valid && (s4_own_q != '0) && s4_own_q[own_lane];
      own_op[bank].write = 1'b1;
      own_op[bank].add = !is_first_block;
      own_op[bank].member = s4_tag_q.member;
      own_op[bank].addr = own_addr[own_lane];
      own_op[bank].sad = s4_sad_q[own_lane];
      left_op[bank].valid = s4_tag_q.valid && (s4_half_q != '0) && s4_half_q[left_lane];
      left_op[bank].write = 1'b0;
      left_op[bank].add = 1'b1;
      left_op[bank].member = s4_tag_q.member;
      left_op[bank].addr = left_addr[left_lane];
      left_op[bank].sad = '0;
    end
  end

  bank_op_t [NumMaps-1:0][Banks-1:0] s5_op_q;
  tag_t s5_tag_q;
  lanes_t s5_lanes_q;
  logic [Lanes-1:0] s5_half_q;
  magnitude_t [Lanes-1:0] s5_magnitude_q;
  lane_t s5_own_rotation_q;
  lane_t s5_left_rotation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_op_q  <= '0;
      s5_tag_q <= '0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        s5_op_q[LeftMap][bank] <= s4_tag_q.right ? left_op[bank] : own_op[bank];
        s5_op_q[RightMap][bank] <= own_op[bank];
        s5_op_q[LeftMap][bank].valid <= !abort_i &&
            (s4_tag_q.right ? left_op[bank].valid : own_op[bank].valid);
        s5_op_q[RightMap][bank].valid <= !abort_i && s4_tag_q.right && own_op[bank].valid;
      end
      s5_tag_q <= s4_tag_q;
      s5_tag_q.valid <= s4_tag_q.valid && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_lanes_q.active <= s4_own_q;
    s5_lanes_q.x <= s4_x_q;
    s5_lanes_q.y <= s4_y_q;
    s5_half_q <= s4_half_q;
    s5_magnitude_q <= s4_magnitude_q;
    s5_own_rotation_q <= own_rotation;
    s5_left_rotation_q <= left_rotation;
  end

  assign bank_op_o = s5_op_q;
  assign tag_o = s5_tag_q;
  assign lanes_o = s5_lanes_q;
  assign half_o = s5_half_q;
  assign magnitude_o = s5_magnitude_q;
  assign own_rotation_o = s5_own_rotation_q;
  assign left_rotation_o = s5_left_rotation_q;

  assign busy_o = s0_tag_q.valid || s1_tag_q.valid || s2_tag_q.valid || s3_tag_q.valid ||
      s4_tag_q.valid || s5_tag_q.valid;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertions samples the reset

  // A pass of an aggregating job has at most four members
  member_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> 32'(sad_i.member) < Members);

  // Lanes of a beat are contiguous from lane 0
  beat_lanes_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> sad_i.lanes[0] && ((sad_i.lanes + 1'b1) & sad_i.lanes) == '0);

  // ime's beat register can still hold a beat in the first cycle of an abort, which
  // accept drops
  // verilog_format: off
  no_beat_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i && $past(abort_i) |-> !sad_valid_i);
  // verilog_format: on

  abort_empties_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |=> !busy_o);

  // A right quadrant's close only reads the left map, which is complete by then
  for (genvar bank = 0; bank < Banks; bank++) begin : gen_left_read_only
    // verilog_format: off
    left_map_read_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s5_tag_q.valid && s5_tag_q.right && s5_op_q[LeftMap][bank].valid |->
        !s5_op_q[LeftMap][bank].write);
    // verilog_format: on
  end

  // The beats of a block are contiguous, so no beat of another block falls between
  // them and none is left without its block's first or last beat
  logic in_block_q;
  search_id_t block_search_q;
  member_t block_member_q;
  line_addr_t block_record_q;
  block_coord_t block_x_q;
  block_coord_t block_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_block_q <= 1'b0;
    end else if (abort_i) begin
      in_block_q <= 1'b0;
    end else if (accept) begin
      in_block_q <= !sad_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && sad_i.first) begin
      block_search_q <= sad_i.search;
      block_member_q <= sad_i.member;
      block_record_q <= sad_i.record_addr;
      block_x_q <= sad_i.bx;
      block_y_q <= sad_i.by;
    end
  end

  block_starts_with_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> sad_i.first == !in_block_q);

  // verilog_format: off
  block_beats_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !sad_i.first |->
      sad_i.search == block_search_q && sad_i.member == block_member_q &&
        sad_i.record_addr == block_record_q && sad_i.bx == block_x_q && sad_i.by == block_y_q);
  // verilog_format: on

  // Every active lane lies in its map, inside the quadrant's first region
  logic [ColWidth:0] refine_x_span;
  logic [RowWidth:0] refine_y_span;

  assign refine_x_span = (ColWidth + 1)'({job_table_i[s3_tag_q.slot].job.refine_x, 1'b0});
  assign refine_y_span = (RowWidth + 1)'({job_table_i[s3_tag_q.slot].job.refine_y, 1'b0});

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane_checks
    logic [ColWidth-1:0] own_col;
    logic [ColWidth-1:0] left_col;
    assign own_col = s3_own_col_q + ColWidth'(lane);
    assign left_col = s3_left_col_q + ColWidth'(lane);

    // verilog_format: off
    own_lane_in_map :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_tag_q.valid && s3_own_q[lane] |->
        (RowWidth + 1)'(s3_own_row_q) <= refine_y_span && !own_col[ColWidth-1] &&
        (ColWidth + 1)'(own_col) <= refine_x_span);

    half_lane_in_map :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_tag_q.valid && s3_half_q[lane] |->
        (RowWidth + 1)'(s3_left_row_q) <= refine_y_span && !left_col[ColWidth-1] &&
        (ColWidth + 1)'(left_col) <= refine_x_span);
    // verilog_format: on
  end

  for (genvar map = 0; map < NumMaps; map++) begin : gen_map_checks
    for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank_checks
      bank_addr_in_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        s5_op_q[map][bank].valid |-> 32'(s5_op_q[map][bank].addr) < MapDepth);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
