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
input beat and every output word to the model, and tells it when a header is
held, because that header has already closed the open frame (interface
specification, section 3.5). The model parses the input as
the specification says, counts each input error where the input makes it,
so that a later restart does not change the count, decodes the packets as a receiver would, re-encodes
every slice from the source pixels at the slice's level and compares the bits,
checks the error bound on every pixel, and compares its decoded reference with
a backdoor snapshot of the on-chip reference taken at every frame end.

The hardest units have testbenches of their own with expected values from
independent models in the testbench: ``pag_refstore``, ``pag_seq``,
``pag_mode``, ``pag_bcode``, ``pag_link``, ``pag_wstore``, ``pag_mon``,
``pag_ingest`` with ``pag_blockscan``, ``pag_enc`` with ``pag_dec``, and the
shared pieces in ``rtl/common``. The bench of ``pag_enc`` and ``pag_dec``
takes its expected values from the reference model's LATENT arithmetic.

Every test runs on both simulators from a random initial state, with
assertions on, on fixed seeds, and ends in a cycle watchdog if it stalls. The
upset, voter-checker, probe, watchdog-reset and strike tests and two workload
tests run on the team's simulator only, for the reasons given in section 10.
``make test`` runs the model self-test, every unit test and every top-level
test, and prints the count of passed and failed runs.

2. Unit Tests
=============

The unit tests are listed in the following table. Each runs with RAD_HARD=1
and, where marked, again with RAD_HARD=0.

The bench of ``pag_enc`` and ``pag_dec`` stands in for ``pag_wstore`` with a
slice server. Each of its four slice registers loads in the cycle after a
valid request and holds otherwise, with even parity computed from the bank's
bits. A planted error inverts one bit of the registered slice. The bench counts
every corner that it must reach and fails when one of them was never reached.
Values that a planted error can change (latents after an encoder error, the
bound flag and the reconstruction after any error) are not compared for that
block, while its valid, index, bank and error flags are.

====================== =========== ================================================
Test                   RAD_HARD=0  Checks
====================== =========== ================================================
common_secded          no          every single and every double error on 80, 64
                                   and 32-bit words
common_tmr             no          voting, self-correction, parity build
common_rst_sync        no          release edge, copies equal with each first
                                   flop skewed late or early, a flip of every
                                   flop
common_crc32           no          bit-serial reference, 1, 4 and 16 bytes a step
common_ram             no          latency, hold, same-address behaviour
common_ram_macros      no          the same on the PDK's SRAM macro models
refstore               yes         read schedule, correction and rewrite, double
                                   errors, poison map, ECC ignore, bank schedule
seq                    yes         records, credit and hazard bubbles, owed and
                                   fresh rows, refresh row, restart, bank counts,
                                   frame starts held for the coder to drain,
                                   frame ends lost and retired by the sweep
                                   after a restart
mode                   yes         decision and ties, bounds at every level and E,
                                   forcing causes, reconstruction, rate level
mode_latent            yes         step 5 against a model of the decoder result:
                                   LATENT bits equal to, one below and one above
                                   each winner, invalid results, forced, SKIP and
                                   abort blocks, write-back and coder lines,
                                   LATENT refused for a weight bank in error
latent, latent_seed2   no          ``pag_enc`` with ``pag_dec`` behind a slice
                                   server holding two random banks, seeds 1
                                   and 2: every request, latent pair, result
                                   and reconstructed line in its cycle against
                                   an independent network and the model's,
                                   hidden clamps at 0 and 255 on both sides,
                                   latents at -128 and 127, residuals
                                   saturated both ways, exact halves of both
                                   signs at all four roundings, shifts 0 and
                                   15 of every kind, blocks every slot with
                                   bank changes, a parity error planted in
                                   each slice kind, reset under traffic
bcode                  yes         every mode, runs, headers, padding, link space,
                                   throughput, upsets, stream read back by an
                                   independent reader, extreme latents, coder
                                   FIFO errors with clamped values, upsets in
                                   queued record headers, drained flag, idle
                                   flag only with every frame end reported,
                                   credit count deposited one too high
mon                    yes         counters, meeting rules, log, alarm, watchdog
link                   yes         packets, idle fill, flush, held backpressure,
                                   output-buffer double error
wstore, wstore_latent  yes         reset values and access types of the 8 KB map,
                                   lock, pending swap, set CRCs within 1,400
                                   cycles, weight-bank error state and STATUS
                                   bits (RAD_HARD=0). ``wstore`` runs LATENT=0,
                                   and ``wstore_latent`` runs LATENT=1 and
                                   checks every index of the four weight slice
                                   ports on both banks, parity included, and
                                   that a slice holds between requests
ingest_blockscan       yes         parser faults, truncation, missing slices,
                                   compander, column release, line-buffer errors,
                                   252 frames closed with rows missing while the
                                   slice queue is full, each followed by a
                                   restart's flush 0 to 20 cycles later: one
                                   count, one 0x04 entry and the missing rows of a
                                   partly received slice for every close, none
                                   for a flush in the cycle of the close
====================== =========== ================================================

3. Top-level Tests
==================

Every top-level test runs on the full build (LATENT=1, RAD_HARD=1) unless
its name ends in ``_rh0`` (RAD_HARD=0), ``_lite`` (LATENT=0) or both. Every
top-level test fails when ``s_axis_tready``, ``m_axis_tvalid``,
``m_axis_tlast``, ``pready``, ``pslverr`` or ``irq`` is unknown at a clock
edge from edge 1 of the reset release on (interface specification, section
10.1). The top-level tests are listed in the following table. The design-review findings
they cover are named in ``doc/design_review.rst``.

============================== =================================================
Test                           Stimulus and checks
============================== =================================================
smoke                          three small beamline frames, model agreement
smoke_backpressure             the smoke stimulus at 32 x 32 with the sink
                               ready in about half the cycles, also run on the
                               synthesized netlist (section 5)
workload_200                   200 beamline frames at full ROI, sink always
                               ready: no input stall, no degraded slice,
                               ratio at least 4.5 : 1, model agreement, the
                               recommended latent-norm limits of the default
                               set with every end-of-frame word and snapshot
                               read checked and the beam-off and saturated
                               frames flagged
workload_20                    the first 20 frames of the same run, on both
                               simulators (``workload_200`` runs on the
                               team's simulator only, section 10)
flush_single_frame             one frame then silence, decoded after the flush
                               timeout
roi_one_block, roi_odd         ROIs of one block and of odd shapes
roi_change                     ROI change at a frame boundary by swap
roi_change_sizes               ROI changed among 8 x 8, 256 x 256 and 64 x 24,
                               each size to each other one, model agreement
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
reset_release_skew,            one synchronizer chain's first flop released
reset_release_skew_lite        an edge late or an edge early, each chain in
                               turn: ports open at edge 4, TMR_CORRECTIONS 0
                               and IRQ_STATUS 0, the next frame exact
restart_mid_frame              software restart under traffic, aborted frame
abort_truncated_end,           at 256 x 40, frame 2 stops after row 23, is
abort_truncated_end_lite_rh0   closed by its trailer, the next header or the
                               idle timeout and is aborted by a restart 40
                               cycles later with the link held: end-of-frame
                               word 0xE00B_0002 (aborted and truncated),
                               TRUNCATED_FRAMES 1, log code 0x04 with 24 rows
                               and the cause, RESTARTS 1; a restart in row 23
                               of the open frame gives 0xE00A_0002; every
                               other end word and the stream exact
restart_truncated_close        at 256 x 64, frame B (rows 0 to 7) is closed
                               by its trailer behind a whole noise frame, so
                               that its frame start waits for the coder; the
                               link is held and a restart written at each of
                               the edges T+50 to T+57 after the trailer
                               discards B: TRUNCATED_FRAMES 1, entries 0x04
                               (detail 0x000608, word 1 B's number) and 0x0B
                               in that order, IRQ_STATUS bits 0 and 5, the
                               next frame whole and the stream exact. Also
                               run with ``_lite_rh0``
restart_truncated_kinds        the same with B closed by the next header and
                               by the idle timeout at the eight edges, with a
                               partly received slice (MISSING_ROWS 5), and
                               with a header or idle close made 1 to 3 cycles
                               after the restart write: 36 passes, each with
                               one count and one 0x04 entry. Also run with
                               ``_lite_rh0``
restart_log_same_cycle         at 256 x 40, frame 2 stops after row 23 and a
                               restart aborts it; its close by the idle
                               timeout or the next header is swept from 6
                               cycles to 1 before the input reopens, each
                               point run twice with IRQ_MASK on bit 0 and on
                               bit 5 to find the edges of the two alarms:
                               TRUNCATED_FRAMES 1, RESTARTS 1, IRQ_STATUS
                               0x21, and the log holds 0x04 alone where both
                               alarms rise at one edge, both entries in the
                               order of their edges otherwise. Also run with
                               ``_lite_rh0``
registers, registers_rh0,      reset values and access types of every register
registers_lite_rh0             of the 8 KB map, both weight banks word for word,
                               unmapped words (among them 0x0400 to 0x07FC and
                               0x1C00 to 0x1FFC), and the software register
                               header against the map
reg_first_access,              on each of the four builds, one APB transfer
reg_first_access_rh0,          started in the first cycle after each of five
reg_first_access_lite,         resets (power-up, idle, under traffic, link
reg_first_access_lite_rh0      held, write held through reset) completes at
                               edge 4 and no earlier: VERSION of the build,
                               reads of unmapped words with pslverr and 0, a
                               shadow W2 write; every reset value, both banks
                               and their CRCs, stream exact afterwards
swap_lock                      swap in a frame's last cycle, refused shadow
                               write under held backpressure
counters_irq                   counters and alarm driven by their events
roi_tall_missing               next frame does not overtake a write-back
refresh_missing_slice          owed refresh survives a missing slice
bank_count_empty_frame         bank unlocks after a frame with no rows
norm_limits_directed           latent-norm flag at 64 x 64 from reset: a
                               block norm at NORM_BLOCK_LIMIT and one above,
                               every latent at -128 (n = 2,048), C at
                               NORM_FRAME_LIMIT - 1 and at it, a frame limit
                               of 0, the alarm on ``irq``; bits 18 and 19 of
                               every end-of-frame word and the snapshot
                               against the model
norm_a1_fresh                  reset, a frame closed after 3 of 16 slices,
                               then full frames, and the same after an ROI
                               growth: fresh rows left out, no flag, not
                               measured only on the cause frames
norm_a2_bank_error             RAD_HARD=0: a flip in an active weight byte
                               with limits set, no frame flagged until the
                               bank is rewritten, then flags as the model
                               gives
norm_a3_unmeasured             every row bad, 32 missing slices (closed by a
                               trailer and by the next header) and the reset
                               limits: not measured, snapshot kept
norm_a5_swap                   two sets with different limits swapped back
                               and forth, two swaps in a trailer's cycle with
                               the link held and an upset in the shadow copy:
                               flags exact on both sides of every swap
norm_exclusions                limits that count every block: a bad row, a
                               double reference error, slice parity flips, a
                               line-buffer double error, a restart with
                               filler blocks, frames with cause bits 8, 9,
                               10 and 11
norm_snapshot_latch            80 frames at 8 x 8, the three snapshot
                               registers read with random gaps across frame
                               ends: every read set one measured frame of the
                               model, latched values held across later frames
norm_counter_irq,              NORM_FLAGGED_FRAMES against the stream, its
norm_counter_irq_rh0           clear, IRQ bit 7 off at reset and W1C, each
                               frame judged by its own bank's block limit, no
                               log entry for a flag
norm_reset_traffic             ``rst_n`` in mid-frame under backpressure with
                               limits set, the first APB transfer after each
                               reset at edge 4 reading a snapshot, counter or
                               limits register as 0, then frames exact
norm_lite, norm_lite_rh0       LATENT=0: every end-of-frame word not
                               measured, snapshot, counter and weight windows
                               0, CRC registers 0, writes ignored and refused
                               as in LATENT=1
norm_cover_exclusions,         one run that reaches each exclusion of
norm_cover_exclusions_rh0      interface section 7.4 in a judged frame, for
                               ``cp_norm_exclusion``
packet_drop                    one packet lost at the sink, the receiver
                               recovers within the refresh period
smoke_rh0,                     the same tests on the RAD_HARD=0 build
err_ref_double_skip_rh0,
err_lb_double_rh0,
err_ob_double_rh0
smoke_lite, workload_20_lite,  the same tests on the LATENT=0 build, and
err_lb_double_lite,            smoke on LATENT=0 with RAD_HARD=0
restart_mid_frame_lite,
registers_lite, smoke_lite_rh0
latent_e0, latent_e1,          beamline and flat frames at E = 0 to 3 set by a
latent_e2, latent_e3           swap: E and set ID in every frame header, LATENT
                               blocks present, every pixel within E
latent_custom_weights,         scaled and saturating weight sets written over
latent_custom_weights_rh0      APB and swapped in: registers, set CRCs,
                               saturated latents in the stream, bit-exact
latent_swap_in_flight,         swap while LATENT blocks of the old set are in
latent_swap_in_flight_rh0      flight behind a held link: shadow writes
                               refused, both frames bit-exact
latent_swap_upset              swap in a frame's last cycle with an upset in
                               the shadow copy: stream identical to the run
                               without it, LATENT blocks on both sides
latent_degraded                LATENT blocks in slices above level 0, bound
                               max(E, 2^(L-1)) on every pixel
hidden_clip_weights            a 652-word set with changed s1, s2, s3 and W2
                               entries written over APB, eight full-ROI frames
                               at E = 2: stream, reference and bound exact,
                               LATENT blocks per frame and hidden values
                               clipped by the ReLU or at 255 counted by the
                               model and printed
hidden_swap_last_cycle         two swaps, each requested in a frame's last
                               cycle with an upset in one copy of the shadow
                               bank, to two different sets written in all 652
                               words: the frame in flight finishes on the old
                               set, every kind of shadow write to the old bank
                               refused while its count is not zero, stream
                               identical to the run without the upsets
latent_slice_parity,           flat frames stepping by 7 at 128 x 128, coded
latent_slice_parity_rh0        LATENT: one bit inverted in each weight slice
                               register twice, in the cycle in which it
                               serves a named block, and one block with an
                               encoder and a decoder slice inverted. Each
                               block leaves non-LATENT and the model agrees
                               that LATENT would have won, SLICE_PARITY
                               counts each block once, the log holds code
                               0x0E with its row, column and side bits,
                               IRQ_STATUS bit 6, stream and reference exact
latent_cover_clamps            a set with W2[0][0] = 3 and W2[0][16] = -3 and
                               flat steps of 40, then a swap back to the
                               default bank: hidden clamps at 0 and 255 in
                               both layers, a bank change on every slice port
upset_campaign_0 to _3         1,000 single upsets in four shares of 250 and
                               40 weight slice upsets, section 8
upset_unprotected              50 upsets in unprotected pipeline registers,
                               section 8
upset_unprotected_latent       32 upsets in the single-copy paths of the
                               decoder and the line ring of ``pag_mode``
                               during flat LATENT steps, section 8
watchdog_restart               core stalled with input waiting and the link
                               ready: expiry after WDOG_LIMIT cycles, counter,
                               log and alarm, restart by the watchdog once the
                               stall ends, model agreement after it
watchdog_hold                  the same stall with restart on expiry disabled:
                               one expiry, the alarm held, no restart until
                               software writes one
watchdog_link_held             input stalled behind a held link: no expiry
upset_hang_recovery            one upset on each carrier of a frame end or a
                               column release, watchdog restart enabled:
                               input resumes, RESTARTS, frames exact from the
                               restart on (section 8.6, design-review
                               findings 34 to 37)
wdog_reset_recovery            no register write after reset, 36 full-ROI
                               frames, the end record of a frame turned into
                               a missing slice: one expiry after WDOG_LIMIT
                               (65,536) to 65,544 counted cycles of the
                               stall, restart, next header within 1,800
                               cycles, every frame exact from the restart
                               and from the refresh period plus one frame
                               after the upset on, no legal stall above
                               1,200
wdog_reset_pausing_link        the same upset with the link ready in 75 % of
                               cycles at random: expiry after WDOG_LIMIT
                               cycles with the link ready, frames exact from
                               the restart on
wdog_reset_link_held           no register write after reset, the link held
                               for three times WDOG_LIMIT with the input
                               waiting: no expiry, no restart, every frame
                               exact
wdog_reset_noise_link          no register write after reset, three noise
                               frames coded all INTRA with the link ready in
                               half the cycles: no expiry, no restart, every
                               frame exact, no counted stall above 1,200
cf_timer_zero                  design review finding 37 at 128 x 128 with
                               the link held: the three admission timer
                               copies set to 0 one cycle after an admission.
                               The coder FIFO never holds more than 10
                               records, each refused record is counted and
                               logged, and every frame from the refresh
                               period plus one frame on decodes exactly
cf_credit_transient            credit forced high for one slot with the coder
                               FIFO full, once for a frame start, a frame
                               end, a first and a last block: one record
                               refused each time, counted and logged, the
                               frame end recovered by the watchdog restart,
                               at most two frames wrong
link_guard_count               64 x 64, link held until the output buffer
                               is full, then the three copies of the
                               packer's write count set to 4 for one cycle:
                               the buffer never takes more than its space,
                               the refused words are not written, and every
                               frame from the refresh period plus one frame
                               on decodes exactly
link_guard_read                64 x 64, link always ready, the packetizer's
                               read enable forced for one cycle in six runs
                               from reset: a spurious read while idle, on
                               the info word and on the CRC word, and a
                               missed read of the first, a middle and the
                               last payload word. Every run must finish,
                               the buffer must drain, and every frame from
                               the refresh period plus one frame on must
                               decode exactly. The link checker pairs each
                               buffer read with the next payload word sent,
                               so it is off from the strike until the link
                               is next idle, where its read queue is emptied
                               and its count of held words corrected by the
                               forced read, and on again to the end of the
                               run
reg_parity_once_rh0            register parity error counted and logged once
                               per flip, cleared by a rewrite
poison_flip_rh0                poison map bit flipped between frames: parity
                               error counted and logged once, the block forced
                               INTRA at its next admission
err_cf_double,                 uncorrectable coder FIFO words in three blocks
err_cf_double_rh0              of a frame, among them the last of a slice and
                               of the frame: counters, log, alarm, only those
                               blocks coded otherwise with values clamped,
                               their rows refreshed in the next frame
err_cf_single                  corrected coder FIFO word, packets identical to
                               a run without it
err_cf_double_bound            double error on an 8 x 80 ROI with the coder
                               FIFO held full behind the link: at most ten
                               records between the block and its report, row
                               refreshed in the next frame
err_cf_double_small_roi        the same on 24 x 16 and 8 x 8 ROIs, row
                               refreshed in the next frame
err_cf_double_latent           double error in line 1 of a LATENT block:
                               latents clamped to -128 to +127, row refreshed
                               in the next frame
restart_after_end              restart 0 to 12 cycles after the end record of
                               a LATENT frame: frame ended normally, its bank
                               counted until coded, next frame all INTRA with
                               cause bit 9
weight_parity_bound_rh0        one flipped active weight in mid-run: receiver
                               and on-chip reference agree again within the
                               refresh period plus one frame, no hang
probe_framing                  40 random frames at a random small ROI: short,
                               long, zero-beat, bad-CRC and wrong-index rows,
                               frames ended by trailer, header or idle
                               timeout, rows past the ROI, stray beats,
                               frame numbers across the 32-bit wrap, gaps,
                               trailer mismatches in any bit, saturated
                               containers, random ``s_axis_tlast``, input
                               gaps and link backpressure: every input
                               counter against the generator's count, log
                               fill and alarm bits
probe_rate_levels              nine sets of thresholds at 0 and 4,095, some
                               not ascending, E changed with each, LATENT
                               blocks among them: every slice at the level
                               given by the count of thresholds at 0
probe_rate_held                link held from an empty output buffer until
                               it fills: thresholds above 2,048 never count,
                               and no slice is above the level that the
                               stream words ahead of its header allow
probe_roi_walk                 ten ROIs from 8 x 8 to 256 x 256, odd block
                               counts, 248 wide and tall, swaps that keep the
                               ROI: ROI, E and ROI-change cause of every
                               frame header
probe_roi_stall                a new ROI in every frame behind link holds of
                               thousands of cycles
probe_tiny_frames              48 frames of 1 to 21 blocks back to back under
                               link bursts, then flat 256 x 16 frames whose
                               row without refresh is one SKIP run of 32
probe_swap_header_cycle        swap request in a header's cycle and one cycle
                               ahead of it: ROI and E of each frame
probe_link_patterns            full-ROI frames under single low ready cycles,
                               holds on word 255 and on the word after it,
                               holds of thousands of cycles, a ready toggling
                               every cycle and a mix: stall and idle
                               counters
probe_flush                    flush timeout 0 keeps the last words in the
                               output buffer, enabling it sends a packet of
                               the length that STATUS gave, a partial packet
                               does not start before the timeout
probe_flush_race               flush timeouts of 1 to 13 cycles while the
                               coder writes, about 40 partial packets, some
                               held on word 255, some starting behind an
                               idle word held by the link
probe_frame_numbers            frame numbers across the 32-bit wrap, a gap and
                               a trailer mismatch only in bits 31:24:
                               counters and log details
probe_idle_edge                idle runs of IDLE_TIMEOUT - 1 and IDLE_TIMEOUT
                               cycles, a timeout of 1 cycle and none, beats
                               after the close dropped
probe_idle_random              an idle timeout of 2 to 5 cycles against
                               random input gaps closes about half the frames
                               at random places, the testbench's copy at the
                               same edge: truncated frames and dropped beats
probe_partial_slices           full-ROI frames between frames closed early by
                               the next header or a trailer: data beats held
                               at most ROI-width cycles for each partly
                               received slice, the next header at most
                               3 x ROI-width + 8 x M cycles for M missing
                               slices, no hold after a complete frame
probe_partial_slices_seed103   the same on seed 103, where the partly
                               received slice of a frame closed by a held
                               header leaves before the header is accepted
probe_extreme_blocks           checkerboards, stripes, ramps, full-range and
                               flat extreme containers at every level:
                               escapes of 767, clamped reconstructions,
                               saturation count
probe_apb_sweep,               every word address read with random
probe_apb_sweep_rh0,           ``paddr[1:0]`` and ``pprot``: listed addresses
probe_apb_sweep_lite           answer, all others (0x0400 to 0x07FC and
                               0x1C00 to 0x1FFC included) return pslverr and
                               0; writes to unlisted and
                               read-only addresses, also without strobes,
                               change nothing; W1C and W1S need bit 0 and its
                               strobe; reads have no side effect; SH_ROI
                               checked on its fields after the strobes merge;
                               SH_CODING refused with a swap pending
probe_irq_causes               every IRQ_STATUS bit set by its own cause in one
                               run (restart, corrected and uncorrectable
                               reference words, 17 bad rows, all thresholds 0,
                               watchdog): exact counters and log, bits 3 to 6
                               off irq under the reset mask, IRQ_MASK walked
                               bit by bit and W1C bit by bit with irq
                               changing at the edge of each write
probe_swap_meet                swap request in the cycle of a header (taken by
                               the next header), second request in the cycle
                               a header takes the pending one (no effect),
                               both CRCs at once after the swap, the banks
                               exchanged and the shadow configuration kept,
                               set ID and E of every frame header
probe_bank_count               coder stalled: the slice queue full after
                               three frames, a closing frame holding the
                               input, BANK_COUNT per bank, shadow bank
                               refusing every weight write, shadow
                               configuration writable, bank 1's frames ending
                               before bank 0's; link held: a header waits
                               with exactly four frames counted, never more
probe_restart_discard          restart with the coder stalled: frames not
                               started are discarded, their bank counts drop
                               and the bank takes writes, input closed while
                               the restart runs
probe_idle_timeout_edge        trailer after IDLE_TIMEOUT - 1 and
                               IDLE_TIMEOUT idle cycles, a complete frame not
                               truncated by the timeout, IDLE_TIMEOUT 0
probe_log_fields               log details at the ends of their fields (rows
                               0 and 255, 32-bit frame and trailer numbers,
                               250 rows, 300 data beats), rows with several
                               faults counted and logged once, exactly 16
                               entries, overflow by the 17th, LOG_CLEAR
                               clearing the overflow, frame numbers wrapping
                               without a gap
probe_log_late_block           two uncorrectable words of one block read
                               after the next header: one entry naming the
                               last header accepted, both words counted
probe_weight_repair_rh0        weight parity flip in the active bank: count,
                               log, STATUS bit, no LATENT on the bank; repair
                               by swap and byte write, with a flip back and a
                               write without the byte's strobe leaving the
                               error; LATENT again once swapped back; a byte
                               written 1 to 4 cycles after its flip not in
                               error, one flipped after its write in error
probe_restart_reset_state      every writable register and both banks
                               written: a restart keeps them, the log,
                               counters, the held output buffer and a pending
                               swap, which the next header takes; rst_n
                               under traffic with irq high and an APB read
                               held through it (ports closed to edge 3, read
                               of the reset value at edge 4), every reset
                               value, no gap check after reset
probe_rc_threshold_count       T1, T4 and T7 each alone at 0, the others at
                               4,095: every slice at the same level, the
                               count of thresholds reached, from reset three
                               times; identical modes and payload
probe_irq_w1c_meet             W1C of IRQ_STATUS.WATCHDOG one cycle before,
                               in and one cycle after the expiry sets it,
                               each run from reset: only the W1C after the
                               set clears the bit
probe_flush_occupancy          FLUSH_TIMEOUT 0 holds a partial packet, STATUS
                               shows its words, and a timeout sends them with
                               that payload length
probe_reset_values             an APB read of CTRL held through ``rst_n``
                               completes at edge 4 and reads 0x1, then every
                               register, counter, log word, weight word and
                               set CRC reads its reset value
probe_restart_phases           restart written around a frame end with the
                               link free or held: in the last rows, from 2
                               cycles before to 2,048 after the trailer's
                               edge, after the end word left, from 2 before
                               to 6 after the next header's edge and in that
                               frame's rows, with the frame ended three rows
                               early by its trailer or the next header, and
                               with the output buffer full, at 64 x 32, 8 x 8
                               and 256 x 16 (noise): each restart completes,
                               the input takes every queued beat, and the
                               first frame after each restart is all INTRA
                               with cause bit 9 and exact
probe_restart_after_close      600 draws of a frame closed with rows missing
                               (whole slices or a partly received last one)
                               by its trailer, the next header or the idle
                               timeout, at ROIs of 1 to 32 block rows, behind
                               a busy or an idle coder, with the link free or
                               held, and a restart written from 6 cycles
                               before to 110 after the close: every input
                               counter, the log entries and their order,
                               IRQ_STATUS and the truncated bit against the
                               close as seen at the ports. A close from one
                               cycle before the write until the restart
                               completes may be made or not, and its count,
                               log and missing rows must agree. The restart's
                               0x0B entry may give way to the 0x04 entry of a
                               close made from two cycles before the write
                               on. Also run with ``_lite_rh0``
probe_backpressure_long        link held two to three times the reset
                               WDOG_LIMIT before a header, in the rows of
                               noise frames and at a trailer, with the input
                               pushing: no expiry, no restart, no cause bit
                               9, stream exact
probe_backpressure_flicker     ready dropped for 1 to 8 cycles in every 16
                               over 12 full-ROI frames: no restart, stream
                               exact
probe_wdog_zero_limit          input stalls with the link ready that expire
                               a WDOG_LIMIT of 4 raise nothing at WDOG_LIMIT
                               0 with restart enabled, nor does a core stall
                               of twice the reset limit
probe_wdog_reset_restart       no register written after reset: a core stall
                               expires the reset WDOG_LIMIT, the watchdog
                               restarts the block, and the next frame is all
                               INTRA with cause bit 9 and exact
probe_stall_drain              back-to-back INTRA checkerboard frames under
                               ten block rows at six ROIs, each frame start
                               waiting for the coder drain with the output
                               buffer full: no expiry of a WDOG_LIMIT of
                               1,200 with restart off, stream exact
probe_stall_link_release       the same drains under link holds of 3,000 and
                               20,000 cycles and ready 7 of 64 cycles, one
                               packet at a time and every other cycle
probe_stall_frame_tags         180 frames of one or two blocks, headers
                               waiting for a free frame tag
probe_stall_missing_end        frames missing their last slices, closed by
                               trailer or next header, at 64 x 72, 16 x 72
                               and 256 x 256, with truncation, missing-slice
                               counts and log code 0x04
probe_stall_roi_swap           a bank swap at every header, most with a new
                               ROI and E, LATENT steps in between
probe_stall_flush_hold         the link held from word 2 of a partial packet
                               started by the flush timeout until the output
                               buffer is full, then released, in 12 rounds
probe_hidden_random_sets,      seven random weight sets (W1 and W2 over the
probe_hidden_random_sets_rh0   full INT8 range, shifts 0 to 15 with 0 and 15
                               in every kind, t 0 and 15 in two sets, two
                               perturbed default sets), each with its own
                               ROI and E: an INTRA frame of random indices,
                               two frames of blocks shaped to fixed points
                               of the set's network, a beamline frame;
                               LATENT blocks per frame, saturated and
                               clipped counts
probe_hidden_clip_extremes     sets with shifts of 0 to 3 and sets of
                               full-scale Walsh rows: hidden values clipped
                               at 0 and 255, latents at -128 and +127,
                               residuals at both limits, encoder sums near
                               64 x 128 x 767
probe_hidden_levels            random sets with every slice at a level from 1
                               to 7 (thresholds at 0 and 4,095): LATENT
                               judged against max(E, 2^(L-1)), blocks shaped
                               against the model's decoder reference
probe_hidden_swap_in_flight    four sets swapped at given headers with a new
                               E, each loaded while frames of the set before
                               it are in flight, frames back to back at a
                               narrow ROI of ten or more block rows under
                               link backpressure, shaped frames on both
                               sides of every swap; also on the RAD_HARD=0
                               build as probe_hidden_swap_in_flight_rh0
probe_wset_strobes,            every pstrb pattern on sampled words of SH_W1,
probe_wset_strobes_rh0,        SH_W2, every SH_W_SHIFT word and SH_W_SET_ID,
probe_wset_strobes_lite        two random patterns on every word: bytes merged,
                               unused bits of SH_W_SHIFT[10] and SET_ID read 0,
                               active bank unmoved, CRCs from a CRC-32
                               computed in the test; COMMAND without the
                               strobe of byte 0 requests nothing; the set
                               swapped in, coded and read back whole
probe_wset_unmapped,           every strobe pattern on the active windows and
probe_wset_unmapped_rh0,       the CRC words, every word of every gap of the
probe_wset_unmapped_lite       8 KB map read and written: pslverr, reads 0,
                               neither bank, CRC or register moved
probe_wset_crc,                SH_W_CRC against the test's CRC-32 from the
probe_wset_crc_rh0,            first access after reset, 32 writes at random
probe_wset_crc_lite            phases and a 653-word burst each
                               followed by the new CRC within 1,400 cycles,
                               both CRCs following a swap, and 0
                               throughout on the LATENT=0 build
probe_wset_crc_race,           a second write 640 to 670 cycles after a first,
probe_wset_crc_race_rh0        so one meets the end of the CRC pass: the CRC
                               of both writes 1,400 cycles after the second
probe_wset_crc_swap,           the written set swapped in 8 to 1,300 cycles
probe_wset_crc_swap_rh0,       after its write: ACT_W_CRC and SH_W_CRC name
probe_wset_crc_swap_lite       the right sets from 1,400 cycles after it
probe_wset_crc_both,           the set swapped out written every 250 cycles
probe_wset_crc_both_rh0,       after the swap: ACT_W_CRC holds the active set
probe_wset_crc_both_lite       from 1,400 cycles after its own write
probe_wset_lock,               four frames on the active bank behind the held
probe_wset_lock_rh0,           link, a swap pending (every shadow write
probe_wset_lock_lite           refused), the link held again once a header
                               takes it: the shadow bank refuses weight
                               writes while BANK_COUNT shows it in use and
                               takes them after, configuration writable
probe_wset_swap_consecutive    a swap requested after every header of eight
                               back-to-back frames: set IDs alternate, shadow
                               writes refused while pending, the lock held
                               until the previous frame ends (also _rh0 and
                               _lite)
probe_wset_swap_edge,          shadow weight writes two cycles before to three
probe_wset_swap_edge_rh0,      after the header that takes a swap: refused
probe_wset_swap_edge_lite      before and in its cycle, taken after, the
                               active bank never written, and a read of
                               ACT_W_SET_ID in its cycle returning the old set
probe_wset_reset_load,         rst_n between two writes of a shadow load and
probe_wset_reset_load_rh0,     during one held in its access phase: both banks
probe_wset_reset_load_lite     default, the held write taken at edge 4, CRCs;
                               a restart in mid-load keeps every word
probe_wset_version,            VERSION 2 with the build's RAD_HARD and LATENT
probe_wset_version_rh0,        bits at every low address, writes refused
probe_wset_version_lite,
probe_wset_version_lite_rh0
============================== =================================================

The ``probe_stall_`` tests set WDOG_LIMIT to the legal-stall bound of 1,200
(interface section 11.1) with the restart off, so an expiry is counted,
logged and raised on ``irq`` without disturbing the stream, and each fails
on any expiry. Run by hand at lower limits (``+legal_stall_limit=N``), the
longest count of the watchdog was 455 cycles in a drain, 439 with missing
slices, 447 with swaps and 103 waiting for a frame tag, and 684 after a
partial packet (``probe_stall_flush_hold``, seed 1). Before this probe the
derivation of the bound left out the partial packet, whose rest held the
link for 254 counted cycles without freeing room, and it gave 845 cycles
taken as 900 (design review R6).

Every ``probe_`` test is checked by the model word for word. Those that name
levels, ROIs, E or causes read them from the recorded packets with a stream
walker of the testbench, which parses packets, frame and slice headers and
block codes without the model. Except for ``probe_swap_header_cycle``,
``probe_frame_numbers``, ``probe_idle_edge``, ``probe_partial_slices``,
``probe_extreme_blocks`` and the ``probe_wset_`` tests, they also fail when
``m_axis_tvalid`` is low in a cycle after the ports open, because the link
then sends idle words (section 9.2 of the specification).

The ``probe_hidden_`` tests take the set ID, E and LATENT counts of every
frame from the model's frame notes, and check the level of
``probe_hidden_levels`` only through the count of degraded slices. They
shape their blocks with a copy of the network in the testbench, which
steers the stimulus and checks nothing.

4. Cover Points
===============

The cover points of the test plan are written in ``dv/tb/tb_cover.sv``, a
module bound into ``tb_top``, so they are compiled into every top-level
testbench image and sampled in every top-level test on both simulators. Each
is a covergroup or a cover property whose name starts with ``cp_``. The
modes and causes are taken from the coder header of each block and from the
decision's capture of its causes, the ROI and frame causes from the frame
descriptor, and the rest from the ports, the log requests and the alarm
causes of ``pag_mon``. ``make coverage`` takes the count of every bin and
cover property named ``cp_*`` from the listing that ``verilator_coverage
--annotate --annotate-points`` writes of the merged Verilator data, in which
each point stands under its source line with its count. Bins declared on an
``illegal_bins`` or ``ignore_bins`` line are not targets. The target prints
each point's count and its bins hit (``build/coverage/points.txt``) and fails
on a legal bin or cover property with a count of 0, and when no ``cp_`` point
is found. An illegal bin that is hit fails the run on both simulators.

Verilator ignores ``binsof``, so the cross of block mode and forcing
cause is written as one coverpoint on the pair (8 x cause + mode), with every
possible pair a bin of its own and every impossible pair declared illegal or
ignored, with the reason beside it. A block is counted once for each cause it
holds. The frame causes (first frame after reset, after a restart, after an
ROI change) reach a block through its owed bit, and an owed bit in a frame
without them counts as the refresh cause. Blocks that close an aborted frame
are SKIP by rule 1 of section 7.2 of the specification and are not sampled.
A double reference error sets the poison bit of its block, and the forced
INTRA write-back of the same block clears it, so the poison cause is reached
only by a flip of the poison map itself (``poison_flip_rh0``). The upset
tests sample no block modes, because an upset in the decision pipeline can
produce a pair that a fault-free design never does.

The cover points are listed in the following table. The count of a
coverpoint is the sum over its legal bins, with the bins hit beside it, and
the count of a cover property is the number of its matches, both summed over
every run. The counts are those of the clean-clone two-core run of release
1.0, before the hidden layer, except where a row says "this tree", which is
``make coverage`` on this tree. For the covergroups added since, only the
bins hit are given, because the sample counts that Verilator 5.052 writes for
them are not a count of samples.

.. list-table::
   :header-rows: 1
   :widths: 22 34 12 24 8

   * - Cover point
     - Hit when
     - Kind
     - Tests that hit it
     - Count (``make coverage``)
   * - ``cp_mode_cause``
     - block mode (SKIP, LATENT, RAW, INTRA, substituted INTRA) against forcing cause (none, refresh, bad row, line-buffer error, reference double error, poison bit, first frame after reset, after restart, after ROI change)
     - covergroup, 12 bins
     - smoke, err_bad_crc, err_lb_double, err_ref_double_skip, poison_flip_rh0, restart_mid_frame, roi_change, roi_change_sizes, latent_e0 to latent_e3
     - 110,512, 12 of 12 bins
   * - ``cp_rate_level``
     - every level 0 to 7 reached, and left for another level
     - covergroup, 16 bins
     - noise_intra_backpressure, rate_control, latent_degraded
     - 7,880 reached and 114 left, 16 of 16 bins
   * - ``cp_ref_double_skip``
     - double reference error in a block whose other lines are within the SKIP bound and which has no other cause
     - cover property
     - err_ref_double_skip
     - 2
   * - ``cp_swap_last_cycle_upset``
     - swap request in the cycle of a trailer beat, then a voter mismatch in ``pag_wstore`` within 8 cycles
     - cover property
     - latent_swap_upset
     - 1
   * - ``cp_noise_intra_backpressure``
     - first frame after reset coded all INTRA, with the link held for 256 cycles or more while the input stalls behind it (also the separate backpressure item of the plan)
     - cover property
     - noise_intra_backpressure
     - 2
   * - ``cp_crc_then_missing_trailer``
     - bad row CRC in a frame that is closed by the next header or the idle timeout
     - cover property
     - err_crc_then_missing_trailer
     - 1
   * - ``cp_reset_mid_frame``
     - ``rst_n`` falls with a frame open at the input and a beat offered
     - cover property
     - reset_mid_frame
     - 1
   * - ``cp_log_code``
     - every log code 0x01 to 0x0E requested
     - covergroup, 14 bins
     - err_bad_crc, err_short_row, err_long_row, err_wrong_index, err_missing_trailer, counters_irq, err_lb_double, err_ref_double_skip, err_ob_double, watchdog_restart, restart_mid_frame, reg_parity_once_rh0, poison_flip_rh0, err_cf_double, latent_slice_parity
     - 14 of 14 bins (this tree)
   * - ``cp_irq_bit``
     - every IRQ_STATUS bit 0 to 7 set by its cause
     - covergroup, 8 bins
     - err_bad_crc, err_lb_double, watchdog_restart, rate_control, counters_irq, restart_mid_frame, err_single_corrected, norm_counter_irq
     - 8 of 8 bins (this tree)
   * - ``cp_reset_first_access``
     - after ``rst_n`` under traffic, an input beat, an APB transfer and an output word all complete at edge 4
     - cover property
     - reset_mid_frame
     - 1
   * - ``cp_swap_last_cycle``
     - swap request in the cycle of a trailer beat
     - cover property
     - swap_lock, latent_swap_upset
     - 4
   * - ``cp_roi_change``
     - ROI change between 8 x 8, 256 x 256 and a non-square size, each of the six transitions
     - covergroup, 6 bins
     - roi_change_sizes
     - 6, 6 of 6 bins
   * - ``cp_latent_e``
     - LATENT block coded at E = 0, 1, 2 and 3
     - covergroup, 4 bins
     - latent_e0 to latent_e3
     - 5,644, 4 of 4 bins
   * - ``cp_latent_rejected_bound``
     - LATENT result of ``pag_dec`` missing the bound at a block that is neither forced nor SKIP
     - cover property
     - most full-build tests, e.g. smoke
     - 54,869 (this tree)
   * - ``cp_latent_rejected_cost``
     - LATENT result within the bound and free of slice errors at a block that is neither forced nor SKIP and leaves in another mode
     - cover property
     - rate_control
     - 394 (this tree)
   * - ``cp_latent_veto``
     - block result of ``pag_dec`` with a slice parity error on either side
     - cover property
     - latent_slice_parity, latent_slice_parity_rh0, upset_campaign_0 to _3
     - 22 (this tree)
   * - ``cp_hidden_clamp``
     - hidden value of a block below 0 or above 255, in the encoder and in the decoder, rebuilt from the lines, latent pairs and slices at the ports of ``pag_enc`` and ``pag_dec``
     - covergroup, 4 bins
     - latent_cover_clamps
     - 4 of 4 bins (this tree)
   * - ``cp_norm_block_limit``
     - block norm equal to NORM_BLOCK_LIMIT of its bank, and one above it, rebuilt from the latent pairs at the decoder's port
     - covergroup, 2 bins
     - norm_counter_irq, norm_limits_directed
     - 2 of 2 bins (this tree)
   * - ``cp_norm_frame``
     - frame flagged, measured and not flagged, and not measured, from the model's result of each end-of-frame word
     - covergroup, 3 bins
     - norm_ tests, workload_20
     - 3 of 3 bins (this tree)
   * - ``cp_norm_exclusion``
     - a block left out for each exclusion of interface section 7.4 (substituted line, fresh row, uncorrectable reference, slice parity, bank in error, filler block) in a frame that is judged
     - covergroup, 6 bins
     - norm_cover_exclusions, norm_cover_exclusions_rh0
     - 6 of 6 bins (this tree)
   * - ``cp_norm_latch_held``
     - NORM_SNAP_SUM or NORM_SNAP_FRAME read after a later measured frame has ended
     - cover property
     - norm_snapshot_latch
     - 10 (this tree)
   * - ``cp_slice_bank_change``
     - first request of a block on a weight slice port naming another bank than the port's request before it, each of the four ports
     - covergroup, 4 bins
     - latent_cover_clamps
     - 4 of 4 bins (this tree)

The rejection points pair each block result of ``pag_dec`` with the block's
coder header, which come in the same order, and take the forcing causes from
the decision's capture. The hidden clamps are not visible at a port, so the
cover module rebuilds each block's hidden sums from the slices that the
block reads, two cycles after each request, and an alignment check fails the
run when a held line or pair does not match the index of its request. Two
exclusion bins rest on trackers of the testbench: the fresh row is rebuilt
from the frame causes and slice completion, which may miss a frame whose
slices are all missing, and the bank in error from the last STATUS read.

The pairs of the mode cross that are not bins are the following. Forced
blocks are never SKIP, RAW or LATENT, a block without a cause is never
substituted INTRA, and a block with a zero-filled line is never plain INTRA,
so those pairs are illegal bins. Substituted INTRA together with a cause other
than the line-buffer error needs that error in the same block, so those pairs
are ignored. ``cp_roi_change`` ignores changes to or from other square sizes
and from one non-square size to another.

The unit-level cover points are listed in the following table.

================================ ==============================================
Cover point                      Where
================================ ==============================================
INTRA and RAW tie, each side     ``pag_mode`` checker and unit test
SKIP at the bound at each L      ``mode`` unit test
every mode word and escape       ``bcode`` unit test
slot admitted in every slot      ``workload_200`` (input stall count)
each packet kind (full, flushed) ``flush_single_frame``, ``workload_200``
================================ ==============================================

5. Formal Proofs and Synthesis Checks
=====================================

``make formal`` runs one SymbiYosys proof per file in ``formal/``. Each
proof is also written as a concurrent assertion in a bound checker, its
twin, so that it runs in every simulation in which that checker is bound
(unit tests and top-level tests, on both simulators). The proof form stays
in the formal environment, because the formal flow reads only immediate
assertions and clocked assertions of one expression. The proofs, their
depth and scope and their twins are listed in the following table. Every
proof is unbounded. A proof that fails, is undecided or runs over 400 s
fails the target.

================== ======================================== ============= ===================================
Proof (tasks)      Property                                 Depth, scope  Twin (checker: assertions)
================== ======================================== ============= ===================================
``refstore``       no cycle has an SRAM read and a write    unbounded     ``pag_refstore_assert``:
(rh1, rh0)         in one reference bank                    (pdr)         ``a_bank_exclusive``
``bcode_pack``     conserve: bits accepted, pads included,  unbounded,    ``pag_bcode_assert``:
(conserve, place,  equal the bits written plus the bits     induction     ``a_pack_conserves``,
leave)             held, the fill stays within the          depth 2       ``a_fill_bound``, ``a_acc_clean``;
                   accumulator and no bit is set below                    ``a_pack_place``;
                   it; place: an accepted bit reaches its                 ``a_pack_hold``, ``a_pack_leave``
                   place; leave: a held bit keeps its place
                   and leaves in the right word and bit
``tmr``            vote: one wrong copy never reaches the   unbounded     ``pag_tmr_assert``:
(vote, feedback)   output of the voter or of                (pdr),        ``a_vote_two_agree``,
                   ``pag_tmr_reg``, and is rewritten at     width 4       ``a_vote_mismatch``, ``a_hold``,
                   the next edge; feedback: with copy 1's                 ``a_write``, ``a_repair``,
                   feedback voter cut free, the output and                ``a_converge``;
                   the other copies hold or take the                      ``a_others_follow``
                   written value
``ingest_queue``   the row queue between the row stage and  unbounded,    ``pag_ingest_assert``:
(rh1, rh0)         the sequencer neither loses nor          induction     ``a_queue_model_count``,
                   duplicates an event: its count and head  depth 2       ``a_queue_model_head``
                   follow a model queue of the same pushes
``link_pack``      the packetizer sends every word it       unbounded,    ``pag_link_assert``:
(rh1, rh0)         reads from the output buffer once, in    induction     ``a_payload_order``,
                   order, at the payload places of its      depth 2,      ``a_padding_zero``,
                   length word, the words after them are    packets of    ``a_length_bound``,
                   zero, tlast marks word 255 alone, only   256 words     ``a_tlast_on_word_255``,
                   sync and idle words come between                       ``a_idle_outside_packet``,
                   packets, and the sequence number starts                ``a_sequence_step``
                   at 0 and rises by one per packet
``bcode_progress`` with at least 12 free output-buffer      unbounded     ``pag_bcode_assert``:
(rh1, rh0)         words, a segment is refused at most 2    (pdr)         ``a_refuse_bound``,
                   cycles in a row, a complete word leaves                ``a_word_bound``,
                   the accumulator at most 2 cycles after                 ``a_retire_bound``
                   it is complete, and a frame retires at
                   most 4 cycles after its end-of-frame
                   segment is accepted
================== ======================================== ============= ===================================

Apart from the ready link of the progress proof, the environments assume
only what a neighbour's checker asserts or another proof proves: the
segment contract (``a_segment_length``, ``a_segment_clean``,
``a_end_segment_padded``), a refused segment held (the coder pipeline
stalls), the fill bound (``bcode_pack``), no push into a full row queue
(``a_queue_no_overflow``), a partial packet of at most 253 words, and a
packet that starts in the buffer after the payload of the packet before
(``a_full_start_follows``, ``a_partial_start_follows``).

The packetizer proof runs the unit as built, at the product's packet of
256 words, and covers any number of packets from reset. It gives each
output-buffer word its own address as data and cuts the CRC step, which no
checked word depends on. A receiver in the environment counts the words of
each packet as they are accepted. The induction needs helping invariants
that tie this count to the words still inside the unit. The words held in
the output register, the four-entry FIFO and the word stage take their
places in the packet in send order, and each must hold what its place
calls for (sync word and sequence number, length, payload address, zero
padding, tlast). The FIFO is never empty inside a packet, and the
generator's word index, the sequence number and the read pointer lead the
receiver by exactly the words, sync words and payload words in flight, and
the next packet's first buffer word leads the read pointer by the payload
words of the current packet not yet read. A
packet of 256 words wraps the 8-bit word index by itself, so no scaling
argument is needed. The row queue proof holds the queue's pointers and
held entries equal to those of its model. Helping invariants are proved
together with the properties, but they name state inside the unit and are
steps of the proof, so they have no twin.

The progress proof takes ``pag_bcode_pack`` alone, the smallest scope in
which a coder record meets the output buffer, because the coder pipeline
ahead of it advances in every cycle in which the packer accepts. A ready
link that keeps 12 words free covers the write on the port, the words
leaving and one more cycle of them, so the registered write limit stays at
four words. The accumulator holds at most ten words, so a complete word
leaves within three cycles and is written in the cycle after. A segment
waits for room in the accumulator, for the end-of-frame word ahead of it or
for the first cycle after reset (write limit 0), up to two cycles in all. The end-of-frame word is written
one cycle after it leaves and the frame retires one cycle later. The bounds
are the smallest that pass: one cycle less fails each of them. In
simulation the twins count only while the buffer has 12 free words in the
cycle and the cycle before, and restart otherwise.

The proof times are listed in the following table. Each proof was run by
``make formal-NAME`` pinned to one core (``taskset -c 7 nice -n 5``), so
the tasks of a proof share that core. The machine was shared with other
jobs, which stretched the wall times, so the table gives the CPU time of
each proof as well, which that load leaves unchanged. The wall times are
those of the last pinned ``make formal`` run, which passed in 243 s of wall
time and 159 s of CPU time.

================== ========================= ============ ==================
Proof              Engine                    CPU time     Wall time
================== ========================= ============ ==================
``refstore``       pdr                       8 s          16 s
``bcode_pack``     k-induction               103 s        162 s
``tmr``            pdr                       1 s          1 s
``ingest_queue``   k-induction               6 s          8 s
``link_pack``      k-induction               32 s         41 s
``bcode_progress`` pdr                       10 s         14 s
================== ========================= ============ ==================

The place task of ``bcode_pack`` picks its watched bit by the index from
the segment's last bit and runs without the solver's state-vector option,
which took its CPU time down by a factor of three and that of the whole
proof from 172 s to 103 s. The row queue proof took 101 s of wall time
under pdr before it was given its helping invariants. Under a heavier load
one pinned run of ``make formal-bcode_pack`` got 54 s of CPU time in
400 s and was stopped by the time limit, so that proof keeps a margin of
about four times its CPU time on a core of its own, but not on a core
shared with three or more other jobs.

These times predate the triplicated slice queue entries. After them,
``make formal-ingest_queue`` passed in 257 s, with the copies of the
entries merged in task rh1 (``formal/ingest_queue.sby`` gives the reason),
``make formal-bcode_progress`` in 34 s, and ``make formal-bcode_pack``
in 676 s with FORMAL_TIMEOUT raised to 1,800, all under a load of about
30. At that load ``bcode_pack`` does not finish within the default limit
of 400 s.

Every bound checker holds its concurrent properties off by a flop that
reset sets and the first edge after release clears, since a property
disabled straight from ``rst_n`` would sample the last cycle of reset at the
release edge. A unit bench can therefore offer traffic in that cycle.
The flop starts set, for a bench that holds ``rst_n`` low from time 0
without an edge. With these checkers every unit test passed on the
team's simulator, and ``link``, ``link_rh0``,
``bcode``, ``ingest_blockscan``, ``common_tmr`` and ``latent`` passed on
Verilator. ``smoke``, ``smoke_rh0``, ``smoke_lite``, ``reset_mid_frame``,
``latent_swap_upset`` and ``upset_campaign_0`` passed on the team's
simulator. The
top-level tests were not run on Verilator with these checkers, because
the build did not finish in time.

``make synth`` checks that every triplicated bit is three flip-flops in the
netlist, each behind a feedback voter of its own, and lists the registers
written in every cycle, which have no feedback path.

The synthesized netlist of the full build is checked two ways, outside CI.
``make eqcheck`` proves it equal to the RTL by the equivalence checker in jobs
of one kept unit each (``pag_ingest`` with ``pag_blockscan`` and ``pag_wstore``
with ``pag_mon`` in one job each), and
checks that the top of the netlist, which holds only buffers, inverters and
ties, connects every unit port bit to the signal that the RTL top connects.
Where synthesis took a tie or an equal signal of the producing unit instead,
that unit's proof compares the two. Where synthesis dropped an input bit of a
unit as a constant or as a copy of another bit of its producer (log codes and
detail fields, a log valid bit that equals an event bit, the weight-bank error
flags of a RAD_HARD=1 build), the reading unit's proof drives the bit so, and
the producer's proof shows that its RTL does, and the triplicated resets are
taken from the synchronized reset, whose copies the synchronizer's proof shows
equal from a reset of the block. ``pag_enc``, ``pag_dec`` and
``pag_wstore`` are proved in two steps, the RTL against the unit synthesized
alone and that netlist, in place of the unit's RTL, against the unit of the
full netlist (``pag_wstore`` beside the RTL of ``pag_mon``). ``make netlist-sim`` runs
``smoke_backpressure`` on the netlist with the kit's cell models and the SRAM
macros' models, from unknown state, and compares the stream with the
reference model. The define ``PAG_NETLIST`` leaves out the bound checkers,
the upset injectors and the probes of design internals, among them the
on-chip reference snapshot, and the test ``restart_after_end``, which watches
internal signals, so the netlist run checks the stream, the registers and the
ports only. ``tools/README.rst`` describes both. On the RTL with the hang
recovery the netlist test passed (1,906 cycles, no unknown control output),
the wiring check passed, and 11 of the 12 jobs proved their units equal. The
job of ``pag_wstore`` with ``pag_mon`` differed, as listed in section 7.

The RTL was also run from unknown state without the two-state start, in the
team's simulator, on 20 top-level tests (the command of ``make
run-NAME.poppy`` without its two-state option), among them
``smoke_backpressure``, ``reset_mid_frame``, ``restart_mid_frame``,
``roi_change``, ``smoke_rh0`` and ``smoke_lite``. Every test passed with
every checker holding, and after reset no control output and no data word
of a transfer was unknown. The reference
words of a fresh row may never have been written, so the encoder's latents of
its blocks are unknown, and such blocks are forced INTRA. The decoder's
checker therefore compares the latents that it passes on with ``===``,
unknown bits included. The one other report is the sequencer's unique case,
at time 0 before the testbench first asserts reset. These runs are not part
of ``make test``.

``make mutants`` applies each row of ``dv/mutants/table.csv`` to a copy of
``rtl/`` and runs the test named in the row, which must fail. Every row is a
deliberate bug, planted only to test the tests. A mutant that no test can
tell from the design is proved equivalent to it with eqy at the unit's ports,
from the state that reset leaves, or is waived with a reason. Logic outside
the fan-out of the mutated register, such as the LATENT arithmetic, is cut
into inputs shared by both sides after each side has checked that it lies
outside that fan-out, so that a proof takes seconds. At most two rows may be
waived. The rows that are proved or waived are listed in the following
table.

``scripts/mutants.py run`` runs the rows of the units listed in
``dv/mutants/enabled.txt``, ``MUTANT_JOBS`` copies at a time (every core by
default). Each test must first pass on the design. ``make mutants`` runs it
as a test run of ``make test`` and hands its verdict to the runner, which
runs the test on an unmutated copy itself only when given none. The
target prints one line for each row and the count of passed, failed and
waived rows (``build/mutants/summary.txt``). It fails on a survivor, on a
test that does not pass on the design, on a row whose old text is not found
exactly once within 25 lines of its line, on a proof that does not read the
mutated file or does not end with a proof, on a time-out, on an exception in
a worker (a full disk, say), which it reports with its reason, and on more
than two waived rows in the table. ``scripts/mutants.py draw`` adds rows, half of
them on control lines, from lines drawn with ``shuf`` on a fixed seed. With
``--changed REV`` it draws only from the lines that the tree added or changed
since a revision. The rows m048 to m053 were drawn so from the latent-norm
change (``pag_mode``, ``pag_bcode`` and ``pag_wstore``), and each is killed by
its unit test. Rows whose lines moved further than 25 lines were given their
new line numbers, and m044 follows its line, renamed with the decoder's
early slice request, with the same fault. The proofs of m036 and m043 leave
the registers of the early request unmatched as well.

====== ================================= ========================== ===============================================
Row    Change                            Outcome                    Reason
====== ================================= ========================== ===============================================
m036   ``pag_dec`` resets ``ok_run_q``   equivalent                 The register is read only for lines 1 to 7.
       to 1                              (``mutant_m036.eqy``)      The decoder's own line counter starts every
                                                                    block at line 0, so the register is loaded
                                                                    before it is read.
m037   ``pag_dec`` resets                waived                     The field ``ok`` is qualified by ``valid``,
       ``result_ok_q`` to 1                                         like every field of the block result. The
                                                                    mutant changes it only between reset and the
                                                                    first result, while ``valid`` is low, so no
                                                                    test written from the specification can see
                                                                    it.
m040   ``pag_link_pack`` resets          waived                     The flag is read only for the CRC word, the
       ``bad_q`` to 1                                               last of a packet, and the sync word that
                                                                    opens every packet clears it two stages
                                                                    earlier, so no test can see the mutant. An
                                                                    eqy proof over the packer's word generator,
                                                                    FIFO and CRC did not end within 15 minutes.
m043   ``pag_enc`` resets                equivalent                 The register is read only with pair 0 of
       ``hidden_error_q`` to 1           (``mutant_m043.eqy``)      layer 2, which enters stage 1 at the edge
                                                                    that loads the register from the block's last
                                                                    line of layer 1, so its reset value never
                                                                    reaches a port.
m045   ``pag_dec`` resets                equivalent                 The register is loaded with every ``valid_l2``
       ``dec_error_l3`` to 1             (``mutant_m045.eqy``)      and read only under ``valid_l3``, so its reset
                                                                    value never reaches a port.
====== ================================= ========================== ===============================================

A row leaves the table only if its mutant does not build or its line is gone.
A line whose only change is the alignment of its assignment has not gone, and
its row follows it (m036 and m037). The rows that have left are listed in the
following table.

====== ============================= ==================================================
Row    File                          Reason
====== ============================= ==================================================
m006   ``rtl/mon/pag_mon.sv``        The register decode compares the address up to
                                     bit ``AddrTop`` of the 13-bit address, so the
                                     line with ``addr[11:2]`` is gone.
m008   ``rtl/mon/pag_mon.sv``        The same change removed the line with
                                     ``addr[11:7]``.
m011   ``rtl/wstore/pag_wstore.sv``  The line was gone in an earlier revision of the
                                     register read.
m018   ``rtl/wstore/pag_wstore.sv``  The line was gone in an earlier revision of the
                                     register decode.
m023   ``rtl/mon/pag_mon.sv``        The monitor's read data leave from a register
                                     loaded in the setup phase, so the line that
                                     gated them with the access is gone.
m033   ``rtl/enc/pag_enc.sv``        The encoder gained the hidden layer, and its
                                     stages are named by layer (``l1_valid_s1``,
                                     ``l2_valid_s1``), so the line is gone.
m034   ``rtl/enc/pag_enc.sv``        The same change removed ``bank_s3``. Its proof
                                     ``mutant_m034.eqy`` was removed with it.
m035   ``rtl/enc/pag_enc.sv``        The accumulation of the first layer starts from
                                     the shifts of stage 2 and adds its products on
                                     the same line, so the line is gone.
m038   ``rtl/dec/pag_dec.sv``        The reconstruction reads the line stages
                                     (``sum_l3``, ``shift_l3``) behind the hidden
                                     layer, so the line is gone.
====== ============================= ==================================================

6. Not Yet Run
==============

``make synth``, ``make pnr``, ``make eqcheck`` and ``make netlist-sim`` run
outside CI. ``make synth`` ran on all four builds of this tree, and ``make
netlist-sim`` passed on its full build (1,932 cycles from unknown values).
``make pnr-pag_ingest`` laid out again from this tree the one unit whose
RTL it changed, proved its routed netlist equal to its RTL and checked its
triplication. The other units keep their layouts at commit 7b1364a
(``pag_seq``, ``pag_mon`` and the reset synchronizer ``pag_rst_sync``), of
release 1.2 (``pag_enc``, ``pag_dec``, ``pag_mode``, ``pag_bcode`` and
``pag_wstore``) and of release 1.1 (``pag_blockscan``, ``pag_refstore`` and
``pag_link``), whose RTL is unchanged, so ``make pnr-report`` over all
twelve was not run on one build folder. ``make eqcheck`` proved 10 of its 12 jobs on this tree's netlist
(section 7). The netlist test is one test at a 32 x 32 ROI. KLayout DRC and
LVS, simulation of a routed netlist and a netlist upset run are not run.
The randomized seed sweeps below were run on release 1.2's tree and not
repeated on this one.

The randomized top-level tests were also run outside CI on new seeds, on the
team's simulator: 311 runs over the four builds, among them 375 further
upsets of the campaign, none of which changed an output bit. Nine runs
failed, none of them on a design fault. Three faults of the verification
environment were found and fixed: ``hidden_clip_weights`` expected no
saturated pixel where its seed 102 stimulus holds one, the model took a
frame closed by a held header (interface section 3.5) as still open, and
``upset_unprotected_latent`` left the reference store's checker on for
strikes into the mode line ring (section 8.4). The seed that showed the
second fault is kept as ``probe_partial_slices_seed103``. Two runs of the
upset campaign reached their wall-clock limit on the loaded machine.

The concurrent assertions of the bound checkers are switched off during
``upset_unprotected`` and ``upset_unprotected_latent``, on Verilator for the
whole design, every assertion
from each strike of ``upset_hang_recovery`` to the next reset, and those of
``pag_link`` during the campaign's control run, whose double upset breaks the
sequence step on purpose. The voter checker ``pag_tmr_assert`` triples the run
time of a top-level test (``smoke`` 17 s against 5 s on the team's
simulator), so it is bound only into the tests whose names end in ``_voters``
(``smoke``, ``smoke_rh0``, ``reset_mid_frame`` and ``latent_swap_upset``),
which define ``PAG_VOTER_CHECKERS`` and run on the team's simulator alone.
Unit test ``common_tmr`` binds it on both simulators.

The ``probe_`` tests are registered for the team's simulator only and run
there on their registered seeds. ``probe_framing`` was also run on 30 seeds
and ``probe_idle_random`` on 12, and all passed. Verilator compiles their code
into its top-level images, so it checks that code as well, but runs none of
them.

The latent-norm tests ran in full ``make test`` runs on both simulators,
where every registered test passed on seed 1, and ``make coverage`` passed on
the same tree. They were not run on further seeds. The tests of the hidden
layer ran in full ``make test`` runs on both
simulators, where every registered test passed, and ``make coverage`` and
``make mutants`` passed on the same tree. The figures of the new tests are
listed in the following table.

======================== ========================================================
Test                     Result
======================== ========================================================
latent, latent_seed2     1,064 blocks each, every counted corner reached, the
                         bench's network and the model's equal on every block
latent_slice_parity,     10 flips in 9 blocks, each block vetoed where LATENT
latent_slice_parity_rh0  would have won, 1,191 other LATENT blocks exact
latent_cover_clamps      hidden clamps in 384, 320, 384 and 256 blocks (encoder
                         at 0 and 255, decoder at 0 and 255), one bank change
                         on each slice port
hidden_clip_weights      8 full-ROI frames at E = 2, 2,041 LATENT blocks of
                         8,192, 61,961 encoder hidden values clipped, every
                         slice exact against the model
upset_campaign_0 to _3   1,000 of 1,000 upsets changed no output bit, the
                         weight copies hold 125,712 bits, 40 of 40 slice upsets
                         vetoed and exact
upset_unprotected        50 upsets, 39 changed no decoded frame, 11 recovered
                         within 5 frames, none did not
workload_200             6.60 : 1 (12-bit 4.95 : 1), no input stall, no
                         degraded slice, 6,567 LATENT blocks of 204,800
======================== ========================================================

7. Known Issues
===============

Each known issue is listed with its reason in the following table. The
requirement that an upset corrupts decoded output for at most the refresh
period plus one frame and that nothing hangs is met by the product build
(LATENT=1, RAD_HARD=1) with the register values of reset, which arm the
watchdog restart, for an upset of one flip-flop or one RAM word, the upset
that the requirements' campaign injects. It is also met for a transient in
the logic that the three copies of a register share, wherever such a
transient could hang the input, overflow a queue or outlast that bound,
because those registers compute each copy's next state on its own. No row
below is a data corruption beyond that bound or a hang of the product build.
Where a row concerns upsets or transients, it says why its effect stays
within the requirement or which build it is confined to.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Synthesis margin under 1 ns
     - ``make synth`` meets 64 MHz at the slow corner on every build by the
       layout estimate after repair, but not with 1 ns to spare on every
       path. On this tree the estimate leaves 0.22 ns in the full build and
       0.10 ns in the RAD_HARD=1 lite build on the reference read paths of
       ``pag_refstore``, which are budgeted at the period less 1 ns, 0.26 ns
       in the RAD_HARD=1 lite build and 0.53 ns in the RAD_HARD=0 full build
       on the packer paths of ``pag_bcode``, and 0.65 ns in the full build on
       the APB read pages of ``pag_wstore`` from ``paddr``, which also feed
       the monitor's read decode. With ideal clocks before repair the full
       build misses the budget of the reference read paths by 0.62 ns and
       the RAD_HARD=1 lite build by 0.08 ns, on the path from a bank macro
       of ``pag_refstore`` into its flag of an uncorrectable word. The
       figures move by a few tenths of a nanosecond from
       run to run, and the README gives the figures of each build. Laid out
       unit by unit (``make pnr``), every unit meets both corners. The top
       level is not laid out as one block, so this is a margin to watch at
       top-level layout and neither a data corruption nor a hang.
   * - Unit layouts do not bound every path across unit ports (missed)
     - Each unit is laid out alone with 30 % of the period for the far side
       of every port (``pnr/pag_unit.sdc``), which bounds a path between
       units only where one end of it at the port is a register. The
       monitor's APB read data and error now leave from registers (design
       review finding 77), but other ports carry logic on both sides or
       pass through a unit: ``s_axis_tready`` of ``pag_ingest``, which
       reads the line buffer's column release and the sequencer's hold,
       flush and tag flags, the input unit's descriptor valid, the
       sequencer's event ready, and the sequencer's frame count per weight
       bank, which ``pag_wstore`` takes to ``pslverr``, its bank write
       check and the STATUS and BANK_COUNT reads into ``prdata``. These
       paths are bounded only by the timing of the whole top in synthesis,
       where every path meets the clock by the layout estimate (``make
       synth``). In the full build the worst of them in the estimate's list
       of latest paths, from a weight store register to ``prdata``, keeps
       2.25 ns, and with ideal clocks before repair the path from the
       sequencer's frame table into a weight bank word keeps 1.87 ns.
       Registering these
       ports, or budgets per port that add up to the period, is not done.
   * - Truncated bit of a frame closed during a restart
     - A restart drops the slice queue's events, so an aborted frame takes
       its truncated bit from the input unit's report of the close
       (interface section 10.3), which reaches the sequencer's record two
       cycles after the close. A frame closed no later than the restart
       write is always marked. While the input is held, an early header or
       the idle timeout can still close the open frame. Such a close is
       counted and logged like any other (``restart_truncated_kinds``,
       closes 1 to 3 cycles after the write), but bit 16 of the aborted end
       word is set only when the report reaches the sequencer before the
       end record is issued, which the specification leaves free. A header
       or an idle expiry in the cycle in which the flush clears the parser
       closes nothing (``ingest_blockscan``).
   * - Close report in single flops
     - The input unit's close report (a valid bit, the cause, the rows
       completed and the missing rows, in two stages) and the tag of its
       pulse to the sequencer are single flops, like the parser's step
       register. The sequencer's per-tag bits are triplicated. An upset of
       a valid bit in the report's cycle loses one TRUNCATED_FRAMES count,
       one 0x04 entry, IRQ_STATUS bit 0 and bit 16 of an aborted frame's end
       word, and an upset in another cycle adds them, with the detail of the
       previous close. An upset of another field in the report's cycle
       changes the detail or the MISSING_ROWS increment. No pixel changes
       and nothing else is steered. No test strikes these flops.
   * - Restart entry in the cycle of a truncation entry
     - The log writes one entry per cycle, the lowest code (interface
       section 12.4). An early header or idle close made while a restart
       holds the input reaches the monitor three cycles later. Made three
       cycles before the input reopens, it puts its 0x04 entry in the cycle
       of the restart's 0x0B entry, so 0x0B is not written, while RESTARTS
       and IRQ_STATUS bit 5 count the restart, and made one or two cycles
       before, it is logged after 0x0B (``restart_log_same_cycle``). A
       trailer accepted in the restart write's cycle, with no open frame to
       abort, and a watchdog expiry entry at a WDOG_LIMIT of 4 or less can
       meet an entry in the same way. ``probe_restart_after_close`` met the
       trailer case (0x04 alone), and the watchdog case was found by
       reading the RTL and is not simulated.
   * - Constant of the reset synchronizer shared by the chains
     - The three synchronizer chains shift in one constant, and synthesis
       drives their three first flops from one tie cell. A transient on
       that cell at a clock edge would reset every copy for one cycle. A
       flip of any synchronizer flop reaches at most one copy
       (``common_rst_sync``), but the tie cell is not struck by any test.
   * - ``make eqcheck`` not complete
     - On the synthesized full build of this tree (2,009,400 cells), run
       with ``EQ_WALL=1800``, ``make eqcheck`` proved 10 of its 12 jobs and
       the top's wiring (8,761 port bits, 0 faults): ``rst_sync``,
       ``ingest_blockscan``, ``seq``, ``refstore``, ``mode``,
       ``bcode_link``, ``enc`` (paired registers, 417 s), ``enc_unit``,
       ``dec_unit`` and ``wstore_unit`` (219 s). The job ``dec`` (the
       decoder of the full netlist against its netlist synthesized alone,
       registers paired) ended at its budget with 1,420 compare points
       open, all on the merged group sums ``group_l2`` of the layer-2
       array. The job ``wstore_mon`` (the weight store synthesized alone
       beside the RTL of ``pag_mon``) ended after 849 s with no verdict,
       because a register of one side has no partner in the other.
       Neither had a verdict on release 1.2 either, at the budget of
       3,600 s. No job found a difference. Every unit is proved equal to
       its RTL in its routed netlist (``make pnr``), ``pag_mon`` among them,
       and the netlist test of this tree's full build passed.
   * - Equivalence of ``pag_wstore`` with one unknown
     - The equivalence checker reports one finding of kind x in the
       reference of ``pag_wstore``, and the check of its routed netlist
       takes unknown values as don't-care. The x is the read
       ``bank_words[crc_bank_read_index]`` in ``pag_wstore_bank.sv``, whose
       10-bit index can name words 653 to 1,023 of the 653-word bank. The
       compare around it selects 0 for those indices, so the x reaches no
       output, and the index, triplicated, reset to 0 and wrapping after 652,
       never reaches them. On the earlier layout the check with unknowns free
       was also equivalent (956 s); on the current one it was not run.
       It is a limit of the check, not a behaviour of the block.
   * - Layout files beyond the configuration and constraints
     - Besides ``pnr/config.mk``, ``pnr/pag_unit.sdc`` and the report reader
       ``pnr/report.py``, the layout needs three short hooks: the macro power
       grid (``pnr/pdn.tcl``), a floorplan hook that leaves the unbuffered
       reset out of the floorplan's timing repair (``pnr/floorplan.tcl``),
       and the slack and unrouted-net report (``pnr/signoff.tcl``).
       They concern the layout flow alone.
   * - Single-copy paths of the decoder
     - The latents that go to the stream are held in ``pag_dec`` apart
       from the copy that the decoder rebuilds the block from, and the
       decoder's accumulators, hidden values, shift copies, request fields
       and held lines are single copies too, as are the entries of the
       ``pag_mode`` line ring and the slice selection of ``pag_wstore``
       ahead of the parity bits (design review R3 and R4). The select of each
       slice port is a triplicated register, but the bit that loads the
       slice register is written in every cycle, so a transient in its logic
       or voter reaches all three copies and can leave one slice register
       holding the slice of the cycle before, with good parity. An upset there
       in a LATENT block leaves that block of the reference different from
       the receiver's until the row's next refresh.
       ``upset_unprotected_latent`` strikes each of these registers in a
       LATENT-rich stream (section 8.4). None of its 32 upsets hung the
       block or left a frame wrong past the refresh period plus one frame,
       and the six that left the reference different were repaired within
       two frames. The slice selection is logic, not a register, so it is
       not struck and the bound there still rests on the refresh. The flat
       steps give every block the same two non-zero hidden units (0 and
       16), so flips in the other units are measured only from a value
       of 0.
   * - Two flop arrays above 4,096 bits
     - The line ring of ``pag_mode`` (35 x 166 bits) and the held lines of
       ``pag_dec`` (26 x 167 bits) stay in flip-flops, with the reason in
       microarchitecture section 4 (design review R4). The entries of both
       are single copies, and only the ring pointer is triplicated.
       ``upset_unprotected_latent`` measures their upsets within the
       requirement's bound (section 8.4). A flipped ring valid bit can move
       a reference write-back line off its slot and into the bank being
       read, where ``pag_refstore`` keeps the write and hands on the bank's
       previous read word without an ECC flag, so the block's reference
       differs from the receiver's until the row's next refresh.
   * - Missing slices only at the end of a frame
     - Rows are counted by arrival, so a source can only leave slices
       missing at the end of a frame. A slice missing in the middle of the
       frame is not reachable and not tested.
       It limits what can be tested, not what the block does.
   * - One voter reaches all copies in a loaded cycle
     - A triplicated register loads all three copies from logic that they
       share whenever its enable is high, so a transient in that logic or in
       the voter behind it reaches every copy of a register written in every
       cycle (design review finding 20). The sequencer state (160 bits) and
       slot phase (3 bits) and the ring pointer of ``pag_mode`` (6 bits) now
       compute the next value of each copy from that copy's own feedback
       voter (``pag_tmr_loop``), because one wrong value in all three copies
       issued records for a tag with no started frame until the test timed
       out, records closer than one slot with reference bank conflicts, and
       value lines without a block header with the reference different from
       the decoder's. A transient in their output voter still gives the
       unit one cycle of wrong outputs (for the sequencer, one wrong record,
       queue pop or flush), as in any logic after a voter, and is not
       analyzed further. The port-open flags of the packetizer and the weight
       store load the constant 1, so a transient changes only the voted
       output for one cycle, which holds ``m_axis_tvalid`` low for one cycle
       with the word kept for the next (no word is lost, but the AXI4-Stream
       rule that TVALID stays high is broken and the link's assertion
       reports it), or adds one wait state to an APB transfer, against the
       zero wait states of the specification (the weight store's assertion
       reports it). In the cycle before the ports open, such a transient
       presents one idle word early or completes a waiting APB transfer with
       no effect. The packetizer's quiet count restarts at the next
       write and saturates, so a wrong value closes one partial packet early
       or delays a flush by at most FLUSH_TIMEOUT cycles, and the stream
       decodes the same. The weight store's bus read pages and page number, CRC read words, CRC
       index and pending flags reach only APB read data, so a transient
       gives one wrong weight read, or a wrong SH_W_CRC or ACT_W_CRC for
       under 1,700 cycles until a complete pass ends. The coder FIFO pointers,
       credit count and admission timer compute each copy's next value on
       its own (finding 37), so a transient in the credit's output voter
       reaches the sequencer for one cycle and can admit one record too
       many, which the full FIFO refuses (row "Refused coder FIFO record").
       The packer's write limit and write count are per copy (finding 46),
       and a transient in the write count's output voter asks for up to
       four words past the output buffer's space, which the buffer refuses,
       so the stream lacks those words until the receiver finds the header
       that a later packet's offset names (``link_guard_count``). The output
       buffer, packet ring and packetizer counts are per copy as well
       (finding 60). The watchdog count, expiry and fired flags are per copy,
       and a transient in the expiry's output voter gives one spurious
       restart, after which every frame accepted decodes exactly. One wrong value deposited
       into all three copies in a scratch copy of the top-level testbench
       showed each effect above on a running stream at 64 x 64 (quiet count
       set high and cleared, both port-open flags cleared, CRC index and
       pending flags, CRC read word, bus read word), except the cycle before
       the ports open and the pending flags alone, which rest on reasoning.
       In the same testbench a wrong next value of one copy of each
       ``pag_tmr_loop`` register was voted out with the stream clean.
       ``make synth`` lists the registers that remain.
   * - RAD_HARD=0 parity cannot repair computed state
     - A parity flip in a count, pointer or state register of the RAD_HARD=0
       build is reported once, but the register keeps computing from its
       flipped value until ``rst_n`` (finding 19). A flipped active weight
       is contained (finding 21, ``weight_parity_bound_rh0``). This build is
       the lab build without triplication, so the requirement's upset bound
       is met by the RAD_HARD=1 product only. The flip is reported at once
       (TMR_CORRECTIONS, log, IRQ bit 1), and software recovers with
       ``rst_n``.
   * - Packer accumulator unprotected
     - The packer's fill count and accumulator in ``pag_bcode`` are pipeline
       registers. An upset there corrupts the stream until the next header;
       ``upset_unprotected`` saw at most three frames decoded wrong, within
       the refresh period plus one frame. A pending end-of-frame word also
       leaves with the last complete word held, so a fill count lowered by
       an upset no longer leaves it waiting for the next frame, and no hang
       remains (design review finding 45, ``upset_hang_recovery`` point
       11). A segment length that an upset raises above the segment field
       is cut to the field (finding 43). An upset that removes a frame end
       in the coder stages stalls the input until the watchdog restart,
       which retires the frame (findings 41 and 42, section 8.6).
   * - Refused coder FIFO record
     - The coder's FIFO pointers, credit count and admission timer compute
       each copy's next value from that copy's feedback voter, so a
       transient there reaches one copy (design review finding 37,
       microarchitecture section 3.3). A transient in the credit count's
       output voter, or a fault in the sequencer, can still issue a record
       that meets a full coder FIFO. The record is refused and handled as a
       coder FIFO error, and the decoded output is wrong for at most the
       refresh period plus one frame (interface section 11), so this is
       neither a corruption beyond the bound nor a hang. A refused frame end
       stalls the input until the watchdog restart, which is armed from
       reset. ``cf_timer_zero`` repeats the
       deposit of the finding into all three timer copies, and
       ``cf_credit_transient`` refuses a frame start, a frame end, a first
       and a last block. In both the FIFO held at most 8 records and at
       most two frames decoded wrong.
   * - Refused output-buffer word not counted
     - A word that the output buffer refuses, which only a transient on the
       packer's write count can cause, is neither counted nor logged,
       because no counter or log code of the register map describes it. The
       stream lacks the word until the receiver resynchronizes at the header
       that a later packet's offset names, within the refresh period plus
       one frame (``link_guard_count``), so it is not a corruption beyond
       the bound.
   * - Lost slice events after a refused queue write
     - A slice event refused by a full slice queue, which only a transient
       can cause, is lost. A lost present slice stalls the input until the
       watchdog restart, and a lost frame start leaves the frame without a
       header and, after reset, a restart or a ROI change, without its
       fresh and owed rows, so each row is wrong until its periodic refresh
       (interface section 11, design review finding 71). Both stay within
       the refresh period plus one frame and are recovered without
       software. No test strikes the queue count.
   * - Legal stall bound of the watchdog by derivation
     - The longest legal stall of 1,100 counted cycles, taken as a bound of
       1,200 (interface section 11.1), is derived from the specification and
       the microarchitecture, not proved. The derivation was corrected after
       ``probe_stall_flush_hold`` showed a term it had left out (design
       review R6). The most that any test measured is 684 counted cycles.
       A legal stall would have to be 54 times longer than the bound to
       reach the reset WDOG_LIMIT, so a spurious restart is not expected. A
       spurious restart would lose the frames in flight and recover on the
       next frame.
   * - Packetizer nets shared by the copies
     - The packetizer's read pointer, occupancy, generator and sequence
       number step per copy, and every packet start loads the read pointer
       and the occupancy from the packet's first buffer word as the write
       side counts it (design review finding 74). Some nets are still
       shared, and a transient on them corrupts the packet in flight only.
       The voted read enable drives only the buffer read and the word kind,
       so a spurious read changes no state or puts one payload word in place
       of the info word, and a missed read sends a zero word in place of one
       payload word (``link_guard_read``, at most two frames wrong). The
       word issue steps every copy together with the word stage, so a
       transient that drops it delays one word, and one that raises it
       inside a packet sends a word early or, with the word FIFO full,
       leaves the packet one word short, so the receiver drops it as lost.
       Raised while no packet is sent, it sends a lone sync word, which the
       receiver takes as a packet that fails its CRC, losing the packet
       after it as well. A transient on the pop or close, or on the voted
       state behind them, drops or truncates one packet or sends one
       packet's words again, and the next packet starts at its own first
       word. ``link_guard_read`` runs the
       read enable. The issue raised for one cycle while no packet was sent
       was run once in a scratch copy of that test: the sink reported the
       short packet, frames 0 and 1 were lost and every later frame decoded
       exactly. The other cases rest on reasoning, and none of them
       outlasts the next packet start.
   * - Latent-norm flag: what the recommended limits see
     - At the recommended limits of the default set (NORM_BLOCK_LIMIT 800,
       NORM_FRAME_LIMIT 16) a frame is flagged through the blocks that a
       Bragg peak enters or leaves. On the workload the beam-off and
       saturated frames and the frame after each are flagged and no other
       (``workload_200``). A frame that changes every block by a small
       amount, such as a saturated frame without peaks, is not flagged,
       although its S is several times that of an ordinary frame, and the
       frame after an anomalous frame is flagged as well. This is a limit of
       the measure that interface section 7.4 states, not a fault.
   * - Single-copy norm stages and upsets of the flag
     - The magnitude and norm stages of ``pag_mode_norm`` are single copies
       (microarchitecture section 8), so an upset there can change C, S or
       the flag of one frame, which changes no pixel. The upset campaign
       draws the triplicated statistics, limits and snapshot registers (603
       bits in five sites), but no test strikes the single-copy stages, and
       the model has no note for an upset in the flag path.
   * - Two exclusion cover bins from testbench trackers
     - The fresh-row and bank-in-error bins of ``cp_norm_exclusion`` are
       taken from trackers of the testbench (section 4), not from the
       design, so a frame whose slices are all missing can escape the
       fresh-row tracker. The exclusions themselves are checked frame by
       frame against the model by the ``norm_`` tests.
   * - Upset classes by bits
     - The campaign draws in proportion to bits, so 93 % of its upsets land in
       SRAM words and most register classes get one or two upsets each.
       It limits the campaign's reach, and the hang points and guard tests
       strike the single carriers directly.
   * - Coverage defects of Verilator 5.052
     - An ``if`` arm that ends in a ``return`` is never counted, so such
       arms are excluded by line in ``dv/coverage.vlt`` (section 9.2). With line coverage of the
       testbench, ``ingest_blockscan`` stopped on a null class handle that
       the run without coverage does not see, so ``dv/coverage.vlt`` leaves
       the testbench out of line coverage.
       They concern the coverage figures alone.

8. Upset Campaign
=================

The campaign injects 1,000 single upsets into triplicated and ECC-protected
state and compares the output of every run, word for word, with the run of
the same stimulus without an upset. The target is that at least 990 of them
change no output bit. It also injects 40 upsets into the four weight slice
registers, which carry parity instead, and checks each of those against the
model (section 8.7).

8.1 Injection
-------------

An injector module is bound into every ``pag_tmr_reg``, ``pag_rst_sync``,
``pag_ram_sp`` and ``pag_ram_tp`` instance of the RAD_HARD build
(``dv/tb/tb_upset_binds.sv``). The injectors are compiled only into the
testbench of the upset tests, which define ``PAG_UPSET_INJECTORS``. At time zero it enters its path, width and depth
in a table of the testbench, and it inverts one bit when the test names it. A
register upset inverts one bit of one copy, or of one reset synchronizer
chain, one time unit after a clock edge. The design rewrites the copy at the
next edge. An SRAM upset inverts one bit of a word that the run has already
written, because a word never written holds nothing of the run. Every RAM is
cleared to zero while reset is held, so that no run reads what an earlier run
left behind.

Every run starts with the same reset and the same register writes, sends the
same frames and sees the same backpressure. The settings are listed in the
following table.

=================== ===========================================================
Setting             Value
=================== ===========================================================
ROI                 32 x 32 pixels
Frames              3 beamline frames from the test seed
Flush timeout       64 cycles
Link ready          in 80 % of cycles, drawn from the seed and the cycle number
Upset cycle         uniform between the first input beat and the last packet
                    word of the run without an upset
Run length          that of the run without an upset, which ends once the
                    link has been quiet for 264 cycles
Compared            every accepted output word with its last flag, idle fill
                    included
=================== ===========================================================

Two runs check the comparison before the upsets. A second run without an
upset must match the first, and a run that upsets two copies of one bit of
the packet sequence number must differ from it. The run without an upset is
also decoded and checked by the model.

8.2 Classes
-----------

Upsets are drawn over the classes in proportion to their bits, with at least
one for every class, by largest remainder, and every bit of a class is equally
likely. The testbench counts the bits of the elaborated design, so the draw
follows the build. A register copy counts its width three times and an SRAM
its depth times its width. The classes of the full build (LATENT=1,
RAD_HARD=1) at seed 1 are listed in the following table.

========================== ==================================== ========= ======
Class                      Registers or RAM                     Bits      Upsets
========================== ==================================== ========= ======
weight copies              both weight banks of ``pag_wstore``  50,442    55
configuration copies       the rest of ``pag_wstore``           792       1
sequencer state            ``pag_seq`` state and descriptors    2,592     2
parser state               ``pag_ingest`` parser and row        330       1
packer state               ``pag_bcode`` walker, packer and     1,041     1
                           coder FIFO record headers
packetizer state           ``pag_link`` packetizer and          396       1
                           header offsets
credit counts              coder credit, link occupancy and     288       1
                           space, rate level, column flags
FIFO and buffer pointers   input queue, coder FIFO, output      189       1
                           buffer, offset ring, mode ring
poison map                 ``pag_refstore``                     3,072     3
owed and fresh row bits    ``pag_seq`` state                    192       1
reset synchronizer chains  ``pag_rst_sync``                     6         1
line-buffer words          ``pag_blockscan``                    45,056    49
reference words            ``pag_refstore``                     720,896   789
coder-FIFO words           ``pag_bcode``                        6,144     6
output-buffer words        ``pag_link``                         79,872    87
monitor state              ``pag_mon``                          138       1
Total                                                           911,446   1,000
========================== ==================================== ========= ======

The weight copies feed only the MAC arrays, which compute the latents of
every block of the full build, so they are in use there alone. The table is
that of release 1.0, with single-layer banks of 260 words and a coder FIFO of
64 words. Each bank now holds 652 words, 20,812 bits, so the weight copies
hold at least 2 x 3 x 20,812 = 124,872 bits, which the test checks before the
draw, and the coder FIFO holds 128 words, 12,288 bits. The new figures are
given once the campaign has run on the new RTL.

8.3 Shares
----------

The 1,000 upsets are drawn once from the seed and mixed, and four tests run a
quarter each, as the following table gives. A share fails when more of its
upsets change the output than its part of the 10 allowed, rounded down, so
the four pass together only if the campaign meets its target.

================== ========== =================================
Test               Upsets     Upsets allowed to change output
================== ========== =================================
upset_campaign_0   0 to 249   2
upset_campaign_1   250 to 499 2
upset_campaign_2   500 to 749 2
upset_campaign_3   750 to 999 2
================== ========== =================================

Every upset that changes the output is printed with its register or word, bit
and cycle, and with the first word that differs.

8.4 Unprotected Registers
-------------------------

The test ``upset_unprotected`` checks the third invariant of the requirements
on registers without protection. Each of its 50 runs sends 12 frames of
32 x 32 pixels, so the refresh period is four frames, and inverts one bit of a
pipeline or datapath register of ``pag_mode`` or ``pag_bcode``, or an
output register of ``pag_enc`` or ``pag_dec`` (latent pair, block result,
reconstructed line), in the three frames after the first. The bit is drawn
uniformly over 46 registers on the full build (43 on the LATENT=0 build).
Registers inside the MAC arrays are not named, so that the list does not
depend on their structure. The model decodes every frame, with no reset and no register write
after the upset. A frame is wrong when the model reports a mismatch in it or
never decodes it. The run passes when the wrong frames span at most the
refresh period plus one frame and the last two frames are right. It fails
as a hang when the source has not sent every frame within 40,000 cycles. The
checkers bound into the four struck units state fault-free behaviour and are
switched off in this test. Verilator ignores the scope of
``$assertoff``, so there every checker is off.

The test ``upset_unprotected_latent`` strikes the single-copy state of the
block in flight that ``upset_unprotected`` leaves out (design review R3 and
R4). It runs on the full build from the same testbench image, judges each
run in the same way and switches off the same checkers. A valid bit of the
line ring has one copy and steers the reference write-back, so the checker
of ``pag_refstore`` is switched off as well from the first run that strikes
the ring to the end of the test. In those runs the testbench counts, from
that checker's admission history and bank enables, the write-back lines
that leave their slot and the cycles with a read and a write in one bank,
and the test reports how many strikes caused either. Its 12 frames of
32 x 32 pixels are flat, at container levels 40, 47, 54 and 47 in turn, so
every block after the first frame steps by 7 indices, which the default set
codes exactly as LATENT, and only the refresh row is coded INTRA. The test
fails when fewer than half the blocks of its runs are
LATENT. Four upsets go to each class of the following table, each to a bit
drawn uniformly over the class, in the three frames after the second, because
the core is still coding the first frame well after the second header. The
bit is inverted one time unit after an edge at which its register holds a
value of a block that a later stage still reads, so no upset falls on a free
register.

========================== =============================================== =====
Class                      Registers                                       Bits
========================== =============================================== =====
stream copy of the latents ``latent_p2``, ``latent_g`` and ``latent_l2``   384
                           of ``pag_dec``
decoder accumulators       ``acc_p2``                                      640
decoder hidden values      ``hidden_g``                                    256
decoder shift copies       ``shift_p2``, ``shift_l2`` and ``shift_l3``     136
decoder request fields     ``request_valid_q``, ``request_line_q`` and     5
                           ``request_bank_q``
decoder held lines         the 26 stages of the held-line delay            4,342
                           (167 bits each)
mode line ring entries     the 35 entries of ``pag_mode_ring`` (166 bits   5,810
                           each)
mode line ring valid bits  the valid bit of each entry                     35
========================== =============================================== =====

The entries and valid bits of the line ring are single flip-flops. Only the
ring pointer is triplicated, although microarchitecture section 4 lists the
ring as triplicated. A flat step makes only hidden units 0 and 16 non-zero,
so a flip in the accumulator, hidden value or shift of another unit changes
the residual only when it makes that unit non-zero. The level and the two
lines of a ring entry are used only in a block that is not LATENT, while its
line index and valid bit steer the coder push and reference write of every
block.

8.5 Results
-----------

The results at seed 1 on the team's simulator, in the clean-clone two-core
run of release 1.0, are listed in the following table. That campaign also
drew from the copies of every ``pag_tmr_loop`` register.

======================== ============================================== =========
Test                     Result on the full build                       Run time
======================== ============================================== =========
upset_campaign_0         250 of 250 changed no output bit               166 s
upset_campaign_1         250 of 250 changed no output bit               115 s
upset_campaign_2         250 of 250 changed no output bit               135 s
upset_campaign_3         250 of 250 changed no output bit               115 s
upset_unprotected        46 runs left every frame right, 4 recovered    72 s
                         within five frames, none failed
upset_unprotected_latent 32 runs, 11 left every frame right, 21          97 s
                         recovered within two frames, none failed
======================== ============================================== =========

The row of ``upset_unprotected_latent`` comes from the hidden-layer tree,
on an eight-core machine shared with other jobs, where its run time ranged
from 97 to 165 s with the load. Its CPU time there was 66 to 75 % of that of
``upset_unprotected`` in the same conditions, which puts it near 50 s in the
two-core run of the table. Its results by class are listed in the following
table. A run counts under "Reference" when the model
found the on-chip reference different from its own decoded picture, and
"Span" is the longest run of wrong frames.

========================== ===== ========= ========= ====
Class                      Right Recovered Reference Span
========================== ===== ========= ========= ====
stream copy of the latents 1     3         2         2
decoder accumulators       1     3         0         1
decoder hidden values      1     3         0         1
decoder shift copies       4     0         0         0
decoder request fields     1     3         0         1
decoder held lines         0     4         0         1
mode line ring entries     3     1         0         1
mode line ring valid bits  0     4         4         2
========================== ===== ========= ========= ====

No run hung or failed. In 13 of the 15 recovered runs without a reference
difference, the flip failed the block's bound check, so the block was coded
INTRA where the model codes it LATENT, and the receiver decodes it exactly.
In the other two, the flip changed a coded latent by too little to change a
pixel, or an INTRA value and its reconstruction alike, so the reference
stayed equal to the receiver's copy. The model counts these frames wrong
because the stream differs from its own coding. In the six runs with a
reference difference, a flipped latent of the stream copy or a flipped valid
bit of the ring, which adds or drops one line of the write-back pass, left
eight to 64 pixels of one block wrong until the refresh of its row. With the refresh
removed from a scratch copy of the RTL and of the model, the same seed left
six runs wrong to the end of the run (three of the stream copy of the
latents and three of the ring valid bits), and the test failed.

The campaign is 1,000 of 1,000 upsets with no output bit changed, on the full
build and on the LATENT=0 build alike. On the LATENT=0 build, 38 unprotected
runs left every frame right and 12 recovered within five frames. The LATENT=0
figures were taken before the frame-start drain of section 8.3 of the
specification and were not run again. The longest
span of wrong frames is three on the full build and four on the LATENT=0
build. In both it came from a corrupted slice, after which the receiver
dropped the rest of the packet and resumed at the next one.

In CI the campaign runs on the team's simulator only. Its tests need a
testbench image of their own with the injectors, which would be the fifth
top-level image of the Verilator build and cost about 12 CPU minutes, a tenth
of a CI run, while every shipped build keeps all its top-level tests on both
simulators. The campaign compares each run with the run of the same stimulus
without an upset, so its verdict does not rest on either simulator's
reference, and the Verilator runs below agreed with the team's simulator.
``make run-upset_campaign_0.verilator`` still builds and runs a share on
Verilator.

Verilator draws the same upsets as the team's simulator, because the draw
uses a generator of its own and the sites in path order. It ran both builds
before the coder FIFO record headers were triplicated, and gave the same
results as the team's simulator there, in 31 to 39 s a share and 17 to 20 s
for ``upset_unprotected``. On the hidden-layer tree, ``upset_unprotected``
and ``upset_unprotected_latent`` printed the same results on Verilator as on
the team's simulator, run for run. The image with the injectors is compiled
without optimization, like the reduced builds' images, and on the
shared machine, at a load of about 30 on eight cores, it took 703 s to build
and the two tests 808 s and 417 s to run. ``upset_unprotected`` came within
92 s of its time-out of 900 s there.

8.6 Hang Points
---------------

The test ``upset_hang_recovery`` strikes the single carriers of a frame's
retirement and of a line-buffer release, where the campaign and
``upset_unprotected`` never draw. It is one test on the full build that runs
the twelve points below one after the other, each after ``rst_n``, and
``+hang_point=N`` runs point N alone. Each run sets WDOG_LIMIT to 2,000 and
CTRL.WDOG_RESTART_EN, sends 16 beamline frames of 32 x 32 pixels with the
link ready, and strikes once two headers have been accepted, at the moment
the event passes the struck register. The run fails when the input is still
stalled after 60,000 cycles. The points are listed in the following table.

===== ======================================= ================= ===========
Point Strike                                  Moment            Restart
===== ======================================= ================= ===========
0     kind of a queued frame end set to frame first queued end  expected
      start, in all three copies
1     the same kind set to 3, in all copies   first queued end  expected
2     the same as point 0 in one copy         first queued end  none
3     frame-done pulse cleared in one copy    pulse high        none
4     line-buffer half of the read slot       last block of a   expected
      inverted                                slice, line 3
5     kind bit 0 of the sequencer's record    end record        expected
      register, turning the end into a
      missing slice
6     frame-end flag of the coder's last      end segment at    expected
      stage cleared, link held for 3,000      the packer
      cycles from the second header
7     length of the held end segment          end segment at    software
      cleared (32 to 0), link held, then      the packer, no
      COMMAND.RESTART                         header after it
8     the same, with the core held until the  the same          watchdog
      watchdog restarts
9     tag bit 0 of the end segment            end segment at    expected
                                              the packer
10    the walker's end beat turned into a     end beat          expected
      frame header
11    top bit of the packer's fill count      end word          software
      cleared, then COMMAND.RESTART           pending, no
                                              header after it
===== ======================================= ================= ===========

Points 0 and 1 model the loss of a queued frame end that a voter cannot
mask, as a parity flip of the RAD_HARD=0 build leaves it. A point passes
when RESTARTS equals the expected count and the watchdog expiries, and every
frame from the first header after the restart on is decoded and right. A
point without a restart must leave every frame right. Frame numbers come
from the model's error text and from the header on ``s_axis``.

The results at seed 1 on the team's simulator
(``make run-upset_hang_recovery.poppy``) are listed in the following table,
for the RTL before and after the retirement sweep and the triplicated queue
entries and done pulse (points 0 to 6), and before and after the padded
frame-end segment of design review finding 40 (points 7 to 11). Points 7,
8 and 11 pause the source after six frames, so that no header follows the
struck end before the restart. Before, the test was run with the queue and done
strikes aimed at the single flops of that RTL, so points 0 and 2 are the same
strike there.

===== ================================= =======================================
Point Before                            After
===== ================================= =======================================
0     input stalled, 4 of 16 headers    1 restart, frames 0 to 3 wrong or lost,
      accepted, 1 restart               4 to 15 right
1     1 restart, frame 1 lost           1 restart, frames 0 to 3 wrong or lost
2     input stalled, 4 headers, 1       no restart, every frame right
      restart
3     input stalled, 4 headers, 1       no restart, every frame right
      restart
4     1 restart, frame 0 wrong          1 restart, frame 0 wrong
5     input stalled, 4 headers, 1       1 restart, frames 0 to 3 wrong or lost
      restart
6     input stalled, 4 headers, 1       1 restart, every frame right
      restart
7     input stalled after 60,000        1 restart, every frame right
      cycles, 5 restarts
8     input stalled after 60,000        1 restart, 1 expiry, frame 6 lost
      cycles, 4 restarts                (discarded by the restart)
9     not run                           1 restart, every frame right
10    not run                           1 restart, frames 0 to 3 lost
11    input stalled after 60,000        1 restart, frames 5 to 9 lost, 10 to
      cycles, 5 restarts                15 right
===== ================================= =======================================

The test takes 35 to 52 s on the team's simulator, compilation included,
and ``make test`` runs it on Verilator as well. The span of wrong or lost
frames is at most five, within the refresh period plus one frame. In point
11 the receiver loses its place until the next packet, which at 32 x 32
holds several frames.

8.7 Weight Slice Registers
--------------------------

The run without an upset records every block admission and the mode of every
block. A slice upset names one register, drawn in proportion to its bits,
one line or latent pair and one bit, and one admitted block, drawn for every
other upset from the blocks coded LATENT, when there are any, and for the
rest from every block. It inverts the bit one time unit
after the edge at which the register loaded that block's slice, which is the
only cycle in which the slice is read. The model is told of the block and
checks the run. The upset passes when the flip was made, the model finds no
mismatch in the stream or the reference, decodes all three frames and meets
the vetoed block, SLICE_PARITY reads 1, and the log holds one entry with code
0x0E, the block's row and column and the side bit of the register. Each share
runs its part of the 40, ten each, after its 250 upsets. No slice upset may
fail.

9. Code Coverage
================

9.1 Method
----------

``make coverage`` merges the line and branch coverage of the RTL under
``rtl/`` over every Verilator run of ``make test``, so the unit tests and the
top-level tests of the four shipped builds add to one count per point.
The images are built with the coverage options in ``VL_COVERAGE_FLAGS`` and
the exclusions of ``dv/coverage.vlt``, and each run leaves its counts in
``build/tests/<test>.coverage.dat``. No second set of images is built. The
common cells of ``rtl/common`` are counted in the images of their own unit
tests only (``dv/coverage_top.vlt`` leaves them out of every other image). On
the data of a clean CI run, leaving them out changed no line or branch figure
of the merge, and it cut the CPU time of the ``wstore`` image by a third.

The figures are those that the standard tools print. The target runs the
following commands, with their output in ``build/coverage``:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Command
     - Result
   * - ``verilator_coverage --write``
     - the merge of every run (``merged.dat``)
   * - ``verilator_coverage --filter-type line --write-info``
     - lcov data of the line points (``line.info``)
   * - ``verilator_coverage --filter-type branch --write-info``
     - lcov data of the branch points (``branch.info``)
   * - ``lcov --add-tracefile``
     - the union of both (``lines.info``)
   * - ``lcov --summary --include 'rtl/UNIT/*'``
     - lines of each unit from ``lines.info`` and branches from
       ``branch.info``, and the same for all of ``rtl/`` (``figures.txt``)
   * - ``verilator_coverage --annotate --annotate-points --annotate-all``
     - every source with the count of each of its points (``annotated/``),
       from which the cover points are read (section 4)

lcov counts a line as hit when any point that covers it, in any instance and
any run, was hit. A line is covered by a line point (a block of procedural
statements) or a branch point (an arm of an ``if``, ``case`` or conditional
operator, the empty ``else`` of an ``if`` included), over the lines of its
block. Continuous assignments have no line point and count only through the
arms of their conditional operators. Branches are the branch points as
verilator_coverage exports them to lcov: each branch point of each instance
counts once on every source line that two or more branch points cover. An arm
that spans several lines or lies in several instances therefore counts more
than once, and a line that a single branch point covers, such as a ``case``
item of a unit instantiated once, carries no branch. Before this target used
the tools' output, lines were counted from the line points alone and each arm
once over all instances, so the figures of the two methods differ.

The target fails when a data file is missing, empty or holds a line other
than the format's header and point records (verilator_coverage reads such a
file without a word), when verilator_coverage or lcov refuse the data, when
an exclusion's line range does not lie inside its file or does not start on
a line of code, when the lines or branches of any unit or of ``rtl/`` in
total fall under 90 %, and when no cover point named ``cp_*`` is found or a
legal bin of one was never hit. A unit without data fails as well.
``make coverage-report`` reads the data that is there without running the
tests, and ``COVERAGE_TESTS`` names the runs it reads.

9.2 Exclusions
--------------

Exclusions are ``coverage_off`` lines in ``dv/coverage.vlt``, each with its
reason in a comment, and ``dv/coverage_top.vlt`` includes them. Verilator
applies them when it builds an image, so a changed exclusion takes effect
only in images built after the change. They fall in three groups:

- Constant functions that run only while parameters are worked out (SECDED
  matrices, SRAM macro choice, correctable syndromes), which the simulator
  counts as never executed.
- Default arms of ``case`` statements on 2-bit kinds with three values
  (``pag_seq`` event kind, ``pag_link_pack`` word kind, ``pag_ingest_parse``
  beat kind and parse state).
- ``if`` arms that end in a ``return``, which Verilator 5.052 never counts
  although the enclosing block counts more entries than the other arms
  (``pag_mode`` bound, ``pag_mon_log`` request tree, hidden clamps and
  saturation in ``pag_enc`` and ``pag_dec``, compander segments in
  ``pag_blockscan``). Cover point ``cp_hidden_clamp`` shows the hidden
  clamps at 0 and 255 taken in both units.

An exclusion covers whole lines, so on the lines of ``pag_mode`` and
``pag_mon_log`` the empty ``else`` of the ``if`` is left out with the arm
that ends in a return.

9.3 Results
-----------

The following table gives the figures that ``make coverage`` printed for
this tree, merged from the Verilator runs of ``make test`` on eight cores
(the unit runs and the top-level runs of the four builds), after the
exclusions. The target passed, and every cover point of section 4 was hit
with every legal bin (23 of 23).

========== ================ ========= ================ =========
Unit       Lines            %         Branches         %
========== ================ ========= ================ =========
bcode      342 of 343       99.7      522 of 528       98.9
blockscan  96 of 96         100.0     174 of 174       100.0
common     74 of 74         100.0     91 of 91         100.0
dec        186 of 186       100.0     348 of 348       100.0
enc        157 of 157       100.0     248 of 248       100.0
ingest     298 of 298       100.0     458 of 462       99.1
link       220 of 221       99.5      341 of 348       98.0
mode       554 of 554       100.0     1,361 of 1,376   98.9
mon        164 of 164       100.0     221 of 221       100.0
refstore   120 of 120       100.0     228 of 228       100.0
seq        162 of 162       100.0     303 of 303       100.0
wstore     242 of 242       100.0     319 of 326       97.9
total      2,615 of 2,617   99.9      4,614 of 4,653   99.2
========== ================ ========= ================ =========

The lines and branches left are guards that only an upset or a transient
reaches on the Verilator images (the cut of an over-long segment length in
the packer, the refusal and empty-read guards of the output buffer and
packet ring, a default arm of the packetizer, the out-of-range arm of the
weight CRC read), since the deposit and strike tests run on the team's
simulator. The figures of the unit tests alone were taken on release 1.0 and
were not taken again.

9.4 Cost
--------

The cost of the coverage options was measured on the loaded machine with
and without ``VL_COVERAGE_FLAGS``, in CPU time of the build and the run
together. The following table gives the figures.

====================== ================================= =========== ===========
Image                  Flags                             Without     With
====================== ================================= =========== ===========
``mode`` and ``link``  testbench counted as well         92 s        125 s
``bcode``              testbench counted as well         103 s       115 s
``bcode`` run only     testbench counted as well         3.1 s       4.0 s
``ingest_blockscan``   as shipped (``dv/coverage.vlt``)  73 s        90 s
``ingest_blockscan``   as shipped, run only              0.7 s       0.6 s
====================== ================================= =========== ===========

The generated C++ of the top-level testbench grows from 39.9 MB to 54.2 MB
(36 %) with the testbench counted as well. On the loaded machine its first
C++ build ran out of memory after 733 s of CPU at a peak of 5.5 GB, and the
second reached the 40-minute build limit. The build without coverage was
stopped unfinished after 37 minutes to free the machine, so the cost at the
top level was not measured. From the unit figures, about a third more CPU
time should be planned for the Verilator builds and runs.

10. Simulators in CI
====================

``.ci/run`` must finish within 60 minutes on two cores. Every test runs on
at least one simulator, and every shipped build runs its smoke test and most
of its other top-level tests on both. The tests that run on the team's
simulator only are listed in the following table with the reason. The run
times are those of the last clean CI run of the earlier test list on two
cores.

============================== =================================================
Test                           Reason
============================== =================================================
upset_campaign_0 to _3,        The injectors need a testbench image of their
upset_unprotected,             own, a fifth top-level image (section 8.5). Each
upset_unprotected_latent       run is compared with the run of the same
                               stimulus without an upset on the same
                               simulator.
smoke_voters,                  The voter checker triples the run time and
smoke_rh0_voters,              needs an image of its own (section 6). Unit test
reset_mid_frame_voters,        ``common_tmr`` binds it on both simulators.
latent_swap_upset_voters
workload_200                   It ran 750 s on Verilator, the longest job of
                               the run and the last to end, against 91 s on
                               the team's simulator. The workload figures
                               come from this full run. Verilator runs the
                               first 20 frames of the same stimulus
                               (``workload_20``), and the merged line, branch
                               and cover-point coverage of that CI run was
                               the same without it.
workload_20_lite               The LATENT=0 image is compiled without
                               optimization, on which these 20 frames ran
                               217 s on Verilator against 29 s on the team's
                               simulator. The other four top-level tests of
                               that build run on both, and the coverage was
                               the same without it.
the 84 probe tests             They check registers, alarms, the log and the
(``probe_*``)                  stream at the block's ports, which the team's
                               simulator checks in full. The line and branch
                               coverage that ``make coverage`` requires is
                               reached by the unit tests alone (section 9.3),
                               and no cover point lists a probe test. Each
                               build keeps its other top-level tests on both
                               simulators: 74 of the full build, 16 of
                               RAD_HARD=0, 7 of LATENT=0 and 8 of both.
wdog_reset_recovery,           Each runs past the reset WDOG_LIMIT of 65,536
wdog_reset_pausing_link,       cycles at full ROI, in 99 s or less on the
wdog_reset_link_held,          team's simulator. The watchdog's count, hold
wdog_reset_noise_link          and restart are covered on both simulators by
                               unit test ``mon`` and the top-level
                               ``watchdog_*`` tests.
link_guard_count               The strike deposits on register copies,
                               which only the team's simulator does in this
                               testbench.
link_guard_read                The strike forces a net inside the packetizer
                               and deposits on the link checker, which only
                               the team's simulator does in this testbench.
============================== =================================================


Verilator copies a task or function into every place that calls it, unless
it is marked to stay out of line. The testbench marks its helpers that the
tests call many times (register access, checks, counter and log checks,
frame builders, weight-set helpers), so that each is compiled once. Tasks
that drive the design's ports or reset, force a signal or deposit into the
design stay inline, with every task that calls one of them, because a task
out of line that forced a signal did not compile. A task out of line that
reads or writes variables outside itself draws Verilator's IMPURE warning,
which is switched off in the four testbench files that hold such tasks.
Verilator may then schedule the task's access to those variables a little
differently, and every top-level test passed on both simulators with them.
The team's simulator reads the same source, and the marks are comments to
it.

The two-core time was brought under the 60 minutes aimed at. Verilator had
copied each testbench task and function into every place that called it
(11,442 copies of one failure report and 3,027 of the bus transfer in the
product build's image), which made the top-level images 100.7 MB (product
build) and 148 MB (LATENT=0) of C++ and took 6 to 8 GB to build. With the
helpers out of line the images are 17 to 35 MB, Verilator's own step takes
53 s against 172 s, and a build peaks under 0.5 GB. The unit images are
compiled as one C++ file each (401 against 922 CPU seconds for the 22
smaller ones) and take no build slot, tests that differ only in seed share
an image, the mutant runner takes the design's verdict of each test from
``make test`` instead of running it again, and the longest builds and runs
start first. A clean-clone run of the hidden-layer tree on two cores (``taskset -c
0,1``, empty ``HOME``) passed every target in 3,537 s (59.0 minutes), with
318 test runs, while equivalence checks ran on the other six cores. An
earlier run of the same changes, before this tree's last RTL and test
fixes, took 3,850 s (64.2 minutes) with layout, synthesis and tests on the
other six cores, and the tree before them took 6,025 s (100.4 minutes).
The latent-norm tree, with 346 test runs and 45 mutant rows, passed every
target on two cores in 1,930 s (32.2 minutes), while a six-core run of the
same tree (``taskset -c 2-7``, 718 s) and a layout shared the other cores.
The tree at commit 7b1364a, with 354 test runs, took 4,007 s (66.8 minutes)
while synthesis and the equivalence jobs ran on the other six cores. This
tree, with 368 test runs and 44 mutant rows, passed every target on two
cores in 2,057 s (34.3 minutes) with the other six cores idle.
