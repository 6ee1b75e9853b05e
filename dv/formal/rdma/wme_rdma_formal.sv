// Formal harness of wme_rdma with four bursts in flight.
// Requests carry their client and tag in the address, and the slave returns data
// made from the address and beat index, so every delivered beat names its origin.
module wme_rdma_formal (
    input logic clk_i,
    input logic rst_ni,

    input logic           [wme_pkg::NumClients-1:0]      req_valid_i,
    input logic           [wme_pkg::NumClients-1:0][3:0] req_page_i,
    input wme_pkg::slot_t [wme_pkg::NumClients-1:0]      req_slot_i,

    input logic       ar_ready_i,
    input logic       r_valid_i,
    input logic [1:0] r_id_i,
    input logic [1:0] r_resp_i,

    input logic abort_i
);

  import wme_pkg::*;

  localparam int unsigned Bursts = 4;
  localparam int unsigned TagWidth = 3;
  localparam int unsigned Tags = 2 ** TagWidth;
  localparam int unsigned TagLsb = 6;
  localparam int unsigned ClientLsb = TagLsb + TagWidth;
  localparam int unsigned PageLsb = ClientLsb + 2;

  function automatic wme_cfg_t make_cfg();
    wme_cfg_t cfg;
    cfg = WmeDefaultCfg;
    cfg.ReadBursts = Bursts;
    cfg.AxiIdWidth = 2;
    return cfg;
  endfunction

  localparam wme_cfg_t Cfg = make_cfg();

  typedef logic [TagWidth-1:0] tag_t;

  typedef struct packed {
    logic                 valid;
    logic [1:0]           client;
    tag_t                 tag;
    logic [1:0]           beat;
    logic [DataWidth-1:0] data;
    logic                 error;
    logic                 last;
    slot_t                slot;
  } expected_beat_t;

  function automatic logic [DataWidth-1:0] beat_data(addr_t addr, logic [1:0] beat);
    return {{(DataWidth - AddrWidth - 2) {1'b0}}, addr, beat};
  endfunction

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic checking;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign checking = !init_q && rst_ni;

  // DUT
  read_req_t [NumClients-1:0] req;
  logic [NumClients-1:0] req_ready;
  logic [NumClients-1:0] beat_valid;
  read_beat_t beat;
  logic read_error_valid;
  slot_t read_error_slot;
  axi_req_t mem_req;
  axi_rsp_t mem_rsp;
  logic idle;

  tag_t [NumClients-1:0] next_tag_q;

  for (genvar client = 0; client < NumClients; client++) begin : gen_req
    assign req[client].addr = AddrWidth'({
      req_page_i[client], 2'(client), next_tag_q[client], 6'b0
    });
    assign req[client].slot = req_slot_i[client];
    assign req[client].tag = ReadTagWidth'(next_tag_q[client]);
  end

  wme_rdma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready),
      .req_i(req),
      .beat_valid_o(beat_valid),
      .beat_o(beat),
      .read_error_valid_o(read_error_valid),
      .read_error_slot_o(read_error_slot),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .abort_i(abort_i),
      .idle_o(idle)
  );

  // Shadow of requests and bursts
  logic [NumClients-1:0][Tags-1:0] pending_q;
  slot_t [NumClients-1:0][Tags-1:0] slot_of_q;
  logic [NumClients-1:0][Tags-1:0][3:0] page_of_q;
  logic [Bursts-1:0] busy_q;
  logic [Bursts-1:0][1:0] beats_q;
  logic [Bursts-1:0] error_q;
  addr_t [Bursts-1:0] burst_addr_q;
  slot_t [Bursts-1:0] burst_slot_q;
  expected_beat_t stage1_q;
  expected_beat_t stage2_q;

  logic ar_handshake;
  logic r_handshake;
  logic [1:0] ar_id;
  logic [1:0] ar_client;
  tag_t ar_tag;
  logic [1:0] r_client;
  tag_t r_tag;
  logic [2:0] accepted_waiting;
  logic [2:0] busy_count;
  addr_t request_addr;
  logic [2:0] ids_in_use;

  assign ar_handshake = mem_req.ar_valid && ar_ready_i;
  assign r_handshake = r_valid_i && mem_req.r_ready;
  assign ar_id = mem_req.ar.id[1:0];
  assign ar_client = mem_req.ar.addr[ClientLsb+:2];
  assign ar_tag = mem_req.ar.addr[TagLsb+:TagWidth];
  assign r_client = burst_addr_q[r_id_i][ClientLsb+:2];
  assign r_tag = burst_addr_q[r_id_i][TagLsb+:TagWidth];
  assign accepted_waiting = 3'($countones(pending_q));
  assign busy_count = 3'($countones(busy_q));
  assign request_addr = AddrWidth'({page_of_q[ar_client][ar_tag], ar_client, ar_tag, 6'b0});
  assign ids_in_use = busy_count + accepted_waiting + 3'(stage1_q.valid && stage1_q.last);

  // Slave: data from the address, last on the fourth beat
  always_comb begin
    mem_rsp = '0;
    mem_rsp.ar_ready = ar_ready_i;
    mem_rsp.r_valid = r_valid_i;
    mem_rsp.r.id = MaxIdWidth'(r_id_i);
    mem_rsp.r.data = beat_data(burst_addr_q[r_id_i], beats_q[r_id_i]);
    mem_rsp.r.resp = r_resp_i;
    mem_rsp.r.last = (beats_q[r_id_i] == 2'd3);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_tag_q <= '0;
      pending_q <= '0;
      busy_q <= '0;
      beats_q <= '0;
      error_q <= '0;
      stage1_q <= '0;
      stage2_q <= '0;
    end else begin
      for (int client = 0; client < NumClients; client++) begin
        if (req_valid_i[client] && req_ready[client]) begin
          next_tag_q[client] <= next_tag_q[client] + 1'b1;
          pending_q[client][next_tag_q[client]] <= 1'b1;
        end
      end
      if (ar_handshake) begin
        pending_q[ar_client][ar_tag] <= 1'b0;
        busy_q[ar_id] <= 1'b1;
        beats_q[ar_id] <= '0;
        error_q[ar_id] <= 1'b0;
      end
      stage1_q.valid <= r_handshake;
      if (r_handshake) begin
        beats_q[r_id_i] <= beats_q[r_id_i] + 1'b1;
        error_q[r_id_i] <= error_q[r_id_i] || r_resp_i[1];
        if (mem_rsp.r.last) busy_q[r_id_i] <= 1'b0;
        stage1_q.client <= r_client;
        stage1_q.tag <= r_tag;
        stage1_q.beat <= beats_q[r_id_i];
        stage1_q.data <= mem_rsp.r.data;
        stage1_q.error <= error_q[r_id_i] || r_resp_i[1];
        stage1_q.last <= mem_rsp.r.last;
        stage1_q.slot <= burst_slot_q[r_id_i];
      end
      stage2_q <= stage1_q;
      stage2_q.valid <= stage1_q.valid && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int client = 0; client < NumClients; client++) begin
      if (req_valid_i[client] && req_ready[client]) begin
        slot_of_q[client][next_tag_q[client]] <= req_slot_i[client];
        page_of_q[client][next_tag_q[client]] <= req_page_i[client];
      end
    end
    if (ar_handshake) begin
      burst_addr_q[ar_id] <= mem_req.ar.addr;
      burst_slot_q[ar_id] <= slot_of_q[ar_client][ar_tag];
    end
  end

  // Clients hold a request with its payload until it is taken
  logic [NumClients-1:0] req_waiting_q;
  logic [NumClients-1:0][3:0] req_page_q;
  slot_t [NumClients-1:0] req_slot_q;

  always_ff @(posedge clk_i) begin
    req_waiting_q <= rst_ni ? (req_valid_i & ~req_ready) : '0;
    req_page_q <= req_page_i;
    req_slot_q <= req_slot_i;
  end

  for (genvar client = 0; client < NumClients; client++) begin : gen_client
    client_holds :
    assume property (@(posedge clk_i) !req_waiting_q[client] || (req_valid_i[client] &&
        req_page_i[client] == req_page_q[client] && req_slot_i[client] == req_slot_q[client]));
    accept_unique_tag :
    assert property (@(posedge clk_i) !checking || !(req_valid_i[client] && req_ready[client]) ||
        !pending_q[client][next_tag_q[client]]);
  end

  // Nobody waits without bound: a waiting client counts the requests of others taken
  // meanwhile, at most one round of the round robin
  logic [NumClients-1:0] waiting_q;
  logic [NumClients-1:0][3:0] passed_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      passed_over_q <= '0;
    end else begin
      for (int client = 0; client < NumClients; client++) begin
        waiting_q[client] <= req_valid_i[client] && !req_ready[client] && !abort_i;
        if (req_valid_i[client] && !req_ready[client] && !abort_i) begin
          passed_over_q[client] <= passed_over_q[client] +
              4'((req_ready & ~(NumClients'(1) << client)) != '0);
        end else begin
          passed_over_q[client] <= '0;
        end
      end
    end
  end

  for (genvar client = 0; client < NumClients; client++) begin : gen_fair
    passed_over_bounded :
    assert property (@(posedge clk_i) !checking || passed_over_q[client] <= 4'(NumClients - 1));
  end

  // Reset and legal read data
  reset_first :
  assume property (@(posedge clk_i) rst_ni == !init_q);
  r_for_busy_id :
  assume property (@(posedge clk_i) !r_valid_i || busy_q[r_id_i]);

  // Address channel
  logic ar_waiting_q;
  axi_ax_t ar_q;

  always_ff @(posedge clk_i) begin
    ar_waiting_q <= checking && mem_req.ar_valid && !ar_ready_i;
    ar_q <= mem_req.ar;
  end

  ar_held :
  assert property (@(posedge clk_i) !checking || !ar_waiting_q ||
      (mem_req.ar_valid && mem_req.ar == ar_q));
  ar_id_free :
  assert property (@(posedge clk_i) !checking || !ar_handshake || !busy_q[ar_id]);
  ar_id_in_range :
  assert property (@(posedge clk_i) !checking || !mem_req.ar_valid ||
      mem_req.ar.id < MaxIdWidth'(Bursts));
  ar_from_request :
  assert property (@(posedge clk_i) !checking || !ar_handshake ||
      (pending_q[ar_client][ar_tag] && mem_req.ar.addr == request_addr));
  ar_fields :
  assert property (@(posedge clk_i) !checking || !mem_req.ar_valid ||
      (mem_req.ar.len == 8'd3 && mem_req.ar.size == 3'd4 && mem_req.ar.burst == 2'b01 &&
       mem_req.ar.lock == 1'b0 && mem_req.ar.cache == '0 && mem_req.ar.prot == '0 &&
       mem_req.ar.qos == '0));
  accepted_on_bus :
  assert property (@(posedge clk_i) !checking || pending_q == '0 || mem_req.ar_valid);
  two_accepted_waiting :
  assert property (@(posedge clk_i) !checking || accepted_waiting <= 3'd2);
  accept_when_id_free :
  assert property (@(posedge clk_i) !checking || !(req_valid_i != '0 && !abort_i &&
      ids_in_use < 3'(Bursts) && accepted_waiting < 3'd2) || req_ready != '0);
  no_accept_in_abort :
  assert property (@(posedge clk_i) !checking || !abort_i || req_ready == '0);

  // Read data channel
  r_ready_high :
  assert property (@(posedge clk_i) !checking || !r_valid_i || mem_req.r_ready);
  write_channels_quiet :
  assert property (@(posedge clk_i) !checking ||
      (!mem_req.aw_valid && !mem_req.w_valid && !mem_req.b_ready));

  // Every returned beat reaches its client, in order, with its tag, data and error
  beat_to_client :
  assert property (@(posedge clk_i) !checking ||
      beat_valid == (stage2_q.valid ? (NumClients'(1) << stage2_q.client) : '0));
  beat_contents :
  assert property (@(posedge clk_i) !checking || !stage2_q.valid ||
      (beat.tag == ReadTagWidth'(stage2_q.tag) && beat.beat == stage2_q.beat &&
       beat.data == stage2_q.data && beat.error == stage2_q.error));
  read_error_once :
  assert property (@(posedge clk_i) !checking || read_error_valid == (stage2_q.valid &&
      stage2_q.last && stage2_q.error && stage2_q.client != 2'(ClientCtl)));
  read_error_slot_matches :
  assert property (@(posedge clk_i) !checking || !read_error_valid ||
      read_error_slot == stage2_q.slot);

  // Idle exactly when nothing is on its way
  idle_when_empty :
  assert property (@(posedge clk_i) !checking || idle == (busy_q == '0 && !mem_req.ar_valid &&
      pending_q == '0 && !stage1_q.valid && !stage2_q.valid));

  // Reachability of the interesting cases
  logic aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aborted_q <= 1'b0;
    else if (abort_i) aborted_q <= 1'b1;
  end

  all_ids_busy :
  cover property (@(posedge clk_i) checking && busy_q == '1);
  id_reused :
  cover property (@(posedge clk_i) checking && ar_handshake && u_dut.fresh_q == 3'(Bursts) &&
      busy_q != '0);
  error_burst_delivered :
  cover property (@(posedge clk_i) checking && read_error_valid && beat_valid[ClientSwm]);
  interleaved_beats :
  cover property (@(posedge clk_i) checking && stage1_q.valid && stage2_q.valid &&
      stage1_q.tag != stage2_q.tag && stage1_q.beat != 2'd0 && stage2_q.beat != 2'd0);
  beat_after_abort :
  cover property (@(posedge clk_i) checking && aborted_q && !abort_i && beat_valid != '0);
  served_after_round :
  cover property (@(posedge clk_i) checking && req_valid_i[ClientMvp] && req_ready[ClientMvp] &&
      passed_over_q[ClientMvp] == 4'(NumClients - 1));

  // Invariants that make the properties inductive. They tie the design's free
  // list, address slots and per-ID state to the shadow above.
  localparam int unsigned FreeSlots = Bursts;
  localparam int unsigned AddressSlots = 2;

  logic [FreeSlots-1:0] free_slot_valid;
  logic [AddressSlots-1:0] address_slot_valid;
  logic [1:0] address_client[AddressSlots];
  tag_t address_tag[AddressSlots];
  logic [2:0] address_count;
  logic address_head;

  logic [1:0] free_ids[FreeSlots];
  logic [1:0] address_ids[AddressSlots];
  addr_t address_addrs[AddressSlots];

  assign address_count = 3'(u_dut.u_addresses.count_q);

  always_comb begin
    for (int index = 0; index < FreeSlots; index++) begin
      free_ids[index] = u_dut.u_free_ids.storage_q[index];
    end
    for (int index = 0; index < AddressSlots; index++) begin
      address_ids[index]   = u_dut.u_addresses.storage_q[index].id;
      address_addrs[index] = u_dut.u_addresses.storage_q[index].addr;
    end
  end

  for (genvar index = 0; index < FreeSlots; index++) begin : gen_free_slot
    assign free_slot_valid[index] =
        {1'b0, 2'(index) - u_dut.u_free_ids.read_ptr_q} < u_dut.u_free_ids.count_q;
  end

  for (genvar index = 0; index < AddressSlots; index++) begin : gen_address_slot
    assign address_slot_valid[index] =
        {1'b0, 1'(index) - u_dut.u_addresses.read_ptr_q} < u_dut.u_addresses.count_q;
    assign address_client[index] = address_addrs[index][ClientLsb+:2];
    assign address_tag[index] = address_addrs[index][TagLsb+:TagWidth];

    address_slot_pending :
    assert property (@(posedge clk_i) !checking || !address_slot_valid[index] ||
        (pending_q[address_client[index]][address_tag[index]] &&
         address_addrs[index] ==
         AddrWidth'({page_of_q[address_client[index]][address_tag[index]],
                     address_client[index], address_tag[index], 6'b0})));
    address_slot_info :
    assert property (@(posedge clk_i) !checking || !address_slot_valid[index] ||
        (u_dut.info_q[address_ids[index]].client == address_client[index] &&
         u_dut.info_q[address_ids[index]].tag ==
         ReadTagWidth'(address_tag[index]) &&
         u_dut.info_q[address_ids[index]].slot ==
         slot_of_q[address_client[index]][address_tag[index]]));
  end

  free_list_pointers :
  assert property (@(posedge clk_i) !checking || (u_dut.u_free_ids.count_q <= 3'(FreeSlots) &&
      u_dut.u_free_ids.write_ptr_q == u_dut.u_free_ids.read_ptr_q +
      2'(u_dut.u_free_ids.count_q)));
  address_pointers :
  assert property (@(posedge clk_i) !checking || (u_dut.u_addresses.count_q <= 2'(AddressSlots) &&
      u_dut.u_addresses.write_ptr_q == u_dut.u_addresses.read_ptr_q +
      1'(u_dut.u_addresses.count_q)));
  assign address_head = u_dut.u_addresses.read_ptr_q;

  address_slots_in_order :
  assert property (@(posedge clk_i) !checking || !(address_slot_valid == 2'b11 &&
      address_client[0] == address_client[1]) ||
      address_tag[address_head] + 1'b1 == address_tag[!address_head]);
  pending_matches_slots :
  assert property (@(posedge clk_i) !checking || accepted_waiting == address_count);
  fresh_in_range :
  assert property (@(posedge clk_i) !checking || u_dut.fresh_q <= 3'(Bursts));
  outstanding_matches :
  assert property (@(posedge clk_i) !checking ||
      u_dut.outstanding_q == busy_count + address_count + 3'(u_dut.r_valid_q && u_dut.r_last_q));
  ready_before_bursts :
  assert property (@(posedge clk_i) !checking || u_dut.r_ready_q ||
      (busy_q == '0 && address_count == '0 && !stage1_q.valid));

  for (genvar client = 0; client < NumClients; client++) begin : gen_client_tags
    pending_in_order :
    assert property (@(posedge clk_i) !checking ||
        !pending_q[client][next_tag_q[client] - 2'd2] ||
        pending_q[client][next_tag_q[client] - 1'b1]);
    for (genvar tag = 0; tag < Tags; tag++) begin : gen_tag
      pending_recent :
      assert property (@(posedge clk_i) !checking || !pending_q[client][tag] ||
          tag_t'(tag) == next_tag_q[client] - 1'b1 || tag_t'(tag) == next_tag_q[client] - 2'd2);
    end
  end

  // Each ID is unused, free, waiting for its address handshake, busy or in its last beat
  for (genvar id = 0; id < Bursts; id++) begin : gen_id
    logic [2:0] places;
    logic in_stage1;

    always_comb begin
      places = 3'(busy_q[id]) + 3'(u_dut.r_valid_q && u_dut.r_last_q && u_dut.r_id_q == 2'(id));
      for (int index = 0; index < FreeSlots; index++) begin
        places += 3'(free_slot_valid[index] && free_ids[index] == 2'(id));
      end
      for (int index = 0; index < AddressSlots; index++) begin
        places += 3'(address_slot_valid[index] && address_ids[index] == 2'(id));
      end
    end
    assign in_stage1 = u_dut.r_valid_q && u_dut.r_id_q == 2'(id);

    id_in_one_place :
    assert property (@(posedge clk_i) !checking ||
        places == ((3'(id) < u_dut.fresh_q) ? 3'd1 : 3'd0));
    beat_count_follows :
    assert property (@(posedge clk_i) !checking ||
        u_dut.beat_count_q[id] + 2'(in_stage1) == beats_q[id]);
    idle_id_clean :
    assert property (@(posedge clk_i) !checking || busy_q[id] || in_stage1 ||
        (beats_q[id] == '0 && !u_dut.error_q[id]));
    error_follows :
    assert property (@(posedge clk_i) !checking || !busy_q[id] ||
        error_q[id] == (u_dut.error_q[id] || (in_stage1 && u_dut.r_error_q)));
    busy_info :
    assert property (@(posedge clk_i) !checking || !(busy_q[id] || in_stage1) ||
        (u_dut.info_q[id].client == burst_addr_q[id][ClientLsb+:2] &&
         u_dut.info_q[id].tag == ReadTagWidth'(burst_addr_q[id][TagLsb+:TagWidth]) &&
         u_dut.info_q[id].slot == burst_slot_q[id]));
    stage1_busy :
    assert property (@(posedge clk_i) !checking || !in_stage1 || u_dut.r_last_q || busy_q[id]);
  end

  // A waiting client moves closer to the round-robin pointer with every grant to another
  for (genvar client = 0; client < NumClients; client++) begin : gen_fair_state
    logic [1:0] distance;

    assign distance = 2'(client) - u_dut.u_arbiter.priority_q;

    pass_count_idle :
    assert property (@(posedge clk_i) !checking || waiting_q[client] ||
        passed_over_q[client] == '0);
    pointer_closes_in :
    assert property (@(posedge clk_i) !checking || !waiting_q[client] ||
        5'(passed_over_q[client]) + 5'(distance) <= 5'(NumClients - 1));
  end

  stage1_matches :
  assert property (@(posedge clk_i) !checking || (u_dut.r_valid_q == stage1_q.valid &&
      (!stage1_q.valid || (u_dut.r_info.client == stage1_q.client &&
       u_dut.r_info.tag == ReadTagWidth'(stage1_q.tag) && u_dut.r_info.slot == stage1_q.slot &&
       u_dut.r_beat == stage1_q.beat && u_dut.r_data_q == stage1_q.data &&
       u_dut.r_beat_error == stage1_q.error && u_dut.r_last_q == stage1_q.last))));

endmodule
