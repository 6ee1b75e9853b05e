// Chroma term of fme's fractional passes. Each search loaded into a held buffer has
// its chroma regions fetched at once, and its pass then runs in step with select's 64
// counts. Slot k (half levels 0 to 3, then quarter levels 0 to 3) is filtered
// horizontally at counts 8k to 8k + 7 and its eight candidates leave the wide lanes
// one a cycle, TermLatency counts after select issues the same candidate. The narrow
// lane adds the integer best of each level and the 8x8 Cb and Cr prediction at the
// final 16x16 vector for bip.
module wme_fme_chroma #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg,
    parameter type read_req_t = wme_pkg::chroma_read_t,
    parameter type read_rsp_t = wme_pkg::chroma_region_t
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the disable of the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    input wme_pkg::chroma_filter_t filter_i,

    // Search loaded into a held buffer
    input logic                               load_valid_i,
    input logic                               load_buffer_i,
    input wme_fme_chroma_pkg::chroma_search_t load_i,

    // Chroma copy port
    output logic      read_valid_o,
    output read_req_t read_o,
    input  read_rsp_t read_data_i,

    // Chroma of a held buffer fetched
    output logic [1:0] ready_o,

    // Pass start, as select's
    input logic start_i,
    input logic start_buffer_i,

    // Half-pel bests as select holds them, and the final 16x16 vector
    input wme_pkg::mv_t [wme_pkg::NumPartitions-1:0] half_best_i,
    input logic                                      final_valid_i,
    input wme_pkg::mv_t                              final_vec_i,

    // Weighted terms of the wide lanes' candidates
    output logic                                                 term_valid_o,
    output logic                                                 term_buffer_o,
    output logic           [                                1:0] term_level_o,
    output logic                                                 term_quarter_o,
    output logic           [                                2:0] term_neighbour_o,
    output wme_pkg::cost_t [wme_fme_chroma_pkg::ChromaSlots-1:0] term_o,

    // Weighted terms of the integer bests
    output logic                                                 int_valid_o,
    output logic                                                 int_buffer_o,
    output logic           [                                1:0] int_level_o,
    output wme_pkg::cost_t [wme_fme_chroma_pkg::ChromaSlots-1:0] int_term_o,

    // Chroma prediction for bip
    output logic                   pred_valid_o,
    output logic                   pred_buffer_o,
    output wme_pkg::chroma_block_t pred_o,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_fme_chroma_pkg::*;

  typedef struct packed {
    logic buffer;
    logic [2:0] slot;
    logic [2:0] step;
  } issue_t;

  // Filter registers, copied once for the engine
  tap_set_t [ChromaPhases-1:0] taps_q;
  logic [ChromaShiftWidth-1:0] shift_q;

  // Fetch
  chroma_held_t [1:0] held;
  region_t [1:0] region;
  logic [1:0] ready;
  logic fetch_busy;

  // Pass counter
  logic pass_valid_q;
  logic [CountWidth-1:0] count_q;
  logic pass_buffer_q;
  logic start_ready;

  // Slot issue and its delay to the lanes
  logic [2:0] slot;
  logic [1:0] level;
  logic quarter;
  plane_x_t hor_x;
  mv_comp_t [ChromaSlots-1:0] hor_base;
  logic [LaneLag:1] lag_valid_q;
  issue_t [LaneLag:1] lag_q;
  issue_t lane_issue;
  logic [1:0] lane_level;
  logic lane_quarter;
  mv_comp_t [ChromaSlots-1:0] lane_y;
  mv_comp_t [ChromaSlots-1:0] lane_base;

  // Half bests and final vector
  mv_t [NumPartitions-1:0] half_q;
  mv_t final_q;
  logic final_seen_q;

  // Prediction rows and the narrow lane's jobs
  logic bip_valid;
  logic narrow_active_q;
  logic [2:0] narrow_row_q;
  logic narrow_bip_q;
  logic [1:0] narrow_level_q;
  logic narrow_buffer_q;
  logic narrow_start;
  mv_comp_t [ChromaSlots-1:0] narrow_y;
  mv_comp_t [ChromaSlots-1:0] narrow_base;

  plane_t [1:0][WidePlanes-1:0] planes;
  plane_t bip_plane;
  logic filter_busy;
  logic lanes_busy;
  logic narrow_busy;
  logic [1:0] in_use_q;

  always_ff @(posedge clk_i) begin
    taps_q  <= filter_i.taps;
    shift_q <= filter_i.shift;
  end

  wme_fme_chroma_fetch #(
      .Cfg       (Cfg),
      .read_req_t(read_req_t),
      .read_rsp_t(read_rsp_t)
  ) u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .load_valid_i (load_valid_i),
      .load_buffer_i(load_buffer_i),
      .load_i       (load_i),
      .read_valid_o (read_valid_o),
      .read_o       (read_o),
      .read_data_i  (read_data_i),
      .held_o       (held),
      .region_o     (region),
      .ready_o      (ready),
      .busy_o       (fetch_busy)
  );

  assign ready_o = ready;

  // Pass counter, as select's
  assign start_ready = !pass_valid_q || (count_q == CountWidth'(ChromaPassCycles - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q  <= 1'b0;
      count_q       <= '0;
      pass_buffer_q <= 1'b0;
    end else if (flush_i) begin
      pass_valid_q <= 1'b0;
      count_q      <= '0;
    end else if (start_i && start_ready) begin
      pass_valid_q  <= 1'b1;
      count_q       <= '0;
      pass_buffer_q <= start_buffer_i;
    end else if (pass_valid_q) begin
      count_q <= count_q + 1'b1;
      if (count_q == CountWidth'(ChromaPassCycles - 1)) pass_valid_q <= 1'b0;
    end
  end

  // Half bests of level L for its quarter slot, and the final vector
  always_ff @(posedge clk_i) begin
    for (int half_level = 0; half_level < ChromaLevels; half_level++) begin
      if (pass_valid_q && count_q == CountWidth'(HalfBestCount + SlotCycles * half_level)) begin
        for (int part_slot = 0; part_slot < ChromaSlots; part_slot++) begin
          if (chroma_slot_exists(2'(half_level), part_slot)) begin
            half_q[chroma_level_part(2'(half_level), part_slot)] <=
                half_best_i[chroma_level_part(2'(half_level), part_slot)];
          end
        end
      end
    end
    if (final_valid_i) final_q <= final_vec_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) final_seen_q <= 1'b0;
    else if (flush_i || (start_i && start_ready)) final_seen_q <= 1'b0;
    else if (final_valid_i) final_seen_q <= 1'b1;
  end

  // Slot issue: the vectors of the three horizontal phases of each partition
  assign slot = count_q[5:3];
  assign level = slot[1:0];
  assign quarter = slot[2];

  always_comb begin
    for (int part_slot = 0; part_slot < ChromaSlots; part_slot++) begin
      mv_comp_t best;
      mv_comp_t center;
      best = held[pass_buffer_q].best[chroma_level_part(level, part_slot)].x;
      center = quarter ? half_q[chroma_level_part(level, part_slot)].x : best;
      hor_base[part_slot] = best;
      for (int plane = 0; plane < WidePlanes; plane++) begin
        hor_x[plane][part_slot] = center + mv_comp_t'((plane - 1) * (quarter ? 1 : 2));
      end
    end
  end

  // The prediction rows take the last counts of the pass
  assign bip_valid = pass_valid_q && count_q >= CountWidth'(BipHorStart);

  wme_fme_chroma_filter u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .taps_i      (taps_q),
      .region_i    (region),
      .hor_valid_i (pass_valid_q),
      .hor_buffer_i(pass_buffer_q),
      .hor_level_i (level),
      .hor_step_i  (count_q[2:0]),
      .hor_parity_i(slot[0]),
      .hor_x_i     (hor_x),
      .hor_base_i  (hor_base),
      .bip_valid_i (bip_valid),
      .bip_buffer_i(pass_buffer_q),
      .bip_step_i  (3'(count_q - CountWidth'(BipHorStart))),
      .bip_x_i     (final_q.x),
      .bip_base_i  (held[pass_buffer_q].best[Part16x16].x),
      .planes_o    (planes),
      .bip_plane_o (bip_plane),
      .busy_o      (filter_busy)
  );

  // The lanes take a slot LaneLag counts after its horizontal stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lag_valid_q <= '0;
    else if (flush_i) lag_valid_q <= '0;
    else lag_valid_q <= {lag_valid_q[LaneLag-1:1], pass_valid_q};
  end

  always_ff @(posedge clk_i) begin
    lag_q <= {
      lag_q[LaneLag-1:1], issue_t'{buffer: pass_buffer_q, slot: slot, step: count_q[2:0]}
    };
  end

  assign lane_issue   = lag_q[LaneLag];
  assign lane_level   = lane_issue.slot[1:0];
  assign lane_quarter = lane_issue.slot[2];

  always_comb begin
    for (int part_slot = 0; part_slot < ChromaSlots; part_slot++) begin
      mv_comp_t best;
      mv_comp_t center;
      best = held[lane_issue.buffer].best[chroma_level_part(lane_level, part_slot)].y;
      center = lane_quarter ? half_q[chroma_level_part(lane_level, part_slot)].y : best;
      lane_base[part_slot] = best;
      lane_y[part_slot] = center +
          mv_comp_t'(chroma_neighbour_y(int'(lane_issue.step)) * (lane_quarter ? 1 : 2));
    end
  end

  wme_fme_chroma_lanes u_lanes (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .taps_i          (taps_q),
      .shift_i         (shift_q),
      .planes_i        (planes),
      .held_i          (held),
      .lane_valid_i    (lag_valid_q[LaneLag]),
      .lane_buffer_i   (lane_issue.buffer),
      .lane_level_i    (lane_level),
      .lane_quarter_i  (lane_quarter),
      .lane_neighbour_i(lane_issue.step),
      .lane_parity_i   (lane_issue.slot[0]),
      .lane_y_i        (lane_y),
      .lane_base_i     (lane_base),
      .term_valid_o    (term_valid_o),
      .term_buffer_o   (term_buffer_o),
      .term_level_o    (term_level_o),
      .term_quarter_o  (term_quarter_o),
      .term_neighbour_o(term_neighbour_o),
      .term_o          (term_o),
      .busy_o          (lanes_busy)
  );

  // Narrow lane jobs: the integer best of level k from count NarrowStart + 8k + 1,
  // the prediction from BipLaneStart + 1, eight rows each
  always_comb begin
    narrow_start = 1'b0;
    if (pass_valid_q) begin
      for (int job = 0; job < ChromaLevels; job++) begin
        if (count_q == CountWidth'(NarrowStart + SlotCycles * job)) narrow_start = 1'b1;
      end
      if (count_q == CountWidth'(BipLaneStart)) narrow_start = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      narrow_active_q <= 1'b0;
      narrow_row_q <= '0;
      narrow_bip_q <= 1'b0;
      narrow_level_q <= '0;
      narrow_buffer_q <= 1'b0;
    end else if (flush_i) begin
      narrow_active_q <= 1'b0;
      narrow_row_q <= '0;
    end else if (narrow_start) begin
      narrow_active_q <= 1'b1;
      narrow_row_q <= '0;
      narrow_bip_q <= count_q == CountWidth'(BipLaneStart);
      narrow_level_q <= (count_q == CountWidth'(BipLaneStart)) ? 2'd0 : count_q[4:3];
      narrow_buffer_q <= pass_buffer_q;
    end else if (narrow_active_q) begin
      narrow_row_q <= narrow_row_q + 1'b1;
      if (narrow_row_q == 3'd7) narrow_active_q <= 1'b0;
    end
  end

  always_comb begin
    for (int part_slot = 0; part_slot < ChromaSlots; part_slot++) begin
      mv_comp_t best;
      best = held[narrow_buffer_q].best[chroma_level_part(narrow_level_q, part_slot)].y;
      narrow_base[part_slot] = best;
      narrow_y[part_slot] = narrow_bip_q ? final_q.y : best;
    end
  end

  wme_fme_chroma_narrow u_narrow (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .taps_i       (taps_q),
      .shift_i      (shift_q),
      .planes_i     (planes),
      .bip_plane_i  (bip_plane),
      .held_i       (held),
      .row_valid_i  (narrow_active_q),
      .row_buffer_i (narrow_buffer_q),
      .row_level_i  (narrow_level_q),
      .row_bip_i    (narrow_bip_q),
      .row_index_i  (narrow_row_q),
      .row_parity_i (narrow_level_q[0]),
      .row_y_i      (narrow_y),
      .row_base_i   (narrow_base),
      .int_valid_o  (int_valid_o),
      .int_buffer_o (int_buffer_o),
      .int_level_o  (int_level_o),
      .int_term_o   (int_term_o),
      .pred_valid_o (pred_valid_o),
      .pred_buffer_o(pred_buffer_o),
      .pred_o       (pred_o),
      .busy_o       (narrow_busy)
  );

  // A held buffer is in use from its start until its last term leaves the lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else if (flush_i) begin
      in_use_q <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (start_i && start_ready && start_buffer_i == 1'(buffer)) in_use_q[buffer] <= 1'b1;
        else if (term_valid_o && term_buffer_o == 1'(buffer) && term_quarter_o &&
                 term_level_o == 2'd3 && term_neighbour_o == 3'd7) begin
          in_use_q[buffer] <= 1'b0;
        end
      end
    end
  end

  assign busy_o = fetch_busy || pass_valid_q || (lag_valid_q != '0) || filter_busy ||
      lanes_busy || narrow_active_q || narrow_busy;

`ifndef SYNTHESIS
  if (BipHorStart + BipHorSteps != ChromaPassCycles) begin : gen_bip_steps_check
    $error("the prediction rows must end with the pass");
  end

  start_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> start_ready);
  // No pass reads a buffer whose chroma is not yet fetched
  start_after_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready[start_buffer_i]);
  no_load_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_i |-> !in_use_q[load_buffer_i] && !(start_i && start_buffer_i == load_buffer_i));
  // The final vector comes once a pass, before the prediction rows need it
  final_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      final_valid_i |-> pass_valid_q && count_q <= CountWidth'(FinalLatest) && !final_seen_q);
  final_before_bip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bip_valid && count_q == CountWidth'(BipHorStart) |-> final_seen_q);
  narrow_jobs_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      narrow_start |-> !narrow_active_q || narrow_row_q == 3'd7);
  pass_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      pass_valid_q && count_q == '0 |-> ##(ChromaPassCycles - 1)
      pass_valid_q && count_q == CountWidth'(ChromaPassCycles - 1));
  // Terms leave TermLatency counts after select issues the candidate
  term_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      pass_valid_q && count_q == '0 |-> ##(TermLatency) term_valid_o && term_level_o == 2'd0 &&
      !term_quarter_o && term_neighbour_o == 3'd0);
  int_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      pass_valid_q && count_q == '0 |-> ##(IntTermCount) int_valid_o && int_level_o == 2'd0);
  pred_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      pass_valid_q && count_q == '0 |-> ##(PredCount) pred_valid_o);
  back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pred_valid_o ##1 !pred_valid_o [* (ChromaPassCycles - 1)] ##1 pred_valid_o);
`endif

endmodule
