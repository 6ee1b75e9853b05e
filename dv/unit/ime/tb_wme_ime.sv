// Unit testbench of the integer motion estimation engine
module tb_wme_ime;

  import wme_pkg::*;

  localparam int unsigned WindowCols = 128;
  localparam int unsigned PicRows = 80;
  localparam int unsigned PicCols = 1024;
  localparam int unsigned MaxRings = 2;
  localparam int unsigned MaxSearches = 128;
  localparam int unsigned PhaseCycleLimit = 400000;
  localparam int unsigned NoiseBits = 2048;
  // 16x16 SAD of white against black at 10 bits
  localparam int unsigned LargestSad = 256 * 1023;

  // Picture content and current block choices
  typedef enum int {
    ContentRandom,
    ContentFlat,
    ContentPeriodic,
    ContentGradient,
    ContentWhite,
    ContentBlack
  } content_e;

  typedef enum int {
    BlockRandom,
    BlockCopy,
    BlockCopyEdge,
    BlockFlat,
    BlockWhite,
    BlockBlack
  } block_mode_e;

  typedef enum int {
    PredRandom,
    PredCorners,
    PredNone,
    PredSome,
    PredMirror
  } pred_mode_e;

  typedef enum int {
    TableRandom,
    TableZero,
    TableFull,
    TableFirstOnly
  } table_mode_e;

  typedef struct {
    string       name;
    int          searches;
    int          rings;
    bit          chained;
    int          fills;
    int          x0_tiles;
    int          seq_base[MaxRings];
    content_e    content;
    block_mode_e block_mode;
    pred_mode_e  pred_mode;
    table_mode_e table_mode;
    int          jobs;
    int          range_x;             // fixed job ranges when positive, random otherwise
    int          range_y;
    int          refine_x;
    int          refine_y;
    int          lambda;              // fixed lambda when not negative
    bit          distinct_lambda;     // each job's random lambda differs from the last
    int          center_limit;
    int          cur_new_percent;
    int          cmd_percent;
    int          block_percent;
    int          ready_percent;
    int          hold_cycles;         // no result ready in the first cycles of the phase
    int          fill_percent;
    bit          prefill;
    bit          back_to_back;
    bit          abort;
    bit          agg_stall;           // agg not ready in random stretches
    bit          depth10;             // 10-bit samples, zero-extended 8-bit ones otherwise
  } phase_t;

  typedef struct packed {
    window_id_t window;
    logic chained;
    logic [7:0] col;
    logic [6:0] row;
  } read_t;

  typedef struct {
    ime_cmd_t cmd;
    ime_result_t expected;
    int ring;
    int job;
    int left;
    int right;
    int pred_count;
    int region_reads;
    read_t pred_reads[$];
    read_t region_reads_list[$];
    sad_beat_t beats[$];
  } search_rec_t;

  typedef struct {
    int slot;
    int range_x;
    int range_y;
    int refine_x;
    int refine_y;
    int lambda;
  } job_rec_t;

  // DUT ports
  logic clk;
  logic rst_n;
  job_entry_t [JobSlots-1:0] job_table;
  engine_cfg_t engine_cfg;
  logic cmd_valid;
  logic cmd_ready;
  ime_cmd_t cmd;
  logic block_valid;
  logic block_ready;
  block_t block;
  seq_t [NumWindows-1:0] filled_seq;
  logic window_read_valid;
  window_read_t window_read;
  ime_region_t window_read_data;
  logic result_valid;
  logic result_ready;
  ime_result_t result;
  logic done_valid;
  search_t done;
  logic sad_valid;
  sad_beat_t sad;
  logic agg_ready;
  logic array_busy;
  logic abort;
  logic idle;

  wme_ime dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_table_i(job_table),
      .engine_cfg_i(engine_cfg),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i(cmd),
      .block_valid_i(block_valid),
      .block_ready_o(block_ready),
      .block_i(block),
      .filled_seq_i(filled_seq),
      .window_read_valid_o(window_read_valid),
      .window_read_o(window_read),
      .window_read_data_i(window_read_data),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o(result),
      .done_valid_o(done_valid),
      .done_o(done),
      .sad_valid_o(sad_valid),
      .sad_o(sad),
      .agg_ready_i(agg_ready),
      .array_busy_o(array_busy),
      .abort_i(abort),
      .idle_o(idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Test state
  int passed;
  int failed;
  longint cycle;
  phase_t phase;
  job_rec_t jobs[4];
  search_rec_t searches[MaxSearches];
  int search_count;
  block_t blocks[$];
  pixel_t pic[MaxRings][PicRows][PicCols];
  pixel_t window_mem[NumWindows][PicRows][WindowCols];
  int ring_window[MaxRings];
  int ring_capacity[MaxRings];
  int ring_x0[MaxRings];
  int ring_y0[MaxRings];
  int ring_by[MaxRings];
  int ring_bx[MaxRings];
  int ring_last_left[MaxRings];
  int ring_filled[MaxRings];
  bit fill_pending[MaxRings];
  bit phase_active;
  int cmd_next;
  int block_next;
  int result_next;
  int done_next;
  read_t read_log[$];
  longint read_cycle_log[$];
  int cost_ties;
  int magnitude_ties;
  int vertical_ties;
  int edge_bests;
  int saturated_indices;
  int wrapped_reads;
  int bank_waits;
  longint hold_end;
  int beat_search;
  int beat_index;
  longint last_beat_cycle;
  int beats_checked;
  int partial_beats;
  int agg_low_left;
  int agg_blocked;
  int largest_beats;
  int ten_bit_results;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed: %s", what);
    end
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic logic [NoiseBits-1:0] random_bits();
    logic [NoiseBits-1:0] noise;
    for (int word = 0; word < NoiseBits / 32; word++) noise[32*word+:32] = $urandom;
    return noise;
  endfunction

  function automatic int floor_div16(int value);
    return (value >= 0) ? value / 16 : -((-value + 15) / 16);
  endfunction

  function automatic int clamp_int(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Sample of the phase's depth from the low bits of a value. The bits are copied
  // rather than cast, because the simulator does not narrow a cast of a function result.
  function automatic pixel_t sample(int value);
    logic [31:0] bits;
    pixel_t result;
    bits = value;
    result = '0;
    result[MsbWidth-1:0] = bits[MsbWidth-1:0];
    if (phase.depth10) result[SampleWidth-1:MsbWidth] = bits[SampleWidth-1:MsbWidth];
    return result;
  endfunction

  function automatic int sample_max();
    return phase.depth10 ? 1023 : 255;
  endfunction

  function automatic int abs_int(int value);
    return (value < 0) ? -value : value;
  endfunction

  // Ordering of candidates: cost, then |qx| + |qy|, then qy, then qx
  function automatic bit key_less(int cost_a, int qx_a, int qy_a, int cost_b, int qx_b, int qy_b);
    int magnitude_a;
    int magnitude_b;
    magnitude_a = abs_int(qx_a) + abs_int(qy_a);
    magnitude_b = abs_int(qx_b) + abs_int(qy_b);
    if (cost_a != cost_b) return cost_a < cost_b;
    if (magnitude_a != magnitude_b) return magnitude_a < magnitude_b;
    if (qy_a != qy_b) return qy_a < qy_b;
    return qx_a < qx_b;
  endfunction

  // Reference picture of a ring in picture coordinates
  function automatic int ref_pixel(int ring, int x, int y);
    return int'(pic[ring][y-ring_y0[ring]][x-ring_x0[ring]]);
  endfunction

  function automatic read_t ring_read(int ring, search_t search, int vx, int vy);
    read_t read;
    int capacity;
    int col;
    capacity = ring_capacity[ring];
    col = (int'(search.seq_left) % capacity) * 16 + (16 * int'(search.bx) + vx -
                                                      int'(search.win_x0));
    col = col % (16 * capacity);
    if (col < 0) col += 16 * capacity;
    read.window = search.window;
    read.chained = search.chained;
    read.col = 8'(col);
    read.row = 7'(16 * int'(search.by) + vy - int'(search.win_y0));
    return read;
  endfunction

  // Independent model of one search
  task automatic model_search(int index);
    search_rec_t rec;
    job_rec_t job;
    int lambda_table[CostTableEntries];
    int best_cost[NumPartitions];
    int best_x[NumPartitions];
    int best_y[NumPartitions];
    bit have_best;
    int cx;
    int cy;
    int bx16;
    int by16;
    int pred_best_cost;
    int pred_best_x;
    int pred_best_y;
    bit pred_any;
    int origin_x;
    int origin_y;
    int candidates_x[$];
    int candidates_y[$];
    int candidate_count;
    int region_sad[int];
    int groups;

    rec = searches[index];
    job = jobs[rec.job];
    for (int entry = 0; entry < CostTableEntries; entry++) begin
      lambda_table[entry] = job.lambda * int'(engine_cfg.cost_table[entry]);
    end
    cx = int'(rec.cmd.search.center.x);
    cy = int'(rec.cmd.search.center.y);
    bx16 = 16 * int'(rec.cmd.search.bx);
    by16 = 16 * int'(rec.cmd.search.by);
    have_best = 1'b0;
    pred_any = 1'b0;
    pred_best_cost = 0;
    pred_best_x = cx;
    pred_best_y = cy;
    rec.pred_reads.delete();
    rec.region_reads_list.delete();
    rec.beats.delete();

    for (int pred = 0; pred < NumPredictors; pred++) begin
      if (rec.cmd.pred_valid[pred]) begin
        candidates_x.push_back(int'(rec.cmd.pred[pred].x));
        candidates_y.push_back(int'(rec.cmd.pred[pred].y));
        rec.pred_reads.push_back(
            ring_read(
            rec.ring, rec.cmd.search, int'(rec.cmd.pred[pred].x), int'(rec.cmd.pred[pred].y)));
      end
    end
    rec.pred_count = candidates_x.size();

    // Predictors first, then the region around the best of them
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        candidates_x.delete();
        candidates_y.delete();
        origin_x = clamp_int(
            (pred_any ? pred_best_x : cx) - job.refine_x,
            cx - job.range_x,
            cx + job.range_x - 2 * job.refine_x
        );
        origin_y = clamp_int(
            (pred_any ? pred_best_y : cy) - job.refine_y,
            cy - job.range_y,
            cy + job.range_y - 2 * job.refine_y
        );
        for (int vy = origin_y; vy <= origin_y + 2 * job.refine_y; vy++) begin
          for (int vx = origin_x; vx <= origin_x + 2 * job.refine_x; vx++) begin
            candidates_x.push_back(vx);
            candidates_y.push_back(vy);
            if ((vx - origin_x) % 4 == 0) begin
              rec.region_reads_list.push_back(ring_read(rec.ring, rec.cmd.search, vx, vy));
            end
          end
        end
        rec.region_reads = rec.region_reads_list.size();
      end
      candidate_count = candidates_x.size();
      for (int candidate = 0; candidate < candidate_count; candidate++) begin
        int vx;
        int vy;
        int qx;
        int qy;
        int sub_sum[4][4];
        int sad[NumPartitions];
        int index_x;
        int index_y;
        int motion_cost;
        vx = candidates_x[candidate];
        vy = candidates_y[candidate];
        qx = 4 * vx;
        qy = 4 * vy;
        for (int sy = 0; sy < 4; sy++) begin
          for (int sx = 0; sx < 4; sx++) begin
            sub_sum[sy][sx] = 0;
          end
        end
        for (int w = 0; w < 16; w++) begin
          for (int u = 0; u < 16; u++) begin
            sub_sum[w/4][u/4] += abs_int(
                int'(rec.expected.cur[w][u]) - ref_pixel(rec.ring, bx16 + u + vx, by16 + w + vy));
          end
        end
        for (int part = 0; part < NumPartitions; part++) sad[part] = 0;
        for (int sy = 0; sy < 4; sy++) begin
          for (int sx = 0; sx < 4; sx++) begin
            int quadrant;
            quadrant = (sy / 2) * 2 + (sx / 2);
            sad[Part16x16] += sub_sum[sy][sx];
            sad[(sy<2)?Part16x8Top : Part16x8Bottom] += sub_sum[sy][sx];
            sad[(sx<2)?Part8x16Left : Part8x16Right] += sub_sum[sy][sx];
            sad[int'(Part8x8TopLeft)+quadrant] += sub_sum[sy][sx];
          end
        end
        if (pass == 1) region_sad[(vy-origin_y)*256+(vx-origin_x)] = sad[Part16x16];
        index_x = abs_int(qx - int'(rec.cmd.cost_pred.x));
        index_y = abs_int(qy - int'(rec.cmd.cost_pred.y));
        if (index_x > 63 || index_y > 63) saturated_indices++;
        if (index_x > 63) index_x = 63;
        if (index_y > 63) index_y = 63;
        motion_cost = (lambda_table[index_x] + lambda_table[index_y] + 8) >> 4;
        for (int part = 0; part < NumPartitions; part++) begin
          int cost;
          cost = sad[part] + motion_cost;
          if (have_best && (qx != best_x[part] || qy != best_y[part])) begin
            if (cost == best_cost[part]) begin
              cost_ties++;
              if (abs_int(qx) + abs_int(qy) == abs_int(best_x[part]) + abs_int(best_y[part])) begin
                magnitude_ties++;
                if (qy == best_y[part]) vertical_ties++;
              end
            end
          end
          if (!have_best || key_less(
                  cost, qx, qy, best_cost[part], best_x[part], best_y[part]
              )) begin
            best_cost[part] = cost;
            best_x[part] = qx;
            best_y[part] = qy;
          end
        end
        have_best = 1'b1;
        if (pass == 0) begin
          if (!pred_any || key_less(
                  sad[Part16x16] + motion_cost,
                  qx,
                  qy,
                  pred_best_cost,
                  4 * pred_best_x,
                  4 * pred_best_y
              )) begin
            pred_best_cost = sad[Part16x16] + motion_cost;
            pred_best_x = vx;
            pred_best_y = vy;
          end
          pred_any = 1'b1;
        end
      end
    end

    // SAD stream beats of the region: rows of four-vector groups, masked past the region
    groups = (2 * job.refine_x + 1 + 3) / 4;
    for (int row = 0; row <= 2 * job.refine_y; row++) begin
      for (int group = 0; group < groups; group++) begin
        sad_beat_t beat;
        beat = '0;
        beat.slot = rec.cmd.search.slot;
        beat.search = rec.cmd.search.search;
        beat.member = rec.cmd.search.member;
        beat.record_addr = rec.cmd.search.record_addr;
        beat.bx = rec.cmd.search.bx;
        beat.by = rec.cmd.search.by;
        beat.job_last = rec.cmd.search.last;
        beat.pass_last = rec.cmd.search.pass_last;
        beat.cost_pred = rec.cmd.cost_pred;
        beat.region.x = mv_comp_t'(origin_x);
        beat.region.y = mv_comp_t'(origin_y);
        beat.refine_x = 7'(job.refine_x);
        beat.refine_y = 5'(job.refine_y);
        beat.vector.x = mv_comp_t'(origin_x + 4 * group);
        beat.vector.y = mv_comp_t'(origin_y + row);
        for (int lane = 0; lane < 4; lane++) begin
          if (4 * group + lane <= 2 * job.refine_x) begin
            beat.lanes[lane] = 1'b1;
            beat.sad[lane]   = sad16_t'(region_sad[row*256+4*group+lane]);
          end
        end
        beat.first = (row == 0 && group == 0);
        beat.last  = (row == 2 * job.refine_y && group == groups - 1);
        rec.beats.push_back(beat);
      end
    end

    for (int part = 0; part < NumPartitions; part++) begin
      rec.expected.best[part].x = mv_comp_t'(best_x[part]);
      rec.expected.best[part].y = mv_comp_t'(best_y[part]);
      rec.expected.cost[part]   = cost_t'(best_cost[part]);
      if (best_x[part] == 4 * (cx - job.range_x) || best_x[part] == 4 * (cx + job.range_x) ||
          best_y[part] == 4 * (cy - job.range_y) || best_y[part] == 4 * (cy + job.range_y)) begin
        edge_bests++;
      end
    end
    searches[index] = rec;
  endtask

  // Picture content of a ring
  task automatic fill_picture(int ring, content_e content);
    int flat_value;
    flat_value = random_range(0, sample_max());
    for (int y = 0; y < PicRows; y++) begin
      for (int x = 0; x < PicCols; x++) begin
        case (content)
          ContentFlat: pic[ring][y][x] = sample(flat_value);
          ContentPeriodic: begin
            pic[ring][y][x] = phase.depth10 ? sample((x % 4) * 240 + (y % 2) * 80 + 3) :
                sample((x % 4) * 60 + (y % 2) * 20);
          end
          ContentGradient: pic[ring][y][x] = sample(x + 2 * y + random_range(0, 3));
          ContentWhite: pic[ring][y][x] = sample(sample_max());
          ContentBlack: pic[ring][y][x] = '0;
          default: pic[ring][y][x] = sample($urandom);
        endcase
      end
    end
  endtask

  // Searches of a phase with their expected results
  task automatic generate_phase();
    int job_index;
    int job_remaining;
    block_t current;
    int flat_value;

    flat_value   = int'(pic[0][0][0]);
    search_count = 0;
    blocks.delete();
    for (int entry = 0; entry < CostTableEntries; entry++) begin
      case (phase.table_mode)
        TableZero: engine_cfg.cost_table[entry] = '0;
        TableFull: engine_cfg.cost_table[entry] = 8'd255;
        TableFirstOnly: engine_cfg.cost_table[entry] = (entry == 0) ? 8'd255 : 8'd0;
        default: engine_cfg.cost_table[entry] = 8'($urandom);
      endcase
    end
    engine_cfg.taps = {$urandom, $urandom};
    engine_cfg.filter_shift = 4'($urandom);
    engine_cfg.filter_length = 4'($urandom);

    for (int job = 0; job < phase.jobs; job++) begin
      jobs[job].slot = job;
      jobs[job].range_x = (phase.range_x >= 0) ? phase.range_x :
          random_range(0, phase.chained ? 64 : 40);
      jobs[job].range_y = (phase.range_y >= 0) ? phase.range_y : random_range(0, 20);
      jobs[job].refine_x = (phase.refine_x >= 0) ? phase.refine_x :
          random_range(0, (jobs[job].range_x < 8) ? jobs[job].range_x : 8);
      jobs[job].refine_y = (phase.refine_y >= 0) ? phase.refine_y :
          random_range(0, (jobs[job].range_y < 6) ? jobs[job].range_y : 6);
      if (jobs[job].refine_x > jobs[job].range_x) jobs[job].refine_x = jobs[job].range_x;
      if (jobs[job].refine_y > jobs[job].range_y) jobs[job].refine_y = jobs[job].range_y;
      jobs[job].lambda = (phase.lambda >= 0) ? phase.lambda : random_range(0, 4095);
      while (phase.distinct_lambda && job > 0 && jobs[job].lambda == jobs[job-1].lambda) begin
        jobs[job].lambda = random_range(0, 4095);
      end
      job_table[job] = job_entry_t'(random_bits());
      job_table[job].valid = 1'b1;
      job_table[job].job.range_x = 7'(jobs[job].range_x);
      job_table[job].job.range_y = 5'(jobs[job].range_y);
      job_table[job].job.refine_x = 7'(jobs[job].refine_x);
      job_table[job].job.refine_y = 5'(jobs[job].refine_y);
      job_table[job].job.lambda = 12'(jobs[job].lambda);
    end

    for (int ring = 0; ring < phase.rings; ring++) begin
      ring_capacity[ring] = phase.chained ? 16 : 8;
      ring_window[ring] = phase.chained ? 2 * ring : (ring == 0 ? 1 : 3);
      ring_bx[ring] = random_range(0, 60);
      ring_by[ring] = random_range(0, 140);
      ring_x0[ring] = 16 * (ring_bx[ring] - phase.x0_tiles);
      ring_y0[ring] = 16 * ring_by[ring] - 32;
      ring_last_left[ring] = 0;
      ring_filled[ring] = 0;
      fill_pending[ring] = 1'b0;
    end

    job_index = 0;
    job_remaining = phase.searches / phase.jobs;
    for (int index = 0; index < phase.searches; index++) begin
      search_rec_t rec;
      job_rec_t job;
      int ring;
      int cx;
      int cy;
      int left;
      int right;
      int tries;
      bit placed;

      if (job_remaining == 0 && job_index < phase.jobs - 1) begin
        job_index++;
        job_remaining = phase.searches / phase.jobs;
      end
      job = jobs[job_index];
      ring = (phase.rings > 1) ? random_range(0, phase.rings - 1) : 0;
      rec.ring = ring;
      rec.job = job_index;

      // Window placement that keeps the leftmost fill of a ring non-decreasing
      placed = 1'b0;
      tries = 0;
      cx = 0;
      cy = 0;
      left = 0;
      right = 0;
      while (!placed && tries < 200) begin
        int bx;
        if (!phase.back_to_back && $urandom % 4 == 0 && tries == 0) ring_bx[ring]++;
        if (tries > 20) ring_bx[ring]++;
        bx = ring_bx[ring];
        cx = random_range(-phase.center_limit, phase.center_limit);
        cy = random_range(job.range_y - 32, 32 - job.range_y);
        left = floor_div16(16 * bx + cx - job.range_x - ring_x0[ring]);
        right = floor_div16(16 * bx + cx + job.range_x + 15 - ring_x0[ring]);
        if (left >= ring_last_left[ring] && right < phase.fills &&
            right - left + 1 <= ring_capacity[ring] && bx < 256) begin
          placed = 1'b1;
        end
        tries++;
      end
      if (!placed) begin
        $fatal(1, "phase %s: no window placement for search %0d", phase.name, index);
      end
      ring_last_left[ring] = left;
      rec.left = left;
      rec.right = right;

      rec.cmd = '0;
      rec.cmd.search = search_t'(random_bits());
      rec.cmd.search.slot = slot_t'(job.slot);
      rec.cmd.search.depth10 = phase.depth10;
      rec.cmd.search.bx = block_coord_t'(ring_bx[ring]);
      rec.cmd.search.by = block_coord_t'(ring_by[ring]);
      rec.cmd.search.window = window_id_t'(ring_window[ring]);
      rec.cmd.search.chained = phase.chained;
      rec.cmd.search.seq_left = seq_t'(phase.seq_base[ring] + left);
      rec.cmd.search.seq_right = seq_t'(phase.seq_base[ring] + right);
      rec.cmd.search.win_x0 = pel_coord_t'(ring_x0[ring] + 16 * left);
      rec.cmd.search.win_y0 = pel_coord_t'(ring_y0[ring]);
      rec.cmd.search.center.x = mv_comp_t'(cx);
      rec.cmd.search.center.y = mv_comp_t'(cy);
      rec.cmd.search.first = (job_remaining == phase.searches / phase.jobs);
      rec.cmd.search.last = (job_remaining == 1);
      rec.cmd.search.cur_new = (index == 0) || (random_range(0, 99) < phase.cur_new_percent);

      // Predictors, rounded and clamped into the range
      case (phase.pred_mode)
        PredNone: rec.cmd.pred_valid = '0;
        PredSome: rec.cmd.pred_valid = 8'($urandom) | 8'h01;
        PredMirror: rec.cmd.pred_valid = 8'h03;
        default: rec.cmd.pred_valid = 8'($urandom);
      endcase
      if (phase.back_to_back) rec.cmd.pred_valid[0] = 1'b1;
      for (int pred = 0; pred < NumPredictors; pred++) begin
        int px;
        int py;
        if (phase.pred_mode == PredCorners || random_range(0, 3) == 0) begin
          px = cx + ((random_range(0, 1) == 0) ? -job.range_x : job.range_x);
          py = cy + ((random_range(0, 1) == 0) ? -job.range_y : job.range_y);
        end else begin
          px = random_range(cx - job.range_x, cx + job.range_x);
          py = random_range(cy - job.range_y, cy + job.range_y);
        end
        rec.cmd.pred[pred].x = mv_comp_t'(px);
        rec.cmd.pred[pred].y = mv_comp_t'(py);
      end
      if (phase.pred_mode == PredMirror) begin
        // Two predictors mirrored about the centre column
        int offset;
        offset = random_range(1, (job.range_x > 0) ? job.range_x : 1);
        if (job.range_x == 0) offset = 0;
        rec.cmd.pred[0].x = mv_comp_t'(cx + offset);
        rec.cmd.pred[1].x = mv_comp_t'(cx - offset);
        rec.cmd.pred[1].y = rec.cmd.pred[0].y;
      end
      if (random_range(0, 3) == 0) begin
        rec.cmd.cost_pred.x = mv_comp_t'(4 * cx + random_range(-400, 400));
        rec.cmd.cost_pred.y = mv_comp_t'(4 * cy + random_range(-400, 400));
      end else begin
        rec.cmd.cost_pred.x = mv_comp_t'(4 * cx + random_range(-40, 40));
        rec.cmd.cost_pred.y = mv_comp_t'(4 * cy + random_range(-40, 40));
      end

      // Current block
      if (rec.cmd.search.cur_new) begin
        case (phase.block_mode)
          BlockFlat: begin
            for (int w = 0; w < 16; w++) begin
              for (int u = 0; u < 16; u++) current[w][u] = sample(flat_value);
            end
          end
          BlockCopy, BlockCopyEdge: begin
            int tx;
            int ty;
            if (phase.block_mode == BlockCopyEdge) begin
              tx = cx + ((random_range(0, 1) == 0) ? -job.range_x : job.range_x);
              ty = random_range(cy - job.range_y, cy + job.range_y);
              if (random_range(0, 1) == 0) begin
                ty = cy + ((random_range(0, 1) == 0) ? -job.range_y : job.range_y);
                tx = random_range(cx - job.range_x, cx + job.range_x);
              end
            end else begin
              tx = random_range(cx - job.range_x, cx + job.range_x);
              ty = random_range(cy - job.range_y, cy + job.range_y);
            end
            for (int w = 0; w < 16; w++) begin
              for (int u = 0; u < 16; u++) begin
                current[w][u] = sample(
                    ref_pixel(ring, 16 * ring_bx[ring] + u + tx, 16 * ring_by[ring] + w + ty));
              end
            end
          end
          BlockWhite, BlockBlack: begin
            for (int w = 0; w < 16; w++) begin
              for (int u = 0; u < 16; u++) begin
                current[w][u] = (phase.block_mode == BlockWhite) ? sample(sample_max()) : '0;
              end
            end
          end
          default: begin
            for (int w = 0; w < 16; w++) begin
              for (int u = 0; u < 16; u++) current[w][u] = sample($urandom);
            end
          end
        endcase
        blocks.push_back(current);
      end

      rec.expected = '0;
      rec.expected.search = rec.cmd.search;
      rec.expected.cost_pred = rec.cmd.cost_pred;
      rec.expected.cur = current;
      searches[index] = rec;
      model_search(index);
      search_count++;
      job_remaining--;
    end
  endtask

  // Window port with its fixed latency, and the ring fills
  ime_region_t read_stage[SwmImeLatency];

  function automatic ime_region_t read_region(window_read_t request);
    ime_region_t region;
    int span;
    span = request.chained ? 256 : 128;
    for (int row = 0; row < ImeRegionRows; row++) begin
      for (int col = 0; col < ImeRegionCols; col++) begin
        int ring_col;
        int window;
        ring_col = (int'(request.col) + col) % span;
        window = int'(request.window) + ring_col / WindowCols;
        region[row][col] = window_mem[window][int'(request.row)+row][ring_col%WindowCols];
      end
    end
    return region;
  endfunction

  function automatic bit fill_allowed(int ring, int fill);
    if (fill >= phase.fills) return 1'b0;
    for (int index = result_next; index < search_count; index++) begin
      if (searches[index].ring == ring && fill - ring_capacity[ring] >= searches[index].left) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A slot under fill holds unknown pixels until its fill completes
  task automatic write_fill(int ring, int fill, bit unknown);
    int slot;
    // Fill sequence numbers, not fill indices, choose the slot
    slot = ((phase.seq_base[ring] + fill) % 65536) % ring_capacity[ring];
    for (int row = 0; row < PicRows; row++) begin
      for (int col = 0; col < 16; col++) begin
        int ring_col;
        ring_col = slot * 16 + col;
        window_mem[ring_window[ring]+ring_col/WindowCols][row][ring_col%WindowCols] =
            unknown ? 'x : pic[ring][row][16*fill+col];
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (window_read_valid) begin
      read_stage[0] <= read_region(window_read);
      if (phase_active) begin
        read_log.push_back(window_read);
        read_cycle_log.push_back(cycle);
        if (int'(window_read.col) + ImeRegionCols > (window_read.chained ? 256 : 128)) begin
          wrapped_reads++;
        end
      end
    end else begin
      read_stage[0] <= 'x;
    end
    for (int stage = 1; stage < SwmImeLatency; stage++) read_stage[stage] <= read_stage[stage-1];
    if (phase_active && !abort) begin
      for (int ring = 0; ring < phase.rings; ring++) begin
        if (!fill_pending[ring] && fill_allowed(ring, ring_filled[ring])) begin
          write_fill(ring, ring_filled[ring], 1'b1);
          fill_pending[ring] = 1'b1;
        end else if (fill_pending[ring] && random_range(0, 99) < phase.fill_percent) begin
          write_fill(ring, ring_filled[ring], 1'b0);
          fill_pending[ring] = 1'b0;
          ring_filled[ring]++;
          filled_seq[ring_window[ring]] <= seq_t'(phase.seq_base[ring] + ring_filled[ring]);
        end
      end
    end
  end

  assign window_read_data = read_stage[SwmImeLatency-1];

  // A new job's first search held back because its table bank is still in use
  always @(posedge clk) begin
    if (rst_n && !abort && dut.prep_first && !dut.next_loaded_q &&
        dut.bank_users_q[dut.next_bank] != '0) begin
      bank_waits++;
    end
  end

  // Command, block and result handshakes
  always @(posedge clk) begin
    if (!rst_n || abort || !phase_active) begin
      cmd_valid <= 1'b0;
      block_valid <= 1'b0;
      result_ready <= 1'b0;
    end else begin
      bit cmd_free;
      bit block_free;
      bit ready_draw;
      cmd_free   = !cmd_valid || cmd_ready;
      block_free = !block_valid || block_ready;
      if (cmd_free) begin
        cmd_valid <= 1'b0;
        if (cmd_next < search_count && random_range(0, 99) < phase.cmd_percent) begin
          cmd_valid <= 1'b1;
          cmd <= searches[cmd_next].cmd;
          cmd_next <= cmd_next + 1;
        end
      end
      if (block_free) begin
        block_valid <= 1'b0;
        if (block_next < blocks.size() && random_range(0, 99) < phase.block_percent) begin
          block_valid <= 1'b1;
          block <= blocks[block_next];
          block_next <= block_next + 1;
        end
      end
      ready_draw = random_range(0, 99) < phase.ready_percent;
      result_ready <= ready_draw && cycle >= hold_end;
    end
  end

  // Result and done checks
  always @(posedge clk) begin
    if (rst_n && !abort && phase_active) begin
      check(array_busy == window_read_valid, "array busy follows the reads");
      if (result_valid && result_ready) begin
        if (result_next >= search_count) begin
          check(1'b0, "result without a search");
        end else begin
          ime_result_t expected;
          expected = searches[result_next].expected;
          if (result !== expected) begin
            $display("phase %s search %0d: result mismatch", phase.name, result_next);
            for (int part = 0; part < NumPartitions; part++) begin
              $display("  part %0d got (%0d,%0d) cost %0d expected (%0d,%0d) cost %0d", part,
                       result.best[part].x, result.best[part].y, result.cost[part],
                       expected.best[part].x, expected.best[part].y, expected.cost[part]);
            end
            if (result.search !== expected.search) $display("  search differs");
            if (result.cost_pred !== expected.cost_pred) $display("  cost predictor differs");
            if (result.cur !== expected.cur) $display("  current block differs");
          end
          check(result === expected, "result matches the model");
          if (result.search.depth10) ten_bit_results++;
          check(done_next > result_next, "done before the result");
        end
        result_next <= result_next + 1;
      end
      if (done_valid) begin
        if (done_next >= search_count) begin
          check(1'b0, "done without a search");
        end else begin
          check(done === searches[done_next].cmd.search, "done names the search in order");
        end
        done_next <= done_next + 1;
      end
    end
  end

  // SAD stream against the model's region walk, in search order
  always @(posedge clk) begin
    if (rst_n && !abort && phase_active && sad_valid) begin
      if (beat_search >= search_count) begin
        check(1'b0, "SAD beat without a search");
      end else begin
        sad_beat_t expected;
        sad_beat_t got;
        expected = searches[beat_search].beats[beat_index];
        got = sad;
        // SADs of lanes outside the region are not defined
        for (int lane = 0; lane < 4; lane++) begin
          if (!expected.lanes[lane]) got.sad[lane] = '0;
        end
        if (got !== expected) begin
          $display("phase %s search %0d beat %0d: SAD beat mismatch", phase.name, beat_search,
                   beat_index);
          $display("  got      %p", got);
          $display("  expected %p", expected);
        end
        check(got === expected, "SAD beat matches the region walk");
        for (int lane = 0; lane < 4; lane++) begin
          if (expected.lanes[lane] && got.sad[lane] === sad16_t'(LargestSad)) largest_beats++;
        end
        if (!expected.first) check(last_beat_cycle == cycle - 1, "beats of a pass back to back");
        if (expected.lanes != 4'b1111) partial_beats++;
        last_beat_cycle = cycle;
        beats_checked++;
        beat_index++;
        if (beat_index == searches[beat_search].beats.size()) begin
          beat_search++;
          beat_index = 0;
        end
      end
    end
  end

  // agg ready, low in random stretches in the stall phase
  always @(posedge clk) begin
    if (!rst_n || !phase_active || !phase.agg_stall) begin
      agg_ready <= 1'b1;
      agg_low_left = 0;
    end else if (agg_low_left == 0) begin
      agg_ready <= 1'b1;
      if (random_range(0, 99) < 10) begin
        agg_ready <= 1'b0;
        agg_low_left = random_range(1, 60);
      end
    end else begin
      agg_low_left--;
      if (agg_low_left == 0) agg_ready <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !abort && phase_active && !agg_ready) begin
      check(!dut.start && !block_ready, "no search starts while agg is not ready");
      if (dut.prep_valid_q && dut.filled && dut.context_free && dut.outstanding_room) begin
        agg_blocked++;
      end
    end
  end

  // Watchdog
  longint phase_start;
  always @(posedge clk) begin
    if (phase_active && cycle - phase_start > longint'(PhaseCycleLimit)) begin
      $fatal(1, "watchdog: phase %s stuck at result %0d of %0d", phase.name, result_next,
             search_count);
    end
  end

  task automatic reset_dut();
    rst_n = 1'b0;
    abort = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // Expected read stream of back-to-back searches: P0 P1 R0 P2 R1 ...
  task automatic check_back_to_back();
    read_t expected[$];
    int first_region;
    int mismatches;
    int gaps;
    longint expected_cycles;
    longint measured_cycles;

    for (int read = 0; read < searches[0].pred_reads.size(); read++) begin
      expected.push_back(searches[0].pred_reads[read]);
    end
    for (int index = 0; index < search_count; index++) begin
      if (index + 1 < search_count) begin
        for (int read = 0; read < searches[index+1].pred_reads.size(); read++) begin
          expected.push_back(searches[index+1].pred_reads[read]);
        end
      end
      if (index == 0) first_region = expected.size();
      for (int read = 0; read < searches[index].region_reads_list.size(); read++) begin
        expected.push_back(searches[index].region_reads_list[read]);
      end
    end
    check(read_log.size() == expected.size(), "back-to-back read count");
    mismatches = 0;
    for (int read = 0; read < expected.size() && read < read_log.size(); read++) begin
      if (read_log[read] !== expected[read]) mismatches++;
    end
    check(mismatches == 0, "back-to-back read order with the early predictor pass");
    if (mismatches != 0) $display("  %0d reads out of order", mismatches);

    // From the first region read on, one read every cycle
    gaps = 0;
    for (int read = first_region + 1; read < read_log.size(); read++) begin
      if (read_cycle_log[read] != read_cycle_log[read-1] + 1) gaps++;
    end
    check(gaps == 0, "no bubble between back-to-back searches");
    expected_cycles = 0;
    for (int index = 0; index < search_count; index++) begin
      expected_cycles += longint'(searches[index].region_reads);
      if (index >= 2) expected_cycles += longint'(searches[index].pred_count);
    end
    measured_cycles = read_cycle_log[read_log.size()-1] - read_cycle_log[first_region] + 1;
    check(measured_cycles == expected_cycles, "back-to-back cycle count");
    $display("  %s: %0d searches, region %0d reads each, %0d cycles from the first region read",
             phase.name, search_count, searches[1].region_reads, measured_cycles);
    $display("    (expected %0d), %0d gaps", expected_cycles, gaps);
  endtask

  task automatic run_phase();
    int abort_at;
    bit aborted;

    generate_phase();
    for (int window = 0; window < NumWindows; window++) begin
      for (int row = 0; row < PicRows; row++) begin
        for (int col = 0; col < WindowCols; col++) window_mem[window][row][col] = 'x;
      end
    end
    for (int ring = 0; ring < phase.rings; ring++) begin
      filled_seq[ring_window[ring]] <= seq_t'(phase.seq_base[ring]);
    end
    // The fill limit looks at the searches from result_next on
    result_next = 0;
    if (phase.prefill) begin
      for (int ring = 0; ring < phase.rings; ring++) begin
        while (fill_allowed(
            ring, ring_filled[ring]
        )) begin
          write_fill(ring, ring_filled[ring], 1'b0);
          ring_filled[ring]++;
        end
        filled_seq[ring_window[ring]] <= seq_t'(phase.seq_base[ring] + ring_filled[ring]);
      end
    end
    cmd_next = 0;
    block_next = 0;
    done_next = 0;
    beat_search = 0;
    beat_index = 0;
    read_log.delete();
    read_cycle_log.delete();
    phase_start = cycle;
    hold_end = cycle + longint'(phase.hold_cycles);
    @(posedge clk);
    phase_active = 1'b1;

    aborted = 1'b0;
    abort_at = 0;
    for (int index = 0; index < search_count; index++) begin
      abort_at += searches[index].pred_count + searches[index].region_reads;
    end
    abort_at = random_range(abort_at / 4, abort_at / 2);
    while (result_next < search_count) begin
      @(posedge clk);
      if (phase.abort && !aborted && read_log.size() >= abort_at) begin
        // Abort while reads of a search are in flight
        check(!idle, "busy before the abort");
        abort <= 1'b1;
        repeat (random_range(1, 3)) @(posedge clk);
        abort <= 1'b0;
        aborted = 1'b1;
        break;
      end
    end
    phase_active = 1'b0;
    if (phase.abort) check(aborted, "abort raised in mid-search");
    if (aborted) begin
      int quiet;
      quiet = 1;
      @(posedge clk);
      for (int wait_cycle = 0; wait_cycle < 50; wait_cycle++) begin
        @(posedge clk);
        if (window_read_valid || result_valid || done_valid || sad_valid || !idle) quiet = 0;
      end
      check(quiet == 1, "idle and silent after the abort");
      $display("  %s: abort after %0d reads, %0d of %0d results checked", phase.name,
               read_log.size(), result_next, search_count);
    end else begin
      repeat (20) @(posedge clk);
      check(idle, "idle after the phase");
      check(done_next == search_count, "one done per search");
      check(beat_search == search_count && beat_index == 0, "every region read sent its beat");
      if (phase.back_to_back) check_back_to_back();
      $display("  %s: %0d searches checked, %0d cycles", phase.name, search_count,
               cycle - phase_start);
    end
  endtask

  function automatic phase_t default_phase(string name);
    phase_t setup;
    setup.name = name;
    setup.searches = 48;
    setup.rings = 1;
    setup.chained = 1'b0;
    setup.fills = 63;
    setup.x0_tiles = 12;
    setup.seq_base[0] = random_range(0, 65535);
    setup.seq_base[1] = random_range(0, 65535);
    setup.content = ContentRandom;
    setup.block_mode = BlockCopy;
    setup.pred_mode = PredRandom;
    setup.table_mode = TableRandom;
    setup.jobs = 1;
    setup.range_x = -1;
    setup.range_y = -1;
    setup.refine_x = -1;
    setup.refine_y = -1;
    setup.lambda = -1;
    setup.distinct_lambda = 1'b0;
    setup.center_limit = 40;
    setup.cur_new_percent = 70;
    setup.cmd_percent = 60;
    setup.block_percent = 60;
    setup.ready_percent = 70;
    setup.hold_cycles = 0;
    setup.fill_percent = 30;
    setup.prefill = 1'b0;
    setup.back_to_back = 1'b0;
    setup.abort = 1'b0;
    setup.agg_stall = 1'b0;
    setup.depth10 = 1'b0;
    return setup;
  endfunction

  task automatic start_phase(phase_t setup);
    phase = setup;
    for (int ring = 0; ring < phase.rings; ring++) fill_picture(ring, phase.content);
    run_phase();
  endtask

  // Phases by name and the settings that differ from default_phase, as words of the form
  // setting=value. A setting seq_wrap=N starts ring 0 N sequence numbers before the wrap.
  typedef struct {
    string name;
    string settings;
  } phase_spec_t;

  typedef phase_spec_t phase_list_t[];

  // Settings of several phases
  localparam string BackToBack = {"range_x=16 range_y=8 refine_x=6 refine_y=6 fills=8 ",
    "x0_tiles=2 center_limit=4 pred_mode=PredSome prefill=1 back_to_back=1 cmd_percent=100 ",
    "block_percent=100 ready_percent=100 searches=10"};
  localparam string FullRate = "cmd_percent=100 block_percent=100 ready_percent=100";
  localparam string Edges = {"block_mode=BlockCopyEdge pred_mode=PredCorners table_mode=TableZero ",
    "range_x=12 range_y=6 refine_x=12 refine_y=6 searches=16"};
  localparam string LambdaMax = "content=ContentGradient table_mode=TableFull lambda=4095";

  // The lists are returned by functions rather than held in initialized variables,
  // because an initialized variable shifts the random seeds of the processes after it.
  function automatic phase_list_t first_phases();
    return '{
      // Random content, refinement inside a larger range, several jobs and two rings
      '{"random", "jobs=3 rings=2 searches=60"},

      // Merged ranges on chained rings, full search included
      '{"merged ranges", {"chained=1 range_x=96 range_y=24 center_limit=20 fills=63 x0_tiles=14 ",
                          "searches=24 jobs=2"}},
      '{"merged full search", {"chained=1 range_x=48 range_y=24 refine_x=48 refine_y=24 ",
                               "center_limit=20 fills=63 searches=4"}},

      // Flat content and lambda 0: every candidate costs the same
      '{"flat lambda 0", "content=ContentFlat block_mode=BlockFlat lambda=0"},

      // Flat content with only entry 0 set: the vector ties decide
      '{"flat first entry", {"content=ContentFlat block_mode=BlockFlat table_mode=TableFirstOnly ",
                             "lambda=4095 center_limit=6"}},

      // Mirrored predictors on flat content: the vertical component ties, x decides
      '{"mirrored predictors", {"content=ContentFlat block_mode=BlockFlat lambda=0 ",
                                "pred_mode=PredMirror center_limit=0 range_x=10 refine_x=2 ",
                                "refine_y=1"}},

      // Periodic content: equal SADs at many vectors
      '{"periodic", "content=ContentPeriodic table_mode=TableZero jobs=2"},

      // Lambda and table at their maxima, indices past 63
      '{"lambda max", LambdaMax},

      // Full search with the best vector on the range edge, predictors at the corners
      '{"full search edges", Edges},

      // Refinement smaller than the range with corner predictors and no predictors
      '{"corner predictors", "pred_mode=PredCorners range_x=20 range_y=10 refine_x=3 refine_y=2"},
      '{"no predictors", "pred_mode=PredNone jobs=2"},

      // Chained rings with wrap of the slots and of the sequence numbers
      '{"chained wrap", "chained=1 rings=2 fills=63 searches=60 seq_wrap=20 center_limit=60"},
      '{"ring wrap", {"fills=63 searches=60 seq_wrap=7 ", FullRate, " fill_percent=80"}},

      // Back-to-back refinement of +-6 and full search of +-24 by +-12
      '{"back-to-back 6", BackToBack},
      '{"back-to-back full", {BackToBack, " range_x=24 range_y=12 refine_x=24 refine_y=12 ",
                              "center_limit=8 searches=5"}},

      // Two jobs with different lambda back to back: the second job's table is loaded
      // while the first job still searches, so the read stream has no gap at the boundary
      '{"back-to-back jobs", {BackToBack, " jobs=2 distinct_lambda=1"}}
    };
  endfunction

  function automatic phase_list_t later_phases();
    return '{
      // Jobs of one search each with the results held back for a while, so the first
      // search of job 2 waits for the bank of job 0 until that result has left
      '{"short jobs", {"jobs=4 searches=4 refine_x=0 refine_y=0 pred_mode=PredNone ",
                       "cur_new_percent=0 fill_percent=100 distinct_lambda=1 cmd_percent=100 ",
                       "block_percent=100 hold_cycles=600"}},

      // Abort in mid-search, then a fresh job
      '{"abort", "searches=30 abort=1"},
      '{"after abort", "jobs=2"},

      // agg holds its ready low in stretches, so prepared searches wait for it
      '{"agg stalls", {"jobs=2 searches=40 ", FullRate, " fill_percent=80 agg_stall=1"}},

      // 10-bit samples: random content, the largest differences both ways, the largest
      // costs, and back-to-back searches at full rate
      '{"10-bit random", "depth10=1 jobs=2 rings=2"},
      '{"10-bit white against black", {"depth10=1 content=ContentWhite block_mode=BlockBlack ",
                                       "table_mode=TableFull lambda=4095 searches=16"}},
      '{"10-bit black against white", {"depth10=1 content=ContentBlack block_mode=BlockWhite ",
                                       "searches=16"}},
      '{"10-bit lambda max", {"depth10=1 ", LambdaMax}},
      '{"10-bit periodic", "depth10=1 content=ContentPeriodic table_mode=TableZero"},
      '{"10-bit full search edges", {"depth10=1 ", Edges}},
      '{"10-bit back-to-back", {"depth10=1 ", BackToBack}}
    };
  endfunction

  // Value of an enum type by its name
  class enum_names #(type item_t = content_e);
    static function item_t parse(string value);
      item_t item = item.first();
      for (int n = 0; n < item.num(); n++, item = item.next()) begin
        if (item.name() == value) return item;
      end
      $fatal(1, "unknown setting value %s", value);
    endfunction
  endclass

  function automatic void apply_setting(inout phase_t setup, input string key,
                                        input string value);
    int number = value.atoi();
    case (key)
      "searches": setup.searches = number;
      "rings": setup.rings = number;
      "chained": setup.chained = number != 0;
      "fills": setup.fills = number;
      "x0_tiles": setup.x0_tiles = number;
      "seq_wrap": setup.seq_base[0] = 65536 - number;
      "content": setup.content = enum_names#(content_e)::parse(value);
      "block_mode": setup.block_mode = enum_names#(block_mode_e)::parse(value);
      "pred_mode": setup.pred_mode = enum_names#(pred_mode_e)::parse(value);
      "table_mode": setup.table_mode = enum_names#(table_mode_e)::parse(value);
      "jobs": setup.jobs = number;
      "range_x": setup.range_x = number;
      "range_y": setup.range_y = number;
      "refine_x": setup.refine_x = number;
      "refine_y": setup.refine_y = number;
      "lambda": setup.lambda = number;
      "distinct_lambda": setup.distinct_lambda = number != 0;
      "center_limit": setup.center_limit = number;
      "cur_new_percent": setup.cur_new_percent = number;
      "cmd_percent": setup.cmd_percent = number;
      "block_percent": setup.block_percent = number;
      "ready_percent": setup.ready_percent = number;
      "hold_cycles": setup.hold_cycles = number;
      "fill_percent": setup.fill_percent = number;
      "prefill": setup.prefill = number != 0;
      "back_to_back": setup.back_to_back = number != 0;
      "abort": setup.abort = number != 0;
      "agg_stall": setup.agg_stall = number != 0;
      "depth10": setup.depth10 = number != 0;
      default: $fatal(1, "phase %s: unknown setting %s", setup.name, key);
    endcase
  endfunction

  // Settings apply left to right, so a later word overrides an earlier one
  function automatic phase_t phase_of(phase_spec_t spec);
    phase_t setup;
    string word = "";
    setup = default_phase(spec.name);
    for (int n = 0; n <= spec.settings.len(); n++) begin
      byte character = n < spec.settings.len() ? spec.settings[n] : " ";
      if (character != " ") begin
        word = {word, string'(character)};
      end else if (word.len() > 0) begin
        int split = -1;
        for (int at = 0; at < word.len(); at++) if (word[at] == "=" && split < 0) split = at;
        if (split <= 0) $fatal(1, "phase %s: setting %s has no value", spec.name, word);
        apply_setting(setup, word.substr(0, split - 1), word.substr(split + 1, word.len() - 1));
        word = "";
      end
    end
    return setup;
  endfunction

  task automatic run_phases(input phase_spec_t specs[]);
    foreach (specs[n]) start_phase(phase_of(specs[n]));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    phase_active = 1'b0;
    abort = 1'b0;
    cmd_valid = 1'b0;
    block_valid = 1'b0;
    result_ready = 1'b0;
    filled_seq = '0;
    job_table = '0;
    engine_cfg = '0;
    cost_ties = 0;
    magnitude_ties = 0;
    vertical_ties = 0;
    edge_bests = 0;
    saturated_indices = 0;
    wrapped_reads = 0;
    bank_waits = 0;
    beats_checked = 0;
    partial_beats = 0;
    agg_blocked = 0;
    largest_beats = 0;
    ten_bit_results = 0;
    agg_ready = 1'b1;
    reset_dut();
    run_phases(first_phases());
    check(jobs[0].lambda != jobs[1].lambda, "back-to-back jobs differ in lambda");
    run_phases(later_phases());

    // Coverage of the key levels and corner cases
    $display("coverage: %0d cost ties, %0d magnitude ties, %0d vertical ties, %0d edge bests,",
             cost_ties, magnitude_ties, vertical_ties, edge_bests);
    $display("  %0d saturated indices, %0d wrapped reads, %0d cycles of table bank wait",
             saturated_indices, wrapped_reads, bank_waits);
    check(cost_ties > 0, "cost ties covered");
    check(magnitude_ties > 0, "magnitude ties covered");
    check(vertical_ties > 0, "vertical ties covered");
    check(edge_bests > 0, "bests on the range edge covered");
    check(saturated_indices > 0, "saturated table indices covered");
    check(wrapped_reads > 0, "reads across the ring end covered");
    check(bank_waits > 0, "wait for a table bank still in use covered");
    $display("  %0d SAD beats checked, %0d with masked lanes, %0d cycles of start held by agg",
             beats_checked, partial_beats, agg_blocked);
    check(partial_beats > 0, "beats with masked lanes covered");
    check(agg_blocked > 0, "searches held back by agg covered");
    $display("  %0d 10-bit results, %0d lanes with the SAD of white against black",
             ten_bit_results, largest_beats);
    check(ten_bit_results > 0, "10-bit searches covered");
    check(largest_beats > 0, "16x16 SAD of white against black covered");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

endmodule
