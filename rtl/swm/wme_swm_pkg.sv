// Types shared by the window memory submodules
package wme_swm_pkg;

  localparam int unsigned NumRings = wme_pkg::NumWindows;
  localparam int unsigned SlotsPerWindow = 8;
  localparam int unsigned NumSlots = NumRings * SlotsPerWindow;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned RingIndexWidth = 4;
  localparam int unsigned WindowRows = 80;
  localparam int unsigned RowWidth = 7;
  localparam int unsigned SlotPixels = wme_pkg::TileCols;
  localparam int unsigned RowBits = SlotPixels * wme_pkg::MsbWidth;
  localparam int unsigned LowBits = wme_pkg::LsbBitsPerSample;
  localparam int unsigned LowRowBits = SlotPixels * LowBits;
  localparam int unsigned LowLanes = wme_pkg::TileRows;
  localparam int unsigned TileIndexWidth = 5;
  localparam int unsigned WordPixels = 8;
  localparam int unsigned WordBits = WordPixels * wme_pkg::MsbWidth;
  localparam int unsigned LowWordPixels = 32;
  localparam int unsigned LowWordBits = LowWordPixels * LowBits;
  localparam int unsigned RepeatDepth = 8;
  localparam int unsigned CreditWidth = $clog2(RepeatDepth + 1);

  typedef logic [SlotWidth-1:0] slot_id_t;
  typedef logic [RingIndexWidth-1:0] ring_position_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic signed [8:0] window_row_t;
  typedef logic [TileIndexWidth-1:0] tile_index_t;
  typedef logic [RowBits-1:0] row_data_t;
  typedef logic [LowRowBits-1:0] low_row_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [7:0] event_count_t;

  // What a fill writes
  typedef enum logic [1:0] {
    FillTiles = 2'd0,
    FillPadLeft = 2'd1,
    FillPadRight = 2'd2
  } fill_kind_e;

  // Edge sides of a ring
  localparam int unsigned SideLeft = 0;
  localparam int unsigned SideRight = 1;

  // Row mapping of one fill, shared by all fills of a command. The low offset is the
  // window row of the first LSB tile's first row.
  typedef struct packed {
    logic depth10;
    row_t rows;
    window_row_t offset;
    window_row_t low_offset;
    row_t top_rows;
    logic [7:0] last_row;
    logic top_repeat;
    logic bottom_repeat;
    logic [3:0] last_pixel;
  } fill_rows_t;

  // Fill start, from the fill sequencer to the write side
  typedef struct packed {
    slot_id_t slot;
    wme_pkg::window_id_t ring;
    ring_position_t ring_index;
    logic chained;
    fill_kind_e kind;
    event_count_t events;
    tile_index_t tiles;
    tile_index_t low_tiles;
    logic left_edge;
    logic right_edge;
    fill_rows_t geometry;
  } fill_start_t;

  // One write into both copies: the high bits of one 16-pixel row and the low bits of
  // up to four rows, lane i at low_rows[i]
  typedef struct packed {
    slot_id_t slot;
    logic high;
    row_t row;
    row_data_t data;
    logic [LowLanes-1:0] low;
    row_t [LowLanes-1:0] low_rows;
    low_row_t [LowLanes-1:0] low_data;
  } row_write_t;

  // Read tag of a tile request. The tile index of an LSB read counts LSB tile rows.
  typedef struct packed {
    logic low;
    logic ahead;
    slot_id_t slot;
    tile_index_t tile;
  } tile_tag_t;

endpackage
