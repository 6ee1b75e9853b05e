// Watzmann-ME top level. Jobs come from the descriptor ring through ctl; sched
// walks each job in stripes and issues one search per block and reference, which
// flows through mvp, ime, fme and bip in order to a record written by wdma. agg
// sums ime's 16x16 SADs into the large partitions and sends area records to wdma.
// The read and write halves of the AXI4 master are driven by rdma and wdma.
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

  import wme_pkg::*;

  // Shared state
  job_entry_t [JobSlots-1:0] job_table;
  logic [JobSlots-1:0] job_aggregate;
  engine_cfg_t engine_cfg;
  block_coord_t [JobSlots-1:0] watermark;
  logic abort;

  // Search parameters of a pass
  logic param_req_valid;
  slot_t param_req_slot;
  job_search_t param_req_search;
  search_param_t param;

  // Job start
  logic job_start_valid;
  slot_t job_start_slot;
  logic job_start_stalled;

  // Read clients
  logic [NumClients-1:0] read_req_valid;
  logic [NumClients-1:0] read_req_ready;
  read_req_t [NumClients-1:0] read_req;
  logic [NumClients-1:0] read_beat_valid;
  read_beat_t read_beat;
  logic read_error_valid;
  slot_t read_error_slot;

  // Stripe predictors
  logic stripe_req_valid;
  logic stripe_req_ready;
  stripe_req_t stripe_req;
  logic stripe_center_valid;
  logic stripe_center_ready;
  stripe_center_t stripe_center;

  // Window commands and slots
  logic window_cmd_valid;
  logic window_cmd_ready;
  window_cmd_t window_cmd;
  seq_t [NumWindows-1:0] filled_seq;
  logic release_valid;
  window_id_t release_window;
  seq_t release_seq;

  // Current blocks
  logic cur_cmd_valid;
  logic cur_cmd_ready;
  cur_cmd_t cur_cmd;
  logic block_valid;
  logic block_ready;
  block_t block;

  // Search path
  logic search_valid;
  logic search_ready;
  search_t search;
  logic ime_cmd_valid;
  logic ime_cmd_ready;
  ime_cmd_t ime_cmd;
  logic ime_read_valid;
  window_read_t ime_read;
  ime_region_t ime_read_data;
  logic fme_read_valid;
  window_read_t fme_read;
  fme_region_t fme_read_data;
  logic ime_result_valid;
  logic ime_result_ready;
  ime_result_t ime_result;
  logic ime_done_valid;
  search_t ime_done;
  logic fme_result_valid;
  logic fme_result_ready;
  fme_result_t fme_result;
  logic record_valid;
  logic record_ready;
  record_t record;

  // Partition aggregation
  logic sad_valid;
  sad_beat_t sad;
  logic agg_ready;
  logic area_valid;
  logic area_ready;
  area_record_t area;

  // Write side
  logic completion_valid;
  logic completion_ready;
  completion_write_t completion;
  logic completion_done_valid;
  logic [1:0] completion_done_resp;
  logic job_done_valid;
  job_done_t job_done;
  logic write_beat;

  // Counters and idle
  logic array_busy;
  logic stripe_active;
  logic sched_idle;
  logic rdma_idle;
  logic wdma_idle;
  logic swm_idle;
  logic cur_idle;
  logic mvp_idle;
  logic ime_idle;
  logic fme_idle;
  logic bip_idle;
  logic agg_idle;
  logic units_idle;

  // AXI halves
  /* verilator lint_off UNUSEDSIGNAL */  // rdma drives only the read channels of its half
  axi_req_t read_mem_req;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_req_t write_mem_req;

  assign units_idle = sched_idle && rdma_idle && wdma_idle && swm_idle && cur_idle && mvp_idle &&
      ime_idle && fme_idle && bip_idle && agg_idle;

  always_comb begin
    mem_req_o = write_mem_req;
    mem_req_o.ar = read_mem_req.ar;
    mem_req_o.ar_valid = read_mem_req.ar_valid;
    mem_req_o.r_ready = read_mem_req.r_ready;
  end

  wme_ctl #(
      .Cfg(Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_ctl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp_o),
      .irq_o(irq_o),
      .job_table_o(job_table),
      .job_aggregate_o(job_aggregate),
      .engine_cfg_o(engine_cfg),
      .job_start_valid_i(job_start_valid),
      .job_start_slot_i(job_start_slot),
      .start_stalled_i(job_start_stalled),
      .desc_req_valid_o(read_req_valid[ClientCtl]),
      .desc_req_ready_i(read_req_ready[ClientCtl]),
      .desc_req_o(read_req[ClientCtl]),
      .desc_beat_valid_i(read_beat_valid[ClientCtl]),
      .desc_beat_i(read_beat),
      .read_error_valid_i(read_error_valid),
      .read_error_slot_i(read_error_slot),
      .job_done_valid_i(job_done_valid),
      .job_done_i(job_done),
      .completion_valid_o(completion_valid),
      .completion_ready_i(completion_ready),
      .completion_o(completion),
      .completion_done_valid_i(completion_done_valid),
      .completion_done_resp_i(completion_done_resp),
      .read_beat_i(read_beat_valid),
      .write_beat_i(write_beat),
      .array_busy_i(array_busy),
      .stripe_active_i(stripe_active),
      .param_req_valid_i(param_req_valid),
      .param_req_slot_i(param_req_slot),
      .param_req_search_i(param_req_search),
      .param_o(param),
      .abort_o(abort),
      .units_idle_i(units_idle)
  );

  wme_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table),
      .watermark_i(watermark),
      .param_req_valid_o(param_req_valid),
      .param_req_slot_o(param_req_slot),
      .param_req_search_o(param_req_search),
      .param_i(param),
      .job_start_valid_o(job_start_valid),
      .job_start_slot_o(job_start_slot),
      .job_start_stalled_o(job_start_stalled),
      .stripe_req_valid_o(stripe_req_valid),
      .stripe_req_ready_i(stripe_req_ready),
      .stripe_req_o(stripe_req),
      .stripe_center_valid_i(stripe_center_valid),
      .stripe_center_ready_o(stripe_center_ready),
      .stripe_center_i(stripe_center),
      .window_cmd_valid_o(window_cmd_valid),
      .window_cmd_ready_i(window_cmd_ready),
      .window_cmd_o(window_cmd),
      .cur_cmd_valid_o(cur_cmd_valid),
      .cur_cmd_ready_i(cur_cmd_ready),
      .cur_cmd_o(cur_cmd),
      .search_valid_o(search_valid),
      .search_ready_i(search_ready),
      .search_o(search),
      .ime_done_valid_i(ime_done_valid),
      .ime_done_i(ime_done),
      .stripe_active_o(stripe_active),
      .abort_i(abort),
      .idle_o(sched_idle)
  );

  wme_rdma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_rdma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(read_req_valid),
      .req_ready_o(read_req_ready),
      .req_i(read_req),
      .beat_valid_o(read_beat_valid),
      .beat_o(read_beat),
      .read_error_valid_o(read_error_valid),
      .read_error_slot_o(read_error_slot),
      .mem_req_o(read_mem_req),
      .mem_rsp_i(mem_rsp_i),
      .abort_i(abort),
      .idle_o(rdma_idle)
  );

  wme_swm #(
      .Cfg(Cfg)
  ) u_swm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .window_cmd_valid_i(window_cmd_valid),
      .window_cmd_ready_o(window_cmd_ready),
      .window_cmd_i(window_cmd),
      .fill_req_valid_o(read_req_valid[ClientSwm]),
      .fill_req_ready_i(read_req_ready[ClientSwm]),
      .fill_req_o(read_req[ClientSwm]),
      .fill_beat_valid_i(read_beat_valid[ClientSwm]),
      .fill_beat_i(read_beat),
      .filled_seq_o(filled_seq),
      .release_valid_i(release_valid),
      .release_window_i(release_window),
      .release_seq_i(release_seq),
      .ime_read_valid_i(ime_read_valid),
      .ime_read_i(ime_read),
      .ime_read_data_o(ime_read_data),
      .fme_read_valid_i(fme_read_valid),
      .fme_read_i(fme_read),
      .fme_read_data_o(fme_read_data),
      .abort_i(abort),
      .idle_o(swm_idle)
  );

  wme_cur #(
      .Cfg(Cfg)
  ) u_cur (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table),
      .cur_cmd_valid_i(cur_cmd_valid),
      .cur_cmd_ready_o(cur_cmd_ready),
      .cur_cmd_i(cur_cmd),
      .read_req_valid_o(read_req_valid[ClientCur]),
      .read_req_ready_i(read_req_ready[ClientCur]),
      .read_req_o(read_req[ClientCur]),
      .read_beat_valid_i(read_beat_valid[ClientCur]),
      .read_beat_i(read_beat),
      .block_valid_o(block_valid),
      .block_ready_i(block_ready),
      .block_o(block),
      .abort_i(abort),
      .idle_o(cur_idle)
  );

  wme_mvp #(
      .Cfg(Cfg)
  ) u_mvp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table),
      .stripe_req_valid_i(stripe_req_valid),
      .stripe_req_ready_o(stripe_req_ready),
      .stripe_req_i(stripe_req),
      .stripe_center_valid_o(stripe_center_valid),
      .stripe_center_ready_i(stripe_center_ready),
      .stripe_center_o(stripe_center),
      .search_valid_i(search_valid),
      .search_ready_o(search_ready),
      .search_i(search),
      .ime_cmd_valid_o(ime_cmd_valid),
      .ime_cmd_ready_i(ime_cmd_ready),
      .ime_cmd_o(ime_cmd),
      .read_req_valid_o(read_req_valid[ClientMvp]),
      .read_req_ready_i(read_req_ready[ClientMvp]),
      .read_req_o(read_req[ClientMvp]),
      .read_beat_valid_i(read_beat_valid[ClientMvp]),
      .read_beat_i(read_beat),
      .abort_i(abort),
      .idle_o(mvp_idle)
  );

  wme_ime #(
      .Cfg(Cfg)
  ) u_ime (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table),
      .engine_cfg_i(engine_cfg),
      .cmd_valid_i(ime_cmd_valid),
      .cmd_ready_o(ime_cmd_ready),
      .cmd_i(ime_cmd),
      .block_valid_i(block_valid),
      .block_ready_o(block_ready),
      .block_i(block),
      .filled_seq_i(filled_seq),
      .window_read_valid_o(ime_read_valid),
      .window_read_o(ime_read),
      .window_read_data_i(ime_read_data),
      .result_valid_o(ime_result_valid),
      .result_ready_i(ime_result_ready),
      .result_o(ime_result),
      .done_valid_o(ime_done_valid),
      .done_o(ime_done),
      .sad_valid_o(sad_valid),
      .sad_o(sad),
      .agg_ready_i(agg_ready),
      .array_busy_o(array_busy),
      .abort_i(abort),
      .idle_o(ime_idle)
  );

  wme_fme #(
      .Cfg(Cfg)
  ) u_fme (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table),
      .engine_cfg_i(engine_cfg),
      .ime_result_valid_i(ime_result_valid),
      .ime_result_ready_o(ime_result_ready),
      .ime_result_i(ime_result),
      .window_read_valid_o(fme_read_valid),
      .window_read_o(fme_read),
      .window_read_data_i(fme_read_data),
      .release_valid_o(release_valid),
      .release_window_o(release_window),
      .release_seq_o(release_seq),
      .result_valid_o(fme_result_valid),
      .result_ready_i(fme_result_ready),
      .result_o(fme_result),
      .abort_i(abort),
      .idle_o(fme_idle)
  );

  wme_bip #(
      .Cfg(Cfg)
  ) u_bip (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table),
      .engine_cfg_i(engine_cfg),
      .fme_result_valid_i(fme_result_valid),
      .fme_result_ready_o(fme_result_ready),
      .fme_result_i(fme_result),
      .record_valid_o(record_valid),
      .record_ready_i(record_ready),
      .record_o(record),
      .abort_i(abort),
      .idle_o(bip_idle)
  );

  wme_agg #(
      .Cfg(Cfg)
  ) u_agg (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table),
      .job_aggregate_i(job_aggregate),
      .engine_cfg_i(engine_cfg),
      .sad_valid_i(sad_valid),
      .sad_i(sad),
      .ready_o(agg_ready),
      .area_valid_o(area_valid),
      .area_ready_i(area_ready),
      .area_o(area),
      .abort_i(abort),
      .idle_o(agg_idle)
  );

  wme_wdma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_wdma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table),
      .record_valid_i(record_valid),
      .record_ready_o(record_ready),
      .record_i(record),
      .area_valid_i(area_valid),
      .area_ready_o(area_ready),
      .area_i(area),
      .completion_valid_i(completion_valid),
      .completion_ready_o(completion_ready),
      .completion_i(completion),
      .completion_done_valid_o(completion_done_valid),
      .completion_done_resp_o(completion_done_resp),
      .job_start_valid_i(job_start_valid),
      .job_start_slot_i(job_start_slot),
      .job_start_aggregate_i(job_aggregate[job_start_slot]),
      .job_done_valid_o(job_done_valid),
      .job_done_o(job_done),
      .watermark_o(watermark),
      .write_beat_o(write_beat),
      .mem_req_o(write_mem_req),
      .mem_rsp_i(mem_rsp_i),
      .abort_i(abort),
      .idle_o(wdma_idle)
  );

`ifndef SYNTHESIS
  abort_ends_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(abort) |-> $past(units_idle));
`endif

endmodule
