// Integer motion estimation. Searches from mvp are prepared, started once their
// window region is filled, and issued as one 19x16 window read a cycle; four adjacent
// candidates of each read go through the SAD tree, the vector cost and the running
// partition minima, and every finished search leaves as one result to fme, in order.
// The 16x16 SADs of every region read also leave, with their block and region, as
// one beat of the SAD stream to agg.
module wme_ime #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_i,
    input wme_pkg::engine_cfg_t engine_cfg_i,

    // Searches with predictors from mvp
    input  logic              cmd_valid_i,
    output logic              cmd_ready_o,
    input  wme_pkg::ime_cmd_t cmd_i,

    // Current blocks from cur
    input  logic            block_valid_i,
    output logic            block_ready_o,
    input  wme_pkg::block_t block_i,

    // Window port
    input  wme_pkg::seq_t         [wme_pkg::NumWindows-1:0] filled_seq_i,
    output logic                                            window_read_valid_o,
    output wme_pkg::window_read_t                           window_read_o,
    input  wme_pkg::ime_region_t                            window_read_data_i,

    // Integer results to fme
    output logic                 result_valid_o,
    input  logic                 result_ready_i,
    output wme_pkg::ime_result_t result_o,

    // Search finished in ime, to sched
    output logic             done_valid_o,
    output wme_pkg::search_t done_o,

    // SAD stream to agg, and its room for further searches
    output logic               sad_valid_o,
    output wme_pkg::sad_beat_t sad_o,
    input  logic               agg_ready_i,

    output logic array_busy_o,

    input  logic abort_i,
    output logic idle_o
);

  import wme_pkg::*;
  import wme_ime_pkg::*;

  localparam int unsigned ProgressBound = 8192;
  localparam int unsigned InfoDepth = OutstandingSearches + 1;
  localparam int unsigned CommandDepth = 2;

  function automatic logic region_filled(seq_t filled_count, seq_t right);
    seq_t ahead;
    ahead = filled_count - right;
    return (ahead != '0) && !ahead[SeqWidth-1];
  endfunction

  // Command queue, so that ready does not wait for the start decision
  logic command_valid;
  ime_cmd_t command;
  logic command_push_ready;
  logic [$clog2(CommandDepth+1)-1:0] command_count;
  logic command_advance;

  wme_fifo #(
      .data_t(ime_cmd_t),
      .Depth (CommandDepth)
  ) u_command_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(cmd_valid_i && !abort_i),
      .push_ready_o(command_push_ready),
      .push_data_i(cmd_i),
      .pop_valid_o(command_valid),
      .pop_ready_i(command_advance),
      .pop_data_o(command),
      .count_o(command_count)
  );

  assign cmd_ready_o = command_push_ready && !abort_i;

  // Prepared search
  logic  prep_valid_q;
  prep_t prep_q;
  prep_t prep_d;
  logic  start;

  assign command_advance = command_valid && !abort_i && (!prep_valid_q || start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
    end else if (abort_i) begin
      prep_valid_q <= 1'b0;
    end else if (command_advance) begin
      prep_valid_q <= 1'b1;
    end else if (start) begin
      prep_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (command_advance) prep_q <= prep_d;
  end

  // Range, region bounds and ring bases of the search
  always_comb begin
    mv_comp_t range_x;
    mv_comp_t range_y;
    logic [6:0] refine_x;
    logic [4:0] refine_y;
    range_x = mv_comp_t'(job_table_i[command.search.slot].job.range_x);
    range_y = mv_comp_t'(job_table_i[command.search.slot].job.range_y);
    refine_x = job_table_i[command.search.slot].job.refine_x;
    refine_y = job_table_i[command.search.slot].job.refine_y;
    prep_d.cmd = command;
    prep_d.refine_x = mv_comp_t'(refine_x);
    prep_d.refine_y = mv_comp_t'(refine_y);
    prep_d.low_x = command.search.center.x - range_x;
    prep_d.low_y = command.search.center.y - range_y;
    prep_d.high_x = command.search.center.x + (range_x - (prep_d.refine_x <<< 1));
    prep_d.high_y = command.search.center.y + (range_y - (prep_d.refine_y <<< 1));
    prep_d.origin_x = command.search.center.x - prep_d.refine_x;
    prep_d.origin_y = command.search.center.y - prep_d.refine_y;
    prep_d.col_base = {command.search.seq_left[3:0], 4'b0} + {command.search.bx[3:0], 4'b0} -
        command.search.win_x0[7:0];
    prep_d.row_base = {command.search.by[2:0], 4'b0} - command.search.win_y0[6:0];
    prep_d.groups = GroupWidth'((refine_x + 7'd2) >> 1);
    prep_d.rows = {refine_y, 1'b1};
    prep_d.last_lanes = refine_x[0] ? 4'b0111 : 4'b0001;
  end

  // Lambda tables in two banks. The next job's table is loaded into the bank that
  // the current job does not use as soon as its first search is in the command FIFO
  // or prepared, so the first search of a job starts right behind the previous job.
  // A bank is only reloaded once every search that used it has left as a result.
  typedef logic [$clog2(OutstandingSearches+1)-1:0] bank_count_t;

  logic current_bank_q;
  logic next_loaded_q;
  bank_count_t [1:0] bank_users_q;
  logic [1:0] table_ready;
  lambda_table_t [1:0] lambda_tables;
  logic next_bank;
  logic prep_first;
  logic command_first;
  slot_t load_slot;
  logic table_load;
  logic next_ready;
  logic start_bank;
  info_t info_head;
  logic result_pop;
  logic pipe_empty;

  assign next_bank = !current_bank_q;
  assign prep_first = prep_valid_q && prep_q.cmd.search.first;
  assign command_first = command_valid && command.search.first;
  assign load_slot = prep_first ? prep_q.cmd.search.slot : command.search.slot;
  assign table_load = !abort_i && !next_loaded_q && (prep_first || command_first) &&
      (bank_users_q[next_bank] == '0);
  assign next_ready = next_loaded_q && table_ready[next_bank];
  assign start_bank = prep_q.cmd.search.first ? next_bank : current_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_bank_q <= 1'b0;
      next_loaded_q  <= 1'b0;
    end else if (abort_i) begin
      next_loaded_q <= 1'b0;
    end else if (start && prep_q.cmd.search.first) begin
      current_bank_q <= next_bank;
      next_loaded_q  <= 1'b0;
    end else if (table_load) begin
      next_loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_users_q <= '0;
    end else if (abort_i) begin
      bank_users_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        logic add;
        logic remove;
        add = start && start_bank == 1'(bank);
        remove = result_pop && info_head.bank == 1'(bank);
        if (add && !remove) bank_users_q[bank] <= bank_users_q[bank] + 1'b1;
        else if (remove && !add) bank_users_q[bank] <= bank_users_q[bank] - 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : gen_table
    wme_lambda_table u_lambda_table (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .load_i(table_load && next_bank == 1'(bank)),
        .lambda_i(job_table_i[load_slot].job.lambda),
        .cost_table_i(engine_cfg_i.cost_table),
        .ready_o(table_ready[bank]),
        .table_o(lambda_tables[bank])
    );
  end

  // Current blocks
  block_t [BlockBuffers-1:0] block_buffer_q;
  logic [BlockBuffers-1:0][1:0] block_users_q;
  block_index_t block_latest_q;
  block_index_t block_free;
  logic block_free_valid;
  block_index_t start_block;

  always_comb begin
    block_free = '0;
    block_free_valid = 1'b0;
    for (int index = BlockBuffers - 1; index >= 0; index--) begin
      if (block_users_q[index] == '0 && block_latest_q != block_index_t'(index)) begin
        block_free = block_index_t'(index);
        block_free_valid = 1'b1;
      end
    end
  end

  assign start_block   = prep_q.cmd.search.cur_new ? block_free : block_latest_q;
  assign block_ready_o = start && prep_q.cmd.search.cur_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_users_q  <= '0;
      block_latest_q <= '0;
    end else if (abort_i) begin
      block_users_q <= '0;
    end else begin
      for (int index = 0; index < BlockBuffers; index++) begin
        logic add;
        logic remove;
        add = start && start_block == block_index_t'(index);
        remove = result_pop && info_head.block == block_index_t'(index);
        if (add && !remove) block_users_q[index] <= block_users_q[index] + 1'b1;
        else if (remove && !add) block_users_q[index] <= block_users_q[index] - 1'b1;
      end
      if (block_ready_o) block_latest_q <= block_free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_ready_o) block_buffer_q[block_free] <= block_i;
  end

  // Three buffers on a two-bit index: select by compare, so index 3 reads zero
  function automatic block_t block_at(block_t [BlockBuffers-1:0] buffers, block_index_t index);
    block_t selected;
    selected = '0;
    for (int buffer = 0; buffer < BlockBuffers; buffer++) begin
      if (index == block_index_t'(buffer)) selected = buffers[buffer];
    end
    return selected;
  endfunction

  // Search start
  logic set_q;
  logic context_free;
  logic info_ready;
  logic info_valid;
  logic [$clog2(InfoDepth+1)-1:0] info_count;
  logic filled;
  logic outstanding_room;

  // The FIFO has a spare entry; starts are limited by the count, because two sets of
  // minima and the result register can serve three outstanding searches only. The
  // push ready is still part of the start, so a full FIFO can never drop a search.
  assign outstanding_room = info_count < ($clog2(InfoDepth + 1))'(OutstandingSearches);
  assign filled = region_filled(
      filled_seq_i[prep_q.cmd.search.window], prep_q.cmd.search.seq_right
  );
  assign start = prep_valid_q && !abort_i && context_free && outstanding_room && info_ready &&
      filled && (!prep_q.cmd.search.cur_new || block_valid_i) &&
      (!prep_q.cmd.search.first || next_ready) && agg_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= 1'b0;
    end else if (abort_i) begin
      set_q <= 1'b0;
    end else if (start) begin
      set_q <= !set_q;
    end
  end

  wme_fifo #(
      .data_t(info_t),
      .Depth (InfoDepth)
  ) u_info_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(start),
      .push_ready_o(info_ready),
      .push_data_i(
      '{
          search: prep_q.cmd.search,
          cost_pred: prep_q.cmd.cost_pred,
          block: start_block,
          bank: start_bank
      }
      ),
      .pop_valid_o(info_valid),
      .pop_ready_i(result_pop),
      .pop_data_o(info_head),
      .count_o(info_count)
  );

  // Window reads
  tag_t [TagStages-1:0] tag_q;
  beat_header_t [SadStage:0] header_q;
  candidate_t candidate;
  logic issue_busy;
  logic pass_done;
  logic pass_done_context;
  mv_t pass_best;

  wme_ime_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .start_i(start),
      .start_data_i(prep_q),
      .start_set_i(set_q),
      .start_block_i(start_block),
      .start_bank_i(start_bank),
      .context_free_o(context_free),
      .pass_done_i(pass_done),
      .pass_done_context_i(pass_done_context),
      .pass_best_i(pass_best),
      .filled_seq_i(filled_seq_i),
      .read_valid_o(window_read_valid_o),
      .read_o(window_read_o),
      .tag_o(tag_q[0]),
      .candidate_o(candidate),
      .header_o(header_q[0]),
      .done_valid_o(done_valid_o),
      .done_o(done_o),
      .busy_o(issue_busy)
  );

  assign array_busy_o = window_read_valid_o;

  // Filter settings belong to the fractional search
  logic unused_engine_cfg;
  assign unused_engine_cfg = ^{engine_cfg_i.taps, engine_cfg_i.filter_shift,
                               engine_cfg_i.filter_length};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q[TagStages-1:1] <= '0;
    end else if (abort_i) begin
      tag_q[TagStages-1:1] <= '0;
    end else begin
      tag_q[TagStages-1:1] <= tag_q[TagStages-2:0];
    end
  end

  always_comb begin
    pipe_empty = !issue_busy;
    for (int stage = 0; stage < TagStages; stage++) begin
      if (tag_q[stage].valid) pipe_empty = 1'b0;
    end
  end

  // Evaluation
  partition_sads_t [Lanes-1:0] sad;
  partition_costs_t [Lanes-1:0] cost;
  key_tail_t [Lanes-1:0] key_tail;

  wme_ime_sad_tree u_sad_tree (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .capture_i(tag_q[DataStage].valid),
      .region_i(window_read_data_i),
      .block_i(block_at(block_buffer_q, tag_q[DataStage].block)),
      .lanes_i(tag_q[DataStage].lanes),
      .sad_o(sad)
  );

  wme_ime_cost u_cost (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(tag_q[0].valid),
      .candidate_i(candidate),
      .tables_i(lambda_tables),
      .bank_i(tag_q[0].bank),
      .sad_i(sad),
      .cost_o(cost),
      .key_tail_o(key_tail)
  );

  logic [1:0] set_final;
  partition_keys_t [1:0] minima;
  logic take;
  logic out_set_q;
  logic minima_busy;

  wme_ime_minima u_minima (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .tag_i(tag_q[KeyStage]),
      .cost_i(cost),
      .key_tail_i(key_tail),
      .final_o(set_final),
      .minima_o(minima),
      .take_i(take),
      .take_set_i(out_set_q),
      .pass_done_o(pass_done),
      .pass_done_context_o(pass_done_context),
      .pass_best_o(pass_best),
      .busy_o(minima_busy)
  );

  // SAD stream
  logic beat_valid;
  logic sad_valid_q;
  sad_beat_t sad_q;

  assign beat_valid = tag_q[SadStage].valid && tag_q[SadStage].region;

  always_ff @(posedge clk_i) begin
    header_q[SadStage:1] <= header_q[SadStage-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sad_valid_q <= 1'b0;
    end else if (abort_i) begin
      sad_valid_q <= 1'b0;
    end else begin
      sad_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid) begin
      sad_q.slot <= header_q[SadStage].slot;
      sad_q.search <= header_q[SadStage].search;
      sad_q.bx <= header_q[SadStage].bx;
      sad_q.by <= header_q[SadStage].by;
      sad_q.job_last <= header_q[SadStage].job_last;
      sad_q.member <= header_q[SadStage].member;
      sad_q.record_addr <= header_q[SadStage].record_addr;
      sad_q.pass_last <= header_q[SadStage].pass_last;
      sad_q.cost_pred <= header_q[SadStage].cost_pred;
      sad_q.region <= header_q[SadStage].region;
      sad_q.refine_x <= header_q[SadStage].refine_x;
      sad_q.refine_y <= header_q[SadStage].refine_y;
      sad_q.vector <= header_q[SadStage].vector;
      sad_q.lanes <= tag_q[SadStage].lanes;
      sad_q.first <= header_q[SadStage].first;
      sad_q.last <= tag_q[SadStage].last;
      for (int lane = 0; lane < Lanes; lane++) begin
        sad_q.sad[lane] <= sad16_t'(sad[lane][Part16x16]);
      end
    end
  end

  assign sad_valid_o = sad_valid_q;
  assign sad_o = sad_q;

  // Result register
  logic result_valid_q;
  partition_keys_t result_keys_q;

  assign take = set_final[out_set_q] && (!result_valid_q || result_ready_i) && !abort_i;
  assign result_pop = result_valid_q && result_ready_i && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      out_set_q <= 1'b0;
    end else if (abort_i) begin
      result_valid_q <= 1'b0;
      out_set_q <= 1'b0;
    end else begin
      if (take) begin
        result_valid_q <= 1'b1;
        out_set_q <= !out_set_q;
      end else if (result_pop) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) result_keys_q <= minima[out_set_q];
  end

  assign result_valid_o = result_valid_q;

  always_comb begin
    result_o.search = info_head.search;
    result_o.cost_pred = info_head.cost_pred;
    for (int part = 0; part < NumPartitions; part++) begin
      result_o.best[part] = key_vector(result_keys_q[part][2*MvWidth-1:0]);
      result_o.cost[part] = result_keys_q[part][KeyWidth-1-:CostWidth];
    end
    result_o.cur = block_at(block_buffer_q, info_head.block);
  end

  assign idle_o = (command_count == '0) && !prep_valid_q && (info_count == '0) && pipe_empty &&
      !minima_busy && !result_valid_q && !sad_valid_q &&
      !(next_loaded_q && !table_ready[next_bank]);

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the lint counts disable iff as a synchronous reset use
  localparam int unsigned ProgressWaitWidth = $clog2(ProgressBound + 1);

  logic [ProgressWaitWidth-1:0] progress_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_wait_q <= '0;
    end else if (abort_i || start || !prep_valid_q || !filled || !outstanding_room ||
                 !agg_ready_i || (prep_q.cmd.search.cur_new && !block_valid_i) ||
                 (prep_first && !next_loaded_q && bank_users_q[next_bank] != '0)) begin
      progress_wait_q <= '0;
    end else begin
      progress_wait_q <= progress_wait_q + 1'b1;
    end
  end

  filled_search_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prep_valid_q |-> progress_wait_q < ProgressWaitWidth'(ProgressBound));

  logic cmd_waiting;
  logic block_waiting;
  logic result_waiting;

  assign cmd_waiting = cmd_valid_i && !cmd_ready_o && !abort_i;
  assign block_waiting = block_valid_i && !block_ready_o && !abort_i;
  assign result_waiting = result_valid_o && !result_ready_i && !abort_i;

  // verilog_format: off
  cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_waiting |=> abort_i || cmd_valid_i && $stable(cmd_i));
  // verilog_format: on

  // verilog_format: off
  block_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_waiting |=> abort_i || block_valid_i && $stable(block_i));
  // verilog_format: on

  // verilog_format: off
  result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_waiting |=> abort_i || result_valid_o && $stable(result_o));
  // verilog_format: on

  result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> !$isunknown(result_o));

  read_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !abort_i && start |-> filled);

  info_room_with_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_room |-> info_ready);

  block_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !abort_i && block_ready_o |-> block_free_valid);

  result_has_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_q |-> info_valid);

  // Lambda table banks
  slot_t [1:0] bank_slot_q;
  logic [1:0][LambdaWidth-1:0] bank_lambda_q;

  always_ff @(posedge clk_i) begin
    if (table_load) begin
      bank_slot_q[next_bank]   <= load_slot;
      bank_lambda_q[next_bank] <= job_table_i[load_slot].job.lambda;
    end
  end

  for (genvar stage = 0; stage <= TableStage; stage++) begin : gen_bank_checks
    // verilog_format: off
    read_bank_loaded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_q[stage].valid |->
        table_ready[tag_q[stage].bank] && !(table_load && next_bank == tag_q[stage].bank));
    // verilog_format: on
  end

  load_into_unused_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    table_load |-> bank_users_q[next_bank] == '0);

  // verilog_format: off
  search_uses_own_job_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> table_ready[start_bank] && bank_slot_q[start_bank] == prep_q.cmd.search.slot &&
      bank_lambda_q[start_bank] == job_table_i[prep_q.cmd.search.slot].job.lambda);
  // verilog_format: on

  bank_users_match_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(bank_users_q[0]) + 32'(bank_users_q[1]) == 32'(info_count));

  read_row_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_read_valid_o |-> 32'(window_read_o.row) + ImeRegionRows <= Cfg.WindowRows);

  done_with_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> window_read_valid_o);

  // The read request is the issue stage's register, which swm times as a register
  // output. So abort drops it only from the next cycle, and a request of the first
  // abort cycle still reads the window.
  read_dropped_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |=> !window_read_valid_o);

  read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_read_valid_o |-> !$isunknown(window_read_o));

  // SAD stream
  logic pass_open_q;
  logic [$clog2(OutstandingSearches+2)-1:0] passes_waiting_q;
  logic pass_begins;

  assign pass_begins = sad_valid_o && sad_o.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_open_q <= 1'b0;
      passes_waiting_q <= '0;
    end else if (abort_i) begin
      pass_open_q <= 1'b0;
      passes_waiting_q <= '0;
    end else begin
      if (sad_valid_o) pass_open_q <= !sad_o.last;
      if (start && !pass_begins) passes_waiting_q <= passes_waiting_q + 1'b1;
      else if (pass_begins && !start) passes_waiting_q <= passes_waiting_q - 1'b1;
    end
  end

  beat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sad_valid_o |-> !$isunknown(sad_o));

  // verilog_format: off
  beat_first_opens_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sad_valid_o |-> sad_o.first == !pass_open_q);
  // verilog_format: on

  // A pass has no bubble, so agg sees its beats back to back
  // verilog_format: off
  pass_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !abort_i && sad_valid_o && !sad_o.last |=> abort_i || sad_valid_o);
  // verilog_format: on

  // agg sizes its queue for the searches started ahead of their passes
  passes_waiting_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(passes_waiting_q) <= OutstandingSearches);

  passes_waiting_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !abort_i && pass_begins |-> passes_waiting_q != '0 || start);

  start_with_agg_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> agg_ready_i);

  // Sample depth
  localparam int unsigned BlockCostLimit = 2 ** (Sad16Width + 1);

  logic block_high_clear;

  always_comb begin
    block_high_clear = 1'b1;
    for (int row = 0; row < BlockSize; row++) begin
      for (int col = 0; col < BlockSize; col++) begin
        if (block_i[row][col] >= pixel_t'(2 ** MsbWidth)) block_high_clear = 1'b0;
      end
    end
  end

  // cur zero-extends the samples of an 8-bit job
  eight_bit_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_ready_o && !prep_q.cmd.search.depth10 |-> block_high_clear);

  // A 10-bit 16x16 SAD plus a vector cost still fits the record's cost fields
  for (genvar part = 0; part < NumPartitions; part++) begin : gen_cost_bound
    result_cost_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> 32'(result_o.cost[part]) < BlockCostLimit);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
