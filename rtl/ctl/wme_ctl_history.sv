// Group, layer, run and failure of recent descriptors of wme_ctl, by fetch sequence
// number modulo the depth. A descriptor is recorded when it is checked and its
// failure when it retires. Both lookups count back from their own sequence number
// by each fetch distance of a job's earlier producers, so an entry not recorded since
// INIT names no group.
// The run number steps whenever a descriptor's group differs from the one checked
// before it, so two entries are of the same group exactly when their runs match.
module wme_ctl_history (
    input logic clk_i,
    input logic rst_ni,
    input logic init_i,

    // Run of the descriptor about to be checked
    input  logic                                                        start_i,
    input  wme_ctl_pkg::history_index_t                                 start_seq_i,
    input  logic                        [                          7:0] start_group_i,
    output wme_ctl_pkg::run_t                                           check_run_o,

    // Descriptor being checked
    input  logic                                                        write_i,
    input  wme_ctl_pkg::history_index_t                                 check_seq_i,
    input  logic                        [                          7:0] check_group_i,
    input  logic                        [                          1:0] check_layer_i,
    input  wme_ctl_pkg::earlier_mask_t                                  check_earlier_i,
    output logic                                                        check_conflict_o,

    // Oldest job
    input  logic                                                        retire_i,
    input  wme_ctl_pkg::history_index_t                                 retire_seq_i,
    input  logic                                                        retire_failed_i,
    input  wme_ctl_pkg::earlier_mask_t                                  retire_earlier_i,
    output logic                                                        retire_source_failed_o
);

  import wme_ctl_pkg::*;

  logic valid_q[HistoryDepth];
  logic [7:0] group_q[HistoryDepth];
  logic [1:0] layer_q[HistoryDepth];
  logic failed_q[HistoryDepth];
  run_t run_q[HistoryDepth];
  run_t check_run_q;
  history_index_t previous;

  // Validity and failure
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < HistoryDepth; entry++) begin
        valid_q[entry]  <= 1'b0;
        failed_q[entry] <= 1'b0;
      end
    end else if (init_i) begin
      for (int entry = 0; entry < HistoryDepth; entry++) valid_q[entry] <= 1'b0;
    end else begin
      if (write_i) begin
        valid_q[check_seq_i]  <= 1'b1;
        failed_q[check_seq_i] <= 1'b0;
      end
      if (retire_i) failed_q[retire_seq_i] <= retire_failed_i;
    end
  end

  // Group, layer and run, qualified by the valid bits
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      group_q[check_seq_i] <= check_group_i;
      layer_q[check_seq_i] <= check_layer_i;
      run_q[check_seq_i]   <= check_run_q;
    end
  end

  // Run of the next descriptor, formed when its check starts. Checks run one at a time
  // in ring order, so the entry before it is already recorded.
  assign previous = start_seq_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_run_q <= '0;
    end else if (start_i) begin
      if (!valid_q[previous]) begin
        check_run_q <= check_run_q + 1'b1;
      end else if (group_q[previous] == start_group_i) begin
        check_run_q <= run_q[previous];
      end else begin
        check_run_q <= run_q[previous] + 1'b1;
      end
    end
  end

  assign check_run_o = check_run_q;

  // Earlier producer of the same run whose layer is not lower
  always_comb begin
    check_conflict_o = 1'b0;
    for (int distance = 1; distance <= int'(MaxDistance); distance++) begin
      history_index_t position;
      position = check_seq_i - HistoryWidth'(distance);
      if (check_earlier_i[distance] && valid_q[position] && run_q[position] == check_run_q &&
          layer_q[position] >= check_layer_i) begin
        check_conflict_o = 1'b1;
      end
    end
  end

  // Earlier producer of the oldest job that completed with an error
  always_comb begin
    retire_source_failed_o = 1'b0;
    for (int distance = 1; distance <= int'(MaxDistance); distance++) begin
      history_index_t position;
      position = retire_seq_i - HistoryWidth'(distance);
      if (retire_earlier_i[distance] && valid_q[position] && failed_q[position]) begin
        retire_source_failed_o = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
  write_retire_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i && retire_i |-> check_seq_i != retire_seq_i);
  run_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !$isunknown(check_run_q));
  start_write_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && write_i));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
