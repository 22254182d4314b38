.. ============================================================================
.. verification.rst : test plan, cover points and known issues
.. ============================================================================

================================
Pagosa-AE Verification Plan
================================

1. Approach
===========

The block has one transaction-level reference model in C (``dv/model``),
written from the specification without reading the RTL and called from the
testbench over DPI. The top-level testbench (``dv/tb``) drives the pixel input
from a readout-source model, drains the output through a serializer model and
programs the block through an APB master. Its scoreboard hands every accepted
input beat and every output word to the model. The model parses the input as
the specification says, decodes the packets as a receiver would, re-encodes
every slice from the source pixels at the slice's level and compares the bits,
checks the error bound on every pixel, and compares its decoded reference with
a backdoor snapshot of the on-chip reference taken at every frame end.

The hardest units have testbenches of their own with expected values from
independent models in the testbench: ``pag_refstore``, ``pag_seq``,
``pag_mode``, ``pag_bcode``, ``pag_link``, ``pag_wstore``, ``pag_mon``,
``pag_ingest`` with ``pag_blockscan``, and the shared pieces in
``rtl/common``.

Every test runs on both simulators from a random initial state, with
assertions on, on fixed seeds, and ends in a cycle watchdog if it stalls.
``make test`` runs the model self-test, every unit test and every top-level
test, and prints the count of passed and failed runs.

2. Unit Tests
=============

The unit tests are listed in the following table. Each runs with RAD_HARD=1
and, where marked, again with RAD_HARD=0.

====================== =========== ================================================
Test                   RAD_HARD=0  Checks
====================== =========== ================================================
common_secded          no          every single and every double error on 80, 64
                                   and 32-bit words
common_tmr             no          voting, self-correction, parity build
common_rst_sync        no          release edge, one synchronizer chain upset
common_crc32           no          bit-serial reference, 1, 4 and 16 bytes a step
common_ram             no          latency, hold, same-address behaviour
common_ram_macros      no          the same on the PDK's SRAM macro models
refstore               yes         read schedule, correction and rewrite, double
                                   errors, poison map, ECC ignore, bank schedule
seq                    yes         records, credit and hazard bubbles, owed and
                                   fresh rows, refresh row, restart, bank counts
mode                   yes         decision and ties, bounds at every level and E,
                                   forcing causes, reconstruction, rate level
bcode                  yes         every mode, runs, headers, padding, link space,
                                   throughput, upsets, stream read back by an
                                   independent reader
mon                    yes         counters, meeting rules, log, alarm, watchdog
link                   yes         packets, idle fill, flush, held backpressure,
                                   output-buffer double error
wstore                 yes         reset values, access types, lock, pending swap,
                                   set CRCs
ingest_blockscan       yes         parser faults, truncation, missing slices,
                                   compander, column release, line-buffer errors
====================== =========== ================================================

3. Top-level Tests
==================

The top-level tests are listed in the following table. The design-review
findings they cover are named in ``doc/design_review.rst``.

============================== =================================================
Test                           Stimulus and checks
============================== =================================================
smoke                          three small beamline frames, model agreement
workload_200                   200 beamline frames at full ROI, sink always
                               ready: no input stall, no degraded slice,
                               ratio at least 4.5 : 1, model agreement
workload_20                    the first 20 frames of the same run
flush_single_frame             one frame then silence, decoded after the flush
                               timeout
roi_one_block, roi_odd         ROIs of one block and of odd shapes
roi_change                     ROI change at a frame boundary by swap
refresh_rows                   refresh row and owed flags across frames
rate_control                   held backpressure raises L, degraded flags
noise_intra_backpressure       pure-noise frame after reset, backpressure held
saturated_beam_off             saturated and beam-off frames
err_bad_crc, err_short_row,    each input fault alone, flags, counters, log
err_long_row, err_wrong_index,
err_missing_rows,
err_missing_trailer,
err_idle_timeout,
err_early_header,
err_out_of_frame
err_crc_then_missing_trailer   bad row CRC followed by a missing trailer
err_ref_double_skip            double error in the reference of a block that
                               would be skipped
err_lb_double                  line-buffer double error mid-slice, substituted
                               INTRA, log entry read over APB
err_single_corrected           single errors change no output word
err_ob_double                  output-buffer double error, packet lost
reset_mid_frame                ``rst_n`` under traffic, ports open on time
restart_mid_frame              software restart under traffic, aborted frame
registers                      reset values and access types of every register
                               and the software register header against the map
swap_lock                      swap in a frame's last cycle, refused shadow
                               write under held backpressure
counters_irq                   counters and alarm driven by their events
roi_tall_missing               next frame does not overtake a write-back
refresh_missing_slice          owed refresh survives a missing slice
bank_count_empty_frame         bank unlocks after a frame with no rows
packet_drop                    one packet lost at the sink, the receiver
                               recovers within the refresh period
smoke_rh0,                     the same tests on the RAD_HARD=0 build
err_ref_double_skip_rh0,
err_lb_double_rh0,
err_ob_double_rh0
watchdog_restart               core stalled with input waiting and the link
                               ready: expiry after WDOG_LIMIT cycles, counter,
                               log and alarm, restart by the watchdog once the
                               stall ends, model agreement after it
watchdog_hold                  the same stall with restart on expiry disabled:
                               one expiry, the alarm held, no restart until
                               software writes one
watchdog_link_held             input stalled behind a held link: no expiry
reg_parity_once_rh0            register parity error counted and logged once
                               per flip, cleared by a rewrite
err_cf_double,                 uncorrectable coder FIFO words in three blocks
err_cf_double_rh0              of a frame, among them the last of a slice and
                               of the frame: counters, log, alarm, only those
                               blocks coded otherwise with values clamped,
                               their rows refreshed in the next frame
err_cf_single                  corrected coder FIFO word, packets identical to
                               a run without it
============================== =================================================

4. Cover Points
===============

The cover points are listed in the following table.

================================ ==============================================
Cover point                      Where
================================ ==============================================
INTRA and RAW tie, each side     ``pag_mode`` checker and unit test
SKIP at the bound at each L      ``mode`` unit test
every mode word and escape       ``bcode`` unit test
slot admitted in every slot      ``workload_200`` (input stall count)
each forced-INTRA cause          top-level error tests
each packet kind (full, flushed) ``flush_single_frame``, ``workload_200``
================================ ==============================================

5. Formal Proofs and Synthesis Checks
=====================================

``make formal`` proves three properties with SymbiYosys, each also present as
a concurrent assertion in the simulations: the reference banks never see a
read and a write in one cycle (unbounded), the packer neither drops nor
duplicates a bit (unbounded by induction at depth 2), and one wrong copy never
reaches a voter's output (unbounded, at a width of 4). ``make synth`` checks
that every triplicated bit is three flip-flops in the netlist.

6. Not Yet Run
==============

The following parts of the sign-off flow are not run in this release: line
and branch coverage, the upset-injection campaign of 1,000 upsets (including
the reset synchronizer flops and the credit and pointer registers), place and
route with its netlist test and upset run, and equivalence checking. The
LATENT=1 build does not exist yet, so no LATENT test is run.

7. Known Issues
===============

Each known issue is listed with its reason in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - LATENT=1 build absent
     - ``pag_enc`` and ``pag_dec`` are not written, so the LATENT mode, its
       decision step and the weight-swap case with LATENT blocks are not run.
   * - Coder FIFO SRAM errors not counted
     - ``pag_bcode`` corrects single errors in its input FIFO and codes an
       uncorrectable line as read. Neither case reaches a counter or the log,
       and the receiver's reference for that block stays wrong until the
       row's next refresh.
   * - Thin synthesis timing margin
     - The synthesis estimate meets 64 MHz at the slow corner by 0.05 ns, on
       the path from the reference SRAM through SECDED to the poison index.
       Place and route has not been run, so the margin after layout is not
       known.
   * - Watchdog expires again in one held stall
     - With the stall held and restart on expiry disabled, the watchdog
       expires, counts and logs once every WDOG_LIMIT cycles, where the
       specification clears its count only on a cycle without the stall or
       with an admission. ``watchdog_hold`` fails on it.
   * - Missing slices only at the end of a frame
     - Rows are counted by arrival, so a source can only leave slices
       missing at the end of a frame. A slice missing in the middle of the
       frame is not reachable and not tested.
   * - Parity error floods in RAD_HARD=0
     - A parity error in a register written only by software stays until
       the register is written again, so it is counted and logged in every
       cycle and fills the error log.
