// Ingress and rate-recovery unit testbench

module ym_ingress_tb;
  import ym_pkg::*;
  import ym_unit_vec_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned WATCHDOG = 400000;

  typedef struct {
    logic [TAG_W-1:0] tag;
    logic desc_err;
    logic [G_W-1:0] g;
    logic [3:0] qm;
    logic [CB_IDX_W-1:0] num_cb;
    logic [CB_IDX_W-1:0] num_lo;
    logic [E_W-1:0] e_lo;
    logic [E_W-1:0] e_hi;
    logic [7:0] scale;
    int epoch;
  } rec_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    logic last;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  typedef struct {
    logic [CB_IDX_W-1:0] cb_idx;
    logic [CB_COLS-1:0] rx_map;
    logic kfinal;
    int epoch;
  } blk_exp_t;

  typedef struct {
    ym_cb_ctx_t ctx;
    int epoch;
  } cb_exp_t;

  typedef struct {
    ym_word_t word;
    int epoch;
  } word_exp_t;

  typedef struct {
    ym_tb_done_t done;
    int epoch;
  } done_exp_t;

  // Soft reset after a given number of accepted beats
  typedef struct {
    longint at_beat;
    longint cut_end;
    int hold_records;
  } srst_t;

  // Point in the stream where later packets wait for earlier blocks to drain
  typedef struct {
    int at_beat;
    int words_left;
  } fence_t;

  localparam int unsigned FENCE_WAIT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst_quiesce = 1'b0;
  logic srst_clear = 1'b0;

  // Stream
  logic s_tvalid;
  logic s_tready;
  logic [AXI_DATA_W-1:0] s_tdata;
  logic [TAG_W-1:0] s_tuser;
  logic s_tlast;

  // Channels
  logic tb_ing_valid;
  logic tb_ing_ready;
  ym_tb_ctx_t tb_ing;
  logic seg_valid;
  logic seg_ready;
  ym_seg_t seg;
  logic done_valid;
  logic done_ready;
  ym_tb_done_t done;
  logic tag_drop;
  logic cb_valid;
  logic cb_ready;
  ym_cb_ctx_t cb;
  logic blk_valid;
  logic blk_ready;
  ym_blk_t blk;
  logic word_valid;
  logic word_ready;
  ym_word_t word;

  // Vectors
  rec_t rec_q[$];
  beat_t beat_q[$];
  cb_exp_t cb_q[$];
  blk_exp_t blk_q[$];
  word_exp_t word_q[$];
  done_exp_t done_q[$];
  srst_t srst_q[$];
  fence_t fence_q[$];
  int epoch;
  int load_epoch;
  logic quiesce_hold;
  longint beats_taken;
  longint hold_records_until;
  int srst_done;
  int exp_tag_drops;
  int tag_drops;
  int errors;
  int words_seen;
  int blks_seen;
  int dones_seen;
  int stall_pct;
  int beats_sent;
  longint cycle;
  longint tp_first;
  longint tp_last;
  int tp_blocks;

  always #1.5 clk = !clk;

  ym_ingress #(
    .Z_MAX(Z_MAX)
  ) u_ingress (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .i_s_axis_llr_tvalid(s_tvalid),
    .o_s_axis_llr_tready(s_tready),
    .i_s_axis_llr_tdata(s_tdata),
    .i_s_axis_llr_tuser(s_tuser),
    .i_s_axis_llr_tlast(s_tlast),
    .i_tb_ing_valid(tb_ing_valid),
    .o_tb_ing_ready(tb_ing_ready),
    .i_tb_ing(tb_ing),
    .o_seg_valid(seg_valid),
    .i_seg_ready(seg_ready),
    .o_seg(seg),
    .o_ing_done_valid(done_valid),
    .i_ing_done_ready(done_ready),
    .o_ing_done(done),
    .o_tag_drop(tag_drop)
  );

  ym_rrec #(
    .Z_MAX(Z_MAX)
  ) u_rrec (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_clear(srst_clear),
    .i_cb_rrec_valid(cb_valid),
    .o_cb_rrec_ready(cb_ready),
    .i_cb_rrec(cb),
    .i_seg_valid(seg_valid),
    .o_seg_ready(seg_ready),
    .i_seg(seg),
    .o_drain_blk_valid(blk_valid),
    .i_drain_blk_ready(blk_ready),
    .o_drain_blk(blk),
    .o_drain_word_valid(word_valid),
    .i_drain_word_ready(word_ready),
    .o_drain_word(word)
  );

  // Read the vector file
  task automatic load_vectors(input string path);
    int fd;
    string kind;
    int n;
    fd = open_vectors(path);
    while (next_record(
        fd, kind
    )) begin
      case (kind)
        "T": begin
          rec_t r;
          n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", r.tag, r.desc_err, r.g, r.qm, r.num_cb,
                      r.num_lo, r.e_lo, r.e_hi, r.scale);
          r.epoch = load_epoch;
          rec_q.push_back(r);
        end
        "P": begin
          int tag;
          int beats;
          n = $fscanf(fd, "%d %d", tag, beats);
          for (int i = 0; i < beats; i++) begin
            beat_t b;
            string d;
            n = $fscanf(fd, "%s %d %h", d, b.last, b.data);
            b.tag = TAG_W'(tag);
            beat_q.push_back(b);
          end
        end
        "C": begin
          ym_cb_ctx_t c;
          int cb_idx;
          int num_cb;
          int cb_last;
          int bg2;
          int zc;
          int kprime;
          int ncb;
          int k0;
          int e;

          // Scan into plain variables, because Verilator cannot scan into packed struct fields
          n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", cb_idx, num_cb, cb_last, bg2, zc, kprime,
                      ncb, k0, e);
          c = '0;
          c.cb_idx = CB_IDX_W'(cb_idx);
          c.num_cb = CB_IDX_W'(num_cb);
          c.cb_last = cb_last[0];
          c.bg2 = bg2[0];
          c.zc = ZC_W'(zc);
          c.kprime = KP_W'(kprime);
          c.ncb = NCB_W'(ncb);
          c.k0 = NCB_W'(k0);
          c.e = E_W'(e);
          cb_q.push_back('{ctx: c, epoch: load_epoch});
        end
        "X": begin
          blk_exp_t x;
          int nwords;
          n = $fscanf(fd, "%d %h %d %d", x.cb_idx, x.rx_map, x.kfinal, nwords);
          x.epoch = load_epoch;
          blk_q.push_back(x);
        end
        "W": begin
          ym_word_t w;
          int col;
          int word;
          int col_last;
          int blk_last;
          logic [WORD_W-1:0] data;
          n = $fscanf(fd, "%d %d %d %d %h", col, word, col_last, blk_last, data);
          w.col = COL_W'(col);
          w.word = WSEL_W'(word);
          w.col_last = col_last[0];
          w.blk_last = blk_last[0];
          w.data = data;
          word_q.push_back('{word: w, epoch: load_epoch});
        end
        "E": begin
          ym_tb_done_t d;
          int tag;
          int err;
          n = $fscanf(fd, "%d %d", tag, err);
          d = '0;
          d.tag = TAG_W'(tag);
          d.err = err[0];
          done_q.push_back('{done: d, epoch: load_epoch});
        end
        "R": begin
          srst_t r;
          n = $fscanf(fd, "%d %d %d", r.at_beat, r.cut_end, r.hold_records);
          srst_q.push_back(r);
          load_epoch++;
        end
        "Q": fence_q.push_back('{at_beat: beat_q.size(), words_left: word_q.size()});
        "Z": n = $fscanf(fd, "%d", exp_tag_drops);
        default: $fatal(1, "bad vector record %s", kind);
      endcase
    end
    $fclose(fd);

    // Turn the words loaded before each fence into the words still queued after it
    foreach (fence_q[i]) fence_q[i].words_left = word_q.size() - fence_q[i].words_left;
    $display("loaded %0d records, %0d beats, %0d contexts, %0d blocks, %0d words", rec_q.size(),
             beat_q.size(), cb_q.size(), blk_q.size(), word_q.size());
  endtask

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Drop what a soft reset ends; every queue is in epoch order
  function automatic void flush_records();
    while (rec_q.size() != 0 && rec_q[0].epoch < epoch) void'(rec_q.pop_front());
  endfunction

  // Transport-block record driver; a soft reset drops what was not taken
  always @(posedge clk) begin
    if (!rst_n) begin
      tb_ing_valid <= 1'b0;
      tb_ing <= '0;
    end else begin
      if (srst_clear) begin
        flush_records();
        tb_ing_valid <= 1'b0;
      end else if (tb_ing_valid && tb_ing_ready) begin
        void'(rec_q.pop_front());
        tb_ing_valid <= 1'b0;
      end
      if ((srst_clear || !tb_ing_valid || tb_ing_ready) && rec_q.size() != 0 && rec_q[0].epoch <= epoch && beats_taken >= hold_records_until &&
          (srst_clear || !chance(
              stall_pct
          ))) begin
        rec_t r;
        ym_tb_ctx_t t;
        r = rec_q[0];
        t = '0;
        t.job.tag = r.tag;
        t.job.g = r.g;
        t.job.qm = r.qm;
        t.job.llr_scale = r.scale;
        t.desc_err = r.desc_err;
        t.num_cb = r.num_cb;
        t.num_lo = r.num_lo;
        t.e_lo = r.e_lo;
        t.e_hi = r.e_hi;
        tb_ing <= t;
        tb_ing_valid <= 1'b1;
      end
    end
  end

  // Hold the stream at a fence until the blocks before it have drained
  task automatic wait_fence();
    fence_t f;
    int waited;
    if (fence_q.size() == 0 || fence_q[0].at_beat != beats_sent) return;
    f = fence_q.pop_front();
    s_tvalid <= 1'b0;
    waited = 0;
    while (word_q.size() > f.words_left && waited < FENCE_WAIT) begin
      @(posedge clk);
      waited++;
    end
    if (word_q.size() > f.words_left) begin
      $error("fence at beat %0d: %0d words still queued after %0d cycles without input", beats_sent,
             word_q.size() - f.words_left, FENCE_WAIT);
      errors++;
    end else begin
      $display("fence at beat %0d: blocks drained without further input after %0d cycles", beats_sent,
               waited);
    end
  endtask

  // Demapper stream
  initial begin
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tuser = '0;
    s_tlast = 1'b0;
    wait (rst_n);
    @(posedge clk);
    while (beat_q.size() != 0) begin
      beat_t b;

      wait_fence();
      b = beat_q.pop_front();
      beats_sent++;
      while (chance(
          stall_pct
      )) begin
        s_tvalid <= 1'b0;
        @(posedge clk);
      end
      s_tvalid <= 1'b1;
      s_tdata <= b.data;
      s_tuser <= b.tag;
      s_tlast <= b.last;
      do @(posedge clk); while (!s_tready);
    end
    s_tvalid <= 1'b0;
    wait_fence();
  end

  // Code-block context driver
  always @(posedge clk) begin
    if (!rst_n) begin
      cb_valid <= 1'b0;
      cb <= '0;
    end else begin
      if (srst_clear) begin
        while (cb_q.size() != 0 && cb_q[0].epoch < epoch) void'(cb_q.pop_front());
        cb_valid <= 1'b0;
      end else if (cb_valid && cb_ready) begin
        void'(cb_q.pop_front());
        cb_valid <= 1'b0;
      end
      if ((srst_clear || !cb_valid || cb_ready) && (srst_clear || !quiesce_hold) && cb_q.size() != 0 &&
          cb_q[0].epoch <= epoch && !chance(
              stall_pct
          )) begin
        cb <= cb_q[0].ctx;
        cb_valid <= 1'b1;
      end
    end
  end

  // Sinks with random backpressure
  always @(posedge clk) begin
    blk_ready <= !chance(stall_pct);
    word_ready <= !chance(stall_pct);
    done_ready <= !chance(stall_pct);
  end

  // Scoreboard
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (tag_drop) tag_drops <= tag_drops + 1;
      if (s_tvalid && s_tready) beats_taken <= beats_taken + 1;

      if (blk_valid && blk_ready) begin
        blk_exp_t x;
        if (blk_q.size() == 0) begin
          $error("unexpected drain block");
          errors++;
        end else begin
          x = blk_q.pop_front();
          if (blk.ctx.cb_idx != x.cb_idx || blk.rx_map != x.rx_map || blk.kernel_final != x.kfinal) begin
            $error("block %0d: rx_map %h kernel_final %0d, expected %h %0d", x.cb_idx, blk.rx_map,
                   blk.kernel_final, x.rx_map, x.kfinal);
            errors++;
          end
        end
        if (blks_seen == 0) tp_first <= cycle;
        blks_seen <= blks_seen + 1;
      end

      if (word_valid && word_ready) begin
        ym_word_t w;
        if (word_q.size() == 0) begin
          $error("unexpected drain word");
          errors++;
        end else begin
          w = word_q[0].word;
          void'(word_q.pop_front());
          if (word !== w) begin
            $error("word %0d (col %0d word %0d): got col %0d word %0d last %b%b data %h, expected %h",
                   words_seen, w.col, w.word, word.col, word.word, word.col_last, word.blk_last, word.data,
                   w.data);
            errors++;
          end
        end
        if (word.blk_last) begin
          tp_blocks <= tp_blocks + 1;
          if (tp_blocks == 7) tp_last <= cycle;
        end
        words_seen <= words_seen + 1;
      end

      if (done_valid && done_ready) begin
        ym_tb_done_t d;
        if (done_q.size() == 0) begin
          $error("unexpected ing_done");
          errors++;
        end else begin
          d = done_q[0].done;
          void'(done_q.pop_front());
          if (done.tag != d.tag || done.err != d.err) begin
            $error("ing_done tag %h err %0d, expected %h %0d", done.tag, done.err, d.tag, d.err);
            errors++;
          end
        end
        dones_seen <= dones_seen + 1;
        $display("transport block %0d done (tag %h err %0d) at cycle %0d", dones_seen, done.tag, done.err,
                 cycle);
      end

      // Outcomes of the jobs a soft reset cuts are never seen
      if (srst_clear) begin
        while (blk_q.size() != 0 && blk_q[0].epoch < epoch) void'(blk_q.pop_front());
        while (word_q.size() != 0 && word_q[0].epoch < epoch) void'(word_q.pop_front());
        while (done_q.size() != 0 && done_q[0].epoch < epoch) void'(done_q.pop_front());
      end

      if (errors > 20) $fatal(1, "too many errors");
    end
  end

  // Soft-reset sequencer: quiesce right after the given beat, clear for one cycle
  typedef enum int {
    SR_IDLE,
    SR_QUIESCE,
    SR_CLEAR,
    SR_FIRST,
    SR_DROP
  } sr_state_t;

  sr_state_t sr_state;
  int sr_wait;
  srst_t sr_cur;

  always @(posedge clk) begin
    if (!rst_n) begin
      sr_state <= SR_IDLE;
      srst_quiesce <= 1'b0;
      srst_clear <= 1'b0;
      quiesce_hold <= 1'b0;
    end else begin
      case (sr_state)
        SR_IDLE: begin
          if (srst_q.size() != 0 && beats_taken + longint'(s_tvalid && s_tready) >= srst_q[0].at_beat) begin
            sr_cur = srst_q.pop_front();
            srst_quiesce <= 1'b1;
            quiesce_hold <= 1'b1;
            sr_wait = $urandom_range(2, 24);
            sr_state <= SR_QUIESCE;
            $display("soft reset after beat %0d at cycle %0d", beats_taken + 1, cycle);
          end
        end
        SR_QUIESCE: begin
          if (sr_wait == 0) begin
            srst_clear <= 1'b1;
            epoch++;
            hold_records_until = (sr_cur.hold_records != 0) ? sr_cur.cut_end : 0;
            sr_state <= SR_CLEAR;
          end else begin
            sr_wait--;
          end
        end
        SR_CLEAR: begin
          srst_clear <= 1'b0;
          srst_quiesce <= 1'b0;
          quiesce_hold <= 1'b0;
          sr_state <= SR_FIRST;
        end
        SR_FIRST: begin
          // The first cycle after the clear serves the stream and the record port
          if (s_tvalid && !s_tready && beats_taken < sr_cur.cut_end) begin
            $error("beat of the cut packet not taken in the first cycle after the soft reset");
            errors++;
          end
          if (tb_ing_valid && !tb_ing_ready) begin
            $error("record not taken in the first cycle after the soft reset");
            errors++;
          end
          sr_wait = 5000;
          sr_state <= SR_DROP;
        end
        default: begin
          if (beats_taken >= sr_cur.cut_end) begin
            hold_records_until = 0;
            srst_done++;
            sr_state <= SR_IDLE;
          end else if (sr_wait == 0) begin
            $error("cut packet not dropped without a record (%0d of %0d beats)", beats_taken, sr_cur.cut_end);
            errors++;
            hold_records_until = 0;
            srst_done++;
            sr_state <= SR_IDLE;
          end else begin
            sr_wait--;
          end
        end
      endcase

      // Nothing is accepted while the soft reset runs
      if ((srst_quiesce || srst_clear) && s_tvalid && s_tready) begin
        $error("beat accepted during the soft reset");
        errors++;
      end
      if ((srst_quiesce || srst_clear) && tb_ing_valid && tb_ing_ready) begin
        $error("record accepted during the soft reset");
        errors++;
      end
    end
  end

  initial begin
    string path;
    if (!$value$plusargs("vec_dir=%s", path)) path = "build/unit/ym_ingress";
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    errors = 0;
    cycle = 0;
    words_seen = 0;
    blks_seen = 0;
    dones_seen = 0;
    tag_drops = 0;
    tp_blocks = 0;
    epoch = 0;
    load_epoch = 0;
    beats_taken = 0;
    hold_records_until = 0;
    srst_done = 0;
    beats_sent = 0;
    load_vectors({path, "/vectors.txt"});
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Full rate first for the throughput job, then random backpressure
    wait (tp_blocks == 8);
    $display("throughput job: %0d cycles for 8 blocks, %0d per block", tp_last - tp_first,
             (tp_last - tp_first) / 8);
    stall_pct = 30;
    wait (word_q.size() == 0 && done_q.size() == 0 && blk_q.size() == 0 && srst_q.size() == 0 &&
          beat_q.size() == 0 && sr_state == SR_IDLE);
    repeat (20) @(posedge clk);
    if (tag_drops != exp_tag_drops) begin
      $error("tag drops %0d, expected %0d", tag_drops, exp_tag_drops);
      errors++;
    end
    if (srst_done != load_epoch) begin
      $error("%0d of %0d soft resets ran", srst_done, load_epoch);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d soft resets", srst_done);
    $display("%0d words, %0d blocks, %0d transport blocks checked", words_seen, blks_seen, dones_seen);
    $display("PASS ym_ingress");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d words and %0d dones outstanding", word_q.size(), done_q.size());
  end

endmodule
