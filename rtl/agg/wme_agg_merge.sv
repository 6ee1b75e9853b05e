// Best four entries of the four lane lists of a 64x32 stream, in increasing key order.
// Two sorted lists are cut to their four least entries by comparing each entry of one
// with the mirrored entry of the other, which leaves a bitonic sequence that two
// compare stages sort. Lanes 0 and 1 and lanes 2 and 3 are merged this way and then
// the two results, in six stages of four compares each.
module wme_agg_merge (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input logic                                        valid_i,
    input wme_agg_pkg::list_t [wme_agg_pkg::Lanes-1:0] lists_i,

    // Six cycles later
    output logic               valid_o,
    output wme_agg_pkg::list_t list_o
);

  import wme_agg_pkg::*;

  localparam int unsigned Stages = 6;

  function automatic list_t least_four(list_t low, list_t high);
    list_t cut;
    for (int entry = 0; entry < ListLength; entry++) begin
      list_entry_t other;
      other = high[ListLength-1-entry];
      cut[entry] = key_before(other.valid, other.key, low[entry].valid, low[entry].key) ? other :
          low[entry];
    end
    return cut;
  endfunction

  function automatic list_t order_pairs(list_t list, int distance);
    list_t ordered;
    ordered = list;
    for (int entry = 0; entry < ListLength; entry++) begin
      if ((entry & distance) == 0) begin
        if (key_before(
                list[entry+distance].valid,
                list[entry+distance].key,
                list[entry].valid,
                list[entry].key
            )) begin
          ordered[entry] = list[entry+distance];
          ordered[entry+distance] = list[entry];
        end
      end
    end
    return ordered;
  endfunction

  logic [Stages-1:0] valid_q;
  list_t [1:0] pair_q;
  list_t [1:0] pair_far_q;
  list_t [1:0] pair_sorted_q;
  list_t cut_q;
  list_t cut_far_q;
  list_t sorted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (abort_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // Lanes in pairs
  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < 2; pair++) begin
      if (valid_i) pair_q[pair] <= least_four(lists_i[2*pair], lists_i[2*pair+1]);
      if (valid_q[0]) pair_far_q[pair] <= order_pairs(pair_q[pair], 2);
      if (valid_q[1]) pair_sorted_q[pair] <= order_pairs(pair_far_q[pair], 1);
    end
  end

  // The two pairs
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) cut_q <= least_four(pair_sorted_q[0], pair_sorted_q[1]);
    if (valid_q[3]) cut_far_q <= order_pairs(cut_q, 2);
    if (valid_q[4]) sorted_q <= order_pairs(cut_far_q, 1);
  end

  assign valid_o = valid_q[Stages-1];
  assign list_o  = sorted_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertions samples the reset
  for (genvar entry = 1; entry < ListLength; entry++) begin : gen_order_checks
    merged_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !key_before(
        list_o[entry].valid, list_o[entry].key, list_o[entry-1].valid, list_o[entry-1].key
    ));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
