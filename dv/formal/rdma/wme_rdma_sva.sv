// Concurrent assertions of the read engine, twins of the wme_rdma formal job
module wme_rdma_sva #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg,
    localparam int unsigned Bursts = Cfg.ReadBursts,
    localparam int unsigned IdWidth = (Bursts > 1) ? $clog2(Bursts) : 1,
    localparam int unsigned CountWidth = $clog2(Bursts + 1),
    localparam int unsigned AddressSlots = 2,
    localparam int unsigned AddressCountWidth = $clog2(AddressSlots + 1),
    localparam int unsigned InfoWidth = 2 + $bits(wme_pkg::slot_t) + wme_pkg::ReadTagWidth,
    localparam int unsigned IndexWidth = $clog2(wme_pkg::NumClients)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the design
    input logic                [wme_pkg::NumClients-1:0] req_valid_i,
    input logic                [wme_pkg::NumClients-1:0] req_ready_o,
    input wme_pkg::read_req_t  [wme_pkg::NumClients-1:0] req_i,
    input logic                [wme_pkg::NumClients-1:0] beat_valid_o,
    input wme_pkg::read_beat_t                           beat_o,
    input logic                                          read_error_valid_o,
    input wme_pkg::slot_t                                read_error_slot_o,
    input wme_pkg::axi_req_t                             mem_req_o,
    input wme_pkg::axi_rsp_t                             mem_rsp_i,
    input logic                                          abort_i,
    input logic                                          idle_o,

    // Free list, address slots and per-ID state, for the invariants
    input logic [CountWidth-1:0] fresh_q,
    input logic [CountWidth-1:0] outstanding_q,
    input logic [CountWidth-1:0] free_count_q,
    input logic [IdWidth-1:0] free_read_ptr_q,
    input logic [IdWidth-1:0] free_write_ptr_q,
    input logic [IdWidth-1:0] free_ids[Bursts],
    input logic [AddressCountWidth-1:0] address_count_q,
    input logic address_read_ptr_q,
    input logic address_write_ptr_q,
    input logic [IdWidth+wme_pkg::AddrWidth-1:0] address_entry_0,
    input logic [IdWidth+wme_pkg::AddrWidth-1:0] address_entry_1,
    input logic [Bursts-1:0][InfoWidth-1:0] info_q,
    input logic [Bursts-1:0][1:0] beat_count_q,
    input logic [Bursts-1:0] error_q,
    input logic r_ready_q,
    input logic r_valid_q,
    input logic [IdWidth-1:0] r_id_q,
    input logic [wme_pkg::DataWidth-1:0] r_data_q,
    input logic r_error_q,
    input logic r_last_q,
    input logic [InfoWidth-1:0] r_info,
    input logic [1:0] r_beat,
    input logic r_beat_error,

    // Round-robin pointer, for the fairness invariants
    input logic [IndexWidth-1:0] priority_q
);

  import wme_pkg::*;

  // Requests are numbered per client like the formal harness's three-bit tags
  localparam int unsigned SerialWidth = 3;
  localparam int unsigned Serials = 2 ** SerialWidth;

  typedef logic [SerialWidth-1:0] serial_t;
  typedef logic [IdWidth-1:0] burst_id_t;

  typedef struct packed {
    logic [1:0] client;
    slot_t slot;
    read_tag_t tag;
  } info_t;

  typedef struct packed {
    logic valid;
    logic [1:0] client;
    read_tag_t tag;
    logic [1:0] beat;
    logic [DataWidth-1:0] data;
    logic error;
    logic last;
    slot_t slot;
  } expected_beat_t;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Shadow of requests and bursts
  serial_t [NumClients-1:0] next_serial_q;
  logic [NumClients-1:0][Serials-1:0] pending_q;
  addr_t [NumClients-1:0][Serials-1:0] addr_of_q;
  slot_t [NumClients-1:0][Serials-1:0] slot_of_q;
  read_tag_t [NumClients-1:0][Serials-1:0] tag_of_q;
  logic [Bursts-1:0] busy_q;
  logic [Bursts-1:0][1:0] beats_q;
  logic [Bursts-1:0] burst_error_q;
  logic [Bursts-1:0][1:0] burst_client_q;
  read_tag_t [Bursts-1:0] burst_tag_q;
  slot_t [Bursts-1:0] burst_slot_q;
  expected_beat_t stage1_q;
  expected_beat_t stage2_q;

  logic ar_handshake;
  logic r_handshake;
  burst_id_t ar_id;
  burst_id_t r_id;
  int unsigned accepted_waiting;
  int unsigned busy_count;
  int unsigned ids_in_use;

  assign ar_handshake = mem_req_o.ar_valid && mem_rsp_i.ar_ready;
  assign r_handshake = mem_rsp_i.r_valid && mem_req_o.r_ready;
  assign ar_id = burst_id_t'(mem_req_o.ar.id);
  assign r_id = burst_id_t'(mem_rsp_i.r.id);
  assign accepted_waiting = $countones(pending_q);
  assign busy_count = $countones(busy_q);
  assign ids_in_use = busy_count + accepted_waiting + 32'(stage1_q.valid && stage1_q.last);

  // The harness reads a request's client and tag from its address. Here the address
  // is the testbench's own, so we find the waiting request that carries it.
  function automatic logic [NumClients*Serials-1:0] requests_at(
      addr_t addr, logic [NumClients-1:0][Serials-1:0] pending,
      addr_t [NumClients-1:0][Serials-1:0] addr_of);
    logic [NumClients*Serials-1:0] found;
    for (int client = 0; client < NumClients; client++) begin
      for (int serial = 0; serial < Serials; serial++) begin
        found[client*Serials+serial] = pending[client][serial] && addr_of[client][serial] == addr;
      end
    end
    return found;
  endfunction

  function automatic int unsigned first_of(logic [NumClients*Serials-1:0] found);
    for (int index = 0; index < NumClients * Serials; index++) begin
      if (found[index]) return index;
    end
    return 0;
  endfunction

  logic [NumClients*Serials-1:0] ar_requests;
  int unsigned ar_request;
  logic [1:0] ar_client;
  serial_t ar_serial;

  assign ar_requests = requests_at(mem_req_o.ar.addr, pending_q, addr_of_q);
  assign ar_request  = first_of(ar_requests);
  assign ar_client   = 2'(ar_request / Serials);
  assign ar_serial   = serial_t'(ar_request);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_serial_q <= '0;
      pending_q <= '0;
      busy_q <= '0;
      beats_q <= '0;
      burst_error_q <= '0;
      stage1_q <= '0;
      stage2_q <= '0;
    end else begin
      for (int client = 0; client < NumClients; client++) begin
        if (req_valid_i[client] && req_ready_o[client]) begin
          next_serial_q[client] <= next_serial_q[client] + 1'b1;
          pending_q[client][next_serial_q[client]] <= 1'b1;
        end
      end
      if (ar_handshake) begin
        pending_q[ar_client][ar_serial] <= 1'b0;
        busy_q[ar_id] <= 1'b1;
        beats_q[ar_id] <= '0;
        burst_error_q[ar_id] <= 1'b0;
      end
      stage1_q.valid <= r_handshake;
      if (r_handshake) begin
        beats_q[r_id] <= beats_q[r_id] + 1'b1;
        burst_error_q[r_id] <= burst_error_q[r_id] || mem_rsp_i.r.resp[1];
        if (mem_rsp_i.r.last) busy_q[r_id] <= 1'b0;
        stage1_q.client <= burst_client_q[r_id];
        stage1_q.tag <= burst_tag_q[r_id];
        stage1_q.beat <= beats_q[r_id];
        stage1_q.data <= mem_rsp_i.r.data;
        stage1_q.error <= burst_error_q[r_id] || mem_rsp_i.r.resp[1];
        stage1_q.last <= mem_rsp_i.r.last;
        stage1_q.slot <= burst_slot_q[r_id];
      end
      stage2_q <= stage1_q;
      stage2_q.valid <= stage1_q.valid && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int client = 0; client < NumClients; client++) begin
      if (req_valid_i[client] && req_ready_o[client]) begin
        addr_of_q[client][next_serial_q[client]] <= req_i[client].addr;
        slot_of_q[client][next_serial_q[client]] <= req_i[client].slot;
        tag_of_q[client][next_serial_q[client]]  <= req_i[client].tag;
      end
    end
    if (ar_handshake) begin
      burst_client_q[ar_id] <= ar_client;
      burst_tag_q[ar_id] <= tag_of_q[ar_client][ar_serial];
      burst_slot_q[ar_id] <= slot_of_q[ar_client][ar_serial];
    end
  end

  // Clients and slave. The testbench holds its requests and returns data only for
  // bursts on the bus, so these formal assumptions are checked on its stimulus.
  // reset_first is left out because the testbench owns the reset. The held request
  // is compared with a copy, not $stable, because $stable on this input port gave
  // false failures in Verilator.
  read_req_t [NumClients-1:0] request_q;

  always_ff @(posedge clk_i) request_q <= req_i;

  for (genvar client = 0; client < NumClients; client++) begin : gen_client
    client_holds :
    assert property (req_valid_i[client] && !req_ready_o[client] |=>
        req_valid_i[client] && req_i[client] == request_q[client]);
    accept_unique_tag :
    assert property (req_valid_i[client] && req_ready_o[client] |->
        !pending_q[client][next_serial_q[client]]);
  end

  // Nobody waits without bound: a waiting client counts the requests of others taken
  // meanwhile, at most one round of the round robin
  logic [NumClients-1:0] waiting_q;
  int unsigned passed_over_q[NumClients];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      for (int client = 0; client < NumClients; client++) passed_over_q[client] <= 0;
    end else begin
      for (int client = 0; client < NumClients; client++) begin
        waiting_q[client] <= req_valid_i[client] && !req_ready_o[client] && !abort_i;
        if (req_valid_i[client] && !req_ready_o[client] && !abort_i) begin
          passed_over_q[client] <= passed_over_q[client] +
              32'((req_ready_o & ~(NumClients'(1) << client)) != '0);
        end else begin
          passed_over_q[client] <= 0;
        end
      end
    end
  end

  for (genvar client = 0; client < NumClients; client++) begin : gen_fair
    logic [IndexWidth-1:0] distance;

    assign distance = IndexWidth'(client) - priority_q;

    passed_over_bounded :
    assert property (passed_over_q[client] <= NumClients - 1);
    pass_count_idle :
    assert property (!waiting_q[client] |-> passed_over_q[client] == 0);
    pointer_closes_in :
    assert property (waiting_q[client] |-> passed_over_q[client] + 32'(distance) <= NumClients - 1);
  end

  r_for_busy_id :
  assert property (mem_rsp_i.r_valid |-> 32'(mem_rsp_i.r.id) < Bursts && busy_q[r_id]);

  // Address channel
  ar_held :
  assert property (mem_req_o.ar_valid && !mem_rsp_i.ar_ready |=> mem_req_o.ar_valid && $stable(
      mem_req_o.ar
  ));
  ar_id_free :
  assert property (ar_handshake |-> !busy_q[ar_id]);
  ar_id_in_range :
  assert property (mem_req_o.ar_valid |-> 32'(mem_req_o.ar.id) < Bursts);
  ar_from_request :
  assert property (ar_handshake |-> ar_requests != '0);
  ar_fields :
  assert property (mem_req_o.ar_valid |->
      mem_req_o.ar.len == 8'd3 && mem_req_o.ar.size == 3'd4 && mem_req_o.ar.burst == 2'b01 &&
      mem_req_o.ar.lock == 1'b0 && mem_req_o.ar.cache == '0 && mem_req_o.ar.prot == '0 &&
      mem_req_o.ar.qos == '0);
  accepted_on_bus :
  assert property (pending_q != '0 |-> mem_req_o.ar_valid);
  two_accepted_waiting :
  assert property (accepted_waiting <= AddressSlots);
  accept_when_id_free :
  assert property (req_valid_i != '0 && !abort_i && ids_in_use < Bursts &&
      accepted_waiting < AddressSlots |-> req_ready_o != '0);
  no_accept_in_abort :
  assert property (abort_i |-> req_ready_o == '0);

  // Read data channel
  r_ready_high :
  assert property (mem_rsp_i.r_valid |-> mem_req_o.r_ready);
  write_channels_quiet :
  assert property (!mem_req_o.aw_valid && !mem_req_o.w_valid && !mem_req_o.b_ready);

  // Delivery two cycles after the data handshake
  beat_to_client :
  assert property (beat_valid_o == (stage2_q.valid ? (NumClients'(1) << stage2_q.client) : '0));
  beat_contents :
  assert property (stage2_q.valid |->
      beat_o.tag == stage2_q.tag && beat_o.beat == stage2_q.beat &&
      beat_o.data == stage2_q.data && beat_o.error == stage2_q.error);
  read_error_once :
  assert property (read_error_valid_o == (stage2_q.valid && stage2_q.last && stage2_q.error &&
      stage2_q.client != 2'(ClientCtl)));
  read_error_slot_matches :
  assert property (read_error_valid_o |-> read_error_slot_o == stage2_q.slot);

  idle_when_empty :
  assert property (idle_o == (busy_q == '0 && !mem_req_o.ar_valid && pending_q == '0 &&
      !stage1_q.valid && !stage2_q.valid));

  // Reachability
  logic aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aborted_q <= 1'b0;
    else if (abort_i) aborted_q <= 1'b1;
  end

  all_ids_busy :
  cover property (busy_q == '1);
  id_reused :
  cover property (ar_handshake && 32'(fresh_q) == Bursts && busy_q != '0);
  error_burst_delivered :
  cover property (read_error_valid_o && beat_valid_o[ClientSwm]);
  interleaved_beats :
  cover property (stage1_q.valid && stage2_q.valid && stage1_q.tag != stage2_q.tag &&
      stage1_q.beat != 2'd0 && stage2_q.beat != 2'd0);
  beat_after_abort :
  cover property (aborted_q && !abort_i && beat_valid_o != '0);

  // Invariants of the inductive proof: the free list, address slots and per-ID
  // state of the design against the shadow above
  logic [Bursts-1:0] free_slot_valid;
  logic [AddressSlots-1:0] address_slot_valid;
  burst_id_t address_ids[AddressSlots];
  addr_t address_addrs[AddressSlots];
  logic [NumClients*Serials-1:0] address_requests[AddressSlots];
  logic [1:0] address_client[AddressSlots];
  serial_t address_serial[AddressSlots];
  info_t address_info[AddressSlots];
  info_t info[Bursts];
  info_t stage1_info;
  int unsigned places[Bursts];

  assign {address_ids[0], address_addrs[0]} = address_entry_0;
  assign {address_ids[1], address_addrs[1]} = address_entry_1;
  assign stage1_info = r_info;

  always_comb begin
    for (int index = 0; index < Bursts; index++) begin
      free_slot_valid[index] = (index - int'(free_read_ptr_q) + Bursts) % Bursts < free_count_q;
      info[index] = info_q[index];
    end
    for (int index = 0; index < AddressSlots; index++) begin
      int unsigned request;
      address_slot_valid[index] =
          (index - int'(address_read_ptr_q) + AddressSlots) % AddressSlots < address_count_q;
      address_requests[index] = requests_at(address_addrs[index], pending_q, addr_of_q);
      request = first_of(address_requests[index]);
      address_client[index] = 2'(request / Serials);
      address_serial[index] = serial_t'(request);
      address_info[index] = info_q[address_ids[index]];
    end

    // Each ID is unused, free, waiting for its address handshake, busy or in its last beat
    for (int id = 0; id < Bursts; id++) begin
      places[id] = 32'(busy_q[id]) + 32'(r_valid_q && r_last_q && r_id_q == burst_id_t'(id));
    end
    for (int index = 0; index < Bursts; index++) begin
      if (free_slot_valid[index]) places[free_ids[index]]++;
    end
    for (int index = 0; index < AddressSlots; index++) begin
      if (address_slot_valid[index]) places[address_ids[index]]++;
    end
  end

  for (genvar index = 0; index < AddressSlots; index++) begin : gen_address_slot
    address_slot_pending :
    assert property (address_slot_valid[index] |-> address_requests[index] != '0);
    address_slot_info :
    assert property (address_slot_valid[index] |->
        address_info[index].client == address_client[index] &&
        address_info[index].tag == tag_of_q[address_client[index]][address_serial[index]] &&
        address_info[index].slot == slot_of_q[address_client[index]][address_serial[index]]);
  end

  free_list_pointers :
  assert property (32'(free_count_q) <= Bursts &&
      int'(free_write_ptr_q) == (int'(free_read_ptr_q) + int'(free_count_q)) % Bursts);
  address_pointers :
  assert property (32'(address_count_q) <= AddressSlots && int'(address_write_ptr_q) ==
      (int'(address_read_ptr_q) + int'(address_count_q)) % AddressSlots);
  address_slots_in_order :
  assert property (address_slot_valid == 2'b11 && address_client[0] == address_client[1] |->
      address_serial[address_read_ptr_q] + 1'b1 == address_serial[!address_read_ptr_q]);
  pending_matches_slots :
  assert property (accepted_waiting == 32'(address_count_q));
  fresh_in_range :
  assert property (32'(fresh_q) <= Bursts);
  outstanding_matches :
  assert property (32'(outstanding_q) == busy_count + 32'(address_count_q) + 32'(r_valid_q && r_last_q));
  ready_before_bursts :
  assert property (!r_ready_q |-> busy_q == '0 && address_count_q == '0 && !stage1_q.valid);

  for (genvar client = 0; client < NumClients; client++) begin : gen_client_tags
    pending_in_order :
    assert property (pending_q[client][next_serial_q[client]-2'd2] |->
        pending_q[client][next_serial_q[client]-1'b1]);
    for (genvar serial = 0; serial < Serials; serial++) begin : gen_tag
      pending_recent :
      assert property (pending_q[client][serial] |->
          serial_t'(serial) == next_serial_q[client] - 1'b1 ||
          serial_t'(serial) == next_serial_q[client] - 2'd2);
    end
  end

  for (genvar id = 0; id < Bursts; id++) begin : gen_id
    logic in_stage1;

    assign in_stage1 = r_valid_q && r_id_q == burst_id_t'(id);

    id_in_one_place :
    assert property (places[id] == ((id < fresh_q) ? 1 : 0));
    beat_count_follows :
    assert property (beat_count_q[id] + 2'(in_stage1) == beats_q[id]);
    idle_id_clean :
    assert property (!busy_q[id] && !in_stage1 |-> beats_q[id] == '0 && !error_q[id]);
    error_follows :
    assert property (busy_q[id] |-> burst_error_q[id] == (error_q[id] || (in_stage1 && r_error_q)));
    busy_info :
    assert property (busy_q[id] || in_stage1 |->
        info[id].client == burst_client_q[id] && info[id].tag == burst_tag_q[id] &&
        info[id].slot == burst_slot_q[id]);
    stage1_busy :
    assert property (in_stage1 |-> r_last_q || busy_q[id]);
  end

  stage1_matches :
  assert property (r_valid_q == stage1_q.valid && (!stage1_q.valid || (
      stage1_info.client == stage1_q.client && stage1_info.tag == stage1_q.tag &&
      stage1_info.slot == stage1_q.slot && r_beat == stage1_q.beat &&
      r_data_q == stage1_q.data && r_beat_error == stage1_q.error &&
      r_last_q == stage1_q.last)));

endmodule

bind wme_rdma wme_rdma_sva #(
    .Cfg(Cfg)
) u_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_i(req_i),
    .beat_valid_o(beat_valid_o),
    .beat_o(beat_o),
    .read_error_valid_o(read_error_valid_o),
    .read_error_slot_o(read_error_slot_o),
    .mem_req_o(mem_req_o),
    .mem_rsp_i(mem_rsp_i),
    .abort_i(abort_i),
    .idle_o(idle_o),
    .fresh_q(fresh_q),
    .outstanding_q(outstanding_q),
    .free_count_q(u_free_ids.count_q),
    .free_read_ptr_q(u_free_ids.read_ptr_q),
    .free_write_ptr_q(u_free_ids.write_ptr_q),
    .free_ids(u_free_ids.storage_q),
    .address_count_q(u_addresses.count_q),
    .address_read_ptr_q(u_addresses.read_ptr_q),
    .address_write_ptr_q(u_addresses.write_ptr_q),
    .address_entry_0(u_addresses.storage_q[0]),
    .address_entry_1(u_addresses.storage_q[1]),
    .info_q(info_q),
    .beat_count_q(beat_count_q),
    .error_q(error_q),
    .r_ready_q(r_ready_q),
    .r_valid_q(r_valid_q),
    .r_id_q(r_id_q),
    .r_data_q(r_data_q),
    .r_error_q(r_error_q),
    .r_last_q(r_last_q),
    .r_info(r_info),
    .r_beat(r_beat),
    .r_beat_error(r_beat_error),
    .priority_q(u_arbiter.priority_q)
);
