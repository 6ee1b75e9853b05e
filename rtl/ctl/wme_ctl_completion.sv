// Completion writer of wme_ctl. Once the oldest job is done and the completion ring
// has room, the entry is built in one stage and handed to wdma; the next entry waits
// for this one's response, because its address depends on CMPL_PROD moving. An
// abort drops an entry that wdma has not taken yet, and wdma drops one whose write
// address it had not handed over when the abort began. Such an entry gets no done
// pulse, so during an abort we treat the units going idle without one as the drop.
module wme_ctl_completion (
    input logic clk_i,
    input logic rst_ni,

    input logic abort_i,
    input logic halted_i,

    // Oldest job
    input logic                                                    oldest_ready_i,
    input wme_ctl_pkg::ring_pos_t                                  ring_index_i,
    input logic                   [                     7:0]       reason_i,
    input logic                   [                    31:0]       cookie_i,
    input logic                                                    read_error_i,
    input logic                                                    write_error_i,
    input logic                                                    source_failed_i,
    input logic                   [wme_pkg::NumSearches-1:0]       present_i,
    input logic                   [                     1:0]       bi_present_i,
    input logic                   [wme_pkg::NumSearches-1:0][31:0] cost_sum_i,
    input logic                   [                     1:0][31:0] bi_sum_i,

    // Completion ring
    input wme_ctl_pkg::cmpl_entry_t cmpl_base_i,
    input wme_ctl_pkg::ring_size_t  cmpl_size_i,
    input wme_ctl_pkg::ring_pos_t   cmpl_prod_i,
    input wme_ctl_pkg::ring_pos_t   cmpl_cons_i,

    // Entry write through wdma
    output logic                       completion_valid_o,
    input  logic                       completion_ready_i,
    output wme_pkg::completion_write_t completion_o,
    input  logic                       completion_done_valid_i,
    input  logic                       completion_done_error_i,
    input  logic                       units_idle_i,

    // Outcome
    output logic           retire_o,
    output logic           fault_o,
    output wme_pkg::addr_t fault_addr_o,
    output logic           failed_o,
    output logic           faulted_o,
    output logic           full_o,
    output logic           busy_o
);

  import wme_pkg::*;
  import wme_ctl_pkg::*;

  localparam int unsigned StatusWidth = StatusSourceFailed + 1;
  localparam int unsigned CompletionWords = CompletionBits / 32;

  typedef enum logic [1:0] {
    CmplIdle,
    CmplBuild,
    CmplIssue,
    CmplWait
  } cmpl_state_e;

  cmpl_state_e state_q;
  completion_write_t entry_q;
  logic failed_q;
  logic faulted_q;
  ring_size_t next_prod;
  logic ring_full;
  logic start;
  logic [StatusWidth-1:0] status;
  logic [CompletionWords-1:0][31:0] words;

  assign next_prod = (RingSizeWidth'(cmpl_prod_i) + 1'b1 == cmpl_size_i) ? '0 :
      RingSizeWidth'(cmpl_prod_i) + 1'b1;
  assign ring_full = next_prod == RingSizeWidth'(cmpl_cons_i);
  assign start = state_q == CmplIdle && oldest_ready_i && !halted_i && !abort_i && !ring_full;

  // Entry words
  always_comb begin
    logic invalid;
    invalid = reason_i != ReasonNone;
    status = '0;
    status[StatusValid] = 1'b1;
    status[StatusInvalid] = invalid;
    status[StatusReadError] = read_error_i;
    status[StatusWriteError] = write_error_i;
    status[StatusSourceFailed] = source_failed_i && !invalid;

    words = '0;
    words[0] = {reason_i, 3'd0, status, 4'd0, ring_index_i};
    words[1] = cookie_i;
    for (int search = 0; search < NumSearches; search++) begin
      words[2+search] = (present_i[search] && !invalid) ? cost_sum_i[search] : 32'd0;
    end
    for (int picture = 0; picture < 2; picture++) begin
      words[6+picture] = (bi_present_i[picture] && !invalid) ? bi_sum_i[picture] : 32'd0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= CmplIdle;
      failed_q <= 1'b0;
      faulted_q <= 1'b0;
    end else begin
      unique case (state_q)
        CmplIdle:  if (start) state_q <= CmplBuild;
        CmplBuild: state_q <= abort_i ? CmplIdle : CmplIssue;
        CmplIssue: begin
          if (abort_i) state_q <= CmplIdle;
          else if (completion_ready_i) state_q <= CmplWait;
        end
        CmplWait: begin
          if (completion_done_valid_i || (abort_i && units_idle_i)) state_q <= CmplIdle;
        end
        default:   state_q <= CmplIdle;
      endcase
      // Consumers take source failed from the job's own faults only, not from its
      // source failed bit, so it is not passed down a producer chain
      if (state_q == CmplBuild) begin
        failed_q  <= |status[StatusSourceFailed:StatusInvalid];
        faulted_q <= |status[StatusWriteError:StatusInvalid];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CmplBuild) begin
      entry_q.addr <= AddrWidth'(cmpl_base_i + CmplEntryWidth'(cmpl_prod_i)) << 5;
      entry_q.data <= words;
    end
  end

  assign completion_valid_o = state_q == CmplIssue && !abort_i;
  assign completion_o = entry_q;
  assign retire_o = state_q == CmplWait && completion_done_valid_i && !completion_done_error_i;
  assign fault_o = state_q == CmplWait && completion_done_valid_i && completion_done_error_i;
  assign fault_addr_o = entry_q.addr;
  assign failed_o = failed_q;
  assign faulted_o = faulted_q;
  assign full_o = state_q == CmplIdle && oldest_ready_i && !halted_i && ring_full;
  assign busy_o = state_q != CmplIdle;

`ifndef SYNTHESIS
  entry_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      completion_valid_o && !completion_ready_i && !abort_i |=>
      abort_i || (completion_valid_o && $stable(
      completion_o
  )));
  done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      completion_done_valid_i |-> state_q == CmplWait);
  entry_of_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> oldest_ready_i);
  // Outside an abort the write side holds work until the entry's response
  unanswered_only_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == CmplWait && units_idle_i && !completion_done_valid_i |-> abort_i);
  entry_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) completion_valid_o |-> !$isunknown(
      completion_o
  ));
`endif

endmodule
