# Fleawort-RDC

Fleawort-RDC is a read/write channel for perpendicular-recording hard drives.
It takes 4 KB sectors at zone rates of 1.6 to 2.8 Gb/s on one 400 MHz clock,
with a QC-LDPC write path, all-digital interpolated timing recovery, a
16-state noise-predictive soft detector and a layered min-sum decoder with
global iterations. The RTL is SystemVerilog, and the specification is in
`doc/` (start with the interface specification).

It holds every unit of the specification, release 1.0's, with three changes
since: the timing recovery forms its timing error on a short path of its own,
the C model has a floating-point build of the whole read chain and the
drive's calibration settings for the error-rate target, and the detector
trains its noise predictors on decoded sectors (the first later-work
feature). Training is built, wired, tested at the top level and laid out,
and its gain is small: 0.07 dB on AWGN and about 0.2 dB on a plant with
jitter noise in zone 7, none where slips set the error rate. The measured results and the layout and
proofs are below, and the targets the block misses and its open items are in
the known-issues list at the end.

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
| `flw_itr` | Fourteen-tap quartic Farrow interpolator whose sub-filters are formed once per input sample and shared by the outputs of a cycle, feed-forward phase and frequency acquisition over two preamble windows 64 bits apart refined by a least-squares line through five preamble and gap-tone windows, reacquisition on a resync field with the frequency held across the wedge, Mueller-Muller proportional-integral tracking on a short path of its own (a three-tap pre-filter per zone on the interpolator's outputs before the gearbox, a sign slicer, 12 cycles from a step to the first step it changes), gains scaled to the bit period, every step still in flight taken off the timing error, a second gain gear after a register number of outputs, a load offset onto the loop's lock point, output-count invariant and loop-range error |
| `flw_eq` | 16-tap FIR toward a 3-tap monic target, both adapted by LMS through one shared gradient multiplier with the cursor tap held and its two neighbours moved together, decision-feedback slicer, error sums for the front-end loops, squared-error statistic over exactly the data field |
| `flw_sync` | Mode sequencer, SM1, SM2 and resync marks with a Hamming threshold, data-field rows, postamble check, split and truncated sectors, erasure span |
| `flw_buf` | Three slots of sample and LLR arrays in single-port RAMs built from the platform's macros, routed by owner |
| `flw_det` | 16-state max-log-MAP detector with pattern-dependent noise prediction, eight radix-4 engines over 64-bit windows read from stacks at fixed places, a-priori input on later passes, LMS training of the 16 predictors on the samples and decoded bits of corrected sectors, with forwarding between updates of one pattern |
| `flw_ldpc` | Layered normalized min-sum on a 12 x 144 base matrix of 256 x 256 circulants, one circulant per cycle, no a-posteriori memory, exact syndrome |
| `flw_sched` | Eight-entry in-order sector sequence, array ownership with acknowledgement, global iterations, early stop, forced release, a training pass for a corrected sector on the idle detector |
| `flw_fmt` | Descrambler, CRC check, AXI4-Stream output with per-sector status |
| `flw_servo` | Servo address mark, Gray track and wedge numbers, burst DFT and position error |
| `flw_regs` | APB4 registers, four banked parameter groups switched at sector boundaries, the write-back of trained predictors at the sector boundary with a bank switch taking precedence, training counters, the timing path's pre-filter taps per zone, statistics with an occupancy window, interrupts |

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
| `load-long`, `sweep-long`, `train-load-long` | 200 back-to-back sectors, 50 sectors at each zone extreme and offset sign, and 200 sectors read without and then with predictor training (outside CI; `top_load`, `top_sweep` and `top_train_load` are their short versions) |
| `errate`, `errate-known`, `errate-live`, `errate-ctle`, `errate-train`, `errate-bitrate`, `errate-kdec`, `errate-budget`, `errate-chain-predictors` | sector failure rate of the fixed-point C model against the floating-point build of the same read chain in zones 0 and 7 at the drive's settings (`ERRATE_SETTINGS` calibrated, reset or bench), the fixed point with known timing, with adaptation live, the CTLE sweep that chooses each zone's code, trained against reset predictors (and the floating-point chain with the trained set, `errate-chain-predictors`), the same on bit-rate samples, the sweep of the decoder extrinsic share, and the loss budget one stage at a time (outside CI; short runs are in `test`) |
| `model-rfe-slip`, `model-rfe-draws`, `model-rfe-hold`, `model-rfe-scurve`, `model-eq-loops` | cycle slips of the front-end model counted against the written bits (`RFE_SLIP_TRACKS` tracks of 5 sectors a zone and offset sign, `RFE_SLIP_GAP` bits apart); the draws of slipped sectors replayed at other SNRs; slips with the refined frequency error forced; the timing detector's S-curve and hold ranges with the loop held open; sectors read with fixed and then adapting taps (outside CI) |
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
end at the top zone with sectors back to back, fails one sector in a hundred.
It is 4.87 dB, from the zone-7 point of 4.37 dB on the short timing-error
path at the reset settings, at which the testbench reads (plant description,
Operating point).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Rank of H | 3,072 | 3,072, no 4-cycle, no 6-cycle | `make code-check` |
| SRAM, depth x width of every RAM instance | under 1.5 Mbit | 1,430,528 bits in 41 instances; 2,464,256 bits on the platform's macro shapes, 46,080 of them in registers and the rest in 202 macros | `make sram` (in `make test`) |
| Decoder iteration | 432 cycles without stalls | 421 cycles, output pass about 160 | `make test-ldpc_decode` |
| Detector pass | about 2,420 cycles | 2,420 cycles | `make test-det_unit` |
| Detector and decoder against the C model | bit-exact | bit-exact on every written field | `make test-model_det test-model_ldpc` |
| Predictor trainer against the C model's trainer | bit-exact | every trained set equal after every pass, with back-to-back updates of one pattern, stops, loads and taps at both rails (seeds 1 to 3); at the top level a monitor runs the C model's trainer on every training pass of every `top_train*` test and compares every write-back; in `top_train_converge` all 6 write-backs of each of seeds 1 and 2 are equal | `make test-det_train`, `make test-top_train_converge` |
| Training from reset predictors on jittered media against the bench's least-squares fit of the same samples | trained set within the fit's tolerance | met on seeds 1 and 2: every pattern's taps and scale inside the tolerance, with the taps kept in 2^-18 and the variance in 2^-19 units; later sectors decode with the trained set | `make seeds-top_train_converge SEEDS="1 2"` |
| Training at the top level: enable and bank switch at a write-back, APB read in its cycle, failed, forced and pressured sectors, a pop and a wedge in a trained sector, reset in a pass, a pass stopped by pressure, a pass ending in a boundary cycle, the load at reset | outcomes of the interface and scheduler sections | the six tests of enable, bank, read, skip, erasure and reset pass on seeds 1 and 2 (12 runs), each expected set taken from the C model's trainer fed the logged rows of its passes and checked to differ from the loaded set where a write-back is due; a pass stopped by pressure after 12 of 144 rows writes back the model's set for those rows (`top_train_stop`, seeds 1 and 2); the load of the working set at reset and an access in the first cycle after it pass (`top_train_reset_load`, seeds 1 and 2); `top_train_boundary` is a known failure: every read of the active set around the write-back returns the specified value, but a later sector ends with `no_sync`; 20 back-to-back sectors with training at 4.87 dB pass | `make test-top_train_enable test-top_train_bank test-top_train_read test-top_train_skip test-top_train_erasure test-top_train_reset test-top_train_stop test-top_train_reset_load test-top_train_boundary test-top_train_load` |
| 200 back-to-back sectors with training, zone 7, 4.87 dB | delivered once and in order | all 200 delivered in order in both reads, 196 trained on and 3 skipped, 4.67 iterations a sector against 5.09 without, 1,053 cycles of delay added on average; known failure: without training 2 sectors corrected with `cycle_slip`, with training 1 failed with `cycle_slip` and 3 corrected with it | `make train-load-long` |
| Trained against reset predictors, 1,000 sectors a point, trained set read at `K_EXT` 3 and `K_AP` 21 after 20 training sectors at `TAP_STEP` 4 and `VAR_STEP` 10 | a gain in dB at the 1e-2 point | AWGN zone 7: 4.30 against 4.37 dB, gain 0.07 dB (0.02 to 0.13 dB); jitter plant zone 7: 6.21 against 6.44 dB, 0.23 dB (intervals open); AWGN zone 0: 3.12 against 3.22 dB (open, resting on 2 sectors); jitter plant zone 0: 0.01 dB (-0.76 to 0.77 dB), both crossings set by slips | `make errate-train ERRATE_SECTORS=1000` with `TRAIN_ZONES` and `TRAIN_PLANTS` one curve at a time (plant description, Trained predictors) |
| Scheduler proofs with the training pass | ownership, order, nothing lost, release bound | pass at 4 entries (98 s) and at the block's 8 entries (600 s), covers reach a delivery after training and a stopped training pass at step 13 | `make formal-sched formal-sched8 formal-sched_cover formal-sched8_cover` |
| Equalizer adaptation against the C model | bit-exact | every coefficient of every word and `LAST_MSE` of every sector equal, through hold, erasures, `LMS_EN` toggled and a bank switch (seeds 1 and 2) | `make test-eq_lms` |
| Adaptation with the gain and timing loops, front-end model at 24 dB, PW50/T 0.9 and 1.15, zones 0 and 7, +-0.1% | adapted squared error below the fixed taps', no sector lost | worst adapted `LAST_MSE` 0.14 to 0.49 of the fixed taps' over 6 sectors a case; over 40 sectors a case and seeds 1 to 4, one slipped sector of 1,280 | `make model-eq-loops`, `make model-eq-loops EQ_LOOPS_SECTORS=40 EQ_LOOPS_SEED=N` |
| Read front end (fe, itr, eq, sync) at the top level against the C model | bit-exact | every sample row at the same edge, the VGA code at every edge and every front-end unit port equal, zones 0 and 7 at +-0.2% offset, and through a thermal asperity, split sectors, a reset in mid-read and the range error with its clear | `make test-top_frontend_rows test-top_frontend_ta test-top_frontend_split test-top_frontend_reset test-top_frontend_range` |
| Fixed-point C model against the floating-point build of the same read chain (sinc interpolation in place of the Farrow filter, floating-point loops, equalizer and LLRs, one pass of 50 iterations, each sector alone), each closed loop on its own plant with the same draws, at the calibrated settings (CTLE code per zone from a sweep, equalizer and target trained and frozen), sector failure rate 1e-2, PW50/T 1.0 | within 0.3 dB | on the short timing-error path: zone 7 met, gap 0.20 dB (0.16 to 0.23 dB; fixed 3.87 dB back to back, floating point 3.67 dB), the fixed point's failures there being sectors released by force under the back-to-back load; zone 0 -0.36 dB (fixed 3.20 dB, floating point 3.56 dB, both intervals open, every failure of either build slipped); at the reset settings zone 7 0.16 dB (0.09 to 0.21 dB; 4.37 and 4.21 dB); the floating-point points used the 256-tap sinc | `make errate ERRATE_CHAIN_SECTORS=1000`, runner lines in batches (plant description, Error-rate target) |
| Floating-point chain with the predictor set that the fixed point trains, zone 7, reset settings | | 4.09 dB (interval open) against 4.21 dB with the reset predictors, 0.12 dB lower | `make errate-chain-predictors ERRATE_CHAIN_SECTORS=1000` |
| Fixed point on the short timing-error path at the reset settings, 3,000 sectors a point | | zone 0 3.05 dB (2.99 to 3.19 dB; 456, 35 and 19 failed at 2.9, 3.0 and 3.2 dB); 0.5 and 1.0 dB above each point 12 and 5 failed in zone 0 (3.55 and 4.05 dB), 2 and 1 in zone 7 (4.87 and 5.37 dB), every one slipped | fixed-point lines of `make errate ERRATE_SETTINGS=reset ERRATE_FIXED_SNRS_0="2.9 3.0 3.2 3.55 4.05" ERRATE_FIXED_SNRS_7="4.87 5.37"` |
| Fixed point on the short timing-error path, zone 7 | | 4.37 dB at the reset settings (212 and 3 of 3,000 failed at 4.30 and 4.45 dB, 5 and 3 of them slipped); at the chosen CTLE code 3 with the reset equalizer 5, 3, 3 and 2 of 3,000 failed at 3.9, 4.0, 4.1 and 4.2 dB, every one slipped and released by force, so that crossing lies below 3.9 dB and was not measured | `make errate ERRATE_SETTINGS=reset ERRATE_ZONES=7 ERRATE_FIXED_SNRS_7="4.3 4.45"`, `make errate ERRATE_SETTINGS=ctle ERRATE_ZONES=7 ERRATE_FIXED_SNRS_7="3.9 4.0 4.1 4.2"` (fixed-point lines) |
| The same with known timing at 0.37 bit, 1,000 sectors a point | | 4.28 dB in zone 7 and 2.93 dB in zone 0 (interval open) | `make errate-known ERRATE_SECTORS=1000 ERRATE_KNOWN_SNRS_0="2.8 2.95" ERRATE_KNOWN_SNRS_7="4.2 4.35"` |
| Floating-point detector and decoder on ideal bit-centre samples (first stage of the loss budget) | | 2.71 dB (2.70 to 2.72 dB) | `make errate-budget` stage 1 |
| Fixed point with the equalizer adapting through the measured sectors, zone 7, release 1.0's loop | | does not reach 1e-2 from 4.0 to 4.3 dB (946 to 576 of 1,000 failed, nearly all released by force) | `make errate-live ERRATE_ZONES=7 ERRATE_SECTORS=1000` |
| CTLE code per zone from a sweep of the 16 codes, 300 sectors a code | | zone 0 code 10 (3 failed), zone 7 code 3 (1 failed); zones 1 to 6 not swept and keep code 6 | `make errate-ctle` |
| Loss budget from the float model to the fixed point, stage by stage (plant description, Loss budget) | | on the short path the stages were measured one target at a time, not by one run of `make errate-budget` (its 11 stages ran only at 30 dB on 2 sectors): from the bit-centre stage of 2.70 dB, the fixed point back to back at the reset settings 1.67 dB (zone 7), at the known timing 1.58 dB (zone 7) and 0.23 dB (zone 0), at the calibrated settings 1.17 and 0.50 dB, the floating-point chain at the calibrated settings 0.97 and 0.86 dB; the 448-tap sinc alone 0.0089 dB (zone 7) and 0.0001 dB (zone 0) | `make errate-budget` stages 1, 8 to 11, `make model-test` (sinc loss) |
| The same without the front end, on bit-rate samples, one pass and 50 iterations | | 0.06 dB (fixed 5.40 dB, float 5.34 dB, 400 sectors a point) | `make errate-bitrate ERRATE_SECTORS=400 ERRATE_SEED=2` |
| Cycle slips of the front-end model on the short timing-error path, 1,000 sectors for each zone extreme and offset sign, at the operating SNR (4.87 dB, from the reset settings' point) and at 5.9 dB | none | missed: at 4.87 dB zone 7 slipped 1 of 1,000 at each sign (both flagged), zone 0 none; in a longer run of 5,000 sectors a sign, zone 7 slipped 5 (-0.2%) and 6 (+0.2%), none of them in a first sector of a track; at 5.9 dB none of 4,000; refined frequency error 0.044% to 0.053% RMS; residual timing error of the unslipped sectors 0.023 to 0.028 bit RMS; release 1.0's loop slipped 3 of 400 zone-7 sectors at 5.9 dB | `make model-rfe-slip RFE_SLIP_TRACKS=200 RFE_SLIP_SNR=4.87`, the same at 5.9, `make model-rfe-slip RFE_SLIP_TRACKS=1000 RFE_SLIP_SNR=4.87 RFE_SLIP_ZONES=7` |
| Causes of release 1.0's slips (27 of 3,000 at 4.6 dB, 3 of 800 at 5.9 dB) | | all 30 follow the refined frequency error; none returns at 12 dB, none follows a burst of slicer errors | `make model-rfe-draws` |
| First gear's hold, refined frequency error forced, 50 sectors a point | at least 3.5 times the RMS refined error at the 1e-2 point (0.175%) | missed: 1 to 3 slipped at +-0.15% and 4 to 12 at +-0.18%, both zones; with every step in flight taken off, the proportional hold is at most the detector's peak over 2^9 (2^KP_SHIFT + 11) | `make model-rfe-hold` |
| Timing detector's S-curve with the loop held open, 5.9 dB | centred on the lock point without `DETECTOR_OFFSET` | lock point 0.375 bit (zone 0) and 0.380 bit (zone 7) after the cell start with an offset of 0; peaks +14.7 and -16.2 (zone 0), +14.0 and -18.5 (zone 7) per output, so the late side is 10% and 32% stronger | `make model-rfe-scurve` |
| Delay from a tracking step to the first step it changes | at most 12 cycles | 12 cycles, 10 of them from the accumulator's positions to the step | assertion `a_loop_delay`, `make seeds-itr_loop_delay SEEDS="1 2"` |
| Timing acquisition load, from random phase and +-0.2% offset, both zone extremes | within the 128-bit preamble | preamble bits 101 to 106; on a continuation's 64-bit resync field bits 54 and 61 (seeds 1 to 4) | `make seeds-itr_acquisition SEEDS="1 2 3 4"` |
| Residual timing error | under 5% RMS of a bit | 0.4% to 0.8% over the data field; 0.1% to 3.6% over the end of the preamble and SM1, and up to 3.5% over bits 112 to 143 from the start of a continuation's resync field, which are early data (seeds 1 to 4) | `make seeds-itr_acquisition SEEDS="1 2 3 4"` |
| Interpolator error at 0.4375 of the sample rate | | 0.044 to 0.048 of the amplitude, every output equal to the bench's model of the arithmetic (seeds 1 to 4); 0.038 for the rounded table over all fractions; the eight-tap cubic it replaced gave 0.270 | `make seeds-itr_interp_band SEEDS="1 2 3 4"`, `make farrow-gen` |
| Sectors written and read back through the plant at 17.8 dB, PW50/T 1.0, random phase and up to +-0.2% offset | every sector as written | 28 of 28 clean with the written payload; the 7 read with a wrong LBA were failed by the CRC with zero syndrome (seeds 1 to 7) | `make test-top_readback` |
| Sectors read back at the operating SNR | every sector that decodes as written | 12 of 12 corrected with the written payload; the 3 read with a wrong LBA failed on the CRC (seeds 1 to 3, zones 5, 1 and 7, 4.87 dB) | `make seeds-top_readback_operating SEEDS="1 2 3"` |
| 200 back-to-back sectors at 2.8 Gb/s at the operating SNR | none dropped, reordered or miscorrected, failed sectors within the 1e-2 point, occupancy reported | 200 delivered once and in order, none lost, all 200 corrected with the written payload, none flagged `cycle_slip` or released by force; 1.00 detector passes and 5.11 iterations a sector on average (4 to 7); decoder occupancy 39.8%, detector 45.3% (seed 1, zone 7, -0.14% offset, 4.87 dB) | `make load-long` |
| Thermal-asperity pop of four units mid-sector | span covers the pop, loops held, next sectors unharmed | flag and guard 252 to 361 cycles, span 1,264 to 1,816 bits over the pop, popped sector corrected in 2 or 3 iterations, following sectors clean, no equalizer update inside the hold (seeds 1 to 8, and 1 and 2) | `make seeds-top_case_ta SEEDS="1 2 3 4 5 6 7 8"`, `make test-top_adapt_ta` |
| Servo track and wedge numbers and position error, zones 0 and 7 at +-0.2% | exact numbers, position error within 0.06 | every number exact; worst position error 0.027, RMS 0.008 to 0.010 (seeds 1 to 8 and 11 to 14) | `make test-top_servo top_servo_SEEDS="1 2 3 4 5 6 7 8"` |
| Line and branch coverage of `rtl/` | 90% each | 98.4% of lines (4,434 of 4,504) and 98.6% of branches (1,599 of 1,621) over 218 merged seed runs; all 96 cover properties hit | `make coverage` |
| Formal proofs | ordering, ownership, nothing lost or duplicated, progress within a bound | all eight pass: the FIFO (depth 4), the sector buffer's ownership, the formatter's framing and the scheduler's delivery, order, ownership and release bound at the block's queue of 8 entries and at 4 entries (3 slots), unbounded by induction at depth 10, and the cover tasks of the formatter and of both scheduler sizes; the 8-entry scheduler proof took 255 s and the whole target 9 min 53 s with one job at a load of 10 to 17 | `make formal` |
| One top-level test on the block's synthesized netlist, and the netlist from unknown state through reset | passes; every control output known after reset | `top_readback` seed 1 passed in 763 s on a loaded machine, and every control output was known after reset, on the 1,215,699-cell netlist of this RTL before `VAR_STEP` came to reset to 10 (the block netlist was not synthesized again after that one-field change) | `make gls`, `make xsim-netlist` |
| Whole block at 400 MHz | 2,500 ps with 125 ps to spare | met: 133 ps, 273,155 um2, 1,215,699 cells, the latest path in the detector (synthesized before `VAR_STEP` came to reset to 10, which `make synth-flw_regs` gives as 414 ps for the register block); with the acquisition CORDIC at three micro-rotations a cycle the same flow gave 130 ps in one run and missed by 88 ps in an earlier one, so the figure moves with the netlist around the path | `make synth-flw_top` |

Cell area per unit from `make synth-UNIT` (for example `make synth-flw_det`).
Synthesis aims at the clock period less the 125 ps that layout is expected
to take, so that the estimate keeps that margin rather than trading it for
area. Units not changed since the previous table keep its figures. The
predictor trainer alone (`make synth-flw_det_train`) is 1,075 um2, 7,545 cells
and 1,486 registers with 132 ps to spare.

| Unit | Area (um2) | Cells | Slack at 2,500 ps |
|---|---|---|---|
| `flw_det` | 95,924 | 671,242 | 127 ps |
| `flw_buf` | 97,512 | 45,569 | 230 ps |
| `flw_ldpc` | 58,656 | 356,035 | 313 ps |
| `flw_itr` | 7,147 | 49,676 | 147 ps |
| `flw_wr` | 4,132 | 29,315 | 461 ps |
| `flw_eq` | 3,410 | 23,963 | 126 ps |
| `flw_sched` | 3,413 | 23,737 | 165 ps |
| `flw_regs` | 1,780 | 12,362 | 414 ps |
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
| `flw_regs` | 14,804 | 0 | 867.4 | 26.4 | 1,250.7 | 27.2 | equivalent (12 s) |
| `flw_eq` | 26,343 | 0 | 555.9 | 53.9 | 1,297.9 | 24.4 | equivalent |
| `flw_sched` | 26,143 | 0 | 934.2 | 57.7 | 1,510.1 | 25.9 | equivalent (66 s) |
| `flw_wr` | 30,793 | 0 | 972.4 | 46.8 | 1,332.2 | 28.8 | equivalent |
| `flw_itr` | 52,398 | 0 | 303.0 | 32.4 | 1,182.5 | 19.1 | equivalent with x as don't-care (500 s); its CORDIC alone equivalent with x fully checked |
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
| `flw_det_pass` | 17,521 | 0 | 1,018.9 | 57.4 | 1,327.1 | 30.5 | equivalent (35 s) |
| `flw_det_train` | 8,924 | 0 | 381.8 | 54.9 | 1,449.3 | 24.9 | equivalent (60 s) |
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

- The 0.3 dB target is measured against the floating-point build of the same read chain on the short timing-error path (`make errate ERRATE_CHAIN_SECTORS=1000`). It is met in zone 7 (0.20 dB at the calibrated settings, 0.16 dB at the reset settings), where the gap is the back-to-back load: the fixed point's failures near its crossing are sectors released by force, which no fixed-point rounding can remove. In zone 0 the floating-point chain crosses 0.36 dB above the fixed point, both intervals open and every failure slipped; the same 300 sectors read at 3.3 dB failed 5 in the fixed point and the same 5 and one more in the floating-point chain with either interpolator, and the cause of its extra slips was not isolated. The floating-point build runs one detector pass of 50 iterations on each sector alone, because a round that long does not fit the sector period. It shares the integer acquisition phase words, the whole-code VGA steps and the loop's phase and frequency updates with the fixed point, so errors of those do not show in the gap. Its points were measured with the 256-tap sinc, which lost 0.0137 dB in zone 7; the sinc is now 448 taps and loses 0.0089 dB, and the points were not run again with it. `make errate-budget` was not run whole on the short path (each of its 11 stages ran at 30 dB on 2 sectors only), stages 5 to 7 and stage 8 of zone 0 were not measured on it, and the budget's rows come from the separate targets named in the plant description. With the calibrated settings the trained taps of zone 7 failed 12 of 3,000 sectors at 3.9 dB against 5 with the reset equalizer at the same CTLE code. The zone 0 point at the reset settings was run at 2.9 dB as two halves of 1,500 sectors, each starting with an empty scheduler.
- The operating SNR is 4.87 dB, from the short path's zone-7 point at the reset settings, and the testbench reads there. `top_readback_operating` (seeds 1 to 3), `top_load`, `top_train_load`, `top_llr_release`, `top_sweep` and `make load-long` pass at it on their listed seeds, and other seeds were not run. `make train-load-long` and `make sweep-long` fail there and are known failures: back-to-back sectors are flagged `cycle_slip` in zone 7 (6 of the 400 reads of `make train-load-long` and 2 of the 100 zone-7 sectors of `make sweep-long`, one failed in each). The error-rate runner reads every sector from the reset state, and in the slip runner no first sector of a track slipped (0 of 4,000) against 28 of 16,000 later sectors at 4.87 dB in zone 7, while the gap between sectors made no significant difference (17 against 11 slips in 10,000 sectors at gaps of 64 and 928 bits, `make model-rfe-slip RFE_SLIP_TRACKS=1000 RFE_SLIP_SNR=4.87 RFE_SLIP_ZONES=7 RFE_SLIP_GAP=64`). The operating SNR from the error-rate runner is therefore optimistic for back-to-back reads. The step sum, the detector history, the VGA code and the offset loop carried from the previous sector were each reset in probes without removing the slips, and what protects a sector read from reset was not found (plant description, Operating point). On those runs the short path slips about 1 sector in 1,000 at the operating SNR at the offset extremes (11 of 10,000 at the default gap). At the calibrated settings the fixed-point zone-7 point is 3.87 dB, but the testbench reads at the reset CTLE code and equalizer, so its operating SNR is taken from the reset settings' point. The testbench reads at the reset CTLE code, because five top-level tests failed with the swept codes written (plant description, Drive settings). At the swept code of zone 7 the short path's failures sit on a floor of two or three slipped sectors in 3,000 from 3.9 to 4.5 dB.
- The short timing-error path misses the binding no-slip figure: at 4.87 dB each zone-7 case slipped 1 sector of 1,000, both flagged (`make model-rfe-slip RFE_SLIP_TRACKS=200 RFE_SLIP_SNR=4.87`), after two attempts, the short path with its gains, gears and taps swept in the model, and a variant that also took the frequency changes in flight off the error, which slipped more (29 of 50 at `KI_SHIFT` 9). The draws of those two slips were not recorded. The first gear holds only about 0.12 to 0.15% of refined frequency error against the 0.175% asked (`make model-rfe-hold`): with every step in flight taken off, the proportional path's hold is at most the detector's peak over 2^9 (2^KP_SHIFT + 11), and a frequency step is unseen for 12 cycles. The S-curve's late side is 10% (zone 0) and 32% (zone 7) stronger than its early side at the lock point of about 0.375 bit that the data path needs. 0.5 and 1.0 dB above each zone's point every failure is a slip, and the failure rate falls only by about a factor of 2 over the second 0.5 dB. At 4.6 dB some sectors were flagged `cycle_slip` without a slip in their output positions, which was not examined. The reset gains and taps were set on the reset equalizer and target at PW50/T 1.0.
- The five-window refinement assumes that the preamble starts between 8 bits before and 4 bits after the cycle after the read gate, as the interface section asks. A gate placed outside that window loads a wrong refinement.
- The error-rate harness leaves out precompensation and nonlinear transition shift, takes jitter only as an option of `make errate-train`, and times the scheduler by its specification rather than cycle by cycle. The plant's band-limited noise is about 0.4 dB quieter half-way between bit instants than at them, so it is not quite white up to half the bit rate. Zones 1 to 6 have not been swept for their CTLE code and keep code 6.
- The release for an LLR array lets the oldest sector give way to an easier one behind it only while the fill is at least 47 rows below both the last-pass and the release row (rows 0 to 11 with the reset rows), a constant set by the return time at 2.8 Gb/s that ends the rule up to about 20 rows early in slower zones. With two hard sectors in a row an easy sector can still be released after one pass while it waits for the decoder (zones 0 to 4 with limits of 2 passes and 15 or 20 iterations a round), and in the review's case of a younger sector holding the decoder the rule now stops the wrong release but saves no sector (review rows 19 and 20). The return time of review row 18 is measured on the scheduler bench's stand-in engines only (1,240 to 1,274 cycles, 33 to 34 rows, `make test-sched_llr_release_timed`), and no timed run reaches a release in `WAIT_LDPC`, whose return the section puts at up to 1,650 cycles. A formal cover of this release was not reached within 19 cycles; `sched_llr_release*` and `top_llr_release` reach it in simulation.
- The servo fields have no check bits, and the specification gives the checks the controller must make on track and wedge numbers. The address-mark search still uses the sample choice of the preamble, so at 0.2% offset its last bits are read up to 0.74 samples from their centres, and the unit's real limit lies at about 0.25 to 0.3% (one missed mark and one wrong first pair in hand runs of the unit bench at 0.3%).
- The range error for an offset beyond the loop's range is raised at step 1 of a preamble acquisition from the drifts of the span's two halves (timing-recovery section). It covers offsets from 0.78% to about 2.3%, and misses beyond that up to 3.9%. Near 2% a half whose drift sits close to its wrap can wrap on noise: in the front-end model at 5.9 dB 9 of 10 sectors raised it at -2% in zone 7 and 9 of 10 at +1.2% in zone 0. Continuations are not checked. In 1,600 model sectors at 2.9 and 3.5 dB and +-0.2% it was never raised (`make model-rfe-slip RFE_SLIP_TRACKS=40`). The widths of the shortened CORDIC rest on an exhaustive check of every input pair that was run outside the repository; the unit bench `itr_cordic` compares it with the specification on its own draws.
- With release 1.0's loop one zone-7 slip at 5.9 dB slipped back before the postamble and was not flagged `cycle_slip`; on the short path every slip seen was flagged.
- The detector is 95,924 um2 with the predictor trainer against an aim of 90,000 (`make synth-flw_det`; 94,682 before the trainer), after two attempts, and keeps 127 ps, 2 ps above the synthesis margin. The 16 branch-metric units of the forward and backward recursions are 56,500 um2 of it, and their scale and predictor products can't be cut without changing every output. Storing the branch metrics between the recursions would take at least 14,000 bits per engine, while 69,472 bits are left under the SRAM limit, and in registers the store would be larger than the units it replaces.
- The decoder's check-state banks (4 x 3,840 bits, 15,360 bits each) are built from registers, because on the platform's macros each would take 84 register-file macros using 4 of their 32 rows. The macro shapes put 2,464,256 tiled bits behind the 1,430,528 logical ones.
- Every unit keeps 125 ps of margin in the synthesis estimate because synthesis aims at 0.95 of the clock period; the units with thin margin reached it that way, not by pipelining.
- In reset the VGA code takes the constant 0x80, which is the reset value of `VGA_INIT`, rather than reading the field, because the register bank takes its reset values at the same edge.
- Place and route: the whole block has not been laid out, and the decoder's group bank only at half its rows. Laid out whole (256 rows, eight macros), the bank left 476 router violations with the macro placer and 627 with its macros placed in two rows by a trial script (`make pnr-flw_ldpc_bank flw_ldpc_bank_PARAMS=`), in both runs at the pin edges of two macros, so the full bank has no routed timing or proof. The synthesis tool reads the port delays' register reference only as the clock itself.
- Equivalence: the routed `flw_itr` is proved only with x as don't-care (500 s); with x fully checked the earlier layout gave no answer within 3,250 s, and the present one was not tried that way. Its CORDIC alone is proved with x fully checked. Its gearbox and interpolator read arrays at indices that stay in range only by invariants of the whole unit, so proving its modules apart does not close either. The whole synthesized decoder is proved against its RTL (`make equiv-flw_ldpc`, 374 s). The flat detector gave no answer in 1,800 s earlier, and the detector is proved as a shell with its engines and its laid-out modules apart.
- Mutant `servo-002` is waived on reasoning only (equal operands give a zero quotient whatever the sign); an equivalence proof of the divider does not close on its sign register. Mutant `det-008`, which drops the reset of the trainer's last pipeline valid, is waived on reasoning too: the load that the register block holds through reset clears that valid's input from the second reset cycle on and overwrites the one write it could gate. That makes the two waivers that the requirements allow. `eq-006` is equivalent and proved so by its proof in `dv/mutants/`. The pre-filter's mutant `itr-007` survives `itr_acquisition`, because the loop still locks with the middle tap negated, and it is given to `top_frontend_rows`, which kills it. The rows `itr-001` and `itr-005` were removed with the CORDIC lines they changed, and `itr-008` to `itr-011` cover the new CORDIC and the range check. The trainer's rows `det-011` and `det-012` were placed by hand on the fine error's lower clamp and the round to nearest even, with the operator that the project's script gives those lines, because the script's draw missed both.
- The proofs leave out the read data returning from the buffer to the ports, the formatter's descrambled data and CRC, and FIFOs of other sizes than depth 4 and width 8; their strengthening invariants are checked only in the proofs. A proof stopped by its CPU limit is reported as failed with the engine's error rather than as a time-out, because the solver is killed under the proof engine; it still fails the target. The netlist runs are functional, without timing, on one seed.
- The front-end comparison with the C model (`+rfe_compare`) is registered through a thermal asperity, split sectors, a reset in mid-read and the range error with `STAT_CLEAR` (`top_frontend_*`), but it compares the front end's output samples only while they are valid, which the specification leaves free otherwise. It does not detect a capture-side mode delay in the model that is 3 edges off the RTL's `TRACK_DELAY`: `top_frontend_rows` and `top_case_split +rfe_compare` passed with the model's delay at 27 and at 33 against the RTL's 30 of that time.
- Up to about 0.16 unit of a thermal-asperity pop is left to the slow baseline loop when the guard ends.
- Both thermal-asperity pops of `top_case_ta_preamble` clip the ADC, so the popped sectors usually fail; a weaker pop did not raise the flag, and no test shows a sector decoding under a flagged pop over its preamble.
- Coverage: the CRC-64 matrix functions run only while the simulator builds its model, so `flw_crc64` reads 3 of 29 lines, and they stay counted. Verilator puts no points in functions declared inside packages, and expression and toggle coverage are not collected.
- The detector's acquisition recursion forms its branch costs without noise prediction, with the mean of the pattern scales and no bias (detector section), which took the unit from 122,904 to 94,682 um2. Its output is bit-identical to the full form at the reset predictor, bias and scale settings that every test and error-rate run uses. Its effect with programmed predictors, and under strongly pattern-dependent media noise, has not been measured by a committed run.
- The payloads of sectors released by force are not compared with the C model at the top level, because the top-level bench has no detector or decoder model.
- LMS adaptation updates one coefficient per valid word (the pair next to the cursor as one), which is one per cycle only at the highest word rate; at the top level a round takes 21 to 36 cycles. The cursor tap is held at tap 8, so a tap set loaded through a bank must keep its largest tap there, and that place is not a register field. The outer taps and the target still adapt, so the phase can drift slowly: in 40-sector runs of the front-end model over seeds 1 to 4, one sector of 1,280 slipped after the phase had sat about 0.2 bit off for 17 sectors (`make model-eq-loops EQ_LOOPS_SECTORS=40`). `flw_eq` keeps 126 ps of slack, 1 ps above the synthesis margin.
- A stray write packet is drained while the next sector's preamble is written, so that sector can underrun (as specified).
- Training: the trainer has 1,486 registers against the plan's about 1,000, of which 1,312 are the working set of 82 bits a pattern that the finer taps and variance need (the coarser set of 66 bits missed the convergence test). A training pass reads one bit a cycle, so a pass of 144 rows takes 36,872 cycles, and training delays delivery by up to P + 1 training passes for a sector with P detector passes, not one; the scheduler section gives that bound. A sector whose last pass used the pass limit has freed its samples and is skipped, so with a pass limit of 1 nothing is trained. The scheduler proof's environment answers a stop within 4 cycles, while a stopped training pass ends 8 to 263 cycles later. The specification gives no cycle for `i_train_taken`, so the write-back's timing is checked only through APB reads of the active set. The detector's acquisition recursion uses the mean of the pattern scales and no bias, which trained, strongly pattern-dependent predictors may punish; that was not measured. `top_train_boundary` is a known failure: the reads around the write-back return the specified values, but the first sector of its third pair, read after two pairs whose gate was held past the postamble, ends with `no_sync`, with the VGA code carried from sector to sector, and the cause was not found.
- CI time, against the requirements' aim of half an hour for the full set: a `.ci/run` of this tree, one documentation change short of it, on a clean clone with an empty HOME and an empty compiler cache, took 24.2 minutes (1,450 s) on the 8-core machine with nothing else running, inside the aim. Lint and elaboration were clean, 218 test runs passed and `top_train_boundary` failed as listed, coverage was met, all 8 proofs passed (the 8-entry scheduler proof 327 s), and of the 48 mutant rows 45 were killed, 1 proved equivalent and 2 waived. An earlier run of nearly the same tree took 35.6 minutes while a netlist simulation, a layout and bench builds ran beside it. A 2-core machine has not been timed; from the CPU time of earlier runs it is estimated at 65 to 75 minutes, inside the 120-minute limit. Every bench is built with coverage counters, which about double the run time of the RTL.
- The gain of trained predictors is small and depends on settings a drive must write. A trained set has scales of about 100 to 156 against the reset 64, so its LLRs are 2.3 (AWGN) to 3.6 (jitter) times larger, and it must be read with `K_EXT` 3 and `K_AP` 21 rather than the reset values (with `K_EXT` 2 it lost, 195 failed sectors of 400 against 37 at 3.0 dB in zone 0). `VAR_STEP` now resets to 10, the step that the error-rate runs trained at. Where slips set the failure rate (zone 0, and the jitter plant in zone 0) training gives nothing, and training cannot start below the reset set's own waterfall because no sector decodes there. The settings were chosen on seed-1 sectors that were also measured, some points were run by hand with the target's command lines, and the errate-train per-sector diagnostics came from an uncommitted copy of the runner. The trained set's write-back checks at the top level take their samples from the detector's own reads, which are not compared with what the sync unit wrote, and the erasure test's check of the four bits after the span depends on the data (1 to 3 patterns changed on the second pop sector, none on the first).
