// Job start. The pick takes three registered steps: entry state and producer status, then the
// age order of the table entries, then the lowest ready layer of the oldest group. Every step
// works on the previous step's registers only, so a pick always matches one earlier table state,
// and the picked entry is checked against the live table before it starts.
module wme_sched_start (
    input logic clk_i,
    input logic rst_ni,

    input wme_pkg::job_entry_t [wme_pkg::JobSlots-1:0] job_table_i,
    input logic allow_i,
    input logic abort_i,

    output logic           start_valid_o,
    output wme_pkg::slot_t start_slot_o,
    output logic           stalled_o
);

  import wme_pkg::*;
  import wme_sched_pkg::*;

  typedef logic [JobSlots-1:0] slot_mask_t;
  typedef logic [7:0] group_t;
  typedef logic [1:0] layer_t;

  // Entry state
  slot_mask_t valid_q;
  slot_mask_t eligible_q;
  slot_mask_t blocked_q;
  slot_mask_t has_pred_q;
  ring_index_t [JobSlots-1:0] ring_q;
  group_t [JobSlots-1:0] group_q;
  layer_t [JobSlots-1:0] layer_q;

  // Age order
  slot_mask_t [JobSlots-1:0] older_q;
  slot_mask_t order_valid_q;
  slot_mask_t order_eligible_q;
  slot_mask_t order_blocked_q;
  group_t [JobSlots-1:0] order_group_q;
  layer_t [JobSlots-1:0] order_layer_q;

  // Pick
  logic pick_valid_q;
  slot_t pick_slot_q;
  logic stalled_q;

  slot_mask_t started_local_q;
  logic start_valid_q;
  slot_t start_slot_q;

  slot_mask_t live_started;
  slot_mask_t eligible;
  slot_mask_t blocked;
  slot_mask_t has_pred;
  logic fire;

  // Entry state and producer status
  always_comb begin
    for (int i = 0; i < JobSlots; i++) begin
      live_started[i] = job_table_i[i].started || job_table_i[i].done || started_local_q[i];
      eligible[i] = job_table_i[i].valid && job_table_i[i].runnable && !live_started[i];
    end
    for (int i = 0; i < JobSlots; i++) begin
      has_pred[i] = 1'b0;
      blocked[i]  = 1'b0;
      for (int j = 0; j < JobSlots; j++) begin
        if (job_table_i[j].valid &&
            ring_index_t'(job_table_i[j].ring_index + 1'b1) == job_table_i[i].ring_index) begin
          has_pred[i] = 1'b1;
        end
      end
      // Producers of every present search of the job, table searches included
      for (int k = 0; k < NumJobSearches; k++) begin
        for (int source = 0; source < NumSources; source++) begin
          logic needed;
          ring_index_t index;
          if (source == 0) begin
            needed = job_table_i[i].spatial_needed[k];
            index  = job_table_i[i].spatial_source_index[k];
          end else begin
            needed = job_table_i[i].temporal_needed[k];
            index  = job_table_i[i].temporal_source_index[k];
          end
          if (needed) begin
            for (int j = 0; j < JobSlots; j++) begin
              if (job_table_i[j].valid && job_table_i[j].ring_index == index && !live_started[j]) begin
                blocked[i] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      eligible_q <= '0;
      blocked_q <= '0;
      has_pred_q <= '0;
    end else begin
      for (int i = 0; i < JobSlots; i++) begin
        valid_q[i] <= job_table_i[i].valid;
      end
      eligible_q <= eligible;
      blocked_q  <= blocked;
      has_pred_q <= has_pred;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < JobSlots; i++) begin
      ring_q[i]  <= job_table_i[i].ring_index;
      group_q[i] <= job_table_i[i].job.group;
      layer_q[i] <= job_table_i[i].job.layer;
    end
  end

  // Age order. The oldest entry has no predecessor in the table. When the entries wrap around
  // the end of the ring, entry 0 has none either, and the other one is the oldest.
  ring_index_t head_ring;
  slot_mask_t wrapped;
  slot_mask_t [JobSlots-1:0] older;

  always_comb begin
    head_ring = '0;
    for (int i = 0; i < JobSlots; i++) begin
      if (valid_q[i] && !has_pred_q[i] && ring_q[i] != '0) head_ring = ring_q[i];
    end
    for (int i = 0; i < JobSlots; i++) begin
      wrapped[i] = ring_q[i] < head_ring;
    end
    for (int i = 0; i < JobSlots; i++) begin
      for (int j = 0; j < JobSlots; j++) begin
        older[i][j] = valid_q[i] && valid_q[j] && (i != j) &&
            ({wrapped[i], ring_q[i]} < {wrapped[j], ring_q[j]});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
      order_valid_q <= '0;
      order_eligible_q <= '0;
      order_blocked_q <= '0;
    end else begin
      older_q <= older;
      order_valid_q <= valid_q;
      order_eligible_q <= eligible_q;
      order_blocked_q <= blocked_q;
    end
  end

  always_ff @(posedge clk_i) begin
    order_group_q <= group_q;
    order_layer_q <= layer_q;
  end

  // Lowest ready layer of the oldest group
  slot_mask_t oldest;
  slot_mask_t in_run;
  slot_mask_t ready;
  slot_mask_t pick;
  group_t oldest_group;

  always_comb begin
    oldest = '0;
    oldest_group = '0;
    for (int i = 0; i < JobSlots; i++) begin
      oldest[i] = order_eligible_q[i];
      for (int j = 0; j < JobSlots; j++) begin
        if (order_eligible_q[j] && older_q[j][i]) oldest[i] = 1'b0;
      end
      if (oldest[i]) oldest_group = order_group_q[i];
    end

    for (int j = 0; j < JobSlots; j++) begin
      in_run[j] = 1'b0;
      for (int o = 0; o < JobSlots; o++) begin
        if (oldest[o] && (o == j || older_q[o][j]) && order_group_q[j] == oldest_group) begin
          in_run[j] = 1'b1;
          for (int k = 0; k < JobSlots; k++) begin
            if (order_valid_q[k] && older_q[o][k] && older_q[k][j] &&
                order_group_q[k] != oldest_group) begin
              in_run[j] = 1'b0;
            end
          end
        end
      end
      ready[j] = order_eligible_q[j] && !order_blocked_q[j] && in_run[j];
    end

    for (int i = 0; i < JobSlots; i++) begin
      pick[i] = ready[i];
      for (int j = 0; j < JobSlots; j++) begin
        if (ready[j] && j != i &&
            !(order_layer_q[i] < order_layer_q[j] ||
              (order_layer_q[i] == order_layer_q[j] && older_q[i][j]))) begin
          pick[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_slot_q  <= '0;
    end else if (abort_i) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= |pick;
      for (int i = 0; i < JobSlots; i++) begin
        if (pick[i]) pick_slot_q <= slot_t'(i);
      end
    end
  end

  // No entry can start. Unlike the pick this flag ignores abort, because it describes
  // the table three stages back and ctl waits for the table to hold still that long.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b1;
    end else begin
      stalled_q <= pick == '0;
    end
  end

  assign stalled_o = stalled_q;

  // Start, re-checked against the live table
  assign fire = allow_i && !abort_i && pick_valid_q && eligible[pick_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
      start_slot_q <= '0;
      started_local_q <= '0;
    end else if (abort_i) begin
      start_valid_q   <= 1'b0;
      started_local_q <= '0;
    end else begin
      start_valid_q <= fire;
      if (fire) start_slot_q <= pick_slot_q;
      for (int i = 0; i < JobSlots; i++) begin
        if (fire && pick_slot_q == slot_t'(i)) begin
          started_local_q[i] <= 1'b1;
        end else if (!job_table_i[i].valid || job_table_i[i].started || job_table_i[i].done) begin
          started_local_q[i] <= 1'b0;
        end
      end
    end
  end

  assign start_valid_o = start_valid_q;
  assign start_slot_o  = start_slot_q;

`ifndef SYNTHESIS
  pick_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick));

  oldest_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest));

  start_only_when_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> allow_i);

  stalled_without_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_q |-> !stalled_q);

  start_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_q |=> !start_valid_q);
`endif

endmodule
