Yuma-LDPC microarchitecture
===========================

Unit channels
-------------

Every channel is a valid/ready handshake named ``<name>_valid``,
``<name>_ready`` and ``<name>`` (the payload, a package struct). A transfer
happens in a cycle with both valid and ready high. Valid never depends
combinationally on ready, and a payload is held stable while valid is high
and ready low.

==============  ===================  ==============  ==============  =====================================
Channel         Payload              From            To              Notes
==============  ===================  ==============  ==============  =====================================
tb_ing          ym_tb_ctx_t          ym_front        ym_ingress      one per transport block, desc_err too
tb_harq         ym_tb_ctx_t          ym_front        ym_harq         one per transport block, desc_err too
tb_out          ym_tb_ctx_t          ym_front        ym_out          one per transport block, desc_err too
cb_rrec         ym_cb_ctx_t          ym_front        ym_rrec         one per code block of a legal job
ing_done        ym_tb_done_t         ym_ingress      ym_front        err = length error
seg             ym_seg_t             ym_ingress      ym_rrec         row segments in the specified order
drain_blk       ym_blk_t             ym_rrec         ym_harq         before the words of each block
drain_word      ym_word_t            ym_rrec         ym_harq         8-bit soft values
ch_blk          ym_blk_t             ym_harq         ym_chbuf        rx_map = stored OR received columns
ch_word         ym_word_t            ym_harq         ym_chbuf        8-bit combined values
harq_done       ym_tb_done_t         ym_harq         ym_front        err = HARQ read or write error
dec_blk         ym_dec_blk_t         ym_chbuf        ym_dec          one per core, a side with its block
dec_res         ym_cb_result_t       ym_dec          ym_out          one per core, before the columns
dec_col         see below            ym_dec          ym_out          one per core, Kb columns in order
order           core index           ym_chbuf        ym_out          push and full, one per dispatch
cb_status       ym_cb_status_t       ym_out          ym_front        one per block, in order
out_done        ym_tb_done_t         ym_out          ym_front        after every output write response
tb_soft         ym_tb_ctx_t          ym_front        ym_soft         one per legal job with soft_en
soft_done       ym_tb_done_t         ym_soft         ym_front        err = soft write error, after every
                                                                     soft write response
==============  ===================  ==============  ==============  =====================================

``dec_col`` carries ``dec_col_data`` (Z_MAX bits, lane l is bit col Zc + l,
lanes at or above Zc are 0), ``dec_col_index`` (5 bits) and
``dec_col_last``.

Drain order
-----------

ym_rrec drains, in ascending CB column order, every kernel column (CB
columns 0 to 23 for BG1, 0 to 11 for BG2) and every other column in the
received map. A column is ceil(Zc / 64) words, word w holding positions
64 w to 64 w + 63 in lanes 0 to 63, lanes at or above Zc being 0.
``col_last`` marks the last word of a column and ``blk_last`` the last
word of the block. ym_harq inserts the columns valid only in the stored map
at their place in the column order, so ym_chbuf sees every kernel column
and every column of stored OR received in ascending order.

A kernel_final block drains in two parts. The block header and the kernel
columns go out as soon as the fill has written every position below the
kernel end, while the rest of the block is still being received, and the
drain then waits at the first extension column until the fill ends. The
fill keeps priority on the soft-buffer read ports, and the drain takes a
bank only in a cycle in which the fill does not read it.

Channel-buffer read ports
-------------------------

ym_chbuf has two read ports for each decoder core. Port 0 reads the kernel bank
(CB columns 0 to 23 for BG1, 0 to 11 for BG2), port 1 the extension bank.
Each has ``i_ch_rd<N>_en``, ``i_ch_rd<N>_side``, ``i_ch_rd<N>_col`` (CB
column, 7 bits) and returns ``o_ch_rd<N>_data`` (Z_MAX by 6 bits, lane l at
bits 6 l + 5 to 6 l) in the next cycle. Punctured columns 0 and 1 are not
stored, and the decoder supplies zeros for them itself. ``i_dec_release``
with ``i_dec_release_side`` hands a side back after the decoder has read the
last value it needs.

``o_side_complete`` has one bit per side, high while the side holds a block
whose last column is written. A kernel_final block is offered on
``dec_blk`` once its last kernel column is written, so the decoder can own a
side whose extension columns are still loading. ym_sched holds the first
circulant of every extension layer until the bit of its side is high, so
port 1 never reads an incomplete side. A release can come before the load
ends, and the side is then freed when its last column is written.

Soft reset
----------

ym_front drives ``o_srst_quiesce`` from the moment SOFT_RESET is written
until the clear. While it is high no unit starts a new AXI burst or accepts
stream data, every unit still completes the bursts it has issued, and every
unit with an AXI port reports ``o_axi_idle`` when none is outstanding. When
every ``o_axi_idle`` is high, ym_front drives ``o_srst_clear`` for one cycle,
and every unit returns its data path, FIFOs and counters to the reset state
in that cycle, except the stream intake's in-packet flag. A unit that issues
write addresses holds the whole burst's data before it issues the address,
so a quiesced pipeline can never stall a burst that has started.

In the clear cycle ym_dec accepts no block on ``dec_blk`` and offers
nothing on ``dec_res`` and ``dec_col``, so no transfer on these channels
straddles the clear.

ym_srst waits for the AXI masters only. A core that waits for an incomplete
side or for ym_out never holds the soft reset off, and the clear resets
every core together with the channel-buffer pool, both order queues and
ym_out.

Decoder cores
-------------

The default build has two decoder cores (``DEC_CORES`` 2), each a whole
ym_dec in the generate loop ``g_core`` of ym_top, unchanged inside. The
all-out build has one core and behaves as the single-core design with its
ping-pong buffer. The front end up to ym_harq is shared and still delivers
one code block at a time in descriptor order.

ym_chbuf holds a pool of ``DEC_CORES`` + 1 sides, each with its own kernel
bank, extension bank and side state machine. The loader fills the free
side with the lowest index and appends that index to a load-order queue
when the block's load starts. Only the side at the head of the queue is
offered, so no block is dispatched ahead of an older one. With two cores
the block goes to the lowest-numbered core that holds no side, that is, one
that has released the side of every block it was given. Such a core may
still hold a decoded block that waits for the output unit, and it decodes
the new block meanwhile. With one core every block goes to core 0 as
before, into its holding register while it decodes the previous one. A core still sees two local slots
on its 1-bit ``side`` ports and alternates them, and ym_chbuf maps each slot
to a pool side. Each core selects its read data by a registered pool-side
index of its own.

The two banks of a side change hands separately. The kernel bank follows
the loader until its last kernel column is written and then the owning
core. The extension bank follows the loader until the side is complete. A
core that takes a kernel-final side early therefore reads the kernel bank
while the loader still writes the extension bank, and an assertion checks
that the loader and a core never drive one bank in the same cycle.

At every dispatch ym_chbuf pushes the core index into the dispatch-order
FIFO of ym_out_sel, which has 2 ``DEC_CORES`` entries because a core holds
at most one block in decoding and one in its hard-decision snapshot.
ym_chbuf does not dispatch while the FIFO is full. ym_out takes the next
block only from the core at the head of the FIFO and pops the entry at the
block's last column, while the other core waits with its result. The head
core depends on no other core, so ym_out always makes progress, and code
blocks, completions and the transport-block CRC stay in descriptor order.

Iteration budget
----------------

ym_budget is shared by the cores. It holds ``TIME``, a 32-bit counter that
only ``i_rst_n`` resets and that a register write loads, and one waiting
count per slot index. When a core's scheduler starts a block, the count of
the block's slot takes the block's blocks_after, which ym_cb_gen formed as
C - 1 - r + ``slot_blocks_after``. The report comes at the start and not
at the dispatch, because with one core the dispatched block waits in the
scheduler's holding register and must still count as waiting. Each core
reports the slot of the block its scheduler runs, and ym_budget returns
that core's reserve,
ceil(W / ``DEC_CORES``) times ``BUDGET_RESERVE``, from a registered add and
shift, a registered multiply and a registered product. A soft reset clears
the counts and leaves ``TIME`` counting.

ym_sched computes T_iter when it takes a block, from the active-row map and
the tables ``ROW_DEG``, ``ITER_STALL_WRAP``, ``ITER_STALL_NEAR`` and
``ITER_STALL_FAR``, over a few pipeline stages that
finish long before the first full iteration ends. For the block it runs it
evaluates deadline - (TIME + T_iter + T_TAIL + reserve) in every cycle, with
registered operands, a carry-save tree and one carry-propagate add, and
registers the sign. The generator reads that bit when it would start the
next full iteration. A stop ends the block at that step, exactly as the
iteration limit does, so the check adds no cycle. Because the layer-queue
entry of the iteration's last layer can already be in ym_term, the stop
reaches ym_term per block tag together with its iteration number, and
ym_term treats the matching iteration end as the last one. ym_term sets the
result's budget-stop bit when the verdict of that iteration fails.

ym_out stamps ``TIME`` when it takes a block's last column, compares it
with the deadline in the next cycle and passes the end time, the late bit
and the budget-stop bit to the completion logic with the block's status.
ym_cmpl ORs the late bits into deadline_miss, keeps the last block's end
time and collects the budget-stop bits in bytes 224 to 242 of the entry.

Decoder
-------

ym_dec contains ym_sched, ym_app, ym_cnu, ym_term and the ym_shift
instances of the read and write paths. ym_shift takes ``i_zc``,
``i_shift`` and ``i_up_shift`` and returns the rotated lanes two cycles
after ``i_valid``. ``i_up_shift`` must equal zc - shift, and the caller
supplies it from a register of its own, because a subtraction in front of
the wide first-stage select was the tightest path of the core. An
assertion in ym_shift checks the relation for every valid input.

The c2v record store of ym_cnu keeps, per row and lane, min1 and min2 as
5-bit magnitudes after scaling (0 to 31, the c2v limit), the 5-bit
slot of idx and the sign of the message to the row's extension column,
16 bits a lane. The last bit serves only the soft-output drain, which
rebuilds an extension column's c2v from the record without the sign
store. The signs are kept in a store of their own,
one bit a lane.

Soft-output export
------------------

A block with ``soft_en`` runs in ym_dec as any other, except that its
scheduler starts no iteration before the previous verdict is known when
early termination is on. When it ends, ym_drain raises ``o_soft_req`` with
the block's context once every layer write of the block is done and its
side is complete. After ``i_soft_grant`` it walks the kernel columns from 2
on and the extension columns of the active rows, one per cycle. Kernel
columns go through the core's first read stage and a read shift network
at rotation 0, with the channel values from the side. Extension columns
take their channel values from the side and their c2v from the row's
record, and every extension circulant has shift 0, so they need no
rotation. The core releases its side and takes its next block only after
the last drained column.

ym_soft holds the soft-order queue (ym_soft_order, 2 ``DEC_CORES``
entries of core indices), pushed at every dispatch of a block with
``soft_en``. It grants the core at the queue head when the export buffer
is free and the head's transport-block record has arrived, and pops the
entry at the drain's last column. The dispatcher of ym_chbuf holds off
while the queue is full.

=================  ================================================================
Stage              Function
=================  ================================================================
ym_soft_pack       places each column at its lane offset (column c starts at
                   position (c - 2) Zc) and writes its words into eight banks by
                   word index modulo 8. The word a column shares with the next one
                   is held in flops and written whole, because the macros have no
                   write mask.
export buffer      396 words of 512 bits, eight banks of ym_ram_1rw (two
                   fakeram7_64x256 macros each).
ym_soft_match      walks the block's E positions from k0 in de-interleaver row
                   order, cuts each 64-offset row segment at the filler start and
                   at the wrap at Ncb, and reads each run from two banks.
ym_soft_ilv        collects the Qm row segments of one round in flops and gathers
                   them into chunks of 64 values in packet order.
ym_soft_wr         packs chunks into beats, so that a block starts where the
                   previous one ended, stages 16 beats, cuts bursts by the bus
                   rule, keeps at most 8 bursts outstanding and reports each
                   transport block after its last write response.
=================  ================================================================

The next drain is granted only after the read-out has issued the last
read of the previous block, so one buffer suffices. The grant waits for
the transport-block record because the rate matcher needs Qm before the
first run.

Host write port
---------------

ym_out (ID 1), the completion writer in ym_front (ID 2) and ym_soft (ID 3)
each drive an AXI4 write request (AW, W, B) into ym_host_wr_arb, which
grants whole bursts round robin, keeps write data in address order and
routes each response by ID. A source raises its write address only when
it holds every beat of the burst, and an assertion per source checks that
its write data never pauses between the first and the last beat of a
granted burst. Without this rule a burst of ym_out that needs the next
code block could hold the channel while that block's drain waits for
ym_soft's writes.
Descriptor reads (ID 0) use the read channels of m_axi_host directly.

Library modules
---------------

==================  ================================================================
Module              Ports
==================  ================================================================
ym_fifo             WIDTH, DEPTH; i_clk, i_rst_n, i_clr, i_valid, o_ready, i_data,
                    o_valid, i_ready, o_data, o_count. Flops, first word fall-through.
ym_skid             WIDTH; i_clk, i_rst_n, i_clr, i_valid, o_ready, i_data, o_valid,
                    i_ready, o_data. Full-rate register slice.
ym_ram_1r1w         WIDTH, DEPTH; i_clk, i_we, i_waddr, i_wdata, i_re, i_raddr,
                    o_rdata. Read data one cycle after i_re. Macros above 4096 bits.
ym_ram_1rw          WIDTH, DEPTH; i_clk, i_en, i_we, i_addr, i_wdata, o_rdata. Read
                    data one cycle after i_en with i_we low. Macros above 4096 bits.
ym_host_wr_arb      see Host write port (three sources).
==================  ================================================================
