// Concurrent assertions of partition aggregation, twins of the wme_agg formal job
module wme_agg_sva #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg,
    localparam int unsigned AreaColumns = (Cfg.MaxWidth + 63) / 64,
    localparam int unsigned AreaRows = (Cfg.MaxHeight + 63) / 64,
    localparam int unsigned Areas = AreaColumns * AreaRows
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the design. The checker reads the block, record field and flags of a beat
    // and the slot and address of a record.
    /* verilator lint_off UNUSEDSIGNAL */
    input wme_pkg::job_entry_t  [wme_pkg::JobSlots-1:0] job_table_i,
    input logic                 [wme_pkg::JobSlots-1:0] job_aggregate_i,
    input logic                                         sad_valid_i,
    input wme_pkg::sad_beat_t                           sad_i,
    input logic                                         ready_o,
    input logic                                         area_valid_o,
    input logic                                         area_ready_i,
    input wme_pkg::area_record_t                        area_o,
    input logic                                         abort_i,
    input logic                                         idle_o,
    /* verilator lint_on UNUSEDSIGNAL */

    // Record close and queue room
    input logic record_valid,
    input logic push_ready,

    // Tag registers and reservations, for the pipeline invariants
    input wme_agg_pkg::tag_t [5:0] front_tags,
    input wme_agg_pkg::tag_t [17:6] close_tags,
    input wme_agg_pkg::tag_t [22:18] area_tags,
    input logic [$clog2(Cfg.AreaQueueDepth+wme_agg_pkg::StartedSearches+2)-1:0] reserved_q,
    input logic [$clog2(Cfg.AreaQueueDepth+1)-1:0] reserved_wide_q
);

  import wme_pkg::*;

  // Tag registers from the first beat stage to the record close, and the cycles a
  // record needs from there to wdma
  localparam int unsigned Stages = 23;
  localparam int unsigned Drain = Stages + Cfg.AreaQueueDepth + wme_agg_pkg::StartedSearches + 3;

  // A job's searches are told apart by their record fields, at most one per search
  localparam int unsigned Fields = NumJobSearches;

  typedef struct {
    bit found;
    int field;
    int area;
  } record_id_t;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  function automatic int blocks_of(int pels);
    return (pels + BlockSize - 1) / BlockSize;
  endfunction

  function automatic int areas_of(int blocks);
    return (blocks + AreaBlocks - 1) / AreaBlocks;
  endfunction

  // Closes and taken records of the current job of each slot, by record field. The
  // harness walks the jobs itself; here the closes and fields are read from the beats.
  bit closed_q[JobSlots][Fields][Areas];
  bit emitted_q[JobSlots][Fields][Areas];
  line_addr_t field_q[JobSlots][Fields];
  int fields_q[JobSlots];
  int pending_q[JobSlots];
  bit final_known_q[JobSlots];
  int final_field_q[JobSlots];
  int final_area_q[JobSlots];

  // Field of a beat: a field seen before in its job, or the next free one
  int beat_field;

  always_comb begin
    beat_field = fields_q[sad_i.slot];
    for (int field = 0; field < Fields; field++) begin
      if (field < fields_q[sad_i.slot] && field_q[sad_i.slot][field] == sad_i.record_addr) begin
        beat_field = field;
      end
    end
  end

  // A beat's close
  int beat_bw;
  int beat_bh;
  int beat_aw;
  int beat_area;
  bit close_now;

  always_comb begin
    int area_x;
    int area_y;
    beat_bw = blocks_of(int'(job_table_i[sad_i.slot].job.width));
    beat_bh = blocks_of(int'(job_table_i[sad_i.slot].job.height));
    beat_aw = areas_of(beat_bw);
    area_x = int'(sad_i.bx) / AreaBlocks;
    area_y = int'(sad_i.by) / AreaBlocks;
    beat_area = area_y * beat_aw + area_x;
    close_now = sad_valid_i && sad_i.last && job_aggregate_i[sad_i.slot] && !abort_i &&
        int'(sad_i.bx) == ((4 * area_x + 3 < beat_bw - 1) ? 4 * area_x + 3 : beat_bw - 1) &&
        int'(sad_i.by) == ((4 * area_y + 3 < beat_bh - 1) ? 4 * area_y + 3 : beat_bh - 1);
  end

  // The record's field and area from its address. Fields may lie anywhere, so a field
  // whose record is still due is preferred.
  /* verilator lint_off UNUSEDSIGNAL */  // the record's data is not needed
  function automatic record_id_t find_record(area_record_t record);
    record_id_t id;
    int bw;
    int bh;
    longint line;
    id = '{found: 1'b0, field: 0, area: 0};
    bw = blocks_of(int'(job_table_i[record.slot].job.width));
    bh = blocks_of(int'(job_table_i[record.slot].job.height));
    line = longint'(record.addr) >> 6;
    if (record.addr[5:0] != '0) return id;
    for (int field = 0; field < Fields; field++) begin
      longint first;
      if (field >= fields_q[record.slot]) continue;
      first = longint'(field_q[record.slot][field]) + bw * bh;
      if (line >= first && line < first + areas_of(bw) * areas_of(bh)) begin
        if (!id.found || (closed_q[record.slot][field][int'(line - first)] &&
                          !emitted_q[record.slot][field][int'(line - first)])) begin
          id = '{found: 1'b1, field: field, area: int'(line - first)};
        end
      end
    end
    return id;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic take;
  record_id_t taken;
  bit taken_closed;
  bit taken_emitted;
  bit taken_final;
  int pending_total;

  assign take = area_valid_o && area_ready_i && !abort_i;

  always_comb begin
    taken = find_record(area_o);
    taken_closed = taken.found && closed_q[area_o.slot][taken.field][taken.area];
    taken_emitted = taken.found && emitted_q[area_o.slot][taken.field][taken.area];
    taken_final = taken.found && final_known_q[area_o.slot] &&
        taken.field == final_field_q[area_o.slot] && taken.area == final_area_q[area_o.slot];
    pending_total = 0;
    for (int slot = 0; slot < JobSlots; slot++) pending_total += pending_q[slot];
  end

  // Pending records of each slot after this cycle
  int pending_next[JobSlots];
  logic abort_q;

  always_comb begin
    pending_next = pending_q;
    if (close_now) pending_next[sad_i.slot]++;
    if (take && taken_closed) pending_next[area_o.slot]--;
    if (take && area_o.last) pending_next[area_o.slot] = 0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) abort_q <= 1'b0;
    else abort_q <= abort_i;
  end

  // An abort clears the state in its first cycle, and a reset in every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || (abort_i && !abort_q)) begin
      foreach (closed_q[slot, field, area]) begin
        closed_q[slot][field][area]  <= 1'b0;
        emitted_q[slot][field][area] <= 1'b0;
      end
      fields_q <= '{default: 0};
      pending_q <= '{default: 0};
      final_known_q <= '{default: 1'b0};
    end else if (!abort_i) begin
      if (sad_valid_i && job_aggregate_i[sad_i.slot] && beat_field == fields_q[sad_i.slot] &&
          beat_field < Fields) begin
        field_q[sad_i.slot][beat_field] <= sad_i.record_addr;
        fields_q[sad_i.slot] <= beat_field + 1;
      end
      if (close_now) closed_q[sad_i.slot][beat_field][beat_area] <= 1'b1;
      if (sad_valid_i && sad_i.job_last && job_aggregate_i[sad_i.slot]) begin
        final_known_q[sad_i.slot] <= 1'b1;
        final_field_q[sad_i.slot] <= beat_field;
        final_area_q[sad_i.slot] <= beat_area;
      end
      if (take && taken_closed) emitted_q[area_o.slot][taken.field][taken.area] <= 1'b1;
      // The job of the slot ends with its last record
      if (take && area_o.last) begin
        for (int field = 0; field < Fields; field++) begin
          for (int area = 0; area < Areas; area++) begin
            closed_q[area_o.slot][field][area]  <= 1'b0;
            emitted_q[area_o.slot][field][area] <= 1'b0;
          end
        end
        fields_q[area_o.slot] <= 0;
        final_known_q[area_o.slot] <= 1'b0;
      end
      pending_q <= pending_next;
    end
  end

  // Shadow of the tag pipeline, fed from the beats
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    slot_t slot;
    member_t member;
    line_addr_t record_addr;
    logic job_last;
    logic pass_last;
    logic [BlockCoordWidth-3:0] area_x;
    logic [BlockCoordWidth-3:0] area_y;
    logic record_close;
    logic wide;
  } beat_tag_t;

  beat_tag_t shadow_in;
  beat_tag_t [Stages-1:0] shadow_q;
  wme_agg_pkg::tag_t [Stages-1:0] tags;
  logic in_pass_q;
  logic pass_closes_q;
  logic pass_wide_q;

  always_comb begin
    int area_x;
    int area_y;
    area_x = int'(sad_i.bx) / AreaBlocks;
    area_y = int'(sad_i.by) / AreaBlocks;
    shadow_in.valid = sad_valid_i && job_aggregate_i[sad_i.slot] && !abort_i;
    shadow_in.first = sad_i.first;
    shadow_in.last = sad_i.last;
    shadow_in.slot = sad_i.slot;
    shadow_in.member = sad_i.member;
    shadow_in.record_addr = sad_i.record_addr;
    shadow_in.job_last = sad_i.job_last;
    shadow_in.pass_last = sad_i.pass_last;
    shadow_in.area_x = (BlockCoordWidth - 2)'(area_x);
    shadow_in.area_y = (BlockCoordWidth - 2)'(area_y);
    shadow_in.record_close =
        int'(sad_i.bx) == ((4 * area_x + 3 < beat_bw - 1) ? 4 * area_x + 3 : beat_bw - 1) &&
        int'(sad_i.by) == ((4 * area_y + 3 < beat_bh - 1) ? 4 * area_y + 3 : beat_bh - 1);
    shadow_in.wide = (4 * area_x + 3 < beat_bw && 4 * area_y + 1 < beat_bh) ||
        (4 * area_x + 1 < beat_bw && 4 * area_y + 3 < beat_bh);
    tags = {area_tags, close_tags, front_tags};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      in_pass_q <= 1'b0;
      pass_closes_q <= 1'b0;
      pass_wide_q <= 1'b0;
    end else begin
      shadow_q[0] <= shadow_in;
      for (int stage = 1; stage < Stages; stage++) begin
        shadow_q[stage] <= shadow_q[stage-1];
        shadow_q[stage].valid <= shadow_q[stage-1].valid && !abort_i;
      end
      if (abort_i) begin
        in_pass_q <= 1'b0;
      end else if (shadow_in.valid) begin
        in_pass_q <= !shadow_in.last;
        pass_closes_q <= shadow_in.record_close;
        pass_wide_q <= shadow_in.wide;
      end
    end
  end

  // A block that closes a record reserves its place with its first beat one stage on,
  // and gives it back when its last beat leaves the pipeline. A wide record also
  // reserves a data entry.
  int closes_in_flight;
  int wide_in_flight;
  logic current_reserved;

  always_comb begin
    closes_in_flight = 0;
    wide_in_flight = 0;
    for (int stage = 0; stage < Stages; stage++) begin
      if (shadow_q[stage].valid && shadow_q[stage].last && shadow_q[stage].record_close) begin
        closes_in_flight++;
        if (shadow_q[stage].wide) wide_in_flight++;
      end
    end
    current_reserved = in_pass_q && pass_closes_q && !(shadow_q[0].valid && shadow_q[0].first);
  end

  for (genvar stage = 0; stage < Stages; stage++) begin : gen_stage
    tag_follows_shadow :
    assert property (tags[stage].valid == shadow_q[stage].valid && (!shadow_q[stage].valid ||
        (tags[stage].first == shadow_q[stage].first && tags[stage].last == shadow_q[stage].last &&
         tags[stage].slot == shadow_q[stage].slot &&
         32'(tags[stage].member) == 32'(shadow_q[stage].member) &&
         tags[stage].record_addr == shadow_q[stage].record_addr &&
         tags[stage].job_last == shadow_q[stage].job_last &&
         tags[stage].pass_last == shadow_q[stage].pass_last &&
         tags[stage].area_x == shadow_q[stage].area_x &&
         tags[stage].area_y == shadow_q[stage].area_y &&
         tags[stage].record_close == shadow_q[stage].record_close &&
         tags[stage].wide == shadow_q[stage].wide)));
  end

  reserved_matches :
  assert property (int'(reserved_q) == closes_in_flight -
      int'(shadow_q[0].valid && shadow_q[0].first && shadow_q[0].last &&
           shadow_q[0].record_close) + int'(current_reserved));

  reserved_wide_matches :
  assert property (int'(reserved_wide_q) == wide_in_flight -
      int'(shadow_q[0].valid && shadow_q[0].first && shadow_q[0].last &&
           shadow_q[0].record_close && shadow_q[0].wide) +
      int'(current_reserved && pass_wide_q));

  // Quiet cycles: no beat, no abort and wdma ready
  int quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= 0;
    else if (sad_valid_i || abort_i || !area_ready_i) quiet_q <= 0;
    else if (quiet_q < Drain) quiet_q <= quiet_q + 1;
  end

  // Environment of the harness, checked on the stimulus
  quiet_in_abort :
  assert property (abort_i |-> !sad_valid_i);
  abort_until_idle :
  assert property ($fell(abort_i) |-> $past(idle_o));
  close_once :
  assert property (close_now |-> !closed_q[sad_i.slot][beat_field][beat_area]);
  fields_enough :
  assert property (sad_valid_i && job_aggregate_i[sad_i.slot] |-> beat_field < Fields);

  for (genvar slot = 0; slot < JobSlots; slot++) begin : gen_slot
    table_fixed :
    assert property (pending_q[slot] != 0 && !abort_i |->
        $stable(job_aggregate_i[slot]) && $stable(job_table_i[slot].job.width) &&
        $stable(job_table_i[slot].job.height));
  end

  // Every record taken is one the walk closed, at most once, with last on the job's
  // final record only, and that one after every other record of the job
  record_closed :
  assert property (take |-> taken_closed);
  record_once :
  assert property (take |-> !taken_emitted);
  record_last :
  assert property (take |-> area_o.last == taken_final);
  last_after_all :
  assert property (take && area_o.last |-> pending_q[area_o.slot] == 1);

  // Nothing is lost: once quiet, or idle, every closed record has been taken
  drained :
  assert property (quiet_q == Drain |-> pending_total == 0);
  idle_drained :
  assert property (idle_o |-> pending_total == 0);

  // Ready keeps a place in the queue for every record
  queue_room :
  assert property (record_valid && !abort_i |-> push_ready);

  // Reachability
  cover_second_area :
  cover property (take && taken_closed && taken.area == 1);
  cover_job_last :
  cover property (take && area_o.last && taken_final);
  cover_queue_full :
  cover property (!ready_o && !push_ready);

endmodule

bind wme_agg wme_agg_sva #(
    .Cfg(Cfg)
) u_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .job_table_i(job_table_i),
    .job_aggregate_i(job_aggregate_i),
    .sad_valid_i(sad_valid_i),
    .sad_i(sad_i),
    .ready_o(ready_o),
    .area_valid_o(area_valid_o),
    .area_ready_i(area_ready_i),
    .area_o(area_o),
    .abort_i(abort_i),
    .idle_o(idle_o),
    .record_valid(record_valid),
    .push_ready(push_ready),
    .front_tags({u_front.s5_tag_q, u_front.s4_tag_q, u_front.s3_tag_q, u_front.s2_tag_q,
                 u_front.s1_tag_q, u_front.s0_tag_q}),
    .close_tags(u_close.tag_stage_q),
    .area_tags(u_area.tag_stage_q),
    .reserved_q(reserved_q),
    .reserved_wide_q(reserved_wide_q)
);
