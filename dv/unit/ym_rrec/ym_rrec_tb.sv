// Rate-recovery unit testbench

module ym_rrec_tb;
  import ym_pkg::*;
  import ym_unit_vec_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned WATCHDOG = 400000;

  // One code block with its segments, expected header and drained words
  class block_c;
    int index;
    ym_cb_ctx_t ctx;
    logic [CB_COLS-1:0] rx_map;
    bit kfinal;
    int kern_cols;
    int kern_words;
    int kseg;
    int pause_after;
    int pause;
    bit early;
    ym_seg_t segs[$];
    ym_word_t words[$];
    longint kseg_edge;
    longint last_edge;
    int kern_drained;

    function new(int index);
      this.index = index;
      kseg_edge = -1;
      last_edge = -1;
      kern_drained = 0;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic cb_valid;
  logic cb_ready;
  ym_cb_ctx_t cb;
  logic seg_valid;
  logic seg_ready;
  ym_seg_t seg;
  logic blk_valid;
  logic blk_ready;
  ym_blk_t blk;
  logic word_valid;
  logic word_ready;
  ym_word_t word;

  always #1.5 clk = !clk;

  ym_rrec #(
    .Z_MAX(Z_MAX)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_clear(1'b0),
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

  block_c blocks[$];
  int errors;
  int stall_pct;
  longint cycle;
  int ctx_idx;
  int seg_blk;
  int seg_idx;
  int pause_left;
  int hdr_blk;
  int word_blk;
  int word_idx;
  int words_seen;
  int early_checked;
  int overlap_words;

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Read the vector file
  task automatic load_vectors(input string path);
    int fd;
    string kind;
    int n;
    block_c b;
    fd = open_vectors(path);
    while (next_record(
        fd, kind
    )) begin
      case (kind)
        "C": begin
          ym_cb_ctx_t c;
          int field[7];
          c = '0;
          b = new(blocks.size());
          n = $fscanf(fd, "%d %d %d %d %d %d %d", field[0], field[1], field[2], field[3], field[4],
                      field[5], field[6]);
          c.cb_idx = CB_IDX_W'(field[0]);
          c.bg2 = 1'(field[1]);
          c.zc = ZC_W'(field[2]);
          c.kprime = KP_W'(field[3]);
          c.ncb = NCB_W'(field[4]);
          c.k0 = NCB_W'(field[5]);
          c.e = E_W'(field[6]);
          c.num_cb = 1;
          c.cb_last = 1'b1;
          b.ctx = c;
          b.kern_cols = c.bg2 ? (BG2_INFO_COLS + 2) : (BG1_INFO_COLS + 2);
          blocks.push_back(b);
        end
        "X": begin
          int nwords;
          int kfinal;
          int early;
          logic [CB_COLS-1:0] rx_map;
          n = $fscanf(fd, "%h %d %d %d %d %d %d %d", rx_map, kfinal, nwords, b.kern_words, b.kseg,
                      b.pause_after, b.pause, early);
          b.rx_map = rx_map;
          b.kfinal = 1'(kfinal);
          b.early = 1'(early);
        end
        "S": begin
          ym_seg_t s;
          int first;
          int count;
          int last;
          logic [WORD_W-1:0] llr;
          n = $fscanf(fd, "%d %d %d %h", first, count, last, llr);
          s.llr = llr;
          s.e_index = E_W'(first);
          s.count = 7'(count);
          s.cb_last_seg = 1'(last);
          s.cb_idx = b.ctx.cb_idx;
          b.segs.push_back(s);
        end
        "W": begin
          ym_word_t w;
          int field[4];
          logic [WORD_W-1:0] data;
          n = $fscanf(fd, "%d %d %d %d %h", field[0], field[1], field[2], field[3], data);
          w.col = COL_W'(field[0]);
          w.word = WSEL_W'(field[1]);
          w.col_last = 1'(field[2]);
          w.blk_last = 1'(field[3]);
          w.data = data;
          b.words.push_back(w);
        end
        default: $fatal(1, "bad vector record %s", kind);
      endcase
    end
    $fclose(fd);
    $display("loaded %0d blocks", blocks.size());
  endtask

  // Context driver
  always @(posedge clk) begin
    if (!rst_n) begin
      cb_valid <= 1'b0;
      ctx_idx = 0;
    end else begin
      if (cb_valid && cb_ready) begin
        ctx_idx++;
        cb_valid <= 1'b0;
      end
      if ((!cb_valid || cb_ready) && ctx_idx < blocks.size() && !chance(stall_pct)) begin
        cb <= blocks[ctx_idx].ctx;
        cb_valid <= 1'b1;
      end
    end
  end

  // Segment driver; a block with a pause idles after the given segment
  always @(posedge clk) begin
    if (!rst_n) begin
      seg_valid <= 1'b0;
      seg_blk = 0;
      seg_idx = 0;
      pause_left = 0;
    end else begin
      if (seg_valid && seg_ready) begin
        block_c b;
        b = blocks[seg_blk];
        if (seg_idx == b.kseg) b.kseg_edge = cycle;
        if (seg_idx == b.segs.size() - 1) b.last_edge = cycle;

        // The kernel of a paused kernel-final block drains before the stream resumes
        if (b.early && seg_idx == b.kseg + 1) begin
          early_checked++;
          if (b.kern_drained != b.kern_words) begin
            fail($sformatf(
                 "block %0d: %0d of %0d kernel words drained before the stream resumed",
                 b.index,
                 b.kern_drained,
                 b.kern_words
                 ));
          end
        end
        if (seg_idx == b.pause_after) pause_left = b.pause;
        seg_idx++;
        if (seg_idx == b.segs.size()) begin
          seg_blk++;
          seg_idx = 0;
        end
        seg_valid <= 1'b0;
      end else if (pause_left > 0) begin
        pause_left--;
      end
      if ((!seg_valid || seg_ready) && seg_blk < blocks.size() && pause_left == 0 && !chance(stall_pct)) begin
        seg <= blocks[seg_blk].segs[seg_idx];
        seg_valid <= 1'b1;
      end
    end
  end

  // Sinks with random backpressure
  always @(posedge clk) begin
    blk_ready <= !chance(stall_pct);
    word_ready <= !chance(stall_pct);
  end

  // Scoreboard: values in order, and each word no earlier than the rule allows
  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_blk = 0;
      word_blk = 0;
      word_idx = 0;
    end else begin
      if (blk_valid && blk_ready) begin
        if (hdr_blk >= blocks.size()) begin
          fail("unexpected block header");
        end else begin
          block_c b;
          b = blocks[hdr_blk];
          if (blk.ctx !== b.ctx || blk.rx_map !== b.rx_map || blk.kernel_final !== b.kfinal) begin
            fail($sformatf(
                 "block %0d: rx_map %h kernel_final %0d, expected %h %0d",
                 b.index,
                 blk.rx_map,
                 blk.kernel_final,
                 b.rx_map,
                 b.kfinal
                 ));
          end
          hdr_blk++;
        end
      end

      if (word_valid && word_ready) begin
        if (word_blk >= blocks.size()) begin
          fail("unexpected drain word");
        end else begin
          block_c b;
          ym_word_t w;
          b = blocks[word_blk];
          w = b.words[word_idx];
          if (word !== w) begin
            fail($sformatf(
                 "block %0d word %0d (col %0d word %0d): got col %0d word %0d last %b%b",
                 b.index,
                 word_idx,
                 w.col,
                 w.word,
                 word.col,
                 word.word,
                 word.col_last,
                 word.blk_last
                 ));
          end
          if (word_blk >= hdr_blk) fail($sformatf("block %0d: word before its header", b.index));
          if (int'(word.col) < b.kern_cols && b.kfinal) begin
            if (b.kseg_edge < 0 || b.kseg_edge >= cycle) begin
              fail($sformatf(
                   "block %0d: kernel column %0d drained before its last kernel segment", b.index, word.col));
            end
            b.kern_drained++;
          end else if (b.last_edge < 0 || b.last_edge >= cycle) begin
            fail($sformatf("block %0d: column %0d drained before the last segment", b.index, word.col));
          end
          if (b.last_edge < 0) overlap_words++;
          words_seen++;
          word_idx++;
          if (word_idx == b.words.size()) begin
            word_blk++;
            word_idx = 0;
          end
        end
      end
      cycle <= cycle + 1;
    end
  end

  initial begin
    string path;
    if (!$value$plusargs("vec_dir=%s", path)) path = "build/unit/ym_rrec";
    errors = 0;
    cycle = 0;
    words_seen = 0;
    early_checked = 0;
    overlap_words = 0;
    stall_pct = 0;
    load_vectors({path, "/vectors.txt"});
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // The first blocks at full rate, the rest with backpressure
    $display("kernel-first blocks at full rate");
    wait (word_blk == 7);
    $display("kernel-first blocks done at cycle %0d", cycle);
    stall_pct = 20;
    wait (word_blk == blocks.size());
    repeat (20) @(posedge clk);
    if (blk_valid || word_valid) fail("drain output after the last block");
    if (early_checked == 0) fail("no kernel-first drain was checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d blocks, %0d words checked, %0d kernel-first pauses, %0d words drained during a fill",
             blocks.size(), words_seen, early_checked, overlap_words);
    $display("PASS ym_rrec");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: block %0d word %0d outstanding", word_blk, word_idx);
  end

endmodule
