// Rate-matcher block setup

module ym_enc_rm_setup
  import ym_pkg::*;
#(
  localparam int unsigned MAX_ROWS = 8,
  localparam int unsigned VPOS_W = 3 * NCB_W + 1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Block geometry, held from i_start to i_take
  input  logic i_start,
  input  logic i_bg2,
  input  logic [ZC_W-1:0] i_zc,
  input  logic [KP_W-1:0] i_kprime,
  input  logic [NCB_W-1:0] i_ncb,
  input  logic [NCB_W-1:0] i_k0,
  input  logic [E_W-1:0] i_e,
  input  logic [3:0] i_qm,

  // Derived walk parameters, valid from o_ready to i_take
  output logic o_idle,
  output logic o_ready,
  input  logic i_take,
  output logic [NCB_W-1:0] o_fs,
  output logic [NCB_W-1:0] o_nf,
  output logic [NCB_W-1:0] o_len,
  output logic o_fs_is_len,
  output logic [E_W-1:0] o_row_len,
  output logic [VPOS_W-1:0] o_row_start [MAX_ROWS]
);

  localparam int unsigned POS_W = NCB_W + 1;
  localparam int unsigned GEOM_CYCLES = 4;

  // Non-filler index with its distances to the filler start and to the wrap
  typedef struct packed {
    logic [NCB_W-1:0] v;
    logic [NCB_W-1:0] to_fs;
    logic [NCB_W-1:0] to_len;
    logic lt_fs;
  } vpos_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_GEOM,
    ST_STEP,
    ST_DIVIDE,
    ST_ROWS,
    ST_READY
  } state_e;

  state_e state_r;
  logic [2:0] geom_count_r;
  logic [3:0] row_count_r;

  logic [POS_W-1:0] fs_raw_r;
  logic [POS_W-1:0] fe_raw_r;
  logic [NCB_W-1:0] fs_r;
  logic [NCB_W-1:0] fe_r;
  logic [NCB_W-1:0] nf_r;
  logic [NCB_W-1:0] len_r;
  logic [NCB_W-1:0] v0_r;
  logic fs_is_len_r;
  logic [E_W-1:0] row_len_r;
  logic [NCB_W-1:0] step_r;
  logic [NCB_W-1:0] acc_r;
  vpos_t row_start_r [MAX_ROWS];

  logic div_start;
  logic div_done;
  logic [NCB_W-1:0] div_remainder;

  // Bits of one row. E / 6 is (E / 2) / 3, an exact division, so it is taken as a
  // product with the inverse of 3 modulo 2^23.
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

  function automatic vpos_t pos_of(input logic [NCB_W-1:0] v, input logic [NCB_W-1:0] fs,
                                   input logic [NCB_W-1:0] len);
    vpos_t pos;
    pos.v = v;
    pos.to_fs = fs - v;
    pos.to_len = len - v;
    pos.lt_fs = (v < fs);
    return pos;
  endfunction

  // Step through geometry, row step and row starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      state_r <= ST_IDLE;
      geom_count_r <= '0;
      row_count_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          geom_count_r <= '0;
          if (i_start) state_r <= ST_GEOM;
        end
        ST_GEOM: begin
          geom_count_r <= geom_count_r + 1'b1;
          if (geom_count_r == 3'(GEOM_CYCLES - 1)) state_r <= ST_STEP;
        end
        ST_STEP: begin
          row_count_r <= '0;
          state_r <= (row_len_r >= E_W'(len_r)) ? ST_DIVIDE : ST_ROWS;
        end
        ST_DIVIDE: if (div_done) state_r <= ST_ROWS;
        ST_ROWS: begin
          row_count_r <= row_count_r + 1'b1;
          if (row_count_r == i_qm - 1'b1) state_r <= ST_READY;
        end
        ST_READY: if (i_take) state_r <= ST_IDLE;
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Derive filler range, non-filler length and start index
  always_ff @(posedge i_clk) begin
    logic [POS_W-1:0] v0_raw;
    fs_raw_r <= POS_W'(i_kprime) - POS_W'({i_zc, 1'b0});
    fe_raw_r <= i_bg2 ? POS_W'({i_zc, 3'b0}) : POS_W'({i_zc, 4'b0}) + POS_W'({i_zc, 2'b0});
    fs_r <= (fs_raw_r < POS_W'(i_ncb)) ? NCB_W'(fs_raw_r) : i_ncb;
    fe_r <= (fe_raw_r < POS_W'(i_ncb)) ? NCB_W'(fe_raw_r) : i_ncb;
    nf_r <= fe_r - fs_r;
    len_r <= i_ncb - (fe_r - fs_r);
    if (i_k0 < fs_r) v0_raw = POS_W'(i_k0);
    else if (i_k0 < fe_r) v0_raw = POS_W'(fs_r);
    else v0_raw = POS_W'(i_k0 - nf_r);
    v0_r <= (v0_raw == POS_W'(len_r)) ? '0 : NCB_W'(v0_raw);
    fs_is_len_r <= (fs_r == len_r);
    row_len_r <= per_row(i_e, i_qm);
  end

  // Reduce the row step modulo the non-filler length, only under heavy repetition
  assign div_start = (state_r == ST_STEP) && (row_len_r >= E_W'(len_r));

  ym_divider #(
    .DIVIDEND_W(E_W),
    .DIVISOR_W(NCB_W)
  ) u_step_div (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_start(div_start),
    .i_dividend(row_len_r),
    .i_bits(5'(E_W)),
    .i_divisor(len_r),
    /* verilator lint_off PINCONNECTEMPTY */
    // Only the remainder is used
    .o_busy(),
    /* verilator lint_on PINCONNECTEMPTY */
    .o_done(div_done),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_quotient(),
    /* verilator lint_on PINCONNECTEMPTY */
    .o_remainder(div_remainder)
  );

  // Accumulate the row starts, one row per cycle
  always_ff @(posedge i_clk) begin
    logic [POS_W-1:0] sum;
    if (state_r == ST_STEP) begin
      step_r <= NCB_W'(row_len_r);
      acc_r <= v0_r;
    end else if (state_r == ST_DIVIDE && div_done) begin
      step_r <= div_remainder;
    end else if (state_r == ST_ROWS) begin
      sum = POS_W'(acc_r) + POS_W'(step_r);
      acc_r <= (sum >= POS_W'(len_r)) ? NCB_W'(sum - POS_W'(len_r)) : NCB_W'(sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ROWS) row_start_r[row_count_r[2:0]] <= pos_of(acc_r, fs_r, len_r);
  end

  assign o_idle = (state_r == ST_IDLE);
  assign o_ready = (state_r == ST_READY);
  assign o_fs = fs_r;
  assign o_nf = nf_r;
  assign o_len = len_r;
  assign o_fs_is_len = fs_is_len_r;
  assign o_row_len = row_len_r;

  always_comb begin
    for (int j = 0; j < MAX_ROWS; j++) o_row_start[j] = row_start_r[j];
  end

`ifndef SYNTHESIS
  a_qm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    state_r == ST_GEOM |-> i_qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) i_start |-> state_r == ST_IDLE);
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) i_take |-> state_r == ST_READY);
  a_len_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    state_r == ST_STEP |-> len_r != '0 && row_len_r != '0);
  a_row_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    state_r == ST_STEP |-> 32'(row_len_r) * 32'(i_qm) == 32'(i_e));
  a_start_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) state_r == ST_ROWS |-> acc_r < len_r);
`endif

endmodule
