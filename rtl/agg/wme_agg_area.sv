// Area closes. The top stripe of an area leaves its 64x32 list and 32x32 results in a
// carried entry per area column and member. The bottom stripe reads the entry back,
// adds the bottom 32x32 SADs of the carried vectors as its quadrants close, and its
// last walked block builds the record at its search's record field. Per-member
// registers are read and written at one stage, in stream order.
module wme_agg_area #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input wme_agg_pkg::geometry_t [wme_pkg::JobSlots-1:0] geometry_i,

    // Beat at stage 17 with its block's results
    input wme_agg_pkg::tag_t                                  tag_i,
    input wme_agg_pkg::lanes_t                                lanes_i,
    input wme_agg_pkg::entry_t       [wme_agg_pkg::Lanes-1:0] quad_i,
    input wme_agg_pkg::area_result_t                          quad_result_i,
    input wme_agg_pkg::list_t                                 list_i,

    // Area record at stage 22, and whether it is wide
    output logic                  record_valid_o,
    output wme_pkg::area_record_t record_o,
    output logic                  record_wide_o,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_agg_pkg::*;

  localparam int unsigned FirstStage = 17;
  localparam int unsigned LastStage = 22;
  localparam int unsigned AreaColumns = (Cfg.MaxWidth + BlockSize * AreaBlocks - 1) /
      (BlockSize * AreaBlocks);
  localparam int unsigned ColumnWidth = (AreaColumns > 1) ? $clog2(AreaColumns) : 1;
  localparam int unsigned CarryDepth = Members << ColumnWidth;
  localparam int unsigned CarryAddrWidth = $clog2(CarryDepth);
  localparam int unsigned AreaRowWidth = 2 * AreaCoordWidth + 1;
  localparam int unsigned OffsetWidth = 17;

  typedef area_result_t [ListLength-1:0] candidates_t;

  // Sums of a carried vector: the 64x64 cost so far and the cost of the 32x64 half
  typedef struct packed {
    logic valid;
    area_cost_t full;
    area_cost_t side;
  } capture_t;

  // Cost bits 20:0 keep their release 1.1 place, and bits 22:21 follow the valid bits,
  // so an 8-bit record, whose costs stay below 2^21, is unchanged
  function automatic logic [RecordBits-1:0] pack_record(
      area_result_t [NumAreaPartitions-1:0] results);
    logic [RecordBits-1:0] data;
    data = '0;
    for (int part = 0; part < NumAreaPartitions; part++) begin
      if (results[part].valid) begin
        data[part*VectorBits+:VectorBits] = results[part].vector;
        data[CostBase+part*LowCostWidth+:LowCostWidth] = results[part].cost[LowCostWidth-1:0];
        data[ValidBase+part] = 1'b1;
        data[HighCostBase+part*HighCostWidth+:HighCostWidth] =
            results[part].cost[AreaCostWidth-1:LowCostWidth];
      end
    end
    return data;
  endfunction

  // Tags of stages 18 to 22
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

  // Stage 17: left quadrant results, carried entry write and read
  area_result_t [Members-1:0] left_result_q;
  area_result_t left_now;
  area_result_t left_part;
  logic left_last;
  logic right_last;
  list_count_t list_count;
  carry_t carry_write_data;
  logic carry_write;
  logic carry_read;
  logic [CarryAddrWidth-1:0] carry_addr;
  carry_t carry_read_data;

  assign left_last  = tag_i.quad_close && !tag_i.right;
  assign right_last = tag_i.quad_close && tag_i.right;
  assign left_now   = left_last ? quad_result_i : left_result_q[tag_i.member];
  assign left_part  = tag_i.left_complete ? left_now : '0;

  always_ff @(posedge clk_i) begin
    if (tag_i.valid && tag_i.last && left_last) left_result_q[tag_i.member] <= quad_result_i;
  end

  always_comb begin
    list_count = '0;
    for (int place = 0; place < ListLength; place++) begin
      list_count = list_count + CountWidth'(list_i[place].valid);
    end
    if (!right_last) list_count = '0;
    carry_write_data.count = list_count;
    for (int place = 0; place < ListLength; place++) begin
      carry_write_data.list[place].vector = key_vector(list_i[place].key);
      carry_write_data.list[place].cost = half_cost_t'(key_cost(list_i[place].key));
      carry_write_data.list[place].left_cost = quad_cost_t'(list_i[place].left_cost);
      carry_write_data.list[place].right_cost = quad_cost_t'(list_i[place].right_cost);
    end
    carry_write_data.top_left  = left_part;
    carry_write_data.top_right = right_last ? quad_result_i : '0;
  end

  // A top stripe writes its entry with its last beat. A bottom stripe's block that
  // needs it reads with its first beat, at least one beat after the write.
  assign carry_write = tag_i.valid && tag_i.last && tag_i.top && tag_i.close;
  assign carry_read = tag_i.valid && tag_i.first && !tag_i.top &&
      (tag_i.quad_close || tag_i.record_close);
  assign carry_addr = {tag_i.member, ColumnWidth'(tag_i.area_x)};

  wme_ram_1r1w #(
      .Depth(CarryDepth),
      .Width($bits(carry_t))
  ) u_carry_ram (
      .clk_i(clk_i),
      .read_enable_i(carry_read),
      .read_addr_i(carry_addr),
      .read_data_o(carry_read_data),
      .write_enable_i(carry_write),
      .write_addr_i(carry_addr),
      .write_data_i(carry_write_data)
  );

  lanes_t lanes_q;
  entry_t [Lanes-1:0] quad_q;
  logic carry_read_q;
  area_result_t [2:0] bottom_q;

  always_ff @(posedge clk_i) begin
    lanes_q <= lanes_i;
    quad_q <= quad_i;
    carry_read_q <= carry_read;
    bottom_q[0] <= (right_last && !tag_i.top) ? key_result(list_i[0].valid, list_i[0].key) : '0;
    bottom_q[1] <= !tag_i.top ? left_part : '0;
    bottom_q[2] <= (right_last && !tag_i.top) ? quad_result_i : '0;
  end

  // Stage 18: the carried entry of the block. A top stripe's record close takes the
  // entry it has just written.
  carry_t entry_q;
  carry_t entry;

  assign entry = carry_read_q ? carry_read_data : entry_q;

  always_ff @(posedge clk_i) begin
    if (carry_write && tag_i.record_close) entry_q <= carry_write_data;
    else if (carry_read_q) entry_q <= carry_read_data;
  end

  // Carried vectors among the lanes of a bottom quadrant's last block
  logic capture_stream;
  logic [ListLength-1:0] hit_any;
  entry_t [ListLength-1:0] hit_sad;

  assign capture_stream = tag_q[18].valid && !tag_q[18].top && tag_q[18].quad_close;

  always_comb begin
    for (int place = 0; place < ListLength; place++) begin
      hit_any[place] = 1'b0;
      hit_sad[place] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (capture_stream && lanes_q.active[lane] && (CountWidth'(place) < entry.count) &&
            entry.list[place].vector.x == lanes_q.x[lane] &&
            entry.list[place].vector.y == lanes_q.y) begin
          hit_any[place] = 1'b1;
          hit_sad[place] = hit_sad[place] | quad_q[lane];
        end
      end
    end
  end

  logic [ListLength-1:0] hit_any_q;
  entry_t [ListLength-1:0] hit_sad_q;
  carried_t [ListLength-1:0] carried_q;
  logic [ListLength-1:0] carried_valid_q;
  logic [ListLength-1:0][MvWidth-1:0] abs_x_q;
  logic [ListLength-1:0][MvWidth-1:0] abs_y_q;
  area_result_t [LastStage:19][2:0] top_q;
  area_result_t [LastStage:19][2:0] bottom_stage_q;
  line_addr_t [LastStage:19] base_q;
  logic [AreaRowWidth-1:0] area_row_q;
  logic [15:0] blocks_q;

  always_ff @(posedge clk_i) begin
    hit_any_q <= hit_any;
    hit_sad_q <= hit_sad;
    carried_q <= entry.list;
    for (int place = 0; place < ListLength; place++) begin
      carried_valid_q[place] <= CountWidth'(place) < entry.count;
      abs_x_q[place] <= component_magnitude(entry.list[place].vector.x);
      abs_y_q[place] <= component_magnitude(entry.list[place].vector.y);
    end
    top_q[19][0].valid <= entry.count != '0;
    top_q[19][0].cost <= AreaCostWidth'(entry.list[0].cost);
    top_q[19][0].vector <= entry.list[0].vector;
    top_q[19][1] <= entry.top_left;
    top_q[19][2] <= entry.top_right;
    bottom_stage_q[19] <= bottom_q;
    base_q[19] <= tag_q[18].record_addr;
    for (int stage = 20; stage <= LastStage; stage++) begin
      top_q[stage] <= top_q[stage-1];
      bottom_stage_q[stage] <= bottom_stage_q[stage-1];
      base_q[stage] <= base_q[stage-1];
    end
    area_row_q <= AreaRowWidth'(tag_q[18].area_y) *
        AreaRowWidth'(geometry_i[tag_q[18].slot].areas_x);
    blocks_q <= geometry_i[tag_q[18].slot].blocks;
  end

  // Stage 19: sums of the captured vectors. The bottom-left close adds its SAD to the
  // 64x32 top cost and to the left 32x64 base. The bottom-right close adds its SAD to
  // what the bottom-left close left and to the right 32x64 base.
  capture_t [Members-1:0][ListLength-1:0] bottom_left_q;
  capture_t [ListLength-1:0] capture_q;
  magnitude_t [ListLength-1:0] magnitude_q;
  logic [AreaRowWidth:0] area_index_q;
  logic [15:0] offset_blocks_q;

  always_ff @(posedge clk_i) begin
    if (tag_q[19].valid && !tag_q[19].top && tag_q[19].quad_close) begin
      for (int place = 0; place < ListLength; place++) begin
        if (tag_q[19].first || hit_any_q[place]) begin
          area_cost_t full_base;
          area_cost_t side_base;
          full_base = tag_q[19].right ? bottom_left_q[tag_q[19].member][place].full :
              AreaCostWidth'(carried_q[place].cost);
          side_base = AreaCostWidth'(tag_q[19].right ? carried_q[place].right_cost :
                                                       carried_q[place].left_cost);
          capture_q[place].valid <= hit_any_q[place];
          capture_q[place].full  <= full_base + AreaCostWidth'(hit_sad_q[place]);
          capture_q[place].side  <= side_base + AreaCostWidth'(hit_sad_q[place]);
        end
      end
    end
  end

  mv_t  [ListLength-1:0] carried_vector_q;
  logic [ListLength-1:0] carried_valid_stage_q;

  always_ff @(posedge clk_i) begin
    for (int place = 0; place < ListLength; place++) begin
      magnitude_q[place] <= MagWidth'(abs_x_q[place]) + MagWidth'(abs_y_q[place]);
      carried_vector_q[place] <= carried_q[place].vector;
    end
    carried_valid_stage_q <= carried_valid_q;
    area_index_q <= (AreaRowWidth + 1)'(area_row_q) + (AreaRowWidth + 1)'(tag_q[19].area_x);
    offset_blocks_q <= blocks_q;
  end

  // Stage 20: the bottom-left close keeps its sums per member, and the bottom-right
  // close forms the 64x64, 32x64 left and 32x64 right candidates
  logic bottom_right;
  candidates_t [2:0] candidates;

  assign bottom_right = tag_q[20].valid && !tag_q[20].top && tag_q[20].quad_close &&
      tag_q[20].right;

  always_ff @(posedge clk_i) begin
    if (tag_q[20].valid && tag_q[20].last && !tag_q[20].top && tag_q[20].quad_close &&
        !tag_q[20].right) begin
      bottom_left_q[tag_q[20].member] <= capture_q;
    end
  end

  always_comb begin
    for (int place = 0; place < ListLength; place++) begin
      logic left_valid;
      left_valid = bottom_left_q[tag_q[20].member][place].valid;
      candidates[0][place].valid = bottom_right && carried_valid_stage_q[place] &&
          capture_q[place].valid && left_valid;
      candidates[0][place].cost = capture_q[place].full;
      candidates[1][place].valid = bottom_right && carried_valid_stage_q[place] && left_valid;
      candidates[1][place].cost = bottom_left_q[tag_q[20].member][place].side;
      candidates[2][place].valid = bottom_right && carried_valid_stage_q[place] &&
          capture_q[place].valid;
      candidates[2][place].cost = capture_q[place].side;
      for (int part = 0; part < 3; part++) candidates[part][place].vector = carried_vector_q[place];
    end
  end

  // Least key of each partition over the carried vectors, in two compare stages
  logic [2:0][1:0] pair_valid_q;
  area_key_t [2:0][1:0] pair_key_q;
  logic [OffsetWidth-1:0] offset_q;

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < 3; part++) begin
      for (int pair = 0; pair < 2; pair++) begin
        area_result_t low;
        area_result_t high;
        area_key_t low_key;
        area_key_t high_key;
        low = candidates[part][2*pair];
        high = candidates[part][2*pair+1];
        low_key = area_key(low.cost, magnitude_q[2*pair], low.vector);
        high_key = area_key(high.cost, magnitude_q[2*pair+1], high.vector);
        pair_valid_q[part][pair] <= low.valid || high.valid;
        pair_key_q[part][pair] <= key_before(
            high.valid, high_key, low.valid, low_key
        ) ? high_key : low_key;
      end
    end
    offset_q <= OffsetWidth'(offset_blocks_q) + OffsetWidth'(area_index_q);
  end

  area_result_t [2:0] carried_best_q;
  line_addr_t line_q;

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < 3; part++) begin
      logic take_high;
      take_high = key_before(pair_valid_q[part][1], pair_key_q[part][1], pair_valid_q[part][0],
                             pair_key_q[part][0]);
      carried_best_q[part] <= key_result(
          pair_valid_q[part][0] || pair_valid_q[part][1],
          take_high ? pair_key_q[part][1] : pair_key_q[part][0]
      );
    end
    line_q <= base_q[21] + line_addr_t'(offset_q);
  end

  // Stage 22: the record
  area_result_t [NumAreaPartitions-1:0] results;

  always_comb begin
    results[Area64x64] = carried_best_q[0];
    results[Area64x32Top] = top_q[LastStage][0];
    results[Area64x32Bottom] = bottom_stage_q[LastStage][0];
    results[Area32x64Left] = carried_best_q[1];
    results[Area32x64Right] = carried_best_q[2];
    results[Area32x32TopLeft] = top_q[LastStage][1];
    results[Area32x32TopRight] = top_q[LastStage][2];
    results[Area32x32BottomLeft] = bottom_stage_q[LastStage][1];
    results[Area32x32BottomRight] = bottom_stage_q[LastStage][2];
  end

  logic record_close_valid;
  member_id_t record_close_member;
  area_coord_t record_close_area_x;
  area_coord_t record_close_area_y;

  assign record_close_valid = tag_q[LastStage].valid && tag_q[LastStage].last &&
      tag_q[LastStage].record_close;
  assign record_close_member = tag_q[LastStage].member;
  assign record_close_area_x = tag_q[LastStage].area_x;
  assign record_close_area_y = tag_q[LastStage].area_y;

  assign record_valid_o = record_close_valid;
  assign record_o.slot = tag_q[LastStage].slot;
  assign record_o.addr = addr_t'({line_q, 6'b0});
  assign record_o.data = pack_record(results);
  assign record_o.last = tag_q[LastStage].job_last;
  assign record_wide_o = tag_q[LastStage].wide;

  always_comb begin
    busy_o = 1'b0;
    for (int stage = FirstStage + 1; stage <= LastStage; stage++) begin
      if (tag_q[stage].valid) busy_o = 1'b1;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertions samples the reset

  // A block reads or writes the carried entry, never both in one cycle
  carry_read_write_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(carry_read && carry_write));

  // Each area's top stripe closes once before its bottom stripe reads the entry, and
  // its record is written once
  logic [Members-1:0][AreaColumns-1:0] top_closed_q;
  logic [ColumnWidth-1:0] column;

  assign column = ColumnWidth'(tag_i.area_x);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_closed_q <= '0;
    end else if (abort_i) begin
      top_closed_q <= '0;
    end else if (tag_i.valid && tag_i.last && tag_i.close) begin
      top_closed_q[tag_i.member][column] <= tag_i.top && !tag_i.record_close;
    end
  end

  one_top_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    carry_write |-> !top_closed_q[tag_i.member][column]);

  bottom_reads_written_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    carry_read |-> top_closed_q[tag_i.member][column]);

  // verilog_format: off
  bottom_close_after_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_i.valid && tag_i.last && tag_i.close && !tag_i.top |->
      top_closed_q[tag_i.member][column]);
  // verilog_format: on

  // Records of a member close in area order within a pass, each once. The pass's last
  // record closes after every other record of the pass.
  logic [Members-1:0] closed_valid_q;
  logic [Members-1:0][2*AreaCoordWidth-1:0] closed_area_q;
  logic pass_end;

  assign pass_end = record_close_valid && tag_q[LastStage].pass_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_valid_q <= '0;
    end else if (abort_i || pass_end) begin
      closed_valid_q <= '0;
    end else if (record_close_valid) begin
      closed_valid_q[record_close_member] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_close_valid) begin
      closed_area_q[record_close_member] <= {record_close_area_y, record_close_area_x};
    end
  end

  // verilog_format: off
  record_once_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_close_valid && closed_valid_q[record_close_member] |->
      {record_close_area_y, record_close_area_x} > closed_area_q[record_close_member]);
  // verilog_format: on

  // Carried costs fit their narrowed fields
  for (genvar place = 0; place < ListLength; place++) begin : gen_carry_checks
    // verilog_format: off
    carried_costs_fit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      carry_write && CountWidth'(place) < carry_write_data.count |->
        32'(key_cost(list_i[place].key)) < 2 ** HalfCostWidth &&
        32'(list_i[place].left_cost) < 2 ** QuadCostWidth &&
        32'(list_i[place].right_cost) < 2 ** QuadCostWidth);
    // verilog_format: on
  end

  // Every cost stays within the bits its area can reach
  for (genvar part = 0; part < NumAreaPartitions; part++) begin : gen_cost_checks
    localparam int unsigned Limit = (part == int'(Area64x64)) ? 2 ** AreaCostWidth :
        (part < int'(Area32x32TopLeft)) ? 2 ** HalfCostWidth : 2 ** QuadCostWidth;

    // verilog_format: off
    result_cost_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o && results[part].valid |-> 32'(results[part].cost) < Limit);
    // verilog_format: on
  end

  // Reported vectors are integer vectors in quarter pel
  for (genvar part = 0; part < NumAreaPartitions; part++) begin : gen_part_checks
    integer_vector :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o && results[part].valid |->
        results[part].vector.x[1:0] == 2'b00 && results[part].vector.y[1:0] == 2'b00);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
