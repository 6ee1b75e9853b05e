// Search path of the predictor unit. Each search locates its co-located source
// block, reads the five spatial vectors and the temporal vector of its block from
// its member's part of the stripe's buffer over five cycles, and rounds and clamps
// every predictor into the range around the search's own centre. Results queue in
// a small FIFO; a search enters the read stage only with a FIFO place reserved, so
// nothing behind the RAM read ever stalls.
module wme_mvp_search #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg,
    localparam int unsigned SpatialDepth = wme_pkg::PassSearches * wme_mvp_pkg::SourceRows *
        Cfg.SourceRowBlocks,
    localparam int unsigned TemporalDepth = wme_pkg::PassSearches * wme_mvp_pkg::StripeRows *
        (Cfg.MaxWidth / wme_pkg::BlockSize),
    localparam int unsigned SpatialAddrWidth = $clog2(SpatialDepth),
    localparam int unsigned TemporalAddrWidth = $clog2(TemporalDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    input wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_i,

    input  logic              search_valid_i,
    output logic              search_ready_o,
    input  wme_pkg::search_t  search_i,
    output logic              ime_cmd_valid_o,
    input  logic              ime_cmd_ready_i,
    output wme_pkg::ime_cmd_t ime_cmd_o,

    // Stripe buffers
    input logic                      [wme_mvp_pkg::Buffers-1:0] buffer_ready_i,
    input wme_mvp_pkg::buffer_meta_t [wme_mvp_pkg::Buffers-1:0] buffer_meta_i,

    output logic         [wme_mvp_pkg::Buffers-1:0] spatial_read_o,
    output logic         [    SpatialAddrWidth-1:0] spatial_addr_o,
    input  wme_pkg::mv_t [wme_mvp_pkg::Buffers-1:0] spatial_data_i,
    output logic         [wme_mvp_pkg::Buffers-1:0] temporal_read_o,
    output logic         [   TemporalAddrWidth-1:0] temporal_addr_o,
    input  wme_pkg::mv_t [wme_mvp_pkg::Buffers-1:0] temporal_data_i,

    output logic                                     release_valid_o,
    output logic [wme_mvp_pkg::BufferIndexWidth-1:0] release_buffer_o,

    input  logic abort_i,
    output logic idle_o
);

  import wme_pkg::*;
  import wme_mvp_pkg::*;

  localparam int unsigned ColWidth = $clog2(Cfg.SourceRowBlocks);
  localparam int unsigned BxWidth = $clog2(Cfg.MaxWidth / BlockSize);
  localparam int unsigned SpatialReads = 5;
  localparam int unsigned OutputDepth = 4;
  localparam int unsigned CreditWidth = $clog2(OutputDepth + 1);
  localparam int unsigned PosProductWidth = 28;
  localparam int unsigned PosShift = 20;
  localparam int unsigned RoundedWidth = MvWidth - 1;
  localparam int unsigned BoundWidth = MvWidth + 2;

  typedef logic [BufferIndexWidth-1:0] buffer_index_t;
  typedef logic [SpatialAddrWidth-1:0] spatial_addr_t;
  typedef logic signed [BoundWidth-1:0] bound_t;

  // Accept stage
  buffer_index_t read_ptr_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only some job and stripe fields are used
  buffer_meta_t meta;
  job_t accept_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [8:0] accept_blocks_x;
  logic stripe_last;
  logic accept;

  logic s0_valid_q;
  logic s0_ready;
  search_t s0_search_q;
  buffer_index_t s0_buffer_q;
  logic s0_row_q;
  logic s0_last_q;

  assign meta = buffer_meta_i[read_ptr_q];
  assign accept_job = job_table_i[search_i.slot].job;
  assign accept_blocks_x = 9'((accept_job.width + 13'd15) >> 4);
  assign stripe_last = (9'(search_i.bx) == accept_blocks_x - 9'd1) &&
      (search_i.by == meta.row0 + block_coord_t'(meta.two_rows)) &&
      (search_i.member == meta.last_member);
  assign search_ready_o = !abort_i && s0_ready && buffer_ready_i[read_ptr_q];
  assign accept = search_valid_i && search_ready_o;

  // Position stage
  logic s1_valid_q;
  logic s1_ready;
  search_t s1_search_q;
  buffer_index_t s1_buffer_q;
  logic s1_row_q;
  logic s1_last_q;
  logic [PosProductWidth-1:0] s1_position_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only some job fields are used
  job_t s0_job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s0_job = job_table_i[s0_search_q.slot].job;

  // Address stage
  logic s2_valid_q;
  logic s2_ready;
  search_t s2_search_q;
  buffer_index_t s2_buffer_q;
  logic s2_last_q;
  spatial_addr_t [SpatialReads-1:0] s2_addr_q;
  logic [TemporalAddrWidth-1:0] s2_temporal_addr_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only some job and stripe fields are used
  job_t s1_job;
  buffer_meta_t s1_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] src_last_x;
  logic [7:0] src_last_y;
  logic [7:0] sbx_raw;
  logic [7:0] sbx;
  logic [7:0] sbx_left;
  logic [7:0] sbx_right;
  logic [7:0] sby;
  logic [7:0] sby_up;
  logic [7:0] sby_down;
  logic [1:0] row_center;
  logic [1:0] row_up;
  logic [1:0] row_down;

  assign s1_job = job_table_i[s1_search_q.slot].job;
  assign s1_meta = buffer_meta_i[s1_buffer_q];
  assign src_last_x = 8'(s1_job.src_blocks_x - 9'd1);
  assign src_last_y = s1_job.src_blocks_y - 8'd1;
  assign sbx_raw = 8'(s1_position_q >> PosShift);
  assign sbx = (sbx_raw > src_last_x) ? src_last_x : sbx_raw;
  assign sbx_left = (sbx == '0) ? sbx : sbx - 8'd1;
  assign sbx_right = (sbx == src_last_x) ? sbx : sbx + 8'd1;
  assign sby = s1_meta.sby[s1_row_q];
  assign sby_up = (sby == '0) ? sby : sby - 8'd1;
  assign sby_down = (sby == src_last_y) ? sby : sby + 8'd1;
  assign row_center = 2'(sby - s1_meta.sby[0] + 8'd1);
  assign row_up = 2'(sby_up - s1_meta.sby[0] + 8'd1);
  assign row_down = 2'(sby_down - s1_meta.sby[0] + 8'd1);

  // Read stage
  logic r_valid_q;
  logic [2:0] r_index_q;
  search_t r_search_q;
  buffer_index_t r_buffer_q;
  logic r_last_q;
  spatial_addr_t [SpatialReads-1:0] r_addr_q;
  logic [TemporalAddrWidth-1:0] r_temporal_addr_q;
  logic r_final;
  logic r_enter;
  logic [CreditWidth-1:0] in_flight_q;

  assign r_final = r_valid_q && (r_index_q == 3'(SpatialReads - 1));
  assign r_enter = s2_valid_q && (!r_valid_q || r_final) && (in_flight_q != CreditWidth'(OutputDepth)) &&
      !abort_i;
  assign s2_ready = !s2_valid_q || r_enter;
  assign s1_ready = !s1_valid_q || s2_ready;
  assign s0_ready = !s0_valid_q || s1_ready;

  // Read data capture
  logic d_valid_q;
  logic [2:0] d_index_q;
  buffer_index_t d_buffer_q;
  search_t d_search_q;
  logic d_last_q;
  mv_t [SpatialReads-2:0] gathered_q;
  mv_t gathered_temporal_q;
  logic d_final;

  assign d_final = d_valid_q && (d_index_q == 3'(SpatialReads - 1));
  assign release_valid_o = d_final && d_last_q && !abort_i;
  assign release_buffer_o = d_buffer_q;

  // Rounding and clamp stages
  logic c1_valid_q;
  search_t c1_search_q;
  mv_t [SpatialReads-1:0] c1_spatial_q;
  mv_t c1_temporal_q;

  logic c2_valid_q;
  search_t c2_search_q;
  logic [NumPredictors-1:0] c2_enable_q;
  logic signed [RoundedWidth:0] c2_x_q[NumPredictors];
  logic signed [RoundedWidth:0] c2_y_q[NumPredictors];
  bound_t c2_low_x_q;
  bound_t c2_high_x_q;
  bound_t c2_low_y_q;
  bound_t c2_high_y_q;
  mv_t c2_primary_q;

  logic c3_valid_q;
  ime_cmd_t c3_cmd_q;

  /* verilator lint_off UNUSEDSIGNAL */  // only some job fields are used
  job_t c1_job;
  /* verilator lint_on UNUSEDSIGNAL */
  mv_t [NumPredictors-1:0] c1_vectors;
  logic [NumPredictors-1:0] c1_enable;

  assign c1_job = job_table_i[c1_search_q.slot].job;
  assign c1_enable = c1_job.pred_enable;

  always_comb begin
    c1_vectors = '0;
    for (int i = int'(PredSpatial); i <= int'(PredSpatialDown); i++) begin
      c1_vectors[i] = c1_spatial_q[i-int'(PredSpatial)];
    end
    c1_vectors[PredTemporal] = c1_temporal_q;
    for (int i = 0; i < NumPredictors; i++) begin
      if (!c1_enable[i]) c1_vectors[i] = '0;
    end
  end

  function automatic logic signed [RoundedWidth:0] round_quarter(mv_comp_t value);
    logic signed [MvWidth:0] sum;
    sum = (MvWidth + 1)'(value) + (MvWidth + 1)'(2);
    return (RoundedWidth + 1)'(sum >>> 2);
  endfunction

  function automatic mv_comp_t clamp_range(logic signed [RoundedWidth:0] value, bound_t low,
                                           bound_t high);
    if (BoundWidth'(value) < low) return MvWidth'(low);
    if (BoundWidth'(value) > high) return MvWidth'(high);
    return MvWidth'(value);
  endfunction

  // Output FIFO
  logic fifo_push_ready;
  logic fifo_pop;
  logic [$clog2(OutputDepth + 1)-1:0] fifo_count;

  assign fifo_pop = ime_cmd_valid_o && ime_cmd_ready_i;

  // Stage valids and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      s0_valid_q  <= 1'b0;
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      r_valid_q   <= 1'b0;
      r_index_q   <= '0;
      d_valid_q   <= 1'b0;
      d_index_q   <= '0;
      c1_valid_q  <= 1'b0;
      c2_valid_q  <= 1'b0;
      c3_valid_q  <= 1'b0;
      in_flight_q <= '0;
    end else if (abort_i) begin
      read_ptr_q  <= '0;
      s0_valid_q  <= 1'b0;
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      r_valid_q   <= 1'b0;
      r_index_q   <= '0;
      d_valid_q   <= 1'b0;
      d_index_q   <= '0;
      c1_valid_q  <= 1'b0;
      c2_valid_q  <= 1'b0;
      c3_valid_q  <= 1'b0;
      in_flight_q <= '0;
    end else begin
      if (accept && stripe_last) read_ptr_q <= read_ptr_q + 1'b1;
      if (s0_ready) s0_valid_q <= accept;
      if (s1_ready) s1_valid_q <= s0_valid_q;
      if (s2_ready) s2_valid_q <= s1_valid_q;
      if (r_enter) begin
        r_valid_q <= 1'b1;
        r_index_q <= '0;
      end else if (r_valid_q) begin
        r_index_q <= r_index_q + 3'd1;
        if (r_final) r_valid_q <= 1'b0;
      end
      d_valid_q  <= r_valid_q;
      d_index_q  <= r_index_q;
      c1_valid_q <= d_final;
      c2_valid_q <= c1_valid_q;
      c3_valid_q <= c2_valid_q;
      if (r_enter && !fifo_pop) in_flight_q <= in_flight_q + 1'b1;
      else if (fifo_pop && !r_enter) in_flight_q <= in_flight_q - 1'b1;
    end
  end

  // Stage data
  always_ff @(posedge clk_i) begin
    if (accept) begin
      s0_search_q <= search_i;
      s0_buffer_q <= read_ptr_q;
      s0_row_q <= (search_i.by != meta.row0);
      s0_last_q <= stripe_last;
    end
    if (s1_ready && s0_valid_q) begin
      s1_search_q <= s0_search_q;
      s1_buffer_q <= s0_buffer_q;
      s1_row_q <= s0_row_q;
      s1_last_q <= s0_last_q;
      s1_position_q <= PosProductWidth'({s0_search_q.bx, 4'd8}) *
          PosProductWidth'(s0_job.pos_scale_x);
    end
    if (s2_ready && s1_valid_q) begin
      s2_search_q <= s1_search_q;
      s2_buffer_q <= s1_buffer_q;
      s2_last_q <= s1_last_q;
      s2_addr_q[PredSpatial-PredSpatial] <= {s1_search_q.member, row_center, ColWidth'(sbx)};
      s2_addr_q[PredSpatialLeft-PredSpatial] <= {
        s1_search_q.member, row_center, ColWidth'(sbx_left)
      };
      s2_addr_q[PredSpatialRight-PredSpatial] <= {
        s1_search_q.member, row_center, ColWidth'(sbx_right)
      };
      s2_addr_q[PredSpatialUp-PredSpatial] <= {s1_search_q.member, row_up, ColWidth'(sbx)};
      s2_addr_q[PredSpatialDown-PredSpatial] <= {s1_search_q.member, row_down, ColWidth'(sbx)};
      s2_temporal_addr_q <= {s1_search_q.member, s1_row_q, BxWidth'(s1_search_q.bx)};
    end
    if (r_enter) begin
      r_search_q <= s2_search_q;
      r_buffer_q <= s2_buffer_q;
      r_last_q <= s2_last_q;
      r_addr_q <= s2_addr_q;
      r_temporal_addr_q <= s2_temporal_addr_q;
    end else if (r_valid_q) begin
      r_addr_q <= r_addr_q >> $bits(spatial_addr_t);
    end
    if (r_valid_q) begin
      d_buffer_q <= r_buffer_q;
      d_search_q <= r_search_q;
      d_last_q   <= r_last_q;
    end
    if (d_valid_q) begin
      if (d_index_q != 3'(SpatialReads - 1)) gathered_q[d_index_q] <= spatial_data_i[d_buffer_q];
      if (d_index_q == '0) gathered_temporal_q <= temporal_data_i[d_buffer_q];
    end
    if (d_final) begin
      c1_search_q   <= d_search_q;
      c1_spatial_q  <= {spatial_data_i[d_buffer_q], gathered_q};
      c1_temporal_q <= gathered_temporal_q;
    end
    if (c1_valid_q) begin
      c2_search_q  <= c1_search_q;
      c2_enable_q  <= c1_enable;
      c2_primary_q <= c1_vectors[PredSpatial];
      if (!c1_enable[PredSpatial]) c2_primary_q <= c1_vectors[PredTemporal];
      for (int i = 0; i < NumPredictors; i++) begin
        c2_x_q[i] <= round_quarter(c1_vectors[i].x);
        c2_y_q[i] <= round_quarter(c1_vectors[i].y);
      end
      c2_x_q[PredCenter] <= (RoundedWidth + 1)'(c1_search_q.center.x);
      c2_y_q[PredCenter] <= (RoundedWidth + 1)'(c1_search_q.center.y);
      c2_low_x_q <= BoundWidth'(c1_search_q.center.x) - BoundWidth'(c1_job.range_x);
      c2_high_x_q <= BoundWidth'(c1_search_q.center.x) + BoundWidth'(c1_job.range_x);
      c2_low_y_q <= BoundWidth'(c1_search_q.center.y) - BoundWidth'(c1_job.range_y);
      c2_high_y_q <= BoundWidth'(c1_search_q.center.y) + BoundWidth'(c1_job.range_y);
    end
    if (c2_valid_q) begin
      c3_cmd_q.search <= c2_search_q;
      c3_cmd_q.pred_valid <= c2_enable_q;
      c3_cmd_q.cost_pred <= c2_primary_q;
      for (int i = 0; i < NumPredictors; i++) begin
        c3_cmd_q.pred[i].x <= clamp_range(c2_x_q[i], c2_low_x_q, c2_high_x_q);
        c3_cmd_q.pred[i].y <= clamp_range(c2_y_q[i], c2_low_y_q, c2_high_y_q);
      end
    end
  end

  // Buffer reads, the temporal vector with the first spatial read
  for (genvar b = 0; b < Buffers; b++) begin : gen_reads
    assign spatial_read_o[b] = r_valid_q && (r_buffer_q == buffer_index_t'(b)) && !abort_i;
    assign temporal_read_o[b] = r_valid_q && (r_index_q == '0) &&
        (r_buffer_q == buffer_index_t'(b)) && !abort_i;
  end
  assign spatial_addr_o  = r_addr_q[0];
  assign temporal_addr_o = r_temporal_addr_q;

  wme_fifo #(
      .data_t(ime_cmd_t),
      .Depth (OutputDepth)
  ) u_output (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(abort_i),
      .push_valid_i(c3_valid_q && !abort_i),
      .push_ready_o(fifo_push_ready),
      .push_data_i(c3_cmd_q),
      .pop_valid_o(ime_cmd_valid_o),
      .pop_ready_i(ime_cmd_ready_i),
      .pop_data_o(ime_cmd_o),
      .count_o(fifo_count)
  );

  assign idle_o = !s0_valid_q && !s1_valid_q && !s2_valid_q && !r_valid_q && !d_valid_q &&
      !c1_valid_q && !c2_valid_q && !c3_valid_q && (in_flight_q == '0);

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || abort_i); search_known :
  assert property (search_valid_i |-> !$isunknown(search_i));
  search_in_stripe_slot :
  assert property (accept |-> search_i.slot == meta.slot);
  search_in_stripe_rows :
  assert property (accept |-> (search_i.by == meta.row0) ||
                   (meta.two_rows && search_i.by == meta.row0 + 8'd1));
  search_in_stripe_members :
  assert property (accept |-> meta.member_valid[search_i.member]);
  source_rows_in_buffer :
  assert property (s1_valid_q && s2_ready |->
                   (sby_up + 8'd1 >= s1_meta.sby[0]) && (sby_down <= s1_meta.sby[0] + 8'd2));
  fifo_never_full_on_push :
  assert property (c3_valid_q |-> fifo_push_ready);
  credits_cover_fifo :
  assert property (32'(fifo_count) <= 32'(in_flight_q));
  ime_cmd_stable :
  assert property (ime_cmd_valid_o && !ime_cmd_ready_i |=> ime_cmd_valid_o && $stable(ime_cmd_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
