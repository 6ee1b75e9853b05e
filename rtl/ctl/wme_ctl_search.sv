// Table searches and pass plan of a job with further references. We read the
// job's table searches from the parameter RAM one at a time, keeping their
// addresses, and check distances and producer offsets as they come. Sources are
// then compared with every record field, one search per cycle, and the merged
// rule and a first-fit planner run over the equal-reference matrix. The planner
// tries one index group per cycle. The descriptor's own fields are read from job_i,
// which must hold until the check is done.
module wme_ctl_search (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                    start_i,
    input wme_pkg::job_t           job_i,
    input logic                    aggregate_i,
    input wme_ctl_pkg::ring_pos_t  ring_index_i,
    input wme_ctl_pkg::ring_size_t desc_size_i,

    // Parameter RAM, data one cycle after an accepted read
    output logic                   read_valid_o,
    input  logic                   read_ready_i,
    output wme_pkg::job_search_t   read_search_o,
    input  wme_pkg::search_param_t read_data_i,

    output logic                                                     done_o,
    output wme_ctl_pkg::rule_set_t                                   fail_o,
    output logic                   [wme_ctl_pkg::NumTableProducers-1:0] producer_used_o,
    output wme_ctl_pkg::ring_pos_t [wme_ctl_pkg::NumTableProducers-1:0] producer_index_o,
    output logic                                                     producer_bad_o,
    output wme_ctl_pkg::earlier_mask_t                               earlier_mask_o,
    output wme_ctl_pkg::later_mask_t                                 later_mask_o,
    output wme_pkg::pass_plan_t                                      plan_o
);

  import wme_pkg::*;
  import wme_ctl_pkg::*;

  typedef enum logic [2:0] {
    SearchIdle,
    SearchCollect,
    SearchSources,
    SearchGroups,
    SearchOpen,
    SearchTry,
    SearchDone
  } search_state_e;

  typedef logic [NumJobSearches-1:0] search_mask_t;

  search_state_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the checks read only some of the fields
  job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aggregate_q;
  ring_pos_t ring_index_q;
  search_mask_t present_q;
  logic spatial_enabled;
  logic temporal_enabled;

  // Fields of every search and the equal-reference matrix, row k over j below k
  line_addr_t ref_q[NumSearches:NumJobSearches-1];
  line_addr_t record_q[NumSearches:NumJobSearches-1];
  line_addr_t spatial_q[NumSearches:NumJobSearches-1];
  line_addr_t temporal_q[NumSearches:NumJobSearches-1];
  line_addr_t ref_of[NumJobSearches];
  line_addr_t record_of[NumJobSearches];
  line_addr_t spatial_of[NumJobSearches];
  line_addr_t temporal_of[NumJobSearches];
  search_mask_t [NumJobSearches-1:0] same_ref_q;

  // Reads
  job_search_t next_q;
  logic pending_q;
  job_search_t pending_search_q;
  logic read_accept;
  int unsigned table_search;

  // Sources and groups
  job_search_t source_q;
  logic [1:0] group_q;

  // Planner
  logic unit_q;
  logic [NumRefIndexes-1:0] left_q;
  logic [1:0] try_q;
  search_mask_t pass_mask_q;
  pass_id_t pass_q;
  search_mask_t unit_mask;
  search_mask_t trial;
  logic trial_fits;
  logic [1:0] lowest_left;
  logic [NumRefIndexes-1:0] unit_groups;
  logic last_unit;
  logic [4:0] trial_searches;
  logic [4:0] trial_windows;
  logic [4:0] group_windows;

  rule_set_t fail_q;
  pass_plan_t plan_q;
  logic [NumTableProducers-1:0] earlier_q;
  distance_t [NumTableProducers-1:0] distance_q;

  assign spatial_enabled = |job_q.pred_enable[PredSpatialDown:PredSpatial];
  assign temporal_enabled = job_q.pred_enable[PredTemporal];

  // Searches of index group i that the unit plans: with pairing clear in a pair job,
  // picture A is planned before picture B
  function automatic search_mask_t group_mask(search_mask_t present, int unsigned group,
                                              logic split, logic unit);
    search_mask_t mask;
    mask = '0;
    for (int s = 0; s < int'(NumSearches); s++) begin
      if (!split || (s / 2 == int'(unit))) mask[4*group+s] = present[4*group+s];
    end
    return mask;
  endfunction

  // Windows of a set of searches: one per distinct reference address
  function automatic logic [4:0] window_count(search_mask_t members,
                                              search_mask_t [NumJobSearches-1:0] same_ref);
    logic [4:0] count;
    count = '0;
    for (int k = 0; k < int'(NumJobSearches); k++) begin
      if (members[k] && (same_ref[k] & members) == '0) count = count + 5'd1;
    end
    return count;
  endfunction

  function automatic logic [4:0] search_count(search_mask_t members);
    logic [4:0] count;
    count = '0;
    for (int k = 0; k < int'(NumJobSearches); k++) count = count + 5'(members[k]);
    return count;
  endfunction

  always_comb begin
    for (int k = 0; k < int'(NumJobSearches); k++) begin
      if (k < int'(NumSearches)) begin
        ref_of[k] = job_i.ref_addr[k];
        record_of[k] = job_i.record_addr[k];
        spatial_of[k] = job_i.spatial_addr[k];
        temporal_of[k] = job_i.temporal_addr[k];
      end else begin
        ref_of[k] = ref_q[k];
        record_of[k] = record_q[k];
        spatial_of[k] = spatial_q[k];
        temporal_of[k] = temporal_q[k];
      end
    end
  end

  // Table reads, one search per cycle while the parameter port leaves the RAM free
  assign read_valid_o = state_q == SearchCollect && present_q[next_q];
  assign read_search_o = next_q;
  assign read_accept = read_valid_o && read_ready_i;
  assign table_search = int'(pending_search_q) - NumSearches;

  // Planner step
  always_comb begin
    unit_groups = '0;
    for (int group = 0; group < int'(NumRefIndexes); group++) begin
      unit_groups[group] = group_mask(present_q, group, job_q.pair && !job_q.pairing, unit_q) != '0;
    end
    lowest_left = '0;
    for (int group = NumRefIndexes - 1; group >= 0; group--) begin
      if (left_q[group]) lowest_left = 2'(group);
    end
    unit_mask = group_mask(present_q, state_q == SearchOpen ? int'(lowest_left) : int'(try_q),
                           job_q.pair && !job_q.pairing, unit_q);
    trial = pass_mask_q | unit_mask;
    trial_searches = search_count(trial);
    trial_windows = window_count(trial, same_ref_q);
    trial_fits = trial_searches <= (aggregate_q ? 5'd4 : 5'd8) &&
        trial_windows <= (job_q.merged ? 5'd2 : 5'd4);
    last_unit = !(job_q.pair && !job_q.pairing) || unit_q;
    group_windows = window_count(group_mask(present_q, int'(group_q), 1'b0, 1'b0), same_ref_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SearchIdle;
      pending_q <= 1'b0;
    end else if (flush_i) begin
      state_q <= SearchIdle;
      pending_q <= 1'b0;
    end else begin
      pending_q <= read_accept;
      unique case (state_q)
        SearchIdle, SearchDone: begin
          if (start_i) state_q <= SearchCollect;
        end
        // Absent searches take a cycle without a read
        SearchCollect: begin
          if ((read_accept || !read_valid_o) && next_q == job_search_t'(NumJobSearches - 1)) begin
            state_q <= SearchSources;
          end
        end
        SearchSources: begin
          if (!pending_q && source_q == job_search_t'(NumJobSearches - 1)) state_q <= SearchGroups;
        end
        SearchGroups: begin
          if (group_q == 2'(NumRefIndexes - 1)) state_q <= SearchOpen;
        end
        SearchOpen: begin
          if (left_q == '0) begin
            if (last_unit) state_q <= SearchDone;
          end else if (lowest_left != 2'(NumRefIndexes - 1)) begin
            state_q <= SearchTry;
          end
        end
        SearchTry: begin
          if (try_q == 2'(NumRefIndexes - 1)) state_q <= SearchOpen;
        end
        default: state_q <= SearchIdle;
      endcase
    end
  end

  // Search fields, checks and plan, qualified by the state
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      SearchIdle, SearchDone: begin
        if (start_i) begin
          job_q <= job_i;
          aggregate_q <= aggregate_i;
          ring_index_q <= ring_index_i;
          present_q <= job_searches(job_i);
          next_q <= job_search_t'(NumSearches);
          source_q <= '0;
          group_q <= '0;
          fail_q <= '0;
          producer_used_o <= '0;
          producer_bad_o <= 1'b0;
          earlier_mask_o <= '0;
          later_mask_o <= '0;
          for (int k = 0; k < int'(NumSearches); k++) begin
            same_ref_q[k] <= '0;
            for (int j = 0; j < k; j++) same_ref_q[k][j] <= job_i.ref_addr[k] == job_i.ref_addr[j];
          end
        end
      end
      SearchCollect: begin
        if (read_accept || !read_valid_o) next_q <= next_q + 1'b1;
      end
      SearchSources: begin
        if (!pending_q) source_q <= source_q + 1'b1;
        if (!pending_q && present_q[source_q]) begin
          for (int other = 0; other < int'(NumJobSearches); other++) begin
            if (present_q[other] &&
                ((spatial_enabled && spatial_of[source_q] == record_of[other]) ||
                 (temporal_enabled && temporal_of[source_q] == record_of[other]))) begin
              fail_q[ReasonOwnField] <= 1'b1;
            end
          end
        end
      end
      SearchGroups: begin
        group_q <= group_q + 1'b1;
        if (job_q.merged && job_q.pairing && job_q.pair && group_windows > 5'd2) begin
          fail_q[ReasonMerged] <= 1'b1;
        end
        // The planner starts with every index group of the first unit
        unit_q <= 1'b0;
        pass_q <= '0;
        plan_q <= '0;
        left_q <= unit_groups;
      end
      // A pass starts with the lowest index group left and then tries the later ones
      SearchOpen: begin
        if (left_q == '0) begin
          if (!last_unit) begin
            unit_q <= 1'b1;
            for (int group = 0; group < int'(NumRefIndexes); group++) begin
              left_q[group] <= group_mask(present_q, group, 1'b1, 1'b1) != '0;
            end
          end
        end else begin
          left_q[lowest_left] <= 1'b0;
          pass_mask_q <= unit_mask;
          try_q <= lowest_left + 2'd1;
          plan_q.mask[pass_q] <= unit_mask;
          plan_q.last_pass <= pass_q;
          if (lowest_left == 2'(NumRefIndexes - 1)) pass_q <= pass_q + 1'b1;
        end
      end
      SearchTry: begin
        try_q <= try_q + 2'd1;
        if (left_q[try_q] && trial_fits) begin
          left_q[try_q] <= 1'b0;
          pass_mask_q <= trial;
          plan_q.mask[pass_q] <= trial;
        end
        if (try_q == 2'(NumRefIndexes - 1)) pass_q <= pass_q + 1'b1;
      end
      default: ;
    endcase

    // Returned table search: keep its fields, compare its reference and check its
    // distances and producers
    if (pending_q) begin
      ref_q[pending_search_q] <= read_data_i.ref_addr;
      record_q[pending_search_q] <= read_data_i.record_addr;
      spatial_q[pending_search_q] <= read_data_i.spatial_addr;
      temporal_q[pending_search_q] <= read_data_i.temporal_addr;
      for (int j = 0; j < int'(NumJobSearches); j++) begin
        same_ref_q[pending_search_q][j] <= j < int'(pending_search_q) &&
            read_data_i.ref_addr == ref_of[j];
      end
      if (temporal_enabled &&
          (distance_bad(read_data_i.dist_cur) || distance_bad(read_data_i.dist_src))) begin
        fail_q[ReasonDistance] <= 1'b1;
      end
      for (int kind = 0; kind < 2; kind++) begin
        producer_class_t class_of;
        int unsigned producer;
        producer = kind * NumTableSearches + table_search;
        class_of = classify_producer(
            kind == 0 ? read_data_i.spatial_producer : read_data_i.temporal_producer,
            kind == 0 ? spatial_enabled : temporal_enabled, desc_size_i);
        producer_used_o[producer] <= class_of.used;
        earlier_q[producer] <= class_of.earlier;
        distance_q[producer] <= class_of.distance;
        if (class_of.bad) producer_bad_o <= 1'b1;
        if (class_of.used && !class_of.bad) begin
          if (class_of.earlier) earlier_mask_o[class_of.distance] <= 1'b1;
          else later_mask_o[2'(class_of.distance)] <= 1'b1;
        end
      end
    end
    if (read_accept) pending_search_q <= next_q;
  end

  // Ring indices of the producers, from the registered distances
  always_comb begin
    for (int producer = 0; producer < int'(NumTableProducers); producer++) begin
      producer_index_o[producer] = producer_ring_index(ring_index_q, earlier_q[producer],
                                                       distance_q[producer], desc_size_i);
    end
  end

  assign done_o = state_q == SearchDone;
  assign fail_o = fail_q;
  assign plan_o = plan_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
  start_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> state_q == SearchIdle || state_q == SearchDone);
  // A ninth pass would wrap the pass index onto the first pass's searches
  pass_opened_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SearchOpen && left_q != '0 |-> plan_q.mask[pass_q] == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
