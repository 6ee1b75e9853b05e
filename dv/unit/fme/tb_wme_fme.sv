// Unit testbench of wme_fme
module tb_wme_fme;

  import wme_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int PicWidth = 88;
  localparam int PicHeight = 56;
  localparam int BlocksX = (PicWidth + 15) / 16;
  localparam int BlocksY = (PicHeight + 15) / 16;
  localparam int WindowRows = 80;

  logic clk;
  logic rst_n;
  job_entry_t [JobSlots-1:0] job_table;
  engine_cfg_t engine_cfg;
  logic in_valid;
  logic in_ready;
  ime_result_t in_data;
  logic read_valid;
  window_read_t read_req;
  fme_region_t read_data;
  fme_region_t read_pipe;
  logic release_valid;
  window_id_t release_window;
  seq_t release_seq;
  logic out_valid;
  logic out_ready;
  fme_result_t out_data;
  logic abort;
  logic idle;

  int passed;
  int accepted;
  bit armed;
  int failed;
  longint cycle;
  int ready_percent;

  // Ring mapping of the search last accepted on each window
  typedef struct {
    bit chained;
    int seq_left;
    int win_x0;
    int win_y0;
    int area_left;
    int area_right;
    int area_top;
    int area_bottom;
    bit depth10;
  } ring_map_t;
  ring_map_t ring_map[4];
  ring_map_t pending_map[$];

  fme_result_t expected[$];
  ime_result_t sent_inputs[$];
  ring_map_t sent_maps[$];
  int expected_release[$];
  longint handshake_cycles[$];

  wme_fme u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .job_table_i        (job_table),
      .engine_cfg_i       (engine_cfg),
      .ime_result_valid_i (in_valid),
      .ime_result_ready_o (in_ready),
      .ime_result_i       (in_data),
      .window_read_valid_o(read_valid),
      .window_read_o      (read_req),
      .window_read_data_i (read_data),
      .release_valid_o    (release_valid),
      .release_window_o   (release_window),
      .release_seq_o      (release_seq),
      .result_valid_o     (out_valid),
      .result_ready_i     (out_ready),
      .result_o           (out_data),
      .abort_i            (abort),
      .idle_o             (idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired");
  end

  // Name of the running sequence, for the messages
  string current_run = "reset";

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s: %s", current_run, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, written from the Fractional refinement section
  // ---------------------------------------------------------------------------

  class fme_model;
    // One picture per depth; a search reads the one of its own depth
    int pic[2][PicHeight][PicWidth];
    bit depth10;
    int clips[2][2];
    logic [7:0] cost_table[64];
    bit trace;
    // Tap c[k] sits at index k + 3
    int taps[8];
    int shift;
    int length;
    int lambda;
    bit frac_on;
    int hraw_memo[longint];
    int even_memo[longint];

    function void clear_memo();
      hraw_memo.delete();
      even_memo.delete();
    endfunction

    function int clampi(int value, int low, int high);
      return (value < low) ? low : (value > high) ? high : value;
    endfunction

    function int pic_px(bit depth, int x, int y);
      return pic[depth][clampi(y, 0, PicHeight-1)][clampi(x, 0, PicWidth-1)];
    endfunction

    function int ref_px(int x, int y);
      return pic_px(depth10, x, y);
    endfunction

    function int max_sample();
      return depth10 ? 1023 : 255;
    endfunction

    function bit tap_used(int k);
      return (k >= -(length / 2 - 1)) && (k <= length / 2);
    endfunction

    // Clip by the depth of the search, counting the samples clipped at each limit
    function int clip(int value);
      if (value < 0) clips[depth10][0]++;
      if (value > max_sample()) clips[depth10][1]++;
      return clampi(value, 0, max_sample());
    endfunction

    function int hraw(int x, int y);
      longint key;
      int sum;
      key = (longint'(x) << 32) ^ longint'(y & 32'hffff);
      if (hraw_memo.exists(key)) return hraw_memo[key];
      sum = 0;
      for (int k = -3; k <= 4; k++) if (tap_used(k)) sum += taps[k+3] * ref_px(x + k, y);
      hraw_memo[key] = sum;
      return sum;
    endfunction

    function int round_shift(longint value, int bits);
      if (bits == 0) return int'(value);
      return int'((value + (longint'(1) << (bits - 1))) >>> bits);
    endfunction

    // Sample at half-pel position (hx / 2, hy / 2)
    function int even_sample(int hx, int hy);
      longint key;
      int x;
      int y;
      int value;
      key = (longint'(hx) << 32) ^ longint'(hy & 32'hffff);
      if (even_memo.exists(key)) return even_memo[key];
      x = hx >>> 1;
      y = hy >>> 1;
      if ((hx & 1) == 0 && (hy & 1) == 0) begin
        value = ref_px(x, y);
      end else if ((hy & 1) == 0) begin
        value = clip(round_shift(hraw(x, y), shift));
      end else if ((hx & 1) == 0) begin
        int sum;
        sum = 0;
        for (int k = -3; k <= 4; k++) if (tap_used(k)) sum += taps[k+3] * ref_px(x, y + k);
        value = clip(round_shift(sum, shift));
      end else begin
        longint sum;
        sum = 0;
        for (int m = -3; m <= 4; m++) if (tap_used(m)) sum += longint'(taps[m+3]) * hraw(x, y + m);
        value = clip(round_shift(sum, 2 * shift));
      end
      even_memo[key] = value;
      return value;
    endfunction

    // Sample at quarter-pel position (a / 4, b / 4)
    function int quarter_sample(int a, int b);
      bit odd_a;
      bit odd_b;
      odd_a = (a & 1) != 0;
      odd_b = (b & 1) != 0;
      if (!odd_a && !odd_b) return even_sample(a >>> 1, b >>> 1);
      if (odd_a && !odd_b)
        return (even_sample((a - 1) >>> 1, b >>> 1) + even_sample((a + 1) >>> 1, b >>> 1) + 1) >> 1;
      if (!odd_a && odd_b)
        return (even_sample(a >>> 1, (b - 1) >>> 1) + even_sample(a >>> 1, (b + 1) >>> 1) + 1) >> 1;
      return (even_sample(
          (a - 1) >>> 1, (b - 1) >>> 1
      ) + even_sample(
          (a + 1) >>> 1, (b + 1) >>> 1
      ) + 1) >> 1;
    endfunction

    function int part_x(int p);
      return (p == 4 || p == 6 || p == 8) ? 8 : 0;
    endfunction
    function int part_y(int p);
      return (p == 2 || p == 7 || p == 8) ? 8 : 0;
    endfunction
    function int part_w(int p);
      return (p <= 2) ? 16 : 8;
    endfunction
    function int part_h(int p);
      return (p == 0 || p == 3 || p == 4) ? 16 : 8;
    endfunction

    function int mv_cost(int qx, int qy, mv_t p);
      int dx;
      int dy;
      dx = qx - int'(p.x);
      dy = qy - int'(p.y);
      if (dx < 0) dx = -dx;
      if (dy < 0) dy = -dy;
      if (dx > 63) dx = 63;
      if (dy > 63) dy = 63;
      return ((lambda * int'(cost_table[dx])) % (1 << 20) +
              (lambda * int'(cost_table[dy])) % (1 << 20) + 8) >> 4;
    endfunction

    function int part_sad(int p, int x0, int y0, int qx, int qy, block_t cur);
      int sad;
      sad = 0;
      for (int w = part_y(p); w < part_y(p) + part_h(p); w++) begin
        for (int u = part_x(p); u < part_x(p) + part_w(p); u++) begin
          int d;
          d = int'(cur[w][u]) - quarter_sample(4 * (x0 + u) + qx, 4 * (y0 + w) + qy);
          sad += (d < 0) ? -d : d;
        end
      end
      return sad;
    endfunction

    // Every integer sample of the candidate inside the window area
    function bit candidate_used(int p, int x0, int y0, int qx, int qy, ring_map_t area);
      int ix;
      int iy;
      int low_x;
      int high_x;
      int low_y;
      int high_y;
      int margin_length;
      ix = qx >>> 2;
      iy = qy >>> 2;
      low_x = x0 + part_x(p) + ix;
      high_x = low_x + part_w(p) - 1;
      low_y = y0 + part_y(p) + iy;
      high_y = low_y + part_h(p) - 1;
      // Lengths below 2 keep the margins of length 2
      margin_length = (length < 2) ? 2 : length;
      if ((qx & 3) != 0) begin
        low_x -= margin_length / 2 - 1;
        high_x += margin_length / 2;
      end
      if ((qy & 3) != 0) begin
        low_y -= margin_length / 2 - 1;
        high_y += margin_length / 2;
      end
      return low_x >= area.area_left && high_x <= area.area_right && low_y >= area.area_top &&
          high_y <= area.area_bottom;
    endfunction

    // Key order: cost, |x| + |y|, y, x
    function bit key_less(int cost_a, int x_a, int y_a, int cost_b, int x_b, int y_b);
      int mag_a;
      int mag_b;
      mag_a = ((x_a < 0) ? -x_a : x_a) + ((y_a < 0) ? -y_a : y_a);
      mag_b = ((x_b < 0) ? -x_b : x_b) + ((y_b < 0) ? -y_b : y_b);
      if (cost_a != cost_b) return cost_a < cost_b;
      if (mag_a != mag_b) return mag_a < mag_b;
      if (y_a != y_b) return y_a < y_b;
      return x_a < x_b;
    endfunction

    function fme_result_t model(ime_result_t r, ring_map_t area);
      fme_result_t e;
      int x0;
      int y0;
      depth10 = r.search.depth10;
      hraw_memo.delete();
      even_memo.delete();
      x0 = 16 * int'(r.search.bx);
      y0 = 16 * int'(r.search.by);
      e.search = r.search;
      e.cost_pred = r.cost_pred;
      e.cur = r.cur;
      for (int p = 0; p < 9; p++) begin
        int bx;
        int by;
        int bc;
        bx = int'(r.best[p].x);
        by = int'(r.best[p].y);
        bc = int'(r.cost[p]);
        if (frac_on) begin
          for (int pass = 0; pass < 2; pass++) begin
            int step;
            int cx;
            int cy;
            step = (pass == 0) ? 2 : 1;
            cx   = bx;
            cy   = by;
            for (int ny = -1; ny <= 1; ny++) begin
              for (int nx = -1; nx <= 1; nx++) begin
                int qx;
                int qy;
                int cost;
                if (nx == 0 && ny == 0) continue;
                qx = cx + step * nx;
                qy = cy + step * ny;
                if (!candidate_used(p, x0, y0, qx, qy, area)) continue;
                cost = part_sad(p, x0, y0, qx, qy, r.cur) + mv_cost(qx, qy, r.cost_pred);
                if (trace)
                  $display("  partition %0d pass %0d (%0d,%0d) cost %0d", p, pass, qx, qy, cost);
                if (key_less(cost, qx, qy, bc, bx, by)) begin
                  bx = qx;
                  by = qy;
                  bc = cost;
                end
              end
            end
          end
        end
        e.best[p].x = mv_comp_t'(bx);
        e.best[p].y = mv_comp_t'(by);
        e.cost[p]   = cost_t'(bc);
      end
      for (int w = 0; w < 16; w++) begin
        for (int u = 0; u < 16; u++) begin
          e.pred[w][u] = pixel_t
              '(quarter_sample(4 * (x0 + u) + int'(e.best[0].x), 4 * (y0 + w) + int'(e.best[0].y)));
        end
      end
      return e;
    endfunction
  endclass

  fme_model ref_model;
  bit plane_check;

  // ---------------------------------------------------------------------------
  // Window port: 24x4 regions in ring coordinates, two cycles late; pixels
  // outside the search's window area come back unknown, except in the runs that
  // check the filter rows, which see the flat picture everywhere
  // ---------------------------------------------------------------------------

  function automatic fme_region_t region(window_read_t req);
    fme_region_t data;
    ring_map_t map;
    int ring_cols;
    int start;
    map = ring_map[req.window];
    ring_cols = map.chained ? 256 : 128;
    start = (map.seq_left % (ring_cols / 16)) * 16;
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 24; col++) begin
        int offset;
        int x;
        int y;
        offset = ((int'(req.col) + col - start) % ring_cols + ring_cols) % ring_cols;
        x = map.win_x0 + offset;
        while (x >= map.area_left - 16 + ring_cols) x -= ring_cols;
        while (x < map.area_left - 16) x += ring_cols;
        y = map.win_y0 + int'(req.row) + row;
        if (!plane_check &&
            (x < map.area_left || x > map.area_right || y < map.area_top || y > map.area_bottom))
          data[row][col] = 'x;
        else data[row][col] = pixel_t'(ref_model.pic_px(map.depth10, x, y));
      end
    end
    return data;
  endfunction

  always @(posedge clk) begin
    read_data <= read_pipe;
    if (armed && read_valid) begin
      read_pipe <= region(read_req);
      check(int'(read_req.row) + 3 < WindowRows, "window read below the window");
    end else begin
      read_pipe <= 'x;
    end
  end

  // Candidates of a mismatching search as the model sees them. The filter and
  // lambda are the current ones, which still match within a job.
  function automatic void trace_search(ime_result_t r, ring_map_t area);
    $display("trace of block (%0d,%0d), area x %0d to %0d, y %0d to %0d", r.search.bx, r.search.by,
             area.area_left, area.area_right, area.area_top, area.area_bottom);
    for (int p = 0; p < 9; p++) begin
      $display("  partition %0d integer best (%0d,%0d) cost %0d", p, r.best[p].x, r.best[p].y,
               r.cost[p]);
    end
    ref_model.trace = 1'b1;
    void'(ref_model.model(r, area));
    ref_model.trace = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // Inputs are driven at the falling edge and counted here at the rising one
  always @(posedge clk) begin
    if (armed && !abort && in_valid && in_ready) begin
      ring_map[in_data.search.window] = pending_map.pop_front();
      accepted++;
    end
  end

  always @(posedge clk) out_ready <= ($urandom_range(99) < ready_percent);

  always @(posedge clk) begin
    if (armed && !abort && out_valid && out_ready) begin
      handshake_cycles.push_back(cycle);
      if (expected.size() == 0) begin
        check(1'b0, "result with none expected");
      end else begin
        fme_result_t e;
        ime_result_t r_in;
        ring_map_t   m_in;
        e = expected.pop_front();
        r_in = sent_inputs.pop_front();
        m_in = sent_maps.pop_front();
        if (out_data.best !== e.best) trace_search(r_in, m_in);
        check(out_data.search === e.search && out_data.cost_pred === e.cost_pred,
              "search fields mismatch");
        for (int p = 0; p < 9; p++) begin
          check(out_data.best[p] === e.best[p] && out_data.cost[p] === e.cost[p], $sformatf(
                "block (%0d,%0d) partition %0d: vector (%0d,%0d) cost %0d, expected (%0d,%0d) %0d",
                e.search.bx,
                e.search.by,
                p,
                out_data.best[p].x,
                out_data.best[p].y,
                out_data.cost[p],
                e.best[p].x,
                e.best[p].y,
                e.cost[p]
                ));
        end
        check(out_data.cur === e.cur, "current block mismatch");
        check(out_data.pred === e.pred, $sformatf(
              "prediction mismatch at (%0d,%0d)", e.best[0].x, e.best[0].y));
      end
    end
  end

  always @(posedge clk) begin
    if (armed && !abort && release_valid) begin
      if (expected_release.size() == 0) begin
        check(1'b0, "release with none expected");
      end else begin
        int e;
        e = expected_release.pop_front();
        check({release_window, release_seq} === e[17:0], $sformatf(
              "release %0d/%0d expected %0d/%0d", release_window, release_seq, e[17:16], e[15:0]));
      end
    end
  end

  // Rows leaving the filter in a run on a flat picture: every sample of an enabled
  // row must be the model's sample of that picture
  int plane_expected[3];
  int plane_checked[3];

  function automatic void check_sample(int plane, pixel_t sample);
    if ($isunknown(sample)) return;
    plane_checked[plane]++;
    check(int'(sample) == plane_expected[plane], $sformatf(
          "plane %0d sample %0d, expected %0d", plane, sample, plane_expected[plane]));
  endfunction

  always @(posedge clk) begin
    if (armed && plane_check && u_dut.u_filter.row_write_o) begin
      for (int row = 0; row < 4; row++) begin
        if (u_dut.u_filter.row_enable_o[row]) begin
          for (int col = 0; col < 9; col++) check_sample(0, u_dut.u_filter.hor_rows_o[row][col]);
        end
        if (u_dut.u_filter.ver_enable_o[row]) begin
          for (int col = 0; col < 10; col++) check_sample(1, u_dut.u_filter.ver_rows_o[row][col]);
        end
      end
    end
    if (armed && plane_check && u_dut.u_filter.dia_write_o) begin
      for (int row = 0; row < 4; row++) begin
        if (u_dut.u_filter.dia_enable_o[row]) begin
          for (int col = 0; col < 9; col++) check_sample(2, u_dut.u_filter.dia_rows_o[row][col]);
        end
      end
    end
  end

  // Cover points: searches of each depth, and rows of each depth clipped at each
  // limit, counted so that the end of the test can require every one
  int depth_seen[2];
  int row_clips[2][2];
  int dia_clips[2][2];

  // The coverage build runs no action block of a cover property, so the counts come
  // from a process of their own and the covers stay for the simulator's report
  for (genvar depth = 0; depth < 2; depth++) begin : gen_depth_covers
    searches_of_depth :
    cover property (@(posedge clk) armed && !abort && in_valid && in_ready &&
        in_data.search.depth10 == 1'(depth));
    row_clip_low :
    cover property (@(posedge clk) armed && u_dut.u_filter.row_write_o &&
        u_dut.u_filter.stage3_tag_q.depth10 == 1'(depth) && u_dut.u_filter.row_clip_low);
    row_clip_high :
    cover property (@(posedge clk) armed && u_dut.u_filter.row_write_o &&
        u_dut.u_filter.stage3_tag_q.depth10 == 1'(depth) && u_dut.u_filter.row_clip_high);
    diagonal_clip_low :
    cover property (@(posedge clk) armed && u_dut.u_filter.dia_write_o &&
        u_dut.u_filter.stage5_tag_q.depth10 == 1'(depth) && u_dut.u_filter.dia_clip_low);
    diagonal_clip_high :
    cover property (@(posedge clk) armed && u_dut.u_filter.dia_write_o &&
        u_dut.u_filter.stage5_tag_q.depth10 == 1'(depth) && u_dut.u_filter.dia_clip_high);
  end

  always @(posedge clk) begin
    for (int depth = 0; depth < 2; depth++) begin
      if (armed && !abort && in_valid && in_ready && in_data.search.depth10 == 1'(depth)) begin
        depth_seen[depth]++;
      end
      if (armed && u_dut.u_filter.row_write_o &&
          u_dut.u_filter.stage3_tag_q.depth10 == 1'(depth)) begin
        if (u_dut.u_filter.row_clip_low) row_clips[depth][0]++;
        if (u_dut.u_filter.row_clip_high) row_clips[depth][1]++;
      end
      if (armed && u_dut.u_filter.dia_write_o &&
          u_dut.u_filter.stage5_tag_q.depth10 == 1'(depth)) begin
        if (u_dut.u_filter.dia_clip_low) dia_clips[depth][0]++;
        if (u_dut.u_filter.dia_clip_high) dia_clips[depth][1]++;
      end
    end
  end

  function automatic void check_covers();
    for (int depth = 0; depth < 2; depth++) begin
      check(depth_seen[depth] > 0, $sformatf("no search of depth %0d", depth ? 10 : 8));
      for (int high = 0; high < 2; high++) begin
        check(row_clips[depth][high] > 0 && dia_clips[depth][high] > 0, $sformatf(
              "%0d-bit searches: no clip at %s (rows %0d, diagonal %0d)", depth ? 10 : 8,
              high ? "the top" : "zero", row_clips[depth][high], dia_clips[depth][high]));
        check(ref_model.clips[depth][high] > 0, $sformatf(
              "%0d-bit model: no clip at %s", depth ? 10 : 8, high ? "the top" : "zero"));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  typedef enum {
    ContentRandom,
    ContentSmooth,
    ContentFlat,
    ContentContrast,
    ContentEdge
  } content_e;

  typedef enum {
    VectorsNear,
    VectorsEdge
  } vectors_e;

  int search_count;
  int pred_spread;
  slot_t job_slot;
  bit job_depth10;

  task automatic set_filter(int t0, int t1, int t2, int t3, int t4, int t5, int t6, int t7, int s,
                            int n);
    int values[8];
    values = '{t0, t1, t2, t3, t4, t5, t6, t7};
    for (int i = 0; i < 8; i++) begin
      engine_cfg.taps[i] = 8'(values[i]);
      ref_model.taps[i]  = values[i];
    end
    engine_cfg.filter_shift = 4'(s);
    engine_cfg.filter_length = 4'(n);
    ref_model.shift = s;
    ref_model.length = n;
  endtask

  // Content of the picture of one depth; a flat picture can be given its level
  task automatic set_content(content_e content, bit depth10 = 1'b0, int flat_level = -1);
    int level;
    if (!depth10) begin
      level = (flat_level < 0) ? $urandom_range(255) : flat_level;
      for (int y = 0; y < PicHeight; y++) begin
        for (int x = 0; x < PicWidth; x++) begin
          case (content)
            ContentRandom: ref_model.pic[0][y][x] = int'(8'($urandom()));
            ContentSmooth:
            ref_model.pic[0][y][x] = ref_model.clampi(128 + ((x * 7 + y * 3) % 64) - 32 +
                                                      (x * y) % 17 + $urandom_range(6), 0, 255);
            ContentFlat: ref_model.pic[0][y][x] = level;
            ContentEdge: ref_model.pic[0][y][x] = ((x / 4 + y / 4) % 2 != 0) ? 255 : 0;
            default: ref_model.pic[0][y][x] = ($urandom_range(1) != 0) ? 255 : 0;
          endcase
        end
      end
    end else begin
      level = (flat_level < 0) ? $urandom_range(1023) : flat_level;
      for (int y = 0; y < PicHeight; y++) begin
        for (int x = 0; x < PicWidth; x++) begin
          case (content)
            ContentRandom: ref_model.pic[1][y][x] = $urandom_range(1023);
            ContentSmooth:
            ref_model.pic[1][y][x] = ref_model.clampi(512 + 4 * (((x * 7 + y * 3) % 64) - 32 +
                                                      (x * y) % 17) + $urandom_range(24), 0, 1023);
            ContentFlat: ref_model.pic[1][y][x] = level;
            ContentEdge: ref_model.pic[1][y][x] = ((x / 4 + y / 4) % 2 != 0) ? 1023 : 0;
            default: ref_model.pic[1][y][x] = ($urandom_range(1) != 0) ? 1023 : 0;
          endcase
        end
      end
    end
  endtask

  task automatic new_job(bit frac, int lambda_value, int range_x, int range_y);
    job_slot = slot_t'($urandom());
    ref_model.lambda = lambda_value;
    ref_model.frac_on = frac;
    job_table[job_slot].job.lambda = LambdaWidth'(lambda_value);
    job_table[job_slot].job.frac_enable = frac;
    job_table[job_slot].job.range_x = 7'(range_x);
    job_table[job_slot].job.range_y = 5'(range_y);
    for (int i = 0; i < 64; i++) begin
      engine_cfg.cost_table[i] = 8'($urandom_range(40));
      ref_model.cost_table[i]  = engine_cfg.cost_table[i];
    end
  endtask

  // One search: window area, integer bests inside the range, the current block
  // taken near a fractional vector, integer costs from the model
  function automatic ime_result_t make_search(vectors_e vectors, bit first, bit last,
                                              output ring_map_t map, input content_e content);
    ime_result_t r;
    int range_x;
    int range_y;
    int cx;
    int cy;
    int x0;
    int y0;
    int tx;
    int ty;
    int ring_cols;
    range_x = int'(job_table[job_slot].job.range_x);
    range_y = int'(job_table[job_slot].job.range_y);
    r = '0;
    r.search.slot = job_slot;
    r.search.search = search_id_t'($urandom());
    r.search.bx = block_coord_t'($urandom_range(BlocksX - 1));
    r.search.by = block_coord_t'($urandom_range(BlocksY - 1));
    x0 = 16 * int'(r.search.bx);
    y0 = 16 * int'(r.search.by);
    cx = $urandom_range(12) - 6;
    cy = $urandom_range(8) - 4;
    r.search.center.x = mv_comp_t'(cx);
    r.search.center.y = mv_comp_t'(cy);
    r.search.window = window_id_t'(search_count % 4);
    r.search.chained = (range_x > 40) || ($urandom_range(3) == 0);
    r.search.seq_left = seq_t'($urandom());
    r.search.release_valid = $urandom_range(1);
    r.search.release_seq = seq_t'($urandom());
    r.search.bi_pair = $urandom_range(1);
    r.search.block_index = 16'($urandom());
    r.search.row_end = $urandom_range(1);
    r.search.rows_done = block_coord_t'($urandom());
    r.search.first = first;
    r.search.last = last;
    r.search.depth10 = job_depth10;
    job_table[job_slot].job.depth10 = job_depth10;
    ref_model.depth10 = job_depth10;
    map.depth10 = job_depth10;
    map.chained = r.search.chained;
    map.seq_left = int'(r.search.seq_left);
    map.area_left = x0 + cx - range_x;
    map.area_right = x0 + cx + range_x + 15;
    map.area_top = y0 + cy - range_y;
    map.area_bottom = y0 + cy + range_y + 15;
    ring_cols = map.chained ? 256 : 128;
    map.win_x0 = map.area_left - $urandom_range(ring_cols - (map.area_right - map.area_left + 1));
    // The area often touches the top or bottom window row, so that reads of
    // the filter margin are clamped
    case ($urandom_range(
        2
    ))
      0: map.win_y0 = map.area_top;
      1: map.win_y0 = map.area_bottom + 1 - WindowRows;
      default:
      map.win_y0 = map.area_top - $urandom_range(WindowRows - (map.area_bottom - map.area_top + 1));
    endcase
    r.search.win_x0 = pel_coord_t'(map.win_x0);
    r.search.win_y0 = pel_coord_t'(map.win_y0);

    // Current block near a fractional vector
    tx = 4 * (cx + $urandom_range(2 * range_x) - range_x) + $urandom_range(6) - 3;
    ty = 4 * (cy + $urandom_range(2 * range_y) - range_y) + $urandom_range(6) - 3;
    ref_model.clear_memo();
    for (int w = 0; w < 16; w++) begin
      for (int u = 0; u < 16; u++) begin
        int value;
        value = ref_model.quarter_sample(4 * (x0 + u) + tx, 4 * (y0 + w) + ty);
        if (content != ContentFlat) begin
          value = ref_model.clampi(value + $urandom_range(6) - 3, 0, ref_model.max_sample());
        end
        r.cur[w][u] = pixel_t'(value);
      end
    end
    r.cost_pred.x = mv_comp_t'(tx + $urandom_range(2 * pred_spread) - pred_spread);
    r.cost_pred.y = mv_comp_t'(ty + $urandom_range(2 * pred_spread) - pred_spread);

    for (int p = 0; p < 9; p++) begin
      int vx;
      int vy;
      int cost;
      if (vectors == VectorsEdge) begin
        vx = ($urandom_range(1) != 0) ? cx - range_x : cx + range_x;
        vy = ($urandom_range(1) != 0) ? cy - range_y : cy + range_y;
        if ($urandom_range(3) == 0) vx = cx + $urandom_range(2 * range_x) - range_x;
        if ($urandom_range(3) == 0) vy = cy + $urandom_range(2 * range_y) - range_y;
      end else begin
        vx = ref_model.clampi(((tx + 2) >>> 2) + $urandom_range(2) - 1, cx - range_x, cx + range_x);
        vy = ref_model.clampi(((ty + 2) >>> 2) + $urandom_range(2) - 1, cy - range_y, cy + range_y);
      end
      r.best[p].x = mv_comp_t'(4 * vx);
      r.best[p].y = mv_comp_t'(4 * vy);
      cost = ref_model.part_sad(p, x0, y0, 4 * vx, 4 * vy, r.cur) +
          ref_model.mv_cost(4 * vx, 4 * vy, r.cost_pred);
      if ($urandom_range(7) == 0) cost += $urandom_range(40);
      r.cost[p] = cost_t'(cost);
    end
    return r;
  endfunction

  task automatic send(ime_result_t r, ring_map_t map, int gap_percent);
    int count_before;
    while ($urandom_range(99) < gap_percent) @(negedge clk);
    pending_map.push_back(map);
    count_before = accepted;
    in_data = r;
    in_valid = 1'b1;
    do @(negedge clk); while (accepted == count_before);
    in_valid = 1'b0;
    in_data  = 'x;
    expected.push_back(ref_model.model(r, map));
    sent_inputs.push_back(r);
    sent_maps.push_back(map);
    if (r.search.release_valid)
      expected_release.push_back({14'd0, r.search.window, r.search.release_seq});
    search_count++;
  endtask

  task automatic wait_drain(string name);
    int guard;
    guard = 0;
    while ((expected.size() != 0 || !idle) && guard < 40000) begin
      @(negedge clk);
      guard++;
    end
    check(expected.size() == 0, $sformatf("%s: %0d results missing", name, expected.size()));
    check(expected_release.size() == 0, $sformatf("%s: releases missing", name));
    check(idle === 1'b1, $sformatf("%s: not idle after the last result", name));
  endtask

  task automatic run(string name, content_e content, vectors_e vectors, int searches,
                     int gap_percent, int ready);
    set_content(content);
    run_searches(name, content, vectors, searches, gap_percent, ready);
  endtask

  // Searches of one job; the last one closes the job unless told otherwise
  task automatic send_searches(vectors_e vectors, int searches, content_e content,
                               int gap_percent, bit close = 1'b1);
    for (int s = 0; s < searches; s++) begin
      ime_result_t r;
      ring_map_t   map;
      r = make_search(vectors, s == 0, close && s == searches - 1, map, content);
      send(r, map, gap_percent);
    end
  endtask

  // The next slot takes a copy of the current job with another lambda
  function automatic void next_job(int lambda);
    job_table[slot_t'(job_slot+1)] = job_table[job_slot];
    job_slot = slot_t'(job_slot + 1);
    ref_model.lambda = lambda;
    job_table[job_slot].job.lambda = LambdaWidth'(ref_model.lambda);
  endfunction

  // Results every 64 cycles, and all of them
  function automatic void check_spacing(string prefix, int count, string count_message);
    for (int i = 2; i < handshake_cycles.size(); i++) begin
      check(handshake_cycles[i] - handshake_cycles[i-1] == 64, $sformatf(
            "%sresults %0d and %0d are %0d cycles apart", prefix, i - 1, i,
            handshake_cycles[i] - handshake_cycles[i-1]));
    end
    check(handshake_cycles.size() == count, count_message);
  endfunction

  task automatic run_searches(string name, content_e content, vectors_e vectors, int searches,
                              int gap_percent, int ready);
    current_run = name;
    ready_percent = ready;
    send_searches(vectors, searches, content, gap_percent);
    wait_drain(name);
  endtask

  // A second job follows without a drain; only the slot and lambda change, as
  // the cost table and filter must hold still while the block is busy
  task automatic run_two_jobs();
    current_run = "job change";
    set_content(ContentSmooth);
    ready_percent = 100;
    pred_spread   = 0;
    for (int job = 0; job < 6; job++) begin
      if (job != 0) next_job((job % 2 == 0) ? 0 : 4000 + $urandom_range(95));
      send_searches(VectorsNear, 4, ContentSmooth, 0);
    end
    wait_drain("job change");
    pred_spread = 20;
  endtask

  // Back to back at full rate: results must leave every 64 cycles
  task automatic run_rate(int searches);
    current_run = "rate";
    ready_percent = 100;
    handshake_cycles.delete();
    set_content(ContentSmooth);
    fork
      send_searches(VectorsNear, searches, ContentSmooth, 0);
    join
    wait_drain("rate");
    check_spacing("", searches, "rate: result count");
  endtask

  // Back to back across job changes with a new lambda each time: no drain at the
  // boundary, so results still leave every 64 cycles
  task automatic run_rate_jobs(int jobs, int searches);
    current_run = "rate across jobs";
    ready_percent = 100;
    handshake_cycles.delete();
    set_content(ContentSmooth);
    for (int job = 0; job < jobs; job++) begin
      if (job != 0) next_job((job % 2 == 0) ? $urandom_range(30) : 3000 + $urandom_range(1095));
      send_searches(VectorsNear, searches, ContentSmooth, 0);
    end
    wait_drain("rate across jobs");
    check_spacing("across jobs, ", jobs * searches, "rate across jobs: result count");
  endtask

  // Abort in the middle of a stream, then a fresh job
  task automatic run_abort();
    current_run = "abort";
    set_content(ContentRandom);
    ready_percent = 50;
    fork
      send_searches(VectorsNear, 6, ContentRandom, 0, 1'b0);
      begin
        repeat (150 + $urandom_range(60)) @(negedge clk);
      end
    join_any
    disable fork;
    in_valid = 1'b0;
    abort = 1'b1;
    @(negedge clk);
    expected.delete();
    expected_release.delete();
    pending_map.delete();
    repeat (4) @(negedge clk);
    abort = 1'b0;
    @(negedge clk);
    check(idle === 1'b1, "not idle after abort");
    new_job(1'b1, $urandom_range(64), 8, 6);
    run("after abort", ContentRandom, VectorsNear, 4, 0, 80);
  endtask

  // Largest filter sums on a flat picture, eight equal taps. The rows leaving the
  // filter are checked sample by sample besides the results.
  task automatic run_extreme(string name, bit depth10, int level, int tap, int s, int searches);
    set_filter(tap, tap, tap, tap, tap, tap, tap, tap, s, 8);
    new_job(1'b1, $urandom_range(30), 8, 6);
    job_depth10 = depth10;
    set_content(ContentFlat, depth10, level);
    ref_model.depth10 = depth10;
    ref_model.clear_memo();
    plane_expected[0] = ref_model.even_sample(2 * 40 + 1, 2 * 28);
    plane_expected[1] = ref_model.even_sample(2 * 40, 2 * 28 + 1);
    plane_expected[2] = ref_model.even_sample(2 * 40 + 1, 2 * 28 + 1);
    plane_checked = '{0, 0, 0};
    plane_check = 1'b1;
    run_searches(name, ContentFlat, VectorsNear, searches, 0, 100);
    plane_check = 1'b0;
    check(plane_checked[0] > 0 && plane_checked[1] > 0 && plane_checked[2] > 0, $sformatf(
          "%s: filter rows not seen (%0d %0d %0d)", name, plane_checked[0], plane_checked[1],
          plane_checked[2]));
    job_depth10 = 1'b0;
  endtask

  // Jobs of alternating depth back to back at full rate. Each search must be clipped
  // by its own depth while the rows of the job before are still in the filter, and
  // results must still leave every 64 cycles.
  task automatic run_rate_depths(string name, bit first_depth10, int jobs, int searches,
                                 content_e content);
    current_run = name;
    ready_percent = 100;
    handshake_cycles.delete();
    set_content(content, 1'b0);
    set_content(content, 1'b1);
    for (int job = 0; job < jobs; job++) begin
      if (job != 0) next_job($urandom_range(40));
      job_depth10 = first_depth10 ^ job[0];
      send_searches(VectorsNear, searches, content, 0);
    end
    wait_drain(name);
    check_spacing({name, ": "}, jobs * searches, $sformatf("%s: result count", name));
    job_depth10 = 1'b0;
  endtask

  // One run of 10-bit searches
  task automatic run_ten(string name, content_e content, vectors_e vectors, int searches,
                         int gap_percent, int ready);
    job_depth10 = 1'b1;
    set_content(content, 1'b1);
    run_searches(name, content, vectors, searches, gap_percent, ready);
    job_depth10 = 1'b0;
  endtask

  // Filter of a run; a negative length keeps the filter already set
  typedef struct {
    int taps[8];
    int shift;
    int length;
  } filter_t;

  localparam filter_t KeepFilter = '{'{0, 0, 0, 0, 0, 0, 0, 0}, 0, -1};
  localparam filter_t SixTap = '{'{0, 1, -5, 20, 20, -5, 1, 0}, 5, 6};
  localparam filter_t EightTap = '{'{-1, 4, -11, 40, 40, -11, 4, -1}, 6, 8};
  localparam filter_t Clipping = '{'{-9, 21, -52, 104, 104, -52, 21, -9}, 7, 8};

  // A job and its searches. Lambda is drawn from 0 to `lambda` when `draw` is set.
  typedef struct {
    string name;
    filter_t filter;
    bit frac;
    bit draw;
    int lambda;
    int range_x;
    int range_y;
    content_e content;
    vectors_e vectors;
    int searches;
    int gap_percent;
    int ready;
    bit ten;
  } fme_run_t;

  typedef fme_run_t fme_run_list_t[];

  task automatic run_list(fme_run_list_t runs);
    foreach (runs[n]) begin
      filter_t filter = runs[n].filter;
      if (filter.length >= 0) begin
        set_filter(filter.taps[0], filter.taps[1], filter.taps[2], filter.taps[3], filter.taps[4],
                   filter.taps[5], filter.taps[6], filter.taps[7], filter.shift, filter.length);
      end
      new_job(runs[n].frac, runs[n].draw ? $urandom_range(runs[n].lambda) : runs[n].lambda,
              runs[n].range_x, runs[n].range_y);
      if (runs[n].ten) begin
        run_ten(runs[n].name, runs[n].content, runs[n].vectors, runs[n].searches,
                runs[n].gap_percent, runs[n].ready);
      end else begin
        run(runs[n].name, runs[n].content, runs[n].vectors, runs[n].searches,
            runs[n].gap_percent, runs[n].ready);
      end
    end
  endtask

  // The lists are returned by functions rather than held in initialized variables,
  // because an initialized variable shifts the random seeds of the processes after it.
  // Columns: name, filter, frac, draw, lambda, range x and y, content, vectors, searches,
  // gap and ready percents, 10-bit.

  // Lengths 0 and 1 use no tap, so every half sample is zero
  function automatic fme_run_list_t short_filter_runs();
    return '{
      '{"length one", '{EightTap.taps, 3, 1}, 1, 1, 30, 8, 8, ContentSmooth, VectorsNear, 8, 0,
        100, 0},
      '{"length zero near", '{EightTap.taps, 0, 0}, 1, 1, 30, 6, 4, ContentRandom, VectorsNear,
        8, 0, 100, 0},
      '{"length zero edge", KeepFilter, 1, 1, 30, 6, 4, ContentRandom, VectorsEdge, 8, 0, 100, 0}
    };
  endfunction

  function automatic fme_run_list_t filter_runs();
    return '{
      // H.264 six-tap
      '{"six-tap", SixTap, 1, 1, 30, 16, 12, ContentSmooth, VectorsNear, 10, 20, 70, 0},
      '{"six-tap random", KeepFilter, 1, 1, 200, 24, 16, ContentRandom, VectorsNear, 6, 0, 100,
        0},

      // HEVC eight-tap half-pel
      '{"eight-tap", EightTap, 1, 1, 30, 12, 8, ContentSmooth, VectorsNear, 10, 10, 60, 0},

      // Bilinear; the taps outside the length must count as zero
      '{"bilinear", '{'{77, -50, 33, 32, 32, 90, -128, 127}, 6, 2}, 1, 1, 30, 8, 8,
        ContentSmooth, VectorsNear, 8, 10, 80, 0},

      // Lengths above 8 keep every tap but widen the window-area margins
      '{"length twelve", '{EightTap.taps, 6, 12}, 1, 1, 30, 12, 8, ContentSmooth, VectorsEdge,
        8, 0, 100, 0},
      '{"length fifteen", '{SixTap.taps, 5, 15}, 1, 1, 30, 8, 6, ContentSmooth, VectorsNear, 6,
        0, 100, 0},

      // Negative taps and clipping at both ends
      '{"clipping", Clipping, 1, 1, 30, 10, 8, ContentContrast, VectorsNear, 8, 0, 100, 0},

      // Integer bests on the window-area edge, small and large ranges
      '{"edge small", SixTap, 1, 1, 30, 2, 1, ContentSmooth, VectorsEdge, 8, 0, 100, 0},
      '{"edge large", EightTap, 1, 1, 30, 44, 20, ContentSmooth, VectorsEdge, 8, 0, 100, 0},
      '{"edge zero range", KeepFilter, 1, 1, 30, 0, 0, ContentRandom, VectorsEdge, 4, 0, 100, 0},

      // Flat content: every cost ties, the key decides
      '{"flat", KeepFilter, 1, 0, 0, 8, 8, ContentFlat, VectorsNear, 6, 0, 100, 0},
      '{"flat with vector cost", KeepFilter, 1, 0, 25, 8, 8, ContentFlat, VectorsEdge, 6, 0, 100,
        0},

      // Fractional search off
      '{"frac off", KeepFilter, 0, 1, 100, 12, 8, ContentRandom, VectorsNear, 6, 20, 70, 0}
    };
  endfunction

  function automatic fme_run_list_t ten_bit_runs();
    return '{
      // 10-bit searches with the filters above
      '{"ten-bit eight-tap", EightTap, 1, 1, 30, 12, 8, ContentSmooth, VectorsNear, 8, 10, 70,
        1},
      '{"ten-bit random", KeepFilter, 1, 1, 200, 24, 16, ContentRandom, VectorsNear, 6, 0, 100,
        1},
      '{"ten-bit edge large", KeepFilter, 1, 1, 30, 44, 20, ContentSmooth, VectorsEdge, 6, 0,
        100, 1},
      '{"ten-bit clipping", Clipping, 1, 1, 30, 10, 8, ContentContrast, VectorsNear, 8, 0, 100,
        1},

      // Bars of four columns: with the reset filter the 8-bit edge 0, 0, 255, 255, 255,
      // 255 gives 287, which must clip to 255, and 10-bit samples above 255 must stay
      '{"eight-bit bars", SixTap, 1, 1, 30, 8, 6, ContentEdge, VectorsNear, 6, 0, 100, 0},
      '{"ten-bit bars", KeepFilter, 1, 1, 30, 8, 6, ContentEdge, VectorsNear, 6, 0, 100, 1}
    };
  endfunction

  // Largest taps on contrast, 10-bit
  function automatic fme_run_list_t contrast_runs();
    return '{
      '{"taps of 127, contrast", '{'{127, 127, 127, 127, 127, 127, 127, 127}, 10, 8}, 1, 1, 30,
        10, 8, ContentContrast, VectorsNear, 4, 0, 100, 1},
      '{"taps of -128 and 127, contrast", '{'{-128, 127, -128, 127, 127, -128, 127, -128}, 9, 8},
        1, 1, 30, 10, 8, ContentContrast, VectorsNear, 4, 0, 100, 1}
    };
  endfunction

  // 10-bit searches, the largest filter sums, and depths back to back
  task automatic run_depths();
    run_list(ten_bit_runs());

    // Largest taps on samples of 1023 (and 255): the exact sums reach 21 bits with
    // sign horizontally and 32 with the rounding term diagonally
    run_extreme("taps of 127", 1'b1, 1023, 127, 10, 3);
    check(plane_expected[0] == 1015, $sformatf("model gives %0d for H, not 1015",
                                               plane_expected[0]));
    run_extreme("taps of 127 clipped", 1'b1, 1023, 127, 9, 3);
    run_extreme("taps of -128", 1'b1, 1023, -128, 10, 3);
    run_extreme("taps of -128, shift 11", 1'b1, 1023, -128, 11, 3);
    run_extreme("taps of -128, shift 15", 1'b1, 1023, -128, 15, 3);
    run_extreme("eight-bit taps of 127", 1'b0, 255, 127, 8, 3);
    run_list(contrast_runs());

    // Depths back to back in both orders
    set_filter(0, 1, -5, 20, 20, -5, 1, 0, 5, 6);
    new_job(1'b1, $urandom_range(30), 16, 8);
    run_rate_depths("ten then eight", 1'b1, 6, 2, ContentEdge);
    set_filter(-9, 21, -52, 104, 104, -52, 21, -9, 7, 8);
    new_job(1'b1, $urandom_range(30), 12, 8);
    run_rate_depths("eight then ten", 1'b0, 8, 1, ContentContrast);
  endtask

  initial begin
    passed = 0;
    ref_model = new();
    accepted = 0;
    armed = 1'b0;
    failed = 0;
    cycle = 0;
    search_count = 0;
    job_depth10 = 1'b0;
    plane_check = 1'b0;
    pred_spread = 20;
    ready_percent = 100;
    in_valid = 1'b0;
    in_data = '0;
    abort = 1'b0;
    job_table = '0;
    engine_cfg = '0;
    read_pipe = 'x;
    // Reset falls after the first edge so that it is seen from any start state;
    // the checks wait for it because the state before it is arbitrary
    $assertoff;
    rst_n = 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    $asserton;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    armed = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);

    // Only the depth sequences, which still meet every cover point
    if ($test$plusargs("depth_only")) begin
      run_depths();
      check_covers();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_wme_fme failed");
      $finish;
    end

    if ($test$plusargs("short_filter")) begin
      run_list(short_filter_runs());
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_wme_fme failed");
      $finish;
    end

    run_list(filter_runs());

    // Job change without a drain
    new_job(1'b1, 0, 12, 8);
    run_two_jobs();

    // Throughput
    set_filter(0, 1, -5, 20, 20, -5, 1, 0, 5, 6);
    new_job(1'b1, $urandom_range(30), 16, 8);
    run_rate(12);
    new_job(1'b1, $urandom_range(30), 16, 8);
    run_rate_jobs(4, 3);

    // Abort
    new_job(1'b1, $urandom_range(30), 16, 8);
    run_abort();

    run_depths();
    check_covers();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wme_fme failed");
    $finish;
  end

endmodule
