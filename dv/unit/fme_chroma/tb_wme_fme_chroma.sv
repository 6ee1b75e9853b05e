// Unit testbench of wme_fme_chroma
module tb_wme_fme_chroma;

  import wme_pkg::*;
  import wme_fme_chroma_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int Groups = 8;
  localparam int GroupSearches = 8;
  localparam int MaxSearches = Groups * GroupSearches;
  localparam int RingPairs = 128;
  localparam int FirstLoad = 20;
  // Timing of the stream as fme runs it: a search is loaded during the previous
  // pass and starts when that pass ends. Select's half best of level L is held from
  // count 8L + 23 on and its final 16x16 vector leaves at count 55
  localparam int LoadAfterStart = 22;
  localparam int HalfBestHeld = 23;
  localparam int FinalAt = 55;
  localparam int GroupGap = 120;
  // Counts at which the engine's outputs are due, from the design description
  localparam int TermAfterIssue = 14;
  localparam int IntTermAt = 18;
  localparam int PredAt = 72;

  // Neighbour order of select's passes
  localparam int NeighbourX[8] = '{-1, 0, 1, -1, 1, -1, 0, 1};
  localparam int NeighbourY[8] = '{-1, -1, -1, 0, 0, 1, 1, 1};

  logic clk;
  logic rst_n;
  logic flush;
  chroma_filter_t filter;
  logic load_valid;
  logic load_buffer;
  chroma_search_t load_data;
  logic read_valid;
  chroma_read_t read_req;
  chroma_region_t read_data;
  logic [1:0] ready;
  logic start;
  logic start_buffer;
  mv_t [NumPartitions-1:0] half_best;
  logic final_valid;
  mv_t final_vec;
  logic term_valid;
  logic term_buffer;
  logic [1:0] term_level;
  logic term_quarter;
  logic [2:0] term_neighbour;
  cost_t [ChromaSlots-1:0] term;
  logic int_valid;
  logic int_buffer;
  logic [1:0] int_level;
  cost_t [ChromaSlots-1:0] int_term;
  logic pred_valid;
  logic pred_buffer;
  chroma_block_t pred;
  logic busy;

  int passed;
  int failed;
  longint cycle;
  bit armed;

  wme_fme_chroma u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .filter_i        (filter),
      .load_valid_i    (load_valid),
      .load_buffer_i   (load_buffer),
      .load_i          (load_data),
      .read_valid_o    (read_valid),
      .read_o          (read_req),
      .read_data_i     (read_data),
      .ready_o         (ready),
      .start_i         (start),
      .start_buffer_i  (start_buffer),
      .half_best_i     (half_best),
      .final_valid_i   (final_valid),
      .final_vec_i     (final_vec),
      .term_valid_o    (term_valid),
      .term_buffer_o   (term_buffer),
      .term_level_o    (term_level),
      .term_quarter_o  (term_quarter),
      .term_neighbour_o(term_neighbour),
      .term_o          (term),
      .int_valid_o     (int_valid),
      .int_buffer_o    (int_buffer),
      .int_level_o     (int_level),
      .int_term_o      (int_term),
      .pred_valid_o    (pred_valid),
      .pred_buffer_o   (pred_buffer),
      .pred_o          (pred),
      .busy_o          (busy)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired");
  end

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Searches of the stream
  // ---------------------------------------------------------------------------

  typedef pair_t window_t[ChromaWindowRows][RingPairs];

  typedef struct {
    chroma_search_t search;
    mv_t half[NumPartitions];
    mv_t final_vec;
    int area_left;
    int area_right;
    int area_top;
    int area_bottom;
    int ring_base;
    int row_base;
    int start_cycle;
    int load_cycle;
    bit buffer;
    int group;
  } plan_t;

  plan_t plans[MaxSearches];
  window_t windows[MaxSearches];
  chroma_filter_t group_filter[Groups];
  int group_kind[Groups];
  int num_searches;

  // Expected outputs by cycle
  typedef struct {
    int search;
    int slot;
    int neighbour;
  } term_event_t;
  term_event_t term_events[longint];
  int int_events[longint][2];
  int pred_events[longint];
  int load_events[longint];
  int start_events[longint];
  int half_events[longint][2];
  int final_events[longint];
  int filter_events[longint];
  int flush_events[longint];
  longint pred_cycle[int];
  bit flush_run;
  bit load_seen[MaxSearches];

  // Cover counts
  int clip_low[2];
  int clip_high[2];
  int clamped_samples;
  int weight_seen[3];
  int shift_zero_searches;
  int bilinear_searches;

  function automatic int floor_div2(int value);
    return (value >= 0) ? value / 2 : -((-value + 1) / 2);
  endfunction

  function automatic int floor_div(int value, int divisor);
    return (value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor);
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic int random_in(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Partition geometry in luma pixels
  function automatic int luma_x0(int part);
    return (part == 4 || part == 6 || part == 8) ? 8 : 0;
  endfunction

  function automatic int luma_y0(int part);
    return (part == 2 || part == 7 || part == 8) ? 8 : 0;
  endfunction

  function automatic int luma_w(int part);
    return (part <= 2) ? 16 : 8;
  endfunction

  function automatic int luma_h(int part);
    return (part == 0 || part == 3 || part == 4) ? 16 : 8;
  endfunction

  function automatic int part_of(int level, int slot);
    return (level == 0) ? 0 : (level == 1) ? 1 + slot : (level == 2) ? 3 + slot : 5 + slot;
  endfunction

  function automatic int slots_of(int level);
    return (level == 0) ? 1 : (level == 3) ? 4 : 2;
  endfunction

  function automatic chroma_filter_t make_filter(int kind);
    chroma_filter_t made;
    int sum;
    case (kind)
      // Reset value: bilinear
      0: begin
        for (int p = 0; p < 8; p++) made.taps[p] = {8'd0, 8'(p), 8'(8 - p), 8'd0};
        made.shift = 3'd3;
      end
      // Unity gain with negative taps
      1: begin
        made.shift = 3'(random_in(2, 6));
        for (int p = 0; p < 8; p++) begin
          int t0, t2, t3;
          t0 = random_in(-8, 4);
          t2 = random_in(0, 1 << made.shift);
          t3 = random_in(-8, 4);
          made.taps[p] = {8'(t3), 8'(t2), 8'((1 << made.shift) - t0 - t2 - t3), 8'(t0)};
        end
      end
      // Any taps: outputs at both clip limits
      2: begin
        made.shift = 3'(random_in(0, 7));
        for (int p = 0; p < 8; p++) made.taps[p] = $urandom;
      end
      // No shift and no rounding
      default: begin
        made.shift = 3'd0;
        for (int p = 0; p < 8; p++) begin
          for (int k = 0; k < 4; k++) made.taps[p][k] = 8'(random_in(-1, 2));
        end
      end
    endcase
    return made;
  endfunction

  // One search, its window and its select feedback
  function automatic void make_search(int index, int group, int load_cycle, int start_cycle);
    plan_t plan;
    chroma_search_t s;
    int slots;
    int width;
    int xa, xb, ya, yb, base16, spare, wy0;
    int max_range_x;
    int limit;
    int range_pick;
    s = '0;
    s.window = window_id_t'(index % 4);
    s.chained = ($urandom_range(3) == 0);
    s.seq_left = seq_t'($urandom);
    slots = s.chained ? 16 : 8;
    width = slots * 16;
    s.bx = block_coord_t'(random_in(0, 40));
    s.by = block_coord_t'(random_in(0, 30));
    s.center.x = mv_comp_t'(random_in(-60, 60));
    s.center.y = mv_comp_t'(random_in(-40, 40));
    max_range_x = (width - 16) / 2;
    if (max_range_x > 127) max_range_x = 127;
    range_pick = $urandom_range(3);
    s.range_x =
        7'((range_pick == 0) ? 0 : (range_pick == 1) ? random_in(0, 4) : random_in(0, max_range_x));
    range_pick = $urandom_range(3);
    s.range_y = 5'((range_pick == 0) ? 0 : (range_pick == 1) ? random_in(0, 3) : random_in(0, 23));

    // Window placement: whole tile columns, rows so that the area's chroma rows lie
    // within the 40 chroma rows
    xa = 16 * int'(s.bx) + int'(s.center.x) - int'(s.range_x);
    xb = 16 * int'(s.bx) + int'(s.center.x) + int'(s.range_x) + 15;
    base16 = 16 * floor_div(xa, 16);
    spare = floor_div(base16 + width - 1 - xb, 16);
    s.win_x0 = pel_coord_t'(base16 - 16 * random_in(0, spare));
    ya = 16 * int'(s.by) + int'(s.center.y) - int'(s.range_y);
    yb = 16 * int'(s.by) + int'(s.center.y) + int'(s.range_y) + 15;
    do begin
      wy0 = ya - random_in(0, 79 - (yb - ya));
    end while (floor_div2(
        yb
    ) - floor_div2(
        wy0
    ) > ChromaWindowRows - 1);
    s.win_y0  = pel_coord_t'(wy0);

    s.depth10 = $urandom_range(1);
    case ($urandom_range(
        4
    ))
      0: s.weight = 0;
      1: s.weight = 16;
      2: s.weight = 63;
      default: s.weight = 6'(random_in(1, 63));
    endcase
    if (s.weight == 0) weight_seen[0]++;
    if (s.weight == 16) weight_seen[1]++;
    if (s.weight == 63) weight_seen[2]++;
    limit = s.depth10 ? 1023 : 255;

    // Integer bests in the range, often at its edges
    for (int part = 0; part < NumPartitions; part++) begin
      int vx, vy;
      case ($urandom_range(
          3
      ))
        0: vx = int'(s.center.x) - int'(s.range_x);
        1: vx = int'(s.center.x) + int'(s.range_x);
        default:
        vx = random_in(int'(s.center.x) - int'(s.range_x), int'(s.center.x) + int'(s.range_x));
      endcase
      case ($urandom_range(
          3
      ))
        0: vy = int'(s.center.y) - int'(s.range_y);
        1: vy = int'(s.center.y) + int'(s.range_y);
        default:
        vy = random_in(int'(s.center.y) - int'(s.range_y), int'(s.center.y) + int'(s.range_y));
      endcase
      s.best[part].x = mv_comp_t'(4 * vx);
      s.best[part].y = mv_comp_t'(4 * vy);
      plan.half[part].x = s.best[part].x + mv_comp_t'(2 * random_in(-1, 1));
      plan.half[part].y = s.best[part].y + mv_comp_t'(2 * random_in(-1, 1));
    end
    plan.final_vec.x = plan.half[0].x + mv_comp_t'(random_in(-1, 1));
    plan.final_vec.y = plan.half[0].y + mv_comp_t'(random_in(-1, 1));
    for (int row = 0; row < 8; row++) begin
      for (int col = 0; col < 8; col++) begin
        s.cur[row][col].cb = pixel_t'(random_in(0, limit));
        s.cur[row][col].cr = pixel_t'(random_in(0, limit));
      end
    end

    // Chroma window area, block-relative, and the ring mapping
    plan.area_left = floor_div2(int'(s.center.x) - int'(s.range_x));
    plan.area_right = floor_div2(int'(s.center.x) + int'(s.range_x) + 15);
    plan.area_top = floor_div2(int'(s.center.y) - int'(s.range_y));
    plan.area_bottom = floor_div2(int'(s.center.y) + int'(s.range_y) + 15);
    plan.ring_base = (int'(s.seq_left) & (slots - 1)) * 8 + (16 * int'(s.bx) - int'(s.win_x0)) / 2;
    plan.row_base = 8 * int'(s.by) - floor_div2(int'(s.win_y0));

    // Samples outside the block's chroma area stay unknown
    for (int row = 0; row < ChromaWindowRows; row++) begin
      for (int col = 0; col < RingPairs; col++) windows[index][row][col] = 'x;
    end
    for (int y = plan.area_top; y <= plan.area_bottom; y++) begin
      for (int x = plan.area_left; x <= plan.area_right; x++) begin
        int row, col;
        row = plan.row_base + y;
        col = (plan.ring_base + x) & (slots * 8 - 1);
        windows[index][row][col].cb = pixel_t'(random_in(0, limit));
        windows[index][row][col].cr = pixel_t'(random_in(0, limit));
      end
    end

    plan.search = s;
    plan.load_cycle = load_cycle;
    plan.start_cycle = start_cycle;
    plan.buffer = index % 2;
    plan.group = group;
    plans[index] = plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Model: the filter straight from its definition
  // ---------------------------------------------------------------------------

  function automatic int window_sample(int index, int x, int y, bit cr);
    plan_t plan;
    int row, col;
    pair_t pair;
    plan = plans[index];
    if (x < plan.area_left || x > plan.area_right || y < plan.area_top || y > plan.area_bottom) begin
      clamped_samples++;
    end
    x = clamp(x, plan.area_left, plan.area_right);
    y = clamp(y, plan.area_top, plan.area_bottom);
    row = plan.row_base + y;
    col = (plan.ring_base + x) & ((plan.search.chained ? 16 : 8) * 8 - 1);
    pair = windows[index][row][col];
    return cr ? int'(pair.cr) : int'(pair.cb);
  endfunction

  function automatic int tap(chroma_filter_t f, int phase, int k);
    return int'($signed(f.taps[phase][k+1]));
  endfunction

  // Chroma sample (x, y), block-relative, of vector q in eighth pel
  function automatic int filtered(int index, chroma_filter_t f, int x, int y, mv_t q, bit cr,
                                  bit count_clips);
    int px, py, ix, iy;
    longint raw[4];
    longint sum;
    int shift;
    int limit;
    int value;
    px = int'(q.x) & 7;
    py = int'(q.y) & 7;
    ix = x + (int'(q.x) >>> 3);
    iy = y + (int'(q.y) >>> 3);
    for (int m = -1; m <= 2; m++) begin
      raw[m+1] = 0;
      for (int k = -1; k <= 2; k++) begin
        raw[m+1] += tap(f, px, k) * window_sample(index, ix + k, iy + m, cr);
      end
    end
    sum = 0;
    for (int m = -1; m <= 2; m++) sum += tap(f, py, m) * raw[m+1];
    shift = int'(f.shift);
    if (shift > 0) sum += longint'(1) << (2 * shift - 1);
    sum   = sum >>> (2 * shift);
    limit = plans[index].search.depth10 ? 1023 : 255;
    if (sum < 0) begin
      value = 0;
      if (count_clips) clip_low[plans[index].search.depth10]++;
    end else if (sum > limit) begin
      value = limit;
      if (count_clips) clip_high[plans[index].search.depth10]++;
    end else begin
      value = int'(sum);
    end
    return value;
  endfunction

  function automatic cost_t chroma_term(int index, int part, mv_t q);
    chroma_filter_t f;
    int sad;
    int weight;
    f   = group_filter[plans[index].group];
    sad = 0;
    for (int w = 0; w < luma_h(part) / 2; w++) begin
      for (int u = 0; u < luma_w(part) / 2; u++) begin
        int x, y;
        pair_t cur;
        x   = luma_x0(part) / 2 + u;
        y   = luma_y0(part) / 2 + w;
        cur = plans[index].search.cur[y][x];
        sad += (filtered(
            index, f, x, y, q, 1'b0, 1'b1
        ) > int'(cur.cb)) ? filtered(
            index, f, x, y, q, 1'b0, 1'b0
        ) - int'(cur.cb) : int'(cur.cb) - filtered(
            index, f, x, y, q, 1'b0, 1'b0
        );
        sad += (filtered(
            index, f, x, y, q, 1'b1, 1'b1
        ) > int'(cur.cr)) ? filtered(
            index, f, x, y, q, 1'b1, 1'b0
        ) - int'(cur.cr) : int'(cur.cr) - filtered(
            index, f, x, y, q, 1'b1, 1'b0
        );
      end
    end
    weight = int'(plans[index].search.weight);
    return cost_t'((weight * sad + 8) >> 4);
  endfunction

  // Candidate of a slot: half pass around the integer best, quarter pass around the
  // half best
  function automatic mv_t candidate(int index, int slot, int part, int neighbour);
    mv_t center;
    mv_t q;
    int  step;
    center = (slot < 4) ? plans[index].search.best[part] : plans[index].half[part];
    step = (slot < 4) ? 2 : 1;
    q.x = center.x + mv_comp_t'(step * NeighbourX[neighbour]);
    q.y = center.y + mv_comp_t'(step * NeighbourY[neighbour]);
    return q;
  endfunction

  // ---------------------------------------------------------------------------
  // Plan of the whole stream
  // ---------------------------------------------------------------------------

  task automatic plan_stream();
    int next_start;
    int index;
    index = 0;
    next_start = FirstLoad + 40;
    for (int group = 0; group < Groups; group++) begin
      int kind;
      kind = (group < 4) ? group : $urandom_range(3);
      group_kind[group] = kind;
      group_filter[group] = make_filter(kind);
      filter_events[next_start-40-10] = group;
      for (int member = 0; member < GroupSearches; member++) begin
        int load_cycle;
        // Groups 5 and 7 leave idle cycles between some passes
        if (member != 0 && (group == 5 || group == 7) && $urandom_range(1) == 1) begin
          next_start += random_in(1, 20);
        end
        load_cycle = (member == 0) ? next_start - 40 : plans[index-1].start_cycle + LoadAfterStart;
        make_search(index, group, load_cycle, next_start);
        if (kind == 0) bilinear_searches++;
        if (group_filter[group].shift == 0) shift_zero_searches++;
        load_events[load_cycle]  = index;
        start_events[next_start] = index;
        for (int level = 0; level < 4; level++) begin
          half_events[next_start+1+8*level+HalfBestHeld] = '{index, level};
        end
        final_events[next_start+1+FinalAt] = index;
        for (int slot = 0; slot < 8; slot++) begin
          for (int neighbour = 0; neighbour < 8; neighbour++) begin
            term_events[next_start+1+8*slot+neighbour+TermAfterIssue] = '{index, slot, neighbour};
          end
        end
        for (int level = 0; level < 4; level++) begin
          int_events[next_start+1+8*level+IntTermAt] = '{index, level};
        end
        pred_events[next_start+1+PredAt] = index;
        index++;
        next_start += 64;
      end
      next_start += GroupGap;
    end
    num_searches = index;

    // With +flush, groups 3 and 6 are flushed during a pass or a fetch, and every
    // event of theirs from then on is dropped
    if (flush_run) begin
      for (int group = 3; group < Groups; group += 3) begin
        int first;
        longint at;
        first = group * GroupSearches;
        at = longint'(plans[first+4].start_cycle + random_in(0, 80));
        flush_events[at] = group;
        drop_after(group, at);
      end
    end
  endtask

  task automatic drop_after(int group, longint at);
    longint keys[$];
    keys = {};
    foreach (load_events[cycle_at]) if (cycle_at >= at) keys.push_back(cycle_at);
    foreach (keys[i]) if (plans[load_events[keys[i]]].group == group) load_events.delete(keys[i]);
    keys = {};
    foreach (start_events[cycle_at]) if (cycle_at >= at) keys.push_back(cycle_at);
    foreach (keys[i]) if (plans[start_events[keys[i]]].group == group) start_events.delete(keys[i]);
    keys = {};
    foreach (half_events[cycle_at]) if (cycle_at >= at) keys.push_back(cycle_at);
    foreach (keys[i]) begin
      if (plans[half_events[keys[i]][0]].group == group) half_events.delete(keys[i]);
    end
    keys = {};
    foreach (final_events[cycle_at]) if (cycle_at >= at) keys.push_back(cycle_at);
    foreach (keys[i]) if (plans[final_events[keys[i]]].group == group) final_events.delete(keys[i]);
    keys = {};
    foreach (term_events[cycle_at]) if (cycle_at > at) keys.push_back(cycle_at);
    foreach (keys[i]) begin
      if (plans[term_events[keys[i]].search].group == group) term_events.delete(keys[i]);
    end
    keys = {};
    foreach (int_events[cycle_at]) if (cycle_at > at) keys.push_back(cycle_at);
    foreach (keys[i]) begin
      if (plans[int_events[keys[i]][0]].group == group) int_events.delete(keys[i]);
    end
    keys = {};
    foreach (pred_events[cycle_at]) if (cycle_at > at) keys.push_back(cycle_at);
    foreach (keys[i]) if (plans[pred_events[keys[i]]].group == group) pred_events.delete(keys[i]);
  endtask

  // ---------------------------------------------------------------------------
  // Drivers, at the falling edge
  // ---------------------------------------------------------------------------

  window_t port_window[4];
  chroma_region_t read_pipe[2];

  always @(negedge clk) begin
    if (armed) begin
      load_valid <= 1'b0;
      start <= 1'b0;
      final_valid <= 1'b0;
      flush <= flush_events.exists(cycle);
      if (filter_events.exists(cycle)) begin
        check(!busy, "filter changed while the engine is busy");
        filter <= group_filter[filter_events[cycle]];
      end
      if (load_events.exists(cycle)) begin
        int index;
        index = load_events[cycle];
        port_window[index%4] = windows[index];
        load_seen[index] = 1'b1;
        load_valid  <= 1'b1;
        load_buffer <= plans[index].buffer;
        load_data   <= plans[index].search;
      end
      if (start_events.exists(cycle)) begin
        int index;
        index = start_events[cycle];
        start <= 1'b1;
        start_buffer <= plans[index].buffer;
        check(ready[plans[index].buffer], $sformatf("search %0d: chroma not fetched at start", index
              ));
      end
      if (half_events.exists(cycle)) begin
        int index, level;
        index = half_events[cycle][0];
        level = half_events[cycle][1];
        for (int slot = 0; slot < slots_of(level); slot++) begin
          half_best[part_of(level, slot)] <= plans[index].half[part_of(level, slot)];
        end
      end
      if (final_events.exists(cycle)) begin
        final_valid <= 1'b1;
        final_vec   <= plans[final_events[cycle]].final_vec;
      end
    end
  end

  // Chroma copy: two cycles from request to data, rows and pair columns of the ring
  always @(posedge clk) begin
    chroma_region_t region;
    region = 'x;
    if (armed && read_valid) begin
      int ring;
      ring = read_req.chained ? 128 : 64;
      check(int'(read_req.row) <= ChromaWindowRows - ChromaRegionRows && int'(read_req.col) < ring,
            $sformatf("read at row %0d column %0d", read_req.row, read_req.col));
      for (int row = 0; row < ChromaRegionRows; row++) begin
        for (int col = 0; col < ChromaRegionCols; col++) begin
          if (int'(read_req.row) + row < ChromaWindowRows) begin
            region[row][col] = port_window[read_req.window][read_req.row+row][(read_req.col+col)%ring];
          end
        end
      end
    end
    read_pipe[0] <= region;
    read_pipe[1] <= read_pipe[0];
  end

  assign read_data = read_pipe[1];

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  int reads_seen;
  always @(posedge clk) if (armed && read_valid) reads_seen++;

  // Every valid output stays low while the engine is in reset
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      check(read_valid === 1'b0 && term_valid === 1'b0 && int_valid === 1'b0 &&
              pred_valid === 1'b0 && busy === 1'b0,
            $sformatf("in reset: read %b term %b integer %b prediction %b busy %b", read_valid,
                      term_valid, int_valid, pred_valid, busy));
    end
  end

  always @(posedge clk) begin
    if (armed) begin
      if (term_events.exists(cycle)) begin
        term_event_t event_now;
        int level;
        event_now = term_events[cycle];
        level = event_now.slot % 4;
        check(
            term_valid === 1'b1 && term_level === 2'(level) &&
              term_quarter === 1'(event_now.slot / 4) &&
              term_neighbour === 3'(event_now.neighbour) &&
              term_buffer === plans[event_now.search].buffer,
            $sformatf(
            "search %0d slot %0d neighbour %0d: term valid %b tags %0d/%0d/%0d",
            event_now.search,
            event_now.slot,
            event_now.neighbour,
            term_valid,
            term_level,
            term_quarter,
            term_neighbour
            ));
        for (int slot = 0; slot < ChromaSlots; slot++) begin
          cost_t expected;
          expected = '0;
          if (slot < slots_of(level)) begin
            int part;
            part = part_of(level, slot);
            expected = chroma_term(
              event_now.search,
              part,
              candidate(
                event_now.search, event_now.slot, part, event_now.neighbour)
            );
          end
          check(term[slot] === expected, $sformatf(
                "search %0d slot %0d neighbour %0d partition slot %0d: term %0d, expected %0d",
                event_now.search,
                event_now.slot,
                event_now.neighbour,
                slot,
                term[slot],
                expected
                ));
        end
        term_events.delete(cycle);
      end else begin
        check(term_valid === 1'b0, "term with none expected");
      end

      if (int_events.exists(cycle)) begin
        int index, level;
        index = int_events[cycle][0];
        level = int_events[cycle][1];
        check(int_valid === 1'b1 && int_level === 2'(level) && int_buffer === plans[index].buffer,
              $sformatf("search %0d level %0d: integer term valid %b", index, level, int_valid));
        for (int slot = 0; slot < ChromaSlots; slot++) begin
          cost_t expected;
          expected = '0;
          if (slot < slots_of(level)) begin
            expected = chroma_term(index, part_of(level, slot),
                                   plans[index].search.best[part_of(level, slot)]);
          end
          check(int_term[slot] === expected, $sformatf(
                "search %0d level %0d slot %0d: integer term %0d, expected %0d",
                index,
                level,
                slot,
                int_term[slot],
                expected
                ));
        end
        int_events.delete(cycle);
      end else begin
        check(int_valid === 1'b0, "integer term with none expected");
      end

      if (pred_events.exists(cycle)) begin
        int index;
        chroma_block_t expected;
        index = pred_events[cycle];
        for (int y = 0; y < 8; y++) begin
          for (int x = 0; x < 8; x++) begin
            if (plans[index].search.weight == 0) begin
              expected[y][x] = '0;
            end else begin
              expected[y][x].cb = pixel_t'(filtered(index, group_filter[plans[index].group], x, y,
                                                    plans[index].final_vec, 1'b0, 1'b0));
              expected[y][x].cr = pixel_t'(filtered(index, group_filter[plans[index].group], x, y,
                                                    plans[index].final_vec, 1'b1, 1'b0));
            end
          end
        end
        check(pred_valid === 1'b1 && pred_buffer === plans[index].buffer, $sformatf(
              "search %0d: prediction valid %b", index, pred_valid));
        check(pred === expected, $sformatf("search %0d: prediction mismatch", index));
        pred_cycle[index] = cycle;
        pred_events.delete(cycle);
      end else begin
        check(pred_valid === 1'b0, "prediction with none expected");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  // Reads of a load: cycles 3 to 23 after it, up to a flush
  function automatic int reads_of(int index);
    longint first;
    longint last;
    if (plans[index].search.weight == 0 || !load_seen[index]) return 0;
    first = longint'(plans[index].load_cycle + 3);
    last  = longint'(plans[index].load_cycle + 23);
    foreach (flush_events[at]) if (at >= plans[index].load_cycle && at < last) last = at;
    return (last >= first) ? int'(last - first + 1) : 0;
  endfunction

  function automatic void check_end();
    int chroma_reads;
    int apart;
    int back_to_back;
    chroma_reads = 0;
    for (int index = 0; index < num_searches; index++) chroma_reads += reads_of(index);
    check(term_events.size() == 0 && int_events.size() == 0 && pred_events.size() == 0, $sformatf(
          "%0d terms, %0d integer terms and %0d predictions never came",
          term_events.size(),
          int_events.size(),
          pred_events.size()
          ));
    check(reads_seen == chroma_reads, $sformatf(
          "%0d reads, expected %0d (21 per chroma search)", reads_seen, chroma_reads));
    // Searches of a group finish as far apart as they start, one pass at full rate
    apart = 0;
    back_to_back = 0;
    for (int index = 1; index < num_searches; index++) begin
      if (plans[index].group == plans[index-1].group && pred_cycle.exists(
              index
          ) && pred_cycle.exists(
              index - 1
          )) begin
        int started;
        started = plans[index].start_cycle - plans[index-1].start_cycle;
        check(pred_cycle[index] - pred_cycle[index-1] == longint'(started), $sformatf(
              "searches %0d and %0d start %0d cycles apart and finish %0d apart",
              index - 1,
              index,
              started,
              pred_cycle[index] - pred_cycle[index-1]
              ));
        apart++;
        if (started == 64) back_to_back++;
      end
    end
    check(back_to_back >= 30, $sformatf(
          "only %0d searches finished 64 cycles after the one before", back_to_back));
    for (int depth = 0; depth < 2; depth++) begin
      check(clip_low[depth] > 0 && clip_high[depth] > 0, $sformatf(
            "depth %0d: %0d samples clipped low, %0d high",
            depth ? 10 : 8,
            clip_low[depth],
            clip_high[depth]
            ));
    end
    check(clamped_samples > 0, "no sample taken from the edge of the area");
    check(weight_seen[0] > 0 && weight_seen[1] > 0 && weight_seen[2] > 0,
          "weights 0, 16 and 63 not all seen");
    check(shift_zero_searches > 0 && bilinear_searches > 0,
          "no search with shift zero or with the bilinear filter");
    if (flush_run) check(flush_events.size() == 2, "flushes not planned");
    $display("%0d searches, %0d clamped model samples, clips at 8 bits %0d/%0d, at 10 bits %0d/%0d",
             num_searches, clamped_samples, clip_low[0], clip_high[0], clip_low[1], clip_high[1]);
  endfunction

  initial begin
    longint last;
    passed = 0;
    failed = 0;
    cycle = 0;
    armed = 1'b0;
    reads_seen = 0;
    flush = 1'b0;
    flush_run = $test$plusargs("flush");
    load_valid = 1'b0;
    load_buffer = 1'b0;
    load_data = '0;
    start = 1'b0;
    start_buffer = 1'b0;
    half_best = '0;
    final_valid = 1'b0;
    final_vec = '0;
    filter = make_filter(0);
    plan_stream();
    // Reset falls after the first edge so that it is seen from any start state
    $assertoff;
    rst_n = 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    $asserton;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    armed = 1'b1;
    last  = 0;
    foreach (pred_events[at]) if (at > last) last = at;
    wait (cycle > last + 10);
    check(!busy, "engine busy after the last search");
    check_end();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wme_fme_chroma failed");
    $finish;
  end

endmodule
