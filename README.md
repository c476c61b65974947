# Yuma-LDPC 1.0

Yuma-LDPC is a 5G NR uplink shared-channel LDPC decoding subsystem in
SystemVerilog. It takes descriptors from a ring in host memory and the LLRs of
each transport block from an AXI4-Stream, recovers and HARQ-combines the
circular buffer of every code block, decodes it with a 384-lane layered
min-sum decoder, checks the code-block and transport-block CRCs, and writes the
decoded transport block and a completion entry back to host memory.

```
 s_axis LLR -> ym_ingress -> ym_rrec (soft buffer) -> ym_harq <-> m_axi HARQ
                  ^                                      |
 ym_front --------+-- code-block contexts to every unit   v
   |  ^                                              ym_chbuf (ping-pong)
   v  |                                                  |
 m_axi host <- write arbiter <- ym_out <- ym_dec (ym_sched, ym_app, ym_cnu,
   ^                                             ym_shift, ym_term)
 s_axil registers, o_irq
```

## Features

- Both base graphs, all 51 lifting sizes up to `Z_MAX` (384 by default), all
  eight shift sets.
- Descriptor ring with prefetch, per-transport-block derivation of C, K', K,
  Zc, F, E, k0 and Ncb with limited-buffer rate matching, and a completion
  ring with per-block CRC flag and iteration count.
- Qm 1, 2, 4, 6 and 8 de-interleaving at 64 LLRs per cycle, saturating LLR
  scaling, rate recovery with filler skipping and repetition.
- HARQ soft combining with one process header per buffer, the flush decision
  once per transport block, the busy rule, and 8-bit or companded 5-bit
  storage (`HARQ_COMPAND`).
- Layered min-sum decoder (normalized 0.75 or offset, per job) with the
  kernel and the extension rows split, pruning of inactive extension rows,
  dual issue of extension-row pairs that share no column (`DUAL_ISSUE`),
  read-after-write scoreboard with bypass, two write lanes, and early
  termination on row parity, hard-decision changes and the block CRC.
- Kernel early start: a block whose kernel columns are final is drained
  kernel first and offered to the decoder as soon as its kernel columns are
  in the channel buffer, so its pre-iterations on the core rows run while
  the extension columns are still arriving. The first extension layer waits
  until the block's channel-buffer side is complete.
- Transport-block assembly with CRC24A or CRC16, AXI4 write-out that never
  crosses 4 KB.

This is release 1.0 (`VERSION` register 0x0001_0000). The interface is
specified in `doc/interface.rst`, the register header is `sw/ym_regs.h`, and
the design review table is `doc/design_review.rst`.

## Building and testing

The test command is `make ci`. `.ci/run` installs the Python packages of
`dv/requirements.txt` and calls it. The commands of the synthesis, layout,
simulation and equivalence tools are in `tools/` (see `tools/README.rst`).

| Target | What it runs | In `make ci` |
|---|---|---|
| `make lint` | Verible formatting of every SystemVerilog file, Verilator `-Wall` and slang on the default and the all-out build | yes |
| `make elab` | structural elaboration of the default and the all-out build: no latch, loop, undriven or multiply driven net | yes |
| `make formal` | SymbiYosys proofs at `Z_MAX` 16 (`formal/README.rst`) | yes |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv`, each against its test | yes |
| `make test` | reference-model tests, unit testbenches, and every top-level case of `dv/tests/cases/` against the reference model, from a random start state | yes |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points in Verilator over the top-level cases | yes |
| `make model` | Murphi models of the HARQ buffer protocol (needs the `rumur` package) | no |
| `make bler` | error rate of the model against floating-point layered belief propagation (`dv/bler/README.rst`) | no |
| `make synth`, `make pnr`, `make resetx`, `make gls` | synthesis of every unit at `Z_MAX` 384, layout of every unit at `Z_MAX` 96, reset from X and one top-level case on the netlist (`syn/README.rst`) | no |

## Results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Sustained cycles per code block, throughput condition | at most 704 | 504 | `make test` (`top-throughput`) |
| Cycles per iteration, every BG1 extension row active, single issue | at most 355.6 | 334.0 | `make test` (`unit-ym_dec`) |
| Cycles per iteration, every BG1 extension row active, dual issue | (no target) | 309.0 | `make test` (`unit-ym_dec_dual`) |
| Early start: TLAST-to-completion latency saved by one pre-iteration, slow stream, BG1 Zc 256 | at least one iteration (309 cycles) | 353 cycles (585 against 232) | `make test` (`top-early_start_latency`) |
| Early start: same, BG2 Zc 176 | at least one iteration (219 cycles) | 263 cycles (441 against 178) | `make test` (`top-early_start_latency`) |
| Top-level cases against the reference model | all pass | 53 of 53 | `make test` |
| Planted faults caught | 30, at most 2 waived | 28 killed, 2 waived | `make mutants` |
| Line and branch coverage of the RTL | 90% each | 97.8% lines, 94.8% branches | `make coverage` |
| Cover points of the test plan | every bin hit or listed with a reason | 299 of 328 hit, 29 listed | `make coverage` |
| Formal properties at `Z_MAX` 16 | 5 | 5 proved by k-induction | `make formal` |
| HARQ protocol models | no error | no error | `make model` |
| HARQ combine rate at 120-cycle latency | about 158 cycles per block (budget) | 182.4 | `make test` (`unit-ym_harq`) |
| Soft-buffer fill and drain, E 9600 | about 310 cycles per block (budget) | 325 | `make test` (`unit-ym_ingress`) |
| Error rate against double-precision layered BP at BLER 10%, BG1 Zc 384 rate 0.50, normalized min-sum (the mode for BG1) | at most 0.3 dB | 0.255 dB (offset 2: 0.185 dB) | `make bler` |
| Error rate, BG2 Zc 64 rate 0.32, offset min-sum 2 (the mode for low-rate BG2) | at most 0.3 dB | 0.254 dB (normalized: 0.317 dB, a miss) | `make bler` |
| Full-size synthesis, every unit at `Z_MAX` 384, worst setup slack at the slow corner | not negative | +19.6 ps (ym_front) to +1,035 ps, every unit met | `make synth` |
| Layout at `Z_MAX` 96: routed, no DRC, no negative setup (WC) or hold (BC) slack, equivalent | every block | 8 of 11 blocks pass; ym_harq and ym_cnu do not route, ym_sched is not proved equivalent | `make pnr PNR_BLOCKS=<block>` |
| Reset of the `Z_MAX` 96 netlist from X: every valid, ready, last and interrupt output known | pass | pass | `make resetx` |
| `smoke_bg1` on the `Z_MAX` 96 netlist from a random start state | pass | pass | `make gls` |

The per-unit synthesis and layout figures are in `syn/README.rst`. The error
rate runs, their frame counts and the split of the loss into the algorithm's
part and the fixed-point part are in `dv/bler/README.rst`.

## Known issues

- Layout at `Z_MAX` 96 passes for 8 of the 11 blocks. After two attempts
  each, ym_harq does not route (best: 1,993 router violations at 45%
  utilization, 2,916 at 30%), ym_cnu does not route (best: 1,511 at 45%,
  1,576 at 30%), and ym_sched routes and meets timing (setup +1,139.6 ps WC,
  hold +15.7 ps BC) but its equivalence proof ends undecided within its
  budget of 1,800 s (53 points open in the second run). The figures of each
  block are in `syn/README.rst`.
- The whole ym_top is neither synthesized at `Z_MAX` 384 nor laid out at
  `Z_MAX` 96 in one piece: its units are, one at a time, from the same
  constraints (`syn/README.rst`). A path across a unit boundary is timed
  against two port budgets of a fifth of the period each. The issue and busy
  gating of ym_dec (six assignments) is in no laid-out block and is checked
  only by the netlist test of ym_top.
- The `Z_MAX` 96 netlist of ym_top passes `smoke_bg1` from a random start
  state but not from X (`make gls GLS_START=x`): at the first output write the
  host write channel goes unknown in simulation, through skid registers
  without reset whose values only matter while their valid is high, and the
  case ends at the watchdog. The RTL from a random start state and the
  netlist from a random start state both pass.
- The equivalence proofs of the layout use a named reset and, where
  synthesis reports reads past a table end or undriven bits, treat unknown
  reference values as free, which is a weaker claim than a register-paired
  proof.
- Normalized min-sum at 0.75 misses the error-rate target for BG2 at Zc 64
  (0.317 dB against 0.3 dB). Floating-point normalized min-sum is already
  0.378 dB from belief propagation there, so the loss is the algorithm's, and
  the specification names offset min-sum with `ms_offset` 2 for low-rate
  BG2, which meets the target at 0.254 dB.
- Early termination can miss a block whose CRC is right: the verdict checks
  the parity of every active extension row, and an extension column whose
  channel value is saturated with the wrong sign (-31) cannot be outvoted by
  a check-to-variable message limited to 31, so that row's parity fails in
  every iteration and the block runs to `max_iter`. The model and the RTL
  agree. It costs iterations at low SNR with large LLR scaling.
- Early start saves nothing in the throughput condition. With Qm 8 every
  de-interleaver row advances together, so the kernel is final only at
  segment 150 of 152. The overlap is large only for Qm 1 or 2 with rows
  longer than the kernel. The fill also has priority on the soft-buffer read
  ports, so a fill at the full stream rate holds the kernel drain off.
- Dual issue gains less than it could: 309 cycles per iteration against 334
  single issue, because the layer order was searched for single issue.
- The HARQ combine takes 182.4 cycles per block and the soft-buffer fill
  and drain 325, against the architecture's budget lines of about 158 and
  310. The 704-cycle block target is still met.
- Two mutants are waived as unobservable at the ports (`dv/mutants/waivers.tsv`).
- Coverage counts no branch that ends in `return` (a Verilator limit), so
  the saturation branches of scaling, accumulation and the CNU are only
  seen through the tests, and only the default build is measured.
- Cover bins that no top-level case reaches are listed with their reasons in
  the test plan. The early-start bin does not tell whether a pre-iteration
  ran during the overlap, and no case holds a kernel-only offer while the
  decoder is busy with the other side. The listed bin of a register write
  meeting an interrupt in the same cycle depends on the timing of a whole
  case, so a timing change can make the coverage run fail on it being hit.
- The HARQ burst proof takes most of the time of `make formal` (about 18
  minutes of the 21 on a loaded build machine).
