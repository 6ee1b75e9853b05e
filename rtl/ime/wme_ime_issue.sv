// Window read issue of the integer search. Two started searches are held in
// contexts; a pass engine walks either the predictors of a context (one read each,
// lane 0 only) or its refinement region (rows of four-lane groups). A younger
// search's predictor pass goes ahead of the older search's region, so the region
// placement, which needs the evaluated predictors, never waits in steady state.
// Region reads also carry the fields of their SAD stream beat.
module wme_ime_issue #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Search start
    input  logic                      start_i,
    input  wme_ime_pkg::prep_t        start_data_i,
    input  logic                      start_set_i,
    input  wme_ime_pkg::block_index_t start_block_i,
    input  logic                      start_bank_i,
    output logic                      context_free_o,

    // Best predictor of a finished predictor pass
    input logic         pass_done_i,
    input logic         pass_done_context_i,
    input wme_pkg::mv_t pass_best_i,

    input wme_pkg::seq_t [wme_pkg::NumWindows-1:0] filled_seq_i,

    // Window reads and the evaluation they start
    output logic                      read_valid_o,
    output wme_pkg::window_read_t     read_o,
    output wme_ime_pkg::tag_t         tag_o,
    output wme_ime_pkg::candidate_t   candidate_o,
    output wme_ime_pkg::beat_header_t header_o,

    output logic             done_valid_o,
    output wme_pkg::search_t done_o,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_ime_pkg::*;

  // Ring columns of one window and of a chained pair
  localparam int unsigned SlotCols = TileCols;
  localparam int unsigned RingCols = SlotCols * Cfg.WindowSlots;
  localparam int unsigned ChainedCols = 2 * RingCols;
  localparam int unsigned ColWidth = $clog2(ChainedCols);

  typedef logic [ColWidth-1:0] ring_col_t;

  typedef enum logic [1:0] {
    PassIdle,
    PassPredictors,
    PassRegion
  } pass_e;

  typedef struct packed {
    prep_t prep;
    logic set;
    block_index_t block;
    logic bank;
    mv_comp_t region_x;
    mv_comp_t region_y;
  } context_t;

  function automatic logic region_filled(seq_t filled_count, seq_t right);
    seq_t ahead;
    ahead = filled_count - right;
    return (ahead != '0) && !ahead[SeqWidth-1];
  endfunction

  function automatic mv_comp_t clamp(mv_comp_t value, mv_comp_t low, mv_comp_t high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Contexts
  context_t [1:0] context_q;
  logic [1:0] context_valid_q;
  logic [1:0] predictors_issued_q;
  logic [1:0] region_ready_q;
  logic older_q;
  logic free_index;

  assign free_index = context_valid_q[older_q] ? !older_q : older_q;
  assign context_free_o = !(&context_valid_q);

  // Pass engine state
  pass_e pass_q;
  logic engine_context_q;
  logic engine_set_q;
  block_index_t engine_block_q;
  logic engine_bank_q;
  mv_t engine_cost_pred_q;
  window_id_t engine_window_q;
  logic engine_chained_q;
  logic [7:0] engine_col_base_q;
  logic [6:0] engine_row_base_q;
  seq_t engine_seq_right_q;
  search_t engine_search_q;
  logic engine_first_q;
  logic engine_pass_first_q;
  logic [NumPredictors-1:0] engine_pred_mask_q;
  mv_comp_t engine_x_q;
  mv_comp_t engine_y_q;
  mv_comp_t engine_row_x_q;
  mv_comp_t engine_region_y_q;
  logic [6:0] engine_refine_x_q;
  logic [4:0] engine_refine_y_q;
  logic [GroupWidth-1:0] engine_groups_q;
  logic [GroupWidth-1:0] engine_group_left_q;
  logic [RowCountWidth-1:0] engine_row_left_q;
  lane_mask_t engine_last_lanes_q;

  // Current read of the engine
  logic item_valid;
  logic item_last;
  logic item_last_predictor;
  logic item_row_end;
  mv_comp_t item_x;
  mv_comp_t item_y;
  lane_mask_t item_lanes;
  logic [$clog2(NumPredictors)-1:0] pred_index;
  logic pass_end;

  always_comb begin
    pred_index = '0;
    for (int index = NumPredictors - 1; index >= 0; index--) begin
      if (engine_pred_mask_q[index]) pred_index = ($clog2(NumPredictors))'(index);
    end
  end

  always_comb begin
    item_valid = 1'b0;
    item_last = 1'b0;
    item_last_predictor = 1'b0;
    item_row_end = 1'b0;
    item_x = engine_x_q;
    item_y = engine_y_q;
    item_lanes = 4'b0001;
    pass_end = 1'b0;
    case (pass_q)
      PassPredictors: begin
        item_valid = 1'b1;
        item_x = context_q[engine_context_q].prep.cmd.pred[pred_index].x;
        item_y = context_q[engine_context_q].prep.cmd.pred[pred_index].y;
        item_last_predictor = (engine_pred_mask_q & (engine_pred_mask_q - 1'b1)) == '0;
        pass_end = item_last_predictor;
      end
      PassRegion: begin
        item_valid = 1'b1;
        item_row_end = (engine_group_left_q == GroupWidth'(1));
        item_lanes = item_row_end ? engine_last_lanes_q : '1;
        item_last = item_row_end && (engine_row_left_q == RowCountWidth'(1));
        pass_end = item_last;
      end
      default: ;
    endcase
  end

  // Next pass: the older predictors, then the younger predictors, then the older region
  logic older_index;
  logic younger_index;
  logic select;
  logic load_predictors;
  logic load_region;
  logic load_index;

  assign older_index = older_q;
  assign younger_index = !older_q;
  assign select = (pass_q == PassIdle) || pass_end;

  always_comb begin
    load_predictors = 1'b0;
    load_region = 1'b0;
    load_index = older_index;
    if (select && !flush_i) begin
      if (context_valid_q[older_index] && !predictors_issued_q[older_index]) begin
        load_predictors = 1'b1;
      end else if (context_valid_q[younger_index] && !predictors_issued_q[younger_index]) begin
        load_predictors = 1'b1;
        load_index = younger_index;
      end else if (context_valid_q[older_index] && region_ready_q[older_index]) begin
        load_region = 1'b1;
      end
    end
  end

  // Region origin from the best predictor, in two stages
  logic origin_valid_q;
  logic origin_context_q;
  mv_comp_t origin_x_q;
  mv_comp_t origin_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_valid_q   <= 1'b0;
      origin_context_q <= 1'b0;
    end else if (flush_i) begin
      origin_valid_q <= 1'b0;
    end else begin
      origin_valid_q   <= pass_done_i;
      origin_context_q <= pass_done_context_i;
    end
  end

  always_ff @(posedge clk_i) begin
    origin_x_q <= (pass_best_i.x >>> 2) - context_q[pass_done_context_i].prep.refine_x;
    origin_y_q <= (pass_best_i.y >>> 2) - context_q[pass_done_context_i].prep.refine_y;
  end

  // Context state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_valid_q <= '0;
      older_q <= 1'b0;
      predictors_issued_q <= '0;
      region_ready_q <= '0;
    end else if (flush_i) begin
      context_valid_q <= '0;
      older_q <= 1'b0;
    end else begin
      if (start_i) begin
        context_valid_q[free_index] <= 1'b1;
        predictors_issued_q[free_index] <= (start_data_i.cmd.pred_valid == '0);
        region_ready_q[free_index] <= (start_data_i.cmd.pred_valid == '0);
      end
      if (load_predictors) begin
        predictors_issued_q[load_index] <= 1'b1;
      end
      if (origin_valid_q) begin
        region_ready_q[origin_context_q] <= 1'b1;
      end
      if (load_region) begin
        context_valid_q[older_index] <= 1'b0;
        older_q <= younger_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      context_q[free_index].prep <= start_data_i;
      context_q[free_index].set <= start_set_i;
      context_q[free_index].block <= start_block_i;
      context_q[free_index].bank <= start_bank_i;
      context_q[free_index].region_x <= start_data_i.origin_x;
      context_q[free_index].region_y <= start_data_i.origin_y;
    end
    if (origin_valid_q) begin
      context_q[origin_context_q].region_x <= clamp(
          origin_x_q,
          context_q[origin_context_q].prep.low_x,
          context_q[origin_context_q].prep.high_x
      );
      context_q[origin_context_q].region_y <= clamp(
          origin_y_q,
          context_q[origin_context_q].prep.low_y,
          context_q[origin_context_q].prep.high_y
      );
    end
  end

  // Pass engine
  context_t load_context;
  assign load_context = context_q[load_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= PassIdle;
      engine_first_q <= 1'b0;
      engine_pass_first_q <= 1'b0;
    end else if (flush_i) begin
      pass_q <= PassIdle;
      engine_first_q <= 1'b0;
      engine_pass_first_q <= 1'b0;
    end else if (load_predictors) begin
      pass_q <= PassPredictors;
      engine_first_q <= 1'b1;
      engine_pass_first_q <= 1'b1;
    end else if (load_region) begin
      pass_q <= PassRegion;
      engine_first_q <= (load_context.prep.cmd.pred_valid == '0);
      engine_pass_first_q <= 1'b1;
    end else begin
      if (pass_end) pass_q <= PassIdle;
      if (item_valid) begin
        engine_first_q <= 1'b0;
        engine_pass_first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_predictors || load_region) begin
      engine_context_q <= load_index;
      engine_set_q <= load_context.set;
      engine_block_q <= load_context.block;
      engine_bank_q <= load_context.bank;
      engine_cost_pred_q <= load_context.prep.cmd.cost_pred;
      engine_window_q <= load_context.prep.cmd.search.window;
      engine_chained_q <= load_context.prep.cmd.search.chained;
      engine_col_base_q <= load_context.prep.col_base;
      engine_row_base_q <= load_context.prep.row_base;
      engine_seq_right_q <= load_context.prep.cmd.search.seq_right;
      engine_search_q <= load_context.prep.cmd.search;
      engine_pred_mask_q <= load_context.prep.cmd.pred_valid;
      engine_x_q <= load_context.region_x;
      engine_y_q <= load_context.region_y;
      engine_row_x_q <= load_context.region_x;
      engine_region_y_q <= load_context.region_y;
      engine_refine_x_q <= 7'(load_context.prep.refine_x);
      engine_refine_y_q <= 5'(load_context.prep.refine_y);
      engine_groups_q <= load_context.prep.groups;
      engine_group_left_q <= load_context.prep.groups;
      engine_row_left_q <= load_context.prep.rows;
      engine_last_lanes_q <= load_context.prep.last_lanes;
    end else if (pass_q == PassPredictors) begin
      engine_pred_mask_q <= engine_pred_mask_q & (engine_pred_mask_q - 1'b1);
    end else if (pass_q == PassRegion) begin
      if (item_row_end) begin
        engine_x_q <= engine_row_x_q;
        engine_y_q <= engine_y_q + mv_comp_t'(1);
        engine_group_left_q <= engine_groups_q;
        engine_row_left_q <= engine_row_left_q - 1'b1;
      end else begin
        engine_x_q <= engine_x_q + mv_comp_t'(Lanes);
        engine_group_left_q <= engine_group_left_q - 1'b1;
      end
    end
  end

  // Read, tag and done registers
  ring_col_t col_mask;
  assign col_mask = engine_chained_q ? ring_col_t'(ChainedCols - 1) : ring_col_t'(RingCols - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_o <= 1'b0;
      tag_o <= '0;
      done_valid_o <= 1'b0;
    end else if (flush_i) begin
      read_valid_o <= 1'b0;
      tag_o <= '0;
      done_valid_o <= 1'b0;
    end else begin
      read_valid_o <= item_valid;
      tag_o.valid <= item_valid;
      tag_o.set <= engine_set_q;
      tag_o.context_index <= engine_context_q;
      tag_o.block <= engine_block_q;
      tag_o.bank <= engine_bank_q;
      tag_o.lanes <= item_valid ? item_lanes : '0;
      tag_o.first <= engine_first_q;
      tag_o.last <= item_valid && item_last;
      tag_o.last_predictor <= item_valid && item_last_predictor;
      tag_o.region <= item_valid && pass_q == PassRegion;
      done_valid_o <= item_valid && item_last;
    end
  end

  always_ff @(posedge clk_i) begin
    read_o.window <= engine_window_q;
    read_o.chained <= engine_chained_q;
    read_o.col <= (engine_col_base_q + item_x[ColWidth-1:0]) & col_mask;
    read_o.row <= engine_row_base_q + item_y[6:0];
    candidate_o.x <= item_x;
    candidate_o.y <= item_y;
    candidate_o.cost_pred <= engine_cost_pred_q;
    done_o <= engine_search_q;
    header_o <= '{
        slot: engine_search_q.slot,
        search: engine_search_q.search,
        member: engine_search_q.member,
        record_addr: engine_search_q.record_addr,
        bx: engine_search_q.bx,
        by: engine_search_q.by,
        job_last: engine_search_q.last,
        pass_last: engine_search_q.pass_last,
        cost_pred: engine_cost_pred_q,
        region: '{x: engine_row_x_q, y: engine_region_y_q},
        refine_x: engine_refine_x_q,
        refine_y: engine_refine_y_q,
        vector: '{x: item_x, y: item_y},
        first: engine_pass_first_q
    };
  end

  assign busy_o = (context_valid_q != '0) || (pass_q != PassIdle) || origin_valid_q;

`ifndef SYNTHESIS
  // verilog_format: off
  read_region_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && item_valid |-> region_filled(filled_seq_i[engine_window_q], engine_seq_right_q));
  // verilog_format: on

  start_needs_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i && start_i |-> context_free_o);

  older_context_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && context_valid_q != '0 |-> context_valid_q[older_q]);

  predictor_pass_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && pass_q == PassPredictors |-> engine_pred_mask_q != '0);

  region_after_origin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && origin_valid_q |->
      context_valid_q[origin_context_q] && !region_ready_q[origin_context_q]);
`endif

endmodule
