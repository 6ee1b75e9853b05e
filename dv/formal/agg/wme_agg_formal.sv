// Formal harness of wme_agg on pictures of up to five by five blocks.
// The harness walks jobs in the stream order of the walk and plays ime: a search
// starts only while ready_o is high, at most three wait for their pass, and each pass
// is a run of beats of free length. Record addresses carry their slot and search.
module wme_agg_formal (
    input logic clk_i,
    input logic rst_ni,

    // Job table: width, height, record field offset and aggregate bit of each slot,
    // fixed for the run
    input logic [wme_pkg::JobSlots-1:0][6:0] width,
    input logic [wme_pkg::JobSlots-1:0][6:0] height,
    input logic [wme_pkg::JobSlots-1:0][9:0] base,
    input logic [wme_pkg::JobSlots-1:0]      aggregate,

    // Next job of the walk, and ime's search starts
    input logic           job_push_i,
    input wme_pkg::slot_t job_slot_i,
    input logic [3:0]     job_searches_i,
    input logic           job_split_i,
    input logic           search_start_i,

    // Beats of the current pass; the data fields are free
    input logic               beat_valid_i,
    input logic               beat_last_i,
    input wme_pkg::sad_beat_t beat_data_i,

    input logic area_ready_i,
    input logic abort_i
);

  import wme_pkg::*;

  localparam int unsigned MaxBlocks = 5;
  localparam int unsigned Started = 3;

  function automatic wme_cfg_t make_cfg();
    wme_cfg_t cfg;
    cfg = WmeDefaultCfg;
    cfg.MaxWidth = MaxBlocks * BlockSize;
    cfg.MaxHeight = MaxBlocks * BlockSize;
    return cfg;
  endfunction

  localparam wme_cfg_t Cfg = make_cfg();
  // Order queue of every record and data queue of the wide ones, as in wme_agg
  localparam int unsigned QueueDepth = Cfg.AreaQueueDepth + wme_agg_pkg::StartedSearches + 1;
  localparam int unsigned QueueBits = $clog2(QueueDepth + 1);
  localparam int unsigned PointerBits = QueueBits + 1;
  localparam int unsigned DataDepth = Cfg.AreaQueueDepth;
  localparam int unsigned DataBits = $clog2(DataDepth + 1);

  typedef logic [QueueBits-1:0] queue_count_t;
  typedef logic [DataBits-1:0] data_count_t;

  // Tag registers from the first beat stage to the record close, and the cycles a
  // record needs from there to wdma
  localparam int unsigned Stages = 23;
  localparam int unsigned Drain = Stages + QueueDepth + 2;

  typedef logic [2:0] count_t;

  // Closed and emitted records per slot, search, area row and area column
  typedef logic [NumSearches-1:0][1:0][1:0] area_set_t;

  // A record of the walk
  typedef struct packed {
    slot_t slot;
    logic [1:0] search;
    logic row;
    logic column;
    logic last;
  } record_id_t;

  // A beat of an aggregating job as the tag pipeline should carry it
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    slot_t slot;
    logic [1:0] search;
    logic job_last;
    logic row;
    logic column;
    logic record_close;
    count_t bx;
    count_t by;
  } shadow_tag_t;

  function automatic count_t blocks_of(logic [6:0] pels);
    return count_t'((pels - 7'd1) >> 4) + count_t'(1);
  endfunction

  function automatic logic [1:0] first_search(logic [3:0] searches);
    for (int search = 0; search < NumSearches; search++) begin
      if (searches[search]) return 2'(search);
    end
    return 2'd0;
  endfunction

  function automatic logic [1:0] last_search(logic [3:0] searches);
    for (int search = NumSearches - 1; search >= 0; search--) begin
      if (searches[search]) return 2'(search);
    end
    return 2'd0;
  endfunction

  // Searches after SEARCH in the pass
  function automatic logic [3:0] later_searches(logic [3:0] searches, logic [1:0] search);
    return searches & ~((4'd2 << search) - 4'd1);
  endfunction

  function automatic area_set_t id_set(record_id_t id);
    area_set_t set;
    set = '0;
    set[id.search][id.row][id.column] = 1'b1;
    return set;
  endfunction

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic checking;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign checking = !init_q && rst_ni;

  // Job table
  logic [JobSlots-1:0][28:0] table_q;

  always_ff @(posedge clk_i) table_q <= {width, height, base, aggregate};

  count_t [JobSlots-1:0] blocks_x;
  count_t [JobSlots-1:0] blocks_y;
  logic [JobSlots-1:0][1:0] areas_x;
  logic [JobSlots-1:0][1:0] areas_y;
  logic [JobSlots-1:0][4:0] blocks;
  job_entry_t [JobSlots-1:0] job_table;

  function automatic line_addr_t field_base(slot_t slot, logic [1:0] search, logic [9:0] offset);
    return line_addr_t'({slot, search, 12'd0}) + line_addr_t'(offset);
  endfunction

  always_comb begin
    job_table = '0;
    for (int slot = 0; slot < JobSlots; slot++) begin
      blocks_x[slot] = blocks_of(width[slot]);
      blocks_y[slot] = blocks_of(height[slot]);
      areas_x[slot] = (blocks_x[slot] > 3'd4) ? 2'd2 : 2'd1;
      areas_y[slot] = (blocks_y[slot] > 3'd4) ? 2'd2 : 2'd1;
      blocks[slot] = 5'(blocks_x[slot]) * 5'(blocks_y[slot]);
      job_table[slot].valid = 1'b1;
      job_table[slot].job.width = 13'(width[slot]);
      job_table[slot].job.height = 12'(height[slot]);
      job_table[slot].job.level_cplus = 1'b1;
      for (int search = 0; search < NumSearches; search++) begin
        job_table[slot].job.record_addr[search] = field_base(slot_t'(slot), 2'(search),
                                                             base[slot]);
      end
    end
  end

  // Area record of the walk: slot, search and offset in the address, last flag
  function automatic area_record_t expected(record_id_t id);
    area_record_t record;
    logic [11:0] offset;
    offset = 12'(base[id.slot]) + 12'(blocks[id.slot]) +
        (id.row ? 12'(areas_x[id.slot]) : 12'd0) + 12'(id.column);
    record = '0;
    record.slot = id.slot;
    record.addr = addr_t'({id.slot, id.search, offset, 6'd0});
    record.last = id.last;
    return record;
  endfunction

  function automatic logic same_record(area_record_t record, record_id_t id);
    area_record_t want;
    want = expected(id);
    return record.slot == want.slot && record.addr == want.addr && record.last == want.last;
  endfunction

  function automatic area_record_t order_record(wme_agg_pkg::order_entry_t entry);
    area_record_t record;
    record = '0;
    record.slot = entry.slot;
    record.addr = addr_t'({entry.line, 6'd0});
    record.last = entry.last;
    return record;
  endfunction

  // DUT
  logic ready;
  logic sad_valid;
  sad_beat_t sad;
  logic area_valid;
  area_record_t area;
  logic idle;

  wme_agg #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_table_i(job_table),
      .job_aggregate_i(aggregate),
      .engine_cfg_i('0),
      .sad_valid_i(sad_valid),
      .sad_i(sad),
      .ready_o(ready),
      .area_valid_o(area_valid),
      .area_ready_i(area_ready_i),
      .area_o(area),
      .abort_i(abort_i),
      .idle_o(idle)
  );

  // Walk of the current job: stripe, picture of a split stripe, column, row and search
  logic active_q;
  slot_t slot_q;
  logic [3:0] searches_q;
  logic split_q;
  count_t row0_q;
  logic picture_q;
  count_t bx_q;
  logic bottom_q;
  logic [1:0] search_q;
  logic in_pass_q;

  // The next job, waiting for the current one to end
  logic next_valid_q;
  slot_t next_slot_q;
  logic [3:0] next_searches_q;
  logic next_split_q;

  // Searches started in ime whose pass has not begun
  logic [1:0] started_q;

  count_t bw;
  count_t bh;
  logic [3:0] pass_searches;
  logic [3:0] second_searches;
  logic two_rows;
  logic more_searches;
  logic more_columns;
  logic more_pictures;
  logic more_stripes;
  logic final_pass;
  logic beat;
  logic pass_end;
  logic load_next;

  assign bw = blocks_x[slot_q];
  assign bh = blocks_y[slot_q];
  assign second_searches = searches_q & 4'b1100;
  assign pass_searches = !split_q ? searches_q : (picture_q ? second_searches :
      searches_q & 4'b0011);
  assign two_rows = row0_q + 3'd1 < bh;
  assign more_searches = later_searches(pass_searches, search_q) != '0;
  assign more_columns = bx_q + 3'd1 < bw;
  assign more_pictures = split_q && !picture_q;
  assign more_stripes = row0_q + 3'd2 < bh;
  assign final_pass = !more_searches && (bottom_q || !two_rows) && !more_columns &&
      !more_pictures && !more_stripes;
  assign beat = active_q && beat_valid_i;
  assign pass_end = beat && beat_last_i;
  assign load_next = next_valid_q && (!active_q || (pass_end && final_pass));

  always_comb begin
    sad = beat_data_i;
    sad.slot = slot_q;
    sad.search = search_q;
    sad.member = member_t'(search_q);
    sad.record_addr = field_base(slot_q, search_q, base[slot_q]);
    sad.bx = block_coord_t'(bx_q);
    sad.by = block_coord_t'(row0_q) + block_coord_t'(bottom_q);
    sad.job_last = final_pass;
    sad.pass_last = final_pass;
    sad.first = !in_pass_q;
    sad.last = beat_last_i;
  end

  assign sad_valid = beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      in_pass_q <= 1'b0;
      next_valid_q <= 1'b0;
      started_q <= '0;
    end else if (abort_i) begin
      active_q <= 1'b0;
      in_pass_q <= 1'b0;
      next_valid_q <= 1'b0;
      started_q <= '0;
    end else begin
      started_q <= started_q + 2'(search_start_i) - 2'(beat && !in_pass_q);
      if (beat) in_pass_q <= !beat_last_i;
      if (pass_end && final_pass) active_q <= 1'b0;
      if (load_next) begin
        active_q <= 1'b1;
        next_valid_q <= 1'b0;
      end
      if (job_push_i) next_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push_i) begin
      next_slot_q <= job_slot_i;
      next_searches_q <= job_searches_i;
      next_split_q <= job_split_i;
    end
    if (load_next) begin
      slot_q <= next_slot_q;
      searches_q <= next_searches_q;
      split_q <= next_split_q;
      row0_q <= '0;
      picture_q <= 1'b0;
      bx_q <= '0;
      bottom_q <= 1'b0;
      search_q <= first_search(next_split_q ? next_searches_q & 4'b0011 : next_searches_q);
    end else if (pass_end) begin
      if (more_searches) begin
        search_q <= first_search(later_searches(pass_searches, search_q));
      end else if (!bottom_q && two_rows) begin
        bottom_q <= 1'b1;
        search_q <= first_search(pass_searches);
      end else if (more_columns) begin
        bx_q <= bx_q + 3'd1;
        bottom_q <= 1'b0;
        search_q <= first_search(pass_searches);
      end else if (more_pictures) begin
        picture_q <= 1'b1;
        bx_q <= '0;
        bottom_q <= 1'b0;
        search_q <= first_search(second_searches);
      end else begin
        row0_q <= row0_q + 3'd2;
        picture_q <= 1'b0;
        bx_q <= '0;
        bottom_q <= 1'b0;
        search_q <= first_search(split_q ? searches_q & 4'b0011 : searches_q);
      end
    end
  end

  // Area that the current block closes, if any
  logic block_closes;
  record_id_t block_record;

  always_comb begin
    count_t close_x;
    count_t close_y;
    close_x = (3'({bx_q[2], 2'b11}) < bw - 3'd1) ? 3'({bx_q[2], 2'b11}) : bw - 3'd1;
    close_y = (3'({row0_q[2], 2'b11}) < bh - 3'd1) ? 3'({row0_q[2], 2'b11}) : bh - 3'd1;
    block_record.slot = slot_q;
    block_record.search = search_q;
    block_record.column = bx_q[2];
    block_record.row = row0_q[2];
    block_record.last = final_pass;
    block_closes = aggregate[slot_q] && bx_q == close_x && row0_q + 3'(bottom_q) == close_y;
  end

  // Closes of the walk and records taken by wdma
  area_set_t [JobSlots-1:0] closed_q;
  area_set_t [JobSlots-1:0] emitted_q;
  logic [JobSlots-1:0][1:0] final_search_q;
  area_set_t [JobSlots-1:0] pending;
  logic take;
  area_set_t match;
  area_set_t final_area;
  logic [JobSlots-1:0] slot_busy;

  assign take = area_valid && area_ready_i && !abort_i;

  // The record names exactly one area of one search in its slot
  always_comb begin
    for (int search = 0; search < NumSearches; search++) begin
      for (int row = 0; row < 2; row++) begin
        for (int column = 0; column < 2; column++) begin
          record_id_t id;
          id = '{slot: area.slot, search: 2'(search), row: 1'(row), column: 1'(column),
                 last: area.last};
          match[search][row][column] = column < areas_x[area.slot] &&
              row < areas_y[area.slot] && same_record(area, id);
          final_area[search][row][column] = search == final_search_q[area.slot] &&
              row == areas_y[area.slot] - 2'd1 && column == areas_x[area.slot] - 2'd1;
        end
      end
    end
    for (int slot = 0; slot < JobSlots; slot++) begin
      pending[slot] = closed_q[slot] & ~emitted_q[slot];
      slot_busy[slot] = pending[slot] != '0 || (active_q && slot_q == slot_t'(slot)) ||
          (next_valid_q && next_slot_q == slot_t'(slot));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q  <= '0;
      emitted_q <= '0;
    end else if (abort_i) begin
      closed_q  <= '0;
      emitted_q <= '0;
    end else begin
      if (pass_end && block_closes) closed_q[slot_q] <= closed_q[slot_q] | id_set(block_record);
      if (take) emitted_q[area.slot] <= emitted_q[area.slot] | match;
      if (load_next) begin
        closed_q[next_slot_q]  <= '0;
        emitted_q[next_slot_q] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_next) final_search_q[next_slot_q] <= last_search(next_searches_q);
  end

  // Quiet cycles: no beat, no abort and wdma ready
  logic [$clog2(Drain+1)-1:0] quiet_q;
  logic abort_q;
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
      abort_q <= 1'b0;
      idle_q  <= 1'b0;
    end else begin
      if (sad_valid || abort_i || !area_ready_i) quiet_q <= '0;
      else if (quiet_q != Drain) quiet_q <= quiet_q + 1'b1;
      abort_q <= abort_i;
      idle_q  <= idle;
    end
  end

  // Environment: reset, job table, the walk and ime
  reset_first :
  assume property (@(posedge clk_i) rst_ni == !init_q);
  table_fixed :
  assume property (@(posedge clk_i) init_q || {width, height, base, aggregate} == table_q);
  for (genvar slot = 0; slot < JobSlots; slot++) begin : gen_entry
    entry_in_range :
    assume property (@(posedge clk_i) width[slot] != '0 && width[slot] <= 7'(Cfg.MaxWidth) &&
        height[slot] != '0 && height[slot] <= 7'(Cfg.MaxHeight));
  end
  job_fits :
  assume property (@(posedge clk_i) !job_push_i || (!next_valid_q && !slot_busy[job_slot_i] &&
      job_searches_i[0] && (!job_split_i || job_searches_i[3:2] != '0)));
  search_start_when_ready :
  assume property (@(posedge clk_i) !search_start_i || (ready && !abort_i &&
      (started_q < 2'(Started) || (beat && !in_pass_q))));
  pass_has_search :
  assume property (@(posedge clk_i) !beat_valid_i || in_pass_q || started_q != '0 ||
      search_start_i);
  quiet_in_abort :
  assume property (@(posedge clk_i) !abort_i || (!beat_valid_i && !job_push_i));
  abort_until_idle :
  assume property (@(posedge clk_i) !abort_q || abort_i || idle_q);

  // Every record taken is one the walk closed, at most once, with last on the job's
  // final record only, and that one after every other record of the job
  record_closed :
  assert property (@(posedge clk_i) !checking || !take || (match & closed_q[area.slot]) != '0);
  record_once :
  assert property (@(posedge clk_i) !checking || !take || (match & emitted_q[area.slot]) == '0);
  record_last :
  assert property (@(posedge clk_i) !checking || !take ||
      area.last == ((match & final_area) != '0));
  last_after_all :
  assert property (@(posedge clk_i) !checking || !take || !area.last ||
      (pending[area.slot] & ~match) == '0);

  // Nothing is lost: once quiet, or idle, every closed record has been taken
  drained :
  assert property (@(posedge clk_i) !checking || quiet_q != Drain || pending == '0);
  idle_drained :
  assert property (@(posedge clk_i) !checking || !idle || pending == '0);

  // Ready keeps a place in the queue for every record
  queue_room :
  assert property (@(posedge clk_i) !checking || !u_dut.record_valid || abort_i ||
      (u_dut.order_push_ready && (u_dut.data_push_ready || !u_dut.record_wide)));

  // Reachability
  logic aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aborted_q <= 1'b0;
    else if (abort_i) aborted_q <= 1'b1;
  end

  cover_second_area :
  cover property (@(posedge clk_i) checking && take && (match & closed_q[area.slot]) != '0 &&
      match[0][0][1]);
  cover_job_last :
  cover property (@(posedge clk_i) checking && take && area.last &&
      (match & final_area & closed_q[area.slot]) != '0 && areas_x[area.slot] == 2'd2);
  cover_queue_full :
  cover property (@(posedge clk_i) checking && !ready &&
      u_dut.queue_count == QueueBits'(QueueDepth));
  cover_record_after_abort :
  cover property (@(posedge clk_i) checking && take && closed_q != '0 && aborted_q);

`ifdef AGG_INVARIANTS
  // Shadow of the tag pipeline, the record queue and its reservations. The invariants
  // below tie the design's tags, queue and counters to it, which makes the properties
  // inductive.
  shadow_tag_t [Stages-1:0] shadow_q;
  shadow_tag_t shadow_in;
  record_id_t [QueueDepth-1:0] queue_q;
  queue_count_t queue_count_q;
  logic push;
  record_id_t push_id;

  always_comb begin
    shadow_in.valid = beat && aggregate[slot_q] && !abort_i;
    shadow_in.first = !in_pass_q;
    shadow_in.last = beat_last_i;
    shadow_in.slot = slot_q;
    shadow_in.search = search_q;
    shadow_in.job_last = final_pass;
    shadow_in.row = row0_q[2];
    shadow_in.column = bx_q[2];
    shadow_in.record_close = block_closes;
    shadow_in.bx = bx_q;
    shadow_in.by = row0_q + 3'(bottom_q);
  end

  assign push = shadow_q[Stages-1].valid && shadow_q[Stages-1].last &&
      shadow_q[Stages-1].record_close && !abort_i;
  assign push_id = '{
          slot: shadow_q[Stages-1].slot,
          search: shadow_q[Stages-1].search,
          row: shadow_q[Stages-1].row,
          column: shadow_q[Stages-1].column,
          last: shadow_q[Stages-1].job_last
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      queue_count_q <= '0;
    end else begin
      shadow_q[0] <= shadow_in;
      for (int stage = 1; stage < Stages; stage++) begin
        shadow_q[stage] <= shadow_q[stage-1];
        shadow_q[stage].valid <= shadow_q[stage-1].valid && !abort_i;
      end
      if (abort_i) queue_count_q <= '0;
      else queue_count_q <= queue_count_q + QueueBits'(push) - QueueBits'(take);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < QueueDepth; index++) begin
      if (take) queue_q[index] <= (index + 1 < QueueDepth) ? queue_q[index+1] : queue_q[index];
    end
    if (push) queue_q[queue_count_q-QueueBits'(take)] <= push_id;
  end

  function automatic logic record_known(record_id_t id);
    return id.column < areas_x[id.slot] && id.row < areas_y[id.slot] &&
        id.last == (id.search == final_search_q[id.slot] && id.row == areas_y[id.slot] - 2'd1 &&
        id.column == areas_x[id.slot] - 2'd1);
  endfunction

  // A wide record's area has a 64x32 top or a 32x64 left
  function automatic logic area_wide(slot_t slot, logic row, logic column);
    logic [3:0] width_blocks;
    logic [3:0] height_blocks;
    width_blocks  = 4'(blocks_x[slot]);
    height_blocks = 4'(blocks_y[slot]);
    return (4'({column, 2'b11}) < width_blocks && 4'({row, 2'b01}) < height_blocks) ||
        (4'({column, 2'b01}) < width_blocks && 4'({row, 2'b11}) < height_blocks);
  endfunction

  function automatic logic record_wide(record_id_t id);
    return area_wide(id.slot, id.row, id.column);
  endfunction

  function automatic record_id_t shadow_record(shadow_tag_t tag);
    return '{slot: tag.slot, search: tag.search, row: tag.row, column: tag.column,
             last: tag.job_last};
  endfunction

  function automatic logic shadow_close(shadow_tag_t tag);
    return tag.valid && tag.last && tag.record_close;
  endfunction

  // The design's copy of the job table geometry, two cycles behind the table
  logic [1:0] age_q;

  always_ff @(posedge clk_i) begin
    if (init_q) age_q <= '0;
    else if (age_q != 2'd3) age_q <= age_q + 2'd1;
  end

  for (genvar slot = 0; slot < JobSlots; slot++) begin : gen_geometry
    geometry_follows_table :
    assert property (@(posedge clk_i) !checking ||
        (u_dut.u_front.blocks_x_q[slot] == 9'(blocks_x[slot]) &&
         u_dut.u_front.blocks_y_q[slot] == 8'(blocks_y[slot]) &&
         u_dut.u_front.geometry_q[slot].areas_x == 7'(areas_x[slot]) &&
         (age_q == '0 || u_dut.u_front.geometry_q[slot].blocks == 16'(blocks[slot]))));
  end

  // Nothing reaches the pipeline before the geometry is there
  logic [Stages-1:0] shadow_valid;

  always_comb begin
    for (int stage = 0; stage < Stages; stage++) shadow_valid[stage] = shadow_q[stage].valid;
  end

  young_empty :
  assert property (@(posedge clk_i) !checking || age_q >= 2'd2 ||
      (shadow_valid == '0 && queue_count_q == '0 && !in_pass_q &&
       (age_q != '0 || (!ready && started_q == '0))));

  // The design's tags
  wme_agg_pkg::tag_t [Stages-1:0] tags;

  always_comb begin
    tags[0] = u_dut.u_front.s0_tag_q;
    tags[1] = u_dut.u_front.s1_tag_q;
    tags[2] = u_dut.u_front.s2_tag_q;
    tags[3] = u_dut.u_front.s3_tag_q;
    tags[4] = u_dut.u_front.s4_tag_q;
    tags[5] = u_dut.u_front.s5_tag_q;
    for (int stage = 6; stage <= 17; stage++) tags[stage] = u_dut.u_close.tag_stage_q[stage];
    for (int stage = 18; stage < Stages; stage++) tags[stage] = u_dut.u_area.tag_stage_q[stage];
  end

  for (genvar stage = 0; stage < Stages; stage++) begin : gen_stage
    tag_follows_shadow :
    assert property (@(posedge clk_i) !checking || (tags[stage].valid == shadow_q[stage].valid &&
        (!shadow_q[stage].valid || (tags[stage].first == shadow_q[stage].first &&
         tags[stage].last == shadow_q[stage].last && tags[stage].slot == shadow_q[stage].slot &&
         tags[stage].member == shadow_q[stage].search &&
         tags[stage].record_addr == field_base(shadow_q[stage].slot, shadow_q[stage].search,
                                               base[shadow_q[stage].slot]) &&
         tags[stage].job_last == shadow_q[stage].job_last &&
         tags[stage].pass_last == shadow_q[stage].job_last &&
         tags[stage].area_x == 6'(shadow_q[stage].column) &&
         tags[stage].area_y == 6'(shadow_q[stage].row) &&
         tags[stage].record_close == shadow_q[stage].record_close &&
         tags[stage].wide == area_wide(shadow_q[stage].slot, shadow_q[stage].row,
                                       shadow_q[stage].column)))));
  end

  // Record address of a record close on its way through the last stages
  function automatic logic [4:0] record_offset(shadow_tag_t tag);
    return blocks[tag.slot] +
        (tag.row ? 5'(areas_x[tag.slot]) : 5'd0) + 5'(tag.column);
  endfunction

  function automatic line_addr_t record_line(shadow_tag_t tag);
    return field_base(tag.slot, tag.search, base[tag.slot]) + line_addr_t'(record_offset(tag));
  endfunction

  address_stage_19 :
  assert property (@(posedge clk_i) !checking || !shadow_close(shadow_q[19]) ||
      (u_dut.u_area.base_q[19] == field_base(shadow_q[19].slot, shadow_q[19].search,
                                             base[shadow_q[19].slot]) &&
       u_dut.u_area.area_row_q == (shadow_q[19].row ? 13'(areas_x[shadow_q[19].slot]) : '0) &&
       u_dut.u_area.blocks_q == 16'(blocks[shadow_q[19].slot])));
  address_stage_20 :
  assert property (@(posedge clk_i) !checking || !shadow_close(shadow_q[20]) ||
      (u_dut.u_area.base_q[20] == field_base(shadow_q[20].slot, shadow_q[20].search,
                                             base[shadow_q[20].slot]) &&
       u_dut.u_area.area_index_q == 14'((shadow_q[20].row ? 5'(areas_x[shadow_q[20].slot]) :
                                         5'd0) + 5'(shadow_q[20].column)) &&
       u_dut.u_area.offset_blocks_q == 16'(blocks[shadow_q[20].slot])));
  address_stage_21 :
  assert property (@(posedge clk_i) !checking || !shadow_close(shadow_q[21]) ||
      (u_dut.u_area.base_q[21] == field_base(shadow_q[21].slot, shadow_q[21].search,
                                             base[shadow_q[21].slot]) &&
       u_dut.u_area.offset_q == 17'(record_offset(shadow_q[21]))));
  address_stage_22 :
  assert property (@(posedge clk_i) !checking || !shadow_close(shadow_q[22]) ||
      u_dut.u_area.line_q == record_line(shadow_q[22]));

  // Queue contents: the output register holds the oldest record, the order FIFO the
  // others, and the data FIFO one entry for each wide record among them
  queue_count_t fifo_count;
  queue_count_t fifo_read;
  logic out_valid;
  data_count_t wide_queued;
  data_count_t data_count;
  data_count_t data_read;

  area_record_t [QueueDepth-2:0] fifo_entries;
  logic [QueueDepth-2:0] fifo_wide;

  always_comb begin
    for (int entry = 0; entry < QueueDepth - 1; entry++) begin
      fifo_entries[entry] = order_record(u_dut.u_order.storage_q[entry]);
      fifo_wide[entry] = u_dut.u_order.storage_q[entry].wide;
    end
    wide_queued = '0;
    for (int index = 0; index < QueueDepth; index++) begin
      if (QueueBits'(index) < queue_count_q && record_wide(queue_q[index])) begin
        wide_queued = wide_queued + 1'b1;
      end
    end
  end

  assign fifo_count = QueueBits'(u_dut.u_order.count_q);
  assign fifo_read = QueueBits'(u_dut.u_order.read_ptr_q);
  assign out_valid = u_dut.out_valid_q;
  assign data_count = DataBits'(u_dut.u_data.count_q);
  assign data_read = DataBits'(u_dut.u_data.read_ptr_q);

  out_wide_follows :
  assert property (@(posedge clk_i) !checking || !out_valid ||
      u_dut.out_q.order.wide == record_wide(queue_q[0]));
  data_follows_shadow :
  assert property (@(posedge clk_i) !checking ||
      wide_queued == data_count + DataBits'(out_valid && record_wide(queue_q[0])));
  data_pointers :
  assert property (@(posedge clk_i) !checking || (data_count <= DataBits'(DataDepth) &&
      data_read < DataBits'(DataDepth) && (DataBits + 1)'(u_dut.u_data.write_ptr_q) ==
      (((DataBits + 1)'(data_read) + (DataBits + 1)'(data_count) >= (DataBits + 1)'(DataDepth)) ?
       (DataBits + 1)'(data_read) + (DataBits + 1)'(data_count) - (DataBits + 1)'(DataDepth) :
       (DataBits + 1)'(data_read) + (DataBits + 1)'(data_count))));

  queue_follows_shadow :
  assert property (@(posedge clk_i) !checking ||
      queue_count_q == QueueBits'(out_valid) + fifo_count);
  out_record :
  assert property (@(posedge clk_i) !checking || !out_valid ||
      same_record(wme_agg_pkg::expand_record(u_dut.out_q), queue_q[0]));
  fifo_pointers :
  assert property (@(posedge clk_i) !checking || (fifo_count <= QueueBits'(QueueDepth - 1) &&
      fifo_read < QueueBits'(QueueDepth - 1) && PointerBits'(u_dut.u_order.write_ptr_q) ==
      ((PointerBits'(fifo_read) + PointerBits'(fifo_count) >= PointerBits'(QueueDepth - 1)) ?
       PointerBits'(fifo_read) + PointerBits'(fifo_count) - PointerBits'(QueueDepth - 1) :
       PointerBits'(fifo_read) + PointerBits'(fifo_count))));
  out_filled_first :
  assert property (@(posedge clk_i) !checking || out_valid || fifo_count <= QueueBits'(1));

  for (genvar entry = 0; entry < QueueDepth - 1; entry++) begin : gen_fifo
    queue_count_t place;
    assign place = (PointerBits'(fifo_read) + PointerBits'(entry) >= PointerBits'(QueueDepth - 1)) ?
        QueueBits'(PointerBits'(fifo_read) + PointerBits'(entry) - PointerBits'(QueueDepth - 1)) :
        fifo_read + QueueBits'(entry);

    fifo_record :
    assert property (@(posedge clk_i) !checking || QueueBits'(entry) >= fifo_count ||
        (same_record(fifo_entries[place], queue_q[QueueBits'(entry)+QueueBits'(out_valid)]) &&
         fifo_wide[place] == record_wide(queue_q[QueueBits'(entry)+QueueBits'(out_valid)])));
  end

  // Records in flight from the oldest to the youngest: the queue, then the record
  // closes in the tag pipeline. Every pending record is in exactly one place.
  localparam int unsigned Places = QueueDepth + Stages;

  logic [Places-1:0] place_valid;
  record_id_t [Places-1:0] place_id;
  area_set_t [JobSlots-1:0] in_flight;

  always_comb begin
    for (int index = 0; index < QueueDepth; index++) begin
      place_valid[index] = QueueBits'(index) < queue_count_q;
      place_id[index] = queue_q[index];
    end
    for (int stage = 0; stage < Stages; stage++) begin
      place_valid[Places-1-stage] = shadow_close(shadow_q[stage]);
      place_id[Places-1-stage] = shadow_record(shadow_q[stage]);
    end
    in_flight = '0;
    for (int place = 0; place < Places; place++) begin
      if (place_valid[place]) begin
        in_flight[place_id[place].slot] = in_flight[place_id[place].slot] |
            id_set(place_id[place]);
      end
    end
  end

  pending_in_flight :
  assert property (@(posedge clk_i) !checking || in_flight == pending);

  for (genvar first = 0; first < Places; first++) begin : gen_place
    for (genvar second = first + 1; second < Places; second++) begin : gen_other
      places_distinct :
      assert property (@(posedge clk_i) !checking || !place_valid[first] ||
          !place_valid[second] || place_id[first].slot != place_id[second].slot ||
          place_id[first].search != place_id[second].search ||
          place_id[first].row != place_id[second].row ||
          place_id[first].column != place_id[second].column);
    end
  end

  // Records in flight are areas of their job, with last on the final one, and none
  // of their slot follows a last one. last_seen marks the slots whose last record lies
  // at an older place.
  logic [QueueDepth+Stages:0][JobSlots-1:0] last_seen;

  always_comb begin
    last_seen[0] = '0;
    for (int index = 0; index < QueueDepth; index++) begin
      last_seen[index+1] = last_seen[index];
      if (QueueBits'(index) < queue_count_q && queue_q[index].last) begin
        last_seen[index+1][queue_q[index].slot] = 1'b1;
      end
    end
    for (int stage = Stages - 1; stage >= 0; stage--) begin
      last_seen[QueueDepth+Stages-stage] = last_seen[QueueDepth+Stages-1-stage];
      if (shadow_close(shadow_q[stage]) && shadow_q[stage].job_last) begin
        last_seen[QueueDepth+Stages-stage][shadow_q[stage].slot] = 1'b1;
      end
    end
  end

  for (genvar index = 0; index < QueueDepth; index++) begin : gen_queue_entry
    queued_record_known :
    assert property (@(posedge clk_i) !checking || QueueBits'(index) >= queue_count_q ||
        (record_known(queue_q[index]) && !last_seen[index][queue_q[index].slot]));
  end

  for (genvar stage = 0; stage < Stages; stage++) begin : gen_shadow_entry
    shadow_record_known :
    assert property (@(posedge clk_i) !checking || !shadow_close(shadow_q[stage]) ||
        (record_known(shadow_record(shadow_q[stage])) &&
         !last_seen[QueueDepth+Stages-1-stage][shadow_q[stage].slot]));
  end

  // A job whose last record is in flight has ended, and the next job takes a free slot
  last_job_ended :
  assert property (@(posedge clk_i) !checking || !active_q ||
      !last_seen[QueueDepth+Stages][slot_q]);
  next_slot_free :
  assert property (@(posedge clk_i) !checking || !next_valid_q ||
      (pending[next_slot_q] == '0 && !(active_q && slot_q == next_slot_q) &&
       next_searches_q[0] && (!next_split_q || next_searches_q[3:2] != '0)));
  final_search_of_job :
  assert property (@(posedge clk_i) !checking || !active_q ||
      final_search_q[slot_q] == last_search(searches_q));

  // Walk state and the closes it has made
  function automatic logic [10:0] walk_key(count_t row0, logic picture, count_t bx, logic bottom,
                                          logic [1:0] search);
    return {row0, picture, bx, bottom, search};
  endfunction

  for (genvar search = 0; search < NumSearches; search++) begin : gen_walk_search
    for (genvar row = 0; row < 2; row++) begin : gen_walk_row
      for (genvar column = 0; column < 2; column++) begin : gen_walk_column
        count_t close_x;
        count_t close_y;
        assign close_x = (3'(4 * column + 3) < bw - 3'd1) ? 3'(4 * column + 3) : bw - 3'd1;
        assign close_y = (3'(4 * row + 3) < bh - 3'd1) ? 3'(4 * row + 3) : bh - 3'd1;

        closes_behind_walk :
        assert property (@(posedge clk_i) !checking || !active_q ||
            !closed_q[slot_q][search][row][column] ||
            (searches_q[search] && 2'(column) < areas_x[slot_q] && 2'(row) < areas_y[slot_q] &&
             walk_key({close_y[2:1], 1'b0}, split_q && search >= 2, close_x, close_y[0],
                      2'(search)) <
             walk_key(row0_q, picture_q, bx_q, bottom_q, search_q)));
      end
    end
  end

  walk_in_range :
  assert property (@(posedge clk_i) !checking || !active_q || (row0_q < bh && !row0_q[0] &&
      bx_q < bw && (!bottom_q || row0_q + 3'd1 < bh) && pass_searches[search_q] &&
      searches_q[0] && (!split_q || searches_q[3:2] != '0) && (split_q || !picture_q)));
  emitted_closed :
  assert property (@(posedge clk_i) !checking || (emitted_q & ~closed_q) == '0);

  // Beats of a block follow each other: after an open block only its own beats come,
  // and the youngest open block is the current pass
  function automatic logic same_block(shadow_tag_t a, shadow_tag_t b);
    return a.slot == b.slot && a.search == b.search && a.bx == b.bx && a.by == b.by;
  endfunction

  logic [Stages:0] open_older;
  shadow_tag_t [Stages:0] open_tag;

  always_comb begin
    open_older[Stages] = 1'b0;
    open_tag[Stages] = '0;
    for (int stage = Stages - 1; stage >= 0; stage--) begin
      open_older[stage] = shadow_q[stage].valid ? !shadow_q[stage].last : open_older[stage+1];
      open_tag[stage] = shadow_q[stage].valid ? shadow_q[stage] : open_tag[stage+1];
    end
  end

  for (genvar stage = 0; stage < Stages; stage++) begin : gen_shadow_slot
    shadow_aggregates :
    assert property (@(posedge clk_i) !checking || !shadow_q[stage].valid ||
        (aggregate[shadow_q[stage].slot] && shadow_q[stage].bx < blocks_x[shadow_q[stage].slot] &&
         shadow_q[stage].by < blocks_y[shadow_q[stage].slot] &&
         shadow_q[stage].row == shadow_q[stage].by[2] &&
         shadow_q[stage].column == shadow_q[stage].bx[2]));
  end

  for (genvar stage = 0; stage < Stages - 1; stage++) begin : gen_chain
    beats_chain :
    assert property (@(posedge clk_i) !checking || !shadow_q[stage].valid ||
        shadow_valid[Stages-1:stage+1] == '0 ||
        (shadow_q[stage].first == !open_older[stage+1] &&
         (!open_older[stage+1] || same_block(shadow_q[stage], open_tag[stage+1]))));
  end

  current_pass :
  assert property (@(posedge clk_i) !checking || (open_older[0] ?
      (active_q && in_pass_q && same_block(open_tag[0], shadow_in) &&
       open_tag[0].record_close == block_closes && open_tag[0].job_last == final_pass) :
      (shadow_valid == '0 || !in_pass_q || !aggregate[slot_q])));

  // Reservations of record closes, and the room that ready promises in both queues
  logic [4:0] closes_in_flight;
  logic [4:0] wide_in_flight;
  logic current_reserved;
  logic arriving_wide;
  logic [5:0] waiting;
  logic [5:0] waiting_wide;

  always_comb begin
    closes_in_flight = '0;
    wide_in_flight = '0;
    for (int stage = 0; stage < Stages; stage++) begin
      closes_in_flight += 5'(shadow_q[stage].valid && shadow_q[stage].last &&
                             shadow_q[stage].record_close);
      wide_in_flight += 5'(shadow_q[stage].valid && shadow_q[stage].last &&
                           shadow_q[stage].record_close &&
                           area_wide(shadow_q[stage].slot, shadow_q[stage].row,
                                     shadow_q[stage].column));
    end
  end

  assign arriving_wide = shadow_q[0].valid && shadow_q[0].first && shadow_q[0].record_close &&
      area_wide(shadow_q[0].slot, shadow_q[0].row, shadow_q[0].column);
  assign waiting_wide = 6'(u_dut.reserved_wide_q) + 6'(wide_queued) + 6'(arriving_wide) +
      6'(started_q);

  assign current_reserved = active_q && in_pass_q && block_closes &&
      !(shadow_q[0].valid && shadow_q[0].first);
  assign waiting = 6'(u_dut.reserved_q) + 6'(queue_count_q) +
      6'(shadow_q[0].valid && shadow_q[0].first && shadow_q[0].record_close) + 6'(started_q);

  reserved_matches :
  assert property (@(posedge clk_i) !checking || 5'(u_dut.reserved_q) == closes_in_flight -
      5'(shadow_q[0].valid && shadow_q[0].first && shadow_q[0].last &&
         shadow_q[0].record_close) + 5'(current_reserved));
  ready_leaves_room :
  assert property (@(posedge clk_i) !checking || !ready || 6'(u_dut.reserved_q) +
      6'(queue_count_q) + 6'(shadow_q[0].valid && shadow_q[0].first && shadow_q[0].record_close) +
      6'd4 <= 6'(QueueDepth));
  started_fit :
  assert property (@(posedge clk_i) !checking || waiting <= 6'(QueueDepth));
  reserved_wide_matches :
  assert property (@(posedge clk_i) !checking || 5'(u_dut.reserved_wide_q) == wide_in_flight -
      5'(arriving_wide && shadow_q[0].last) +
      5'(current_reserved && area_wide(slot_q, row0_q[2], bx_q[2])));
  ready_leaves_data_room :
  assert property (@(posedge clk_i) !checking || !ready || 6'(u_dut.reserved_wide_q) +
      6'(wide_queued) + 6'(arriving_wide) + 6'd4 <= 6'(DataDepth));
  started_fit_data :
  assert property (@(posedge clk_i) !checking || waiting_wide <= 6'(DataDepth));
  pass_of_active_job :
  assert property (@(posedge clk_i) !checking || active_q || !in_pass_q);

  // A quiet harness empties the pipeline, then the queue
  for (genvar stage = 0; stage < Stages; stage++) begin : gen_quiet
    stage_quiet :
    assert property (@(posedge clk_i) !checking || 32'(quiet_q) <= stage ||
        !shadow_q[stage].valid);
  end
  queue_quiet :
  assert property (@(posedge clk_i) !checking || 32'(quiet_q) <= Stages ||
      ((out_valid || fifo_count == '0) && 32'(queue_count_q) + 32'(quiet_q) <= Drain));
`endif

endmodule
