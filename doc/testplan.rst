Test plan
=========

Yuma-LDPC is verified against the interface specification. A Python
bit-accurate model, written from the specification alone, supplies every
expected value: decoded bytes, completion entries, HARQ buffer contents and
register values. py3gpp's LDPC encoding, rate matching and rate recovery are
the independent implementation, and the model's rate recovery must match
py3gpp before any comparison with the RTL. The SystemVerilog testbench
drives ``ym_top`` through behavioral models of the demapper stream, host
memory and HARQ DRAM with random latency and backpressure, and checks every
byte the block writes. Tests run with assertions on, on fixed seeds, and
from a random initial state of every flop that reset does not reach.

The status column is filled in as tests land. A failing test stays in the
suite and in the known-issues list.

Model checks
------------

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``model_rate_recovery``
     - The model's rate matching and rate recovery equal py3gpp's for both
       graphs, every rv, every Qm, with and without limited-buffer rate
       matching, filler bits and E beyond Ncb.
     - planned
   * - ``model_encode``
     - Codewords from py3gpp's encoder pass every parity check of the model's
       base-graph tables at all 51 lifting sizes.
     - planned
   * - ``model_error_rate``
     - The model's block error rate is within 0.3 dB of a double-precision
       layered belief-propagation decoder at 10 percent, on AWGN, for BG1 at
       Zc 384 and BG2 at Zc 64.
     - planned

Unit tests
----------

Each unit test sits in ``dv/unit/<name>/`` and compares its unit against the
model's function for that step.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``ym_lib``
     - FIFO, skid buffer and RAM wrappers under random valid and ready,
       including full and empty, clear and simultaneous read and write.
     - planned
   * - ``ym_shift``
     - Rotation by every shift 0 to Zc - 1 for every legal Zc up to
       ``Z_MAX``, lanes at or above Zc zero, two-cycle latency, back-to-back
       inputs with changing Zc.
     - planned
   * - ``ym_layer``
     - The layer pipeline (schedule, shift, CNU, APP) on random channel
       columns for both graphs and both min-sum modes: APP values, c2v
       records, hard decisions and row parities after every layer equal the
       model, with the read-after-write scoreboard and bypass exercised by
       the generated order and by orders built to collide.
     - planned
   * - ``ym_derive``
     - Derivation of C, K', K, Zc, iLS, F, E per block, k0 for every rv and
       Ncb with and without limited-buffer rate matching over a sweep of A,
       G, Qm and Nl for both graphs, and every illegal-field condition.
     - planned
   * - ``ym_deinterleave``
     - Scaling and the segment order of the de-interleaver for Qm 1, 2, 4, 6
       and 8, E not a multiple of 64 Qm, E smaller than 64, several blocks
       per packet, with random stream gaps.
     - planned

Top-level directed tests
------------------------

Each test is a case file in ``dv/tests/cases/``, and every one also checks
the completion entries, HARQ buffers and the register values listed by the
model at its end.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``smoke``
     - One BG1 and one BG2 transport block end to end, HARQ off.
     - planned
   * - ``e_wrap_kernel``
     - E beyond Ncb so that rate recovery wraps into the kernel. kernel_final
       is 0 and no pre-iteration runs although ``pre_iter`` is 2.
     - planned
   * - ``lbrm_rv3``
     - Limited-buffer Ncb below N with rv3, and rv1 and rv2 on the same
       Ncb.
     - planned
   * - ``filler_last``
     - Filler bits in a transport block with C > 1, K' not a multiple of Zc,
       including the last block and its filler positions at +31.
     - planned
   * - ``zc_2``, ``zc_15``, ``zc_208``, ``zc_384``
     - The smallest lifting size, an odd one of set 7, a multi-word column
       with a partial last word, and the largest size, with both graphs
       where the size is legal.
     - planned
   * - ``ndi_pingpong``
     - A retransmission after an NDI toggle, with BG1 and BG2 transport
       blocks alternating through the ping-pong channel buffer.
     - planned
   * - ``qm_all``
     - Qm 1, 2, 4, 6 and 8 with Nl 1 to 4.
     - planned
   * - ``bg_both``
     - Both graphs, BG2 at every Kb (6, 8, 9 and 10).
     - planned
   * - ``rv_all``
     - rv 0 to 3 on the same transport block with HARQ combining, stored
       buffer the saturating sum of all transmissions.
     - planned
   * - ``minsum_modes``
     - Normalized and offset min-sum, ``ms_offset`` 0, 1 and 15.
     - planned
   * - ``early_term``
     - Early termination on and off on the same input, passing in the first
       iteration, in a middle iteration and in a pre-iteration.
     - planned
   * - ``max_iter``
     - A block that never passes runs exactly ``max_iter`` (1 and 63) plus
       its pre-iterations, and reports crc_ok 0 with its decoded bits.
     - planned
   * - ``ext_pruned``
     - Extension rows pruned (high code rate) and a later retransmission
       that activates more rows through the stored map.
     - planned
   * - ``ext_all_active``
     - Every extension row active at a low code rate over several
       iterations, both graphs.
     - planned
   * - ``error_free``
     - Error-free rv0 input with every channel magnitude above 2 and above
       ``ms_offset`` + 1 decodes in one iteration in both graphs and both
       modes.
     - planned
   * - ``back_to_back``
     - Multi-block transport blocks decoded back to back with no idle cycle
       between blocks or transport blocks.
     - planned
   * - ``compand``
     - Companded 5-bit HARQ storage, every level, combining across three
       transmissions, mixed with 8-bit jobs on other buffers.
     - planned
   * - ``dual_issue_equiv``
     - The same jobs in the default build and in a ``DUAL_ISSUE`` = 0 build
       give identical outputs.
     - planned
   * - ``preiter_no_early_term``
     - With early termination off, ``pre_iter`` 0 and 2 give identical
       results and iteration counts.
     - planned
   * - ``dr1_ndi_per_tb``
     - The DR-1 sequence: C = 8 with NDI 0, C = 2 with NDI 1, C = 8 with
       NDI 0 on one buffer.
     - planned
   * - ``dr2_header_race``
     - The DR-2 sequence: rv0 then rv2 back to back on one buffer, with the
       HARQ latency swept over 1, 20, 120 and 400 cycles.
     - planned
   * - ``dr3_srst_mid_packet``
     - A soft reset at beat 100 of a 300-beat packet, then new jobs. The cut
       packet is dropped to TLAST without counting in ``ERR_TAG``.
     - planned
   * - ``dr3_wrong_tag``
     - A packet with a wrong tag between two good ones. ``ERR_TAG`` and
       ``IRQ_STATUS.TAG_DROP`` report it, and both good jobs complete.
     - planned
   * - ``dr4_srst_writeback``
     - A soft reset during HARQ write-back, then resubmission. The header is
       UPDATING, the resubmission flushes and nothing is counted twice.
     - planned
   * - ``dr4_harq_write_err``
     - An error response on a HARQ data write, on the UPDATING header write
       and on a map write. harq_err is reported and the next use flushes.
     - planned
   * - ``harq_read_err``
     - An error response on the header read and on one beat of a
       stored-data burst. The whole burst counts as zero.
     - planned
   * - ``harq_flush_bit``
     - Review case DR-12: ``harq_flush`` on a buffer with a valid header and
       equal NDI discards the stored data.
     - planned
   * - ``harq_param_mismatch``
     - Review case DR-12: a stored bg2, Zc, C, A or compand differing from
       the descriptor's forces a flush, one run per field.
     - planned
   * - ``srst_harq_burst``
     - Review case DR-13: a soft reset while HARQ and output write bursts
       are in flight, with the channel buffer and write channels held back.
       The soft reset ends, and every issued burst completes.
     - planned
   * - ``srst_doorbell``
     - Review case DR-14: a ``DESC_PROD`` write during a soft reset is held
       off, lands on the cleared indices and fetches exactly the new entries.
     - planned
   * - ``illegal_desc``
     - Every illegal-field condition once, between legal jobs. Each gets a
       desc_err completion, its packet is dropped, ``ERR_DESC`` counts it,
       and the neighbours decode.
     - planned
   * - ``short_packet``, ``long_packet``
     - Packets one beat and many beats short or long, len_err, missing LLRs
       as zero, extra beats dropped, ``ERR_LENGTH``.
     - planned
   * - ``no_desc_waiting``
     - A packet that arrives before its descriptor is fetched waits with
       TREADY low.
     - planned
   * - ``desc_read_err``
     - An error response on a descriptor read halts the ring, earlier
       descriptors complete, and a soft reset restarts it.
     - planned
   * - ``host_write_err``
     - Error responses on an output write (out_err) and on a completion
       write (``STATUS.CMPL_WRITE_ERR``, ``IRQ_STATUS.CMPL_WRITE_ERR``,
       ``ERR_WRITE``).
     - planned
   * - ``cmpl_ring_full``
     - A completion ring of size 2 that software drains slowly. Completions
       wait, the stream backs up and nothing is lost.
     - planned
   * - ``ring_wrap``
     - Both rings wrap several times, descriptor ring of size 3.
     - planned
   * - ``four_kb``
     - Output and HARQ runs that cross 4 KB boundaries, bursts of 1 and 16
       beats, and the strobes of a last partial beat.
     - planned
   * - ``max_cb``
     - C = 152 with every per-block status byte.
     - planned
   * - ``zc_above_zmax``
     - In a ``Z_MAX`` = 96 build, a descriptor needing Zc 104 gets desc_err.
     - planned
   * - ``regs_access``
     - Reset values, read-only and unlisted offsets, ``BUILD``, W1C and WC
       behaviour, index writes not below the ring size ignored.
     - planned
   * - ``regs_collide``
     - A read and a write in the same cycle, a W1C in the cycle of a set, a
       counter write in the cycle of an increment, and ``o_irq`` following
       ``IRQ_STATUS`` and ``IRQ_ENABLE``.
     - planned
   * - ``doorbell_during_fetch``
     - ``DESC_PROD`` writes while descriptor reads are outstanding under long
       host latency. No entry is fetched twice or skipped.
     - planned
   * - ``hard_reset_traffic``
     - ``i_rst_n`` asserted in mid-traffic with the memory and stream models
       reset alongside. Every valid and ready output is low during reset, and
       new jobs then complete.
     - planned
   * - ``reset_first_cycle``
     - A register access, a stream beat and memory responses in the first
       cycle after the hard reset ends and after a soft reset ends.
     - planned
   * - ``srst_idle``
     - A soft reset with nothing in flight, and the state it keeps
       (``ENABLE``, bases, sizes, ``IRQ_ENABLE``, ``IRQ_STATUS``, counters).
     - planned

Performance runs
----------------

``make perf`` runs these cases and reports cycles against the targets of the
specification. A missed target is a failure.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``perf_throughput``
     - BG1, Zc 384, E 9600, Qm 8, rv0 new data, 6 fixed iterations,
       back-to-back 8-block transport blocks, 120-cycle memory latency. At
       most 704 cycles per block. Also reports the HARQ streaming rate.
     - planned
   * - ``perf_all_ext``
     - BG1 with every extension row active in a ``DUAL_ISSUE`` = 0 build. At
       most 1.1 times the circulants issued plus 8 cycles per iteration.
     - planned

Random tests
------------

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Test
     - What it checks
     - Status
   * - ``rand_jobs``
     - Random legal descriptors (graph, A, G, Qm, Nl, rv, lbrm, scale,
       min-sum mode, iterations, early termination) with random latency,
       backpressure and stream gaps, on fixed seeds.
     - planned
   * - ``rand_harq``
     - Random sequences of first transmissions and retransmissions over a few
       shared HARQ buffers, with NDI toggles, flushes and both storage
       formats.
     - planned
   * - ``rand_faults``
     - Random error responses, wrong tags, short and long packets and soft
       resets among legal jobs. Every job completes as the model says or, if
       in flight at a soft reset, not at all.
     - planned

Cover points
------------

The coverage run measures these, besides 90 percent of lines and branches.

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

``make formal`` proves these at ``Z_MAX`` = 16. Each is also a concurrent
assertion in the RTL, run in every simulation. A bounded proof states its
depth in the results.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Property
     - What it proves
     - Status
   * - ``shift_rotation``
     - The shift network equals rotation modulo Zc for every legal Zc up to
       16 and every shift.
     - planned
   * - ``app_no_raw``
     - No APP column is read while the previous layer's write to it is
       pending.
     - planned
   * - ``desc_once_in_order``
     - Every accepted descriptor completes exactly once and in order.
     - planned
   * - ``harq_bursts``
     - The HARQ master never has more than 8 read or 8 write bursts
       outstanding and posts no completion before its write responses.
     - planned
   * - ``block_bound``
     - A block ends within ``pre_iter`` + ``max_iter`` iterations.
     - planned

Protocol models
---------------

``make model`` runs two small Murphi models outside CI. Each counterexample
they find becomes a directed test.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Model
     - What it checks
     - Status
   * - ``harq_protocol``
     - Message level, two descriptors on one HARQ buffer with soft reset and
       error responses: the header state, the busy rule, no double counting
       and no deadlock.
     - planned
   * - ``harq_pipeline``
     - The HARQ unit's read-combine-write pipeline cycle by cycle, with its
       tables and the stated stalls: ordering of header and data writes,
       8-burst limits, no lost or duplicated beat.
     - planned

Mutation testing
----------------

Thirty one-line faults are drawn once with ``shuf`` across the units, half of
them in control logic, each with a fault taken from a fixed list of
operators. The mutant table records the old text, the new text and the test
expected to catch each fault, and is committed before any run. Each mutant is
applied to a copy of the RTL and run against its test. A survivor gets a new
test or is shown equivalent, and at most two are waived with a reason. A
unit's mutants join CI when its own tests first pass.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Run
     - What it checks
     - Status
   * - ``mutants``
     - Every mutant in the table is caught by its test, is equivalent, or is
       one of at most two waived.
     - planned
