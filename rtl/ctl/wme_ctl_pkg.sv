// Descriptor decoding of wme_ctl
package wme_ctl_pkg;

  import wme_pkg::*;

  localparam int unsigned WordsPerBeat = DataWidth / 32;

  // Aggregate bit of descriptor word 0. It travels beside job_t, so the units that
  // take the job table keep their ports.
  localparam int unsigned AggregateBit = 7;

  // Ring positions and ring-relative addresses
  localparam int unsigned RingPosWidth = 12;
  localparam int unsigned RingSizeWidth = RingPosWidth + 1;
  localparam int unsigned DescLineWidth = AddrWidth - 6;
  localparam int unsigned CmplEntryWidth = AddrWidth - 5;
  localparam int unsigned FaultStatusWidth = 4;
  localparam int unsigned NumIrqs = 4;

  // IRQ_STATUS bits
  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqJobError = 1;
  localparam int unsigned IrqAbortDone = 2;
  localparam int unsigned IrqFault = 3;

  // Producers, each named by a fetch distance below 16. The descriptor's eight come
  // first (spatial, then temporal), then the spatial and the temporal producers of
  // the table searches k = 4 to 15.
  localparam int unsigned NumDescProducers = 2 * NumSearches;
  localparam int unsigned NumTableSearches = NumJobSearches - NumSearches;
  localparam int unsigned NumTableProducers = 2 * NumTableSearches;
  localparam int unsigned NumProducers = NumDescProducers + NumTableProducers;
  localparam int unsigned DistanceWidth = 4;

  // Producers of a job by fetch distance: earlier ones 1 to 15 entries back, later
  // ones 1 to 3 entries on
  localparam int unsigned MaxDistance = (1 << DistanceWidth) - 1;
  localparam int unsigned MaxLaterDistance = 3;

  typedef logic [RingPosWidth-1:0] ring_pos_t;
  typedef logic [RingSizeWidth-1:0] ring_size_t;
  typedef logic [DescLineWidth-1:0] desc_line_t;
  typedef logic [CmplEntryWidth-1:0] cmpl_entry_t;
  typedef logic [DistanceWidth-1:0] distance_t;
  typedef logic [MaxDistance:1] earlier_mask_t;
  typedef logic [MaxLaterDistance:1] later_mask_t;

  // Descriptor reads are two bursts of four beats, tagged with their slot and half
  localparam logic [1:0] LastBeat = 2'd3;

  // Table bursts share the tag with the burst number in part
  localparam int unsigned MaxTableBursts = TableEntries / 2;

  typedef struct packed {
    logic table_read;
    slot_t slot;
    logic [2:0] part;
  } desc_tag_t;

  // Validation rules in their order of the validation table
  localparam int unsigned NumRules = 15;
  typedef logic [NumRules:1] rule_set_t;

  // The history reaches 15 entries back from the oldest job while up to three
  // younger ones are already checked, so 32 entries never alias.
  localparam int unsigned HistoryDepth = 32;
  localparam int unsigned HistoryWidth = $clog2(HistoryDepth);

  typedef logic [HistoryWidth-1:0] history_index_t;

  // Group runs are numbered modulo the depth, which the lookback window never spans
  typedef logic [HistoryWidth-1:0] run_t;

  // The helpers below read only some fields of the job they are given
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic int unsigned spatial_producer(int unsigned search);
    return (search < NumSearches) ? search : search + NumSearches;
  endfunction

  function automatic int unsigned temporal_producer(int unsigned search);
    return (search < NumSearches) ? search + NumSearches : search + NumTableSearches + NumSearches;
  endfunction

  function automatic logic [NumSearches-1:0] present_searches(logic pair, logic [1:0] refs_a,
                                                              logic [1:0] refs_b);
    return {pair && refs_b > 2'd1, pair && refs_b > 2'd0, refs_a > 2'd1, refs_a > 2'd0};
  endfunction

  // Searches k = 4 i + s of a job, table searches included
  function automatic logic [NumJobSearches-1:0] job_searches(job_t job);
    logic [NumSearches-1:0] present;
    logic [NumJobSearches-1:0] result;
    present = present_searches(job.pair, job.refs_a, job.refs_b);
    for (int k = 0; k < int'(NumJobSearches); k++) begin
      result[k] = present[k%NumSearches] && (k < int'(NumSearches) ||
          int'(job.more_refs[k%NumSearches]) >= k / int'(NumSearches));
    end
    return result;
  endfunction

  function automatic logic further_refs(job_t job);
    return job.more_refs != '0;
  endfunction

  function automatic logic [3:0] table_entry_count(job_t job);
    return 4'(job.more_refs[0]) + 4'(job.more_refs[1]) + 4'(job.more_refs[2]) +
        4'(job.more_refs[3]);
  endfunction

  // Search k of table entry e: entries go by index, then by list
  function automatic job_search_t entry_search(logic [NumSearches-1:0][1:0] more_refs,
                                               table_entry_t entry);
    job_search_t search;
    table_entry_t count;
    search = '0;
    count = '0;
    for (int i = 1; i < int'(NumRefIndexes); i++) begin
      for (int s = 0; s < int'(NumSearches); s++) begin
        if (int'(more_refs[s]) >= i) begin
          if (count == entry) search = job_search_t'(4 * i + s);
          count = count + 1'b1;
        end
      end
    end
    return search;
  endfunction

  // Rules 1, 2, 3 and 15, which decide whether the search table is read
  function automatic rule_set_t early_rules(job_t job, int unsigned max_width,
                                            int unsigned max_height);
    rule_set_t fail;
    logic [13:0] width_tiles;
    fail = '0;
    width_tiles = (14'(job.width) + 14'd15) >> 4;
    fail[ReasonSize] = job.width < 13'd16 || job.width > 13'(max_width) ||
        job.height < 12'd16 || job.height > 12'(max_height);
    fail[ReasonStride] = 16'(width_tiles) > job.stride;
    fail[ReasonRefs] = !(job.refs_a inside {2'd1, 2'd2}) ||
        (job.pair ? !(job.refs_b inside {2'd1, 2'd2}) : job.refs_b != 2'd0);
    fail[ReasonFurtherRefs] = (job.more_refs[1] != '0 && job.refs_a != 2'd2) ||
        ((job.more_refs[2] != '0 || job.more_refs[3] != '0) && !job.pair) ||
        (job.more_refs[3] != '0 && job.refs_b != 2'd2);
    return fail;
  endfunction

  // First failing rule: 15 stands right after 3
  function automatic logic [7:0] first_rule(rule_set_t fail);
    logic [7:0] reason;
    reason = ReasonNone;
    for (int rule = NumRules - 1; rule >= 4; rule--) begin
      if (fail[rule]) reason = 8'(rule);
    end
    if (fail[ReasonFurtherRefs]) reason = ReasonFurtherRefs;
    for (int rule = 3; rule >= 1; rule--) begin
      if (fail[rule]) reason = 8'(rule);
    end
    return reason;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic distance_bad(logic signed [5:0] value);
    return value == 6'sd0 || value > 6'sd16 || value < -6'sd16;
  endfunction

  // Residue of a value below 16 modulo a ring size of at least two. Sizes from 16 up
  // leave the value alone; smaller ones take three conditional subtractions.
  function automatic distance_t residue(distance_t value, ring_size_t size);
    localparam int unsigned RestWidth = DistanceWidth + 2;
    logic [RestWidth-1:0] rest;
    logic [RestWidth-1:0] small_size;
    if (size >= RingSizeWidth'(16)) return value;
    small_size = RestWidth'(size[DistanceWidth-1:0]);
    rest = RestWidth'(value);
    if (rest >= small_size << 2) rest = rest - (small_size << 2);
    if (rest >= small_size << 1) rest = rest - (small_size << 1);
    if (rest >= small_size) rest = rest - small_size;
    return rest[DistanceWidth-1:0];
  endfunction

  // Producer offset classes: -15 to -1 and 1 to 3 name an entry, 0x80 names none
  typedef struct packed {
    logic used;
    logic bad;
    logic earlier;
    distance_t distance;
  } producer_class_t;

  function automatic producer_class_t classify_producer(logic [7:0] offset, logic enabled,
                                                        ring_size_t size);
    producer_class_t result;
    logic in_range;
    result.used = enabled && offset != ProducerNone;
    result.earlier = offset[7];
    in_range = (offset >= 8'hF1) || (offset >= 8'h01 && offset <= 8'h03);
    result.distance = residue(offset[7] ? DistanceWidth'(-offset) : offset[DistanceWidth-1:0],
                              size);
    // An offset that wraps onto the entry itself can never be satisfied
    result.bad = result.used && (!in_range || result.distance == '0);
    return result;
  endfunction

  // Ring index of a producer. Both the plain sum and the sum corrected by the ring
  // size are formed, and the sign of one of them picks the result.
  function automatic ring_pos_t producer_ring_index(ring_pos_t ring_index, logic earlier,
                                                    distance_t distance, ring_size_t size);
    ring_size_t plain;
    ring_size_t corrected;
    ring_size_t index;
    ring_size_t distance_wide;
    index = RingSizeWidth'(ring_index);
    distance_wide = RingSizeWidth'(distance);
    if (earlier) begin
      plain = index - distance_wide;
      corrected = index - distance_wide + size;
      return plain[RingPosWidth] ? corrected[RingPosWidth-1:0] : plain[RingPosWidth-1:0];
    end
    plain = index + distance_wide;
    corrected = index + distance_wide - size;
    return corrected[RingPosWidth] ? plain[RingPosWidth-1:0] : corrected[RingPosWidth-1:0];
  endfunction

  // Store one descriptor word into the decoded job
  function automatic job_t store_word(job_t job, logic [4:0] word_index, logic [31:0] word);
    job_t result;
    result = job;
    unique case (word_index)
      5'd0: begin
        result.layer = word[1:0];
        result.pair = word[2];
        result.level_cplus = word[3];
        result.pairing = word[4];
        result.merged = word[5];
        result.frac_enable = word[6];
        result.pred_enable = word[15:8];
        result.refs_a = word[17:16];
        result.refs_b = word[19:18];
        result.gop_log2 = word[22:20];
        result.depth10 = word[23];
        result.gop_level = word[27:24];
      end
      5'd1: begin
        result.width  = word[12:0];
        result.height = word[27:16];
      end
      5'd2: begin
        result.range_x  = word[6:0];
        result.range_y  = word[12:8];
        result.refine_x = word[22:16];
        result.refine_y = word[28:24];
      end
      5'd3: begin
        result.lambda = word[11:0];
        result.stride = word[31:16];
      end
      5'd4: begin
        result.mv_scale_x = word[11:0];
        result.mv_scale_y = word[27:16];
      end
      5'd5: begin
        result.pos_scale_x = word[15:0];
        result.pos_scale_y = word[31:16];
      end
      5'd6: begin
        result.src_blocks_x = word[8:0];
        result.src_blocks_y = word[23:16];
        result.group = word[31:24];
      end
      5'd7: result.spatial_producer = word;
      5'd8: result.temporal_producer = word;
      5'd9: begin
        for (int search = 0; search < NumSearches; search++) begin
          result.dist_cur[search] = word[8*search+:6];
        end
      end
      5'd10: begin
        for (int search = 0; search < NumSearches; search++) begin
          result.dist_src[search] = word[8*search+:6];
        end
      end
      5'd11: result.cur_a_addr = word;
      5'd12: result.cur_b_addr = word;
      5'd13, 5'd14, 5'd15, 5'd16: result.ref_addr[word_index-5'd13] = word;
      5'd17, 5'd18, 5'd19, 5'd20: result.record_addr[word_index-5'd17] = word;
      5'd21, 5'd22, 5'd23, 5'd24: result.spatial_addr[word_index-5'd21] = word;
      5'd25, 5'd26, 5'd27, 5'd28: result.temporal_addr[word_index-5'd25] = word;
      5'd29: result.table_addr = word;
      5'd30: result.more_refs = word[7:0];
      5'd31: result.cookie = word;
      default: ;
    endcase
    return result;
  endfunction

  function automatic job_t store_beat(job_t job, logic [2:0] beat_index,
                                      logic [DataWidth-1:0] data);
    job_t result;
    result = job;
    for (int word = 0; word < WordsPerBeat; word++) begin
      result = store_word(result, {beat_index, 2'(word)}, data[32*word+:32]);
    end
    return result;
  endfunction

endpackage
