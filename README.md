# Yuma-LDPC 1.5

Yuma-LDPC is a 5G NR shared-channel LDPC subsystem in SystemVerilog. In the
uplink direction it takes descriptors from a ring in host memory and the LLRs
of each transport block from an AXI4-Stream, recovers and HARQ-combines the
circular buffer of every code block, decodes it on one of two 384-lane
layered min-sum decoder cores, checks the code-block and transport-block
CRCs, and writes the decoded transport block and a completion entry back to
host memory. On request it also writes the decoder's soft output in the order
of the LLR packet, for a MIMO detector's next pass. In the downlink
direction it takes encode descriptors from a ring of their own, reads each
transport block from host memory, attaches its CRCs, encodes every code
block, rate-matches and interleaves it, and writes the G output bits and an
encode completion entry back.

```
 s_axis LLR -> ym_ingress -> ym_rrec (soft buffer) -> ym_harq <-> m_axi HARQ
                  ^                                      |
 ym_front --------+-- code-block contexts to every unit   v
   |  ^                                  ym_chbuf (DEC_CORES + 1 sides, dispatch)
   v  |                                     |                      |
   |  |                              ym_dec core 0          ym_dec core 1
   |  |                               |  drain  |            |  drain  |
   |  |                               |         +--> ym_soft <--+      |
   |  |                               v    (soft-order queue, export   v
   |  |                              ym_out      buffer, rate matcher,
   |  |                                |         Qm interleaver)
   |  |                                |              |
   |  |   ym_enc_front -> ym_enc_in -> ym_enc_core -> ym_enc_rm -> ym_enc_out
   |  |    (encode ring)  (payload,     (info and      (selection,      |
   |  |        |  ^        CRCs)         codeword       interleaver)    |
   |  |        |  |                      buffers)                       |
   v  |        v  |                                                     v
 host read arbiter (3 sources)          host write arbiter (5 sources, ym_wr_run in each writer)
   ^                                       |
   +------------- m_axi host --------------+
 s_axil registers, o_irq
```

ym_front holds the descriptor fetch, the derivation, the HARQ windows and
their check (ym_part), the completion writer and the register slave.
Each ym_dec holds ym_sched, ym_app, ym_cnu, ym_shift, ym_term and ym_drain.
ym_out takes decoded blocks from the core at the head of the dispatch-order
FIFO, and ym_soft takes drains from the core at the head of its soft-order
queue. The two directions share only the register slave, the host master
and the interrupt.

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
- Soft-output export (`soft_en` in the descriptor). A block's final APP
  values (kernel columns) and ch + c2v (extension columns), or their
  extrinsic parts, are drained from its core into ym_soft, which rate-matches
  and interleaves them back into packet order and writes G bytes per
  transport block at `soft_addr`. A block with `soft_en` never speculates an
  iteration, so its exported state is that of its result. The completion
  waits for the soft writes and reports soft_err. The verdict wait that this
  adds to an iteration is bounded over every reachable pipeline state
  (T_SOFT_WAIT, 51 cycles).
- Downlink encoder with its own descriptor and completion rings, registers,
  interrupt causes, counters and soft reset. Each job reads A / 8 payload
  bytes from `tb_addr` with up to four bursts outstanding, attaches the
  CRC24A or CRC16 of the transport block and the CRC24B of each code block,
  encodes one circulant per cycle through its own shift network with the
  decoder's base-graph tables (core parity solved from the table shifts,
  extension rows only as far as the rate matcher reads), selects E bits per
  block from k0 with filler skipping, wrap at Ncb and repetition, 128
  positions per cycle, interleaves them by Qm, and writes the G bits as one
  run from `out_addr`, first bit in the most significant bit of byte 0. An
  illegal descriptor (the decode checks that apply, an unaligned `tb_addr`,
  or B not a multiple of 8 C) completes with desc_err and no traffic.
- Soft reset per direction: each stops only its own fetch (and, for
  decoding, the stream intake), waits only for its own bursts and resets
  only its own data path and rings, so a decode ring stalled on a missing
  packet never holds up encoding, and the reverse. Enable and soft reset of
  the encode direction sit in `ENC_CONTROL`, apart from `CONTROL`.
- One shared write-out module (ym_wr_run) behind ym_out, ym_soft and
  ym_enc_out: every burst is requested only when all its beats are held,
  bursts are cut at 1 KB and at the run end, at most 8 outstanding. The host
  write arbiter takes five sources and the host read arbiter three, as
  arrays with a block mask per source, round robin by whole bursts. RREADY
  and BREADY are registers, high from the second cycle after reset. Every
  beat of read data and every write response is registered and then routed
  to its source by ID, so no AXI output depends on an AXI input within a
  cycle.
- Per-cell HARQ partitioning (`HARQ_CELLS`, 8 in both builds). Each cell's
  software owns a window of the HARQ memory (52-bit base and inclusive
  limit pages, an enable and a read-only in-flight count), and descriptors
  name their buffer by cell (`harq_cell`) and offset. ym_part checks every
  transport block with `harq_en` once, during the derivation: the cell is
  below `HARQ_CELLS` and enabled, and offset + 2560 + C S fits the window
  in 65-bit arithmetic. A job that passes gets the absolute address and
  takes a count, which the HARQ unit gives back once its transport block
  has nothing left on either HARQ channel. A job that fails is handled as
  an illegal descriptor and completes with harq_acc_err, counted in
  `ERR_HARQ_ACC` and reported by an interrupt cause. Window writes are
  decided in order with the checks: a base or limit write needs the cell
  disabled with a count of 0, an enable needs a window that overlaps no
  window that is enabled or still counted, and a refused write answers
  SLVERR. The HARQ unit masks every stored map to the graph's columns.
  After reset window 0 covers the whole address space, so descriptors of
  cell 0 run as before.
- One rate-matching position walk (ym_rm_walk, with ym_rm_geom and
  ym_rm_select) and one Qm interleaver (ym_rm_ilv) in `rtl/lib/`, used by
  rate recovery, the soft-output export and the encoder's rate matcher at
  their own segment and element widths.
- Transport-block assembly with CRC24A or CRC16, AXI4 write-out that never
  crosses 4 KB.

The default build has two cores, dual issue and companded HARQ storage. The
all-out build (`DEC_CORES=1 DUAL_ISSUE=0 HARQ_COMPAND=0`) has one core and
neither feature, and the same encoder. This is release 1.5 (`VERSION`
register 0x0001_0005). The interface is specified in `doc/interface.rst`,
the register header is `sw/ym_regs.h`, and the design review table is
`doc/design_review.rst`.

## Building and testing

The test command is `make ci`. `.ci/run` installs the Python packages of
`dv/requirements.txt` and calls it. `make ci` runs every part below under one
job server of `nproc` slots, longest jobs first, and fails when any part
fails. The commands of the synthesis, layout, simulation and equivalence
tools are in `tools/` (see `tools/README.rst`).

| Target | What it runs | In `make ci` |
|---|---|---|
| `make lint` | Verible formatting of every SystemVerilog file, Verilator `-Wall` and slang on the default and the all-out build, and no sequence operator that Verilator does not check (`or`, `within`, `[->N]`) in the RTL or the top-level testbench | yes |
| `make elab` | structural elaboration of the default and the all-out build: no latch, loop, undriven or multiply driven net, no read that can pass the end of an array, and no combinational path from an AXI input to an AXI output of ym_top | yes |
| `make formal` | SymbiYosys proofs at `Z_MAX` 16 (`formal/README.rst`) | yes |
| `make mutants` | the 78 planted faults of `dv/mutants/mutants.tsv`, each against its test in the simulator, and the equivalence job of each mutant listed in `dv/mutants/equivalent.tsv` | yes |
| `make test` | reference-model tests, unit testbenches, and every top-level case of `dv/tests/cases/` against the reference model from a random start state in the simulator, in the default build (`top-<case>`) and in the all-out build (`top-allout-<case>`) | the model tests, the unit testbenches and the two top-level runs that mutants are run against; the other top-level runs are replaced by `make test-vlt` |
| `make test-vlt` | every top-level case in both builds, from its run in the coverage build of `make coverage` (`vlt-<case>`, `vlt-allout-<case>`) | yes |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points in Verilator over the top-level cases, default and all-out build | yes |
| `make model` | Murphi models of the HARQ buffer protocol (needs the `rumur` package) | no |
| `make bler` | error rate of the model against floating-point layered belief propagation (`dv/bler/README.rst`) | no |
| `make synth`, `make pnr`, `make resetx`, `make gls` | synthesis of every unit at `Z_MAX` 384, layout of every unit at `Z_MAX` 96, reset from X and one top-level case on the netlist (`syn/README.rst`) | no |

Each top-level case is generated once per build from the reference model,
into `build/top/<case>` and `build/top/allout-<case>`, and every run of it
reads that folder. Each unit testbench with a vector generator reads its
vectors from `build/unit/<unit>/vectors` in the same way, and the mutant
copies link these folders instead of generating them again. Verilator builds
the testbench once per build for all its runs. In `make ci` every top-level
case runs once per build, in that build's Verilator coverage model, and the
run counts both as the case's test and towards coverage. The simulator runs
the unit testbenches, the mutants, and the two top-level runs that mutants
are run against, so that a mutant is never counted as killed by a case that
fails without it. `make test` runs every top-level case in the simulator.

A run of a top-level case checks the following in each tool:

| Check | Simulator (`make test`) | Verilator (`make ci`, `make coverage`) |
|---|---|---|
| Memories, completion entries, registers and interrupts against the reference model, the cycle watchdog and the throughput and latency limits of the case | yes | yes, from the same testbench and case folder |
| Concurrent and immediate assertions of the RTL and the testbench | yes | yes (`--assert`), except the sequence operators `or`, `within` and `[->N]`, which `make lint` refuses |
| Start state | random value of every variable in ym_top | random value of every four-state variable without an initializer, in ym_top and the testbench |
| Time limit | cycle watchdog | cycle watchdog and 900 s |
| Line, branch and cover-bin coverage | no | yes |

The testbench draws its traffic, latencies and backpressure from the case's
seed, so both tools run the same traffic. Of 14 runs compared in both tools,
13 ran alike cycle for cycle, and in `enc_loopback` the testbench's register
accesses fell one cycle apart; every run made the same checks with the same
counts. A mutant runs its test in the simulator, and the first error there
ends the run, because the mutant only needs to know whether the test fails.

Every figure below was measured on a clean clone with `/usr/bin/time -v`
around `.ci/run`, while other jobs loaded the rest of the machine:

| Run | Cores | Wall time | CPU time (user plus system) |
|---|---|---|---|
| This release | 2 (`taskset -c 0,1`) | 33.2 minutes (1,994 s) | 65.6 minutes (3,933 s) |
| This release, beside the two-core run | 6 (`taskset -c 2-7`, so that `nproc` gives 6) | 12.8 minutes (771 s) | 71.4 minutes (4,283 s) |

Both runs passed. The run on 8 cores is not measured.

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
| Throughput condition with `soft_en` in APP mode, two cores and one core | at most 352 and 704 | 322 and 557 | `make test` (`top-throughput_soft`, `top-allout-throughput_soft`) |
| Throughput condition with the jobs spread over four HARQ windows of nonzero base, two cores and one core | same as without, at most 352 and 704 | 322 and 504 | `make test` (`top-part_throughput_cells`, `top-allout-part_throughput_cells`) |
| Drain of a `soft_en` block from the grant to its last column, Zc 384, 208 and 2 (66, 44 and 50 columns) | at most the columns plus 9 | 75, 53 and 59, both schedules | `make test` (`unit-ym_dec`, `unit-ym_dec_dual`) |
| Iteration of a `soft_en` block with early termination, which waits for the verdict | at most T_iter + T_SOFT_WAIT (51, the generator's bound over every reachable state) | at most 51 cycles above T_iter, reached by the worst case (BG1 core rows alone, single issue); 47 with dual issue | `make test` (`unit-ym_dec`, `unit-ym_dec_dual`, `model` for the bound) |
| Export buffer time per block, throughput condition | about 25 + 152 | 189 (3 to the first column in the unit testbench, 25 columns, 153 runs, 8 pipeline) | `make test` (`unit-ym_soft`) |
| Completion latency of `soft_en` jobs against the specification's bound | never above | at most 455 of 1,031 cycles (`soft_cores_mixed`), 325 of 1,810 (`throughput_soft`) | `make test` (`top-soft_*`) |
| Overload, 32 one-block transport blocks of one slot, about 1.5 times the time to the deadline at `max_iter` 12 | no deadline_miss, some blocks stopped, late with the budget off | 0 misses, 20 of 32 stopped in both builds; the last job late with the budget off | `make test` (`top-budget_overload_one_block`, `top-budget_overload_off`) |
| Overload, five two-block transport blocks in one slot | no deadline_miss, some blocks stopped | 0 misses, 6 stopped (two cores) and 5 (one core) | `make test` (`top-budget_overload_multi`) |
| Encode throughput: BG1, Zc 384, back-to-back 8-block transport blocks, E 9600, Qm 8, rv0, 120-cycle latency | at most 128 cycles per code block | 94 | `make test` (`top-enc_throughput`) |
| Encode with every extension row, E = Ncb = 25,344, Qm 8 | at most 352 cycles per code block | 267 | `make test` (`top-enc_throughput_all_ext`) |
| Both directions at once: decode throughput condition with two cores and encode throughput condition | at most 352 and 128 | 322 and 94 | `make test` (`top-enc_dec_throughput`) |
| One-block encode job, producer-index write to completion, 120-cycle latency | (no target) | 857 cycles | `make test` (`top-enc_latency`) |
| Early start: TLAST-to-completion latency saved by one pre-iteration, BG1 Zc 256 (A 5600, E 16888, Qm 1, rv 0, error-free LLRs, the stream idle in 70 percent of cycles, 40-cycle memory latency); one iteration is the latency difference of two and one fixed iterations of the same block | at least one iteration (309 cycles) | 354 cycles (589 against 235) | `make test` (`top-early_start_latency`) |
| Early start: same, BG2 Zc 176 (A 1600, E 8656, the same conditions otherwise) | at least one iteration (219 cycles) | 264 cycles (445 against 181) | `make test` (`top-early_start_latency`) |
| Top-level cases against the reference model, both builds | all pass | 157 cases, 307 runs in the coverage builds from a random start state (9 encoder cases and one two-core case run in the default build only) and the 2 runs of the mutants' cases in the simulator; every run passed. The nine one-core cases of blocks that end in their first or second iteration with the next block right behind them (`one_core_*`) also pass in both builds in the simulator | `make ci` (`vlt-<case>`), `make test` (`top-one_core_*`, `top-allout-one_core_*`) |
| Planted faults caught | 78, at most 2 waived | 75 killed, 1 proved equivalent, 2 waived | `make mutants` |
| Line and branch coverage of the RTL, default build and all-out build | 90% each in each build | 98.0% lines, 96.9% branches; all-out 97.0% lines, 95.1% branches | `make coverage` |
| Cover points of the test plan, over both builds | every bin hit or listed with a reason | 461 of 466 hit, among them every bin of the partition cover groups, 5 listed with their reasons (two of them encoder bins), 9 left out as unreachable | `make coverage` |
| Formal properties at `Z_MAX` 16 | 11 | 10 proved by k-induction, among them every accepted encode descriptor completing exactly once and in order, the encoder core never writing a codeword side that the rate matcher reads, and in ym_part that a window never changes while its count is nonzero and that no two windows that are enabled or counted overlap (depth 10); the footprint of every HARQ burst with the header read data free is a bounded check of 18 cycles (see Known issues) | `make formal` |
| HARQ protocol models: messages, pipeline, and the windows of two cells racing with jobs | no error | no error in each; the window model 9,734,471 states in 213 s, and each of the planted faults of DR-35, DR-36 and an unchecked base write gives a counterexample (`model/README.rst`) | `make model` |
| HARQ combine rate at 120-cycle latency | about 158 cycles per block (budget) | 182.4 | `make test` (`unit-ym_harq`) |
| Soft-buffer fill and drain, E 9600 | about 310 cycles per block (budget) | 325 | `make test` (`unit-ym_ingress`) |
| Error rate against double-precision layered BP at BLER 10%, BG1 Zc 384 rate 0.50, normalized min-sum (the mode for BG1) | at most 0.3 dB | 0.255 dB (offset 2: 0.185 dB) | `make bler` |
| Error rate, BG2 Zc 64 rate 0.32, offset min-sum 2 (the mode for low-rate BG2) | at most 0.3 dB | 0.254 dB (normalized: 0.317 dB, a miss) | `make bler` |
| Full-size synthesis, every unit at `Z_MAX` 384, worst setup slack at the slow corner | not negative | every unit met; the least slack +1.5 ps in the whole ym_dec (estimate +49 ps) and +24.5 ps in ym_enc_core, each on a read of a circulant table that synthesis keeps apart as the layout does, then +29.9 ps in ym_enc_front; on the present RTL ym_sched +193.5, ym_term +671.0 and the arbiters +987.1 (read) and +1,202.5 (write, five sources); the partition unit ym_part +317.5, ym_front +471.9 and ym_harq +244.3 with the window check (`syn/README.rst`) | `make synth` |
| Layout at `Z_MAX` 96: routed, no DRC, no negative setup (WC) or hold (BC) slack, equivalent | every block | every block passes; the least setup slack +414.4 ps (ym_app) and the least hold slack +1.2 ps (ym_ingress); laid out again on the present RTL: ym_sched (+929.1 / +17.5 ps, proved with its tables as black boxes and the tables checked at every address), ym_term (+1,164.7 / +18.9 ps), ym_host_rd_arb (+1,297.8 / +15.9 ps) and ym_host_wr_arb (+1,250.0 / +23.8 ps); with the window check ym_part (+612.5 / +29.3 ps), ym_front (+862.9 / +21.9 ps) and ym_harq (+865.8 / +13.3 ps) (`syn/README.rst`) | `make pnr PNR_BLOCKS=<block>` |
| Timing report of the whole two-core `Z_MAX` 96 netlist with the encoder and the HARQ windows (synthesis, with the fan-outs that synthesis leaves to layout) | no negative path | +142.8 ps (estimate +34 ps), with the scheduler's tables kept apart as the layout does; 1,395,987 cells (`syn/README.rst`) | `make resetx` (builds the netlist) |
| Reset of the two-core `Z_MAX` 96 netlist with the encoder and the HARQ windows from X: every valid, ready, last and interrupt output known | pass | pass | `make resetx` |
| `enc_smoke` and `smoke_bg1` on that netlist, from a random start state, and from X | pass | all four pass on this netlist | `make gls`, `make gls GLS_START=x`, `make gls GLS_CASE=enc_smoke`, `make gls GLS_CASE=enc_smoke GLS_START=x` |

The per-unit synthesis and layout figures are in `syn/README.rst`. The error
rate runs, their frame counts and the split of the loss into the algorithm's
part and the fixed-point part are in `dv/bler/README.rst`. The figures of
`make test`, `make mutants`, `make formal` and `make coverage` come from a
run of `make ci` on the present design, and those of `make model` from a
run on it. Those of `make bler` come from the release before the second
core, whose decoder model is unchanged.

## Known issues

- The whole ym_top is neither synthesized at `Z_MAX` 384 nor laid out at
  `Z_MAX` 96 in one piece: its units are, one at a time, from the same
  constraints (`syn/README.rst`). One whole decoder core (ym_dec with its
  glue and the drain's path through ym_cnu into ym_app) is synthesized at
  `Z_MAX` 384 and meets by +1.5 ps (estimate +49 ps), but it is not laid
  out in one piece. The whole two-core ym_top at `Z_MAX` 96 with the
  encoder is synthesized for the netlist tests (see Results).
- ym_enc_front meets at `Z_MAX` 384 by only +29.9 ps, on a path from the
  encode completion ring's size input (600 ps of input delay) through the
  ring-room compare into the entry's data register.
- ym_sched and ym_enc_core keep their circulant table as a module of its
  own through synthesis and layout, so that their routed netlists can be
  proved with the table as a black box, and the syntheses of the whole
  ym_dec and ym_top keep it apart too. Synthesis leaves the table's address
  nets unbuffered at its border, so the table read meets at `Z_MAX` 384 by
  only +24.5 ps in ym_enc_core (+533.7 ps with the table flattened) and by
  +1.5 ps in the whole ym_dec. The layouts buffer these nets. With the
  tables flattened, the whole-top netlist at `Z_MAX` 96 misses by 157.8 ps,
  because synthesis folds the hold multiplexer of the second issue slot's
  table register into the table, behind the issue stall of ym_app. A flow
  that flattens the tables must close that path.
- `.ci/run` takes 33.2 minutes on 2 cores, above the half hour at which CI
  aims, and 12.8 minutes on 6 cores (see Building and testing).
- In `make ci` the top-level cases run in Verilator, which checks every
  assertion and model comparison that the simulator's run checks (see
  Building and testing), and the simulator runs them only in `make test`,
  apart from the two cases that mutants are run against.
- That a block start never meets a queued layer of the older block of its
  tag in ym_term holds by the length of the previous block's first
  iteration, not by construction, and is checked by an assertion in
  simulation only (`a_start_free`). The block-start assertions of ym_sched
  are not in its formal proof, where they are not inductive without further
  invariants. In the same way, ym_term holds one set of hard decisions and
  saves a column for the end-of-iteration snapshot only when the block at
  the head of its queue writes it again. That a newer block never writes a
  column before the older block's iteration ends holds because the newer
  block's reads wait for the older block's writes, not by an interlock. The
  closest case found by reasoning (a BG1 block ending on core row 3, then a
  BG2 block starting there) left 8 cycles between the two in one simulation
  with a monitor outside the testbench. No assertion checks this.
- A write response whose BID matches no write source of the host master
  goes to ym_out (source 0), as the microarchitecture describes. A memory
  that answered with such an ID would count down a burst of ym_out that is
  still in flight. The Interface specification does not state the outcome
  of an unknown BID, and no test sends one.
- The reader of the AXI port path check in `make elab` warns that the
  power-up value of a few registers without reset in ym_app_lanes
  (`seq_slot_r`, `m_last_r`, `m_tag_r`) can reach comparisons in ym_app and
  ym_cnu, where simulation and the netlist may decide differently. These
  warnings were not analysed further. The netlist tests from X pass.
- The window check adds a stage to the front end: a transport-block record
  with `harq_en` reaches the per-unit queues 3 cycles later than in release
  1.4, and one without it 1 cycle later, so the first transport block after
  an idle ring completes a few cycles later. The prefetch hides it for
  every later block, and the throughput figures are unchanged.
- The footprint property of the HARQ master (every burst inside its
  buffer, with the header read data free) is a bounded check of 18 cycles
  in `make formal`, not an unbounded proof. Within that depth the header
  write and the first stored-data read are reached, and a missing map mask
  fails it, but the data, map and final header writes come later and are
  checked against the footprint only by the RTL's assertions in simulation.
  An unbounded run by PDR did not converge in 30 minutes.
- The window model of `make model` has two cells, two pages, one buffer,
  two jobs of two code blocks, at most three register writes and one soft
  reset, and no data values, strobes or cycle timing (`model/README.rst`).
- The window registers and `ERR_HARQ_ACC` are compared with the model only
  in the cases that set windows or name a cell other than 0.
- The soft-reset check of descriptor reads that wait behind encode reads
  was not tried against a planted fault that offers a new descriptor read
  during the quiesce.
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
- With one core, nothing checks the dispatch order in ym_out, because there
  is only one source.
- Two mutants are waived as unobservable at the ports (`dv/mutants/waivers.tsv`),
  and one (M62) is proved equivalent by an equivalence job that `make
  mutants` runs (`dv/mutants/equivalent.tsv`). `dv/mutants/run.py` applies
  a fault to the first match of its old text on the line, which is not
  always the operator that `draw.py` picked: M81 turns the ascending
  part-select of an interleaver element into a descending one, which is
  caught only through the byte-wide instance of the soft-output unit
  (`unit-ym_soft`).
- Coverage counts no branch that ends in `return` (a Verilator limit), so
  the saturation branches of scaling, accumulation and the CNU are only
  seen through the tests. A coverage waiver needs to match in one build
  only.
- Three cover bins stay listed in the test plan with their reasons: a counter
  write in the cycle it steps, which only `unit-ym_front` makes, a
  register read address offered while a response waits, which the register
  driver never does, and a gap between drained columns, which only
  `unit-ym_soft` makes.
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
- Every extension circulant of both base graphs has shift 0, so the drain
  passes extension columns at rotation 0 and no stimulus could show a wrong
  rotation. A simulation assertion in ym_drain checks the shifts of the
  tables.
- T_TAIL_SOFT includes the drain, as the architecture asks, although a
  block's end time never waits for it, so a `soft_en` block under the budget
  can stop up to 75 cycles earlier than it needs to. T_SOFT_WAIT (51) is
  proved over the reachable states of the generator's cycle model of the
  pipeline, and the model is checked against the decoder testbench's
  measured waits, not against the RTL itself.
- A drain waits for its block's channel-buffer side to be complete, also
  when it drains no extension column, so a block that passed in a
  pre-iteration holds its core until its load ends.
- With one core the throughput condition with `soft_en` takes 557 cycles
  per block against 504 without it, because the core starts its next block
  only after the drain (25 columns plus 10 cycles) and the wait for the
  export unit. The target of 704 is met, and two cores measure 322 either
  way.
- The soft completion bound assumes that no soft block older than the one
  before the job's last block is still being read out, and the testbench
  does not check that assumption. The measured latencies are 20 to 44
  percent of the bound, so the check would miss a moderate slowdown. The
  data of a soft burst answered with an error response is not compared.
- The soft-order queue fills only in the one-core build, so no case holds
  a dispatch of the two-core build on it.
- The table modules of ym_sched are checked at netlist level only for the
  dual-issue build that is laid out, and keeping them apart costs about
  2,200 cells (16 percent) of the block.
- Rate recovery and the two rate matchers share the block geometry and the
  position walk (ym_rm_geom, ym_rm_walk), and the two rate matchers also
  share the block setup, the walk round by round (ym_rm_select) and the Qm
  interleaver (ym_rm_ilv). Still repeated in ym_soft_match and ym_enc_rm are
  the read stages behind the walk, the placement of each run into its
  segment and the 8-entry segment FIFO with its credit count, 130 to 160
  lines in each that differ in element width, read latency and memory, so a
  fix there must still be made in both. ym_rrec_walk finds its row starts from
  the stream with its own bit-serial remainder, where the rate matchers use
  ym_divider.
- The encoder sustains 94 cycles per code block in the throughput
  condition, set by its two codeword sides: the rate matcher takes the
  second side for its setup while it still walks the first. A third side
  would bring it to about 81 (estimated, not built).
- With heavy repetition (E / Qm at least the non-filler length of the
  circular buffer) the rate matcher's setup runs the sequential divider,
  about 24 cycles more per block. `top-enc_repetition_heavy` measures 159
  to 392 cycles per block by kind (271 over its mix), with no target. The
  rate matcher also pays about one cycle for each cut at the filler gap or
  the wrap, which DR-32's count of 128-position segments leaves out, so
  heavy repetition at a small Ncb needs up to 36 percent more cycles than
  that count. At BG2 Zc 4 with E 8000 and Qm 8, where the core and the rate
  matcher take nearly the same time per block, the blocks alternate between
  159 and 202 cycles.
- The information buffer keeps two full copies for its two read ports,
  12 register-file macros of 49,152 bits for 16,896 bits of content.
- The two completion writers share their ring write (ym_ring_wr), but
  their port lists and the connection of that module still repeat. The
  host write arbiter routes a write response of an ID that it did not issue
  to its first source and asserts that none comes. The specification
  defines this only for read data, which the read arbiter drops.
- The descriptor fetches of both directions are not blocked by a soft
  reset at the read arbiter, because a blocked request that the fetch
  already counts would hold that soft reset off for ever. A descriptor read
  decided just before a quiesce can therefore appear in its first cycle,
  and its data is discarded (the specification states this).
- The completion writers' descriptor-record inputs, unlike their report
  inputs, may still take a record in the clear cycle, whose sender is
  cleared in the same cycle.
- The read arbiter passes the chosen source's address to the host port
  without a register, so a lone request costs no cycle. The path is timed in
  the arbiter's layout (+1,296 ps) but runs through the source's unit too.
- The reference model's base graphs come from py3gpp's own table files, so a
  fault in them would pass both the model and the independent reference.
  py3gpp 0.6.0's nrLDPCEncode picks the wrong BG2 shift set for Zc up to 64
  and its row encoder is wrong at BG1 Zc 104, and nrRateMatchLDPC takes
  neither Nl above 1 nor a limited buffer, so the model's check uses the
  nearest internal functions there (`dv/model/README.rst`).
- The encode soft-reset cases post every job again after the reset and do
  not compare `ENC_PERF_BLOCKS` or the encode fetch list exactly, and
  `enc_srst_encode` relies on a fixed delay to place the reset between the
  reads and the writes. The decode completion latency bound ignores encode
  traffic on the host master, and held in `enc_dec_throughput`.
- Three encoder cover bins are listed in the test plan with their reasons
  (a decode reset during an encode read, an encode reset during decoding,
  eight encode output writes open).
