// Reset from unknown state, over the RTL or the netlist
module tb_wme_reset_x;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 200;

  logic clk;
  logic rst_n;
  wme_pkg::lite_req_t reg_req;
  wme_pkg::lite_rsp_t reg_rsp;
  wme_pkg::axi_req_t mem_req;
  wme_pkg::axi_rsp_t mem_rsp;
  logic irq;

  wme_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .irq_o(irq)
  );

  // Control outputs by name
  typedef struct {
    string name;
    logic  value;
  } control_t;

  function automatic void read_controls(ref control_t controls[$]);
    controls = '{
        '{"mem_req_o.aw_valid", mem_req.aw_valid},
        '{"mem_req_o.w_valid", mem_req.w_valid},
        '{"mem_req_o.ar_valid", mem_req.ar_valid},
        '{"mem_req_o.b_ready", mem_req.b_ready},
        '{"mem_req_o.r_ready", mem_req.r_ready},
        '{"reg_rsp_o.aw_ready", reg_rsp.aw_ready},
        '{"reg_rsp_o.w_ready", reg_rsp.w_ready},
        '{"reg_rsp_o.b_valid", reg_rsp.b_valid},
        '{"reg_rsp_o.ar_ready", reg_rsp.ar_ready},
        '{"reg_rsp_o.r_valid", reg_rsp.r_valid},
        '{"irq_o", irq}
    };
  endfunction

  // 480 MHz
  initial begin
    clk = 1'b0;
    forever #1.04ns clk = ~clk;
  end

  int unsigned passed;
  int unsigned failed;

  initial begin
    control_t controls[$];
    int unsigned unknown_after;
    int unsigned high_during;

    // Reset from time zero, bus inputs unknown for the first half of it
    rst_n = 1'b0;
    reg_req = 'x;
    mem_rsp = 'x;

    // Low during reset, from the first edge on
    high_during = 0;
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      if (cycle == ResetCycles / 2) begin
        reg_req = '0;
        mem_rsp = '0;
      end
      @(posedge clk);
      #100ps;
      read_controls(controls);
      foreach (controls[i]) begin
        if (controls[i].value !== 1'b0) begin
          high_during++;
          $error("cycle in reset: %s is %b, not 0", controls[i].name, controls[i].value);
        end
      end
    end
    if (high_during == 0) passed++;
    else failed++;

    // Known on every cycle after release
    @(negedge clk);
    rst_n = 1'b1;
    unknown_after = 0;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(posedge clk);
      #100ps;
      read_controls(controls);
      foreach (controls[i]) begin
        if ($isunknown(controls[i].value)) begin
          unknown_after++;
          if (unknown_after <= 20) begin
            $error("cycle %0d after reset: %s is %b", cycle, controls[i].name, controls[i].value);
          end
        end
      end
    end
    if (unknown_after == 0) passed++;
    else failed++;

    $display("reset check: %0d bad values in reset, %0d unknown values in %0d cycles after",
             high_during, unknown_after, CheckCycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
