================================
mub_acq preamble acquisition
================================

1 Structure
===========

Acquisition correlates the front-end samples with the Golay pair, detects
and confirms a preamble, tracks the pair timing, estimates the carrier
offset and the drift rate, reads the pair signs, finds the SFD and
broadcasts the frame timeline (mub_tl_s). It is built from the leaf
modules given in the following table.

=====================  ==========================================================
Module                 Function
=====================  ==========================================================
mub_acq_golay          nine delay-and-add stages on three lanes, C_a and C_b
mub_acq_lane_delay     sample delay across the lanes, in flops or in RAM
mub_acq_metric         1,024-sample delay of the a halves, detection metric,
                       received energy and threshold
mub_acq_track          capture of an eight-sample window per pair, confirmation
                       and peak centroid
mub_acq_freq           coarse, fine and refined carrier offset, pair parity,
                       drift rate
mub_acq_cordic         phase angle of a complex sum
mub_acq_ctrl           search, timeline, signs, SFD search, release, restarts
=====================  ==========================================================

2 Correlator
============

The correlator is the recursion of the air interface (section 2.1) taken
in reverse. Stage t delays its a branch by 2 D_t samples and forms

.. code-block:: text

   p_t[n] = p_(t-1)[n - 2 D_t] + W_t q_(t-1)[n]
   q_t[n] = p_(t-1)[n - 2 D_t] - W_t q_(t-1)[n]

from p_0 = q_0 = r, so p_9 = C_a and q_9 = C_b as defined in the design
description (section 3.5), at every sample offset. Stage t is FE_W + t
bits wide per rail. A delay of d samples is d / 3 whole clocks plus a lane
rotation of d mod 3. The delay lines of stages 6, 8 and 9 (43, 86 and 171
clocks) are kept in mub_ram_1r1w, the others in flops. A RAM delay line of
c clocks writes one entry per clock into 2^ceil(log2 c) entries and reads
the entry written c - 1 clocks before, which the read register delays by
the last clock. Its read address therefore never equals its write address,
which the macro would leave undefined (assertion same_addr_a). The
1,024-sample delay of the detection metric (section 3) is built the same
way.

Because D_9 = 256, the last stage also gives the correlations of the two
256-chip halves: h1 (the delayed p_8, first half) and h2 (q_8, second
half), with C_a = h1 + h2 and C_b = h1 - h2. They drive the coarse offset
estimate.

The latency from o_smp of the front end to o_corr is 10 clocks, and
o_corr.idx is the index of lane 0 of the window end. o_corr.valid rises
after reset and after every restart of the search at the clocks given in
section 3.

3 Detection
===========

The detection metric of sample n (the a peak) is

.. code-block:: text

   m[n] = |C_a[n]|^2 + |C_b[n + 1024]|^2

For this the half correlations are delayed by 1,024 samples in a RAM of
512 x 192 bits and C_a is formed again after the delay. The received
energy E is the sum of re^2 + im^2 of the front-end samples over 256
clocks, updated at the end of each such window. A sample is detected when

.. code-block:: text

   3 m[n] > 8 det_threshold (E / 512)

which is m[n] > 4 det_threshold P for a mean received power P per sample.
On noise alone the mean of m is 1,024 P, so live.det_threshold is the
threshold relative to that mean in unsigned 8.8 format. The testbench uses
2,048 (8 times the noise mean), which a single path at -15 dB per sample
exceeds by about a factor of two at its peak.

The first detected sample opens a candidate window of 670 clocks (2,010
samples). The largest detected sample of the 13 clocks before it is kept
as well, and when that sample is larger the window opens at its clock
instead. The look-back and the window together span a whole pair. The
largest detected metric in the window is the detection, at index P_det.
A detected sample over four times the largest so far starts the window
again. After the window has closed, such a sample drops the candidate and
opens a new window on itself in every clock up to and including the clock
in which the confirmation fails, the first clock after the close among
them. A noise crossing just ahead of a strong preamble then cannot leave a
weak candidate that a sidelobe of the next pair would confirm. The
detection is confirmed when a sample within two of P_det + 2,048 is
detected as well, and the largest such sample is the acquired peak. A
confirmation takes precedence over such a sample in its own clock. Without
a confirmation the search resumes in the clock in which the confirmation
fails, and a detected sample in that clock opens a window as a first
crossing does, with the look-back.

The look-back opens only when the correlator, the 1,024-sample delay and
the metric pipeline hold samples of the running front end, and the search
follows when the look-back is full. Clocks are counted from clock 0, in
which i_rst_n rises (the first clock whose closing edge samples it high)
or in which a restart is decided (the clock of rx_cmd.abort or
rx_cmd.restart, or the clock before the acq_evt.sfd_timeout or released
that ends a frame). The following table gives the first clock of each
opening, as acq_x_start and acq_abort_after_acq measure them (make test-sim
TESTS=unit_acq).

==========================  ===========  =============
Opening                     After reset  After restart
==========================  ===========  =============
o_corr.valid high           365          344
look-back (refill_r 13)     706          685
search (state ST_SEARCH)    720          699
==========================  ===========  =============

After reset the front end's output is known from clock 7 (FE_LATENCY in
mub_acq_pkg, the latency of mub_fe), and every delay line, RAM word and
pipeline register behind it holds power-up contents. One metric spans
2,046 samples (1,022 of the correlation and the 1,024-sample delay), which
are 682 clocks, and passes 17 register stages: 9 in the correlator, 6 in
the metric and 2 that pick the largest lane. The metric of the best lane
is therefore built from known samples alone from clock 7 + 682 + 17 = 706
on, and the look-back opens in exactly that clock. o_corr.valid shares the
count, so after reset it rises seven clocks after the first correlation
of known samples. The threshold is valid from the end of the second
energy window, because the first holds the front end's fill.

After a restart every stage holds samples of the running front end, and
the count covers the refill of the correlator and of the 1,024-sample
delay (342 clocks each) and the look-back. The first metrics of that
look-back still span some samples from before the restart, which passed
the NCO at the frame's carrier offset.

The window is needed because m[n] is not a delta. The aperiodic
autocorrelations of a and b and their cross terms at the segment edges
leave sidelobes up to about 1/64 of the peak, which is the level of the
default threshold for a strong preamble. At a carrier offset of 319.5 kHz
the a correlator also answers the b segment with about a third of the
peak, because a and b share their first half and the two halves are then
59 degrees apart. Sidelobes repeat every pair, so they pass confirmation
too. Over the window the a peak wins. The window stops 38 samples short of
a pair so that the confirmation capture, which starts at P_det + 2,045, is
still ahead of the stream when the window closes. A path that passed
within 38 samples before the first crossing is therefore taken from the
look-back. This happens when the search starts inside a strong preamble,
between a path and a later echo or among the sidelobes just after a path.
Without the look-back the window would close just ahead of that path's
next pair, and a candidate of more than a quarter of the path (the echo,
or the b segment's answer at a large offset) would be confirmed instead.

Compared with taking the first crossing at once, the window delays the
confirmation by up to one pair, so acquisition is confirmed one pair later
when the first crossing comes after the a peak of its pair.

4 Pair tracking
===============

The tracked a-peak position T is kept in samples with 16 fraction bits and
is defined as the centre of the two-sample plateau of a single path less
half a sample, so that floor(T) is the earlier plateau sample. For each
pair the eight metric samples from c - 3 onward are captured, where the
centre sample c is round(T). The measured offset from c is

.. code-block:: text

   x = (m[c+1] - m[c] + 3 (m[c+2] - m[c-1])) / (2 (m[c-1] + m[c] + m[c+1] + m[c+2]))

in 1/64 sample, by a restoring division of seven steps. At confirmation c
is the acquired peak and T is set to c + x. For every later pair c is
round(T) and the next position is

.. code-block:: text

   T' = T + 2048 + drift x 2^-25 + (c + x - T) / 4

The noise floor of the metric pulls x toward zero, that is toward c.
Centred on floor(T), the loop could therefore settle a tenth of a sample
or more under a whole sample when the true position lay just over it (as
seen at -15 dB per sample), and the pair values then held only half the
plateau. Centred on round(T), the pull is toward the nearest whole sample,
and both plateau samples stay in the window.

A pair with no detected sample among the four around round(T) is not
measured, and only the prediction is applied. Three such pairs in a row
end the frame as a lost lock. tl.peak_idx and tl.peak_frac are floor(T)
and the next six fraction bits of the predicted position of the pair
being reported.

5 Carrier offset and drift
==========================

Pairs are counted from the detected pair (j = 0). Pairs 0 to 3 (the
detection, the confirmation and pair_num 1 and 2) are measured with the
NCO at 0. Each pair is measured on the mean of its correlations at
round(T) and round(T) + 1, which holds at least three quarters of the
plateau of a single path at any fractional delay. The detected pair uses its largest sample
alone. The pair values give the sums

.. code-block:: text

   Z_c  = sum of conj(h1_a) h2_a - conj(h1_b) h2_b      (step over 512 samples)
   Z_f  = sum of C_a,j conj(C_a,j-1) - C_b,j conj(C_b,j-1)   (step over 2,048)
   Z_ab = sum of (-1)^j C_b,j conj(C_a,j)               (step over 1,024)

where the b values are taken 1,024 samples after the a values. After pair
3 a CORDIC gives the three angles in 2^-16 cycle. A coarse angle beyond
18,821 (560 kHz) rejects the acquisition. Otherwise the fine step is
unwrapped to the multiple of a cycle nearest four times the coarse angle,
and the NCO word is 32 times the unwrapped step. The same step gives the
expected a-to-b rotation, and the remaining half cycle of Z_ab gives the
b sign of pair 0 (the alternation of the air interface, section 2.2).

The pair after the load (pair_num 3) flushes the correlator. From
pair_num 4 each pair measures the residual step Z_r = s (C_a,j
conj(C_a,j-1) - C_b,j conj(C_b,j-1)), where s is the product of the two
pair signs, and the word is moved by 32 times its angle divided by n,
with n = 4 for the first refinement, rising by one per pair up to 32. Each
new word is loaded into the NCO (fectl.nco_load) after the b peak of the
pair. tl.freq is the word in use.

The drift rate is

.. code-block:: text

   drift = -freq x 32 / carrier_ratio2          (2^-36 sample per sample)

taken from a table of round(2^20 / carrier_ratio2) and a split multiply,
and saturated to 24 bits. A positive drift means that the peaks arrive
later than every 2,048 samples, which is the case for a negative carrier
offset.

6 Pair signs and SFD
====================

tl.b_neg is the b sign of the pair relative to its a segment, taken from
the parity found with the first fine estimate. tl.sign_neg is the sign of
the whole pair (s_j of the SFD). It is decided when the a peak leaves the
correlator, from the sign of Re(C_a conj(R)), where C_a is the mean at
round(T) and round(T) + 1 and R is the previous pair's sign-corrected
C_a + C_b. A wrong decision also turns the reference, so it inverts the
signs that follow. Signs are valid from pair_num 4 onward,
and earlier pairs count as positive. The SFD is found on the pair whose
last eight signs agree with the pattern in at least 7 places, and
tl.sfd_idx is its peak_idx plus 1,026.

Each of those eight pairs must also keep at least half the track's level.
The magnitude of a pair is max(abs(x), abs(y)) + min(abs(x), abs(y)) / 2 of the rails
of its C_a mean, and the level starts at the magnitude of pair_num 1 and
moves by one eighth of the difference with every later pair. A real SFD
repeats the preamble's magnitude with its signs turned, while a track on
a data section sees random and weaker correlations at its peak.

7 Timeline and events
=====================

The timeline events are given in the following table.

==================  ============================================================
Event               Clock
==================  ============================================================
frame_start         at confirmation, about 1,040 samples after the acquired
                    pair's a peak. acq_evt.acquired pulses with it, and
                    pair_num, peak_idx and peak_frac describe pair 0
pair                for pair_num 1 onward, 5 clocks (14 to 16 samples) after
                    the pair's a peak reaches o_corr
est_start           with the pair of pair_num 4
sfd                 with the pair that completes the SFD, with sfd_idx.
                    acq_evt.sfd_found pulses with it
release_fe          when the front end passes rxhdr.end_idx + 1,024, or in
                    the clock after rxhdr.stop. acq_evt.released pulses
                    with it. An STS frame takes sfd_idx + 5120 N_seg - 1
                    as its end instead (below)
abort               at an SFD time-out, a rejected coarse offset, a lost lock
                    or an rx abort before the SFD
==================  ============================================================

fectl.hold_dc and fectl.hold_agc are high from the pair with est_start
until release_fe or any restart.

An STS frame (cfg.sts_mode set at tl.frame_start, air interface
specification, section 12) has no header, so the back end sends no rxhdr
for it. At its SFD the frame's end is set to sfd_idx + 5120 N_seg - 1, the
last sample of its last segment, and release_fe follows when the front end
passes that end plus 1,024 samples, as for a frame with a header. N_seg is
taken from cfg.sts_seg with the other settings at tl.frame_start. The holds
therefore stay on over the whole STS.

8 Restarts
==========

The search restarts, with the NCO word set to 0 and the refill times of
section 3, in the cases given in the following table.

=====================================================  ==========================
Case                                                   Events
=====================================================  ==========================
no SFD by pair_num N_rep + 8                           sfd_timeout, tl.abort
coarse offset beyond 560 kHz                           sfd_timeout, tl.abort
lock lost for three pairs in a row                     sfd_timeout, tl.abort
stronger sample elsewhere in the pair (see below)      sfd_timeout, tl.abort
stronger preamble on the tracked peak (see below)      sfd_timeout, tl.abort
rx_cmd.abort                                           tl.abort before the SFD
rx_cmd.restart while searching (see below)             none
release_fe                                             released
=====================================================  ==========================

Before the SFD, each pair also compares the largest detected metric
within four samples of the tracked peak with the largest detected metric
elsewhere in the pair. When both exist and the second is more than four
times the first, the frame ends at that pair. A track that has come to lie
on the sidelobes of a stronger preamble, or on a data section that a
preamble follows, is kept alive by those sidelobes until the SFD time-out
otherwise, and the stronger frame is lost. A single path's own sidelobes,
an echo and the b segment's answer at the largest offset all stay under
that factor.

A preamble whose a peak arrives within four samples of the tracked peak
shows nothing stronger elsewhere, and the track would run on into it with
the old pair count until the SFD time-out. The detection stream therefore
also marks every sample whose metric is over 4 times (high) and over 32
times (big) the detection threshold. The frame ends at a pair whose own
peak is big when the own peak of the pair before, or the detection at
confirmation, was not high. A tracked path does not change by that much
from one pair to the next, and because the threshold follows the received
energy, an AGC step changes both sides alike. A track on a data section
sits near the threshold, while a preamble at the same power gives about 64
times the threshold.

A detection that is not confirmed returns to the search without a
restart. Clearing rx_cmd.arm stops a search but not a frame in progress.
An acquisition confirmed in the clock of rx_cmd.restart wins, as the
interface specification, section 5.4, requires. The frame's N_rep (for the
SFD time-out) and carrier ratio (for the drift rate) are taken from i_cfg
in the clock of tl.frame_start, like the other receive units, so a commit
applied in the clock before gives the frame the new bank throughout.

9 Limits
========

An SFD whose first pair comes before pair_num 4 is not found, and the
frame ends with an SFD time-out. This happens only when acquisition is
confirmed on pair N_rep - 4 or later.

The refinement averages pair steps with decreasing gain, which is less
precise than a straight-line fit of the pair phases. At -15 dB per sample
the offset at the SFD was within 1.8 kHz of the channel's in the 27
frames at that level of make test-sim TESTS=unit_acq.

A preamble that arrives on the tracked peak ends the track only when its
own peak exceeds 32 times the detection threshold, which at the default
threshold takes about 0 dB per sample or more. A weaker one is tracked on
with the old pair count and is lost at the SFD time-out. The same holds when
the track's previous own peak was already over 4 times the threshold.

At the largest carrier offset the search can confirm on the a
correlator's answer to the b segment, one segment after the a peak. In
one frame of the timestamp target at offsets of +20 and -20 ppm and -15 dB
per sample (seed 4010, frame 5), the detection metric of the tracked
answer was 0.6 to 0.8 of the a peak's over pairs 1 to 3, noise included.
The track loaded an offset about 730 kHz from the true one, under which
the a peak fell below the threshold, and it found the SFD half a pair late
(header invalid, timestamp 1,028 ns late). The frame fails the same way
with the acquisition RTL of ef80fc3. The SFD level check of section 6 came
later and was not run on that frame. A rule that ends the frame when the
sample one segment ahead is over twice the own peak was tried on it, did
not end the track and was not kept. No fix is in the design.
Four frames of the same runs that carried SHORT_EST were not analysed.

On a data section the SFD search is more exposed than on noise. Every
pair of a track from pair_num 11 on gives it a new window of eight signs,
and a track that keeps detections at its peak lasts up to the SFD
time-out. The noise figures of section 10 therefore do not hold on data.
The top-level test top_rx_hdr_gap_low plays a 500-octet rate-0 frame with
a wrong HCS at a detection threshold of 768 (three times the noise mean).
Before the level check of section 6 it found 5 false SFDs in 77 tracks on
the data section, each giving a trailer-only packet. With the check it
found none in the 80 tracks of one run (seed 1). In the pair record of
section 10, seeds 1 to 10 gave 6 false SFDs in 888 tracks on data, about
one in 150.

The level test can also refuse a real SFD. At -15 dB per sample noise
takes an SFD pair under half the track's level now and then, and the
frame then ends at the SFD time-out. This lost frame 1 of make
target-ts-offset seed 4008 at 0, 0 ppm on commits 82e2a46 and 8d8f56f,
whose fifth SFD pair measured 0.48 of the level with all eight signs
right. The test acq_weak_sfd_pair replays that frame and is a known issue.

A rule that counts a weak pair as a wrong sign, so that seven of the eight
pairs must carry the pattern's sign and half the level, delivers the frame
(commit 101d9a3, since reverted). On commit d370b57, which held it, make
target-ts-offset delivered all 300 frames and passed at every offset pair,
and make target-ts and target-ts-multipath gave the figures of 8d8f56f,
with the same two SHORT_EST runs of target-ts-multipath.
Applied to the pair record, it found every SFD that the present rule
found, and 8 false SFDs on data instead of 6. A rerun of
top_rx_hdr_gap_low with seeds 1 to 10 on that rule, recorded in the same
way, gave 7, and top_rx_hdr_gap (seeds 1 to 3) gave none under either
rule.

A bound of twice the level as a second way for a pair to fail would have
removed 4 of those 8 false SFDs. In 24 of the 900 timestamp tracks of the
record a pair exceeded 1.8 times the level, at pair_num 2 to 5 before the
level had settled in all but one (pair_num 8), so a late acquisition could
lose its SFD to such a bound. Neither rule is in the design.

At -15 dB per sample the confirmation can miss the detected path's next
a peak, and the search then confirms two pairs later. With 16 preamble
pairs and N_cir 8 the estimate is then cut short by the SFD. This was seen
in frame 5 of target-ts-multipath seed 2012 (RTL 5ede85d), with the
detection on the right peak and no restart.

The look-back keeps the largest detected sample since it was last
replaced. When that sample is 13 clocks old, the next detected sample
replaces it even if smaller, so a smaller path just after the held one
can be passed over.

10 Verification
===============

The acquisition testbench (dv/unit/acq) runs the front end and
acquisition together on a channel model with a linearly interpolated
fractional delay, a carrier offset, a matching sampling offset and
Gaussian noise at -15 dB per sample. Expected values come from the
testbench's own Golay recursion, a direct 512-tap correlation of the
front-end samples, and the inserted delay, offset and frame layout. The
tests are listed in dv/tests/unit_acq.yaml and run with make test-sim
TESTS=unit_acq. They are given in the following table.

=========================  ============================================================
Test                       Checks
=========================  ============================================================
acq_basic                  C_a and C_b of 2,400 samples equal to the direct correlation,
                           then the frame checks below with no offset
acq_cfo_pos                frame checks at +319.5 kHz, carrier ratio 8
acq_cfo_neg                frame checks at -319.5 kHz
acq_missed                 pair 1 missing, so pair 0 is not confirmed. One acquisition,
                           first tracked pair k = 4 or later
acq_early_sfd              armed nine pairs late, SFD inside the channel estimate, header
                           ended by rxhdr.stop
acq_noise                  noise at a threshold of three times the noise mean until
                           three false alarms or 300 pairs, with at least one false
                           alarm, every false alarm ended and no SFD, then a frame
acq_abort                  abort in mid-preamble, tl.abort, holds released, o_corr.valid
                           low for 339 to 345 clocks, then a frame
acq_late_arm               twelve frames at +319.5 kHz, -3 dB per sample, with an echo
                           at -3 dB 20 samples after the first path, the search started
                           0 to 66 samples after the a peak of pair 2. Frame checks on
                           the first path, first tracked pair k = 4 or 5
acq_fraction_edge          frame checks over 64 pairs at fractional delays of 0 to 3
                           and 60 to 63 sixty-fourths
acq_data                   header and payload of a rate-5 frame from the reference model
                           alone at 15 dB per sample. Every false alarm ended within 10
                           pairs, no SFD
acq_capture                a frame 20 dB stronger starts while a frame at -15 dB is
                           tracked, with its sidelobe at +494 samples on the tracked
                           peak. The weak track ends within four pairs, frame checks on
                           the strong frame
acq_capture_aligned        as acq_capture with the strong frame's a peak 0 (seeds 1 and
                           2) and 3 (seed 1) samples from the tracked peak. The weak
                           track ends within four pairs of the strong frame, whose SFD
                           is found with est_start on pair_num 4
acq_hdr_gap                a recorded rate-0 frame at 15 dB per sample and 150 kHz,
                           payload 1, 4, 7, 10, 13 and 40 octets (2 to 6 and 15
                           blocks), rxhdr.stop up to one block after the header
                           section, then a frame 300, 682, 1,365 and 2,730 clocks after
                           its last sample. The restart on the stop, every track
                           ended, no track off the second frame's path for more than
                           four of its pairs, and the second frame's SFD within 0.75
                           sample
acq_sfd_level              SFD pairs at 0.4 of the preamble's amplitude refused, the
                           frame ended at the SFD time-out, then SFD pairs at 0.7
                           accepted with the frame checks, at -3 dB per sample
acq_basic_randinit         acq_basic from a random initial state of mub_acq
acq_sts                    STS frames of 1, 2 and 4 segments with the frame checks,
                           release_fe within three clocks of the front end passing
                           sfd_idx + 5120 N_seg + 1,023 with no rxhdr, then a frame
                           with a header released on rxhdr.end_idx
acq_x_start                from unknown state, with the front end's output unknown
                           up to clock 7: the control state, events, timeline
                           strobes and front-end controls known in every clock,
                           o_corr only valid with known correlations, the metric
                           known wherever the look-back or the search reads it, the
                           look-back opened two clocks after the metric is first
                           known and the openings of section 3, no candidate before
                           the frame, then the frame checks
acq_quiet_start            from a random state of mub_acq, with random front-end
                           output up to clock 7 and then a silent input, whose zero
                           threshold detects any metric left from the power-up
                           contents: no candidate or event up to clock 1,100 and the
                           openings of section 3, then the frame checks on noise
acq_abort_after_acq        rx_cmd.arm low in the clock of acq_evt.acquired and
                           rx_cmd.abort in the next, with arm low and with arm
                           rising in the abort clock: one tl.abort, no pair or
                           time-out, the openings of section 3 after the restart,
                           the same preamble acquired again with the frame checks
acq_grow_close             a single pair at -9 dB per sample opens the window, and
                           a preamble at +9 dB per sample, 0.81 sample past the
                           grid, follows with its first a peak swept over 19
                           offsets around the first clock after the close, as
                           found with the single pair alone. Wherever a
                           detected sample over four times the candidate falls in
                           that clock, it is the candidate in the next clock, lies
                           on the strong a peak, and the first tracked pair is k = 2.
                           At least one offset must do so
acq_grow_failed            as acq_grow_close, with the sweep around the clock in
                           which the single pair's confirmation fails
acq_open_failed            as acq_grow_failed with the preamble at -7.4 dB per
                           sample, under four times the candidate. A detected
                           sample in the clock of the failed confirmation is the
                           candidate in the next clock, or the look-back's larger
                           sample is, and the first tracked pair is k = 2. At
                           least one offset must put the a peak in that clock
acq_weak_sfd_pair          the recorded front-end output of a frame at -15 dB per
                           sample with one weak SFD pair (below). The frame checks
                           against the float receiver's references except the
                           release, one acquisition and no time-out, and at least one
                           weak pair among the eight SFD pairs. Known issue (section 9)
=========================  ============================================================

The frame checks are: every tracked peak within one sample of the
inserted one, every valid pair sign and b sign, every pair reported
before o_corr.idx passes its peak plus 120, est_start on pair_num 4, the
holds, sfd_idx plus the peak fraction within 0.75 sample of the SFD
reference, the carrier offset within 7,987.2 Hz (1 ppm of the carrier)
and the drift rate to match, and release_fe within three clocks of the
front end passing the header end plus 1,024.

The noise test is statistical. In 400 runs of acq_noise with seeds 1 to
400 in the coverage simulator, with the look-back in place, the first false
alarm came after 18 pairs on average and its time was spread as an
exponential of 0.055 per pair. A run without a false alarm in 300 pairs
therefore has a probability of about 7e-8, or 9e-7 at the 99.9 % lower
bound of that rate. A false SFD needs a false track to reach pair_num 9,
where six random signs must match the pattern (probability 1/64). Of the
1,200 false tracks in those runs, 6 lasted 9 pairs or more and none gave
an SFD, so a false SFD has a probability of the order of 1e-4 per false
alarm and 3e-4 per run.

In acq_hdr_gap (seeds 1 and 2, 48 cases) the search restarted at every
header stop. 28 tracks were confirmed on the payload or on the first
samples of the second frame, every one ended, and none lasted more than
four pairs into the second frame. The second frame was tracked from
preamble pair 2 in 33 cases and from pairs 3 to 6 in the others. With 16
preamble pairs and N_cir 8, a track from pair 5 or later gives a short
estimate. Before the comparison of own peaks between pairs,
acq_capture_aligned (seed 1) kept the weak track on the strong frame with
the weak frame's pair count until the SFD time-out, and the strong
frame's SFD was not found.

A replay test drives acquisition with a recorded front-end output in
place of the front end's, at the front end's own sample indices, which
start at 0 after reset as in the recording device. The case of
acq_weak_sfd_pair in dv/tests/cases/acq_weak_sfd_pair is frame 1 of make
target-ts-offset seed 4008 at 0, 0 ppm, recorded by a tb_targets run of
that seed on tb_targets_fe.f and cut two pairs after the SFD.
dv/unit/acq/fe_case.py writes the case from the record. The
floating-point receiver of dv/model acquires the frame from the same
samples and gives the references: the start of the first preamble pair
(214.703 samples, refined with the four-sample centroid of section 4) and
the SFD on pair 16. It also decodes the PHY header with a good HCS. The
replay reproduced the recording device's track pair for pair, with the
same peaks and carrier words. The fifth SFD pair (frame pair 20, pair_num 19) measured
0.48 of the track's level, and the float receiver saw the same pair at
0.49 of the mean pair magnitude. The SFD was refused and the frame ended
at the SFD time-out. With the rule of commit 101d9a3 (section 9) the test
passed: every tracked peak lay within 0.08 sample of the references, and
sfd_idx with its fraction was 49,366.625 against 49,366.703.

The pair record used in section 9 was made outside the make targets. The run
lists of target-ts, target-ts-multipath and target-ts-offset (900 frames
at -15 dB per sample) and top_rx_hdr_gap_low with seeds 1 to 10 were run
on commit b4842a3, whose acquisition unit is that of 8d8f56f, with a
monitor bound into the testbench that recorded the sign, level test,
magnitude and level of every tracked pair. In the SFD windows of the 900
frames the pair magnitude was 1.01 times the track's level on average,
with a standard deviation of 0.15. The lowest was 0.48 (the frame above)
and the next 0.53, and no SFD pair had a wrong sign. A false SFD on data
was told from a real one by the track's level, which was under 2,000 on
data and over 20,000 on the frames at 15 dB per sample.

Before the comparison with the rest of the pair, acq_capture (seed 1)
kept the weak track on the strong frame's sidelobe until the SFD time-out.
Before the look-back, acq_late_arm acquired on the echo when the search
started 18 or 24 samples after the a peak (seed 1). Before pairs were
measured from round(T), acq_basic seed 3 failed in the coverage simulator
on a wrong pair sign after T had settled under a whole sample.
