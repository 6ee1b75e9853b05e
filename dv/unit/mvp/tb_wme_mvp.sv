// Unit testbench of wme_mvp
module tb_wme_mvp;

  import wme_pkg::*;

  localparam wme_cfg_t Cfg = WmeDefaultCfg;
  localparam int unsigned WatchdogCycles = 3000000;
  localparam int unsigned NumRounds = 24;

  logic clk;
  logic rst_n;

  job_entry_t [JobSlots-1:0] job_table;

  logic stripe_req_valid;
  logic stripe_req_ready;
  stripe_req_t stripe_req;
  logic stripe_center_valid;
  logic stripe_center_ready;
  stripe_center_t stripe_center;
  logic search_valid;
  logic search_ready;
  search_t search;
  logic ime_cmd_valid;
  logic ime_cmd_ready;
  ime_cmd_t ime_cmd;
  logic read_req_valid;
  logic read_req_ready;
  read_req_t read_req;
  logic read_beat_valid;
  read_beat_t read_beat;
  logic abort;
  logic idle;

  wme_mvp #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_table_i(job_table),
      .stripe_req_valid_i(stripe_req_valid),
      .stripe_req_ready_o(stripe_req_ready),
      .stripe_req_i(stripe_req),
      .stripe_center_valid_o(stripe_center_valid),
      .stripe_center_ready_i(stripe_center_ready),
      .stripe_center_o(stripe_center),
      .search_valid_i(search_valid),
      .search_ready_o(search_ready),
      .search_i(search),
      .ime_cmd_valid_o(ime_cmd_valid),
      .ime_cmd_ready_i(ime_cmd_ready),
      .ime_cmd_o(ime_cmd),
      .read_req_valid_o(read_req_valid),
      .read_req_ready_i(read_req_ready),
      .read_req_o(read_req),
      .read_beat_valid_i(read_beat_valid),
      .read_beat_i(read_beat),
      .abort_i(abort),
      .idle_o(idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $error("%s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference arithmetic, from the Predictors and Window centre sections

  int unsigned saturated_spatial;
  int unsigned saturated_temporal;
  int unsigned clamped_left;
  int unsigned clamped_right;
  int unsigned clamped_top;
  int unsigned clamped_bottom;

  function automatic longint floor_div(longint a, longint b);
    return (a >= 0) ? a / b : -((-a + b - 1) / b);
  endfunction

  function automatic longint ceil_div(longint a, longint b);
    return -floor_div(-a, b);
  endfunction

  function automatic longint sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic longint min_l(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max_l(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint clamp_l(longint value, longint low, longint high);
    return min_l(max_l(value, low), high);
  endfunction

  function automatic longint recip_table(int k);
    longint table_values[17] = '{
        0,
        16384,
        8192,
        5461,
        4096,
        3277,
        2731,
        2341,
        2048,
        1820,
        1638,
        1489,
        1365,
        1260,
        1170,
        1092,
        1024
    };
    return table_values[k];
  endfunction

  function automatic longint signed6(logic [5:0] value);
    return longint'($signed(value));
  endfunction

  // Record memory: every record's partition 0 vector follows from its address and
  // the pan of its field, with a few extreme vectors for saturation. Fields are
  // FieldLines apart from FieldBase, so a record finds its field by division.
  localparam longint unsigned FieldBase = 64'h0010_0000;
  localparam longint unsigned FieldLines = 40000;

  typedef struct {
    longint pan_x;
    longint pan_y;
    longint slope_x;
    longint slope_y;
  } field_t;

  field_t fields[$];

  function automatic longint unsigned hash64(longint unsigned value);
    longint unsigned h;
    h = value * 64'h9E3779B97F4A7C15;
    h = h ^ (h >> 31);
    h = h * 64'hBF58476D1CE4E5B9;
    h = h ^ (h >> 29);
    return h;
  endfunction

  function automatic logic [31:0] record_word(longint unsigned addr);
    longint unsigned h;
    longint x;
    longint y;
    h = hash64(addr);
    x = longint'(h[7:0]) - 128;
    y = longint'(h[15:8]) - 128;
    if (addr >= 64 * FieldBase) begin
      longint unsigned field;
      longint index;
      field = (addr / 64 - FieldBase) / FieldLines;
      index = longint'((addr / 64 - FieldBase) % FieldLines);
      if (field < fields.size()) begin
        x += fields[field].pan_x + fields[field].slope_x * (index % 256);
        y += fields[field].pan_y + fields[field].slope_y * ((index / 5) % 64);
      end
    end
    if (h[23:20] == 4'hF) x = longint'(h[39:24]) - 32768;
    if (h[27:24] == 4'hE) y = longint'(h[55:40]) - 32768;
    x = sat16(x);
    y = sat16(y);
    return {16'(y), 16'(x)};
  endfunction

  function automatic longint vec_x(logic [31:0] word);
    return longint'($signed(word[15:0]));
  endfunction

  function automatic longint vec_y(logic [31:0] word);
    return longint'($signed(word[31:16]));
  endfunction

  typedef struct {
    longint x;
    longint y;
  } vec_t;

  function automatic int blocks_x(job_t job);
    return (int'(job.width) + 15) / 16;
  endfunction

  function automatic int blocks_y(job_t job);
    return (int'(job.height) + 15) / 16;
  endfunction

  function automatic longint source_x(job_t job, int bx);
    return min_l(((16 * bx + 8) * longint'(job.pos_scale_x)) >> 20, longint'(job.src_blocks_x) - 1);
  endfunction

  function automatic longint source_y(job_t job, int by);
    return min_l(((16 * by + 8) * longint'(job.pos_scale_y)) >> 20, longint'(job.src_blocks_y) - 1);
  endfunction

  function automatic longint unsigned spatial_record_addr(job_t job, search_source_t source,
                                                          longint row, longint col);
    return longint'(source.spatial_addr) * 64 + (row * longint'(job.src_blocks_x) + col) * 64;
  endfunction

  function automatic longint unsigned temporal_record_addr(job_t job, search_source_t source,
                                                           int bx, int by);
    return longint'(source.temporal_addr) * 64 + (longint'(by) * blocks_x(job) + bx) * 64;
  endfunction

  function automatic vec_t spatial_vector(job_t job, search_source_t source, longint row,
                                          longint col);
    logic [31:0] word;
    vec_t v;
    word = record_word(spatial_record_addr(job, source, row, col));
    v.x  = (vec_x(word) * longint'(job.mv_scale_x) + 128) >>> 8;
    v.y  = (vec_y(word) * longint'(job.mv_scale_y) + 128) >>> 8;
    if (v.x != sat16(v.x) || v.y != sat16(v.y)) saturated_spatial++;
    v.x = sat16(v.x);
    v.y = sat16(v.y);
    return v;
  endfunction

  function automatic vec_t temporal_vector(job_t job, search_source_t source, int bx, int by);
    logic [31:0] word;
    longint dist_src;
    longint f;
    vec_t v;
    word = record_word(temporal_record_addr(job, source, bx, by));
    dist_src = signed6(source.dist_src);
    f = signed6(source.dist_cur) * ((dist_src < 0) ? -1 : 1) *
        recip_table(int'(dist_src < 0 ? -dist_src : dist_src));
    v.x = (vec_x(word) * f + 8192) >>> 14;
    v.y = (vec_y(word) * f + 8192) >>> 14;
    if (v.x != sat16(v.x) || v.y != sat16(v.y)) saturated_temporal++;
    v.x = sat16(v.x);
    v.y = sat16(v.y);
    return v;
  endfunction

  // Predictors 2 to 7 of a block, before rounding
  function automatic void block_predictors(job_t job, search_source_t source, int bx, int by,
                                           output vec_t preds[8]);
    longint sbx;
    longint sby;
    longint last_x;
    longint last_y;
    sbx = source_x(job, bx);
    sby = source_y(job, by);
    last_x = longint'(job.src_blocks_x) - 1;
    last_y = longint'(job.src_blocks_y) - 1;
    preds[0] = '{0, 0};
    preds[1] = '{0, 0};
    preds[2] = spatial_vector(job, source, sby, sbx);
    preds[3] = spatial_vector(job, source, sby, max_l(sbx - 1, 0));
    preds[4] = spatial_vector(job, source, sby, min_l(sbx + 1, last_x));
    preds[5] = spatial_vector(job, source, max_l(sby - 1, 0), sbx);
    preds[6] = spatial_vector(job, source, min_l(sby + 1, last_y), sbx);
    preds[7] = temporal_vector(job, source, bx, by);
  endfunction

  function automatic vec_t primary(job_t job, search_source_t source, int bx, int by);
    vec_t zero;
    zero = '{0, 0};
    if (job.pred_enable[2]) begin
      return spatial_vector(job, source, source_y(job, by), source_x(job, bx));
    end
    if (job.pred_enable[7]) return temporal_vector(job, source, bx, by);
    return zero;
  endfunction

  function automatic vec_t stripe_centre(job_t job, search_source_t source, int row0,
                                         bit two_rows);
    longint sum_x;
    longint sum_y;
    longint n;
    longint r;
    longint ax;
    longint ay;
    longint h;
    longint y0;
    longint bw;
    longint low_x;
    longint high_x;
    longint low_y;
    longint high_y;
    vec_t   centre;
    bw = blocks_x(job);
    n = bw * (two_rows ? 2 : 1);
    sum_x = 0;
    sum_y = 0;
    for (int row = 0; row < (two_rows ? 2 : 1); row++) begin
      for (int bx = 0; bx < bw; bx++) begin
        vec_t p;
        p = primary(job, source, bx, row0 + row);
        sum_x += p.x;
        sum_y += p.y;
      end
    end
    r = (longint'(1) << 24) / n;
    ax = (sum_x * r) >>> 24;
    ay = (sum_y * r) >>> 24;
    centre.x = 16 * ((ax + 32) >>> 6);
    centre.y = 4 * ((ay + 8) >>> 4);
    h = two_rows ? 32 : 16;
    y0 = 16 * row0;
    low_x = 16 * ceil_div(-longint'(job.range_x) - 15, 16);
    high_x = 16 * floor_div(longint'(job.width) - 1 - 16 * (bw - 1) + job.range_x, 16);
    low_y = 4 * ceil_div(-(y0 + h + job.range_y - 1), 4);
    high_y = 4 * floor_div(longint'(job.height) - 1 - y0 + job.range_y, 4);
    if (centre.x < low_x) clamped_left++;
    if (centre.x > high_x) clamped_right++;
    if (centre.y < low_y) clamped_top++;
    if (centre.y > high_y) clamped_bottom++;
    centre.x = clamp_l(centre.x, low_x, high_x);
    centre.y = clamp_l(centre.y, low_y, high_y);
    return centre;
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs

  int unsigned field_line;
  int unsigned next_ring_index;

  // Source fields of every search k of each slot's job: k below four from the
  // descriptor, the others as a search table would give them
  search_source_t sources[JobSlots][NumJobSearches];

  function automatic line_addr_t new_field(bit temporal);
    line_addr_t line;
    longint pan;
    line = line_addr_t'(field_line);
    field_line += FieldLines;
    if (!temporal) begin
      // Pans of up to 128 pixels, in quarter pel, and a slope across the field
      pan = ($urandom_range(0, 3) == 0) ? 512 * ($urandom_range(0, 2) - 1) :
          longint'($urandom_range(0, 1000)) - 500;
      fields.push_back('{pan, longint'($urandom_range(0, 1000)) - 500,
                         longint'($urandom_range(0, 16)) - 8, longint'($urandom_range(0, 16)) - 8});
    end else begin
      fields.push_back('{longint'($urandom_range(0, 256)) - 128,
                         longint'($urandom_range(0, 256)) - 128, longint'($urandom_range(0, 4)) - 2,
                         longint'($urandom_range(0, 4)) - 2});
    end
    return line;
  endfunction

  function automatic search_source_t new_source();
    search_source_t source;
    int dist_cur;
    int dist_src;
    dist_cur = $urandom_range(1, 16) * (($urandom_range(0, 1) == 0) ? -1 : 1);
    dist_src = $urandom_range(1, 16) * (($urandom_range(0, 1) == 0) ? -1 : 1);
    source.dist_cur = 6'(dist_cur);
    source.dist_src = 6'(dist_src);
    source.spatial_addr = new_field(1'b0);
    source.temporal_addr = new_field(1'b1);
    return source;
  endfunction

  function automatic int pick_width();
    int unsigned width;
    unique case ($urandom_range(
        0, 5
    ))
      0: width = 16 + $urandom_range(0, 15);
      1: width = 4096 - $urandom_range(0, 40);
      default: width = 16 + $urandom_range(0, 700);
    endcase
    if (width % 16 == 0 && $urandom_range(0, 2) != 0) width = width - 3;
    if (width < 16) width = 16;
    return width;
  endfunction

  task automatic make_job(int slot);
    job_entry_t entry;
    job_t job;
    int unsigned width;
    int unsigned height;
    int unsigned src_width;
    int unsigned src_height;
    entry = '0;
    job = '0;
    width = pick_width();
    height = ($urandom_range(0, 4) == 0) ? 2304 - $urandom_range(0, 20) :
        16 + $urandom_range(0, 300);
    job.width = 13'(width);
    job.height = 12'(height);
    job.layer = 2'($urandom_range(0, 3));
    job.level_cplus = 1'($urandom_range(0, 1));
    job.depth10 = 1'($urandom_range(0, 1));
    job.range_x = 7'($urandom_range(0, 3) == 0 ? $urandom_range(49, 96) : $urandom_range(0, 48));
    job.range_y = 5'($urandom_range(0, 24));
    job.pred_enable = 8'($urandom_range(0, 255));
    if ($urandom_range(0, 3) == 0) job.pred_enable[7:2] = 6'b100000;
    if (job.layer == 0) job.pred_enable[6:2] = '0;
    // Rung ratios 2, 1.5 and 4/3, and an odd one
    unique case ($urandom_range(
        0, 3
    ))
      0: begin
        job.mv_scale_x  = 12'd512;
        job.pos_scale_x = 16'd32768;
      end
      1: begin
        job.mv_scale_x  = 12'd384;
        job.pos_scale_x = 16'd43691;
      end
      2: begin
        job.mv_scale_x  = 12'd341;
        job.pos_scale_x = 16'd49152;
      end
      default: begin
        job.mv_scale_x  = 12'($urandom_range(256, 4095));
        job.pos_scale_x = 16'($urandom_range(4096, 65535));
      end
    endcase
    if ($urandom_range(0, 1) == 0) begin
      job.mv_scale_y  = job.mv_scale_x;
      job.pos_scale_y = job.pos_scale_x;
    end else begin
      job.mv_scale_y  = 12'($urandom_range(256, 1024));
      job.pos_scale_y = 16'($urandom_range(16384, 65535));
    end
    src_width = (width * job.pos_scale_x + 65535) / 65536;
    src_height = (height * job.pos_scale_y + 65535) / 65536;
    job.src_blocks_x = 9'(min_l((src_width + 15) / 16 + $urandom_range(0, 1), 256));
    job.src_blocks_y = 8'(min_l((src_height + 15) / 16 + $urandom_range(0, 1), 144));
    if (job.src_blocks_x == 0) job.src_blocks_x = 1;
    if (job.src_blocks_y == 0) job.src_blocks_y = 1;
    for (int k = 0; k < NumJobSearches; k++) sources[slot][k] = new_source();
    // Now and then a table search names the field of another search
    for (int k = NumSearches; k < NumJobSearches; k++) begin
      unique case ($urandom_range(0, 7))
        0: sources[slot][k] = sources[slot][$urandom_range(0, k - 1)];
        1: sources[slot][k].spatial_addr = sources[slot][$urandom_range(0, k - 1)].spatial_addr;
        2: sources[slot][k].temporal_addr = sources[slot][$urandom_range(0, k - 1)].temporal_addr;
        default: ;
      endcase
    end
    for (int s = 0; s < NumSearches; s++) begin
      job.dist_cur[s] = sources[slot][s].dist_cur;
      job.dist_src[s] = sources[slot][s].dist_src;
      job.spatial_addr[s] = sources[slot][s].spatial_addr;
      job.temporal_addr[s] = sources[slot][s].temporal_addr;
    end
    entry.valid = 1'b1;
    entry.runnable = 1'b1;
    entry.started = 1'b1;
    entry.ring_index = 16'(next_ring_index);
    next_ring_index++;
    entry.job = job;
    job_table[slot] = entry;
  endtask

  // ---------------------------------------------------------------------------
  // Fake rdma: random ready, random latency, interleaved beats

  typedef struct {
    longint unsigned addr;
    read_tag_t tag;
    longint unsigned due;
    int unsigned beat;
  } burst_t;

  burst_t bursts[$];

  `include "wme_unit_read_memory.svh"
  int unsigned reads_seen;
  int unsigned stripes_accepted;
  stripe_req_t fetch_stripe;

  // Records a stripe reads for each member: the temporal blocks of its rows when
  // predictor 7 is enabled, and when any of predictors 2 to 6 is, the source rows
  // of its co-located rows (one more above and below with predictors 5 and 6) from
  // column 0 to the last co-located column (one more with predictor 4). The members
  // read one after the other in member order, each of its records once.
  int unsigned member_reads[PassSearches][longint unsigned];
  int unsigned member_reads_left[PassSearches];
  int read_member;

  function automatic void expect_reads(stripe_req_t req);
    job_t job;
    int rows;
    job  = job_table[req.slot].job;
    rows = req.two_rows ? 2 : 1;
    for (int m = 0; m < PassSearches; m++) begin
      search_source_t source;
      member_reads[m].delete();
      member_reads_left[m] = 0;
      if (!req.member_valid[m]) continue;
      source = req.member_source[m];
      if (job.pred_enable[7]) begin
        for (int row = 0; row < rows; row++) begin
          for (int bx = 0; bx < blocks_x(job); bx++) begin
            member_reads[m][temporal_record_addr(job, source, bx, req.row0 + row)]++;
            member_reads_left[m]++;
          end
        end
      end
      if (job.pred_enable[6:2] != '0) begin
        longint low_row;
        longint high_row;
        longint high_col;
        low_row = source_y(job, req.row0);
        high_row = source_y(job, req.row0 + rows - 1);
        high_col = source_x(job, blocks_x(job) - 1);
        if (job.pred_enable[5]) low_row = max_l(low_row - 1, 0);
        if (job.pred_enable[6]) high_row = min_l(high_row + 1, longint'(job.src_blocks_y) - 1);
        if (job.pred_enable[4]) high_col = min_l(high_col + 1, longint'(job.src_blocks_x) - 1);
        for (longint row = low_row; row <= high_row; row++) begin
          for (longint col = 0; col <= high_col; col++) begin
            member_reads[m][spatial_record_addr(job, source, row, col)]++;
            member_reads_left[m]++;
          end
        end
      end
    end
    read_member = 0;
  endfunction

  function automatic int unsigned reads_left();
    int unsigned left;
    left = 0;
    for (int m = 0; m < PassSearches; m++) left += member_reads_left[m];
    return left;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (stripe_req_valid && stripe_req_ready) begin
        check(reads_left() == 0, $sformatf("%0d records of the previous stripe not read",
                                           reads_left()));
        stripes_accepted++;
        fetch_stripe = stripe_req;
        expect_reads(stripe_req);
      end
      if (read_req_valid && read_req_ready) begin
        burst_t burst;
        bit expected;
        reads_seen++;
        check(read_req.addr[5:0] == 0, "read address not 64-byte aligned");
        check(read_req.slot == fetch_stripe.slot, "read with the wrong job slot");
        while (read_member < PassSearches && member_reads_left[read_member] == 0) read_member++;
        expected = read_member < PassSearches && member_reads[read_member].exists(read_req.addr);
        if (expected) expected = member_reads[read_member][read_req.addr] != 0;
        check(expected, $sformatf("read at %h is not a record of member %0d of the stripe",
                                  read_req.addr, read_member));
        if (expected) begin
          member_reads[read_member][read_req.addr]--;
          member_reads_left[read_member]--;
        end
        queue_burst(burst, 2, 80);
      end
    end
  end

  always @(negedge clk) begin
    read_req_ready <= ($urandom_range(0, 3) != 0);
    read_beat_valid <= 1'b0;
    read_beat <= '0;
    if (abort) begin
      bursts.delete();
    end else if (bursts.size() != 0 && $urandom_range(0, 5) != 0) begin
      int pick;
      pick = pick_due_burst();
      if (pick >= 0) begin
        read_beat_t beat;
        beat = beat_of(bursts[pick]);
        beat.data = {hash64(bursts[pick].addr + 1), hash64(bursts[pick].addr + 2)};
        if (bursts[pick].beat == 0) beat.data[31:0] = record_word(bursts[pick].addr);
        read_beat_valid <= 1'b1;
        read_beat <= beat;
        beat_sent(pick);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Centres and predictors

  typedef struct {
    stripe_req_t req;
    vec_t centre[PassSearches];
  } expected_centre_t;

  expected_centre_t expected_centres[$];
  stripe_center_t received_centres[$];
  ime_cmd_t expected_cmds[$];
  int unsigned centres_seen;
  int unsigned cmds_seen;
  int depth_cmds[2];
  int unsigned clamped_preds;

  always @(negedge clk) begin
    stripe_center_ready <= ($urandom_range(0, 3) != 0);
    ime_cmd_ready <= ($urandom_range(0, 2) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && !abort && stripe_center_valid && stripe_center_ready) begin
      centres_seen++;
      if (expected_centres.size() == 0) begin
        check(1'b0, "centre without a stripe request");
      end else begin
        expected_centre_t want;
        want = expected_centres.pop_front();
        check(
            stripe_center.slot == want.req.slot && stripe_center.member_valid ==
              want.req.member_valid,
            "centre for the wrong stripe");
        for (int m = 0; m < PassSearches; m++) begin
          if (want.req.member_valid[m]) begin
            check(
                longint'(stripe_center.member_center[m].x) == want.centre[m].x &&
                  longint'(stripe_center.member_center[m].y) == want.centre[m].y,
                $sformatf(
                "stripe row %0d member %0d (search %0d): centre (%0d,%0d), expected (%0d,%0d)",
                want.req.row0,
                m,
                want.req.member_search[m],
                stripe_center.member_center[m].x,
                stripe_center.member_center[m].y,
                want.centre[m].x,
                want.centre[m].y
                ));
          end
        end
        received_centres.push_back(stripe_center);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !abort && ime_cmd_valid && ime_cmd_ready) begin
      cmds_seen++;
      if (expected_cmds.size() == 0) begin
        check(1'b0, "ime command without a search");
      end else begin
        ime_cmd_t want;
        bit same;
        want = expected_cmds.pop_front();
        check(ime_cmd.search.depth10 == job_table[want.search.slot].job.depth10,
              "ime command depth differs from its job's");
        depth_cmds[ime_cmd.search.depth10]++;
        same = (ime_cmd.search == want.search) && (ime_cmd.pred_valid == want.pred_valid) &&
            (ime_cmd.cost_pred == want.cost_pred);
        for (int i = 0; i < NumPredictors; i++) begin
          if (want.pred_valid[i] && ime_cmd.pred[i] != want.pred[i]) same = 1'b0;
        end
        if (!same) begin
          $display("search %0d index %0d member %0d block (%0d,%0d) slot %0d:",
                   want.search.search, want.search.index, want.search.member, want.search.bx,
                   want.search.by, want.search.slot);
          for (int i = 0; i < NumPredictors; i++) begin
            $display("  pred %0d valid %0d got (%0d,%0d) want (%0d,%0d)", i, want.pred_valid[i],
                     ime_cmd.pred[i].x, ime_cmd.pred[i].y, want.pred[i].x, want.pred[i].y);
          end
          $display("  cost pred got (%0d,%0d) want (%0d,%0d)", ime_cmd.cost_pred.x,
                   ime_cmd.cost_pred.y, want.cost_pred.x, want.cost_pred.y);
        end
        check(same, "ime command differs from the predictor formulas");
      end
    end
  end

  // The search's own sources, found by its k and not by its member
  function automatic ime_cmd_t expected_cmd(search_t sent);
    ime_cmd_t cmd;
    job_t job;
    search_source_t source;
    vec_t preds[8];
    vec_t p;
    longint cx;
    longint cy;
    job = job_table[sent.slot].job;
    source = sources[sent.slot][NumSearches*int'(sent.index)+int'(sent.search)];
    block_predictors(job, source, sent.bx, sent.by, preds);
    cx = longint'(sent.center.x);
    cy = longint'(sent.center.y);
    cmd = '0;
    cmd.search = sent;
    cmd.pred_valid = job.pred_enable;
    p = primary(job, source, sent.bx, sent.by);
    cmd.cost_pred.x = 16'(p.x);
    cmd.cost_pred.y = 16'(p.y);
    for (int i = 0; i < NumPredictors; i++) begin
      longint x;
      longint y;
      if (i == 1) begin
        x = cx;
        y = cy;
      end else begin
        x = (preds[i].x + 2) >>> 2;
        y = (preds[i].y + 2) >>> 2;
      end
      if (x < cx - job.range_x || x > cx + job.range_x ||
          y < cy - job.range_y || y > cy + job.range_y) begin
        clamped_preds++;
      end
      cmd.pred[i].x = 16'(clamp_l(x, cx - job.range_x, cx + job.range_x));
      cmd.pred[i].y = 16'(clamp_l(y, cy - job.range_y, cy + job.range_y));
    end
    return cmd;
  endfunction

  // ---------------------------------------------------------------------------
  // Walks: stripe requests one ahead of the searches, as sched issues them

  // Drivers take their handshakes from monitors so that they never read a signal
  // right at the clock edge
  int unsigned stripe_handshakes;
  int unsigned search_handshakes;

  always @(posedge clk) begin
    if (rst_n && stripe_req_valid && stripe_req_ready) stripe_handshakes++;
    if (rst_n && search_valid && search_ready) begin
      search_handshakes++;
      expected_cmds.push_back(expected_cmd(search));
    end
  end

  task automatic send_stripe(stripe_req_t req);
    expected_centre_t want;
    job_t job;
    int unsigned start;
    job = job_table[req.slot].job;
    want.req = req;
    for (int m = 0; m < PassSearches; m++) begin
      if (req.member_valid[m]) begin
        want.centre[m] = stripe_centre(job, sources[req.slot][req.member_search[m]], req.row0,
                                       req.two_rows);
      end else begin
        want.centre[m] = '{0, 0};
      end
    end
    expected_centres.push_back(want);
    while ($urandom_range(0, 2) == 0) @(negedge clk);
    start = stripe_handshakes;
    stripe_req_valid = 1'b1;
    stripe_req = req;
    do @(negedge clk); while (stripe_handshakes == start);
    stripe_req_valid = 1'b0;
    stripe_req = 'x;
  endtask

  task automatic send_search(search_t sent);
    int unsigned start;
    while ($urandom_range(0, 3) == 0) @(negedge clk);
    start = search_handshakes;
    search_valid = 1'b1;
    search = sent;
    do @(negedge clk); while (search_handshakes == start);
    search_valid = 1'b0;
    search = 'x;
  endtask

  function automatic search_t random_search(int slot, job_search_t k, int member, int bx, int by,
                                            mv_t centre);
    search_t sent;
    sent.slot = 2'(slot);
    sent.search = k[1:0];
    sent.index = k[3:2];
    sent.member = member_t'(member);
    sent.pass = pass_id_t'($urandom_range(0, MaxPasses - 1));
    sent.pass_last = 1'($urandom_range(0, 1));
    sent.bi_hold = 1'($urandom_range(0, 1));
    sent.record_addr = line_addr_t'($urandom);
    sent.bx = 8'(bx);
    sent.by = 8'(by);
    sent.window = 2'($urandom_range(0, 3));
    sent.chained = 1'($urandom_range(0, 1));
    sent.seq_left = 16'($urandom);
    sent.seq_right = 16'($urandom);
    sent.win_x0 = 14'($urandom);
    sent.win_y0 = 14'($urandom);
    sent.center = centre;
    // A shared centre of a pair, or one far from the stripe's own
    unique case ($urandom_range(
        0, 7
    ))
      0: sent.center.x = centre.x + 16 * ($urandom_range(0, 8) - 4);
      1: sent.center.y = centre.y + 4 * ($urandom_range(0, 8) - 4);
      2: begin
        sent.center.x = 16 * ($urandom_range(0, 400) - 200);
        sent.center.y = 4 * ($urandom_range(0, 400) - 200);
      end
      default: ;
    endcase
    sent.cur_new = 1'($urandom_range(0, 1));
    sent.release_valid = 1'($urandom_range(0, 1));
    sent.release_seq = 16'($urandom);
    sent.bi_pair = 1'($urandom_range(0, 1));
    sent.block_index = 16'($urandom);
    sent.row_end = 1'b0;
    sent.rows_done = '0;
    sent.first = 1'b0;
    sent.last = 1'b0;
    sent.depth10 = job_table[slot].job.depth10;
    return sent;
  endfunction

  // Stripe requests of one walk, with its members in walk order. Member slots past
  // the last carry junk that mvp must ignore.
  int unsigned eight_member_stripes;
  int unsigned shared_source_stripes;
  int unsigned unordered_stripes;
  int unsigned renumbered_stripes;

  function automatic void walk_requests(int slot, job_search_t members[$], int stripe_list[$],
                                        ref stripe_req_t reqs[$]);
    job_t job;
    int   rows_per_stripe;
    job = job_table[slot].job;
    rows_per_stripe = job.level_cplus ? 2 : 1;
    foreach (stripe_list[i]) begin
      stripe_req_t req;
      req = '0;
      req.slot = 2'(slot);
      req.picture = members[0][1];
      for (int m = 0; m < PassSearches; m++) begin
        if (m < members.size()) begin
          req.member_valid[m] = 1'b1;
          req.member_search[m] = members[m];
          req.member_source[m] = sources[slot][members[m]];
        end else begin
          req.member_search[m] = job_search_t'($urandom);
          req.member_source[m] = {$urandom, $urandom, $urandom};
        end
      end
      req.row0 = 8'(stripe_list[i] * rows_per_stripe);
      req.two_rows = job.level_cplus && (stripe_list[i] * 2 + 1 < blocks_y(job));
      // The first stripe of a walk may come without its flag, as in the second walk
      // of a pair job
      req.first = (i == 0) && ($urandom_range(0, 2) != 0);
      req.last = (i == stripe_list.size() - 1);
      reqs.push_back(req);
    end
    if (members.size() == PassSearches) eight_member_stripes += stripe_list.size();
    for (int m = 1; m < members.size(); m++) begin
      if (members[m] < members[m-1]) begin
        unordered_stripes += stripe_list.size();
        break;
      end
    end
    foreach (members[m]) begin
      if (members[m] < NumSearches && int'(members[m]) != m) begin
        renumbered_stripes += stripe_list.size();
        break;
      end
    end
    begin
      bit shared;
      shared = 1'b0;
      foreach (members[m]) begin
        for (int n = 0; n < m; n++) begin
          if (sources[slot][members[m]].spatial_addr == sources[slot][members[n]].spatial_addr ||
              sources[slot][members[m]].temporal_addr == sources[slot][members[n]].temporal_addr) begin
            shared = 1'b1;
          end
        end
      end
      if (shared) shared_source_stripes += stripe_list.size();
    end
  endfunction

  // Stripes in order, each followed by the searches of its blocks once its centres are back.
  // The requests run ahead of the searches as far as mvp takes them, so the first stripes of a
  // walk are requested while the previous walk's last stripe is searched.
  int searching_index;
  int overlapped_stripes;

  task automatic run_stripes(stripe_req_t reqs[$]);
    fork
      begin
        foreach (reqs[i]) begin
          send_stripe(reqs[i]);
          if (i > 0 && reqs[i].slot != reqs[i-1].slot && searching_index < i) begin
            overlapped_stripes++;
          end
        end
      end
      begin
        foreach (reqs[i]) begin
          stripe_center_t centre;
          job_t job;
          searching_index = i;
          job = job_table[reqs[i].slot].job;
          while (received_centres.size() == 0) @(negedge clk);
          centre = received_centres.pop_front();
          for (int bx = 0; bx < blocks_x(job); bx++) begin
            for (int row = 0; row < (reqs[i].two_rows ? 2 : 1); row++) begin
              for (int m = 0; m < PassSearches; m++) begin
                if (reqs[i].member_valid[m]) begin
                  send_search(random_search(reqs[i].slot, reqs[i].member_search[m], m, bx,
                                            reqs[i].row0 + row, centre.member_center[m]));
                end
              end
            end
          end
        end
        searching_index = reqs.size();
      end
    join
  endtask

  task automatic run_walk(int slot, job_search_t members[$], int stripe_list[$]);
    stripe_req_t reqs[$];
    walk_requests(slot, members, stripe_list, reqs);
    run_stripes(reqs);
  endtask

  // Stripes of a walk: the top, a few in the middle and the bottom
  function automatic void pick_stripes(job_t job, output int stripe_list[$]);
    int stripes;
    stripes = job.level_cplus ? (blocks_y(job) + 1) / 2 : blocks_y(job);
    stripe_list.delete();
    if (stripes <= 6) begin
      for (int t = 0; t < stripes; t++) stripe_list.push_back(t);
    end else begin
      stripe_list.push_back(0);
      stripe_list.push_back(1);
      stripe_list.push_back($urandom_range(2, stripes - 3));
      stripe_list.push_back(stripes - 2);
      stripe_list.push_back(stripes - 1);
    end
  endfunction

  // Members of a walk without further references: the searches of a mask in s order
  function automatic void mask_members(logic [NumSearches-1:0] mask, output job_search_t members[$]);
    members.delete();
    for (int s = 0; s < NumSearches; s++) if (mask[s]) members.push_back(job_search_t'(s));
  endfunction

  // Members of a pass: the searches of the pictures, lists and indexes drawn, in the
  // order picture, index, list, and at most eight (four with aggregation). Now and
  // then the order is shuffled, which mvp must not mind.
  function automatic void pass_members(output job_search_t members[$]);
    logic [NumSearches-1:0] lists;
    logic [NumRefIndexes-1:0] indexes;
    int limit;
    do lists = 4'($urandom_range(1, 15)); while (lists == '0);
    do indexes = 4'($urandom_range(1, 15)); while (indexes == '0);
    limit = ($urandom_range(0, 2) == 0) ? PassSearches / 2 : PassSearches;
    members.delete();
    for (int picture = 0; picture < 2; picture++) begin
      for (int index = 0; index < NumRefIndexes; index++) begin
        for (int list = 0; list < 2; list++) begin
          if (lists[2*picture+list] && indexes[index]) begin
            members.push_back(job_search_t'(NumSearches * index + 2 * picture + list));
          end
        end
      end
    end
    while (members.size() > limit) members.delete($urandom_range(0, members.size() - 1));
    if ($urandom_range(0, 4) == 0) members.shuffle();
  endfunction

  function automatic void random_members(output job_search_t members[$]);
    if ($urandom_range(0, 2) == 0) begin
      logic [NumSearches-1:0] mask;
      do mask = 4'($urandom_range(1, 15)); while (mask == '0);
      mask_members(mask, members);
    end else begin
      pass_members(members);
    end
  endfunction

  task automatic wait_idle(int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (!(idle && expected_cmds.size() == 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(idle && expected_cmds.size() == 0 && expected_centres.size() == 0, what);
  endtask

  task automatic run_round();
    for (int slot = 0; slot < JobSlots; slot++) begin
      job_search_t members[$];
      int stripe_list[$];
      pick_stripes(job_table[slot].job, stripe_list);
      random_members(members);
      run_walk(slot, members, stripe_list);
    end
  endtask

  // The walks of every slot back to back, as the scheduler overlaps a job boundary
  task automatic run_round_overlapped();
    stripe_req_t reqs[$];
    for (int slot = 0; slot < JobSlots; slot++) begin
      job_search_t members[$];
      int stripe_list[$];
      pick_stripes(job_table[slot].job, stripe_list);
      random_members(members);
      walk_requests(slot, members, stripe_list, reqs);
    end
    run_stripes(reqs);
  endtask

  // Directed walks, one a slot, with predictors 2 and 7 on so that both fields count
  task automatic run_directed();
    job_search_t members[$];
    int stripe_list[$];
    for (int slot = 0; slot < JobSlots; slot++) job_table[slot].job.pred_enable[7:2] = 6'b111111;

    // Pair with pairing and two references a list: eight members on their own fields,
    // in walk order and so not in k order
    members = '{0, 1, 4, 5, 2, 3, 6, 7};
    foreach (members[m]) sources[0][members[m]] = new_source();
    pick_stripes(job_table[0].job, stripe_list);
    run_walk(0, members, stripe_list);

    // Members on the same fields: (0, 1) repeats (0, 0), (1, 1) shares the spatial
    // field of (1, 0) with other distances, and (0, 2) the temporal field of (0, 1)
    members = '{0, 1, 4, 5, 8, 12};
    foreach (members[m]) sources[1][members[m]] = new_source();
    sources[1][4] = sources[1][0];
    sources[1][5].spatial_addr = sources[1][1].spatial_addr;
    sources[1][8].temporal_addr = sources[1][4].temporal_addr;
    pick_stripes(job_table[1].job, stripe_list);
    run_walk(1, members, stripe_list);

    // Pair with pairing clear and no further references: picture A with members 0
    // and 1 on s 0 and 1, then picture B with members 0 and 1 on s 2 and 3
    pick_stripes(job_table[2].job, stripe_list);
    mask_members(4'b0011, members);
    run_walk(2, members, stripe_list);
    mask_members(4'b1100, members);
    run_walk(2, members, stripe_list);

    // P picture with one list, and picture B of a pair with list 0 only
    pick_stripes(job_table[3].job, stripe_list);
    mask_members(4'b0001, members);
    run_walk(3, members, stripe_list);
    mask_members(4'b0100, members);
    run_walk(3, members, stripe_list);
  endtask

  function automatic void clear_reads();
    for (int m = 0; m < PassSearches; m++) begin
      member_reads[m].delete();
      member_reads_left[m] = 0;
    end
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    reads_seen = 0;
    stripes_accepted = 0;
    centres_seen = 0;
    cmds_seen = 0;
    stripe_handshakes = 0;
    search_handshakes = 0;
    saturated_spatial = 0;
    overlapped_stripes = 0;
    depth_cmds = '{0, 0};
    searching_index = 0;
    saturated_temporal = 0;
    clamped_left = 0;
    clamped_right = 0;
    clamped_top = 0;
    clamped_bottom = 0;
    clamped_preds = 0;
    eight_member_stripes = 0;
    shared_source_stripes = 0;
    unordered_stripes = 0;
    renumbered_stripes = 0;
    clear_reads();
    field_line = FieldBase;
    next_ring_index = 0;
    rst_n = 1'b0;
    abort = 1'b0;
    stripe_req_valid = 1'b0;
    stripe_req = '0;
    search_valid = 1'b0;
    search = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(idle, "not idle after reset");

    for (int round = 0; round < NumRounds; round++) begin
      for (int slot = 0; slot < JobSlots; slot++) make_job(slot);
      if (round == 0) begin
        run_directed();
        wait_idle(20000, "not idle after the directed walks");
        for (int slot = 0; slot < JobSlots; slot++) make_job(slot);
      end
      if (round % 2 == 1) run_round_overlapped();
      else run_round();
      wait_idle(20000, "not idle after a round");

      // Abort in the middle of a walk, then run a walk from the top
      if (round == 2) begin
        fork
          run_round();
        join_none
        repeat ($urandom_range(200, 3000)) @(negedge clk);
        disable fork;
        stripe_req_valid = 1'b0;
        search_valid = 1'b0;
        abort = 1'b1;
        repeat (4) @(negedge clk);
        expected_centres.delete();
        received_centres.delete();
        expected_cmds.delete();
        clear_reads();
        abort = 1'b0;
        @(negedge clk);
        check(idle, "not idle after abort");
      end
    end

    $display("%0d stripes, %0d centres, %0d commands, %0d reads, %0d clamped predictors",
             stripes_accepted, centres_seen, cmds_seen, reads_seen, clamped_preds);
    $display("centre clamps: left %0d, right %0d, top %0d, bottom %0d", clamped_left,
             clamped_right, clamped_top, clamped_bottom);
    $display("saturated vectors: spatial %0d, temporal %0d", saturated_spatial, saturated_temporal);
    $display("stripes requested while another slot's stripe was searched: %0d", overlapped_stripes);
    check(overlapped_stripes != 0, "no stripe request overlapped the previous walk");
    $display("stripes with eight members %0d, members on a shared field %0d, members out of k order %0d, members numbered apart from s %0d",
             eight_member_stripes, shared_source_stripes, unordered_stripes, renumbered_stripes);
    check(eight_member_stripes != 0 && shared_source_stripes != 0 && unordered_stripes != 0 &&
          renumbered_stripes != 0, "a kind of member plan never ran");
    check(reads_left() == 0, "records of the last stripe not read");
    $display("ime commands of 8-bit jobs %0d, of 10-bit jobs %0d", depth_cmds[0], depth_cmds[1]);
    check(depth_cmds[0] != 0 && depth_cmds[1] != 0, "ime commands of both depths");
    check(saturated_spatial != 0 && saturated_temporal != 0, "no vector saturated");
    check(clamped_left != 0 && clamped_right != 0 && clamped_top != 0 && clamped_bottom != 0,
          "a picture edge never clamped a centre");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wme_mvp failed");
    $finish;
  end

  initial begin
    #(2 * WatchdogCycles);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule
