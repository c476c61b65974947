// Soft-buffer read-modify-write

module ym_rrec_rmw
  import ym_pkg::*;
#(
  parameter int unsigned NWORDS = 396,
  parameter int unsigned BANK_DEPTH = 198
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,
  input  logic i_invalidate,

  // Runs from the walker
  input  logic i_run_valid,
  input  logic [NCB_W-1:0] i_run_p,
  input  logic [6:0] i_run_len,
  input  logic [5:0] i_run_lane,
  input  logic [WORD_W-1:0] i_run_data,
  input  logic i_run_kernel_last,
  output logic o_busy,
  output logic o_kernel_written,

  // Drain reads, served on the banks the fill leaves free
  output logic [1:0] o_bank_busy,
  input  logic [1:0] i_drain_re,
  input  logic [$clog2(BANK_DEPTH)-1:0] i_drain_raddr [2],
  output logic [WORD_W-1:0] o_rdata [2],
  output logic [NWORDS-1:0] o_word_valid
);

  localparam int unsigned LANES = WORD_POS;
  localparam int unsigned BADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned WIDX_W = $clog2(NWORDS);

  // Add stage
  logic add_valid_r;
  logic add_kernel_last_r;
  logic [1:0] add_en_r;
  logic [BADDR_W-1:0] add_addr_r [2];
  logic [LANES-1:0] add_mask_r [2];
  logic [WORD_W-1:0] add_rot_r;
  logic [1:0] add_fwd_r;
  logic [1:0] add_old_valid_r;

  // Last write of each bank, for forwarding
  logic [WORD_W-1:0] last_data_r [2];

  // Soft buffer
  logic [NWORDS-1:0] word_valid_r;
  logic [1:0] fill_re;
  logic [1:0] ram_we;
  logic [BADDR_W-1:0] ram_waddr [2];
  logic [WORD_W-1:0] ram_wdata [2];
  logic [1:0] ram_re;
  logic [BADDR_W-1:0] ram_raddr [2];
  logic [WORD_W-1:0] ram_rdata [2];

  // Add stage inputs
  logic [WIDX_W-1:0] a_word;
  logic [WIDX_W-1:0] a_word_hi;
  logic [5:0] a_off;
  logic [7:0] a_end;
  logic [5:0] a_rot_amt;
  logic [BADDR_W-1:0] a_addr [2];
  logic [WIDX_W-1:0] a_index [2];
  logic [1:0] a_en;
  logic [1:0] a_fwd;
  logic [1:0] a_old_valid;
  logic [WORD_W-1:0] a_rot;
  logic [LANES-1:0] a_mask_lo;
  logic [LANES-1:0] a_mask_hi;
  logic a_two;

  // Lane-wise 8-bit saturating add
  function automatic logic [LLR_W-1:0] sat_add(input logic [LLR_W-1:0] a, input logic [LLR_W-1:0] b);
    logic signed [LLR_W:0] sum;
    sum = $signed({a[LLR_W-1], a}) + $signed({b[LLR_W-1], b});
    if (sum > 9'sd127) return 8'sd127;
    if (sum < -9'sd127) return -8'sd127;
    return sum[LLR_W-1:0];
  endfunction

  // Place the run in its one or two soft-buffer words
  assign a_word = WIDX_W'(i_run_p >> 6);
  assign a_word_hi = a_word + 1'b1;
  assign a_off = i_run_p[5:0];
  assign a_end = 8'(a_off) + 8'(i_run_len);
  assign a_two = (a_end > 8'(LANES));
  assign a_rot_amt = a_off - i_run_lane;

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      a_rot[x*LLR_W+:LLR_W] = i_run_data[6'(6'(x) - a_rot_amt)*LLR_W+:LLR_W];
      a_mask_lo[x] = (6'(x) >= a_off) && (8'(x) < a_end);
      a_mask_hi[x] = (8'(x) + 8'(LANES) < a_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= i_run_valid;
    end
  end

  // Bank of each word of the run
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      a_en[b] = (a_word[0] == 1'(b)) || a_two;
      a_addr[b] = (a_word[0] == 1'(b)) ? BADDR_W'(a_word >> 1) : BADDR_W'(a_word_hi >> 1);
    end
  end

  // Decide the source of the old value one stage ahead. The write of this cycle
  // is not seen by this cycle's read, so it is forwarded, and it also makes its
  // word valid. The bank a run leaves idle may point past the last word, so that
  // read gives 0.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      a_index[b] = {a_addr[b], 1'(b)};
      a_fwd[b] = ram_we[b] && (ram_waddr[b] == a_addr[b]);
      a_old_valid[b] = a_fwd[b] ||
                       ((32'(a_index[b]) < NWORDS) && word_valid_r[a_index[b]]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run_valid) begin
      add_rot_r <= a_rot;
      add_en_r <= a_en;
      add_addr_r <= a_addr;
      add_mask_r[a_word[0]] <= a_mask_lo;
      add_mask_r[a_word_hi[0]] <= a_mask_hi;
      add_fwd_r <= a_fwd;
      add_old_valid_r <= a_old_valid;
      add_kernel_last_r <= i_run_kernel_last;
    end
  end

  // Read-modify-write with the previous cycle's write forwarded
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [WORD_W-1:0] old;
      ram_we[b] = add_valid_r && add_en_r[b];
      ram_waddr[b] = add_addr_r[b];
      if (add_fwd_r[b]) old = last_data_r[b];
      else if (add_old_valid_r[b]) old = ram_rdata[b];
      else old = '0;
      for (int l = 0; l < LANES; l++) begin
        ram_wdata[b][l*LLR_W+:LLR_W] =
            sat_add(old[l*LLR_W+:LLR_W], add_mask_r[b][l] ? add_rot_r[l*LLR_W+:LLR_W] : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (ram_we[b]) last_data_r[b] <= ram_wdata[b];
    end
  end

  // The last kernel write lands in the RAM at the end of this cycle
  assign o_kernel_written = add_valid_r && add_kernel_last_r;
  assign o_busy = add_valid_r;

  // Word valid bits stand in for clearing the soft buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr || i_invalidate) begin
      word_valid_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (ram_we[b]) word_valid_r[{ram_waddr[b], 1'(b)}] <= 1'b1;
      end
    end
  end

  assign o_word_valid = word_valid_r;

  // Read ports: the fill's read of a bank wins, and the drain issues only on a
  // bank the fill leaves free
  always_comb begin
    fill_re = '0;
    if (i_run_valid) begin
      fill_re[a_word[0]] = 1'b1;
      fill_re[a_word_hi[0]] = fill_re[a_word_hi[0]] || a_two;
    end
  end

  assign o_bank_busy = fill_re;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ram_re[b] = fill_re[b] || i_drain_re[b];
      ram_raddr[b] = i_drain_raddr[b];
    end
    if (i_run_valid) begin
      ram_raddr[a_word[0]] = BADDR_W'(a_word >> 1);
      if (a_two) ram_raddr[a_word_hi[0]] = BADDR_W'(a_word_hi >> 1);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ym_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(BANK_DEPTH)
    ) u_soft (
      .i_clk(i_clk),
      .i_we(ram_we[b] && i_rst_n),
      .i_waddr(ram_waddr[b]),
      .i_wdata(ram_wdata[b]),
      .i_re(ram_re[b] && i_rst_n),
      .i_raddr(ram_raddr[b]),
      .o_rdata(ram_rdata[b])
    );
  end

  assign o_rdata = ram_rdata;

`ifndef SYNTHESIS
  logic [BADDR_W-1:0] check_waddr_r;
  always_ff @(posedge i_clk) check_waddr_r <= ram_waddr[0];
  a_valid_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_we[0] && !i_clr && !i_invalidate |=> word_valid_r[{
    check_waddr_r, 1'b0
  }]);
  a_invalidate_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_invalidate |-> !ram_we[0] && !ram_we[1] && !i_run_valid);
  a_read_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_re & i_drain_re) == '0);
  a_run_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run_valid |-> 32'(a_word) < NWORDS && (!a_two || 32'(a_word_hi) < NWORDS));
  a_old_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run_valid |-> (!a_en[0] || 32'(a_index[0]) < NWORDS) &&
                    (!a_en[1] || 32'(a_index[1]) < NWORDS));
`endif

endmodule
