// Signals between the testbench classes and the block
interface wme_tb_if (
    input logic clk
);
  logic rst_n;
  wme_pkg::lite_req_t reg_req;
  wme_pkg::lite_rsp_t reg_rsp;
  wme_pkg::axi_req_t mem_req;
  wme_pkg::axi_rsp_t mem_rsp;
  logic irq;
  longint unsigned cycle;
endinterface
