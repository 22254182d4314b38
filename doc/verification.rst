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
``pag_ingest`` with ``pag_blockscan``, ``pag_enc`` with ``pag_dec``, and the
shared pieces in ``rtl/common``. The bench of ``pag_enc`` and ``pag_dec``
takes its expected values from the reference model's LATENT arithmetic.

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
mode_latent            yes         step 5 against a model of the decoder result:
                                   LATENT bits equal to, one below and one above
                                   each winner, invalid results, forced, SKIP and
                                   abort blocks, write-back and coder lines
latent                 no          ``pag_enc`` with ``pag_dec`` against the model:
                                   random and extreme residuals and weights,
                                   saturation, every shift, rounding at halves,
                                   clamp at 0 and 767, every bound met and missed
                                   by one, both banks, reset under traffic
bcode                  yes         every mode, runs, headers, padding, link space,
                                   throughput, upsets, stream read back by an
                                   independent reader, extreme latents, coder
                                   FIFO errors with clamped values, upsets in
                                   queued record headers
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
upset_campaign_0 to _3         1,000 single upsets in four shares of 250,
                               section 8
upset_unprotected              50 upsets in unprotected pipeline registers,
                               section 8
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
reaches a voter's output, and with one copy's feedback voter cut free the
output and the other two copies still hold or take the written value
(unbounded, at a width of 4). ``make synth``
checks that every triplicated bit is three flip-flops in the netlist, each
behind a feedback voter of its own, and lists the registers written in every
cycle, which have no feedback path.

The synthesized netlist of the full build is checked two ways, outside CI.
``make eqcheck`` proves it equal to the RTL by the equivalence checker in jobs
of one kept unit each (``pag_ingest`` with ``pag_blockscan`` and ``pag_wstore``
with ``pag_mon`` in one job each), and
checks that the top of the netlist, which holds only buffers, inverters and
ties, connects every unit port bit to the signal that the RTL top connects.
Where synthesis took a tie or an equal signal of the producing unit instead,
that unit's proof compares the two. ``make netlist-sim`` runs
``smoke_backpressure`` on the netlist with the kit's cell models and the SRAM
macros' models, from unknown state, and compares the stream with the
reference model. The define ``PAG_NETLIST`` leaves out the bound checkers,
the upset injectors and the probes of design internals, among them the
on-chip reference snapshot, so the netlist run checks the stream, the
registers and the ports only. ``tools/README.rst`` describes both.
In the last run the netlist test passed (1,846 cycles, no unknown control
output), the wiring check passed, and 7 of the 10 jobs proved their units
equal. The other three are listed in section 7.

``make mutants`` applies each row of ``dv/mutants/table.csv`` to a copy of
``rtl/`` and runs the test named in the row, which must fail. Every row is a
deliberate bug, planted only to test the tests. A mutant that no test can
tell from the design is proved equivalent to it with eqy at the unit's ports,
from the state that reset leaves, or is waived with a reason. At most two rows
may be waived. The rows that are proved or waived are listed in the following
table.

====== ================================= ========================== ===============================================
Row    Change                            Outcome                    Reason
====== ================================= ========================== ===============================================
m034   ``pag_enc`` resets ``bank_s3``    equivalent                 The register is loaded with every
       to 1                              (``mutant_m034.eqy``)      ``valid_s2`` and read only under ``valid_s3``,
                                                                    so its reset value never reaches a port.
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
====== ================================= ========================== ===============================================

6. Not Yet Run
==============

The following parts of the sign-off flow are not run in this release: line
and branch coverage, place and route (``make pnr``) with its netlist test,
the netlist upset run, and equivalence checking of a routed netlist. ``make
synth``, ``make eqcheck`` and ``make netlist-sim`` are run outside CI, on the
synthesized netlist of the full build only. The netlist test is one test at a
32 x 32 ROI. The concurrent assertions
of the bound checkers are switched off during ``upset_unprotected``, on
Verilator for the whole design.

7. Known Issues
===============

Each known issue is listed with its reason in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Synthesis margin under 1 ns
     - ``make synth`` meets 64 MHz at the slow corner on every build, but not
       with 1 ns to spare on every path. In the full build the estimate after
       repair leaves 0.38 ns on the reference read paths against their budget
       of the period less 1 ns, and with ideal clocks before repair the
       reference SRAM to SECDED flag path misses by 0.74 ns. In the
       RAD_HARD=0 lite build the estimate after repair leaves 0.01 ns on the
       path from the packer's write limit into the coder's word stage, where
       ideal clocks give 1.62 ns. The figures move by a few tenths of a
       nanosecond from run to run. The README gives the figures of each
       build. Place and route has not been run.
   * - Missing slices only at the end of a frame
     - Rows are counted by arrival, so a source can only leave slices
       missing at the end of a frame. A slice missing in the middle of the
       frame is not reachable and not tested.
   * - One voter reaches all copies in a loaded cycle
     - A triplicated register loads all three copies from logic fed by its
       single output voter whenever its enable is high. In the full build 17
       registers (342 bits, among them the sequencer state and phase, the
       watchdog count, the coder credit and the link's quiet count) are
       written in every cycle, so a transient in that voter can reach all
       copies (design review finding 20). ``make synth`` lists them.
   * - RAD_HARD=0 parity cannot repair computed state
     - A parity flip in a count, pointer or state register of the RAD_HARD=0
       build is reported once, but the register keeps computing from its
       flipped value until ``rst_n`` (finding 19). A flipped active weight
       makes LATENT blocks decode differently from the receiver until
       software swaps in a rewritten set (finding 21).
   * - Coder FIFO refresh one frame late on small ROIs
     - With fewer than seven block rows, the refresh owed for an uncorrectable
       coder FIFO word can come one frame later than the next frame (section
       8.3). The model expects the next frame, so no test runs it on such an
       ROI. No coder FIFO error in a LATENT block is injected at the top level.
   * - Packer accumulator unprotected
     - The packer's fill count and accumulator in ``pag_bcode`` are pipeline
       registers. An upset there corrupts the stream until the next header;
       ``upset_unprotected`` saw at most three frames decoded wrong.
   * - Restart just after an end record not run
     - The case of design review finding 17 is specified but not run as a
       directed test.
   * - Checkers sample reset before its release
     - Most bound checkers disable their properties with ``!rst_n`` as seen
       after the release edge. At the top level every unit shares one
       synchronized reset, so no property can fire falsely, but a unit bench
       that offers traffic in the last reset cycle can see false failures.
       The LATENT checkers use a reset flop that clears one edge later.
   * - Upset classes by bits
     - The campaign draws in proportion to bits, so 93 % of its upsets land in
       SRAM words and most register classes get one or two upsets each.
   * - Synthesized netlist not proved equal in whole
     - ``make eqcheck`` proved ``pag_rst_sync``, ``pag_ingest`` with
       ``pag_blockscan``, ``pag_seq``, ``pag_refstore``, ``pag_mode``,
       ``pag_bcode`` and ``pag_link`` equal to the RTL. ``pag_wstore`` with
       ``pag_mon`` differed on ``pslverr`` where a unit reset ended at a clock
       edge, which the synchronized reset rules out. With that case excluded
       it differed on the monitor's read data after 20 clocks, with the
       inputs from the other units free. Whether those units rule the input
       sequence out is not known. ``pag_enc`` and ``pag_dec`` gave no
       answer within 3,600 s each.
   * - Mutant proof time
     - The equivalence proof of mutant m036 takes about 20 minutes on two
       cores, a large share of ``make mutants``.

8. Upset Campaign
=================

The campaign injects 1,000 single upsets into triplicated and ECC-protected
state and compares the output of every run, word for word, with the run of
the same stimulus without an upset. The target is that at least 990 of them
change no output bit.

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
sequencer state            ``pag_seq`` state and descriptors    2,589     2
parser state               ``pag_ingest`` parser and row        330       1
packer state               ``pag_bcode`` walker, packer and     1,032     1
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
monitor state              ``pag_mon``                          135       1
Total                                                           911,431   1,000
========================== ==================================== ========= ======

The weight copies feed only the MAC arrays, which compute the latents of
every block of the full build, so they are in use there alone.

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
pipeline or datapath register of ``pag_mode``, ``pag_bcode``, ``pag_enc`` or
``pag_dec`` in the three frames after the first. The bit is drawn uniformly
over 63 registers of 7,451 bits on the full build (49 registers of 3,183 bits
on the LATENT=0 build). The model decodes every frame, with no reset and no register write
after the upset. A frame is wrong when the model reports a mismatch in it or
never decodes it. The run passes when the wrong frames span at most the
refresh period plus one frame and the last two frames are right. The
checkers bound into the four struck units state fault-free behaviour and are
switched off in this test. Verilator ignores the scope of
``$assertoff``, so there every checker is off.

8.5 Results
-----------

The results at seed 1 on the team's simulator are listed in the following
table. The run times were taken on a shared and loaded machine.

================== ============================================== =========
Test               Result on the full build                       Run time
================== ============================================== =========
upset_campaign_0   250 of 250 changed no output bit               89 s
upset_campaign_1   250 of 250 changed no output bit               91 s
upset_campaign_2   250 of 250 changed no output bit               83 s
upset_campaign_3   250 of 250 changed no output bit               80 s
upset_unprotected  42 runs left every frame right, 8 recovered    27 s
                   within five frames, none failed
================== ============================================== =========

The campaign is 1,000 of 1,000 upsets with no output bit changed, on the full
build and on the LATENT=0 build alike. On the LATENT=0 build, 38 unprotected
runs left every frame right and 12 recovered within five frames. The longest
span of wrong frames is three on the full build and four on the LATENT=0
build. In both it came from a corrupted slice, after which the receiver
dropped the rest of the packet and resumed at the next one.

Verilator draws the same upsets as the team's simulator, because the draw
uses a generator of its own and the sites in path order. It ran both builds
before the coder FIFO record headers were triplicated, and gave the same
results as the team's simulator there, in 31 to 39 s a share and 17 to 20 s
for ``upset_unprotected``.
