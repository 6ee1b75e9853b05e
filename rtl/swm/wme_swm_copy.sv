// One copy of the four windows, banked so that a region of RegionRows rows and up to
// 25 columns reads in one cycle. Bank (row mod RowBanks, word mod 4) holds 8-pixel
// words; rows r..r+RegionRows-1 fall into distinct row banks and the four words that
// cover a region into distinct column banks. Data returns two cycles after the
// request: one for the RAM and one for the row and pixel rotation.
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

  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [WordBits-1:0] word_t;

  logic [RowBanks-1:0][ColBanks-1:0] bank_write;
  bank_addr_t write_addr;
  window_id_t write_window;
  logic [BlockWidth-1:0] write_block;

  bank_addr_t [RowBanks-1:0] row_term;
  bank_addr_t [ColBanks-1:0] col_term;
  word_t [RowBanks-1:0][ColBanks-1:0] bank_data;

  logic [RowBankWidth-1:0] row_phase_q;
  logic [1:0] word_phase_q;
  logic [2:0] pixel_phase_q;

  // Row writes: one row bank, the two column banks of the slot's half
  assign write_window = window_id_t'(write_i.slot >> 3);
  assign write_block = BlockWidth'(write_i.row >> RowBankWidth);
  assign write_addr = bank_addr_t'(write_window) * bank_addr_t'(BlocksPerWindow * BankWordsPerRow) +
      bank_addr_t'(write_block) * bank_addr_t'(BankWordsPerRow) + bank_addr_t'(write_i.slot[2:1]);

  always_comb begin
    bank_write = '0;
    for (int half = 0; half < 2; half++) begin
      bank_write[write_i.row[RowBankWidth-1:0]][{write_i.slot[0], 1'(half)}] = write_valid_i;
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
    end
    for (int bank = 0; bank < ColBanks; bank++) begin
      logic [2:0] ring_quad;
      window_id_t window;
      ring_quad = read_i.col[7:5] + 3'(read_i.col[4:3] > 2'(bank));
      window = read_i.window + window_id_t'(read_i.chained && ring_quad[2]);
      col_term[bank] = bank_addr_t'(window) * bank_addr_t'(BlocksPerWindow * BankWordsPerRow) +
          bank_addr_t'(ring_quad[1:0]);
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
  end

  always_ff @(posedge clk_i) begin
    row_phase_q   <= read_i.row[RowBankWidth-1:0];
    word_phase_q  <= read_i.col[4:3];
    pixel_phase_q <= read_i.col[2:0];
  end

  // Rotation into region order
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < RegionRows; row++) begin
      logic [SpanPixels*8-1:0] span;
      logic [RowBankWidth-1:0] bank;
      bank = row_phase_q + RowBankWidth'(row);
      for (int word = 0; word < ColBanks; word++) begin
        span[word*WordBits+:WordBits] = bank_data[bank][word_phase_q+2'(word)];
      end
      for (int col = 0; col < RegionCols; col++) begin
        read_data_o[row][col] <= span[(5'(pixel_phase_q)+5'(col))*8+:8];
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
