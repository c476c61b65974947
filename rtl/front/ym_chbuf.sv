// Ping-pong channel buffer

module ym_chbuf
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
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

  // Loaded side handed to the decoder
  output logic o_dec_blk_valid,
  input  logic i_dec_blk_ready,
  output ym_dec_blk_t o_dec_blk,

  // Kernel-bank read port
  input  logic i_ch_rd0_en,
  input  logic i_ch_rd0_side,
  input  logic [COL_W-1:0] i_ch_rd0_col,
  output logic [Z_MAX*CH_W-1:0] o_ch_rd0_data,

  // Extension-bank read port
  input  logic i_ch_rd1_en,
  input  logic i_ch_rd1_side,
  input  logic [COL_W-1:0] i_ch_rd1_col,
  output logic [Z_MAX*CH_W-1:0] o_ch_rd1_data,

  input  logic i_dec_release,
  input  logic i_dec_release_side,

  // Sides whose block is wholly loaded
  output logic [1:0] o_side_complete
);

  localparam int unsigned LANES = WORD_POS;
  localparam int unsigned COL_BITS = Z_MAX * CH_W;
  localparam int unsigned KERN_DEPTH = BG1_INFO_COLS + 2;
  localparam int unsigned EXT_DEPTH = CB_COLS - KERN_DEPTH;
  localparam int unsigned KADDR_W = $clog2(KERN_DEPTH);
  localparam int unsigned EADDR_W = $clog2(EXT_DEPTH);
  localparam int unsigned POS_W = NCB_W + 2;
  localparam int unsigned WORDS_MAX = (Z_MAX + LANES - 1) / LANES;

  // A side is loading until its last column is written, and owned by the
  // decoder from the hand-over to the release. It is free only when both end.
  typedef enum logic [2:0] {
    SIDE_FREE,
    SIDE_LOAD,
    SIDE_KERNEL,
    SIDE_FULL,
    SIDE_DEC_LOAD,
    SIDE_DEC,
    SIDE_DONE_LOAD
  } side_state_t;

  side_state_t side_state_r [2];
  ym_cb_ctx_t side_ctx_r [2];
  logic [EXT_ROWS-1:0] side_active_r [2];
  logic [1:0] side_kfinal_r;
  logic [1:0] side_bg2_r;

  // Loader
  logic loading_r;
  logic load_side_r;
  logic dec_side_r;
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
  logic wr_side_r;
  logic [COL_W-1:0] wr_col_r;
  logic fin_pend_r;
  logic kern_pend_r;

  logic blk_take;
  logic word_take;
  logic dec_take;
  logic [1:0] side_loading;
  logic [1:0] side_owned;
  logic [1:0] side_offer;
  logic signed [POS_W-1:0] filler_from;
  logic signed [ZC_W+1:0] lane_limit;
  logic [CH_W-1:0] word_val [LANES];
  logic [COL_BITS-1:0] wr_data;
  logic wr_ext;
  logic [KADDR_W-1:0] wr_kaddr;
  logic [EADDR_W-1:0] wr_eaddr;
  logic [EADDR_W-1:0] rd1_addr;
  logic rd0_side_r;
  logic rd1_side_r;
  logic [COL_BITS-1:0] kern_rdata [2];
  logic [COL_BITS-1:0] ext_rdata [2];
  logic [1:0] kern_en;
  logic [1:0] kern_we;
  logic [1:0] ext_en;
  logic [1:0] ext_we;

  // Start loading a block into the free side
  assign blk_take = i_ch_blk_valid && o_ch_blk_ready;
  assign o_ch_blk_ready = i_rst_n && !loading_r && (side_state_r[load_side_r] == SIDE_FREE);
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
      side_ctx_r[load_side_r] <= i_ch_blk.ctx;
      side_kfinal_r[load_side_r] <= i_ch_blk.kernel_final;
      side_bg2_r[load_side_r] <= i_ch_blk.ctx.bg2;
      for (int r = 0; r < EXT_ROWS; r++) begin
        if (i_ch_blk.ctx.bg2) begin
          side_active_r[load_side_r][r] <= (r < BG2_ROWS - CORE_ROWS) && i_ch_blk.rx_map[BG2_INFO_COLS+2+r];
        end else begin
          side_active_r[load_side_r][r] <= i_ch_blk.rx_map[BG1_INFO_COLS+2+r];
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
      load_side_r <= 1'b0;
      wr_pend_r <= 1'b0;
      fin_pend_r <= 1'b0;
      kern_pend_r <= 1'b0;
    end else begin
      wr_pend_r <= word_take && i_ch_word.col_last;
      fin_pend_r <= word_take && i_ch_word.blk_last;
      kern_pend_r <= word_take && i_ch_word.col_last && (i_ch_word.col == kern_last_col_r);
      if (blk_take) begin
        loading_r <= 1'b1;
      end else if (word_take && i_ch_word.blk_last) begin
        loading_r <= 1'b0;
        load_side_r <= !load_side_r;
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
  assign rd1_addr = EADDR_W'(i_ch_rd1_col - (side_bg2_r[i_ch_rd1_side] ?
                                             COL_W'(BG2_INFO_COLS + 2) :
                                             COL_W'(BG1_INFO_COLS + 2)));

  // Side ownership. A kernel-final side is offered once its last kernel column
  // is written, and the decoder may release it before its load has ended.
  assign dec_take = o_dec_blk_valid && i_dec_blk_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      side_state_r[0] <= SIDE_FREE;
      side_state_r[1] <= SIDE_FREE;
      dec_side_r <= 1'b0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        logic fin;
        logic kern;
        logic take;
        logic release_side;
        fin = fin_pend_r && (wr_side_r == 1'(s));
        kern = kern_pend_r && (wr_side_r == 1'(s)) && side_kfinal_r[s];
        take = dec_take && (dec_side_r == 1'(s));
        release_side = i_dec_release && (i_dec_release_side == 1'(s));
        case (side_state_r[s])
          SIDE_FREE: if (blk_take && load_side_r == 1'(s)) side_state_r[s] <= SIDE_LOAD;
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
            if (fin) side_state_r[s] <= release_side ? SIDE_FREE : SIDE_DEC;
            else if (release_side) side_state_r[s] <= SIDE_DONE_LOAD;
          end
          SIDE_DEC: if (release_side) side_state_r[s] <= SIDE_FREE;
          SIDE_DONE_LOAD: if (fin) side_state_r[s] <= SIDE_FREE;
          default: side_state_r[s] <= SIDE_FREE;
        endcase
      end
      if (dec_take) dec_side_r <= !dec_side_r;
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      side_loading[s] = (side_state_r[s] == SIDE_LOAD) || (side_state_r[s] == SIDE_KERNEL) ||
                        (side_state_r[s] == SIDE_DEC_LOAD) || (side_state_r[s] == SIDE_DONE_LOAD);
      side_owned[s] = (side_state_r[s] == SIDE_DEC_LOAD) || (side_state_r[s] == SIDE_DEC);
      side_offer[s] = (side_state_r[s] == SIDE_KERNEL) || (side_state_r[s] == SIDE_FULL);
      o_side_complete[s] = (side_state_r[s] == SIDE_FULL) || (side_state_r[s] == SIDE_DEC);
    end
  end

  assign o_dec_blk_valid = i_rst_n && side_offer[dec_side_r];
  assign o_dec_blk.ctx = side_ctx_r[dec_side_r];
  assign o_dec_blk.side = dec_side_r;
  assign o_dec_blk.active_ext = side_active_r[dec_side_r];
  assign o_dec_blk.kernel_final = side_kfinal_r[dec_side_r];

  // One single-port RAM per side and bank, so loading and decoding never meet
  for (genvar s = 0; s < 2; s++) begin : g_side
    assign kern_we[s] = wr_pend_r && (wr_side_r == 1'(s)) && !wr_ext;
    assign ext_we[s] = wr_pend_r && (wr_side_r == 1'(s)) && wr_ext;
    assign kern_en[s] = kern_we[s] || (i_ch_rd0_en && i_ch_rd0_side == 1'(s));
    assign ext_en[s] = ext_we[s] || (i_ch_rd1_en && i_ch_rd1_side == 1'(s));

    ym_ram_1rw #(
      .WIDTH(COL_BITS),
      .DEPTH(KERN_DEPTH)
    ) u_kern (
      .i_clk(i_clk),
      .i_en(kern_en[s]),
      .i_we(kern_we[s]),
      .i_addr(kern_we[s] ? wr_kaddr : KADDR_W'(i_ch_rd0_col)),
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

  always_ff @(posedge i_clk) begin
    if (i_ch_rd0_en) rd0_side_r <= i_ch_rd0_side;
    if (i_ch_rd1_en) rd1_side_r <= i_ch_rd1_side;
  end

  assign o_ch_rd0_data = rd0_side_r ? kern_rdata[1] : kern_rdata[0];
  assign o_ch_rd1_data = rd1_side_r ? ext_rdata[1] : ext_rdata[0];

`ifndef SYNTHESIS
  a_dec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dec_blk_valid && !i_dec_blk_ready && !i_srst_clear |=> o_dec_blk_valid && $stable(
      o_dec_blk
  ));
  a_write_own_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_pend_r |-> side_loading[wr_side_r]);
  a_no_decoder_side_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_take |-> side_loading[load_side_r] && !o_side_complete[load_side_r]);
  a_rd0_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ch_rd0_en |-> side_owned[i_ch_rd0_side] && i_ch_rd0_col < COL_W'(KERN_DEPTH));
  a_rd1_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ch_rd1_en |-> side_owned[i_ch_rd1_side]);
  a_rd1_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ch_rd1_en |-> o_side_complete[i_ch_rd1_side]);
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_release |-> side_owned[i_dec_release_side]);
  a_offer_kernel_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dec_blk_valid && !o_side_complete[dec_side_r] |-> side_kfinal_r[dec_side_r]);
  a_load_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    blk_take |-> side_state_r[load_side_r] == SIDE_FREE && !loading_r);
  a_no_port_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(kern_we[0] && i_ch_rd0_en && !i_ch_rd0_side) && !(kern_we[1] && i_ch_rd0_en && i_ch_rd0_side) &&
    !(ext_we[0] && i_ch_rd1_en && !i_ch_rd1_side) && !(ext_we[1] && i_ch_rd1_en && i_ch_rd1_side));
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_take |-> i_ch_word.col < COL_W'(CB_COLS) && 32'(i_ch_word.word) < WORDS_MAX);
  a_col_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_take && !i_ch_word.col_last |=> !word_take || i_ch_word.col == $past(
      i_ch_word.col
  ));

  for (genvar s = 0; s < 2; s++) begin : g_side_check
    a_kernel_bank_unowned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) kern_we[s] |-> side_state_r[s] == SIDE_LOAD);
    a_ext_bank_loading :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ext_we[s] |-> side_loading[s]);
    a_free_after_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_loading[s] && !(fin_pend_r && wr_side_r == 1'(s)) && !i_srst_clear
        |=> side_state_r[s] != SIDE_FREE);
    a_free_after_release :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_owned[s] && !(i_dec_release && i_dec_release_side == 1'(s)) && !i_srst_clear
        |=> side_state_r[s] != SIDE_FREE);
    a_complete_on_intake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_take && load_side_r == 1'(s) && !i_srst_clear |=> !o_side_complete[s]);
  end
`endif

endmodule
