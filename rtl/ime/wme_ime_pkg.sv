// Types shared by the integer motion estimation submodules
package wme_ime_pkg;

  import wme_pkg::*;

  localparam int unsigned Lanes = 4;
  localparam int unsigned BlockBuffers = 3;
  localparam int unsigned OutstandingSearches = 3;
  localparam int unsigned SubBlocks = 16;
  localparam int unsigned SubBlockWidth = Sad16Width - 4;
  localparam int unsigned Sad8Width = Sad16Width - 2;
  localparam int unsigned SadWidth = Sad16Width;
  localparam int unsigned GroupWidth = 6;
  localparam int unsigned RowCountWidth = 6;

  // Cycles from the window read to the tag stage that meets each result
  localparam int unsigned DataStage = SwmImeLatency;
  localparam int unsigned SadStage = DataStage + 5;
  localparam int unsigned KeyStage = SadStage + 1;
  localparam int unsigned TagStages = KeyStage + 1;
  // Cycles from the window read to the lambda table lookup of its candidates
  localparam int unsigned TableStage = 3;

  typedef logic [$clog2(BlockBuffers)-1:0] block_index_t;
  typedef logic [SadWidth-1:0] sad_t;
  typedef logic [Lanes-1:0] lane_mask_t;
  typedef sad_t [NumPartitions-1:0] partition_sads_t;
  typedef cand_key_t [NumPartitions-1:0] partition_keys_t;
  typedef cost_t [NumPartitions-1:0] partition_costs_t;
  typedef logic [KeyWidth-CostWidth-1:0] key_tail_t;

  // Search with the values derived for issue
  typedef struct packed {
    ime_cmd_t cmd;
    logic [7:0] col_base;
    logic [6:0] row_base;
    mv_comp_t refine_x;
    mv_comp_t refine_y;
    mv_comp_t low_x;
    mv_comp_t high_x;
    mv_comp_t low_y;
    mv_comp_t high_y;
    mv_comp_t origin_x;
    mv_comp_t origin_y;
    logic [GroupWidth-1:0] groups;
    logic [RowCountWidth-1:0] rows;
    lane_mask_t last_lanes;
  } prep_t;

  // Evaluation tag that travels with every window read
  typedef struct packed {
    logic valid;
    logic set;
    logic context_index;
    block_index_t block;
    logic bank;
    lane_mask_t lanes;
    logic first;
    logic last;
    logic last_predictor;
    logic region;
  } tag_t;

  // Beat fields of a region read, carried beside its tag to the SAD stream. The lanes
  // and the pass end travel in the tag.
  typedef struct packed {
    slot_t slot;
    search_id_t search;
    member_t member;
    line_addr_t record_addr;
    block_coord_t bx;
    block_coord_t by;
    logic job_last;
    logic pass_last;
    mv_t cost_pred;
    mv_t region;
    logic [6:0] refine_x;
    logic [4:0] refine_y;
    mv_t vector;
    logic first;
  } beat_header_t;

  // Integer vector of lane 0 and the cost predictor of its search
  typedef struct packed {
    mv_comp_t x;
    mv_comp_t y;
    mv_t cost_pred;
  } candidate_t;

  // Search kept from start to result
  typedef struct packed {
    search_t search;
    mv_t cost_pred;
    block_index_t block;
    logic bank;
  } info_t;

  // Vector held in the low bits of a key
  function automatic mv_t key_vector(logic [2*MvWidth-1:0] key_tail);
    mv_t mv;
    mv.x = {~key_tail[MvWidth-1], key_tail[MvWidth-2:0]};
    mv.y = {~key_tail[2*MvWidth-1], key_tail[2*MvWidth-2:MvWidth]};
    return mv;
  endfunction

endpackage
