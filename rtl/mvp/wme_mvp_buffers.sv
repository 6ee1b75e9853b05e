// Vector buffers of the predictor unit, one spatial and one temporal RAM per stripe buffer. The
// stripe engine owns the buffer it fills until the centres are sent, and the search path reads
// every other ready buffer. A buffer is written only while it fills and read only after its writes
// have drained, so one RAM port serves both.
module wme_mvp_buffers #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg,
    localparam int unsigned SpatialDepth = wme_pkg::PassSearches * wme_mvp_pkg::SourceRows *
        Cfg.SourceRowBlocks,
    localparam int unsigned TemporalDepth = wme_pkg::PassSearches * wme_mvp_pkg::StripeRows *
        (Cfg.MaxWidth / wme_pkg::BlockSize),
    localparam int unsigned SpatialAddrWidth = $clog2(SpatialDepth),
    localparam int unsigned TemporalAddrWidth = $clog2(TemporalDepth)
) (
    input logic clk_i,
    input logic abort_i,

    input logic [wme_mvp_pkg::BufferIndexWidth-1:0] fill_ptr_i,
    input logic [         wme_mvp_pkg::Buffers-1:0] buffer_ready_i,

    // Scaled vectors from the record reads
    input logic               write_valid_i,
    input wme_mvp_pkg::dest_t write_dest_i,
    input wme_pkg::mv_t       write_vector_i,

    // Centre pass of the stripe engine
    input  logic                                 pass_read_i,
    input  logic         [ SpatialAddrWidth-1:0] pass_spatial_addr_i,
    input  logic         [TemporalAddrWidth-1:0] pass_temporal_addr_i,
    output wme_pkg::mv_t                         pass_spatial_data_o,
    output wme_pkg::mv_t                         pass_temporal_data_o,

    // Search path
    input  logic         [wme_mvp_pkg::Buffers-1:0] search_spatial_read_i,
    input  logic         [    SpatialAddrWidth-1:0] search_spatial_addr_i,
    input  logic         [wme_mvp_pkg::Buffers-1:0] search_temporal_read_i,
    input  logic         [   TemporalAddrWidth-1:0] search_temporal_addr_i,
    output wme_pkg::mv_t [wme_mvp_pkg::Buffers-1:0] spatial_data_o,
    output wme_pkg::mv_t [wme_mvp_pkg::Buffers-1:0] temporal_data_o
);

  import wme_pkg::*;
  import wme_mvp_pkg::*;

  localparam int unsigned BxWidth = $clog2(Cfg.MaxWidth / BlockSize);

  typedef logic [SpatialAddrWidth-1:0] spatial_addr_t;
  typedef logic [TemporalAddrWidth-1:0] temporal_addr_t;

  spatial_addr_t  write_spatial_addr;
  temporal_addr_t write_temporal_addr;

  assign write_spatial_addr = SpatialAddrWidth'({
    write_dest_i.member, write_dest_i.row, write_dest_i.col
  });
  assign write_temporal_addr = TemporalAddrWidth'({
    write_dest_i.member, write_dest_i.row[0], BxWidth'(write_dest_i.col)
  });

  logic [Buffers-1:0] spatial_read;
  logic [Buffers-1:0] spatial_write;
  logic [Buffers-1:0] temporal_read;
  logic [Buffers-1:0] temporal_write;

  for (genvar b = 0; b < Buffers; b++) begin : gen_buffer
    logic engine_owner;
    logic write_here;
    spatial_addr_t spatial_read_addr;
    temporal_addr_t temporal_read_addr;

    assign engine_owner = (fill_ptr_i == BufferIndexWidth'(b)) && !buffer_ready_i[b];
    assign write_here = write_valid_i && (fill_ptr_i == BufferIndexWidth'(b));
    assign spatial_read[b] = (engine_owner ? pass_read_i : search_spatial_read_i[b]) && !abort_i;
    assign temporal_read[b] = (engine_owner ? pass_read_i : search_temporal_read_i[b]) && !abort_i;
    assign spatial_write[b] = write_here && !write_dest_i.temporal;
    assign temporal_write[b] = write_here && write_dest_i.temporal;
    assign spatial_read_addr = engine_owner ? pass_spatial_addr_i : search_spatial_addr_i;
    assign temporal_read_addr = engine_owner ? pass_temporal_addr_i : search_temporal_addr_i;

    wme_ram_1rw #(
        .Depth(SpatialDepth),
        .Width(2 * MvWidth)
    ) u_spatial (
        .clk_i(clk_i),
        .enable_i(spatial_read[b] || spatial_write[b]),
        .write_i(spatial_write[b]),
        .addr_i(spatial_write[b] ? write_spatial_addr : spatial_read_addr),
        .write_data_i(write_vector_i),
        .read_data_o(spatial_data_o[b])
    );

    wme_ram_1rw #(
        .Depth(TemporalDepth),
        .Width(2 * MvWidth)
    ) u_temporal (
        .clk_i(clk_i),
        .enable_i(temporal_read[b] || temporal_write[b]),
        .write_i(temporal_write[b]),
        .addr_i(temporal_write[b] ? write_temporal_addr : temporal_read_addr),
        .write_data_i(write_vector_i),
        .read_data_o(temporal_data_o[b])
    );
  end

  assign pass_spatial_data_o  = spatial_data_o[fill_ptr_i];
  assign pass_temporal_data_o = temporal_data_o[fill_ptr_i];

`ifndef SYNTHESIS
  for (genvar b = 0; b < Buffers; b++) begin : gen_buffer_checks
    read_write_apart :
    assert property (@(posedge clk_i) disable iff (abort_i)
        !(spatial_read[b] && spatial_write[b]) && !(temporal_read[b] && temporal_write[b]));

    writes_only_to_fill_buffer :
    assert property (@(posedge clk_i) disable iff (abort_i)
        spatial_write[b] || temporal_write[b] |-> !buffer_ready_i[b]);
  end
`endif

endmodule
