// Bi-prediction and record packing. A list-0 result with bi_hold set is held until the
// list-1 search of its index; a list-1 result with bi_pair set is averaged with the
// held prediction, scored against the current block with both vector costs, and
// every result is packed into a 64-byte record for wdma. The pipeline has three stages
// that move together whenever the record register is free, so one result a cycle can
// pass. Vector costs are scaled by the lambda of each result's own job, so no table
// is loaded and a new job's first result is accepted like any other.
module wme_bip #(
    /* verilator lint_off UNUSEDPARAM */  // common parameter of the search units
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the disable of the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the cost table is used here
    input wme_pkg::engine_cfg_t engine_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Refined results from fme
    input  logic                 fme_result_valid_i,
    output logic                 fme_result_ready_o,
    input  wme_pkg::fme_result_t fme_result_i,

    // Records to wdma
    output logic             record_valid_o,
    input  logic             record_ready_i,
    output wme_pkg::record_t record_o,

    input  logic abort_i,
    output logic idle_o
);

  import wme_pkg::*;

  localparam int unsigned SadWidth = Sad16Width;
  localparam int unsigned RowSumWidth = SampleWidth + $clog2(BlockSize);
  localparam int unsigned VectorBits = 32;
  localparam int unsigned CostBase = NumPartitions * VectorBits;
  localparam int unsigned BiCostBase = CostBase + NumPartitions * CostWidth;
  localparam int unsigned BiValidBit = BiCostBase + CostWidth;
  localparam int unsigned FracBit = BiValidBit + 1;
  localparam int unsigned BlockIndexShift = 6;
  localparam int unsigned EntrySumWidth = TableWidth + 1;
  localparam int unsigned ScaledWidth = LambdaCostWidth + 1;

  typedef logic [EntrySumWidth-1:0] entry_sum_t;

  // (lambda * entry_x + lambda * entry_y + 8) >> 4, with one multiply. The sum of two
  // products fits ScaledWidth bits, so this equals vector_cost of the two products.
  function automatic cost_t scaled_cost(logic [LambdaWidth-1:0] lambda, entry_sum_t entries);
    logic [ScaledWidth-1:0] scaled;
    scaled = ScaledWidth'(lambda) * ScaledWidth'(entries) + ScaledWidth'(8);
    return CostWidth'(scaled >> 4);
  endfunction

  function automatic entry_sum_t entry_sum(
      logic [CostTableEntries-1:0][TableWidth-1:0] table_entries, mv_t vector, mv_t pred);
    return EntrySumWidth'(table_entries[cost_index(vector.x, pred.x)]) +
        EntrySumWidth'(table_entries[cost_index(vector.y, pred.y)]);
  endfunction

  // Held list-0 prediction
  typedef struct packed {
    slot_t slot;
    block_coord_t bx;
    block_coord_t by;
    mv_t vector;
    mv_t cost_pred;
    block_t pred;
  } held_t;

  // Per-stage bookkeeping
  typedef struct packed {
    slot_t slot;
    search_id_t search;
    ref_index_t index;
    pass_id_t pass;
    logic pass_last;
    mv_t [NumPartitions-1:0] best;
    cost_t [NumPartitions-1:0] cost;
    logic frac_enable;
    logic bi_valid;
    logic row_end;
    block_coord_t rows_done;
    logic last;
  } info_t;

  logic advance;
  logic accept;
  logic pipe_empty;

  held_t held_q;
  logic held_valid_q;
  logic bi_now;
  logic hold_now;

  logic stage1_valid_q;
  info_t stage1_info_q;
  pixel_t [BlockSize-1:0][BlockSize-1:0] stage1_diff_q;
  entry_sum_t [1:0] stage1_entries_q;
  logic [LambdaWidth-1:0] stage1_lambda_q;
  addr_t stage1_base_q;
  addr_t stage1_offset_q;

  logic stage2_valid_q;
  info_t stage2_info_q;
  logic [BlockSize-1:0][RowSumWidth-1:0] stage2_row_sum_q;
  cost_t [1:0] stage2_mv_cost_q;
  addr_t stage2_addr_q;

  logic record_valid_q;
  record_t record_q;

  assign pipe_empty = !stage1_valid_q && !stage2_valid_q && !record_valid_q;
  assign advance = !record_valid_q || record_ready_i;

  assign fme_result_ready_o = !abort_i && advance;
  assign accept = fme_result_valid_i && fme_result_ready_o;
  assign bi_now = fme_result_i.search.bi_pair && held_valid_q;
  assign hold_now = fme_result_i.search.bi_hold;

  // Held list-0 result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (abort_i) begin
      held_valid_q <= 1'b0;
    end else if (accept && (hold_now || fme_result_i.search.bi_pair)) begin
      held_valid_q <= hold_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && hold_now) begin
      held_q.slot <= fme_result_i.search.slot;
      held_q.bx <= fme_result_i.search.bx;
      held_q.by <= fme_result_i.search.by;
      held_q.vector <= fme_result_i.best[Part16x16];
      held_q.cost_pred <= fme_result_i.cost_pred;
      held_q.pred <= fme_result_i.pred;
    end
  end

  // Stage 1: average, difference, table look-ups, address terms
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else if (abort_i) begin
      stage1_valid_q <= 1'b0;
    end else if (advance) begin
      stage1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && accept) begin
      stage1_info_q.slot <= fme_result_i.search.slot;
      stage1_info_q.search <= fme_result_i.search.search;
      stage1_info_q.index <= fme_result_i.search.index;
      stage1_info_q.pass <= fme_result_i.search.pass;
      stage1_info_q.pass_last <= fme_result_i.search.pass_last;
      stage1_info_q.best <= fme_result_i.best;
      stage1_info_q.cost <= fme_result_i.cost;
      stage1_info_q.frac_enable <= job_table_i[fme_result_i.search.slot].job.frac_enable;
      stage1_info_q.bi_valid <= bi_now;
      stage1_info_q.row_end <= fme_result_i.search.row_end;
      stage1_info_q.rows_done <= fme_result_i.search.rows_done;
      stage1_info_q.last <= fme_result_i.search.last;
      for (int row = 0; row < BlockSize; row++) begin
        for (int col = 0; col < BlockSize; col++) begin
          pixel_t average;
          pixel_t current;
          logic [SampleWidth:0] sum;
          sum = (SampleWidth + 1)'(held_q.pred[row][col]) +
              (SampleWidth + 1)'(fme_result_i.pred[row][col]) + 1'b1;
          average = pixel_t'(sum >> 1);
          current = fme_result_i.cur[row][col];
          stage1_diff_q[row][col] <= (current > average) ? current - average : average - current;
        end
      end
      stage1_entries_q[0] <= entry_sum(engine_cfg_i.cost_table, held_q.vector, held_q.cost_pred);
      stage1_entries_q[1] <= entry_sum(
          engine_cfg_i.cost_table, fme_result_i.best[Part16x16], fme_result_i.cost_pred
      );
      stage1_lambda_q <= job_table_i[fme_result_i.search.slot].job.lambda;
      stage1_base_q <= addr_t'(fme_result_i.search.record_addr) << BlockIndexShift;
      stage1_offset_q <= addr_t'(fme_result_i.search.block_index) << BlockIndexShift;
    end
  end

  // Stage 2: row sums, vector costs, record address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else if (abort_i) begin
      stage2_valid_q <= 1'b0;
    end else if (advance) begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && stage1_valid_q) begin
      stage2_info_q <= stage1_info_q;
      for (int row = 0; row < BlockSize; row++) begin
        logic [RowSumWidth-1:0] row_sum;
        row_sum = '0;
        for (int col = 0; col < BlockSize; col++) begin
          row_sum = row_sum + RowSumWidth'(stage1_diff_q[row][col]);
        end
        stage2_row_sum_q[row] <= row_sum;
      end
      stage2_mv_cost_q[0] <= scaled_cost(stage1_lambda_q, stage1_entries_q[0]);
      stage2_mv_cost_q[1] <= scaled_cost(stage1_lambda_q, stage1_entries_q[1]);
      stage2_addr_q <= stage1_base_q + stage1_offset_q;
    end
  end

  // Stage 3: bi cost and record packing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
    end else if (abort_i) begin
      record_valid_q <= 1'b0;
    end else if (advance) begin
      record_valid_q <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && stage2_valid_q) begin
      logic [SadWidth-1:0] sad;
      cost_t bi_cost;
      logic [RecordBits-1:0] data;
      sad = '0;
      for (int row = 0; row < BlockSize; row++) begin
        sad = sad + SadWidth'(stage2_row_sum_q[row]);
      end
      bi_cost = stage2_info_q.bi_valid ?
          CostWidth'(sad) + stage2_mv_cost_q[0] + stage2_mv_cost_q[1] : '0;

      data = '0;
      for (int part = 0; part < NumPartitions; part++) begin
        data[VectorBits*part+:MvWidth] = stage2_info_q.best[part].x;
        data[VectorBits*part+MvWidth+:MvWidth] = stage2_info_q.best[part].y;
        data[CostBase+CostWidth*part+:CostWidth] = stage2_info_q.cost[part];
      end
      data[BiCostBase+:CostWidth] = bi_cost;
      data[BiValidBit] = stage2_info_q.bi_valid;
      data[FracBit] = stage2_info_q.frac_enable;

      record_q.slot <= stage2_info_q.slot;
      record_q.index <= stage2_info_q.index;
      record_q.pass <= stage2_info_q.pass;
      record_q.pass_last <= stage2_info_q.pass_last;
      record_q.search <= stage2_info_q.search;
      record_q.addr <= stage2_addr_q;
      record_q.data <= data;
      record_q.cost16 <= stage2_info_q.cost[Part16x16];
      record_q.bi_valid <= stage2_info_q.bi_valid;
      record_q.bi_cost <= bi_cost;
      record_q.row_end <= stage2_info_q.row_end;
      record_q.rows_done <= stage2_info_q.rows_done;
      record_q.last <= stage2_info_q.last;
    end
  end

  assign record_valid_o = record_valid_q;
  assign record_o = record_q;
  assign idle_o = pipe_empty && !held_valid_q;

`ifndef SYNTHESIS
  record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o && !record_ready_i && !abort_i |=> abort_i || record_valid_o);
  record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o && !record_ready_i && !abort_i |=> abort_i || $stable(
      record_o
  ));
  input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fme_result_valid_i |-> !$isunknown(
      fme_result_i.search
  ));
  list1_has_list0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && fme_result_i.search.bi_pair |-> held_valid_q &&
      held_q.slot == fme_result_i.search.slot && held_q.bx == fme_result_i.search.bx &&
      held_q.by == fme_result_i.search.by);

  // The pair is list 0 and list 1 of one picture and reference index
  ref_index_t held_index_q;
  logic held_picture_q;

  always_ff @(posedge clk_i) begin
    if (accept && hold_now) begin
      held_index_q <= fme_result_i.search.index;
      held_picture_q <= fme_result_i.search.search[1];
    end
  end

  hold_on_list0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && fme_result_i.search.bi_hold |-> !fme_result_i.search.search[0]);
  pair_on_list1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && fme_result_i.search.bi_pair |-> fme_result_i.search.search[0]);
  pair_of_held_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && fme_result_i.search.bi_pair |->
      held_index_q == fme_result_i.search.index &&
      held_picture_q == fme_result_i.search.search[1]);

  no_ready_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !fme_result_ready_o);

  // 10-bit sums: a row of differences at most 16 * 1023, and a bi cost below 2^19 (a
  // SAD below 2^18 and two vector costs below 2^17), so the cost field holds it
  for (genvar row = 0; row < BlockSize; row++) begin : gen_row_checks
    row_sum_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage2_valid_q && !$isunknown(stage2_row_sum_q[row]) |->
        32'(stage2_row_sum_q[row]) <= BlockSize * (2 ** SampleWidth - 1));
  end

  bi_cost_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_q && record_q.bi_valid && !$isunknown(record_q.bi_cost) |->
      32'(record_q.bi_cost) < 2 ** (Sad16Width + 1));
`endif

endmodule
