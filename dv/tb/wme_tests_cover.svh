// Directed jobs for cover points no other test reaches

// Every byte of a picture that is not a pixel: tile padding past the right and bottom
// edge and the stride padding past the last tile column. We alternate 0x00 and 0xFF so
// any sample taken from it moves a cost far from the model's value.
function void cover_fill_padding(wme_picture p);
  int row_bytes;
  int rest;
  int x;
  int y;
  row_bytes = p.stride * 64;
  for (int offset = 0; offset < p.bytes(); offset++) begin
    rest = offset % row_bytes;
    x = (rest / 64) * 16 + rest % 16;
    y = (offset / row_bytes) * 4 + (rest % 64) / 16;
    if (x < p.width && y < p.height) continue;
    env.sw_write8((maddr_t'(p.base) << 6) + maddr_t'(offset),
                  byte'(((offset / 16 + offset) % 2) ? 8'hFF : 8'h00));
  end
endfunction

function bit [31:0] cover_padded_picture(int w, int h, int stride, int pan_x, int pan_y);
  wme_picture p;
  p = env.new_picture(w, h, stride);
  cover_fill_padding(p);
  env.fill_scene(p, scene, pan_x, pan_y);
  return p.base;
endfunction

// Job whose pictures all carry pad tiles past ceil(W/16)
function wme_desc cover_padded_job(int w, int h, int pad, int pan_x, int pan_y, int refs_a,
                                   int refs_b);
  wme_desc d;
  d = new();
  d.width = w;
  d.height = h;
  d.stride = d.blocks_x() + pad;
  d.refs_a = refs_a;
  d.range_x = 16;
  d.range_y = 8;
  d.refine_x = 4;
  d.refine_y = 4;
  d.lambda = 23;
  d.pred_enable = 8'h03;
  d.cookie = $urandom();
  d.cur_a = cover_padded_picture(w, h, d.stride, pan_x, pan_y);
  if (refs_b > 0) begin
    d.pair   = 1;
    d.refs_b = refs_b;
    d.cur_b  = cover_padded_picture(w, h, d.stride, pan_x + 2, pan_y - 1);
  end
  for (int s = 0; s < 4; s++) begin
    if (!d.present(s)) continue;
    d.ref_pic[s] = cover_padded_picture(w, h, d.stride, s, -s);
    d.record[s]  = env.new_field(d.blocks_x(), d.blocks_y());
  end
  return d;
endfunction

// Stride above ceil(W/16)
task t_cover_stride();
  wme_desc d;
  int shapes[6][5] = '{
      '{48, 32, 1, 1, 0},
      '{37, 23, 3, 2, 0},
      '{64, 48, 17, 1, 0},
      '{45, 45, 2, 1, 1},
      '{17, 33, 1, 2, 2},
      '{16, 16, 5, 1, 0}
  };
  env.bring_up();
  for (int i = 0; i < 6; i++) begin
    d = cover_padded_job(shapes[i][0], shapes[i][1], shapes[i][2], 3 - i, i - 2, shapes[i][3],
                         shapes[i][4]);
    d.frac_enable = i % 2;
    d.level_cplus = (i / 2) % 2;
    d.range_x = 8 + 8 * i;
    d.range_y = 4 + 4 * (i % 3);
    if (i >= 3) add_temporal(d, 4 * i - 9, 5 - 2 * i);
    run_one(d);
  end
endtask

// GOP-8 and GOP-16 jobs below their top level
task t_cover_gop_mid();
  wme_desc d;
  int levels[5][2] = '{'{3, 1}, '{3, 2}, '{4, 1}, '{4, 2}, '{4, 3}};
  int gap;
  env.bring_up();
  for (int i = 0; i < 5; i++) begin
    gap = 1 << (levels[i][0] - levels[i][1]);
    d = p_job(48, 32, gap / 2 - 1, 1 - gap / 4, 1 + i % 2);
    d.gop_log2 = levels[i][0];
    d.gop_level = levels[i][1];
    d.frac_enable = i % 2;
    add_temporal(d, 3 * gap, -2 * gap);
    for (int s = 0; s < 2; s++) begin
      d.dist_cur[s] = s == 0 ? gap : -gap;
      d.dist_src[s] = 2 * gap > 16 ? 16 : 2 * gap;
    end
    run_one(d);
  end
endtask

// Temporal and spatial predictors whose scaled vectors leave 16 bits
task t_cover_pred_sat();
  wme_desc d;
  int sources[4][2] = '{'{20000, -50}, '{-3000, 12}, '{64, 32767}, '{-32768, -20000}};
  env.bring_up();
  for (int i = 0; i < 4; i++) begin
    // Temporal: distance 16 over a source at distance 1 scales by 16
    d = p_job(48, 32, 2 - i, i - 1);
    d.frac_enable = i % 2;
    d.range_x = 32;
    d.range_y = 16;
    add_temporal(d, sources[i][0], sources[i][1]);
    d.dist_cur[0] = 16;
    d.dist_src[0] = (i / 2) ? -1 : 1;
    run_one(d);

    // Spatial: the largest vector scale, about 16
    d = p_job(64, 48, i - 2, 1 - i, 1 + i % 2);
    d.frac_enable = (i + 1) % 2;
    d.layer = 1;
    d.pred_enable = 8'h7D;
    d.src_blocks_x = (d.blocks_x() + 1) / 2;
    d.src_blocks_y = (d.blocks_y() + 1) / 2;
    d.pos_scale_x = 32768;
    d.pos_scale_y = 32768;
    d.mv_scale_x = 12'hFFF;
    d.mv_scale_y = 12'hFFF - 12'(256 * i);
    for (int s = 0; s < 4; s++)
    if (d.present(s))
      d.spatial[s] = env.vector_field(
          d.src_blocks_x * d.src_blocks_y, sources[i][1], sources[i][0]
      );
    if (i == 3) add_temporal(d, sources[0][0], sources[1][0]);
    if (i == 3)
      for (int s = 0; s < 2; s++) begin
        d.dist_cur[s] = -16;
        d.dist_src[s] = 1;
      end
    run_one(d);
  end
endtask

task run_cover(string name, output bit found);
  found = 1;
  case (name)
    "cover_stride": t_cover_stride();
    "cover_gop_mid": t_cover_gop_mid();
    "cover_pred_sat": t_cover_pred_sat();
    default: found = 0;
  endcase
endtask
