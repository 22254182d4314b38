.. ============================================================================
.. architecture.rst : Pagosa-AE microarchitecture
.. ============================================================================

==================================
Pagosa-AE Microarchitecture
==================================

1. Design
=========

Pagosa-AE is built as eleven units under ``pag_top``, one clock domain and
one synchronized reset. Frames enter ``pag_ingest``, are companded and
buffered by ``pag_blockscan``, and are coded block by block in a fixed-latency
pipeline started by ``pag_seq``. ``pag_mode`` decides each block and writes its
reconstruction back to ``pag_refstore``, ``pag_bcode`` turns the decisions into
B-Code words, and ``pag_link`` sends them in packets. ``pag_wstore`` holds the
registers, configuration and weight banks, and ``pag_mon`` the counters, log,
watchdog and alarm.

::

   s_axis ──► pag_ingest ──► pag_blockscan (line buffer, 2 halves) ──┐
                  │ slice queue                                     │ lines
                  ▼                                                 ▼
               pag_seq ── record ──► pag_refstore ── ref ──► pag_mode ──► pag_bcode ──► pag_link ──► m_axis
                  ▲                       ▲                     │                            │
                  └── credit ─────────────┼──── write-back ─────┘        occupancy ◄─────────┘
   APB ──► pag_wstore (registers, config, weight banks) ◄──► pag_mon (counters, log, watchdog) ──► irq

In the LATENT=1 build (the product), ``pag_mode`` also sends every block line
to ``pag_enc`` and ``pag_dec``. ``pag_enc`` computes 32 hidden values and the
16 latents, and streams the latents in pairs to ``pag_dec``, which rebuilds
the block through its own 32 hidden values, checks it against the slice bound
and returns the result and the reconstruction to ``pag_mode``. Both read their
weights one slice at a time from ``pag_wstore`` (section 7). The LATENT=0
build leaves both units out, and ``pag_mode`` then has no LATENT logic. The
two builds share one slot schedule, so the reference is written in the same
cycles in both.

2. Units
========

The units and their files are listed in the following table.

================ ============== ===============================================
Unit             Directory      Contents
================ ============== ===============================================
pag_ingest       rtl/ingest     parser, 128-bit row CRC, row and frame checks,
                                slice queue, descriptor capture
pag_blockscan    rtl/blockscan  compander, 512 x 88 line buffer, column release
pag_seq          rtl/seq        descriptor table, admission, refresh and owed
                                rows, restart
pag_refstore     rtl/refstore   two reference banks, SECDED, poison map
pag_mode         rtl/mode       bit counts, decision, rate control,
                                reconstruction
pag_enc          rtl/enc        320 MACs, hidden layer with ReLU, latents
                                with rounding, saturation and shift
                                (LATENT=1)
pag_dec          rtl/dec        320 MACs, hidden layer with ReLU, clamped
                                reconstruction, bound check (LATENT=1)
pag_bcode        rtl/bcode      record FIFO, B-Code coder, bit packer
pag_link         rtl/link       output buffer, packetizer, idle fill, flush
pag_wstore       rtl/wstore     APB slave, configuration, weight banks, CRCs,
                                four weight slice ports
pag_mon          rtl/mon        counters, error log, watchdog, alarm
shared           rtl/common     SECDED, TMR register and voter, RAM wrappers,
                                reset synchronizer, CRC-32 step
================ ============== ===============================================

``pag_mode`` is the largest unit and is divided into sub-units, each in its
own file of ``rtl/mode``. They are listed in the following table.

======================= =====================================================
File                    Contents
======================= =====================================================
``pag_mode.sv``         record capture, context chain, SKIP bound,
                        reconstruction candidates, output stage
``pag_mode_pkg.sv``     widths, slot schedule, context and line tags
``pag_mode_level.sv``   slice level from the output-buffer occupancy
``pag_mode_values.sv``  RAW and INTRA values of one line, used by the
                        counting pass and again by the write-back pass
``pag_mode_count.sv``   RAW and INTRA bit counts of a block
``pag_mode_decide.sv``  decision steps 1 to 4 and forcing causes
``pag_mode_ring.sv``    line store between counting and write-back
``pag_mode_latent.sv``  lines to ``pag_enc`` and ``pag_dec``, LATENT bit
                        count, step 5 and LATENT candidates (LATENT=1)
``pag_mode_norm.sv``    block norm, frame statistics, latent-norm flag and
                        snapshot (LATENT=1)
``pag_mode_assert.sv``  bound checker of the schedule and the decision
======================= =====================================================

Every APB transfer is decoded in its setup phase. ``pag_wstore`` registers
the request and the source of its read data. ``pag_mon`` takes ``psel``,
``pwrite`` and ``paddr`` from the pins and, in every cycle with ``psel``
high, registers its read word and error from the values that its counters,
log and alarm registers take at the end of that cycle. The access phase
returns the state of its own cycle from flops, so the monitor's read path
crosses no unit port through logic.

3. Block-slot Pipeline
======================

3.1 Admission
-------------

``pag_seq`` runs a free-running 8-cycle phase. At phase 0 it may issue one
record, either a block or a control record (frame start, missing slice, frame
end). It issues the next record of the slice queue when ``pag_bcode`` grants
credit and, for a block, when no block with the same coordinates was issued in
the five previous slots (HAZARD_SLOTS). A frame-start record that follows a frame of fewer
than ten block rows (DRAIN_ROWS) also waits for the coder to drain (section 3.3). A
present slice reaches the queue only when its line-buffer half is complete,
so that condition is implicit. Otherwise the slot is a bubble. Once issued, a
record moves through the pipeline without stalling, so every stall in the core
is a bubble at admission.

The five-slot window (HAZARD_SLOTS) is the read-to-write distance of a
block: a block issued 48 cycles after another with the same coordinates reads
each line five cycles after the earlier block wrote it. A limit on the
records in flight would not do, because it let a block of the next frame
overtake the write-back of a block of the same coordinates when most slices
of a frame were missing.

3.2 Latencies
-------------

The cycles of a block admitted in cycle A are listed in the following table.

==================== ===================================================
Cycle                Step
==================== ===================================================
A                    record issued, coordinates and flags registered
A+1+r                line r read from the line buffer and the reference
A+3+r                line r corrected and presented to ``pag_mode``
A+3 to A+19          residuals, bit counts, decision steps 1 to 4
A+4+r                line r sent to ``pag_enc`` and ``pag_dec``, and
                     its W1 slice requested by ``pag_enc``
A+5+r to A+7+r       encoder layer 1: products, unit sums, accumulators
A+15                 encoder hidden values registered
A+14+m               W2 slice of latent pair m requested by ``pag_enc``
A+18+m               latent pair m passed from ``pag_enc`` to ``pag_dec``,
                     which requests its W2 slice in the same cycle
A+19+m               decoder layer 1 accumulates pair m
A+28                 decoder hidden values registered
A+27+r               W1 slice of line r requested by ``pag_dec``
A+28+r to A+31+r     decoder layer 2: products, group sums, shift and
                     clamp, reconstruction of line r
A+39                 LATENT result and slice parity returned by ``pag_dec``
A+39 to A+40         LATENT bit count and step 5
A+40                 weight-bank error state read (RAD_HARD=0)
A+41                 decision handed to the output stage
A+41+r               reconstructed line r returned by ``pag_dec``
A+43                 coder header pushed
A+43+r               write-back request and coder push of line r
A+44+r               reference SRAM write of line r
==================== ===================================================

The read and the write of a line are 43 cycles apart, an odd number, and the
reference is banked by picture-row parity, so a read and a write never address
the same bank in one cycle. An assertion in ``pag_refstore`` checks it.

The LATENT rows apply to the LATENT=1 build only. The LATENT=0 build keeps
the same slot schedule, so the reference is written in the same cycles in
both. A block that ends as LATENT is written back with the lines returned by
``pag_dec``, and its coder lines 0 and 1 carry latents 0 to 7 and 8 to 15,
sign-extended. The other six coder lines of the block are zero, and the coder
skips them.

3.3 Credit
----------

A record is pushed into the coder FIFO 43 to 50 cycles after admission, so at
most seven records are between admission and the end of their push.
``pag_bcode`` grants credit while fewer than ten records (CODER_FIFO) are
admitted and not yet taken from the FIFO, and the FIFO has sixteen record
slots (CODER_SLOTS) so that its pointers stay powers of two. Credit is registered. At steady state
a record is admitted in every slot.

The FIFO keeps each record's value lines in SRAM and its header in
triplicated registers. When a value line that the coder reads is
uncorrectable, ``pag_bcode`` codes the block with the line's values clamped
to the mode's range and reports the block row to ``pag_seq``, which sets the
row's owed bit so that the next slice of the row is coded INTRA. The report
leaves ``pag_bcode`` two cycles after the pop of the block, whose last value
line is read in the cycle of its pop, and reaches the sequencer state one
cycle later.

The report must be seen before the first block of the same row in the next
frame is issued. The block's record holds one of the ten credits until its
pop, so the tenth record after it is issued no earlier than the cycle after
the pop and the eleventh no earlier than nine cycles after it, six cycles
after the report is seen. In a frame of ten or more block rows the first
block of the row in the next frame is at least the twelfth record after the
failing block. After a frame of fewer rows, the sequencer holds the next frame-start
record until ``pag_bcode`` signals that it is drained. The drained flag is
registered from four conditions: no record admitted in the last DRAIN_QUIET
(44) cycles, so none is between admission and its push at A+43, equal FIFO
pointers, no value line in the check stage and no report of a refused record
waiting (below). A frame start issued in cycle c then follows every report
made up to cycle c-1. The flag rises 46 cycles after the last admission at
the earliest, the same cycle that a credit count of zero would give. The
credit count is not used, because a transient in its output voter reaches
the sequencer, and in RAD_HARD=0 an upset leaves its single copy wrong. The
admission timer counts down to 0 by itself, so an upset in it delays the
flag by at most 64 cycles. The sequencer keeps one state bit for this, set
when it issues the start of a frame of fewer than ten rows. A restart
leaves the bit as it is, because the discarded frame start no longer waits
and the next one waits only for the coder to empty.

The FIFO pointers, the credit count and the admission timer are held in
``pag_tmr_loop``, whose copies each compute their next value from their own
feedback voter. Copy c of the count is rebuilt from copy c of the pointers
while copy c of the timer reads 0. A transient in one voter or in one copy's
next-state logic then corrupts that copy only, and the next vote repairs it.
While the timer is 0 the count is loaded with the FIFO occupancy, so that a
wrong count lasts only until the pipeline next empties. The bound checker
asserts that no header is pushed while the timer is 0 and that the count
equals the occupancy from the second quiet cycle on.

A transient in the output voter of the count can still show credit for one
cycle with ten records outstanding, and a fault in the sequencer can issue
a record without credit. Such a record meets a full FIFO and is refused. Its
header and value lines are not written, and it is reported like an
uncorrectable value line, with an empty line mask (interface section 11).
When it was the last block of its slice, the newest queued block of the
slice, nine records behind the head, gets its last flag, so that the walker
still closes the skip run and pads the slice. The refused record stays in
the count, which corrects a count left too low, and the next rebuild removes
it. Its report waits in a register while a line report takes the same
cycle, and the drained flag stays low while it waits. The bound checker
asserts that a header or value line is never written into a full FIFO or
over a queued record.

Credit, the report and the drained flag are the only paths from the coder
back to the sequencer.

4. Memories
===========

Arrays above 4,096 bits go through ``pag_ram_sp`` and ``pag_ram_tp``, which
hold a behavioral model for simulation and, with ``PAG_SRAM_MACROS`` defined,
tile the IHP SG13G2 SRAM macros. The memories are listed in the following
table.

============== ============= ================ ===================================
Memory         Words x bits  Wrapper          Protection
============== ============= ================ ===================================
line buffer    512 x 88      two-port         SECDED 80 + 8, parity in RAD_HARD=0
reference      2 x 4096 x 88 single-port      SECDED 80 + 8, parity in RAD_HARD=0
output buffer  4 x 512 x 39  two-port         SECDED 32 + 7, parity in RAD_HARD=0
coder FIFO     128 x 96      two-port         SECDED 88 + 8 on value lines, parity
                                              in RAD_HARD=0, record headers TMR
poison map     1,024 bits    flops            TMR
weights        2 x 653 words flops            TMR, parity in RAD_HARD=0, set
                                              IDs alone in LATENT=0
weight slices  4 registers   flops            parity from the voted bits
mode line ring 35 x 166      flops            none (block in flight), pointer
                                              TMR
decoder lines  26 x 167      flops            none (block in flight)
============== ============= ================ ===================================

Two arrays above 4,096 bits stay in flops. The line ring of ``pag_mode``
holds every block line for the 35 cycles between its counting pass and its
output pass, and is written and read at a fixed distance in every cycle. Its
entries are single copies, as in release 1.0, and only its pointer is
triplicated. The held lines of ``pag_dec`` (current line, reference and
bound, 26 cycles) are a plain delay line of the block in flight. An upset in
either changes one block in flight, which the row's next refresh repairs
(``upset_unprotected_latent``). A two-port SRAM with SECDED would correct a
single flip in the ring but find a double error only on the output pass,
after the mode decision. Both are counted in
the flip-flops of ``make synth``.

5. Flow Control
===============

The input is stalled only by the line buffer (a column of a half not yet read
by the core), by a full slice queue, by a full descriptor table (four frames)
and during a restart. Inside the core nothing stalls. The coder is stalled by
a full output buffer, which fills the coder FIFO, withdraws credit and turns
admission slots into bubbles. Rate control raises the quantization level of
new slices as the output buffer fills, so that at the stated link rate this
chain is not reached.

6. Hardening
============

In RAD_HARD builds every state whose loss or corruption the next frame does
not repair is held in ``pag_tmr_reg``. This covers configuration, weights,
descriptors, the poison map, owed and fresh row bits, the state machines of
the parser, sequencer, coder and packetizer, credit counts, FIFO and buffer
pointers, the slice events queued for the sequencer, the tag flags and the
packer's frame-end pulse, on which alone a frame retires. Pipeline registers
that a frame end or a line-buffer release passes through (the record
register of ``pag_seq``, the context stages of ``pag_mode``, the coder stages
after the walker and the read slot of ``pag_blockscan``) stay single copies,
because every stage would need its own voters. Losing the event there stalls
the input, and the watchdog restart recovers it (section 6.1).

The register holds three copies, each reset by its own copy of the
synchronized reset. Every
copy is rewritten in every cycle, with the written value when the enable is
high and otherwise from a voter of its own. A fourth voter drives the output
and the mismatch flag, and mismatches are counted. The four voters read the
same three copies, so synthesis would share one majority gate among them, and
a transient in that gate would reach all three copies at the next edge. They
are therefore kept as separate modules. A wrong copy, or a transient in one
feedback voter, then corrupts at most one copy, which the next edge repairs.

The parts of one protected bit are given in the following table.

================ ===== ==========================================
Part             Count Kept apart by
================ ===== ==========================================
copy flop        3     ``keep`` on the register
feedback voter   3     ``keep_hierarchy`` on the voter instance
output voter     1     ``keep_hierarchy`` on the voter instance
================ ===== ==========================================

The synthesis check requires, for every protected bit, three copy flops and
in front of each one the feedback voter of the same copy. The voter proof
shows that one wrong copy never reaches the output, that one edge without a
write makes the copies equal again, and that a feedback voter whose output
is left free changes neither the output nor the two other copies.

A register whose enable is tied to 1 has no hold path, and synthesis removes
its feedback voters. Where such a register, or a counter or pointer loaded
from its own value, would take one wrong next value into all three copies
from a transient in the output voter or in the next-state logic, and that
value could hang the input, overflow a queue or outlast the refresh period
plus one frame, it is held in ``pag_tmr_loop``. Copy c of that register
loads a next value that logic of its own computes from feedback voter c. A
transient in that logic or voter then reaches one copy, which the next edge
repairs, and the unit's outputs still come from the output voter. These are
the sequencer state and slot phase (the sequencer keeps four instances of
its record logic, one for each copy and one for the outputs), the ring
pointer of ``pag_mode``, the coder FIFO pointers, credit count and admission
timer, the packer's write limit and write count, the output buffer's write
pointer, occupancy and space, the packet ring and packetizer counts, the
slice queue pointers, the line buffer's column state and the watchdog
count, expiry and fired flags. Each queue also refuses a write while it is
full, which only a transient on its writer's side can cause (interface
section 11).

The packetizer's read side follows the packet boundaries that the write side
counts. The fill state and each entry of the packet ring hold the packet's
first header offset and its first output-buffer word. Each copy of the
generator decides its own packet start and payload reads from its own
feedback voter, and at every packet start its read pointer copy is loaded
with the packet's first word and the matching occupancy copy with the words
from there to the write pointer (1 to 2,048). In normal operation these
loads change nothing. After a transient on a net that the copies share, such
as the voted read enable that drives the buffer read, the packet in flight
can lose, repeat or replace a word, and the next packet starts at the word
that its header offset counts from, so the receiver resynchronizes there.

In the full build the triplication check of ``make synth`` lists 13
registers of 178 bits apart as written in every cycle without a feedback
voter of their own. Eleven are loaded from one voter: the packetizer's quiet
count and port-open flag, and the weight store's port-open flag and, in each
bank, the bus and CRC read words and the CRC index and pending flags. The
other two are the coder's credit count and the packer's write count, both
``pag_tmr_loop`` registers whose copies load a value computed from other
registers' copies of the same index. The known-issues list of the test plan
gives the effect of a transient in each of them.

``pag_rst_sync`` holds three synchronizer chains that shift in a constant.
The last flop of each chain loads the majority of the three chains' flops
before it through a voter of its own, so the three reset copies always leave
reset in the same cycle, a flip of a first flop reaches no copy, and a flip
of a last flop or a transient in one voter reaches one copy for one cycle.
The vote takes one gate delay from the settling time of the first flops.

6.1 Retirement after a restart
------------------------------

A restart drops every slice queue event until it ends and clears the parser,
so the steps that follow a close (partly received slice, missing slices and
frame end) may never be made. ``pag_ingest`` therefore reports each frame
that it closes with rows missing from the close itself. A report register
takes the cause, the rows completed and the rows missing from a partly
received slice, and the row stage counts and logs the close from it two
cycles later, in a cycle whose step logs nothing. The same register sends
``pag_seq`` a tag pulse, and the sequencer keeps a triplicated truncated bit
per tag, set by the pulse and cleared by the tag's next header, which the
aborted end record takes.

``pag_seq_desc`` keeps a busy, a started and an ended bit per tag, all
triplicated. The ended bit is set when the sequencer issues the frame's end
record. A done pulse retires its tag only while the tag's ended bit is set.
The restart's flush cycle sets the sequencer's sweep bit, and while it is set
no frame start is issued. ``pag_bcode`` reports idle when the admission
timer is 0, the FIFO is empty, no beat has been issued by the walker for
seven advancing cycles (a beat reaches the packer in six), no end-of-frame
word is pending and no done pulse is on its way. All of these come from
triplicated state. In the first cycle with the sweep bit set and the coder
idle, every started tag is retired and the bit is cleared. No record issued
before the restart is then left in the coder, so no done pulse for a swept
frame can follow, and a later frame on the same tag retires only on its own
pulse.

SRAM words carry SECDED, and corrected reference words are rewritten by the
block's own write-back in the same slot. In RAD_HARD=0 builds the same
registers are single copies with one parity bit, and a parity error is handled
like an uncorrectable memory word. The copy is not repaired, so the error is
reported once per flip rather than in every cycle (interface section 11).

Each weight bank of the RAD_HARD=0 build keeps one error flag per parity
register (2,602 flags a bank), set by the register's error report and
cleared by its write enable, and a registered OR of the next flag values. The
OR goes to ``pag_mode``, which refuses LATENT in cycle A+40 when the block's
bank is flagged, and to STATUS. A retiming register on this path would move
the boundary, which the specification states only at the ports, so the
``pag_mode`` checker asserts the A+40 rule (``a_latent_bank_clean``). The flags
are single flops without parity (interface section 11). They are absent from
the RAD_HARD=1 build, where the OR is tied low.

7. Network and Weight Slices
============================

7.1 MAC units
-------------

``pag_enc`` and ``pag_dec`` compute the network of interface section 6.1 at
one block every 8 cycles, and each holds 320 multipliers. The four matrix
products are given in the following table.

===================== ========================== ===== ========================
Product               Rate                       MACs  Stages
===================== ========================== ===== ========================
encoder layer 1       one residual line a cycle  256   slice, products summed
                      into 32 accumulators              over the eight pixels
                                                        of each unit,
                                                        accumulate, shift and
                                                        clamp
encoder layer 2       one latent pair a cycle    64    slice, products in
                      from all 32 hidden values         groups of eight, sum,
                                                        shift and saturate
decoder layer 1       one latent pair a cycle    64    slice, two products
                      into 32 accumulators              and accumulate, shift
                                                        and clamp
decoder layer 2       one residual line a cycle  256   slice, products in
                      from all 32 hidden values         groups of four units,
                                                        sum, shift, saturate
                                                        and reconstruct
===================== ========================== ===== ========================

The latents leave the encoder in pairs as they are computed, so the decoder's
first layer runs one pair behind the encoder's second. The hidden layer adds
12 cycles to release 1.0's block latency (D = 43 against 31), not a whole
slot per layer.
The hidden values of each layer and the accumulators are reloaded exactly
every 8 cycles, so a block's values stay until the next block's arrive.

7.2 Weight slices
-----------------

``pag_wstore`` holds both weight banks (653 words each, 41.6 kbit for the
two) and sends no whole bank out. Each MAC layer names a bank and an index
two cycles before it needs the weights. The store decodes the request into
a registered select in that cycle, and in the next it loads the selected
slice into a register of its own after the output voters: the W1 columns of
a block line (256 weights) for encoder layer 1 and decoder layer 2, and the W2
rows of a latent pair (64 weights) for encoder layer 2 and decoder layer 1.
The selection multiplexers therefore sit behind the voters and inside the
store, and the top level carries four slices of at most 2,240 bits
(the encoder's W1 slice with its s1 shifts and parity). Every line and pair
of a block follows the one before, so each MAC unit knows its next request a
cycle ahead: ``pag_mode`` sends the next line with each line (field
``next`` of ``latent_line_t``), the encoder sends the next pair with each
pair, and the layer-2 requests are counters whose next state is the request.
The request ports therefore drive only the select registers, and no path
runs from a port through the bank multiplexers.

LATENT=0 builds read no weights, so their store holds no weight banks. Each
bank keeps its set ID, and the configuration, the swap and the frame-count
lock are those of the full build. The weight windows read 0 and their CRC
registers read 0 (interface section 12.5).

A slice register is a single copy, so it carries one even-parity bit for
each eight weights and for each shift, computed from the voted bits. The
parity of every slice of both banks is formed ahead of the selection
multiplexers, which choose the parity bits with the weights, so that the
parity trees stay off the paths from the request ports, which arrive late
from the MAC units. The MAC unit checks the parity in the cycle in which it uses the
slice and carries the error with the block: the encoder hands its errors on
with each latent pair, and the decoder returns both sides with the block
result. ``pag_mode`` takes LATENT off a block with any slice error in step 5,
counts the block and logs it at the header push. A flipped slice bit can
therefore change a latent or a reconstruction only of a block that is not
LATENT, which the receiver never rebuilds from those weights.

The parity check of each slice type is one function of ``pag_pkg``, defined
beside the slice types (``enc_l1_slice_bad``, ``enc_l2_slice_bad``,
``dec_l1_slice_bad`` and ``dec_l2_slice_bad``, built on ``w1_slice_bad`` and
``w2_slice_bad``). ``pag_enc``, ``pag_dec`` and the bound checkers of both
units and of ``pag_wstore`` call these functions, so the design and its
assertions check the same bits. The rounding constant 2^(s-1) of every shift
in both MAC units is ``round_half`` of the same package.

8. Latent-Norm Flag
===================

``pag_mode_norm`` measures every block from the latents of its block result
and keeps the statistics of the frame in flight (interface section 7.4). Its
stages are listed in the following table, in cycles after the block's
admission A.

====== =====================================================================
Cycle  Step
====== =====================================================================
A+39   16 magnitudes and four sums of four, registered, slice parity errors
       of the result taken as an exclusion
A+40   norm n, compared with NORM_BLOCK_LIMIT of the frame's bank, and the
       bank's error state read as step 5 reads it
A+41   C, S and the measured bit of the frame updated
A+42   end record: flag and not-measured bit into its context, snapshot
       loaded, statistics cleared
A+43   end record's coder push with bits 18 and 19, snapshot valid for one
       cycle
====== =====================================================================

The exclusions known at admission (fresh row, filler block, bad-row mask)
and those of the counting pass (uncorrectable reference, poison bit,
zero-filled line) travel in the context as one bit. The frame causes, the
bank, the limits and the frame number are read from the descriptor of the
record's tag when they are needed, because a descriptor is held until its
frame retires and a bank is never written while a frame uses it.

The last block of a frame is added at its A+41 and the end record is judged
at least a slot later, and the statistics clear at A+42 of every frame start
and frame end record, before the next frame's first block is added. C, S and
the measured bit are triplicated with each copy adding to its own vote
(RAD_HARD=1), or one copy with parity (RAD_HARD=0). The magnitude and norm
stages are single copies, so an upset there changes the statistics of one
frame and nothing else. The bound checker asserts the order of a frame's
records at the decision stage and that the statistics are zero at each
frame's first block.

``pag_wstore`` holds the snapshot (C, flag, S, frame number and a valid bit)
and the copy of S and the frame number that a read of NORM_SNAP_COUNT
latches, both triplicated with each copy computing its own next state.
``pag_bcode`` carries the flag with the end word's control bits into the
triplicated end and done registers, so that its frame-flagged event and the
end word leave together, and ``pag_mon`` counts that event
(NORM_FLAGGED_FRAMES) and sets IRQ bit 7.
