// Top-level testbench of the motion estimation block
module tb_wme_top;
  import wme_test_pkg::*;

  parameter int unsigned ReadBursts = wme_pkg::WmeDefaultCfg.ReadBursts;

  function automatic wme_pkg::wme_cfg_t make_cfg();
    wme_pkg::wme_cfg_t cfg;
    cfg = wme_pkg::WmeDefaultCfg;
    cfg.ReadBursts = ReadBursts;
    cfg.AxiIdWidth = $clog2(ReadBursts);
    return cfg;
  endfunction

  localparam wme_pkg::wme_cfg_t Cfg = make_cfg();

  logic clk;
  logic rst_n;
  wme_pkg::lite_req_t reg_req;
  wme_pkg::lite_rsp_t reg_rsp;
  wme_pkg::axi_req_t mem_req;
  wme_pkg::axi_rsp_t mem_rsp;
  logic irq;

  wme_tb_if tb_if (.clk(clk));

  // 480 MHz
  initial begin
    clk = 1'b0;
    forever #1.04ns clk = ~clk;
  end

  // Reset falls at time zero, so a block started from random state sees an edge
  initial begin
    tb_if.cycle = 0;
    tb_if.rst_n = 1'b1;
  end
  always @(posedge clk) tb_if.cycle <= tb_if.cycle + 1;

  assign rst_n = tb_if.rst_n;
  assign reg_req = tb_if.reg_req;
  assign mem_rsp = tb_if.mem_rsp;
  assign tb_if.reg_rsp = reg_rsp;
  assign tb_if.mem_req = mem_req;
  assign tb_if.irq = irq;

  wme_top #(
      .Cfg(Cfg),
      .axi_req_t(wme_pkg::axi_req_t),
      .axi_rsp_t(wme_pkg::axi_rsp_t),
      .lite_req_t(wme_pkg::lite_req_t),
      .lite_rsp_t(wme_pkg::lite_rsp_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .irq_o(irq)
  );

  initial begin
    wme_tests tests;
    string name;
    if (!$value$plusargs("test=%s", name)) name = "reg_access";
    tests = new(tb_if);
    tests.run(name);
  end

  // Read beats per ID, to check RLAST on the fourth
  logic [1:0] r_beat[64];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (r_beat[i]) r_beat[i] <= 2'd0;
    end else if (mem_rsp.r_valid && mem_req.r_ready) begin
      r_beat[mem_rsp.r.id] <= r_beat[mem_rsp.r.id] + 2'd1;
    end
  end

  // Master port: valid held with its payload until ready
  property p_hold(logic valid, logic ready, logic [$bits(
wme_pkg::axi_ax_t
)-1:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_hold :
  assert property (p_hold(mem_req.ar_valid, mem_rsp.ar_ready, mem_req.ar));
  a_aw_hold :
  assert property (p_hold(mem_req.aw_valid, mem_rsp.aw_ready, mem_req.aw));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mem_req.w_valid && !mem_rsp.w_ready |=> mem_req.w_valid && $stable(
      mem_req.w
  ));

  // Burst shapes and fixed fields
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) mem_req.ar_valid |->
                   mem_req.ar.len == 8'd3 && mem_req.ar.size == 3'd4 && mem_req.ar.burst == 2'b01
                   && mem_req.ar.addr[5:0] == 6'd0 && mem_req.ar.id < Cfg.ReadBursts
                   && mem_req.ar.cache == 4'd0 && mem_req.ar.prot == 3'd0
                   && mem_req.ar.qos == 4'd0 && mem_req.ar.lock == 1'b0);
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) mem_req.aw_valid |->
                   (mem_req.aw.len == 8'd3 || mem_req.aw.len == 8'd1 || mem_req.aw.len == 8'd0)
                   && mem_req.aw.size == 3'd4
                   && mem_req.aw.burst == 2'b01 && mem_req.aw.id == '0
                   && mem_req.aw.cache == 4'd0 && mem_req.aw.prot == 3'd0
                   && mem_req.aw.qos == 4'd0 && mem_req.aw.lock == 1'b0);
  // Sum writes into a search table carry bytes 4 to 11 only
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) mem_req.w_valid |->
                   mem_req.w.strb == '1 || mem_req.w.strb == '0 || mem_req.w.strb == 16'h0FF0);
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> mem_req.r_ready);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rsp.r_valid |->
                   mem_rsp.r.last == (r_beat[mem_rsp.r.id] == 2'd3));

  // Register port: responses held until ready
  a_lite_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_rsp.b_valid && !reg_req.b_ready |=> reg_rsp.b_valid
                   && $stable(
      reg_rsp.b_resp
  ));
  a_lite_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_rsp.r_valid && !reg_req.r_ready |=> reg_rsp.r_valid
                   && $stable(
      reg_rsp.r_data
  ) && $stable(
      reg_rsp.r_resp
  ));

  // Nothing moves while reset is low
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      a_reset_master :
      assert (!mem_req.ar_valid && !mem_req.aw_valid && !mem_req.w_valid && !mem_req.b_ready
              && !mem_req.r_ready)
      else $error("master valid or ready during reset");
      a_reset_slave :
      assert (!reg_rsp.aw_ready && !reg_rsp.w_ready && !reg_rsp.b_valid && !reg_rsp.ar_ready
              && !reg_rsp.r_valid)
      else $error("register port valid or ready during reset");
      a_reset_irq :
      assert (!irq)
      else $error("irq during reset");
    end
  end
endmodule
