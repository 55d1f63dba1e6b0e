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
| `flw_fe` | DC offset and baseline correction, feed-forward gain acquisition through a digital gain with hand-back to the VGA code, slow VGA tracking, CTLE code, thermal-asperity flag with a feed-forward baseline correction and the loops held under it, mode and hold carried with the samples |
| `flw_itr` | Eight-tap cubic Farrow interpolator, feed-forward phase and frequency acquisition over two preamble windows 64 bits apart refined on the gap tone between the sync marks, reacquisition on a resync field with the frequency held across the wedge, Mueller-Muller proportional-integral tracking with gains scaled to the bit period, output-count invariant and loop-range error |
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
make -k -j$(nproc) PYTHON=build/venv/bin/python lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the top and on every unit's file list, waivers in `rtl/lint.vlt` |
| `test` | code-table check, C model checks, SRAM count, and every unit and top-level test on fixed seeds from random initial state |
| `elab` | synthesis lint of the whole block (no latch, loop, undriven or multiply driven net) |
| `coverage` | line and branch coverage of `rtl/` over every seed of `test` (every bench is built with the counters), and the test plan's cover properties; fails under 90%, on a missed property or on a seed that left no counts; exclusions with their reasons in `dv/coverage_exclusions.txt` |
| `formal` | the proofs of `dv/formal.mk` (FIFO, sector buffer, read formatter, scheduler and their cover tasks), each under a time limit; a failed, undecided or timed-out proof fails |
| `mutants` | the deliberate test bugs of `dv/mutants.tsv`, each on a copy of the tree, killed by its test or proved equivalent |
| `synth`, `synth-UNIT` | synthesis of every unit and of the block, or of one, at the slow ASAP7 corner, with area, cells and slack |
| `load-long`, `sweep-long` | 200 back-to-back sectors, and 50 sectors at each zone extreme and offset sign (outside CI; `top_load` and `top_sweep` are their short versions) |
| `errate`, `errate-bitrate`, `errate-kdec` | sector failure rate of the fixed-point C model through its front end against the float model, the same on bit-rate samples, and the sweep of the decoder extrinsic share (outside CI; a short run of both models is in `test`) |
| `model-rfe-slip`, `model-rfe-scurve` | cycle slips of the front-end model counted against the written bits, 200 sectors a zone and offset sign, and the timing detector's S-curve with the loop held open (outside CI) |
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
it is 7.6 dB.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Rank of H | 3,072 | 3,072, no 4-cycle, no 6-cycle | `make code-check` |
| SRAM, depth x width of every RAM instance | under 1.5 Mbit | 1,430,528 bits in 41 instances; 2,464,256 bits on the platform's macro shapes, 46,080 of them in registers and the rest in 202 macros | `make sram` (in `make test`) |
| Decoder iteration | 432 cycles without stalls | 421 cycles, output pass about 160 | `make test-ldpc_decode` |
| Detector pass | about 2,420 cycles | 2,420 cycles | `make test-det_unit` |
| Detector and decoder against the C model | bit-exact | bit-exact on every written field | `make test-model_det test-model_ldpc` |
| Equalizer adaptation against the C model | bit-exact | every coefficient of every word and `LAST_MSE` of every sector equal, through hold, erasures, `LMS_EN` toggled and a bank switch (seeds 1 and 2) | `make test-eq_lms` |
| Read front end (fe, itr, eq, sync) at the top level against the C model | bit-exact | every sample row at the same edge, the VGA code at every edge and every front-end unit port equal, zones 0 and 7 at +-0.2% offset, and through a thermal asperity, split sectors, a reset in mid-read and the range error with its clear | `make test-top_frontend_rows test-top_frontend_ta test-top_frontend_split test-top_frontend_reset test-top_frontend_range` |
| Fixed-point C model through its front end against the float model on ideal bit-centre samples, at a sector failure rate of 1e-2, PW50/T 1.0 | within 0.3 dB | missed: 2.82 dB, with the fixed point through the front end at 5.53 dB (95% interval 5.29 to 5.98 dB, zone 7, back to back) and the float model at 2.71 dB (2.70 to 2.72 dB), 3,000 sectors a point | `make errate` |
| The same without the front end, on bit-rate samples, one pass and 50 iterations | | 0.06 dB (fixed 5.40 dB, float 5.34 dB, 400 sectors a point) | `make errate-bitrate ERRATE_SECTORS=400 ERRATE_SEED=2` |
| Cycle slips of the front-end model at 5.9 dB, 200 sectors for each zone extreme and offset sign | none | none of 200 in zone 0 at either sign; 1 and 3 of 200 in zone 7 at +0.2% and -0.2%, each flagged | `make model-rfe-slip` |
| Timing acquisition load, from random phase and +-0.2% offset, both zone extremes | within the 128-bit preamble | preamble bits 102 to 106; on a continuation's 64-bit resync field bits 54 and 61 (seeds 1 and 2) | `make test-itr_acquisition` |
| Residual timing error | under 5% RMS of a bit | 0.5% to 0.9% over the data field, 0.1% to 3.6% over the end of the preamble and SM1 (seeds 1 and 2) | `make test-itr_acquisition` |
| Interpolator error at 0.4375 of the sample rate | | 0.270 (a four-tap cubic gives 0.71) | `make test-itr_interp_band` |
| Sectors written and read back through the plant at 17.8 dB, PW50/T 1.0, random phase and up to +-0.2% offset | every sector as written | 28 of 28 clean with the written payload; the 7 read with a wrong LBA were failed by the CRC with zero syndrome (seeds 1 to 7) | `make test-top_readback` |
| Sectors read back at the operating SNR | every sector that decodes as written | 12 of 12 corrected with the written payload; the 3 read with a wrong LBA failed on the CRC (seeds 1 to 3) | `make test-top_readback_operating` |
| 200 back-to-back sectors at 2.8 Gb/s at the operating SNR | none dropped or reordered, every good sector as written, occupancy reported | 200 delivered once and in order, none lost, all 200 corrected with the written payload, no `cycle_slip`, none released by force; 1.00 detector passes and 2.37 iterations a sector on average; decoder occupancy 18.9%, detector 45.3% (seed 1, zone 7, -0.14% offset) | `make load-long` |
| Thermal-asperity pop of four units mid-sector | span covers the pop, loops held, next sectors unharmed | flag and guard 252 to 361 cycles, span 1,264 to 1,816 bits over the pop, popped sector corrected in 2 or 3 iterations, following sectors clean, no equalizer update inside the hold (seeds 1 to 8, and 1 and 2) | `make seeds-top_case_ta SEEDS="1 2 3 4 5 6 7 8"`, `make test-top_adapt_ta` |
| Servo track and wedge numbers and position error, zones 0 and 7 at +-0.2% | exact numbers, position error within 0.06 | every number exact; worst position error 0.027, RMS 0.008 to 0.010 (seeds 1 to 8 and 11 to 14) | `make test-top_servo top_servo_SEEDS="1 2 3 4 5 6 7 8"` |
| Line and branch coverage of `rtl/` | 90% each | 98.4% of lines (3,942 of 4,006) and 98.7% of branches (1,420 of 1,439) over 171 seed runs; 53 of 54 cover properties hit, the queue-full point left out while its only test, `top_stall`, is a known failure | `make coverage` |
| Formal proofs | ordering, ownership, nothing lost or duplicated, progress within a bound | all six pass: the FIFO (depth 4), the sector buffer's ownership, the formatter's framing and the scheduler's delivery, order, ownership and release bound (queue of 4, 3 slots) unbounded by induction, and two cover tasks; 7.5 minutes under a machine load of about 30 | `make formal` |
| One top-level test on the block's synthesized netlist | passes | `top_readback` seed 1 passed on 1,397,687 cells in 339 s | `make gls` |
| Whole block at 400 MHz | 2,500 ps with 125 ps to spare | met with 127 ps to spare, 297,337 um2, 1,396,889 cells; the latest path is in the detector's branch metrics | `make synth-flw_top` |

Cell area per unit from `make synth-UNIT` (for example `make synth-flw_det`).
Synthesis aims at the clock period less the 125 ps that layout is expected
to take, so that the estimate keeps that margin rather than trading it for
area. Units not changed since the previous table keep its figures.

| Unit | Area (um2) | Cells | Slack at 2,500 ps |
|---|---|---|---|
| `flw_det` | 122,904 | 880,711 | 131 ps |
| `flw_buf` | 97,512 | 45,569 | 230 ps |
| `flw_ldpc` | 59,152 | 361,796 | 452 ps |
| `flw_itr` | 5,395 | 37,700 | 206 ps |
| `flw_wr` | 4,132 | 29,315 | 461 ps |
| `flw_eq` | 3,405 | 23,873 | 144 ps |
| `flw_sched` | 3,393 | 23,544 | 201 ps |
| `flw_regs` | 1,595 | 11,316 | 702 ps |
| `flw_sync` | 1,296 | 8,776 | 831 ps |
| `flw_fmt` | 685 | 5,270 | 862 ps |
| `flw_servo` | 565 | 3,914 | 432 ps |
| `flw_fe` | 461 | 3,394 | 286 ps |

The buffer's and decoder's areas are mostly RAM macros.

Place and route runs from one configuration and one constraint file
(`syn/config.mk`, `syn/flw.sdc`) at the WC and BC corners (`make pnr-UNIT`;
`tools/` gives the flow). Port delays are given from the clock at the
design's first register, so that once the clock tree is built both ends of a
port path see its insertion delay. Units under 40,000 cells are laid out
whole. The decoder and the detector are laid out module by module, and the
whole block has not been laid out. Every row below has every net routed and
no router DRC violation. Slacks are in ps, and each routed netlist is proved
against its RTL with `make equiv-UNIT EQUIV_ROUTED=1`.

| Unit or module | Cells | Macros | WC setup | WC hold | BC setup | BC hold | Routed netlist against RTL |
|---|---|---|---|---|---|---|---|
| `flw_fe` | 3,665 | 0 | 309.0 | 40.7 | 1,169.7 | 32.1 | equivalent |
| `flw_servo` | 4,184 | 0 | 871.6 | 35.5 | 1,697.3 | 25.2 | no answer in 1,688 s (a failure); equivalent with x as don't-care |
| `flw_fmt` | 5,960 | 0 | 1,619.1 | 56.9 | 1,814.0 | 33.5 | equivalent |
| `flw_sync` | 11,051 | 0 | 909.7 | 54.9 | 1,475.8 | 23.1 | equivalent |
| `flw_regs` | 13,167 | 0 | 947.7 | 38.7 | 1,304.3 | 25.1 | equivalent |
| `flw_eq` | 26,162 | 0 | 629.3 | 49.4 | 1,323.9 | 21.1 | equivalent |
| `flw_sched` | 26,087 | 0 | 1,039.2 | 63.6 | 1,531.8 | 27.1 | equivalent |
| `flw_wr` | 30,793 | 0 | 972.4 | 46.8 | 1,332.2 | 28.8 | equivalent |
| `flw_itr` | 39,498 | 0 | 371.6 | 31.4 | 1,215.6 | 19.8 | equivalent with x as don't-care only |
| `flw_buf` | 75,356 | 138 | 1,470.2 | 14.0 | 1,646.0 | 12.6 | equivalent |
| `flw_det_bm` | 29,409 | 0 | 443.0 | 32.3 | 1,250.9 | 30.3 | equivalent |
| `flw_det_llr` | 3,198 | 0 | 903.5 | 39.0 | 1,470.9 | 24.0 | equivalent |
| `flw_det_store` | 10,797 | 0 | 1,013.6 | 55.0 | 1,261.8 | 24.5 | equivalent |
| `flw_ldpc_sum` | 34,069 | 0 | 1,064.3 | 87.2 | 1,547.8 | 63.5 | equivalent |
| `flw_ldpc_cnu` | 28,414 | 0 | 1,386.5 | 58.1 | 1,697.2 | 37.9 | equivalent |
| `flw_ldpc_syndrome` | 25,553 | 0 | 1,306.2 | 35.8 | 1,665.2 | 32.8 | equivalent |
| `flw_ldpc_ctrl` | 1,472 | 0 | 1,411.8 | 60.6 | 1,458.1 | 35.1 | equivalent |

`flw_det_acs` (5,003 cells in synthesis), `flw_det_const` (2,752),
`flw_ldpc_shifter` (15,445) and `flw_ldpc_rebuild` (15,486) passed the same
routing and slack checks and are proved equivalent, but their layout figures
were not read back from the run logs. Not laid out: the backward form of
`flw_det_acs` (only the module's default form was run), the other engines'
parameters of `flw_det_store`, each detector engine's alpha RAM, window assembly and backward start (2,978
cells an engine) and the detector's pass control (8,185 cells); and the
decoder's flop-built layer-state banks, pipeline and message routing (221,529
cells, more than half of it). Equivalence of the whole synthesized units
(`make equiv-UNIT`) was proved earlier for the decoder and for the detector
as a shell with its engines apart, before the two module splits, and has not
been run again.

## Known issues

Each line is a missing feature, an unmet target, a failing test or a known
weakness, with its reason. The failing tests are listed in
`dv/known_failures.txt`, which CI reports apart.

- The 0.3 dB target between the fixed-point and the float model is missed: through its own front end the fixed-point model reaches a sector failure rate of 1e-2 at 5.53 dB in zone 7, 2.82 dB above the float model on ideal bit-centre samples (`make errate`). Every failed sector of a 1,000-sector trace at 5.5 dB slipped in the front end and was released by force, so the point is set by timing recovery and not by the detector and decoder. Three attempts are recorded: the gain scaling, the raised gains with the gap-tone refinement, and the detector offset that evens out the Mueller-Muller S-curve (`make model-rfe-scurve`), which cut the zone-7 slips at 5.9 dB from 9 and 7 to 1 and 3 of 200 (`make model-rfe-slip`). A frequency detector during tracking has not been tried. The zone-0 point (5.00 dB) was measured before the offset and has not been run again.
- The operating SNR of the load and read-back tests stays at 7.6 dB, which was 0.5 dB above the fixed-point point before the detector offset; by its definition it would now be about 6.0 dB, and the load runs have not been repeated there.
- The detector offset of 48 (`ITR_CFG`) was tuned on the reset equalizer and target at PW50/T 1.0; other channels or adapted targets may want another value. The acquisition loads about 0.06 bit before the new lock point.
- The gap-tone refinement assumes that the preamble starts between 8 bits before and 4 bits after the cycle after the read gate, as the interface section asks. A gate placed outside that window loads a wrong refinement.
- The error-rate harness leaves out precompensation, jitter and nonlinear transition shift, keeps the noise predictors at their reset values, and times the scheduler by its specification rather than cycle by cycle. The plant's band-limited noise is about 0.4 dB quieter half-way between bit instants than at them, so it is not quite white up to half the bit rate.
- The release for an LLR array lets the oldest sector give way to an easier one behind it only while the fill is at least 47 rows below both the last-pass and the release row (rows 0 to 11 with the reset rows), a constant set by the return time at 2.8 Gb/s that ends the rule up to about 20 rows early in slower zones. With two hard sectors in a row an easy sector can still be released after one pass while it waits for the decoder (zones 0 to 4 with limits of 2 passes and 15 or 20 iterations a round), and in the review's case of a younger sector holding the decoder the rule now stops the wrong release but saves no sector (review rows 19 and 20). The return-time figures of review row 18 are not measured, and a formal cover of this release was not reached within 19 cycles; `sched_llr_release*` and `top_llr_release` reach it in simulation.
- The servo fields have no check bits, and the specification gives the checks the controller must make on track and wedge numbers. The address-mark search still uses the sample choice of the preamble, so at 0.2% offset its last bits are read up to 0.74 samples from their centres, and the unit's real limit lies at about 0.25 to 0.3% (one missed mark and one wrong first pair in hand runs of the unit bench at 0.3%).
- A sector read 1% off frequency ends `truncated` at +1% and raises the range error in about one sector of three at -1% (`top_case_range`); there is no lock detector.
- The detector is 122,904 um2 against an aim of 90,000 (`make synth-flw_det`). The 24 branch-metric units are about 73% of it: the acquisition and backward recursions compute the same branch metrics 66 cycles apart, and storing them would take about 45,000 bits per engine, more than the SRAM limit leaves.
- The decoder's check-state banks (4 x 3,840 bits, 15,360 bits each) are built from registers, because on the platform's macros each would take 84 register-file macros using 4 of their 32 rows. The macro shapes put 2,464,256 tiled bits behind the 1,430,528 logical ones.
- Every unit keeps 125 ps of margin in the synthesis estimate because synthesis aims at 0.95 of the clock period; the units with thin margin reached it that way, not by pipelining.
- The `VGA_INIT` field of `FE_CFG` has no effect of its own: the VGA code takes its reset constant 0x80 in reset, because the register bank takes its reset values at the same edge, and the field's own reset value is the same 0x80.
- `top_case_lms` fails on seeds 1 and 2: with adaptation on, `LAST_MSE` rises above that of the fixed taps and two sectors are lost without sync. It passed before the detector offset of the timing loop and the front end's reset changes, which moved the lock point that adaptation also acts on, and it has not been bisected between those changes. Until it is settled, `LMS_EN` should stay off.
- `top_stall` fails on seed 1: sector 11, read after the stalled-sink phase and a gap at 24 dB, slips and is delivered failed with `cycle_slip`. It passed before the detector offset of the timing loop and the front end's reset changes, and the run after them first showed the slip; it has not been bisected between those changes.
- `top_case_zone` fails on seed 1: after a sector whose gate rose 12 cycles after a zone change fails with a slip (as the interface section allows), the next sector, read 300 cycles after the zone is changed back, gets `no_sync` at 24 dB. The front-end C model does the same at every edge, so some loop state left by the failed sector spoils the next acquisition; it has not been traced.
- Place and route: the whole block and more than half of the decoder (its flop-built layer-state banks and message routing) have not been laid out, and the synthesis tool reads the port delays' register reference only as the clock itself.
- Equivalence: the routed `flw_servo` gave no answer in 1,688 s and `flw_itr` with x fully checked none in 1,803 s (both failures); both are proved with x as don't-care. The flat detector gave no answer in 1,800 s earlier, and the detector is proved as a shell with its engines apart.
- Mutant `servo-002` is waived on reasoning only (equal operands give a zero quotient whatever the sign); an equivalence proof of the divider does not close on its sign register. `eq-006` and `itr-005` are equivalent and proved so by their proofs in `dv/mutants/`.
- The proofs leave out the read data returning from the buffer to the ports, the formatter's descrambled data and CRC, and FIFOs of other sizes than depth 4 and width 8; their strengthening invariants are checked only in the proofs. The netlist runs are functional, without timing, on one seed.
- The front-end comparison with the C model (`+rfe_compare`) is registered through a thermal asperity, split sectors, a reset in mid-read and the range error with `STAT_CLEAR` (`top_frontend_*`), but it compares the front end's output samples only while they are valid, which the specification leaves free otherwise.
- Up to about 0.16 unit of a thermal-asperity pop is left to the slow baseline loop when the guard ends.
- The plant reads an erased track as a constant level, which the offset loop follows while the read gate is low, so a sector read after a long erased stretch can miss SM1; `top_stall` therefore checks only the flag of its forced and `lost_before` packets, not the whole status word.
- Both thermal-asperity pops of `top_case_ta_preamble` clip the ADC, so the popped sectors usually fail; a weaker pop did not raise the flag, and no test shows a sector decoding under a flagged pop over its preamble.
- Ten cover points of the test plan added with the newest tests (the LLR-array release, the zone change, the servo offset signs, the negative and preamble pops, the restart, the slip, the status words and the reset of every port) have no cover property yet, so the coverage target does not collect them; their tests check their outcomes.
- Coverage: a known failure that stops on an error writes no counts, so the queue-full cover point is left out (with its reason in `dv/coverage_exclusions.txt`) while `top_stall` fails. The CRC-64 matrix functions run only while the simulator builds its model, so `flw_crc64` reads 3 of 29 lines, and they stay counted. Verilator puts no points in functions declared inside packages, and expression and toggle coverage are not collected.
- The payloads of sectors released by force are not compared with the C model at the top level, because the top-level bench has no detector or decoder model.
- The interpolator loses about 4% of a constant input at mid fractions, because the rounded Farrow coefficient rows do not sum exactly; a design with exact row sums raised the error at 0.1 of the sample rate from 0.033 to 0.048 and was not taken.
- LMS adaptation updates one coefficient per valid word, which is one per cycle only at the highest word rate; at the top level a round of 18 coefficients takes 21 to 36 cycles. Its interaction with the gain and timing loops, which act on the same gain and phase, has not been studied.
- A stray write packet is drained while the next sector's preamble is written, so that sector can underrun (as specified).
- `.ci/run` took 19 minutes (1,144 s) on 8 cores on a clean clone with an empty ccache, inside the half hour that the requirements aim at with coverage, proofs and mutants; every bench is built with coverage counters, which about double the run time of the RTL. A 2-core machine has not been timed.
