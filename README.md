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
| `errate`, `errate-bitrate`, `errate-kdec` | sector failure rate of the fixed-point C model through its front end against the float model, the same on bit-rate samples, and the sweep of the decoder extrinsic share (outside CI; a short run of both models is in `test`) |
| `model-rfe-slip` | cycle slips of the front-end model counted against the written bits, 200 sectors a zone and offset sign (outside CI) |
| `formal-sched` | bounded proof of the scheduler's ownership and order properties (outside CI) |
| `pnr`, `pnr-UNIT`, `equiv`, `equiv-UNIT` | place and route and equivalence, unit by unit (outside CI) |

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
| Read front end (fe, itr, eq, sync) at the top level against the C model | bit-exact | every sample row at the same edge, the VGA code at every edge and every front-end unit port equal, zones 0 and 7 at +-0.2% offset (seeds 1 and 2) | `make test-top_frontend_rows` |
| Fixed-point C model through its front end against the float model on ideal bit-centre samples, at a sector failure rate of 1e-2, PW50/T 1.0 | within 0.3 dB | missed: 4.42 dB, with the fixed point through the front end at 7.13 dB (95% interval 6.88 to 7.40 dB, zone 7, back to back) and the float model at 2.71 dB (2.70 to 2.72 dB), 3,000 sectors a point; the fixed point gives 5.00 dB in zone 0 (4.73 to 5.33 dB) | `make errate` |
| The same without the front end, on bit-rate samples, one pass and 50 iterations | | 0.06 dB (fixed 5.40 dB, float 5.34 dB, 400 sectors a point) | `make errate-bitrate ERRATE_SECTORS=400 ERRATE_SEED=2` |
| Cycle slips of the front-end model at 5.9 dB, 200 sectors for each zone extreme and offset sign | none | none of 200 in zone 0 at either sign; 9 and 7 of 200 in zone 7 at +0.2% and -0.2% | `make model-rfe-slip` |
| Timing acquisition load, from random phase and +-0.2% offset, both zone extremes | within the 128-bit preamble | preamble bits 102 to 106; on a continuation's 64-bit resync field bits 54 and 61 (seeds 1 and 2) | `make test-itr_acquisition` |
| Residual timing error | under 5% RMS of a bit | 0.5% to 0.9% over the data field, 0.1% to 3.6% over the end of the preamble and SM1 (seeds 1 and 2) | `make test-itr_acquisition` |
| Interpolator error at 0.4375 of the sample rate | | 0.270 (a four-tap cubic gives 0.71) | `make test-itr_interp_band` |
| Sectors written and read back through the plant at 17.8 dB, PW50/T 1.0, random phase and up to +-0.2% offset | every sector as written | 28 of 28 clean with the written payload; the 7 read with a wrong LBA were failed by the CRC with zero syndrome (seeds 1 to 7) | `make test-top_readback` |
| Sectors read back at the operating SNR | every sector that decodes as written | 12 of 12 corrected with the written payload; the 3 read with a wrong LBA failed on the CRC (seeds 1 to 3) | `make test-top_readback_operating` |
| 200 back-to-back sectors at 2.8 Gb/s at the operating SNR | none dropped or reordered, every good sector as written, occupancy reported | 200 delivered once and in order, none lost, all 200 corrected with the written payload, no `cycle_slip`, none released by force; 1.00 detector passes and 2.37 iterations a sector on average; decoder occupancy 18.9%, detector 45.3% (seed 1, zone 7, -0.14% offset) | `make load-long` |
| Thermal-asperity pop of four units mid-sector | span covers the pop, loops held, next sectors unharmed | flag and guard 252 to 361 cycles, span 1,264 to 1,816 bits over the pop, popped sector corrected in 2 or 3 iterations, following sectors clean, no equalizer update inside the hold (seeds 1 to 8, and 1 and 2) | `make seeds-top_case_ta SEEDS="1 2 3 4 5 6 7 8"`, `make test-top_adapt_ta` |
| Whole block at 400 MHz | 2,500 ps with 125 ps to spare | met with 128 ps to spare, 298,192 um2, 1,405,928 cells | `make synth-flw_top` |

Cell area per unit from `make synth-UNIT` (for example `make synth-flw_det`).
Synthesis aims at the clock period less the 125 ps that layout is expected
to take, so that the estimate keeps that margin rather than trading it for
area. Units not changed since the previous table keep its figures.

| Unit | Area (um2) | Cells | Slack at 2,500 ps |
|---|---|---|---|
| `flw_det` | 122,904 | 880,711 | 131 ps |
| `flw_buf` | 97,512 | 45,569 | 230 ps |
| `flw_ldpc` | 59,152 | 361,796 | 452 ps |
| `flw_itr` | 5,391 | 37,966 | 136 ps |
| `flw_wr` | 4,132 | 29,315 | 461 ps |
| `flw_eq` | 3,405 | 23,873 | 144 ps |
| `flw_sched` | 3,381 | 23,485 | 666 ps |
| `flw_regs` | 1,595 | 11,316 | 702 ps |
| `flw_sync` | 1,296 | 8,776 | 831 ps |
| `flw_fmt` | 685 | 5,270 | 862 ps |
| `flw_servo` | 500 | 3,431 | 418 ps |
| `flw_fe` | 466 | 3,396 | 218 ps |

The buffer's and decoder's areas are mostly RAM macros.

Place and route runs unit by unit from one configuration and one constraint
file (`syn/config.mk`, `syn/flw.sdc`), each unit whole, at the WC and BC
corners (`make pnr-UNIT`; `tools/` gives the flow). The decoder, the detector
and the whole block are over 40,000 cells and have not been laid out, at full
or reduced size. Slacks are in ps.

| Unit | Cells | Macros | Unrouted nets | Router DRC | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `flw_fe` | 3,847 | 0 | 0 | 0 | 369.7 | 26.1 | 1,209.7 | 28.5 |
| `flw_servo` | 3,806 | 0 | 0 | 0 | 863.9 | 35.9 | 1,699.8 | 23.7 |
| `flw_fmt` | 6,703 | 0 | 0 | 0 | 1,642.6 | 26.4 | 1,838.8 | 24.2 |
| `flw_sync` | 11,686 | 0 | 0 | 0 | 959.3 | 42.3 | 1,521.8 | 19.7 |
| `flw_regs` | 13,894 | 0 | 0 | 0 | 1,030.4 | 21.9 | 1,280.0 | 25.0 |
| `flw_eq` | 27,101 | 0 | 0 | 0 | 719.9 | 48.7 | 1,394.8 | 22.8 |
| `flw_sched` | 29,101 | 0 | 0 | 0 | 1,041.7 | 49.1 | 1,554.1 | 26.5 |
| `flw_wr` | 31,634 | 0 | 0 | 0 | 1,032.0 | 63.7 | 1,322.5 | 28.8 |
| `flw_itr` | 39,049 | 0 | 0 | 0 | 344.8 | 45.3 | 1,242.6 | 18.0 |
| `flw_buf` | 102,275 | 138 | 0 | 0 | 1,150.8 | -181.6 | 1,570.4 | -115.3 |

Equivalence of each synthesized unit with its RTL (`make equiv-UNIT`) is
proved for fe, servo, fmt, sync, regs, sched, eq, wr, buf and ldpc, with the
RAM macros compared at their pins. `flw_itr` is proved only with x taken as
don't-care, and `flw_det` only as a shell with its eight engines proved
apart. The layouts and proofs of `flw_itr` and `flw_eq` predate the last
changes to the timing acquisition, the CORDIC and the equalizer's coefficient
select, and have not been run again since.

## Known issues

Each line is a missing feature, an unmet target, a failing test or a known
weakness, with its reason. The failing tests are listed in
`dv/known_failures.txt`, which CI reports apart.

- The 0.3 dB target between the fixed-point and the float model is missed: through its own front end the fixed-point model reaches a sector failure rate of 1e-2 at 7.13 dB in zone 7, 4.42 dB above the float model on ideal bit-centre samples (`make errate`). Nearly every failed sector of the fixed-point run slipped in the front end or was released by force behind a slipped one, so the point is set by timing recovery and not by the detector and decoder. After the loop gains were raised and the acquired frequency refined on the gap tone, the front-end model still slips 9 and 7 of 200 sectors in zone 7 at +0.2% and -0.2% at 5.9 dB, and none in zone 0 (`make model-rfe-slip`), every slip in the first 2,000 data bits with a refined frequency error below about -0.1%. A frequency detector, or a phase detector with a symmetric S-curve, has not been tried.
- The gap-tone refinement assumes that the preamble starts between 8 bits before and 4 bits after the cycle after the read gate, as the interface section asks. A gate placed outside that window loads a wrong refinement.
- The error-rate harness leaves out precompensation, jitter and nonlinear transition shift, keeps the noise predictors at their reset values, and times the scheduler by its specification rather than cycle by cycle. The plant's band-limited noise is about 0.4 dB quieter half-way between bit instants than at them, so it is not quite white up to half the bit rate.
- One sector that runs to its limits can make a later, easy sector fail: with three LLR arrays and in-order delivery, the sector after the two that wait behind it gets no LLR array and is released by force before its first pass. The release rule watches only the sample arrays; a second rule for the LLR arrays needs a timing study first.
- `top_servo` fails on seed 2. The servo unit chooses which of the two samples of each servo bit to use once, from the preamble phase, and a -0.2% offset carries that choice to the bit edge by the wedge number when the preamble phase lies near a decision boundary. The block decodes as its unit section prescribes, which the interface section's exact track and wedge numbers at +-0.2% then contradict. The unit needs a bit phase that follows the offset through the wedge.
- The requirements call the wedge number Gray-coded, but the servo format of the interface section and the unit write and read it in plain binary. The servo fields have no check bits, and the specification gives the checks the controller must make on track and wedge numbers.
- A sector read 1% off frequency ends `truncated` at +1% and raises the range error in about one sector of three at -1% (`top_case_range`); there is no lock detector.
- The detector is 122,904 um2 against an aim of 90,000 (`make synth-flw_det`). The 24 branch-metric units are about 73% of it: the acquisition and backward recursions compute the same branch metrics 66 cycles apart, and storing them would take about 45,000 bits per engine, more than the SRAM limit leaves. Two findings of the review of the rebuilt window store (rows 16 and 17 of the review table: the backward recursion's two-cycle lag and the source of the last pair's samples of each segment) are wording faults of the detector section still to be settled; `det_unit` compares those fields with its own model on every seed.
- The decoder's check-state banks (4 x 3,840 bits, 15,360 bits each) are built from registers, because on the platform's macros each would take 84 register-file macros using 4 of their 32 rows. The macro shapes put 2,464,256 tiled bits behind the 1,430,528 logical ones.
- Every unit keeps 125 ps of margin in the synthesis estimate because synthesis aims at 0.95 of the clock period; the units with thin margin reached it that way, not by pipelining.
- Place and route: `flw_buf` routes cleanly but misses hold at both corners (WC -181.6 ps, BC -115.3 ps), because its input ports are timed against an ideal clock across a die about 500 um wide; a clock latency on the port constraints has not been tried. The decoder, the detector and the whole block have not been laid out.
- Equivalence: the flat detector gave no answer in 1,800 s (a failure), and the detector is proved only as a shell with its engines synthesized apart. `flw_itr` is proved only with x as don't-care, because a lane index stays in range by design but not by its width.
- Mutant `servo-002` is waived on reasoning only (equal operands give a zero quotient whatever the sign); an equivalence proof of the divider does not close on its sign register. `eq-006` and `itr-005` are equivalent and proved so by their proofs in `dv/mutants/`.
- The scheduler's formal proof of ownership and order is bounded at 18 cycles (`make formal-sched`, outside CI); an unbounded proof did not finish in 50 minutes. Not yet run: coverage, gate-level and start-from-X simulation of the netlist.
- The front-end comparison with the C model (`+rfe_compare`) is registered only in `top_frontend_rows`. Run by hand it also matches through a thermal asperity and hold (`top_case_ta` seeds 1, 2 and 4 to 8) and through split sectors (`top_case_split` seeds 1 and 2), but `top_case_ta` seed 3 shows the interpolator one LSB off the model at the edge where gain acquisition starts, and after a reset in mid-read the front end's unreset sample register differs from edge 0; neither has been settled. The model has no input for clearing the sticky loop error, so a clear is not compared.
- A thermal-asperity pop during a preamble and a pop of negative sign are not tested at the top level. Up to about 0.16 unit of a pop is left to the slow baseline loop when the guard ends.
- The payloads of sectors released by force are not compared with the C model at the top level, because the top-level bench has no detector or decoder model.
- The interpolator loses about 4% of a constant input at mid fractions, because the rounded Farrow coefficient rows do not sum exactly; a design with exact row sums raised the error at 0.1 of the sample rate from 0.033 to 0.048 and was not taken.
- LMS adaptation updates one coefficient per valid word, which is one per cycle only at the highest word rate; at the top level a round of 18 coefficients takes 21 to 36 cycles. Its interaction with the gain and timing loops, which act on the same gain and phase, has not been studied.
- A stray write packet is drained while the next sector's preamble is written, so that sector can underrun (as specified).
- `.ci/run` took 615 s on 8 cores on a clean clone with an empty ccache, against the aim of ten minutes; the top-level bench build took about 7 minutes of it. A 2-core machine has not been timed, and a model of the measured steps puts it at about 35 minutes.
