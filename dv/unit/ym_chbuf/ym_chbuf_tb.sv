// Channel-buffer unit testbench

module ym_chbuf_tb #(
  parameter int unsigned DEC_CORES = 2,
  parameter string NAME = "ym_chbuf"
);
  import ym_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned CORE_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1;
  localparam int unsigned SIDES = DEC_CORES + 1;
  localparam int unsigned ORDER_DEPTH = 2 * DEC_CORES;
  localparam int unsigned COL_BITS = Z_MAX * CH_W;
  localparam int unsigned LANES = WORD_POS;
  localparam int unsigned WATCHDOG = 600000;
  localparam int unsigned KERNEL_PASSES_MAX = 40;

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
    int core;
    int slot;
    bit released;
    longint rel_edge;
    longint kern_edge;
    longint take_edge;
    longint hdr_edge;
    int ext_words;
    int kern_passes;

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
      core = -1;
      slot = -1;
      released = 1'b0;
      rel_edge = -1;
      kern_edge = -1;
      take_edge = -1;
      hdr_edge = -1;
      ext_words = 0;
      kern_passes = 0;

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

  // Decoder-side state of one local slot of a core
  class slot_c;
    block_c blk;
    bit busy;
    bit finishing;
    int kq[$];
    int eq[$];
    int hold_left;
    int fin_left;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst_clear = 1'b0;

  logic ch_blk_valid;
  logic ch_blk_ready;
  ym_blk_t ch_blk;
  logic ch_word_valid;
  logic ch_word_ready;
  ym_word_t ch_word;
  logic [DEC_CORES-1:0] core_idle;
  bit [DEC_CORES-1:0] released_now;
  logic [DEC_CORES-1:0] dec_blk_valid;
  logic [DEC_CORES-1:0] dec_blk_ready;
  ym_dec_blk_t dec_blk[DEC_CORES];
  logic order_push;
  logic [CORE_W-1:0] order_core;
  logic order_soft;
  logic order_full;
  logic [DEC_CORES-1:0] rd0_en;
  logic [DEC_CORES-1:0] rd0_side;
  logic [COL_W-1:0] rd0_col[DEC_CORES];
  logic [COL_BITS-1:0] rd0_data[DEC_CORES];
  logic [DEC_CORES-1:0] rd1_en;
  logic [DEC_CORES-1:0] rd1_side;
  logic [COL_W-1:0] rd1_col[DEC_CORES];
  logic [COL_BITS-1:0] rd1_data[DEC_CORES];
  logic [DEC_CORES-1:0] dec_release;
  logic [DEC_CORES-1:0] dec_release_side;
  logic [1:0] side_complete[DEC_CORES];

  always #1.5 clk = !clk;

  ym_chbuf #(
    .Z_MAX(Z_MAX),
    .DEC_CORES(DEC_CORES)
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
    .o_order_push(order_push),
    .o_order_core(order_core),
    .o_order_soft(order_soft),
    .i_order_full(order_full),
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
  block_c order_q[$];
  int epoch;
  int errors;
  int blocks_made;
  int blocks_checked;
  int cols_checked;
  int stall_pct;
  int dec_stall_pct;
  int accept_stall_pct;
  int out_stall_pct;
  bit out_hold;
  int hold_min[DEC_CORES];
  int hold_max[DEC_CORES];
  bit quiesce;
  longint cycle;
  int pool_full_stalls;
  int word_idx;
  int gap_left;
  int gap_pct;
  int early_release_pct;
  int kernel_offers;
  int soft_pushes[2] = '{0, 0};
  int early_releases;
  int overlap_reads;
  int complete_checks;
  int full_holds;
  int core_blocks[DEC_CORES];
  int both_idle_offers;
  int busy_skips;
  int offer_wait;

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

  // A kernel-final block with extension columns and a pause after its kernel.
  // Unless it is released early, its core reads the kernel columns again and
  // again until the side is complete, as pre-iterations do.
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

  // Pool model: the block in each side and the block being loaded
  block_c side_blk[SIDES];
  block_c load_blk;

  // A side is free from the second cycle after both its load end and its
  // release took effect
  function automatic bit side_free(int s);
    block_c b;
    b = side_blk[s];
    if (b == null) return 1'b1;
    if (!b.loaded || !b.released) return 1'b0;
    return cycle >= ((b.load_end > b.rel_edge) ? b.load_end : b.rel_edge) + 2;
  endfunction

  function automatic int lowest_free_side();
    for (int s = 0; s < SIDES; s++) if (side_free(s)) return s;
    return -1;
  endfunction

  function automatic bit loader_busy();
    return load_blk != null && !(load_blk.loaded && load_blk.load_end < cycle);
  endfunction

  // Side states of the buffer, probed because the ports show no pool side
  logic [SIDES-1:0] dut_free;
  logic [SIDES-1:0] dut_load;

  for (genvar s = 0; s < SIDES; s++) begin : g_probe
    assign dut_free[s] = (u_dut.side_state_r[s].name() == "SIDE_FREE");
    assign dut_load[s] = (u_dut.side_state_r[s].name() == "SIDE_LOAD");
  end

  // Block header driver and pool model, compared with the side states
  always @(posedge clk) begin
    if (!rst_n) begin
      ch_blk_valid <= 1'b0;
      foreach (side_blk[s]) side_blk[s] = null;
      load_blk = null;
    end else begin
      for (int s = 0; s < SIDES; s++) begin
        if (dut_free[s] !== side_free(s)) begin
          fail($sformatf("side %0d: free %b at cycle %0d, expected %b", s, dut_free[s], cycle, side_free(s)));
        end
      end
      if (load_blk != null && load_blk.hdr_edge == cycle - 1 && !dut_load[load_blk.side]) begin
        fail($sformatf("block %0d not loading into side %0d", load_blk.index, load_blk.side));
      end
      if (srst_clear) begin
        flush_old(hdr_q);
        ch_blk_valid <= 1'b0;
        foreach (side_blk[s]) side_blk[s] = null;
        load_blk = null;
      end else begin
        if (ch_blk_valid && !ch_blk_ready) begin
          if (!loader_busy() && lowest_free_side() >= 0) begin
            fail($sformatf("block header refused at cycle %0d with side %0d free", cycle, lowest_free_side()
                 ));
          end
          if (lowest_free_side() < 0) pool_full_stalls++;
        end
        if (ch_blk_valid && ch_blk_ready) begin
          block_c b;
          b = hdr_q.pop_front();
          b.side = lowest_free_side();
          b.hdr_edge = cycle;
          if (loader_busy())
            fail($sformatf("block %0d taken while block %0d loads", b.index, load_blk.index));
          if (b.side < 0) begin
            fail($sformatf("block %0d taken at cycle %0d with no side free", b.index, cycle));
          end else begin
            side_blk[b.side] = b;
          end
          load_blk = b;
          ch_blk_valid <= 1'b0;
        end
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
        if (word_idx >= word_q[0].kern_words) word_q[0].ext_words++;
        word_idx++;
        if (word_idx == word_q[0].kern_words) begin
          word_q[0].kern_done = 1'b1;
          word_q[0].kern_edge = cycle;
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

  // Core models. Each core takes a block into its next local slot, reads
  // every kernel column twice at once and every extension column twice once
  // its slot is complete, from any slot it holds, and releases the slot after
  // a hold time. A core counts as idle for the dispatch once it has released
  // every slot it holds.
  slot_c slots[DEC_CORES][2];
  int next_slot[DEC_CORES];
  bit chk0_v[DEC_CORES][2];
  bit chk1_v[DEC_CORES][2];
  logic [COL_BITS-1:0] chk0_exp[DEC_CORES][2];
  logic [COL_BITS-1:0] chk1_exp[DEC_CORES][2];
  int chk0_col[DEC_CORES][2];
  int chk1_col[DEC_CORES][2];
  logic [DEC_CORES-1:0] valid_prev;
  logic [DEC_CORES-1:0] wait_prev;
  logic [DEC_CORES-1:0] idle_prev;
  ym_dec_blk_t blk_prev[DEC_CORES];

  task automatic shuffle_into(ref int q[$], input int lo, input int hi, input logic [CB_COLS-1:0] cols);
    int list[$];
    for (int pass = 0; pass < 2; pass++) begin
      for (int c = lo; c < hi; c++) if (cols[c]) list.push_back(c);
    end
    list.shuffle();
    q = list;
  endtask

  function automatic bit loaded_before(block_c b);
    return b.loaded && b.load_end < cycle;
  endfunction

  // A local slot is complete from the cycle after its dispatch and the
  // second cycle after the last word, until its release takes effect
  function automatic bit complete_expected(int c, int l);
    block_c b;
    b = slots[c][l].blk;
    if (b == null || cycle < b.take_edge + 1) return 1'b0;
    if (!b.loaded || cycle < b.load_end + 2) return 1'b0;
    if (b.released && cycle > b.rel_edge + 1) return 1'b0;
    return 1'b1;
  endfunction

  // The head block may be offered from the second cycle after its kernel or
  // its last word arrived
  function automatic bit head_offerable();
    block_c b;
    if (exp_q.size() == 0) return 1'b0;
    b = exp_q[0];
    if (b.loaded && cycle >= b.load_end + 2) return 1'b1;
    return b.blk.kernel_final && b.kern_done && cycle >= b.kern_edge + 2;
  endfunction

  function automatic int busy_slots(int c);
    return int'(slots[c][0].busy) + int'(slots[c][1].busy);
  endfunction

  // A core is eligible once the channel buffer has seen the release of every side it holds
  function automatic bit model_idle(int c);
    return busy_slots(c) == 0 && !released_now[c];
  endfunction

  // Take a block into the next local slot of core c
  task automatic take_block(int c);
    block_c b;
    slot_c slot;
    int l;
    l = int'(dec_blk[c].side);
    if (l != next_slot[c])
      fail($sformatf("core %0d: block on local slot %0d, expected %0d", c, l, next_slot[c]));
    next_slot[c] = 1 - next_slot[c];
    if (exp_q.size() == 0) begin
      fail("block dispatched with no block expected");
      return;
    end
    b = exp_q.pop_front();
    slot = slots[c][l];
    if (!loaded_before(b)) begin
      if (!b.blk.kernel_final) begin
        fail($sformatf("block %0d dispatched before its last word", b.index));
      end else if (!b.kern_done) begin
        fail($sformatf("block %0d dispatched before its kernel columns", b.index));
      end else begin
        kernel_offers++;
      end
    end else if (b.expect_early) begin
      fail($sformatf("kernel-final block %0d not offered before its load ended", b.index));
    end
    if (slot.busy) fail($sformatf("core %0d: local slot %0d dispatched while held", c, l));
    if (dec_blk[c].ctx !== b.blk.ctx) fail($sformatf("block %0d: context differs", b.index));
    if (order_soft !== b.blk.ctx.soft_en) fail($sformatf("block %0d: soft-order flag differs", b.index));
    soft_pushes[b.blk.ctx.soft_en]++;
    if (dec_blk[c].active_ext !== b.active_ext) begin
      fail($sformatf("block %0d: active_ext %h, expected %h", b.index, dec_blk[c].active_ext, b.active_ext));
    end
    if (dec_blk[c].kernel_final !== b.blk.kernel_final)
      fail($sformatf("block %0d: kernel_final differs", b.index));
    b.core = c;
    b.slot = l;
    b.take_edge = cycle;
    slot.blk = b;
    slot.busy = 1'b1;
    slot.finishing = 1'b0;
    shuffle_into(slot.kq, 0, b.kern_cols, b.cols);
    shuffle_into(slot.eq, b.kern_cols, CB_COLS, b.cols);
    if (b.early_release) slot.eq.delete();
    slot.hold_left = $urandom_range(hold_min[c], hold_max[c]);
    slot.fin_left = $urandom_range(3);
    core_blocks[c]++;
    order_q.push_back(b);
  endtask

  // Issue at most one read per port and core, and one release per core
  task automatic run_core(int c);
    int first;
    rd0_en[c] <= 1'b0;
    rd1_en[c] <= 1'b0;
    dec_release[c] <= 1'b0;
    released_now[c] = 1'b0;
    first = int'($urandom_range(1));
    for (int k = 0; k < 2; k++) begin
      int l;
      slot_c slot;
      l = k ^ first;
      slot = slots[c][l];
      if (!slot.busy || slot.finishing) continue;
      if (slot.kq.size() == 0 && slot.blk.expect_early && !slot.blk.early_release &&
          !side_complete[c][l] &&
          slot.blk.kern_passes < KERNEL_PASSES_MAX) begin
        shuffle_into(slot.kq, 0, slot.blk.kern_cols, slot.blk.cols);
        slot.blk.kern_passes++;
      end
      if (!chk0_v[c][0] && slot.kq.size() != 0 && !chance(dec_stall_pct)) begin
        int col;
        col = slot.kq.pop_front();
        rd0_en[c] <= 1'b1;
        rd0_side[c] <= 1'(l);
        rd0_col[c] <= COL_W'(col);
        chk0_v[c][0] = 1'b1;
        chk0_exp[c][0] = slot.blk.exp_col[col];
        chk0_col[c][0] = col;
        if (slot.blk.ext_words != 0 && !slot.blk.loaded) overlap_reads++;
      end
      if (!chk1_v[c][0] && slot.eq.size() != 0 && side_complete[c][l] && !chance(dec_stall_pct)) begin
        int col;
        col = slot.eq.pop_front();
        rd1_en[c] <= 1'b1;
        rd1_side[c] <= 1'(l);
        rd1_col[c] <= COL_W'(col);
        chk1_v[c][0] = 1'b1;
        chk1_exp[c][0] = slot.blk.exp_col[col];
        chk1_col[c][0] = col;
      end
    end

    // Hold, then finish without reads, then release
    for (int l = 0; l < 2; l++) begin
      slot_c slot;
      slot = slots[c][l];
      if (!slot.busy || slot.kq.size() != 0 || slot.eq.size() != 0) continue;
      if (!slot.finishing) begin
        if (slot.hold_left > 0) slot.hold_left--;
        else slot.finishing = 1'b1;
      end else if (slot.fin_left > 0) begin
        slot.fin_left--;
      end else begin
        dec_release[c] <= 1'b1;
        dec_release_side[c] <= 1'(l);
        released_now[c] = 1'b1;
        slot.busy = 1'b0;
        slot.finishing = 1'b0;
        slot.blk.released = 1'b1;
        slot.blk.rel_edge = cycle;
        if (!slot.blk.loaded) early_releases++;
        blocks_checked++;
        break;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || srst_clear) begin
      dec_blk_ready <= '0;
      rd0_en <= '0;
      rd1_en <= '0;
      rd0_side <= '0;
      rd1_side <= '0;
      dec_release <= '0;
      dec_release_side <= '0;
      core_idle <= '1;
      order_full <= 1'b0;
      for (int c = 0; c < DEC_CORES; c++) begin
        rd0_col[c] <= '0;
        rd1_col[c] <= '0;
        next_slot[c] = 0;
        for (int l = 0; l < 2; l++) begin
          slots[c][l].blk = null;
          slots[c][l].busy = 1'b0;
          slots[c][l].finishing = 1'b0;
          chk0_v[c][l] = 1'b0;
          chk1_v[c][l] = 1'b0;
        end
      end
      order_q.delete();
      valid_prev = '0;
      wait_prev = '0;
      idle_prev = '1;
      offer_wait = 0;
      if (srst_clear) flush_old(exp_q);
    end else begin
      int takes;

      // One offer at a time, never toward a full order queue, and held with
      // its payload until taken
      if (!$onehot0(dec_blk_valid)) fail($sformatf("offers to several cores: %b", dec_blk_valid));
      if (dec_blk_valid != '0 && order_full) fail("block offered while the order queue is full");
      for (int c = 0; c < DEC_CORES; c++) begin
        if (wait_prev[c] && (!dec_blk_valid[c] || dec_blk[c] !== blk_prev[c])) begin
          fail($sformatf("core %0d: offer withdrawn or changed before it was taken", c));
        end
        if (dec_blk_valid[c] && busy_slots(c) == 2)
          fail($sformatf("core %0d: offered while holding two blocks", c));
      end

      // A new offer goes to the idle core with the lowest index
      if (dec_blk_valid != '0 && valid_prev == '0) begin
        for (int c = 0; c < DEC_CORES; c++) begin
          if (!dec_blk_valid[c]) continue;
          if (DEC_CORES > 1 && !idle_prev[c]) fail($sformatf("block offered to busy core %0d", c));
          for (int d = 0; d < c; d++) begin
            if (DEC_CORES > 1 && idle_prev[d])
              fail($sformatf("block offered to core %0d while core %0d was idle", c, d));
          end
          if (DEC_CORES > 1 && idle_prev == '1) both_idle_offers++;
          if (DEC_CORES > 1 && !idle_prev[0]) busy_skips++;
        end
      end

      // An offerable head block waits for no more than the lock cycle
      if (head_offerable() && !order_full && dec_blk_valid == '0 && (DEC_CORES == 1 || core_idle != '0)) begin
        offer_wait++;
        if (offer_wait > 3) fail($sformatf("block %0d not offered at cycle %0d", exp_q[0].index, cycle));
      end else begin
        offer_wait = 0;
      end
      if (head_offerable() && order_full && dec_blk_valid == '0) full_holds++;

      // Complete flags of every local slot
      for (int c = 0; c < DEC_CORES; c++) begin
        for (int l = 0; l < 2; l++) begin
          if (side_complete[c][l] !== complete_expected(c, l)) begin
            fail($sformatf(
                 "core %0d slot %0d: complete flag %b at cycle %0d, expected %b",
                 c,
                 l,
                 side_complete[c][l],
                 cycle,
                 complete_expected(
                     c, l
                 )
                 ));
          end
        end
      end
      complete_checks++;

      // Check read data one cycle after the enable
      for (int c = 0; c < DEC_CORES; c++) begin
        if (chk0_v[c][1] && rd0_data[c] !== chk0_exp[c][1]) begin
          fail($sformatf("core %0d kernel port: column %0d differs from the model", c, chk0_col[c][1]));
        end
        if (chk1_v[c][1] && rd1_data[c] !== chk1_exp[c][1]) begin
          fail($sformatf("core %0d extension port: column %0d differs from the model", c, chk1_col[c][1]));
        end
        cols_checked += int'(chk0_v[c][1]) + int'(chk1_v[c][1]);
        chk0_v[c][1] = chk0_v[c][0];
        chk0_exp[c][1] = chk0_exp[c][0];
        chk0_col[c][1] = chk0_col[c][0];
        chk1_v[c][1] = chk1_v[c][0];
        chk1_exp[c][1] = chk1_exp[c][0];
        chk1_col[c][1] = chk1_col[c][0];
        chk0_v[c][0] = 1'b0;
        chk1_v[c][0] = 1'b0;
      end

      // The output takes the oldest block once its core has released it
      if (order_q.size() != 0 && order_q[0].released && !out_hold && !chance(out_stall_pct)) begin
        void'(order_q.pop_front());
      end

      // Dispatch, with one order push naming the core
      takes = 0;
      for (int c = 0; c < DEC_CORES; c++) begin
        if (dec_blk_valid[c] && dec_blk_ready[c]) begin
          takes++;
          if (!order_push || order_core !== CORE_W'(c)) begin
            fail($sformatf(
                 "dispatch to core %0d without its order push (%b, core %0d)", c, order_push, order_core));
          end
          take_block(c);
        end
      end
      if (order_push && takes == 0) fail("order push without a dispatch");
      if (order_q.size() > ORDER_DEPTH) fail("order queue overflow");

      for (int c = 0; c < DEC_CORES; c++) run_core(c);

      // Inputs of the next cycle
      for (int c = 0; c < DEC_CORES; c++) begin
        core_idle[c] <= model_idle(c);
        dec_blk_ready[c] <= (busy_slots(c) < 2) ? !chance(accept_stall_pct) : chance(50);
        wait_prev[c] = dec_blk_valid[c] && !dec_blk_ready[c];
        blk_prev[c] = dec_blk[c];
      end
      order_full <= (order_q.size() >= ORDER_DEPTH);
      valid_prev = dec_blk_valid;
      idle_prev = core_idle;
    end
  end

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  function automatic bit cores_busy();
    for (int c = 0; c < DEC_CORES; c++) if (busy_slots(c) != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Wait until every queued block has been read, released and taken out
  task automatic drain_all();
    while (exp_q.size() != 0 || cores_busy() || order_q.size() != 0) @(posedge clk);
  endtask

  task automatic set_hold(int lo, int hi);
    for (int c = 0; c < DEC_CORES; c++) begin
      hold_min[c] = lo;
      hold_max[c] = hi;
    end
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

  // True while a core holds a slot whose block is still loading
  function automatic bit kernel_only_held();
    for (int c = 0; c < DEC_CORES; c++) begin
      for (int l = 0; l < 2; l++) begin
        if (slots[c][l].busy && !slots[c][l].blk.loaded) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // True while a side released by its core is still loading
  function automatic bit released_loading();
    for (int s = 0; s < SIDES; s++) begin
      if (side_blk[s] != null && side_blk[s].released && !side_blk[s].loaded) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    errors = 0;
    blocks_made = 0;
    blocks_checked = 0;
    cols_checked = 0;
    pool_full_stalls = 0;
    kernel_offers = 0;
    early_releases = 0;
    overlap_reads = 0;
    complete_checks = 0;
    full_holds = 0;
    both_idle_offers = 0;
    busy_skips = 0;
    gap_pct = 0;
    early_release_pct = 0;
    cycle = 0;
    epoch = 0;
    quiesce = 1'b0;
    stall_pct = 0;
    dec_stall_pct = 0;
    accept_stall_pct = 0;
    out_stall_pct = 0;
    out_hold = 1'b0;
    for (int c = 0; c < DEC_CORES; c++) begin
      core_blocks[c] = 0;
      for (int l = 0; l < 2; l++) slots[c][l] = new();
    end
    set_hold(0, 0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Lifting sizes 2, 15, 208 and the largest with both graphs, at full rate
    $display("phase 1: directed lifting sizes, full rate, %0d cores", DEC_CORES);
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

    // Random sizes with backpressure everywhere, pauses after the kernel and
    // releases in the pre-iteration
    $display("phase 2: random blocks, random stalls");
    stall_pct = 30;
    dec_stall_pct = 30;
    accept_stall_pct = 30;
    out_stall_pct = 30;
    set_hold(0, 20);
    gap_pct = 40;
    early_release_pct = 40;
    for (int i = 0; i < 24; i++) add_random_block();
    drain_all();
    $display("phase 2 done at cycle %0d, %0d blocks", cycle, blocks_checked);

    // Slow cores hold every side while blocks wait upstream
    $display("phase 3: cores hold every side");
    gap_pct = 0;
    early_release_pct = 0;
    stall_pct = 10;
    dec_stall_pct = 0;
    out_stall_pct = 0;
    set_hold(150, 300);
    for (int i = 0; i < 8; i++) add_random_block();
    drain_all();
    if (pool_full_stalls == 0) fail("the loader never waited for a free side");
    $display("phase 3 done at cycle %0d, loader waited %0d cycles", cycle, pool_full_stalls);

    // Cores slow to take a block leave every side full
    $display("phase 4: cores slow to take a block");
    set_hold(0, 0);
    accept_stall_pct = 98;
    for (int i = 0; i < 6; i++) add_random_block();
    drain_all();
    $display("phase 4 done at cycle %0d", cycle);

    // Soft reset in mid-load while the cores hold sides
    for (int round = 0; round < 3; round++) begin
      int cut;
      $display("phase 5.%0d: soft reset in mid-load", round);
      stall_pct = 20;
      dec_stall_pct = 20;
      accept_stall_pct = 20;
      out_stall_pct = 20;
      set_hold(0, 400);
      for (int i = 0; i < 4; i++) add_random_block();
      cut = $urandom_range(50, 700);
      repeat (cut) @(posedge clk);
      soft_reset();
      stall_pct = 20;
      drain_all();
      $display("phase 5.%0d done at cycle %0d", round, cycle);
    end

    // Kernel-final blocks paused after their kernel: each is dispatched
    // before its load ends, and its kernel bank is read while the extension
    // columns are written
    $display("phase 6: kernel-only dispatch, kernel reads while the extension loads");
    stall_pct = 10;
    dec_stall_pct = 0;
    accept_stall_pct = 0;
    out_stall_pct = 0;
    set_hold(0, 10);
    for (int i = 0; i < 6; i++) begin
      int offers;
      offers = kernel_offers;
      add_early_block(1'b0);
      drain_all();
      if (kernel_offers != offers + 1) fail("kernel-final block not dispatched while loading");
    end
    if (overlap_reads == 0) fail("no kernel read while the extension columns were written");
    $display(
        "phase 6 done at cycle %0d, %0d kernel-only dispatches, %0d kernel reads during the extension load",
        cycle, kernel_offers, overlap_reads);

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

    // Soft reset while a core works on a kernel-only side, and while a
    // released side is still loading
    for (int round = 0; round < 4; round++) begin
      $display("phase 8.%0d: soft reset with a kernel-only side", round);
      stall_pct = 10;
      set_hold(100, 100);
      add_early_block(round[0]);
      add_random_block();
      if (round[0]) begin
        while (!released_loading()) @(posedge clk);
      end else begin
        while (!kernel_only_held()) @(posedge clk);
      end
      repeat ($urandom_range(0, 10)) @(posedge clk);
      if (!(round[0] ? released_loading() : kernel_only_held())) fail("soft reset missed its side state");
      set_hold(0, 10);
      soft_reset();
      stall_pct = 10;
      drain_all();
      $display("phase 8.%0d done at cycle %0d", round, cycle);
    end

    // The output stops taking blocks: the order queue fills and dispatch
    // holds until it drains
    $display("phase 9: order queue full");
    stall_pct = 0;
    set_hold(0, 5);
    out_hold = 1'b1;
    for (int i = 0; i < 3 * SIDES; i++) add_random_block();
    while (!order_full) @(posedge clk);
    repeat (200) @(posedge clk);
    out_hold = 1'b0;
    drain_all();
    if (full_holds == 0) fail("no block waited for a full order queue");
    $display("phase 9 done at cycle %0d, %0d cycles held by a full order queue", cycle, full_holds);

    // Cores of different speed: core 0 slow, the others fast. Blocks still
    // leave in load order and go to the idle core with the lowest index.
    $display("phase 10: cores of different speed");
    stall_pct = 10;
    accept_stall_pct = 10;
    out_stall_pct = 10;
    dec_stall_pct = 10;
    gap_pct = 30;
    early_release_pct = 30;
    for (int c = 0; c < DEC_CORES; c++) begin
      hold_min[c] = (c == 0) ? 200 : 0;
      hold_max[c] = (c == 0) ? 400 : 30;
    end
    for (int i = 0; i < 30; i++) add_random_block();
    drain_all();
    for (int c = 0; c < DEC_CORES; c++) begin
      if (core_blocks[c] == 0) fail($sformatf("core %0d never took a block", c));
    end
    if (DEC_CORES > 1 && (both_idle_offers == 0 || busy_skips == 0)) begin
      fail("dispatch never chose between idle cores or skipped a busy one");
    end
    $display("phase 10 done at cycle %0d, %0d offers with every core idle, %0d past a busy core 0", cycle,
             both_idle_offers, busy_skips);

    repeat (10) @(posedge clk);
    if (kernel_offers == 0 || early_releases == 0) fail("no kernel-only dispatch or release while loading");
    if (soft_pushes[0] == 0 || soft_pushes[1] == 0) fail("order pushes did not see both soft_en values");
    $display("%0d order pushes with soft_en, %0d without", soft_pushes[1], soft_pushes[0]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d blocks and %0d column reads checked, %0d cycles of complete flags", blocks_checked,
             cols_checked, complete_checks);
    for (int c = 0; c < DEC_CORES; c++) $display("core %0d took %0d blocks", c, core_blocks[c]);
    $display("PASS %s", NAME);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d blocks outstanding", exp_q.size());
  end

endmodule
