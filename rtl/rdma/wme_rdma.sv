// Read engine of the AXI4 master. The four clients are arbitrated round robin and
// every burst takes its own ARID from a free list, so up to Cfg.ReadBursts bursts
// are in flight. We keep the client, tag, slot, beat count and error flag of each
// ID, which lets returning beats go straight to their client in any ID order and
// interleaved. The last beat of a burst puts its ID back on the free list.
module wme_rdma #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg,
    parameter type axi_req_t = wme_pkg::axi_req_t,
    parameter type axi_rsp_t = wme_pkg::axi_rsp_t
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertions samples the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Clients, indexed by wme_pkg::client_e
    input  logic                [wme_pkg::NumClients-1:0] req_valid_i,
    output logic                [wme_pkg::NumClients-1:0] req_ready_o,
    input  wme_pkg::read_req_t  [wme_pkg::NumClients-1:0] req_i,
    output logic                [wme_pkg::NumClients-1:0] beat_valid_o,
    output wme_pkg::read_beat_t                           beat_o,

    // Errors on job traffic
    output logic           read_error_valid_o,
    output wme_pkg::slot_t read_error_slot_o,

    // AXI4 read channels; only ar, ar_valid and r_ready are driven
    output axi_req_t mem_req_o,
    input  axi_rsp_t mem_rsp_i,

    input  logic abort_i,
    output logic idle_o
);

  import wme_pkg::*;

  localparam int unsigned Bursts = Cfg.ReadBursts;
  localparam int unsigned IdWidth = (Bursts > 1) ? $clog2(Bursts) : 1;
  localparam int unsigned CountWidth = $clog2(Bursts + 1);
  localparam int unsigned ClientWidth = $clog2(NumClients);
  localparam int unsigned AddressSlots = 2;
  localparam logic [7:0] BurstLen = 8'd3;
  localparam logic [2:0] BurstSize = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef logic [IdWidth-1:0] burst_id_t;
  typedef logic [CountWidth-1:0] burst_count_t;

  typedef struct packed {
    burst_id_t id;
    addr_t     addr;
  } address_t;

  typedef struct packed {
    logic [ClientWidth-1:0] client;
    slot_t                  slot;
    read_tag_t              tag;
  } burst_info_t;

  // Arbitration
  logic [NumClients-1:0] grant;
  logic [ClientWidth-1:0] grant_index;
  logic grant_valid;
  logic accept;

  // Free list
  burst_count_t fresh_q;
  logic fresh_available;
  logic free_push;
  logic free_push_ready;
  logic free_valid;
  logic free_pop;
  burst_id_t free_id;
  burst_count_t free_count;
  burst_id_t next_id;
  logic id_available;
  burst_count_t outstanding_q;

  // Address channel
  address_t address_push;
  logic address_room;
  logic ar_valid;
  address_t ar_head;
  logic [$clog2(AddressSlots+1)-1:0] address_count;

  // Per-ID state
  burst_info_t [Bursts-1:0] info_q;
  logic [Bursts-1:0][1:0] beat_count_q;
  logic [Bursts-1:0] error_q;
  logic [Bursts-1:0][1:0] resp_q;

  // Beat stage
  logic r_ready_q;
  logic r_valid_q;
  burst_id_t r_id_q;
  logic [DataWidth-1:0] r_data_q;
  logic r_error_q;
  logic [1:0] r_resp_q;
  logic [1:0] r_beat_resp;
  logic r_last_q;
  burst_info_t r_info;
  logic [1:0] r_beat;
  logic r_beat_error;

  // Outputs
  logic [NumClients-1:0] beat_valid_q;
  read_beat_t beat_q;
  logic read_error_valid_q;
  slot_t read_error_slot_q;

  // Arbitration
  wme_rr_arbiter #(
      .Count(NumClients)
  ) u_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(req_valid_i),
      .accept_i(accept),
      .grant_o(grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  assign accept = grant_valid && id_available && address_room && !abort_i;
  assign req_ready_o = accept ? grant : '0;

  // Free IDs. After reset the IDs come from a counter; once all have been used
  // they come back through the FIFO in the order their bursts completed.
  assign fresh_available = (fresh_q != burst_count_t'(Bursts));
  assign id_available = fresh_available || free_valid;
  assign next_id = fresh_available ? burst_id_t'(fresh_q) : free_id;
  assign free_pop = accept && !fresh_available;
  assign free_push = r_valid_q && r_last_q;

  wme_fifo #(
      .data_t(burst_id_t),
      .Depth (Bursts)
  ) u_free_ids (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(free_push),
      .push_ready_o(free_push_ready),
      .push_data_i(r_id_q),
      .pop_valid_o(free_valid),
      .pop_ready_i(free_pop),
      .pop_data_o(free_id),
      .count_o(free_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (accept && fresh_available) fresh_q <= fresh_q + 1'b1;
      if (accept && !free_push) outstanding_q <= outstanding_q + 1'b1;
      else if (free_push && !accept) outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Address channel. Two slots decouple the clients from ARREADY, so a request
  // is taken every cycle while the slave keeps up.
  assign address_push = '{id: next_id, addr: req_i[grant_index].addr};

  wme_fifo #(
      .data_t(address_t),
      .Depth (AddressSlots)
  ) u_addresses (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(accept),
      .push_ready_o(address_room),
      .push_data_i(address_push),
      .pop_valid_o(ar_valid),
      .pop_ready_i(mem_rsp_i.ar_ready),
      .pop_data_o(ar_head),
      .count_o(address_count)
  );

  always_comb begin
    mem_req_o = '0;
    mem_req_o.ar_valid = ar_valid;
    mem_req_o.ar.id = $bits(mem_req_o.ar.id)'(ar_head.id);
    mem_req_o.ar.addr = ar_head.addr;
    mem_req_o.ar.len = BurstLen;
    mem_req_o.ar.size = BurstSize;
    mem_req_o.ar.burst = BurstIncr;
    mem_req_o.r_ready = r_ready_q;
  end

  // Per-ID state
  always_ff @(posedge clk_i) begin
    if (accept) begin
      info_q[next_id] <= '{
          client: grant_index,
          slot: req_i[grant_index].slot,
          tag: req_i[grant_index].tag
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
      error_q <= '0;
      resp_q <= '0;
    end else if (r_valid_q) begin
      beat_count_q[r_id_q] <= r_last_q ? '0 : beat_count_q[r_id_q] + 1'b1;
      error_q[r_id_q] <= !r_last_q && r_beat_error;
      resp_q[r_id_q] <= r_last_q ? RespOkay : r_beat_resp;
    end
  end

  // Beat stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      r_valid_q <= mem_rsp_i.r_valid && r_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_rsp_i.r_valid) begin
      r_id_q <= burst_id_t'(mem_rsp_i.r.id);
      r_data_q <= mem_rsp_i.r.data;
      r_error_q <= mem_rsp_i.r.resp[1];
      r_resp_q <= mem_rsp_i.r.resp;
      r_last_q <= mem_rsp_i.r.last;
    end
  end

  assign r_info = info_q[r_id_q];
  assign r_beat = beat_count_q[r_id_q];
  assign r_beat_error = error_q[r_id_q] || r_error_q;

  // The first failing response of a burst sticks to its later beats
  assign r_beat_resp = error_q[r_id_q] ? resp_q[r_id_q] : (r_error_q ? r_resp_q : RespOkay);

  // Delivery to the clients
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
      read_error_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= (r_valid_q && !abort_i) ? NumClients'(1) << r_info.client : '0;
      read_error_valid_q <= r_valid_q && r_last_q && r_beat_error && !abort_i &&
          (r_info.client != ClientWidth'(ClientCtl));
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      beat_q <= '{
          data: r_data_q,
          beat: r_beat,
          tag: r_info.tag,
          error: r_beat_error,
          resp: r_beat_resp
      };
      read_error_slot_q <= r_info.slot;
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;
  assign read_error_valid_o = read_error_valid_q;
  assign read_error_slot_o = read_error_slot_q;
  assign idle_o = (outstanding_q == '0) && !r_valid_q && (beat_valid_q == '0);

  // The write channels belong to wdma, and IDs above Bursts never return
  logic unused_rsp;
  assign unused_rsp = ^{mem_rsp_i.aw_ready, mem_rsp_i.w_ready, mem_rsp_i.b_valid, mem_rsp_i.b,
                        mem_rsp_i.r.id};

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Shadow of the bursts on the bus, kept apart from the design's own state
  logic [Bursts-1:0] shadow_busy_q;
  logic [1:0] shadow_beats_q[Bursts];
  logic ar_handshake;
  logic ar_waiting;
  logic r_handshake;
  burst_id_t r_id;
  burst_count_t shadow_count;
  burst_count_t queued_count;

  assign ar_handshake = mem_req_o.ar_valid && mem_rsp_i.ar_ready;
  assign ar_waiting = mem_req_o.ar_valid && !mem_rsp_i.ar_ready;
  assign shadow_count = burst_count_t'($countones(shadow_busy_q));
  assign queued_count = burst_count_t'(address_count) + burst_count_t'(r_valid_q && r_last_q);
  assign r_handshake = mem_rsp_i.r_valid && mem_req_o.r_ready;
  assign r_id = burst_id_t'(mem_rsp_i.r.id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_busy_q <= '0;
      for (int unsigned id = 0; id < Bursts; id++) shadow_beats_q[id] <= '0;
    end else begin
      if (ar_handshake) begin
        shadow_busy_q[ar_head.id]  <= 1'b1;
        shadow_beats_q[ar_head.id] <= '0;
      end
      if (r_handshake) begin
        shadow_beats_q[r_id] <= shadow_beats_q[r_id] + 1'b1;
        if (mem_rsp_i.r.last) shadow_busy_q[r_id] <= 1'b0;
      end
    end
  end

  initial begin
    id_width_fits : assert (IdWidth <= Cfg.AxiIdWidth && Cfg.AxiIdWidth <= MaxIdWidth);
  end

  ar_valid_held :
  assert property (ar_waiting |=> mem_req_o.ar_valid && $stable(mem_req_o.ar));
  ar_id_free :
  assert property (ar_handshake |-> !shadow_busy_q[ar_head.id]);
  ar_id_in_range :
  assert property (mem_req_o.ar_valid |-> 32'(mem_req_o.ar.id) < Bursts);
  alloc_id_free :
  assert property (accept |-> !shadow_busy_q[next_id]);
  r_id_outstanding :
  assert property (r_handshake |-> 32'(mem_rsp_i.r.id) < Bursts && shadow_busy_q[r_id]);
  r_last_on_fourth :
  assert property (r_handshake |-> mem_rsp_i.r.last == (shadow_beats_q[r_id] == 2'd3));
  beat_count_in_step :
  assert property (r_valid_q |-> r_last_q == (r_beat == 2'd3));
  ids_conserved :
  assert property (fresh_q == free_count + outstanding_q);
  ids_accounted :
  assert property (outstanding_q == shadow_count + queued_count);
  free_list_room :
  assert property (free_push |-> free_push_ready);
  r_ready_high :
  assert property (mem_rsp_i.r_valid |-> mem_req_o.r_ready);
  beat_onehot :
  assert property ($onehot0(beat_valid_o));
  no_beats_in_abort :
  assert property ($past(abort_i) |-> beat_valid_o == '0);
  no_accept_in_abort :
  assert property (abort_i |-> req_ready_o == '0);

  // Requests that waited in the previous cycle. They are compared by hand because
  // $stable on this input port gave false failures in Verilator.
  logic [NumClients-1:0] request_waiting_q;
  read_req_t [NumClients-1:0] request_q;

  always_ff @(posedge clk_i) begin
    request_waiting_q <= req_valid_i & ~req_ready_o & {NumClients{!abort_i}};
    request_q <= req_i;
  end

  for (genvar client = 0; client < NumClients; client++) begin : gen_request_held
    request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_waiting_q[client] |-> abort_i ||
        (req_valid_i[client] && req_i[client] == request_q[client]));
  end
`endif

endmodule
