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
following table. The BER rows give the Eb/N0 that the RTL needs at a BER
of 1e-3 beyond the floating-point receiver's, both decoding the same
frames (section 4).

===========================  =======  ========  ===================  ======  ===
Target                       Limit    Measured  Make target          Frames  Met
===========================  =======  ========  ===================  ======  ===
Timestamp RMS, one path      100 ps   46.3 ps   target-ts            300     yes
Timestamp p95, multipath     300 ps   210.5 ps  target-ts-multipath  300     yes
BER 1e-3, QPSK, RTL loss     0.5 dB   0.00 dB   target-ber           288     yes
BER 1e-3, 16-QAM, RTL loss   0.5 dB   0.11 dB   target-ber           288     yes
===========================  =======  ========  ===================  ======  ===

The timestamp figures were measured on 2026-12-20 from 19:03 to 19:18 UTC
on commit 5ede85d, which holds the final first-path RTL. On that commit
make target-ts-multipath reports failed runs, because three of its frames
carry a SHORT_EST flag (section 3.2). The BER figures were
measured from 11:20 to 12:21 UTC on the working tree at commit 90adc78
with the estimate readout added (section 4). The machine was shared with
other runs, so the wall-clock times are long.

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

The results are given in the following table. All 300 frames were
delivered with a valid timestamp. The runs were made 2 in parallel.

==========  ==========  ==========
Mean        RMS         p95
==========  ==========  ==========
-1.7 ps     46.3 ps     93.9 ps
==========  ==========  ==========

The error is mostly noise. Its mean at fixed clock offsets is given in
section 3.3.

3.2 First path 6 dB below and 10 ns ahead of the strongest
-----------------------------------------------------------

The conditions of target-ts-multipath are those of section 3.1, except
that the channel has a first path and, 10 ns later, a path 6 dB stronger,
each with a random phase and together of unit power. The -15 dB per-sample
SNR refers to the total received power. The 300 frames are 30 runs of 10
(seeds 2001 to 2030), scored with ts_score.py --check p95 --frames 300,
and were run one at a time. The results are given in the following table.

==========  ==========  ==========  ==================
Mean        RMS         p95         Largest error
==========  ==========  ==========  ==================
-2.0 ps     99.9 ps     210.5 ps    354.7 ps
==========  ==========  ==========  ==================

Every frame was timed on its first path. In three runs (seeds 2012, 2019
and 2021, B at -8 to -17 ppm) one frame each carried a SHORT_EST flag, an
SFD found early, which the testbench counts as an error, so the make
target reports failed runs. These frames still had a valid timestamp and
are scored. The flag comes from the estimate, which the first-path unit
does not drive, and the same seeds ran without it on commit 69a2849
(mean +2.0 ps, RMS 95.5 ps, p95 185.5 ps, largest error 354.7 ps). The first-path search passes two
adjacent bins when their sum exceeds 2.25 times the threshold (first-path
unit description, section 2), which finds a first path that sits just
under the threshold in one of its two bins. Before that rule 2 of 300
frames were timed on the strongest path, 10 ns late.

3.3 Fixed clock offsets
-----------------------

make target-ts-offset sends 100 frames at each of three fixed pairs of
clock offsets, with the conditions of section 3.1 otherwise. Each pair is
10 runs of 10 frames on seeds 4001 to 4010, so the pairs draw the same
channel and noise sequences. Each pair is scored alone with ts_score.py
--check rms --frames 100, which also prints the standard error of the
mean. The results are given in the following table, first on commit
69a2849 (the first-path unit before the changes below) and then on commit
5ede85d. The runs were made 2 in parallel.

============  =======  =================  ========  ========  ===========================
A, B (ppm)    Commit   Mean (standard     RMS       p95       Runs failed
                       error)
============  =======  =================  ========  ========  ===========================
-20, +20      69a2849  -20.3 (6.0) ps     63.3 ps   127.4 ps  none
0, 0          69a2849  +3.5 (4.5) ps      45.1 ps   80.9 ps   none
+20, -20      69a2849  +10,296 ps         102.8 ns  122.1 ps  seed 4004, SHORT_EST
-20, +20      5ede85d  +6.9 (4.9) ps      49.1 ps   102.5 ps  none
0, 0          5ede85d  +4.9 (4.1) ps      40.6 ps   74.1 ps   none
+20, -20      5ede85d  -2.9 (5.2) ps      51.6 ps   96.8 ps   seeds 4005 and 4007,
                                                              SHORT_EST
============  =======  =================  ========  ========  ===========================

On 69a2849 one frame at +20, -20 ppm (seed 4010, frame 5) was timed about
half a pair late, because acquisition had confirmed the a correlator's
answer to the b segment (acquisition unit description, section 9). Without
it the other 99 frames gave +11.7 (5.8) ps, an RMS of 59.0 ps and a p95 of
122.1 ps. The frame was timed correctly on 5ede85d. The target fails on
both commits because of the SHORT_EST runs, and their frames are scored.

On 69a2849 the mean moved by 32 ps between the outer pairs (without the
late frame), against a standard error of the difference of about 8 ps. Two causes were found.
The timestamp applied the drift from the mean correlation peak of the
estimate, while the path is seen at the mean time of each segment's
chips, a fixed 511 samples of B's clock earlier. That put the timestamp
511 d samples early at a clock offset d of B against A, -20 ps at
+40 ppm. The path also moves by about 0.65 sample during the 8-pair
estimate at 40 ppm, and in most frames the estimate unit steps a bin
before the last group. The bias table, made for a path that stays put,
reads this uneven spread with a mean error of about 10 ps in the
direction of the drift and an error that depends on the sample fraction.
Commit 5ede85d takes the drift from the mean chip time and adds a
correction from a second table generated from the same pulse model
(first-path unit description, section 3). The run on commit 4ad33c8 with
the first-path files of 5ede85d isolates that change, because it gave the
same 100 frames at 0, 0 ppm as 69a2849. Its means were -0.5 (4.9),
+3.5 (4.5) and -1.1 (5.3) ps (99 frames, without the late frame above),
with RMS errors of 48.8, 45.1 and 52.5 ps. The RMS at the outer pairs
stays 4 to 11 ps over that at 0 ppm in these runs.

4 Bit error rate
================

4.1 Method
----------

The RTL and the floating-point receiver decode the same frames. For every
frame the testbench records the ADC samples that device B receives, with
their device time, in frame_<n>.adc of the run's folder, and the frame's
RTL bit errors, noise variance and amplifier gain in frames.csv, with the
payload in payload.hex. The float receiver (dv/scripts/ber_float.py) then
decodes exactly those samples, so both receivers see the same taps,
delay, noise, amplifier gain and ADC rounding. The records of a full run
take about 2.1 GB in the build folder. The conditions of target-ber are
given in the following table.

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
section 4.4.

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
                  pairs, refined by a straight-line fit of the phases,
                  removed from the samples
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
testbench. It knows N_rep, as the RTL does from its active bank. Unlike
the RTL it works offline: the pair timing comes from every pair of the
record and the carrier offset also from the SFD pairs, where the RTL
acquires on the first pairs and refines as they arrive. Its loop gains are
its own choice. The 0.5 dB therefore holds the RTL's word lengths, its
acquisition schedule and its loop settings together against these
choices. The second decode of section 4.1 uses the testbench's noise
variance and amplifier gain only to size the added noise.

4.3 Results
-----------

The run (make target-ber) took 60 min 28 s of wall-clock time on the
loaded machine, with 3 simulations and then 3 float decodes in parallel.
All 72 runs passed, and every frame of both receivers was delivered with
a good header. The amplifier gain was still from the first estimate pair
to the end of every frame. The points are given in the following table.
The last column is the float receiver on the same samples with the noise
raised by 0.5 dB.

=======  ======  ======  ========  ======  ========  ==============
Mapping  Eb/N0   RTL     RTL BER   Float   Float     Float errors,
                 errors            errors  BER       noise +0.5 dB
=======  ======  ======  ========  ======  ========  ==============
QPSK     6.5     3,647   6.33e-3   3,492   6.06e-3   5,164
QPSK     7.0     2,379   4.13e-3   2,312   4.01e-3   3,498
QPSK     7.5     1,412   2.45e-3   1,359   2.36e-3   2,281
QPSK     8.0     778     1.35e-3   781     1.36e-3   1,385
QPSK     8.5     459     7.97e-4   454     7.88e-4   768
QPSK     9.0     269     4.67e-4   264     4.58e-4   493
16-QAM   10.5    3,217   5.59e-3   3,005   5.22e-3   4,211
16-QAM   11.0    2,121   3.68e-3   1,981   3.44e-3   2,938
16-QAM   11.5    1,506   2.61e-3   1,461   2.54e-3   2,114
16-QAM   12.0    808     1.40e-3   719     1.25e-3   1,168
16-QAM   12.5    614     1.07e-3   562     9.76e-4   897
16-QAM   13.0    374     6.49e-4   330     5.73e-4   573
=======  ======  ======  ========  ======  ========  ==============

The points at a BER of 1e-3 and the outcome are given in the following
table.

=======  ========  ========  ==========  ===================  ===
Mapping  Float     RTL       RTL loss    5 to 95 % interval   Met
=======  ========  ========  ==========  ===================  ===
QPSK     8.28 dB   8.28 dB   +0.00 dB    -0.02 to +0.03 dB    yes
16-QAM   12.45 dB  12.56 dB  +0.11 dB    +0.05 to +0.19 dB    yes
=======  ========  ========  ==========  ===================  ===

Both mappings meet the target. At every point the RTL also made fewer bit
errors than the float receiver with the noise raised by 0.5 dB. The
16-QAM curves of both receivers flatten between 12 and 13 dB, so its
interpolated points depend more on the point spacing than the QPSK ones.

4.4 Short runs
--------------

The entries targets_ber_qpsk_short and targets_ber_16qam_short of
dv/tests/targets.yaml run in make test. Each sends 3 frames of 1,500
octets, QPSK at 7.5 dB and 16-QAM at 11.5 dB, near a BER of 2e-3. The
testbench then runs the float receiver on the recorded frames (plusarg
float_check) and fails when the RTL's bit errors exceed those of the float
receiver with the noise raised by 0.5 dB, or when the latter are fewer
than 20. On the RTL of 11:18 both passed, with 86 RTL errors against 133
(QPSK) and 84 against 133 (16-QAM).

5 Known issues
==============

The following are open for the measured targets.

* make target-ts-offset and make target-ts-multipath report failed runs
  on commit 5ede85d, because frames at up to 40 ppm between the devices
  carry a SHORT_EST flag from the estimate (sections 3.2 and 3.3). The
  timestamps of these frames are valid and scored.
* The first-path spread correction covers a spread of up to 1.5 samples
  with at most one bin step in the estimate (first-path unit
  description, section 5). Frames with more steps, such as N_cir 64 at
  40 ppm, keep a bias that depends on the sample fraction.
* The 16-QAM BER curves of both receivers flatten between 12 and 13 dB, so
  the 16-QAM crossing depends on the point spacing (section 4.3).
* The full runs of the targets are not part of CI. Their short versions
  in dv/tests/targets.yaml apply the same limits to four frames each (the
  timestamp runs) or three frames each (the BER runs) and run in make
  test.
