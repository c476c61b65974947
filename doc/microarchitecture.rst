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

HARQ release and stored maps
----------------------------

ym_harq keeps two transport-block slots and gives each slot back in
descriptor order when ym_front takes its ``harq_done`` record. The record is
offered only after the slot's header read has returned its last beat, the
combine has consumed every stored beat (so no stored-data read is due or
outstanding), and every write issued for the slot has its response. An error
response on the UPDATING write therefore does not end the slot early: the
stored-data reads of the later blocks still run, and the slot, with the busy
rule of its buffer, lasts until their last beat.

In the cycle after a slot with ``harq_en`` and without ``desc_err`` is given
back, ym_harq pulses ``o_part_release`` for one cycle with the job's
``harq_cell`` on ``o_part_release_cell``, and the partition unit gives the
cell's in-flight count back. A job that failed the partition check arrives
with ``desc_err`` set and ``harq_acc_err``, has no HARQ traffic and gives no
pulse. A clear drops a waiting record without a pulse, because the decode
soft reset clears every count.

The stored-column reader clears the bits of each stored map above the
graph's columns (bit 66 and up for BG1, bit 50 and up for BG2) as it takes
the map from the header's RAM. Reads, the map passed to the combine and the
new map written back all use the cleared map, so stray bits in a header
never lead a read past the buffer or survive the next write of the maps.

Soft reset
----------

Each direction has a soft-reset sequencer (ym_srst), in ym_front for
decoding and in ym_enc_front for encoding. Neither waits for the other. The
sequencer drives ``o_srst_quiesce`` from the cycle after its SOFT_RESET bit
is written until the clear. While it is high no unit of the direction starts
a new AXI burst or accepts stream data, every unit still completes the
bursts it has issued, and every unit with an AXI port reports ``o_axi_idle``
when none is outstanding. A data or completion burst whose address the host
arbiter has not taken does not count, because the arbiter's block mask keeps
it off the master and the clear drops it. After a settle cycle, once every
idle flag of the direction is high, the sequencer drives ``o_srst_clear``
for one cycle. Every unit of the direction returns its data path, FIFOs and
counters to the reset state in that cycle, except the stream intake's
in-packet flag. A unit that issues write addresses holds the whole burst's
data before it issues the address, so a quiesced pipeline can never stall a
burst that has started. The Soft reset part of Downlink encoder compares the
two directions.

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

A core keeps the state of two blocks, each under a 1-bit tag that alternates
from block to block: the block parameters, the c2v records, the flush,
verdict and budget-stop bits of ym_sched_end and the decided and handed-off
flags of ym_term. Because ym_term has one hard-decision snapshot, ym_sched
holds the first circulant of a block's first-iteration last layer at issue
until the block before it has handed its last column to the output unit. A
block start takes the tag of the block before the previous one and clears
that tag's state, so the scheduler starts a block only once the guarded
circulant of the previous block has left the table stages. The older block
of the tag is then handed off. The start waits one or two cycles for this
only when a block ends in its first iteration on a group of at most four
circulants.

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
                   order through ym_rm_select, 64 positions per segment, and
                   reads each run from two banks (see Shared rate matching).
ym_rm_ilv          collects the Qm row segments of one round in flops and gathers
                   them into chunks of 64 values in packet order.
ym_soft_wr         packs chunks into beats, so that a block starts where the
                   previous one ended, and writes them through ym_wr_run (see
                   Shared write-out).
=================  ================================================================

The next drain is granted only after the read-out has issued the last
read of the previous block, so one buffer suffices. The grant waits for
the transport-block record because the rate matcher needs Qm before the
first run.

HARQ partitioning
-----------------

ym_part sits between ym_derive and the fork to the unit queues in ym_front.
It holds the windows of the HARQ_CELLS cells (a 52-bit base and limit page,
an enable bit and an 8-bit in-flight count each), checks each transport
block against the window of its cell and decides every write of a window
register. A record stays in the derivation's output register while it is
checked, so ym_part holds no copy of it, and the fork takes it together with
the check's result. The check takes three cycles per transport block, which
the descriptor prefetch hides, so no code block waits for it. A record that
needs no check (an illegal descriptor, or harq_en 0) goes to the fork in the
cycle after it is taken.

=====  ==========================================================================
Cycle  Work
=====  ==========================================================================
0      The record is taken. The window of its cell is latched, and the pages past
       the offset's page that the buffer reaches are formed from C W times 66 or
       50 and the offset within its page, in 64-byte units.
1      The low 28 bits of limit - base - offset page - pages are summed and the
       low 26 bits of the address page base + offset page are added.
2      The high parts of both sums finish. The check passes when the cell is below
       HARQ_CELLS, its window is enabled and the difference is not negative. The
       count of the cell takes a pass in this cycle.
3      The record goes to the fork with the HARQ address base × 4096 + offset in
       place of harq_addr, or with harq_acc_err set and its derived values 0.
=====  ==========================================================================

The difference is taken in 55-bit arithmetic, so an offset near 2^64 or a
window that ends at 2^64 never wraps. A job that fails its check goes to
every unit as a descriptor error, so none of them runs it, and ym_cmpl
writes its completion with harq_acc_err and counts it in ERR_HARQ_ACC.

ym_regs hands every write of a window register of a cell below HARQ_CELLS to
ym_part and gives B only with ym_part's answer, OKAY or SLVERR. A base,
limit or disable write is decided in its first cycle, and an enable after a
scan that loads one window per cycle and compares it in the next, so it takes
HARQ_CELLS + 2 cycles. ym_part takes a new record only while no scan runs,
and starts a write only while no record is between its cycles 0 and 2, with
the record first when both arrive together. A check therefore reads and
counts against one state of the windows, and a write sees every pass decided
before it.

ym_harq pulses ``i_part_release`` with the cell once per transport block that
passed its check, when the block has nothing left on either HARQ channel. A
pass and a release of the same cell in one cycle leave the count as it was.
The clear of a decode soft reset sets every count to 0 and keeps the
windows, and the encode soft reset does not reach ym_part.

Host master
-----------

Both directions share ``m_axi_host`` through two arbiters in rtl/lib, which
take their sources as arrays of ``SOURCES`` entries, each with an ID
(``SOURCE_IDS``) and a bit of the block mask ``i_block``. ym_top connects
the sources in this order and drives the mask bits from the quiesce of each
direction:

=======  =====  ======================================  ==  ==================
Channel  Index  Source                                  ID  Blocked during
=======  =====  ======================================  ==  ==================
read     0      decode descriptor fetch (ym_front)      0   never
read     1      encode descriptor fetch (ym_enc_front)  4   never
read     2      payload reads (ym_enc_in)               5   encode quiesce
write    0      ym_out                                  1   decode quiesce
write    1      completion writer of ym_front           2   decode quiesce
write    2      ym_soft                                 3   decode quiesce
write    3      ym_enc_out                              6   encode quiesce
write    4      completion writer of ym_enc_front       7   encode quiesce
=======  =====  ======================================  ==  ==================

Both arbiters grant a whole burst at a time, round robin from the source
after the last one granted. A blocked source gets no new grant, and a
request that it leaves up is dropped by the clear of its direction. The
descriptor fetches are not blocked, because a fetch waits for every request
it has raised, and a request blocked just as the quiesce starts would hold
its soft reset off forever.

ym_host_wr_arb registers the granted address and pushes the source index
into a 4-entry order FIFO, which selects the source of the write data. Data
therefore follows address order, and at most four granted bursts wait for
their data. ``o_m_axi_host_bready`` comes from a register that is low in
reset and in the first cycle after it, and high from then on. Each response is taken into a
register with its BRESP and goes from there to the source whose ID equals
BID, one cycle after the port. A BID that matches no source goes to source
0. The writers (ym_wr_run in ym_out, ym_soft and ym_enc_out, ym_ring_wr in
both completion writers) take a response in the cycle it is offered, and an
assertion of the arbiter checks this. A source raises its write address only
when it holds every beat of the burst, and an assertion per source checks
that its write data never pauses between the first and the last beat of a
granted burst. Without this rule a burst of ym_out that needs the next code
block could hold the channel while that block's drain waits for ym_soft's
writes.

ym_host_rd_arb has no address register. The chosen request reaches the
master in the cycle its source raises it. A lone source thus sees no extra
cycle, and decode descriptor reads keep the timing they had without the
encoder. Each source holds its request in a register, which keeps this path
short. When the master stalls a request, the choice is locked from the next
cycle and the request stays on the master even if its source is blocked
meanwhile, because AXI does not allow a valid address to be withdrawn. The
encode soft reset waits while the payload reader's ``o_ar_held`` is set,
because its clear would otherwise withdraw a request that the master has
already seen. ``o_m_axi_host_rready`` comes from such a register as well.
Each beat is taken into a register with its RID, RDATA, RRESP and RLAST, and
goes from there to the source whose ID equals RID, one cycle after the port.
Bursts of different IDs can interleave. Data of an unknown ID is accepted
and dropped. A source issues a read only when it has room for all of its
beats, so it takes every beat routed to it, which an assertion of the
arbiter checks, and the stage costs no rate.

Neither arbiter has a combinational path from a host master input to a host
master output. The sources count a burst as outstanding until its last beat
or its response leaves the arbiter's register, so ``o_axi_idle`` and the
fetch and completion idle flags stay low while a response is held there, and
a soft reset cannot clear a source that still has one coming.

Shared write-out
----------------

In the write path ym_out, ym_soft_wr and ym_enc_out only pack their streams
into 512-bit beats. The rest is one library module, ym_wr_run, that each of
them instantiates:

===========  ===========================================  ===========  =========
Instance     Packing in front                             STAGE_DEPTH  HAS_CHECK
===========  ===========================================  ===========  =========
ym_out       decoded columns to beats, TB CRC check       32           1
ym_soft_wr   64-value chunks to beats                     32           0
ym_enc_out   128-bit chunks to beats                      32           0
===========  ===========================================  ===========  =========

A run is the output of one transport block. Its record (first beat address,
beat count, bytes of the last beat with 0 for 64, and a skip flag for a run
without writes) arrives before its beats. Two records are held, which lets
the next run be staged while the bursts of the previous one are still being
issued. ym_out sets the skip flag for desc_err jobs. Beats that follow the
run's last beat up to ``i_beat_last`` are taken and dropped, so that ym_out
can pass the TB CRC bits that follow the payload through its packer into the
CRC check without writing them.

The beats are written into a stage, a ym_ram_1r1w of ``STAGE_DEPTH`` beats
(twelve fakeregfile_32x46 macros at 32 beats). A burst is cut at every
16-beat address boundary (1 KB) and at the end of the run, one cycle ahead
of its grant. It is granted only when all of its beats are staged and none
is claimed by an earlier burst, fewer than 8 bursts are outstanding and the
direction is not quiesced. The beat address is kept as a 16-bit low part and
a high part incremented a cycle ahead, to keep wide adders out of the issue
loop. Staged beats are read into a 4-entry W FIFO, and the last beat of the
run gets strobes for its tail bytes only.

Each instance has one write ID, and AXI returns its responses in issue
order. An 8-entry FIFO marks the last burst of each run, the error responses
of a run are ORed up to that burst, and the outcome (``ym_tb_done_t``, err
for any error response) leaves in run order after the run's last response.
With ``HAS_CHECK`` the outcome also waits for the run's check result, which
ym_out uses for the TB CRC verdict.

The packer's ready comes from a registered room flag, not from the stage
count, to keep a flop on that path. The flag is exact, but an entry freed by
a read is seen one cycle late, which costs one beat of depth. The stage
holds two full bursts because a burst goes out only when all of its up to 16
beats are staged, and the next burst must fill while the previous one is
read out. With 32 beats the packer keeps one beat per cycle in spite of the
lagging flag.

``o_axi_idle`` is high when no granted burst is outstanding.

Shared rate matching
--------------------

Rate recovery and the two rate matchers visit the same circular-buffer
positions, so they share one position walk. Each unit keeps its own
packing and buffering in front of it and behind it. The walk and its
helpers are in rtl/lib:

============  ======================================================  ==========================
Module        Function                                                Used by
============  ======================================================  ==========================
ym_rm_pkg     the position type (non-filler index v with its          every module below
              distances to the filler start and to the wrap) and its
              constructor
ym_rm_geom    the filler range clipped at Ncb, the non-filler length  ym_rrec, ym_rm_select
              L and the non-filler index of k0, four cycles after
              its inputs
ym_rm_walk    the walker's position, segment count, lane and row,     ym_rrec_walk, ym_rm_select
              the position at which each of up to 8 rows stopped,
              and the cut of each segment into runs at the filler
              start and at the wrap, one run per cycle
ym_rm_select  the setup of a block (E / Qm, the row step modulo L,    ym_soft_match, ym_enc_rm
              the row starts), which can run while the previous
              block is walked, and the walk of its rows round by
              round through ym_rm_walk
ym_rm_ilv     the Qm-row interleaver of one round, over a segment     ym_soft, ym_enc_rm
              width (``LANES``) and an element width (``ELEM_W``)
============  ======================================================  ==========================

==============  =====  =======  ===============================================================
Instance        LANES  Element  In front and behind
==============  =====  =======  ===============================================================
ym_rrec_walk    64     8 bits   row segments of the LLR stream in, runs to the read-modify-write
ym_soft_match   64     8 bits   runs read from two of eight export-buffer banks, 8-entry
                                segment FIFO, ym_rm_ilv toward ym_soft_wr
ym_enc_rm       128    1 bit    runs read from the codeword buffer, 8-entry segment FIFO,
                                ym_rm_ilv and a bit reversal toward ym_enc_out
==============  =====  =======  ===============================================================

A segment is loaded into ym_rm_walk either at a given position or at the
position where its row stopped. The rate matchers load row 0 of a block at
its computed start and every later segment from its row's stored position.
Rate recovery learns its rows from the stream instead: row 0 starts at k0,
and a new row of round 0 starts one row step after the previous row's
start. ym_rrec_walk forms that start by parallel sums, with a bit-serial
remainder under heavy repetition, and loads it directly. When the run that
ends a row's segment and the load of that row's next segment fall in the
same cycle (Qm 1), the walk takes the ending run's position instead of the
stored one.

Downlink encoder
----------------

The encode direction is a pipeline of five units in rtl/enc. It shares only
the register slave, the host master and the interrupt with the decode
direction. Code blocks pass through it one at a time in encode-descriptor
order, from ym_enc_in through ym_enc_core to ym_enc_rm by two pairs of
sides.

=============  ===================================  ==============================================
Unit           Contains                             Function
=============  ===================================  ==============================================
ym_enc_front   ym_desc_fetch, ym_derive,            Fetches encode descriptors (ID 4), derives and
               ym_cb_gen, ym_enc_cmpl               checks each job, forks the legal ones into the
                                                    pipeline and writes completions (ID 7).
ym_enc_in      ym_enc_in_rd, ym_enc_in_seg,         Reads the payload (ID 5), attaches the CRCs,
               ym_enc_in_crc, ym_enc_in_col         segments and writes information columns.
ym_enc_core    ym_enc_core_setup, ym_enc_core_gen,  Encodes one circulant per cycle and writes the
               ym_enc_core_dp, ym_enc_core_wr,      circular buffer into the codeword buffer.
               ym_enc_ibuf, ym_enc_cwbuf
ym_enc_rm      ym_rm_select, ym_rm_ilv              Selects E bits per block and interleaves them.
ym_enc_out     ym_wr_run                            Concatenates the blocks' bits into the output
                                                    run and writes it (ID 6).
=============  ===================================  ==============================================

==============  ===================  ============  ============  ======================================
Channel         Payload              From          To            Notes
==============  ===================  ============  ============  ======================================
tb_enc_in       ym_tb_ctx_t          ym_enc_front  ym_enc_in     one per legal transport block
tb_enc_out      ym_tb_ctx_t          ym_enc_front  ym_enc_out    one per legal transport block
enc_cb          ym_enc_cb_t          ym_enc_front  ym_enc_in     one per code block, in order
enc_in_done     ym_tb_done_t         ym_enc_in     ym_enc_front  err = payload read error
enc_blk         ym_enc_cb_t          ym_enc_in     ym_enc_core   with ``enc_blk_side``, a complete
                                                                 information side
enc_cw          ym_enc_cb_t          ym_enc_core   ym_enc_rm     with ``enc_cw_side``, a complete
                                                                 codeword side
enc_bits        128 bits and count   ym_enc_rm     ym_enc_out    first bit at bit 127, with
                                                                 ``blk_last`` and ``tb_last``
enc_out_done    ym_tb_done_t         ym_enc_out    ym_enc_front  err = output write error
==============  ===================  ============  ============  ======================================

Besides the channels, ym_enc_in writes the information buffer inside
ym_enc_core (``info_we``, ``info_side``, ``info_col``, ``info_data``, lane l
of column j being bit j Zc + l of the block), and ym_enc_rm reads the
codeword buffer (``cw_rd_en``, ``cw_rd_side``, ``cw_rd_word``), which
returns ``{word w + 1, word w}`` exactly ``ENC_CW_RD_LAT`` (2) cycles later.
``info_release`` and ``cw_release`` with their side bits hand the sides
back.

Front end
~~~~~~~~~

ym_enc_front forces the decode-only fields off before ym_derive (harq_en,
compand, soft_en and budget_en 0, max_iter 1, pre_iter 0) for the derivation
to check only what encoding uses, and it adds the encode checks (tb_addr
alignment, K' mod 8 with C above 1) after it. A record is forked only when
each receiver has room: both unit queues, the 8-entry completion queue and,
for a legal job, ym_cb_gen and a 2-entry Qm queue. The completion queue
therefore bounds the transport blocks in flight to 8. Illegal jobs enter the
completion queue only. The Qm queue beside ym_cb_gen supplies Qm to each
``ym_enc_cb_t``, because ``ym_cb_ctx_t`` has no such field.

ym_enc_cmpl writes the entry at the head of its queue once the entry has
desc_err or both reports have arrived, the ring has room and fewer than 4
completion writes are outstanding. Room is counted from the issue index. An
entry written but not yet answered therefore already occupies its slot.
``ENC_CMPL_PROD`` advances, and the events fire, at each write response. The
error flags of each entry wait in a FIFO until then. This ring write is the
library module ym_ring_wr, which the decode completion writer ym_cmpl uses
as well with its 4-beat entries. Both writers keep their report inputs from
taking a report in the cycle of their direction's clear.

Payload input
~~~~~~~~~~~~~

ym_enc_in_rd reads each transport block in bursts by the bus rule, with at
most ``ENC_PAYLOAD_BURSTS`` (4) outstanding. It issues a burst only when the
64-beat read buffer has credit for all of its beats, and it takes the next
transport block as soon as the last burst of the current one is issued. A
burst is released to the CRC stage only when all of its beats are in, so an
error response on any beat zeroes the whole burst. The 1 KB part of the
address is incremented a cycle ahead, because a 54-bit carry chain does not
fit in the issue cycle.

ym_enc_in_seg passes one beat per cycle through three beat-wide CRC engines
(ym_enc_in_crc): CRC24A and CRC16 for the transport block, both computed and
one chosen at the end, and CRC24B for the code blocks. An engine takes the
pad of a partial last beat out by a multiplication by x^(-8p) for p pad
bytes, which lets a message end at any byte. A beat that ends one code block
and starts the next goes through the CRC24B engine twice and takes two
cycles.

The last block of a segmented transport block ends with the TB CRC, which is
known only after the last payload beat. Its CRC24B is therefore computed
over its payload bytes alone, and ym_enc_in_col extends it over the 24 TB
CRC bits before it writes the tail. A segmented transport block is longer
than 3824 bits, so that TB CRC is always CRC24A.

ym_enc_in_col writes one Zc-lane column per cycle from a window of two
beats: the payload lanes, then the tail (the TB CRC and CRC24B where they
apply), then zero fillers, up to all Kb columns (22 for BG1, 10 for BG2).
The lane counts of each column are found a column ahead. The side is offered
on ``enc_blk`` in the cycle after its last column is written.

Side ownership
~~~~~~~~~~~~~~

=============  =====================  ===============================  =================================
Side pair      Owners in turn         Taken when                       Freed when
=============  =====================  ===============================  =================================
Information    ym_enc_in_col, then    A block context arrives and the  The core's generator has issued
               ym_enc_core            next side in turn is free.       the block's last circulant and
                                                                       its writer has copied the last
                                                                       systematic column.
Codeword       ym_enc_core, then      The core accepts a block on      The read data of the block's
               ym_enc_rm              ``enc_blk`` and the next side    last run is back in ym_enc_rm.
                                      in turn is free.
=============  =====================  ===============================  =================================

Both pairs alternate strictly, so blocks keep their order and each side
carries its block's context. A codeword side goes from the core (written
column by column) to the rate matcher once its last column is in the banks.
ym_enc_rm takes a side as soon as its setup stage is idle, which can be
while it still walks the other side. It then holds both sides, and the core
waits for the release before it accepts the next block. In the throughput
case this loop sets the rate (see Budgets). Assertions in ym_enc_core check
each read, write and release against the side states.

Storage
~~~~~~~

====================  =============================================  ======================
Store                 Organization                                   Macros at Z_MAX 384
====================  =============================================  ======================
Payload read buffer   64 beats of 512 bits                           8 fakeregfile_64x64
Information buffer    two copies of 64 by Z_MAX bits, address        12 fakeregfile_64x64
                      {side, column}, 22 of 32 entries per side
Codeword buffer       four banks of 128 by 128 bits, address         8 fakeregfile_128x64
                      {side, row}, 50 of 64 rows per side
Interleaver rounds    two rounds of 8 by 128 bits                    flops
Output stage          32 beats of 512 bits in ym_wr_run              12 fakeregfile_32x46
====================  =============================================  ======================

Every RAM sits behind ym_ram_1r1w. The information buffer takes one write
and two reads per cycle (the circulant port and the copy port), so
ym_enc_ibuf keeps two copies that both take each write.

The codeword buffer holds a block's circular buffer as 128-bit words. Word w
holds positions 128 w to 128 w + 127 (position 128 w + i at bit i) and sits
in bank w mod 4 at row w / 4. 198 words cover 66 columns of 384. A column of
up to 384 positions at any bit offset touches at most four consecutive
words, one per bank, and is written in one cycle, and a read of words w and
w + 1 covers any 128-position run. ym_enc_cwbuf shifts each column to its
bit offset in a first stage and writes the completed words in a second. The
word that a column leaves unfinished is kept in flops and merged into the
first word of the next column, which writes it whole, because the macros
have no write mask. The last column of a block writes its unfinished word as
it is. This carried word is correct only because the writer delivers columns
in ascending position order.

Encoding core
~~~~~~~~~~~~~

ym_enc_core_gen reads the base-graph tables through a separate ym_sched_rom
in slot order (``READ_ORDER`` 0), in which each row lists its columns in
ascending order. For each block it issues the information circulants of core
rows 0 to 3, then the kernel circulants of extension rows 4, 5 and on, each
row's information columns before its core parity columns. It stops after the
last extension row whose column holds a position that the rate matcher
reads. ym_enc_core_setup finds the highest position read (Ncb - 1 when the
selection wraps) from k0, E, Ncb and the filler range in eight pipeline
stages, which end before the shortest core phase (the 27 circulants of BG2).
The generator reduces each shift modulo Zc in two stages of conditional
subtractions, using Zc = base 2^exponent of the set.

ym_enc_core_dp issues one column per cycle into a separate ym_shift
(``WIDTH`` 1), and the rotated column arrives three cycles later. The core
rows sum into four row registers and an extension row into one. An extension
row's parity column has shift 0 in that row and no entry in any other row.
The row's sum is therefore its parity column, which goes to the writer
through a 2-entry FIFO.

All graphs and sets have the same core parity structure, which
``core_structure_ok`` asserts for the tables. p0 appears in three core rows,
two of them (the pair rows) with one shift v_pair and the third (the odd
row) with v_odd, and p_m (m = 1 to 3) appears with shift 0 in rows m - 1 and
m. The shifts themselves come from the tables, never from a fixed pattern.
Let s_i be the information sum of row i and S = s0 + s1 + s2 + s3. The chain
and the pair terms cancel in S, which leaves S = P^(v_odd) p0. After the
last core product arrives, two solve passes take issue slots ahead of any
circulant:

1. S rotated by Zc - v_odd gives p0.
2. S rotated by v_pair - v_odd gives P^(v_pair) p0. With t_i = s_i plus
   the p0 term of row i (this product for the pair rows, S for the odd
   row, nothing for the fourth row), p1 = t0, p2 = t0 + t1 and
   p3 = t0 + t1 + t2.

When you read ym_enc_core_dp, note that the row sums and parity columns are
single registers, which gives four stall rules:

* A core circulant of the next block waits until the second solve pass
  has issued.
* The first solve pass waits until the writer has taken the previous
  block's p3.
* A parity circulant of an extension row waits until its block's parity
  columns are valid, which the second pass's result bypasses.
* An extension row's last circulant waits for room in the result FIFO.

Because an extension row lists its information columns first, the first
extension row fills the cycles between the last core circulant and the
solve.

ym_enc_core_wr writes the block's CB columns in ascending order at positions
c Zc. The Kb - 2 systematic columns come first, copied from information
columns 2 and up through the copy port, so they need no circulant slot and
start as soon as the block is accepted. p0 to p3 follow, then the extension
columns from the FIFO. Two extension columns are not written in consecutive
cycles, because the FIFO is popped in the data stage. Each extension row has
at least two circulants, which keeps this from slowing the core.

Rate matcher
~~~~~~~~~~~~

The E bits of a block form Qm interleaver rows of E / Qm bits, row j
starting j E / Qm bits into the selection. ym_enc_rm walks them round by
round through ym_rm_select (see Shared rate matching). A round reads the
next segment of row 0, then of row 1, and so on to the last row, a segment
being 128 bits or, in the last round, the rest of the row. The walker keeps
its place as a non-filler index v from 0 to L - 1, where L is Ncb less the
filler positions below Ncb, together with its distances to the filler start
and to the wrap. A segment that crosses either is cut there into runs, one
per cycle, without a wide compare. A run reads two adjacent words at
position p, which is v below the filler start and v plus the filler count
above it. The data is shifted by the run's offset into its lanes of a
segment register, and a complete segment enters an 8-entry FIFO toward the
interleaver, whose slots the walker reserves by a credit count.

The setup stage of ym_rm_select prepares the next block while the current
one is walked. It derives the filler range, L, the non-filler index of k0
and E / Qm, and accumulates the row starts v0 + j E / Qm modulo L one row
per cycle, 14 cycles in all at Qm 8. E / 6 is computed as E / 2 times the
inverse of 3 modulo 2^23, which is exact because E / 2 is a multiple of 3.
When E / Qm is L or more (heavy repetition) the row step is first reduced
modulo L by the sequential divider ym_divider, which adds about 24 cycles to
that block's setup.

ym_rm_ilv writes the Qm segments of a round into one of two round buffers
and then reads the round as Qm chunks of 128 bits. Bit n of the round comes
from row n mod Qm at offset n / Qm, a fixed gather for each Qm. ym_enc_rm
reverses each chunk behind it, so that the first bit in transmission order
goes to bit 127. Only the last chunk of a block can be partial.

Output
~~~~~~

ym_enc_out packs the chunks at bit granularity into 512-bit beats, across
block boundaries, with the run's first bit at the top and all bits below the
fill zero. Byte k of a beat takes run bits 8 k to 8 k + 7, the first of them
at bit 7. A skid register on the input keeps the rate matcher's ready off
the writer's path.

Soft reset
~~~~~~~~~~

=====================  ============================================  ============================================
Item                   Decode direction                              Encode direction
=====================  ============================================  ============================================
Sequencer              ym_srst in ym_front                           ym_srst in ym_enc_front
Waits for              ym_front's descriptor fetch and completion    ym_enc_front's descriptor fetch and
                       writer, ``o_axi_idle`` of ym_harq, ym_out     completion writer, ``o_axi_idle`` of
                       and ym_soft                                   ym_enc_in and ym_enc_out, and no payload
                                                                     read held on the master
Does not wait for      blocks in the decoder cores or in ym_out      blocks in ym_enc_core, ym_enc_rm or the
                                                                     packer of ym_enc_out
Clears                 the decode data path from ym_front to ym_out  each encode unit from ym_enc_front to
                       and ym_soft, both cores, the channel-buffer   ym_enc_out, both side pairs, the encode
                       pool, the waiting counts of ym_budget, the    ring indices, ``ENC_RING_HALTED`` and
                       decode ring indices, ``RING_HALTED`` and      ``ENC_CMPL_WRITE_ERR``
                       ``CMPL_WRITE_ERR``
Keeps                  the stream intake's in-packet flag,           ``ENC_CONTROL.ENABLE``, the encode ring
                       ``CONTROL.ENABLE``, the decode ring bases     bases and sizes
                       and sizes
=====================  ============================================  ============================================

Neither clears the register slave, the host arbiters, ``IRQ_STATUS``,
``IRQ_ENABLE``, the counters, ``TIME`` or ``BUDGET_RESERVE``. The encode
clear frees all sides and leaves the RAMs as they are, because each side is
written before it is read again. ym_enc_core and ym_enc_rm have no bus
traffic and ignore the quiesce. In the clear cycle ym_enc_in, ym_enc_core,
ym_enc_rm and ym_enc_out accept nothing, so no handshake straddles the
clear.

Budgets
~~~~~~~

In the throughput case (BG1, Zc 384, C = 8 with K' = 8448 and no fillers,
E = 9600, Qm 8, k0 = 0) the selection ends at position 9,599 in CB column 24,
so extension row 4 is the only one run. On its own, each stage needs fewer
cycles per block than the measured figure:

=================  =========================================================  ======
Stage              Work per block                                             Cycles
=================  =========================================================  ======
ym_enc_core        67 information circulants, 2 solve passes and the 2        71
                   circulants of row 4
ym_enc_rm          8 rows of 1,200 bits at 10 segments each, and a load       81
                   cycle
ym_enc_in          22 columns                                                 22
Host master        16.5 payload beats read, 18.75 output beats written        19
=================  =========================================================  ======

The codeword sides set the rate. A side is taken when the core accepts a
block and comes back only after the rate matcher has walked it. In between
lie about 87 cycles from acceptance to hand-over (the 69 generator cycles
and the pipeline through the datapath, the writer and the codeword buffer),
14 cycles of rate-matcher setup, 81 cycles of walk and 5 cycles until the
release reaches the core, about 187 cycles in all. With two sides in the
loop, a block leaves every 187 / 2 = 94 cycles on average.

With E = Ncb = 25,344 the selection ends at Ncb - 1 and all 42 extension
rows run. The core then issues 265 circulants and 2 solve passes back to
back, 267 cycles, and sets the rate. The rate matcher needs 200 segment
cycles there (8 rows of 3,168 bits at 25 segments each, the partial segment
of each row counted).

==============================  ===============================  ======
Case (make test)                Measured cycles per code block   Target
==============================  ===============================  ======
top-enc_throughput              94                               128
top-enc_throughput_all_ext      267                              352
==============================  ===============================  ======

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
ym_host_wr_arb      SOURCES, SOURCE_IDS; i_block, AW, W and B of each source as
                    arrays, the host write channels. See Host master.
ym_host_rd_arb      SOURCES, SOURCE_IDS; i_block, AR of each source as arrays,
                    o_rvalid, i_rready and o_ar_held per source, the registered
                    RID, RDATA, RRESP and RLAST toward the sources, the host
                    read channels. See Host master.
ym_ring_wr          ENTRY_BYTES, MAX_WRITES, FLAG_W, CLEAR_ADDR; i_srst_quiesce,
                    i_srst_clear, the ring registers, the head entry with its
                    error flags, the beats, AW, W and B toward the arbiter, the
                    response with the entry's flags, o_idle. Writes completion
                    ring entries (see Downlink encoder, Front end).
ym_wr_run           STAGE_DEPTH, BEATS_W, HAS_CHECK; i_srst_quiesce, i_clr,
                    o_axi_idle, the run record, the beats, the check result, AW, W
                    and B toward the arbiter, the outcome. See Shared write-out.
ym_rm_geom          i_clk, the block's BG, Zc, K', Ncb and k0; filler start, filler
                    count, L, start index and the flag that no position follows the
                    fillers. See Shared rate matching.
ym_rm_walk          LANES; i_clk, the geometry, the row starts, the segment load
                    (row, count, direct position), the step; the present run
                    (last, position, length, lane, row).
ym_rm_select        LANES; i_clk, i_rst_n, i_clr, the block parameters with i_start
                    and o_idle, i_go, o_load, i_issue_en; the issued run with its
                    segment, round and block ends, and Qm of the walked block.
ym_rm_ilv           LANES, ELEM_W; i_clk, i_rst_n, i_clr, the row segments, the
                    chunks in transmission order, element 0 at the bottom.
==================  ================================================================
