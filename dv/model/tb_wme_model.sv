// Self-test of the reference model on hand-worked cases
module tb_wme_model;
  import wme_model_pkg::*;

  int passed;
  int failed;
  wme_model model;
  byte unsigned texture[];

  // Checks
  function automatic void check(string what, longint seen, longint expected);
    if (seen == expected) begin
      passed++;
    end else begin
      failed++;
      $error("%s: expected %0d, seen %0d", what, expected, seen);
    end
  endfunction

  function automatic maddr_t pixel_addr(bit [31:0] base, int stride, int x, int y);
    return (maddr_t'(base) << 6) + maddr_t'((y / 4) * stride * 64 + (x / 16) * 64 + (y % 4) * 16
                                            + (x % 16));
  endfunction

  // Random texture, replicated at the edges
  function automatic int tex(int w, int h, int x, int y);
    if (x < 0) x = 0;
    if (x > w - 1) x = w - 1;
    if (y < 0) y = 0;
    if (y > h - 1) y = h - 1;
    return int'(texture[y*w+x]);
  endfunction

  function automatic void make_texture(int w, int h);
    texture = new[w * h];
    foreach (texture[i]) texture[i] = byte'($urandom_range(0, 255));
  endfunction

  function automatic void write_texture(bit [31:0] base, int stride, int w, int h);
    for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++) model.mem.write8(pixel_addr(base, stride, x, y), texture[y*w+x]);
  endfunction

  function automatic void write_flat(bit [31:0] base, int stride, int w, int h, int value);
    for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++) model.mem.write8(pixel_addr(base, stride, x, y), byte'(value));
  endfunction

  // Ten-bit samples: bits 9:2 in the tile format, bits 1:0 in 16 by 16 tiles after it
  function automatic maddr_t low_addr(bit [31:0] base, int stride, int h, int x, int y);
    maddr_t plane;
    plane = (maddr_t'(base) + maddr_t'(stride) * maddr_t'((h + 3) / 4)) << 6;
    return plane + maddr_t'((y / 16) * stride * 64 + (x / 16) * 64 + ((y % 16) / 4) * 16 +
                            (y % 4) * 4 + (x % 16) / 4);
  endfunction

  function automatic void write_sample10(bit [31:0] base, int stride, int h, int x, int y,
                                         int value);
    byte unsigned low;
    maddr_t where;
    model.mem.write8(pixel_addr(base, stride, x, y), byte'(value >> 2));
    where = low_addr(base, stride, h, x, y);
    low = model.mem.read8(where);
    low[2*(x%4)+:2] = 2'(value);
    model.mem.write8(where, low);
  endfunction

  function automatic void write_flat10(bit [31:0] base, int stride, int w, int h, int value);
    for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++) write_sample10(base, stride, h, x, y, value);
  endfunction

  function automatic void write_vector(bit [31:0] field, int block, int vx, int vy);
    model.mem.write32((maddr_t'(field) << 6) + maddr_t'(block) * 64, {vy[15:0], vx[15:0]});
  endfunction

  // Descriptor at ring entry index
  function automatic void put_desc(int index, wme_desc d);
    bit [31:0] w[32];
    d.pack(w);
    for (int i = 0; i < 32; i++)
    model.mem.write32(model.desc_base + maddr_t'(index) * 128 + 4 * i, w[i]);
  endfunction

  function automatic wme_desc base_desc(int w, int h);
    wme_desc d;
    d = new();
    d.width = w;
    d.height = h;
    d.stride = (w + 15) / 16;
    d.refs_a = 1;
    d.range_x = 8;
    d.range_y = 8;
    d.refine_x = 8;
    d.refine_y = 8;
    d.lambda = 16;
    d.pred_enable = 8'h01;
    d.cur_a = 32'h1000;
    d.ref_pic[0] = 32'h2000;
    d.ref_pic[1] = 32'h3000;
    d.record[0] = 32'h4000;
    d.record[1] = 32'h4100;
    d.record[2] = 32'h4200;
    d.record[3] = 32'h4300;
    d.temporal[0] = 32'h5000;
    d.temporal[1] = 32'h5100;
    d.spatial[0] = 32'h6000;
    d.spatial[1] = 32'h6100;
    d.cookie = 32'hC0DE0000;
    return d;
  endfunction

  function automatic void fresh_model();
    model = new();
    model.desc_base = 64'h1000_0000;
    model.desc_size = 16;
    for (int i = 0; i < 64; i++) model.cost_table[i] = 8'(i);
  endfunction

  function automatic wme_job_result run_one(wme_desc d);
    put_desc(0, d);
    model.results.delete();
    model.run(0, 1);
    return model.results[0];
  endfunction

  // Valid bit, vector and cost of each area partition against values from index first on
  function automatic void check_area(string tag, bit [511:0] rec, int values[$], int first);
    for (int p = 0; p < 9; p++) begin
      check($sformatf("%s p%0d valid", tag, p), rec[477+p], values[first+4*p]);
      check($sformatf("%s p%0d x", tag, p), sext16(rec[32*p+:16]), values[first+4*p+1]);
      check($sformatf("%s p%0d y", tag, p), sext16(rec[32*p+16+:16]), values[first+4*p+2]);
      check($sformatf("%s p%0d cost", tag, p), {rec[486+2*p+:2], rec[288+21*p+:21]},
            values[first+4*p+3]);
    end
    check($sformatf("%s zero bits", tag), rec[511:504], 0);
  endfunction

  // Signed decimal numbers of a line
  function automatic void line_values(string line, output int values[$]);
    int value;
    bit negative;
    bit digits;
    values.delete();
    value = 0;
    negative = 0;
    digits = 0;
    for (int i = 0; i <= line.len(); i++) begin
      if (i < line.len() && line[i] >= "0" && line[i] <= "9") begin
        value  = 10 * value + int'(line[i] - "0");
        digits = 1;
      end else if (i < line.len() && line[i] == "-" && !digits) begin
        negative = 1;
      end else begin
        if (digits) values.push_back(negative ? -value : value);
        value = 0;
        negative = 0;
        digits = 0;
      end
    end
  endfunction

  function automatic void check_partition(string tag, bit [511:0] rec, int p, int vx, int vy,
                                          int cost);
    check($sformatf("%s p%0d x", tag, p), sext16(rec[32*p+:16]), vx);
    check($sformatf("%s p%0d y", tag, p), sext16(rec[32*p+16+:16]), vy);
    check($sformatf("%s p%0d cost", tag, p), rec[288+20*p+:20], cost);
  endfunction

  // One block, current is the reference moved by (3, -2) pixels
  task automatic case_shift(bit frac);
    wme_desc d;
    wme_job_result r;
    fresh_model();
    make_texture(16, 16);
    write_texture(32'h2000, 1, 16, 16);
    for (int y = 0; y < 16; y++)
      for (int x = 0; x < 16; x++)
        model.mem.write8(pixel_addr(32'h1000, 1, x, y), byte'(tex(16, 16, x + 3, y - 2)));
    d = base_desc(16, 16);
    d.frac_enable = frac;
    r = run_one(d);
    check("shift reason", r.reason, 0);
    check("shift status", r.status, 1);
    // mvcost = (16*12 + 16*8 + 8) >> 4 = 20
    for (int p = 0; p < 9; p++) check_partition("shift", r.search[0].rec[0], p, 12, -8, 20);
    check("shift frac bit", r.search[0].rec[0][489], frac);
    check("shift bi valid", r.search[0].rec[0][488], 0);
    check("shift upper zero", r.search[0].rec[0][511:490], 0);
    check("shift sum", r.completion() [64+:32], 20);
    check("shift cookie", r.completion() [32+:32], 32'hC0DE0000);
    check("shift record in memory", model.mem.read32(64'h4000 << 6), {16'hFFF8, 16'd12});
  endtask

  // Flat pictures and a temporal predictor of (10, 6) quarter pel
  task automatic case_flat(bit frac);
    wme_desc d;
    wme_job_result r;
    fresh_model();
    write_flat(32'h1000, 1, 16, 16, 100);
    write_flat(32'h2000, 1, 16, 16, 100);
    write_vector(32'h5000, 0, 10, 6);
    d = base_desc(16, 16);
    d.pred_enable = 8'h81;
    d.frac_enable = frac;
    r = run_one(d);
    check("flat reason", r.reason, 0);
    if (frac) begin
      // Half pass lands on the predictor itself, cost zero
      for (int p = 0; p < 9; p++) check_partition("flat frac", r.search[0].rec[0], p, 10, 6, 0);
    end else begin
      // Ties at |8-10| = |12-10| and |4-6| = |8-6| go to the smaller magnitude
      for (int p = 0; p < 9; p++) check_partition("flat int", r.search[0].rec[0], p, 8, 4, 4);
    end
  endtask

  // Bilinear filter, current is the reference sampled at (qx, qy)
  task automatic case_bilinear(int qx, int qy);
    wme_desc d;
    wme_job_result r;
    int a;
    int b;
    int v;
    fresh_model();
    model.set_filter('{0, 0, 0, 1, 1, 0, 0, 0}, 1, 2);
    for (int i = 0; i < 64; i++) model.cost_table[i] = 0;
    make_texture(32, 32);
    write_texture(32'h2000, 2, 32, 32);
    for (int y = 0; y < 32; y++)
      for (int x = 0; x < 32; x++) begin
        a = 4 * x + qx;
        b = 4 * y + qy;
        if (a % 2 == 0 && b % 2 == 0) v = bilinear_even(a, b);
        else if (b % 2 == 0) v = (bilinear_even(a - 1, b) + bilinear_even(a + 1, b) + 1) >> 1;
        else if (a % 2 == 0) v = (bilinear_even(a, b - 1) + bilinear_even(a, b + 1) + 1) >> 1;
        else v = (bilinear_even(a - 1, b - 1) + bilinear_even(a + 1, b + 1) + 1) >> 1;
        model.mem.write8(pixel_addr(32'h1000, 2, x, y), byte'(v));
      end
    d = base_desc(32, 32);
    d.frac_enable = 1;
    d.range_x = 4;
    d.range_y = 4;
    d.refine_x = 4;
    d.refine_y = 4;
    r = run_one(d);
    // Only 16x16 is checked: an 8x8 can settle on a wrong integer neighbour and never reach it
    for (int blk = 0; blk < 4; blk++)
      check_partition($sformatf("bilinear (%0d,%0d) block %0d", qx, qy, blk), r.search[0].rec[blk],
                      0, qx, qy, 0);
  endtask

  // Bilinear samples at even quarter positions
  function automatic int bilinear_even(int a, int b);
    int x;
    int y;
    x = a >>> 2;
    y = b >>> 2;
    if ((a & 3) == 0 && (b & 3) == 0) return tex(32, 32, x, y);
    if ((b & 3) == 0) return (tex(32, 32, x, y) + tex(32, 32, x + 1, y) + 1) >> 1;
    if ((a & 3) == 0) return (tex(32, 32, x, y) + tex(32, 32, x, y + 1) + 1) >> 1;
    return (tex(
        32, 32, x, y
    ) + tex(
        32, 32, x + 1, y
    ) + tex(
        32, 32, x, y + 1
    ) + tex(
        32, 32, x + 1, y + 1
    ) + 2) >> 2;
  endfunction

  // Temporal predictor far outside the picture clamps the centre
  task automatic case_clamp();
    wme_desc d;
    wme_job_result r;
    fresh_model();
    write_flat(32'h1000, 2, 32, 16, 50);
    write_flat(32'h2000, 2, 32, 16, 50);
    write_vector(32'h5000, 0, 400, -200);
    write_vector(32'h5000, 1, 400, -200);
    d = base_desc(32, 16);
    d.pred_enable = 8'h80;
    r = run_one(d);
    // Ax = 400 gives 96, clamped to 16; Ay = -200 gives -48, clamped to -20
    check("clamp cx", r.search[0].cx[0], 16);
    check("clamp cy", r.search[0].cy[0], -20);
    // Every candidate is 63 away, so the tie goes to (8, -12): (2 * 1008 + 8) >> 4 = 126
    check_partition("clamp", r.search[0].rec[0], 0, 32, -48, 126);
    check_partition("clamp", r.search[0].rec[1], 0, 32, -48, 126);
    // Tile columns 0 to 3 and rows -7 to 0, within the picture 2 by 1
    check("clamp ref bytes", r.ref_bytes, 128);
    check("clamp cur bytes", r.cur_bytes, 2 * 4 * 64);
    check("clamp pred bytes", r.pred_bytes, 2 * 64);
  endtask

  // Predictor scaling
  task automatic case_scaling();
    wme_desc d;
    longint  qx;
    longint  qy;
    fresh_model();
    d = base_desc(64, 64);
    d.layer = 1;
    d.pred_enable = 8'h84;
    d.mv_scale_x = 512;
    d.mv_scale_y = 512;
    d.pos_scale_x = 32768;
    d.pos_scale_y = 32768;
    d.src_blocks_x = 2;
    d.src_blocks_y = 2;
    d.dist_cur[0] = 2;
    d.dist_src[0] = -3;
    // (56 * 32768) >> 20 = 1
    check("sbx", model.spatial_block(d, 3, 0, 2, 0), 1);
    check("sbx right clamps", model.spatial_block(d, 3, 0, 4, 0), 1);
    check("sby up clamps", model.spatial_block(d, 0, 0, 5, 0), 0);
    check("sby down", model.spatial_block(d, 0, 0, 6, 0), 2);
    write_vector(32'h6000, 1, 3, -5);
    model.predictor(d, 0, 3, 0, 2, qx, qy);
    check("spatial x", qx, 6);
    check("spatial y", qy, -10);
    // f = -10922: (7 f + 8192) >>> 14 = -5 and (-4 f + 8192) >>> 14 = 3
    write_vector(32'h5000, 0, 7, -4);
    model.predictor(d, 0, 0, 0, 7, qx, qy);
    check("temporal x", qx, -5);
    check("temporal y", qy, 3);
    write_vector(32'h5000, 0, 32767, -32768);
    d.dist_cur[0] = 16;
    d.dist_src[0] = 1;
    model.predictor(d, 0, 0, 0, 7, qx, qy);
    check("temporal sat x", qx, 32767);
    check("temporal sat y", qy, -32768);
  endtask

  // Two references on flat pictures: bi cost from the vector costs alone
  task automatic case_bi();
    wme_desc d;
    wme_job_result r;
    fresh_model();
    write_flat(32'h1000, 1, 16, 16, 77);
    write_flat(32'h2000, 1, 16, 16, 77);
    write_flat(32'h3000, 1, 16, 16, 77);
    d = base_desc(16, 16);
    d.refs_a = 2;
    r = run_one(d);
    check("bi list 0 valid", r.search[0].rec[0][488], 0);
    check("bi list 0 cost", r.search[0].rec[0][468+:20], 0);
    check("bi list 1 valid", r.search[1].rec[0][488], 1);
    check("bi list 1 cost", r.search[1].rec[0][468+:20], 0);
    check("bi sum", r.completion() [192+:32], 0);
    check("bi write bytes", r.write_bytes, 2 * 64 + 32);
  endtask

  // Validation, one descriptor per reason
  task automatic case_validation();
    wme_desc d[15];
    fresh_model();
    for (int i = 0; i < 15; i++) begin
      d[i] = base_desc(64, 32);
      d[i].group = 5;
      d[i].layer = 1;
    end
    d[1].width = 4097;
    d[2].stride = 3;
    d[3].refs_a = 0;
    d[4].range_x = 49;
    d[5].refine_y = 9;
    d[6].pair = 1;
    d[6].refs_b = 2;
    d[6].refs_a = 2;
    d[6].merged = 1;
    d[6].pairing = 1;
    d[6].ref_pic[2] = 32'h7000;
    d[6].ref_pic[3] = 32'h7100;
    d[7].gop_log2 = 2;
    d[7].gop_level = 3;
    d[8].layer = 0;
    d[8].pred_enable = 8'h08;
    d[9].pred_enable = 8'h04;
    d[9].src_blocks_x = 0;
    d[10].pred_enable = 8'h80;
    d[10].temporal[0] = d[10].record[0];
    d[11].pred_enable = 8'h80;
    d[11].dist_src[0] = -17;
    d[12].pred_enable = 8'h80;
    d[12].temporal_prod[0] = 8'hFF;
    d[13].aggregate = 1;
    d[14].aggregate = 1;
    d[14].level_cplus = 1;
    d[14].range_x = 25;
    d[14].range_y = 12;
    d[14].refine_x = 25;
    d[14].refine_y = 12;
    for (int i = 0; i < 15; i++) put_desc(i, d[i]);
    model.run(0, 15);
    for (int i = 0; i < 15; i++) begin
      check($sformatf("reason %0d", i), model.results[i].reason, i);
      check($sformatf("status %0d", i), model.results[i].status, i == 0 ? 1 : 3);
    end
    check("reason 14 writes nothing", model.results[14].write_bytes, 32);
    // Entry 11 names entry 10 (same group, layer 1), so 12 fails; in another group it passes
    d[11].group = 6;
    d[12].group = 6;
    d[12].dist_src[0] = 1;
    d[11].dist_src[0] = 1;
    d[11].layer = 0;
    d[11].pred_enable = 8'h01;
    put_desc(11, d[11]);
    put_desc(12, d[12]);
    model.results.delete();
    model.run(11, 2);
    check("producer lower layer", model.results[12].reason, 0);
    // A positive offset must name a lower layer of the same group
    d[11].temporal_prod[0] = 8'h01;
    d[11].pred_enable = 8'h80;
    d[11].layer = 1;
    d[11].temporal[0] = 32'h5800;
    put_desc(11, d[11]);
    model.results.delete();
    model.run(11, 2);
    check("producer positive higher", model.results[11].reason, 12);
    d[12].layer = 0;
    d[12].pred_enable = 8'h01;
    put_desc(12, d[12]);
    model.results.delete();
    model.run(11, 2);
    check("producer positive lower", model.results[11].reason, 0);
  endtask

  // Flat pictures 10 apart give every 16x16 SAD as 2560, so the keys are the vector costs
  function automatic wme_desc area_desc(int w, int h);
    wme_desc d;
    fresh_model();
    write_flat(32'h1000, (w + 15) / 16, w, h, 100);
    write_flat(32'h2000, (w + 15) / 16, w, h, 90);
    d = base_desc(w, h);
    d.level_cplus = 1;
    d.aggregate = 1;
    d.refine_x = 2;
    d.refine_y = 2;
    return d;
  endfunction

  // Block (0, 0) prefers (2, 1), block (3, 1) moves its region to (0, 1) and block (0, 2)
  // to (-3, -3). C(1) is (0..2, 1..2), L is (2, 1), (1, 1), (2, 2), (0, 1), and block
  // (0, 2) leaves (1, 1) and (0, 1) of it to partitions 0 and 3.
  task automatic case_area_example();
    int vx[9] = '{4, 8, -4, 4, 0, 8, 0, -4, 0};
    int vy[9] = '{4, 4, -4, 4, 4, 4, 4, -4, 0};
    int vector_cost[9] = '{4, 0, 0, 4, 4, 0, 4, 0, 0};
    int blocks[9] = '{16, 8, 8, 8, 8, 4, 4, 4, 4};
    int expected[$];
    wme_desc d;
    wme_job_result r;
    d = area_desc(64, 64);
    for (int b = 0; b < 16; b++) write_vector(32'h5000, b, 0, 0);
    write_vector(32'h5000, 0, 8, 4);
    write_vector(32'h5000, 7, 8, 12);
    write_vector(32'h5000, 8, -4, -4);
    d.pred_enable = 8'h80;
    r = run_one(d);
    check("example reason", r.reason, 0);
    check("example region x", r.search[0].region_x[7], 0);
    check("example region y", r.search[0].region_y[7], 1);
    check("example list", r.search[0].list_length[0], 4);
    check("example empty sets", r.search[0].area_empty[0], 0);
    for (int p = 0; p < 9; p++) begin
      expected.push_back(1);
      expected.push_back(vx[p]);
      expected.push_back(vy[p]);
      expected.push_back(2560 * blocks[p] + vector_cost[p]);
    end
    check_area("example", r.search[0].area[0], expected, 0);
    check("example area in memory", model.mem.read512((maddr_t'(32'h4000) << 6) + 16 * 64
          ) == r.search[0].area[0], 1);
    check("example write bytes", r.write_bytes, 32 + 17 * 64);
    // Every block finds its own predictor at cost 2560, and areas stay out of the sum
    check("example sum", r.completion() [64+:32], 16 * 2560);
  endtask

  // Areas cut by the right and bottom edges: 6 by 7 blocks, no predictors, so every
  // region is (-2..2, -2..2) and each valid partition reports (0, 0)
  task automatic case_area_edges();
    bit [8:0] valid[4] = '{9'h1FF, 9'h0A0, 9'h062, 9'h020};
    int blocks[9] = '{16, 8, 8, 8, 8, 4, 4, 4, 4};
    int lists[4] = '{4, 0, 4, 0};
    int expected[$];
    wme_desc d;
    wme_job_result r;
    d = area_desc(96, 104);
    d.pred_enable = 8'h00;
    r = run_one(d);
    check("edges reason", r.reason, 0);
    check("edges areas", r.search[0].area.size(), 4);
    for (int area = 0; area < 4; area++) begin
      expected.delete();
      for (int p = 0; p < 9; p++) begin
        expected.push_back(valid[area][p]);
        expected.push_back(0);
        expected.push_back(0);
        expected.push_back(valid[area][p] ? 2560 * blocks[p] : 0);
      end
      check_area($sformatf("edges area %0d", area), r.search[0].area[area], expected, 0);
      // Partition 3 of area (1, 0) has its blocks, but L is empty without a 64x32 top
      check($sformatf("edges area %0d empty sets", area), r.search[0].area_empty[area], 0);
      check($sformatf("edges area %0d list", area), r.search[0].list_length[area], lists[area]);
      check($sformatf("edges area %0d address", area), r.area_addr(0, area),
            (maddr_t'(32'h4000) << 6) + maddr_t'(42 + area) * 64);
      check($sformatf("edges area %0d in memory", area), model.mem.read512(r.area_addr(0, area)
            ) == r.search[0].area[area], 1);
    end
    check("edges write bytes", r.write_bytes, 32 + (42 + 4) * 64);
  endtask

  // Largest SADs and vector costs: a 64x64 cost above 2^20 needs all 21 bits. Every
  // candidate costs the same, so the least |q| wins, at the region's left edge (20, 0).
  task automatic case_area_wide_cost();
    int blocks[9] = '{16, 8, 8, 8, 8, 4, 4, 4, 4};
    int expected[$];
    wme_desc d;
    wme_job_result r;
    d = area_desc(64, 64);
    write_flat(32'h1000, 4, 64, 64, 255);
    write_flat(32'h2000, 4, 64, 64, 0);
    for (int i = 0; i < 64; i++) model.cost_table[i] = 8'd255;
    for (int b = 0; b < 16; b++) write_vector(32'h5000, b, 400, 0);
    d.pred_enable = 8'h80;
    d.lambda = 4095;
    r = run_one(d);
    // mvcost = (2 * 4095 * 255 + 8) >> 4 = 130528
    for (int p = 0; p < 9; p++) begin
      expected.push_back(1);
      expected.push_back(80);
      expected.push_back(0);
      expected.push_back(65280 * blocks[p] + 130528);
    end
    check_area("wide cost", r.search[0].area[0], expected, 0);
  endtask

  // Aggregation limits, and the order of reasons 12 to 14
  task automatic case_validation_aggregate();
    wme_desc d[4];
    fresh_model();
    for (int i = 0; i < 4; i++) begin
      d[i] = base_desc(64, 32);
      d[i].aggregate = 1;
      d[i].level_cplus = 1;
    end
    // Regions of exactly 1,225 vectors pass, either way round
    d[0].range_x = 24;
    d[0].range_y = 12;
    d[0].refine_x = 24;
    d[0].refine_y = 12;
    d[1].range_x = 12;
    d[1].range_y = 24;
    d[1].refine_x = 12;
    d[1].refine_y = 24;
    // Both aggregation rules fail, the level rule is first
    d[2].level_cplus = 0;
    d[2].range_x = 26;
    d[2].range_y = 24;
    d[2].refine_x = 26;
    d[2].refine_y = 24;
    // A bad producer offset comes before both
    d[3].level_cplus = 0;
    d[3].pred_enable = 8'h80;
    d[3].temporal_prod[0] = 8'h04;
    for (int i = 0; i < 4; i++) put_desc(i, d[i]);
    model.run(0, 4);
    check("1225 vectors 49 by 25", model.results[0].reason, 0);
    check("1225 vectors 25 by 49", model.results[1].reason, 0);
    check("level before region", model.results[2].reason, 13);
    check("producer before aggregate", model.results[3].reason, 12);
    check("1225 vectors areas", model.results[0].search[0].area.size(), 1);
  endtask

  // Producer later in the ring writes the field its consumer reads
  task automatic case_chain();
    wme_desc lower;
    wme_desc upper;
    fresh_model();
    make_texture(16, 16);
    write_texture(32'h2000, 1, 16, 16);
    for (int y = 0; y < 16; y++)
      for (int x = 0; x < 16; x++)
        model.mem.write8(pixel_addr(32'h1000, 1, x, y), byte'(tex(16, 16, x - 2, y + 1)));
    upper = base_desc(16, 16);
    upper.layer = 1;
    upper.pred_enable = 8'h04;
    upper.range_x = 16;
    upper.refine_x = 1;
    upper.refine_y = 1;
    upper.src_blocks_x = 1;
    upper.src_blocks_y = 1;
    upper.spatial[0] = 32'h4400;
    upper.spatial_prod[0] = 8'h01;
    upper.record[0] = 32'h4800;
    lower = base_desc(16, 16);
    lower.record[0] = 32'h4400;
    for (int i = 0; i < 64; i++) model.cost_table[i] = 0;
    put_desc(0, upper);
    put_desc(1, lower);
    model.run(0, 2);
    check("chain lower reason", model.results[1].reason, 0);
    check("chain upper reason", model.results[0].reason, 0);
    // Upper only reaches (-2, 1) through its producer, its region is (0, 0) plus one otherwise
    check_partition("chain lower", model.results[1].search[0].rec[0], 0, -8, 4, 0);
    check_partition("chain upper", model.results[0].search[0].rec[0], 0, -8, 4, 0);
    check("chain upper cx", model.results[0].search[0].cx[0], 0);
  endtask

  // Level C+ pair job, centres shared between A and B on one reference
  task automatic case_pairing(bit pairing);
    wme_desc d;
    wme_job_result r;
    fresh_model();
    write_flat(32'h1000, 2, 32, 48, 9);
    write_flat(32'h1800, 2, 32, 48, 9);
    write_flat(32'h2000, 2, 32, 48, 9);
    for (int b = 0; b < 4; b++) begin
      write_vector(32'h5000, b, 64, 0);
      write_vector(32'h5200, b, 64, 0);
    end
    write_vector(32'h5000, 4, 200, 0);
    write_vector(32'h5000, 5, 200, 0);
    write_vector(32'h5200, 4, 0, 40);
    write_vector(32'h5200, 5, 0, 40);
    d = base_desc(32, 48);
    d.pred_enable = 8'h80;
    d.level_cplus = 1;
    d.pair = 1;
    d.pairing = pairing;
    d.refs_b = 1;
    d.range_x = 16;
    d.refine_x = 2;
    d.refine_y = 2;
    d.cur_b = 32'h1800;
    d.ref_pic[2] = 32'h2000;
    d.temporal[2] = 32'h5200;
    r = run_one(d);
    check("pairing reason", r.reason, 0);
    // Stripe 0: both centres are (16, 0)
    check("pairing A cx 0", r.search[0].cx[0], 16);
    check("pairing B cx 0", r.search[2].cx[1], 16);
    // Stripe 1: A clamps to (16, 0), B averages to (0, 12)
    check("pairing A cx 1", r.search[0].cx[2], pairing ? 0 : 16);
    check("pairing A cy 1", r.search[0].cy[2], pairing ? 4 : 0);
    check("pairing B cx 1", r.search[2].cx[2], 0);
    check("pairing B cy 1", r.search[2].cy[2], pairing ? 4 : 12);
  endtask

  // Job of the ring-walk cases, with a record field of its own
  function automatic wme_desc order_job(int index, int group, int layer);
    wme_desc d;
    d = base_desc(16, 16);
    d.group = group;
    d.layer = layer;
    d.record[0] = 32'h8000 + 32'(16 * index);
    d.record[1] = 32'h8008 + 32'(16 * index);
    d.cookie = 32'hC0DE0100 + 32'(index);
    return d;
  endfunction

  // Consumer reads the record field of the entry at index + offset through predictor 2
  function automatic void name_producer(wme_desc d, int offset, bit [31:0] field);
    d.pred_enable[2] = 1'b1;
    d.src_blocks_x = 1;
    d.src_blocks_y = 1;
    d.spatial[0] = field;
    d.spatial_prod[0] = 8'(offset);
  endfunction

  function automatic void check_log(string what, int seen[$], int expected[$]);
    check({what, " length"}, seen.size(), expected.size());
    foreach (expected[i])
    if (i < seen.size()) check($sformatf("%s %0d", what, i), seen[i], expected[i]);
  endfunction

  // Every entry has completed, in ring order, and the table is empty
  function automatic void check_ring_done(string what, int first, int count);
    int order[$];
    int index;
    for (int k = 0; k < count; k++) begin
      order.push_back(model.ring(first + k));
      index = model.ring(first + k);
      check($sformatf("%s entry %0d completed", what, index), model.results[index].completed, 1);
    end
    check_log({what, " completions"}, model.completion_log, order);
    check({what, " table empty"}, model.table_jobs.size(), 0);
  endfunction

  // Groups are unbroken runs of equal group fields
  task automatic case_groups();
    wme_desc d[3];
    fresh_model();
    d[0] = order_job(0, 1, 2);
    d[1] = order_job(1, 2, 0);
    d[2] = order_job(2, 1, 0);
    name_producer(d[0], 2, d[2].record[0]);
    for (int i = 0; i < 3; i++) put_desc(i, d[i]);
    model.run(0, 3);
    check("group split reason 0", model.results[0].reason, 12);
    check("group split status 0", model.results[0].status, StatusValid | StatusInvalid);
    check("group split reason 1", model.results[1].reason, 0);
    check("group split reason 2", model.results[2].reason, 0);
    check_log("group split starts", model.start_log, '{1, 2});
    check_ring_done("group split", 0, 3);
    // One run: the producer and the other layer 0 job start first, oldest first
    d[1].group = 1;
    put_desc(1, d[1]);
    model.results.delete();
    model.run(0, 3);
    check("group run reason 0", model.results[0].reason, 0);
    check_log("group run starts", model.start_log, '{1, 2, 0});
    check_ring_done("group run", 0, 3);
    // A negative offset to an entry not fetched since reset or INIT names another group
    fresh_model();
    d[0] = order_job(4, 6, 2);
    d[1] = order_job(5, 6, 1);
    name_producer(d[1], -1, d[0].record[0]);
    put_desc(4, d[0]);
    put_desc(5, d[1]);
    model.run(5, 1);
    check("unfetched producer reason", model.results[5].reason, 0);
    check("unfetched producer status", model.results[5].status, StatusValid);
    model.results.delete();
    model.run(4, 2);
    check("fetched producer reason", model.results[5].reason, 12);
    model.init();
    model.run(5, 1);
    check("producer forgotten by INIT", model.results[5].reason, 0);
    check_ring_done("after INIT", 5, 1);
  endtask

  // A chain of positive offsets that the four-job table cannot hold
  task automatic case_full_table();
    wme_desc d[5];
    fresh_model();
    for (int i = 0; i < 5; i++) d[i] = order_job(i, 3, 0);
    d[0].layer = 2;
    d[1].layer = 1;
    d[3].layer = 3;
    name_producer(d[0], 1, d[1].record[0]);
    name_producer(d[1], 3, d[4].record[0]);
    name_producer(d[3], -3, d[0].record[0]);
    for (int i = 0; i < 5; i++) put_desc(i, d[i]);
    model.run(0, 5);
    check("full table reason 0", model.results[0].reason, 12);
    check("full table status 0", model.results[0].status, StatusValid | StatusInvalid);
    check("full table reason 1", model.results[1].reason, 0);
    check("full table status 1", model.results[1].status, StatusValid);
    check("full table status 2", model.results[2].status, StatusValid);
    check("full table status 3", model.results[3].status, StatusValid | StatusSourceFailed);
    check("full table status 4", model.results[4].status, StatusValid);
    check("full table sums 0", model.results[0].completion() [255:64], 0);
    check_log("full table starts", model.start_log, '{2, 3, 4, 1});
    check_ring_done("full table", 0, 5);
    // Same ring submitted one entry at a time ends the same way
    fresh_model();
    for (int i = 0; i < 5; i++) put_desc(i, d[i]);
    for (int i = 0; i < 5; i++) model.run(i, 1);
    check("one by one status 0", model.results[0].status, StatusValid | StatusInvalid);
    check("one by one status 3", model.results[3].status, StatusValid | StatusSourceFailed);
    check_log("one by one starts", model.start_log, '{2, 3, 4, 1});
    check_ring_done("one by one", 0, 5);
  endtask

  // Producer not yet submitted: the consumer waits and then runs normally
  task automatic case_wait();
    wme_desc lower;
    wme_desc upper;
    fresh_model();
    for (int i = 0; i < 64; i++) model.cost_table[i] = 0;
    make_texture(16, 16);
    write_texture(32'h2000, 1, 16, 16);
    for (int y = 0; y < 16; y++)
      for (int x = 0; x < 16; x++)
        model.mem.write8(pixel_addr(32'h1000, 1, x, y), byte'(tex(16, 16, x - 2, y + 1)));
    lower = order_job(1, 8, 0);
    upper = order_job(0, 8, 1);
    upper.range_x = 16;
    upper.refine_x = 1;
    upper.refine_y = 1;
    name_producer(upper, 1, lower.record[0]);
    put_desc(0, upper);
    model.run(0, 1);
    check("waiting consumer resolved", model.results[0].resolved, 0);
    check("waiting consumer started", model.results[0].started, 0);
    check("waiting table", model.table_jobs.size(), 1);
    put_desc(1, lower);
    model.run(1, 1);
    check("wait reason 0", model.results[0].reason, 0);
    check("wait status 0", model.results[0].status, StatusValid);
    check_log("wait starts", model.start_log, '{1, 0});
    // The consumer reaches (-2, 1) only through its producer's record
    check_partition("wait consumer", model.results[0].search[0].rec[0], 0, -8, 4, 0);
    check_ring_done("wait", 0, 2);
  endtask

  // Read error of a later producer: its consumer reports source failed
  task automatic case_late_error();
    wme_desc lower;
    wme_desc upper;
    fresh_model();
    lower = order_job(1, 2, 0);
    upper = order_job(0, 2, 1);
    name_producer(upper, 1, lower.record[0]);
    put_desc(0, upper);
    put_desc(1, lower);
    model.injected[1] = StatusReadError;
    model.run(0, 2);
    check("late error producer", model.results[1].status, StatusValid | StatusReadError);
    check("late error consumer", model.results[0].status, StatusValid | StatusSourceFailed);
    check("late error consumer records", model.results[0].records_defined, 0);
    check_ring_done("late error", 0, 2);
  endtask

  // Two jobs on one record field: the later start writes last
  task automatic case_same_field();
    wme_desc lower;
    wme_desc upper;
    bit [511:0] field;
    fresh_model();
    make_texture(16, 16);
    write_texture(32'h2000, 1, 16, 16);
    write_flat(32'h3000, 1, 16, 16, 9);
    write_texture(32'h1000, 1, 16, 16);
    lower = order_job(1, 2, 0);
    lower.refs_a = 2;
    upper = order_job(0, 2, 1);
    upper.record[0] = lower.record[1];
    name_producer(upper, 1, lower.record[0]);
    put_desc(0, upper);
    put_desc(1, lower);
    model.run(0, 2);
    check_log("same field starts", model.start_log, '{1, 0});
    check("same field records differ",
          model.results[0].search[0].rec[0] != model.results[1].search[1].rec[0], 1);
    field = model.mem.read512(maddr_t'(lower.record[1]) << 6);
    check("same field holds the later start", field == model.results[0].search[0].rec[0], 1);
  endtask

  // Filter lengths below two use no tap, so every half sample is zero
  task automatic case_short_filter();
    wme_plane plane;
    int expected;
    fresh_model();
    make_texture(16, 16);
    write_texture(32'h2000, 1, 16, 16);
    for (int n = 0; n < 3; n++)
      for (int shift = 0; shift < 6; shift += 5) begin
        plane = new();
        plane.taps = '{3, -7, 19, 40, 40, 19, -7, 3};
        plane.shift = shift;
        plane.length = n;
        plane.load(model.mem, 32'h2000, 1, 16, 16);
        for (int k = -3; k <= 4; k++)
        check($sformatf("N %0d tap %0d", n, k), plane.tap_used(k), n == 2 && k >= 0 && k <= 1);
        if (n == 2) continue;
        check($sformatf("N %0d s %0d H", n, shift), plane.sample(4 * 5 + 2, 4 * 7), 0);
        check($sformatf("N %0d s %0d V", n, shift), plane.sample(4 * 5, 4 * 7 + 2), 0);
        check($sformatf("N %0d s %0d D", n, shift), plane.sample(4 * 5 + 2, 4 * 7 + 2), 0);
        expected = (tex(16, 16, 5, 7) + 1) >> 1;
        check($sformatf("N %0d s %0d quarter", n, shift), plane.sample(4 * 5 + 1, 4 * 7),
              expected);
        check($sformatf("N %0d s %0d quarter up", n, shift), plane.sample(4 * 5, 4 * 7 - 1),
              expected);
      end
  endtask

  // Random rings with every later producer submitted: the walk always reaches the end,
  // starts each valid job once and never before a producer still in the ring
  task automatic case_random_rings(int rings);
    wme_desc d;
    int size;
    int group;
    int offset;
    int named;
    int seen_at[int];
    int failed_before;
    wme_job_result r;
    failed_before = failed;
    for (int n = 0; n < rings; n++) begin
      fresh_model();
      size  = $urandom_range(4, 12);
      group = 1;
      for (int i = 0; i < size; i++) begin
        if ($urandom_range(0, 3) == 0) group++;
        d = order_job(i, group, $urandom_range(0, 3));
        d.range_x = 0;
        d.range_y = 0;
        d.refine_x = 0;
        d.refine_y = 0;
        offset = $urandom_range(0, 7) - 4;
        if (offset >= 0) offset++;
        if (i + offset >= size || i + offset < 0) offset = -1;
        named = model.ring(i + offset);
        if (d.layer > 0 && $urandom_range(0, 1) == 1) begin
          name_producer(d, offset, 32'h8000 + 32'(16 * named));
        end else if ($urandom_range(0, 2) != 0) begin
          d.pred_enable[7] = 1'b1;
          d.temporal[0] = 32'h8000 + 32'(16 * named);
          d.temporal_prod[0] = 8'(offset);
        end
        put_desc(i, d);
      end
      // Some rings are submitted in pieces
      for (int first = 0; first < size;) begin
        int count;
        count = $urandom_range(1, size - first);
        model.run(first, count);
        first += count;
      end
      check_ring_done($sformatf("ring %0d", n), 0, size);
      seen_at.delete();
      foreach (model.start_log[k]) begin
        check($sformatf("ring %0d entry %0d started once", n, model.start_log[k]),
              seen_at.exists(model.start_log[k]), 0);
        seen_at[model.start_log[k]] = k;
      end
      for (int i = 0; i < size; i++) begin
        r = model.results[i];
        check($sformatf("ring %0d entry %0d started", n, i), seen_at.exists(i), r.reason == 0);
        if (r.reason != 0) continue;
        foreach (r.producers[k])
        if (seen_at.exists(r.producers[k]) && r.producers[k] > i)
          check($sformatf("ring %0d entry %0d after producer %0d", n, i, r.producers[k]),
                seen_at[r.producers[k]] < seen_at[i], 1);
      end
      if (failed != failed_before) break;
    end
  endtask

  // Layout of the example picture: W = H = 64, S = 4, so the LSB plane starts 64 units on
  task automatic case_layout10();
    wme_plane plane;
    maddr_t   where;
    fresh_model();
    write_flat10(32'h1000, 4, 64, 64, 0);
    write_sample10(32'h1000, 4, 64, 21, 37, 695);
    where = (maddr_t'(32'h1000 + 64) << 6) + 2 * 256 + 64 + 16 + 4 + 1;
    check("layout low byte", low_addr(32'h1000, 4, 64, 21, 37), where);
    check("layout low bits", model.mem.read8(where), 8'b0000_1100);
    check("layout model plane", lsb_plane(32'h1000, 4, 64), 32'h1000 + 64);
    check("layout model byte", lsb_byte(32'h1000, 4, 64, 21, 37), where);
    plane = new();
    plane.load(model.mem, 32'h1000, 4, 64, 64, 1);
    check("layout sample", plane.at(21, 37), 695);
    check("layout neighbour", plane.at(20, 37), 0);
    check("layout replicated", plane.at(21, 99), 0);
    plane.load(model.mem, 32'h1000, 4, 64, 64, 0);
    check("layout 8-bit sample", plane.at(21, 37), 173);
  endtask

  // Planes that differ only in bits 1:0: a 10-bit job sees SAD 512 per block, the same
  // memory read as an 8-bit job sees none
  task automatic case_low_bits(bit depth10);
    wme_desc d;
    wme_job_result r;
    string tag;
    tag = depth10 ? "low bits 10" : "low bits 8";
    fresh_model();
    write_flat10(32'h1000, 4, 64, 64, 403);
    write_flat10(32'h2000, 4, 64, 64, 401);
    d = base_desc(64, 64);
    d.depth10 = depth10;
    r = run_one(d);
    check({tag, " reason"}, r.reason, 0);
    for (int b = 0; b < 16; b++) begin
      check_partition(tag, r.search[0].rec[b], 0, 0, 0, depth10 ? 512 : 0);
      check_partition(tag, r.search[0].rec[b], 2, 0, 0, depth10 ? 256 : 0);
      check_partition(tag, r.search[0].rec[b], 8, 0, 0, depth10 ? 128 : 0);
    end
    check({tag, " sum"}, r.completion() [64+:32], depth10 ? 16 * 512 : 0);
    // Tile rows per stripe 6, 8, 8, 6 of four columns, and LSB rows 2, 3, 3, 2
    check({tag, " ref bytes"}, r.ref_bytes, depth10 ? 4 * 28 * 64 + 4 * 10 * 64 : 4 * 28 * 64);
    check({tag, " cur bytes"}, r.cur_bytes, (depth10 ? 5 : 4) * 64 * 16);
  endtask

  // Filter sums and the clip at 10 bits: taps of 127, N = 8, s = 10 on samples of 1023
  task automatic case_filter10();
    wme_plane plane;
    fresh_model();
    write_flat10(32'h2000, 1, 16, 16, 1023);
    plane = new();
    plane.load(model.mem, 32'h2000, 1, 16, 16, 1);
    plane.taps   = '{127, 127, 127, 127, 127, 127, 127, 127};
    plane.length = 8;
    plane.shift  = 10;
    check("filter10 hraw", plane.hraw(5, 5), 1039368);
    check("filter10 h", plane.sample(22, 20), 1015);
    check("filter10 v", plane.sample(20, 22), 1015);
    // 8 * 127 * 1,039,368 = 1,055,997,888 needs the 31-bit diagonal sum
    check("filter10 d", plane.sample(22, 22), 1007);
    check("filter10 quarter", plane.sample(21, 20), 1019);
    check("filter10 quarter diagonal", plane.sample(21, 21), 1015);
    plane.shift = 9;
    plane.memo.delete();
    check("filter10 upper clip", plane.sample(22, 20), 1023);
    plane.taps  = '{-128, -128, -128, -128, -128, -128, -128, -128};
    plane.shift = 10;
    plane.memo.delete();
    check("filter10 hraw negative", plane.hraw(5, 5), -1047552);
    check("filter10 lower clip", plane.sample(22, 20), 0);
    // The largest diagonal sum, 1,072,693,248, rounds to exactly 1023
    check("filter10 largest diagonal", plane.sample(22, 22), 1023);

    // The same taps on an 8-bit picture of 255
    write_flat(32'h3000, 1, 16, 16, 255);
    plane.load(model.mem, 32'h3000, 1, 16, 16, 0);
    plane.taps = '{127, 127, 127, 127, 127, 127, 127, 127};
    check("filter8 h", plane.sample(22, 20), 253);
    plane.shift = 9;
    plane.memo.delete();
    check("filter8 upper clip", plane.sample(22, 20), 255);
  endtask

  // Bi-prediction of 400 and 403 rounds to 402 against a current picture of 404
  task automatic case_bi10();
    int pixels[9] = '{256, 128, 128, 128, 128, 64, 64, 64, 64};
    wme_desc d;
    wme_job_result r;
    fresh_model();
    write_flat10(32'h1000, 1, 16, 16, 404);
    write_flat10(32'h2000, 1, 16, 16, 400);
    write_flat10(32'h3000, 1, 16, 16, 403);
    d = base_desc(16, 16);
    d.refs_a = 2;
    d.depth10 = 1;
    d.frac_enable = 1;
    r = run_one(d);
    check("bi10 reason", r.reason, 0);
    for (int p = 0; p < 9; p++) begin
      check_partition("bi10 list 0", r.search[0].rec[0], p, 0, 0, 4 * pixels[p]);
      check_partition("bi10 list 1", r.search[1].rec[0], p, 0, 0, pixels[p]);
    end
    check("bi10 list 1 valid", r.search[1].rec[0][488], 1);
    check("bi10 list 1 cost", r.search[1].rec[0][468+:20], 2 * 256);
    check("bi10 sum", r.completion() [192+:32], 2 * 256);
  endtask

  // A 10-bit 64x64 cost needs bits 22:21. Every candidate costs the same, as in the
  // 8-bit case: 4096 * 1023 + 130528 = 4,320,736.
  task automatic case_area_wide_cost10();
    int blocks[9] = '{16, 8, 8, 8, 8, 4, 4, 4, 4};
    int expected[$];
    wme_desc d;
    wme_job_result r;
    d = area_desc(64, 64);
    write_flat10(32'h1000, 4, 64, 64, 1023);
    write_flat10(32'h2000, 4, 64, 64, 0);
    for (int i = 0; i < 64; i++) model.cost_table[i] = 8'd255;
    for (int b = 0; b < 16; b++) write_vector(32'h5000, b, 400, 0);
    d.pred_enable = 8'h80;
    d.lambda = 4095;
    d.depth10 = 1;
    r = run_one(d);
    for (int p = 0; p < 9; p++) begin
      expected.push_back(1);
      expected.push_back(80);
      expected.push_back(0);
      expected.push_back(256 * 1023 * blocks[p] + 130528);
    end
    check_area("wide cost10", r.search[0].area[0], expected, 0);
    check("wide cost10 bits 22:21", r.search[0].area[0][487:486], 2);
    check("wide cost10 64x32 bits 22:21", r.search[0].area[0][489:488], 1);
    check("wide cost10 32x32 bits 22:21", r.search[0].area[0][497:496], 0);
    // Every block record still holds its cost in 20 bits
    check_partition("wide cost10 block", r.search[0].rec[5], 0, 80, 0, 256 * 1023 + 130528);
  endtask

  // Entry e of the search table at base
  function automatic void put_entry(bit [31:0] base, int e, wme_table_entry entry);
    bit [31:0] w[5];
    entry.pack(w);
    for (int i = 0; i < 5; i++) model.mem.write32((maddr_t'(base) << 6) + 32 * e + 4 * i, w[i]);
  endfunction

  function automatic wme_table_entry table_search(bit [31:0] ref_pic, bit [31:0] record);
    wme_table_entry entry;
    entry = new();
    entry.ref_pic = ref_pic;
    entry.record = record;
    entry.temporal = 32'h5200;
    return entry;
  endfunction

  // Reason 15 and the early rules complete without a table read; later rules read it
  task automatic case_further_early();
    wme_desc d[8];
    int reasons[8] = '{15, 15, 15, 3, 2, 15, 4, 0};
    bit reads[8] = '{0, 0, 0, 0, 0, 0, 1, 0};
    wme_job_result r;
    fresh_model();
    for (int i = 0; i < 8; i++) begin
      d[i] = base_desc(64, 32);
      d[i].search_table = 32'h9000;
    end
    d[0].more_refs[1] = 1;
    d[1].more_refs[2] = 2;
    d[2].pair = 1;
    d[2].refs_b = 1;
    d[2].cur_b = 32'h1100;
    d[2].more_refs[3] = 1;
    // Rule 3 comes before 15 and rule 15 before 4
    d[3].refs_a = 3;
    d[3].more_refs[1] = 1;
    d[4].stride = 3;
    d[4].more_refs[0] = 3;
    d[5].more_refs[1] = 1;
    d[5].range_x = 49;
    d[6].more_refs[0] = 3;
    d[6].range_x = 49;
    // A table address with no further references is never read
    d[7].search_table = 32'h9100;
    for (int i = 0; i < 8; i++) begin
      put_entry(32'h9000, i, table_search(32'h2000, 32'h4400 + 32'h10 * i));
      put_desc(i, d[i]);
    end
    model.run(0, 8);
    for (int i = 0; i < 8; i++) begin
      r = model.results[i];
      check($sformatf("further early %0d reason", i), r.reason, reasons[i]);
      check($sformatf("further early %0d table read", i), r.table_read, reads[i]);
      check($sformatf("further early %0d table bytes", i), r.table_bytes, reads[i] ? 128 : 0);
      check($sformatf("further early %0d entries", i), r.entries.size(), reads[i] ? 3 : 0);
      check($sformatf("further early %0d sum writes", i), r.sum_writes.size(), 0);
      check($sformatf("further early %0d write bytes", i), r.write_bytes,
            i == 7 ? 32 + 8 * 64 : 32);
    end
  endtask

  // Reason 6 counts the windows of each index group: with further references every search
  // on one picture shares, without them only a search of B joins one of A
  task automatic case_further_merged();
    wme_desc d[5];
    int reasons[5] = '{6, 0, 6, 0, 6};
    int passes[5] = '{0, 2, 0, 1, 0};
    fresh_model();
    for (int i = 0; i < 5; i++) begin
      d[i] = base_desc(32, 32);
      d[i].pair = 1;
      d[i].pairing = 1;
      d[i].merged = 1;
      d[i].refs_a = 2;
      d[i].refs_b = 1;
      d[i].cur_b = 32'h1100;
      d[i].ref_pic[0] = 32'h2000;
      d[i].ref_pic[1] = 32'h3000;
      d[i].ref_pic[2] = 32'h2000;
      d[i].search_table = 32'h9000 + 32'h10 * i;
    end
    // Index group 1 on three pictures, then on two
    for (int i = 0; i < 2; i++) begin
      d[i].more_refs = '{1, 1, 1, 0};
      put_entry(d[i].search_table, 0, table_search(32'h2100, 32'h4400));
      put_entry(d[i].search_table, 1, table_search(32'h2200, 32'h4410));
      put_entry(d[i].search_table, 2, table_search(i == 0 ? 32'h2300 : 32'h2100, 32'h4420));
    end
    // A and B both lists on one picture, B list 1 on another: three windows in release
    // 1.2, two once a further reference makes every search on the picture share
    for (int i = 2; i < 5; i++) begin
      d[i].refs_b = 2;
      d[i].ref_pic[1] = 32'h2000;
      d[i].ref_pic[3] = 32'h3000;
    end
    d[3].more_refs[0] = 1;
    put_entry(d[3].search_table, 0, table_search(32'h2000, 32'h4400));
    // Index group 0 passes, group 1 names three pictures
    d[4].more_refs = '{1, 1, 1, 0};
    put_entry(d[4].search_table, 0, table_search(32'h2000, 32'h4400));
    put_entry(d[4].search_table, 1, table_search(32'h2100, 32'h4410));
    put_entry(d[4].search_table, 2, table_search(32'h2200, 32'h4420));
    for (int i = 0; i < 5; i++) put_desc(i, d[i]);
    model.run(0, 5);
    for (int i = 0; i < 5; i++) begin
      check($sformatf("further merged %0d reason", i), model.results[i].reason, reasons[i]);
      check($sformatf("further merged %0d passes", i), model.results[i].passes.size(), passes[i]);
    end
    check("further merged 1 pass 0 windows", model.results[1].passes[0].windows.size(), 2);
    check("further merged 1 pass 1 windows", model.results[1].passes[1].windows.size(), 2);
    check("further merged 1 shared search", model.results[1].passes[1].windows[0].searches.size(),
          2);
    check("further merged 3 windows", model.results[3].passes[0].windows.size(), 2);
    check("further merged 3 sharing", model.results[3].passes[0].windows[0].searches.size(), 4);
  endtask

  // Own-field, distance and producer rules fail on a table search alone
  task automatic case_further_rules();
    wme_desc d[9];
    wme_table_entry entry[9];
    int reasons[9] = '{0, 10, 10, 10, 11, 11, 12, 12, 0};
    fresh_model();
    for (int i = 0; i < 9; i++) begin
      d[i] = base_desc(32, 32);
      d[i].pred_enable = 8'h80;
      d[i].group = 3;
      d[i].layer = 1;
      d[i].refs_a = 2;
      d[i].more_refs = '{1, 1, 0, 0};
      d[i].search_table = 32'h9000 + 32'h10 * i;
      d[i].record[0] = 32'h4000 + 32'h40 * i;
      d[i].record[1] = 32'h4008 + 32'h40 * i;
      d[i].temporal[0] = 32'h5000;
      d[i].temporal[1] = 32'h5000;
      put_entry(d[i].search_table, 0, table_search(32'h2100, 32'h4010 + 32'h40 * i));
      entry[i] = table_search(32'h2200, 32'h4018 + 32'h40 * i);
    end
    entry[1].temporal = d[1].record[0];
    entry[2].temporal = 32'h4010 + 32'h40 * 2;
    d[3].temporal[1] = entry[3].record;
    entry[4].dist_src = 0;
    entry[5].dist_cur = -17;
    entry[6].temporal_prod = 8'h10;
    entry[7].temporal_prod = 8'hF0;
    // The spatial fields are ignored without a spatial predictor
    entry[8].spatial = d[8].record[0];
    for (int i = 0; i < 9; i++) begin
      put_entry(d[i].search_table, 1, entry[i]);
      put_desc(i, d[i]);
    end
    model.run(0, 9);
    for (int i = 0; i < 9; i++)
      check($sformatf("further rule %0d reason", i), model.results[i].reason, reasons[i]);
    // The -16 of entry 7 is out of range; -1 names the job before, of the same group
    // and layer
    entry[7].temporal_prod = 8'hFF;
    put_entry(d[7].search_table, 1, entry[7]);
    model.results.delete();
    model.run(6, 2);
    check("further rule producer of same layer", model.results[7].reason, 12);
    d[6].layer = 0;
    d[6].more_refs = '{0, 0, 0, 0};
    d[6].pred_enable = 8'h01;
    put_desc(6, d[6]);
    model.results.delete();
    model.run(6, 2);
    check("further rule producer of lower layer", model.results[7].reason, 0);
    check("further rule producer found", model.results[7].producers.size(), 1);
  endtask

  // Centres of windows shared by three and four searches, from the clamped centres
  task automatic case_shared_centre();
    longint cx;
    longint cy;
    // Examples of the specification, then negative sums where floor and truncation differ
    int sums[7][4] = '{
        '{32, 8, 3, 0},
        '{-48, 16, 4, -16},
        '{-32, -4, 3, -16},
        '{-16, -8, 4, -16},
        '{-16, -4, 2, -16},
        '{-32, -8, 1, -32},
        '{-112, 28, 8, -16}
    };
    int cys[7] = '{0, 4, -4, -4, -4, -8, 0};
    fresh_model();
    foreach (sums[i]) begin
      model.shared_centre(sums[i][0], sums[i][1], sums[i][2], cx, cy);
      check($sformatf("shared centre %0d x", i), cx, sums[i][3]);
      check($sformatf("shared centre %0d y", i), cy, cys[i]);
    end
  endtask

  // The same examples walked by jobs: one stripe, constant temporal vectors four times
  // the clamped centres wanted
  task automatic case_shared_job(int n, bit further);
    int vx[4];
    int vy[4];
    int expected_x;
    int expected_y;
    wme_desc d;
    wme_job_result r;
    fresh_model();
    write_flat(32'h1000, 3, 48, 16, 50);
    write_flat(32'h1100, 3, 48, 16, 50);
    write_flat(32'h2000, 3, 48, 16, 50);
    write_flat(32'h2100, 3, 48, 16, 50);
    if (n == 3) begin
      vx = '{64, 0, 192, -128};
      vy = '{32, 0, -16, 16};
    end else begin
      vx = '{-64, -64, 64, -128};
      vy = '{16, 32, -32, 48};
    end
    d = base_desc(48, 16);
    d.pred_enable = 8'h80;
    d.range_x = 40;
    d.refine_x = 1;
    d.refine_y = 1;
    d.pair = 1;
    d.pairing = 1;
    d.refs_a = 2;
    d.refs_b = 2;
    d.cur_b = 32'h1100;
    for (int s = 0; s < 4; s++) begin
      d.ref_pic[s] = 32'h2000;
      d.temporal[s] = 32'h5000 + 32'h10 * s;
      d.record[s] = 32'h4000 + 32'h10 * s;
      for (int b = 0; b < 3; b++) write_vector(d.temporal[s], b, vx[s], vy[s]);
    end
    // With three, list 1 of A is on a picture of its own
    if (n == 3) d.ref_pic[1] = 32'h2100;
    if (further) begin
      d.more_refs[0] = 1;
      d.search_table = 32'h9000;
      put_entry(32'h9000, 0, table_search(32'h2100, 32'h4100));
    end
    r = run_one(d);
    check($sformatf("shared job %0d reason", n), r.reason, 0);
    // Release 1.2 pairs B list 0 with A list 0 and, with four, B list 1 with A list 1
    if (n == 3) begin
      expected_x = further ? 0 : 32;
      expected_y = 0;
      check("shared job 3 A list 1 x", r.search[1].cx[0], 0);
      check("shared job 3 B list 1 x", r.search[3].cx[0], further ? 0 : -32);
      check("shared job 3 B list 1 y", r.search[3].cy[0], further ? 0 : 4);
    end else begin
      expected_x = further ? -16 : 0;
      expected_y = further ? 4 : -4;
      check("shared job 4 A list 1 x", r.search[1].cx[0], further ? -16 : -32);
      check("shared job 4 A list 1 y", r.search[1].cy[0], further ? 4 : 8);
      check("shared job 4 B list 1 x", r.search[3].cx[0], further ? -16 : -32);
      check("shared job 4 B list 1 y", r.search[3].cy[0], further ? 4 : 8);
    end
    check($sformatf("shared job %0d A x", n), r.search[0].cx[0], expected_x);
    check($sformatf("shared job %0d A y", n), r.search[0].cy[0], expected_y);
    check($sformatf("shared job %0d B x", n), r.search[2].cx[0], expected_x);
    check($sformatf("shared job %0d B y", n), r.search[2].cy[0], expected_y);
    check($sformatf("shared job %0d windows", n), r.passes[0].windows.size(),
          (n == 3 && !further) ? 3 : 2);
    check($sformatf("shared job %0d passes", n), r.passes.size(), 1);
    if (further) begin
      check($sformatf("shared job %0d table search x", n), r.search[4].cx[0], 0);
      check($sformatf("shared job %0d sum writes", n), r.sum_writes.size(), 1);
      check($sformatf("shared job %0d sum address", n), r.sum_writes[0].addr,
            (maddr_t'(32'h9000) << 6) + 16);
    end
  endtask

  // Window of a pass: its searches in walk order
  function automatic void check_window(string tag, wme_job_result r, int p, int w,
                                       int searches[$]);
    if (p >= r.passes.size() || w >= r.passes[p].windows.size()) begin
      check({tag, " present"}, 0, 1);
      return;
    end
    check({tag, " searches"}, r.passes[p].windows[w].searches.size(), searches.size());
    foreach (searches[m])
      if (m < r.passes[p].windows[w].searches.size())
        check($sformatf("%s search %0d", tag, m), r.passes[p].windows[w].searches[m], searches[m]);
  endfunction

  // Pass plans of the examples in Traffic with passes, on one-block pictures
  task automatic case_pass_examples();
    // P0, P-8, P8, P16, B2, B4, P-16, P-24, P24, P32
    bit [31:0] pic[10] = '{32'h2000, 32'h2100, 32'h2200, 32'h2300, 32'h2400, 32'h2500, 32'h2600,
                           32'h2700, 32'h2800, 32'h2900};
    int lists[3][4][4] = '{
        '{'{0, 1, 2, 3}, '{2, 3, 0, 1}, '{0, 0, 0, 0}, '{0, 0, 0, 0}},
        '{'{0, 1, 0, 0}, '{4, 5, 0, 0}, '{4, 0, 0, 0}, '{5, 2, 0, 0}},
        '{'{0, 1, 6, 7}, '{2, 3, 8, 9}, '{0, 0, 0, 0}, '{0, 0, 0, 0}}
    };
    wme_desc d;
    wme_job_result r;
    for (int n = 0; n < 6; n++) begin
      int ex;
      ex = n / 2;
      fresh_model();
      d = base_desc(16, 16);
      d.refs_a = 2;
      d.search_table = 32'h9000;
      if (ex == 1) begin
        d.pair = 1;
        d.pairing = (n == 2);
        d.refs_b = 2;
        d.cur_b = 32'h1100;
        d.more_refs = '{1, 1, 1, 1};
      end else begin
        d.more_refs = '{3, 3, 0, 0};
        d.level_cplus = n % 2;
        d.aggregate = n % 2;
      end
      for (int s = 0; s < 4; s++) begin
        if (!d.present(s)) continue;
        d.ref_pic[s] = pic[lists[ex][s][0]];
        for (int i = 1; i <= d.more_refs[s]; i++)
          put_entry(32'h9000, d.entry_of(s, i), table_search(pic[lists[ex][s][i]],
                                                             32'h4400 + 32'h10 * (4 * i + s)));
      end
      r = run_one(d);
      check($sformatf("example %0d reason", n), r.reason, 0);
      case (n)
        0: begin
          check("example 0 passes", r.passes.size(), 1);
          check("example 0 windows", r.passes[0].windows.size(), 4);
          check_window("example 0 P0", r, 0, 0, '{0, 9});
          check_window("example 0 P8", r, 0, 1, '{1, 8});
          check_window("example 0 P-8", r, 0, 2, '{4, 13});
          check_window("example 0 P16", r, 0, 3, '{5, 12});
          check("example 0 table bytes", r.table_bytes, 192);
          check("example 0 current bytes", r.cur_bytes, 256);
        end
        1: begin
          check("example 1 passes", r.passes.size(), 2);
          check("example 1 pass 1 group", r.passes[1].groups[0], 2);
          check("example 1 windows", r.passes[0].windows.size() + r.passes[1].windows.size(), 8);
          check_window("example 1 P8", r, 1, 0, '{8});
          check("example 1 current bytes", r.cur_bytes, 512);
        end
        2: begin
          check("example 2 passes", r.passes.size(), 2);
          check_window("example 2 P0", r, 0, 0, '{0});
          check_window("example 2 B2", r, 0, 1, '{1, 2});
          check_window("example 2 B4", r, 0, 2, '{3});
          check_window("example 2 P-8", r, 1, 0, '{4});
          check_window("example 2 B4 again", r, 1, 1, '{5});
          check_window("example 2 P0 again", r, 1, 2, '{6});
          check_window("example 2 P8", r, 1, 3, '{7});
          check("example 2 pictures", r.passes[1].pictures, 3);
          check("example 2 current bytes", r.cur_bytes, 4 * 256);
          check("example 2 entry of (3, 1)", r.search[7].entry, 3);
        end
        3: begin
          check("example 3 passes", r.passes.size(), 2);
          check("example 3 pictures", {r.passes[1].pictures, r.passes[0].pictures}, 4'b1001);
          check_window("example 3 B2 of A", r, 0, 1, '{1});
          check_window("example 3 P-8", r, 0, 2, '{4});
          check_window("example 3 B2 of B", r, 1, 0, '{2});
          check_window("example 3 P8", r, 1, 3, '{7});
          check("example 3 current bytes", r.cur_bytes, 2 * 256);
        end
        default: begin
          check($sformatf("example %0d passes", n), r.passes.size(), 2);
          check($sformatf("example %0d groups", n), r.passes[0].groups.size() * 10 +
                r.passes[1].groups.size(), 22);
          check($sformatf("example %0d pass 1 first group", n), r.passes[1].groups[0], 2);
          check($sformatf("example %0d windows", n), r.passes[0].windows.size() +
                r.passes[1].windows.size(), 8);
          check_window($sformatf("example %0d P-16", n), r, 1, 0, '{8});
          check_window($sformatf("example %0d P32", n), r, 1, 3, '{13});
        end
      endcase
      // One window read per window and stripe: a one-block window is all the picture's tiles
      check($sformatf("example %0d reference bytes", n), r.ref_bytes,
            256 * (r.passes[0].windows.size() +
                   (r.passes.size() > 1 ? r.passes[1].windows.size() : 0)));
    end
  endtask

  // Pictures defined by formulas, shared with the Python cross-check
  function automatic int ref_formula(int kind, int x, int y);
    if (kind == 0) return (x * 37 + y * 91 + ((x * y) % 13) * 7) & 255;
    if (kind == 1) return (x * 23 + y * 59 + ((x + 3 * y) % 11) * 13) & 255;
    return ref_formula(kind % 2, x + 3 * kind, y + kind);
  endfunction

  function automatic int ref_formula10(int kind, int x, int y);
    if (kind == 0) return (x * 151 + y * 367 + ((x * y) % 29) * 23) & 1023;
    return (x * 89 + y * 233 + ((x + 5 * y) % 17) * 41) & 1023;
  endfunction

  // Ten-bit scenes of crosscheck.py: "wrap" and "bright" (a dark reference)
  function automatic int ref_scene10(bit bright, int kind, int x, int y);
    return bright ? ref_formula10(kind, x, y) >> 2 : ref_formula10(kind, x, y);
  endfunction

  function automatic int cur_scene10(bit bright, int w, int x, int y);
    int moved;
    moved = ref_formula10(0, x + 1 < w ? x + 1 : w - 1, y > 1 ? y - 2 : 0);
    if (bright) return 1023 - (moved >> 2) - ((x ^ y) & 3);
    return (moved + (((3 * x) ^ y) & 7)) & 1023;
  endfunction

  // Jobs with further references from the job and search lines of the cross-check:
  // pictures of stride 4, record, temporal and table areas of their own per job
  function automatic bit [31:0] multi_record(int j, int k);
    return 32'h12000 + 32'h200 * (j - 8) + 32'h20 * k;
  endfunction

  function automatic bit [31:0] multi_table(int j);
    return 32'h16000 + 32'h10 * (j - 8);
  endfunction

  task automatic load_multi_jobs(output int first, output int count);
    int fd;
    string line;
    string word;
    int values[$];
    int j;
    int k;
    int s;
    int e;
    int b;
    bit [31:0] words[5];
    wme_desc d[int];
    wme_table_entry entry;
    first = -1;
    count = 0;
    fd = $fopen("dv/model/crosscheck_expected.txt", "r");
    if (fd == 0) return;
    for (int kind = 0; kind < 8; kind++)
      for (int y = 0; y < 64; y++)
        for (int x = 0; x < 64; x++)
          model.mem.write8(pixel_addr(32'h10000 + 32'h40 * kind, 4, x, y),
                           byte'(ref_formula(kind, x, y)));
    while ($fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", word));
      if (word == "job") begin
        line_values(line.substr(3, line.len() - 1), values);
        j = values[0];
        if (first < 0) first = j;
        count++;
        d[j] = base_desc(values[1], values[2]);
        d[j].stride = 4;
        d[j].range_x = values[3];
        d[j].range_y = values[4];
        d[j].refine_x = values[5];
        d[j].refine_y = values[6];
        d[j].lambda = values[7];
        d[j].level_cplus = values[8][0];
        d[j].frac_enable = values[9][0];
        d[j].pair = values[10][0];
        d[j].pairing = values[11][0];
        d[j].merged = values[12][0];
        d[j].aggregate = values[13][0];
        d[j].pred_enable = 8'h83;
        d[j].refs_a = 0;
        d[j].refs_b = 0;
        d[j].cur_a = 32'h10400 + 32'h80 * (j - 8);
        d[j].cur_b = d[j].cur_a + 32'h40;
        d[j].search_table = multi_table(j);
        d[j].cookie = 32'hC0DE0000 + 32'(j);
        for (int y = 0; y < d[j].height; y++)
        for (int x = 0; x < d[j].width; x++) begin
          model.mem.write8(pixel_addr(d[j].cur_a, 4, x, y), byte'((ref_formula(
                           0, x + 2 < d[j].width ? x + 2 : d[j].width - 1, y > 0 ? y - 1 : 0
                           ) + ((x ^ y) & 3)) & 255));
          model.mem.write8(pixel_addr(d[j].cur_b, 4, x, y), byte'((ref_formula(
                           0, x > 0 ? x - 1 : 0, y + 1 < d[j].height ? y + 1 : d[j].height - 1
                           ) + ((x + 2 * y) & 3)) & 255));
        end
      end else if (word == "search") begin
        line_values(line.substr(6, line.len() - 1), values);
        j = values[0];
        k = values[1];
        s = k % 4;
        for (b = 0; 6 + 2 * b + 1 < values.size(); b++)
          write_vector(32'h14000 + 32'h100 * (j - 8) + 32'h10 * k, b, values[6+2*b],
                       values[7+2*b]);
        if (k < 4) begin
          if (s < 2) d[j].refs_a = s + 1;
          else d[j].refs_b = s - 1;
          d[j].ref_pic[s] = 32'h10000 + 32'h40 * values[2];
          d[j].record[s] = multi_record(j, k);
          d[j].temporal[s] = 32'h14000 + 32'h100 * (j - 8) + 32'h10 * k;
          d[j].dist_cur[s] = values[3];
          d[j].dist_src[s] = values[4];
        end else begin
          d[j].more_refs[s] = k / 4;
        end
      end
    end

    // Table entries where the cross-check places them, with a pattern in the words the
    // block must leave alone or overwrite
    foreach (d[j]) begin
      for (int t = 0; t < 8 * 12; t++) model.mem.write32((maddr_t'(d[j].search_table) << 6) + 4 * t,
                                                     32'h5A5A_0000 + 32'(t));
      $rewind(fd);
      while ($fgets(line, fd) > 0) begin
        void'($sscanf(line, "%s", word));
        if (word != "search") continue;
        line_values(line.substr(6, line.len() - 1), values);
        if (values[0] != j || values[1] < 4) continue;
        k = values[1];
        entry = new();
        entry.ref_pic = 32'h10000 + 32'h40 * values[2];
        entry.record = multi_record(j, k);
        entry.temporal = 32'h14000 + 32'h100 * (j - 8) + 32'h10 * k;
        entry.spatial = 32'h0BAD_0000 + 32'(k);
        entry.dist_cur = values[3];
        entry.dist_src = values[4];
        entry.pack(words);
        e = values[5];
        for (int w = 0; w < 5; w++)
        model.mem.write32((maddr_t'(d[j].search_table) << 6) + 32 * e + 4 * w, words[w]);
      end
      put_desc(j, d[j]);
    end
    $fclose(fd);
  endtask

  // Pass, traffic, centre, sums and table lines of a job with further references
  function automatic void check_multi_line(string word, int values[$]);
    wme_job_result r;
    bit [255:0] entry;
    string tag;
    int at;
    int found;
    bit [31:0] words[5];
    r = model.results[values[0]];
    tag = $sformatf("crosscheck job %0d", values[0]);
    case (word)
      "pass": begin
        if (values[1] >= r.passes.size()) begin
          check({tag, " pass present"}, values[1], r.passes.size() - 1);
          return;
        end
        at = 2;
        check($sformatf("%s pass %0d groups", tag, values[1]), r.passes[values[1]].groups.size(),
              values[at]);
        for (int g = 0; g < values[at]; g++)
          if (g < r.passes[values[1]].groups.size())
            check($sformatf("%s pass %0d group %0d", tag, values[1], g),
                  r.passes[values[1]].groups[g], values[at+1+g]);
        at += values[at] + 1;
        check($sformatf("%s pass %0d windows", tag, values[1]), r.passes[values[1]].windows.size(),
              values[at]);
        at++;
        foreach (r.passes[values[1]].windows[w]) begin
          if (at >= values.size()) break;
          check($sformatf("%s pass %0d window %0d sharing", tag, values[1], w),
                r.passes[values[1]].windows[w].searches.size(), values[at]);
          foreach (r.passes[values[1]].windows[w].searches[m])
            if (m < values[at])
              check($sformatf("%s pass %0d window %0d search %0d", tag, values[1], w, m),
                    r.passes[values[1]].windows[w].searches[m], values[at+1+m]);
          check($sformatf("%s pass %0d window %0d reference", tag, values[1], w),
                r.passes[values[1]].windows[w].ref_pic, r.ref_addr(values[at+1]));
          for (int m = 0; m < values[at]; m++)
            check($sformatf("%s search %0d pass", tag, values[at+1+m]),
                  r.search[values[at+1+m]].pass, values[1]);
          at += values[at] + 1;
        end
      end
      "traffic": begin
        if (values[1] >= r.passes.size()) return;
        check($sformatf("%s pass %0d reference bytes", tag, values[1]),
              r.passes[values[1]].ref_bytes, values[2]);
        check($sformatf("%s pass %0d current bytes", tag, values[1]),
              r.passes[values[1]].cur_bytes, values[3]);
      end
      "centre": begin
        check($sformatf("%s search %0d row %0d cx", tag, values[1], values[2]),
              r.search[values[1]].cx[values[2]], values[3]);
        check($sformatf("%s search %0d row %0d cy", tag, values[1], values[2]),
              r.search[values[1]].cy[values[2]], values[4]);
      end
      "sums": begin
        entry = r.completion();
        check({tag, " completion status"}, entry[23:16], StatusValid);
        for (int i = 0; i < 6; i++)
          check($sformatf("%s completion word %0d", tag, i + 2), entry[64+32*i+:32], values[1+i]);
      end
      "table": begin
        found = 0;
        foreach (r.sum_writes[i]) begin
          if (r.sum_writes[i].entry != values[1]) continue;
          found++;
          check($sformatf("%s entry %0d sum address", tag, values[1]), r.sum_writes[i].addr,
                (maddr_t'(multi_table(values[0])) << 6) + 32 * values[1] + 16);
          check($sformatf("%s entry %0d sum strobes", tag, values[1]), r.sum_writes[i].strobe,
                16'h0FF0);
          check($sformatf("%s entry %0d cost sum", tag, values[1]), r.sum_writes[i].data[32+:32],
                values[2]);
          check($sformatf("%s entry %0d bi sum", tag, values[1]), r.sum_writes[i].data[64+:32],
                values[3]);
          check($sformatf("%s entry %0d sum pass", tag, values[1]), r.sum_writes[i].pass,
                r.search[r.sum_writes[i].search].pass);
        end
        check($sformatf("%s entry %0d sum writes", tag, values[1]), found, 1);
        at = values[1];
        check($sformatf("%s entry %0d word 5", tag, at), model.mem.read32(r.entry_addr(at) + 20),
              values[2]);
        check($sformatf("%s entry %0d word 6", tag, at), model.mem.read32(r.entry_addr(at) + 24),
              values[3]);
        check($sformatf("%s entry %0d word 7", tag, at), model.mem.read32(r.entry_addr(at) + 28),
              32'h5A5A_0000 + 32'(8 * at + 7));
        if (at < r.entries.size()) begin
          r.entries[at].pack(words);
          for (int w = 0; w < 5; w++)
            check($sformatf("%s entry %0d word %0d", tag, at, w),
                  model.mem.read32(r.entry_addr(at) + 4 * w), words[w]);
        end
      end
      default: check({tag, " line kind ", word}, 0, 1);
    endcase
  endfunction

  // Jobs of crosscheck.py against its records in crosscheck_expected.txt
  task automatic case_crosscheck();
    wme_desc d[8];
    int fd;
    int bi;
    int lines;
    int area_lines;
    int multi_first;
    int multi_count;
    int kinds[string];
    string word;
    int empty_sets;
    int area_values[$];
    string line;
    bit [511:0] rec;
    wme_job_result r;
    fresh_model();
    for (int i = 0; i < 64; i++) model.cost_table[i] = 8'((i * 3) & 255);
    for (int y = 0; y < 40; y++)
      for (int x = 0; x < 48; x++) begin
        model.mem.write8(pixel_addr(32'h2000, 3, x, y), byte'(ref_formula(0, x, y)));
        model.mem.write8(pixel_addr(32'h3000, 3, x, y), byte'(ref_formula(1, x, y)));
      end
    d[0] = base_desc(40, 24);
    d[0].refs_a = 2;
    d[0].frac_enable = 1;
    d[0].range_x = 6;
    d[0].range_y = 4;
    d[0].refine_x = 2;
    d[0].refine_y = 2;
    d[0].lambda = 20;
    d[0].pred_enable = 8'h83;
    d[0].temporal[1] = 32'h5000;
    d[1] = base_desc(40, 40);
    d[1].level_cplus = 1;
    d[1].frac_enable = 1;
    d[1].range_x = 8;
    d[1].range_y = 4;
    d[1].refine_x = 3;
    d[1].refine_y = 1;
    d[1].lambda = 7;
    d[1].pred_enable = 8'h81;
    d[2] = base_desc(24, 18);
    d[2].refs_a = 2;
    d[2].range_x = 5;
    d[2].range_y = 3;
    d[2].refine_x = 5;
    d[2].refine_y = 3;
    d[2].lambda = 40;
    d[2].pred_enable = 8'h02;
    for (int j = 0; j < 3; j++) begin
      d[j].stride = 3;
      d[j].cur_a  = 32'h1000 + 32'h100 * j;
      for (int y = 0; y < d[j].height; y++)
      for (int x = 0; x < d[j].width; x++)
      model.mem.write8(pixel_addr(d[j].cur_a, 3, x, y), byte'((ref_formula(
                       0, x + 2 < d[j].width ? x + 2 : d[j].width - 1, y > 0 ? y - 1 : 0
                       ) + ((x ^ y) & 3)) & 255));
      for (int b = 0; b < 9; b++) begin
        write_vector(32'h5000, b, 9, -5);
        write_vector(32'h5100, b, -30, 14);
      end
      if (j == 1) d[j].temporal[0] = 32'h5100;
      d[j].record[0] = 32'h4000 + 32'h40 * j;
      d[j].record[1] = 32'h4400 + 32'h40 * j;
      put_desc(j, d[j]);
    end
    model.set_filter('{0, 1, -5, 20, 20, -5, 1, 0}, 5, 6);
    model.run(0, 1);
    model.set_filter('{-1, 4, -11, 40, 40, -11, 4, -1}, 6, 8);
    model.run(1, 1);
    model.set_filter('{0, 1, -5, 20, 20, -5, 1, 0}, 5, 6);
    model.run(2, 1);

    // Aggregating jobs on pictures of their own size
    d[3] = base_desc(104, 88);
    d[3].refs_a = 2;
    d[3].frac_enable = 1;
    d[3].range_x = 10;
    d[3].range_y = 6;
    d[3].refine_x = 2;
    d[3].refine_y = 2;
    d[3].lambda = 12;
    d[3].pred_enable = 8'h83;
    d[3].stride = 7;
    d[3].cur_a = 32'h7400;
    d[3].ref_pic[0] = 32'h6800;
    d[3].ref_pic[1] = 32'h6C00;
    d[3].temporal[0] = 32'h5200;
    d[3].temporal[1] = 32'h5200;
    d[4] = base_desc(64, 64);
    d[4].range_x = 30;
    d[4].range_y = 16;
    d[4].refine_x = 24;
    d[4].refine_y = 12;
    d[4].lambda = 9;
    d[4].pred_enable = 8'h83;
    d[4].stride = 4;
    d[4].cur_a = 32'h7800;
    d[4].ref_pic[0] = 32'h7000;
    d[4].temporal[0] = 32'h5300;
    for (int j = 3; j < 5; j++) begin
      d[j].level_cplus = 1;
      d[j].aggregate   = 1;
      d[j].record[0]   = 32'h4000 + 32'h40 * j;
      d[j].record[1]   = 32'h4400 + 32'h40 * j;
      for (int y = 0; y < d[j].height; y++)
      for (int x = 0; x < d[j].width; x++) begin
        model.mem.write8(pixel_addr(d[j].ref_pic[0], d[j].stride, x, y), byte'(ref_formula(0, x, y
                         )));
        model.mem.write8(pixel_addr(d[j].ref_pic[1], d[j].stride, x, y), byte'(ref_formula(1, x, y
                         )));
        model.mem.write8(pixel_addr(d[j].cur_a, d[j].stride, x, y), byte'((ref_formula(
                         0, x + 2 < d[j].width ? x + 2 : d[j].width - 1, y > 0 ? y - 1 : 0
                         ) + ((x ^ y) & 3)) & 255));
        // The lower half of job 4 moves by (-3, 2) without noise
        if (j == 4 && y >= 32)
          model.mem.write8(pixel_addr(d[j].cur_a, d[j].stride, x, y), byte'(ref_formula(
                           0, x > 3 ? x - 3 : 0, y + 2 < d[j].height ? y + 2 : d[j].height - 1)));
      end
      put_desc(j, d[j]);
    end
    for (int by = 0; by < 6; by++)
      for (int bx = 0; bx < 7; bx++)
        case ((bx + 3 * by) % 4)
          0: write_vector(32'h5200, 7 * by + bx, 16, 8);
          1: write_vector(32'h5200, 7 * by + bx, 0, 0);
          2: write_vector(32'h5200, 7 * by + bx, -30, 14);
          default: write_vector(32'h5200, 7 * by + bx, 6, -10);
        endcase
    for (int b = 0; b < 16; b++) write_vector(32'h5300, b, 9, -5);
    model.run(3, 2);

    // Ten-bit jobs, each picture in its own two planes
    d[5] = base_desc(48, 40);
    d[5].level_cplus = 1;
    d[5].frac_enable = 1;
    d[5].range_x = 8;
    d[5].range_y = 4;
    d[5].refine_x = 3;
    d[5].refine_y = 2;
    d[5].lambda = 11;
    d[5].cur_a = 32'h8000;
    d[5].ref_pic[0] = 32'h8100;
    d[5].temporal[0] = 32'h5400;
    d[6] = base_desc(40, 24);
    d[6].refs_a = 2;
    d[6].frac_enable = 1;
    d[6].range_x = 6;
    d[6].range_y = 4;
    d[6].refine_x = 2;
    d[6].refine_y = 2;
    d[6].lambda = 20;
    d[6].cur_a = 32'h8200;
    d[6].ref_pic[0] = 32'h8300;
    d[6].ref_pic[1] = 32'h8400;
    d[6].temporal[0] = 32'h5440;
    d[6].temporal[1] = 32'h5440;
    d[7] = base_desc(64, 64);
    d[7].level_cplus = 1;
    d[7].aggregate = 1;
    d[7].range_x = 8;
    d[7].range_y = 8;
    d[7].refine_x = 3;
    d[7].refine_y = 3;
    d[7].lambda = 30;
    d[7].cur_a = 32'h8500;
    d[7].ref_pic[0] = 32'h8600;
    d[7].temporal[0] = 32'h5480;
    for (int j = 5; j < 8; j++) begin
      d[j].depth10 = 1;
      d[j].pred_enable = 8'h83;
      d[j].record[0] = 32'h4000 + 32'h40 * j;
      d[j].record[1] = 32'h4400 + 32'h40 * j;
      for (int y = 0; y < d[j].height; y++)
      for (int x = 0; x < d[j].width; x++) begin
        write_sample10(d[j].cur_a, d[j].stride, d[j].height, x, y, cur_scene10(
                       j == 7, d[j].width, x, y));
        for (int k = 0; k < d[j].refs_a; k++)
        write_sample10(d[j].ref_pic[k], d[j].stride, d[j].height, x, y, ref_scene10(j == 7, k, x, y
                       ));
      end
      put_desc(j, d[j]);
    end
    for (int b = 0; b < 9; b++) write_vector(32'h5400, b, -14, 10);
    for (int b = 0; b < 6; b++) write_vector(32'h5440, b, 9, -5);
    for (int b = 0; b < 16; b++) write_vector(32'h5480, b, 6, -10);
    model.set_filter('{-1, 4, -11, 40, 40, -11, 4, -1}, 6, 8);
    model.run(5, 1);
    model.set_filter('{0, 1, -5, 20, 20, -5, 1, 0}, 5, 6);
    model.run(6, 2);

    // Jobs with further references, each with its search table
    load_multi_jobs(multi_first, multi_count);
    check("crosscheck further-reference jobs", multi_first == 8 && multi_count == 8, 1);
    model.run(multi_first, multi_count);

    for (int j = 0; j < 8 + multi_count; j++)
      check($sformatf("crosscheck job %0d reason", j), model.results[j].reason, 0);
    fd = $fopen("dv/model/crosscheck_expected.txt", "r");
    if (fd == 0) begin
      check("crosscheck file", 0, 1);
      return;
    end
    lines = 0;
    area_lines = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      int values[31];
      int fields[$];
      if (line[0] == "#") continue;
      void'($sscanf(line, "%s", word));
      kinds[word]++;
      if (word == "job" || word == "search") continue;
      if (word.len() > 7 && word.substr(0, 6) == "chroma_") continue;
      if (word == "pass" || word == "traffic" || word == "centre" || word == "sums" ||
          word == "table") begin
        line_values(line.substr(word.len(), line.len() - 1), fields);
        check_multi_line(word, fields);
        continue;
      end

      // Area line: job, list, area column and row, then valid, x, y and cost per partition
      if (line.substr(0, 3) == "area") begin
        area_lines++;
        line_values(line.substr(4, line.len() - 1), area_values);
        if (area_values.size() != 40) begin
          check("crosscheck area line length", area_values.size(), 40);
          continue;
        end
        r   = model.results[area_values[0]];
        rec = r.search[area_values[1]].area[area_values[3]*r.aw+area_values[2]];
        check_area($sformatf(
                   "crosscheck job %0d list %0d area (%0d,%0d)",
                   area_values[0],
                   area_values[1],
                   area_values[2],
                   area_values[3]
                   ), rec, area_values, 4);
        check("crosscheck area in memory", model.mem.read512(
              r.area_addr(area_values[1], area_values[3] * r.aw + area_values[2])) == rec, 1);
        continue;
      end
      lines++;
      void'($sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8],
          values[9],
          values[10],
          values[11],
          values[12],
          values[13],
          values[14],
          values[15],
          values[16],
          values[17],
          values[18],
          values[19],
          values[20],
          values[21],
          values[22],
          values[23],
          values[24],
          values[25],
          values[26],
          values[27],
          values[28],
          values[29],
          values[30]
      ));
      r = model.results[values[0]];
      rec = r.search[values[2]].rec[values[1]];
      if (values[0] >= 8)
        check($sformatf(
              "crosscheck job %0d block %0d search %0d in memory", values[0], values[1], values[2]),
              model.mem.read512(r.record_addr(values[2], values[1])) == rec, 1);
      for (int p = 0; p < 9; p++)
      check_partition($sformatf(
                      "crosscheck job %0d block %0d search %0d", values[0], values[1], values[2]),
                      rec, p, values[3+3*p], values[4+3*p], values[5+3*p]);
      bi = values[30];
      check($sformatf(
            "crosscheck job %0d block %0d search %0d bi valid", values[0], values[1], values[2]),
            rec[488], bi >= 0);
      if (bi >= 0)
        check($sformatf("crosscheck job %0d block %0d bi cost", values[0], values[1]), rec[468+:20],
              bi);
    end
    $fclose(fd);
    check("crosscheck lines", lines, 29 + 2 * 42 + 9 + 2 * 6 + 16 + 340);
    check("crosscheck area lines", area_lines, 10 + 8);
    check("crosscheck pass lines", kinds["pass"], 13);
    check("crosscheck traffic lines", kinds["traffic"], 13);
    check("crosscheck centre lines", kinds["centre"], 96);
    check("crosscheck sums lines", kinds["sums"], 8);
    check("crosscheck table lines", kinds["table"], 33);
    for (int j = 8; j < 16; j++) begin
      check($sformatf("crosscheck job %0d passes", j), model.results[j].passes.size(),
            (j == 11 || j == 12 || j == 14) ? 2 : (j == 15) ? 3 : 1);
      check($sformatf("crosscheck job %0d sum writes", j), model.results[j].sum_writes.size(),
            model.results[j].desc.table_entries());
      check($sformatf("crosscheck job %0d table bytes", j), model.results[j].table_bytes,
            64 * ((model.results[j].desc.table_entries() + 1) / 2));
    end
    // Three entries of job 8 take two bursts; job 14 writes 8 by 17 records and 6 sums
    check("crosscheck job 8 table bytes", model.results[8].table_bytes, 128);
    check("crosscheck job 14 write bytes", model.results[14].write_bytes,
          32 + 8 * 17 * 64 + 6 * 16);

    // The jobs must reach the cases they were chosen for
    empty_sets = 0;
    for (int s = 0; s < 2; s++)
      foreach (model.results[3].search[s].area_empty[a])
        empty_sets += $countones(model.results[3].search[s].area_empty[a]);
    check("crosscheck empty candidate sets seen", empty_sets > 0, 1);
    check("crosscheck write bytes", model.results[3].write_bytes, 32 + 2 * 64 * (42 + 4));
    check("crosscheck 64x64 cost bit 21", model.results[7].search[0].area[0][486], 1);
    check("crosscheck 10-bit cur bytes", model.results[7].cur_bytes, 5 * 64 * 16);
  endtask

  // Chroma planes: Cb and Cr pairs in the luma tile format after the luma planes, and at
  // 10 bits their own LSB plane after them
  function automatic bit [31:0] chroma_base(bit [31:0] base, int stride, int h, bit depth10);
    return base + 32'(stride) * 32'((h + 3) / 4 + (depth10 ? (h + 15) / 16 : 0));
  endfunction

  function automatic maddr_t chroma_addr(bit [31:0] base, int stride, int h, bit depth10, int c,
                                         int u, int y);
    return pixel_addr(chroma_base(base, stride, h, depth10), stride, 2 * u + c, y);
  endfunction

  function automatic maddr_t chroma_low_addr(bit [31:0] base, int stride, int h, int c, int u,
                                             int y);
    maddr_t plane;
    int column;
    column = 2 * u + c;
    plane = (maddr_t'(chroma_base(base, stride, h, 1)) + maddr_t'(stride) * maddr_t'(
        ((h + 1) / 2 + 3) / 4)) << 6;
    return plane + maddr_t'((y / 16) * stride * 64 + (column / 16) * 64 + ((y % 16) / 4) * 16 +
                            (y % 4) * 4 + (column % 16) / 4);
  endfunction

  function automatic void write_chroma(bit [31:0] base, int stride, int h, bit depth10, int c,
                                       int u, int y, int value);
    byte unsigned low;
    maddr_t where;
    if (!depth10) begin
      model.mem.write8(chroma_addr(base, stride, h, 0, c, u, y), byte'(value));
      return;
    end
    model.mem.write8(chroma_addr(base, stride, h, 1, c, u, y), byte'(value >> 2));
    where = chroma_low_addr(base, stride, h, c, u, y);
    low = model.mem.read8(where);
    low[2*((2*u+c)%4)+:2] = 2'(value);
    model.mem.write8(where, low);
  endfunction

  // Tile bytes past the chroma picture's right and bottom edges, which no search may use
  function automatic void write_chroma_margin(bit [31:0] base, int stride, int w, int h,
                                              bit depth10);
    int pairs;
    int rows;
    pairs = (w + 1) / 2;
    rows = (h + 1) / 2;
    for (int y = 0; y < 4 * ((rows + 3) / 4); y++)
    for (int u = 0; u < 8 * ((w + 15) / 16); u++)
    if (u >= pairs || y >= rows)
      for (int c = 0; c < 2; c++)
        write_chroma(base, stride, h, depth10, c, u, y, depth10 ? 1021 : 253);
  endfunction

  // Chroma texture of crosscheck.py
  function automatic int chroma_formula(int kind, int c, int x, int y);
    return (x * 41 + y * 67 + c * 97 + ((x * y + 3 * c + kind) % 7) * 19 + 61 * kind) & 255;
  endfunction

  function automatic int chroma_formula10(int kind, int c, int x, int y);
    return (x * 173 + y * 311 + c * 421 + ((x * y + 5 * c + kind) % 13) * 37 + 211 * kind) & 1023;
  endfunction

  function automatic int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  function automatic int max_int(int a, int b);
    return a > b ? a : b;
  endfunction

  // Scenes of the chroma jobs of crosscheck.py: luma of reference kind (-1 for the
  // current picture), then chroma
  function automatic int scene_luma(int scene, int kind, int w, int h, int x, int y);
    case (scene)
      0: begin
        if (kind >= 0) return ref_formula(kind, x, y);
        // Picture B of a pair is kind -2
        if (kind == -2)
          return (ref_formula(0, max_int(x - 1, 0), min_int(y + 1, h - 1)) + ((x + 2 * y) & 3)) &
              255;
        return (ref_formula(0, min_int(x + 2, w - 1), max_int(y - 1, 0)) + ((x ^ y) & 3)) & 255;
      end
      1: begin
        if (kind >= 0) return ref_formula10(kind, x, y);
        return cur_scene10(0, w, x, y);
      end
      2: return kind >= 0 ? 90 : 100;
      3: begin
        if (kind >= 0) return ref_formula(kind, x, y);
        return ref_formula(0, min_int(x + 7, w - 1), min_int(y + 5, h - 1));
      end
      default: begin
        if (kind >= 0) return ref_formula10(kind, x, y);
        return ref_formula10(0, min_int(x + 1, w - 1), max_int(y - 44, 0));
      end
    endcase
  endfunction

  function automatic int scene_chroma(int scene, int kind, int c, int cw, int ch, int x, int y);
    case (scene)
      0: begin
        if (kind >= 0) return chroma_formula(kind, c, x, y);
        if (kind == -2)
          return (chroma_formula(0, c, max_int(x - 1, 0), min_int(y + 1, ch - 1)) +
                  ((x + 2 * y + c) & 3)) & 255;
        return (chroma_formula(0, c, min_int(x + 1, cw - 1), y) + ((x + y + c) & 3)) & 255;
      end
      1: begin
        if (kind >= 0) return chroma_formula10(kind, c, x, y);
        return (chroma_formula10(0, c, min_int(x + 1, cw - 1), max_int(y - 1, 0)) +
                ((x ^ y ^ c) & 7)) & 1023;
      end
      2: return kind >= 0 ? 100 + 3 * kind + c : 120 + c;
      3: begin
        if (kind >= 0) return chroma_formula(kind, c, x, y);
        return chroma_formula(0, c, min_int(x + 4, cw - 1), min_int(y + 3, ch - 1));
      end
      default: begin
        if (kind >= 0) return chroma_formula10(kind, c, x, y);
        return chroma_formula10(0, c, x, max_int(y - 22, 0));
      end
    endcase
  endfunction

  // Picture with its chroma: kind -1 is the current picture
  function automatic void write_scene(bit [31:0] base, int scene, int kind, int w, int h);
    bit depth10;
    int stride;
    int cw;
    int ch;
    depth10 = scene == 1 || scene == 4;
    stride = (w + 15) / 16;
    cw = (w + 1) / 2;
    ch = (h + 1) / 2;
    for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++)
    if (depth10) write_sample10(base, stride, h, x, y, scene_luma(scene, kind, w, h, x, y));
    else
      model.mem.write8(pixel_addr(base, stride, x, y), byte'(scene_luma(scene, kind, w, h, x, y)));
    write_chroma_margin(base, stride, w, h, depth10);
    for (int c = 0; c < 2; c++)
    for (int y = 0; y < ch; y++)
    for (int u = 0; u < cw; u++)
    write_chroma(base, stride, h, depth10, c, u, y, scene_chroma(
                 scene, kind, c, cw, ch, u, y));
  endfunction

  // Chroma jobs of crosscheck.py in a ring of their own, each with its chroma filter
  task automatic case_crosscheck_chroma();
    int fd;
    string line;
    string word;
    int values[$];
    int fields[$];
    int taps[ChromaPhases][ChromaTaps];
    int shift[int];
    int scene;
    int j;
    int records;
    int expected_records;
    int kinds[string];
    bit [31:0] base;
    bit [511:0] rec;
    bit [255:0] entry;
    string tag;
    wme_desc d[int];
    int filter[int][$];
    wme_job_result r;
    fresh_model();
    for (int i = 0; i < 64; i++) model.cost_table[i] = 8'((i * 3) & 255);
    fd = $fopen("dv/model/crosscheck_expected.txt", "r");
    if (fd == 0) begin
      check("chroma crosscheck file", 0, 1);
      return;
    end
    while ($fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", word));
      if (word != "chroma_job") continue;
      line_values(line.substr(word.len(), line.len() - 1), values);
      if (values.size() != 19 + 32) begin
        check("chroma job line length", values.size(), 19 + 32);
        continue;
      end
      j = values[0];
      scene = values[4];
      base = 32'h20000 + 32'h800 * j;
      d[j] = base_desc(values[1], values[2]);
      d[j].depth10 = values[3][0];
      d[j].chroma_weight = values[5];
      d[j].range_x = values[6];
      d[j].range_y = values[7];
      d[j].refine_x = values[8];
      d[j].refine_y = values[9];
      d[j].lambda = values[10];
      d[j].refs_a = values[11];
      d[j].level_cplus = values[12][0];
      d[j].merged = values[13][0];
      d[j].frac_enable = 1;
      d[j].pred_enable = 8'h83;
      d[j].cur_a = base;
      d[j].ref_pic[0] = base + 32'h200;
      d[j].ref_pic[1] = base + 32'h400;
      d[j].temporal[0] = base + 32'h600;
      d[j].temporal[1] = base + 32'h640;
      d[j].record[0] = 32'h40000 + 32'h100 * j;
      d[j].record[1] = 32'h40080 + 32'h100 * j;
      d[j].cookie = 32'hC0DE0C00 + 32'(j);
      write_scene(d[j].cur_a, scene, -1, d[j].width, d[j].height);
      for (int k = 0; k < d[j].refs_a; k++)
        write_scene(d[j].ref_pic[k], scene, k, d[j].width, d[j].height);
      for (int b = 0; b < d[j].blocks_x() * d[j].blocks_y(); b++) begin
        write_vector(d[j].temporal[0], b, values[14], values[15]);
        write_vector(d[j].temporal[1], b, values[16], values[17]);
      end
      shift[j] = values[18];
      filter[j] = values[19:50];
      put_desc(j, d[j]);
    end

    // One job at a time, so that each runs with its own filter
    foreach (d[i]) begin
      for (int p = 0; p < ChromaPhases; p++)
        for (int k = 0; k < ChromaTaps; k++) taps[p][k] = filter[i][4*p+k];
      model.set_chroma_filter(taps, shift[i]);
      model.run(i, 1);
      check($sformatf("chroma crosscheck job %0d reason", i), model.results[i].reason, 0);
    end
    check("chroma crosscheck jobs", d.num(), 8);

    $rewind(fd);
    records = 0;
    while ($fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", word));
      if (word.len() < 8 || word.substr(0, 6) != "chroma_" || word == "chroma_job") continue;
      if (word.len() > 13 && word.substr(0, 12) == "chroma_multi_") continue;
      kinds[word]++;
      line_values(line.substr(word.len(), line.len() - 1), fields);
      if (!model.results.exists(fields[0])) begin
        check({"chroma crosscheck job of ", word}, fields[0], -1);
        continue;
      end
      r = model.results[fields[0]];
      tag = $sformatf("chroma crosscheck job %0d", fields[0]);
      case (word)
        "chroma_record": begin
          if (fields.size() != 31) begin
            check({tag, " record line length"}, fields.size(), 31);
            continue;
          end
          records++;
          rec = r.search[fields[2]].rec[fields[1]];
          tag = $sformatf("%s block %0d search %0d", tag, fields[1], fields[2]);
          for (int p = 0; p < 9; p++)
            check_partition(tag, rec, p, fields[3+3*p], fields[4+3*p], fields[5+3*p]);
          check({tag, " bi valid"}, rec[488], fields[30] >= 0);
          if (fields[30] >= 0) check({tag, " bi cost"}, rec[468+:20], fields[30]);
          check({tag, " frac bit"}, rec[489], 1);
          check({tag, " chroma bit"}, rec[490], 1);
          check({tag, " upper zero"}, rec[511:491], 0);
          check({tag, " in memory"}, model.mem.read512(r.record_addr(fields[2], fields[1])) == rec,
                1);
        end
        "chroma_sums": begin
          entry = r.completion();
          check({tag, " status"}, entry[23:16], StatusValid);
          check({tag, " cost sum 0"}, entry[64+:32], fields[1]);
          check({tag, " cost sum 1"}, entry[96+:32], fields[2]);
          check({tag, " bi sum"}, entry[192+:32], fields[3]);
        end
        "chroma_traffic": begin
          check({tag, " reference bytes"}, r.ref_bytes, fields[1]);
          check({tag, " current bytes"}, r.cur_bytes, fields[2]);
          check({tag, " chroma reference bytes"}, r.chroma_ref_bytes, fields[3]);
          check({tag, " chroma current bytes"}, r.chroma_cur_bytes, fields[4]);
        end
        default: check({tag, " line kind ", word}, 0, 1);
      endcase
    end
    $fclose(fd);
    expected_records = 0;
    foreach (d[i]) expected_records += d[i].refs_a * d[i].blocks_x() * d[i].blocks_y();
    check("chroma crosscheck records", records, expected_records);
    check("chroma crosscheck record count", expected_records, 74);
    check("chroma crosscheck sums lines", kinds["chroma_sums"], 8);
    check("chroma crosscheck traffic lines", kinds["chroma_traffic"], 8);
  endtask

  // The chroma job of crosscheck.py with further references: a pair with pairing whose
  // shared windows have centres of their own
  task automatic case_crosscheck_chroma_multi();
    int fd;
    string line;
    string word;
    int values[$];
    int taps[ChromaPhases][ChromaTaps];
    int k;
    int s;
    int found;
    int records;
    int kinds[string];
    bit [31:0] pictures;
    bit [31:0] temporal;
    bit [31:0] words[5];
    bit [511:0] rec;
    bit [255:0] entry_bits;
    string tag;
    wme_desc d;
    wme_table_entry entry;
    wme_job_result r;
    fresh_model();
    for (int i = 0; i < 64; i++) model.cost_table[i] = 8'((i * 3) & 255);
    pictures = 32'h30000;
    temporal = 32'h38000;
    fd = $fopen("dv/model/crosscheck_expected.txt", "r");
    if (fd == 0) begin
      check("chroma multi file", 0, 1);
      return;
    end
    d = null;
    while ($fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", word));
      if (word == "chroma_multi_job") begin
        line_values(line.substr(word.len(), line.len() - 1), values);
        if (values.size() != 13 + 32) begin
          check("chroma multi job line length", values.size(), 13 + 32);
          break;
        end
        d = base_desc(values[1], values[2]);
        d.range_x = values[3];
        d.range_y = values[4];
        d.refine_x = values[5];
        d.refine_y = values[6];
        d.lambda = values[7];
        d.level_cplus = values[8][0];
        d.pair = values[9][0];
        d.pairing = values[10][0];
        d.chroma_weight = values[11];
        d.frac_enable = 1;
        d.pred_enable = 8'h83;
        d.refs_a = 0;
        d.refs_b = 0;
        d.cur_a = pictures;
        d.cur_b = pictures + 32'h200;
        d.search_table = 32'h3F000;
        d.cookie = 32'hC0DE0D00;
        for (int p = 0; p < ChromaPhases; p++)
          for (int t = 0; t < ChromaTaps; t++) taps[p][t] = values[13+4*p+t];
        model.set_chroma_filter(taps, values[12]);
        write_scene(d.cur_a, 0, -1, d.width, d.height);
        write_scene(d.cur_b, 0, -2, d.width, d.height);
        for (int kind = 0; kind < 3; kind++)
          write_scene(pictures + 32'h400 + 32'h200 * kind, 0, kind, d.width, d.height);
      end else if (word == "chroma_multi_search" && d != null) begin
        line_values(line.substr(word.len(), line.len() - 1), values);
        k = values[1];
        s = k % 4;
        for (int b = 0; b < d.blocks_x() * d.blocks_y(); b++)
          write_vector(temporal + 32'h10 * k, b, values[4], values[5]);
        if (k < 4) begin
          if (s < 2) d.refs_a = s + 1;
          else d.refs_b = s - 1;
          d.ref_pic[s] = pictures + 32'h400 + 32'h200 * values[2];
          d.record[s] = 32'h3C000 + 32'h40 * k;
          d.temporal[s] = temporal + 32'h10 * k;
        end else begin
          d.more_refs[s] = k / 4;
          entry = new();
          entry.ref_pic = pictures + 32'h400 + 32'h200 * values[2];
          entry.record = 32'h3C000 + 32'h40 * k;
          entry.temporal = temporal + 32'h10 * k;
          put_entry(d.search_table, values[3], entry);
        end
      end
    end
    if (d == null) begin
      check("chroma multi job line", 0, 1);
      $fclose(fd);
      return;
    end
    r = run_one(d);
    check("chroma multi reason", r.reason, 0);
    check("chroma multi passes", r.passes.size(), 1);

    $rewind(fd);
    records = 0;
    while ($fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", word));
      if (word.len() < 14 || word.substr(0, 12) != "chroma_multi_") continue;
      kinds[word]++;
      line_values(line.substr(word.len(), line.len() - 1), values);
      tag = "chroma multi";
      case (word)
        "chroma_multi_job", "chroma_multi_search": ;
        "chroma_multi_pass": begin
          if (values[1] >= r.passes.size()) continue;
          check({tag, " windows"}, r.passes[values[1]].windows.size(), values[2]);
          check({tag, " reference bytes"}, r.passes[values[1]].ref_bytes, values[3]);
          check({tag, " current bytes"}, r.passes[values[1]].cur_bytes, values[4]);
        end
        "chroma_multi_record": begin
          if (values.size() != 31) begin
            check({tag, " record line length"}, values.size(), 31);
            continue;
          end
          records++;
          rec = r.search[values[2]].rec[values[1]];
          tag = $sformatf("%s block %0d search %0d", tag, values[1], values[2]);
          for (int p = 0; p < 9; p++)
            check_partition(tag, rec, p, values[3+3*p], values[4+3*p], values[5+3*p]);
          check({tag, " bi valid"}, rec[488], values[30] >= 0);
          if (values[30] >= 0) check({tag, " bi cost"}, rec[468+:20], values[30]);
          check({tag, " chroma bit"}, rec[490], 1);
          check({tag, " in memory"}, model.mem.read512(r.record_addr(values[2], values[1])) == rec,
                1);
        end
        "chroma_multi_centre": begin
          check($sformatf("%s search %0d cx", tag, values[1]), r.search[values[1]].cx[values[2]],
                values[3]);
          check($sformatf("%s search %0d cy", tag, values[1]), r.search[values[1]].cy[values[2]],
                values[4]);
        end
        "chroma_multi_sums": begin
          entry_bits = r.completion();
          for (int i = 0; i < 6; i++)
            check($sformatf("%s completion word %0d", tag, i + 2), entry_bits[64+32*i+:32],
                  values[1+i]);
        end
        "chroma_multi_table": begin
          found = 0;
          foreach (r.sum_writes[i]) begin
            if (r.sum_writes[i].entry != values[1]) continue;
            found++;
            check({tag, " table cost sum"}, r.sum_writes[i].data[32+:32], values[2]);
            check({tag, " table bi sum"}, r.sum_writes[i].data[64+:32], values[3]);
          end
          check({tag, " table sum writes"}, found, 1);
        end
        default: check({tag, " line kind ", word}, 0, 1);
      endcase
    end
    $fclose(fd);
    check("chroma multi records", records, 5 * d.blocks_x() * d.blocks_y());
    check("chroma multi record lines", records, 30);
    check("chroma multi centre lines", kinds["chroma_multi_centre"], 5);
    check("chroma multi table lines", kinds["chroma_multi_table"], 1);
    check("chroma multi sums lines", kinds["chroma_multi_sums"], 1);
    check("chroma multi pass lines", kinds["chroma_multi_pass"], 1);
  endtask

  // Bilinear chroma sample at phase (3, 5): rows 5 I(x, y) + 3 I(x + 1, y), then
  // 3 Craw(y) + 5 Craw(y + 1), rounded by 32 and shifted by 6
  task automatic case_chroma_sample();
    wme_chroma plane;
    int cb[4] = '{10, 50, 90, 200};
    int cr[4] = '{7, 0, 255, 3};
    int example[4] = '{100, 120, 80, 60};
    int taps[ChromaPhases][ChromaTaps];
    fresh_model();
    for (int k = 0; k < 4; k++) begin
      write_chroma(32'h2000, 2, 32, 0, 0, 5 + k % 2, 7 + k / 2, cb[k]);
      write_chroma(32'h2000, 2, 32, 0, 1, 5 + k % 2, 7 + k / 2, cr[k]);
      write_chroma(32'h2000, 2, 32, 0, 0, 11 + k % 2, 12 + k / 2, example[k]);
    end
    plane = new();
    plane.taps = model.chroma_taps;
    plane.shift = model.chroma_shift;
    plane.load(model.mem, 32'h2000, 2, 32, 32);
    check("chroma sample Cb integer", plane.at(0, 6, 8), 200);
    check("chroma sample Cr integer", plane.at(1, 5, 8), 255);
    // The example of the specification: Craw 860 and 580, 5512 >> 6 = 86, reached from
    // chroma sample (13, 10) by q = (-13, 21), integer offset (-2, 2) and phase (3, 5)
    check("chroma sample example", plane.sample(0, 8 * 13 - 13, 8 * 10 + 21), 86);
    // Cb: Craw 200 and 1050, (600 + 5250 + 32) >> 6 = 91
    check("chroma sample Cb (3, 5)", plane.sample(0, 8 * 5 + 3, 8 * 7 + 5), 91);
    // Cr: Craw 35 and 1284, (105 + 6420 + 32) >> 6 = 102
    check("chroma sample Cr (3, 5)", plane.sample(1, 8 * 5 + 3, 8 * 7 + 5), 102);
    // Phase 0 of the bilinear filter gives the sample back, 64 times over
    check("chroma sample phase 0", plane.sample(0, 8 * 6, 8 * 7), 50);

    // Shift 0 adds no rounding: taps (0, 1, 1, 0) sum the four samples
    for (int p = 0; p < ChromaPhases; p++) taps[p] = '{0, 1, 1, 0};
    plane.taps = taps;
    plane.shift = 0;
    plane.memo.delete();
    check("chroma sample shift 0", plane.sample(0, 8 * 5 + 3, 8 * 7 + 5), 255);
    check("chroma sample shift 0 sum", plane.sample(1, 8 * 5 + 1, 8 * 6 + 1), 7);
    // The clip comes once, after the vertical sum: phase 2 negates, so at (2, 2) the
    // negative row sum -I(6, 8) turns back into 200, while phase 3 keeps its row and the
    // vertical phase 2 then gives -90, clipped to zero
    for (int p = 0; p < ChromaPhases; p++) taps[p] = '{0, -1, 0, 0};
    taps[2] = '{0, 0, -1, 0};
    taps[3] = '{0, 1, 0, 0};
    plane.taps = taps;
    plane.memo.delete();
    check("chroma sample negative row", plane.sample(0, 8 * 5 + 2, 8 * 7 + 2), 200);
    check("chroma sample clip low", plane.sample(0, 8 * 5 + 3, 8 * 7 + 2), 0);

    // The largest 10-bit sums: taps of -128 on samples of 1023 give Craw -523,776 and a
    // vertical sum of 268,173,312, plus 2^13 at shift 7
    write_flat10(32'h3000, 1, 16, 16, 0);
    for (int c = 0; c < 2; c++)
      for (int y = 0; y < 8; y++)
        for (int u = 0; u < 8; u++) write_chroma(32'h3000, 1, 16, 1, c, u, y, 1023);
    for (int p = 0; p < ChromaPhases; p++) taps[p] = '{-128, -128, -128, -128};
    plane.taps = taps;
    plane.shift = 7;
    plane.load(model.mem, 32'h3000, 1, 16, 16, 1);
    check("chroma sample 10-bit Craw", plane.craw(1, 5, 3, 3), -523776);
    // (268,173,312 + 8192) >> 14 = 16368, clipped to 1023
    check("chroma sample 10-bit clip", plane.sample(1, 8 * 3 + 5, 8 * 3 + 2), 1023);
    taps[2] = '{127, 127, 127, 127};
    plane.taps = taps;
    plane.memo.delete();
    check("chroma sample 10-bit clip low", plane.sample(1, 8 * 3 + 5, 8 * 3 + 2), 0);

    // The register images of the reset filter
    check("chroma taps word 0", model.chroma_taps_word(0), 32'h00000800);
    check("chroma taps word 1", model.chroma_taps_word(1), 32'h00010700);
    check("chroma taps word 7", model.chroma_taps_word(7), 32'h00070100);
    check("chroma ctrl word", model.chroma_ctrl_word(), 3);
  endtask

  // Chroma term of one job: flat luma, flat chroma reference, and one current Cb sample
  // 37 above it inside the bottom-right 8x8, so every candidate has chroma SAD 37 on the
  // partitions that hold the sample
  task automatic case_chroma_term(int weight);
    int term;
    bit [8:0] holds = 9'b1_0001_0101;
    wme_desc d;
    wme_job_result r;
    fresh_model();
    for (int i = 0; i < 64; i++) model.cost_table[i] = 0;
    write_flat(32'h1000, 1, 16, 16, 60);
    write_flat(32'h2000, 1, 16, 16, 60);
    for (int c = 0; c < 2; c++)
      for (int y = 0; y < 8; y++)
        for (int u = 0; u < 8; u++) begin
          write_chroma(32'h1000, 1, 16, 0, c, u, y, 100);
          write_chroma(32'h2000, 1, 16, 0, c, u, y, 100);
        end
    write_chroma(32'h1000, 1, 16, 0, 0, 6, 6, 137);
    d = base_desc(16, 16);
    d.frac_enable = 1;
    d.chroma_weight = weight;
    r = run_one(d);
    // (16 * 37 + 8) >> 4 = 37 and (63 * 37 + 8) >> 4 = 146
    term = weight == 16 ? 37 : 146;
    check($sformatf("chroma term %0d function", weight), model.chroma_term(d, 37), term);
    // (5 * 37 + 8) >> 4 = 12
    d.chroma_weight = 5;
    check($sformatf("chroma term %0d at weight 5", weight), model.chroma_term(d, 37), 12);
    check($sformatf("chroma term %0d reason", weight), r.reason, 0);
    for (int p = 0; p < 9; p++)
      check_partition($sformatf("chroma term %0d", weight), r.search[0].rec[0], p, 0, 0,
                      holds[p] ? term : 0);
    check($sformatf("chroma term %0d bit 490", weight), r.search[0].rec[0][490], 1);
    check($sformatf("chroma term %0d sum", weight), r.completion() [64+:32], term);
    // Six luma and chroma tiles per stripe, one block of six tiles
    check($sformatf("chroma term %0d ref bytes", weight), r.ref_bytes, 6 * 64);
    check($sformatf("chroma term %0d chroma ref bytes", weight), r.chroma_ref_bytes, 2 * 64);
    check($sformatf("chroma term %0d cur bytes", weight), r.cur_bytes, 6 * 64);
  endtask

  // The largest costs of the specification: 10 bits, weight 63, current 1023 against
  // references of 0 and the largest vector cost on every candidate. A 16x16 costs
  // 261,888 + 515,592 + 130,528 = 908,008 and the bi-prediction 1,038,536; an 8x8
  // costs 65,472 + ((63 * 32,736 + 8) >> 4) + 130,528 = 324,898.
  task automatic case_chroma_largest_cost();
    wme_desc d;
    wme_job_result r;
    fresh_model();
    for (int i = 0; i < 64; i++) model.cost_table[i] = 8'd255;
    write_flat10(32'h1000, 1, 16, 16, 1023);
    write_flat10(32'h2000, 1, 16, 16, 0);
    write_flat10(32'h3000, 1, 16, 16, 0);
    for (int c = 0; c < 2; c++)
      for (int y = 0; y < 8; y++)
        for (int u = 0; u < 8; u++) begin
          write_chroma(32'h1000, 1, 16, 1, c, u, y, 1023);
          write_chroma(32'h2000, 1, 16, 1, c, u, y, 0);
          write_chroma(32'h3000, 1, 16, 1, c, u, y, 0);
        end
    d = base_desc(16, 16);
    d.refs_a = 2;
    d.depth10 = 1;
    d.frac_enable = 1;
    d.chroma_weight = 63;
    d.lambda = 4095;
    r = run_one(d);
    check("largest cost reason", r.reason, 0);
    check_partition("largest cost", r.search[0].rec[0], 0, 0, 0, 908008);
    check_partition("largest cost", r.search[1].rec[0], 8, 0, 0, 324898);
    check("largest bi cost", r.search[1].rec[0][468+:20], 1038536);
    check("largest cost sum", r.completion() [64+:32], 908008);
  endtask

  // Reason 16 comes last: a chroma weight without fractional search
  task automatic case_chroma_validation();
    wme_desc d[5];
    int reasons[5] = '{16, 0, 14, 0, 16};
    fresh_model();
    for (int i = 0; i < 5; i++) begin
      d[i] = base_desc(64, 32);
      d[i].chroma_weight = 1 + 20 * i;
      d[i].record[0] = 32'h4000 + 32'h40 * i;
    end
    d[1].frac_enable = 1;
    // Rule 14 fails as well, and comes first
    d[2].aggregate = 1;
    d[2].level_cplus = 1;
    d[2].range_x = 25;
    d[2].range_y = 12;
    d[2].refine_x = 25;
    d[2].refine_y = 12;
    d[3].chroma_weight = 0;
    // With further references the table is read before rule 16 fails
    d[4].more_refs[0] = 1;
    d[4].search_table = 32'h9000;
    put_entry(32'h9000, 0, table_search(32'h2100, 32'h4800));
    for (int i = 0; i < 5; i++) put_desc(i, d[i]);
    model.run(0, 5);
    for (int i = 0; i < 5; i++) begin
      check($sformatf("chroma validation %0d reason", i), model.results[i].reason, reasons[i]);
      check($sformatf("chroma validation %0d status", i), model.results[i].status,
            reasons[i] == 0 ? 1 : 3);
    end
    check("chroma validation weight field", model.results[0].words[30][13:8], 1);
    check("chroma validation writes nothing", model.results[0].write_bytes, 32);
    check("chroma validation table read", model.results[4].table_read, 1);
    check("chroma validation table bytes", model.results[4].table_bytes, 64);
    check("chroma validation no sums", model.results[4].sum_writes.size(), 0);
  endtask

  // Chroma addresses: W = H = 64 and S = 4. The example of the specification is chroma
  // sample (5, 9), and Cr of pair (13, 21), byte column 27, crosses a tile column.
  task automatic case_chroma_layout();
    wme_chroma plane;
    maddr_t where;
    fresh_model();
    where = (maddr_t'(32'h1000 + 64) << 6) + 2 * 256 + 16 + 10;
    check("chroma example Cb", chroma_byte(32'h1000, 4, 64, 0, 0, 5, 9), where);
    check("chroma example Cr", chroma_byte(32'h1000, 4, 64, 0, 1, 5, 9), where + 1);
    where = (maddr_t'(32'h1000 + 80) << 6) + 538;
    check("chroma example Cb 10", chroma_byte(32'h1000, 4, 64, 1, 0, 5, 9), where);
    where = (maddr_t'(32'h1000 + 112) << 6) + 2 * 16 + 4 + 2;
    check("chroma example Cr LSB", chroma_lsb_byte(32'h1000, 4, 64, 1, 5, 9), where);
    check("chroma example Cb LSB", chroma_lsb_byte(32'h1000, 4, 64, 0, 5, 9), where);
    write_chroma(32'h1000, 4, 64, 1, 1, 5, 9, 2);
    write_chroma(32'h1000, 4, 64, 1, 0, 5, 9, 1);
    check("chroma example LSB bits", model.mem.read8(where), 8'b1001_0000);

    // 8 bits: C = B + 4 * 16
    where = (maddr_t'(32'h1000 + 64) << 6) + 5 * 256 + 64 + 16 + 11;
    check("chroma layout plane", chroma_plane(32'h1000, 4, 64, 0), 32'h1000 + 64);
    check("chroma layout byte", chroma_byte(32'h1000, 4, 64, 0, 1, 13, 21), where);
    check("chroma layout testbench byte", chroma_addr(32'h1000, 4, 64, 0, 1, 13, 21), where);
    check("chroma layout units", picture_units(4, 64, 0, 1), 4 * (16 + 8));
    // 10 bits: C = B + 4 * (16 + 4) and CL = C + 4 * 8, bits 7:6 of the LSB byte
    where = (maddr_t'(32'h1000 + 80) << 6) + 5 * 256 + 64 + 16 + 11;
    check("chroma layout plane 10", chroma_plane(32'h1000, 4, 64, 1), 32'h1000 + 80);
    check("chroma layout byte 10", chroma_byte(32'h1000, 4, 64, 1, 1, 13, 21), where);
    where = (maddr_t'(32'h1000 + 112) << 6) + 256 + 64 + 16 + 4 + 2;
    check("chroma layout LSB plane", chroma_lsb_plane(32'h1000, 4, 64), 32'h1000 + 112);
    check("chroma layout LSB byte", chroma_lsb_byte(32'h1000, 4, 64, 1, 13, 21), where);
    check("chroma layout testbench LSB byte", chroma_low_addr(32'h1000, 4, 64, 1, 13, 21), where);
    check("chroma layout units 10", picture_units(4, 64, 1, 1), 4 * (16 + 4 + 8 + 2));
    check("chroma layout units luma", picture_units(4, 64, 1, 0), 4 * (16 + 4));
    write_chroma(32'h1000, 4, 64, 1, 1, 13, 21, 711);
    check("chroma layout LSB bits", model.mem.read8(where), 8'b1100_0000);
    plane = new();
    plane.load(model.mem, 32'h1000, 4, 64, 64, 1);
    check("chroma layout sample", plane.at(1, 13, 21), 711);
    check("chroma layout Cb beside", plane.at(0, 13, 21), 0);
    check("chroma layout replicated", plane.at(1, 13, 40), 0);
    check("chroma layout size", plane.width * 1000 + plane.height, 32032);
    check("chroma example sample Cr", plane.at(1, 5, 9), 2);
    check("chroma example sample Cb", plane.at(0, 5, 9), 1);
  endtask

  // Window reads of the specification's example: a 10-bit Level C+ job, one tile column,
  // cy = 4 and Ry = 16 in every stripe. The stripe at y0 = 32 reads window rows 20 to
  // 83: luma tile rows 5 to 20, chroma tile rows 2 to 10, luma LSB rows 1 to 5 and chroma
  // LSB rows 0 to 2. The stripes at y0 = 0 and 64 read rows -12 to 51 and 52 to 115,
  // which give 13, 7, 4 and 2 tiles and 11, 6, 3 and 2 within the 96-row picture.
  task automatic case_chroma_traffic();
    wme_desc d;
    wme_job_result r;
    fresh_model();
    for (int b = 0; b < 6; b++) write_vector(32'h5000, b, 0, 16);
    d = base_desc(16, 96);
    d.depth10 = 1;
    d.level_cplus = 1;
    d.frac_enable = 1;
    d.chroma_weight = 16;
    d.pred_enable = 8'h80;
    d.range_x = 0;
    d.range_y = 16;
    d.refine_x = 0;
    d.refine_y = 2;
    r = run_one(d);
    check("chroma traffic reason", r.reason, 0);
    for (int row = 0; row < 6; row += 2) check("chroma traffic centre", r.search[0].cy[row], 4);
    check("chroma traffic reference", r.ref_bytes, 64 * ((13 + 4 + 7 + 2) + (16 + 5 + 9 + 3) +
                                                         (11 + 3 + 6 + 2)));
    check("chroma traffic chroma reference", r.chroma_ref_bytes, 64 * (9 + 12 + 8));
    check("chroma traffic current", r.cur_bytes, 6 * 8 * 64);
    check("chroma traffic chroma current", r.chroma_cur_bytes, 6 * 3 * 64);
  endtask

  // Weight zero: the same records, sums and bytes as the job that never names chroma,
  // whatever the chroma planes hold
  task automatic case_chroma_off();
    wme_desc d;
    wme_job_result plain;
    wme_job_result zero;
    wme_job_result on;
    fresh_model();
    make_texture(48, 32);
    write_texture(32'h2000, 3, 48, 32);
    write_texture(32'h3000, 3, 48, 32);
    for (int y = 0; y < 32; y++)
      for (int x = 0; x < 48; x++)
        model.mem.write8(pixel_addr(32'h1000, 3, x, y), byte'(tex(48, 32, x + 1, y - 2)));
    d = base_desc(48, 32);
    d.stride = 3;
    d.refs_a = 2;
    d.frac_enable = 1;
    d.range_x = 6;
    d.range_y = 4;
    d.refine_x = 3;
    d.refine_y = 2;
    plain = run_one(d);
    for (int c = 0; c < 2; c++)
      for (int y = 0; y < 16; y++)
        for (int u = 0; u < 24; u++) begin
          write_chroma(32'h1000, 3, 32, 0, c, u, y, (37 * u + 11 * y + 50 * c) & 255);
          write_chroma(32'h2000, 3, 32, 0, c, u, y, (23 * u + 71 * y) & 255);
          write_chroma(32'h3000, 3, 32, 0, c, u, y, (5 * u * y) & 255);
        end
    d.chroma_weight = 0;
    zero = run_one(d);
    for (int k = 0; k < 2; k++)
      for (int b = 0; b < 6; b++)
        check($sformatf("chroma off search %0d block %0d", k, b),
              zero.search[k].rec[b] == plain.search[k].rec[b], 1);
    check("chroma off bit 490", zero.search[1].rec[5][490], 0);
    check("chroma off sums", zero.completion() == plain.completion(), 1);
    check("chroma off ref bytes", zero.ref_bytes, plain.ref_bytes);
    check("chroma off cur bytes", zero.cur_bytes, plain.cur_bytes);
    check("chroma off chroma bytes", zero.chroma_ref_bytes + zero.chroma_cur_bytes, 0);
    check("chroma off write bytes", zero.write_bytes, plain.write_bytes);
    // With a weight every cost can only grow, and the traffic takes the chroma tiles
    d.chroma_weight = 9;
    on = run_one(d);
    check("chroma on bit 490", on.search[1].rec[5][490], 1);
    check("chroma on sum", on.completion() [64+:32] > plain.completion() [64+:32], 1);
    check("chroma on cur bytes", on.cur_bytes, plain.cur_bytes * 6 / 4);
    check("chroma on ref bytes", on.ref_bytes, plain.ref_bytes + on.chroma_ref_bytes);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    case_shift(0);
    case_shift(1);
    case_flat(0);
    case_flat(1);
    case_bilinear(2, 0);
    case_bilinear(0, 2);
    case_bilinear(2, 2);
    case_bilinear(1, 0);
    case_bilinear(3, -1);
    case_bilinear(-1, -3);
    case_clamp();
    case_scaling();
    case_bi();
    case_validation();
    case_validation_aggregate();
    case_area_example();
    case_area_edges();
    case_area_wide_cost();
    case_layout10();
    case_low_bits(0);
    case_low_bits(1);
    case_filter10();
    case_bi10();
    case_area_wide_cost10();
    case_chain();
    case_pairing(0);
    case_pairing(1);
    case_crosscheck();
    case_further_early();
    case_further_merged();
    case_further_rules();
    case_shared_centre();
    case_shared_job(3, 0);
    case_shared_job(3, 1);
    case_shared_job(4, 0);
    case_shared_job(4, 1);
    case_pass_examples();
    case_groups();
    case_full_table();
    case_wait();
    case_late_error();
    case_same_field();
    case_short_filter();
    case_chroma_sample();
    case_chroma_term(16);
    case_chroma_term(63);
    case_chroma_validation();
    case_chroma_largest_cost();
    case_chroma_layout();
    case_chroma_traffic();
    case_chroma_off();
    case_crosscheck_chroma();
    case_crosscheck_chroma_multi();
    case_random_rings(300);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end

  initial begin
    #1s;
    $fatal(1, "watchdog");
  end
endmodule
