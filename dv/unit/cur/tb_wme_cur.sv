// Unit testbench of wme_cur
module tb_wme_cur;

  import wme_pkg::*;

  localparam wme_cfg_t Cfg = WmeDefaultCfg;
  localparam int unsigned NumCommands = 1500;
  localparam int unsigned AbortAt = 700;
  localparam int unsigned PacedCommands = 200;
  localparam int unsigned WatchdogCycles = 400000;

  logic clk;
  logic rst_n;

  job_entry_t [JobSlots-1:0] job_table;

  logic cur_cmd_valid;
  logic cur_cmd_ready;
  cur_cmd_t cur_cmd;
  logic read_req_valid;
  logic read_req_ready;
  read_req_t read_req;
  logic read_beat_valid;
  read_beat_t read_beat;
  logic block_valid;
  logic block_ready;
  block_t block;
  logic abort;
  logic idle;

  wme_cur #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_table_i(job_table),
      .cur_cmd_valid_i(cur_cmd_valid),
      .cur_cmd_ready_o(cur_cmd_ready),
      .cur_cmd_i(cur_cmd),
      .read_req_valid_o(read_req_valid),
      .read_req_ready_i(read_req_ready),
      .read_req_o(read_req),
      .read_beat_valid_i(read_beat_valid),
      .read_beat_i(read_beat),
      .block_valid_o(block_valid),
      .block_ready_i(block_ready),
      .block_o(block),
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
      if (failed < 20) $error("%s", what);
    end
  endtask

  // Memory: every byte is a hash of its address, so bytes past the picture edge
  // differ from the edge pixels they must be replaced with
  function automatic logic [7:0] mem_byte(longint unsigned addr);
    longint unsigned h;
    h = addr * 64'h9E3779B97F4A7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58476D1CE4E5B9;
    return h[39:32];
  endfunction

  // Specification: pixel (x, y) of a tiled picture
  function automatic logic [7:0] pixel(longint unsigned base, int unsigned stride, int unsigned x,
                                       int unsigned y);
    return mem_byte(base + (y / 4) * stride * 64 + (x / 16) * 64 + (y % 4) * 16 + (x % 16));
  endfunction

  // Specification: byte address of the LSB plane of a 10-bit picture
  function automatic longint unsigned lsb_plane(longint unsigned base, int unsigned stride,
                                                int unsigned height);
    return base + longint'(stride) * ((height + 3) / 4) * 64;
  endfunction

  // Specification: low bits of sample (x, y) of a 10-bit picture
  function automatic logic [1:0] low_bits(longint unsigned base, int unsigned stride,
                                          int unsigned height, int unsigned x, int unsigned y);
    logic [7:0] data;
    data = mem_byte(lsb_plane(base, stride, height) + (y / 16) * stride * 64 + (x / 16) * 64 +
                    ((y % 16) / 4) * 16 + (y % 4) * 4 + (x % 16) / 4);
    return data[2*(x%4)+:2];
  endfunction

  // Sample value: the byte for an 8-bit job, 4 * msb + lsb for a 10-bit one
  function automatic pixel_t sample(longint unsigned base, job_t job, int unsigned x,
                                    int unsigned y);
    int unsigned value;
    value = pixel(base, job.stride, x, y);
    if (job.depth10) value = 4 * value + low_bits(base, job.stride, job.height, x, y);
    return pixel_t'(value);
  endfunction

  function automatic int unsigned min_int(int unsigned a, int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Job table
  task automatic make_job(int slot);
    job_entry_t  entry;
    int unsigned width;
    int unsigned height;
    entry = '0;
    // Widths off the 16 grid; heights on the 16 grid, on the 4 grid only, or off both
    do begin
      width = 16 + $urandom_range(0, 400);
    end while (width % 16 == 0);
    height = 16 + 4 * $urandom_range(0, 75);
    unique case ($urandom_range(
        0, 2
    ))
      0: height = height - height % 16;
      1: if (height % 16 == 0) height = height + 4;
      default: height = height + $urandom_range(1, 3);
    endcase
    // Slots 0 and 1 always end inside a block row, at either depth
    if (slot < 2 && height % 16 == 0) height = height + $urandom_range(1, 15);
    if (slot == 3) begin
      width  = 4096;
      height = 2304;
    end
    entry.valid = 1'b1;
    entry.runnable = 1'b1;
    entry.job.width = 13'(width);
    entry.job.height = 12'(height);
    entry.job.stride = 16'((width + 15) / 16 + $urandom_range(0, 5));
    entry.job.cur_a_addr = $urandom_range(0, 32'h00FF_FFFF) | (32'(slot) << 28);
    entry.job.cur_b_addr = $urandom_range(0, 32'h00FF_FFFF) | (32'(slot) << 28) | 32'h0800_0000;
    // Slots 0 and 1 always hold one job of each depth
    if (slot == 0) entry.job.depth10 = 1'b1;
    else if (slot == 1) entry.job.depth10 = 1'b0;
    else entry.job.depth10 = 1'($urandom_range(0, 1));
    job_table[slot] = entry;
  endtask

  // Commands and their expected reads and blocks. The reads of one command may
  // come in any order, but the commands' reads must not mix.
  typedef struct {
    longint unsigned addr;
    int unsigned command;
    bit lsb;
  } expected_read_t;

  cur_cmd_t expected_blocks[$];
  expected_read_t expected_reads[$];
  int unsigned commands_sent;
  int unsigned blocks_seen;
  int unsigned reads_seen;
  int unsigned lsb_reads_seen;
  int unsigned lsb_reads_total;
  int unsigned deep_commands;

  // Cover counts
  int unsigned blocks_of_depth[2];
  int unsigned right_edge_blocks[2];
  int unsigned bottom_edge_blocks[2];
  int unsigned depth_changes;
  bit last_block_depth;
  bit alternate_depth;
  bit deep_only;
  bit last_cmd_depth;

  function automatic longint unsigned picture_base(cur_cmd_t cmd);
    job_t job;
    job = job_table[cmd.slot].job;
    return longint'(cmd.picture ? job.cur_b_addr : job.cur_a_addr) * 64;
  endfunction

  function automatic cur_cmd_t random_cmd();
    cur_cmd_t cmd;
    job_t job;
    int unsigned bw;
    int unsigned bh;
    // Alternating runs take a slot of the other depth than the last command's, and
    // 10-bit runs a slot of a 10-bit job
    do begin
      cmd.slot = 2'($urandom_range(0, JobSlots - 1));
    end while ((alternate_depth && job_table[cmd.slot].job.depth10 == last_cmd_depth) ||
               (deep_only && !job_table[cmd.slot].job.depth10));
    cmd.picture = 1'($urandom_range(0, 1));
    job = job_table[cmd.slot].job;
    cmd.depth10 = job.depth10;
    bw = (int'(job.width) + 15) / 16;
    bh = (int'(job.height) + 15) / 16;
    // Favour the right and bottom edges
    cmd.bx = 8'(($urandom_range(0, 2) == 0) ? bw - 1 : $urandom_range(0, bw - 1));
    cmd.by = 8'(($urandom_range(0, 2) == 0) ? bh - 1 : $urandom_range(0, bh - 1));
    return cmd;
  endfunction

  task automatic expect_cmd(cur_cmd_t cmd);
    job_t job;
    int unsigned last_tile_row;
    expected_read_t read;
    job = job_table[cmd.slot].job;
    last_tile_row = (int'(job.height) + 3) / 4 - 1;
    expected_blocks.push_back(cmd);
    read.command = commands_sent;
    read.lsb = 1'b0;
    for (int i = 0; i < 4; i++) begin
      read.addr = picture_base(cmd) + longint'(min_int(4 * cmd.by + i, last_tile_row)) *
          job.stride * 64 + longint'(cmd.bx) * 64;
      expected_reads.push_back(read);
    end
    // LSB tile (bx, by) of a 10-bit block
    if (job.depth10) begin
      read.lsb  = 1'b1;
      read.addr = lsb_plane(picture_base(cmd), job.stride, job.height) +
          longint'(cmd.by) * job.stride * 64 + longint'(cmd.bx) * 64;
      expected_reads.push_back(read);
      deep_commands++;
    end
  endtask

  // Fake rdma: random ready, random latency, beats interleaved across bursts
  typedef struct {
    longint unsigned addr;
    read_tag_t tag;
    longint unsigned due;
    int unsigned beat;
    bit lsb;
  } burst_t;

  burst_t bursts[$];

  `include "wme_unit_read_memory.svh"
  bit memory_enable;
  bit memory_eager;
  int unsigned latency_min;
  int unsigned latency_max;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (read_req_valid && read_req_ready && !abort) begin
        burst_t burst;
        reads_seen++;
        check(read_req.addr[5:0] == 0, "read address not 64-byte aligned");
        burst.lsb = 1'b0;
        if (expected_reads.size() == 0) begin
          check(1'b0, $sformatf("unexpected read at %h", read_req.addr));
        end else begin
          int match;
          match = -1;
          for (int i = 0; i < expected_reads.size(); i++) begin
            if (expected_reads[i].command != expected_reads[0].command) break;
            if (match < 0 && expected_reads[i].addr == longint'(read_req.addr)) match = i;
          end
          check(match >= 0, $sformatf(
                "read at %h is not one of command %0d's, first expected %h", read_req.addr,
                expected_reads[0].command, expected_reads[0].addr));
          if (match >= 0) begin
            burst.lsb = expected_reads[match].lsb;
            if (burst.lsb) begin
              lsb_reads_seen++;
              lsb_reads_total++;
            end
            expected_reads.delete(match);
          end else begin
            expected_reads.pop_front();
          end
        end
        queue_burst(burst, latency_min, latency_max);
      end
    end
  end

  always @(negedge clk) begin
    read_req_ready <= memory_enable && (memory_eager || $urandom_range(0, 3) != 0);
    read_beat_valid <= 1'b0;
    read_beat <= '0;
    if (abort) begin
      bursts.delete();
    end else if (bursts.size() != 0 && (memory_eager || $urandom_range(0, 4) != 0)) begin
      int pick;
      pick = pick_due_burst();
      if (pick >= 0) begin
        read_beat_t beat;
        beat = beat_of(bursts[pick]);
        for (int b = 0; b < 16; b++) begin
          beat.data[8*b+:8] = mem_byte(bursts[pick].addr + 16 * bursts[pick].beat + b);
        end
        read_beat_valid <= 1'b1;
        read_beat <= beat;
        beat_sent(pick);
      end
    end
  end

  // Block consumer: random ready, or paced like ime with one block per period
  bit consumer_enable;
  bit consumer_paced;
  int unsigned pace_count;
  int unsigned paced_blocks;
  int unsigned starved_cycles;

  // The paced consumer asks for its next block 64 cycles after taking one
  always @(negedge clk) begin
    if (!consumer_paced) block_ready <= consumer_enable && ($urandom_range(0, 2) != 0);
    else block_ready <= (pace_count >= 63);
  end

  always @(posedge clk) begin
    if (consumer_paced) begin
      if (block_ready && block_valid) begin
        paced_blocks++;
        pace_count = 0;
      end else begin
        pace_count++;
        if (block_ready && paced_blocks >= 10) starved_cycles++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && block_valid && block_ready && !abort) begin
      cur_cmd_t cmd;
      job_t job;
      longint unsigned base;
      int unsigned errors;
      blocks_seen++;
      if (expected_blocks.size() == 0) begin
        check(1'b0, "block without a command");
      end else begin
        cmd = expected_blocks.pop_front();
        job = job_table[cmd.slot].job;
        base = picture_base(cmd);
        errors = 0;
        for (int r = 0; r < 16; r++) begin
          for (int c = 0; c < 16; c++) begin
            pixel_t want;
            want = sample(
              base,
              job,
              min_int(
                16 * cmd.bx + c, job.width - 1
              ),
              min_int(
                16 * cmd.by + r, job.height - 1)
            );
            if (block[r][c] !== want) begin
              errors++;
              if (errors == 1) begin
                $display(
                    "block (%0d,%0d) slot %0d pic %0d W %0d H %0d depth10 %0d: pixel [%0d][%0d] %h, expected %h",
                    cmd.bx, cmd.by, cmd.slot, cmd.picture, job.width, job.height, job.depth10,
                    r, c, block[r][c], want);
              end
            end
          end
        end
        check(errors == 0, "block pixels differ from the replication formula");
        blocks_of_depth[cmd.depth10]++;
        if (16 * cmd.bx + 16 > job.width) right_edge_blocks[cmd.depth10]++;
        if (16 * cmd.by + 16 > job.height) bottom_edge_blocks[cmd.depth10]++;
        if (blocks_seen > 1 && cmd.depth10 != last_block_depth) depth_changes++;
        last_block_depth = cmd.depth10;
      end
    end
  end

  // Command driver; the handshake is taken from the monitor so that the driver
  // never reads a signal right at the clock edge
  int unsigned handshakes;

  always @(posedge clk) begin
    if (rst_n && cur_cmd_valid && cur_cmd_ready) begin
      handshakes++;
      expect_cmd(cur_cmd);
      commands_sent++;
      last_cmd_depth = cur_cmd.depth10;
    end
  end

  task automatic send_commands(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      cur_cmd_t cmd;
      int unsigned start;
      cmd = random_cmd();
      while ($urandom_range(0, 3) == 0) @(negedge clk);
      start = handshakes;
      cur_cmd_valid = 1'b1;
      cur_cmd = cmd;
      do @(negedge clk); while (handshakes == start);
      cur_cmd_valid = 1'b0;
      cur_cmd = 'x;
    end
  endtask

  task automatic wait_idle(int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (!(idle && expected_blocks.size() == 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(idle && expected_blocks.size() == 0 && expected_reads.size() == 0, what);
  endtask

  function automatic bit lsb_burst_in_flight();
    foreach (bursts[i]) if (bursts[i].lsb) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    commands_sent = 0;
    handshakes = 0;
    blocks_seen = 0;
    reads_seen = 0;
    lsb_reads_seen = 0;
    lsb_reads_total = 0;
    deep_commands = 0;
    depth_changes = 0;
    last_block_depth = 1'b0;
    alternate_depth = 1'b0;
    deep_only = 1'b0;
    last_cmd_depth = 1'b0;
    blocks_of_depth = '{0, 0};
    right_edge_blocks = '{0, 0};
    bottom_edge_blocks = '{0, 0};
    memory_enable = 1'b1;
    memory_eager = 1'b0;
    latency_min = 3;
    latency_max = 60;
    consumer_enable = 1'b1;
    consumer_paced = 1'b0;
    pace_count = 0;
    paced_blocks = 0;
    starved_cycles = 0;
    rst_n = 1'b0;
    abort = 1'b0;
    cur_cmd_valid = 1'b0;
    cur_cmd = '0;
    for (int s = 0; s < JobSlots; s++) make_job(s);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(idle, "not idle after reset");

    send_commands(AbortAt / 2);
    alternate_depth = 1'b1;
    send_commands(AbortAt - AbortAt / 2);
    alternate_depth = 1'b0;
    wait_idle(20000, "not idle after the first run");
    check(lsb_reads_seen == deep_commands, $sformatf(
          "%0d LSB reads for %0d 10-bit blocks", lsb_reads_seen, deep_commands));

    // Abort with MSB and LSB reads and blocks in flight, then carry on
    fork
      send_commands(20);
    join_none
    begin
      int unsigned waited;
      waited = 0;
      repeat (10) @(negedge clk);
      while (!lsb_burst_in_flight() && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      check(lsb_burst_in_flight(), "no LSB burst in flight at the abort");
    end
    disable fork;
    cur_cmd_valid = 1'b0;
    abort = 1'b1;
    repeat (3) @(negedge clk);
    expected_blocks.delete();
    expected_reads.delete();
    lsb_reads_seen = 0;
    deep_commands = 0;
    abort = 1'b0;
    @(negedge clk);
    check(idle, "not idle after abort");

    // New geometry, then a run where the consumer stalls for long stretches
    for (int s = 0; s < JobSlots; s++) make_job(s);
    fork
      begin
        repeat (20) begin
          repeat ($urandom_range(50, 400)) @(negedge clk);
          consumer_enable = !consumer_enable;
        end
        consumer_enable = 1'b1;
      end
    join_none
    send_commands(NumCommands - AbortAt);
    consumer_enable = 1'b1;
    wait_idle(50000, "not idle at the end");
    check(reads_seen >= 4 * blocks_seen, "fewer than four reads per block");

    // Cover points of both depths
    for (int depth = 0; depth < 2; depth++) begin
      $display("depth10 %0d: %0d blocks, %0d at the right edge, %0d at the bottom edge", depth,
               blocks_of_depth[depth], right_edge_blocks[depth], bottom_edge_blocks[depth]);
      check(blocks_of_depth[depth] != 0, $sformatf("no block with depth10 %0d", depth));
      check(right_edge_blocks[depth] != 0, $sformatf("no right edge block with depth10 %0d",
                                                       depth));
      check(bottom_edge_blocks[depth] != 0, $sformatf("no bottom edge block with depth10 %0d",
                                                        depth));
    end
    $display("%0d depth changes between blocks", depth_changes);
    check(depth_changes >= AbortAt / 4, "too few depth changes between blocks");

    // Steady state: with commands queued ahead, 300 cycles of memory latency and
    // one block taken every 64 cycles, the consumer must never wait
    latency_min = 300;
    latency_max = 300;
    memory_eager = 1'b1;
    consumer_paced = 1'b1;
    send_commands(PacedCommands);
    wait_idle(50000, "not idle after the paced run");
    $display("paced run: %0d blocks, %0d cycles waiting for a block", paced_blocks, starved_cycles);
    check(paced_blocks == PacedCommands && starved_cycles == 0,
          "the consumer waited for a block in steady state");

    // The same with 10-bit blocks only, five bursts each
    deep_only = 1'b1;
    paced_blocks = 0;
    starved_cycles = 0;
    send_commands(PacedCommands);
    wait_idle(50000, "not idle after the 10-bit paced run");
    deep_only = 1'b0;
    $display("10-bit paced run: %0d blocks, %0d cycles waiting for a block", paced_blocks,
             starved_cycles);
    check(paced_blocks == PacedCommands && starved_cycles == 0,
          "the consumer waited for a 10-bit block in steady state");
    check(lsb_reads_seen == deep_commands, $sformatf(
          "%0d LSB reads for %0d 10-bit blocks after the abort", lsb_reads_seen, deep_commands));

    $display("%0d commands, %0d blocks, %0d reads, %0d of them LSB tiles", commands_sent,
             blocks_seen, reads_seen, lsb_reads_total);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wme_cur failed");
    $finish;
  end

  initial begin
    #(2 * WatchdogCycles);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule
