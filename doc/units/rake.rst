============================
mub_rake RAKE receiver
============================

1 Structure
===========

The RAKE delays the derotated sample stream by 2,048 samples, despreads the
MCIDS blocks of the header and payload in 16 fingers at the delays of the
channel estimate's strongest taps, combines the fingers' blocks with
weights that follow the path between the taps, corrects the phase from the
pilots and hands 12 symbols per block to the back end. The pilot loop's frequency also closes the
sampling-drift loop. The unit is built from the leaf modules given in the
following table.

=====================  ==========================================================
Module                 Function
=====================  ==========================================================
mub_rake_store         2,048-sample delay of the stream in mub_ram_1r1w
mub_rake_finger        chip timing, despreading and hold of one finger
mub_rake_mrc           finger scheduler, weight interpolation, two complex
                       multipliers, three-block combining buffer
mub_rake_track         pilot phase loop, amplitude, drift accumulator, slip
                       schedule, path offset per block, phase correction and
                       symbol output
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
to the SFD pair, on over the 1,026 samples from the SFD pair's C_a peak to
the header and 768 samples into it, rounds it to whole samples, which move
the reference, and starts the drift accumulator at the remainder, kept to
2^-30 sample (section 6). For a path on a whole sample the tracked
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
all. With no estimate pair the centre is zero. The estimate sends no
finger when only its open group was taken, and the centre then places the
single finger of section 7.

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

Each product is the conjugate weight of section 4.1 times the symbol,
rounded by 2^-8 to 22 bits per rail, and it is added into slot n mod 3 of
the combining buffer (26 bits per rail). The slot also sums the weights'
energy, the squared magnitude of each finger's weight, for the amplitude
(section 5.2). A slot is released to tracking once every finger in use has
added block n, and cleared when tracking takes it. Three slots cover the
spread of finger delays (up to 1,023 samples, two blocks) with the
scheduler's wait.

4.1 Weights
-----------

Under drift the path moves off the position at which the estimate measured
its taps, by the offset d of section 6 (up to about half a sample either
way between slips). A finger at bin b then samples the channel at b - d,
between its own tap h_b and the tap of the bin on the side the path has
moved to, h_(b-1) for a positive d and h_(b+1) for a negative one. Each
block is therefore combined with the weight

.. code-block:: text

   w_b = h_b + |d| (n_b - h_b)

where n_b is that neighbour's tap. Where the neighbouring bin holds no
finger but the other side's does, the finger is at the edge of a group of
adjacent fingers, and n_b is -h_b, so that its weight falls to zero at half
a sample. A finger with no neighbour on either side keeps h_b.

The differences n_b - h_b for both sides are found once per frame and
held in 18 bits per rail. From RUN_ARM one finger a clock is compared with
all 16 bins in a three-stage pipeline (bin and tap, matches, the lowest
matching finger's tap and the differences), so all are ready 19 clocks
after RUN_ARM, long before the first block is combined (assertion
a_steps_ready). Each finger takes the offset of its block from a table
of four blocks that tracking keeps (section 6) when the block's last chip
is added, and hands it to the combiner with the held symbols. The weight
is formed in two pipeline stages ahead of the multipliers (a 9 x 18
multiply by ``|d|`` in 2^-8 sample, then the rounded sum, saturated to 16
bits). dv/unit/rake/rake_weights.py compares this rule with fixed weights
over a slip cycle on the unit test's three-path channel. Fixed weights step
the combined gain by about 2 % at each slip and lose 0.24 dB of combining
gain on average (0.80 dB at worst) against all the channel's energy, where
the interpolated weights leave no step and lose 0.03 dB (0.06 dB).

5 Pilot tracking
================

5.1 Phase loop
--------------

The pilot sum of a released block is P = -c[4] + c[8] - c[12], from three
of the four pilots. A CORDIC of 15 iterations gives its angle in 2^-16
cycles and its magnitude.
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

Pilot 0 is left out because it sits on Hadamard column 0, the only column
whose entries do not sum to zero. A constant offset d on the samples
therefore despreads onto position 0 alone, as 16 d per finger, and the
other three pilots cancel it. The front end's DC estimate is such an
offset. It follows the preamble, whose mean over a pair is 1/32 of its
amplitude, and is held from the first estimate pair to the end of the
frame. At rate code 5 this put pilot 0 5.0 % below the data gain and
sym.amp, taken from all four pilots, 1.2 % low, which moved the 64-QAM
decisions enough to fail frames (measured results, section 5). The offset
could instead be kept out of the estimate in the front end, but that needs
acquisition to hold the loop before the preamble arrives, and it would
still leave on pilot 0 the estimate's own error and any offset that
changes after the hold. The three-pilot sum covers every such source. It
has 1.25 dB less pilot energy per block, which raised the RTL's losses at
the BER targets by 0.01 to 0.07 dB (measured results, section 4).

5.2 Amplitude
-------------

sym.amp is the combined gain at the scale of the symbols, so a symbol of
DAC value 10, the pilot amplitude, comes out with magnitude amp, and the
back end scales its soft decisions by amp / 10. The gain moves with the
weights as the path moves between slips, by about 10 % over a slip cycle
on the unit test's three-path channel. For a band-limited pulse it stays in
proportion to the square root of the weights' energy E of section 4 to
within about 1.5 % (dv/unit/rake/rake_weights.py), because the weights then
track the sampled channel to first order.
The unit therefore forms the amplitude as

.. code-block:: text

   amp = k g,   g = sqrt(E / 2^(2 L))

where L is the position of the leading one of the first block's root, so
that g lies between 1 and 2 on the first block and follows every later
block's weights at once. The ratio k is smoothed over blocks from the mean
pilot magnitude m, a third of the magnitude of P, as k + (m - k g) u,
with u a quarter, or 3/16 when the first block's g is 1.5 or more, so that
the loop gain u g stays between 1/4 and 3/8. The first block's amplitude
is m itself, and its k is solved by twelve steps of k + (m - k g) / 2 in
place of a divide. Each product k g is formed in two clocks from the two
halves of g, and each step takes three. The root is a restoring square
root of the 36-bit energy, one bit a clock, while the pilots are measured. A first block with
no weight energy leaves g at one, which makes the loop the plain
smoothing of m.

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
the rate each clock. At the start of block k of the tracked path it
therefore holds the offset d at the middle of block k + 1, and the slip
for block k + 1 is decided there, from the accumulator of the clock
before. A skip is taken when the accumulator is at half a sample or more
and the rate is zero or positive, and a repeat when it is below minus half
a sample and the rate is zero or negative (a skip upward, as paths move
later with positive drift, design description section 3.5). The
accumulator drops or rises by one sample in the same clock. With a steady
rate, block k + 1 is then the first block whose middle lies past half a
sample, and the slip lands within a quarter block of the time at which the
path is half a sample off its taps.

A slip is never taken against the rate. It would leave the accumulator
near the opposite half sample and moving toward it, so the reverse slip
would follow within a block or two. An accumulator past half a sample
while the rate points back inside is instead left to return by itself, as
happens at the start of a frame, where the remainder lies between -0.508
and 0.492 sample. A slip therefore leaves the accumulator within half a
sample (assertion a_slip_inside), and a slip in the opposite direction can
follow only after the rate has turned. The accumulator stays within one
sample (assertion a_offset_within_one). Slips in the same direction lie
about 1 / (512 ``|r|``) blocks apart for a rate r, 49 blocks at 40 ppm.

At the start of block k the value of the accumulator, after any slip
taken there, is rounded to 2^-8 sample, held within one sample, and
written into a table of four blocks indexed by the two-bit block number,
which the weights of section 4.1 read for block k + 1. Blocks 0 and 1
take the starting value, less 512 times the rate for block 0. The first
decision is made at the start of block 1, so the first slip can come at
block 2.

The slip goes to the fingers as a direction and a two-bit block number in
the clock after the decision. Each finger queues it and applies it at the
start of that block of its own path. Fingers lie from 256 samples ahead of
the tracked path to 767 behind it. When the tracked path starts block k,
the finger 256 samples ahead is 256 samples into its block k and the
finger 767 samples behind is 257 samples into its block k - 2, so block
k + 1 is still ahead of every finger and at most three block starts away,
which two bits name. A finger that has not yet started keeps its slips as
well. Decisions come at most once a block, at least 170 clocks apart
(assertion a_slip_spacing). The finger 767 samples behind applies the slip
for block k + 1 when the tracked path is 255 samples into block k + 2,
after the decisions at the starts of blocks k + 1 and k + 2, so a finger
holds up to three slips. Each finger keeps them in a queue of three, in
order (assertions a_queue_room, a_slip_ahead and a_pending_ahead), and
counts the slips that the tracked path sends against those it has applied
and still holds (assertion a_slips_counted). Below about 600 ppm, more
than one is held only where the rate turns near half a sample.

6.1 Gain at a slip
------------------

At a slip every finger steps one sample. After a skip the finger at bin b
samples the point that the finger at bin b + 1 sampled in the block
before, moved on by the path's motion over one block, 512 r samples for a
rate r. With a steady rate the slip rule places it where the middle of a block
first passes half a sample, so the block before it has d between
1/2 - 512 ``|r|`` and 1/2,
and the slipped block d + 512 r - 1. Within a group of adjacent fingers
the weight of that point is (1 - d) h_(b+1) + d h_b before and
(d + 512 r) h_b + (1 - d - 512 r) h_(b+1) after, which differ by 512 r
(h_b - h_(b+1)), exactly the change that one block of motion makes without
a slip. Only the point that leaves the group at one edge and the point
that enters it at the other are not shared, and both carry edge weights
(1 - 2 ``|d|``) h, at most 1,024 ``|r| |h|`` in magnitude. A repeat is the mirror
case.

The rounding of d to 2^-8 sample and the accumulator's three-sample steps
are covered by a margin of 2^-7 sample, so d on both sides of a slip lies
within 512 ``|r|`` + 2^-7 of half a sample (assertion a_slip_at_half) and the
edge weights within (1,024 ``|r|`` + 2^-6) ``|h|``. A slip may therefore change the
combined gain, beyond the path's motion over one block, by at most

.. code-block:: text

   (1,024 |r| + 2^-6) E

where E is the share of the pilot sum that the edge fingers carry (the sum
over them of ``|h|`` times the magnitude of their pilot sum, over the combined
pilot sum's magnitude). At 40 ppm between the devices this is 0.057 E,
0.4 to 0.7 % at the slips of the unit test's three-path channel, where E
is 0.07 to 0.12.

Apart from the slip, the weights follow the path to within half a step of
tl.peak_frac (2^-7 sample) and of the table (2^-9 sample), so the combined
gain lies within (2^-7 + 2^-9) M of that of exact weights, where M is the
share of the pilot sum moved by the weights per sample of offset (the sum
of ``|n_b - h_b|`` times each finger's pilot magnitude over the combined
pilot sum's magnitude), plus under 0.1 % from the rounding of the weights,
products and output. A finger with no neighbour is not covered and steps
as before.

7 Frame control
===============

The unit keeps two copies of each frame's settings. The collecting copy
latches the carrier-ratio reciprocal and N_cir at tl.frame_start, follows
the pairs of the estimate, and latches the SFD index, drift and fraction
at tl.sfd and the fingers at i_fingers.valid. The running copy
takes it over when the previous frame has ended, so acquisition may start
the next frame while this one drains. A new tl.frame_start replaces an
unfinished collecting copy, and tl.abort clears it.

An STS frame (cfg.sts_mode set at tl.frame_start, air interface
specification, section 12) has no header or payload. tl.frame_start does
not open the collecting copy for it, so its SFD and fingers start no frame
and no symbol leaves the unit. A frame that is still draining is not
affected.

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
The first is output 44 clocks after the block is released, 67 for the
frame's first block, which solves its amplitude ratio. A block is
released between 16 and 136 clocks after the last chip of its latest
finger leaves the store, as the scheduler's queue allows. The first symbols of a frame
therefore appear about 2,048 + 512 samples after the header's first sample
on the latest path, plus that pipeline.

The widths used are given in the following table.

=====================  ========  ===========================================
Quantity               Bits      Scale
=====================  ========  ===========================================
Finger sum, per rail   13        sum of 16 front-end samples
Tap                    16        strongest near 2^14
Neighbour step         18        n_b - h_b
Offset per block       10        2^-8 sample, within one sample
Weight                 16        interpolated tap
Weighted symbol        22        product / 2^8
Weight energy          36        sum of the squared weight magnitudes
Combined symbol        26        sum over 16 fingers
CORDIC datapath        30        combined pilot sum and gain
Phase, frequency       16, 24    2^-16 cycle, 2^-24 cycle per block
Drift rate, acc.       26, 32    2^-30 sample per sample, slip at 1/2
Amplitude root, gain   18, 17    root of the energy, g in 2^-14
Amplitude ratio        24        k in 2^-6 of the output scale
Estimate centre        8         1/64 sample
Output symbol, amp     16        combined / 2^13
=====================  ========  ===========================================

Synthesized alone (make synth-rake), the unit has 110,552 cells, 23,532
registers and 17,458.9 um2, and a setup slack of +107.7 ps at the slow
corner in the synthesis timing, on the input path from rxhdr.end_idx to
the frame's block count, and +316.8 ps from register to register.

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

The cases slip_gain and slip_gain_repeat use a third channel, the held DAC
samples through a Gaussian low-pass of -3 dB at 250 MHz, with three paths
of 0, -3 and -6 dB at 0, 3 and 8 samples. Their taps are those of all paths
at the SFD pair's tracked position, summed per bin, and the fingers are
the 16 strongest bins above 2 % of the peak, as the estimate gives them, so
the weights form one group with edges and no finger stands alone. Every
block of these cases is compared with a combining model written in the
testbench from sections 4.1 and 6.1. The model takes the path's offset
at each block's middle from the channel's drift, slips wherever it passes
half a sample, forms the weights of section 4.1 and despreads each finger
from the same quantized samples that the DUT receives. The following are
checked on every block:

- the DUT's combined gain (the least-squares gain of its 12 data symbols
  against those sent) lies within (2^-7 + 2^-9) M + 0.1 % of the model's,
  the bound of section 6.1;
- at each slip the model's own gain on the grids before and after the slip
  differs by at most (1,024 ``|r|`` + 2^-6) E, and the DUT slips as often as
  the model;
- sym.amp lies within 4 % of ten times the DUT's gain (the first block
  takes its own pilots, which the paths' interference moves by up to about
  3 %), and the amplitude's lag behind the gain, fitted over the frame from
  the gain's slope over eight blocks, is under one block;
- the symbol error lies within 0.1 rms and 0.5 peak of the model's own
  error against the symbols sent, which is the paths' interference.

Its cases are given in the following table. Every case also checks the
output contract (first on the first of 12, exactly 12 per block, the block
count of the frame, no symbol after the end, an abort or a stop) and a
cycle watchdog. It also checks the finger timing. The sample index of a
started finger's next chip, less two samples per chip before it and less
its bin, may change only where the finger's next chip is chip 0 or 1 of a
block. In block j of the finger's own path it must equal a value common to
all fingers of the frame plus the slips that the tracked path took for
blocks 0 to j, which the testbench places by counting the tracked path's
block starts. This check reads the fingers' own registers (enabled_r,
offset_r and chip_r) and the tracked path's block number (ref_block_r), so
it must follow any change to them.

The cases slip_reverse, slip_edges and slip_turn add weak fingers on bins 0
and 1,023, 256 samples ahead of the tracked path and 767 behind it, to the
band-limited channel, and start the accumulator near half a sample. In
slip_reverse and slip_edges the rate is fixed, and the testbench plans the
slips from it with the rule of section 6. The DUT must take exactly the
planned slips, at the planned blocks, and none against the rate. A draw
of slip_edges that brings a decision within 10^-3 sample of half a sample
cannot be planned and is drawn again.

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
sts                 a three-path frame started with cfg.sts_mode set, whose SFD
                    and fingers may start nothing, then a clean three-path
                    frame
reset               reset for 20 clocks four symbols into block 11, then a
                    three-path frame
back_to_back        the second frame's SFD and fingers arrive while the first
                    (with a path at +600 samples) still drains
slip_center         band-limited channel, one path, -40 ppm, 120 blocks, eight
                    estimate pairs with a settling tracked position, three
                    repeats, with limits tight enough that a step of the
                    combined gain at a slip fails
late_finger         band-limited channel, paths at 0 and +700 samples (gain
                    0.1), -40 ppm, path 28/64 sample past its taps at the SFD
                    pair and so 33/64 at 768 samples into the header, where
                    the accumulator starts
late_finger_wait    as late_finger with the path 27/64 sample past its taps
                    (32/64 into the header), so that the first repeat is
                    scheduled while the late finger still waits for its first
                    chip
short_estimate      band-limited channel, one path, +40 ppm, the SFD at pair 5
                    of an N_cir of 100 (two folded groups count) with the
                    tracked position settling from 0.5 sample early, so that
                    the estimate steps its bins, then a frame with the SFD at
                    pair 2 (the open group counts for the centre, and the
                    case still sends its taps as fingers)
slip_gain           Gaussian channel, three paths, 0.3 sample past the grid,
                    +40 ppm, 240 blocks, at least four skips, every block
                    against the combining model
slip_gain_repeat    as slip_gain, 0.7 sample past the grid, -40 ppm, at least
                    four repeats
slip_reverse        band-limited channel, one path, fingers on bins 0 and
                    1,023, +42,663 x 2^-30 sample per sample (39.7 ppm), the
                    accumulator starting at -0.507 sample, past half a sample
                    against the rate, so no repeat, and skips at blocks 51
                    and 100
slip_edges          as slip_reverse at 5 to 95 ppm either way, the
                    accumulator starting within 1/64 sample of either half
                    sample, on every other seed past -1/2 against a positive
                    rate, the slips as planned
slip_hold           as slip_reverse at +6 ppm, the accumulator starting at
                    -0.505 sample and still past -1/2 at the first decision,
                    so no slip at all
slip_turn           as slip_reverse with tl.drift at +14 ppm and the path at
                    -14 ppm, which the pilot loop finds from the carrier, so
                    the rate turns while the accumulator starts at -0.506
                    sample, at least one repeat
slip_back           as slip_turn at +14.5 and -14.5 ppm from 0.464 sample, so
                    that a skip at block 7 is followed by a repeat at block
                    9, which the finger on bin 1,023 holds together, two
                    slips at most two blocks apart required
slip_back_next      as slip_back at +14.49 and -14.49 ppm, where seeds 1 and
                    4 give the repeat at block 8, two slips in adjacent
                    blocks required
dc_offset           one path, +40 ppm, 5 degrees per block, an offset of
                    (2.0, -1.5) front-end units on every sample (a tenth of a
                    pilot sample) and rounding dithered by up to half a unit,
                    with the complex least-squares gain of each block's data
                    symbols, scaled by 10 / sym.amp, within 0.5 % of one from
                    block 24
==================  ===========================================================

Without the dither a held pilot chip is rounded the same way in all 16
rows of its symbol, and the offset then moves the pilots' rounding by up
to 2 % of a block, which hides the check. Block 24 leaves the loop time to
pull in the carrier's 5 degrees per block. The gain check of dc_offset
takes in both the amplitude and the phase reference. On the design before
pilot 0 was left out (section 5.1) it reached 2.98 % and failed (seed 1),
and on the present design it reached 0.38 and 0.32 % (seeds 1 and 2),
against 0.36 and 0.35 % for the same case with the offset set to zero in
a copy of the testbench.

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
Band-limited, fingers on 0, 1,023  not computed  1.3          5.0
Gaussian, three paths, 40 ppm      model         model + 0.1  model + 0.5
=================================  ============  ===========  ===========

rake_floor.py models held chips only, so it gives no floor for the
band-limited channel. For the Gaussian channel the floor is the combining
model's own error in the same run. The limits of short_estimate lie more
than twice the worst error of the design in the table below, those of the
late_finger cases about a third above it, and that of slip_center only 4 %
above it (section 10). The late_finger cases rest on the
finger check, and their symbol limits only bound the interference between
the two paths.

The tests are listed in dv/tests/unit_rake.yaml and run with
``make test-sim TESTS=unit_rake``. All 62 runs of the list passed in the
simulator on commit 9f325fe. The 40 runs without the slip cases of
section 6 passed on commit f1d572e, and the 38 of them without the sts
case on commit 2f53331. These 40 are the 18 cases with one to three seeds,
and the multipath case from a random initial state of every flop and RAM
bit of mub_rake (seeds 4 and 5). On the design before pilot 0 was left out, the
first seed of every case then in the list also passed in Verilator 5.052
with assertions on, in the coverage build (dv/coverage/run_coverage.py
with the list unit_rake alone), which measured 98.2 % of the lines and
95.2 % of the branches of rtl/rake after the project's exclusions (the
lines not reached are listed in section 10). The script judged that
partial run a failure only because the other units were not built, so
their modules and exclusions found no points. The worst errors of the
simulator runs on commit 2f53331 are given in the following table, in DAC
steps.

=================================  ========  ========
Channel                            rms       peak
=================================  ========  ========
One path                           0.22      0.43
Three paths, no drift              0.61      1.84
Three paths, 100 ppm               0.67      3.16
Path at +600 samples, 80 ppm       1.19      3.16
Band-limited, one path, 40 ppm     0.29      0.78
Band-limited, short estimate       0.33      0.79
Band-limited, path at +700         0.95      3.10
Band-limited, fingers on 0, 1,023  0.91      3.02
Gaussian, three paths, 40 ppm      0.38      1.40
=================================  ========  ========

The row of the fingers on bins 0 and 1,023 comes from the runs on commit
9f325fe.

In slip_gain and slip_gain_repeat (seeds 1 and 2) the model's own error
was 0.35 to 0.36 rms and 1.24 to 1.32 peak, and each frame slipped five
times, as the model did. The DUT's gain stayed within 0.28 % of the
model's on every block, the model's gain stepped by at most 0.06 % at a
slip against bounds of 0.40 to 0.68 %, sym.amp stayed within 2.3 % of the
gain (the largest on the first blocks), and the fitted lag of the
amplitude was 0.13 to 0.23 blocks. On the design before pilot 0 was left
out these were 0.27 %, 3.0 % and 0.10 to 0.22 blocks.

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
All 33 runs of the list passed on the design before pilot 0 was left
out, again on commit f1d572e, which holds the three-pilot sum of section
5.1, and on commit 9f325fe. The symbol SNR of
three of them against the design before the weights were interpolated,
both run on the same bench, is given in the following table (seed 1, one
figure per frame).

===================================  ==================  ==================
Test                                 Before (dB)         Present (dB)
===================================  ==================  ==================
integ_low_snr (-10 dB/sample)        4.6, 4.4            4.6, 4.6
integ_offset_limit (40 ppm,          32.6, 29.1, 29.2    32.3, 32.3, 33.0
20 dB/sample)
integ_offset_limit_qam64_negative    36.1, 35.7          35.4, 35.1
(-40 ppm, 25 dB/sample)
===================================  ==================  ==================

The last test lost about 0.7 dB. In copies of the present design with the
weights left at the taps it gave 36.3 and 35.9 dB, and with the amplitude
at g = 1 34.5 and 34.6 dB. A probe in a copy of the bench (not committed)
fitted each block's gain against the transmitted symbols. Scaled by that
gain, the present design's symbols reach 37.2 dB against 36.9 dB with the
weights at the taps, so the combining itself gained 0.3 dB. The loss is in
sym.amp, whose error against the block's gain grew from 0.60 % to 0.95 %
rms (up to 2.4 % over about 17 blocks), which costs about 0.7 dB at this
SNR (section 10). On seed 2 the present design gave 35.1 and 34.8 dB,
with no bit error. With the three-pilot sum (commit f1d572e, seed 1) the
three tests gave 4.5 and 4.5 dB, 32.3, 32.2 and 33.2 dB, and 35.4 and
35.2 dB.

The following faults were each applied by hand to a copy of the RTL in the
build folder and caught by the case named. They are deliberate test faults,
not part of the design, and they are not rerun by CI. The first six were
applied to the present testbench and to the design before its neighbour
search and amplitude multiply were split for timing, with slip_gain
seed 1. The
next four were applied to the design before the weights were
interpolated. The others, except the last four, were applied before the
finger lag of section 3.1 changed, and none of the older ones has been
repeated since. The last two were applied to the present design and
testbench.

============================================  ================
Fault                                         Caught by
============================================  ================
weights left at the taps                      slip_gain (gain)
plain smoothing of the amplitude (g at one)   slip_gain (lag
                                              2.99 blocks)
edge weight held toward an early bin with     slip_gain (gain)
no finger
accumulator lead over 768 samples only        slip_gain (gain)
slip scheduled at a quarter sample            a_slip_at_half
offset table written before the slip is       slip_gain (gain)
taken off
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
slip taken against the rate                   slip_hold (repeat at
                                              block 2, skip at 3)
finger queue of one slip                      slip_back,
                                              slip_back_next
                                              (a_queue_room,
                                              a_slips_counted)
============================================  ================

10 Limitations
==============

- rxhdr.valid and rxhdr.stop are taken on their rising edges. A level held
  high from one frame into the next would not give the next frame its end.
- The delayed index assumes that device time is not loaded during a frame.
- With all fingers late the frame emits no symbol until an abort or stop
  (assertion a_used_fingers). An estimate with no finger in use is
  replaced by the single finger of section 7.
- A finger with no neighbouring finger keeps its tap, so where such a
  finger's path is not symmetric about the tap the gain still steps at a
  slip by that finger's share. The bound of section 6.1 does not cover it.
- The edge fingers of a group fall to zero weight at half a sample. Where
  an edge finger holds a large tap, as in a group of two equal taps from
  held chips with no band-limiting, the combined gain halves over a slip
  cycle and the combining loss averages 0.52 dB (1.76 dB at worst) against
  0.39 dB (1.25 dB) for fixed taps (rake_weights.py --linear). The
  estimate of a band-limited front end has weak edges, where the rule
  loses 0.03 dB on average.
- The amplitude follows the square root of the weights' energy. Where the
  gain departs from it over a slip cycle, as for the linearly interpolated
  channel of slip_center (15 % against 1.5 % for the Gaussian low-pass),
  the remainder is followed by the smoothed ratio k with its lag of about
  three blocks. In slip_center this left amplitude errors of up to 3 %
  before and after each slip.
- slip_center's worst error rose from 0.20 to 0.29 DAC steps rms with the
  interpolated weights and the amplitude of section 5.2, 4 % under its
  limit of 0.3, through the amplitude errors of the item above.
- Some new lines are not reached by the unit tests: the saturation of the
  interpolated weight and of the offset table at one sample, the clamps
  of the amplitude ratio and output, the gain at one after a first block
  with no weight energy, and the default arm of the amplitude sequencer.
  The estimate's scaling (strongest tap near 2^14) and the slip rule keep
  their inputs out of reach, but this has not been proved.
- At rate code 5 on an ideal channel the RTL still fails more frames than
  the float receiver decodes from the same ADC samples (measured results,
  section 5). Before pilot 0 was left out, sym.amp sat 1.2 % low there
  against the data symbols, because the front end's held DC estimate fell
  on pilot 0 (section 5.1). The remaining excess comes mostly from the
  front end's 8-bit output after derotation (front-end unit description,
  section 7), which the float receiver, given that output, fails on most
  of the same frames (make target-rate5-fe). The rake's own word lengths,
  weights and loops were not found to add a share of their own.
- The three-pilot sum of section 5.1 has 1.25 dB less pilot energy per
  block than all four pilots. It raised the RTL's losses at the BER
  targets by 0.01 to 0.07 dB, to at most 0.17 dB against the limit of
  0.5 dB (target-ber and target-ber-offset, measured results, section 4).
- At 25 dB per sample and -40 ppm (integ_offset_limit_qam64_negative) the
  symbol SNR against the transmitted symbols fell by about 0.7 dB, because
  sym.amp follows the gain less closely there (0.95 % rms against 0.60 %
  with fixed weights) although the combining gained 0.3 dB (section 9). On
  that channel the gain departs from the root of the weights' energy by
  more than the 1.5 % of the unit test's model, and the ratio k follows
  the remainder with its lag. At -10 and 20 dB per sample the integration
  tests of section 9 show no loss.
- a_small_motion states the estimate's limit on the motion per pair (under
  24/64 sample), which acquisition does not promise on a false track. It
  fires on a track that acquisition takes on a data section
  (top_rx_hdr_gap_low). The centre of such a frame is wrong, which only
  moves the fingers of a frame that fails its header check. The assertion
  has not been changed, for the same reason as the item above.
- The centre assumes that the tracked position at the SFD pair has
  settled and that tl.drift is right. An error e in the drift moves the
  slips by e times the span from the estimate's centre to the SFD, about
  0.03 sample for 1 ppm over 16 pairs.
- The loop gains were chosen for a stable second-order loop (poles at
  radius 0.71 and 0.87) and were not tuned against noise.
- On the band-limited channel with fingers on bins 0 and 1,023, the
  frames of slip_edges at positive rates of 24 to 70 ppm err by 0.52 to
  0.91 DAC steps rms, and those at negative rates of 7 to 49 ppm by 0.19
  to 0.34. The cause of this asymmetry has not been found. It is within
  the limit of 1.3, and the slip checks of these cases do not depend on
  it.
- The queue of three slips per finger is filled to two in slip_back and
  slip_back_next. Three slips in three adjacent blocks need the rate to
  turn twice within two blocks, which no test reaches.
