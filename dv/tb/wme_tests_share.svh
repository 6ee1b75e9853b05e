// Windows shared by three to eight searches of one reference

localparam int ShareTime = 0;

// Centres in pixels that the searches on the shared picture are steered to, one row
// per stripe and one entry per search in search order
int share_x[4][$];
int share_y[4][$];
// Stripes whose sum is a nonzero multiple of 16 n (x) or 4 n (y)
int share_exact;

function longint share_floor(longint value, longint divisor);
  return longint'($floor(real'(value) / real'(divisor)));
endfunction

function longint share_ceil(longint value, longint divisor);
  return longint'($ceil(real'(value) / real'(divisor)));
endfunction

function int share_rows(wme_desc d);
  return d.level_cplus ? 2 : 1;
endfunction

// Temporal field of one search, its vector (4 x, 4 y) constant over each stripe
function bit [31:0] share_field(wme_desc d, int member, int sign);
  bit [31:0] field;
  int t;
  int vx;
  int vy;
  field = env.alloc(64 * d.blocks_x() * d.blocks_y());
  for (int by = 0; by < d.blocks_y(); by++) begin
    t = by / share_rows(d);
    vx = 4 * sign * share_x[t][member];
    vy = 4 * sign * share_y[t][member];
    for (int bx = 0; bx < d.blocks_x(); bx++)
    env.sw_write32((maddr_t'(field) << 6) + maddr_t'(64 * (by * d.blocks_x() + bx)),
                   {vy[15:0], vx[15:0]});
  end
  return field;
endfunction

// Clamped centre of a search in stripe t when every block there has the primary
// predictor (qx, qy), worked out again from the Window centre section
function void share_own_centre(wme_desc d, int t, longint qx, longint qy, output longint cx,
                               output longint cy);
  int r0;
  int nrows;
  int blocks;
  int y0;
  int h;
  longint recip;
  longint ax;
  longint ay;
  r0 = share_rows(d) * t;
  nrows = d.blocks_y() - r0 < share_rows(d) ? d.blocks_y() - r0 : share_rows(d);
  blocks = d.blocks_x() * nrows;
  y0 = 16 * r0;
  h = 16 * nrows;
  recip = (longint'(1) << 24) / blocks;
  ax = share_floor(qx * blocks * recip, longint'(1) << 24);
  ay = share_floor(qy * blocks * recip, longint'(1) << 24);
  cx = 16 * share_floor(ax + 32, 64);
  cy = 4 * share_floor(ay + 8, 16);
  cx = clamp(cx, 16 * share_ceil(-d.range_x - 15, 16),
             16 * share_floor(d.width - 1 - 16 * (d.blocks_x() - 1) + d.range_x, 16));
  cy = clamp(cy, 4 * share_ceil(-(y0 + h + d.range_y - 1), 4),
             4 * share_floor(d.height - 1 - y0 + d.range_y, 4));
endfunction

// One job whose searches on picture ShareTime take the centres of share_x and share_y
// (negated with sign -1). Checks the stripe centres the model used and the tile rows
// of the shared picture read in each stripe, which follow the shared centre in y.
task share_job(int cur_b, int lists[4][$], bit cplus, bit merged, bit frac, int sign,
               string what);
  wme_desc d;
  wme_job_result r;
  int members[$];
  int stripes;
  int n;
  int negative_x;
  int negative_y;
  int positive;
  int shared_windows;
  int y0;
  int h;
  int row_lo;
  int row_hi;
  int tile_rows;
  int expected[];
  longint cx;
  longint cy;
  longint sx;
  longint sy;
  longint centre_x[];
  longint centre_y[];
  bit [31:0] field;
  bit sized;

  // Job and its fields
  d = refs_job(cur_b >= 0 ? 2 : 4, cur_b, lists);
  d.level_cplus = cplus;
  d.merged = merged;
  d.pairing = d.pair;
  d.frac_enable = frac;
  d.range_x = merged ? 40 : 24;
  d.range_y = 8;
  d.refine_x = 2;
  d.refine_y = 2;
  d.pred_enable = 8'h82;
  refs_vec_x = 0;
  refs_vec_y = 0;
  refs_step_x = 4;
  refs_step_y = -2;
  put_table(d, lists);
  for (int i = 0; i < 4; i++)
  for (int s = 0; s < 4; s++) begin
    if (i >= lists[s].size() || lists[s][i] != ShareTime) continue;
    field = share_field(d, members.size(), sign);
    if (i == 0) d.temporal[s] = field;
    else set_entry_word(d, d.entry_of(s, i), 3, field);
    members.push_back(4 * i + s);
  end
  n = members.size();
  stripes = (d.blocks_y() + share_rows(d) - 1) / share_rows(d);
  sized = 1;
  for (int t = 0; t < stripes; t++) sized &= share_x[t].size() == n && share_y[t].size() == n;
  env.check(sized, $sformatf("%s: the centre table does not fit %0d searches in %0d stripes",
                             what, n, stripes));
  if (!sized) return;

  // Expected centre of each stripe
  centre_x = new[stripes];
  centre_y = new[stripes];
  negative_x = 0;
  negative_y = 0;
  positive = 0;
  for (int t = 0; t < stripes; t++) begin
    sx = 0;
    sy = 0;
    foreach (members[m]) begin
      share_own_centre(d, t, 4 * sign * share_x[t][m], 4 * sign * share_y[t][m], cx, cy);
      sx += cx;
      sy += cy;
    end
    centre_x[t] = 16 * share_floor(sx, 16 * n);
    centre_y[t] = 4 * share_floor(sy, 4 * n);
    if (sx < 0 && sx % (16 * n) != 0) negative_x++;
    if (sy < 0 && sy % (4 * n) != 0) negative_y++;
    if (sx > 0 && sx % (16 * n) != 0) positive++;
    if (sy > 0 && sy % (4 * n) != 0) positive++;
    if (sx != 0 && sx % (16 * n) == 0) share_exact++;
    if (sy != 0 && sy % (4 * n) == 0) share_exact++;
    $display("%s: stripe %0d, %0d searches, sums %0d and %0d, centre (%0d, %0d)", what, t, n, sx,
             sy, centre_x[t], centre_y[t]);
  end
  env.check(negative_x > 0 && negative_y > 0 && positive > 0, $sformatf(
            "%s: negative sums off a multiple of n in %0d stripes (x) and %0d (y), positive in %0d",
            what, negative_x, negative_y, positive));

  env.slave.read_log.delete();
  run_refs_one(d);
  r = result_at(env.desc_prod - 1);

  // The model's plan and centres
  shared_windows = 0;
  foreach (r.passes[p])
  foreach (r.passes[p].windows[w])
  if (r.passes[p].windows[w].ref_pic == pic(ShareTime)) begin
    shared_windows++;
    env.check(r.passes[p].windows[w].searches.size() == n, $sformatf(
              "%s: model shares the window among %0d searches, expected %0d", what,
              r.passes[p].windows[w].searches.size(), n));
  end
  env.check(shared_windows == 1, $sformatf("%s: model has %0d windows on the shared picture",
                                           what, shared_windows));
  foreach (members[m])
  for (int by = 0; by < d.blocks_y(); by++)
  env.check(r.search[members[m]].cx[by] == centre_x[by/share_rows(d)] &&
                r.search[members[m]].cy[by] == centre_y[by/share_rows(d)], $sformatf(
            "%s: model centres search (%0d, %0d) of block row %0d at (%0d, %0d), expected (%0d, %0d)",
            what, members[m] % 4, members[m] / 4, by, r.search[members[m]].cx[by],
            r.search[members[m]].cy[by], centre_x[by/share_rows(d)], centre_y[by/share_rows(d)]));

  // Tile rows of the shared window, once per stripe
  tile_rows = (d.height + 3) / 4;
  expected = new[tile_rows];
  foreach (expected[row]) expected[row] = 0;
  for (int t = 0; t < stripes; t++) begin
    y0 = 16 * share_rows(d) * t;
    h = 16 * (d.blocks_y() - share_rows(d) * t < share_rows(d) ?
              d.blocks_y() - share_rows(d) * t : share_rows(d));
    row_lo = int'(share_floor(y0 + centre_y[t] - d.range_y, 4));
    row_hi = int'(share_floor(y0 + h + centre_y[t] + d.range_y - 1, 4));
    for (int row = row_lo < 0 ? 0 : row_lo; row <= row_hi && row < tile_rows; row++)
    expected[row]++;
  end
  env.check(tile_mismatches(ShareTime, expected, what) == 0, $sformatf(
            "%s: shared picture read other than at the expected centres", what));
endtask

// Two jobs per count, the second with every centre negated. Level C jobs have four
// stripes: negative and positive sums off a multiple of n, then exact multiples.
task t_refs_share(int searches);
  int lists[4][$];
  refs_bring_up();
  new_gop(64, 64);
  share_exact = 0;
  case (searches)
    3: begin
      share_x = '{'{-32, 0, 16}, '{32, 16, -16}, '{-32, -16, 0}, '{32, 32, -16}};
      share_y = '{'{-8, 4, 0}, '{8, 12, -4}, '{-8, -4, 0}, '{12, 8, -8}};
      lists[0] = '{0, 0, 0};
      share_job(-1, lists, 0, 0, 0, 1, "three, P picture");
      foreach (lists[s]) lists[s].delete();
      lists[0] = '{0};
      lists[2] = '{0, 0};
      share_job(6, lists, 1, 0, 1, -1, "three, pair");
    end
    5: begin
      // -40 clamps to the top of the first stripe
      share_x = '{'{-32, -16, 0, 16, 0}, '{32, 16, 0, -16, 32}, '{-32, -16, -16, 0, -16},
                  '{32, 16, 16, 0, 16}};
      share_y = '{'{-40, 4, 8, 4, -4}, '{12, 8, -4, 0, 8}, '{-8, -4, -4, 0, -4},
                  '{8, 4, 4, 0, 4}};
      lists[0] = '{0, 0, 0};
      lists[1] = '{0, 0};
      share_job(-1, lists, 1, 0, 0, 1, "five, B picture");
      foreach (lists[s]) lists[s].delete();
      lists[0] = '{0, 0};
      lists[1] = '{8};
      lists[2] = '{0, 0, 0};
      share_job(6, lists, 0, 1, 1, -1, "five, merged pair");
    end
    6: begin
      share_x = '{'{-32, -32, 16, 16, 0, -16}, '{32, 32, -16, 0, 16, -32},
                  '{-32, -16, -16, 0, -32, 0}, '{32, 16, 16, 0, 32, 0}};
      share_y = '{'{-8, -8, 4, 4, 0, 4}, '{12, 12, -8, 4, 0, -4}, '{-8, -4, -4, 0, -8, 0},
                  '{8, 4, 4, 0, 8, 0}};
      lists[0] = '{0, 0, 0};
      lists[2] = '{0, 0, 0};
      share_job(6, lists, 0, 0, 1, 1, "six, pair");
      foreach (lists[s]) lists[s].delete();
      lists[0] = '{0, 0, 0};
      lists[1] = '{0, 0, 0};
      share_job(-1, lists, 1, 1, 0, -1, "six, merged B picture");
    end
    7: begin
      // -48 clamps to the left end at range 24
      share_x = '{'{-48, -16, -16, 0, 16, 16, 0}, '{32, 32, 16, -16, -32, 16, 0},
                  '{-32, -16, -16, -16, 0, -16, -16}, '{32, 16, 16, 16, 0, 16, 16}};
      share_y = '{'{-12, -8, 4, 4, 8, 0, 0}, '{12, 8, 8, 4, -4, -8, 4},
                  '{-8, -4, -4, -4, 0, -4, -4}, '{8, 4, 4, 4, 0, 4, 4}};
      lists[0] = '{0, 0, 0, 0};
      lists[1] = '{0, 0, 0, 8};
      share_job(-1, lists, 0, 0, 0, 1, "seven, B picture");
      foreach (lists[s]) lists[s].delete();
      lists[0] = '{0, 0, 0, 0};
      lists[2] = '{0, 0, 0};
      share_job(6, lists, 1, 0, 1, -1, "seven, pair");
    end
    8: begin
      share_x = '{'{-32, -32, -16, 16, 16, 0, 0, 32}, '{32, 32, 32, 32, 16, 16, 0, -16},
                  '{-32, -32, -16, -16, -16, -16, 0, 0}, '{32, 32, 16, 16, 16, 16, 0, 0}};
      share_y = '{'{-12, -8, -8, 4, 4, 8, 4, 0}, '{12, 12, 8, 8, 4, 0, -4, -4},
                  '{-8, -8, -4, -4, -4, -4, 0, 0}, '{8, 8, 4, 4, 4, 4, 0, 0}};
      lists[0] = '{0, 0, 0, 0};
      lists[1] = '{0, 0, 0, 0};
      share_job(-1, lists, 1, 0, 1, 1, "eight, B picture");
      foreach (lists[s]) lists[s].delete();
      lists[0] = '{0, 0};
      lists[1] = '{0, 0};
      lists[2] = '{0, 0};
      lists[3] = '{0, 0};
      share_job(6, lists, 0, 1, 0, -1, "eight, merged pair");
    end
    default: env.check(0, $sformatf("no shared-window jobs for %0d searches", searches));
  endcase
  env.check(share_exact > 0, "no stripe sum is an exact multiple of n");
  env.check_counters();
endtask

task run_share(string name, output bit found);
  int searches;
  found = name == "refs_share";
  if (!found) return;
  if (!$value$plusargs("searches=%d", searches)) searches = 3;
  t_refs_share(searches);
endtask
