// Handshake timestamps of the search path, one line per event, for bottleneck hunting
module wme_perf_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic stripe_req_valid,
    input logic stripe_req_ready,
    input logic stripe_center_valid,
    input logic stripe_center_ready,
    input logic window_cmd_valid,
    input logic window_cmd_ready,
    input logic cur_cmd_valid,
    input logic cur_cmd_ready,
    input logic block_valid,
    input logic block_ready,
    input logic search_valid,
    input logic search_ready,
    input wme_pkg::search_t search,
    input logic ime_cmd_valid,
    input logic ime_cmd_ready,
    input logic ime_result_valid,
    input logic ime_result_ready,
    input logic ime_done_valid,
    input logic fme_result_valid,
    input logic fme_result_ready,
    input logic record_valid,
    input logic record_ready,
    input logic release_valid,
    input logic array_busy,
    input logic stripe_active
);

  int fd;
  longint unsigned cycle;
  string path;

  initial begin
    fd = 0;
    if ($value$plusargs("probe=%s", path)) fd = $fopen(path, "w");
  end

  // Events are written as: cycle name [detail]
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (fd != 0 && rst_ni) begin
      if (stripe_req_valid && stripe_req_ready) $fdisplay(fd, "%0d stripe_req", cycle);
      if (stripe_center_valid && stripe_center_ready) $fdisplay(fd, "%0d stripe_center", cycle);
      if (window_cmd_valid && window_cmd_ready) $fdisplay(fd, "%0d window_cmd", cycle);
      if (cur_cmd_valid && cur_cmd_ready) $fdisplay(fd, "%0d cur_cmd", cycle);
      if (block_valid && block_ready) $fdisplay(fd, "%0d block", cycle);
      if (search_valid && search_ready)
        $fdisplay(
            fd,
            "%0d search s%0d bx%0d by%0d w%0d seq%0d-%0d first%0d last%0d",
            cycle,
            search.search,
            search.bx,
            search.by,
            search.window,
            search.seq_left,
            search.seq_right,
            search.first,
            search.last
        );
      if (ime_cmd_valid && ime_cmd_ready) $fdisplay(fd, "%0d ime_cmd", cycle);
      if (ime_done_valid) $fdisplay(fd, "%0d ime_done", cycle);
      if (ime_result_valid && ime_result_ready) $fdisplay(fd, "%0d ime_result", cycle);
      if (fme_result_valid && fme_result_ready) $fdisplay(fd, "%0d fme_result", cycle);
      if (record_valid && record_ready) $fdisplay(fd, "%0d record", cycle);
      if (release_valid) $fdisplay(fd, "%0d release", cycle);
      if (search_valid && !search_ready) $fdisplay(fd, "%0d search_stall", cycle);
      if (ime_cmd_valid && !ime_cmd_ready) $fdisplay(fd, "%0d ime_cmd_stall", cycle);
      if (ime_result_valid && !ime_result_ready) $fdisplay(fd, "%0d ime_result_stall", cycle);
      if (fme_result_valid && !fme_result_ready) $fdisplay(fd, "%0d fme_result_stall", cycle);
      if (array_busy) $fdisplay(fd, "%0d busy", cycle);
      if (stripe_active) $fdisplay(fd, "%0d stripe", cycle);
    end
  end

  initial cycle = 0;

endmodule

bind wme_top wme_perf_probe u_perf_probe (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .stripe_req_valid(stripe_req_valid),
    .stripe_req_ready(stripe_req_ready),
    .stripe_center_valid(stripe_center_valid),
    .stripe_center_ready(stripe_center_ready),
    .window_cmd_valid(window_cmd_valid),
    .window_cmd_ready(window_cmd_ready),
    .cur_cmd_valid(cur_cmd_valid),
    .cur_cmd_ready(cur_cmd_ready),
    .block_valid(block_valid),
    .block_ready(block_ready),
    .search_valid(search_valid),
    .search_ready(search_ready),
    .search(search),
    .ime_cmd_valid(ime_cmd_valid),
    .ime_cmd_ready(ime_cmd_ready),
    .ime_result_valid(ime_result_valid),
    .ime_result_ready(ime_result_ready),
    .ime_done_valid(ime_done_valid),
    .fme_result_valid(fme_result_valid),
    .fme_result_ready(fme_result_ready),
    .record_valid(record_valid),
    .record_ready(record_ready),
    .release_valid(release_valid),
    .array_busy(array_busy),
    .stripe_active(stripe_active)
);
