// Write side of the chroma copy. Chroma beats are mapped to window rows through the
// descriptor of their slot, as the luma write side does, with pairs for pixels: an
// MSB beat is one row of 8 pairs, an LSB beat the low bits of four rows. Rows above
// and below the chroma picture go through a small queue, and slots left or right of
// it are painted from the edge column that the edge fill of the same ring left behind.
// Beats win the single row write of each cycle, then repeated rows, then padding, and
// each beat, kept or dropped, and each row write is an event of its slot.
module wme_swm_chroma_write (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Fill starts
    input logic start_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the tile counts are for the event count
    input wme_swm_chroma_pkg::chroma_start_t start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wme_swm_chroma_pkg::chroma_credit_t repeat_credits_o,
    output logic [wme_swm_chroma_pkg::ChromaRings-1:0][1:0] edge_ready_o,
    output logic [wme_swm_chroma_pkg::ChromaRings-1:0] pad_ready_o,

    // Chroma beats
    input logic                             beat_valid_i,
    input wme_swm_chroma_pkg::chroma_beat_t beat_i,

    // Row writes into the copy
    output logic                              write_valid_o,
    output wme_swm_chroma_pkg::chroma_write_t write_o,
    output logic                              event_valid_o,
    input  logic                              complete_i,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_swm_chroma_pkg::*;

  localparam int unsigned NumEdges = ChromaRings * 2;
  localparam int unsigned PadCountWidth = 5;

  typedef logic [PairHighBits-1:0] pair_high_t;
  typedef logic [PairLowBits-1:0] pair_low_t;

  typedef struct packed {
    window_id_t ring;
    logic left_edge;
    logic right_edge;
    chroma_rows_t geometry;
  } slot_desc_t;

  typedef struct packed {
    chroma_slot_t slot;
    chroma_row_t first;
    chroma_row_t last;
    logic high;
    logic low;
    chroma_row_data_t data;
    chroma_low_row_t low_data;
  } repeat_item_t;

  slot_desc_t [ChromaSlots-1:0] desc_q;

  // Beat stages
  logic beat_valid_q;
  chroma_row_data_t beat_raw_q;
  logic [1:0] beat_index_q;
  chroma_slot_t beat_slot_q;
  chroma_tile_t beat_tile_q;
  logic beat_low_q;
  chroma_rows_t beat_geometry;
  logic beat_right_edge;
  chroma_window_row_t [ChromaLanes-1:0] lane_row;
  logic [ChromaLanes-1:0] lane_in_window;
  logic [ChromaLanes-1:0] lane_top;
  logic [ChromaLanes-1:0] lane_bottom;
  logic [1:0] edge_lane;
  chroma_row_data_t beat_data;
  chroma_low_row_t [ChromaLanes-1:0] beat_low_data;
  chroma_row_data_t shallow_data;
  chroma_low_row_t shallow_low_data;

  logic row_beat_q;
  logic row_valid_q;
  logic row_low_q;
  logic row_depth10_q;
  logic [ChromaLanes-1:0] row_lanes_q;
  chroma_row_t [ChromaLanes-1:0] row_lane_rows_q;
  chroma_slot_t row_slot_q;
  chroma_row_data_t row_data_q;
  chroma_low_row_t [ChromaLanes-1:0] row_low_data_q;
  logic row_top_q;
  logic row_bottom_q;
  logic [1:0] row_edge_lane_q;
  chroma_row_t row_top_rows_q;
  chroma_row_t row_last_row_q;
  chroma_row_t row_rows_q;

  // Repeat queue
  logic repeat_push;
  repeat_item_t repeat_push_data;
  logic repeat_push_ready;
  logic repeat_valid;
  logic repeat_pop;
  repeat_item_t repeat_head;
  logic [$clog2(ChromaRepeatDepth+1)-1:0] repeat_count;
  chroma_row_t repeat_offset_q;
  chroma_row_t repeat_row;
  logic repeat_take;
  chroma_credit_t credits_q;
  logic [2:0] credits_taken;

  // Padding and edge columns
  logic [NumEdges-1:0] edge_busy_q;
  logic [NumEdges-1:0] edge_valid_q;
  logic [NumEdges-1:0] pad_armed_q;
  logic [NumEdges-1:0][PadCountWidth-1:0] pad_count_q;
  chroma_position_t [NumEdges-1:0] pad_index_q;
  logic [NumEdges-1:0] pad_chained_q;
  chroma_row_t [NumEdges-1:0] pad_rows_q;
  chroma_row_t [NumEdges-1:0] pad_row_q;
  pair_high_t [NumEdges-1:0] pad_high;
  pair_low_t [NumEdges-1:0] pad_low;
  logic [ChromaRows-1:0] low_column_write;
  pair_low_t [ChromaRows-1:0] low_column_left;
  pair_low_t [ChromaRows-1:0] low_column_right;
  logic [NumEdges-1:0] pad_run;
  logic [NumEdges-1:0] pad_grant;
  logic [$clog2(NumEdges)-1:0] pad_grant_index;
  logic pad_grant_valid;
  logic pad_take;

  // Row write
  logic write_valid_q;
  logic event_valid_q;
  chroma_write_t write_q;
  chroma_write_t write_next;
  window_id_t write_ring;
  logic write_left_edge;
  logic write_right_edge;
  logic [2:0] write_last_pair;

  // Slot descriptors
  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      desc_q[start_i.slot].ring <= start_i.ring;
      desc_q[start_i.slot].left_edge <= start_i.kind == ChromaFillTiles && start_i.left_edge;
      desc_q[start_i.slot].right_edge <= start_i.kind == ChromaFillTiles && start_i.right_edge;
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

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      beat_raw_q   <= beat_i.data;
      beat_index_q <= beat_i.beat;
      beat_slot_q  <= beat_i.slot;
      beat_tile_q  <= beat_i.tile;
      beat_low_q   <= beat_i.low;
    end
  end

  // Window rows of the beat, one for an MSB beat and four for an LSB beat, with the
  // rows that repeat the first or last chroma row of the picture
  assign beat_geometry   = desc_q[beat_slot_q].geometry;
  assign beat_right_edge = desc_q[beat_slot_q].right_edge;

  always_comb begin
    edge_lane = '0;
    for (int lane = 0; lane < ChromaLanes; lane++) begin
      lane_row[lane] = beat_low_q ?
          beat_geometry.low_offset + chroma_window_row_t'({beat_tile_q, beat_index_q, 2'(lane)}) :
          beat_geometry.offset + chroma_window_row_t'({beat_tile_q, beat_index_q});
      lane_in_window[lane] = !lane_row[lane][ChromaRowWidth] &&
          lane_row[lane] < chroma_window_row_t'({1'b0, beat_geometry.rows}) &&
          lane_row[lane] <= chroma_window_row_t'({1'b0, beat_geometry.last_row}) &&
          (beat_low_q || lane == 0);
      lane_top[lane] = lane_in_window[lane] && beat_geometry.top_repeat &&
          lane_row[lane] == chroma_window_row_t'({1'b0, beat_geometry.top_rows});
      lane_bottom[lane] = lane_in_window[lane] && beat_geometry.bottom_repeat &&
          lane_row[lane] == chroma_window_row_t'({1'b0, beat_geometry.last_row});
      if (lane_top[lane] || lane_bottom[lane]) edge_lane = 2'(lane);
    end
  end

  // Pairs past the right edge take the last pair, in both planes
  always_comb begin
    pair_high_t last;
    last = beat_raw_q[beat_geometry.last_pair*PairHighBits+:PairHighBits];
    for (int pair = 0; pair < SlotPairs; pair++) begin
      beat_data[pair*PairHighBits+:PairHighBits] = beat_raw_q[pair*PairHighBits+:PairHighBits];
      if (beat_right_edge && 3'(pair) > beat_geometry.last_pair) begin
        beat_data[pair*PairHighBits+:PairHighBits] = last;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < ChromaLanes; lane++) begin
      chroma_low_row_t raw;
      pair_low_t last;
      raw  = beat_raw_q[lane*ChromaLowRowBits+:ChromaLowRowBits];
      last = raw[beat_geometry.last_pair*PairLowBits+:PairLowBits];
      for (int pair = 0; pair < SlotPairs; pair++) begin
        beat_low_data[lane][pair*PairLowBits+:PairLowBits] = raw[pair*PairLowBits+:PairLowBits];
        if (beat_right_edge && 3'(pair) > beat_geometry.last_pair) begin
          beat_low_data[lane][pair*PairLowBits+:PairLowBits] = last;
        end
      end
    end
  end

  // Zero-extended bytes of an 8-bit fill, split at the plane boundary
  always_comb begin
    for (int index = 0; index < 2 * SlotPairs; index++) begin
      shallow_data[index*MsbWidth+:MsbWidth] = {
        {LsbBitsPerSample{1'b0}},
        beat_data[index*MsbWidth+LsbBitsPerSample+:MsbWidth-LsbBitsPerSample]
      };
      shallow_low_data[index*LsbBitsPerSample+:LsbBitsPerSample] =
          beat_data[index*MsbWidth+:LsbBitsPerSample];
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
      for (int lane = 0; lane < ChromaLanes; lane++) begin
        row_lane_rows_q[lane] <= chroma_row_t'(lane_row[lane]);
      end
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
  assign repeat_push_data.first = row_top_q ? '0 : row_last_row_q + 1'b1;
  assign repeat_push_data.last = row_top_q ? row_top_rows_q - 1'b1 : row_rows_q - 1'b1;
  assign repeat_push_data.high = !row_low_q;
  assign repeat_push_data.low = row_low_q || !row_depth10_q;
  assign repeat_push_data.data = row_data_q;
  assign repeat_push_data.low_data = row_low_data_q[row_edge_lane_q];

  wme_fifo #(
      .data_t(repeat_item_t),
      .Depth (ChromaRepeatDepth)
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
    end else if (flush_i || repeat_pop) begin
      repeat_offset_q <= '0;
    end else if (repeat_take) begin
      repeat_offset_q <= repeat_offset_q + 1'b1;
    end
  end

  // Queue entries are reserved when a fill that needs them starts
  assign credits_taken = (start_valid_i && start_i.kind == ChromaFillTiles) ?
      (3'(start_i.geometry.top_repeat) + 3'(start_i.geometry.bottom_repeat)) <<
      start_i.geometry.depth10 : 3'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= chroma_credit_t'(ChromaRepeatDepth);
    end else if (flush_i) begin
      credits_q <= chroma_credit_t'(ChromaRepeatDepth);
    end else begin
      credits_q <= credits_q - chroma_credit_t'(credits_taken) + chroma_credit_t'(repeat_pop);
    end
  end

  assign repeat_credits_o = credits_q;

  // Edge columns and padding, one job per ring and side
  assign write_ring = desc_q[write_q.slot].ring;
  assign write_left_edge = desc_q[write_q.slot].left_edge;
  assign write_right_edge = desc_q[write_q.slot].right_edge;
  assign write_last_pair = desc_q[write_q.slot].geometry.last_pair;

  // Low bits of the edge columns, decoded once for every ring and side
  always_comb begin
    low_column_write = '0;
    low_column_left  = '0;
    low_column_right = '0;
    for (int row = 0; row < ChromaRows; row++) begin
      for (int lane = 0; lane < ChromaLanes; lane++) begin
        if (write_q.low[lane] && write_q.low_rows[lane] == chroma_row_t'(row)) begin
          low_column_write[row] = 1'b1;
          low_column_left[row]  = write_q.low_data[lane][PairLowBits-1:0];
          low_column_right[row] = write_q.low_data[lane][write_last_pair*PairLowBits+:PairLowBits];
        end
      end
    end
  end

  for (genvar edge_index = 0; edge_index < NumEdges; edge_index++) begin : gen_edge
    localparam int unsigned Ring = edge_index / 2;
    localparam int unsigned Side = edge_index % 2;

    pair_high_t column_q[ChromaRows];
    pair_low_t low_column_q[ChromaRows];
    logic edge_start;
    logic edge_event;
    logic edge_done;
    logic edge_write;
    logic pad_start;
    logic slot_done;
    chroma_fill_kind_e pad_kind;

    assign pad_kind = (Side == ChromaSideLeft) ? ChromaFillPadLeft : ChromaFillPadRight;
    assign edge_start = start_valid_i && start_i.kind == ChromaFillTiles &&
        start_i.ring == window_id_t'(Ring) &&
        ((Side == ChromaSideLeft) ? start_i.left_edge : start_i.right_edge);
    assign edge_event = event_valid_q && write_ring == window_id_t'(Ring) &&
        ((Side == ChromaSideLeft) ? write_left_edge : write_right_edge);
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
      chroma_row_t row;
      row = (pad_row_q[edge_index] < chroma_row_t'(ChromaRows)) ? pad_row_q[edge_index] : '0;
      pad_high[edge_index] = column_q[row];
      pad_low[edge_index] = low_column_q[row];
    end

    always_ff @(posedge clk_i) begin
      if (edge_write && write_q.high) begin
        column_q[write_q.row] <= (Side == ChromaSideLeft) ? write_q.data[PairHighBits-1:0] :
            write_q.data[write_last_pair*PairHighBits+:PairHighBits];
      end
      for (int row = 0; row < ChromaRows; row++) begin
        if (edge_write && low_column_write[row]) begin
          low_column_q[row] <= (Side == ChromaSideLeft) ? low_column_left[row] : low_column_right[row];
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
        if (pad_start && Side == ChromaSideLeft) pad_armed_q[edge_index] <= 1'b1;
        pad_count_q[edge_index] <= pad_count_q[edge_index] + PadCountWidth'(pad_start) -
            PadCountWidth'(slot_done);
        if (slot_done) begin
          pad_row_q[edge_index] <= '0;
        end else if (pad_take && pad_grant[edge_index]) begin
          pad_row_q[edge_index] <= pad_row_q[edge_index] + 1'b1;
        end
      end
    end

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
    edge_start_when_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        edge_start |-> edge_ready_o[Ring][Side]);
    left_pad_when_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        pad_start && Side == ChromaSideLeft |-> pad_ready_o[Ring]);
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

  for (genvar ring = 0; ring < ChromaRings; ring++) begin : gen_pad_ready
    assign pad_ready_o[ring] = pad_count_q[ring*2+ChromaSideLeft] == '0 || pad_armed_q[ring*2+ChromaSideLeft];
  end

  assign pad_take = !row_beat_q && !repeat_valid && pad_grant_valid && !flush_i;

  // One row write a cycle: beats first, then repeated rows, then padding
  always_comb begin
    write_next.slot = row_slot_q;
    write_next.high = !row_low_q;
    write_next.row = row_lane_rows_q[0];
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
        write_next.slot = {pad_grant_index[2:1], 3'b0} + chroma_slot_t'(pad_index_q[pad_grant_index]);
        write_next.high = 1'b1;
        write_next.row = pad_row_q[pad_grant_index];
        write_next.data = {SlotPairs{pad_high[pad_grant_index]}};
        write_next.low = 4'b0001;
        write_next.low_rows[0] = pad_row_q[pad_grant_index];
        write_next.low_data[0] = {SlotPairs{pad_low[pad_grant_index]}};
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
  /* verilator lint_off SYNCASYNCNET */  // the lint counts disable iff as a synchronous reset use
  repeat_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      repeat_push |-> repeat_push_ready);
  repeat_one_side :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      row_valid_q |-> !(row_top_q && row_bottom_q));
  credits_cover_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      credits_q + chroma_credit_t'(repeat_count) <= chroma_credit_t'(ChromaRepeatDepth));
  credits_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      chroma_credit_t'(credits_taken) <= credits_q);
  pad_take_has_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      pad_take |-> pad_count_q[pad_grant_index] != '0);
  write_row_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      write_valid_q && write_q.high |-> write_q.row < chroma_row_t'(ChromaRows));
  low_beat_of_deep_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      beat_valid_q && beat_low_q |-> beat_geometry.depth10);
  edge_lane_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) beat_valid_q |-> $onehot0(
      lane_top | lane_bottom
  ));
  // Lanes hold consecutive rows inside the window, so they meet distinct row banks
  for (genvar lane = 0; lane < ChromaLanes; lane++) begin : gen_lane_check
    low_lane_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        write_valid_q && write_q.low[lane] |-> write_q.low_rows[lane] < chroma_row_t'(ChromaRows) &&
        write_q.low_rows[lane] == write_q.low_rows[0] + chroma_row_t'(lane));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
