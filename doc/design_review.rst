Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it and saw only the requirements and the architecture. Each row is
a fault that was shown with a concrete case, and the architecture and the
interface specification contain its fix. Rows DR-12 to DR-14 come from a
second review of the plan against the requirements, done the same way, and
rows DR-15 to DR-17 from the review of the second decoder core, rows
DR-18 to DR-22 from the review of the iteration budget, and rows DR-23 and
DR-24 from faults that the budget's tests and bound search showed while it
was built. Rows DR-25 to DR-29 belong to the soft-output export, rows
DR-30 to DR-33 to the review of the downlink encoder, and rows DR-34 to
DR-38 to the review of the per-cell HARQ partitioning. Each
test name is a result of ``make test`` unless another target is named.

.. list-table::
   :header-rows: 1
   :widths: 6 32 7 27 18 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Covered
   * - DR-1
     - One HARQ buffer serves transport block X (C = 8, NDI 0), then Y (C = 2,
       NDI 1), then Z (C = 8, NDI 0). With a header per code block, blocks 2
       to 7 of Z still carry X's NDI, escape the flush and add X's soft
       values to Z.
     - High
     - One process header per HARQ buffer. The flush decision is taken once
       per transport block and applies to all its blocks.
     - ``top-dr1_sequence`` (make test)
     - yes, passes
   * - DR-2
     - A transmission on rv0 is followed at once by rv2 on the same buffer.
       The second header read is issued after the last data-write response
       but before the first's header write, reads the old invalid header and
       discards the rv0 energy, depending on memory latency.
     - High
     - The buffer is busy from the moment its transport block enters the
       HARQ unit until its final header write has its response. A later
       descriptor naming it waits, header read included.
     - ``top-dr2_back_to_back_lat4``, ``_lat40``, ``_lat120`` and ``_lat300`` (make test); message model (make model)
     - yes, passes
   * - DR-3
     - A soft reset lands at beat 100 of a 300-beat packet. Beat 101 is taken
       as a packet start, its tag mismatches, intake halts, and every further
       soft reset meets the same beat again.
     - High
     - The in-packet flag survives a soft reset, so the cut packet is dropped
       up to TLAST. A wrong tag drops its packet to TLAST and is reported
       instead of halting intake.
     - ``top-dr3_srst_mid_packet`` and ``top-tag_mismatch`` (make test); soft-reset phases of ``unit-ym_ingress``
     - yes, passes
   * - DR-4
     - A chase retransmission has written combined columns 2 to 14 when a
       soft reset hits before the header write. The resubmitted job adds the
       new transmission a second time. An error response on a data write
       with the header still written as valid does the same.
     - Medium
     - The header is written as UPDATING before the first data write, and
       as VALID only after every data write has an OKAY response, so an
       interrupted update flushes on the next use.
     - ``top-dr4_srst_harq_writeback``, ``top-dr4_harq_write_err`` and ``top-harq_valid_write_err`` (make test)
     - yes, passes
   * - DR-5
     - In the throughput case the sign store must serve the next layer's
       reads together with the current layer's second read and write, which
       is two reads and a write per cycle (four and two under dual issue)
       against one of each. The decoder would need about 942 cycles per
       block.
     - High
     - Each layer's old record and signs are held in flops from its read
       phase to its write phase, and the sign store is 1R1W per issue slot,
       banked by slot.
     - ``top-throughput`` with the cycle count (make test), PERF lines of ``unit-ym_dec`` and ``unit-ym_dec_dual``
     - yes, passes
   * - DR-6
     - Row 4 sends its extension column a c2v of +20 after a v2c of +10. In
       the second iteration the v2c was computed as 10 - 20 = -10, which
       flips the sign and corrupts the messages to columns 0 and 1.
     - High
     - The v2c of an extension column is its channel LLR, and its hard
       decision for the row parity is the sign of ch + c2v_new.
     - ``unit-ym_dec`` blocks with every extension row active over several iterations; low-rate top-level cases
     - bit-exact runs pass. The error-rate comparison (make bler) meets
       0.3 dB in the specification's mode for each graph.
   * - DR-7
     - The last core row writes 19 columns from cycle t + 8 to t + 26 while
       row 4 is due to write at t + 17. Issue stalls only on pending bits,
       so two writes reach the single APP write port in one cycle.
     - High
     - Two write lanes, and a pending bit clears only at the actual write.
     - ``a_lane_distinct``, ``a_write_pending`` and ``a_lane_pop`` in ym_app, run in every top-level and decoder test
     - yes, passes
   * - DR-8
     - Block 2 of a transport block reads its first core row from the
       channel buffer, but the write path recomputes v2c from the APP array,
       which still holds block 1.
     - High
     - A first touch loads the channel value into the APP array through a
       load port, after any pending write of the previous block to that
       column.
     - ``top-multi_block``, ``top-dr1_sequence`` and ``top-throughput`` (make test)
     - yes, passes
   * - DR-9
     - Every BG1 row holds column 0 or column 1, so sharing transitions
       cannot be avoided. The best hand-built order spends about 39 stall
       cycles against an allowance of 39 within 355 cycles, before
       two-layers-back hazards and port conflicts.
     - Medium
     - A write-to-read bypass, a second write lane, and a generated layer
       order checked against the cycle-accurate schedule model.
     - PERF line of ``unit-ym_dec`` with every BG1 row active (single issue); the schedule model of ``rtl/gen``
     - yes, 334 cycles per iteration
   * - DR-10
     - rv0 with E 9600 makes the kernel final, and two pre-iterations of
       about 81 cycles each on top of 6 fixed iterations give about 712
       cycles per block.
     - Medium
     - Pre-iterations run only when early termination is enabled.
     - ``top-throughput`` (early termination off) and ``top-early_term_off`` (pre-iteration counts 0 and 2 give the same result)
     - yes, passes
   * - DR-11
     - Each burst holds its slot for 120 + 16 cycles, so eight slots carry
       128 beats per 136 cycles and the 150-beat write-back takes about 158
       cycles rather than 150.
     - Low
     - The budget uses 128 beats per 136 cycles. The 704-cycle target is
       still met.
     - ``top-throughput`` at 120-cycle latency
     - the block rate is measured; the HARQ streaming rate is not reported on its own
   * - DR-12
     - A new-data job follows an old transport block on the same buffer, but
       the NDI toggle never reached the HARQ unit (a lost grant, or a buffer
       reused for another process with the same NDI). The stored header is
       valid with an equal NDI, so the old soft values are combined with
       unrelated data.
     - High
     - The descriptor's ``harq_flush`` bit, which software sets for every
       first transmission, forces a flush. A flush is also forced when the
       stored bg2, Zc, C, A or compand differs from the descriptor's.
     - ``top-harq_flush_param_change`` (make test)
     - yes, passes
   * - DR-13
     - A soft reset arrives while a HARQ write burst has its address issued
       and waits for data from a channel buffer that the quiesced decoder
       never releases. The burst never completes, so the soft reset never
       ends.
     - High
     - The HARQ unit and the output unit issue a write address only when
       every data beat of that burst is held in their own write buffer.
     - ``top-dr13_srst_cmpl_full`` (make test)
     - yes, passes
   * - DR-14
     - Software writes ``DESC_PROD`` while a soft reset is in progress. The
       write lands before the clear and is lost, or after a partial clear
       and leaves the producer and fetch indices apart, so stale ring entries
       are fetched.
     - High
     - The soft reset clears the producer and fetch indices of both rings,
       and a write to a ring index of the direction in soft reset is ignored
       from the cycle after the starting write through the clear. Since the
       per-direction soft reset (DR-31) the slave takes every other write at
       once, because holding writes off would also hold off the other
       direction's driver.
     - register test of ``unit-ym_front`` (index writes ignored during a soft reset, including a sweep across the clear cycle, indices cleared)
     - yes, passes
   * - DR-15
     - A kernel-final block is dispatched to core 0 while its extension
       columns still arrive on a slow stream, and both pre-iterations fail. A
       soft reset stops intake, so the side never completes and core 0 never
       goes idle. A soft reset that waits for the cores never ends, and so
       does one that waits for a core whose output the output unit cannot
       take.
     - High
     - The soft reset waits only for the outstanding bursts of both masters,
       then clears every core, the channel buffer, both queues and the output
       unit with the rest of the data path.
     - ``top-cores_srst_kernel_only`` (make test): soft reset while one core
       decodes a kernel-only side and the other core's output is held, then
       new jobs, with a register write offered during the reset and taken in
       its first cycle after
     - yes, passes
   * - DR-16
     - Core 0 takes kernel-final side 1 before its load ends. If the side's
       RAMs follow the core, the loader's extension writes are lost and the
       core later reads the previous block's extension LLRs. If they follow
       the loader, the core's kernel reads in the pre-iterations are lost.
     - Medium
     - The kernel bank of a side follows the loader until its last kernel
       column is written and then the owning core. The extension bank follows
       the loader until the side is complete. Assertion
       ``a_no_bank_clash`` of the channel buffer forbids both in one cycle.
     - ``top-cores_early_start_slow``, ``top-cores_early_start_gaps`` and
       their all-out runs (make test), with the assertion on; bank hand-over
       phases of ``unit-ym_chbuf``
     - yes, passes
   * - DR-17
     - The two-core budget halved the measured 504 cycles per block, while
       the front end's budget rows add up to about 546 and the HARQ header
       traffic of each transport block was left out. The margin under 352
       cycles is only 10 to 25 cycles.
     - Low
     - The budget is built from the measured rows with the header traffic,
       and the throughput case measures the two-core figure in every run. A
       miss is fixed in the front end, not by relaxing the target.
     - ``top-throughput`` (two cores, at most 352 cycles per block) and
       ``top-allout-throughput`` (one core, at most 704) in make test
     - yes, passes
   * - DR-18
     - One core, one slot of 32 one-block transport blocks, ``min_iter`` 2,
       ``max_iter`` 6, ``BUDGET_RESERVE`` one block's time u at
       ``min_iter`` and a deadline 64 u ahead. A count of the blocks already
       derived holds only the few in the pipeline, so blocks 0 to 19 run six
       iterations and end at 60 u, and the last 12 end at 72 u, past the
       deadline.
     - High
     - Every descriptor carries ``slot_blocks_after``, every code block
       blocks_after = C - 1 - r + ``slot_blocks_after``, and ym_budget
       stores the dispatched block's blocks_after as its slot's waiting
       count.
     - ``top-budget_overload_one_block`` and its all-out run
     - yes, passes
   * - DR-19
     - Two cores. Core 1 holds a passed block in its snapshot while core 0
       runs an older block to ``max_iter``, so a measured iteration of core
       1's next block takes about 2,700 cycles instead of 350 and the block
       stops after one iteration, while one core gives it three. At the first
       boundary nothing of the block has been measured yet, and the formula
       left out the age of the comparison and the last layer's writes.
     - High
     - T_iter is a bound computed at dispatch from the block's own rows and
       the stall table ``ITER_STALL``. T_TAIL covers the age of the
       comparison, the last writes, the verdict and the hand-over.
     - ``unit-ym_dec`` and ``unit-ym_dec_dual`` (bound against measured
       iteration), ``top-budget_sweep``, ``top-budget_early_start``,
       ``top-budget_held_output`` with the rule checks, in both builds
     - yes, passes
   * - DR-20
     - Two cores, one block of the slot waiting, ``BUDGET_RESERVE`` 210. A
       reserve of 105 lets both cores end their last iterations as late as
       D - 133, and the waiting block then ends up to 77 cycles late.
     - Medium
     - The reserve is ceil(W / ``DEC_CORES``) times ``BUDGET_RESERVE``, by
       an add and a shift.
     - ``top-budget_overload_multi`` (odd number of blocks) in both builds,
       ``unit-ym_budget``
     - yes, passes
   * - DR-21
     - A fault that stops blocks too soon (the shift dropped, T_iter
       doubled, a lost count update) still meets every deadline, still stops
       some blocks, and the bits still match a model run at the design's own
       counts.
     - Medium
     - The testbench checks the rule from the specification's constants and
       the case's own slot plan: a block that ran more than ``min_iter``
       ends by its deadline plus G, a budget-stopped block ends less than
       T_iter + T_TAIL + R + G before it, and a deadline sweep gives
       iteration counts that never decrease.
     - Rule checks in every budget case, ``top-budget_sweep``, mutants
       drawn over the budget lines (make mutants)
     - yes, passes
   * - DR-22
     - Two cores. A one-block transport block X with a near deadline decodes
       on core 1 and would stamp its end at t0 + 700 at decode end, but it
       waits behind an older block without budget that runs until
       t0 + 7,100. Its completion reports no deadline_miss, while one core
       reports one.
     - Medium
     - The end time is the ``TIME`` at which ym_out accepts the block's last
       column, and deadline_miss and the transport block's end time come
       from it.
     - ``top-budget_held_output`` and its all-out run
     - yes, passes
   * - DR-23
     - One stall count per row, taken as the worst case over every pruning,
       gives T_iter = 465 cycles for BG1 with every row active (334
       measured) and 127 for the core rows and row 4 (84 measured), so the
       budget stops blocks an iteration early. The stall of a row depends on
       whether the row just before it runs.
     - Medium
     - Three tables per schedule: the first core row by the last active row
       of the iteration, every other row by whether the position before it
       is active. The generator proves the bound over every reachable
       pipeline state and fits it to within 10 percent.
     - ``unit-ym_dec`` (84 against 84, 335 against 334) and
       ``unit-ym_dec_dual`` (88 against 84, 325 against 309), the
       generator's check in ``pytest rtl/gen``
     - yes, passes
   * - DR-24
     - One core, two one-block transport blocks of one slot, the first with
       ``slot_blocks_after`` 1. The second block is dispatched into the
       scheduler's holding register while the first decodes, the count drops
       to 0, the first block loses its reserve and runs to ``max_iter``, and
       the second ends 259 cycles late.
     - High
     - The waiting count is set when a core starts a block, not when the
       channel buffer dispatches it.
     - ``top-allout-budget_slot_reuse``, ``top-allout-budget_overload_one_block``
     - yes, passes
   * - DR-25
     - One core, a transport block with ``soft_en`` of three blocks with
       1053 output bytes each. ym_out is granted the burst of beats 16 to
       31, which needs block 1, so the soft writes of block 0 queue behind
       it and the export unit's read-out stops. Block 1 cannot drain, the
       core does not start block 2, and ym_out's next burst, which needs
       block 2, waits for ever.
     - High
     - Every source of the host write arbiter asks for a burst only when it
       holds every beat of it. The export unit stages 16 beats and the
       partial beat at a block boundary (32 beats since the write-out is one
       shared module with a registered stage-room flag). An assertion per
       source checks
       that a granted burst's data never pauses before its last beat.
     - ``top-soft_dr25_backpressure`` and its all-out run, ``unit-ym_lib``
     - yes, passes
   * - DR-26
     - At Zc 384 a column is six 64-position words. Two export-buffer banks
       with one write port each take two words per cycle, so the
       throughput case's drain takes 75 cycles instead of 25 and the
       all-active case 198. The drain also waits for the previous soft
       block's read-out, which a drain bound cannot include.
     - Medium
     - Eight banks by word index modulo 8, the drain in ascending column
       order with the shared word carried in flops, and the wait for the
       export unit stated and measured apart from the drain.
     - ``unit-ym_dec`` and ``unit-ym_dec_dual`` (drain at Zc 384, 208 and
       2 against the bound), ``top-throughput_soft`` and its all-out run
     - yes, passes
   * - DR-27
     - py3gpp's rate matching takes -1 as a filler. In extrinsic mode a soft
       value of -1 is common, so py3gpp drops it and every later byte
       shifts, while the model and the RTL agree. Without -1 fillers a
       block with fillers fails the other way.
     - Medium
     - py3gpp runs on an image of position indices with the fillers at -1,
       and its output gathers the model's soft image.
     - ``pytest dv/model/tests/test_soft.py`` (both graphs, Qm 1 to 8, E
       above Ncb, limited-buffer rv3, a short last block with fillers),
       the same check in the case generator for every job, and
       ``unit-ym_soft``
     - yes, passes
   * - DR-28
     - Two one-block jobs with ``soft_en`` end 10 cycles apart on two
       cores. The second's completion comes about 230 cycles after the
       first's, because its soft writes wait for the first's read-out, so
       a fixed latency from the end time cannot hold.
     - Low
     - The fixed latency stays for plain jobs, and the specification gives
       jobs with ``soft_en`` a bound that adds the drain and read-out of
       the job's last block and of the soft block before it.
       deadline_miss keeps the end time of the decoded output.
     - The completion latency check of every top-level case with
       ``soft_en`` and no backpressure
     - yes, passes
   * - DR-29
     - The completion writer raised its write address when the first of
       the entry's four beats was queued, so its data could pause inside
       the granted burst and hold the host write channel, against the
       burst rule that the export unit relies on.
     - Medium
     - The completion writer asks for its burst only when all four beats
       are queued.
     - The burst assertions of ym_host_wr_arb in every top-level case,
       ``unit-ym_front``
     - yes, passes
   * - DR-30
     - Encode job with tbs 8448 on BG1. B = 8472, C = 2 and B' = 8520 divides
       by C, so every decode check passes, but each block carries 4236
       payload bits and block 1 starts at bit 4 of byte 529. A byte-aligned
       splitter gives both blocks wrong information bits and CRC24B, with no
       error.
     - Medium
     - An encode descriptor is illegal unless B = A + L is a multiple of
       8 C (for C > 1 this is K' mod 8 = 0) and ``tb_addr`` is 64-byte
       aligned. Every size of TS 38.214 clause 5.1.3.2 passes.
     - ``top-enc_illegal`` (both checks), legal sizes from the TS 38.214
       formula with C from 1 to many in ``pytest
       dv/model/tests/test_encoder.py`` and ``top-enc_fillers_many_blocks``
     - yes, passes
   * - DR-31
     - A decode packet is lost, and software soft-resets to clear the head
       descriptor while four encode jobs are in flight. With one soft reset
       for both directions all four get no completion and an output run is
       left half written. The reverse case leaves a decode job's HARQ header
       in UPDATING, so its next transmission flushes the stored soft data.
     - Medium
     - One soft reset per direction. Each stops only its own fetch (and, for
       decoding, the stream intake), waits only for its own IDs and resets
       only its own data path and rings. The host arbiters, the register
       slave and the interrupt logic are reset by neither, and the slave no
       longer holds writes off during a quiesce.
     - ``top-enc_srst_read``, ``top-enc_srst_encode``,
       ``top-enc_srst_write`` and ``top-dec_srst_with_enc``, each in both
       builds
     - yes, passes
   * - DR-32
     - E = 25,344 with Qm 8 gives rows of 3,168 positions, 24.75 segments,
       so the rate matcher needs 25 segment cycles per row and 200 per
       block, not E / 128 = 198.
     - Low
     - Segment cycles are counted row by row in every budget. The 352-cycle
       budget still holds.
     - ``top-enc_throughput_all_ext`` measures cycles per block
     - yes, passes
   * - DR-33
     - The decode driver reads ``CONTROL``, the encode driver sets its
       enable, and the decode driver writes its old value back, so the
       encode ring stops with jobs posted.
     - Low
     - The encode enable and soft reset bits sit in ``ENC_CONTROL`` of
       their own.
     - ``top-enc_control_cross``
     - yes, passes
   * - DR-34
     - Cells 3 and 5 are enabled. A descriptor posted for cell 3 carries
       harq_cell 5 and the offset of one of cell 5's processes with
       harq_flush set. The check passes, and the HARQ unit overwrites cell
       5's header and soft data. With harq_flush 0, cell 5's stored values
       are combined into the job.
     - High
     - With one ring for every cell no hardware field binds a job to a
       cell, so the guarantee is narrowed: the cell field is trusted, and
       partitioning protects against wrong offsets, sizes and stale
       windows. The specification says so.
     - ``top-part_dr34_other_cell`` in both builds
     - yes, passes
   * - DR-35
     - Job J0 of cell 0 has passed its check and its writes are still to
       come. Software disables cell 0, sets window 1 over J0's buffer and
       enables it, because the overlap check looked only at enabled
       windows. A job of cell 1 then races J0 on the same addresses.
     - High
     - An enable is refused when its window overlaps any window that is
       enabled or has a nonzero count.
     - ``top-part_dr35_enable_overlap`` in both builds, ``unit-ym_part``,
       the partition proof ``ym_part`` (make formal) and the window model
       (make model)
     - yes, passes
   * - DR-36
     - An 8-block retransmission of cell 2 gets an error response on write
       2, so the later writes are skipped and the busy state ended with
       write 2's response while the stored-data reads of blocks 1 to 7
       still run. Software sees the count at 0, moves window 2 and enables
       window 5 over the old range, and the remaining reads fetch cell 5's
       buffers into cell 2's output.
     - High
     - The count is given back, and the busy state ends, only when the
       transport block has no read due or outstanding and every issued
       write has its response.
     - ``top-part_dr36_write_err`` (write 2 fails, writes answer far faster
       than reads, software waits for the count and moves the window) in
       both builds, ``unit-ym_harq``, the window model (make model)
     - yes, passes
   * - DR-37
     - A VALID header in the cell's own window matches the descriptor but
       has map bits 50 to 127 set for a BG2 Zc 384 block whose buffer ends
       at the window's end. The stored-column reads run up to 78 columns
       past the footprint, into the next window, and write 5 keeps the
       bits.
     - Medium
     - The HARQ unit masks every stored map to the graph's columns (0 to
       65 for BG1, 0 to 49 for BG2).
     - ``top-part_dr37_stray_map`` in both builds, ``unit-ym_harq``, the
       footprint check ``ym_harq_footprint`` (make formal)
     - yes, passes
   * - DR-38
     - With a 32-bit window size in 4 KB pages, window 0 at reset covers
       only the first 16 TB, so a cell-0 job at harq_addr 2^44, legal in
       earlier releases, would fail its check.
     - Medium
     - Each window has a 52-bit base page and an inclusive 52-bit limit
       page, and window 0 resets to the whole 64-bit space.
     - ``top-part_dr38_cell0_high`` and ``top-part_address_top`` in both
       builds
     - yes, passes
