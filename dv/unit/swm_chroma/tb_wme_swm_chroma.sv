// Unit testbench of the chroma copy of the window memory
module tb_wme_swm_chroma;

  import wme_pkg::*;
  import wme_swm_chroma_pkg::*;

  localparam int NumPictures = 4;
  localparam int NumRings = 4;
  localparam int RingSlots = 8;
  localparam int NumSlots = NumRings * RingSlots;
  localparam int MaxCycles = 3000000;
  localparam int StallCycles = 20000;
  localparam int MaxFailures = 1000;
  localparam int ReadDelay = SwmFmeLatency + 1;
  localparam int MaxHold = 400;

  typedef struct {
    int picture;
    int ring;
    bit chained;
    int tile_col0;
    int num_cols;
    int row0;
    int num_rows;
    int range_y;
    bit cplus;
  } command_t;

  typedef enum {
    SlotFree,
    SlotFilling,
    SlotValid
  } slot_state_e;

  typedef struct {
    slot_state_e state;
    int command;
    int tile_col;
    int rows;
    longint unsigned valid_cycle;
    int hold;
  } slot_model_t;

  typedef struct {
    int slot;
    int tile;
    bit low;
    int tile_row;
    int tile_col;
    int picture;
    int beat;
    longint unsigned due;
  } burst_t;

  typedef struct {
    longint unsigned due;
    bit fresh;
    chroma_region_t data;
    logic [ChromaRegionRows-1:0][ChromaRegionCols-1:0] mask;
    string what;
  } expect_t;

  logic clk;
  logic rst_n;

  logic start_valid;
  chroma_start_t start;
  chroma_credit_t repeat_credits;
  logic [NumRings-1:0][1:0] edge_ready;
  logic [NumRings-1:0] pad_ready;
  logic beat_valid;
  chroma_beat_t beat;
  logic complete_valid;
  chroma_slot_t complete_slot;
  logic read_valid;
  chroma_read_t read;
  chroma_region_t read_data;
  logic busy;
  logic flush;

  wme_swm_chroma dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .flush_i(flush),
      .start_valid_i(start_valid),
      .start_i(start),
      .repeat_credits_o(repeat_credits),
      .edge_ready_o(edge_ready),
      .pad_ready_o(pad_ready),
      .beat_valid_i(beat_valid),
      .beat_i(beat),
      .complete_valid_o(complete_valid),
      .complete_slot_o(complete_slot),
      .read_valid_i(read_valid),
      .read_i(read),
      .read_data_o(read_data),
      .busy_o(busy)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Pictures: luma size, depth, and the chroma plane of ceil(W/2) by ceil(H/2) pairs
  int picture_width[NumPictures];
  int picture_height[NumPictures];
  bit picture_deep[NumPictures];
  int picture_cb[NumPictures][];
  int picture_cr[NumPictures][];

  // Program and model state
  command_t commands[$];
  int command_next;
  int active[NumRings];
  int active_col[NumRings];
  int ring_owner[NumRings];
  bit window_chained[NumRings];
  int next_seq[NumRings];
  int ring_fills[NumRings][$];
  slot_model_t slots[NumSlots];
  burst_t bursts[$];
  expect_t expects[$];
  int fresh_slots[$];

  longint unsigned cycle;
  longint unsigned progress_cycle;
  bit draining;
  int passed;
  int failed;
  int reported;
  int fills_started;
  int fills_complete;
  int pad_fills;
  int reads_random;
  int reads_fresh;
  int reads_wrapped_rows;
  int reads_wrapped_cols;
  longint unsigned pairs_checked;
  int odd_range_full;
  int even_range_full;
  int deep_fills;
  int shallow_fills;
  int chained_fills;
  int reuse_fills;
  int flushes;
  int abandoned_fills;
  longint unsigned flush_cycles[2];
  longint unsigned flush_check_cycle;

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic int floor_half(int value);
    return (value >= 0) ? value / 2 : -((1 - value) / 2);
  endfunction

  function automatic int chroma_width(int picture);
    return (picture_width[picture] + 1) / 2;
  endfunction

  function automatic int chroma_height(int picture);
    return (picture_height[picture] + 1) / 2;
  endfunction

  // Chroma rows of a window of luma rows row0 .. row0 + num_rows - 1
  function automatic int window_chroma_rows(int row0, int num_rows);
    return floor_half(row0 + num_rows - 1) - floor_half(row0) + 1;
  endfunction

  // Pair at window row and pair of a slot's fill, by clamping into the chroma picture
  function automatic pair_t expected_pair(int command, int tile_col, int row, int pair);
    int picture;
    int x;
    int y;
    pair_t value;
    picture = commands[command].picture;
    x = clamp(8 * tile_col + pair, 0, chroma_width(picture) - 1);
    y = clamp(floor_half(commands[command].row0) + row, 0, chroma_height(picture) - 1);
    value.cb = pixel_t'(picture_cb[picture][y*chroma_width(picture)+x]);
    value.cr = pixel_t'(picture_cr[picture][y*chroma_width(picture)+x]);
    return value;
  endfunction

  // Stored byte of a chroma sample in the tile format, or noise outside the picture
  function automatic logic [7:0] tile_byte(int picture, int x, int y, bit cr);
    int value;
    if (x >= chroma_width(picture) || y >= chroma_height(picture)) return 8'($urandom);
    value = cr ? picture_cr[picture][y*chroma_width(picture)+x] :
        picture_cb[picture][y*chroma_width(picture)+x];
    return picture_deep[picture] ? 8'(value >> 2) : 8'(value);
  endfunction

  function automatic logic [1:0] tile_low(int picture, int x, int y, bit cr);
    int value;
    if (x >= chroma_width(picture) || y >= chroma_height(picture)) return 2'($urandom);
    value = cr ? picture_cr[picture][y*chroma_width(picture)+x] :
        picture_cb[picture][y*chroma_width(picture)+x];
    return 2'(value);
  endfunction

  // Beat of a chroma tile burst. MSB: byte 2p + c of row 4 ty + k. LSB: quarter k of
  // LSB tile ty holds the low bits of rows 16 ty + 4k + i, pair p of lane i at bit
  // 32 i + 4 p (Cb) and 32 i + 4 p + 2 (Cr), the luma LSB format over the bytes.
  function automatic logic [DataWidth-1:0] beat_data(burst_t burst);
    logic [DataWidth-1:0] data;
    for (int index = 0; index < 16; index++) begin
      int x;
      int y;
      bit cr;
      cr = index % 2;
      if (!burst.low) begin
        x = 8 * burst.tile_col + index / 2;
        y = 4 * burst.tile_row + burst.beat;
        data[8*index+:8] = tile_byte(burst.picture, x, y, cr);
      end
    end
    if (burst.low) begin
      for (int lane = 0; lane < 4; lane++) begin
        for (int pair = 0; pair < 8; pair++) begin
          int x;
          int y;
          x = 8 * burst.tile_col + pair;
          y = 16 * burst.tile_row + 4 * burst.beat + lane;
          data[32*lane+4*pair+:2] = tile_low(burst.picture, x, y, 1'b0);
          data[32*lane+4*pair+2+:2] = tile_low(burst.picture, x, y, 1'b1);
        end
      end
    end
    return data;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 20) $error("cycle %0d: %s", cycle, what);
      reported++;
      if (failed >= MaxFailures) $fatal(1, "stopped after %0d failed checks", failed);
    end
  endtask

  // Pictures of odd and even sizes, one smaller than a chroma tile column pair
  task automatic make_pictures();
    for (int picture = 0; picture < NumPictures; picture++) begin
      int pairs;
      if (picture == 0) begin
        picture_width[picture]  = 16 + $urandom % 8;
        picture_height[picture] = 16 + $urandom % 8;
      end else begin
        picture_width[picture]  = 16 + $urandom % 300;
        picture_height[picture] = 16 + $urandom % 200;
      end
      if (picture == 1) picture_width[picture] |= 1;
      if (picture == 2) picture_height[picture] |= 1;
      picture_deep[picture] = (picture < 2) ? picture == 1 : 1'($urandom % 2);
      pairs = chroma_width(picture) * chroma_height(picture);
      picture_cb[picture] = new[pairs];
      picture_cr[picture] = new[pairs];
      for (int index = 0; index < pairs; index++) begin
        picture_cb[picture][index] = $urandom % (picture_deep[picture] ? 1024 : 256);
        picture_cr[picture][index] = $urandom % (picture_deep[picture] ? 1024 : 256);
      end
      $display("picture %0d: %0d x %0d, %0d bits, chroma %0d x %0d", picture,
               picture_width[picture], picture_height[picture], picture_deep[picture] ? 10 : 8,
               chroma_width(picture), chroma_height(picture));
    end
  endtask

  // One stripe window of a picture, with the row arithmetic of the interface
  // specification: rows y0 + cy - Ry to y0 + h + cy + Ry - 1 with cy clamped
  function automatic command_t make_command(int ring, bit chained);
    command_t command;
    int picture;
    int blocks_y;
    int block_row;
    int height;
    int y0;
    int h;
    int cy_low;
    int cy_high;
    int cy;
    int last_col;
    int choice;
    picture = $urandom % NumPictures;
    height = picture_height[picture];
    blocks_y = (height + 15) / 16;
    command.picture = picture;
    command.ring = ring;
    command.chained = chained;
    command.cplus = $urandom % 2;
    block_row = $urandom % blocks_y;
    if (command.cplus) block_row -= block_row % 2;
    y0 = 16 * block_row;
    h = (command.cplus && block_row + 1 < blocks_y) ? 32 : 16;
    choice = $urandom % 10;
    if (choice < 3) command.range_y = 23;
    else if (choice < 5) command.range_y = 24;
    else command.range_y = $urandom % 25;
    // Clamp interval of the centre, in multiples of 4
    cy_low = -(y0 + h + command.range_y - 1);
    cy_low = (cy_low >= 0) ? 4 * ((cy_low + 3) / 4) : -4 * ((-cy_low) / 4);
    cy_high = height - 1 - y0 + command.range_y;
    cy_high = (cy_high >= 0) ? 4 * (cy_high / 4) : -4 * ((-cy_high + 3) / 4);
    cy = cy_low + 4 * ($urandom % ((cy_high - cy_low) / 4 + 1));
    if ($urandom % 4 == 0) cy = ($urandom % 2) ? cy_low : cy_high;
    command.row0 = y0 + cy - command.range_y;
    command.num_rows = h + 2 * command.range_y;
    last_col = (picture_width[picture] - 1) / 16;
    // Mostly columns inside the picture, sometimes five pad columns on the left
    if ($urandom % 4 == 0) command.tile_col0 = -5 + int'($urandom % (last_col + 6));
    else command.tile_col0 = int'($urandom % (last_col + 1)) - int'($urandom % 2);
    // Up to 24 columns, fewer in narrow pictures so that pads do not take over
    command.num_cols = ((command.tile_col0 < 0) ? 1 - command.tile_col0 : 1) +
        $urandom % ((last_col + 8 < 24) ? last_col + 8 : 24);
    return command;
  endfunction

  // Unchained rings, then chained pairs, then unchained rings again, so that every
  // window changes layout twice
  task automatic make_program(int count);
    for (int index = 0; index < count; index++) begin
      int phase;
      phase = (3 * index) / count;
      if (phase == 1) commands.push_back(make_command(2 * ($urandom % 2), 1'b1));
      else commands.push_back(make_command($urandom % NumRings, 1'b0));
    end
  endtask

  // Windows of a ring's layout
  function automatic bit windows_free(int ring, bit chained);
    for (int window = ring; window <= ring + int'(chained); window++) begin
      for (int slot = window * RingSlots; slot < (window + 1) * RingSlots; slot++) begin
        if (slots[slot].state != SlotFree) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Take the next command when its windows are not in use by another layout
  task automatic take_command();
    command_t command;
    int ring;
    bit same_layout;
    if (command_next >= commands.size()) return;
    command = commands[command_next];
    ring = command.ring;
    if (active[ring] >= 0) return;
    if (command.chained && active[ring+1] >= 0) return;
    if (ring % 2 == 1 && active[ring-1] >= 0 && commands[active[ring-1]].chained) return;
    same_layout = 1'b1;
    for (int window = ring; window <= ring + int'(command.chained); window++) begin
      if (ring_owner[window] != ring || window_chained[window] != command.chained) begin
        same_layout = 1'b0;
      end
    end
    if (!same_layout && !windows_free(ring, command.chained)) return;
    for (int window = ring; window <= ring + int'(command.chained); window++) begin
      ring_owner[window] = ring;
      window_chained[window] = command.chained;
    end
    active[ring] = command_next;
    active_col[ring] = 0;
    command_next++;
  endtask

  // Start one fill of an active ring, as the fill sequencer would
  task automatic start_fill();
    int order[NumRings];
    foreach (order[index]) order[index] = index;
    order.shuffle();
    foreach (order[index]) begin
      int ring;
      int slot;
      int position;
      int tile_col;
      int last_col;
      command_t command;
      chroma_plan_t plan;
      chroma_start_t next;
      int repeats;
      ring = order[index];
      if (active[ring] < 0) continue;
      command = commands[active[ring]];
      position = next_seq[ring] % (command.chained ? 2 * RingSlots : RingSlots);
      slot = ring * RingSlots + position;
      if (slots[slot].state != SlotFree) continue;
      tile_col = command.tile_col0 + active_col[ring];
      last_col = (picture_width[command.picture] - 1) / 16;
      plan = chroma_plan(
          pel_coord_t'(command.row0),
          7'(command.num_rows),
          12'(picture_height[command.picture]),
          13'(picture_width[command.picture]),
          picture_deep[command.picture]
      );
      next.slot = chroma_slot_t'(slot);
      next.ring = window_id_t'(ring);
      next.ring_index = chroma_position_t'(position);
      next.chained = command.chained;
      next.kind = (tile_col < 0) ? ChromaFillPadLeft :
          ((tile_col > last_col) ? ChromaFillPadRight : ChromaFillTiles);
      next.tiles = (next.kind == ChromaFillTiles) ? plan.tiles : '0;
      next.low_tiles = (next.kind == ChromaFillTiles) ? plan.low_tiles : '0;
      next.left_edge = tile_col == 0;
      next.right_edge = tile_col == last_col;
      next.geometry = plan.geometry;
      repeats = (int'(plan.geometry.top_repeat) + int'(plan.geometry.bottom_repeat)) *
          (picture_deep[command.picture] ? 2 : 1);
      if (next.kind == ChromaFillTiles) begin
        if (int'(repeat_credits) < repeats) continue;
        if (next.left_edge && !edge_ready[ring][ChromaSideLeft]) continue;
        if (next.right_edge && !edge_ready[ring][1]) continue;
      end
      if (next.kind == ChromaFillPadLeft && !pad_ready[ring]) continue;

      // The chroma rows of the window, worked out here on their own
      check(int'(plan.geometry.rows) == window_chroma_rows(command.row0, command.num_rows
            ) && window_chroma_rows(command.row0, command.num_rows) <= ChromaWindowRows, $sformatf(
            "rows %0d of window rows %0d + %0d", plan.geometry.rows, command.row0, command.num_rows
            ));
      check(command.row0 % 2 == 0 || command.range_y % 2 == 1, "odd first row at even Ry");

      start_valid <= 1'b1;
      start <= next;
      if (slots[slot].command >= 0) reuse_fills++;
      slots[slot].state = SlotFilling;
      slots[slot].command = active[ring];
      slots[slot].tile_col = tile_col;
      slots[slot].rows = window_chroma_rows(command.row0, command.num_rows);
      slots[slot].hold = $urandom % MaxHold;
      ring_fills[ring].push_back(slot);
      fills_started++;
      if (command.chained) chained_fills++;
      if (next.kind == ChromaFillTiles) begin
        if (picture_deep[command.picture]) deep_fills++;
        else shallow_fills++;
        if (slots[slot].rows == ChromaWindowRows) begin
          if (command.row0 % 2 != 0) odd_range_full++;
          else even_range_full++;
        end
        for (int tile = 0; tile < int'(plan.tiles) + int'(plan.low_tiles); tile++) begin
          burst_t burst;
          burst.slot = slot;
          burst.low = tile >= int'(plan.tiles);
          burst.tile = burst.low ? tile - int'(plan.tiles) : tile;
          burst.tile_row = burst.low ? int'(plan.first_low_row) + burst.tile :
              int'(plan.first_tile_row) + burst.tile;
          burst.tile_col = tile_col;
          burst.picture = command.picture;
          burst.beat = 0;
          burst.due = cycle + 2 + $urandom % 80;
          bursts.push_back(burst);
        end
      end else begin
        pad_fills++;
      end
      next_seq[ring]++;
      active_col[ring]++;
      if (active_col[ring] == command.num_cols) active[ring] = -1;
      return;
    end
  endtask

  // One beat a cycle from the bursts that are due, in any order between bursts
  task automatic send_beat();
    int candidates[$];
    int pick;
    if ($urandom % 8 == 0) return;
    foreach (bursts[index]) begin
      if (bursts[index].due <= cycle) candidates.push_back(index);
      if (candidates.size() == 6) break;
    end
    if (candidates.size() == 0) return;
    pick = candidates[$urandom%candidates.size()];
    beat_valid <= 1'b1;
    beat.data  <= beat_data(bursts[pick]);
    beat.beat  <= 2'(bursts[pick].beat);
    beat.low   <= bursts[pick].low;
    beat.slot  <= chroma_slot_t'(bursts[pick].slot);
    beat.tile  <= chroma_tile_t'(bursts[pick].tile);
    bursts[pick].beat++;
    if (bursts[pick].beat == 4) bursts.delete(pick);
  endtask

  // Physical slot of a ring position
  function automatic int ring_slot(int ring, int position);
    return ring * RingSlots + position;
  endfunction

  // A read of the region at (col, row) of a ring, with its expected pairs. A pair is
  // checked when its slot holds a complete fill and its row lies in that fill.
  task automatic issue_read(int ring, bit chained, int col, int row, bit fresh, output bit full);
    expect_t item;
    int capacity;
    capacity = chained ? 2 * RingSlots : RingSlots;
    full = 1'b1;
    item.mask = '0;
    item.data = '0;
    for (int region_row = 0; region_row < ChromaRegionRows; region_row++) begin
      for (int region_col = 0; region_col < ChromaRegionCols; region_col++) begin
        int ring_col;
        int ring_row;
        int slot;
        ring_col = (col + region_col) % (8 * capacity);
        ring_row = (row + region_row) % ChromaWindowRows;
        slot = ring_slot(ring, ring_col / 8);
        if (slots[slot].state == SlotValid && ring_row < slots[slot].rows &&
            commands[slots[slot].command].chained == chained) begin
          item.mask[region_row][region_col] = 1'b1;
          item.data[region_row][region_col] =
              expected_pair(slots[slot].command, slots[slot].tile_col, ring_row, ring_col % 8);
        end else begin
          full = 1'b0;
        end
      end
    end
    if (!fresh && !full) return;
    read_valid <= 1'b1;
    read.window <= window_id_t'(ring);
    read.chained <= chained;
    read.col <= 7'(col);
    read.row <= 6'(row);
    item.due = cycle + ReadDelay;
    item.fresh = fresh;
    item.what = $sformatf("region at ring %0d%s col %0d row %0d", ring, chained ? " chained" : "",
                          col, row);
    expects.push_back(item);
    if (fresh) reads_fresh++;
    else reads_random++;
    if (row + ChromaRegionRows > ChromaWindowRows) reads_wrapped_rows++;
    if (col + ChromaRegionCols > 8 * capacity) reads_wrapped_cols++;
  endtask

  // Right after a slot completes, a region over all of it; otherwise a random region
  // whose every pair is checked
  task automatic make_read();
    bit full;
    if (fresh_slots.size() > 0) begin
      int slot;
      int ring;
      int position;
      bit chained;
      int row;
      slot = fresh_slots.pop_front();
      if (slots[slot].state != SlotValid) return;
      chained = commands[slots[slot].command].chained;
      ring = commands[slots[slot].command].ring;
      position = slot - ring * RingSlots;
      row = (slots[slot].rows == ChromaWindowRows) ? $urandom % ChromaWindowRows :
          $urandom % (slots[slot].rows - ChromaRegionRows + 1);
      issue_read(ring, chained, (8 * position - int'($urandom % 5) + 128) % (chained ? 128 : 64),
                 row, 1'b1, full);
      return;
    end
    if (draining || $urandom % 4 == 0) return;
    for (int attempt = 0; attempt < 4; attempt++) begin
      int slot;
      int ring;
      bit chained;
      int rows;
      int row;
      int col;
      slot = $urandom % NumSlots;
      if (slots[slot].state != SlotValid) continue;
      chained = commands[slots[slot].command].chained;
      ring = commands[slots[slot].command].ring;
      rows = slots[slot].rows;
      row = (rows == ChromaWindowRows) ? $urandom % ChromaWindowRows :
          $urandom % (rows - ChromaRegionRows + 1);
      col = (8 * (slot - ring * RingSlots) + int'($urandom % 8) + 128) % (chained ? 128 : 64);
      issue_read(ring, chained, col, row, 1'b0, full);
      if (full) return;
    end
  endtask

  task automatic check_reads();
    if (expects.size() > 0 && expects[0].due == cycle) begin
      bit same;
      int count;
      same  = 1'b1;
      count = 0;
      for (int row = 0; row < ChromaRegionRows; row++) begin
        for (int col = 0; col < ChromaRegionCols; col++) begin
          if (expects[0].mask[row][col]) begin
            count++;
            if (read_data[row][col] !== expects[0].data[row][col]) begin
              if (same && reported < 20) begin
                $display("  pair (%0d, %0d): read %h, expected %h", row, col, read_data[row][col],
                         expects[0].data[row][col]);
              end
              same = 1'b0;
            end
          end
        end
      end
      pairs_checked += count;
      check(same, {expects[0].what, " differs from the picture"});
      // A region read right after completion covers all 32 pairs of the new slot
      if (expects[0].fresh) check(count >= 32, {expects[0].what, " checked too few pairs"});
      void'(expects.pop_front());
    end
  endtask

  // Completed slots, then releases in fill order once a slot has been held for a while
  task automatic follow_slots();
    // A pulse seen right after a flush belongs to a fill that the flush dropped
    if (complete_valid && !flush) begin
      int slot;
      slot = int'(complete_slot);
      check(slots[slot].state == SlotFilling, $sformatf("slot %0d completes while not filling", slot
            ));
      slots[slot].state = SlotValid;
      slots[slot].valid_cycle = cycle;
      fresh_slots.push_back(slot);
      fills_complete++;
      progress_cycle = cycle;
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      if (ring_fills[ring].size() > 0) begin
        int slot;
        slot = ring_fills[ring][0];
        if (slots[slot].state == SlotValid &&
            (draining || cycle > slots[slot].valid_cycle + longint'(slots[slot].hold))) begin
          // The slot must stay until reads of it have returned
          if (expects.size() == 0 || expects[$].due + 1 < cycle) begin
            slots[slot].state = SlotFree;
            void'(ring_fills[ring].pop_front());
          end
        end
      end
    end
  endtask

  // A flush in the middle of fills: every slot and fill is dropped, and a beat sent with
  // the flush must leave no trace. The copy's contents stay, so reads in flight still
  // return what they expect.
  task automatic flush_fills();
    flush <= 1'b1;
    beat_valid <= 1'b1;
    beat.data <= {4{$urandom}};
    beat.beat <= 2'($urandom);
    beat.low <= 1'b0;
    beat.slot <= chroma_slot_t'($urandom);
    beat.tile <= '0;
    bursts.delete();
    fresh_slots.delete();
    foreach (slots[slot]) slots[slot].state = SlotFree;
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_fills[ring].delete();
      active[ring]   = -1;
      next_seq[ring] = 0;
    end
    abandoned_fills += fills_started - fills_complete;
    fills_started = fills_complete;
    progress_cycle = cycle;
    flush_check_cycle = cycle + 2;
    flushes++;
  endtask

  // Everything the testbench does at one clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > MaxCycles) begin
        $display("%0d of %0d commands, %0d bursts, %0d of %0d fills complete", command_next,
                 commands.size(), bursts.size(), fills_complete, fills_started);
        $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
      end
      if (cycle - progress_cycle > StallCycles) begin
        $fatal(1, "watchdog: no slot completed for %0d cycles", StallCycles);
      end
      check_reads();
      if (cycle == flush_check_cycle) check(!busy, "busy after a flush");
      follow_slots();
      start_valid <= 1'b0;
      flush <= 1'b0;
      beat_valid <= 1'b0;
      read_valid <= 1'b0;
      if (flushes < 2 && cycle >= flush_cycles[flushes] && fills_started > fills_complete) begin
        flush_fills();
      end else begin
        take_command();
        // Starts go out every other cycle at most, so that the room outputs seen at an
        // edge already count the previous start
        if (!start_valid) start_fill();
        send_beat();
        make_read();
      end
    end
  end

  initial begin
    int count;
    if (!$value$plusargs("commands=%d", count)) count = 150;
    rst_n = 1'b0;
    start_valid = 1'b0;
    start = '0;
    beat_valid = 1'b0;
    beat = '0;
    read_valid = 1'b0;
    read = '0;
    flush = 1'b0;
    flushes = 0;
    abandoned_fills = 0;
    flush_check_cycle = 0;
    flush_cycles[0] = 8000 + $urandom % 8000;
    flush_cycles[1] = 25000 + $urandom % 8000;
    cycle = 0;
    progress_cycle = 0;
    draining = 1'b0;
    passed = 0;
    failed = 0;
    reported = 0;
    command_next = 0;
    foreach (active[ring]) begin
      active[ring] = -1;
      active_col[ring] = 0;
      ring_owner[ring] = ring;
      window_chained[ring] = 1'b0;
      next_seq[ring] = 0;
    end
    foreach (slots[slot]) begin
      slots[slot].state = SlotFree;
      slots[slot].command = -1;
      slots[slot].rows = 0;
    end
    make_pictures();
    make_program(count);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    wait (command_next == commands.size() && active[0] < 0 && active[1] < 0 && active[2] < 0 &&
          active[3] < 0 && bursts.size() == 0 && fills_complete == fills_started);
    draining = 1'b1;
    repeat (20) @(posedge clk);
    check(!busy, "busy after every fill completed");
    check(expects.size() == 0, "reads still expected at the end");
    check(fresh_slots.size() == 0 || reads_fresh > 0, "no read right after a completion");
    $display("%0d fills (%0d pads, %0d at 10 bits, %0d at 8 bits, %0d chained, %0d reused slots)",
             fills_started, pad_fills, deep_fills, shallow_fills, chained_fills, reuse_fills);
    $display("%0d fills of 40 chroma rows from an odd luma row, %0d from an even one",
             odd_range_full, even_range_full);
    $display(
        "%0d random reads, %0d right after completion, %0d wrapping rows, %0d wrapping columns, %0d pairs checked",
        reads_random, reads_fresh, reads_wrapped_rows, reads_wrapped_cols, pairs_checked);
    check(odd_range_full > 0 && even_range_full > 0,
          "no window of 40 chroma rows at odd or even Ry");
    check(deep_fills > 0 && shallow_fills > 0 && chained_fills > 0 && pad_fills > 0,
          "a kind of fill is missing");
    $display("%0d flushes, %0d fills dropped by them", flushes, abandoned_fills);
    check(flushes == 2 && abandoned_fills > 0, "a flush did not meet fills in flight");
    check(reads_wrapped_rows > 0 && reads_wrapped_cols > 0, "no read wraps the ring");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

endmodule
