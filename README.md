# Yuma-LDPC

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
  pre-iterations of the core rows when the kernel is final,
  read-after-write scoreboard with bypass, two write lanes, and early
  termination on row parity, hard-decision changes and the block CRC.
- Transport-block assembly with CRC24A or CRC16, AXI4 write-out that never
  crosses 4 KB.

The interface is specified in `doc/interface.rst`, the register header is
`sw/ym_regs.h`, and the design review table is `doc/design_review.rst`.

## Building and testing

The test command is `make ci`. `.ci/run` installs the Python packages of
`dv/requirements.txt` and calls it. The commands of the synthesis, layout,
simulation and equivalence tools are in `tools/` (see `tools/README.rst`).

| Target | What it runs | In `make ci` |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the all-out build | yes |
| `make elab` | structural elaboration of the default and the all-out build: no latch, loop, undriven or multiply driven net | yes |
| `make formal` | SymbiYosys proofs at `Z_MAX` 16 (`formal/README.rst`) | yes |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv`, each against its test | yes |
| `make test` | reference-model tests, unit testbenches, and every top-level case of `dv/tests/cases/` against the reference model, from a random start state | yes |
| `make coverage` | line and branch coverage of the RTL in Verilator over the top-level cases | yes |
| `make model` | Murphi models of the HARQ buffer protocol (needs the `rumur` package) | no |
| `make bler` | error rate of the model against floating-point layered belief propagation (`dv/bler/README.rst`) | no |
| `make synth`, `make pnr`, `make resetx` | synthesis at `Z_MAX` 384, layout at `Z_MAX` 96, reset from X on the netlist (`syn/README.rst`) | no |

## Results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Sustained cycles per code block, throughput condition | at most 704 | 504 | `make test` (`top-throughput`) |
| Cycles per iteration, every BG1 extension row active, single issue | at most 355.6 | 334.0 | `make test` (`unit-ym_dec`) |
| Cycles per iteration, every BG1 extension row active, dual issue | (no target) | 309.0 | `make test` (`unit-ym_dec_dual`) |
| Top-level cases against the reference model | all pass | 41 of 41 | `make test` |
| Planted faults caught | 30, at most 2 waived | 28 killed, 2 waived | `make mutants` |
| Line and branch coverage of the RTL | 90% each | 97.7% lines, 97.3% branches | `make coverage` |
| Formal properties at `Z_MAX` 16 | 5 | 5 proved by k-induction | `make formal` |
| HARQ protocol models | no error | no error | `make model` |
| HARQ combine rate at 120-cycle latency | about 158 cycles per block (budget) | 182.4 | `make test` (`unit-ym_harq`) |
| Soft-buffer fill and drain, E 9600 | about 310 cycles per block (budget) | 326 | `make test` (`unit-ym_ingress`) |
| Error rate: model against floating-point layered BP at BLER 10%, BG1 Zc 384 rate 0.50 | at most 0.3 dB | 0.255 dB | `make bler` |
| Error rate: same, BG2 Zc 64 rate 0.32 | at most 0.3 dB | 0.322 dB (miss) | `make bler` |
| Layout of ym_front at `Z_MAX` 96 | routed, no DRC, no negative slack, equivalent | passes, setup +420.9 ps, hold +22.8 ps | `make pnr PNR_BLOCKS=ym_front` |

## Known issues

- Dual issue gains less than it could: 309 cycles per iteration against 334
  single issue, because the layer order was searched for single issue. The
  pair search in ym_sched has not been through synthesis.
- Kernel early start runs the pre-iterations with the right results, but
  only after the whole block is in the channel buffer, so it saves no time
  yet.
- The error-rate target is missed for BG2 at Zc 64: the model is 0.322 dB
  from floating-point layered belief propagation at a block error rate of
  10 percent, against 0.3 dB (8 iterations, QPSK on AWGN). BG1 at Zc 384
  meets it at 0.255 dB. In the same run offset min-sum with an offset of 2
  came to 0.250 dB for BG2, so the normalized mode's fixed factor is the
  main cost there.
- The HARQ combine takes 182.4 cycles per block and the soft-buffer fill
  and drain 326, against the architecture's budget lines of about 158 and
  310. The 704-cycle block target is still met.
- Layout: `make pnr` passes for ym_front only. ym_dec at `Z_MAX` 96 left
  1,238 router DRC violations with an earlier pin placement and has not
  been rerun. The whole ym_top layout and `make synth` at `Z_MAX` 384 have
  not run to completion on this machine, so full-size timing, the routed
  equivalence check of every block and the top-level test on the
  synthesized netlist are not done.
- Two mutants are waived as unobservable at the ports (`dv/mutants/waivers.tsv`).
- The RTL has not been run through the Verible formatter. A formatting pass
  moves lines that the mutant table and the coverage waivers name, so it has
  to update both in the same change.
- Coverage counts no branch that ends in `return` (a Verilator limit), so
  the saturation branches of scaling, accumulation and the CNU are only
  seen through the tests, and only the default build is measured.
- The elaboration check warns about reads of arrays whose size is not a
  power of two with a wider index. They do not fail it.
- The intake unit testbench (`dv/unit/ym_ingress`) does not build in
  Verilator because it scans into fields of packed structs.
- No test writes a HARQ header whose reserved state bits are set, so that
  flush rule is checked by the model alone.
- The testbench has no covergroups or cover properties yet, so the cover
  points of the test plan are not measured.
