.. ============================================================================
.. design_review.rst : findings against the plan and their coverage
.. ============================================================================

==========================
Pagosa-AE Design Review
==========================

1. Scope
========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second reading of the plan against the requirements
added findings 11 to 16. The release that added the LATENT path, coder FIFO
error containment and one feedback voter per triplicated copy was read again
by a reviewer with no part in those changes, who had only the requirements,
the specification and the microarchitecture, and added findings 17 to 27.
The coder drain for small ROIs and the RAD_HARD=0 weight-bank containment
were read in the same way by a reviewer with no part in them, who had only
the requirements, the specification and the microarchitecture, and added
findings 28 to 33. The RTL of release 1.0 was then read unit by unit
against the specification by a reviewer with no part in it, who added
findings 34 to 39. Findings 34 to 37 were shown by single deposits in a
scratch copy of the top-level testbench on the team's simulator, which is not
part of the project. The RTL change that closed findings 34 and 35
(triplicated queue entries, dropped events of no known kind, triplicated
done pulse, ended bits and the sweep after a restart) was read by a reviewer
with no part in it, who added finding 40 and showed it in the same way. The
other cases worked through it showed no fault: a restart with the open
frame's end not issued, with an end issued and not yet coded and with no
frame started, a late done pulse and a tag reused after the sweep, a record
between admission and the coder FIFO, a queue event of kind 3 in one and in
all copies, BANK_COUNT after the sweep, a software restart in the cycle of a
watchdog restart or of a frame end record, reset during the sweep wait and
the parity of the new registers in RAD_HARD=0 builds. The release that pads
every frame-end segment, steps the coder FIFO, output buffer, packet ring,
packetizer, slice queue, line buffer, sequencer and watchdog per copy, refuses
writes into a full queue and arms the watchdog restart at reset was read by a
reviewer with no part in it, from the documents and the RTL, who added
findings 70 to 73 and made no simulation run. Findings 41 to 47, 60 and 61
were found while the fixes were made, by asking of every field that carries
a frame end through a single-copy stage, of every counter loaded from its
own voter and of every queue whether one upset or transient could hang the
input or overflow the queue. The other cases worked through
it showed no fault: a software or watchdog restart before the trailer, in
the trailer's cycle, with the end record between sequencer and coder, with
the end word pending in the packer and the link held, after the end word
left, in the cycle of the next header and during the sweep wait; a refused
block, first block, last block, missing slice, frame start and frame end,
a refused frame end followed by a restart and the credit that a refused
record withholds; the watchdog at its reset values under a held, a pausing
and a never-returning link, with the legal drain recomputed (459 words in
465 ready cycles, 144 coding and 73 quiet cycles, 682 in all), input idle,
flush timeout and ROI change; a refused output-buffer word and the header
offset that resynchronizes the receiver; and an access in the first cycle
after reset. Finding 74 was shown by a one-cycle force on the packetizer's
read enable in a scratch copy of the top-level testbench. The fix of finding
78 was read by a reviewer with no part in it, from the documents and the
RTL with simulation runs of their own, who added findings 79 to 81 and
worked through these cases without finding a fault: a close by trailer
(with and without a trailer mismatch), early header and idle timeout, with
and without a partly received slice and with the slice queue full or not; a
restart or watchdog restart before, in and after the close cycle; word 1 of
the entry against a header accepted soon after the close; log full, log
clear and counter clear in the same cycle; and the sequencer's truncation
pulse, whose timing did not change. Each finding below gives the failing case, its
severity, the fix taken into the specification and the test or run that covers
it. The last column is filled in as tests land, and it says so where a finding
has no covering run yet.

2. Findings
===========

The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A swap is taken at frame f+1's header while frame f still waits in the
       line buffer. No block is in flight, so a shadow write is accepted, and
       frame f's remaining LATENT blocks use half-new weights while its header
       names the old set.
     - high
     - Every per-frame setting is captured into the frame descriptor. Each
       bank has a frame count from header acceptance to the frame's end, and
       shadow writes are refused while it is not zero (interface section 12.5).
     - ``swap_lock``: swap in a frame's last cycle under held backpressure,
       shadow writes refused while the swap is pending and while the bank is
       in use, upset deposited in a shadow copy with the stream unchanged.
       ``latent_swap_in_flight``: LATENT blocks of the old set still in
       flight across the swap, shadow writes refused, stream and reference
       bit-exact. ``latent_swap_upset``: the same with an upset in the
       shadow copy.
   * - 2
     - The source stops mid-frame without a trailer. The open slice never
       completes, and zero-filling the remaining 20 slices when the next header
       comes stalls the input for about 18 frames.
     - medium
     - An input-idle timeout closes the frame. A slice with no received row is
       sent header-only and takes no block slot. Rows missing from a partly
       received slice are flagged and read as zero without being written, so
       they cost the input nothing (interface sections 3.4 and 3.5).
     - ``err_idle_timeout``, ``err_missing_trailer``,
       ``err_crc_then_missing_trailer``
   * - 3
     - A line-buffer double-bit error is found mid-slice after the slice
       header has left, so the zeroed block is not marked.
     - medium
     - The line is zero-filled, the block is forced INTRA and coded as
       substituted INTRA with its line mask, and the error is logged.
     - ``err_lb_double``
   * - 4
     - Between ``rst_n`` rising and the internal reset release, ``tready`` is
       high and a zero-wait APB write completes, so a beat and a write are lost.
     - medium
     - Ports are held closed by unit-local flops behind the synchronized
       reset. The specification gives the edge at which each port opens
       (section 10.1).
     - ``reset_mid_frame``, ``restart_mid_frame``
   * - 5
     - With LATENT 101, RAW 98 and INTRA 102 bits the outcome depends on the
       order of comparison.
     - medium
     - Two-step decision with one outcome (section 7.2).
     - ``mode`` unit test, tie cases and cover points. ``mode_latent``:
       LATENT bits equal to, one below and one above the winner of each
       kind.
   * - 6
     - A coder FIFO sized at the pipeline depth refuses credit one slot in
       four, so the core runs at 75 % and the input stalls every slice.
     - medium
     - The FIFO holds the pipeline's records plus margin (8 for 5, and
       credit for 10 in 16 slots for 7 since the hidden layer) and credit
       is registered.
     - ``workload_200`` counts input stall cycles.
   * - 7
     - The last frame's final bits stay in the packer until the next frame.
     - medium
     - End-of-frame word padded to a word boundary, flush timeout for partial
       packets.
     - ``flush_single_frame``
   * - 8
     - After power-up the first frame reads never-written reference words and
       reports thousands of false ECC events.
     - medium
     - ECC results are ignored for rows whose fresh bit is set by reset,
       restart or ROI change (section 8.3).
     - ``smoke`` from a random start state checks the ECC counters, the log
       and the alarm. ``roi_change`` checks that growing the ROI raises no
       ECC event.
   * - 9
     - With single-value B-Code words the ratio margin on the workload is
       under 1 %.
     - medium
     - Pair coding of RAW and INTRA values (section 5.6). The ratio is
       defined on 16-bit containers with the 12-bit figure beside it.
     - ``workload_200`` reports both ratios.
   * - 10
     - A saturated frame with absolute first pixels costs more than the link.
     - medium
     - INTRA predicts each line's first pixel from the line above.
     - ``workload_200`` contains the saturated frame and reports peak
       output-buffer occupancy.
   * - 11
     - A count-based in-flight limit lets frame k+1 read a block before frame
       k has written it back when most slices of frame k are missing.
     - high
     - Admission compares the block's coordinates with the blocks issued in
       the three previous slots, the window of the read-to-write latency.
     - ``roi_tall_missing`` (ROI 8 x 256, one slice delivered, next frame
       follows).
   * - 12
     - A missing slice loses its scheduled refresh, so a row can stay wrong
       for 63 frames where 33 are allowed.
     - high
     - An owed bit per block row, set by the refresh schedule, reset, restart
       and ROI change, cleared only when the row is coded (section 8.3).
     - ``refresh_missing_slice`` (the owed row is the last slice, because
       rows are counted by arrival and only trailing slices can be missing)
   * - 13
     - One upset in the single reset synchronizer resets all three copies of
       every triplicated register.
     - high
     - Three synchronizers, one per TMR copy domain, and a voted reset for
       unreplicated logic.
     - ``common_rst_sync`` unit test (one chain glitched). The upset
       campaign (``upset_campaign_0`` to ``_3``) flips synchronizer flops at
       the top level.
   * - 14
     - Synthesis may merge the three copies of a triplicated bit, and every
       check in the plan would still pass.
     - high
     - Copies carry keep attributes. The synthesized netlist is checked for
       three flops per protected bit.
     - ``make synth`` (triplication check: every protected bit has three
       flops and three feedback voters; with the attributes removed the check
       fails). The routed netlist and upset injection on it are not run
       yet.
   * - 15
     - An upset in unprotected credit or pointer state loses blocks at every
       later stall or hangs the block.
     - high
     - Every control state that outlives a slice (credit counts, FIFO and
       buffer pointers, parser and packer state) is held in triplicated
       registers.
     - The upset campaign draws credit counts, FIFO and buffer pointers,
       parser, packer and packetizer state among its classes, and none of
       its 1,000 upsets changes an output bit.
   * - 16
     - A frame without a last block (idle timeout before any row, or a
       restart) leaves its weight bank locked.
     - medium
     - A bank's count follows the frame's descriptor, which retires when the
       frame's end record has been coded or the frame is discarded.
     - ``bank_count_empty_frame``
   * - 17
     - A restart written just after frame f's end record was issued could be
       read as discarding f, which would free f's weight bank while its last
       LATENT block is still being decoded.
     - medium
     - The sequencer discards only frames none of whose records were issued,
       and the specification now says so (section 10.3).
     - ``restart_after_end``: restarts 0 to 12 cycles after the end record of
       a LATENT frame, BANK_COUNT read back to back until the frame is coded,
       frame ended normally, next frame all INTRA with cause bit 9. Shadow writes in every
       cycle are not tried.
   * - 18
     - The coder FIFO held record headers in plain flops. One upset in the
       kind of a queued end record loses the end word, so the frame never
       retires, its bank stays locked and four such frames stop the input.
     - medium
     - Record headers are triplicated registers, parity in RAD_HARD=0.
     - ``bcode`` unit test: an upset in one copy of a queued end record
       changes nothing. ``bcode_rh0``: one report per parity flip.
   * - 19
     - In RAD_HARD=0 a parity flip in a register that the hardware computes
       from its own value (phase, pointer, count) regains good parity but
       keeps the wrong value.
     - medium
     - Not fixed. The specification states the consequence (section 11), and
       it is in the known-issues list.
     - None.
   * - 20
     - An upset in the output voter of a triplicated register in a cycle in
       which the register is loaded reaches all three copies. Registers whose
       enable is tied high take every next state from one voter.
     - medium
     - Fixed for every register whose wrong value could outlast the
       refresh period plus one frame, hang or overflow a queue: the
       sequencer state and phase, the ring pointer of ``pag_mode``, the
       coder FIFO pointers, credit and admission timer, the packer's write
       limit and count, the output buffer, packet ring and packetizer
       counts, the slice queue and line-buffer state and the watchdog are
       ``pag_tmr_loop`` registers, whose copies compute their own next
       state. Weight bank counts are derived from the descriptor table
       and cannot drift. The known-issues list gives the effect of a
       transient in each register that is still loaded from one voter.
     - ``cf_timer_zero``, ``link_guard_count``; the upset campaign draws
       from the copies of every ``pag_tmr_loop`` register.
   * - 21
     - In RAD_HARD=0 with LATENT, a flipped active weight makes every later
       LATENT block decode differently from the receiver until software acts,
       and the active registers are read-only.
     - medium
     - In RAD_HARD=0 each weight bank keeps an error flag per parity byte,
       set by the byte's parity error and cleared only by a write of the
       byte. A block is refused LATENT when its bank is in error at step 5,
       from one cycle after the error is seen, and STATUS bits 4 and 5 show
       the state. LATENT blocks decided before are repaired by the next
       refresh of their row (section 11).
     - ``mode_latent_rh0``: step 5 refused for a bank in error, read in cycle
       A+28 alone. ``wstore_rh0``: error state from the cycle after the flip,
       kept through a second flip and a write of the other bytes, cleared by
       a write of the byte, STATUS bits. ``weight_parity_bound_rh0``: one
       active weight flipped in mid-run, receiver and on-chip reference agree
       again within the refresh period plus one frame.
   * - 22
     - A double error in the sign bit of a coder FIFO value makes a value of
       -1024 or a latent of -896, which a receiver sized from the
       specification cannot decode.
     - medium
     - Values of an uncorrectable line are clamped to the mode's range before
       coding (section 11).
     - ``bcode`` unit test: sign-bit double errors are coded clamped.
       ``err_cf_double``, ``err_cf_double_latent``.
   * - 23
     - The bound of eight records between a coder FIFO error and its report
       has one cycle of margin.
     - low
     - Recounted: the eighth record after the failing block can be issued in
       the cycle after its pop and the ninth nine cycles after it, while the
       report is seen three cycles after the pop, six cycles of margin. The
       next frame now waits for the coder to drain after a frame of fewer
       than eight block rows, so the row's first block in the next frame is
       at least the tenth record, one slot more, and the refresh is in the
       next frame that delivers the row for every ROI (section 8.3).
     - ``bcode`` unit test: drained flag against a model of pops and line
       reads, never high with a report still to come. ``seq`` unit test and
       assertion ``a_start_drained``: frames after small frames start only
       drained. ``err_cf_double_bound``: 8 x 64 ROI with the coder FIFO held
       full. ``err_cf_double_small_roi``: 24 x 16 and 8 x 8 ROIs, row
       refreshed in the next frame.
   * - 24
     - TMR_CORRECTIONS was defined both per cycle and per parity flip.
     - low
     - Counted once per parity flip (section 12.3).
     - ``reg_parity_once_rh0``
   * - 25
     - The synthesis check would fail, or need an unstated exemption, for
       triplicated registers whose enable is tied high.
     - low
     - The check reports those registers separately.
     - ``make synth``
   * - 26
     - The error section claimed protection of state that outlives a block,
       where the triplication covers state that outlives a slice.
     - low
     - Wording corrected. The SKIP-run length is triplicated, and the slice
       level travels in the triplicated record header.
     - ``upset_unprotected`` (pipeline registers)
   * - 27
     - The documents still described the LATENT build as absent.
     - low
     - Documents updated.
     - None needed.
   * - 28
     - The drained flag was registered from a coder credit count of zero. The
       count register has its enable tied to 1, so one transient in its
       next-state logic or output voter leaves it one too high in all three
       copies, as does one parity flip in RAD_HARD=0. With a 256 x 32 ROI the
       next frame start then waits for ever, the input stalls, and a
       watchdog restart does not help. The core is hung until ``rst_n``.
     - medium
     - The drained flag is taken from equal FIFO pointers, a self-clearing
       timer of 32 cycles since the last admission and an idle check stage
       (microarchitecture section 3.3). The credit count is reloaded from
       the pointers whenever that timer is 0, so a wrong count no longer
       lasts until ``rst_n``. A restart needs no step for the hold, which
       ends once the coder empties (section 10.3).
     - ``bcode`` unit test: five deposits of a count one too high in all
       three copies, drained 32 cycles later each time and the count right
       again, and the drained flag against a model of pops, line reads and
       admissions. The same test on the old flag fails with "not drained
       4000 cycles after a credit count one too high". Assertions
       ``a_push_within_quiet`` and ``a_quiet_count``. ``roi_one_block``,
       ``roi_odd``, ``err_cf_double``, ``err_cf_double_small_roi``,
       ``smoke``, ``seq`` and ``seq_rh0`` pass on the team's simulator. The
       bounded liveness proof of a held frame start was not written.
   * - 29
     - The hold applies below eight block rows, where seven would do. At
       seven rows the first block of a row in the next frame is at least
       record 9 after the failing block, and the report is seen six cycles
       before record 9 can issue. Every frame of a 256 x 56 ROI pays about
       32 cycles, leaving about 10 cycles of input margin per frame.
     - low
     - None. Eight rows keep the margin of one slot taken in finding 23,
       so that no report timing is exactly at its bound. The hold ends in
       the same cycle as before the change of finding 28.
     - ``err_cf_double_small_roi``. ``err_cf_double_bound`` runs on an 8 x 64
       ROI, the smallest without the hold. The 256 x 56 back-to-back run of
       IN_STALL_CYCLES was not made.
   * - 30
     - The repair procedure of a flagged weight bank omitted the wait for
       its BANK_COUNT to reach 0 after the swap. Frames accepted before the
       swap still use the bank, so a driver that rewrites it at once gets
       pslverr on every word and STATUS bit 4 or 5 stays set.
     - low
     - The procedure is a numbered list with the wait as its second step
       (section 11).
     - None yet. The directed APB test of the whole procedure is not
       written.
   * - 31
     - The LATENT refusal boundary was stated at an internal cycle (28 cycles
       after the record enters the core) that no port shows, so a testbench
       at the ports could not tell the expected outcome of a block admitted
       near the flip. A retiming register on the error OR would also move
       it. The text about blocks decided LATENT with the flipped weight
       described a case that cannot occur, because all weight reads end at
       A+23.
     - low
     - Stated at the ports: no block whose rows were all accepted after the
       error is LATENT, and one whose rows were accepted before may go
       either way and matches the receiver when LATENT (section 11). Cycle
       A+28 stays in the microarchitecture.
     - Assertion ``a_latent_bank_clean`` in the ``pag_mode`` checker: no
       LATENT header when the block's bank was flagged in cycle A+28, with
       the bank taken at admission. ``mode``, ``mode_latent_rh0`` and
       ``weight_parity_bound_rh0`` pass with it on the team's simulator.
       The sweep of the flip over one slot was not written.
   * - 32
     - The 2,068 weight error flags of the RAD_HARD=0 build have no parity.
       An upset that sets one stops LATENT for the bank's frames with no
       count, log entry or interrupt.
     - low
     - Documented as an exception (section 11). A set flag only withholds
       LATENT and shows in STATUS bit 4 or 5, and a cleared flag matters
       only after a weight parity error that was already reported, so two
       upsets. Software clears an unexplained STATUS bit with the repair
       procedure.
     - None needed for the exception. A flag upset test was not written.
   * - 33
     - Two flips of one weight byte give one TMR_CORRECTIONS increment,
       because the second makes parity good, while the counter table said
       one per flip.
     - low
     - The counter counts register parity errors reported (section 12.3),
       with the reporting rule of section 11.
     - ``wstore_rh0``: second flip keeps the error state. A counter check on
       the double flip was not written.
   * - 34
     - The eight slice queue entries in ``pag_ingest_queue`` are plain
       flops, though an entry waits as long as the core is busy and without
       limit under output backpressure. One flip of bit 1 in the kind of a
       queued frame end turns it into a frame start. The frame's end record
       is never issued, its tag stays busy and started, and three frames
       later the parser waits for that tag for good. A restart frees only
       frames that have not started, so only ``rst_n`` recovers, and
       BANK_COUNT of the bank never returns to 0. A kind that reads 2'b11
       halts the sequencer at once, and the input stays stalled unless the
       watchdog restart is enabled.
     - high
     - Fixed. Each entry is a triplicated register with feedback voters
       (parity in RAD_HARD=0), and the sequencer drops a queue event of no
       known kind; the frame it ends is then retired by the watchdog
       restart (finding 35).
     - ``upset_hang_recovery`` (deposits on a queued frame end, kinds 0 and
       3, with the watchdog restart enabled); ``ingest_queue`` proof.
   * - 35
     - A frame's tag and bank count are freed only by the coder's one-cycle
       done pulse. The frame end reaches it through single-copy flops
       (``seq_core_rec``, the ``pag_mode`` context and ``mode_bcode_hdr``,
       the coder stages, which hold under backpressure, and
       ``end_written_q``, ``done_q`` and ``done_tag_q`` in the packer). One
       upset there leaves the tag busy and started for ever, with the same
       hang as finding 34, which no restart clears. Finding 18 closed this
       for the coder FIFO headers only, and the known issue on the packer
       says "no hang".
     - high
     - Fixed. The done pulse stages are triplicated, each tag has a
       triplicated ended bit and a done pulse retires only a tag whose end
       was issued. After a restart the next frame start waits until the
       coder is idle (no record in its FIFO or pipeline, no end pending,
       from voted state), and then every frame still started is retired, so
       a lost frame end is recovered by the watchdog restart and a late
       done pulse cannot retire a reused tag. The restart on expiry is
       armed from reset (interface section 11.1).
     - ``upset_hang_recovery`` (deposits on ``done_q``, the end record in the
       sequencer's record register and the coder stages, with the watchdog
       restart enabled).
   * - 36
     - The read slot of ``pag_blockscan`` (``slot_q``) is a plain flop that
       decides which line-buffer column, or with ``last`` which whole half,
       is released. One flip of ``half``, ``active`` or ``line`` during a
       slice's last block leaves a column never released, and the parser
       waits for it for good. The watchdog restart, armed from reset, is the
       only way out. A flip of ``last`` or ``bcol`` on an earlier block
       releases columns still to be read, and the parser overwrites rows
       that are then coded as the picture with no flag.
     - high
     - Recovered by the watchdog restart, which clears the line buffer; no
       RTL change. The slot's fields come from the sequencer's single-copy
       record register, so triplicating the slot alone would not close the
       case. An early release corrupts at most the blocks of that slice,
       coded and rebuilt alike, until the next frame.
     - ``upset_hang_recovery`` (deposit on ``slot_q.half`` in a last block,
       with the watchdog restart enabled). A middle-block deposit is not
       run.
   * - 37
     - The credit count is reloaded from the FIFO pointers while the
       admission timer reads 0. The timer's enable is tied to 1, so a
       transient in its output voter at 32, 16, 8, 4, 2 or 1 loads 0 into
       all copies with up to five records in flight. Credit then exceeds
       the FIFO, and when the output buffer fills, more than eight records
       are pushed, which corrupts the stream and the reference. The known
       issue on a voter that reaches all copies says such a transient is
       contained by this reload.
     - medium
     - Fixed. The pointers, the credit count and the admission timer are
       ``pag_tmr_loop`` registers whose copies compute their next value
       from their own feedback voter, so the reload of each copy reads the
       timer and pointers of that copy (microarchitecture section 3.3). A
       record that still meets a full FIFO, after a transient in the
       count's output voter or a fault in the sequencer, is refused and
       handled as a coder FIFO error (interface section 11). The checker of
       every FIFO of the block asserts that it is never written full.
     - ``cf_timer_zero``: the deposit of the finding at 128 x 128, the link
       held until the FIFO had been full for 2,000 cycles. The FIFO held at
       most 8 records, 2 were refused, counted and logged, frames 6 and 7
       decoded wrong and every later frame exactly.
       ``cf_credit_transient``: credit forced high for one slot with the
       FIFO full and the next record a frame start, a frame end, a slice's
       first or its last block. Each was refused, at most two frames
       decoded wrong, and the frame end was recovered by the watchdog
       restart. With the fix reverted both tests saw 9 or 10 records and
       failed. ``formal-tmr`` tasks ``loop`` and ``loop_feedback``.
   * - 38
     - The hardening rule protects control state that outlives a slice, but
       findings 34 to 36 come from state that carries a single per-frame
       event or holds under backpressure. ``upset_unprotected`` draws only
       from ``pag_mode``, ``pag_bcode`` and the MAC arrays, so no run ever
       struck ``pag_ingest``, ``pag_blockscan``, ``pag_seq``,
       ``pag_refstore``, the packer's end flops or ``pag_link_pack``. The
       "no hang" statements of the known issues rest on no run.
     - low
     - Partly fixed. Microarchitecture section 6 restates the rule, and the
       single-event carriers of findings 34 to 36 get timed deposits. The
       target list of ``upset_unprotected`` is not extended.
     - ``upset_hang_recovery``.
   * - 39
     - Microarchitecture section 6 lists the registers with an enable tied
       to 1 as 196 bits. The RTL also ties the weight-store read words, the
       CRC pass state, the packer's write limit, the watchdog fired flag
       and the ring pointer of ``pag_mode``, and the known issues give 342
       and 346 bits.
     - low
     - Fixed in the documents. Microarchitecture section 6 and the known
       issues give the list and figure of the ``make synth`` report: 13
       registers, 176 bits in the full build of this release.
     - ``make synth`` (triplication check listing).
   * - 40
     - The sweep after a restart waits until the coder is idle, and the
       coder is idle only once no end-of-frame word is pending in the
       packer. A pending end word leaves only when the word that holds its
       start is complete in the accumulator. One upset in the length of a held end
       segment (bit 5 of ``concat_pack_seg.len``, or the length fields of
       the earlier coder stages, all single copies) makes it 0, so the
       end word is pending with an empty accumulator and needs bits that
       only the next frame's header brings. Before this change that header
       completed the word and the frame retired. Now, if a restart comes
       first (software, or the watchdog for any other stall), the next
       frame start waits for the sweep, the sweep waits for the end word
       and the end word waits for the frame start. The input stalls for
       good, and every further restart, the watchdog restart included,
       ends in the same wait. Only ``rst_n`` recovers.
     - high
     - Fixed. The packer takes every segment that carries a frame end as
       one word and pads it to the word boundary, and counts the end word
       from the padded end, so a pending end word is always complete in
       the accumulator and leaves once the output buffer has room. A
       zeroed or changed length of an end segment therefore changes no
       output bit. Normal frame ends keep their timing and the stream is
       unchanged.
     - ``upset_hang_recovery`` points 7 and 8: bit 5 of the end segment's
       length cleared at the packer with the link held, after the last
       frame before a pause, then COMMAND.RESTART (point 7) or a core
       stall until the watchdog restart (point 8) before the next header.
       Both resume with one restart and every frame from the refresh
       period plus one frame on decodes exactly (point 7 no frame wrong,
       point 8 only the frame discarded by the restart). On the RTL before
       the fix both stalled the input for 60,000 cycles, with 5 and 4
       restarts.
   * - 41
     - The kind of a frame end in the single-copy coder stages (``head`` of
       the walker's beat, ``ctl.frame_end`` and ``valid`` of the later
       stages). Turned away from an end, the end word is lost or coded as
       another header, the frame never retires and the parser waits for
       its tag three headers later. Turned into an end on another beat, a
       done pulse is sent for that beat's tag.
     - medium
     - No RTL change. A lost end leaves nothing pending in the coder, so
       the watchdog restart's sweep retires the frame. A false end retires
       nothing unless its tag's end record was issued, and then retires
       that frame early, so its tag and bank count are freed while its
       last records are coded. Its slice and end words can then carry the
       next frame's number, which corrupts at most that frame. The real
       end's pulse then retires the tag only if a later frame on it has
       already issued its end record, which again frees a tag early and
       stalls nothing.
     - ``upset_hang_recovery`` point 6 (``ctl.frame_end`` cleared at the
       packer) and point 10 (the walker's beat of an end turned into a
       frame header): one restart each, every frame from the refresh
       period plus one frame on right. A false end is not run.
   * - 42
     - The tag of a frame end in the single-copy coder stages. The done
       pulse names another tag, so the ended frame never retires.
     - medium
     - No RTL change. The pulse retires the other tag only if that
       frame's end record was issued (finding 41). The ended frame is
       retired by the sweep of the watchdog restart, since nothing is left
       pending in the coder.
     - ``upset_hang_recovery`` point 9 (bit 0 of ``ctl.tag`` of the end
       segment at the packer): one restart, every frame right.
   * - 43
     - A length in the single-copy coder stages (``head_len``,
       ``prefix_len``, ``body_len``, the pair and word lengths and the
       segment length) that an upset raises above the segment field. The
       segment length can reach 511 bits while the accumulator holds 320,
       so the segment never fits, the whole coder holds for good and no
       restart clears it, whether or not a frame end follows.
     - high
     - Fixed. The packer cuts a segment length above the field (278
       bits) to the field, so that the segment fits once the held words
       have left. A wrong length corrupts the stream up to the next header,
       which is realigned. End segments are always one word (finding 40).
     - None. ``make formal-bcode_progress`` proves acceptance of every
       segment within the field, to which the cut length belongs. No top-level
       point raises a length.
   * - 44
     - The flags of a frame end in the single-copy coder stages (pad,
       align, header start, aborted, truncated, missing and degraded).
     - low
     - No RTL change needed for a hang. An end segment follows a padded
       slice, so its start is on a word boundary without the align flag,
       and the packer now pads it whatever its pad flag (finding 40). The
       other flags change one header bit, a packet's header offset or a
       counter and corrupt at most the frame.
     - None needed.
   * - 45
     - The packer's fill count is a single copy. An upset that lowers it
       while an end word is pending leaves fewer complete words in the
       accumulator than lead up to the end word, so the end word waits
       for the next frame's bits, with the same hang after a restart as
       finding 40.
     - high
     - Fixed. A pending end word also leaves with the last complete word
       held. In normal operation the end word is never beyond the held
       words, so its timing is unchanged. The stream is corrupt up to the
       next header.
     - ``upset_hang_recovery`` point 11 (top set bit of the fill cleared
       in the cycle after the end segment of the last frame before a
       pause is taken, then COMMAND.RESTART): one restart, frames 5 to 9
       lost by the receiver, which resynchronizes at the next packet,
       frames 10 to 15 right. On the RTL before the fix the input stalled
       with 5 restarts.
   * - 46
     - The packer's write limit has its enable tied to 1 and its copies
       load a value computed from its output voter, so a transient there
       loads a limit above the room into all copies, and the next write
       passes the output buffer's space. The write count that the link
       takes was a single-copy register, so one upset in it also wrote
       past the space when the buffer was nearly full.
     - high
     - Fixed. The limit and the write count are ``pag_tmr_loop``
       registers, each copy computed from its own feedback vote. A
       transient in one copy's logic or voter corrupts that copy only,
       and a transient in the limit's output voter moves the accumulator
       shift but not the count written. A transient in the count's output
       voter, on the port to the link, is outside this.
     - None in simulation. ``make formal-bcode_pack`` and
       ``make formal-bcode_progress`` pass on the new registers.
   * - 47
     - The watchdog cleared its count in every cycle with ``m_axis_tready``
       low. A serializer that drops ready for a cycle now and then, as a
       link with its own framing does, kept the count from ever reaching
       WDOG_LIMIT, so a lost frame end behind such a link stalled the input
       until ``rst_n`` although the restart was enabled.
     - high
     - Fixed. A cycle with ``m_axis_tready`` low holds the count, so output
       backpressure neither counts nor hides a stall (interface section
       11.1).
     - ``wdog_reset_pausing_link``, ``probe_backpressure_flicker``, unit
       test ``mon``.
   * - 60
     - The link's write pointer, occupancy and space, the packetizer's read
       pointer, word FIFO pointers, generator and sequence number, and the
       packet ring's fill count and pointers were ``pag_tmr_reg`` registers
       loaded from their own output voter. A transient there, or one on the
       packer's write count with the output buffer full, loads a wrong value
       into every copy. A count of 4 with no space wrote four words over
       unsent ones and left the occupancy above 2,048 for good.
     - high
     - Fixed. Each of them is a ``pag_tmr_loop`` register whose copies step
       from their own feedback voters. Each copy of the write side takes at
       most its own space, the banks write the vote of the three, and the
       words past the space are refused (interface section 11). A read of
       an empty buffer does not lower the occupancy, and a full word FIFO
       refuses its write. The checker asserts that neither is written full.
     - ``link_guard_count`` (packer write count set to 4 in all copies for
       one cycle with the buffer full): 4 words refused, all 40 frames
       decode exactly. On the RTL before the fix, 4 words were written with
       no space and frames 0 and 18 to 21 were wrong or lost.
   * - 61
     - The slice queue pointers of ``pag_ingest`` and the column state of
       the line buffer were loaded from their own output voters, and the
       queue and the line buffer took any write. A transient on the queue
       count in the parser pushed into a full queue and left the count
       above eight for good, and one on the column state let a line
       overwrite one not yet read.
     - high
     - Fixed. Both are ``pag_tmr_loop`` registers stepped per copy. Each
       queue copy refuses a push when it is full and a pop when it is
       empty, and the entry is written on the vote. A line is written only
       when two of the three copies show its column free.
     - None at the top level. ``make formal-ingest_queue`` passes, and
       ``upset_hang_recovery`` strikes the queue entries.
   * - 70
     - The release documents contradict this release's fixes. The README
       release status says the tree is not released because the hang of
       finding 40 remains, and that a transient in the coder's admission
       timer can corrupt data. The opening of the known-issues list in the
       test plan says the same, while its rows below call both fixed. The
       row "One voter reaches all copies in a loaded cycle" holds the
       unfinished text "<credit, timer: see fifo> <write limit: see pack>
       <watchdog: see wdog>". Microarchitecture section 6 lists the coder
       credit and admission timer, the packer's write limit and the
       watchdog state as registers whose copies all load one shared value
       (17 registers, 208 bits), while section 3.3, finding 46 and
       ``pag_mon_wdog`` step them per copy, and the README gives 20
       registers and 354 bits. A reader cannot tell from the documents
       whether the product build has a known hang.
     - low
     - Fixed in the documents. The release status, the known-issues opening
       and its row on registers written in every cycle give the state of
       this release, and microarchitecture section 6 gives the list of the
       ``make synth`` triplication check.
     - ``make synth`` (triplication check listing).
   * - 71
     - The slice queue refuses a push when full (finding 61), and interface
       section 11 gives the outcome only for a lost frame end. A lost frame
       start or slice event is left open. Worked through the sequencer: a
       present slice whose event is lost is never read, its line-buffer
       half is never released and the input stalls until the watchdog
       restart, 65,536 counted cycles later. A lost frame start lets the
       frame's slice and end events be issued for a tag that never
       started, with no frame header in the stream, the refresh counter
       not advanced and, for the first frame after reset, a restart or an
       ROI change, no owed or fresh bit set (both reset to 0). That frame
       then reads never-written reference words with ECC live, which can
       count REF_UNCORRECTABLE, set poison bits and raise IRQ bit 1 with no
       fault in the reference, and codes no row INTRA.
     - low
     - Stated in interface section 11, with no RTL change. A lost present
       slice is recovered by the watchdog restart, and a lost frame start
       leaves each row wrong until its periodic refresh, within the refresh
       period plus one frame. Dropping events of a tag that never started
       would shorten this and is not made.
     - No test in the suite. ``make formal-ingest_queue`` covers the
       queue, not the sequencer's handling of a lost event.
   * - 72
     - The frame causes after a restart near reset are not specified.
       ``rst_n``, then a header accepted, then COMMAND.RESTART before that
       frame's start record is issued: the frame is discarded and the next
       frame carries cause bit 9 only, so no frame after the reset carries
       bit 8, though section 10.2 says the first frame after reset does. A
       restart before any header after reset gives a first frame with bits
       8 and 9 both set, which section 5.3 neither allows nor excludes. A
       receiver that resets its state on bit 8 sees no reset in the first
       case.
     - low
     - Stated in interface section 10.2 as the block and the model behave:
       bit 8 goes with the first header accepted after reset, and both
       bits can be set together.
     - No test in the suite.
   * - 73
     - The report of a refused coder FIFO record waits in plain flops
       (``refused_pending_q``, ``refused_brow_q`` and ``refused_bcol_q`` in
       ``pag_bcode``), single copies in the product build. One upset that
       sets the pending flag with no refusal counts CF_UNCORRECTABLE, logs
       code 0x0D with the coordinates of an earlier refusal (0 and 0 after
       reset), raises IRQ bit 1 and owes a row an INTRA refresh, so the
       next slice of that row changes the output. An upset that clears it
       in the cycle after a refusal loses the report, and the refused
       block's row then stays wrong until its scheduled refresh instead of
       the next frame. Both stay within the refresh period plus one frame,
       but the first is a false alarm from one flip-flop.
     - low
     - Fixed. The pending flag and the coordinates are one triplicated
       register (``u_refused_reg`` in ``pag_bcode``).
     - The upset campaign draws from the register's copies
       (``upset_campaign_0`` to ``_3``).
   * - 74
     - The packetizer's read enable was one net, computed from the voted
       generator state, that enabled all three copies of the read pointer
       and of the occupancy. A one-cycle transient on it moved every copy
       together, so the read side stayed one word off the packet
       boundaries that the write side counts. Every later packet carried a
       good CRC and the next sequence number, but its header offset named a
       word one away from a header, and the receiver never resynchronized.
       Forced for one cycle at 64 x 64 in frame 10 of 40, it lost every
       frame from the one in flight to the end of the run (31 of 40), for a spurious
       read while idle, on the info word or on the CRC word and for a missed
       read of the first, a middle or the last payload word. A missed read
       also left one word in the buffer for good. Nothing counted or logged
       it, and the watchdog saw progress.
     - high
     - Fixed. Each copy of the generator, read pointer and sequence number
       computes its start, read and step from its own feedback voter, and
       each occupancy copy counts the reads of its own read pointer copy.
       The fill state and the packet ring keep the first buffer word of
       each packet as the write side counts it, every packet start loads
       the read pointer from it, and the occupancy copies are set to the
       words from there to the write pointer. A transient on a net that the
       copies still share (the voted read enable, the word issue, the pop
       or the close) then corrupts at most the packet in flight, and the
       next packet starts at the word that its header offset counts from.
       A pop of an empty ring is refused per copy. The link checker asserts
       that every packet starts after the payload of the packet before, the
       twin of the packetizer proof's new assumption.
     - ``link_guard_read`` (read enable forced for one cycle in each of the
       six places above): at most two frames wrong or lost, those with
       words in the struck packet, and every frame from the refresh period
       plus one frame on exact. On the
       RTL before the fix every frame from the one in flight on was lost.
       ``make formal-link_pack`` passes with the start addresses.
   * - 75
     - A frame closed by its trailer after 24 of 40 rows, then aborted by a
       restart before its end record was issued, ended with 0xE00A_0002:
       aborted, but not truncated. The truncation reached the sequencer only
       in the frame's end event, which the restart drops from the slice
       queue. The same held for a frame closed by a header or the idle
       timeout.
     - medium
     - Fixed. ``pag_ingest`` reports every frame that it closes with rows
       missing as a tag pulse from a flop, and ``pag_seq`` keeps a
       triplicated truncated bit per tag for the aborted end record
       (interface section 10.3).
     - ``abort_truncated_end`` and ``abort_truncated_end_lite_rh0``
       (closed by trailer, header and idle timeout, then aborted, and a
       frame aborted while open). On the RTL before the fix the three
       closed frames ended with 0xE00A_0002 on both builds and both
       simulators. ``seq`` unit test and its checker ``a_abort_truncated``.
   * - 76
     - The three reset synchronizer chains released independently. When
       one first flop resolved the release an edge apart from the other two,
       one copy of every triplicated register left reset a cycle late or
       early, and the monitor counted one voter mismatch after a reset with
       no upset (TMR_CORRECTIONS 1, IRQ_STATUS 0x40).
     - medium
     - Fixed. The last flop of each chain loads the majority of the three
       first flops through a voter of its own, so the copies leave reset in
       the same cycle. The triplication check of synthesis and of the
       synchronizer's routed netlist checks that each copy reads the three
       chains through gates of its own, and its equivalence job proves the
       copies equal to the voted reset from any state after one edge.
     - ``reset_release_skew`` and ``reset_release_skew_lite`` (each chain's
       first flop released an edge late and an edge early). On the RTL
       before the fix every skewed pass read TMR_CORRECTIONS 1 and
       IRQ_STATUS 0x40. ``common_rst_sync`` unit test.
   * - 77
     - The monitor decoded its APB reads from the weight store's registered
       request without a register, so the read path crossed three units
       through logic, while each unit's layout gave its ports 30 % of the
       period on the premise that they meet registers. The unit layouts
       did not bound APB reads of the monitor's registers.
     - medium
     - The monitor takes ``psel``, ``pwrite`` and ``paddr`` from the pins
       and registers its read word and error in the setup phase from the
       values that its state takes at the end of that cycle, so the read
       rules stay as they were. Other unit ports that are driven through
       logic, or pass through a unit, remain and are listed in the test
       plan's known issues.
     - ``mon`` unit test (reads in the cycle of an increment, a clear, a
       W1C, a log write and the first access after reset) and the checker
       twins ``a_read_word_is_current`` and ``a_error_is_current``. The
       register tests of all four builds. ``make pnr-pag_mon``.
   * - 78
     - At 256 x 64, a frame closed by its trailer with 8 of 64 rows, whose
       frame start waited for the coder, was discarded by a restart written
       50 to 57 cycles later with the link held. At one of the eight write
       edges TRUNCATED_FRAMES did not count it and no 0x04 entry was
       written. The count and the entry travelled with the frame's end
       step, which the parser pushes after the missing slices and only
       while the slice queue has room. A restart that found no open frame
       flushed the parser before that step, and dropped it. The missing
       rows of a partly received slice rode on the partial step in the same
       way. This is the cause of finding 75 in another place.
     - medium
     - Fixed. The close itself loads a report register with its cause,
       the rows completed and the rows missing from a partly received
       slice. The row stage counts and logs the close from it two cycles
       later, in a cycle whose step never logs (checker
       ``a_close_report_alone``), and the sequencer's truncation pulse
       comes from the same register.
     - ``restart_truncated_close`` and ``_lite_rh0`` (trailer close, restart
       at each edge T+50 to T+57). On the RTL before the fix T+57 lost the
       count and the entry, T+55 lost the restart's 0x0B entry, which met
       0x04 in one cycle, and T+56 wrote 0x0B before 0x04, on both builds
       and both simulators. ``restart_truncated_kinds`` and ``_lite_rh0``
       (header and idle closes, a partly received slice, closes during the
       restart): 21 of 36 passes failed before the fix. ``ingest_blockscan``
       and ``_rh0`` (252 closes, each followed by a flush 0 to 20 cycles
       later with the slice queue full): 168 failed before the fix.
   * - 79
     - The truncation entry of a close now reaches the monitor three cycles
       after the close. An early header or idle close made while the
       restart holds the input, three cycles before the input reopens,
       puts its 0x04 entry in the cycle of the restart's 0x0B entry, and
       only 0x04 is written. RESTARTS and IRQ_STATUS bit 5 still count the
       restart. A close one or two cycles later is logged after 0x0B.
       The same can happen with a trailer accepted in the restart write's
       cycle and a restart that finds no open frame, or with a watchdog
       expiry entry at a WDOG_LIMIT of 4 or less (found by reading the RTL).
     - low
     - No RTL change. Section 12.4 writes one entry per cycle, the lowest
       code, and section 10.3 now refers the restart's entry to that rule.
       Listed in the test plan's known issues.
     - ``restart_log_same_cycle`` and ``_lite_rh0`` (idle and header closes
       swept over the six cycles before the input reopens, 0x04 alone at
       the one point where both alarms rise at one edge).
       ``probe_restart_after_close`` met the trailer case (trailer in the
       write's cycle, 0x04 alone). The watchdog case is not simulated.
   * - 80
     - The close report is held in single flops. An upset of a valid bit in
       the report's cycle loses a count, a 0x04 entry, IRQ_STATUS bit 0 and
       the aborted end word's truncated bit, and one in another cycle adds
       them. The step register that carried the count before had the same
       exposure.
     - low
     - No RTL change. Listed in the test plan's known issues.
     - None. No test strikes these flops.
   * - 81
     - The specification did not say whether an early header or an idle
       expiry in the cycle in which a restart clears the parser closes the
       frame.
     - low
     - Specified in section 12.6: no close is made in that cycle. The frame
       is discarded or aborted as an open frame.
     - ``ingest_blockscan`` (flush in the cycle of the close condition).

3. Hidden Layer
===============

The plan for the hidden layer (a 64-32-16 network with ReLU, weight slices
read from the store, a longer block pipeline and an 8 KB register map) was
read before design work by a reviewer with no part in it, who had only the
requirements and the plan, and who added findings H1 to H4. The
specification and the RTL of the change were then read by another reviewer
with no part in them, from the documents and the RTL and without a
simulation run, who added findings R1 to R5 and worked through the
following cases without finding a fault: blocks back to back and with gaps
through both MAC units (no register overwritten before its last use, every
slice request naming its own block's bank across a swap or a bank change),
the veto from a slice parity error to step 5, the counter, the log and the
interrupt, a swap taken while blocks of the earlier frame are still in the
MAC pipeline, shadow writes under the frame-count lock, the CRC pass over
652 words, the RAD_HARD=0 bank flags against the bank-error read at A+40,
every listed and unlisted register address, restarts and aborts with the
deeper pipeline, the coder credit of ten in sixteen slots with the owed-row
and drain arguments, the same-block window of five slots against D = 43,
the default set against release 1.0, and the latency, ring, records-in-flight
and watchdog budgets, recomputed. The findings are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - H1
     - The weight slice registers after the voters are single copies. A flip
       of bit t of a decoder layer-2 weight moves one residual by exactly 1.
       If the reconstruction still meets E, LATENT is chosen and the on-chip
       reference differs from the receiver's until the refresh row reaches
       the block.
     - medium
     - Even parity over each eight weights and each shift of a slice,
       computed from the voted bits ahead of the slice register and checked
       where the MAC unit uses the slice. A parity error in any slice of a
       block vetoes LATENT for that block, and the block is counted
       (SLICE_PARITY), logged (code 0x0E with its side) and raises IRQ bit 6
       (interface section 11.2).
     - ``latent_slice_parity`` and ``latent_slice_parity_rh0`` (a flip in
       each slice register during a LATENT-rich stream, stream and
       reference exact against the model), the slice upsets of
       ``upset_campaign_0`` to ``_3``, unit tests ``latent`` and
       ``latent_seed2`` (a parity error planted in each slice kind), the
       ``pag_mode`` checker (no LATENT block with a slice error).
   * - H2
     - An entry of -128 in release 1.0's table has no INT8 negation, so
       W1 = [D; -D] cannot hold it and the default set would not reproduce
       release 1.0.
     - low
     - The generator of the default table exits with an error when an entry
       of D lies outside -127 to +127, and interface section 6.2 states the
       rule for carrying a release 1.0 set over.
     - The generator's check; ``make model-test`` (the default set against
       release 1.0's decoder for 104,100 latent vectors including -128 and
       127 in every position, and its encoder on 200,360 blocks, equal
       except at negative exact halves).
   * - H3
     - The plan left the lite builds unchanged while widening ``paddr`` and
       raising VERSION.
     - low
     - Every build takes ``paddr[12:0]``, the new map and VERSION 2, and the
       weight windows of the LATENT=0 builds behave as in LATENT=1 builds.
     - ``registers``, ``registers_rh0``, ``registers_lite``,
       ``registers_lite_rh0`` and ``reg_first_access`` with its ``_rh0``,
       ``_lite`` and ``_lite_rh0`` variants, on all four builds
       (every register at its new address, unmapped addresses including the
       old weight window, the first access after each of five resets).
   * - H4
     - The plan's schedule table put decoder layer 2 in slot n+2 although
       its last latent pair arrives then, so the latencies derived from it
       would be wrong.
     - low
     - Every latency is derived from the stage counts of the RTL and stated
       in interface section 6.3 (D = 43, five hazard slots, credit of ten,
       35 held lines, legal stall of 900 cycles, corrected by R6).
     - ``make formal-refstore`` (bank schedule at D = 43, unbounded) with
       its SVA twin in the ``pag_refstore`` checker, unit test ``bcode``
       (credit closes at exactly ten records held), and ``workload_200``
       (no input stall at full ROI, so a block is admitted in every slot
       that has one ready).
   * - R1
     - The microarchitecture still said that a block waits while the same
       block was admitted in the three previous slots. A block admitted 32
       cycles after another with the same coordinates would read each line
       before the earlier block writes it 44 cycles after its admission.
     - low
     - Text corrected to five slots (HAZARD_SLOTS); the RTL and its
       checker already used five.
     - The ``pag_seq`` checker and unit test ``seq`` (hazard waits from the
       oldest of the five slots), ``roi_tall_missing``.
   * - R2
     - The microarchitecture gave 2,176 bits as the widest slice, leaving
       out the parity bits. The encoder's W1 slice is 2,240 bits.
     - low
     - Text corrected.
     - None needed.
   * - R3
     - The latents that go to the stream are held in ``pag_dec`` apart from
       the copy that the decoder rebuilds the block from. A flip in the
       stream copy after the rebuild makes the receiver add a different
       residual than the on-chip reference holds. The same holds for the
       decoder's accumulators, hidden values, shift copies and request
       fields, and for a transient in the slice selection ahead of the
       parity bits.
     - low
     - Listed in interface section 11 as single-copy paths of the block in
       flight. The row's next refresh repairs the block, so decoded output
       is wrong for at most the refresh period plus one frame, and nothing
       hangs. No RTL change.
     - ``upset_unprotected_latent`` strikes the stream copy of the latents,
       the accumulators, hidden values, shift copies and request fields in a
       LATENT-rich stream; the slice selection is logic and is not struck.
   * - R4
     - Two flop arrays exceed the 4,096 bits above which the microarchitecture
       puts arrays in SRAM: the ``pag_mode`` line ring (35 x 166 bits) and
       the ``pag_dec`` held lines (26 x 167 bits).
     - low
     - Both stay in flops as single copies, with the reason in
       microarchitecture section 4; an upset changes one block in flight,
       which the row's refresh repairs.
     - ``make synth`` (flip-flop counts), ``upset_unprotected_latent``
       (strikes into both arrays and the ring's valid bits).
   * - R5
     - Interface section 6.2 said that both networks saturate where n + 1 is
       below -128; at n + 1 = -128 they also agree.
     - low
     - Text corrected to "at or below".
     - ``make model-test``.
   * - R6
     - The legal-stall derivation of interface section 11.1 took every cycle
       with the link ready to free one payload word. A partial packet that
       the flush timeout starts before the link is held keeps the link for
       the rest of its 256 words once the output buffer is full, so a drain
       can be held up to 255 counted cycles longer than derived (254 such
       cycles measured in a stall of 684).
     - low
     - Section 11.1 counts the rest of one partial packet (255 cycles); the
       bound is 1,100 cycles taken as 1,200, and the reset WDOG_LIMIT is 54
       times that. No RTL change.
     - ``probe_stall_flush_hold`` and the other ``probe_stall_`` tests
       (WDOG_LIMIT at 1,200, no expiry), ``wdog_reset_noise_link``.
   * - R7
     - The weight store formed each slice's parity after the request
       multiplexers, so every request port fed a parity tree before its
       slice register. Laid out whole, ``pag_wstore`` missed setup at the
       slow corner by 0.49 ns on the decoder layer-1 slice, whose request
       also carries hold delay against the unit's clock tree.
     - medium
     - The parity of every slice of both banks is formed from the voted
       bits ahead of the multiplexers and selected with the weights; the
       slice registers hold the same values as before.
     - ``make pnr-pag_wstore``; unit tests ``wstore_latent`` and
       ``wstore_latent_rh0`` and the slice-parity tests unchanged.

4. Latent-Norm Flag
===================

The plan for the latent-norm anomaly flag (a block norm from the encoder's
latents, frame statistics in ``pag_mode``, the flag and a not-measured bit in
the end-of-frame word, the limits in each weight bank and a snapshot in the
register file) was read before design work by a reviewer with no part in it,
who had the requirements, the plan and the specification of release 1.1. The
reviewer worked through the widths of the norm (12 bits), the count C (11
bits) and the sum S (22 bits), the free bits of the end-of-frame word, the
register and counter space, and the order of a frame's last block before its
end record, found no fault there, and added findings A1 to A5. The review of
release 1.1 had left two findings on the weight store, added as R8 and R9.
The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A1
     - After reset, frame 1 delivers slices 0 to 2 and the idle timeout
       closes it, so rows 3 to 31 stay fresh. Frame 2 carries no cause bit
       and is measured, and its blocks in those rows read a reference never
       written. Their latents saturate, about 928 blocks are outlying, the
       frame is flagged and the alarm raised, and unknown values reach the
       accumulators in simulation. An ROI growth whose first frame misses the
       new rows does the same.
     - medium
     - A block whose row is fresh when it is issued is not measured
       (interface section 7.4).
     - ``norm_a1_fresh``
   * - A2
     - RAD_HARD=0: one flipped byte of the active bank puts the bank in its
       parity-error state, which refuses LATENT, but the slice parity is
       formed from the stored bits, so no block is left out. About 30 % of
       the blocks become outlying and every frame is flagged until software
       rewrites the bank.
     - medium
     - A block whose bank step 5 finds in error is not measured.
     - ``norm_a2_bank_error``
   * - A3
     - Every row bad, or a header followed by 32 missing slices, leaves no
       block measured, and with NORM_FRAME_LIMIT 0 nothing is judged, yet the
       end-of-frame word says measured and not flagged and the snapshot is
       overwritten with zeros.
     - medium
     - A frame is not measured when no block was measured or
       NORM_FRAME_LIMIT is 0, and such a frame publishes no snapshot.
     - ``norm_a3_unmeasured``
   * - A4
     - The snapshot (C, flag, S and frame number, 66 bits) takes three APB
       reads. At an 8 x 8 ROI a frame ends about every 64 cycles, so the
       reads can pair C of frame k with S of frame k+1.
     - medium
     - A read of NORM_SNAP_COUNT latches the sum and the frame number until
       it is read again (interface section 12.7).
     - ``norm_snapshot_latch``
   * - A5
     - With the limits in the copied configuration, while the weight banks
       are exchanged at a swap, swapping back to an earlier set keeps the
       limits of the later one, so the flag goes blind or flags every frame.
     - low
     - The limits are word 652 of each weight bank, under its CRC and
       frame-count lock, and a frame is judged with the limits of its
       descriptor's bank.
     - ``norm_a5_swap``
   * - R8
     - LATENT=0 builds kept both weight banks although no block reads them.
       ``make synth`` showed them as about 1.3 million of the 1.52 million
       cells of ``lite_rh``.
     - low
     - LATENT=0 builds keep the set ID, the configuration, the swap and the
       frame-count lock. Their weight windows read 0 and ignore writes, and
       the weight CRC registers read 0 (interface section 12.5).
     - ``make synth`` (cell count of ``lite_rh``), ``norm_lite`` and the
       register tests on the four builds
   * - R9
     - The path from a slice request through the bank and index select of
       ``pag_wstore`` kept 0.05 ns of slack in ``make synth`` of the full
       build and 0.07 ns after layout, and the top level, where the slices
       cross to ``pag_enc`` and ``pag_dec``, is not laid out as one block.
     - medium
     - Every MAC unit names its slice one cycle earlier. The store decodes
       and registers the select in that cycle, and the slice register
       loads from the registered select in the next, so no latency
       changes.
     - ``make synth`` (``pag_wstore`` paths on every build), unit tests
       ``latent``, ``latent_seed2`` and ``wstore_latent``, and every
       top-level LATENT test unchanged
