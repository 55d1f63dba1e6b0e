# Fleawort-RDC

Fleawort-RDC is a read/write channel for perpendicular-recording hard drives.
It takes 4 KB sectors at zone rates of 1.6 to 2.8 Gb/s on one 400 MHz clock,
with a QC-LDPC write path, all-digital interpolated timing recovery, a
16-state noise-predictive soft detector and a layered min-sum decoder with
global iterations. The RTL is SystemVerilog, and the specification is in
`doc/` (start with the interface specification).

```
              +----------------------------------------------------------+
  ADC 8x6b -->| fe --> itr --> eq --> sync --rows--> buf (3 slots)         |
  VGA, CTLE <-|  ^-- gain, timing, baseline --+          |    ^    |      |
              |                                         det --+    |      |
              |  sched: sequence, ownership,            ldpc <-----+      |
              |         global iterations               fmt ------------->|--> AXI out
  AXI in ---->|  wr: CRC, scrambler, encoder, fields, precomp ----------->|--> write bus
  gates ----->|  servo (ADC under servo gate)      regs <----------------->|<-> APB, irq
              +----------------------------------------------------------+
```

## Features

| Unit | What it does |
|---|---|
| `flw_wr` | AXI4-Stream packets to the write bus: CRC-64 seeded with the LBA, scrambler, systematic QC-LDPC encoder, preamble and sync marks, resync fields for split sectors, precompensation from a 3-bit pattern history, framing errors with write status |
| `flw_fe` | DC offset and baseline correction, feed-forward gain acquisition through a digital gain with hand-back to the VGA code, slow VGA tracking, CTLE code, thermal-asperity flag, mode and hold carried with the samples |
| `flw_itr` | Eight-tap cubic Farrow interpolator, feed-forward phase and frequency acquisition over two windows 64 bits apart, Mueller-Muller proportional-integral tracking with gains scaled to the bit period, output-count invariant and loop-range error |
| `flw_eq` | 16-tap FIR toward a 3-tap monic target, both adapted by LMS through one shared gradient multiplier, decision-feedback slicer, error sums for the front-end loops, squared-error statistic over exactly the data field |
| `flw_sync` | Mode sequencer, SM1, SM2 and resync marks with a Hamming threshold, data-field rows, postamble check, split and truncated sectors, erasure span |
| `flw_buf` | Three slots of sample and LLR arrays in single-port RAMs built from the platform's macros, routed by owner |
| `flw_det` | 16-state max-log-MAP detector with pattern-dependent noise prediction, eight radix-4 engines over 64-bit windows read from stacks at fixed places, a-priori input on later passes |
| `flw_ldpc` | Layered normalized min-sum on a 12 x 144 base matrix of 256 x 256 circulants, one circulant per cycle, no a-posteriori memory, exact syndrome |
| `flw_sched` | Eight-entry in-order sector sequence, array ownership with acknowledgement, global iterations, early stop, forced release |
| `flw_fmt` | Descrambler, CRC check, AXI4-Stream output with per-sector status |
| `flw_servo` | Servo address mark, Gray track and wedge numbers, burst DFT and position error |
| `flw_regs` | APB4 registers, four banked parameter groups switched at sector boundaries, statistics with an occupancy window, interrupts |

Software sees the block through `include/flw_regs.h`.

## Build and test

The test command, which `.ci/run` calls after installing what it uses, is

```
make -k -j$(nproc) PYTHON=build/venv/bin/python lint test elab mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the top and on every unit's file list, waivers in `rtl/lint.vlt` |
| `test` | code-table check, C model checks, SRAM count, and every unit and top-level test on fixed seeds from random initial state |
| `elab` | synthesis lint of the whole block (no latch, loop, undriven or multiply driven net) |
| `mutants` | the deliberate test bugs of `dv/mutants.tsv`, each on a copy of the tree, killed by its test or proved equivalent |
| `synth`, `synth-UNIT` | synthesis of every unit and of the block, or of one, at the slow ASAP7 corner, with area, cells and slack |
| `load-long`, `sweep-long` | 200 back-to-back sectors, and 50 sectors at each zone extreme and offset sign (outside CI; `top_load` and `top_sweep` are their short versions) |
| `errate` | sector failure rate of the fixed-point and floating-point C models |

Bench builds go through ccache where it is installed. The synthesis,
layout, simulation and equivalence tools and their targets are described in
`tools/`.

## Measured results

Each figure below names the make target that measured it. Synthesis figures
are the synthesis tool's own estimate at the slow ASAP7 corner and include the
RAM macros' area from their Liberty files (about 100,700 um2 of the block).
No place and route has been run on the block. The SNR is defined in the plant
description; the operating SNR, 0.5 dB above the C model's 1e-2 point, is
5.9 dB.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Rank of H | 3,072 | 3,072, no 4-cycle, no 6-cycle | `make code-check` |
| SRAM, depth x width of every RAM instance | under 1.5 Mbit | 1,430,528 bits in 41 instances; 2,464,256 bits on the platform's macro shapes, 46,080 of them in registers and the rest in 202 macros | `make sram` (in `make test`) |
| Decoder iteration | 432 cycles without stalls | 421 cycles, output pass about 160 | `make test-ldpc_decode` |
| Detector pass | about 2,420 cycles | 2,420 cycles | `make test-det_unit` |
| Detector and decoder against the C model | bit-exact | bit-exact on every written field | `make test-model_det test-model_ldpc` |
| Equalizer adaptation against the C model | bit-exact | every coefficient of every word and `LAST_MSE` of every sector equal, through hold, erasures, `LMS_EN` toggled and a bank switch (seeds 1 and 2) | `make test-eq_lms` |
| Read front end (fe, itr, eq, sync) at the top level against the C model | bit-exact | every sample row at the same edge, the VGA code at every edge and every front-end unit port equal, zones 0 and 7 at +-0.2% offset (seeds 1 and 2) | `make test-top_frontend_rows` |
| Fixed-point C model against the float model at a sector failure rate of 1e-2, PW50/T 1.0, one pass and 50 iterations | within 0.3 dB | 0.05 dB (fixed 5.39 dB, float 5.34 dB, 400 sectors a point), on bit-rate samples of the C plant | `make errate ERRATE_SNRS="5.25 5.30 5.35 5.40 5.45" ERRATE_SECTORS=400 ERRATE_SEED=2` |
| Timing acquisition load, from random phase and +-0.2% offset, both zone extremes | within the 128-bit preamble | preamble bits 103 to 106; on a continuation's resync field bits 69 to 73 (seeds 1 to 4) | `make test-itr_acquisition` |
| Residual timing error | under 5% RMS of a bit | 0.4% to 1.4% over the data field, 0.1% to 2.1% over the end of the preamble and SM1 | `make test-itr_acquisition` |
| Interpolator error at 0.4375 of the sample rate | | 0.270 (a four-tap cubic gives 0.71) | `make test-itr_interp_band` |
| Sectors written and read back through the plant at 17.8 dB, PW50/T 1.0, random phase and up to +-0.2% offset | every sector as written | 28 of 28 clean with the written payload; the 7 read with a wrong LBA were failed by the CRC with zero syndrome (seeds 1 to 7) | `make test-top_readback` |
| Sectors read back at the operating SNR | every sector that decodes as written | 6 of 12 failed, none delivered good with wrong data (seeds 1 to 3) | `make test-top_readback_operating` |
| 200 back-to-back sectors at 2.8 Gb/s at the operating SNR | none dropped or reordered, every good sector as written, occupancy reported | 200 delivered once and in order, none lost; 95 corrected and 105 failed (104 with `cycle_slip`), 105 released by force; 1.19 detector passes and 8.73 iterations a sector on average; decoder occupancy 70.8%, detector 53.9% (seed 1, zone 7, -0.14% offset) | `make load-long top_load_long_ARGS="+test=top_load +sectors=200 +watchdog=4000000 +snr=5.9"` |
| Read-back sweep at the operating SNR, 50 sectors at each zone extreme and offset sign | no lost lock or slip, every decoded sector as written | not decoded: 27 and 21 of 50 in zone 0 at +0.2% and -0.2%, 24 and 25 of 50 in zone 7; slips at every point and 63 of the 200 sectors released by force; every sector got a status line (seed 1) | `make sweep-long top_sweep_long_ARGS="+test=top_sweep +sectors=50 +watchdog=6000000 +snr=5.9"` |
| Whole block at 400 MHz | 2,500 ps | met with 126 ps to spare, 297,183 um2, 1,396,017 cells | `make synth-flw_top` |

Cell area per unit from `make synth-UNIT` (for example `make synth-flw_det`).
Synthesis aims at the clock period less the 125 ps that layout is expected
to take, so that the estimate keeps that margin rather than trading it for
area.

| Unit | Area (um2) | Cells | Slack at 2,500 ps |
|---|---|---|---|
| `flw_det` | 122,904 | 880,711 | 131 ps |
| `flw_buf` | 97,512 | 45,569 | 230 ps |
| `flw_ldpc` | 59,152 | 361,796 | 452 ps |
| `flw_itr` | 5,188 | 36,292 | 129 ps |
| `flw_wr` | 4,132 | 29,315 | 461 ps |
| `flw_eq` | 3,404 | 23,876 | 134 ps |
| `flw_sched` | 3,382 | 23,482 | 578 ps |
| `flw_regs` | 1,598 | 11,419 | 445 ps |
| `flw_sync` | 1,296 | 8,776 | 831 ps |
| `flw_fmt` | 685 | 5,270 | 862 ps |
| `flw_servo` | 500 | 3,431 | 418 ps |
| `flw_fe` | 437 | 3,181 | 188 ps |

The same synthesis gave the detector 145,893 um2, 1,058,010 cells and 126 ps
before its window store was rebuilt. The buffer's and decoder's areas are
mostly RAM macros.

## Known issues

Each line is a missing feature, an unmet target, a failing test or a known
weakness, with its reason. The failing tests are listed in
`dv/known_failures.txt`, which CI reports apart.

- At the operating SNR about half the sectors fail (`top_readback_operating`, 6 of 12 in seeds 1 to 3), many of them with `cycle_slip` or `forced`. The long runs at that SNR fail the same way (105 of 200 sectors in `make load-long`, 97 of 200 in `make sweep-long`, with the arguments above), although every sector of the 200-sector run is delivered once and in order with its status. The two-window frequency estimate still errs by about 0.09% RMS there, and in a debug run 7% to 37% of preambles slipped, depending on zone and offset sign. How many `cycle_slip` flags are real slips and how many are postamble decision errors has not been measured.
- The error-rate point is measured on bit-rate samples of the C plant, not through the C model of the front end, and the floating-point reference does not use ideal interpolation, so the 0.3 dB figure leaves out the interpolator. The share of the decoder extrinsic on later detector passes (`DET_CFG` bits 19:16) has not been settled with the floating-point model.
- A thermal-asperity pop of four units holds the TA flag for about 4,400 cycles (`top_case_ta`). The popped sector fails with an erasure span to the end of its data field, the next sectors are read as `no_sync` and the VGA code falls to 0. The fast baseline loop is suspected to be unstable over its 31-cycle round trip. The same fault fails `top_case_stats`.
- Split sectors fail with `cycle_slip` in the fragment after the resync mark: the three-fragment sector at +0.2% in zone 7 (`top_case_split`), and about half of the split sectors at 30 dB (`top_servo`, whose 24 wedges all give the written track and wedge numbers and a position error within 0.026 of the plant's, against the 0.06 the specification allows).
- A read gate raised in the cycle after reset trips the interpolator's assertion that its reciprocal of `ZONE_FREQ` is ready (`top_case_reset`). The reset section allows the gate there, while the timing-recovery section wants 22 cycles of a stable frequency first. The two sections must be reconciled.
- After `STAT_CLEAR`, `CNT_CLEAN` reads 1 in `top_case_stats`, and the wrong-LBA sector of that test (read just after the TA pop) is not reported failed; neither has been analysed. The test's other checks pass: every counter, `ITER_TOTAL` and `LAST_ITERS` against the status words, `LAST_MSE` equal to the testbench's sum, and the DONE, FAILED, NO_SYNC, WRITE, SERVO, TA, BANK and LOST interrupts raised, masked and cleared.
- The front-end comparison with the C model reads no split sectors, so the model's continuation path (the 32-bit acquisition span) has not been compared with the RTL. With the comparison turned on in `top_case_split`, the sync unit enters data mode in a whole sector while the model still searches for the mark, which has not been explained. The model has no input for clearing the sticky loop error, and thermal asperities, hold and adaptation are not compared at the top level.
- A sector read 1% off frequency is reported failed or truncated, never good (`top_case_offset`), but `itr_error` does not fire reliably, because the acquisition's drift estimate aliases beyond 0.78% and the loop seldom reaches its range limit. There is no lock detector. Both seeds of the test drew +1%, so -1% is not covered, and `IRQ.ITR` is never raised at the top level.
- The detector is 122,904 um2 against an aim of 90,000 (`make synth-flw_det`). The window store now reads at fixed places, but the 24 branch-metric units are about 73% of it: the acquisition and backward recursions compute the same branch metrics 66 cycles apart, and storing them would take about 45,000 bits per engine, more than the SRAM limit leaves. The rebuilt window store has had no design review.
- The decoder's check-state banks (4 x 3,840 bits, 15,360 bits each) are built from registers, because on the platform's macros each would take 84 register-file macros using 4 of their 32 rows. The macro shapes put 2,464,256 tiled bits behind the 1,430,528 logical ones, and the buffer alone takes 138 macros, which the floorplan will have to carry.
- Every unit keeps 125 ps of margin in the synthesis estimate because synthesis aims at 0.95 of the clock period; the units with thin margin before reached it that way, not by pipelining. `flw_itr` keeps 129 ps and `flw_eq` 134 ps, close to the margin.
- `make pnr` has not been run on the block, and equivalence has not been run since the RAM wrappers were built from macros.
- `make elab` still warns that three reads in `flw_itr` can pass the end of their arrays (the interpolator's window select and the CORDIC angle table); each index is bounded by design but not provably so to the synthesis tool.
- Mutant `servo-002` is waived on reasoning only (equal operands give a zero quotient whatever the sign); an equivalence proof of the divider does not close on its sign register. `eq-006` and `itr-005` are equivalent and proved so by their proofs in `dv/mutants/`.
- Not yet run: coverage, the formal proofs of slot ownership and delivery order (the scheduler's bounded check has not been rerun since its forced release changed), gate-level and start-from-X simulation of the netlist.
- Top-level tests not yet written: equalizer taps unchanged across a TA flag, a bank switch with adaptation on, and a check that no detector pass is running when a sector is forced (design-review finding 8). The scheduler bench does not check that a sector released while it waits for the decoder gets exactly one iteration.
- The shared read-back step of the testbench (`read_sectors`) can raise the read gate up to 7 bits after the preamble reaches the ADC port, outside the 4 bits the interface section allows; the load tests place their gates correctly.
- The C model's own closed-loop check of the front end (`make model-rfe-loop`, outside CI) loses lock on its synthetic sectors, and the cause has not been found. The model matches the RTL, so the fault is in that stimulus or in the loops.
- The interpolator loses about 4% of a constant input at mid fractions, because the rounded Farrow coefficient rows do not sum exactly.
- LMS adaptation updates one coefficient per valid word rather than per cycle. Its interaction with the gain and timing loops, which act on the same gain and phase, has not been studied.
- A forced stop during a later detector pass delivers a mix of detector and decoder decisions. It cannot happen with the reset `ZONE_CTRL` rows, only with a release row less than one pass beyond the last-pass row.
- The servo fields have no check bits; the specification gives the checks the controller must make on track and wedge numbers.
- A stray write packet is drained while the next sector's preamble is written, so that sector can underrun (as specified).
- `.ci/run` took 18 minutes on 8 cores (105 CPU-minutes), partly alongside other jobs, against the aim of ten. The top-level bench build takes about 8 minutes of it and its 52 runs of 25 to 135 s most of the rest. A 2-core machine has not been timed.
