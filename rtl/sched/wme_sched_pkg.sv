// Types shared by the job walker and its stages
package wme_sched_pkg;

  import wme_pkg::*;

  localparam int unsigned NumSources = 2;
  localparam int unsigned NumProducers = NumSearches * NumSources;
  localparam int unsigned NumContexts = 2;
  localparam int unsigned ColWidth = 9;
  localparam int unsigned StripeCountWidth = 10;
  localparam int unsigned StripeSearchWidth = 12;
  localparam int unsigned OwedWidth = 16;

  typedef logic [ColWidth-1:0] col_count_t;
  typedef logic [1:0] window_index_t;
  typedef logic [StripeSearchWidth-1:0] stripe_searches_t;
  typedef logic ctx_id_t;

  // Searches and windows of one walk
  typedef struct packed {
    logic [NumSearches-1:0] mask;
    logic picture;
    logic chained;
    logic [2:0] num_windows;
    search_id_t [NumSearches-1:0] window_search;
    logic [NumSearches-1:0] window_shared;
    search_id_t [NumSearches-1:0] window_partner;
    window_index_t [NumSearches-1:0] search_window;
    logic [NumSearches-1:0] cur_new;
    logic [NumSearches-1:0] bi_pair;
    logic [NumSearches-1:0] release_last;
    search_id_t first_search;
    search_id_t last_search;
    logic has_picture_a;
    logic has_picture_b;
    stripe_searches_t row_searches;
  } walk_plan_t;

  // Producer of one search and source
  typedef struct packed {
    logic needed;
    logic temporal;
    search_id_t search;
    logic found;
    slot_t slot;
    ring_index_t index;
  } producer_t;

  // Job being walked
  typedef struct packed {
    slot_t slot;
    logic level_cplus;
    logic two_walks;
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
    line_addr_t [NumSearches-1:0] ref_addr;
    logic [15:0] pos_scale_y;
    logic [7:0] src_blocks_y;
    walk_plan_t [1:0] walk;
    producer_t [NumProducers-1:0] producer;
  } job_ctx_t;

  // One stripe of a walk
  typedef struct packed {
    ctx_id_t ctx_id;
    logic job_first;
    logic walk;
    block_coord_t row0;
    logic two_rows;
    logic walk_last;
    logic job_last;
  } stripe_info_t;

  // Window of one search in one stripe
  typedef struct packed {
    window_id_t ring;
    seq_t base;
    pel_coord_t tile_col0;
    pel_coord_t row0;
    mv_t center;
  } search_window_t;

  typedef struct packed {
    stripe_info_t info;
    search_window_t [NumSearches-1:0] search;
  } stripe_ctx_t;

  // Window command with the stripe bookkeeping of the stripe activity count
  typedef struct packed {
    window_cmd_t cmd;
    logic stripe_first;
    stripe_searches_t searches;
  } window_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */  // only the reference counts and pair flag matter
  function automatic logic search_present(job_t job, int unsigned s);
    if (s < 2) return (s % 2) < job.refs_a;
    return job.pair && ((s % 2) < job.refs_b);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Window assignment of a walk. Searches of picture B share the window of a picture A search
  // with the same reference when the job pairs them; every other search gets a window of its own.
  function automatic walk_plan_t plan_walk(logic [NumSearches-1:0] mask, logic share, logic wide,
                                           logic picture, line_addr_t [NumSearches-1:0] ref_addr,
                                           col_count_t bw);
    walk_plan_t plan;
    logic [NumSearches-1:0] taken;
    logic [2:0] windows;
    logic [2:0] searches;
    logic found;
    window_index_t window;

    plan = '0;
    taken = '0;
    windows = '0;
    searches = '0;
    plan.mask = mask;
    plan.picture = picture;
    plan.has_picture_a = |mask[1:0];
    plan.has_picture_b = |mask[3:2];

    for (int s = 0; s < NumSearches; s++) begin
      if (mask[s]) begin
        found  = 1'b0;
        window = '0;
        if (share && s >= 2) begin
          for (int a = 0; a < 2; a++) begin
            if (!found && mask[a] && !taken[a] && ref_addr[a] == ref_addr[s]) begin
              found = 1'b1;
              taken[a] = 1'b1;
              window = plan.search_window[a];
              plan.window_shared[window] = 1'b1;
              plan.window_partner[window] = search_id_t'(s);
            end
          end
        end
        if (!found) begin
          window = window_index_t'(windows);
          plan.window_search[window] = search_id_t'(s);
          windows = windows + 1'b1;
        end
        plan.search_window[s] = window;
        searches = searches + 1'b1;
      end
    end
    plan.num_windows = windows;
    plan.chained = wide && (windows <= 3'd2);

    // Per-search flags
    for (int s = 0; s < NumSearches; s++) begin
      plan.cur_new[s] = mask[s] && ((s % 2 == 0) || !mask[s^1]);
      plan.bi_pair[s] = mask[s] && (s % 2 == 1) && mask[s^1];
      plan.release_last[s] = mask[s];
      for (int later = s + 1; later < NumSearches; later++) begin
        if (mask[later] && plan.search_window[later] == plan.search_window[s]) begin
          plan.release_last[s] = 1'b0;
        end
      end
    end
    for (int s = NumSearches - 1; s >= 0; s--) begin
      if (mask[s]) plan.first_search = search_id_t'(s);
    end
    for (int s = 0; s < NumSearches; s++) begin
      if (mask[s]) plan.last_search = search_id_t'(s);
    end

    unique case (searches)
      3'd1: plan.row_searches = stripe_searches_t'(bw);
      3'd2: plan.row_searches = stripe_searches_t'({bw, 1'b0});
      3'd3: plan.row_searches = stripe_searches_t'({bw, 1'b0}) + stripe_searches_t'(bw);
      default: plan.row_searches = stripe_searches_t'({bw, 2'b00});
    endcase
    return plan;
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
