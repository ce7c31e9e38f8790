============================
mub_rake RAKE receiver
============================

1 Structure
===========

The RAKE delays the derotated sample stream by 2,048 samples, despreads the
MCIDS blocks of the header and payload in 16 fingers at the delays of the
channel estimate's strongest taps, combines the fingers' blocks with the
conjugate taps, corrects the phase from the pilots and hands 12 symbols
per block to the back end. The pilot loop's frequency also closes the
sampling-drift loop. The unit is built from the leaf modules given in the
following table.

=====================  ==========================================================
Module                 Function
=====================  ==========================================================
mub_rake_store         2,048-sample delay of the stream in mub_ram_1r1w
mub_rake_finger        chip timing, despreading and hold of one finger
mub_rake_mrc           finger scheduler, two complex multipliers, three-block
                       combining buffer
mub_rake_track         pilot phase loop, amplitude, drift accumulator, slip
                       schedule, phase correction and symbol output
mub_rake_center        mean position of the path over the channel estimate
mub_rake_cordic        iterative CORDIC, vectoring and rotation
mub_rake_pkg           widths, loop constants and private types
=====================  ==========================================================

2 Sample store
==============

The store writes every clock's three samples and their valid bit into a
682 x 49 ring and reads the entry one ahead of the write, so a word returns
682 clocks later. Because 2,048 samples are 682 clocks and two lanes, lanes
1 and 2 of the older word are joined with lane 0 of the newer one. A sample
that was not valid on entry leaves as zero. The delayed index is the input
index less 2,048, which holds because the index advances by three every
clock (design description, section 2). Output is valid 683 clocks after
reset.

3 Fingers
=========

3.1 Chip timing
---------------

A finger at bin b follows a path b - 256 samples after the tracked path,
whose header starts at tl.sfd_idx. Each finger keeps one sample per chip,
the sample at lag b - 256 from the tracked path's chip start, which is the
lag at which the estimate measured the finger's tap. The weight and the
sample therefore always belong together. A chip lasts two samples, so a
path with an integer delay shows two equal taps on adjacent bins (256 and
257 for the tracked path), and the two fingers on them take the first and
the second sample of each chip. Both carry signal and add coherently.

Note that a finger must not take the sample one lag later than its bin.
With the two equal taps of a single path, the finger on the later bin
would then read the next chip, which the Hadamard codes make orthogonal,
and would add only noise at full weight, about 3 dB of loss.

The finger holds the position of its next chip sample relative to lane 0
of the delayed word. It counts down by three each clock until its first
chip, then takes one or two chips per clock (the average is 1.5) and stays
within 0 to 2. A slip is applied only between chip 255 of one block and
chip 0 of the next. A skip makes that gap three samples instead of two,
and a repeat one sample. Every finger applies a slip at the start of the
same block of its own path, so each block of each finger is despread on
one sample grid and the slip reaches every finger at the same chip of the
frame (section 6). A slip inside a block would shift the later chips of
that block by one sample, and the symbols of the block would no longer be
orthogonal wherever that changes the finger's gain.

The reference for bin 0 is taken from tl.sfd_idx, the floor of the
tracked peak position at the last SFD pair, and is moved by whole samples
so that the fingers stay on the sample grid of the estimate. Each bin of
the estimate is the sum of its pairs, and the path moves while they are
taken, so the taps describe the path at its mean position over those
pairs, their centre. The unit therefore takes the motion from the centre
to the SFD pair and on to 768 samples into the header, rounds it to whole
samples, which move the reference, and starts the drift accumulator at
the remainder (section 6). For a path on a whole sample the tracked
position hovers at the boundary and its floor can flip between the
estimate and the SFD, and this rounding also takes such a flip out.
Without it a frame loses the signal of one of the two plateau fingers,
about 6 dB.

The centre is found by mub_rake_center, in 1/64 sample from the tracked
position at the estimate's first pair (tl.peak_frac latched with
tl.est_start, or at tl.frame_start when no estimate pair comes). It
follows tl.pair from tl.est_start and repeats the estimate's own rules:
the motion u_n of each pair from the change of tl.peak_frac, the bin
offset S_n (a step at the first pair of a group when u_n is more than 32
off 64 S_(n-1)), and the choice of pairs (N_cir pairs, or the whole
folded groups, or the open group when none was folded, at a stop). The
tracked position is still settling during the first pairs of a frame
(about 0.2 sample late at the estimate's first pair at -40 ppm, from the
tl.pair prints of the integration bench in its verbose mode), so the
centre is taken back from the SFD pair z with the drift D of tl.drift at
the SFD, per pair:

.. code-block:: text

   centre = u_z - D (z - (cnt - 1) / 2) - 64 mean(S_n)

where the estimate holds pairs 0 to cnt - 1. The mean of S_n is found by
a 20-step restoring division when the estimate ends, and a 16 x 16
multiply, its rounding and two subtractions follow tl.sfd, six clocks in
all. With no
estimate pair the centre is zero.

3.2 Arming
----------

A frame starts once its SFD (tl.sfd) and its fingers (i_fingers.valid)
have both arrived after tl.frame_start, the centre is known and the
reference has settled (seven clocks after the last change). The run
control then takes one clock to form the distance from the delayed stream
to bin 0's first chip sample (a 34-bit subtraction), one to check that it
fits the 14-bit finger counters, and one to load the 16 counters. The
centre and the settling take 14 clocks after tl.sfd, or about 30 when the
SFD itself ends the estimate (the fingers then come some 300 clocks later
anyway). The fingers and the SFD must therefore arrive before the input
index passes about tl.sfd_idx + 1,740, or the earliest possible finger
(bin 0) has already passed its first chip. A finger that is late, or whose bin puts it out of
the counter's reach, stays off for the frame, is left out of the finger
count and raises the assertion a_fingers_in_time.

3.3 Despreading
---------------

Chip 16j + m of a block carries B[j][m] q[m] (air interface, section 8.2),
so symbol m of finger f is

.. code-block:: text

   y_f[m] = sum over j of B[j][m] r[16 j + m]

Row 0 starts a sum and row 15 moves the finished sum into the finger's
hold register, which requests combining. The accumulators and the hold
registers are 16 complex values of 13 bits per rail (FE_W + 5). No finger
has its own read port or searches for samples.

4 Combining
===========

One finger at a time hands its 16 held symbols to two complex multipliers,
two per clock, so a finger takes 8 clocks. The lowest requesting finger
goes first. Each finger asks once a block (170 2/3 clocks), so no finger
waits more than 120 clocks, and the hold register is read before the next
block's row 15 rewrites it (assertion a_no_overrun).

Each product is the conjugate tap times the symbol, rounded by 2^-8 to 22
bits per rail, and it is added into slot n mod 3 of the combining buffer
(26 bits per rail). A slot is released to tracking once every finger in use
has added block n, and cleared when tracking takes it. Three slots cover
the spread of finger delays (up to 1,023 samples, two blocks) with the
scheduler's wait.

5 Pilot tracking
================

5.1 Phase loop
--------------

The pilot sum of a released block is P = c[0] - c[4] + c[8] - c[12]. A
CORDIC of 15 iterations gives its angle in 2^-16 cycles and its magnitude.
The loop predicts the phase theta of each block. With e the pilot angle
less theta, the block is turned back by theta + Kp e, the frequency state
F (2^-24 cycles per block) gains Ki e, and the next prediction is theta +
Kp e + F. The first block takes its phase from its own pilots. The gains
are given in the following table.

=====================  ========  ========
Blocks of the frame    Kp        Ki
=====================  ========  ========
1 to 16                1/2       1/8
from 17                1/4       1/32
=====================  ========  ========

The data symbols are then rotated by a complex multiply with the cosine
and sine from a second CORDIC pass (2^14 scale).

5.2 Amplitude
-------------

sym.amp is the mean pilot magnitude m, a quarter of the magnitude of P, at
the scale of the symbols. It is smoothed over blocks as amp + (m - amp) / 4
and taken from the first block alone at the frame's start. A symbol of DAC
value 10, the pilot amplitude, therefore comes out with magnitude amp, and
the back end scales its soft decisions by amp / 10.

5.3 Scaling
-----------

The output symbol is the rotated combiner sum divided by 2^13 and saturated
to 16 bits. On a single path whose tap is 2^14, a received amplitude of a
(front-end units per DAC step) gives 32 a per DAC step and amp = 320 a.

6 Sampling drift
================

Drift is counted in 2^-30 samples per sample. The rate is tl.drift (taken
at the SFD, 2^-36 units) less the loop's correction

.. code-block:: text

   correction = F * R(carrier_ratio2) / 2^18,   R(k) = round(2^16 / k)

which is F in cycles per sample divided by the carrier ratio. A residual
carrier frequency f from a common reference means a drift of -f / ratio,
because a fast transmitter both raises the carrier and brings its samples
earlier. The reciprocal table covers carrier_ratio2 from 6 to 16 and clamps
outside it. No divide operator is used.

The accumulator holds the path's offset from the fingers' grid as it will
be 768 samples after the tracked path's current sample, which is one and
a half blocks. It starts at the remainder of section 3.1 in the clock in
which the tracked path's first header chip passes, and adds three times
the rate each clock. When it passes plus or minus half a sample, a slip is
scheduled for the tracked path's block after next (a skip upward, as paths
move later with positive drift, design description section 3.5, and a
repeat downward). The slip then lands at a block start between 512 and
1,024 samples after the crossing, so within a quarter block of the time at
which the path is half a sample off its taps. The accumulator drops by one
sample when the tracked path enters the block before the slipped one.

The slip goes to the fingers as a direction and a two-bit block number.
Each finger keeps it and applies it at the start of that block of its own
path. Fingers lie from 256 samples ahead of the tracked path to 767 behind
it, so the block after next is still ahead of every finger and at most
three block starts away, and two bits name it. A finger that has not yet
started keeps the slip as well. The next slip can come only after the
previous one has reached the tracked path, and slips are more than three
blocks apart below about 600 ppm, so one slip at a time is kept
(assertions a_slip_applied and a_one_pending).

7 Frame control
===============

The unit keeps two copies of each frame's settings. The collecting copy
latches the carrier-ratio reciprocal and N_cir at tl.frame_start, follows
the pairs of the estimate, and latches the SFD index, drift and fraction
at tl.sfd and the fingers at i_fingers.valid. The running copy
takes it over when the previous frame has ended, so acquisition may start
the next frame while this one drains. A new tl.frame_start replaces an
unfinished collecting copy, and tl.abort clears it.

An estimate with no pair at all sends i_fingers.valid with no finger in
use. The collecting copy then takes one finger of unit weight (tap 2^14 +
0j) on bin 257, the second sample of the tracked path's chips, so the
frame is despread on the tracked path alone and still ends through the
header check. The timestamp of such a frame is flagged invalid by the
first-path unit, and its trailer carries SHORT_EST and TS_INVALID.

A running frame ends in the following cases:

- The block count reaches (end_idx + 257 - sfd_idx) / 512, rounded down,
  with end_idx taken on the rising edge of rxhdr.valid. The rounding keeps
  the count right for up to 255 samples of drift over the frame.
- rxhdr.stop rises.
- rx_cmd.abort is high, which also clears the collecting copy.

o_sym is gated by the running state, so no symbol leaves after the clock
in which an abort or stop is sampled.

8 Output and latency
====================

Each released block gives 12 symbols in position order (1, 2, 3, 5, ...,
15), one per clock on 12 consecutive clocks, with sym.first on the first.
The first is output 44 clocks after the block is released. A block is
released between 14 and 134 clocks after the last chip of its latest
finger leaves the store, as the scheduler's queue allows. The first symbols of a frame
therefore appear about 2,048 + 512 samples after the header's first sample
on the latest path, plus that pipeline.

The widths used are given in the following table.

=====================  ========  ===========================================
Quantity               Bits      Scale
=====================  ========  ===========================================
Finger sum, per rail   13        sum of 16 front-end samples
Tap                    16        strongest near 2^14
Weighted symbol        22        product / 2^8
Combined symbol        26        sum over 16 fingers
CORDIC datapath        30        combined pilot sum and gain
Phase, frequency       16, 24    2^-16 cycle, 2^-24 cycle per block
Drift rate, acc.       26, 32    2^-30 sample per sample, slip at 1/2
Estimate centre        8         1/64 sample
Output symbol, amp     16        combined / 2^13
=====================  ========  ===========================================

9 Verification
==============

The unit testbench (dv/unit/rake) builds its own frames from the air
interface: MCIDS blocks of random complex data (-20 to 20 per rail) with the
four pilots, spread by the Hadamard set and held for two samples, after
4,096 samples of random real chips of amplitude 10. A channel of up to
three paths with integer delays adds a sampling drift, a carrier phase
ramp and quantization to the 8-bit front-end format. The testbench drives
smp, tl (frame_start, sfd, sfd_idx, drift), the fingers, rxhdr and
rx_cmd.abort directly. Each path gets one finger with its true gain on bin
257 plus its delay, the second of the two equal bins that a two-sample chip
shows in the estimate. Each symbol is scaled by 10 / sym.amp and
compared with the symbol sent.

The cases slip_center and late_finger use a band-limited channel instead,
which interpolates linearly between the held DAC samples, with a
fractional delay of 0.3 sample. In slip_center the testbench also sends
the preamble pairs on tl (tl.pair, tl.est_start, tl.peak_frac, the SFD
pair with tl.sfd) and gives the taps that the channel estimate would
measure over its eight pairs, with the estimate's bin steps. The tracked
position it sends starts 0.2 sample late and settles over the eight
pairs, as the acquisition loop does. The late_finger cases send no pairs
and take the taps at one position, a given motion before the SFD pair.

Its cases are given in the following table. Every case also checks the
output contract (first on the first of 12, exactly 12 per block, the block
count of the frame, no symbol after the end, an abort or a stop) and a
cycle watchdog. It also checks the finger timing. The sample index of a
started finger's next chip, less two samples per chip before it and less
its bin, must be the same for all started fingers whenever a slip is
scheduled, and it may change only where the finger's next chip is chip 0
or 1 of a block. This check reads the fingers' own registers (enabled_r,
offset_r and chip_r), so it must follow any change to them.

==================  ===========================================================
Case                Stimulus
==================  ===========================================================
single              one path, +100 ppm, 1 degree per block, frame across the
                    2^34 index wrap, at least one skip
multipath           three paths (0, -6 and +11 samples) and 13 weak fingers on
                    empty bins including 0 and 1,023, -100 ppm, fingers after
                    the SFD, at least one repeat
loop                one path, tl.drift = 0 and 20 degrees per block at carrier
                    ratio 3, so the drift (-36 ppm) is known only through the
                    pilot loop, at least one repeat, gain falling by 30 % over
                    128 blocks, a step of 40 degrees and -4 degrees per block at
                    block 64, checked on blocks 40 to 63 and 96 to 127
abort               abort five symbols into block 12, then a three-path frame
no_pair             one path, +40 ppm, i_fingers.valid with no finger in use
frac_flip           tl.peak_frac moves from 1/64 to 62/64 with tl.sfd_idx one
                    sample low (finger on the earlier plateau bin), then from
                    62/64 to 1/64 with tl.sfd_idx one sample high
stop                rxhdr.stop three symbols into block 9, then a clean frame
stray               SFD and fingers with no open frame, then after tl.abort and
                    after rx_cmd.abort, none of which may start a frame, then
                    a clean three-path frame
reset               reset for 20 clocks four symbols into block 11, then a
                    three-path frame
back_to_back        the second frame's SFD and fingers arrive while the first
                    (with a path at +600 samples) still drains
slip_center         band-limited channel, one path, -40 ppm, 120 blocks, eight
                    estimate pairs with a settling tracked position, three
                    repeats, with limits tight enough that a step of the
                    combined gain at a slip fails
late_finger         band-limited channel, paths at 0 and +700 samples (gain
                    0.1), -40 ppm, path 31/64 sample past its taps at the SFD
                    pair, so that a repeat is due before the late finger starts
late_finger_wait    as late_finger with the path 30/64 sample past its taps,
                    so that the first repeat is scheduled while the late finger
                    still waits for its first chip
short_estimate      band-limited channel, one path, +40 ppm, the SFD at pair 5
                    of an N_cir of 100 (two folded groups count) with the
                    tracked position settling from 0.5 sample early, so that
                    the estimate steps its bins, then a frame with the SFD at
                    pair 2 (the open group counts)
==================  ===========================================================

The error limits are given in the following table, in DAC steps. They lie
above the floor that dv/unit/rake/rake_floor.py computes for an ideal
combiner on the same channel. Interfering paths are not orthogonal after
despreading, and with drift an interfering path's sample crosses a chip
edge inside a block, which raises the floor.

=================================  ============  ===========  ===========
Channel                            Floor (rms,   Limit rms    Limit peak
                                   peak)
=================================  ============  ===========  ===========
One path                           0, 0          0.5          1.5
Three paths, no drift              0.54, 2.0     1.0          3.0
Three paths, 100 ppm               0.74, 6.5     1.0          8.0
Path at +600 samples, 80 ppm       1.19, 3.6     1.6          5.0
Band-limited, one path, 40 ppm     not computed  0.3          1.2
Band-limited, short estimate       not computed  0.8          1.8
Band-limited, path at +700         not computed  1.3          5.0
=================================  ============  ===========  ===========

rake_floor.py models held chips only, so it gives no floor for the
band-limited channel. The limits of slip_center and short_estimate lie
about half above the worst errors of the design in the table below, and
those of the late_finger cases about a fifth above. The late_finger cases rest on the
finger check, and their symbol limits only bound the interference between
the two paths.

The tests are listed in dv/tests/unit_rake.yaml and run with
``make test-sim TESTS=unit_rake``. All 32 runs passed in the simulator.
They are the 14 cases with one to three seeds, and the multipath case
from a random initial state of every flop and RAM bit of mub_rake (seeds 4
and 5). The 14 cases also passed in Verilator 5.052 with assertions on,
for seeds 1 and 2. The worst errors of the simulator runs are given in the
following table, in DAC steps.

=================================  ========  ========
Channel                            rms       peak
=================================  ========  ========
One path                           0.22      0.47
Three paths, no drift              0.61      1.67
Three paths, 100 ppm               0.67      3.14
Path at +600 samples, 80 ppm       1.14      3.03
Band-limited, one path, 40 ppm     0.20      0.77
Band-limited, short estimate       0.53      1.15
Band-limited, path at +700         1.08      4.27
=================================  ========  ========

The cases slip_center and late_finger fail on the earlier design, which
applied every slip in one clock to the started fingers and started the
accumulator from the tracked position at the estimate's first pair.
There slip_center gave 0.37 to 0.40 rms and 2.3 to 2.7 peak (seeds 1 to
3), with the errors in the four blocks around each slip, and late_finger found
the fingers of the late path one sample off the others at the second
repeat (seeds 1 to 3). Every case with a slip also fails the block-start
check on that design.

The tests are noiseless, so they check function and scaling, not the
loop's noise bandwidth. The BER target is measured at the top level.

The unit also runs end to end in the two-device bench of dv/integ (make
test-sim TESTS=integ). There every despread symbol is compared with the
same symbol despread from the transmitter's DAC output, and a frame fails
when its symbol SNR falls more than 3 dB below the 15 dB that 16 chips of
two samples gain over the per-sample SNR, for per-sample SNRs up to 10 dB.
All 33 runs of the list passed. In integ_offset_limit_qam64_negative
(-40 ppm between the devices, 64-QAM, 25 dB per sample) the two frames of
each seed gave 36.1 and 35.7 dB (seed 1) and 35.9 and 35.7 dB (seed 2) of
symbol SNR with no bit error, where the earlier design gave 32.6 and 32.3
dB and 31.7 and 31.4 dB, with CRC_ERR set on frame 0 of both seeds (one
payload bit error on seed 2).

The following faults were each applied by hand to a copy of the RTL in the
build folder and caught by the case named. They are deliberate test faults,
not part of the design, and they are not rerun by CI. The first four were
applied to the present design and testbench. The others, except the last
two, were applied before the finger lag of section 3.1 changed, and none
of them has been repeated since the slips moved to block starts.

============================================  ================
Fault                                         Caught by
============================================  ================
estimate centre held at zero                  slip_center
slip dropped by a finger that still waits     late_finger_wait
slip applied at the next chip, not at the     single,
block start                                   slip_center
upward bin step of the centre left out        short_estimate
drift correction from the loop removed        loop
drift correction with the wrong sign          loop
proportional loop gain zero after block 16    loop
integral loop gain zero after block 16        loop
amplitude frozen after the first block        loop
skip never issued                             single
pilot 12 added instead of subtracted          single
store lane 2 taken from the older word        single
block released one finger early               multipath
frame end one block late                      single
abort ignored                                 abort
output register kept through reset            reset
combining slot counts modulo 2                back_to_back
collecting copy dropped while a frame runs    back_to_back
single finger for an empty set removed        no_pair
SFD reference left at the floor of the peak   frac_flip
============================================  ================

10 Limitations
==============

- rxhdr.valid and rxhdr.stop are taken on their rising edges. A level held
  high from one frame into the next would not give the next frame its end.
- The delayed index assumes that device time is not loaded during a frame.
- With all fingers late the frame emits no symbol until an abort or stop
  (assertion a_used_fingers). An estimate with no finger in use is
  replaced by the single finger of section 7.
- A finger samples its own lag with no interpolation, so under drift the
  path moves up to half a sample off the taps' centre before each slip.
  The slip comes when the combined gain on both sample grids is equal
  only if the tap profile is symmetric about its centre. For taps taken at
  one position about 0.2 sample off a sample (late_finger) the combined
  gain works out to step by about 8 % at a slip, which the amplitude
  smoothing follows over about four blocks, so the blocks after a slip
  still despread somewhat worse than the rest.
- The amplitude is smoothed over blocks, so it lags a combined gain that
  changes as the path moves across the taps. With the sharper taps of a
  short estimate this left 0.53 DAC steps rms at 40 ppm (short_estimate),
  against 0.20 with eight pairs (slip_center).
- The centre assumes that the tracked position at the SFD pair has
  settled and that tl.drift is right. An error e in the drift moves the
  slips by e times the span from the estimate's centre to the SFD, about
  0.03 sample for 1 ppm over 16 pairs.
- The loop gains were chosen for a stable second-order loop (poles at
  radius 0.71 and 0.87) and were not tuned against noise.
