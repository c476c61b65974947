// Encode-direction testbench types

package ym_tb_enc_pkg;
  import ym_pkg::*;

  localparam int unsigned SEGMENT_BITS = 128;
  localparam longint unsigned E_LIMIT = 64'(2 ** 24 - 1);
  localparam int unsigned CRC16_LIMIT = 3824;
  localparam int unsigned RUN_BEAT_BITS = AXI_DATA_W;

  // Encode descriptor as read from the ring
  typedef struct {
    logic [TAG_W-1:0] tag;
    bit bg2;
    bit lbrm;
    int unsigned qm;
    int unsigned nl;
    int unsigned rv;
    longint unsigned tbs;
    longint unsigned g;
    longint unsigned tbs_lbrm;
    logic [63:0] out_addr;
    logic [63:0] tb_addr;
    logic [63:0] cookie;
  } ym_tb_enc_desc_t;

  // Reasons an encode descriptor is illegal, the first one found is kept
  typedef enum int {
    ILLEGAL_NONE,
    ILLEGAL_QM,
    ILLEGAL_NL,
    ILLEGAL_TBS,
    ILLEGAL_OUT_ADDR,
    ILLEGAL_TB_ADDR,
    ILLEGAL_TBS_LBRM,
    ILLEGAL_G,
    ILLEGAL_BPRIME,
    ILLEGAL_NUM_CB,
    ILLEGAL_KPRIME,
    ILLEGAL_NO_LIFT,
    ILLEGAL_ZC,
    ILLEGAL_E,
    ILLEGAL_G_BELOW_C,
    ILLEGAL_SPLIT
  } ym_tb_enc_illegal_e;

  // Derived parameters of one encode job; the flags list every rule that fails
  typedef struct {
    ym_tb_enc_illegal_e reason;
    bit bad_tb_addr;
    bit bad_split;
    int unsigned c;
    int unsigned kprime;
    int unsigned zc;
    int unsigned ils;
    int unsigned k;
    int unsigned n;
    int unsigned ncb;
    int unsigned k0;
    longint unsigned e_lo;
    longint unsigned e_hi;
    int unsigned num_lo;
    bit crc24;
    int unsigned payload_beats;
    longint unsigned run_beats;
  } ym_tb_enc_tb_t;

  function automatic ym_tb_enc_desc_t unpack_descriptor(logic [AXI_DATA_W-1:0] beat);
    ym_tb_enc_desc_t desc;
    desc.tag = beat[15:0];
    desc.bg2 = beat[16];
    desc.lbrm = beat[23];
    desc.qm = int'(beat[27:24]);
    desc.nl = int'(beat[30:28]);
    desc.rv = int'(beat[33:32]);
    desc.tbs = 64'(beat[87:64]);
    desc.g = 64'(beat[127:96]);
    desc.tbs_lbrm = 64'(beat[159:128]);
    desc.out_addr = beat[255:192];
    desc.tb_addr = beat[319:256];
    desc.cookie = beat[383:320];
    return desc;
  endfunction

  function automatic string illegal_name(ym_tb_enc_illegal_e reason);
    case (reason)
      ILLEGAL_NONE: return "legal";
      ILLEGAL_QM: return "qm";
      ILLEGAL_NL: return "nl";
      ILLEGAL_TBS: return "tbs";
      ILLEGAL_OUT_ADDR: return "out_addr alignment";
      ILLEGAL_TB_ADDR: return "tb_addr alignment";
      ILLEGAL_TBS_LBRM: return "lbrm without tbs_lbrm";
      ILLEGAL_G: return "g";
      ILLEGAL_BPRIME: return "B' not a multiple of C";
      ILLEGAL_NUM_CB: return "C above 152";
      ILLEGAL_KPRIME: return "BG2 K' above 3840";
      ILLEGAL_NO_LIFT: return "no lifting size";
      ILLEGAL_ZC: return "Zc above Z_MAX";
      ILLEGAL_E: return "E above 2^24 - 1";
      ILLEGAL_G_BELOW_C: return "G' below C";
      default: return "B not a multiple of 8 C";
    endcase
  endfunction

  // Set index of a lifting size, or -1: Zc is a times a power of two, a in 2, 3, 5, .., 15
  function automatic int lifting_set(int unsigned zc);
    int unsigned odd;
    if (zc < 2 || zc > ZC_LIMIT) return -1;
    odd = zc;
    while (odd % 2 == 0) odd /= 2;
    case (odd)
      1: return 0;
      3: return 1;
      5: return 2;
      7: return 3;
      9: return 4;
      11: return 5;
      13: return 6;
      15: return 7;
      default: return -1;
    endcase
  endfunction

  function automatic int unsigned k0_factor(bit bg2, int unsigned rv);
    case (rv)
      1: return bg2 ? 13 : 17;
      2: return bg2 ? 25 : 33;
      3: return bg2 ? 43 : 56;
      default: return 0;
    endcase
  endfunction

  function automatic void flag(inout ym_tb_enc_tb_t tb, input ym_tb_enc_illegal_e reason);
    if (tb.reason == ILLEGAL_NONE) tb.reason = reason;
    if (reason == ILLEGAL_TB_ADDR) tb.bad_tb_addr = 1;
    if (reason == ILLEGAL_SPLIT) tb.bad_split = 1;
  endfunction

  // Derivation and legality of an encode job, as the decode derivation with the encode checks
  function automatic ym_tb_enc_tb_t derive(ym_tb_enc_desc_t desc, int unsigned z_max);
    ym_tb_enc_tb_t tb;
    longint unsigned b;
    longint unsigned bprime;
    longint unsigned kcb;
    longint unsigned step;
    longint unsigned g_prime;
    longint unsigned lbrm_ncb;
    int unsigned kb;
    bit mod_ok;
    tb = '{reason: ILLEGAL_NONE, default: 0};
    mod_ok = desc.qm inside {1, 2, 4, 6, 8} && desc.nl inside {[1 : 4]};
    if (!(desc.qm inside {1, 2, 4, 6, 8})) flag(tb, ILLEGAL_QM);
    if (!(desc.nl inside {[1 : 4]})) flag(tb, ILLEGAL_NL);
    if (desc.tbs == 0 || desc.tbs % 8 != 0) flag(tb, ILLEGAL_TBS);
    if (desc.out_addr[5:0] != 0) flag(tb, ILLEGAL_OUT_ADDR);
    if (desc.tb_addr[5:0] != 0) flag(tb, ILLEGAL_TB_ADDR);
    if (desc.lbrm && desc.tbs_lbrm == 0) flag(tb, ILLEGAL_TBS_LBRM);
    if (desc.g == 0 || (mod_ok && desc.g % (desc.qm * desc.nl) != 0)) flag(tb, ILLEGAL_G);
    tb.payload_beats = int'((desc.tbs + RUN_BEAT_BITS - 1) / RUN_BEAT_BITS);
    tb.run_beats = (desc.g + RUN_BEAT_BITS - 1) / RUN_BEAT_BITS;
    if (desc.tbs == 0) return tb;

    // Segmentation and lifting size
    tb.crc24 = desc.tbs > CRC16_LIMIT;
    b = desc.tbs + (tb.crc24 ? 24 : 16);
    kcb = desc.bg2 ? 3840 : 8448;
    if (b <= kcb) begin
      tb.c = 1;
      bprime = b;
    end else begin
      tb.c = int'((b + kcb - 24 - 1) / (kcb - 24));
      bprime = b + 24 * tb.c;
    end
    tb.kprime = int'((bprime + tb.c - 1) / tb.c);
    if (bprime % tb.c != 0) flag(tb, ILLEGAL_BPRIME);
    if (tb.c > MAX_CB) flag(tb, ILLEGAL_NUM_CB);
    if (desc.bg2 && tb.kprime > 3840) flag(tb, ILLEGAL_KPRIME);
    if (!desc.bg2) kb = BG1_INFO_COLS;
    else if (b > 640) kb = 10;
    else if (b > 560) kb = 9;
    else if (b > 192) kb = 8;
    else kb = 6;
    for (int unsigned z = 2; z <= ZC_LIMIT && tb.zc == 0; z++)
    if (lifting_set(z) >= 0 && kb * z >= tb.kprime) tb.zc = z;
    if (tb.zc == 0) begin
      flag(tb, ILLEGAL_NO_LIFT);
      return tb;
    end
    if (tb.zc > z_max) flag(tb, ILLEGAL_ZC);
    tb.ils = int'(lifting_set(tb.zc));
    tb.k = (desc.bg2 ? BG2_INFO_COLS : BG1_INFO_COLS) * tb.zc;
    tb.n = (desc.bg2 ? BG2_COLS - 2 : BG1_COLS - 2) * tb.zc;

    // Circular buffer
    tb.ncb = tb.n;
    if (desc.lbrm && desc.tbs_lbrm != 0) begin
      lbrm_ncb = (3 * desc.tbs_lbrm) / (2 * tb.c);
      if (lbrm_ncb < tb.ncb) tb.ncb = int'(lbrm_ncb);
    end
    tb.k0 = (k0_factor(desc.bg2, desc.rv) * tb.ncb / tb.n) * tb.zc;

    // Bits per block
    if (mod_ok && desc.g != 0 && desc.g % (desc.qm * desc.nl) == 0) begin
      step = desc.qm * desc.nl;
      g_prime = desc.g / step;
      tb.num_lo = tb.c - int'(g_prime % tb.c);
      tb.e_lo = step * (g_prime / tb.c);
      tb.e_hi = step * ((g_prime + tb.c - 1) / tb.c);
      if (tb.e_hi > E_LIMIT) flag(tb, ILLEGAL_E);
      if (g_prime < tb.c) flag(tb, ILLEGAL_G_BELOW_C);
    end
    if (b % (8 * tb.c) != 0) flag(tb, ILLEGAL_SPLIT);
    return tb;
  endfunction

  function automatic longint unsigned block_e(ym_tb_enc_tb_t tb, int unsigned r);
    return r < tb.num_lo ? tb.e_lo : tb.e_hi;
  endfunction

  // Facts of one block's bit selection that the cover points need
  typedef struct {
    bit fillers;
    bit repetition;
    bit wrap;
    bit cut_at_filler;
    bit cut_at_wrap;
  } ym_tb_enc_selection_t;

  // Walk the E positions from k0 in compressed form, where the filler range below Ncb is taken out,
  // and look for a filler edge or the wrap inside one 128-position segment of a Qm row
  function automatic ym_tb_enc_selection_t selection(ym_tb_enc_tb_t tb, int unsigned qm, int unsigned r);
    ym_tb_enc_selection_t facts;
    longint unsigned e;
    longint unsigned filler_start;
    longint unsigned filler_end;
    longint unsigned fillers;
    longint unsigned length;
    longint unsigned first;
    longint unsigned row_len;
    longint unsigned cut_from;
    longint unsigned at;
    facts = '{default: 0};
    e = block_e(tb, r);
    filler_start = tb.kprime - 2 * tb.zc;
    filler_end = tb.k - 2 * tb.zc;
    if (filler_end > tb.ncb) filler_end = tb.ncb;
    fillers = filler_start < filler_end ? filler_end - filler_start : 0;
    length = tb.ncb - fillers;
    facts.fillers = tb.k > tb.kprime;
    if (length == 0 || qm == 0) return facts;
    facts.repetition = e > length;
    first = tb.k0;
    if (fillers != 0 && first >= filler_start) first = first < filler_end ? filler_start : first - fillers;
    first = first % length;
    facts.wrap = first + e > length;
    row_len = e / qm;

    // A step from compressed position p to p + 1 crosses the filler range when p = filler_start - 1
    // and the range ends below Ncb, and wraps when p = length - 1
    for (int kind = 0; kind < 2; kind++) begin
      if (kind == 0 && (fillers == 0 || filler_end >= tb.ncb || filler_start == 0)) continue;
      cut_from = kind == 0 ? filler_start - 1 : length - 1;
      at = (cut_from + length - first) % length;
      while (at + 1 < e) begin
        if ((at + 1) % row_len != 0 && ((at + 1) % row_len) % SEGMENT_BITS != 0) begin
          if (kind == 0) facts.cut_at_filler = 1;
          else facts.cut_at_wrap = 1;
          break;
        end
        at += length;
      end
    end
    return facts;
  endfunction

endpackage
