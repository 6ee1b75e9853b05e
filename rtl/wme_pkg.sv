// Shared definitions of the Watzmann-ME motion estimation block
package wme_pkg;

  // Shared constants: each unit uses its own subset
  /* verilator lint_off UNUSEDPARAM */

  // Fixed geometry
  localparam int unsigned BlockSize = 16;
  localparam int unsigned TileCols = 16;
  localparam int unsigned TileRows = 4;
  localparam int unsigned TileBytes = 64;
  localparam int unsigned LsbTileRows = 16;
  localparam int unsigned LsbBitsPerSample = 2;
  localparam int unsigned NumPartitions = 9;
  localparam int unsigned NumSearches = 4;
  localparam int unsigned NumPredictors = 8;
  localparam int unsigned NumTaps = 8;
  localparam int unsigned CostTableEntries = 64;
  localparam int unsigned MaxBlocksX = 256;
  localparam int unsigned MaxBlocksY = 144;
  localparam int unsigned JobSlots = 4;
  localparam int unsigned NumWindows = 4;

  // Further references: search k = 4 * index + s of a job, up to eight of them in one pass
  localparam int unsigned NumRefIndexes = 4;
  localparam int unsigned NumJobSearches = NumSearches * NumRefIndexes;
  localparam int unsigned PassSearches = 8;
  localparam int unsigned MaxPasses = 8;
  localparam int unsigned TableEntries = 12;

  // Widths
  localparam int unsigned SampleWidth = 10;
  localparam int unsigned MsbWidth = 8;
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned DataWidth = 128;
  localparam int unsigned StrobeWidth = DataWidth / 8;
  localparam int unsigned MaxIdWidth = 6;
  localparam int unsigned LiteAddrWidth = 12;
  localparam int unsigned CostWidth = 20;
  localparam int unsigned MvWidth = 16;
  localparam int unsigned MagWidth = 17;
  localparam int unsigned LambdaWidth = 12;
  localparam int unsigned TableWidth = 8;
  localparam int unsigned LambdaCostWidth = LambdaWidth + TableWidth;
  localparam int unsigned TapWidth = 8;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned StripeNumberWidth = 7;
  localparam int unsigned PelWidth = 14;
  localparam int unsigned BlockCoordWidth = 8;
  localparam int unsigned RingIndexWidth = 16;
  localparam int unsigned ReadTagWidth = 12;
  localparam int unsigned RecordBits = 512;
  localparam int unsigned CompletionBits = 256;
  localparam int unsigned Sad16Width = 18;

  // Partition aggregation
  localparam int unsigned NumAreaPartitions = 9;
  localparam int unsigned AreaBlocks = 4;
  localparam int unsigned AreaCostWidth = 23;
  localparam int unsigned AreaListLength = 4;
  localparam int unsigned AggregateMaxCandidates = 1225;

  // Configuration
  typedef struct packed {
    int unsigned MaxWidth;
    int unsigned MaxHeight;
    int unsigned ReadBursts;
    int unsigned AxiIdWidth;
    int unsigned WindowRows;
    int unsigned WindowSlots;
    int unsigned WriteQueueDepth;
    int unsigned CurBlocks;
    int unsigned SourceRowBlocks;
    int unsigned AreaQueueDepth;
  } wme_cfg_t;

  localparam wme_cfg_t WmeDefaultCfg = '{
    MaxWidth: 4096,
    MaxHeight: 2304,
    ReadBursts: 64,
    AxiIdWidth: 6,
    WindowRows: 80,
    WindowSlots: 8,
    WriteQueueDepth: 8,
    CurBlocks: 8,
    SourceRowBlocks: 256,
    AreaQueueDepth: 8
  };

  // Fixed read latencies of the window ports, in cycles from request to data
  localparam int unsigned SwmImeLatency = 2;
  localparam int unsigned SwmFmeLatency = 2;

  // Region sizes of the window ports
  localparam int unsigned ImeRegionCols = 19;
  localparam int unsigned ImeRegionRows = 16;
  localparam int unsigned FmeRegionCols = 24;
  localparam int unsigned FmeRegionRows = 4;

  // Chroma term: four-tap filters of eight eighth-pel phases, CbCr pairs
  localparam int unsigned ChromaTaps = 4;
  localparam int unsigned ChromaPhases = 8;
  localparam int unsigned ChromaShiftWidth = 3;
  localparam int unsigned ChromaWeightWidth = 6;
  localparam int unsigned ChromaBlockSize = BlockSize / 2;
  localparam int unsigned ChromaWindowRows = 40;
  localparam int unsigned ChromaSlotPairs = TileCols / 2;
  localparam int unsigned ChromaRegionCols = 12;
  localparam int unsigned ChromaRegionRows = 4;

  // Basic types. A sample is 10 bits at both depths: an 8-bit job's samples are
  // zero-extended, so its SADs, filters and averages are those of release 1.1.
  typedef logic [SampleWidth-1:0] pixel_t;
  typedef logic [MsbWidth-1:0] msb_t;
  typedef logic signed [MvWidth-1:0] mv_comp_t;
  typedef struct packed {
    mv_comp_t y;
    mv_comp_t x;
  } mv_t;
  typedef logic [CostWidth-1:0] cost_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [31:0] line_addr_t;
  typedef logic [1:0] slot_t;
  typedef logic [1:0] search_id_t;
  typedef logic [1:0] window_id_t;
  typedef logic [1:0] ref_index_t;
  typedef logic [3:0] job_search_t;
  typedef logic [2:0] member_t;
  typedef logic [2:0] pass_id_t;
  typedef logic [3:0] table_entry_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [StripeNumberWidth-1:0] stripe_number_t;
  typedef logic [BlockCoordWidth-1:0] block_coord_t;
  typedef logic signed [PelWidth-1:0] pel_coord_t;
  typedef logic [RingIndexWidth-1:0] ring_index_t;
  typedef logic [ReadTagWidth-1:0] read_tag_t;
  typedef pixel_t [BlockSize-1:0][BlockSize-1:0] block_t;
  typedef logic [LambdaCostWidth-1:0] lambda_cost_t;
  typedef lambda_cost_t [CostTableEntries-1:0] lambda_table_t;
  typedef logic [Sad16Width-1:0] sad16_t;
  typedef logic [AreaCostWidth-1:0] area_cost_t;

  // Partition order of records, costs and minima
  typedef enum logic [3:0] {
    Part16x16 = 4'd0,
    Part16x8Top = 4'd1,
    Part16x8Bottom = 4'd2,
    Part8x16Left = 4'd3,
    Part8x16Right = 4'd4,
    Part8x8TopLeft = 4'd5,
    Part8x8TopRight = 4'd6,
    Part8x8BottomLeft = 4'd7,
    Part8x8BottomRight = 4'd8
  } partition_e;

  // Partition order of area records
  typedef enum logic [3:0] {
    Area64x64 = 4'd0,
    Area64x32Top = 4'd1,
    Area64x32Bottom = 4'd2,
    Area32x64Left = 4'd3,
    Area32x64Right = 4'd4,
    Area32x32TopLeft = 4'd5,
    Area32x32TopRight = 4'd6,
    Area32x32BottomLeft = 4'd7,
    Area32x32BottomRight = 4'd8
  } area_partition_e;

  // Predictor order of the descriptor's enable mask
  typedef enum logic [2:0] {
    PredZero = 3'd0,
    PredCenter = 3'd1,
    PredSpatial = 3'd2,
    PredSpatialLeft = 3'd3,
    PredSpatialRight = 3'd4,
    PredSpatialUp = 3'd5,
    PredSpatialDown = 3'd6,
    PredTemporal = 3'd7
  } predictor_e;

  // Read clients of rdma, also the byte counter classes
  typedef enum logic [1:0] {
    ClientSwm = 2'd0,
    ClientCur = 2'd1,
    ClientMvp = 2'd2,
    ClientCtl = 2'd3
  } client_e;
  localparam int unsigned NumClients = 4;

  // Producer offset that names no producer
  localparam logic [7:0] ProducerNone = 8'h80;

  // Completion status bits
  localparam int unsigned StatusValid = 0;
  localparam int unsigned StatusInvalid = 1;
  localparam int unsigned StatusReadError = 2;
  localparam int unsigned StatusWriteError = 3;
  localparam int unsigned StatusSourceFailed = 4;

  // Validation reason codes
  typedef enum logic [7:0] {
    ReasonNone = 8'd0,
    ReasonSize = 8'd1,
    ReasonStride = 8'd2,
    ReasonRefs = 8'd3,
    ReasonRange = 8'd4,
    ReasonRefine = 8'd5,
    ReasonMerged = 8'd6,
    ReasonGop = 8'd7,
    ReasonLayer = 8'd8,
    ReasonScale = 8'd9,
    ReasonOwnField = 8'd10,
    ReasonDistance = 8'd11,
    ReasonProducer = 8'd12,
    ReasonAggregateLevel = 8'd13,
    ReasonAggregateRegion = 8'd14,
    ReasonFurtherRefs = 8'd15
  } reason_e;

  // Fields of one search that differ between references. Index 0 comes from the
  // descriptor, indices 1 to 3 from the search table.
  typedef struct packed {
    line_addr_t ref_addr;
    line_addr_t record_addr;
    line_addr_t spatial_addr;
    line_addr_t temporal_addr;
    logic [7:0] spatial_producer;
    logic [7:0] temporal_producer;
    logic [5:0] dist_cur;
    logic [5:0] dist_src;
  } search_param_t;

  // Source fields of one search, for the predictor reads of a stripe
  typedef struct packed {
    line_addr_t spatial_addr;
    line_addr_t temporal_addr;
    logic [5:0] dist_cur;
    logic [5:0] dist_src;
  } search_source_t;

  // Pass plan of a job, made at fetch: the searches k of each pass
  typedef struct packed {
    pass_id_t last_pass;
    logic [MaxPasses-1:0][NumJobSearches-1:0] mask;
  } pass_plan_t;

  // Decoded descriptor
  typedef struct packed {
    logic [31:0] cookie;
    line_addr_t table_addr;
    logic [NumSearches-1:0][1:0] more_refs;
    line_addr_t [NumSearches-1:0] temporal_addr;
    line_addr_t [NumSearches-1:0] spatial_addr;
    line_addr_t [NumSearches-1:0] record_addr;
    line_addr_t [NumSearches-1:0] ref_addr;
    line_addr_t cur_b_addr;
    line_addr_t cur_a_addr;
    logic [NumSearches-1:0][5:0] dist_src;
    logic [NumSearches-1:0][5:0] dist_cur;
    logic [NumSearches-1:0][7:0] temporal_producer;
    logic [NumSearches-1:0][7:0] spatial_producer;
    logic [7:0] src_blocks_y;
    logic [8:0] src_blocks_x;
    logic [15:0] pos_scale_y;
    logic [15:0] pos_scale_x;
    logic [11:0] mv_scale_y;
    logic [11:0] mv_scale_x;
    logic [15:0] stride;
    logic [LambdaWidth-1:0] lambda;
    logic [4:0] refine_y;
    logic [6:0] refine_x;
    logic [4:0] range_y;
    logic [6:0] range_x;
    logic [11:0] height;
    logic [12:0] width;
    logic [7:0] group;
    logic [3:0] gop_level;
    logic [2:0] gop_log2;
    logic [1:0] refs_b;
    logic [1:0] refs_a;
    logic [7:0] pred_enable;
    logic depth10;
    logic frac_enable;
    logic merged;
    logic pairing;
    logic level_cplus;
    logic pair;
    logic [1:0] layer;
  } job_t;

  // One job table entry as seen by the other units
  typedef struct packed {
    logic valid;
    logic runnable;
    logic started;
    logic done;
    logic failed;
    ring_index_t ring_index;
    ring_index_t [NumJobSearches-1:0] spatial_source_index;
    ring_index_t [NumJobSearches-1:0] temporal_source_index;
    logic [NumJobSearches-1:0] present;
    logic [NumJobSearches-1:0] spatial_needed;
    logic [NumJobSearches-1:0] temporal_needed;
    pass_plan_t plan;
    job_t job;
  } job_entry_t;

  // Register state that the engines use
  typedef struct packed {
    logic [CostTableEntries-1:0][TableWidth-1:0] cost_table;
    logic [NumTaps-1:0][TapWidth-1:0] taps;
    logic [3:0] filter_shift;
    logic [3:0] filter_length;
  } engine_cfg_t;

  // Read requests and beats between rdma and its clients
  typedef struct packed {
    addr_t addr;
    slot_t slot;
    read_tag_t tag;
  } read_req_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [1:0] beat;
    read_tag_t tag;
    logic error;
    logic [1:0] resp;
  } read_beat_t;

  // Window port reads, in ring coordinates
  typedef struct packed {
    window_id_t window;
    logic chained;
    logic [7:0] col;
    logic [6:0] row;
  } window_read_t;

  typedef pixel_t [ImeRegionRows-1:0][ImeRegionCols-1:0] ime_region_t;
  typedef pixel_t [FmeRegionRows-1:0][FmeRegionCols-1:0] fme_region_t;

  // Chroma samples: one CbCr pair, Cb at the even byte in memory
  typedef struct packed {
    pixel_t cr;
    pixel_t cb;
  } pair_t;
  typedef pair_t [ChromaBlockSize-1:0][ChromaBlockSize-1:0] chroma_block_t;

  // Chroma copy reads, in ring coordinates of pairs and chroma rows
  typedef struct packed {
    window_id_t window;
    logic chained;
    logic [6:0] col;
    logic [5:0] row;
  } chroma_read_t;

  typedef pair_t [ChromaRegionRows-1:0][ChromaRegionCols-1:0] chroma_region_t;

  // Chroma filter registers: signed taps of offsets -1 to 2 for each phase, one shift
  typedef struct packed {
    logic [ChromaPhases-1:0][ChromaTaps-1:0][TapWidth-1:0] taps;
    logic [ChromaShiftWidth-1:0] shift;
  } chroma_filter_t;

  // Stripe predictor request, sched to mvp
  typedef struct packed {
    slot_t slot;
    logic picture;
    logic [PassSearches-1:0] member_valid;
    job_search_t [PassSearches-1:0] member_search;
    search_source_t [PassSearches-1:0] member_source;
    block_coord_t row0;
    logic two_rows;
    logic first;
    logic last;
  } stripe_req_t;

  // Window centres of one stripe, mvp to sched, integer pel
  typedef struct packed {
    slot_t slot;
    logic [PassSearches-1:0] member_valid;
    mv_t [PassSearches-1:0] member_center;
  } stripe_center_t;

  // Window fill command of one stripe, sched to swm
  typedef struct packed {
    slot_t slot;
    window_id_t window;
    logic chained;
    addr_t ref_base;
    logic [15:0] stride;
    logic [12:0] width;
    logic [11:0] height;
    pel_coord_t tile_col0;
    logic [8:0] num_cols;
    pel_coord_t row0;
    logic [6:0] num_rows;
    stripe_number_t stripe;
    logic depth10;
  } window_cmd_t;

  // Current block fetch, sched to cur
  typedef struct packed {
    slot_t slot;
    logic picture;
    block_coord_t bx;
    block_coord_t by;
    logic depth10;
  } cur_cmd_t;

  // One search as issued by sched
  typedef struct packed {
    slot_t slot;
    search_id_t search;
    ref_index_t index;
    member_t member;
    pass_id_t pass;
    logic pass_last;
    logic bi_hold;
    line_addr_t record_addr;
    block_coord_t bx;
    block_coord_t by;
    window_id_t window;
    logic chained;
    seq_t seq_left;
    seq_t seq_right;
    pel_coord_t win_x0;
    pel_coord_t win_y0;
    mv_t center;
    logic cur_new;
    logic release_valid;
    seq_t release_seq;
    logic bi_pair;
    logic [15:0] block_index;
    logic row_end;
    block_coord_t rows_done;
    logic depth10;
    logic first;
    logic last;
  } search_t;

  // Search with its predictors, mvp to ime
  typedef struct packed {
    search_t search;
    logic [NumPredictors-1:0] pred_valid;
    mv_t [NumPredictors-1:0] pred;
    mv_t cost_pred;
  } ime_cmd_t;

  // Integer results, ime to fme
  typedef struct packed {
    search_t search;
    mv_t cost_pred;
    mv_t [NumPartitions-1:0] best;
    cost_t [NumPartitions-1:0] cost;
    block_t cur;
  } ime_result_t;

  // Quarter-pel results and the 16x16 prediction, fme to bip
  typedef struct packed {
    search_t search;
    mv_t cost_pred;
    mv_t [NumPartitions-1:0] best;
    cost_t [NumPartitions-1:0] cost;
    block_t cur;
    block_t pred;
  } fme_result_t;

  // Packed record and its bookkeeping, bip to wdma
  typedef struct packed {
    slot_t slot;
    search_id_t search;
    ref_index_t index;
    pass_id_t pass;
    logic pass_last;
    addr_t addr;
    logic [RecordBits-1:0] data;
    cost_t cost16;
    logic bi_valid;
    cost_t bi_cost;
    logic row_end;
    block_coord_t rows_done;
    logic last;
  } record_t;

  // 16x16 SADs of four adjacent region candidates, ime to agg. Every beat of a
  // block's refinement region carries the block, its region and its cost predictor.
  typedef struct packed {
    slot_t slot;
    search_id_t search;
    member_t member;
    line_addr_t record_addr;
    block_coord_t bx;
    block_coord_t by;
    logic job_last;
    logic pass_last;
    mv_t cost_pred;
    mv_t region;
    logic [6:0] refine_x;
    logic [4:0] refine_y;
    mv_t vector;
    logic [3:0] lanes;
    logic first;
    logic last;
    sad16_t [3:0] sad;
  } sad_beat_t;

  // Area record, agg to wdma
  typedef struct packed {
    slot_t slot;
    addr_t addr;
    logic [RecordBits-1:0] data;
    logic last;
  } area_record_t;

  // Completion entry write, ctl to wdma
  typedef struct packed {
    addr_t addr;
    logic [CompletionBits-1:0] data;
  } completion_write_t;

  // Job finished at the write port, wdma to ctl
  typedef struct packed {
    slot_t slot;
    logic write_error;
    logic [NumSearches-1:0][31:0] cost_sum;
    logic [1:0][31:0] bi_cost_sum;
  } job_done_t;

  // AXI4 master, 128-bit data
  typedef struct packed {
    logic [MaxIdWidth-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrobeWidth-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [MaxIdWidth-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [MaxIdWidth-1:0] id;
    logic [DataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    axi_b_t b;
    logic ar_ready;
    logic r_valid;
    axi_r_t r;
  } axi_rsp_t;

  // AXI4-Lite slave, 32-bit data
  typedef struct packed {
    logic [LiteAddrWidth-1:0] aw_addr;
    logic [2:0] aw_prot;
    logic aw_valid;
    logic [31:0] w_data;
    logic [3:0] w_strb;
    logic w_valid;
    logic b_ready;
    logic [LiteAddrWidth-1:0] ar_addr;
    logic [2:0] ar_prot;
    logic ar_valid;
    logic r_ready;
  } lite_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    logic [31:0] r_data;
    logic [1:0] r_resp;
    logic r_valid;
  } lite_rsp_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // Table entry of search (s, index), index 1 to 3: entries go by index, then s
  function automatic table_entry_t table_entry(logic [NumSearches-1:0][1:0] more_refs,
                                               search_id_t s, ref_index_t index);
    table_entry_t entry;
    entry = '0;
    for (int i = 1; i < NumRefIndexes; i++) begin
      for (int t = 0; t < NumSearches; t++) begin
        if ((i < int'(index) || (i == int'(index) && t < int'(s))) && int'(more_refs[t]) >= i) begin
          entry = entry + 1'b1;
        end
      end
    end
    return entry;
  endfunction

  // Ordering key of a candidate: cost, then |vx| + |vy|, then vy, then vx.
  // The signs are flipped so that one unsigned compare orders the key.
  localparam int unsigned KeyWidth = CostWidth + MagWidth + 2 * MvWidth;
  typedef logic [KeyWidth-1:0] cand_key_t;

  function automatic logic [MagWidth-1:0] mv_magnitude(mv_t mv);
    logic [MvWidth-1:0] abs_x;
    logic [MvWidth-1:0] abs_y;
    abs_x = mv.x[MvWidth-1] ? MvWidth'(-mv.x) : MvWidth'(mv.x);
    abs_y = mv.y[MvWidth-1] ? MvWidth'(-mv.y) : MvWidth'(mv.y);
    return MagWidth'(abs_x) + MagWidth'(abs_y);
  endfunction

  function automatic cand_key_t make_key(cost_t cost, logic [MagWidth-1:0] magnitude, mv_t mv);
    return {cost, magnitude, ~mv.y[MvWidth-1], mv.y[MvWidth-2:0], ~mv.x[MvWidth-1],
            mv.x[MvWidth-2:0]};
  endfunction

  // Vector cost from the per-job table of lambda times entry
  function automatic logic [5:0] cost_index(mv_comp_t mv, mv_comp_t pred);
    logic signed [MvWidth:0] diff;
    logic [MvWidth:0] abs_diff;
    diff = (MvWidth + 1)'(mv) - (MvWidth + 1)'(pred);
    abs_diff = diff[MvWidth] ? (MvWidth + 1)'(-diff) : (MvWidth + 1)'(diff);
    return (abs_diff > 63) ? 6'd63 : abs_diff[5:0];
  endfunction

  function automatic cost_t vector_cost(lambda_cost_t cost_x, lambda_cost_t cost_y);
    logic [LambdaCostWidth:0] sum;
    sum = (LambdaCostWidth + 1)'(cost_x) + (LambdaCostWidth + 1)'(cost_y) + 'd8;
    return CostWidth'(sum >> 4);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
