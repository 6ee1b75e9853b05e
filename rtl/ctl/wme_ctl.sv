// Registers, job table, checks and completions of Watzmann-ME. Slots are
// taken and freed strictly in ring order, so the entry k places later sits k slots
// on and the oldest slot is always the next to complete. Descriptors are checked one
// at a time in ring order, and a producer named by a positive offset is checked when
// that later descriptor is checked. A descriptor with further references brings its
// search table into the parameter RAM, and its check covers the table searches and
// plans its passes.
module wme_ctl #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg,
    parameter type lite_req_t = wme_pkg::lite_req_t,
    parameter type lite_rsp_t = wme_pkg::lite_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Register port and interrupt
    input  lite_req_t reg_req_i,
    output lite_rsp_t reg_rsp_o,
    output logic      irq_o,

    // Job table and register state seen by the units
    output wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_o,
    output logic [wme_pkg::JobSlots-1:0] job_aggregate_o,
    output wme_pkg::engine_cfg_t engine_cfg_o,

    // Job start from sched, and its registered flag that no table entry can start
    input logic           job_start_valid_i,
    input wme_pkg::slot_t job_start_slot_i,
    input logic           start_stalled_i,

    // Descriptor reads through rdma
    output logic                desc_req_valid_o,
    input  logic                desc_req_ready_i,
    output wme_pkg::read_req_t  desc_req_o,
    input  logic                desc_beat_valid_i,
    input  wme_pkg::read_beat_t desc_beat_i,

    // Read errors of job traffic
    input logic           read_error_valid_i,
    input wme_pkg::slot_t read_error_slot_i,

    // Job completion at the write port
    input logic               job_done_valid_i,
    input wme_pkg::job_done_t job_done_i,

    // Completion entry writes through wdma
    output logic                             completion_valid_o,
    input  logic                             completion_ready_i,
    output wme_pkg::completion_write_t       completion_o,
    input  logic                             completion_done_valid_i,
    input  logic                       [1:0] completion_done_resp_i,

    // Counter events
    input logic [wme_pkg::NumClients-1:0] read_beat_i,
    input logic                           write_beat_i,
    input logic                           array_busy_i,
    input logic                           stripe_active_i,

    // Search parameters of a pass, one cycle after the request
    input  logic                   param_req_valid_i,
    input  wme_pkg::slot_t         param_req_slot_i,
    input  wme_pkg::job_search_t   param_req_search_i,
    output wme_pkg::search_param_t param_o,

    // Abort
    output logic abort_o,
    input  logic units_idle_i
);

  import wme_pkg::*;
  import wme_ctl_pkg::*;

  localparam int unsigned CountWidth = $clog2(JobSlots + 1);

  // The start flag of sched is three register stages behind the job table, so a full
  // table must hold still for that long before the flag describes it
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);

  typedef enum logic [1:0] {
    SlotFree,
    SlotFetch,
    SlotReady,
    SlotValid
  } slot_state_e;

  typedef enum logic {
    CheckIdle,
    CheckWait
  } check_state_e;

  // Register block
  logic enable;
  logic abort_start;
  logic init;
  logic busy;
  logic [NumIrqs-1:0] irq_set;
  desc_line_t desc_base;
  ring_size_t desc_size;
  ring_pos_t desc_prod;
  cmpl_entry_t cmpl_base;
  ring_size_t cmpl_size;
  ring_pos_t cmpl_cons;

  // Block state
  logic abort_q;
  logic halted_q;
  logic [FaultStatusWidth-1:0] fault_status_q;
  addr_t fault_addr_q;
  logic fault_line_pending_q;
  logic [RingPosWidth:0] fault_line_offset_q;
  ring_pos_t desc_cons_q;
  ring_pos_t cmpl_prod_q;

  // Slots
  slot_state_e state_q[JobSlots];
  job_t job_q[JobSlots];
  logic aggregate_q[JobSlots];
  ring_pos_t ring_index_q[JobSlots];
  history_index_t seq_q[JobSlots];
  run_t run_q[JobSlots];
  logic [1:0] half_done_q[JobSlots];
  logic runnable_q[JobSlots];
  logic started_q[JobSlots];
  logic done_q[JobSlots];
  logic read_error_q[JobSlots];
  logic write_error_q[JobSlots];
  logic [7:0] reason_q[JobSlots];
  logic [7:0] held_reason_q[JobSlots];
  logic [NumProducers-1:0] producer_used_q[JobSlots];
  earlier_mask_t earlier_mask_q[JobSlots];
  later_mask_t later_mask_q[JobSlots];
  later_mask_t pending_q[JobSlots];
  ring_pos_t [NumProducers-1:0] producer_index_q[JobSlots];
  pass_plan_t plan_q[JobSlots];
  logic [NumSearches-1:0][31:0] cost_sum_q[JobSlots];
  logic [1:0][31:0] bi_sum_q[JobSlots];
  logic slot_failed[JobSlots];

  // Ring positions
  slot_t alloc_slot_q;
  slot_t retire_slot_q;
  slot_t check_slot_q;
  logic [CountWidth-1:0] count_q;
  ring_pos_t fetch_index_q;
  history_index_t fetch_seq_q;
  history_index_t retire_seq_q;

  // Descriptor reads
  logic fetch_room;
  logic fetch_start;
  ring_pos_t fetch_index_next;
  logic [JobSlots-1:0] slot_fetching;
  logic fetch_busy;
  slot_t beat_slot;
  logic [2:0] beat_part;
  logic beat_half;
  logic beat_store;
  logic table_store;
  logic desc_error;
  logic desc_error_table;
  logic desc_fault;
  logic [JobSlots-1:0] slot_loaded;
  logic [JobSlots-1:0] slot_hold;
  slot_t fetch_slot;
  logic fault_table_q;
  logic [2:0] fault_burst_q;
  slot_t fault_slot_q;

  // Parameter RAM: the addresses of each table search, and its producers and distances
  localparam int unsigned ParamDepth = JobSlots * NumJobSearches;
  localparam int unsigned ParamAddrWidth = $clog2(ParamDepth);
  localparam int unsigned AddressBits = 4 * 32;
  localparam int unsigned LinkBits = $bits(search_param_t) - AddressBits;

  logic table_beat_q;
  slot_t table_slot_q;
  table_entry_t table_entry_q;
  logic table_links_q;
  logic [AddressBits-1:0] table_data_q;
  logic table_write;
  logic [ParamAddrWidth-1:0] table_write_addr;
  logic param_read;
  logic [ParamAddrWidth-1:0] param_read_addr;
  logic [AddressBits-1:0] param_addresses;
  logic [LinkBits-1:0] param_links;
  search_param_t param_ram;
  search_param_t param_desc_q;
  logic param_from_table_q;

  // Checks
  check_state_e check_state_q;
  logic check_start;
  logic check_done;
  logic check_write;
  logic [7:0] field_reason;
  logic [7:0] aggregate_reason;
  logic [NumProducers-1:0] check_used;
  logic check_bad;
  ring_pos_t [NumProducers-1:0] check_index;
  earlier_mask_t check_earlier_mask;
  later_mask_t check_later_mask;
  logic earlier_fail;
  logic [7:0] check_reason;
  run_t check_run;
  job_t check_job;
  logic named_match[JobSlots];
  later_mask_t named_rest[JobSlots];
  logic check_further;
  logic check_further_q;
  logic check_abandon;
  logic validate_done;
  logic validate_done_q;
  logic search_start;
  logic search_done;
  logic search_read_valid;
  logic search_read_ready;
  job_search_t search_read_search;
  rule_set_t search_fail;
  rule_set_t table_fail;
  logic [NumTableProducers-1:0] table_used;
  ring_pos_t [NumTableProducers-1:0] table_index;
  logic table_bad;
  earlier_mask_t table_earlier_mask;
  later_mask_t table_later_mask;
  logic [NumDescProducers-1:0] desc_used;
  logic [NumDescProducers-1:0] desc_bad;
  logic [NumDescProducers-1:0] desc_earlier;
  distance_t [NumDescProducers-1:0] desc_distance;
  ring_pos_t [NumDescProducers-1:0] desc_index;
  pass_plan_t search_plan;
  pass_plan_t check_plan;
  logic named_ok[JobSlots];

  // Full table that cannot start
  logic table_full;
  logic table_still;
  logic [SettleWidth-1:0] settle_q;
  logic fail_oldest;

  // Completion
  logic oldest_ready;
  logic later_finished;
  logic later_started;
  logic earlier_source_failed;
  logic source_failed;
  logic retire;
  logic cmpl_fault;
  addr_t cmpl_fault_addr;
  logic cmpl_full;
  logic cmpl_busy;
  logic retire_failed;
  logic retire_faulted;
  logic [NumSearches-1:0] oldest_present;
  logic [1:0] oldest_bi_present;

  // Abort
  logic abort_end;
  logic clear_table;

  function automatic ring_pos_t next_index(ring_pos_t index, ring_size_t size);
    return (RingSizeWidth'(index) + 1'b1 == size) ? '0 : index + 1'b1;
  endfunction

  // Registers
  wme_ctl_regs #(
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp_o),
      .irq_o(irq_o),
      .enable_o(enable),
      .abort_start_o(abort_start),
      .init_o(init),
      .busy_i(busy),
      .halted_i(halted_q),
      .aborting_i(abort_q),
      .completion_full_i(cmpl_full),
      .irq_set_i(irq_set),
      .fault_status_i(fault_status_q),
      .fault_addr_i(fault_addr_q),
      .desc_base_o(desc_base),
      .desc_size_o(desc_size),
      .desc_prod_o(desc_prod),
      .desc_cons_i(desc_cons_q),
      .cmpl_base_o(cmpl_base),
      .cmpl_size_o(cmpl_size),
      .cmpl_cons_o(cmpl_cons),
      .cmpl_prod_i(cmpl_prod_q),
      .engine_cfg_o(engine_cfg_o),
      .read_beat_i(read_beat_i),
      .write_beat_i(write_beat_i),
      .array_busy_i(array_busy_i),
      .stripe_active_i(stripe_active_i)
  );

  // Busy and abort
  always_comb begin
    busy = fetch_busy || check_state_q != CheckIdle || cmpl_busy || !units_idle_i ||
        fault_line_pending_q;
    for (int slot = 0; slot < JobSlots; slot++) begin
      if (state_q[slot] != SlotFree) busy = 1'b1;
    end
  end

  // Beats that rdma accepted before the abort are dropped by rdma, so the end of the
  // abort rests on the units being idle rather than on our own beat count.
  assign abort_end = abort_q && units_idle_i && !cmpl_busy;
  assign clear_table = abort_end || init;
  assign abort_o = abort_q;

  // Descriptor reads
  assign fetch_room = enable && count_q < CountWidth'(JobSlots) && fetch_index_q != desc_prod;
  assign fetch_index_next = next_index(fetch_index_q, desc_size);

  always_comb begin
    for (int slot = 0; slot < JobSlots; slot++) slot_fetching[slot] = state_q[slot] == SlotFetch;
  end

  always_comb begin
    for (int slot = 0; slot < JobSlots; slot++) slot_loaded[slot] = half_done_q[slot] == 2'b11;
  end

  wme_ctl_fetch #(
      .MaxWidth (Cfg.MaxWidth),
      .MaxHeight(Cfg.MaxHeight)
  ) u_fetch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_q),
      .clear_i(clear_table),
      .halted_i(halted_q),
      .room_i(fetch_room),
      .slot_i(alloc_slot_q),
      .index_i(fetch_index_q),
      .base_i(desc_base),
      .start_o(fetch_start),
      .fetching_i(slot_fetching),
      .loaded_i(slot_loaded),
      .current_slot_o(fetch_slot),
      .current_job_i(job_q[fetch_slot]),
      .hold_o(slot_hold),
      .desc_req_valid_o(desc_req_valid_o),
      .desc_req_ready_i(desc_req_ready_i),
      .desc_req_o(desc_req_o),
      .desc_beat_valid_i(desc_beat_valid_i),
      .desc_beat_i(desc_beat_i),
      .store_o(beat_store),
      .table_store_o(table_store),
      .store_slot_o(beat_slot),
      .store_part_o(beat_part),
      .error_o(desc_error),
      .error_table_o(desc_error_table),
      .fault_o(desc_fault),
      .busy_o(fetch_busy)
  );

  assign beat_half = beat_part[0];

  // Checks
  assign check_start = check_state_q == CheckIdle && state_q[check_slot_q] == SlotReady &&
      !abort_q && !clear_table;
  assign check_job = job_q[check_slot_q];
  // A job that fails a rule ahead of the table read has no table to check
  assign check_further = further_refs(check_job) &&
      early_rules(check_job, Cfg.MaxWidth, Cfg.MaxHeight) == '0;
  assign validate_done = check_done || validate_done_q;
  assign check_write = check_state_q == CheckWait && validate_done &&
      (!check_further_q || search_done) && state_q[check_slot_q] == SlotReady;
  assign search_start = check_start && check_further;

  // A descriptor read error drops the slot being checked
  assign check_abandon = check_state_q == CheckWait && validate_done &&
      state_q[check_slot_q] != SlotReady;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_state_q <= CheckIdle;
    end else if (clear_table) begin
      check_state_q <= CheckIdle;
    end else if (check_start) begin
      check_state_q <= CheckWait;
    end else if (check_write || check_abandon) begin
      check_state_q <= CheckIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_further_q <= 1'b0;
    end else if (check_start) begin
      check_further_q <= check_further;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      validate_done_q <= 1'b0;
    end else if (clear_table || check_start || check_write || check_abandon) begin
      validate_done_q <= 1'b0;
    end else if (check_done) begin
      validate_done_q <= 1'b1;
    end
  end

  wme_ctl_validate #(
      .MaxWidth(Cfg.MaxWidth),
      .MaxHeight(Cfg.MaxHeight),
      .MaxSourceBlocksX(Cfg.SourceRowBlocks)
  ) u_validate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(clear_table),
      .start_i(check_start),
      .job_i(check_job),
      .aggregate_i(aggregate_q[check_slot_q]),
      .ring_index_i(ring_index_q[check_slot_q]),
      .desc_size_i(desc_size),
      .table_fail_i(table_fail),
      .done_o(check_done),
      .field_reason_o(field_reason),
      .aggregate_reason_o(aggregate_reason),
      .producer_used_o(desc_used),
      .producer_bad_o(desc_bad),
      .producer_earlier_o(desc_earlier),
      .producer_distance_o(desc_distance),
      .producer_index_o(desc_index)
  );

  // Table searches and pass plan of a job with further references
  wme_ctl_search u_search (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(clear_table || check_abandon),
      .start_i(search_start),
      .job_i(check_job),
      .aggregate_i(aggregate_q[check_slot_q]),
      .ring_index_i(ring_index_q[check_slot_q]),
      .desc_size_i(desc_size),
      .read_valid_o(search_read_valid),
      .read_ready_i(search_read_ready),
      .read_search_o(search_read_search),
      .read_data_i(param_ram),
      .done_o(search_done),
      .fail_o(search_fail),
      .producer_used_o(table_used),
      .producer_index_o(table_index),
      .producer_bad_o(table_bad),
      .earlier_mask_o(table_earlier_mask),
      .later_mask_o(table_later_mask),
      .plan_o(search_plan)
  );

  // Results of the table searches join those of the descriptor, and producers are
  // kept by fetch distance. A job without further references walks its searches in
  // one pass, or picture A and then picture B with pairing clear.
  always_comb begin
    logic [NumSearches-1:0] present;
    logic split;
    earlier_mask_t desc_earlier_mask;
    later_mask_t desc_later_mask;
    desc_earlier_mask = '0;
    desc_later_mask = '0;
    for (int producer = 0; producer < NumDescProducers; producer++) begin
      for (int distance = 1; distance <= int'(MaxDistance); distance++) begin
        if (desc_used[producer] && !desc_bad[producer] &&
            desc_distance[producer] == DistanceWidth'(distance)) begin
          if (desc_earlier[producer]) desc_earlier_mask[distance] = 1'b1;
          else if (distance <= int'(MaxLaterDistance)) desc_later_mask[distance] = 1'b1;
        end
      end
    end

    present = present_searches(check_job.pair, check_job.refs_a, check_job.refs_b);
    split = check_job.pair && !check_job.pairing;
    check_index = {table_index, desc_index};
    if (check_further_q) begin
      table_fail = search_fail;
      check_used = {table_used, desc_used};
      check_bad = |desc_bad || table_bad;
      check_earlier_mask = desc_earlier_mask | table_earlier_mask;
      check_later_mask = desc_later_mask | table_later_mask;
      check_plan = search_plan;
    end else begin
      table_fail = '0;
      check_used = {{NumTableProducers{1'b0}}, desc_used};
      check_bad = |desc_bad;
      check_earlier_mask = desc_earlier_mask;
      check_later_mask = desc_later_mask;
      check_plan = '0;
      check_plan.last_pass = pass_id_t'(split);
      check_plan.mask[0] = NumJobSearches'(split ? {2'b00, present[1:0]} : present);
      check_plan.mask[1] = NumJobSearches'(split ? {present[3:2], 2'b00} : 4'b0000);
    end
  end

  // The aggregation rules follow the producer rule, so a job that waits for a later
  // producer holds its aggregation reason until that producer has passed
  always_comb begin
    if (field_reason != ReasonNone) check_reason = field_reason;
    else if (check_bad || earlier_fail) check_reason = ReasonProducer;
    else if (check_later_mask == '0) check_reason = aggregate_reason;
    else check_reason = ReasonNone;

    for (int slot = 0; slot < JobSlots; slot++) begin
      later_mask_t named;
      named = '0;
      for (int distance = 1; distance <= int'(MaxLaterDistance); distance++) begin
        if (check_slot_q - slot_t'(slot) == slot_t'(distance)) named[distance] = 1'b1;
      end
      named_match[slot] = state_q[slot] == SlotValid && (pending_q[slot] & named) != '0;
      named_rest[slot] = pending_q[slot] & ~named;
      named_ok[slot] = check_run == run_q[slot] && check_job.layer < job_q[slot].layer;
    end
  end

  // Slot table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < JobSlots; slot++) begin
        state_q[slot] <= SlotFree;
        half_done_q[slot] <= '0;
        runnable_q[slot] <= 1'b0;
        started_q[slot] <= 1'b0;
        done_q[slot] <= 1'b0;
        read_error_q[slot] <= 1'b0;
        write_error_q[slot] <= 1'b0;
        reason_q[slot] <= '0;
        held_reason_q[slot] <= '0;
        pending_q[slot] <= '0;
        producer_used_q[slot] <= '0;
        earlier_mask_q[slot] <= '0;
        later_mask_q[slot] <= '0;
      end
      alloc_slot_q <= '0;
      retire_slot_q <= '0;
      check_slot_q <= '0;
      count_q <= '0;
      fetch_index_q <= '0;
      fetch_seq_q <= '0;
      retire_seq_q <= '0;
    end else if (clear_table) begin
      for (int slot = 0; slot < JobSlots; slot++) state_q[slot] <= SlotFree;
      alloc_slot_q <= '0;
      retire_slot_q <= '0;
      check_slot_q <= '0;
      count_q <= '0;
      if (init) begin
        fetch_index_q <= '0;
        fetch_seq_q   <= '0;
        retire_seq_q  <= '0;
      end else begin
        fetch_index_q <= desc_cons_q;
        fetch_seq_q   <= retire_seq_q;
      end
    end else begin
      // Allocation
      if (fetch_start) begin
        state_q[alloc_slot_q] <= SlotFetch;
        half_done_q[alloc_slot_q] <= '0;
        runnable_q[alloc_slot_q] <= 1'b0;
        started_q[alloc_slot_q] <= 1'b0;
        done_q[alloc_slot_q] <= 1'b0;
        read_error_q[alloc_slot_q] <= 1'b0;
        write_error_q[alloc_slot_q] <= 1'b0;
        pending_q[alloc_slot_q] <= '0;
        alloc_slot_q <= alloc_slot_q + 1'b1;
        fetch_index_q <= fetch_index_next;
        fetch_seq_q <= fetch_seq_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(fetch_start) - CountWidth'(retire);

      // Beats
      if (beat_store && desc_beat_i.beat == LastBeat) half_done_q[beat_slot][beat_half] <= 1'b1;
      for (int slot = 0; slot < JobSlots; slot++) begin
        if (state_q[slot] == SlotFetch && slot_loaded[slot] && !slot_hold[slot]) begin
          state_q[slot] <= SlotReady;
        end
      end

      // Checked descriptor enters the table
      if (check_write) begin
        state_q[check_slot_q] <= SlotValid;
        reason_q[check_slot_q] <= check_reason;
        held_reason_q[check_slot_q] <= aggregate_reason;
        done_q[check_slot_q] <= check_reason != ReasonNone;
        runnable_q[check_slot_q] <= check_reason == ReasonNone && check_later_mask == '0;
        pending_q[check_slot_q] <= (check_reason == ReasonNone) ? check_later_mask : '0;
        producer_used_q[check_slot_q] <= check_used;
        earlier_mask_q[check_slot_q] <= check_earlier_mask;
        later_mask_q[check_slot_q] <= check_later_mask;
        check_slot_q <= check_slot_q + 1'b1;

        // Earlier jobs that wait for this descriptor
        for (int slot = 0; slot < JobSlots; slot++) begin
          if (named_match[slot]) begin
            if (!named_ok[slot]) begin
              reason_q[slot] <= ReasonProducer;
              done_q[slot] <= 1'b1;
              pending_q[slot] <= '0;
            end else begin
              pending_q[slot] <= named_rest[slot];
              if (named_rest[slot] == '0) begin
                if (held_reason_q[slot] != ReasonNone) begin
                  reason_q[slot] <= held_reason_q[slot];
                  done_q[slot]   <= 1'b1;
                end else begin
                  runnable_q[slot] <= 1'b1;
                end
              end
            end
          end
        end
      end

      // Unit events
      if (job_start_valid_i && state_q[job_start_slot_i] == SlotValid) begin
        started_q[job_start_slot_i] <= 1'b1;
      end
      if (read_error_valid_i && state_q[read_error_slot_i] == SlotValid) begin
        read_error_q[read_error_slot_i] <= 1'b1;
      end
      if (job_done_valid_i && state_q[job_done_i.slot] == SlotValid) begin
        done_q[job_done_i.slot] <= 1'b1;
        write_error_q[job_done_i.slot] <= job_done_i.write_error;
      end

      // The oldest job of a full table that cannot start fails like an invalid job and
      // drops its producers, so it neither waits for them nor reports source failed
      if (fail_oldest) begin
        reason_q[retire_slot_q] <= ReasonProducer;
        done_q[retire_slot_q] <= 1'b1;
        runnable_q[retire_slot_q] <= 1'b0;
        pending_q[retire_slot_q] <= '0;
        producer_used_q[retire_slot_q] <= '0;
        earlier_mask_q[retire_slot_q] <= '0;
        later_mask_q[retire_slot_q] <= '0;
      end

      // Retirement
      if (retire) begin
        state_q[retire_slot_q] <= SlotFree;
        retire_slot_q <= retire_slot_q + 1'b1;
        retire_seq_q <= retire_seq_q + 1'b1;
      end

      // A descriptor read error drops every descriptor that has not been checked yet,
      // also when the block has already halted on an earlier fault
      if (desc_error) begin
        for (int slot = 0; slot < JobSlots; slot++) begin
          if (state_q[slot] == SlotFetch || state_q[slot] == SlotReady) state_q[slot] <= SlotFree;
        end
      end
    end
  end

  // Descriptor fields, producers and sums of each slot, qualified by the slot state
  always_ff @(posedge clk_i) begin
    if (!clear_table) begin
      if (fetch_start) begin
        ring_index_q[alloc_slot_q] <= fetch_index_q;
        seq_q[alloc_slot_q] <= fetch_seq_q;
      end
      if (beat_store) begin
        job_q[beat_slot] <=
            store_beat(job_q[beat_slot], {beat_half, desc_beat_i.beat}, desc_beat_i.data);
        if (!beat_half && desc_beat_i.beat == '0) begin
          aggregate_q[beat_slot] <= desc_beat_i.data[AggregateBit];
        end
      end
      if (check_write) begin
        producer_index_q[check_slot_q] <= check_index;
        plan_q[check_slot_q] <= check_plan;
        run_q[check_slot_q] <= check_run;
      end
      if (job_done_valid_i && state_q[job_done_i.slot] == SlotValid) begin
        cost_sum_q[job_done_i.slot] <= job_done_i.cost_sum;
        bi_sum_q[job_done_i.slot]   <= job_done_i.bi_cost_sum;
      end
    end
  end

  // History of checked descriptors
  wme_ctl_history u_history (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init),
      .start_i(check_start),
      .start_seq_i(seq_q[check_slot_q]),
      .start_group_i(check_job.group),
      .check_run_o(check_run),
      .write_i(check_write),
      .check_seq_i(seq_q[check_slot_q]),
      .check_group_i(check_job.group),
      .check_layer_i(check_job.layer),
      .check_earlier_i(check_earlier_mask),
      .check_conflict_o(earlier_fail),
      .retire_i(retire),
      .retire_seq_i(seq_q[retire_slot_q]),
      .retire_failed_i(retire_faulted),
      .retire_earlier_i(earlier_mask_q[retire_slot_q]),
      .retire_source_failed_o(earlier_source_failed)
  );

  // Source failure of the oldest job
  always_comb begin
    for (int slot = 0; slot < JobSlots; slot++) begin
      slot_failed[slot] = state_q[slot] == SlotValid &&
          (reason_q[slot] != ReasonNone || read_error_q[slot] || write_error_q[slot]);
    end
    source_failed = earlier_source_failed;
    for (int distance = 1; distance <= int'(MaxLaterDistance); distance++) begin
      if (later_mask_q[retire_slot_q][distance] &&
          slot_failed[retire_slot_q+slot_t'(distance)]) begin
        source_failed = 1'b1;
      end
    end
  end

  // Full table that cannot start. Nothing in the table changes while it is full, checked,
  // has no job in flight and its oldest job has not started, so the flag of sched is
  // trusted once that has held for the settle time.
  always_comb begin
    table_full = count_q == CountWidth'(JobSlots) && !abort_q && !clear_table &&
        !job_start_valid_i && !started_q[retire_slot_q] && !done_q[retire_slot_q];
    for (int slot = 0; slot < JobSlots; slot++) begin
      if (state_q[slot] != SlotValid || (started_q[slot] && !done_q[slot])) table_full = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!table_full || fail_oldest) begin
      settle_q <= '0;
    end else if (!table_still) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign table_still = settle_q == SettleWidth'(SettleCycles);
  assign fail_oldest = table_full && table_still && start_stalled_i;

  // Producers named by positive offsets complete after the oldest job, which waits for
  // their last record write so that their status is final
  always_comb begin
    later_finished = 1'b1;
    later_started  = 1'b1;
    for (int distance = 1; distance <= int'(MaxLaterDistance); distance++) begin
      slot_t later_slot;
      later_slot = retire_slot_q + slot_t'(distance);
      if (later_mask_q[retire_slot_q][distance] && reason_q[retire_slot_q] == ReasonNone) begin
        if (!(state_q[later_slot] == SlotValid && done_q[later_slot])) later_finished = 1'b0;
        if (!(state_q[later_slot] == SlotValid && (started_q[later_slot] || done_q[later_slot])))
          later_started = 1'b0;
      end
    end
  end

  // Completion
  assign oldest_ready = state_q[retire_slot_q] == SlotValid && done_q[retire_slot_q] &&
      later_finished;
  assign oldest_present = present_searches(
      job_q[retire_slot_q].pair, job_q[retire_slot_q].refs_a, job_q[retire_slot_q].refs_b
  );
  assign oldest_bi_present = {
    job_q[retire_slot_q].pair && job_q[retire_slot_q].refs_b == 2'd2,
    job_q[retire_slot_q].refs_a == 2'd2
  };

  wme_ctl_completion u_completion (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_q),
      .halted_i(halted_q),
      .oldest_ready_i(oldest_ready),
      .ring_index_i(ring_index_q[retire_slot_q]),
      .reason_i(reason_q[retire_slot_q]),
      .cookie_i(job_q[retire_slot_q].cookie),
      .read_error_i(read_error_q[retire_slot_q]),
      .write_error_i(write_error_q[retire_slot_q]),
      .source_failed_i(source_failed),
      .present_i(oldest_present),
      .bi_present_i(oldest_bi_present),
      .cost_sum_i(cost_sum_q[retire_slot_q]),
      .bi_sum_i(bi_sum_q[retire_slot_q]),
      .cmpl_base_i(cmpl_base),
      .cmpl_size_i(cmpl_size),
      .cmpl_prod_i(cmpl_prod_q),
      .cmpl_cons_i(cmpl_cons),
      .completion_valid_o(completion_valid_o),
      .completion_ready_i(completion_ready_i),
      .completion_o(completion_o),
      .completion_done_valid_i(completion_done_valid_i),
      .completion_done_error_i(completion_done_resp_i[1]),
      .units_idle_i(units_idle_i),
      .retire_o(retire),
      .fault_o(cmpl_fault),
      .fault_addr_o(cmpl_fault_addr),
      .failed_o(retire_failed),
      .faulted_o(retire_faulted),
      .full_o(cmpl_full),
      .busy_o(cmpl_busy)
  );

  // Ring indices, faults and the failure history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      halted_q <= 1'b0;
      fault_status_q <= '0;
      fault_addr_q <= '0;
      fault_line_pending_q <= 1'b0;
      fault_line_offset_q <= '0;
      fault_table_q <= 1'b0;
      fault_burst_q <= '0;
      fault_slot_q <= '0;
      desc_cons_q <= '0;
      cmpl_prod_q <= '0;
    end else begin
      if (abort_start) abort_q <= 1'b1;
      else if (abort_end) abort_q <= 1'b0;

      if (retire) begin
        desc_cons_q <= next_index(desc_cons_q, desc_size);
        cmpl_prod_q <= next_index(cmpl_prod_q, cmpl_size);
      end

      // The descriptor address is formed in the cycle after the fault
      fault_line_pending_q <= 1'b0;
      if (fault_line_pending_q) begin
        if (fault_table_q) begin
          fault_addr_q <= AddrWidth'(DescLineWidth'(job_q[fault_slot_q].table_addr) +
                                     DescLineWidth'(fault_burst_q)) << 6;
        end else begin
          fault_addr_q <= AddrWidth'(desc_base + DescLineWidth'(fault_line_offset_q)) << 6;
        end
      end
      if (desc_fault) begin
        halted_q <= 1'b1;
        fault_status_q <= {desc_beat_i.resp, 2'b01};
        fault_line_pending_q <= 1'b1;
        fault_line_offset_q <= {ring_index_q[beat_slot], beat_half};
        fault_table_q <= desc_error_table;
        fault_burst_q <= beat_part;
        fault_slot_q <= beat_slot;
      end else if (cmpl_fault && !halted_q) begin
        halted_q <= 1'b1;
        fault_status_q <= {completion_done_resp_i, 2'b10};
        fault_addr_q <= cmpl_fault_addr;
      end

      if (init) begin
        halted_q <= 1'b0;
        fault_status_q <= '0;
        fault_addr_q <= '0;
        desc_cons_q <= '0;
        cmpl_prod_q <= '0;
      end
    end
  end

  // Interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IrqCompletion] = retire;
    irq_set[IrqJobError] = retire && retire_failed;
    irq_set[IrqAbortDone] = abort_end;
    irq_set[IrqFault] = desc_fault || (cmpl_fault && !halted_q);
  end

  // Job table
  always_comb begin
    for (int slot = 0; slot < JobSlots; slot++) begin
      job_table_o[slot].valid = state_q[slot] == SlotValid;
      job_table_o[slot].runnable = state_q[slot] == SlotValid && runnable_q[slot];
      job_table_o[slot].started = state_q[slot] == SlotValid && started_q[slot];
      job_table_o[slot].done = state_q[slot] == SlotValid && done_q[slot];
      job_table_o[slot].failed = slot_failed[slot];
      job_table_o[slot].ring_index = RingIndexWidth'(ring_index_q[slot]);
      for (int search = 0; search < NumJobSearches; search++) begin
        job_table_o[slot].spatial_source_index[search] =
            RingIndexWidth'(producer_index_q[slot][spatial_producer(search)]);
        job_table_o[slot].temporal_source_index[search] =
            RingIndexWidth'(producer_index_q[slot][temporal_producer(search)]);
        job_table_o[slot].spatial_needed[search] =
            producer_used_q[slot][spatial_producer(search)];
        job_table_o[slot].temporal_needed[search] =
            producer_used_q[slot][temporal_producer(search)];
      end
      job_table_o[slot].present = job_searches(job_q[slot]);
      job_table_o[slot].plan = plan_q[slot];
      job_table_o[slot].job = job_q[slot];
      job_aggregate_o[slot] = state_q[slot] == SlotValid && aggregate_q[slot];
    end
  end

  // Table beats: the even beat of an entry holds words 0 to 3, the odd one word 4.
  // A beat is registered before its entry is found and written, because beats arrive
  // late in the cycle. The slot is checked two cycles after its last beat at the
  // earliest, after the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_beat_q <= 1'b0;
    end else begin
      table_beat_q <= table_store && !desc_beat_i.error && !clear_table;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_store) begin
      table_slot_q <= beat_slot;
      table_entry_q <= table_entry_t'({beat_part, desc_beat_i.beat[1]});
      table_links_q <= desc_beat_i.beat[0];
      table_data_q <= desc_beat_i.data;
    end
  end

  // The second half of a last burst of an odd table is dropped
  assign table_write = table_beat_q && table_entry_q < table_entry_count(job_q[table_slot_q]);
  assign table_write_addr = {
    table_slot_q, entry_search(job_q[table_slot_q].more_refs, table_entry_q)
  };

  // The parameter port has the read side whenever it asks, and the checks wait
  assign search_read_ready = !param_req_valid_i;
  assign param_read = param_req_valid_i || search_read_valid;
  assign param_read_addr = param_req_valid_i ? {param_req_slot_i, param_req_search_i} :
      {check_slot_q, search_read_search};

  wme_ram_1r1w #(
      .Depth(ParamDepth),
      .Width(AddressBits)
  ) u_param_addresses (
      .clk_i(clk_i),
      .read_enable_i(param_read),
      .read_addr_i(param_read_addr),
      .read_data_o(param_addresses),
      .write_enable_i(table_write && !table_links_q),
      .write_addr_i(table_write_addr),
      .write_data_i(table_data_q)
  );

  wme_ram_1r1w #(
      .Depth(ParamDepth),
      .Width(LinkBits)
  ) u_param_links (
      .clk_i(clk_i),
      .read_enable_i(param_read),
      .read_addr_i(param_read_addr),
      .read_data_o(param_links),
      .write_enable_i(table_write && table_links_q),
      .write_addr_i(table_write_addr),
      .write_data_i({
        table_data_q[7:0], table_data_q[15:8], table_data_q[21:16], table_data_q[29:24]
      })
  );

  always_comb begin
    param_ram.ref_addr = param_addresses[31:0];
    param_ram.record_addr = param_addresses[63:32];
    param_ram.spatial_addr = param_addresses[95:64];
    param_ram.temporal_addr = param_addresses[127:96];
    {param_ram.spatial_producer, param_ram.temporal_producer, param_ram.dist_cur,
     param_ram.dist_src} = param_links;
  end

  // Search parameters: index 0 from the descriptor, the others from the RAM
  always_ff @(posedge clk_i) begin
    if (param_req_valid_i) begin
      param_from_table_q <= param_req_search_i[3:2] != 2'd0;
      param_desc_q.ref_addr <= job_q[param_req_slot_i].ref_addr[param_req_search_i[1:0]];
      param_desc_q.record_addr <= job_q[param_req_slot_i].record_addr[param_req_search_i[1:0]];
      param_desc_q.spatial_addr <= job_q[param_req_slot_i].spatial_addr[param_req_search_i[1:0]];
      param_desc_q.temporal_addr <=
          job_q[param_req_slot_i].temporal_addr[param_req_search_i[1:0]];
      param_desc_q.spatial_producer <=
          job_q[param_req_slot_i].spatial_producer[param_req_search_i[1:0]];
      param_desc_q.temporal_producer <=
          job_q[param_req_slot_i].temporal_producer[param_req_search_i[1:0]];
      param_desc_q.dist_cur <= job_q[param_req_slot_i].dist_cur[param_req_search_i[1:0]];
      param_desc_q.dist_src <= job_q[param_req_slot_i].dist_src[param_req_search_i[1:0]];
    end
  end

  assign param_o = param_from_table_q ? param_ram : param_desc_q;

`ifndef SYNTHESIS
  // Start rule of the job order, written out in ring order from the oldest slot: the
  // oldest run with an unstarted valid job, and in it a job whose producers in the
  // table have all started
  logic rule_can_start;

  always_comb begin
    logic found;
    logic in_run;
    logic blocked;
    run_t run;
    rule_can_start = 1'b0;
    blocked = 1'b0;
    found = 1'b0;
    in_run = 1'b1;
    run = '0;
    for (int age = 0; age < JobSlots; age++) begin
      slot_t slot;
      slot = retire_slot_q + slot_t'(age);
      if (age < int'(count_q) && state_q[slot] == SlotValid) begin
        if (found && run_q[slot] != run) in_run = 1'b0;
        if (!found && runnable_q[slot] && !started_q[slot] && !done_q[slot]) begin
          found = 1'b1;
          run = run_q[slot];
        end
        if (found && in_run && runnable_q[slot] && !started_q[slot] && !done_q[slot]) begin
          blocked = 1'b0;
          for (int producer = 0; producer < NumProducers; producer++) begin
            for (int other = 0; other < JobSlots; other++) begin
              if (producer_used_q[slot][producer] && state_q[other] == SlotValid &&
                  ring_index_q[other] == producer_index_q[slot][producer] &&
                  !started_q[other] && !done_q[other]) begin
                blocked = 1'b1;
              end
            end
          end
          if (!blocked) rule_can_start = 1'b1;
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
  fail_only_when_nothing_can_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_oldest |-> !rule_can_start);
  table_count_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(JobSlots));
  start_runnable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_valid_i && !abort_q |->
      job_table_o[job_start_slot_i].runnable && !job_table_o[job_start_slot_i].started);
  done_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done_valid_i && !abort_q |-> job_table_o[job_done_i.slot].started);
  retire_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire |-> state_q[retire_slot_q] == SlotValid && done_q[retire_slot_q]);
  abort_falls_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(abort_o) |-> $past(units_idle_i));
  table_empty_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      abort_o
  ) |-> job_table_o[0].valid == 1'b0 && job_table_o[1].valid == 1'b0 &&
      job_table_o[2].valid == 1'b0 && job_table_o[3].valid == 1'b0);
  ring_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_slot_q == retire_slot_q + slot_t'(count_q));
  retire_at_cons :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire |-> ring_index_q[retire_slot_q] == desc_cons_q);
  abort_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_start |=> abort_q);
  fail_nothing_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_oldest |-> !job_start_valid_i && count_q == CountWidth'(JobSlots) &&
      !(job_table_o[0].started && !job_table_o[0].done) &&
      !(job_table_o[1].started && !job_table_o[1].done) &&
      !(job_table_o[2].started && !job_table_o[2].done) &&
      !(job_table_o[3].started && !job_table_o[3].done));
  fail_after_settle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_oldest |-> $past(table_full, SettleCycles) && $past(start_stalled_i));
  fail_no_start_after :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_oldest |=> !job_start_valid_i);
  // verilog_format: off
  aggregate_start_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_valid_i && !abort_q && job_aggregate_o[job_start_slot_i] |->
      job_table_o[job_start_slot_i].job.level_cplus &&
      (2 * int'(job_table_o[job_start_slot_i].job.refine_x) + 1) *
      (2 * int'(job_table_o[job_start_slot_i].job.refine_y) + 1) <=
      int'(AggregateMaxCandidates));
  // verilog_format: on
  later_producer_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[retire_slot_q] == SlotValid && done_q[retire_slot_q] && !later_finished |->
      later_started);

  // The units read a running job's depth from the table, so it must hold until retire
  for (genvar slot = 0; slot < JobSlots; slot++) begin : gen_depth_held
    depth_held_while_started :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_table_o[slot].started && $past(job_table_o[slot].started) |->
        $stable(job_table_o[slot].job.depth10));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
