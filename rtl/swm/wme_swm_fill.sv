// Fill sequencer of the window memory. A command is decoded once into its tile row
// range and first address, then parked in the register of its ring; the rings with
// a free next slot take turns, one fill a cycle, and every in-picture fill hands its
// tile rows to a request generator, which sends one read a cycle. Rings of the oldest
// stripe are urgent and go first; fills of the next stripe use what is left, with their
// own queue and generator and at most AheadBursts reads in flight. A queued ahead fill
// whose stripe has become the oldest counts as urgent again. A 10-bit fill reads its LSB
// tiles right after its MSB tiles, from the same generator.
module wme_swm_fill #(
    parameter int unsigned AheadBursts = wme_pkg::WmeDefaultCfg.ReadBursts / 2
) (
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

    // Last beat of an ahead read
    input logic ahead_return_i,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_swm_pkg::*;

  localparam int unsigned TileRowWidth = 12;
  localparam int unsigned ProductWidth = TileRowWidth + 16;
  localparam int unsigned JobDepth = 2;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned ClassUrgent = 0;
  localparam int unsigned ClassAhead = 1;
  localparam int unsigned AheadCountWidth = $clog2(AheadBursts + 1);

  typedef logic [TileRowWidth-1:0] tile_row_t;
  typedef logic [7:0] tile_col_t;
  typedef logic [AheadCountWidth-1:0] ahead_count_t;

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
    tile_index_t low_tiles;
    event_count_t tile_events;
    tile_col_t last_column;
    fill_rows_t geometry;
    stripe_number_t stripe;
  } ring_cmd_t;

  // Tile rows of one fill
  typedef struct packed {
    addr_t addr;
    addr_t low_addr;
    logic [15:0] stride;
    tile_index_t tiles;
    tile_index_t low_tiles;
    slot_id_t slot;
    slot_t job_slot;
    stripe_number_t stripe;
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
  window_row_t low_offset_q;
  tile_row_t low_plane_row_q;
  logic [ProductWidth-1:0] low_product_q;
  addr_t low_addr_q;
  tile_index_t low_tiles_q;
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
  addr_t [NumRings-1:0] ring_low_addr_q;

  logic [11:0] width_last;
  tile_row_t last_window_tile_row;
  logic [NumRings-1:0] cmd_windows;
  logic [NumRings-1:0] busy_windows;
  logic load_ring;
  fill_rows_t load_geometry;
  event_count_t repeat_rows;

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

  logic [NumRings-1:0] urgent;
  logic [NumRings-1:0] urgent_q;
  logic [NumRings-1:0] next_stripe;
  logic [NumRings-1:0] next_stripe_q;
  logic [NumRings-1:0] can_start_urgent;
  logic [NumRings-1:0] arbiter_request;
  logic start_class;

  logic [NumClasses-1:0] job_push;
  logic [NumClasses-1:0] job_push_ready;
  tile_job_t job_push_data;
  logic [NumClasses-1:0] job_pop_valid;
  logic [NumClasses-1:0] job_pop;
  tile_job_t [NumClasses-1:0] job_pop_data;
  logic [NumClasses-1:0][$clog2(JobDepth+1)-1:0] job_count;

  logic [NumClasses-1:0] request_valid_q;
  addr_t [NumClasses-1:0] request_addr_q;
  logic [NumClasses-1:0][15:0] request_stride_q;
  tile_index_t [NumClasses-1:0] request_left_q;
  logic [NumClasses-1:0] request_low_q;
  addr_t [NumClasses-1:0] request_low_addr_q;
  tile_index_t [NumClasses-1:0] request_low_left_q;
  logic [NumClasses-1:0] request_switch;
  tile_index_t [NumClasses-1:0] request_tile_q;
  slot_id_t [NumClasses-1:0] request_slot_q;
  slot_t [NumClasses-1:0] request_job_slot_q;
  stripe_number_t [NumClasses-1:0] request_stripe_q;
  logic promoted;
  logic promoted_q;
  logic ahead_first;
  logic request_marked;
  logic held_marked_q;
  logic [NumClasses-1:0] request_done;
  logic [NumClasses-1:0] request_load;
  logic [NumClasses-1:0] request_offer;
  logic request_ahead;
  logic held_q;
  logic held_ahead_q;
  ahead_count_t ahead_flight_q;
  logic ahead_room;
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
        low_offset_q <= cmd_q.row0[PelWidth-1] ? window_row_t'(-cmd_q.row0) :
            -window_row_t'({1'b0, cmd_q.row0[3:0]});
        low_plane_row_q <= tile_row_t'(({1'b0, cmd_q.height} + 13'd3) >> 2) +
            (cmd_q.row0[PelWidth-1] ? '0 : tile_row_t'(cmd_q.row0[PelWidth-1:4]));
        top_rows_q <= cmd_q.row0[PelWidth-1] ? row_t'(-cmd_q.row0) : '0;
        last_row_full_q <= 16'(signed'({1'b0, cmd_q.height})) - 16'sd1 - 16'(cmd_q.row0);
      end
      SetupProduct: begin
        product_q <= ProductWidth'(first_tile_row_q) * ProductWidth'(cmd_q.stride);
        low_product_q <= ProductWidth'(low_plane_row_q) * ProductWidth'(cmd_q.stride);
        column_base_q <= cmd_q.ref_base + (addr_t'(signed'(cmd_q.tile_col0)) << 6);
        last_tile_row_q <= (last_window_tile_row_q < last_picture_tile_row_q) ?
            last_window_tile_row_q : last_picture_tile_row_q;
        last_row_q <= (last_row_full_q > 16'sd127) ? 8'd127 : last_row_full_q[7:0];
        bottom_repeat_q <= last_row_full_q < 16'(signed'({1'b0, cmd_q.num_rows})) - 16'sd1;
      end
      SetupBase: begin
        first_addr_q <= column_base_q + (addr_t'(product_q) << 6);
        low_addr_q <= column_base_q + (addr_t'(low_product_q) << 6);
        tiles_q <= tile_index_t'(last_tile_row_q - first_tile_row_q + 1'b1);
        low_tiles_q <= cmd_q.depth10 ?
            tile_index_t'((last_tile_row_q >> 2) - (first_tile_row_q >> 2) + 1'b1) : '0;
        bottom_rows_q <= bottom_repeat_q ? row_t'(cmd_q.num_rows - 1'b1 - row_t'(last_row_q)) : '0;
      end
      default: ;
    endcase
  end

  always_comb begin
    load_geometry.depth10 = cmd_q.depth10;
    load_geometry.rows = cmd_q.num_rows;
    load_geometry.offset = offset_q;
    load_geometry.low_offset = low_offset_q;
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
    logic [2:0] repeats;
    assign left_pad[index] = ring_column_q[index] < 0;
    assign right_pad[index] = ring_column_q[index] > pel_coord_t'(ring_cmd_q[index].last_column);
    assign left_edge[index] = ring_column_q[index] == '0;
    assign right_edge[index] = ring_column_q[index] == pel_coord_t'(ring_cmd_q[index].last_column);
    // A 10-bit fill repeats its edge rows once per plane
    assign repeats = (3'(ring_cmd_q[index].geometry.top_repeat) +
        3'(ring_cmd_q[index].geometry.bottom_repeat)) << ring_cmd_q[index].geometry.depth10;
    assign tiles_ready[index] = job_push_ready[urgent_q[index] ? ClassUrgent : ClassAhead] &&
        repeat_credits_i >= credit_t'(repeats) &&
        (!left_edge[index] || edge_ready_i[index][SideLeft]) &&
        (!right_edge[index] || edge_ready_i[index][SideRight]);
    assign can_start[index] = ring_active_q[index] && slot_free_q[index] &&
        (left_pad[index] ? pad_ready_i[index] : (right_pad[index] || tiles_ready[index]));
    assign ring_chained_o[index] = ring_active_q[index] && ring_cmd_q[index].chained;
  end

  // Stripe order. Fewer than 64 stripes are in swm at once (each holds a slot until the
  // stripes before it are searched), so the modular compare never wraps.
  function automatic logic stripe_before(stripe_number_t earlier, stripe_number_t later);
    stripe_number_t difference;
    difference = later - earlier;
    return difference != '0 && !difference[StripeNumberWidth-1];
  endfunction

  // Whether an active ring holds a stripe before the given one
  function automatic logic behind_active(stripe_number_t stripe, logic [NumRings-1:0] active,
                                         ring_cmd_t [NumRings-1:0] cmds);
    for (int index = 0; index < NumRings; index++) begin
      if (active[index] && stripe_before(cmds[index].stripe, stripe)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_comb begin
    for (int index = 0; index < NumRings; index++) begin
      urgent[index] = ring_active_q[index] &&
          !behind_active(ring_cmd_q[index].stripe, ring_active_q, ring_cmd_q);
    end
    promoted = !behind_active(request_stripe_q[ClassAhead], ring_active_q, ring_cmd_q);
  end

  // Rings of the next stripe: every earlier active ring is urgent. Only these may start
  // ahead fills, so that the stripe after next never takes reads from the next one when
  // one-window walks put both on free rings.
  always_comb begin
    for (int index = 0; index < NumRings; index++) begin
      next_stripe[index] = ring_active_q[index];
      for (int other = 0; other < NumRings; other++) begin
        if (ring_active_q[other] && !urgent[other] && stripe_before(
                ring_cmd_q[other].stripe, ring_cmd_q[index].stripe
            )) begin
          next_stripe[index] = 1'b0;
        end
      end
    end
  end

  // The flags are registered to keep the stripe compares out of the cycle that starts a
  // fill or a read. A lag of one cycle only delays a change of priority.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_q <= '0;
      next_stripe_q <= '0;
      promoted_q <= 1'b0;
    end else if (flush_i) begin
      urgent_q <= '0;
      next_stripe_q <= '0;
      promoted_q <= 1'b0;
    end else begin
      urgent_q <= urgent;
      next_stripe_q <= next_stripe;
      promoted_q <= promoted && !job_pop[ClassAhead];
    end
  end

  // Urgent rings first, rings of the next stripe only when no urgent ring can start
  assign can_start_urgent = can_start & urgent_q;
  assign arbiter_request = (can_start_urgent != '0) ? can_start_urgent :
      (can_start & next_stripe_q);

  wme_rr_arbiter #(
      .Count(NumRings)
  ) u_ring_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(arbiter_request),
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
    start_o.tiles = (start_o.kind == FillTiles) ? ring_cmd_q[ring].tiles : '0;
    start_o.low_tiles = (start_o.kind == FillTiles) ? ring_cmd_q[ring].low_tiles : '0;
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

  assign repeat_rows = event_count_t'(top_rows_q) + event_count_t'(bottom_rows_q);

  always_ff @(posedge clk_i) begin
    if (load_ring) begin
      ring_cmd_q[cmd_q.window].job_slot <= cmd_q.slot;
      ring_cmd_q[cmd_q.window].chained <= cmd_q.chained;
      ring_cmd_q[cmd_q.window].stride <= cmd_q.stride;
      ring_cmd_q[cmd_q.window].tiles <= tiles_q;
      ring_cmd_q[cmd_q.window].low_tiles <= low_tiles_q;
      // Every beat of the fill counts, including those outside the window rows, and a
      // 10-bit fill writes each repeated row once per plane
      ring_cmd_q[cmd_q.window].tile_events <= {1'b0, tiles_q, 2'b0} +
          {1'b0, low_tiles_q, 2'b0} + repeat_rows + (cmd_q.depth10 ? repeat_rows : '0);
      ring_cmd_q[cmd_q.window].last_column <= last_column_q;
      ring_cmd_q[cmd_q.window].geometry <= load_geometry;
      ring_cmd_q[cmd_q.window].stripe <= cmd_q.stripe;
      ring_column_q[cmd_q.window] <= cmd_q.tile_col0;
      ring_columns_left_q[cmd_q.window] <= cmd_q.num_cols;
      ring_addr_q[cmd_q.window] <= first_addr_q;
      ring_low_addr_q[cmd_q.window] <= low_addr_q;
    end
    for (int index = 0; index < NumRings; index++) begin
      if (start_valid_o && grant[index]) begin
        ring_column_q[index] <= ring_column_q[index] + 1'b1;
        ring_columns_left_q[index] <= ring_columns_left_q[index] - 1'b1;
        ring_addr_q[index] <= ring_addr_q[index] + addr_t'(TileBytes);
        ring_low_addr_q[index] <= ring_low_addr_q[index] + addr_t'(TileBytes);
      end
    end
  end

  // Tile row jobs, queued by class
  assign start_class = !urgent_q[ring];
  assign job_push[ClassUrgent] = start_valid_o && start_o.kind == FillTiles && !start_class;
  assign job_push[ClassAhead] = start_valid_o && start_o.kind == FillTiles && start_class;
  assign job_push_data.addr = ring_addr_q[ring];
  assign job_push_data.low_addr = ring_low_addr_q[ring];
  assign job_push_data.stride = ring_cmd_q[ring].stride;
  assign job_push_data.tiles = ring_cmd_q[ring].tiles;
  assign job_push_data.low_tiles = ring_cmd_q[ring].low_tiles;
  assign job_push_data.slot = start_o.slot;
  assign job_push_data.job_slot = ring_cmd_q[ring].job_slot;
  assign job_push_data.stripe = ring_cmd_q[ring].stripe;

  // Ahead reads in flight
  assign ahead_room = ahead_flight_q < ahead_count_t'(AheadBursts);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_flight_q <= '0;
    end else if (flush_i) begin
      ahead_flight_q <= '0;
    end else begin
      ahead_flight_q <= ahead_flight_q +
          ahead_count_t'(request_done[ClassAhead] && request_marked) -
          ahead_count_t'(ahead_return_i);
    end
  end

  // One request generator per class, one tile read a cycle. The LSB tiles of a fill
  // follow its MSB tiles without a gap.
  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : gen_class
    wme_fifo #(
        .data_t(tile_job_t),
        .Depth (JobDepth)
    ) u_job_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(flush_i),
        .push_valid_i(job_push[class_index]),
        .push_ready_o(job_push_ready[class_index]),
        .push_data_i(job_push_data),
        .pop_valid_o(job_pop_valid[class_index]),
        .pop_ready_i(job_pop[class_index]),
        .pop_data_o(job_pop_data[class_index]),
        .count_o(job_count[class_index])
    );

    assign request_done[class_index] = request_offer[class_index] && fill_req_ready_i;
    assign request_switch[class_index] = request_done[class_index] &&
        request_left_q[class_index] == tile_index_t'(1) && !request_low_q[class_index] &&
        request_low_left_q[class_index] != '0;
    assign request_load[class_index] = !request_valid_q[class_index] ||
        (request_done[class_index] && request_left_q[class_index] == tile_index_t'(1) &&
         !request_switch[class_index]);
    assign job_pop[class_index] = request_load[class_index] && job_pop_valid[class_index] &&
        !flush_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_valid_q[class_index] <= 1'b0;
      end else if (flush_i) begin
        request_valid_q[class_index] <= 1'b0;
      end else if (request_load[class_index]) begin
        request_valid_q[class_index] <= job_pop_valid[class_index];
      end
    end

    always_ff @(posedge clk_i) begin
      if (job_pop[class_index]) begin
        request_addr_q[class_index] <= job_pop_data[class_index].addr;
        request_stride_q[class_index] <= job_pop_data[class_index].stride;
        request_left_q[class_index] <= job_pop_data[class_index].tiles;
        request_tile_q[class_index] <= '0;
        request_low_q[class_index] <= 1'b0;
        request_low_addr_q[class_index] <= job_pop_data[class_index].low_addr;
        request_low_left_q[class_index] <= job_pop_data[class_index].low_tiles;
        request_slot_q[class_index] <= job_pop_data[class_index].slot;
        request_job_slot_q[class_index] <= job_pop_data[class_index].job_slot;
        request_stripe_q[class_index] <= job_pop_data[class_index].stripe;
      end else if (request_switch[class_index]) begin
        request_addr_q[class_index] <= request_low_addr_q[class_index];
        request_left_q[class_index] <= request_low_left_q[class_index];
        request_tile_q[class_index] <= '0;
        request_low_q[class_index] <= 1'b1;
      end else if (request_done[class_index]) begin
        request_addr_q[class_index] <=
            request_addr_q[class_index] + (addr_t'(request_stride_q[class_index]) << 6);
        request_left_q[class_index] <= request_left_q[class_index] - 1'b1;
        request_tile_q[class_index] <= request_tile_q[class_index] + 1'b1;
      end
    end
  end

  // Read choice. A presented read is held until rdma takes it. Otherwise the urgent
  // generator goes first, except that a promoted ahead fill of the same or an older stripe
  // goes before it, because it holds earlier columns. An ahead read that is still ahead
  // goes only when the urgent generator has none, and only with room.
  assign ahead_first = request_valid_q[ClassAhead] && promoted_q &&
      (!request_valid_q[ClassUrgent] ||
       !stripe_before(
      request_stripe_q[ClassUrgent], request_stripe_q[ClassAhead]
  ));

  always_comb begin
    if (held_q) begin
      request_ahead  = held_ahead_q;
      request_marked = held_marked_q;
    end else begin
      request_ahead  = ahead_first || !request_valid_q[ClassUrgent];
      request_marked = request_ahead && !promoted_q;
    end
    request_offer = '0;
    request_offer[ClassUrgent] = !request_ahead && request_valid_q[ClassUrgent] && !flush_i;
    request_offer[ClassAhead] = request_ahead && request_valid_q[ClassAhead] &&
        (!request_marked || ahead_room) && !flush_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_ahead_q <= 1'b0;
      held_marked_q <= 1'b0;
    end else if (flush_i) begin
      held_q <= 1'b0;
      held_ahead_q <= 1'b0;
      held_marked_q <= 1'b0;
    end else begin
      held_q <= fill_req_valid_o && !fill_req_ready_i;
      held_ahead_q <= request_ahead;
      held_marked_q <= request_marked;
    end
  end

  assign request_tag.low = request_low_q[request_ahead];
  assign request_tag.ahead = request_marked;
  assign request_tag.slot = request_slot_q[request_ahead];
  assign request_tag.tile = request_tile_q[request_ahead];

  assign fill_req_valid_o = request_offer != '0;
  assign fill_req_o.addr = request_addr_q[request_ahead];
  assign fill_req_o.slot = request_job_slot_q[request_ahead];
  assign fill_req_o.tag = request_tag;

  assign busy_o = setup_state_q != SetupIdle || ring_active_q != '0 || job_count != '0 ||
      request_valid_q != '0;

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      fill_req_valid_o && !fill_req_ready_i |=> flush_i || (fill_req_valid_o && $stable(
      fill_req_o
  )));
  job_pushed_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (job_push & ~job_push_ready) == '0);
  // Some ring is urgent while any is active
  urgent_ring_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_active_q != '0 |-> urgent != '0);
  // An ahead fill starts only when no urgent ring can
  urgent_fills_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_o && !urgent_q[ring] |-> can_start_urgent == '0);
  // A read that is still ahead goes only when the urgent generator has none
  urgent_reads_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      request_offer[ClassAhead] && request_marked && !held_q |-> !request_valid_q[ClassUrgent]);
  // Promotion of a fill in the ahead generator is final
  promotion_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      request_valid_q[ClassAhead] && promoted_q && !job_pop[ClassAhead] |=> promoted_q);
  // Stripes of the active rings lie within 40 numbers, so the modular order is exact
  for (genvar first = 0; first < NumRings; first++) begin : gen_span_check
    for (genvar second = 0; second < NumRings; second++) begin : gen_span_pair
      stripe_span_small :
      assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
          ring_active_q[first] && ring_active_q[second] |->
          stripe_number_t'(ring_cmd_q[first].stripe - ring_cmd_q[second].stripe) < 40 ||
          stripe_number_t'(ring_cmd_q[second].stripe - ring_cmd_q[first].stripe) < 40);
    end
  end
  ahead_reads_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ahead_flight_q <= ahead_count_t'(AheadBursts));
  ahead_count_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      ahead_return_i |-> ahead_flight_q != '0 || request_done[ClassAhead]);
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
  // Fills ahead belong to the next stripe only
  ahead_fills_of_next_stripe :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_o |-> next_stripe[ring]);
  // A command waits only for rings of earlier stripes, and those never wait for it, so
  // the layout wait cannot close a loop
  for (genvar index = 0; index < NumRings; index++) begin : gen_wait_check
    command_waits_on_earlier :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        cmd_valid_i && setup_state_q == SetupIdle && ring_active_q[index] &&
        (cmd_windows[index] || ring_cmd_q[index].chained && cmd_windows[(index+1)%NumRings]) |->
        stripe_before(
        ring_cmd_q[index].stripe, cmd_i.stripe
    ));
  end
  // A ring that keeps asking starts a fill within one round of the arbiter
  for (genvar index = 0; index < NumRings; index++) begin : gen_progress_check
    ring_start_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        not ((arbiter_request[index] && !grant[index]) [* NumRings]));
  end
  // LSB tiles only for 10-bit fills, at most six for 80 rows
  low_tiles_of_deep_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      (job_push != '0) |-> (job_push_data.low_tiles == '0) == !ring_cmd_q[ring].geometry.depth10 &&
      job_push_data.low_tiles <= tile_index_t'(6));
  low_reads_after_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      fill_req_valid_o && request_tag.low |-> request_low_q[request_ahead] &&
      request_left_q[request_ahead] != '0);
  start_granted_ring_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_o |-> ring_active_q[ring]);
  // The registered flag never claims a slot the slot table holds
  slot_free_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      slot_free_q != '0 |-> (slot_free_q & ~ring_slot_free_i) == '0);
`endif

endmodule
