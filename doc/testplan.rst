Test plan
=========

Yuma-LDPC is verified against the interface specification. A Python
bit-accurate model, written from the specification alone, supplies every
expected value of the top-level tests: decoded bytes, completion entries,
HARQ buffer contents and register values. py3gpp's LDPC encoding, rate
matching and rate recovery are the independent implementation, and the
model's rate recovery must match py3gpp before any comparison with the RTL.
The SystemVerilog testbench drives ``ym_top`` through behavioral models of
the demapper stream, host memory and HARQ DRAM with random latency and
backpressure, and checks every byte the block writes. Tests run with
assertions on, on fixed seeds, and from a random initial state of every flop
that reset does not reach.

The tests have these names and make targets:

==================================  =================================================
Test                                Run by
==================================  =================================================
``top-<name>``                      ``make test``, case file
                                    ``dv/tests/cases/<name>.yaml``
``unit-<name>``                     ``make test``, testbench in ``dv/unit/<name>/``
``test_<name>.py``                  ``make test`` (result ``model``), pytest files
                                    in ``dv/model/tests`` and ``rtl/gen``
formal jobs                         ``make formal``, listed in ``formal/jobs.txt``
``harq_msg``, ``harq_pipe``         ``make model``, outside continuous integration
mutants                             ``make mutants``
line and branch coverage            ``make coverage``
==================================  =================================================

The status column gives the outcome of the last run of each target on the
current design: passes, not built (the feature or the test does not exist
yet) or not run. A failing test stays in the suite and in the known-issues
list.

Model checks
------------

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``test_ratematch.py``
     - The model's rate matching and rate recovery equal py3gpp's for both
       graphs, every rv, every Qm and Nl 1 to 4, with and without
       limited-buffer rate matching, with filler bits and with E beyond Ncb.
       Repetitions accumulate with saturation in segment order, and scaling
       saturates symmetrically.
     - passes
   * - ``test_derive.py``
     - Segmentation and lifting size equal py3gpp's ``nrDLSCHInfo``, the CRCs
       equal ``nrCRCEncode``, and k0, Ncb with limited buffer, the E split,
       the descriptor layout and every illegal-field rule follow the
       specification.
     - passes
   * - ``test_decoder.py``, ``test_gen_tables.py``
     - The base-graph tables of the model and of ``rtl/ym_bg_pkg.sv`` equal
       py3gpp's for both graphs and all eight sets, and the package is
       current with its generator. One layer equals a lane-by-lane
       reference. Codewords from py3gpp's encoder decode in one iteration at
       nine sizes in both graphs and both min-sum modes. The pre-iteration
       rules, the core-row order rule, row pruning and the schedule model's
       cycles per iteration are checked.
     - passes
   * - ``test_harq.py``
     - Companding levels, column packing, the header layout, the stored
       buffer as the saturating sum of all transmissions, every flush
       condition, the burst order of the HARQ steps and the outcome of every
       read and write error.
     - passes
   * - ``test_cases.py``
     - Every case file generates its vectors, and a fresh model run from
       the written files alone reproduces the expectations of eight cases.
     - passes
   * - Error-rate comparison
     - The model's block error rate is within 0.3 dB of a double-precision
       layered belief-propagation decoder at 10 percent, on AWGN, for BG1 at
       Zc 384 and BG2 at Zc 64.
     - not run

Unit tests
----------

Expected values of a unit test come from py3gpp or from a reference written
from the specification in the test's generator or testbench, never from
the design.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``unit-ym_lib``
     - FIFO, skid buffer and RAM wrappers under random valid and ready,
       including full and empty, clear and simultaneous read and write.
     - passes
   * - ``unit-ym_shift``
     - Rotation for every legal Zc up to ``Z_MAX`` in builds with ``Z_MAX``
       384 and 16, with shifts 0, Zc - 1 and random ones, lanes at or above
       Zc zero, two-cycle latency, back-to-back requests with changing Zc, and
       a reset in mid-traffic with requests in the first cycle after it.
     - passes
   * - ``unit-ym_dec``
     - The decoder (schedule, shift, CNU, APP and termination) on py3gpp
       codewords with noise, both graphs, Zc 2 to 384, both min-sum modes,
       pruned and fully active extension rows, pre-iterations with and
       without kernel_final: iteration count, CRC flag and every decoded
       information column equal the generator's layered min-sum reference.
       Blocks run back to back and in random order, with soft resets in
       mid-block and during hand-off and a hard reset in mid-traffic. The
       cycles of the throughput block and of every BG1 row active are
       measured.
     - passes
   * - ``unit-ym_front``, ``unit-ym_front_small``
     - Derivation of C, K', Zc, iLS, F, E per block, k0 for every rv and Ncb
       with and without limited-buffer rate matching over random descriptors
       of both graphs up to C = 152, checked against py3gpp, and every
       illegal-field rule. The register slave, the rings, the completion
       entries, the counters and the interrupt, a descriptor read error, a
       completion write error and soft resets under traffic. The second test
       runs builds with ``Z_MAX`` 96 and 16, where larger lifting sizes are
       illegal.
     - passes
   * - ``unit-ym_ingress``
     - Intake, scaling and de-interleaving for Qm 1, 2, 4, 6 and 8, rate
       recovery and the soft-buffer drain, with E not a multiple of 64 Qm,
       several blocks per packet, short, long and wrong-tag packets, random
       stream gaps and soft resets. Rate recovery is checked against py3gpp
       where no partial sum saturates. The fill and drain cycles of the
       throughput job are measured.
     - passes
   * - ``unit-ym_harq``
     - Header read, flush decision, combining, companding and write-back
       against a memory model, for first transmissions and chase
       combining, back-to-back jobs on one buffer with the latency swept,
       every read and write error response, header and map runs across 1 KB
       boundaries, a soft reset during write-back, a reset in mid-traffic and
       random jobs over three buffers. The streaming rate at 120 cycles of
       latency is measured.
     - passes
   * - ``unit-ym_chbuf``
     - Column assembly and both read ports at directed lifting sizes and
       full rate, random blocks and stalls, the decoder holding both sides, a slow decoder and
       soft resets in mid-load.
     - passes
   * - ``unit-ym_out``
     - Transport-block assembly and CRC at each of the 51 lifting sizes,
       multi-block transport blocks with completion traffic, a failing CRC
       and a descriptor error in line, an output write error, a soft reset
       with writes in flight, a reset in mid-traffic and random jobs.
     - passes
   * - ``unit-tb_models``
     - The testbench's memory, register and stream models without the
       design: random bursts with strobes, backpressure, injected error
       responses, the fixed latency, the register driver and the demapper's
       pause and beat order.
     - passes

Top-level directed tests
------------------------

Every top-level test also checks the completion entries, the HARQ buffers
and the register values that the model lists at its end.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``top-smoke_bg1``, ``top-smoke_bg2``
     - One small error-free block of each graph end to end, HARQ off.
     - passes
   * - ``top-repetition_wrap``
     - E beyond Ncb, so that rate recovery wraps into the kernel and
       repetitions accumulate with saturation. kernel_final is 0 and no
       pre-iteration runs although ``pre_iter`` is 2. Every extension row is
       active.
     - passes
   * - ``top-lbrm_rv3``
     - Limited-buffer Ncb below N with rv0 and rv3 in both graphs, rv3
       wrapping at Ncb into the kernel.
     - passes
   * - ``top-fillers_short_last``
     - Filler bits: whole filler columns, Kb 6, a two-block transport block
       with unequal E, and companded storage.
     - passes
   * - ``top-zc_2_15_208``, ``top-zc_384``
     - Lifting sizes 2 and 208 in BG1, 15 in BG2, and the largest size 384.
     - passes
   * - ``top-harq_retx_ndi``
     - rv0 then rv2 with the same NDI, then an NDI toggle, with BG1 and BG2
       transport blocks alternating through the ping-pong channel buffer and
       a randomly filled HARQ memory.
     - passes
   * - ``top-qm_all``
     - Qm 1, 2, 4, 6 and 8, one job with Nl 2, partial last segment rounds.
     - passes
   * - ``top-rv_all``
     - rv 0 to 3 combined on two HARQ buffers, one per graph. The stored
       buffer is the saturating sum of all transmissions, and later
       transmissions activate more extension rows through the stored map.
     - passes
   * - ``top-minsum_modes``
     - Normalized and offset min-sum on the same noisy blocks, ``ms_offset``
       0, 1, 2, 3 and 15, blocks passing in a middle iteration.
     - passes
   * - ``top-early_term_off``
     - Fixed iteration counts without early termination, where ``pre_iter``
       0 and 2 give identical results and iteration counts, and an
       error-free block with early termination that passes in a
       pre-iteration.
     - passes
   * - ``top-max_iter_reached``
     - Blocks that never pass run exactly ``max_iter`` (6 and 1) plus their
       pre-iterations and report crc_ok 0 with their decoded bits.
     - passes
   * - ``top-multi_block``
     - Multi-block transport blocks decoded back to back, an output run that
       crosses a 4 KB boundary.
     - passes
   * - ``top-dr1_sequence``
     - The DR-1 sequence: C = 8 with NDI 0, C = 2 with NDI 1, C = 8 with
       NDI 0 on one buffer.
     - passes
   * - ``top-dr2_back_to_back_lat4``, ``_lat40``, ``_lat120``, ``_lat300``
     - The DR-2 sequence: rv0 then rv2 back to back on one buffer, with the
       HARQ latency at 4, 40, 120 and 300 cycles.
     - passes
   * - ``top-dr3_srst_mid_packet``
     - A soft reset at beat 20 of a 60-beat packet, then new jobs. The cut
       packet is dropped to TLAST without counting in ``ERR_TAG``, and a
       wrong-tag packet follows between two good ones.
     - passes
   * - ``top-tag_mismatch``
     - A packet with a wrong tag between two good ones. ``ERR_TAG`` and
       ``IRQ_STATUS.TAG_DROP`` report it, and both good jobs complete.
     - passes
   * - ``top-dr4_srst_harq_writeback``
     - A soft reset during the HARQ write-back of a chase retransmission,
       then resubmission. The header is UPDATING, the resubmission flushes
       and nothing is counted twice.
     - passes
   * - ``top-dr4_harq_write_err``, ``top-harq_header_write_err``,
       ``top-harq_valid_write_err``
     - An error response on a HARQ data write, on the UPDATING header write
       and on the VALID header write. harq_err is reported, and the next
       use flushes or, after the UPDATING error, finds the earlier contents.
     - passes
   * - ``top-harq_header_split``, ``top-harq_map_split_err``
     - Header reads and map writes cut at 1 KB boundaries, and an error
       response on a map burst. The other map burst still lands, no VALID
       write follows, and the next use flushes.
     - passes
   * - ``top-harq_read_err``
     - An error response on one stored-data burst and on the header read.
       The whole burst counts as zero, the header read error flushes, and
       the VALID header with the new maps is still written.
     - passes
   * - ``top-harq_flush_param_change``
     - Review case DR-12: ``harq_flush`` on a buffer with a valid header and
       equal NDI discards the stored data, and a stored A, base graph or
       compand differing from the descriptor's forces a flush.
     - passes
   * - ``top-harq_burst_rule``, ``top-harq_header_long``
     - The HARQ bursts in the specified order and cut at 1 KB boundaries:
       runs from unaligned columns, 4 KB crossings, two blocks, a 62-block
       transport block whose header read and map write cross 1 KB
       boundaries, and the maps before the VALID beat.
     - passes
   * - ``top-dr13_srst_cmpl_full``
     - Review case DR-13: a soft reset with the completion ring full and
       HARQ write bursts in flight. The soft reset ends, every issued burst
       completes, and new jobs follow.
     - passes
   * - ``top-illegal_desc``
     - Illegal fields (Qm, Nl, tbs, G, ``max_iter``, ``pre_iter``, output
       and HARQ alignment, lbrm, B' not a multiple of C, C above 152, E above
       2^24 - 1) between legal jobs. The other rules, G' below C among them,
       are covered by ``unit-ym_front``. Each gets a desc_err completion,
       its packet is dropped, ``ERR_DESC`` counts it, and the neighbours
       decode.
     - passes
   * - ``top-short_packet``, ``top-long_packet``
     - Packets two beats short and three beats long, len_err, missing LLRs
       as zero, extra beats dropped, ``ERR_LENGTH``.
     - passes
   * - ``top-desc_read_err``
     - An error response on a descriptor read halts the ring, the earlier
       descriptors complete, and ``STATUS`` and ``IRQ_STATUS`` report the
       halt. The restart by soft reset is checked in ``unit-ym_front``.
     - passes
   * - ``top-host_write_err``
     - Error responses on an output write (out_err) and on a completion
       write (``STATUS.CMPL_WRITE_ERR``, ``IRQ_STATUS.CMPL_WRITE_ERR``,
       ``ERR_WRITE``).
     - passes
   * - ``top-cmpl_ring_full``
     - A completion ring of size 2 that software leaves full for 20,000
       cycles. Completions wait, the stream backs up, the ring wraps and
       nothing is lost.
     - passes
   * - ``top-hard_reset_mid_traffic``
     - ``i_rst_n`` asserted in mid-traffic while both masters have a burst
       open, with the memory and stream models reset alongside. Every valid
       and ready output is low from the second cycle of reset, a register
       access, a stream beat and memory responses come in the first cycle
       after it, and the whole case then passes.
     - passes
   * - ``top-throughput``
     - The throughput condition end to end against the model, with the
       cycles per block measured (see Performance runs).
     - passes
   * - ``unit-ym_dec_dual``
     - The decoder blocks of ``unit-ym_dec`` in a ``DUAL_ISSUE`` = 1 build,
       bit-exact against the same reference, with at least one pair issued.
       Every top-level case runs in the default build, which has dual issue.
     - passes

Several planned checks have no case of their own and are covered as
follows, each with the status of the tests named.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Check
     - Covered by
     - Status
   * - Packet before its descriptor
     - Every case with ``serial`` 1 (for example ``top-rv_all``) sends the
       next packet while its descriptor is not yet written, so the packet
       waits with TREADY low.
     - passes
   * - BG2 at every Kb
     - Kb 6, 8 and 10 end to end (``top-fillers_short_last``,
       ``top-smoke_bg2``, ``top-multi_block``), Kb 9 in the derivation
       checks of ``test_derive.py``.
     - passes
   * - Companded storage
     - Every level in ``test_harq.py``, chase combining at Zc 100 and 384 in
       ``unit-ym_harq``, two transmissions on one buffer mixed with 8-bit
       jobs in ``top-fillers_short_last`` and ``top-harq_flush_param_change``.
     - passes
   * - Error-free input in one iteration
     - ``test_decoder.py``, and the error-free blocks of ``top-smoke_bg1``,
       ``top-smoke_bg2`` and ``top-zc_384``.
     - passes
   * - Ring wrap
     - Both rings wrap many times in ``unit-ym_front`` (descriptor ring of
       64, completion ring of 5), and the completion ring wraps in
       ``top-cmpl_ring_full``.
     - passes
   * - Largest C
     - C = 152 with every per-block status byte in ``unit-ym_front``, a
       152-block header run in ``unit-ym_harq``, and 62 blocks end to end in
       ``top-harq_header_long``.
     - passes
   * - Zc above ``Z_MAX``
     - ``unit-ym_front_small`` in builds with ``Z_MAX`` 96 and 16.
     - passes
   * - Registers
     - Reset values, read-only and unlisted offsets, ``BUILD``, byte
       strobes, W1C and WC behaviour, ring sizes and indices out of range,
       a W1C in the cycle of a set, a counter write in the cycle of an
       increment and ``o_irq`` in ``unit-ym_front``. A read and a write in
       the same cycle, ``ID``, ``VERSION``, ``BUILD`` and the configuration
       read-back, and the ``o_irq`` level rule at the ports in every
       top-level case.
     - passes
   * - Doorbell during fetch and during soft reset
     - ``DESC_PROD`` writes while descriptor reads are outstanding in
       ``unit-ym_front`` and in the formal job ``ym_front_order``. Review
       case DR-14, a write during a soft reset held off until it ends and
       landing on the cleared indices, in ``unit-ym_front``.
     - passes
   * - Soft reset with bursts in flight
     - ``top-dr13_srst_cmpl_full``, ``top-dr4_srst_harq_writeback``, and the
       soft-reset phases of ``unit-ym_out`` and ``unit-ym_harq``.
     - passes
   * - Soft reset while idle
     - ``unit-ym_front``, and the ring indices, ``ENABLE`` and the
       configuration registers read back after the soft reset of
       ``top-dr4_srst_harq_writeback`` and ``top-dr13_srst_cmpl_full``.
     - passes
   * - Access in the first cycle after a reset
     - ``top-hard_reset_mid_traffic`` and every other top-level case after
       its first reset, and the first-cycle jobs of ``unit-ym_harq``,
       ``unit-ym_out`` and ``unit-ym_shift``. After a soft reset, the write
       offered during the reset in ``top-dr3_srst_mid_packet`` and in
       ``unit-ym_front``, taken as soon as the reset ends.
     - passes

Performance runs
----------------

``make test`` measures these targets of the specification, and a missed
target fails its test.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``top-throughput``
     - BG1, Zc 384, E 9600, Qm 8, rv0 new data, 6 fixed iterations,
       back-to-back 8-block transport blocks, 120-cycle memory latency. At
       most 704 cycles per block.
     - passes
   * - ``unit-ym_dec``
     - BG1 with every extension row active in a ``DUAL_ISSUE`` = 0 build. At
       most 1.1 times the circulants issued plus 8 cycles per iteration.
     - passes
   * - ``unit-ym_harq``, ``unit-ym_ingress``
     - The HARQ streaming rate at 120 cycles of latency, and the soft-buffer
       fill and drain of the throughput job, reported against the budget.
     - passes
   * - Kernel early start overlap
     - Pre-iterations run while the extension columns are still arriving,
       so a block that passes in a pre-iteration ends before its fill does.
     - not built

Random tests
------------

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``top-noisy_random``
     - Random legal single-block jobs up to Zc 64 (graph, A, G, Qm, Nl 1 and
       2, scale, min-sum mode and offset, iterations, pre-iterations, early
       termination, SNR) over two shared HARQ buffers with retransmissions
       and both storage formats, with random latency, backpressure and
       stream gaps, on a fixed seed.
     - passes
   * - ``unit-ym_front``, ``unit-ym_harq``, ``unit-ym_out``
     - Random descriptors, HARQ jobs over three buffers and output jobs,
       with random error outcomes and soft resets at random times in
       ``unit-ym_front``.
     - passes
   * - Faults among legal jobs
     - Error responses, wrong tags, short and long packets and soft resets
       are placed by the directed top-level cases above. No top-level case
       draws them at random.
     - passes

Cover points
------------

The coverage run requires 90 percent of the lines and of the branches of
the RTL, every exclusion listed with its reason in
``dv/coverage_waivers.txt``. It measures the top-level cases and the unit
tests ``unit-ym_front_small`` and ``unit-ym_harq`` in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Run
     - What it checks
     - Status
   * - ``make coverage``
     - 90 percent of lines and 90 percent of branches.
     - passes
   * - Cover points
     - The bins of the table below, as covergroups of the testbench.
     - not built

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Bins
   * - Lifting size
     - Every Zc of the build, crossed with the graph
   * - Modulation
     - Qm 1, 2, 4, 6, 8 crossed with Nl 1 to 4
   * - Redundancy version
     - rv 0 to 3 crossed with lbrm
   * - Rate recovery
     - k0 inside the filler range, E wrapping past Ncb, kernel_final 0 and 1
   * - Pre-iterations
     - ``pre_iter`` 0, 1, 2 with kernel_final, a pass in a pre-iteration
   * - Termination
     - Pass at iteration 1, at a middle iteration, never (max reached)
   * - Active extension rows
     - None, some, all, per graph
   * - Decoder hazards
     - Read-after-write stall, bypass taken, both write lanes busy, dual-issue
       pair issued
   * - Channel buffer
     - Both sides in use, loader waiting on a side
   * - HARQ flush reasons
     - Not VALID, NDI change, ``harq_flush``, each parameter mismatch, header
       read error
   * - HARQ bursts
     - 8 reads and 8 writes outstanding, burst of 1 and 16 beats, 4 KB split,
       busy-buffer wait
   * - Rings
     - Wrap, completion ring full, descriptor read outstanding at a doorbell
   * - Soft reset
     - In each phase of a job (fetch, intake, HARQ read, write-back, output,
       completion), mid-packet
   * - Errors
     - Every error class of the specification's Errors table
   * - Registers
     - W1C meets set, counter write meets increment, read meets write
   * - Backpressure
     - Ready low on every channel of every port for 1 and for many cycles

Formal properties
-----------------

``make formal`` proves these at ``Z_MAX`` = 16 (``ym_sched_iter`` for every
``Z_MAX``, because the scheduler has no lane parameter). Each is also a
concurrent assertion in the RTL, run in every simulation. Every proof is
unbounded, by k-induction, and ``formal/README.rst`` gives its depth,
assumptions and limits.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Job
     - What it proves
     - Status
   * - ``ym_shift_rotation``
     - The shift network equals rotation modulo Zc for every legal Zc up to
       16 and every shift.
     - passes
   * - ``ym_app_hazard``
     - No APP column is read while the previous layer's write to it is
       pending.
     - passes
   * - ``ym_front_order``
     - Every accepted descriptor completes exactly once and in order.
     - passes
   * - ``ym_harq_bursts``
     - The HARQ master never has more than 8 read or 8 write bursts
       outstanding and posts no completion before its write responses, in
       the default and the all-out build.
     - passes
   * - ``ym_sched_iter``
     - A block ends within ``pre_iter`` + ``max_iter`` iterations.
     - passes

Protocol models
---------------

``make model`` runs two small Murphi models outside continuous integration.
Each counterexample they find becomes a directed test.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Model
     - What it checks
     - Status
   * - ``harq_msg``
     - Message level, two descriptors on one HARQ buffer with soft reset and
       error responses: the header state, the busy rule, no double counting
       and no deadlock. The final header update is one step in the model,
       while the design writes the maps and then the VALID header.
     - passes
   * - ``harq_pipe``
     - The HARQ unit's read-combine-write pipeline cycle by cycle, with its
       tables and the stated stalls: ordering of header and data writes,
       8-burst limits, no lost or duplicated beat.
     - passes

Mutation testing
----------------

Thirty one-line faults are drawn once with ``shuf`` across the units, half of
them in control logic, each with a fault taken from a fixed list of
operators. The mutant table ``dv/mutants/mutants.tsv`` records the old text,
the new text and the test expected to catch each fault, and was committed
before any run. Each mutant is applied to a copy of the RTL and run against
its test. A survivor gets a new test or is shown equivalent, and at most two
are waived with a reason in ``dv/mutants/waivers.tsv``. A unit's mutants
join continuous integration when its own tests first pass.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Run
     - What it checks
     - Status
   * - ``make mutants``
     - Every mutant in the table is caught by its test or is one of at most
       two waived. 28 are caught, and M06 and M27 are waived as not
       observable at the ports of their unit.
     - passes
