// Vector cost and ordering key of four adjacent candidates. The quarter-pel vectors,
// their table indices and magnitudes are formed from the lane 0 vector while the
// window read is in flight, so the lambda table lookup and the cost add each get a
// stage of their own and meet the SADs at the key stage.
module wme_ime_cost (
    input logic clk_i,
    // Only the assertions use the reset and the valid
    input logic rst_ni,

    // Candidate in the cycle of its window read
    input logic                    valid_i,
    input wme_ime_pkg::candidate_t candidate_i,

    // Both lambda table banks, and the bank of the candidate's job
    input wme_pkg::lambda_table_t [1:0] tables_i,
    input logic                         bank_i,

    // SADs of the same candidate, wme_ime_pkg::SadStage cycles after the read
    input wme_ime_pkg::partition_sads_t [wme_ime_pkg::Lanes-1:0] sad_i,

    // Costs one cycle later, and the key bits below the cost of each lane
    output wme_ime_pkg::partition_costs_t [wme_ime_pkg::Lanes-1:0] cost_o,
    output wme_ime_pkg::key_tail_t        [wme_ime_pkg::Lanes-1:0] key_tail_o
);

  import wme_pkg::*;
  import wme_ime_pkg::*;

  localparam int unsigned IndexWidth = $clog2(CostTableEntries);
  localparam int unsigned DiffWidth = MvWidth + 1;
  // Stages from the read to the registered vector cost, and the delay after it
  localparam int unsigned VectorCostStage = 5;
  localparam int unsigned CostDelay = SadStage - VectorCostStage;
  localparam int unsigned TailStage = 3;
  localparam int unsigned TailDelay = SadStage - TailStage;

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [MagWidth-1:0] magnitude_t;
  typedef struct packed {
    magnitude_t magnitude;
    mv_t vector;
  } tail_t;

  function automatic index_t saturate_index(diff_t diff);
    logic high_ones;
    logic high_zeros;
    high_ones  = &diff[DiffWidth-1:IndexWidth];
    high_zeros = ~|diff[DiffWidth-1:IndexWidth];
    if (diff[DiffWidth-1]) begin
      // Magnitudes 1 to 63 leave every high bit set and some low bit set
      if (high_ones && |diff[IndexWidth-1:0]) return index_t'(-diff[IndexWidth-1:0]);
      return '1;
    end
    return high_zeros ? diff[IndexWidth-1:0] : '1;
  endfunction

  function automatic logic [MvWidth-1:0] magnitude_of(mv_comp_t value);
    return value[MvWidth-1] ? MvWidth'(-value) : MvWidth'(value);
  endfunction

  // Quarter-pel vectors
  mv_t [Lanes-1:0] vector_q;
  mv_t cost_pred_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      vector_q[lane].x <= (candidate_i.x + mv_comp_t'(lane)) <<< 2;
      vector_q[lane].y <= candidate_i.y <<< 2;
    end
    cost_pred_q <= candidate_i.cost_pred;
  end

  // Differences to the cost predictor and component magnitudes
  diff_t [Lanes-1:0] diff_x_q;
  diff_t [Lanes-1:0] diff_y_q;
  logic [Lanes-1:0][MvWidth-1:0] abs_x_q;
  logic [Lanes-1:0][MvWidth-1:0] abs_y_q;
  mv_t [Lanes-1:0] vector_stage_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      diff_x_q[lane] <= DiffWidth'(vector_q[lane].x) - DiffWidth'(cost_pred_q.x);
      diff_y_q[lane] <= DiffWidth'(vector_q[lane].y) - DiffWidth'(cost_pred_q.y);
      abs_x_q[lane]  <= magnitude_of(vector_q[lane].x);
      abs_y_q[lane]  <= magnitude_of(vector_q[lane].y);
    end
    vector_stage_q <= vector_q;
  end

  // Table indices and the magnitude sum
  index_t [Lanes-1:0] index_x_q;
  index_t [Lanes-1:0] index_y_q;
  tail_t  [Lanes-1:0] tail_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      index_x_q[lane] <= saturate_index(diff_x_q[lane]);
      index_y_q[lane] <= saturate_index(diff_y_q[lane]);
      tail_q[lane].magnitude <= MagWidth'(abs_x_q[lane]) + MagWidth'(abs_y_q[lane]);
      tail_q[lane].vector <= vector_stage_q[lane];
    end
  end

  // Bank of the candidate, delayed to the lookup
  logic [TableStage-1:0] bank_q;

  always_ff @(posedge clk_i) begin
    bank_q <= {bank_q[TableStage-2:0], bank_i};
  end

  // Table lookup
  lambda_table_t table_bank;
  lambda_cost_t [Lanes-1:0] table_x_q;
  lambda_cost_t [Lanes-1:0] table_y_q;

  assign table_bank = tables_i[bank_q[TableStage-1]];

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      table_x_q[lane] <= table_bank[index_x_q[lane]];
      table_y_q[lane] <= table_bank[index_y_q[lane]];
    end
  end

  // Vector cost
  cost_t [Lanes-1:0] vector_cost_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      vector_cost_q[lane] <= vector_cost(table_x_q[lane], table_y_q[lane]);
    end
  end

  // Alignment with the SADs
  cost_t [CostDelay-1:0][Lanes-1:0] cost_delay_q;
  tail_t [TailDelay-1:0][Lanes-1:0] tail_delay_q;

  always_ff @(posedge clk_i) begin
    cost_delay_q[0] <= vector_cost_q;
    tail_delay_q[0] <= tail_q;
    for (int stage = 1; stage < CostDelay; stage++) begin
      cost_delay_q[stage] <= cost_delay_q[stage-1];
    end
    for (int stage = 1; stage < TailDelay; stage++) begin
      tail_delay_q[stage] <= tail_delay_q[stage-1];
    end
  end

  // Cost and key
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int part = 0; part < NumPartitions; part++) begin
        cost_o[lane][part] <= CostWidth'(sad_i[lane][part]) + cost_delay_q[CostDelay-1][lane];
      end
      key_tail_o[lane] <= key_tail_t'(make_key(
          '0, tail_delay_q[TailDelay-1][lane].magnitude, tail_delay_q[TailDelay-1][lane].vector
      ));
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned MaxVectorCost = (2 * (2 ** LambdaCostWidth - 1) + 8) / 16;

  // Vector and magnitude back from the key bits below the cost
  function automatic mv_t tail_vector(key_tail_t tail);
    mv_t vector;
    vector.x = {~tail[MvWidth-1], tail[MvWidth-2:0]};
    vector.y = {~tail[2*MvWidth-1], tail[2*MvWidth-2:MvWidth]};
    return vector;
  endfunction


  localparam int unsigned OutputStage = SadStage + 1;

  logic [OutputStage:1] stage_valid_q;
  mv_t [OutputStage:1] stage_vector_q;
  logic [Lanes-1:0][NumPartitions-1:0][CostWidth-1:0] sad_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_valid_q <= '0;
    else stage_valid_q <= {stage_valid_q[OutputStage-1:1], valid_i};
  end

  always_ff @(posedge clk_i) begin
    stage_vector_q <= {stage_vector_q[OutputStage-1:1], candidate_i.y, candidate_i.x};
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int part = 0; part < NumPartitions; part++) begin
        sad_past_q[lane][part] <= CostWidth'(sad_i[lane][part]);
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane_checks
    mv_t   vector;
    mv_t   lane0_vector;
    cost_t added;
    assign vector = tail_vector(key_tail_o[lane]);
    assign lane0_vector = tail_vector(key_tail_o[0]);
    assign added = cost_o[lane][Part16x16] - sad_past_q[lane][Part16x16];

    // Lanes are integer vectors one pel apart, and the magnitude matches the vector
    lane_vectors :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q[OutputStage] |->
        vector.x[1:0] == 2'b00 && vector.y[1:0] == 2'b00 &&
        vector.x == lane0_vector.x + mv_comp_t'(4 * lane) && vector.y == lane0_vector.y);

    lane_magnitude :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q[OutputStage] |->
        32'(key_tail_o[lane][2*MvWidth+:MagWidth]) ==
          32'(vector.x < 0 ? -32'(vector.x) : 32'(vector.x)) +
          32'(vector.y < 0 ? -32'(vector.y) : 32'(vector.y)));

    // The key of each lane belongs to the candidate read OutputStage cycles before
    lane_candidate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q[OutputStage] |->
        vector.x == (stage_vector_q[OutputStage].x + mv_comp_t'(lane)) <<< 2 &&
        vector.y == stage_vector_q[OutputStage].y <<< 2);

    // One vector cost, within its range, is added to every partition of a lane
    vector_cost_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q[OutputStage] |->
        cost_o[lane][Part16x16] >= sad_past_q[lane][Part16x16] &&
        32'(added) <= MaxVectorCost);

    for (genvar part = 1; part < NumPartitions; part++) begin : gen_part_checks
      same_vector_cost :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_valid_q[OutputStage] |->
          cost_o[lane][part] - sad_past_q[lane][part] == added);
    end
  end
`endif

endmodule
