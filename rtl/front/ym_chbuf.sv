// Channel-buffer pool and dispatcher

module ym_chbuf
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned DEC_CORES = 2,
  localparam int unsigned CORE_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Combined blocks from the HARQ unit
  input  logic i_ch_blk_valid,
  output logic o_ch_blk_ready,
  input  ym_blk_t i_ch_blk,
  input  logic i_ch_word_valid,
  output logic o_ch_word_ready,
  input  ym_word_t i_ch_word,

  // Dispatch to the cores, side as the core's local slot
  output logic [DEC_CORES-1:0] o_dec_blk_valid,
  input  logic [DEC_CORES-1:0] i_dec_blk_ready,
  output ym_dec_blk_t o_dec_blk [DEC_CORES],

  // Dispatch order toward the output unit
  output logic o_order_push,
  output logic [CORE_W-1:0] o_order_core,
  output logic o_order_soft,
  input  logic i_order_full,

  // Kernel-bank read ports
  input  logic [DEC_CORES-1:0] i_ch_rd0_en,
  input  logic [DEC_CORES-1:0] i_ch_rd0_side,
  input  logic [COL_W-1:0] i_ch_rd0_col [DEC_CORES],
  output logic [Z_MAX*CH_W-1:0] o_ch_rd0_data [DEC_CORES],

  // Extension-bank read ports
  input  logic [DEC_CORES-1:0] i_ch_rd1_en,
  input  logic [DEC_CORES-1:0] i_ch_rd1_side,
  input  logic [COL_W-1:0] i_ch_rd1_col [DEC_CORES],
  output logic [Z_MAX*CH_W-1:0] o_ch_rd1_data [DEC_CORES],

  // Release by local slot
  input  logic [DEC_CORES-1:0] i_dec_release,
  input  logic [DEC_CORES-1:0] i_dec_release_side,

  // Local slots whose block is wholly loaded
  output logic [1:0] o_side_complete [DEC_CORES]
);

  localparam int unsigned SIDES = DEC_CORES + 1;
  localparam int unsigned SIDE_W = $clog2(SIDES);
  localparam int unsigned SIDE_CODES = 1 << SIDE_W;
  localparam int unsigned CORE_CODES = 1 << CORE_W;
  localparam int unsigned COUNT_W = $clog2(SIDES + 1);
  localparam int unsigned LANES = WORD_POS;
  localparam int unsigned COL_BITS = Z_MAX * CH_W;
  localparam int unsigned KERN_DEPTH = BG1_INFO_COLS + 2;
  localparam int unsigned EXT_DEPTH = CB_COLS - KERN_DEPTH;
  localparam int unsigned KADDR_W = $clog2(KERN_DEPTH);
  localparam int unsigned EADDR_W = $clog2(EXT_DEPTH);
  localparam int unsigned POS_W = NCB_W + 2;
  localparam int unsigned WORDS_MAX = (Z_MAX + LANES - 1) / LANES;

  // A side is loading until its last column is written, and owned by a core
  // from the dispatch to the release. It is free only when both end.
  typedef enum logic [2:0] {
    SIDE_FREE,
    SIDE_LOAD,
    SIDE_KERNEL,
    SIDE_FULL,
    SIDE_DEC_LOAD,
    SIDE_DEC,
    SIDE_DONE_LOAD
  } side_state_t;

  side_state_t side_state_r [SIDES];
  ym_cb_ctx_t side_ctx_r [SIDES];
  logic [EXT_ROWS-1:0] side_active_r [SIDES];
  logic [SIDES-1:0] side_kfinal_r;
  logic [SIDES-1:0] side_bg2_r;
  logic [CORE_W-1:0] side_owner_r [SIDES];

  // Loader
  logic loading_r;
  logic [SIDE_W-1:0] load_side_r;
  logic [ZC_W-1:0] zc_r;
  logic signed [POS_W-1:0] fs_r;
  logic [COL_W-1:0] fe_col_r;
  logic [COL_W-1:0] ext_base_r;
  logic [COL_W-1:0] kern_last_col_r;
  logic signed [POS_W-1:0] col_base_r;
  logic [Z_MAX-1:0] lane_mask_r;
  logic [CH_W-1:0] asm_r [Z_MAX];

  // Column write
  logic wr_pend_r;
  logic [SIDE_W-1:0] wr_side_r;
  logic [COL_W-1:0] wr_col_r;
  logic fin_pend_r;
  logic kern_pend_r;

  // Load-order queue, head first
  logic [SIDE_W-1:0] order_side_r [SIDES];
  logic [COUNT_W-1:0] order_count_r;

  // Dispatcher and per-core slot maps
  logic dispatch_valid_r;
  logic [CORE_W-1:0] dispatch_core_r;
  logic [DEC_CORES-1:0] next_slot_r;
  logic [SIDE_W-1:0] slot_side_r [DEC_CORES][2];
  logic [1:0] slot_held_r [DEC_CORES];
  logic [SIDE_W-1:0] rd0_side_r [DEC_CORES];
  logic [SIDE_W-1:0] rd1_side_r [DEC_CORES];

  logic blk_take;
  logic word_take;
  logic dec_take;
  logic any_free;
  logic [SIDE_W-1:0] free_side;
  logic [SIDE_W-1:0] head_side;
  logic head_offer;
  logic [DEC_CORES-1:0] eligible;
  logic [CORE_W-1:0] target_core;
  logic dispatch_lock;
  logic [SIDE_CODES-1:0] side_loading;
  logic [SIDE_CODES-1:0] side_owned;
  logic [SIDE_CODES-1:0] side_offer;
  logic [SIDE_CODES-1:0] side_complete;
  logic [CORE_CODES-1:0] core_ready;
  ym_cb_ctx_t head_ctx;
  logic [EXT_ROWS-1:0] head_active;
  logic head_kfinal;
  logic [SIDES-1:0] side_release;
  logic [SIDE_W-1:0] rd0_pool_side [DEC_CORES];
  logic [SIDE_W-1:0] rd1_pool_side [DEC_CORES];
  logic [SIDE_W-1:0] release_pool_side [DEC_CORES];
  logic signed [POS_W-1:0] filler_from;
  logic signed [ZC_W+1:0] lane_limit;
  logic [CH_W-1:0] word_val [LANES];
  logic [COL_BITS-1:0] wr_data;
  logic wr_ext;
  logic [KADDR_W-1:0] wr_kaddr;
  logic [EADDR_W-1:0] wr_eaddr;
  logic [COL_BITS-1:0] kern_rdata [SIDES];
  logic [COL_BITS-1:0] ext_rdata [SIDES];
  logic [SIDES-1:0] kern_rd;
  logic [SIDES-1:0] ext_rd;
  logic [SIDES-1:0] kern_en;
  logic [SIDES-1:0] kern_we;
  logic [SIDES-1:0] ext_en;
  logic [SIDES-1:0] ext_we;

  // Pick the free side with the lowest index
  always_comb begin
    any_free  = 1'b0;
    free_side = '0;
    for (int s = SIDES - 1; s >= 0; s--) begin
      if (side_state_r[s] == SIDE_FREE) begin
        any_free  = 1'b1;
        free_side = SIDE_W'(s);
      end
    end
  end

  // Start loading a block into the free side
  assign blk_take = i_ch_blk_valid && o_ch_blk_ready;
  assign o_ch_blk_ready = i_rst_n && !loading_r && any_free;
  assign o_ch_word_ready = i_rst_n && loading_r;
  assign word_take = i_ch_word_valid && o_ch_word_ready;

  always_ff @(posedge i_clk) begin
    if (blk_take) begin
      zc_r <= i_ch_blk.ctx.zc;
      fs_r <= POS_W'(i_ch_blk.ctx.kprime) - POS_W'({i_ch_blk.ctx.zc, 1'b0});
      fe_col_r <= i_ch_blk.ctx.bg2 ? COL_W'(BG2_INFO_COLS - 2) : COL_W'(BG1_INFO_COLS - 2);
      ext_base_r <= i_ch_blk.ctx.bg2 ? COL_W'(BG2_INFO_COLS + 2) : COL_W'(BG1_INFO_COLS + 2);
      kern_last_col_r <= i_ch_blk.ctx.bg2 ? COL_W'(BG2_INFO_COLS + 1) : COL_W'(BG1_INFO_COLS + 1);
      for (int l = 0; l < Z_MAX; l++) lane_mask_r[l] <= (ZC_W'(l) < i_ch_blk.ctx.zc);
      side_ctx_r[free_side] <= i_ch_blk.ctx;
      side_kfinal_r[free_side] <= i_ch_blk.kernel_final;
      side_bg2_r[free_side] <= i_ch_blk.ctx.bg2;
      for (int r = 0; r < EXT_ROWS; r++) begin
        if (i_ch_blk.ctx.bg2) begin
          side_active_r[free_side][r] <= (r < BG2_ROWS - CORE_ROWS) && i_ch_blk.rx_map[BG2_INFO_COLS+2+r];
        end else begin
          side_active_r[free_side][r] <= i_ch_blk.rx_map[BG1_INFO_COLS+2+r];
        end
      end
    end
  end

  // Column base position, exact over the kernel columns that always arrive in order
  always_ff @(posedge i_clk) begin
    if (blk_take) begin
      col_base_r <= '0;
    end else if (word_take && i_ch_word.col_last) begin
      col_base_r <= col_base_r + POS_W'(zc_r);
    end
  end

  // Saturate to 6 bits and force fillers to the largest positive value
  assign filler_from = fs_r - col_base_r - POS_W'({i_ch_word.word, 6'b0});
  assign lane_limit = $signed({2'b0, zc_r}) - $signed((ZC_W + 2)'({i_ch_word.word, 6'b0}));

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      logic filler;
      filler = (i_ch_word.col < fe_col_r) && ($signed(POS_W'(x)) >= filler_from) &&
               ($signed((ZC_W + 2)'(x)) < lane_limit);
      word_val[x] = filler ? CH_W'(CH_MAX) : sat_ch(i_ch_word.data[x*LLR_W+:LLR_W]);
    end
  end

  // Assemble the column
  always_ff @(posedge i_clk) begin
    if (word_take) begin
      for (int w = 0; w < WORDS_MAX; w++) begin
        if (i_ch_word.word == WSEL_W'(w)) begin
          for (int x = 0; x < LANES; x++) begin
            if (w * LANES + x < Z_MAX) asm_r[w*LANES+x] <= word_val[x];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      loading_r <= 1'b0;
      load_side_r <= '0;
      wr_pend_r <= 1'b0;
      fin_pend_r <= 1'b0;
      kern_pend_r <= 1'b0;
    end else begin
      wr_pend_r <= word_take && i_ch_word.col_last;
      fin_pend_r <= word_take && i_ch_word.blk_last;
      kern_pend_r <= word_take && i_ch_word.col_last && (i_ch_word.col == kern_last_col_r);
      if (blk_take) begin
        loading_r <= 1'b1;
        load_side_r <= free_side;
      end else if (word_take && i_ch_word.blk_last) begin
        loading_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_take && i_ch_word.col_last) begin
      wr_side_r <= load_side_r;
      wr_col_r <= i_ch_word.col;
    end
  end

  // Write the whole column one cycle after its last word
  always_comb begin
    for (int l = 0; l < Z_MAX; l++) begin
      wr_data[l*CH_W+:CH_W] = lane_mask_r[l] ? asm_r[l] : '0;
    end
  end

  assign wr_ext = (wr_col_r >= ext_base_r);
  assign wr_kaddr = KADDR_W'(wr_col_r);
  assign wr_eaddr = EADDR_W'(wr_col_r - ext_base_r);

  // Queue the sides in load order; the head is the only side offered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      order_count_r <= '0;
      for (int e = 0; e < SIDES; e++) order_side_r[e] <= '0;
    end else begin
      logic [COUNT_W-1:0] kept;
      kept = dec_take ? order_count_r - 1'b1 : order_count_r;
      for (int e = 0; e < SIDES; e++) begin
        if (blk_take && COUNT_W'(e) == kept) begin
          order_side_r[e] <= free_side;
        end else if (dec_take && e + 1 < SIDES) begin
          order_side_r[e] <= order_side_r[e+1];
        end
      end
      order_count_r <= kept + COUNT_W'(blk_take);
    end
  end

  assign head_side = order_side_r[0];
  assign head_offer = (order_count_r != '0) && side_offer[head_side];

  // Lock the dispatch to the eligible core with the lowest index. With two
  // cores a core is eligible once it has released every side, so a core whose
  // result still waits for the output unit can decode the next block. One core
  // takes the next block into its holding register, so it is always eligible.
  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      eligible[c] = (DEC_CORES == 1) || (slot_held_r[c] == '0);
    end
  end

  always_comb begin
    target_core = '0;
    for (int c = DEC_CORES - 1; c >= 0; c--) begin
      if (eligible[c]) target_core = CORE_W'(c);
    end
  end

  assign dispatch_lock = !dispatch_valid_r && head_offer && !i_order_full && (|eligible);
  // Widen the ready vector to every code of the core index, so the one-core build never reads
  // past its end
  assign core_ready = CORE_CODES'(i_dec_blk_ready);
  assign dec_take = dispatch_valid_r && !i_order_full && core_ready[dispatch_core_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      dispatch_valid_r <= 1'b0;
      dispatch_core_r <= '0;
    end else if (dispatch_lock) begin
      dispatch_valid_r <= 1'b1;
      dispatch_core_r <= target_core;
    end else if (dec_take) begin
      dispatch_valid_r <= 1'b0;
    end
  end

  // Select the head side's block
  always_comb begin
    head_ctx = side_ctx_r[0];
    head_active = side_active_r[0];
    head_kfinal = side_kfinal_r[0];
    for (int s = 1; s < SIDES; s++) begin
      if (head_side == SIDE_W'(s)) begin
        head_ctx = side_ctx_r[s];
        head_active = side_active_r[s];
        head_kfinal = side_kfinal_r[s];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      o_dec_blk_valid[c] = i_rst_n && dispatch_valid_r && !i_order_full &&
                           (dispatch_core_r == CORE_W'(c));
      o_dec_blk[c].ctx = head_ctx;
      o_dec_blk[c].side = next_slot_r[c];
      o_dec_blk[c].active_ext = head_active;
      o_dec_blk[c].kernel_final = head_kfinal;
    end
  end

  assign o_order_push = dec_take;
  assign o_order_core = dispatch_core_r;
  assign o_order_soft = head_ctx.soft_en;

  // Map the local slots of each core to pool sides
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      for (int c = 0; c < DEC_CORES; c++) begin
        next_slot_r[c] <= 1'b0;
        slot_held_r[c] <= '0;
        slot_side_r[c][0] <= '0;
        slot_side_r[c][1] <= '0;
      end
    end else begin
      for (int c = 0; c < DEC_CORES; c++) begin
        if (i_dec_release[c]) slot_held_r[c][i_dec_release_side[c]] <= 1'b0;
        if (dec_take && dispatch_core_r == CORE_W'(c)) begin
          next_slot_r[c] <= !next_slot_r[c];
          slot_held_r[c][next_slot_r[c]] <= 1'b1;
          slot_side_r[c][next_slot_r[c]] <= head_side;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      rd0_pool_side[c] = slot_side_r[c][i_ch_rd0_side[c]];
      rd1_pool_side[c] = slot_side_r[c][i_ch_rd1_side[c]];
      release_pool_side[c] = slot_side_r[c][i_dec_release_side[c]];
    end
  end

  // Release a side through the slot map of its core
  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      side_release[s] = 1'b0;
      for (int c = 0; c < DEC_CORES; c++) begin
        if (i_dec_release[c] && release_pool_side[c] == SIDE_W'(s)) side_release[s] = 1'b1;
      end
    end
  end

  // Side ownership. A kernel-final side is offered once its last kernel column
  // is written, and its core may release it before its load has ended.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      for (int s = 0; s < SIDES; s++) begin
        side_state_r[s] <= SIDE_FREE;
        side_owner_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SIDES; s++) begin
        logic start;
        logic fin;
        logic kern;
        logic take;
        start = blk_take && (free_side == SIDE_W'(s));
        fin = fin_pend_r && (wr_side_r == SIDE_W'(s));
        kern = kern_pend_r && (wr_side_r == SIDE_W'(s)) && side_kfinal_r[s];
        take = dec_take && (head_side == SIDE_W'(s));
        if (take) side_owner_r[s] <= dispatch_core_r;
        case (side_state_r[s])
          SIDE_FREE: if (start) side_state_r[s] <= SIDE_LOAD;
          SIDE_LOAD: begin
            if (fin) side_state_r[s] <= SIDE_FULL;
            else if (kern) side_state_r[s] <= SIDE_KERNEL;
          end
          SIDE_KERNEL: begin
            if (take) side_state_r[s] <= fin ? SIDE_DEC : SIDE_DEC_LOAD;
            else if (fin) side_state_r[s] <= SIDE_FULL;
          end
          SIDE_FULL: if (take) side_state_r[s] <= SIDE_DEC;
          SIDE_DEC_LOAD: begin
            if (fin) side_state_r[s] <= side_release[s] ? SIDE_FREE : SIDE_DEC;
            else if (side_release[s]) side_state_r[s] <= SIDE_DONE_LOAD;
          end
          SIDE_DEC: if (side_release[s]) side_state_r[s] <= SIDE_FREE;
          SIDE_DONE_LOAD: if (fin) side_state_r[s] <= SIDE_FREE;
          default: side_state_r[s] <= SIDE_FREE;
        endcase
      end
    end
  end

  // Leave the side codes beyond the pool idle
  always_comb begin
    side_loading = '0;
    side_owned = '0;
    side_offer = '0;
    side_complete = '0;
    for (int s = 0; s < SIDES; s++) begin
      side_loading[s] = (side_state_r[s] == SIDE_LOAD) || (side_state_r[s] == SIDE_KERNEL) ||
                        (side_state_r[s] == SIDE_DEC_LOAD) || (side_state_r[s] == SIDE_DONE_LOAD);
      side_owned[s] = (side_state_r[s] == SIDE_DEC_LOAD) || (side_state_r[s] == SIDE_DEC);
      side_offer[s] = (side_state_r[s] == SIDE_KERNEL) || (side_state_r[s] == SIDE_FULL);
      side_complete[s] = (side_state_r[s] == SIDE_FULL) || (side_state_r[s] == SIDE_DEC);
    end
  end

  // Completeness of the sides a core holds, by local slot
  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      for (int l = 0; l < 2; l++) begin
        o_side_complete[c][l] = slot_held_r[c][l] && side_complete[slot_side_r[c][l]];
      end
    end
  end

  // One single-port RAM per side and bank. The loader writes a bank only
  // before its core reads it, so the write takes the port first.
  for (genvar s = 0; s < SIDES; s++) begin : g_side
    logic [KADDR_W-1:0] rd0_col;
    logic [COL_W-1:0] rd1_col;
    logic [EADDR_W-1:0] rd1_addr;

    // Take the read column of the owning core
    always_comb begin
      rd0_col = KADDR_W'(i_ch_rd0_col[0]);
      rd1_col = i_ch_rd1_col[0];
      for (int c = 1; c < DEC_CORES; c++) begin
        if (side_owner_r[s] == CORE_W'(c)) begin
          rd0_col = KADDR_W'(i_ch_rd0_col[c]);
          rd1_col = i_ch_rd1_col[c];
        end
      end
    end

    always_comb begin
      kern_rd[s] = 1'b0;
      ext_rd[s]  = 1'b0;
      for (int c = 0; c < DEC_CORES; c++) begin
        if (i_ch_rd0_en[c] && rd0_pool_side[c] == SIDE_W'(s)) kern_rd[s] = 1'b1;
        if (i_ch_rd1_en[c] && rd1_pool_side[c] == SIDE_W'(s)) ext_rd[s] = 1'b1;
      end
    end

    assign rd1_addr = EADDR_W'(rd1_col - (side_bg2_r[s] ? COL_W'(BG2_INFO_COLS + 2) :
                                                        COL_W'(BG1_INFO_COLS + 2)));
    assign kern_we[s] = wr_pend_r && (wr_side_r == SIDE_W'(s)) && !wr_ext;
    assign ext_we[s] = wr_pend_r && (wr_side_r == SIDE_W'(s)) && wr_ext;
    assign kern_en[s] = kern_we[s] || kern_rd[s];
    assign ext_en[s] = ext_we[s] || ext_rd[s];

    ym_ram_1rw #(
      .WIDTH(COL_BITS),
      .DEPTH(KERN_DEPTH)
    ) u_kern (
      .i_clk(i_clk),
      .i_en(kern_en[s]),
      .i_we(kern_we[s]),
      .i_addr(kern_we[s] ? wr_kaddr : rd0_col),
      .i_wdata(wr_data),
      .o_rdata(kern_rdata[s])
    );

    ym_ram_1rw #(
      .WIDTH(COL_BITS),
      .DEPTH(EXT_DEPTH)
    ) u_ext (
      .i_clk(i_clk),
      .i_en(ext_en[s]),
      .i_we(ext_we[s]),
      .i_addr(ext_we[s] ? wr_eaddr : rd1_addr),
      .i_wdata(wr_data),
      .o_rdata(ext_rdata[s])
    );
  end

  // Select read data by the registered pool side of each core
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < DEC_CORES; c++) begin
      if (i_ch_rd0_en[c]) rd0_side_r[c] <= rd0_pool_side[c];
      if (i_ch_rd1_en[c]) rd1_side_r[c] <= rd1_pool_side[c];
    end
  end

  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      o_ch_rd0_data[c] = kern_rdata[0];
      o_ch_rd1_data[c] = ext_rdata[0];
      for (int s = 1; s < SIDES; s++) begin
        if (rd0_side_r[c] == SIDE_W'(s)) o_ch_rd0_data[c] = kern_rdata[s];
        if (rd1_side_r[c] == SIDE_W'(s)) o_ch_rd1_data[c] = ext_rdata[s];
      end
    end
  end

`ifndef SYNTHESIS
  a_one_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_dec_blk_valid));
  a_no_dispatch_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_dec_blk_valid |-> !i_order_full);
  a_order_full_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch_valid_r && !dec_take && !i_srst_clear |=> !i_order_full);
  a_dispatch_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch_valid_r |-> (order_count_r != '0) && side_offer[head_side]);
  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    blk_take |-> (order_count_r < COUNT_W'(SIDES)) || dec_take);
  a_queue_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_take |-> order_count_r != '0);
  a_write_own_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_pend_r |-> side_loading[wr_side_r]);
  a_no_decoder_side_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_take |-> side_loading[load_side_r] && !side_complete[load_side_r]);
  a_offer_kernel_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch_valid_r && !side_complete[head_side] |-> side_kfinal_r[head_side]);
  a_load_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    blk_take |-> side_state_r[free_side] == SIDE_FREE && !loading_r);
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_take |-> i_ch_word.col < COL_W'(CB_COLS) && 32'(i_ch_word.word) < WORDS_MAX);
  a_col_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_take && !i_ch_word.col_last |=> !word_take || i_ch_word.col == $past(
      i_ch_word.col
  ));

  if (DEC_CORES > 1) begin : g_free_check
    a_dispatch_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dispatch_valid_r |-> slot_held_r[dispatch_core_r] == '0);
  end

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core_check
    // Compare with a registered copy of the payload, because Verilator's
    // $stable samples this array element after the clock edge
    logic waiting_r;
    ym_dec_blk_t offered_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        waiting_r <= 1'b0;
      end else begin
        waiting_r <= o_dec_blk_valid[c] && !i_dec_blk_ready[c] && !i_srst_clear;
      end
      offered_r <= o_dec_blk[c];
    end

    a_dec_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting_r |-> o_dec_blk_valid[c] && o_dec_blk[c] == offered_r);
    a_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_blk_valid[c] |-> !slot_held_r[c][next_slot_r[c]]);
    a_rd0_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ch_rd0_en[c] |-> slot_held_r[c][i_ch_rd0_side[c]] && side_owned[rd0_pool_side[c]] &&
                         side_owner_r[rd0_pool_side[c]] == CORE_W'(c) &&
                         i_ch_rd0_col[c] < COL_W'(KERN_DEPTH));
    a_rd1_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ch_rd1_en[c] |-> slot_held_r[c][i_ch_rd1_side[c]] && side_owned[rd1_pool_side[c]] &&
                         side_owner_r[rd1_pool_side[c]] == CORE_W'(c));
    a_rd1_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ch_rd1_en[c] |-> side_complete[rd1_pool_side[c]]);
    a_release_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_release[c] |-> slot_held_r[c][i_dec_release_side[c]] && side_owned[release_pool_side[c]] &&
                           side_owner_r[release_pool_side[c]] == CORE_W'(c));
  end

  for (genvar s = 0; s < SIDES; s++) begin : g_side_check
    a_no_bank_clash :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(kern_we[s] && kern_rd[s]) && !(ext_we[s] && ext_rd[s]));
    a_kernel_bank_unowned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) kern_we[s] |-> side_state_r[s] == SIDE_LOAD);
    a_ext_bank_loading :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ext_we[s] |-> side_loading[s]);
    a_free_after_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_loading[s] && !(fin_pend_r && wr_side_r == SIDE_W'(s)) && !i_srst_clear
        |=> side_state_r[s] != SIDE_FREE);
    a_free_after_release :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_owned[s] && !side_release[s] && !i_srst_clear |=> side_state_r[s] != SIDE_FREE);
    a_complete_on_intake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_take && free_side == SIDE_W'(s) && !i_srst_clear |=> !side_complete[s]);
  end
`endif

endmodule
