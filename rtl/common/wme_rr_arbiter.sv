// Round-robin arbiter; the grant is combinational and the pointer moves on accept
module wme_rr_arbiter #(
    parameter int unsigned Count = 4,
    localparam int unsigned IndexWidth = (Count > 1) ? $clog2(Count) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [     Count-1:0] request_i,
    input  logic                  accept_i,
    output logic [     Count-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o,
    output logic                  grant_valid_o
);

  logic [IndexWidth-1:0] priority_q;

  // First requester at or after the priority pointer
  always_comb begin
    grant_o = '0;
    grant_index_o = '0;
    grant_valid_o = 1'b0;
    for (int offset = 0; offset < Count; offset++) begin
      logic [IndexWidth-1:0] index;
      index = IndexWidth'((int'(priority_q) + offset) % Count);
      if (!grant_valid_o && request_i[index]) begin
        grant_valid_o = 1'b1;
        grant_index_o = index;
        grant_o[index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '0;
    end else if (accept_i && grant_valid_o) begin
      priority_q <= (grant_index_o == IndexWidth'(Count - 1)) ? '0 : grant_index_o + 1'b1;
    end
  end

`ifndef SYNTHESIS
  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0);
`endif

endmodule
