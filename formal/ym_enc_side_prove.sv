// Codeword side ownership proof of ym_enc_core and ym_enc_rm

module ym_enc_side_prove
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 16,
  parameter bit COVER_PATH = 1'b0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Information side hand-over from the payload unit
  input  logic i_info_we,
  input  logic i_info_side,
  input  logic [4:0] i_info_col,
  input  logic [Z_MAX-1:0] i_info_data,
  input  logic i_blk_valid,
  input  ym_enc_cb_t i_blk,
  input  logic i_blk_side,

  // Bit output toward the write-out
  input  logic i_bits_ready
);

  localparam int unsigned SEQ_W = 3;
  localparam int unsigned BANKS = ENC_CW_BANKS;
  localparam int unsigned WORDS = (CB_COLS * Z_MAX + ENC_SEG_BITS - 1) / ENC_SEG_BITS;
  localparam int unsigned SIDE_BIT = $clog2((WORDS + BANKS) / BANKS);
  localparam logic [1:0] SIDE_FREE = 2'd0;
  localparam logic [1:0] SIDE_BUSY = 2'd1;
  localparam logic [1:0] SIDE_DONE = 2'd2;
  localparam logic [1:0] SIDE_RM = 2'd3;

  // Core and rate matcher, joined at the codeword hand-over and read port
  logic blk_ready;
  logic info_release;
  logic info_release_side;
  logic cw_valid;
  logic cw_ready;
  ym_enc_cb_t cw;
  logic cw_side;
  logic cw_release;
  logic cw_release_side;
  logic cw_rd_en;
  logic cw_rd_side;
  logic [7:0] cw_rd_word;
  logic [2*ENC_SEG_BITS-1:0] cw_rd_data;
  logic bits_valid;
  logic [ENC_SEG_BITS-1:0] bits_data;
  logic [7:0] bits_count;
  logic bits_blk_last;
  logic bits_tb_last;
  logic perf_block;

  ym_enc_core #(
    .Z_MAX(Z_MAX)
  ) u_core (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(1'b0),
    .i_srst_clear(i_clr),
    .i_info_we(i_info_we),
    .i_info_side(i_info_side),
    .i_info_col(i_info_col),
    .i_info_data(i_info_data),
    .i_blk_valid(i_blk_valid),
    .o_blk_ready(blk_ready),
    .i_blk(i_blk),
    .i_blk_side(i_blk_side),
    .o_info_release(info_release),
    .o_info_release_side(info_release_side),
    .o_cw_valid(cw_valid),
    .i_cw_ready(cw_ready),
    .o_cw(cw),
    .o_cw_side(cw_side),
    .i_cw_release(cw_release),
    .i_cw_release_side(cw_release_side),
    .i_cw_rd_en(cw_rd_en),
    .i_cw_rd_side(cw_rd_side),
    .i_cw_rd_word(cw_rd_word),
    .o_cw_rd_data(cw_rd_data)
  );

  ym_enc_rm #(
    .Z_MAX(Z_MAX)
  ) u_rm (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(1'b0),
    .i_srst_clear(i_clr),
    .i_cw_valid(cw_valid),
    .o_cw_ready(cw_ready),
    .i_cw(cw),
    .i_cw_side(cw_side),
    .o_cw_release(cw_release),
    .o_cw_release_side(cw_release_side),
    .o_cw_rd_en(cw_rd_en),
    .o_cw_rd_side(cw_rd_side),
    .o_cw_rd_word(cw_rd_word),
    .i_cw_rd_data(cw_rd_data),
    .o_bits_valid(bits_valid),
    .i_bits_ready(i_bits_ready),
    .o_bits_data(bits_data),
    .o_bits_count(bits_count),
    .o_bits_blk_last(bits_blk_last),
    .o_bits_tb_last(bits_tb_last),
    .o_perf_block(perf_block)
  );

  // Reset in the first cycle
  logic init_r = 1'b1;
  logic armed_r = 1'b0;
  logic clear;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    armed_r <= armed_r || !i_rst_n;
  end

  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  assign clear = !i_rst_n || i_clr;

  // Number the blocks handed to the rate matcher and follow each side's owner
  logic handover;
  logic [1:0] owned_r;
  logic [1:0][SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0] head_r;
  logic [SEQ_W-1:0] tail_r;
  logic [SEQ_W-1:0] read_seq_r;

  assign handover = cw_valid && cw_ready;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      owned_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      read_seq_r <= '1;
    end else begin
      if (handover) begin
        owned_r[cw_side] <= 1'b1;
        seq_r[cw_side] <= tail_r;
        tail_r <= tail_r + 1'b1;
      end
      if (cw_release) begin
        owned_r[cw_release_side] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
      if (cw_rd_en) read_seq_r <= seq_r[cw_rd_side];
    end
  end

  // Core writes of the codeword RAMs
  logic [1:0] ram_write;

  always_comb begin
    ram_write = '0;
    for (int b = 0; b < int'(BANKS); b++) begin
      if (u_core.u_cwbuf.bank_we_r[b]) ram_write[u_core.u_cwbuf.bank_waddr_r[b][SIDE_BIT]] = 1'b1;
    end
  end

  // Properties
  a_write_not_owned :
  assert property (@(posedge i_clk) !armed_r || (ram_write & owned_r) == '0);
  a_handover_free :
  assert property (@(posedge i_clk) !armed_r || !handover || !owned_r[cw_side]);
  a_read_owned :
  assert property (@(posedge i_clk) !armed_r || !cw_rd_en || owned_r[cw_rd_side]);
  a_read_in_order :
  assert property (@(posedge i_clk) !armed_r || !cw_rd_en
    || seq_r[cw_rd_side] == read_seq_r || seq_r[cw_rd_side] == read_seq_r + 1'b1);
  a_release_in_order :
  assert property (@(posedge i_clk) !armed_r || !cw_release
    || (owned_r[cw_release_side] && seq_r[cw_release_side] == head_r));

  // Side states of the core
  logic [1:0][1:0] side_state;
  logic [1:0] active;

  assign side_state[0] = 2'(u_core.side_state_r[0]);
  assign side_state[1] = 2'(u_core.side_state_r[1]);
  assign active[0] = side_state[0] == SIDE_BUSY || side_state[0] == SIDE_DONE;
  assign active[1] = side_state[1] == SIDE_BUSY || side_state[1] == SIDE_DONE;

  a_owned_rm :
  assert property (@(posedge i_clk) !armed_r
    || (owned_r[0] == (side_state[0] == SIDE_RM) && owned_r[1] == (side_state[1] == SIDE_RM)));

  // Sides are accepted and handed over alternately, so the older active side is the next
  // one to be handed over
  logic older;
  logic younger;

  assign older = u_core.handover_side_r;
  assign younger = !u_core.handover_side_r;

  a_side_order :
  assert property (@(posedge i_clk) !armed_r
    || (u_core.accept_side_r == (older ^ (active[0] ^ active[1])) && (active[older] || !active[younger])
        && (side_state[younger] != SIDE_DONE || side_state[older] == SIDE_DONE)));

  // Stage of each side in the column writer: pending, writing, column stage, alignment stage,
  // done pulse, or finished
  logic wr_pending [2];
  logic wr_active [2];
  logic col_last [2];
  logic align_last [2];
  logic done_pulse [2];
  logic col_any [2];
  logic align_any [2];
  logic [2:0] phase [2];
  logic [2:0] phase_count [2];

  for (genvar s = 0; s < 2; s++) begin : g_phase
    assign wr_pending[s] = u_core.write_pending_r[s];
    assign wr_active[s] = u_core.u_wr.active_r && u_core.u_wr.tag_r == 1'(s);
    assign col_any[s] = u_core.u_wr.col_valid_r && u_core.u_wr.o_col_side == 1'(s);
    assign col_last[s] = col_any[s] && u_core.u_wr.o_col_last;
    assign align_any[s] = u_core.u_cwbuf.align_valid_r && u_core.u_cwbuf.align_side_r == 1'(s);
    assign align_last[s] = align_any[s] && u_core.u_cwbuf.align_last_r;
    assign done_pulse[s] = u_core.u_cwbuf.o_done && u_core.u_cwbuf.o_done_side == 1'(s);
    assign phase_count[s] = 3'(wr_pending[s]) + 3'(wr_active[s]) + 3'(col_last[s]) + 3'(align_last[s])
                          + 3'(done_pulse[s]);

    always_comb begin
      if (wr_pending[s]) phase[s] = 3'd0;
      else if (wr_active[s]) phase[s] = 3'd1;
      else if (col_last[s]) phase[s] = 3'd2;
      else if (align_last[s]) phase[s] = 3'd3;
      else if (done_pulse[s]) phase[s] = 3'd4;
      else phase[s] = 3'd5;
    end

    a_phase_once :
    assert property (@(posedge i_clk) !armed_r || phase_count[s] == 3'(side_state[s] == SIDE_BUSY));
    a_col_owner :
    assert property (@(posedge i_clk) !armed_r || !col_any[s] || col_last[s] || wr_active[s]);
    a_align_owner :
    assert property (@(posedge i_clk) !armed_r || !align_any[s] || align_last[s] || wr_active[s]
      || col_last[s]);
    a_ram_owner :
    assert property (@(posedge i_clk) !armed_r || !ram_write[s] || side_state[s] == SIDE_BUSY);
  end

  // The younger active side is behind the older one in the writer, and the writer takes
  // the older pending side first
  a_phase_order :
  assert property (@(posedge i_clk) !armed_r || !(active[0] && active[1])
    || phase[younger] < phase[older] || (wr_pending[0] && wr_pending[1]));
  a_writer_next :
  assert property (@(posedge i_clk) !armed_r
    || (u_core.u_wr.next_tag_r == (u_core.accept_side_r ^ (wr_pending[0] ^ wr_pending[1]))
        && (!(wr_pending[0] ^ wr_pending[1]) || wr_pending[!u_core.accept_side_r])
        && (!u_core.u_wr.active_r || u_core.u_wr.next_tag_r != u_core.u_wr.tag_r)));

  // Owned sides carry the numbers from the head to the tail
  a_owned_count :
  assert property (@(posedge i_clk) !armed_r
    || (tail_r - head_r == SEQ_W'(owned_r[0]) + SEQ_W'(owned_r[1])
        && (!owned_r[0] || seq_r[0] - head_r < tail_r - head_r)
        && (!owned_r[1] || seq_r[1] - head_r < tail_r - head_r)
        && (owned_r != 2'b11 || seq_r[0] != seq_r[1])));

  // The rate matcher's sides were handed over before the core's active ones
  a_rm_older :
  assert property (@(posedge i_clk) !armed_r
    || (owned_r == 2'b11 ? seq_r[older] == head_r : (owned_r == '0 || !owned_r[older])));

  // Blocks held by the rate matcher, oldest first: last reads in the read pipeline, the
  // walker and the setup
  logic release_valid;
  logic lat1_valid;
  logic lat0_valid;
  logic run_valid;
  logic lat1_last;
  logic lat0_last;
  logic run_last;
  logic walking;
  logic holding;
  logic [SEQ_W-1:0] lat1_seq;
  logic [SEQ_W-1:0] lat0_seq;
  logic [SEQ_W-1:0] run_seq;
  logic [SEQ_W-1:0] walk_seq;
  logic [SEQ_W-1:0] hold_seq;

  // Follow the reads through the latency stages of the rate matcher, whose metadata sits in
  // an array that the front end does not reach by name
  logic [1:0] lat_side_r;
  logic [1:0] lat_last_r;

  always_ff @(posedge i_clk) begin
    lat_side_r <= {lat_side_r[0], u_rm.run_meta_r.side};
    lat_last_r <= {lat_last_r[0], u_rm.run_meta_r.blk_last};
  end

  a_lat_meta :
  assert property (@(posedge i_clk) !armed_r || !u_rm.data_valid
    || (u_rm.data_meta.side == lat_side_r[1] && u_rm.data_meta.blk_last == lat_last_r[1]));

  assign release_valid = u_rm.o_cw_release;
  assign lat1_valid = u_rm.lat_valid_r[1];
  assign lat0_valid = u_rm.lat_valid_r[0];
  assign run_valid = u_rm.run_valid_r;
  assign lat1_last = lat1_valid && lat_last_r[1];
  assign lat0_last = lat0_valid && lat_last_r[0];
  assign run_last = run_valid && u_rm.run_meta_r.blk_last;
  assign walking = u_rm.u_select.walk_active_r;
  assign holding = 3'(u_rm.u_select.state_r) != 3'd0;
  assign lat1_seq = head_r + SEQ_W'(release_valid);
  assign lat0_seq = lat1_seq + SEQ_W'(lat1_last);
  assign run_seq = lat0_seq + SEQ_W'(lat0_last);
  assign walk_seq = run_seq + SEQ_W'(run_last);
  assign hold_seq = walk_seq + SEQ_W'(walking);

  a_held_count :
  assert property (@(posedge i_clk) !armed_r || tail_r == hold_seq + SEQ_W'(holding));
  a_release_seq :
  assert property (@(posedge i_clk) !armed_r || !release_valid
    || (owned_r[u_rm.o_cw_release_side] && seq_r[u_rm.o_cw_release_side] == head_r));
  a_lat1_seq :
  assert property (@(posedge i_clk) !armed_r || !lat1_valid
    || (owned_r[lat_side_r[1]] && seq_r[lat_side_r[1]] == lat1_seq));
  a_lat0_seq :
  assert property (@(posedge i_clk) !armed_r || !lat0_valid
    || (owned_r[lat_side_r[0]] && seq_r[lat_side_r[0]] == lat0_seq));
  a_run_seq :
  assert property (@(posedge i_clk) !armed_r || !run_valid
    || (owned_r[u_rm.run_meta_r.side] && seq_r[u_rm.run_meta_r.side] == run_seq));
  a_walk_seq :
  assert property (@(posedge i_clk) !armed_r || !walking
    || (owned_r[u_rm.side_r] && seq_r[u_rm.side_r] == walk_seq));
  a_hold_seq :
  assert property (@(posedge i_clk) !armed_r || !holding
    || (owned_r[u_rm.next_side_r] && seq_r[u_rm.next_side_r] == hold_seq));

  // The last read is the one of the youngest stage, or one of the walker's block
  a_read_seq :
  assert property (@(posedge i_clk) !armed_r
    || (lat0_valid ? read_seq_r == lat0_seq
        : lat1_valid ? read_seq_r == lat1_seq
        : release_valid ? read_seq_r == head_r
        : (read_seq_r == run_seq - 1'b1 || ((run_valid || walking) && read_seq_r == run_seq))));

  // Keep the cover short: one small block shape, no soft reset and a ready output
  if (COVER_PATH) begin : g_cover_path
    assume property (@(posedge i_clk) !i_clr && i_bits_ready);
    assume property (@(posedge i_clk) i_blk.bg2 && i_blk.zc == ZC_W'(2) && i_blk.ils == '0
      && i_blk.qm == 4'd1 && i_blk.e == E_W'(16) && i_blk.k0 == '0 && i_blk.ncb == NCB_W'(100)
      && i_blk.kprime == KP_W'(20));
  end

  // Reachability of a release while the core holds the next block
  c_release_busy :
  cover property (@(posedge i_clk) armed_r && !clear && cw_release && active[!cw_release_side]);

endmodule
