=====================================
mub_cir coherent channel estimate
=====================================

1 Structure
===========

The channel estimate accumulates the Golay correlations of N_cir preamble
pairs into 1,024 complex bins of 24 bits per rail. Pairs are summed two at
a time in a group bank and each finished group is folded into a main bank
once the pair after it is known to be positive. After the last fold one
read pass finds the peak, the noise floor and the 16 strongest taps, a
second read streams the window ahead of the peak to mub_fp, and a third
reads the finger weights. The unit is built from the leaf modules given in
the following table.

=================  ==============================================================
Module             Function
=================  ==============================================================
mub_cir_delay      sign-latency delay of the correlations, 136 clocks, in RAM
mub_cir_ctrl       settings, pair schedule, bin placement and steps, group count
mub_cir_map        delayed samples to bin updates, routed to the four banks
mub_cir_bank       group and main RAM of one bank with the update pipeline
mub_cir_mag        magnitude estimate of one bin, five clocks
mub_cir_sort       top-16 insertion sorter, one tap per clock
mub_cir_scan       readout sequencer, peak, noise floor, window and fingers
mub_cir_read       host read port of the bins, estimate summary for CIR_INFO
=================  ==============================================================

Each bank holds the bins whose index is the bank number modulo 4, in a
256 x 48 group RAM and a 256 x 48 main RAM (mub_ram_1r1w). The three
samples of a clock fall on three consecutive bins and so on three
different banks. At a backward bin step one clock carries a fourth bin,
which still falls on the fourth bank.

2 Bin placement
===============

The estimate starts at the pair that carries tl.est_start. Its tracked
peak is the anchor (est.anchor = tl.peak_idx of that pair, with the
fraction F_0 = tl.peak_frac kept inside the unit). Pair n of the estimate
(n = 0 for the first) is placed at

.. code-block:: text

   P_n = anchor + 2048 n + S_n

and bin b (0 to 1,023) of that pair receives

.. code-block:: text

   C_a[P_n - 256 + b] + q_n C_b[P_n + 768 + b]

where q_n is -1 when tl.b_neg was set with the pair and +1 otherwise.

The offset S_n changes only at the first pair of a group (n even, n >= 2)
and otherwise equals S_(n-1), with S_0 = 0. At such a pair the error

.. code-block:: text

   e = 64 (tl.peak_idx - P_(n-1) - 2048) + tl.peak_frac - F_0

in 1/64 sample gives S_n = S_(n-1) + 1 when e > 32, S_(n-1) - 1 when
e < -32 and S_(n-1) otherwise. A forward step leaves one sample
unaccumulated and a backward step uses one sample twice, once in the last
bin of the earlier pair and once in bin 0 of the later one.

3 Groups and folding
====================

Group g holds pairs 2g and 2g + 1. The work done with each pair of the
estimate is given in the following table.

=====================  ======================  ===================  ===============
Pair                   a segment, group bank   a segment, main      b segment
=====================  ======================  ===================  ===============
n = 0                  written                 none                 added
n odd                  added                   none                 added
n even, 2 <= n < N     written                 fold of group n/2-1  added
n = N                  none                    fold of group N/2-1  none
=====================  ======================  ===================  ===============

N is the N_cir of the frame, latched at tl.frame_start (an odd value is
rounded down, values below 2 give 2 and above 64 give 64). A fold adds the
group bank bin to the main bank bin in the same clock in which the new
pair's a sample of that bin writes the group bank. The first fold writes
the main bank instead of adding, so neither bank is ever cleared.

A pair is negative when tl.sign_valid and tl.sign_neg are set with its
pulse. A negative pair, or tl.sfd, before pair N has been taken stops the
estimate. Nothing of the negative pair is accumulated, the open group is
dropped, and the main bank keeps the whole groups folded before it. The
outcome of a stop at pair z of the estimate is given in the following
table.

================  =================  =====  =========
Stop at pair z    est.pairs          empty  short_est
================  =================  =====  =========
none              N                  0      0
z <= 2            0                  1      1
3 <= z <= N       2 floor((z-1)/2)   0      1
================  =================  =====  =========

The open group is never read out. The b segment of its last pair overlaps
the a segment of the stopping pair, and the cross terms of that overlap
cancel only against a following positive pair. A stop before the first
fold (z of 1 or 2) therefore leaves an empty estimate, like a stop at the
first pair. An SFD before tl.est_start gives est.pairs = 0 with empty set
and short_est clear. With est.pairs = 0 no window is sent, fingers carries
no used finger and the estimate cannot be read by the host.

The bins are exact integer sums. For a single path on the Golay pair every
bin but the two plateau bins is zero, because each folded group has a
positive pair on both sides.

4 Readout
=========

The readout runs after the last pair of the schedule has left the update
pipeline. It reads the main RAM of all four banks in parallel, 256 clocks
for the scan. An empty estimate skips the scan and sends est alone.

The magnitude of a bin with rails (x, y) is

.. code-block:: text

   hi = max(|x|, |y|),  lo = min(|x|, |y|)
   mag = max(hi, hi - floor(hi / 8) + floor(lo / 2))

which stays within 3 % of the true magnitude. The summary fields are
defined in the following table.

==============  ==============================================================
Field           Value
==============  ==============================================================
peak_bin        bin of the largest magnitude, the lowest such bin on a tie
peak_mag        magnitude of peak_bin
after_mag       magnitude of bin (peak_bin + 1) mod 1024
noise           floor(sum of the magnitudes of bins 0 to 127 / 128)
spread          floor(sum of |mag(b) - mag(b - 1)| for b = 1 to 127 / 128)
anchor          tl.peak_idx of the first estimate pair
step_sum        S of the last folded group
step_acc        sum of S over the folded groups
pairs           pairs of the folded groups, 0 for an empty estimate
short_est       the estimate was stopped by a negative pair or an SFD
empty           the main bank holds no group
==============  ==============================================================

The spread is the mean step between adjacent noise bins. A constant
in every bin, such as the one that the integer DC estimate of the front
end leaves in a noise-free estimate, gives a spread of 0, while noise at
the ADC raises it. mub_fp uses it to tell a noise-free estimate from a
noisy one (first-path unit description, section 2.1). Each step is at
most the sum of its two magnitudes, so the spread never exceeds
2 noise + 1, which the assertion spread_bound_a checks.

The window stream (win) then carries 43 beats of three magnitudes, the
bins (peak_bin - 128 + i) mod 1024 for slot i = 3 beat + lane. Slot 128
is peak_bin itself.

The fingers are the 16 largest magnitudes, ordered by magnitude and, on
equal magnitude, by the lower bin first. Finger i is f[i] with used[i]
set. Its weight is the bin value shifted by s = m - 14, where m is the
position of the highest set bit of peak_mag, to the right by s when s is
positive and to the left by -s otherwise, and cut to 16 bits per rail.
The strongest weight therefore has a magnitude between 2^14 and 2^15.

5 Host read port
================

The bins of the last estimate can be read one at a time by the host
(CIR_CTRL, CIR_RE, CIR_IM and CIR_INFO of the interface specification,
section 5.10). The port is formed by two structs of mub_pkg, given in the
following table.

========================  =========  ==========================================
Field                     Direction  Meaning
========================  =========  ==========================================
cir_req.valid             in         one clock, read bin cir_req.bin
cir_req.bin               in         bin to read, 0 to 1,023
cir_rsp.readable          out        the estimate can be read (CIR_INFO.VALID)
cir_rsp.peak_bin          out        est.peak_bin of the readable estimate
cir_rsp.pairs             out        est.pairs of the readable estimate
cir_rsp.valid             out        one clock, cir_rsp.value holds the bin
cir_rsp.value             out        both rails of the bin, 24 bits each
========================  =========  ==========================================

readable is set in the clock in which fingers.valid is high, for an
estimate with est.pairs above zero. peak_bin and pairs are taken in the
same clock and hold until readable is set again. readable is cleared
by reset and in the clock after tl.frame_start, which is the first clock
in which the host sequencer shows RX_FRAME. An abort does not clear it.

A request is taken only while readable is set and reads the main bank.
Bin b lies in bank b mod 4 at address b div 4. The read runs in the
stages given in the following table, so the response follows its request
by exactly 4 clocks. One request can be taken in every clock.

=====  ==============================================================
Clock  Stage
=====  ==============================================================
c      request and readable sampled
c + 1  RAM read of the bin's bank
c + 2  RAM data of all four banks registered
c + 3  bank selected, response registered
c + 4  cir_rsp.valid and cir_rsp.value
=====  ==============================================================

While readable is set, the update pipeline and the readout sequencer are
idle, so the host read shares the banks' read port without arbitration.
A bank update of a new frame needs a tl.pair after its tl.frame_start and
then the pair registers of mub_cir_ctrl and mub_cir_map, so a request
taken in the clock of tl.frame_start, or before it, has made its RAM read
before the first update and returns the bin of the old estimate. The
read stages are cleared only by reset. The assertion host_read_alone_a checks that a host
read never meets a bank update, a bank write or a readout read.

6 Timing
========

The unit relies on the timeline as given in the following table, and
checks both rules with assertions.

========================================  ======================================
Rule                                      Limit
========================================  ======================================
tl.pair of a pair with tracked peak P     before corr.idx passes P + 120
sign_valid with every estimate pair       set
========================================  ======================================

The outputs follow the last pair of the schedule as given in the
following table, measured in the cir_single_path test of
``make test-sim``.

================================  =============================================
Event                             Time
================================  =============================================
last update of the fold pass      corr sample P_N + 767 plus the 136-clock delay
est.valid                         343 clocks after the last update
first window beat                 8 clocks after est.valid
fingers.valid                     76 clocks after est.valid
================================  =============================================

est and fingers are one-clock pulses. The fingers data hold until the next
estimate starts its readout. An abort (rx_cmd.abort or tl.abort) and
tl.frame_start clear the estimate at once and nothing is sent for it.

7 RAM access
============

Each bank RAM and the delay RAM is a mub_ram_1r1w, whose read of an
address written in the same clock is undefined in the macro. No read of
the unit meets a write to its address, as follows.

- An update reads its bin in the clock of its item and writes it three
  clocks later. A bank receives the addresses of a segment in rising order
  and the same address again only in the next segment, 256 addresses (about
  341 clocks) later, so a read never meets a write of its own or an earlier
  bin. The group RAM is read only for an add or a fold, and the main RAM
  only for a fold that adds.
- The readout and the host read the main RAM only while no update is in
  the pipeline (readout_idle_a, host_read_alone_a).
- The delay RAM reads the entry one ahead of the one being written.

The assertions no_read_write_hit_a and no_main_read_write_hit_a of
mub_cir_bank check the first rule at the RAM ports, rmw_apart_a checks
that no update reads a bin whose earlier update is still in flight, and
no_collision_a of mub_cir_delay checks the last.

8 Tests
=======

The testbench (dv/unit/cir) drives corr and tl directly and computes the
bins, the summary, the window and the fingers from its own model of
sections 2 to 4. After every estimate it reads all 1,024 bins through the
host read port, from a random start bin with gaps of zero to two clocks,
and compares them and the summary with the same model. The tests of
``make test-sim TESTS=unit_cir`` are given in the following table.

====================  =========================================================
Test                  Stimulus and check
====================  =========================================================
cir_single_path       Golay correlations of one path, N_cir 8, every bin but the
                      plateau exactly zero, every output exact
cir_groups            three paths on random correlations, N_cir 2, 8 and 64
cir_early_sfd         a negative pair at each position 0 to N_cir, N_cir 6 and 2,
                      including the empty estimates of a stop before the first
                      fold
cir_early_sfd_golay   Golay correlations of one path with the SFD pattern from
                      each position 0 to N_cir + 1, N_cir 6 and 4, estimate
                      pairs starting on both alternation phases. Every bin of a
                      delivered estimate but the plateau exactly zero, stops
                      before the first fold empty and not readable
cir_step              150 ppm in both directions, steps only between groups
cir_abort             abort by rx_cmd and by tl inside the estimate, then a whole
                      frame, and an SFD before the estimate start
cir_late_pulse        cir_step with every tl.pair at P + 120
cir_groups_randinit   cir_groups from a random initial state of the unit
cir_settings          N_cir settings 100, 1 and 7, a weak estimate whose weights
                      are shifted left
cir_readout           reads refused after reset, inside a frame and in the
                      clock after tl.frame_start, and a new frame that starts
                      0 to 3 clocks after a read of the old estimate
cir_spread            Golay correlations without noise with plateaus at bins
                      0 and 1, 4 and 5 (a step across two reads) and 126 and
                      127, then random correlations, spread non-zero in both
====================  =========================================================

All of them passed in the simulator. The testbench also builds and runs in
Verilator 5.052 (``--binary --timing``).

Before a stop ahead of the first fold was made empty, the open group was
read out to mub_fp, mub_rake and the host port. In cir_early_sfd_golay its
largest bin off the plateau was then 6,860 with one pair (plateau 71,680)
and 7,980 with two (plateau 143,360), and these bins went into the
fingers.

9 Known limitations
===================

A bin step moves every later group by one sample, so after several steps
the folded groups lie spread over up to one sample. The first-path
interpolation of mub_fp assumes an unspread path and is then biased by up
to about 7/64 sample (fp_chain_drift, N_cir 64 at 40 ppm). At N_cir 8 and
40 ppm the bias stayed within 3/64 sample.
