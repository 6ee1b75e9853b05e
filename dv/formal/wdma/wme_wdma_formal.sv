// Formal harness of wme_wdma for jobs with table searches.
// Every write address names its kind, and a block record also its slot, pass and
// whether it ends the pass, so the checks below read the order straight off the bus.
// Every list names three further references, so table search t has entry t, and the
// harness follows each search by the entry its sum write names.
module wme_wdma_formal (
    input logic clk_i,
    input logic rst_ni,

    // Job table of each slot
    input wme_pkg::pass_plan_t [wme_pkg::JobSlots-1:0] plan_i,

    // Job starts
    input logic           job_start_valid_i,
    input wme_pkg::slot_t job_start_slot_i,
    input logic           job_start_aggregate_i,

    // Block records
    input logic                record_valid_i,
    input wme_pkg::slot_t      record_slot_i,
    input wme_pkg::search_id_t record_search_i,
    input wme_pkg::ref_index_t record_index_i,
    input wme_pkg::pass_id_t   record_pass_i,
    input logic                record_pass_last_i,
    input logic                record_last_i,

    // Area records and completion entries
    input logic           area_valid_i,
    input wme_pkg::slot_t area_slot_i,
    input logic           area_last_i,
    input logic           completion_valid_i,

    // Slave
    input logic       aw_ready_i,
    input logic       w_ready_i,
    input logic       b_valid_i,
    input logic [1:0] b_resp_i
);

  import wme_pkg::*;

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned Outstanding = 16;
  localparam logic [StrobeWidth-1:0] SumStrobe = 16'h0FF0;

  // Kinds in address bits 39:38
  localparam logic [1:0] KindSum = 2'd0;
  localparam logic [1:0] KindBlock = 2'd1;
  localparam logic [1:0] KindArea = 2'd2;
  localparam logic [1:0] KindCompletion = 2'd3;

  function automatic wme_cfg_t make_cfg();
    wme_cfg_t cfg;
    cfg = WmeDefaultCfg;
    cfg.WriteQueueDepth = QueueDepth;
    return cfg;
  endfunction

  localparam wme_cfg_t Cfg = make_cfg();

  typedef logic [TableEntries-1:0] table_bits_t;

  typedef struct packed {
    logic [1:0]    kind;
    slot_t         slot;
    table_bits_t   search;
  } burst_t;

  function automatic table_bits_t table_bits(pass_plan_t plan, pass_id_t pass);
    return plan.mask[pass][NumJobSearches-1:NumSearches];
  endfunction

  function automatic table_bits_t job_table_bits(pass_plan_t plan);
    table_bits_t bits;
    bits = '0;
    for (int pass = 0; pass < MaxPasses; pass++) bits |= table_bits(plan, pass_id_t'(pass));
    return bits;
  endfunction

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic checking;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign checking = !init_q && rst_ni;

  // Inputs of the design. A table search's sum address lies at line {slot, 30'b0}
  // of the table, so bits 39:38 of every sum write are zero and bits 37:36 its slot.
  job_entry_t [JobSlots-1:0] job_table;
  record_t record;
  area_record_t area;
  completion_write_t completion;

  always_comb begin
    job_table = '0;
    for (int slot = 0; slot < JobSlots; slot++) begin
      job_table[slot].plan = plan_i[slot];
      job_table[slot].job.more_refs = {NumSearches{2'd3}};
      job_table[slot].job.table_addr = {slot_t'(slot), 30'b0};
    end

    record = '0;
    record.slot = record_slot_i;
    record.search = record_search_i;
    record.index = record_index_i;
    record.pass = record_pass_i;
    record.pass_last = record_pass_last_i;
    record.last = record_last_i;
    record.addr = {KindBlock, record_slot_i, record_pass_i, record_pass_last_i, 32'b0};

    area = '0;
    area.slot = area_slot_i;
    area.last = area_last_i;
    area.addr = {KindArea, area_slot_i, 36'b0};

    completion = '0;
    completion.addr = {KindCompletion, 38'b0};
  end

  // DUT
  logic record_ready;
  logic area_ready;
  logic completion_ready;
  logic completion_done_valid;
  logic [1:0] completion_done_resp;
  logic job_done_valid;
  job_done_t job_done;
  block_coord_t [JobSlots-1:0] watermark;
  logic write_beat;
  axi_req_t mem_req;
  axi_rsp_t mem_rsp;
  logic idle;

  always_comb begin
    mem_rsp = '0;
    mem_rsp.aw_ready = aw_ready_i;
    mem_rsp.w_ready = w_ready_i;
    mem_rsp.b_valid = b_valid_i;
    mem_rsp.b.resp = b_resp_i;
  end

  wme_wdma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table),
      .record_valid_i(record_valid_i),
      .record_ready_o(record_ready),
      .record_i(record),
      .area_valid_i(area_valid_i),
      .area_ready_o(area_ready),
      .area_i(area),
      .completion_valid_i(completion_valid_i),
      .completion_ready_o(completion_ready),
      .completion_i(completion),
      .completion_done_valid_o(completion_done_valid),
      .completion_done_resp_o(completion_done_resp),
      .job_start_valid_i(job_start_valid_i),
      .job_start_slot_i(job_start_slot_i),
      .job_start_aggregate_i(job_start_aggregate_i),
      .job_done_valid_o(job_done_valid),
      .job_done_o(job_done),
      .watermark_o(watermark),
      .write_beat_o(write_beat),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .abort_i(1'b0),
      .idle_o(idle)
  );

  // Jobs in the table, and the walk
  logic [JobSlots-1:0] started_q;
  logic [JobSlots-1:0] walked_q;
  logic [JobSlots-1:0] aggregate_q;
  logic [JobSlots-1:0] area_last_q;
  pass_plan_t [JobSlots-1:0] plan_q;
  logic walk_active_q;
  slot_t walk_slot_q;
  pass_id_t walk_pass_q;

  logic record_push;
  logic area_push;
  logic done_now;

  assign record_push = record_valid_i && record_ready;
  assign area_push = area_valid_i && area_ready;
  assign done_now = job_done_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
      walked_q <= '0;
      aggregate_q <= '0;
      area_last_q <= '0;
      walk_active_q <= 1'b0;
      walk_slot_q <= '0;
      walk_pass_q <= '0;
    end else begin
      if (done_now) started_q[job_done.slot] <= 1'b0;
      if (job_start_valid_i) begin
        started_q[job_start_slot_i] <= 1'b1;
        walked_q[job_start_slot_i] <= 1'b0;
        aggregate_q[job_start_slot_i] <= job_start_aggregate_i;
        area_last_q[job_start_slot_i] <= 1'b0;
      end
      if (area_push && area_last_i) area_last_q[area_slot_i] <= 1'b1;
      if (record_push) begin
        walk_slot_q <= record_slot_i;
        if (record_last_i) begin
          walk_active_q <= 1'b0;
          walked_q[record_slot_i] <= 1'b1;
        end else begin
          walk_active_q <= 1'b1;
          walk_pass_q <= record_pass_i + pass_id_t'(record_pass_last_i);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    plan_q <= plan_i;
  end

  // Reset, and no abort in this job
  reset_first :
  assume property (@(posedge clk_i) rst_ni == !init_q);

  // A plan gives every table search one pass at most, and every pass up to the last
  // at least one search. It stays fixed while the job is in the table.
  for (genvar slot = 0; slot < JobSlots; slot++) begin : gen_slot
    for (genvar pass = 0; pass < MaxPasses; pass++) begin : gen_pass
      plan_legal :
      assume property (@(posedge clk_i) (pass > plan_i[slot].last_pass) ==
          (plan_i[slot].mask[pass] == '0));
      for (genvar later = pass + 1; later < MaxPasses; later++) begin : gen_later
        plan_disjoint :
        assume property (@(posedge clk_i)
            (plan_i[slot].mask[pass] & plan_i[slot].mask[later]) == '0);
      end
    end

    table_fixed :
    assume property (@(posedge clk_i) !started_q[slot] ||
        plan_i[slot] == plan_q[slot]);
  end

  // Jobs start in a free slot, block records follow the walk: the passes of one job
  // in order, each ending with pass_last, and the last of them ending the job
  start_free :
  assume property (@(posedge clk_i) !job_start_valid_i || !started_q[job_start_slot_i]);
  record_of_walk :
  assume property (@(posedge clk_i) !record_valid_i || (walk_active_q ?
      (record_slot_i == walk_slot_q && record_pass_i == walk_pass_q) :
      (started_q[record_slot_i] && !walked_q[record_slot_i] && record_pass_i == '0)));
  record_in_plan :
  assume property (@(posedge clk_i) !record_valid_i ||
      (plan_i[record_slot_i].mask[record_pass_i][{record_index_i, record_search_i}] &&
       record_last_i == (record_pass_last_i &&
                         record_pass_i == plan_i[record_slot_i].last_pass)));

  // Area records only for an aggregating job before its last one, and the
  // handshakes of every source held until taken
  area_of_job :
  assume property (@(posedge clk_i) !area_valid_i ||
      (started_q[area_slot_i] && aggregate_q[area_slot_i] && !area_last_q[area_slot_i]));

  logic record_wait_q;
  logic area_wait_q;
  logic completion_wait_q;
  record_t record_q;
  area_record_t area_q;

  always_ff @(posedge clk_i) begin
    record_wait_q <= checking && record_valid_i && !record_ready;
    area_wait_q <= checking && area_valid_i && !area_ready;
    completion_wait_q <= checking && completion_valid_i && !completion_ready;
    record_q <= record;
    area_q <= area;
  end

  record_held :
  assume property (@(posedge clk_i) !record_wait_q || (record_valid_i && record == record_q));
  area_held :
  assume property (@(posedge clk_i) !area_wait_q || (area_valid_i && area == area_q));
  completion_held :
  assume property (@(posedge clk_i) !completion_wait_q || completion_valid_i);

  // Table searches of the current pass whose sum write has not left yet
  table_bits_t sums_owed_q;
  slot_t sums_slot_q;

  // Bursts from address to response, in address order
  burst_t burst_q[Outstanding];
  logic [3:0] aw_ptr_q;
  logic [3:0] w_ptr_q;
  logic [3:0] b_ptr_q;
  logic [4:0] w_owed_q;
  logic [4:0] b_owed_q;
  logic b_wait_q;
  logic [1:0] b_resp_q;

  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;
  burst_t aw_burst;
  burst_t w_burst;
  burst_t b_burst;
  pass_id_t aw_pass;
  logic aw_pass_last;

  assign aw_handshake = mem_req.aw_valid && aw_ready_i;
  assign w_handshake = mem_req.w_valid && w_ready_i;
  assign b_handshake = b_valid_i && mem_req.b_ready;
  assign aw_burst = '{
          kind: mem_req.aw.addr[39:38],
          slot: mem_req.aw.addr[37:36],
          search: sums_owed_q & (table_bits_t'(1) << mem_req.aw.addr[8:5])
      };
  assign aw_pass = mem_req.aw.addr[35:33];
  assign aw_pass_last = mem_req.aw.addr[32];
  assign w_burst = burst_q[w_ptr_q];
  assign b_burst = burst_q[b_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      b_ptr_q <= '0;
      w_owed_q <= '0;
      b_owed_q <= '0;
    end else begin
      if (aw_handshake) aw_ptr_q <= aw_ptr_q + 1'b1;
      if (w_handshake && mem_req.w.last) w_ptr_q <= w_ptr_q + 1'b1;
      if (b_handshake) b_ptr_q <= b_ptr_q + 1'b1;
      w_owed_q <= w_owed_q + 5'(aw_handshake) - 5'(w_handshake && mem_req.w.last);
      b_owed_q <= b_owed_q + 5'(w_handshake && mem_req.w.last) - 5'(b_handshake);
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_handshake) burst_q[aw_ptr_q] <= aw_burst;
    b_wait_q <= checking && b_valid_i && !mem_req.b_ready;
    b_resp_q <= b_resp_i;
  end

  // The slave answers only bursts whose data it has, and holds an answer until taken
  b_for_burst :
  assume property (@(posedge clk_i) !b_valid_i || b_owed_q != '0);
  b_held :
  assume property (@(posedge clk_i) !b_wait_q || (b_valid_i && b_resp_i == b_resp_q));

  // The last block record of a pass leaves its table searches owed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_owed_q <= '0;
      sums_slot_q <= '0;
    end else if (aw_handshake) begin
      if (aw_burst.kind == KindBlock && aw_pass_last) begin
        sums_owed_q <= table_bits(plan_i[aw_burst.slot], aw_pass);
        sums_slot_q <= aw_burst.slot;
      end else if (aw_burst.kind == KindSum) begin
        sums_owed_q <= sums_owed_q & ~aw_burst.search;
      end
    end
  end

  // Table searches of each job whose sum write has its response
  table_bits_t [JobSlots-1:0] sums_answered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_answered_q <= '0;
    end else begin
      if (b_handshake && b_burst.kind == KindSum) begin
        sums_answered_q[b_burst.slot] <= sums_answered_q[b_burst.slot] | b_burst.search;
      end
      if (job_start_valid_i) sums_answered_q[job_start_slot_i] <= '0;
    end
  end

  // Shape of a sum write
  sum_one_beat :
  assert property (@(posedge clk_i) !checking || !(mem_req.aw_valid && aw_burst.kind == KindSum) ||
      (mem_req.aw.len == 8'd0 && mem_req.aw.size == 3'd4 && mem_req.aw.burst == 2'b01 &&
       mem_req.aw.addr[35:9] == '0 && mem_req.aw.addr[4:0] == 5'd16));
  w_after_aw :
  assert property (@(posedge clk_i) !checking || !mem_req.w_valid || w_owed_q != '0);
  sum_beat :
  assert property (@(posedge clk_i) !checking || !(mem_req.w_valid && w_burst.kind == KindSum) ||
      (mem_req.w.strb == SumStrobe && mem_req.w.last));

  // A pass's sum writes leave after its last block record and before any block
  // record of a later pass. Each names the entry of a search of that pass whose
  // write has not left yet, so every search gets exactly one.
  sum_after_pass :
  assert property (@(posedge clk_i) !checking || !(aw_handshake && aw_burst.kind == KindSum) ||
      (aw_burst.search != '0 && aw_burst.slot == sums_slot_q));
  records_after_sums :
  assert property (@(posedge clk_i) !checking ||
      !(aw_handshake && aw_burst.kind == KindBlock) || sums_owed_q == '0);

  // A job is done only after the responses of the sum writes of all its table searches
  done_after_sums :
  assert property (@(posedge clk_i) !checking || !job_done_valid ||
      (started_q[job_done.slot] &&
       sums_answered_q[job_done.slot] == job_table_bits(plan_i[job_done.slot])));

  // Reachability
  sum_pass_then_record :
  cover property (@(posedge clk_i) checking && aw_handshake && aw_burst.kind == KindBlock &&
      aw_pass != '0 && table_bits(plan_i[aw_burst.slot], aw_pass - 1'b1) != '0);
  one_pass_job_done :
  cover property (@(posedge clk_i) checking && job_done_valid &&
      sums_answered_q[job_done.slot] != '0);
  two_pass_job_done :
  cover property (@(posedge clk_i) checking && job_done_valid &&
      plan_i[job_done.slot].last_pass != '0 &&
      table_bits(plan_i[job_done.slot], '0) != '0 &&
      table_bits(plan_i[job_done.slot], plan_i[job_done.slot].last_pass) != '0);
  aggregating_job_done :
  cover property (@(posedge clk_i) checking && job_done_valid && aggregate_q[job_done.slot] &&
      sums_answered_q[job_done.slot] != '0);

  logic unused_outputs;
  assign unused_outputs = ^{completion_done_valid, completion_done_resp, watermark, write_beat,
                            idle, job_done.write_error, job_done.cost_sum, job_done.bi_cost_sum};

endmodule
