====================================
mub_sts secure-ranging unit
====================================

1 Structure
===========

The secure-ranging unit sends and checks STS frames (air interface
specification, section 12). Its chips come from AES-128 in counter mode
under the session key. The transmit path holds one generator, and the
receive side holds a second generator, the correlator and the first-path
logic, so the two directions share no state. The host delivers the key
and the counter value of each direction in mub_sts_key_s, and the
generators latch them at their frame start. The receive side holds two
correlators, one for the segments on the frame's antenna port and one for
those on the other port of an AoA frame (section 4.4). The unit is built
from the modules given in the following table.

==================  ===========================================================
Module              Function
==================  ===========================================================
mub_sts_sbox        AES S-box, a constant table written by gen_sbox.py
mub_sts_aes         AES-128 encryption, one round per clock
mub_sts_gen         counter, block requests and chip buffer, two chips a clock
mub_sts_corr        64-lag correlator and received energy, two instances
mub_sts_fp          lag power, threshold, first path, fit and result
mub_sts             receive frame control and the connection of the above
==================  ===========================================================

mub_tx instantiates mub_sts_gen with its own AES core.

2 AES core
==========

mub_sts_aes encrypts only, because counter mode needs no decryption. The
state and the round key are kept in flops. A block accepted in clock a is
combined with the key in that clock, and each of the next ten clocks
applies one round (SubBytes, ShiftRows, MixColumns except in the last
round, AddRoundKey) with 16 S-boxes. The next round key is made one clock
ahead from the registered one with four further S-boxes, so the data path
starts every round from a flop. Byte 0 of the key, the block and the
result is in bits 127:120.

The result is given with o_done in clock a + 11 and held until the next
one. o_ready is high while idle and in the last round, so blocks can be
accepted every 10 clocks. i_clear drops the block in flight, and a start
in the clock of a clear is not accepted.

3 Generator
===========

mub_sts_gen latches the key, V[127:32] and the counter V[31:0] at i_start
and requests the frame's 16 N_seg blocks in counter order, V[31:0] + j for
block j. A block is started only when the chip buffer has room for its
result, so the core never stalls. The buffer holds the current block,
which shifts out from bit 127, and the next block, and up to two chips
leave per clock in frame order (o_chip[0] first, set for a -1 chip).

The chip stream needs 1.5 chips per clock on average during a segment,
one block per 85.3 clocks, against one block per 10 clocks from the core.
From 16 clocks after i_start (LEAD_CLOCKS) the generator offers two chips
in every clock until fewer than two chips of the frame remain, for any
pattern of takes. A start or i_stop in any clock flushes the buffer and
the core, so a start there begins its frame cleanly. i_sts.ok is not used by the
generator, because the transmit start and the receive check act on it.

4 Correlator
============

4.1 Lags and energy
-------------------

The correlator works on the derotated samples r (smp, three per clock,
8 bits per rail) and the tracked SFD reference sfd_idx, taken with
tl.sfd. The chips of segment s start at sample x_s = sfd_idx + 1024 +
5120 s. With q[m] = r[m] + r[m + 1], the sum of the two samples of a chip,
the correlator forms for each of the 64 lags t = -56 to +7

.. code-block:: text

   A[t] = sum over s = 0 .. N_seg - 1, n = 0 .. 2047 of
          c[2048 s + n] * q[x_s + 2 n + t]

coherently over every segment. Lag t reads the pair sums that start at
x_s + t + 2 n, so every pair start that any lag reads lies between
x_s - 56 and x_s + 4101. The energy reference sums the squared pair sums
of each parity over that range and takes the larger:

.. code-block:: text

   E_p = sum over s = 0 .. N_seg - 1, k = 0 .. 2078 of |q[x_s - 56 + p + 2 k]|^2
   E   = max(E_0, E_1)

For a received signal that does not follow the chips, the mean power of
lag t is the sum of the squared pair sums that the lag reads, which is
part of E_p with p = t mod 2 (0 or 1) and therefore at most E. This holds
whatever the signal, so a sender without the key cannot raise the power of
a lag over the threshold of section 5.1 except by chance. For an honest
frame E_0 is the larger at high SNR and equals the energy of the
chip-aligned pairs plus that of the 28 pairs before and 3 pairs after the
chips of each segment. Both E_p and A[t] are exact integers with no
rounding. The chips c come from the receive generator, started at
tl.frame_start with the active RX_V. The lag window reaches 56 samples
ahead of the tracked path, so it covers a first path up to 56 samples
ahead of the strongest.

4.2 Sample order
----------------

The last sample that any lag needs is sfd_idx + 5120 N_seg + 6. By the
timeline of the mub_acq description (section 7), tl.sfd comes with the a
peak of the last SFD pair, about 650 clocks before the first sample that
lag -56 needs (sfd_idx + 968), so the correlator has its chips and sfd_idx
well before the segment starts. An rx_cmd.abort, a tl.abort or a
tl.frame_start clears the frame in progress, and no result of that frame
is given afterwards.

4.3 Implementation
------------------

mub_sts_corr keeps everything in flops and uses no RAM. A window of 66
chip positions, each with its enable, its chip sign and a chip-start flag,
shifts by three samples every clock. Lane i of a clock meets lag slot l at
window slot 2 - i + l, so each lag slot forms the signed sum of its three
samples (10 bits per rail, registered) and adds it to its 22-bit
accumulator, 64 lags by 2 rails. Even window positions take a new chip
from the generator and odd ones repeat it, so the unit takes 0 to 2 chips
per clock. The energy adds the squared pair sums of the three pairs that
end on the lanes of a clock (lane 0 pairs with lane 2 of the clock before)
into two 30-bit sums, one for each pair parity, while the pair start lies
in the range of section 4.1. The pair sums (9 bits per rail) are
registered, their squares are added to the parity sums in the next clock,
and E, the larger of the two, is registered one clock later.

4.4 Segment mask and two instances
----------------------------------

mub_sts_corr takes a segment mask of four bits, bit s for segment s. A
segment whose bit is clear adds nothing to A[t] or to E_p, so the sums of
section 4.1 run over the segments of the mask only. The mask gates the
accumulation alone. The chip window, the chip takes and the timing are
the same for every mask.

mub_sts holds two instances, R and O, on the same samples and the same
chips. Instance R sums the segments received on the frame's port and
instance O those received on the other port (interface specification,
section 5.12.1). Their masks are given in the following table.

============================  ==========  ==========
Frame                         R mask      O mask
============================  ==========  ==========
not an AoA frame              all N_seg   none
AoA frame, N_seg 1            0           none
AoA frame, N_seg 2            1           0
AoA frame, N_seg 4            0 and 3     1 and 2
============================  ==========  ==========

Both instances run in every STS frame, so they take chips in the same
clocks. Instance R's takes drive the generator, and the assertion
takes_equal_a checks that those of instance O are equal in every clock,
as done_equal_a does for the end of both correlations.
Instance O's values are used only by the lag read of section 5.6.

5 First path and result
=======================

5.1 Threshold and first path
----------------------------

After the last segment the lag powers P[t] = Re(A[t])^2 + Im(A[t])^2 are
formed exactly. With E' = max(E, 1), P_max the largest P of the window and
STS_THRESH and STS_FLOOR from STS_CTRL, a lag is over the threshold when

.. code-block:: text

   8 P[t] > STS_THRESH * E'   and   P[t] >= floor(P_max / 2^STS_FLOOR)

The first rule keeps out noise and any signal that does not follow the
chips, and the second the sidelobes of the sequence itself, which scale
with the signal. At its reset value of 4, STS_FLOOR places the floor 12 dB
below the strongest path, which passes a first path 6 dB below it. The
first rule is the harder one for a weak first path. On the first-path
profile at -15 dB per sample, make target-sts on commit 4505a55 missed the
first path in 10 of 100 frames with one segment and in none of 100 with
four (doc/results.rst, section 6.2). The first path t_f is the lowest lag
over the threshold. When no lag is over it, the frame has no STS path. The
peak t_m is the lowest lag in t_f to +6 with P[t] >= P[t + 1], or +6 when
there is none.

The search, the fit, the quality and the pass rule run on instance R
alone (section 4.4). Its energy reference covers exactly the segments
that its lags sum, so the bound of section 4.1 holds for every mask. In
an AoA frame the check has the coherent gain of the R segments only, one
segment for N_seg 2 and two for N_seg 4. With N_seg 2 it therefore
misses a weak first path as often as a frame of one segment, so at -15
dB per sample about one AoA frame of two segments in ten can be expected
to fail, which also makes its angle invalid.

5.2 Fit
-------

The fit uses the magnitude estimate

.. code-block:: text

   M[t] = max(|Re A[t]|, |Im A[t]|) + floor(3 min(|Re A[t]|, |Im A[t]|) / 8)

With u = M[t_m + 1] - M[t_m - 1] and w = M[t_m] - min(M[t_m - 1],
M[t_m + 1]), the fraction in 1/64 sample is

.. code-block:: text

   delta = sign(u) * min(32, floor((32 |u| + floor(w / 2)) / w))

and delta is zero when t_m is -56 or w is not positive. This is the
three-point fit of the triangle that a chip held for two samples gives
against the two-sample pair sum, rounded to the nearest 1/64 sample and
limited to half a sample. The quotient comes from a restoring divider
that makes one of its six quotient bits per clock, which is enough for
one division per frame.

5.3 Time and difference
-----------------------

The path moves with the sampling drift between the SFD reference and the
chips that instance R sums, whose mean lies 1024 + 2047.5 + 5120 s'
samples after it, where s' is the mean segment number of R's mask. With
drift = tl.drift taken with tl.sfd (2^-36 sample per sample) and
K = 6143 + 10240 s', the motion in 1/64 sample is

.. code-block:: text

   drift_corr = floor((drift * K + 2^30) / 2^31)

The values of K are given in the following table.

==========================  ============  ========
Frame                       R mask        K
==========================  ============  ========
N_seg 1                     0             6,143
N_seg 2                     0 and 1       11,263
N_seg 4                     0 to 3        21,503
AoA frame, N_seg 2          1             16,383
AoA frame, N_seg 4          0 and 3       21,503
==========================  ============  ========

An AoA frame of one segment uses the K of N_seg 1. No K exceeds 21,503, so
the range of drift_corr in section 7 holds.

and the STS first path, in the units of the RX timestamp, is

.. code-block:: text

   ts_sts = (64 (sfd_idx + t_m) + delta - drift_corr + STS_ALIGN - A) mod 2^40
   STS_DIFF = ts_sts - ts, as a signed value modulo 2^40, limited to +-2,047

with STS_ALIGN = -32 and A the antenna delay of the frame's port, latched
at tl.frame_start. ts is the frame's RX timestamp from the first-path
unit. The fit places a path at its plateau point, half a sample after the
start of the hold under the pulse model of the mub_fp description, section
2, and STS_ALIGN moves it to the start of the hold, to which the RX
timestamp refers. Under that model a noise-free single path gives ts_sts
within 2.2/64 sample of the true time over every sample fraction.

5.4 Quality and pass rule
-------------------------

The quality compares the peak with the energy reference through a
piecewise-linear logarithm. For an integer x of at least 1, with e the
position of its leading one (floor(log2 x)) and f the three bits below it
(floor(8 x / 2^e) - 8),

.. code-block:: text

   L(x)    = 8 e + f
   quality = max(0, L(P[t_m]) - L(E'))

so the quality is 8 log2(P[t_m] / E') to within two units. With N_R the
number of segments in R's mask, for any received signal P[t] is at most
2048 N_R E, because the lag sums 2048 N_R pair sums whose squares are
part of E (section 4.1). The quality therefore never exceeds 105 and fits
its 8 bits with no upper limit. For one path with a per-sample SNR of g,
P[t_m] / E' is about 2048 N_R 2 g / (1 + 2 g), because the pair sum
doubles the SNR. A clean path therefore gives a quality of about 88, 96
or 104 for N_R 1, 2 or 4, which is 88 for an AoA frame of two segments
and 96 for one of four. The first rule of section 5.1 at its reset value
needs a quality above 32.

The pass rule is that of the interface specification, section 5.11.3.
When the frame may not use its counter value (i_sts.ok clear at
tl.frame_start) or no lag is over the threshold, STS_DIFF and the quality
are zero and the frame fails. A frame whose generator fell behind the
correlator also fails. This is not expected after the generator's lead,
and the assertion chips_in_time_a checks that it never happens.

5.5 Read-out
------------

mub_sts_fp reads the accumulators as a ring that turns one lag per clock
towards slot 0. The first pass of 64 clocks finds P_max, and the second
searches t_f and t_m on the stream of lags. P is formed exactly in a
three-stage pipeline, each rail squared in two halves (x = 2^11 h + l).
drift_corr takes one registered 24 by 16 bit multiply and a registered
rounding shift.

Instance O's accumulators turn as a ring in step with instance R's
through both passes. The peak t_m is settled when lag t_m + 1 leaves the
power pipeline, four turns after t_m was at the head, so t_m then lies
in slot 60 of both rings. Both rings therefore turn three more times after
the second pass, 131 turns in all, and mub_sts captures slot 60 of both
instances in the clock in which t_m settles. A path on lag +6 or +7
settles as t_m = +6 in the same way. Once the search is over, the power
pipeline takes the captured value of instance O in place of the ring's
head and gives P_O[t_m] for the check of section 5.6, so the lag values
add no clock to the result.

5.6 Lag values for the AoA unit
-------------------------------

With sts_res, in the clock of sts_res.valid, mub_sts gives the AoA unit
the lag values of both instances at t_m (mub_aoa_lag_s). Its fields are
given in the following table.

==========  ===================================================================
Field       Content
==========  ===================================================================
valid       high with sts_res.valid
path        a lag of instance R crossed the threshold
port0       A[t_m] of the instance that sums the segments on port 0, 22 bits
            per rail
port1       A[t_m] of the instance that sums the segments on port 1
other_ok    8 P_O[t_m] > STS_THRESH * max(E_O, 1) for instance O, with its
            own energy reference E_O and the STS_THRESH of the frame's search
==========  ===================================================================

port0 is instance R's value when the frame's port is 0 and instance O's
value when it is 1, and port1 the other. P_O is formed exactly, as P is.
When path is clear, port0, port1 and other_ok are zero. In a frame that
is not an AoA frame instance O sums nothing, so its values are zero and
other_ok is clear.

6 Timing
========

The latencies of the unit are given in the following table.

===========================================  ==============================
Step                                         Clocks
===========================================  ==============================
AES block, start to o_done                   11
AES blocks back to back                      one every 10
Generator, i_start to the first chips        13
Generator, i_start to two chips every clock  16 (LEAD_CLOCKS)
Last needed sample to sts_res.valid          149 or 150, later when ts is
                                             late
===========================================  ==============================

The latency of the result was read from the 50 runs of make test-sim
TESTS=unit_sts on a clean copy of commit a73b33d, all of which passed. In
the 30 runs that report it, the result came 149 or 150 clocks after the
last needed sample, and 156 in sts_rx_late_ts, where ts arrives after the
correlation.

STS_CTRL is sampled in the clock in which smp carries sample
sfd_idx + 5120 N_seg + 6, the last sample of the frame that any lag
needs. The search starts from there, and sts_res.valid follows once the
powers, the search, the fit and the divider are done and ts of the frame
has arrived. The result must come before tl.release_fe, which passes
sample sfd_idx + 5120 N_seg + 1023, about 339 clocks after the last
needed sample.

7 Word lengths
==============

The widths of the receive datapath are given in the following table. None
of them drops a bit, because the rails are limited to +-127.

=============================  =======  ======================================
Quantity                       Bits     Range
=============================  =======  ======================================
Sample rail r                  8        signed, +-127
Pair sum rail q                9        signed, +-254
Lag term per clock, rail       10       signed, three samples
Correlation rail A             22       signed, 254 x 8,192 at most
Lag power P                    43       unsigned, at most 8.66e12
Energy E_0, E_1                30       unsigned, 4 x 2,079 x 2 x 254^2 at most
Magnitude M                    22       unsigned
Fraction delta                 7        signed, +-32, 1/64 sample
Drift correction drift_corr    8        signed, at most 84 in magnitude
STS_DIFF                       12       signed, +-2,047, 1/64 sample
Quality                        8        unsigned
=============================  =======  ======================================

8 Receive check tests
=====================

The receive testbench (dv/unit/sts/tb_mub_sts.sv) drives mub_sts with
derotated samples recorded from the reference model. ``sts_model_vectors.py
rx`` sends one STS frame through the model's analog path with one path of
a given delay, Gaussian noise at a given SNR per sample and the ADC's
rounding and limits, at four rail units per ADC step. ``sts_rx_case.py``
then draws the rest of the frame from its seed: an offset added to every
sample index (modulo 2^34), the lane of the first sample, tl.drift, the
antenna delay, the RX timestamp and the pass-rule settings. It runs the
model's receive functions (sts_correlate, sts_first_path, sts_time and
sts_check in dv/model/mub_model/rx_float.py) on the same samples with the
chips that the receiver will use, and writes the expected values. No
expected value is taken from the RTL.

Every value is compared exactly, with no tolerance. Section 5 defines
each step in integers, the model follows those rules, and its
floating-point sums stay exact because A is below 2^21 per rail and P below
2^43, well inside a 53-bit mantissa. The testbench compares A[t] of all 64
lags on both rails and E when the correlator is done, t_m, delta and
ts_sts inside the unit, and the fail flag, STS_DIFF, the quality and the
counter value of sts_res. It also checks that a frame gives exactly one
result and that the result comes before the stream passes sfd_idx + 5120
N_seg + 1023, the sample of tl.release_fe. Every run also compares the 64
lags and the energy of instance O, which are zero in a frame that is not
an AoA frame, and the lag fields of section 5.6 in the clock of
sts_res.valid. The AoA cases send the frame through both ports of the
model's two-port channel, with the options --aoa, --ant-sel, --theta,
--other-noise, --other-gain and --sfd-shift of sts_rx_case.py.

The tests are listed in dv/tests/unit_sts.yaml under the names sts_rx_*
and are given in the following table.

========================  ========================================================
Test                      Stimulus and check
========================  ========================================================
sts_rx_seg1               one segment at 0 dB per sample
sts_rx_seg2               two segments at -10 dB per sample
sts_rx_seg4               four segments at -15 dB per sample
sts_rx_clean              one segment without noise, path between two samples
sts_rx_multipath          a first path 6 dB below and 9.98 samples ahead of the
                          tracked one, two segments at -10 dB per sample
sts_rx_multipath_seg4     the same profile with four segments at -15 dB per sample
sts_rx_far_early          a first path 6 dB below and 40 samples ahead
sts_rx_wrap               the sample index wraps at 2^34 inside the STS
sts_rx_wrong_key          the receiver's key one bit off, so no lag passes, with
                          STS_FAIL and zero fields
sts_rx_not_ok             i_sts.ok clear, STS_FAIL with zero fields
sts_rx_ts_invalid         the preamble timestamp invalid
sts_rx_far_path           FP_OFFSET of 3,585, one unit past the lag window
sts_rx_tol_over           STS_DIFF of 33 against an STS_TOL of 32
sts_rx_tol_edge           STS_DIFF of -32 against an STS_TOL of 32, which passes
sts_rx_saturate           STS_DIFF limited to +2,047
sts_rx_saturate_neg       STS_DIFF limited to -2,047
sts_rx_min_qual           the quality under an STS_MIN_QUAL of 200
sts_rx_late_ts            ts after the correlation, so the result waits for it
sts_rx_live_ctrl          STS_CTRL written after the last needed sample, which the
                          frame does not see
sts_rx_abort              an abort inside the STS, with no result, then the same
                          frame in full
sts_rx_abort_readout      an abort 0 to 120 clocks into the read-out, with no
                          result, then the same frame in full
sts_rx_stray              an SFD with no frame start after reset, which starts
                          no check, then a frame
sts_rx_null_energy        the two samples of every chip cancel at lag zero, so only
                          the odd pair parity holds energy and the sequence is
                          found at lag -1
sts_rx_cancel_pairs       an attack without the key whose pairs cancel at lag zero
                          and correlate at the odd lags, four segments, STS_FAIL
                          with zero fields
sts_rx_gap_energy         energy only in the 56 samples before each of two
                          segments, STS_FAIL with zero fields
sts_rx_silent             every sample zero, so E is zero, E' is 1 and no lag
                          passes
sts_rx_randinit           sts_rx_seg1 from a random two-state start of mub_sts
sts_rx_aoa_seg2_port0     an AoA frame of two segments from 30 degrees, frame on
                          port 0, 0 dB per sample
sts_rx_aoa_seg2_port1     two segments from -45 degrees on port 1 at -10 dB
sts_rx_aoa_seg4_port0     four segments from -20 degrees on port 0 at -10 dB
sts_rx_aoa_seg4_port1     four segments from 60 degrees on port 1 at -15 dB
sts_rx_aoa_seg1           an AoA frame of one segment on port 1, instance O idle
                          and other_ok clear
sts_rx_aoa_other_noise    four segments with noise alone on the other port, the
                          check passes with other_ok clear
sts_rx_aoa_other_weak     the other port's segments 30 dB weaker, other_ok set
                          only because the threshold uses E_O
sts_rx_aoa_wrong_key      the receiver's key one bit off in an AoA frame, path
                          clear and zero lag values
sts_rx_aoa_late_peak      a path at lag +6, whose peak settles after the last
                          turn of the second pass
sts_rx_aoa_last_lag       a path at lag +7, whose peak falls back to +6
sts_rx_aoa_edge_path      a path at lag +8, so only lag +7 crosses the threshold
                          and the peak falls back to +6, failing on its quality
sts_rx_aoa_abort_gap      an abort in the gap before a later segment, no result,
                          then the frame in full
sts_rx_aoa_abort_readout  an abort in the read-out of an AoA frame, then the
                          frame in full
sts_rx_aoa_randinit       sts_rx_aoa_seg4_port0 from a random two-state start of
                          mub_sts
========================  ========================================================

The 31 sts_rx runs passed at b89d66b in make test-sim TESTS=unit_sts, and
all 50 of unit_sts passed on a clean copy of a73b33d. With the two
correlators, all 67 runs of make test-sim TESTS=unit_sts passed at
5d31259, and all 68 with sts_rx_aoa_edge_path at 3035d8e. In the coverage
build of make coverage, run through its script
(dv/coverage/run_coverage.py) with the list unit_sts alone and the first
seed of each entry at b89d66b, mub_sts and mub_sts_corr reached 100 % of
their lines and branches, and mub_sts_fp all 174 lines and 79 of its 80
branches, with the read-out's unreachable default left out. The branch not
reached is the upper limit of the quality at 255, which the energy
reference of section 4.1 makes unreachable (section 5.4). That limit was
removed from mub_sts_fp at 9b131ca, where the assertion
quality_in_range_a checks in the result clock that the log difference
is below 256. The same coverage run with the two correlators, at
6a6815a over the first seed of each of the 54 entries of unit_sts,
reached 100 % of the lines and branches of mub_sts (67 lines, 31
branches), mub_sts_corr (151 and 62) and mub_sts_fp (182 and 82), with
the read-out's unreachable default left out as before. The multipath
cases record the frame again from the model with the second path added
(sts_rx_case.py --early). No recorded frame has a sampling drift, so
tl.drift reaches only the arithmetic of drift_corr here. A real clock
offset, the early copy of an attack and the rate of early first paths are
left to the top-level tests and to make target-sts.

The assertions of the receive modules that concern the two correlators
are given in the following table. They are checked in every simulation
that includes mub_sts.

=======================  =======================================================
Assertion                Property
=======================  =======================================================
takes_equal_a            both instances take the same chips in every clock
done_equal_a             both correlations end in the same clock
window_one_segment_a     the first position of a segment never enters the
                         window while it holds enabled positions of another
mask_known_a             R's mask at the end of the correlation is one of the
                         masks of section 4.4
other_after_search_a     the power pipeline holds no lag of the read-out in the
                         result clock, so other_ok compares P_O
quality_in_range_a       the log difference of the quality is below 256
=======================  =======================================================

The unit synthesized alone with its generator and AES core (make
synth-sts) has the figures given in the following table. The first column
is the earlier record with one correlator, the second the same build
repeated on the last commit before the second correlator, and the third
the unit with both correlators.

=============================  ==============  ==============  ==============
Quantity                       0be82a2         ec9c326         6a6815a
=============================  ==============  ==============  ==============
Cells                          54,979          55,092          93,165
Registers                      6,491           6,497           11,087
Area                           6,941.3 um2     6,912.3 um2     11,807.4 um2
Setup slack, synthesis timing  +972.1 ps       +982.2 ps       +946.0 ps
Setup slack, register paths    +1,947.4 ps     +1,871.4 ps     +1,862.7 ps
Setup slack, timer             +999.5 ps       +1,014.1 ps     +972.9 ps
Hold slack, timer              +17.5 ps        +17.5 ps        +19.3 ps
=============================  ==============  ==============  ==============

Every slack is at the slow corner, and the register paths are those from
one register to the next. The worst path is an input-to-output
path of the synthesis constraints, into sts_res.valid (depth 4) with one
correlator and from rx_cmd.abort to the valid flag of the lag values
(depth 5) with two. Nearly all of the 69.1 % more cells and 70.8 % more
area is the second correlator, whose accumulators, lag sums, energy sums,
window and sample stage are its own. The captured lag values add 88
flops. In the correlator the lag sum of three samples and its
accumulation take separate clocks. Without the register between them the
correlator alone had 1,280 fewer flops and a smaller area, but the whole
unit grew to 61,416 cells and 7,224.6 um2, so the register was kept.

9 AES core and generator tests
==============================

9.1 AES core
------------

The AES testbench (dv/unit/sts/tb_mub_sts_aes.sv) compares every result
of mub_sts_aes with an expected ciphertext. The expected values are the
examples of FIPS-197, appendices B and C.1, typed into the testbench, and
64 random keys and blocks whose ciphertexts the reference model writes
(``sts_model_vectors.py aes``). The model's cipher is checked against the
same examples and against the Python cryptography package in its own
pytest suite. A scoreboard requires each result exactly 11 clocks after
its accepted start and checks that o_block does not change between two
o_done pulses. The driver changes i_key and i_block in every clock other
than the start clock, so a core that read them later would fail.

The tests are given in the following table.

================  ==========================================================
Test              Stimulus and check
================  ==========================================================
sts_aes_fips      the two FIPS-197 examples, o_ready low after a start, the
                  result held while idle
sts_aes_vectors   32 model blocks back to back, which must take exactly 10
                  clocks each, then 32 with random gaps
sts_aes_reset     reset 0 to 11 clocks after a start, no o_done after it,
                  then a clean block
sts_aes_clear     i_clear in each round, with a start in the same clock in
                  every second case, no o_done after it, then a clean block
sts_aes_randinit  sts_aes_fips from a random two-state start of the core
================  ==========================================================

9.2 Generator
-------------

The generator testbench (dv/unit/sts/tb_mub_sts_gen.sv) takes chips at a
set pace without looking at o_valid, as the transmit path does, and
compares every chip taken with the chips that the reference model writes
(``sts_model_vectors.py chips``). The paces are given in the following
table.

======  ====================================================================
Pace    Chips taken per clock
======  ====================================================================
max     two in every clock
tx      one and two in turn (1.5 on average), with 342 idle clocks between
        segments
random  zero, one or two, drawn in every clock
======  ====================================================================

Takes begin LEAD_CLOCKS after the start. In every clock of a take the
testbench requires two chips on offer unless fewer remain in the frame,
o_underrun low and o_busy high. It also requires o_busy high in every
clock of the lead, and o_valid and o_busy low after the frame's last chip.
Frames that follow each other are started in the clock of the previous
frame's last take, with V advanced by 16 N_seg.

The tests are given in the following table.

===================  =======================================================
Test                 Stimulus and check
===================  =======================================================
sts_gen_seg0_max     three one-segment frames at the max pace
sts_gen_seg1_tx      two two-segment frames at the tx pace
sts_gen_seg2_random  two four-segment frames at the random pace, two seeds
sts_gen_example      the key and V of the example of section 12.2 of the
                     air interface specification, one segment, tx pace
sts_gen_seg2_limit   four segments from V[31:0] = FFFFFFBF, the largest
                     counter the host accepts for them
sts_gen_stop         12 frames cut by i_stop or by a new start, 0 to 15
                     clocks or 16 to 700 chips in, a start and a stop in
                     the same clock in every fourth restart, each followed
                     by a whole frame
sts_gen_early        a take in the clock after the start, which sets
                     o_underrun, held while o_busy stays high and cleared
                     by the next start
sts_gen_overtake     a take after the frame's last chip, which sets
                     o_underrun and must be reported by a_take_inside_frame
                     (run through dv/unit/common/expect_assertion.py)
sts_gen_randinit     a two-segment frame at the random pace from a random
                     two-state start of the generator
===================  =======================================================

9.3 Assertions
--------------

The assertions at the end of the two modules are given in the following
table. They are checked in every simulation that includes the modules.

==========================  ================================================
Assertion                   Property
==========================  ================================================
a_start_when_ready          mub_sts_aes starts only with o_ready, unless
                            i_clear is high
a_round_range               the round count never passes 10
a_done_after_rounds         an accepted block gives o_done 11 clocks later
                            unless a clear comes first
a_done_one_clock            o_done is never high in two clocks in a row
a_seg_code                  no generator start with STS_SEG code 3
a_take_range                i_take is never 3
a_take_inside_frame         no take past the frame's last chip
a_no_underrun_after_lead    from LEAD_CLOCKS after the start, no take within
                            the frame exceeds the chips on offer
a_held_bound                buffered and requested blocks never exceed two
a_done_has_room             a finished block always finds the next buffer
                            empty
a_empty_cur_empty_next      an empty current block means an empty next one
a_count_range               the current block never holds more than 128
                            chips
==========================  ================================================

a_no_underrun_after_lead cannot fire on the design as built, so no test
in the list reaches it. It was seen to fire on a copy with a deliberate
fault that requests a block only into an empty buffer. That run was made
by hand and is not part of the test list.

9.4 Results
-----------

All 20 runs of sts_aes_* and sts_gen_* passed at 2c9ada0 in ``make
test-sim TESTS=unit_sts``. ``make test-model`` runs
dv/unit/sts/test_sbox.py, which checks that mub_sts_sbox.sv is exactly
the output of gen_sbox.py and that its table equals the reference model's
S-box.
