// Types shared by the job walker and its stages
package wme_sched_pkg;

  import wme_pkg::*;

  localparam int unsigned NumSources = 2;
  localparam int unsigned NumProducers = PassSearches * NumSources;
  localparam int unsigned NumContexts = 2;
  localparam int unsigned ColWidth = 9;
  localparam int unsigned StripeCountWidth = 10;
  localparam int unsigned StripeSearchWidth = 13;
  localparam int unsigned OwedWidth = 16;
  localparam int unsigned MemberCountWidth = 4;
  localparam int unsigned CenterSumWidth = MvWidth + 3;
  localparam int unsigned RingSlots = WmeDefaultCfg.WindowSlots;

  typedef logic [ColWidth-1:0] col_count_t;
  typedef logic [1:0] window_index_t;
  typedef logic [StripeSearchWidth-1:0] stripe_searches_t;
  typedef logic [MemberCountWidth-1:0] member_count_t;
  typedef logic signed [CenterSumWidth-1:0] center_sum_t;
  typedef logic ctx_id_t;

  // Producer of one member and source
  typedef struct packed {
    logic needed;
    logic temporal;
    logic found;
    slot_t slot;
    ring_index_t index;
  } producer_t;

  // One pass of a job: its members in walk order, their windows and the job geometry
  typedef struct packed {
    slot_t slot;
    pass_id_t pass;
    logic job_first;
    logic job_last;
    logic level_cplus;
    logic depth10;
    logic [12:0] width;
    logic [11:0] height;
    logic [15:0] stride;
    col_count_t bw;
    col_count_t bw_last;
    block_coord_t bh;
    block_coord_t bh_last;
    block_coord_t bh_before_last;
    logic [2:0] rx_tiles;
    logic [3:0] span;
    col_count_t num_cols;
    logic [4:0] range_y;
    logic [6:0] rows_one;
    logic [6:0] rows_two;
    logic [15:0] pos_scale_y;
    logic [7:0] src_blocks_y;

    // Members
    logic [PassSearches-1:0] member_valid;
    job_search_t [PassSearches-1:0] member_search;
    member_t last_member;
    window_index_t [PassSearches-1:0] member_window;
    logic [PassSearches-1:0] cur_new;
    logic [PassSearches-1:0] bi_hold;
    logic [PassSearches-1:0] bi_pair;
    logic [PassSearches-1:0] release_last;
    line_addr_t [PassSearches-1:0] record_addr;
    search_source_t [PassSearches-1:0] source;
    logic picture;
    logic has_picture_a;
    logic has_picture_b;
    stripe_searches_t row_searches;

    // Windows
    logic [2:0] num_windows;
    logic chained;
    line_addr_t [NumWindows-1:0] window_ref;
    logic [NumWindows-1:0][PassSearches-1:0] window_members;
    member_count_t [NumWindows-1:0] window_count;

    producer_t [NumProducers-1:0] producer;
  } pass_ctx_t;

  // One stripe of a pass
  typedef struct packed {
    ctx_id_t ctx_id;
    logic job_first;
    block_coord_t row0;
    logic two_rows;
    logic pass_last;
    logic job_last;
  } stripe_info_t;

  // One window of a stripe
  typedef struct packed {
    window_id_t ring;
    seq_t base;
    pel_coord_t tile_col0;
    pel_coord_t row0;
    mv_t center;
  } stripe_window_t;

  typedef struct packed {
    stripe_info_t info;
    stripe_window_t [NumWindows-1:0] window;
  } stripe_ctx_t;

  // Window command with the stripe bookkeeping of the stripe activity count
  typedef struct packed {
    window_cmd_t cmd;
    logic stripe_first;
    stripe_searches_t searches;
  } window_entry_t;

  // Walk order of the searches k of a pass: picture, then reference index, then list
  function automatic logic [3:0] walk_position(job_search_t k);
    return {k[1], k[3:2], k[0]};
  endfunction

  function automatic job_search_t search_at(logic [3:0] position);
    return {position[2:1], position[3], position[0]};
  endfunction

  // Exact floor(value / divisor) for divisor 3, 5 or 7 and |value| below 2^17. The
  // reciprocal ceil(2^21 / divisor) is exact below 2^18; negative values divide their
  // complement, because floor(v / d) = ~floor(~v / d).
  localparam int unsigned RecipShift = 21;

  function automatic logic signed [17:0] floor_divide(logic signed [17:0] value,
                                                     logic [2:0] divisor);
    logic [17:0] magnitude;
    logic [19:0] recip;
    logic [37:0] product;
    logic [17:0] quotient;
    magnitude = value[17] ? ~value : value;
    unique case (divisor)
      3'd3: recip = 20'd699051;
      3'd5: recip = 20'd419431;
      default: recip = 20'd299594;
    endcase
    product = 38'(magnitude) * 38'(recip);
    quotient = 18'(product >> RecipShift);
    return value[17] ? ~quotient : quotient;
  endfunction

  // First ring of a stripe: the ring after the previous stripe's last one, rounded up to
  // an even ring for a chained walk
  function automatic window_id_t first_ring(logic chained, window_id_t next_ring);
    return chained ? window_id_t'({next_ring[1] ^ next_ring[0], 1'b0}) : next_ring;
  endfunction

  // Ring of window k of a walk whose first window is on ring first
  function automatic window_id_t ring_of(logic chained, window_id_t first, window_index_t window);
    return chained ? first + window_id_t'({window[0], 1'b0}) : first + window_id_t'(window);
  endfunction

  // Ring after the last one of a stripe; four windows wrap onto the first
  function automatic window_id_t ring_after(logic chained, window_id_t first,
                                            logic [1:0] num_windows);
    return chained ? first + window_id_t'({num_windows[0], 1'b0}) : first + num_windows;
  endfunction

endpackage
