# Yuma-LDPC 1.2

Yuma-LDPC is a 5G NR uplink shared-channel LDPC decoding subsystem in
SystemVerilog. It takes descriptors from a ring in host memory and the LLRs of
each transport block from an AXI4-Stream, recovers and HARQ-combines the
circular buffer of every code block, decodes it on one of two 384-lane
layered min-sum decoder cores, checks the code-block and transport-block
CRCs, and writes the decoded transport block and a completion entry back to
host memory.

```
 s_axis LLR -> ym_ingress -> ym_rrec (soft buffer) -> ym_harq <-> m_axi HARQ
                  ^                                      |
 ym_front --------+-- code-block contexts to every unit   v
   |  ^                                  ym_chbuf (DEC_CORES + 1 sides, dispatch)
   v  |                                     |                      |
   |  |                              ym_dec core 0          ym_dec core 1
   |  |                                     |                      |
 m_axi host <- write arbiter <- ym_out (takes the core at the head of the
   ^                                    dispatch-order FIFO)
 s_axil registers, o_irq
```

Each ym_dec holds ym_sched, ym_app, ym_cnu, ym_shift and ym_term.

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
- Two decoder cores (`DEC_CORES`, 2 by default) fed from the shared front
  end. The channel buffer is a pool of `DEC_CORES` + 1 sides, offered in load
  order to a core that holds no side, and the output unit takes blocks in
  dispatch order, so output writes and completions stay in descriptor order
  whichever core finishes first. The `BUILD` register reports the core
  count, and each core has a decoded-block counter.
- Deadline-aware iteration budget per slot (`budget_en` in the descriptor).
  A free-running `TIME` counter, one waiting count per slot index kept by
  ym_budget, and a reserve of ceil(W / `DEC_CORES`) times `BUDGET_RESERVE`.
  At each iteration boundary after `min_iter` full iterations, a core stops
  a block when TIME + T_iter + T_TAIL + reserve would pass the job's
  deadline. T_iter is a bound computed at the block's start from its active
  rows and generated stall tables. The completion entry reports a
  budget-stop bit per block, deadline_miss and the transport block's end
  time, and counters and an interrupt cause report stops and misses.
- Transport-block assembly with CRC24A or CRC16, AXI4 write-out that never
  crosses 4 KB.

The default build has two cores, dual issue and companded HARQ storage. The
all-out build (`DEC_CORES=1 DUAL_ISSUE=0 HARQ_COMPAND=0`) has one core and
neither feature. This is release 1.2 (`VERSION` register 0x0001_0002). The interface is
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
| `make mutants` | the 42 planted faults of `dv/mutants/mutants.tsv`, each against its test | yes |
| `make test` | reference-model tests, unit testbenches, and every top-level case of `dv/tests/cases/` against the reference model from a random start state, in the default build (`top-<case>`) and in the all-out build (`top-allout-<case>`) | yes |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points in Verilator over the top-level cases, default build | yes |
| `make model` | Murphi models of the HARQ buffer protocol (needs the `rumur` package) | no |
| `make bler` | error rate of the model against floating-point layered belief propagation (`dv/bler/README.rst`) | no |
| `make synth`, `make pnr`, `make resetx`, `make gls` | synthesis of every unit at `Z_MAX` 384, layout of every unit at `Z_MAX` 96, reset from X and one top-level case on the netlist (`syn/README.rst`) | no |

## Results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Sustained cycles per code block, throughput condition, two cores | at most 352 | 322 | `make test` (`top-throughput`) |
| Sustained cycles per code block, throughput condition, one core | at most 704 | 504 | `make test` (`top-allout-throughput`) |
| Cycles per block with 12 fixed iterations, two cores against one | at most 0.55 | 0.504 (508 against 1008) | `make test` (`perf-throughput_iter12`) |
| Cycles per iteration, every BG1 extension row active, single issue | at most 355.6 | 334.0 | `make test` (`unit-ym_dec`) |
| Cycles per iteration, every BG1 extension row active, dual issue | (no target) | 309.0 | `make test` (`unit-ym_dec_dual`) |
| Iteration bound T_iter against the measured iteration, BG1 every row and BG1 core rows with row 4, single issue | at most 1.1 times | 335 against 334, 84 against 84 | `make test` (`unit-ym_dec`) |
| Same, dual issue | at most 1.1 times | 325 against 309, 88 against 84 | `make test` (`unit-ym_dec_dual`) |
| Throughput condition with `budget_en` and a distant deadline, two cores and one core | same as without, at most 352 and 704 | 322 and 504 | `make test` (`top-throughput_budget`, `top-allout-throughput_budget`) |
| Overload, 32 one-block transport blocks of one slot, about 1.5 times the time to the deadline at `max_iter` 12 | no deadline_miss, some blocks stopped, late with the budget off | 0 misses, 20 of 32 stopped in both builds; the last job late with the budget off | `make test` (`top-budget_overload_one_block`, `top-budget_overload_off`) |
| Overload, five two-block transport blocks in one slot | no deadline_miss, some blocks stopped | 0 misses, 6 stopped (two cores) and 5 (one core) | `make test` (`top-budget_overload_multi`) |
| Early start: TLAST-to-completion latency saved by one pre-iteration, slow stream, BG1 Zc 256 | at least one iteration (309 cycles) | 353 cycles (585 against 232) | `make test` (`top-early_start_latency`) |
| Early start: same, BG2 Zc 176 | at least one iteration (219 cycles) | 263 cycles (441 against 178) | `make test` (`top-early_start_latency`) |
| Top-level cases against the reference model, both builds | all pass | 79 cases, 157 runs (one case runs in the two-core build only); every run passed, the runs of the last design change case by case | `make test` |
| Planted faults caught | 42, at most 2 waived | 40 killed, 2 waived | `make mutants` |
| Line and branch coverage of the RTL, default build | 90% each | 98.1% lines, 95.2% branches | `make coverage` |
| Cover points of the test plan | every bin hit or listed with a reason | 336 of 339 hit, 3 listed, 9 left out as unreachable | `make coverage` |
| Formal properties at `Z_MAX` 16 | 6 | 6 proved by k-induction | `make formal` |
| HARQ protocol models | no error | no error | `make model` |
| HARQ combine rate at 120-cycle latency | about 158 cycles per block (budget) | 182.4 | `make test` (`unit-ym_harq`) |
| Soft-buffer fill and drain, E 9600 | about 310 cycles per block (budget) | 325 | `make test` (`unit-ym_ingress`) |
| Error rate against double-precision layered BP at BLER 10%, BG1 Zc 384 rate 0.50, normalized min-sum (the mode for BG1) | at most 0.3 dB | 0.255 dB (offset 2: 0.185 dB) | `make bler` |
| Error rate, BG2 Zc 64 rate 0.32, offset min-sum 2 (the mode for low-rate BG2) | at most 0.3 dB | 0.254 dB (normalized: 0.317 dB, a miss) | `make bler` |
| Full-size synthesis, every unit at `Z_MAX` 384, worst setup slack at the slow corner | not negative | +9.8 ps (ym_front) to +1,035 ps, every unit met (ym_front, ym_out and the new ym_budget synthesized again for this release; ym_sched and ym_term, which gained the budget logic, hold figures from before it) | `make synth` |
| Layout at `Z_MAX` 96: routed, no DRC, no negative setup (WC) or hold (BC) slack, equivalent | every block | 11 of 12 blocks pass; ym_sched routes and meets timing but its equivalence is not decided. ym_front, ym_out and ym_budget were laid out again for this release; the figures of ym_sched and ym_term are from before the budget logic | `make pnr PNR_BLOCKS=<block>` |
| Reset of the two-core `Z_MAX` 96 netlist from X: every valid, ready, last and interrupt output known | pass | pass | `make resetx` |
| `smoke_bg1` on the two-core `Z_MAX` 96 netlist, from a random start state and from X | pass | pass, pass | `make gls`, `make gls GLS_START=x` |

The per-unit synthesis and layout figures are in `syn/README.rst`. The error
rate runs, their frame counts and the split of the loss into the algorithm's
part and the fixed-point part are in `dv/bler/README.rst`. The figures of
`make mutants`, `make coverage` and `make formal` come from runs of the
present design, and the figures of `make bler` and `make model` from the
release before the second core, whose model and HARQ unit are unchanged.

## Known issues

- ym_sched routes and meets timing (setup +1,139.6 ps WC, hold +15.7 ps BC),
  but its equivalence is not proved. eqcheck does not decide its base-graph
  table read, and the open-tool proof that stands in for it
  (`tools/eq_open.sh`) proved the RTL against the synthesized netlist once in
  348 s but ran out of its budget in the flow run. The details are in
  `syn/README.rst`.
- The whole ym_top is neither synthesized at `Z_MAX` 384 nor laid out at
  `Z_MAX` 96 in one piece: its units are, one at a time, from the same
  constraints (`syn/README.rst`). A path across a unit boundary is timed
  against two port budgets of a fifth of the period each. The issue and busy
  gating of ym_dec is in no laid-out block and is checked only by the netlist
  tests of ym_top. The synthesis of the whole two-core ym_top at `Z_MAX` 96
  for the netlist tests estimates the clock missed by 149 ps, on the
  64-bit descriptor address add of the fetch unit (`issue_r` to `araddr_r`),
  while ym_front alone meets at `Z_MAX` 384 (+9.8 ps) and its layout at
  `Z_MAX` 96 has +572.8 ps.
- ym_sched and ym_term gained the budget logic (the iteration bound, the
  deadline comparison and the stop) after their last synthesis and layout,
  and neither has been synthesized or laid out again for this release. The
  comparison is a registered carry-save tree with one 32-bit
  carry-propagate add, about 1.1 ns at the slow corner against the 3.0 ns
  period.
- BG2 at Zc 2, 3, 5, 9 and 13 is not run through the subsystem: with a
  transport-block size that is a nonzero multiple of 8, as the descriptor
  requires, no BG2 block selects these sizes. They are left out of the
  lifting-size cover group with that reason. The decoder testbench runs BG2
  at Zc 2 (`unit-ym_dec`), and the shift network every lifting size
  (`unit-ym_shift`).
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
  310. The two-core target of 352 cycles per block is still met, with a
  margin of 30 cycles.
- The output unit's write buffer holds 64 beats, about three and a half
  blocks at Zc 384, and under a long host write hold it accepted five blocks
  ahead of their writes, where the architecture's storage table plans two
  code blocks in SRAM macros. Nothing is lost, because the decoders wait.
- With one core, nothing checks the dispatch order in ym_out, because there
  is only one source.
- Two mutants are waived as unobservable at the ports (`dv/mutants/waivers.tsv`).
- Coverage counts no branch that ends in `return` (a Verilator limit), so
  the saturation branches of scaling, accumulation and the CNU are only
  seen through the tests, and only the default build is measured. Verilator
  does not build the all-out testbench (an internal error on a reference to
  an enumeration constant of the channel buffer in the core cover points),
  which the simulator runs.
- Three cover bins stay listed in the test plan with their reasons: a counter
  write in the cycle it steps, which only `unit-ym_front` makes, a
  register read address offered while a response waits, which the register
  driver never does, and a register write response that waits 4 cycles or
  more for BREADY, which the driver's random delays no longer reach since
  the budget cases changed its draws.
- The HARQ burst proof takes most of the time of `make formal`.
- The iteration bound T_iter holds for every full iteration that follows a
  full iteration of the same block, which covers every iteration that a
  budget decision starts. A block's first full iteration can take up to 15
  cycles more. The generator proves the bound over every reachable pipeline
  state between issue groups. That a wait outside the core (a side still
  loading, a result the output unit has not taken) never lengthens a later
  iteration is shown by 3,000 random prunings with idle gaps in
  `pytest rtl/gen`, not proved.
- The testbench checks the budget's end-time rules only in cases without
  host backpressure, and for a transport block of several code blocks only
  on its last block, because the completion holds one end time. The end
  time itself is checked against the testbench's own view of `TIME`, within
  about 3 cycles.
- The overload cases are sized from T_iter, so their real overload (about
  1.56 and 1.59 times, measured with the budget off) drifts when the
  decoder's iteration speed changes.
- `PERF_BUDGET_STOPS` also counts blocks of a job that a soft reset then
  cuts, so the soft-reset cases check it only as a lower bound.
  `ITER_CYCLES` is checked by the top-level testbench only for its reset
  value, its upper bits and core 1 reading 0 with one core.
