================================
Mirabilite-UWB measured results
================================

1 Measurement setup
===================

The timestamp and bit-error-rate targets are measured in the testbench
tb_targets (dv/tb/tb_targets.sv, file list dv/tb/tb_targets.f). It holds
two instances of mub_top with their own clocks and uses the models of the
top-level testbench: the APB4 master, the stream source and sink, the DAC
monitor, the channel model, the gain amplifier and the ADC. Device A sends
a frame built by the reference model and device B receives it. Device B is
reset and configured before every frame (N_rep 16, N_cir 8, single receive
mode, a random antenna port and random antenna delays), armed with
RX_START and followed at once by A's TX_START, so every frame starts from
the same receiver state. A run of ten frames without the reset gave the
same behaviour (ten frames delivered, 60.4 ps RMS).

The analog path of the channel model is the DAC's hold followed by a
Gaussian low-pass filter with its -3 dB point at 250 MHz. It leaves the
received signal power about 1.5 dB below the DAC power. Both SNR figures
are therefore taken against the noiseless received power, which the
testbench computes for every frame from the frame's samples, the drawn
taps and the filter:

* the per-sample SNR is the received preamble power per sample over the
  complex noise variance per sample;
* Eb/N0 is the received payload-section power per sample, times 4,096
  samples per CCDM block, over the payload bits per block, against the
  complex noise variance per sample. Pilot and CCDM overhead is therefore
  inside Eb.

The true time of a frame follows the interface specification, section 1.
It is the instant at which the DAC starts to hold the first sample of the
header section (the SFD reference), plus the first path's delay,
expressed in B's device time from B's clock, less the antenna delay of
B's port. The timestamp error is the trailer's RX timestamp less this
time. The make targets also print a score against the centre of the held
sample, half a sample (500.8 ps) later, which decides nothing.

The timestamp runs of section 3 were made with the sidelobe check of the
channel estimate (test plan, section 6), which tb_targets applies to every
single-path frame without a flag.

2 Summary
=========

The targets of the requirements and the measured figures are given in the
following table, each on the commit named in its row and on an earlier
commit. The present RTL is that of commit fcbba00 (rtl/ tree 9fee9b2, the
tree of commit 5524570). It differs from the RTL of commit 97aa6cc in
three units. The acquisition search acts on a detected sample in the clock
after its candidate window closes and in the clock of a failed
confirmation (acquisition unit description, section 3). The channel
estimate gives the spread of its noise bins, and the first-path threshold
floor of a 64th of the peak is replaced by a floor graded on that spread
(first-path unit description, section 2.1). Every target of the table was
run on fcbba00, and so were make target-sts and target-aoa. The BER rows
give the Eb/N0 that the RTL needs at a BER of 1e-3 beyond the
floating-point receiver's, both decoding the same frames (section 4). The
row at fixed clock offsets gives the largest of the three pairs' RMS
errors (section 3.3).

===========================  =======  ==========  =======  ==========  =======  ===================  ======  ===
Target                       Limit    Measured    Commit   Earlier     Earlier  Make target          Frames  Met
                                                                       commit
===========================  =======  ==========  =======  ==========  =======  ===================  ======  ===
Timestamp RMS, one path      100 ps   47.1 ps     fcbba00  47.1 ps     97aa6cc  target-ts            300     yes
Timestamp p95, multipath     300 ps   206.0 ps    fcbba00  206.0 ps    97aa6cc  target-ts-multipath  300     yes
Timestamp RMS, fixed ppm     100 ps   52.1 ps     fcbba00  52.1 ps     97aa6cc  target-ts-offset     299     no
BER 1e-3, QPSK, RTL loss     0.5 dB   0.05 dB     fcbba00  0.05 dB     80cc7e8  target-ber           288     yes
BER 1e-3, 16-QAM, RTL loss   0.5 dB   0.08 dB     fcbba00  0.08 dB     80cc7e8  target-ber           288     yes
BER QPSK, A +20, B -20 ppm   0.5 dB   0.14 dB     fcbba00  0.14 dB     80cc7e8  target-ber-offset    128     yes
BER 16-QAM, A +20, B -20     0.5 dB   0.17 dB     fcbba00  0.17 dB     80cc7e8  target-ber-offset    160     yes
BER QPSK, A -20, B +20 ppm   0.5 dB   0.14 dB     fcbba00  0.14 dB     80cc7e8  target-ber-offset    128     yes
Frames after random commits  1,000    1,008 good  fcbba00  1,008 good  80cc7e8  target-reconfig      1,008   yes
===========================  =======  ==========  =======  ==========  =======  ===================  ======  ===

On fcbba00 make target-ts, target-ts-multipath and target-ts-offset gave
the true and reported times of 97aa6cc for every one of their 899
delivered frames, and the same runs failed. The run logs of fcbba00 and
those of the same targets on an export of 97aa6cc, run on the same day,
match line for line, simulation times and flags included, apart from the
folder that the three failed runs print. At -15 dB per sample the spread
of the noise bins opened the gate of the first-path floor in every search,
so no floor set the threshold (section 3.4). On 97aa6cc these targets had
given the true and reported times of 80cc7e8. make target-ts passed. make
target-ts-multipath met its limit but ends with two failed runs, because
two of its frames carry a SHORT_EST flag (seed 2006, frame 9, and seed
2021, frame 8, section 3.2). make target-ts-offset fails, because frame 1
of seed 4008 at 0, 0 ppm left no packet, so that pair is scored on 99
frames where 100 are required, although every pair's RMS error lies under
the limit (section 3.3). The three targets were run one at a time with 3
simulations in parallel (TARGET_JOBS=3).

On fcbba00 make target-ber and target-ber-offset passed, and the RTL made
the bit errors of 80cc7e8 at every one of their 25 points, so every BER
row and its interval is that of 80cc7e8 (sections 4.3 and 4.4). The float
receiver's counts were those of the earlier commits. make target-reconfig
passed with 1,008 good frames, 151 good re-arms and 211 timed commits
inside a frame, as on 80cc7e8 (section 7.2). make target-sts and
target-aoa passed and gave every figure of 80cc7e8 in sections 6 and 8.
The five targets were run again from 01:20 to 01:55 UTC on an export of
80cc7e8. Of the testbenches and scripts that they use, only tb_ctrl
differs between the two commits, and its changes act only in tests that
the reconfiguration target does not run. Every ADC record, delivered
payload, result file and run log of the five targets came out the same on
both commits, byte for byte apart from folder names. The acquisition
change of fcbba00 therefore changed no frame of these targets. Whether any
of their acquisition searches met the two cases that the change acts on
was not recorded, so they may not exercise it.

On 80cc7e8 every figure of the table came out digit for digit as on the
commit before it (16b4fbf for the timestamp and reconfiguration rows,
2f53331 for the BER rows), and so did the STS and angle-of-arrival figures
of sections 6 and 8. The RTL of 80cc7e8 adds to that of 16b4fbf the host's
count of acquisitions only while armed, RX_STOP kept to the end of its
frame, RF pins driven from flops, the first acquisition search after reset
on known samples only, the rake's slips decided at the block start and
queued in every finger, and a first-path threshold held at or above a
sixteenth of the peak. On 80cc7e8 make target-ts, target-ber,
target-ber-offset and target-reconfig passed, and make target-ts-multipath
and target-ts-offset failed on the runs that failed on 8d8f56f and
16b4fbf.

The runs on fcbba00 were made on 2026-12-22, one make target at a time,
on a machine shared with other runs. The timestamp targets ran 3
simulations in parallel and the others 2 (TARGET_JOBS=2, BER_JOBS=2,
RECONFIG_JOBS=2, AOA_JOBS=2). They are given in the following table. The
runs on 80cc7e8 are dated in sections 4 and 6 to 8.

===================  =======  ==============  =========  ===========  ==========================
Make target          Commit   UTC             Wall time  Runs passed  Runs failed
===================  =======  ==============  =========  ===========  ==========================
target-ts            fcbba00  00:16 to 00:18  1.8 min    30 of 30     none
target-ts-multipath  fcbba00  00:18 to 00:20  1.9 min    28 of 30     seeds 2006 and 2021,
                                                                      SHORT_EST
target-ts-offset     fcbba00  00:20 to 00:22  2.0 min    29 of 30     seed 4008 at 0, 0 ppm,
                                                                      no packet for frame 1
target-reconfig      fcbba00  00:36 to 00:42  5.2 min    12 of 12     none
target-sts           fcbba00  00:42 to 00:45  3.4 min    70 of 70     none
target-aoa           fcbba00  00:45 to 00:49  3.6 min    32 of 32     none
target-ber-offset    fcbba00  00:49 to 01:05  16.1 min   52 of 52     none
target-ber           fcbba00  01:05 to 01:19  14.3 min   72 of 72     none
===================  =======  ==============  =========  ===========  ==========================

make target-rate5, target-rate5-fe and target-rate5-model were run on
none of the commits 80cc7e8, 97aa6cc and fcbba00, so section 5 gives the
figures of commits 2f53331 and e2d3fb5, and the effect of the later RTL
changes on them was not measured.

The timestamp figures of 8d8f56f were measured on 2026-12-21 from 03:04 to
03:12 UTC on a clone of commit 7763009, whose rtl/ tree (09b3a35) is that
of commit 8d8f56f, the RTL with the secure-ranging unit, with 3
simulations in parallel. The four targets of sections 3 and 7 were run
again from 05:24 to 05:59 UTC on a clone of commit 16b4fbf, whose rtl/
tree is that of commit 3e29f87 with the angle-of-arrival unit, with 2
simulations in parallel. target-ts, target-ts-multipath (with the same two
SHORT_EST runs, seeds 2006 and 2021), target-ts-offset (with the same
frame lost at 0, 0 ppm) and target-reconfig (1,008 good frames, 151 good
re-arms) gave every figure of 8d8f56f again, digit for digit.

The earlier timestamp figures, given for comparison in section 3, were
measured on 2026-12-20 from 19:03 to 19:18 UTC on commit 5ede85d, which
holds the first-path RTL, and again from 19:41 to 19:54 UTC on commit
82e2a46, the RTL at the freeze. Its rtl/ tree is that of the release
commit 70d2620, and tb_targets and the timestamp targets did not change
between the two. Both runs gave the same figures, except one frame at 0,
0 ppm that was not delivered on 82e2a46 (section 3.3). On both commits
make target-ts-multipath reported failed runs, because three of its
frames carried a SHORT_EST flag.

The runs from 8d8f56f on use the seeds of the release runs, but not all
frames are the same. In a probe of seed 1001 of target-ts outside the make
targets, the testbench of 82e2a46 gave the ten timestamps of the run on
8d8f56f with the rtl/ tree of 2f53331 or of 8d8f56f in place of its own,
and other ones from the fourth frame on with its own release tree. The
rake of 2f53331 loses the header of that frame (HCS_ERR), which the
release rake decoded with a CRC error. Its packet then holds only the
trailer, the run goes on at other times, and the later frames draw other
noise. Up to commit 16b4fbf the front end, estimate and first-path units
had not changed after the release, and the acquisition unit had only
gained the release of STS frames.

The BER figures of 2f53331 were measured from 22:51 to 23:55 UTC on a
clone of commit 2f53331 (rtl tree 56aa810), whose rake takes its pilot sum
from three of the four pilots (section 5.3). On the frozen RTL of commit
70d2620 (rtl tree 5dbc5c1), from 20:00 to 20:44 UTC, they were 0.01, 0.07,
0.09, 0.10 and 0.08 dB (section 4). Four runs were repeated at 00:16 UTC
on commit 3888280, whose RTL adds the STS units to 2f53331: seeds 10001
and 10031 of target-rate5, seed 6031 of target-ber at QPSK 8.0 dB and seed
12021 of target-ber-offset at 16-QAM 12.5 dB. Each wrote the same
frames.csv, bit errors and flags included, as on 2f53331. The machine was
shared with other runs, so the wall-clock times of these earlier runs are
long.

3 Timestamp error
=================

3.1 Single path
---------------

The conditions of target-ts are given in the following table.

========================  =================================================
Condition                 Value
========================  =================================================
Frames                    300, as 30 runs of 10 (seeds 1001 to 1030)
Frame                     rate code 2, no MAC header, 4 payload octets
Preamble                  16 pairs, N_cir 8, carrier ratio 8.0
Channel                   one path, delay uniform in 20 to 30 ns, random
                          phase, redrawn every frame
Clock offsets             A and B each uniform in -20 to +20 ppm per run,
                          B's first edge uniform in 0 to 2 clocks
Noise                     -15 dB per-sample SNR
Scoring                   dv/scripts/ts_score.py --check rms --frames 300
========================  =================================================

The results are given in the following table, on the release RTL
(commits 5ede85d and 82e2a46, runs made 2 in parallel), on commit 8d8f56f
(3 in parallel, with the same figures on 16b4fbf), on commits 80cc7e8
and 97aa6cc and on the present RTL of commit fcbba00 (all 3 in parallel).
The run on 80cc7e8 was made on 2026-12-21 from 14:55 to 15:01 UTC. On
every commit
all 300 frames were delivered with a valid timestamp and every run
passed.

=========================  ==========  ==========  ==========
Commit                     Mean        RMS         p95
=========================  ==========  ==========  ==========
5ede85d, 82e2a46           -1.7 ps     46.3 ps     93.9 ps
8d8f56f                    -0.7 ps     47.1 ps     88.9 ps
80cc7e8, 97aa6cc, fcbba00  -0.7 ps     47.1 ps     88.9 ps
=========================  ==========  ==========  ==========

On 80cc7e8 the mean, RMS and p95 are those of 8d8f56f to the digit, so
no figure of target-ts moved. The timestamps of these two commits were
not compared frame by frame. On 97aa6cc every one of the 300 frames gave
the true and reported times of the RTL of 80cc7e8, and on fcbba00 those
of 97aa6cc, compared frame by frame (section 3.4).

The error is mostly noise. Its mean at fixed clock offsets is given in
section 3.3.

3.2 First path 6 dB below and 10 ns ahead of the strongest
-----------------------------------------------------------

The conditions of target-ts-multipath are those of section 3.1, except
that the channel has a first path and, 10 ns later, a path 6 dB stronger,
each with a random phase and together of unit power. The -15 dB per-sample
SNR refers to the total received power. The 300 frames are 30 runs of 10
(seeds 2001 to 2030), scored with ts_score.py --check p95 --frames 300.
They were run one at a time on the release RTL and 3 in parallel on
8d8f56f, on 80cc7e8, on 97aa6cc and on the present RTL of commit fcbba00.
The run on 80cc7e8 was made on 2026-12-21 from 15:01 to 15:05 UTC. The
results are given in the following table.

=========================  ==========  ==========  ==========  ==================
Commit                     Mean        RMS         p95         Largest error
=========================  ==========  ==========  ==========  ==================
5ede85d, 82e2a46           -2.0 ps     99.9 ps     210.5 ps    354.7 ps
8d8f56f                    +4.0 ps     102.2 ps    206.0 ps    -398.6 ps
80cc7e8, 97aa6cc, fcbba00  +4.0 ps     102.2 ps    206.0 ps    -398.6 ps
=========================  ==========  ==========  ==========  ==================

Every frame was delivered and timed on its first path, on every commit. A
frame timed on the strongest path would be about 10 ns late, and the
largest error on 8d8f56f was 398.6 ps early (seed 2018, frame 6). The RMS
error is given for comparison only, because the limit of this profile is
on the p95. On the release RTL three runs (seeds 2012, 2019 and 2021, B
at -8 to -17 ppm) had one frame each with a SHORT_EST flag, an SFD found
early, which the testbench counts as an error, so the make target
reported failed runs. On 8d8f56f two runs failed in the same way, seed
2006 (frame 9, B at -18.2 ppm) and seed 2021 (frame 8, B at -16.6 ppm).
These frames still had a valid timestamp and are scored. On 80cc7e8 the
same two runs failed in the same way (seed 2006, frame 9, and seed 2021,
frame 8, each with ERROR SHORT_EST flag from the testbench), so make
target-ts-multipath still ends with two failed runs, while its p95 of
206.0 ps meets the limit. Every figure of the table is that of 8d8f56f,
and the largest error is again that of seed 2018, frame 6. On 97aa6cc
every one of the 300 frames gave the true and reported times of the RTL
of 80cc7e8, and on fcbba00 those of 97aa6cc (section 3.4), and the same
two runs failed on the same two frames with the same flag. The change of
the acquisition search on fcbba00 left the run logs of both seeds as they
were on 97aa6cc.

The SHORT_EST flag comes from the estimate, which the first-path unit does
not drive, and the same seeds ran without it on commit 69a2849 (mean
+2.0 ps, RMS 95.5 ps, p95 185.5 ps, largest error 354.7 ps). The
first-path search passes two adjacent bins when their sum exceeds 2.25
times the threshold (first-path unit description, section 2), which finds
a first path that sits just under the threshold in one of its two bins.
Before that rule 2 of 300 frames were timed on the strongest path, 10 ns
late.

3.3 Fixed clock offsets
-----------------------

make target-ts-offset sends 100 frames at each of three fixed pairs of
clock offsets, with the conditions of section 3.1 otherwise. Each pair is
10 runs of 10 frames on seeds 4001 to 4010, so the pairs draw the same
channel and noise sequences. Each pair is scored alone with ts_score.py
--check rms --frames 100, which also prints the standard error of the
mean. The results are given in the following table, on commit 69a2849
(the first-path unit before the changes below), on commit 5ede85d, on
commit 8d8f56f, on commits 80cc7e8 and 97aa6cc and on the present RTL of
commit fcbba00. The runs were made 2 in parallel, and 3 in parallel on
8d8f56f, 80cc7e8, 97aa6cc and fcbba00. The run on 80cc7e8 was made on 2026-12-21 from 15:05
to 15:10 UTC.

============  =========================  =================  ========  ========  ===========================
A, B (ppm)    Commit                     Mean (standard     RMS       p95       Runs failed
                                         error)
============  =========================  =================  ========  ========  ===========================
-20, +20      69a2849                    -20.3 (6.0) ps     63.3 ps   127.4 ps  none
0, 0          69a2849                    +3.5 (4.5) ps      45.1 ps   80.9 ps   none
+20, -20      69a2849                    +10,296 ps         102.8 ns  122.1 ps  seed 4004, SHORT_EST
-20, +20      5ede85d                    +6.9 (4.9) ps      49.1 ps   102.5 ps  none
0, 0          5ede85d                    +4.9 (4.1) ps      40.6 ps   74.1 ps   none
+20, -20      5ede85d                    -2.9 (5.2) ps      51.6 ps   96.8 ps   seeds 4005 and 4007,
                                                                                SHORT_EST
-20, +20      8d8f56f                    +9.2 (4.5) ps      45.8 ps   87.2 ps   none
0, 0          8d8f56f                    +3.4 (4.5) ps      45.0 ps   95.2 ps   seed 4008, no packet for
                                                                                frame 1 (99 frames)
+20, -20      8d8f56f                    -1.5 (5.2) ps      52.1 ps   99.6 ps   none
-20, +20      80cc7e8, 97aa6cc, fcbba00  +9.2 (4.5) ps      45.8 ps   87.2 ps   none
0, 0          80cc7e8, 97aa6cc, fcbba00  +3.4 (4.5) ps      45.0 ps   95.2 ps   seed 4008, no packet for
                                                                                frame 1 (99 frames)
+20, -20      80cc7e8, 97aa6cc, fcbba00  -1.5 (5.2) ps      52.1 ps   99.6 ps   none
============  =========================  =================  ========  ========  ===========================

On 69a2849 one frame at +20, -20 ppm (seed 4010, frame 5) was timed about
half a pair late, because acquisition had confirmed the a correlator's
answer to the b segment (acquisition unit description, section 9). Without
it the other 99 frames gave +11.7 (5.8) ps, an RMS of 59.0 ps and a p95 of
122.1 ps. The frame was timed correctly on 5ede85d. The target fails on
both commits because of the SHORT_EST runs, and their frames are scored.

On 69a2849 the mean moved by 32 ps between the outer pairs (without the
late frame), against a standard error of the difference of about 8 ps. Two
causes were found. The timestamp applied the drift from the mean
correlation peak of the estimate, while the path is seen at the mean time
of each segment's chips, a fixed 511 samples of B's clock earlier. That
put the timestamp 511 d samples early at a clock offset d of B against A,
-20 ps at +40 ppm. The path also moves by about 0.65 sample during the
8-pair estimate at 40 ppm, and in most frames the estimate unit steps a
bin before the last group. The bias table, made for a path that stays put,
reads this uneven spread with a mean error of about 10 ps in the direction
of the drift and an error that depends on the sample fraction. Commit
5ede85d takes the drift from the mean chip time and adds a correction from
a second table generated from the same pulse model (first-path unit
description, section 3). The run on commit 4ad33c8 with the first-path
files of 5ede85d isolates that change, because it gave the same 100 frames
at 0, 0 ppm as 69a2849. Its means were -0.5 (4.9), +3.5 (4.5) and -1.1
(5.3) ps (99 frames, without the late frame above), with RMS errors of
48.8, 45.1 and 52.5 ps. The RMS at the outer pairs stays 4 to 11 ps over
that at 0 ppm in these runs.

On commit 82e2a46, the RTL at the freeze, the outer pairs gave the same
figures as on 5ede85d, with the same two SHORT_EST runs. At 0, 0 ppm one
frame (seed 4008, frame 1) was not delivered, so that pair fails on 99
frames, with a mean of +4.9 (4.1) ps, an RMS of 41.2 ps and a p95 of
80.9 ps. target-ts gave the same 300 timestamps as on 5ede85d, and
target-ts-multipath the same figures.

On commit 8d8f56f no frame carried SHORT_EST, and at 0, 0 ppm the same
frame as on 82e2a46 (seed 4008, frame 1) left no packet. B acquired its
preamble, found no SFD, counted a false alarm (RX_COUNTS 00010000) and was
back in LISTEN. make target-ts-offset therefore fails at that pair on 99
frames, while the outer pairs pass. The other figures of that pair differ
from those of 82e2a46, so its frames are not all the same (section 2). The
outer pairs' means differ by 10.7 ps, about 1.5 times the standard error
of the difference, and the RMS at the outer pairs stays within about 7 ps
of that at 0 ppm.

On 80cc7e8 every figure of the three pairs is that of 8d8f56f, and the
same frame is lost. The testbench printed ERROR frame 1: no packet from B
(state 4, RX counts 00010000) for seed 4008 at 0, 0 ppm, so make
target-ts-offset still fails on 99 frames at that pair, while the outer
pairs pass and the largest RMS error of the three is 52.1 ps. No frame
carried SHORT_EST.

On 97aa6cc every one of the 299 delivered frames gave the true and
reported times of the RTL of 80cc7e8, and on fcbba00 those of 97aa6cc
(section 3.4). On both commits the same frame left no packet with the
same state and RX counts, so make target-ts-offset still fails at
0, 0 ppm on 99 frames where 100 are required.

3.4 First-path threshold floor
------------------------------

The first-path threshold is the larger of a noise term and a floor
(first-path unit description, section 2). On fcbba00 the floor is graded
on the spread of the estimate's noise bins (section 2.1 of that
description). On 97aa6cc it was the peak magnitude over 64, and on
80cc7e8 the peak over 16. A change of the floor can change a frame's first
path only where the floor of one of the commits lies above the noise term.

On fcbba00 the three make targets were run again on a copy of the tree
outside the repository, with a print of the spread, the gate, the floor
and the noise term at every search of B's first-path unit. Its rtl/ tree
was that of fcbba00 apart from the print, and it gave the true and
reported times of fcbba00 for every frame. The results are given in the
following table, where n is the number of estimate pairs.

===================  ========  ================  =========  ==================
Make target          Searches  Spread            Gate open  Noise term over
                                                            1,152 n
===================  ========  ================  =========  ==================
target-ts            300       1,557 to 2,578    300        1.25 or more
target-ts-multipath  300       1,444 to 2,655    300        1.30 or more
target-ts-offset     300       1,454 to 2,511    300        1.24 or more
===================  ========  ================  =========  ==================

Every search had 8 estimate pairs, except the two SHORT_EST frames of
section 3.2 with 6. The gate opens at a spread of 170 at 8 pairs (spread^2
over 3,584 n), and every spread was also over 1,023, where the squarer of
the gate saturates. The floor was therefore 0 and the noise term set the
threshold in all 900 searches, the lost frame of seed 4008 included. A
shut gate would not have changed these frames either, because the noise
term lay at least 1.24 times over the highest floor step of 1,152 n. These
targets therefore do not exercise the graded floor or its gate.

The floor of 97aa6cc was compared with that of 80cc7e8 in the same way,
on a copy of the tree with the floor of 80cc7e8 and a print of both terms
at every search. Its rtl/ tree was that of 80cc7e8 apart from comments
and the print. The copy gave every figure and failed run of sections 3.1
to 3.3, and its run logs were compared with those of 97aa6cc frame by
frame. The results are given in the following table.

===================  ========  ==============  ===================  ============
Make target          Searches  Noise term      Noise term over the  Frames with
                               over the peak   floor of 80cc7e8     other times
===================  ========  ==============  ===================  ============
target-ts            300       0.170 to 0.251  2.72 or more         0 of 300
target-ts-multipath  300       0.194 to 0.273  3.11 or more         0 of 300
target-ts-offset     300       0.162 to 0.255  2.59 or more         0 of 299
===================  ========  ==============  ===================  ============

FP_FACTOR was 4.0 in every search. At -15 dB per sample the noise term was
at least 2.59 times the floor of 80cc7e8 and 10.4 times that of 97aa6cc,
so neither floor set the threshold in any of the 900 searches, the lost
frame of seed 4008 included. These targets therefore do not exercise the
lower floor. The two commits can set different thresholds only where the
noise term lies under a sixteenth of the peak, at a higher SNR than these
targets use, and no such frame was measured here.

4 Bit error rate
================

4.1 Method
----------

The RTL and the floating-point receiver decode the same frames. For every
frame the testbench records the ADC samples that device B receives, with
their device time, in frame_<n>.adc of the run's folder, and the frame's
RTL bit errors, noise variance, amplifier gain, clock offsets and carrier
ratio in frames.csv, with the payload in payload.hex (payload_<k>.hex for
runs with several vector sets). The float receiver
(dv/scripts/ber_float.py) then decodes exactly those samples, so both
receivers see the same taps, delay, noise, amplifier gain and ADC
rounding. The records of a full run take about 2.1 GB in the build folder.
The conditions of target-ber are given in the following table.

========================  =================================================
Condition                 Value
========================  =================================================
Frames                    48 per point, as 6 runs of 8 (six seeds per point
                          from 6001 to 6056 for QPSK and 7001 to 7056 for
                          16-QAM), 1,500 payload octets (12,000 bits) each,
                          no MAC header
Bits per point            576,000
Points, QPSK              6.5 to 9.0 dB Eb/N0 in steps of 0.5 dB
Points, 16-QAM            10.5 to 13.0 dB Eb/N0 in steps of 0.5 dB
Channel                   taps at 0, 3 and 8 samples, 0, -3 and -6 dB,
                          unit total power, random phases redrawn every
                          frame, first tap uniform in 20 to 30 ns, analog
                          filter of section 1
Clock offsets             none (0 ppm on both devices)
Receiver settings         N_rep 16, N_cir 8, AGC on
Scoring                   dv/scripts/ber_compare.py
========================  =================================================

A frame that is not delivered, or whose PHY header or HCS fails, counts
all its payload bits as errors, for either receiver. For each receiver the
Eb/N0 at a BER of 1e-3 is interpolated linearly in log BER between the
last point above 1e-3 and the next point. The target is met when the RTL's
point lies at most 0.5 dB above the float receiver's. The comparison
script also prints a 5 to 95 % interval of the difference from 1,000
resamplings of the frames of each point, drawn alike for both receivers,
which decides nothing.

The float receiver also decodes every frame a second time with Gaussian
noise added to the recorded samples, so that the noise at the ADC rises by
0.5 dB. The noise added follows from the frame's noise variance and B's
amplifier gain, which the testbench records. On the same frames, the RTL
meets the target at a point when its bit errors do not exceed those of
this second decode. This one-point form decides the short runs of
section 4.5.

4.2 Floating-point receiver
---------------------------

The float receiver (receive_frame in dv/model/mub_model/rx_float.py) has
the receive structure of the architecture and computes in double
precision, without the RTL's word lengths. Its steps are given in the
following table.

================  ==========================================================
Step              Float receiver
================  ==========================================================
Front end         none, because the recorded samples already carry B's
                  amplifier gain and the channel model adds no DC offset
Pair timing       peak of abs(C_a[n])^2 + abs(C_b[n + 1024])^2 summed over
                  every pair of the record, one sample per chip, taken as
                  bin 256
SFD               pair-to-pair products of C_a at the peak, matched to the
                  preamble and SFD signs
Carrier offset    pair-to-pair phase step over 12 preamble and the 8 SFD
                  pairs, unwrapped to the cycle nearest twice the a-to-b
                  step, refined by a straight-line fit of the phases and
                  removed from the samples
Sampling drift    -f / carrier ratio from the carrier offset f in cycles
                  per sample (design description, section 3.5). The record
                  is resampled onto A's sample grid by a 32-tap
                  Kaiser-windowed sinc and acquired again. A straight line
                  through the pilot loop's phase over the whole frame then
                  corrects f, and the frame is decoded once more when the
                  drift moves its end by more than 0.02 sample
Estimate          1,024 bins of C_a and sign-corrected C_b over 8 pairs,
                  the last ending one pair before the SFD
Fingers           the 16 strongest bins, one sample per chip each
Combining         maximal-ratio, with the conjugate estimate as weight
Pilot tracking    second-order loop per MCIDS block on its four pilots
                  (phase gain 0.25, frequency gain 0.01), amplitude
                  averaged with weight 1/16 after the first 16 blocks
Back end          CCDM inverse through the transpose, max-log LLRs,
                  descrambling, PHY header and HCS checked
================  ==========================================================

The float receiver takes no timing, tap or carrier value from the
testbench. It knows N_rep and the carrier ratio, as the RTL does from its
active bank. Unlike the RTL it works offline: the pair timing comes from
every pair of the record and the carrier offset also from the SFD pairs,
where the RTL acquires on the first pairs and refines as they arrive. Its
loop gains are its own choice. The 0.5 dB therefore holds the RTL's word
lengths, its acquisition schedule and its loop settings together against
these choices. The second decode of section 4.1 uses the testbench's noise
variance and amplifier gain only to size the added noise.

The pair-to-pair step alone wraps beyond half a cycle per pair, which is
about 30 ppm between the devices at a carrier ratio of 8, and the
resampling and drift steps were added for the runs at the clock-offset
limit. The model's tests (dv/model/tests/test_rx_drift.py) require the
drift found at 0 ppm to stay below 1e-7, which moves a 1,500-octet frame's
end by less than 0.03 sample, the drift at 40 ppm to be found within 1e-7
and the unwrapped carrier within 2e-5 radian per sample.

4.3 Results
-----------

The run of make target-ber on the present RTL (commit fcbba00) was made on
2026-12-22 from 01:05 to 01:19 UTC, with 2 simulations and then 2 float
decodes in parallel on a machine shared with other runs. All 72 runs
passed, and every frame of both receivers was delivered with a good
header. The amplifier gain was still from the first estimate pair to the
end of every frame. The run on commit 80cc7e8, made on 2026-12-21 from
15:45 to 16:21 UTC with 3 simulations in parallel, gave the same RTL
errors at every point. The points are given in the following table, with
the RTL errors of commit 2f53331 (rtl tree 56aa810, whose rake takes its
pilot sum from pilots 4, 8 and 12, rake unit description, section 5.1,
run from 22:51 to 23:26 UTC) and of the frozen RTL (commit 70d2620, rtl
tree 5dbc5c1, run from 20:09 to 20:41 UTC) for comparison. The float
receiver's counts were the same on the four commits at every point. The
last column is the float receiver on the same samples with the noise
raised by 0.5 dB.

=======  ======  ======  ========  ========  ========  ======  ========  ==============
Mapping  Eb/N0   RTL     RTL BER   RTL       RTL       Float   Float     Float errors,
                 errors            errors,   errors,   errors  BER       noise +0.5 dB
                                   2f53331   70d2620
=======  ======  ======  ========  ========  ========  ======  ========  ==============
QPSK     6.5     3,637   6.31e-3   3,637     3,549     3,446   5.98e-3   5,174
QPSK     7.0     2,315   4.02e-3   2,315     2,245     2,218   3.85e-3   3,313
QPSK     7.5     1,471   2.55e-3   1,471     1,416     1,385   2.40e-3   2,219
QPSK     8.0     841     1.46e-3   841       780       803     1.39e-3   1,350
QPSK     8.5     464     8.06e-4   464       448       429     7.45e-4   782
QPSK     9.0     268     4.65e-4   268       268       271     4.70e-4   490
16-QAM   10.5    3,288   5.71e-3   3,288     3,242     3,008   5.22e-3   4,175
16-QAM   11.0    2,179   3.78e-3   2,179     2,140     1,990   3.45e-3   2,974
16-QAM   11.5    1,449   2.52e-3   1,449     1,421     1,313   2.28e-3   2,011
16-QAM   12.0    843     1.46e-3   843       858       763     1.32e-3   1,277
16-QAM   12.5    685     1.19e-3   685       664       606     1.05e-3   878
16-QAM   13.0    326     5.66e-4   326       332       292     5.07e-4   503
=======  ======  ======  ========  ========  ========  ======  ========  ==============

The points at a BER of 1e-3 and the outcome are given in the following
table, with the RTL loss of commit 2f53331 for comparison.

=======  ========  ========  ==========  ===================  ==========  ===
Mapping  Float     RTL       RTL loss    5 to 95 % interval   RTL loss,   Met
                                                              2f53331
=======  ========  ========  ==========  ===================  ==========  ===
QPSK     8.26 dB   8.32 dB   +0.05 dB    +0.03 to +0.08 dB    +0.05 dB    yes
16-QAM   12.53 dB  12.62 dB  +0.08 dB    +0.06 to +0.12 dB    +0.08 dB    yes
=======  ========  ========  ==========  ===================  ==========  ===

On fcbba00 and on 80cc7e8 the RTL made exactly the bit errors of 2f53331
at all 12 points, so no figure moved. make target-ber was run again on an
export of 80cc7e8 on 2026-12-22 from 01:42 to 01:55 UTC. Its 576 ADC
records, delivered payloads, frames.csv and float.csv files and run logs
are those of fcbba00, byte for byte apart from folder names, so the two
commits received every frame alike. The bit errors of 2f53331 were
compared per point, not frame by frame. Both mappings meet the target, and
at every point the RTL also made fewer bit errors than the float receiver
with the noise raised by 0.5 dB. On the frozen RTL the losses were +0.01
dB (QPSK) and +0.07 dB (16-QAM), with intervals of -0.02 to +0.03 dB and
+0.04 to +0.10 dB. With the three-pilot sum the RTL made up to 8 % more
errors at the QPSK points and up to 3 % more at the 16-QAM points, where
two points also had fewer. The 16-QAM curves of both receivers flatten
between 12 and 12.5 dB, so its interpolated points depend more on the
point spacing than the QPSK ones. An earlier run on the working tree at
commit 90adc78, with the float receiver before its carrier unwrapping and
drift steps, gave +0.00 dB (QPSK) and +0.11 dB (16-QAM) on the same seeds.

4.4 Results at the clock-offset limit
-------------------------------------

target-ber-offset repeats the measurement with device A at +20 ppm and
device B at -20 ppm for both mappings, and with A at -20 ppm and B at
+20 ppm for QPSK. The chips then move by about 12 samples over a
1,500-octet QPSK frame and 7 over a 16-QAM frame, and the carrier offset
is 40 ppm at a carrier ratio of 8 (319.5 kHz). Its conditions differ from
those of section 4.1 as given in the following table.

========================  =================================================
Condition                 Value
========================  =================================================
Frames                    32 per point, as 4 runs of 8 (seeds 11001 to
                          11034 for QPSK and 12001 to 12044 for 16-QAM at
                          A +20 ppm, 11501 to 11534 for QPSK at A -20 ppm)
Bits per point            384,000
Points, QPSK              7.5 to 9.0 dB Eb/N0 in steps of 0.5 dB
Points, 16-QAM            11.5 to 13.5 dB Eb/N0 in steps of 0.5 dB
Clock offsets             A +20 ppm and B -20 ppm, or A -20 ppm and B
                          +20 ppm
Scoring                   dv/scripts/ber_compare.py --conditions
                          qpsk:20:-20,16qam:20:-20,qpsk:-20:20
========================  =================================================

The run of make target-ber-offset on the present RTL (commit fcbba00) was
made on 2026-12-22 from 00:49 to 01:05 UTC, with 2 simulations and then 2
float decodes in parallel on a machine shared with other runs. All 52 runs
passed, every frame of both receivers was delivered with a good header,
and the amplifier gain was still from the first estimate pair to the end
of every frame. The float receiver found the drift between the devices
within 0.1 ppm of 40 ppm on every frame. The run on commit 80cc7e8, made
on 2026-12-21 from 15:19 to 15:45 UTC with 3 simulations in parallel, gave
the same RTL errors at every point. The points are given in the following
table, with the RTL errors of commit 2f53331 (rtl tree 56aa810, run from
23:26 to 23:55 UTC) and of the frozen RTL (commit 70d2620, rtl tree
5dbc5c1, run from 20:00 to 20:44 UTC) for comparison. The float receiver's
counts were the same on the four commits at every point. The last column
is the float receiver on the same samples with the noise raised by 0.5 dB.

=======  =======  ======  ======  ========  ========  ========  ======  ========  ==============
A, B     Mapping  Eb/N0   RTL     RTL BER   RTL       RTL       Float   Float     Float errors,
(ppm)                     errors            errors,   errors,   errors  BER       noise +0.5 dB
                                            2f53331   70d2620
=======  =======  ======  ======  ========  ========  ========  ======  ========  ==============
+20,-20  QPSK     7.5     1,075   2.80e-3   1,075     1,040     966     2.52e-3   1,592
+20,-20  QPSK     8.0     635     1.65e-3   635       601       537     1.40e-3   898
+20,-20  QPSK     8.5     348     9.06e-4   348       329       294     7.66e-4   520
+20,-20  QPSK     9.0     201     5.23e-4   201       181       160     4.17e-4   319
+20,-20  16-QAM   11.5    971     2.53e-3   971       951       845     2.20e-3   1,312
+20,-20  16-QAM   12.0    639     1.66e-3   639       631       537     1.40e-3   795
+20,-20  16-QAM   12.5    373     9.71e-4   373       341       311     8.10e-4   496
+20,-20  16-QAM   13.0    279     7.27e-4   279       264       245     6.38e-4   371
+20,-20  16-QAM   13.5    131     3.41e-4   131       118       95      2.47e-4   179
-20,+20  QPSK     7.5     1,005   2.62e-3   1,005     969       892     2.32e-3   1,492
-20,+20  QPSK     8.0     565     1.47e-3   565       554       491     1.28e-3   835
-20,+20  QPSK     8.5     347     9.04e-4   347       323       304     7.92e-4   511
-20,+20  QPSK     9.0     176     4.58e-4   176       162       149     3.88e-4   282
=======  =======  ======  ======  ========  ========  ========  ======  ========  ==============

The points at a BER of 1e-3 and the outcome are given in the following
table, with the RTL loss of commit 2f53331 for comparison.

=======  =======  ========  ========  ==========  ===================  ==========  ===
A, B     Mapping  Float     RTL       RTL loss    5 to 95 % interval   RTL loss,   Met
(ppm)                                                                  2f53331
=======  =======  ========  ========  ==========  ===================  ==========  ===
+20,-20  QPSK     8.28 dB   8.42 dB   +0.14 dB    +0.10 to +0.19 dB    +0.14 dB    yes
+20,-20  16-QAM   12.31 dB  12.47 dB  +0.17 dB    +0.11 to +0.25 dB    +0.17 dB    yes
-20,+20  QPSK     8.26 dB   8.40 dB   +0.14 dB    +0.09 to +0.22 dB    +0.14 dB    yes
=======  =======  ========  ========  ==========  ===================  ==========  ===

All three rows meet the target, and at every point the RTL made fewer bit
errors than the float receiver with the noise raised by 0.5 dB. On fcbba00
and on 80cc7e8 the RTL made exactly the bit errors of 2f53331 at all 13
points, so no figure moved. make target-ber-offset was run again on an
export of 80cc7e8 on 2026-12-22 from 01:32 to 01:42 UTC. Its 416 ADC
records, delivered payloads, frames.csv and float.csv files and run logs
are those of fcbba00, byte for byte apart from folder names, so the two
commits received every frame alike. The bit errors of 2f53331 were
compared per point, not frame by frame. On the frozen RTL the losses were
+0.09, +0.10 and +0.08 dB. The three-pilot sum of 2f53331 raised the RTL's
errors at every point, by 1 to 11 %, and the losses by 0.05 to 0.07 dB.
The float receiver's crossings lie within 0.15 dB of its 0 ppm crossings
of section 4.3, so its drift tracking costs it no measurable loss. 416
frames were decoded by each receiver, 32 per point, which puts 200 to
1,000 bit errors into the points around 1e-3.

4.5 Short runs
--------------

The entries targets_ber_qpsk_short and targets_ber_16qam_short of
dv/tests/targets.yaml run in make test. Each sends 3 frames of 1,500
octets, QPSK at 7.5 dB and 16-QAM at 11.5 dB, near a BER of 2e-3. The
testbench then runs the float receiver on the recorded frames (plusarg
float_check) and fails when the RTL's bit errors exceed those of the float
receiver with the noise raised by 0.5 dB, or when the latter are fewer
than 20. On the RTL of 11:18 both passed, with 86 RTL errors against 133
(QPSK) and 84 against 133 (16-QAM).

targets_ber_offset_short applies the same rule to 3 QPSK frames at 7.5 dB
with device A at +20 ppm and device B at -20 ppm (test plan, section 7).
On the RTL of commit 82e2a46, which holds the final rake unit, all three
passed, with 84 RTL errors against 134 (QPSK), 108 against 158 (16-QAM)
and 86 against 103 (QPSK at the clock-offset limit).

5 Rate code 5 on an ideal channel
=================================

5.1 Method
----------

target-rate5 sends 1,350 frames at rate code 5 (64-QAM) as 45 runs of 30
(seeds 10001 to 10045), every frame with its own 1,500-octet payload and
no MAC header. Frame k of the run with seed s carries the payload of
gen_tx_vectors.py --seed 64 s + k. The channel is one path with a delay
uniform in 20 to 30 ns and a random phase, without noise, and both devices
run at 0 ppm. The float receiver decodes every recorded frame once
(ber_float.py --no-margin), and dv/scripts/ber_frames.py compares the two
receivers frame by frame. A frame fails when its header is lost or its
CRC-32 fails. The model row of section 5.2 is the reference model's
decode of each frame's DAC samples (model_decode of gen_tx_vectors.py),
which holds the DAC's rounding and saturation and nothing of the analog
path.

B's AGC settled at +3 dB on 1,346 frames and at +2 dB on 4. In frame 13
of seed 10001 (+3 dB) the payload reaches the ADC at 8.4 steps RMS per
rail, and 5e-4 of the payload's rail samples sit at -32 or +31.

5.2 Results
-----------

The run was made from 21:58 to 22:51 UTC on a clone of commit 2f53331, in
which the rake takes its pilot sum from pilots 4, 8 and 12 only (rake unit
description, section 5.1), with 3 simulations and then 3 float decodes in
parallel on a machine shared with other runs. The failed frames are given
in the following table, with 95 % intervals (Wilson).

==================================  ======  ==================  ==================
Receiver                            Failed  Frame error rate    95 % interval
==================================  ======  ==================  ==================
RTL                                 17      1.3e-2              0.8e-2 to 2.0e-2
Float receiver, same ADC samples    9       6.7e-3              3.5e-3 to 1.3e-2
Reference model, DAC samples        0       0                   0 to 2.8e-3
==================================  ======  ==================  ==================

Both receivers fail 9 frames and the RTL alone 8. Every failure is a CRC-32
error with one to four wrong payload bits, and no header was lost. The
float receiver's decode of every frame was the same as on the earlier
RTL, because the ADC records were.

The earlier runs are given in the following table. On commit 34f9121 (rake
unit as in aafb42c) the run took from 17:14 to 18:59 UTC, and on commit
a94797c, which holds the rake unit of the release, the RTL was run again
from 19:25 to 19:48 UTC and failed the same 19 frames.

==================================  ==========  =========  ==========  ==========
RTL                                 RTL failed  Both fail  RTL alone   Float alone
==================================  ==========  =========  ==========  ==========
34f9121 and a94797c                 19          8          11          1
2f53331                             17          9          8           0
==================================  ==========  =========  ==========  ==========

Of the 11 frames that only the earlier RTL failed, the RTL of 2f53331
decodes 5 and still fails 6. It also fails two frames that the earlier RTL
decoded (frame 23 of seed 10029 and frame 29 of seed 10031) and frame 24
of seed 10010, which the float receiver fails as well.

5.3 Cause of the RTL's extra failures
-------------------------------------

The RTL errs where the converters have already brought a symbol near a
decision boundary, with a larger error of its own than the float
receiver's. In 7 of the 8 frames that only the RTL of 2f53331 fails, its
wrong bit is the payload bit with the smallest float soft value of the
frame, and all 17 of its failures lie among the 636 frames whose smallest
float soft value, relative to the frame's median, is lowest (17 of 19 and
all 19 on the earlier RTL). Two causes were found.

The first was the amplitude reference sym.amp, 1.2 % low against the
64-QAM symbols (mean block scale 0.988 over 84 blocks of frames 13 and 19
of seed 10001), which moved the decision thresholds inward by 0.5 to 1.5
constellation units (levels 20, 59, 99 and 138). The front end's DC
estimate learns the preamble's own mean, 1/32 of its amplitude, and holds
it to the end of the frame. The offset it leaves in every payload sample
despreads onto code position 0 alone, which is pilot 0, so that pilot's
gain was 0.950 of the data gain and the four-pilot sum 0.988. The float
receiver works on the raw ADC samples and sees no such offset. Commit
2f53331 takes the rake's pilot sum from the other three pilots, whose code
columns cancel a constant offset (rake unit description, section 5.1). It
recovered 5 of the 11 frames that only the earlier RTL failed.

The second is the front end's 8-bit output. make target-rate5-fe repeats
the runs of the 11 seeds in which the RTL alone failed frames (on either
RTL), records B's front-end output, and decodes every frame with the float
receiver from its ADC samples and from that output, both on pilots 4, 8
and 12, as the rake now does. It also computes the front end from the ADC
samples and the recorded NCO phases and DC estimates, which must give the
recorded output bit for bit, and decodes it with a 9-bit output (limit 255
at four units per ADC step) and a 10-bit output (limit 511 at eight units
per ADC step). The run was made from 22:26 to 23:41 UTC on a clone of
commit e2d3fb5 (rtl tree bd30340, which adds the STS units to 2f53331 and
keeps the rake closed for STS frames), one simulation and then one decode
at a time. Its 330 frames gave the counts of failed frames in the
following table.

=====================================  ======
Receiver and input                     Failed
=====================================  ======
RTL                                    9
Float receiver, ADC samples            2
Float receiver, front-end output       9
Float receiver, 9-bit front end        2
Float receiver, 10-bit front end       1
=====================================  ======

The float receiver fails from the front-end output exactly the 9 frames
that the RTL fails, 7 of which it decodes from the ADC samples. The 9-bit
and the 10-bit front ends decode all 7, and neither fails a frame that
the ADC samples do not. The RTL failed the same frames in these runs as in
target-rate5 on 2f53331. On pilots 4, 8 and 12 the float receiver also
fails frame 29 of seed 10031 from the ADC samples, which it decodes with
all four pilots (section 5.2). The front end's output therefore accounts
for the whole of the RTL's excess in these runs. The last 20 or so ADC
samples of each record, after the next frame's reset, have no front-end
sample and were taken as zero (6,699 in all).

The rake adds little of its own. In a probe of seed 10001 outside the
make targets, on the earlier RTL, the rake's symbols differed from the
float receiver's decode of the front-end output by 0.007 DAC steps rms per
rail after each block's gain and phase, and that decode differed from the
float receiver's decode of the ADC samples by 0.022 to 0.027 (frames 0, 1,
13 and 19). The float receiver with the rake's loop gains and amplitude
smoothing in place of its own failed the same frames as before on the 20
frames that either receiver failed. The front end's word is fixed by the
design description (section 3.4), and the change that would remove this
share is given in the front-end unit description, section 7.

5.4 Converter floor
-------------------

The float receiver's failures come from the converters. The reference
model decodes every frame of the run from its DAC samples, so most of the
floor arises after the DAC: in the 6-bit ADC's rounding and clipping at
the amplifier gain that the AGC sets on the preamble, and in the analog
path's inter-chip interference. dv/scripts/dac_floor.py (make
target-rate5-model) gives the frame error rate of random 1,500-octet
frames from the DAC alone, for several transmit scales G_1 in place of the
specified 40 (air interface specification, section 7.3), with an ideal
receiver that inverts the codeset exactly. Its results (20,000 frames per
scale) are given in the following table.

=====  ==================  ==================  ==================
G_1    Rounding and        Rounding only       Saturation only
       saturation
=====  ==================  ==================  ==================
32     981 (4.9e-2)        981 (4.9e-2)        0 (< 1e-4)
36     75 (3.7e-3)         75 (3.7e-3)         0 (< 1e-4)
40     11 (5.5e-4)         6 (3.0e-4)          0 (< 1e-4)
44     29 (1.4e-3)         0 (< 1e-4)          0 (< 1e-4)
48     141 (7.0e-3)        0 (< 1e-4)          2 (1e-4)
=====  ==================  ==================  ==================

The specified scale is the best of those tried for the DAC alone. Its
rate of 5.5e-4 (about one frame in 1,800) lies below the one frame in 450
that the air interface specification, section 11, gives for the DAC. With
--chain the script adds a model of the testbench's analog path (one path
at a random fractional delay and phase), the amplifier and the ADC, and a
receiver that knows the path. Because few frames fail, it also counts near
misses, frames with a rail value within a tenth of the half level spacing
of a threshold. Its results (300 frames per setting) are given in the
following table.

=====  =========  ======  ===========
G_1    Amplifier  Failed  Near misses
=====  =========  ======  ===========
36     +3 dB      8       40
40     +3 dB      1       10
40     0 dB       2       20
44     +3 dB      6       19
=====  =========  ======  ===========

At the specified scale and the testbench's +3 dB the model's chain fails 1
frame in 300, against 9 in 1,350 for the float receiver on the recorded
samples, which agree within their intervals. A scale of 36 or 44 and an
amplifier gain 3 dB lower all give more near misses (19 to 40 against 10),
so no setting that was tried removes the floor. The counts are small, and
the comparison between settings is rough. The floor is therefore kept as a
known issue at the float receiver's frame error rate of 6.7e-3
(target-rate5), with the share of the front end's 8-bit output on top of
it in the RTL (section 5.3).

6 STS check
===========

6.1 Method
----------

make target-sts runs the testbench tb_sts_targets (dv/tb/tb_sts_targets.sv,
file list dv/tb/tb_sts_targets.f) with the devices and models of section
1. Device B is reset before every frame and loaded with the session key
and with RX_V equal to the frame's counter value. It runs with
FRAME_CFG.STS_MODE set, FP_WINDOW 56 and STS_CTRL at its reset value
(STS_THRESH 16.0, STS_FLOOR 4, STS_TOL 32, STS_MIN_QUAL 32). For an honest
frame device A sends the reference model's STS frame from the same counter
value every time, and its DAC output is compared with the model sample by
sample. For the attack the frame file is played into the channel in A's
place. It holds the real STS frame behind a copy of its preamble and SFD
alone, which leads by 4 samples at the same level. The per-sample SNR is
taken against the received preamble power as in section 1, and for the
attack against the received power of the real frame's STS chips, which
equals that of an honest preamble. Clock offsets are drawn per run, up to
20 ppm either way.

The true time is that of section 1, on the first path. For the attack it
is the copy's, because the copy is the first path of the preamble. A frame
fails when its trailer carries STS_FAIL. The STS time is the RX timestamp
plus STS_DIFF, and an STS path counts as early or late when the STS time
lies more than one sample ahead of or behind the true time.

6.2 Results
-----------

The points were measured on commit 4505a55, whose correlator takes the
energy reference as the larger parity sum of the STS unit description,
section 4.1, again on commit 80cc7e8, on 2026-12-21 from 16:21 to 16:32
UTC with three simulations at a time, and on the present RTL of commit
fcbba00, on 2026-12-22 from 00:42 to 00:45 UTC with two simulations at a
time. Each point is 10 runs of 10 frames on seeds 3001 to 3610. The three
commits gave every figure of the following table, digit for digit, so
none moved. STS_DIFF is given in 1/64 sample
(15.65 ps) over the frames with an STS path, and p95 is the 95th
percentile of its magnitude. The requirements set no target for these
figures.

======  ==========  ======  =====  ======  ========  =====  =====  ===  =====  ====
Point   Channel     SNR     N_seg  Frames  STS_FAIL  Mean   RMS    p95  Early  Late
======  ==========  ======  =====  ======  ========  =====  =====  ===  =====  ====
Honest  one path    -15 dB  1      100     0         0.5    5.4    10   0      0
Honest  one path    -15 dB  4      100     0         0.0    4.1    8    0      0
Honest  first path  -15 dB  1      100     11        63.5   202.6  646  0      10
Honest  first path  -15 dB  4      100     0         0.3    7.5    15   0      0
Honest  one path    +20 dB  1      100     0         0.0    1.7    3    0      0
Attack  one path    -15 dB  1      100     100       255.5  255.6  264  0      100
Attack  one path    +20 dB  1      100     100       256.0  256.0  259  0      100
======  ==========  ======  =====  ======  ========  =====  =====  ===  =====  ====

No honest frame took an early STS path, and the STS time of every honest
frame that passed lay between 21 units ahead of and 26 units behind the
true time. Every attack frame failed, with STS_DIFF from 242 to 270
against the copy's lead of 256, so the STS path stayed on the real frame.

With one segment on the first-path profile (section 3.2) at -15 dB, 11 of
100 frames failed. In 10 of them the STS check did not take the first path
and found the strongest path 10 ns later (STS_DIFF 620 to 653). At one
segment and -15 dB the first path's lag power lies near the threshold of
16 times E (STS unit description, section 5.1, with the bound of section
5.4), and with four segments, 6 dB more, no frame of that profile failed.
In the eleventh frame (seed 3204) the STS path was 29 units and the RX
timestamp 10 units from the true time, and their difference of 39 units
passed STS_TOL. Every frame was delivered, and make target-sts reported no
failed run on any of the three commits. The measurement took about 7
minutes on 4505a55, 10.4 minutes on 80cc7e8 and 3.4 minutes on fcbba00 on
a machine shared with other runs. On 80cc7e8 and fcbba00 one of the failed
frames of that point (seed 3206, frame 0) also carried SHORT_EST, which
tb_sts_targets does not count as an error. The flags of the run on 4505a55
were not recorded here, so this frame is not compared. To compare frame by
frame, make target-sts was run again on an export of 80cc7e8 on 2026-12-22
from 01:25 to 01:28 UTC. Its 700 result lines and its run logs are those
of fcbba00, byte for byte apart from folder names.

The same points were measured before the energy reference changed, on
commits 82f29f1 and d527e7e, with the energy at lag zero. They gave the
same counts but 12 of 99 failures on the first-path profile with one
segment, and two frames at -15 dB (seeds 3204 and 3503) left no packet
because B found no SFD within N_rep + 8 pairs after acquiring the
preamble (B back in LISTEN, RX_COUNTS 00010000, IRQ_STATUS 00000084). The
channel noise is drawn for every simulated sample, so a change in the
frame's timing changes the draws of the later frames, and these two frames
had no counterpart on 4505a55.

7 Reconfiguration over ranging rounds
=====================================

7.1 Method
----------

make target-reconfig runs the reconfig test of the sequencing testbench
(dv/tb/tb_ctrl.sv, test plan, section 5) as 12 runs of 28 ranging rounds.
Each round is a poll from A, a response from B and a final from A. Before
every frame both devices commit a random bank, and the reply is
programmed from the received timestamp as a ranging device does. The
testbench checks every packet whole or flagged, the generation of every
packet against the commits applied during its frame, every delayed start
on its programmed sample and the commit rules. The conditions are given
in the following table.

========================  =================================================
Condition                 Value
========================  =================================================
Frames                    1,008, as 12 runs of 28 rounds of three frames
                          (seeds 1 to 12)
Frame                     N_rep 16 to 32 in steps of 4, N_cir even from 2
                          to N_rep - 8 (at most 16), rate code 0 to 4, MAC
                          header 0 to 16 octets, payload 0 to 40 octets
                          (0 to 12 at rate code 0)
Commit before a frame     the frame's settings with new antenna delays
                          and re-arm set, applied at once or at a time 40
                          to 1,500 clocks ahead, with equal chance
Abort                     in about 15 % of frames, at the clock that makes
                          the frame arrive 333 clocks later, at the
                          re-arm limit
Commit inside a frame     in a quarter of the other frames, a timed commit
                          due 6 to N_rep + 6 pairs after the frame arrives
Channel                   one path, delay uniform in 20 to 30 ns, 10 dB
                          per-sample SNR
Clock offsets             A +10 ppm, B -10 ppm
========================  =================================================

7.2 Results
-----------

The run on the present RTL (commit fcbba00) was made on 2026-12-22 from
00:36 to 00:42 UTC, with 2 simulations in parallel on a machine shared
with other runs, and took 314 s. All 12 runs passed. The results are
given in the following table, with those of commit 80cc7e8 (run on
2026-12-21 from 15:10 to 15:19 UTC, 551 s), of commit 8d8f56f (run from
03:12 to 03:18 UTC, 348 s, the same figures on 16b4fbf) and of the
release RTL (commit 70d2620), where the count of commits inside a frame
was not recorded.

==========================================  ===========  ===========  ===========  ===========
Figure                                      70d2620      8d8f56f      80cc7e8      fcbba00
==========================================  ===========  ===========  ===========  ===========
Frames delivered good                       1,008        1,008        1,008        1,008
Delayed starts on their programmed sample   1,008        1,008        1,008        1,008
Frames after an abort, received good        151 of 151   151 of 151   151 of 151   151 of 151
Timed commits due inside a frame            -            211          211          211
Frames that mixed generations               0            0            0            0
==========================================  ===========  ===========  ===========  ===========

On fcbba00, as on 80cc7e8 and 8d8f56f, every frame was delivered with
flags 0 and its payload intact, each frame that arrived at the re-arm
limit after an abort was received, and the testbench counted no generation
or commit-rule error. No figure moved. make target-reconfig was run again
on an export of 80cc7e8 on 2026-12-22 from 01:20 to 01:25 UTC, and its run
logs, which give the simulation time and estimate of every frame, match
those of fcbba00 line for line apart from folder names.

8 Angle of arrival
==================

8.1 Method
----------

make target-aoa runs the testbench tb_sts_targets with +test=aoa
(dv/tb/tb_sts_targets.sv) and the devices and models of section 1. The
channel into device B has the second antenna port of the test plan
(section 1.4). Port 1 lies half a wavelength from port 0, the path is a
single tap with a fresh delay of 20 to 30 ns and a fresh phase for every
frame, and each port has a fixed RF phase drawn for the run, so port 1's
offset over port 0 is uniform over the circle. Clock offsets are drawn
per run, up to 20 ppm either way. AOA_CFG keeps its reset value of 2.0.

Device B runs with FRAME_CFG.STS_MODE and AOA_MODE set, FP_WINDOW 56,
STS_CTRL at its reset value, a random antenna delay on each port and the
point's frame port. It is not reset between frames, so that its
calibration holds. Before every frame its RX_V is loaded with the frame's
counter value and committed, and it is armed with RX_START in single
mode. Device A sends the reference model's STS frame from the same
counter value every time, and its DAC output is compared with the model
sample by sample.

Each run first starts a calibration run with LOAD and LOG2N 3 and sends
frames on broadside at 20 dB per sample until STATUS.AOA_CAL_BUSY is
clear. It then sends 25 frames at angles drawn uniformly from -60 to +60
degrees at the point's SNR, which is taken against the received preamble
power as in section 1. The angle error is ANGLE in degrees less the true
angle, over the frames without AOA_INVALID. The PDoA error is PDOA less
(d / lambda) sin(theta) in degrees of phase, so it includes the error of
the calibration. A point is 4 runs of 25 frames.

8.2 Results
-----------

The points were measured on commit 3e29f87 on 2026-12-21 from 05:05 to
05:13 UTC, 7.6 minutes of wall time with two simulations at a time
(AOA_JOBS=2, where the target's default is three), on seeds 7001 to 7704.
All 32 runs passed. An earlier run on commit b2e734f, before the changes
of the STS first-path unit (6a6815a) and the host's write strobes
(123be21), from 03:48 to 04:01 UTC, wrote the same 1,088 lines of results,
byte for byte. Commit 80cc7e8 was measured on 2026-12-21 from 16:32 to
16:37 UTC, 5.0 minutes with three simulations at a time (AOA_JOBS=3). All
32 runs passed, the runs wrote 1,088 lines of results, and every figure of
the following table and the calibration runs' frame counts, COHERENCE and
MEAN errors below came out as on 3e29f87, digit for digit, so none moved.
The present RTL (commit fcbba00) was measured on 2026-12-22 from 00:45 to
00:49 UTC, 3.6 minutes with two simulations at a time (AOA_JOBS=2). All 32
runs passed, the runs wrote 1,088 lines of results, and every figure came
out as on 80cc7e8 and 3e29f87. make target-aoa was run again on an export
of 80cc7e8 on 2026-12-22 from 01:28 to 01:32 UTC, and its 1,088 lines and
run logs are those of fcbba00, byte for byte apart from folder names. The
results are given in the following table, with every error in degrees. p95
is the 95th percentile of the angle error's magnitude. The requirements
set no target for these figures.

======  =====  ====  ======  =======  =====  ====  ====  ====  =========  ========
SNR     N_seg  Port  Frames  Invalid  Mean   RMS   p95   Max   PDoA mean  PDoA RMS
======  =====  ====  ======  =======  =====  ====  ====  ====  =========  ========
-5 dB   2      0     100     0        -0.02  0.71  1.41  2.06  -0.01      1.77
-5 dB   2      1     100     0        +0.13  0.73  1.29  2.15  +0.36      1.80
-5 dB   4      0     100     0        -0.02  0.52  1.06  1.76  +0.01      1.15
-5 dB   4      1     100     0        -0.04  0.49  0.92  1.86  -0.12      1.13
-15 dB  2      0     100     0        -0.01  2.29  4.67  8.83  +0.07      5.54
-15 dB  2      1     100     0        -0.09  2.40  5.34  6.84  -0.20      5.67
-15 dB  4      0     100     0        +0.21  1.59  2.95  4.60  +0.53      3.81
-15 dB  4      1     100     0        -0.24  1.40  2.70  6.18  -0.55      3.50
======  =====  ====  ======  =======  =====  ====  ====  ====  =========  ========

Every calibration run completed on its first 8 frames with COHERENCE 255
and loaded its MEAN into AOA_CAL. MEAN lay within 0.96 degrees of the RF
offset for two segments and within 0.10 degrees for four. With two
segments the residual carrier offset adds a phase to every frame
(interface specification, section 5.12.1), so the calibration takes in
the mean of its own frames' share, and the measured frames keep the
spread around it. With four segments that phase cancels, and the angle's
RMS error is 0.58 to 0.73 times that of two segments at the same SNR,
near the 0.71 that the second segment on each port gives.

No frame gave AOA_INVALID. At -15 dB with two segments the STS check of
one segment on the first-path profile misses the first path in about one
frame in ten (section 6.2), but these runs use a single path, which the
check found in every frame.

9 Known issues
==============

The following are open for the measured targets.

* make target-ts-multipath reports two failed runs on the present RTL
  (commit fcbba00), as on 97aa6cc, 80cc7e8, 16b4fbf and 8d8f56f, because
  two of its 300 frames (seed 2006, frame 9, and seed 2021, frame 8, with
  B at -18 and -17 ppm) carry a SHORT_EST flag from the estimate (section
  3.2). The timestamps of these frames are valid and scored. On the
  release RTL three of its frames and two frames of make target-ts-offset
  at +20, -20 ppm carried the flag.
* make target-ts-offset fails on the present RTL (commit fcbba00), as on
  97aa6cc, 80cc7e8, 16b4fbf and 8d8f56f, because one frame of 100 at 0, 0
  ppm (seed 4008, frame 1) left no packet after B acquired its preamble
  and found no SFD (section 3.3). The same frame was lost on commit
  82e2a46. The RMS error of every pair is under the limit.
* The timestamp targets run at -15 dB per sample only, where the spread
  of the noise bins opens the gate of the first-path floor in every
  search, so none of them measures the graded floor (section 3.4).
* Every target run on fcbba00 gave the frames of the commit it was
  compared with (97aa6cc for the timestamp targets, 80cc7e8 for the
  others). Whether any of their acquisition searches met the cases
  changed on fcbba00 (a detected sample as the candidate window closes or
  at a failed confirmation) was not recorded (section 2).
* The first-path spread correction covers a spread of up to 1.5 samples
  with at most one bin step in the estimate (first-path unit
  description, section 5). Frames with more steps, such as N_cir 64 at
  40 ppm, keep a bias that depends on the sample fraction.
* The 16-QAM BER curves of both receivers flatten between 12 and 12.5 dB,
  so the 16-QAM crossing depends on the point spacing (section 4.3).
* The BER rows at the clock-offset limit use 32 frames per point, fewer
  than the 48 of the 0 ppm rows.
* At rate code 5 on an ideal channel the RTL fails 1.3e-2 of 1,500-octet
  frames on commit 2f53331, and the float receiver 6.7e-3 of the same
  frames (target-rate5, section 5). The RTL's amplitude bias from the
  front end's held DC estimate is removed there, and most of the rest
  comes from the front end's 8-bit output after derotation
  (target-rate5-fe, section 5.3). The float receiver's failures come from
  the converter chain, mostly the ADC, and no transmit scale or amplifier
  gain tried in the model removes them. The rate code 5 targets were not
  run on the present RTL (section 2).
* The air interface specification, section 11, gives one failed frame in
  450 for the DAC alone at rate code 5, where the model measures about one
  in 1,800 for the DAC alone and about one in 150 for the whole converter
  chain (section 5.4).
* On commits 82f29f1 and d527e7e two of 500 STS frames at -15 dB per
  sample found no SFD and left no packet, so make target-sts reported two
  failed runs. On 4505a55 every frame was delivered, with other noise
  draws (section 6.2), so the cause is not settled.
* With one STS segment at -15 dB per sample, the STS check misses a first
  path 6 dB below the strongest in about one frame in ten, and the frame
  fails (section 6.2). On commits 80cc7e8 and fcbba00 one of these frames
  also carried SHORT_EST, which tb_sts_targets does not count as an error.
* The full runs of the targets are not part of CI. Their short versions
  in dv/tests/targets.yaml apply the same limits to four frames each (the
  timestamp runs) or three frames each (the BER runs) and run in make
  test.
