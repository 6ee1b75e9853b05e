// Unit testbench of wme_wdma
module tb_wme_wdma;

  import wme_pkg::*;

  localparam wme_cfg_t Cfg = WmeDefaultCfg;
  localparam int unsigned QueueDepth = Cfg.WriteQueueDepth;
  localparam int unsigned MaxCycles = 1000000;
  localparam longint unsigned SumMax = 64'hFFFF_FFFF;
  localparam addr_t RecordBase = 40'h01_0000_0000;
  localparam addr_t AreaBase = 40'h02_0000_0000;
  localparam addr_t CompletionBase = 40'h80_0000_0000;
  localparam addr_t TableBase = 40'h04_0000_0000;
  localparam logic [StrobeWidth-1:0] SumStrobe = 16'h0FF0;

  typedef enum logic [1:0] {
    SlotFree,
    SlotWriting,
    SlotWaiting
  } slot_state_e;

  // Which last record of an aggregating job goes first: either, the area record
  // (the block record waits for its response) or the block record
  typedef enum logic [1:0] {
    LastFree,
    LastAreaFirst,
    LastBlockFirst
  } last_order_e;

  // A block record with pass_end set is the last of a pass with table sums
  typedef struct {
    bit completion;
    bit area;
    bit sum;
    addr_t addr;
    logic [RecordBits-1:0] data;
    slot_t slot;
    bit row_end;
    block_coord_t rows_done;
    int unsigned pass;
    bit pass_end;
    bit last;
  } burst_t;

  // Sum write that a table search owes at the end of its pass. Passes with table
  // sums are numbered over all jobs in the order they end.
  typedef struct {
    slot_t slot;
    int unsigned pass_number;
    int unsigned job_pass;
    addr_t addr;
    longint unsigned cost;
    longint unsigned bi;
  } sum_write_t;

  // Address handshakes, for the order checks of the directed cases
  typedef enum logic [1:0] {
    AwRecord,
    AwArea,
    AwCompletion,
    AwSum
  } aw_kind_e;

  typedef struct {
    aw_kind_e kind;
    int unsigned job_pass;
    bit pass_end;
    addr_t addr;
  } aw_event_t;

  // A completion entry whose address is accepted during an abort is dropped: its
  // beats carry no strobe and it gets no done pulse
  typedef struct {
    burst_t burst;
    bit dropped;
    int unsigned beats;
    bit [3:0] strobed;
  } data_burst_t;

  typedef struct {
    data_burst_t burst;
    longint unsigned due;
    logic [1:0] resp;
  } response_t;

  // Clock, reset and watchdog
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
  end

  // DUT
  logic record_valid;
  logic record_ready;
  record_t record;
  logic area_valid;
  logic area_ready;
  area_record_t area;
  logic completion_valid;
  logic completion_offer;
  logic completion_ready;
  completion_write_t completion;
  logic completion_done_valid;
  logic completion_done_error;
  logic [1:0] completion_done_resp;

  assign completion_done_error = completion_done_resp[1];
  logic job_start_valid;
  slot_t job_start_slot;
  logic job_start_aggregate;
  logic job_done_valid;
  job_done_t job_done;
  block_coord_t [JobSlots-1:0] watermark;
  logic write_beat;
  axi_req_t mem_req;
  axi_rsp_t mem_rsp;
  logic abort;
  logic idle;
  job_entry_t [JobSlots-1:0] job_table;

  // ctl withdraws a waiting entry in the first cycle of an abort
  assign completion_offer = completion_valid && !abort;

  wme_wdma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_table_i(job_table),
      .record_valid_i(record_valid),
      .record_ready_o(record_ready),
      .record_i(record),
      .area_valid_i(area_valid),
      .area_ready_o(area_ready),
      .area_i(area),
      .completion_valid_i(completion_offer),
      .completion_ready_o(completion_ready),
      .completion_i(completion),
      .completion_done_valid_o(completion_done_valid),
      .completion_done_resp_o(completion_done_resp),
      .job_start_valid_i(job_start_valid),
      .job_start_slot_i(job_start_slot),
      .job_start_aggregate_i(job_start_aggregate),
      .job_done_valid_o(job_done_valid),
      .job_done_o(job_done),
      .watermark_o(watermark),
      .write_beat_o(write_beat),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .abort_i(abort),
      .idle_o(idle)
  );

  // Results
  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%0t: %s", $time, what);
    end
  endfunction

  function automatic longint unsigned saturate(longint unsigned sum);
    return (sum > SumMax) ? SumMax : sum;
  endfunction

  function automatic logic [RecordBits-1:0] random_bits();
    logic [RecordBits-1:0] bits;
    for (int word = 0; word < RecordBits / 32; word++) bits[word*32+:32] = $urandom();
    return bits;
  endfunction

  // Test phase knobs
  bit records_on;
  bit jobs_on;
  int unsigned max_jobs;
  bit completions_on;
  int unsigned completion_rate;
  bit saturating;
  int unsigned record_rate;
  int unsigned aw_ready_rate;
  int unsigned w_ready_rate;
  int unsigned b_delay_max;
  int unsigned long_b_rate;
  int unsigned error_rate;
  bit w_stall;
  bit aw_stall;
  bit areas_on;
  int unsigned area_rate;
  int unsigned aggregate_rate;
  int unsigned area_error_rate;
  int unsigned table_rate;
  int unsigned sum_error_rate;
  bit forced_plan;
  pass_plan_t forced_pass_plan;
  logic [NumSearches-1:0][1:0] forced_more_refs;
  int unsigned forced_pass_records;

  // Job model
  slot_state_e slot_state[JobSlots];
  int unsigned records_left[JobSlots];
  block_coord_t rows[JobSlots];
  longint unsigned cost_sum[JobSlots][NumSearches];
  longint unsigned bi_sum[JobSlots][2];
  bit write_error[JobSlots];
  block_coord_t watermark_model[JobSlots];
  int unsigned jobs_done;
  job_done_t last_job_done;

  // Passes and table sums. Jobs with table searches send their records one job
  // after the other, as the search pipeline does; other jobs interleave freely.
  bit table_job[JobSlots];
  pass_plan_t plan[JobSlots];
  logic [NumSearches-1:0][1:0] more_refs[JobSlots];
  line_addr_t table_line[JobSlots];
  line_addr_t last_table_line;
  int unsigned pass_records[JobSlots][MaxPasses];
  int unsigned pass_now[JobSlots];
  int unsigned pass_left[JobSlots];
  int unsigned table_seq[JobSlots];
  longint unsigned table_cost[JobSlots][NumJobSearches];
  longint unsigned table_bi[JobSlots][NumJobSearches];
  int unsigned sums_left[JobSlots];
  int unsigned job_count;
  sum_write_t pending_sums[$];
  int unsigned table_passes_ended;
  int unsigned table_passes_released;
  longint unsigned table_end_cycle;
  int unsigned table_hold_cycles;
  int unsigned sum_aw_count;
  int unsigned sum_beats;
  int unsigned sum_error_responses;
  int unsigned table_jobs_done;
  int unsigned responses_full_cycles;
  aw_event_t aw_log[$];

  // Area records of aggregating jobs
  bit aggregate[JobSlots];
  int unsigned areas_left[JobSlots];
  last_order_e last_order[JobSlots];
  longint unsigned start_cycle[JobSlots];
  bit block_last_sent[JobSlots];
  bit area_last_sent[JobSlots];
  bit block_last_written[JobSlots];
  bit area_last_written[JobSlots];
  bit block_error[JobSlots];
  bit area_error[JobSlots];
  int unsigned area_index;
  int unsigned areas_accepted;
  int unsigned area_zero_strobe_beats;
  int unsigned area_full_cycles;
  int unsigned area_last_first;
  int unsigned block_last_first;
  int unsigned area_error_responses;
  int unsigned area_error_jobs;
  int unsigned aggregate_jobs_done;
  int unsigned plain_jobs_done;

  // Turn of the two record sources: the area source has it after it waited while
  // the block source pushed or had nothing, and gives it back after one push
  bit area_turn;
  int unsigned block_pushes_past_area;
  int unsigned area_pushes_past_block;

  // Ordering and bus model
  burst_t record_order[$];
  burst_t completion_order[$];
  data_burst_t data_queue[$];
  response_t response_queue[$];
  logic [DataWidth-1:0] memory[addr_t];
  int unsigned record_index;
  int unsigned completion_index;
  int unsigned records_accepted;
  int unsigned records_addressed;
  int unsigned aw_count;
  int unsigned w_last_count;
  int unsigned b_count;
  int unsigned strobed_after_abort;
  int unsigned zero_strobe_beats;
  int unsigned completions_done;
  int unsigned completions_dropped;
  int unsigned full_cycles;
  bit counting_beats;
  int unsigned busy_cycles;
  int unsigned beat_cycles;
  bit w_open_q;
  logic [$bits(mem_req.w)-1:0] w_held_q;

  // Expected pulses of the next cycle
  bit expect_job_done;
  job_done_t job_done_model;
  bit expect_completion_done;
  bit completion_error_model;
  bit expect_write_beat;
  logic abort_q;

  // Table entry of search (s, index): entries go by index and then by s over the
  // searches that the job has
  function automatic int unsigned entry_of(logic [NumSearches-1:0][1:0] refs, int unsigned s,
                                           int unsigned index);
    int unsigned entry;
    entry = 0;
    for (int unsigned i = 1; i < NumRefIndexes; i++) begin
      for (int unsigned t = 0; t < NumSearches; t++) begin
        if (refs[t] >= i) begin
          if (i == index && t == s) return entry;
          entry++;
        end
      end
    end
    return TableEntries;
  endfunction

  function automatic logic [DataWidth-1:0] strobe_bits(logic [StrobeWidth-1:0] strobe);
    logic [DataWidth-1:0] bits;
    for (int byte_index = 0; byte_index < StrobeWidth; byte_index++)
      bits[byte_index*8+:8] = {8{strobe[byte_index]}};
    return bits;
  endfunction

  function automatic logic [StrobeWidth-1:0] full_strobe(burst_t burst);
    return burst.sum ? SumStrobe : '1;
  endfunction

  function automatic bit has_table_sums(pass_plan_t pass_plan, int unsigned pass);
    return pass_plan.mask[pass][NumJobSearches-1:NumSearches] != '0;
  endfunction

  // Passes whose sums are not all addressed, a closed one included
  function automatic int unsigned passes_owing();
    if (pending_sums.size() == 0) return 0;
    return pending_sums[$].pass_number - pending_sums[0].pass_number + 1;
  endfunction

  // A job with table searches sends records only when no earlier one still has some
  function automatic bit table_turn(int unsigned slot);
    if (!table_job[slot]) return 1'b1;
    for (int unsigned other = 0; other < JobSlots; other++) begin
      if (other != slot && slot_state[other] == SlotWriting && table_job[other] &&
          records_left[other] > 0 && table_seq[other] < table_seq[slot])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Pass plan of a new job. Index groups go into passes of at most eight searches,
  // a later group possibly into an earlier pass, and a pair may be planned picture
  // by picture. Jobs without table searches have one pass, or two for a pair.
  function automatic void plan_job(int unsigned slot, int unsigned records);
    job_entry_t entry;
    int unsigned passes;
    int unsigned pass_size[MaxPasses];
    plan[slot] = '0;
    more_refs[slot] = '0;
    passes = 1;
    if (forced_plan) begin
      plan[slot] = forced_pass_plan;
      more_refs[slot] = forced_more_refs;
      passes = int'(forced_pass_plan.last_pass) + 1;
    end else if (table_job[slot]) begin
      logic [NumSearches-1:0] present;
      bit split;
      int unsigned first_pass;
      present = ($urandom_range(0, 1) == 1) ? '1 : NumSearches'($urandom_range(1, 15));
      for (int unsigned t = 0; t < NumSearches; t++)
        more_refs[slot][t] = present[t] ? 2'($urandom_range(0, 3)) : 2'd0;
      if (more_refs[slot] == '0) begin
        for (int unsigned t = 0; t < NumSearches; t++) begin
          if (present[t] && more_refs[slot] == '0) more_refs[slot][t] = 2'($urandom_range(1, 3));
        end
      end
      split = $urandom_range(0, 3) == 0;
      passes = 0;
      for (int unsigned part = 0; part < (split ? 2 : 1); part++) begin
        first_pass = passes;
        for (int unsigned group = 0; group < NumRefIndexes; group++) begin
          logic [NumSearches-1:0] members;
          int unsigned size;
          int unsigned choices[$];
          int unsigned pass;
          members = '0;
          size = 0;
          for (int unsigned t = 0; t < NumSearches; t++) begin
            if (present[t] && (group == 0 || more_refs[slot][t] >= group) &&
                (!split || t / 2 == part)) begin
              members[t] = 1'b1;
              size++;
            end
          end
          if (size == 0) continue;
          choices = {};
          for (int unsigned candidate = first_pass; candidate < passes; candidate++)
            if (pass_size[candidate] + size <= PassSearches) choices.push_back(candidate);
          if (choices.size() == 0 || $urandom_range(0, 2) == 0) begin
            pass = passes;
            pass_size[pass] = 0;
            passes++;
          end else begin
            pass = choices[$urandom_range(0, choices.size() - 1)];
          end
          pass_size[pass] += size;
          for (int unsigned t = 0; t < NumSearches; t++)
            if (members[t]) plan[slot].mask[pass][NumSearches*group+t] = 1'b1;
        end
      end
      plan[slot].last_pass = pass_id_t'(passes - 1);
    end else if ($urandom_range(0, 3) == 0 && !saturating && records > 1) begin
      plan[slot].mask[0] = 16'h0003;
      plan[slot].mask[1] = 16'h000C;
      plan[slot].last_pass = 3'd1;
      passes = 2;
    end else begin
      plan[slot].mask[0] = 16'h000F;
    end

    // Records of each pass
    records_left[slot] = 0;
    for (int unsigned pass = 0; pass < MaxPasses; pass++) begin
      pass_records[slot][pass] = 0;
      if (pass < passes) begin
        if (forced_plan) pass_records[slot][pass] = forced_pass_records;
        else if (passes == 1) pass_records[slot][pass] = records;
        else if (table_job[slot]) pass_records[slot][pass] = $urandom_range(1, 16);
        else pass_records[slot][pass] = (pass == 0) ? records / 2 : records - records / 2;
      end
      records_left[slot] += pass_records[slot][pass];
    end
    pass_now[slot] = 0;
    pass_left[slot] = pass_records[slot][0];
    sums_left[slot] = 0;
    for (int k = 0; k < NumJobSearches; k++) begin
      table_cost[slot][k] = 0;
      table_bi[slot][k] = 0;
    end
    table_line[slot] = line_addr_t'(TableBase >> 6) + line_addr_t'(job_count) * 8;
    last_table_line = table_line[slot];
    table_seq[slot] = job_count;
    job_count++;

    entry = '0;
    entry.valid = 1'b1;
    entry.plan = plan[slot];
    entry.job.table_addr = table_line[slot];
    entry.job.more_refs = more_refs[slot];
    job_table[slot] <= entry;
  endfunction

  function automatic record_t make_record(slot_t slot);
    record_t next;
    int unsigned searches[$];
    int unsigned k;
    bit last_pass;
    searches = {};
    for (int unsigned bit_index = 0; bit_index < NumJobSearches; bit_index++)
      if (plan[slot].mask[pass_now[slot]][bit_index]) searches.push_back(bit_index);
    k = saturating ? searches[record_index % searches.size()] :
        searches[$urandom_range(0, searches.size() - 1)];
    last_pass = pass_now[slot] == int'(plan[slot].last_pass);
    next.slot = slot;
    next.search = search_id_t'(k % NumSearches);
    next.index = ref_index_t'(k / NumSearches);
    next.pass = pass_id_t'(pass_now[slot]);
    next.pass_last = (pass_left[slot] == 1);
    next.addr = RecordBase + addr_t'(record_index) * 64;
    next.data = random_bits();
    next.cost16 = saturating ? cost_t'('1) : cost_t'($urandom());
    // Only list 1 has a bi cost in the table searches
    next.bi_valid = saturating || ($urandom_range(0, 1) == 1);
    if (k >= NumSearches && k % 2 == 0) next.bi_valid = 1'b0;
    next.bi_cost = saturating ? cost_t'('1) : cost_t'($urandom());
    if (!next.bi_valid) next.bi_cost = '0;
    next.last = (records_left[slot] == 1);
    next.row_end = next.last || (last_pass && $urandom_range(0, 7) == 0);
    next.rows_done = rows[slot] + (next.row_end ? 1'b1 : 1'b0);
    return next;
  endfunction

  function automatic area_record_t make_area(slot_t slot);
    area_record_t next;
    next.slot = slot;
    next.addr = AreaBase + addr_t'(area_index) * 64;
    next.data = random_bits();
    next.last = (areas_left[slot] == 1);
    return next;
  endfunction

  // A job leaves its writing state once its last block record and, if it
  // aggregates, its last area record are accepted
  function automatic void all_sent(slot_t slot);
    if (block_last_sent[slot] && (!aggregate[slot] || area_last_sent[slot]))
      slot_state[slot] = SlotWaiting;
  endfunction

  function automatic addr_t word_addr(addr_t addr, int unsigned beat_index);
    return (addr >> 4) + addr_t'(beat_index);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
      area_valid <= 1'b0;
      completion_valid <= 1'b0;
      job_start_valid <= 1'b0;
      mem_rsp <= '0;
      abort_q <= 1'b0;
      job_start_aggregate <= 1'b0;
      job_table <= '0;
      area_turn = 1'b0;
      block_pushes_past_area = 0;
      area_pushes_past_block = 0;
      expect_job_done = 1'b0;
      expect_completion_done = 1'b0;
      expect_write_beat = 1'b0;
      for (int slot = 0; slot < JobSlots; slot++) begin
        slot_state[slot] = SlotFree;
        watermark_model[slot] = '0;
      end
    end else begin
      abort_q <= abort;

      // Outputs against the model of the previous cycle
      check(job_done_valid == expect_job_done, "job done pulse");
      if (job_done_valid && expect_job_done) begin
        check(job_done == job_done_model, $sformatf("job done of slot %0d", job_done_model.slot));
        last_job_done = job_done;
        slot_state[job_done.slot] = SlotFree;
        jobs_done++;
      end
      check(completion_done_valid == expect_completion_done, "completion done pulse");
      if (completion_done_valid && expect_completion_done) begin
        check(completion_done_error == completion_error_model, "completion done error");
        completions_done++;
      end
      check(write_beat == expect_write_beat, "write beat pulse");
      for (int slot = 0; slot < JobSlots; slot++) begin
        check(watermark[slot] == watermark_model[slot], $sformatf("watermark of slot %0d", slot));
      end
      expect_job_done = 1'b0;
      expect_completion_done = 1'b0;
      expect_write_beat = 1'b0;
      if (idle) begin
        check(aw_count == w_last_count && w_last_count == b_count, "idle with writes open");
        if (!abort_q) begin
          check(records_accepted == records_addressed, "idle with queued records");
          check(pending_sums.size() == 0, "idle with sum writes owed");
        end
      end

      // The two record sources take turns into the queue, and neither is passed
      // over twice while it waits
      check(!(record_ready && area_ready), "both record sources ready");
      check(!(record_ready && area_turn), "block record ready on the area turn");
      check(!(area_ready && !area_turn), "area record ready on the block turn");
      if (abort) check(!record_ready && !area_ready, "record taken during abort");
      if (!area_valid || (area_valid && area_ready)) block_pushes_past_area = 0;
      else if (record_valid && record_ready) block_pushes_past_area++;
      if (!record_valid || (record_valid && record_ready)) area_pushes_past_block = 0;
      else if (area_valid && area_ready) area_pushes_past_block++;
      check(block_pushes_past_area <= 1, "area record passed over twice");
      check(area_pushes_past_block <= 1, "block record passed over twice");

      // Records: accepted, then the next one
      if (record_valid && record_ready) begin
        slot_t slot;
        bit picture;
        int unsigned k;
        bit pass_end;
        slot = record.slot;
        picture = record.search[1];
        k = NumSearches * record.index + record.search;
        if (record.index == '0) begin
          cost_sum[slot][record.search] = saturate(cost_sum[slot][record.search] + record.cost16);
          if (record.bi_valid)
            bi_sum[slot][picture] = saturate(bi_sum[slot][picture] + record.bi_cost);
        end else begin
          table_cost[slot][k] = saturate(table_cost[slot][k] + record.cost16);
          if (record.bi_valid && record.search[0])
            table_bi[slot][k] = saturate(table_bi[slot][k] + record.bi_cost);
        end
        check(record.pass == pass_id_t'(pass_now[slot]), "record of the walked pass");
        pass_end = 1'b0;
        if (record.pass_last) begin
          if (has_table_sums(plan[slot], record.pass)) begin
            pass_end = 1'b1;
            for (int unsigned search = NumSearches; search < NumJobSearches; search++) begin
              if (plan[slot].mask[record.pass][search]) begin
                pending_sums.push_back('{
                    slot: slot,
                    pass_number: table_passes_ended,
                    job_pass: record.pass,
                    addr: addr_t'(table_line[slot]) * 64 + addr_t'(32 * entry_of(
                        more_refs[slot], search % NumSearches, search / NumSearches)) + 16,
                    cost: table_cost[slot][search],
                    bi: table_bi[slot][search]
                });
                sums_left[slot]++;
              end
            end
            table_passes_ended++;
            table_end_cycle = cycle;
          end
          pass_now[slot]++;
          if (pass_now[slot] < MaxPasses) pass_left[slot] = pass_records[slot][pass_now[slot]];
        end else begin
          pass_left[slot]--;
        end
        record_order.push_back('{completion: 1'b0, area: 1'b0, sum: 1'b0, addr: record.addr,
                               data: record.data, slot: slot, row_end: record.row_end,
                               rows_done: record.rows_done, pass: record.pass,
                               pass_end: pass_end, last: record.last});
        records_left[slot]--;
        if (record.row_end) rows[slot] = record.rows_done;
        if (record.last) begin
          block_last_sent[slot] = 1'b1;
          all_sent(slot);
        end
        record_index++;
        records_accepted++;
      end
      if (area_valid && area_ready) begin
        record_order.push_back('{completion: 1'b0, area: 1'b1, sum: 1'b0, addr: area.addr,
                               data: area.data, slot: area.slot, row_end: 1'b0, rows_done: '0,
                               pass: 0, pass_end: 1'b0, last: area.last});
        areas_left[area.slot]--;
        if (area.last) begin
          area_last_sent[area.slot] = 1'b1;
          all_sent(area.slot);
        end
        area_index++;
        areas_accepted++;
        records_accepted++;
      end
      // Block records also wait for two cycles after the end of a pass with table
      // sums, and while the sums of two passes are owed
      if (!record_ready && !abort && !area_turn) begin
        if (records_accepted - records_addressed >= QueueDepth) begin
          full_cycles++;
        end else begin
          check(cycle <= table_end_cycle + 3 || passes_owing() >= 2,
                "record backpressure before the queue is full");
          table_hold_cycles++;
        end
      end
      if (!area_ready && !abort && area_turn) begin
        check(records_accepted - records_addressed >= QueueDepth,
              "area record backpressure before the queue is full");
        if (area_valid) area_full_cycles++;
      end
      if (abort) area_turn = 1'b0;
      else if (area_turn) area_turn = area_valid && !area_ready;
      else area_turn = area_valid && ((record_valid && record_ready) || !record_valid);
      job_start_valid <= 1'b0;
      if (abort) begin
        record_valid <= 1'b0;
      end else if (!record_valid || record_ready) begin
        int unsigned free_slots[$];
        int unsigned busy_slots[$];
        bit start_job;
        bit send_record;
        free_slots = {};
        busy_slots = {};
        for (int unsigned slot = 0; slot < JobSlots; slot++) begin
          if (slot_state[slot] == SlotFree) free_slots.push_back(slot);
          if (slot_state[slot] == SlotWriting && records_left[slot] > 0 && table_turn(slot) &&
              !(records_left[slot] == 1 && aggregate[slot] &&
                last_order[slot] == LastAreaFirst && !area_last_written[slot]))
            busy_slots.push_back(slot);
        end
        record_valid <= 1'b0;
        start_job = jobs_on && free_slots.size() > JobSlots - max_jobs;
        if (busy_slots.size() > 0 && $urandom_range(0, 19) != 0) start_job = 1'b0;
        send_record = records_on && busy_slots.size() > 0 && $urandom_range(0, 99) < record_rate;
        if (start_job) begin
          int unsigned slot;
          slot = free_slots[$urandom_range(0, free_slots.size()-1)];
          slot_state[slot] = SlotWriting;
          table_job[slot] = forced_plan || $urandom_range(0, 99) < table_rate;
          plan_job(slot, $urandom_range(1, 60));
          rows[slot] = '0;
          for (int search = 0; search < NumSearches; search++) cost_sum[slot][search] = 0;
          bi_sum[slot][0]   = 0;
          bi_sum[slot][1]   = 0;
          write_error[slot] = 1'b0;
          aggregate[slot] = $urandom_range(0, 99) < aggregate_rate;
          areas_left[slot] = !aggregate[slot] ? 0 : saturating ? 525 : $urandom_range(1, 12);
          last_order[slot] = last_order_e'($urandom_range(0, 2));
          start_cycle[slot] = cycle;
          block_last_sent[slot] = 1'b0;
          area_last_sent[slot] = 1'b0;
          block_last_written[slot] = 1'b0;
          area_last_written[slot] = 1'b0;
          block_error[slot] = 1'b0;
          area_error[slot] = 1'b0;
          job_start_valid <= 1'b1;
          job_start_slot  <= slot_t'(slot);
          job_start_aggregate <= aggregate[slot];
        end else if (send_record) begin
          record_valid <= 1'b1;
          record <= make_record(slot_t'(busy_slots[$urandom_range(0, busy_slots.size()-1)]));
        end
      end

      // Area records of the aggregating jobs, from the cycle after the job start
      if (abort) begin
        area_valid <= 1'b0;
      end else if (!area_valid || area_ready) begin
        int unsigned area_slots[$];
        area_slots = {};
        for (int unsigned slot = 0; slot < JobSlots; slot++) begin
          if (slot_state[slot] == SlotWriting && aggregate[slot] && areas_left[slot] > 0 &&
              cycle > start_cycle[slot] &&
              !(areas_left[slot] == 1 && last_order[slot] == LastBlockFirst &&
                !block_last_written[slot]))
            area_slots.push_back(slot);
        end
        area_valid <= 1'b0;
        if (records_on && areas_on && area_slots.size() > 0 &&
            $urandom_range(0, 99) < area_rate) begin
          area_valid <= 1'b1;
          area <= make_area(slot_t'(area_slots[$urandom_range(0, area_slots.size()-1)]));
        end
      end

      // Completion entries
      if (completion_offer && completion_ready) begin
        completion_order.push_back('{completion: 1'b1, area: 1'b0, sum: 1'b0,
                                   addr: completion.addr, data: RecordBits'(completion.data),
                                   slot: '0, row_end: 0, rows_done: '0, pass: 0, pass_end: 0,
                                   last: 0});
        completion_index++;
      end
      if (abort) begin
        completion_valid <= 1'b0;
      end else if (!completion_valid || completion_ready) begin
        if (completions_on && $urandom_range(0, 999) < completion_rate) begin
          completion_valid <= 1'b1;
          completion.addr  <= CompletionBase + addr_t'(completion_index) * 32;
          completion.data  <= CompletionBits'(random_bits());
        end else begin
          completion_valid <= 1'b0;
        end
      end

      // Write addresses, in the order records and entries were handed over
      if (mem_req.aw_valid && mem_rsp.aw_ready) begin
        burst_t burst;
        bit known;
        known = 1'b0;
        check(mem_req.aw.id == '0 && mem_req.aw.size == 3'd4 && mem_req.aw.burst == 2'b01,
              "AW burst shape");
        check({mem_req.aw.lock, mem_req.aw.cache, mem_req.aw.prot, mem_req.aw.qos} == '0,
              "AW attributes");
        if (mem_req.aw.len == 8'd3) begin
          check(record_order.size() > 0, "record write without a record");
          if (record_order.size() > 0) begin
            burst = record_order.pop_front();
            known = 1'b1;
            records_addressed++;
            if (burst.pass_end) table_passes_released++;
            aw_log.push_back('{kind: burst.area ? AwArea : AwRecord, job_pass: burst.pass,
                               pass_end: burst.pass_end, addr: burst.addr});
          end
        end else if (mem_req.aw.len == 8'd0) begin
          // A sum write belongs to the oldest pass that owes one, and only after the
          // address of that pass's last block record
          int found;
          found = -1;
          check(pending_sums.size() > 0, "sum write without a finished pass");
          if (pending_sums.size() > 0) begin
            check(pending_sums[0].pass_number < table_passes_released,
                  "sum write ahead of the last block record of its pass");
            foreach (pending_sums[index]) begin
              if (found < 0 && pending_sums[index].pass_number == pending_sums[0].pass_number &&
                  pending_sums[index].addr == mem_req.aw.addr)
                found = index;
            end
            check(found >= 0, $sformatf("sum write to %h not owed by the oldest pass",
                                        mem_req.aw.addr));
          end
          if (found >= 0) begin
            sum_write_t owed;
            owed = pending_sums[found];
            pending_sums.delete(found);
            burst = '{completion: 1'b0, area: 1'b0, sum: 1'b1, addr: owed.addr,
                      data: RecordBits'({32'(owed.bi), 32'(owed.cost), 32'd0}), slot: owed.slot,
                      row_end: 1'b0, rows_done: '0, pass: owed.job_pass, pass_end: 1'b0,
                      last: 1'b0};
            known = 1'b1;
            aw_log.push_back('{kind: AwSum, job_pass: owed.job_pass, pass_end: 1'b0,
                               addr: owed.addr});
          end
          sum_aw_count++;
        end else begin
          check(mem_req.aw.len == 8'd1, "AW length");
          check(completion_order.size() > 0, "completion write without an entry");
          if (completion_order.size() > 0) begin
            burst = completion_order.pop_front();
            known = 1'b1;
            aw_log.push_back('{kind: AwCompletion, job_pass: 0, pass_end: 1'b0,
                               addr: burst.addr});
          end
        end
        if (known) begin
          check(mem_req.aw.addr == burst.addr, "write address out of order");
          data_queue.push_back('{burst: burst, dropped: burst.completion && abort, beats: 0,
                               strobed: '0});
        end
        aw_count++;
      end
      mem_rsp.aw_ready <= !aw_stall && ($urandom_range(0, 99) < aw_ready_rate);

      // Write data, never ahead of its address. A record beat put on the bus after the
      // abort was seen carries a zero strobe.
      if (mem_req.w_valid) check(data_queue.size() > 0, "write data before its address");
      if (mem_req.w_valid && !w_open_q && data_queue.size() > 0) begin
        if (!data_queue[0].burst.completion)
          check(mem_req.w.strb == (abort_q ? '0 : full_strobe(data_queue[0].burst)),
                "record strobe against abort");
      end
      // A beat on the bus stays unchanged until it is accepted, during an abort too
      if (w_open_q) begin
        check(mem_req.w_valid && mem_req.w == w_held_q, "write beat changed before WREADY");
      end
      w_open_q <= mem_req.w_valid && !mem_rsp.w_ready;
      w_held_q <= mem_req.w;
      if (mem_req.w_valid && mem_rsp.w_ready && data_queue.size() > 0) begin
        data_burst_t current;
        int unsigned last_beat;
        current   = data_queue[0];
        last_beat = current.burst.completion ? 1 : current.burst.sum ? 0 : 3;
        check(mem_req.w.last == (current.beats == last_beat), "WLAST position");
        if (current.burst.completion)
          check(mem_req.w.strb == (current.dropped ? '0 : '1), "completion strobe");
        else
          check(mem_req.w.strb == full_strobe(current.burst) || mem_req.w.strb == '0,
                "record strobe");
        if (mem_req.w.strb != '0) begin
          check((mem_req.w.data & strobe_bits(mem_req.w.strb)) ==
                (current.burst.data[current.beats*DataWidth+:DataWidth] &
                 strobe_bits(mem_req.w.strb)), "write data");
          if (current.burst.sum) sum_beats++;
          begin
            logic [DataWidth-1:0] word;
            addr_t location;
            location = word_addr(current.burst.addr, current.beats);
            word = memory.exists(location) ? memory[location] : '0;
            for (int byte_index = 0; byte_index < StrobeWidth; byte_index++) begin
              if (mem_req.w.strb[byte_index])
                word[byte_index*8+:8] = mem_req.w.data[byte_index*8+:8];
            end
            memory[location] = word;
          end
          current.strobed[current.beats] = 1'b1;
          expect_write_beat = 1'b1;
          if (abort && !current.burst.completion) strobed_after_abort++;
        end else begin
          zero_strobe_beats++;
          if (current.burst.area) area_zero_strobe_beats++;
        end
        current.beats++;
        if (mem_req.w.last) begin
          response_t response;
          void'(data_queue.pop_front());
          response.burst = current;
          if ($urandom_range(0, 99) < long_b_rate) response.due = cycle + $urandom_range(100, 300);
          else response.due = cycle + $urandom_range(0, b_delay_max);
          response.resp = RespOkay;
          if ($urandom_range(0, 99) < (current.burst.area ? area_error_rate :
                                       current.burst.sum ? sum_error_rate : error_rate))
            response.resp = $urandom_range(0, 1) ? RespSlvErr : RespDecErr;
          response_queue.push_back(response);
          w_last_count++;
        end else begin
          data_queue[0] = current;
        end
      end
      mem_rsp.w_ready <= !w_stall && ($urandom_range(0, 99) < w_ready_rate);

      // Write responses, in order
      if (mem_rsp.b_valid && mem_req.b_ready) begin
        response_t response;
        bit error;
        int beats;
        response = response_queue.pop_front();
        error = response.resp[1];
        b_count++;
        beats = response.burst.burst.completion ? 2 : response.burst.burst.sum ? 1 : 4;
        for (int beat_index = 0; beat_index < beats; beat_index++) begin
          addr_t word;
          logic [DataWidth-1:0] sent;
          word = word_addr(response.burst.burst.addr, beat_index);
          sent = response.burst.burst.data[beat_index*DataWidth+:DataWidth] &
              strobe_bits(full_strobe(response.burst.burst));
          if (response.burst.strobed[beat_index]) begin
            check(memory.exists(word) && memory[word] == sent, "memory contents");
          end else begin
            check(!memory.exists(word), "memory written by a zero strobe");
          end
        end
        if (response.burst.burst.completion && response.burst.dropped) begin
          completions_dropped++;
        end else if (response.burst.burst.completion) begin
          expect_completion_done = 1'b1;
          completion_error_model = error;
        end else if (!abort) begin
          slot_t slot;
          bit finished;
          slot = response.burst.burst.slot;
          finished = 1'b0;
          if (error) write_error[slot] = 1'b1;
          if (response.burst.burst.sum) begin
            // Sum writes move no watermark; the job waits for the last of them
            if (error) sum_error_responses++;
            sums_left[slot]--;
            finished = block_last_written[slot] && sums_left[slot] == 0 &&
                (!aggregate[slot] || area_last_written[slot]);
          end else if (response.burst.burst.area) begin
            // Area records move no watermark and add nothing to the sums
            if (error) begin
              area_error[slot] = 1'b1;
              area_error_responses++;
            end
            if (response.burst.burst.last) begin
              area_last_written[slot] = 1'b1;
              if (block_last_written[slot]) block_last_first++;
              else area_last_first++;
              finished = block_last_written[slot] && sums_left[slot] == 0;
            end
          end else begin
            if (error) block_error[slot] = 1'b1;
            if (response.burst.burst.row_end)
              watermark_model[slot] = response.burst.burst.rows_done;
            if (response.burst.burst.last) begin
              block_last_written[slot] = 1'b1;
              finished = (!aggregate[slot] || area_last_written[slot]) && sums_left[slot] == 0;
            end
          end
          if (finished) begin
            if (aggregate[slot]) aggregate_jobs_done++;
            else plain_jobs_done++;
            if (table_job[slot]) table_jobs_done++;
            if (area_error[slot] && !block_error[slot]) area_error_jobs++;
            expect_job_done = 1'b1;
            job_done_model.slot = slot;
            job_done_model.write_error = write_error[slot];
            for (int search = 0; search < NumSearches; search++)
            job_done_model.cost_sum[search] = 32'(cost_sum[slot][search]);
            job_done_model.bi_cost_sum[0] = 32'(bi_sum[slot][0]);
            job_done_model.bi_cost_sum[1] = 32'(bi_sum[slot][1]);
          end
        end
      end
      if (!mem_rsp.b_valid || mem_req.b_ready) begin
        if (response_queue.size() > 0 && response_queue[0].due <= cycle) begin
          mem_rsp.b_valid <= 1'b1;
          mem_rsp.b.id <= '0;
          mem_rsp.b.resp <= response_queue[0].resp;
        end else begin
          mem_rsp.b_valid <= 1'b0;
        end
      end

      // A started job clears its slot
      if (job_start_valid) watermark_model[job_start_slot] = '0;

      // Data channel use while the queue is busy
      if (counting_beats) begin
        busy_cycles++;
        if (mem_req.w_valid && mem_rsp.w_ready) beat_cycles++;
      end

      // Counts and idle
      check(b_count <= w_last_count && w_last_count <= aw_count, "response counts");
      if (aw_count - b_count >= 16) responses_full_cycles++;

      // The read half stays quiet
      check(!mem_req.ar_valid && !mem_req.r_ready, "read channels driven");
    end
  end

  task automatic wait_drained();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (idle && !record_valid && !area_valid && !completion_valid &&
          response_queue.size() == 0 && slot_state[0] != SlotWaiting &&
          slot_state[1] != SlotWaiting && slot_state[2] != SlotWaiting &&
          slot_state[3] != SlotWaiting)
        quiet++;
      else quiet = 0;
    end
  endtask

  function automatic void traffic(bit on);
    records_on = on;
    jobs_on = on;
  endfunction

  function automatic void force_plan(pass_plan_t pass_plan, logic [NumSearches-1:0][1:0] refs,
                                     int unsigned records_per_pass);
    forced_plan = 1'b1;
    forced_pass_plan = pass_plan;
    forced_more_refs = refs;
    forced_pass_records = records_per_pass;
  endfunction

  function automatic pass_plan_t one_pass_plan(logic [15:0] mask);
    pass_plan_t plan = '0;
    plan.mask[0] = mask;
    return plan;
  endfunction

  // One job at a time, until it has a slot
  task automatic start_single_job();
    max_jobs = 1;
    traffic(1'b1);
    while (slot_state[0] == SlotFree && slot_state[1] == SlotFree && slot_state[2] == SlotFree &&
           slot_state[3] == SlotFree)
    @(posedge clk);
  endtask

  // One job of the given plan, alone, from start to done
  task automatic run_planned_job(pass_plan_t pass_plan, logic [NumSearches-1:0][1:0] refs,
                                 int unsigned records_per_pass);
    int unsigned jobs_before;
    jobs_before = jobs_done;
    force_plan(pass_plan, refs, records_per_pass);
    start_single_job();
    jobs_on = 1'b0;
    forced_plan = 1'b0;
    finish_jobs();
    wait_drained();
    max_jobs = JobSlots;
    check(jobs_done == jobs_before + 1, "planned job done");
  endtask

  task automatic finish_jobs();
    jobs_on = 1'b0;
    records_on = 1'b1;
    while (slot_state[0] == SlotWriting || slot_state[1] == SlotWriting ||
           slot_state[2] == SlotWriting || slot_state[3] == SlotWriting)
      @(posedge clk);
    records_on = 1'b0;
  endtask

  task automatic random_traffic(int unsigned records);
    int unsigned target;
    target = records_accepted + records;
    records_on = 1'b1;
    jobs_on = 1'b1;
    completions_on = 1'b1;
    while (records_accepted < target) begin
      @(posedge clk);
      if ($urandom_range(0, 399) == 0) record_rate = $urandom_range(10, 100);
      if ($urandom_range(0, 399) == 0) area_rate = $urandom_range(10, 100);
      if ($urandom_range(0, 399) == 0) aw_ready_rate = $urandom_range(20, 100);
      if ($urandom_range(0, 399) == 0) w_ready_rate = $urandom_range(30, 100);
      if ($urandom_range(0, 399) == 0) b_delay_max = $urandom_range(0, 80);
      // Long address stalls fill the queue
      if ($urandom_range(0, 1999) == 0) begin
        aw_stall = 1'b1;
        repeat ($urandom_range(50, 200)) @(posedge clk);
        aw_stall = 1'b0;
      end
    end
    completions_on = 1'b0;
    finish_jobs();
    wait_drained();
  endtask

  // After an abort the owed sum writes that never got an address must have left
  // their table bytes alone
  task automatic forget_aborted();
    foreach (pending_sums[index]) begin
      check(!memory.exists(word_addr(pending_sums[index].addr, 0)),
            $sformatf("dropped sum write to %h reached memory", pending_sums[index].addr));
    end
    pending_sums.delete();
    table_passes_released = table_passes_ended;
    record_order.delete();
    records_addressed = records_accepted;
    for (int slot = 0; slot < JobSlots; slot++) slot_state[slot] = SlotFree;
  endtask

  // A single completion entry
  task automatic one_completion();
    completion_rate = 1000;
    completions_on = 1'b1;
    @(posedge clk);
    completions_on  = 1'b0;
    completion_rate = 5;
  endtask

  task automatic wait_inputs_idle();
    while (!idle || record_valid || area_valid) @(posedge clk);
  endtask

  function automatic void begin_abort();
    abort <= 1'b1;
    traffic(1'b0);
  endfunction

  task automatic wait_abort_done();
    while (!idle || response_queue.size() > 0 || mem_rsp.b_valid) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic end_abort();
    abort <= 1'b0;
    @(posedge clk);
    forget_aborted();
  endtask

  function automatic void check_counts(string what);
    check(idle && aw_count == w_last_count && w_last_count == b_count, what);
  endfunction

  function automatic int unsigned queued_areas();
    int unsigned count;
    count = 0;
    foreach (record_order[index]) if (record_order[index].area) count++;
    return count;
  endfunction

  initial begin
    int unsigned jobs_before;
    int unsigned held_completions;
    int unsigned dropped_areas;

    passed = 0;
    failed = 0;
    cycle = 0;
    traffic(1'b0);
    max_jobs = JobSlots;
    completions_on = 1'b0;
    completion_rate = 5;
    saturating = 1'b0;
    record_rate = 70;
    aw_ready_rate = 70;
    w_ready_rate = 80;
    b_delay_max = 40;
    long_b_rate = 5;
    error_rate = 4;
    w_stall = 1'b0;
    aw_stall = 1'b0;
    areas_on = 1'b1;
    area_rate = 50;
    aggregate_rate = 50;
    area_error_rate = 15;
    table_rate = 40;
    sum_error_rate = 4;
    forced_plan = 1'b0;
    forced_pass_plan = '0;
    forced_more_refs = '0;
    forced_pass_records = 1;
    job_count = 0;
    last_table_line = '0;
    table_passes_ended = 0;
    table_passes_released = 0;
    table_end_cycle = 0;
    table_hold_cycles = 0;
    sum_aw_count = 0;
    sum_beats = 0;
    sum_error_responses = 0;
    table_jobs_done = 0;
    responses_full_cycles = 0;
    area = '0;
    area_index = 0;
    areas_accepted = 0;
    area_zero_strobe_beats = 0;
    area_full_cycles = 0;
    area_last_first = 0;
    block_last_first = 0;
    area_error_responses = 0;
    area_error_jobs = 0;
    aggregate_jobs_done = 0;
    plain_jobs_done = 0;
    record_index = 0;
    completion_index = 0;
    records_accepted = 0;
    records_addressed = 0;
    aw_count = 0;
    w_last_count = 0;
    b_count = 0;
    strobed_after_abort = 0;
    zero_strobe_beats = 0;
    completions_done = 0;
    completions_dropped = 0;
    full_cycles = 0;
    counting_beats = 1'b0;
    w_open_q = 1'b0;
    jobs_done = 0;
    abort = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check(idle, "idle after reset");

    // Random block and area records and completion entries with stalls and errors.
    // Half the jobs aggregate, and their last area record goes before, after or
    // at any time around their last block record.
    random_traffic(2500);
    check(jobs_done > 40 && completions_done > 20, "jobs and completions seen");
    check(full_cycles > 0, "queue filled up");
    $display("%0d area records, %0d jobs with and %0d without aggregation", areas_accepted,
             aggregate_jobs_done, plain_jobs_done);
    $display("last area record written first in %0d jobs and last in %0d", area_last_first,
             block_last_first);
    check(areas_accepted > 100, "area records seen");
    check(aggregate_jobs_done > 10 && plain_jobs_done > 10, "jobs with and without aggregation");
    check(area_last_first > 3 && block_last_first > 3,
          "last area record written both before and after the last block record");
    check(area_error_responses > 0 && area_error_jobs > 0,
          "write errors on area records alone");
    check(area_full_cycles > 0, "area records held back by a full queue");

    $display("%0d jobs with table searches, %0d sum writes, %0d cycles of records held",
             table_jobs_done, sum_aw_count, table_hold_cycles);
    check(table_jobs_done > 10 && sum_aw_count > 40, "jobs with table searches seen");
    check(sum_error_responses > 0, "errors on sum writes");

    // One long aggregating job whose sums saturate, with area records at full rate.
    // Its second pass holds the table searches (1, 1) and (3, 1), entries 0 and 1.
    saturating = 1'b1;
    forced_plan = 1'b1;
    forced_pass_plan = '0;
    forced_pass_plan.last_pass = 3'd1;
    forced_pass_plan.mask[0] = 16'h0005;
    forced_pass_plan.mask[1] = 16'h00A0;
    forced_more_refs = '0;
    forced_more_refs[1] = 2'd1;
    forced_more_refs[3] = 2'd1;
    forced_pass_records = 8400;
    aggregate_rate = 100;
    area_rate = 100;
    error_rate = 0;
    record_rate = 100;
    aw_ready_rate = 100;
    w_ready_rate = 100;
    b_delay_max = 4;
    long_b_rate = 0;
    jobs_before = jobs_done;
    start_single_job();
    forced_plan = 1'b0;
    repeat (200) @(posedge clk);
    busy_cycles = 0;
    beat_cycles = 0;
    counting_beats = 1'b1;
    repeat (4000) @(posedge clk);
    counting_beats = 1'b0;
    $display("write data beats in %0d of %0d cycles with the queue full", beat_cycles, busy_cycles);
    check(beat_cycles * 100 >= busy_cycles * 98, "write data channel kept busy");
    finish_jobs();
    wait_drained();
    saturating = 1'b0;
    max_jobs   = JobSlots;
    aggregate_rate = 50;
    area_rate = 50;
    check(jobs_done == jobs_before + 1, "saturating job done");
    check(job_done_model.cost_sum[0] == '1 && job_done_model.cost_sum[2] == '1,
          "cost sums saturated");
    check(job_done_model.bi_cost_sum[0] == '1 && job_done_model.bi_cost_sum[1] == '1,
          "bi-prediction sums saturated");
    for (int entry = 0; entry < 2; entry++) begin
      addr_t word;
      word = word_addr(addr_t'(last_table_line) * 64 + addr_t'(32 * entry + 16), 0);
      check(memory.exists(word) && memory[word][95:32] == '1,
            $sformatf("table sums of entry %0d saturated", entry));
    end

    // Directed jobs with table searches, one at a time
    error_rate = 0;
    area_error_rate = 0;
    sum_error_rate = 0;
    aggregate_rate = 0;
    record_rate = 90;
    aw_ready_rate = 90;
    w_ready_rate = 90;
    b_delay_max = 20;

    // One pass with more_refs 3, 1, 0, 0: (0, 1), (1, 1), (0, 2) and (0, 3) take
    // entries 0 to 3, at bytes 16, 48, 80 and 112 of the table
    begin
      pass_plan_t one_pass;
      logic [NumSearches-1:0][1:0] refs;
      addr_t expected[$];
      int unsigned last_record;
      int unsigned sums_seen;
      one_pass = '0;
      one_pass.mask[0] = 16'h1133;
      refs = '0;
      refs[0] = 2'd3;
      refs[1] = 2'd1;
      aw_log.delete();
      run_planned_job(one_pass, refs, 24);
      for (int entry = 0; entry < 4; entry++)
        expected.push_back(addr_t'(last_table_line) * 64 + addr_t'(32 * entry + 16));
      last_record = aw_log.size();
      sums_seen = 0;
      foreach (aw_log[index]) begin
        if (aw_log[index].kind == AwRecord && aw_log[index].pass_end) last_record = index;
        if (aw_log[index].kind == AwSum) begin
          int found[$];
          sums_seen++;
          check(index > last_record, "one pass: sum write after the last block record");
          found = expected.find_first_index(x) with (x == aw_log[index].addr);
          check(found.size() == 1, $sformatf("one pass: sum write address %h",
                                             aw_log[index].addr));
          if (found.size() == 1) expected.delete(found[0]);
        end
      end
      check(sums_seen == 4 && expected.size() == 0, "one pass: four sum writes");
    end

    // Two passes with more_refs 3, 3, 0, 0: pass 0 holds index groups 0 and 1, pass 1
    // groups 2 and 3. The sums of pass 0 go after its last block record and before
    // the last block record of pass 1 and the sums of pass 1.
    begin
      pass_plan_t two_passes;
      logic [NumSearches-1:0][1:0] refs;
      int unsigned pass_end_at[2];
      int unsigned first_sum_at[2];
      int unsigned last_sum_at[2];
      int unsigned sums_seen[2];
      two_passes = '0;
      two_passes.last_pass = 3'd1;
      two_passes.mask[0] = 16'h0033;
      two_passes.mask[1] = 16'h3300;
      refs = '0;
      refs[0] = 2'd3;
      refs[1] = 2'd3;
      aw_log.delete();
      run_planned_job(two_passes, refs, 20);
      for (int pass = 0; pass < 2; pass++) begin
        pass_end_at[pass] = aw_log.size();
        first_sum_at[pass] = aw_log.size();
        last_sum_at[pass] = 0;
        sums_seen[pass] = 0;
      end
      foreach (aw_log[index]) begin
        int pass;
        pass = aw_log[index].job_pass;
        if (aw_log[index].kind == AwRecord && aw_log[index].pass_end) pass_end_at[pass] = index;
        if (aw_log[index].kind == AwSum) begin
          int unsigned entry;
          sums_seen[pass]++;
          if (index < first_sum_at[pass]) first_sum_at[pass] = index;
          last_sum_at[pass] = index;
          entry = (aw_log[index].addr - addr_t'(last_table_line) * 64 - 16) / 32;
          check(pass == 0 ? entry < 2 : entry >= 2 && entry < 6,
                $sformatf("two passes: entry %0d in pass %0d", entry, pass));
        end
      end
      check(sums_seen[0] == 2 && sums_seen[1] == 4, "two passes: two and four sum writes");
      check(first_sum_at[0] > pass_end_at[0] && last_sum_at[0] < pass_end_at[1],
            "two passes: sums of pass 0 between the last records of the passes");
      check(last_sum_at[0] < first_sum_at[1] && first_sum_at[1] > pass_end_at[1],
            "two passes: sums of pass 1 after those of pass 0 and its own records");
    end

    // A SLVERR or DECERR on sum writes alone gives the job its write error
    begin
      pass_plan_t one_pass;
      logic [NumSearches-1:0][1:0] refs;
      int unsigned errors_before;
      one_pass = '0;
      one_pass.mask[0] = 16'h00FF;
      refs = 8'h55;
      errors_before = sum_error_responses;
      sum_error_rate = 100;
      run_planned_job(one_pass, refs, 16);
      check(sum_error_responses == errors_before + 4, "error responses on the four sum writes");
      check(last_job_done.write_error, "write error from sum writes");
      sum_error_rate = 0;
      run_planned_job(one_pass, refs, 16);
      check(!last_job_done.write_error, "no write error without error responses");
    end

    // Slow write responses fill the response FIFO while sums are written
    jobs_before = table_jobs_done;
    long_b_rate = 100;
    table_rate = 100;
    aggregate_rate = 50;
    random_traffic(300);
    check(table_jobs_done > jobs_before + 5, "jobs with table searches under slow responses");
    check(responses_full_cycles > 0, "responses held back while sums are written");
    long_b_rate = 5;
    table_rate = 40;

    // Abort with write data stalled. Only jobs without table searches here, because
    // one that waits for its last area record holds back the later ones.
    table_rate = 0;
    long_b_rate = 5;
    error_rate = 4;
    record_rate = 90;
    aw_ready_rate = 90;
    w_ready_rate = 90;
    b_delay_max = 40;
    traffic(1'b1);
    repeat (300) @(posedge clk);
    traffic(1'b0);
    wait_inputs_idle();
    // A completion entry with its data stalled, then records behind it
    w_stall = 1'b1;
    one_completion();
    repeat (20) @(posedge clk);
    traffic(1'b1);
    repeat (60) @(posedge clk);
    check(data_queue.size() > 0 && data_queue[0].burst.completion, "completion stalled at abort");
    check(data_queue.size() > 0, "write data stalled at abort");
    begin_abort();
    repeat (30) @(posedge clk);
    w_stall = 1'b0;
    wait_abort_done();
    check_counts("counts agree after abort");
    check(zero_strobe_beats > 0, "records sent with zero strobes");
    check(strobed_after_abort <= 1, "strobed record beats during abort");
    check(completions_done == completion_index, "completions done through the abort");
    end_abort();

    // Abort while a record beat waits on the bus and a completion entry waits
    // behind it. The beat keeps its strobe until accepted, every later record beat
    // has a zero strobe, and the entry is withdrawn without a handshake.
    traffic(1'b1);
    repeat (100) @(posedge clk);
    // A held last beat would leave no beat of its burst to drop, so it is let go
    // and the stall tried again on a later beat
    forever begin
      w_stall = 1'b1;
      while (!(mem_req.w_valid && !mem_rsp.w_ready && data_queue.size() > 0 &&
               !data_queue[0].burst.completion && !data_queue[0].burst.sum))
      @(posedge clk);
      if (!mem_req.w.last) break;
      w_stall = 1'b0;
      @(posedge clk);
    end
    one_completion();
    repeat (10) @(posedge clk);
    check(mem_req.w_valid && mem_req.w.strb == '1 && !data_queue[0].burst.completion,
          "record beat held at abort");
    check(completion_valid && !completion_ready, "completion entry waiting at abort");
    held_completions = completion_index;
    strobed_after_abort = 0;
    zero_strobe_beats = 0;
    begin_abort();
    repeat (20) @(posedge clk);
    w_stall = 1'b0;
    wait_abort_done();
    check_counts("counts agree after the second abort");
    check(strobed_after_abort == 1, $sformatf(
          "%0d strobed record beats after the abort, expected the held one",
          strobed_after_abort));
    check(zero_strobe_beats > 0, "zero-strobe beats after the second abort");
    check(completion_index == held_completions && completions_done == completion_index,
          "waiting completion entry withdrawn");
    end_abort();

    // Abort while a completion address waits for AWREADY, with records queued
    // behind it. The address is accepted during the abort, so the entry is not
    // written: both beats carry a zero strobe and no done pulse follows.
    wait_inputs_idle();
    aw_stall = 1'b1;
    one_completion();
    traffic(1'b1);
    repeat (40) @(posedge clk);
    check(mem_req.aw_valid && mem_req.aw.len == 8'd1 && completion_order.size() == 1,
          "completion address held at abort");
    held_completions = completions_done;
    zero_strobe_beats = 0;
    begin_abort();
    repeat (100) @(posedge clk);
    check(mem_req.aw_valid && mem_req.aw.len == 8'd1, "completion address still offered");
    aw_stall = 1'b0;
    wait_abort_done();
    check_counts("counts agree after the third abort");
    check(completion_order.size() == 0 && completions_dropped == 1,
          "held completion entry dropped");
    check(completions_done == held_completions, "no done pulse for the dropped entry");
    check(zero_strobe_beats == 2, $sformatf(
          "%0d zero-strobe beats, expected the two of the dropped entry", zero_strobe_beats));
    end_abort();

    // Abort with an area record on the data channel and area records queued behind
    // it. The area burst gets its remaining beats with zero strobes, the queued area
    // records get no address, and no job is reported done.
    wait_inputs_idle();
    aggregate_rate = 100;
    area_rate = 100;
    traffic(1'b1);
    while (!(mem_req.w_valid && data_queue.size() > 0 && data_queue[0].burst.area &&
             data_queue[0].beats == 0 && queued_areas() > 0))
    @(posedge clk);
    w_stall = 1'b1;
    repeat (60) @(posedge clk);
    check(mem_req.w_valid && data_queue.size() > 0 && data_queue[0].burst.area,
          "area record on the data channel at abort");
    strobed_after_abort = 0;
    area_zero_strobe_beats = 0;
    begin_abort();
    @(posedge clk);
    dropped_areas = queued_areas();
    check(dropped_areas > 0, "area records queued at abort");
    repeat (20) @(posedge clk);
    w_stall = 1'b0;
    wait_abort_done();
    check_counts("counts agree after the area abort");
    check(strobed_after_abort == 1, $sformatf(
          "%0d strobed beats after the area abort, expected the held one", strobed_after_abort));
    check(area_zero_strobe_beats > 0, "zero-strobe area beats after the abort");
    check(queued_areas() == dropped_areas, "queued area records dropped without an address");
    end_abort();
    aggregate_rate = 50;
    area_rate = 50;

    // Abort before the sum writes: the addresses are stalled while the records of a
    // one-pass job fill the queue, so its two sums are still owed at the abort and
    // are dropped
    wait_inputs_idle();
    aggregate_rate = 0;
    error_rate = 0;
    begin
      int unsigned sums_before;
      int unsigned owed;
      sums_before = sum_aw_count;
      aw_stall = 1'b1;
      // Searches (0, 1) and (1, 1) in one pass
      force_plan(one_pass_plan(16'h0033), 8'h05, 6);
      max_jobs = 1;
      traffic(1'b1);
      while (pending_sums.size() == 0) @(posedge clk);
      jobs_on = 1'b0;
      forced_plan = 1'b0;
      repeat (20) @(posedge clk);
      owed = pending_sums.size();
      check(owed == 2, "abort before sums: two sum writes owed");
      begin_abort();
      repeat (20) @(posedge clk);
      aw_stall = 1'b0;
      wait_abort_done();
      check(sum_aw_count == sums_before, "abort before sums: no sum write address");
      check(pending_sums.size() == owed, "abort before sums: owed sums dropped");
      check_counts("counts agree after the abort before sums");
      end_abort();
      max_jobs = JobSlots;
    end

    // Abort during the sum writes: once the first of four sum writes has its address,
    // the addresses are stalled and the abort comes. A sum write already presented
    // completes with zero strobes and the others are dropped.
    begin
      int unsigned sums_before;
      int unsigned written;
      addr_t entries[$];
      sums_before = sum_aw_count;
      aw_ready_rate = 100;
      force_plan(one_pass_plan(16'h00FF), 8'h55, 8);
      max_jobs = 1;
      traffic(1'b1);
      while (pending_sums.size() == 0) @(posedge clk);
      jobs_on = 1'b0;
      forced_plan = 1'b0;
      foreach (pending_sums[index]) entries.push_back(pending_sums[index].addr);
      while (sum_aw_count == sums_before) @(posedge clk);
      aw_stall = 1'b1;
      repeat (10) @(posedge clk);
      check(sum_aw_count - sums_before < 4, "abort during sums: sum writes left");
      zero_strobe_beats = 0;
      begin_abort();
      repeat (20) @(posedge clk);
      aw_stall = 1'b0;
      wait_abort_done();
      check_counts("counts agree after the abort during sums");
      check(sum_aw_count - sums_before < 4 && pending_sums.size() > 0,
            "abort during sums: later sum writes dropped");
      // Each entry holds its sums, checked at the response, or nothing
      written = 0;
      foreach (entries[index]) if (memory.exists(word_addr(entries[index], 0))) written++;
      check(written > 0 && written < 4, $sformatf("abort during sums: %0d of 4 written",
                                                  written));
      end_abort();
      max_jobs = JobSlots;
      aw_ready_rate = 90;
      error_rate = 4;
      sum_error_rate = 4;
      area_error_rate = 15;
    end
    aggregate_rate = 50;
    table_rate = 40;

    // Normal traffic after the abort
    jobs_before = jobs_done;
    random_traffic(800);
    check(jobs_done > jobs_before + 10, "jobs after abort");

    // Jobs without aggregation only
    jobs_before = plain_jobs_done;
    aggregate_rate = 0;
    random_traffic(300);
    check(plain_jobs_done > jobs_before + 5, "jobs without aggregation after the aggregating ones");

    // Jobs without table searches only: no sum write and no held record
    begin
      int unsigned sums_before;
      int unsigned holds_before;
      sums_before = sum_aw_count;
      holds_before = table_hold_cycles;
      table_rate = 0;
      aggregate_rate = 50;
      jobs_before = jobs_done;
      random_traffic(500);
      check(jobs_done > jobs_before + 10, "jobs without table searches");
      check(sum_aw_count == sums_before && table_hold_cycles == holds_before,
            "no sum write and no held record without table searches");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

endmodule
