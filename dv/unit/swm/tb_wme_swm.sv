// Unit testbench of the search-window memory
module tb_wme_swm;

  import wme_pkg::*;

  localparam int NumPictures = 4;
  localparam int NumRings = 4;
  localparam int MaxCycles = 2000000;
  localparam int StallCycles = 50000;
  localparam int MaxFailures = 1000;
  localparam int MaxLatency = 300;
  localparam int ReadDelay = SwmImeLatency + 1;
  localparam int AheadBursts = WmeDefaultCfg.ReadBursts / 2;

  typedef struct {
    int ring;
    bit chained;
    int picture;
    int tile_col0;
    int num_cols;
    int row0;
    int num_rows;
    int stripe;
    bit depth10;
  } command_t;

  typedef struct {
    int command;
    int tile_col;
  } fill_t;

  typedef struct {
    longint unsigned addr;
    int tag;
    longint unsigned due;
    int beat;
    bit ahead;
    bit low;
  } burst_t;

  typedef struct packed {
    longint unsigned due;
    ime_region_t data;
  } ime_expect_t;

  typedef struct packed {
    longint unsigned due;
    fme_region_t data;
  } fme_expect_t;

  logic clk;
  logic rst_n;

  logic window_cmd_valid;
  logic window_cmd_ready;
  window_cmd_t window_cmd;
  logic fill_req_valid;
  logic fill_req_ready;
  read_req_t fill_req;
  logic fill_beat_valid;
  read_beat_t fill_beat;
  seq_t [NumWindows-1:0] filled_seq;
  logic release_valid;
  window_id_t release_window;
  seq_t release_seq;
  logic ime_read_valid;
  window_read_t ime_read;
  ime_region_t ime_read_data;
  logic fme_read_valid;
  window_read_t fme_read;
  fme_region_t fme_read_data;
  logic abort;
  logic idle;

  wme_swm dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .window_cmd_valid_i(window_cmd_valid),
      .window_cmd_ready_o(window_cmd_ready),
      .window_cmd_i(window_cmd),
      .fill_req_valid_o(fill_req_valid),
      .fill_req_ready_i(fill_req_ready),
      .fill_req_o(fill_req),
      .fill_beat_valid_i(fill_beat_valid),
      .fill_beat_i(fill_beat),
      .filled_seq_o(filled_seq),
      .release_valid_i(release_valid),
      .release_window_i(release_window),
      .release_seq_i(release_seq),
      .ime_read_valid_i(ime_read_valid),
      .ime_read_i(ime_read),
      .ime_read_data_o(ime_read_data),
      .fme_read_valid_i(fme_read_valid),
      .fme_read_i(fme_read),
      .fme_read_data_o(fme_read_data),
      .abort_i(abort),
      .idle_o(idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Pictures
  longint unsigned picture_base[NumPictures];
  int picture_stride[NumPictures];
  int picture_width[NumPictures];
  int picture_height[NumPictures];
  int unsigned picture_salt;
  byte unsigned picture_image[NumPictures][];

  // Test program and model state
  command_t program_cmds[$];
  int program_next;
  command_t sent_cmds[$];
  fill_t fills[NumRings][$];
  int filled[NumRings];
  int released[NumRings];
  int expected_reads[longint unsigned];
  burst_t bursts[$];
  ime_expect_t ime_expects[$];
  fme_expect_t fme_expects[$];

  longint unsigned cycle;
  longint unsigned progress_cycle;
  int filled_total;
  int passed;
  int failed;
  int reported;
  int beat_percent;
  int busy_reads;
  int tile_reads;
  bit running;
  bit aborting;
  bit always_ready;
  bit hold_releases;
  bit release_everything;
  bit release_in_order;
  longint unsigned first_read_cycle;
  longint unsigned last_read_cycle;
  int ahead_flight;
  int ahead_flight_max;
  int ahead_reads;
  int read_cols[$];
  int read_rings[$];
  bit read_marked[$];

  // 10-bit runs: depth of new jobs (0 8-bit, 1 10-bit, 2 random per job) and the extra
  // latency of each plane's bursts
  int depth_mode;
  int high_extra;
  int low_extra;
  int low_reads;
  int high_reads;
  bit beats_in_abort;

  // Tiles each command still needs, keyed by command index and address, and the reads
  // of each stripe by plane, as seen and as the traffic rule gives them
  bit pending_reads[longint unsigned];
  int pending_count[$];
  int first_open_command;
  int stripe_seen[2][int];
  int stripe_rule[2][int];

  // Slot completions seen by the cover points
  int lsb_last_hits;
  int msb_last_hits;
  int depth8_hits;
  int depth10_hits;

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int floor_div4(int value);
    return (value >= 0) ? value / 4 : -((-value + 3) / 4);
  endfunction

  // Picture content, and different values in the unused part of edge tiles
  function automatic pixel_t picture_pixel(int picture, int x, int y);
    int unsigned hash;
    hash = picture_salt ^ (picture * 32'h9e3779b1) ^ (x * 32'h85ebca6b) ^ (y * 32'hc2b2ae35);
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h2c1b3c6d;
    hash = hash ^ (hash >> 12);
    return pixel_t'(hash);
  endfunction

  function automatic pixel_t memory_sample(int picture, int x, int y);
    if (x >= picture_width[picture] || y >= picture_height[picture]) begin
      return picture_pixel(picture + 17, x, y) ^ 10'h25a;
    end
    return picture_pixel(picture, x, y);
  endfunction

  function automatic int msb_tile_rows(int picture);
    return (picture_height[picture] + 3) / 4;
  endfunction

  function automatic int lsb_tile_rows(int picture);
    return (picture_height[picture] + 15) / 16;
  endfunction

  // Memory image of each picture, both planes, filled byte by byte from the byte's
  // position in its tile
  task automatic make_images();
    for (int picture = 0; picture < NumPictures; picture++) begin
      int stride_bytes;
      int low_base;
      stride_bytes = picture_stride[picture] * 64;
      low_base = msb_tile_rows(picture) * stride_bytes;
      picture_image[picture] = new[low_base + lsb_tile_rows(picture) * stride_bytes];
      for (int offset = 0; offset < low_base; offset++) begin
        int x;
        int y;
        y = 4 * (offset / stride_bytes) + (offset % 64) / 16;
        x = 16 * ((offset % stride_bytes) / 64) + offset % 16;
        picture_image[picture][offset] = 8'(memory_sample(picture, x, y) >> 2);
      end
      for (int offset = low_base; offset < picture_image[picture].size(); offset++) begin
        int x;
        int y;
        int position;
        byte unsigned value;
        position = (offset - low_base) % 64;
        y = 16 * ((offset - low_base) / stride_bytes) + 4 * (position / 16) + (position % 16) / 4;
        x = 16 * (((offset - low_base) % stride_bytes) / 64) + 4 * (position % 4);
        value = 0;
        for (int sample = 0; sample < 4; sample++) begin
          value[2*sample+:2] = 2'(memory_sample(picture, x + sample, y));
        end
        picture_image[picture][offset] = value;
      end
    end
  endtask

  // A sample as the specification places it in the two planes
  function automatic pixel_t image_sample(int picture, int x, int y, bit depth10);
    int stride_bytes;
    int msb_offset;
    int lsb_offset;
    int low_bits;
    stride_bytes = picture_stride[picture] * 64;
    msb_offset = (y / 4) * stride_bytes + (x / 16) * 64 + (y % 4) * 16 + x % 16;
    if (!depth10) return pixel_t'(picture_image[picture][msb_offset]);
    lsb_offset = msb_tile_rows(picture) * stride_bytes + (y / 16) * stride_bytes +
        (x / 16) * 64 + ((y % 16) / 4) * 16 + (y % 4) * 4 + (x % 16) / 4;
    low_bits = (picture_image[picture][lsb_offset] >> (2 * (x % 4))) & 3;
    return pixel_t'(4 * picture_image[picture][msb_offset] + low_bits);
  endfunction

  function automatic pixel_t expect_pixel(int ring, int seq, int row, int pixel);
    command_t command;
    int tile_col;
    int x;
    int y;
    command = sent_cmds[fills[ring][seq].command];
    tile_col = fills[ring][seq].tile_col;
    x = clamp(16 * tile_col + pixel, 0, picture_width[command.picture] - 1);
    y = clamp(command.row0 + row, 0, picture_height[command.picture] - 1);
    return image_sample(command.picture, x, y, command.depth10);
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 20) $error("cycle %0d: %s", cycle, what);
      reported++;
      // A broken fill fails every later check, and the design's own assertions then
      // fire each cycle, so we stop instead of running on to the cycle watchdog
      if (failed >= MaxFailures) $fatal(1, "stopped after %0d failed checks", failed);
    end
  endtask

  // Pictures of varied size, one smaller than a window and one wide enough for eight
  // in-picture fills of 80 rows
  task automatic make_pictures();
    picture_salt = $urandom;
    for (int picture = 0; picture < NumPictures; picture++) begin
      if (picture == 1) begin
        picture_width[picture]  = 256 + $urandom % 200;
        picture_height[picture] = 96 + $urandom % 100;
      end else if (picture == 0) begin
        picture_width[picture]  = 16 + $urandom % 8;
        picture_height[picture] = 16 + $urandom % 8;
      end else begin
        picture_width[picture]  = 16 + $urandom % 400;
        picture_height[picture] = 16 + $urandom % 200;
      end
      picture_stride[picture] = (picture_width[picture] + 15) / 16 + $urandom % 3;
      picture_base[picture]   = (longint'(picture + 1) << 30) + (longint'($urandom % 4096) << 6);
    end
  endtask

  function automatic command_t random_command(int ring, bit chained, int picture);
    command_t command;
    int last_col;
    int mode;
    command.ring = ring;
    command.chained = chained;
    command.picture = picture;
    last_col = (picture_width[picture] - 1) / 16;
    command.tile_col0 = -5 + int'($urandom % (last_col + 6));
    command.num_cols = ((command.tile_col0 < 0) ? 1 - command.tile_col0 : 1) + $urandom % 24;
    command.depth10 = 0;
    command.num_rows = 16 + $urandom % 65;
    mode = $urandom % 3;
    if (mode == 0) begin
      command.row0 = -(command.num_rows - 1) + int'($urandom % command.num_rows);
    end else if (mode == 1) begin
      command.row0 = picture_height[picture] - 1 - int'($urandom % command.num_rows);
    end else begin
      command.row0 = -(command.num_rows - 1) +
          int'($urandom % (picture_height[picture] + command.num_rows - 1));
    end
    return command;
  endfunction

  // Jobs of one to three stripes; ring layouts change from job to job. Layouts 4 to 6
  // use half the windows and move to the other half on every stripe.
  task automatic make_program(int jobs);
    int stripe_number;
    bit second_set;
    bit depth10;
    program_cmds.delete();
    program_next = 0;
    stripe_number = 0;
    second_set = 0;
    for (int job = 0; job < jobs; job++) begin
      int layout;
      int stripes;
      int rings[$];
      bit chained[$];
      int pictures[$];
      // The first jobs chain both pairs, split them, then alternate one chained pair
      if (job < 3) layout = (job == 0) ? 0 : ((job == 1) ? 3 : 5);
      else layout = $urandom % 7;
      stripes = 1 + $urandom % 3;
      rings.delete();
      chained.delete();
      case (layout)
        0: begin
          rings   = '{0, 2};
          chained = '{1, 1};
        end
        1: begin
          rings   = '{0, 1, 2};
          chained = '{0, 0, 1};
        end
        2: begin
          rings   = '{0, 2, 3};
          chained = '{1, 0, 0};
        end
        4: begin
          rings   = '{0, 1};
          chained = '{0, 0};
        end
        5: begin
          rings   = '{0};
          chained = '{1};
        end
        6: begin
          rings   = '{0};
          chained = '{0};
        end
        default: begin
          rings   = '{0, 1, 2, 3};
          chained = '{0, 0, 0, 0};
        end
      endcase
      pictures.delete();
      foreach (rings[index]) pictures.push_back($urandom % NumPictures);
      depth10 = (depth_mode == 2) ? 1'($urandom % 2) : 1'(depth_mode);
      for (int stripe = 0; stripe < stripes; stripe++) begin
        foreach (rings[index]) begin
          command_t command;
          int ring;
          ring = rings[index] + ((layout >= 4 && second_set) ? 2 : 0);
          command = random_command(ring, chained[index], pictures[index]);
          command.stripe = stripe_number;
          command.depth10 = depth10;
          program_cmds.push_back(command);
        end
        if (layout >= 4) second_set = !second_set;
        stripe_number++;
      end
    end
  endtask

  // One stripe on the rings the rotation gives. The walk starts at the pointer, a
  // chained walk at the first even ring at or after it, and the pointer moves past the
  // rings the stripe takes.
  task automatic push_rotated_stripe(int windows, bit chained, int stripe, inout int pointer);
    int first;
    first = chained ? ((pointer + 1) / 2 * 2) % NumRings : pointer;
    for (int window = 0; window < windows; window++) begin
      push_stripe_command((first + (chained ? 2 * window : window)) % NumRings, chained, stripe);
    end
    pointer = (first + (chained ? 2 : 1) * windows) % NumRings;
  endtask

  task automatic push_stripe_command(int ring, bit chained, int stripe);
    command_t command;
    command = random_command(ring, chained, $urandom % NumPictures);
    command.stripe = stripe;
    command.depth10 = 0;
    program_cmds.push_back(command);
  endtask

  function automatic window_cmd_t to_window_cmd(command_t command);
    window_cmd_t result;
    result.slot = slot_t'(command.picture);
    result.window = window_id_t'(command.ring);
    result.chained = command.chained;
    result.ref_base = addr_t'(picture_base[command.picture]);
    result.stride = 16'(picture_stride[command.picture]);
    result.width = 13'(picture_width[command.picture]);
    result.height = 12'(picture_height[command.picture]);
    result.tile_col0 = pel_coord_t'(command.tile_col0);
    result.num_cols = 9'(command.num_cols);
    result.row0 = pel_coord_t'(command.row0);
    result.num_rows = 7'(command.num_rows);
    result.stripe = stripe_number_t'(command.stripe);
    result.depth10 = command.depth10;
    return result;
  endfunction

  function automatic longint unsigned pending_key(int command, longint unsigned addr);
    return (longint'(command) << 36) | addr;
  endfunction

  // Fills of an accepted command and the tile reads the specification allows
  task automatic accept_command(command_t command);
    int picture;
    int last_col;
    int first_tile_row;
    int last_tile_row;
    int first_lsb_row;
    int last_lsb_row;
    longint unsigned lsb_base;
    int cols_inside;
    int first_window_row;
    int last_window_row;
    picture = command.picture;
    last_col = (picture_width[picture] - 1) / 16;
    first_tile_row = clamp(floor_div4(command.row0), 0, 1 << 20);
    last_tile_row = floor_div4(command.row0 + command.num_rows - 1);
    if (last_tile_row > (picture_height[picture] - 1) / 4) begin
      last_tile_row = (picture_height[picture] - 1) / 4;
    end
    first_lsb_row = first_tile_row / 4;
    last_lsb_row = command.depth10 ? last_tile_row / 4 : first_lsb_row - 1;
    lsb_base = picture_base[picture] +
        longint'(msb_tile_rows(picture)) * picture_stride[picture] * 64;

    // Reads per stripe by the traffic rule, counted in pixel rows and columns
    first_window_row = clamp(command.row0, 0, picture_height[picture] - 1);
    last_window_row = clamp(command.row0 + command.num_rows - 1, 0, picture_height[picture] - 1);
    cols_inside = clamp(command.tile_col0 + command.num_cols - 1, -1, last_col) -
        clamp(command.tile_col0, 0, last_col + 1) + 1;
    if (cols_inside < 0) cols_inside = 0;
    if (!stripe_rule[0].exists(command.stripe)) begin
      stripe_rule[0][command.stripe] = 0;
      stripe_rule[1][command.stripe] = 0;
    end
    stripe_rule[0][command.stripe] += cols_inside *
        (last_window_row / 4 - first_window_row / 4 + 1);
    if (command.depth10) begin
      stripe_rule[1][command.stripe] += cols_inside *
          (last_window_row / 16 - first_window_row / 16 + 1);
    end

    sent_cmds.push_back(command);
    pending_count.push_back(0);
    for (int col = 0; col < command.num_cols; col++) begin
      fill_t fill;
      int tile_col;
      tile_col = command.tile_col0 + col;
      fill.command = sent_cmds.size() - 1;
      fill.tile_col = tile_col;
      fills[command.ring].push_back(fill);
      if (tile_col >= 0 && tile_col <= last_col) begin
        for (int tile_row = first_tile_row; tile_row <= last_tile_row; tile_row++) begin
          longint unsigned addr;
          addr = picture_base[picture] + longint'(tile_row) * picture_stride[picture] * 64 +
              longint'(tile_col) * 64;
          if (expected_reads.exists(addr)) expected_reads[addr]++;
          else expected_reads[addr] = 1;
          pending_reads[pending_key(sent_cmds.size() - 1, addr)] = 1;
          pending_count[sent_cmds.size() - 1]++;
        end
        for (int lsb_row = first_lsb_row; lsb_row <= last_lsb_row; lsb_row++) begin
          longint unsigned addr;
          addr = lsb_base + longint'(lsb_row) * picture_stride[picture] * 64 +
              longint'(tile_col) * 64;
          if (expected_reads.exists(addr)) expected_reads[addr]++;
          else expected_reads[addr] = 1;
          pending_reads[pending_key(sent_cmds.size() - 1, addr)] = 1;
          pending_count[sent_cmds.size() - 1]++;
        end
      end
    end
  endtask

  // The oldest command of the read's ring that still needs the tile takes the read
  task automatic attribute_read(longint unsigned addr, int slot, bit low);
    int ring;
    ring = slot / 8;
    while (first_open_command < sent_cmds.size() && pending_count[first_open_command] == 0) begin
      first_open_command++;
    end
    for (int index = first_open_command; index < sent_cmds.size(); index++) begin
      command_t command;
      longint unsigned key;
      command = sent_cmds[index];
      key = pending_key(index, addr);
      if ((command.ring == ring || (command.chained && command.ring + 1 == ring)) &&
          pending_reads.exists(key)) begin
        pending_reads.delete(key);
        pending_count[index]--;
        if (!stripe_seen[low].exists(command.stripe)) stripe_seen[low][command.stripe] = 0;
        stripe_seen[low][command.stripe]++;
        return;
      end
    end
    check(0, $sformatf("read of %h on ring %0d needed by no open fill", addr, ring));
  endtask

  // Reads of each stripe against the traffic rule, then a clean count for the next program
  task automatic check_stripe_reads();
    int rule[int];
    int seen_low[int];
    rule = stripe_rule[0];
    seen_low = stripe_seen[1];
    foreach (rule[stripe]) begin
      for (int plane = 0; plane < 2; plane++) begin
        int seen;
        seen = stripe_seen[plane].exists(stripe) ? stripe_seen[plane][stripe] : 0;
        check(seen == stripe_rule[plane][stripe], $sformatf(
              "stripe %0d: %0d %s reads, the traffic rule gives %0d",
              stripe,
              seen,
              plane ? "LSB" : "MSB",
              stripe_rule[plane][stripe]
              ));
      end
    end
    foreach (seen_low[stripe]) begin
      check(stripe_rule[1].exists(stripe), $sformatf("LSB reads of unknown stripe %0d", stripe));
    end
    for (int plane = 0; plane < 2; plane++) begin
      stripe_seen[plane].delete();
      stripe_rule[plane].delete();
    end
  endtask

  // A tile request: decode it, check it against the allowed reads, queue its burst
  task automatic accept_request(read_req_t request);
    longint unsigned addr;
    int picture;
    longint unsigned offset;
    int tile_row;
    int tile_col;
    bit low;
    burst_t burst;
    wme_swm_pkg::tile_tag_t tag;
    addr = longint'(request.addr);
    tag = wme_swm_pkg::tile_tag_t'(request.tag);
    picture = int'(addr >> 30) - 1;
    if (tile_reads == 0) first_read_cycle = cycle;
    last_read_cycle = cycle;
    tile_reads++;
    if (picture < 0 || picture >= NumPictures || addr < picture_base[picture] ||
        addr[5:0] != 0) begin
      check(0, $sformatf("read of %h outside every picture", addr));
      return;
    end
    offset   = addr - picture_base[picture];
    tile_row = int'(offset / (picture_stride[picture] * 64));
    tile_col = int'((offset % (picture_stride[picture] * 64)) / 64);
    low = tile_row >= msb_tile_rows(picture);
    check(
        tile_col < (picture_width[picture] + 15) / 16 &&
          tile_row < msb_tile_rows(picture) + lsb_tile_rows(picture),
        $sformatf("read of tile (%0d, %0d) outside picture %0d", tile_col, tile_row, picture));
    check(tag.low == low, $sformatf("read of tile row %0d tagged as the wrong plane", tile_row));
    check(int'(request.slot) == picture, "request carries the wrong job slot");
    if (low) low_reads++;
    else high_reads++;
    attribute_read(addr, int'(tag.slot), low);
    check(expected_reads.exists(addr) && expected_reads[addr] > 0, $sformatf(
          "tile %h read more often than its fills need", addr));
    if (expected_reads.exists(addr) && expected_reads[addr] > 0) expected_reads[addr]--;
    read_cols.push_back(tile_col);
    read_rings.push_back(int'(tag.slot) / 8);

    // Reads of later stripes are marked and at most half the bursts are in flight
    burst.ahead = tag.ahead;
    read_marked.push_back(burst.ahead);
    if (burst.ahead) begin
      ahead_reads++;
      ahead_flight++;
      if (ahead_flight > ahead_flight_max) ahead_flight_max = ahead_flight;
      check(ahead_flight <= AheadBursts, $sformatf("%0d ahead reads in flight", ahead_flight));
    end
    burst.addr = addr;
    burst.tag  = int'(request.tag);
    burst.due  = cycle + 1 + $urandom % MaxLatency + (low ? low_extra : high_extra);
    burst.beat = 0;
    burst.low  = low;
    bursts.push_back(burst);
  endtask

  // Beat q of a burst is bytes 16q to 16q + 15 of its 64 bytes in the image
  function automatic read_beat_t make_beat(burst_t burst);
    read_beat_t beat;
    int picture;
    int offset;
    picture = int'(burst.addr >> 30) - 1;
    offset  = int'(burst.addr - picture_base[picture]) + 16 * burst.beat;
    for (int index = 0; index < 16; index++) begin
      beat.data[index*8+:8] = picture_image[picture][offset+index];
    end
    beat.beat  = 2'(burst.beat);
    beat.tag   = read_tag_t'(burst.tag);
    beat.error = 1'b0;
    return beat;
  endfunction

  // Ring slot of fill seq, and the held fill of the same layout that owns a column
  function automatic int find_fill(int ring, bit chained, int slot);
    int capacity;
    capacity = chained ? 16 : 8;
    for (int seq = released[ring]; seq < filled[ring]; seq++) begin
      if (sent_cmds[fills[ring][seq].command].chained == chained && seq % capacity == slot) begin
        return seq;
      end
    end
    return -1;
  endfunction

  // Pick a region inside held fills; returns the fill of each column
  function automatic bit pick_region(int cols, int rows, output window_read_t request,
                                     output int owner[32]);
    int ring;
    int seq;
    bit chained;
    int capacity;
    int width;
    int start_col;
    int min_rows;
    int first_ring;
    ring = -1;
    first_ring = $urandom % NumRings;
    for (int step = 0; step < NumRings; step++) begin
      int candidate;
      candidate = (first_ring + step) % NumRings;
      if (ring < 0 && filled[candidate] > released[candidate]) ring = candidate;
    end
    if (ring < 0) return 0;
    if ($urandom % 2 == 0) seq = filled[ring] - 1;
    else seq = released[ring] + int'($urandom % (filled[ring] - released[ring]));
    chained = sent_cmds[fills[ring][seq].command].chained;
    capacity = chained ? 16 : 8;
    width = capacity * 16;
    start_col = (seq % capacity) * 16 + int'($urandom % 16);
    if ($urandom % 2 == 0) start_col = (start_col + width - cols + 1 + int'($urandom % 8)) % width;
    min_rows = 80;
    for (int col = 0; col < cols; col++) begin
      int ring_col;
      int owner_seq;
      ring_col  = (start_col + col) % width;
      owner_seq = find_fill(ring, chained, ring_col / 16);
      if (owner_seq < 0) return 0;
      owner[col] = owner_seq;
      if (sent_cmds[fills[ring][owner_seq].command].num_rows < min_rows) begin
        min_rows = sent_cmds[fills[ring][owner_seq].command].num_rows;
      end
    end
    if (min_rows < rows) return 0;
    request.window = window_id_t'(ring);
    request.chained = chained;
    request.col = 8'(start_col);
    request.row = 7'($urandom % (min_rows - rows + 1));
    return 1;
  endfunction

  task automatic issue_reads();
    window_read_t request;
    int owner[32];
    ime_expect_t ime_item;
    fme_expect_t fme_item;
    ime_read_valid <= 1'b0;
    fme_read_valid <= 1'b0;
    ime_read <= window_read_t'($urandom);
    fme_read <= window_read_t'($urandom);
    if ($urandom % 10 != 0 && pick_region(ImeRegionCols, ImeRegionRows, request, owner)) begin
      int capacity;
      capacity = request.chained ? 256 : 128;
      ime_read_valid <= 1'b1;
      ime_read <= request;
      ime_item.due = cycle + ReadDelay;
      for (int row = 0; row < ImeRegionRows; row++) begin
        for (int col = 0; col < ImeRegionCols; col++) begin
          ime_item.data[row][col] = expect_pixel(
              int'(request.window),
              owner[col],
              int'(request.row) + row,
              (int'(request.col) + col) % capacity % 16
          );
        end
      end
      ime_expects.push_back(ime_item);
      if (!idle) busy_reads++;
    end
    if ($urandom % 10 != 0 && pick_region(FmeRegionCols, FmeRegionRows, request, owner)) begin
      int capacity;
      capacity = request.chained ? 256 : 128;
      fme_read_valid <= 1'b1;
      fme_read <= request;
      fme_item.due = cycle + ReadDelay;
      for (int row = 0; row < FmeRegionRows; row++) begin
        for (int col = 0; col < FmeRegionCols; col++) begin
          fme_item.data[row][col] = expect_pixel(
              int'(request.window),
              owner[col],
              int'(request.row) + row,
              (int'(request.col) + col) % capacity % 16
          );
        end
      end
      fme_expects.push_back(fme_item);
      if (!idle) busy_reads++;
    end
  endtask

  task automatic check_reads();
    if (ime_expects.size() > 0 && ime_expects[0].due == cycle) begin
      check(ime_read_data === ime_expects[0].data, "IME region differs from the picture");
      void'(ime_expects.pop_front());
    end
    if (fme_expects.size() > 0 && fme_expects[0].due == cycle) begin
      check(fme_read_data === fme_expects[0].data, "FME region differs from the picture");
      void'(fme_expects.pop_front());
    end
  endtask

  // Filled pointers only move forward and never past the fills that exist
  task automatic follow_filled();
    for (int ring = 0; ring < NumRings; ring++) begin
      int step;
      step = int'(seq_t'(filled_seq[ring] - seq_t'(filled[ring])));
      if (step != 0) begin
        check(filled[ring] + step <= fills[ring].size(), $sformatf(
              "ring %0d filled pointer %0d passes its %0d fills",
              ring,
              filled[ring] + step,
              fills[ring].size()
              ));
        if (filled[ring] + step <= fills[ring].size()) filled[ring] += step;
      end
    end
  endtask

  // Stripe of the oldest fill not yet released, or -1
  function automatic int oldest_held_stripe();
    int oldest;
    oldest = -1;
    for (int ring = 0; ring < NumRings; ring++) begin
      if (released[ring] < fills[ring].size()) begin
        int stripe;
        stripe = sent_cmds[fills[ring][released[ring]].command].stripe;
        if (oldest < 0 || stripe < oldest) oldest = stripe;
      end
    end
    return oldest;
  endfunction

  // Releases as the searches give them: only the oldest stripe's filled columns
  task automatic release_oldest(int ring);
    int oldest;
    int last;
    oldest = oldest_held_stripe();
    if (filled[ring] == released[ring]) return;
    if (sent_cmds[fills[ring][released[ring]].command].stripe != oldest) return;
    last = released[ring];
    while (last < filled[ring] && sent_cmds[fills[ring][last].command].stripe == oldest) last++;
    released[ring] = released[ring] + 1 + int'($urandom % (last - released[ring]));
    release_valid <= 1'b1;
    release_window <= window_id_t'(ring);
    release_seq <= seq_t'(released[ring]);
  endtask

  task automatic issue_release(bit all);
    int ring;
    release_valid <= 1'b0;
    release_window <= window_id_t'($urandom);
    release_seq <= seq_t'($urandom);
    if (!all && ($urandom % 6 != 0 || hold_releases)) return;
    ring = $urandom % NumRings;
    if (release_in_order) begin
      release_oldest(ring);
      return;
    end
    if (filled[ring] == released[ring]) return;
    if (all) released[ring] = filled[ring];
    else released[ring] += 1 + int'($urandom % (filled[ring] - released[ring]));
    release_valid <= 1'b1;
    release_window <= window_id_t'(ring);
    release_seq <= seq_t'(released[ring]);
  endtask

  // Fake rdma: random latency, bursts interleaved beat by beat, no backpressure
  task automatic drive_beat();
    int eligible[$];
    fill_beat_valid <= 1'b0;
    fill_beat <= read_beat_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    foreach (bursts[index]) begin
      if (bursts[index].due <= cycle) eligible.push_back(index);
    end
    if (eligible.size() == 0) return;
    if (aborting || int'($urandom % 100) < beat_percent) begin
      int pick;
      pick = eligible[$urandom%eligible.size()];
      if (!aborting || beats_in_abort) begin
        fill_beat_valid <= 1'b1;
        fill_beat <= make_beat(bursts[pick]);
      end
      bursts[pick].beat++;
      if (bursts[pick].beat == 4) begin
        if (bursts[pick].ahead && !aborting) ahead_flight--;
        bursts.delete(pick);
      end
    end
  endtask

  task automatic drive_command();
    if (aborting) begin
      window_cmd_valid <= 1'b0;
      return;
    end
    if (window_cmd_valid && !window_cmd_ready) return;
    window_cmd_valid <= 1'b0;
    if (!running || program_next >= program_cmds.size() || $urandom % 4 == 0) return;
    window_cmd_valid <= 1'b1;
    window_cmd <= to_window_cmd(program_cmds[program_next]);
  endtask

  // Everything the testbench does at one clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > MaxCycles) begin
        $display("program %0d of %0d commands, %0d bursts outstanding", program_next,
                 program_cmds.size(), bursts.size());
        for (int ring = 0; ring < NumRings; ring++) begin
          $display("ring %0d: %0d fills, %0d filled, %0d released", ring, fills[ring].size(),
                   filled[ring], released[ring]);
        end
        $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
      end

      // A fill that never completes stops the run here rather than at MaxCycles
      begin
        int total;
        total = 0;
        foreach (filled[ring]) total += filled[ring];
        if ((fill_req_valid && fill_req_ready) || fill_beat_valid || total != filled_total) begin
          progress_cycle = cycle;
        end
        filled_total = total;
      end
      if (cycle - progress_cycle > StallCycles) begin
        $fatal(1, "watchdog: no tile read, beat or filled slot for %0d cycles", StallCycles);
      end
      check_reads();
      if (fill_req_valid && fill_req_ready) begin
        if (aborting) check(0, "tile read issued during abort");
        else accept_request(fill_req);
      end
      fill_req_ready <= always_ready || $urandom % 4 != 0;
      drive_beat();
      if (window_cmd_valid && window_cmd_ready) begin
        accept_command(program_cmds[program_next]);
        program_next++;
      end
      drive_command();
      if (aborting) begin
        release_valid  <= 1'b0;
        ime_read_valid <= 1'b0;
        fme_read_valid <= 1'b0;
      end else begin
        follow_filled();
        issue_release(release_everything);
        issue_reads();
      end
    end
  end

  // Slot completions: which plane wrote last, and each depth. The hits are counted
  // beside the cover points, because Verilator runs no action block of a cover.
  logic complete_deep;
  logic lsb_last;
  logic msb_last;

  assign complete_deep = dut.u_write.desc_q[dut.u_write.write_q.slot].geometry.depth10;
  assign lsb_last = dut.u_write.complete_i && dut.u_write.event_beat_q &&
      dut.u_write.event_low_q;
  assign msb_last = dut.u_write.complete_i && dut.u_write.event_beat_q &&
      !dut.u_write.event_low_q && complete_deep;

  lsb_last_complete :
  cover property (@(posedge clk) disable iff (!rst_n) lsb_last);
  msb_last_complete :
  cover property (@(posedge clk) disable iff (!rst_n) msb_last);
  shallow_complete :
  cover property (@(posedge clk) disable iff (!rst_n) dut.u_write.complete_i && !complete_deep);
  deep_complete :
  cover property (@(posedge clk) disable iff (!rst_n) dut.u_write.complete_i && complete_deep);

  always @(posedge clk) begin
    if (rst_n) begin
      if (lsb_last) lsb_last_hits++;
      if (msb_last) msb_last_hits++;
      if (dut.u_write.complete_i && !complete_deep) depth8_hits++;
      if (dut.u_write.complete_i && complete_deep) depth10_hits++;
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Release every fill and wait until each one is released
  task automatic release_all();
    release_everything = 1;
    forever begin
      bit done;
      done = 1;
      for (int ring = 0; ring < NumRings; ring++) begin
        if (released[ring] != filled[ring]) done = 0;
      end
      if (done) break;
      wait_cycles(1);
    end
    release_everything = 0;
  endtask

  // Release every fill, hold later releases and start an empty program
  task automatic restart_program();
    release_all();
    hold_releases = 1;
    wait_cycles(4);
    read_rings.delete();
    read_marked.delete();
    program_cmds.delete();
    program_next = 0;
  endtask

  // Run a program to its end: release everything and wait for idle
  task automatic finish_program();
    int unsigned missing;
    while (program_next < program_cmds.size()) wait_cycles(1);
    forever begin
      bit done;
      done = 1;
      for (int ring = 0; ring < NumRings; ring++) begin
        if (filled[ring] != fills[ring].size()) done = 0;
      end
      if (done) break;
      wait_cycles(1);
    end
    wait_cycles(20);
    check(idle, "not idle after every fill completed");
    check(bursts.size() == 0, "bursts still outstanding at the end");
    missing = 0;
    foreach (expected_reads[addr]) missing += expected_reads[addr];
    check(missing == 0, $sformatf("%0d tile reads missing", missing));
    check(pending_reads.size() == 0, $sformatf("%0d fills miss a tile read",
                                               pending_reads.size()));
    check_stripe_reads();
  endtask

  task automatic reset_model();
    sent_cmds.delete();
    expected_reads.delete();
    read_cols.delete();
    pending_reads.delete();
    pending_count.delete();
    first_open_command = 0;
    for (int plane = 0; plane < 2; plane++) begin
      stripe_seen[plane].delete();
      stripe_rule[plane].delete();
    end
    ahead_flight = 0;
    for (int ring = 0; ring < NumRings; ring++) begin
      fills[ring].delete();
      filled[ring]   = 0;
      released[ring] = 0;
    end
  endtask

  task automatic run_abort();
    int hold;
    @(negedge clk);
    aborting = 1;
    running = 0;
    abort = 1'b1;
    hold = 4 + $urandom % 30;
    while (hold > 0 || bursts.size() != 0 || fill_beat_valid) begin
      @(negedge clk);
      if (hold > 0) hold--;
    end
    check(idle, "not idle during abort");
    reset_model();
    ime_expects.delete();
    fme_expects.delete();
    abort = 1'b0;
    aborting = 0;
    @(negedge clk);
    check(filled_seq == '0, "filled pointers not cleared by abort");
    check(idle, "not idle after abort");
  endtask

  initial begin
    int seed;
    int jobs;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 30;
    rst_n = 1'b0;
    abort = 1'b0;
    window_cmd_valid = 1'b0;
    fill_req_ready = 1'b0;
    fill_beat_valid = 1'b0;
    release_valid = 1'b0;
    ime_read_valid = 1'b0;
    fme_read_valid = 1'b0;
    cycle = 0;
    progress_cycle = 0;
    filled_total = 0;
    passed = 0;
    failed = 0;
    reported = 0;
    busy_reads = 0;
    tile_reads = 0;
    running = 0;
    aborting = 0;
    always_ready = 0;
    hold_releases = 0;
    release_everything = 0;
    release_in_order = 0;
    first_read_cycle = 0;
    last_read_cycle = 0;
    ahead_flight_max = 0;
    ahead_reads = 0;
    beat_percent = 100;
    depth_mode = 0;
    beats_in_abort = 0;
    high_extra = 0;
    low_extra = 0;
    low_reads = 0;
    high_reads = 0;
    lsb_last_hits = 0;
    msb_last_hits = 0;
    depth8_hits = 0;
    depth10_hits = 0;
    make_pictures();
    make_images();
    reset_model();
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    check(idle, "not idle after reset");

    // Throughput: eight free slots take eight fills of 20 tile rows back to back
    program_cmds.delete();
    program_next = 0;
    program_cmds.push_back('{ring: 0, chained: 0, picture: 1, tile_col0: 0, num_cols: 8,
                           row0: 0, num_rows: 80, stripe: 0, depth10: 0});
    always_ready = 1;
    running = 1;
    finish_program();
    always_ready = 0;
    $display("phase 0: %0d tile reads in %0d cycles", tile_reads,
             last_read_cycle - first_read_cycle + 1);
    check(tile_reads == 160 && last_read_cycle - first_read_cycle == 159, $sformatf(
          "%0d tile reads took %0d cycles", tile_reads, last_read_cycle - first_read_cycle + 1));

    // Priority: stripe 1 fills ring 2 while stripe 0 still has fills for ring 0, and every
    // read of stripe 0 (tile columns 0 to 7) leaves before any of stripe 1 (8 to 15)
    read_cols.delete();
    program_cmds.delete();
    program_next = 0;
    program_cmds.push_back('{ring: 0, chained: 0, picture: 1, tile_col0: 0, num_cols: 8,
                           row0: 0, num_rows: 80, stripe: 1, depth10: 0});
    program_cmds.push_back('{ring: 2, chained: 0, picture: 1, tile_col0: 8, num_cols: 8,
                           row0: 0, num_rows: 80, stripe: 2, depth10: 0});
    always_ready = 1;
    running = 1;
    finish_program();
    always_ready = 0;
    begin
      int first_late;
      int last_early;
      first_late = -1;
      last_early = -1;
      foreach (read_cols[index]) begin
        if (read_cols[index] >= 8 && first_late < 0) first_late = index;
        if (read_cols[index] < 8) last_early = index;
      end
      $display("phase 0b: %0d reads, last of stripe 0 at %0d, first of stripe 1 at %0d",
               read_cols.size(), last_early, first_late);
      check(read_cols.size() == 320 && last_early == 159 && first_late == 160,
            "reads of the older stripe did not all go first");
    end

    // Ahead cap: ring 0 is full and waits for releases, so its stripe stays the oldest
    // while stripe 1 fills ring 2 with 160 ahead reads
    release_all();
    hold_releases = 1;
    wait_cycles(4);
    program_cmds.delete();
    program_next = 0;
    program_cmds.push_back('{ring: 0, chained: 0, picture: 1, tile_col0: 0, num_cols: 12,
                           row0: 0, num_rows: 80, stripe: 3, depth10: 0});
    program_cmds.push_back('{ring: 2, chained: 0, picture: 1, tile_col0: 8, num_cols: 8,
                           row0: 0, num_rows: 80, stripe: 4, depth10: 0});
    ahead_flight_max = 0;
    ahead_reads = 0;
    running = 1;
    while (program_next < program_cmds.size() || filled[2] < fills[2].size()) wait_cycles(1);
    hold_releases = 0;
    finish_program();
    $display("phase 0c: %0d ahead reads, at most %0d in flight", ahead_reads, ahead_flight_max);
    check(ahead_reads == 160 && ahead_flight_max == AheadBursts, $sformatf(
          "%0d ahead reads with at most %0d in flight, expected 160 and %0d",
          ahead_reads,
          ahead_flight_max,
          AheadBursts
          ));

    // Promotion: stripe 6 fills ring 2 ahead while stripe 5 waits for ring 0's slots. Once
    // the releases let stripe 5 start its last fills, stripe 6 is the oldest and its reads
    // after stripe 5's last one are no longer marked (one presented read may be held).
    restart_program();
    program_cmds.push_back('{ring: 0, chained: 0, picture: 1, tile_col0: 0, num_cols: 12,
                           row0: 0, num_rows: 80, stripe: 5, depth10: 0});
    program_cmds.push_back('{ring: 2, chained: 0, picture: 1, tile_col0: 4, num_cols: 8,
                           row0: 0, num_rows: 80, stripe: 6, depth10: 0});
    running = 1;
    while (program_next < program_cmds.size() || read_rings.size() < 160 + 40) wait_cycles(1);
    hold_releases = 0;
    release_everything = 1;
    finish_program();
    release_everything = 0;
    begin
      int last_older;
      int marked_before;
      int marked_after;
      last_older = -1;
      marked_before = 0;
      marked_after = 0;
      foreach (read_rings[index]) if (read_rings[index] == 0) last_older = index;
      foreach (read_rings[index]) begin
        if (read_rings[index] == 2 && read_marked[index]) begin
          if (index < last_older) marked_before++;
          else marked_after++;
        end
      end
      $display("phase 0d: %0d reads, last of stripe 5 at %0d, %0d marked before, %0d after",
               read_rings.size(), last_older, marked_before, marked_after);
      check(read_rings.size() == 400 && marked_before > 0 && marked_after <= 1, $sformatf(
            "promotion: %0d marked reads of stripe 6 before and %0d after stripe 5's last",
            marked_before,
            marked_after
            ));
    end

    // Stripe after next: one-window walks on rings 0, 1 and 2. Stripe 7 waits for
    // releases on ring 0, so stripes 8 and 9 both fill ahead, and every read of stripe 9
    // must come after the last read of stripe 8
    restart_program();
    program_cmds.push_back('{ring: 0, chained: 0, picture: 1, tile_col0: 0, num_cols: 12,
                           row0: 0, num_rows: 80, stripe: 7, depth10: 0});
    program_cmds.push_back('{ring: 1, chained: 0, picture: 1, tile_col0: 2, num_cols: 8,
                           row0: 0, num_rows: 80, stripe: 8, depth10: 0});
    program_cmds.push_back('{ring: 2, chained: 0, picture: 1, tile_col0: 4, num_cols: 8,
                           row0: 0, num_rows: 80, stripe: 9, depth10: 0});
    running = 1;
    while (program_next < program_cmds.size() || filled[1] < 8 || filled[2] < 8) wait_cycles(1);
    hold_releases = 0;
    release_everything = 1;
    finish_program();
    release_everything = 0;
    begin
      int last_next;
      int first_after;
      int count_next;
      int count_after;
      last_next   = -1;
      first_after = -1;
      count_next  = 0;
      count_after = 0;
      foreach (read_rings[index]) begin
        if (read_rings[index] == 1) begin
          last_next = index;
          count_next++;
        end
        if (read_rings[index] == 2) begin
          if (first_after < 0) first_after = index;
          count_after++;
        end
      end
      $display("phase 0e: last read of stripe 8 at %0d, first of stripe 9 at %0d", last_next,
               first_after);
      check(count_next == 160 && count_after == 160 && last_next < first_after, $sformatf(
            "stripe 9 read before stripe 8 was: last of 8 at %0d, first of 9 at %0d",
            last_next,
            first_after
            ));
    end

    // Layout changes of one-stripe jobs, with releases in stripe order as searches give
    // them: one window, three, one chained, three, and one chained, four, two chained.
    // The first two programs use the placements of a literal ring after the chained
    // stripe, the rest the rotation from every pointer value.
    release_all();
    release_in_order   = 1;
    for (int order = 0; order < 10; order++) begin
      int pointer;
      int stripe;
      program_cmds.delete();
      program_next = 0;
      stripe = 10 + 8 * order;
      if (order == 0) begin
        push_stripe_command(0, 0, stripe);
        for (int ring = 1; ring < 4; ring++) push_stripe_command(ring, 0, stripe + 1);
        push_stripe_command(0, 1, stripe + 2);
        for (int ring = 1; ring < 4; ring++) push_stripe_command(ring, 0, stripe + 3);
      end else if (order == 1) begin
        push_stripe_command(0, 1, stripe);
        for (int ring = 2; ring < 6; ring++) push_stripe_command(ring % 4, 0, stripe + 1);
        push_stripe_command(2, 1, stripe + 2);
        push_stripe_command(0, 1, stripe + 2);
      end else if (order < 6) begin
        pointer = order - 2;
        push_rotated_stripe(1, 0, stripe, pointer);
        push_rotated_stripe(3, 0, stripe + 1, pointer);
        push_rotated_stripe(1, 1, stripe + 2, pointer);
        push_rotated_stripe(3, 0, stripe + 3, pointer);
      end else begin
        pointer = order - 6;
        push_rotated_stripe(1, 1, stripe, pointer);
        push_rotated_stripe(4, 0, stripe + 1, pointer);
        push_rotated_stripe(2, 1, stripe + 2, pointer);
      end
      running = 1;
      finish_program();
      release_everything = 1;
      while (oldest_held_stripe() >= 0) wait_cycles(1);
      release_everything = 0;
    end
    release_in_order = 0;
    $display("phase 0f: layout orders done at cycle %0d", cycle);

    // Full program with the beat bus saturated
    make_program(jobs);
    running = 1;
    finish_program();
    $display("phase 1: %0d cycles, %0d tile reads", cycle, tile_reads);

    // Abort in the middle of filling
    make_program(jobs);
    beat_percent = 70;
    running = 1;
    wait_cycles(2000 + $urandom % 4000);
    check(!idle, "idle in the middle of a program");
    run_abort();
    $display("phase 2: abort at cycle %0d", cycle);

    // Normal traffic after the abort
    make_program(jobs);
    running = 1;
    finish_program();
    $display("phase 3: %0d cycles, %0d tile reads, %0d region reads while filling", cycle,
             tile_reads, busy_reads);

    // 10-bit throughput: the LSB reads of eight fills follow their MSB reads without a gap
    release_all();
    wait_cycles(4);
    program_cmds.delete();
    program_next = 0;
    program_cmds.push_back('{ring: 0, chained: 0, picture: 1, tile_col0: 0, num_cols: 8,
                           row0: 0, num_rows: 80, stripe: 0, depth10: 1});
    tile_reads = 0;
    low_reads = 0;
    high_reads = 0;
    always_ready = 1;
    running = 1;
    finish_program();
    always_ready = 0;
    $display("phase 4: %0d tile reads (%0d LSB) in %0d cycles", tile_reads, low_reads,
             last_read_cycle - first_read_cycle + 1);
    check(high_reads == 160 && low_reads == 40 && last_read_cycle - first_read_cycle == 199,
          $sformatf(
          "%0d tile reads with %0d LSB took %0d cycles, expected 200 with 40 in 200",
          tile_reads,
          low_reads,
          last_read_cycle - first_read_cycle + 1
          ));

    // 10-bit programs, first with the LSB bursts late, then with the MSB bursts late
    depth_mode = 1;
    low_extra  = MaxLatency / 2;
    make_program(jobs / 2);
    running = 1;
    finish_program();
    low_extra  = 0;
    high_extra = MaxLatency / 2;
    make_program(jobs / 2);
    running = 1;
    finish_program();
    high_extra = 0;
    $display("phase 5: %0d slots completed on an LSB beat, %0d on an MSB beat", lsb_last_hits,
             msb_last_hits);

    // 8-bit and 10-bit jobs back to back, so that next-job fills change depth in a ring
    depth_mode = 2;
    make_program(jobs);
    running = 1;
    finish_program();
    $display("phase 6: %0d 8-bit and %0d 10-bit slot completions so far", depth8_hits,
             depth10_hits);

    // Windows that start between LSB tile rows, one row offset of each kind
    program_cmds.delete();
    program_next = 0;
    for (int offset = 0; offset < 16; offset++) begin
      command_t command;
      int tile_rows;
      tile_rows = (picture_height[1] - 1) / 16;
      command = random_command(offset % NumRings, 0, 1);
      command.row0 = 16 * int'($urandom % tile_rows) + offset;
      command.num_rows = 16 + $urandom % 65;
      command.stripe = offset;
      command.depth10 = 1;
      program_cmds.push_back(command);
    end
    running = 1;
    finish_program();
    $display("phase 7: row offsets done at cycle %0d", cycle);

    // Windows over every edge and corner of the small picture and of the wide one
    program_cmds.delete();
    program_next = 0;
    program_cmds.push_back('{ring: 0, chained: 0, picture: 0, tile_col0: -3, num_cols: 8,
                           row0: -40, num_rows: 80, stripe: 20, depth10: 1});
    program_cmds.push_back('{ring: 1, chained: 0, picture: 0, tile_col0: -1, num_cols: 4,
                           row0: -3, num_rows: 30, stripe: 21, depth10: 1});
    program_cmds.push_back('{ring: 2, chained: 0, picture: 1, tile_col0: -2, num_cols: 5,
                           row0: -17, num_rows: 50, stripe: 22, depth10: 1});
    program_cmds.push_back('{ring: 3, chained: 0, picture: 1,
                           tile_col0: (picture_width[1] - 1) / 16 - 2, num_cols: 6,
                           row0: picture_height[1] - 30, num_rows: 61, stripe: 23, depth10: 1});
    program_cmds.push_back('{ring: 0, chained: 1, picture: 0, tile_col0: -7, num_cols: 16,
                           row0: 5 - picture_height[0], num_rows: 80, stripe: 24, depth10: 1});
    program_cmds.push_back('{ring: 2, chained: 0, picture: 0, tile_col0: 0, num_cols: 8,
                           row0: picture_height[0] - 2, num_rows: 64, stripe: 25, depth10: 0});
    running = 1;
    finish_program();
    $display("phase 8: edges and corners done at cycle %0d", cycle);

    // Abort with LSB bursts in flight, whose beats still arrive during the abort and must
    // be dropped, then mixed depths again
    depth_mode = 1;
    make_program(jobs);
    running = 1;
    begin
      int low_flight;
      int waited;
      low_flight = 0;
      waited = 0;
      while (low_flight < 4 && waited < 20000) begin
        wait_cycles(1);
        waited++;
        low_flight = 0;
        foreach (bursts[index]) if (bursts[index].low) low_flight++;
      end
      check(low_flight >= 4, "no LSB bursts in flight before the abort");
      check(!idle, "idle in the middle of a 10-bit program");
      beats_in_abort = 1;
      run_abort();
      beats_in_abort = 0;
      $display("phase 9: abort at cycle %0d with %0d LSB bursts in flight", cycle, low_flight);
    end
    depth_mode = 2;
    make_program(jobs / 2);
    running = 1;
    finish_program();
    $display("phase 10: %0d cycles after the abort", cycle);

    $display("cover: %0d LSB-last, %0d MSB-last, %0d 8-bit, %0d 10-bit slot completions",
             lsb_last_hits, msb_last_hits, depth8_hits, depth10_hits);
    check(lsb_last_hits > 0 && msb_last_hits > 0 && depth8_hits > 0 && depth10_hits > 0,
          "a slot completion cover point was not hit");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

endmodule
