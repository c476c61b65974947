// Qm-row bit de-interleaver

module ym_ingress_deint
  import ym_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Chunks aligned to the block start
  input  logic i_chunk_valid,
  output logic o_chunk_ready,
  input  logic [AXI_DATA_W-1:0] i_chunk_data,
  input  logic [6:0] i_chunk_count,
  input  logic i_chunk_blk_first,
  input  logic i_chunk_blk_last,
  input  logic [CB_IDX_W-1:0] i_chunk_cb_idx,
  input  logic [3:0] i_chunk_qm,
  input  logic [E_W-1:0] i_chunk_eq,

  // Row segments
  output logic o_seg_valid,
  input  logic i_seg_ready,
  output ym_seg_t o_seg
);

  localparam int unsigned LANES = WORD_POS;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned ROUND_LLRS = SLOTS * LANES;

  // Round buffers: a round holds offsets 64 s .. 64 s + 63 of every row, that is
  // Qm chunks of the block in natural order.
  // Packed, so that it stays flops: the gather reads every entry in one cycle
  logic [1:0][ROUND_LLRS-1:0][LLR_W-1:0] raw_r;
  logic [1:0] full_r;
  logic [3:0] info_qm_r [2];
  logic [6:0] info_rem_r [2];
  logic [E_W-1:0] info_base_r [2];
  logic [E_W-1:0] info_eq_r [2];
  logic [CB_IDX_W-1:0] info_cb_idx_r [2];
  logic [1:0] info_blk_last_r;

  // Write side
  logic wr_bank_r;
  logic [2:0] slot_r;
  logic [9:0] round_llrs_r;
  logic [E_W-1:0] base_r;

  // Read side
  logic rd_bank_r;
  logic [2:0] row_r;
  logic [E_W-1:0] row_base_r;

  // Output register
  logic seg_valid_r;
  ym_seg_t seg_r;

  logic wr_fire;
  logic round_done;
  logic [9:0] llrs_total;
  logic [6:0] rem;
  logic [7:0] half;
  logic [16:0] third;
  logic [3:0] rd_qm;
  logic row_last;
  logic rd_fire;
  logic [WORD_W-1:0] gather;
  logic [2:0] slot_last;

  // Write a chunk into its slot of the round
  assign o_chunk_ready = !full_r[wr_bank_r];
  assign wr_fire = i_chunk_valid && o_chunk_ready;
  assign slot_last = 3'(i_chunk_qm - 4'd1);
  assign round_done = (slot_r == slot_last) || i_chunk_blk_last;
  assign llrs_total = round_llrs_r + 10'(i_chunk_count);

  // Offsets per row in the round; the division by 3 is exact for these counts
  assign half = llrs_total[8:1];
  assign third = half * 9'd171;

  always_comb begin
    case (i_chunk_qm)
      4'd2: rem = 7'(llrs_total >> 1);
      4'd4: rem = 7'(llrs_total >> 2);
      4'd6: rem = 7'(third >> 9);
      4'd8: rem = 7'(llrs_total >> 3);
      default: rem = 7'(llrs_total);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      wr_bank_r <= 1'b0;
      slot_r <= '0;
      round_llrs_r <= '0;
      base_r <= '0;
    end else if (wr_fire) begin
      if (round_done) begin
        wr_bank_r <= !wr_bank_r;
        slot_r <= '0;
        round_llrs_r <= '0;
        base_r <= i_chunk_blk_last ? '0 : base_r + E_W'(LANES);
      end else begin
        slot_r <= slot_r + 1'b1;
        round_llrs_r <= llrs_total;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      for (int l = 0; l < LANES; l++) begin
        raw_r[wr_bank_r][{slot_r, 6'(l)}] <= i_chunk_data[l*LLR_W+:LLR_W];
      end
      if (round_done) begin
        info_qm_r[wr_bank_r] <= i_chunk_qm;
        info_rem_r[wr_bank_r] <= rem;
        info_base_r[wr_bank_r] <= base_r;
        info_eq_r[wr_bank_r] <= i_chunk_eq;
        info_cb_idx_r[wr_bank_r] <= i_chunk_cb_idx;
        info_blk_last_r[wr_bank_r] <= i_chunk_blk_last;
      end
    end
  end

  // Gather lane p of row j from LLR p Qm + j of the round
  assign rd_qm = info_qm_r[rd_bank_r];

  always_comb begin
    for (int unsigned p = 0; p < LANES; p++) begin
      case (rd_qm)
        4'd2: gather[p*LLR_W+:LLR_W] = raw_r[rd_bank_r][9'(2 * p) + 9'(row_r[0])];
        4'd4: gather[p*LLR_W+:LLR_W] = raw_r[rd_bank_r][9'(4 * p) + 9'(row_r[1:0])];
        4'd6: gather[p*LLR_W+:LLR_W] = raw_r[rd_bank_r][9'(6 * p) + 9'(row_r)];
        4'd8: gather[p*LLR_W+:LLR_W] = raw_r[rd_bank_r][9'(8 * p) + 9'(row_r)];
        default: gather[p*LLR_W+:LLR_W] = raw_r[rd_bank_r][9'(p)];
      endcase
    end
  end

  // Emit rows in order, one segment per cycle
  assign row_last = (row_r == 3'(rd_qm - 4'd1));
  assign rd_fire = full_r[rd_bank_r] && (!seg_valid_r || i_seg_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      rd_bank_r <= 1'b0;
      row_r <= '0;
      row_base_r <= '0;
    end else if (rd_fire) begin
      if (row_last) begin
        rd_bank_r <= !rd_bank_r;
        row_r <= '0;
        row_base_r <= '0;
      end else begin
        row_r <= row_r + 1'b1;
        row_base_r <= row_base_r + info_eq_r[rd_bank_r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      full_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (wr_fire && round_done && wr_bank_r == 1'(b)) full_r[b] <= 1'b1;
        else if (rd_fire && row_last && rd_bank_r == 1'(b)) full_r[b] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      seg_valid_r <= 1'b0;
    end else if (!seg_valid_r || i_seg_ready) begin
      seg_valid_r <= full_r[rd_bank_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire) begin
      seg_r.llr <= gather;
      seg_r.count <= info_rem_r[rd_bank_r];
      seg_r.e_index <= row_base_r + info_base_r[rd_bank_r];
      seg_r.cb_last_seg <= info_blk_last_r[rd_bank_r] && row_last;
      seg_r.cb_idx <= info_cb_idx_r[rd_bank_r];
    end
  end

  assign o_seg_valid = seg_valid_r;
  assign o_seg = seg_r;

`ifndef SYNTHESIS
  a_seg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seg_valid && !i_seg_ready && !i_srst_clear |=> o_seg_valid && $stable(
      o_seg
  ));
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire |-> !full_r[wr_bank_r]);
  a_first_at_round_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_fire && i_chunk_blk_first |-> slot_r == '0 && base_r == '0);
  a_qm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_fire |-> i_chunk_qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});
  a_full_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_fire && !i_chunk_blk_last |-> i_chunk_count == 7'(LANES));
  a_rem_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_fire && round_done |-> rem != '0 && rem <= 7'(LANES));
`endif

endmodule
