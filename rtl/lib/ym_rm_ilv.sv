// Qm-row interleaver

module ym_rm_ilv #(
  parameter int unsigned LANES = 64,
  parameter int unsigned ELEM_W = 8,
  localparam int unsigned COUNT_W = $clog2(LANES + 1),
  localparam int unsigned SEG_W = LANES * ELEM_W
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Row segments, rows of one round in order
  input  logic i_seg_valid,
  output logic o_seg_ready,
  input  logic [SEG_W-1:0] i_seg_data,
  input  logic [COUNT_W-1:0] i_seg_count,
  input  logic [2:0] i_seg_row,
  input  logic [3:0] i_seg_qm,
  input  logic i_seg_round_end,
  input  logic i_seg_blk_last,
  input  logic i_seg_tb_last,

  // Chunks in transmission order, element 0 at the bottom
  output logic o_chunk_valid,
  input  logic i_chunk_ready,
  output logic [SEG_W-1:0] o_chunk_data,
  output logic [COUNT_W-1:0] o_chunk_count,
  output logic o_chunk_blk_last,
  output logic o_chunk_tb_last
);

  localparam int unsigned ROWS = 8;
  localparam int unsigned OFFSET_W = $clog2(LANES);
  localparam int unsigned ROUND_VALUES = ROWS * LANES;
  localparam int unsigned VALUES_W = $clog2(ROUND_VALUES + 1);

  // Keep the round buffers in flops, row-major, because the gather reads any entry in one cycle
  logic [1:0][ROUND_VALUES-1:0][ELEM_W-1:0] raw_r;
  logic [1:0] full_r;
  logic [3:0] info_qm_r [2];
  logic [2:0] info_beats_r [2];
  logic [COUNT_W-1:0] info_tail_r [2];
  logic [1:0] info_blk_last_r;
  logic [1:0] info_tb_last_r;

  logic wr_bank_r;
  logic rd_bank_r;
  logic [2:0] beat_r;
  logic wr_fire;
  logic rd_fire;
  logic beat_last;
  logic [VALUES_W-1:0] round_values;
  logic [VALUES_W-2:0] values_minus_one;

  // Store each row of the round
  assign o_seg_ready = !full_r[wr_bank_r] && !i_clr;
  assign wr_fire = i_seg_valid && o_seg_ready;

  // Count the values of the round (qm times the row count) and its beats
  always_comb begin
    case (i_seg_qm)
      4'd2: round_values = VALUES_W'({i_seg_count, 1'b0});
      4'd4: round_values = VALUES_W'({i_seg_count, 2'b0});
      4'd6: round_values = VALUES_W'({i_seg_count, 2'b0}) + VALUES_W'({i_seg_count, 1'b0});
      4'd8: round_values = VALUES_W'({i_seg_count, 3'b0});
      default: round_values = VALUES_W'(i_seg_count);
    endcase
  end

  assign values_minus_one = (VALUES_W - 1)'(round_values - 1'b1);

  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      raw_r[wr_bank_r][i_seg_row*LANES+:LANES] <= i_seg_data;
      if (i_seg_round_end) begin
        info_qm_r[wr_bank_r] <= i_seg_qm;
        info_beats_r[wr_bank_r] <= values_minus_one[VALUES_W-2-:3];
        info_tail_r[wr_bank_r] <= COUNT_W'(values_minus_one[OFFSET_W-1:0]) + 1'b1;
        info_blk_last_r[wr_bank_r] <= i_seg_blk_last;
        info_tb_last_r[wr_bank_r] <= i_seg_tb_last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      wr_bank_r <= 1'b0;
    end else if (wr_fire && i_seg_round_end) begin
      wr_bank_r <= !wr_bank_r;
    end
  end

  // Gather value n = LANES b + l of the round from row n mod qm, offset n / qm
  logic [3:0] rd_qm;
  logic [SEG_W-1:0] gather;

  assign rd_qm = info_qm_r[rd_bank_r];

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      gather[l*ELEM_W+:ELEM_W] = '0;
      case (rd_qm)
        4'd2: begin
          for (int unsigned b = 0; b < 2; b++) begin
            if (beat_r == 3'(b))
              gather[l*ELEM_W+:ELEM_W] = raw_r[rd_bank_r][((LANES*b+l)%2)*LANES+(LANES*b+l)/2];
          end
        end
        4'd4: begin
          for (int unsigned b = 0; b < 4; b++) begin
            if (beat_r == 3'(b))
              gather[l*ELEM_W+:ELEM_W] = raw_r[rd_bank_r][((LANES*b+l)%4)*LANES+(LANES*b+l)/4];
          end
        end
        4'd6: begin
          for (int unsigned b = 0; b < 6; b++) begin
            if (beat_r == 3'(b))
              gather[l*ELEM_W+:ELEM_W] = raw_r[rd_bank_r][((LANES*b+l)%6)*LANES+(LANES*b+l)/6];
          end
        end
        4'd8: begin
          for (int unsigned b = 0; b < 8; b++) begin
            if (beat_r == 3'(b))
              gather[l*ELEM_W+:ELEM_W] = raw_r[rd_bank_r][((LANES*b+l)%8)*LANES+(LANES*b+l)/8];
          end
        end
        default: gather[l*ELEM_W+:ELEM_W] = raw_r[rd_bank_r][l];
      endcase
    end
  end

  // Emit the beats of a full round
  assign beat_last = (beat_r == info_beats_r[rd_bank_r]);
  assign rd_fire = full_r[rd_bank_r] && (!o_chunk_valid || i_chunk_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      rd_bank_r <= 1'b0;
      beat_r <= '0;
    end else if (rd_fire) begin
      if (beat_last) begin
        rd_bank_r <= !rd_bank_r;
        beat_r <= '0;
      end else begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      full_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (wr_fire && i_seg_round_end && wr_bank_r == 1'(b)) full_r[b] <= 1'b1;
        else if (rd_fire && beat_last && rd_bank_r == 1'(b)) full_r[b] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      o_chunk_valid <= 1'b0;
    end else if (!o_chunk_valid || i_chunk_ready) begin
      o_chunk_valid <= full_r[rd_bank_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire) begin
      o_chunk_data <= gather;
      o_chunk_count <= beat_last ? info_tail_r[rd_bank_r] : COUNT_W'(LANES);
      o_chunk_blk_last <= beat_last && info_blk_last_r[rd_bank_r];
      o_chunk_tb_last <= beat_last && info_tb_last_r[rd_bank_r];
    end
  end

`ifndef SYNTHESIS
  logic [2:0] next_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      next_row_r <= '0;
    end else if (wr_fire) begin
      next_row_r <= i_seg_round_end ? '0 : next_row_r + 1'b1;
    end
  end

  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) wr_fire |-> i_seg_row == next_row_r);
  a_round_end_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    wr_fire |-> i_seg_round_end == (4'(i_seg_row) == i_seg_qm - 1'b1));
  a_seg_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    wr_fire |-> i_seg_count != '0 && i_seg_count <= COUNT_W'(LANES));
  a_last_only_at_round_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    wr_fire && (i_seg_blk_last || i_seg_tb_last) |-> i_seg_round_end);
  a_chunk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_chunk_valid && !i_chunk_ready && !i_clr |=> o_chunk_valid && $stable(
      o_chunk_data
  ) && $stable(
      o_chunk_count
  ) && $stable(
      o_chunk_blk_last
  ) && $stable(
      o_chunk_tb_last
  ));
  a_qm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    wr_fire |-> i_seg_qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});
`endif

endmodule
