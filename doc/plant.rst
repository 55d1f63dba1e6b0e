..
   ===========================================================================
   plant.rst : testbench models of the media and analog front end
   ===========================================================================

##########################
Fleawort-RDC plant models
##########################

.. sectnum::

Design
======

The top-level testbench closes the loop around ``flw_top`` with behavioral
models of everything outside the block. The writer takes the write bus and
records transitions on a track. The read head samples the track through an
erf transition response with noise, and the analog front end applies the
block's VGA and CTLE codes before a 6-bit ADC delivers eight samples per
cycle. The disk controller drives the gates, the descriptors, both AXI4-Stream
ports and the APB4 registers.

Time on the track is measured in bit periods T of the write clock, and bit
cell k occupies the interval from k to k + 1.

Writer
======

The writer asserts ``i_wb_ready`` in a share of the cycles equal to the zone's
bits per cycle divided by eight, which gives the zone rate. Zone z has
(28 + 3z) / 7 bits per cycle. In the regular pattern a counter adds 28 + 3z
every cycle and the writer is ready in each cycle in which the counter passes
56, after which 56 is subtracted. Tests can also use a random pattern with the
same average share, or a writer that is always ready.

The first bit of a fragment is written to the track cell that the disk
controller gives for the fragment, and later bits go to the following cells.
A bit b is stored as the magnetization a = 2b - 1. Cells that were never
written hold a = -1, as on a DC-erased track. Where a differs from the
previous cell, a transition is placed at

.. math::

   t_k = k - \frac{c_k}{32} + \delta_{\mathrm{NLTS}} + \sigma_j\,n_k

where c_k is the precompensation code of the bit, n_k is a unit Gaussian
drawn once when the bit is written, and the nonlinear transition shift
:math:`\delta_{\mathrm{NLTS}}` applies only when cell k - 1 also holds a
transition. A positive shift is late.

Read head
=========

Readback
--------

The noiseless readback at time t is the sum over transitions

.. math::

   r(t) = \sum_k \frac{a_k - a_{k-1}}{2}\,
          \mathrm{erf}\!\left(\frac{2\sqrt{\ln 2}\,(t - t_k)}{PW_{50}}\right)

so an isolated transition has amplitude 1 and a 50% width of
:math:`PW_{50}`. Transitions more than three :math:`PW_{50}` plus three bit
periods away from t are taken as settled. The erf is evaluated with the
rational approximation of Abramowitz and Stegun (7.1.26), whose absolute
error is below 1.5e-7.

Noise and SNR
-------------

The bit response, the readback of one cell of a = 1 against a = -1, is

.. math::

   h(t) = \frac{1}{2}\left(\mathrm{erf}\!\left(\frac{2\sqrt{\ln 2}\,t}{PW_{50}}\right)
          - \mathrm{erf}\!\left(\frac{2\sqrt{\ln 2}\,(t - 1)}{PW_{50}}\right)\right)

Sampled once per bit at the cell boundaries it has two equal main taps
h(0) = h(1), 0.4908 at PW50/T of 1.0. The signal-to-noise ratio is

.. math::

   \mathrm{SNR} = 20 \log_{10} \frac{h(0)}{\sigma}

where :math:`\sigma` is the standard deviation of Gaussian noise that is
white up to half the bit rate and holds no power above it, in the same units
as h. Sampled once per bit it gives independent values of standard deviation
:math:`\sigma`.

The C model's plant samples the channel once per bit with taps h(k) / h(0), so
it adds independent noise of standard deviation :math:`10^{-\mathrm{SNR}/20}`
to each sample. The testbench's read head samples at 8 / B samples per bit for
B bits per cycle. It draws one value :math:`n_j` of standard deviation
:math:`\sigma = h(0)\,10^{-\mathrm{SNR}/20}` for each bit period j and adds

.. math::

   n(t) = \sum_{j = \lfloor t \rfloor - 7}^{\lfloor t \rfloor + 8} n_j\,
          \mathrm{sinc}(t - j)\,\mathrm{sinc}\!\left(\frac{t - j}{8}\right)

to the readback, an eight-lobe Lanczos interpolation of the bit-rate values, so
that both plants put the same noise into the signal band and the testbench's
oversampled ADC sees no noise above half the bit rate. Jitter, nonlinear
transition shift and the analog front end are not part of the SNR.

Jitter plant
------------

The error-rate runner of the C model can move a share J of the noise power
into transition jitter (``--jitter-share J``). The SNR then still counts the
whole noise power at the bit centres. The band-limited noise of the track is
scaled by :math:`\sqrt{1 - J}`, and every transition of the track is shifted
by a Gaussian value of standard deviation :math:`\sigma_j` (in bit periods),
drawn once per transition, with

.. math::

   g\,\sigma_j^2 = J\,\sigma^2, \qquad
   g = \frac{1}{2} \sum_{m=0}^{3} 2 \left(\frac{2c}{\sqrt{\pi}}
       e^{-c^2 (m + 1/2)^2}\right)^2, \qquad c = \frac{2\sqrt{\ln 2}}{PW_{50}}

where g is the mean noise power at a bit centre per unit of jitter variance
on random data. The shift of a transition moves the readback by the slope of
its erf, and half of the cell boundaries carry a transition. At PW50/T of
1.0, g is 0.8825, so a share of 0.5 gives :math:`\sigma_j` = 0.185 T at
6.0 dB and 0.165 T at 7.0 dB. The mix of ``make errate-train`` is J = 0.5,
which gives 0.196 T to 0.169 T over its points of 5.5 to 6.8 dB. The
equalized noise then depends on the pattern. At 5.5 dB in zone 0 with the
reset equalizer its standard deviation is 0.30 to 0.32 NRZ at a bit without
a transition from the bit before and 0.44 NRZ at a bit with one, where the
AWGN plant gives 0.45 to 0.48 NRZ for every pattern at 3.0 dB. These figures
come from the sector statistics of the section Trained predictors below.
Samples away from the bit centres see more of the jitter, because the slope
is steeper there, so the share at the ADC instants is larger than J.

The testbench's media offers the same jitter through ``jitter_rms``, in
addition to the noise of the SNR. The training test ``top_train_converge``
sets 0.12 T at 14 dB, where the jitter carries 57% of the noise power at the
bit centres by the gain above.

Re-reads
--------

The error-rate runner can write the track of a sector once and read it
several times (``--reads N``), as firmware does for multi-read averaging.
The first read draws exactly as a single read does, so a run counts the same
sectors whatever the number of reads. Every later read keeps the written
bits and the shift of every transition, which the jitter plant draws at
write time, and takes from a random stream of its own (seeded by the seed,
the sector and the read) a new noise value for every bit period, a new
frequency offset within the range of the run, a new phase of the first
sample and a new rise of the read gate. The front-end model starts every
read from reset.

A read can also meet a thermal-asperity pop as section Thermal asperity
gives (``--asperity P``, the probability of a pop in a read). Its start is
drawn uniformly over the data field, its amplitude is 1.5 and its decay 400
bit periods unless ``--asperity-amplitude`` and ``--asperity-decay`` say
otherwise, and ``CTRL.TA_EN`` is set for every read of such a run. Runs
without pops draw as before.

Averaging reduces only the noise that a re-read draws anew. Its share of the
noise power at the bit centres is

.. math::

   a = \frac{\sigma_n^2}{\sigma_n^2 + g\,\sigma_j^2}

with :math:`\sigma_n` the standard deviation of the track's noise and g and
:math:`\sigma_j` as in section Jitter plant. The AWGN plant gives a = 1 and
the jitter plant a = 1 - J. The runner prints a as ``read_share``. The ADC's
rounding and clipping and the front-end loops are not counted in a.

The C model of the media (section C model of the media) reads again in the
same way without an option. ``flw_media_write`` fixes the shift of every
transition when the bit is written, and every read of a stretch draws its
noise in the order of the read and a new phase at its start.

Trained predictors
------------------

``make errate-train`` compares the reset predictors with a set trained by the
C model's trainer in zones 0 and 7, on the AWGN plant and on the jitter plant
with J = 0.5. Every run goes through the front end at the reset settings, with
sectors back to back. A trained run first reads 20 sectors of its own at the
point's SNR, each alone with up to three detector passes, and trains on every
one that ends with zero syndrome before its last pass (144 rows a pass,
``TAP_STEP`` 4, ``VAR_STEP`` 10). The set is written back after each training
pass and is frozen before the counted sectors, which are the same as those of
the reset run. The reset set runs at the reset ``DET_CFG`` (K_EXT 8, K_AP 8)
and the trained set at K_EXT 3 and K_AP 21 (``TRAIN_K_EXT`` and
``TRAIN_K_AP``).

The reset scale of 64 whitens noise of 0.71 NRZ, while the equalized noise
near the 1e-2 points is smaller. The trained scales follow the noise, so the
trained set multiplies the channel costs and LLRs by about 2.3 on the AWGN
plant and 3.6 on the jitter plant. K_EXT is lowered and K_AP raised by about
that factor, which keeps the decoder's LLR unit and the weight of its
extrinsic on later passes close to those of the reset set. K_EXT 3 is used
on both plants. K_EXT 2 fits the jitter plant's factor better, but the
extrinsic clamp of 255 then limits the detector's magnitudes to 8.

The crossings are given in the table below, measured by ``make errate-train
ERRATE_SECTORS=1000`` with seed 1 and 1,000 sectors a point. Each zone and
plant was run on its own by ``TRAIN_ZONES`` and ``TRAIN_PLANTS``, at the
points of the target's lists (``TRAIN_SNRS_7`` and the others). The failed
sectors are given with the slipped ones in parentheses. The target prints each
crossing with its 95% interval. The gain is the reset crossing minus the
trained one, and its interval is the widest that the two crossings'
intervals allow.

.. list-table:: Sector failure rate of 1e-2 with reset and trained predictors
   :header-rows: 1
   :widths: 14 22 22 14 14 14

   * - Plant and zone
     - Reset, failed of 1,000
     - Trained, failed of 1,000
     - Reset
     - Trained
     - Gain
   * - AWGN, zone 7
     - 209 (3), 19 (2) and 1 (1) at 4.25, 4.35 and 4.45 dB
     - 66 (2), 2 (2) and 1 (1) at the same points
     - 4.37 dB (4.35 to 4.42)
     - 4.30 dB (4.29 to 4.34)
     - 0.07 dB (0.02 to 0.13)
   * - Jitter, zone 0
     - 28 (25), 8 (8) and 2 (2) at 5.5, 6.0 and 6.8 dB
     - 26 (24), 8 (8) and 2 (2) at the same points
     - 5.91 dB (5.71 to 6.47)
     - 5.91 dB (5.70 to 6.47)
     - 0.01 dB (-0.76 to 0.77)
   * - Jitter, zone 7
     - 920 (13), 22 (6) and 4 (4) at 6.0, 6.3 and 6.6 dB
     - 1,000 (26), 78 (9) and 4 (4) at 5.7, 6.0 and 6.3 dB
     - 6.44 dB (from 6.35, open above)
     - 6.21 dB (from 6.15, open above)
     - 0.23 dB (open)
   * - AWGN, zone 0
     - 13 (11), 8 (8) and 3 (3) at 3.0, 3.4 and 3.8 dB
     - 11 (11), 8 (8) and 3 (3) at the same points
     - 3.22 dB (open below, to 3.71)
     - 3.12 dB (open below, to 3.71)
     - 0.10 dB (open)

In zone 7 the failures near 1e-2 are sectors released by force, because the
back-to-back load gives way when a sector needs too many decoder iterations.
The trained set needs fewer, and gains 0.07 dB on the AWGN plant and 0.23 dB
on the jitter plant. The intervals of the jitter plant stay open above,
because the upper bound of the rate at the highest point of each curve (4
failures of 1,000) is 1.02%. At 5.7 dB no training sector decoded with the
reset set, so the trained run kept the reset set and failed every sector
exactly as the reset run did. A set that is to serve below the reset set's own
waterfall must therefore be trained at a higher SNR. The runner's line gives
the training sectors trained on as ``trained_on``. The reset points at 6.0
and 6.3 dB were measured by the target with its earlier lists (5.7, 6.0 and
6.3 dB for both sets), which was then stopped, and the other points of this
curve are the runner lines that the target gives at the present lists, run by
hand.

In zone 0 the slips of timing recovery set the failure rate near 1e-2, and
they do not depend on the predictors. On the jitter plant 24 of the trained
set's 26 failures at 5.5 dB and every failure at 6.0 and 6.8 dB had slipped,
and the reset set's failures likewise, so the two crossings coincide although
the trained set needs 7.1 decoder iterations a sector at 5.5 dB against 9.7.
Below 5.5 dB the back-to-back load gives way. In the target's first run of
this curve, whose trained points were 5.2, 6.0 and 6.8 dB, the trained set
failed 206 sectors at 5.2 dB, 199 of them released by force. The trained
point at 5.5 dB is the runner line that the target gives at the present
points, run by hand. On the AWGN plant the two sets differ by two sectors
that had not slipped, at 3.0 dB, and the 0.10 dB between their crossings
rests on those two. Both intervals stay open below, because the lower bound
of the rate at 3.0 dB lies under 1e-2.

The sector statistics in the table below show where the gain comes from and
where it does not. They were taken in zone 0 with seed 1, the sectors read
alone, by a copy of the runner that adds them and is not kept in the
repository: 40 sectors at 3.0 dB on the AWGN plant and 30 at 5.5 dB on the
jitter plant, with the set that ``make errate-train`` trains at the same
point.

.. list-table:: Sector statistics of the reset and trained predictors in zone 0
   :header-rows: 1
   :widths: 44 28 28

   * - Statistic
     - AWGN, 3.0 dB
     - Jitter, 5.5 dB
   * - Equalized noise by pattern, without prediction
     - 0.45 to 0.48 NRZ
     - 0.30 to 0.32 NRZ without a transition at the bit, 0.44 NRZ with one
   * - Prediction error with the trained taps
     - 0.45 to 0.48 NRZ
     - 0.30 to 0.32 and 0.42 NRZ
   * - Trained scales
     - 94 to 101
     - 143 to 156 and 103 to 110
   * - Mean cost of the written bits' branch without the bias, reset and
       trained (8 when the scale matches the noise)
     - 3.3 and 7.4
     - 2.1 and 7.4
   * - Branch costs at the limit of 511, whitened errors at a rail
     - none
     - none
   * - First-pass magnitudes at the largest value, reset (15) and trained (12)
     - 5% and 10%
     - 2% and 45%
   * - Training sectors trained on
     - 20 of 20
     - 19 of 20
   * - Mean decoder iterations, reset and trained
     - 11.4 and 10.5
     - 10.3 and 7.3

On the AWGN plant the reset equalizer leaves the noise nearly white and
nearly equal in every pattern, so the trained taps lower the prediction error
by about 1% and the trained set gains little beyond matching its scale to the
noise. On the jitter plant the noise of a bit with a transition is about 1.4
times that of one without, and the trained scales and biases follow it. That
is where the gain comes from, and not from the LLR scale. The runs of 300
sectors in this section were made with the runner by hand at the options of
the target, and their sets were trained with ``TAP_STEP`` 2 and ``VAR_STEP``
8. At 5.3 dB in zone 0 on the jitter plant (seed 2) the reset set failed 144
of 300 sectors and the trained set 13. The reset set with K_EXT 11 and K_AP 6,
which gives its LLRs the decoder unit of the trained set, still failed 127.
No branch cost was clipped with either set.

The earlier runs of this target, at single points of 400 sectors, showed no
gain for three reasons, each of them a setting of the run.

#. The trained set ran at K_EXT 2 with K_AP left at 8. K_EXT 2 limits the
   detector's magnitudes to 8, and K_AP 8 gave the decoder's extrinsic 2.3 to
   3.6 times less weight against the channel than the reset set gives it. In
   zone 0 at 3.0 dB on the AWGN plant (300 sectors) the trained set failed 8
   sectors with K_EXT 3 and K_AP 8 and 5 with K_AP 21, as many as the reset
   set, and every failure had slipped. On the jitter plant at 5.3 dB in zone 0
   (300 sectors, seed 2) the trained set failed 20 with K_EXT 2 and K_AP 32
   and 13 with K_EXT 3 and K_AP 21.
#. ``VAR_STEP`` 8 averages the variance over too few updates. With it and
   ``TAP_STEP`` 2 the trained scales lay at 91 to 108 where the noise of
   their patterns gives 94 to 100, and at 4.25 dB in zone 7 on the AWGN plant
   that set failed 122 of 1,000 sectors, against 66 with ``TAP_STEP`` 4 and
   ``VAR_STEP`` 10 and 209 with the reset set.
#. Their points lay where slips decide the failure rate, which is the same
   for both sets.

These reasons were measured on the present build, which fails fewer sectors
at 3.0 dB in zone 0 than the build of the earlier runs did (5 of the first
300 against 37 of 400 with the reset set), for a reason that was not looked
into.

The following were also checked. A set trained at 6.0 dB and used at 5.3 dB
on the jitter plant in zone 0 failed 12 of 300 sectors (seed 2), against 13
for the set trained at 5.3 dB, so the set does not have to be trained at the
SNR where it is used. An extrinsic clamp of 511 in place of 255, in a copy of
the detector model outside the repository, took the failures of K_EXT 2 at
the same point from 20 to 19 only, so the clamp is not what limits K_EXT 2.
The acquisition recursion, which uses the mean scale and no bias or
prediction, was not changed and its part was not measured.

Operating point
---------------

The error-rate target compares two builds of the same C model of the read
path. Both read the track of each sector at the ADC instants of a zone, with
the readback and noise above, a random phase and a frequency offset drawn
within 0.2% either way. The samples pass the analog front-end laws of the
section below and the front-end model with its loops, acquisition and
tracking, and then the equalizer, detector and decoder. Every sector is read
from the reset state of the front-end model. Precompensation, jitter and
nonlinear transition shift are left out.

The fixed-point build is bit-exact with the block. Its detector and decoder
run three passes, 10 iterations a round and 30 a sector, on sectors that
arrive back to back, and the scheduler section decides when each pass and
round runs and which sector is released by force. The floating-point build
shares the control flow of every unit and computes in floating point. A
windowed sinc of 448 taps takes the place of the Farrow interpolator, and the
detector and decoder run one pass of 50 iterations with floating-point LLRs,
each sector alone. A round of 50 iterations does not fit the sector period,
so under the scheduler most of its sectors would be released by force. Each
build runs closed loop on its own instance of the plant with the same data,
noise, phase and offset draws, so that its own VGA and CTLE codes reach its
own samples.

The drive settings were chosen on release 1.0's tracking loop, whose
detector read the equalizer, and the first lines that compare the two builds
below were measured on it. The short timing-error path of the
timing-recovery section came after them, and both builds have since been
measured on it at the reset and the calibrated settings (error-rate target
and loss budget below).

The slip runner takes the unwritten gap between sectors as ``RFE_SLIP_GAP``
(928 bits by default, 64 for the testbench's spacing). It raises the read
gate as the interface asks and as the testbench does, so that each preamble
starts within 4 bits of the first sample of the ADC word of the cycle after
the gate is first seen high, and a run fails if a sector misses that
placement. The runs before this placement raised the gate one cycle later, at
the word whose first sample had passed a point 0 to 4 bits before the
preamble. In zone 7 the preamble then started 3 to 14 bits ahead of the
acquisition's first sample and in zone 0 up to 8 bits ahead, while window 3
lies on the gap tone only for a preamble that starts between 8 bits before
and 4 bits after it (timing-recovery section). From 12 bits ahead, window 3
took in the first bits of SM2 and window 5 those of SM1. At 30 dB in zone 7
and +0.2% those sectors had a refined frequency error of +0.04% mean and
0.045% RMS, against at most 0.020% RMS at the other placements, and the
refined error of all 1,000 sectors fell from 0.021% to 0.015% RMS once the
gate was placed as the interface asks (tracks 1 to 200, run by hand). The
second sectors of tracks 89 and 450 at +0.2% show it. With the late gate their
preambles started 14 bits ahead, their refined errors were +0.087% and +0.078%
at 30 dB and +0.180% and +0.209% at 4.87 dB, and at 4.87 dB both slipped by
one bit, 130 and 158 data bits in. With the gate in place the preambles
started within 0.1 bit of the first sample, the refined errors were +0.023%
and +0.012% at 30 dB and +0.072% and +0.103% at 4.87 dB, and neither
slipped.

The table below gives the sectors that slipped at 4.87 dB in zone 7 on tracks
1 to 1,000 (``make model-rfe-slip RFE_SLIP_TRACKS=1000 RFE_SLIP_SNR=4.87
RFE_SLIP_ZONES=7``, with ``RFE_SLIP_GAP=64`` for the short gap), with the late
gate and with the gate in place. A sector that slipped before its data had its
sync mark found 64 to 128 bits early.

.. list-table:: Slipped and flagged sectors of 5,000 at 4.87 dB in zone 7
   :header-rows: 1
   :widths: 14 14 36 36

   * - Gap (bits)
     - Offset
     - Late gate
     - Gate in place
   * - 928
     - -0.2%
     - 5 slipped, 20 flagged
     - 3 slipped, 19 flagged
   * - 928
     - +0.2%
     - 6 slipped (2 before the data), 25 flagged
     - 4 slipped (2 before the data), 23 flagged
   * - 64
     - -0.2%
     - 4 slipped, 25 flagged
     - 3 slipped (1 before the data) and 2 without data, 24 flagged
   * - 64
     - +0.2%
     - 13 slipped (1 before the data), 29 flagged
     - 5 slipped (2 before the data) and 1 without data, 23 flagged

The sectors that slipped in their data with the gate in place began 141 to
390 data bits in, after refined errors of 0.08% to 0.18% of either sign, and
one of them (track 340, fifth sector, short gap, -0.2%) slipped back before
the postamble without the flag.
Track 627 slipped in its third sector at both offset signs, with either gate,
so that sector's own draws carry the slip. With the late gate the 16 slips in
the data at the short gap began after refined errors of 0.13% to 0.21% (one
-0.08%), and replayed with the same draws at 12 dB none slipped and their
refined errors fell to 0.04% to 0.11% with the same signs, so the refinement
has an error of its own on these draws. Of the sectors without data at the
short gap, the fourth of track 416 missed SM1 and was truncated at both
offset signs, and the third of track 599 found no sync mark at -0.2%.

No first sector of a track slipped in these runs, which earlier counted as 0
of 4,000 first sectors against 28 of 16,000 later ones. A first sector is read
the same way at either gap, because the data, noise and gate draws up to its
end do not depend on the gap, so those were 2,000 reads counted twice. Read
alone over more tracks with the late gate, 6 of 8,350 first sectors slipped
(tracks 1 to 3,893 at -0.2% and 1 to 4,457 at +0.2%, on tracks 2,047, 2,153,
2,432, 3,569 and 3,577, and on 2,153 at both signs), a rate within the spread
of the later sectors' 11 of 8,000 at the default gap.

With the gate in place, 8,000 first sectors read alone (tracks 1 to 4,000 at
each sign) had no slip in their data, and one (track 2,153 at -0.2%) was
framed a bit early, against 10 slips in the data of the 16,000 later sectors
at both gaps. The 500 bits read ahead of a first sector put its preamble 1.1
to 2.0 bits after the acquisition's first sample at +0.2%, and 3.0 to 4.0 bits
before or after it at -0.2%. Of the 10 later sectors that slipped in their
data, 8 had their preamble start 0.1 to 2.7 bits before that sample, where
about two fifths of the later sectors lie. That band was read off the slips
and then tested. Read with 497 bits ahead at +0.2% and 502 at -0.2%, which
puts the first preamble 1.0 to 1.8 bits before the sample, 7 of 7,999 first
sectors slipped in their data and 2 before it. With the refined frequency
error forced to +0.15% and to -0.15% (1,000 first sectors a run at +0.2%),
the first sectors placed in that band slipped 6 and 30 against 2 and 19 at
the default placement. The mean phase after the load differed by only 0.006
bit between the two placements (-0.018 against -0.024 bit), and at the
default placement with ``ACQ_SKIP`` 7 no first sector of 3,000 at +0.2%
slipped in its data.

These comparisons did not read the same noise at the two placements. The
plant draws one noise value per bit period in the order in which the head
reaches it, so a read that starts 3 bits earlier gives every bit period of the
track the value of its neighbour 3 bits on, and the two reads of a sector are
as independent as two sectors. The slip runner can instead draw the noise of
each bit period from the seed and its track position (``FLW_SLIP_TIED``), and
it can read every track twice, at a reference lead-in of 500 bits and at the
lead-in under test, and count the sectors that slip at only one of them
(``FLW_SLIP_HOLD``). A lead-in shorter by four sample periods (496.493 bits at
+0.2%) or longer by two (501.7465 bits at -0.2%) moves the preamble by 3.507
or 1.747 bits against the word grid and keeps every ADC sample at its track
position, so the two reads then differ only in how the samples are grouped
into words. The table below gives these same-draw runs of first sectors read
alone at 4.87 dB in zone 7 (``FLW_SLIP_READ=1 FLW_SLIP_HOLD=none
FLW_SLIP_LEAD_IN=...`` with the runner's zone, offset, SNR, track count and
first track as arguments).

.. list-table:: First sectors slipped with the same draws at two placements
   :header-rows: 1
   :widths: 10 14 14 14 12 12 12 12

   * - Offset
     - Refined error
     - Lead-in (bits)
     - Tracks
     - Slipped
     - Slipped at 500
     - Only at the lead-in
     - Only at 500
   * - +0.2%
     - as acquired
     - 497
     - 1 to 2,000
     - 2
     - 0
     - 2
     - 0
   * - -0.2%
     - as acquired
     - 502
     - 1 to 2,000
     - 2
     - 3
     - 1
     - 2
   * - +0.2%
     - as acquired
     - 496.493
     - 2,001 to 4,000
     - 1, before the data
     - 0
     - 1
     - 0
   * - -0.2%
     - as acquired
     - 501.7465
     - 2,001 to 4,000
     - 0, and 1 without data
     - 0
     - 0
     - 0
   * - +0.2%
     - -0.15% forced
     - 497
     - 1 to 1,000
     - 25
     - 26
     - 13
     - 14
   * - +0.2%
     - -0.15% forced
     - 496.493
     - 1 to 1,000
     - 26
     - 26
     - 13
     - 13
   * - +0.2%
     - +0.15% forced
     - 496.493
     - 1 to 1,000
     - 2
     - 1
     - 1
     - 0

With the same draws neither placement slips more, at either offset sign or
refined error. With the noise tied to the track, 3 of the 8,000 first
sectors of tracks 1 to 4,000 slipped at the default lead-in and 5 in the band
(one before its data). The first sector is therefore not spared by its
placement, and the earlier contrast of 0 of 8,000 against 9 of 7,999 is one
between independent draws of a few slips each.
Track 953 at +0.2%, which slipped 315 data bits in when read 497 bits ahead
with the noise drawn in read order (refined error -0.1159%), slipped at
neither lead-in with the tied noise (-0.0175% and -0.0042%), so that slip
came with its noise draw and not with its placement.

The placement does decide which of the marginal sectors slip. With the
refined error forced to -0.15% and the samples in place, 26 of the 39
sectors that slipped at either placement slipped at only one. These 26 were
read again with the results of chosen stages of the reference read written
over those of the read under test (``FLW_SLIP_HOLD``, phases held as the
distance of the next output from the lock point on the track), and the table
below gives those that still slipped at only one placement.

.. list-table:: Sectors of the 26 that slipped at one placement, with stages held
   :header-rows: 1
   :widths: 60 40

   * - Stages held from the reference read
     - Slipped at one placement
   * - none
     - 26
   * - gain exponent and VGA steps
     - 24
   * - offset loop at the entry
     - 26
   * - gain and offset
     - 24
   * - frequency and phase of the load
     - 15
   * - phase of the refinement (its frequency forced)
     - 18
   * - load and refinement
     - 11
   * - gain, offset, load and refinement
     - 10

Gain acquisition carries almost none of the dependence and timing
acquisition carries most of it, and the tracking loop's first cycles, where
the grid still sets the outputs of each cycle, carry the rest. The load and
the refinement pass a move of the word grid on as an error of no fixed sign.
Over the first sectors of tracks 1 to 400 at +0.2% and 4.87 dB, moving the
grid by four samples changed the frequency at the load by 0.047% RMS, the
refined frequency by 0.030% RMS, and the phase of the next output by 0.025
bit RMS after the load and 0.029 bit RMS after the refinement. The means moved
by at most 0.005% and 0.004 bit, and the gain exponent by 0.03 of its 0.93
RMS change. At 30 dB (tracks 1 to 200) the refined frequency still changed by
0.021% RMS, more than its own spread of 0.012% to 0.014% RMS at either
placement, so this part of the refinement's error is set by the samples'
grouping into words and not by the noise. In zone 0, at two samples a bit,
the same move (497.996 bits ahead, tracks 1 to 150 at 30 dB) changed the
refined frequency by only 0.004% RMS. That points at the acquisition
windows, which take whole samples. In zone 7 a sample spans 0.877 bit, so a
window of 20 or 32 bits holds one sample more or less as its edges fall
between samples. A probe of the model (``FLW_SLIP_EDGE_SHARE``) counts each
sample in a window by the share of its sample period that lies in the window.
With the probe, the move of the grid changed the refined frequency by 0.006%
RMS at 30 dB (tracks 1 to 200, with a mean change of +0.005%), and the refined
error at either placement fell from 0.015% and 0.016% RMS to 0.008% and
0.009%. At 4.87 dB (tracks 1 to 400) the change fell from 0.030% to 0.022%
RMS, and the refined error from 0.051% and 0.049% RMS to 0.048% and 0.047%,
because there the noise makes most of it. With the probe 1 of those 400 first
sectors slipped at the default lead-in and none in the band, against none at
either without it, which is too few to show an effect on the slips.

The placement of the preamble within the 4 bits that the interface allows
therefore needs no fix of its own. What the placement moves is the part of
the refined frequency error that comes from the windows' whole-sample edges,
and the fix for that belongs in the acquisition of flw_itr (Timing recovery,
Acquisition), where each window would weight its edge samples by their share
as the probe does. Its effect on the slip rate at 4.87 dB has not been
measured, and from the refined errors above it can only be small.

At the default gap carried state was ruled out by replays that return every
field of the front-end model and the plant's analog gain to reset 500 bits
ahead of each later sector, where the first sector's read begins. With the late gate at the
default gap they slipped 8 of 8,000 later sectors against 11, and 5 of the 11
slipped again with the same draws (tracks 89, 450 and 627 at +0.2%, 486 and
627 at -0.2%). Earlier probes that cleared the step sum S and the detector
history at the entry edge, or set the VGA or the offset loop back to reset,
also left the slips in place. After the 5 or 6 idle cycles of the short gap S
still holds up to 197,180 LSB at the entry edge, and it is zero after the 128
to 130 cycles of the default gap.

These replays were run outside make with the slip runner's environment
variables below.

.. list-table:: Replay settings of the slip runner
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Effect
   * - ``FLW_SLIP_RESET``
     - state fields returned to reset ahead of later sectors, by name
       (``itr.w``, ``plant.analog``) or group (``fe``, ``itr``, ``eq``,
       ``sync``, ``all``), a leading minus keeping one
   * - ``FLW_SLIP_RESET_SECTORS``
     - sectors that the reset applies to, every later sector without it
   * - ``FLW_SLIP_RESET_LEAD``
     - bits ahead of the preamble at which the fields are reset (500)
   * - ``FLW_SLIP_READ``
     - sectors read of the five written, from the first
   * - ``FLW_SLIP_LEAD_IN``
     - bits read ahead of the first sector (500)
   * - ``FLW_SLIP_REFINED``
     - refined frequency error of one sector or of all, forced
   * - ``FLW_SLIP_TIED``
     - noise of each bit period drawn from the seed and its track position
   * - ``FLW_SLIP_HOLD``
     - each track read first at the reference lead-in, with the sectors that
       slip at only one placement counted, and the named stages (``gain``,
       ``offset``, ``load``, ``refine``, ``timing``, ``none``) of the
       reference read held in the read under test, with the noise tied
   * - ``FLW_SLIP_HOLD_LEAD``
     - reference lead-in (500 bits)
   * - ``FLW_SLIP_EDGE_SHARE``
     - samples weighted by the share of their period inside each acquisition
       window (a probe of the model, not the unit's rule)
   * - ``FLW_SLIP_CLEAR``, ``FLW_SLIP_VGA``, ``FLW_SLIP_OFFSET``
     - step sum and detector history cleared at the entry edge, VGA or
       offset loop set to reset at each later gate rise
   * - ``FLW_SLIP_MARKS``
     - at each data start, the distance to SM1 or SM2 of the nearest other
       window searched in timing acquisition and in the search, and the
       sector's decision errors when a mark was found off its place or a
       window came within 3 (every sector with 2); at the end, the error rate
       of the decisions by 8 bits of the sector and the count of such windows
   * - ``FLW_SLIP_NONE``
     - the run fails if any sector slipped or gave no data

Drive settings
--------------

Both builds run at the settings that a drive's calibration leaves, which are
the same for the two. The CTLE code of each zone is chosen by a sweep of the
16 codes (``make errate-ctle``). For every code the equalizer and target are
trained as described below, and 300 sectors are read back to back by the
fixed-point build at an SNR a little above the point where the back-to-back
load gives way and nearly every sector fails. The code with the fewest failed
sectors is chosen, and the lower mean number of decoder iterations breaks a
tie. A sector without data counts as failed, whether its sync mark was
missed, its acquisition was lost or the scheduler had no room for it. The
table below gives the result with seed 1.

.. list-table:: Failed sectors of 300 in the CTLE sweep, without data in parentheses
   :header-rows: 1
   :widths: 20 40 40

   * - CTLE code
     - Zone 0 at 3.35 dB
     - Zone 7 at 4.30 dB
   * - 0
     - 300 (89)
     - 32 (30)
   * - 1
     - 300 (79)
     - 11 (4)
   * - 2
     - 282 (86)
     - 4 (0)
   * - 3
     - 53 (51)
     - 1 (0), chosen
   * - 4
     - 13 (6)
     - 2 (0)
   * - 5
     - 15 (8)
     - 16 (0)
   * - 6
     - 6 (0)
     - 7 (0)
   * - 7
     - 13 (6)
     - 3 (0)
   * - 8
     - 10 (0)
     - 177 (0)
   * - 9
     - 7 (3)
     - 85 (0)
   * - 10
     - 3 (0), chosen
     - 142 (0)
   * - 11
     - 5 (0)
     - 58 (0)
   * - 12
     - 8 (0)
     - 297 (3)
   * - 13
     - 12 (0)
     - 8 (0)
   * - 14
     - 50 (0)
     - 8 (0)
   * - 15
     - 6 (1)
     - 298 (1)

Zones 1 to 6 have not been swept, because the machine time went to the
error-rate target, and they keep the reset code of 6.
The counts of neighbouring codes differ by a few sectors, which is within the
spread of 300 sectors, so the sweep separates the poor codes from the good
ones but does not rank the good ones. In zone 0 codes 0 to 2 give far more
decoder iterations, and the load gives way. In zone 7 codes 8 to 12 and 15
fail far more often than their neighbours. Their trained taps differ, and the
sensitivity to the trained taps is described below.

The testbench writes the chosen codes (``ZONE_CTLE`` of its plant package,
code 10 in zone 0, code 3 in zone 7 and code 6 elsewhere) into the CTLE
fields of ``ZONE_CTRL`` before every read, and keeps the reset equalizer and
target. It therefore reads at the settings that ``ERRATE_SETTINGS=ctle`` gives
the error-rate runner. When the codes were first written, five top-level
tests failed. Each of them passed on the same bench with the writes left
out, and each failure was traced to the check and sector given in the table
below.

.. list-table:: Top-level failures with the chosen CTLE codes written
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Cause
     - Change
   * - ``top_forced``, ``top_forced_finish``, ``top_llr_release``
     - The hard sectors in zone 7 were read at 4 dB, where the decoder did
       not converge at code 6. At code 3 they were corrected in one pass of
       5 to 9 iterations, so no sector was released by force (``top_forced``
       sectors 3 to 6, ``top_forced_finish`` sectors 3 to 7,
       ``top_llr_release`` sector 0). At code 3 with the
       reset equalizer the C model, one pass of 60 iterations on each sector
       alone, failed 1 of 100 sectors at 3.7 dB and 200 of 200 at 3.2 dB,
       against 65 of 100 at 4 dB at code 6 (runner by hand).
     - The hard sectors are read at 3.2 dB.
   * - ``top_frontend_reset``
     - The front-end comparison kept its copy of the zone settings across
       the block's reset and gave its model code 10 in zone 0, while the
       register bank had returned to code 6, so the CTLE codes differed from
       the first edge after the reset.
     - The comparison returns its copy of the zone settings to the reset
       values at reset and loads those of the selected zone into the model.
   * - ``top_case_stats``
     - The gate over no marks rose as soon as the last sector had been read,
       so its search window held the last words of blank track in the front
       end, whose decisions on noise are random. The window matched SM2
       within the threshold, and the packet came with ``sm1_missed`` and
       ``truncated`` in place of ``no_sync``, so ``IRQ.NO_SYNC`` stayed
       clear. The codes only moved the draws, and a rebuilt bench at the same
       codes gave ``no_sync`` on the same seed.
     - The gate waits 100 cycles, so that the front end holds only the
       plant's zero input and no mark can be matched.

With the codes written and these changes, ``top_forced``, ``top_forced_finish``
(seeds 1 and 2), ``top_llr_release``, ``top_case_stats`` and
``top_frontend_reset`` (seeds 1 and 2) pass on their listed seeds, and so
does ``top_readback_operating`` on seeds 1 to 3 at 4.87 dB, whose 12 sectors
read with the written LBA were all corrected (zones 5, 1 and 7). The hard
sectors of ``top_forced`` failed in one pass of 10 iterations (sector 6 in
three passes) and were released by force, and the hard sector of
``top_llr_release`` was released after 45 iterations of its round. Every
other top-level test that reads was then run on its listed seeds with ``make
test-NAME`` (76 runs). All passed but the known failure ``top_train_boundary``,
which failed on seeds 1 and 2 as listed, its first sector of the third pair
ending with ``no_sync``. ``top_load`` corrected its 20 sectors in 3.30
iterations a sector on average. The write-path tests and the long runs
(``make load-long``, ``make sweep-long``, ``make train-load-long``) were not
run with the codes written.

The equalizer and target are trained from their reset values with
``CTRL.LMS_EN`` set, over 6 sectors at the reset steps (``TAP_STEP`` 2,
``TARGET_STEP`` 4) and 12 more at steps 16 times smaller (``TAP_STEP`` 6,
``TARGET_STEP`` 8), all at 5.06 dB. ``LMS_EN`` is then cleared, so the taps
and the target are frozen and the detector offset applies again. The
training sectors are drawn apart from the measured ones, from the same seed.
The smaller steps are needed because the reset steps leave the outer taps
noisy at an SNR near the operating point. Taps frozen straight after
10 sectors at the reset steps failed 298 of 300 sectors at 4.4 dB in zone 7
against 9 with the reset equalizer, and taps trained at 20 dB failed 9 of 100
(runs of the runner by hand at code 6). Even with the smaller steps the result
depends on the training sectors. Training from seeds 1, 2 and 3 failed 5, 0
and 7 of 300 sectors at 4.4 dB in zone 7 (code 6, by hand). The trained taps
and target of zones 0 and 7 at their chosen codes are given below, in the
register units (Q1.6 taps, Q2.5 target).

.. list-table:: Trained equalizer and target at the chosen CTLE codes
   :header-rows: 1
   :widths: 20 64 16

   * - Set
     - Taps h0 to h15
     - g1, g2
   * - Reset
     - 0 0 0 0 0 0 2 -13 82 14 0 0 0 0 0 0
     - 10, 1
   * - Zone 0, code 10
     - 1 -1 0 -1 0 -3 2 -6 82 21 -3 1 -1 0 0 0
     - 10, -2
   * - Zone 7, code 3
     - 0 -1 -1 0 0 1 0 -7 82 20 0 1 -2 0 -1 -2
     - 13, -1

The sets above were trained on release 1.0's tracking loop. On the short
timing-error path the training lines of ``make errate`` give the sets below,
at the same codes and from the same training sectors. The first two were
trained with the runner's read gate one word later than the interface asks,
and the run of ``make errate-budget`` in the loss budget below trained the
same sets. The last two are trained with the gate placed as the interface
asks, and the short-path lines of the error-rate target below read them. The
CTLE sweep has not been run again on the short path, so the codes are still
those chosen on release 1.0's loop.

.. list-table:: Trained equalizer and target on the short timing-error path
   :header-rows: 1
   :widths: 20 64 16

   * - Set
     - Taps h0 to h15
     - g1, g2
   * - Zone 0, code 10, late gate
     - 0 -2 -1 -2 1 -2 2 -7 82 20 -3 0 -1 0 0 0
     - 8, -2
   * - Zone 7, code 3, late gate
     - 1 -2 -1 1 0 1 0 -11 82 16 -4 2 -1 0 1 -2
     - 9, -2
   * - Zone 0, code 10
     - 0 -2 -1 -2 1 -2 2 -7 82 20 -3 -1 0 0 0 0
     - 8, -2
   * - Zone 7, code 3
     - 1 -2 0 0 1 1 1 -12 82 15 2 1 -1 1 0 -1
     - 8, 0

Error-rate target
-----------------

The table below gives the SNR of a sector failure rate of 1e-2 of each build,
with the 95% interval of the crossing, at seed 1. The calibrated lines were
measured by ``make errate ERRATE_CHAIN_SECTORS=1000``, with 3,000 sectors a
point for the fixed-point build and 1,000 for the floating-point build, whose
points take about four times as long. The points were run in batches of
the runner lines that the command gives. The reset lines of the fixed-point
build were measured before the settings existed, by the runner lines that
``make errate ERRATE_SETTINGS=reset`` gives with points at 3.2 to 3.9 dB in
zone 0 and 4.4 to 4.7 dB in zone 7. The reset lines of the floating-point build
are the runner lines of the same command with points at 3.2 to 3.6 dB and 4.3
to 4.7 dB, run by hand with 3,000 sectors a point. Where an interval reaches
past the highest point, the failures above the crossing are mostly slips,
whose rate falls slowly.

.. list-table:: Sector failure rate of 1e-2, SNR and 95% interval
   :header-rows: 1
   :widths: 40 30 30

   * - Build and settings
     - Zone 0
     - Zone 7
   * - Fixed point, calibrated, back to back
     - 3.48 dB, 3.32 dB to past 3.70 dB
     - 4.18 dB, 4.08 dB to past 4.30 dB
   * - Floating-point chain, calibrated, alone
     - above 3.5 dB, the highest point
     - 4.20 dB, below 4.0 dB to past 4.4 dB
   * - Gap, calibrated
     - below -0.02 dB
     - -0.02 dB
   * - Fixed point, reset settings, back to back
     - 3.69 dB, 3.47 dB to past 3.90 dB
     - 4.56 dB, 4.48 dB to past 4.70 dB
   * - Floating-point chain, reset settings, alone
     - above 3.6 dB, the highest point
     - 4.40 dB, 4.31 dB to past 4.70 dB
   * - Gap, reset settings
     - below 0.09 dB
     - 0.16 dB
   * - Fixed point, reset settings, back to back, short timing-error path,
       read gate placed as the interface asks
     - 3.08 dB, 3.03 to 3.14 dB
     - 4.39 dB, 4.38 to 4.40 dB
   * - Floating point at the bit centres, one pass, 50 iterations
     - 2.71 dB, 2.70 to 2.72 dB
     - 2.71 dB, 2.70 to 2.72 dB
   * - Fixed point on bit-rate samples at the cell boundaries, one pass,
       50 iterations
     - 5.40 dB, 5.37 dB to past 5.45 dB
     - 5.40 dB, 5.37 dB to past 5.45 dB
   * - Floating point on the same samples
     - 5.34 dB, 5.31 to 5.40 dB
     - 5.34 dB, 5.31 to 5.40 dB

The last three lines do not depend on the zone. The bit-centre line is stage 1
of the loss budget below and was measured by ``make errate`` before the
floating-point build of the chain existed, at 3,000 sectors a point. The
bit-rate lines use the C model's bit-rate plant above, without the front end
and the equalizer, and were measured with ``make errate-bitrate
ERRATE_SECTORS=400 ERRATE_SEED=2`` (400 sectors a point).

In zone 7 the calibrated fixed-point points failed 77, 35, 29 and 22 of 3,000
sectors at 4.0, 4.1, 4.2 and 4.3 dB, of which 38, 30, 27 and 22 had slipped
(``slip_failures`` of the runner's line). The floating-point points failed 16,
10 and 8 of 1,000 sectors at 4.0, 4.2 and 4.4 dB, and every one of them had
slipped. In zone 0 the calibrated fixed-point points failed 48, 42, 34 and 21
of 3,000 sectors at 3.2, 3.3, 3.4 and 3.7 dB, and every one of them had
slipped. The floating-point points failed 36, 17, 14 and 12 of 1,000 sectors
at 2.9, 3.1, 3.3 and 3.5 dB, of which 20, 17, 14 and 12 had slipped. At the
reset settings the fixed-point build failed 80, 33, 28 and 24 sectors at 4.4,
4.5, 4.6 and 4.7 dB in zone 7, of which 29, 29, 27 and 24 had slipped, and 59,
44, 35 and 21 at 3.2, 3.4, 3.6 and 3.9 dB in zone 0, of which 51, 37, 34 and
20 had slipped. The floating-point build failed 42, 21 and 21 sectors at 4.3,
4.5 and 4.7 dB in zone 7, of which 27, 18 and 19 had slipped, and 54, 39 and
34 at 3.2, 3.4 and 3.6 dB in zone 0, of which 49, 35 and 33 had slipped.

Above the crossing nearly every failure of either build is a slip, so both
builds meet the same floor. The floating-point build shares acquisition and
the loop structure of timing recovery with the fixed-point build and slips as
often, so a slip that both make does not show in the gap. Slips are counted
apart by ``make model-rfe-slip``. The calibrated settings move the
fixed-point point by 0.38 dB in zone 7 and 0.21 dB in zone 0.

In zone 7 the gap is -0.02 dB at the calibrated settings and 0.16 dB at the
reset settings, within the 0.3 dB of the requirements. In zone 0 the
floating-point build does not reach 1e-2 below 3.5 dB at the calibrated
settings or below 3.6 dB at the reset settings, so ``make errate`` finds no
crossing there and fails. The fixed-point build crosses first in that zone.
Note that the floating-point build runs one detector pass against three for
the fixed-point build, and at its slip floor its failures fall by only 2 in
1,000 sectors from 3.3 to 3.5 dB. Every calibrated crossing has an open
interval, so no gap has a closed one. The zone 0 line is explained with the
short-path lines below.

With adaptation live from the trained values through the measured sectors,
at the reset steps, the fixed-point build failed 946, 850, 724 and 576 of
1,000 sectors at 4.0, 4.1, 4.2 and 4.3 dB in zone 7 (``make errate-live
ERRATE_ZONES=7 ERRATE_SECTORS=1000``), and 930, 847, 714 and 563 of them
were released by force. It does not reach 1e-2 in that range. The
reset steps leave the taps as noisy as in training, and ``LMS_EN`` also
removes the detector offset. Zone 0 was not run with adaptation live.

On the short timing-error path both builds were run at the calibrated
settings, with the runner's read gate placed as the interface asks, by the
runner lines of ``make errate ERRATE_CHAIN_SNRS_0="3.1 3.3 3.5"
ERRATE_CHAIN_SNRS_7="3.55 3.62 3.7"``, 3,000 sectors a point for each build,
seed 1. The fixed point ran at the points of ``ERRATE_FIXED_SNRS_0`` (3.1 and
3.3 dB, its 3.5 dB point left out) and ``ERRATE_FIXED_SNRS_7`` (3.75, 3.82
and 3.9 dB). The chain's earlier points of 3.5 and 3.7 dB in zone 0 and 3.62
and 3.7 dB in zone 7 did not bracket its crossing, so lower points were
added, and ``ERRATE_CHAIN_SNRS_0`` and ``ERRATE_CHAIN_SNRS_7`` now hold 3.1
and 3.3 dB and 3.55 and 3.62 dB. The lines were run in batches, and the gap
step of the target was run on the joined lines. The floating-point chain
reads through the sinc of 448 taps described below. At the reset settings
the fixed-point lines are those of ``make errate ERRATE_SETTINGS=reset
ERRATE_FIXED_SNRS_0="2.9 3.0 3.2" ERRATE_FIXED_SNRS_7="4.3 4.45"``, with
10,000 sectors at 4.45 dB and 6,000 at 3.2 dB (two runs each, the second
from ``--first-sector`` 5000 or 3000, counts added) and 3,000 at the others. The
floating-point reset line of zone 7 is the chain's lines of ``make errate
ERRATE_SETTINGS=reset ERRATE_CHAIN_SECTORS=1000 ERRATE_CHAIN_SNRS_7="4.15
4.3"``. The floating-point chain was not run at the reset settings in zone
0. The table below gives the crossings.

.. list-table:: Sector failure rate of 1e-2 on the short timing-error path
   :header-rows: 1
   :widths: 40 30 30

   * - Build and settings
     - Zone 0
     - Zone 7
   * - Fixed point, calibrated, back to back
     - 3.25 dB, interval open
     - 3.78 dB, 3.77 to 3.80 dB
   * - Floating-point chain, calibrated, alone
     - 3.27 dB, interval open
     - 3.59 dB, 3.58 to 3.62 dB
   * - Gap, calibrated
     - -0.02 dB, interval open
     - 0.19 dB, 0.15 to 0.22 dB
   * - Fixed point, reset settings, back to back
     - 3.08 dB, 3.03 to 3.14 dB
     - 4.39 dB, 4.38 to 4.40 dB
   * - Floating-point chain, reset settings, alone
     - not run
     - 4.26 dB, interval open
   * - Gap, reset settings
     - not formed
     - 0.13 dB, interval open

The failed sectors of each point are given in the table below, with the
sectors that had slipped (``slip_failures`` of the runner's line) and those
released by force in parentheses.

.. list-table:: Failed sectors on the short timing-error path, slipped and forced in parentheses
   :header-rows: 1
   :widths: 40 30 30

   * - Build and settings
     - Zone 0
     - Zone 7
   * - Fixed point, calibrated, 3,000 sectors
     - 42 (40, 4) at 3.1 dB, 27 (27, 2) at 3.3 dB
     - 65 (9, 65) at 3.75 dB, 12 (8, 12) at 3.82 dB, 8 (7, 8) at 3.9 dB
   * - Floating-point chain, calibrated, 3,000 sectors
     - 45 (42, 0) at 3.1 dB, 28 (28, 0) at 3.3 dB, 22 (21, 0) at 3.5 dB
     - 67 (12, 0) at 3.55 dB, 19 (12, 0) at 3.62 dB, 9 (8, 0) at 3.7 dB
   * - Fixed point, reset settings
     - 563 (30, 576) at 2.9 dB and 47 (22, 23) at 3.0 dB of 3,000, 32 (28, 0) at 3.2 dB of 6,000
     - 224 (9, 222) at 4.3 dB of 3,000, 26 (13, 21) at 4.45 dB of 10,000
   * - Floating-point chain, reset settings, 1,000 sectors
     - not run
     - 53 (5, 0) at 4.15 dB, 5 (4, 0) at 4.3 dB
   * - Floating-point chain, reset settings, trained predictors, 1,000
       sectors, late gate
     - not run
     - 36 (1, 0) at 4.0 dB, 4 (1, 0) at 4.15 dB

In zone 7 the fixed point's failures near its crossing are sectors released
by force (65 of 65 at 3.75 dB and 12 of 12 at 3.82 dB), because the
back-to-back load gives way, while the floating-point chain decodes each
sector alone and slipped on 12 of its 67 failed sectors at 3.55 dB. The
calibrated gap of zone 7 is therefore the cost of the scheduler's limits on
the fixed point's detector and decoder, stage 8 of the loss budget, and not a
rounding or word length. The RTL cannot remove it by a fixed-point change.
Only more decoder iterations within the sector period, an architecture
decision, would move it. In zone 0 nearly every failure of either build has
slipped, so both builds meet the same slip floor there, and the zone 0 gap
measures that floor rather than the detector and decoder. The slip floor
falls slowly with SNR, so the zone 0 crossings have open intervals.

With the late gate the calibrated crossings were 3.87 dB (fixed point) and
3.67 dB (floating-point chain, 1,000 sectors a point) in zone 7 and 3.20 and
3.56 dB in zone 0. Placing the gate as the interface asks also changes the
training sectors, and the trained sets moved as given in the drive settings
above, so these runs do not separate the gate's effect on training from its
effect on the measured sectors. With the trained taps the fixed point failed
8 of 3,000 sectors at 3.9 dB in zone 7. The same code with the reset
equalizer failed 5 of 3,000 there with the late gate (the
``ERRATE_SETTINGS=ctle`` lines below), which was not run again, so the two
are not compared.

On release 1.0's loop the floating-point chain in zone 0 did not cross 1e-2
below 3.5 dB, its highest point, while the fixed point crossed at 3.48 dB.
Its 12 failed sectors of 1,000 at 3.5 dB (95% interval 0.7% to 2.1%) held the
fixed point's 1.1% at 3.4 dB, so that line did not show the reference to be
worse. Its points stopped below its crossing. To find the cause, the same 300
sectors were read at 3.3 dB in zone 0 at the calibrated settings by the
fixed point, by the floating-point chain, and by the floating-point chain
with the Farrow interpolator computed in floating point in place of the sinc
(a build of a copy of the model, the runner by hand with ``--trace 1``). The
fixed point failed 5 sectors, and each floating-point chain failed the same 5
and one more, all of them slipped. The sinc is therefore not the cause. The
extra slip comes from the floating-point front-end loops or from the values
that timing recovery reads in that build, and it was not isolated further.
On the short path with the late gate the floating-point chain again crossed
above the fixed point in zone 0 (3.56 against 3.20 dB, both intervals open).
With the gate placed as the interface asks it crosses at 3.27 dB against the
fixed point's 3.25 dB, and at 3.3 dB it failed 28 of 3,000 sectors against
27 for the fixed point, every one of them slipped. With the late gate the
chain at the reset settings failed only 2 of 1,000 sectors at 3.8 and at
4.1 dB in zone 0, so its slips at the calibrated settings came with CTLE code
10 or the trained taps. That line was not run again.
The LLR scaling cannot move the floating-point build, because its decoder is
a normalized min-sum, which does not change with a common scale of its
inputs, and its single pass takes no a-priori values. Decoding alone does not
explain the line either, because its failures in zone 0 are slips. No fault
of the floating-point build was located, so it was not changed for zone 0.
With the gate in place its zone 0 failures are as many as the fixed
point's (45 and 28 of 3,000 at 3.1 and 3.3 dB against 42 and 27), so its
higher slip rate in zone 0 is not seen on these lines.

The floating-point chain was also run in zone 7 at the reset settings with
the predictor set that the fixed point trains at each point's SNR, on 20
sectors of their own with the options of ``make errate-train`` (144 rows,
``TAP_STEP`` 4, ``VAR_STEP`` 10, K_EXT 3 and K_AP 21). The floating-point
build cannot train, so the fixed point writes the set with the runner's
``--predictors-out`` and the chain reads it with ``--predictors``. These are
the runner lines of ``make errate-chain-predictors
ERRATE_CHAIN_SECTORS=1000``, run in the same batches with the late gate, and
the reset-predictor points are those of the late gate's reset line, which
crossed at 4.21 dB. They were not run again. At 4.0 and 4.15 dB the chain failed 509 and 43 of 1,000 sectors with the
reset predictors and 36 and 4 with the trained sets, which cross 1e-2 at
4.09 dB (interval open), 0.12 dB below the reset predictors' 4.21 dB. K_EXT and K_AP do not act on the
floating-point build's single pass.

The sinc of the floating-point build is measured by the front-end model test
of ``make model-test``, which compares it on noiseless readback at the ADC
rate with a sinc 16 times as wide and takes the difference as noise added at
3.7 dB in zone 0 and 4.4 dB in zone 7. The aim is a loss under 0.01 dB in
each zone. The sinc of 256 taps, 128 samples either side, with a Kaiser beta
of 2.0 lost 0.0137 dB in zone 7, and no window of that width met the aim in a
copy of the test run by hand with other windows (0.0120 dB at a beta of 0.5,
0.0120 dB rectangular, 0.025 dB Hann). The delay line holds only 128 samples
ahead of the interpolated point, so the window was lengthened behind it to
320 samples, 448 taps in all, at a beta of 0.5. That sinc loses 0.0089 dB in
zone 7 and 0.0001 dB in zone 0, and the test now checks both zones. The
oldest sample that it reads lies 58 edges back, within the 64 edges of
history. The short-path chain points above were measured with the 448-tap
sinc, and the late gate's earlier points with the 256-tap sinc.

With the late gate the floating-point chain was measured with the sinc of 448
taps at the calibrated settings, 1,000 sectors a point, as stage 11 of the
run of ``make errate-budget`` in the loss budget below. That run was not
repeated with the gate in place. Its runner lines are those of the
chain in ``make errate ERRATE_CHAIN_SECTORS=1000`` at
``ERRATE_CHAIN_SNRS_0="3.3 3.9"`` and ``ERRATE_CHAIN_SNRS_7="3.62 3.7"``, and
the gap step of ``make errate`` (``model/py/errate_gap.py`` with
``--fixed`` and ``--float``) was run on that run's lines. The table below
gives the crossings beside the fixed point of the same run (stage 10, 600
sectors a point at 3.0 and 3.5 dB in zone 0 and at 3.82 and 3.9 dB in zone 7,
with the stage's runner line at 4.0 dB added after the run) and beside the
late gate's fixed-point line of 3,000 sectors a point (3.20 and 3.87 dB).

.. list-table:: Floating-point chain with the 448-tap sinc, calibrated settings
   :header-rows: 1
   :widths: 40 30 30

   * - Build and points
     - Zone 0
     - Zone 7
   * - Floating-point chain, 448-tap sinc, 1,000 sectors
     - 3.52 dB, interval open
     - 3.67 dB, interval open
   * - Failed sectors, slipped in parentheses
     - 15 (15) at 3.3 dB, 5 (5) at 3.9 dB
     - 53 (3) at 3.62 dB, 4 (1) at 3.7 dB
   * - Fixed point of the same run, 600 sectors
     - 3.42 dB, interval open
     - 3.88 dB, interval open
   * - Gap within the run
     - -0.10 dB, interval open
     - 0.21 dB, interval open
   * - Gap to the fixed-point line of 3,000 sectors (3.20 and 3.87 dB)
     - -0.32 dB, interval open
     - 0.20 dB, interval open

The wider sinc leaves the chain where the 256-tap sinc put it. In zone 7 its
points failed 53 and 4 sectors against 53 and 3, and the crossing stays at
3.67 dB, although the interval of the crossing no longer closes because the
upper bound of 4 in 1,000 is 1.02%. In zone 0 the chain again crosses above
the fixed point, and every one of its failures there had slipped. Zone 7
meets the 0.3 dB of the requirements by its point, and neither gap has a
closed interval.

On the short path at the reset settings, with the gate placed as the interface
asks, the zone 7 line crosses at 4.39 dB (4.38 to 4.40 dB) on two points, 224
of 3,000 sectors at 4.30 dB and 26 of 10,000 at 4.45 dB. At 4.30 dB 222 of the
failed sectors were released by force and 9 had slipped. In zone 0 the line
crosses at 3.08 dB (3.03 to 3.14 dB), with 563 and 47 of 3,000 sectors failed
at 2.9 and 3.0 dB and 32 of 6,000 at 3.2 dB. At 2.9 dB 576 sectors were
released by force, so below the crossing the back-to-back load gives way, and
at 3.2 dB none were. With the late gate the same lines crossed at 4.37 dB in
zone 7 (212 and 3 of 3,000 failed at 4.30 and 4.45 dB) and at 3.05 dB in zone
0 (456, 35 and 19 at 2.9, 3.0 and 3.2 dB), 0.64 dB below release 1.0's loop in
zone 0.

The acquisition skip ``ACQ_SKIP`` (``ITR_CFG`` bits 17 to 10) was compared at
its reset value of 4 and at 6 on the same sectors at the reset settings, with
``FLW_ITR_CFG=0xB8001963`` on the runner lines of ``make errate
ERRATE_SETTINGS=reset`` for 6. Zone 7 was read at 4.45 dB on 10,000 sectors
and zone 0 at 3.2 dB, the highest point of its reset line, on 6,000, the same
runs as the reset lines above. The causes were read from the runner's
``--trace 1`` output. A slipped failure is one counted in ``slip_failures``, a
failure without sync found no data start (``no_data``), and the rest failed in
the decoder. The table below gives the counts with the 95% interval of each
failure rate.


.. list-table:: Failed sectors at ACQ_SKIP 4 and 6, reset settings
   :header-rows: 1
   :widths: 14 14 14 22 12 12 12

   * - Zone
     - ``ACQ_SKIP``
     - Sectors
     - Failed (95% interval)
     - Slipped
     - No sync
     - Decode
   * - 7
     - 4
     - 10,000
     - 26 (0.18% to 0.38%)
     - 13
     - 5
     - 8
   * - 7
     - 6
     - 10,000
     - 21 (0.14% to 0.32%)
     - 11
     - 3
     - 7
   * - 0
     - 4
     - 6,000
     - 32 (0.38% to 0.75%)
     - 28
     - 4
     - 0
   * - 0
     - 6
     - 6,000
     - 39 (0.48% to 0.89%)
     - 36
     - 2
     - 1

In zone 7, 12 sectors failed at both values, 14 at 4 only and 9 at 6 only, and
a sign test on the 23 that differ gives p = 0.40. In zone 0, 21 failed at
both, 11 at 4 only and 18 at 6 only (p = 0.27). Neither zone shows a
difference outside the intervals, so the reset value stays 4.

With release 1.0's tracking loop, whose lock point lay 0.39 bit after the cell
start, zone 7 crossed at 4.56 dB, and its points failed 80, 33, 28 and 24
sectors at 4.4, 4.5, 4.6 and 4.7 dB, of which 29, 29, 27 and 24 had slipped.
In zone 0 that loop failed 59, 44, 35 and 21 at 3.2, 3.4, 3.6 and 3.9 dB, of
which 51, 37, 34 and 20 had slipped. The timing recovery before it (eight-tap
cubic interpolator and a refinement on the gap tone alone) crossed at 5.20 dB
in zone 7 and 4.11 dB in zone 0 with the same runner.

The table below gives the short path 0.5 and 1.0 dB above each zone's point
at the reset settings, measured by the fixed-point runner lines of ``make
errate ERRATE_SETTINGS=reset ERRATE_ZONES="0 7" ERRATE_FIXED_SNRS_0="3.55
4.05" ERRATE_FIXED_SNRS_7="4.87 5.37"`` (3,000 sectors a point, seed 1). A
slipped failure is one counted in ``slip_failures``. The flagged sectors are
those with ``cycle_slip``, whether they decoded or not.

.. list-table:: Short path above the 1e-2 point, reset settings
   :header-rows: 1
   :widths: 10 22 14 18 18 18

   * - Zone
     - SNR
     - Failed
     - Failure rate
     - Slipped failures
     - Flagged
   * - 0
     - 3.55 dB (point + 0.5)
     - 12
     - 4.0e-3
     - 12 (100%)
     - 15
   * - 0
     - 4.05 dB (point + 1.0)
     - 5
     - 1.7e-3
     - 5 (100%)
     - 5
   * - 7
     - 4.87 dB (point + 0.5)
     - 2
     - 6.7e-4
     - 2 (100%)
     - 8
   * - 7
     - 5.37 dB (point + 1.0)
     - 1
     - 3.3e-4
     - 1 (100%)
     - 4

Above either point every failure had slipped, so the failure rate there is
the loop's slip floor. It falls by only a factor of 2.4 (zone 0) and 2 (zone
7) over the second 0.5 dB. The zone 7 failures were released by force and
the zone 0 ones were not. The table was measured with the late gate. With the
gate placed as the interface asks the same lines failed 14 and 4 sectors in
zone 0 (11 and 4 slipped, 3 without data) and 5 and 2 in zone 7, every one
slipped.

On the short path at the chosen CTLE code of zone 7 (code 3) with the reset
equalizer and the late gate, the fixed point failed 5, 3, 3, 2, 2, 2 and 1 of 3,000 sectors at
3.9, 4.0, 4.1, 4.2, 4.3, 4.4 and 4.5 dB, and every failure had slipped and
was released by force (the fixed-point lines of ``make errate
ERRATE_SETTINGS=ctle ERRATE_ZONES=7 ERRATE_FIXED_SNRS_7="3.9 4.0 4.1 4.2 4.3
4.4 4.5"``). Its 1e-2 crossing lies below 3.9 dB and was not measured, and the
floor of two or three slipped sectors in 3,000 stays over 0.6 dB.

The operating SNR is 0.5 dB above the fixed-point zone 7 point of the short
timing-error path at the reset settings. The testbench names it
``OPERATING_SNR_DB``, and the top-level read-back and load tests run there
(test plan). It is set to 4.87 dB, from the point of 4.37 dB measured with
the late gate. With the gate placed as the interface asks the point is
4.39 dB, which puts the operating SNR at 4.89 dB, and the testbench has not
been changed to it, so its reads and every figure given at 4.87 dB lie 0.02 dB
below the operating SNR. Taking SM1 and SM2 only without error during timing
acquisition left the point at 4.39 dB (223 of 3,000 sectors failed at 4.30 dB
and 25 of 10,000 at 4.45 dB, against 224 and 26 before, runner lines of
``make errate ERRATE_SETTINGS=reset`` with ``ERRATE_FIXED_SNRS_7="4.30 4.45"``). The testbench now reads at the chosen CTLE codes with the reset
equalizer (drive settings below), whose zone 7 point lies below 3.9 dB and was
not measured, so at its own settings it reads more than 0.97 dB above the
point rather than 0.5 dB.

The testbench's back-to-back reads slip more often than the C model's runs.
The table below compares the plants of the error-rate runner (``make
errate``), the slip runner (``make model-rfe-slip``) and the testbench's load
tests. All three define the SNR on h(0) with the same band-limited noise and
read sectors of 37,072 bits at PW50/T 1.0 and the reset CTLE code.

.. list-table:: Plants of the slip comparison
   :header-rows: 1
   :widths: 22 26 26 26

   * - Property
     - Error-rate runner
     - Slip runner
     - Testbench load tests
   * - Jitter, NLTS, precompensation
     - none
     - 0.02 T, 0.05 T, ``ZONE_PRECOMP`` reset table
     - as the slip runner
   * - Frequency offset
     - drawn for each sector within 0.2% either way
     - +0.2% or -0.2%
     - one draw for the whole run (-0.138% on seed 1)
   * - Front end between sectors
     - reset before every sector
     - 928 bits from postamble to preamble
     - 64 bits from postamble to preamble, gate low for about 40

Jitter, NLTS and the reset precompensation table add about 1.6% to the noise
power at the lock phase of 0.375 bit at 4.87 dB, so about 0.07 dB, by an
estimate from the readback law outside make. That does not account for the
difference. A copy of the slip runner with the sector pitch cut from 38,000
to the testbench's 37,136 bits, run outside make on the same 400 tracks at
zone 7 and -0.138%, gave the results below with the late gate. The longer
runs with ``RFE_SLIP_GAP`` given above did not confirm the gap as the cause
(17 against 11 slips in 10,000 sectors), and the first sectors that they
seemed to spare were spared by the placement of their preambles. In the testbench
at 5.06 dB ``make train-load-long`` failed 3 of 200 sectors with
``cycle_slip`` in its read without training. At 4.87 dB it flagged 2 of 200
sectors without training and 4 with training, one of which failed, while
``make load-long`` flagged none of its 200.

.. list-table:: Slip runner at zone 7 and -0.138%, 2,000 sectors a line
   :header-rows: 1
   :widths: 16 24 20 40

   * - SNR
     - Pitch (bits)
     - Slipped
     - Flagged ``cycle_slip``
   * - 5.06 dB
     - 38,000
     - 0
     - 1, without a slip
   * - 5.06 dB
     - 37,136
     - 4 (1 before the data, 3 in the first 2,000 data bits)
     - 12, 8 of them without a slip
   * - 4.87 dB
     - 38,000
     - 0
     - 1, without a slip
   * - 4.87 dB
     - 37,136
     - 6 (1 before the data, 5 in the first 2,000 data bits)
     - 11, 6 of them without a slip, and 1 slip without the flag

The error-rate runner reads every sector from the reset state. In the slip
runner a sector read from the reset state slips as often as one read after
another when its preamble falls at the same place on the word grid, and no
carried state was found that causes slips. The equalizer-loop runner still places the gate by the slip runner's
earlier rule. The error-rate runner also raised it one cycle late, and there
the preamble started 2.7 to 7.6 bits ahead of the acquisition's first
sample in zone 0 and 6.7 to 8.5 bits ahead in zone 7 (40 sectors of each zone
at 30 dB, run by hand), where window 3 reaches at most half a bit into SM2.
Both runners now raise the gate as the interface asks. The short-path lines
of the error-rate target at the reset and calibrated settings were measured
again with the gate in place, and every other figure of both runners in this
description was measured with the late gate and was not run again.

The runner's known timing (``--timing known --phase P``) places every output
after the acquisition load P bit after the start of its bit cell at the true
frequency. ``make errate-known`` runs the fixed point through the front end
that way in zones 0 and 7 at ``ERRATE_KNOWN_PHASE`` of 0.37, the phase where
the reset equalizer and detector do best. The table below gives its 1e-2
points beside those of the timing loop, measured by ``make errate-known
ERRATE_SECTORS=1000 ERRATE_KNOWN_SNRS_0="2.8 2.95" ERRATE_KNOWN_SNRS_7="4.2
4.35"`` (1,000 sectors a point) with the late gate, and the loop's points are
the short-path reset lines above, with the gate in place. The zone 0 crossing rests on 435 and 5 failed
sectors at 2.80 and 2.95 dB, and its interval stays open because the upper
bound at 2.95 dB lies above 1e-2.

.. list-table:: Sector failure rate of 1e-2 with known timing and with the loop
   :header-rows: 1
   :widths: 16 42 42

   * - Zone
     - Known timing at 0.37 bit
     - Timing loop
   * - 0
     - 2.93 dB (interval open)
     - 3.08 dB (3.03 to 3.14 dB)
   * - 7
     - 4.28 dB (4.26 to 4.33 dB)
     - 4.39 dB (4.38 to 4.40 dB)

The short path's acquisition and tracking therefore cost about 0.11 dB
against known timing in zone 7 and about 0.15 dB in zone 0, with known
timing not run again since the gate was moved. Known timing is steep in phase. With the
runner's command of ``make errate-known`` run by hand (seed 1), zone 7 at
4.3 dB failed 41 of 300, 10 of 600, 21 of 300, 167 of 600 and 599 of 600
sectors at phases of 0.33, 0.37, 0.40, 0.42 and 0.47, and zone 0 at 3.0 dB
failed 18, 0 and 123 of 300 at 0.30, 0.37 and 0.45. The loop's lock point,
which the pre-filter taps set, must therefore lie within a few hundredths of a
bit of 0.37 (timing-recovery section 6.5). The loss budget below gives the rest.

Loss budget
-----------

``make errate-budget`` splits the gap between the floating-point detector and
decoder on ideal samples and the fixed-point chain into stages, each of which
adds one part of the fixed-point chain to the stage above it, and gives the
SNR of a sector failure rate of 1e-2 of every stage in zones 0 and 7. Stage 1
reads the track at the bit centres, where the reset equalizer was designed,
and runs that equalizer, the detector and 50 decoder iterations in floating
point, each sector alone. From stage 2 to stage 7 the runner reads the track
of each sector at the ADC instants of the zone, with the random phase and
frequency offset of the fixed-point runs, through the front-end model, and
takes the samples at one point of that chain (``--tap``). The rest of the read
path is floating point, as in the floating-point model. Samples taken before
the interpolator are brought to the bit cells by a band-limited interpolator,
a sinc over 32 samples either side with a Lanczos window. Samples taken before
the equalizer pass the reset equalizer without rounding. The detector runs on
the reset target with one pass and 50 decoder iterations, each sector alone.

The front-end model runs in every stage, so its loops always act on its own
fixed-point samples and on the slicer's decisions, and a stage only decides
which samples reach the detector. Up to stage 6 the interpolator is held at
the known timing, at the bit centre in stage 2, where the reset equalizer was
designed, and 0.37 bit after the start of the bit cell from stage 3 on
(``BUDGET_PHASE``), where the CTLE has moved the best phase. In stages 2 and 3
the equalized samples are scaled by their least-squares fit to the target's
values of the written bits, as a settled gain loop would scale them. From
stage 4 on they keep the gain that the loops set. Up to stage 5 the data
field is placed by its position on the track, so the sync marks count from
stage 6 on. The stages are listed in the table below.

.. list-table:: Stages of the loss budget
   :header-rows: 1
   :widths: 8 64 28

   * - Stage
     - Samples that reach the floating-point path
     - Runner
   * - 1
     - Track at the bit centres
     - ``--path ideal``
   * - 2
     - Read head at the ADC instants, before the VGA
     - ``--tap head``
   * - 3
     - ADC codes divided by the VGA gain, with the CTLE and the 6-bit
       quantization and clipping at the gain that the loops set
     - ``--tap adc``
   * - 4
     - Front-end output, after the fixed-point offset, baseline and gain loops
     - ``--tap fe``
   * - 5
     - Interpolator outputs, aligned to the data field by their best match to
       the interpolation of stage 4
     - ``--tap itr``
   * - 6
     - Equalizer outputs of 6 bits as the sync unit places them in the
       sector buffer's rows
     - ``--tap eq``
   * - 7
     - The same with the timing loop's acquisition and tracking
     - ``--timing loop``
   * - 8
     - Fixed-point detector and decoder of ``make errate``, three passes, 10
       iterations a round and 30 a sector, sectors back to back
     - fixed-point build
   * - 9
     - Stage 8 with the interpolator held at the known timing
     - ``--timing known``
   * - 10
     - Stage 8 at the calibrated settings
     - ``--ctle``, ``--taps``
   * - 11
     - Floating-point build of the chain at the calibrated settings
     - chain build

Stages 1 to 9 run the reset settings and stages 10 and 11 the calibrated
settings of the drive settings section. Stage 11 minus stage 10 is the gap of
the error-rate target.

The table below gives the budget measured by ``make errate-budget`` with seed
1, 600 sectors a point for stages 1 to 6 and 3,000 for stages 7 and 8. Stage 1
does not depend on the zone. The step is taken from the stage above and the gap
from stage 1, both in dB and zone 0 first. Where the 95% interval of a stage
from 1 to 6 closes, it lies within 0.05 dB of the point. The intervals of
stages 7 and 8 reach past their outer points, because the slips of timing
recovery set their failure rate, and it falls only by about half from 3.7 to
4.3 dB in zone 0.

.. list-table:: Loss budget at a sector failure rate of 1e-2
   :header-rows: 1
   :widths: 40 12 12 18 18

   * - Stage
     - Zone 0
     - Zone 7
     - Step
     - Gap to stage 1
   * - 1 Floating point at the bit centres
     - 2.70 dB
     - 2.70 dB
     -
     -
   * - 2 Read head at the ADC instants
     - 2.69 dB
     - 3.42 dB
     - -0.01 / +0.72
     - -0.01 / 0.72
   * - 3 CTLE and 6-bit ADC
     - 2.74 dB
     - 3.99 dB
     - +0.05 / +0.57
     - 0.04 / 1.29
   * - 4 Offset, baseline and gain loops
     - 2.84 dB
     - 4.09 dB
     - +0.09 / +0.10
     - 0.14 / 1.39
   * - 5 Farrow interpolator
     - 2.87 dB
     - 4.14 dB
     - +0.03 / +0.05
     - 0.17 / 1.44
   * - 6 Equalizer rounding and sync marks
     - 2.91 dB
     - 4.17 dB
     - +0.05 / +0.03
     - 0.21 / 1.47
   * - 7 Acquisition and tracking
     - 4.11 dB
     - 5.22 dB
     - +1.19 / +1.05
     - 1.41 / 2.52
   * - 8 Fixed-point detector and decoder, back to back
     - 4.11 dB
     - 5.20 dB
     - 0.00 / -0.02
     - 1.41 / 2.50

The budget above was measured on the previous timing recovery, before stages
9 to 11 were added. Its run on the short timing-error path is given below.
Stages 1 to 4 do not depend on timing recovery. On the previous timing
recovery, timing recovery took 1.19 dB of the
1.41 dB gap in zone 0 and 1.05 dB of the 2.50 dB gap in zone 7, and nearly
every sector that stage 7 fails has slipped (``slip_failures`` of the runner's
line). In zone 0 stages 7 and 8 fail the same number of sectors at 4.0 and 4.3
dB. In zone 7 the ADC rate of 1.14 samples a bit costs 0.72 dB even with a
band-limited interpolator, and the CTLE and the ADC cost 0.57 dB more. With a
CTLE code of 0 the zone 7 samples at the ADC cross at about 3.43 dB, so
quantization and clipping cost about 0.01 dB and the 0.57 dB come from the
reset CTLE code of 6 with the reset equalizer (runs of the runner by hand, 600
sectors a point). Code 0 is no remedy as it stands, because the bit-exact
chain then failed 119 of 3,000 sectors at 4.9 dB, 101 of them without data,
against 46 with code 6. The Farrow interpolator (the previous, eight-tap cubic
one), the front-end loops, the equalizer's rounding and the fixed-point
detector and decoder cost 0.10 dB or less each.

On the short timing-error path ``make errate-budget`` was run with all 11
stages at seed 1 and ``ERRATE_JOBS=3``, with 600 sectors a point for stages 1
to 10 (``BUDGET_SECTORS`` and ``BUDGET_LOOP_SECTORS``) and 1,000 for stage 11
(``BUDGET_CHAIN_SECTORS``). Its points were chosen near each stage's crossing
from the figures above and from runs of the stages' runner lines by hand at
300 sectors a point. The run was made in two parts to fit the machine time.
The first ran stage 1 and stages 2 to 4 of zone 0 at four points each and was
stopped there. The second ran stages 5 to 11 of both zones at two points
each. Stages 2 to 4 of zone 7 and six more points of zone 7, meant to give a
crossing or close its interval, were run afterwards as the runner lines that the target gives
for them, and the target's gap step was run on the joined lines. The table
below gives the crossings with their 95% intervals, the step from the stage
above and the gap to stage 1, zone 0 first.

.. list-table:: Loss budget on the short timing-error path, sector failure rate of 1e-2
   :header-rows: 1
   :widths: 32 20 20 14 14

   * - Stage
     - Zone 0
     - Zone 7
     - Step
     - Gap to stage 1
   * - 1 Floating point at the bit centres
     - 2.70 dB, 2.68 to 2.72 dB
     - 2.70 dB, 2.68 to 2.72 dB
     -
     -
   * - 2 Read head at the ADC instants
     - 2.69 dB, 2.68 to 2.74 dB
     - 3.42 dB, 3.41 to 3.46 dB
     - -0.01 / +0.72
     - -0.01 / 0.72
   * - 3 CTLE and 6-bit ADC
     - 2.73 dB, 2.72 to 2.78 dB
     - 3.99 dB, interval open
     - +0.04 / +0.58
     - 0.03 / 1.29
   * - 4 Offset, baseline and gain loops
     - 2.83 dB, 2.81 to 2.88 dB
     - 4.10 dB, interval open
     - +0.10 / +0.10
     - 0.13 / 1.40
   * - 5 Farrow interpolator
     - 2.86 dB, 2.84 to 2.90 dB
     - 4.08 dB, 4.05 to 4.14 dB
     - +0.03 / -0.02
     - 0.16 / 1.38
   * - 6 Equalizer rounding and sync marks
     - 2.90 dB, 2.88 to 2.94 dB
     - 4.12 dB, 4.10 to 4.17 dB
     - +0.04 / +0.05
     - 0.20 / 1.42
   * - 7 Acquisition and tracking
     - 3.26 dB, interval open
     - 4.22 dB, interval open
     - +0.36 / +0.09
     - 0.56 / 1.52
   * - 8 Fixed-point detector and decoder, back to back
     - 3.21 dB, interval open
     - 4.38 dB, 4.35 to 4.45 dB
     - -0.06 / +0.16
     - 0.51 / 1.68
   * - 9 Stage 8 at the known timing
     - 2.94 dB, interval open
     - 4.31 dB, 4.29 to 4.33 dB
     - -0.27 / -0.07
     - 0.24 / 1.61
   * - 10 Stage 8 at the calibrated settings
     - 3.42 dB, interval open
     - 3.88 dB, interval open
     - +0.48 / -0.43
     - 0.72 / 1.18
   * - 11 Floating-point build of the chain at the calibrated settings
     - 3.52 dB, interval open
     - 3.67 dB, interval open
     - +0.10 / -0.21
     - 0.82 / 0.97

The points of each stage are given in the table below, with the failed
sectors of each point and, for stages 7 to 11, the slipped ones in
parentheses. Points marked with an asterisk were run after the target.

.. list-table:: Failed sectors of the budget run on the short path
   :header-rows: 1
   :widths: 14 43 43

   * - Stage
     - Zone 0
     - Zone 7
   * - 1
     - 39, 6, 1 and 0 of 600 at 2.65, 2.70, 2.72 and 2.75 dB
     - as zone 0
   * - 2
     - 37, 15, 4 and 1 at 2.64, 2.67, 2.70 and 2.74 dB
     - 14* and 1* at 3.40 and 3.46 dB
   * - 3
     - 28, 5, 4 and 0 at 2.70, 2.73, 2.76 and 2.79 dB
     - 8* and 3* at 3.98 and 4.03 dB
   * - 4
     - 26, 10, 4 and 1 at 2.78, 2.81, 2.84 and 2.88 dB
     - 9* and 3* at 4.08 and 4.13 dB
   * - 5
     - 12 and 1 at 2.84 and 2.90 dB
     - 53*, 7 and 1 at 4.00, 4.07 and 4.14 dB
   * - 6
     - 21 and 1 at 2.87 and 2.94 dB
     - 26, 3 and 0* at 4.07, 4.15 and 4.20 dB
   * - 7
     - 15 (7) and 3 (3) at 2.95 and 3.5 dB
     - 14 (2), 2 (1) and 2* (1) at 4.15, 4.30 and 4.45 dB
   * - 8
     - 9 (8) and 5 (5) at 3.0 and 3.3 dB
     - 38 (1) and 1 (1) at 4.30 and 4.45 dB
   * - 9
     - 116 (0) and 4 (0) at 2.85 and 2.95 dB
     - 75 (0), 21* (0), 5* (0) and 0 at 4.22, 4.28, 4.31 and 4.34 dB
   * - 10
     - 15 (9) and 5 (5) at 3.0 and 3.5 dB
     - 35 (2), 3 (2) and 2* (2) at 3.82, 3.90 and 4.00 dB
   * - 11
     - 15 (15) and 5 (5) of 1,000 at 3.3 and 3.9 dB
     - 53 (3) and 4 (1) of 1,000 at 3.62 and 3.70 dB

Stages 1 to 4 keep the values of the earlier run within 0.01 dB, as they
should, since they do not depend on timing recovery. The present Farrow
interpolator costs 0.03 dB in zone 0 (stage 5), and in zone 7 stage 5 lies
0.02 dB below stage 4, within the spread of 600 sectors. Of stages 1 to 6
only stages 3 and 4 of zone 7 have open intervals, because neither of their
lower points failed enough sectors. Acquisition and tracking on
the short path (stage 7) cost 0.36 dB in zone 0 and 0.09 dB in zone 7, against
1.19 and 1.05 dB for the previous timing recovery, and in zone 0 the cost is
slips: 10 of its 18 failed sectors had slipped, and at 3.5 dB all 3. In zone 7
the fixed point back to back (stage 8) loses 0.16 dB against the
floating-point detector and decoder of stage 7, and all 38 sectors that it
failed at 4.30 dB were released by force, so the load and not the word
lengths sets that step. The known timing of stage 9 lies 0.07 dB below
stage 8 in zone 7 and 0.27 dB below it in zone 0. No failed sector of stage 9
had slipped, and its points released 117 and 3 sectors by force in zone 0 and
every failed sector in zone 7. The calibrated settings
(stage 10) gain 0.50 dB in zone 7, and in zone 0 the crossing of stage 10
rests on two points across the slip floor, so its 3.42 dB against the 3.20 dB
of the 3,000-sector line above says little. Stage 11 minus stage 10 is the gap
of the error-rate target, -0.10 dB in zone 0 and 0.21 dB in zone 7 on this
run (error-rate target above). The intervals of stages 7 to 11 stay open
except for stages 8 and 9 in zone 7: at 600 sectors a point a crossing
closes only if a point above it fails at most one sector, which the slips of
zone 0 and the forced releases near the calibrated points do not allow.

Multi-read averaging
--------------------

``make errate-avg`` measures the gain of multi-read averaging (interface
section, Multi-read averaging) with the fixed-point build, in zones 0 and 7,
on the AWGN plant and on the jitter plant with J = 0.5
(``ERRATE_AVG_JITTER_SHARE``). Every sector is written once and read
``ERRATE_AVG_READS`` times (4) as section Re-reads gives. Each read passes
the front-end model from reset at the calibrated settings of section Drive
settings. A read with a complete data field and neither ``cycle_slip`` nor
``itr_error`` is merged by the C model of the merge engine (``flw_avg_merge``)
at ``SIGN_LIMIT`` 64, and the sum is emptied before every sector. Each read
is then decoded alone with the reset passes and iterations, from the average
when it was merged and from its own samples otherwise, as the scheduler
does. The scheduler's other checks never fail in these runs, because the
accumulator is always held, the equalizer and target are frozen and no read
meets the last-pass row.

Three failure counts are formed after N reads. The block's outcome is the
decode of read N. The latest average is the decode of the average after the
last merged read up to read N, and it fails while no read has been merged.
The retry count fails a sector only when no decode up to read N succeeded,
which is what firmware sees when it stops at the first good read. For each
plant and zone the target prints the SNR of each count's 1e-2 point after 1,
2 and 4 reads with its 95% interval, the gain over one read, the bound -10
log10(a / N + 1 - a) with a from section Re-reads, and for each point the
share of reads not merged by reason with its 95% interval. It also gives the
SNR at which the reads lost to slips, to missing sync marks or truncated
fields, and to either fall to the target. Where the point above one with
failures has none, the crossing is given as lying between the two. The
target fails when the block's outcome has no crossing or misses an aim. The
aims are a gain of 2 dB with 2 reads and 3 dB with 4 reads on the AWGN plant
(``ERRATE_AVG_AIMS``).

The AWGN rows of the table below were measured by ``make errate-avg
ERRATE_AVG_SECTORS=700 ERRATE_AVG_PLANTS=awgn ERRATE_JOBS=3
ERRATE_AVG_SNRS_0="0.5 1.0 1.5 2.0 2.5 3.0 3.5 4.0" ERRATE_AVG_SNRS_7="0.5
1.0 1.5 2.0 2.5 3.0 3.5 4.0 4.5"`` at seed 1, 700 sectors a point. These
runs take SM1 and SM2 only without error while timing is acquired, and place
the runner's read gate as the interface asks. The jitter rows of zone 7 were
measured on the same tree by ``make errate-avg ERRATE_AVG_SECTORS=500
ERRATE_AVG_PLANTS=jitter ERRATE_AVG_ZONES=7 ERRATE_JOBS=3``, 500 sectors a
point. Those of zone 0 come from an earlier run of 300 sectors a point
before the change to SM1 and SM2 (``make errate-avg ERRATE_AVG_SECTORS=300
ERRATE_JOBS=3``, with points at 7.0 and 7.5 dB added by their runner lines)
and were not run again. Each crossing is given with its 95% interval where
the interval closes, and a crossing between a point with failures and one
without is given as a range. The retry count crossed where the latest
average did, within 0.06 dB on the AWGN plant and 0.12 dB on the jitter
plant. The target fails, because no aim is met.

.. list-table:: Sector failure rate of 1e-2 after 1, 2 and 4 reads
   :header-rows: 1
   :widths: 16 8 24 24 14

   * - Plant and zone
     - Reads
     - Block's outcome
     - Latest average
     - Bound
   * - AWGN, zone 0
     - 1
     - 3.42 dB (open)
     - 3.42 dB (open)
     -
   * - AWGN, zone 0
     - 2
     - 3.55 dB (open)
     - 2.50 to 3.00 dB
     - 3.01 dB
   * - AWGN, zone 0
     - 4
     - 3.10 dB (2.80 to 3.69 dB)
     - 1.03 dB (0.86 to 1.39 dB)
     - 6.02 dB
   * - AWGN, zone 7
     - 1
     - 3.68 dB (3.58 to 3.94 dB)
     - 3.74 dB (open)
     -
   * - AWGN, zone 7
     - 2
     - 3.30 dB (3.15 to 3.75 dB)
     - 3.00 to 3.50 dB
     - 3.01 dB
   * - AWGN, zone 7
     - 4
     - 3.17 dB (2.93 to 3.75 dB)
     - 1.00 dB (0.87 to 1.69 dB)
     - 6.02 dB
   * - Jitter, zone 0
     - 1
     - above 7.5 dB
     - above 7.5 dB
     -
   * - Jitter, zone 0
     - 2
     - 7.00 dB
     - 6.60 dB
     - 1.25 dB
   * - Jitter, zone 0
     - 4
     - 6.78 dB
     - 6.10 dB
     - 2.04 dB
   * - Jitter, zone 7
     - 1
     - 6.58 dB (open)
     - 6.70 dB (open)
     -
   * - Jitter, zone 7
     - 2
     - 6.38 dB (open)
     - 6.25 dB (6.13 to 6.65 dB)
     - 1.25 dB
   * - Jitter, zone 7
     - 4
     - 6.05 dB (5.93 to 6.65 dB)
     - 5.50 to 6.00 dB
     - 2.04 dB

On the AWGN plant the latest average gains 2.38 dB with 4 reads in zone 0
and 2.74 dB in zone 7, and 0.42 to 0.92 dB and 0.24 to 0.74 dB with 2 reads,
against bounds of 6.02 and 3.01 dB. The block's outcome gains at most
0.51 dB, and with 2 reads in zone 0 it crosses 0.13 dB above the single read.
A single read fails every sector up to 2.5 dB in zone 0 and up to 3.0 dB in
zone 7, and above that nearly every failure slipped (11 of 15, 6 of 6 and 4
of 4 at 3.0, 3.5 and 4.0 dB in zone 0). The interval of the single read in
zone 0 stays open because 4 slipped sectors of 700 at 4.0 dB keep its upper
bound above 1e-2.

Cycle slips set both gains. A read with ``cycle_slip`` is not merged and is
decoded alone, and below the single read's waterfall a read alone fails, so
the block's outcome after read N fails at least as often as read N slips.
The latest average fails about as often as a sector has too few merged
reads. After 2 reads it fails when either read is lost (45 of 700 at 2.5 dB
in zone 0, where the loss of either read at 3.43% a read accounts for 47),
so its crossing stays at the single read's waterfall until no more than
about 0.5% of the reads are lost, which takes 4.0 dB in zone 0 and 4.0 to
4.5 dB in zone 7. After 4 reads it fails when at most one read is merged,
which the 16.4% of reads lost at 1.0 dB in zone 7 make 1.5% likely against
the 7 of 700 (1.0%) measured.

The table below gives the share of reads not merged over the 4 reads of
every AWGN sector, 2,800 reads a point, with its 95% interval. Nearly all of
them carried ``cycle_slip``. No read had ``itr_error``, and none lacked its
sync mark or had a truncated field at 4.0 dB or above.

.. list-table:: Share of the AWGN plant's reads not merged, 2,800 reads a point
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - SNR
     - Zone 0, slip
     - Zone 0, no sync or truncated
     - Zone 7, slip
     - Zone 7, no sync or truncated
   * - 0.5 dB
     - 23.4% (21.9 to 25.0%)
     - 1.5%
     - 22.6% (21.1 to 24.2%)
     - 3.0%
   * - 1.0 dB
     - 16.3% (15.0 to 17.7%)
     - 0.9%
     - 14.5% (13.3 to 15.9%)
     - 1.8%
   * - 1.5 dB
     - 10.5% (9.4 to 11.7%)
     - 0.6%
     - 9.5% (8.5 to 10.6%)
     - 1.0%
   * - 2.0 dB
     - 5.9% (5.1 to 6.8%)
     - 0.15%
     - 6.1% (5.3 to 7.1%)
     - 0.8%
   * - 2.5 dB
     - 3.4% (2.8 to 4.1%)
     - 0.1%
     - 3.4% (2.8 to 4.2%)
     - 0.2%
   * - 3.0 dB
     - 1.86% (1.42 to 2.43%)
     - 0
     - 1.89% (1.45 to 2.47%)
     - 0.1%
   * - 3.5 dB
     - 1.14% (0.81 to 1.61%)
     - 0
     - 1.07% (0.75 to 1.53%)
     - 0.04%
   * - 4.0 dB
     - 0.50% (0.30 to 0.84%)
     - 0
     - 0.61% (0.38 to 0.97%)
     - 0
   * - 4.5 dB
     - not run
     - not run
     - 0.39% (0.22 to 0.70%)
     - 0
   * - 1e-2 reached
     - 3.58 dB (3.31 to 3.86 dB)
     - 0.90 dB (0.60 to 1.45 dB)
     - 3.56 dB (3.28 to 3.97 dB)
     - 1.55 dB (1.25 to 2.07 dB)

The last row gives the SNR at which each kind of lost read falls to 1e-2.
Slips reach it about at the single read's 1e-2 point, and missing sync marks
and truncated fields 2 to 3 dB lower. Averaging therefore reaches below the
single read's point only for sectors with enough reads that acquire without
a slip, and the slip rate of single reads, not the merge or the sync mark,
limits the gain. The shares are close to those of the 300-sector run before
SM1 and SM2 were taken only without error (28.2%, 11.5%, 4.2% and 1.3% of
all reads not merged at 0.5, 1.5, 2.5 and 3.5 dB in zone 0, 26.0%, 11.6%,
4.3% and 1.5% in zone 7), so that change removed few of the slips at these
SNRs. On the jitter plant in zone 7 (2,000 reads a point) slips fell from
17.3% of the reads at 4.0 dB to 1.45% (1.01 to 2.07%) at 6.0 dB and 0.30% at
7.0 dB and reached 1e-2 at 6.19 dB (6.00 to 6.49 dB), while missing sync
marks and truncated fields stayed below 1e-2 at every point (0.95% at 4.0
dB). In the earlier run the reads lost to sync, slips or truncation fell to
1e-2 at 7.00 dB in zone 0. In zone 0 a single read failed 4 of 300 sectors
at both 7.0 and 7.5 dB, every one of them slipped, so its 1e-2 point lies
above 7.5 dB and no gain is formed there.

The sign check rejected 0 to 976 rows a point on the AWGN plant, most at the
lowest SNRs and at 2.0 dB in zone 0, and in the earlier run 143 rows of one
read at 5.0 dB in zone 0 on the jitter plant, as a slip early in the data
field without ``cycle_slip`` would give. Those reads were not examined
further. The check compares with the sum, so a read that slipped without
the flag, taken as the first merged read of a session, would set the signs,
and the later good reads would be rejected in those rows until ``CLEAR``.
The runner counts a merged read as ``unflagged_slips`` when a window of 256
data bits holds more than 64 sample signs that disagree with the written
bits, and ``of_them_first`` when it was the first merged read of its sector.
At 2.0 dB in zone 0, 9 of the 700 first reads were counted so, and 20 at
0.5 dB. The count also takes windows that noise alone spoils at these SNRs,
so it bounds the slips without their flag from above.

A run with a pop in half of the reads (``--asperity 0.5``) in zone 7 at
3.0 dB on 100 sectors failed 100, 8 and 4 sectors after 1, 2 and 4 reads by
the block's outcome and 100, 8 and 0 by the latest average. The front-end
model at the reset ``TA_CFG`` gave no erasure span for any read, and the
sign check rejected 93 to 103 rows in each of reads 2 to 4 instead. Why no
span was given was not examined. This run was made by the runner line
alone, outside the target.

Timing
------

The head is sampled every B (1 + f) / 8 bit periods of the track, where f is
the frequency offset of the read clock (f = 0.002 is written +0.2%). At a
positive offset the samples lie farther apart, as if the read clock ran
slower than the written bits, and a sector gives fewer samples. At a negative
offset they lie closer together and a sector gives more. The testbench and
the C model apply the offset alike. The first sample lies at a uniformly
random fraction of one sample period after the starting position, which
gives a random phase.

Thermal asperity
----------------

A thermal-asperity pop at position :math:`t_0` adds
:math:`A\,e^{-(t - t_0)/\tau}` for :math:`t \ge t_0` to the readback, with the
amplitude A and the decay :math:`\tau` in bit periods set by the test.

Servo wedges
------------

A servo wedge holds the fields of the servo format in the specification,
written at four servo bits per cycle, so a servo bit lasts B / 4 bit periods in
a zone of B bits per cycle. The wedge starts with 8 servo bits without
transitions, followed by the servo preamble, the address mark, the Gray-coded
track and wedge numbers as Manchester pairs, and the pad. Each burst
is 32 servo bits of ``0011`` followed by 8 zero bits. The readback inside
burst A, B, C or D is scaled by that burst's amplitude for the head offset x
set by the test. The disk controller holds the servo gate high while the head
is over a wedge.

Analog front end
================

The front end works on the head samples in the order VGA, CTLE and ADC. Its
laws are given in the table below, with x the VGA input, y its output and
z the CTLE output of sample n.

.. list-table:: Front-end laws
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - Law
   * - VGA
     - Gain in dB g = -12 + 24 code / 256. The applied gain settles toward g
       in dB with a first-order time constant of 16 cycles,
       :math:`G_{n+1} = G_n + (g - G_n)/16` once per cycle, and
       :math:`y = 10^{G/20} x`.
   * - CTLE
     - :math:`z_n = y_n + (c / 16)\,(y_n - y_{n-1})` at the sample rate, with
       c the 4-bit code. The DC gain is 1 and the gain at half the sample
       rate is 1 + c / 8.
   * - ADC
     - Code :math:`\mathrm{round}(16 z)`, clipped to -32 and 31. An input of 1
       is 16 LSB.

The VGA and CTLE codes are sampled every cycle and apply to the eight samples
of that cycle.

The front end has no AC coupling, so an erased stretch reaches the ADC as a
constant level of -1 (-16 LSB at a gain of 0 dB) for as long as it lasts. A
preamplifier's high-pass would let the level decay. The block does not depend
on that, because its offset loop holds while the read gate is low (front-end
section, Freeze) and its thermal-asperity detector measures a pop there
against the level it follows (front-end section, Thermal asperity).

Note that the VGA slope of 24 / 256 dB per code differs from the 32 codes per
octave (about 0.19 dB per code) that the front-end section assumes when the
digital gain hands back to the VGA. A test can set another slope and offset
with the plusargs ``+vga_db_per_code`` and ``+vga_db_at_zero``.

Disk controller
===============

The disk controller raises the write gate with a fragment descriptor, waits
until the writer has taken every transfer of the fragment and lowers the gate
a few cycles later. Between the fragments of a split sector it holds the servo
gate high for a random time. For a read it raises the read gate between 1 and
63 bits before the first preamble bit passes the head and lowers it after the
postamble.

The AXI4-Stream source of write data sends queued packets with a random share
of idle cycles between beats and never takes ``TVALID`` back before a beat is
accepted. It can hold a packet back at a chosen beat. The sink of read data
asserts ``TREADY`` at random, checks that ``TVALID``, ``TDATA`` and ``TUSER``
hold while a beat waits, and collects each packet with its tag and status.
The APB4 host performs one access at a time with a random ``PPROT``.

C model of the media
====================

The C model carries the same writer, read head and analog front end for runs
of the front-end model outside the testbench (``flw_media`` in
``model/flw_plant.c``). It follows sections 2 to 4 with these differences:
the erf is the C library's, the noise values are drawn in the order of the
read and not per cell, and thermal asperities and servo wedges are left out.
``make model-rfe-slip`` uses it to count cycle slips at 5.9 dB and at the
operating SNR.
