// Predictors and window centres. The stripe engine takes one stripe request at a
// time: for each valid member, in member order, it reads the source records named
// by the member's source fields, scales their vectors into the member's part of the
// stripe's buffer, sums the primary predictors of the stripe's blocks and answers
// with the clamped centre of every member. Searches then read the buffer by member to
// pick up their rounded and clamped predictors (wme_mvp_search), and the buffer is
// freed after the stripe's last search.
module wme_mvp #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_i,

    // Stripe predictors and centres
    input  logic                    stripe_req_valid_i,
    output logic                    stripe_req_ready_o,
    input  wme_pkg::stripe_req_t    stripe_req_i,
    output logic                    stripe_center_valid_o,
    input  logic                    stripe_center_ready_i,
    output wme_pkg::stripe_center_t stripe_center_o,

    // Searches from sched, with predictors to ime
    input  logic              search_valid_i,
    output logic              search_ready_o,
    input  wme_pkg::search_t  search_i,
    output logic              ime_cmd_valid_o,
    input  logic              ime_cmd_ready_i,
    output wme_pkg::ime_cmd_t ime_cmd_o,

    // Source record reads through rdma
    output logic                read_req_valid_o,
    input  logic                read_req_ready_i,
    output wme_pkg::read_req_t  read_req_o,
    input  logic                read_beat_valid_i,
    input  wme_pkg::read_beat_t read_beat_i,

    input  logic abort_i,
    output logic idle_o
);

  import wme_pkg::*;
  import wme_mvp_pkg::*;

  localparam int unsigned ColWidth = $clog2(Cfg.SourceRowBlocks);
  localparam int unsigned BxWidth = $clog2(Cfg.MaxWidth / BlockSize);
  localparam int unsigned SpatialDepth = PassSearches * SourceRows * Cfg.SourceRowBlocks;
  localparam int unsigned TemporalDepth = PassSearches * StripeRows * (Cfg.MaxWidth / BlockSize);
  localparam int unsigned SpatialAddrWidth = $clog2(SpatialDepth);
  localparam int unsigned TemporalAddrWidth = $clog2(TemporalDepth);
  localparam int unsigned LineShift = $clog2(TileBytes);
  localparam int unsigned RowProductWidth = 17;
  localparam int unsigned PosProductWidth = 28;
  localparam int unsigned PosShift = 20;

  typedef logic [SpatialAddrWidth-1:0] spatial_addr_t;
  typedef logic [TemporalAddrWidth-1:0] temporal_addr_t;
  typedef logic [PosProductWidth-1:0] pos_product_t;

  typedef enum logic [4:0] {
    StIdle,
    StDivide,
    StGeometry,
    StBounds,
    StSearch,
    StScale,
    StRowMultiply,
    StRowAddress,
    StIssue,
    StDrain,
    StPassStart,
    StPass,
    StPassFlush,
    StMultiply,
    StRound,
    StClamp,
    StRespond
  } state_e;

  typedef enum logic [1:0] {
    BufFree,
    BufFilling,
    BufReady
  } buffer_state_e;

  function automatic member_t lowest_member(logic [PassSearches-1:0] mask);
    member_t index;
    index = '0;
    for (int m = PassSearches - 1; m >= 0; m--) if (mask[m]) index = member_t'(m);
    return index;
  endfunction

  function automatic member_t highest_member(logic [PassSearches-1:0] mask);
    member_t index;
    index = '0;
    for (int m = 0; m < PassSearches; m++) if (mask[m]) index = member_t'(m);
    return index;
  endfunction

  state_e state_q;

  // Stripe and job
  /* verilator lint_off UNUSEDSIGNAL */  // only some job fields and stripe flags are used
  stripe_req_t stripe_q;
  job_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [8:0] blocks_x;
  logic [8:0] src_last_x;
  logic [7:0] src_last_y;
  logic spatial_enable;
  logic temporal_enable;

  assign job = job_table_i[stripe_q.slot].job;
  assign blocks_x = 9'((job.width + 13'd15) >> 4);
  assign src_last_x = job.src_blocks_x - 9'd1;
  assign src_last_y = job.src_blocks_y - 8'd1;
  assign spatial_enable = |job.pred_enable[PredSpatialDown:PredSpatial];
  assign temporal_enable = job.pred_enable[PredTemporal];

  // Buffers
  logic [BufferIndexWidth-1:0] fill_ptr_q;
  buffer_state_e [Buffers-1:0] buffer_state_q;
  buffer_meta_t [Buffers-1:0] buffer_meta_q;
  logic release_valid;
  logic [BufferIndexWidth-1:0] release_buffer;

  logic stripe_accept;
  logic respond_done;

  assign stripe_req_ready_o = !abort_i && (state_q == StIdle) &&
      (buffer_state_q[fill_ptr_q] == BufFree);
  assign stripe_accept = stripe_req_valid_i && stripe_req_ready_o;
  assign respond_done = (state_q == StRespond) && stripe_center_ready_i;

  // Reciprocal of the block count per job slot
  logic [JobSlots-1:0][RecipWidth-1:0] recip_q;
  logic [JobSlots-1:0] recip_valid_q;
  ring_index_t [JobSlots-1:0] recip_job_q;
  logic recip_stale;
  logic [RecipWidth-2:0] quotient_q;
  logic [9:0] remainder_q;
  logic [4:0] divide_count_q;
  logic [10:0] remainder_shifted;
  logic divide_bit;

  // A slot's reciprocal is redone for the first stripe of a job, also when the
  // slot holds another ring entry than it was computed for
  assign recip_stale = stripe_req_i.first || !recip_valid_q[stripe_req_i.slot] ||
      (recip_job_q[stripe_req_i.slot] != job_table_i[stripe_req_i.slot].ring_index);

  // Shift-subtract division of 2^24 by the blocks per row
  assign divide_bit = (divide_count_q == 5'(RecipWidth - 1));
  assign remainder_shifted = {remainder_q, divide_bit};

  // Stripe geometry
  pos_product_t sby_product_q[StripeRows];
  pos_product_t sbx_product_q;
  logic [7:0] sby_q[StripeRows];
  logic [7:0] row_low_q;
  logic [7:0] row_high_q;
  logic [ColWidth-1:0] col_high_q;
  mv_comp_t bound_x_low_q;
  mv_comp_t bound_x_high_q;
  mv_comp_t bound_y_low_q;
  mv_comp_t bound_y_high_q;

  logic [7:0] sby_raw[StripeRows];
  logic [7:0] sby_clamped[StripeRows];
  logic [7:0] sbx_raw;
  logic [7:0] sbx_high;
  logic [11:0] stripe_y0;
  logic [11:0] stripe_bottom;
  logic [3:0] width_remainder;
  logic [6:0] reach_left;
  logic [7:0] reach_right;
  logic [11:0] reach_up;
  logic [11:0] reach_down;

  for (genvar row = 0; row < StripeRows; row++) begin : gen_sby
    assign sby_raw[row] = 8'(sby_product_q[row] >> PosShift);
    assign sby_clamped[row] = (sby_raw[row] > src_last_y) ? src_last_y : sby_raw[row];
  end
  assign sbx_raw = 8'(sbx_product_q >> PosShift);
  assign sbx_high = (9'(sbx_raw) > src_last_x) ? 8'(src_last_x) : sbx_raw;
  assign stripe_y0 = {stripe_q.row0, 4'd0};
  assign stripe_bottom = stripe_y0 + (stripe_q.two_rows ? 12'd31 : 12'd15) + 12'(job.range_y);

  // Centre bounds, each a multiple of the centre grid
  assign width_remainder = job.width[3:0] - 4'd1;
  assign reach_left = (job.range_x + 7'd15) & 7'h70;
  assign reach_right = ({4'd0, width_remainder} + {1'b0, job.range_x}) & 8'hF0;
  assign reach_up = stripe_bottom & 12'hFFC;
  assign reach_down = (job.height - 12'd1 - stripe_y0 + {7'd0, job.range_y}) & 12'hFFC;

  // Per-member scale of temporal vectors
  logic [PassSearches-1:0][ScaleWidth-1:0] temporal_scale_q;

  // Fetch sequencer
  logic [PassSearches-1:0] remaining_q;
  member_t member_q;
  search_source_t source;
  logic phase_temporal_q;
  logic [7:0] row_q;
  logic [ColWidth-1:0] col_q;
  logic [ColWidth-1:0] col_last_q;
  logic [RowProductWidth-1:0] row_product_q;
  addr_t issue_addr_q;
  logic [$clog2(ReadTags)-1:0] tag;
  logic tag_free;
  logic records_busy;
  logic issue_fire;
  logic issue_row_done;
  logic [1:0] issue_row_index;
  logic [7:0] temporal_row;

  assign source = stripe_q.member_source[member_q];
  assign temporal_row = stripe_q.row0 + row_q;
  assign issue_row_index = phase_temporal_q ? row_q[1:0] : 2'(row_q - sby_q[0] + 8'd1);
  assign read_req_valid_o = !abort_i && (state_q == StIssue) && tag_free;
  assign read_req_o.addr = issue_addr_q;
  assign read_req_o.slot = stripe_q.slot;
  assign read_req_o.tag = read_tag_t'(tag);
  assign issue_fire = read_req_valid_o && read_req_ready_i;
  assign issue_row_done = issue_fire && (col_q == col_last_q);

  // Centre pass
  logic pass_row_q;
  logic [BxWidth-1:0] pass_bx_q;
  pos_product_t pass_pos_q;
  logic [7:0] pass_sbx_raw;
  logic [ColWidth-1:0] pass_sbx;
  logic [1:0] pass_row_index;
  logic pass_read;
  logic pass_data_valid_q;
  logic pass_last;
  logic [4:0] multiply_count_q;
  mv_t [PassSearches-1:0] centers;
  mv_t pass_vector;
  mv_t spatial_pass_data;
  mv_t temporal_pass_data;

  assign pass_sbx_raw = 8'(pass_pos_q >> PosShift);
  assign pass_sbx = ColWidth'((9'(pass_sbx_raw) > src_last_x) ? 8'(src_last_x) : pass_sbx_raw);
  assign pass_row_index = 2'(sby_q[pass_row_q] - sby_q[0] + 8'd1);
  assign pass_read = (state_q == StPass);
  assign pass_last = (pass_bx_q == BxWidth'(blocks_x - 9'd1)) && (pass_row_q || !stripe_q.two_rows);

  // Main sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      stripe_q <= '0;
      recip_valid_q <= '0;
      divide_count_q <= '0;
      remaining_q <= '0;
      member_q <= '0;
      phase_temporal_q <= 1'b0;
      row_q <= '0;
      col_q <= '0;
      pass_row_q <= '0;
      pass_bx_q <= '0;
      multiply_count_q <= '0;
    end else if (abort_i) begin
      state_q <= StIdle;
      recip_valid_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (stripe_accept) begin
            stripe_q <= stripe_req_i;
            divide_count_q <= 5'(RecipWidth - 1);
            if (recip_stale) state_q <= StDivide;
            else state_q <= StGeometry;
          end
        end
        StDivide: begin
          divide_count_q <= divide_count_q - 5'd1;
          if (divide_count_q == '0) begin
            recip_valid_q[stripe_q.slot] <= 1'b1;
            state_q <= StGeometry;
          end
        end
        StGeometry: state_q <= StBounds;
        StBounds: begin
          remaining_q <= stripe_q.member_valid;
          state_q <= StSearch;
        end
        StSearch: begin
          if (remaining_q == '0) begin
            state_q <= StDrain;
          end else begin
            member_q <= lowest_member(remaining_q);
            remaining_q[lowest_member(remaining_q)] <= 1'b0;
            state_q <= StScale;
          end
        end
        StScale: begin
          phase_temporal_q <= temporal_enable;
          row_q <= temporal_enable ? 8'd0 : row_low_q;
          state_q <= (temporal_enable || spatial_enable) ? StRowMultiply : StSearch;
        end
        StRowMultiply: state_q <= StRowAddress;
        StRowAddress: begin
          col_q   <= '0;
          state_q <= StIssue;
        end
        StIssue: begin
          if (issue_fire) col_q <= col_q + 1'b1;
          if (issue_row_done) begin
            if (phase_temporal_q && row_q == 8'd0 && stripe_q.two_rows) begin
              row_q   <= 8'd1;
              state_q <= StRowMultiply;
            end else if (phase_temporal_q && spatial_enable) begin
              phase_temporal_q <= 1'b0;
              row_q <= row_low_q;
              state_q <= StRowMultiply;
            end else if (!phase_temporal_q && row_q != row_high_q) begin
              row_q   <= row_q + 8'd1;
              state_q <= StRowMultiply;
            end else begin
              state_q <= StSearch;
            end
          end
        end
        StDrain: begin
          if (!records_busy) begin
            remaining_q <= stripe_q.member_valid;
            state_q <= StPassStart;
          end
        end
        StPassStart: begin
          if (remaining_q == '0) begin
            state_q <= StRespond;
          end else begin
            member_q <= lowest_member(remaining_q);
            remaining_q[lowest_member(remaining_q)] <= 1'b0;
            pass_row_q <= '0;
            pass_bx_q <= '0;
            state_q <= StPass;
          end
        end
        StPass: begin
          if (pass_last) begin
            state_q <= StPassFlush;
          end else if (pass_bx_q == BxWidth'(blocks_x - 9'd1)) begin
            pass_bx_q  <= '0;
            pass_row_q <= 1'b1;
          end else begin
            pass_bx_q <= pass_bx_q + 1'b1;
          end
        end
        StPassFlush: begin
          if (!pass_data_valid_q) begin
            multiply_count_q <= 5'(RecipWidth - 1);
            state_q <= StMultiply;
          end
        end
        StMultiply: begin
          multiply_count_q <= multiply_count_q - 5'd1;
          if (multiply_count_q == '0) state_q <= StRound;
        end
        StRound: state_q <= StClamp;
        StClamp: state_q <= StPassStart;
        StRespond: if (stripe_center_ready_i) state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  // Divider datapath
  always_ff @(posedge clk_i) begin
    if (stripe_accept) begin
      remainder_q <= '0;
      quotient_q  <= '0;
    end else if (state_q == StDivide) begin
      if (remainder_shifted >= 11'(blocks_x)) begin
        remainder_q <= 10'(remainder_shifted - 11'(blocks_x));
        quotient_q  <= {quotient_q[RecipWidth-3:0], 1'b1};
      end else begin
        remainder_q <= remainder_shifted[9:0];
        quotient_q  <= {quotient_q[RecipWidth-3:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StDivide && divide_count_q == '0) begin
      recip_q[stripe_q.slot] <= (remainder_shifted >= 11'(blocks_x)) ?
          {quotient_q, 1'b1} : {quotient_q, 1'b0};
      recip_job_q[stripe_q.slot] <= job_table_i[stripe_q.slot].ring_index;
    end
  end

  // Geometry datapath
  always_ff @(posedge clk_i) begin
    if (state_q == StGeometry) begin
      for (int row = 0; row < StripeRows; row++) begin
        sby_product_q[row] <= PosProductWidth'({stripe_q.row0 + 8'(row), 4'd8}) *
            PosProductWidth'(job.pos_scale_y);
      end
      sbx_product_q <= PosProductWidth'({blocks_x - 9'd1, 4'd8}) * PosProductWidth'(job.pos_scale_x);
    end
    if (state_q == StBounds) begin
      sby_q[0] <= sby_clamped[0];
      sby_q[1] <= stripe_q.two_rows ? sby_clamped[1] : sby_clamped[0];
      row_low_q <= (job.pred_enable[PredSpatialUp] && sby_clamped[0] != '0) ?
          sby_clamped[0] - 8'd1 : sby_clamped[0];
      if (!stripe_q.two_rows) begin
        row_high_q <= (job.pred_enable[PredSpatialDown] && sby_clamped[0] != src_last_y) ?
            sby_clamped[0] + 8'd1 : sby_clamped[0];
      end else begin
        row_high_q <= (job.pred_enable[PredSpatialDown] && sby_clamped[1] != src_last_y) ?
            sby_clamped[1] + 8'd1 : sby_clamped[1];
      end
      col_high_q <= ColWidth'((job.pred_enable[PredSpatialRight] && 9'(sbx_high) != src_last_x) ?
          sbx_high + 8'd1 : sbx_high);
      bound_x_low_q <= -MvWidth'(reach_left);
      bound_x_high_q <= MvWidth'(reach_right);
      bound_y_low_q <= -MvWidth'(reach_up);
      bound_y_high_q <= MvWidth'(reach_down);
    end
  end

  // Temporal scale f per member
  always_ff @(posedge clk_i) begin
    if (state_q == StScale) begin
      temporal_scale_q[member_q] <= temporal_factor(source.dist_cur, source.dist_src);
    end
  end

  // Row address: base plus row times row length, both in 64-byte units
  always_ff @(posedge clk_i) begin
    if (state_q == StRowMultiply) begin
      row_product_q <= phase_temporal_q ?
          RowProductWidth'(temporal_row) * RowProductWidth'(blocks_x) :
          RowProductWidth'(row_q) * RowProductWidth'(job.src_blocks_x);
      col_last_q <= phase_temporal_q ? ColWidth'(blocks_x - 9'd1) : col_high_q;
    end
    if (state_q == StRowAddress) begin
      issue_addr_q <= (AddrWidth'(phase_temporal_q ? source.temporal_addr : source.spatial_addr) +
                       AddrWidth'(row_product_q)) << LineShift;
    end else if (issue_fire) begin
      issue_addr_q <= issue_addr_q + AddrWidth'(TileBytes);
    end
  end

  // Reads in flight and vector scaling
  dest_t issue_dest;
  logic  write_valid;
  dest_t write_dest;
  mv_t   write_vector;

  assign issue_dest.temporal = phase_temporal_q;
  assign issue_dest.member = member_q;
  assign issue_dest.row = issue_row_index;
  assign issue_dest.col = DestColWidth'(col_q);

  wme_mvp_records #(
      .Tags(ReadTags)
  ) u_records (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_i),
      .issue_i(issue_fire),
      .issue_dest_i(issue_dest),
      .tag_o(tag),
      .tag_free_o(tag_free),
      .beat_valid_i(read_beat_valid_i),
      .beat_i(read_beat_i),
      .spatial_scale_x_i(ScaleWidth'({1'b0, job.mv_scale_x})),
      .spatial_scale_y_i(ScaleWidth'({1'b0, job.mv_scale_y})),
      .temporal_scale_i(temporal_scale_q),
      .write_valid_o(write_valid),
      .write_dest_o(write_dest),
      .write_vector_o(write_vector),
      .busy_o(records_busy)
  );

  // Pass counters, reads and sums
  always_ff @(posedge clk_i) begin
    if (state_q == StPassStart) begin
      pass_pos_q <= PosProductWidth'({job.pos_scale_x, 3'b000});
    end else if (pass_read) begin
      if (pass_bx_q == BxWidth'(blocks_x - 9'd1)) begin
        pass_pos_q <= PosProductWidth'({job.pos_scale_x, 3'b000});
      end else begin
        pass_pos_q <= pass_pos_q + PosProductWidth'({job.pos_scale_x, 4'b0000});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_data_valid_q <= 1'b0;
    end else begin
      pass_data_valid_q <= pass_read && !abort_i;
    end
  end

  assign pass_vector = job.pred_enable[PredSpatial] ? spatial_pass_data :
      job.pred_enable[PredTemporal] ? temporal_pass_data : '0;

  wme_mvp_center u_center (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(state_q == StPassStart),
      .add_i(pass_data_valid_q),
      .vector_i(pass_vector),
      .load_i(state_q == StPassFlush),
      .multiplier_i(stripe_q.two_rows ? (recip_q[stripe_q.slot] >> 1) : recip_q[stripe_q.slot]),
      .step_i(state_q == StMultiply),
      .round_i(state_q == StRound),
      .clamp_i(state_q == StClamp),
      .member_i(member_q),
      .bound_x_low_i(bound_x_low_q),
      .bound_x_high_i(bound_x_high_q),
      .bound_y_low_i(bound_y_low_q),
      .bound_y_high_i(bound_y_high_q),
      .reset_centers_i(stripe_accept),
      .centers_o(centers)
  );

  assign stripe_center_valid_o = (state_q == StRespond) && !abort_i;
  assign stripe_center_o.slot = stripe_q.slot;
  assign stripe_center_o.member_valid = stripe_q.member_valid;
  assign stripe_center_o.member_center = centers;

  // Buffer states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q <= '0;
      buffer_state_q <= {Buffers{BufFree}};
    end else if (abort_i) begin
      fill_ptr_q <= '0;
      buffer_state_q <= {Buffers{BufFree}};
    end else begin
      if (stripe_accept && stripe_req_i.member_valid != '0) begin
        buffer_state_q[fill_ptr_q] <= BufFilling;
      end
      if (respond_done && stripe_q.member_valid != '0) begin
        buffer_state_q[fill_ptr_q] <= BufReady;
        fill_ptr_q <= fill_ptr_q + 1'b1;
      end
      if (release_valid) buffer_state_q[release_buffer] <= BufFree;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stripe_accept) begin
      buffer_meta_q[fill_ptr_q].slot <= stripe_req_i.slot;
      buffer_meta_q[fill_ptr_q].row0 <= stripe_req_i.row0;
      buffer_meta_q[fill_ptr_q].two_rows <= stripe_req_i.two_rows;
      buffer_meta_q[fill_ptr_q].member_valid <= stripe_req_i.member_valid;
      buffer_meta_q[fill_ptr_q].last_member <= highest_member(stripe_req_i.member_valid);
    end
    if (state_q == StBounds) begin
      buffer_meta_q[fill_ptr_q].sby[0] <= sby_clamped[0];
      buffer_meta_q[fill_ptr_q].sby[1] <= stripe_q.two_rows ? sby_clamped[1] : sby_clamped[0];
    end
  end

  // Search path
  logic [Buffers-1:0] buffer_ready;
  logic [Buffers-1:0] search_spatial_read;
  spatial_addr_t search_spatial_addr;
  logic [Buffers-1:0] search_temporal_read;
  temporal_addr_t search_temporal_addr;
  mv_t [Buffers-1:0] spatial_data;
  mv_t [Buffers-1:0] temporal_data;
  logic search_idle;

  for (genvar b = 0; b < Buffers; b++) begin : gen_buffer_ready
    assign buffer_ready[b] = (buffer_state_q[b] == BufReady);
  end

  wme_mvp_search #(
      .Cfg(Cfg)
  ) u_search (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table_i),
      .search_valid_i(search_valid_i),
      .search_ready_o(search_ready_o),
      .search_i(search_i),
      .ime_cmd_valid_o(ime_cmd_valid_o),
      .ime_cmd_ready_i(ime_cmd_ready_i),
      .ime_cmd_o(ime_cmd_o),
      .buffer_ready_i(buffer_ready),
      .buffer_meta_i(buffer_meta_q),
      .spatial_read_o(search_spatial_read),
      .spatial_addr_o(search_spatial_addr),
      .spatial_data_i(spatial_data),
      .temporal_read_o(search_temporal_read),
      .temporal_addr_o(search_temporal_addr),
      .temporal_data_i(temporal_data),
      .release_valid_o(release_valid),
      .release_buffer_o(release_buffer),
      .abort_i(abort_i),
      .idle_o(search_idle)
  );

  // Vector buffers
  spatial_addr_t  pass_spatial_addr;
  temporal_addr_t pass_temporal_addr;

  assign pass_spatial_addr  = SpatialAddrWidth'({member_q, pass_row_index, pass_sbx});
  assign pass_temporal_addr = TemporalAddrWidth'({member_q, pass_row_q, pass_bx_q});

  wme_mvp_buffers #(
      .Cfg(Cfg)
  ) u_buffers (
      .clk_i(clk_i),
      .abort_i(abort_i),
      .fill_ptr_i(fill_ptr_q),
      .buffer_ready_i(buffer_ready),
      .write_valid_i(write_valid),
      .write_dest_i(write_dest),
      .write_vector_i(write_vector),
      .pass_read_i(pass_read),
      .pass_spatial_addr_i(pass_spatial_addr),
      .pass_temporal_addr_i(pass_temporal_addr),
      .pass_spatial_data_o(spatial_pass_data),
      .pass_temporal_data_o(temporal_pass_data),
      .search_spatial_read_i(search_spatial_read),
      .search_spatial_addr_i(search_spatial_addr),
      .search_temporal_read_i(search_temporal_read),
      .search_temporal_addr_i(search_temporal_addr),
      .spatial_data_o(spatial_data),
      .temporal_data_o(temporal_data)
  );

  assign idle_o = (state_q == StIdle) && !records_busy && search_idle &&
      (buffer_state_q == {Buffers{BufFree}});

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || abort_i); read_req_stable :
  assert property (read_req_valid_o && !read_req_ready_i |=> read_req_valid_o && $stable(
      read_req_o
  ));
  center_stable :
  assert property (stripe_center_valid_o && !stripe_center_ready_i |=> stripe_center_valid_o &&
                   $stable(
      stripe_center_o
  ));
  stripe_req_known :
  assert property (stripe_req_valid_i |-> !$isunknown(stripe_req_i));
  buffer_filled_when_free :
  assert property (stripe_accept |-> buffer_state_q[fill_ptr_q] == BufFree);
  release_only_ready :
  assert property (release_valid |-> buffer_state_q[release_buffer] == BufReady);
  write_only_while_filling :
  assert property (write_valid |-> buffer_state_q[fill_ptr_q] == BufFilling);
  source_row_in_buffer :
  assert property (issue_fire && !phase_temporal_q |->
                   (row_q + 8'd1 >= sby_q[0]) && (row_q <= sby_q[0] + 8'd2));
  source_rows_adjacent :
  assert property (state_q == StSearch |-> sby_q[1] - sby_q[0] <= 8'd1);
  for (genvar b = 0; b < Buffers; b++) begin : gen_buffer_checks
    search_reads_own_buffer :
    assert property ((search_spatial_read[b] || search_temporal_read[b]) |->
                     buffer_state_q[b] == BufReady);
  end
  for (genvar m = 0; m < PassSearches; m++) begin : gen_center_checks
    center_inside_bounds :
    assert property (stripe_center_valid_o && stripe_q.member_valid[m] |->
                     (centers[m].x >= bound_x_low_q) && (centers[m].x <= bound_x_high_q) &&
                     (centers[m].y >= bound_y_low_q) && (centers[m].y <= bound_y_high_q));
    center_on_grid :
    assert property (stripe_center_valid_o |->
                     (centers[m].x[3:0] == '0) && (centers[m].y[1:0] == '0));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
