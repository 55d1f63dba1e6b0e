# Fleawort-RDC

Fleawort-RDC is a read/write channel for perpendicular-recording hard drives.
It takes 4 KB sectors at zone rates of 1.6 to 2.8 Gb/s on one 400 MHz clock,
with a QC-LDPC write path, all-digital interpolated timing recovery, a
16-state noise-predictive soft detector and a layered min-sum decoder with
global iterations. The RTL is SystemVerilog. The specification is in `doc/`
(start with the interface specification), and the full measured results and
known issues are in the results document (`doc/results.rst`).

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
| `flw_wr` | AXI4-Stream to write bus: LBA-seeded CRC-64, scrambler, systematic QC-LDPC encoder, sync fields, resync fields for split sectors, precompensation, write status |
| `flw_fe` | DC offset and baseline correction, feed-forward gain acquisition with hand-back to the VGA code, VGA tracking, CTLE code, thermal-asperity flag and correction |
| `flw_itr` | 14-tap quartic Farrow interpolator, feed-forward phase and frequency acquisition refined over five tone windows, Mueller-Muller PI tracking on a short path of its own (12 cycles), resync reacquisition, slip and range errors |
| `flw_eq` | 16-tap FIR toward a 3-tap monic target, both adapted by LMS through one shared multiplier and held under an averaged read, decision-feedback slicer, MSE statistic |
| `flw_sync` | Mode sequencer, sync and resync marks with a Hamming threshold, data rows, postamble check, split and truncated sectors, erasure span |
| `flw_buf` | Three slots of sample and LLR arrays in single-port RAM macros, routed by owner, and the merge engine of multi-read averaging (sum, per-row counts, sign check, reciprocal average, 16 cycles a row) |
| `flw_det` | 16-state max-log-MAP detector with pattern-dependent noise prediction, eight radix-4 engines, a-priori input, LMS training of the predictors on decoded sectors |
| `flw_ldpc` | Layered normalized min-sum on a 12 x 144 base matrix of 256 x 256 circulants, one circulant a cycle, no a-posteriori memory, exact syndrome |
| `flw_sched` | Eight-entry in-order sector sequence, array ownership, global iterations, early stop, forced release, training passes, the averaging session with its accumulator, merge decision and merge pass |
| `flw_fmt` | Descrambler, CRC check, AXI4-Stream output with per-sector status |
| `flw_servo` | Servo address mark, Gray track and wedge numbers, burst DFT and position error |
| `flw_regs` | APB4 registers, four banked parameter groups switched at sector boundaries, trained-predictor write-back, averaging session registers, statistics, interrupts |

Software sees the block through `include/flw_regs.h`. Of the requirements'
later work, predictor training and multi-read averaging are built. The
two-reader equalizer, the track parity sector and adaptive precompensation
are not.

## Build and test

The test command, which `.ci/run` calls after installing what it uses, is

```
make -k -j$(nproc) PYTHON=build/venv/bin/python lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the top and every unit's file list, waivers in `rtl/lint.vlt` |
| `test` | code and Farrow table checks, C model checks, SRAM count, every unit and top-level test on fixed seeds from random initial state |
| `elab` | synthesis lint of the whole block (no latch, loop, undriven or multiply driven net) |
| `coverage` | line and branch coverage of `rtl/` over every seed of `test` and the test plan's cover properties, exclusions in `dv/coverage_exclusions.txt` |
| `formal` | the proofs of `dv/formal.mk`, each under a time limit |
| `mutants` | the deliberate test bugs of `dv/mutants.tsv`, each on a copy of the tree |
| `synth`, `synth-UNIT` | synthesis at the slow ASAP7 corner with area, cells and slack |
| `pnr-UNIT`, `equiv-UNIT`, `gls`, `xsim-netlist`, `xsim-props` | layout, equivalence and netlist runs (outside CI) |
| `load-long`, `sweep-long`, `train-load-long`, `avg-long`, `errpoint`, `errpoint-offset`, `errpoint-replay`, `eq-converge`, `errate*`, `model-rfe-*`, `model-eq-loops` | long runs and error-rate measurements (outside CI; the results document names each) |

Bench builds go through ccache where it is installed. The synthesis, layout,
simulation and equivalence tools and their targets are described in
`tools/`.

## Targets and measured results

The SNR and the operating SNR are defined in the plant description. The
operating SNR is 0.5 dB above the fixed-point zone-7 point at the reset
settings, 4.39 dB, so 4.89 dB; the testbench and the figures below read at
4.87 dB, from the earlier point of 4.37 dB. Read at the block's ports the same
point is 4.55 dB, that of its worst fixed read-clock offset (+0.2%), from which
the operating SNR would be 5.05 dB. The table
gives each target of the requirements and of the architecture with its figure,
and the results document gives every other figure, with the conditions of
each.

| Target | Measured | Make target |
|---|---|---|
| Fixed point within 0.3 dB of the floating-point read chain at 1e-2 | zone 7: 0.19 dB (calibrated), 0.13 dB (reset settings, interval open); zone 0: -0.02 dB, interval open; the block at its ports, zone 7, reset settings, back to back on the testbench's plant, at its worst fixed offset (+0.2%): 0.29 dB (4.55 dB, 4.52 to 4.59 dB, so up to 0.33 dB); 4.53 dB at 0 and 4.51 dB at -0.2% | `make errate`, `make errate ERRATE_SETTINGS=reset ERRATE_CHAIN_SECTORS=1000`, `make errpoint ERRPOINT_OFFSETS="-0.002 0 0.002" ERRPOINT_SNRS="4.4 4.5 4.6" ERRPOINT_SEEDS="1 2 3 4 5 6 7 8 9 10" ERRPOINT_SECTORS=100` |
| 200 back-to-back sectors at 2.8 Gb/s, 0.5 dB above the point, none dropped or reordered, occupancy reported | 200 of 200 in order and corrected; decoder occupancy 27.9%, detector 45.3%; at 5.05 dB, 0.5 dB above the block's point, 200 of 200, decoder 25.7%, detector 45.3% | `make load-long`, `make load-long top_load_long_ARGS="+test=top_load +sectors=200 +watchdog=4000000 +snr=5.05"` |
| Gain and timing lock within the 128-bit preamble from random phase and +-0.2% | loaded at preamble bits 101 to 106 | `make seeds-itr_acquisition SEEDS="1 2 3 4"` |
| Residual timing error under 5% RMS of a bit | 0.4% to 0.8% over the data field | `make seeds-itr_acquisition SEEDS="1 2 3 4"` |
| No slip in 1,000 sectors per zone extreme and offset sign at the operating SNR | met: none of 1,000 slipped in any of the four cases | `make model-rfe-slip RFE_SLIP_TRACKS=200 RFE_SLIP_SNR=4.87` |
| Refined frequency error without noise under 0.01% | missed: 0.025% to 0.032% | `make model-test` (`model_clean_refine`) |
| SRAM under 1.5 Mbit | 1,430,528 bits | `make sram` |
| Decoder iteration 432 cycles, detector pass about 2,420 | 421 and 2,420 cycles | `make test-ldpc_decode test-det_unit` |
| Merge pass of multi-read averaging no longer than a detector pass | 2,311 cycles | `make test-buf_merge` |
| Averaging gain on the AWGN plant: 2 dB with 2 reads, 3 dB with 4 | missed: 0.24 to 0.92 dB with 2 reads, 2.38 to 2.74 dB with 4 | `make errate-avg ERRATE_AVG_SECTORS=700 ERRATE_AVG_PLANTS=awgn` |
| C model bit-exact to the RTL | every written field, front-end row, trained set and merged row equal | `make test-model_det test-model_ldpc test-top_frontend_rows test-det_train test-buf_merge` |
| 400 MHz at the slow ASAP7 corner with 125 ps for layout | met at the block's high synthesis effort, 128 ps, 280,736 um2 at commit 9b0c1d4; missed by 38 ps at the units' medium effort at commit a936339, not run since | `make synth-flw_top` |
| Merge engine under 5,000 um2 | 3,684 um2 | `make synth-flw_buf_merge` |
| Every unit laid out with no DRC violation, no negative slack, routed netlist equivalent | met for ten units whole, the merge engine and the detector's and decoder's modules apart, each at the commit of its row in the results document, with `flw_itr` proved only with x as don't-care; the whole block, the decoder's bank at full size and some detector modules not laid out | `make pnr-UNIT equiv-UNIT EQUIV_ROUTED=1` |
| Line and branch coverage 90% | 98.6% of lines, 98.7% of branches, 105 of 106 cover properties (one reached only outside CI, excluded with its reason) | `make coverage` |
| Proofs of order, ownership, nothing lost, release bound | 8 of 8 pass, the scheduler's with the averaging session | `make formal` |
| Mutants killed or proved equivalent, at most two waived | 65 killed, 4 proved equivalent, 2 waived of 71 | `make mutants` |
| Full CI within half an hour | met: 26.9 minutes (1,615 s) on 8 cores with an empty compiler cache, beside a bench build and one other simulation for part of it | `.ci/run` |

## Known issues

The results document gives each entry in full with its figures. The failing
tests are listed in `dv/known_failures.txt`, which CI reports apart.

- Slips remain at 4.87 dB: 15 of 40,000 sectors in the 10,000-sector runs (`make model-rfe-slip RFE_SLIP_TRACKS=2000 RFE_SLIP_SNR=4.87`), as noise leaves a refined frequency error of 0.049% RMS with tails to 0.19% and the first gear holds 0.12 to 0.15%.
- The refinement leaves 0.025% to 0.032% without noise against 0.01% (window placement, gain steps, the tone's image, fit floors), after two attempts.
- Two of those slips are data starts one bit off after load errors near -0.3%.
- A one-bit slip in the first fragment of a split sector is not flagged (`top_gate_resync_slip`), because the interface gives the resync mark no reference closer than 4 bits.
- `cycle_slip` is also raised by noise on the postamble (4 of 2,000 zone 7 sectors at 4.6 dB).
- Multi-read averaging misses its gain aims, because reads that slip are not merged and single reads slip up to their own 1e-2 point (about 3.6 dB).
- Outcome LAST_PASS is reached only in the scheduler proof, whose times are free.
- `flw_buf` routes only with its own placement density and hold margin, and its hold slack is 21.5 ps against the flow's 20 ps margin.
- `make sweep-long` fails at 4.87 dB on one zone 7 sector that slipped one bit early in its data after a refined frequency error of -0.087%; `make train-load-long` passes.
- At the block's ports the zone 7 back-to-back point at the reset settings is 4.55 dB at its worst fixed offset, +0.2% (4.53 dB at 0, 4.51 dB at -0.2%), not the runner's 4.39 dB, so the operating SNR that follows is 5.05 dB (`make errpoint`). The earlier point of 4.51 dB, measured with an offset drawn for each run, holds only at -0.2%: at +0.2% 30 of 1,000 sectors fail at 4.5 dB. The block's point lies 0.29 dB above the floating-point chain's, and its interval reaches 0.33 dB. The block's scheduler matches the runner's sector by sector on the block's own samples (`make errpoint-replay`), and those samples need more decoder iterations, mostly from the testbench plant's jitter, NLTS and precompensation, which the runner leaves out. At 5.05 dB `make load-long` passes.
- The operating SNR's definition gives 4.89 dB, and the testbench still reads at 4.87 dB; the loss budget, the CTLE sweep and the other error-rate figures apart from the 1e-2 points were measured with the runner's read gate one word late.
- Zone 0 of the error-rate target: both builds fail almost only on slips, and the intervals are open.
- The testbench's operating SNR comes from the reset settings, while it reads at the swept CTLE codes; zones 1 to 6 keep CTLE code 6.
- The timing detector's S-curve is 10% (zone 0) and 32% (zone 7) stronger on its late side.
- The range error covers offsets from 0.78% to about 2.3% only.
- The detector is 95,924 um2 against an aim of 90,000, and the trainer has 1,486 registers against about 1,000.
- A trained predictor set must be read with `K_EXT` 3 and `K_AP` 21, and its gain is 0.07 to 0.23 dB.
- The decoder's check-state banks are registers, and its group bank is laid out only at half its rows.
- The whole block has not been laid out, and the routed `flw_itr` is proved only with x as don't-care.
- The whole block meets its clock in synthesis only at high effort; at the units' medium effort its estimate at commit a936339 missed by 38 ps in the interpolator's tracking loop.
- Mutants `servo-002` and `det-008` are waived on reasoning.
- The error-rate harness leaves out precompensation and nonlinear transition shift.
- The servo fields have no check bits, and the address-mark search's real limit is about 0.25 to 0.3% offset.
- No servo test drives an exact tie of the parity rule or preamble sums that word 12 carries across the parity boundary, so faults there survive or are caught by chance.
- The LLR-array release rule ends up to 20 rows early in slower zones.
- The detector's acquisition recursion uses the mean of the pattern scales, whose effect with programmed predictors was not measured.
- Payloads of sectors released by force are not compared with the C model at the top level.
- LMS updates one coefficient per valid word, and the cursor tap is held at tap 8.
- Up to about 0.16 unit of a thermal-asperity pop is left to the slow baseline loop, and no test decodes a sector under a flagged pop over its preamble.
- A stray write packet is drained while the next sector's preamble is written, so that sector can underrun.
- The VGA code takes the constant 0x80 in reset.
- The offset loop learns only over preambles, so at the reset `OFF_SHIFT` it follows a change of the ADC offset over about 128 sectors; the testbench plant has no ADC offset, so this is not measured at the ports.
- The gain is loaded two edges later than before the amplitude window was moved onto the preamble, so timing acquisition sees about four words at unity gain; its effect on the error rate was measured only through `make errpoint`.
- An interpolator error found over a sector's last data words can come too late for that sector's `itr_error`, and it then shows only in `STATUS.ITR_ERROR` or in the next sector's status; no test places one there.
- An acquisition that starts at the edge at which a new zone frequency is written runs partly on the old reciprocal and sets no error (a gate first seen high 3 edges before the end of the write's access phase); the interface forbids such a gate.
- The one-edge reset that put the phase table out of range is shown only by the unit test `itr_reset_edge`; the top-level `top_port_short_reset` passes on the old design too, because the testbench's first reset lasts 3 to 8 edges.
- The equalizer's `o_target_snap` has no reader at the top.
- `make ta-gate-low-long` fails 1 of 96 rounds (seed 3): at a gain 6 dB above the zone's, the level step of a servo wedge next to clipped erased track raised the TA flag, whose guard reached the continuation (`ta`, span of 8 bits).
- With the read gate low the TA background follows a step in level with eight times the low-pass's time constant, so a step into erased track that clips the ADC (a gain about 6 dB above unity) reaches an `L` of about 393 against the reset rise level of 384 and holds `o_ta` for about 229 cycles, figures from the front-end section's equations, not run at the ports. A gate that rises that soon after the erased track starts is acquired under the TA. The background also takes up part of a slow pop with the gate low, so the flag can end while such a pop is still at about a quarter of its peak.
- The distance of a gate fall after a fragment's data is swept at the ports only in zones 0 to 2 (`top_port_fall_margin`).
- Coverage leaves out functions in packages, expressions and toggles.
- The proofs leave out the read data paths and FIFOs of other sizes, and the netlist runs are functional on one seed.
