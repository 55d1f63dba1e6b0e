# Fleawort-RDC

Fleawort-RDC is a read/write channel for perpendicular-recording hard drives.
It takes 4 KB sectors at zone rates of 1.6 to 2.8 Gb/s on one 400 MHz clock,
with a QC-LDPC write path, all-digital interpolated timing recovery, a
16-state noise-predictive soft detector and a layered min-sum decoder with
global iterations. The RTL is SystemVerilog, and the specification is in
`doc/` (start with the interface specification).

This is release 1.0. It holds every unit of the specification, with the
measured results and the layout and proofs below. The targets it misses and
its open items are in the known-issues list at the end.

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
| `flw_fe` | DC offset and baseline correction, feed-forward gain acquisition through a digital gain with hand-back to the VGA code, slow VGA tracking and a VGA code load from `FE_CFG`, offset loop held while the read gate is low, CTLE code, thermal-asperity flag with a feed-forward baseline correction and the loops held under it, mode and hold carried with the samples |
| `flw_itr` | Fourteen-tap quartic Farrow interpolator whose sub-filters are formed once per input sample and shared by the outputs of a cycle, feed-forward phase and frequency acquisition over two preamble windows 64 bits apart refined by a least-squares line through five preamble and gap-tone windows, reacquisition on a resync field with the frequency held across the wedge, Mueller-Muller proportional-integral tracking with gains scaled to the bit period, the steps still in flight taken off the timing error and a second gain gear after 256 updates, output-count invariant and loop-range error |
| `flw_eq` | 16-tap FIR toward a 3-tap monic target, both adapted by LMS through one shared gradient multiplier with the cursor tap held and its two neighbours moved together, decision-feedback slicer, error sums for the front-end loops, squared-error statistic over exactly the data field |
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
make -k -j$(nproc) PYTHON=build/venv/bin/python lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the top and on every unit's file list, waivers in `rtl/lint.vlt` |
| `test` | code-table and Farrow-table checks, C model checks, SRAM count, and every unit and top-level test on fixed seeds from random initial state |
| `elab` | synthesis lint of the whole block (no latch, loop, undriven or multiply driven net) |
| `coverage` | line and branch coverage of `rtl/` over every seed of `test` (every bench is built with the counters), and the test plan's cover properties; fails under 90%, on a missed property or on a seed that left no counts; exclusions with their reasons in `dv/coverage_exclusions.txt` |
| `formal` | the proofs of `dv/formal.mk` (FIFO, sector buffer, read formatter, scheduler at queues of 4 and 8 entries, and their cover tasks), each under a time limit; a failed, undecided or timed-out proof fails |
| `mutants` | the deliberate test bugs of `dv/mutants.tsv`, each on a copy of the tree, killed by its test or proved equivalent |
| `farrow-gen`, `farrow-check` | regenerate the interpolator's coefficient package from `scripts/gen_farrow.py` with its error figures, and compare the committed package with a fresh run (`farrow-check` is part of `test`) |
| `synth`, `synth-UNIT` | synthesis of every unit and of the block, or of one, at the slow ASAP7 corner, with area, cells and slack |
| `load-long`, `sweep-long` | 200 back-to-back sectors, and 50 sectors at each zone extreme and offset sign (outside CI; `top_load` and `top_sweep` are their short versions) |
| `errate`, `errate-bitrate`, `errate-kdec`, `errate-budget` | sector failure rate of the fixed-point C model through its front end against the float model, the same on bit-rate samples, the sweep of the decoder extrinsic share, and the loss budget from the float model to the fixed point one stage at a time (outside CI; a short run of both models and of every budget stage is in `test`) |
| `model-rfe-slip`, `model-rfe-scurve`, `model-eq-loops` | cycle slips of the front-end model counted against the written bits, 200 sectors a zone and offset sign; the timing detector's S-curve with the loop held open; sectors read through the front-end model with fixed and then adapting taps (outside CI) |
| `pnr`, `pnr-UNIT`, `equiv`, `equiv-UNIT` | place and route and equivalence, unit by unit (outside CI) |
| `xsim-props`, `gls`, `xsim-netlist` | the proved properties in the four-state simulator, one top-level test on the block's netlist, and the netlist from unknown state through reset (outside CI) |

Bench builds go through ccache where it is installed. The synthesis,
layout, simulation and equivalence tools and their targets are described in
`tools/`.

## Measured results

Each figure below names the make target that measured it. Synthesis figures
are the synthesis tool's own estimate at the slow ASAP7 corner and include the
RAM macros' area from their Liberty files (about 100,700 um2 of the block).
The SNR is defined in the plant description. The operating SNR is 0.5 dB
above the SNR at which the fixed-point C model, read through its own front
end at the top zone with sectors back to back, fails one sector in a hundred;
it is 5.06 dB, from the zone-7 point of 4.56 dB (`make errate`).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Rank of H | 3,072 | 3,072, no 4-cycle, no 6-cycle | `make code-check` |
| SRAM, depth x width of every RAM instance | under 1.5 Mbit | 1,430,528 bits in 41 instances; 2,464,256 bits on the platform's macro shapes, 46,080 of them in registers and the rest in 202 macros | `make sram` (in `make test`) |
| Decoder iteration | 432 cycles without stalls | 421 cycles, output pass about 160 | `make test-ldpc_decode` |
| Detector pass | about 2,420 cycles | 2,420 cycles | `make test-det_unit` |
| Detector and decoder against the C model | bit-exact | bit-exact on every written field | `make test-model_det test-model_ldpc` |
| Equalizer adaptation against the C model | bit-exact | every coefficient of every word and `LAST_MSE` of every sector equal, through hold, erasures, `LMS_EN` toggled and a bank switch (seeds 1 and 2) | `make test-eq_lms` |
| Adaptation with the gain and timing loops, front-end model at 24 dB, PW50/T 0.9 and 1.15, zones 0 and 7, +-0.1% | adapted squared error below the fixed taps', no sector lost | worst adapted `LAST_MSE` 0.14 to 0.49 of the fixed taps' over 6 sectors a case; over 40 sectors a case and seeds 1 to 4, one slipped sector of 1,280 | `make model-eq-loops`, `make model-eq-loops EQ_LOOPS_SECTORS=40 EQ_LOOPS_SEED=N` |
| Read front end (fe, itr, eq, sync) at the top level against the C model | bit-exact | every sample row at the same edge, the VGA code at every edge and every front-end unit port equal, zones 0 and 7 at +-0.2% offset, and through a thermal asperity, split sectors, a reset in mid-read and the range error with its clear | `make test-top_frontend_rows test-top_frontend_ta test-top_frontend_split test-top_frontend_reset test-top_frontend_range` |
| Fixed-point C model through its front end against the float model on ideal bit-centre samples, at a sector failure rate of 1e-2, PW50/T 1.0 | within 0.3 dB | missed: 1.85 dB in zone 7, with the fixed point through the front end at 4.56 dB (80, 33, 28 and 24 failures of 3,000 at 4.4, 4.5, 4.6 and 4.7 dB, back to back) and the float model at 2.71 dB (2.70 to 2.72 dB); 0.98 dB in zone 0, at 3.69 dB (59, 44, 35 and 21 of 3,000 at 3.2, 3.4, 3.6 and 3.9 dB); the previous timing recovery gave 5.20 and 4.11 dB | `make errate ERRATE_FIXED_SNRS="4.4 4.5 4.6 4.7" ERRATE_FLOAT_SNRS=`, `make errate ERRATE_ZONE=0 ERRATE_FIXED_SNRS="3.2 3.4 3.6 3.9" ERRATE_FLOAT_SNRS=`, float points from `make errate` |
| Loss budget from the float model to the fixed point, stage by stage (plant description, loss budget) | | on the previous timing recovery: timing recovery 1.19 dB (zone 0) and 1.05 dB (zone 7) of gaps of 1.41 and 2.50 dB; in zone 7 the ADC rate of 1.14 samples a bit 0.72 dB and the CTLE at its reset code 0.57 dB; interpolator, front-end loops, equalizer rounding, detector and decoder 0.10 dB or less each | `make errate-budget` |
| The same without the front end, on bit-rate samples, one pass and 50 iterations | | 0.06 dB (fixed 5.40 dB, float 5.34 dB, 400 sectors a point) | `make errate-bitrate ERRATE_SECTORS=400 ERRATE_SEED=2` |
| Cycle slips of the front-end model at 5.9 dB, 200 sectors for each zone extreme and offset sign | none | none of 200 in zone 0 at either sign; 2 of 200 in zone 7 at +0.2% (one flagged, one that slipped back before the postamble) and 1 at -0.2%, flagged; refined frequency error 0.042% to 0.044% RMS; residual timing error of the unslipped sectors 0.026 to 0.028 bit RMS | `make model-rfe-slip` |
| Timing acquisition load, from random phase and +-0.2% offset, both zone extremes | within the 128-bit preamble | preamble bits 101 to 106; on a continuation's 64-bit resync field bits 54 and 61 (seeds 1 to 4) | `make seeds-itr_acquisition SEEDS="1 2 3 4"` |
| Residual timing error | under 5% RMS of a bit | 0.4% to 0.8% over the data field; 0.1% to 3.6% over the end of the preamble and SM1, and up to 3.5% over bits 112 to 143 from the start of a continuation's resync field, which are early data (seeds 1 to 4) | `make seeds-itr_acquisition SEEDS="1 2 3 4"` |
| Interpolator error at 0.4375 of the sample rate | | 0.044 to 0.048 of the amplitude, every output equal to the bench's model of the arithmetic (seeds 1 to 4); 0.038 for the rounded table over all fractions; the eight-tap cubic it replaced gave 0.270 | `make seeds-itr_interp_band SEEDS="1 2 3 4"`, `make farrow-gen` |
| Sectors written and read back through the plant at 17.8 dB, PW50/T 1.0, random phase and up to +-0.2% offset | every sector as written | 28 of 28 clean with the written payload; the 7 read with a wrong LBA were failed by the CRC with zero syndrome (seeds 1 to 7) | `make test-top_readback` |
| Sectors read back at the operating SNR | every sector that decodes as written | 12 of 12 corrected with the written payload; the 3 read with a wrong LBA failed on the CRC (seeds 1 to 3, 5.06 dB) | `make test-top_readback_operating` |
| 200 back-to-back sectors at 2.8 Gb/s at the operating SNR | none dropped, reordered or miscorrected, failed sectors within the 1e-2 point, occupancy reported | 200 delivered once and in order, none lost, all 200 corrected with the written payload, none flagged `cycle_slip` or released by force; 1.00 detector passes and 4.55 iterations a sector on average (4 to 6); decoder occupancy 35.9%, detector 45.3% (seed 1, zone 7, -0.14% offset, 5.06 dB, 295 s) | `make load-long` |
| Thermal-asperity pop of four units mid-sector | span covers the pop, loops held, next sectors unharmed | flag and guard 252 to 361 cycles, span 1,264 to 1,816 bits over the pop, popped sector corrected in 2 or 3 iterations, following sectors clean, no equalizer update inside the hold (seeds 1 to 8, and 1 and 2) | `make seeds-top_case_ta SEEDS="1 2 3 4 5 6 7 8"`, `make test-top_adapt_ta` |
| Servo track and wedge numbers and position error, zones 0 and 7 at +-0.2% | exact numbers, position error within 0.06 | every number exact; worst position error 0.027, RMS 0.008 to 0.010 (seeds 1 to 8 and 11 to 14) | `make test-top_servo top_servo_SEEDS="1 2 3 4 5 6 7 8"` |
| Line and branch coverage of `rtl/` | 90% each | 98.4% of lines (4,055 of 4,121) and 98.6% of branches (1,452 of 1,472) over 180 seed runs; all 76 cover properties hit | `make coverage` |
| Formal proofs | ordering, ownership, nothing lost or duplicated, progress within a bound | all eight pass: the FIFO (depth 4), the sector buffer's ownership, the formatter's framing and the scheduler's delivery, order, ownership and release bound at the block's queue of 8 entries and at 4 entries (3 slots), unbounded by induction at depth 10, and the cover tasks of the formatter and of both scheduler sizes; the 8-entry scheduler proof took 255 s and the whole target 9 min 53 s with one job at a load of 10 to 17 | `make formal` |
| One top-level test on the block's synthesized netlist, and the netlist from unknown state through reset | passes; every control output known after reset | `top_readback` seed 1 passed on the 1,201,931-cell netlist in 178 s; every control output known after reset | `make gls`, `make xsim-netlist` |
| Whole block at 400 MHz | 2,500 ps with 125 ps to spare | met with 129 ps to spare, 271,175 um2, 1,201,931 cells, the latest path inside a CORDIC stage of the interpolator's acquisition | `make synth-flw_top` |

Cell area per unit from `make synth-UNIT` (for example `make synth-flw_det`).
Synthesis aims at the clock period less the 125 ps that layout is expected
to take, so that the estimate keeps that margin rather than trading it for
area. Units not changed since the previous table keep its figures.

| Unit | Area (um2) | Cells | Slack at 2,500 ps |
|---|---|---|---|
| `flw_det` | 94,682 | 662,051 | 131 ps |
| `flw_buf` | 97,512 | 45,569 | 230 ps |
| `flw_ldpc` | 58,656 | 356,035 | 313 ps |
| `flw_itr` | 7,048 | 49,658 | 197 ps |
| `flw_wr` | 4,132 | 29,315 | 461 ps |
| `flw_eq` | 3,410 | 23,963 | 126 ps |
| `flw_sched` | 3,393 | 23,544 | 201 ps |
| `flw_regs` | 1,549 | 10,835 | 703 ps |
| `flw_sync` | 1,296 | 8,767 | 716 ps |
| `flw_fmt` | 685 | 5,270 | 862 ps |
| `flw_servo` | 567 | 3,942 | 427 ps |
| `flw_fe` | 460 | 3,405 | 273 ps |

The buffer's and decoder's areas are mostly RAM macros.

Place and route runs from one configuration and one constraint file
(`syn/config.mk`, `syn/flw.sdc`) at the WC and BC corners (`make pnr-UNIT`;
`tools/` gives the flow). Port delays are given from the clock at the
design's first register, so that once the clock tree is built both ends of a
port path see its insertion delay. Units under 40,000 cells in synthesis are laid
out whole. The decoder and the detector are laid out module by module, and the
whole block has not been laid out. Every row below has every net routed and
no router DRC violation. Slacks are in ps, and each routed netlist is proved
against its RTL with `make equiv-UNIT EQUIV_ROUTED=1`.

| Unit or module | Cells | Macros | WC setup | WC hold | BC setup | BC hold | Routed netlist against RTL |
|---|---|---|---|---|---|---|---|
| `flw_fe` | 3,701 | 0 | 386.2 | 40.7 | 1,209.6 | 33.1 | equivalent |
| `flw_servo` | 4,352 | 0 | 855.4 | 34.6 | 1,708.3 | 21.9 | equivalent, in one step (26 s) and module by module |
| `flw_fmt` | 5,960 | 0 | 1,619.1 | 56.9 | 1,814.0 | 33.5 | equivalent |
| `flw_sync` | 11,074 | 0 | 909.6 | 53.6 | 1,321.1 | 23.1 | equivalent |
| `flw_regs` | 12,599 | 0 | 997.1 | 35.0 | 1,297.4 | 27.4 | equivalent |
| `flw_eq` | 26,343 | 0 | 555.9 | 53.9 | 1,297.9 | 24.4 | equivalent |
| `flw_sched` | 26,087 | 0 | 1,039.2 | 63.6 | 1,531.8 | 27.1 | equivalent |
| `flw_wr` | 30,793 | 0 | 972.4 | 46.8 | 1,332.2 | 28.8 | equivalent |
| `flw_itr` | 52,066 | 0 | 374.5 | 29.0 | 1,216.4 | 21.0 | equivalent with x as don't-care only (61 s) |
| `flw_buf` | 75,356 | 138 | 1,470.2 | 14.0 | 1,646.0 | 12.6 | equivalent |
| `flw_det_bm` | 29,311 | 0 | 425.3 | 33.5 | 1,244.5 | 30.3 | equivalent |
| `flw_det_bm`, acquisition form (`PREDICT=0`) | 5,968 | 0 | 892.7 | 40.0 | 1,463.3 | 30.9 | equivalent |
| `flw_det_const` | 4,350 | 0 | 762.9 | 69.4 | 1,401.1 | 41.5 | equivalent |
| `flw_det_acs` | 6,548 | 0 | 311.3 | 63.8 | 928.3 | 43.5 | equivalent |
| `flw_det_llr` | 3,198 | 0 | 903.5 | 39.0 | 1,470.9 | 24.0 | equivalent |
| `flw_det_store` | 10,797 | 0 | 1,013.6 | 55.0 | 1,261.8 | 24.5 | equivalent |
| `flw_ldpc_shifter` | 18,866 | 0 | 1,327.5 | 139.0 | 1,662.9 | 93.9 | equivalent |
| `flw_ldpc_sum` | 34,069 | 0 | 1,064.3 | 87.2 | 1,547.8 | 63.5 | equivalent |
| `flw_ldpc_cnu` | 28,414 | 0 | 1,386.5 | 58.1 | 1,697.2 | 37.9 | equivalent |
| `flw_ldpc_syndrome` | 25,553 | 0 | 1,306.2 | 35.8 | 1,665.2 | 32.8 | equivalent |
| `flw_det_pass` | 15,918 | 0 | 1,028.7 | 63.1 | 1,386.4 | 31.2 | equivalent |
| `flw_det_window` (engine 0) | 4,563 | 5 | 1,408.3 | 33.1 | 1,458.0 | 26.5 | equivalent |
| `flw_ldpc_pipe` | 22,294 | 0 | 950.9 | 28.1 | 1,353.1 | 20.1 | equivalent |
| `flw_ldpc_ctrl` | 1,472 | 0 | 1,411.8 | 60.6 | 1,458.1 | 35.1 | equivalent |
| `flw_ldpc_rebuild` | 21,925 | 0 | 739.6 | 178.0 | 1,122.0 | 139.2 | equivalent |
| `flw_ldpc_bank` at 128 of its 256 rows (`ROWS=128`) | 47,967 | 4 | 722.5 | 42.9 | 1,113.6 | 25.1 | equivalent |

The decoder's group bank
(check-state and edge-sign banks, message rebuild and shifter input register)
is 82,637 cells at full size, so it is laid out at half its rows from the same
RTL parameter; the full size did not route clean (known issues). The
detector's pass control and each engine's window logic, and the decoder's
control pipeline, normalization table, own-message bypass, layer parity and
LLR requests, are modules of their own (`flw_det_pass`, `flw_det_window`,
`flw_ldpc_pipe`), so that the units' tops hold only instances. Not laid out:
the backward form of `flw_det_acs`, the other engines' parameters of
`flw_det_store` and `flw_det_window`, and the decoder's bank at full size.
The whole synthesized decoder is proved against its RTL (`make
equiv-flw_ldpc`, 374 s), and the detector as a shell with its engines and
laid-out modules apart.

## Known issues

Each line is a missing feature, an unmet target, a failing test or a known
weakness, with its reason. The failing tests are listed in
`dv/known_failures.txt`, which CI reports apart.

- The 0.3 dB target between the fixed-point and the float model is missed after two attempts in this release, the 14-tap quartic interpolator and the least-squares refinement on five preamble and gap-tone windows, and four before them on the tracking loop. Through its own front end the fixed-point model reaches a sector failure rate of 1e-2 at 4.56 dB in zone 7 and 3.69 dB in zone 0, 1.85 and 0.98 dB above the float model on ideal bit-centre samples (`make errate`; the float points were not run again, because the float model does not run the front end). The release before gave 5.20 and 4.11 dB. The loss budget (`make errate-budget`, measured on the previous timing recovery) explains most of the rest: in zone 7 the ADC rate of 1.14 samples a bit costs 0.72 dB even with ideal interpolation at the known timing, and the CTLE at its reset code with the reset equalizer 0.57 dB, so with known timing zone 7 stays about 1.5 dB from the float model. Those are choices of the analog front end, the CTLE code per zone and the equalizer, not of the interpolator (0.05 dB) or the fixed-point detector and decoder. Timing recovery now costs about 0.2 to 0.3 dB in zone 7 (runs of the runner by hand with `--timing known`, not a make target), but above the 1e-2 point nearly every failure is a slip, so the failure rate falls slowly (24 of 3,000 at 4.7 dB in zone 7, 21 at 3.9 dB in zone 0) and neither interval closes above its point. At 4.4 dB in zone 7 most failed sectors are released by force rather than slipped, so the decoder's throughput starts to set the point there. The budget has no row for adapted taps, and it was not run again on the present timing recovery.
- `top_load` and `make load-long` pass at the operating SNR of 5.06 dB with no failed sector on seed 1, but the 1e-2 point sits where slips set the failure rate (about 1% at 4.5 to 4.7 dB in zone 7 in `make errate`), so another seed may fail a sector by a slip. Seeds other than 1 were not run at 5.06 dB.
- The detector offset of 48 (`ITR_CFG`) was tuned on the reset equalizer and target at PW50/T 1.0; other channels may want another value. It is dropped while `LMS_EN` is set, because an adapting equalizer nulls the detector's mean and the offset then walks the loop and the taps; with `LMS_EN` cleared after adaptation it applies again on the adapted taps, which has not been measured. The delay compensation of the tracking loop assumes a detector slope of 512 per bit and a lag of 18 cycles, and its gears were set on the reset equalizer at PW50/T 1.0. The acquisition loads about 0.06 bit before the new lock point.
- The five-window refinement assumes that the preamble starts between 8 bits before and 4 bits after the cycle after the read gate, as the interface section asks. A gate placed outside that window loads a wrong refinement.
- The error-rate harness leaves out precompensation, jitter and nonlinear transition shift, keeps the noise predictors at their reset values, and times the scheduler by its specification rather than cycle by cycle. The plant's band-limited noise is about 0.4 dB quieter half-way between bit instants than at them, so it is not quite white up to half the bit rate.
- The release for an LLR array lets the oldest sector give way to an easier one behind it only while the fill is at least 47 rows below both the last-pass and the release row (rows 0 to 11 with the reset rows), a constant set by the return time at 2.8 Gb/s that ends the rule up to about 20 rows early in slower zones. With two hard sectors in a row an easy sector can still be released after one pass while it waits for the decoder (zones 0 to 4 with limits of 2 passes and 15 or 20 iterations a round), and in the review's case of a younger sector holding the decoder the rule now stops the wrong release but saves no sector (review rows 19 and 20). The return time of review row 18 is measured on the scheduler bench's stand-in engines only (1,240 to 1,274 cycles, 33 to 34 rows, `make test-sched_llr_release_timed`), and no timed run reaches a release in `WAIT_LDPC`, whose return the section puts at up to 1,650 cycles. A formal cover of this release was not reached within 19 cycles; `sched_llr_release*` and `top_llr_release` reach it in simulation.
- The servo fields have no check bits, and the specification gives the checks the controller must make on track and wedge numbers. The address-mark search still uses the sample choice of the preamble, so at 0.2% offset its last bits are read up to 0.74 samples from their centres, and the unit's real limit lies at about 0.25 to 0.3% (one missed mark and one wrong first pair in hand runs of the unit bench at 0.3%).
- A sector read 2% off frequency in zone 0, beyond the loop's range of 0.78%, ends `failed` with `cycle_slip` and the range error at -2% in all 6 sectors of seeds 1 and 2, and `truncated` at +2% with the range error in 1 of 6 (`make test-top_case_range`). The model comparison of the same reads on seed 1 shows no mismatch and the same 0 of 3 and 3 of 3 (`make test-top_frontend_range`). The specification does not say that an offset beyond the range raises the error in every sector, so the test asks only that it fires once in the run. A sector read 1% off frequency in zone 0 no longer reaches the range error at all (0 of 12 sectors over seeds 1 and 2 of the earlier 1% stimulus of `make test-top_case_range`). There is no lock detector.
- The range error is raised only by a tracking update that reaches the clamp, and the specification does not say that an offset beyond the loop's range raises it in every sector: at +2% in zone 0 it fires in 1 of 6 sectors (`make test-top_case_range`), and the other sectors end `truncated` without it.
- In `make model-rfe-slip` at 5.9 dB one of the three zone-7 slips in 400 sectors slipped back before the postamble and was not flagged `cycle_slip`.
- The detector is 94,682 um2 against an aim of 90,000 (`make synth-flw_det`), after two attempts. The 16 branch-metric units of the forward and backward recursions are 56,500 um2 of it, and their scale and predictor products can't be cut without changing every output. Storing the branch metrics between the recursions would take at least 14,000 bits per engine, while 69,472 bits are left under the SRAM limit, and in registers the store would be larger than the units it replaces.
- The decoder's check-state banks (4 x 3,840 bits, 15,360 bits each) are built from registers, because on the platform's macros each would take 84 register-file macros using 4 of their 32 rows. The macro shapes put 2,464,256 tiled bits behind the 1,430,528 logical ones.
- Every unit keeps 125 ps of margin in the synthesis estimate because synthesis aims at 0.95 of the clock period; the units with thin margin reached it that way, not by pipelining.
- In reset the VGA code takes the constant 0x80, which is the reset value of `VGA_INIT`, rather than reading the field, because the register bank takes its reset values at the same edge.
- Place and route: the whole block has not been laid out, and the decoder's group bank only at half its rows. Laid out whole (256 rows, eight macros), the bank left 476 router violations with the macro placer and 627 with its macros placed in two rows by a trial script (`make pnr-flw_ldpc_bank flw_ldpc_bank_PARAMS=`), in both runs at the pin edges of two macros, so the full bank has no routed timing or proof. The synthesis tool reads the port delays' register reference only as the clock itself.
- Equivalence: the routed `flw_itr` is proved only with x as don't-care; with x fully checked an earlier run gave no answer within 5,066 s of 5,400 s, which is a failure. Its gearbox and interpolator read arrays at indices that stay in range only by invariants of the whole unit, so proving its modules apart does not close either. The whole synthesized decoder is proved against its RTL (`make equiv-flw_ldpc`, 374 s). The flat detector gave no answer in 1,800 s earlier, and the detector is proved as a shell with its engines and its laid-out modules apart.
- Mutant `servo-002` is waived on reasoning only (equal operands give a zero quotient whatever the sign); an equivalence proof of the divider does not close on its sign register. `eq-006` and `itr-005` are equivalent and proved so by their proofs in `dv/mutants/`.
- The proofs leave out the read data returning from the buffer to the ports, the formatter's descrambled data and CRC, and FIFOs of other sizes than depth 4 and width 8; their strengthening invariants are checked only in the proofs. A proof stopped by its CPU limit is reported as failed with the engine's error rather than as a time-out, because the solver is killed under the proof engine; it still fails the target. The netlist runs are functional, without timing, on one seed.
- The front-end comparison with the C model (`+rfe_compare`) is registered through a thermal asperity, split sectors, a reset in mid-read and the range error with `STAT_CLEAR` (`top_frontend_*`), but it compares the front end's output samples only while they are valid, which the specification leaves free otherwise. It does not detect a capture-side mode delay in the model that is 3 edges off the RTL's `TRACK_DELAY`: `top_frontend_rows` and `top_case_split +rfe_compare` passed with the model's delay at 27 and at 33 against the RTL's 30 of that time.
- Up to about 0.16 unit of a thermal-asperity pop is left to the slow baseline loop when the guard ends.
- Both thermal-asperity pops of `top_case_ta_preamble` clip the ADC, so the popped sectors usually fail; a weaker pop did not raise the flag, and no test shows a sector decoding under a flagged pop over its preamble.
- Coverage: the CRC-64 matrix functions run only while the simulator builds its model, so `flw_crc64` reads 3 of 29 lines, and they stay counted. Verilator puts no points in functions declared inside packages, and expression and toggle coverage are not collected.
- The detector's acquisition recursion forms its branch costs without noise prediction, with the mean of the pattern scales and no bias (detector section), which took the unit from 122,904 to 94,682 um2. Its output is bit-identical to the full form at the reset predictor, bias and scale settings that every test and error-rate run uses. Its effect with programmed predictors, and under strongly pattern-dependent media noise, has not been measured by a committed run.
- The payloads of sectors released by force are not compared with the C model at the top level, because the top-level bench has no detector or decoder model.
- LMS adaptation updates one coefficient per valid word (the pair next to the cursor as one), which is one per cycle only at the highest word rate; at the top level a round takes 21 to 36 cycles. The cursor tap is held at tap 8, so a tap set loaded through a bank must keep its largest tap there, and that place is not a register field. The outer taps and the target still adapt, so the phase can drift slowly: in 40-sector runs of the front-end model over seeds 1 to 4, one sector of 1,280 slipped after the phase had sat about 0.2 bit off for 17 sectors (`make model-eq-loops EQ_LOOPS_SECTORS=40`). `flw_eq` keeps 126 ps of slack, 1 ps above the synthesis margin.
- A stray write packet is drained while the next sector's preamble is written, so that sector can underrun (as specified).
- The top-level training tests `top_train_enable`, `top_train_bank`, `top_train_read`, `top_train_skip`, `top_train_reset` and `top_train_erasure` fail on seed 1 (run by hand on the bench of this release) on their own expected write-back, while the trainer monitor finds every write-back equal to the C model's. They expect a pass at `TAP_STEP` and `VAR_STEP` 15 to leave each touched pattern at the table entry of its loaded scale, and the edge scales at `VAR_STEP` 12 to move only for a bit of a pop. With the variance in 2^-19 units no step size holds it still (C model: the reset scale 64 trains to 65 in 8 rows at step 15, the edge scales 74, 81, 88 and 97 move by one or two entries in 16 rows at step 12). Their expected sets need the trainer's arithmetic. Their other seeds were not run, and `top_train_load` passed on seed 1.
- Trained predictors gave no gain in the error-rate runs that were made (`make errate-train` at single points of 400 sectors, plant description, Trained predictors): near the 1e-2 point both sets fail the same slipped sectors, and below it the trained set lost with K_EXT 2 (195 of 400 sectors against 37 at 3.0 dB in zone 0, 28 against 17 at 5.5 dB on the jitter plant). At 3.0 dB its scales of 91 to 108 ask for a K_EXT near 3, and with 3 it failed the same 37 sectors as the reset set. The gain in dB at the 1e-2 point was not measured.
- CI time: the aim of ten minutes on 8 cores is not met. `.ci/run` on a clean clone of this release, with an empty ccache and an empty HOME, took 13.4 minutes (805 s) on the 8-core machine with nothing else running: lint and elaboration clean, 180 test runs passed, coverage met, 8 proofs passed, and of the mutants 35 killed, 2 proved equivalent and 1 waived. A 2-core machine has not been timed; from the CPU time of earlier runs it is estimated at 65 to 75 minutes, inside the 120-minute limit. Every bench is built with coverage counters, which about double the run time of the RTL.
