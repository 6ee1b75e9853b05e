// Current block fetch. Every command takes a slot of the block buffer and reads
// its four MSB tiles into it, and for a 10-bit block also its LSB tile into a
// buffer of its own. Blocks leave in command order: once every beat of the oldest
// slot is in, its rows are read out one a cycle from both buffers and joined into
// 10-bit samples, rows and columns past the picture edge are replicated, and the
// block waits in an output register. An 8-bit block reads no LSB tile and its
// samples are the bytes zero-extended.
module wme_cur #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_i,

    // Block fetch commands from sched
    input  logic              cur_cmd_valid_i,
    output logic              cur_cmd_ready_o,
    input  wme_pkg::cur_cmd_t cur_cmd_i,

    // Tile reads through rdma
    output logic                read_req_valid_o,
    input  logic                read_req_ready_i,
    output wme_pkg::read_req_t  read_req_o,
    input  logic                read_beat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // read errors reach ctl through rdma
    input  wme_pkg::read_beat_t read_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Blocks to ime, in command order
    output logic            block_valid_o,
    input  logic            block_ready_i,
    output wme_pkg::block_t block_o,

    input  logic abort_i,
    output logic idle_o
);

  import wme_pkg::*;

  localparam int unsigned Slots = Cfg.CurBlocks;
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned CountWidth = $clog2(Slots + 1);
  localparam int unsigned TilesPerBlock = BlockSize / TileRows;
  localparam int unsigned BeatsPerTile = TileBytes / (DataWidth / 8);
  localparam int unsigned BeatsPerBlock = TilesPerBlock * BeatsPerTile;
  localparam int unsigned BeatsPerDeepBlock = BeatsPerBlock + BeatsPerTile;
  localparam int unsigned BeatCountWidth = $clog2(BeatsPerDeepBlock + 1);
  localparam int unsigned RowWidth = $clog2(BlockSize);
  localparam int unsigned RamDepth = Slots * BeatsPerBlock;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned LsbRamDepth = Slots * BeatsPerTile;
  localparam int unsigned LsbRamAddrWidth = $clog2(LsbRamDepth);
  localparam int unsigned TileRowWidth = $clog2(Cfg.MaxHeight / TileRows + 1);
  localparam int unsigned MaxTileRows = (Cfg.MaxHeight + TileRows - 1) / TileRows;
  localparam int unsigned MaxLsbTileRows = (Cfg.MaxHeight + LsbTileRows - 1) / LsbTileRows;
  localparam int unsigned LsbRowWidth = $clog2(MaxTileRows + MaxLsbTileRows + 1);
  localparam int unsigned StrideWidth = 16;
  localparam int unsigned ProductWidth = TileRowWidth + StrideWidth;
  localparam int unsigned LsbProductWidth = LsbRowWidth + StrideWidth;
  localparam int unsigned LineShift = $clog2(TileBytes);
  localparam int unsigned TileIndexWidth = 3;
  localparam int unsigned LsbRowBits = BlockSize * LsbBitsPerSample;

  typedef logic [SlotWidth-1:0] buffer_slot_t;
  typedef logic [TileRowWidth-1:0] tile_row_t;
  typedef logic [LsbRowWidth-1:0] lsb_row_t;
  typedef logic [TileIndexWidth-1:0] tile_index_t;
  typedef logic [RowWidth-1:0] row_t;

  function automatic buffer_slot_t next_slot(buffer_slot_t slot);
    return (slot == SlotWidth'(Slots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Command decode
  /* verilator lint_off UNUSEDSIGNAL */  // only geometry and picture bases are used
  job_t cmd_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [11:0] rows_left;
  logic [12:0] cols_left;
  row_t cmd_row_limit;
  row_t cmd_col_limit;
  tile_row_t cmd_last_tile_row;
  lsb_row_t cmd_lsb_row;

  assign cmd_job = job_table_i[cur_cmd_i.slot].job;
  assign rows_left = cmd_job.height - 12'd1 - {cur_cmd_i.by, 4'd0};
  assign cols_left = cmd_job.width - 13'd1 - {1'b0, cur_cmd_i.bx, 4'd0};
  assign cmd_row_limit = (rows_left > 12'(BlockSize - 1)) ? row_t'(BlockSize - 1) : row_t'(rows_left);
  assign cmd_col_limit = (cols_left > 13'(BlockSize - 1)) ? row_t'(BlockSize - 1) : row_t'(cols_left);
  assign cmd_last_tile_row = tile_row_t'((cmd_job.height + 12'd3) >> 2) - 1'b1;

  // LSB plane row of the block, ceil(H/4) + by, in one add
  assign cmd_lsb_row = lsb_row_t'((14'(cmd_job.height) + 14'd3 + {4'd0, cur_cmd_i.by, 2'b00}) >> 2);

  // Slot allocation
  logic [CountWidth-1:0] allocated_q;
  buffer_slot_t alloc_ptr_q;
  buffer_slot_t drain_ptr_q;
  logic cmd_accept;
  logic slot_release;

  // Address pipeline
  logic a_valid_q;
  logic a_ready;
  buffer_slot_t a_buffer_q;
  slot_t a_job_slot_q;
  addr_t a_base_q;
  logic [StrideWidth-1:0] a_stride_q;
  tile_row_t a_tile_row_q;
  tile_row_t a_last_tile_row_q;
  block_coord_t a_bx_q;
  logic a_depth10_q;
  lsb_row_t a_lsb_row_q;

  logic b_valid_q;
  logic b_ready;
  buffer_slot_t b_buffer_q;
  slot_t b_job_slot_q;
  addr_t b_col_base_q;
  logic [ProductWidth-1:0] b_row_offset_q;
  logic [StrideWidth-1:0] b_stride_q;
  tile_row_t b_tile_row_q;
  tile_row_t b_last_tile_row_q;
  logic b_depth10_q;
  logic [LsbProductWidth-1:0] b_lsb_offset_q;

  logic issue_valid_q;
  logic issue_ready;
  logic issue_fire;
  logic issue_done;
  buffer_slot_t issue_buffer_q;
  slot_t issue_job_slot_q;
  addr_t issue_addr_q;
  logic [StrideWidth-1:0] issue_stride_q;
  tile_row_t issue_tile_row_q;
  tile_row_t issue_last_tile_row_q;
  logic issue_depth10_q;
  addr_t issue_lsb_addr_q;
  tile_index_t issue_tile_q;
  logic issue_lsb;

  // Requests 0 to 3 are the MSB tiles, request 4 the LSB tile of a 10-bit block
  assign issue_lsb = (issue_tile_q == tile_index_t'(TilesPerBlock));
  assign issue_fire = read_req_valid_o && read_req_ready_i;
  assign issue_done = issue_fire && (issue_depth10_q ? issue_lsb :
      (issue_tile_q == tile_index_t'(TilesPerBlock - 1)));
  assign issue_ready = !issue_valid_q || issue_done;
  assign b_ready = !b_valid_q || issue_ready;
  assign a_ready = !a_valid_q || b_ready;

  assign cur_cmd_ready_o = !abort_i && a_ready && (allocated_q != CountWidth'(Slots));
  assign cmd_accept = cur_cmd_valid_i && cur_cmd_ready_o;

  // Stage A: job fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (abort_i) begin
      a_valid_q <= 1'b0;
    end else if (a_ready) begin
      a_valid_q <= cmd_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_accept) begin
      a_buffer_q <= alloc_ptr_q;
      a_job_slot_q <= cur_cmd_i.slot;
      a_base_q <= AddrWidth'(cur_cmd_i.picture ? cmd_job.cur_b_addr : cmd_job.cur_a_addr) << LineShift;
      a_stride_q <= cmd_job.stride;
      a_tile_row_q <= tile_row_t'({cur_cmd_i.by, 2'b00});
      a_last_tile_row_q <= cmd_last_tile_row;
      a_bx_q <= cur_cmd_i.bx;
      a_depth10_q <= cur_cmd_i.depth10;
      a_lsb_row_q <= cmd_lsb_row;
    end
  end

  // Stage B: row product and column base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (abort_i) begin
      b_valid_q <= 1'b0;
    end else if (b_ready) begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_ready && a_valid_q) begin
      b_buffer_q <= a_buffer_q;
      b_job_slot_q <= a_job_slot_q;
      b_col_base_q <= a_base_q + (AddrWidth'(a_bx_q) << LineShift);
      b_row_offset_q <= ProductWidth'(a_tile_row_q) * ProductWidth'(a_stride_q);
      b_stride_q <= a_stride_q;
      b_tile_row_q <= a_tile_row_q;
      b_last_tile_row_q <= a_last_tile_row_q;
      b_depth10_q <= a_depth10_q;
      b_lsb_offset_q <= LsbProductWidth'(a_lsb_row_q) * LsbProductWidth'(a_stride_q);
    end
  end

  // Tile issue, the row address steps by the stride until the last tile row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_tile_q  <= '0;
    end else if (abort_i) begin
      issue_valid_q <= 1'b0;
      issue_tile_q  <= '0;
    end else if (issue_ready) begin
      issue_valid_q <= b_valid_q;
      issue_tile_q  <= '0;
    end else if (issue_fire) begin
      issue_tile_q <= issue_tile_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_ready && b_valid_q) begin
      issue_buffer_q <= b_buffer_q;
      issue_job_slot_q <= b_job_slot_q;
      issue_addr_q <= b_col_base_q + (AddrWidth'(b_row_offset_q) << LineShift);
      issue_stride_q <= b_stride_q;
      issue_tile_row_q <= b_tile_row_q;
      issue_last_tile_row_q <= b_last_tile_row_q;
      issue_depth10_q <= b_depth10_q;
      issue_lsb_addr_q <= b_col_base_q + (AddrWidth'(b_lsb_offset_q) << LineShift);
    end else if (issue_fire && (issue_tile_row_q < issue_last_tile_row_q)) begin
      issue_addr_q <= issue_addr_q + (AddrWidth'(issue_stride_q) << LineShift);
      issue_tile_row_q <= issue_tile_row_q + 1'b1;
    end
  end

  assign read_req_valid_o = issue_valid_q && !abort_i;
  assign read_req_o.addr  = issue_lsb ? issue_lsb_addr_q : issue_addr_q;
  assign read_req_o.slot  = issue_job_slot_q;
  assign read_req_o.tag   = read_tag_t'({issue_buffer_q, issue_tile_q});

  // Block buffer, MSB rows and LSB quarters
  logic [RamAddrWidth-1:0] write_addr;
  logic [RamAddrWidth-1:0] read_addr;
  logic [LsbRamAddrWidth-1:0] lsb_write_addr;
  logic [LsbRamAddrWidth-1:0] lsb_read_addr;
  logic read_enable;
  logic lsb_read_enable;
  logic [DataWidth-1:0] read_data;
  logic [DataWidth-1:0] lsb_read_data;
  buffer_slot_t beat_buffer;
  logic beat_lsb;

  assign beat_buffer = buffer_slot_t'(read_beat_i.tag >> TileIndexWidth);
  assign beat_lsb = read_beat_i.tag[TileIndexWidth-1];
  assign write_addr = RamAddrWidth'({beat_buffer, read_beat_i.tag[1:0], read_beat_i.beat});
  assign lsb_write_addr = LsbRamAddrWidth'({beat_buffer, read_beat_i.beat});

  wme_ram_1r1w #(
      .Depth(RamDepth),
      .Width(DataWidth)
  ) u_buffer (
      .clk_i(clk_i),
      .read_enable_i(read_enable),
      .read_addr_i(read_addr),
      .read_data_o(read_data),
      .write_enable_i(read_beat_valid_i && !abort_i && !beat_lsb),
      .write_addr_i(write_addr),
      .write_data_i(read_beat_i.data)
  );

  // Beat q of an LSB tile holds rows 4q to 4q + 3, so one word serves four rows
  wme_ram_1r1w #(
      .Depth(LsbRamDepth),
      .Width(DataWidth)
  ) u_lsb_buffer (
      .clk_i(clk_i),
      .read_enable_i(lsb_read_enable),
      .read_addr_i(lsb_read_addr),
      .read_data_o(lsb_read_data),
      .write_enable_i(read_beat_valid_i && !abort_i && beat_lsb),
      .write_addr_i(lsb_write_addr),
      .write_data_i(read_beat_i.data)
  );

  // Beat counts, depth and edge limits per slot
  logic [Slots-1:0][BeatCountWidth-1:0] beats_q;
  logic [Slots-1:0] depth10_q;
  row_t [Slots-1:0] row_limit_q;
  row_t [Slots-1:0] col_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (abort_i) begin
      beats_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_release && drain_ptr_q == SlotWidth'(slot)) begin
          beats_q[slot] <= '0;
        end else if (read_beat_valid_i && beat_buffer == SlotWidth'(slot)) begin
          beats_q[slot] <= beats_q[slot] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_accept) begin
      row_limit_q[alloc_ptr_q] <= cmd_row_limit;
      col_limit_q[alloc_ptr_q] <= cmd_col_limit;
    end
  end

  // The depth sets the beat count that completes a slot, so it is reset like the count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth10_q <= '0;
    end else if (cmd_accept) begin
      depth10_q[alloc_ptr_q] <= cur_cmd_i.depth10;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
      alloc_ptr_q <= '0;
      drain_ptr_q <= '0;
    end else if (abort_i) begin
      allocated_q <= '0;
      alloc_ptr_q <= '0;
      drain_ptr_q <= '0;
    end else begin
      if (cmd_accept) alloc_ptr_q <= next_slot(alloc_ptr_q);
      if (slot_release) drain_ptr_q <= next_slot(drain_ptr_q);
      if (cmd_accept && !slot_release) allocated_q <= allocated_q + 1'b1;
      else if (slot_release && !cmd_accept) allocated_q <= allocated_q - 1'b1;
    end
  end

  // Row readout
  logic assemble_busy_q;
  row_t assemble_row_q;
  row_t assemble_col_limit_q;
  logic assemble_depth10_q;
  logic assemble_full_q;
  logic assemble_start;
  logic assemble_move;
  logic capture_valid_q;
  logic capture_last_q;
  row_t capture_row_q;
  logic [1:0] capture_quarter_row_q;
  block_t assemble_block_q;
  row_t source_row;
  logic [BeatCountWidth-1:0] drain_beats;

  assign drain_beats = depth10_q[drain_ptr_q] ? BeatCountWidth'(BeatsPerDeepBlock) :
      BeatCountWidth'(BeatsPerBlock);
  assign assemble_move = assemble_full_q && (!block_valid_o || block_ready_i);
  assign assemble_start = !assemble_busy_q && (allocated_q != '0) &&
      (beats_q[drain_ptr_q] == drain_beats) &&
      !(capture_valid_q && capture_last_q) && (!assemble_full_q || assemble_move) && !abort_i;
  assign slot_release = assemble_busy_q && (assemble_row_q == row_t'(BlockSize - 1)) && !abort_i;
  assign source_row = (assemble_row_q > row_limit_q[drain_ptr_q]) ?
      row_limit_q[drain_ptr_q] : assemble_row_q;
  assign read_enable = assemble_busy_q && !abort_i;
  assign read_addr = RamAddrWidth'({drain_ptr_q, source_row});
  assign lsb_read_enable = read_enable && assemble_depth10_q;
  assign lsb_read_addr = LsbRamAddrWidth'({drain_ptr_q, source_row[RowWidth-1:2]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assemble_busy_q <= 1'b0;
      assemble_row_q  <= '0;
      capture_valid_q <= 1'b0;
      capture_last_q  <= 1'b0;
      assemble_full_q <= 1'b0;
    end else if (abort_i) begin
      assemble_busy_q <= 1'b0;
      assemble_row_q  <= '0;
      capture_valid_q <= 1'b0;
      capture_last_q  <= 1'b0;
      assemble_full_q <= 1'b0;
    end else begin
      if (assemble_start) begin
        assemble_busy_q <= 1'b1;
        assemble_row_q  <= '0;
      end else if (assemble_busy_q) begin
        assemble_row_q <= assemble_row_q + 1'b1;
        if (slot_release) assemble_busy_q <= 1'b0;
      end
      capture_valid_q <= read_enable;
      capture_last_q  <= slot_release;
      if (capture_valid_q && capture_last_q) assemble_full_q <= 1'b1;
      else if (assemble_move) assemble_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (assemble_start) begin
      assemble_col_limit_q <= col_limit_q[drain_ptr_q];
      assemble_depth10_q   <= depth10_q[drain_ptr_q];
    end
    if (read_enable) begin
      capture_row_q <= assemble_row_q;
      capture_quarter_row_q <= source_row[1:0];
    end
  end

  // Samples of the row, 4 * msb + lsb at 10 bits and the byte zero-extended at 8 bits
  logic   [LsbRowBits-1:0] lsb_row;
  pixel_t [ BlockSize-1:0] row_samples;

  assign lsb_row = lsb_read_data[LsbRowBits*capture_quarter_row_q+:LsbRowBits];

  for (genvar col = 0; col < BlockSize; col++) begin : gen_samples
    assign row_samples[col] = assemble_depth10_q ?
        {read_data[MsbWidth*col+:MsbWidth], lsb_row[LsbBitsPerSample*col+:LsbBitsPerSample]} :
        pixel_t'(read_data[MsbWidth*col+:MsbWidth]);
  end

  // Column replication past the right edge
  pixel_t edge_pixel;
  assign edge_pixel = row_samples[assemble_col_limit_q];

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      for (int col = 0; col < BlockSize; col++) begin
        assemble_block_q[capture_row_q][col] <= (RowWidth'(col) > assemble_col_limit_q) ?
            edge_pixel : row_samples[col];
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_o <= 1'b0;
    end else if (abort_i) begin
      block_valid_o <= 1'b0;
    end else if (assemble_move) begin
      block_valid_o <= 1'b1;
    end else if (block_ready_i) begin
      block_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (assemble_move) block_o <= assemble_block_q;
  end

  assign idle_o = !a_valid_q && !b_valid_q && !issue_valid_q && (allocated_q == '0) &&
      !assemble_busy_q && !capture_valid_q && !assemble_full_q && !block_valid_o;

`ifndef SYNTHESIS
  // LSB beats per slot, counted apart from the MSB beats
  logic [Slots-1:0][2:0] lsb_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsb_beats_q <= '0;
    end else if (abort_i) begin
      lsb_beats_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_release && drain_ptr_q == SlotWidth'(slot)) begin
          lsb_beats_q[slot] <= '0;
        end else if (read_beat_valid_i && beat_lsb && beat_buffer == SlotWidth'(slot)) begin
          lsb_beats_q[slot] <= lsb_beats_q[slot] + 1'b1;
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || abort_i); read_req_stable :
  assert property (read_req_valid_o && !read_req_ready_i |=> read_req_valid_o && $stable(
      read_req_o
  ));
  block_stable :
  assert property (block_valid_o && !block_ready_i |=> block_valid_o && $stable(block_o));
  allocated_in_range :
  assert property (allocated_q <= CountWidth'(Slots));
  beat_to_allocated_slot :
  assert property (read_beat_valid_i |->
                   (allocated_q != '0) &&
                   (beats_q[beat_buffer] < (depth10_q[beat_buffer] ?
                        BeatCountWidth'(BeatsPerDeepBlock) : BeatCountWidth'(BeatsPerBlock))));
  beat_counts_in_range :
  assert property (beats_q[drain_ptr_q] <= drain_beats);
  capture_not_overwritten :
  assert property (capture_valid_q |-> !assemble_full_q);
  cmd_known :
  assert property (cur_cmd_valid_i |-> !$isunknown(cur_cmd_i));
  no_lsb_read_for_8bit :
  assert property (read_req_valid_o && issue_lsb |-> issue_depth10_q);

  // The LSB buffer is read only in the row cycles of a 10-bit block, to save its power
  lsb_buffer_read_only_for_rows :
  assert property (lsb_read_enable |-> read_enable && assemble_depth10_q);
  tile_index_in_range :
  assert property (issue_valid_q |-> issue_tile_q <=
                   tile_index_t'(issue_depth10_q ? TilesPerBlock : TilesPerBlock - 1));
  lsb_beat_for_10bit :
  assert property (read_beat_valid_i && beat_lsb |->
                   depth10_q[beat_buffer] && read_beat_i.tag[1:0] == 2'b00);
  lsb_beats_per_block :
  assert property (slot_release |-> lsb_beats_q[drain_ptr_q] ==
                   (depth10_q[drain_ptr_q] ? 3'(BeatsPerTile) : 3'd0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
