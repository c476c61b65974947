// Column-parallel CRC check over a hard-decision snapshot

module ym_crc_wide
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  input  logic i_start,
  input  logic [1:0] i_sel,
  input  logic [ZC_W-1:0] i_zc,
  input  logic [KP_W-1:0] i_kprime,
  input  logic [4:0] i_num_cols,

  // Snapshot column read
  output logic [4:0] o_col_index,
  input  logic [Z_MAX-1:0] i_col_data,

  output logic o_busy,
  output logic o_done,
  output logic o_ok
);

  // Polynomials with their top term: CRC24A, CRC24B, CRC16
  localparam int unsigned CRC_W = 24;
  localparam int unsigned NUM_POLY = 3;
  localparam logic [CRC_W:0] POLY[NUM_POLY] = '{25'h1864CFB, 25'h1800063, 25'h0011021};

  function automatic logic [CRC_W:0] times_x(input logic [CRC_W:0] value, input logic [1:0] p);
    logic [CRC_W:0] shifted;
    shifted = value << 1;
    if ((p == 2'd2) ? shifted[16] : shifted[CRC_W]) shifted = shifted ^ POLY[p];
    return shifted;
  endfunction

  function automatic logic [CRC_W:0] times_x_inverse(input logic [CRC_W:0] value, input logic [1:0] p);
    return value[0] ? ((value ^ POLY[p]) >> 1) : (value >> 1);
  endfunction

  // Bit i of x^-l mod g for every lane l
  function automatic logic [Z_MAX-1:0] inverse_mask(input logic [1:0] p, input logic [4:0] i);
    logic [Z_MAX-1:0] mask;
    logic [CRC_W:0] power;
    power = 1;
    for (int l = 0; l < int'(Z_MAX); l++) begin
      mask[l] = power[i];
      power = times_x_inverse(power, p);
    end
    return mask;
  endfunction

  // x^Zc mod g for a lifting size
  function automatic logic [CRC_W-1:0] lift_power(input logic [1:0] p, input int unsigned zc);
    logic [CRC_W:0] power;
    power = 1;
    for (int unsigned k = 0; k < zc; k++) power = times_x(power, p);
    return power[CRC_W-1:0];
  endfunction

  logic [Z_MAX-1:0] masks [NUM_POLY][CRC_W];
  logic [CRC_W-1:0] powers [NUM_POLY][NUM_LIFT];

  for (genvar p = 0; p < int'(NUM_POLY); p++) begin : g_poly
    for (genvar i = 0; i < int'(CRC_W); i++) begin : g_bit
      localparam logic [Z_MAX-1:0] MASK = inverse_mask(2'(p), 5'(i));
      assign masks[p][i] = MASK;
    end
    for (genvar n = 0; n < int'(NUM_LIFT); n++) begin : g_lift
      localparam logic [CRC_W-1:0] POWER = lift_power(2'(p), 32'(LIFT_ZC[n]));
      assign powers[p][n] = POWER;
    end
  end

  // Bit j of x^k mod g for every product term k
  localparam int unsigned PROD_W = 2 * CRC_W - 1;

  function automatic logic [PROD_W-1:0] reduce_mask(input logic [1:0] p, input logic [4:0] j);
    logic [PROD_W-1:0] mask;
    logic [CRC_W:0] power;
    power = 1;
    for (int k = 0; k < int'(PROD_W); k++) begin
      mask[k] = power[j];
      power = times_x(power, p);
    end
    return mask;
  endfunction

  logic [PROD_W-1:0] reduce_masks[NUM_POLY][CRC_W];

  for (genvar p = 0; p < int'(NUM_POLY); p++) begin : g_reduce
    for (genvar j = 0; j < int'(CRC_W); j++) begin : g_bit
      localparam logic [PROD_W-1:0] MASK = reduce_mask(2'(p), 5'(j));
      assign reduce_masks[p][j] = MASK;
    end
  end

  // Multiply two residues as a carry-less product and a constant reduction, so that the
  // Horner step is two balanced XOR trees rather than a 24-step chain
  function automatic logic [PROD_W-1:0] clmul(input logic [CRC_W-1:0] a, input logic [CRC_W-1:0] b);
    logic [PROD_W-1:0] prod;
    for (int k = 0; k < int'(PROD_W); k++) begin
      logic [CRC_W-1:0] terms;
      terms = '0;
      for (int i = 0; i < int'(CRC_W); i++) begin
        if ((k >= i) && (k - i < int'(CRC_W))) terms[i] = b[i] && a[k-i];
      end
      prod[k] = ^terms;
    end
    return prod;
  endfunction

  logic [PROD_W-1:0] product;
  logic [CRC_W-1:0] reduced [NUM_POLY];

  logic running_r;
  logic [4:0] index_r;
  logic [4:0] num_cols_r;
  logic [1:0] sel_r;
  logic signed [KP_W+1:0] remain_r;
  logic [ZC_W-1:0] zc_r;
  logic [CRC_W-1:0] step_r;

  logic s1_valid_r;
  logic s1_last_r;
  logic [Z_MAX-1:0] s1_data_r;
  logic s2_valid_r;
  logic s2_last_r;
  logic [CRC_W-1:0] s2_term_r;
  logic [CRC_W-1:0] acc_r;
  logic done_r;
  logic ok_r;

  // Walk the columns, tracking how many bits remain below K'
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      running_r <= 1'b0;
      index_r <= '0;
    end else if (i_start) begin
      running_r <= 1'b1;
      index_r <= '0;
    end else if (running_r) begin
      index_r <= index_r + 1'b1;
      if (index_r == num_cols_r - 1'b1) running_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      logic [CRC_W-1:0] step;
      step = '0;
      for (int n = 0; n < int'(NUM_LIFT); n++) begin
        if (LIFT_ZC[n] == i_zc) step = (i_sel < 2'(NUM_POLY)) ? powers[i_sel][n] : '0;
      end
      step_r <= step;
      sel_r <= i_sel;
      zc_r <= i_zc;
      num_cols_r <= i_num_cols;
      remain_r <= (KP_W + 2)'(i_kprime);
    end else if (running_r) begin
      remain_r <= remain_r - (KP_W + 2)'(zc_r);
    end
  end

  assign o_col_index = index_r;

  // Stage 1: drop bits at or above K'
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= running_r;
    end
    s1_last_r <= (index_r == num_cols_r - 1'b1);
    for (int l = 0; l < int'(Z_MAX); l++) begin
      s1_data_r[l] <= i_col_data[l] && (remain_r > (KP_W + 2)'(l));
    end
  end

  // Stage 2: fold the column into one residue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
    s2_last_r <= s1_last_r;
    for (int i = 0; i < int'(CRC_W); i++) begin
      s2_term_r[i] <= (sel_r < 2'(NUM_POLY)) ? ^(s1_data_r & masks[sel_r][i]) : 1'b0;
    end
  end

  // Stage 3: Horner step over the columns
  assign product = clmul(acc_r, step_r);

  for (genvar p = 0; p < int'(NUM_POLY); p++) begin : g_residue
    for (genvar j = 0; j < int'(CRC_W); j++) begin : g_bit
      assign reduced[p][j] = ^(product & reduce_masks[p][j]);
    end
  end

  always_ff @(posedge i_clk) begin
    logic [CRC_W-1:0] acc;
    if (!i_rst_n || i_clr) begin
      acc_r <= '0;
      done_r <= 1'b0;
      ok_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        acc_r <= '0;
      end else if (s2_valid_r) begin
        acc = ((sel_r < 2'(NUM_POLY)) ? reduced[sel_r] : '0) ^ s2_term_r;
        acc_r <= acc;
        if (s2_last_r) begin
          done_r <= 1'b1;
          ok_r <= (acc == '0);
        end
      end
    end
  end

  assign o_done = done_r;
  assign o_ok = ok_r;
  assign o_busy = running_r || s1_valid_r || s2_valid_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) i_start |-> !o_busy);
  a_sel_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) i_start |-> (i_sel < 2'd3));
  a_sel_held_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) o_busy |-> (sel_r < 2'(NUM_POLY)));
  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n || i_clr |=> !o_busy && !o_done);
`endif

endmodule
