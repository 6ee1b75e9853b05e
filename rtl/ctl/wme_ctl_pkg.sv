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

  // Producers, each named by a fetch distance below 16
  localparam int unsigned NumProducers = 2 * NumSearches;
  localparam int unsigned DistanceWidth = 4;

  typedef logic [RingPosWidth-1:0] ring_pos_t;
  typedef logic [RingSizeWidth-1:0] ring_size_t;
  typedef logic [DescLineWidth-1:0] desc_line_t;
  typedef logic [CmplEntryWidth-1:0] cmpl_entry_t;
  typedef logic [DistanceWidth-1:0] distance_t;

  // Descriptor reads are two bursts of four beats, tagged with their slot and half
  localparam logic [1:0] LastBeat = 2'd3;

  typedef struct packed {
    slot_t slot;
    logic  half;
  } desc_tag_t;

  // The history reaches 15 entries back from the oldest job while up to three
  // younger ones are already checked, so 32 entries never alias.
  localparam int unsigned HistoryDepth = 32;
  localparam int unsigned HistoryWidth = $clog2(HistoryDepth);

  typedef logic [HistoryWidth-1:0] history_index_t;

  // Group runs are numbered modulo the depth, which the lookback window never spans
  typedef logic [HistoryWidth-1:0] run_t;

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
