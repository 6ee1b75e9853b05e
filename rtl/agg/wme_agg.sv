// Partition aggregation. ime's 16x16 SADs of every refinement region are summed per
// search into one map per 32x32 quadrant, whose last block closes the quadrant and,
// on the right, the 64x32 candidates of the stripe. The top stripe of an area carries
// its 64x32 list to the bottom stripe, whose last walked block queues the area record
// for wdma. State is kept per member of the pass, at most four, and each pass walks
// every stripe from the top, so the next pass's members start clean. Beats have no
// ready, so ready_o lets ime start a search only while the queue has room for every
// record it may close.
module wme_agg #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the disable of the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input wme_pkg::job_entry_t  [wme_pkg::JobSlots-1:0] job_table_i,
    input logic                 [wme_pkg::JobSlots-1:0] job_aggregate_i,
    input wme_pkg::engine_cfg_t                         engine_cfg_i,

    // SAD stream from ime
    input  logic               sad_valid_i,
    input  wme_pkg::sad_beat_t sad_i,
    output logic               ready_o,

    // Area records to wdma
    output logic                  area_valid_o,
    input  logic                  area_ready_i,
    output wme_pkg::area_record_t area_o,

    input  logic abort_i,
    output logic idle_o
);

  import wme_pkg::*;
  import wme_agg_pkg::*;

  // A record whose area has no 64x32 top and no 32x64 left holds the 32x32 top left at
  // most and takes an order entry alone. Where the last area has one block column or
  // the last stripe one block row, such records close right behind the four of the area
  // before, and the order queue has four entries more for them.
  localparam int unsigned DataDepth = Cfg.AreaQueueDepth;
  localparam int unsigned OrderDepth = DataDepth + StartedSearches + 1;
  localparam int unsigned OrderCountWidth = $clog2(OrderDepth + 1);
  localparam int unsigned DataCountWidth = $clog2(DataDepth + 1);

  typedef logic [OrderCountWidth-1:0] order_count_t;
  typedef logic [DataCountWidth-1:0] data_count_t;

  // Decode, quadrant state and map addresses
  logic arrive;
  logic arrive_wide;
  logic reserve;
  logic reserve_wide;
  geometry_t [JobSlots-1:0] geometry;
  slot_t cost_slot;
  mv_comp_t [Lanes-1:0] cost_x;
  mv_comp_t cost_y;
  mv_t own_pred;
  mv_t left_pred;
  bank_op_t [NumMaps-1:0][Banks-1:0] bank_op;
  tag_t front_tag;
  lanes_t front_lanes;
  logic [Lanes-1:0] front_half;
  magnitude_t [Lanes-1:0] front_magnitude;
  lane_t own_rotation;
  lane_t left_rotation;
  logic front_busy;

  wme_agg_front u_front (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_i),
      .job_table_i(job_table_i),
      .job_aggregate_i(job_aggregate_i),
      .sad_valid_i(sad_valid_i),
      .sad_i(sad_i),
      .arrive_o(arrive),
      .arrive_wide_o(arrive_wide),
      .reserve_o(reserve),
      .reserve_wide_o(reserve_wide),
      .geometry_o(geometry),
      .cost_slot_o(cost_slot),
      .cost_x_o(cost_x),
      .cost_y_o(cost_y),
      .own_pred_o(own_pred),
      .left_pred_o(left_pred),
      .bank_op_o(bank_op),
      .tag_o(front_tag),
      .lanes_o(front_lanes),
      .half_o(front_half),
      .magnitude_o(front_magnitude),
      .own_rotation_o(own_rotation),
      .left_rotation_o(left_rotation),
      .busy_o(front_busy)
  );

  // Vector costs
  vector_cost_t [Lanes-1:0] own_cost;
  vector_cost_t [Lanes-1:0] left_cost;

  wme_agg_cost u_cost (
      .clk_i(clk_i),
      .job_table_i(job_table_i),
      .engine_cfg_i(engine_cfg_i),
      .slot_i(cost_slot),
      .x_i(cost_x),
      .y_i(cost_y),
      .own_pred_i(own_pred),
      .left_pred_i(left_pred),
      .own_cost_o(own_cost),
      .left_cost_o(left_cost)
  );

  // Quadrant maps
  entry_t [NumMaps-1:0][Banks-1:0] bank_value;
  logic   [NumMaps-1:0][Banks-1:0] bank_busy;

  for (genvar map = 0; map < NumMaps; map++) begin : gen_map
    for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
      wme_agg_bank u_bank (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .abort_i(abort_i),
          .op_i(bank_op[map][bank]),
          .value_o(bank_value[map][bank]),
          .busy_o(bank_busy[map][bank])
      );
    end
  end

  // Quadrant and 64x32 closes
  tag_t close_tag;
  lanes_t close_lanes;
  entry_t [Lanes-1:0] close_quad;
  area_result_t quad_result;
  list_t half_list;
  logic close_busy;

  wme_agg_close u_close (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_i),
      .tag_i(front_tag),
      .lanes_i(front_lanes),
      .half_i(front_half),
      .magnitude_i(front_magnitude),
      .own_rotation_i(own_rotation),
      .left_rotation_i(left_rotation),
      .value_i(bank_value),
      .own_cost_i(own_cost),
      .left_cost_i(left_cost),
      .tag_o(close_tag),
      .lanes_o(close_lanes),
      .quad_o(close_quad),
      .quad_result_o(quad_result),
      .list_o(half_list),
      .busy_o(close_busy)
  );

  // Area closes and records
  logic record_valid;
  area_record_t record;
  logic record_wide;
  logic area_busy;

  wme_agg_area #(
      .Cfg(Cfg)
  ) u_area (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_i),
      .geometry_i(geometry),
      .tag_i(close_tag),
      .lanes_i(close_lanes),
      .quad_i(close_quad),
      .quad_result_i(quad_result),
      .list_i(half_list),
      .record_valid_o(record_valid),
      .record_o(record),
      .record_wide_o(record_wide),
      .busy_o(area_busy)
  );

  // Record queue: order and data FIFOs and the output register behind them. The data
  // FIFO holds every data place, as a narrow record leaves the register's data unused.
  localparam int unsigned OrderFifoDepth = OrderDepth - 1;
  localparam int unsigned DataFifoDepth = DataDepth;

  queue_entry_t push_entry;
  logic order_push_ready;
  logic data_push_ready;
  logic order_valid;
  logic data_valid;
  logic fifo_pop;
  logic data_pop;
  logic [$clog2(OrderFifoDepth+1)-1:0] order_fifo_count;
  logic [$clog2(DataFifoDepth+1)-1:0] data_fifo_count;
  order_entry_t order_head;
  data_entry_t data_head;
  logic out_valid_q;
  queue_entry_t out_q;
  logic out_wide;
  logic pop;
  order_count_t queue_count;
  data_count_t wide_count;

  assign push_entry = compact_record(record, record_wide);

  wme_fifo #(
      .data_t(order_entry_t),
      .Depth (OrderFifoDepth)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(record_valid && !abort_i),
      .push_ready_o(order_push_ready),
      .push_data_i(push_entry.order),
      .pop_valid_o(order_valid),
      .pop_ready_i(fifo_pop),
      .pop_data_o(order_head),
      .count_o(order_fifo_count)
  );

  wme_fifo #(
      .data_t(data_entry_t),
      .Depth (DataFifoDepth)
  ) u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(record_valid && record_wide && !abort_i),
      .push_ready_o(data_push_ready),
      .push_data_i(push_entry.data),
      .pop_valid_o(data_valid),
      .pop_ready_i(data_pop),
      .pop_data_o(data_head),
      .count_o(data_fifo_count)
  );

  // The output register drops its record in the first cycle of an abort, where wdma
  // takes no record
  assign pop = out_valid_q && area_ready_i && !abort_i;
  assign fifo_pop = order_valid && (!out_valid_q || pop) && !abort_i;
  assign data_pop = fifo_pop && order_head.wide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (abort_i) begin
      out_valid_q <= 1'b0;
    end else if (fifo_pop) begin
      out_valid_q <= 1'b1;
    end else if (pop) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      out_q.order <= order_head;
      out_q.data  <= order_head.wide ? data_head : '0;
    end
  end

  assign area_valid_o = out_valid_q;
  assign area_o = expand_record(out_q);
  assign out_wide = out_valid_q && out_q.order.wide;
  assign queue_count = order_count_t'(order_fifo_count) + order_count_t'(out_valid_q);
  assign wide_count = data_count_t'(data_fifo_count) + data_count_t'(out_wide);

  // Reservations. A block that will write a record reserves its place with its first
  // beat, one cycle after the beat arrives, in the order queue and, for a wide record,
  // in the data queue. Ready keeps a place in both free for such a first beat arriving,
  // for the next one and for every search ime may have started before its first beat,
  // so no record ever waits. First beats of blocks that close no area do not count, so
  // that other passes never lower ready.
  order_count_t reserved_q;
  order_count_t reserved_next;
  order_count_t queue_next;
  data_count_t reserved_wide_q;
  data_count_t reserved_wide_next;
  data_count_t wide_next;
  logic order_room;
  logic data_room;
  logic ready_q;

  always_comb begin
    reserved_next = reserved_q + order_count_t'(reserve) - order_count_t'(record_valid);
    queue_next = queue_count + order_count_t'(record_valid) - order_count_t'(pop);
    reserved_wide_next = reserved_wide_q + data_count_t'(reserve_wide) -
        data_count_t'(record_valid && record_wide);
    wide_next = wide_count + data_count_t'(record_valid && record_wide) -
        data_count_t'(pop && out_q.order.wide);
    order_room = 32'(reserved_next) + 32'(queue_next) + 32'(arrive) + StartedSearches + 1 <=
        OrderDepth;
    data_room = 32'(reserved_wide_next) + 32'(wide_next) + 32'(arrive_wide) +
        StartedSearches + 1 <= DataDepth;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      reserved_wide_q <= '0;
      ready_q <= 1'b0;
    end else if (abort_i) begin
      reserved_q <= '0;
      reserved_wide_q <= '0;
      ready_q <= 1'b0;
    end else begin
      reserved_q <= reserved_next;
      reserved_wide_q <= reserved_wide_next;
      ready_q <= order_room && data_room;
    end
  end

  assign ready_o = ready_q;

  // Idle once no beat is in a stage, no record close is under way and the queue is
  // empty. Areas that wait for a later stripe hold state, but no work.
  assign idle_o = !front_busy && !(|bank_busy) && !close_busy && !area_busy &&
      (queue_count == '0) && (reserved_q == '0);

`ifndef SYNTHESIS
  initial begin
    if (DataDepth < StartedSearches + 2) begin
      $error("AreaQueueDepth must leave room for the searches ime can start");
    end
    if (VectorCostWidth > EntryWidth) begin
      $error("carried costs need a bit above the larger of a 32x32 SAD and a vector cost");
    end
  end

  area_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    area_valid_o && !area_ready_i |=> abort_i || area_valid_o && $stable(
      area_o
  ));

  area_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) area_valid_o |-> !$isunknown(area_o));

  // No back-pressure is ever needed: every record finds a place, and every record close
  // had reserved one when its block started
  logic push_ready;

  assign push_ready = order_push_ready && (data_push_ready || !record_wide);

  queue_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !abort_i && record_valid |-> push_ready && reserved_q != '0 &&
      (!record_wide || reserved_wide_q != '0));

  reservations_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(reserved_q) + 32'(queue_count) <= OrderDepth &&
      32'(reserved_wide_q) + 32'(wide_count) <= DataDepth);

  reserve_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserve |-> 32'(reserved_q) + 32'(queue_count) < OrderDepth &&
      (!reserve_wide || 32'(reserved_wide_q) + 32'(wide_count) < DataDepth));

  // A wide record takes its data entry from the head of the data FIFO
  data_with_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_pop |-> data_valid);

  idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !area_valid_o);

  // One cycle of abort leaves nothing in flight, also from a beat in its first cycle
  abort_leaves_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |=> idle_o);

  // The queue entries keep every bit of a record, so a record that is not wide has
  // nothing outside the 32x32 top left
  record_survives_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid |-> expand_record(compact_record(record, record_wide)) == record);
`endif

endmodule
