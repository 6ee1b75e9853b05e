// Fill sequencer of the window memory. A command is decoded once into its tile row
// range and first address, then parked in the register of its ring; the rings with
// a free next slot take turns, one fill a cycle, and every in-picture fill hands its
// tile rows to the request generator, which sends one read a cycle.
module wme_swm_fill (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Window commands
    input  logic                 cmd_valid_i,
    output logic                 cmd_ready_o,
    input  wme_pkg::window_cmd_t cmd_i,

    // Slot allocation
    output logic                        [wme_swm_pkg::NumRings-1:0] ring_chained_o,
    input  logic                        [wme_swm_pkg::NumRings-1:0] ring_slot_free_i,
    input  wme_swm_pkg::slot_id_t       [wme_swm_pkg::NumRings-1:0] ring_slot_i,
    input  wme_swm_pkg::ring_position_t [wme_swm_pkg::NumRings-1:0] ring_index_i,
    output logic                                                    start_valid_o,
    output wme_swm_pkg::fill_start_t                                start_o,

    // Write side room
    input wme_swm_pkg::credit_t                                  repeat_credits_i,
    input logic                 [wme_swm_pkg::NumRings-1:0][1:0] edge_ready_i,
    input logic                 [wme_swm_pkg::NumRings-1:0]      pad_ready_i,

    // Tile reads
    output logic               fill_req_valid_o,
    input  logic               fill_req_ready_i,
    output wme_pkg::read_req_t fill_req_o,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_swm_pkg::*;

  localparam int unsigned TileRowWidth = 12;
  localparam int unsigned ProductWidth = TileRowWidth + 16;
  localparam int unsigned JobDepth = 2;

  typedef logic [TileRowWidth-1:0] tile_row_t;
  typedef logic [7:0] tile_col_t;

  typedef enum logic [2:0] {
    SetupIdle,
    SetupDecode,
    SetupProduct,
    SetupBase,
    SetupColumn
  } setup_state_e;

  // Per-command constants of an active ring
  typedef struct packed {
    slot_t job_slot;
    logic chained;
    logic [15:0] stride;
    tile_index_t tiles;
    event_count_t tile_events;
    tile_col_t last_column;
    fill_rows_t geometry;
  } ring_cmd_t;

  // Tile rows of one fill
  typedef struct packed {
    addr_t addr;
    logic [15:0] stride;
    tile_index_t tiles;
    slot_id_t slot;
    slot_t job_slot;
  } tile_job_t;

  setup_state_e setup_state_q;
  window_cmd_t cmd_q;
  tile_col_t last_column_q;
  logic [3:0] last_pixel_q;
  tile_row_t first_tile_row_q;
  tile_row_t last_window_tile_row_q;
  tile_row_t last_picture_tile_row_q;
  tile_row_t last_tile_row_q;
  window_row_t offset_q;
  row_t top_rows_q;
  logic signed [15:0] last_row_full_q;
  logic [7:0] last_row_q;
  logic bottom_repeat_q;
  row_t bottom_rows_q;
  logic [ProductWidth-1:0] product_q;
  addr_t column_base_q;
  addr_t first_addr_q;
  tile_index_t tiles_q;

  logic [NumRings-1:0] ring_active_q;
  ring_cmd_t [NumRings-1:0] ring_cmd_q;
  pel_coord_t [NumRings-1:0] ring_column_q;
  logic [NumRings-1:0][8:0] ring_columns_left_q;
  addr_t [NumRings-1:0] ring_addr_q;

  logic [11:0] width_last;
  tile_row_t last_window_tile_row;
  logic [NumRings-1:0] cmd_windows;
  logic [NumRings-1:0] busy_windows;
  logic load_ring;
  fill_rows_t load_geometry;

  logic [NumRings-1:0] left_pad;
  logic [NumRings-1:0] right_pad;
  logic [NumRings-1:0] left_edge;
  logic [NumRings-1:0] right_edge;
  logic [NumRings-1:0] tiles_ready;
  logic [NumRings-1:0] slot_free_q;
  logic [NumRings-1:0] can_start;
  logic [NumRings-1:0] grant;
  logic [1:0] grant_index;
  logic grant_valid;
  window_id_t ring;

  logic job_push;
  logic job_push_ready;
  tile_job_t job_push_data;
  logic job_pop_valid;
  logic job_pop;
  tile_job_t job_pop_data;
  logic [$clog2(JobDepth+1)-1:0] job_count;

  logic request_valid_q;
  addr_t request_addr_q;
  logic [15:0] request_stride_q;
  tile_index_t request_left_q;
  tile_index_t request_tile_q;
  slot_id_t request_slot_q;
  slot_t request_job_slot_q;
  logic request_done;
  logic request_load;
  tile_tag_t request_tag;

  // Windows a command touches, and windows held by rings still starting fills
  always_comb begin
    cmd_windows = '0;
    cmd_windows[cmd_i.window] = 1'b1;
    if (cmd_i.chained) cmd_windows[cmd_i.window+1'b1] = 1'b1;
    busy_windows = '0;
    for (int index = 0; index < NumRings; index++) begin
      if (ring_active_q[index] && window_id_t'(index) != cmd_i.window) begin
        busy_windows[index] = 1'b1;
        if (ring_cmd_q[index].chained) busy_windows[(index+1)%NumRings] = 1'b1;
      end
    end
  end

  assign cmd_ready_o = setup_state_q == SetupIdle && !flush_i && !ring_active_q[cmd_i.window] &&
      (cmd_windows & busy_windows) == '0;
  assign load_ring = setup_state_q == SetupColumn;
  assign width_last = 12'(cmd_q.width - 1'b1);
  assign last_window_tile_row = tile_row_t'(
      (cmd_q.row0 + pel_coord_t'(cmd_q.num_rows) - pel_coord_t'(1)) >>> 2
  );

  // Command decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_state_q <= SetupIdle;
    end else if (flush_i) begin
      setup_state_q <= SetupIdle;
    end else begin
      case (setup_state_q)
        SetupIdle: if (cmd_valid_i && cmd_ready_o) setup_state_q <= SetupDecode;
        SetupDecode: setup_state_q <= SetupProduct;
        SetupProduct: setup_state_q <= SetupBase;
        SetupBase: setup_state_q <= SetupColumn;
        SetupColumn: setup_state_q <= SetupIdle;
        default: setup_state_q <= SetupIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    case (setup_state_q)
      SetupIdle: begin
        cmd_q <= cmd_i;
      end
      SetupDecode: begin
        last_column_q <= width_last[11:4];
        last_pixel_q <= width_last[3:0];
        first_tile_row_q <= cmd_q.row0[PelWidth-1] ? '0 : tile_row_t'(cmd_q.row0[PelWidth-1:2]);
        last_window_tile_row_q <= last_window_tile_row;
        last_picture_tile_row_q <= tile_row_t'((cmd_q.height - 1'b1) >> 2);
        offset_q <= cmd_q.row0[PelWidth-1] ? window_row_t'(-cmd_q.row0) :
            -window_row_t'({1'b0, cmd_q.row0[1:0]});
        top_rows_q <= cmd_q.row0[PelWidth-1] ? row_t'(-cmd_q.row0) : '0;
        last_row_full_q <= 16'(signed'({1'b0, cmd_q.height})) - 16'sd1 - 16'(cmd_q.row0);
      end
      SetupProduct: begin
        product_q <= ProductWidth'(first_tile_row_q) * ProductWidth'(cmd_q.stride);
        column_base_q <= cmd_q.ref_base + (addr_t'(signed'(cmd_q.tile_col0)) << 6);
        last_tile_row_q <= (last_window_tile_row_q < last_picture_tile_row_q) ?
            last_window_tile_row_q : last_picture_tile_row_q;
        last_row_q <= (last_row_full_q > 16'sd127) ? 8'd127 : last_row_full_q[7:0];
        bottom_repeat_q <= last_row_full_q < 16'(signed'({1'b0, cmd_q.num_rows})) - 16'sd1;
      end
      SetupBase: begin
        first_addr_q <= column_base_q + (addr_t'(product_q) << 6);
        tiles_q <= tile_index_t'(last_tile_row_q - first_tile_row_q + 1'b1);
        bottom_rows_q <= bottom_repeat_q ? row_t'(cmd_q.num_rows - 1'b1 - row_t'(last_row_q)) : '0;
      end
      default: ;
    endcase
  end

  always_comb begin
    load_geometry.rows = cmd_q.num_rows;
    load_geometry.offset = offset_q;
    load_geometry.top_rows = top_rows_q;
    load_geometry.last_row = last_row_q;
    load_geometry.top_repeat = top_rows_q != '0;
    load_geometry.bottom_repeat = bottom_repeat_q;
    load_geometry.last_pixel = last_pixel_q;
  end

  // Free flag of each ring's next slot, registered so that the slot-state mux of the
  // slot table stays out of the cycle that arbitrates and starts a fill. The flag
  // can only lag: it is dropped for a cycle after a start into its slot or a load of
  // its ring, because the ring's next slot then moves, and a released slot shows a
  // cycle late. A fill lasts far longer than that cycle, so it does not limit the
  // fill rate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '0;
    end else if (flush_i) begin
      slot_free_q <= '0;
    end else begin
      for (int index = 0; index < NumRings; index++) begin
        slot_free_q[index] <= ring_slot_free_i[index] &&
            !(start_valid_o && start_o.slot == ring_slot_i[index]) &&
            !(load_ring && cmd_q.window == window_id_t'(index));
      end
    end
  end

  // Fill choice, round robin over the rings that can start one now
  for (genvar index = 0; index < NumRings; index++) begin : gen_ring
    logic [1:0] repeats;
    assign left_pad[index] = ring_column_q[index] < 0;
    assign right_pad[index] = ring_column_q[index] > pel_coord_t'(ring_cmd_q[index].last_column);
    assign left_edge[index] = ring_column_q[index] == '0;
    assign right_edge[index] = ring_column_q[index] == pel_coord_t'(ring_cmd_q[index].last_column);
    assign repeats = 2'(ring_cmd_q[index].geometry.top_repeat) +
        2'(ring_cmd_q[index].geometry.bottom_repeat);
    assign tiles_ready[index] = job_push_ready && repeat_credits_i >= credit_t'(repeats) &&
        (!left_edge[index] || edge_ready_i[index][SideLeft]) &&
        (!right_edge[index] || edge_ready_i[index][SideRight]);
    assign can_start[index] = ring_active_q[index] && slot_free_q[index] &&
        (left_pad[index] ? pad_ready_i[index] : (right_pad[index] || tiles_ready[index]));
    assign ring_chained_o[index] = ring_active_q[index] && ring_cmd_q[index].chained;
  end

  wme_rr_arbiter #(
      .Count(NumRings)
  ) u_ring_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(can_start),
      .accept_i(!flush_i),
      .grant_o(grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  assign ring = window_id_t'(grant_index);
  assign start_valid_o = grant_valid && !flush_i;

  always_comb begin
    start_o.slot = ring_slot_i[ring];
    start_o.ring = ring;
    start_o.ring_index = ring_index_i[ring];
    start_o.chained = ring_cmd_q[ring].chained;
    start_o.kind = left_pad[ring] ? FillPadLeft : (right_pad[ring] ? FillPadRight : FillTiles);
    start_o.events = (start_o.kind == FillTiles) ? ring_cmd_q[ring].tile_events :
        event_count_t'(ring_cmd_q[ring].geometry.rows);
    start_o.left_edge = left_edge[ring];
    start_o.right_edge = right_edge[ring];
    start_o.geometry = ring_cmd_q[ring].geometry;
  end

  // Ring registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_active_q <= '0;
    end else if (flush_i) begin
      ring_active_q <= '0;
    end else begin
      if (load_ring) ring_active_q[cmd_q.window] <= 1'b1;
      for (int index = 0; index < NumRings; index++) begin
        if (start_valid_o && grant[index] && ring_columns_left_q[index] == 9'd1) begin
          ring_active_q[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_ring) begin
      ring_cmd_q[cmd_q.window].job_slot <= cmd_q.slot;
      ring_cmd_q[cmd_q.window].chained <= cmd_q.chained;
      ring_cmd_q[cmd_q.window].stride <= cmd_q.stride;
      ring_cmd_q[cmd_q.window].tiles <= tiles_q;
      // Every beat of the fill counts, including those outside the window rows
      ring_cmd_q[cmd_q.window].tile_events <= {1'b0, tiles_q, 2'b0} +
          event_count_t'(top_rows_q) + event_count_t'(bottom_rows_q);
      ring_cmd_q[cmd_q.window].last_column <= last_column_q;
      ring_cmd_q[cmd_q.window].geometry <= load_geometry;
      ring_column_q[cmd_q.window] <= cmd_q.tile_col0;
      ring_columns_left_q[cmd_q.window] <= cmd_q.num_cols;
      ring_addr_q[cmd_q.window] <= first_addr_q;
    end
    for (int index = 0; index < NumRings; index++) begin
      if (start_valid_o && grant[index]) begin
        ring_column_q[index] <= ring_column_q[index] + 1'b1;
        ring_columns_left_q[index] <= ring_columns_left_q[index] - 1'b1;
        ring_addr_q[index] <= ring_addr_q[index] + addr_t'(TileBytes);
      end
    end
  end

  // Tile row jobs
  assign job_push = start_valid_o && start_o.kind == FillTiles;
  assign job_push_data.addr = ring_addr_q[ring];
  assign job_push_data.stride = ring_cmd_q[ring].stride;
  assign job_push_data.tiles = ring_cmd_q[ring].tiles;
  assign job_push_data.slot = start_o.slot;
  assign job_push_data.job_slot = ring_cmd_q[ring].job_slot;

  wme_fifo #(
      .data_t(tile_job_t),
      .Depth (JobDepth)
  ) u_job_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .push_valid_i(job_push),
      .push_ready_o(job_push_ready),
      .push_data_i(job_push_data),
      .pop_valid_o(job_pop_valid),
      .pop_ready_i(job_pop),
      .pop_data_o(job_pop_data),
      .count_o(job_count)
  );

  // Request generator, one tile read a cycle
  assign request_done = fill_req_valid_o && fill_req_ready_i;
  assign request_load = !request_valid_q || (request_done && request_left_q == tile_index_t'(1));
  assign job_pop = request_load && job_pop_valid && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else if (flush_i) begin
      request_valid_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= job_pop_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_pop) begin
      request_addr_q <= job_pop_data.addr;
      request_stride_q <= job_pop_data.stride;
      request_left_q <= job_pop_data.tiles;
      request_tile_q <= '0;
      request_slot_q <= job_pop_data.slot;
      request_job_slot_q <= job_pop_data.job_slot;
    end else if (request_done) begin
      request_addr_q <= request_addr_q + (addr_t'(request_stride_q) << 6);
      request_left_q <= request_left_q - 1'b1;
      request_tile_q <= request_tile_q + 1'b1;
    end
  end

  assign request_tag.unused = '0;
  assign request_tag.slot = request_slot_q;
  assign request_tag.tile = request_tile_q;

  assign fill_req_valid_o = request_valid_q && !flush_i;
  assign fill_req_o.addr = request_addr_q;
  assign fill_req_o.slot = request_job_slot_q;
  assign fill_req_o.tag = request_tag;

  assign busy_o = setup_state_q != SetupIdle || ring_active_q != '0 || job_count != '0 ||
      request_valid_q;

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      fill_req_valid_o && !fill_req_ready_i |=> flush_i || (fill_req_valid_o && $stable(
      fill_req_o
  )));
  job_pushed_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push |-> job_push_ready);
  command_rows_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      cmd_valid_i && cmd_ready_o |-> cmd_i.num_rows != '0 &&
      cmd_i.num_rows <= 7'(WindowRows) && cmd_i.num_cols != '0);
  command_rows_meet_picture :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      cmd_valid_i && cmd_ready_o |-> cmd_i.row0 + pel_coord_t'(cmd_i.num_rows) > 0 &&
      cmd_i.row0 < pel_coord_t'(cmd_i.height));
  command_chained_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      cmd_valid_i && cmd_ready_o && cmd_i.chained |-> !cmd_i.window[0]);
  // Padding copies an edge column, so the command must hold the edge it pads from
  command_left_edge_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      cmd_valid_i && cmd_ready_o && cmd_i.tile_col0 < 0 |->
      cmd_i.tile_col0 + pel_coord_t'(cmd_i.num_cols) > 0);
  command_right_edge_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      cmd_valid_i && cmd_ready_o |-> cmd_i.tile_col0 <= pel_coord_t'((cmd_i.width - 1'b1) >> 4));
  start_granted_ring_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_o |-> ring_active_q[ring]);
  // The registered flag never claims a slot the slot table holds
  slot_free_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      slot_free_q != '0 |-> (slot_free_q & ~ring_slot_free_i) == '0);
`endif

endmodule
