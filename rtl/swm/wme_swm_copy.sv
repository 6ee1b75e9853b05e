// One copy of the four windows, banked so that a region of RegionRows rows and up to
// 25 columns reads in one cycle. Bank (row mod RowBanks, word mod 4) holds the high
// bits of 8-pixel words; rows r..r+RegionRows-1 fall into distinct row banks and the
// four words that cover a region into distinct column banks. The low bits sit in two
// banks per row bank, of 32-pixel words from even and odd 32-column groups, since a
// region spans at most two groups. Data returns two cycles after the request: one for
// the RAM and one for the row and pixel rotation.
module wme_swm_copy #(
    parameter int unsigned RowBanks   = 16,
    parameter int unsigned RegionRows = 16,
    parameter int unsigned RegionCols = 19
) (
    input logic clk_i,

    input logic                    write_valid_i,
    input wme_swm_pkg::row_write_t write_i,

    input  logic                                                   read_valid_i,
    input  wme_pkg::window_read_t                                  read_i,
    output wme_pkg::pixel_t       [RegionRows-1:0][RegionCols-1:0] read_data_o
);

  import wme_pkg::*;
  import wme_swm_pkg::*;

  localparam int unsigned ColBanks = 4;
  localparam int unsigned WindowWords = 128 / WordPixels;
  localparam int unsigned BankWordsPerRow = WindowWords / ColBanks;
  localparam int unsigned BlocksPerWindow = WindowRows / RowBanks;
  localparam int unsigned Depth = NumRings * BlocksPerWindow * BankWordsPerRow;
  localparam int unsigned BankAddrWidth = $clog2(Depth);
  localparam int unsigned RowBankWidth = $clog2(RowBanks);
  localparam int unsigned BlockWidth = RowWidth - RowBankWidth;
  localparam int unsigned SpanPixels = ColBanks * WordPixels;

  localparam int unsigned LowBanks = 2;
  localparam int unsigned LowHalves = LowWordPixels / SlotPixels;
  localparam int unsigned LowWordsPerRow = 128 / LowWordPixels / LowBanks;
  localparam int unsigned LowDepth = NumRings * BlocksPerWindow * LowWordsPerRow;
  localparam int unsigned LowAddrWidth = $clog2(LowDepth);
  localparam int unsigned LowSpanPixels = LowBanks * LowWordPixels;

  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [LowAddrWidth-1:0] low_addr_t;
  typedef logic [LowWordBits-1:0] low_word_t;

  logic [RowBanks-1:0][ColBanks-1:0] bank_write;
  bank_addr_t write_addr;
  window_id_t write_window;
  logic [BlockWidth-1:0] write_block;

  bank_addr_t [RowBanks-1:0] row_term;
  bank_addr_t [ColBanks-1:0] col_term;
  word_t [RowBanks-1:0][ColBanks-1:0] bank_data;

  logic [RowBanks-1:0][LowBanks-1:0][LowHalves-1:0] low_write;
  low_addr_t [RowBanks-1:0] low_write_addr;
  low_row_t [RowBanks-1:0] low_write_data;
  low_addr_t [RowBanks-1:0] low_row_term;
  low_addr_t [LowBanks-1:0] low_col_term;
  low_word_t [RowBanks-1:0][LowBanks-1:0] low_data;

  logic [RowBankWidth-1:0] row_phase_q;
  logic [1:0] word_phase_q;
  logic [2:0] pixel_phase_q;
  logic low_phase_q;
  logic [4:0] low_pixel_q;

  // High writes: one row bank, the two column banks of the slot's half
  assign write_window = window_id_t'(write_i.slot >> 3);
  assign write_block = BlockWidth'(write_i.row >> RowBankWidth);
  assign write_addr = bank_addr_t'(write_window) * bank_addr_t'(BlocksPerWindow * BankWordsPerRow) +
      bank_addr_t'(write_block) * bank_addr_t'(BankWordsPerRow) + bank_addr_t'(write_i.slot[2:1]);

  always_comb begin
    bank_write = '0;
    for (int half = 0; half < 2; half++) begin
      bank_write[write_i.row[RowBankWidth-1:0]][{write_i.slot[0], 1'(half)}] =
          write_valid_i && write_i.high;
    end
  end

  // Low writes: up to four rows, each in its own row bank, into the half of the group
  // word that belongs to the slot
  always_comb begin
    low_write = '0;
    low_write_addr = '0;
    low_write_data = '0;
    for (int lane = 0; lane < LowLanes; lane++) begin
      logic [RowBankWidth-1:0] bank;
      logic [BlockWidth-1:0] block;
      bank  = write_i.low_rows[lane][RowBankWidth-1:0];
      block = BlockWidth'(write_i.low_rows[lane] >> RowBankWidth);
      if (write_valid_i && write_i.low[lane]) begin
        low_write[bank][write_i.slot[1]][write_i.slot[0]] = 1'b1;
        low_write_addr[bank] =
            low_addr_t'(write_window) * low_addr_t'(BlocksPerWindow * LowWordsPerRow) +
            low_addr_t'(block) * low_addr_t'(LowWordsPerRow) + low_addr_t'(write_i.slot[2]);
        low_write_data[bank] = write_i.low_data[lane];
      end
    end
  end

  // Read address terms: the row block per row bank, the window and word per column bank
  always_comb begin
    logic [  BlockWidth-1:0] base_block;
    logic [RowBankWidth-1:0] row_phase;
    base_block = BlockWidth'(read_i.row >> RowBankWidth);
    row_phase  = read_i.row[RowBankWidth-1:0];
    for (int bank = 0; bank < RowBanks; bank++) begin
      logic [BlockWidth-1:0] block;
      block = base_block + BlockWidth'(RowBankWidth'(bank) < row_phase);
      row_term[bank] = bank_addr_t'(block) * bank_addr_t'(BankWordsPerRow);
      low_row_term[bank] = low_addr_t'(block) * low_addr_t'(LowWordsPerRow);
    end
    for (int bank = 0; bank < ColBanks; bank++) begin
      logic [2:0] ring_quad;
      window_id_t window;
      ring_quad = read_i.col[7:5] + 3'(read_i.col[4:3] > 2'(bank));
      window = read_i.window + window_id_t'(read_i.chained && ring_quad[2]);
      col_term[bank] = bank_addr_t'(window) * bank_addr_t'(BlocksPerWindow * BankWordsPerRow) +
          bank_addr_t'(ring_quad[1:0]);
    end
    // The even bank moves to the next group pair when the region starts in an odd group
    for (int bank = 0; bank < LowBanks; bank++) begin
      logic [1:0] group_pair;
      window_id_t window;
      group_pair = read_i.col[7:6] + 2'(bank == 0 && read_i.col[5]);
      window = read_i.window + window_id_t'(read_i.chained && group_pair[1]);
      low_col_term[bank] =
          low_addr_t'(window) * low_addr_t'(BlocksPerWindow * LowWordsPerRow) +
          low_addr_t'(group_pair[0]);
    end
  end

  for (genvar row_bank = 0; row_bank < RowBanks; row_bank++) begin : gen_row_bank
    for (genvar col_bank = 0; col_bank < ColBanks; col_bank++) begin : gen_col_bank
      wme_ram_1r1w #(
          .Depth(Depth),
          .Width(WordBits)
      ) u_bank (
          .clk_i(clk_i),
          .read_enable_i(read_valid_i),
          .read_addr_i(row_term[row_bank] + col_term[col_bank]),
          .read_data_o(bank_data[row_bank][col_bank]),
          .write_enable_i(bank_write[row_bank][col_bank]),
          .write_addr_i(write_addr),
          .write_data_i(write_i.data[(col_bank%2)*WordBits+:WordBits])
      );
    end

    // The RAMs have no write mask, so each half word is an array of its own. The
    // IME copy's low arrays are flops; their read address is registered and the word
    // selected in the rotation cycle, as in a macro, since the address arrives late.
    for (genvar low_bank = 0; low_bank < LowBanks; low_bank++) begin : gen_low_bank
      for (genvar half = 0; half < LowHalves; half++) begin : gen_half
        wme_ram_1r1w #(
            .Depth(LowDepth),
            .Width(LowRowBits),
            .RegisterAddress(1'b1)
        ) u_low (
            .clk_i(clk_i),
            .read_enable_i(read_valid_i),
            .read_addr_i(low_row_term[row_bank] + low_col_term[low_bank]),
            .read_data_o(low_data[row_bank][low_bank][half*LowRowBits+:LowRowBits]),
            .write_enable_i(low_write[row_bank][low_bank][half]),
            .write_addr_i(low_write_addr[row_bank]),
            .write_data_i(low_write_data[row_bank])
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_phase_q   <= read_i.row[RowBankWidth-1:0];
    word_phase_q  <= read_i.col[4:3];
    pixel_phase_q <= read_i.col[2:0];
    low_phase_q   <= read_i.col[5];
    low_pixel_q   <= read_i.col[4:0];
  end

  // Rotation into region order
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < RegionRows; row++) begin
      logic [SpanPixels*MsbWidth-1:0] span;
      logic [LowSpanPixels*LowBits-1:0] low_span;
      logic [RowBankWidth-1:0] bank;
      bank = row_phase_q + RowBankWidth'(row);
      for (int word = 0; word < ColBanks; word++) begin
        span[word*WordBits+:WordBits] = bank_data[bank][word_phase_q+2'(word)];
      end
      for (int word = 0; word < LowBanks; word++) begin
        low_span[word*LowWordBits+:LowWordBits] = low_data[bank][low_phase_q^1'(word)];
      end
      for (int col = 0; col < RegionCols; col++) begin
        logic [7:0] high_index;
        logic [6:0] low_index;
        high_index = 8'(MsbWidth) * (8'(pixel_phase_q) + 8'(col));
        low_index = 7'(LowBits) * (7'(low_pixel_q) + 7'(col));
        read_data_o[row][col] <= {span[high_index+:MsbWidth], low_span[low_index+:LowBits]};
      end
    end
  end

`ifndef SYNTHESIS
  read_inside_window :
  assert property (@(posedge clk_i)
      read_valid_i |-> read_i.row <= row_t'(WindowRows - RegionRows) &&
      (read_i.chained || !read_i.col[7]) && (!read_i.chained || !read_i.window[0]));
`endif

endmodule
