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
``vlt-allout-<name>``               ``make test``, a top-level case in the all-out
                                    build compiled by Verilator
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
       including full and empty, clear and simultaneous read and write. The
       host write arbiter with five sources: round robin by burst, blocked
       sources, write data in address order, each response at its source
       one cycle after the port, and BREADY high from the second cycle after
       reset and steady between edges while BVALID and BID change inside a cycle.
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
       mid-block and during hand-off and a hard reset in mid-traffic. Blocks
       that end in their first iteration on a last layer of three circulants
       (``max_iter`` 1, or a budget stop after ``min_iter`` 1) are each
       followed at once by another block. The cycles of the throughput block
       and of every BG1 row active are measured.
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
       full rate, random blocks and stalls, the decoder holding both sides,
       a slow decoder and soft resets in mid-load. The side states of early
       start: the offer of a kernel-final side after its last kernel column,
       decoding while the side loads, a release before the load ends (the
       next block waits), the complete flag, and a soft reset while a
       kernel-only side is decoded.
     - passes
   * - ``unit-ym_rrec``
     - Rate recovery with the kernel-first drain of kernel-final blocks,
       against the model's circular buffer and the kernel-end rule: fill
       and drain words, the pause before the first extension column, the
       drain during the fill, and random blocks with and without repetition.
     - passes
   * - ``unit-ym_sched``
     - The layer generator with the channel-buffer side still loading: the
       pre-iterations and core rows run, the first extension layer waits
       for the side to be complete, a pass in a pre-iteration or during the
       wait ends the block and releases a side that is still loading, and
       a complete side runs with no idle cycle.
     - passes
   * - ``unit-ym_out``
     - Transport-block assembly and CRC at each of the 51 lifting sizes,
       multi-block transport blocks with completion traffic, a failing CRC
       and a descriptor error in line, an output write error, a soft reset
       with writes in flight, a reset in mid-traffic and random jobs.
     - passes
   * - ``unit-ym_soft``
     - Soft-output export against a model of two decoder cores that drain
       out of order: soft-order queue full, column packing, rate matching
       and interleaving for every Qm, staged runs under random write
       backpressure and response latency, error responses, and a soft
       reset after a given number of written beats with a job in the first
       cycle after it.
     - passes
   * - ``unit-ym_budget``, ``unit-ym_budget_one``
     - The iteration budget against a cycle-level reference of the reserve
       rule: dispatches into few slots with collisions, every slot, soft
       reset clears, TIME loads near the wrap, the largest counts and
       units, and a hard reset in mid-traffic, in both core counts.
     - passes
   * - ``unit-ym_enc_in``
     - Payload reads with random latency and error responses, TB CRC of
       both kinds, segmentation with CRC24B and fillers, the information
       columns of every block against the model, and a soft reset and a
       hard reset in mid-job with an access in the first cycle after each.
     - passes
   * - ``unit-ym_enc_core``
     - Codeword words of every block against the model for both graphs and
       every set, back-to-back blocks with the cycles per block between
       handovers, side release by a rate-matcher model, and a soft reset at
       every delay of a range in mid-encode.
     - passes
   * - ``unit-ym_enc_rm``
     - Rate matcher and output unit together: every output byte of the run
       against the model for every Qm, rv, lbrm, fillers and E above Ncb,
       random write backpressure and response latency, and a soft reset
       with the next job in its first cycle.
     - passes
   * - ``unit-ym_enc_front``
     - The encode front end with its completion writer against the model's
       derivation: descriptor fetch with random latency and ring wrap,
       every legality check reachable at ``Z_MAX`` 384 giving a desc_err
       completion and no job, reserved and decode-only fields ignored,
       the block records of every legal job, completion entries in order
       after both reports in either order, a full completion ring,
       completion write errors, a descriptor read error that halts the
       ring, and encode soft resets and a hard reset with reads and writes
       outstanding and reports offered in the clear cycle.
     - passes
   * - ``unit-ym_host_rd_arb``
     - The host read arbiter in its default build and with four sources of
       other IDs, against a cycle-level reference of round robin by burst:
       a lone source reaches the master in the cycle it asks, sources
       asking together get equal shares, a stalled request stays on the
       master while its source is blocked, a blocked source gets no grant,
       read beats reach their source by RID one cycle after the port, each
       once and in order per source with IDs interleaved beat by beat and
       with its RRESP and RLAST, beats of an unknown ID are taken and
       dropped, RREADY is high from the second cycle after reset and steady
       between edges while RVALID and RID change inside a cycle, and resets
       with reads in flight.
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
and the register values that the model lists at its end, and that no
completion is written before the TLAST of its job's packet. At setup, each
test writes the three descriptor-ring registers back to back while BREADY
stays low for 8 cycles, so that the register slave holds the second write
and stalls the third on AW and W, and then reads every ring register back.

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
   * - ``top-harq_header_reserved``
     - Stored headers that are VALID with equal NDI and parameters but have
       bit 5, 6 or 7 of byte 0 set, or state 3, flush in both graphs. The
       same header without those bits combines, and so does the next
       transmission on a flushed buffer, whose header was rewritten with
       the bits clear.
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
   * - ``top-ring_wrap_doorbell``, ``top-ring_wrap_backpressure``
     - Fourteen jobs through a descriptor ring of 4 entries and a completion
       ring of 3. Each descriptor is written into its entry once
       ``DESC_CONS`` has passed the entry, and each job gets its own
       ``DESC_PROD`` write, alternately while a descriptor read is open and
       while none is. The case fails unless both happen. The second case
       runs sixteen jobs through rings of 2 entries with the memories
       holding every ready low in 80 percent of the cycles.
     - passes
   * - ``top-srst_fetch``, ``top-srst_output``, ``top-srst_completion``
     - A soft reset while the descriptor read, the first of two output
       bursts or the completion write of the last submitted job is open,
       after the jobs before it have completed. The case fails unless that
       burst is open when the slave takes the ``CONTROL`` write. A
       ``DESC_PROD`` write offered during the reset is taken when it ends
       and starts the new jobs from entry 0, whose first LLR beat is
       already offered. The job cut in its fetch never starts, the job cut
       in its output gets no completion, and the job whose completion write
       was open leaves its entry and output in memory.
     - passes
   * - ``top-irq_w1c_race``
     - A W1C of ``IRQ_STATUS.CMPL`` and a read of ``CMPL_PROD`` offered
       together at one of eight cycles around the response of each
       completion write, which the testbench finds in the host memory's
       response queue. When the slave takes both in one cycle, a completion
       that the read does not show must leave ``IRQ_STATUS.CMPL`` set.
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
   * - ``top-early_start_gap0``, ``_gap70``, ``_gap_random``
     - Kernel early start with the same ten jobs and seed at the full
       stream rate, with 70 percent stream gaps and slow memories, and with
       random gaps, backpressure and latency, so the output, completions
       and HARQ buffers cannot depend on input timing. Both graphs, one and
       two blocks, Qm 1 and 2 at the lowest code rate (every position sent
       once), ``pre_iter`` 1 and 2, error-free and noisy input, blocks that
       pass in a pre-iteration and blocks that go on to full iterations,
       HARQ off and on with new data and rv0 chase combining, and one block
       whose E wraps so that it gets no pre-iteration.
     - passes
   * - ``top-early_start_side_release``, ``_side_release_gap``
     - Error-free blocks that pass their pre-iteration while many extension
       columns are still to come, each followed at once by the next block of
       the same packet or the next packet, then noisy blocks that need the
       extension rows of both channel-buffer sides. The extension columns of
       a block that passed are still written to its HARQ buffer. The second
       case adds stream gaps, backpressure and slower memories.
     - passes
   * - ``top-early_start_srst``, ``top-early_start_srst_passed``
     - A soft reset after beat 30 of a 49-beat packet whose kernel became
       final at beat 18, requested 80 cycles later while the pre-iterations
       run. The second case cuts the packet of the second job, after the
       first job completed, 250 cycles after its error-free block passed
       its pre-iteration. The cut job gets no completion before or after
       the reset, and the jobs after it decode.
     - passes
   * - ``top-zc_sweep``
     - Every lifting size and graph pair that no other case reaches, one
       short error-free block each, decoded on the core rows.
     - passes
   * - ``top-layers_lbrm``
     - Nl 3 and 4 at every Qm, Qm 1 and 6 on two layers, limited-buffer
       rv 1 and 2, and k0 inside the filler range.
     - passes
   * - ``top-early_start_kernel_final``
     - kernel_final at its limits: E equal to the non-filler length of the
       buffer and one Qm more (with and without limited-buffer Ncb), and
       k0 of 0 at rv 1, 2 and 3 from a small limited-buffer Ncb, where the
       pre-iterations run and count in the iteration total.
     - passes
   * - ``unit-ym_dec_dual``
     - The decoder blocks of ``unit-ym_dec`` in a ``DUAL_ISSUE`` = 1 build,
       bit-exact against the same reference, with at least one pair issued.
       Every top-level case runs in the default build, which has dual issue.
     - passes
   * - ``top-cores_out_of_order``
     - Transport blocks in which a block runs to ``max_iter`` on noisy input
       while the next blocks, error-free, pass in their first iteration on
       the other core and wait for it, in both graphs, with HARQ, offset
       min-sum and 12 iterations in some. The noise is set per block.
     - passes
   * - ``top-cores_mixed_traffic``
     - Eighteen back-to-back jobs alternating BG1 and BG2 at Zc 2, 15, 28,
       208, 320 and 384, single-block and multi-block, HARQ on and off with
       retransmissions, with an illegal Qm, a zero ``max_iter``, a short, a
       long and a wrong-tag packet among them, under 30 percent stream gaps,
       20 percent backpressure and latencies of 1 to 150 cycles.
     - passes
   * - ``top-cores_early_start_slow``, ``top-cores_early_start_gaps``
     - The same kernel-final jobs and seed with a 70 percent stream gap and
       slow memories, and with random gaps, backpressure and latency, so the
       results cannot depend on timing. Blocks pass in a pre-iteration on
       one core while the other core still decodes an older block, one and
       two blocks per transport block, HARQ with chase combining.
     - passes
   * - ``top-cores_fifo_full``
     - Host writes whose address and data readies are held low in 98 percent
       of the cycles, so that decoded blocks back up: both cores wait at
       their outputs and every channel-buffer side holds a block. A noisy
       block runs to ``max_iter`` among error-free ones.
     - passes
   * - ``top-one_core_*``
     - With one core (all-out build, and the same jobs in the default
       build), blocks that end in their first iteration on a last layer of
       three circulants (``max_iter`` 1, a budget stop after ``min_iter`` 1,
       one fixed iteration, a two-block transport block) are each followed
       at once by another job. Five longer chains mix blocks that end in
       their first or second iteration by early termination, ``max_iter`` 1
       or 2, a passed deadline or a pre-iteration, with HARQ, soft output,
       multi-block transport blocks, Zc 2 to 384, illegal descriptors and
       bad packets between them, and results held by 90 percent host write
       backpressure and a full completion ring. Every job completes once,
       equal to the model.
     - passes
   * - ``top-cores_srst_kernel_only``
     - Review case DR-15, default build only: the testbench holds the soft
       reset request until one core decodes a kernel-only side, whose
       extension columns are never sent, while the other core holds a
       decoded block that the host writes (held low in 99 percent of the
       cycles) cannot take yet. The reset must end, start no new burst while
       it is in progress, and the jobs after it must decode.
     - passes
   * - ``top-soft_modes``
     - Soft output of the same noisy blocks in APP and in extrinsic mode, in
       both graphs, a two-block transport block whose blocks end in
       mid-beat, and ``soft_addr`` in mid-page. Every soft byte equals the
       model's, and the soft run is cut into bursts at every 1 KB boundary
       with the strobes of the last beat ending at byte (G - 1) mod 64.
     - passes
   * - ``top-soft_qm_all``
     - Soft output at Qm 1, 2, 4, 6 and 8, with two and three layers and
       partial last segment rounds, so the export interleaver inverts every
       de-interleaver.
     - passes
   * - ``top-soft_repetition``
     - E beyond Ncb in both graphs and at Zc 2, where every repetition of a
       position carries the same soft value and row segments split at the
       fillers and at the Ncb wrap.
     - passes
   * - ``top-soft_lbrm_rv3``, ``top-soft_fillers_short_last``
     - Limited-buffer Ncb with rv0 and rv3 on combined HARQ buffers, and
       filler positions, which are never exported, in whole filler columns
       and in the short last block of a two-block transport block.
     - passes
   * - ``top-soft_zc_2_15_208``
     - Soft output at lifting sizes 2 and 208 in BG1 and 15 in BG2, in both
       modes.
     - passes
   * - ``top-soft_early_term``
     - Soft values after the last iteration: blocks that pass in a
       pre-iteration (extension c2v 0), in a middle iteration or never, and
       fixed iterations without early termination.
     - passes
   * - ``top-soft_budget_stop``
     - One slot of soft_en jobs under overload, where the budget stops
       blocks. The soft bytes of each block equal the model's at the
       iteration count that its completion reports, and the budget rules
       hold with the soft_en values of T_iter and T_TAIL.
     - passes
   * - ``top-soft_harq_retx``
     - rv0 then rv2 with the same NDI and then an NDI toggle on two HARQ
       buffers, BG1 and BG2 alternating, so the soft values of a
       retransmission come from the combined buffer.
     - passes
   * - ``top-soft_cores_mixed``
     - soft_en and plain jobs mixed, in which a block runs to ``max_iter``
       while later blocks finish first on the other core. Drains are taken
       in dispatch order, and the completion of every soft_en job is checked
       against the soft bound of the specification.
     - passes
   * - ``top-soft_dr25_backpressure``
     - Review case DR-25: host writes held low in 85 percent of the cycles
       while three-block transport blocks write output runs of 1053 bytes
       per block and soft runs of 9000 or 4002 bytes per block, so neither
       run ends a block on a beat boundary. Every job completes.
     - passes
   * - ``top-soft_write_err``
     - An error response on a soft-output write between good soft_en jobs,
       and one job with errors on an output and on its last soft write.
       soft_err is set exactly for those jobs, the other soft values are
       written, and ``ERR_WRITE`` counts each completion once.
     - passes
   * - ``top-soft_illegal_addr``
     - ``soft_en`` with a ``soft_addr`` that is not 64-byte aligned, also
       with HARQ, gets a desc_err completion and causes no traffic, while an
       unaligned ``soft_addr`` or ``soft_mode`` without ``soft_en`` is
       ignored.
     - passes
   * - ``top-soft_queue_full``
     - Host writes held low in 98 percent of the cycles while soft_en and
       plain jobs alternate, so that drains wait for the read-out, staged
       16-beat bursts wait at the arbiter and the cores hold their blocks.
       The soft-order queue fills in the one-core build.
     - passes
   * - ``top-soft_srst_drain``, ``top-soft_srst_write``
     - A soft reset while the last submitted job's block drains its soft
       values, and while its second soft-output burst is open, after the
       jobs before it have completed. The case fails unless the drain or
       the burst is open when the slave takes the ``CONTROL`` write. The cut
       job gets no completion, and a ``DESC_PROD`` write offered during the
       reset is taken as soon as it ends and starts new jobs, which decode
       and export.
     - passes

HARQ partitioning
~~~~~~~~~~~~~~~~~

Every top-level test also checks each HARQ burst against the windows. The
generator lists the absolute buffer of every job that passes its window check
in ``part.txt``, and ``ym_tb_part`` follows the register port and keeps every
window as the slave's responses leave it. A HARQ read or write that lies in no
checked buffer, or outside the window of that buffer's cell as it is in the
cycle of the burst, fails the case. A case with ``ops`` runs its register
operations in order (window writes with their expected response, reads,
doorbells, packets held back and let through, polls of ``COUNT`` and waits
for completions). The generator refuses any order in which a check and a
window write could meet, so no expected value depends on timing. These
cases run in both builds.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``top-part_cells_interleaved``
     - Jobs of all eight cells interleaved, each window with a nonzero base
       and every buffer at the same offset 0x1000, on a random HARQ image.
       Every cell combines a retransmission with its own buffer, and some
       cells a third transmission.
     - passes
   * - ``top-part_window_end``
     - A buffer that ends exactly at the end of its two-page window passes
       and is retransmitted, one 64 bytes further gets harq_acc_err.
     - passes
   * - ``top-part_disabled_cell``
     - A window that is set but not enabled fails every check of its cell,
       while the jobs of two enabled cells run.
     - passes
   * - ``top-part_cell_above``
     - ``harq_cell`` 8, 11 and 15, above the eight built cells, fail their
       checks, and IRQ_STATUS.HARQ_ACC raises the interrupt.
     - passes
   * - ``top-part_address_top``
     - An offset in window 0 whose buffer would pass 2^64 fails, a window
       whose limit page is 2^52 - 1 holds a buffer up to byte 2^64 - 1 and
       combines in it, and a larger offset in that window fails.
     - passes
   * - ``top-part_dr38_cell0_high``
     - Review case DR-38: cell-0 jobs at ``harq_addr`` 2^44, 2^63 and
       2^64 - 64 KB after reset pass and combine.
     - passes
   * - ``top-part_dr34_other_cell``
     - Review case DR-34: a descriptor that names cell 5 at the offset of a
       cell-3 buffer reaches cell 5's buffer and combines with it.
     - passes
   * - ``top-part_disable_mid_traffic``
     - A cell disabled while its checked job waits for its packet: that job
       combines and completes, the job posted after the disable fails, and
       a job of another cell runs.
     - passes
   * - ``top-part_write_refused``
     - Base and limit writes while the cell is enabled and while its count
       is 1, with full and partial strobes, get SLVERR and leave the
       registers as they were. Once the count is 0 they are taken with their
       strobes merged, an enable with the limit below the base is refused,
       writes of cells above the built ones are ignored, and the moved window
       is used.
     - passes
   * - ``top-part_dr35_enable_overlap``
     - Review case DR-35: an enable over an enabled window, and over a
       disabled window whose job still holds its count, gets SLVERR. Once
       the count is 0 the enable is taken and the window is used.
     - passes
   * - ``top-part_dr36_write_err``
     - Review case DR-36: an error response on write 2 of a two-block
       retransmission, with write responses after 1 to 3 cycles and reads
       after 150 to 220. Software waits for ``COUNT`` 0, moves the window
       and enables another window over the old range, and both are used.
       A read of the first job after the move would lie outside its window.
     - passes
   * - ``top-part_dr37_stray_map``
     - Review case DR-37: a VALID header with stored-map bits above BG2's
       50 columns in a buffer that ends at its window's end. The map is
       masked, so no read leaves the window and the written map has no
       stray bit.
     - passes
   * - ``top-part_srst_windows``
     - A decode soft reset in mid-packet with three windows set: every
       window and enable is kept and every count reads 0 afterwards. A
       window write of an unused cell is offered back to back from the
       request and is taken in the first cycle after the reset.
     - passes
   * - ``top-part_enc_srst_counts``
     - An encode soft reset while a decode job holds its cell's count at 1
       leaves the count and the window as they were.
     - passes
   * - ``top-part_throughput_cells``
     - The throughput case with its jobs spread over four cells, each in a
       window with a nonzero base. At most 352 cycles per block with two
       cores and 704 with one, the same figures as ``top-throughput``.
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
       64, completion ring of 5), and several times end to end in
       ``top-ring_wrap_doorbell`` and ``top-ring_wrap_backpressure``. The
       completion ring also wraps in ``top-cmpl_ring_full``.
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
       increment and ``o_irq`` in ``unit-ym_front``. A W1C aimed at the
       cycle of a completion's set at the ports in ``top-irq_w1c_race``. A read and a write in
       the same cycle, ``ID``, ``VERSION``, ``BUILD`` and the configuration
       read-back, and the ``o_irq`` level rule at the ports in every
       top-level case.
     - passes
   * - Doorbell during fetch and during soft reset
     - ``DESC_PROD`` writes while descriptor reads are outstanding in
       ``unit-ym_front``, ``top-ring_wrap_doorbell`` and the formal job
       ``ym_front_order``. Review case DR-14, an index write during a soft
       reset of its direction ignored up to the clear and one after it
       applied to the cleared indices, in ``unit-ym_front`` (with a sweep
       across the clear cycle for each direction) and the ``top-srst_*``
       cases.
     - passes
   * - Soft reset with bursts in flight
     - ``top-dr13_srst_cmpl_full``, ``top-dr4_srst_harq_writeback``,
       ``top-srst_fetch``, ``top-srst_output``, ``top-srst_completion``, and
       the soft-reset phases of ``unit-ym_out`` and ``unit-ym_harq``.
     - passes
   * - Soft reset while idle
     - ``unit-ym_front``, and the ring indices, ``ENABLE`` and the
       configuration registers read back after the soft reset of
       ``top-dr4_srst_harq_writeback`` and ``top-dr13_srst_cmpl_full``.
     - passes
   * - Access in the first cycle after a reset
     - ``top-hard_reset_mid_traffic`` and every other top-level case after
       its first reset, and the first-cycle jobs of ``unit-ym_harq``,
       ``unit-ym_out`` and ``unit-ym_shift``. After a soft reset of either
       direction, the writes offered back to back across its end in every
       soft-reset case and in ``unit-ym_front``, the first one after the
       clear applied. In the
       ``top-srst_*`` cases that write is ``DESC_PROD``, which starts the
       new jobs.
     - passes

Encoder
~~~~~~~

Every encode case also compares each byte of the output runs and each encode
completion entry with the model, whose bits for every legal job equal
py3gpp's, checks the reset values and write rules of the encode registers at
setup, and checks at the end that every fetched job that no soft reset cut
has completed and that the encode counters agree with the completions. At
the host port, every burst of an encode ID must have the address, length and
strobes of its place in its job's run, which is cut at every 1 KB boundary,
no more than 4 payload reads and 8 output writes may be outstanding, and a
completion may be written only after its job's payload reads and last output
write response have ended and only into a free entry of its ring.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``top-enc_smoke``
     - Two small encode jobs, one per graph, and no decode jobs.
     - passes
   * - ``top-enc_sets_bg1``, ``top-enc_sets_bg2``
     - Each of the eight shift sets in both graphs at Zc 64 to 120, with
       every Qm and rv, BG2 at Kb 8 to 10, and the shift 105 of set 6 at
       Zc 104 in BG1. Default build only.
     - passes
   * - ``top-enc_zc_2_15_208_384``
     - Lifting sizes 2, 15, 208 and 384 in BG1, and 15, 208 and 384 in BG2,
       where no descriptor selects Zc 2.
     - passes
   * - ``top-enc_single_crc16``, ``top-enc_single_crc24``
     - One code block with the CRC16 of A up to 3824 in both graphs, A 8
       among them, and with the CRC24A of A above 3824, one payload being
       all ones.
     - passes
   * - ``top-enc_fillers_many_blocks``
     - Filler bits in every block of segmented transport blocks of both
       graphs with unequal E, and whole filler columns at Kb 6.
     - passes
   * - ``top-enc_qm_all``
     - Qm 1, 2, 4, 6 and 8, Nl 1 to 4, and partial last segments.
     - passes
   * - ``top-enc_rv_all``
     - rv 0 to 3 in both graphs, one job with k0 inside the filler range.
     - passes
   * - ``top-enc_lbrm_rv3``, ``top-enc_lbrm_rv12``
     - Limited-buffer Ncb in both graphs. rv0 and rv3, where rv3 wraps at
       Ncb into the kernel, also with Nl 2 and with repetition. rv 1 and 2
       with Ncb off the Zc grid, k0 within one segment of Ncb, and Ncb
       inside, at the end of and below the filler range.
     - passes
   * - ``top-enc_repetition``
     - E beyond Ncb in both graphs and at every rv, so that the selection
       wraps into the kernel several times.
     - passes
   * - ``top-enc_g_odd``
     - G not a multiple of 8, so that a block starts inside a byte and the
       last byte of the run is partly used.
     - passes
   * - ``top-enc_runs_1k``
     - Payload reads and output runs that start in mid-page, cross 1 KB and
       4 KB boundaries and end inside a beat.
     - passes
   * - ``top-enc_ring_wrap``
     - Nine encode jobs through a descriptor ring of 3 entries and a
       completion ring of 2, with the memories holding ready low in 30
       percent of the cycles. Each descriptor is written into its entry once
       the ring has room for it and gets its own ``ENC_DESC_PROD`` write.
     - passes
   * - ``top-enc_cmpl_ring_full``
     - An encode completion ring of 2 entries that software does not drain
       for the first 20,000 cycles. Completions wait and nothing is lost.
     - passes
   * - ``top-enc_illegal``
     - Illegal encode descriptors between legal jobs: Qm, Nl 0 and 5, tbs
       0 and not a multiple of 8, G 0, not a multiple of Qm Nl, with G'
       below C and with E above 2^24 - 1, ``out_addr`` and ``tb_addr`` not
       aligned, lbrm with ``tbs_lbrm`` 0, B' not a multiple of C, C above
       152 in both graphs, and the sizes of review case DR-30, whose K' is
       not a multiple of 8, in both graphs. Each gets a desc_err completion
       with C 0 and causes no payload read or output write. The legal jobs
       carry set reserved and decode-only bits, which are ignored.
     - passes
   * - ``top-enc_desc_read_err``
     - An error response on the third encode descriptor read halts the
       encode ring, and ``STATUS`` and ``IRQ_STATUS`` report the halt. The
       two encode jobs before it and the decode jobs complete.
     - passes
   * - ``top-enc_payload_read_err``
     - Error responses on the second of four payload reads of one job, on
       the last of two of another and on the only one of a third. The
       bursts count as zero, the output is still written and the
       completions report read_err.
     - passes
   * - ``top-enc_out_write_err``
     - Error responses on the second of six output writes of one job and on
       the first and last of three of another. Those bursts leave the
       memory unchanged, and the completions report out_err.
     - passes
   * - ``top-enc_cmpl_write_err``
     - An error response on the completion write of one job and on an
       output write and the completion write of another. ``ENC_CMPL_PROD``
       still advances, and ``STATUS.ENC_CMPL_WRITE_ERR`` and
       ``IRQ_STATUS.ENC_CMPL_WRITE_ERR`` are set.
     - passes
   * - ``top-enc_backpressure``
     - Five encode and two decode jobs with host latencies of 4 to 120
       cycles, the memories holding ready low in 60 percent of the cycles
       and the host write readies in 40 percent, and runs that start in
       mid-page.
     - passes
   * - ``top-enc_dec_concurrent``
     - Six encode and six decode jobs together under 30 percent
       backpressure and host latencies of 4 to 80 cycles. The decode jobs
       include a HARQ retransmission and soft output in both modes, and the
       encode jobs cover every Qm, rv 2 and 3 and limited-buffer Ncb.
     - passes
   * - ``top-enc_loopback``
     - The output bits of an encode job, which the testbench sends back as
       LLRs of +127 and -127 in the packet of a decode job with the same
       parameters, decode to its payload in one iteration.
     - passes
   * - ``top-enc_control_cross``
     - Review case DR-33: both directions run while the testbench rewrites
       ``CONTROL`` and ``ENC_CONTROL`` by read-modify-write, in both orders.
       The encode ring is enabled by the first of these writes, and neither
       write changes the other register. Default build only.
     - passes
   * - ``top-enc_dec_stalled``
     - The second decode job's packet never arrives, so the decode ring
       stalls while three encode jobs, posted 4,000 cycles after the decode
       doorbell, complete. Default build only.
     - passes
   * - ``top-enc_srst_read``, ``top-enc_srst_encode``,
       ``top-enc_srst_write``
     - An encode soft reset while the second payload read of the third job
       is open, 150 cycles after the last payload read of a one-block job
       that runs every extension row, so that it meets the encoding, and
       while the second output write of the second job is open. Decode jobs,
       some with HARQ or soft output, run on, and ``STATUS`` must show the
       decode direction busy when the reset is requested. No encode burst
       starts during the reset, the ``ENC_DESC_PROD`` writes offered back
       to back across its end apply from the first one after the clear,
       the encode indices are cleared with the configuration kept, and every
       encode job posted again completes. The read and write cases fail
       unless their burst is open when the slave takes the ``ENC_CONTROL``
       write.
     - passes
   * - ``top-dec_srst_with_enc``
     - A decode soft reset at the first output burst of the third decode
       job while eight encode jobs, posted 500 cycles after the decode
       doorbell, run on and complete. ``STATUS`` must show the encode
       direction busy when the reset is requested, and two decode jobs
       after it, one an rv2 retransmission, decode.
     - passes
   * - ``top-srst_desc_read_behind_enc``
     - A decode soft reset while the descriptor read of the last decode job
       waits in the read arbiter behind an encode payload read. The host
       memory holds ``ARREADY`` low once a payload read is offered, the
       testbench writes ``DESC_PROD`` for the last job and requests the
       reset 16 cycles later, and the hold ends 8 cycles into the quiesce.
       The descriptor read must appear after the first quiesce cycle, with
       an encode read on the port in every cycle before it and no encode
       source granted twice meanwhile, and the case fails unless it does.
       Its data is discarded, and the two jobs after the reset decode while
       eight encode jobs run on and complete.
     - passes
   * - ``top-enc_throughput``, ``top-enc_throughput_all_ext``,
       ``top-enc_dec_throughput``, ``top-enc_latency``,
       ``top-enc_repetition_heavy``
     - The encode performance conditions end to end against the model, with
       the cycles measured (see Performance runs). Default build only.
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
   * - ``top-early_start_latency``
     - Kernel early start overlap, with a 70 percent stream gap and every
       position sent once (Qm 1), in BG1 at Zc 256 and BG2 at Zc 176. The
       latency from TLAST to the completion with one pre-iteration must be
       shorter than with none by at least one full iteration, measured at the
       ports as the latency with early termination off at ``max_iter`` 2
       against 1. It saves 354 cycles against an iteration of 309 in BG1
       and 264 against 219 in BG2.
     - passes
   * - ``top-throughput_iter12``
     - The throughput condition with 12 fixed iterations, where the decoders
       limit the rate. The cycles per block of the default build must be at
       most 0.55 times those of the all-out build, which
       ``dv/perf_ratio.py`` checks from the two logs. It measures 542 against
       1008 cycles, a ratio of 0.538.
     - passes
   * - ``top-throughput_soft``
     - The throughput condition with soft output in APP mode on every job.
       At most 352 cycles per block with two cores and 704 with one,
       measured as in ``top-throughput``. It measures 322 cycles with two
       cores and 557 with one.
     - passes
   * - ``top-enc_throughput``
     - BG1, Zc 384, E 9600, Qm 8, rv0, back-to-back 8-block transport
       blocks, 120-cycle memory latency. At most 128 cycles per code block,
       which is the span from the first to the last encode completion
       response divided by the code blocks of the jobs after the first. It
       measures 94 cycles.
     - passes
   * - ``top-enc_throughput_all_ext``
     - The encode throughput condition with E = Ncb = 25,344, so that every
       extension row is encoded and sent. At most 352 cycles per code
       block, measured as in ``top-enc_throughput``. It measures 267 cycles.
     - passes
   * - ``top-enc_dec_throughput``
     - The decode throughput condition with two cores and the encode
       throughput condition at once, the encode jobs posted 2,000 cycles
       after the decode doorbell. At most 352 cycles per decoded block and
       128 per encoded block. It measures 322 and 94 cycles.
     - passes
   * - ``top-enc_latency``
     - Three one-block encode jobs (BG1, Zc 384, E 9600, Qm 8), each posted
       to an idle ring by its own ``ENC_DESC_PROD`` write, at 120 cycles of
       host latency. The cycles from that write to the response of the
       job's completion write are reported, with no target. It measures
       857 cycles.
     - passes
   * - ``top-enc_repetition_heavy``
     - Heavy repetition at small lifting sizes, E 8 to 40 times Ncb, in
       seven kinds of one-block jobs, four of each, at 120 cycles of
       latency. The cycles per block are measured as in
       ``top-enc_throughput`` and reported, with no target. It measures 271
       over the mix and 159 to 392 per kind. The rate matcher spends about
       one cycle for each row segment cut at the filler range or at the
       wrap, and heavy repetition at a small Ncb therefore needs up to 36
       percent more cycles than its count of 128-position segments.
     - passes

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

The coverage run measures two builds in Verilator. The default build runs
the top-level cases and the unit tests ``unit-ym_front_small`` and
``unit-ym_harq``, and the all-out build runs every top-level case of that
build. Each build requires 90 percent of the lines and of the branches of
the RTL, under the same exclusions, each listed with its reason in
``dv/coverage_waivers.txt``. The cover bins are counted over the runs of
both builds.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Run
     - What it checks
     - Status
   * - ``make coverage``
     - 90 percent of lines and 90 percent of branches in each build.
     - passes
   * - Cover points
     - Every bin of the table below is hit, or listed with its reason under
       Bins not reached.
     - passes

Every bin is a covergroup bin of ``ym_tb_cover`` or ``ym_tb_cover_cores``,
which are instantiated in the top-level testbench and sampled in both
simulators. The second one probes only the ports of the cores and of
ym_out and the side states of the channel buffer, in a loop over the built
cores, so that it also builds with one core. Job fields come from
the descriptor beats at the host port, bursts, errors, resets and stalls
from the ports of ``ym_top``. The block-level facts (lifting size, k0, E,
kernel_final, active rows, iteration count) and the events inside the
decoder, the channel buffer, the HARQ unit and the register file are
sampled from a few internal signals, which are listed together in that
module. Only the coverage run counts the bins, because Verilator's
``get_coverage()`` returns 0, so ``make coverage`` reads them from the
merged coverage data.

The encode bins belong to ``ym_tb_cover_enc``, which takes nothing from inside
the design. It derives C, Zc, the set, E, k0, Ncb and the filler range of
every encode descriptor read at the host port, as the specification gives
them, and follows the bursts of both directions to tell the phase that a soft
reset meets. A row segment is the 128 positions that the rate matcher reads in
one cycle. It is cut when the positions of the circular buffer that it holds
jump over the filler range or wrap at Ncb inside it.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Cover point
     - Bins
     - Covergroup
   * - Lifting size
     - Every Zc of the default build in each graph, but for the five BG2
       sizes under Bins left out
     - ``cg_lifting``
   * - Modulation
     - Qm 1, 2, 4, 6, 8 crossed with Nl 1 to 4
     - ``cg_modulation``
   * - Redundancy version
     - rv 0 to 3 crossed with lbrm
     - ``cg_redundancy``
   * - Rate recovery
     - k0 inside the filler range, E wrapping past Ncb, kernel_final 0 and 1
     - ``cg_rate_recovery``, ``cg_pre_iteration``
   * - Pre-iterations
     - ``pre_iter`` 0, 1, 2 crossed with kernel_final, a pass in a
       pre-iteration
     - ``cg_pre_iteration``
   * - Termination
     - Pass at iteration 1, at a middle iteration, never (max reached)
     - ``cg_termination``
   * - Active extension rows
     - None, some, all, per graph
     - ``cg_active_rows``
   * - Decoder hazards
     - Read-after-write stall, bypass taken, both write lanes busy, dual-issue
       pair issued
     - ``cg_decoder``
   * - Channel buffer
     - Both sides in use, loader waiting on a side, early start (the
       decoder takes a side whose extension columns still load, which enters
       ``SIDE_DEC_LOAD``), a side offered to the decoder in ``SIDE_KERNEL``,
       a side released by the decoder before its load ends
       (``SIDE_DONE_LOAD``)
     - ``cg_channel_buffer``
   * - HARQ flush reasons
     - Not VALID, NDI change, ``harq_flush``, each stored parameter that
       differs (A, graph, compand, C, Zc), reserved state bits, header read
       error
     - ``cg_harq_flush``
   * - HARQ bursts
     - 8 reads and 8 writes outstanding, bursts of 1 and 16 beats, a read
       and a write cut at a 4 KB boundary, busy-buffer wait
     - ``cg_harq_bursts``
   * - Rings
     - Wrap of each ring, completion ring full, descriptor read outstanding
       at a doorbell
     - ``cg_rings``
   * - Soft reset
     - In each phase of a job (fetch, intake, HARQ read, write-back, output,
       completion), mid-packet
     - ``cg_soft_reset``
   * - Errors
     - Every error class of the specification's Errors table
     - ``cg_errors``
   * - Registers
     - W1C meets set, counter write meets increment, read meets write
     - ``cg_registers``
   * - Backpressure
     - Ready low on every channel of every port for 1 and for 4 or more
       cycles
     - ``cg_backpressure``
   * - Decoder cores
     - Per core: a block decoded, a block that ends while the other core
       still decodes an older one, early start (a kernel-bank read of a side
       still loading) and a decoded block waiting because the other core
       holds the oldest one
     - ``cg_cores``
   * - Dispatch
     - Dispatch-order FIFO full, every channel-buffer side in use, both
       cores decoding, both cores holding a decoded block, soft reset
       requested while one core decodes a kernel-only side and the other
       holds a decoded block
     - ``cg_dispatch``
   * - Iteration budget
     - A budget stop at ``min_iter`` and above it, a stop with a nonzero
       reserve, a deadline miss, a deadline already past when the
       descriptor is fetched, deadlines ahead of and behind ``TIME`` across
       its wrap, budget stops of one slot on both cores and on one core
     - ``cg_budget``
   * - Soft output
     - APP and extrinsic mode per graph, Qm 1, 2, 4, 6 and 8, E beyond Ncb,
       a drain with and without a gap between its columns, a row segment
       that splits into two and into three runs, a drain request waiting
       for the other core at the queue head and for the read-out, a full
       16-beat burst waiting at the arbiter, the soft-order queue full, a
       transport block whose second block begins in mid-beat, an error
       response on a soft write, and a soft reset during a drain and during
       a soft write. ``ym_tb_cover_soft`` samples them from the ports of
       the cores and of ym_soft and from the host port.
     - ``cg_soft``
   * - Encode code
     - Both graphs crossed with the eight shift sets, Qm 1, 2, 4, 6 and 8, rv
       0 to 3 crossed with lbrm, for legal encode descriptors
     - ``cg_enc_code``
   * - Encode blocks
     - Filler bits, repetition (E above the positions of Ncb that are not
       fillers), a selection that wraps at Ncb, a row segment cut at a filler
       edge and one cut at the wrap, CRC16, CRC24A and CRC24B transport
       blocks, G not a multiple of 8, a second block that starts inside a
       byte, an output run across a 1 KB boundary
     - ``cg_enc_block``
   * - Encode errors
     - Every row of the encode errors table (illegal descriptor, descriptor
       read, payload read, output write and completion write error
       responses), and the two encode-only illegal fields, ``tb_addr``
       alignment and B not a multiple of 8 C
     - ``cg_enc_errors``
   * - Soft reset of either direction
     - An encode soft reset while the encode direction reads payload, encodes
       with no burst open, or writes output or a completion, a decode soft
       reset in each of these encode phases, and an encode soft reset while
       the decode direction reads (descriptors, HARQ data or a packet),
       decodes with no burst open, or writes
     - ``cg_enc_reset``
   * - Encode rings
     - Wrap of each encode ring, encode completion ring full, an encode
       doorbell while an encode descriptor read is open, 4 payload reads and
       8 output writes outstanding
     - ``cg_enc_rings``
   * - HARQ cells
     - Every built cell 0 to 7 and a cell above them, in fetched descriptors
       with ``harq_en``
     - ``cg_part_cells``
   * - HARQ window checks
     - Pass, pass with the buffer ending at the window's end, cell above the
       built ones, disabled cell, buffer beyond the window, buffer beyond
       2^64
     - ``cg_part_check``
   * - Refused window writes
     - Base and limit while enabled and while the count is above 0, an enable
       with the limit below the base, over an enabled window and over a
       disabled window with a count
     - ``cg_part_refused``
   * - HARQ counts
     - ``COUNT`` read as 0 and above 0
     - ``cg_part_count``
   * - Soft resets and counts
     - A decode soft reset with a count above 0 and with every count 0, an
       encode soft reset with a count above 0
     - ``cg_part_srst``

Bins not reached
~~~~~~~~~~~~~~~~

A bin that no run reaches fails ``make coverage`` unless it is listed here
with its reason. A name may end in ``*`` to cover a group of bins, and a
line that no longer matches a missed bin fails the run too.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bin
     - Reason
   * - ``cg_registers.cp_event.counter_write_meets_step``
     - The top-level testbench writes counters only at setup, before any
       event. ``unit-ym_front`` writes a counter in the cycle of an increment.
   * - ``cg_backpressure.channel_by_cycles.reg_ar_x_many``
     - The register driver offers a read address only after the data of
       its previous read, and the slave holds ARREADY low only while a read
       response waits, so an offered address never waits 4 cycles.
   * - ``cg_soft.cp_event.drain_gap``
     - The cores drain one column per cycle from the first to the last, so
       no top-level case sees a gap. ``unit-ym_soft`` drains with random
       gaps from its own core model.
   * - ``cg_enc_reset.cp_phase.enc_reset_dec_decode``
     - The encode soft resets meet the decode direction while it reads or
       writes. No case holds the decode direction between its bursts then.
   * - ``cg_enc_rings.cp_event.out_writes_8_open``
     - The encode cases keep at most 3 output writes open, because a burst
       is issued only when all its beats are staged. No case holds back the
       write responses long enough for 8.

Bins left out
~~~~~~~~~~~~~

Bins that no legal stimulus can reach are ignore bins of their cover
groups. Each is listed here with its reason, and ``make coverage`` fails on
an ignore bin that is not listed and on a line that matches none.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bin
     - Reason
   * - ``cg_lifting.zc_by_graph.zc_[2359]_x_bg2``
     - No descriptor can select these sizes in BG2. A is a multiple of 8,
       so B is a multiple of 8 from 24 up. BG2 has Kb 6 while B is at most
       192, and the smallest Zc with 6 Zc at least B is then never 2, 3, 5,
       9 or 13. Above 192 Kb is at least 8, so Zc is at least 25. The
       top-level cases run these sizes in BG1, and ``unit-ym_shift`` and
       ``unit-ym_dec`` run them in both graphs.
   * - ``cg_lifting.zc_by_graph.zc_13_x_bg2``
     - As for Zc 2, 3, 5 and 9 in BG2.
   * - ``cg_backpressure.cp_channel.host_[br]``
     - The host master drives RREADY and BREADY from a register that is
       high from the second cycle after reset, so they are never low while a
       response is offered.
   * - ``cg_backpressure.cp_channel.harq_[br]``
     - As for the host master.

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
