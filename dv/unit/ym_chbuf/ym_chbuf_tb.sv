// Channel-buffer unit testbench

module ym_chbuf_tb;
  import ym_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned COL_BITS = Z_MAX * CH_W;
  localparam int unsigned LANES = WORD_POS;
  localparam int unsigned WATCHDOG = 300000;

  // One code block as the HARQ unit hands it over, with its expected columns
  class block_c;
    int index;
    int epoch;
    ym_blk_t blk;
    logic [CB_COLS-1:0] cols;
    logic [EXT_ROWS-1:0] active_ext;
    logic [COL_BITS-1:0] exp_col[CB_COLS];
    ym_word_t words[$];
    int kern_cols;
    int kern_words;
    bit kern_done;
    bit loaded;
    longint load_end;
    int gap;
    bit expect_early;
    bit early_release;
    int side;
    bit released;
    longint rel_edge;

    function new(int index, int epoch, bit bg2, int zc, int fillers, int map_mode);
      int ncols;
      int nw;
      int fs;
      int fe;
      logic [CB_COLS-1:0] rx;
      logic [$bits(ym_cb_ctx_t)-1:0] ctx_bits;

      this.index = index;
      this.epoch = epoch;
      ncols = bg2 ? (BG2_COLS - 2) : (BG1_COLS - 2);
      kern_cols = bg2 ? (BG2_INFO_COLS + 2) : (BG1_INFO_COLS + 2);
      nw = (zc + LANES - 1) / LANES;

      // Random context with the fields the buffer uses set
      for (int b = 0; b < $bits(ctx_bits); b += 32) ctx_bits[b+:32] = $urandom();
      blk.ctx = ctx_bits;
      blk.ctx.bg2 = bg2;
      blk.ctx.zc = ZC_W'(zc);
      blk.ctx.kprime = KP_W'((bg2 ? BG2_INFO_COLS : BG1_INFO_COLS) * zc - fillers);
      blk.kernel_final = 1'($urandom_range(1));
      load_end = -1;
      side = -1;
      released = 1'b0;
      rel_edge = -1;

      // Stored or received columns
      rx = '0;
      case (map_mode)
        0: rx = '0;
        1: rx = '1;
        2: begin
          int last;
          last = $urandom_range(ncols - 1);
          for (int c = 0; c <= last; c++) rx[c] = 1'b1;
        end
        default: begin
          for (int c = 0; c < ncols; c++) rx[c] = ($urandom_range(99) < 40);
        end
      endcase
      for (int c = ncols; c < CB_COLS; c++) rx[c] = 1'b0;
      blk.rx_map = rx;
      cols = rx;
      for (int c = 0; c < kern_cols; c++) cols[c] = 1'b1;

      // Active extension rows follow their extension column
      for (int r = 0; r < EXT_ROWS; r++) begin
        active_ext[r] = (kern_cols + r < ncols) ? rx[kern_cols+r] : 1'b0;
      end

      // Words and expected channel values
      fs = int'(blk.ctx.kprime) - 2 * zc;
      fe = (bg2 ? (BG2_INFO_COLS - 2) : (BG1_INFO_COLS - 2)) * zc;
      for (int c = 0; c < CB_COLS; c++) begin
        exp_col[c] = '0;
        if (!cols[c]) continue;
        for (int w = 0; w < nw; w++) begin
          ym_word_t word;
          word.col = COL_W'(c);
          word.word = WSEL_W'(w);
          word.col_last = (w == nw - 1);
          word.blk_last = 1'b0;
          for (int l = 0; l < LANES; l++) begin
            logic signed [LLR_W-1:0] value;
            int offset;
            int pos;
            offset = w * LANES + l;
            pos = c * zc + offset;
            value = rand_llr();
            word.data[l*LLR_W+:LLR_W] = value;
            if (offset < zc) begin
              if (pos >= fs && pos < fe) exp_col[c][offset*CH_W+:CH_W] = CH_W'(CH_MAX);
              else exp_col[c][offset*CH_W+:CH_W] = ch_model(value);
            end
          end
          words.push_back(word);
        end
      end
      words[words.size()-1].blk_last = 1'b1;
      kern_words = kern_cols * nw;
    endfunction
  endclass

  // Random 8-bit value, weighted toward the clamp edges and zero
  function automatic logic signed [LLR_W-1:0] rand_llr();
    case ($urandom_range(
        5
    ))
      0: return LLR_W'($urandom_range(255));
      1: return LLR_W'(int'($urandom_range(80)) - 40);
      2: begin
        case ($urandom_range(8))
          0: return 8'sd31;
          1: return -8'sd31;
          2: return 8'sd32;
          3: return -8'sd32;
          4: return 8'sd30;
          5: return -8'sd30;
          6: return 8'sd127;
          7: return -8'sd127;
          default: return -8'sd128;
        endcase
      end
      3: return '0;
      default: return LLR_W'(int'($urandom_range(254)) - 127);
    endcase
  endfunction

  function automatic logic [CH_W-1:0] ch_model(input logic signed [LLR_W-1:0] value);
    if (value > 31) return CH_W'(31);
    if (value < -31) return CH_W'(-31);
    return value[CH_W-1:0];
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst_clear = 1'b0;

  logic ch_blk_valid;
  logic ch_blk_ready;
  ym_blk_t ch_blk;
  logic ch_word_valid;
  logic ch_word_ready;
  ym_word_t ch_word;
  logic dec_blk_valid;
  logic dec_blk_ready;
  ym_dec_blk_t dec_blk;
  logic rd0_en;
  logic rd0_side;
  logic [COL_W-1:0] rd0_col;
  logic [COL_BITS-1:0] rd0_data;
  logic rd1_en;
  logic rd1_side;
  logic [COL_W-1:0] rd1_col;
  logic [COL_BITS-1:0] rd1_data;
  logic dec_release;
  logic dec_release_side;
  logic [1:0] side_complete;

  always #1.5 clk = !clk;

  ym_chbuf #(
    .Z_MAX(Z_MAX)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_clear(srst_clear),
    .i_ch_blk_valid(ch_blk_valid),
    .o_ch_blk_ready(ch_blk_ready),
    .i_ch_blk(ch_blk),
    .i_ch_word_valid(ch_word_valid),
    .o_ch_word_ready(ch_word_ready),
    .i_ch_word(ch_word),
    .o_dec_blk_valid(dec_blk_valid),
    .i_dec_blk_ready(dec_blk_ready),
    .o_dec_blk(dec_blk),
    .i_ch_rd0_en(rd0_en),
    .i_ch_rd0_side(rd0_side),
    .i_ch_rd0_col(rd0_col),
    .o_ch_rd0_data(rd0_data),
    .i_ch_rd1_en(rd1_en),
    .i_ch_rd1_side(rd1_side),
    .i_ch_rd1_col(rd1_col),
    .o_ch_rd1_data(rd1_data),
    .i_dec_release(dec_release),
    .i_dec_release_side(dec_release_side),
    .o_side_complete(side_complete)
  );

  // Test state
  block_c hdr_q[$];
  block_c word_q[$];
  block_c exp_q[$];
  int epoch;
  int errors;
  int blocks_made;
  int blocks_checked;
  int cols_checked;
  int stall_pct;
  int dec_stall_pct;
  int accept_stall_pct;
  int hold_min;
  int hold_max;
  bit quiesce;
  longint cycle;
  int both_held_stalls;
  int word_idx;
  int gap_left;
  int gap_pct;
  int early_release_pct;
  int kernel_offers;
  int early_releases;
  int complete_checks;
  bit srst_on_kernel_offer;
  bit srst_request;

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Queue one block for the loader and the decoder model
  task automatic add_block(bit bg2, int zc, int fillers, int map_mode);
    block_c b;
    b = new(blocks_made, epoch, bg2, zc, fillers, map_mode);
    blocks_made++;
    b.gap = chance(gap_pct) ? $urandom_range(20, 200) : 0;
    b.early_release = b.blk.kernel_final && chance(early_release_pct);
    hdr_q.push_back(b);
    word_q.push_back(b);
    exp_q.push_back(b);
  endtask

  task automatic add_random_block();
    int zc;
    int a;
    bit bg2;
    int room;
    a = $urandom_range(7);
    zc = (a == 0) ? 2 : (a == 1) ? 3 : (a == 2) ? 5 : (a == 3) ? 7 : (a == 4) ? 9 : (a == 5) ? 11 :
         (a == 6) ? 13 : 15;
    while (zc * 2 <= Z_MAX && chance(75)) zc *= 2;
    bg2 = 1'($urandom_range(1));
    room = (bg2 ? (BG2_INFO_COLS - 2) : (BG1_INFO_COLS - 2)) * zc - 1;
    add_block(bg2, zc, chance(25) ? 0 : $urandom_range(room), $urandom_range(3));
  endtask

  // A kernel-final block with extension columns and a pause after its kernel,
  // taken by an idle decoder
  task automatic add_early_block(bit early_release);
    block_c b;
    b = new(blocks_made, epoch, 1'($urandom_range(1)), Z_MAX, $urandom_range(300), 1);
    blocks_made++;
    b.blk.kernel_final = 1'b1;
    b.gap = $urandom_range(60, 200);
    b.expect_early = 1'b1;
    b.early_release = early_release;
    hdr_q.push_back(b);
    word_q.push_back(b);
    exp_q.push_back(b);
  endtask

  // Drop everything of the epoch that a soft reset ends
  function automatic void flush_old(ref block_c q[$]);
    block_c keep[$];
    foreach (q[i]) if (q[i].epoch == epoch) keep.push_back(q[i]);
    q = keep;
  endfunction

  // Block in each side and the side the next block loads into
  block_c side_blk[2];
  int next_load_side;

  // Check that a side takes a new block only after the last one was loaded and
  // released, in the cycle after the later of the two took effect at the earliest
  task automatic check_intake(block_c b);
    block_c prev;
    longint free_edge;
    b.side = next_load_side;
    prev = side_blk[b.side];
    if (prev != null) begin
      if (!prev.loaded || !prev.released) begin
        fail($sformatf(
             "block %0d loads into side %0d before block %0d was loaded and released",
             b.index,
             b.side,
             prev.index
             ));
      end else begin
        free_edge = (prev.load_end > prev.rel_edge) ? prev.load_end : prev.rel_edge;
        if (cycle < free_edge + 2) begin
          fail($sformatf(
               "block %0d loads into side %0d at cycle %0d, before it was freed", b.index, b.side, cycle));
        end
      end
    end
    side_blk[b.side] = b;
    next_load_side = 1 - next_load_side;
  endtask

  // Block header driver
  always @(posedge clk) begin
    if (!rst_n) begin
      ch_blk_valid <= 1'b0;
      side_blk = '{null, null};
      next_load_side = 0;
    end else begin
      if (srst_clear) begin
        flush_old(hdr_q);
        ch_blk_valid <= 1'b0;
        side_blk = '{null, null};
        next_load_side = 0;
      end else if (ch_blk_valid && ch_blk_ready) begin
        check_intake(hdr_q.pop_front());
        ch_blk_valid <= 1'b0;
      end
      if ((srst_clear || !ch_blk_valid || ch_blk_ready) && hdr_q.size() != 0 && !quiesce && !chance(
              stall_pct
          )) begin
        ch_blk <= hdr_q[0].blk;
        ch_blk_valid <= 1'b1;
      end
    end
  end

  // Word driver, independent of the header channel. A block with a gap pauses
  // after its last kernel column, as the drain of a kernel-final block does.
  always @(posedge clk) begin
    if (!rst_n) begin
      ch_word_valid <= 1'b0;
      word_idx = 0;
      gap_left = 0;
    end else begin
      if (srst_clear) begin
        flush_old(word_q);
        word_idx = 0;
        gap_left = 0;
        ch_word_valid <= 1'b0;
      end else if (ch_word_valid && ch_word_ready) begin
        word_idx++;
        if (word_idx == word_q[0].kern_words) begin
          word_q[0].kern_done = 1'b1;
          if (word_idx < word_q[0].words.size()) gap_left = word_q[0].gap;
        end
        if (word_idx == word_q[0].words.size()) begin
          word_q[0].loaded = 1'b1;
          word_q[0].load_end = cycle;
          void'(word_q.pop_front());
          word_idx = 0;
        end
        ch_word_valid <= 1'b0;
      end else if (gap_left > 0) begin
        gap_left--;
      end
      if ((srst_clear || !ch_word_valid || ch_word_ready) && word_q.size() != 0 && !quiesce &&
          gap_left == 0 && !chance(
              stall_pct
          )) begin
        ch_word <= word_q[0].words[word_idx];
        ch_word_valid <= 1'b1;
      end
    end
  end

  // Decoder model: takes up to two sides, reads every kernel column twice at
  // once and every extension column twice once its side is complete, holds the
  // side and releases it. A block that passes in its pre-iteration is released
  // after its kernel reads, whether its load has ended or not.
  block_c held_blk[2];
  bit held[2];
  int kq[2][$];
  int eq[2][$];
  int hold_left[2];
  bit chk0_v[2];
  bit chk1_v[2];
  logic [COL_BITS-1:0] chk0_exp[2];
  logic [COL_BITS-1:0] chk1_exp[2];
  int chk0_col[2];
  int chk1_col[2];

  task automatic shuffle_into(ref int q[$], input int lo, input int hi, input logic [CB_COLS-1:0] cols);
    int list[$];
    for (int pass = 0; pass < 2; pass++) begin
      for (int c = lo; c < hi; c++) if (cols[c]) list.push_back(c);
    end
    list.shuffle();
    q = list;
  endtask

  // A side is complete from the second cycle after its last word was taken
  // until the release of a complete side takes effect
  function automatic bit complete_expected(int s);
    block_c b;
    b = side_blk[s];
    if (b == null || !b.loaded || cycle < b.load_end + 2) return 1'b0;
    if (b.released && cycle > b.rel_edge + 1) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit loaded_before(block_c b);
    return b.loaded && b.load_end < cycle;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || srst_clear) begin
      dec_blk_ready <= 1'b0;
      rd0_en <= 1'b0;
      rd1_en <= 1'b0;
      rd0_side <= 1'b0;
      rd1_side <= 1'b0;
      rd0_col <= '0;
      rd1_col <= '0;
      dec_release <= 1'b0;
      dec_release_side <= 1'b0;
      held = '{1'b0, 1'b0};
      chk0_v = '{1'b0, 1'b0};
      chk1_v = '{1'b0, 1'b0};
      if (srst_clear) flush_old(exp_q);
    end else begin
      int held_count;
      int first;

      // A decoder that holds both sides, both loaded, blocks the loader
      if (held[0] && held[1]) begin
        if (dec_blk_valid) fail("side offered while the decoder holds both");
        if (loaded_before(held_blk[0]) && loaded_before(held_blk[1])) begin
          if (ch_word_valid && ch_word_ready) fail("word accepted while the decoder holds both sides");
          if (ch_blk_valid && ch_blk_ready) fail("block accepted while the decoder holds both sides");
          if (ch_blk_valid) both_held_stalls++;
        end
      end

      // Complete flags
      for (int s = 0; s < 2; s++) begin
        if (side_complete[s] !== complete_expected(s)) begin
          fail($sformatf(
               "side %0d: complete flag %b at cycle %0d, expected %b",
               s,
               side_complete[s],
               cycle,
               complete_expected(
                   s
               )
               ));
        end
      end
      complete_checks++;

      // Check read data one cycle after the enable
      if (chk0_v[1] && rd0_data !== chk0_exp[1]) begin
        fail($sformatf("kernel port: column %0d differs from the model", chk0_col[1]));
      end
      if (chk1_v[1] && rd1_data !== chk1_exp[1]) begin
        fail($sformatf("extension port: column %0d differs from the model", chk1_col[1]));
      end
      cols_checked += int'(chk0_v[1]) + int'(chk1_v[1]);
      chk0_v[1] = chk0_v[0];
      chk0_exp[1] = chk0_exp[0];
      chk0_col[1] = chk0_col[0];
      chk1_v[1] = chk1_v[0];
      chk1_exp[1] = chk1_exp[0];
      chk1_col[1] = chk1_col[0];
      chk0_v[0] = 1'b0;
      chk1_v[0] = 1'b0;

      // Hand-over of a side, kernel-only for a kernel-final block
      if (dec_blk_valid && dec_blk_ready) begin
        block_c b;
        int s;
        s = int'(dec_blk.side);
        if (exp_q.size() == 0) begin
          fail("side handed over with no block expected");
        end else begin
          b = exp_q.pop_front();
          if (s != b.side)
            fail($sformatf("block %0d handed over on side %0d, loaded into %0d", b.index, s, b.side));
          if (!loaded_before(b)) begin
            if (!b.blk.kernel_final) begin
              fail($sformatf("block %0d handed over before its last word", b.index));
            end else if (!b.kern_done) begin
              fail($sformatf("block %0d handed over before its kernel columns", b.index));
            end else begin
              kernel_offers++;
            end
          end else if (b.expect_early) begin
            fail($sformatf("kernel-final block %0d not offered before its load ended", b.index));
          end
          if (held[s]) fail($sformatf("side %0d handed over while the decoder holds it", s));
          if (dec_blk.ctx !== b.blk.ctx) fail($sformatf("block %0d: context differs", b.index));
          if (dec_blk.active_ext !== b.active_ext) begin
            fail($sformatf("block %0d: active_ext %h, expected %h", b.index, dec_blk.active_ext, b.active_ext
                 ));
          end
          if (dec_blk.kernel_final !== b.blk.kernel_final) begin
            fail($sformatf("block %0d: kernel_final differs", b.index));
          end
          held[s] = 1'b1;
          held_blk[s] = b;
          shuffle_into(kq[s], 0, b.kern_cols, b.cols);
          shuffle_into(eq[s], b.kern_cols, CB_COLS, b.cols);
          if (b.early_release) eq[s].delete();
          hold_left[s] = $urandom_range(hold_min, hold_max);
        end
      end

      // Issue reads, at most one per port, from any side held. The extension
      // port waits for the side to be complete.
      dec_release <= 1'b0;
      rd0_en <= 1'b0;
      rd1_en <= 1'b0;
      first = int'($urandom_range(1));
      for (int k = 0; k < 2; k++) begin
        int s;
        s = k ^ first;
        if (!held[s]) continue;
        if (!chk0_v[0] && kq[s].size() != 0 && !chance(dec_stall_pct)) begin
          int c;
          c = kq[s].pop_front();
          rd0_en <= 1'b1;
          rd0_side <= 1'(s);
          rd0_col <= COL_W'(c);
          chk0_v[0] = 1'b1;
          chk0_exp[0] = held_blk[s].exp_col[c];
          chk0_col[0] = c;
        end
        if (!chk1_v[0] && eq[s].size() != 0 && side_complete[s] && !chance(dec_stall_pct)) begin
          int c;
          c = eq[s].pop_front();
          rd1_en <= 1'b1;
          rd1_side <= 1'(s);
          rd1_col <= COL_W'(c);
          chk1_v[0] = 1'b1;
          chk1_exp[0] = held_blk[s].exp_col[c];
          chk1_col[0] = c;
        end
      end

      // Release a side once its reads are issued and its hold time is over
      for (int s = 0; s < 2; s++) begin
        if (held[s] && kq[s].size() == 0 && eq[s].size() == 0) begin
          if (hold_left[s] > 0) begin
            hold_left[s]--;
          end else if (!dec_release) begin
            dec_release <= 1'b1;
            dec_release_side <= 1'(s);
            held[s] = 1'b0;
            held_blk[s].released = 1'b1;
            held_blk[s].rel_edge = cycle;
            if (!held_blk[s].loaded) early_releases++;
            blocks_checked++;
            break;
          end
        end
      end

      held_count = int'(held[0]) + int'(held[1]);
      dec_blk_ready <= (held_count < 2) ? !chance(accept_stall_pct) : chance(50);
    end
  end

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  // Wait until every queued block has been read and released
  task automatic drain_all();
    while (exp_q.size() != 0 || held[0] || held[1]) @(posedge clk);
  endtask

  // Quiesce, clear for one cycle and queue new blocks, so that the first is
  // offered in the first cycle after the clear
  task automatic soft_reset();
    quiesce <= 1'b1;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    srst_clear <= 1'b1;
    quiesce <= 1'b0;
    epoch++;
    stall_pct = 0;
    add_block(1'($urandom_range(1)), Z_MAX, $urandom_range(300), 1);
    add_random_block();
    add_random_block();
    @(posedge clk);
    srst_clear <= 1'b0;
    @(posedge clk);
    if (!ch_blk_valid || !ch_blk_ready)
      fail("block header not taken in the first cycle after the soft reset");
  endtask

  // True while the decoder holds a side whose block is still loading
  function automatic bit kernel_only_held();
    for (int s = 0; s < 2; s++) begin
      if (held[s] && !held_blk[s].loaded) return 1'b1;
    end
    return 1'b0;
  endfunction

  // True while a side released by the decoder is still loading
  function automatic bit released_loading();
    for (int s = 0; s < 2; s++) begin
      if (side_blk[s] != null && side_blk[s].released && !side_blk[s].loaded) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    errors = 0;
    blocks_made = 0;
    blocks_checked = 0;
    cols_checked = 0;
    both_held_stalls = 0;
    kernel_offers = 0;
    early_releases = 0;
    complete_checks = 0;
    gap_pct = 0;
    early_release_pct = 0;
    cycle = 0;
    epoch = 0;
    quiesce = 1'b0;
    stall_pct = 0;
    dec_stall_pct = 0;
    accept_stall_pct = 0;
    hold_min = 0;
    hold_max = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Lifting sizes 2, 15, 208 and the largest with both graphs, at full rate
    $display("phase 1: directed lifting sizes, full rate");
    add_block(1'b0, 2, 0, 1);
    add_block(1'b1, 2, 5, 1);
    add_block(1'b0, 15, 37, 3);
    add_block(1'b1, 15, 0, 0);
    add_block(1'b0, 208, 208 * 3 + 17, 2);
    add_block(1'b1, 208, 64, 1);
    add_block(1'b0, Z_MAX, 1, 1);
    add_block(1'b1, Z_MAX, 8 * Z_MAX - 1, 3);
    add_block(1'b0, Z_MAX, 0, 0);
    add_block(1'b1, 64, 100, 1);
    add_block(1'b0, 65, 64, 2);
    drain_all();
    $display("phase 1 done at cycle %0d, %0d blocks", cycle, blocks_checked);

    // Random sizes with backpressure on both sides, pauses after the kernel
    // and releases in the pre-iteration
    $display("phase 2: random blocks, random stalls");
    stall_pct = 30;
    dec_stall_pct = 30;
    accept_stall_pct = 30;
    hold_max = 20;
    gap_pct = 40;
    early_release_pct = 40;
    for (int i = 0; i < 24; i++) add_random_block();
    drain_all();
    $display("phase 2 done at cycle %0d, %0d blocks", cycle, blocks_checked);

    // A slow decoder holds both sides while blocks wait upstream
    $display("phase 3: decoder holds both sides");
    gap_pct = 0;
    early_release_pct = 0;
    stall_pct = 10;
    dec_stall_pct = 0;
    hold_min = 150;
    hold_max = 300;
    for (int i = 0; i < 6; i++) add_random_block();
    drain_all();
    if (both_held_stalls == 0) fail("the loader never waited on a decoder holding both sides");
    $display("phase 3 done at cycle %0d, loader waited %0d cycles", cycle, both_held_stalls);

    // A decoder slow to take a loaded side leaves both sides full
    $display("phase 4: decoder slow to take a side");
    hold_min = 0;
    hold_max = 0;
    accept_stall_pct = 98;
    for (int i = 0; i < 6; i++) add_random_block();
    drain_all();
    $display("phase 4 done at cycle %0d", cycle);

    // Soft reset in mid-load while the decoder holds a side
    for (int round = 0; round < 3; round++) begin
      int cut;
      $display("phase 5.%0d: soft reset in mid-load", round);
      stall_pct = 20;
      dec_stall_pct = 20;
      accept_stall_pct = 20;
      hold_min = 0;
      hold_max = 400;
      for (int i = 0; i < 4; i++) add_random_block();
      cut = $urandom_range(50, 700);
      repeat (cut) @(posedge clk);
      soft_reset();
      stall_pct = 20;
      drain_all();
      $display("phase 5.%0d done at cycle %0d", round, cycle);
    end

    // Kernel-final blocks paused after their kernel: each is handed over
    // before its load ends and decoded while it loads
    $display("phase 6: kernel-only hand-over, decode while loading");
    stall_pct = 10;
    dec_stall_pct = 0;
    accept_stall_pct = 0;
    hold_min = 0;
    hold_max = 10;
    for (int i = 0; i < 6; i++) begin
      int offers;
      offers = kernel_offers;
      add_early_block(1'b0);
      drain_all();
      if (kernel_offers != offers + 1) fail("kernel-final block not handed over while loading");
    end
    $display("phase 6 done at cycle %0d, %0d kernel-only hand-overs", cycle, kernel_offers);

    // Release in the pre-iteration while the side loads; the side is freed at
    // the load end and the blocks behind it wait for that
    $display("phase 7: release while loading");
    for (int i = 0; i < 6; i++) begin
      int released;
      released = early_releases;
      add_early_block(1'b1);
      add_random_block();
      add_random_block();
      drain_all();
      if (early_releases == released) fail("side not released while loading");
    end
    $display("phase 7 done at cycle %0d, %0d releases while loading", cycle, early_releases);

    // Soft reset while the decoder works on a kernel-only side, and while a
    // released side is still loading
    for (int round = 0; round < 4; round++) begin
      $display("phase 8.%0d: soft reset with a kernel-only side", round);
      stall_pct = 10;
      hold_min = 100;
      hold_max = 100;
      add_early_block(round[0]);
      add_random_block();
      if (round[0]) begin
        wait (released_loading());
      end else begin
        wait (kernel_only_held());
      end
      repeat ($urandom_range(0, 10)) @(posedge clk);
      if (!(round[0] ? released_loading() : kernel_only_held())) fail("soft reset missed its side state");
      hold_min = 0;
      hold_max = 10;
      soft_reset();
      stall_pct = 10;
      drain_all();
      $display("phase 8.%0d done at cycle %0d", round, cycle);
    end

    repeat (10) @(posedge clk);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (kernel_offers == 0 || early_releases == 0) fail("no kernel-only hand-over or release while loading");
    $display("%0d blocks and %0d column reads checked", blocks_checked, cols_checked);
    $display("%0d kernel-only hand-overs, %0d releases while loading, %0d cycles of complete flags",
             kernel_offers, early_releases, complete_checks);
    $display("PASS ym_chbuf");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d blocks outstanding", exp_q.size());
  end

endmodule
