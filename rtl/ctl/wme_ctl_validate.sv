// Descriptor checks of wme_ctl. A started descriptor passes two register stages:
// the first evaluates the field rules and classifies the producer offsets, the
// second resolves every producer to a ring index. The first failing field rule is
// picked together with the rules of the table searches, which the caller passes in.
// The producer rules that need other descriptors are left to the caller, which gets
// the fetch distance of each producer for that, and so are the aggregation rules,
// which come after the producer rule.
module wme_ctl_validate #(
    parameter int unsigned MaxWidth = 4096,
    parameter int unsigned MaxHeight = 2304,
    parameter int unsigned MaxSourceBlocksX = 256
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                    start_i,
    input wme_pkg::job_t           job_i,
    input logic                    aggregate_i,
    input wme_ctl_pkg::ring_pos_t  ring_index_i,
    input wme_ctl_pkg::ring_size_t desc_size_i,
    input wme_ctl_pkg::rule_set_t  table_fail_i,

    output logic done_o,
    output logic [7:0] field_reason_o,
    output logic [7:0] aggregate_reason_o,
    output logic [wme_ctl_pkg::NumDescProducers-1:0] producer_used_o,
    output logic [wme_ctl_pkg::NumDescProducers-1:0] producer_bad_o,
    output logic [wme_ctl_pkg::NumDescProducers-1:0] producer_earlier_o,
    output wme_ctl_pkg::distance_t [wme_ctl_pkg::NumDescProducers-1:0] producer_distance_o,
    output wme_ctl_pkg::ring_pos_t [wme_ctl_pkg::NumDescProducers-1:0] producer_index_o
);

  import wme_pkg::*;
  import wme_ctl_pkg::*;

  localparam int unsigned RefineYValues = 32;

  typedef logic [6:0] refine_x_t;

  // Widest rx whose region of (2 rx + 1) by (2 ry + 1) vectors holds at most 1,225
  // vectors, by ry. The region rule is one lookup and a compare instead of a multiply.
  // verilog_format: off
  localparam refine_x_t RefineXLimit[RefineYValues] = '{
      7'd127, 7'd127, 7'd122, 7'd87, 7'd67, 7'd55, 7'd46, 7'd40,
      7'd35, 7'd31, 7'd28, 7'd26, 7'd24, 7'd22, 7'd20, 7'd19,
      7'd18, 7'd17, 7'd16, 7'd15, 7'd14, 7'd13, 7'd13, 7'd12,
      7'd12, 7'd11, 7'd11, 7'd10, 7'd10, 7'd9, 7'd9, 7'd9
  };
  // verilog_format: on

  // Stage one inputs
  logic                         stage1_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the checks read only some of the fields
  job_t                         job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         aggregate_q;
  ring_pos_t                    ring_index_q;

  // Stage two inputs
  logic                         stage2_valid_q;
  rule_set_t                    rule_fail_q;
  logic                         level_fail_q;
  logic                         region_fail_q;
  logic      [NumDescProducers-1:0] used_q;
  logic      [NumDescProducers-1:0] bad_q;
  logic      [NumDescProducers-1:0] earlier_q;
  distance_t [NumDescProducers-1:0] distance_q;
  ring_pos_t                    stage2_ring_index_q;

  // Stage one results
  logic      [ NumSearches-1:0] present;
  logic                         spatial_enabled;
  logic                         temporal_enabled;
  rule_set_t                    rule_fail;
  logic                         level_fail;
  logic                         region_fail;
  logic      [NumDescProducers-1:0] used;
  logic      [NumDescProducers-1:0] bad;
  logic      [NumDescProducers-1:0] earlier;
  distance_t [NumDescProducers-1:0] distance;
  logic      [             6:0] range_x_limit;
  logic      [             2:0] window_count;
  logic      [             1:0] taken;

  always_comb begin
    present[0] = job_q.refs_a > 2'd0;
    present[1] = job_q.refs_a > 2'd1;
    present[2] = job_q.pair && job_q.refs_b > 2'd0;
    present[3] = job_q.pair && job_q.refs_b > 2'd1;
    spatial_enabled = |job_q.pred_enable[PredSpatialDown:PredSpatial];
    temporal_enabled = job_q.pred_enable[PredTemporal];
  end

  // Field rules
  always_comb begin
    range_x_limit = job_q.merged ? 7'd96 : 7'd48;

    // Windows under the sharing rule: one per search of picture A, one per search
    // of picture B that finds no untaken search of A on the same reference
    window_count = 3'(job_q.refs_a);
    taken = '0;
    for (int search = 2; search < NumSearches; search++) begin
      logic shared;
      shared = 1'b0;
      for (int other = 0; other < 2; other++) begin
        if (!shared && present[other] && !taken[other] &&
            job_q.ref_addr[other] == job_q.ref_addr[search]) begin
          taken[other] = 1'b1;
          shared = 1'b1;
        end
      end
      if (present[search] && !shared) window_count = window_count + 3'd1;
    end

    rule_fail = early_rules(job_q, MaxWidth, MaxHeight);
    rule_fail[ReasonRange] = job_q.range_y > 5'd24 || job_q.range_x > range_x_limit;
    rule_fail[ReasonRefine] = job_q.refine_x > job_q.range_x || job_q.refine_y > job_q.range_y;
    // With further references the index groups are counted with the search table
    rule_fail[ReasonMerged] = job_q.merged && job_q.pairing && job_q.pair && window_count > 3'd2 &&
        !further_refs(job_q);
    rule_fail[ReasonGop] = job_q.gop_log2 > 3'd4 || job_q.gop_level > 4'(job_q.gop_log2);
    rule_fail[ReasonLayer] = job_q.layer == 2'd0 && spatial_enabled;
    rule_fail[ReasonScale] = spatial_enabled &&
        (job_q.src_blocks_x == 9'd0 || job_q.src_blocks_x > 9'(MaxSourceBlocksX) ||
         job_q.src_blocks_y == 8'd0 || job_q.src_blocks_y > 8'd144);

    for (int search = 0; search < NumSearches; search++) begin
      for (int target = 0; target < NumSearches; target++) begin
        if (present[search] && present[target]) begin
          if (spatial_enabled && job_q.spatial_addr[search] == job_q.record_addr[target])
            rule_fail[ReasonOwnField] = 1'b1;
          if (temporal_enabled && job_q.temporal_addr[search] == job_q.record_addr[target])
            rule_fail[ReasonOwnField] = 1'b1;
        end
      end
      if (temporal_enabled && present[search] && (distance_bad(
              job_q.dist_cur[search]
          ) || distance_bad(
              job_q.dist_src[search]
          )))
        rule_fail[ReasonDistance] = 1'b1;
    end
  end

  // Aggregation rules
  assign level_fail  = aggregate_q && !job_q.level_cplus;
  assign region_fail = aggregate_q && job_q.refine_x > RefineXLimit[job_q.refine_y];

  // Producer offsets
  always_comb begin
    for (int producer = 0; producer < NumDescProducers; producer++) begin
      producer_class_t class_of;
      int unsigned search;
      search = producer % NumSearches;
      class_of = classify_producer(
          (producer < NumSearches) ? job_q.spatial_producer[search] :
                                     job_q.temporal_producer[search],
          present[search] && ((producer < NumSearches) ? spatial_enabled : temporal_enabled),
          desc_size_i);
      used[producer] = class_of.used;
      earlier[producer] = class_of.earlier;
      distance[producer] = class_of.distance;
      bad[producer] = class_of.bad;
    end
  end

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else if (flush_i) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= start_i;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q <= job_i;
      aggregate_q <= aggregate_i;
      ring_index_q <= ring_index_i;
    end
    if (stage1_valid_q) begin
      rule_fail_q <= rule_fail;
      level_fail_q <= level_fail;
      region_fail_q <= region_fail;
      used_q <= used;
      bad_q <= bad;
      earlier_q <= earlier;
      distance_q <= distance;
      stage2_ring_index_q <= ring_index_q;
    end
  end

  // First failing field rule, the table searches included
  assign field_reason_o = first_rule(rule_fail_q | table_fail_i);

  always_comb begin
    if (level_fail_q) aggregate_reason_o = ReasonAggregateLevel;
    else if (region_fail_q) aggregate_reason_o = ReasonAggregateRegion;
    else aggregate_reason_o = ReasonNone;
  end

  // Producer ring indices
  always_comb begin
    for (int producer = 0; producer < NumDescProducers; producer++) begin
      producer_index_o[producer] = producer_ring_index(
          stage2_ring_index_q, earlier_q[producer], distance_q[producer], desc_size_i);
    end
  end

  assign done_o = stage2_valid_q;
  assign producer_used_o = used_q;
  assign producer_bad_o = bad_q;
  assign producer_earlier_o = earlier_q;
  assign producer_distance_o = distance_q;

`ifndef SYNTHESIS
  one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> !stage1_valid_q && !stage2_valid_q);
  // verilog_format: off
  region_limit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage1_valid_q |->
      region_fail == (aggregate_q && (2 * int'(job_q.refine_x) + 1) *
                      (2 * int'(job_q.refine_y) + 1) > int'(AggregateMaxCandidates)));
  // verilog_format: on
  ring_size_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> desc_size_i >= RingSizeWidth'(2) && desc_size_i <= RingSizeWidth'(4096));
`endif

endmodule
