// Unit testbench of wme_bip
module tb_wme_bip;

  import wme_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  job_entry_t [JobSlots-1:0] job_table;
  engine_cfg_t engine_cfg;
  logic in_valid;
  logic in_ready;
  fme_result_t in_data;
  logic rec_valid;
  logic rec_ready;
  record_t rec;
  logic abort;
  logic idle;

  int passed;
  int accepted;
  bit armed;
  int failed;
  int ready_percent;
  longint cycle;

  // Expected records in order
  typedef struct {record_t rec;} expect_t;
  expect_t expected[$];

  // List-0 results of the reference model, by slot, picture, index and block
  typedef struct {
    block_t pred;
    mv_t vector;
    mv_t cost_pred;
  } list0_t;
  list0_t model_list0[longint];
  int bi_records;

  wme_bip u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_table_i       (job_table),
      .engine_cfg_i      (engine_cfg),
      .fme_result_valid_i(in_valid),
      .fme_result_ready_o(in_ready),
      .fme_result_i      (in_data),
      .record_valid_o    (rec_valid),
      .record_ready_i    (rec_ready),
      .record_o          (rec),
      .abort_i           (abort),
      .idle_o            (idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired");
  end

  // Vector cost straight from the specification
  function automatic int mv_cost(mv_t q, mv_t p, int lambda);
    int dx;
    int dy;
    int lx;
    int ly;
    dx = int'(q.x) - int'(p.x);
    dy = int'(q.y) - int'(p.y);
    if (dx < 0) dx = -dx;
    if (dy < 0) dy = -dy;
    if (dx > 63) dx = 63;
    if (dy > 63) dy = 63;
    lx = (lambda * int'(engine_cfg.cost_table[dx])) % (1 << 20);
    ly = (lambda * int'(engine_cfg.cost_table[dy])) % (1 << 20);
    return (lx + ly + 8) >> 4;
  endfunction

  // Record bytes as the Record fields table lays them out
  function automatic logic [RecordBits-1:0] pack(fme_result_t r, int bi_cost, bit bi_valid,
                                                 bit frac);
    byte unsigned bytes[64];
    logic [RecordBits-1:0] bits;
    foreach (bytes[i]) bytes[i] = 0;
    for (int p = 0; p < 9; p++) begin
      int vx;
      int vy;
      vx = int'(r.best[p].x) & 16'hffff;
      vy = int'(r.best[p].y) & 16'hffff;
      for (int b = 0; b < 16; b++) begin
        put_bit(bytes, 32 * p + b, (vx >> b) & 1);
        put_bit(bytes, 32 * p + 16 + b, (vy >> b) & 1);
      end
      for (int b = 0; b < 20; b++) put_bit(bytes, 288 + 20 * p + b, (int'(r.cost[p]) >> b) & 1);
    end
    for (int b = 0; b < 20; b++) put_bit(bytes, 468 + b, (bi_cost >> b) & 1);
    put_bit(bytes, 488, bi_valid);
    put_bit(bytes, 489, frac);
    for (int i = 0; i < RecordBits; i++) bits[i] = bytes[i/8][i%8];
    return bits;
  endfunction

  function automatic void put_bit(ref byte unsigned bytes[64], input int index, input int value);
    if (value != 0) bytes[index/8] = bytes[index/8] | (8'd1 << (index % 8));
  endfunction

  function automatic longint list0_key(search_t search);
    return {search.slot, search.search[1], search.index, search.bx, search.by};
  endfunction

  // Expected record of one input. A list-1 result is averaged with the list-0 result of
  // its picture, index and block when the job has that search, which is what the model
  // keeps; a list-0 result of a search whose list-1 partner is absent is never kept.
  function automatic record_t model(fme_result_t r, bit partner);
    record_t e;
    int bi_cost;
    bit bi_valid;
    job_t job;
    longint key;
    job = job_table[r.search.slot].job;
    key = list0_key(r.search);
    bi_valid = r.search.search[0] && model_list0.exists(key);
    bi_cost = 0;
    if (bi_valid) begin
      int sad;
      list0_t list0;
      list0 = model_list0[key];
      sad = 0;
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          int b;
          int d;
          b = (int'(list0.pred[y][x]) + int'(r.pred[y][x]) + 1) >> 1;
          d = int'(r.cur[y][x]) - b;
          sad += (d < 0) ? -d : d;
        end
      end
      bi_cost = sad + mv_cost(list0.vector, list0.cost_pred, job.lambda) +
          mv_cost(r.best[0], r.cost_pred, job.lambda);
      model_list0.delete(key);
      bi_records++;
    end
    if (!r.search.search[0] && partner) begin
      model_list0[key] = '{pred: r.pred, vector: r.best[0], cost_pred: r.cost_pred};
    end
    e.slot = r.search.slot;
    e.search = r.search.search;
    e.index = r.search.index;
    e.pass = r.search.pass;
    e.pass_last = r.search.pass_last;
    e.addr = (addr_t'(r.search.record_addr) << 6) + addr_t'(r.search.block_index) * 64;
    e.data = pack(r, bi_cost, bi_valid, job.frac_enable);
    e.cost16 = r.cost[0];
    e.bi_valid = bi_valid;
    e.bi_cost = cost_t'(bi_cost);
    e.row_end = r.search.row_end;
    e.rows_done = r.search.rows_done;
    e.last = r.search.last;
    return e;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // Inputs are driven at the falling edge and counted here at the rising one
  int stalled;

  always @(posedge clk) begin
    if (armed && !abort && in_valid && in_ready) accepted++;
    if (armed && !abort && in_valid && !in_ready) stalled++;
  end

  // Record monitor
  always @(posedge clk) begin
    if (armed && rec_valid && rec_ready && !abort) begin
      if (expected.size() == 0) begin
        check(1'b0, "record with none expected");
      end else begin
        record_t e;
        e = expected.pop_front().rec;
        check(rec.data === e.data, $sformatf("record data mismatch search %0d", e.search));
        check(rec.addr === e.addr && rec.slot === e.slot && rec.search === e.search, $sformatf(
              "record address %h expected %h", rec.addr, e.addr));
        check(rec.cost16 === e.cost16 && rec.bi_valid === e.bi_valid && rec.bi_cost === e.bi_cost,
              $sformatf(
              "record costs %0d %0d %0d expected %0d %0d %0d",
              rec.cost16,
              rec.bi_valid,
              rec.bi_cost,
              e.cost16,
              e.bi_valid,
              e.bi_cost
              ));
        check(rec.row_end === e.row_end && rec.rows_done === e.rows_done && rec.last === e.last,
              "record bookkeeping mismatch");
        check(rec.index === e.index && rec.pass === e.pass && rec.pass_last === e.pass_last,
              $sformatf("record index %0d pass %0d pass_last %0d expected %0d %0d %0d", rec.index,
                        rec.pass, rec.pass_last, e.index, e.pass, e.pass_last));
      end
    end
  end

  always @(posedge clk) rec_ready <= ($urandom_range(99) < ready_percent);

  // A result of search (s, index). The record field and pass fields are random, as
  // bip only copies them.
  function automatic fme_result_t random_result(slot_t slot, search_id_t search, int index,
                                                bit bi_hold, bit bi_pair, int bx, int by,
                                                bit first, bit last);
    fme_result_t r;
    r = '0;
    r.search.slot = slot;
    r.search.search = search;
    r.search.index = ref_index_t'(index);
    r.search.member = member_t'($urandom());
    r.search.pass = pass_id_t'($urandom());
    r.search.pass_last = 1'($urandom());
    r.search.record_addr = line_addr_t'($urandom());
    r.search.bx = block_coord_t'(bx);
    r.search.by = block_coord_t'(by);
    r.search.bi_hold = bi_hold;
    r.search.bi_pair = bi_pair;
    r.search.block_index = 16'(by * 40 + bx);
    r.search.first = first;
    r.search.last = last;
    r.search.row_end = ($urandom_range(7) == 0);
    r.search.rows_done = block_coord_t'($urandom());
    r.search.window = window_id_t'($urandom());
    r.search.release_seq = seq_t'($urandom());
    for (int p = 0; p < 9; p++) begin
      r.best[p].x = mv_comp_t'($urandom_range(400) - 200);
      r.best[p].y = mv_comp_t'($urandom_range(200) - 100);
      r.cost[p]   = cost_t'($urandom());
    end
    if ($urandom_range(3) == 0) r.best[0].x = mv_comp_t'($urandom());
    r.cost_pred.x = mv_comp_t'($urandom_range(400) - 200);
    r.cost_pred.y = mv_comp_t'($urandom_range(200) - 100);
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        r.cur[y][x] = pixel_t'($urandom());
        r.pred[y][x] = ($urandom_range(3) == 0) ? pixel_t'($urandom()) :
            pixel_t'(int'(r.cur[y][x]) + $urandom_range(8) - 4);
      end
    end
    return r;
  endfunction

  // partner: the job has the other list's search of the same picture and index
  task automatic send(fme_result_t r, int gap_percent, bit partner);
    int count_before;
    while ($urandom_range(99) < gap_percent) @(negedge clk);
    count_before = accepted;
    in_data = r;
    in_valid = 1'b1;
    do @(negedge clk); while (accepted == count_before);
    in_valid = 1'b0;
    in_data  = 'x;
    expected.push_back('{rec: model(r, partner)});
  endtask

  // The results of one block and picture in walk order: list 0 before list 1 of each
  // reference index, with refs0 and refs1 references in the two lists
  task automatic send_block(slot_t slot, bit picture, int refs0, int refs1, int bx, int by,
                            bit first, bit last, int gap_percent);
    int sent;
    sent = 0;
    for (int index = 0; index < NumRefIndexes; index++) begin
      for (int list = 0; list < 2; list++) begin
        bit partner;
        fme_result_t r;
        if (index >= ((list == 0) ? refs0 : refs1)) continue;
        partner = index < ((list == 0) ? refs1 : refs0);
        r = random_result(slot, {picture, list[0]}, index, list == 0 && partner,
                          list == 1 && partner, bx, by, first && sent == 0,
                          last && sent == refs0 + refs1 - 1);
        send(r, gap_percent, partner);
        sent++;
      end
    end
  endtask

  task automatic new_job(slot_t slot);
    job_table[slot].job.lambda = LambdaWidth'($urandom());
    if ($urandom_range(2) == 0) job_table[slot].job.lambda = LambdaWidth'($urandom_range(40));
    job_table[slot].job.frac_enable = $urandom_range(1);
    for (int s = 0; s < 4; s++) job_table[slot].job.record_addr[s] = $urandom();
    job_table[slot].job.refs_a = 2'($urandom_range(1, 2));
    job_table[slot].job.refs_b = 2'($urandom_range(1, 2));
    for (int s = 0; s < 4; s++) begin
      job_table[slot].job.more_refs[s] = ($urandom_range(1) == 0) ? 2'd0 : 2'($urandom());
    end
    if (job_table[slot].job.refs_a != 2) job_table[slot].job.more_refs[1] = 2'd0;
    if (job_table[slot].job.refs_b != 2) job_table[slot].job.more_refs[3] = 2'd0;
    for (int i = 0; i < 64; i++) engine_cfg.cost_table[i] = 8'($urandom());
  endtask

  task automatic wait_drain();
    int guard;
    guard = 0;
    while ((expected.size() != 0 || !idle) && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    check(expected.size() == 0, "records missing at drain");
    check(idle === 1'b1, "not idle at drain");
  endtask

  // One job of blocks, each block of one picture with one or two lists and up to four
  // references in each
  task automatic run_job(slot_t slot, int blocks, int gap_percent);
    job_t job;
    new_job(slot);
    job = job_table[slot].job;
    for (int b = 0; b < blocks; b++) begin
      bit picture;
      int refs0;
      int refs1;
      picture = $urandom_range(1);
      refs0 = 1 + int'(job.more_refs[2*picture]);
      refs1 = ((picture ? job.refs_b : job.refs_a) == 2) ? 1 + int'(job.more_refs[2*picture+1]) : 0;
      send_block(slot, picture, refs0, refs1, b % 40, b / 40, b == 0, b == blocks - 1,
                 gap_percent);
    end
    wait_drain();
  endtask

  // Blocks with further references: two index pairs in a row, list-1 searches without
  // their list-0 partner, list-0 searches without theirs, four pairs, and a block with
  // one list. Expected bi costs come from the list-0 result of the same index only.
  task automatic run_indexes(slot_t slot);
    int bi_before;
    int refs[7][2];
    refs = '{'{2, 2}, '{1, 3}, '{3, 1}, '{4, 4}, '{2, 1}, '{3, 0}, '{1, 2}};
    new_job(slot);
    ready_percent = 70;
    bi_before = bi_records;
    for (int b = 0; b < 7; b++) begin
      send_block(slot, b == 4, refs[b][0], refs[b][1], b, 3, b == 0, b == 6, (b % 2) * 40);
    end
    wait_drain();
    check(bi_records - bi_before == 2 + 1 + 1 + 4 + 1 + 0 + 1, $sformatf(
          "%0d bi-predicted records, expected 10", bi_records - bi_before));
    check(model_list0.size() == 0, "list-0 results left without their list-1 search");
  endtask

  // Back-to-back pairs at full rate, to see one result a cycle pass
  task automatic run_rate(slot_t slot);
    longint start;
    new_job(slot);
    job_table[slot].job.refs_a = 2'd2;
    ready_percent = 100;
    start = cycle;
    for (int b = 0; b < 32; b++) begin
      send(random_result(slot, 2'd0, 0, 1'b1, 1'b0, b, 0, b == 0, 1'b0), 0, 1'b1);
      send(random_result(slot, 2'd1, 0, 1'b0, 1'b1, b, 0, 1'b0, b == 31), 0, 1'b1);
    end
    check(cycle - start < 64 + 80, $sformatf("64 results took %0d cycles", cycle - start));
    wait_drain();
  endtask

  // Two jobs with different lambda back to back at full rate. The first result of the
  // second job must be accepted at once, without a wait for its job's cost scaling.
  task automatic run_jobs_back_to_back(slot_t first_slot, slot_t second_slot);
    int stalled_before;
    slot_t slot;
    new_job(first_slot);
    new_job(second_slot);
    while (job_table[second_slot].job.lambda == job_table[first_slot].job.lambda) begin
      job_table[second_slot].job.lambda = LambdaWidth'($urandom());
    end
    job_table[first_slot].job.refs_a = 2'd2;
    job_table[second_slot].job.refs_a = 2'd2;
    ready_percent = 100;
    @(negedge clk);
    stalled_before = stalled;
    for (int job = 0; job < 2; job++) begin
      slot = (job == 0) ? first_slot : second_slot;
      for (int b = 0; b < 8; b++) begin
        send(random_result(slot, 2'd0, 0, 1'b1, 1'b0, b, 0, b == 0, 1'b0), 0, 1'b1);
        send(random_result(slot, 2'd1, 0, 1'b0, 1'b1, b, 0, 1'b0, b == 7), 0, 1'b1);
      end
    end
    check(stalled == stalled_before, $sformatf(
          "%0d input stalls across the job boundary", stalled - stalled_before));
    wait_drain();
  endtask

  // Abort after a list-0 result; the next pair must not see the dropped prediction
  task automatic run_abort(slot_t slot);
    fme_result_t first_list0;
    new_job(slot);
    job_table[slot].job.refs_a = 2'd2;
    ready_percent = 30;
    first_list0 = random_result(slot, 2'd0, 0, 1'b1, 1'b0, 3, 1, 1'b1, 1'b0);
    send(first_list0, 0, 1'b1);
    repeat ($urandom_range(4)) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    expected.delete();
    repeat (3) @(negedge clk);
    abort = 1'b0;
    @(negedge clk);
    check(idle === 1'b1, "not idle after abort");
    check(u_dut.held_valid_q === 1'b0, "held prediction survived abort");
    model_list0.delete();
    ready_percent = 70;
    new_job(slot);
    job_table[slot].job.refs_a = 2'd2;
    send(random_result(slot, 2'd0, 0, 1'b1, 1'b0, 4, 1, 1'b1, 1'b0), 0, 1'b1);
    send(random_result(slot, 2'd1, 0, 1'b0, 1'b1, 4, 1, 1'b0, 1'b1), 0, 1'b1);
    wait_drain();
  endtask

  // 10-bit averages at both ends of the range, odd sums included: 1023 + 1022 must
  // round up to 1023 and 0 + 1 to 1. One pair drives the SAD and both vector costs
  // close to their largest values, so the bi cost nears 2^19.
  task automatic run_rounding(slot_t slot);
    int corner[8][2];
    corner = '{'{1023, 1022}, '{1022, 1023}, '{1023, 1023}, '{0, 1}, '{1, 0}, '{0, 0},
               '{255, 254}, '{512, 511}};
    new_job(slot);
    job_table[slot].job.refs_a = 2'd2;
    ready_percent = 80;
    for (int b = 0; b < 6; b++) begin
      fme_result_t list0;
      fme_result_t list1;
      list0 = random_result(slot, 2'd0, 0, 1'b1, 1'b0, b, 2, b == 0, 1'b0);
      list1 = random_result(slot, 2'd1, 0, 1'b0, 1'b1, b, 2, 1'b0, b == 5);
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          int pick;
          pick = (b < 4) ? (y * 16 + x + b) % 8 : b - 4;
          list0.pred[y][x] = pixel_t'(corner[pick][0]);
          list1.pred[y][x] = pixel_t'(corner[pick][1]);
          case (b)
            0: list1.cur[y][x] = pixel_t'((corner[pick][0] + corner[pick][1] + 1) / 2);
            1: list1.cur[y][x] = '0;
            2: list1.cur[y][x] = '1;
            default: list1.cur[y][x] = pixel_t'($urandom_range(1023));
          endcase
        end
      end
      // Largest SAD: every average is 1023 against a current block of zeros
      if (b == 4) begin
        job_table[slot].job.lambda = '1;
        for (int i = 0; i < 64; i++) engine_cfg.cost_table[i] = 8'd255;
        list0.best[0] = '{x: mv_comp_t'(-400), y: mv_comp_t'(300)};
        list0.cost_pred = '{x: mv_comp_t'(100), y: mv_comp_t'(-100)};
        list1.best[0] = '{x: mv_comp_t'(200), y: mv_comp_t'(200)};
        list1.cost_pred = '{x: mv_comp_t'(-200), y: mv_comp_t'(-200)};
        list1.cur = '0;
      end
      send(list0, 0, 1'b1);
      send(list1, 0, 1'b1);
      if (b == 4) begin
        check(expected[$].rec.bi_cost > cost_t'(2 ** 18 + 2 ** 17),
              $sformatf("largest bi cost only %0d", expected[$].rec.bi_cost));
      end
    end
    wait_drain();
  endtask

  initial begin
    passed = 0;
    accepted = 0;
    stalled = 0;
    armed = 1'b0;
    failed = 0;
    cycle = 0;
    ready_percent = 70;
    bi_records = 0;
    in_valid = 1'b0;
    in_data = '0;
    abort = 1'b0;
    job_table = '0;
    engine_cfg = '0;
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

    for (int j = 0; j < 6; j++) begin
      ready_percent = (j % 2 == 0) ? 100 : 40;
      run_job(slot_t'(j % 4), 24, (j % 3) * 30);
    end
    run_rate(2'd1);
    run_jobs_back_to_back(2'd0, 2'd3);
    run_abort(2'd2);
    ready_percent = 60;
    run_job(2'd3, 16, 10);
    run_rounding(2'd1);
    run_indexes(2'd2);
    ready_percent = 100;
    run_indexes(2'd0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wme_bip failed");
    $finish;
  end

endmodule
