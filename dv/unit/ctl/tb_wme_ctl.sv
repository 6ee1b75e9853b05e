// Unit testbench of wme_ctl

module tb_wme_ctl;

  import wme_pkg::*;

  localparam int unsigned MaxRing = 64;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned NumCounters = 7;
  localparam int unsigned NumReasons = 16;

  typedef logic [31:0][31:0] desc_t;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegFaultStatus = 12'h014;
  localparam logic [11:0] RegFaultAddrLow = 12'h018;
  localparam logic [11:0] RegFaultAddrHigh = 12'h01C;
  localparam logic [11:0] RegDescBaseLow = 12'h020;
  localparam logic [11:0] RegDescBaseHigh = 12'h024;
  localparam logic [11:0] RegDescSize = 12'h028;
  localparam logic [11:0] RegDescProd = 12'h02C;
  localparam logic [11:0] RegDescCons = 12'h030;
  localparam logic [11:0] RegCmplBaseLow = 12'h040;
  localparam logic [11:0] RegCmplBaseHigh = 12'h044;
  localparam logic [11:0] RegCmplSize = 12'h048;
  localparam logic [11:0] RegCmplProd = 12'h04C;
  localparam logic [11:0] RegCmplCons = 12'h050;
  localparam logic [11:0] RegTaps0 = 12'h060;
  localparam logic [11:0] RegTaps1 = 12'h064;
  localparam logic [11:0] RegFilterCtrl = 12'h068;
  localparam logic [11:0] RegCounters = 12'h080;
  localparam logic [11:0] RegCostTable = 12'h100;

  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlAbort = 32'h2;
  localparam logic [31:0] CtrlInit = 32'h4;
  localparam logic [31:0] CtrlClear = 32'h8;

  localparam logic [3:0] IrqCompletion = 4'h1;
  localparam logic [3:0] IrqJobError = 4'h2;
  localparam logic [3:0] IrqAbortDone = 4'h4;
  localparam logic [3:0] IrqFault = 4'h8;

  // Clock, reset and DUT ports
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = ~clk;

  lite_req_t reg_req;
  lite_rsp_t reg_rsp;
  logic irq;
  job_entry_t [JobSlots-1:0] job_table;
  logic [JobSlots-1:0] job_aggregate;
  engine_cfg_t engine_cfg;
  logic job_start_valid;
  slot_t job_start_slot;
  logic start_stalled;
  logic desc_req_valid;
  logic desc_req_ready;
  read_req_t desc_req;
  logic desc_beat_valid;
  read_beat_t desc_beat;
  logic read_error_valid;
  slot_t read_error_slot;
  logic job_done_valid;
  job_done_t job_done;
  logic completion_valid;
  logic completion_ready;
  completion_write_t completion;
  logic completion_done_valid;
  logic completion_done_error;
  logic [NumClients-1:0] read_beat;
  logic [NumClients-1:0] event_read_beat;
  logic write_beat;
  logic array_busy;
  logic stripe_active;
  logic abort;
  logic units_idle;
  logic param_req_valid = 1'b0;
  slot_t param_req_slot = '0;
  job_search_t param_req_search = '0;
  search_param_t param;

  wme_ctl u_dut (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .irq_o(irq),
      .job_table_o(job_table),
      .job_aggregate_o(job_aggregate),
      .engine_cfg_o(engine_cfg),
      .job_start_valid_i(job_start_valid),
      .job_start_slot_i(job_start_slot),
      .start_stalled_i(start_stalled),
      .desc_req_valid_o(desc_req_valid),
      .desc_req_ready_i(desc_req_ready),
      .desc_req_o(desc_req),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_i(desc_beat),
      .read_error_valid_i(read_error_valid),
      .read_error_slot_i(read_error_slot),
      .job_done_valid_i(job_done_valid),
      .job_done_i(job_done),
      .completion_valid_o(completion_valid),
      .completion_ready_i(completion_ready),
      .completion_o(completion),
      .completion_done_valid_i(completion_done_valid),
      .completion_done_resp_i(completion_done_error ? wme_pkg::RespSlvErr : wme_pkg::RespOkay),
      .read_beat_i(read_beat),
      .write_beat_i(write_beat),
      .array_busy_i(array_busy),
      .stripe_active_i(stripe_active),
      .param_req_valid_i(param_req_valid),
      .param_req_slot_i(param_req_slot),
      .param_req_search_i(param_req_search),
      .param_o(param),
      .abort_o(abort),
      .units_idle_i(units_idle)
  );

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle, message);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Ring configuration and memory
  logic [39:0] desc_base_addr;
  logic [39:0] cmpl_base_addr;
  int unsigned desc_size;
  int unsigned cmpl_size;
  desc_t desc_mem[MaxRing];

  // Submissions since the last INIT, in ring order
  desc_t log_desc[$];
  int log_index[$];
  int unsigned next_seq = 0;

  // Submissions that the test expects to fail as the oldest job of a stuck full table
  bit full_fail[int];

  // Injected errors by ring index
  bit inject_read_error[MaxRing];
  bit inject_write_error[MaxRing];
  bit desc_error_line[logic [33:0]];
  bit cmpl_error_addr[logic [39:0]];

  // Search tables by word address, and words 0 to 4 of each entry of each submission
  // at 16 * seq + entry
  typedef logic [4:0][31:0] table_row_t;
  logic [31:0] table_words[logic [37:0]];
  table_row_t log_rows[int];
  int unsigned table_count = 0;

  // Accepted read bursts in order, and the cycle of the last beat of each line
  logic [39:0] read_log[$];
  longint unsigned read_log_cycle[$];
  longint unsigned read_log_offered[$];
  longint unsigned offered_since = 0;
  bit offered_before = 0;
  longint unsigned first_error_cycle = 0;
  longint unsigned line_returned[logic [33:0]];

  // Plans the test names by hand, by submission
  pass_plan_t plan_by_hand[int];
  int unsigned plans_checked = 0;
  int unsigned plans_by_hand_checked = 0;

  // ---------------------------------------------------------------------------
  // Descriptor fields and the independent checks
  // ---------------------------------------------------------------------------

  // Kept as a call in the coverage build: inlined at every use, it made that build's
  // C++ five times larger (105 MB) and its compile three times longer.
  function automatic int field(desc_t d, int word, int low, int width); /*verilator no_inline_task*/
    return int'((d[word] >> low) & ((64'd1 << width) - 1));
  endfunction

  function automatic int signed_byte(desc_t d, int word, int search, int width);
    int value;
    value = field(d, word, 8 * search, width);
    if (value >= (1 << (width - 1))) value -= (1 << width);
    return value;
  endfunction

  function automatic bit search_present(desc_t d, int search);
    int refs_a = field(d, 0, 16, 2);
    int refs_b = field(d, 0, 18, 2);
    bit pair = d[0][2];
    if (search < 2) return (search % 2) < refs_a;
    return pair && ((search % 2) < refs_b);
  endfunction

  function automatic int more_refs_of(desc_t d, int s);
    return field(d, 30, 2 * s, 2);
  endfunction

  function automatic int entries_of(desc_t d);
    return more_refs_of(d, 0) + more_refs_of(d, 1) + more_refs_of(d, 2) + more_refs_of(d, 3);
  endfunction

  // Rules 1, 2, 3 and 15, zero when the search table may be read
  function automatic int early_reason(desc_t d);
    int width = field(d, 1, 0, 13);
    int height = field(d, 1, 16, 12);
    int stride = field(d, 3, 16, 16);
    int refs_a = field(d, 0, 16, 2);
    int refs_b = field(d, 0, 18, 2);
    bit pair = d[0][2];
    if (width < 16 || width > 4096 || height < 16 || height > 2304) return 1;
    if (stride < (width + 15) / 16) return 2;
    if (!(refs_a == 1 || refs_a == 2)) return 3;
    if (pair && !(refs_b == 1 || refs_b == 2)) return 3;
    if (!pair && refs_b != 0) return 3;
    if (more_refs_of(d, 1) > 0 && refs_a != 2) return 15;
    if ((more_refs_of(d, 2) > 0 || more_refs_of(d, 3) > 0) && !pair) return 15;
    if (more_refs_of(d, 3) > 0 && refs_b != 2) return 15;
    return 0;
  endfunction

  function automatic bit table_read(desc_t d);
    return entries_of(d) > 0 && early_reason(d) == 0;
  endfunction

  // Table entry of search (s, i), i from 1: entries go by index, then by list
  function automatic int entry_of(desc_t d, int s, int i);
    int e = 0;
    for (int j = 1; j <= 3; j++) begin
      for (int t = 0; t < 4; t++) begin
        if (more_refs_of(d, t) >= j && (j < i || (j == i && t < s))) e++;
      end
    end
    return e;
  endfunction

  function automatic logic [39:0] table_byte_addr(desc_t d);
    return 40'(d[29]) << 6;
  endfunction

  // Memory behind a table; words never written read as a pattern
  function automatic logic [31:0] table_word(logic [39:0] addr);
    if (table_words.exists(addr[39:2])) return table_words[addr[39:2]];
    return 32'h5A00_0000 ^ addr[31:0];
  endfunction

  // Fields of search k = 4 i + s of a submission
  typedef struct {
    bit present;
    logic [31:0] ref_addr;
    logic [31:0] record;
    logic [31:0] spatial;
    logic [31:0] temporal;
    logic [7:0] spatial_prod;
    logic [7:0] temporal_prod;
    logic [5:0] dist_cur;
    logic [5:0] dist_src;
  } search_info_t;

  function automatic search_info_t search_of(int seq, int k);
    desc_t d = log_desc[seq];
    int s = k % 4;
    int i = k / 4;
    search_info_t info;
    table_row_t row;
    info.present = search_present(d, s) && (i == 0 || (table_read(d) && i <= more_refs_of(d, s)));
    if (i == 0) begin
      row[0] = d[13+s];
      row[1] = d[17+s];
      row[2] = d[21+s];
      row[3] = d[25+s];
      row[4] = {2'b0, d[10][8*s+:6], 2'b0, d[9][8*s+:6], d[8][8*s+:8], d[7][8*s+:8]};
    end else if (info.present) begin
      row = log_rows[16*seq+entry_of(d, s, i)];
    end else begin
      row = '0;
    end
    info.ref_addr = row[0];
    info.record = row[1];
    info.spatial = row[2];
    info.temporal = row[3];
    info.spatial_prod = row[4][7:0];
    info.temporal_prod = row[4][15:8];
    info.dist_cur = row[4][21:16];
    info.dist_src = row[4][29:24];
    return info;
  endfunction

  function automatic int sext(int value, int width);
    return value >= (1 << (width - 1)) ? value - (1 << width) : value;
  endfunction

  // Rule 6 for a merged pair with pairing: the windows of each index group
  function automatic bit merged_fails(int seq);
    desc_t d = log_desc[seq];
    search_info_t si[16];
    for (int k = 0; k < 16; k++) si[k] = search_of(seq, k);
    if (entries_of(d) == 0) begin
      // One window per search of picture A, and one per search of picture B that finds
      // no untaken search of picture A on its reference
      int windows = 0;
      bit taken[2] = '{0, 0};
      for (int s = 0; s < 2; s++) if (si[s].present) windows++;
      for (int s = 2; s < 4; s++) begin
        bit shared = 0;
        if (!si[s].present) continue;
        for (int a = 0; a < 2; a++) begin
          if (!shared && si[a].present && !taken[a] && si[a].ref_addr == si[s].ref_addr) begin
            taken[a] = 1;
            shared = 1;
          end
        end
        if (!shared) windows++;
      end
      return windows > 2;
    end
    for (int i = 0; i < 4; i++) begin
      logic [31:0] refs[$];
      for (int s = 0; s < 4; s++) begin
        bit found = 0;
        if (!si[4*i+s].present) continue;
        foreach (refs[r]) if (refs[r] == si[4*i+s].ref_addr) found = 1;
        if (!found) refs.push_back(si[4*i+s].ref_addr);
      end
      if (refs.size() > 2) return 1;
    end
    return 0;
  endfunction

  function automatic int wrap(int value, int size);
    int result = value % size;
    if (result < 0) result += size;
    return result;
  endfunction

  // Submission that sits at ring index `index` just before or after submission `seq`
  function automatic int earlier_at(int seq, int index);
    for (int q = seq - 1; q >= 0; q--) if (log_index[q] == index) return q;
    return -1;
  endfunction

  function automatic int later_at(int seq, int index);
    for (int q = seq + 1; q < log_index.size(); q++) if (log_index[q] == index) return q;
    return -1;
  endfunction

  // Submissions first to last all carry one group tag
  function automatic bit same_run(int first, int last);
    int group = field(log_desc[first], 6, 24, 8);
    for (int q = first; q <= last; q++) if (field(log_desc[q], 6, 24, 8) != group) return 0;
    return 1;
  endfunction

  // Reason code from the validation table
  function automatic int expected_reason(int seq);
    desc_t d = log_desc[seq];
    int index = log_index[seq];
    bit pair = d[0][2];
    bit pairing = d[0][4];
    bit merged = d[0][5];
    int pred = field(d, 0, 8, 8);
    int range_x = field(d, 2, 0, 7);
    int range_y = field(d, 2, 8, 5);
    int refine_x = field(d, 2, 16, 7);
    int refine_y = field(d, 2, 24, 5);
    int gop_log2 = field(d, 0, 20, 3);
    int gop_level = field(d, 0, 24, 4);
    int layer = field(d, 0, 0, 2);
    int src_x = field(d, 6, 0, 9);
    int src_y = field(d, 6, 16, 8);
    bit level_cplus = d[0][3];
    bit aggregate = d[0][7];
    bit spatial = (pred & 8'h7C) != 0;
    bit temporal = pred[7];
    int early;
    search_info_t si[16];

    if (full_fail.exists(seq)) return 12;
    early = early_reason(d);
    if (early != 0) return early;
    if (range_y > 24 || range_x > (merged ? 96 : 48)) return 4;
    if (refine_x > range_x || refine_y > range_y) return 5;
    if (merged && pairing && pair && merged_fails(seq)) return 6;
    if (gop_log2 > 4 || gop_level > gop_log2) return 7;
    if (layer == 0 && spatial) return 8;
    if (spatial && (src_x < 1 || src_x > 256 || src_y < 1 || src_y > 144)) return 9;

    // Every present search, table searches included
    for (int k = 0; k < 16; k++) si[k] = search_of(seq, k);
    for (int k = 0; k < 16; k++) begin
      for (int o = 0; o < 16; o++) begin
        if (si[k].present && si[o].present) begin
          if (spatial && si[k].spatial == si[o].record) return 10;
          if (temporal && si[k].temporal == si[o].record) return 10;
        end
      end
    end
    if (temporal) begin
      for (int k = 0; k < 16; k++) begin
        if (si[k].present) begin
          int dc = sext(int'(si[k].dist_cur), 6);
          int ds = sext(int'(si[k].dist_src), 6);
          if (dc == 0 || dc > 16 || dc < -16 || ds == 0 || ds > 16 || ds < -16) return 11;
        end
      end
    end
    for (int source = 0; source < 2; source++) begin
      for (int k = 0; k < 16; k++) begin
        int offset;
        int producer;
        int producer_seq;
        logic [7:0] raw;
        desc_t p;
        raw = source == 0 ? si[k].spatial_prod : si[k].temporal_prod;
        if (!si[k].present || !(source == 0 ? spatial : temporal)) continue;
        if (raw == 8'h80) continue;
        offset = sext(int'(raw), 8);
        if (!((offset >= -15 && offset <= -1) || (offset >= 1 && offset <= 3))) return 12;
        producer = wrap(index + offset, desc_size);
        if (producer == index) return 12;
        if (offset < 0) begin
          producer_seq = earlier_at(seq, producer);
          if (producer_seq >= 0) begin
            p = log_desc[producer_seq];
            if (same_run(producer_seq, seq) && field(p, 0, 0, 2) >= layer) return 12;
          end
        end else begin
          producer_seq = later_at(seq, producer);
          if (producer_seq < 0) return -1;
          p = log_desc[producer_seq];
          if (!(same_run(seq, producer_seq) && field(p, 0, 0, 2) < layer)) return 12;
        end
      end
    end
    if (aggregate && !level_cplus) return 13;
    if (aggregate && (2 * refine_x + 1) * (2 * refine_y + 1) > 1225) return 14;
    return 0;
  endfunction

  // Offsets of the enabled producers of every present search of a submission
  function automatic void producer_offsets(int seq, output int offsets[$]);
    desc_t d = log_desc[seq];
    bit spatial = (d[0][15:8] & 8'h7C) != 0;
    bit temporal = d[0][15];
    offsets.delete();
    for (int source = 0; source < 2; source++) begin
      for (int k = 0; k < 16; k++) begin
        search_info_t info = search_of(seq, k);
        logic [7:0] raw = source == 0 ? info.spatial_prod : info.temporal_prod;
        if (!info.present || !(source == 0 ? spatial : temporal) || raw == 8'h80) continue;
        offsets.push_back(sext(int'(raw), 8));
      end
    end
  endfunction

  function automatic bit names_later(int seq);
    desc_t d = log_desc[seq];
    int offsets[$];
    for (int source = 0; source < 2; source++) begin
      for (int s = 0; s < 4; s++) begin
        int offset = signed_byte(d, 7 + source, s, 8);
        if (offset >= 1 && offset <= 3) return 1;
      end
    end
    if (!table_read(d)) return 0;
    for (int source = 0; source < 2; source++) begin
      for (int k = 4; k < 16; k++) begin
        search_info_t info = search_of(seq, k);
        int offset = sext(int'(source == 0 ? info.spatial_prod : info.temporal_prod), 8);
        if (info.present && offset >= 1 && offset <= 3) return 1;
      end
    end
    return 0;
  endfunction

  // Plan of a job without further references: one pass, or picture A then picture B
  function automatic pass_plan_t simple_plan(desc_t d);
    pass_plan_t plan = '0;
    logic [3:0] present;
    for (int s = 0; s < 4; s++) present[s] = search_present(d, s);
    if (d[0][2] && !d[0][4]) begin
      plan.last_pass = 1;
      plan.mask[0] = 16'(present & 4'b0011);
      plan.mask[1] = 16'(present & 4'b1100);
    end else begin
      plan.mask[0] = 16'(present);
    end
    return plan;
  endfunction

  // Plan of the reference model for a job with further references
  wme_model_pkg::wme_model plan_model;

  function automatic pass_plan_t model_plan(int seq);
    wme_model_pkg::wme_job_result r;
    bit [31:0] words[32];
    pass_plan_t plan;
    desc_t d = log_desc[seq];
    if (plan_model == null) plan_model = new();
    r = new();
    for (int w = 0; w < 32; w++) words[w] = d[w];
    r.desc.unpack(words);
    r.table_read = 1;
    for (int e = 0; e < entries_of(d); e++) begin
      wme_model_pkg::wme_table_entry entry;
      bit [31:0] row_words[5];
      entry = new();
      for (int w = 0; w < 5; w++) row_words[w] = log_rows[16*seq+e][w];
      entry.unpack(row_words);
      r.entries.push_back(entry);
    end
    plan_model.setup_searches(r);
    plan_model.plan_passes(r);
    plan = '0;
    plan.last_pass = pass_id_t'(r.passes.size() - 1);
    foreach (r.passes[p]) begin
      foreach (r.passes[p].searches[m]) plan.mask[p][r.passes[p].searches[m]] = 1'b1;
    end
    return plan;
  endfunction

  // Decoded job as the job table must carry it
  function automatic job_t decode(desc_t d);
    job_t job;
    job = '0;
    job.layer = d[0][1:0];
    job.pair = d[0][2];
    job.level_cplus = d[0][3];
    job.pairing = d[0][4];
    job.merged = d[0][5];
    job.frac_enable = d[0][6];
    job.pred_enable = d[0][15:8];
    job.refs_a = d[0][17:16];
    job.refs_b = d[0][19:18];
    job.gop_log2 = d[0][22:20];
    job.depth10 = d[0][23];
    job.gop_level = d[0][27:24];
    job.width = d[1][12:0];
    job.height = d[1][27:16];
    job.range_x = d[2][6:0];
    job.range_y = d[2][12:8];
    job.refine_x = d[2][22:16];
    job.refine_y = d[2][28:24];
    job.lambda = d[3][11:0];
    job.stride = d[3][31:16];
    job.mv_scale_x = d[4][11:0];
    job.mv_scale_y = d[4][27:16];
    job.pos_scale_x = d[5][15:0];
    job.pos_scale_y = d[5][31:16];
    job.src_blocks_x = d[6][8:0];
    job.src_blocks_y = d[6][23:16];
    job.group = d[6][31:24];
    for (int s = 0; s < 4; s++) begin
      job.spatial_producer[s] = d[7][8*s+:8];
      job.temporal_producer[s] = d[8][8*s+:8];
      job.dist_cur[s] = d[9][8*s+:6];
      job.dist_src[s] = d[10][8*s+:6];
      job.ref_addr[s] = d[13+s];
      job.record_addr[s] = d[17+s];
      job.spatial_addr[s] = d[21+s];
      job.temporal_addr[s] = d[25+s];
    end
    job.cur_a_addr = d[11];
    job.cur_b_addr = d[12];
    job.table_addr = d[29];
    for (int s = 0; s < 4; s++) job.more_refs[s] = d[30][2*s+:2];
    job.cookie = d[31];
    return job;
  endfunction

  // A plain valid job: one search, zero and centre predictors
  int unsigned cookie_count = 0;

  function automatic desc_t valid_desc(int group, int layer);
    desc_t d = '0;
    d[0]  = 32'h0000_0000 | (layer & 3) | (8'h03 << 8) | (1 << 16) | (2 << 20) | (1 << 24);
    d[1]  = 64 | (32 << 16);
    d[2]  = 16 | (8 << 8) | (4 << 16) | (4 << 24);
    d[3]  = 12'h123 | (4 << 16);
    d[4]  = 12'h100 | (12'h100 << 16);
    d[5]  = 16'h8000 | (16'h8000 << 16);
    d[6]  = 4 | (2 << 16) | ((group & 8'hFF) << 24);
    d[7]  = 32'h8080_8080;
    d[8]  = 32'h8080_8080;
    d[9]  = 32'h0101_0101;
    d[10] = 32'h0202_0202;
    d[11] = 32'h0001_0000;
    d[12] = 32'h0002_0000;
    for (int s = 0; s < 4; s++) begin
      d[13+s] = 32'h0010_0000 + s * 32'h100;
      d[17+s] = 32'h0020_0000 + s * 32'h100;
      d[21+s] = 32'h0030_0000 + s * 32'h100;
      d[25+s] = 32'h0040_0000 + s * 32'h100;
    end
    d[29] = 32'hDEAD_BEEF;
    // Reserved bits of word 30 are set and must be ignored
    d[30] = 32'hFFFF_FF00;
    return d;
  endfunction

  // A job with sources enabled and the given producer offsets for search 0
  function automatic desc_t source_desc(int group, int layer, int spatial_offset,
                                        int temporal_offset);
    desc_t d = valid_desc(group, layer);
    d[0][15:8] = 8'h87;
    d[7][7:0]  = 8'(spatial_offset);
    d[8][7:0]  = 8'(temporal_offset);
    return d;
  endfunction

  // A job that breaks exactly one rule
  function automatic desc_t invalid_desc(int rule);
    desc_t d = valid_desc(1, 1);
    unique case (rule)
      1: d[1][12:0] = 13'd15;
      2: d[3][31:16] = 16'd3;
      3: d[0][19:18] = 2'd1;
      4: d[2][12:8] = 5'd25;
      5: d[2][22:16] = 7'd17;
      6: begin
        d[0][2] = 1'b1;
        d[0][4] = 1'b1;
        d[0][5] = 1'b1;
        d[0][17:16] = 2'd2;
        d[0][19:18] = 2'd2;
        d[2][6:0] = 7'd90;
      end
      7: d[0][22:20] = 3'd5;
      8: begin
        d[0][1:0]  = 2'd0;
        d[0][15:8] = 8'h04;
      end
      9: begin
        d[0][15:8] = 8'h08;
        d[6][8:0]  = 9'd257;
      end
      10: begin
        d[0][15:8] = 8'h80;
        d[25] = d[17];
      end
      11: begin
        d[0][15:8] = 8'h80;
        d[10][5:0] = 6'h2F;
      end
      12: begin
        d[0][15:8] = 8'h80;
        d[8][7:0]  = 8'd4;
      end
      default: ;
    endcase
    return d;
  endfunction

  // An aggregating job with the largest ranges, so only the aggregation rules apply
  function automatic desc_t aggregate_desc(int group, bit level_cplus, int refine_x, int refine_y);
    desc_t d = valid_desc(group, 1);
    d[0][7] = 1'b1;
    d[0][3] = level_cplus;
    d[2][6:0] = 7'd48;
    d[2][12:8] = 5'd24;
    d[2][22:16] = 7'(refine_x);
    d[2][28:24] = 5'(refine_y);
    return d;
  endfunction

  // A random descriptor around the rule boundaries, without later producers
  function automatic desc_t random_desc();
    desc_t d = valid_desc($urandom_range(0, 2), $urandom_range(0, 3));
    int pick = $urandom_range(0, 15);
    if (pick == 0) d[1][12:0] = 13'($urandom_range(0, 1) ? 16 : $urandom_range(4090, 4100));
    if (pick == 1) d[1][27:16] = 12'($urandom_range(2300, 2310));
    if (pick == 2) d[3][31:16] = 16'($urandom_range(2, 5));
    if (pick == 3) d[0][19:16] = 4'($urandom_range(0, 15));
    if (pick == 4) d[2] = $urandom & 32'h1F7F_1F7F;
    if (pick == 5) d[0][22:20] = 3'($urandom_range(0, 7));
    if (pick == 6) d[0][27:24] = 4'($urandom_range(0, 6));
    if (pick == 7) begin
      d[0][5:2] = 4'($urandom_range(0, 15));
      d[0][19:16] = 4'b1010;
      d[13+$urandom_range(0, 3)] = d[13];
    end
    if (pick >= 8) begin
      d[0][15:8] = 8'($urandom);
      d[6][8:0] = 9'($urandom_range(0, 1) ? $urandom_range(0, 3) : $urandom_range(254, 258));
      d[6][23:16] = 8'($urandom_range(0, 1) ? $urandom_range(0, 3) : $urandom_range(142, 146));
      d[9] = $urandom & 32'h3F3F_3F3F;
      d[10] = $urandom & 32'h3F3F_3F3F;
      if ($urandom_range(0, 3) == 0) d[9][5:0] = 6'($urandom_range(14, 18));
      d[7] = {4{8'h80}};
      d[8] = {4{8'h80}};
      d[7][7:0] = 8'($urandom_range(0, 3) == 0 ? 8'h80 : -$urandom_range(0, 17));
      d[8][7:0] = 8'($urandom_range(0, 3) == 0 ? 8'h80 : -$urandom_range(0, 17));
      if ($urandom_range(0, 7) == 0) d[21] = d[17];
    end
    // Either depth is valid with every other field
    d[0][23] = 1'($urandom_range(0, 1));
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------

  initial begin
    reg_req = '0;
    reg_req.b_ready = 1'b1;
    reg_req.r_ready = 1'b1;
  end

  task automatic lite_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    @(negedge clk);
    reg_req.aw_valid = 1'b1;
    reg_req.aw_addr  = addr;
    reg_req.w_valid  = 1'b1;
    reg_req.w_data   = data;
    reg_req.w_strb   = strb;
    do @(posedge clk); while (!(reg_rsp.aw_ready && reg_rsp.w_ready));
    @(negedge clk);
    reg_req.aw_valid = 1'b0;
    reg_req.w_valid  = 1'b0;
    while (!reg_rsp.b_valid) @(negedge clk);
    check(reg_rsp.b_resp == RespOkay, "write response OKAY");
  endtask

  task automatic lite_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    reg_req.ar_valid = 1'b1;
    reg_req.ar_addr  = addr;
    do @(posedge clk); while (!reg_rsp.ar_ready);
    @(negedge clk);
    reg_req.ar_valid = 1'b0;
    while (!reg_rsp.r_valid) @(negedge clk);
    data = reg_rsp.r_data;
    check(reg_rsp.r_resp == RespOkay, "read response OKAY");
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string name);
    logic [31:0] value;
    lite_read(addr, value);
    check(value == expected, $sformatf(
          "%s at 0x%03h reads 0x%08h, expected 0x%08h", name, addr, value, expected));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] value);
    lite_read(addr, value);
  endtask

  // ---------------------------------------------------------------------------
  // Fake rdma: bursts return after a random delay, beats interleave
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [39:0] addr;
    read_tag_t tag;
    int delay;
    int beat;
  } burst_t;

  burst_t bursts[$];
  read_tag_t last_tag;
  bit last_open = 0;
  int unsigned interleaved_beats = 0;
  int unsigned desc_beats_delivered = 0;
  int unsigned desc_bursts_accepted = 0;

  // While held, only bursts of released lines return
  bit rdma_hold = 0;
  bit release_line[logic [33:0]];

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts.delete();
      desc_req_ready <= 1'b0;
      desc_beat_valid <= 1'b0;
      desc_beat <= '0;
    end else begin
      automatic int candidates[$];
      if (desc_req_valid && desc_req_ready) begin
        burst_t burst;
        burst.addr  = desc_req.addr;
        burst.tag   = desc_req.tag;
        burst.delay = $urandom_range(1, 24);
        burst.beat  = 0;
        bursts.push_back(burst);
        desc_bursts_accepted++;
        read_log.push_back(desc_req.addr);
        read_log_cycle.push_back(cycle);
        read_log_offered.push_back(offered_before ? offered_since : cycle);
      end
      // Cycle a request was first offered, since a request offered before a fault still
      // completes its handshake
      if (desc_req_valid && !offered_before) offered_since = cycle;
      offered_before = desc_req_valid && !desc_req_ready;
      desc_req_ready <= $urandom_range(0, 3) != 0;
      for (int i = 0; i < bursts.size(); i++) begin
        if (bursts[i].delay > 0) bursts[i].delay--;
        else if (!rdma_hold || release_line.exists(bursts[i].addr[39:6])) candidates.push_back(i);
      end
      desc_beat_valid <= 1'b0;
      if (candidates.size() > 0) begin
        automatic int pick = candidates[$urandom_range(0, candidates.size()-1)];
        automatic logic [39:0] offset = bursts[pick].addr - desc_base_addr;
        automatic int entry = int'(offset >> 7);
        automatic int half = int'(offset[6]);
        automatic bit in_ring = bursts[pick].addr >= desc_base_addr &&
            offset < 40'(128 * desc_size);
        read_beat_t beat;
        beat = '0;
        beat.tag = bursts[pick].tag;
        beat.beat = 2'(bursts[pick].beat);
        for (int word = 0; word < 4; word++) begin
          beat.data[32*word+:32] = in_ring ?
              desc_mem[entry%MaxRing][16*half+4*bursts[pick].beat+word] :
              table_word(bursts[pick].addr + 40'(16 * bursts[pick].beat + 4 * word));
        end
        beat.error = desc_error_line.exists(bursts[pick].addr[39:6]);
        beat.resp = beat.error ? wme_pkg::RespSlvErr : wme_pkg::RespOkay;
        // Beats are dropped during an abort, as rdma does
        if (!abort) begin
          desc_beat_valid <= 1'b1;
          desc_beat <= beat;
          desc_beats_delivered++;
          if (last_open && last_tag != beat.tag) interleaved_beats++;
          last_tag  = beat.tag;
          last_open = bursts[pick].beat != 3;
          if (bursts[pick].beat == 3) line_returned[bursts[pick].addr[39:6]] = cycle;
          if (beat.error && first_error_cycle == 0) first_error_cycle = cycle;
        end
        if (bursts[pick].beat == 3) bursts.delete(pick);
        else bursts[pick].beat++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fake wdma: accepts completions after a delay and answers them
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [39:0]  addr;
    logic [255:0] data;
  } entry_t;

  entry_t written[$];
  bit wdma_pending = 0;
  // Busy as the write side shows it: it stays busy until the edge of its done pulse,
  // never going idle a cycle ahead of it
  logic wdma_busy;
  int wdma_delay = 0;
  logic [39:0] wdma_addr;
  bit wdma_hold = 0;
  bit wdma_refuse = 0;
  // During an abort, end the pending entry without a done pulse, as wdma does with an
  // entry whose write address was not accepted when the abort began
  bit wdma_drop = 0;
  logic model_drop;
  bit manual_done = 0;
  logic manual_done_valid = 1'b0;
  logic manual_done_error = 1'b0;
  logic model_done_valid;
  logic model_done_error;

  assign completion_done_valid = manual_done ? manual_done_valid : model_done_valid;
  assign completion_done_error = manual_done ? manual_done_error : model_done_error;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      completion_ready <= 1'b0;
      model_done_valid <= 1'b0;
      model_done_error <= 1'b0;
      model_drop <= 1'b0;
      wdma_pending = 0;
      wdma_busy <= 1'b0;
    end else begin
      model_done_valid <= 1'b0;
      model_done_error <= 1'b0;
      model_drop <= 1'b0;
      if (completion_valid && completion_ready) begin
        entry_t entry;
        entry.addr = completion.addr;
        entry.data = completion.data;
        written.push_back(entry);
        wdma_pending = 1;
        wdma_delay = $urandom_range(1, 12);
        wdma_addr = completion.addr;
      end else if (wdma_pending && wdma_drop && abort) begin
        model_drop <= 1'b1;
        wdma_pending = 0;
      end else if (wdma_pending && !manual_done && !wdma_hold) begin
        if (wdma_delay > 0) begin
          wdma_delay--;
        end else begin
          model_done_valid <= 1'b1;
          model_done_error <= cmpl_error_addr.exists(wdma_addr);
          wdma_pending = 0;
        end
      end
      completion_ready <= !wdma_refuse && $urandom_range(0, 2) != 0;
      wdma_busy <= wdma_pending;
    end
  end

  // Answer the pending completion from the test, aligned with other stimulus
  task automatic manual_done_pulse(input bit error);
    manual_done_valid = 1'b1;
    manual_done_error = error;
    wdma_pending = 0;
    @(negedge clk);
    manual_done_valid = 1'b0;
    manual_done_error = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Fake units: start runnable jobs, finish them after a random time
  // ---------------------------------------------------------------------------

  bit running[JobSlots];
  bit issued[JobSlots];
  int countdown[JobSlots];
  int running_index[JobSlots];
  bit read_error_sent[JobSlots];
  int flush_cycles = 0;
  bit units_pause = 0;
  int min_run = 2;
  int max_run = 40;

  // While held, a job whose time is up finishes only when the test asks
  bit finish_hold = 0;
  bit finish_now = 0;

  // Run length by ring index, random when zero
  int run_length[MaxRing];

  // Expected sums and errors by ring index, set when the job finishes
  bit finished_index[MaxRing];
  logic [3:0][31:0] sum_cost[MaxRing];
  logic [1:0][31:0] sum_bi[MaxRing];
  bit done_write_error[MaxRing];
  bit done_read_error[MaxRing];

  assign units_idle = !(running[0] || running[1] || running[2] || running[3]) &&
      bursts.size() == 0 && !wdma_busy && flush_cycles == 0;

  // A job may start once every producer still in the table has started, as in sched
  function automatic bit may_start(int slot);
    job_t job = job_table[slot].job;
    bit spatial = job.pred_enable[6:2] != 0;
    bit temporal = job.pred_enable[7];
    if (!job_table[slot].runnable || job_table[slot].started || job_table[slot].done ||
        issued[slot])
      return 0;
    for (int s = 0; s < 4; s++) begin
      bit present = s < 2 ? (s % 2) < int'(job.refs_a) : job.pair && (s % 2) < int'(job.refs_b);
      for (int source = 0; source < 2; source++) begin
        logic [7:0] offset = source == 0 ? job.spatial_producer[s] : job.temporal_producer[s];
        ring_index_t index = source == 0 ? job_table[slot].spatial_source_index[s] :
            job_table[slot].temporal_source_index[s];
        if (!present || !(source == 0 ? spatial : temporal) || offset == 8'h80) continue;
        for (int other = 0; other < JobSlots; other++) begin
          if (job_table[other].valid && job_table[other].ring_index == index &&
              !job_table[other].started && !job_table[other].done && !issued[other])
            return 0;
        end
      end
    end
    // Table searches as the job table gives them
    for (int k = 4; k < 16; k++) begin
      for (int source = 0; source < 2; source++) begin
        bit needed = source == 0 ? job_table[slot].spatial_needed[k] :
            job_table[slot].temporal_needed[k];
        ring_index_t index = source == 0 ? job_table[slot].spatial_source_index[k] :
            job_table[slot].temporal_source_index[k];
        if (!needed) continue;
        for (int other = 0; other < JobSlots; other++) begin
          if (job_table[other].valid && job_table[other].ring_index == index &&
              !job_table[other].started && !job_table[other].done && !issued[other])
            return 0;
        end
      end
    end
    return 1;
  endfunction

  // Registered flag that no entry may start, whether or not the units are paused
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      start_stalled <= 1'b1;
    end else begin
      automatic bit any = 0;
      for (int slot = 0; slot < JobSlots; slot++) any |= may_start(slot);
      start_stalled <= !any;
    end
  end

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      job_start_valid <= 1'b0;
      job_start_slot <= '0;
      job_done_valid <= 1'b0;
      job_done <= '0;
      read_error_valid <= 1'b0;
      read_error_slot <= '0;
      for (int slot = 0; slot < JobSlots; slot++) begin
        running[slot] = 0;
        issued[slot]  = 0;
      end
      flush_cycles = 0;
    end else begin
      job_start_valid  <= 1'b0;
      job_done_valid   <= 1'b0;
      read_error_valid <= 1'b0;
      if (flush_cycles > 0) flush_cycles--;
      for (int slot = 0; slot < JobSlots; slot++) begin
        if (!job_table[slot].valid) issued[slot] = 0;
      end
      if (abort) begin
        for (int slot = 0; slot < JobSlots; slot++) begin
          if (running[slot] && flush_cycles == 0) flush_cycles = $urandom_range(1, 10);
          running[slot] = 0;
        end
      end else if (!units_pause) begin
        automatic int order[$];
        automatic bit finished = 0;
        automatic bit error_sent = 0;
        // Start one runnable job
        for (int slot = 0; slot < JobSlots; slot++) order.push_back(slot);
        order.shuffle();
        foreach (order[i]) begin
          automatic int slot = order[i];
          if (may_start(slot)) begin
            automatic int index = int'(job_table[slot].ring_index);
            job_start_valid <= 1'b1;
            job_start_slot  <= slot_t'(slot);
            issued[slot] = 1;
            running[slot] = 1;
            countdown[slot] = run_length[index] > 0 ? run_length[index] :
                $urandom_range(min_run, max_run);
            running_index[slot] = index;
            read_error_sent[slot] = 0;
            break;
          end
        end
        // Finish one job whose time is up, in any order
        order.shuffle();
        foreach (order[i]) begin
          automatic int slot = order[i];
          if (!running[slot]) continue;
          if (countdown[slot] > 0) begin
            // One read error a cycle on the single error port; another job waits a cycle
            if (countdown[slot] == 2 && inject_read_error[running_index[slot]] &&
                !read_error_sent[slot] && error_sent)
              continue;
            countdown[slot]--;
            if (countdown[slot] == 1 && inject_read_error[running_index[slot]] &&
                !read_error_sent[slot]) begin
              read_error_valid <= 1'b1;
              read_error_slot  <= slot_t'(slot);
              read_error_sent[slot] = 1;
              error_sent = 1;
            end
          end else if (!finished && !(read_error_valid && read_error_slot == slot_t'(slot)) &&
                       (!finish_hold || finish_now)) begin
            job_done_t done;
            automatic int index = running_index[slot];
            finish_now = 0;
            done.slot = slot_t'(slot);
            done.write_error = inject_write_error[index];
            for (int s = 0; s < 4; s++) done.cost_sum[s] = $urandom;
            for (int p = 0; p < 2; p++) done.bi_cost_sum[p] = $urandom;
            sum_cost[index] = done.cost_sum;
            sum_bi[index] = done.bi_cost_sum;
            done_write_error[index] = done.write_error;
            done_read_error[index] = read_error_sent[slot];
            finished_index[index] = 1;
            job_done_valid <= 1'b1;
            job_done <= done;
            running[slot] = 0;
            finished = 1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job table checks: decoded fields and producer indices
  // ---------------------------------------------------------------------------

  bit was_valid[JobSlots];
  bit expected_aggregate[JobSlots];
  int unsigned aggregate_entries = 0;
  int depth_entries[2] = '{0, 0};

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < JobSlots; slot++) was_valid[slot] = 0;
    end else begin
      for (int slot = 0; slot < JobSlots; slot++) begin
        // The aggregate bit belongs to the slot's entry for as long as it is valid
        if (!job_table[slot].valid && job_aggregate[slot]) begin
          check(0, $sformatf("aggregate bit of free slot %0d is clear", slot));
        end
        if (job_table[slot].valid && was_valid[slot] &&
            job_aggregate[slot] != expected_aggregate[slot]) begin
          check(0, $sformatf("aggregate bit of slot %0d holds while valid", slot));
        end
        if (job_table[slot].valid && !was_valid[slot]) begin
          automatic int index = int'(job_table[slot].ring_index);
          automatic int seq = -1;
          desc_t d;
          int reason;
          for (int q = next_seq; q < log_index.size(); q++) begin
            if (seq < 0 && log_index[q] == index) seq = q;
          end
          check(seq >= 0, $sformatf("table entry %0d was submitted", index));
          if (seq < 0) seq = 0;
          d = log_desc[seq];
          reason = expected_reason(seq);
          check(job_table[slot].job == decode(d), $sformatf("decoded job of entry %0d", index));
          check(job_aggregate[slot] == d[0][7], $sformatf("aggregate bit of entry %0d", index));
          check(job_table[slot].job.depth10 == d[0][23], $sformatf("depth10 of entry %0d", index));
          depth_entries[d[0][23]]++;
          expected_aggregate[slot] = d[0][7];
          if (d[0][7]) aggregate_entries++;
          // Entries that name a later producer may only fail once it is checked
          if (reason > 0 && !names_later(seq)) begin
            check(job_table[slot].done && job_table[slot].failed && !job_table[slot].runnable,
                  $sformatf("invalid entry %0d is done and failed", index));
          end
          for (int s = 0; s < 4; s++) begin
            automatic int spatial_offset = signed_byte(d, 7, s, 8);
            automatic int temporal_offset = signed_byte(d, 8, s, 8);
            if (reason == 0 && search_present(
                    d, s
                ) && d[0][14:10] != 0 && d[7][8*s+:8] != 8'h80) begin
              check(int'(job_table[slot].spatial_source_index[s]) == wrap(
                    index + spatial_offset, desc_size), $sformatf(
                    "spatial producer index of entry %0d", index));
            end
            if (reason == 0 && search_present(d, s) && d[0][15] && d[8][8*s+:8] != 8'h80) begin
              check(int'(job_table[slot].temporal_source_index[s]) == wrap(
                    index + temporal_offset, desc_size), $sformatf(
                    "temporal producer index of entry %0d", index));
            end
          end
          // Searches, sources and plan of a job that may run
          if (reason <= 0) begin
            automatic logic [15:0] present = '0;
            automatic logic [15:0] spatial_needed = '0;
            automatic logic [15:0] temporal_needed = '0;
            pass_plan_t plan;
            for (int k = 0; k < 16; k++) begin
              automatic search_info_t info = search_of(seq, k);
              present[k] = info.present;
              spatial_needed[k] = info.present && d[0][14:10] != 0 && info.spatial_prod != 8'h80;
              temporal_needed[k] = info.present && d[0][15] && info.temporal_prod != 8'h80;
              if (reason == 0 && spatial_needed[k]) begin
                check(int'(job_table[slot].spatial_source_index[k]) == wrap(
                      index + sext(int'(info.spatial_prod), 8), desc_size), $sformatf(
                      "spatial producer index of search %0d of entry %0d", k, index));
              end
              if (reason == 0 && temporal_needed[k]) begin
                check(int'(job_table[slot].temporal_source_index[k]) == wrap(
                      index + sext(int'(info.temporal_prod), 8), desc_size), $sformatf(
                      "temporal producer index of search %0d of entry %0d", k, index));
              end
            end
            check(job_table[slot].present == present, $sformatf(
                  "present searches of entry %0d: 0x%04h, expected 0x%04h", index,
                  job_table[slot].present, present));
            check(job_table[slot].spatial_needed == spatial_needed, $sformatf(
                  "spatial sources needed by entry %0d", index));
            check(job_table[slot].temporal_needed == temporal_needed, $sformatf(
                  "temporal sources needed by entry %0d", index));
            plan = entries_of(d) == 0 ? simple_plan(d) : model_plan(seq);
            check(job_table[slot].plan == plan, $sformatf(
                  "pass plan of entry %0d: %0d passes %p, expected %0d passes %p", index,
                  job_table[slot].plan.last_pass + 1, job_table[slot].plan.mask,
                  plan.last_pass + 1, plan.mask));
            plans_checked++;
            if (plan_by_hand.exists(seq)) begin
              check(job_table[slot].plan == plan_by_hand[seq], $sformatf(
                    "pass plan of entry %0d against the worked example", index));
              plans_by_hand_checked++;
            end
          end
        end
        was_valid[slot] = job_table[slot].valid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion scoreboard
  // ---------------------------------------------------------------------------

  int unsigned expect_prod = 0;
  int unsigned completions_checked = 0;
  int unsigned reason_seen[NumReasons];
  int unsigned status_seen[5];
  logic [4:0] status_written[int];
  bit entry_pending = 0;
  logic [4:0] pending_status;

  function automatic bit producer_failed(int seq);
    int index = log_index[seq];
    int offsets[$];
    bit result = 0;
    producer_offsets(seq, offsets);
    foreach (offsets[n]) begin
      int producer = wrap(index + offsets[n], desc_size);
      if (offsets[n] < 0) begin
        int producer_seq = earlier_at(seq, producer);
        // Source failed of the producer itself is not passed on
        if (producer_seq >= 0 && status_written.exists(
                producer_seq
            ) && status_written[producer_seq][3:1] != 0)
          result = 1;
      end else begin
        // A later producer has finished before this entry is written, so its errors count
        int producer_seq = later_at(seq, producer);
        if (producer_seq >= 0 && (expected_reason(producer_seq) != 0 ||
                                  done_read_error[producer] || done_write_error[producer]))
          result = 1;
      end
    end
    return result;
  endfunction

  // Later producers of a valid entry have finished when its completion is offered
  function automatic bit later_producers_finished(int seq);
    int index = log_index[seq];
    int offsets[$];
    producer_offsets(seq, offsets);
    foreach (offsets[n]) begin
      int producer_seq;
      if (offsets[n] < 1) continue;
      producer_seq = later_at(seq, wrap(index + offsets[n], desc_size));
      if (producer_seq < 0) return 0;
      if (expected_reason(producer_seq) == 0 && !finished_index[log_index[producer_seq]])
        return 0;
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (rst_ni && completion_valid && completion_ready && next_seq >= log_index.size()) begin
      check(0, "completion without a submitted job");
    end else if (rst_ni && completion_valid && completion_ready) begin
      automatic int seq = next_seq;
      automatic int index = log_index[seq];
      automatic desc_t d = log_desc[seq];
      automatic int reason = expected_reason(seq);
      logic [4:0] status;
      automatic logic [7:0][31:0] words = completion.data;
      status = 5'b00001;
      status[1] = reason != 0;
      if (reason == 0) begin
        check(later_producers_finished(seq), $sformatf(
              "later producers of entry %0d finished before its completion", index));
        status[2] = done_read_error[index];
        status[3] = done_write_error[index];
        status[4] = producer_failed(seq);
      end
      check(completion.addr == cmpl_base_addr + 40'(32 * expect_prod), $sformatf(
            "completion address for entry %0d", index));
      check(words[0] == {8'(reason), 3'd0, status, 16'(index)}, $sformatf(
            "completion word 0 of entry %0d: 0x%08h, expected 0x%08h",
            index,
            words[0],
            {
              8'(reason), 3'd0, status, 16'(index)
            }
            ));
      check(words[1] == d[31], $sformatf("cookie of entry %0d", index));
      for (int s = 0; s < 4; s++) begin
        check(words[2+s] == ((reason == 0 && search_present(d, s)) ? sum_cost[index][s] : 32'd0),
              $sformatf("cost sum %0d of entry %0d", s, index));
      end
      check(words[6] == ((reason == 0 && d[0][17:16] == 2) ? sum_bi[index][0] : 32'd0), $sformatf(
            "bi sum A of entry %0d", index));
      check(words[7] == ((reason == 0 && d[0][2] && d[0][19:18] == 2) ? sum_bi[index][1] : 32'd0),
            $sformatf("bi sum B of entry %0d", index));
      if (reason >= 0 && reason < NumReasons) reason_seen[reason]++;
      for (int bit_index = 0; bit_index < 5; bit_index++)
      status_seen[bit_index] += status[bit_index];
      entry_pending  = 1;
      pending_status = status;
      completions_checked++;
    end
    if (rst_ni && model_drop) begin
      check(entry_pending && !completion_done_valid, "dropped entry was pending");
      entry_pending = 0;
    end
    if (rst_ni && completion_done_valid && entry_pending) begin
      entry_pending = 0;
      if (!completion_done_error) begin
        status_written[next_seq] = pending_status;
        next_seq++;
        expect_prod = (expect_prod + 1) % cmpl_size;
      end
    end
  end

  // Entries taken by the write side while an abort runs. The fake write side does
  // not refuse them, so any entry offered during an abort is counted here.
  int unsigned entries_in_abort = 0;

  always @(posedge clk) begin
    if (rst_ni && abort && completion_valid && completion_ready) entries_in_abort++;
  end

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------

  bit events_on = 0;
  longint unsigned event_count[NumCounters];

  assign read_beat = {desc_beat_valid && !abort, event_read_beat[2:0]};

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_read_beat <= '0;
      write_beat <= 1'b0;
      array_busy <= 1'b0;
      stripe_active <= 1'b0;
    end else if (events_on) begin
      event_read_beat <= 4'($urandom);
      write_beat <= 1'($urandom);
      array_busy <= 1'($urandom);
      stripe_active <= 1'($urandom);
    end else begin
      event_read_beat <= '0;
      write_beat <= 1'b0;
      array_busy <= 1'b0;
      stripe_active <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_ni) begin
      for (int client = 0; client < 3; client++)
      event_count[client] += 64'(event_read_beat[client]);
      event_count[3] += 64'(desc_beat_valid && !abort);
      event_count[4] += 64'(write_beat);
      event_count[5] += 64'(array_busy);
      event_count[6] += 64'(stripe_active);
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic configure_rings(input int dsize, input int csize);
    desc_size = dsize;
    cmpl_size = csize;
    lite_write(RegDescBaseLow, desc_base_addr[31:0]);
    lite_write(RegDescBaseHigh, 32'(desc_base_addr[39:32]));
    lite_write(RegDescSize, dsize);
    lite_write(RegCmplBaseLow, cmpl_base_addr[31:0]);
    lite_write(RegCmplBaseHigh, 32'(cmpl_base_addr[39:32]));
    lite_write(RegCmplSize, csize);
  endtask

  // Stop, wait for idle, resize both rings and start again from INIT
  task automatic restart_rings(input int dsize, input int csize);
    lite_write(RegCtrl, 0);
    wait_idle();
    configure_rings(dsize, csize);
    lite_write(RegCtrl, CtrlInit);
    init_scoreboard();
    lite_write(RegCtrl, CtrlEnable);
  endtask

  int unsigned desc_prod_shadow = 0;
  int unsigned cmpl_cons_shadow = 0;

  // Write the next ring entry once it is free; the doorbell is rung while waiting
  task automatic submit(input desc_t d);
    logic [31:0] cons;
    int guard = 0;
    read_reg(RegDescCons, cons);
    while ((desc_prod_shadow + 1) % desc_size == cons && guard < 1000) begin
      lite_write(RegDescProd, desc_prod_shadow);
      wait_cycles(20);
      read_reg(RegCmplProd, cons);
      lite_write(RegCmplCons, cons);
      read_reg(RegDescCons, cons);
      guard++;
    end
    check(guard < 1000, "ring entry becomes free");
    d[31] = 32'hC000_0000 | cookie_count++;
    desc_mem[desc_prod_shadow] = d;
    finished_index[desc_prod_shadow] = 0;
    done_read_error[desc_prod_shadow] = 0;
    done_write_error[desc_prod_shadow] = 0;
    log_desc.push_back(d);
    log_index.push_back(desc_prod_shadow);
    for (int e = 0; e < entries_of(d); e++) begin
      for (int w = 0; w < 5; w++) begin
        log_rows[16*(log_desc.size()-1)+e][w] =
            table_word(table_byte_addr(d) + 40'(32 * e + 4 * w));
      end
    end
    desc_prod_shadow = (desc_prod_shadow + 1) % desc_size;
  endtask

  task automatic ring_doorbell();
    lite_write(RegDescProd, desc_prod_shadow);
  endtask

  // Wait until every submitted job has its completion, keeping the ring drained
  task automatic drain(input bit consume = 1);
    int guard = 0;
    logic [31:0] cons;
    do begin
      wait_cycles(20);
      read_reg(RegDescCons, cons);
      if (consume) begin
        read_reg(RegCmplProd, cons);
        lite_write(RegCmplCons, cons);
        read_reg(RegDescCons, cons);
      end
      guard++;
    end while (cons != desc_prod_shadow && guard < 2000);
    check(cons == desc_prod_shadow, $sformatf("ring drained to %0d", desc_prod_shadow));
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    int guard = 0;
    do begin
      read_reg(RegStatus, status);
      guard++;
    end while (status[0] && guard < 2000);
    check(!status[0], "block goes idle");
  endtask

  task automatic clear_irq();
    lite_write(RegIrqStatus, 32'hF);
  endtask

  // Reset values of every register
  task automatic test_reset_values();
    expect_reg(RegId, 32'h574D_0103, "ID");
    expect_reg(RegCtrl, 0, "CTRL");
    expect_reg(RegStatus, 0, "STATUS");
    expect_reg(RegIrqStatus, 0, "IRQ_STATUS");
    expect_reg(RegIrqEnable, 0, "IRQ_ENABLE");
    expect_reg(RegFaultStatus, 0, "FAULT_STATUS");
    expect_reg(RegFaultAddrLow, 0, "FAULT_ADDR_LO");
    expect_reg(RegFaultAddrHigh, 0, "FAULT_ADDR_HI");
    expect_reg(RegDescBaseLow, 0, "DESC_BASE_LO");
    expect_reg(RegDescBaseHigh, 0, "DESC_BASE_HI");
    expect_reg(RegDescSize, 0, "DESC_SIZE");
    expect_reg(RegDescProd, 0, "DESC_PROD");
    expect_reg(RegDescCons, 0, "DESC_CONS");
    expect_reg(RegCmplBaseLow, 0, "CMPL_BASE_LO");
    expect_reg(RegCmplBaseHigh, 0, "CMPL_BASE_HI");
    expect_reg(RegCmplSize, 0, "CMPL_SIZE");
    expect_reg(RegCmplProd, 0, "CMPL_PROD");
    expect_reg(RegCmplCons, 0, "CMPL_CONS");
    expect_reg(RegTaps0, 32'h14FB_0100, "FILTER_TAPS0");
    expect_reg(RegTaps1, 32'h0001_FB14, "FILTER_TAPS1");
    expect_reg(RegFilterCtrl, 32'h65, "FILTER_CTRL");
    for (int word = 0; word < 2 * NumCounters; word++) begin
      expect_reg(RegCounters + 12'(4 * word), 0, "counter");
    end
    for (int entry = 0; entry < CostTableEntries; entry++) begin
      expect_reg(RegCostTable + 12'(4 * entry), 0, "COST_TABLE");
    end
    check(irq == 1'b0, "irq low after reset");
    check(engine_cfg.taps == {32'h0001_FB14, 32'h14FB_0100}, "engine taps at reset");
    check(engine_cfg.filter_shift == 4'd5 && engine_cfg.filter_length == 4'd6,
          "engine filter at reset");
  endtask

  // Access types, strobes and unmapped offsets
  logic [11:0] unmapped[8] = '{
      12'h034,
      12'h03C,
      12'h058,
      12'h06C,
      12'h0B8,
      12'h0FC,
      12'h200,
      12'hFFC
  };

  task automatic test_access();
    logic [31:0] value;
    lite_write(RegTaps0, 32'hA1B2_C3D4, 4'b0101);
    expect_reg(RegTaps0, 32'h14B2_01D4, "FILTER_TAPS0 with strobes 0101");
    lite_write(RegTaps0, 32'h14FB_0100);
    lite_write(RegTaps1, 32'hA1B2_C3D4, 4'b1010);
    expect_reg(RegTaps1, 32'hA101_C314, "FILTER_TAPS1 with strobes 1010");
    check(engine_cfg.taps[7:4] == 32'hA101_C314, "engine taps 4 to 7");
    lite_write(RegTaps1, 32'h0001_FB14);
    lite_write(RegDescBaseLow, 32'hFFFF_FFFF, 4'b0001);
    expect_reg(RegDescBaseLow, 32'h0000_00C0, "DESC_BASE_LO keeps bits 31:6");
    lite_write(RegDescBaseLow, 32'h1234_5678, 4'b1110);
    expect_reg(RegDescBaseLow, 32'h1234_56C0, "DESC_BASE_LO with strobes 1110");
    lite_write(RegCmplBaseLow, 32'hFFFF_FFFF);
    expect_reg(RegCmplBaseLow, 32'hFFFF_FFE0, "CMPL_BASE_LO keeps bits 31:5");
    lite_write(RegDescBaseHigh, 32'hFFFF_FFFF);
    expect_reg(RegDescBaseHigh, 32'h0000_00FF, "DESC_BASE_HI keeps bits 7:0");
    lite_write(RegDescSize, 32'hFFFF_FFFF);
    expect_reg(RegDescSize, 32'h0000_1FFF, "DESC_SIZE field");
    lite_write(RegDescSize, 32'h0000_1234, 4'b0010);
    expect_reg(RegDescSize, 32'h0000_12FF, "DESC_SIZE with strobe 0010");
    lite_write(RegCostTable + 12'd20, 32'hFFFF_FF5A);
    expect_reg(RegCostTable + 12'd20, 32'h5A, "COST_TABLE[5]");
    lite_write(RegCostTable + 12'd20, 32'h0000_0077, 4'b1110);
    expect_reg(RegCostTable + 12'd20, 32'h5A, "COST_TABLE[5] without byte 0");
    check(engine_cfg.cost_table[5] == 8'h5A, "engine cost table entry 5");
    lite_write(RegIrqEnable, 32'hFFFF_FFFF);
    expect_reg(RegIrqEnable, 32'hF, "IRQ_ENABLE field");
    lite_write(RegIrqEnable, 0);
    lite_write(RegFilterCtrl, 32'h0000_0123);
    expect_reg(RegFilterCtrl, 32'h23, "FILTER_CTRL field");
    check(engine_cfg.filter_shift == 4'd3 && engine_cfg.filter_length == 4'd2, "engine filter");
    lite_write(RegFilterCtrl, 32'h65);
    // Read-only and unmapped offsets
    lite_write(RegId, 32'h0);
    expect_reg(RegId, 32'h574D_0103, "ID is read-only");
    lite_write(RegStatus, 32'hF);
    expect_reg(RegStatus, 0, "STATUS is read-only");
    lite_write(RegDescCons, 32'h5);
    expect_reg(RegDescCons, 0, "DESC_CONS is read-only");
    lite_write(RegCmplProd, 32'h5);
    expect_reg(RegCmplProd, 0, "CMPL_PROD is read-only");
    lite_write(RegFaultStatus, 32'hF);
    expect_reg(RegFaultStatus, 0, "FAULT_STATUS is read-only");
    lite_write(RegCounters, 32'h1234);
    expect_reg(RegCounters, 0, "counter is read-only");
    foreach (unmapped[i]) begin
      logic [11:0] offset;
      offset = unmapped[i];
      lite_write(offset, 32'hFFFF_FFFF);
      expect_reg(offset, 0, "unmapped offset");
    end
    // Restore
    lite_write(RegDescBaseLow, 0);
    lite_write(RegDescBaseHigh, 0);
    lite_write(RegDescSize, 0);
    lite_write(RegCmplBaseLow, 0);
    lite_write(RegCostTable + 12'd20, 0);
    value = 0;
  endtask

  // A read in the cycle of a write to the same register sees the old value
  task automatic test_read_during_write();
    logic [31:0] value;
    lite_write(RegCmplCons, 32'h11);
    @(negedge clk);
    reg_req.aw_valid = 1'b1;
    reg_req.aw_addr  = RegCmplCons;
    reg_req.w_valid  = 1'b1;
    reg_req.w_data   = 32'h22;
    reg_req.w_strb   = 4'hF;
    reg_req.ar_valid = 1'b1;
    reg_req.ar_addr  = RegCmplCons;
    @(posedge clk);
    check(reg_rsp.aw_ready && reg_rsp.ar_ready, "read and write accepted together");
    @(negedge clk);
    reg_req.aw_valid = 1'b0;
    reg_req.w_valid  = 1'b0;
    reg_req.ar_valid = 1'b0;
    check(reg_rsp.r_valid && reg_rsp.r_data == 32'h11, "read in the write cycle sees old value");
    check(reg_rsp.b_valid, "write response");
    wait_cycles(2);
    expect_reg(RegCmplCons, 32'h22, "write took effect");
    lite_write(RegCmplCons, 0);
    value = 0;
  endtask

  // A response the master does not take stays valid and stable, and no second
  // access of the same kind is accepted until it is taken
  task automatic test_response_hold();
    logic [31:0] value;
    bit accepted;
    lite_write(RegCmplCons, 32'h5);
    @(negedge clk);
    reg_req.b_ready  = 1'b0;
    reg_req.r_ready  = 1'b0;
    reg_req.aw_valid = 1'b1;
    reg_req.aw_addr  = RegCmplCons;
    reg_req.w_valid  = 1'b1;
    reg_req.w_data   = 32'h6;
    reg_req.w_strb   = 4'hF;
    reg_req.ar_valid = 1'b1;
    reg_req.ar_addr  = RegCmplCons;
    @(posedge clk);
    check(reg_rsp.aw_ready && reg_rsp.w_ready && reg_rsp.ar_ready, "first accesses accepted");
    @(negedge clk);
    reg_req.w_data  = 32'h7;
    reg_req.ar_addr = RegId;
    accepted = 0;
    repeat (10) begin
      @(posedge clk);
      if (reg_rsp.aw_ready || reg_rsp.w_ready || reg_rsp.ar_ready) accepted = 1;
      check(reg_rsp.b_valid && reg_rsp.r_valid && reg_rsp.r_data == 32'h5,
            "responses held with their data");
    end
    check(!accepted, "no second access while the responses wait");
    @(negedge clk);
    reg_req.b_ready = 1'b1;
    reg_req.r_ready = 1'b1;
    do @(posedge clk); while (!(reg_rsp.aw_ready && reg_rsp.ar_ready));
    @(negedge clk);
    reg_req.aw_valid = 1'b0;
    reg_req.w_valid  = 1'b0;
    reg_req.ar_valid = 1'b0;
    check(reg_rsp.r_valid && reg_rsp.r_data == 32'h574D_0103, "second read after the first");
    wait_cycles(2);
    expect_reg(RegCmplCons, 32'h7, "second write after the first");
    lite_write(RegCmplCons, 0);
    value = 0;
  endtask

  // CLEAR_COUNTERS against events in the cycles around it. Bit ClearSpan + d of a
  // counter's pattern is an event at the AXI port in cycle t + d, for a clear taken in
  // cycle t. After the clear a counter holds exactly the events of the cycles after t.
  localparam int ClearSpan = 3;
  localparam int PatternBits = 2 * ClearSpan + 1;
  localparam int MaxEventDelay = 2;

  typedef logic [NumCounters-1:0][PatternBits-1:0] clear_pattern_t;

  logic [NumCounters-1:0] clear_inputs = '0;

  // A read beat reaches us two cycles after its R handshake, and wdma registers its
  // W handshake once
  function automatic int event_delay(int counter);
    return counter < 4 ? 2 : counter == 4 ? 1 : 0;
  endfunction

  function automatic int counter_step(int counter);
    return counter < 5 ? 16 : 1;
  endfunction

  function automatic longint unsigned count_after_clear(clear_pattern_t pattern, int counter);
    longint unsigned count = 0;
    for (int d = 1; d <= ClearSpan; d++) count += 64'(pattern[counter][ClearSpan+d]);
    return count * 64'(counter_step(counter));
  endfunction

  function automatic void clear_patterns(output clear_pattern_t patterns[$]);
    clear_pattern_t pattern;
    patterns.delete();

    // One event on every counter, in each cycle in turn
    for (int d = -ClearSpan; d <= ClearSpan; d++) begin
      pattern = '0;
      for (int c = 0; c < NumCounters; c++) pattern[c][ClearSpan+d] = 1'b1;
      patterns.push_back(pattern);
    end

    // Every cycle, and runs of a different length on each counter
    patterns.push_back('1);
    for (int c = 0; c < NumCounters; c++) pattern[c] = PatternBits'((1 << (c + 1)) - 1);
    patterns.push_back(pattern);
    for (int c = 0; c < NumCounters; c++) begin
      pattern[c] = ~PatternBits'((1 << (PatternBits - 1 - c)) - 1);
    end
    patterns.push_back(pattern);

    // Random
    repeat (8) begin
      for (int c = 0; c < NumCounters; c++) pattern[c] = PatternBits'($urandom);
      patterns.push_back(pattern);
    end
  endfunction

  // Drive one pattern around a CTRL write of CLEAR_COUNTERS and check every counter
  task automatic clear_case(input clear_pattern_t pattern, input string what);
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned expected;
    int port_cycle;
    @(negedge clk);
    force read_beat = clear_inputs[3:0];
    force write_beat = clear_inputs[4];
    force array_busy = clear_inputs[5];
    force stripe_active = clear_inputs[6];

    // Input cycle k carries the port event of cycle k minus the counter's delay
    for (int k = -ClearSpan; k <= ClearSpan + MaxEventDelay; k++) begin
      for (int c = 0; c < NumCounters; c++) begin
        port_cycle = k - event_delay(c);
        clear_inputs[c] = port_cycle >= -ClearSpan && port_cycle <= ClearSpan &&
            pattern[c][ClearSpan+port_cycle];
      end
      reg_req.aw_valid = k == 0;
      reg_req.w_valid  = k == 0;
      if (k == 0) begin
        reg_req.aw_addr = RegCtrl;
        reg_req.w_data  = CtrlClear;
        reg_req.w_strb  = 4'hF;
        #1;
        check(reg_rsp.aw_ready && reg_rsp.w_ready, {what, ": clear taken in its cycle"});
      end
      @(negedge clk);
    end

    clear_inputs = '0;
    release read_beat;
    release write_beat;
    release array_busy;
    release stripe_active;
    write_beat = 1'b0;
    array_busy = 1'b0;
    stripe_active = 1'b0;
    wait_cycles(4);
    for (int c = 0; c < NumCounters; c++) begin
      read_reg(RegCounters + 12'(8 * c), low);
      read_reg(RegCounters + 12'(8 * c + 4), high);
      expected = count_after_clear(pattern, c);
      check({high, low} == expected, $sformatf("%s: counter %0d is %0d, expected %0d (events %b)",
                                               what, c, {high, low}, expected, pattern[c]));
    end
  endtask

  // Counters: byte and cycle counts, low-word capture, carry and clear
  task automatic test_counters();
    logic [31:0] low;
    logic [31:0] high;
    clear_pattern_t patterns[$];
    for (int c = 0; c < NumCounters; c++) event_count[c] = 0;
    lite_write(RegCtrl, CtrlClear);
    // A read beat at our input up to two cycles after the clear stands for a handshake
    // before it, so the events start only after that
    wait_cycles(MaxEventDelay);
    for (int c = 0; c < NumCounters; c++) event_count[c] = 0;
    events_on = 1;
    wait_cycles(300);
    events_on = 0;
    wait_cycles(4);
    for (int c = 0; c < NumCounters; c++) begin
      if (c == 3) continue;
      read_reg(RegCounters + 12'(8 * c), low);
      read_reg(RegCounters + 12'(8 * c + 4), high);
      check({high, low} == event_count[c] * (c < 5 ? 16 : 1), $sformatf(
            "counter %0d is %0d, expected %0d", c, {high, low}, event_count[c] * (c < 5 ? 16 : 1)));
    end
    // High word captured at the low read: low wraps between the two reads
    // Preload the busy counter just below a carry of its low word
    @(negedge clk);
    force u_dut.u_regs.gen_counter[5].u_counter.low_q = 32'hFFFF_FFF0;
    force u_dut.u_regs.gen_counter[5].u_counter.high_q = 32'h0000_0007;
    @(negedge clk);
    release u_dut.u_regs.gen_counter[5].u_counter.low_q;
    release u_dut.u_regs.gen_counter[5].u_counter.high_q;
    read_reg(RegCounters + 12'd40, low);
    @(negedge clk);
    force array_busy = 1'b1;
    wait_cycles(40);
    release array_busy;
    array_busy = 1'b0;
    read_reg(RegCounters + 12'd44, high);
    check(low == 32'hFFFF_FFF0 && high == 32'h7, "high word captured with the low word");
    read_reg(RegCounters + 12'd40, low);
    read_reg(RegCounters + 12'd44, high);
    check(high == 32'h8 && low < 32'h40, $sformatf("carry into the high word: %08h_%08h", high, low
          ));
    // The same carry on a byte counter, which steps by 16: exactly 40 beats
    @(negedge clk);
    force u_dut.u_regs.gen_counter[4].u_counter.low_q = 32'hFFFF_FF80;
    force u_dut.u_regs.gen_counter[4].u_counter.high_q = 32'h0000_0003;
    @(negedge clk);
    release u_dut.u_regs.gen_counter[4].u_counter.low_q;
    release u_dut.u_regs.gen_counter[4].u_counter.high_q;
    force write_beat = 1'b1;
    wait_cycles(40);
    @(negedge clk);
    release write_beat;
    write_beat = 1'b0;
    wait_cycles(4);
    read_reg(RegCounters + 12'd32, low);
    read_reg(RegCounters + 12'd36, high);
    check({high, low} == 64'h3_FFFF_FF80 + 64'd16 * 40, $sformatf(
          "byte counter carry: %08h_%08h", high, low));
    // Clear against events around it, on every counter
    clear_patterns(patterns);
    foreach (patterns[n]) clear_case(patterns[n], $sformatf("clear pattern %0d", n));
  endtask

  // Every validation reason in order, each followed by a valid job
  task automatic test_reasons();
    clear_irq();
    for (int rule = 1; rule <= 12; rule++) begin
      desc_t d = invalid_desc(rule);
      submit(d);
      check(expected_reason(log_index.size() - 1) == rule, $sformatf(
            "stimulus for rule %0d breaks it first", rule));
      submit(valid_desc(1, 1));
      ring_doorbell();
      drain();
    end
    // Distances at the limit of rule 11 are legal
    begin
      desc_t d = valid_desc(2, 1);
      d[0][15:8] = 8'h81;
      d[9] = 32'h3010_3010;
      d[10] = 32'h1030_1030;
      submit(d);
      check(expected_reason(log_index.size() - 1) == 0, "distances of magnitude 16 are legal");
      ring_doorbell();
      drain();
    end
    expect_reg(RegIrqStatus, 32'(IrqCompletion | IrqJobError), "IRQ after invalid jobs");
    clear_irq();
  endtask

  // Producers named by positive, negative and no offsets
  int waiting_index;

  task automatic test_producers();
    // Layer 1 entry uses a later layer 0 entry (positive), layer 2 uses an earlier one
    submit(valid_desc(7, 0));
    submit(source_desc(7, 2, -1, 8'h80));
    submit(source_desc(7, 2, 1, -2));
    submit(source_desc(7, 1, 8'h80, 8'h80));
    // Same group, producer layer not lower: negative fails
    submit(source_desc(7, 1, -1, 8'h80));
    // A different group is free of the layer rule
    submit(source_desc(8, 0, 8'h80, 8'h80));
    submit(source_desc(9, 1, -1, 8'h80));
    ring_doorbell();
    drain();
    // Two entries that name each other: the one with the lower layer fails
    submit(source_desc(10, 1, 8'h80, 1));
    submit(source_desc(10, 2, 8'h80, -1));
    submit(valid_desc(10, 0));
    submit(source_desc(11, 2, 8'h80, 1));
    submit(source_desc(11, 2, 8'h80, -1));
    submit(valid_desc(11, 0));
    ring_doorbell();
    drain();
    // Positive producer fetched late: doorbell in two steps
    waiting_index = desc_prod_shadow;
    submit(source_desc(12, 2, 3, 8'h80));
    submit(valid_desc(12, 1));
    ring_doorbell();
    wait_cycles(200);
    begin
      bit waiting = 0;
      for (int slot = 0; slot < JobSlots; slot++) begin
        if (job_table[slot].valid && int'(job_table[slot].ring_index) == waiting_index &&
            !job_table[slot].runnable && !job_table[slot].done)
          waiting = 1;
      end
      check(waiting, "job waits for a later producer, not runnable");
    end
    submit(valid_desc(12, 1));
    submit(valid_desc(12, 0));
    ring_doorbell();
    drain();
    // A later producer across the end of the ring
    while (desc_prod_shadow != desc_size - 2) submit(valid_desc(14, 0));
    submit(source_desc(14, 2, 3, 8'h80));
    submit(source_desc(14, 2, 8'h80, 2));
    submit(valid_desc(14, 1));
    submit(valid_desc(14, 1));
    ring_doorbell();
    drain();
    // An invalid producer marks the job source failed
    inject_write_error[desc_prod_shadow] = 1;
    submit(valid_desc(13, 0));
    submit(source_desc(13, 1, 8'h80, -1));
    submit(source_desc(13, 2, -2, 8'h80));
    ring_doorbell();
    drain();
    clear_irq();
  endtask

  // Completion order with jobs that finish out of order, and a full completion ring
  task automatic test_order_and_full();
    logic [31:0] status;
    logic [31:0] cons;
    min_run = 1;
    max_run = 200;
    for (int i = 0; i < 12; i++) submit(valid_desc(20 + i, 0));
    ring_doorbell();
    drain();
    min_run = 2;
    max_run = 40;
    // The completion ring holds cmpl_size - 1 unread entries
    read_reg(RegCmplCons, cons);
    for (int i = 0; i < cmpl_size + 2; i++) submit(valid_desc(40, 0));
    ring_doorbell();
    wait_cycles(600);
    read_reg(RegStatus, status);
    check(status[3] && status[0], "COMPLETION_FULL while the ring is full");
    expect_reg(RegCmplProd, (cons + cmpl_size - 1) % cmpl_size,
               "CMPL_PROD stops one short of CMPL_CONS");
    lite_write(RegCmplCons, (cons + 2) % cmpl_size);
    wait_cycles(200);
    expect_reg(RegCmplProd, (cons + 1) % cmpl_size, "two more entries after CMPL_CONS moved");
    drain();
    read_reg(RegStatus, status);
    check(!status[3], "COMPLETION_FULL clears");
    clear_irq();
  endtask

  // Interrupt enable, level output, W1C and set-wins
  task automatic test_interrupts();
    logic [31:0] value;
    clear_irq();
    lite_write(RegIrqEnable, 32'(IrqCompletion));
    wait_cycles(2);
    check(!irq, "irq low with nothing pending");
    submit(valid_desc(50, 0));
    ring_doorbell();
    drain();
    wait_cycles(2);
    check(irq, "irq high with COMPLETION enabled");
    lite_write(RegIrqEnable, 32'(IrqJobError));
    wait_cycles(2);
    check(!irq, "irq low when the pending bit is disabled");
    lite_write(RegIrqEnable, 32'(IrqCompletion));
    lite_write(RegIrqStatus, 32'(IrqJobError));
    expect_reg(RegIrqStatus, 32'(IrqCompletion), "W1C of another bit keeps COMPLETION");
    lite_write(RegIrqStatus, 32'(IrqCompletion), 4'b1110);
    expect_reg(RegIrqStatus, 32'(IrqCompletion), "W1C needs the byte strobe");
    lite_write(RegIrqStatus, 32'(IrqCompletion));
    expect_reg(RegIrqStatus, 0, "W1C clears COMPLETION");
    wait_cycles(2);
    check(!irq, "irq follows the clear");
    // A clear in the cycle of a completion leaves the bit set
    manual_done = 1;
    submit(valid_desc(51, 0));
    ring_doorbell();
    while (!wdma_pending) @(negedge clk);
    wait_cycles(3);
    @(negedge clk);
    reg_req.aw_valid = 1'b1;
    reg_req.aw_addr = RegIrqStatus;
    reg_req.w_valid = 1'b1;
    reg_req.w_data = 32'hF;
    reg_req.w_strb = 4'hF;
    manual_done_valid = 1'b1;
    manual_done_error = 1'b0;
    wdma_pending = 0;
    @(posedge clk);
    check(reg_rsp.aw_ready && completion_done_valid, "clear and completion in one cycle");
    @(negedge clk);
    manual_done_valid = 1'b0;
    reg_req.aw_valid = 1'b0;
    reg_req.w_valid = 1'b0;
    manual_done = 0;
    expect_reg(RegIrqStatus, 32'(IrqCompletion), "set wins over W1C");
    lite_write(RegIrqStatus, 32'hF);
    lite_write(RegIrqEnable, 0);
    drain();
    read_reg(RegIrqStatus, value);
    clear_irq();
  endtask

  // Descriptor read error: fault, halt, INIT recovers
  task automatic test_desc_fault();
    logic [31:0] value;
    logic [39:0] line_addr;
    int index;
    clear_irq();
    index = desc_prod_shadow;
    line_addr = desc_base_addr + 40'(128 * index) + 40'd64;
    desc_error_line[line_addr[39:6]] = 1;
    submit(valid_desc(60, 0));
    submit(valid_desc(60, 0));
    ring_doorbell();
    wait_cycles(300);
    expect_reg(RegStatus, 32'h2, "HALTED and idle after a descriptor fault");
    expect_reg(RegFaultStatus, 32'h9, "FAULT_STATUS descriptor read, SLVERR");
    expect_reg(RegFaultAddrLow, line_addr[31:0], "FAULT_ADDR_LO");
    expect_reg(RegFaultAddrHigh, 32'(line_addr[39:32]), "FAULT_ADDR_HI");
    expect_reg(RegIrqStatus, 32'(IrqFault), "FAULT interrupt");
    expect_reg(RegDescCons, index, "DESC_CONS unchanged");
    desc_error_line.delete();
    lite_write(RegCtrl, 0);
    lite_write(RegCtrl, CtrlInit);
    init_scoreboard();
    expect_reg(RegStatus, 0, "INIT clears HALTED");
    expect_reg(RegFaultStatus, 0, "INIT clears FAULT_STATUS");
    expect_reg(RegFaultAddrLow, 0, "INIT clears FAULT_ADDR_LO");
    lite_write(RegCtrl, CtrlEnable);
    submit(valid_desc(61, 0));
    submit(valid_desc(61, 1));
    ring_doorbell();
    drain();
    clear_irq();
    value = 0;
  endtask

  // Recovery from a halt by ABORT, ABORT_DONE and INIT, then ENABLE
  task automatic recover_from_halt(input string what);
    logic [31:0] value;
    int guard;
    lite_write(RegCtrl, CtrlAbort);
    guard = 0;
    do begin
      read_reg(RegIrqStatus, value);
      guard++;
    end while (!value[2] && guard < 200);
    check(value == 32'(IrqFault | IrqAbortDone), {"ABORT_DONE after the ", what});
    lite_write(RegCtrl, CtrlInit);
    init_scoreboard();
    expect_reg(RegStatus, 0, "INIT clears HALTED");
    lite_write(RegCtrl, CtrlEnable);
  endtask

  task automatic init_scoreboard();
    reset_scoreboard();
    lite_write(RegCmplCons, 0);
    lite_write(RegDescProd, 0);
  endtask

  function automatic void reset_scoreboard();
    next_seq = 0;
    expect_prod = 0;
    desc_prod_shadow = 0;
    log_desc.delete();
    log_index.delete();
    status_written.delete();
    full_fail.delete();
    log_rows.delete();
    plan_by_hand.delete();
    entry_pending = 0;
  endfunction

  // Completion write error: fault, INIT ignored while busy, abort then INIT
  task automatic test_cmpl_fault();
    logic [39:0] entry_addr;
    entry_addr = cmpl_base_addr + 40'(32 * expect_prod);
    cmpl_error_addr[entry_addr] = 1;
    clear_irq();
    submit(valid_desc(70, 0));
    submit(valid_desc(71, 0));
    ring_doorbell();
    wait_cycles(400);
    expect_reg(RegStatus, 32'h3, "HALTED and busy with a stranded job");
    expect_reg(RegFaultStatus, 32'hA, "FAULT_STATUS completion write, SLVERR");
    expect_reg(RegFaultAddrLow, entry_addr[31:0], "FAULT_ADDR_LO of the entry");
    expect_reg(RegFaultAddrHigh, 32'(entry_addr[39:32]), "FAULT_ADDR_HI of the entry");
    expect_reg(RegCmplProd, expect_prod, "CMPL_PROD unchanged");
    expect_reg(RegIrqStatus, 32'(IrqFault), "FAULT interrupt");
    cmpl_error_addr.delete();
    lite_write(RegCtrl, CtrlInit);
    expect_reg(RegStatus, 32'h3, "INIT is ignored while busy");
    lite_write(RegCtrl, CtrlAbort);
    wait_cycles(100);
    expect_reg(RegIrqStatus, 32'(IrqFault | IrqAbortDone), "ABORT_DONE after the abort");
    expect_reg(RegStatus, 32'h2, "halted, idle, abort done");
    lite_write(RegCtrl, CtrlInit);
    init_scoreboard();
    expect_reg(RegStatus, 0, "INIT recovers");
    lite_write(RegCtrl, CtrlEnable);
    submit(valid_desc(72, 0));
    ring_doorbell();
    drain();
    clear_irq();
  endtask

  // Abort with a completion write in flight
  task automatic test_abort();
    logic [31:0] value;
    int index;
    clear_irq();
    wdma_hold = 1;
    index = desc_prod_shadow;
    for (int i = 0; i < 6; i++) submit(valid_desc(80, 0));
    ring_doorbell();
    while (!wdma_pending) @(negedge clk);
    wait_cycles(5);
    lite_write(RegCtrl, CtrlAbort | CtrlEnable);
    read_reg(RegCtrl, value);
    check(value == 32'h2, "CTRL reads ABORT set and ENABLE clear");
    read_reg(RegStatus, value);
    check(value[2] && value[0], "STATUS.ABORTING and BUSY");
    check(abort, "abort output high");
    wait_cycles(50);
    check(abort, "abort waits for the completion in flight");
    wdma_hold = 0;
    while (abort) @(negedge clk);
    wait_cycles(2);
    check(!(job_table[0].valid || job_table[1].valid || job_table[2].valid || job_table[3].valid),
          "table empty after the abort");
    read_reg(RegIrqStatus, value);
    check(value[2] && value[0], "ABORT_DONE and COMPLETION after the abort");
    expect_reg(RegCmplProd, expect_prod, "CMPL_PROD moved for the finished entry");
    expect_reg(RegDescCons, log_index[next_seq], "DESC_CONS names the first dropped job");
    expect_reg(RegStatus, 0, "idle after the abort");
    lite_write(RegCtrl, CtrlEnable);
    drain();
    clear_irq();
  endtask

  // Abort while the write side holds a taken entry whose address is not accepted.
  // The write side ends it without a done pulse, so CMPL_PROD and DESC_CONS stay,
  // COMPLETION stays clear and the job runs again after ENABLE.
  task automatic test_abort_entry_dropped();
    logic [31:0] value;
    logic [31:0] prod;
    int index;
    int guard;
    int unsigned entries;
    clear_irq();
    read_reg(RegCmplProd, prod);
    wdma_hold = 1;
    index = desc_prod_shadow;
    submit(valid_desc(90, 0));
    ring_doorbell();
    guard = 0;
    while (!wdma_pending && guard < 4000) begin
      @(negedge clk);
      guard++;
    end
    check(wdma_pending, "entry taken by the write side");
    entries = completions_checked;
    wait_cycles(5);
    lite_write(RegCtrl, CtrlAbort);
    wait_cycles(30);
    check(abort, "abort waits for the write side");
    wdma_drop = 1;
    guard = 0;
    while (abort && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    check(!abort, "abort ends after the drop");
    wait_cycles(2);
    read_reg(RegIrqStatus, value);
    check(value[2] && !value[0], "ABORT_DONE without COMPLETION");
    expect_reg(RegCmplProd, prod, "CMPL_PROD unchanged by the dropped entry");
    expect_reg(RegDescCons, index, "DESC_CONS names the job of the dropped entry");
    expect_reg(RegStatus, 0, "idle after the abort");
    check(slot_of(index) < 0, "table empty after the abort");
    wdma_drop = 0;
    wdma_hold = 0;
    lite_write(RegCtrl, CtrlEnable);
    drain();
    check(completions_checked == entries + 1, "dropped job written again after ENABLE");
    expect_reg(RegCmplProd, (prod + 1) % cmpl_size, "CMPL_PROD after the job runs again");
    clear_irq();
  endtask

  // CTRL bits all sit in byte 0, so a CTRL write without that strobe changes nothing
  task automatic test_ctrl_strobes();
    logic [31:0] cons;
    logic [31:0] prod;
    logic [31:0] low;
    logic [31:0] value;
    int unsigned requests;
    clear_irq();
    read_reg(RegDescCons, cons);
    if (cons == 0) begin
      submit(valid_desc(95, 0));
      ring_doorbell();
      drain();
      read_reg(RegDescCons, cons);
    end
    read_reg(RegCmplProd, prod);
    read_reg(RegCounters + 12'd24, low);
    check(low != 0, "descriptor byte counter is not zero before the strobe test");
    lite_write(RegCtrl, CtrlAbort | CtrlInit | CtrlClear, 4'b1110);
    wait_cycles(4);
    expect_reg(RegCtrl, 32'(CtrlEnable), "CTRL without byte 0 keeps ENABLE, no ABORT");
    expect_reg(RegStatus, 0, "no abort after a CTRL write without byte 0");
    expect_reg(RegDescCons, cons, "no INIT after a CTRL write without byte 0");
    expect_reg(RegCmplProd, prod, "CMPL_PROD kept by a CTRL write without byte 0");
    expect_reg(RegCounters + 12'd24, low, "no CLEAR_COUNTERS after a CTRL write without byte 0");
    read_reg(RegIrqStatus, value);
    check(value[2] == 1'b0, "no ABORT_DONE after a CTRL write without byte 0");
    lite_write(RegCtrl, 32'h0, 4'b1110);
    expect_reg(RegCtrl, 32'(CtrlEnable), "ENABLE kept by a clear without byte 0");
    lite_write(RegCtrl, 32'h0);
    lite_write(RegCtrl, CtrlEnable, 4'b1110);
    expect_reg(RegCtrl, 0, "ENABLE not set by a write without byte 0");
    requests = desc_bursts_accepted;
    submit(valid_desc(95, 0));
    ring_doorbell();
    wait_cycles(100);
    check(desc_bursts_accepted == requests, "no fetch while ENABLE stays clear");
    expect_reg(RegDescCons, cons, "DESC_CONS waits while ENABLE stays clear");
    lite_write(RegCtrl, CtrlEnable, 4'b0001);
    drain();
    clear_irq();
  endtask

  // Search of the table for the entry of a ring index
  function automatic int slot_of(int index);
    for (int slot = 0; slot < JobSlots; slot++) begin
      if (job_table[slot].valid && int'(job_table[slot].ring_index) == index) return slot;
    end
    return -1;
  endfunction

  function automatic bit waits_for_producer(int index);
    int slot = slot_of(index);
    return slot >= 0 && !job_table[slot].runnable && !job_table[slot].done;
  endfunction

  // A job naming two later producers waits until the second one is checked too
  task automatic test_producer_wait();
    int index;
    int slot;
    clear_irq();
    // Spatial producer one entry on (layer 1), temporal producer two on (layer 0)
    index = desc_prod_shadow;
    submit(source_desc(15, 2, 1, 2));
    submit(valid_desc(15, 1));
    ring_doorbell();
    wait_cycles(200);
    slot = slot_of((index + 1) % desc_size);
    check(slot >= 0 && job_table[slot].runnable, "first later producer is checked");
    check(waits_for_producer(index), "job still waits for its second later producer");
    submit(valid_desc(15, 0));
    ring_doorbell();
    drain();
    // The second producer has the job's own layer: the waiting job fails
    index = desc_prod_shadow;
    submit(source_desc(16, 1, 1, 2));
    submit(valid_desc(16, 0));
    ring_doorbell();
    wait_cycles(200);
    check(waits_for_producer(index), "job waits with one producer checked");
    submit(valid_desc(16, 1));
    ring_doorbell();
    drain();
    check(expected_reason(log_index.size() - 3) == 12, "second producer breaks the layer rule");
    clear_irq();
  endtask

  // No injected errors on the next entries
  function automatic void clear_injection(int count);
    for (int i = 0; i < count; i++) begin
      inject_read_error[(desc_prod_shadow+i)%desc_size]  = 0;
      inject_write_error[(desc_prod_shadow+i)%desc_size] = 0;
    end
  endfunction

  // Groups are unbroken runs: a tag that comes back after another group starts a new group
  task automatic test_group_runs();
    int first;
    desc_t d;
    clear_irq();
    // Groups 1, 2, 1: the layer-2 entry names the second group-1 entry (+2) and fails
    first = log_index.size();
    submit(source_desc(60, 2, 2, 8'h80));
    submit(valid_desc(61, 0));
    submit(valid_desc(60, 0));
    check(expected_reason(first) == 12, "positive offset across another group breaks the rule");
    ring_doorbell();
    drain();
    // Groups 1, 2, 1 again: a layer-0 entry names the first group-1 entry (-2), which is
    // of another group now, so the layer rule does not apply
    first = log_index.size();
    submit(valid_desc(62, 0));
    submit(valid_desc(63, 0));
    d = valid_desc(62, 0);
    d[0][15:8] = 8'h83;
    d[8][7:0]  = 8'hFE;
    submit(d);
    check(expected_reason(first + 2) == 0, "negative offset across another group is legal");
    // The same with an unbroken run: the layer rule applies
    submit(valid_desc(64, 0));
    d = valid_desc(64, 0);
    d[0][15:8] = 8'h83;
    d[8][7:0]  = 8'hFF;
    submit(d);
    check(expected_reason(first + 4) == 12, "negative offset inside one run keeps the layer rule");
    ring_doorbell();
    drain();
    clear_irq();
  endtask

  // Full table with nothing to start: p names p+1 (+1) and p+1 names p+4 (+3), so p+4
  // cannot be fetched while p waits. The oldest job fails once no job is in flight, and
  // a consumer of it reports source failed.
  task automatic test_full_table();
    int first;
    int slot;
    logic [31:0] value;
    clear_irq();
    first = log_index.size();
    clear_injection(6);
    submit(source_desc(70, 2, 1, 8'h80));
    submit(source_desc(70, 1, 3, 8'h80));
    submit(valid_desc(70, 0));
    submit(valid_desc(70, 0));
    submit(valid_desc(70, 0));
    submit(source_desc(70, 3, -5, 8'h80));
    full_fail[first] = 1;
    for (int q = first + 1; q < first + 6; q++) begin
      check(expected_reason(q) == 0, $sformatf("stimulus entry %0d is valid", q - first));
    end
    // The two startable jobs stay in flight: the oldest must not fail meanwhile
    finish_hold = 1;
    ring_doorbell();
    wait_cycles(300);
    slot = slot_of(log_index[first]);
    check(slot >= 0 && !job_table[slot].done && !job_table[slot].started,
          "oldest job waits while other jobs are in flight");
    check(slot_of(log_index[first + 2]) >= 0 && slot_of(log_index[first + 3]) >= 0 &&
          job_table[slot_of(log_index[first + 2])].started &&
          job_table[slot_of(log_index[first + 3])].started, "jobs behind it have started");
    read_reg(RegDescCons, value);
    check(value == log_index[first], "nothing completes while jobs are in flight");
    finish_hold = 0;
    drain();
    check(status_written.exists(first) && status_written[first] == 5'b00011,
          "oldest job completes invalid");
    check(status_written.exists(first + 5) && status_written[first + 5][4],
          "consumer of the failed job reports source failed");
    clear_irq();
  endtask

  // A read error late in a producer named by a positive offset reaches its consumer,
  // which finishes long before it
  task automatic test_late_producer_error();
    int first;
    clear_irq();
    first = log_index.size();
    clear_injection(2);
    submit(source_desc(75, 1, 1, 8'h80));
    run_length[desc_prod_shadow] = 400;
    inject_read_error[desc_prod_shadow] = 1;
    submit(valid_desc(75, 0));
    ring_doorbell();
    drain();
    check(status_written.exists(first) && status_written[first] == 5'b10001,
          "consumer reports source failed from a later producer's read error");
    check(status_written.exists(first + 1) && status_written[first + 1] == 5'b00101,
          "producer reports its read error");
    for (int i = 0; i < MaxRing; i++) begin
      run_length[i] = 0;
      inject_read_error[i] = 0;
    end
    clear_irq();
  endtask

  // Abort after the oldest job is done: in the cycle its completion entry is formed
  // (offered = 0), or while the entry is offered and not taken (offered = 1). The
  // entry has no accepted address, so the job is dropped and runs again after ENABLE.
  task automatic test_abort_before_entry(input bit offered);
    logic [31:0] value;
    logic [31:0] prod;
    int index;
    int slot;
    int guard;
    int unsigned entries;
    int unsigned in_abort;
    clear_irq();
    finish_hold = 1;
    wdma_refuse = offered;
    read_reg(RegCmplProd, prod);
    index = desc_prod_shadow;
    submit(valid_desc(100, 0));
    ring_doorbell();
    guard = 0;
    do begin
      @(negedge clk);
      slot = slot_of(index);
      guard++;
    end while (!(slot >= 0 && job_table[slot].started) && guard < 2000);
    check(guard < 2000, "held job starts");
    wait_cycles(max_run + 8);
    check(!completion_valid, "no entry before the job is done");
    entries = completions_checked;
    in_abort = entries_in_abort;
    @(negedge clk);
    finish_now = 1;
    if (!offered) begin
      // Done leaves the units at the next edge and is taken one edge later. The
      // abort write is accepted at the edge after that, while the entry is formed.
      @(posedge clk);
      @(negedge clk);
      check(job_done_valid, "done pulse of the held job");
      @(negedge clk);
      check(!completion_valid, "entry not offered yet");
      reg_req.aw_valid = 1'b1;
      reg_req.aw_addr  = RegCtrl;
      reg_req.w_valid  = 1'b1;
      reg_req.w_data   = CtrlAbort;
      reg_req.w_strb   = 4'hF;
      #1;
      check(reg_rsp.aw_ready, "abort write accepted at the next edge");
      @(posedge clk);
      @(negedge clk);
      reg_req.aw_valid = 1'b0;
      reg_req.w_valid  = 1'b0;
      while (!reg_rsp.b_valid) @(negedge clk);
    end else begin
      guard = 0;
      while (!completion_valid && guard < 200) begin
        @(negedge clk);
        guard++;
      end
      check(completion_valid, "entry offered to a write side that refuses it");
      wait_cycles(5);
      lite_write(RegCtrl, CtrlAbort);
    end
    guard = 0;
    while (abort && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    check(!abort, "abort ends");
    wait_cycles(2);
    check(completions_checked == entries && entries_in_abort == in_abort,
          "no entry written for the dropped job");
    read_reg(RegIrqStatus, value);
    check(value[2] && !value[0], "ABORT_DONE without COMPLETION");
    expect_reg(RegCmplProd, prod, "CMPL_PROD unchanged by the dropped entry");
    expect_reg(RegDescCons, index, "DESC_CONS names the dropped job");
    expect_reg(RegStatus, 0, "idle after the abort");
    check(slot_of(index) < 0, "table empty after the abort");
    finish_hold = 0;
    finish_now = 0;
    wdma_refuse = 0;
    lite_write(RegCtrl, CtrlEnable);
    drain();
    clear_irq();
  endtask

  // Descriptor fault in the cycle a fetch would start: the doorbell of a new entry
  // and the first faulting beat of the previous entry arrive together
  task automatic test_fault_at_fetch();
    logic [31:0] value;
    logic [39:0] line_addr;
    int index;
    int guard;
    int unsigned requests;
    clear_irq();
    rdma_hold = 1;
    index = desc_prod_shadow;
    line_addr = desc_base_addr + 40'(128 * index);
    desc_error_line[line_addr[39:6]] = 1;
    requests = desc_bursts_accepted;
    submit(valid_desc(110, 0));
    ring_doorbell();
    guard = 0;
    while (desc_bursts_accepted < requests + 2 && guard < 1000) begin
      @(negedge clk);
      guard++;
    end
    check(desc_bursts_accepted == requests + 2, "both halves requested");
    wait_cycles(30);
    submit(valid_desc(110, 0));
    @(negedge clk);
    reg_req.aw_valid = 1'b1;
    reg_req.aw_addr  = RegDescProd;
    reg_req.w_valid  = 1'b1;
    reg_req.w_data   = 32'(desc_prod_shadow);
    reg_req.w_strb   = 4'hF;
    release_line[line_addr[39:6]] = 1;
    #1;
    check(reg_rsp.aw_ready, "doorbell accepted at the next edge");
    @(posedge clk);
    @(negedge clk);
    reg_req.aw_valid = 1'b0;
    reg_req.w_valid  = 1'b0;
    check(desc_beat_valid && desc_beat.error, "faulting beat in the cycle after the doorbell");
    @(posedge clk);
    requests = desc_bursts_accepted;
    wait_cycles(8);
    rdma_hold = 0;
    release_line.delete();
    wait_cycles(200);
    check(desc_bursts_accepted == requests, $sformatf(
          "no descriptor read after the fault, %0d seen", desc_bursts_accepted - requests));
    expect_reg(RegStatus, 32'h2, "HALTED and idle after the fault");
    expect_reg(RegFaultStatus, 32'h9, "FAULT_STATUS descriptor read, SLVERR");
    expect_reg(RegFaultAddrLow, line_addr[31:0], "FAULT_ADDR_LO of the first half");
    expect_reg(RegFaultAddrHigh, 32'(line_addr[39:32]), "FAULT_ADDR_HI of the first half");
    expect_reg(RegIrqStatus, 32'(IrqFault), "FAULT interrupt alone");
    expect_reg(RegDescCons, index, "DESC_CONS unchanged by the fault");
    desc_error_line.delete();
    // Recovery by ABORT, ABORT_DONE and INIT
    recover_from_halt("fault");
    submit(valid_desc(111, 0));
    submit(valid_desc(111, 1));
    ring_doorbell();
    drain();
    clear_irq();
  endtask

  // A descriptor read error after the block halted on a completion fault: the first
  // fault stays recorded and the failed descriptor never enters the table
  task automatic test_desc_error_when_halted();
    logic [31:0] value;
    logic [39:0] entry_addr;
    logic [39:0] first_line;
    logic [39:0] error_line;
    int index;
    int later;
    int guard;
    int unsigned requests;
    bit entered;
    clear_irq();
    rdma_hold = 1;
    index = desc_prod_shadow;
    later = (index + 1) % desc_size;
    first_line = desc_base_addr + 40'(128 * index);
    error_line = desc_base_addr + 40'(128 * later);
    desc_error_line[error_line[39:6]] = 1;
    entry_addr = cmpl_base_addr + 40'(32 * expect_prod);
    cmpl_error_addr[entry_addr] = 1;
    requests = desc_bursts_accepted;
    submit(valid_desc(120, 0));
    submit(valid_desc(120, 0));
    // The next descriptor is requested once the first one has returned
    release_line[first_line[39:6]] = 1;
    release_line[first_line[39:6]+1] = 1;
    ring_doorbell();
    guard = 0;
    while (desc_bursts_accepted < requests + 4 && guard < 1000) begin
      @(negedge clk);
      guard++;
    end
    check(desc_bursts_accepted == requests + 4, "both descriptors requested");
    guard = 0;
    do begin
      read_reg(RegStatus, value);
      guard++;
    end while (!value[1] && guard < 200);
    check(value[1], "HALTED after the completion write error");
    expect_reg(RegFaultStatus, 32'hA, "FAULT_STATUS completion write, SLVERR");
    rdma_hold = 0;
    release_line.delete();
    entered = 0;
    repeat (300) begin
      @(negedge clk);
      if (slot_of(later) >= 0) entered = 1;
    end
    check(bursts.size() == 0, "failed descriptor returned");
    check(!entered, "descriptor with a read error stays out of the table");
    expect_reg(RegFaultStatus, 32'hA, "first fault kept in FAULT_STATUS");
    expect_reg(RegFaultAddrLow, entry_addr[31:0], "first fault kept in FAULT_ADDR_LO");
    expect_reg(RegIrqStatus, 32'(IrqFault), "FAULT interrupt alone");
    expect_reg(RegDescCons, index, "DESC_CONS unchanged");
    expect_reg(RegCmplProd, expect_prod, "CMPL_PROD unchanged");
    cmpl_error_addr.delete();
    desc_error_line.delete();
    recover_from_halt("halt");
    submit(valid_desc(121, 0));
    ring_doorbell();
    drain();
    clear_irq();
  endtask

  // An offset that is a whole multiple of a small descriptor ring names the entry
  // itself and fails the producer rule. Sizes 2 to 7 take every such offset down to
  // -15, on either source.
  task automatic test_producer_wrap();
    for (int size = 2; size <= 7; size++) begin
      restart_rings(size, 3);
      for (int multiple = 1; multiple * size <= 15; multiple++) begin
        submit_expect(source_desc(60, 1, -multiple * size, 8'h80), 12,
                      $sformatf("spatial offset -%0d on a ring of %0d", multiple * size, size));
        submit_expect(source_desc(60, 1, 8'h80, -multiple * size), 12,
                      $sformatf("temporal offset -%0d on a ring of %0d", multiple * size, size));
        ring_doorbell();
        drain();
      end
    end
    clear_irq();
  endtask

  // Random descriptors with random delays and errors
  task automatic test_random(input int count);
    for (int i = 0; i < count; i++) begin
      int index = desc_prod_shadow;
      inject_read_error[index]  = $urandom_range(0, 7) == 0;
      inject_write_error[index] = $urandom_range(0, 7) == 0;
      submit(random_desc());
      if ($urandom_range(0, 2) == 0 || i == count - 1) begin
        ring_doorbell();
        if ($urandom_range(0, 1) == 0) drain();
      end
    end
    drain();
    for (int i = 0; i < MaxRing; i++) begin
      inject_read_error[i]  = 0;
      inject_write_error[i] = 0;
    end
    clear_irq();
  endtask

  // Reset in the middle of traffic, then an access and a doorbell in the first cycle
  task automatic test_reset_mid_traffic();
    logic [31:0] value;
    for (int i = 0; i < 8; i++) submit(valid_desc(90, 0));
    ring_doorbell();
    wait_cycles($urandom_range(30, 120));
    #3;
    rst_ni = 1'b0;
    reg_req.aw_valid = 1'b1;
    reg_req.w_valid = 1'b1;
    reg_req.ar_valid = 1'b1;
    #1;
    check(
        !reg_rsp.aw_ready && !reg_rsp.w_ready && !reg_rsp.ar_ready && !reg_rsp.b_valid &&
          !reg_rsp.r_valid,
        "register port quiet in reset");
    check(!desc_req_valid && !completion_valid && !irq && !abort, "outputs low in reset");
    check(!(job_table[0].valid || job_table[1].valid || job_table[2].valid || job_table[3].valid),
          "table empty in reset");
    reg_req.aw_valid = 1'b0;
    reg_req.w_valid  = 1'b0;
    reg_req.ar_valid = 1'b0;
    wait_cycles(3);
    // Release and drive a read and the doorbell in the first cycle
    @(negedge clk);
    rst_ni = 1'b1;
    reset_scoreboard();
    for (int i = 0; i < 3; i++) begin
      desc_t d = valid_desc(91, 0);
      d[31] = 32'hC000_0000 | cookie_count++;
      desc_mem[i] = d;
      log_desc.push_back(d);
      log_index.push_back(i);
    end
    desc_prod_shadow = 3;
    reg_req.aw_valid = 1'b1;
    reg_req.aw_addr  = RegDescProd;
    reg_req.w_valid  = 1'b1;
    reg_req.w_data   = 32'(desc_prod_shadow);
    reg_req.w_strb   = 4'hF;
    reg_req.ar_valid = 1'b1;
    reg_req.ar_addr  = RegId;
    #1;
    check(reg_rsp.aw_ready && reg_rsp.w_ready && reg_rsp.ar_ready,
          "write and read accepted in the first cycle after reset");
    fork
      begin
        do @(posedge clk); while (!reg_rsp.aw_ready);
        @(negedge clk);
        reg_req.aw_valid = 1'b0;
        reg_req.w_valid  = 1'b0;
      end
      begin
        do @(posedge clk); while (!reg_rsp.ar_ready);
        @(negedge clk);
        reg_req.ar_valid = 1'b0;
        while (!reg_rsp.r_valid) @(negedge clk);
        value = reg_rsp.r_data;
      end
    join
    check(value == 32'h574D_0103, "read in the first cycle after reset");
    expect_reg(RegDescProd, desc_prod_shadow, "doorbell in the first cycle after reset");
    test_counters_zero();
    configure_rings(desc_size, cmpl_size);
    lite_write(RegCtrl, CtrlEnable);
    drain();
  endtask

  // Submit one descriptor and check that the test model gives it the intended reason
  task automatic submit_expect(input desc_t d, input int reason, input string what);
    int given;
    submit(d);
    given = expected_reason(log_index.size() - 1);
    check(given == reason, $sformatf("%s: reason %0d, model gives %0d", what, reason, given));
  endtask

  // Directed validation cases: a base descriptor, edits of its fields and, for a job with
  // a table, edits of its plain rows. Edits apply in order. We make the rows at the first
  // edit that touches them, so an edit of word 30 ahead of that still sizes the table.
  localparam int Desc = -1;

  typedef struct {
    int entry;
    int word;
    int high;
    int low;
    logic [31:0] value;
    bit copy;
    int from_entry;
    int from_word;
  } edit_t;

  typedef enum int {
    CaseExpect,
    CaseExpectTable,
    CaseExpectAgain,
    CaseSubmit,
    CaseDrain
  } case_kind_t;

  typedef struct {
    case_kind_t kind;
    desc_t base;
    edit_t edits[$];
    int reason;
    string what;
  } rule_case_t;

  // Edits: a field of the descriptor or of a table row, or a whole word copied
  function automatic edit_t set_field(int word, int high, int low, logic [31:0] value);
    return '{entry: Desc, word: word, high: high, low: low, value: value, copy: 0,
             from_entry: Desc, from_word: 0};
  endfunction

  function automatic edit_t set_row_field(int entry, int word, int high, int low,
                                          logic [31:0] value);
    edit_t edit = set_field(word, high, low, value);
    edit.entry = entry;
    return edit;
  endfunction

  function automatic edit_t row_picture(int entry, int n);
    return set_row_field(entry, 0, 31, 0, picture(n));
  endfunction

  function automatic edit_t copy_word(int entry, int word, int from_entry, int from_word);
    return '{entry: entry, word: word, high: 31, low: 0, value: 0, copy: 1,
             from_entry: from_entry, from_word: from_word};
  endfunction

  // Cases
  function automatic rule_case_t new_case(case_kind_t kind, desc_t base, int reason,
                                          string what, edit_t edits[$] = {});
    rule_case_t c;
    c.kind = kind;
    c.base = base;
    c.edits = edits;
    c.reason = reason;
    c.what = what;
    return c;
  endfunction

  function automatic rule_case_t expect_job(desc_t base, int reason, string what,
                                            edit_t edits[$] = {});
    return new_case(CaseExpect, base, reason, what, edits);
  endfunction

  function automatic rule_case_t expect_table_job(desc_t base, int reason, string what,
                                                  edit_t edits[$] = {});
    return new_case(CaseExpectTable, base, reason, what, edits);
  endfunction

  // The descriptor of the case before, with its table, edited further
  function automatic rule_case_t expect_again(int reason, string what, edit_t edits[$]);
    return new_case(CaseExpectAgain, '0, reason, what, edits);
  endfunction

  function automatic rule_case_t submit_job(desc_t base);
    return new_case(CaseSubmit, base, 0, "");
  endfunction

  function automatic rule_case_t doorbell_and_drain();
    return new_case(CaseDrain, '0, 0, "");
  endfunction

  function automatic logic [31:0] with_field(logic [31:0] word, int high, int low,
                                             logic [31:0] value);
    logic [31:0] mask = 32'(((64'd1 << (high - low + 1)) - 1) << low);
    return (word & ~mask) | ((value << low) & mask);
  endfunction

  function automatic bit touches_rows(edit_t edit);
    return edit.entry != Desc || (edit.copy && edit.from_entry != Desc);
  endfunction

  // Descriptor of a case, with its table placed; `previous` is the one of the case before
  function automatic desc_t case_desc(rule_case_t c, desc_t previous);
    desc_t d = c.kind == CaseExpectAgain ? previous : c.base;
    table_row_t rows[$];
    bit rows_made = 0;
    foreach (c.edits[e]) begin
      edit_t edit = c.edits[e];
      logic [31:0] value = edit.value;
      if (touches_rows(edit) && !rows_made) begin
        plain_rows(d, rows);
        rows_made = 1;
      end
      if (edit.copy) value = edit.from_entry == Desc ? d[edit.from_word] :
                                                       rows[edit.from_entry][edit.from_word];
      if (edit.entry == Desc) d[edit.word] = with_field(d[edit.word], edit.high, edit.low, value);
      else rows[edit.entry][edit.word] = with_field(rows[edit.entry][edit.word], edit.high,
                                                    edit.low, value);
    end
    if (c.kind == CaseExpectTable) begin
      if (!rows_made) plain_rows(d, rows);
      d = place_table(d, rows);
    end
    return d;
  endfunction

  task automatic run_cases(input rule_case_t cases[]);
    desc_t d = '0;
    foreach (cases[n]) begin
      if (cases[n].kind == CaseDrain) begin
        ring_doorbell();
        drain();
        continue;
      end
      d = case_desc(cases[n], d);
      if (cases[n].kind == CaseSubmit) submit(d);
      else submit_expect(d, cases[n].reason, cases[n].what);
    end
  endtask

  // A job whose later producer is submitted after it, checked once the producer is in.
  // With a hold time the job must still wait for its producer after that many cycles.
  task automatic expect_with_producer(input desc_t d, input desc_t producer, input int hold,
                                      input string waits, input int reason,
                                      input string what);
    int index = desc_prod_shadow;
    submit(d);
    if (hold > 0) begin
      ring_doorbell();
      wait_cycles(hold);
      check(waits_for_producer(index), waits);
    end
    submit(producer);
    check(expected_reason(log_index.size() - 2) == reason, what);
    ring_doorbell();
    drain();
  endtask

  // Sources enabled and the spatial producer of search 0 one entry on
  function automatic desc_t next_producer(desc_t d, int layer);
    d[0][1:0] = 2'(layer);
    d[0][15:8] = 8'h87;
    d[7][7:0] = 8'd1;
    return d;
  endfunction

  // Aggregation rules 13 and 14 on their boundaries and against the earlier rules
  rule_case_t aggregate_cases[] = '{
    // Region size: (2 rx + 1) * (2 ry + 1) up to 1,225 passes
    expect_job(aggregate_desc(50, 1, 4, 4), 0, "aggregate with a 9x9 region"),
    expect_job(aggregate_desc(50, 1, 17, 17), 0, "35x35 region, exactly 1,225"),
    expect_job(aggregate_desc(50, 1, 24, 12), 0, "49x25 region, exactly 1,225"),
    expect_job(aggregate_desc(50, 1, 12, 24), 0, "25x49 region, exactly 1,225"),
    expect_job(aggregate_desc(50, 1, 46, 6), 0, "93x13 region, 1,209"),
    expect_job(aggregate_desc(50, 1, 48, 0), 0, "97x1 region"),
    expect_job(aggregate_desc(50, 1, 0, 24), 0, "1x49 region"),
    doorbell_and_drain(),
    expect_job(aggregate_desc(51, 1, 24, 13), 14, "49x27 region"),
    expect_job(aggregate_desc(51, 1, 18, 17), 14, "37x35 region"),
    expect_job(aggregate_desc(51, 1, 17, 18), 14, "35x37 region"),
    expect_job(aggregate_desc(51, 1, 13, 24), 14, "27x49 region"),
    expect_job(aggregate_desc(51, 1, 47, 6), 14, "95x13 region, 1,235"),
    expect_job(aggregate_desc(51, 1, 48, 24), 14, "full 97x49 region"),
    doorbell_and_drain(),

    // Merged ranges allow rx up to 96
    expect_job(aggregate_desc(52, 1, 96, 0), 0, "merged 193x1 region",
               '{set_field(0, 5, 5, 1), set_field(2, 6, 0, 96)}),
    expect_again(14, "merged 193x7 region", '{set_field(2, 28, 24, 3)}),

    // Without the aggregate bit neither rule applies
    expect_job(aggregate_desc(52, 0, 24, 13), 0, "large region and Level C without aggregate",
               '{set_field(0, 7, 7, 0)}),

    // Level C: rule 13 comes first, also when rule 14 fails too
    expect_job(aggregate_desc(52, 0, 4, 4), 13, "aggregate with Level C"),
    expect_job(aggregate_desc(52, 0, 24, 13), 13, "Level C and a 49x27 region"),
    expect_job(aggregate_desc(52, 0, 48, 24), 13, "Level C and the full region"),
    doorbell_and_drain(),

    // Earlier rules win over the aggregation rules
    expect_job(aggregate_desc(53, 0, 24, 13), 4, "range rule ahead of rules 13 and 14",
               '{set_field(2, 12, 8, 25)}),
    expect_job(aggregate_desc(53, 1, 24, 13), 5, "refinement rule ahead of rule 14",
               '{set_field(2, 22, 16, 49)}),
    expect_job(aggregate_desc(53, 0, 4, 4), 7, "GOP rule ahead of rule 13",
               '{set_field(0, 22, 20, 5)}),
    expect_job(aggregate_desc(53, 0, 4, 4), 11, "distance rule ahead of rule 13",
               '{set_field(0, 15, 8, 'h80), set_field(10, 5, 0, 'h2F)}),
    expect_job(aggregate_desc(53, 0, 24, 13), 12, "producer offset rule ahead of rules 13 and 14",
               '{set_field(0, 15, 8, 'h80), set_field(8, 7, 0, 4)}),
    expect_job(aggregate_desc(54, 1, 4, 4), 0, "valid layer 1 producer"),
    expect_job(aggregate_desc(54, 0, 4, 4), 12,
               "earlier producer of the same layer ahead of rule 13",
               '{set_field(0, 15, 8, 'h87), set_field(7, 7, 0, 'hFF)}),
    doorbell_and_drain()
  };

  task automatic test_aggregate_rules();
    clear_irq();
    run_cases(aggregate_cases);

    // A later producer is checked before the aggregation rules, so the job waits for it
    expect_with_producer(next_producer(aggregate_desc(55, 0, 4, 4), 2), valid_desc(55, 1), 200,
                         "Level C aggregate job waits for its later producer", 13,
                         "rule 13 once the later producer passes");
    expect_with_producer(next_producer(aggregate_desc(56, 1, 24, 13), 1), valid_desc(56, 1), 200,
                         "aggregate job with a large region waits for its producer", 12,
                         "failing later producer gives rule 12");
    expect_with_producer(next_producer(aggregate_desc(57, 1, 17, 17), 2), valid_desc(57, 1), 0,
                         "", 0, "legal aggregate job with a producer");
    expect_reg(RegIrqStatus, 32'(IrqCompletion | IrqJobError), "IRQ after aggregation checks");
    clear_irq();
  endtask

  // The aggregate bit of every slot while the jobs wait in the table
  task automatic test_aggregate_slots();
    bit pattern[4] = '{1, 0, 1, 1};
    int first;
    units_pause = 1;
    first = desc_prod_shadow;
    for (int i = 0; i < 4; i++) begin
      desc_t d = aggregate_desc(58, 1, 4, 4);
      d[0][7] = pattern[i];
      submit(d);
    end
    ring_doorbell();
    wait_cycles(300);
    for (int i = 0; i < 4; i++) begin
      int slot = slot_of((first + i) % desc_size);
      check(slot >= 0 && job_aggregate[slot] == pattern[i], $sformatf(
            "aggregate bit of waiting entry %0d", i));
    end
    units_pause = 0;
    drain();
  endtask

  // Both sides of the region limit for every legal ry, with merged ranges so rx can
  // reach 96
  task automatic test_aggregate_boundaries();
    for (int refine_y = 0; refine_y <= 24; refine_y++) begin
      int widest = 0;
      desc_t d;
      while (widest < 96 && (2 * widest + 3) * (2 * refine_y + 1) <= 1225) widest++;
      d = aggregate_desc(59, 1, widest, refine_y);
      d[0][5] = 1'b1;
      d[2][6:0] = 7'd96;
      submit_expect(d, 0, $sformatf("widest region at ry %0d", refine_y));
      if (widest < 96) begin
        d[2][22:16] = 7'(widest + 1);
        submit_expect(d, 14, $sformatf("one column over the limit at ry %0d", refine_y));
      end
      ring_doorbell();
    end
    drain();
    clear_irq();
  endtask

  // Random aggregating descriptors across the region limit
  task automatic test_aggregate_random(input int count);
    int region_fails = 0;
    int region_passes = 0;
    for (int i = 0; i < count; i++) begin
      int refine_y = $urandom_range(0, 24);
      int refine_x;
      int widest = (1225 / (2 * refine_y + 1) - 1) / 2;
      desc_t d;
      refine_x = $urandom_range(0, 1) ? $urandom_range(0, 48) :
          $urandom_range(widest > 2 ? widest - 2 : 0, widest + 2);
      if (refine_x > 48) refine_x = 48;
      d = aggregate_desc($urandom_range(60, 61), $urandom_range(0, 7) != 0, refine_x, refine_y);
      submit(d);
      if (d[0][3] && (2 * refine_x + 1) * (2 * refine_y + 1) > 1225) region_fails++;
      if (d[0][3] && (2 * refine_x + 1) * (2 * refine_y + 1) <= 1225) region_passes++;
      if ($urandom_range(0, 2) == 0 || i == count - 1) ring_doorbell();
    end
    drain();
    $display("random aggregate regions: %0d over the limit, %0d within", region_fails,
             region_passes);
    check(region_fails > 0 && region_passes > 0, "random regions on both sides of the limit");
    clear_irq();
  endtask

  // Word 0 bit 23 with its neighbours 22 (gop_log2 4) and 24 (gop_level 1) set, so a
  // decode one bit off shows in depth10 or in the GOP fields
  task automatic test_depth10();
    int first_count[2];
    first_count = depth_entries;
    for (int i = 0; i < 8; i++) begin
      desc_t d = valid_desc(62, $urandom_range(0, 3));
      d[0][22:20] = 3'd4;
      d[0][27:24] = 4'd1;
      d[0][23] = i[0];
      // The second half also sets Level C+, pairing, fractional search, aggregation and
      // the temporal predictor
      if (i >= 4) begin
        d[0][7:6] = 2'b11;
        d[0][4:3] = 2'b11;
        d[0][15:8] = 8'h83;
      end
      submit_expect(d, 0, $sformatf("depth10 %0d beside bits 22 and 24", i[0]));
      ring_doorbell();
    end
    drain();
    check(depth_entries[0] - first_count[0] == 4 && depth_entries[1] - first_count[1] == 4,
          $sformatf("depth10 entries %0d and %0d of the directed eight",
                    depth_entries[0] - first_count[0], depth_entries[1] - first_count[1]));
    clear_irq();
  endtask

  task automatic test_counters_zero();
    logic [31:0] value;
    read_reg(RegCounters + 12'd24, value);
    check(value == 0, "descriptor byte counter zero after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Further references: table reads, checks of table searches, plans, parameters
  // ---------------------------------------------------------------------------

  // Picture n as a reference address
  function automatic logic [31:0] picture(int n);
    return 32'h0100_0000 + 32'(n + 64) * 32'h1000;
  endfunction

  // A job whose searches all have distinct references, records and sources
  function automatic desc_t refs_desc(int group, int layer, int refs_a, int refs_b);
    desc_t d = valid_desc(group, layer);
    d[0][2] = refs_b > 0;
    d[0][17:16] = 2'(refs_a);
    d[0][19:18] = 2'(refs_b);
    return d;
  endfunction

  // Entry n of a table: its own record and source fields
  function automatic table_row_t table_row(logic [31:0] ref_addr, int n);
    table_row_t row;
    row[0] = ref_addr;
    row[1] = 32'h0050_0000 + 32'(n) * 32'h100;
    row[2] = 32'h0060_0000 + 32'(n) * 32'h100;
    row[3] = 32'h0070_0000 + 32'(n) * 32'h100;
    row[4] = {2'b0, 6'd2, 2'b0, 6'd1, 8'h80, 8'h80};
    return row;
  endfunction

  function automatic desc_t with_more_refs(desc_t d, int m0, int m1, int m2, int m3);
    d[30][7:0] = {2'(m3), 2'(m2), 2'(m1), 2'(m0)};
    return d;
  endfunction

  // Place a table at a fresh address and point the descriptor at it
  function automatic desc_t place_table(desc_t d, table_row_t rows[$]);
    logic [39:0] base;
    d[29] = 32'h0100_0000 + 32'(8 * table_count++);
    base = table_byte_addr(d);
    foreach (rows[e]) begin
      for (int w = 0; w < 8; w++) begin
        table_words[(base+40'(32*e+4*w))>>2] = w < 5 ? rows[e][w] : 32'hEEEE_0000 | 32'(w);
      end
    end
    return d;
  endfunction

  // Rows for every table entry of a descriptor, on distinct references
  function automatic void plain_rows(desc_t d, output table_row_t rows[$]);
    rows.delete();
    for (int e = 0; e < entries_of(d); e++) rows.push_back(table_row(picture(100 + e), e));
  endfunction

  function automatic bit in_ring(logic [39:0] addr);
    return addr >= desc_base_addr && addr - desc_base_addr < 40'(128 * desc_size);
  endfunction

  function automatic int table_reads_since(int first);
    int count = 0;
    for (int n = first; n < read_log.size(); n++) if (!in_ring(read_log[n])) count++;
    return count;
  endfunction

  // Reads of a job that has just drained: its two descriptor halves, its table bursts
  // after both halves returned, and then nothing until the next descriptor
  task automatic check_job_reads(input int first, input int index, input desc_t d,
                                 input string what);
    logic [39:0] line0 = desc_base_addr + 40'(128 * index);
    int at = -1;
    int bursts = table_read(d) ? (entries_of(d) + 1) / 2 : 0;
    bit seen[int];
    for (int n = first; n < read_log.size() && at < 0; n++) if (read_log[n] == line0) at = n;
    check(at >= 0 && at + 1 < read_log.size() && read_log[at+1] == line0 + 40'd64, {
          what, ": both descriptor halves read in order"});
    if (at < 0 || at + 1 >= read_log.size()) return;
    for (int n = at + 2; n < at + 2 + bursts; n++) begin
      int burst;
      if (n >= read_log.size()) begin
        check(0, {what, ": every table burst read"});
        return;
      end
      burst = int'((read_log[n] - table_byte_addr(d)) >> 6);
      check(!in_ring(read_log[n]) && read_log[n][5:0] == 0 && burst >= 0 && burst < bursts &&
            !seen.exists(burst), $sformatf("%s: table burst %0d at 0x%010h", what, n - at - 2,
                                           read_log[n]));
      seen[burst] = 1;
      check(read_log_cycle[n] > line_returned[line0[39:6]] &&
            read_log_cycle[n] > line_returned[line0[39:6]+1], {
            what, ": table burst after both descriptor halves returned"});
    end
    check(seen.num() == bursts, $sformatf("%s: %0d table bursts", what, bursts));
    if (at + 2 + bursts < read_log.size()) begin
      check(in_ring(read_log[at+2+bursts]), {
            what, ": no further table read before the next descriptor"});
    end
    for (int n = at + 2 + bursts; n < read_log.size(); n++) begin
      check(in_ring(read_log[n]) || read_log[n] < table_byte_addr(d) ||
            read_log[n] >= table_byte_addr(d) + 40'(64 * bursts), {what, ": table read once"});
    end
  endtask

  // Rule 15 and the early rules stop the table read; later rules do not
  rule_case_t rule15_cases[] = '{
    expect_job(with_more_refs(valid_desc(130, 1), 0, 1, 0, 0), 15, "list-1 count of a P job",
               '{set_field(29, 31, 0, 0)}),
    expect_job(with_more_refs(valid_desc(130, 1), 1, 0, 2, 0), 15,
               "picture B count without pair"),
    expect_job(with_more_refs(refs_desc(130, 1, 2, 1), 1, 1, 1, 1), 15,
               "list-1 count of a one-reference picture B"),
    expect_job(with_more_refs(refs_desc(130, 1, 1, 2), 2, 1, 0, 3), 15,
               "list-1 count of a one-reference picture A"),
    expect_job(with_more_refs(valid_desc(130, 1), 0, 3, 0, 0), 1, "size rule ahead of rule 15",
               '{set_field(1, 12, 0, 15)}),
    expect_job(with_more_refs(valid_desc(130, 1), 0, 3, 3, 0), 2,
               "stride rule ahead of rule 15", '{set_field(3, 31, 16, 3)}),
    expect_job(with_more_refs(valid_desc(130, 1), 2, 0, 0, 0), 3,
               "reference rule ahead of rule 15", '{set_field(0, 19, 18, 1)}),
    expect_job(with_more_refs(valid_desc(130, 1), 2, 1, 0, 0), 15,
               "rule 15 ahead of the range rule", '{set_field(2, 12, 8, 25)}),
    doorbell_and_drain()
  };

  // The range rule comes after the table read
  rule_case_t range_after_table_cases[] = '{
    expect_table_job(with_more_refs(valid_desc(131, 1), 3, 0, 0, 0), 4,
                     "range rule of a job with a table", '{set_field(2, 12, 8, 25)}),
    doorbell_and_drain()
  };

  task automatic test_refs_rule15();
    int first;
    clear_irq();
    first = read_log.size();
    run_cases(rule15_cases);
    check(table_reads_since(first) == 0, $sformatf(
          "no table read for a job failing rules 1, 2, 3 or 15, %0d seen",
          table_reads_since(first)));

    first = read_log.size();
    run_cases(range_after_table_cases);
    check(table_reads_since(first) == 2, "table of a job failing the range rule is read");
    expect_reg(RegIrqStatus, 32'(IrqCompletion | IrqJobError), "IRQ after rule 15 jobs");
    clear_irq();
  endtask

  // Every table size: ceil(E / 2) bursts after the descriptor, before the next one
  task automatic test_refs_bursts();
    for (int entries = 1; entries <= 12; entries++) begin
      desc_t d = refs_desc(132, 1, 2, 2);
      int m[4] = '{0, 0, 0, 0};
      int left = entries;
      int first = read_log.size();
      int index = desc_prod_shadow;
      table_row_t rows[$];
      for (int s = 0; s < 4; s++) begin
        m[s] = left > 3 ? 3 : left;
        left -= m[s];
      end
      // Spread small tables over the lists too
      if (entries == 2) m = '{0, 1, 0, 1};
      if (entries == 3) m = '{1, 0, 2, 0};
      d = with_more_refs(d, m[0], m[1], m[2], m[3]);
      plain_rows(d, rows);
      d = place_table(d, rows);
      submit_expect(d, 0, $sformatf("job with %0d table entries", entries));
      submit(valid_desc(132, 1));
      ring_doorbell();
      drain();
      check_job_reads(first, index, d, $sformatf("%0d entries", entries));
    end
  endtask

  // A read error on a table burst is a fault like a descriptor read error
  task automatic test_refs_fault();
    desc_t d;
    table_row_t rows[$];
    logic [39:0] line_addr;
    logic [31:0] value;
    int index;
    int first;
    clear_irq();
    index = desc_prod_shadow;
    d = refs_desc(133, 1, 2, 0);
    d = with_more_refs(d, 2, 1, 0, 0);
    plain_rows(d, rows);
    d = place_table(d, rows);
    line_addr = table_byte_addr(d) + 40'd64;
    desc_error_line[line_addr[39:6]] = 1;
    first = read_log.size();
    first_error_cycle = 0;
    submit(d);
    submit(valid_desc(133, 1));
    ring_doorbell();
    wait_cycles(300);
    expect_reg(RegStatus, 32'h2, "HALTED and idle after a table fault");
    expect_reg(RegFaultStatus, 32'h9, "FAULT_STATUS table read, SLVERR");
    expect_reg(RegFaultAddrLow, line_addr[31:0], "FAULT_ADDR_LO of the table burst");
    expect_reg(RegFaultAddrHigh, 32'(line_addr[39:32]), "FAULT_ADDR_HI of the table burst");
    expect_reg(RegIrqStatus, 32'(IrqFault), "FAULT interrupt after a table fault");
    expect_reg(RegDescCons, index, "DESC_CONS unchanged by the table fault");
    check(slot_of(index) < 0, "job with a table read error never enters the table");
    check(table_reads_since(first) == 2, "both table bursts requested");
    check(first_error_cycle > 0, "table error returned");
    for (int n = first; n < read_log.size(); n++) begin
      check(read_log_offered[n] <= first_error_cycle, $sformatf(
            "no read offered after the table fault: 0x%010h", read_log[n]));
    end
    desc_error_line.delete();
    recover_from_halt("table fault");
    // The same job runs after recovery, with its table read again
    first = read_log.size();
    index = desc_prod_shadow;
    submit_expect(d, 0, "job after the table fault");
    ring_doorbell();
    drain();
    check_job_reads(first, index, d, "job after the table fault");
    clear_irq();
  endtask

  // Requests for a table that must not be read
  logic [39:0] watch_first = '0;
  logic [39:0] watch_end = '0;
  bit watch_hit = 0;

  always @(posedge clk) begin
    if (rst_ni && desc_req_valid && desc_req.addr >= watch_first && desc_req.addr < watch_end)
      watch_hit = 1;
  end

  // A job with a table becomes loaded in the cycle of the faulting beat of the table
  // read before it. We hold rdma so that the two meet exactly. The fault stops fetch
  // in its own cycle, so the second table is never requested.
  task automatic test_refs_fault_at_load();
    desc_t faulting;
    desc_t loaded;
    table_row_t rows[$];
    logic [39:0] first_line;
    logic [39:0] loaded_line;
    logic [39:0] error_line;
    int index;
    int first;
    int guard;
    int unsigned requests;
    clear_irq();
    index = desc_prod_shadow;
    faulting = with_more_refs(refs_desc(134, 1, 2, 0), 1, 1, 0, 0);
    plain_rows(faulting, rows);
    faulting = place_table(faulting, rows);
    loaded = with_more_refs(refs_desc(134, 1, 2, 0), 1, 1, 0, 0);
    plain_rows(loaded, rows);
    loaded = place_table(loaded, rows);
    first_line = desc_base_addr + 40'(128 * index);
    loaded_line = desc_base_addr + 40'(128 * ((index + 1) % desc_size));
    error_line = table_byte_addr(faulting);
    desc_error_line[error_line[39:6]] = 1;
    watch_first = table_byte_addr(loaded);
    watch_end = watch_first + 40'd64;
    watch_hit = 0;

    // First descriptor returns; its table and the second descriptor wait in rdma
    rdma_hold = 1;
    release_line[first_line[39:6]] = 1;
    release_line[first_line[39:6]+1] = 1;
    requests = desc_bursts_accepted;
    submit(faulting);
    submit(loaded);
    ring_doorbell();
    guard = 0;
    while (desc_bursts_accepted < requests + 5 && guard < 1000) begin
      @(negedge clk);
      guard++;
    end
    check(desc_bursts_accepted == requests + 5, "first table and second descriptor requested");
    wait_cycles(30);
    check(bursts.size() == 3, $sformatf("three bursts held, %0d seen", bursts.size()));

    // Second descriptor, then the faulting table beat in the next cycle
    line_returned.delete(loaded_line[39:6]);
    line_returned.delete(loaded_line[39:6] + 1);
    release_line[loaded_line[39:6]] = 1;
    release_line[loaded_line[39:6]+1] = 1;
    guard = 0;
    do begin
      @(negedge clk);
      guard++;
    end while ((!line_returned.exists(loaded_line[39:6]) ||
                !line_returned.exists(loaded_line[39:6] + 1)) && guard < 100);
    check(desc_beat_valid && !desc_beat.error && desc_beat.beat == 2'd3,
          "last beat of the second descriptor");
    release_line[error_line[39:6]] = 1;
    @(negedge clk);
    check(desc_beat_valid && desc_beat.error, "faulting table beat in the next cycle");
    check(u_dut.u_fetch.fault_o && u_dut.u_fetch.loaded_i[u_dut.u_fetch.request_slot_q],
          "fault in the cycle the second descriptor is loaded");
    rdma_hold = 0;
    release_line.delete();
    wait_cycles(200);
    check(!watch_hit, "no table request of the second job after the fault");
    expect_reg(RegStatus, 32'h2, "HALTED and idle after the fault at a load");
    expect_reg(RegFaultStatus, 32'h9, "FAULT_STATUS table read, SLVERR");
    expect_reg(RegFaultAddrLow, error_line[31:0], "FAULT_ADDR_LO of the first table");
    expect_reg(RegFaultAddrHigh, 32'(error_line[39:32]), "FAULT_ADDR_HI of the first table");
    expect_reg(RegIrqStatus, 32'(IrqFault), "FAULT interrupt alone");
    expect_reg(RegDescCons, index, "DESC_CONS unchanged by the fault at a load");
    check(slot_of(index) < 0 && slot_of((index + 1) % desc_size) < 0,
          "neither job enters the table");
    desc_error_line.delete();
    recover_from_halt("fault at a load");

    // After recovery the same job reads its table, and the watch sees it
    first = read_log.size();
    index = desc_prod_shadow;
    submit_expect(loaded, 0, "job after the fault at its load");
    ring_doorbell();
    drain();
    check_job_reads(first, index, loaded, "job after the fault at its load");
    check(watch_hit, "table request seen after recovery");
    watch_end = watch_first;
    clear_irq();
  endtask

  // Own field, distance and producer rules over the table searches, and their order
  function automatic desc_t four_table_searches();
    return with_more_refs(refs_desc(134, 1, 2, 2), 1, 1, 1, 1);
  endfunction

  function automatic edit_t sources(logic [7:0] value);
    return set_field(0, 15, 8, value);
  endfunction

  rule_case_t table_rule_cases[] = '{
    // Distances with the temporal predictor
    expect_table_job(four_table_searches(), 11, "table dist_cur zero",
                     '{sources('h80), set_row_field(2, 4, 21, 16, 0)}),
    expect_table_job(four_table_searches(), 11, "table dist_src 17",
                     '{sources('h80), set_row_field(3, 4, 29, 24, 17)}),
    expect_table_job(four_table_searches(), 0, "table distances 16 and -16",
                     '{sources('h80), set_row_field(0, 4, 21, 16, 'h10),
                       set_row_field(1, 4, 29, 24, 'h30)}),
    expect_table_job(four_table_searches(), 0,
                     "table distance zero without the temporal predictor",
                     '{set_row_field(0, 4, 21, 16, 0)}),

    // Own fields
    expect_table_job(four_table_searches(), 10,
                     "table temporal field on a descriptor record field",
                     '{sources('h80), copy_word(1, 3, Desc, 17)}),
    expect_table_job(four_table_searches(), 10,
                     "descriptor spatial field on a table record field",
                     '{sources('h84), copy_word(Desc, 22, 3, 1)}),
    expect_table_job(four_table_searches(), 10,
                     "table temporal field on another table record field",
                     '{sources('h80), copy_word(2, 3, 0, 1)}),
    expect_table_job(four_table_searches(), 10, "table spatial field on its own record field",
                     '{sources('h84), copy_word(3, 2, 3, 1)}),
    expect_table_job(four_table_searches(), 0, "own field without an enabled source",
                     '{copy_word(3, 2, 3, 1)}),
    doorbell_and_drain(),

    // Producer offsets of table searches
    expect_table_job(four_table_searches(), 12, "table spatial producer +4",
                     '{sources('h84), set_row_field(1, 4, 7, 0, 4)}),
    expect_table_job(four_table_searches(), 12, "table temporal producer -16",
                     '{sources('h80), set_row_field(2, 4, 15, 8, 'hF0)}),
    expect_table_job(four_table_searches(), 4, "range rule ahead of a table producer",
                     '{sources('h80), set_row_field(2, 4, 15, 8, 'hF0), set_field(0, 5, 5, 0),
                       set_field(2, 12, 8, 25)}),
    doorbell_and_drain(),

    // A producer of the same group and layer, then one of a lower layer
    submit_job(valid_desc(135, 1)),
    expect_table_job(four_table_searches(), 12, "table producer of the same layer",
                     '{set_field(6, 31, 24, 135), sources('h80),
                       set_row_field(3, 4, 15, 8, 'hFF)}),
    submit_job(valid_desc(136, 0)),
    expect_table_job(four_table_searches(), 0, "table producer of a lower layer",
                     '{set_field(6, 31, 24, 136), sources('h84), set_row_field(3, 4, 7, 0, 'hFF),
                       set_row_field(0, 4, 15, 8, 'hFF)}),
    doorbell_and_drain()
  };

  // Order between the rules of the descriptor and of the table
  rule_case_t table_order_cases[] = '{
    expect_table_job(four_table_searches(), 10, "table own field ahead of a descriptor distance",
                     '{sources('h80), set_field(10, 5, 0, 0), copy_word(0, 3, 1, 1)}),
    expect_table_job(four_table_searches(), 7, "descriptor GOP rule ahead of a table own field",
                     '{set_field(0, 22, 20, 5), sources('h80), copy_word(0, 3, 1, 1)}),
    expect_table_job(four_table_searches(), 11,
                     "table distance ahead of a descriptor producer",
                     '{sources('h80), set_field(8, 7, 0, 9), set_row_field(3, 4, 21, 16, 20)}),
    expect_table_job(four_table_searches(), 12,
                     "table producer ahead of the aggregation rules",
                     '{set_field(0, 7, 7, 1), sources('h80), set_row_field(1, 4, 15, 8, 7)}),
    doorbell_and_drain()
  };

  task automatic test_refs_validation();
    desc_t d;
    clear_irq();
    run_cases(table_rule_cases);

    // A later producer named only by a table search holds the job
    d = case_desc(expect_table_job(with_more_refs(refs_desc(137, 2, 2, 0), 1, 0, 0, 0), 0, "",
                                   '{sources('h80), set_row_field(0, 4, 15, 8, 1)}), '0);
    expect_with_producer(d, valid_desc(137, 1), 300,
                         "job waits for a later producer of a table search", 0,
                         "table search with a later producer");
    d = case_desc(expect_table_job(with_more_refs(refs_desc(138, 1, 2, 0), 0, 1, 0, 0), 0, "",
                                   '{sources('h84), set_row_field(0, 4, 7, 0, 2)}), '0);
    submit(d);
    submit(valid_desc(138, 0));
    submit(valid_desc(139, 0));
    check(expected_reason(log_index.size() - 3) == 12, "later producer of another group");
    ring_doorbell();
    drain();

    run_cases(table_order_cases);
    clear_irq();
  endtask

  // Rule 6 by index group
  function automatic desc_t merged_pair(int group, int p0, int p1, int p2, int p3);
    desc_t d = refs_desc(group, 1, 2, 2);
    d[0][5:4] = 2'b11;
    d[13] = picture(p0);
    d[14] = picture(p1);
    d[15] = picture(p2);
    d[16] = picture(p3);
    return d;
  endfunction

  rule_case_t merged_cases[] = '{
    expect_table_job(with_more_refs(merged_pair(140, 0, 1, 0, 1), 1, 1, 1, 0), 6,
                     "index group 1 on three references",
                     '{row_picture(0, 2), row_picture(1, 3), row_picture(2, 4)}),
    expect_table_job(with_more_refs(merged_pair(140, 0, 1, 0, 1), 1, 1, 1, 0), 0,
                     "index group 1 on two references",
                     '{row_picture(0, 2), row_picture(1, 3), row_picture(2, 3)}),
    expect_table_job(with_more_refs(merged_pair(140, 0, 1, 0, 1), 1, 1, 1, 0), 6,
                     "rule 6 ahead of the GOP rule",
                     '{row_picture(0, 2), row_picture(1, 3), row_picture(2, 4),
                       set_field(0, 22, 20, 6)}),
    expect_again(5, "refinement rule ahead of rule 6", '{set_field(2, 22, 16, 20)}),
    doorbell_and_drain(),

    // One reference per picture: release 1.2 counts three windows, the index group two
    expect_job(merged_pair(141, 0, 0, 1, 1), 6, "picture A and B each on one reference, no table"),
    expect_table_job(with_more_refs(merged_pair(141, 0, 0, 1, 1), 1, 0, 0, 0), 0,
                     "the same searches with a table", '{row_picture(0, 1)}),
    expect_table_job(with_more_refs(merged_pair(141, 0, 0, 1, 1), 1, 0, 0, 0), 0,
                     "no rule 6 with pairing clear", '{set_field(0, 4, 4, 0), row_picture(0, 7)}),
    doorbell_and_drain()
  };

  task automatic test_refs_merged();
    clear_irq();
    run_cases(merged_cases);
    clear_irq();
  endtask

  // Plans of the worked examples and of the eight-pass merged pair, held in the table
  task automatic submit_plan(input desc_t d, input table_row_t rows[$], input int passes,
                             input logic [15:0] masks[$], input string what);
    pass_plan_t plan = '0;
    plan.last_pass = pass_id_t'(passes - 1);
    foreach (masks[p]) plan.mask[p] = masks[p];
    d = place_table(d, rows);
    submit_expect(d, 0, what);
    plan_by_hand[log_desc.size()-1] = plan;
    ring_doorbell();
  endtask

  task automatic test_refs_plans();
    desc_t d;
    table_row_t rows[$];
    int checked = plans_by_hand_checked;

    // B picture with list 0 {P0, P-8, P8, P16} and list 1 {P8, P16, P0, P-8}
    d = refs_desc(142, 1, 2, 0);
    d[13] = picture(0);
    d[14] = picture(8);
    d = with_more_refs(d, 3, 3, 0, 0);
    rows = '{table_row(picture(-8), 0), table_row(picture(16), 1), table_row(picture(8), 2),
             table_row(picture(0), 3), table_row(picture(16), 4), table_row(picture(-8), 5)};
    submit_plan(d, rows, 1, '{16'h3333}, "first example");
    d[0][7] = 1'b1;
    d[0][3] = 1'b1;
    submit_plan(d, rows, 2, '{16'h0033, 16'h3300}, "first example with aggregate");

    // Pair (B1, B3) with two references per list
    d = refs_desc(143, 1, 2, 2);
    d[0][4] = 1'b1;
    d[13] = picture(0);
    d[14] = picture(2);
    d[15] = picture(2);
    d[16] = picture(4);
    d = with_more_refs(d, 1, 1, 1, 1);
    rows = '{table_row(picture(-8), 0), table_row(picture(4), 1), table_row(picture(0), 2),
             table_row(picture(8), 3)};
    submit_plan(d, rows, 2, '{16'h000F, 16'h00F0}, "second example with pairing");
    d[0][4] = 1'b0;
    submit_plan(d, rows, 2, '{16'h0033, 16'h00CC}, "second example with pairing clear");

    // B picture on eight references
    d = refs_desc(144, 1, 2, 0);
    d[13] = picture(0);
    d[14] = picture(8);
    d = with_more_refs(d, 3, 3, 0, 0);
    rows = '{table_row(picture(-8), 0), table_row(picture(16), 1), table_row(picture(-16), 2),
             table_row(picture(24), 3), table_row(picture(-24), 4), table_row(picture(32), 5)};
    submit_plan(d, rows, 2, '{16'h0033, 16'h3300}, "third example");
    d[0][7] = 1'b1;
    d[0][3] = 1'b1;
    submit_plan(d, rows, 2, '{16'h0033, 16'h3300}, "third example with aggregate");

    // A later index group joins the first pass
    d = refs_desc(145, 1, 2, 0);
    d[13] = picture(0);
    d[14] = picture(8);
    d = with_more_refs(d, 3, 3, 0, 0);
    rows = '{table_row(picture(-8), 0), table_row(picture(16), 1), table_row(picture(-16), 2),
             table_row(picture(24), 3), table_row(picture(8), 4), table_row(picture(0), 5)};
    submit_plan(d, rows, 2, '{16'h3033, 16'h0300}, "index group 3 joins pass 0");

    // Merged pair with pairing clear on sixteen references: one index group per pass
    d = refs_desc(146, 1, 2, 2);
    d[0][5] = 1'b1;
    d[0][4] = 1'b0;
    for (int s = 0; s < 4; s++) d[13+s] = picture(20 + s);
    d = with_more_refs(d, 3, 3, 3, 3);
    rows.delete();
    for (int e = 0; e < 12; e++) rows.push_back(table_row(picture(30 + e), e));
    submit_plan(d, rows, 8, '{16'h0003, 16'h0030, 16'h0300, 16'h3000, 16'h000C, 16'h00C0,
                               16'h0C00, 16'hC000}, "eight-pass merged pair");
    drain();
    check(plans_by_hand_checked - checked == 8, $sformatf(
          "%0d worked plans checked", plans_by_hand_checked - checked));
  endtask

  function automatic search_param_t expected_param(int seq, int k);
    search_info_t info = search_of(seq, k);
    search_param_t result;
    result.ref_addr = info.ref_addr;
    result.record_addr = info.record;
    result.spatial_addr = info.spatial;
    result.temporal_addr = info.temporal;
    result.spatial_producer = info.spatial_prod;
    result.temporal_producer = info.temporal_prod;
    result.dist_cur = info.dist_cur;
    result.dist_src = info.dist_src;
    return result;
  endfunction

  // Requests on the parameter port, one a cycle or with gaps, each checked the cycle after
  task automatic param_stream(input int seqs[$], input int count, input bit gaps);
    int pending_seq = -1;
    int pending_k = -1;
    for (int n = 0; n <= count; n++) begin
      @(negedge clk);
      if (pending_k >= 0) begin
        check(param == expected_param(pending_seq, pending_k), $sformatf(
              "parameters of search %0d of entry %0d", pending_k, log_index[pending_seq]));
      end
      pending_k = -1;
      param_req_valid = 1'b0;
      if (n < count && !(gaps && $urandom_range(0, 2) == 0)) begin
        int seq = seqs[$urandom_range(0, seqs.size() - 1)];
        int slot = slot_of(log_index[seq]);
        int k;
        do k = $urandom_range(0, 15); while (!search_of(seq, k).present);
        param_req_valid = 1'b1;
        param_req_slot = slot_t'(slot);
        param_req_search = job_search_t'(k);
        pending_seq = seq;
        pending_k = k;
      end
    end
  endtask

  task automatic test_refs_params();
    desc_t d;
    table_row_t rows[$];
    int seqs[$];
    int checked;
    units_pause = 1;
    d = refs_desc(147, 1, 2, 2);
    d = with_more_refs(d, 3, 3, 3, 3);
    plain_rows(d, rows);
    foreach (rows[e]) rows[e][4] = {2'b0, 6'(e + 1), 2'b0, 6'(40 - e), 8'(e), 8'(8'hF0 + e)};
    d = place_table(d, rows);
    submit(d);
    seqs.push_back(log_desc.size() - 1);
    d = refs_desc(147, 1, 2, 2);
    d = with_more_refs(d, 2, 0, 1, 2);
    d[7] = 32'h1122_3344;
    d[8] = 32'h5566_7788;
    d[9] = 32'h0102_0304;
    d[10] = 32'h3F3E_3D3C;
    plain_rows(d, rows);
    d = place_table(d, rows);
    submit(d);
    seqs.push_back(log_desc.size() - 1);
    ring_doorbell();
    wait_cycles(400);
    foreach (seqs[n]) check(slot_of(log_index[seqs[n]]) >= 0, "jobs wait in the table");
    // Every search of both jobs in turn
    foreach (seqs[n]) begin
      for (int k = 0; k < 16; k++) begin
        if (!search_of(seqs[n], k).present) continue;
        @(negedge clk);
        param_req_valid = 1'b1;
        param_req_slot = slot_t'(slot_of(log_index[seqs[n]]));
        param_req_search = job_search_t'(k);
        @(negedge clk);
        param_req_valid = 1'b0;
        check(param == expected_param(seqs[n], k), $sformatf(
              "parameters of search %0d of entry %0d", k, log_index[seqs[n]]));
      end
    end
    param_stream(seqs, 200, 0);
    param_stream(seqs, 200, 1);
    // Requests every cycle while a third job's table searches are checked
    d = refs_desc(147, 1, 2, 2);
    d = with_more_refs(d, 3, 2, 3, 1);
    plain_rows(d, rows);
    d = place_table(d, rows);
    checked = plans_checked;
    submit(d);
    ring_doorbell();
    param_stream(seqs, 300, 0);
    param_stream(seqs, 100, 1);
    seqs.push_back(log_desc.size() - 1);
    check(plans_checked == checked + 1, "job checked while the parameter port is busy");
    param_stream(seqs, 200, 0);
    units_pause = 0;
    drain();
  endtask

  // Random jobs with tables on a small set of references
  task automatic test_refs_random(input int count);
    for (int n = 0; n < count; n++) begin
      desc_t d;
      table_row_t rows[$];
      int refs_a = $urandom_range(1, 2);
      int refs_b = $urandom_range(0, 2);
      int m[4];
      d = refs_desc($urandom_range(150, 151), $urandom_range(1, 3), refs_a, refs_b);
      d[0][4] = 1'($urandom_range(0, 1));
      d[0][5] = $urandom_range(0, 3) == 0;
      d[0][7] = $urandom_range(0, 3) == 0;
      d[0][3] = d[0][7] ? $urandom_range(0, 7) != 0 : 1'($urandom_range(0, 1));
      d[0][15:8] = $urandom_range(0, 1) ? 8'h03 : 8'h87;
      d[7] = 32'h8080_8080;
      d[8] = 32'h8080_8080;
      for (int s = 0; s < 4; s++) begin
        m[s] = 0;
        if (search_present(d, s)) m[s] = $urandom_range(0, 3);
        // Now and then a count for a list the job does not have
        if (!search_present(d, s) && $urandom_range(0, 15) == 0) m[s] = $urandom_range(1, 3);
        d[13+s] = picture($urandom_range(0, 5));
      end
      d = with_more_refs(d, m[0], m[1], m[2], m[3]);
      for (int e = 0; e < entries_of(d); e++) begin
        table_row_t row = table_row(picture($urandom_range(0, 5)), e);
        if ($urandom_range(0, 15) == 0) row[4][21:16] = 6'($urandom_range(15, 18));
        if ($urandom_range(0, 15) == 0) row[4][15:8] = 8'(-$urandom_range(1, 3));
        if ($urandom_range(0, 31) == 0) row[3] = d[17];
        rows.push_back(row);
      end
      if (entries_of(d) > 0) d = place_table(d, rows);
      submit(d);
      if ($urandom_range(0, 2) == 0 || n == count - 1) ring_doorbell();
    end
    drain();
    clear_irq();
  endtask

  // A job dropped by an abort reads its table again when it runs
  task automatic test_refs_abort();
    desc_t d;
    table_row_t rows[$];
    logic [31:0] value;
    int first;
    int index;
    int guard = 0;
    clear_irq();
    units_pause = 1;
    index = desc_prod_shadow;
    d = refs_desc(148, 1, 2, 2);
    d = with_more_refs(d, 3, 2, 1, 0);
    plain_rows(d, rows);
    d = place_table(d, rows);
    first = read_log.size();
    submit(d);
    submit(valid_desc(148, 1));
    ring_doorbell();
    wait_cycles(300);
    check(slot_of(index) >= 0, "job with a table waits in the table before the abort");
    check(table_reads_since(first) == 3, "table read once before the abort");
    lite_write(RegCtrl, CtrlAbort);
    do begin
      read_reg(RegIrqStatus, value);
      guard++;
    end while (!value[2] && guard < 200);
    check(value[2], "ABORT_DONE with a job with a table in the table");
    expect_reg(RegDescCons, index, "DESC_CONS names the job with the table");
    units_pause = 0;
    first = read_log.size();
    lite_write(RegCtrl, CtrlEnable);
    drain();
    check_job_reads(first, index, d, "job run again after an abort");
    clear_irq();
  endtask

  task automatic run_refs_tests();
    int plans_before = plans_checked;
    test_refs_rule15();
    test_refs_bursts();
    test_refs_fault();
    test_refs_fault_at_load();
    test_refs_validation();
    test_refs_merged();
    test_refs_plans();
    test_refs_params();
    test_refs_abort();
    // A small ring exercises the wrap of table producers
    restart_rings(5, 3);
    test_refs_random(60);
    restart_rings(32, 16);
    test_refs_random(200);
    $display("plans checked %0d, of them by hand %0d", plans_checked - plans_before,
             plans_by_hand_checked);
    check(plans_checked - plans_before > 150, "plans of jobs with tables checked");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  string test_name;
  int refs_reasons[$] = '{0, 4, 6, 10, 11, 12, 15};

  initial begin
    desc_base_addr = 40'h12_3456_7840;
    cmpl_base_addr = 40'h09_8765_4320;
    desc_size = 16;
    cmpl_size = 8;
    for (int i = 0; i < MaxRing; i++) begin
      desc_mem[i] = '0;
      inject_read_error[i] = 0;
      inject_write_error[i] = 0;
      sum_cost[i] = '0;
      sum_bi[i] = '0;
      done_read_error[i] = 0;
      done_write_error[i] = 0;
      finished_index[i] = 0;
      run_length[i] = 0;
    end
    for (int c = 0; c < NumCounters; c++) event_count[c] = 0;
    for (int r = 0; r < NumReasons; r++) reason_seen[r] = 0;
    for (int b = 0; b < 5; b++) status_seen[b] = 0;

    rst_ni = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_ni = 1'b1;

    if ($value$plusargs("test=%s", test_name) && test_name == "refs") begin
      configure_rings(16, 8);
      lite_write(RegCtrl, CtrlEnable);
      run_refs_tests();
      check(completions_checked > 200, $sformatf("%0d completions checked",
                                                 completions_checked));
      foreach (refs_reasons[n]) begin
        check(reason_seen[refs_reasons[n]] > 0, $sformatf("reason %0d seen in a completion",
                                                          refs_reasons[n]));
      end
      check(interleaved_beats > 0, "descriptor and table bursts interleaved");
      $display("completions %0d, interleaved beats %0d, reasons %p", completions_checked,
               interleaved_beats, reason_seen);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "%0d checks failed", failed);
      $finish;
    end

    test_reset_values();
    test_access();
    test_read_during_write();
    test_response_hold();
    test_counters();

    configure_rings(16, 8);
    lite_write(RegCtrl, CtrlEnable);
    test_reasons();
    test_producers();
    test_order_and_full();
    test_interrupts();
    test_desc_fault();
    test_cmpl_fault();
    test_abort();
    test_abort_entry_dropped();
    test_ctrl_strobes();
    test_producer_wait();
    test_group_runs();
    test_full_table();
    test_late_producer_error();
    test_abort_before_entry(0);
    test_abort_before_entry(1);
    test_fault_at_fetch();
    test_desc_error_when_halted();

    // A small ring exercises the wrap of producer indices
    restart_rings(5, 3);
    test_random(40);
    test_producer_wrap();

    restart_rings(32, 16);
    test_random(150);

    test_aggregate_rules();
    test_aggregate_slots();
    test_aggregate_boundaries();
    test_aggregate_random(60);
    test_depth10();

    test_reset_mid_traffic();

    check(completions_checked > 100, $sformatf("%0d completions checked", completions_checked));
    for (int reason = 0; reason < ReasonFurtherRefs; reason++) begin
      check(reason_seen[reason] > 0, $sformatf("reason %0d seen in a completion", reason));
    end
    check(aggregate_entries > 0, "entries with the aggregate bit in the table");
    check(depth_entries[0] > 0 && depth_entries[1] > 0, $sformatf(
          "entries of both depths in the table: %0d 8-bit, %0d 10-bit", depth_entries[0],
          depth_entries[1]));
    for (int bit_index = 1; bit_index < 5; bit_index++) begin
      check(status_seen[bit_index] > 0, $sformatf("status bit %0d seen", bit_index));
    end
    check(interleaved_beats > 0, "descriptor bursts interleaved");
    $display("completions %0d, interleaved beats %0d, reasons %p, status bits %p",
             completions_checked, interleaved_beats, reason_seen, status_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

endmodule
