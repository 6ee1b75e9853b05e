// Write side of the window memory. Tile beats are mapped to window rows through the
// descriptor of their slot and written at once; the rows that repeat picture row 0
// or H-1 go through a small queue, and slots outside the picture are painted from
// the edge column that the edge fill of the same ring left behind. Everything meets
// in one row write a cycle, and beats always win it. Each beat, kept or dropped, and
// each row write is an event of its slot for the completion count. An LSB beat holds
// the low bits of four rows and writes them at once. Edge rows and columns of a 10-bit
// fill are repeated per plane. The copies hold 10-bit samples, so an MSB beat of an
// 8-bit fill writes its zero-extended bytes into both planes.
module wme_swm_write (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Fill starts
    input  logic                                                      start_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the event count is for the slot table
    input  wme_swm_pkg::fill_start_t                                  start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wme_swm_pkg::credit_t                                      repeat_credits_o,
    output logic                     [wme_swm_pkg::NumRings-1:0][1:0] edge_ready_o,
    output logic                     [wme_swm_pkg::NumRings-1:0]      pad_ready_o,

    // Tile beats
    input logic                beat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // rdma reports the error flag, the beat is written as is
    input wme_pkg::read_beat_t beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Row writes into both copies
    output logic                    write_valid_o,
    output wme_swm_pkg::row_write_t write_o,
    output logic                    event_valid_o,
    input  logic                    complete_i,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_swm_pkg::*;

  localparam int unsigned NumEdges = NumRings * 2;
  localparam int unsigned PadCountWidth = 5;

  typedef struct packed {
    window_id_t ring;
    logic left_edge;
    logic right_edge;
    fill_rows_t geometry;
  } slot_desc_t;

  typedef struct packed {
    slot_id_t slot;
    row_t first;
    row_t last;
    logic high;
    logic low;
    row_data_t data;
    low_row_t low_data;
  } repeat_item_t;

  slot_desc_t [NumSlots-1:0] desc_q;

  // Beat stages
  logic beat_valid_q;
  row_data_t beat_raw_q;
  logic [1:0] beat_index_q;
  slot_id_t beat_slot_q;
  tile_index_t beat_tile_q;
  logic beat_low_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the ahead flag is for the fill side
  tile_tag_t beat_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  fill_rows_t beat_geometry;
  logic beat_right_edge;
  window_row_t beat_row;
  window_row_t [LowLanes-1:0] lane_row;
  logic [LowLanes-1:0] lane_in_window;
  logic [LowLanes-1:0] lane_top;
  logic [LowLanes-1:0] lane_bottom;
  logic [1:0] edge_lane;
  row_data_t beat_data;
  low_row_t [LowLanes-1:0] beat_low_data;
  row_data_t shallow_data;
  low_row_t shallow_low_data;

  logic row_beat_q;
  logic row_valid_q;
  logic row_low_q;
  logic row_depth10_q;
  logic [LowLanes-1:0] row_lanes_q;
  row_t [LowLanes-1:0] row_lane_rows_q;
  slot_id_t row_slot_q;
  row_t row_q;
  row_data_t row_data_q;
  low_row_t [LowLanes-1:0] row_low_data_q;
  logic row_top_q;
  logic row_bottom_q;
  logic [1:0] row_edge_lane_q;
  row_t row_top_rows_q;
  logic [7:0] row_last_row_q;
  row_t row_rows_q;

  // Repeat queue
  logic repeat_push;
  repeat_item_t repeat_push_data;
  logic repeat_push_ready;
  logic repeat_valid;
  logic repeat_pop;
  repeat_item_t repeat_head;
  logic [$clog2(RepeatDepth+1)-1:0] repeat_count;
  row_t repeat_offset_q;
  row_t repeat_row;
  logic repeat_take;
  credit_t credits_q;
  logic [2:0] credits_taken;

  // Padding and edge columns
  logic [NumEdges-1:0] edge_busy_q;
  logic [NumEdges-1:0] edge_valid_q;
  logic [NumEdges-1:0] pad_armed_q;
  logic [NumEdges-1:0][PadCountWidth-1:0] pad_count_q;
  ring_position_t [NumEdges-1:0] pad_index_q;
  logic [NumEdges-1:0] pad_chained_q;
  row_t [NumEdges-1:0] pad_rows_q;
  row_t [NumEdges-1:0] pad_row_q;
  pixel_t [NumEdges-1:0] pad_pixel;
  logic [WindowRows-1:0] low_column_write;
  logic [WindowRows-1:0][LowBits-1:0] low_column_left;
  logic [WindowRows-1:0][LowBits-1:0] low_column_right;
  logic [NumEdges-1:0] pad_run;
  logic [NumEdges-1:0] pad_grant;
  logic [$clog2(NumEdges)-1:0] pad_grant_index;
  logic pad_grant_valid;
  logic pad_take;

  // Row write
  logic write_valid_q;
  logic event_valid_q;
  row_write_t write_q;
  row_write_t write_next;
  window_id_t write_ring;
  logic write_left_edge;
  logic write_right_edge;
  logic [3:0] write_last_pixel;

  // Slot descriptors
  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      desc_q[start_i.slot].ring <= start_i.ring;
      desc_q[start_i.slot].left_edge <= start_i.kind == FillTiles && start_i.left_edge;
      desc_q[start_i.slot].right_edge <= start_i.kind == FillTiles && start_i.right_edge;
      desc_q[start_i.slot].geometry <= start_i.geometry;
    end
  end

  // Beat capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_i && !flush_i;
    end
  end

  assign beat_tag = tile_tag_t'(beat_i.tag);

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      beat_raw_q   <= beat_i.data;
      beat_index_q <= beat_i.beat;
      beat_slot_q  <= beat_tag.slot;
      beat_tile_q  <= beat_tag.tile;
      beat_low_q   <= beat_tag.low;
    end
  end

  // Window rows of the beat: one for an MSB beat, four for an LSB beat (lane i is row
  // i of its MSB tile), with the rows that repeat an edge row
  assign beat_geometry = desc_q[beat_slot_q].geometry;
  assign beat_right_edge = desc_q[beat_slot_q].right_edge;
  assign beat_row = beat_geometry.offset + window_row_t'({beat_tile_q, beat_index_q});

  always_comb begin
    edge_lane = '0;
    for (int lane = 0; lane < LowLanes; lane++) begin
      lane_row[lane] = beat_low_q ?
          beat_geometry.low_offset + window_row_t'({beat_tile_q, beat_index_q, 2'(lane)}) :
          beat_row;
      lane_in_window[lane] = !lane_row[lane][8] &&
          lane_row[lane] < window_row_t'({1'b0, beat_geometry.rows}) &&
          lane_row[lane] <= window_row_t'(beat_geometry.last_row) && (beat_low_q || lane == 0);
      lane_top[lane] = lane_in_window[lane] && beat_geometry.top_repeat &&
          lane_row[lane] == window_row_t'({1'b0, beat_geometry.top_rows});
      lane_bottom[lane] = lane_in_window[lane] && beat_geometry.bottom_repeat &&
          lane_row[lane] == window_row_t'(beat_geometry.last_row);
      if (lane_top[lane] || lane_bottom[lane]) edge_lane = 2'(lane);
    end
  end

  // Pixels past the right edge replaced by the last one, in both planes
  always_comb begin
    msb_t last;
    last = beat_raw_q[beat_geometry.last_pixel*MsbWidth+:MsbWidth];
    for (int pixel = 0; pixel < SlotPixels; pixel++) begin
      beat_data[pixel*MsbWidth+:MsbWidth] = beat_raw_q[pixel*MsbWidth+:MsbWidth];
      if (beat_right_edge && 4'(pixel) > beat_geometry.last_pixel) begin
        beat_data[pixel*MsbWidth+:MsbWidth] = last;
      end
    end
  end

  // Zero-extended bytes of an 8-bit fill, split at the plane boundary
  always_comb begin
    for (int pixel = 0; pixel < SlotPixels; pixel++) begin
      shallow_data[pixel*MsbWidth+:MsbWidth] =
          {{LowBits{1'b0}}, beat_data[pixel*MsbWidth+LowBits+:MsbWidth-LowBits]};
      shallow_low_data[pixel*LowBits+:LowBits] = beat_data[pixel*MsbWidth+:LowBits];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LowLanes; lane++) begin
      low_row_t raw;
      logic [LowBits-1:0] last;
      raw  = beat_raw_q[lane*LowRowBits+:LowRowBits];
      last = raw[beat_geometry.last_pixel*LowBits+:LowBits];
      for (int pixel = 0; pixel < SlotPixels; pixel++) begin
        beat_low_data[lane][pixel*LowBits+:LowBits] = raw[pixel*LowBits+:LowBits];
        if (beat_right_edge && 4'(pixel) > beat_geometry.last_pixel) begin
          beat_low_data[lane][pixel*LowBits+:LowBits] = last;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_beat_q  <= 1'b0;
      row_valid_q <= 1'b0;
    end else begin
      row_beat_q  <= beat_valid_q && !flush_i;
      row_valid_q <= beat_valid_q && lane_in_window != '0 && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      row_slot_q <= beat_slot_q;
      row_low_q <= beat_low_q;
      row_depth10_q <= beat_geometry.depth10;
      row_lanes_q <= lane_in_window;
      for (int lane = 0; lane < LowLanes; lane++) row_lane_rows_q[lane] <= row_t'(lane_row[lane]);
      row_q <= row_t'(lane_row[0]);
      row_data_q <= beat_geometry.depth10 ? beat_data : shallow_data;
      row_low_data_q <= beat_low_data;
      if (!beat_low_q) row_low_data_q[0] <= shallow_low_data;
      row_top_q <= lane_top != '0;
      row_bottom_q <= lane_bottom != '0;
      row_edge_lane_q <= edge_lane;
      row_top_rows_q <= beat_geometry.top_rows;
      row_last_row_q <= beat_geometry.last_row;
      row_rows_q <= beat_geometry.rows;
    end
  end

  // Rows above and below the picture
  assign repeat_push = row_valid_q && (row_top_q || row_bottom_q);
  assign repeat_push_data.slot = row_slot_q;
  assign repeat_push_data.first = row_top_q ? '0 : row_t'(row_last_row_q + 1'b1);
  assign repeat_push_data.last = row_top_q ? row_top_rows_q - 1'b1 : row_rows_q - 1'b1;
  assign repeat_push_data.high = !row_low_q;
  assign repeat_push_data.low = row_low_q || !row_depth10_q;
  assign repeat_push_data.data = row_data_q;
  assign repeat_push_data.low_data = row_low_data_q[row_edge_lane_q];

  wme_fifo #(
      .data_t(repeat_item_t),
      .Depth (RepeatDepth)
  ) u_repeat_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .push_valid_i(repeat_push),
      .push_ready_o(repeat_push_ready),
      .push_data_i(repeat_push_data),
      .pop_valid_o(repeat_valid),
      .pop_ready_i(repeat_pop),
      .pop_data_o(repeat_head),
      .count_o(repeat_count)
  );

  assign repeat_row  = repeat_head.first + repeat_offset_q;
  assign repeat_take = !row_beat_q && repeat_valid;
  assign repeat_pop  = repeat_take && repeat_row == repeat_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repeat_offset_q <= '0;
    end else if (flush_i) begin
      repeat_offset_q <= '0;
    end else if (repeat_pop) begin
      repeat_offset_q <= '0;
    end else if (repeat_take) begin
      repeat_offset_q <= repeat_offset_q + 1'b1;
    end
  end

  // Queue entries are reserved when a fill that needs them starts
  assign credits_taken = (start_valid_i && start_i.kind == FillTiles) ?
      (3'(start_i.geometry.top_repeat) + 3'(start_i.geometry.bottom_repeat)) <<
      start_i.geometry.depth10 : 3'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= credit_t'(RepeatDepth);
    end else if (flush_i) begin
      credits_q <= credit_t'(RepeatDepth);
    end else begin
      credits_q <= credits_q - credit_t'(credits_taken) + credit_t'(repeat_pop);
    end
  end

  assign repeat_credits_o = credits_q;

  // Edge columns and padding, one job per ring and side
  assign write_ring = desc_q[write_q.slot].ring;
  assign write_left_edge = desc_q[write_q.slot].left_edge;
  assign write_right_edge = desc_q[write_q.slot].right_edge;
  assign write_last_pixel = desc_q[write_q.slot].geometry.last_pixel;

  // Low bits of the edge columns, decoded once for every ring and side
  always_comb begin
    low_column_write = '0;
    low_column_left  = '0;
    low_column_right = '0;
    for (int row = 0; row < WindowRows; row++) begin
      for (int lane = 0; lane < LowLanes; lane++) begin
        if (write_q.low[lane] && write_q.low_rows[lane] == row_t'(row)) begin
          low_column_write[row] = 1'b1;
          low_column_left[row]  = write_q.low_data[lane][LowBits-1:0];
          low_column_right[row] = write_q.low_data[lane][write_last_pixel*LowBits+:LowBits];
        end
      end
    end
  end

  for (genvar edge_index = 0; edge_index < NumEdges; edge_index++) begin : gen_edge
    localparam int unsigned Ring = edge_index / 2;
    localparam int unsigned Side = edge_index % 2;

    msb_t column_q[WindowRows];
    logic [LowBits-1:0] low_column_q[WindowRows];
    logic edge_start;
    logic edge_event;
    logic edge_done;
    logic edge_write;
    logic pad_start;
    logic slot_done;
    fill_kind_e pad_kind;

    assign pad_kind = (Side == SideLeft) ? FillPadLeft : FillPadRight;
    assign edge_start = start_valid_i && start_i.kind == FillTiles &&
        start_i.ring == window_id_t'(Ring) &&
        ((Side == SideLeft) ? start_i.left_edge : start_i.right_edge);
    assign edge_event = event_valid_q && write_ring == window_id_t'(Ring) &&
        ((Side == SideLeft) ? write_left_edge : write_right_edge);
    assign edge_write = edge_event && write_valid_q;
    assign edge_done = edge_event && complete_i;
    assign pad_start = start_valid_i && start_i.kind == pad_kind &&
        start_i.ring == window_id_t'(Ring);
    assign slot_done = pad_take && pad_grant[edge_index] &&
        pad_row_q[edge_index] == pad_rows_q[edge_index] - 1'b1;

    assign pad_run[edge_index] = pad_count_q[edge_index] != '0 && edge_valid_q[edge_index] &&
        !pad_armed_q[edge_index];
    assign edge_ready_o[Ring][Side] = !edge_busy_q[edge_index] &&
        (pad_count_q[edge_index] == '0 || pad_armed_q[edge_index]);
    // The row never passes the window; the guard only keeps the index inside the array
    always_comb begin
      row_t row;
      row = (pad_row_q[edge_index] < row_t'(WindowRows)) ? pad_row_q[edge_index] : '0;
      pad_pixel[edge_index] = {column_q[row], low_column_q[row]};
    end

    always_ff @(posedge clk_i) begin
      if (edge_write && write_q.high) begin
        column_q[write_q.row] <= (Side == SideLeft) ? write_q.data[MsbWidth-1:0] :
            write_q.data[write_last_pixel*MsbWidth+:MsbWidth];
      end
      for (int row = 0; row < WindowRows; row++) begin
        if (edge_write && low_column_write[row]) begin
          low_column_q[row] <= (Side == SideLeft) ? low_column_left[row] : low_column_right[row];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        edge_busy_q[edge_index] <= 1'b0;
        edge_valid_q[edge_index] <= 1'b0;
        pad_armed_q[edge_index] <= 1'b0;
        pad_count_q[edge_index] <= '0;
        pad_row_q[edge_index] <= '0;
      end else if (flush_i) begin
        edge_busy_q[edge_index] <= 1'b0;
        edge_valid_q[edge_index] <= 1'b0;
        pad_armed_q[edge_index] <= 1'b0;
        pad_count_q[edge_index] <= '0;
        pad_row_q[edge_index] <= '0;
      end else begin
        if (edge_start) begin
          edge_busy_q[edge_index]  <= 1'b1;
          edge_valid_q[edge_index] <= 1'b0;
          pad_armed_q[edge_index]  <= 1'b0;
        end else if (edge_done) begin
          edge_busy_q[edge_index]  <= 1'b0;
          edge_valid_q[edge_index] <= 1'b1;
        end
        if (pad_start && Side == SideLeft) pad_armed_q[edge_index] <= 1'b1;
        pad_count_q[edge_index] <= pad_count_q[edge_index] + PadCountWidth'(pad_start) -
            PadCountWidth'(slot_done);
        if (slot_done) begin
          pad_row_q[edge_index] <= '0;
        end else if (pad_take && pad_grant[edge_index]) begin
          pad_row_q[edge_index] <= pad_row_q[edge_index] + 1'b1;
        end
      end
    end

`ifndef SYNTHESIS
    // An edge column counts as valid only once rows of its fill have been written
    logic edge_written_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) edge_written_q <= 1'b0;
      else if (flush_i || edge_start) edge_written_q <= 1'b0;
      else if (edge_write) edge_written_q <= 1'b1;
    end

    edge_valid_after_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        edge_valid_q[edge_index] |-> edge_written_q);
`endif

    // Pads of one side are consecutive fills, so the job only needs its first slot
    always_ff @(posedge clk_i) begin
      if (pad_start && pad_count_q[edge_index] == '0) begin
        pad_index_q[edge_index] <= start_i.ring_index;
        pad_chained_q[edge_index] <= start_i.chained;
        pad_rows_q[edge_index] <= start_i.geometry.rows;
      end else if (slot_done) begin
        pad_index_q[edge_index][2:0] <= pad_index_q[edge_index][2:0] + 1'b1;
        pad_index_q[edge_index][3] <= pad_chained_q[edge_index] &&
            (pad_index_q[edge_index][3] ^ (pad_index_q[edge_index][2:0] == 3'd7));
      end
    end

`ifndef SYNTHESIS
    edge_start_when_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        edge_start |-> edge_ready_o[Ring][Side]);
    pad_count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pad_count_q[edge_index] <= PadCountWidth'(16));
`endif
  end

  wme_rr_arbiter #(
      .Count(NumEdges)
  ) u_pad_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(pad_run),
      .accept_i(pad_take),
      .grant_o(pad_grant),
      .grant_index_o(pad_grant_index),
      .grant_valid_o(pad_grant_valid)
  );

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_pad_ready
    assign pad_ready_o[ring] = pad_count_q[ring*2+SideLeft] == '0 || pad_armed_q[ring*2+SideLeft];
  end

  assign pad_take = !row_beat_q && !repeat_valid && pad_grant_valid && !flush_i;

  // One row write a cycle: beats first, then repeated rows, then padding
  always_comb begin
    pixel_t pixel;
    pixel = pad_pixel[pad_grant_index];
    write_next.slot = row_slot_q;
    write_next.high = !row_low_q;
    write_next.row = row_q;
    write_next.data = row_data_q;
    write_next.low = row_low_q ? row_lanes_q : {3'b000, !row_depth10_q};
    write_next.low_rows = row_lane_rows_q;
    write_next.low_data = row_low_data_q;
    if (!row_beat_q) begin
      write_next.low_rows = '0;
      write_next.low_data = '0;
      if (repeat_valid) begin
        write_next.slot = repeat_head.slot;
        write_next.high = repeat_head.high;
        write_next.row = repeat_row;
        write_next.data = repeat_head.data;
        write_next.low = {3'b000, repeat_head.low};
        write_next.low_rows[0] = repeat_row;
        write_next.low_data[0] = repeat_head.low_data;
      end else begin
        write_next.slot = {pad_grant_index[2:1], 3'b0} + slot_id_t'(pad_index_q[pad_grant_index]);
        write_next.high = 1'b1;
        write_next.row = pad_row_q[pad_grant_index];
        write_next.data = {SlotPixels{pixel[SampleWidth-1:LowBits]}};
        write_next.low = 4'b0001;
        write_next.low_rows[0] = pad_row_q[pad_grant_index];
        write_next.low_data[0] = {SlotPixels{pixel[LowBits-1:0]}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      write_valid_q <= (row_valid_q || repeat_take || pad_take) && !flush_i;
      event_valid_q <= (row_beat_q || repeat_take || pad_take) && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_q <= write_next;
  end

  assign write_valid_o = write_valid_q;
  assign event_valid_o = event_valid_q;
  assign write_o = write_q;

  assign busy_o = beat_valid_q || row_beat_q || event_valid_q || repeat_valid || pad_count_q != '0;

`ifndef SYNTHESIS
  repeat_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      repeat_push |-> repeat_push_ready);
  repeat_one_side :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      row_valid_q |-> !(row_top_q && row_bottom_q));
  credits_cover_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      credits_q + credit_t'(repeat_count) <= credit_t'(RepeatDepth));
  credits_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      credit_t'(credits_taken) <= credits_q);
  pad_take_has_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      pad_take |-> pad_count_q[pad_grant_index] != '0);
  write_row_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      write_valid_q && write_q.high |-> write_q.row < row_t'(WindowRows));

  // Beats of each slot since its fill started, by plane
  logic event_beat_q;
  logic event_low_q;
  event_count_t [NumSlots-1:0] high_beats_q;
  event_count_t [NumSlots-1:0] low_beats_q;
  tile_index_t [NumSlots-1:0] high_tiles_q;
  tile_index_t [NumSlots-1:0] low_tiles_q;
  event_count_t high_seen;
  event_count_t low_seen;

  always_ff @(posedge clk_i) begin
    event_beat_q <= row_beat_q;
    event_low_q  <= row_beat_q && row_low_q;
    if (start_valid_i) begin
      high_beats_q[start_i.slot] <= '0;
      low_beats_q[start_i.slot]  <= '0;
      high_tiles_q[start_i.slot] <= start_i.tiles;
      low_tiles_q[start_i.slot]  <= start_i.low_tiles;
    end
    if (event_valid_q && event_beat_q && event_low_q) low_beats_q[write_q.slot] <= low_seen;
    if (event_valid_q && event_beat_q && !event_low_q) high_beats_q[write_q.slot] <= high_seen;
  end

  assign high_seen = high_beats_q[write_q.slot] + event_count_t'(event_beat_q && !event_low_q);
  assign low_seen  = low_beats_q[write_q.slot] + event_count_t'(event_beat_q && event_low_q);

  // A slot is complete only with every beat of both planes
  complete_with_all_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      complete_i |-> high_seen == {1'b0, high_tiles_q[write_q.slot], 2'b00} &&
      low_seen == {1'b0, low_tiles_q[write_q.slot], 2'b00});
  low_tiles_only_deep :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      start_valid_i && !start_i.geometry.depth10 |-> start_i.low_tiles == '0);
  low_beat_of_deep_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      beat_valid_q && beat_low_q |-> beat_geometry.depth10);
  // Rows of an 8-bit slot write both planes of one row, with bytes for samples
  shallow_rows_both_planes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      write_valid_q && !desc_q[write_q.slot].geometry.depth10 |->
      write_q.high && write_q.low == 4'b0001 && (write_q.data & {SlotPixels{8'hc0}}) == '0);
  deep_beats_one_plane :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      write_valid_q && event_beat_q && desc_q[write_q.slot].geometry.depth10 |->
      (write_q.high == !event_low_q) && (event_low_q || write_q.low == '0));
  // Lanes hold consecutive rows inside the window, so they meet distinct row banks
  for (genvar lane = 0; lane < LowLanes; lane++) begin : gen_lane_check
    low_lane_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        write_valid_q && write_q.low[lane] |-> write_q.low_rows[lane] < row_t'(WindowRows) &&
        write_q.low_rows[lane] == write_q.low_rows[0] + row_t'(lane));
  end
  edge_lane_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      beat_valid_q |-> $onehot0(lane_top | lane_bottom));
`endif

endmodule
