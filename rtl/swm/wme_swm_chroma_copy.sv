// Chroma copy of the four windows, 40 rows by 64 pairs each, banked so that a region
// of 4 rows by 12 pairs reads in one cycle. Rows go to five row banks by row mod 5,
// which keeps four consecutive rows apart even across the wrap at row 40, and makes
// each high bank exactly one 128-word register file. High bank (row mod 5, word mod 4)
// holds the MSBs of 4-pair words; low bank (row mod 5, slot mod 4) holds the LSBs of
// whole slot rows, because a region spans at most three slots. Data returns two cycles
// after the request: one for the RAM and one for the row and pair rotation.
module wme_swm_chroma_copy (
    input logic clk_i,

    input logic                              write_valid_i,
    input wme_swm_chroma_pkg::chroma_write_t write_i,

    input  logic                    read_valid_i,
    input  wme_pkg::chroma_read_t   read_i,
    output wme_pkg::chroma_region_t read_data_o
);

  import wme_pkg::*;
  import wme_swm_chroma_pkg::*;

  localparam int unsigned RowBanks = 5;
  localparam int unsigned Blocks = ChromaRows / RowBanks;
  localparam int unsigned BlockWidth = $clog2(Blocks);
  localparam int unsigned ColBanks = 4;
  localparam int unsigned WordPairs = 4;
  localparam int unsigned WordBits = WordPairs * PairHighBits;
  localparam int unsigned SlotWords = SlotPairs / WordPairs;
  localparam int unsigned Depth = ChromaRings * Blocks * ColBanks;
  localparam int unsigned LowBanks = 4;
  localparam int unsigned LowDepth = ChromaRings * Blocks * (ChromaRingSlots / LowBanks);
  localparam int unsigned SpanPairs = ColBanks * WordPairs;
  localparam int unsigned LowSpanPairs = LowBanks * SlotPairs;

  typedef logic [$clog2(Depth)-1:0] bank_addr_t;
  typedef logic [$clog2(LowDepth)-1:0] low_addr_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [2:0] row_bank_t;
  typedef logic [BlockWidth-1:0] block_t;

  logic [RowBanks-1:0][ColBanks-1:0] bank_write;
  bank_addr_t write_addr;
  window_id_t write_window;
  logic [RowBanks-1:0][LowBanks-1:0] low_write;
  low_addr_t [RowBanks-1:0] low_write_addr;
  chroma_low_row_t [RowBanks-1:0] low_write_data;

  row_bank_t read_phase;
  block_t read_block;
  block_t [RowBanks-1:0] bank_block;
  logic [ColBanks-1:0][2:0] col_term;
  logic [LowBanks-1:0][1:0] low_col_term;
  word_t [RowBanks-1:0][ColBanks-1:0] bank_data;
  chroma_low_row_t [RowBanks-1:0][LowBanks-1:0] low_data;

  logic [ChromaRegionRows-1:0][RowBanks-1:0] row_select;
  logic [ChromaRegionRows-1:0][RowBanks-1:0] row_select_q;
  logic [1:0] word_phase_q;
  logic [1:0] pair_phase_q;
  logic [1:0] slot_phase_q;
  logic [2:0] low_pair_q;

  // Row bank and block of a chroma row, a constant table in place of mod and div 5
  function automatic row_bank_t row_bank(chroma_row_t row);
    for (int index = 0; index < ChromaRows; index++) begin
      if (row == chroma_row_t'(index)) return row_bank_t'(index % RowBanks);
    end
    return '0;
  endfunction

  function automatic block_t row_block(chroma_row_t row);
    for (int index = 0; index < ChromaRows; index++) begin
      if (row == chroma_row_t'(index)) return block_t'(index / RowBanks);
    end
    return '0;
  endfunction

  // High writes: one row bank, the two column banks of the slot's words
  assign write_window = window_id_t'(write_i.slot >> 3);
  assign write_addr   = {write_window, row_block(write_i.row), write_i.slot[2:1]};

  always_comb begin
    bank_write = '0;
    for (int half = 0; half < SlotWords; half++) begin
      bank_write[row_bank(write_i.row)][{write_i.slot[0], 1'(half)}] = write_valid_i &&
          write_i.high;
    end
  end

  // Low writes: up to four consecutive rows, each in its own row bank
  always_comb begin
    low_write = '0;
    low_write_addr = '0;
    low_write_data = '0;
    for (int lane = 0; lane < ChromaLanes; lane++) begin
      row_bank_t bank;
      bank = row_bank(write_i.low_rows[lane]);
      if (write_valid_i && write_i.low[lane]) begin
        low_write[bank][write_i.slot[1:0]] = 1'b1;
        low_write_addr[bank] = {write_window, row_block(write_i.low_rows[lane]), write_i.slot[2]};
        low_write_data[bank] = write_i.low_data[lane];
      end
    end
  end

  // Read address terms: the block per row bank, wrapping past block 7, and the window
  // and word per column bank, wrapping in the ring of 64 or 128 pairs
  assign read_phase = row_bank(read_i.row);
  assign read_block = row_block(read_i.row);

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      bank_block[bank] = read_block + block_t'(row_bank_t'(bank) < read_phase);
    end
    for (int bank = 0; bank < ColBanks; bank++) begin
      logic [2:0] ring_quad;
      ring_quad = read_i.col[6:4] + 3'(read_i.col[3:2] > 2'(bank));
      col_term[bank] = {read_i.chained && ring_quad[2], ring_quad[1:0]};
    end
    for (int bank = 0; bank < LowBanks; bank++) begin
      logic [1:0] ring_pair;
      ring_pair = read_i.col[6:5] + 2'(read_i.col[4:3] > 2'(bank));
      low_col_term[bank] = {read_i.chained && ring_pair[1], ring_pair[0]};
    end
  end

  for (genvar row_bank_index = 0; row_bank_index < RowBanks; row_bank_index++) begin : gen_row_bank
    for (genvar col_bank = 0; col_bank < ColBanks; col_bank++) begin : gen_col_bank
      window_id_t window;
      assign window = read_i.window + window_id_t'(col_term[col_bank][2]);

      wme_ram_1r1w #(
          .Depth(Depth),
          .Width(WordBits)
      ) u_bank (
          .clk_i(clk_i),
          .read_enable_i(read_valid_i),
          .read_addr_i({window, bank_block[row_bank_index], col_term[col_bank][1:0]}),
          .read_data_o(bank_data[row_bank_index][col_bank]),
          .write_enable_i(bank_write[row_bank_index][col_bank]),
          .write_addr_i(write_addr),
          .write_data_i(write_i.data[(col_bank%SlotWords)*WordBits+:WordBits])
      );
    end

    // The low banks stay flops by the wrapper's rule. Their read address is registered
    // and the word selected in the rotation cycle, as in a register file, since the
    // address arrives late.
    for (genvar low_bank = 0; low_bank < LowBanks; low_bank++) begin : gen_low_bank
      window_id_t window;
      assign window = read_i.window + window_id_t'(low_col_term[low_bank][1]);

      wme_ram_1r1w #(
          .Depth(LowDepth),
          .Width(ChromaLowRowBits),
          .RegisterAddress(1'b1)
      ) u_low (
          .clk_i(clk_i),
          .read_enable_i(read_valid_i),
          .read_addr_i({window, bank_block[row_bank_index], low_col_term[low_bank][0]}),
          .read_data_o(low_data[row_bank_index][low_bank]),
          .write_enable_i(low_write[row_bank_index][low_bank]),
          .write_addr_i(low_write_addr[row_bank_index]),
          .write_data_i(low_write_data[row_bank_index])
      );
    end
  end

  // Row bank of each region row, one-hot, so that the rotation cycle starts at a mux
  always_comb begin
    row_select = '0;
    for (int row = 0; row < ChromaRegionRows; row++) begin
      for (int bank = 0; bank < RowBanks; bank++) begin
        if (read_phase == row_bank_t'((bank + RowBanks - row) % RowBanks)) begin
          row_select[row][bank] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      row_select_q <= row_select;
      word_phase_q <= read_i.col[3:2];
      pair_phase_q <= read_i.col[1:0];
      slot_phase_q <= read_i.col[4:3];
      low_pair_q   <= read_i.col[2:0];
    end
  end

  // Rotation into region order
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < ChromaRegionRows; row++) begin
      logic [SpanPairs*PairHighBits-1:0] span;
      logic [LowSpanPairs*PairLowBits-1:0] low_span;
      word_t [ColBanks-1:0] row_words;
      chroma_low_row_t [LowBanks-1:0] row_lows;
      row_words = '0;
      row_lows  = '0;
      for (int bank = 0; bank < RowBanks; bank++) begin
        if (row_select_q[row][bank]) begin
          row_words = row_words | bank_data[bank];
          row_lows  = row_lows | low_data[bank];
        end
      end
      for (int word = 0; word < ColBanks; word++) begin
        span[word*WordBits+:WordBits] = row_words[word_phase_q+2'(word)];
      end
      for (int slot = 0; slot < LowBanks; slot++) begin
        low_span[slot*ChromaLowRowBits+:ChromaLowRowBits] = row_lows[slot_phase_q+2'(slot)];
      end
      for (int col = 0; col < ChromaRegionCols; col++) begin
        logic [PairHighBits-1:0] high;
        logic [PairLowBits-1:0] low;
        logic [7:0] high_index;
        logic [6:0] low_index;
        high_index = 8'(PairHighBits) * (8'(pair_phase_q) + 8'(col));
        low_index = 7'(PairLowBits) * (7'(low_pair_q) + 7'(col));
        high = span[high_index+:PairHighBits];
        low = low_span[low_index+:PairLowBits];
        read_data_o[row][col].cb <= {high[MsbWidth-1:0], low[LsbBitsPerSample-1:0]};
        read_data_o[row][col].cr <= {
          high[PairHighBits-1:MsbWidth], low[PairLowBits-1:LsbBitsPerSample]
        };
      end
    end
  end

`ifndef SYNTHESIS
  read_inside_ring :
  assert property (@(posedge clk_i)
      read_valid_i |-> read_i.row < chroma_row_t'(ChromaRows) &&
      (read_i.chained || !read_i.col[6]) && (!read_i.chained || !read_i.window[0]));
  write_inside_ring :
  assert property (@(posedge clk_i)
      write_valid_i && write_i.high |-> write_i.row < chroma_row_t'(ChromaRows));
`endif

endmodule
