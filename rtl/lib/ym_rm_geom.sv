// Rate-matching block geometry

module ym_rm_geom
  import ym_pkg::*;
(
  input  logic i_clk,

  // Block parameters, held while the geometry is read
  input  logic i_bg2,
  input  logic [ZC_W-1:0] i_zc,
  input  logic [KP_W-1:0] i_kprime,
  input  logic [NCB_W-1:0] i_ncb,
  input  logic [NCB_W-1:0] i_k0,

  // Filler range, non-filler length and start index, four cycles after the parameters
  output logic [NCB_W-1:0] o_fs,
  output logic [NCB_W-1:0] o_nf,
  output logic [NCB_W-1:0] o_len,
  output logic [NCB_W-1:0] o_v0,
  output logic o_fs_is_len
);

  localparam int unsigned POS_W = NCB_W + 1;

  logic [POS_W-1:0] fs_raw_r;
  logic [POS_W-1:0] fe_raw_r;
  logic [NCB_W-1:0] fs_r;
  logic [NCB_W-1:0] fe_r;
  logic [NCB_W-1:0] nf_r;
  logic [NCB_W-1:0] len_r;
  logic [NCB_W-1:0] v0_r;
  logic fs_is_len_r;

  // Clip the filler range at Ncb
  always_ff @(posedge i_clk) begin
    fs_raw_r <= POS_W'(i_kprime) - POS_W'({i_zc, 1'b0});
    fe_raw_r <= i_bg2 ? POS_W'({i_zc, 3'b0}) : POS_W'({i_zc, 4'b0}) + POS_W'({i_zc, 2'b0});
    fs_r <= (fs_raw_r < POS_W'(i_ncb)) ? NCB_W'(fs_raw_r) : i_ncb;
    fe_r <= (fe_raw_r < POS_W'(i_ncb)) ? NCB_W'(fe_raw_r) : i_ncb;
    nf_r <= fe_r - fs_r;
    len_r <= i_ncb - (fe_r - fs_r);
  end

  // Map k0 onto the non-filler sequence
  always_ff @(posedge i_clk) begin
    logic [POS_W-1:0] v0_raw;
    if (i_k0 < fs_r) v0_raw = POS_W'(i_k0);
    else if (i_k0 < fe_r) v0_raw = POS_W'(fs_r);
    else v0_raw = POS_W'(i_k0 - nf_r);
    v0_r <= (v0_raw == POS_W'(len_r)) ? '0 : NCB_W'(v0_raw);
    fs_is_len_r <= (fs_r == len_r);
  end

  assign o_fs = fs_r;
  assign o_nf = nf_r;
  assign o_len = len_r;
  assign o_v0 = v0_r;
  assign o_fs_is_len = fs_is_len_r;

endmodule
