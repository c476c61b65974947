// LLR stream intake and de-interleaver

module ym_ingress
  import ym_pkg::*;
#(
  /* verilator lint_off UNUSEDPARAM */
  // Kept so that every front-end unit takes the same build parameter
  parameter int unsigned Z_MAX = 384
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,

  // LLR stream
  input  logic i_s_axis_llr_tvalid,
  output logic o_s_axis_llr_tready,
  input  logic [AXI_DATA_W-1:0] i_s_axis_llr_tdata,
  input  logic [TAG_W-1:0] i_s_axis_llr_tuser,
  input  logic i_s_axis_llr_tlast,

  // Transport-block records
  input  logic i_tb_ing_valid,
  output logic o_tb_ing_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the stream and block-split fields of the record are used here
  input  ym_tb_ctx_t i_tb_ing,
  /* verilator lint_on UNUSEDSIGNAL */

  // Row segments
  output logic o_seg_valid,
  input  logic i_seg_ready,
  output ym_seg_t o_seg,

  // Transport-block outcome
  output logic o_ing_done_valid,
  input  logic i_ing_done_ready,
  output ym_tb_done_t o_ing_done,

  output logic o_tag_drop
);

  localparam int unsigned CNT_W = 7;
  localparam int unsigned LANES = WORD_POS;

  // Block-split parameters travelling with the first beat of a transport block
  localparam int unsigned PARAM_W = 2 * CB_IDX_W + 4 * E_W + 4;

  // Head record
  logic rec_valid_r;
  logic rec_ready_r;
  logic [TAG_W-1:0] rec_tag_r;
  logic rec_desc_err_r;
  logic [7:0] rec_scale_r;
  logic [3:0] rec_qm_r;
  logic [CB_IDX_W-1:0] rec_num_cb_r;
  logic [CB_IDX_W-1:0] rec_num_lo_r;
  logic [E_W-1:0] rec_e_lo_r;
  logic [E_W-1:0] rec_e_hi_r;
  logic [E_W-1:0] rec_eq_lo_r;
  logic [E_W-1:0] rec_eq_hi_r;

  // Packet state
  logic in_pkt_r;
  logic acc_r;
  logic own_drop_r;
  logic fill_r;
  logic err_r;
  logic first_beat_r;
  logic [G_W-1:0] left_r;
  logic tag_drop_r;

  // Outcome
  logic done_valid_r;
  ym_tb_done_t done_r;

  // Capture stage
  logic cap_valid_r;
  logic [AXI_DATA_W-1:0] cap_data_r;
  logic [CNT_W-1:0] cap_count_r;
  logic cap_first_r;
  logic [7:0] cap_scale_r;
  logic [PARAM_W-1:0] cap_param_r;

  // Scaled beat
  logic [AXI_DATA_W-1:0] scaled;
  logic skid_ready;
  logic beat_valid;
  logic beat_ready;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [CNT_W-1:0] beat_count;
  logic beat_first;
  logic [PARAM_W-1:0] beat_param;

  // Aligned chunks
  logic chunk_valid;
  logic chunk_ready;
  logic [AXI_DATA_W-1:0] chunk_data;
  logic [CNT_W-1:0] chunk_count;
  logic chunk_blk_first;
  logic chunk_blk_last;
  logic [CB_IDX_W-1:0] chunk_cb_idx;
  logic [3:0] chunk_qm;
  logic [E_W-1:0] chunk_eq;

  logic cap_free;
  logic drop_beat;
  logic beat_fire;
  logic first_beat;
  logic tag_match;
  logic ours;
  logic emit;
  logic finish;
  logic [CNT_W-1:0] emit_count;
  logic [G_W-1:0] left_after;

  // Divide a block length by Qm; E is a multiple of Qm, so the division by 3 is
  // an exact multiply by the inverse of 3 modulo 2^23.
  function automatic logic [E_W-1:0] per_row(input logic [E_W-1:0] e, input logic [3:0] qm);
    logic [E_W-2:0] third;
    third = e[E_W-1:1] * 23'h2A_AAAB;
    case (qm)
      4'd2: return e >> 1;
      4'd4: return e >> 2;
      4'd6: return {1'b0, third};
      4'd8: return e >> 3;
      default: return e;
    endcase
  endfunction

  // Scale one LLR: sat127(floor((x * scale + 16) / 32))
  function automatic logic [LLR_W-1:0] scale_llr(input logic [LLR_W-1:0] x, input logic [7:0] scale);
    logic signed [16:0] product;
    logic signed [11:0] shifted;
    product = $signed(x) * $signed({1'b0, scale}) + 17'sd16;
    shifted = 12'(product >>> 5);
    if (shifted > 12'sd127) return 8'sd127;
    if (shifted < -12'sd127) return -8'sd127;
    return shifted[LLR_W-1:0];
  endfunction

  // Stream acceptance. The rest of a packet that is not ours (wrong tag, illegal
  // descriptor, long tail, or cut by a soft reset) is dropped without a record.
  assign cap_free = !cap_valid_r || skid_ready;
  assign drop_beat = in_pkt_r && !acc_r;
  assign o_s_axis_llr_tready = i_rst_n && !i_srst_quiesce &&
                               (drop_beat || (rec_valid_r && rec_ready_r && !fill_r && !done_valid_r &&
                                              cap_free));
  assign beat_fire = i_s_axis_llr_tvalid && o_s_axis_llr_tready;
  assign first_beat = !in_pkt_r;
  assign tag_match = (i_s_axis_llr_tuser == rec_tag_r);
  assign ours = beat_fire && (acc_r || (first_beat && tag_match && !rec_desc_err_r));

  // Emit a beat for our packet or a zero beat after a short one
  assign emit = ours || (fill_r && cap_free && !done_valid_r);
  assign emit_count = (left_r > G_W'(LANES)) ? CNT_W'(LANES) : CNT_W'(left_r);
  assign left_after = left_r - G_W'(emit_count);

  always_comb begin
    finish = 1'b0;
    if (ours && left_after == '0 && i_s_axis_llr_tlast) finish = 1'b1;
    if (fill_r && emit && left_after == '0) finish = 1'b1;
    if (beat_fire && first_beat && tag_match && rec_desc_err_r && i_s_axis_llr_tlast) begin
      finish = 1'b1;
    end
    if (beat_fire && !first_beat && !acc_r && own_drop_r && i_s_axis_llr_tlast) finish = 1'b1;
  end

  assign o_tb_ing_ready = i_rst_n && !rec_valid_r && !i_srst_quiesce;

  // Record intake and per-row lengths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      rec_valid_r <= 1'b0;
      rec_ready_r <= 1'b0;
    end else begin
      if (i_tb_ing_valid && o_tb_ing_ready) begin
        rec_valid_r <= 1'b1;
        rec_ready_r <= 1'b0;
      end else if (rec_valid_r && !rec_ready_r) begin
        rec_ready_r <= 1'b1;
      end else if (done_valid_r && i_ing_done_ready) begin
        rec_valid_r <= 1'b0;
        rec_ready_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tb_ing_valid && o_tb_ing_ready) begin
      rec_tag_r <= i_tb_ing.job.tag;
      rec_desc_err_r <= i_tb_ing.desc_err;
      rec_scale_r <= i_tb_ing.job.llr_scale;
      rec_qm_r <= i_tb_ing.job.qm;
      rec_num_cb_r <= i_tb_ing.num_cb;
      rec_num_lo_r <= i_tb_ing.num_lo;
      rec_e_lo_r <= i_tb_ing.e_lo;
      rec_e_hi_r <= i_tb_ing.e_hi;
    end
    if (rec_valid_r && !rec_ready_r) begin
      rec_eq_lo_r <= per_row(rec_e_lo_r, rec_qm_r);
      rec_eq_hi_r <= per_row(rec_e_hi_r, rec_qm_r);
    end
  end

  // In-packet flag; a soft reset leaves it alone so a cut packet is discarded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pkt_r <= 1'b0;
    end else if (beat_fire) begin
      in_pkt_r <= !i_s_axis_llr_tlast;
    end
  end

  // Packet bookkeeping of the head record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      acc_r <= 1'b0;
      own_drop_r <= 1'b0;
      fill_r <= 1'b0;
      err_r <= 1'b0;
      first_beat_r <= 1'b1;
      left_r <= '0;
      tag_drop_r <= 1'b0;
    end else begin
      tag_drop_r <= beat_fire && first_beat && !tag_match;

      if (i_tb_ing_valid && o_tb_ing_ready) begin
        left_r <= i_tb_ing.job.g;
        err_r <= 1'b0;
        first_beat_r <= 1'b1;
      end

      if (emit) begin
        left_r <= left_after;
        first_beat_r <= 1'b0;
      end

      // Our packet
      if (ours) begin
        if (left_after == '0) begin
          acc_r <= 1'b0;
          if (!i_s_axis_llr_tlast) begin
            own_drop_r <= 1'b1;
            err_r <= 1'b1;
          end
        end else if (i_s_axis_llr_tlast) begin
          acc_r <= 1'b0;
          fill_r <= 1'b1;
          err_r <= 1'b1;
        end else begin
          acc_r <= 1'b1;
        end
      end

      // Packet of a descriptor error
      if (beat_fire && first_beat && tag_match && rec_desc_err_r && !i_s_axis_llr_tlast) begin
        own_drop_r <= 1'b1;
      end

      if (beat_fire && !first_beat && !acc_r && i_s_axis_llr_tlast) own_drop_r <= 1'b0;

      if (fill_r && emit && left_after == '0) fill_r <= 1'b0;
    end
  end

  // Outcome
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      done_valid_r <= 1'b0;
    end else if (finish) begin
      done_valid_r <= 1'b1;
    end else if (i_ing_done_ready) begin
      done_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish) begin
      done_r.tag <= rec_tag_r;
      done_r.err <= err_r;
      done_r.tb_crc_ok <= 1'b0;
    end
  end

  assign o_ing_done_valid = done_valid_r;
  assign o_ing_done = done_r;
  assign o_tag_drop = tag_drop_r;

  // Capture stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      cap_valid_r <= 1'b0;
    end else if (cap_free) begin
      cap_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_free && emit) begin
      cap_data_r <= fill_r ? '0 : i_s_axis_llr_tdata;
      cap_count_r <= emit_count;
      cap_first_r <= first_beat_r;
      cap_scale_r <= rec_scale_r;
      cap_param_r <= {rec_qm_r, rec_num_cb_r, rec_num_lo_r, rec_e_lo_r, rec_e_hi_r,
                      rec_eq_lo_r, rec_eq_hi_r};
    end
  end

  // Scale every lane
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      scaled[l*LLR_W+:LLR_W] = scale_llr(cap_data_r[l*LLR_W+:LLR_W], cap_scale_r);
    end
  end

  ym_skid #(
    .WIDTH(AXI_DATA_W + CNT_W + 1 + PARAM_W)
  ) u_beat_skid (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(cap_valid_r),
    .o_ready(skid_ready),
    .i_data({scaled, cap_count_r, cap_first_r, cap_param_r}),
    .o_valid(beat_valid),
    .i_ready(beat_ready),
    .o_data({beat_data, beat_count, beat_first, beat_param})
  );

  ym_ingress_align u_align (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_beat_valid(beat_valid),
    .o_beat_ready(beat_ready),
    .i_beat_data(beat_data),
    .i_beat_count(beat_count),
    .i_beat_first(beat_first),
    .i_qm(beat_param[PARAM_W-1-:4]),
    .i_num_cb(beat_param[4*E_W+2*CB_IDX_W-1-:CB_IDX_W]),
    .i_num_lo(beat_param[4*E_W+CB_IDX_W-1-:CB_IDX_W]),
    .i_e_lo(beat_param[4*E_W-1-:E_W]),
    .i_e_hi(beat_param[3*E_W-1-:E_W]),
    .i_eq_lo(beat_param[2*E_W-1-:E_W]),
    .i_eq_hi(beat_param[E_W-1:0]),
    .o_chunk_valid(chunk_valid),
    .i_chunk_ready(chunk_ready),
    .o_chunk_data(chunk_data),
    .o_chunk_count(chunk_count),
    .o_chunk_blk_first(chunk_blk_first),
    .o_chunk_blk_last(chunk_blk_last),
    .o_chunk_cb_idx(chunk_cb_idx),
    .o_chunk_qm(chunk_qm),
    .o_chunk_eq(chunk_eq)
  );

  ym_ingress_deint u_deint (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_chunk_valid(chunk_valid),
    .o_chunk_ready(chunk_ready),
    .i_chunk_data(chunk_data),
    .i_chunk_count(chunk_count),
    .i_chunk_blk_first(chunk_blk_first),
    .i_chunk_blk_last(chunk_blk_last),
    .i_chunk_cb_idx(chunk_cb_idx),
    .i_chunk_qm(chunk_qm),
    .i_chunk_eq(chunk_eq),
    .o_seg_valid(o_seg_valid),
    .i_seg_ready(i_seg_ready),
    .o_seg(o_seg)
  );

`ifndef SYNTHESIS
  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_axis_llr_tready && !o_tb_ing_ready);
  a_tready_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_srst_quiesce |-> !o_s_axis_llr_tready);
  a_tready_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s_axis_llr_tready && !drop_beat |-> rec_valid_r);
  a_drop_not_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_fire && drop_beat |-> !ours && !emit);
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ing_done_valid && !i_ing_done_ready && !i_srst_clear |=> o_ing_done_valid && $stable(
      o_ing_done
  ));
  a_fill_not_acc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill_r && acc_r));
  a_emit_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> left_r != '0);
  a_one_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(acc_r && own_drop_r));
`endif

endmodule
