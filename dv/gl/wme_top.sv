// wme_top over the netlist, whose top module the gate-level script renames
module wme_top #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg,
    parameter type axi_req_t = wme_pkg::axi_req_t,
    parameter type axi_rsp_t = wme_pkg::axi_rsp_t,
    parameter type lite_req_t = wme_pkg::lite_req_t,
    parameter type lite_rsp_t = wme_pkg::lite_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  lite_req_t reg_req_i,
    output lite_rsp_t reg_rsp_o,

    output axi_req_t mem_req_o,
    input  axi_rsp_t mem_rsp_i,

    output logic irq_o
);

  // Only the shipped configuration was synthesized
  if (Cfg != wme_pkg::WmeDefaultCfg) begin : gen_cfg_check
    $error("the netlist is built with the default configuration only");
  end

  // Port widths of the netlist
  localparam int unsigned GivenBits[4] = '{
      $bits(axi_req_t),
      $bits(axi_rsp_t),
      $bits(lite_req_t),
      $bits(lite_rsp_t)
  };
  localparam int unsigned NetlistBits[4] = '{
      $bits(wme_pkg::axi_req_t),
      $bits(wme_pkg::axi_rsp_t),
      $bits(wme_pkg::lite_req_t),
      $bits(wme_pkg::lite_rsp_t)
  };
  if (GivenBits != NetlistBits) begin : gen_type_check
    $error("port types differ from those of the netlist");
  end

  wme_top_netlist u_netlist (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp_o),
      .mem_req_o(mem_req_o),
      .mem_rsp_i(mem_rsp_i),
      .irq_o(irq_o)
  );

endmodule
