.. ============================================================================
.. interface.rst : Pagosa-AE interface specification
.. ============================================================================

=====================================
Pagosa-AE Interface Specification
=====================================

1. Overview
===========

Pagosa-AE compresses the readout of a 256 x 256 hybrid-pixel detector module.
Each frame arrives on a 128-bit AXI4-Stream as rows of 16-bit pixel
containers. Pixels are companded to a 10-bit index, scanned into 8 x 8 blocks
and every block is coded against the co-located block of an on-chip reference
picture in one of four modes (SKIP, LATENT, RAW, INTRA). The reference is
rebuilt by an on-chip copy of the decoder, so it always equals what a receiver
rebuilds from the stream. The coded stream is built from B-Code words, cut into
fixed 256-word packets and sent on a 32-bit AXI4-Stream. Configuration and
status use a 32-bit APB4 slave, and one level interrupt signals the alarm.

The block has one clock (``clk``, 64 MHz) and one asynchronous active-low
reset (``rst_n``). Two build parameters select reduced builds.

The build parameters of ``pag_top`` are listed in the following table.

========== ======= ==========================================================
Parameter  Default Meaning
========== ======= ==========================================================
LATENT     1       1: LATENT mode with encoder and decoder MAC arrays.
                   0: no MAC arrays, LATENT is never chosen and E reads as 0.
RAD_HARD   1       1: triplicated state with voting, SECDED on every SRAM.
                   0: single copies with one parity bit, parity on SRAMs.
========== ======= ==========================================================

2. Ports
========

The ports of ``pag_top`` are listed in the following table. All signals are
synchronous to the rising edge of ``clk`` except ``rst_n``.

======================= ===== ====== ===========================================
Signal                  Width Dir    Description
======================= ===== ====== ===========================================
clk                     1     in     clock, 64 MHz
rst_n                   1     in     asynchronous reset, active low
s_axis_tdata            128   in     pixel input data
s_axis_tuser            2     in     beat kind (section 3)
s_axis_tlast            1     in     set on the trailer beat, not checked
s_axis_tvalid           1     in     input beat valid
s_axis_tready           1     out    input beat accepted
m_axis_tdata            32    out    coded output word
m_axis_tlast            1     out    last word of a packet
m_axis_tvalid           1     out    output word valid
m_axis_tready           1     in     output word accepted
psel                    1     in     APB4 select
penable                 1     in     APB4 enable
pwrite                  1     in     APB4 write
paddr                   13    in     APB4 byte address
pwdata                  32    in     APB4 write data
pstrb                   4     in     APB4 write byte strobes
pprot                   3     in     APB4 protection, ignored
prdata                  32    out    APB4 read data
pready                  1     out    APB4 ready
pslverr                 1     out    APB4 error
irq                     1     out    alarm, level, active high
======================= ===== ====== ===========================================

Both streams follow the AXI4-Stream handshake. A transfer takes place on a
rising edge where valid and ready are both high. Once ``m_axis_tvalid`` is
high, ``m_axis_tdata`` and ``m_axis_tlast`` are held until the word is
accepted.

3. Pixel Input
==============

3.1 Beat kinds
--------------

The kind of every input beat is given by ``s_axis_tuser`` as listed in the
following table. ``s_axis_tlast`` is expected on the trailer but is ignored by
the parser.

======= =========== ==========================================================
tuser   Kind        Contents of s_axis_tdata
======= =========== ==========================================================
2'b00   data        8 pixel containers, pixel 8j+i in bits 16i+15:16i
2'b01   header      [31:0] frame number, [79:32] timestamp, rest ignored
2'b10   row end     [7:0] row index, [63:32] CRC-32 of the row, rest ignored
2'b11   trailer     [31:0] frame number, rest ignored
======= =========== ==========================================================

A frame is a header, ROI-height rows and a trailer. A row is ROI-width/8 data
beats followed by one row-end beat. Data beat j of a row holds pixels 8j to
8j+7 of that row. The row index counts from 0 at the top row of the ROI. The
ROI is the top-left corner of the 256 x 256 picture, so ROI pixel (y, x) uses
reference pixel (y, x).

3.2 Row CRC
-----------

The row CRC is CRC-32 as used by IEEE 802.3 (reflected polynomial 0xEDB88320,
initial value 0xFFFFFFFF, final inversion). It is computed over the bytes of
the row's data beats, beat by beat, each beat least significant byte first
(``tdata[7:0]`` first). The CRC of the ASCII string ``123456789`` is
0xCBF43926, and a row's CRC equals ``zlib.crc32`` of its bytes in that order.

3.3 Pixel containers
--------------------

A container holds a 12-bit pixel in bits 11:0. A container above 4,095 is
saturated to 4,095 and counted (counter SATURATED_PIXELS).

3.4 Frame parsing
-----------------

The parser is out of frame after reset and after a restart. A header opens a
frame, and every other beat received out of frame is dropped and counted
(DROPPED_BEATS). The frame descriptor (section 7.1) is captured from the
active configuration when the header is accepted.

Inside a frame, rows are counted by their position of arrival. Data beats are
written to the current row until ROI-width/8 beats have arrived, and further
data beats of the row are dropped. Every dropped beat is counted in
DROPPED_BEATS. A row-end beat completes the row. The row is
bad when any of the following holds, and a bad row is zero-filled in the line
buffer, flagged in the slice's bad-row mask and forces its slice INTRA.

* The number of data beats differs from ROI-width/8 (ROW_LENGTH_ERRORS).
* The row index differs from the row's position (ROW_INDEX_ERRORS).
* The CRC of the data beats received differs from the row-end CRC
  (ROW_CRC_ERRORS).

Only one of the three counters is incremented for a bad row, the first in the
list that applies. Rows arriving after ROI-height rows have been received are
dropped and their beats counted as dropped.

The frame closes on one of the following events.

============================== ===============================================
Event                          Outcome
============================== ===============================================
trailer                        frame closed. A trailer whose frame number
                               differs from the header's is counted
                               (TRAILER_MISMATCHES) and logged.
header while a frame is open   open frame closed, new frame opened by the
                               same beat.
input idle timeout             open frame closed after IDLE_TIMEOUT
                               consecutive cycles in which
                               ``s_axis_tvalid`` is low.
============================== ===============================================

When a frame closes, every slice (8 rows) of which at least one beat was
received is a present slice. Its rows that were not completed by a row-end beat
are missing, zero-filled and flagged as bad (MISSING_ROWS counts them). A slice
of which no beat was received is a missing slice. It is sent as a header-only
slice (section 5.5), takes no block slot, and both encoder and receiver keep
their reference for it. A frame closed with fewer than ROI-height completed rows
is truncated (TRUNCATED_FRAMES, logged), whichever event closed it.

The frame number of every header is compared with the previous header's frame
number plus one. A difference is a frame-number gap: it is counted
(FRAME_GAPS), logged and flagged in the frame header. The first frame after
reset or restart is not checked.

3.5 Flow control
----------------

``s_axis_tready`` is high in every cycle except the following.

* The line-buffer half that the beat's row belongs to still holds the block
  column of an earlier slice that the core has not yet read.
* The beat needs an entry of the slice queue between parser and sequencer and
  all 8 entries are taken.
* The beat is a header and four frames are already open or waiting in the
  block.
* A frame is closing (see below).
* A restart is in progress, or the block is in reset (section 10).

The slice queue holds the records of frames in order. A frame takes one entry
for its start, one for each slice, present or missing, and one for its end,
so a frame of one block row takes three. A header, a row-end beat that
completes a slice and a trailer that follows the frame's last row each need
one entry. An entry is freed when the sequencer issues its record, which for
a present slice is the issue of its first block.

A frame closed by a trailer before its last row, by a header or by the input
idle timeout is closing until its partly received slice, its missing slices
and its end have entered the queue, one entry a cycle as entries are free
(for the partly received slice, also once its line-buffer half is free).
No beat is accepted while a frame is closing, and STATUS bit 1 stays set, so
it can read 1 after the trailer that closed the frame was accepted. While the
core does not issue records, the queue can therefore hold the input with
fewer than four frames in the block.

A present slice costs the core ROI-width cycles whatever number of its rows
arrived. The input needs at least as long to fill the other line-buffer half,
so a partly received slice stalls the input by at most ROI-width cycles, and
only when several consecutive slices are each partly received.

A frame closed early also holds the next header until the core has taken
enough of the closing records. The core takes records in order, one per
8-cycle slot: a missing slice or a frame end costs 8 cycles, and a present
slice ROI-width cycles. At most three present slices stand ahead of the
header (the slice being coded, one complete slice and the partly received
one), so while the output buffer does not fill, the header that follows a
frame closed early waits at most 3 x ROI-width + 8 x M cycles, where M is the
number of the frame's missing slices. A slot in which the coder withholds
credit because the output buffer is full adds 8 cycles. When the frame has
fewer than ten block rows, its successor's start also waits for the coder
to drain (section 8.3), which adds at most 277 cycles while the output
buffer does not fill (the coding and quiet-time terms of section 11.1).

4. Compander
============

Each 12-bit pixel p is mapped to a 10-bit index x in 0 to 767 with steps that
double at each breakpoint. The mapping is listed in the following table, where
the division truncates.

=============== ====== ========================== ==============
Pixel range     Step   Index                      Index range
=============== ====== ========================== ==============
0 to 255        1      p                          0 to 255
256 to 511      2      256 + (p - 256) / 2        256 to 383
512 to 1,023    4      384 + (p - 512) / 4        384 to 511
1,024 to 2,047  8      512 + (p - 1,024) / 8      512 to 639
2,048 to 4,095  16     640 + (p - 2,048) / 16     640 to 767
=============== ====== ========================== ==============

Every error bound in this document is stated on the index. A receiver that
needs pixel values expands an index to the middle of its step.

5. Coded Stream
===============

5.1 Words and bit order
-----------------------

The coded stream is a sequence of 32-bit words. Bits are packed most
significant first, so the first bit of a word is bit 31. Frame headers, slice
headers and end-of-frame words start on a word boundary. Inside a slice, block
codes follow each other without gaps, and the slice is padded with zero bits
to the next word boundary after its last block.

5.2 B-Code words
----------------

Every variable-length code is a B-Code word of 2n bits made of n pairs. Each
pair is a continuation bit followed by an information bit. The continuation bit
is 1 in every pair but the last, where it is 0. An unsigned value k is coded
with n = floor(log2(k + 2)) pairs, and its information bits, most significant
first, are the n low bits of k + 2. Its length is therefore

    ub_len(k) = 2 * (floor(log2(k + 2)))

The unsigned words for k = 0 to 7 are listed in the following table.

=== ========= ======
k   Word      Length
=== ========= ======
0   00        2
1   01        2
2   1000      4
3   1001      4
4   1100      4
5   1101      4
6   101000    6
7   101001    6
=== ========= ======

A signed value v is mapped to k = 2v for v >= 0 and k = -2v - 1 for v < 0 and
coded as the unsigned word of k. This gives the grouping of the reference
document's intra DC table (NHK, *Proposal for MPEG-2 Video Coding Algorithm*,
section 9.5.1, Table 9.6): 0 and -1 take 2 bits, +1 to +2 and -2 to -3 take 4
bits, +3 to +6 and -4 to -7 take 6 bits. The largest value in the stream,
+767, takes 20 bits.

5.3 Frame
---------

A frame is coded as a frame header, one slice per block row of the ROI in
order from the top, and an end-of-frame word. Every frame whose header reached
the coder carries exactly ROI-height/8 slices, present or missing.

The frame header is four words, laid out as in the following table.

==== ======== ================================================================
Word Bits     Field
==== ======== ================================================================
0    31:24    tag 8'hF5
0    23:16    weight-set ID of the frame's weight bank
0    15:14    E (0 in LATENT=0 builds)
0    13:12    0
0    11:8     frame causes: [8] first after reset, [9] first after restart,
              [10] ROI change (ROI differs from that of the previous header
              accepted, 0 in the first frame after reset or restart),
              [11] frame-number gap
0    7:0      0
1    31:0     frame number
2    31:0     timestamp bits 47:16
3    31:16    timestamp bits 15:0
3    15:10    ROI width in blocks, 1 to 32
3    9:4      ROI height in blocks, 1 to 32
3    3:0      0
==== ======== ================================================================

The end-of-frame word is laid out as in the following table.

======== ================================================================
Bits     Field
======== ================================================================
31:24    tag 8'hE0
23:20    0
19       frame not measured for the latent-norm flag (section 7.4), 1 in
         every LATENT=0 build
18       latent-norm flag, the frame is outlying (section 7.4)
17       aborted by a restart
16       truncated at the input
15:0     frame number bits 15:0
======== ================================================================

5.4 Slice header
----------------

Every slice starts with one header word, laid out as in the following table.

======== ================================================================
Bits     Field
======== ================================================================
31:28    tag 4'hC
27:24    frame number bits 3:0
23:19    slice index (block row), 0 to 31
18:16    rate-control level L, 0 to 7
15       degraded, set when L is above 0
14       missing slice, header only
13       forced INTRA: the block row owes an INTRA refresh (section 8.3)
12       forced INTRA: the slice has at least one bad row
11:8     0
7:0      bad-row mask, bit r for row r of the slice
======== ================================================================

A missing slice has L = 0, degraded 0, bad-row flag 0 and mask 0. Its owed
flag shows the row's owed bit, which stays set.

5.5 Block codes
---------------

The blocks of a present slice follow its header from the left column to the
right. Each block or run of blocks starts with a mode word, an unsigned B-Code
word with the values listed in the following table.

===== ================ ========================================================
Value Mode             Followed by
===== ================ ========================================================
0     INTRA            32 pair codes of the INTRA values
1     RAW              32 pair codes of the quantized residuals
2     SKIP run         one unsigned word, the run length minus 1
3     LATENT           16 signed words, latents 0 to 15
4     substituted      one unsigned word holding the 8-bit mask of zero-filled
      INTRA            lines (bit r for line r), then 32 pair codes of the INTRA
                       values
===== ================ ========================================================

A SKIP run covers consecutive SKIP blocks of one slice and is always as long as
possible, so it ends only at a block of another mode or at the end of the
slice.

Pixel (r, c) of a block is line r, column c, and its position in a block is
i = 8r + c. Values are paired as (value 2j, value 2j + 1) for j = 0 to 31.

5.6 Pair codes
--------------

A pair (a, b) whose values both lie in -3 to +3 is one unsigned B-Code word
holding the pair's rank. Any other pair is the escape word (rank 21) followed by
the signed words of a and b. The ranks follow the probability of pairs of
residuals on Poisson background of 0.5 photons per pixel and are listed in the
following table as rank: (a, b).

==== ======== ==== ======== ==== ======== ==== ======== ==== ========
Rank Pair     Rank Pair     Rank Pair     Rank Pair     Rank Pair
==== ======== ==== ======== ==== ======== ==== ======== ==== ========
0    (0,0)    10   (0,2)    20   (-1,2)   30   (1,-3)   40   (3,-2)
1    (0,-1)   11   (2,0)    21   escape   31   (1,3)    41   (3,2)
2    (0,1)    12   (-2,0)   22   (0,-3)   32   (3,-1)   42   (-3,-2)
3    (1,0)    13   (1,-2)   23   (0,3)    33   (3,1)    43   (-3,2)
4    (-1,0)   14   (1,2)    24   (3,0)    34   (-3,-1)  44   (-2,-3)
5    (1,-1)   15   (2,-1)   25   (-3,0)   35   (-3,1)   45   (-2,3)
6    (1,1)    16   (2,1)    26   (2,-2)   36   (-1,-3)  46   (3,-3)
7    (-1,-1)  17   (-2,-1)  27   (2,2)    37   (-1,3)   47   (3,3)
8    (-1,1)   18   (-2,1)   28   (-2,-2)  38   (2,-3)   48   (-3,-3)
9    (0,-2)   19   (-1,-2)  29   (-2,2)   39   (2,3)    49   (-3,3)
==== ======== ==== ======== ==== ======== ==== ======== ==== ========

Ranks above 49 are not used. The cost of a pair is

    pair_len(a, b) = ub_len(rank(a, b))                  if abs(a), abs(b) <= 3
    pair_len(a, b) = 8 + sb_len(a) + sb_len(b)           otherwise

where sb_len(v) is the length of the signed word of v.

5.7 Mode bodies
---------------

The level L of the slice sets the quantization step 2^L of RAW and INTRA. For
L = 0 no quantization takes place and both modes are exact. For L above 0,
q(v) = (v + 2^(L-1)) >> L with an arithmetic shift (floor).

========= ====================================================================
Mode      Values and reconstruction
========= ====================================================================
SKIP      no values. Reconstruction rec = ref.
RAW       value i is q(d_i) with d_i = x_i - ref_i, from -767 to +767.
          rec_i = clamp(ref_i + (value_i << L), 0, 767).
INTRA     with y_i = q(x_i), value 0 is y_0, value 8r for r > 0 is
          y_8r - y_8(r-1), and every other value i is y_i - y_(i-1).
          rec_i = min(y_i << L, 767).
LATENT    16 latents l_k, section 6. rec_i = clamp(ref_i + e_i, 0, 767).
========= ====================================================================

Here x is the companded index of the current block and ref the reference
index. The block bit counts used by the mode decision are exact:

    bits(RAW)    = 2 + sum of pair_len over the 32 pairs of RAW values
    bits(INTRA)  = 2 + sum of pair_len over the 32 pairs of INTRA values
    bits(LATENT) = 4 + sum of sb_len(l_k) over k = 0 to 15

6. LATENT Arithmetic
====================

6.1 Network
-----------

A weight set holds two INT8 matrices, W1 of 32 x 64 and W2 of 16 x 32, and 81
shifts of 4 bits: s1_j and s3_j for each of the 32 hidden units j, s2_k for
each of the 16 latents k, and the decoder shift t. The encoder maps the
block's 64 residuals d_p = x_p - ref_p (11-bit signed, p = 8r + c for line r
and column c) through 32 hidden units to 16 latents, and the decoder maps the
latents back through 32 hidden units to 64 residuals, using the same two
matrices transposed. The four steps are listed in the following table.

============== ================================================== ===============
Step           Value                                              Range
============== ================================================== ===============
encoder hidden h_j = clamp(rnd(sum over p of W1[j][p] d_p, s1_j),  0 to 255
               0, 255), j = 0 to 31
latent         z_k = sat(rnd(sum over j of W2[k][j] h_j, s2_k),    -128 to +127
               -128, 127), k = 0 to 15
decoder hidden g_j = clamp(rnd(sum over k of W2[k][j] z_k, s3_j),  0 to 255
               0, 255), j = 0 to 31
residual       e_p = sat(rnd(sum over j of W1[j][p] g_j, t),       -1,024 to +1,023
               -1024, 1023), p = 0 to 63
============== ================================================== ===============

Every sum is exact (at most 25 bits signed). rnd(a, s) is (a + 2^(s-1)) >> s
for s above 0 and a for s = 0, where >> is an arithmetic shift (floor).
clamp and sat limit a value to the range given, and the clamp at 0 of the
hidden units is the ReLU. The reconstruction is clamp(ref_p + e_p, 0, 767),
and LATENT is valid when abs(rec_p - x_p) is at most the slice bound at every
pixel. The latents are coded as in section 5.7. The encoder and the on-chip
decoder use the weight bank named in the frame descriptor.

6.2 Default set
---------------

Let D be the 16 x 64 table of the first 16 two-dimensional 8 x 8 DCT-II basis
functions, taken in the luminance intra zigzag order of the reference
document (section 9.5.1, Figure 9.1), where the entry in row v and column u of
the figure gives the scan position of the basis function with vertical
frequency v and horizontal frequency u. For orthonormal basis function f_k,
D[k][p] = round(512 * f_k(r, c)), rounded to the nearest integer with halves
away from zero. Every entry of D lies in -127 to +127. The default set is the
following.

======== ===================================================================
Field    Default
======== ===================================================================
W1       W1[k][p] = D[k][p] and W1[16 + k][p] = -D[k][p], k = 0 to 15
W2       W2[k][k] = 1, W2[k][16 + k] = -1, every other entry 0
s1       9 for every hidden unit
s2, s3   0
t        9
set ID   0
======== ===================================================================

With the default set, hidden units k and 16 + k carry the positive and the
negative part of the same projection. The decoder then computes, from any
latent vector, exactly the residual of the single-layer network of release
1.0 (one 16 x 64 table D, latent shifts 9 and decoder shift 9). The encoder
gives the latents of that network too, except at an exact negative half: when
sum over p of D[k][p] d_p is (n + 1/2) 2^9 for a negative n + 1/2, the latent
is n rather than n + 1, because the negative half is rounded by the hidden
unit 16 + k as a positive value. Where n + 1 is at or below -128, both
networks saturate to -128.

A weight set of release 1.0 (table w, latent shifts s_k and decoder shift t)
is carried over the same way: W1 = [w; -w], W2 = [I, -I], s1_k = s1_(16+k)
= s_k, s2 = s3 = 0 and t unchanged. This needs every entry of w within -127 to
+127, because -(-128) is not an INT8 value. The carried set gives release
1.0's residual for every latent vector and its latents except at exact
negative halves.

6.3 Pipeline latencies
----------------------

A block is admitted every 8 cycles at most, and nothing stalls inside the
core. Counted from the cycle A in which the sequencer admits the block, the
latencies that the ports and the registers depend on are listed in the
following table. They are fixed for every block, mode and build.

======================================= ====== =================================
Quantity                                Cycles Remark
======================================= ====== =================================
reference read of line r                A+1+r
line r at the encoder and the decoder   A+4+r  first line in
encoder hidden values                   A+15
latent pair m to the decoder            A+18+m m = 0 to 7
decoder hidden values                   A+28
block result (bound met, latents)       A+39   LATENT veto and step 5 read here
weight-bank error state (RAD_HARD=0)    A+40   section 11, also the norm
                                               exclusion of section 7.4
reconstructed line r                    A+41+r last line A+48, 44 cycles
                                               after the first line in
reference write request of line r       A+43+r
reference write of line r (D = 43)      A+44+r read-to-write distance D is
                                               43, odd
coder FIFO push of line r               A+43+r
======================================= ====== =================================

Because the read and the write of a line are D = 43 cycles apart, an odd
number, they never address the same reference bank in one cycle. A block is
not admitted while a block with the same coordinates was admitted in one of
the five previous slots (5 = floor(43 / 8)), so a block reads each line after
the earlier block wrote it. Between admission and the end of its push a
block spends at most 51 cycles, so at most seven records are in the pipeline
at once. The coder grants credit for ten records that have not left its FIFO
(seven in the pipeline plus three), and at steady state a record is admitted
in every slot. ``pag_mode`` holds every block line for 35 cycles while the
decision waits for the decoder. A frame uses its weight bank from the
acceptance of its header until its end record has been coded (section 12.5),
and at most four frames are in flight.

7. Coding Decisions
===================

7.1 Frame descriptor
--------------------

When a header is accepted, the following settings are captured from the active
configuration into the frame's descriptor, and every block of the frame is
coded with them: ROI width and height, E, the seven rate-control thresholds,
the active weight bank and its set ID. The descriptor also holds the frame
number, the timestamp and the frame causes.

7.2 Mode decision
-----------------

The mode of a block is decided in the following order, and the first rule that
applies gives the mode.

1. A block issued to close an aborted frame (section 10.3) is SKIP and does
   not write the reference.
2. A block forced INTRA (section 8) is INTRA, or substituted INTRA when a line
   of it was zero-filled after a line-buffer read error.
3. SKIP when every abs(d_i) is at most the slice bound.
4. Otherwise RAW is compared with INTRA as 134 x bits(RAW) against
   128 x bits(INTRA). INTRA is taken when 128 x bits(INTRA) is less than or
   equal to 134 x bits(RAW), and RAW otherwise.
5. LATENT, when the build has it, it is valid, its weight bank is not in
   error (section 11) and no weight slice of the block had a parity error
   (section 11.2), replaces the winner of step 4 only when bits(LATENT) is
   strictly less than the winner's bits.

The slice bound is E at level 0 and max(E, 2^(L-1)) at level L above 0.

7.3 Rate control
----------------

The level L of a slice is set when its first block is admitted, from the
output-buffer occupancy in that cycle (words written by the coder and not yet
read by the packetizer). L is the number of thresholds T1 to T7 of the frame
descriptor that the occupancy is greater than or equal to. All blocks of the
slice use that level. A slice coded with L above 0 is degraded, carries the
flag in its header and is counted (DEGRADED_SLICES). The receiver takes L from
the slice header, so only the encoder needs the occupancy.

7.4 Latent-norm flag
--------------------

Every end-of-frame word tells whether the frame departs from the limits set
for ordinary frames (a beam loss, a saturated frame, a detector fault or a
sample change), so that a receiver can act on it without decoding. The
measure is taken from the latents that the encoder forms for every block,
whatever mode the block is coded in, so a SKIP block counts with its own
latents.

The norm of a block is n = sum of abs(z_k) over its 16 latents after INT8
saturation (section 6.1), 0 to 2,048, with abs(-128) = 128. A block is
outlying when n is greater than NORM_BLOCK_LIMIT.

A block is measured unless one of the following holds, in which case it is
left out of every statistic of its frame.

================================= ============================================
Exclusion                         Condition
================================= ============================================
substituted line                  the slice's bad-row mask is not 0, or a
                                  line of the block was zero-filled after a
                                  line-buffer read error (substituted INTRA)
fresh row                         the fresh bit of the block's row (section
                                  8.3) was set when the block was issued,
                                  which holds for the last block of the
                                  slice that clears it
uncorrectable reference           a reference read of the block reported an
                                  uncorrectable word, or its poison bit was
                                  set
slice parity                      a weight slice of the block had a parity
                                  error (section 11.2)
bank in error                     the frame's weight bank was in error in
                                  the cycle in which step 5 of the decision
                                  reads its state (RAD_HARD=0, sections 6.3
                                  and 11), whatever the block's mode
filler block                      the block was issued to close an aborted
                                  frame (section 10.3)
================================= ============================================

Over the measured blocks of a frame, C is the number of outlying blocks (0 to
1,024) and S is the sum of n over every measured block, outlying or not (0 to
2,097,152, 22 bits). A frame is not measured when any of the
following holds:

- its frame header carries cause bit 8, 9 or 10 (first after reset, first
  after a restart, ROI change), because its reference is not the previous
  frame;
- none of its blocks was measured, which includes a frame of missing slices
  only;
- NORM_FRAME_LIMIT is 0.

A frame that is not measured has bit 19 of its end-of-frame word set and bit
18 clear. A measured frame has bit 19 clear and bit 18 set when C is at least
NORM_FRAME_LIMIT. Aborted and truncated frames are judged by these rules like
any other.

NORM_BLOCK_LIMIT and NORM_FRAME_LIMIT belong to the weight set, because the
latents scale with the weights. They are the NORM_LIMITS word of each weight
bank (section 12.5), and a frame is judged with the word of the bank that its
descriptor names, for every block and at its end. The default set's word is
0, which turns the flag off, so after reset every frame is not measured.

The limits recommended for the default set are NORM_BLOCK_LIMIT = 800 and
NORM_FRAME_LIMIT = 16 (NORM_LIMITS = 0x0010_0320). They were chosen on the
model's synthetic beamline workload (200 full-ROI frames at E=1, as in the
test plan). An ordinary frame has at most one block above 800 there, because
only a block that a Bragg peak enters or leaves comes near it, while the
beam-off frame, the saturated frame and the frame after each of them have 67
to 71. The frame after an anomalous frame is flagged as well, because its
reference is the anomalous picture. A frame that changes every block by a
small amount (a saturated frame without peaks, n about 135 a block) is not
flagged at these limits, although its S is several times that of an ordinary
frame.

The norm is formed in ``pag_mode`` from the encoder's latents, so an error in
the coder's input FIFO (section 11) does not change it. In the core a frame's
end record is issued after its last block record and
before the first record of the next frame, and passes the decision stage
at least one slot after the frame's last block. The frame's last norm is
therefore counted before its end is judged, and the statistics of the next
frame start from zero. A measured frame publishes C, S, its flag and its
frame number as one snapshot (section 12.7) with the coder push of its end
record, and a frame that is not measured publishes none. LATENT=0 builds
form no latents: every end-of-frame word has bit 18 clear and bit 19 set,
and no snapshot is published.

8. Forced INTRA
===============

8.1 Causes
----------

A block is forced INTRA when any of the causes in the following table holds.
The causes of a whole block row are flagged in the slice header, and the causes
of a whole frame in the frame header.

================================= ============================================
Cause                             Scope and marking
================================= ============================================
block row owes an INTRA refresh   slice, header bit 13
slice has a bad or missing row    slice, header bit 12 and bad-row mask
line-buffer read error            block, coded as substituted INTRA
reference read uncorrectable      block, not marked
poison bit of the block set       block, not marked
================================= ============================================

8.2 Refresh row
---------------

A refresh counter R is 0 after reset. When a frame's first record is issued by
the sequencer, the frame's refresh row is R, or 0 when R is not below the ROI
height in blocks, and R then becomes the refresh row plus one, or 0 at the
ROI's last block row. Frames discarded by a restart (section 10.3) do not
advance R.

8.3 Owed rows
-------------

Each block row 0 to 31 has an owed bit and a fresh bit, triplicated in
RAD_HARD builds. When a frame's first record is issued, the owed bit of its
refresh row is set. In the first frame after reset, after a restart or after
an ROI change every owed bit and every fresh bit is set. A present slice is
forced INTRA when its owed bit is set as its first block is issued, and when
its last block is issued both bits of its row are cleared. A missing slice
clears neither bit, so the row is refreshed in the next frame that delivers
it.

The coder also sets the owed bit of a row when it reads an uncorrectable word
from its input FIFO (section 11), because the block then reaches the stream
with values that differ from those its reconstruction was built from. The
report is made two cycles after the block's last value line is read, once per
block, and sets the bit in that cycle. A report that meets a slice of the same
row between its first and its last block, both included, leaves the bit set
when that slice ends, because the slice began without it. The row is
therefore coded INTRA in the first of its present slices whose first block is
issued after the report.

That slice is always in the next frame that delivers the row, for every ROI.
The coder grants credit for at most ten records that have not left its
FIFO, so at most ten records are issued after the failing block before the
sequencer sees its report. When the failing block's frame has ten or more
block rows, the first block of the same row in any later frame is at least
the twelfth record after the failing block. When a frame has fewer than ten
block rows, the first record of the frame issued after it waits until every
earlier record has left the coder FIFO and every report on them has been
made, so that all of them are seen before the new frame starts. The coder
derives this from its FIFO pointers and from the time since the last record
was issued, never from its credit count, so an upset can delay the frame
start by at most 64 cycles but cannot hold it. The full ROI never waits.
A restart in between needs nothing more, because the next frame refreshes
every row, and several errors in one frame set their rows one by one. A receiver can therefore see the owed flag on a row that is not the
refresh row and must not take it as the refresh row.

ECC results of the reference are ignored for the blocks of a row whose fresh
bit is set, because its words may never have been written.

8.4 Poison map
--------------

The poison map holds one bit per block of the 256 x 256 picture. A bit is set
when a reference read of the block reports an uncorrectable word (and its row
is not fresh) and cleared when the block's INTRA reconstruction is written. A
block whose poison bit is set when it is admitted is forced INTRA.

9. Packets
==========

9.1 Packet format
-----------------

The coded stream leaves in fixed packets of 256 words, laid out as in the
following table.

========= ==============================================================
Word      Contents
========= ==============================================================
0         [31:16] sync 16'h1ACF, [15:0] sequence number
1         [31:16] offset of the first header, [15:0] payload length
2 to 254  253 payload words
255       CRC-32 of words 0 to 254
========= ==============================================================

The sequence number is 0 in the first packet after reset and increments by one
per packet modulo 2^16. It is kept across a restart. The payload length is the
number of stream words in the packet (253 in a full packet, fewer in a packet
closed by the flush timeout), and the words after them are zero. The offset is
the payload index (0 to 252) of the first frame-header word 0 or slice-header
word that starts in the packet, or 16'hFFFF when none does. The CRC is the
CRC-32 of section 3.2 over the 255 words, each word taken least significant
byte first. A packet whose output-buffer read found an uncorrectable word is
sent with the CRC inverted, so a receiver drops it as lost.

9.2 Idle words and flush
------------------------

When no packet is ready, the link sends the idle word 32'hD5D5_D5D5 with
``m_axis_tlast`` low. A packet starts when the output buffer holds 253 words
not yet sent. A partial packet starts with all words present when the output
buffer holds between 1 and 252 unsent words and no word has been written for
FLUSH_TIMEOUT cycles. Because every frame ends in a word-aligned end-of-frame
word, a frame never waits for the next one to leave. ``m_axis_tlast`` is set on
word 255 only. Once started, a packet is sent without idle words between its
words.

9.3 Compression ratio
---------------------

The compression ratio is readout bits (16 per ROI pixel) over packet bits
(8,192 per packet, headers, CRC and padding included, idle words excluded). The
12-bit figure uses 12 bits per ROI pixel.

10. Reset and Restart
=====================

10.1 Reset
----------

``rst_n`` resets the whole block, including configuration, weights, counters,
the error log and the output buffer state. Its release is synchronized by two
flops. RAD_HARD builds hold three such chains, and the second flop of each
loads the majority of the three first flops, so the three copies of the
internal reset are released in the same cycle even when one first flop
resolves the release an edge apart from the other two. Let edge 1
be the first rising edge of ``clk`` at which ``rst_n`` is high. The internal
reset is released at edge 2, and the ports open after edge 3, so the earliest
input beat, APB transfer and output word complete at edge 4. The following
table lists the port behaviour while the block is in reset or closed.

======================= =======================================================
Port                    In reset and until after edge 3
======================= =======================================================
s_axis_tready           low
m_axis_tvalid           low, then idle words
pready                  low, so no APB transfer completes
pslverr, prdata         low
irq                     low
======================= =======================================================

There is one clock domain, so this reset is the only one.

10.2 After reset
----------------

The first frame after reset is coded all INTRA with frame cause bit 8. Its
reference reads raise no ECC event (section 8.3). Bit 8 goes with the first
header accepted after reset. If a restart discards that frame before its
first record is issued, no frame carries bit 8 and the next frame accepted
carries bit 9 alone. A frame accepted after a restart written before any
header carries bits 8 and 9 together. The sequence number starts at
0, both weight banks hold the default table and bank 0 is active.

10.3 Restart
------------

Writing 1 to COMMAND.RESTART starts a restart, which flushes the datapath and
keeps configuration, weights, counters, the error log, the output buffer and
the packet sequence. A pending swap request is kept as well, and the first
header accepted after the restart takes it. From the cycle after the write, ``s_axis_tready`` is low
until the restart completes. The sequencer then does the following.

1. A frame whose first record has been issued and whose end has not is
   aborted. The blocks of its open slice that were not yet issued are issued
   as SKIP blocks that do not write the reference, its remaining slices are
   sent as missing slices, and its end-of-frame word has the aborted bit set.
   Its truncated bit is set as well when the input had closed it with fewer
   than ROI-height completed rows (section 3.4) no later than the cycle of
   the restart write or watchdog expiry.
2. Every other frame whose header was accepted and whose first record has not
   been issued is discarded without any output. A frame whose end record has
   been issued finishes normally and keeps its weight bank's count until its
   end record has been coded.
3. The line buffer and the parser are cleared, and the parser is out of frame.
4. The next frame accepted is coded all INTRA with frame cause bit 9.

A frame start held for the coder to drain (section 8.3) is discarded with the
frame in step 2. The restart completes when the aborted frame's end has been
issued, or at once when there is none. RESTARTS counts it, the log records it
by the rule of section 12.4 for errors in one cycle, and IRQ_STATUS bit 5 is
set. The watchdog starts the same restart when
CTRL.WDOG_RESTART_EN is set, which is its reset value (section 11.1). A
restart written while one is in progress has
no further effect.

After the restart completes, the first frame start waits until the coder
holds nothing issued before the restart: every record has been coded, every
end-of-frame word has been written to the output buffer and every frame end
has retired its frame. Every frame started before the restart that has not
retired by then has lost its end record or its retirement to an upset
(section 11). It is retired at that point, which frees its tag and its
weight bank's count. A frame therefore never retires twice. While the link
holds the output, the wait lasts as long as the hold, and the watchdog holds
its count in the cycles in which ``m_axis_tready`` is low (section 11.1).

11. Errors and Upsets
=====================

The outcome of every error case is listed in the following table.

=================================== ==========================================
Error                               Outcome
=================================== ==========================================
bad row CRC, length or index        row zero-filled, slice forced INTRA,
                                    counted, logged, IRQ bit 0
missing rows in a present slice     zero-filled, slice forced INTRA, counted
missing slice                       header-only slice, counted
truncated frame                     end-of-frame truncated bit, counted,
                                    logged, IRQ bit 0
frame-number gap                    frame header bit 11, counted, logged,
                                    IRQ bit 0
trailer frame-number mismatch       counted, logged, IRQ bit 0
beat out of frame                   dropped, counted
container above 4,095               saturated, counted
line-buffer word, 1 bit             corrected, counted, IRQ bit 6
line-buffer word, 2 bits            line zero-filled, block substituted INTRA,
                                    counted, logged, IRQ bit 1
reference word, 1 bit               corrected and rewritten, counted,
                                    IRQ bit 6
reference word, 2 bits              poison bit set, block forced INTRA,
                                    counted, logged, IRQ bit 1
output-buffer word, 1 bit           corrected, counted, IRQ bit 6
output-buffer word, 2 bits          packet sent with inverted CRC, counted,
                                    logged, IRQ bit 1
output-buffer write past the space  words past the space refused, stream
                                    corrupt up to the next header, not
                                    counted
coder FIFO word, 1 bit              corrected, counted, IRQ bit 6
coder FIFO word, 2 bits             line coded with each value clamped to
                                    its mode's range, row owes an INTRA
                                    refresh (section 8.3), counted, logged,
                                    IRQ bit 1
coder FIFO full at a push           record refused, row owes an INTRA
                                    refresh (section 8.3), counted, logged,
                                    IRQ bit 1
triplicated bit upset               voted out and rewritten, counted
                                    (TMR_CORRECTIONS), IRQ bit 6
weight slice parity (LATENT=1)      LATENT vetoed for the block, counted
                                    (SLICE_PARITY), logged, IRQ bit 6,
                                    section 11.2
watchdog expiry                     counted, logged, IRQ bit 2, restart
                                    while CTRL.WDOG_RESTART_EN is set
=================================== ==========================================

A coder FIFO word is read only for the value lines that the block's mode codes
(eight lines for INTRA, RAW and substituted INTRA, lines 0 and 1 for LATENT,
none for SKIP), so an error in any other line has no effect and is not seen.
Each value of an uncorrectable line is clamped before it is coded, to the
range -767 to +767 for RAW, INTRA and substituted INTRA and to the range -128
to +127 for LATENT, so that every value in the stream stays inside the limits
of sections 5.2 and 6. Values already in range are coded as stored. The record headers of the coder
FIFO are triplicated registers, so an upset in a queued header is voted out
and changes no output bit.
Until the refresh of its row, a block coded from an uncorrectable FIFO word
differs between the receiver's copy and the on-chip reference. The refresh is
in the next frame that delivers the row (section 8.3).

The coder writes the output buffer only up to the space that the link
reports. A write count above the space, which only a transient on the
coder's write count can give, is cut to the space. The words past it are not
written, and the write pointer and the occupancy do not count them, so no
unsent word is overwritten and the occupancy stays exact. The stream then
lacks up to four words. The packet that holds the gap is sent with a good
CRC, so a receiver finds the gap only by a code that does not parse or by a
header that is not where it should be. It then skips to the header that the
offset field of a later packet points to (section 9.1), and decoded output is
corrupt for at most the refresh period plus one frame. No counter or log code
of section 12 covers a refused word, so it is neither counted nor logged.

The slice queue of ``pag_ingest``, the line buffer of ``pag_blockscan`` and
the packet word FIFO of ``pag_link`` refuse a write in the same way when they
are full, which only a transient can cause. A refused slice event is lost.
A lost frame end is recovered as described below. A lost present slice
leaves its line-buffer half unread and unreleased, so the input stalls until
the watchdog restart. A lost frame start leaves the frame without a frame
header, while its slices and end word are still sent, so a receiver cannot
place them. When that frame is the first after reset, a restart or a ROI
change, its rows are not marked fresh or owed, so they are coded against the
reference as it stands and its reference reads may count false
REF_UNCORRECTABLE events and set poison bits. Each row is then refreshed
within the refresh period, and decoded output is wrong for at most the
refresh period plus one frame. A refused line leaves
the block's earlier line in its place until the row's next refresh, and a
refused packet word makes the packet one word short, so a receiver drops it
as lost.
The coder grants credit for no more records than its FIFO holds, so a record
meets a full FIFO only after an upset or a transient has let it in. Such a
record is refused. It is not written, the records already queued are kept,
and the refusal is handled as an uncorrectable coder FIFO word: CF_UNCORRECTABLE
counts one, the log takes code 0x0D with the record's block row and column and
a line mask of 0, IRQ bit 1 is set, and the record's block row owes an INTRA
refresh from two cycles after the refused push. Frame start and frame end
records carry block row 0. The stream then differs from a complete one as
listed in the following table.

=================== =========================================================
Record refused      Stream and reference
=================== =========================================================
block               The block is missing from its slice. When it was the
                    slice's last block, the newest queued block of the slice
                    ends the slice instead, with its skip run closed and the
                    slice padded. When it was the first, the slice's other
                    blocks follow the previous slice without a slice header.
                    The receiver loses the row from that point to the next
                    slice header, and the row is refreshed in the next frame
                    that delivers it.
missing slice       The header-only slice is missing. The reference is
                    unchanged.
frame start         The frame header is missing, so the receiver cannot place
                    the frame's slices. Every row of the frame differs from
                    the on-chip reference until its next refresh, within the
                    refresh period.
frame end           The end-of-frame word is missing and the frame does not
                    retire. The input stalls and is recovered by the watchdog
                    restart as for a lost frame end (below).
=================== =========================================================

In each case the decoded output is wrong for at most the refresh period plus
one frame, provided CTRL.WDOG_RESTART_EN is set for a refused frame end.
A refused record stays in the coder's credit count until the coder next
empties, so it withholds one credit until then.

Every unit with state that outlives a slice reports its voter mismatches, or
its parity errors in RAD_HARD=0 builds. ``pag_enc`` and ``pag_dec`` hold no
state beyond the block in flight and are refilled for every block, so they
have no protected state. Their weights come from the weight slices of
section 11.2, which carry parity. An upset in the single-copy pipeline of
``pag_dec`` can leave one LATENT block of the reference different from the
receiver's copy until the row's next refresh: its accumulators, hidden
values, shift copies and request fields, and the copy of the latents that
goes to the stream, which is held apart from the copy that the decoder
rebuilds the block from. So can a transient in the slice selection of
``pag_wstore`` ahead of the parity bits, whose parity is then computed from
the wrong bits. In every case the row's next refresh repairs the block, so
decoded output is wrong for at most the refresh period plus one frame.

In RAD_HARD=0 builds every SRAM word carries one even-parity bit and every
protected register one parity bit. A parity error is handled as the
uncorrectable case of the same memory, and a register parity error is counted
in TMR_CORRECTIONS and sets IRQ bit 1. Nothing repairs the register, which
holds the flipped value until it is written again. Its error is reported once,
in the first cycle of the error, and can be reported again only after the
register has been written or its parity has become good again. A register that
the hardware updates regains good parity at its next update, but a value that
is computed from its own flipped value (a count, a pointer, a state) stays
wrong, so a flip there can leave the RAD_HARD=0 build out of step until
``rst_n``. A shadow register that only software writes must be rewritten by
software from its own copy. A flipped active configuration word is repaired
by writing a correct set into the shadow configuration and swapping it in.
The chip can also be reset and configured again. A restart (section 10.3)
keeps configuration and weights, so it repairs neither.

A flipped weight bank is kept out of the LATENT path in RAD_HARD=0 builds.
Every byte of the bank's 653 register words (section 12.5) has its own parity
bit, and SH_W_SHIFT[10] and SET_ID count as one byte each. NORM_LIMITS counts
as four bytes, its bits 7:0, 11:8, 23:16 and 26:24. A byte is in error from
the cycle after its parity error is first seen until it is written, which
leaves its parity good. A write of its word with the byte's strobe low does
not clear it, and neither does a second flip that makes its parity good
again. The bank is in error while any of its bytes is, and STATUS bit 4
(bank 0) and bit 5 (bank 1) show it. No block of a frame that uses the bank
is LATENT if its rows were all accepted on ``s_axis`` after the cycle in
which the error is first seen. A block whose rows were all accepted before
that cycle may be LATENT or not. When it is LATENT, all its weight reads were
made before the flip, so its latents and reconstruction match the
receiver's copy. A testbench at the ports accepts either outcome for such a
block. The exact boundary is internal: step 5 (section 7.2) reads the bank's
error state 40 cycles after the block's record enters the core (Pagosa-AE
Microarchitecture, section 3.2). The frames that use the bank are coded
without LATENT until it is rewritten.

Because the active bank cannot be written, software repairs a flagged bank
in the following order.

1. It writes a correct set into the shadow bank and swaps it in.
2. It waits until COMMAND.SWAP reads 0 and then until BANK_COUNT shows no
   frame using the flagged bank, which is now the shadow bank. Frames
   accepted before the swap still use it, and every write to it returns
   pslverr until they are coded (section 12.1).
3. It rewrites all 653 words of the flagged bank with every byte strobe
   set, after which STATUS bit 4 or 5 reads 0.

The parity error itself is counted, logged and raises IRQ bit 1 as any
register parity error. The 2,606 error flags of each bank carry no parity
of their own. A flag set by an upset stops LATENT for the bank's frames and
shows in STATUS bit 4 or 5, without a count, log entry or interrupt, and it
never lets a wrong weight through. A flag cleared by an upset matters only
after an earlier weight parity error, which was already reported, so it
needs two upsets. Software that finds STATUS bit 4 or 5 set without a
logged register parity error clears it with the same repair. In RAD_HARD=1
builds the weights are triplicated and STATUS bits 4 and 5 read 0. In
LATENT=0 builds a bank holds its set ID alone, which is then its only byte
with a parity bit, and an error in it shows in STATUS bit 4 or 5 and changes
no coding.

The slice events that the parser queues for the sequencer are triplicated
registers (parity in RAD_HARD=0 builds), so an upset in a queued event is
voted out. An event of no known kind, which a parity flip in a RAD_HARD=0
build can leave, is dropped.

A frame retires on a single frame-end pulse from the coder, and its tag and
weight bank's count stay held until then. The pulse is triplicated from the
packer's end-of-frame state on, but the frame-end record passes single-copy
pipeline registers of the sequencer, ``pag_mode`` and the coder before it.
An upset there can remove the frame end. The stream then lacks that frame's
end word, and after three more headers the parser waits for the frame's tag,
so ``s_axis_tready`` stays low. An upset in the line-buffer read slot of
``pag_blockscan`` can likewise leave a column unreleased, with the same
stall. Both are recovered by the watchdog restart (section 10.3): the
watchdog expires after WDOG_LIMIT counted cycles of the stall, the restart
clears the line buffer and the parser and retires the lost frame, and the
next frame accepted is coded all INTRA. Every frame from that one on decodes
exactly. CTRL.WDOG_RESTART_EN and WDOG_LIMIT reset to values that arm this
recovery, so it needs no register write after reset. Software that clears
the bit or writes WDOG_LIMIT to 0 gives the recovery up, and such a stall
then lasts until software writes COMMAND.RESTART.

11.1 Watchdog
-------------

The watchdog looks at every cycle in which the input waits
(``s_axis_tvalid`` high and ``s_axis_tready`` low) and no record is
admitted. Such a cycle increments the count when ``m_axis_tready`` is high
and leaves the count unchanged when ``m_axis_tready`` is low. Every other
cycle clears the count, and WDOG_LIMIT at 0 holds it at 0, which disables
the watchdog. The watchdog expires when the count reaches WDOG_LIMIT, once
for each stall: after an expiry the count starts again only after a cycle
that clears it. A source holds ``s_axis_tvalid`` until its beat is accepted,
so only progress at the input or in the core clears the count.

Output backpressure neither clears the count nor adds to it. A link that
pauses every few cycles therefore cannot hide a hang, which still expires
after WDOG_LIMIT cycles in which the link was ready. A link held for any
length of time cannot make the watchdog expire, because no legal stall
reaches WDOG_LIMIT in the cycles in which the link is ready, as shown
below.

Every wait of the core in legal operation ends in an admission, which
clears the count. The longest wait without an admission is a coder drain,
in which the sequencer issues nothing until the coder has coded every
record that it holds. Three waits are coder drains: the frame start held
after a frame of fewer than ten block rows (section 8.3), the first frame
start after a restart (section 10.3), and a header held for a free frame
tag, which waits until the oldest frame's end record has been coded. The
terms of the longest drain, counted as if every cycle were a counted
cycle, are listed in the following table.

===================== ====== ===============================================
Term                  Cycles Derivation
===================== ====== ===============================================
output words          568    The coder holds at most ten records under
                             credit and the lines of one more in its
                             stages. A record is at most 51 words: a slice
                             header word and a substituted INTRA block of
                             4 + 16 + 32 x 48 = 1,556 bits, which spans at
                             most 50 words. While the output buffer lacks
                             room for the 561 words, a packet is in
                             progress, and each cycle with the link ready
                             sends one word, 253 payload words in 256
                             cycles.
coding                176    eleven records of eight value lines, each line
                             at most 192 bits and at most two cycles at
                             four output words a cycle
quiet time            101    DRAIN_QUIET (44 cycles) after the last
                             admission, 7 cycles for the last line to reach
                             the packer, 2 flag registers, one 8-cycle slot
                             and 5 slots (40 cycles) of the same-block
                             hazard (section 6.3)
partial packet        255    the rest of a packet started by the flush
                             timeout (section 9.2) before the output buffer
                             filled, which holds the link and frees no
                             room
total                 1,100  the legal bound is taken as 1,200 cycles
===================== ====== ===============================================

The other waits are shorter. In ordinary flow, for example when the line
buffer waits for the core at the slowest link, the core waits for the room
of one record (at most 51 words) and the next slot between two admissions.
A restart issues the SKIP blocks, missing slices and end record of the
aborted frame as admissions. The input idle timeout counts only cycles in
which ``s_axis_tvalid`` is low, which clear the count, and the flush timeout
starts a partial packet only while the output buffer holds at most 252
unsent words. The coder then has room for every word it holds, so only a
partial packet started before the link was held and the buffer filled can
delay a drain, once, which the table counts. Neither register lengthens a
counted stall further at any value. An ROI change codes its frame all INTRA,
which the 1,556-bit block above already assumes. The bound holds at every ROI, E, link rate and
register setting.

WDOG_LIMIT resets to 0x0001_0000 (65,536 cycles), 54 times the bound of
1,200 cycles, so no legal stall reaches it. With the link ready, a hang is
detected 65,536 cycles after it starts, 1.02 ms at 64 MHz or eight
full-ROI frame times. A value written below 1,200 can restart the block in
legal operation.

11.2 Weight slices
------------------

The MAC arrays read the weights of the block's bank one slice at a time: the
W1 columns of one block line with every s1 for encoder layer 1, the W2 rows
of one latent pair with their s2 for encoder layer 2, the same W2 rows with
every s3 for decoder layer 1, and the W1 columns of one block line with t for
decoder layer 2. Each slice is held in a single register after the weight
store's voters, with even parity over each 8 weights and each shift computed
from the voted bits. A block uses 32 slices, eight of each kind.

A parity error in any of the 32 slices of a block vetoes LATENT for that
block (section 7.2, step 5), whatever the other candidates cost, so a flipped
slice bit never reaches the reference through a LATENT block. The block is
counted once in SLICE_PARITY and logged once with code 0x0E, and IRQ_STATUS
bit 6 is set, whatever mode the block ends in and however many of its
slices were in error. The count, the log entry and the interrupt come with
the block's coder push (section 6.3). SKIP, RAW and INTRA use no weights, so
the stream and the reference of a vetoed block match the receiver's copy.
A slice register is rewritten for the next line or pair, so a flip affects
only the block that reads it. LATENT=0 builds have no slices, and
SLICE_PARITY reads 0.

12. Registers
=============

12.1 Access
-----------

Every register is 32 bits wide and completes with zero wait states. Bits
outside a register's listed fields read 0 and ignore writes. Byte
strobes are honoured on every writable register. A write with no strobe set
to a register that would accept the write completes without pslverr and
changes nothing, and one that would be refused is refused as with strobes. The access types used are
listed in the following table.

====== =====================================================================
Type   Meaning
====== =====================================================================
RW     read and write
RO     read only, a write returns pslverr and has no effect
W1S    write 1 to a bit to trigger its action, reads return the status given
W1C    write 1 to a bit to clear it
====== =====================================================================

An access to an address not listed returns pslverr, reads 0 and has no effect.
A shadow weight-bank write (address 0x100 to 0x12C, 0x134, 0x0800 to 0x0FFC,
0x1800 to 0x19FC) while the shadow bank's frame count is not zero returns
pslverr and has no effect. Every shadow write (0x040 to 0x054, 0x100 to 0x12C,
0x134, 0x0800 to 0x0FFC, 0x1800 to 0x19FC) while a swap request is pending
returns pslverr and has no effect. ``paddr[1:0]`` is ignored. The map covers 8 KB
(``paddr[12:0]``) in every build.

12.2 Map
--------

The registers are listed in the following table.

======== ================== ==== ============= ===================================
Address  Name               Type Reset         Fields
======== ================== ==== ============= ===================================
0x000    ID                 RO   0x5041_4145   block identifier
0x004    VERSION            RO   0x0002_000x   [31:16] version 2, [1] RAD_HARD,
                                               [0] LATENT
0x008    CTRL               RW   0x0000_0001   [0] WDOG_RESTART_EN
0x00C    COMMAND            W1S  0x0000_0000   [0] RESTART, reads 1 while a
                                               restart is in progress.
                                               [1] SWAP, reads 1 while a swap
                                               request is pending
0x010    STATUS             RO   0x0000_0000   [0] active bank, [1] frame open
                                               at input, [2] restart in progress,
                                               [3] swap pending, [4] bank 0 in
                                               error, [5] bank 1 in error
                                               (section 11), [27:16]
                                               output-buffer occupancy
0x014    BANK_COUNT         RO   0x0000_0000   [3:0] frames using bank 0,
                                               [11:8] frames using bank 1
0x018    IDLE_TIMEOUT       RW   0x0000_4000   [23:0] cycles, 0 disables
0x01C    FLUSH_TIMEOUT      RW   0x0000_0800   [15:0] cycles, 0 disables
0x020    WDOG_LIMIT         RW   0x0001_0000   [23:0] cycles, 0 disables,
                                               section 11.1
0x040    SH_ROI             RW   0x0100_0100   [8:0] width, [24:16] height
0x044    SH_CODING          RW   0x0000_0001   [1:0] E
0x048    SH_RC_T12          RW   0x0500_0400   [11:0] T1, [27:16] T2
0x04C    SH_RC_T34          RW   0x0680_05C0   [11:0] T3, [27:16] T4
0x050    SH_RC_T56          RW   0x0780_0700   [11:0] T5, [27:16] T6
0x054    SH_RC_T7           RW   0x0000_07D0   [11:0] T7
0x060    ACT_ROI            RO   0x0100_0100   active copy of SH_ROI
0x064    ACT_CODING         RO   0x0000_0001   active copy of SH_CODING
0x068    ACT_RC_T12         RO   0x0500_0400   active copy of SH_RC_T12
0x06C    ACT_RC_T34         RO   0x0680_05C0   active copy of SH_RC_T34
0x070    ACT_RC_T56         RO   0x0780_0700   active copy of SH_RC_T56
0x074    ACT_RC_T7          RO   0x0000_07D0   active copy of SH_RC_T7
0x100    SH_W_SHIFT[0..10]  RW   see 12.5      shadow shifts at 0x100 + 4n,
                                               section 12.5
0x12C    SH_W_SET_ID        RW   0x0000_0000   [7:0] weight-set ID
0x130    SH_W_CRC           RO   see 12.5      CRC-32 of the shadow set
0x134    SH_W_NORM_LIMITS   RW   0x0000_0000   [11:0] NORM_BLOCK_LIMIT,
                                               [26:16] NORM_FRAME_LIMIT,
                                               section 7.4
0x140    ACT_W_SHIFT[0..10] RO   see 12.5      active copy of SH_W_SHIFT[n]
0x16C    ACT_W_SET_ID       RO   0x0000_0000   active copy of SH_W_SET_ID
0x170    ACT_W_CRC          RO   see 12.5      CRC-32 of the active set
0x174    ACT_W_NORM_LIMITS  RO   0x0000_0000   active copy of SH_W_NORM_LIMITS
0x180    IRQ_STATUS         W1C  0x0000_0000   alarm causes, section 12.4
0x184    IRQ_MASK           RW   0x0000_0007   1 enables the cause onto irq
0x190    NORM_SNAP_COUNT    RO   0x0000_0000   [10:0] C, [16] flag, [31] valid,
                                               latches the next two,
                                               section 12.7
0x194    NORM_SNAP_SUM      RO   0x0000_0000   [21:0] S, as latched
0x198    NORM_SNAP_FRAME    RO   0x0000_0000   frame number, as latched
0x200    COUNTER[0..31]     RO   0x0000_0000   event counters, section 12.3,
                                               at 0x200 + 4n
0x280    COUNTER_CLEAR      W1S  0x0000_0000   [0] clears every counter
0x300    LOG[0..15]         RO   0x0000_0000   error log, two words per entry
                                               at 0x300 + 8n, section 12.4
0x380    LOG_STATUS         RO   0x0000_0000   [4:0] entries held, [8] overflow
0x384    LOG_CLEAR          W1S  0x0000_0000   [0] empties the log
0x0800   SH_W1[0..511]      RW   default       shadow W1 words, section 12.5
0x1000   ACT_W1[0..511]     RO   default       active W1 words, section 12.5
0x1800   SH_W2[0..127]      RW   default       shadow W2 words, section 12.5
0x1A00   ACT_W2[0..127]     RO   default       active W2 words, section 12.5
======== ================== ==== ============= ===================================

A write of SH_ROI with a width or height of 0, above 256 or not a multiple of 8
returns pslverr and has no effect. The check applies to the value that the
register would take, after the byte strobes have merged ``pwdata`` into it.
In LATENT=0 builds SH_CODING and ACT_CODING read as 0 and writes to SH_CODING
are accepted and ignored, except while a swap request is pending, when they
return pslverr like every other shadow write (section 12.1). The VERSION reset
value is 0x0002_0003 in the default build.

12.3 Counters
-------------

Each counter is 32 bits wide and stops at 0xFFFF_FFFF. The monitor registers
the events before it counts them, which puts one cycle between an event at the
monitor and its increment. A read in the cycle of an increment returns the
value before it. A clear in the cycle of an increment leaves the counter at 0,
and an event at the monitor in the cycle of a clear is counted after it. The
counters are listed in the following table.

=== ======================== ====================================================
n   Name                     Counts
=== ======================== ====================================================
0   ROW_CRC_ERRORS           rows with a CRC mismatch
1   ROW_LENGTH_ERRORS        rows with a wrong number of data beats
2   ROW_INDEX_ERRORS         rows with a wrong index
3   MISSING_ROWS             rows zero-filled in a present slice, never received
4   FRAME_GAPS               frame-number gaps
5   TRUNCATED_FRAMES         frames closed with rows missing
6   TRAILER_MISMATCHES       trailers with a wrong frame number
7   DROPPED_BEATS            beats dropped out of frame or past the ROI
8   SATURATED_PIXELS         containers above 4,095
9   FRAMES_IN                headers accepted
10  FRAMES_OUT               end-of-frame words written
11  MISSING_SLICES           header-only slices written
12  DEGRADED_SLICES          slices written with L above 0
13  FORCED_INTRA_BLOCKS      blocks coded INTRA by a forcing cause
14  SUBSTITUTED_BLOCKS       blocks coded substituted INTRA
15  LB_CORRECTED             line-buffer words corrected
16  LB_UNCORRECTABLE         line-buffer words uncorrectable
17  REF_CORRECTED            reference words corrected
18  REF_UNCORRECTABLE        reference words uncorrectable
19  OB_CORRECTED             output-buffer words corrected
20  OB_UNCORRECTABLE         output-buffer words uncorrectable
21  TMR_CORRECTIONS          cycles with a voter mismatch, and register parity errors reported (section 11)
22  PACKETS                  packets sent
23  IDLE_WORDS               idle words sent
24  IN_STALL_CYCLES          cycles with s_axis_tvalid high and s_axis_tready low
25  OUT_STALL_CYCLES         cycles with m_axis_tvalid high and m_axis_tready low
26  RESTARTS                 restarts completed
27  WATCHDOG_EXPIRIES        watchdog expiries
28  CF_CORRECTED             coder FIFO words corrected
29  CF_UNCORRECTABLE         coder FIFO words uncorrectable
30  SLICE_PARITY             blocks with a weight slice parity error
                             (section 11.2), 0 in LATENT=0 builds
31  NORM_FLAGGED_FRAMES      end-of-frame words written with bit 18 set
                             (section 7.4), 0 in LATENT=0 builds
=== ======================== ====================================================

12.4 Alarm and error log
------------------------

The bits of IRQ_STATUS are listed in the following table. ``irq`` is the OR
of the IRQ_STATUS bits enabled by IRQ_MASK, registered from the values that
both registers take at the same edge, so it changes at the edge at which
IRQ_STATUS or IRQ_MASK changes. A cause set in the cycle of a W1C write
to its bit stays set.

==== ======================= =================================================
Bit  Name                    Set by
==== ======================= =================================================
0    INPUT_ERROR             bad row, truncated frame, gap, trailer mismatch
1    MEM_UNCORRECTABLE       any uncorrectable SRAM word or register parity
2    WATCHDOG                watchdog expiry
3    DEGRADED                a slice written with L above 0
4    LOG_OVERFLOW            an error not logged because the log was full
5    RESTART_DONE            a restart completed
6    SEU_CORRECTED           a corrected SRAM word, a voter mismatch or a
                             weight slice parity error
7    NORM_FLAG               an end-of-frame word written with bit 18 set
                             (section 7.4), off in IRQ_MASK at reset
==== ======================= =================================================

The error log holds the first 16 errors since reset or LOG_CLEAR. Entry n is
two words. Word 0 holds the code in bits 31:24 and the detail in bits 23:0, and
word 1 holds the frame number of the last header accepted. At most one entry is
written per cycle. When several errors occur in one cycle, the lowest code is
logged and the others are only counted. An error arriving while the log is
full sets the overflow bit. The codes are listed in the following table.

==== ===================== ================================================
Code Error                 Detail
==== ===================== ================================================
0x01 row CRC               [7:0] row position
0x02 row length            [7:0] row position, [23:8] data beats received
0x03 row index             [7:0] row position, [15:8] index received
0x04 truncated frame       [8:0] rows completed, [11:9] cause: 1 header,
                           2 idle timeout, 3 trailer
0x05 frame-number gap      [23:0] frame number received, bits 23:0
0x06 trailer mismatch      [23:0] trailer frame number, bits 23:0
0x07 line buffer, 2 bits   [4:0] block row, [9:5] block column,
                           [17:10] line mask
0x08 reference, 2 bits     [4:0] block row, [9:5] block column
0x09 output buffer, 2 bits [10:0] buffer address
0x0A watchdog expiry       0
0x0B restart               [0] 1 when started by the watchdog
0x0C register parity       0
0x0D coder FIFO, 2 bits    [4:0] block row, [9:5] block column,
                           [17:10] uncorrectable lines, bit r for line r
0x0E weight slice parity   [4:0] block row, [9:5] block column,
                           [10] an encoder slice, [11] a decoder slice
==== ===================== ================================================

Codes 0x07, 0x08, 0x0D and 0x0E are logged once per block, whatever the number of
its words in error.

12.5 Weight banks
-----------------

Two weight banks are held, each a full weight set of section 6.1: W1, W2, the
81 shifts, the set ID and the latent-norm limits. One bank is active and used
by new frames, the other is the shadow bank, written by software. A set is
653 register words, listed in the following table with their bank index,
which gives the CRC order.

=========== ============= =====================================================
Bank index  Shadow word   Contents
=========== ============= =====================================================
0 to 511    SH_W1[j]      W1[j / 16][4(j mod 16) + m] in byte m, m = 0 to 3
512 to 639  SH_W2[j]      W2[j / 8][4(j mod 8) + m] in byte m, m = 0 to 3
640 to 650  SH_W_SHIFT[n] shift q = 8n + m in bits 4m+3:4m, m = 0 to 7, of
                          the list s1_0 to s1_31 (q = 0 to 31), s2_0 to s2_15
                          (q = 32 to 47), s3_0 to s3_31 (q = 48 to 79) and t
                          (q = 80)
651         SH_W_SET_ID   [7:0] set ID
652         SH_W_NORM_    [11:0] NORM_BLOCK_LIMIT, [26:16] NORM_FRAME_LIMIT
            LIMITS
=========== ============= =====================================================

SH_W_SHIFT[10] holds t in bits 3:0. The active words (ACT_W1, ACT_W2,
ACT_W_SHIFT, ACT_W_SET_ID, ACT_W_NORM_LIMITS) have the same layout. Both banks reset to the
default set of section 6.2, so SH_W_SHIFT[0..3] reset to 0x9999_9999,
SH_W_SHIFT[4..9] to 0 and SH_W_SHIFT[10] to 0x0000_0009.

LATENT=0 builds hold no weights. Each bank keeps its set ID, and the set ID,
the configuration, the swap and the frame-count lock work as in LATENT=1
builds. Every other word of the weight windows (SH_W1, ACT_W1, SH_W2, ACT_W2,
SH_W_SHIFT, ACT_W_SHIFT, SH_W_NORM_LIMITS, ACT_W_NORM_LIMITS) reads 0, and a
write to a shadow word among them is accepted and ignored. A write there
returns pslverr exactly where a LATENT=1 build would refuse it: while the
shadow bank's frame count is not zero or a swap request is pending. SH_W_CRC
and ACT_W_CRC read 0.

Each bank has a frame count: the number of frames that use it, from the
acceptance of the frame's header until the frame's end record has been coded or
the frame is discarded by a restart. Writes to the shadow bank are refused
while its count is not zero (section 12.1).

Writing 1 to COMMAND.SWAP requests a swap. A pending request is taken by the
first header accepted in a later cycle than the write: that header swaps the
active and shadow banks, copies the shadow configuration (0x040 to 0x054) into
the active configuration and captures the new settings into its descriptor.
Earlier frames finish with their own settings. Shadow writes are refused from
the cycle after the swap request until the swap has been taken, so software
writes the whole shadow set first, then requests the swap, and waits for
COMMAND.SWAP to read 0 before it writes the next set. A second request while
one is pending has no further effect, and neither has a request written in the
cycle in which a header takes the pending one.

The CRC registers hold CRC-32 (section 3.2) of the set's 653 register words
in bank index order, each word taken least significant byte first. Each bank
has its own pass over its words, and a write to the bank starts its pass
again, so writes closer together than one pass delay the result. SH_W_CRC
and ACT_W_CRC show the last completed pass of the bank that is shadow or
active at the time of the read, which is the CRC of the set as written at
most 1,400 cycles after the last write to it. A swap taken before the
written bank's pass completes therefore shows, in ACT_W_CRC, the CRC of that
bank's earlier content until the pass completes, and software that checks
ACT_W_CRC waits 1,400 cycles after its last shadow write. After reset both
banks hold the default set and both registers read its CRC (0x7777_78F5)
from the first access.

12.6 Meeting requests
---------------------

Where two requests meet on one resource in one cycle, the outcome is listed in
the following table.

====================================== ========================================
Requests in one cycle                  Outcome
====================================== ========================================
APB write to COMMAND.SWAP and header   header uses the old set, a later header
                                       takes the swap
shadow write and pending swap          write refused, section 12.5
shadow write and the header that       write refused, no bank changed
takes the pending swap
active-window read and the header      read returns the word of the bank
that takes a swap                      active before the header
shadow weight write and bank lock      refused when the count before the cycle
                                       is not zero
counter read and increment             read returns the value before
counter clear and increment            counter reads 0 afterwards
counter clear and event                event counted after the clear
IRQ W1C and the cause                  bit stays set
weight byte write and the byte's       byte not in error afterwards
parity error (RAD_HARD=0)              (section 11)
NORM_SNAP_COUNT read and a snapshot    read returns the earlier snapshot and
published                              latches it, the new one is read next
log clear and an error                 log empty afterwards, error not logged
restart write and an input beat        beat accepted in the write's cycle is
                                       processed, later beats wait
restart and the input's close of the   truncated bit set in the aborted end
frame that it aborts                   word when the close is not later than
                                       the restart's cycle. A close during
                                       the restart (early header or idle
                                       timeout) may set it or not
restart and a close by an early header the close is counted and logged when it
or the idle timeout while the input is is made before the restart clears the
held                                   parser (section 10.3 step 3). In the
                                       cycle that clears the parser no close
                                       is made
restart and frames in flight           section 10.3
====================================== ========================================

12.7 Latent-norm snapshot
-------------------------

Each measured frame publishes its statistics (section 7.4) into the snapshot
registers in the cycle of its end record's coder push. A snapshot takes three
registers, and at a small ROI a frame ends every few hundred cycles, so a read
of NORM_SNAP_COUNT returns the latest snapshot's C, flag and valid bit and
latches its S and frame number into NORM_SNAP_SUM and NORM_SNAP_FRAME. Those
two return the latched values until NORM_SNAP_COUNT is read again, whatever
frames end in between, so software reads NORM_SNAP_COUNT first and then the
other two. The valid bit is set by the first snapshot published after reset.
After reset, and in LATENT=0 builds at all times, the three registers read 0.
A restart keeps them.
