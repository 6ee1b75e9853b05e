// Synchronous FIFO on flops with a registered count
module wme_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic  push_valid_i,
    output logic  push_ready_o,
    input  data_t push_data_i,

    output logic  pop_valid_o,
    input  logic  pop_ready_i,
    output data_t pop_data_o,

    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  data_t storage_q[Depth];
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  assign push_ready_o = (count_q != CountWidth'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = storage_q[read_ptr_q];
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop) read_ptr_q <= next_ptr(read_ptr_q);
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) storage_q[write_ptr_q] <= push_data_i;
  end

`ifndef SYNTHESIS
  // With Depth one below a power of two the count's width already holds the bound
  /* verilator lint_off CMPCONST */
  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));
  /* verilator lint_on CMPCONST */
  push_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !$isunknown(push_data_i));
`endif

endmodule
