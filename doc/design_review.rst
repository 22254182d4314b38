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
added findings 11 to 16. Each finding below gives the failing case, its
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
       LATENT blocks are not in this release, so the half-new-weights case
       itself is not run.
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
     - ``mode`` unit test, tie cases and cover points. The LATENT step is
       not in this release.
   * - 6
     - A coder FIFO sized at the pipeline depth refuses credit one slot in
       four, so the core runs at 75 % and the input stalls every slice.
     - medium
     - The FIFO holds the pipeline's records plus margin (8 for 5) and credit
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
     - ``common_rst_sync`` unit test (one chain glitched). Upset injection
       on the synchronizer flops at the top level is not run yet.
   * - 14
     - Synthesis may merge the three copies of a triplicated bit, and every
       check in the plan would still pass.
     - high
     - Copies carry keep attributes. The synthesized netlist is checked for
       three flops per protected bit.
     - ``make synth`` (triplication check: every protected bit has three
       flops; with the attributes removed the check fails). The routed
       netlist and upset injection on it are not run yet.
   * - 15
     - An upset in unprotected credit or pointer state loses blocks at every
       later stall or hangs the block.
     - high
     - Every control state that outlives a slice (credit counts, FIFO and
       buffer pointers, parser and packer state) is held in triplicated
       registers.
     - Not covered yet: upset injection on these registers is not run in this
       release.
   * - 16
     - A frame without a last block (idle timeout before any row, or a
       restart) leaves its weight bank locked.
     - medium
     - A bank's count follows the frame's descriptor, which retires when the
       frame's end record has been coded or the frame is discarded.
     - ``bank_count_empty_frame``
