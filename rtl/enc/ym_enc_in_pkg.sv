// Payload input definitions

package ym_enc_in_pkg;

  import ym_pkg::*;

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEATS_W = TBS_W - 8;
  localparam int unsigned BYTE_POS_W = TBS_W - 2;
  localparam int unsigned BIT_POS_W = TBS_W + 1;
  localparam int unsigned TAIL_W = 48;

  // CRC generators of TS 38.212 clause 5.1 without their top term
  localparam int unsigned CRC_MAX_W = 24;
  localparam logic [CRC_MAX_W-1:0] CRC24A_POLY = 24'h864CFB;
  localparam logic [CRC_MAX_W-1:0] CRC24B_POLY = 24'h800063;
  localparam logic [CRC_MAX_W-1:0] CRC16_POLY = 24'h001021;
  localparam int unsigned FEED_W = CRC_MAX_W + AXI_DATA_W;

  // Transport block as the payload stages see it
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [TBS_W-1:0] tbs;
    logic [BEATS_W-1:0] beats;
    logic [CB_IDX_W-1:0] num_cb;
    logic [KP_W-1:0] seg_bits;
    logic crc24;
    logic [ZC_W-1:0] zc;
    logic bg2;
  } ym_enc_in_tb_t;

  // Dependence of each register bit on the old register (bits below CRC_MAX_W) and on the
  // bits fed (above, first fed at CRC_MAX_W), found by running the serial register symbolically
  function automatic logic [CRC_MAX_W-1:0][FEED_W-1:0] crc_feed_masks(
      input logic [CRC_MAX_W-1:0] poly, input int unsigned width, input int unsigned bits);
    logic [CRC_MAX_W-1:0][FEED_W-1:0] dep;
    logic [FEED_W-1:0] feedback;
    for (int k = 0; k < int'(CRC_MAX_W); k++) dep[k] = (k < int'(width)) ? (FEED_W'(1) << k) : '0;
    for (int i = 0; i < int'(bits); i++) begin
      feedback = dep[width-1] ^ (FEED_W'(1) << (CRC_MAX_W + i));
      for (int k = int'(width) - 1; k > 0; k--) dep[k] = dep[k-1];
      dep[0] = '0;
      for (int k = 0; k < int'(width); k++) if (poly[k]) dep[k] = dep[k] ^ feedback;
    end
    return dep;
  endfunction

  // Reverse the bits of each byte, so that bit 8 b + i is the i-th bit sent of byte b
  function automatic logic [AXI_DATA_W-1:0] stream_order(input logic [AXI_DATA_W-1:0] beat);
    logic [AXI_DATA_W-1:0] out;
    for (int b = 0; b < int'(BEAT_BYTES); b++) begin
      for (int i = 0; i < 8; i++) out[8*b+i] = beat[8*b+7-i];
    end
    return out;
  endfunction

  // Widen a byte mask to bits
  function automatic logic [AXI_DATA_W-1:0] byte_mask_bits(input logic [BEAT_BYTES-1:0] mask);
    logic [AXI_DATA_W-1:0] out;
    for (int b = 0; b < int'(BEAT_BYTES); b++) out[8*b+:8] = {8{mask[b]}};
    return out;
  endfunction

endpackage
