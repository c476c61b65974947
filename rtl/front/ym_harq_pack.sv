// HARQ write-word packing

module ym_harq_pack
  import ym_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Combined words of written columns, and the end-of-block marker
  input  logic i_valid,
  output logic o_ready,
  input  logic [WORD_W-1:0] i_data,
  input  logic [15:0] i_blk_off,
  input  logic [3:0] i_base_lo,
  input  logic [9:0] i_col_off,
  input  logic i_col_last,
  input  logic i_run_end,
  input  logic i_compand,
  input  logic [2:0] i_col_beats,
  input  logic i_slot,
  input  logic i_marker,

  // Beats toward the write buffer
  output logic o_valid,
  input  logic i_ready,
  output logic [AXI_DATA_W-1:0] o_data,
  output logic [15:0] o_beat_off,
  output logic [3:0] o_beat_lo,
  output logic o_run_end,
  output logic o_slot,
  output logic o_marker
);

  localparam int unsigned UNIT = 64;
  localparam int unsigned ACC_UNITS = 12;
  localparam int unsigned ACC_W = ACC_UNITS * UNIT;
  localparam int unsigned CODE_W = WORD_POS * CMP_W;
  localparam int unsigned CODE_UNITS = CODE_W / UNIT;
  localparam int unsigned BEAT_UNITS = AXI_DATA_W / UNIT;

  logic [ACC_W-1:0] acc_r;
  logic [3:0] fill_r;
  logic [2:0] index_r;
  logic flush_r;
  logic [15:0] flush_base_r;
  logic [3:0] flush_lo_r;
  logic [9:0] flush_off_r;
  logic flush_run_end_r;
  logic flush_slot_r;

  logic out_valid_r;
  logic [AXI_DATA_W-1:0] out_data_r;
  logic [15:0] out_beat_r;
  logic [3:0] base_lo_r;
  logic out_run_end_r;
  logic out_slot_r;
  logic out_marker_r;

  logic out_free;
  logic accept;
  logic [CODE_W-1:0] codes;
  logic [ACC_W-1:0] acc_ins;
  logic [3:0] fill_ins;
  logic emit;
  logic [2:0] index_next;
  logic col_done;

  assign out_free = !out_valid_r || i_ready;
  assign o_ready = out_free && !flush_r;
  assign accept = i_valid && o_ready;

  // Compress 64 values to 5-bit codes
  always_comb begin
    for (int l = 0; l < WORD_POS; l++) begin
      codes[l*CMP_W+:CMP_W] = cmp_encode(i_data[l*LLR_W+:LLR_W]);
    end
  end

  // Append the codes behind the bits already held
  assign acc_ins = acc_r | (ACC_W'(codes) << (UNIT * fill_r));
  assign fill_ins = fill_r + 4'(CODE_UNITS);
  assign emit = i_compand ? (fill_ins >= 4'(BEAT_UNITS)) : 1'b1;
  assign index_next = index_r + 3'(emit);
  assign col_done = !i_compand || (index_next == i_col_beats)
                    || (fill_ins == 4'(BEAT_UNITS));

  // Compand state: a column that ends inside a beat flushes it in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      acc_r <= '0;
      fill_r <= '0;
      index_r <= '0;
      flush_r <= 1'b0;
    end else if (flush_r) begin
      if (out_free) begin
        acc_r <= '0;
        fill_r <= '0;
        index_r <= '0;
        flush_r <= 1'b0;
      end
    end else if (accept && !i_marker) begin
      if (i_col_last) begin
        index_r <= '0;
        if (col_done) begin
          acc_r <= '0;
          fill_r <= '0;
        end else begin
          acc_r <= emit ? (acc_ins >> AXI_DATA_W) : acc_ins;
          fill_r <= emit ? fill_ins - 4'(BEAT_UNITS) : fill_ins;
          index_r <= index_next;
          flush_r <= 1'b1;
        end
      end else if (i_compand) begin
        acc_r <= emit ? (acc_ins >> AXI_DATA_W) : acc_ins;
        fill_r <= emit ? fill_ins - 4'(BEAT_UNITS) : fill_ins;
        index_r <= index_next;
      end else begin
        index_r <= index_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && i_col_last) begin
      flush_base_r <= i_blk_off;
      flush_lo_r <= i_base_lo;
      flush_off_r <= i_col_off;
      flush_run_end_r <= i_run_end;
      flush_slot_r <= i_slot;
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= flush_r || (accept && (emit || i_marker));
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free) begin
      if (flush_r) begin
        out_data_r <= acc_r[AXI_DATA_W-1:0];
        out_beat_r <= flush_base_r + 16'(flush_off_r + 10'(index_r));
        base_lo_r <= flush_lo_r;
        out_run_end_r <= flush_run_end_r;
        out_slot_r <= flush_slot_r;
        out_marker_r <= 1'b0;
      end else begin
        out_data_r <= i_compand ? acc_ins[AXI_DATA_W-1:0] : i_data;
        out_beat_r <= i_blk_off + 16'(i_col_off + 10'(index_r));
        base_lo_r <= i_base_lo;
        out_run_end_r <= i_run_end && i_col_last && col_done;
        out_slot_r <= i_slot;
        out_marker_r <= i_marker;
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_data = out_data_r;
  assign o_beat_off = out_beat_r;
  assign o_beat_lo = base_lo_r + out_beat_r[3:0];
  assign o_run_end = out_run_end_r;
  assign o_slot = out_slot_r;
  assign o_marker = out_marker_r;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_valid && !i_ready && !i_clr |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_beat_off
  ));
  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) !i_clr |-> fill_r < 4'(BEAT_UNITS));
  a_index_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    accept && i_compand && !i_marker && !i_clr |-> index_r < i_col_beats);
`endif

endmodule
