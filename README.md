# Pagosa-AE

Pagosa-AE is a radiation-tolerant frame-difference compressor for a 256 x 256
hybrid-pixel detector module, written in SystemVerilog for IHP SG13G2 at one
64 MHz clock. It takes 8 twelve-bit pixels per cycle on a 128-bit AXI4-Stream,
codes 8 x 8 blocks in SKIP, LATENT, RAW or INTRA against an on-chip reference
rebuilt by a bit-exact decoder, and sends a B-Code stream in 256-word packets
on a 32-bit AXI4-Stream. LATENT blocks are coded by a 64-32-16 network with a
ReLU hidden layer in the encoder and its mirror in the decoder, and every
frame's end word carries a latent-norm anomaly flag measured from the
encoder's latents.

```
 s_axis 128b ──► pag_ingest ──► pag_blockscan ──┐ line buffer, 2 halves (SECDED)
                    │ slice queue               ▼
                 pag_seq ── block records ──► pag_refstore ──► pag_mode ──► pag_bcode ──► pag_link ──► m_axis 32b
                    ▲   (admission, restart)   (reference,     │ ▲  │       (B-Code,      (packets,
                    │                          SECDED, poison) │ │  │        packer)       CRC, idle)
                    │                                 pag_enc ─┘ │  └─► write-back
                    │              (32 hidden, 16 latents) └─► pag_dec (32 hidden, rebuild, bound)
                    └──────── credit, owed rows ◄──────────────────────── pag_bcode
 APB ──► pag_wstore (registers, configuration, weight banks, norm snapshot, TMR) ◄──► pag_mon (counters, log, watchdog) ──► irq
             └── four weight-slice ports ──► pag_enc, pag_dec
```

## Release status

This tree is release 1.2: release 1.1 with the second item of the
requirements' later work, a latent-norm anomaly flag per frame (interface
section 7.4), computed from the latents that the encoder forms for every
block. Release 1.1 had added the first item, a hidden layer with ReLU in the
encoder and the decoder (interface section 6). The tree is built in the four
builds below, tested as the test plan (`doc/verification.rst`) describes,
synthesized, and laid out unit by unit, and the measured results follow,
each with the make target that measured it. The default weights reproduce
release 1.0's transform, except that exact negative halves round away from
zero, so the compression figures are measured on the default set as before,
and their latent-norm limits turn the flag off until software writes the
recommended ones. No known data corruption or hang of the product build
(LATENT=1, RAD_HARD=1) remains: the known-issues list of the test plan says
of each of its rows why it is neither.

The following checks are incomplete or were not run, and each is in the
known-issues list:

- `make eqcheck` proved 10 of its 12 jobs on this tree's synthesized full
  build and its top-level wiring (8,761 port bits, 0 faults), among them the
  reset synchronizer's copies equal to the voted reset from any state after
  one clock edge, the weight store alone against its RTL and the decoder
  array alone against its RTL. Run with a budget of 1,800 s a job, the job
  of the decoder array of the full netlist ended with 1,420 points open, and
  the job of the weight store of the full netlist beside the RTL of the
  monitor ended after 849 s with no verdict (a register without a partner).
  No job found a difference. Every unit's routed netlist is proved equal to
  its RTL (`make pnr`).
- The unit layouts do not bound every path between units (missed). The
  monitor's APB read path is registered, but the input unit's
  `s_axis_tready` and descriptor valid, the sequencer's event ready and its
  frame count per weight bank into the weight store's `pslverr`, bank write
  check and `prdata` carry logic on both sides of a unit port, and only the
  synthesis of the whole top times them (`make synth`: in the full build
  2.25 ns of slack by the estimate from a weight store register to `prdata`,
  and 1.87 ns with ideal clocks from the sequencer's frame table into a
  weight bank word).
- As in release 1.0, synthesis keeps less than 1 ns of slack on some paths
  outside `pag_wstore`, the top level is not laid out as one block, and
  KLayout DRC and LVS, simulation of a routed netlist and a netlist upset run
  were not run.

The product build meets the requirement that an upset corrupts decoded
output for at most the refresh period plus one frame and that nothing hangs,
for an upset of one flip-flop or one RAM word, the upset that the
requirements' campaign injects, and for a transient in the logic that the
three copies of a register share wherever such a transient could hang the
input, overflow a queue or outlast that bound. Those registers compute each
copy's next state on its own, and every queue refuses a write while it is
full. A flip in a weight slice register takes LATENT off its block, which is
counted and logged (`latent_slice_parity`). A one-cycle transient on the
packetizer's read enable corrupts at most the packet in flight, because
every packet starts at the buffer word that its header offset counts from
(`link_guard_read`). The watchdog restart is armed
from reset (CTRL.WDOG_RESTART_EN resets to 1 and WDOG_LIMIT to 65,536
cycles, 54 times the bound of 1,200 on the longest legal stall that it
counts), and output
backpressure holds its count, so an upset that loses a frame end or a
column release is recovered with no register write (`upset_hang_recovery`,
`wdog_reset_recovery`).

## Features

- 128-bit pixel input with per-row CRC-32, row length and index checks,
  frame-number continuity, idle timeout, zero substitution of bad rows and
  header-only missing slices.
- Compander from 12-bit pixels to a 768-value index, 8-row line-to-block buffer
  in two halves with column-granular release.
- Reference of 256 x 256 indices in two SRAM banks by row parity, SECDED with
  correction written back in the same block slot, poison map.
- LATENT mode: a 64-32-16 network with a ReLU hidden layer. The encoder's 256
  multiply-accumulators take one residual line a cycle into 32 hidden units
  and its 64 more give two latents a cycle, with per-unit rounded shifts,
  the clamp to 0..255 and INT8 saturation. The decoder's 320 rebuild the
  block through its own 32 hidden units, clamp it and check the error bound
  at every pixel. One block every 8 cycles, never stalled. The default
  weights reproduce the single-layer DCT transform of release 1.0.
- Weights reach the MAC arrays as slices through four registered ports of
  the weight store, each slice with parity from the voted bits. Each MAC
  unit names its slice a cycle ahead, so the store registers the select
  before its bank multiplexers. A slice parity error vetoes LATENT for its
  block, which is counted and logged.
- Mode decision by exact coded bits with the 134/128 bias, LATENT taken only
  when valid and strictly cheaper, forced INTRA for the refresh row, owed
  rows, bad rows, reset, restart, ROI change and uncorrectable reference words.
- Slice-level rate control from output-buffer occupancy.
- B-Code stream with pair coding, frame and slice headers, fixed 256-word
  packets with sequence number and CRC-32, idle fill and flush timeout.
- Latent-norm anomaly flag per frame: the norm of each block's 16 latents,
  the count of blocks above NORM_BLOCK_LIMIT and the sum of the norms over
  the blocks with a usable reference, the flag (count at least
  NORM_FRAME_LIMIT) and a not-measured bit in bits 18 and 19 of every
  end-of-frame word. The limits are a word of each weight bank, so a set
  brings its own. A snapshot of the last measured frame is read over APB,
  latched by its first word, flagged frames are counted, and an alarm cause
  of its own is off at reset.
- APB4 register file (8 KB map) with shadow and active configuration, two
  weight banks of 653 words with a frame-count lock and a CRC each,
  counters, error log and alarm. LATENT=0 builds hold the set IDs alone,
  and their weight windows read 0.
- Triplicated control state with one feedback voter per copy (RAD_HARD=1),
  with counters, pointers and state machines that compute each copy's next
  state on its own, or single copies with parity reported once per flip
  (RAD_HARD=0), where a weight bank with a parity error gives no LATENT block
  until it is rewritten. Coder FIFO errors, and a record refused by a full
  coder FIFO, are counted, logged and repaired by an owed INTRA refresh of
  the block row in the next frame that delivers it. Every queue refuses a
  write while it is full.
- Frame-end words padded to a word of their own, so that no upset in a
  single-copy coder stage can leave an end word waiting for the next frame.
- Progress watchdog, armed from reset, whose restart clears the line buffer
  and parser and retires every frame whose end an upset lost, once the coder
  is idle. Output backpressure holds its count.

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst` and the test
plan with the known-issues list `doc/verification.rst`. Software sees the block
through `sw/pag_regs.h`.

## Builds

`pag_top` takes two parameters, and four builds ship. The full build
(LATENT=1, RAD_HARD=1) is the product.

| Build     | LATENT | RAD_HARD | File list          |
|-----------|--------|----------|--------------------|
| `full_rh` | 1      | 1        | `rtl/pag_full.f`   |
| `full_nr` | 1      | 0        | `rtl/pag_full.f`   |
| `lite_rh` | 0      | 1        | `rtl/pag_lite.f`   |
| `lite_nr` | 0      | 0        | `rtl/pag_lite.f`   |

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make -k -j"$(nproc)" lint elab test formal mutants coverage
```

`PDK_ROOT` must name the folder that holds `ihp-sg13g2`, because the unit
test of the SRAM macros reads their models. `.ci/run` stops at the start
without it.

| Target    | What it does |
|-----------|--------------|
| `lint`    | Verilator `-Wall` and slang on each shipped build, and Verible's format check of every `.sv` file under `rtl/` |
| `elab`    | synthesis front end reads each build and refuses latches, combinational loops, undriven and multiply driven nets |
| `test`    | reference-model self-test, unit tests and top-level tests with the upset campaign, 368 runs of 235 tests, 133 of them on both simulators and 102 on the team's simulator alone for the reasons in the test plan |
| `formal`  | SymbiYosys proofs of the reference bank schedule, packer conservation and progress, voting, the ingest row queue and the packetizer |
| `synth`   | synthesis of each build at the slow corner with timing, area and triplication checks (outside CI) |
| `mutants` | planted one-line faults (deliberate test bugs, applied to a copy) against their tests |
| `coverage` | line and branch coverage of `rtl/` and the `cp_` cover points, merged from the Verilator runs of `test` by `verilator_coverage` and counted by `lcov`; fails when lines or branches of any unit or of `rtl/` fall under 90 %, on missing data and on a cover point never hit |
| `eqcheck` | equivalence of the synthesized full build with the RTL, unit by unit, and the wiring of its top (outside CI, after `make synth-full_rh SYNTH_STAGES=1`) |
| `netlist-sim` | test `smoke_backpressure` on the synthesized full build from unknown state (outside CI) |

The tools behind each target, with their versions, are described in
`tools/README.rst`.

## Measured results

Each row names the make target that measured it. Figures of the workload are
from the full build unless the row says otherwise.

| Quantity | Result | Requirement | Measured by |
|----------|--------|-------------|-------------|
| Mean compression ratio, 200-frame beamline workload at E=1, 16-bit containers | 6.60 : 1 | at least 4.5 : 1 | `make test` (test `workload_200`) |
| The same on 12-bit pixels | 4.95 : 1 | reported | `make test` (test `workload_200`) |
| Input stall cycles over the 200 frames at full ROI | 0 | 0 | `make test` (test `workload_200`) |
| Degraded slices over the 200 frames | 0 | 0 | `make test` (test `workload_200`) |
| Pixels outside E over the 200 frames (model check) | 0 | 0 | `make test` (test `workload_200`) |
| LATENT blocks over the 200 frames | 6,567 of 204,800 | reported | `make test` (test `workload_200`) |
| Latent-norm flag over the 200 frames at the recommended limits of the default set (block 800, frame 16) | frames 100 (beam-off), 101, 150 (saturated) and 151 flagged, frame 0 not measured, C 0 to 71 and S 29,111 to 220,563 over the measured frames; every end-of-frame word and 562 snapshot reads exact | beam-off and saturated frames flagged, exact against the model | `make test` (test `workload_200`) |
| Latent-norm directed cases: block norm at the limit and one above, every latent at -128 (n = 2,048), C at the frame limit less 1 and at it, frame limit 0 | flags, not-measured bits and snapshots exact in 3 passes of 11 frames | exact against the model | `make test` (test `norm_limits_directed`) |
| Review cases A1 to A5: fresh rows after a truncated frame and an ROI growth, a weight flip in RAD_HARD=0, frames with no block measured, snapshot reads across frame ends at 8 x 8, two limit sets swapped in a frame's last cycle with a shadow upset | exact against the model; no frame flagged from the weight flip until the bank was rewritten; 31 snapshot read sets over 80 frames, each one frame of the model | exact against the model | `make test` (tests `norm_a1_fresh`, `norm_a2_bank_error`, `norm_a3_unmeasured`, `norm_snapshot_latch`, `norm_a5_swap`) |
| Hidden-layer set written over APB, 8 full-ROI frames at E=2: LATENT blocks, encoder hidden values clipped by the ReLU or at 255 | 2,041 of 8,192 blocks, 61,961 values clipped; stream, reference and bound exact | exact against the model | `make test` (test `hidden_clip_weights`) |
| Flips in the weight slice registers on LATENT blocks: blocks vetoed, counted and logged | 9 of 9 (10 flips), stream and reference exact | all | `make test` (test `latent_slice_parity`) |
| Upsets in triplicated or ECC state that changed no output bit, the latent-norm statistics, limits and snapshot among the sites drawn | 1,000 of 1,000 | at least 990 | `make test` (tests `upset_campaign_0` to `_3`) |
| Weight slice register upsets vetoed and exact | 40 of 40 | all | `make test` (tests `upset_campaign_0` to `_3`) |
| Unprotected-register upsets decoded wrong beyond refresh period plus one frame | 0 of 50 (41 changed no frame, 9 recovered within 5 frames) | 0 | `make test` (test `upset_unprotected`) |
| Upsets in the decoder's single-copy paths, its held lines and the mode line ring decoded wrong beyond refresh period plus one frame, or hung | 0 of 32 (11 changed no frame, 21 recovered within 2 frames) | 0 | `make test` (test `upset_unprotected_latent`) |
| Longest legal input stall counted by the watchdog over the stall probes (drains, link holds and releases, frame tags, missing slices, swaps, a partial packet) | 684 cycles, no expiry at WDOG_LIMIT 1,200 | within the bound of 1,200 | `make test` (tests `probe_stall_*`; count bisected by hand at seed 1) |
| Random weight sets over the full INT8 range with every shift kind at 0 and 15, loaded over APB and swapped with frames in flight | stream, reference, bound and LATENT counts exact, 6 runs | exact against the model | `make test` (tests `probe_hidden_*`) |
| Hang points (lost frame end, lost column release, zeroed or struck frame-end segment) left stalled or wrong after the restart | 0 of 12 | 0 | `make test` (test `upset_hang_recovery`) |
| Lost frame end recovered with no register write after reset | pass | pass | `make test` (test `wdog_reset_recovery`) |
| Coder FIFO records held with the admission timer zeroed in every copy | at most 10 of 10, decoded exactly from the refresh period plus one frame on | at most 10 | `make test` (test `cf_timer_zero`) |
| Output-buffer words written beyond the space after a write-count transient | 0 (4 refused) | 0 | `make test` (test `link_guard_count`) |
| Frames decoded wrong beyond the refresh period plus one frame after a one-cycle transient on the packetizer's read enable, in six places | 0 of 6 runs (at most 2 frames wrong, those of the struck packet) | 0 | `make test` (test `link_guard_read`) |
| Aborted frames closed at the input by their trailer, the next header or the idle timeout, with rows missing, on the full and the LATENT=0 RAD_HARD=0 builds | end word 0xE00B_0002 (aborted and truncated) in all three, 0xE00A_0002 for the frame aborted while open; TRUNCATED_FRAMES and log exact | exact against the model | `make test` (tests `abort_truncated_end`, `abort_truncated_end_lite_rh0`) |
| Frames closed with rows missing and then discarded by a restart, written at each of 8 edges 50 to 57 cycles after the close, or made during the restart, closed by trailer, header or idle timeout, on the full and the LATENT=0 RAD_HARD=0 builds | 44 of 44 passes per build counted once in TRUNCATED_FRAMES (MISSING_ROWS 5 with a partly received slice), each with one 0x04 entry naming the frame and IRQ_STATUS bit 0, the next frame whole | every close counted and logged | `make test` (tests `restart_truncated_close`, `restart_truncated_kinds` and their `_lite_rh0` runs) |
| Frames closed with rows missing while the slice queue is full, each followed by a restart's flush 0 to 20 cycles later | 252 of 252 closes with one count, one 0x04 entry and the missing rows, none for a flush in the cycle of the close | every close counted and logged | `make test` (tests `ingest_blockscan`, `ingest_blockscan_rh0`) |
| Resets with one synchronizer chain's first flop released an edge late or early, each chain in turn, full and LATENT=0 builds | TMR_CORRECTIONS 0 and IRQ_STATUS 0 after each of the 7 releases | 0 | `make test` (tests `reset_release_skew`, `reset_release_skew_lite`) |
| Synthesized full build from unknown state, test `smoke_backpressure` | pass, 1,932 cycles, no unknown control output | pass | `make netlist-sim` |
| Line and branch coverage of `rtl/` | 99.9 % of lines (2,615 of 2,617), 99.2 % of branches (4,614 of 4,653), every unit at least 99.5 % of lines and 97.9 % of branches | at least 90 % each | `make coverage` |
| Test plan cover points hit (every legal bin) | 23 of 23 (12 coverpoints of 11 covergroups, 11 cover properties) | all | `make coverage` |
| `.ci/run` on two cores (`taskset -c 0,1`), clean clone of this tree's RTL and tests, empty HOME, the other six cores idle | 34.3 minutes (2,057 s), every target passed: 368 test runs, 6 proofs, 42 mutants and 2 waived, coverage with 23 of 23 cover points | within 60 minutes aimed | `taskset -c 0,1 bash .ci/run` |
| Formal proofs (bank schedule at D = 43, packer, voting of both register kinds, row queue, coder progress, packetizer) | 6 of 6 proven, all unbounded | all | `make formal` |
| Planted faults (deliberate test bugs) killed or proved equivalent, waived | 42 and 2 of 44 | at most 2 waived | `make mutants` |

Synthesis at the slow corner (1.08 V, 125 °C) gives the following figures per
build, all from `make synth` on the RTL of this tree. The estimate slack is
the synthesis tool's estimate with wires after repair. Paths from the
reference SRAMs are budgeted at the clock period less 1 ns
(`syn/pag_top.sdc`), so their slack counts against that budget.

| Build     | Cells     | Flip-flops | SRAM macros | Area (mm²) | Slack, estimate after repair (ns) | Slack, ideal clocks before repair (ns) |
|-----------|-----------|------------|-------------|------------|-----------------------------------|----------------------------------------|
| `full_rh` | 2,009,400 | 169,396    | 27          | 28.82      | +0.22                             | -0.62                                  |
| `full_nr` | 914,592   | 92,692     | 29          | 16.92      | +0.52                             | +0.74                                  |
| `lite_rh` | 193,820   | 25,152     | 27          | 7.13       | +0.10                             | -0.08                                  |
| `lite_nr` | 107,608   | 17,634     | 29          | 6.18       | +1.49                             | +1.40                                  |

Every build meets 64 MHz by the estimate after repair. With ideal clocks
before repair, `full_rh` misses by 0.62 ns and `lite_rh` by 0.08 ns on a
reference read path of `pag_refstore`, from a bank macro into the flag of an
uncorrectable word, so they miss the budget of those paths, not the clock.
Not every path keeps the 1 ns of margin that layout should have: the
reference read paths against their budget (+0.22 ns in `full_rh`, +0.10 ns
in `lite_rh`), the packer paths of `pag_bcode` (+0.26 ns in `lite_rh`,
+0.53 ns in `full_nr`) and the APB read pages of `pag_wstore` from `paddr`
(+0.65 ns in `full_rh`). These are listed in the known-issues list, and
their figures move by a few tenths of a nanosecond from run to run.
Laid out unit by unit, each of these units
meets the clock at both corners (see Layout below). The triplication check
of `make synth` passed on `full_rh` (46,195 bits, three copy flops each, and
the reset synchronizer) and on `lite_rh` (3,728 bits and the synchronizer).
The two weight banks of 653 words, triplicated with a feedback voter per
copy, are 64 % of the full build's area (`pag_wstore`, 1,527,001
cells). LATENT=0 builds hold the set IDs alone, so
`lite_rh` has 193,820 cells.

## Layout

`make pnr` (outside CI) synthesizes each unit of the full build on its own and
lays it out with the stock OpenROAD-flow-scripts flow on IHP SG13G2 at 64 MHz,
from one `pnr/config.mk` and one `pnr/pag_unit.sdc`, at the slow (1.08 V) and
fast (1.32 V) corners with a hold margin of 0.2 ns. The SRAM macros come from
the kit and get a power grid of their own. Every unit is laid out whole, and
the reset synchronizer `pag_rst_sync`, which sits in the top level, is laid
out as a unit of its own on a fixed 160 x 160 um die, so that its routed
netlist is checked as well. The
following table gives the figures that the report reader of `make
pnr-report` prints for each unit (slack in ns, worst of all end points).
`pag_ingest`, the one unit whose RTL this tree changed, was laid out again
from it with `make pnr-pag_ingest`. `pag_seq`, `pag_mon` and `pag_rst_sync`
keep the figures of their layout at commit 7b1364a, `pag_enc`, `pag_dec`,
`pag_mode`, `pag_bcode` and `pag_wstore` those of their layout of release
1.2, and `pag_blockscan`, `pag_refstore` and `pag_link` those of release
1.1, because neither their files nor the package types they use changed
since, and the unit constraints changed only in their comment.
Every unit routed with no negative slack, its routed netlist proved equal to
its RTL, and, in the nine units with triplicated registers, the triplication
check of the routed netlist passed (three flip-flops for every protected bit
after layout repair, each fed by a feedback voter of its own). In the routed
synchronizer the check finds each of the three reset copies fed by the
three chains' first flops through gates of its own, where it lets a buffer
that hold repair put on the output of one first flop feed all three voters,
because an upset there acts as one of that flop.

| Unit | Cells | SRAM macros | Utilization | Setup, slow | Hold, slow | Setup, fast | Hold, fast | DRC | Unrouted | Routed netlist equal to RTL | Triplication |
|------|------:|------:|------:|------:|------:|------:|------:|----:|----:|-----|-----|
| `pag_ingest`    | 11,442    | 0  | 43.0 % | +3.82 | +0.47 | +5.25 | +0.20 | 0 | 0 | yes | 275 bits, pass |
| `pag_blockscan` | 6,004     | 4  | 20.9 % | +4.90 | +0.28 | +8.43 | +0.16 | 0 | 0 | yes | 64 bits, pass |
| `pag_refstore`  | 35,003    | 12 | 30.2 % | +3.33 | +0.18 | +8.23 | +0.12 | 0 | 0 | yes | 1,024 bits, pass |
| `pag_enc`       | 152,146   | 0  | 20.6 % | +2.40 | +0.48 | +5.99 | +0.20 | 0 | 0 | yes | none held |
| `pag_dec`       | 156,694   | 0  | 21.2 % | +3.62 | +0.47 | +5.99 | +0.20 | 0 | 0 | yes | none held |
| `pag_mode`      | 56,110    | 0  | 54.2 % | +6.00 | +0.45 | +8.92 | +0.19 | 0 | 0 | yes | 43 bits, pass |
| `pag_bcode`     | 46,619    | 3  | 36.6 % | +4.14 | +0.31 | +5.37 | +0.09 | 0 | 0 | yes | 762 bits, pass |
| `pag_link`      | 16,492    | 8  | 31.0 % | +4.97 | +0.43 | +8.50 | +0.17 | 0 | 0 | yes | 307 bits, pass |
| `pag_wstore`    | 1,390,646 | 0  | 41.6 % | +0.66 | +0.37 | +4.20 | +0.19 | 0 | 0 | yes | 42,729 bits, pass |
| `pag_seq`       | 28,256    | 0  | 53.5 % | +3.41 | +0.47 | +5.04 | +0.20 | 0 | 0 | yes | 943 bits, pass |
| `pag_mon`       | 14,218    | 0  | 53.7 % | +2.58 | +0.47 | +6.02 | +0.19 | 0 | 0 | yes | 48 bits, pass |
| `pag_rst_sync`  | 29        | 0  | 3.4 %  | +10.14 | +0.50 | +10.60 | +0.21 | 0 | 0 | yes | 1 synchronizer, pass |

`pag_wstore`, two triplicated banks of 653 words, took 22 minutes on six
cores. Its timing repair aims at 0.5 ns of setup margin (`pnr/config.mk`)
for the APB read path from the unbuffered `paddr` input through a bank's
read page multiplexer. The routed netlists of `pag_enc`, `pag_dec` and `pag_wstore` are proved equal to the RTL in two steps, the routed netlist against the
unit's netlist of synthesis and that netlist against the RTL, because a
direct proof gave no answer in 3,600 s (`pag_enc`, `pag_dec`) or outgrew the
machine's memory (`pag_wstore`). On release 1.2's tree the two steps took 3 s and 98 s
for `pag_enc`, 3 s and 53 s for `pag_dec`. `pag_link` and `pag_wstore` are
laid out with pins left unswapped, because timing repair that swaps pins can
rebuild the next-state logic of two copies from gates shared with the third
copy's feedback voter, which the triplication check refuses.

Every triplicated bit is three flip-flops in the synthesized RAD_HARD builds,
and each copy is fed by a feedback voter of its own, or by next-state logic
of its own behind that voter, except in the 29 registers (508 bits) of the
full build that are written in every cycle, which the check lists (`make
synth`, triplication check). Most of them are the read pages and CRC words
of the weight store, which reach only APB read data. Simulation of a routed netlist, a proof of the
whole synthesized netlist as one job, and KLayout DRC and LVS were not run.
Open items are listed in the known-issues list of `doc/verification.rst`.
