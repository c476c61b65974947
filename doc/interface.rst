Yuma-LDPC interface specification (draft of fixed decisions)
============================================================

This draft fixes every decision that the RTL, the reference model and the
testbench must share. Names of constants refer to rtl/ym_pkg.sv.

Descriptor (64 bytes, little-endian fields)
-------------------------------------------

=======  ======  =========================================================
Byte     Bits    Field
=======  ======  =========================================================
0-1      15:0    tag (must equal TUSER of the LLR packet)
2        0       bg2 (0 = base graph 1, 1 = base graph 2)
2        1       ndi
2        2       harq_flush (force the stored buffer to count as empty)
2        3       harq_en (0 = no HARQ traffic at all for this job)
2        4       compand (5-bit HARQ storage, only legal when HARQ_COMPAND = 1)
2        5       early_term
2        6       offset_ms (0 = normalized 0.75, 1 = offset min-sum)
2        7       lbrm (limited-buffer rate matching)
3        3:0     qm (1, 2, 4, 6 or 8)
3        6:4     nl (1 to 4)
4        1:0     rv
4        5:4     pre_iter (0 to 2)
5        5:0     max_iter (1 to 63)
6        3:0     ms_offset (beta of offset min-sum)
7        7:0     llr_scale (unsigned, 32 = 1.0)
8-11     23:0    tbs (A, transport-block size in bits)
12-15    31:0    g (total LLRs of the transport block)
16-19    31:0    tbs_lbrm (TBS_LBRM for Ncb)
24-31    63:0    out_addr (64-byte aligned)
32-39    63:0    harq_addr (64-byte aligned when harq_en)
40-47    63:0    cookie (returned in the completion)
=======  ======  =========================================================

Bytes 20-23 and 48-63 are reserved and ignored.

Illegal descriptor (descriptor error, no decode, packet consumed and dropped):
qm not in {1,2,4,6,8}; nl not 1..4; tbs zero or not a multiple of 8;
Zc above Z_MAX; BG2 with K' above 3840; B' not a multiple of C; C above 152;
g zero or not a multiple of qm*nl; E above 2^24-1; max_iter zero;
pre_iter 3; out_addr not 64-byte aligned; harq_en with harq_addr not
64-byte aligned; compand in a build with HARQ_COMPAND = 0; lbrm with
tbs_lbrm zero; no lifting size with Kb*Zc >= K'.

Derivation (TS 38.212 clauses 5.2.2, 5.3.2, 5.4.2.1)
----------------------------------------------------

* B = A + 24 if A > 3824, else A + 16. tb_crc24 = (A > 3824).
* Kcb = 8448 (BG1) or 3840 (BG2). If B <= Kcb then C = 1 and B' = B, else
  C = ceil(B / (Kcb - 24)) and B' = B + 24 C. K' = B' / C.
* Kb = 22 for BG1. For BG2, Kb = 10 if B > 640, 9 if B > 560, 8 if B > 192,
  else 6. Zc is the smallest of the 51 lifting sizes with Kb Zc >= K'.
  iLS is the set index of Zc.
* K = 22 Zc (BG1) or 10 Zc (BG2). F = K - K'. N = 66 Zc (BG1) or 50 Zc (BG2).
* Ncb = N, or with lbrm Ncb = min(N, floor(3 tbs_lbrm / (2 C))).
* k0 = 0 for rv0, else floor(n Ncb / N) Zc with n = 17, 33, 56 (BG1) or
  13, 25, 43 (BG2) for rv 1, 2, 3.
* G' = g / (nl qm). Blocks r < num_lo = C - (G' mod C) get
  E = nl qm floor(G' / C) (e_lo), the others nl qm ceil(G' / C) (e_hi).

Circular-buffer position p (0 <= p < Ncb) is code-block bit p + 2 Zc, that is
base-graph column 2 + p / Zc, lane p mod Zc. CB column c is base-graph column
c + 2. Filler positions are K' - 2 Zc <= p < K - 2 Zc.

LLR stream and scaling
----------------------

LLR n of a packet is beat n / 64, bits [8 l + 7 : 8 l] with l = n mod 64.
A positive LLR favours bit 0. Exactly g LLRs are used. TUSER[15:0] is the tag.
Scaling: y = sat127(floor((x * llr_scale + 16) / 32)), x the signed 8-bit
input, sat127 the clamp to [-127, 127].

Block r takes the next E_r LLRs. Within the block, LLR f[i qm + j] is row j,
offset i, rate-matching index e = j E/qm + i. Segments of 64 consecutive
offsets of one row are emitted in the order: round s (offsets 64 s .. 64 s +
63) of row 0, row 1, .. row qm-1, then round s + 1. Within a segment, offsets
ascend.

Rate recovery
-------------

Index e maps to the circular-buffer position reached after e steps of the
sequence that starts at k0, skips filler positions and wraps from Ncb - 1 to
0. Each LLR is added to the soft buffer as soft[p] = sat127(soft[p] + y) in
the segment order above. Unwritten positions are 0. The received-column map
has bit c set when any position of CB column c was written in this
transmission. kernel_final = (k0 = 0) and (E <= Ncb - number of filler
positions below Ncb).

HARQ combining
--------------

With harq_en = 0 there is no HARQ traffic and the combined value is the soft
value. With harq_en = 1 the process header is read once per transport block.
The stored buffer counts as empty (flush) when the state is not VALID, the
stored ndi differs from the descriptor's, harq_flush is set, or any of bg2,
Zc, C, A or compand differs from the descriptor. Otherwise the stored map of
each block is used. Combined value = sat127(stored + new) where stored is 0
for a column not in the stored map and new is 0 for a column not received
now. Columns received now are written back. The new stored map is stored map
OR received map. The header is written with state UPDATING (other fields as
new) before the first data write of the transport block, after that write's
response, and with state VALID only when every data write had an OKAY
response. With compand the stored form is cmp_encode(combined) and the
decoder still gets the uncompanded combined value.

HARQ buffer: beat 0 is the header. Byte 0 = {3'b0, compand, bg2, ndi,
state[1:0]}, state 0 EMPTY, 1 VALID, 2 UPDATING, byte 1 = C, bytes 2-3 = Zc,
bytes 4-6 = A, the rest 0. The stored map of block r is the 128-bit
little-endian field at byte 64 + 16 r, bit c for CB column c. Soft data
starts at byte 2560. Column c of block r starts at byte 2560 + r S + c W 64
with W = ceil(Zc / 64) (8-bit) or ceil(5 Zc / 512) (compand) beats per
column and S = 66 W 64 (BG1) or 50 W 64 (BG2). 8-bit: byte p of the column
holds position p. Compand: bits [5 p + 4 : 5 p] of the column's
little-endian bit string hold position p. Bytes past Zc positions are 0.

Companded format: a 5-bit code {sign, index}. Levels for index 0..15 are 0,
1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 15, 19, 24, 31, 40. Encode picks the largest
level not above |x|, with sign 1 for negative x and never for index 0.

Channel values
--------------

ch = clamp(combined, -31, 31). Filler positions are +31. Unreceived
positions and punctured columns 0 and 1 are 0.

Decoder
-------

Kernel columns are 0..25 (BG1) or 0..13 (BG2). The extension column of row
r >= 4 is 22 + r (BG1) or 10 + r (BG2). Row r >= 4 is active when its
extension column is in (stored map OR received map). Rows are processed in
the layer order (core rows first, then active extension rows in the
generated order). Per row and lane (rotated frame, row lane l sees column
lane (l + shift) mod Zc):

* c2v_old of every row is 0 at block start.
* v2c = sat127(APP - c2v_old) for a kernel column, v2c = ch for the
  extension column. APP starts as the column's ch.
* m = |v2c|, min1 = smallest m, idx = its column, min2 = smallest m of the
  other columns, sign product of all v2c < 0.
* Normalized: s(m) = min(63, floor(3 m / 4)). Offset: s(m) = min(63,
  max(0, m - ms_offset)).
* c2v_new = sign * (s(min2) for idx, s(min1) for the others), sign =
  sign product XOR own sign.
* APP_new = sat127(v2c + c2v_new). The extension column is not stored.
* Hard decision = 1 when negative. For the extension column hd = (ch +
  c2v_new) < 0.

Verdict of an iteration: every row of the iteration had even parity of its
hard decisions in every lane < Zc when written, no kernel column write after
the first write of that column in the iteration changed any hard decision,
and the CRC over bits 0..K'-1 of the hard decisions at the end of the
iteration (bit k = column k / Zc, lane k mod Zc) has a zero remainder.
The CRC is CRC24B when C > 1, else CRC24A (tb_crc24) or CRC16.

With early_term the block ends after the first passing iteration or after
max_iter iterations. Without it exactly max_iter iterations run. The result is
the hard decisions at the end of the last iteration. The status reports
crc_ok = CRC of the result and iters = iterations run, pre-iterations
included. Pre-iterations: with early_term, kernel_final and pre_iter > 0,
up to pre_iter iterations of the four core rows run first, each with its own
verdict over the core rows.

Output
------

For C = 1 the transport block is bits 0..A-1 of the block. For C > 1 block
r contributes bits 0..K'-25 and the concatenation is A + L bits. The
transport-block CRC is checked over A + L bits (CRC24A when A > 3824, else
CRC16). Byte n at out_addr + n holds bits 8 n .. 8 n + 7, bit 8 n in the
MSB. ceil(A / 8) bytes are written in INCR bursts of at most 16 beats that
never cross 4 KB, with strobes on the last beat.

Completion entry (256 bytes at cmpl_base + 256 index)
-----------------------------------------------------

Bytes 0-1 tag, byte 2 flags (bit 0 desc_err, 1 len_err, 2 harq_err, 3
out_err, 4 tb_crc_ok, 5 every block's crc_ok), byte 3 C (0 on desc_err),
bytes 4-5 sum of iteration counts, bytes 8-15 cookie, byte 64 + r status of
block r (bit 7 crc_ok, bits 6:0 iteration count), all other bytes 0.

Rings
-----

DESC_SIZE and CMPL_SIZE are entry counts (1 to 65536). Software writes
DESC_PROD. The block fetches entry DESC_CONS while DESC_CONS != DESC_PROD
and CONTROL.ENABLE, and DESC_CONS advances when the entry's read data has
arrived. The completion ring is full when (CMPL_PROD + 1) mod CMPL_SIZE =
CMPL_CONS. CMPL_PROD advances after the completion write's response.
o_irq = OR of (IRQ_STATUS AND IRQ_ENABLE). IRQ_STATUS is write-1-to-clear,
and a hardware set wins over a clear in the same cycle.

Registers: see REG_* in the package. CONTROL bit 0 ENABLE, bit 1
SOFT_RESET (self-clearing). STATUS bit 0 busy, bit 1 soft reset in
progress, bit 2 ring halted, bit 3 completion write error (sticky). BUILD
bits 9:0 Z_MAX, bit 16 DUAL_ISSUE, bit 17 HARQ_COMPAND. Error counters count
events and are cleared by a write. While a soft reset is in progress the
register slave accepts no write (AWREADY and WREADY low) and serves reads.
Soft reset clears DESC_PROD, DESC_CONS, CMPL_PROD and CMPL_CONS.
