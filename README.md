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
| `flw_fe` | DC offset and baseline correction, feed-forward gain acquisition through a digital gain with hand-back to the VGA code, slow VGA tracking, CTLE code, thermal-asperity flag |
| `flw_itr` | Eight-tap cubic Farrow interpolator, feed-forward phase and frequency acquisition on the raw samples ahead of a delayed interpolator path, Mueller-Muller proportional-integral tracking, output-count invariant |
| `flw_eq` | 16-tap FIR toward a 3-tap monic target, decision-feedback slicer, error sums for the front-end loops, squared-error statistic |
| `flw_sync` | Mode sequencer, SM1, SM2 and resync marks with a Hamming threshold, data-field rows, postamble check, split and truncated sectors, erasure span |
| `flw_buf` | Three slots of sample and LLR arrays in single-port RAMs, routed by owner |
| `flw_det` | 16-state max-log-MAP detector with pattern-dependent noise prediction, eight radix-4 engines over 64-bit windows, a-priori input on later passes |
| `flw_ldpc` | Layered normalized min-sum on a 12 x 144 base matrix of 256 x 256 circulants, one circulant per cycle, no a-posteriori memory, exact syndrome |
| `flw_sched` | Eight-entry in-order sector sequence, array ownership with acknowledgement, global iterations, early stop, forced release |
| `flw_fmt` | Descrambler, CRC check, AXI4-Stream output with per-sector status |
| `flw_servo` | Servo address mark, Gray track and wedge numbers, burst DFT and position error |
| `flw_regs` | APB4 registers, four banked parameter groups switched at sector boundaries, statistics and interrupts |

Software sees the block through `include/flw_regs.h`.

## Build and test

The test command, which `.ci/run` calls after installing what it uses, is

```
make -k -j$(nproc) PYTHON=build/venv/bin/python lint test elab mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the top and on every unit's file list, waivers in `rtl/lint.vlt` |
| `test` | code-table check, SRAM count, and every unit and top-level test on fixed seeds from random initial state |
| `elab` | synthesis lint of the whole block (no latch, loop, undriven or multiply driven net) |
| `mutants` | the deliberate test bugs of `dv/mutants.tsv`, each on a copy of the tree |
| `synth` | synthesis of every unit and of the block at the slow ASAP7 corner, with area per unit |

The synthesis, layout, simulation and equivalence tools and their targets
are described in `tools/`.

## Measured results

Each figure below names the make target that measured it. Synthesis figures
are the synthesis tool's own estimate of the layout at the slow ASAP7 corner,
with the RAM wrappers left out as black boxes; no place and route has been run
on the block.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Rank of H | 3,072 | 3,072, no 4-cycle, no 6-cycle | `make code-check` |
| SRAM, depth x width of every RAM instance | under 1.5 Mbit | 1,430,528 bits in 41 instances | `make sram` (in `make test`) |
| Decoder iteration | 432 cycles without stalls | 421 cycles, output pass about 160 | `make test-ldpc_decode` |
| Detector pass | about 2,420 cycles | 2,420 cycles | `make test-det_unit` |
| Detector and decoder against the C model | bit-exact | bit-exact on every written field | `make test-model_det test-model_ldpc` |
| Fixed-point C model against the float model at a sector failure rate of 1e-2, PW50/T 1.0, one pass and 50 iterations | within 0.3 dB | 0.052 dB (400 sectors a point) | `make errate ERRATE_SNRS="5.20 5.25 5.30 5.35 5.40 5.45" ERRATE_SECTORS=400 ERRATE_SEED=2` |
| Timing acquisition load, from random phase and +-0.2% offset, both zone extremes | within the 128-bit preamble | preamble bits 81 to 86 | `make test-itr_acquisition` |
| Residual timing error over the data field | under 5% RMS of a bit | 0.5% to 3.6% | `make test-itr_acquisition` |
| Interpolator error at 0.4375 of the sample rate | | 0.270 (a four-tap cubic gives 0.71) | `make test-itr_interp_band` |
| Sectors written and read back through the plant at 24 dB SNR, PW50/T 1.0, random phase and up to +-0.2% offset | every sector as written | 25 of 28 clean with the written payload, 3 lost timing lock; the 7 read with a wrong LBA were failed by the CRC with zero syndrome (seeds 1 to 7) | `make test-top_readback top_readback_SEEDS="1 2 3 4 5 6 7"` |
| Whole block at 400 MHz | 2,500 ps | met with 8 ps to spare, 189,949 um2, 1,380,449 cells | `make synth` |

Cell area per unit from `make synth`:

| Unit | Area (um2) | Cells | Slack at 2,500 ps |
|---|---|---|---|
| `flw_det` | 142,572 | 1,059,762 | 3 ps |
| `flw_ldpc` | 23,352 | 169,538 | 447 ps |
| `flw_buf` | 5,998 | 39,316 | 210 ps |
| `flw_itr` | 5,090 | 35,531 | 42 ps |
| `flw_wr` | 4,141 | 29,659 | 35 ps |
| `flw_sched` | 3,256 | 22,141 | 12 ps |
| `flw_eq` | 2,916 | 20,555 | 23 ps |
| `flw_regs` | 1,555 | 11,065 | 71 ps |
| `flw_sync` | 1,289 | 8,733 | 802 ps |
| `flw_fmt` | 695 | 5,350 | 6 ps |
| `flw_servo` | 499 | 3,421 | 425 ps |
| `flw_fe` | 434 | 3,156 | 6 ps |

## Known issues

Each line is a missing feature, an unmet target, a failing test or a known
weakness, with its reason.

- `top_readback` fails and is listed in `dv/known_failures.txt`: about one sector in eleven read back through the plant loses timing lock after acquisition, because the drift estimate is noisy at 24 dB and the tracking loop's pull-in range is narrow. The loop gains are in ADC samples rather than bits, so no one setting suits both zone extremes.
- The 200-sector back-to-back run and the decoder-occupancy figure do not exist yet.
- The equalizer's squared-error sum and target snapshot follow the mode at the ADC port, about 31 cycles ahead of the samples they measure, so `LAST_MSE` is offset from the data field. The sync unit takes the active target directly for that reason.
- The whole block meets 2,500 ps by only 8 ps in the synthesis estimate (`make synth`). It missed by 21 ps on the timing acquisition's lane sums until those were split over two stages. The unit figures other than `flw_itr` come from the run before that change.
- Several units meet 2,500 ps by less than 40 ps in the synthesis estimate (detector 3 ps, formatter and front end 6 ps, scheduler 12 ps), and no place and route has been run (`make pnr` needs the RAM wrappers tiled from the PDK macros, which is not done, so synthesis areas leave the RAMs out).
- The detector is 142,572 um2, three quarters of the block; about 45% of it is the read multiplexers of its window storage. A rotating window store would remove most of them.
- Equalizer and target adaptation (LMS) is not built; `CTRL.LMS_EN` and `EQ_CFG` have no effect, and the reset taps are a fixed design for PW50/T of 1.0.
- At 1.143 samples per bit and -0.2% offset the RMS timing error over the end of the preamble and SM1 is 5.8% of a bit (`make test-itr_acquisition`), because the acquisition windows hold no whole number of periods of the tone's image.
- The acquisition windows of a continuation's 64-bit resync field are not covered by any test.
- `flw_sync` takes the front-end latency as a fixed parameter (`TRACK_DELAY`); a latency change in the front end must be matched there.
- The share of the decoder extrinsic on later detector passes (`DET_CFG` bits 19:16) has not been settled with the floating-point model, and the floating-point model does not yet use ideal interpolation.
- Not yet run: coverage, the formal proofs of slot ownership and delivery order (a bounded check of the scheduler reached 13 steps at queue depth 4 without a counterexample, which is not a proof), gate-level and start-from-X simulation of the netlist, and equivalence of a routed netlist.
- Top-level tests not yet written: a thermal-asperity pop mid-sector, a servo wedge inside a read and a split sector at the maximum offset, read gate dropped while sectors decode, a bank switch mid-sector, reset in mid-read, and the output stream stalled across more than eight sectors (covered only by the scheduler bench).
- Two mutants are waived in `dv/mutants.tsv`: `servo-002` (equivalent, because equal operands give a zero magnitude whatever the sign) and `itr-002` (needs a bit-exact acquisition model).
- The servo fields have no check bits, so a track or wedge number decoded wrongly at low SNR goes unflagged.
- A stray write packet is drained while the next sector's preamble is written, so that sector can underrun (as specified).
