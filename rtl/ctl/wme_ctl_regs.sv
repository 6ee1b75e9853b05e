// AXI4-Lite register file of wme_ctl. A write needs its address and data together
// and takes effect at its handshake; a read samples the registers at its handshake,
// so it returns the value from before a write in the same cycle. Counter low-word
// reads capture the high word for the following high-word read.
module wme_ctl_regs #(
    parameter type lite_req_t = wme_pkg::lite_req_t,
    parameter type lite_rsp_t = wme_pkg::lite_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Register port and interrupt
    /* verilator lint_off UNUSEDSIGNAL */  // protection and byte address bits are ignored
    input  lite_req_t reg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lite_rsp_t reg_rsp_o,
    output logic      irq_o,

    // Control
    output logic enable_o,
    output logic abort_start_o,
    output logic init_o,

    // Block state
    input logic                                               busy_i,
    input logic                                               halted_i,
    input logic                                               aborting_i,
    input logic                                               completion_full_i,
    input logic           [         wme_ctl_pkg::NumIrqs-1:0] irq_set_i,
    input logic           [wme_ctl_pkg::FaultStatusWidth-1:0] fault_status_i,
    input wme_pkg::addr_t                                     fault_addr_i,

    // Rings
    output wme_ctl_pkg::desc_line_t  desc_base_o,
    output wme_ctl_pkg::ring_size_t  desc_size_o,
    output wme_ctl_pkg::ring_pos_t   desc_prod_o,
    input  wme_ctl_pkg::ring_pos_t   desc_cons_i,
    output wme_ctl_pkg::cmpl_entry_t cmpl_base_o,
    output wme_ctl_pkg::ring_size_t  cmpl_size_o,
    output wme_ctl_pkg::ring_pos_t   cmpl_cons_o,
    input  wme_ctl_pkg::ring_pos_t   cmpl_prod_i,

    // Engine settings
    output wme_pkg::engine_cfg_t engine_cfg_o,

    // Counter events
    input logic [wme_pkg::NumClients-1:0] read_beat_i,
    input logic                           write_beat_i,
    input logic                           array_busy_i,
    input logic                           stripe_active_i
);

  import wme_pkg::*;
  import wme_ctl_pkg::*;

  localparam int unsigned WordAddrWidth = LiteAddrWidth - 2;
  localparam int unsigned NumCounters = 7;
  localparam int unsigned AddrHighWidth = AddrWidth - 32;
  localparam logic [31:0] IdValue = 32'h574D_0103;
  localparam logic [31:0] TapsResetLow = 32'h14FB_0100;
  localparam logic [31:0] TapsResetHigh = 32'h0001_FB14;
  localparam logic [7:0] FilterCtrlReset = 8'h65;

  // Word offsets
  localparam logic [WordAddrWidth-1:0] AddrId = WordAddrWidth'(12'h000 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCtrl = WordAddrWidth'(12'h004 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrStatus = WordAddrWidth'(12'h008 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrIrqStatus = WordAddrWidth'(12'h00C >> 2);
  localparam logic [WordAddrWidth-1:0] AddrIrqEnable = WordAddrWidth'(12'h010 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrFaultStatus = WordAddrWidth'(12'h014 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrFaultAddrLow = WordAddrWidth'(12'h018 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrFaultAddrHigh = WordAddrWidth'(12'h01C >> 2);
  localparam logic [WordAddrWidth-1:0] AddrDescBaseLow = WordAddrWidth'(12'h020 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrDescBaseHigh = WordAddrWidth'(12'h024 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrDescSize = WordAddrWidth'(12'h028 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrDescProd = WordAddrWidth'(12'h02C >> 2);
  localparam logic [WordAddrWidth-1:0] AddrDescCons = WordAddrWidth'(12'h030 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCmplBaseLow = WordAddrWidth'(12'h040 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCmplBaseHigh = WordAddrWidth'(12'h044 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCmplSize = WordAddrWidth'(12'h048 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCmplProd = WordAddrWidth'(12'h04C >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCmplCons = WordAddrWidth'(12'h050 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrTapsLow = WordAddrWidth'(12'h060 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrTapsHigh = WordAddrWidth'(12'h064 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrFilterCtrl = WordAddrWidth'(12'h068 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCounterFirst = WordAddrWidth'(12'h080 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCounterLast = WordAddrWidth'(12'h0B4 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCostFirst = WordAddrWidth'(12'h100 >> 2);
  localparam logic [WordAddrWidth-1:0] AddrCostLast = WordAddrWidth'(12'h1FC >> 2);

  // Control bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned CtrlInit = 2;
  localparam int unsigned CtrlClearCounters = 3;

  // Handshakes
  logic write_accept;
  logic read_accept;
  logic b_valid_q;
  logic r_valid_q;
  logic [31:0] r_data_q;
  logic [WordAddrWidth-1:0] write_addr;
  logic [WordAddrWidth-1:0] read_addr;
  logic [31:0] write_data;
  logic [31:0] byte_mask;

  // Registers
  logic enable_q;
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic irq_q;
  logic [31:6] desc_base_low_q;
  logic [AddrHighWidth-1:0] desc_base_high_q;
  ring_size_t desc_size_q;
  ring_pos_t desc_prod_q;
  logic [31:5] cmpl_base_low_q;
  logic [AddrHighWidth-1:0] cmpl_base_high_q;
  ring_size_t cmpl_size_q;
  ring_pos_t cmpl_cons_q;
  logic [31:0] taps_low_q;
  logic [31:0] taps_high_q;
  logic [7:0] filter_ctrl_q;
  logic [CostTableEntries-1:0][TableWidth-1:0] cost_table_q;

  // Counters
  logic clear_counters;
  logic [NumCounters-1:0] counter_event;
  logic [NumCounters-1:0][63:0] counter_value;
  logic [NumCounters-1:0][31:0] captured_high_q;
  logic ctrl_write;
  logic [31:0] read_value;
  logic read_is_counter;
  logic [3:0] counter_offset;
  logic [2:0] counter_index;
  logic counter_high_word;

  // The ready outputs are gated by the reset input itself, so an access in the first cycle
  // after reset is taken while the port stays quiet in reset. The reset is released
  // synchronously, so this gate is an ordinary timed input path.
  /* verilator lint_off SYNCASYNCNET */
  assign write_accept = rst_ni && !b_valid_q && reg_req_i.aw_valid && reg_req_i.w_valid;
  assign read_accept = rst_ni && !r_valid_q && reg_req_i.ar_valid;
  /* verilator lint_on SYNCASYNCNET */
  assign write_addr = reg_req_i.aw_addr[LiteAddrWidth-1:2];
  assign read_addr = reg_req_i.ar_addr[LiteAddrWidth-1:2];
  assign write_data = reg_req_i.w_data;
  assign byte_mask = {
    {8{reg_req_i.w_strb[3]}},
    {8{reg_req_i.w_strb[2]}},
    {8{reg_req_i.w_strb[1]}},
    {8{reg_req_i.w_strb[0]}}
  };

  always_comb begin
    reg_rsp_o = '0;
    reg_rsp_o.aw_ready = write_accept;
    reg_rsp_o.w_ready = write_accept;
    reg_rsp_o.b_valid = b_valid_q;
    reg_rsp_o.b_resp = RespOkay;
    reg_rsp_o.ar_ready = read_accept;
    reg_rsp_o.r_valid = r_valid_q;
    reg_rsp_o.r_data = r_data_q;
    reg_rsp_o.r_resp = RespOkay;
  end

  // Response channels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      if (write_accept) b_valid_q <= 1'b1;
      else if (reg_req_i.b_ready) b_valid_q <= 1'b0;
      if (read_accept) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_value;
      end else if (reg_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Control pulses
  assign ctrl_write = write_accept && write_addr == AddrCtrl && reg_req_i.w_strb[0];
  assign abort_start_o = ctrl_write && write_data[CtrlAbort] && !aborting_i;
  assign init_o = ctrl_write && write_data[CtrlInit] && !busy_i;
  assign clear_counters = ctrl_write && write_data[CtrlClearCounters];

  // Writable registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      desc_base_low_q <= '0;
      desc_base_high_q <= '0;
      desc_size_q <= '0;
      desc_prod_q <= '0;
      cmpl_base_low_q <= '0;
      cmpl_base_high_q <= '0;
      cmpl_size_q <= '0;
      cmpl_cons_q <= '0;
      taps_low_q <= TapsResetLow;
      taps_high_q <= TapsResetHigh;
      filter_ctrl_q <= FilterCtrlReset;
      cost_table_q <= '0;
    end else begin
      if (write_accept) begin
        unique case (write_addr)
          AddrCtrl: begin
            if (reg_req_i.w_strb[0]) enable_q <= write_data[CtrlEnable];
          end
          AddrIrqEnable: begin
            irq_enable_q <= irq_enable_q & ~byte_mask[NumIrqs-1:0] |
                write_data[NumIrqs-1:0] & byte_mask[NumIrqs-1:0];
          end
          AddrDescBaseLow: begin
            desc_base_low_q <= desc_base_low_q & ~byte_mask[31:6] |
                write_data[31:6] & byte_mask[31:6];
          end
          AddrDescBaseHigh: begin
            desc_base_high_q <= desc_base_high_q & ~byte_mask[AddrHighWidth-1:0] |
                write_data[AddrHighWidth-1:0] & byte_mask[AddrHighWidth-1:0];
          end
          AddrDescSize: begin
            desc_size_q <= desc_size_q & ~byte_mask[RingSizeWidth-1:0] |
                write_data[RingSizeWidth-1:0] & byte_mask[RingSizeWidth-1:0];
          end
          AddrDescProd: begin
            desc_prod_q <= desc_prod_q & ~byte_mask[RingPosWidth-1:0] |
                write_data[RingPosWidth-1:0] & byte_mask[RingPosWidth-1:0];
          end
          AddrCmplBaseLow: begin
            cmpl_base_low_q <= cmpl_base_low_q & ~byte_mask[31:5] |
                write_data[31:5] & byte_mask[31:5];
          end
          AddrCmplBaseHigh: begin
            cmpl_base_high_q <= cmpl_base_high_q & ~byte_mask[AddrHighWidth-1:0] |
                write_data[AddrHighWidth-1:0] & byte_mask[AddrHighWidth-1:0];
          end
          AddrCmplSize: begin
            cmpl_size_q <= cmpl_size_q & ~byte_mask[RingSizeWidth-1:0] |
                write_data[RingSizeWidth-1:0] & byte_mask[RingSizeWidth-1:0];
          end
          AddrCmplCons: begin
            cmpl_cons_q <= cmpl_cons_q & ~byte_mask[RingPosWidth-1:0] |
                write_data[RingPosWidth-1:0] & byte_mask[RingPosWidth-1:0];
          end
          AddrTapsLow:  taps_low_q <= taps_low_q & ~byte_mask | write_data & byte_mask;
          AddrTapsHigh: taps_high_q <= taps_high_q & ~byte_mask | write_data & byte_mask;
          AddrFilterCtrl: begin
            filter_ctrl_q <= filter_ctrl_q & ~byte_mask[7:0] | write_data[7:0] & byte_mask[7:0];
          end
          default: begin
            if (write_addr >= AddrCostFirst && write_addr <= AddrCostLast && reg_req_i.w_strb[0])
              cost_table_q[write_addr[5:0]] <= write_data[7:0];
          end
        endcase
      end

      // ENABLE stays clear for the whole abort, also against a write in its first cycle
      if (aborting_i || abort_start_o) enable_q <= 1'b0;

      // Hardware sets win over a clear in the same cycle
      if (write_accept && write_addr == AddrIrqStatus) begin
        irq_status_q <= irq_status_q & ~(write_data[NumIrqs-1:0] & byte_mask[NumIrqs-1:0]) |
            irq_set_i;
      end else begin
        irq_status_q <= irq_status_q | irq_set_i;
      end
    end
  end

  // Interrupt line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) irq_q <= 1'b0;
    else irq_q <= |(irq_status_q & irq_enable_q);
  end

  assign irq_o = irq_q;

  // Counters
  assign counter_event = {
    stripe_active_i,
    array_busy_i,
    write_beat_i,
    read_beat_i[ClientCtl],
    read_beat_i[ClientMvp],
    read_beat_i[ClientCur],
    read_beat_i[ClientSwm]
  };

  // Read beats reach the units two cycles after their R handshake, and wdma
  // registers its W handshake once
  localparam int unsigned ReadBeatDelay = 2;
  localparam int unsigned WriteBeatDelay = 1;

  for (genvar counter = 0; counter < NumCounters; counter++) begin : gen_counter
    wme_ctl_counter #(
        .Step(counter < 5 ? 16 : 1),
        .EventDelay(counter < 4 ? ReadBeatDelay : counter == 4 ? WriteBeatDelay : 0)
    ) u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_counters),
        .event_i(counter_event[counter]),
        .value_o(counter_value[counter])
    );
  end

  assign read_is_counter = read_addr >= AddrCounterFirst && read_addr <= AddrCounterLast;
  assign counter_offset = 4'(read_addr - AddrCounterFirst);
  assign counter_index = counter_offset[3:1];
  assign counter_high_word = counter_offset[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_high_q <= '0;
    end else if (clear_counters) begin
      captured_high_q <= '0;
    end else if (read_accept && read_is_counter && !counter_high_word) begin
      for (int counter = 0; counter < NumCounters; counter++) begin
        if (counter_index == 3'(counter)) captured_high_q[counter] <= counter_value[counter][63:32];
      end
    end
  end

  // Read data
  always_comb begin
    read_value = '0;
    unique case (read_addr)
      AddrId: read_value = IdValue;
      AddrCtrl: read_value = {30'd0, aborting_i, enable_q};
      AddrStatus: read_value = {28'd0, completion_full_i, aborting_i, halted_i, busy_i};
      AddrIrqStatus: read_value = 32'(irq_status_q);
      AddrIrqEnable: read_value = 32'(irq_enable_q);
      AddrFaultStatus: read_value = 32'(fault_status_i);
      AddrFaultAddrLow: read_value = fault_addr_i[31:0];
      AddrFaultAddrHigh: read_value = 32'(fault_addr_i[AddrWidth-1:32]);
      AddrDescBaseLow: read_value = {desc_base_low_q, 6'd0};
      AddrDescBaseHigh: read_value = 32'(desc_base_high_q);
      AddrDescSize: read_value = 32'(desc_size_q);
      AddrDescProd: read_value = 32'(desc_prod_q);
      AddrDescCons: read_value = 32'(desc_cons_i);
      AddrCmplBaseLow: read_value = {cmpl_base_low_q, 5'd0};
      AddrCmplBaseHigh: read_value = 32'(cmpl_base_high_q);
      AddrCmplSize: read_value = 32'(cmpl_size_q);
      AddrCmplProd: read_value = 32'(cmpl_prod_i);
      AddrCmplCons: read_value = 32'(cmpl_cons_q);
      AddrTapsLow: read_value = taps_low_q;
      AddrTapsHigh: read_value = taps_high_q;
      AddrFilterCtrl: read_value = {24'd0, filter_ctrl_q};
      default: begin
        if (read_is_counter) begin
          for (int counter = 0; counter < NumCounters; counter++) begin
            if (counter_index == 3'(counter)) begin
              read_value = counter_high_word ? captured_high_q[counter] :
                  counter_value[counter][31:0];
            end
          end
        end else if (read_addr >= AddrCostFirst && read_addr <= AddrCostLast) begin
          read_value = {24'd0, cost_table_q[read_addr[5:0]]};
        end
      end
    endcase
  end

  // Outputs
  assign enable_o = enable_q;
  assign desc_base_o = {desc_base_high_q, desc_base_low_q};
  assign desc_size_o = desc_size_q;
  assign desc_prod_o = desc_prod_q;
  assign cmpl_base_o = {cmpl_base_high_q, cmpl_base_low_q};
  assign cmpl_size_o = cmpl_size_q;
  assign cmpl_cons_o = cmpl_cons_q;

  always_comb begin
    engine_cfg_o.cost_table = cost_table_q;
    engine_cfg_o.taps = {taps_high_q, taps_low_q};
    engine_cfg_o.filter_shift = filter_ctrl_q[3:0];
    engine_cfg_o.filter_length = filter_ctrl_q[7:4];
  end

`ifndef SYNTHESIS
  b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && !reg_req_i.b_ready |=> b_valid_q);
  r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_q && !reg_req_i.r_ready |=> r_valid_q && $stable(
      r_data_q
  ));
  irq_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == $past(
      |(irq_status_q & irq_enable_q)
  ));
  abort_clears_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aborting_i |=> !enable_q);
`endif

endmodule
