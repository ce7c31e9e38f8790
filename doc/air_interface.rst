==========================================
Mirabilite-UWB air interface specification
==========================================

1 Overview
==========

Mirabilite-UWB sends and receives frames on one 499.2 MHz channel at 499.2
Mchip/s, sampled at two samples per chip (998.4 MS/s). Three samples pass
per 332.8 MHz clock in each direction. This document fixes every bit and
every fixed-point step of the transmitter, so a model written from it
reproduces the DAC output exactly. Receiver behaviour that can be observed
at the ports is specified in the interface document, section 5.

A frame is sent in the following order:

1. the preamble, N_rep Golay pairs (16 to 128);
2. the SFD, 8 further pairs with a sign pattern;
3. the header section, one to seven CCDM blocks at quarter-rate BPSK;
4. the payload section, one or more CCDM blocks at the frame's rate.

The sections follow one another with no gap. The SFD reference, to which
every timestamp of the frame refers, is the first sample of the header
section. An STS frame has no header or payload section and carries STS
segments after the SFD instead (section 12).

The following table gives the units of time used throughout.

=================================  ==============================================
Quantity                           Value
=================================  ==============================================
Chip period                        2.0032 ns (499.2 Mchip/s)
Sample period                      1.0016 ns (998.4 MS/s), two per chip
Clock period                       3.0048 ns (332.8 MHz), three samples
Device time unit                   15.65 ps, 64 per sample, 192 per clock
Pair (a then b)                    1,024 chips, 2,048 samples
MCIDS block (16 symbols)           256 chips, 512 samples
CCDM block (96 symbols)            8 MCIDS blocks, 2,048 chips, 4,096 samples
=================================  ==============================================

2 Preamble and SFD
==================

2.1 Golay pair
--------------

The preamble uses one binary Golay complementary pair (a, b) of length 512.
The pair is built by the recursive construction from the seed of the
following table, with a^(0) = b^(0) = [1] and, for t = 1 to 9,

.. code-block:: text

   a^(t)[n] = a^(t-1)[n] + W_t * b^(t-1)[n - D_t]
   b^(t)[n] = a^(t-1)[n] - W_t * b^(t-1)[n - D_t]

where a sequence is zero outside its support and (a, b) = (a^(9), b^(9)).

The seed (delay order and weights) is given in the following table.

=======  ===  ===  ===  ===  ===  ===  ===  ===  ===
Stage t  1    2    3    4    5    6    7    8    9
=======  ===  ===  ===  ===  ===  ===  ===  ===  ===
D_t      1    8    2    32   4    64   16   128  256
W_t      +1   +1   -1   +1   -1   +1   +1   -1   +1
=======  ===  ===  ===  ===  ===  ===  ===  ===  ===

Every chip of a and b is +1 or -1. Because D_9 = 256, a is the
concatenation of a^(8) and b^(8), two halves of 256 chips. The summed
aperiodic autocorrelation of a and b is 1,024 at lag zero and zero at every
other lag.

2.2 Pair alternation
--------------------

Pairs are numbered k = 0, 1, 2, ... from the first preamble pair through
the last SFD pair. Pair k of the preamble is sent as the 512 chips of a
followed by the 512 chips of b multiplied by (-1)^k, that is [a, +b] for
even k and [a, -b] for odd k.

2.3 SFD
-------

The SFD is 8 pairs, k = N_rep to N_rep + 7. SFD pair j (k = N_rep + j) is
pair k of the alternation multiplied as a whole by sign s_j of the
following pattern.

===  ===  ===  ===  ===  ===  ===  ===  ===
j    0    1    2    3    4    5    6    7
===  ===  ===  ===  ===  ===  ===  ===  ===
s_j  -1   +1   -1   +1   +1   -1   -1   -1
===  ===  ===  ===  ===  ===  ===  ===  ===

Against any window of eight pair signs that starts inside the all-positive
preamble and ends inside the SFD, the pattern correlates to at most 2 in
magnitude, against 8 at the match.

2.4 Preamble amplitude
----------------------

Preamble and SFD chips are real. A chip of value c is sent as c * 10 on
the in-phase rail and 0 on the quadrature rail.

3 Header section
================

3.1 PHY header
--------------

The PHY header is 24 bits, h_0 to h_23, sent in index order. Its fields
are given in the following table. Every field is sent least significant
bit first.

=======  =============================  =====================================
Bits     Field                          Values
=======  =============================  =====================================
0-1      Reserved                       sent as 0, ignored on receive
2-4      Rate code                      0 to 5 (section 5), 6 and 7 invalid
5-9      MAC header length, octets      0 to 16
10-23    Payload length, octets         0 to 1,500, excluding the CRC-32
=======  =============================  =====================================

3.2 MAC header
--------------

The MAC header, 0 to 16 octets, follows the PHY header. Octets are sent in
the order in which they enter the transmit port, each least significant
bit first.

3.3 HCS
-------

The header check sequence is a CRC-16 with generator x^16 + x^12 + x^5 + 1,
a register preset to 0xFFFF and a ones complement of the result. It covers
the PHY header and the MAC header in transmit order. For each bit b, with
r the 16-bit register,

.. code-block:: text

   f = b xor r[15]
   r = (r << 1) mod 2^16
   if f: r = r xor 0x1021

and the HCS is r xor 0xFFFF after the last MAC header bit. The 16 HCS bits
are sent from HCS bit 15 down to bit 0.

Example: rate code 3, a 2-octet MAC header (0xA5, 0x3C) and a 12-octet
payload give the PHY header value 0x00304C (h_0 is bit 0) and the HCS
0xFCF8. Over the PHY header alone the same procedure gives 0xDDCB.

3.4 Scrambler
-------------

The MAC header, the HCS, the header padding, the payload, the CRC-32 and
the payload padding are scrambled as one unbroken bit stream. The PHY
header is not scrambled. Bit n of that stream, counted from 0 at the first
MAC header bit (the first HCS bit when the MAC header is empty), is sent as
b_n xor x_n. The sequence x is generated by 1 + D^14 + D^15 from the initial
values of *Real-time FPGA realization of an UWB transceiver physical layer*,
section 2.3 (Scrambling), Table 2.7:

.. code-block:: text

   x_0 .. x_12 = 1,  x_13 = x_14 = 0
   x_n = x_(n-14) xor x_(n-15)   for n >= 15

The first 40 values are 1111111111111000000000000001000000000000.

3.5 Header padding and rate
---------------------------

The PHY header fills exactly one CCDM block at quarter-rate BPSK (24 bits,
prespreading {1,0,0,0}). The scrambled MAC header and HCS follow at the
same rate, padded with scrambled zero bits to a multiple of 24 bits. The
header section therefore holds N_h = 1 + ceil((8 M + 16) / 24) CCDM blocks,
where M is the MAC header length, so N_h is 2 to 7.

4 Payload section
=================

The payload octets are followed by the CRC-32 of the payload, computed as
zlib's crc32 (reflected generator 0xEDB88320, preset 0xFFFFFFFF, final
inversion) over the payload octets only. The CRC-32 is sent as four octets,
least significant octet first. Every octet is sent least significant bit
first. The scrambled bits are padded with scrambled zero bits to a whole
number of CCDM blocks at the frame's rate, so the payload section holds
N_p = ceil((8 L + 32) / B) blocks, where L is the payload length and B the
bits per block of section 5.

5 Rates
=======

The rate code selects the mapping and the prespreading of the payload
section, as given in the following table.

====  =======  ===========  =====  ===============  ===========
Code  Mapping  Prespread    P      Bits per block   Rate, Mb/s
====  =======  ===========  =====  ===============  ===========
0     BPSK     {1,0,0,0}    4      24               5.85
1     BPSK     {1,0}        2      48               11.7
2     BPSK     {1}          1      96               23.4
3     QPSK     {1}          1      192              46.8
4     16-QAM   {1}          1      384              93.6
5     64-QAM   {1}          1      576              140.4
====  =======  ===========  =====  ===============  ===========

The header section always uses the row of code 0.

6 Symbol mapping
================

6.1 Bits to levels
------------------

Bits are taken in transmit order. A symbol takes its in-phase bits first
and its quadrature bits next. Each rail is a Gray-coded amplitude level
whose first bit is the sign (0 for positive, 1 for negative) and whose
remaining bits select the magnitude. The following table gives the
grouping and the magnitudes.

=======  ====================  ====================  ==============================
Mapping  In-phase bits         Quadrature bits       Magnitude bits to level
=======  ====================  ====================  ==============================
BPSK     b0                    none (rail is 0)      level 1
QPSK     b0                    b1                    level 1
16-QAM   b0 b1                 b2 b3                 0: 1, 1: 3
64-QAM   b0 b1 b2              b3 b4 b5              00: 1, 01: 3, 11: 5, 10: 7
=======  ====================  ====================  ==============================

For example, 16-QAM bits 0111 give in-phase +3 and quadrature -3.

6.2 Fixed-point values
----------------------

Levels are scaled to unit average power and represented as signed integers
at a scale of 128, rounded to the nearest integer. The following table gives
the integer for each level.

=======  ======  =======  =======  =======
Mapping  1       3        5        7
=======  ======  =======  =======  =======
BPSK     128
QPSK     91
16-QAM   40      121
64-QAM   20      59       99       138
=======  ======  =======  =======  =======

7 Prespreading and CCDM
=======================

7.1 Prespreading
----------------

A CCDM block carries 96 / P mapped symbols d_0, d_1, ... in transmit order.
They are placed as p[P i] = d_i, and every other p is zero, which realises
the codes {1}, {1,0} and {1,0,0,0}.

7.2 Codeset
-----------

The order-3 complete complementary code has 8 sets (m = 0 to 7) of 8
sequences (j = 0 to 7) of 8 chips (r = 0 to 7). Set m, sequence j is

.. code-block:: text

   c_(m,j)[r] = (-1)^popcount(r AND rev3(m XOR j))

where rev3 reverses the order of the three bits of its argument. This is
the recursive doubling c^(K+1)_(2m+u, 2j+v) = [c^(K)_(m,j),
(-1)^(u+v) c^(K)_(m,j)] taken from c^(0)_(0,0) = [1]. The 64-chip
spreading sequence of set m interleaves its eight sequences,
s_m[8 r + j] = c_(m,j)[r], and s_m[t] = 0 for t = 64 to 95.

The 96 x 96 codeset matrix C has as column i the sequence s_(i mod 8)
cyclically shifted down by 8 floor(i / 8):

.. code-block:: text

   C[n][i] = s_(i mod 8)[(n - 8 floor(i/8)) mod 96]

Its columns are mutually orthogonal, C^T C = 64 I, because the summed
aperiodic correlations of each set vanish at every non-zero lag and the
cross-correlations of different sets vanish at every lag. Every row and
every column holds 64 non-zero entries.

7.3 CCDM output and scaling
---------------------------

Each rail of the block output is the integer sum

.. code-block:: text

   y[n] = sum over i of C[n][i] * p[i],   n = 0 .. 95

which fits in 15 signed bits. It is scaled to the DAC with the gain G_P of
the block's prespreading factor, rounded half up and saturated:

.. code-block:: text

   v[n] = min(31, max(-31, floor((y[n] * G_P + 2048) / 4096)))

with G_1 = 40, G_2 = 57 and G_4 = 80. This gives every rate the same
average power, about 10 DAC steps RMS per complex sample.

8 Pilots and MCIDS spreading
============================

8.1 Pilots
----------

The 96 outputs of a CCDM block form eight MCIDS blocks of 16 symbols. MCIDS
block g (g = 0 to 7) holds the pilots and outputs given in the following
table, as DAC-scaled complex values.

==============  ===========================================
Position m      Value q[m]
==============  ===========================================
0, 4, 8, 12     pilots +10, -10, +10, -10 (in-phase only)
1, 2, 3         v[12 g + 0 .. 2]
5, 6, 7         v[12 g + 3 .. 5]
9, 10, 11       v[12 g + 6 .. 8]
13, 14, 15      v[12 g + 9 .. 11]
==============  ===========================================

8.2 Interleaved spreading
-------------------------

An MCIDS block is spread by the 16 x 16 Sylvester Hadamard codeset
B[j][m] = (-1)^popcount(j AND m). Chip 16 j + m of the block (j, m = 0 to
15) carries B[j][m] q[m], so each chip carries one symbol and the 256
chips are sent in index order.

9 Samples
=========

Each chip is held for two consecutive samples. DAC values are 6-bit two's
complement per rail, and the transmitter uses only -31 to +31. Between
frames the DAC rails are 0 and their lane valids are low.

The frame occupies, in samples,

.. code-block:: text

   S = 2048 (N_rep + 8) + 4096 (N_h + N_p)

and the SFD reference is sample 2048 (N_rep + 8) of the frame.

10 Receiver limits
==================

The receiver accepts the ranges given in the following table.

===============================  ===================================
Setting                          Range
===============================  ===================================
N_rep                            16 to 128, and at least N_cir + 8
N_cir (estimate pairs)           2 to 64, even, default 8
Carrier ratio (carrier / 998.4   3.0 to 8.0 in steps of 0.5
MHz)
Carrier-frequency offset         +-319.5 kHz (+-20 ppm per device at
                                 the highest carrier)
===============================  ===================================

11 Converter limits
===================

The 6-bit DAC sets an error floor at 64-QAM. The CCDM output is nearly
Gaussian, so its rounding to the DAC grid and its saturation at +-31
leave a rail error rate of about 5e-7 with an ideal channel and an ideal
receiver, which fails about one 1,500-octet frame in 450 at rate code 5.
The lower rates show no such floor. Tests at rate code 5 therefore use
seeded payloads whose frames the reference model decodes without error.

12 STS frames
=============

12.1 Frame layout
-----------------

An STS frame carries a scrambled timestamp sequence (STS) in place of the
header and payload sections. The sequence is generated from a session key,
so only a receiver that holds the key can correlate with it and check the
frame's arrival time against the preamble's. The frame is selected by
FRAME_CFG.STS_MODE (interface specification, section 5.2).

The preamble and the SFD are those of section 2, and the SFD reference is
again sample 2048 (N_rep + 8) of the frame. N_seg STS segments follow the
SFD with no gap, and the frame ends with the last segment. Each segment is
a silent gap of 1,024 samples followed by 2,048 STS chips (4,096 samples).
The segment count is given by FRAME_CFG.STS_SEG, as in the following
table.

=======  =====
STS_SEG  N_seg
=======  =====
0        1
1        2
2        4
=======  =====

Code 3 is refused by the register port. The frame occupies, in samples,

.. code-block:: text

   S = 2048 (N_rep + 8) + 5120 N_seg

and segment s (s = 0 to N_seg - 1) has its gap at samples G_s to
G_s + 1023 and its chips at samples G_s + 1024 to G_s + 5119, where
G_s = 2048 (N_rep + 8) + 5120 s.

12.2 Sequence
-------------

The chips are taken from AES-128 (FIPS-197) in counter mode under the
128-bit session key K. With V the frame's 128-bit counter value (interface
specification, section 5.11), counter block j of the frame is

.. code-block:: text

   V_j = {V[127:32], V[31:0] + j}

so the upper 96 bits are the same in every block. V[31:0] + j never
exceeds FFFFFFFF, because an STS frame whose counter has no room for its
blocks is neither sent nor accepted (interface specification, section
5.11). The chips are numbered n = 0 to 2048 N_seg - 1 across the
segments in order, and the gaps are not counted. Chip n is taken from the
output block E_j = AES_K(V_j) with j = floor(n / 128):

.. code-block:: text

   byte = floor((n mod 128) / 8)
   bit  = 7 - (n mod 8)
   c_n  = +1 when that bit of E_j is 0, -1 when it is 1

Bytes are numbered as in FIPS-197, byte 0 first, and bit 7 is the most
significant bit of a byte. K and V are held in the same order, so V[127:120]
is byte 0 and V[7:0] is byte 15 of counter block V_0. A frame uses the 16
N_seg blocks V_0 to V_(16 N_seg - 1), and segment s uses blocks 16 s to
16 s + 15.

Example: K = 000102030405060708090A0B0C0D0E0F and
V = 00112233445566778899AABBCCDDEEFF give E_0 =
69C4E0D86A7B0430D8CDB78070B4C55A, the example of FIPS-197, appendix C.1.
Chips 0 to 7 are therefore +1 -1 -1 +1 -1 +1 +1 -1. Block V_1 ends in
CCDDEF00 and gives E_1 = DD78873DAA5D87F8E497BEF5411ECE32, so chips 128
to 135 are -1 -1 +1 -1 -1 -1 +1 -1.

12.3 Samples
------------

STS chips are sent as preamble chips are (section 2.4). Chip n = 2048 s + m
of segment s is sent as c_n * 10 on the in-phase rail and 0 on the
quadrature rail at samples G_s + 1024 + 2 m and G_s + 1025 + 2 m. In the
gaps both rails are 0 and the lane valids stay high.

12.4 Reception on two antenna ports
-----------------------------------

A receiver that measures the angle of arrival (interface specification,
section 5.12) takes some segments of an STS frame on a second antenna
port. The port of each segment is given in the following table, where R
is the port on which the preamble and the SFD are received and O is the
other port.

=====  ==========  ==========
N_seg  Port R      Port O
=====  ==========  ==========
1      0           none
2      1           0
4      0 and 3     1 and 2
=====  ==========  ==========

The receiver changes port in the silent gap of a segment, about 490
samples before its first chip (interface specification, section
5.12.1). The frame on the air is the same as for any STS
frame, so nothing changes for the sender, and a sender cannot tell
whether its frame is received on one port or two.
