// Lane reduction and the two sets of running partition minima. The four lanes are
// reduced in two compare stages, so the loop through a minimum is one key compare
// and a mux. The first evaluation of a search loads its set, the last one marks the
// set final until the result register has taken it.
module wme_ime_minima (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input wme_ime_pkg::tag_t                                      tag_i,
    input wme_ime_pkg::partition_costs_t [wme_ime_pkg::Lanes-1:0] cost_i,
    input wme_ime_pkg::key_tail_t        [wme_ime_pkg::Lanes-1:0] key_tail_i,

    // Final sets and the result register load
    output logic                         [1:0] final_o,
    output wme_ime_pkg::partition_keys_t [1:0] minima_o,
    input  logic                               take_i,
    input  logic                               take_set_i,

    // Best 16x16 predictor once the predictor pass of a search has been evaluated
    output logic         pass_done_o,
    output logic         pass_done_context_o,
    output wme_pkg::mv_t pass_best_o,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_ime_pkg::*;

  typedef struct packed {
    logic valid;
    logic set;
    logic context_index;
    logic first;
    logic last;
    logic last_predictor;
  } minima_tag_t;

  minima_tag_t tag_in;
  logic unused_tag_fields;

  assign unused_tag_fields = ^{tag_i.block, tag_i.bank, tag_i.region};

  assign tag_in = '{
          valid: tag_i.valid,
          set: tag_i.set,
          context_index: tag_i.context_index,
          first: tag_i.first,
          last: tag_i.last,
          last_predictor: tag_i.last_predictor
      };

  // Keys of the lanes
  partition_keys_t [Lanes-1:0] key_i;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int part = 0; part < NumPartitions; part++) begin
        key_i[lane][part] = {cost_i[lane][part], key_tail_i[lane]};
      end
    end
  end

  // Lane pairs
  minima_tag_t pair_tag_q;
  partition_keys_t pair_low_q;
  partition_keys_t pair_high_q;
  logic pair_high_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_tag_q <= '0;
    end else if (flush_i) begin
      pair_tag_q <= '0;
    end else begin
      pair_tag_q <= tag_in;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < NumPartitions; part++) begin
      pair_low_q[part] <= (tag_i.lanes[1] && key_i[1][part] < key_i[0][part]) ?
          key_i[1][part] : key_i[0][part];
      pair_high_q[part] <= (tag_i.lanes[3] && key_i[3][part] < key_i[2][part]) ?
          key_i[3][part] : key_i[2][part];
    end
    pair_high_valid_q <= tag_i.lanes[2];
  end

  // Best lane
  minima_tag_t best_tag_q;
  partition_keys_t best_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_tag_q <= '0;
    end else if (flush_i) begin
      best_tag_q <= '0;
    end else begin
      best_tag_q <= pair_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < NumPartitions; part++) begin
      best_q[part] <= (pair_high_valid_q && pair_high_q[part] < pair_low_q[part]) ?
          pair_high_q[part] : pair_low_q[part];
    end
  end

  // Running minima
  partition_keys_t [1:0] minima_q;
  logic [1:0] final_q;
  logic pass_done_q;
  logic pass_done_set_q;
  logic pass_done_context_q;

  always_ff @(posedge clk_i) begin
    if (best_tag_q.valid) begin
      for (int part = 0; part < NumPartitions; part++) begin
        if (best_tag_q.first || best_q[part] < minima_q[best_tag_q.set][part]) begin
          minima_q[best_tag_q.set][part] <= best_q[part];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
      pass_done_q <= 1'b0;
      pass_done_set_q <= 1'b0;
      pass_done_context_q <= 1'b0;
    end else if (flush_i) begin
      final_q <= '0;
      pass_done_q <= 1'b0;
      pass_done_set_q <= 1'b0;
      pass_done_context_q <= 1'b0;
    end else begin
      for (int set = 0; set < 2; set++) begin
        if (best_tag_q.valid && best_tag_q.last && best_tag_q.set == 1'(set)) begin
          final_q[set] <= 1'b1;
        end else if (take_i && take_set_i == 1'(set)) begin
          final_q[set] <= 1'b0;
        end
      end
      pass_done_q <= best_tag_q.valid && best_tag_q.last_predictor;
      pass_done_set_q <= best_tag_q.set;
      pass_done_context_q <= best_tag_q.context_index;
    end
  end

  assign final_o = final_q;
  assign minima_o = minima_q;
  assign pass_done_o = pass_done_q;
  assign pass_done_context_o = pass_done_context_q;
  assign pass_best_o = key_vector(minima_q[pass_done_set_q][Part16x16][2*MvWidth-1:0]);
  assign busy_o = pair_tag_q.valid || best_tag_q.valid || pass_done_q || (final_q != '0);

`ifndef SYNTHESIS
  first_lane_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && tag_i.valid |-> tag_i.lanes[0]);

  lanes_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && tag_i.valid |-> ((tag_i.lanes + 1'b1) & tag_i.lanes) == '0);

  // Masked lanes are forced to known pixels, so every lane key is known
  // verilog_format: off
  keys_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && tag_i.valid |-> !$isunknown(key_i));
  // verilog_format: on

  set_taken_before_reuse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && best_tag_q.valid && best_tag_q.first |->
      !final_q[best_tag_q.set] || take_i && take_set_i == best_tag_q.set);

  take_only_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && take_i |-> final_q[take_set_i]);

  // Minima before each update, to check that an update never raises them
  logic update_q;
  logic update_set_q;
  partition_keys_t update_before_q;

  // The tag register is reset, so this flag is known while the reset is held
  always_ff @(posedge clk_i) begin
    update_q <= best_tag_q.valid && !best_tag_q.first && !flush_i;
    update_set_q <= best_tag_q.set;
    update_before_q <= minima_q[best_tag_q.set];
  end

  for (genvar part = 0; part < NumPartitions; part++) begin : gen_monotonic
    minimum_never_rises :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_q |-> minima_q[update_set_q][part] <= update_before_q[part]);
  end
`endif

endmodule
