// Fractional refinement. Each search is fetched and interpolated while the previous
// search runs its 64-cycle half- and quarter-pel passes. The fetch reads every
// partition around its integer best in 8-column strips, 56 window reads in all, into
// planes that are doubled for levels 0 and 1 and shared for levels 2 and 3; a search
// is accepted only once the previous pass is far enough along for the shared planes.
// The passes end with the nine reported vectors and the 16x16 prediction, which are
// handed to bip in order.
module wme_fme #(
    /* verilator lint_off UNUSEDPARAM */  // common parameter of the search units
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the disable of the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_i,
    input wme_pkg::engine_cfg_t engine_cfg_i,

    // Integer results from ime
    input  logic                 ime_result_valid_i,
    output logic                 ime_result_ready_o,
    input  wme_pkg::ime_result_t ime_result_i,

    // Window port
    output logic                  window_read_valid_o,
    output wme_pkg::window_read_t window_read_o,
    input  wme_pkg::fme_region_t  window_read_data_i,

    // Slot release to swm
    output logic                release_valid_o,
    output wme_pkg::window_id_t release_window_o,
    output wme_pkg::seq_t       release_seq_o,

    // Refined results to bip
    output logic                 result_valid_o,
    input  logic                 result_ready_i,
    output wme_pkg::fme_result_t result_o,

    input  logic abort_i,
    output logic idle_o
);

  import wme_pkg::*;
  import wme_fme_pkg::*;

  localparam int unsigned LastRow = Cfg.WindowRows - FetchRows;
  localparam int unsigned SlotCols = TileCols;

  typedef enum logic [1:0] {
    BufferFree,
    BufferFilling,
    BufferReady,
    BufferPassing
  } buffer_state_e;

  // One search held with its plane buffer
  typedef struct packed {
    search_t search;
    mv_t cost_pred;
    mv_t [NumPartitions-1:0] best;
    cost_t [NumPartitions-1:0] cost;
    block_t cur;
    logic frac_enable;
    logic [LambdaWidth-1:0] lambda;
  } held_t;

  // Input side
  logic accept;
  held_t incoming;
  logic geometry_valid;
  logic geometry_buffer;
  geometry_t [1:0] geometry;

  // Buffers
  buffer_state_e [1:0] buffer_state_q;
  held_t [1:0] held_q;
  logic fetch_ptr_q;
  logic pass_ptr_q;

  // Fetch
  logic fetch_active_q;
  logic [StepWidth-1:0] fetch_step_q;
  logic fetch_buffer_q;
  logic fetch_last;
  logic shared_busy_q;
  logic share_free;
  logic read_valid_q;
  window_read_t read_q;
  fetch_tag_t read_tag_q;
  logic tag1_valid_q;
  fetch_tag_t tag1_q;
  logic tag2_valid_q;
  fetch_tag_t tag2_q;
  logic release_valid_q;
  window_id_t release_window_q;
  seq_t release_seq_q;

  // Filter to planes
  logic row_write;
  logic row_buffer;
  part_t row_part;
  logic row_strip;
  logic [FetchRows-1:0] row_enable;
  row_index_t [FetchRows-1:0] row_index;
  pixel_t [FetchRows-1:0][StripInt-1:0] int_rows;
  pixel_t [FetchRows-1:0][StripHalf-1:0] hor_rows;
  logic [FetchRows-1:0] ver_enable;
  row_index_t [FetchRows-1:0] ver_index;
  pixel_t [FetchRows-1:0][StripInt-1:0] ver_rows;
  logic dia_write;
  logic dia_buffer;
  part_t dia_part;
  logic dia_strip;
  logic [FetchRows-1:0] dia_enable;
  row_index_t [FetchRows-1:0] dia_index;
  pixel_t [FetchRows-1:0][StripHalf-1:0] dia_rows;
  logic fetch_ready;
  logic filter_busy;

  // Passes
  logic pass_start;
  logic start_ready;
  logic lane_valid;
  logic [1:0] lane_level;
  logic lane_buffer;
  view_sel_t [Quadrants-1:0][QuadViews-1:0] lane_view;
  logic [LevelSlots-1:0][SadWidth-1:0] slot_sad;
  logic final_valid;
  logic [1:0] final_level;
  logic final_buffer;
  mv_t [LevelSlots-1:0] final_vec;
  cost_t [LevelSlots-1:0] final_cost;
  logic select_busy;
  mv_t [1:0][NumPartitions-1:0] held_best;
  mv_t [1:0] held_cost_pred;
  cost_t [1:0][NumPartitions-1:0] held_cost;
  area_ok_t [1:0][NumPartitions-1:0] held_area_ok;
  mv_diff_t [1:0][NumPartitions-1:0] held_pred_diff;
  logic [1:0] held_frac;
  logic [1:0][LambdaWidth-1:0] held_lambda;
  block_t [1:0] held_cur;

  // Results
  localparam int unsigned ResultEntries = 2;
  localparam int unsigned ReadCopies = 2 + 2 * BlockSize;
  logic [1:0] credits_q;
  fme_result_t [ResultEntries-1:0] result_q;
  logic [1:0] result_count_q;
  logic result_write_q;
  logic out_valid_q;
  fme_result_t out_q;
  logic load_out;
  // One read pointer for the search fields, one for the costs and one for each
  // row of the current block and of the prediction, to bound the load of each
  (* keep *) logic [ReadCopies-1:0] result_read_q;
  logic collect_valid_q;
  logic collect_buffer_q;
  mv_t [NumPartitions-1:0] collect_best_q;
  cost_t [NumPartitions-1:0] collect_cost_q;
  logic signed [3:0] pred_offset_x;
  logic signed [3:0] pred_offset_y;
  sample_sel_t pred_sel;
  // Copies of the prediction request and selects, one per quadrant of the
  // prediction registers; synthesis must not join them
  (* keep *) logic [Quadrants-1:0] pred_request_q;
  (* keep *) view_sel_t [Quadrants-1:0][1:0] pred_view_q;
  logic pred_buffer_q;
  block_t pred;
  logic move;
  logic pop;

  // Idle and input ready, both registered
  logic busy;
  logic in_ready_next;
  logic idle_q;
  logic in_ready_q;

  // Incoming search
  always_comb begin
    incoming.search = ime_result_i.search;
    incoming.cost_pred = ime_result_i.cost_pred;
    incoming.best = ime_result_i.best;
    incoming.cost = ime_result_i.cost;
    incoming.cur = ime_result_i.cur;
    incoming.frac_enable = job_table_i[ime_result_i.search.slot].job.frac_enable;
    incoming.lambda = job_table_i[ime_result_i.search.slot].job.lambda;
  end

  // While the ready is high the buffer at the write pointer is free, so it takes
  // whatever ime offers in every such cycle and keeps the search accepted. That
  // way the late valid drives no enable of these registers.
  always_ff @(posedge clk_i) begin
    if (in_ready_q) held_q[fetch_ptr_q] <= incoming;
  end

  // Geometry of the search accepted in the previous cycle
  wme_fme_geometry #(
      .Cfg(Cfg)
  ) u_geometry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i),
      .job_table_i    (job_table_i),
      .filter_length_i(engine_cfg_i.filter_length),
      .accept_i       (accept),
      .accept_buffer_i(fetch_ptr_q),
      .search_i       (ime_result_i.search),
      .best_i         (held_best),
      .cost_pred_i    (held_cost_pred),
      .valid_o        (geometry_valid),
      .buffer_o       (geometry_buffer),
      .geometry_o     (geometry)
  );

  // Fetch sequencer: one window read a cycle over the 56 steps of a search
  assign fetch_last = fetch_step_q == StepWidth'(NumReads - 1);

  // The ready is registered. Once the state allows a search it stays so until one
  // is accepted, so the registered ready is never high where the state forbids it.
  // The shared planes, which normally come free last, are looked ahead by a cycle
  // so that the accept rule keeps its cycle of margin; the other terms count one
  // cycle late. The ready can still be high in the first cycle of an abort, which
  // is harmless because neither ime nor we take a handshake while abort is high.
  assign in_ready_next = (buffer_state_q[fetch_ptr_q] == BufferFree) && !geometry_valid &&
      (!fetch_active_q || fetch_last) && !shared_busy_q;
  assign accept = ime_result_valid_i && in_ready_q && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_ready_q <= 1'b0;
    else
      in_ready_q <= (buffer_state_q[fetch_ptr_q] == BufferFree) && !geometry_valid &&
          (!fetch_active_q || fetch_last) && (!shared_busy_q || share_free) && !accept &&
          !abort_i;
  end

  assign ime_result_ready_o = in_ready_q;

  // Shared planes: set by an accepted search, free once its pass is far enough along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shared_busy_q <= 1'b0;
    else if (abort_i) shared_busy_q <= 1'b0;
    else if (accept) shared_busy_q <= 1'b1;
    else if (share_free) shared_busy_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_step_q   <= '0;
      fetch_buffer_q <= 1'b0;
    end else if (abort_i) begin
      fetch_active_q <= 1'b0;
      fetch_step_q   <= '0;
      fetch_buffer_q <= 1'b0;
    end else if (geometry_valid) begin
      fetch_active_q <= 1'b1;
      fetch_step_q   <= '0;
      fetch_buffer_q <= geometry_buffer;
    end else if (fetch_active_q) begin
      fetch_step_q <= fetch_step_q + 1'b1;
      if (fetch_last) fetch_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fetch_ptr_q <= 1'b0;
    else if (abort_i) fetch_ptr_q <= 1'b0;
    else if (accept) fetch_ptr_q <= !fetch_ptr_q;
  end

  // Window read of the current step; rows are clamped into the window and the
  // tag says how far the returned rows are shifted. The tag also carries the
  // depth held with the search, because the filter clips every row by the depth
  // of its own search and rows of two jobs can be in the filter at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_valid_q <= 1'b0;
    else if (abort_i) read_valid_q <= 1'b0;
    else read_valid_q <= fetch_active_q;
  end

  always_ff @(posedge clk_i) begin
    if (fetch_active_q) begin
      int unsigned part;
      int unsigned strip;
      int unsigned read;
      int row;
      int clamped;
      part  = 0;
      strip = 0;
      read  = 0;
      for (int seg = 0; seg < NumSegments; seg++) begin
        if (int'(fetch_step_q) >= int'(seg_first_step(seg))) begin
          part  = seg_part(seg);
          strip = seg_strip(seg);
          read  = int'(fetch_step_q) - int'(seg_first_step(seg));
        end
      end
      row = int'(geometry[fetch_buffer_q].row[part]) + FetchRows * int'(read);
      clamped = (row < 0) ? 0 : (row > int'(LastRow)) ? int'(LastRow) : row;
      read_q.window <= held_q[fetch_buffer_q].search.window;
      read_q.chained <= held_q[fetch_buffer_q].search.chained;
      read_q.col <= geometry[fetch_buffer_q].col[part][strip];
      read_q.row <= 7'(clamped);
      read_tag_q.buffer <= fetch_buffer_q;
      read_tag_q.part <= part_t'(part);
      read_tag_q.strip <= 1'(strip);
      read_tag_q.read <= 3'(read);
      read_tag_q.shift <= 4'(clamped - row);
      read_tag_q.depth10 <= held_q[fetch_buffer_q].search.depth10;
      read_tag_q.last <= fetch_last;
    end
  end

  assign window_read_valid_o = read_valid_q;
  assign window_read_o = read_q;

  // Tags wait for the window latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_valid_q <= 1'b0;
      tag2_valid_q <= 1'b0;
    end else if (abort_i) begin
      tag1_valid_q <= 1'b0;
      tag2_valid_q <= 1'b0;
    end else begin
      tag1_valid_q <= read_valid_q;
      tag2_valid_q <= tag1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tag1_q <= read_tag_q;
    tag2_q <= tag1_q;
  end

  // Release once the last region of the search is back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) release_valid_q <= 1'b0;
    else if (abort_i) release_valid_q <= 1'b0;
    else
      release_valid_q <= tag2_valid_q && tag2_q.last && held_q[tag2_q.buffer].search.release_valid;
  end

  always_ff @(posedge clk_i) begin
    release_window_q <= held_q[tag2_q.buffer].search.window;
    release_seq_q <= held_q[tag2_q.buffer].search.release_seq;
  end

  assign release_valid_o = release_valid_q;
  assign release_window_o = release_window_q;
  assign release_seq_o = release_seq_q;

  // Interpolation
  wme_fme_filter u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (abort_i),
      .taps_i      (engine_cfg_i.taps),
      .shift_i     (engine_cfg_i.filter_shift),
      .length_i    (engine_cfg_i.filter_length),
      .read_valid_i(tag2_valid_q),
      .read_tag_i  (tag2_q),
      .read_data_i (window_read_data_i),
      .row_write_o (row_write),
      .row_buffer_o(row_buffer),
      .row_part_o  (row_part),
      .row_strip_o (row_strip),
      .row_enable_o(row_enable),
      .row_index_o (row_index),
      .int_rows_o  (int_rows),
      .hor_rows_o  (hor_rows),
      .ver_enable_o(ver_enable),
      .ver_index_o (ver_index),
      .ver_rows_o  (ver_rows),
      .dia_write_o (dia_write),
      .dia_buffer_o(dia_buffer),
      .dia_part_o  (dia_part),
      .dia_strip_o (dia_strip),
      .dia_enable_o(dia_enable),
      .dia_index_o (dia_index),
      .dia_rows_o  (dia_rows),
      .busy_o      (filter_busy)
  );

  // Buffer states. A buffer is ready for its pass once the fetch is ReadyStep reads
  // in: every level's planes are then written before the pass first reads them.
  assign fetch_ready = fetch_active_q && (fetch_step_q == StepWidth'(ReadyStep));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_state_q <= {BufferFree, BufferFree};
    end else if (abort_i) begin
      buffer_state_q <= {BufferFree, BufferFree};
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (accept && fetch_ptr_q == 1'(buffer)) buffer_state_q[buffer] <= BufferFilling;
        if (fetch_ready && fetch_buffer_q == 1'(buffer)) buffer_state_q[buffer] <= BufferReady;
        if (pass_start && pass_ptr_q == 1'(buffer)) buffer_state_q[buffer] <= BufferPassing;
        if (move && collect_buffer_q == 1'(buffer)) buffer_state_q[buffer] <= BufferFree;
      end
    end
  end

  // Pass start
  assign pass_start = !abort_i && (buffer_state_q[pass_ptr_q] == BufferReady) &&
      (credits_q < 2'd2) && start_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pass_ptr_q <= 1'b0;
    else if (abort_i) pass_ptr_q <= 1'b0;
    else if (pass_start) pass_ptr_q <= !pass_ptr_q;
  end

  always_comb begin
    for (int buffer = 0; buffer < 2; buffer++) begin
      held_best[buffer] = held_q[buffer].best;
      held_cost_pred[buffer] = held_q[buffer].cost_pred;
      held_cost[buffer] = held_q[buffer].cost;
      held_area_ok[buffer] = geometry[buffer].area_ok;
      held_pred_diff[buffer] = geometry[buffer].pred_diff;
      held_frac[buffer] = held_q[buffer].frac_enable;
      held_lambda[buffer] = held_q[buffer].lambda;
      held_cur[buffer] = held_q[buffer].cur;
    end
  end

  wme_fme_select u_select (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (abort_i),
      .start_i       (pass_start),
      .start_buffer_i(pass_ptr_q),
      .start_ready_o (start_ready),
      .best_i        (held_best),
      .cost_i        (held_cost),
      .pred_diff_i   (held_pred_diff),
      .area_ok_i     (held_area_ok),
      .frac_enable_i (held_frac),
      .lambda_i      (held_lambda),
      .cost_table_i  (engine_cfg_i.cost_table),
      .lane_valid_o  (lane_valid),
      .lane_level_o  (lane_level),
      .lane_buffer_o (lane_buffer),
      .lane_view_o   (lane_view),
      .slot_sad_i    (slot_sad),
      .final_valid_o (final_valid),
      .final_level_o (final_level),
      .final_buffer_o(final_buffer),
      .final_vec_o   (final_vec),
      .final_cost_o  (final_cost),
      .share_free_o  (share_free),
      .busy_o        (select_busy)
  );

  wme_fme_sad u_sad (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (abort_i),
      .row_write_i  (row_write),
      .row_buffer_i (row_buffer),
      .row_part_i   (row_part),
      .row_strip_i  (row_strip),
      .row_enable_i (row_enable),
      .row_index_i  (row_index),
      .int_rows_i   (int_rows),
      .hor_rows_i   (hor_rows),
      .ver_enable_i (ver_enable),
      .ver_index_i  (ver_index),
      .ver_rows_i   (ver_rows),
      .dia_write_i  (dia_write),
      .dia_buffer_i (dia_buffer),
      .dia_part_i   (dia_part),
      .dia_strip_i  (dia_strip),
      .dia_enable_i (dia_enable),
      .dia_index_i  (dia_index),
      .dia_rows_i   (dia_rows),
      .lane_valid_i (lane_valid),
      .lane_level_i (lane_level),
      .lane_buffer_i(lane_buffer),
      .lane_view_i  (lane_view),
      .cur_i        (held_cur),
      .slot_sad_o   (slot_sad),
      .pred_valid_i (pred_request_q),
      .pred_buffer_i(pred_buffer_q),
      .pred_view_i  (pred_view_q),
      .pred_o       (pred)
  );

  // Collect the finals of the four levels. The 16x16 prediction is sampled right
  // after its level ends; its select is formed as the level-0 final is
  // registered. The final lies within three quarter samples of the integer best,
  // so four bits of the difference suffice.
  assign pred_offset_x = 4'(final_vec[0].x - held_q[final_buffer].best[Part16x16].x);
  assign pred_offset_y = 4'(final_vec[0].y - held_q[final_buffer].best[Part16x16].y);
  assign pred_sel = offset_sel(int'(pred_offset_x), int'(pred_offset_y));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_valid_q  <= 1'b0;
      collect_buffer_q <= 1'b0;
      pred_request_q   <= '0;
    end else if (abort_i) begin
      collect_valid_q <= 1'b0;
      pred_request_q  <= '0;
    end else begin
      pred_request_q <= {Quadrants{final_valid && (final_level == 2'd0)}};
      if (final_valid) collect_buffer_q <= final_buffer;
      if (final_valid && final_level == 2'd3) collect_valid_q <= 1'b1;
      else if (move) collect_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (final_valid && final_level == 2'd0) begin
      pred_buffer_q <= final_buffer;
      for (int quad = 0; quad < Quadrants; quad++) begin
        for (int copy = 0; copy < 2; copy++) begin
          pred_view_q[quad][copy] <= '{active: final_buffer == 1'(copy), sel: pred_sel};
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (final_valid) begin
      for (int slot = 0; slot < LevelSlots; slot++) begin
        if (slot_exists(final_level, slot)) begin
          collect_best_q[level_part(final_level, slot)] <= final_vec[slot];
          collect_cost_q[level_part(final_level, slot)] <= final_cost[slot];
        end
      end
    end
  end

  // Two result entries, an output register and the credits. A pass starts only
  // when its result will find room, so with the collect registers and at most one
  // other result held there is always an entry free: the move never waits for
  // bip's ready. The output register loads only from registered state, and bip's
  // ready reaches only the valid and the credits, because the result bus runs to
  // the far edge of the unit. A result waits one cycle in its entry, and the
  // output is empty for a cycle after each pop.
  assign move = collect_valid_q && !abort_i;
  assign load_out = !out_valid_q && (result_count_q != 2'd0) && !abort_i;
  assign pop = out_valid_q && result_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_count_q <= '0;
      result_write_q <= 1'b0;
      result_read_q <= '0;
      out_valid_q <= 1'b0;
      credits_q <= '0;
    end else if (abort_i) begin
      result_count_q <= '0;
      result_write_q <= 1'b0;
      result_read_q <= '0;
      out_valid_q <= 1'b0;
      credits_q <= '0;
    end else begin
      result_count_q <= result_count_q + 2'(move) - 2'(load_out);
      if (move) result_write_q <= !result_write_q;
      if (load_out) result_read_q <= ~result_read_q;
      if (load_out) out_valid_q <= 1'b1;
      else if (pop) out_valid_q <= 1'b0;
      credits_q <= credits_q + 2'(pass_start) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ResultEntries; entry++) begin
      if (move && result_write_q == 1'(entry)) begin
        result_q[entry].search <= held_q[collect_buffer_q].search;
        result_q[entry].cost_pred <= held_q[collect_buffer_q].cost_pred;
        result_q[entry].best <= collect_best_q;
        result_q[entry].cost <= collect_cost_q;
        result_q[entry].cur <= held_q[collect_buffer_q].cur;
        result_q[entry].pred <= pred;
      end
    end
  end

  // Output register, loaded from the entry at the read pointer
  always_ff @(posedge clk_i) begin
    if (load_out) begin
      out_q.search <= result_q[result_read_q[0]].search;
      out_q.cost_pred <= result_q[result_read_q[0]].cost_pred;
      out_q.best <= result_q[result_read_q[1]].best;
      out_q.cost <= result_q[result_read_q[1]].cost;
      for (int row = 0; row < BlockSize; row++) begin
        out_q.cur[row]  <= result_q[result_read_q[2+row]].cur[row];
        out_q.pred[row] <= result_q[result_read_q[2+BlockSize+row]].pred[row];
      end
    end
  end

  assign result_valid_o = out_valid_q;
  assign result_o = out_q;

  // Idle is registered. From an idle state only an accepted search makes us busy,
  // so an offered ime result counts as busy and the registered idle is never high
  // in a cycle where the state is busy. It falls and rises one cycle late.
  assign busy = (buffer_state_q != {BufferFree, BufferFree}) || geometry_valid ||
      fetch_active_q || read_valid_q || tag1_valid_q || tag2_valid_q || filter_busy ||
      select_busy || collect_valid_q || (result_count_q != 2'd0) || out_valid_q ||
      (pred_request_q != '0) ||
      shared_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) idle_q <= 1'b1;
    else idle_q <= !busy && !ime_result_valid_i;
  end

  assign idle_o = idle_q;

`ifndef SYNTHESIS
  if (seg_first_step(
          NumSegments
      ) != NumReads || seg_part(
          NumSegments - 1
      ) != NumPartitions - 1 || ReadyStep >= NumReads) begin : gen_read_count_check
    $error("NumReads or NumSegments does not match the strip reads");
  end

  result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && !result_ready_i && !abort_i |=> abort_i || result_valid_o);
  result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && !result_ready_i && !abort_i |=> abort_i || $stable(
      result_o
  ));
  input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ime_result_valid_i |-> !$isunknown(
      ime_result_i.search
  ));
  no_accept_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !accept);
  no_ready_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i && $past(
      abort_i
  ) |-> !ime_result_ready_o);
  ready_follows_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ime_result_ready_o |-> in_ready_next);
  idle_follows_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !busy);
  idle_holds_no_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> buffer_state_q == {BufferFree, BufferFree});
  result_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move |-> result_count_q < 2'd2);
  result_count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_count_q <= 2'(ResultEntries) && result_count_q + 2'(out_valid_q) <= credits_q);
  result_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (result_count_q == 2'd1) == (result_write_q != result_read_q[0]));
  result_read_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_read_q == '0 || result_read_q == '1);
  pred_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_request_q == '0 || pred_request_q == '1);
  pred_select_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_request_q[0] |-> pred_view_q == {Quadrants{pred_view_q[0]}});
  pred_offset_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      final_valid && final_level == 2'd0 |->
      mv_comp_t'(pred_offset_x) == final_vec[0].x - held_q[final_buffer].best[Part16x16].x &&
      mv_comp_t'(pred_offset_y) == final_vec[0].y - held_q[final_buffer].best[Part16x16].y);
  credits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= 2'd2);
  read_rows_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_read_valid_o |-> window_read_o.row <= 7'(LastRow));
  read_cols_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_read_valid_o && !window_read_o.chained |->
      window_read_o.col < 8'(SlotCols * Cfg.WindowSlots));
  collect_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      final_valid && final_level == 2'd0 |-> !collect_valid_q || move);
  // Back-to-back results leave one pass apart
  result_spacing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pop ##1 !pop [* (PassCycles - 1)] ##1 pop);
  fetch_ahead_of_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_start |-> buffer_state_q[pass_ptr_q] == BufferReady);
  accept_after_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !shared_busy_q);
  // The held search, whose depth the tags carry, is never written while it is fetched
  fetch_search_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_active_q |-> !(in_ready_q && fetch_ptr_q == fetch_buffer_q));
  ready_step_in_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_ready |-> buffer_state_q[fetch_buffer_q] == BufferFilling);
`endif

endmodule
