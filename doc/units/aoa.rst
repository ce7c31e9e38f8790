=================================
mub_aoa angle-of-arrival unit
=================================

1 Structure
===========

The angle-of-arrival unit measures the phase difference of arrival
(PDoA) of the STS first path between the two antenna ports and converts
it to an angle of arrival (interface specification, section 5.12). It
sits between mub_sts and the back end. mub_sts correlates the segments of
each port separately and gives the unit the correlation values of both
ports at the STS path's peak with its result. The unit computes the
angle, passes the STS result on with the AoA fields to mub_rx and the
host, runs the phase calibration and drives the antenna swap that the
host applies to o_ant_sel. Its ports are given in the following table.

============  =====  ==============  =============================================
Port          Dir    Type            Function
============  =====  ==============  =============================================
i_clk         in     logic           clock
i_rst_n       in     logic           synchronous reset, active low
i_cfg         in     mub_cfg_s       active bank
i_rx_cmd      in     mub_rx_cmd_s    receive commands, abort used
i_tl          in     mub_tl_s        frame timeline, frame_start, sfd, sfd_idx
                                     and abort used
i_smp         in     mub_smp_s       front-end output, valid and idx used
i_ctrl        in     mub_aoa_ctrl_s  AOA_CFG, AOA_CAL and the calibration start
i_sts_res     in     mub_sts_res_s   STS result from mub_sts
i_lag         in     mub_aoa_lag_s   lag values of both ports, valid with
                                     i_sts_res.valid
o_res         out    mub_sts_res_s   STS result passed on to mub_rx and the host
o_aoa         out    mub_aoa_res_s   AoA fields, valid with o_res.valid
o_cal         out    mub_aoa_cal_s   calibration state to the host
o_ant_swap    out    logic           set while the frame is on port O, a flop
============  =====  ==============  =============================================

The unit latches i_cfg at tl.frame_start. The frame is an AoA frame when
the latched bank has sts_mode and aoa_mode set. R is the latched ant_sel,
O the other port, and N_seg follows sts_seg. An SFD counts only inside a
frame that was started, as in mub_sts.

2 Antenna switch timing
=======================

The chips of segment s start at sample x_s = sfd_idx + 1024 + 5120 s,
with sfd_idx taken with tl.sfd. Sample p is carried in the clock in which
i_smp.valid is high and (p - i_smp.idx) mod 2^34 is 0, 1 or 2. In an AoA
frame o_ant_swap changes at the end of the clock that carries the
samples given in the following table, so it shows the new value from the
next clock.

=====  ===============  ===============
N_seg  Set (to port O)  Cleared (to R)
=====  ===============  ===============
1      never            never
2      x_0 - 512        x_1 - 512
4      x_1 - 512        x_3 - 512
=====  ===============  ===============

rx_cmd.abort, tl.abort and tl.frame_start clear o_ant_swap at the end of
their clock, and the frame makes no further change. Reset clears it. In a
frame that is not an AoA frame it stays low.

The host drives o_ant_sel as ANT_SEL inverted while o_ant_swap is high
and the sequencer is in RX_FRAME, with no further register, so the port
changes in the clock after the sample clock of the table. Because the
front end's output lags the ADC port by 7 clocks (21 samples), the first
ADC sample taken on the new port is x_s - 490, x_s - 489 or x_s - 488.
The first sample that the correlator reads for segment s is x_s - 56 and
the last sample of segment s - 1 that it reads is x_s - 1018, so the
radio, the antenna switch and the converter have 432 samples (432.7 ns)
to settle, and no sample that the correlator reads falls in a change.

3 Correlations
==============

mub_sts runs two correlators on the same samples and chips (STS unit
description, section 4.4). Instance R sums the segments received on R and
instance O those received on O, each with its own energy reference over
its own segments. Both are read at t_m, the peak lag of the STS first
path that the STS check finds on instance R (STS unit description,
section 5.1). The STS check, its threshold and its pass rule use instance
R alone.

i_lag gives A_0 and A_1, the 22-bit lag values of port 0 and port 1 at
t_m. A_1 is the value of instance O when R is port 0 and that of
instance R when R is port 1. i_lag.path is set when a lag crossed the threshold, and
i_lag.other_ok when the lag of instance O passes the first threshold rule
against instance O's own energy reference E_O:

.. code-block:: text

   8 P_O[t_m] > STS_THRESH * max(E_O, 1),   P_O = Re(A_O)^2 + Im(A_O)^2

with the STS_THRESH that the frame's search read. Both ports are read at
the same lag, so a delay difference between the two ports' signal paths
moves the path on O away from t_m. For a path that lies on a lag, the
reference model's analog path (held samples through the receive filter)
loses up to 1.3 dB of the O magnitude for a quarter sample (250 ps) of
difference and up to 3.1 dB for half a sample. The interface
specification therefore requires the two paths to match within a
quarter sample.

4 Arithmetic
============

4.1 CORDIC
----------

Every angle of the unit is a 16-bit two's complement value in units of
2^-16 cycle and wraps modulo 2^16. The unit uses one CORDIC table:

.. code-block:: text

   T[i] = round(2^16 atan(2^-i) / (2 pi)),   i = 0 .. 15
        = 8192, 4836, 2555, 1297, 651, 326, 163, 81,
          41, 20, 10, 5, 3, 1, 1, 0

The vectoring CORDIC V(x, y) gives an angle a and a final x. Its x and y
are 33-bit two's complement and do not overflow for any input used below.
It starts with

.. code-block:: text

   if x < 0:  x, y, a = -x, -y, -32768
   else:      a = 0

and makes 16 iterations, i = 0 to 15, each from the values before it:

.. code-block:: text

   if y >= 0:  x, y, a = x + (y >>> i), y - (x >>> i), a + T[i]
   else:       x, y, a = x - (y >>> i), y + (x >>> i), a - T[i]

where >>> is an arithmetic shift that rounds toward minus infinity. The
rule at y = 0 is the first line. There is no special case for x = y = 0,
which gives a = 18,182 and x = 0.

The rotation CORDIC U(w) turns the vector (2^14, 0) by the angle w. It
starts with

.. code-block:: text

   x, y = 2^14, 0
   if w > 16384 or w < -16384:  x, w = -2^14, (w - 32768) mod 2^16

and makes 16 iterations:

.. code-block:: text

   if w >= 0:  x, y, w = x - (y >>> i), y + (x >>> i), w - T[i]
   else:       x, y, w = x + (y >>> i), y - (x >>> i), w + T[i]

Its result (x, y) has a length of 2^14 G, where G is the CORDIC gain,
and each part is at most 26,985 in magnitude, so it fits 16 bits signed.

4.2 Phase
---------

With A_0 = (a0r, a0i) and A_1 = (a1r, a1i), the product of port 1 with
the conjugate of port 0 is formed exactly in 45 bits signed:

.. code-block:: text

   z_re = a1r a0r + a1i a0i
   z_im = a1i a0r - a1r a0i

It is scaled to at most 30 bits before the CORDIC:

.. code-block:: text

   m    = max(|z_re|, |z_im|)
   k    = max(0, bitlen(m) - 29)
   z_re = z_re >>> k,   z_im = z_im >>> k

where bitlen(m) is the number of bits of m (0 for m = 0). Both parts then
lie in -2^29 to 2^29 - 1. The raw PDoA is the angle of the vectoring
CORDIC:

.. code-block:: text

   raw = a of V(z_re, z_im)

raw is the phase of port 1 less the phase of port 0, including the phase
difference of the two receive chains.

4.3 Calibrated PDoA
-------------------

With PHASE the AOA_CAL.PHASE sampled for the frame (section 6):

.. code-block:: text

   pdoa = (raw - PHASE) mod 2^16, as a signed 16-bit value

4.4 Spacing product
-------------------

With SPACING the unsigned AOA_CFG.SPACING sampled for the frame, the
sine of the angle in 2^-15 units is

.. code-block:: text

   p   = pdoa * SPACING               (exact, 32 bits signed)
   s15 = (p + 2^14) >>> 15             (round half up)
   if s15 >  32767:  s15 = 32767,  clip = 1
   if s15 < -32767:  s15 = -32767, clip = 1

p is in units of 2^-30, because pdoa is in 2^-16 cycle and SPACING in
2^-14. clip is zero when no limit applies.

4.5 Square root
---------------

The cosine of the angle is

.. code-block:: text

   c15 = floor(sqrt(2^30 - s15^2))

which is an unsigned 16-bit value from 255 to 32,768. It is formed by a
restoring square root that makes one result bit per clock.

4.6 Angle
---------

.. code-block:: text

   angle = a of V(c15, s15)

c15 is positive, so the CORDIC makes no half turn, and the angle lies in
-16,302 to +16,302 for every s15 that section 4.4 allows.

4.7 Magnitudes
--------------

For each port, with the 22-bit lag value (re, im),

.. code-block:: text

   M   = max(|re|, |im|) + floor(3 min(|re|, |im|) / 8)
   MAG = M >> 6

which is the estimate of the STS unit description, section 5.2. MAG0
comes from A_0 and MAG1 from A_1. For any 22-bit lag value M is at most
2,883,584 (MAG 45,056), so MAG fits 16 bits.

4.8 Validity and output
-----------------------

In an AoA frame the result is invalid when any of these holds:

* N_seg is 1;
* i_sts_res.fail is set;
* i_lag.other_ok is clear.

o_aoa then carries frame = 1 and invalid = 1 with pdoa, angle, clip,
mag0 and mag1 zero. Otherwise it carries frame = 1, invalid = 0 and the
values of sections 4.3 to 4.7. The STS fields of o_res are those of
i_sts_res. A valid frame never has z = 0, because both lags have a
non-zero power.

In a frame that is not an AoA frame, o_res equals i_sts_res in the same
clock and o_aoa is zero.

5 Calibration run
=================

A calibration run sums the unit phasors of the raw PDoA of 2^n valid
frames and takes the angle and the length of the sum. The unit holds the
run's state, which is given in the following table.

=========  =======  =================================================
State      Bits     Content
=========  =======  =================================================
busy       1        a run is in progress, o_cal.busy
n          4        the number of frames is 2^n, 0 to 8
load       1        LOAD latched at the start
count      9        valid results counted, 0 to 256
S_re       26       sum of the x parts, signed
S_im       26       sum of the y parts, signed
=========  =======  =================================================

i_ctrl.cal_start starts a run in its clock, also during a run. It clears
count, S_re and S_im, sets busy from the next clock, and latches
n = min(i_ctrl.cal_log2n, 8) and load = i_ctrl.cal_load. A completion
that has not yet been given is dropped.

Every o_res.valid of a run in progress with o_aoa.frame set and
o_aoa.invalid clear counts, except in the clock of cal_start, until count
reaches 2^n. A counted result adds the rotation CORDIC of its raw PDoA:

.. code-block:: text

   (x, y) = U(raw)
   S_re = S_re + x,   S_im = S_im + y,   count = count + 1

The parts are at most 26,985 in magnitude, so the sums stay within
6,908,160 at n = 8 and never overflow. When count reaches 2^n the sums
are final, and

.. code-block:: text

   (MEAN, X)  = V(S_re, S_im)     (sums sign-extended, no scaling)
   G2         = product over i = 0 .. 15 of (1 + 2^-2i) = 2.7118193...
   C          = round(2^24 / G2) = 6,186,701
   COHERENCE  = min(255, floor(X * C / 2^(n + 30)))

The phasor of each frame has the length 2^14 G, with G^2 = G2, and the
vectoring CORDIC multiplies the sum's length by G once more. X is
therefore 2^(n + 14) G2 times the length of the mean phasor, and
COHERENCE is 256 times that length. A run of equal phases gives 256
before the limit, which makes 255. X * C is below 2^48.

o_cal.done is high for one clock, a fixed number of clocks after the
result that completed the count (section 6), with o_cal.mean = MEAN,
o_cal.coherence = COHERENCE and o_cal.load = load. busy is cleared at the
end of that clock. Results between the completing result and done do
not count. A run has no time-out, and only cal_start and reset end it
early.

6 Result latency
================

i_ctrl.spacing and i_ctrl.cal_phase are sampled in the clock of
i_sts_res.valid. In an AoA frame, o_res and o_aoa are given exactly
AOA_LATENCY clocks after i_sts_res.valid, and o_cal.done exactly
AOA_CAL_LATENCY clocks after the o_res.valid that completed a run.
Section 8 gives both values. AOA_LATENCY is below 100 and
AOA_CAL_LATENCY below 64.

rx_cmd.abort, tl.abort and tl.frame_start drop a result that the unit
holds, and o_res.valid is never high in the clock of any of them. A
result dropped in this way is not counted by a calibration run, whose
sums and count are not otherwise changed by the clear.

The STS result comes 149 or 150 clocks after the last sample that the
correlator needs, later when the RX timestamp is late (STS unit
description, section 6), and tl.release_fe about 339 clocks after that
sample. The passed-on result of an AoA frame comes well before
tl.release_fe (section 8.2), so the frame is still open when its result
reaches the back end.

7 Geometry and sign
===================

Port 1 lies at a distance d from port 0 on the x axis. A path arrives at
the angle theta, measured from broadside, positive toward +x. The
receiver's baseband of a path with delay tau is a p(t - tau)
exp(-j 2 pi f_c tau), with f_c the carrier frequency and lambda its
wavelength. The delay at port 1 is

.. code-block:: text

   tau_1 = tau_0 - (d / lambda) sin(theta) / f_c

so the path reaches port 1 first for a positive theta, and its phase at
port 1 leads that at port 0 by 2 pi (d / lambda) sin(theta). raw is that
lead in cycles plus the difference of the receive chains, which a
calibration run on broadside measures as MEAN. After the calibration

.. code-block:: text

   sin(theta) = pdoa * lambda / d = s15 / 2^15

with SPACING = lambda / d. With SPACING above 2.0 (ports closer than half
a wavelength) a PDoA beyond 1 / SPACING cycle, which noise or a
calibration error can give, has no angle and sets AOA_CLIP. With SPACING
below 2.0 the PDoA wraps before the sine reaches 1, so a path beyond
asin(SPACING / 2) is reported at another angle. A path from behind the
line of the ports gives the angle of its mirror image in front of it.

8 Implementation
================

8.1 Modules
-----------

The unit is built from the modules given in the following table.

==============  ==============================================================
Module          Function
==============  ==============================================================
mub_aoa_cordic  CORDIC of section 4.1, vectoring or rotation, one iteration
                per clock, x and y of 33 bits
mub_aoa_sqrt    restoring square root, one result bit per clock
mub_aoa_phase   product, prescale, PDoA, sine, cosine, angle, magnitudes and
                the phasor of the calibration run, with one CORDIC
mub_aoa_cal     calibration run, its sums, and MEAN and COHERENCE with a
                second CORDIC
mub_aoa         frame control, antenna swap, result path
==============  ==============================================================

The calibration run has a CORDIC of its own, so that the mean of a
completed run never waits for the next frame's computation.

8.2 Schedule
------------

AOA_LATENCY is 69 clocks and AOA_CAL_LATENCY is 21 clocks. Every AoA
frame takes the same steps, an invalid one included, and the steps are
given in the following table in clocks after i_sts_res.valid (clock 0).

==============================================  ===========
Step                                            Clocks
==============================================  ===========
Lag values, PHASE and SPACING latched           0
Eight 22 by 12 bit partial products of z        1 to 8
Last partial product added                      9
Prescale (magnitude, bit length, shift)         10 to 12
Vectoring CORDIC of z, raw and pdoa             13 to 30
Rotation CORDIC of raw (the phasor)             30 to 47
Spacing product in two 16 by 9 bit halves       31
Sum, rounding and limit of s15                  32
Square of s15 in three partial products         33
Square root of 2^30 - s15^2                     34 to 51
Vectoring CORDIC of (c15, s15)                  51 to 68
o_res and o_aoa                                 69
==============================================  ===========

The result that completes a run adds its phasor in its own clock c. The
vectoring CORDIC of the sums runs in clocks c + 1 to c + 18, the product
X C is formed in two 12 by 23 bit halves in clocks c + 18 and c + 19,
COHERENCE in clock c + 20, and o_cal.done is high in clock c + 21.

With the STS result 149 or 150 clocks after the last sample that the
correlator needs, the passed-on result of an AoA frame comes 218 or 219
clocks after that sample when the timestamp is on time.

8.3 Synthesis
-------------

The unit alone was synthesized by make synth-aoa on the RTL of commit
cbfdba6 with two synthesis threads, with the constraints and timing of
the other units (Mirabilite-UWB synthesis and timing, section 5). The
results are given in the following table.

=========  =========  ==========  ===============  ==============
Cells      Registers  Area (um2)  Setup WNS (ps)   Hold WNS (ps)
=========  =========  ==========  ===============  ==============
12,430     1,074      1,492.0     949.4            38.4
=========  =========  ==========  ===============  ==============

The worst setup path runs from the input i_ctrl to the output o_cal,
through the gate that drops o_cal.done in the clock of cal_start, and
carries both port budgets. The worst path between registers is the upper
half of the spacing product (u_phase.spacing_r to u_phase.space_hi_r, 22
cells) with 1,992.5 ps of slack. An iteration of the CORDIC, the shift
and the 33-bit add in one clock, has 2,032.5 ps. The netlist holds no
latch and no combinational loop.
