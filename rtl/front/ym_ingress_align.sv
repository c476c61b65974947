// Code-block aligner of the LLR stream

module ym_ingress_align
  import ym_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Scaled beats
  input  logic i_beat_valid,
  output logic o_beat_ready,
  input  logic [AXI_DATA_W-1:0] i_beat_data,
  input  logic [6:0] i_beat_count,
  input  logic i_beat_first,
  input  logic [3:0] i_qm,
  input  logic [CB_IDX_W-1:0] i_num_cb,
  input  logic [CB_IDX_W-1:0] i_num_lo,
  input  logic [E_W-1:0] i_e_lo,
  input  logic [E_W-1:0] i_e_hi,
  input  logic [E_W-1:0] i_eq_lo,
  input  logic [E_W-1:0] i_eq_hi,

  // Chunks of 64 LLRs aligned to the block start
  output logic o_chunk_valid,
  input  logic i_chunk_ready,
  output logic [AXI_DATA_W-1:0] o_chunk_data,
  output logic [6:0] o_chunk_count,
  output logic o_chunk_blk_first,
  output logic o_chunk_blk_last,
  output logic [CB_IDX_W-1:0] o_chunk_cb_idx,
  output logic [3:0] o_chunk_qm,
  output logic [E_W-1:0] o_chunk_eq
);

  localparam int unsigned LANES = WORD_POS;

  // Transport block in progress
  logic active_r;
  logic [3:0] qm_r;
  logic [CB_IDX_W-1:0] num_cb_r;
  logic [CB_IDX_W-1:0] num_lo_r;
  logic [E_W-1:0] e_lo_r;
  logic [E_W-1:0] e_hi_r;
  logic [E_W-1:0] eq_lo_r;
  logic [E_W-1:0] eq_hi_r;
  logic [CB_IDX_W-1:0] blk_r;
  logic [E_W-1:0] need_r;
  logic blk_first_r;

  // Residue of the chunk being assembled and read pointer into the beat
  logic [AXI_DATA_W-1:0] res_r;
  logic [5:0] rc_r;
  logic [5:0] rd_ptr_r;

  // Output register
  logic chunk_valid_r;
  logic [AXI_DATA_W-1:0] chunk_data_r;
  logic [6:0] chunk_count_r;
  logic chunk_blk_first_r;
  logic chunk_blk_last_r;
  logic [CB_IDX_W-1:0] chunk_cb_idx_r;
  logic [3:0] chunk_qm_r;
  logic [E_W-1:0] chunk_eq_r;

  // Effective block state, taken from the beat when a transport block starts
  logic [3:0] qm_eff;
  logic [CB_IDX_W-1:0] num_cb_eff;
  logic [CB_IDX_W-1:0] num_lo_eff;
  logic [E_W-1:0] e_lo_eff;
  logic [E_W-1:0] e_hi_eff;
  logic [E_W-1:0] eq_lo_eff;
  logic [E_W-1:0] eq_hi_eff;
  logic [CB_IDX_W-1:0] blk_eff;
  logic [E_W-1:0] need_eff;
  logic blk_first_eff;
  logic work;
  logic beat_in;
  logic tail_only;

  logic [6:0] avail;
  logic [7:0] total;
  logic need_le_64;
  logic need_le_total;
  logic total_le_need;
  logic end_now;
  logic full_now;
  logic skip;
  logic emit;
  logic out_free;
  logic advance;
  logic [6:0] consumed;
  logic pop;
  logic [5:0] rc_nxt;
  logic [5:0] rot_amt;
  logic [AXI_DATA_W-1:0] rot;
  logic [AXI_DATA_W-1:0] chunk;
  logic [AXI_DATA_W-1:0] res_nxt;
  logic [CB_IDX_W-1:0] blk_next;
  logic [E_W-1:0] need_next;

  assign qm_eff = active_r ? qm_r : i_qm;
  assign num_cb_eff = active_r ? num_cb_r : i_num_cb;
  assign num_lo_eff = active_r ? num_lo_r : i_num_lo;
  assign e_lo_eff = active_r ? e_lo_r : i_e_lo;
  assign e_hi_eff = active_r ? e_hi_r : i_e_hi;
  assign eq_lo_eff = active_r ? eq_lo_r : i_eq_lo;
  assign eq_hi_eff = active_r ? eq_hi_r : i_eq_hi;
  assign blk_eff = active_r ? blk_r : '0;
  assign need_eff = active_r ? need_r : ((i_num_lo != '0) ? i_e_lo : i_e_hi);
  assign blk_first_eff = active_r ? blk_first_r : 1'b1;

  // A transport block starts only on its first beat
  assign work = active_r || (i_beat_valid && i_beat_first);
  assign beat_in = i_beat_valid && work;

  // The rest of a block can sit whole in the residue once the beat that ended
  // it has been popped. Send it without waiting for another beat, because the
  // packet may have ended there.
  assign tail_only = active_r && (need_r != '0) && (E_W'(rc_r) == need_r);

  // Split the available LLRs
  assign avail = i_beat_count - 7'(rd_ptr_r);
  assign total = 8'(rc_r) + 8'(avail);
  assign need_le_64 = (need_eff <= E_W'(LANES));
  assign need_le_total = (need_eff <= E_W'(total));
  assign total_le_need = (E_W'(total) <= need_eff);
  assign skip = work && (need_eff == '0);
  assign end_now = need_le_64 && (tail_only || need_le_total) && !skip;
  assign full_now = !end_now && !skip && (total >= 8'(LANES));
  assign emit = (beat_in || tail_only) && (end_now || full_now);
  assign out_free = !chunk_valid_r || i_chunk_ready;
  assign advance = skip || ((beat_in || tail_only) && (!emit || out_free));

  always_comb begin
    if (end_now || (full_now && !total_le_need)) begin
      consumed = 7'(need_eff) - 7'(rc_r);
    end else begin
      consumed = avail;
    end
  end

  always_comb begin
    if (end_now) rc_nxt = '0;
    else if (full_now && total_le_need) rc_nxt = 6'(total - 8'(LANES));
    else if (full_now) rc_nxt = 6'(need_eff - E_W'(LANES));
    else rc_nxt = 6'(total);
  end

  assign pop = i_beat_valid && !skip && (7'(rd_ptr_r) + consumed == i_beat_count);
  assign o_beat_ready = advance && pop;

  // Rotate the beat so that its next unused lane lands after the residue
  assign rot_amt = rd_ptr_r - rc_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rot[l*LLR_W+:LLR_W] = i_beat_data[6'(6'(l) + rot_amt)*LLR_W+:LLR_W];
      chunk[l*LLR_W+:LLR_W] = (6'(l) < rc_r) ? res_r[l*LLR_W+:LLR_W] : rot[l*LLR_W+:LLR_W];
      res_nxt[l*LLR_W+:LLR_W] = (!full_now && 6'(l) < rc_r) ? res_r[l*LLR_W+:LLR_W] :
                                                               rot[l*LLR_W+:LLR_W];
    end
  end

  // Next block
  assign blk_next = blk_eff + 1'b1;
  assign need_next = (blk_next < num_lo_eff) ? e_lo_eff : e_hi_eff;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      active_r <= 1'b0;
      blk_r <= '0;
      need_r <= '0;
      blk_first_r <= 1'b1;
      rc_r <= '0;
      rd_ptr_r <= '0;
    end else if (advance) begin
      if (!active_r) begin
        qm_r <= i_qm;
        num_cb_r <= i_num_cb;
        num_lo_r <= i_num_lo;
        e_lo_r <= i_e_lo;
        e_hi_r <= i_e_hi;
        eq_lo_r <= i_eq_lo;
        eq_hi_r <= i_eq_hi;
      end

      if (skip || end_now) begin
        blk_r <= blk_next;
        need_r <= need_next;
        blk_first_r <= 1'b1;
        active_r <= (blk_next != num_cb_eff);
      end else begin
        active_r <= 1'b1;
        blk_r <= blk_eff;
        need_r <= need_eff - (full_now ? E_W'(LANES) : '0);
        if (full_now) blk_first_r <= 1'b0;
        else blk_first_r <= blk_first_eff;
      end

      if (!skip) begin
        rc_r <= rc_nxt;
        rd_ptr_r <= pop ? '0 : rd_ptr_r + 6'(consumed);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && !skip && !end_now) res_r <= res_nxt;
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      chunk_valid_r <= 1'b0;
    end else if (out_free) begin
      chunk_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit && out_free) begin
      chunk_data_r <= chunk;
      chunk_count_r <= end_now ? 7'(need_eff) : 7'(LANES);
      chunk_blk_first_r <= blk_first_eff;
      chunk_blk_last_r <= end_now;
      chunk_cb_idx_r <= blk_eff;
      chunk_qm_r <= qm_eff;
      chunk_eq_r <= (blk_eff < num_lo_eff) ? eq_lo_eff : eq_hi_eff;
    end
  end

  assign o_chunk_valid = chunk_valid_r;
  assign o_chunk_data = chunk_data_r;
  assign o_chunk_count = chunk_count_r;
  assign o_chunk_blk_first = chunk_blk_first_r;
  assign o_chunk_blk_last = chunk_blk_last_r;
  assign o_chunk_cb_idx = chunk_cb_idx_r;
  assign o_chunk_qm = chunk_qm_r;
  assign o_chunk_eq = chunk_eq_r;

`ifndef SYNTHESIS
  a_chunk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_valid && !i_chunk_ready && !i_srst_clear |=> o_chunk_valid && $stable(
      o_chunk_data
  ) && $stable(
      o_chunk_count
  ) && $stable(
      o_chunk_blk_last
  ));
  a_residue_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> E_W'(rc_r) <= need_r);
  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid && !active_r |-> i_beat_first && rd_ptr_r == '0 && rc_r == '0);
  a_rd_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> 7'(rd_ptr_r) < i_beat_count);
`endif

endmodule
