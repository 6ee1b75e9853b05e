// Source record reads in flight and the scaling of their vectors. Each read takes
// the next tag of a ring, and the tag remembers where the record's vector goes. The
// vector of beat 0 is multiplied by its scale, rounded and saturated, and reaches
// the buffer write port three cycles after the beat. A tag stays busy until the
// last beat of its burst.
module wme_mvp_records #(
    parameter  int unsigned Tags          = 32,
    localparam int unsigned TagIndexWidth = $clog2(Tags)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Read issue
    input  logic                                   issue_i,
    input  wme_mvp_pkg::dest_t                     issue_dest_i,
    output logic               [TagIndexWidth-1:0] tag_o,
    output logic                                   tag_free_o,

    // Read beats
    input logic                beat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the partition 0 vector of beat 0 is used
    input wme_pkg::read_beat_t beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Spatial scales of the job, temporal scale of each member
    input logic signed [wme_mvp_pkg::ScaleWidth-1:0] spatial_scale_x_i,
    input logic signed [wme_mvp_pkg::ScaleWidth-1:0] spatial_scale_y_i,
    input logic [wme_pkg::PassSearches-1:0][wme_mvp_pkg::ScaleWidth-1:0] temporal_scale_i,

    // Buffer write
    output logic               write_valid_o,
    output wme_mvp_pkg::dest_t write_dest_o,
    output wme_pkg::mv_t       write_vector_o,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_mvp_pkg::*;

  localparam int unsigned ScaledWidth = ScaleWidth + MvWidth;

  typedef logic [TagIndexWidth-1:0] tag_index_t;

  tag_index_t tag_q;
  logic [Tags-1:0] tag_busy_q;
  dest_t tag_dest_q[Tags];
  tag_index_t beat_tag;
  logic first_beat;

  assign beat_tag = tag_index_t'(beat_i.tag);
  assign first_beat = beat_valid_i && (beat_i.beat == 2'd0);
  assign tag_o = tag_q;
  assign tag_free_o = !tag_busy_q[tag_q];

  // Tag ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      tag_busy_q <= '0;
    end else if (abort_i) begin
      tag_q <= '0;
      tag_busy_q <= '0;
    end else begin
      if (issue_i) begin
        tag_q <= tag_q + 1'b1;
        tag_busy_q[tag_q] <= 1'b1;
      end
      if (beat_valid_i && beat_i.beat == 2'd3) tag_busy_q[beat_tag] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) tag_dest_q[tag_q] <= issue_dest_i;
  end

  // Lookup, multiply, round
  logic beat_valid_q;
  dest_t beat_dest_q;
  mv_t beat_vector_q;
  logic scaled_valid_q;
  dest_t scaled_dest_q;
  logic signed [ScaledWidth-1:0] scaled_x_q;
  logic signed [ScaledWidth-1:0] scaled_y_q;
  logic signed [ScaleWidth-1:0] scale_x;
  logic signed [ScaleWidth-1:0] scale_y;

  assign scale_x = beat_dest_q.temporal ? temporal_scale_i[beat_dest_q.member] : spatial_scale_x_i;
  assign scale_y = beat_dest_q.temporal ? temporal_scale_i[beat_dest_q.member] : spatial_scale_y_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q   <= 1'b0;
      scaled_valid_q <= 1'b0;
      write_valid_o  <= 1'b0;
    end else if (abort_i) begin
      beat_valid_q   <= 1'b0;
      scaled_valid_q <= 1'b0;
      write_valid_o  <= 1'b0;
    end else begin
      beat_valid_q   <= first_beat;
      scaled_valid_q <= beat_valid_q;
      write_valid_o  <= scaled_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_beat) begin
      beat_dest_q   <= tag_dest_q[beat_tag];
      beat_vector_q <= beat_i.data[2*MvWidth-1:0];
    end
    if (beat_valid_q) begin
      scaled_dest_q <= beat_dest_q;
      scaled_x_q <= ScaledWidth'(beat_vector_q.x) * ScaledWidth'(scale_x);
      scaled_y_q <= ScaledWidth'(beat_vector_q.y) * ScaledWidth'(scale_y);
    end
    if (scaled_valid_q) begin
      write_dest_o <= scaled_dest_q;
      write_vector_o.x <= round_scaled(scaled_x_q, scaled_dest_q.temporal);
      write_vector_o.y <= round_scaled(scaled_y_q, scaled_dest_q.temporal);
    end
  end

  assign busy_o = (tag_busy_q != '0) || beat_valid_q || scaled_valid_q || write_valid_o;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || abort_i); issue_on_free_tag :
  assert property (issue_i |-> !tag_busy_q[tag_q]);
  beat_for_busy_tag :
  assert property (beat_valid_i |-> tag_busy_q[beat_tag]);
  beat_tag_in_range :
  assert property (beat_valid_i |-> 32'(beat_i.tag) < Tags);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
