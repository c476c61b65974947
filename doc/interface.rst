Yuma-LDPC interface specification
=================================

Yuma-LDPC decodes 5G NR uplink shared-channel transport blocks. You place
64-byte descriptors in a ring in host memory and write the ring's producer
index. The demapper sends the LLRs of each transport block as one
AXI4-Stream packet tagged with the descriptor's tag. For every code block
the subsystem recovers the circular buffer, combines it with the stored
HARQ soft buffer, decodes it with a layered min-sum decoder and checks its
CRC. It then writes the decoded transport block and a 256-byte completion
entry to host memory, advances the completion producer index and raises
its interrupt.

In the downlink direction the block encodes transport blocks. You place
64-byte encode descriptors in a ring of their own. For each, the block reads
the transport block from host memory, attaches its CRC, segments it,
LDPC-encodes every code block, rate-matches and interleaves it, and writes
the G output bits and a 64-byte completion entry to host memory. The two
directions have separate rings, registers, interrupt causes and soft
resets, and share only the register slave, the host master and the
interrupt line, so neither waits for the other.

The subsystem runs on one clock (``i_clk``, 333 MHz) with one synchronous
active-low reset (``i_rst_n``). The algorithms follow 3GPP TS 38.212. Where
this document states a rule that TS 38.212 also states, this document
decides. Constant names (``REG_*``, ``IRQ_*``, ``CST_*``, ``ECST_*``, ``HARQ_*``) are
those of the package ``ym_pkg``, and the register header for software is
``sw/ym_regs.h``.

Normal operation
----------------

To start the block after reset:

1. Program the descriptor ring (``DESC_BASE_LO``, ``DESC_BASE_HI``,
   ``DESC_SIZE``) and the completion ring (``CMPL_BASE_LO``,
   ``CMPL_BASE_HI``, ``CMPL_SIZE``).
2. Set the interrupt causes you want in ``IRQ_ENABLE``.
3. Set ``CONTROL.ENABLE``.

For every transport block, write its descriptor at ring entry
``DESC_PROD`` and then write ``DESC_PROD`` with the next index. The block
fetches the descriptor, checks and derives its parameters, and waits for
the LLR packet whose tag equals the descriptor's tag. When the completion
producer index ``CMPL_PROD`` passes an entry, that entry and the decoded
output of its transport block are in host memory. Read the entry, then
advance ``CMPL_CONS`` to free its slot. Completions are written in
descriptor order, and every accepted descriptor gets exactly one completion
unless a reset intervenes.

To start the encode direction, program the encode descriptor ring
(``ENC_DESC_BASE_LO``, ``ENC_DESC_BASE_HI``, ``ENC_DESC_SIZE``) and the
encode completion ring (``ENC_CMPL_BASE_LO``, ``ENC_CMPL_BASE_HI``,
``ENC_CMPL_SIZE``), set the encode interrupt causes you want in
``IRQ_ENABLE``, and set ``ENC_CONTROL.ENABLE``. Post encode descriptors
with ``ENC_DESC_PROD`` and free completion entries with ``ENC_CMPL_CONS``,
as for decoding (see Downlink encoding).

Build parameters
----------------

=================  ========  ==================================================
Parameter          Default   Meaning
=================  ========  ==================================================
``Z_MAX``          384       Largest lifting size served. 96 is used for
                             layout and 16 for formal proofs. A descriptor
                             whose Zc exceeds ``Z_MAX`` is illegal.
``DUAL_ISSUE``     1         Issue two extension rows that share no column in
                             one cycle. Results do not depend on it.
``HARQ_COMPAND``   1         Support the companded 5-bit HARQ format. With 0 a
                             descriptor with ``compand`` set is illegal.
``DEC_CORES``      2         Number of decoder cores, 1 or 2. Results do not
                             depend on it.
``HARQ_CELLS``     8         Number of HARQ windows, 1 to 16 (see HARQ
                             partitioning).
=================  ========  ==================================================

The all-out build sets ``DEC_CORES`` to 1 and ``DUAL_ISSUE`` and
``HARQ_COMPAND`` to 0, and keeps ``HARQ_CELLS`` at 8. The ``BUILD`` register
reports the five values.

Ports of ym_top
---------------

Every port is synchronous to ``i_clk``. AXI signals follow AMBA AXI4 and
AXI4-Lite, and a transfer happens in a cycle in which valid and ready are
both high.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  =====  =====  ==================================================
Port           Dir    Width  Description
=============  =====  =====  ==================================================
``i_clk``      in     1      Clock, 333 MHz.
``i_rst_n``    in     1      Synchronous reset, active low.
``o_irq``      out    1      Level interrupt, active high.
=============  =====  =====  ==================================================

Register slave (AXI4-Lite)
~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  =====  =====  ========================================
Port                       Dir    Width  Description
=========================  =====  =====  ========================================
``i_s_axil_awvalid``       in     1      Write address valid.
``o_s_axil_awready``       out    1      Write address ready.
``i_s_axil_awaddr``        in     12     Write byte address. Bits 1:0 are ignored.
``i_s_axil_wvalid``        in     1      Write data valid.
``o_s_axil_wready``        out    1      Write data ready.
``i_s_axil_wdata``         in     32     Write data.
``i_s_axil_wstrb``         in     4      Write strobes. Only the strobed bytes
                                         are written (see Registers).
``o_s_axil_bvalid``        out    1      Write response valid.
``i_s_axil_bready``        in     1      Write response ready.
``o_s_axil_bresp``         out    2      OKAY, or SLVERR for a refused
                                         HARQ window write.
``i_s_axil_arvalid``       in     1      Read address valid.
``o_s_axil_arready``       out    1      Read address ready.
``i_s_axil_araddr``        in     12     Read byte address. Bits 1:0 are ignored.
``o_s_axil_rvalid``        out    1      Read data valid.
``i_s_axil_rready``        in     1      Read data ready.
``o_s_axil_rdata``         out    32     Read data.
``o_s_axil_rresp``         out    2      Always OKAY.
=========================  =====  =====  ========================================

Host master (AXI4, 512-bit)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

This port reads descriptors and transport-block payloads, and writes
decoded output, soft output, encoded output and completion entries.

=============================  =====  =====  ====================================
Port                           Dir    Width  Description
=============================  =====  =====  ====================================
``o_m_axi_host_awvalid``       out    1      Write address valid.
``i_m_axi_host_awready``       in     1      Write address ready.
``o_m_axi_host_awid``          out    4      Write ID of the source (see Bus rules).
``o_m_axi_host_awaddr``        out    64     Byte address, 64-byte aligned.
``o_m_axi_host_awlen``         out    8      Beats minus one, at most 15.
``o_m_axi_host_awsize``        out    3      Always 6 (64 bytes).
``o_m_axi_host_awburst``       out    2      Always INCR.
``o_m_axi_host_awcache``       out    4      Always 4'b0011.
``o_m_axi_host_awprot``        out    3      Always 3'b000.
``o_m_axi_host_wvalid``        out    1      Write data valid.
``i_m_axi_host_wready``        in     1      Write data ready.
``o_m_axi_host_wdata``         out    512    Write data, byte b in bits 8b+7:8b.
``o_m_axi_host_wstrb``         out    64     Byte strobes.
``o_m_axi_host_wlast``         out    1      Last beat of a burst.
``i_m_axi_host_bvalid``        in     1      Write response valid.
``o_m_axi_host_bready``        out    1      Write response ready.
``i_m_axi_host_bid``           in     4      Response ID.
``i_m_axi_host_bresp``         in     2      OKAY, or an error (any other value).
``o_m_axi_host_arvalid``       out    1      Read address valid.
``i_m_axi_host_arready``       in     1      Read address ready.
``o_m_axi_host_arid``          out    4      Read ID of the source (see Bus rules).
``o_m_axi_host_araddr``        out    64     Byte address, 64-byte aligned.
``o_m_axi_host_arlen``         out    8      0 for a descriptor read, 0 to 15 for a
                                             payload read.
``o_m_axi_host_arsize``        out    3      Always 6.
``o_m_axi_host_arburst``       out    2      Always INCR.
``o_m_axi_host_arcache``       out    4      Always 4'b0011.
``o_m_axi_host_arprot``        out    3      Always 3'b000.
``i_m_axi_host_rvalid``        in     1      Read data valid.
``o_m_axi_host_rready``        out    1      Read data ready.
``i_m_axi_host_rid``           in     4      Read ID.
``i_m_axi_host_rdata``         in     512    Read data.
``i_m_axi_host_rresp``         in     2      OKAY, or an error.
``i_m_axi_host_rlast``         in     1      Last beat.
=============================  =====  =====  ====================================

HARQ master (AXI4, 512-bit)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

This port reads and writes HARQ buffers. Its signals are those of the host
master with ``harq`` in place of ``host``, with these differences: every
ARID and AWID is 0, and ARLEN and AWLEN range from 0 to 15.

LLR stream (AXI4-Stream)
~~~~~~~~~~~~~~~~~~~~~~~~

===========================  =====  =====  ======================================
Port                         Dir    Width  Description
===========================  =====  =====  ======================================
``i_s_axis_llr_tvalid``      in     1      Beat valid.
``o_s_axis_llr_tready``      out    1      Beat ready.
``i_s_axis_llr_tdata``       in     512    64 signed 8-bit LLRs, LLR l in bits
                                           8l+7:8l.
``i_s_axis_llr_tuser``       in     16     Job tag, read on the first beat of a
                                           packet.
``i_s_axis_llr_tlast``       in     1      Last beat of a packet.
===========================  =====  =====  ======================================

Bus rules
---------

Every burst on either master is INCR with 64-byte beats. A run of
consecutive beats is cut into bursts at every 1 KB address boundary (every
sixteenth beat address) and at the end of the run. A burst therefore holds
at most 16 beats and never crosses a 1 KB boundary, so it never crosses a
4 KB boundary either. For example, a 40-beat run that starts 0x200 bytes
past a 1 KB boundary goes out as bursts of 8, 16 and 16 beats.

Write data follows the order of the write addresses. A unit issues a write
address only when it holds every data beat of that burst in its own write
buffer, and it never presents write data of a burst before that burst's
address. A started write burst therefore completes even while the rest of
the pipeline is stalled or quiesced.

The HARQ master keeps at most 8 read bursts and 8 write bursts outstanding,
and issues a read only when its read data buffer has room for the whole
burst.

The host master carries the traffic of both directions. Each source has
an ID of its own:

====  =====  ===================================  ===============  ===============
ID    Chan   Source                               Beats per burst  Outstanding
====  =====  ===================================  ===============  ===============
0     read   Decode descriptors                   1                at most 4
4     read   Encode descriptors                   1                at most 4
5     read   Transport-block payload (encoding)   1 to 16          at most 4
1     write  Decoded output                       1 to 16          at most 8
2     write  Decode completions                   4                at most 4
3     write  Soft output                          1 to 16          at most 8
6     write  Encoded output                       1 to 16          at most 8
7     write  Encode completions                   1                at most 4
====  =====  ===================================  ===============  ===============

Reads and writes are each arbitrated a whole burst at a time, round robin
among the sources with a request. A read address that the memory has not
yet accepted stays on the bus unchanged until it is accepted. When a single
source requests, the arbitration adds no cycle, so a decode-only workload
sees the read timing of a block without the encoder. Write responses are
matched by BID and read data by RID. The memory may return responses and
read data of different IDs in any order, and may interleave the read beats
of different IDs. Responses and read data of one ID return in request
order, as AXI4 requires. A source issues a read only when it has room for
every beat of it, so read data never waits for a stalled source. Read data
with an ID that the block did not issue is accepted and dropped.

The order between the two directions is free. When encode and decode
requests meet on the host master either may go first, and no job's result
depends on it. Within each direction the order is fixed as that
direction's sections state, for example descriptor reads in ring order and
completions in descriptor order, each after the responses of its job's
writes.

Registers
---------

The register file is at byte offsets 0x000 to 0xFFF of the AXI4-Lite slave.
Every register is 32 bits wide. Address bits 1:0 are ignored, so any byte
offset within a register selects the whole register. Reads of unlisted
offsets return 0, and writes to them or to read-only registers are ignored.
Every read response is OKAY. Every write response is OKAY, except that a
write of a HARQ window register that the partition unit refuses gets SLVERR
(see HARQ partitioning). The slave gives no other response.

=========  =======================  ======  ============  =============================
Offset     Name                     Access  Reset         Description
=========  =======================  ======  ============  =============================
0x000      ``ID``                   RO      0x594D4C44    Block identifier ("YMLD").
0x004      ``VERSION``              RO      0x00010005    Major 1 in bits 31:16, minor
                                                          5 in bits 15:0.
0x008      ``BUILD``                RO      build         Build parameters.
0x010      ``CONTROL``              RW      0             Decode enable and soft reset.
0x014      ``STATUS``               RO      0             Activity and sticky errors of
                                                          both directions.
0x020      ``DESC_BASE_LO``         RW      0             Descriptor ring base, bits
                                                          31:6 (bits 5:0 read 0).
0x024      ``DESC_BASE_HI``         RW      0             Descriptor ring base, bits
                                                          63:32.
0x028      ``DESC_SIZE``            RW      1             Descriptor ring entries.
0x02C      ``DESC_PROD``            RW      0             Descriptor producer index.
0x030      ``DESC_CONS``            RO      0             Descriptor fetch index.
0x040      ``CMPL_BASE_LO``         RW      0             Completion ring base, bits
                                                          31:8 (bits 7:0 read 0).
0x044      ``CMPL_BASE_HI``         RW      0             Completion ring base, bits
                                                          63:32.
0x048      ``CMPL_SIZE``            RW      1             Completion ring entries.
0x04C      ``CMPL_PROD``            RO      0             Completion producer index.
0x050      ``CMPL_CONS``            RW      0             Completion consumer index.
0x060      ``IRQ_STATUS``           W1C     0             Interrupt causes.
0x064      ``IRQ_ENABLE``           RW      0             Interrupt cause enables.
0x070      ``ERR_TAG``              WC      0             Packets dropped for a wrong
                                                          tag.
0x074      ``ERR_DESC``             WC      0             Completions with desc_err.
0x078      ``ERR_LENGTH``           WC      0             Completions with len_err.
0x07C      ``ERR_HARQ``             WC      0             Completions with harq_err.
0x080      ``ERR_WRITE``            WC      0             Host write errors.
0x084      ``ERR_HARQ_ACC``         WC      0             Completions with
                                                          harq_acc_err.
0x090      ``PERF_BLOCKS``          WC      0             Code blocks decoded.
0x094      ``PERF_ITERS``           WC      0             Iterations run.
0x098      ``PERF_BUSY``            WC      0             Cycles with ``STATUS.BUSY``.
0x0A0      ``PERF_CORE_BLOCKS0``    WC      0             Code blocks decoded by core 0.
0x0A4      ``PERF_CORE_BLOCKS1``    WC      0             Code blocks decoded by core 1.
                                                          Reads 0 with one core.
0x0B0      ``TIME``                 RW      0             Free-running cycle counter.
0x0B4      ``BUDGET_RESERVE``       RW      0             Cycles kept for each waiting
                                                          code block of a slot.
0x0B8      ``PERF_BUDGET_STOPS``    WC      0             Code blocks stopped by the
                                                          iteration budget.
0x0BC      ``ERR_DEADLINE``         WC      0             Completions with
                                                          deadline_miss.
0x0C0      ``ITER_CYCLES0``         RO      0             Length of the last full
                                                          iteration of core 0.
0x0C4      ``ITER_CYCLES1``         RO      0             Same for core 1. Reads 0
                                                          with one core.
0x0C8      ``PERF_SOFT_BLOCKS``     WC      0             Code blocks whose soft
                                                          output was read out.
0x100      ``ENC_CONTROL``          RW      0             Encode enable and soft reset.
0x120      ``ENC_DESC_BASE_LO``     RW      0             Encode descriptor ring base,
                                                          bits 31:6 (bits 5:0 read 0).
0x124      ``ENC_DESC_BASE_HI``     RW      0             Encode descriptor ring base,
                                                          bits 63:32.
0x128      ``ENC_DESC_SIZE``        RW      1             Encode descriptor ring
                                                          entries.
0x12C      ``ENC_DESC_PROD``        RW      0             Encode descriptor producer
                                                          index.
0x130      ``ENC_DESC_CONS``        RO      0             Encode descriptor fetch index.
0x140      ``ENC_CMPL_BASE_LO``     RW      0             Encode completion ring base,
                                                          bits 31:6 (bits 5:0 read 0).
0x144      ``ENC_CMPL_BASE_HI``     RW      0             Encode completion ring base,
                                                          bits 63:32.
0x148      ``ENC_CMPL_SIZE``        RW      1             Encode completion ring
                                                          entries.
0x14C      ``ENC_CMPL_PROD``        RO      0             Encode completion producer
                                                          index.
0x150      ``ENC_CMPL_CONS``        RW      0             Encode completion consumer
                                                          index.
0x174      ``ENC_ERR_DESC``         WC      0             Encode completions with
                                                          desc_err.
0x178      ``ENC_ERR_READ``         WC      0             Encode completions with
                                                          read_err.
0x180      ``ENC_ERR_WRITE``        WC      0             Host write errors of the
                                                          encode direction.
0x190      ``ENC_PERF_BLOCKS``      WC      0             Code blocks encoded.
0x200+16n  ``HARQ_BASE_LO(n)``      RW      0             Base page of window n, bits
                                                          31:0.
0x204+16n  ``HARQ_BASE_HI(n)``      RW      0             Base page of window n, bits
                                                          51:32 in bits 19:0.
0x208+16n  ``HARQ_LIMIT_LO(n)``     RW      see fields    Limit page of window n,
                                                          bits 31:0.
0x20C+16n  ``HARQ_LIMIT_HI(n)``     RW      see fields    Limit page of window n,
                                                          bits 51:32 in bits 19:0.
0x300+4n   ``HARQ_CTRL(n)``         RW      see fields    Enable and in-flight count
                                                          of cell n.
=========  =======================  ======  ============  =============================

Registers without the ``ENC_`` prefix that belong to one direction (the
rings, ``CONTROL`` and the counters ``ERR_*`` and ``PERF_*``) are those of
the decode direction. ``IRQ_STATUS``, ``IRQ_ENABLE``, ``TIME`` and
``BUDGET_RESERVE`` are shared. The HARQ window registers (n from 0 to
``HARQ_CELLS`` - 1) belong to the decode direction. Those of cells n at or
above ``HARQ_CELLS`` read 0 and ignore writes, with an OKAY response.

RO registers ignore writes. A write with some strobes low changes only the
bytes whose strobe is set. The register takes the written bytes merged with
its old bytes, and the range checks of the ring sizes and of the
producer and consumer indices you write apply to that merged value. A W1C
or W1S bit therefore acts only when the strobe of its byte is set. W1C bits
are cleared by writing 1 and keep their value for a written 0. A WC register
is cleared to 0 by any write, whatever the data and the strobes. Every
counter is 32 bits wide and wraps from 0xFFFFFFFF to 0. Unlisted bits read
0 and ignore writes.

Register fields
~~~~~~~~~~~~~~~

====================  =======  ======================  ======  ===========================
Register              Bits     Field                   Access  Description
====================  =======  ======================  ======  ===========================
``BUILD``             9:0      ``Z_MAX``               RO      Value of ``Z_MAX``.
``BUILD``             16       ``DUAL_ISSUE``          RO      Value of ``DUAL_ISSUE``.
``BUILD``             17       ``HARQ_COMPAND``        RO      Value of ``HARQ_COMPAND``.
``BUILD``             21:20    ``DEC_CORES``           RO      Value of ``DEC_CORES``.
``BUILD``             27:24    ``HARQ_CELLS``          RO      Value of ``HARQ_CELLS``.
``CONTROL``           0        ``ENABLE``              RW      Decode descriptor fetch is
                                                               allowed.
``CONTROL``           1        ``SOFT_RESET``          W1S     Writing 1 starts a soft
                                                               reset of the decode
                                                               direction. Reads 1 until it
                                                               has ended, then clears
                                                               itself.
``STATUS``            0        ``BUSY``                RO      Decode descriptors wait in
                                                               the ring while
                                                               ``CONTROL.ENABLE`` is set
                                                               and the ring is not halted,
                                                               a decode descriptor read is
                                                               outstanding, a fetched
                                                               decode descriptor has no
                                                               posted completion yet, or a
                                                               burst of the decode
                                                               direction is outstanding on
                                                               either master.
``STATUS``            1        ``SRST``                RO      A decode soft reset is in
                                                               progress (same as
                                                               ``CONTROL.SOFT_RESET``).
``STATUS``            2        ``RING_HALTED``         RO      Decode descriptor fetch
                                                               stopped on a read error.
                                                               Cleared by a decode soft
                                                               reset.
``STATUS``            3        ``CMPL_WRITE_ERR``      RO      A decode completion write
                                                               had an error response.
                                                               Sticky, cleared by a decode
                                                               soft reset or a hard reset.
``STATUS``            4        ``ENC_BUSY``            RO      Encode descriptors wait in
                                                               the ring while
                                                               ``ENC_CONTROL.ENABLE`` is
                                                               set and the ring is not
                                                               halted, an encode read or
                                                               write burst is outstanding,
                                                               or a fetched encode
                                                               descriptor has no posted
                                                               completion yet.
``STATUS``            5        ``ENC_SRST``            RO      An encode soft reset is in
                                                               progress (same as
                                                               ``ENC_CONTROL.SOFT_RESET``).
``STATUS``            6        ``ENC_RING_HALTED``     RO      Encode descriptor fetch
                                                               stopped on a read error.
                                                               Cleared by an encode soft
                                                               reset.
``STATUS``            7        ``ENC_CMPL_WRITE_ERR``  RO      An encode completion write
                                                               had an error response.
                                                               Sticky, cleared by an
                                                               encode soft reset or a hard
                                                               reset.
``ENC_CONTROL``       0        ``ENABLE``              RW      Encode descriptor fetch is
                                                               allowed.
``ENC_CONTROL``       1        ``SOFT_RESET``          W1S     Writing 1 starts a soft
                                                               reset of the encode
                                                               direction. Reads 1 until it
                                                               has ended, then clears
                                                               itself.
``DESC_SIZE``         16:0     ``SIZE``                RW      Entries, 1 to 65536. A
                                                               write of 0 or of a value
                                                               above 65536 is ignored.
``CMPL_SIZE``         16:0     ``SIZE``                RW      As ``DESC_SIZE``.
``DESC_PROD``         15:0     ``INDEX``               RW      Next entry software will
                                                               fill.
``DESC_CONS``         15:0     ``INDEX``               RO      Next entry to fetch.
``CMPL_PROD``         15:0     ``INDEX``               RO      Next entry to be written.
``CMPL_CONS``         15:0     ``INDEX``               RW      Next entry software will
                                                               read.
``ENC_DESC_SIZE``     16:0     ``SIZE``                RW      As ``DESC_SIZE``.
``ENC_CMPL_SIZE``     16:0     ``SIZE``                RW      As ``DESC_SIZE``.
``ENC_DESC_PROD``     15:0     ``INDEX``               RW      Next encode entry software
                                                               will fill.
``ENC_DESC_CONS``     15:0     ``INDEX``               RO      Next encode entry to fetch.
``ENC_CMPL_PROD``     15:0     ``INDEX``               RO      Next encode completion
                                                               entry to be written.
``ENC_CMPL_CONS``     15:0     ``INDEX``               RW      Next encode completion
                                                               entry software will read.
``IRQ_STATUS``        0        ``CMPL``                W1C     ``CMPL_PROD`` advanced.
``IRQ_STATUS``        1        ``TAG_DROP``            W1C     A packet was dropped for a
                                                               wrong tag.
``IRQ_STATUS``        2        ``RING_HALT``           W1C     Descriptor fetch halted on
                                                               a read error.
``IRQ_STATUS``        3        ``CMPL_WRITE_ERR``      W1C     A completion write had an
                                                               error response.
``IRQ_STATUS``        4        ``DEADLINE``            W1C     ``CMPL_PROD`` advanced past
                                                               a completion with
                                                               deadline_miss.
``IRQ_STATUS``        5        ``ENC_CMPL``            W1C     ``ENC_CMPL_PROD`` advanced.
``IRQ_STATUS``        6        ``ENC_RING_HALT``       W1C     Encode descriptor fetch
                                                               halted on a read error.
``IRQ_STATUS``        7        ``ENC_CMPL_WRITE_ERR``  W1C     An encode completion write
                                                               had an error response.
``IRQ_STATUS``        8        ``HARQ_ACC``            W1C     ``CMPL_PROD`` advanced past
                                                               a completion with
                                                               harq_acc_err.
``IRQ_ENABLE``        8:0      ``ENABLE``              RW      One enable per cause, same
                                                               bit positions.
``TIME``              31:0     ``TIME``                RW      Increments by one in every
                                                               cycle and wraps from
                                                               0xFFFFFFFF to 0. A write
                                                               loads the merged value,
                                                               which the next cycle
                                                               reads; the count goes on
                                                               from it. Reset only by
                                                               ``i_rst_n``.
``BUDGET_RESERVE``    15:0     ``CYCLES``              RW      See Iteration budget.
``ITER_CYCLES0``      15:0     ``CYCLES``              RO      Cycles from the first issue
                                                               of the core's most recent
                                                               full iteration that was
                                                               followed by another
                                                               iteration of the same block
                                                               to the first issue of that
                                                               next iteration, saturating
                                                               at 0xFFFF. Status only,
                                                               never used by the budget.
                                                               Kept by a soft reset.
``HARQ_BASE_HI(n)``   19:0     ``PAGE``                RW      Bits 51:32 of the base
                                                               page. Bits 31:20 read 0.
``HARQ_LIMIT_LO(n)``  31:0     ``PAGE``                RW      Bits 31:0 of the inclusive
                                                               limit page. Resets to
                                                               0xFFFFFFFF for window 0 and
                                                               to 0 for the others.
``HARQ_LIMIT_HI(n)``  19:0     ``PAGE``                RW      Bits 51:32 of the limit
                                                               page. Resets to 0xFFFFF for
                                                               window 0 and to 0 for the
                                                               others. Bits 31:20 read 0.
``HARQ_CTRL(n)``      0        ``ENABLE``              RW      Checks against window n can
                                                               pass. Resets to 1 for
                                                               window 0 and to 0 for the
                                                               others.
``HARQ_CTRL(n)``      15:8     ``COUNT``               RO      Jobs of cell n that passed
                                                               their check and still have
                                                               HARQ traffic.
====================  =======  ======================  ======  ===========================

A write of a producer or consumer index (``DESC_PROD``, ``CMPL_CONS``,
``ENC_DESC_PROD``, ``ENC_CMPL_CONS``) with a value not below its ring's
size is ignored, and so is one made while its direction's soft reset is in
progress (see Soft reset). Program a ring's base and size before you set
the enable of its direction or after that direction's soft reset, while
the direction's busy bit (``STATUS.BUSY`` or ``STATUS.ENC_BUSY``) is 0. A
change at any other time is not supported. The decode descriptor ring base
and both encode ring bases must be 64-byte aligned and the decode
completion ring base 256-byte aligned, which the read-only low bits
enforce.

``o_irq`` is the OR of the bits of ``IRQ_STATUS AND IRQ_ENABLE``, taken
from the register outputs, so it rises in the cycle after the event that
sets a cause and falls in the cycle after the write that clears the cause
or its enable. Because a soft reset keeps ``IRQ_STATUS``, ``o_irq`` stays
high through a soft reset while an enabled cause is pending.

Counter events
~~~~~~~~~~~~~~

======================  =====================================================================
Counter                 Increments by one
======================  =====================================================================
``ERR_TAG``             when the first beat of a packet is dropped for a tag mismatch
``ERR_DESC``            when ``CMPL_PROD`` advances past a completion with desc_err
``ERR_LENGTH``          when ``CMPL_PROD`` advances past a completion with len_err
``ERR_HARQ``            when ``CMPL_PROD`` advances past a completion with harq_err
``ERR_WRITE``           when ``CMPL_PROD`` advances past a completion with out_err or
                        soft_err or past one whose own write had an error response, by two
                        when both hold
``ERR_HARQ_ACC``        when ``CMPL_PROD`` advances past a completion with harq_acc_err
``PERF_BLOCKS``         when the per-block status of a code block reaches the completion
                        logic
``PERF_ITERS``          as each iteration or pre-iteration of a code block ends, by two when
                        both cores end one in the same cycle
``PERF_CORE_BLOCKS0``   when core 0 hands the result of a code block to the output unit
``PERF_CORE_BLOCKS1``   when core 1 hands the result of a code block to the output unit
``PERF_BUSY``           in every cycle with ``STATUS.BUSY`` set
``PERF_BUDGET_STOPS``   when the per-block status of a code block with its budget-stop bit set
                        reaches the completion logic
``ERR_DEADLINE``        when ``CMPL_PROD`` advances past a completion with deadline_miss
``PERF_SOFT_BLOCKS``    when the export unit has read the last soft value of a code block
                        out of its buffer
``ENC_ERR_DESC``        when ``ENC_CMPL_PROD`` advances past a completion with desc_err
``ENC_ERR_READ``        when ``ENC_CMPL_PROD`` advances past a completion with read_err
``ENC_ERR_WRITE``       when ``ENC_CMPL_PROD`` advances past a completion with out_err or past
                        one whose own write had an error response, by two when both hold
``ENC_PERF_BLOCKS``     when the rate matcher has read the last segment of a code block
======================  =====================================================================

``ERR_WRITE`` and ``ENC_ERR_WRITE`` count a transport block once however
many of its output bursts failed, and count the completion write
separately. A descriptor
read error (a ring halt) counts in no counter. Concurrent requests gives
the outcome of a counter write in the cycle of an event.

Rings
-----

Descriptor ``i`` is at ``DESC_BASE + 64 i``. While ``CONTROL.ENABLE`` is 1,
no decode soft reset is in progress, the ring is not halted and ``DESC_CONS``
differs from ``DESC_PROD``, the block reads entry ``DESC_CONS`` with a
single-beat read. Several reads may be outstanding, and they are issued in
ring order. ``DESC_CONS`` advances, wrapping from size - 1 to 0, when the
entry's read data has arrived with an OKAY response. An error response
halts the ring instead (see Errors). Entries from ``DESC_CONS`` up to
``DESC_PROD`` belong to the block, and you must not rewrite one before
``DESC_CONS`` has passed it. You only ever advance ``DESC_PROD``. A ring of size n holds at most n - 1 pending descriptors.

Completion ``i`` is at ``CMPL_BASE + 256 i`` and is written as one 4-beat
burst with every strobe set. The completion ring is full when
(``CMPL_PROD`` + 1) mod ``CMPL_SIZE`` = ``CMPL_CONS``. A completion is
written only when the ring is not full and only after every output write
and every HARQ write of its transport block has its response. It is also
written only after the TLAST of the transport block's packet has been
accepted. This holds even when every code block has already been decoded,
for example when the last block passes in a pre-iteration while the rest of
its packet is still arriving, and after a long packet whose tail is
dropped.
``CMPL_PROD`` advances after the completion write's own response, and
``IRQ_STATUS.CMPL`` is set in the same cycle.

The encode rings work in the same way with the ``ENC_`` registers.
Encode descriptor ``i`` is at ``ENC_DESC_BASE + 64 i`` and is fetched
while ``ENC_CONTROL.ENABLE`` is 1, no encode soft reset is in progress,
the encode ring is not halted and ``ENC_DESC_CONS`` differs from
``ENC_DESC_PROD``. Encode completion ``i`` is at ``ENC_CMPL_BASE + 64 i``
and is one beat (see Encode completion entry). The encode completion ring
is full when (``ENC_CMPL_PROD`` + 1) mod ``ENC_CMPL_SIZE`` =
``ENC_CMPL_CONS``. An encode completion is written in encode descriptor
order, only when its ring is not full, and only after every output write
of its job has its response and every payload read of its job has
returned its data. ``ENC_CMPL_PROD`` advances after the completion
write's own response, and ``IRQ_STATUS.ENC_CMPL`` is set in the same
cycle. The rings of one direction never wait for those of the other.

Descriptor
----------

A descriptor is 64 bytes with little-endian fields.

=========  ======  ======================  =============================================
Byte       Bits    Field                   Meaning
=========  ======  ======================  =============================================
0-1        15:0    ``tag``                 Must equal TUSER of the LLR packet.
2          0       ``bg2``                 0 for base graph 1, 1 for base graph 2.
2          1       ``ndi``                 New-data indicator.
2          2       ``harq_flush``          The stored buffer counts as empty. Set it for
                                           every first transmission.
2          3       ``harq_en``             0 means no HARQ traffic for this job.
2          4       ``compand``             5-bit HARQ storage. Legal only when
                                           ``HARQ_COMPAND`` is 1.
2          5       ``early_term``          Early termination.
2          6       ``offset_ms``           0 for normalized (0.75) min-sum, 1 for offset
                                           min-sum.
2          7       ``lbrm``                Limited-buffer rate matching.
3          3:0     ``qm``                  Modulation order, 1, 2, 4, 6 or 8.
3          6:4     ``nl``                  Layers, 1 to 4.
4          1:0     ``rv``                  Redundancy version.
4          5:4     ``pre_iter``            Kernel pre-iterations, 0 to 2.
5          5:0     ``max_iter``            Maximum iterations, 1 to 63.
6          3:0     ``ms_offset``           Beta of offset min-sum.
7          7:0     ``llr_scale``           Unsigned LLR scale, 32 means 1.0.
8-11       23:0    ``tbs``                 A, transport-block size in bits.
12-15      31:0    ``g``                   G, LLRs of the transport block.
16-19      31:0    ``tbs_lbrm``            TBS_LBRM for Ncb.
20-23      31:0    ``deadline``            Absolute ``TIME`` by which the job's code
                                           blocks should end (see Iteration budget).
24-31      63:0    ``out_addr``            Output address, 64-byte aligned.
32-39      63:0    ``harq_addr``           Offset of the HARQ buffer in the window of
                                           ``harq_cell``, 64-byte aligned when
                                           ``harq_en`` is set.
40-47      63:0    ``cookie``              Returned in the completion.
48         0       ``budget_en``           Iteration budget on for this job.
48         7:4     ``slot``                Slot index, 0 to 15.
49         5:0     ``min_iter``            Full iterations that always run, 1 to
                                           ``max_iter``.
50-51      11:0    ``slot_blocks_after``   Code blocks that the later descriptors of
                                           the same slot hold.
52         0       ``soft_en``             Soft-output export on for this job.
52         1       ``soft_mode``           0 for APP values, 1 for extrinsic values.
53         3:0     ``harq_cell``           Cell whose HARQ window holds the buffer, 0 to
                                           15 (see HARQ partitioning).
56-63      63:0    ``soft_addr``           Soft-output address, 64-byte aligned when
                                           ``soft_en`` is set.
=========  ======  ======================  =============================================

Bytes 54 and 55 are reserved, and so are the bits of bytes 3 to 11, 48, 49,
51, 52 and 53 not listed. The block ignores them. ``harq_flush``, ``ndi``,
``harq_cell`` and ``harq_addr`` are ignored when ``harq_en`` is 0. ``deadline`` and ``min_iter`` are ignored when
``budget_en`` is 0, and ``soft_mode`` and ``soft_addr`` when ``soft_en``
is 0. ``slot`` and ``slot_blocks_after`` set the waiting
count of the slot whatever ``budget_en`` (see Iteration budget), so a job
without the budget that shares a slot with budgeted jobs is counted too.
Descriptors that leave bytes 48 to 51 at 0 count in slot 0.

A descriptor is illegal when any of these holds:

* ``qm`` is not 1, 2, 4, 6 or 8, or ``nl`` is not 1 to 4;
* ``tbs`` is 0 or not a multiple of 8;
* no lifting size gives Kb Zc >= K', or Zc exceeds ``Z_MAX``;
* C above 152, B' not a multiple of C, or BG2 with K' above 3840;
* ``g`` is 0 or not a multiple of ``qm`` ``nl``, or G' = g / (``qm``
  ``nl``) is below C (a block would get E = 0);
* E above 2^24 - 1;
* ``max_iter`` is 0 or ``pre_iter`` is 3;
* ``out_addr`` not 64-byte aligned, or ``harq_en`` with ``harq_addr`` not
  64-byte aligned;
* ``compand`` set in a build with ``HARQ_COMPAND`` = 0 (whatever
  ``harq_en``);
* ``lbrm`` set with ``tbs_lbrm`` = 0;
* ``budget_en`` set with ``min_iter`` 0 or above ``max_iter``;
* ``soft_en`` set with ``soft_addr`` not 64-byte aligned.

An illegal descriptor is not decoded and causes no HARQ or output traffic.
Every value derived from it (C, K', Zc, E, k0, Ncb and the rest) is 0. Its
packet is taken from the stream as usual (its tag must match) and dropped
up to TLAST whatever its length, without len_err, and its completion
reports desc_err alone (see Completion entry).

Transport-block derivation
--------------------------

The block derives these values from the descriptor (TS 38.212 clauses
5.2.2, 5.3.2 and 5.4.2.1). A is ``tbs``.

* B = A + 24 if A > 3824, else A + 16. The transport-block CRC is CRC24A
  when A > 3824 (tb_crc24), else CRC16, and L is 24 or 16.
* Kcb = 8448 (BG1) or 3840 (BG2). If B <= Kcb then C = 1 and B' = B, else
  C = ceil(B / (Kcb - 24)) and B' = B + 24 C. K' = B' / C.
* Kb = 22 for BG1. For BG2, Kb = 10 if B > 640, 9 if B > 560, 8 if B > 192,
  else 6. Zc is the smallest of the 51 lifting sizes with Kb Zc >= K', and
  iLS is its set index.
* K = 22 Zc (BG1) or 10 Zc (BG2), F = K - K', N = 66 Zc (BG1) or 50 Zc
  (BG2).
* Ncb = N, or with ``lbrm`` Ncb = min(N, floor(3 tbs_lbrm / (2 C))).
* k0 = 0 for rv 0, else floor(n Ncb / N) Zc with n = 17, 33, 56 (BG1) or
  13, 25, 43 (BG2) for rv 1, 2, 3.
* G' = g / (nl qm). Blocks r < num_lo = C - (G' mod C) get
  E = nl qm floor(G' / C) (e_lo), the others E = nl qm ceil(G' / C) (e_hi).

Circular-buffer position p (0 <= p < Ncb) is code-block bit p + 2 Zc, that
is base-graph column 2 + floor(p / Zc), lane p mod Zc. CB column c is
base-graph column c + 2, so a BG1 block has CB columns 0 to 65 and a BG2
block CB columns 0 to 49. Filler positions are K' - 2 Zc <= p < K - 2 Zc.

Numeric formats
---------------

=========================  =======================  =============================
Quantity                   Format                   Range
=========================  =======================  =============================
Input LLR x                8-bit two's complement   -128 to 127
``llr_scale``              8-bit unsigned           0 to 255, 32 is 1.0
Scaled, soft, combined     8-bit two's complement   -127 to 127
Stored HARQ value          8-bit two's complement,  -127 to 127, or companded
                           or 5-bit code            levels -40 to 40
Channel LLR ch             6-bit two's complement   -31 to 31
APP, v2c                   8-bit two's complement   -127 to 127
c2v magnitude              5-bit unsigned           0 to 31
c2v                        sign and magnitude       -31 to 31
``ms_offset``              4-bit unsigned           0 to 15
Iteration count            7-bit unsigned           0 to 65
=========================  =======================  =============================

sat127 clamps to [-127, 127] and sat31 to [-31, 31]. A positive LLR favours
bit 0. Divisions below are exact integer divisions, and floor rounds toward
minus infinity.

LLR stream
----------

LLR n of a packet is in beat floor(n / 64), bits [8 l + 7 : 8 l] with
l = n mod 64. A packet belongs to the oldest descriptor that has not yet
received its packet (the head descriptor), and its tag is TUSER of its
first beat. TUSER of later beats is ignored. A packet of exact length holds
ceil(G / 64) beats with TLAST on the last one. LLRs past G in its last beat
are ignored, so the length is judged in beats only.

The first beat of a packet waits (TREADY low) at least until a head
descriptor is present, because its tag is compared with that descriptor's
tag. The beats of the intake's own packet, whose tag matches a legal head
descriptor, are then taken as fast as the pipeline accepts LLRs. Every
beat that will be dropped is accepted without waiting for a descriptor or
for the pipeline. These are the beats after the first of a packet with a
wrong tag or of an illegal descriptor's packet, the beats of a long packet
after its ceil(G / 64)th, and the rest of a packet cut by a soft reset.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - No descriptor waiting at a packet's first beat
     - TREADY stays low, and the packet waits.
   * - Tag equals the head descriptor's tag
     - The packet feeds that transport block.
   * - Tag differs from the head descriptor's tag
     - The packet is dropped up to TLAST, ``ERR_TAG`` counts it and ``IRQ_STATUS.TAG_DROP`` is set. The head descriptor keeps waiting.
   * - Fewer than ceil(G / 64) beats
     - The missing LLRs count as zero, and the completion reports len_err.
   * - More than ceil(G / 64) beats
     - The beats after the ceil(G / 64)th are dropped up to TLAST, and the completion reports len_err.
   * - Head descriptor is illegal
     - The packet (matching tag) is consumed up to TLAST and dropped, without len_err whatever its length.

A packet dropped for a wrong tag is lost. If it belonged to a later
descriptor, that descriptor waits until a packet with its tag arrives, and
you recover with a soft reset.

Scaling. Every LLR is scaled as
y = sat127(floor((x llr_scale + 16) / 32)).

De-interleaving. Block r takes the next E_r scaled LLRs of the packet, in
block order. Within the block, LLR f[i qm + j] is row j at offset i, and
its rate-matching index is e = j E / qm + i. The block emits segments of up
to 64 consecutive offsets of one row in this order: round s (offsets 64 s to
64 s + 63) of row 0, row 1 and so on up to row qm - 1, then round s + 1.
Within a segment, offsets ascend. The last round of each row may be shorter
than 64 offsets.

Rate recovery
-------------

The positions visited by rate recovery are the sequence k0, k0 + 1, up to
Ncb - 1, then 0, 1 and onwards, repeated cyclically, with every filler
position removed. When k0 falls inside the filler range, the sequence
therefore starts at the next non-filler position. Index e maps to element
e (counting from 0) of that sequence. Each LLR is added to the soft
buffer as soft[p] = sat127(soft[p] + y), in the segment order above. This order
decides the result when E exceeds Ncb minus the filler count and a position
is written more than once. Positions never written hold 0.

The received map of a block has bit c set when any position of CB column c
was written in this transmission.

The block's kernel is final when

  kernel_final = (k0 = 0) and (E <= Ncb - Nf),

where Nf = max(0, min(Ncb, K - 2 Zc) - (K' - 2 Zc)) is the number of filler
positions below Ncb. kernel_final decides whether pre-iterations run
(see Decoder), and it depends only on the descriptor.

Columns of a block are passed on to combining and the channel buffer in
ascending CB column order, every kernel column (CB columns 0 to 23 for BG1,
0 to 11 for BG2) and every received column. A block that is not
kernel_final is passed on after its last segment has been added. A
kernel_final block is passed on in two parts. Its kernel columns go as soon
as every index e below the kernel end has been added, that is when every
row has passed the end of the kernel, while the rest of the block is still
being recovered. The kernel end is min(Ncb, 24 Zc) - Nf for BG1 and
min(Ncb, 12 Zc) - Nf for BG2, the index of the first position after the
kernel columns. Its other columns follow after its last segment. Because all rows of a block
advance together, the kernel is complete late in the block when qm is
above 1, and the overlap is largest for qm 1 or 2 with E / qm beyond the
kernel end. The values passed on never depend on this timing.

HARQ soft buffer
----------------

Buffer layout
~~~~~~~~~~~~~

A HARQ buffer at ``harq_addr`` holds a 2560-byte process header followed by
the soft data of the transport block's C code blocks. Its size is
2560 + C S bytes, with S defined below. Two descriptors name the same HARQ
buffer when their ``harq_addr`` is equal. Buffers with different addresses
must not overlap.

==============  =============================================================
Bytes           Content
==============  =============================================================
0               {3'b0, compand, bg2, ndi, state[1:0]}. State 0 EMPTY, 1 VALID,
                2 UPDATING, 3 counts as EMPTY. Bits 7:5 are written as 0.
1               C
2-3             Zc, little-endian
4-6             A, little-endian
7-63            0
64 + 16 r       Stored map of block r, 128 bits little-endian, bit c for CB
                column c. Bits above the last CB column are 0.
2496-2559       0 (header padding)
2560            Soft data
==============  =============================================================

The map slots of blocks C and above in the last map beat are written as
0. They are not part of the buffer state, and you must not rely on them.

Column c of block r starts at byte 2560 + r S + 64 c W, where W is the
number of 64-byte beats per column and S the bytes per block:

============  ====================  ===============  ===============
Storage       W                     S (BG1)          S (BG2)
============  ====================  ===============  ===============
8-bit         ceil(Zc / 64)         66 W 64          50 W 64
Companded     ceil(5 Zc / 512)      66 W 64          50 W 64
============  ====================  ===============  ===============

In 8-bit storage byte p of the column holds position p as a two's
complement value. In companded storage bits [5 p + 4 : 5 p] of the column's
little-endian bit string hold the code of position p (bit b of the string is
bit b mod 8 of byte floor(b / 8)). Bytes and bits past the Zc positions of a
column are written as 0. Filler positions are stored as 0.

Companded format
~~~~~~~~~~~~~~~~

A code is 5 bits, {sign, index}, with the sign in bit 4 and the index in
bits 3:0. The index selects a magnitude level:

=======  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
Index    0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15
Level    0   1   2   3   4   5   6   7   8   10  12  15  19  24  31  40
=======  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

Encoding picks the largest level not above the magnitude of x, with sign 1 for a negative
x and never for index 0. Decoding gives the level, negated when the sign is
1.

Combining
~~~~~~~~~

With ``harq_en`` = 0 there is no HARQ traffic, and the combined value is the
soft value. With ``harq_en`` = 1 the header is read once per transport
block, and the stored buffer counts as empty (flush) for all C blocks when
any of these holds:

* the state is not VALID;
* the stored ndi differs from the descriptor's;
* ``harq_flush`` is set;
* the stored bg2, Zc, C, A or compand differs from the descriptor's
  derived value;
* bits 7:5 of header byte 0 are not all 0;
* the header read had an error response on any beat.

``lbrm`` and ``tbs_lbrm`` are not stored or compared, so a change of Ncb
between transmissions does not flush. Keep them the same for every
transmission of a transport block, or set ``harq_flush``.

Otherwise each block uses its stored map. Map bits above the graph's last
CB column (bits 66 to 127 for BG1, 50 to 127 for BG2) are ignored, and
written back as 0. After a flush every stored map counts as 0. The combined value of position p is sat127(stored + new),
where stored is the decoded stored value (0 for a column not in the stored
map) and new is the soft value (0 for a column not received now, and 0 at
the positions at or above Ncb of the column that holds position Ncb - 1).
Columns received now are written back, in 8-bit storage as the combined
value and in companded storage as its code. Columns valid only in the
stored map are read but not written. The new stored map is the stored map
OR the received map. The decoder always gets the combined value before
companding.

HARQ transactions
~~~~~~~~~~~~~~~~~

The HARQ master handles the transport blocks in descriptor order and issues
the transactions of one transport block in this order on each channel:

===  =====  ======================================================================
No.  Chan   Transaction
===  =====  ======================================================================
1    read   Header, beats 0 to ceil(C / 4) at ``harq_addr``.
2    write  Header beat 0 alone, with state UPDATING and the new ndi, bg2,
            compand, C, Zc and A. Issued after every beat of read 1 has
            returned.
3    read   Stored data. For each block in order, each maximal run of consecutive
            columns in its stored map.
4    write  Soft data. For each block in order, each maximal run of consecutive
            columns in its received map. Issued only after write 2 has an OKAY
            response.
5    write  Maps, beats 1 to ceil(C / 4) at ``harq_addr`` + 64, with the new
            stored maps. Issued only after every write of step 4 has an OKAY
            response.
6    write  Header beat 0 alone, with state VALID and the fields of write 2.
            Issued only after every write of step 5 has an OKAY response.
===  =====  ======================================================================

Runs never span two blocks. Every run, the header read and the map write
included, is cut into bursts by the bus rule, and its bursts are issued in
address order. Every HARQ write has every strobe set. Because beat 0 turns
VALID only after the maps and the data it describes have been written,
a HARQ buffer never reads VALID over an incomplete update.

An error response on a write stops the writes of the later steps, never
the other writes of its own step. An error response on a read changes the
data read, as the table shows, but stops no write.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - Error response on any beat of the header read
     - The header counts as EMPTY (flush), and the completion reports harq_err. Steps 2 to 6 follow as usual, so write 6 makes the buffer VALID with the new maps.
   * - Error response on any beat of a stored-data read burst
     - The stored data of every beat of that burst counts as 0, and the completion reports harq_err. Steps 4 to 6 follow as usual, so write 6 makes the buffer VALID with the new maps.
   * - Error response on write 2 (UPDATING)
     - Steps 4 to 6 are skipped, so the buffer keeps its earlier contents. Decoding continues with the combined values, and the completion reports harq_err.
   * - Error response on a write of step 4 or 5
     - The other writes of that step are still made, but no write of a later step, so write 6 is never made. The header stays UPDATING, the next use flushes, and the completion reports harq_err.
   * - Error response on write 6
     - Nothing is written again, and the completion reports harq_err. A memory that did not take the write leaves the header UPDATING, so the next use flushes.
   * - Soft reset after write 2 and before write 6 is issued
     - Issued bursts complete, no new burst is issued, and the header stays UPDATING.

A HARQ buffer is busy from the moment its transport block enters the HARQ
unit until the transport block has nothing left on either HARQ channel:
every header and data read has returned its last beat, no further read is
due, and every write issued has its response. Without an error response
this is the response of write 6. After an error response on write 2 the
stored-data reads of the later code blocks still run, and the buffer stays
busy until the last of them has returned. A later descriptor that names the
same buffer waits until the buffer is no longer busy before any of its own
transactions, header read included, so it reads what the earlier
transport block wrote. Because transport blocks pass the HARQ unit in order,
the wait also holds back every later transport block.

HARQ partitioning
-----------------

The HARQ memory is shared by the cells that the block serves. Each cell's
software owns one window of it, and its descriptors name HARQ buffers by
their offset within that window. The block forms the HARQ address from the
window and refuses any job whose buffer would reach outside it, so a wrong
offset or size, or a stale window, can never make a job read or overwrite
soft buffers outside the window that its descriptor names.

The cell field of a descriptor is trusted. One descriptor ring serves every
cell, and the driver that writes it must name the job's own cell. A
descriptor that names another cell's window reaches that window like a job
of that cell.

Windows
~~~~~~~

There are ``HARQ_CELLS`` windows. Window n covers the bytes from
base × 4096 to limit × 4096 + 4095, with base and limit the 52-bit page
numbers of ``HARQ_BASE_LO(n)``/``HARQ_BASE_HI(n)`` and
``HARQ_LIMIT_LO(n)``/``HARQ_LIMIT_HI(n)``, so its size is
(limit - base + 1) × 4096 bytes. ``HARQ_CTRL(n).ENABLE`` lets checks against
it pass, and ``HARQ_CTRL(n).COUNT`` holds the number of jobs of cell n that
passed their check and still have HARQ traffic. After ``i_rst_n`` window 0
covers the whole 64-bit address space (base 0, limit 2^52 - 1) and is
enabled, and every other window has base and limit 0 and is disabled. So a
descriptor whose ``harq_cell`` is 0 runs as in earlier releases, with
``harq_addr`` as the absolute address. The windows and enables are
configuration, and neither soft reset changes them.

Check
~~~~~

Once per transport block, after the derivation of a legal descriptor with
``harq_en`` set, the job is checked against the window of its
``harq_cell``. Its footprint is the size of its HARQ buffer, 2560 + C S
bytes (see Buffer layout). The job passes when all of these hold:

* ``harq_cell`` is below ``HARQ_CELLS``;
* ``HARQ_CTRL(harq_cell).ENABLE`` is 1;
* ``harq_addr`` + footprint is at most the window's size, computed in
  65 bits so that no sum wraps.

A job that passes adds 1 to the count of its cell, and base × 4096 +
``harq_addr`` replaces ``harq_addr`` for everything that follows: the HARQ
transactions and the busy rule use this absolute address, so two cells that
use the same offset never wait for each other. Because every base is 4 KB
aligned, bursts are cut exactly as for the offset alone. A job keeps the address formed at its
check until its transport block ends, even when its cell is disabled or its
window is moved in the meantime (a move needs the count at 0, see Window
writes). An illegal
descriptor reports desc_err and is not checked, and a job without
``harq_en`` is not checked.

A job that fails its check is not decoded and causes no HARQ, output or
soft-output traffic. Its packet is taken from the stream and dropped up to
TLAST whatever its length, without len_err, as for an illegal descriptor.
Its completion reports harq_acc_err alone, with C, the iteration sum and
the end time 0. ``ERR_HARQ_ACC`` counts it and ``IRQ_STATUS.HARQ_ACC`` is
set when ``CMPL_PROD`` advances past it. A window is at least one page, so
a job whose footprint is larger than its window always fails. A job that fails
takes no count and does not make its buffer busy, and its completion keeps
its place in descriptor order.

In-flight count
~~~~~~~~~~~~~~~

The count that a job took at its check is given back when its transport
block has nothing left on either HARQ channel, which is also when its
buffer stops being busy (see HARQ transactions): every header and data
read has returned its last beat, no further read is due, and every write
issued has its response. The HARQ unit reports the transport block's
outcome to the completion logic at that point or later, so when a
completion has been posted, the count of its job has been given back. A
decode soft reset clears every count, because it waits for every HARQ burst
and clears the HARQ unit. An encode soft reset leaves the counts.

Window writes
~~~~~~~~~~~~~

The partition unit decides every write of a window register, and the B
response is offered once it has. A written value is merged with the
register's old bytes by the strobes, as for every register, and the rules
below apply to the merged value.

===========================================  ==========================================
Write                                        Taken when
===========================================  ==========================================
``HARQ_BASE_LO(n)``, ``HARQ_BASE_HI(n)``,    ``ENABLE`` of cell n is 0 and its count is
``HARQ_LIMIT_LO(n)``, ``HARQ_LIMIT_HI(n)``   0, whatever the strobes and data
``HARQ_CTRL(n)`` with ``ENABLE`` 0           always (a disable)
``HARQ_CTRL(n)`` with ``ENABLE`` 1 while     limit is not below base, and window n
``ENABLE`` is 0 (an enable)                  overlaps no other window whose ``ENABLE``
                                             is 1 or whose count is not 0
``HARQ_CTRL(n)`` with ``ENABLE`` 1 while     always, with no change
``ENABLE`` is 1, or without byte 0's strobe
===========================================  ==========================================

Two windows overlap when each one's base is at most the other's limit. A
write that is not taken changes nothing and gets SLVERR. The cell's own count
never refuses its enable, because its base and limit cannot have changed
while the count was not 0. A base or limit write of a disabled cell whose
count is 0 is taken even when it leaves the limit below the base, and the
enable is then refused until the window is set right. So a window never
moves, shrinks or comes to overlap another while a job that was checked
against it still has HARQ traffic. A disable takes effect for every later
check, and jobs already checked go on and complete. A disabled window whose
count is not 0 still blocks an enable of any window that overlaps it,
because its checked jobs may still read and write it.

To move a window, disable it, wait until its ``COUNT`` reads 0, write its
base and limit, and enable it again. A ``COUNT`` of a job that has passed
its check is visible to a read that starts after the check, so you can poll
``COUNT`` to learn that a posted job has been checked.

Order of checks and writes
~~~~~~~~~~~~~~~~~~~~~~~~~~

The partition unit takes checks and window writes one at a time. A check
sees every window write decided before it and none decided after it, and a
write is decided against counts that include every job that passed a
check before it. When a check and a write meet, which of them is decided
first is free. Checks are made in descriptor order, during the derivation,
so they add no cycle per code block.

Channel values
--------------

The decoder sees ch = sat31(combined) at every received or stored position,
+31 at filler positions and 0 at positions of columns in neither map and at
punctured base-graph columns 0 and 1. Fillers are +31 only here. In the
soft buffer, the combined values and the HARQ buffer they are 0.

The channel buffer has two sides, each holding the channel values of one
block, and blocks are loaded into them in turn. A kernel_final block is
offered to the decoder as soon as its last kernel column is in the buffer
(see Early start under Decoder). Every other block is offered when all its
columns are in the buffer. A side is complete once every column of its
block is in the buffer, and its extension columns are read only then. A
side takes the next block only after the decoder has released it and its
load is complete, so a block that passes in a pre-iteration holds its side
until its extension columns have arrived.

Decoder
-------

Kernel columns are base-graph columns 0 to 25 (BG1) or 0 to 13 (BG2). Row r
from 4 upward has the extension column 22 + r (BG1) or 10 + r (BG2), that
is CB column 20 + r or 8 + r. Row r >= 4 is active when its extension
column is in the stored map OR the received map of the block. Inactive rows
are never processed. The shift of a circulant is V mod Zc, with V from TS
38.212 Tables 5.3.2-2 and 5.3.2-3 for the set index iLS.

Layer order
~~~~~~~~~~~

An iteration processes the four core rows first and then the active
extension rows, in the order of the table below. The first core row holds
only one of the two punctured columns (column 0 in row 1 of BG1, column 1
in row 3 of BG2), so no core row meets both punctured columns before one of
them has been updated. Row 4 is the first extension row in both graphs, so
the high-rate case (the core rows and row 4) keeps one fixed order. The rest
of the order minimizes read-after-write stalls and was checked against the
cycle-accurate schedule model before it was frozen.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Graph
     - Core rows
     - Extension rows
   * - BG1
     - 1, 2, 0, 3
     - 4, 8, 19, 6, 5, 9, 10, 14, 16, 22, 23, 42, 35, 40, 39, 38, 37, 26, 31, 17, 45, 12, 13, 29, 44, 27, 36, 33, 30, 25, 28, 41, 32, 43, 24, 18, 20, 7, 21, 34, 11, 15
   * - BG2
     - 3, 1, 0, 2
     - 4, 26, 15, 28, 27, 7, 29, 16, 25, 24, 23, 20, 11, 17, 13, 33, 14, 30, 19, 6, 22, 5, 40, 10, 21, 35, 36, 31, 32, 12, 18, 38, 34, 9, 39, 41, 8, 37

The table is the constant ``LAYER_ROW`` of ``rtl/ym_bg_pkg.sv``, which the
generator in ``rtl/gen`` writes, and the reference model takes the same
list. Under ``DUAL_ISSUE`` the decoder issues two consecutive extension
rows of this order in one cycle when they share no column. Rows that share
no column commute, so the decoded bits, iteration counts and CRC flags equal
those of the sequential order in every build.

Min-sum
~~~~~~~

Per row and lane, in the rotated frame in which row lane l sees column lane
(l + shift) mod Zc:

* c2v_old of every row is 0 at the start of a block, and the APP value of
  every kernel column starts as its ch.
* v2c = sat127(APP - c2v_old) for a kernel column, and v2c = ch for the
  extension column.
* m is the magnitude of v2c. min1 is the smallest m of the row, idx its column, min2 the
  smallest m of the other columns, and the sign product is the XOR of
  (v2c < 0) over the row. A tie between columns gives the same result
  whichever column is idx.
* Normalized: s(m) = min(31, floor(3 m / 4)). Offset:
  s(m) = min(31, max(0, m - ms_offset)).
  The limit of 31 keeps the sum of a saturated APP and its messages
  consistent. With a limit of 63 an 8-bit APP drifts once it saturates, and
  error-free input decoded with early termination off fails from the third
  iteration on.
* c2v_new has the magnitude s(min2) for column idx and s(min1) for the
  others. It is negative when the sign product XOR the column's own sign
  (v2c < 0) is 1.
* APP_new = sat127(v2c + c2v_new) for a kernel column. The extension
  column is not stored.
* The hard decision is 1 when the value is negative and 0 otherwise, so a
  value of 0 decodes to bit 0. The value is APP_new for a kernel column and
  ch + c2v_new for the extension column, a sum taken without saturation
  (-62 to 62).

The descriptor chooses the mode for each job. Normalized min-sum is the
mode for BG1. For BG2 at low code rate you should select offset min-sum
with ``ms_offset`` 2 (half an LLR unit when one channel step is 0.25),
because normalized min-sum at 0.75 is more than 0.3 dB from belief
propagation there even in floating point, and the floor in s(m) recovers
only part of that. The measured figures are in *Error-rate comparison*,
section Results.

Termination
~~~~~~~~~~~

After every iteration the block has a verdict. The iteration passes when
all three hold:

* every row processed in the iteration had even parity of its columns' hard
  decisions in every lane below Zc at the moment it was written;
* no kernel-column write after the first write of that column in the
  iteration changed a hard decision;
* the CRC over bits 0 to K' - 1 of the hard decisions at the end of the
  iteration has a zero remainder, bit 0 first, with bit k taken from
  base-graph column floor(k / Zc), lane k mod Zc in natural order. The CRC is
  CRC24B when C > 1 and the transport-block CRC (CRC24A or CRC16) when C = 1.

With ``early_term`` the block ends after the first passing iteration or
after ``max_iter`` iterations. Without it exactly ``max_iter`` iterations
run. The result is the hard decisions at the end of the last iteration run.

Pre-iterations. When ``early_term``, kernel_final and ``pre_iter`` > 0 all
hold, up to ``pre_iter`` pre-iterations run first. A pre-iteration processes
the four core rows in the order they have in a full iteration, and its
verdict covers those rows. A passing pre-iteration ends the block.
Otherwise the full iterations follow with the state the pre-iterations
left. Without ``early_term`` no pre-iteration runs.

Early start. The decoder can take a kernel-final block as soon as its
kernel columns are in the channel buffer, while the extension columns are
still being loaded. It then runs the pre-iterations and the core rows of
the first full iteration at once, and holds the first extension layer of
the block until the load of the block's side is complete. No extension
column of a side is read before its load is complete. A block that passes
in a pre-iteration ends without any extension layer, and its side is
released even if its load has not yet ended. The hold only delays layers,
so the number of pre-iterations, the decoded bits, the iteration count and
crc_ok never depend on when the LLRs arrive.

Iteration count. The per-block status reports the iterations run,
pre-iterations included, and crc_ok, the CRC check of the result. A block
ends within ``pre_iter`` + ``max_iter`` iterations.

Decoder cores
~~~~~~~~~~~~~

With ``DEC_CORES`` 2 two decoder cores share the code blocks, so two blocks
can be decoded at the same time. Each block goes to the lowest-numbered core
that holds no channel-buffer side, that is, one that has released the side of
every block it took, after its last read of the block or after the drain of a
``soft_en`` block. Such a core may still hold a result for the output unit.
``PERF_CORE_BLOCKS0`` and ``PERF_CORE_BLOCKS1`` count the blocks of each core. Code blocks, output writes and completions are in descriptor
order whichever core decodes a block. A core whose block is finished before
an older block waits until the older block has been taken by the output
unit. The decoded bits, the iteration count and crc_ok of a block do not
depend on the core that decodes it or on the number of cores.

Iteration budget
~~~~~~~~~~~~~~~~

Under overload, for example at low SNR with a large ``max_iter``, the code
blocks of one slot can need more decoder time than the slot allows. With
``budget_en`` a code block stops iterating when one more full iteration,
plus the minimum work of the slot's blocks that still wait for a core,
would end after the job's ``deadline``. The slot's blocks then get fewer
iterations instead of ending late. Jobs with ``budget_en`` 0 decode
exactly as without the budget, bit for bit and cycle for cycle.

Time. ``TIME`` counts cycles. A deadline is an absolute ``TIME`` value, and
every comparison uses the signed 32-bit difference, so a deadline must lie
less than 2^31 cycles (6.4 s) ahead, and one further back reads as past.
Give the jobs of one slot the same deadline.

Waiting count. The block keeps one count W per slot index, 0 after reset
and after a soft reset. When a decoder core starts to decode code block r
of a job, the count of the job's ``slot`` becomes blocks_after = C - 1 - r
+ ``slot_blocks_after``, whatever ``budget_en``. W is therefore the number
of the slot's code blocks that no core has started, whether or not their
descriptors have been fetched, when software sets ``slot_blocks_after`` to
the number of code blocks of the slot's later descriptors. A block that
waits in a core behind the block the core decodes (one core only) still
counts as waiting. When both cores start blocks of one slot in the same
cycle, the smaller value is kept.

Reserve. The reserve of a core's current block is
R = ceil(W / ``DEC_CORES``) times ``BUDGET_RESERVE``, with W the count of
the block's slot. Set ``BUDGET_RESERVE`` to the cycles that one code block
of the slot needs at its ``min_iter``.

Iteration bound. When a core takes a block, it computes

    T_iter = sum over the active layer positions p of (DEG[r] + STALL[r])

with r the row at position p of the layer order, over the four core rows
and the active extension rows (see Decoder), and DEG[r] the circulants of
row r. STALL[r] is the row's stall count from three constant tables of
``rtl/ym_bg_pkg.sv``, each with one count per row for each schedule
(single issue, and dual issue when ``DUAL_ISSUE`` is 1) and graph:

* for position 0 (the first core row), ``ITER_STALL_WRAP`` at the row of
  the last active position of the iteration;
* for any other position whose preceding position in the layer order is
  active, ``ITER_STALL_NEAR``;
* otherwise ``ITER_STALL_FAR``.

The generator in ``rtl/gen`` writes the tables from a cycle-accurate model
of the core, and its Python copy ``rtl/gen/ym_tables.py`` holds the same
values. With them, T_iter bounds the cycles from the first issue of a full
iteration that follows a full iteration of the same block to the first
issue of the next one, in any pruning. Every iteration that a budget
decision starts is such an iteration, because the decision comes after at
least one full iteration. The first full iteration of a block can take up
to 15 cycles more, because the pipeline then still holds the previous
block or the pre-iterations. T_iter never depends on
waits outside the core (a side that is still loading or a result that the
output unit has not yet taken). A single count per row cannot bound every
pruning within 10 percent, because a row's stall depends on whether the
row just before it runs.

Decision. Let n be the number of full iterations that a block with
``budget_en`` has run (pre-iterations do not count). When n reaches
``min_iter`` or more and n is below ``max_iter``, the core starts full
iteration n + 1 only when the signed 32-bit value

    ``deadline`` - (TIME_s + T_iter + T_TAIL + R_s)

is 0 or more, where TIME_s and R_s are ``TIME`` and the reserve at most
AGE = 8 cycles before the decision. The scheduler decides when it has
generated the last circulant of iteration n, up to about 15 cycles before
the first circulant of iteration n + 1 would issue, and T_TAIL covers that
gap. Otherwise the block ends as if ``max_iter`` were reached: its
result is the hard decision of its last iteration, and its iteration
count is the iterations it ran. The check never adds a cycle between two
iterations. Pre-iterations are never cut. A block whose deadline has
already passed when it is taken runs exactly ``min_iter`` full iterations
after its pre-iterations, or fewer when early termination ends it. A
block with ``min_iter`` equal to ``max_iter`` is never stopped by the
budget.

Budget-stop bit. A block's budget-stop bit is 1 when the budget ended it
and the verdict of its last iteration did not pass.

Constants. T_TAIL = 160 cycles covers the age of the comparison, the writes
of the last layer, the CRC verdict and the hand-over of the block to the
output unit when no older block waits. G is the wait of a block for older
blocks of the other core at the output unit: G = 96 cycles with two cores
and G = 32 with one. When the host accepts every output write at once and
no older block of a job without ``budget_en`` or with a later deadline is
still being decoded:

* a block that ran more than ``min_iter`` full iterations ends no later
  than ``deadline`` + G, and with one core no later than
  ``deadline`` - R + G, with R the reserve for the block's own
  blocks_after (ceil(blocks_after / ``DEC_CORES``) times
  ``BUDGET_RESERVE``);
* a block with its budget-stop bit set ends less than
  T_iter + T_TAIL + R + G before its deadline.

End time and completion. Each block's end time is the ``TIME`` at which
the output unit accepts its last column, so it includes any wait for an
older block of the other core. The completion entry carries the latest
end time among the job's blocks, deadline_miss and the budget-stop bits
(see Completion entry).

Latency to the completion. When the host accepts every write at once and
answers each burst within L_host cycles, and the HARQ memory within
L_harq, the write response of the completion comes at most
256 + N + 2 L_host cycles after the job's end time, plus 3 L_harq when
``harq_en`` is set, with N the output beats of the job. The testbench
checks this bound in every case without backpressure.

Soft output
-----------

A job with ``soft_en`` also writes the decoder's soft output, so that a
MIMO detector can rerun with the LLRs of every coded bit as priors. Byte n
at ``soft_addr`` + n is the soft value of LLR n of the job's packet, that
is of the n-th LLR of the stream, before de-interleaving. The G bytes are
written as one run of ceil(G / 64) beats, cut into bursts by the bus rule,
with ID 3. Every beat has every strobe set, except the last beat, which
strobes its bytes 0 to ((G - 1) mod 64). Block r covers the bytes from
E_0 + ... + E_(r-1) on, so a block can begin in mid-beat. Soft output is
written for every legal descriptor with ``soft_en``, whatever its CRC,
length, HARQ or budget outcome. The LLRs missing from a short packet count
as zero, as for decoding, and their soft values are written like any
other.

Values. Each soft value is an 8-bit signed number in [-127, 127] in the
decoder's LLR units (after ``llr_scale``), taken from the decoder state
after the block's last iteration, the one whose hard decision is the
result. ch is the block's 6-bit channel value of the position (see Channel
values), and c2v is the check-to-variable message of the only row of an
extension column.

==============  ========================  ==========================
Column          ``soft_mode`` 0 (APP)     ``soft_mode`` 1 (extrinsic)
==============  ========================  ==========================
Kernel          APP                       sat8(APP - ch)
Extension       sat8(ch + c2v)            c2v
==============  ========================  ==========================

sat8 saturates to [-127, 127]. An extension row that did not run in the
block, because the block passed in a pre-iteration, has c2v 0. A value
is positive for a likely 0 bit, as the LLRs of the stream are. Circular-buffer
position k takes the value of column floor(k / Zc) + 2, lane k mod Zc. The
E LLRs of a block map onto circular-buffer positions as in Rate recovery,
so every repetition of a position (E above Ncb) carries the same value,
and filler positions are never written.

Last iteration. A block with ``soft_en`` never starts an iteration
speculatively. With ``early_term`` its next iteration or pre-iteration
starts only when the verdict of the previous one is known, so the state
after the last iteration is the one that gives the result.

Drain and read-out. When a block with ``soft_en`` ends, its core passes
its final state to the export unit, one column per cycle (the drain). The
core starts its next block only after the drain, while the hand-over of
the block's hard decisions to the output unit does not wait for it. The
export unit takes drains in dispatch order, and only when the previous
block's soft values have all been read out of its buffer. It then reads
the block's E values in packet order at about 64 values per cycle and
writes them out. The completion of a job with ``soft_en`` is written only
after every soft-output write of the job has its response.

Once granted, a drain takes at most its columns plus T_DRAIN_FIXED = 9
cycles: the first column leaves the core 10 cycles after the grant and the
rest follow one per cycle. A drain carries the kernel columns from 2 on (24
for BG1, 12 for BG2) and one column per active extension row, at most
SOFT_DRAIN_COLS = 66. The wait for the grant (the head of the soft-order
queue and the read-out of the previous block) is not part of it. The
read-out of block x ends at most R(x) + 8 cycles after its last drained
column, with R(x) its runs of at most 64 positions:

    R(x) = Qm ceil(E_x / (64 Qm)) + 2 Qm ceil(E_x / (Qm (Ncb_x - F_x)))

and F_x the filler positions of the block. In the throughput condition a
block holds the buffer for 189 cycles (10 to the first column, 25 columns,
153 runs and the pipeline).

Latency to the completion. The fixed latency of Iteration budget does not
hold for a job with ``soft_en``, because its completion waits for its soft
writes and those wait for the read-out of the soft block before. When the
host accepts every write at once and answers each burst within L_host
cycles, and the HARQ memory within L_harq, the write response of the
completion comes at most 256 + N + 2 L_host (+ 3 L_harq with ``harq_en``)
+ D(P) + D(L) + 2 L_host cycles after the job's end time, with L the job's
last block, P the block with ``soft_en`` dispatched just before L (D(P) = 0
without one) and D(x) = SOFT_DRAIN_COLS + T_DRAIN_FIXED + R(x) + 48. The
bound assumes that no older soft block is still being read out at the
job's end time. The testbench checks it in every case without
backpressure.

Budget. A block with ``soft_en`` and ``early_term`` waits for each
verdict, so its T_iter is that of Iteration budget plus T_SOFT_WAIT = 51
cycles. The table generator proves this bound over every reachable state of
the decoder pipeline in both graphs and both schedules (the last layer's
writes, the snapshot and the CRC over the information columns), and the
longest case, a BG1 iteration that ends on a core row under single issue,
reaches it exactly in the decoder testbench. Its decision uses
T_TAIL_SOFT = T_TAIL + SOFT_DRAIN_COLS + T_DRAIN_FIXED = 235 in place of
T_TAIL, so the budget rules of Iteration budget hold with these two
values.

Decoded output
--------------

For C = 1 the transport block is bits 0 to A - 1 of the block's result. For
C > 1 block r contributes bits 0 to K' - 25, and the concatenation holds
A + L bits. The transport-block CRC is checked over those A + L bits
(zero remainder), and for C = 1 it equals the block's crc_ok. Only the A
data bits are written.

Byte n at ``out_addr`` + n holds bits 8 n to 8 n + 7, bit 8 n in the most
significant bit. The A / 8 bytes are written as one run of
ceil(A / 512) beats, cut into bursts by the bus rule. Every beat has every
strobe set, except the last beat, which strobes its bytes 0 to
((A / 8 - 1) mod 64). Output is written for every legal descriptor,
whatever its CRC, length or HARQ outcome.

Completion entry
----------------

===========  =======  ==============================================================
Byte         Bits     Content
===========  =======  ==============================================================
0-1          15:0     tag
2            0        desc_err (``CST_DESC_ERR``)
2            1        len_err (``CST_LEN_ERR``)
2            2        harq_err (``CST_HARQ_ERR``)
2            3        out_err, an output write had an error response (``CST_OUT_ERR``)
2            4        tb_crc_ok (``CST_TB_CRC_OK``)
2            5        every block's crc_ok (``CST_ALL_CB_OK``)
2            6        deadline_miss (``CST_DEADLINE_MISS``): the job has ``budget_en``
                      and some block's end time is after ``deadline``
2            7        soft_err, a soft-output write had an error response
                      (``CST_SOFT_ERR``)
3            7:0      C, 0 on desc_err
4-5          15:0     Sum of the blocks' iteration counts
6            0        harq_acc_err, the job failed its HARQ window check
                      (``CST_HARQ_ACC_ERR``)
8-15         63:0     cookie
16-19        31:0     End time: the latest end time among the blocks (that of block
                      C - 1), for every job with C > 0, whatever ``budget_en``
64 + r       7        crc_ok of block r, for r < C
64 + r       6:0      Iteration count of block r, for r < C
224 + r/8    r mod 8  Budget-stop bit of block r, for r < C (r/8 rounded down)
===========  =======  ==============================================================

Every other byte is 0, including the bytes 64 + r of
blocks r >= C and the budget-stop bits of blocks r >= C. A completion with
desc_err has only the tag, bit 0 of byte 2 and the cookie set, so its C,
iteration sum and end time are 0. A completion with harq_acc_err has only
the tag, bit 0 of byte 6 and the cookie set.

The end time of a block is the ``TIME`` value in the cycle in which the
output unit accepts the block's last decoded column. A block is late when
its job has ``budget_en`` and the signed 32-bit difference end time minus
``deadline`` is above 0.

Errors
------

=============================================  ======================================
Condition                                      Response
=============================================  ======================================
Illegal descriptor                             No decode, no HARQ or output traffic.
                                               The packet is dropped, and the
                                               completion reports desc_err.
Legal descriptor that fails its HARQ window    As for an illegal descriptor, but the
check                                          completion reports harq_acc_err.
Refused HARQ window register write             Nothing changes, and the write gets
                                               SLVERR.
Packet tag differs from the head descriptor's  The packet is dropped up to TLAST,
                                               counted in ``ERR_TAG`` and reported in
                                               ``IRQ_STATUS.TAG_DROP``.
Packet shorter than ceil(G / 64) beats         Missing LLRs count as zero, len_err.
Packet longer than ceil(G / 64) beats          Extra beats dropped to TLAST, len_err.
Error response on a descriptor read            That entry is not consumed, so
                                               ``DESC_CONS`` stays on it, and the
                                               ring halts (``STATUS.RING_HALTED``,
                                               ``IRQ_STATUS.RING_HALT``). Descriptors
                                               read before it proceed. Only a soft
                                               reset restarts the ring.
Error response on a HARQ read or write         As in HARQ transactions, harq_err.
Error response on an output write              The completion reports out_err, and
                                               ``ERR_WRITE`` counts the completion.
Error response on a soft-output write          The completion reports soft_err, and
                                               ``ERR_WRITE`` counts the completion.
                                               The other soft values are written.
Error response on a completion write           ``CMPL_PROD`` still advances and
                                               ``IRQ_STATUS.CMPL`` is set.
                                               ``STATUS.CMPL_WRITE_ERR`` and
                                               ``IRQ_STATUS.CMPL_WRITE_ERR`` are
                                               set in the same cycle, and
                                               ``ERR_WRITE`` counts it. The
                                               entry's content is unknown.
Block CRC fails after the last iteration       The decoded bits are written, and the
                                               per-block status has crc_ok 0.
=============================================  ======================================

A read error response is any RRESP other than OKAY, and a write error
response any BRESP other than OKAY.

Downlink encoding
-----------------

For every legal encode descriptor the block reads the A / 8 bytes of the
transport block at ``tb_addr``, encodes them as TS 38.212 clauses 7.2.1,
5.2.2, 5.3.2, 5.4.2 and 5.5 describe, and writes the G output bits at
``out_addr``. Scrambling and modulation are not part of the block.

Encode descriptor
~~~~~~~~~~~~~~~~~

An encode descriptor is 64 bytes with little-endian fields. The fields that
it shares with the decode descriptor sit at the same positions.

=========  ======  ==============  ==================================================
Byte       Bits    Field           Meaning
=========  ======  ==============  ==================================================
0-1        15:0    ``tag``         Returned in the completion.
2          0       ``bg2``         0 for base graph 1, 1 for base graph 2.
2          7       ``lbrm``        Limited-buffer rate matching.
3          3:0     ``qm``          Modulation order, 1, 2, 4, 6 or 8.
3          6:4     ``nl``          Layers, 1 to 4.
4          1:0     ``rv``          Redundancy version.
8-11       23:0    ``tbs``         A, transport-block size in bits.
12-15      31:0    ``g``           G, output bits of the job.
16-19      31:0    ``tbs_lbrm``    TBS_LBRM for Ncb.
24-31      63:0    ``out_addr``    Output address, 64-byte aligned.
32-39      63:0    ``tb_addr``     Transport-block address, 64-byte aligned (the
                                   position of the decode descriptor's
                                   ``harq_addr``).
40-47      63:0    ``cookie``      Returned in the completion.
=========  ======  ==============  ==================================================

Every other byte and bit is reserved and ignored, including the decode-only
fields at their decode positions.

An encode descriptor is illegal when any of these holds:

* ``qm`` is not 1, 2, 4, 6 or 8, or ``nl`` is not 1 to 4;
* ``tbs`` is 0 or not a multiple of 8;
* no lifting size gives Kb Zc >= K', or Zc exceeds ``Z_MAX``;
* C above 152, B' not a multiple of C, or BG2 with K' above 3840;
* ``g`` is 0 or not a multiple of ``qm`` ``nl``, or G' = g / (``qm``
  ``nl``) is below C;
* E above 2^24 - 1;
* ``out_addr`` or ``tb_addr`` not 64-byte aligned;
* ``lbrm`` set with ``tbs_lbrm`` = 0;
* C above 1 and K' not a multiple of 8.

For a legal C above 1 the last check is the same as B = A + L not being a
multiple of 8 C. It puts every code-block boundary of the payload on a
byte boundary, and every transport-block size of TS 38.214 clause 5.1.3.2
passes it. With C = 1 it always holds.

C, K', K, Zc, iLS, F, E of each block, k0 and Ncb follow Transport-block
derivation exactly. An illegal encode descriptor causes no payload read and
no output write, and its completion reports desc_err alone, with C = 0.

Encoding
~~~~~~~~

Bit a_k of the transport block (k = 0 to A - 1) is bit 7 - (k mod 8) of
byte floor(k / 8) at ``tb_addr``, so a_0 is the most significant bit of
byte 0. The block reads the ceil(A / 512) beats from ``tb_addr`` as one
run, cut into bursts by the bus rule, with read ID 5. The bytes of the last
beat past A / 8 are ignored.

1. The transport-block CRC is CRC24A over a_0 to a_(A-1) when A > 3824,
   else CRC16, and b is a followed by its L parity bits (B = A + L).
2. With C = 1 the code block is b followed by F filler bits. With C > 1
   block r holds bits r (K' - 24) to (r + 1) (K' - 24) - 1 of b, then the
   CRC24B of those bits, then F filler bits. Filler bits are encoded as 0.
3. Each block is LDPC-encoded with its base graph, Zc and set index. Its
   circular buffer is the N coded bits from base-graph column 2 on, with
   position p as in Transport-block derivation. Filler positions count as
   NULL.
4. Block r gets E_r bits e, taken from the positions k0, k0 + 1, and on,
   wrapping from Ncb - 1 to 0 and skipping every filler position. This is
   the position sequence of Rate recovery.
5. The bits are interleaved as f[i qm + j] = e[j E_r / qm + i] for
   j < ``qm`` and i < E_r / ``qm``.
6. The f sequences of the blocks follow each other in block order, G bits
   in all.

Encoded output
~~~~~~~~~~~~~~

The G bits are written at ``out_addr`` as one run of ceil(G / 512) beats,
cut into bursts by the bus rule, with write ID 6. Bit n of the run (n = 0
first) is bit 7 - (n mod 8) of byte floor(n / 8), so the first bit is the
most significant bit of byte 0, as for decoded output. Unused bits of the
last byte are 0. Every beat has every strobe set, except the last beat,
which strobes its bytes 0 to ceil((G mod 512) / 8) - 1, or all of them when
G mod 512 is 0. Output is written for every legal descriptor, whatever the
outcome of its payload reads.

Encode completion entry
~~~~~~~~~~~~~~~~~~~~~~~

The entry is 64 bytes, written as one beat with every strobe set and write
ID 7.

===========  =======  ==============================================================
Byte         Bits     Content
===========  =======  ==============================================================
0-1          15:0     tag
2            0        desc_err (``ECST_DESC_ERR``)
2            1        read_err, a payload read had an error response (``ECST_READ_ERR``)
2            3        out_err, an output write had an error response (``ECST_OUT_ERR``)
4-5          15:0     C, 0 on desc_err
8-15         63:0     cookie
===========  =======  ==============================================================

Every other byte and bit is 0. A completion with desc_err has only the tag,
bit 0 of byte 2 and the cookie set.

Encode errors
~~~~~~~~~~~~~

=============================================  ======================================
Condition                                      Response
=============================================  ======================================
Illegal encode descriptor                      No payload read and no output write.
                                               The completion reports desc_err.
Error response on an encode descriptor read    That entry is not consumed, so
                                               ``ENC_DESC_CONS`` stays on it, and the
                                               encode ring halts
                                               (``STATUS.ENC_RING_HALTED``,
                                               ``IRQ_STATUS.ENC_RING_HALT``).
                                               Encode descriptors read before it
                                               proceed. Only an encode soft reset
                                               restarts the ring. The decode ring
                                               goes on.
Error response on a payload read               Every beat of that burst counts as
                                               zero. Encoding goes on, the output is
                                               written, and the completion reports
                                               read_err.
Error response on an output write              The completion reports out_err, and
                                               ``ENC_ERR_WRITE`` counts the
                                               completion.
Error response on an encode completion write   ``ENC_CMPL_PROD`` still advances and
                                               ``IRQ_STATUS.ENC_CMPL`` is set.
                                               ``STATUS.ENC_CMPL_WRITE_ERR`` and
                                               ``IRQ_STATUS.ENC_CMPL_WRITE_ERR``
                                               are set in the same cycle, and
                                               ``ENC_ERR_WRITE`` counts it. The
                                               entry's content is unknown.
=============================================  ======================================

Resets
------

Hard reset
~~~~~~~~~~

``i_rst_n`` low returns every register and all control state of the block
to its reset value at the next clock edge, because the reset is
synchronous. From the second cycle of ``i_rst_n`` low on, every valid and
ready output and ``o_irq`` are low, so no port accepts a transfer. The first
cycle with ``i_rst_n`` low still shows the state before the reset, and a
transfer completed in that cycle is abandoned. Transactions in flight are
abandoned as well, so you must reset the interconnect, the memories' AXI
slaves and the LLR source together with the block. A response that arrives after the
reset for a request made before it is a protocol error. A request presented
in the first cycle after ``i_rst_n`` rises is served like any later one,
although its ready may rise a cycle later.

Soft reset
~~~~~~~~~~

Each direction has a soft reset of its own. Writing 1 to
``CONTROL.SOFT_RESET`` starts a soft reset of the decode direction, and
writing 1 to ``ENC_CONTROL.SOFT_RESET`` one of the encode direction. A soft
reset touches nothing of the other direction, whose descriptor fetch,
bursts and jobs go on and complete as usual, bit for bit. The register
slave, the host arbiters, ``IRQ_STATUS``, ``IRQ_ENABLE``, every counter,
``TIME`` and ``BUDGET_RESERVE`` are reset by neither. Both soft resets can
be in progress at once, each on its own course. A soft reset proceeds in
two phases.

During the quiesce phase the direction's descriptor fetch stops and no new
burst with one of its IDs is issued. A burst that a unit decided before
the quiesce began can still appear on the bus during it, and it is served
like an outstanding one. Such a burst is either a descriptor read of the
fetch or a burst whose address is offered in the first cycle of the
quiesce, which is also the cycle in which the B response of the write that
started the soft reset is offered. Every outstanding burst of the
direction finishes: read data is accepted and discarded, write bursts
complete (their data is already held) and their responses are accepted.
Counters and interrupt causes are updated for these responses as usual.
When no burst of the direction is outstanding, the clear takes one cycle.
It returns the direction's data path, FIFOs, ring indices and status bits
to their reset values and clears its ``SOFT_RESET`` bit. A cleared
``RING_HALTED`` or ``ENC_RING_HALTED`` bit ends a ring halt.

=======================  ======================================  ======================================
Item                     Decode soft reset                       Encode soft reset
=======================  ======================================  ======================================
Started by               ``CONTROL.SOFT_RESET``                  ``ENC_CONTROL.SOFT_RESET``
Bursts waited for        host IDs 0 to 3 and every HARQ burst    host IDs 4 to 7
Also stopped             TREADY of the LLR stream is low         nothing else
Indices cleared          ``DESC_PROD``, ``DESC_CONS``,           ``ENC_DESC_PROD``, ``ENC_DESC_CONS``,
                         ``CMPL_PROD``, ``CMPL_CONS``            ``ENC_CMPL_PROD``, ``ENC_CMPL_CONS``
Status bits cleared      ``RING_HALTED``, ``CMPL_WRITE_ERR``     ``ENC_RING_HALTED``,
                                                                 ``ENC_CMPL_WRITE_ERR``
Other state cleared      HARQ busy state, waiting count of       none
                         every slot, in-flight count of every
                         cell
Kept                     ``CONTROL.ENABLE``, decode ring bases   ``ENC_CONTROL.ENABLE``, encode ring
                         and sizes, HARQ windows and enables     bases and sizes, HARQ windows,
                                                                 enables and counts
=======================  ======================================  ======================================

The stream intake's in-packet flag survives the decode soft reset, so a
packet cut by it is dropped up to its TLAST afterwards, without waiting for
a descriptor and without counting in ``ERR_TAG``.

The register slave keeps accepting reads and writes during either soft
reset, and every write takes effect as usual with one exception: a write of
a ring index register of a direction whose soft reset is in progress
(``DESC_PROD`` or ``CMPL_CONS`` for decoding, ``ENC_DESC_PROD`` or
``ENC_CMPL_CONS`` for encoding) is ignored. A soft reset is in progress
from the cycle after the write that starts it up to and including the
cycle of its clear, and a read samples its ``SOFT_RESET`` bit as 1 in
exactly these cycles. A register write takes effect in the cycle before
its B response is offered, and a read samples the register in the cycle
after its address is accepted. Writing 1 to a ``SOFT_RESET`` bit that
reads 1 has no effect. Write the indices of a direction only after its
``SOFT_RESET`` bit reads 0.

Decode jobs in flight at a decode soft reset get no completion and no
further output, soft-output or HARQ writes, and their soft output may be
partly written. A HARQ buffer whose write-back was cut between write 2 and
write 6 keeps the state UPDATING, so its next use flushes. A job whose
write 6 was already issued leaves its buffer VALID with its transmission
combined in, although the job gets no completion. After a soft reset you
must therefore resend every job that got no completion with ``harq_flush``
set, so that no transmission is counted twice. Encode jobs in flight at an
encode soft reset get no completion and no further payload reads or output
writes, and their output may be partly written. Resend them afterwards.

Because every issued write burst already holds its data, the quiesce phase
ends within the response latency of the memories and never waits on the
pipeline. In particular a soft reset does not wait for code blocks in the
decoder cores or the encoder. A block that a core is still decoding, or
whose result waits for the output unit, is dropped by the clear, and so is
a block in the encoder. After a soft reset both rings of the direction are
empty at index 0, and you restart by writing descriptors from entry 0 and
then the producer index.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests that meet
     - Outcome
   * - ``DESC_PROD`` write while a descriptor fetch is under way
     - The fetch completes and advances ``DESC_CONS``. The new value decides the next fetch. No entry is fetched twice or skipped.
   * - W1C write of ``IRQ_STATUS`` in the cycle hardware sets the same bit
     - The set wins and the bit stays 1.
   * - Write of a counter in the cycle it increments
     - The clear applies and the event still counts, so the counter holds the events of that cycle (1, or 2 for ``ERR_WRITE`` or ``ENC_ERR_WRITE`` when a completion with out_err also had a completion write error).
   * - AXI4-Lite read and write accepted in the same cycle, same or different address
     - Both are served. The read returns the value before the write.
   * - W1C write of ``IRQ_STATUS`` accepted in the same cycle as a read of ``CMPL_PROD``
     - The write clears only causes whose events the read shows. A completion that the read does not show leaves ``IRQ_STATUS.CMPL`` set.
   * - Read of a register in the cycle hardware updates it
     - The read returns the value before the update.
   * - ``CMPL_CONS`` write while a completion waits on a full ring
     - The order is free. The completion is written in that cycle or the next.
   * - Full completion ring
     - Completions wait, the pipeline backs up to the LLR stream (TREADY low) and nothing is lost.
   * - Two descriptors naming the same HARQ buffer
     - The second waits, header read included, until the first's transport block has nothing left on either HARQ channel (see HARQ transactions).
   * - Window register write while a job of the same cell is being checked
     - The order is free. The check sees the window wholly before or wholly after the write, and the write is decided against a count that includes the job if it passed.
   * - Disable of a cell while its checked jobs are still in flight
     - Taken at once. The checked jobs combine and complete as usual, and every later check of the cell fails. The count falls as they finish.
   * - Base or limit write, or an enable, while a job in flight holds a count
     - A base or limit write of the job's own cell, and an enable of a window that overlaps the job's window, are refused with SLVERR.
   * - Count given back in the cycle a check of the same cell passes
     - Both apply, so the count is unchanged.
   * - Ring index write of a direction during its own soft reset
     - Ignored, so the indices stay cleared. Every other write is accepted and applied at once.
   * - ``DESC_PROD`` or ``CMPL_CONS`` write during an encode soft reset, ``ENC_DESC_PROD`` or ``ENC_CMPL_CONS`` write during a decode soft reset
     - Applied as usual, because the index belongs to the other direction.
   * - Soft reset while a HARQ, output or soft-output write burst is in flight
     - The burst completes, because its data was held before its address.
   * - Soft reset during a packet
     - TREADY is low until the clear, then the rest of the packet is dropped up to TLAST.
   * - Host output, completion, soft-output, encoded output and encode completion writes
     - Arbitrated a whole burst at a time, round robin. Completions follow the completion rule of their direction.
   * - Soft reset while a code block drains its soft values or while they are read out
     - The drain and the read-out are dropped with the data path. Soft-output bursts already issued complete.
   * - HARQ transactions of different transport blocks
     - The order is free unless they name the same buffer.
   * - Both decoder cores finish a code block in the same cycle, or the later block finishes first
     - The output unit takes the older block first. The other core holds its result until then, so output writes and completions stay in descriptor order.
   * - ``TIME`` write in any cycle
     - The written value replaces the count of that cycle, and the next cycle reads it. Deadline comparisons and end-time stamps then use the new time base.
   * - Both cores take a code block of the same slot in one cycle
     - The waiting count of the slot takes the smaller blocks_after of the two.
   * - ``BUDGET_RESERVE`` write while blocks are being decoded
     - The reserve follows the new value within AGE cycles, and a decision in between uses either value.
   * - Soft reset while budgeted blocks are waiting or being decoded
     - The waiting counts are cleared with the data path. ``TIME`` keeps counting and ``BUDGET_RESERVE`` is kept.
   * - Decode descriptor reads, encode descriptor reads and payload reads
     - Arbitrated a whole burst at a time, round robin. The order between the directions is free, and within each direction it is as stated for that direction.
   * - Read data of different IDs interleaved beat by beat
     - Each beat goes to the source of its RID. Results do not depend on the interleaving.
   * - Soft reset of one direction while the other direction's jobs run
     - The other direction's descriptor fetch, bursts and jobs go on and complete bit for bit. The host arbiters keep serving them.
   * - Decode and encode soft resets in progress at the same time
     - Each waits for the bursts of its own IDs and clears in its own cycle.
   * - ``CONTROL`` write while the encode direction runs, or ``ENC_CONTROL`` write while the decode direction runs
     - Each register holds only its own direction's bits, so the other direction is unaffected.
   * - Decode ring waiting for a missing LLR packet while encode jobs are posted
     - The encode jobs are fetched, encoded and completed as usual.
   * - Full encode completion ring
     - Encode completions wait, the encode pipeline backs up to its payload reads, and nothing is lost. The decode direction is not affected.
   * - ``ENC_DESC_PROD`` write while an encode descriptor fetch is under way
     - As for ``DESC_PROD``: no entry is fetched twice or skipped.
   * - ``ENC_CMPL_CONS`` write while an encode completion waits on a full ring
     - The order is free. The completion is written in that cycle or the next.

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Condition
     - Target
   * - BG1, Zc 384, E 9600, Qm 8, rv0 new data, 6 fixed iterations, back-to-back 8-block transport blocks, 120-cycle memory latency, ``DEC_CORES`` = 1
     - At most 704 cycles per code block (4 Gb/s of decoded bits at 333 MHz)
   * - Same, ``DEC_CORES`` = 2
     - At most 352 cycles per code block (8 Gb/s)
   * - Same with 12 fixed iterations, ``DEC_CORES`` = 2 against 1
     - At most 0.55 times the cycles per code block of one core
   * - BG1, every extension row active, ``DUAL_ISSUE`` = 0
     - At most 1.1 times the circulants issued plus 8 cycles per iteration
   * - Encoding: BG1, Zc 384, E 9600, Qm 8, rv0, back-to-back 8-block transport blocks, 120-cycle memory latency
     - At most 128 cycles per code block
   * - Encoding: same with E = Ncb = 25,344, every extension row run
     - At most 352 cycles per code block
   * - Decoding with encode jobs running at the same time
     - The decode figures above, apart from the host-master sharing of Bus rules
