// Testbench components of the top level
package wme_tb_pkg;
  import wme_model_pkg::*;

  // Register offsets
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegCtrl = 12'h004;
  localparam bit [11:0] RegStatus = 12'h008;
  localparam bit [11:0] RegIrqStatus = 12'h00C;
  localparam bit [11:0] RegIrqEnable = 12'h010;
  localparam bit [11:0] RegFaultStatus = 12'h014;
  localparam bit [11:0] RegFaultAddrLo = 12'h018;
  localparam bit [11:0] RegFaultAddrHi = 12'h01C;
  localparam bit [11:0] RegDescBaseLo = 12'h020;
  localparam bit [11:0] RegDescBaseHi = 12'h024;
  localparam bit [11:0] RegDescSize = 12'h028;
  localparam bit [11:0] RegDescProd = 12'h02C;
  localparam bit [11:0] RegDescCons = 12'h030;
  localparam bit [11:0] RegCmplBaseLo = 12'h040;
  localparam bit [11:0] RegCmplBaseHi = 12'h044;
  localparam bit [11:0] RegCmplSize = 12'h048;
  localparam bit [11:0] RegCmplProd = 12'h04C;
  localparam bit [11:0] RegCmplCons = 12'h050;
  localparam bit [11:0] RegFilterTaps0 = 12'h060;
  localparam bit [11:0] RegFilterTaps1 = 12'h064;
  localparam bit [11:0] RegFilterCtrl = 12'h068;
  localparam bit [11:0] RegRdRef = 12'h080;
  localparam bit [11:0] RegRdCur = 12'h088;
  localparam bit [11:0] RegRdPred = 12'h090;
  localparam bit [11:0] RegRdDesc = 12'h098;
  localparam bit [11:0] RegWr = 12'h0A0;
  localparam bit [11:0] RegBusyCyc = 12'h0A8;
  localparam bit [11:0] RegStripeCyc = 12'h0B0;
  localparam bit [11:0] RegChromaTaps = 12'h0C0;
  localparam bit [11:0] RegChromaCtrl = 12'h0E0;
  localparam bit [11:0] RegCostTable = 12'h100;

  localparam bit [31:0] CtrlEnable = 32'h1;
  localparam bit [31:0] CtrlAbort = 32'h2;
  localparam bit [31:0] CtrlInit = 32'h4;
  localparam bit [31:0] CtrlClearCounters = 32'h8;

  localparam bit [31:0] StBusy = 32'h1;
  localparam bit [31:0] StHalted = 32'h2;
  localparam bit [31:0] StAborting = 32'h4;
  localparam bit [31:0] StCmplFull = 32'h8;

  localparam bit [31:0] IrqCompletion = 32'h1;
  localparam bit [31:0] IrqJobError = 32'h2;
  localparam bit [31:0] IrqAbortDone = 32'h4;
  localparam bit [31:0] IrqFault = 32'h8;

  // ID register: release 1.2 today, 1.3 once further references are built
  localparam bit [31:0] IdRelease12 = 32'h574D0102;
  localparam bit [31:0] IdRelease13 = 32'h574D0103;
  localparam bit [31:0] IdValue = IdRelease13;

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlvErr = 2'b10;
  localparam bit [1:0] RespDecErr = 2'b11;

  // Filters
  localparam int TapsH264[8] = '{0, 1, -5, 20, 20, -5, 1, 0};
  localparam int TapsHevc[8] = '{-1, 4, -11, 40, 40, -11, 4, -1};
  localparam int TapsBilinear[8] = '{0, 0, 0, 1, 1, 0, 0, 0};

  typedef class wme_scoreboard;

  // Checks shared by every component
  class wme_tally;
    int passed;
    int failed;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $error("%s", what);
      end
    endfunction
  endclass

  // Error ranges of the memory
  class wme_range;
    maddr_t lo;
    maddr_t hi;
    bit [1:0] resp;
    // Read bursts of the range return this many cycles late
    int delay;
  endclass

  class wme_read_burst;
    int id;
    maddr_t addr;
    longint unsigned due;
    int beat;
    bit [1:0] resp;
    int log_index;
  endclass

  // Read burst as the port saw it, kept when a test asks for the log
  typedef struct {
    maddr_t addr;
    longint unsigned ar_cycle;
    longint unsigned done_cycle;
  } wme_read_log_t;

  // Write burst as the port saw it
  typedef struct {
    maddr_t addr;
    int len;
    bit strobe_seen;
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
  } wme_write_log_t;

  class wme_write_burst;
    maddr_t addr;
    int len;
    int beat;
    bit [511:0] data;
    bit strobe_seen;
    bit [15:0] strobe;
    int size;
    bit [1:0] resp;
    longint unsigned aw_cycle;
    longint unsigned due;
    longint unsigned b_cycle;
  endclass

  `include "wme_tb_cover.svh"

  // AXI4 slave memory
  class wme_axi_slave;
    virtual wme_tb_if vif;
    wme_mem mem;
    wme_tally tally;
    wme_scoreboard sb;
    int read_latency;
    int read_spread;
    int ar_ready_pct;
    int aw_ready_pct;
    int w_ready_pct;
    int b_delay_max;
    bit w_stall;
    bit r_stall;
    // Whole bursts, oldest first, for runs that must repeat cycle for cycle
    bit read_in_order;
    // A read burst once begun keeps the data bus to its last beat
    bit read_whole_bursts;
    int read_bursts;
    wme_range read_errors[$];
    wme_range write_errors[$];
    wme_read_burst reads[$];
    bit id_busy[64];
    wme_write_burst aws[$];
    wme_write_burst bq[$];
    wme_pkg::axi_rsp_t cur;
    int r_sel;
    longint unsigned ar_count;
    longint unsigned aw_count;
    longint unsigned zero_strobe_bursts;
    int max_outstanding;
    // Every burst with its cycles, for tests that check order and counts
    bit log_on;
    wme_read_log_t read_log[$];
    wme_write_log_t write_log[$];

    function new(virtual wme_tb_if vif, wme_mem mem, wme_tally tally);
      this.vif = vif;
      this.mem = mem;
      this.tally = tally;
      read_latency = 300;
      read_spread = 60;
      ar_ready_pct = 90;
      aw_ready_pct = 80;
      w_ready_pct = 80;
      b_delay_max = 12;
      read_bursts = 64;
      clear();
    endfunction

    function void clear();
      reads.delete();
      aws.delete();
      bq.delete();
      foreach (id_busy[i]) id_busy[i] = 0;
      cur = '0;
    endfunction

    function bit [1:0] error_of(wme_range ranges[$], maddr_t addr, int bytes);
      foreach (ranges[i])
      if (addr + maddr_t'(bytes) > ranges[i].lo && addr <= ranges[i].hi) return ranges[i].resp;
      return RespOkay;
    endfunction

    function int delay_of(wme_range ranges[$], maddr_t addr, int bytes);
      foreach (ranges[i])
      if (addr + maddr_t'(bytes) > ranges[i].lo && addr <= ranges[i].hi) return ranges[i].delay;
      return 0;
    endfunction

    function int outstanding();
      return reads.size() + aws.size() + bq.size();
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          clear();
          vif.mem_rsp <= '0;
        end else begin
          step();
        end
      end
    endtask

    function void step();
      wme_pkg::axi_req_t req;
      wme_pkg::axi_rsp_t nxt;
      wme_read_burst rb;
      wme_write_burst wb;
      int ready[$];
      int begun;
      longint unsigned now;
      req = vif.mem_req;
      nxt = cur;
      now = vif.cycle;

      // Read address
      if (req.ar_valid && cur.ar_ready) begin
        tally.check(
            req.ar.len == 3 && req.ar.size == 4 && req.ar.burst == 2'b01, $sformatf(
            "AR burst shape len %0d size %0d burst %0d", req.ar.len, req.ar.size, req.ar.burst));
        tally.check(req.ar.addr[5:0] == 0, $sformatf("AR address %h not aligned", req.ar.addr));
        tally.check(int'(req.ar.id) < read_bursts && !id_busy[req.ar.id], $sformatf(
                    "ARID %0d reused or out of range", req.ar.id));
        rb = new();
        rb.id = int'(req.ar.id);
        rb.addr = maddr_t'(req.ar.addr);
        rb.due = now + read_latency + $urandom_range(0, read_spread);
        rb.resp = error_of(read_errors, rb.addr, 64);
        rb.due += longint'(delay_of(read_errors, rb.addr, 64));
        rb.log_index = -1;
        if (log_on) begin
          rb.log_index = read_log.size();
          read_log.push_back('{rb.addr, now, 0});
        end
        id_busy[rb.id] = 1;
        reads.push_back(rb);
        ar_count++;
        if (reads.size() > max_outstanding) max_outstanding = reads.size();
      end

      // Read data
      if (cur.r_valid && req.r_ready) begin
        rb = reads[r_sel];
        rb.beat++;
        if (rb.beat == 4) begin
          if (rb.log_index >= 0) read_log[rb.log_index].done_cycle = now;
          id_busy[rb.id] = 0;
          reads.delete(r_sel);
        end
      end

      // Write address
      if (req.aw_valid && cur.aw_ready) begin
        tally.check(
            (req.aw.len == 3 || req.aw.len == 1 || req.aw.len == 0) && req.aw.size == 4 &&
                    req.aw.burst == 2'b01 && req.aw.id == 0,
            $sformatf(
            "AW burst shape len %0d size %0d burst %0d id %0d",
            req.aw.len,
            req.aw.size,
            req.aw.burst,
            req.aw.id
            ));
        tally.check((req.aw.len == 3) ? req.aw.addr[5:0] == 0 :
                    (req.aw.len == 1) ? req.aw.addr[4:0] == 0 : req.aw.addr[3:0] == 0,
                    $sformatf("AW address %h not aligned", req.aw.addr));
        wb = new();
        wb.addr = maddr_t'(req.aw.addr);
        wb.len = int'(req.aw.len);
        wb.size = int'(req.aw.size);
        wb.aw_cycle = now;
        wb.resp = error_of(write_errors, wb.addr, 16 * (wb.len + 1));
        aws.push_back(wb);
        aw_count++;
      end

      // Write data
      if (req.w_valid && aws.size() == 0) tally.check(0, "W valid before its AW handshake");
      if (req.w_valid && cur.w_ready && aws.size() > 0) begin
        wb = aws[0];
        tally.check(req.w.last == (wb.beat == wb.len), $sformatf("WLAST wrong on beat %0d", wb.beat
                    ));
        // A single beat is a table sum write, the only write with a partial strobe
        if (wb.len == 0)
          tally.check(req.w.strb == 16'h0FF0 || req.w.strb == '0, $sformatf(
                      "sum write WSTRB %h", req.w.strb));
        else
          tally.check(req.w.strb == '1 || req.w.strb == '0, $sformatf(
                      "partial WSTRB %h", req.w.strb));
        wb.data[128*wb.beat+:128] = req.w.data;
        if (req.w.strb != 0) begin
          wb.strobe_seen = 1;
          wb.strobe = req.w.strb;
        end
        if (wb.resp == RespOkay)
          for (int i = 0; i < 16; i++)
          if (req.w.strb[i]) mem.write8(wb.addr + maddr_t'(16 * wb.beat + i), req.w.data[8*i+:8]);
        wb.beat++;
        if (wb.beat > wb.len) begin
          void'(aws.pop_front());
          wb.due = now + $urandom_range(1, b_delay_max);
          if (!wb.strobe_seen) zero_strobe_bursts++;
          bq.push_back(wb);
        end
      end

      // Write response
      if (cur.b_valid && req.b_ready) begin
        wb = bq.pop_front();
        wb.b_cycle = now;
        if (log_on) write_log.push_back('{wb.addr, wb.len, wb.strobe_seen, wb.aw_cycle, now});
        sb.on_write(wb);
      end

      // Next outputs
      nxt.ar_ready = $urandom_range(0, 99) < ar_ready_pct;
      nxt.aw_ready = $urandom_range(0, 99) < aw_ready_pct;
      nxt.w_ready  = !w_stall && ($urandom_range(0, 99) < w_ready_pct);
      if (!(cur.r_valid && !req.r_ready)) begin
        nxt.r_valid = 0;
        if (!r_stall) foreach (reads[i]) if (reads[i].due <= now) ready.push_back(i);
        begun = -1;
        if (read_whole_bursts) foreach (ready[k]) if (reads[ready[k]].beat > 0) begun = ready[k];
        if (begun >= 0) begin
          ready.delete();
          ready.push_back(begun);
        end
        if (ready.size() > 0) begin
          r_sel = read_in_order ? ready[0] : ready[$urandom_range(0, ready.size()-1)];
          rb = reads[r_sel];
          nxt.r_valid = 1;
          nxt.r.id = rb.id[wme_pkg::MaxIdWidth-1:0];
          for (int i = 0; i < 16; i++)
          nxt.r.data[8*i+:8] = mem.read8(rb.addr + maddr_t'(16 * rb.beat + i));
          nxt.r.resp = rb.resp;
          nxt.r.last = rb.beat == 3;
        end
      end
      if (!(cur.b_valid && !req.b_ready)) begin
        nxt.b_valid = 0;
        if (bq.size() > 0 && bq[0].due <= now) begin
          nxt.b_valid = 1;
          nxt.b.id = '0;
          nxt.b.resp = bq[0].resp;
        end
      end
      cur = nxt;
      vif.mem_rsp <= nxt;
    endfunction
  endclass

  // AXI4-Lite master
  class wme_lite_driver;
    virtual wme_tb_if vif;
    longint unsigned  last_w_cycle;
    longint unsigned  last_ar_cycle;

    function new(virtual wme_tb_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.reg_req <= '0;
    endfunction

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit aw_done;
      bit w_done;
      vif.reg_req.aw_addr  <= addr;
      vif.reg_req.aw_prot  <= '0;
      vif.reg_req.aw_valid <= 1'b1;
      vif.reg_req.w_data   <= data;
      vif.reg_req.w_strb   <= strb;
      vif.reg_req.w_valid  <= 1'b1;
      vif.reg_req.b_ready  <= 1'b1;
      aw_done = 0;
      w_done  = 0;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (vif.reg_req.aw_valid && vif.reg_rsp.aw_ready) begin
          aw_done = 1;
          vif.reg_req.aw_valid <= 1'b0;
        end
        if (vif.reg_req.w_valid && vif.reg_rsp.w_ready) begin
          w_done = 1;
          last_w_cycle = vif.cycle;
          vif.reg_req.w_valid <= 1'b0;
        end
      end
      do @(posedge vif.clk); while (!vif.reg_rsp.b_valid);
      vif.reg_req.b_ready <= 1'b0;
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      vif.reg_req.ar_addr  <= addr;
      vif.reg_req.ar_prot  <= '0;
      vif.reg_req.ar_valid <= 1'b1;
      vif.reg_req.r_ready  <= 1'b1;
      do @(posedge vif.clk); while (!vif.reg_rsp.ar_ready);
      last_ar_cycle = vif.cycle;
      vif.reg_req.ar_valid <= 1'b0;
      while (!vif.reg_rsp.r_valid) @(posedge vif.clk);
      data = vif.reg_rsp.r_data;
      vif.reg_req.r_ready <= 1'b0;
      @(posedge vif.clk);
    endtask
  endclass

  // Picture in tile layout. An 8-bit picture keeps its samples in pix, a 10-bit one in
  // pix10 and writes them as an MSB and an LSB plane.
  class wme_picture;
    bit [31:0] base;
    int width;
    int height;
    int stride;
    bit depth10;
    byte unsigned pix[];
    shortint unsigned pix10[];
    // Cb and Cr of a picture with chroma planes, ceil(W/2) by ceil(H/2) each
    bit chroma;
    shortint unsigned cpix[];

    function new(int w, int h, int stride, bit depth10 = 0);
      width = w;
      height = h;
      this.stride = stride;
      this.depth10 = depth10;
      if (depth10) pix10 = new[w * h];
      else pix = new[w * h];
    endfunction

    function int get(int x, int y);
      if (depth10) return int'(pix10[y*width+x]);
      return int'(pix[y*width+x]);
    endfunction

    function void set(int x, int y, int value);
      if (depth10) pix10[y*width+x] = shortint'(value & 1023);
      else pix[y*width+x] = byte'(value);
    endfunction

    // Byte of the sample, or of its bits 9:2 in a 10-bit picture. The addresses are
    // worked out here again rather than taken from the model, so that a layout mistake
    // in the model does not also hide in the pictures the tests write.
    function maddr_t addr(int x, int y);
      return (maddr_t'(base) << 6) + maddr_t'((y / 4) * stride * 64 + (x / 16) * 64 + (y % 4) * 16
                                              + (x % 16));
    endfunction

    function bit [31:0] lsb_base();
      return base + 32'(stride * ((height + 3) / 4));
    endfunction

    // Bits 1:0 of the sample are bits 2 (x % 4) + 1 : 2 (x % 4) of this byte
    function maddr_t lsb_addr(int x, int y);
      int offset;
      offset = (y / 16) * stride * 64 + (x / 16) * 64;
      offset += ((y % 16) / 4) * 16 + (y % 4) * 4 + (x % 16) / 4;
      return (maddr_t'(lsb_base()) << 6) + maddr_t'(offset);
    endfunction

    function int bytes();
      if (depth10) return ((height + 3) / 4 + (height + 15) / 16) * stride * 64 + chroma_bytes();
      return ((height + 3) / 4) * stride * 64 + chroma_bytes();
    endfunction

    // Chroma planes
    function int chroma_width();
      return (width + 1) / 2;
    endfunction

    function int chroma_height();
      return (height + 1) / 2;
    endfunction

    function void add_chroma();
      chroma = 1;
      cpix   = new[2 * chroma_width() * chroma_height()];
    endfunction

    function int get_chroma(int c, int u, int w);
      return int'(cpix[(c*chroma_height()+w)*chroma_width()+u]);
    endfunction

    function void set_chroma(int c, int u, int w, int value);
      cpix[(c*chroma_height()+w)*chroma_width()+u] = shortint'(value & (depth10 ? 1023 : 255));
    endfunction

    function bit [31:0] chroma_base();
      return base + 32'(stride * ((height + 3) / 4 + (depth10 ? (height + 15) / 16 : 0)));
    endfunction

    function bit [31:0] chroma_lsb_base();
      return chroma_base() + 32'(stride * ((chroma_height() + 3) / 4));
    endfunction

    function int chroma_bytes();
      if (!chroma) return 0;
      if (depth10) return ((chroma_height() + 3) / 4 + (chroma_height() + 15) / 16) * stride * 64;
      return ((chroma_height() + 3) / 4) * stride * 64;
    endfunction

    // Byte of component c (0 Cb, 1 Cr) of chroma sample (u, w), or of its bits 9:2
    function maddr_t chroma_addr(int c, int u, int w);
      int x;
      x = 2 * u + c;
      return (maddr_t'(chroma_base()) << 6) + maddr_t'((w / 4) * stride * 64 + (x / 16) * 64 +
                                                       (w % 4) * 16 + (x % 16));
    endfunction

    // Bits 1:0 are bits 2 (x % 4) + 1 : 2 (x % 4) of this byte, x = 2 u + c
    function maddr_t chroma_lsb_addr(int c, int u, int w);
      int x;
      int offset;
      x = 2 * u + c;
      offset = (w / 16) * stride * 64 + (x / 16) * 64;
      offset += ((w % 16) / 4) * 16 + (w % 4) * 4 + (x % 16) / 4;
      return (maddr_t'(chroma_lsb_base()) << 6) + maddr_t'(offset);
    endfunction
  endclass

  // Smooth random scene with some grain, defined everywhere
  class wme_scene;
    int seed;
    int grain;

    function new(int seed, int grain);
      this.seed  = seed;
      this.grain = grain;
    endfunction

    function int hash(int x, int y);
      bit [31:0] h;
      h = 32'(x) * 32'h9E3779B1 ^ 32'(y) * 32'h85EBCA77 ^ 32'(seed) * 32'hC2B2AE3D;
      h = h ^ (h >> 15);
      h = h * 32'h2C1B3C6D;
      h = h ^ (h >> 13);
      return int'(h[7:0]);
    endfunction

    // Corners of the 8-pixel grid around (x, y), weighted by distance, times 64
    function int corners(int x, int y);
      int gx;
      int gy;
      int fx;
      int fy;
      gx = x >>> 3;
      gy = y >>> 3;
      fx = x & 7;
      fy = y & 7;
      return hash(gx, gy) * (8 - fx) * (8 - fy) + hash(gx + 1, gy) * fx * (8 - fy) +
             hash(gx, gy + 1) * (8 - fx) * fy + hash(gx + 1, gy + 1) * fx * fy;
    endfunction

    function int value(int x, int y);
      int v;
      v = (corners(x, y) + 32) >>> 6;
      if (grain > 0) v = v + (hash(x + 7919, y + 104729) % (2 * grain + 1)) - grain;
      if (v < 0) v = 0;
      if (v > 255) v = 255;
      return v;
    endfunction

    // The same scene at 10 bits. The corners are interpolated without rounding away the
    // low bits and the grain is four times as large, so bits 1:0 vary from pixel to pixel.
    function int value10(int x, int y);
      int v;
      v = (corners(x, y) + 8) >>> 4;
      v = v + (hash(x + 3571, y + 7907) & 3);
      if (grain > 0) v = v + (hash(x + 7919, y + 104729) % (8 * grain + 1)) - 4 * grain;
      if (v < 0) v = 0;
      if (v > 1023) v = 1023;
      return v;
    endfunction
  endclass

  // Scoreboard of records and completion entries
  class wme_scoreboard;
    wme_model model;
    wme_tally tally;
    wme_job_result expected[$];
    wme_job_result rec_job[maddr_t];
    int rec_search[maddr_t];
    int rec_block[maddr_t];
    wme_write_burst rec_writes[maddr_t][$];
    // Every job expected to write an address, and how many writes each has been given
    wme_job_result rec_owners[maddr_t][$];
    int owner_writes[maddr_t][$];
    maddr_t cmpl_base;
    int cmpl_size;
    int completions;
    int completions_ok;
    bit [255:0] seen_entries[$];
    longint unsigned last_cmpl_cycle;
    bit ignore_unknown;
    wme_cover coverage;

    // Search tables: the byte ranges that only sum writes may touch, kept across
    // flushes, and the sum writes each job is expected to make
    wme_mem mem;
    maddr_t table_lo[$];
    maddr_t table_hi[$];
    int table_entries[$];
    wme_job_result sum_job[maddr_t];
    wme_write_burst sum_writes[maddr_t][$];
    bit [255:0] entry_image[maddr_t];
    int sum_writes_seen;
    // Last block record write address of each pass of the job being checked
    longint unsigned last_record_aw[8];

    function new(wme_model model, wme_tally tally);
      this.model = model;
      this.tally = tally;
    endfunction

    function string search_name(int k);
      if (k < 4) return $sformatf("%0d", k);
      return $sformatf("(%0d, %0d)", k % 4, k / 4);
    endfunction

    function bit [255:0] read_entry(maddr_t addr);
      bit [255:0] value;
      for (int i = 0; i < 32; i++) value[8*i+:8] = mem.read8(addr + maddr_t'(i));
      return value;
    endfunction

    // Table entries of a job that read its table: guarded from then on
    function void expect_table(wme_job_result r);
      maddr_t lo;
      int entries;
      entries = r.desc.table_entries();
      lo = maddr_t'(r.desc.search_table) << 6;
      table_lo.push_back(lo);
      table_hi.push_back(lo + maddr_t'(64 * ((entries + 1) / 2)) - 1);
      table_entries.push_back(entries);
      for (int e = 0; e < entries; e++) begin
        entry_image[lo + maddr_t'(32 * e)] = read_entry(lo + maddr_t'(32 * e));
      end
      if (r.reason != 0) return;
      foreach (r.sum_writes[i]) sum_job[r.sum_writes[i].addr] = r;
    endfunction

    function int table_of(maddr_t addr, int bytes);
      foreach (table_lo[i])
      if (addr + maddr_t'(bytes) > table_lo[i] && addr <= table_hi[i]) return i;
      return -1;
    endfunction

    // Form of a write into a search table: one beat on bytes 20 to 27 of an entry
    function void check_table_write(wme_write_burst wb, int t);
      maddr_t offset;
      offset = wb.addr - table_lo[t];
      tally.check(wb.len == 0 && wb.size == 4 && wb.addr >= table_lo[t] && offset % 32 == 16 &&
                      offset / 32 < table_entries[t], $sformatf(
                  "write into search table at %h: length %0d, size %0d, entry %0d offset %0d",
                  wb.addr, wb.len + 1, wb.size, offset / 32, offset % 32));
      if (wb.strobe_seen)
        tally.check(wb.strobe == 16'h0FF0, $sformatf(
                    "sum write at %h with strobe %h", wb.addr, wb.strobe));
    endfunction

    function void expect_jobs(int first, int count);
      wme_job_result r;
      for (int k = 0; k < count; k++) begin
        r = model.results[model.ring(first+k)];
        expected.push_back(r);
        if (coverage != null) coverage.on_expect(r);
        if (r.table_read) expect_table(r);
        if (r.reason != 0) continue;
        for (int s = 0; s < Searches; s++) begin
          if (!r.present(s)) continue;
          // Area records count on from the last block of the field
          for (int b = 0; b < r.bw * r.bh + r.aw * r.ah; b++) begin
            rec_job[r.record_addr(s, b)] = r;
            rec_search[r.record_addr(s, b)] = s;
            rec_block[r.record_addr(s, b)] = b;
            rec_owners[r.record_addr(s, b)].push_back(r);
            owner_writes[r.record_addr(s, b)].push_back(0);
          end
        end
      end
    endfunction

    // Drop everything in flight, after an abort, fault or reset
    function void flush();
      expected.delete();
      rec_writes.delete();
      rec_owners.delete();
      owner_writes.delete();
      sum_job.delete();
      sum_writes.delete();
    endfunction

    function bit in_cmpl_ring(maddr_t addr);
      return addr >= cmpl_base && addr < cmpl_base + maddr_t'(cmpl_size) * 32;
    endfunction

    function void on_write(wme_write_burst wb);
      int t;
      t = table_lo.size() == 0 ? -1 : table_of(wb.addr, 16 * (wb.len + 1));
      if (t < 0 && wb.len == 0) begin
        tally.check(0, $sformatf("single-beat write at %h outside every search table", wb.addr));
      end else if (t >= 0) begin
        check_table_write(wb, t);
        if (!wb.strobe_seen) return;
        sum_writes_seen++;
        if (sum_job.exists(wb.addr)) sum_writes[wb.addr].push_back(wb);
        else if (!ignore_unknown)
          tally.check(0, $sformatf("sum write at %h for no valid job", wb.addr));
        return;
      end
      if (in_cmpl_ring(wb.addr)) begin
        tally.check(wb.len == 1, $sformatf("completion burst length %0d", wb.len + 1));
        // An abort can leave a completion burst whose address was already presented;
        // it completes with no strobe and is not an entry
        if (!wb.strobe_seen) return;
        completions++;
        seen_entries.push_back(wb.data[255:0]);
        last_cmpl_cycle = wb.b_cycle;
        if (wb.resp == RespOkay) begin
          completions_ok++;
          check_completion(wb);
        end
      end else if (rec_job.exists(wb.addr)) begin
        tally.check(wb.len == 3, $sformatf("record burst length %0d", wb.len + 1));
        if (wb.strobe_seen && first_write(wb)) rec_writes[wb.addr].push_back(wb);
      end else if (wb.strobe_seen && !ignore_unknown) begin
        tally.check(0, $sformatf("write to unexpected address %h", wb.addr));
      end
    endfunction

    // Each job writes each of its records once. A write is given to the first owner of
    // its address that has none yet. Owners are counted rather than ordered, because a
    // later job can write a shared field before the earlier one completes, so a
    // duplicate can be reported against the job whose own write arrives after it.
    function bit first_write(wme_write_burst wb);
      wme_job_result r;
      int last;
      int block;
      if (!rec_owners.exists(wb.addr)) return 1;
      for (int i = 0; i < owner_writes[wb.addr].size(); i++) begin
        if (owner_writes[wb.addr][i] == 0) begin
          owner_writes[wb.addr][i] = 1;
          return 1;
        end
      end
      last  = rec_owners[wb.addr].size() - 1;
      r     = rec_owners[wb.addr][last];
      block = rec_block[wb.addr];
      owner_writes[wb.addr][last]++;
      if (block < r.bw * r.bh)
        tally.check(0, $sformatf(
                    "job %0d block (%0d,%0d) search %0d: record written more than once",
                    r.index,
                    block % r.bw,
                    block / r.bw,
                    rec_search[wb.addr]
                    ));
      else
        tally.check(0, $sformatf(
                    "job %0d area (%0d,%0d) search %0d: area record written more than once",
                    r.index,
                    (block - r.bw * r.bh) % r.aw,
                    (block - r.bw * r.bh) / r.aw,
                    rec_search[wb.addr]
                    ));
      return 0;
    endfunction

    function void check_completion(wme_write_burst wb);
      wme_job_result r;
      bit [255:0] exp;
      bit [255:0] seen;
      maddr_t slot;
      if (expected.size() == 0) begin
        tally.check(0, $sformatf("completion entry at %h not expected", wb.addr));
        return;
      end
      r = expected.pop_front();
      exp = r.completion();
      seen = wb.data[255:0];
      slot = cmpl_base + maddr_t'(seen[15:0] % cmpl_size) * 32;
      tally.check(seen[15:0] == r.index[15:0], $sformatf(
                  "completion order: expected index %0d, seen %0d", r.index, seen[15:0]));
      tally.check(seen[23:16] == exp[23:16], $sformatf(
                  "job %0d status: expected %02x, seen %02x", r.index, exp[23:16], seen[23:16]));
      tally.check(seen[31:24] == exp[31:24], $sformatf(
                  "job %0d reason: expected %0d, seen %0d", r.index, exp[31:24], seen[31:24]));
      tally.check(seen[63:32] == exp[63:32], $sformatf(
                  "job %0d cookie: expected %h, seen %h", r.index, exp[63:32], seen[63:32]));
      if (r.reason != 0 || r.records_defined) begin
        for (int i = 2; i < 8; i++)
        tally.check(seen[32*i+:32] == exp[32*i+:32], $sformatf(
                    "job %0d completion word %0d: expected %0d, seen %0d",
                    r.index,
                    i,
                    exp[32*i+:32],
                    seen[32*i+:32]
                    ));
      end
      if (r.reason == 0 && r.records_defined) check_records(r, wb.aw_cycle);
      else if (r.reason == 0) drop_records(r);
      if (r.reason == 0 && r.table_read) check_sums(r, wb.aw_cycle);
      if (coverage != null) coverage.on_completion(r, seen[23:16]);
    endfunction

    // Records of a job with an error are undefined, only their writes are consumed
    function void drop_records(wme_job_result r);
      maddr_t addr;
      for (int s = 0; s < Searches; s++) begin
        if (!r.present(s)) continue;
        for (int b = 0; b < r.bw * r.bh + r.aw * r.ah; b++) begin
          addr = r.record_addr(s, b);
          if (rec_writes.exists(addr) && rec_writes[addr].size() > 0)
            void'(rec_writes[addr].pop_front());
        end
      end
    endfunction

    function void check_records(wme_job_result r, longint unsigned cmpl_aw_cycle);
      wme_write_burst wb;
      maddr_t addr;
      string where;
      string first_missing;
      int bad;
      int missing;
      bad = 0;
      foreach (last_record_aw[p]) last_record_aw[p] = 0;
      for (int s = 0; s < Searches; s++) begin
        if (!r.present(s)) continue;
        missing = 0;
        for (int b = 0; b < r.bw * r.bh; b++) begin
          addr  = r.record_addr(s, b);
          where = $sformatf("job %0d block (%0d,%0d) search %s", r.index, b % r.bw, b / r.bw,
                            search_name(s));
          // One report for the missing records of a search
          if (!rec_writes.exists(addr) || rec_writes[addr].size() == 0) begin
            if (missing == 0) first_missing = where;
            missing++;
            bad++;
            continue;
          end
          wb = rec_writes[addr].pop_front();
          if (r.search[s].pass >= 0 && r.search[s].pass < 8 &&
              wb.aw_cycle > last_record_aw[r.search[s].pass])
            last_record_aw[r.search[s].pass] = wb.aw_cycle;
          if (wb.b_cycle >= cmpl_aw_cycle)
            tally.check(0, {where, ": completion address issued before the record response"});
          if (bad < 4 && !compare_record(where, r.search[s].rec[b], wb.data)) bad++;
        end
        if (missing > 0)
          tally.check(0, $sformatf("%s: record not written, nor %0d more of the search",
                                   first_missing, missing - 1));

        // Area records of an aggregating job
        for (int a = 0; a < r.aw * r.ah; a++) begin
          addr  = r.area_addr(s, a);
          where = $sformatf("job %0d area (%0d,%0d) search %s", r.index, a % r.aw, a / r.aw,
                            search_name(s));
          if (!rec_writes.exists(addr) || rec_writes[addr].size() == 0) begin
            tally.check(0, {where, ": area record not written"});
            bad++;
            continue;
          end
          wb = rec_writes[addr].pop_front();
          if (wb.b_cycle >= cmpl_aw_cycle)
            tally.check(0, {where, ": completion address issued before the area record response"});
          if (bad < 4 && !compare_area(where, r.search[s].area[a], wb.data)) bad++;
        end
      end
    endfunction

    // Sum writes of a completed job: one per table search, in pass order, each after
    // the block records of its pass and answered before the completion address
    function void check_sums(wme_job_result r, longint unsigned cmpl_aw_cycle);
      wme_write_burst wb;
      maddr_t addr;
      maddr_t entry;
      bit [255:0] seen;
      longint unsigned records_before;
      longint unsigned sums_before;
      longint unsigned sums_max;
      int pass;
      string where;
      tally.check(r.sum_writes.size() == r.desc.table_entries(), $sformatf(
                  "job %0d: model plans %0d sum writes for %0d table entries", r.index,
                  r.sum_writes.size(), r.desc.table_entries()));
      records_before = 0;
      sums_before = 0;
      sums_max = 0;
      pass = -1;
      foreach (r.sum_writes[i]) begin
        addr  = r.sum_writes[i].addr;
        entry = addr - 16;
        where = $sformatf("job %0d table entry %0d, search %s, pass %0d", r.index,
                          r.sum_writes[i].entry, search_name(r.sum_writes[i].search),
                          r.sum_writes[i].pass);
        if (r.sum_writes[i].pass != pass) begin
          pass = r.sum_writes[i].pass;
          sums_before = sums_max;
          for (int p = 0; p <= pass && p < 8; p++)
          if (last_record_aw[p] > records_before) records_before = last_record_aw[p];
        end

        // Words 0 to 4 and 7 as software left them
        seen = read_entry(entry);
        if (entry_image.exists(entry))
          tally.check(seen[159:0] == entry_image[entry][159:0] &&
                      seen[255:224] == entry_image[entry][255:224], $sformatf(
                      "%s: words 0 to 4 or 7 changed, %h", where, seen));
        if (!sum_writes.exists(addr) || sum_writes[addr].size() == 0) begin
          tally.check(0, {where, ": sum write missing"});
          continue;
        end
        wb = sum_writes[addr].pop_front();
        if (sum_writes[addr].size() > 0)
          tally.check(0, $sformatf("%s: %0d sum writes", where, sum_writes[addr].size() + 1));
        tally.check(wb.b_cycle < cmpl_aw_cycle, {
                    where, ": completion address issued before the sum write response"});
        tally.check(wb.aw_cycle > sums_before, {
                    where, ": sum write issued ahead of a sum write of an earlier pass"});
        if (r.records_defined)
          tally.check(wb.aw_cycle > records_before, {
                      where, ": sum write issued ahead of a block record of its pass or before"});
        if (wb.aw_cycle > sums_max) sums_max = wb.aw_cycle;

        // Sums of a job with a read or write error are as computed, so only their form counts
        if (!r.records_defined || wb.resp != RespOkay) continue;
        tally.check(wb.data[32+:32] == r.sum_writes[i].data[32+:32], $sformatf(
                    "%s: cost sum expected %0d, seen %0d", where, r.sum_writes[i].data[32+:32],
                    wb.data[32+:32]));
        tally.check(wb.data[64+:32] == r.sum_writes[i].data[64+:32], $sformatf(
                    "%s: bi sum expected %0d, seen %0d", where, r.sum_writes[i].data[64+:32],
                    wb.data[64+:32]));
        tally.check(seen[191:160] == r.sum_writes[i].data[32+:32] &&
                    seen[223:192] == r.sum_writes[i].data[64+:32], $sformatf(
                    "%s: words 5 and 6 in memory %h %h", where, seen[191:160], seen[223:192]));
      end
    endfunction

    // Reports the first field that differs
    function bit compare_record(string where, bit [511:0] exp, bit [511:0] seen);
      for (int p = 0; p < 9; p++) begin
        if (exp[32*p+:16] != seen[32*p+:16])
          return field_error(where, p, "x", sext16(exp[32*p+:16]), sext16(seen[32*p+:16]));
        if (exp[32*p+16+:16] != seen[32*p+16+:16])
          return field_error(where, p, "y", sext16(exp[32*p+16+:16]), sext16(seen[32*p+16+:16]));
        if (exp[288+20*p+:20] != seen[288+20*p+:20])
          return field_error(where, p, "cost", exp[288+20*p+:20], seen[288+20*p+:20]);
      end
      if (exp[468+:20] != seen[468+:20])
        return field_error(where, -1, "bi cost", exp[468+:20], seen[468+:20]);
      if (exp[488] != seen[488]) return field_error(where, -1, "bi valid", exp[488], seen[488]);
      if (exp[489] != seen[489]) return field_error(where, -1, "fractional", exp[489], seen[489]);
      if (exp[490] != seen[490]) return field_error(where, -1, "chroma", exp[490], seen[490]);
      if (exp[511:491] != seen[511:491])
        return field_error(where, -1, "zero bits", 0, seen[511:491]);
      tally.check(1, "");
      return 1;
    endfunction

    function bit compare_area(string where, bit [511:0] exp, bit [511:0] seen);
      for (int p = 0; p < 9; p++) begin
        if (exp[477+p] != seen[477+p])
          return field_error(where, p, "valid", exp[477+p], seen[477+p]);
        if (exp[32*p+:16] != seen[32*p+:16])
          return field_error(where, p, "x", sext16(exp[32*p+:16]), sext16(seen[32*p+:16]));
        if (exp[32*p+16+:16] != seen[32*p+16+:16])
          return field_error(where, p, "y", sext16(exp[32*p+16+:16]), sext16(seen[32*p+16+:16]));
        if ({exp[486+2*p+:2], exp[288+21*p+:21]} != {seen[486+2*p+:2], seen[288+21*p+:21]})
          return field_error(
              where,
              p,
              "cost",
              {
                exp[486+2*p+:2], exp[288+21*p+:21]
              },
              {
                seen[486+2*p+:2], seen[288+21*p+:21]
              }
          );
      end
      if (exp[511:504] != seen[511:504])
        return field_error(where, -1, "zero bits", 0, seen[511:504]);
      tally.check(1, "");
      return 1;
    endfunction

    function bit field_error(string where, int p, string field, longint exp, longint seen);
      tally.check(0, $sformatf(
                  "%s partition %0d %s: expected %0d, seen %0d", where, p, field, exp, seen));
      return 0;
    endfunction

    // Records left over from jobs that never completed
    function int pending_records();
      int n;
      n = 0;
      foreach (rec_writes[a]) n += rec_writes[a].size();
      return n;
    endfunction
  endclass

  // Everything a test needs
  class wme_env;
    virtual wme_tb_if vif;
    wme_tally tally;
    wme_mem mem;
    wme_model model;
    wme_axi_slave slave;
    wme_lite_driver lite;
    wme_scoreboard sb;
    wme_cover coverage;
    maddr_t next_free;
    maddr_t desc_base;
    maddr_t cmpl_base;
    int desc_size;
    int cmpl_size;
    int desc_prod;
    int cmpl_cons;
    int submitted;
    bit auto_consume;
    longint unsigned max_cycles;
    longint unsigned expect_bytes[6];

    function new(virtual wme_tb_if vif);
      this.vif = vif;
      tally = new();
      mem = new();
      model = new();
      slave = new(vif, mem, tally);
      lite = new(vif);
      sb = new(model, tally);
      sb.mem = mem;
      slave.sb = sb;
      coverage = new(vif, model, tally);
      sb.coverage = coverage;
      next_free = 64'h12_3400_0000;
      auto_consume = 1;
      max_cycles = 2_000_000;
    endfunction

    function void check(bit ok, string what);
      tally.check(ok, what);
    endfunction

    // Memory written by software goes to the block's memory and the model's
    function void sw_write8(maddr_t addr, byte unsigned value);
      mem.write8(addr, value);
      model.mem.write8(addr, value);
    endfunction

    function void sw_write32(maddr_t addr, bit [31:0] value);
      for (int i = 0; i < 4; i++) sw_write8(addr + maddr_t'(i), value[8*i+:8]);
    endfunction

    function bit [31:0] alloc(int bytes);
      bit [31:0] unit;
      unit = 32'(next_free >> 6);
      next_free += maddr_t'((bytes + 4095) / 4096 * 4096);
      return unit;
    endfunction

    function wme_picture new_picture(int w, int h, int stride = 0);
      wme_picture p;
      p = new(w, h, stride == 0 ? (w + 15) / 16 : stride);
      p.base = alloc(p.bytes());
      return p;
    endfunction

    function wme_picture new_picture10(int w, int h, int stride = 0);
      wme_picture p;
      p = new(w, h, stride == 0 ? (w + 15) / 16 : stride, 1);
      p.base = alloc(p.bytes());
      return p;
    endfunction

    // Both planes of a 10-bit picture. Bits of tile samples past the edge are zero.
    function void put_picture(wme_picture p);
      byte unsigned low;
      if (!p.depth10) begin
        for (int y = 0; y < p.height; y++)
        for (int x = 0; x < p.width; x++) sw_write8(p.addr(x, y), p.pix[y*p.width+x]);
        return;
      end
      for (int y = 0; y < p.height; y++)
      for (int x = 0; x < p.width; x++) sw_write8(p.addr(x, y), byte'(p.get(x, y) >> 2));
      for (int y = 0; y < p.height; y++)
      for (int x = 0; x < p.width; x += 4) begin
        low = 0;
        for (int k = 0; k < 4 && x + k < p.width; k++)
        low |= byte'((p.get(x + k, y) & 3) << (2 * k));
        sw_write8(p.lsb_addr(x, y), low);
      end
    endfunction

    function void fill_scene(wme_picture p, wme_scene scene, int dx, int dy);
      for (int y = 0; y < p.height; y++)
      for (int x = 0; x < p.width; x++)
      p.set(x, y, p.depth10 ? scene.value10(x + dx, y + dy) : scene.value(x + dx, y + dy));
      put_picture(p);
    endfunction

    function void fill_flat(wme_picture p, int value);
      for (int y = 0; y < p.height; y++) for (int x = 0; x < p.width; x++) p.set(x, y, value);
      put_picture(p);
    endfunction

    // Picture with chroma planes behind its luma planes
    function wme_picture new_chroma_picture(int w, int h, int stride = 0, bit depth10 = 0);
      wme_picture p;
      p = new(w, h, stride == 0 ? (w + 15) / 16 : stride, depth10);
      p.add_chroma();
      p.base = alloc(p.bytes());
      return p;
    endfunction

    // Black and white by turns, so that a used byte shows in any cost
    function byte unsigned chroma_poison(maddr_t addr);
      return (addr[0] ^ addr[4] ^ addr[6]) ? 8'hFF : 8'h00;
    endfunction

    // Poison over the whole chroma planes first, so that tile bytes and low bits past
    // the chroma edges keep it, then the samples unless only poison is wanted
    function void put_chroma(wme_picture p, bit samples = 1);
      maddr_t lo;
      maddr_t hi;
      maddr_t addr;
      int value;
      int low;
      byte unsigned bits;
      lo = maddr_t'(p.chroma_base()) << 6;
      hi = (maddr_t'(p.base) << 6) + maddr_t'(p.bytes());
      for (addr = lo; addr < hi; addr++) sw_write8(addr, chroma_poison(addr));
      if (!samples) return;
      for (int c = 0; c < 2; c++)
      for (int w = 0; w < p.chroma_height(); w++)
      for (int u = 0; u < p.chroma_width(); u++) begin
        value = p.get_chroma(c, u, w);
        sw_write8(p.chroma_addr(c, u, w), byte'(p.depth10 ? value >> 2 : value));
        if (!p.depth10) continue;
        addr = p.chroma_lsb_addr(c, u, w);
        low = 2 * ((2 * u + c) % 4);
        bits = mem.read8(addr);
        bits = (bits & ~byte'(3 << low)) | byte'((value & 3) << low);
        sw_write8(addr, bits);
      end
    endfunction

    // Chroma of the scene at the picture's own pan. Sample (u, w) sits under luma
    // (2 u, 2 w), and Cb and Cr take parts of the scene far from the luma.
    function void fill_chroma_scene(wme_picture p, wme_scene scene, int dx, int dy);
      int x;
      int y;
      for (int c = 0; c < 2; c++)
      for (int w = 0; w < p.chroma_height(); w++)
      for (int u = 0; u < p.chroma_width(); u++) begin
        x = 2 * u + dx + (c == 0 ? 1000 : -700);
        y = 2 * w + dy + (c == 0 ? 500 : 1300);
        p.set_chroma(c, u, w, p.depth10 ? scene.value10(x, y) : scene.value(x, y));
      end
      put_chroma(p);
    endfunction

    function void fill_chroma_flat(wme_picture p, int cb, int cr);
      for (int w = 0; w < p.chroma_height(); w++)
      for (int u = 0; u < p.chroma_width(); u++) begin
        p.set_chroma(0, u, w, cb);
        p.set_chroma(1, u, w, cr);
      end
      put_chroma(p);
    endfunction

    function bit [31:0] new_field(int bw, int bh);
      return alloc(bw * bh * 64);
    endfunction

    // Source field with one vector for every block
    function bit [31:0] vector_field(int blocks, int vx, int vy);
      bit [31:0] field;
      field = alloc(blocks * 64);
      for (int b = 0; b < blocks; b++)
      sw_write32((maddr_t'(field) << 6) + maddr_t'(b) * 64, {vy[15:0], vx[15:0]});
      return field;
    endfunction

    // Clocking, reset and the memory
    task start();
      int latency;
      if ($value$plusargs("read_latency=%d", latency)) slave.read_latency = latency;
      lite.idle();
      vif.rst_n <= 1'b0;
      fork
        slave.run();
        coverage.run();
        watchdog();
      join_none
    endtask

    task watchdog();
      longint unsigned limit;
      if ($value$plusargs("max_cycles=%d", limit)) max_cycles = limit;
      wait (vif.cycle > max_cycles);
      $display("watchdog: %0d reads and %0d writes accepted, %0d of %0d jobs completed",
               slave.ar_count, slave.aw_count, sb.completions_ok, submitted);
      $fatal(1, "watchdog: %0d cycles", vif.cycle);
    endtask

    task reset(int cycles = 8);
      vif.rst_n <= 1'b0;
      repeat (cycles) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      @(posedge vif.clk);
      model.results.delete();
      model.injected.delete();
      model.reset_chroma_filter();
      sb.flush();
      foreach (expect_bytes[i]) expect_bytes[i] = 0;
      desc_prod = 0;
      cmpl_cons = 0;
    endtask

    task wait_cycles(int n);
      repeat (n) @(posedge vif.clk);
    endtask

    // Registers
    task write_reg(bit [11:0] addr, bit [31:0] data);
      lite.write(addr, data);
      // INIT forgets the group and layer of earlier descriptors
      if (addr == RegCtrl && (data & CtrlInit) != 0) model.init();
    endtask

    task read_reg(bit [11:0] addr, output bit [31:0] data);
      lite.read(addr, data);
    endtask

    task read_counter(bit [11:0] addr, output longint unsigned value);
      bit [31:0] lo;
      bit [31:0] hi;
      lite.read(addr, lo);
      lite.read(addr + 4, hi);
      value = {hi, lo};
    endtask

    task set_cost_table(bit [7:0] table_values[64]);
      for (int i = 0; i < 64; i++) begin
        model.cost_table[i] = table_values[i];
        lite.write(RegCostTable + 12'(4 * i), {24'd0, table_values[i]});
      end
    endtask

    task set_filter(int taps[8], int shift, int length);
      model.set_filter(taps, shift, length);
      lite.write(RegFilterTaps0, model.taps_word(0));
      lite.write(RegFilterTaps1, model.taps_word(1));
      lite.write(RegFilterCtrl, model.filter_ctrl_word());
    endtask

    // Chroma filter, CHROMA_TAPS[p] and CHROMA_CTRL, with the model's image
    task set_chroma_filter(int taps[ChromaPhases][ChromaTaps], int shift);
      model.set_chroma_filter(taps, shift);
      for (int p = 0; p < ChromaPhases; p++)
        lite.write(RegChromaTaps + 12'(4 * p), model.chroma_taps_word(p));
      lite.write(RegChromaCtrl, model.chroma_ctrl_word());
    endtask

    task setup_rings(int dsize = 16, int csize = 64);
      desc_size = dsize;
      cmpl_size = csize;
      desc_base = maddr_t'(alloc(128 * dsize)) << 6;
      cmpl_base = maddr_t'(alloc(32 * csize)) << 6;
      model.desc_base = desc_base;
      model.desc_size = dsize;
      sb.cmpl_base = cmpl_base;
      sb.cmpl_size = csize;
      lite.write(RegDescBaseLo, desc_base[31:0]);
      lite.write(RegDescBaseHi, {24'd0, desc_base[39:32]});
      lite.write(RegDescSize, dsize);
      lite.write(RegCmplBaseLo, cmpl_base[31:0]);
      lite.write(RegCmplBaseHi, {24'd0, cmpl_base[39:32]});
      lite.write(RegCmplSize, csize);
      desc_prod = 0;
      cmpl_cons = 0;
      submitted = 0;
    endtask

    task enable();
      lite.write(RegCtrl, CtrlEnable);
    endtask

    // Standard start: reset, default cost table, rings, enable
    task bring_up(int dsize = 16, int csize = 64);
      bit [7:0] table_values[64];
      reset();
      for (int i = 0; i < 64; i++) table_values[i] = 8'(i < 32 ? 2 * i : 64 + i);
      set_cost_table(table_values);
      setup_rings(dsize, csize);
      enable();
    endtask

    // Descriptors into the ring, the model and the scoreboard, then the doorbell
    function void put_descriptors(wme_desc jobs[$], int first);
      bit [31:0] w[32];
      foreach (jobs[k]) begin
        jobs[k].pack(w);
        for (int i = 0; i < 32; i++)
        sw_write32(desc_base + maddr_t'(model.ring(first + k)) * 128 + maddr_t'(4 * i), w[i]);
      end
    endfunction

    task submit(wme_desc jobs[$], bit ring_doorbell = 1);
      wme_job_result r;
      put_descriptors(jobs, desc_prod);
      model.run(desc_prod, jobs.size());
      sb.expect_jobs(desc_prod, jobs.size());
      for (int k = 0; k < jobs.size(); k++) begin
        r = model.results[model.ring(desc_prod+k)];
        expect_bytes[0] += r.ref_bytes;
        expect_bytes[1] += r.cur_bytes;
        expect_bytes[2] += r.pred_bytes_min;
        expect_bytes[3] += r.pred_bytes;
        expect_bytes[4] += 128 + r.table_bytes;
        expect_bytes[5] += r.write_bytes;
      end
      desc_prod = model.ring(desc_prod + jobs.size());
      submitted += jobs.size();
      if (ring_doorbell) lite.write(RegDescProd, desc_prod);
    endtask

    task submit_one(wme_desc job);
      wme_desc jobs[$];
      jobs.push_back(job);
      submit(jobs);
    endtask

    // Completions, with software reading the ring as they arrive
    task wait_completions(int count, longint unsigned limit = 0);
      longint unsigned start;
      bit [31:0] prod;
      start = vif.cycle;
      while (sb.completions_ok < count) begin
        @(posedge vif.clk);
        if (limit != 0 && vif.cycle - start > limit) begin
          check(0, $sformatf(
                "%0d of %0d completions after %0d cycles", sb.completions_ok, count, limit));
          return;
        end
        if (auto_consume && (vif.cycle % 256) == 0) consume();
      end
      if (auto_consume) consume();
    endtask

    task consume();
      bit [31:0] prod;
      lite.read(RegCmplProd, prod);
      if (prod != cmpl_cons) begin
        cmpl_cons = int'(prod);
        lite.write(RegCmplCons, prod);
      end
    endtask

    task wait_status_clear(bit [31:0] mask, longint unsigned limit = 200000);
      bit [31:0] status;
      longint unsigned start;
      start = vif.cycle;
      do begin
        lite.read(RegStatus, status);
        if (vif.cycle - start > limit) begin
          check(0, $sformatf("STATUS %h still has %h", status, mask));
          return;
        end
      end while ((status & mask) != 0);
    endtask

    task wait_status_set(bit [31:0] mask, longint unsigned limit = 200000);
      bit [31:0] status;
      longint unsigned start;
      start = vif.cycle;
      do begin
        lite.read(RegStatus, status);
        if (vif.cycle - start > limit) begin
          check(0, $sformatf("STATUS %h never got %h", status, mask));
          return;
        end
      end while ((status & mask) != mask);
    endtask

    // Byte counters against the model's traffic of every job since the last clear
    task clear_counters();
      bit [31:0] ctrl;
      lite.read(RegCtrl, ctrl);
      lite.write(RegCtrl, (ctrl & CtrlEnable) | CtrlClearCounters);
      foreach (expect_bytes[i]) expect_bytes[i] = 0;
    endtask

    task check_counters();
      longint unsigned value;
      read_counter(RegRdRef, value);
      check(value == expect_bytes[0], $sformatf(
            "RD_REF: expected %0d, seen %0d", expect_bytes[0], value));
      read_counter(RegRdCur, value);
      check(value == expect_bytes[1], $sformatf(
            "RD_CUR: expected %0d, seen %0d", expect_bytes[1], value));
      // Each needed record at least once per job, at most once per stripe
      read_counter(RegRdPred, value);
      check(value >= expect_bytes[2] && value <= expect_bytes[3], $sformatf(
            "RD_PRED: expected %0d to %0d, seen %0d", expect_bytes[2], expect_bytes[3], value));
      read_counter(RegRdDesc, value);
      check(value == expect_bytes[4], $sformatf(
            "RD_DESC: expected %0d, seen %0d", expect_bytes[4], value));
      read_counter(RegWr, value);
      check(value == expect_bytes[5], $sformatf("WR: expected %0d, seen %0d", expect_bytes[5], value
            ));
    endtask

    // Read bursts of the log whose address lies in [lo, hi]
    function int reads_in(maddr_t lo, maddr_t hi, longint unsigned after = 0);
      int n;
      n = 0;
      foreach (slave.read_log[i])
      if (slave.read_log[i].addr >= lo && slave.read_log[i].addr <= hi &&
          slave.read_log[i].ar_cycle >= after)
        n++;
      return n;
    endfunction

    // Table reads of the job at a ring index: ceil(E / 2) bursts at the table address,
    // each once, after both descriptor bursts of the job returned and before the next
    // descriptor's first burst; none when the job reads no table
    function void check_table_reads(int index, bit [31:0] table_unit, int entries, bit expected);
      maddr_t desc;
      maddr_t next_desc;
      maddr_t table_addr;
      longint unsigned desc_ar;
      longint unsigned desc_done;
      longint unsigned next_ar;
      int bursts;
      int seen[int];
      int found;
      string where;
      where = $sformatf("job %0d table", index);
      desc = desc_base + maddr_t'(index) * 128;
      next_desc = desc_base + maddr_t'(model.ring(index + 1)) * 128;
      table_addr = maddr_t'(table_unit) << 6;
      bursts = expected ? (entries + 1) / 2 : 0;
      desc_ar = 0;
      desc_done = 0;
      found = 0;
      foreach (slave.read_log[i]) begin
        if (slave.read_log[i].addr != desc && slave.read_log[i].addr != desc + 64) continue;
        if (found == 2) break;
        if (found == 0) desc_ar = slave.read_log[i].ar_cycle;
        if (slave.read_log[i].done_cycle > desc_done) desc_done = slave.read_log[i].done_cycle;
        found++;
      end
      check(found == 2, $sformatf("%s: %0d descriptor bursts in the read log", where, found));
      next_ar = 0;
      foreach (slave.read_log[i])
      if (slave.read_log[i].addr == next_desc && slave.read_log[i].ar_cycle > desc_ar) begin
        next_ar = slave.read_log[i].ar_cycle;
        break;
      end
      foreach (slave.read_log[i]) begin
        maddr_t addr;
        addr = slave.read_log[i].addr;
        // Twelve entries at most, six bursts
        if (addr < table_addr || addr >= table_addr + 64 * 6) continue;
        seen[int'((addr - table_addr) / 64)]++;
        check(slave.read_log[i].ar_cycle > desc_done, $sformatf(
              "%s burst at %h issued at cycle %0d, before the descriptor returned at %0d", where,
              addr, slave.read_log[i].ar_cycle, desc_done));
        if (next_ar != 0)
          check(slave.read_log[i].ar_cycle < next_ar, $sformatf(
                "%s burst at %h issued after the next descriptor's read", where, addr));
      end
      check(seen.num() == bursts, $sformatf(
            "%s: %0d bursts read, expected %0d for %0d entries", where, seen.num(), bursts,
            expected ? entries : 0));
      foreach (seen[k]) begin
        check(k < bursts, $sformatf("%s: burst %0d read, past the %0d the table needs", where, k,
                                    bursts));
        check(seen[k] == 1, $sformatf("%s: burst %0d read %0d times", where, k, seen[k]));
      end
    endfunction

    function void report();
      coverage.report();
      $display("%0d passed, %0d failed", tally.passed, tally.failed);
    endfunction
  endclass

  // Constrained-random job shape
  class wme_job_shape;
    rand int width;
    rand int height;
    rand int range_x;
    rand int range_y;
    rand int refine_x;
    rand int refine_y;
    rand int lambda;
    rand int pan_x;
    rand int pan_y;
    rand bit frac;
    rand bit cplus;
    rand bit two_refs;
    rand bit pair;
    rand int taps_kind;
    rand int pred_bits;
    rand int vec_x;
    rand int vec_y;
    int ref_step_x;

    constraint c_size {
      width inside {[16 : 72]};
      height inside {[16 : 56]};
    }
    constraint c_range {
      range_x inside {[0 : 48]};
      range_y inside {[0 : 24]};
      refine_x inside {[0 : 4]};
      refine_y inside {[0 : 4]};
      refine_x <= range_x;
      refine_y <= range_y;
    }
    constraint c_misc {
      lambda inside {[0 : 4095]};
      pan_x inside {[-24 : 24]};
      pan_y inside {[-12 : 12]};
      taps_kind inside {[0 : 2]};
      pred_bits inside {[0 : 255]};
      vec_x inside {[-200 : 200]};
      vec_y inside {[-100 : 100]};
    }
  endclass

endpackage
