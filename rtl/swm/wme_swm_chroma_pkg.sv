// Types of the chroma copy of the window memory
package wme_swm_chroma_pkg;

  localparam int unsigned ChromaRings = wme_pkg::NumWindows;
  localparam int unsigned ChromaRingSlots = 8;
  localparam int unsigned ChromaSlots = ChromaRings * ChromaRingSlots;
  localparam int unsigned ChromaRows = wme_pkg::ChromaWindowRows;
  localparam int unsigned ChromaRowWidth = 6;
  localparam int unsigned SlotPairs = wme_pkg::ChromaSlotPairs;
  localparam int unsigned PairHighBits = 2 * wme_pkg::MsbWidth;
  localparam int unsigned PairLowBits = 2 * wme_pkg::LsbBitsPerSample;
  localparam int unsigned ChromaRowBits = SlotPairs * PairHighBits;
  localparam int unsigned ChromaLowRowBits = SlotPairs * PairLowBits;
  localparam int unsigned ChromaLanes = wme_pkg::TileRows;
  localparam int unsigned ChromaTileWidth = 4;
  localparam int unsigned ChromaLowTileWidth = 3;
  localparam int unsigned ChromaRepeatDepth = 8;
  localparam int unsigned ChromaCreditWidth = $clog2(ChromaRepeatDepth + 1);

  typedef logic [$clog2(ChromaSlots)-1:0] chroma_slot_t;
  typedef logic [3:0] chroma_position_t;
  typedef logic [ChromaRowWidth-1:0] chroma_row_t;
  typedef logic signed [ChromaRowWidth:0] chroma_window_row_t;
  typedef logic [ChromaTileWidth-1:0] chroma_tile_t;
  typedef logic [ChromaLowTileWidth-1:0] chroma_low_tile_t;
  typedef logic [ChromaRowBits-1:0] chroma_row_data_t;
  typedef logic [ChromaLowRowBits-1:0] chroma_low_row_t;
  typedef logic [ChromaCreditWidth-1:0] chroma_credit_t;
  typedef logic [7:0] chroma_events_t;

  // What a fill writes, encoded as the luma fills are
  typedef enum logic [1:0] {
    ChromaFillTiles = 2'd0,
    ChromaFillPadLeft = 2'd1,
    ChromaFillPadRight = 2'd2
  } chroma_fill_kind_e;

  // Edge sides of a ring
  localparam int unsigned ChromaSideLeft = 0;

  // Row mapping of the chroma part of one fill, shared by every fill of a command.
  // Offsets are the window rows of the first row of the first MSB and LSB tiles.
  typedef struct packed {
    logic depth10;
    chroma_row_t rows;
    chroma_window_row_t offset;
    chroma_window_row_t low_offset;
    chroma_row_t top_rows;
    chroma_row_t last_row;
    logic top_repeat;
    logic bottom_repeat;
    logic [2:0] last_pair;
  } chroma_rows_t;

  // Chroma tile rows of a command, for the fill sequencer
  typedef struct packed {
    chroma_rows_t geometry;
    logic [10:0] first_tile_row;
    chroma_tile_t tiles;
    logic [8:0] first_low_row;
    chroma_low_tile_t low_tiles;
  } chroma_plan_t;

  // Chroma part of a fill start, in the cycle of the luma start of the same slot
  typedef struct packed {
    chroma_slot_t slot;
    wme_pkg::window_id_t ring;
    chroma_position_t ring_index;
    logic chained;
    chroma_fill_kind_e kind;
    chroma_tile_t tiles;
    chroma_low_tile_t low_tiles;
    logic left_edge;
    logic right_edge;
    chroma_rows_t geometry;
  } chroma_start_t;

  // One chroma beat, decoded from the read tag: MSB beat k of tile t is chroma row
  // 4t + k of the fill, LSB beat k of LSB tile t holds rows 16t + 4k to 16t + 4k + 3
  typedef struct packed {
    logic [wme_pkg::DataWidth-1:0] data;
    logic [1:0] beat;
    logic low;
    chroma_slot_t slot;
    chroma_tile_t tile;
  } chroma_beat_t;

  // One write into the chroma copy: the high bits of one slot row and the low bits of
  // up to four rows, lane i at low_rows[i]
  typedef struct packed {
    chroma_slot_t slot;
    logic high;
    chroma_row_t row;
    chroma_row_data_t data;
    logic [ChromaLanes-1:0] low;
    chroma_row_t [ChromaLanes-1:0] low_rows;
    chroma_low_row_t [ChromaLanes-1:0] low_data;
  } chroma_write_t;

  // Chroma rows and tile rows of a window command. Luma window rows row0 to
  // row0 + num_rows - 1 hold chroma rows floor(row0 / 2) to
  // floor((row0 + num_rows - 1) / 2) of a picture of ceil(H / 2) rows and ceil(W / 2)
  // pairs. Only shifts, adds and compares, so the fill sequencer can spread it over
  // its decode steps.
  function automatic chroma_plan_t chroma_plan(wme_pkg::pel_coord_t row0, logic [6:0] num_rows,
                                               logic [11:0] height, logic [12:0] width,
                                               logic depth10);
    chroma_plan_t plan;
    logic signed [15:0] first;
    logic signed [15:0] last;
    logic signed [15:0] last_picture;
    logic signed [15:0] last_read;
    logic signed [15:0] last_row;
    logic [15:0] first_tile;
    logic [15:0] last_tile;

    first = 16'(row0) >>> 1;
    last = (16'(row0) + 16'(num_rows) - 16'sd1) >>> 1;
    last_picture = 16'(({4'd0, height} + 16'd1) >> 1) - 16'sd1;
    last_read = (last < last_picture) ? last : last_picture;
    last_row = last_picture - first;
    first_tile = first[15] ? 16'd0 : 16'(first >>> 2);
    last_tile = 16'(last_read >>> 2);

    plan.geometry.depth10 = depth10;
    plan.geometry.rows = chroma_row_t'(last - first + 16'sd1);
    plan.geometry.offset = first[15] ? chroma_window_row_t'(-first) :
        -chroma_window_row_t'({1'b0, first[1:0]});
    plan.geometry.low_offset = first[15] ? chroma_window_row_t'(-first) :
        -chroma_window_row_t'({1'b0, first[3:0]});
    plan.geometry.top_rows = first[15] ? chroma_row_t'(-first) : '0;
    plan.geometry.last_row = (last_row > 16'sd63) ? chroma_row_t'(63) : chroma_row_t'(last_row);
    plan.geometry.top_repeat = first[15];
    plan.geometry.bottom_repeat = last_row < last - first;
    plan.geometry.last_pair = 3'((width - 13'd1) >> 1);
    plan.first_tile_row = 11'(first_tile);
    plan.tiles = chroma_tile_t'(last_tile - first_tile + 16'd1);
    plan.first_low_row = 9'(first_tile >> 2);
    plan.low_tiles = depth10 ? chroma_low_tile_t'((last_tile >> 2) - (first_tile >> 2) + 16'd1) :
        '0;
    return plan;
  endfunction

endpackage
