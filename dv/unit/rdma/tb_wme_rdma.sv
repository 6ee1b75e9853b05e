// Unit testbench of wme_rdma
module tb_wme_rdma #(
    parameter int unsigned ReadBursts = 64
);

  import wme_pkg::*;

  function automatic wme_cfg_t make_cfg();
    wme_cfg_t cfg;
    cfg = WmeDefaultCfg;
    cfg.ReadBursts = ReadBursts;
    cfg.AxiIdWidth = (ReadBursts > 1) ? $clog2(ReadBursts) : 1;
    return cfg;
  endfunction

  localparam wme_cfg_t Cfg = make_cfg();
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned TagSpace = 4096;
  localparam int unsigned BandwidthLatency = 300;

  typedef struct {
    addr_t addr;
    slot_t slot;
    int unsigned beats;
  } expect_t;

  typedef struct {
    bit busy;
    addr_t addr;
    longint unsigned ready_cycle;
    int unsigned beats;
  } burst_t;

  // Clock, reset and watchdog
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
  end

  // DUT
  logic [NumClients-1:0] req_valid;
  logic [NumClients-1:0] req_ready;
  read_req_t [NumClients-1:0] req;
  logic [NumClients-1:0] beat_valid;
  read_beat_t beat;
  logic read_error_valid;
  slot_t read_error_slot;
  axi_req_t mem_req;
  axi_rsp_t mem_rsp;
  logic abort;
  logic idle;

  wme_rdma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i(req),
      .beat_valid_o(beat_valid),
      .beat_o(beat),
      .read_error_valid_o(read_error_valid),
      .read_error_slot_o(read_error_slot),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .abort_i(abort),
      .idle_o(idle)
  );

  // Results
  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%0t: %s", $time, what);
    end
  endfunction

  // Memory contents and error map, both functions of the address
  function automatic logic [DataWidth-1:0] memory_data(addr_t addr, int unsigned beat_index);
    logic [DataWidth-1:0] data;
    for (int word = 0; word < DataWidth / 32; word++) begin
      logic [63:0] mix;
      mix = 64'(addr) + 64'(beat_index * 16 + word * 4);
      mix = mix * 64'h9E37_79B9_7F4A_7C15;
      data[word*32+:32] = mix[63:32] ^ mix[31:0];
    end
    return data;
  endfunction

  function automatic bit error_address(addr_t addr);
    return ((addr >> 6) % 23) == 7;
  endfunction

  // One beat of the burst carries the error response
  function automatic int unsigned error_beat_index(addr_t addr);
    return int'((addr >> 12) % 4);
  endfunction

  function automatic logic [1:0] error_resp(addr_t addr);
    return addr[13] ? RespDecErr : RespSlvErr;
  endfunction

  function automatic bit beat_error(addr_t addr, int unsigned beat_index);
    return error_address(addr) && beat_index == error_beat_index(addr);
  endfunction

  // Test phase knobs
  bit clients_on;
  int unsigned request_rate;
  int unsigned ar_ready_rate;
  int unsigned r_rate;
  bit fixed_latency;
  bit measuring;
  longint unsigned measured_beats;
  longint unsigned accepted_requests;
  longint unsigned completed_requests;

  // Clients
  logic [11:0] next_tag[NumClients];
  int unsigned passed_over[NumClients];
  int unsigned most_passed_over[NumClients];
  longint unsigned measured_accepts[NumClients];

  // Reference of the arbitration rule: round robin from the client after the last
  // one served, so a waiting client sees at most one grant to each other client
  int unsigned rule_pointer;

  function automatic int unsigned rule_winner(logic [NumClients-1:0] requests);
    for (int unsigned offset = 0; offset < NumClients; offset++) begin
      if (requests[(rule_pointer+offset)%NumClients]) return (rule_pointer + offset) % NumClients;
    end
    return 0;
  endfunction

  function automatic read_req_t random_request(int unsigned client);
    read_req_t request;
    request.addr = {8'(client), $urandom()} & ~addr_t'(63);
    if ($urandom_range(0, 3) == 0) request.addr[39:32] = 8'($urandom());
    request.slot = slot_t'($urandom());
    request.tag  = next_tag[client];
    return request;
  endfunction

  // Scoreboard of accepted requests, by client and tag
  expect_t expected[int unsigned];

  // Slave state
  burst_t bursts[ReadBursts];
  int unsigned slave_outstanding;
  logic abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= '0;
      mem_rsp <= '0;
      slave_outstanding <= 0;
      abort_q <= 1'b0;
      for (int id = 0; id < ReadBursts; id++) bursts[id].busy = 1'b0;
      for (int client = 0; client < NumClients; client++) begin
        next_tag[client] = '0;
        passed_over[client] = 0;
      end
      rule_pointer = 0;
    end else begin
      abort_q <= abort;

      // Requests of others taken while a client waits
      for (int unsigned client = 0; client < NumClients; client++) begin
        if (req_valid[client] && !req_ready[client] && !abort) begin
          if ((req_ready & ~(NumClients'(1) << client)) != '0) passed_over[client]++;
          if (passed_over[client] > most_passed_over[client])
            most_passed_over[client] = passed_over[client];
        end else begin
          passed_over[client] = 0;
        end
        if (measuring && req_valid[client] && req_ready[client]) measured_accepts[client]++;
      end

      // Arbitration against the reference rule
      if (req_ready != '0) begin
        int unsigned winner;
        winner = rule_winner(req_valid);
        check(req_ready == NumClients'(1) << winner, $sformatf(
              "requests %b: took %b, the rule picks client %0d", req_valid, req_ready, winner));
        rule_pointer = (winner + 1) % NumClients;
      end

      // Client handshakes and new requests
      for (int unsigned client = 0; client < NumClients; client++) begin
        if (abort) check(req_ready[client] == 1'b0, "request accepted during abort");
        if (req_valid[client] && req_ready[client]) begin
          int unsigned key;
          key = client * TagSpace + req[client].tag;
          check(!expected.exists(key), "tag reused while outstanding");
          expected[key] = '{addr: req[client].addr, slot: req[client].slot, beats: 0};
          next_tag[client] = next_tag[client] + 1'b1;
          accepted_requests++;
        end
        if (!req_valid[client] || req_ready[client]) begin
          if (clients_on && $urandom_range(0, 99) < request_rate) begin
            req_valid[client] <= 1'b1;
            req[client] <= random_request(client);
          end else begin
            req_valid[client] <= 1'b0;
          end
        end
      end

      // Address channel
      if (mem_req.ar_valid && mem_rsp.ar_ready) begin
        int unsigned id;
        id = int'(mem_req.ar.id);
        check(id < ReadBursts, "ARID out of range");
        if (id < ReadBursts) begin
          check(!bursts[id].busy, "ARID reused before its last beat");
          bursts[id].busy  = 1'b1;
          bursts[id].addr  = mem_req.ar.addr;
          bursts[id].beats = 0;
          if (fixed_latency) bursts[id].ready_cycle = cycle + BandwidthLatency;
          else if ($urandom_range(0, 9) < 8)
            bursts[id].ready_cycle = cycle + $urandom_range(250, 350);
          else bursts[id].ready_cycle = cycle + $urandom_range(1, 400);
        end
        check(mem_req.ar.len == 8'd3 && mem_req.ar.size == 3'd4 && mem_req.ar.burst == 2'b01,
              "AR burst shape");
        check({mem_req.ar.lock, mem_req.ar.cache, mem_req.ar.prot, mem_req.ar.qos} == '0,
              "AR attributes");
        check(mem_req.ar.addr[5:0] == '0, "AR alignment");
        slave_outstanding++;
      end
      mem_rsp.ar_ready <= ($urandom_range(0, 99) < ar_ready_rate);

      // Read data: one beat of a random ready burst, so IDs interleave
      if (mem_rsp.r_valid && mem_req.r_ready) begin
        int unsigned id;
        id = int'(mem_rsp.r.id);
        bursts[id].beats++;
        if (mem_rsp.r.last) begin
          bursts[id].busy = 1'b0;
          slave_outstanding--;
        end
      end
      if (!mem_rsp.r_valid || mem_req.r_ready) begin
        int unsigned ready_ids[$];
        ready_ids = {};
        for (int unsigned id = 0; id < ReadBursts; id++) begin
          if (bursts[id].busy && bursts[id].ready_cycle <= cycle) ready_ids.push_back(id);
        end
        if (ready_ids.size() > 0 && $urandom_range(0, 99) < r_rate) begin
          int unsigned id;
          int unsigned beat_index;
          logic [1:0] resp;
          id = ready_ids[$urandom_range(0, ready_ids.size()-1)];
          beat_index = bursts[id].beats;
          resp = RespOkay;
          if (beat_error(bursts[id].addr, beat_index)) resp = error_resp(bursts[id].addr);
          mem_rsp.r_valid <= 1'b1;
          mem_rsp.r.id <= MaxIdWidth'(id);
          mem_rsp.r.data <= memory_data(bursts[id].addr, beat_index);
          mem_rsp.r.resp <= resp;
          mem_rsp.r.last <= (beat_index == 3);
        end else begin
          mem_rsp.r_valid <= 1'b0;
        end
      end

      // Delivered beats
      if (abort_q) begin
        check(beat_valid == '0, "beat delivered during abort");
        check(!read_error_valid, "read error reported during abort");
      end else if (beat_valid != '0) begin
        int unsigned client;
        int unsigned key;
        client = 0;
        for (int unsigned index = 0; index < NumClients; index++) begin
          if (beat_valid[index]) client = index;
        end
        check($onehot(beat_valid), "beat valid not one-hot");
        key = client * TagSpace + beat.tag;
        if (!expected.exists(key)) begin
          check(1'b0, $sformatf("beat for client %0d tag %0d without a request", client, beat.tag));
        end else begin
          expect_t entry;
          bit error_expected;
          entry = expected[key];
          error_expected = 1'b0;
          for (int unsigned index = 0; index <= entry.beats; index++) begin
            if (beat_error(entry.addr, index)) error_expected = 1'b1;
          end
          check(int'(beat.beat) == entry.beats, "beat out of order");
          check(beat.data == memory_data(entry.addr, entry.beats), "beat data");
          check(beat.error == error_expected, "beat error flag");
          if (entry.beats == 3) begin
            bit report;
            report = error_expected && client != int'(ClientCtl);
            check(read_error_valid == report, "read error pulse");
            if (report) check(read_error_slot == entry.slot, "read error slot");
            expected.delete(key);
            completed_requests++;
          end else begin
            check(!read_error_valid, "read error before the last beat");
            entry.beats++;
            expected[key] = entry;
          end
          if (measuring) measured_beats++;
        end
      end else begin
        check(!read_error_valid, "read error without a beat");
      end

      // Idle only with nothing on the bus
      if (idle) check(slave_outstanding == 0 && !mem_req.ar_valid, "idle with bursts in flight");

      // The write half stays quiet
      check(!mem_req.aw_valid && !mem_req.w_valid && !mem_req.b_ready, "write channels driven");
    end
  end

  task automatic wait_drained();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (idle && slave_outstanding == 0 && expected.size() == 0 && req_valid == '0) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic random_traffic(int unsigned requests);
    longint unsigned target;
    target = accepted_requests + requests;
    clients_on = 1'b1;
    while (accepted_requests < target) begin
      @(posedge clk);
      if ($urandom_range(0, 499) == 0) request_rate = $urandom_range(5, 100);
      if ($urandom_range(0, 499) == 0) ar_ready_rate = $urandom_range(20, 100);
      if ($urandom_range(0, 499) == 0) r_rate = $urandom_range(40, 100);
    end
    clients_on = 1'b0;
    wait_drained();
  endtask

  initial begin
    real bandwidth;
    real bound;
    longint unsigned start_cycle;
    longint unsigned accepted_before;

    passed = 0;
    failed = 0;
    cycle = 0;
    clients_on = 1'b0;
    request_rate = 60;
    ar_ready_rate = 70;
    r_rate = 80;
    fixed_latency = 1'b0;
    measuring = 1'b0;
    measured_beats = 0;
    accepted_requests = 0;
    completed_requests = 0;
    abort = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check(idle, "idle after reset");

    // Random traffic with stalls, interleaving and errors
    random_traffic(2500);
    check(completed_requests == accepted_requests, "every request completed");

    // Abort with bursts in flight, then normal traffic
    request_rate = 90;
    ar_ready_rate = 80;
    r_rate = 90;
    clients_on = 1'b1;
    repeat (700) @(posedge clk);
    check(slave_outstanding > 0, "bursts in flight at abort");
    abort <= 1'b1;
    @(posedge clk);
    clients_on = 1'b0;
    while (!(idle && slave_outstanding == 0)) @(posedge clk);
    repeat (4) @(posedge clk);
    check(idle, "idle at the end of the abort");
    abort <= 1'b0;
    @(posedge clk);
    accepted_before = accepted_requests;
    expected.delete();
    completed_requests = accepted_requests;
    random_traffic(800);
    check(completed_requests == accepted_requests && accepted_requests >= accepted_before + 800,
          "traffic after abort completed");

    // Bandwidth at a fixed latency with every client asking all the time
    fixed_latency = 1'b1;
    request_rate = 100;
    ar_ready_rate = 100;
    r_rate = 100;
    clients_on = 1'b1;
    repeat (1000) @(posedge clk);
    measured_beats = 0;
    foreach (measured_accepts[client]) measured_accepts[client] = 0;
    start_cycle = cycle;
    measuring   = 1'b1;
    repeat (4000) @(posedge clk);
    measuring = 1'b0;
    bandwidth = real'(measured_beats) * 16.0 / real'(cycle - start_cycle);
    bound = real'(ReadBursts) * 64.0 / real'(BandwidthLatency + 8);
    if (bound > 16.0) bound = 16.0;
    $display("read bandwidth at %0d cycles latency with %0d bursts: %0.2f bytes per cycle",
             BandwidthLatency, ReadBursts, bandwidth);
    check(bandwidth >= 0.95 * bound, $sformatf("bandwidth below %0.2f", 0.95 * bound));

    // With every client asking, each round serves every client once
    $display("accepted while saturated: swm %0d, cur %0d, mvp %0d, ctl %0d",
             measured_accepts[ClientSwm], measured_accepts[ClientCur], measured_accepts[ClientMvp],
             measured_accepts[ClientCtl]);
    foreach (measured_accepts[client]) begin
      longint unsigned swm_accepts;
      swm_accepts = measured_accepts[ClientSwm];
      check(
          measured_accepts[client] + 1 >= swm_accepts && measured_accepts[client] <= swm_accepts + 1,
          $sformatf(
          "client %0d took %0d requests against %0d of swm",
          client,
          measured_accepts[client],
          swm_accepts
          ));
    end
    clients_on = 1'b0;
    wait_drained();
    check(completed_requests == accepted_requests, "every request completed");

    // Longest wait of each client, in requests of others taken meanwhile
    foreach (most_passed_over[client]) begin
      $display("client %0d passed over at most %0d times", client, most_passed_over[client]);
      check(most_passed_over[client] <= NumClients - 1, $sformatf(
            "client %0d passed over %0d times", client, most_passed_over[client]));
    end
    check(most_passed_over[ClientMvp] == NumClients - 1, "mvp never waited a whole round");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

endmodule
