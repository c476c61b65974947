// Transport-block parameter derivation

module ym_derive
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter bit HARQ_COMPAND = 1'b1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  input  logic i_job_valid,
  output logic o_job_ready,
  input  ym_job_t i_job,

  output logic o_tb_valid,
  input  logic i_tb_ready,
  output ym_tb_ctx_t o_tb,

  output logic o_busy
);

  localparam int unsigned DIVIDEND_W = 34;
  localparam int unsigned DIVISOR_W = 15;
  localparam int unsigned COUNT_W = $clog2(DIVIDEND_W + 1);
  localparam int unsigned B_W = TBS_W + 1;
  localparam int unsigned SMALL_W = 21;
  localparam int unsigned KCB1 = 8448;
  localparam int unsigned KCB2 = 3840;
  localparam int unsigned B_MAX1 = MAX_CB * (KCB1 - 24);
  localparam int unsigned B_MAX2 = MAX_CB * (KCB2 - 24);
  localparam int unsigned E_LIMIT = (1 << E_W) - 1;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_CHECK,
    ST_C_DIV,
    ST_C_WAIT,
    ST_BP,
    ST_KP_DIV,
    ST_KP_WAIT,
    ST_ZC_DIV,
    ST_ZC_WAIT,
    ST_LIFT,
    ST_G_DIV,
    ST_G_WAIT,
    ST_E_DIV,
    ST_E_WAIT,
    ST_E_MUL,
    ST_E_CHECK,
    ST_NCB_DIV,
    ST_NCB_WAIT,
    ST_K0_DIV,
    ST_K0_WAIT,
    ST_K0_MUL,
    ST_OUT
  } state_t;

  // Lifting sizes in ascending order with their set index
  function automatic logic [ZC_W-1:0] lift_size(input int index);
    if (index < 15) return ZC_W'(2 + index);
    if (index < 23) return ZC_W'(18 + 2 * (index - 15));
    if (index < 31) return ZC_W'(36 + 4 * (index - 23));
    if (index < 39) return ZC_W'(72 + 8 * (index - 31));
    if (index < 47) return ZC_W'(144 + 16 * (index - 39));
    return ZC_W'(288 + 32 * (index - 47));
  endfunction

  function automatic logic [ILS_W-1:0] lift_set(input int index);
    int odd;
    odd = int'(lift_size(index));
    while (odd % 2 == 0) odd = odd / 2;
    return ILS_W'(odd / 2);
  endfunction

  // Redundancy-version start fraction n of TS 38.212 Table 5.4.2.1-2
  function automatic logic [5:0] rv_fraction(input logic bg2, input logic [1:0] rv);
    case ({
      bg2, rv
    })
      3'b001: return 6'd17;
      3'b010: return 6'd33;
      3'b011: return 6'd56;
      3'b101: return 6'd13;
      3'b110: return 6'd25;
      3'b111: return 6'd43;
      default: return 6'd0;
    endcase
  endfunction

  state_t state_r;
  ym_job_t job_r;
  logic err_r;
  logic [B_W-1:0] b_r;
  logic [SMALL_W-1:0] bp_r;
  logic crc24_r;
  logic [5:0] nlqm_r;
  logic [CB_IDX_W-1:0] num_cb_r;
  logic [KP_W-1:0] kprime_r;
  logic [KP_W-1:0] zmin_r;
  logic [ZC_W-1:0] zc_r;
  logic [ILS_W-1:0] ils_r;
  logic [NCB_W-1:0] n_r;
  logic [NCB_W-1:0] ncb_r;
  logic [NCB_W-1:0] k0_r;
  logic [G_W-1:0] gp_r;
  logic [E_W-1:0] e_quot_r;
  logic e_round_r;
  logic [E_W+2:0] e_part_lo_r;
  logic [E_W+2:0] e_part_hi_r;
  logic [E_W+5:0] e_lo_wide_r;
  logic [E_W-1:0] e_lo_r;
  logic [E_W-1:0] e_hi_r;
  logic [CB_IDX_W-1:0] num_lo_r;
  logic [5:0] k0_quot_r;

  logic out_valid_r;
  ym_tb_ctx_t out_r;

  logic div_start;
  logic [DIVIDEND_W-1:0] div_dividend;
  logic [COUNT_W-1:0] div_bits;
  logic [DIVISOR_W-1:0] div_divisor;
  logic div_busy;
  logic div_done;
  logic [DIVIDEND_W-1:0] div_quotient;
  logic [DIVISOR_W-1:0] div_remainder;
  logic div_rem_zero;

  logic field_err;
  logic [B_W-1:0] b_value;
  logic [B_W-1:0] kcb;
  logic [B_W-1:0] b_max;
  logic [4:0] kb_value;
  logic zc_err;
  logic [ZC_W-1:0] lift_zc;
  logic [ILS_W-1:0] lift_ils;
  logic lift_found;
  logic [NCB_W-1:0] n_value;
  logic [33:0] lbrm_triple;
  logic [20:0] k0_product;
  logic [E_W+5:0] e_hi_wide;

  ym_divider #(
    .DIVIDEND_W(DIVIDEND_W),
    .DIVISOR_W(DIVISOR_W)
  ) u_divider (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_start(div_start),
    .i_dividend(div_dividend),
    .i_bits(div_bits),
    .i_divisor(div_divisor),
    .o_busy(div_busy),
    .o_done(div_done),
    .o_quotient(div_quotient),
    .o_remainder(div_remainder)
  );

  assign div_rem_zero = (div_remainder == '0);

  // Check the fields that need no division
  always_comb begin
    field_err = 1'b0;
    if (!(job_r.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8})) field_err = 1'b1;
    if (job_r.nl == 3'd0 || job_r.nl > 3'd4) field_err = 1'b1;
    if (job_r.tbs == '0 || job_r.tbs[2:0] != 3'b000) field_err = 1'b1;
    if (job_r.g == '0) field_err = 1'b1;
    if (job_r.max_iter == '0) field_err = 1'b1;
    if (job_r.pre_iter == 2'd3) field_err = 1'b1;
    if (job_r.out_addr[5:0] != 6'd0) field_err = 1'b1;
    if (job_r.harq_en && job_r.harq_addr[5:0] != 6'd0) field_err = 1'b1;
    if (job_r.soft_en && job_r.soft_addr[5:0] != 6'd0) field_err = 1'b1;
    if (job_r.compand && !HARQ_COMPAND) field_err = 1'b1;
    if (job_r.lbrm && job_r.tbs_lbrm == '0) field_err = 1'b1;
    if (job_r.budget_en && (job_r.min_iter == '0 || job_r.min_iter > job_r.max_iter)) field_err = 1'b1;
  end

  // Form B and the segmentation limits
  assign b_value = (job_r.tbs > TBS_W'(3824)) ? B_W'(job_r.tbs) + B_W'(24) : B_W'(job_r.tbs) + B_W'(16);
  assign kcb = job_r.bg2 ? B_W'(KCB2) : B_W'(KCB1);
  assign b_max = job_r.bg2 ? B_W'(B_MAX2) : B_W'(B_MAX1);

  // Pick Kb
  always_comb begin
    if (!job_r.bg2) kb_value = 5'd22;
    else if (b_r > B_W'(640)) kb_value = 5'd10;
    else if (b_r > B_W'(560)) kb_value = 5'd9;
    else if (b_r > B_W'(192)) kb_value = 5'd8;
    else kb_value = 5'd6;
  end

  assign zc_err = job_r.bg2 && (kprime_r > KP_W'(KCB2));

  // Find the smallest lifting size not below zmin
  always_comb begin
    lift_zc = '0;
    lift_ils = '0;
    lift_found = 1'b0;
    for (int i = NUM_LIFT_SIZES - 1; i >= 0; i--) begin
      if (KP_W'(lift_size(i)) >= zmin_r) begin
        lift_zc = lift_size(i);
        lift_ils = lift_set(i);
        lift_found = 1'b1;
      end
    end
  end

  // Form N from Zc
  assign n_value = job_r.bg2 ? (NCB_W'(zc_r) << 5) + (NCB_W'(zc_r) << 4) + (NCB_W'(zc_r) << 1)
                             : (NCB_W'(zc_r) << 6) + (NCB_W'(zc_r) << 1);

  assign lbrm_triple = {job_r.tbs_lbrm, 1'b0} + 34'(job_r.tbs_lbrm);
  assign k0_product = 21'(rv_fraction(job_r.bg2, job_r.rv)) * 21'(ncb_r);
  assign e_hi_wide = e_lo_wide_r + (e_round_r ? (E_W + 6)'(nlqm_r) : '0);

  // Select the operands of the shared divider
  always_comb begin
    div_start = 1'b0;
    div_dividend = '0;
    div_bits = '0;
    div_divisor = '0;
    case (state_r)
      ST_C_DIV: begin
        div_start = 1'b1;
        div_dividend = {b_r[SMALL_W-1:0], (DIVIDEND_W - SMALL_W)'(0)};
        div_bits = COUNT_W'(SMALL_W);
        div_divisor = DIVISOR_W'(kcb - B_W'(24));
      end
      ST_KP_DIV: begin
        div_start = 1'b1;
        div_dividend = {bp_r, (DIVIDEND_W - SMALL_W)'(0)};
        div_bits = COUNT_W'(SMALL_W);
        div_divisor = DIVISOR_W'(num_cb_r);
      end
      ST_ZC_DIV: begin
        div_start = !zc_err;
        div_dividend = {kprime_r, (DIVIDEND_W - KP_W)'(0)};
        div_bits = COUNT_W'(KP_W);
        div_divisor = DIVISOR_W'(kb_value);
      end
      ST_G_DIV: begin
        div_start = 1'b1;
        div_dividend = {job_r.g, (DIVIDEND_W - G_W)'(0)};
        div_bits = COUNT_W'(G_W);
        div_divisor = DIVISOR_W'(nlqm_r);
      end
      ST_E_DIV: begin
        div_start = 1'b1;
        div_dividend = {gp_r, (DIVIDEND_W - G_W)'(0)};
        div_bits = COUNT_W'(G_W);
        div_divisor = DIVISOR_W'(num_cb_r);
      end
      ST_NCB_DIV: begin
        div_start = 1'b1;
        div_dividend = lbrm_triple;
        div_bits = COUNT_W'(DIVIDEND_W);
        div_divisor = DIVISOR_W'({num_cb_r, 1'b0});
      end
      ST_K0_DIV: begin
        div_start = 1'b1;
        div_dividend = {k0_product, (DIVIDEND_W - 21)'(0)};
        div_bits = COUNT_W'(21);
        div_divisor = DIVISOR_W'(n_r);
      end
      default: ;
    endcase
  end

  // Sequence the derivation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      state_r <= ST_IDLE;
      err_r <= 1'b0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_job_valid) begin
            state_r <= ST_CHECK;
            err_r <= 1'b0;
          end
        end

        ST_CHECK: begin
          if (field_err) begin
            err_r <= 1'b1;
            state_r <= ST_OUT;
          end else if (b_value <= kcb) begin
            state_r <= ST_ZC_DIV;
          end else if (b_value > b_max) begin
            err_r <= 1'b1;
            state_r <= ST_OUT;
          end else begin
            state_r <= ST_C_DIV;
          end
        end

        ST_C_DIV: state_r <= ST_C_WAIT;

        ST_C_WAIT: if (div_done) state_r <= ST_BP;

        ST_BP: state_r <= ST_KP_DIV;

        ST_KP_DIV: state_r <= ST_KP_WAIT;

        ST_KP_WAIT: begin
          if (div_done) begin
            if (!div_rem_zero) begin
              err_r <= 1'b1;
              state_r <= ST_OUT;
            end else begin
              state_r <= ST_ZC_DIV;
            end
          end
        end

        ST_ZC_DIV: begin
          if (zc_err) begin
            err_r <= 1'b1;
            state_r <= ST_OUT;
          end else begin
            state_r <= ST_ZC_WAIT;
          end
        end

        ST_ZC_WAIT: if (div_done) state_r <= ST_LIFT;

        ST_LIFT: begin
          if (!lift_found || 32'(lift_zc) > Z_MAX) begin
            err_r <= 1'b1;
            state_r <= ST_OUT;
          end else begin
            state_r <= ST_G_DIV;
          end
        end

        ST_G_DIV: state_r <= ST_G_WAIT;

        ST_G_WAIT: begin
          if (div_done) begin
            if (!div_rem_zero) begin
              err_r <= 1'b1;
              state_r <= ST_OUT;
            end else begin
              state_r <= ST_E_DIV;
            end
          end
        end

        ST_E_DIV: state_r <= ST_E_WAIT;

        // Reject G' below C as well, because a block with E of zero would get no LLRs
        ST_E_WAIT: begin
          if (div_done) begin
            if (div_quotient[DIVIDEND_W-1:E_W] != '0 || div_quotient == '0) begin
              err_r <= 1'b1;
              state_r <= ST_OUT;
            end else begin
              state_r <= ST_E_MUL;
            end
          end
        end

        ST_E_MUL: state_r <= ST_E_CHECK;

        ST_E_CHECK: begin
          if (e_hi_wide > (E_W + 6)'(E_LIMIT)) begin
            err_r <= 1'b1;
            state_r <= ST_OUT;
          end else if (job_r.lbrm) begin
            state_r <= ST_NCB_DIV;
          end else if (job_r.rv != 2'd0) begin
            state_r <= ST_K0_DIV;
          end else begin
            state_r <= ST_OUT;
          end
        end

        ST_NCB_DIV: state_r <= ST_NCB_WAIT;

        ST_NCB_WAIT: begin
          if (div_done) state_r <= (job_r.rv != 2'd0) ? ST_K0_DIV : ST_OUT;
        end

        ST_K0_DIV: state_r <= ST_K0_WAIT;

        ST_K0_WAIT: if (div_done) state_r <= ST_K0_MUL;

        ST_K0_MUL: state_r <= ST_OUT;

        ST_OUT: if (!out_valid_r) state_r <= ST_IDLE;

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Capture intermediate results
  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_IDLE: begin
        if (i_job_valid) job_r <= i_job;
      end

      ST_CHECK: begin
        b_r <= b_value;
        crc24_r <= (job_r.tbs > TBS_W'(3824));
        nlqm_r <= 6'(job_r.nl) * 6'(job_r.qm);
        num_cb_r <= CB_IDX_W'(1);
        kprime_r <= KP_W'(b_value);
        ncb_r <= '0;
        k0_r <= '0;
      end

      ST_C_WAIT: begin
        if (div_done) num_cb_r <= CB_IDX_W'(div_quotient) + CB_IDX_W'(!div_rem_zero);
      end

      ST_BP: begin
        bp_r <= SMALL_W'(b_r + (B_W'(num_cb_r) << 4) + (B_W'(num_cb_r) << 3));
      end

      ST_KP_WAIT: begin
        if (div_done) kprime_r <= KP_W'(div_quotient);
      end

      ST_ZC_WAIT: begin
        if (div_done) zmin_r <= KP_W'(div_quotient) + KP_W'(!div_rem_zero);
      end

      ST_LIFT: begin
        zc_r <= lift_zc;
        ils_r <= lift_ils;
      end

      ST_G_DIV: n_r <= n_value;

      ST_G_WAIT: begin
        if (div_done) gp_r <= G_W'(div_quotient);
      end

      // Split the product E' Nl Qm over two cycles by the halves of Nl Qm, so
      // that no cycle holds a whole 30-by-6 multiply
      ST_E_WAIT: begin
        if (div_done) begin
          e_quot_r <= E_W'(div_quotient);
          e_round_r <= !div_rem_zero;
          num_lo_r <= num_cb_r - CB_IDX_W'(div_remainder);
          e_part_lo_r <= (E_W + 3)'(E_W'(div_quotient)) * (E_W + 3)'(nlqm_r[2:0]);
          e_part_hi_r <= (E_W + 3)'(E_W'(div_quotient)) * (E_W + 3)'(nlqm_r[5:3]);
        end
      end

      ST_E_MUL: begin
        e_lo_wide_r <= (E_W + 6)'(e_part_lo_r) + ((E_W + 6)'(e_part_hi_r) << 3);
        ncb_r <= n_r;
      end

      ST_E_CHECK: begin
        e_lo_r <= E_W'(e_lo_wide_r);
        e_hi_r <= E_W'(e_hi_wide);
      end

      ST_NCB_WAIT: begin
        if (div_done && div_quotient < DIVIDEND_W'(n_r)) ncb_r <= NCB_W'(div_quotient);
      end

      ST_K0_WAIT: begin
        if (div_done) k0_quot_r <= 6'(div_quotient);
      end

      ST_K0_MUL: k0_r <= NCB_W'(k0_quot_r) * NCB_W'(zc_r);

      default: ;
    endcase
  end

  assign o_job_ready = (state_r == ST_IDLE);

  // Hold the finished record until the fork takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      out_valid_r <= 1'b0;
    end else if (state_r == ST_OUT && !out_valid_r) begin
      out_valid_r <= 1'b1;
    end else if (i_tb_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_OUT && !out_valid_r) begin
      out_r <= '0;
      out_r.job <= job_r;
      out_r.desc_err <= err_r;
      if (!err_r) begin
        out_r.num_cb <= num_cb_r;
        out_r.kprime <= kprime_r;
        out_r.zc <= zc_r;
        out_r.ils <= ils_r;
        out_r.ncb <= ncb_r;
        out_r.k0 <= k0_r;
        out_r.e_lo <= e_lo_r;
        out_r.e_hi <= e_hi_r;
        out_r.num_lo <= num_lo_r;
        out_r.tb_crc24 <= crc24_r;
      end
    end
  end

  assign o_tb_valid = out_valid_r;
  assign o_tb = out_r;
  assign o_busy = (state_r != ST_IDLE);

`ifndef SYNTHESIS
  a_e_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_E_CHECK |-> e_lo_wide_r == (E_W + 6)'(e_quot_r) * (E_W + 6)'(nlqm_r));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_valid && !i_tb_ready |=> $past(
      i_srst_clear
  ) || (o_tb_valid && $stable(
      o_tb
  )));
  a_div_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> !div_busy);
  a_legal_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tb_valid && !o_tb.desc_err |-> o_tb.num_cb != '0 && 32'(o_tb.num_cb) <= MAX_CB
      && o_tb.num_lo <= o_tb.num_cb && o_tb.zc != '0 && 32'(o_tb.zc) <= Z_MAX);
  a_legal_e :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tb_valid && !o_tb.desc_err |-> o_tb.e_lo != '0 && o_tb.e_hi >= o_tb.e_lo);
`endif

endmodule
