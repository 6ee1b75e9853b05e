// Jobs with further references per list

// Words 5 and 6 of every table entry start as these, which no sum of the small
// pictures below can reach, and word 7 as the third with the entry number
localparam bit [31:0] SumPattern = 32'hA5A5_A5A5;
localparam bit [31:0] BiPattern = 32'h5A5A_5A5A;
localparam bit [31:0] ReservedPattern = 32'hC3C3_0000;

// Pictures of a GOP by time, created when first named
wme_picture gop_pics[int];
int gop_width;
int gop_height;
bit gop_depth10;
int refs_vec_x;
int refs_vec_y;
// Added to the temporal vector once per reference index, so that searches sharing a
// window can have centres of their own
int refs_step_x;
int refs_step_y;

function void new_gop(int w, int h, bit depth10 = 0);
  gop_pics.delete();
  gop_width = w;
  gop_height = h;
  gop_depth10 = depth10;
endfunction

// Picture t is the scene moved by (t / 2, t / 4)
function bit [31:0] pic(int t);
  if (!gop_pics.exists(t)) begin
    gop_pics[t] = gop_depth10 ? env.new_picture10(gop_width, gop_height) :
        env.new_picture(gop_width, gop_height);
    env.fill_scene(gop_pics[t], scene, t >>> 1, t >>> 2);
  end
  return gop_pics[t].base;
endfunction

// Job on GOP pictures. lists[s] holds the times of the references of list s, index 0
// first; cur_b below zero leaves picture B out.
function wme_desc refs_job(int cur_a, int cur_b, int lists[4][$]);
  wme_desc d;
  d = new();
  d.width = gop_width;
  d.height = gop_height;
  d.stride = (gop_width + 15) / 16;
  d.depth10 = gop_depth10;
  d.range_x = 16;
  d.range_y = 8;
  d.refine_x = 4;
  d.refine_y = 4;
  d.lambda = 23;
  d.pred_enable = 8'h03;
  d.cur_a = pic(cur_a);
  d.refs_a = lists[1].size() > 0 ? 2 : 1;
  if (cur_b >= 0) begin
    d.pair = 1;
    d.cur_b = pic(cur_b);
    d.refs_b = lists[3].size() > 0 ? 2 : 1;
  end
  for (int s = 0; s < 4; s++) begin
    if (!d.present(s)) continue;
    d.ref_pic[s] = pic(lists[s][0]);
    d.more_refs[s] = lists[s].size() - 1;
  end
  d.cookie = $urandom();
  return d;
endfunction

function bit [31:0] refs_field(wme_desc d);
  return env.alloc(64 * (d.blocks_x() * d.blocks_y() +
                         (d.aggregate ? d.areas_x() * d.areas_y() : 0)));
endfunction

function maddr_t entry_at(wme_desc d, int e);
  return (maddr_t'(d.search_table) << 6) + maddr_t'(32 * e);
endfunction

// Record fields, temporal sources and the search table, once the job's modes are set.
// Entries go by index, then by list, as the specification orders them.
function void put_table(wme_desc d, int lists[4][$]);
  int blocks;
  int entries;
  int e;
  maddr_t base;
  bit [31:0] links;
  blocks = d.blocks_x() * d.blocks_y();
  for (int s = 0; s < 4; s++) begin
    if (!d.present(s)) continue;
    d.record[s] = refs_field(d);
    if (d.pred_enable[7]) begin
      d.temporal[s] = env.vector_field(blocks, refs_vec_x, refs_vec_y);
      d.temporal_prod[s] = ProducerNone;
      d.dist_cur[s] = 1;
      d.dist_src[s] = 1;
    end
  end
  entries = 0;
  for (int s = 0; s < 4; s++) entries += lists[s].size() > 0 ? lists[s].size() - 1 : 0;
  d.search_table = entries == 0 ? 0 : env.alloc(64 * ((entries + 1) / 2));
  e = 0;
  for (int i = 1; i <= 3; i++)
  for (int s = 0; s < 4; s++) begin
    if (i >= lists[s].size()) continue;
    base = entry_at(d, e);
    links = {2'b00, 6'd1, 2'b00, 6'd1, ProducerNone, ProducerNone};
    env.sw_write32(base, pic(lists[s][i]));
    env.sw_write32(base + 4, refs_field(d));
    env.sw_write32(base + 8, 0);
    env.sw_write32(base + 12, d.pred_enable[7] ?
                   env.vector_field(blocks, refs_vec_x + refs_step_x * i,
                                    refs_vec_y + refs_step_y * i) : 0);
    env.sw_write32(base + 16, links);
    env.sw_write32(base + 20, SumPattern);
    env.sw_write32(base + 24, BiPattern);
    env.sw_write32(base + 28, ReservedPattern | 32'(e));
    e++;
  end
endfunction

function bit [31:0] entry_word(wme_desc d, int e, int word);
  return env.mem.read32(entry_at(d, e) + maddr_t'(4 * word));
endfunction

function void set_entry_word(wme_desc d, int e, int word, bit [31:0] value);
  env.sw_write32(entry_at(d, e) + maddr_t'(4 * word), value);
endfunction

function wme_job_result result_at(int index);
  return env.model.results[env.model.ring(index)];
endfunction

task refs_bring_up();
  env.bring_up();
  env.slave.log_on = 1;
  refs_vec_x = 0;
  refs_vec_y = 0;
  refs_step_x = 4;
  refs_step_y = -2;
endtask

// Submits behind one doorbell, then checks that the patterns cannot pass for sums and
// that each job read its table as the early rules allow
task run_refs(wme_desc jobs[$]);
  int first;
  int target;
  wme_job_result r;
  first = env.desc_prod;
  target = env.sb.completions_ok + jobs.size();
  env.submit(jobs);
  for (int k = 0; k < jobs.size(); k++) begin
    r = result_at(first + k);
    foreach (r.sum_writes[i]) begin
      if (!r.records_defined) continue;
      env.check(r.sum_writes[i].data[32+:32] != SumPattern &&
                r.sum_writes[i].data[64+:32] != BiPattern, $sformatf(
                "job %0d entry %0d: an expected sum equals its pattern", r.index,
                r.sum_writes[i].entry));
    end
  end
  env.wait_completions(target);
  for (int k = 0; k < jobs.size(); k++) begin
    r = result_at(first + k);
    if (jobs[k].search_table != 0 || jobs[k].further())
      env.check_table_reads(r.index, jobs[k].search_table, jobs[k].table_entries(),
                            jobs[k].further() && refs_early_pass(jobs[k]));
  end
endtask

task run_refs_one(wme_desc d);
  wme_desc jobs[$];
  jobs.push_back(d);
  run_refs(jobs);
endtask

// Rules 1, 2, 3 and 15, written out here again from the validation table
function bit refs_early_pass(wme_desc d);
  if (d.width < 16 || d.width > 4096 || d.height < 16 || d.height > 2304) return 0;
  if (d.stride < (d.width + 15) / 16) return 0;
  if (d.refs_a < 1 || d.refs_a > 2) return 0;
  if (d.pair && (d.refs_b < 1 || d.refs_b > 2)) return 0;
  if (!d.pair && d.refs_b != 0) return 0;
  if (d.more_refs[1] > 0 && d.refs_a != 2) return 0;
  if (!d.pair && (d.more_refs[2] > 0 || d.more_refs[3] > 0)) return 0;
  if (d.more_refs[3] > 0 && d.refs_b != 2) return 0;
  return 1;
endfunction

// Reads per stripe and pass

// Reads of every tile of picture t against the expected count of each tile row
function int tile_mismatches(int t, int expected[], string what);
  int seen[int];
  int bad;
  maddr_t lo;
  maddr_t addr;
  int stride;
  lo = maddr_t'(gop_pics[t].base) << 6;
  stride = gop_pics[t].stride;
  foreach (env.slave.read_log[i]) begin
    addr = env.slave.read_log[i].addr;
    if (addr >= lo && addr < lo + maddr_t'(gop_pics[t].bytes())) seen[int'((addr - lo) / 64)]++;
  end
  bad = 0;
  foreach (expected[row])
  for (int col = 0; col < (gop_width + 15) / 16; col++) begin
    int count;
    count = seen.exists(row * stride + col) ? seen[row * stride + col] : 0;
    if (count != expected[row]) begin
      if (bad == 0)
        env.check(0, $sformatf(
                  "%s: picture at time %0d, tile (%0d, %0d) read %0d times, expected %0d", what,
                  t, col, row, count, expected[row]));
      bad++;
    end
  end
  return bad;
endfunction

// times[i] is read by windows[i] windows in every stripe; each current picture by
// passes[i] passes of four bursts a block. Counted tile by tile, so a window read in
// the wrong stripe shows.
function void check_reads(wme_desc d, string what, int times[$], int windows[$], int currents[$],
                          int passes[$]);
  int rows_per_stripe;
  int tile_rows;
  int y0;
  int h;
  int row_lo;
  int row_hi;
  int stripes[];
  int expected[];
  int total;
  int bad;
  rows_per_stripe = d.level_cplus ? 2 : 1;
  tile_rows = (d.height + 3) / 4;
  stripes = new[tile_rows];
  foreach (stripes[row]) stripes[row] = 0;
  for (int r0 = 0; r0 < d.blocks_y(); r0 += rows_per_stripe) begin
    y0 = 16 * r0;
    h = 16 * (d.blocks_y() - r0 < rows_per_stripe ? d.blocks_y() - r0 : rows_per_stripe);
    row_lo = y0 - d.range_y < 0 ? 0 : (y0 - d.range_y) / 4;
    row_hi = (y0 + h + d.range_y - 1) / 4;
    if (row_hi > tile_rows - 1) row_hi = tile_rows - 1;
    for (int row = row_lo; row <= row_hi; row++) stripes[row]++;
  end
  total = 0;
  expected = new[tile_rows];
  foreach (times[i]) begin
    foreach (expected[row]) expected[row] = windows[i] * stripes[row];
    bad = tile_mismatches(times[i], expected, what);
    total += windows[i];
    env.check(bad == 0, $sformatf(
              "%s: reference at time %0d, %0d tiles read other than %0d times a stripe", what,
              times[i], bad, windows[i]));
  end
  // Every block row of these pictures is four whole tile rows
  foreach (currents[i]) begin
    foreach (expected[row]) expected[row] = passes[i];
    bad = tile_mismatches(currents[i], expected, what);
    env.check(bad == 0, $sformatf(
              "%s: current picture at time %0d, %0d tiles read other than %0d times", what,
              currents[i], bad, passes[i]));
  end
  $display("%s: %0d window reads a stripe", what, total);
endfunction

// Jobs

// P picture with four references, fractional search and temporal predictors
task t_refs_p_four();
  int lists[4][$];
  wme_desc d;
  refs_bring_up();
  read_expect(RegId, IdRelease13, "ID of a block with further references");
  new_gop(48, 32);
  lists[0] = '{-4, -8, -12, -16};
  d = refs_job(0, -1, lists);
  d.frac_enable = 1;
  d.pred_enable = 8'h83;
  refs_vec_x = -6;
  refs_vec_y = 3;
  put_table(d, lists);
  run_refs_one(d);
  env.check_counters();
endtask

// B picture with two references per list over four pictures, one pass
task t_refs_b_two();
  int lists[4][$];
  wme_desc d;
  refs_bring_up();
  new_gop(48, 32);
  lists[0] = '{0, -4};
  lists[1] = '{8, 12};
  d = refs_job(4, -1, lists);
  d.frac_enable = 1;
  put_table(d, lists);
  run_refs_one(d);
  env.check(result_at(env.desc_prod - 1).passes.size() == 1, "model plans more than one pass");
  env.check_counters();
endtask

// Four per list over four pictures: one pass, each reference once per stripe
task t_refs_b_four();
  int lists[4][$];
  wme_desc d;
  refs_bring_up();
  new_gop(48, 64);
  lists[0] = '{0, -8, 8, 16};
  lists[1] = '{8, 16, 0, -8};
  d = refs_job(4, -1, lists);
  d.level_cplus = 1;
  put_table(d, lists);
  env.slave.read_log.delete();
  run_refs_one(d);
  check_reads(d, "four over four", '{0, -8, 8, 16}, '{1, 1, 1, 1}, '{4}, '{1});
  env.check_counters();
endtask

// Four per list over eight pictures: two passes, each reference still once per stripe
task t_refs_b_eight();
  int lists[4][$];
  wme_desc d;
  refs_bring_up();
  new_gop(48, 64);
  lists[0] = '{0, -8, -16, -24};
  lists[1] = '{8, 16, 24, 32};
  d = refs_job(4, -1, lists);
  d.level_cplus = 1;
  d.frac_enable = 1;
  put_table(d, lists);
  env.slave.read_log.delete();
  run_refs_one(d);
  check_reads(d, "four over eight", '{0, -8, -16, -24, 8, 16, 24, 32}, '{1, 1, 1, 1, 1, 1, 1, 1},
              '{4}, '{2});
  env.check_counters();
endtask

// Lists naming one picture more than once share its window
task t_refs_same_picture();
  int lists[4][$];
  wme_desc d;
  refs_bring_up();
  new_gop(48, 32);
  lists[0] = '{0, 0, -8};
  lists[1] = '{8, 0};
  d = refs_job(4, -1, lists);
  put_table(d, lists);
  env.slave.read_log.delete();
  run_refs_one(d);
  check_reads(d, "one picture twice", '{0, -8, 8}, '{1, 1, 1}, '{4}, '{1});
  // Temporal vectors 48 quarter pels apart put the searches of one window on
  // different centres
  lists[0] = '{0, 8, 8, 8};
  lists[1] = '{8, 0, 0, 0};
  d = refs_job(4, -1, lists);
  d.frac_enable = 1;
  d.pred_enable = 8'h83;
  d.range_x = 24;
  refs_vec_x = -40;
  refs_vec_y = 12;
  refs_step_x = 48;
  refs_step_y = -20;
  put_table(d, lists);
  run_refs_one(d);
  env.check_counters();
endtask

// List 1 longer than list 0: bi-prediction at index 0 only
task t_refs_list1_longer();
  int lists[4][$];
  wme_desc d;
  wme_job_result r;
  refs_bring_up();
  new_gop(48, 32);
  lists[0] = '{0};
  lists[1] = '{8, 16, -8};
  d = refs_job(4, -1, lists);
  d.frac_enable = 1;
  put_table(d, lists);
  run_refs_one(d);
  r = result_at(env.desc_prod - 1);
  for (int i = 1; i <= 2; i++)
  env.check(r.sum_writes.size() == 2 && r.sum_writes[i-1].data[64+:32] == 0, $sformatf(
            "model gives a bi sum to search (1, %0d)", i));
  // The same on picture B of a pair
  lists[2] = '{0, -8};
  lists[3] = '{8, 16, 24};
  d = refs_job(2, 6, lists);
  d.pairing = 1;
  put_table(d, lists);
  run_refs_one(d);
  env.check_counters();
endtask

// The specification's pair (B1, B3) on five references
task t_refs_pair_five(bit pairing);
  int lists[4][$];
  wme_desc d;
  string what;
  refs_bring_up();
  new_gop(48, 64);
  lists[0] = '{0, -8};
  lists[1] = '{2, 4};
  lists[2] = '{2, 0};
  lists[3] = '{4, 8};
  d = refs_job(1, 3, lists);
  d.level_cplus = 1;
  d.pairing = pairing;
  d.frac_enable = 1;
  put_table(d, lists);
  env.slave.read_log.delete();
  run_refs_one(d);
  what = pairing ? "pair on five references, pairing" : "pair on five references, no pairing";
  if (pairing) check_reads(d, what, '{0, 4, 2, -8, 8}, '{2, 2, 1, 1, 1}, '{1, 3}, '{2, 2});
  else check_reads(d, what, '{0, 4, 2, -8, 8}, '{2, 2, 2, 1, 1}, '{1, 3}, '{1, 1});
  env.check_counters();
endtask

// Merged B pictures whose lists pack into one pass and into two
task t_refs_merged_b();
  int lists[4][$];
  wme_desc d;
  refs_bring_up();
  new_gop(48, 64);
  lists[0] = '{0, 8};
  lists[1] = '{8, 0};
  d = refs_job(4, -1, lists);
  d.merged = 1;
  d.range_x = 64;
  d.level_cplus = 1;
  put_table(d, lists);
  env.slave.read_log.delete();
  run_refs_one(d);
  check_reads(d, "merged, one pass", '{0, 8}, '{1, 1}, '{4}, '{1});
  lists[0] = '{0, -8};
  lists[1] = '{8, 16};
  d = refs_job(4, -1, lists);
  d.merged = 1;
  d.range_x = 64;
  d.level_cplus = 1;
  d.frac_enable = 1;
  put_table(d, lists);
  env.slave.read_log.delete();
  run_refs_one(d);
  check_reads(d, "merged, two passes", '{0, -8, 8, 16}, '{1, 1, 1, 1}, '{4}, '{2});
  env.check_counters();
endtask

// Merged pair with pairing clear on eight pictures each: eight passes. The next job
// reads the field of search (0, 0), written in pass 0, and must wait for the rows of
// pass 7.
task t_refs_merged_pair_eight();
  int lists[4][$];
  int consumer_lists[4][$];
  wme_desc jobs[$];
  wme_desc d;
  wme_desc consumer;
  wme_job_result r;
  maddr_t field;
  maddr_t lo;
  longint unsigned ready;
  longint unsigned first_read;
  int rows;
  int found;
  refs_bring_up();
  new_gop(32, 48);
  lists[0] = '{101, 102, 103, 104};
  lists[1] = '{105, 106, 107, 108};
  lists[2] = '{201, 202, 203, 204};
  lists[3] = '{205, 206, 207, 208};
  d = refs_job(100, 200, lists);
  d.merged = 1;
  d.range_x = 32;
  d.pairing = 0;
  d.group = 1;
  put_table(d, lists);
  jobs.push_back(d);
  consumer_lists[0] = '{299};
  consumer = refs_job(300, -1, consumer_lists);
  put_table(consumer, consumer_lists);
  consumer.group = 2;
  consumer.pred_enable = 8'h81;
  consumer.temporal[0] = d.record[0];
  consumer.temporal_prod[0] = 8'hFF;
  consumer.dist_cur[0] = 1;
  consumer.dist_src[0] = 1;
  jobs.push_back(consumer);
  run_refs(jobs);
  r = result_at(env.desc_prod - 2);
  env.check(r.passes.size() == 8, $sformatf("model plans %0d passes, expected 8", r.passes.size()));
  if (r.passes.size() != 8) return;

  // Rows 0 and 1 of every field of the last pass answered before the first source read
  rows = 2;
  ready = 0;
  found = 0;
  foreach (r.passes[7].searches[m]) begin
    lo = r.record_addr(r.passes[7].searches[m], 0);
    foreach (env.slave.write_log[i]) begin
      if (env.slave.write_log[i].addr < lo ||
          env.slave.write_log[i].addr >= lo + maddr_t'(64 * rows * d.blocks_x()))
        continue;
      found++;
      if (env.slave.write_log[i].b_cycle > ready) ready = env.slave.write_log[i].b_cycle;
    end
  end
  env.check(found == rows * d.blocks_x() * r.passes[7].searches.size(), $sformatf(
            "%0d record writes of the top rows of pass 7 seen", found));
  field = maddr_t'(d.record[0]) << 6;
  first_read = 0;
  foreach (env.slave.read_log[i])
  if (env.slave.read_log[i].addr >= field &&
      env.slave.read_log[i].addr < field + maddr_t'(64 * d.blocks_x() * d.blocks_y()) &&
      (first_read == 0 || env.slave.read_log[i].ar_cycle < first_read))
    first_read = env.slave.read_log[i].ar_cycle;
  env.check(first_read != 0, "the consumer never read its source field");
  env.check(first_read > ready, $sformatf(
            "source read at cycle %0d, before the last pass's rows were answered at %0d",
            first_read, ready));
endtask

// Merged pairs with pairing clear and distinct pictures: each index group of a picture
// fills a pass, so picture A takes one pass per reference of its lists and B likewise
task t_refs_pass_counts();
  int counts[5][2] = '{'{1, 2}, '{2, 2}, '{3, 2}, '{3, 3}, '{4, 3}};
  int lists[4][$];
  wme_desc jobs[$];
  wme_desc d;
  refs_bring_up();
  new_gop(32, 32);
  for (int k = 0; k < 5; k++) begin
    foreach (lists[s]) lists[s].delete();
    for (int s = 0; s < 4; s++)
    for (int i = 0; i < counts[k][s/2]; i++) lists[s].push_back(100 * (s + 1) + 10 * k + i);
    d = refs_job(20 + k, 40 + k, lists);
    d.merged = 1;
    d.range_x = 24;
    d.frac_enable = k % 2;
    put_table(d, lists);
    jobs.push_back(d);
  end
  run_refs(jobs);
  for (int k = 0; k < 5; k++)
  env.check(result_at(env.desc_prod - 5 + k).passes.size() == counts[k][0] + counts[k][1],
            $sformatf("job %0d: model plans %0d passes, expected %0d", k,
                      result_at(env.desc_prod - 5 + k).passes.size(), counts[k][0] + counts[k][1]));
  env.check_counters();
endtask

// Aggregation on the four-over-four B picture: four searches a pass, two passes on the
// same four references
task t_refs_agg_passes();
  int lists[4][$];
  wme_desc d;
  refs_bring_up();
  new_gop(64, 64);
  lists[0] = '{0, -8, 8, 16};
  lists[1] = '{8, 16, 0, -8};
  d = refs_job(4, -1, lists);
  d.level_cplus = 1;
  d.aggregate = 1;
  d.refine_x = 3;
  d.refine_y = 3;
  put_table(d, lists);
  env.slave.read_log.delete();
  run_refs_one(d);
  check_reads(d, "aggregate, four over four", '{0, -8, 8, 16}, '{2, 2, 2, 2}, '{4}, '{2});
  env.check_counters();
endtask

// 10-bit pictures
task t_refs_depth10();
  int lists[4][$];
  wme_desc d;
  refs_bring_up();
  new_gop(48, 32, 1);
  lists[0] = '{0, -8, 8};
  lists[1] = '{8, 16};
  d = refs_job(4, -1, lists);
  d.frac_enable = 1;
  d.pred_enable = 8'h81;
  refs_vec_x = 5;
  refs_vec_y = -2;
  put_table(d, lists);
  run_refs_one(d);
  lists[0] = '{0, -4};
  lists[1] = '{8, 0};
  lists[2] = '{0, 8};
  lists[3] = '{8, 4};
  d = refs_job(2, 6, lists);
  d.pairing = 1;
  d.level_cplus = 1;
  d.pred_enable = 8'h83;
  refs_vec_x = 30;
  refs_step_x = -52;
  refs_step_y = 18;
  put_table(d, lists);
  run_refs_one(d);
  env.check_counters();
endtask

// The same lists with fractional search off and on
task t_refs_frac();
  int lists[4][$];
  wme_desc d;
  refs_bring_up();
  new_gop(48, 32);
  lists[0] = '{0, -8, -16};
  lists[1] = '{8, 16};
  for (int frac = 0; frac < 2; frac++) begin
    d = refs_job(4, -1, lists);
    d.frac_enable = frac;
    d.pred_enable = 8'h83;
    refs_vec_x = 7 - 6 * frac;
    refs_vec_y = -3;
    put_table(d, lists);
    run_refs_one(d);
  end
  env.check_counters();
endtask

// Abort

// Each entry holds its pattern or its expected sums, all eight bytes together, and no
// entry of a pass holds sums while one of an earlier pass holds the pattern
function void check_aborted_table(wme_job_result r, string what);
  int oldest_pattern;
  int newest_sums;
  int written;
  bit [31:0] cost;
  bit [31:0] bi;
  maddr_t entry;
  oldest_pattern = 99;
  newest_sums = -1;
  written = 0;
  foreach (r.sum_writes[i]) begin
    entry = r.sum_writes[i].addr - 16;
    cost = env.mem.read32(entry + 20);
    bi = env.mem.read32(entry + 24);
    for (int word = 0; word < 8; word++)
    if (word != 5 && word != 6)
      env.check(env.mem.read32(entry + maddr_t'(4 * word)) ==
                    env.model.mem.read32(entry + maddr_t'(4 * word)), $sformatf(
                "%s: entry %0d word %0d changed", what, r.sum_writes[i].entry, word));
    if (cost == SumPattern && bi == BiPattern) begin
      if (r.sum_writes[i].pass < oldest_pattern) oldest_pattern = r.sum_writes[i].pass;
    end else if (cost == r.sum_writes[i].data[32+:32] && bi == r.sum_writes[i].data[64+:32]) begin
      written++;
      if (r.sum_writes[i].pass > newest_sums) newest_sums = r.sum_writes[i].pass;
    end else begin
      env.check(0, $sformatf("%s: entry %0d holds %h %h, neither its pattern nor its sums %h %h",
                             what, r.sum_writes[i].entry, cost, bi,
                             r.sum_writes[i].data[32+:32], r.sum_writes[i].data[64+:32]));
    end
  end
  env.check(newest_sums <= oldest_pattern, $sformatf(
            "%s: sums of pass %0d written while an entry of pass %0d holds its pattern", what,
            newest_sums, oldest_pattern));
  $display("%s: %0d of %0d entries hold their sums", what, written, r.sum_writes.size());
endfunction

task wait_aw_in(maddr_t lo, maddr_t hi, longint unsigned limit, output bit seen);
  longint unsigned start;
  start = vif.cycle;
  seen = 0;
  while (!seen && vif.cycle - start < limit) begin
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1 && vif.mem_req.aw_valid && vif.mem_rsp.aw_ready &&
        maddr_t'(vif.mem_req.aw.addr) >= lo && maddr_t'(vif.mem_req.aw.addr) <= hi)
      seen = 1;
  end
endtask

// Abort at the first record write of pass 1, or at the first sum write, then the job
// runs again from DESC_CONS
task t_refs_abort(bit at_sums);
  int lists[4][$];
  wme_desc d;
  wme_job_result r;
  bit [31:0] value;
  bit [31:0] cons;
  bit seen;
  maddr_t lo;
  maddr_t hi;
  int first;
  int ok_start;
  string what;
  refs_bring_up();
  env.sb.ignore_unknown = 1;
  new_gop(64, 32);
  if (at_sums) begin
    lists[0] = '{0, -8, 8, 16};
    lists[1] = '{8, 16, 0, -8};
  end else begin
    lists[0] = '{0, -8, -16, -24};
    lists[1] = '{8, 16, 24, 32};
  end
  d = refs_job(4, -1, lists);
  d.frac_enable = 1;
  put_table(d, lists);
  first = env.desc_prod;
  ok_start = env.sb.completions_ok;
  env.submit_one(d);
  r = result_at(first);
  what = at_sums ? "abort during the sum writes" : "abort in pass 1";
  if (at_sums) begin
    lo = entry_at(d, 0);
    hi = entry_at(d, d.table_entries()) - 1;
  end else begin
    // Search (0, 2) runs in pass 1
    lo = r.record_addr(8, 0);
    hi = r.record_addr(8, r.bw * r.bh) - 1;
    env.check(r.search[8].pass == 1, "model does not run search (0, 2) in pass 1");
  end
  wait_aw_in(lo, hi, 100000, seen);
  env.check(seen, {what, ": the write it waits for never came"});
  // W is held during the sum writes, so the job cannot complete before the abort lands
  if (at_sums) env.slave.w_stall = 1;
  env.write_reg(RegCtrl, CtrlAbort);
  env.wait_cycles(50);
  env.slave.w_stall = 0;
  env.wait_status_clear(StAborting);
  read_irq(value);
  env.check(value[2] == 1'b1, "ABORT_DONE not set");
  env.check(env.slave.outstanding() == 0, "bursts outstanding after the abort");
  env.read_reg(RegDescCons, cons);
  env.write_reg(RegIrqStatus, IrqAbortDone);
  if (env.sb.completions_ok != ok_start) begin
    // Nothing is left to run again
    env.check(0, {what, ": the job completed before the abort"});
    env.sb.ignore_unknown = 0;
    env.enable();
  end else begin
    env.check(int'(cons) == env.model.ring(first), $sformatf(
              "DESC_CONS %0d after the abort", cons));
    check_aborted_table(r, what);

    // The job runs again and reads its table again
    env.sb.flush();
    env.sb.ignore_unknown = 0;
    env.slave.read_log.delete();
    env.model.run(int'(cons), 1);
    env.sb.expect_jobs(int'(cons), 1);
    env.enable();
    env.wait_completions(ok_start + 1);
    env.check_table_reads(env.model.ring(first), d.search_table, d.table_entries(), 1);
  end
  d = refs_job(4, -1, lists);
  put_table(d, lists);
  run_refs_one(d);
endtask

// Errors

// Read error on a reference that only pass 1 names, then a normal job
task t_refs_read_error();
  int lists[4][$];
  wme_desc jobs[$];
  wme_desc d;
  wme_range range;
  refs_bring_up();
  new_gop(48, 32);
  lists[0] = '{0, -8, -16, -24};
  lists[1] = '{8, 16, 24, 32};
  d = refs_job(4, -1, lists);
  put_table(d, lists);
  range = new();
  range.resp = RespSlvErr;
  range.lo = (maddr_t'(pic(-16)) << 6) + 64;
  range.hi = range.lo + 63;
  env.slave.read_errors.push_back(range);
  env.model.injected[env.desc_prod] = StatusReadError;
  jobs.push_back(d);
  lists[0] = '{0, -4};
  lists[1] = '{8, 12};
  d = refs_job(4, -1, lists);
  put_table(d, lists);
  jobs.push_back(d);
  run_refs(jobs);
  env.check(result_at(env.desc_prod - 2).search[8].pass == 1,
            "model does not run the failing reference in pass 1");
endtask

// SLVERR on a sum write: write error, and the consumer of the job reports source failed
task t_refs_sum_write_error();
  int lists[4][$];
  int plain[4][$];
  wme_desc jobs[$];
  wme_desc d;
  wme_desc consumer;
  wme_range range;
  wme_job_result r;
  refs_bring_up();
  new_gop(48, 32);
  lists[0] = '{0, -8};
  lists[1] = '{8, 16};
  d = refs_job(4, -1, lists);
  put_table(d, lists);
  range = new();
  range.resp = RespSlvErr;
  range.lo = entry_at(d, 1) + 16;
  range.hi = range.lo + 15;
  env.slave.write_errors.push_back(range);
  env.model.injected[env.desc_prod] = StatusWriteError;
  jobs.push_back(d);
  plain[0] = '{2};
  consumer = refs_job(3, -1, plain);
  put_table(consumer, plain);
  consumer.pred_enable = 8'h81;
  consumer.temporal[0] = d.record[0];
  consumer.temporal_prod[0] = 8'hFF;
  consumer.group = 1;
  jobs.push_back(consumer);
  jobs.push_back(refs_job(5, -1, plain));
  put_table(jobs[2], plain);
  run_refs(jobs);
  r = result_at(env.desc_prod - 2);
  env.check((r.status & StatusSourceFailed) != 0, "model does not fail the consumer's source");
  env.check(entry_word(d, 1, 5) == SumPattern && entry_word(d, 1, 6) == BiPattern,
            "entry 1 changed by a sum write that had SLVERR");
endtask

// Table read error: a fault, the job never runs; after INIT it runs from entry zero
task t_refs_table_error();
  int lists[4][$];
  wme_desc d;
  wme_range range;
  maddr_t where;
  bit [31:0] value;
  int records;
  refs_bring_up();
  env.sb.ignore_unknown = 1;
  new_gop(48, 32);
  lists[0] = '{0, -8, -16};
  lists[1] = '{8, 16, 24};
  d = refs_job(4, -1, lists);
  put_table(d, lists);
  range = new();
  range.resp = RespSlvErr;
  where = entry_at(d, 2);
  range.lo = where;
  range.hi = where + 63;
  env.slave.read_errors.push_back(range);
  env.submit_one(d);
  env.wait_status_set(StHalted, 50000);
  read_irq(value);
  env.check(value[3], "FAULT interrupt not set");
  read_expect(RegFaultStatus, 32'h00000009, "FAULT_STATUS");
  read_expect(RegFaultAddrLo, where[31:0], "FAULT_ADDR_LO");
  read_expect(RegFaultAddrHi, {24'd0, where[39:32]}, "FAULT_ADDR_HI");
  read_expect(RegCmplProd, 0, "CMPL_PROD after the fault");
  read_expect(RegDescCons, 0, "DESC_CONS after the fault");

  // Recovery as the specification gives it: abort, then INIT
  env.wait_cycles(2000);
  env.write_reg(RegCtrl, CtrlAbort);
  env.wait_status_clear(StAborting);
  env.write_reg(RegIrqStatus, IrqAbortDone);
  env.wait_status_clear(StBusy);
  env.check(env.sb.completions_ok == 0, "completion written after a fault");
  records = 0;
  foreach (env.slave.write_log[i])
  if (!env.sb.in_cmpl_ring(env.slave.write_log[i].addr)) records++;
  env.check(records == 0, $sformatf("%0d writes by a job whose table read failed", records));
  env.slave.read_errors.delete();
  env.write_reg(RegCtrl, 0);
  env.write_reg(RegCtrl, CtrlInit);
  read_expect(RegStatus, 0, "STATUS after INIT");
  read_expect(RegFaultStatus, 0, "FAULT_STATUS after INIT");
  env.write_reg(RegIrqStatus, IrqFault);
  env.sb.flush();
  env.slave.read_log.delete();
  env.model.run(0, 1);
  env.sb.expect_jobs(0, 1);
  env.sb.ignore_unknown = 0;
  records = env.sb.completions_ok;
  env.enable();
  env.wait_completions(records + 1);
  env.check_table_reads(0, d.search_table, d.table_entries(), 1);
endtask

// Validation

task refs_expect_reason(int reason, string what);
  wme_job_result r;
  r = result_at(env.desc_prod - 2);
  env.check(r.reason == reason, $sformatf("%s: model gives reason %0d, expected %0d", what,
                                          r.reason, reason));
endtask

// Each rule of further references on a bad job, each followed by a good one. The first
// names table address 0, where a read would fault.
task t_refs_validation();
  int lists[4][$];
  int good[4][$];
  wme_desc jobs[$];
  wme_desc d;
  wme_range range;
  refs_bring_up();
  range = new();
  range.resp = RespDecErr;
  range.lo = 0;
  range.hi = 4095;
  env.slave.read_errors.push_back(range);
  new_gop(32, 32);
  good[0] = '{0, -4};
  good[1] = '{4, 8};
  for (int rule = 0; rule < 7; rule++) begin
    jobs.delete();
    foreach (lists[s]) lists[s].delete();
    case (rule)
      // Reason 15, three ways; none reads the table
      0: begin
        lists[0] = '{0};
        d = refs_job(2, -1, lists);
        put_table(d, lists);
        d.more_refs[1] = 1;
      end
      1: begin
        lists[0] = '{0, 4};
        d = refs_job(2, -1, lists);
        put_table(d, lists);
        d.more_refs[2] = 1;
      end
      2: begin
        lists[0] = '{0};
        lists[2] = '{4, 8};
        d = refs_job(2, 6, lists);
        put_table(d, lists);
        d.more_refs[3] = 1;
      end
      // Reason 6: a merged pair whose index group 1 names three pictures
      3: begin
        lists[0] = '{0, -8};
        lists[1] = '{8, 16};
        lists[2] = '{0, -8};
        lists[3] = '{8, 24};
        d = refs_job(2, 6, lists);
        d.merged = 1;
        d.pairing = 1;
        d.range_x = 64;
        put_table(d, lists);
      end
      // Reasons 11, 12 and 10 from entry 1, search (1, 1)
      4, 5, 6: begin
        lists[0] = '{0, -4};
        lists[1] = '{4, 8};
        d = refs_job(2, -1, lists);
        d.pred_enable = 8'h81;
        put_table(d, lists);
        if (rule == 4) set_entry_word(d, 1, 4, entry_word(d, 1, 4) & 32'hFFC0_FFFF);
        if (rule == 5)
          set_entry_word(d, 1, 4, (entry_word(d, 1, 4) & 32'hFFFF_00FF) | 32'h0000_0400);
        if (rule == 6) set_entry_word(d, 1, 3, d.record[0]);
      end
      default: ;
    endcase
    jobs.push_back(d);
    d = refs_job(2, -1, good);
    put_table(d, good);
    jobs.push_back(d);
    run_refs(jobs);
    case (rule)
      0, 1, 2: refs_expect_reason(15, $sformatf("further references, case %0d", rule));
      3: refs_expect_reason(6, "merged index group on three pictures");
      4: refs_expect_reason(11, "distance of a table search");
      5: refs_expect_reason(12, "producer of a table search");
      6: refs_expect_reason(10, "own field of a table search");
      default: ;
    endcase
  end
endtask

// Jobs with and without further references behind one doorbell. Jobs without them
// carry a table address that must never be read.
task t_refs_mixed();
  int lists[4][$];
  int single[4][$];
  int pair_single[4][$];
  wme_desc jobs[$];
  wme_desc d;
  refs_bring_up();
  new_gop(48, 32);
  single[0] = '{0};
  single[1] = '{8};
  pair_single[0] = '{0};
  pair_single[2] = '{4};
  pair_single[3] = '{8};
  lists[0] = '{0, -4, -8};
  lists[1] = '{8, 12};
  for (int k = 0; k < 6; k++) begin
    case (k % 3)
      0: begin
        d = refs_job(2, -1, single);
        put_table(d, single);
        d.search_table = env.alloc(64 * 6);
        for (int word = 0; word < 48; word++)
        env.sw_write32((maddr_t'(d.search_table) << 6) + maddr_t'(4 * word),
                       32'h1111_1111 * (word % 7 + 1));
      end
      1: begin
        d = refs_job(4, -1, lists);
        d.level_cplus = k > 3;
        put_table(d, lists);
      end
      default: begin
        d = refs_job(2, 6, pair_single);
        d.pairing = 1;
        put_table(d, pair_single);
        d.search_table = env.alloc(64);
      end
    endcase
    d.frac_enable = k % 2;
    jobs.push_back(d);
  end
  run_refs(jobs);
  env.check_counters();
endtask

// Constrained-random jobs with further references over a small GOP, so that lists
// share pictures
task t_refs_random(int count);
  int lists[4][$];
  int times[8] = '{-16, -8, -4, 0, 4, 8, 12, 16};
  int sizes[4][2] = '{'{32, 32}, '{48, 32}, '{32, 48}, '{40, 24}};
  wme_desc d;
  int shape;
  int cur;
  int entries;
  refs_bring_up();
  for (int k = 0; k < count; k++) begin
    shape = $urandom_range(0, 3);
    if (k % 3 == 0) new_gop(sizes[shape][0], sizes[shape][1], $urandom_range(0, 3) == 0);
    foreach (lists[s]) lists[s].delete();
    cur = $urandom_range(0, 1) ? 2 : 6;
    lists[0].push_back(times[$urandom_range(0, 7)]);
    if ($urandom_range(0, 2) != 0) lists[1].push_back(times[$urandom_range(0, 7)]);
    if ($urandom_range(0, 1)) begin
      lists[2].push_back(times[$urandom_range(0, 7)]);
      if ($urandom_range(0, 1)) lists[3].push_back(times[$urandom_range(0, 7)]);
    end
    entries = 0;
    for (int s = 0; s < 4; s++) begin
      int more;
      if (lists[s].size() == 0) continue;
      more = $urandom_range(0, 3);
      if (entries + more > 6) more = 0;
      for (int i = 0; i < more; i++) lists[s].push_back(times[$urandom_range(0, 7)]);
      entries += more;
    end
    d = refs_job(cur, lists[2].size() > 0 ? cur + 1 : -1, lists);
    d.frac_enable = $urandom_range(0, 1);
    d.level_cplus = $urandom_range(0, 1);
    d.pairing = d.pair && $urandom_range(0, 1);
    d.merged = $urandom_range(0, 3) == 0;
    if (d.merged) d.range_x = $urandom_range(16, 64);
    else d.range_x = $urandom_range(4, 24);
    d.range_y = $urandom_range(2, 12);
    d.refine_x = $urandom_range(0, 3);
    d.refine_y = $urandom_range(0, 3);
    if (d.refine_x > d.range_x) d.refine_x = d.range_x;
    if (d.refine_y > d.range_y) d.refine_y = d.range_y;
    d.aggregate = d.level_cplus && $urandom_range(0, 2) == 0;
    d.lambda = $urandom_range(0, 600);
    d.pred_enable = 8'($urandom_range(0, 3)) | ($urandom_range(0, 1) ? 8'h80 : 8'h00);
    refs_vec_x = $urandom_range(0, 40) - 20;
    refs_vec_y = $urandom_range(0, 20) - 10;
    refs_step_x = $urandom_range(0, 128) - 64;
    refs_step_y = $urandom_range(0, 64) - 32;
    put_table(d, lists);
    env.slave.ar_ready_pct = $urandom_range(40, 100);
    env.slave.aw_ready_pct = $urandom_range(40, 100);
    env.slave.w_ready_pct = $urandom_range(40, 100);
    env.slave.read_latency = $urandom_range(20, 300);
    run_refs_one(d);
  end
  env.check_counters();
endtask

task run_refs_tests(string name, output bit found);
  int count;
  found = 1;
  case (name)
    "refs_p_four": t_refs_p_four();
    "refs_b_two": t_refs_b_two();
    "refs_b_four": t_refs_b_four();
    "refs_b_eight": t_refs_b_eight();
    "refs_same_picture": t_refs_same_picture();
    "refs_list1_longer": t_refs_list1_longer();
    "refs_pair_five": t_refs_pair_five(1);
    "refs_pair_five_unpaired": t_refs_pair_five(0);
    "refs_merged_b": t_refs_merged_b();
    "refs_merged_pair_eight": t_refs_merged_pair_eight();
    "refs_agg_passes": t_refs_agg_passes();
    "refs_pass_counts": t_refs_pass_counts();
    "refs_depth10": t_refs_depth10();
    "refs_frac": t_refs_frac();
    "refs_abort_pass": t_refs_abort(0);
    "refs_abort_sums": t_refs_abort(1);
    "refs_read_error": t_refs_read_error();
    "refs_sum_write_error": t_refs_sum_write_error();
    "refs_table_error": t_refs_table_error();
    "refs_validation": t_refs_validation();
    "refs_mixed": t_refs_mixed();
    "refs_random": begin
      if (!$value$plusargs("jobs=%d", count)) count = 6;
      t_refs_random(count);
    end
    default: found = 0;
  endcase
endtask
