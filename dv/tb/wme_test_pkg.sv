// Top-level tests, selected by name
package wme_test_pkg;
  import wme_model_pkg::*;
  import wme_tb_pkg::*;

  class wme_tests;
    wme_env env;
    virtual wme_tb_if vif;
    wme_scene scene;

    function new(virtual wme_tb_if vif);
      this.vif = vif;
      env = new(vif);
      scene = new(1, 3);
    endfunction

    // Job builders
    function wme_desc p_job(int w, int h, int pan_x, int pan_y, int refs = 1);
      wme_desc d;
      wme_picture cur;
      wme_picture ref_pic;
      d = new();
      d.width = w;
      d.height = h;
      d.stride = (w + 15) / 16;
      d.refs_a = refs;
      d.range_x = 16;
      d.range_y = 8;
      d.refine_x = 4;
      d.refine_y = 4;
      d.lambda = 23;
      d.pred_enable = 8'h03;
      d.group = 0;
      cur = env.new_picture(w, h);
      env.fill_scene(cur, scene, pan_x, pan_y);
      d.cur_a = cur.base;
      for (int s = 0; s < refs; s++) begin
        ref_pic = env.new_picture(w, h);
        env.fill_scene(ref_pic, scene, 0, 0);
        d.ref_pic[s] = ref_pic.base;
        d.record[s]  = env.new_field(d.blocks_x(), d.blocks_y());
      end
      d.cookie = $urandom();
      return d;
    endfunction

    function void add_temporal(wme_desc d, int vx, int vy);
      d.pred_enable[7] = 1'b1;
      for (int s = 0; s < 4; s++) begin
        if (!d.present(s)) continue;
        d.temporal[s] = env.vector_field(d.blocks_x() * d.blocks_y(), vx, vy);
        d.temporal_prod[s] = ProducerNone;
        d.dist_cur[s] = 1;
        d.dist_src[s] = 1;
      end
    endfunction

    function void add_picture_b(wme_desc d, int pan_x, int pan_y, int refs);
      wme_picture cur;
      wme_picture ref_pic;
      d.pair = 1;
      d.refs_b = refs;
      cur = env.new_picture(d.width, d.height, d.stride);
      env.fill_scene(cur, scene, pan_x, pan_y);
      d.cur_b = cur.base;
      for (int s = 2; s < 2 + refs; s++) begin
        ref_pic = env.new_picture(d.width, d.height, d.stride);
        env.fill_scene(ref_pic, scene, 0, 0);
        d.ref_pic[s] = ref_pic.base;
        d.record[s]  = env.new_field(d.blocks_x(), d.blocks_y());
      end
    endfunction

    function void set_taps(int kind, output int taps[8], output int shift, output int length);
      case (kind)
        1: begin
          taps   = TapsHevc;
          shift  = 6;
          length = 8;
        end
        2: begin
          taps   = TapsBilinear;
          shift  = 1;
          length = 2;
        end
        default: begin
          taps   = TapsH264;
          shift  = 5;
          length = 6;
        end
      endcase
    endfunction

    task use_taps(int kind);
      int taps[8];
      int shift;
      int length;
      set_taps(kind, taps, shift, length);
      env.set_filter(taps, shift, length);
    endtask

    // Submits jobs one after another and waits for all of them
    task run_jobs(wme_desc jobs[$]);
      int target;
      target = env.sb.completions_ok + jobs.size();
      env.submit(jobs);
      env.wait_completions(target);
    endtask

    task run_one(wme_desc d);
      wme_desc jobs[$];
      jobs.push_back(d);
      run_jobs(jobs);
    endtask

    task read_expect(bit [11:0] addr, bit [31:0] expected, string what);
      bit [31:0] value;
      env.read_reg(addr, value);
      env.check(value == expected, $sformatf(
                "%s (0x%03x): expected %h, seen %h", what, addr, expected, value));
    endtask

    task read_irq(output bit [31:0] value);
      env.read_reg(RegIrqStatus, value);
    endtask

    // Registers
    task t_reg_access();
      bit [11:0] rw_regs[$];
      bit [31:0] old_value;
      bit [31:0] value;
      int same_cycle;
      env.reset();
      read_expect(RegId, IdValue, "ID");
      read_expect(RegCtrl, 0, "CTRL");
      read_expect(RegStatus, 0, "STATUS");
      read_expect(RegIrqStatus, 0, "IRQ_STATUS");
      read_expect(RegIrqEnable, 0, "IRQ_ENABLE");
      read_expect(RegFaultStatus, 0, "FAULT_STATUS");
      read_expect(RegFaultAddrLo, 0, "FAULT_ADDR_LO");
      read_expect(RegFaultAddrHi, 0, "FAULT_ADDR_HI");
      for (bit [11:0] a = RegDescBaseLo; a <= RegDescCons; a += 4) read_expect(a, 0, "ring");
      for (bit [11:0] a = RegCmplBaseLo; a <= RegCmplCons; a += 4) read_expect(a, 0, "ring");
      read_expect(RegFilterTaps0, 32'h14FB0100, "FILTER_TAPS0");
      read_expect(RegFilterTaps1, 32'h0001FB14, "FILTER_TAPS1");
      read_expect(RegFilterCtrl, 32'h65, "FILTER_CTRL");
      for (bit [11:0] a = RegRdRef; a <= RegStripeCyc + 4; a += 4) read_expect(a, 0, "counter");
      for (int i = 0; i < 64; i++) read_expect(RegCostTable + 12'(4 * i), 0, "COST_TABLE");
      read_expect(12'h034, 0, "unmapped");
      read_expect(12'h06C, 0, "unmapped");
      read_expect(12'h0B8, 0, "unmapped");
      read_expect(12'h200, 0, "unmapped");
      read_expect(12'hFFC, 0, "unmapped");

      // Read-write fields and their reserved bits
      env.write_reg(RegDescBaseLo, 32'hFFFFFFFF);
      read_expect(RegDescBaseLo, 32'hFFFFFFC0, "DESC_BASE_LO mask");
      env.write_reg(RegDescBaseHi, 32'hFFFFFFFF);
      read_expect(RegDescBaseHi, 32'h000000FF, "DESC_BASE_HI mask");
      env.write_reg(RegCmplBaseLo, 32'hFFFFFFFF);
      read_expect(RegCmplBaseLo, 32'hFFFFFFE0, "CMPL_BASE_LO mask");
      env.write_reg(RegCmplBaseHi, 32'hFFFFFFFF);
      read_expect(RegCmplBaseHi, 32'h000000FF, "CMPL_BASE_HI mask");
      env.write_reg(RegDescSize, 4096);
      read_expect(RegDescSize, 4096, "DESC_SIZE");
      env.write_reg(RegCmplSize, 3000);
      read_expect(RegCmplSize, 3000, "CMPL_SIZE");
      env.write_reg(RegDescProd, 1234);
      read_expect(RegDescProd, 1234, "DESC_PROD");
      env.write_reg(RegCmplCons, 4095);
      read_expect(RegCmplCons, 4095, "CMPL_CONS");
      env.write_reg(RegIrqEnable, 32'hFFFFFFFF);
      read_expect(RegIrqEnable, 32'hF, "IRQ_ENABLE mask");
      env.write_reg(RegIrqEnable, 0);
      env.write_reg(RegFilterCtrl, 32'hFFFFFFFF);
      read_expect(RegFilterCtrl, 32'hFF, "FILTER_CTRL mask");
      env.write_reg(RegFilterTaps0, 32'h89ABCDEF);
      read_expect(RegFilterTaps0, 32'h89ABCDEF, "FILTER_TAPS0");
      env.write_reg(RegFilterTaps1, 32'h01234567);
      read_expect(RegFilterTaps1, 32'h01234567, "FILTER_TAPS1");
      for (int i = 0; i < 64; i += 9) begin
        env.write_reg(RegCostTable + 12'(4 * i), 32'hFFFFFF00 | 32'(i + 100));
        read_expect(RegCostTable + 12'(4 * i), 32'(i + 100), "COST_TABLE mask");
      end

      // Byte strobes
      env.write_reg(RegDescBaseLo, 32'h11223340);
      env.lite.write(RegDescBaseLo, 32'hAABBCCDD, 4'b0100);
      read_expect(RegDescBaseLo, 32'h11BB3340, "DESC_BASE_LO strobe");
      env.lite.write(RegFilterTaps1, 32'h00FF0000, 4'b0011);
      read_expect(RegFilterTaps1, 32'h01230000, "FILTER_TAPS1 strobe");

      // Read-only registers ignore writes, W1 bits read as zero, CTRL reserved bits
      env.write_reg(RegId, 0);
      read_expect(RegId, IdValue, "ID read only");
      env.write_reg(RegStatus, 32'hF);
      read_expect(RegStatus, 0, "STATUS read only");
      env.write_reg(RegDescCons, 7);
      read_expect(RegDescCons, 0, "DESC_CONS read only");
      env.write_reg(RegCmplProd, 7);
      read_expect(RegCmplProd, 0, "CMPL_PROD read only");
      env.write_reg(RegFaultStatus, 32'hF);
      read_expect(RegFaultStatus, 0, "FAULT_STATUS read only");
      env.write_reg(RegRdRef, 32'h55);
      read_expect(RegRdRef, 0, "RD_REF read only");
      env.write_reg(RegIrqStatus, 32'hF);
      read_expect(RegIrqStatus, 0, "IRQ_STATUS W1C");
      env.write_reg(RegCtrl, 32'hFFFFFFF1);
      read_expect(RegCtrl, 1, "CTRL reserved");
      env.write_reg(RegCtrl, CtrlClearCounters);
      read_expect(RegCtrl, 0, "CTRL W1 bits");
      env.write_reg(RegCtrl, 0);
      env.write_reg(12'h200, 32'hFFFFFFFF);
      read_expect(12'h200, 0, "unmapped write");

      // A read in the cycle of a write to the same register sees the old value
      same_cycle = 0;
      env.write_reg(RegFilterTaps0, 32'h11111111);
      for (int tries = 0; tries < 8; tries++) begin
        old_value = 32'h11111111 * (tries + 1);
        fork
          env.lite.write(RegFilterTaps0, 32'h11111111 * (tries + 2));
          env.lite.read(RegFilterTaps0, value);
        join
        if (env.lite.last_ar_cycle == env.lite.last_w_cycle) begin
          same_cycle++;
          env.check(value == old_value, $sformatf(
                    "same-cycle read: expected old %h, seen %h", old_value, value));
        end else if (env.lite.last_ar_cycle < env.lite.last_w_cycle)
          env.check(value == old_value, $sformatf(
                    "read before write: expected %h, seen %h", old_value, value));
      end
      env.check(same_cycle > 0, "no read was accepted in the cycle of its write");
    endtask

    // One P job, temporal predictor only, fractional off then on
    task t_p_single();
      wme_desc d;
      env.bring_up();
      for (int frac = 0; frac < 2; frac++) begin
        d = p_job(64, 48, 5, -3);
        d.pred_enable = 8'h80;
        d.frac_enable = frac;
        add_temporal(d, 18, -10);
        run_one(d);
      end
      env.check_counters();
    endtask

    // Picture with two references
    task t_b_two_refs();
      wme_desc d;
      env.bring_up();
      d = p_job(48, 32, 3, 1, 2);
      d.frac_enable = 1;
      add_temporal(d, 12, 4);
      run_one(d);
      d = p_job(48, 32, -6, 2, 2);
      d.pred_enable = 8'h01;
      run_one(d);
    endtask

    // Sizes that are not multiples of 16 or 4
    task t_odd_sizes();
      int sizes[6][2] = '{'{37, 23}, '{50, 18}, '{16, 31}, '{45, 45}, '{17, 17}, '{63, 21}};
      wme_desc d;
      env.bring_up();
      for (int i = 0; i < 6; i++) begin
        d = p_job(sizes[i][0], sizes[i][1], i - 3, 2 - i, 1 + i % 2);
        d.frac_enable = i % 2;
        d.level_cplus = i / 3;
        run_one(d);
      end
    endtask

    // A picture of one block
    task t_one_block();
      wme_desc d;
      env.bring_up();
      for (int kind = 0; kind < 3; kind++) begin
        use_taps(kind);
        d = p_job(16, 16, 2 - kind, kind, 1);
        d.frac_enable = 1;
        run_one(d);
      end
      d = p_job(16, 16, 1, 1, 2);
      run_one(d);
    endtask

    // Constrained-random jobs
    task t_random(int count);
      wme_job_shape shape;
      wme_desc d;
      bit [7:0] table_values[64];
      shape = new();
      env.bring_up();
      for (int k = 0; k < count; k++) begin
        if (!shape.randomize()) env.check(0, "randomize failed");
        // Filter, table and latency change only between batches
        if (k % 4 == 0) begin
          env.wait_status_clear(StBusy);
          use_taps(shape.taps_kind);
          for (int i = 0; i < 64; i++) table_values[i] = 8'($urandom_range(0, 255));
          if (k % 8 == 0)
            for (int i = 1; i < 64; i++)
            if (table_values[i] < table_values[i-1]) table_values[i] = table_values[i-1];
          env.set_cost_table(table_values);
          env.slave.read_latency = $urandom_range(10, 400);
          env.slave.read_spread  = $urandom_range(0, 100);
          env.slave.ar_ready_pct = $urandom_range(30, 100);
          env.slave.aw_ready_pct = $urandom_range(30, 100);
          env.slave.w_ready_pct  = $urandom_range(30, 100);
        end
        d = p_job(shape.width, shape.height, shape.pan_x, shape.pan_y, 1 + shape.two_refs);
        d.range_x = shape.range_x;
        d.range_y = shape.range_y;
        d.refine_x = shape.refine_x;
        d.refine_y = shape.refine_y;
        d.lambda = shape.lambda;
        d.frac_enable = shape.frac;
        d.level_cplus = shape.cplus;
        d.pred_enable = 8'(shape.pred_bits) & 8'h83;
        if (shape.pair) begin
          add_picture_b(d, shape.pan_x + 1, shape.pan_y - 1, 1 + shape.two_refs);
          d.pairing = shape.cplus;
          if (d.pairing) d.ref_pic[2] = d.ref_pic[0];
        end
        if (d.pred_enable[7]) add_temporal(d, shape.vec_x, shape.vec_y);
        if (shape.pred_bits[2]) begin
          d.layer = 1;
          d.pred_enable[6:2] = 5'(shape.pred_bits >> 2);
          d.src_blocks_x = (d.blocks_x() + 1) / 2;
          d.src_blocks_y = (d.blocks_y() + 1) / 2;
          d.pos_scale_x = 32768;
          d.pos_scale_y = 32768;
          d.mv_scale_x = 512;
          d.mv_scale_y = 512;
          for (int s = 0; s < 4; s++)
          if (d.present(s))
            d.spatial[s] = env.vector_field(
                d.src_blocks_x * d.src_blocks_y, shape.vec_y, shape.vec_x / 2
            );
        end
        run_one(d);
      end
    endtask

    // Identical costs across the whole range
    task t_flat_costs();
      wme_desc d;
      wme_picture p;
      bit [7:0] table_values[64];
      env.bring_up();
      for (int round = 0; round < 2; round++) begin
        for (int i = 0; i < 64; i++) table_values[i] = 8'(round * 7);
        env.set_cost_table(table_values);
        d = p_job(48, 32, 0, 0, 2);
        p = env.new_picture(48, 32);
        env.fill_flat(p, 128);
        d.cur_a = p.base;
        d.ref_pic[0] = p.base;
        d.ref_pic[1] = p.base;
        d.range_x = 48;
        d.range_y = 24;
        d.refine_x = 48;
        d.refine_y = 24;
        d.lambda = 300;
        d.frac_enable = round;
        add_temporal(d, -37, 23);
        run_one(d);
      end
    endtask

    // Predictors far outside the window
    task t_far_predictors();
      wme_desc d;
      int pans[4][2] = '{'{128, 0}, '{-128, 0}, '{0, 128}, '{0, -128}};
      env.bring_up();
      for (int e = 0; e < 4; e++) begin
        d = p_job(64, 48, pans[e][0], pans[e][1]);
        d.pred_enable = 8'h83;
        d.range_x = 48;
        d.range_y = 24;
        d.frac_enable = e % 2;
        add_temporal(d, 4 * pans[e][0], 4 * pans[e][1]);
        run_one(d);
        // GOP 16: distance 16 over a source at distance 1
        d = p_job(64, 48, pans[e][0] / 8, pans[e][1] / 8);
        d.pred_enable = 8'h80;
        d.gop_log2 = 4;
        d.gop_level = 4;
        add_temporal(d, pans[e][0] / 4, pans[e][1] / 4);
        d.dist_cur[0] = 16;
        d.dist_src[0] = (e % 2) ? -1 : 1;
        run_one(d);
      end
    endtask

    // Each validation failure, each followed by a normal job
    task t_validation();
      wme_desc d;
      env.bring_up();
      for (int reason = 1; reason <= 12; reason++) begin
        d = p_job(32, 32, 1, 1, 1);
        d.group = 3;
        d.layer = 1;
        case (reason)
          1: d.height = 2305;
          2: d.stride = 1;
          3: d.refs_a = 3;
          4: d.range_y = 25;
          5: d.refine_x = 17;
          6: begin
            add_picture_b(d, 0, 0, 2);
            d.refs_a = 2;
            d.ref_pic[1] = d.ref_pic[2] + 1;
            d.record[1] = env.new_field(2, 2);
            d.merged = 1;
            d.pairing = 1;
          end
          7: d.gop_log2 = 5;
          8: begin
            d.layer = 0;
            d.pred_enable = 8'h40;
          end
          9: begin
            d.pred_enable  = 8'h10;
            d.src_blocks_y = 145;
            d.src_blocks_x = 1;
          end
          10: begin
            add_temporal(d, 0, 0);
            d.temporal[0] = d.record[0];
          end
          11: begin
            add_temporal(d, 0, 0);
            d.dist_cur[0] = 0;
          end
          12: begin
            add_temporal(d, 0, 0);
            d.temporal_prod[0] = 8'h04;
          end
          default: ;
        endcase
        run_one(d);
        env.check(env.model.results[env.model.ring(env.desc_prod-1)].reason == reason, $sformatf(
                  "model gives reason %0d for case %0d",
                  env.model.results[env.model.ring(
                      env.desc_prod-1
                  )].reason,
                  reason
                  ));
        d = p_job(32, 16, 0, 1, 1);
        run_one(d);
      end

      // Merged pairs count windows, not addresses: the same reference on both lists
      // of picture A takes two windows, so a third reference for B fails
      d = p_job(32, 32, 1, 1, 2);
      add_picture_b(d, 0, 0, 1);
      d.ref_pic[1] = d.ref_pic[0];
      d.merged = 1;
      d.pairing = 1;
      d.range_x = 64;
      run_one(d);
      env.check(env.model.results[env.model.ring(env.desc_prod-1)].reason == 6,
                "model gives reason 6 for three windows on two addresses");

      // Crossed references share both windows and run
      d = p_job(32, 32, 2, 1, 2);
      add_picture_b(d, -1, 1, 2);
      d.ref_pic[2] = d.ref_pic[1];
      d.ref_pic[3] = d.ref_pic[0];
      d.merged = 1;
      d.pairing = 1;
      d.range_x = 64;
      run_one(d);
      env.check(env.model.results[env.model.ring(env.desc_prod-1)].reason == 0,
                "model accepts a merged pair on two shared windows");
    endtask

    // A job whose source is its own record field
    task t_own_field();
      wme_desc d;
      env.bring_up();
      d = p_job(32, 32, 2, 0);
      add_temporal(d, 0, 0);
      d.temporal[0] = d.record[0];
      run_one(d);
      d = p_job(32, 32, 2, 0);
      d.layer = 1;
      d.pred_enable = 8'h04;
      d.src_blocks_x = 2;
      d.src_blocks_y = 2;
      d.spatial[0] = d.record[0];
      run_one(d);
      run_one(p_job(32, 32, -2, 1));
    endtask

    // Spatial chain: lower layer writes the field the upper layer reads
    function void chain(wme_desc upper, wme_desc lower, int offset);
      upper.layer = lower.layer + 1;
      upper.pred_enable[2] = 1'b1;
      upper.src_blocks_x = lower.blocks_x();
      upper.src_blocks_y = lower.blocks_y();
      upper.pos_scale_x = int'((longint'(lower.width) << 16) / upper.width);
      upper.pos_scale_y = int'((longint'(lower.height) << 16) / upper.height);
      upper.mv_scale_x = int'((longint'(upper.width) << 8) / lower.width);
      upper.mv_scale_y = int'((longint'(upper.height) << 8) / lower.height);
      upper.spatial[0] = lower.record[0];
      upper.spatial_prod[0] = 8'(offset);
      upper.group = lower.group;
    endfunction

    // Two descriptors naming each other
    task t_mutual_producers();
      wme_desc jobs[$];
      wme_desc a;
      wme_desc b;
      env.bring_up();
      a = p_job(32, 32, 1, 0);
      b = p_job(32, 32, 2, 0);
      a.group = 9;
      b.group = 9;
      chain(a, b, 1);
      b.pred_enable = 8'h80;
      add_temporal(b, 0, 0);
      b.temporal[0] = a.record[0];
      b.temporal_prod[0] = 8'hFF;
      jobs.push_back(a);
      jobs.push_back(b);
      jobs.push_back(p_job(32, 16, 0, 0));
      run_jobs(jobs);
    endtask

    // Lower layer placed after the higher one
    task t_producer_later();
      wme_desc jobs[$];
      wme_desc top;
      wme_desc low;
      env.bring_up();
      low = p_job(32, 32, 2, -1);
      top = p_job(64, 64, 4, -2);
      chain(top, low, 1);
      jobs.push_back(top);
      jobs.push_back(low);
      jobs.push_back(p_job(32, 16, 1, 1));
      run_jobs(jobs);
    endtask

    // Producer still writing when its consumer starts
    task t_producer_inflight();
      wme_desc jobs[$];
      wme_desc top;
      wme_desc low;
      env.bring_up();
      env.slave.aw_ready_pct = 20;
      low = p_job(64, 64, 3, 2);
      low.range_x = 48;
      low.refine_x = 48;
      low.refine_y = 8;
      top = p_job(128, 128, 6, 4);
      chain(top, low, -1);
      top.level_cplus = 1;
      jobs.push_back(low);
      jobs.push_back(top);
      run_jobs(jobs);
    endtask

    // Read and write errors on a job, followed by normal jobs
    task t_bus_errors(bit write_side);
      wme_desc  jobs[$];
      wme_desc  bad;
      wme_range r;
      env.bring_up();
      bad = p_job(48, 32, 1, 1);
      r = new();
      r.resp = write_side ? RespDecErr : RespSlvErr;
      if (write_side) begin
        r.lo = maddr_t'(bad.record[0]) << 6;
        r.hi = r.lo + 64 * 2 - 1;
        env.slave.write_errors.push_back(r);
        env.model.injected[env.desc_prod] = StatusWriteError;
      end else begin
        r.lo = (maddr_t'(bad.ref_pic[0]) << 6) + 64;
        r.hi = r.lo + 63;
        env.slave.read_errors.push_back(r);
        env.model.injected[env.desc_prod] = StatusReadError;
      end
      jobs.push_back(bad);
      jobs.push_back(p_job(48, 32, -1, 2));
      run_jobs(jobs);
      // A source read error marks the job too
      if (!write_side) begin
        jobs.delete();
        bad = p_job(32, 32, 0, 0);
        add_temporal(bad, 8, 8);
        r = new();
        r.resp = RespDecErr;
        r.lo = maddr_t'(bad.temporal[0]) << 6;
        r.hi = r.lo + 63;
        env.slave.read_errors.push_back(r);
        env.model.injected[env.desc_prod] = StatusReadError;
        jobs.push_back(bad);
        jobs.push_back(p_job(32, 32, 1, 0));
        run_jobs(jobs);
      end
    endtask

    // Faults on a descriptor read or a completion write, then INIT
    task t_fault(bit completion_side);
      wme_desc jobs[$];
      wme_range r;
      bit [31:0] value;
      maddr_t where;
      env.bring_up();
      env.sb.ignore_unknown = 1;
      for (int k = 0; k < 3; k++) jobs.push_back(p_job(32, 32, k, 1));
      r = new();
      r.resp = RespSlvErr;
      where = completion_side ? env.cmpl_base : env.desc_base;
      r.lo = where;
      r.hi = where + 31;
      if (completion_side) env.slave.write_errors.push_back(r);
      else env.slave.read_errors.push_back(r);
      env.submit(jobs);
      env.wait_status_set(StHalted);
      read_irq(value);
      env.check(value[3], "FAULT interrupt not set");
      read_expect(RegFaultStatus, completion_side ? 32'h0000000A : 32'h00000009, "FAULT_STATUS");
      read_expect(RegFaultAddrLo, where[31:0], "FAULT_ADDR_LO");
      read_expect(RegFaultAddrHi, {24'd0, where[39:32]}, "FAULT_ADDR_HI");
      read_expect(RegCmplProd, 0, "CMPL_PROD after fault");
      read_expect(RegDescCons, 0, "DESC_CONS after fault");
      // Fetched jobs can never complete after a completion fault, so they are aborted
      if (completion_side) begin
        env.write_reg(RegCtrl, CtrlAbort);
        env.wait_status_clear(StAborting);
        env.write_reg(RegIrqStatus, IrqAbortDone);
      end
      env.wait_status_clear(StBusy);
      env.check(env.sb.completions_ok == 0, "completion written after a fault");
      if (completion_side) env.slave.write_errors.delete();
      else env.slave.read_errors.delete();
      env.write_reg(RegCtrl, 0);
      env.write_reg(RegCtrl, CtrlInit);
      read_expect(RegStatus, 0, "STATUS after INIT");
      read_expect(RegFaultStatus, 0, "FAULT_STATUS after INIT");
      env.write_reg(RegIrqStatus, IrqFault);
      // The ring runs again from entry zero
      env.sb.flush();
      env.model.run(0, 3);
      env.sb.expect_jobs(0, 3);
      env.sb.ignore_unknown = 0;
      env.enable();
      env.wait_completions(3);
      jobs.delete();
      jobs.push_back(p_job(32, 32, 2, 2));
      run_jobs(jobs);
    endtask

    // Descriptor ring full: software waits for space
    task t_desc_ring_full();
      wme_desc jobs[$];
      bit [31:0] cons;
      int done;
      env.bring_up(4, 64);
      done = 0;
      for (int k = 0; k < 12; k++) begin
        // At most size - 1 entries are outstanding
        do begin
          env.read_reg(RegDescCons, cons);
        end while (env.model.ring(
            env.desc_prod + 1
        ) == int'(cons));
        jobs.delete();
        jobs.push_back(p_job(32, 16, k % 5 - 2, 1));
        env.submit(jobs);
      end
      env.wait_completions(12);
    endtask

    // Completion ring full: the block waits for software
    task t_cmpl_ring_full();
      wme_desc jobs[$];
      bit [31:0] value;
      env.bring_up(16, 4);
      env.auto_consume = 0;
      for (int k = 0; k < 6; k++) jobs.push_back(p_job(32, 16, k - 3, 0));
      env.submit(jobs);
      env.wait_completions(3);
      env.wait_cycles(3000);
      env.check(env.sb.completions_ok == 3, $sformatf(
                "%0d entries in a ring of four", env.sb.completions_ok));
      env.read_reg(RegStatus, value);
      env.check(value[3] == 1'b1, "COMPLETION_FULL not set");
      read_expect(RegCmplProd, 3, "CMPL_PROD while full");
      env.write_reg(RegCmplCons, 3);
      env.wait_completions(6);
      read_expect(RegCmplProd, 2, "CMPL_PROD after wrap");
      env.read_reg(RegStatus, value);
      env.check(value[3] == 1'b0, "COMPLETION_FULL still set");
      env.auto_consume = 1;
      env.consume();
      run_one(p_job(32, 32, 1, -1));
    endtask

    // Interrupt enables and clearing
    task t_irq();
      wme_desc d;
      bit [31:0] value;
      env.bring_up();
      env.check(vif.irq === 1'b0, "irq high after reset");
      run_one(p_job(32, 16, 1, 0));
      env.wait_cycles(4);
      read_irq(value);
      env.check(value == IrqCompletion, $sformatf("IRQ_STATUS %h after a job", value));
      env.check(vif.irq === 1'b0, "irq high while disabled");
      env.write_reg(RegIrqEnable, IrqCompletion);
      env.wait_cycles(3);
      env.check(vif.irq === 1'b1, "irq low with COMPLETION enabled and pending");
      env.write_reg(RegIrqStatus, IrqCompletion);
      env.wait_cycles(3);
      env.check(vif.irq === 1'b0, "irq high after clear");
      read_irq(value);
      env.check(value == 0, $sformatf("IRQ_STATUS %h after clear", value));
      // An invalid job raises JOB_ERROR
      env.write_reg(RegIrqEnable, IrqJobError);
      d = p_job(32, 16, 0, 0);
      d.refs_a = 0;
      run_one(d);
      env.wait_cycles(4);
      read_irq(value);
      env.check(value == (IrqCompletion | IrqJobError), $sformatf("IRQ_STATUS %h", value));
      env.check(vif.irq === 1'b1, "irq low with JOB_ERROR");
      env.write_reg(RegIrqStatus, IrqJobError);
      env.wait_cycles(3);
      env.check(vif.irq === 1'b0, "irq high with only COMPLETION pending");
      env.write_reg(RegIrqStatus, 32'hF);
      env.write_reg(RegIrqEnable, 0);
    endtask

    // Abort with bursts in flight or write data held back
    task t_abort(bit stall_writes);
      wme_desc jobs[$];
      bit [31:0] value;
      bit [31:0] cons;
      int first;
      int done_before;
      env.bring_up();
      env.sb.ignore_unknown = 1;
      first = env.desc_prod;
      for (int k = 0; k < 4; k++) jobs.push_back(p_job(96, 64, k, -k));
      env.submit(jobs);
      if (stall_writes) begin
        wait (env.slave.aw_count > 2);
        env.slave.w_stall = 1;
        env.wait_cycles(200);
      end else begin
        wait (env.slave.reads.size() > 8);
      end
      env.write_reg(RegCtrl, CtrlAbort | CtrlEnable);
      read_expect(RegCtrl, CtrlAbort, "CTRL during abort");
      env.read_reg(RegStatus, value);
      env.check(value[2] == 1'b1, "ABORTING not set");
      if (stall_writes) begin
        env.wait_cycles(300);
        env.slave.w_stall = 0;
      end
      env.wait_status_clear(StAborting);
      read_irq(value);
      env.check(value[2] == 1'b1, "ABORT_DONE not set");
      env.check(env.slave.outstanding() == 0, "bursts outstanding after the abort");
      done_before = env.sb.completions_ok;
      env.read_reg(RegDescCons, cons);
      env.check(int'(cons) == env.model.ring(first + done_before), $sformatf(
                "DESC_CONS %0d after %0d completions", cons, done_before));
      read_expect(RegCtrl, 0, "CTRL after abort");
      env.write_reg(RegIrqStatus, IrqAbortDone);
      // Fetch resumes at DESC_CONS: the aborted jobs run again, then a new one
      env.sb.flush();
      env.sb.ignore_unknown = 0;
      env.model.run(int'(cons), 4 - done_before);
      env.sb.expect_jobs(int'(cons), 4 - done_before);
      env.enable();
      jobs.delete();
      jobs.push_back(p_job(32, 32, 1, 1));
      run_jobs(jobs);
      env.wait_completions(5);
    endtask

    // Reset in the middle of traffic, then an access and a doorbell in the first cycle
    task t_reset_midtraffic();
      wme_desc jobs[$];
      wme_desc d;
      bit [31:0] value;
      bit [31:0] w[32];
      env.bring_up();
      for (int k = 0; k < 3; k++) jobs.push_back(p_job(96, 64, k, 1));
      env.submit(jobs);
      wait (env.slave.reads.size() > 10 && env.slave.aw_count > 1);
      vif.rst_n <= 1'b0;
      @(posedge vif.clk);
      @(posedge vif.clk);
      env.check(vif.irq === 1'b0, "irq during reset");
      env.model.results.delete();
      env.sb.flush();
      env.sb.ignore_unknown = 1;
      // Next job sits in entry zero of a fresh ring before reset ends
      env.desc_base = maddr_t'(env.alloc(128 * 8)) << 6;
      env.cmpl_base = maddr_t'(env.alloc(32 * 8)) << 6;
      env.model.desc_base = env.desc_base;
      env.model.desc_size = 8;
      env.desc_size = 8;
      env.cmpl_size = 8;
      env.sb.cmpl_base = env.cmpl_base;
      env.sb.cmpl_size = 8;
      d = p_job(32, 32, 2, -2);
      d.pack(w);
      for (int i = 0; i < 32; i++) env.sw_write32(env.desc_base + maddr_t'(4 * i), w[i]);
      repeat (3) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      fork
        env.lite.read(RegId, value);
        env.lite.write(RegDescProd, 1);
      join
      env.check(value == IdValue, $sformatf("ID read in the first cycle: %h", value));
      read_expect(RegDescProd, 1, "DESC_PROD written in the first cycle");
      read_expect(RegCmplProd, 0, "CMPL_PROD after reset");
      env.write_reg(RegDescBaseLo, env.desc_base[31:0]);
      env.write_reg(RegDescBaseHi, {24'd0, env.desc_base[39:32]});
      env.write_reg(RegDescSize, 8);
      env.write_reg(RegCmplBaseLo, env.cmpl_base[31:0]);
      env.write_reg(RegCmplBaseHi, {24'd0, env.cmpl_base[39:32]});
      env.write_reg(RegCmplSize, 8);
      env.set_filter(TapsH264, 5, 6);
      for (int i = 0; i < 64; i++) env.model.cost_table[i] = 0;
      env.model.run(0, 1);
      env.sb.expect_jobs(0, 1);
      env.desc_prod = 1;
      env.cmpl_cons = 0;
      env.sb.completions_ok = 0;
      env.sb.ignore_unknown = 0;
      env.enable();
      env.wait_completions(1);
    endtask

    // Level C+, pairing and merged windows
    task t_cplus_pairing();
      wme_desc jobs[$];
      wme_desc p;
      wme_desc b;
      env.bring_up();
      // Merged P job
      p = p_job(80, 48, 20, 3, 2);
      p.level_cplus = 1;
      p.merged = 1;
      p.range_x = 96;
      p.refine_x = 8;
      add_temporal(p, 70, 10);
      jobs.push_back(p);
      // Paired B job right behind it, both pictures on the same two references
      b = p_job(80, 48, 4, -2, 2);
      add_picture_b(b, -3, 1, 2);
      b.ref_pic[2] = b.ref_pic[0];
      b.ref_pic[3] = b.ref_pic[1];
      b.level_cplus = 1;
      b.pairing = 1;
      b.merged = 1;
      b.range_x = 64;
      b.frac_enable = 1;
      add_temporal(b, 12, -6);
      b.temporal[2] = env.vector_field(b.blocks_x() * b.blocks_y(), -20, 8);
      jobs.push_back(b);
      run_jobs(jobs);
      env.check_counters();
    endtask

    // Single-window P jobs at +-24 by +-12 across stripe boundaries, where the next
    // search's region is not filled while the current one holds its slots
    task t_stripe_boundary();
      wme_desc jobs[$];
      wme_desc d;
      env.bring_up();
      for (int variant = 0; variant < 4; variant++) begin
        d = p_job(112, 80, 5 - 3 * variant, 2 * variant - 3, 1);
        d.range_x = 24;
        d.range_y = 12;
        d.refine_x = (variant % 2) ? 24 : 6;
        d.refine_y = (variant % 2) ? 12 : 6;
        d.level_cplus = variant >= 2;
        d.frac_enable = variant == 1 || variant == 2;
        add_temporal(d, 8 * variant - 12, 4 - 2 * variant);
        jobs.push_back(d);
      end
      run_jobs(jobs);
      env.check_counters();
    endtask

    // Window layouts that change from job to job: chained rings, then four rings
    // on the same windows, then chained again
    task t_layout_change();
      wme_desc jobs[$];
      wme_desc d;
      env.bring_up();
      d = p_job(96, 48, 24, 2, 1);
      d.merged = 1;
      d.range_x = 80;
      d.refine_x = 6;
      d.level_cplus = 1;
      jobs.push_back(d);
      d = p_job(96, 48, -5, 3, 2);
      add_picture_b(d, 6, -2, 2);
      d.pairing = 1;
      d.range_x = 24;
      d.level_cplus = 1;
      d.frac_enable = 1;
      jobs.push_back(d);
      d = p_job(96, 48, 40, -4, 1);
      d.range_x = 48;
      d.refine_x = 8;
      jobs.push_back(d);
      d = p_job(96, 48, 3, 1, 2);
      add_picture_b(d, -4, 2, 1);
      d.ref_pic[2] = d.ref_pic[1];
      d.pairing = 1;
      jobs.push_back(d);
      run_jobs(jobs);
      env.check_counters();
    endtask

    // Byte counters against the traffic rules
    task t_traffic();
      wme_desc jobs[$];
      wme_desc d;
      bit [31:0] value;
      env.bring_up();
      d = p_job(64, 48, 3, 3);
      add_temporal(d, 12, 12);
      jobs.push_back(d);
      d = p_job(50, 40, -5, 2, 2);
      d.level_cplus = 1;
      jobs.push_back(d);
      d = p_job(64, 32, 1, 1, 1);
      add_picture_b(d, 2, 2, 1);
      d.ref_pic[2] = d.ref_pic[0];
      d.pairing = 1;
      jobs.push_back(d);
      run_jobs(jobs);
      env.check_counters();
      env.clear_counters();
      for (bit [11:0] a = RegRdRef; a <= RegWr + 4; a += 4) read_expect(a, 0, "counter cleared");
    endtask

    // Ladder of clip rungs: spatial chain across rungs, temporal across frames
    task t_ladder(bit report_only);
      int widths[4];
      int heights[4];
      wme_picture pics[4][];
      wme_desc jobs[$];
      wme_desc d;
      bit [31:0] prev_field[4];
      int frames;
      longint unsigned start;
      longint unsigned busy;
      longint unsigned stripe;
      longint unsigned blocks;
      longint unsigned ref_bytes;
      longint unsigned pred_bytes;
      longint unsigned model_pred;
      longint unsigned ar_start;
      env.bring_up(16, 64);
      frames = load_clips(widths, heights, pics);
      if (frames < 2) begin
        env.check(0, "clips missing");
        return;
      end
      env.clear_counters();
      start = vif.cycle;
      ar_start = env.slave.ar_count;
      blocks = 0;
      model_pred = 0;
      for (int f = 1; f < frames; f++) begin
        jobs.delete();
        for (int rung = 0; rung < 4; rung++) begin
          d = new();
          d.width = widths[rung];
          d.height = heights[rung];
          d.stride = (d.width + 15) / 16;
          d.layer = rung;
          d.group = f;
          d.refs_a = 1;
          d.range_x = 32;
          d.range_y = 16;
          d.refine_x = 3;
          d.refine_y = 3;
          d.lambda = 20;
          d.frac_enable = 1;
          d.level_cplus = rung >= 2;
          d.pred_enable = 8'h01;
          d.cur_a = pics[rung][f].base;
          d.ref_pic[0] = pics[rung][f-1].base;
          d.record[0] = env.new_field(d.blocks_x(), d.blocks_y());
          d.cookie = 32'(f * 16 + rung);
          if (rung > 0) chain(d, jobs[rung-1], -1);
          if (f > 1) begin
            d.pred_enable[7] = 1'b1;
            d.temporal[0] = prev_field[rung];
            d.temporal_prod[0] = ProducerNone;
            d.dist_cur[0] = 1;
            d.dist_src[0] = 1;
          end
          jobs.push_back(d);
          blocks += d.blocks_x() * d.blocks_y();
        end
        for (int rung = 0; rung < 4; rung++) prev_field[rung] = jobs[rung].record[0];
        run_jobs(jobs);
        env.read_counter(RegRdPred, pred_bytes);
        for (int rung = 0; rung < 4; rung++) begin
          model_pred += env.model.results[env.model.ring(env.desc_prod-4+rung)].pred_bytes;
        end
        $display("ladder: frame %0d, predictor bytes %0d, model at most %0d", f, pred_bytes,
                 model_pred);
      end
      env.read_counter(RegBusyCyc, busy);
      env.read_counter(RegStripeCyc, stripe);
      env.read_counter(RegRdRef, ref_bytes);
      $display("ladder: %0d blocks in %0d cycles, %0.1f cycles per block", blocks,
               vif.cycle - start, real'(vif.cycle - start) / blocks);
      $display("ladder: array busy %0d, stripe active %0d, ratio %0.3f", busy, stripe,
               stripe == 0 ? 0.0 : real'(busy) / stripe);
      $display("ladder: reference bytes %0d", ref_bytes);
      print_port_bound("ladder", 64 * (env.slave.ar_count - ar_start), int'(blocks), busy);
      if (!report_only) env.check_counters();
    endtask

    // Reference bytes of Level C against C+ and pairing
    task t_occupancy();
      wme_desc d;
      longint unsigned bytes[3];
      longint unsigned start;
      longint unsigned busy;
      longint unsigned stripe;
      longint unsigned ar_start;
      longint unsigned port_bytes;
      env.bring_up();
      env.slave.read_latency = 300;
      for (int mode = 0; mode < 3; mode++) begin
        env.clear_counters();
        d = p_job(128, 64, 6, 3, 1);
        add_picture_b(d, 5, 2, 1);
        d.ref_pic[2] = d.ref_pic[0];
        d.range_x = 32;
        d.range_y = 16;
        d.level_cplus = mode >= 1;
        d.pairing = mode == 2;
        start = vif.cycle;
        ar_start = env.slave.ar_count;
        run_one(d);
        port_bytes = 64 * (env.slave.ar_count - ar_start);
        env.read_counter(RegRdRef, bytes[mode]);
        env.read_counter(RegBusyCyc, busy);
        env.read_counter(RegStripeCyc, stripe);
        $display(
            "occupancy: mode %0d, %0d cycles for %0d block searches, busy %0d, stripe %0d, ratio %0.3f, reference bytes %0d (model %0d)",
            mode, vif.cycle - start, 2 * d.blocks_x() * d.blocks_y(), busy, stripe,
            stripe == 0 ? 0.0 : real'(busy) / stripe, bytes[mode],
            env.model.results[env.model.ring(env.desc_prod-1)].ref_bytes);
        print_port_bound($sformatf("occupancy: mode %0d", mode), port_bytes,
                         2 * d.blocks_x() * d.blocks_y(), busy);
      end
      $display("occupancy: Level C+ saves %0.1f%%, pairing saves %0.1f%% more",
               bytes[0] == 0 ? 0.0 : 100.0 * (1.0 - real'(bytes[1]) / bytes[0]),
               bytes[1] == 0 ? 0.0 : 100.0 * (1.0 - real'(bytes[2]) / bytes[1]));
    endtask

    // Clips listed in the index, smallest rung first
    function int load_clips(ref int widths[4], ref int heights[4], ref wme_picture pics[4][]);
      int fd;
      int index_fd;
      int frames;
      int count;
      int rung;
      int value;
      string dir;
      string line;
      string files[4];
      if (!$value$plusargs("clips=%s", dir)) dir = "dv/tests/cases";
      index_fd = $fopen({dir, "/index.txt"}, "r");
      if (index_fd == 0) begin
        $error("cannot open %s/index.txt", dir);
        return 0;
      end
      rung = 4;
      while (rung > 0 && $fgets(
          line, index_fd
      ) > 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        rung--;
        files[rung] = "";
        if ($sscanf(line, "%s %d %d %d", files[rung], widths[rung], heights[rung], count) != 4)
          return 0;
      end
      $fclose(index_fd);
      if (rung != 0) return 0;
      frames = count;
      for (int r = 0; r < 4; r++) begin
        fd = $fopen({dir, "/", files[r]}, "rb");
        if (fd == 0) begin
          $error("cannot open %s/%s", dir, files[r]);
          return 0;
        end
        pics[r] = new[frames];
        for (int f = 0; f < frames; f++) begin
          pics[r][f] = env.new_picture(widths[r], heights[r]);
          foreach (pics[r][f].pix[i]) begin
            value = $fgetc(fd);
            if (value < 0) begin
              $error("%s ends early", files[r]);
              return 0;
            end
            pics[r][f].pix[i] = byte'(value);
          end
          env.put_picture(pics[r][f]);
        end
        $fclose(fd);
      end
      return frames;
    endfunction

    // Performance measurement on GOP-8 pair jobs

    // Read port rate measured by unit_rdma_s1: 64 bursts at 300 cycles of latency
    localparam real PortBytesPerCycle = 13.1;

    // The read port bounds occupancy when a search needs more port cycles than array
    // cycles. Bytes are every read burst accepted at the port during the run.
    function void print_port_bound(string prefix, longint unsigned port_bytes, int searches,
                                   longint unsigned busy);
      real bytes_per_search;
      real port_cycles;
      real array_cycles;
      real bound;
      bytes_per_search = searches == 0 ? 0.0 : real'(port_bytes) / searches;
      port_cycles = bytes_per_search / PortBytesPerCycle;
      array_cycles = searches == 0 ? 0.0 : real'(busy) / searches;
      bound = port_cycles <= array_cycles ? 1.0 : array_cycles / port_cycles;
      $display("%s: port bytes per search: %0.1f", prefix, bytes_per_search);
      $display("%s: port cycles per search: %0.2f at %0.1f bytes per cycle (unit_rdma_s1)",
               prefix, port_cycles, PortBytesPerCycle);
      $display("%s: array cycles per search: %0.2f", prefix, array_cycles);
      $display("%s: occupancy bound of the read port: %0.1f%%", prefix, 100.0 * bound);
    endfunction

    // Record write addresses and cycles seen at the AXI port
    longint unsigned perf_aw_cycle[$];
    maddr_t perf_aw_addr[$];

    task perf_watch_writes();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.mem_req.aw_valid && vif.mem_rsp.aw_ready) begin
          perf_aw_cycle.push_back(vif.cycle);
          perf_aw_addr.push_back(maddr_t'(vif.mem_req.aw.addr));
        end
      end
    endtask

    // One GOP-8 pair job. Picture k of the GOP is the scene moved by k steps; kind 0 is
    // (P8, B4), kinds 1 to 3 are (B2, B6), (B1, B3) and (B5, B7).
    function wme_desc perf_job(int kind, wme_picture gop[9], bit low_rung, bit cplus, bit pairing,
                               int step_x, int step_y);
      int cur_index[2];
      int ref_index[4];
      int refs[2];
      wme_desc d;
      d = new();
      case (kind)
        0: begin
          cur_index = '{8, 4};
          ref_index = '{0, 0, 0, 8};
          refs = '{1, 2};
        end
        1: begin
          cur_index = '{2, 6};
          ref_index = '{0, 4, 4, 8};
          refs = '{2, 2};
        end
        2: begin
          cur_index = '{1, 3};
          ref_index = '{0, 2, 2, 4};
          refs = '{2, 2};
        end
        default: begin
          cur_index = '{5, 7};
          ref_index = '{4, 6, 6, 8};
          refs = '{2, 2};
        end
      endcase
      d.width = gop[0].width;
      d.height = gop[0].height;
      d.stride = gop[0].stride;
      d.depth10 = gop[0].depth10;
      d.pair = 1;
      d.refs_a = refs[0];
      d.refs_b = refs[1];
      d.level_cplus = cplus;
      d.pairing = pairing;
      d.aggregate = $test$plusargs("aggregate");
      d.frac_enable = 1;
      d.lambda = 20;
      d.group = 0;
      d.cur_a = gop[cur_index[0]].base;
      d.cur_b = gop[cur_index[1]].base;
      if (low_rung) begin
        d.layer = 0;
        d.range_x = 24;
        d.range_y = 12;
        d.refine_x = 24;
        d.refine_y = 12;
        d.pred_enable = 8'h80;
      end else begin
        d.layer = 1;
        d.range_x = 16;
        d.range_y = 16;
        d.refine_x = 6;
        d.refine_y = 6;
        d.pred_enable = 8'hFF;
        d.src_blocks_x = (d.blocks_x() + 1) / 2;
        d.src_blocks_y = (d.blocks_y() + 1) / 2;
        d.mv_scale_x = 512;
        d.mv_scale_y = 512;
      end
      for (int s = 0; s < 4; s++) begin
        int distance;
        if (!d.present(s)) continue;
        distance = cur_index[s/2] - ref_index[s];
        d.ref_pic[s] = gop[ref_index[s]].base;
        // Area records follow the block records
        d.record[s] = env.alloc(
            64 * (d.blocks_x() * d.blocks_y() + (d.aggregate ? d.areas_x() * d.areas_y() : 0)));
        d.temporal[s] = env.vector_field(d.blocks_x() * d.blocks_y(), 4 * step_x, 4 * step_y);
        d.dist_cur[s] = distance;
        d.dist_src[s] = 1;
        if (!low_rung)
          d.spatial[s] = env.vector_field(
              d.src_blocks_x * d.src_blocks_y, 2 * step_x * distance, 2 * step_y * distance
          );
      end
      d.cookie = 32'(kind);
      return d;
    endfunction

    // Runs the GOP's pair jobs and reports cycles, occupancy and traffic from the
    // record writes and the counters.
    task t_perf(string name, int width, int height, bit low_rung, bit cplus, bit pairing,
                int jobs_count, int write_ready_pct, bit depth10 = 0);
      wme_picture gop[9];
      wme_desc jobs[$];
      wme_desc tail;
      longint unsigned busy;
      longint unsigned stripe_cycles;
      longint unsigned ref_bytes;
      longint unsigned start;
      longint unsigned first_cycle[$];
      longint unsigned last_cycle[$];
      int count[$];
      int stripe_job[$];
      int stripe_of[int];
      int expected_searches;
      real per_search[$];
      real steady;
      real stripe_overhead;
      real job_overhead;
      int searches;
      int stripe_boundaries;
      int job_boundaries;
      int step_x;
      int step_y;
      longint unsigned ar_start;
      longint unsigned port_bytes;
      string boundary_gaps;
      step_x = 2;
      step_y = 1;
      void'($value$plusargs("perf_width=%d", width));
      void'($value$plusargs("perf_height=%d", height));
      void'($value$plusargs("perf_jobs=%d", jobs_count));
      env.bring_up(16, 64);
      env.slave.read_latency = 300;
      env.slave.read_spread  = 60;
      env.slave.aw_ready_pct = write_ready_pct;
      env.slave.w_ready_pct  = write_ready_pct;
      for (int k = 0; k < 9; k++) begin
        gop[k] = depth10 ? env.new_picture10(width, height) : env.new_picture(width, height);
        env.fill_scene(gop[k], scene, step_x * k, step_y * k);
      end
      for (int j = 0; j < jobs_count; j++)
        jobs.push_back(perf_job(j % 4, gop, low_rung, cplus, pairing, step_x, step_y));
      // A short job of the same shape closes the last boundary
      tail = perf_job(1, gop, low_rung, cplus, pairing, step_x, step_y);
      tail.height = cplus ? 64 : 32;
      jobs.push_back(tail);
      env.clear_counters();
      perf_aw_cycle.delete();
      perf_aw_addr.delete();
      fork
        perf_watch_writes();
      join_none
      start = vif.cycle;
      ar_start = env.slave.ar_count;
      run_jobs(jobs);
      port_bytes = 64 * (env.slave.ar_count - ar_start);
      env.check_counters();
      env.read_counter(RegBusyCyc, busy);
      env.read_counter(RegStripeCyc, stripe_cycles);
      env.read_counter(RegRdRef, ref_bytes);

      // Walks of every job: stripes in order, each with its first and last record
      searches = 0;
      foreach (jobs[j]) begin
        int walks;
        int rows;
        int stripes;
        walks = (jobs[j].pairing || !jobs[j].pair) ? 1 : 2;
        rows = jobs[j].level_cplus ? 2 : 1;
        stripes = (jobs[j].blocks_y() + rows - 1) / rows;
        for (int w = 0; w < walks; w++)
        for (int t = 0; t < stripes; t++) begin
          stripe_of[j*65536+w*4096+t] = first_cycle.size();
          first_cycle.push_back(0);
          last_cycle.push_back(0);
          count.push_back(0);
          stripe_job.push_back(j);
        end
      end
      foreach (perf_aw_addr[i]) begin
        foreach (jobs[j]) begin
          for (int s = 0; s < 4; s++) begin
            maddr_t base;
            int block;
            int index;
            int walk;
            int rows;
            if (!jobs[j].present(s)) continue;
            base = maddr_t'(jobs[j].record[s]) << 6;
            if (perf_aw_addr[i] < base ||
                perf_aw_addr[i] >= base + maddr_t'(64 * jobs[j].blocks_x() * jobs[j].blocks_y()))
              continue;
            block = int'((perf_aw_addr[i] - base) >> 6);
            walk  = (jobs[j].pairing || !jobs[j].pair) ? 0 : s / 2;
            rows  = jobs[j].level_cplus ? 2 : 1;
            index = stripe_of[j*65536+walk*4096+block/jobs[j].blocks_x()/rows];
            if (count[index] == 0 || perf_aw_cycle[i] < first_cycle[index])
              first_cycle[index] = perf_aw_cycle[i];
            if (count[index] == 0 || perf_aw_cycle[i] > last_cycle[index])
              last_cycle[index] = perf_aw_cycle[i];
            count[index]++;
            searches++;
          end
        end
      end

      // Steady rate inside full stripes, then the excess at stripe and job boundaries
      foreach (count[k])
        if (count[k] > 1 && stripe_job[k] != jobs.size() - 1)
          per_search.push_back(real'(last_cycle[k] - first_cycle[k]) / (count[k] - 1));
      per_search.sort();
      steady = per_search.size() == 0 ? 0.0 : per_search[per_search.size()/2];
      stripe_overhead = 0.0;
      job_overhead = 0.0;
      stripe_boundaries = 0;
      job_boundaries = 0;
      boundary_gaps = "";
      for (int k = 0; k + 1 < count.size(); k++) begin
        if (count[k] == 0 || count[k+1] == 0) continue;
        if (stripe_job[k] == stripe_job[k+1]) begin
          stripe_overhead += real'(first_cycle[k+1] - first_cycle[k]) - count[k] * steady;
          stripe_boundaries++;
        end else begin
          job_overhead += real'(first_cycle[k+1] - last_cycle[k]) - steady;
          job_boundaries++;
          boundary_gaps = {
            boundary_gaps, $sformatf(" %0d", longint'(first_cycle[k+1]) - longint'(last_cycle[k]))
          };
        end
      end
      if (stripe_boundaries > 0) stripe_overhead /= stripe_boundaries;
      if (job_boundaries > 0) job_overhead /= job_boundaries;
      // The job boundary also holds one stripe boundary
      job_overhead -= stripe_overhead;
      expected_searches = 0;
      foreach (jobs[j])
        for (int s = 0; s < 4; s++)
          if (jobs[j].present(s)) expected_searches += jobs[j].blocks_x() * jobs[j].blocks_y();
      env.check(searches == expected_searches, $sformatf(
                "%0d record writes seen for %0d searches", searches, expected_searches));
      env.check(stripe_boundaries > 0 && job_boundaries > 0, "no stripe or job boundary measured");

      $display("perf: test: %s", name);
      $display("perf: shape: %s", low_rung ? "low" : "top");
      $display("perf: depth: %0d", depth10 ? 10 : 8);
      $display("perf: level c+: %0d", cplus);
      $display("perf: pairing: %0d", pairing);
      $display("perf: width: %0d", width);
      $display("perf: height: %0d", height);
      $display("perf: jobs: %0d", jobs.size());
      $display("perf: searches: %0d", searches);
      $display("perf: cycles: %0d", vif.cycle - start);
      $display("perf: cycles per search: %0.2f", steady);
      $display("perf: stripe overhead cycles: %0.1f", stripe_overhead);
      $display("perf: job overhead cycles: %0.1f", job_overhead);
      $display("perf: busy cycles: %0d", busy);
      $display("perf: stripe cycles: %0d", stripe_cycles);
      $display("perf: busy ratio: %0.3f", stripe_cycles == 0 ? 0.0 : real'(busy) / stripe_cycles);
      $display("perf: reference bytes: %0d", ref_bytes);
      $display("perf: job boundaries, last record to next first record:%s cycles", boundary_gaps);
      print_port_bound("perf", port_bytes, searches, busy);
    endtask

    // Test groups kept in files of their own
    `include "wme_tests_stages.svh"
    `include "wme_tests_range.svh"
    `include "wme_tests_order.svh"
    `include "wme_tests_cover.svh"
    `include "wme_tests_fill.svh"
    `include "wme_tests_hang.svh"
    `include "wme_tests_filter.svh"
    `include "wme_tests_agg.svh"
    `include "wme_tests_depth.svh"
    `include "wme_tests_review.svh"
    `include "wme_tests_signoff.svh"
    `include "wme_tests_refs.svh"
    `include "wme_tests_share.svh"
    `include "wme_tests_perf_refs.svh"
    `include "wme_tests_chroma.svh"
    `include "wme_tests_defects.svh"

    task run(string name);
      int count;
      bit found;
      env.start();
      case (name)
        "reg_access": t_reg_access();
        "p_single": t_p_single();
        "b_two_refs": t_b_two_refs();
        "odd_sizes": t_odd_sizes();
        "one_block": t_one_block();
        "random": begin
          if (!$value$plusargs("jobs=%d", count)) count = 12;
          t_random(count);
        end
        "flat_costs": t_flat_costs();
        "far_predictors": t_far_predictors();
        "validation": t_validation();
        "own_field": t_own_field();
        "mutual_producers": t_mutual_producers();
        "producer_later": t_producer_later();
        "producer_inflight": t_producer_inflight();
        "read_error": t_bus_errors(0);
        "write_error": t_bus_errors(1);
        "desc_read_error": t_fault(0);
        "cmpl_write_error": t_fault(1);
        "desc_ring_full": t_desc_ring_full();
        "cmpl_ring_full": t_cmpl_ring_full();
        "irq": t_irq();
        "abort_inflight": t_abort(0);
        "abort_wstall": t_abort(1);
        "reset_midtraffic": t_reset_midtraffic();
        "cplus_pairing": t_cplus_pairing();
        "layout_change": t_layout_change();
        "stripe_boundary": t_stripe_boundary();
        "traffic": t_traffic();
        "ladder": t_ladder(0);
        "throughput": t_ladder(1);
        "occupancy": t_occupancy();
        // The 960x540 run stops after 188 rows, because its cycles per search are the
        // same in every stripe. The Level C+ saving and the occupancy of the top rungs
        // change with the stripes per job, so those runs keep all 720 rows.
        "perf_top": t_perf(name, 320, 720, 0, 1, 1, 4, 100);
        "perf_top_c": t_perf(name, 320, 720, 0, 0, 1, 4, 100);
        "perf_top_nopair": t_perf(name, 320, 720, 0, 1, 0, 4, 100);
        "perf_small": t_perf(name, 128, 188, 1, 1, 1, 4, 100);
        "perf_occupancy": t_perf(name, 320, 720, 0, 1, 1, 4, 50);
        default: begin
          run_stages(name, found);
          if (!found) run_range(name, found);
          if (!found) run_order(name, found);
          if (!found) run_cover(name, found);
          if (!found) run_fill(name, found);
          if (!found) run_hang(name, found);
          if (!found) run_filter(name, found);
          if (!found) run_agg(name, found);
          if (!found) run_depth(name, found);
          if (!found) run_review(name, found);
          if (!found) run_signoff(name, found);
          if (!found) run_refs_tests(name, found);
          if (!found) run_share(name, found);
          if (!found) run_perf_refs(name, found);
          if (!found) run_chroma(name, found);
          if (!found) run_defects(name, found);
          env.check(found, {"unknown test ", name});
        end
      endcase
      env.wait_cycles(20);
      env.check(env.sb.expected.size() == 0, $sformatf(
                "%0d jobs never completed", env.sb.expected.size()));
      env.check(env.sb.pending_records() == 0, $sformatf(
                "%0d records of no completed job", env.sb.pending_records()));
      env.report();
      if (env.tally.failed != 0) $fatal(1, "test %s failed", name);
      $finish;
    endtask
  endclass

endpackage
