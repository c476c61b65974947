// Code-block context generation

module ym_cb_gen
  import ym_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  input  logic i_tb_valid,
  output logic o_tb_ready,
  input  ym_tb_ctx_t i_tb,

  output logic o_cb_rrec_valid,
  input  logic i_cb_rrec_ready,
  output ym_cb_ctx_t o_cb_rrec
);

  logic active_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only legal transport blocks reach the walker, so desc_err is never read
  ym_tb_ctx_t tb_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CB_IDX_W-1:0] index_r;
  logic out_valid_r;
  ym_cb_ctx_t out_r;

  logic load;
  logic emit;
  logic last;
  logic [CB_IDX_W-1:0] blocks_later;
  logic [BLK_AFTER_W-1:0] blocks_left;

  assign o_tb_ready = !active_r;
  assign load = i_tb_valid && !active_r;
  assign emit = active_r && (!out_valid_r || i_cb_rrec_ready);
  assign last = (index_r == tb_r.num_cb - 1'b1);

  // Count the blocks of the slot that follow this one
  assign blocks_later = tb_r.num_cb - 1'b1 - index_r;
  assign blocks_left = BLK_AFTER_W'(blocks_later) + BLK_AFTER_W'(tb_r.job.slot_blocks_after);

  // Walk the blocks of the held transport block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      active_r <= 1'b0;
      index_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      if (load) begin
        active_r <= 1'b1;
        index_r <= '0;
      end else if (emit) begin
        index_r <= index_r + 1'b1;
        if (last) active_r <= 1'b0;
      end

      if (emit) out_valid_r <= 1'b1;
      else if (i_cb_rrec_ready) out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) tb_r <= i_tb;
  end

  // Form the context of block index_r
  always_ff @(posedge i_clk) begin
    if (emit) begin
      out_r.tag <= tb_r.job.tag;
      out_r.cb_idx <= index_r;
      out_r.num_cb <= tb_r.num_cb;
      out_r.cb_last <= last;
      out_r.bg2 <= tb_r.job.bg2;
      out_r.zc <= tb_r.zc;
      out_r.ils <= tb_r.ils;
      out_r.kprime <= tb_r.kprime;
      out_r.ncb <= tb_r.ncb;
      out_r.k0 <= tb_r.k0;
      out_r.e <= (index_r < tb_r.num_lo) ? tb_r.e_lo : tb_r.e_hi;
      out_r.tb_crc24 <= tb_r.tb_crc24;
      out_r.early_term <= tb_r.job.early_term;
      out_r.offset_ms <= tb_r.job.offset_ms;
      out_r.ms_offset <= tb_r.job.ms_offset;
      out_r.pre_iter <= tb_r.job.pre_iter;
      out_r.max_iter <= tb_r.job.max_iter;
      out_r.harq_en <= tb_r.job.harq_en;
      out_r.compand <= tb_r.job.compand;
      out_r.budget_en <= tb_r.job.budget_en;
      out_r.slot <= tb_r.job.slot;
      out_r.min_iter <= tb_r.job.min_iter;
      out_r.deadline <= tb_r.job.deadline;
      out_r.blocks_after <= blocks_left;
      out_r.soft_en <= tb_r.job.soft_en;
      out_r.soft_mode <= tb_r.job.soft_mode;
    end
  end

  assign o_cb_rrec_valid = out_valid_r;
  assign o_cb_rrec = out_r;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cb_rrec_valid && !i_cb_rrec_ready |=> $past(
      i_srst_clear
  ) || (o_cb_rrec_valid && $stable(
      o_cb_rrec
  )));
  a_legal_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !i_tb.desc_err && i_tb.num_cb != '0);
  a_blocks_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> index_r < tb_r.num_cb);
`endif

endmodule
