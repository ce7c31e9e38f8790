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
RX_START and followed at once by A's TX_START. The reset is needed because
receive state carried from one frame to the next loses or flags later
frames (section 5), so every figure below is a figure of single frames.

The analog path of the channel model is the DAC's hold followed by a
Gaussian low-pass filter with its -3 dB point at 250 MHz. It leaves the
received signal power about 1.5 dB below the DAC power. Both SNR figures
are therefore taken against the noiseless received power, which the
testbench computes for every frame from the frame's samples, the drawn
taps and the filter:

* the per-sample SNR is the received preamble power per sample over the
  complex noise variance per sample;
* Eb/N0 follows the floating-point BER script (dv/scripts/ber_float.py):
  the received payload-section power per sample, times 4,096 samples per
  CCDM block, over the payload bits per block, against the complex noise
  variance per sample.

The true time of a frame follows the interface specification, section 1.
It is the instant at which the DAC starts to hold the first sample of the
header section (the SFD reference), plus the first path's delay,
expressed in B's device time from B's clock, less the antenna delay of
B's port. The timestamp error is the trailer's RX timestamp less this
time. The make targets also print a score against the centre of the held
sample, half a sample (500.8 ps) later, which decides nothing.

The runs were made on 2026-12-20 on a shared machine, on the working
tree at commit 217df0c, which held uncommitted changes of the acq, fp,
host, rake and rx units. The timestamp figures are from runs started at
09:06, after the first-path unit began to refer its timestamp to the
start of the held sample. The BER figures are from a run of 09:06 to
09:34. Two runs of the same seed on RTL of different times can differ
after the first changed frame.

2 Summary
=========

The targets of the requirements and the measured figures are given in the
following table. The BER rows give the RTL's BER at 0.5 dB above the float
receiver's crossing of 1e-3 (section 4).

===========================  ======  ========  ===================  ======  ===
Target                       Limit   Measured  Make target          Frames  Met
===========================  ======  ========  ===================  ======  ===
Timestamp RMS, one path      100 ps  48.4 ps   target-ts            300     yes
Timestamp p95, multipath     300 ps  188.1 ps  target-ts-multipath  300     yes
BER, QPSK, float + 0.5 dB    1e-3    3.1e-5    target-ber           112     yes
BER, 16-QAM, float + 0.5 dB  1e-3    <1.6e-5   target-ber           112     yes
===========================  ======  ========  ===================  ======  ===

The timestamp rows are from the runs made after the first-path unit's bias
table was built from the stated pulse model (section 3.3). The BER rows
compare the RTL with the floating-point receiver on the receiver's own
channel draws, not on the same channel realisations, so the comparison is
not yet the one that the architecture describes (section 4).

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
delivered with a valid timestamp. The run took 9 min 55 s of wall-clock
time with 10 runs in parallel.

==========  ==========  ==========  ====================
Mean        RMS         p95         Range
==========  ==========  ==========  ====================
+6.0 ps     144.4 ps    249.0 ps    -312.7 to +325.7 ps
==========  ==========  ==========  ====================

The RMS target of 100 ps is missed. The error is centred, so the miss is
the spread of single frames. The first run (08:21 to 08:31, before the
half-sample correction of the first-path unit) gave a mean of +522.5 ps,
an RMS of 541.5 ps and a spread of 142 ps about its mean.

3.2 First path 6 dB below and 10 ns ahead of the strongest
-----------------------------------------------------------

The conditions of target-ts-multipath are those of section 3.1, except
that the channel has a first path and, 10 ns later, a path 6 dB stronger,
each with a random phase and together of unit power. The -15 dB per-sample
SNR refers to the total received power. The 300 frames are 30 runs of 10
(seeds 2001 to 2030), scored with ts_score.py --check p95 --frames 300.
The run took 12 min 50 s with 6 runs in parallel.

The results are given in the following table.

==========  ==========  ==========
Mean        RMS         p95
==========  ==========  ==========
+74.8 ps    838.5 ps    334.3 ps
==========  ==========  ==========

The 95th-percentile target of 300 ps is missed. Two frames (seed 2014
frame 9 and seed 2017 frame 3) were timed on the strongest path, about
10 ns late, which also sets the RMS. Without them the errors lie between
-446 and +443 ps with an RMS of 166 ps. Two earlier runs before the
half-sample correction (150 frames at 08:33 and 300 frames at 08:45) gave
a p95 of 804.6 and 797.5 ps, with one and two frames on the strongest path
and one and two frames flagged SHORT_EST.

3.3 After the bias-table change
-------------------------------

The first-path unit's interpolation bias table was first computed for an
ideal band limit. It is now built from the stated pulse model of the first
path unit's description (two-sample hold through a Gaussian low-pass with
its -3 dB point at 250 MHz), which removed a sawtooth of about +-230 ps
against the arrival phase. Both timestamp targets were then run again with
4 runs in parallel on the working tree of 09:35 to 09:48 (the same
conditions and seeds as sections 3.1 and 3.2). The results are given in the
following table.

=====================  ==========  ==========  ==========  ====
Target                 Mean        RMS         p95         Met
=====================  ==========  ==========  ==========  ====
target-ts              +3.4 ps     48.4 ps     102.6 ps    yes
target-ts-multipath    +72.3 ps    825.8 ps    188.1 ps    yes
=====================  ==========  ==========  ==========  ====

In the multipath run 2 of 300 frames were still timed on the strongest
path, about 10 ns late, which sets the RMS (96.7 ps without them). The
remaining single-path error is mostly noise (about 43 ps standard
deviation) and a drift-dependent bias of about +30 to -10 ps across the
clock-offset range.

4 Bit error rate
================

The conditions of target-ber are given in the following table.

========================  =================================================
Condition                 Value
========================  =================================================
Frames                    16 per point, as 4 runs of 4, 500 payload octets
                          (4,000 bits), no MAC header
Points, QPSK              7, 8, 9, 10, 11, 11.5 and 12 dB Eb/N0
Points, 16-QAM            11, 12, 13, 14, 15, 15.5 and 16 dB Eb/N0
Channel                   taps at 0, 3 and 8 samples, 0, -3 and -6 dB,
                          unit total power, random phases redrawn every
                          frame, first tap uniform in 20 to 30 ns
Clock offsets             none (0 ppm on both devices)
Float receiver            dv/scripts/ber_float.py with its defaults (20
                          frames of 500 octets per point, known taps and
                          timing, one sample per chip per finger)
Scoring                   dv/scripts/ber_compare.py
========================  =================================================

The float receiver's channel has the same profile and Eb/N0 definition but
no analog filter, and its draws are its own. A frame whose payload is not
delivered counts all its payload bits as errors. The target is met when the
RTL's BER, interpolated in log BER at 0.5 dB above the float receiver's
crossing of 1e-3, is at most 1e-3. The run took 27 min 38 s with 8 runs in
parallel. All 224 frames were delivered with good headers and none carried
SHORT_EST.

The RTL points are given in the following table.

=======  ======  =======  ======  =========
Mapping  Eb/N0   Bits     Errors  BER
=======  ======  =======  ======  =========
QPSK     7.0     64,000   276     4.31e-03
QPSK     8.0     64,000   88      1.37e-03
QPSK     9.0     64,000   25      3.91e-04
QPSK     10.0    64,000   4       6.25e-05
QPSK     11.0    64,000   2       3.13e-05
QPSK     11.5    64,000   2       3.13e-05
QPSK     12.0    64,000   0       0
16-QAM   11.0    64,000   257     4.02e-03
16-QAM   12.0    64,000   93      1.45e-03
16-QAM   13.0    64,000   35      5.47e-04
16-QAM   14.0    64,000   6       9.38e-05
16-QAM   15.0    64,000   0       0
16-QAM   15.5    64,000   0       0
16-QAM   16.0    64,000   0       0
=======  ======  =======  ======  =========

The crossings of 1e-3 and the outcome are given in the following table.
The column "float, both samples" is ber_float.py with --chip-samples 2,
which the same make target prints for comparison only.

=======  ========  ===================  ========  ==================  ===
Mapping  Float     Float, both samples  RTL       RTL BER at float    Met
                                                  + 0.5 dB
=======  ========  ===================  ========  ==================  ===
QPSK     11.14 dB  8.09 dB              8.25 dB   3.1e-05             yes
16-QAM   15.13 dB  12.25 dB             12.38 dB  below 1.6e-05       yes
=======  ========  ===================  ========  ==================  ===

Both mappings meet the target. The RTL is about 2.8 dB better than the
float receiver with its defaults and within 0.2 dB of the float receiver
that uses both samples of each chip. The comparison with the defaults
therefore measures a difference in receiver structure rather than the
fixed-point loss. The comparison that the architecture describes, the
floating-point receiver run on the same channel realisations as the RTL,
has not been run and stays open.

Two earlier runs on the RTL of 08:33 and 08:45 gave the same curves within
their sampling error, but lost one 16-QAM frame each to SFD time-outs
(seed 7012 at 15.0 dB and seed 7052 at 15.5 dB) and flagged SHORT_EST on
14 and 10 of their 16-QAM frames. In the second of them the lost frame
made 16-QAM miss the target (BER 7.6e-3 at 15.63 dB).

5 Known issues
==============

The following faults were seen in these runs.

* Before the bias-table change the single-path spread (144 ps RMS at -15
  dB per sample) exceeded the 100 ps target, and before the first-path
  unit's correction the timestamps read half a sample late.
* The BER comparison uses the floating-point receiver's own channel draws
  and no analog filter, not the same channel realisations as the RTL.
* A multipath frame is occasionally timed on the strongest path (2 of
  300).
* On the RTL of 08:33 and 08:45, SHORT_EST was flagged on some 16-pair
  frames with N_cir 8, more often at high SNR, although N_rep = N_cir + 8
  is inside the receiver limits of the air interface specification,
  section 10, and two 16-QAM frames were lost to SFD time-outs. Neither
  was seen in the final runs.
* Receive frames after the first one after a reset are lost or flagged,
  which is why B is reset before every frame.

The short versions in dv/tests/targets.yaml apply the same limits to four
frames (timestamps) or three frames (BER) and run in make test. On the RTL
of 09:22 all six runs pass (RMS 52 to 96 ps over four single-path frames),
which a sample of four frames allows although the 300-frame figure misses
the target.
