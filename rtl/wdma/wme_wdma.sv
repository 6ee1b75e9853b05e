// Write engine of the AXI4 master. Block records from bip and area records from agg
// take turns into one RAM queue, and completion entries are taken straight from
// ctl; each burst passes an address stage and then a data stage, so the next
// address goes out while the current data is sent. The sums of table searches are
// collected per pass and written into the search table once the pass's last block
// record has left the queue. Write responses return in order on the single ID and
// are matched against a FIFO of bursts, which moves the watermarks and reports a job
// done once its last block record, area record and sum write are answered.
module wme_wdma #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg,
    parameter type axi_req_t = wme_pkg::axi_req_t,
    parameter type axi_rsp_t = wme_pkg::axi_rsp_t
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertions samples the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Table addresses and further references of the jobs
    /* verilator lint_off UNUSEDSIGNAL */  // only the plan and the table fields are used
    input wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Block records from bip
    input  logic             record_valid_i,
    output logic             record_ready_o,
    input  wme_pkg::record_t record_i,

    // Area records from agg
    input  logic                  area_valid_i,
    output logic                  area_ready_o,
    input  wme_pkg::area_record_t area_i,

    // Completion entries from ctl
    input  logic                       completion_valid_i,
    output logic                       completion_ready_o,
    input  wme_pkg::completion_write_t completion_i,
    output logic                       completion_done_valid_o,
    output logic [1:0]                 completion_done_resp_o,

    // Job bookkeeping
    input  logic                                          job_start_valid_i,
    input  wme_pkg::slot_t                                job_start_slot_i,
    input  logic                                          job_start_aggregate_i,
    output logic                                          job_done_valid_o,
    output wme_pkg::job_done_t                            job_done_o,
    output wme_pkg::block_coord_t [wme_pkg::JobSlots-1:0] watermark_o,
    output logic                                          write_beat_o,

    // AXI4 write channels; only aw, aw_valid, w, w_valid and b_ready are driven
    output axi_req_t mem_req_o,
    input  axi_rsp_t mem_rsp_i,

    input  logic abort_i,
    output logic idle_o
);

  import wme_pkg::*;

  localparam int unsigned QueueDepth = Cfg.WriteQueueDepth;
  localparam int unsigned QueuePtrWidth = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  // Bursts from commit to write response; enough to cover the response latency of
  // the memory at the record rate of the search pipeline
  localparam int unsigned MaxWrites = 16;
  localparam int unsigned WriteCountWidth = $clog2(MaxWrites + 1);
  localparam int unsigned SumWidth = 32;
  localparam logic [1:0] RecordLastBeat = 2'd3;
  localparam logic [1:0] CompletionLastBeat = 2'd1;
  localparam logic [1:0] SumLastBeat = 2'd0;
  localparam logic [StrobeWidth-1:0] SumStrobe = 16'h0FF0;
  localparam int unsigned TableSearches = NumJobSearches - NumSearches;
  localparam int unsigned TableBiSearches = TableSearches / 2;
  localparam logic [2:0] BurstSize = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef logic [QueuePtrWidth-1:0] queue_ptr_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;
  typedef logic [WriteCountWidth-1:0] write_count_t;
  typedef logic [SumWidth-1:0] sum_t;
  // Table search t is search k = t + 4, so index t / 4 + 1 of descriptor search t % 4.
  // Only list 1 has a bi sum, and that of table search t is number t / 2. Table
  // searches are selected by one-hot masks, which never index past the 12 sums.
  typedef logic [TableSearches-1:0] table_mask_t;
  typedef logic [3:0] table_search_t;

  // A block record with pass_end set is the last of a pass that has table sums. Its
  // last bit is then clear, and the final sum write of the job carries it instead.
  typedef struct packed {
    logic         area;
    slot_t        slot;
    logic         row_end;
    block_coord_t rows_done;
    logic         pass_end;
    logic         last;
  } record_info_t;

  typedef struct packed {
    addr_t                 addr;
    logic [RecordBits-1:0] data;
    record_info_t          info;
  } queue_entry_t;

  typedef struct packed {
    logic         completion;
    logic         sum;
    logic         dropped;
    record_info_t record;
  } write_info_t;

  function automatic sum_t saturating_add(sum_t sum, cost_t cost);
    logic [SumWidth:0] wide;
    wide = {1'b0, sum} + (SumWidth + 1)'(cost);
    return wide[SumWidth] ? '1 : wide[SumWidth-1:0];
  endfunction

  // Source arbitration
  logic area_turn_q;
  logic area_turn_next;
  logic record_open_q;
  logic record_push;
  logic area_push;
  logic [JobSlots-1:0][MaxPasses-1:0] table_pass_q;
  logic record_pass_end;
  logic table_hold;
  logic table_hold_next;

  // Record queue
  queue_ptr_t queue_write_ptr_q;
  queue_ptr_t queue_read_ptr_q;
  queue_count_t queue_count_q;
  logic queue_room;
  logic queue_push;
  logic queue_read;
  logic queue_read_pending_q;
  queue_entry_t queue_write_entry;
  queue_entry_t queue_read_entry;

  // Address stage
  logic aw_stage_valid_q;
  logic aw_sent_q;
  addr_t aw_addr_q;
  logic [RecordBits-1:0] aw_data_q;
  write_info_t aw_info_q;
  write_info_t aw_sent_info;
  logic stage_open;
  logic stage_move;
  logic completion_take;
  logic sum_take;
  logic write_room;
  logic [WriteCountWidth+1:0] writes_committed;
  logic aw_handshake;

  // Data stage
  logic w_stage_valid_q;
  logic [1:0] w_beat_q;
  logic [1:0] w_last_beat_q;
  logic w_completion_q;
  logic w_sum_q;
  logic w_dropped_q;
  logic [StrobeWidth-1:0] w_strb_q;
  logic [RecordBits-1:0] w_data_q;
  logic w_handshake;
  logic w_last;
  logic w_stage_open;
  logic write_beat_q;

  // Responses
  logic b_ready_q;
  logic b_handshake;
  logic b_error;
  logic response_push_ready;
  logic response_valid;
  write_info_t response_info;
  write_count_t response_count;
  write_count_t w_owed_q;
  write_count_t b_owed_q;
  logic record_response;
  logic block_response;
  logic walk_end_response;
  logic last_area_response;
  logic job_finished;

  // Job state
  block_coord_t [JobSlots-1:0] watermark_q;
  logic [JobSlots-1:0] write_error_q;
  logic [JobSlots-1:0] aggregate_q;
  logic [JobSlots-1:0] block_last_q;
  logic [JobSlots-1:0] area_last_q;
  sum_t [JobSlots-1:0][NumSearches-1:0] cost_sum_q;
  sum_t [JobSlots-1:0][1:0] bi_sum_q;
  logic job_done_valid_q;
  job_done_t job_done_q;
  logic completion_done_valid_q;
  logic [1:0] completion_done_resp_q;

  // Sum stage
  logic sum_valid_q;
  slot_t sum_slot_q;
  logic [JobSlots-1:0][NumSearches-1:0] sum_base_q;
  logic [JobSlots-1:0][1:0] sum_base_bi_q;
  sum_t base_cost_old;
  sum_t base_bi_old;
  pass_id_t sum_pass_q;
  logic sum_pass_end_q;
  logic sum_last_q;
  cost_t sum_cost_q;
  logic sum_bi_valid_q;
  cost_t sum_bi_cost_q;
  table_mask_t sum_table_q;
  sum_t pass_cost_old;
  sum_t pass_bi_old;

  // Table sums of the pass being walked
  sum_t [TableSearches-1:0] pass_cost_q;
  sum_t [TableBiSearches-1:0] pass_bi_q;
  logic pass_closed_q;
  slot_t pass_slot_q;
  pass_id_t pass_number_q;
  logic pass_job_last_q;
  logic pass_move;

  // Table sums of the finished pass, held until written
  logic table_valid_q;
  slot_t table_slot_q;
  logic table_job_last_q;
  table_mask_t table_left_q;
  sum_t [TableSearches-1:0] table_cost_q;
  sum_t [TableBiSearches-1:0] table_bi_q;
  line_addr_t table_addr_q;
  logic [NumSearches-1:0][1:0] table_more_refs_q;
  logic sums_due_q;

  // Sum write pipeline: pick a search, find its entry, form the address
  logic pick_valid_q;
  table_mask_t pick_search_q;
  logic pick_end_q;
  logic pick_open;
  logic pick_move;
  table_mask_t pick_next;
  search_id_t pick_descriptor_search;
  ref_index_t pick_index;
  logic entry_valid_q;
  table_mask_t entry_search_q;
  table_entry_t entry_number_q;
  sum_t entry_cost;
  sum_t entry_bi;
  logic entry_end_q;
  logic entry_open;
  logic entry_move;
  logic sum_write_valid_q;
  addr_t sum_write_addr_q;
  logic [2*SumWidth-1:0] sum_write_data_q;
  logic sum_write_end_q;
  logic sum_write_open;

  // Source arbitration. One record enters the queue a cycle, so the two readies take
  // turns, and both come from registers because bip's and agg's readies follow them.
  // The turn passes to area records when one waits and the block source has just
  // pushed or has nothing, and comes back after one area record. Under load the
  // sources alternate, so neither holds the other off: agg's queue is short and ime
  // stalls when it fills, and a stalled bip stalls the whole search pipeline.
  // Block records also wait while table sums are held (see below); record_open_q
  // folds that wait and the turn into one register to keep the ready path short.
  assign record_ready_o = queue_room && !abort_i && record_open_q;
  assign area_ready_o = queue_room && !abort_i && area_turn_q;
  assign record_push = record_valid_i && record_ready_o;
  assign area_push = area_valid_i && area_ready_o;
  assign area_turn_next = area_turn_q ? area_valid_i && !area_push :
      area_valid_i && (record_push || !record_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      area_turn_q <= 1'b0;
      record_open_q <= 1'b1;
    end else if (abort_i) begin
      area_turn_q <= 1'b0;
      record_open_q <= 1'b1;
    end else begin
      area_turn_q <= area_turn_next;
      record_open_q <= !area_turn_next && !table_hold_next;
    end
  end

  // Passes with table sums, from the plan of each slot
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < JobSlots; slot++) begin
      for (int pass = 0; pass < MaxPasses; pass++) begin
        table_pass_q[slot][pass] <=
            |job_table_i[slot].plan.mask[pass][NumJobSearches-1:NumSearches];
      end
    end
  end

  assign record_pass_end = record_i.pass_last && table_pass_q[record_i.slot][record_i.pass];

  // Record queue. Nothing is accepted during an abort and the queued records are
  // dropped, because they have no write address on the bus yet.
  assign queue_room = (queue_count_q != queue_count_t'(QueueDepth));
  assign queue_push = record_push || area_push;
  assign queue_write_entry = area_turn_q ? '{
          addr: area_i.addr,
          data: area_i.data,
          info: '{
              area: 1'b1,
              slot: area_i.slot,
              row_end: 1'b0,
              rows_done: '0,
              pass_end: 1'b0,
              last: area_i.last
          }
      } : '{
          addr: record_i.addr,
          data: record_i.data,
          info: '{
              area: 1'b0,
              slot: record_i.slot,
              row_end: record_i.row_end,
              rows_done: record_i.rows_done,
              pass_end: record_pass_end,
              last: record_i.last && !record_pass_end
          }
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_ptr_q <= '0;
      queue_read_ptr_q <= '0;
      queue_count_q <= '0;
      queue_read_pending_q <= 1'b0;
    end else begin
      queue_read_pending_q <= queue_read;
      if (abort_i) begin
        queue_write_ptr_q <= '0;
        queue_read_ptr_q <= '0;
        queue_count_q <= '0;
      end else begin
        if (queue_push) begin
          queue_write_ptr_q <= (queue_write_ptr_q == queue_ptr_t'(QueueDepth - 1)) ?
              '0 : queue_write_ptr_q + 1'b1;
        end
        if (queue_read) begin
          queue_read_ptr_q <= (queue_read_ptr_q == queue_ptr_t'(QueueDepth - 1)) ?
              '0 : queue_read_ptr_q + 1'b1;
        end
        if (queue_push && !queue_read) queue_count_q <= queue_count_q + 1'b1;
        else if (queue_read && !queue_push) queue_count_q <= queue_count_q - 1'b1;
      end
    end
  end

  // The default queue is eight entries of 565 bits. In 128 x 64 register files it
  // took nine macros with eight of their 128 words in use, while thirteen 32 x 46
  // register files hold it in under half the area. Flops cost more than either at
  // this size, and a queue small enough for flops would stall bip sooner whenever
  // the write channel stalls.
  wme_ram_1r1w #(
      .Depth(QueueDepth),
      .Width($bits(queue_entry_t)),
      .ShallowMacro(1'b1)
  ) u_queue (
      .clk_i(clk_i),
      .read_enable_i(queue_read),
      .read_addr_i(queue_read_ptr_q),
      .read_data_o(queue_read_entry),
      .write_enable_i(queue_push),
      .write_addr_i(queue_write_ptr_q),
      .write_data_i(queue_write_entry)
  );

  // Commit of the next burst. A completion goes ahead of sum writes and queued
  // records. Once the last block record of a pass with table sums has left the
  // queue, the queue waits until every sum write of that pass has left, so sum
  // writes follow their pass and go out pass by pass. A burst is
  // committed only while fewer than MaxWrites are between commit and response, so
  // the response FIFO always has room at the address handshake. The next burst is
  // committed only once the address stage is empty, not in the cycle it empties,
  // because that cycle depends on WREADY and we keep WREADY off completion_ready_o
  // and the queue read. The data stage still sees no gap between bursts.
  assign writes_committed = (WriteCountWidth + 2)'(response_count) +
      (WriteCountWidth + 2)'(aw_stage_valid_q && !aw_sent_q) +
      (WriteCountWidth + 2)'(queue_read_pending_q);
  assign write_room = writes_committed < (WriteCountWidth + 2)'(MaxWrites);
  assign w_stage_open = !w_stage_valid_q || (w_handshake && w_last);
  assign stage_move = aw_stage_valid_q && aw_sent_q && w_stage_open;
  assign stage_open = !aw_stage_valid_q && !queue_read_pending_q;
  assign completion_take = stage_open && completion_valid_i && write_room && !abort_i;
  assign completion_ready_o = completion_take;
  assign sum_take = stage_open && !completion_valid_i && write_room && !abort_i && sums_due_q &&
      sum_write_valid_q;
  assign queue_read = stage_open && !completion_valid_i && write_room && !abort_i &&
      !sums_due_q && (queue_count_q != '0);

  // Address stage. A completion entry whose address is accepted during an abort
  // was not accepted when the abort began, because no address enters the stage
  // while abort_i is high and abort_i stays high until we are idle. Such an entry
  // is marked dropped so its beats carry no strobe and no done pulse is sent.
  assign aw_handshake = aw_stage_valid_q && !aw_sent_q && mem_rsp_i.aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stage_valid_q <= 1'b0;
      aw_sent_q <= 1'b0;
    end else if (completion_take || sum_take || (queue_read_pending_q && !abort_i)) begin
      aw_stage_valid_q <= 1'b1;
      aw_sent_q <= 1'b0;
    end else if (stage_move) begin
      aw_stage_valid_q <= 1'b0;
      aw_sent_q <= 1'b0;
    end else if (aw_handshake) begin
      aw_sent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (completion_take) begin
      aw_addr_q <= completion_i.addr;
      aw_data_q <= RecordBits'(completion_i.data);
      aw_info_q <= '{completion: 1'b1, sum: 1'b0, dropped: 1'b0, record: '0};
    end else if (sum_take) begin
      aw_addr_q <= sum_write_addr_q;
      aw_data_q <= RecordBits'({sum_write_data_q, 32'd0});
      aw_info_q <= '{
          completion: 1'b0,
          sum: 1'b1,
          dropped: 1'b0,
          record: '{
              area: 1'b0,
              slot: table_slot_q,
              row_end: 1'b0,
              rows_done: '0,
              pass_end: 1'b0,
              last: sum_write_end_q && table_job_last_q
          }
      };
    end else if (queue_read_pending_q) begin
      aw_addr_q <= queue_read_entry.addr;
      aw_data_q <= queue_read_entry.data;
      aw_info_q <= '{
          completion: 1'b0,
          sum: 1'b0,
          dropped: 1'b0,
          record: queue_read_entry.info
      };
    end else if (aw_handshake) begin
      aw_info_q.dropped <= aw_sent_info.dropped;
    end
  end

  always_comb begin
    aw_sent_info = aw_info_q;
    aw_sent_info.dropped = aw_info_q.completion && abort_i;
  end

  // Data stage. A record or sum beat first presented during an abort carries a zero
  // strobe, and a beat already on the bus keeps its strobe until it is accepted.
  // A completion entry keeps its strobes unless it was dropped at its address.
  assign w_handshake = w_stage_valid_q && mem_rsp_i.w_ready;
  assign w_last = (w_beat_q == w_last_beat_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_stage_valid_q <= 1'b0;
      w_beat_q <= '0;
    end else if (stage_move) begin
      w_stage_valid_q <= 1'b1;
      w_beat_q <= '0;
    end else if (w_handshake) begin
      if (w_last) w_stage_valid_q <= 1'b0;
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_move) begin
      w_last_beat_q <= aw_info_q.completion ? CompletionLastBeat :
          aw_info_q.sum ? SumLastBeat : RecordLastBeat;
      w_completion_q <= aw_info_q.completion;
      w_sum_q <= aw_info_q.sum;
      w_dropped_q <= aw_info_q.dropped;
      w_strb_q <= ((abort_i && !aw_info_q.completion) || aw_info_q.dropped) ? '0 :
          aw_info_q.sum ? SumStrobe : '1;
      w_data_q <= aw_data_q;
    end else if (w_handshake && abort_i && !w_completion_q) begin
      w_strb_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_beat_q <= 1'b0;
    end else begin
      write_beat_q <= w_handshake && (w_strb_q != '0);
    end
  end

  // Bus outputs
  always_comb begin
    mem_req_o = '0;
    mem_req_o.aw_valid = aw_stage_valid_q && !aw_sent_q;
    mem_req_o.aw.addr = aw_addr_q;
    mem_req_o.aw.len = aw_info_q.completion ? 8'(CompletionLastBeat) :
        aw_info_q.sum ? 8'(SumLastBeat) : 8'(RecordLastBeat);
    mem_req_o.aw.size = BurstSize;
    mem_req_o.aw.burst = BurstIncr;
    mem_req_o.w_valid = w_stage_valid_q;
    mem_req_o.w.data = w_data_q[w_beat_q*DataWidth+:DataWidth];
    mem_req_o.w.strb = w_strb_q;
    mem_req_o.w.last = w_last;
    mem_req_o.b_ready = b_ready_q;
  end

  // Responses, in the order of the address handshakes
  assign b_handshake = mem_rsp_i.b_valid && b_ready_q;
  assign b_error = mem_rsp_i.b.resp[1];

  wme_fifo #(
      .data_t(write_info_t),
      .Depth (MaxWrites)
  ) u_responses (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(aw_handshake),
      .push_ready_o(response_push_ready),
      .push_data_i(aw_sent_info),
      .pop_valid_o(response_valid),
      .pop_ready_i(b_handshake),
      .pop_data_o(response_info),
      .count_o(response_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
      w_owed_q  <= '0;
      b_owed_q  <= '0;
    end else begin
      b_ready_q <= 1'b1;
      if (aw_handshake && !(w_handshake && w_last)) w_owed_q <= w_owed_q + 1'b1;
      else if (w_handshake && w_last && !aw_handshake) w_owed_q <= w_owed_q - 1'b1;
      if (w_handshake && w_last && !b_handshake) b_owed_q <= b_owed_q + 1'b1;
      else if (b_handshake && !(w_handshake && w_last)) b_owed_q <= b_owed_q - 1'b1;
    end
  end

  // Responses of a job's records and sum writes. Only block records move the
  // watermark. The walk of a job ends with the response of its last block record,
  // or of the last sum write when its last pass has table sums; the job is done when
  // that response and, if it aggregates, the one of its last area record have both
  // arrived, in either order. Sum writes of earlier passes leave before the records
  // of later passes, so their responses are in by then.
  assign record_response = b_handshake && !response_info.completion && !abort_i;
  assign block_response = record_response && !response_info.record.area && !response_info.sum;
  assign walk_end_response = record_response && !response_info.record.area &&
      response_info.record.last;
  assign last_area_response = record_response && response_info.record.area &&
      response_info.record.last;
  assign job_finished = (walk_end_response && (!aggregate_q[response_info.record.slot] ||
      area_last_q[response_info.record.slot])) || (last_area_response &&
      aggregate_q[response_info.record.slot] && block_last_q[response_info.record.slot]);

  // Sum stage. Block record costs are summed as records enter the queue; the last
  // record of a job is long summed by the time its response arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= record_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_push) begin
      sum_slot_q <= record_i.slot;
      sum_base_q <= '0;
      sum_base_bi_q <= '0;
      if (record_i.index == '0) begin
        sum_base_q[record_i.slot][record_i.search] <= 1'b1;
        sum_base_bi_q[record_i.slot][record_i.search[1]] <= record_i.bi_valid;
      end
      sum_pass_q <= record_i.pass;
      sum_pass_end_q <= record_pass_end;
      sum_table_q <= (record_i.index == '0) ? '0 :
          table_mask_t'(1) << table_search_t'({record_i.index - 2'd1, record_i.search});
      sum_last_q <= record_i.last;
      sum_cost_q <= record_i.cost16;
      sum_bi_valid_q <= record_i.bi_valid;
      sum_bi_cost_q <= record_i.bi_cost;
    end
  end

  // Index-0 and table sums are selected by one-hot masks made at the push, which
  // keeps the slot and search decode out of the add
  always_comb begin
    base_cost_old = '0;
    base_bi_old = '0;
    for (int slot = 0; slot < JobSlots; slot++) begin
      for (int search = 0; search < NumSearches; search++) begin
        if (sum_base_q[slot][search]) base_cost_old |= cost_sum_q[slot][search];
      end
      for (int picture = 0; picture < 2; picture++) begin
        if (sum_base_bi_q[slot][picture]) base_bi_old |= bi_sum_q[slot][picture];
      end
    end
  end

  always_comb begin
    pass_cost_old = '0;
    pass_bi_old = '0;
    for (int t = 0; t < TableSearches; t++) begin
      if (sum_table_q[t]) pass_cost_old |= pass_cost_q[t];
      if (sum_table_q[t] && t % 2 == 1) pass_bi_old |= pass_bi_q[t/2];
    end
  end

  // Table sums of the pass. Records arrive in walk order, one pass after the other,
  // so one set serves every job. A pass that ends is closed and moves to the held
  // set once that is free. Block records wait from the end of such a pass until it
  // has moved, so a closed pass never takes records of the next one; this costs
  // two cycles per pass with table sums.
  assign table_hold = (sum_valid_q && sum_pass_end_q) || pass_closed_q;
  assign table_hold_next = (record_push && record_pass_end) || (sum_valid_q && sum_pass_end_q) ||
      (pass_closed_q && !pass_move);
  assign pass_move = pass_closed_q && !table_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_cost_q <= '0;
      pass_bi_q <= '0;
      pass_closed_q <= 1'b0;
    end else if (abort_i) begin
      pass_cost_q <= '0;
      pass_bi_q <= '0;
      pass_closed_q <= 1'b0;
    end else if (pass_move) begin
      pass_cost_q <= '0;
      pass_bi_q <= '0;
      pass_closed_q <= 1'b0;
    end else if (sum_valid_q) begin
      for (int t = 0; t < TableSearches; t++) begin
        if (sum_table_q[t]) pass_cost_q[t] <= saturating_add(pass_cost_old, sum_cost_q);
        if (sum_table_q[t] && t % 2 == 1 && sum_bi_valid_q) begin
          pass_bi_q[t/2] <= saturating_add(pass_bi_old, sum_bi_cost_q);
        end
      end
      if (sum_pass_end_q) pass_closed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q && sum_pass_end_q) begin
      pass_slot_q <= sum_slot_q;
      pass_number_q <= sum_pass_q;
      pass_job_last_q <= sum_last_q;
    end
  end

  // Held table sums. The searches still to write are taken from the plan of the
  // pass, so every table search of the pass gets its write whether or not its
  // records all arrived, and the set is free once the last of them has left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= 1'b0;
      table_left_q <= '0;
      sums_due_q <= 1'b0;
    end else if (abort_i) begin
      table_valid_q <= 1'b0;
      table_left_q <= '0;
      sums_due_q <= 1'b0;
    end else begin
      if (pass_move) begin
        table_valid_q <= 1'b1;
        table_left_q <=
            job_table_i[pass_slot_q].plan.mask[pass_number_q][NumJobSearches-1:NumSearches];
      end else begin
        if (pick_move) table_left_q <= table_left_q & ~pick_next;
        if (sum_take && sum_write_end_q) table_valid_q <= 1'b0;
      end
      if (queue_read_pending_q && queue_read_entry.info.pass_end) sums_due_q <= 1'b1;
      else if (sum_take && sum_write_end_q) sums_due_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_move) begin
      table_slot_q <= pass_slot_q;
      table_job_last_q <= pass_job_last_q;
      table_cost_q <= pass_cost_q;
      table_bi_q <= pass_bi_q;
      table_addr_q <= job_table_i[pass_slot_q].job.table_addr;
      table_more_refs_q <= job_table_i[pass_slot_q].job.more_refs;
    end
  end

  // Sum write pipeline. The entry number and the address each take a register
  // stage of their own, away from the commit of the next burst.
  assign pick_next = table_left_q & ~(table_left_q - 1'b1);

  always_comb begin
    pick_descriptor_search = '0;
    pick_index = '0;
    entry_cost = '0;
    entry_bi = '0;
    for (int t = 0; t < TableSearches; t++) begin
      if (pick_search_q[t]) begin
        pick_descriptor_search = search_id_t'(t % NumSearches);
        pick_index = ref_index_t'(t / NumSearches + 1);
      end
      if (entry_search_q[t]) entry_cost |= table_cost_q[t];
      if (entry_search_q[t] && t % 2 == 1) entry_bi |= table_bi_q[t/2];
    end
  end

  assign sum_write_open = !sum_write_valid_q || sum_take;
  assign entry_move = entry_valid_q && sum_write_open;
  assign entry_open = !entry_valid_q || entry_move;
  assign pick_move = table_valid_q && (table_left_q != '0) && pick_open;
  assign pick_open = !pick_valid_q || entry_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      entry_valid_q <= 1'b0;
      sum_write_valid_q <= 1'b0;
    end else if (abort_i) begin
      pick_valid_q <= 1'b0;
      entry_valid_q <= 1'b0;
      sum_write_valid_q <= 1'b0;
    end else begin
      if (pick_open) pick_valid_q <= pick_move;
      if (entry_open) entry_valid_q <= pick_valid_q;
      if (sum_write_open) sum_write_valid_q <= entry_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_move) begin
      pick_search_q <= pick_next;
      pick_end_q <= (table_left_q & (table_left_q - 1'b1)) == '0;
    end
    if (pick_valid_q && entry_open) begin
      entry_search_q <= pick_search_q;
      entry_number_q <= table_entry(table_more_refs_q, pick_descriptor_search, pick_index);
      entry_end_q <= pick_end_q;
    end
    if (entry_move) begin
      sum_write_addr_q <= addr_t'({table_addr_q, 6'd0}) + addr_t'({entry_number_q, 5'd16});
      sum_write_data_q <= {entry_bi, entry_cost};
      sum_write_end_q <= entry_end_q;
    end
  end

  // Job state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_q <= '0;
      write_error_q <= '0;
      aggregate_q <= '0;
      block_last_q <= '0;
      area_last_q <= '0;
      cost_sum_q <= '0;
      bi_sum_q <= '0;
    end else begin
      if (sum_valid_q) begin
        for (int slot = 0; slot < JobSlots; slot++) begin
          for (int search = 0; search < NumSearches; search++) begin
            if (sum_base_q[slot][search]) begin
              cost_sum_q[slot][search] <= saturating_add(base_cost_old, sum_cost_q);
            end
          end
          for (int picture = 0; picture < 2; picture++) begin
            if (sum_base_bi_q[slot][picture]) begin
              bi_sum_q[slot][picture] <= saturating_add(base_bi_old, sum_bi_cost_q);
            end
          end
        end
      end
      if (record_response && b_error) write_error_q[response_info.record.slot] <= 1'b1;
      if (block_response && response_info.record.row_end) begin
        watermark_q[response_info.record.slot] <= response_info.record.rows_done;
      end
      if (walk_end_response) block_last_q[response_info.record.slot] <= 1'b1;
      if (last_area_response) area_last_q[response_info.record.slot] <= 1'b1;
      if (job_start_valid_i) begin
        watermark_q[job_start_slot_i] <= '0;
        write_error_q[job_start_slot_i] <= 1'b0;
        aggregate_q[job_start_slot_i] <= job_start_aggregate_i;
        block_last_q[job_start_slot_i] <= 1'b0;
        area_last_q[job_start_slot_i] <= 1'b0;
        cost_sum_q[job_start_slot_i] <= '0;
        bi_sum_q[job_start_slot_i] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_done_valid_q <= 1'b0;
      completion_done_valid_q <= 1'b0;
    end else begin
      job_done_valid_q <= job_finished;
      completion_done_valid_q <= b_handshake && response_info.completion &&
          !response_info.dropped;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_handshake) begin
      job_done_q <= '{
          slot: response_info.record.slot,
          write_error: write_error_q[response_info.record.slot] || b_error,
          cost_sum: cost_sum_q[response_info.record.slot],
          bi_cost_sum: bi_sum_q[response_info.record.slot]
      };
      completion_done_resp_q <= b_error ? mem_rsp_i.b.resp : RespOkay;
    end
  end

  assign job_done_valid_o = job_done_valid_q;
  assign job_done_o = job_done_q;
  assign completion_done_valid_o = completion_done_valid_q;
  assign completion_done_resp_o = completion_done_resp_q;
  assign watermark_o = watermark_q;
  assign write_beat_o = write_beat_q;
  assign idle_o = (queue_count_q == '0) && !queue_read_pending_q && !aw_stage_valid_q &&
      !w_stage_valid_q && (w_owed_q == '0) && (b_owed_q == '0) && !pass_closed_q &&
      !table_valid_q;

  // The read half and the response ID belong elsewhere
  logic unused_rsp;
  assign unused_rsp = ^{mem_rsp_i.ar_ready, mem_rsp_i.r_valid, mem_rsp_i.r, mem_rsp_i.b.id,
                        mem_rsp_i.b.resp[0]};

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic aw_waiting;
  logic w_waiting;
  logic record_waiting;
  logic area_waiting;
  logic completion_waiting;

  assign aw_waiting = mem_req_o.aw_valid && !mem_rsp_i.aw_ready;
  assign w_waiting = mem_req_o.w_valid && !mem_rsp_i.w_ready;
  assign record_waiting = record_valid_i && !record_ready_o && !abort_i;
  assign area_waiting = area_valid_i && !area_ready_o && !abort_i;
  assign completion_waiting = completion_valid_i && !completion_ready_o && !abort_i;

  aw_valid_held :
  assert property (aw_waiting |=> mem_req_o.aw_valid && $stable(mem_req_o.aw));
  w_valid_held :
  assert property (w_waiting |=> mem_req_o.w_valid && $stable(mem_req_o.w));
  record_valid_held :
  assert property (record_waiting |=> abort_i || (record_valid_i && $stable(record_i)));
  area_valid_held :
  assert property (area_waiting |=> abort_i || (area_valid_i && $stable(area_i)));
  completion_valid_held :
  assert property (completion_waiting |=>
      abort_i || (completion_valid_i && $stable(completion_i)));
  w_after_aw :
  assert property (mem_req_o.w_valid |-> w_owed_q != '0);
  w_last_within_aw :
  assert property (w_handshake && w_last |-> w_owed_q != '0);
  b_within_w_last :
  assert property (b_handshake |-> b_owed_q != '0);
  responses_counted :
  assert property (32'(response_count) == 32'(w_owed_q) + 32'(b_owed_q));
  response_room :
  assert property (aw_handshake |-> response_push_ready);
  response_known :
  assert property (b_handshake |-> response_valid);
  queue_in_range :
  assert property (queue_count_q <= queue_count_t'(QueueDepth));
  ready_unless_full :
  assert property (!record_ready_o |->
      abort_i || area_turn_q || table_hold || queue_count_q == queue_count_t'(QueueDepth));
  area_ready_unless_full :
  assert property (!area_ready_o |->
      abort_i || !area_turn_q || queue_count_q == queue_count_t'(QueueDepth));
  one_push :
  assert property (!(record_ready_o && area_ready_o));
  area_turn_given :
  assert property (area_waiting && (record_push || !record_valid_i) |=> area_turn_q);
  block_turn_given :
  assert property (area_push |=> !area_turn_q);
  area_of_aggregating_job :
  assert property (area_push && !job_start_valid_i |-> aggregate_q[area_i.slot]);
  completion_strobes :
  assert property (mem_req_o.w_valid && w_completion_q && !w_dropped_q |->
      mem_req_o.w.strb == '1);
  dropped_strobes :
  assert property (mem_req_o.w_valid && w_dropped_q |-> mem_req_o.w.strb == '0);
  dropped_in_abort :
  assert property (mem_req_o.w_valid && w_dropped_q |-> w_completion_q && abort_i);
  abort_held_to_idle :
  assert property ($fell(abort_i) |-> $past(idle_o));
  no_address_in_abort :
  assert property (abort_i && !aw_stage_valid_q |=> !aw_stage_valid_q);
  dropped_not_done :
  assert property (b_handshake && response_info.dropped |=> !completion_done_valid_o);
  strobes_whole :
  assert property (mem_req_o.w_valid && !w_sum_q |->
      mem_req_o.w.strb == '1 || mem_req_o.w.strb == '0);
  sum_strobes :
  assert property (mem_req_o.w_valid && w_sum_q |->
      mem_req_o.w.strb == SumStrobe || mem_req_o.w.strb == '0);
  sum_write_after_pass :
  assert property (sum_take |-> sums_due_q && table_valid_q);
  no_record_while_closed :
  assert property (table_hold |-> !record_push);
  record_turn :
  assert property (!abort_i |-> record_open_q == (!area_turn_q && !table_hold));
  pass_has_sums :
  assert property (pass_move |=> table_left_q != '0);
  one_closed_pass :
  assert property (sum_valid_q && sum_pass_end_q |-> !pass_closed_q);
  no_record_past_due_sums :
  assert property (sums_due_q |-> !queue_read);
  watermark_by_block_only :
  assert property (!job_start_valid_i && !(block_response && response_info.record.row_end) |=>
      $stable(watermark_o));
  area_keeps_watermark :
  assert property (record_response && response_info.record.area && !job_start_valid_i |=>
      $stable(watermark_o));
  done_after_both_last :
  assert property (job_done_valid_o |-> block_last_q[job_done_o.slot] &&
      (!aggregate_q[job_done_o.slot] || area_last_q[job_done_o.slot]));
  done_once :
  assert property (job_finished |->
      !block_last_q[response_info.record.slot] || !area_last_q[response_info.record.slot]);
`endif

endmodule
