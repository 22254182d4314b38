# Pagosa-AE

Pagosa-AE is a radiation-tolerant frame-difference compressor for a 256 x 256
hybrid-pixel detector module, written in SystemVerilog for IHP SG13G2 at one
64 MHz clock. It takes 8 twelve-bit pixels per cycle on a 128-bit AXI4-Stream,
codes 8 x 8 blocks in SKIP, RAW or INTRA (LATENT in the full build) against an
on-chip reference rebuilt by a bit-exact decoder, and sends a B-Code stream in
256-word packets on a 32-bit AXI4-Stream.

```
 s_axis 128b ──► pag_ingest ──► pag_blockscan ──┐ line buffer, 2 halves (SECDED)
                    │ slice queue               ▼
                 pag_seq ── block records ──► pag_refstore ──► pag_mode ──► pag_bcode ──► pag_link ──► m_axis 32b
                    ▲   (admission, restart)   (reference,       │ write-back      (B-Code,      (packets,
                    └──────── credit ───────── SECDED, poison) ◄─┘                  packer)       CRC, idle)
 APB ──► pag_wstore (registers, configuration, weight banks, TMR) ◄──► pag_mon (counters, log, watchdog) ──► irq
```

## Features

- 128-bit pixel input with per-row CRC-32, row length and index checks,
  frame-number continuity, idle timeout, zero substitution of bad rows and
  header-only missing slices.
- Compander from 12-bit pixels to a 768-value index, 8-row line-to-block buffer
  in two halves with column-granular release.
- Reference of 256 x 256 indices in two SRAM banks by row parity, SECDED with
  correction written back in the same block slot, poison map.
- Mode decision by exact coded bits with the 134/128 bias, forced INTRA for the
  refresh row, owed rows, bad rows, reset, restart, ROI change and
  uncorrectable reference words.
- Slice-level rate control from output-buffer occupancy.
- B-Code stream with pair coding, frame and slice headers, fixed 256-word
  packets with sequence number and CRC-32, idle fill and flush timeout.
- APB4 register file with shadow and active configuration, two weight banks
  with a frame-count lock, counters, error log and alarm.
- Triplicated control state with voted self-correction (RAD_HARD=1), or single
  copies with parity (RAD_HARD=0).

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst` and the test
plan with the known-issues list `doc/verification.rst`. Software sees the block
through `sw/pag_regs.h`.

## Status

This release contains the LATENT=0 build: `pag_enc` and `pag_dec` are not
written yet, so only the builds with LATENT=0 (RAD_HARD=1 and RAD_HARD=0) are
linted, elaborated, tested and synthesized. Place and route, equivalence
checking, line and branch coverage and the upset-injection campaign are not run
in this release. Open items are listed in the known-issues
list of `doc/verification.rst`.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make -k -j"$(nproc)" lint elab test formal mutants
```

| Target    | What it does |
|-----------|--------------|
| `lint`    | Verilator `-Wall` and slang on each shipped build |
| `elab`    | synthesis front end reads each build and refuses latches, combinational loops, undriven and multiply driven nets |
| `test`    | reference-model self-test, unit tests and top-level tests on both simulators |
| `formal`  | SymbiYosys proofs of the reference bank schedule, packer conservation and voting |
| `synth`   | synthesis of each build at the slow corner with timing, area and triplication checks (outside CI) |
| `mutants` | planted one-line faults (deliberate test bugs, applied to a copy) against their tests |

The tools behind each target, with their versions, are described in
`tools/README.rst`.

## Measured results

The following results were measured on the LATENT=0, RAD_HARD=1 build. Each
row names the make target that measured it.

| Quantity | Result | Requirement | Measured by |
|----------|--------|-------------|-------------|
| Mean compression ratio, 200-frame beamline workload, 16-bit containers | 6.50 : 1 | at least 4.5 : 1 | `make test` (test `workload_200`) |
| The same on 12-bit pixels | 4.87 : 1 | reported | `make test` (test `workload_200`) |
| Input stall cycles over the 200 frames at full ROI | 0 | 0 | `make test` (test `workload_200`) |
| Degraded slices over the 200 frames | 0 | 0 | `make test` (test `workload_200`) |
| Peak output-buffer occupancy over the 200 frames | 348 words of 2,048 | reported | `make test` (test `workload_200`) |
| Setup slack at 64 MHz, slow corner, synthesis estimate with wires | +0.05 ns | not negative | `make synth` |
| Setup slack at 64 MHz, slow corner, ideal clocks before repair | +0.70 ns | not negative | `make synth` |
| Cells, flip-flops, SRAM macros | 347,012, 70,143, 27 | reported | `make synth` |
| Triplicated bits kept as three flip-flops | 19,357 of 19,357 | all | `make synth` |
| Formal proofs (bank schedule, packer, voter) | 3 of 3 proven, unbounded | all | `make formal` |
| Planted faults caught | 30 of 30 | at most 2 waived | `make mutants` |

In this LATENT=0 build E reads as 0, so the stream is lossless in the
compander domain and the ratio above is that of lossless coding. The synthesis
slack is the synthesis tool's estimate with wires and clock tree. Place and
route, the upset-injection campaign and coverage are not run yet.
