// LDPC encoding core

module ym_enc_core
  import ym_pkg::*;
  import ym_enc_core_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,

  // Information columns from ym_enc_in
  input  logic i_info_we,
  input  logic i_info_side,
  input  logic [4:0] i_info_col,
  input  logic [Z_MAX-1:0] i_info_data,

  // Block whose information side is complete
  input  logic i_blk_valid,
  output logic o_blk_ready,
  input  ym_enc_cb_t i_blk,
  input  logic i_blk_side,
  output logic o_info_release,
  output logic o_info_release_side,

  // Encoded block for ym_enc_rm
  output logic o_cw_valid,
  input  logic i_cw_ready,
  output ym_enc_cb_t o_cw,
  output logic o_cw_side,
  input  logic i_cw_release,
  input  logic i_cw_release_side,

  // Codeword read port
  input  logic i_cw_rd_en,
  input  logic i_cw_rd_side,
  input  logic [7:0] i_cw_rd_word,
  output logic [2*ENC_SEG_BITS-1:0] o_cw_rd_data
);

  typedef enum logic [1:0] {
    SIDE_FREE,
    SIDE_BUSY,
    SIDE_DONE,
    SIDE_RM
  } side_e;

  logic rst;

  assign rst = !i_rst_n || i_srst_clear;

  // Block records by codeword side
  side_e side_state_r [2];
  logic accept_side_r;
  logic handover_side_r;
  ym_enc_cb_t block_r [2];
  logic [1:0] info_side_r;
  logic [2:0] exponent_r [2];
  logic [3:0] base_r [2];
  ym_enc_setup_t setup [2];
  logic [1:0] setup_valid_r;
  logic [1:0] gen_pending_r;
  logic [1:0] write_pending_r;
  logic [1:0] gen_read_done_r;
  logic [1:0] write_read_done_r;
  logic [1:0] info_owned_r;
  logic release_r;
  logic release_side_r;

  logic accept;
  logic handover;
  logic setup_done;
  logic setup_done_tag;
  logic gen_take;
  logic gen_take_tag;
  logic write_take;
  logic write_take_tag;
  logic gen_info_done;
  logic gen_info_done_tag;
  logic write_info_done;
  logic write_info_done_tag;
  logic cw_done;
  logic cw_done_side;
  logic [1:0] release_ready;
  logic release_pick;

  assign o_blk_ready = !rst && (side_state_r[accept_side_r] == SIDE_FREE);
  assign accept = i_blk_valid && o_blk_ready;
  assign o_cw_valid = !rst && (side_state_r[handover_side_r] == SIDE_DONE);
  assign o_cw = block_r[handover_side_r];
  assign o_cw_side = handover_side_r;
  assign handover = o_cw_valid && i_cw_ready;
  assign o_info_release = release_r && !rst;
  assign o_info_release_side = release_side_r;

  // Release an information side after both of its readers are done with it
  assign release_ready = gen_read_done_r & write_read_done_r;
  assign release_pick = !release_ready[0];

  // Take blocks into alternate codeword sides and hand them over in the same order
  always_ff @(posedge i_clk) begin
    if (rst) begin
      side_state_r <= '{default: SIDE_FREE};
      accept_side_r <= 1'b0;
      handover_side_r <= 1'b0;
      setup_valid_r <= '0;
      gen_pending_r <= '0;
      write_pending_r <= '0;
      gen_read_done_r <= '0;
      write_read_done_r <= '0;
      info_owned_r <= '0;
      release_r <= 1'b0;
      release_side_r <= 1'b0;
    end else begin
      if (accept) begin
        side_state_r[accept_side_r] <= SIDE_BUSY;
        accept_side_r <= !accept_side_r;
        setup_valid_r[accept_side_r] <= 1'b0;
        gen_pending_r[accept_side_r] <= 1'b1;
        write_pending_r[accept_side_r] <= 1'b1;
        info_owned_r[i_blk_side] <= 1'b1;
      end
      if (setup_done) setup_valid_r[setup_done_tag] <= 1'b1;
      if (gen_take) gen_pending_r[gen_take_tag] <= 1'b0;
      if (write_take) write_pending_r[write_take_tag] <= 1'b0;
      if (gen_info_done) gen_read_done_r[gen_info_done_tag] <= 1'b1;
      if (write_info_done) write_read_done_r[write_info_done_tag] <= 1'b1;
      release_r <= (release_ready != '0);
      if (release_ready != '0) begin
        gen_read_done_r[release_pick] <= 1'b0;
        write_read_done_r[release_pick] <= 1'b0;
        info_owned_r[info_side_r[release_pick]] <= 1'b0;
        release_side_r <= info_side_r[release_pick];
      end
      if (cw_done) side_state_r[cw_done_side] <= SIDE_DONE;
      if (handover) begin
        side_state_r[handover_side_r] <= SIDE_RM;
        handover_side_r <= !handover_side_r;
      end
      if (i_cw_release && (side_state_r[i_cw_release_side] == SIDE_RM)) begin
        side_state_r[i_cw_release_side] <= SIDE_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      block_r[accept_side_r] <= i_blk;
      info_side_r[accept_side_r] <= i_blk_side;
      exponent_r[accept_side_r] <= zc_exponent(i_blk.zc, i_blk.ils);
      base_r[accept_side_r] <= 4'(set_base(i_blk.ils));
    end
  end

  // Derive the selection range and the solve shifts
  ym_enc_core_setup u_setup (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_start(accept),
    .i_start_tag(accept_side_r),
    .i_block(block_r),
    .i_exponent(exponent_r),
    .i_base(base_r),
    .o_done(setup_done),
    .o_done_tag(setup_done_tag),
    .o_setup(setup)
  );

  // Circulant stream
  logic gen_valid;
  ym_enc_circulant_t gen_circulant;
  logic advance;

  ym_enc_core_gen u_gen (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_pending(gen_pending_r),
    .o_take(gen_take),
    .o_take_tag(gen_take_tag),
    .i_block(block_r),
    .i_exponent(exponent_r),
    .i_base(base_r),
    .i_setup(setup),
    .i_setup_valid(setup_valid_r),
    .i_advance(advance),
    .o_valid(gen_valid),
    .o_circulant(gen_circulant)
  );

  // Information buffer
  logic info_rd_a_en;
  logic info_rd_a_side;
  logic [4:0] info_rd_a_col;
  logic [Z_MAX-1:0] info_rd_a_data;
  logic info_rd_b_en;
  logic info_rd_b_side;
  logic [4:0] info_rd_b_col;
  logic [Z_MAX-1:0] info_rd_b_data;

  ym_enc_ibuf #(
    .Z_MAX(Z_MAX)
  ) u_ibuf (
    .i_clk(i_clk),
    .i_wr_en(i_info_we),
    .i_wr_side(i_info_side),
    .i_wr_col(i_info_col),
    .i_wr_data(i_info_data),
    .i_rd_a_en(info_rd_a_en),
    .i_rd_a_side(info_rd_a_side),
    .i_rd_a_col(info_rd_a_col),
    .o_rd_a_data(info_rd_a_data),
    .i_rd_b_en(info_rd_b_en),
    .i_rd_b_side(info_rd_b_side),
    .i_rd_b_col(info_rd_b_col),
    .o_rd_b_data(info_rd_b_data)
  );

  // Circulants, solve and extension rows
  logic [ZC_W-1:0] zc [2];
  logic [1:0] bg2;
  logic [1:0] no_ext;
  logic [PARITY_COLS-1:0][Z_MAX-1:0] parity;
  logic parity_valid;
  logic parity_tag;
  logic parity_free;
  logic ext_valid;
  logic ext_last;
  logic [Z_MAX-1:0] ext_data;
  logic ext_pop;

  for (genvar s = 0; s < 2; s++) begin : g_side
    assign zc[s] = block_r[s].zc;
    assign bg2[s] = block_r[s].bg2;
    assign no_ext[s] = setup[s].no_ext;
  end

  ym_enc_core_dp #(
    .Z_MAX(Z_MAX)
  ) u_dp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(gen_valid),
    .i_circulant(gen_circulant),
    .o_advance(advance),
    .i_zc(zc),
    .i_setup(setup),
    .i_info_side(info_side_r),
    .o_info_rd_en(info_rd_a_en),
    .o_info_rd_side(info_rd_a_side),
    .o_info_rd_col(info_rd_a_col),
    .i_info_rd_data(info_rd_a_data),
    .o_info_done(gen_info_done),
    .o_info_done_tag(gen_info_done_tag),
    .o_parity(parity),
    .o_parity_valid(parity_valid),
    .o_parity_tag(parity_tag),
    .i_parity_free(parity_free),
    .o_ext_valid(ext_valid),
    .o_ext_last(ext_last),
    .o_ext_data(ext_data),
    .i_ext_pop(ext_pop)
  );

  // Circular-buffer columns in ascending order
  logic col_valid;
  logic col_side;
  logic [POS_W-1:0] col_position;
  logic [ZC_W-1:0] col_zc;
  logic [Z_MAX-1:0] col_data;
  logic col_last;

  ym_enc_core_wr #(
    .Z_MAX(Z_MAX)
  ) u_wr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_pending(write_pending_r),
    .o_take(write_take),
    .o_take_tag(write_take_tag),
    .i_zc(zc),
    .i_bg2(bg2),
    .i_info_side(info_side_r),
    .i_no_ext(no_ext),
    .o_info_rd_en(info_rd_b_en),
    .o_info_rd_side(info_rd_b_side),
    .o_info_rd_col(info_rd_b_col),
    .i_info_rd_data(info_rd_b_data),
    .o_info_done(write_info_done),
    .o_info_done_tag(write_info_done_tag),
    .i_parity(parity),
    .i_parity_valid(parity_valid),
    .i_parity_tag(parity_tag),
    .o_parity_free(parity_free),
    .i_ext_valid(ext_valid),
    .i_ext_last(ext_last),
    .i_ext_data(ext_data),
    .o_ext_pop(ext_pop),
    .o_col_valid(col_valid),
    .o_col_side(col_side),
    .o_col_position(col_position),
    .o_col_zc(col_zc),
    .o_col_data(col_data),
    .o_col_last(col_last)
  );

  // Codeword buffer
  ym_enc_cwbuf #(
    .Z_MAX(Z_MAX)
  ) u_cwbuf (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_col_valid(col_valid),
    .i_col_side(col_side),
    .i_col_position(col_position),
    .i_col_zc(col_zc),
    .i_col_data(col_data),
    .i_col_last(col_last),
    .o_done(cw_done),
    .o_done_side(cw_done_side),
    .i_rd_en(i_cw_rd_en),
    .i_rd_side(i_cw_rd_side),
    .i_rd_word(i_cw_rd_word),
    .o_rd_data(o_cw_rd_data)
  );

  // The encode soft reset needs no quiesce phase here, because the core has no bus traffic
  logic unused_quiesce;

  assign unused_quiesce = i_srst_quiesce;

`ifndef SYNTHESIS
  // No transfer while in reset
  a_quiet_in_reset :
  assert property (@(posedge i_clk) rst |-> !o_blk_ready && !o_cw_valid && !o_info_release);

  // An offer left waiting by the clear cycle may be dropped with the clear
  a_blk_stable :
  assert property (@(posedge i_clk) disable iff (rst) i_blk_valid && !o_blk_ready && !rst |=> i_blk_valid && $stable(
      i_blk
  ) && $stable(
      i_blk_side
  ));

  a_cw_stable :
  assert property (@(posedge i_clk) disable iff (rst) o_cw_valid && !i_cw_ready && !rst |=> o_cw_valid && $stable(
      o_cw
  ) && $stable(
      o_cw_side
  ));

  // Information sides: written only while free, read only while owned
  a_info_column :
  assert property (@(posedge i_clk) disable iff (rst) i_info_we |-> (i_info_col < 5'(BG1_INFO_COLS)));

  a_info_write_free :
  assert property (@(posedge i_clk) disable iff (rst) i_info_we |-> !info_owned_r[i_info_side]);

  a_info_accept_free :
  assert property (@(posedge i_clk) disable iff (rst) accept |-> !info_owned_r[i_blk_side]);

  a_info_read_a_owned :
  assert property (@(posedge i_clk) disable iff (rst) info_rd_a_en |-> info_owned_r[info_rd_a_side]);

  a_info_read_b_owned :
  assert property (@(posedge i_clk) disable iff (rst) info_rd_b_en |-> info_owned_r[info_rd_b_side]);

  // Codeword sides: written only while the core owns them, read and released by the rate
  // matcher only while it owns them
  a_cw_write_owned :
  assert property (@(posedge i_clk) disable iff (rst) col_valid |-> (side_state_r[col_side] == SIDE_BUSY));

  a_cw_done_owned :
  assert property (@(posedge i_clk) disable iff (rst) cw_done |-> (side_state_r[cw_done_side] == SIDE_BUSY));

  a_cw_read_owned :
  assert property (@(posedge i_clk) disable iff (rst) i_cw_rd_en |-> (side_state_r[i_cw_rd_side] == SIDE_RM));

  a_cw_release_owned :
  assert property (@(posedge i_clk) disable iff (rst) i_cw_release |-> (side_state_r[i_cw_release_side] == SIDE_RM));

  // Check the side at the banks too, because the RAM write lags the column by two cycles.
  // Every bank address carries the same side bit.
  logic cw_ram_write_side;

  assign cw_ram_write_side = u_cwbuf.bank_waddr_r[0][$bits(u_cwbuf.bank_waddr_r[0])-1];

  a_cw_ram_write_owned :
  assert property (@(posedge i_clk) disable iff (rst)
    (u_cwbuf.bank_we_r != '0) |-> (side_state_r[cw_ram_write_side] == SIDE_BUSY));

  // Expect the releases in hand-over order, which alternates between the sides
  logic cw_release_next_r;

  always_ff @(posedge i_clk) begin
    if (rst) cw_release_next_r <= 1'b0;
    else if (i_cw_release) cw_release_next_r <= !cw_release_next_r;
  end

  a_cw_release_in_order :
  assert property (@(posedge i_clk) disable iff (rst) i_cw_release |-> (i_cw_release_side == cw_release_next_r));

  // A block is read from both ports before its information side goes back
  a_release_after_reads :
  assert property (@(posedge i_clk) disable iff (rst) (release_ready != '0) |-> info_owned_r[info_side_r[release_pick]]);
`endif

endmodule
