// HARQ unit testbench

module ym_harq_tb;
  import ym_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned HDR_BEATS = HARQ_HDR_BYTES / AXI_STRB_W;

  typedef logic [AXI_DATA_W-1:0] beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst_quiesce = 1'b0;
  logic srst_clear = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // DUT ports
  logic axi_idle;
  logic tb_valid;
  logic tb_ready;
  ym_tb_ctx_t tb_ctx;
  logic drain_blk_valid;
  logic drain_blk_ready;
  ym_blk_t drain_blk;
  logic drain_word_valid;
  logic drain_word_ready;
  ym_word_t drain_word;
  logic ch_blk_valid;
  logic ch_blk_ready;
  ym_blk_t ch_blk;
  logic ch_word_valid;
  logic ch_word_ready;
  ym_word_t ch_word;
  logic done_valid;
  logic done_ready;
  ym_tb_done_t done;
  logic part_release;
  logic [HARQ_CELL_W-1:0] part_release_cell;

  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  ym_harq #(
    .Z_MAX(Z_MAX),
    .HARQ_COMPAND(1'b1)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .o_axi_idle(axi_idle),
    .i_tb_harq_valid(tb_valid),
    .o_tb_harq_ready(tb_ready),
    .i_tb_harq(tb_ctx),
    .i_drain_blk_valid(drain_blk_valid),
    .o_drain_blk_ready(drain_blk_ready),
    .i_drain_blk(drain_blk),
    .i_drain_word_valid(drain_word_valid),
    .o_drain_word_ready(drain_word_ready),
    .i_drain_word(drain_word),
    .o_ch_blk_valid(ch_blk_valid),
    .i_ch_blk_ready(ch_blk_ready),
    .o_ch_blk(ch_blk),
    .o_ch_word_valid(ch_word_valid),
    .i_ch_word_ready(ch_word_ready),
    .o_ch_word(ch_word),
    .o_harq_done_valid(done_valid),
    .i_harq_done_ready(done_ready),
    .o_harq_done(done),
    .o_part_release(part_release),
    .o_part_release_cell(part_release_cell),
    .o_m_axi_harq_awvalid(awvalid),
    .i_m_axi_harq_awready(awready),
    .o_m_axi_harq_awid(awid),
    .o_m_axi_harq_awaddr(awaddr),
    .o_m_axi_harq_awlen(awlen),
    .o_m_axi_harq_awsize(awsize),
    .o_m_axi_harq_awburst(awburst),
    .o_m_axi_harq_awcache(awcache),
    .o_m_axi_harq_awprot(awprot),
    .o_m_axi_harq_wvalid(wvalid),
    .i_m_axi_harq_wready(wready),
    .o_m_axi_harq_wdata(wdata),
    .o_m_axi_harq_wstrb(wstrb),
    .o_m_axi_harq_wlast(wlast),
    .i_m_axi_harq_bvalid(bvalid),
    .o_m_axi_harq_bready(bready),
    .i_m_axi_harq_bid(bid),
    .i_m_axi_harq_bresp(bresp),
    .o_m_axi_harq_arvalid(arvalid),
    .i_m_axi_harq_arready(arready),
    .o_m_axi_harq_arid(arid),
    .o_m_axi_harq_araddr(araddr),
    .o_m_axi_harq_arlen(arlen),
    .o_m_axi_harq_arsize(arsize),
    .o_m_axi_harq_arburst(arburst),
    .o_m_axi_harq_arcache(arcache),
    .o_m_axi_harq_arprot(arprot),
    .i_m_axi_harq_rvalid(rvalid),
    .o_m_axi_harq_rready(rready),
    .i_m_axi_harq_rid(rid),
    .i_m_axi_harq_rdata(rdata),
    .i_m_axi_harq_rresp(rresp),
    .i_m_axi_harq_rlast(rlast)
  );

  ym_unit_axi_mem u_mem (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_awvalid(awvalid),
    .o_awready(awready),
    .i_awid(awid),
    .i_awaddr(awaddr),
    .i_awlen(awlen),
    .i_awsize(awsize),
    .i_awburst(awburst),
    .i_wvalid(wvalid),
    .o_wready(wready),
    .i_wdata(wdata),
    .i_wstrb(wstrb),
    .i_wlast(wlast),
    .o_bvalid(bvalid),
    .i_bready(bready),
    .o_bid(bid),
    .o_bresp(bresp),
    .i_arvalid(arvalid),
    .o_arready(arready),
    .i_arid(arid),
    .i_araddr(araddr),
    .i_arlen(arlen),
    .i_arsize(arsize),
    .i_arburst(arburst),
    .o_rvalid(rvalid),
    .i_rready(rready),
    .o_rid(rid),
    .o_rdata(rdata),
    .o_rresp(rresp),
    .o_rlast(rlast)
  );

  // ---------------------------------------------------------------- jobs

  typedef struct {
    int unsigned tag;
    longint hbase;
    bit harq_en;
    bit desc_err;
    bit compand;
    bit ndi;
    bit flush;
    bit bg2;
    int unsigned num_cb;
    int unsigned zc;
    int unsigned tbs;
    bit exp_err;
    bit hdr_err;
    bit rd_err;
    bit upd_err;
    bit wr_err;
    bit map_err;
    bit commit_err;
    bit resubmit;
    int rx_pct;
    int unsigned harq_cell;
    bit acc_err;
  } job_t;

  job_t tb_q [$];
  job_t drain_q [$];
  job_t check_q [$];
  job_t done_q [$];
  job_t release_q [$];
  logic [CB_COLS-1:0] rx_maps [int unsigned][int unsigned];
  int unsigned next_tag = 1;
  int unsigned seed = 1;
  int drain_gap_pct = 10;
  int ch_ready_pct = 85;
  int done_ready_pct = 70;
  bit done_ready_force = 1'b0;
  int tb_gap_pct = 0;
  bit ch_hold = 1'b0;
  bit stop_drivers = 1'b0;
  bit abort = 1'b0;

  // Reference image of the HARQ memory
  beat_t ref_mem [longint];

  function automatic beat_t ref_peek(longint a);
    return ref_mem.exists(a) ? ref_mem[a] : '0;
  endfunction

  function automatic int unsigned ncols(bit bg2);
    return bg2 ? BG2_COLS - 2 : BG1_COLS - 2;
  endfunction

  function automatic int unsigned words_of(int unsigned zc);
    return (zc + 63) / 64;
  endfunction

  function automatic int unsigned beats_of(job_t j);
    return j.compand ? (5 * j.zc + 511) / 512 : words_of(j.zc);
  endfunction

  function automatic bit is_kernel(bit bg2, int unsigned c);
    return bg2 ? (c < 12) : (c < 24);
  endfunction

  function automatic longint col_addr(job_t j, int unsigned r, int unsigned c);
    return j.hbase + HDR_BEATS + longint'(r) * ncols(j.bg2) * beats_of(j) + longint'(c) * beats_of(j);
  endfunction

  // Companding table of the specification
  function automatic int level(int unsigned i);
    int unsigned table_levels[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 15, 19, 24, 31, 40};
    return table_levels[i];
  endfunction

  function automatic logic [4:0] enc5(int v);
    int m;
    int unsigned idx;
    m = (v < 0) ? -v : v;
    idx = 0;
    for (int unsigned i = 0; i < 16; i++) if (m >= level(i)) idx = i;
    return {(v < 0) && (idx != 0), 4'(idx)};
  endfunction

  function automatic int dec5(logic [4:0] code);
    return code[4] ? -level(code[3:0]) : level(code[3:0]);
  endfunction

  function automatic int sat127(int v);
    return (v > 127) ? 127 : ((v < -127) ? -127 : v);
  endfunction

  // Soft values of the drain, a fixed function of the job and position
  function automatic int new_value(job_t j, int unsigned r, int unsigned c, int unsigned p);
    int unsigned h;
    if (p >= j.zc) return 0;
    if (!rx_maps[j.tag][r][c]) return 0;
    h = (j.tag * 32'd2654435761) ^ (r * 32'd40503) ^ (c * 32'd9973) ^ (p * 32'd69069) ^ seed;
    h = h ^ (h >> 13);
    h = h * 32'd1274126177;
    h = h ^ (h >> 16);
    if (h[3:0] == 4'd0) return h[4] ? 127 : -127;
    return int'(h % 255) - 127;
  endfunction

  // Stored value of position p in the reference image
  function automatic int stored_value(job_t j, int unsigned r, int unsigned c, int unsigned p);
    longint a;
    int unsigned bit_pos;
    logic [1023:0] pair;
    if (p >= j.zc) return 0;
    a = col_addr(j, r, c);
    if (!j.compand) return int'($signed(ref_peek(a + p / 64) [(p%64)*8+:8]));
    bit_pos = 5 * p;
    pair = {ref_peek(a + bit_pos / 512 + 1), ref_peek(a + bit_pos / 512)};
    if (bit_pos / 512 + 1 >= beats_of(j)) pair[1023:512] = '0;
    return dec5(pair[(bit_pos%512)+:5]);
  endfunction

  // Write one combined column into the reference image
  task automatic write_column(job_t j, int unsigned r, int unsigned c, int vals[]);
    longint a;
    beat_t b [];
    a = col_addr(j, r, c);
    b = new[beats_of(j)];
    foreach (b[i]) b[i] = '0;
    for (int unsigned p = 0; p < j.zc; p++) begin
      if (j.compand) begin
        logic [4:0] code;
        int unsigned bit_pos;
        code = enc5(vals[p]);
        bit_pos = 5 * p;
        for (int k = 0; k < 5; k++) b[(bit_pos+k)/512][(bit_pos+k)%512] = code[k];
      end else begin
        b[p/64][(p%64)*8+:8] = 8'(vals[p]);
      end
    end
    foreach (b[i]) ref_mem[a+i] = b[i];
  endtask

  function automatic beat_t header_beat(job_t j, logic [1:0] state);
    beat_t b;
    b = '0;
    b[1:0] = state;
    b[2] = j.ndi;
    b[3] = j.bg2;
    b[4] = j.compand;
    b[15:8] = 8'(j.num_cb);
    b[31:16] = 16'(j.zc);
    b[55:32] = 24'(j.tbs);
    return b;
  endfunction

  // Flush decision of the reference
  function automatic bit ref_flush(job_t j);
    beat_t h;
    h = ref_peek(j.hbase);
    if (j.hdr_err || j.flush) return 1'b1;
    if (h[1:0] != HARQ_VALID || h[7:5] != '0) return 1'b1;
    if (h[2] != j.ndi || h[3] != j.bg2 || h[4] != j.compand) return 1'b1;
    if (h[15:8] != 8'(j.num_cb) || h[31:16] != 16'(j.zc) || h[55:32] != 24'(j.tbs)) return 1'b1;
    return 1'b0;
  endfunction

  // Stored map as used: only the graph's columns count
  function automatic logic [CB_COLS-1:0] ref_map(job_t j, int unsigned r);
    beat_t b;
    logic [CB_COLS-1:0] m;
    b = ref_peek(j.hbase + 1 + r / 4);
    m = b[(r%4)*128+:CB_COLS];
    for (int unsigned c = ncols(j.bg2); c < CB_COLS; c++) m[c] = 1'b0;
    return m;
  endfunction

  // ---------------------------------------------------------------- job creation

  function automatic job_t make_job(longint hbase, int unsigned zc, int unsigned num_cb, bit bg2, bit ndi,
                                    bit compand, bit harq_en);
    job_t j;
    j = '{default: 0};
    j.tag = next_tag;
    next_tag++;
    j.hbase = hbase;
    j.zc = zc;
    j.num_cb = num_cb;
    j.bg2 = bg2;
    j.ndi = ndi;
    j.compand = compand;
    j.harq_en = harq_en;
    j.tbs = 1000 + zc;
    j.rx_pct = 40;
    j.harq_cell = j.tag % 16;
    return j;
  endfunction

  task automatic make_maps(job_t j, int first_cols);
    for (int unsigned r = 0; r < j.num_cb; r++) begin
      logic [CB_COLS-1:0] m;
      m = '0;
      for (int unsigned c = 0; c < ncols(j.bg2); c++) begin
        if (first_cols > 0) m[c] = (c < first_cols);
        else if (first_cols == -1) m[c] = 1'b0;
        else if (first_cols == -2) m[c] = (c % 2 == 0);
        else m[c] = ($urandom_range(0, 99) < j.rx_pct);
      end
      rx_maps[j.tag][r] = m;
    end
  endtask

  task automatic submit(job_t j, int first_cols = 0);
    if (!j.desc_err) make_maps(j, first_cols);
    tb_q.push_back(j);
    if (!j.desc_err) begin
      drain_q.push_back(j);
      check_q.push_back(j);
    end
    done_q.push_back(j);
    if (j.harq_en && !j.desc_err) release_q.push_back(j);
  endtask

  // ---------------------------------------------------------------- drivers

  // Transport-block records
  initial begin
    tb_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (tb_valid && tb_ready && tb_q.size() > 0) void'(tb_q.pop_front());
      if (stop_drivers || tb_q.size() == 0) begin
        tb_valid <= 1'b0;
      end else if (!(tb_valid && !tb_ready) && ($urandom_range(0, 99) < tb_gap_pct)) begin
        tb_valid <= 1'b0;
      end else begin
        job_t j;
        ym_tb_ctx_t c;
        j = tb_q[0];
        c = '0;
        c.job.tag = TAG_W'(j.tag);
        c.job.harq_addr = j.hbase << 6;
        c.job.harq_en = j.harq_en;
        c.job.compand = j.compand;
        c.job.ndi = j.ndi;
        c.job.harq_flush = j.flush;
        c.job.bg2 = j.bg2;
        c.job.tbs = TBS_W'(j.tbs);
        c.job.harq_cell = HARQ_CELL_W'(j.harq_cell);
        c.desc_err = j.desc_err;
        c.harq_acc_err = j.acc_err;
        c.num_cb = CB_IDX_W'(j.num_cb);
        c.zc = ZC_W'(j.zc);
        tb_ctx <= c;
        tb_valid <= 1'b1;
      end
    end
  end

  // Drain of each block: the header, then kernel and received columns in order
  task automatic drain_job(job_t j);
    for (int unsigned r = 0; r < j.num_cb; r++) begin
      ym_blk_t b;
      int unsigned last_col;
      b = '0;
      b.ctx.tag = TAG_W'(j.tag);
      b.ctx.cb_idx = CB_IDX_W'(r);
      b.ctx.num_cb = CB_IDX_W'(j.num_cb);
      b.ctx.cb_last = (r == j.num_cb - 1);
      b.ctx.bg2 = j.bg2;
      b.ctx.zc = ZC_W'(j.zc);
      b.ctx.harq_en = j.harq_en;
      b.ctx.compand = j.compand;
      b.rx_map = rx_maps[j.tag][r];
      b.kernel_final = 1'b0;
      drain_blk <= b;
      drain_blk_valid <= 1'b1;
      do begin
        @(posedge clk);
        if (abort) return;
      end while (!drain_blk_ready);
      drain_blk_valid <= 1'b0;
      last_col = 0;
      for (int unsigned c = 0; c < ncols(j.bg2); c++) begin
        if (is_kernel(j.bg2, c) || rx_maps[j.tag][r][c]) last_col = c;
      end
      for (int unsigned c = 0; c < ncols(j.bg2); c++) begin
        if (!(is_kernel(j.bg2, c) || rx_maps[j.tag][r][c])) continue;
        for (int unsigned w = 0; w < words_of(j.zc); w++) begin
          ym_word_t dw;
          while ($urandom_range(
              0, 99
          ) < drain_gap_pct) begin
            drain_word_valid <= 1'b0;
            @(posedge clk);
            if (abort) return;
          end
          dw = '0;
          for (int unsigned l = 0; l < WORD_POS; l++) begin
            dw.data[l*8+:8] = 8'(new_value(j, r, c, 64 * w + l));
          end
          dw.col = COL_W'(c);
          dw.word = WSEL_W'(w);
          dw.col_last = (w == words_of(j.zc) - 1);
          dw.blk_last = dw.col_last && (c == last_col);
          drain_word <= dw;
          drain_word_valid <= 1'b1;
          do begin
            @(posedge clk);
            if (abort) return;
          end while (!drain_word_ready);
        end
      end
      drain_word_valid <= 1'b0;
    end
  endtask

  initial begin
    drain_blk_valid = 1'b0;
    drain_word_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (drain_q.size() > 0 && !stop_drivers) begin
        drain_job(drain_q[0]);
        if (!abort) void'(drain_q.pop_front());
      end
    end
  end

  // Backpressure of the channel buffer and the completion logic
  always @(posedge clk) begin
    ch_blk_ready <= !ch_hold && ($urandom_range(0, 99) < ch_ready_pct);
    ch_word_ready <= !ch_hold && ($urandom_range(0, 99) < ch_ready_pct);
    done_ready <= done_ready_force || ($urandom_range(0, 99) < done_ready_pct);
  end

  // ---------------------------------------------------------------- checkers

  longint words_checked = 0;
  ym_blk_t blk_mon_q [$];
  ym_word_t word_mon_q [$];
  longint first_word_time [int unsigned];
  longint last_word_time [int unsigned];
  int unsigned current_tag;

  always @(posedge clk) begin
    if (rst_n && !abort) begin
      if (ch_blk_valid && ch_blk_ready) begin
        blk_mon_q.push_back(ch_blk);
        current_tag = ch_blk.ctx.tag;
      end
      if (ch_word_valid && ch_word_ready) begin
        word_mon_q.push_back(ch_word);
        if (!first_word_time.exists(current_tag)) first_word_time[current_tag] = cycle;
        last_word_time[current_tag] = cycle;
      end
    end
  end

  task automatic expect_blk(output ym_blk_t b, output bit aborted);
    aborted = 1'b0;
    while (blk_mon_q.size() == 0) begin
      @(posedge clk);
      if (abort) begin
        aborted = 1'b1;
        return;
      end
    end
    b = blk_mon_q.pop_front();
  endtask

  task automatic expect_word(output ym_word_t w, output bit aborted);
    aborted = 1'b0;
    while (word_mon_q.size() == 0) begin
      @(posedge clk);
      if (abort) begin
        aborted = 1'b1;
        return;
      end
    end
    w = word_mon_q.pop_front();
  endtask

  task automatic check_job(job_t j);
    bit flush;
    logic [CB_COLS-1:0] stored_maps [];
    flush = !j.harq_en || ref_flush(j);
    stored_maps = new[j.num_cb];
    foreach (stored_maps[r]) stored_maps[r] = flush ? '0 : ref_map(j, r);
    for (int unsigned r = 0; r < j.num_cb; r++) begin
      logic [CB_COLS-1:0] stored;
      logic [CB_COLS-1:0] rx;
      logic [CB_COLS-1:0] shown;
      int unsigned last_col;
      ym_blk_t ch_blk;
      bit aborted;
      stored = stored_maps[r];
      rx = rx_maps[j.tag][r];
      expect_blk(ch_blk, aborted);
      if (aborted) return;
      if (ch_blk.ctx.tag != TAG_W'(j.tag) || ch_blk.ctx.cb_idx != CB_IDX_W'(r)) begin
        $error("ch_blk of tag %0d block %0d, expected tag %0d block %0d", ch_blk.ctx.tag, ch_blk.ctx.cb_idx,
               j.tag, r);
      end
      if (ch_blk.rx_map != (rx | stored)) begin
        $error("tag %0d block %0d: column map %h, expected %h", j.tag, r, ch_blk.rx_map, rx | stored);
      end
      shown = rx | stored;
      last_col = 0;
      for (int unsigned c = 0; c < ncols(j.bg2); c++) begin
        if (is_kernel(j.bg2, c)) shown[c] = 1'b1;
        if (shown[c]) last_col = c;
      end
      for (int unsigned c = 0; c < ncols(j.bg2); c++) begin
        int vals[];
        if (!shown[c]) continue;
        vals = new[words_of(j.zc) * 64];
        for (int unsigned w = 0; w < words_of(j.zc); w++) begin
          ym_word_t got;
          bit st_zero;
          expect_word(got, aborted);
          if (aborted) return;
          words_checked++;
          st_zero = j.rd_err && u_mem.rd_err_beats.exists(col_addr(j, r, c) + (j.compand ? 0 : w));
          if (got.col != COL_W'(c) || got.word != WSEL_W'(w) || got.col_last != (w == words_of(
                  j.zc
              ) - 1) || got.blk_last != ((w == words_of(
                  j.zc
              ) - 1) && (c == last_col))) begin
            $error("tag %0d block %0d: word col %0d.%0d, expected %0d.%0d", j.tag, r, got.col, got.word, c,
                   w);
            errors++;
          end
          for (int unsigned l = 0; l < WORD_POS; l++) begin
            int unsigned p;
            int exp_v;
            p = 64 * w + l;
            exp_v = sat127(((stored[c] && !st_zero) ? stored_value(j, r, c, p) : 0)
                           + new_value(j, r, c, p));
            vals[p] = exp_v;
            if ($signed(got.data[l*8+:8]) != exp_v) begin
              if (errors < 20) begin
                $error("tag %0d block %0d col %0d pos %0d: %0d, expected %0d", j.tag, r, c, p,
                       $signed(got.data[l*8+:8]), exp_v);
              end
              errors++;
            end
          end
        end
        if (rx[c] && j.harq_en && !j.upd_err) write_column(j, r, c, vals);
      end
      if (j.harq_en && !j.upd_err && !j.wr_err) begin
        beat_t mb;
        mb = ref_peek(j.hbase + 1 + r / 4);
        if (r % 4 == 0) mb = '0;
        mb[(r % 4)*128+:128] = 128'(rx | stored);
        ref_mem[j.hbase + 1 + r / 4] = mb;
      end
    end
    if (j.harq_en && !j.upd_err) begin
      ref_mem[j.hbase] = header_beat(j, (j.wr_err || j.map_err || j.commit_err) ? HARQ_UPDATING : HARQ_VALID);
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (check_q.size() > 0 && !stop_drivers) begin
        check_job(check_q[0]);
        if (!abort) void'(check_q.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------- write-burst order

  // Every HARQ write burst is tied to the open job whose buffer it hits, and
  // its place in the sequence UPDATING, data, maps, VALID is checked when its
  // address is taken
  typedef enum int {
    WK_UPD,
    WK_DATA,
    WK_MAP,
    WK_VALID
  } wkind_e;

  typedef struct {
    int unsigned tag;
    longint hbase;
    wkind_e kind;
    longint beat;
    int len;
  } wburst_t;

  typedef struct {
    job_t job;
    int upd_aw;
    int upd_b;
    bit upd_err;
    int data_aw;
    int data_b;
    longint data_beats;
    bit data_err;
    int map_aw;
    int map_b;
    int map_next;
    bit map_err;
    int valid_aw;
    int valid_b;
    bit valid_err;
  } wtrack_t;

  wtrack_t wtrack [int unsigned];
  int wr_out_buf [longint];
  longint upd_resp_cycle [int unsigned];
  wburst_t wb_resp_q [$];
  wburst_t wb_data_q [$];
  int w_beat_index = 0;
  int unsigned map_bursts_seen = 0;
  int unsigned map_splits_seen = 0;

  function automatic int unsigned map_beats_of(job_t j);
    return (j.num_cb + 3) / 4;
  endfunction

  function automatic longint buffer_end(job_t j);
    return j.hbase + HDR_BEATS + longint'(j.num_cb) * ncols(j.bg2) * beats_of(j);
  endfunction

  // Data beats the job must write: every received column of every block
  function automatic longint data_beats_of(job_t j);
    longint n;
    n = 0;
    for (int unsigned r = 0; r < j.num_cb; r++) begin
      n += longint'($countones(rx_maps[j.tag][r])) * beats_of(j);
    end
    return n;
  endfunction

  function automatic bit owner_of(longint beat, output job_t j);
    foreach (done_q[i]) begin
      if (done_q[i].harq_en && !done_q[i].desc_err && (beat >= done_q[i].hbase) && (beat < buffer_end(
              done_q[i]
          ))) begin
        j = done_q[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wfail(int unsigned tag, string msg);
    $error("tag %0d: %s", tag, msg);
    errors++;
  endtask

  // Every data write answered OKAY, all of the job's data included
  function automatic bit data_clean(wtrack_t t);
    return (t.data_b == t.data_aw) && !t.data_err && (t.data_beats == data_beats_of(t.job));
  endfunction

  // Classify and check a write burst at its address handshake
  task automatic on_aw(longint beat, int len);
    job_t j;
    wburst_t b;
    wtrack_t t;
    int unsigned map_beats;
    if (!owner_of(beat, j)) begin
      $error("write burst at beat %h hits no open buffer", beat);
      errors++;
      return;
    end
    if (!wtrack.exists(j.tag)) begin
      t = '{default: 0};
      t.job = j;
      wtrack[j.tag] = t;
    end
    t = wtrack[j.tag];
    map_beats = map_beats_of(j);
    if (beat + len > buffer_end(j)) begin
      wfail(j.tag, $sformatf(
            "write burst at offset %0d of %0d beats ends past the buffer", beat - j.hbase, len));
    end
    if (!wr_out_buf.exists(j.hbase)) wr_out_buf[j.hbase] = 0;
    wr_out_buf[j.hbase]++;
    b.tag = j.tag;
    b.hbase = j.hbase;
    b.beat = beat;
    b.len = len;

    if (beat == j.hbase) begin
      if (len != 1) wfail(j.tag, $sformatf("header beat 0 in a %0d-beat burst", len));
      if (t.upd_aw == 0) begin
        b.kind = WK_UPD;
        t.upd_aw++;
        if (t.data_aw != 0 || t.map_aw != 0) wfail(j.tag, "UPDATING write late");
      end else begin
        b.kind = WK_VALID;
        t.valid_aw++;
        if (t.valid_aw > 1) wfail(j.tag, "beat 0 written more than twice");
        if (t.upd_b != 1 || t.upd_err) wfail(j.tag, "VALID write without an OKAY UPDATING write");
        if (!data_clean(t)) wfail(j.tag, "VALID write before every data write was OKAY");
        if (t.map_next != int'(map_beats) || t.map_b != t.map_aw || t.map_err) begin
          wfail(j.tag, $sformatf(
                {
                  "VALID write before every map burst was OKAY ",
                  "(%0d of %0d beats, %0d of %0d answered, error %0d)"
                },
                t.map_next,
                map_beats,
                t.map_b,
                t.map_aw,
                t.map_err
                ));
        end
      end
    end else if (beat < j.hbase + 1 + map_beats) begin
      int exp_len;
      longint exp_beat;
      b.kind = WK_MAP;
      exp_beat = j.hbase + 1 + t.map_next;
      exp_len = int'(map_beats) - t.map_next;
      if (exp_len > 16 - int'(exp_beat % 16)) exp_len = 16 - int'(exp_beat % 16);
      if (beat != exp_beat || len != exp_len) begin
        wfail(j.tag, $sformatf(
              "map burst at offset %0d of %0d beats, expected %0d of %0d",
              beat - j.hbase,
              len,
              exp_beat - j.hbase,
              exp_len
              ));
      end
      if (t.upd_b != 1 || t.upd_err) wfail(j.tag, "map write without an OKAY UPDATING write");
      if (!data_clean(t)) wfail(j.tag, "map write before every data write was OKAY");
      if (t.valid_aw != 0) wfail(j.tag, "map write after the VALID write");
      if (t.map_aw != 0) map_splits_seen++;
      map_bursts_seen++;
      t.map_aw++;
      t.map_next += len;
    end else if (beat < j.hbase + HDR_BEATS) begin
      b.kind = WK_MAP;
      wfail(j.tag, $sformatf("write into the header padding at offset %0d", beat - j.hbase));
    end else begin
      b.kind = WK_DATA;
      if (t.upd_b != 1 || t.upd_err) wfail(j.tag, "data write without an OKAY UPDATING write");
      if (t.map_aw != 0 || t.valid_aw != 0) wfail(j.tag, "data write after a header write");
      t.data_aw++;
      t.data_beats += len;
    end
    wtrack[j.tag] = t;
    wb_resp_q.push_back(b);
    wb_data_q.push_back(b);
  endtask

  task automatic on_b(logic [1:0] resp);
    wburst_t b;
    bit err;
    if (wb_resp_q.size() == 0) return;
    b = wb_resp_q.pop_front();
    wr_out_buf[b.hbase]--;
    if (!wtrack.exists(b.tag)) return;
    err = (resp != AXI_RESP_OKAY);
    case (b.kind)
      WK_UPD: begin
        upd_resp_cycle[b.tag] = cycle;
        wtrack[b.tag].upd_b++;
        if (err) wtrack[b.tag].upd_err = 1'b1;
      end
      WK_DATA: begin
        wtrack[b.tag].data_b++;
        if (err) wtrack[b.tag].data_err = 1'b1;
      end
      WK_MAP: begin
        wtrack[b.tag].map_b++;
        if (err) wtrack[b.tag].map_err = 1'b1;
      end
      default: begin
        wtrack[b.tag].valid_b++;
        if (err) wtrack[b.tag].valid_err = 1'b1;
      end
    endcase
  endtask

  // Beat 0 carries UPDATING first and VALID last, with the job's own fields
  task automatic on_w(beat_t data, logic last);
    if (wb_data_q.size() == 0) return;
    if (w_beat_index == 0 && wtrack.exists(wb_data_q[0].tag)) begin
      job_t j;
      j = wtrack[wb_data_q[0].tag].job;
      if (wb_data_q[0].kind == WK_UPD && data != header_beat(j, HARQ_UPDATING)) begin
        wfail(j.tag, $sformatf("UPDATING beat %h", data[63:0]));
      end
      if (wb_data_q[0].kind == WK_VALID && data != header_beat(j, HARQ_VALID)) begin
        wfail(j.tag, $sformatf("VALID beat %h", data[63:0]));
      end
    end
    if (last) begin
      void'(wb_data_q.pop_front());
      w_beat_index = 0;
    end else begin
      w_beat_index++;
    end
  endtask

  // At the outcome: every write answered, and the sequence cut where an error fell
  task automatic check_writes_at_done(job_t j);
    wtrack_t t;
    if (!j.harq_en || j.desc_err) begin
      if (wtrack.exists(j.tag)) wfail(j.tag, "HARQ writes of a job without HARQ");
      return;
    end
    if (!wtrack.exists(j.tag)) begin
      wfail(j.tag, "no HARQ write");
      return;
    end
    t = wtrack[j.tag];
    wtrack.delete(j.tag);
    if (t.upd_b != t.upd_aw || t.data_b != t.data_aw || t.map_b != t.map_aw || t.valid_b != t.valid_aw) begin
      wfail(j.tag, "outcome before every write response");
    end
    if (t.upd_aw != 1) begin
      wfail(j.tag, $sformatf("%0d UPDATING writes", t.upd_aw));
    end else if (t.upd_err) begin
      if (t.data_aw != 0 || t.map_aw != 0 || t.valid_aw != 0) begin
        wfail(j.tag, "writes after a failed UPDATING write");
      end
    end else if (t.data_err) begin
      if (t.map_aw != 0 || t.valid_aw != 0) wfail(j.tag, "header written after a data error");
    end else begin
      if (t.data_beats != data_beats_of(j)) begin
        wfail(j.tag, $sformatf("%0d data beats written, expected %0d", t.data_beats, data_beats_of(j)));
      end
      if (t.map_next != int'(map_beats_of(j))) begin
        wfail(j.tag, $sformatf("%0d map beats written, expected %0d", t.map_next, map_beats_of(j)));
      end
      if (t.valid_aw != (t.map_err ? 0 : 1)) begin
        wfail(j.tag, $sformatf("%0d VALID writes with map error %0d", t.valid_aw, t.map_err));
      end
    end
    if ((t.upd_err || t.data_err || t.map_err || t.valid_err)
        != (j.upd_err || j.wr_err || j.map_err || j.commit_err)) begin
      wfail(
          j.tag, $sformatf(
          "write errors seen %0d%0d%0d%0d, expected otherwise", t.upd_err, t.data_err, t.map_err, t.valid_err
          ));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || srst_clear) begin
      wtrack.delete();
      wb_resp_q.delete();
      wb_data_q.delete();
      w_beat_index = 0;
    end else begin
      if (awvalid && awready) on_aw(longint'(awaddr >> 6), int'(awlen) + 1);
      if (wvalid && wready) on_w(wdata, wlast);
      if (bvalid && bready) on_b(bresp);
    end
  end

  // ---------------------------------------------------------------- reads, busy rule and release

  // Every read burst is tied to the open buffer it hits; a header read that
  // starts a second job on a buffer whose job is still open breaks the busy rule
  longint rd_burst_q [$];
  int rd_out_buf [longint];
  longint last_rd_cycle [longint];
  bit hdr_seen [int unsigned];
  longint last_rd_before_b = 0;
  int unsigned releases_seen = 0;

  function automatic bit buffer_quiet(longint hbase);
    return !(rd_out_buf.exists(hbase) && rd_out_buf[hbase] != 0) &&
        !(wr_out_buf.exists(hbase) && wr_out_buf[hbase] != 0);
  endfunction

  task automatic on_ar(longint beat, int len);
    job_t j;
    if (!owner_of(beat, j)) begin
      $error("read burst at beat %h hits no open buffer", beat);
      errors++;
      rd_burst_q.push_back(-1);
      return;
    end
    if (beat + len > buffer_end(j)) begin
      wfail(j.tag, $sformatf("read burst at offset %0d of %0d beats ends past the buffer", beat - j.hbase, len
            ));
    end
    if (beat == j.hbase) begin
      if (last_rd_cycle.exists(j.hbase)) last_rd_before_b = last_rd_cycle[j.hbase];
      if (hdr_seen.exists(j.tag)) wfail(j.tag, "header read of a later job while the buffer is busy");
      hdr_seen[j.tag] = 1'b1;
      if (!buffer_quiet(j.hbase)) wfail(j.tag, "header read while the buffer still has bursts open");
    end
    if (!rd_out_buf.exists(j.hbase)) rd_out_buf[j.hbase] = 0;
    rd_out_buf[j.hbase]++;
    rd_burst_q.push_back(j.hbase);
  endtask

  task automatic on_r_last();
    longint hbase;
    if (rd_burst_q.size() == 0) return;
    hbase = rd_burst_q.pop_front();
    if (hbase < 0) return;
    rd_out_buf[hbase]--;
    last_rd_cycle[hbase] = cycle;
  endtask

  // Releases in descriptor order, each with the job's cell and its buffer quiet
  longint release_cycle[int unsigned];

  task automatic on_release(logic [HARQ_CELL_W-1:0] released_cell);
    job_t j;
    if (release_q.size() == 0) begin
      $error("partition release without a HARQ job");
      errors++;
      return;
    end
    j = release_q.pop_front();
    releases_seen++;
    release_cycle[j.tag] = cycle;
    if (released_cell != HARQ_CELL_W'(j.harq_cell))
      wfail(j.tag, $sformatf("released with cell %0d, expected %0d", released_cell, j.harq_cell));
    foreach (done_q[i]) if (done_q[i].tag == j.tag) wfail(j.tag, "released before its outcome");
    if (!buffer_quiet(j.hbase)) wfail(j.tag, "released while its buffer still has bursts open");
  endtask

  always @(posedge clk) begin
    if (!rst_n || srst_clear) begin
      rd_burst_q.delete();
      rd_out_buf.delete();
      wr_out_buf.delete();
      hdr_seen.delete();
    end else begin
      if (arvalid && arready) on_ar(longint'(araddr >> 6), int'(arlen) + 1);
      if (rvalid && rready && rlast) on_r_last();
      if (part_release) on_release(part_release_cell);
    end
  end

  // Transport blocks whose last drain word has been taken
  bit drained [int unsigned];
  ym_blk_t drain_cur;

  always @(posedge clk) begin
    if (rst_n && !abort) begin
      if (drain_blk_valid && drain_blk_ready) drain_cur = drain_blk;
      if (drain_word_valid && drain_word_ready && drain_word.blk_last && drain_cur.ctx.cb_last) begin
        drained[drain_cur.ctx.tag] = 1'b1;
      end
    end
  end

  // Outcomes in order, each after the job's own checks
  int unsigned jobs_done = 0;

  always @(posedge clk) begin
    if (rst_n && !srst_clear && done_valid && done_ready) begin
      if (done_q.size() == 0) begin
        $error("harq_done without a job");
        errors++;
      end else begin
        job_t j;
        j = done_q.pop_front();
        if (done.tag != TAG_W'(j.tag) || done.err != j.exp_err) begin
          $error("harq_done tag %0d err %0d, expected tag %0d err %0d", done.tag, done.err, j.tag, j.exp_err);
          errors++;
        end
        if (!j.desc_err && !drained.exists(j.tag)) begin
          $error("harq_done of tag %0d before its blocks were taken", j.tag);
          errors++;
        end
        check_writes_at_done(j);
        if (j.harq_en && !j.desc_err && !buffer_quiet(j.hbase))
          wfail(j.tag, "outcome while its buffer still has bursts open");
        jobs_done++;
      end
    end
  end

  // ---------------------------------------------------------------- scenarios

  task automatic wait_all(int unsigned limit = 400000);
    longint start;
    start = cycle;
    while (done_q.size() > 0 || check_q.size() > 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $display({"slots valid %b hdr_done %b cmb_done %b upd %0d/%0d pend %0d/%0d ",
                  "maps %0d/%0d commit %0d/%0d"}, u_dut.valid_r, u_dut.u_hdr_rd.hdr_done_r,
                   u_dut.u_seq.cmb_done_r, u_dut.u_commit.upd_r[0], u_dut.u_commit.upd_r[1],
                   u_dut.u_commit.pend_r[0], u_dut.u_commit.pend_r[1], u_dut.u_commit.fin_issued_r[0],
                   u_dut.u_commit.fin_issued_r[1], u_dut.u_commit.commit_r[0], u_dut.u_commit.commit_r[1]);
        $display("pointers hdr %0d rd %0d cmb %0d done %0d, reads %0d writes %0d", u_dut.u_hdr_rd.hdr_ptr_r,
                 u_dut.u_seq.rd_ptr_r, u_dut.u_seq.cmb_ptr_r, u_dut.u_commit.done_ptr_r,
                 u_dut.u_axi.rd_out_r, u_dut.u_axi.wr_out_r);
        $fatal(1, "jobs did not finish: %0d outcomes pending", done_q.size());
      end
    end
    repeat (20) @(posedge clk);
    if (release_q.size() != 0) begin
      $error("%0d HARQ jobs finished without a partition release", release_q.size());
      errors++;
      release_q.delete();
    end
  endtask

  // Compare every VALID buffer of the reference with the memory
  task automatic compare_buffer(job_t j);
    beat_t h;
    beat_t m;
    h = ref_peek(j.hbase);
    m = u_mem.peek(j.hbase);
    if (h[1:0] == HARQ_VALID) begin
      if (m != h) begin
        $error("header of buffer %h: %h, expected %h", j.hbase, m[63:0], h[63:0]);
        errors++;
      end
      for (int unsigned r = 0; r < j.num_cb; r++) begin
        logic [CB_COLS-1:0] map;
        map = ref_map(j, r);
        if (u_mem.peek(j.hbase + 1 + r / 4) [(r%4)*128+:128] != 128'(map)) begin
          $error("stored map of buffer %h block %0d differs", j.hbase, r);
          errors++;
        end
        for (int unsigned c = 0; c < ncols(j.bg2); c++) begin
          if (!map[c]) continue;
          for (int unsigned b = 0; b < beats_of(j); b++) begin
            if (u_mem.peek(col_addr(j, r, c) + b) != ref_peek(col_addr(j, r, c) + b)) begin
              $error("buffer %h block %0d column %0d beat %0d differs", j.hbase, r, c, b);
              errors++;
            end
          end
        end
      end
    end else if (m[1:0] == HARQ_VALID && h[1:0] != HARQ_VALID) begin
      $error("buffer %h is VALID in memory but not in the reference", j.hbase);
      errors++;
    end
  endtask

  job_t last_of[longint];

  task automatic note(job_t j);
    last_of[j.hbase] = j;
  endtask

  task automatic compare_all();
    foreach (last_of[a]) compare_buffer(last_of[a]);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
  endtask

  task automatic set_latency(int lo, int hi);
    u_mem.lat_min = lo;
    u_mem.lat_max = hi;
  endtask

  // First transmission, then a chase retransmission right behind it
  task automatic test_chase(longint base, int unsigned zc, int unsigned num_cb, bit bg2, bit compand);
    job_t a;
    job_t b;
    a = make_job(base, zc, num_cb, bg2, 1'b0, compand, 1'b1);
    b = a;
    b.tag = next_tag;
    next_tag++;
    submit(a);
    submit(b);
    note(b);
    wait_all();
  endtask

  task automatic test_random(int unsigned count);
    longint bases [3] = '{64'h1000, 64'h9007, 64'h2200D};
    bit ndi_of [3] = '{0, 0, 0};
    for (int unsigned i = 0; i < count; i++) begin
      job_t j;
      int unsigned k;
      int unsigned zcs [8] = '{2, 15, 36, 64, 100, 208, 320, 384};
      k = $urandom_range(0, 2);
      if ($urandom_range(0, 99) < 15) ndi_of[k] = !ndi_of[k];
      j = make_job(
          bases[k],
          zcs[$urandom_range(
              0, 7
          )],
          $urandom_range(
              1, (k == 2) ? 24 : 3
          ),
          $urandom_range(
              0, 1
          ),
          ndi_of[k],
          $urandom_range(
              0, 1
          ),
          $urandom_range(
              0, 99) < 85
      );
      if (last_of.exists(bases[k]) && $urandom_range(0, 99) < 60) begin
        job_t p;
        p = last_of[bases[k]];
        j.zc = p.zc;
        j.num_cb = p.num_cb;
        j.bg2 = p.bg2;
        j.compand = p.compand;
        j.tbs = p.tbs;
      end
      j.flush = ($urandom_range(0, 99) < 5);
      j.rx_pct = $urandom_range(5, 70);
      if ($urandom_range(0, 99) < 5) j.desc_err = 1'b1;
      submit(j);
      if (j.harq_en && !j.desc_err) note(j);
    end
    wait_all(2000000);
  endtask

  // Runs of descriptor errors and harq_en 0 records between HARQ jobs, as a
  // front end issues them when most descriptors of a ring are rejected
  task automatic test_skip_runs(int unsigned round);
    longint base_x;
    longint base_y;
    job_t j;
    base_x = 64'hA0000 + longint'(round) * 64'h4000;
    base_y = base_x + 64'h2000;

    // Legal harq_en 0, then five errors
    j = make_job(base_x, 16, 1, 1'b0, 1'b0, 1'b0, 1'b0);
    submit(j);
    for (int unsigned i = 0; i < 5; i++) begin
      j = make_job(base_x, 16, 1, 1'b0, 1'b0, 1'b0, i == 2);
      j.desc_err = 1'b1;
      submit(j);
    end

    // Legal harq_en 0, then ten errors, one naming a busy buffer
    j = make_job(base_x, 16, 1, 1'b0, 1'b0, 1'b0, 1'b0);
    submit(j);
    for (int unsigned i = 0; i < 10; i++) begin
      j = make_job(base_x, 16, 1, 1'b0, 1'b0, 1'b0, (i % 3) == 1);
      j.desc_err = 1'b1;
      submit(j);
    end
    j = make_job(base_x, 28, 1, 1'b1, 1'b0, 1'b0, 1'b0);
    submit(j);

    // HARQ jobs on one buffer with errors naming it in between
    j = make_job(base_x, 64, 2, 1'b0, 1'b1, round[0], 1'b1);
    submit(j);
    for (int unsigned i = 0; i < 3; i++) begin
      job_t e;
      e = make_job(base_x, 64, 2, 1'b0, 1'b1, round[0], 1'b1);
      e.desc_err = 1'b1;
      submit(e);
    end
    j = make_job(base_x, 36, 1, 1'b0, 1'b0, 1'b0, 1'b0);
    submit(j);
    j = make_job(base_x, 64, 2, 1'b0, 1'b1, round[0], 1'b1);
    submit(j);
    note(j);

    // harq_en 0 run, an error, and a HARQ job on a second buffer
    for (int unsigned i = 0; i < 4; i++) begin
      j = make_job(base_y, (i % 2 == 0) ? 16 : 28, 1, i[0], 1'b0, 1'b0, 1'b0);
      submit(j, (i == 3) ? -1 : 0);
    end
    j = make_job(base_y, 16, 1, 1'b0, 1'b0, 1'b0, 1'b1);
    j.desc_err = 1'b1;
    submit(j);
    j = make_job(base_y, 100, 1, 1'b1, 1'b0, 1'b1, 1'b1);
    submit(j);
    note(j);
    j = make_job(base_y, 16, 1, 1'b0, 1'b0, 1'b0, 1'b0);
    submit(j);
    for (int unsigned i = 0; i < 6; i++) begin
      j = make_job(base_y, 16, 1, 1'b0, 1'b0, 1'b0, i[0]);
      j.desc_err = 1'b1;
      submit(j);
    end
    wait_all();
  endtask

  // Throughput condition: eight blocks of 25 columns at Zc 384, stored and received
  task automatic test_rate();
    job_t a;
    job_t b;
    longint t0;
    longint beats0;
    set_latency(120, 120);
    u_mem.ready_pct = 100;
    u_mem.valid_pct = 100;
    ch_ready_pct = 100;
    drain_gap_pct = 0;
    a = make_job(64'h40000, 384, 8, 1'b0, 1'b1, 1'b0, 1'b1);
    a.tbs = 8424 * 8 - 24 * 8;
    submit(a, 25);
    wait_all();
    b = a;
    b.tag = next_tag;
    next_tag++;
    t0 = cycle;
    beats0 = u_mem.rd_beats + u_mem.wr_beats;
    u_mem.rd_out_max = 0;
    u_mem.wr_out_max = 0;
    submit(b, 25);
    note(b);
    wait_all();
    $display("rate: %0d blocks, %0d cycles, %0d HARQ beats moved, %0.1f cycles per block", b.num_cb,
             cycle - t0 - 20, u_mem.rd_beats + u_mem.wr_beats - beats0, real'(cycle - t0 - 20) / b.num_cb);
    $display("rate: combined words from cycle %0d to %0d, %0.1f cycles per block of 150 words",
             first_word_time[b.tag], last_word_time[b.tag],
             real'(last_word_time[b.tag] - first_word_time[b.tag]) / b.num_cb);
    $display("rate: at most %0d reads and %0d writes outstanding", u_mem.rd_out_max, u_mem.wr_out_max);
    if (real'(last_word_time[b.tag] - first_word_time[b.tag]) / b.num_cb > 190.0) begin
      $error("HARQ combine takes %0.1f cycles per block",
             real'(last_word_time[b.tag] - first_word_time[b.tag]) / b.num_cb);
      errors++;
    end
    set_latency(1, 40);
    u_mem.ready_pct = 80;
    u_mem.valid_pct = 90;
    ch_ready_pct = 85;
    drain_gap_pct = 10;
  endtask

  // Check the header state that a job left in memory
  task automatic expect_state(job_t j, logic [1:0] state, string what);
    if (u_mem.peek(j.hbase) [1:0] != state) begin
      $error("%s: header state %0d, expected %0d", what, u_mem.peek(j.hbase) [1:0], state);
      errors++;
    end
  endtask

  // A transport block and its chase on one buffer, the chase right behind it
  task automatic test_header_run(longint base, int unsigned zc, int unsigned num_cb, bit bg2, bit compand,
                                 int unsigned min_splits);
    job_t a;
    job_t b;
    int unsigned splits;
    splits = map_splits_seen;
    a = make_job(base, zc, num_cb, bg2, 1'b1, compand, 1'b1);
    b = a;
    b.tag = next_tag;
    next_tag++;
    submit(a);
    submit(b);
    note(b);
    wait_all();
    expect_state(b, HARQ_VALID, "header run");
    if (map_splits_seen - splits < min_splits) begin
      $error("map run at offset %0d with C %0d split %0d times, expected %0d", base % 16, num_cb,
             map_splits_seen - splits, min_splits);
      errors++;
    end
  endtask

  // A VALID buffer, then a chase whose write at beat err_beat (after skip
  // clean passes) fails, then a chase that must flush
  task automatic test_header_err(longint base, int unsigned num_cb, longint err_beat, int skip, bit map_err);
    job_t p;
    job_t a;
    job_t b;
    p = make_job(base, 16, num_cb, 1'b1, 1'b0, 1'b0, 1'b1);
    submit(p);
    wait_all();
    expect_state(p, HARQ_VALID, "before the error");
    a = p;
    a.tag = next_tag;
    next_tag++;
    a.map_err = map_err;
    a.commit_err = !map_err;
    a.exp_err = 1'b1;
    u_mem.err_wr_beat = err_beat;
    u_mem.err_wr_skip = skip;
    submit(a);
    wait_all();
    if (u_mem.err_wr_beat >= 0) begin
      $error("no write hit beat %h", err_beat);
      errors++;
      u_mem.err_wr_beat = -1;
    end
    expect_state(a, HARQ_UPDATING, map_err ? "after a failed map burst" : "after a failed VALID write");
    b = p;
    b.tag = next_tag;
    next_tag++;
    submit(b);
    note(b);
    wait_all();
    expect_state(b, HARQ_VALID, "chase after the error");
  endtask


  // A VALID buffer of num_cb blocks, then a chase whose UPDATING write fails
  // while its stored-data reads are slow, then a chase right behind it
  task automatic test_upd_err_late_reads(longint base, int unsigned num_cb);
    job_t p;
    job_t a;
    job_t b;
    p = make_job(base, 384, num_cb, 1'b0, 1'b1, 1'b0, 1'b1);
    p.rx_pct = 60;
    submit(p);
    wait_all();
    u_mem.wr_lat_min = 1;
    u_mem.wr_lat_max = 3;
    set_latency(150, 220);
    a = p;
    a.tag = next_tag;
    next_tag++;
    a.harq_cell = a.tag % 16;
    a.upd_err = 1'b1;
    a.exp_err = 1'b1;
    u_mem.err_wr_beat = a.hbase;
    b = p;
    b.tag = next_tag;
    next_tag++;
    b.harq_cell = b.tag % 16;
    submit(a, 20);
    submit(b);
    note(b);
    wait_all();
    if (!release_cycle.exists(a.tag) || !upd_resp_cycle.exists(a.tag)) begin
      wfail(a.tag, "no release or no UPDATING response seen");
    end else begin
      $display(
          "ym_harq: %0d blocks: UPDATING error response at cycle %0d, last read beat by %0d, release at %0d",
          num_cb, upd_resp_cycle[a.tag], last_rd_before_b, release_cycle[a.tag]);
      if (last_rd_before_b <= upd_resp_cycle[a.tag])
        wfail(a.tag, "no stored-data read after the UPDATING response");
    end
    u_mem.wr_lat_min = -1;
    u_mem.wr_lat_max = -1;
    set_latency(1, 40);
  endtask

  // Set every map bit above the graph's columns in a VALID buffer, then chase it
  task automatic test_stray_map(longint base, int unsigned zc, int unsigned num_cb, bit bg2, bit compand);
    job_t p;
    job_t a;
    int unsigned first_stray;
    p = make_job(base, zc, num_cb, bg2, 1'b0, compand, 1'b1);
    submit(p);
    wait_all();
    expect_state(p, HARQ_VALID, "before the stray map bits");
    first_stray = ncols(bg2);
    for (int unsigned r = 0; r < num_cb; r++) begin
      beat_t mb;
      mb = u_mem.peek(base + 1 + r / 4);
      for (int unsigned c = first_stray; c < 128; c++) mb[(r%4)*128+c] = 1'b1;
      u_mem.poke(base + 1 + r / 4, mb);
      ref_mem[base+1+r/4] = mb;
    end
    a = p;
    a.tag = next_tag;
    next_tag++;
    a.harq_cell = a.tag % 16;
    submit(a);
    note(a);
    wait_all();
    expect_state(a, HARQ_VALID, "chase over stray map bits");
  endtask

  // Releases of mixed records: HARQ jobs, harq_en 0, descriptor errors and failed checks
  task automatic test_releases();
    job_t j;
    int unsigned seen;
    seen = releases_seen;
    for (int unsigned i = 0; i < 16; i++) begin
      j = make_job(64'hF0000 + longint'(i % 3) * 64'h1000, 36, 2, i[0], 1'b0, 1'b0, (i % 4) != 3);
      j.harq_cell = (i * 7) % 16;
      if (i % 5 == 2) begin
        j.desc_err = 1'b1;
        j.acc_err = 1'b1;
      end else if (i % 7 == 4) begin
        j.desc_err = 1'b1;
      end
      submit(j);
      if (j.harq_en && !j.desc_err) note(j);
    end
    wait_all();
    $display("ym_harq: %0d partition releases for 16 records", releases_seen - seen);
  endtask


  // A soft reset while an outcome waits, taken in the cycle of the clear: the
  // outcome is dropped and the cleared job gives no release
  task automatic test_srst_held_outcome();
    job_t j;
    job_t again;
    int unsigned seen;
    done_ready_pct = 0;
    j = make_job(64'h140000, 36, 2, 1'b0, 1'b0, 1'b0, 1'b1);
    submit(j);
    while (!done_valid) @(posedge clk);
    repeat (10) @(posedge clk);
    srst_quiesce <= 1'b1;
    stop_drivers = 1'b1;
    @(posedge clk);
    while (!axi_idle) @(posedge clk);
    srst_clear <= 1'b1;
    done_ready_force = 1'b1;
    @(posedge clk);
    srst_clear <= 1'b0;
    srst_quiesce <= 1'b0;
    done_ready_force = 1'b0;
    done_ready_pct = 70;
    tb_q.delete();
    drain_q.delete();
    check_q.delete();
    done_q.delete();
    release_q.delete();
    seen = releases_seen;
    repeat (5) @(posedge clk);
    if (done_valid || releases_seen != seen) begin
      $error("outcome or release of a job cleared by the soft reset");
      errors++;
    end
    stop_drivers = 1'b0;
    again = j;
    again.tag = next_tag;
    next_tag++;
    again.harq_cell = again.tag % 16;
    submit(again);
    note(again);
    wait_all();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_dut();

    $display("ym_harq: first transmission and chase, BG1 Zc 384, two blocks");
    test_chase(64'h1000, 384, 2, 1'b0, 1'b0);
    compare_all();

    $display("ym_harq: chase on companded storage, Zc 100 and 384");
    test_chase(64'h8000, 100, 2, 1'b0, 1'b1);
    test_chase(64'h10000, 384, 1, 1'b1, 1'b1);
    compare_all();

    $display("ym_harq: back-to-back jobs on one buffer with the latency swept");
    for (int lat = 1; lat <= 161; lat += 40) begin
      set_latency(lat, lat);
      test_chase(64'h20000 + longint'(lat) * 64'h400, 15, 3, 1'b1, 1'b0);
    end
    set_latency(1, 40);
    compare_all();

    $display("ym_harq: NDI toggle, flush bit, harq_en 0 and descriptor error");
    begin
      job_t j;
      j = make_job(64'h1000, 384, 2, 1'b0, 1'b1, 1'b0, 1'b1);
      submit(j);
      note(j);
      j = make_job(64'h1000, 384, 2, 1'b0, 1'b1, 1'b0, 1'b1);
      j.flush = 1'b1;
      submit(j);
      note(j);
      j = make_job(64'h3000, 64, 2, 1'b1, 1'b0, 1'b0, 1'b0);
      submit(j);
      j = make_job(64'h3000, 64, 2, 1'b1, 1'b0, 1'b0, 1'b1);
      j.desc_err = 1'b1;
      submit(j);
      wait_all();
    end
    compare_all();

    $display("ym_harq: error response on the header read");
    begin
      job_t j;
      j = make_job(64'h1000, 384, 2, 1'b0, 1'b1, 1'b0, 1'b1);
      j.hdr_err = 1'b1;
      j.exp_err = 1'b1;
      u_mem.err_rd_beat = j.hbase;
      submit(j, 30);
      note(j);
      wait_all();
    end
    compare_all();

    $display("ym_harq: error response on a stored-data read");
    begin
      job_t j;
      j = make_job(64'h1000, 384, 2, 1'b0, 1'b1, 1'b0, 1'b1);
      j.rd_err = 1'b1;
      j.exp_err = 1'b1;
      u_mem.rd_err_beats.delete();
      u_mem.err_rd_beat = col_addr(j, 1, 0) + 2;
      submit(j);
      note(j);
      wait_all();
    end
    compare_all();

    // A failed UPDATING write leaves the buffer alone and drops the data writes
    $display("ym_harq: error response on the UPDATING header write with reads in flight");
    begin
      job_t j;
      set_latency(60, 120);
      j = make_job(64'h1000, 384, 2, 1'b0, 1'b1, 1'b0, 1'b1);
      j.upd_err = 1'b1;
      j.exp_err = 1'b1;
      u_mem.err_wr_beat = j.hbase;
      submit(j);
      wait_all();
      set_latency(1, 40);
    end
    compare_all();

    $display("ym_harq: error response on a data write, then a chase that must flush");
    begin
      job_t j;
      j = make_job(64'h1000, 384, 2, 1'b0, 1'b1, 1'b0, 1'b1);
      j.wr_err = 1'b1;
      j.exp_err = 1'b1;
      u_mem.err_wr_beat = col_addr(j, 0, 1);
      submit(j, 10);
      note(j);
      wait_all();
      if (u_mem.peek(j.hbase) [1:0] != HARQ_UPDATING) begin
        $error("header not left UPDATING after a failed data write");
        errors++;
      end
      j = make_job(64'h1000, 384, 2, 1'b0, 1'b1, 1'b0, 1'b1);
      submit(j);
      note(j);
      wait_all();
    end
    compare_all();

    // Maps go out as bursts cut at 1 KB, and beat 0 alone behind them
    $display("ym_harq: header runs across 1 KB boundaries");
    test_header_run(64'hC000C, 16, 30, 1'b1, 1'b0, 2);
    test_header_run(64'hC4000, 36, 62, 1'b1, 1'b0, 2);
    test_header_run(64'hC8005, 2, 62, 1'b1, 1'b1, 2);
    test_header_run(64'hCC000, 2, 152, 1'b1, 1'b0, 4);
    compare_all();

    $display("ym_harq: error response on a map burst");
    test_header_err(64'hD000C, 30, 64'hD0010, 0, 1'b1);
    test_header_err(64'hD4000, 8, 64'hD4001, 0, 1'b1);
    test_header_err(64'hD8000, 62, 64'hD8010, 0, 1'b1);
    compare_all();

    $display("ym_harq: error response on the VALID header write");
    test_header_err(64'hDC000, 8, 64'hDC000, 1, 1'b0);
    test_header_err(64'hE000C, 30, 64'hE000C, 1, 1'b0);
    compare_all();

    // Isolated one-beat stored columns complete while the combine is held
    $display("ym_harq: one-beat bursts with the channel buffer held");
    begin
      job_t a;
      job_t b;
      a = make_job(64'h50000, 64, 3, 1'b0, 1'b0, 1'b0, 1'b1);
      submit(a, -2);
      wait_all();
      b = a;
      b.tag = next_tag;
      next_tag++;
      ch_hold = 1'b1;
      submit(b, -1);
      repeat (3000) @(posedge clk);
      ch_hold = 1'b0;
      note(b);
      wait_all();
    end
    compare_all();

    $display("ym_harq: soft reset during write-back, then the job resent with flush");
    begin
      job_t j;
      job_t again;
      set_latency(40, 80);
      j = make_job(64'h60000, 384, 4, 1'b0, 1'b0, 1'b0, 1'b1);
      submit(j);
      repeat (900) @(posedge clk);
      srst_quiesce <= 1'b1;
      stop_drivers = 1'b1;
      abort = 1'b1;
      drain_blk_valid <= 1'b0;
      drain_word_valid <= 1'b0;
      @(posedge clk);
      while (!axi_idle) @(posedge clk);
      srst_clear <= 1'b1;
      @(posedge clk);
      srst_clear <= 1'b0;
      srst_quiesce <= 1'b0;
      tb_q.delete();
      drain_q.delete();
      check_q.delete();
      done_q.delete();
      release_q.delete();
      blk_mon_q.delete();
      word_mon_q.delete();
      drain_blk_valid <= 1'b0;
      drain_word_valid <= 1'b0;
      @(posedge clk);
      abort = 1'b0;
      if (ch_blk_valid || ch_word_valid || done_valid || arvalid || awvalid || wvalid) begin
        $error("outputs active right after the soft reset");
        errors++;
      end
      if (u_mem.peek(j.hbase) [1:0] == HARQ_VALID) begin
        $display("ym_harq: note: the job reached its VALID header before the reset");
      end
      stop_drivers = 1'b0;
      ref_mem[j.hbase] = u_mem.peek(j.hbase);
      again = j;
      again.tag = next_tag;
      next_tag++;
      again.flush = 1'b1;
      submit(again);
      note(again);
      wait_all();
      set_latency(1, 40);
    end
    compare_all();

    $display("ym_harq: harq_en 0 jobs make no HARQ traffic");
    begin
      job_t j;
      longint beats;
      beats = u_mem.rd_beats + u_mem.wr_beats;
      j = make_job(64'h70000, 208, 3, 1'b0, 1'b0, 1'b0, 1'b0);
      submit(j);
      j = make_job(64'h70000, 36, 2, 1'b1, 1'b1, 1'b1, 1'b0);
      submit(j);
      wait_all();
      if (u_mem.rd_beats + u_mem.wr_beats != beats) begin
        $error("harq_en 0 jobs moved %0d beats", u_mem.rd_beats + u_mem.wr_beats - beats);
        errors++;
      end
    end

    $display("ym_harq: reset in mid-traffic, then a job in the first cycle after it");
    begin
      job_t j;
      j = make_job(64'h80000, 384, 3, 1'b0, 1'b0, 1'b0, 1'b1);
      submit(j);
      repeat (700) @(posedge clk);
      abort = 1'b1;
      stop_drivers = 1'b1;
      drain_blk_valid <= 1'b0;
      drain_word_valid <= 1'b0;
      rst_n <= 1'b0;
      @(posedge clk);
      if (tb_ready || drain_blk_ready || drain_word_ready) begin
        $error("ready high during reset");
        errors++;
      end
      repeat (3) @(posedge clk);
      if (tb_ready || drain_blk_ready || drain_word_ready || arvalid || awvalid || wvalid
          || rready || bready || ch_word_valid || ch_blk_valid || done_valid) begin
        $error("valid or ready high during reset");
        errors++;
      end
      tb_q.delete();
      drain_q.delete();
      check_q.delete();
      done_q.delete();
      release_q.delete();
      blk_mon_q.delete();
      word_mon_q.delete();
      rst_n <= 1'b1;
      abort = 1'b0;
      stop_drivers = 1'b0;
      j = make_job(64'h90000, 100, 2, 1'b0, 1'b0, 1'b1, 1'b1);
      submit(j);
      note(j);
      wait_all();
    end
    compare_all();

    $display("ym_harq: runs of descriptor errors and harq_en 0 records between HARQ jobs");
    begin
      static int done_pcts [4] = '{100, 70, 30, 100};
      static int gap_pcts [4] = '{0, 30, 60, 50};
      static int drain_pcts [4] = '{0, 10, 40, 0};
      for (int unsigned round = 0; round < 4; round++) begin
        done_ready_pct = done_pcts[round];
        tb_gap_pct = gap_pcts[round];
        drain_gap_pct = drain_pcts[round];
        test_skip_runs(round);
      end
      done_ready_pct = 70;
      tb_gap_pct = 0;
      drain_gap_pct = 10;
    end
    compare_all();

    $display("ym_harq: streaming rate");
    test_rate();
    compare_all();

    $display("ym_harq: random jobs over three buffers");
    test_random(40);
    compare_all();

    $display("ym_harq: failed UPDATING write while later blocks still read stored data");
    test_upd_err_late_reads(64'h100000, 8);
    test_upd_err_late_reads(64'h108000, 3);
    compare_all();

    $display("ym_harq: writes answered far faster than reads");
    u_mem.wr_lat_min = 1;
    u_mem.wr_lat_max = 2;
    set_latency(160, 200);
    test_chase(64'h110000, 384, 8, 1'b0, 1'b0);
    test_chase(64'h118000, 208, 4, 1'b1, 1'b1);
    test_random(12);
    u_mem.wr_lat_min = -1;
    u_mem.wr_lat_max = -1;
    set_latency(1, 40);
    compare_all();

    $display("ym_harq: stored map bits above the graph's columns");
    test_stray_map(64'h120000, 384, 4, 1'b1, 1'b0);
    test_stray_map(64'h128000, 100, 5, 1'b1, 1'b1);
    test_stray_map(64'h130000, 384, 3, 1'b0, 1'b0);
    compare_all();

    $display("ym_harq: partition releases in order with their cells");
    test_releases();
    compare_all();

    $display("ym_harq: soft reset with an outcome waiting");
    test_srst_held_outcome();
    compare_all();

    $display("ym_harq: %0d words checked, %0d outcomes, %0d releases, %0d map bursts, %0d split",
             words_checked, jobs_done, releases_seen, map_bursts_seen, map_splits_seen);
    if (errors != 0) $fatal(1, "ym_harq: %0d errors", errors);
    $display("PASS ym_harq");
    $finish;
  end

endmodule
