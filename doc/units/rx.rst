==============================
mub_rx receive back end
==============================

1 Structure
===========

The back end takes the pilot-corrected symbols of the RAKE (sym), inverts
the CCDM block spreading through the transpose of the codeset, demaps the
symbols to bits, descrambles them, decodes and checks the header and the
payload, and writes one packet per frame into the RX buffer, from which
the AXI4-Stream port reads. It is built from the leaf modules given in the
following table.

================  ==========================================================
Module            Function
================  ==========================================================
mub_rx_ccdm       symbol collection into a double buffer, transpose product
mub_rx_demap      max-log soft demapper, bit serializer
mub_rx_parse      descrambler, PHY header checks, HCS, CRC-32, octets,
                  frame length and end_idx
mub_rx_buf        packer, trailer reserve, closer with the link-quality
                  divider, RX buffer, descriptors, stream output
mub_rx            frame contexts, decoder control, rxhdr and rx_evt
================  ==========================================================

The widths used in the datapath are given in the following table.

===================================  =======  ==============================
Quantity                             Bits     Format
===================================  =======  ==============================
Symbol rail (sym.re, sym.im)         16       signed
Amplitude reference (sym.amp)        16       unsigned
Transpose sum x per rail             22       signed, 64 terms of 16 bits
LLR                                  24       signed
Link-quality numerator               40       unsigned, sum of LLR magnitudes
Link-quality denominator             32       unsigned, sum of amplitudes
RX buffer word                       32       512 words, mub_ram_1r1w
Symbol buffer word                   256      eight symbols, 32 words
===================================  =======  ==============================

The read and write enables of both RAMs are gated with i_rst_n, so
neither RAM is accessed while the unit is held in reset, also in the
first clock after a random start state.

Neither RAM reads the address that it writes in the same clock (design
description, section 4). The RX buffer is read only for packets that
have been closed, which lie behind the write pointer, and a full buffer
takes no write. The transpose engine reads the block that is not being
collected, and the overrun that would break this is caught by
ccdm_keeps_up_a (section 2).

2 CCDM inverse
==============

Symbols are accepted from the first sym.first after the SFD of the frame
and counted in MCIDS blocks of 12. Position k of MCIDS block g is output
n = 12 g + k of the CCDM block, as in the air interface specification,
section 8.1. Eight consecutive outputs form one 256-bit word of the symbol
buffer, so a CCDM block fills 12 words. The buffer holds two blocks. While
one block is collected the previous one is read by the transpose engine.

The engine forms, for every column i = 8 a + m that carries a symbol
(i mod P = 0),

.. code-block:: text

   x[i] = sum over r = 0..7, j = 0..7 of  H[r][rev3(m xor j)] * y[8 ((a + r) mod 12) + j]

which is the transpose product C^T y of the air interface specification,
section 7.2, with H the 8 x 8 Sylvester Hadamard matrix. No codeset table
is stored. The sign of every term comes from popcount(r AND rev3(m xor j)).
One word (eight terms) is read and summed per clock in a three-level adder
tree, and the eighth read completes an output, so a block takes 768 / P
clocks against 1,365 1/3 clocks on air. The output is not divided by 64.
An output leaves the engine 6 clocks after its last read. Block 0 and
block 1 are always decoded as header blocks (quarter-rate BPSK). A later
block waits until the PHY header has been checked, which selects between
the header rate and the frame's rate.

The latencies of the back end are given in the following table, with b the
bits per symbol of the block. They hold while the engine is idle when a
block completes, which is always the case at the air rate.

=============================================  =========================
From, to                                       Clocks
=============================================  =========================
Last symbol of a block, its last bit decoded   768 / P + 13 + b
Last symbol of a frame, evt.frame_done         768 / P + 40 + b
Last HCS bit decoded, rxhdr.valid              2
=============================================  =========================

A block that completes while the engine still reads the buffer it would
overwrite is an overrun. It cannot happen at the air rate and is caught by
an assertion (ccdm_keeps_up_a).

3 Soft demapping
================

For a noise-free symbol of the integer constellation value p (air
interface specification, section 6.2) and prespreading gain G_P, the
transpose sum is x = amp * p * G_P / 640, where amp is sym.amp of the last
symbol of the block. The header blocks (G_4 = 80) therefore give
x = 16 amp for a BPSK bit, and the full-rate payload (G_1 = 40) gives
x = amp * p / 16.

LLRs are max-log values in the simplified piecewise-linear form, in the
units of x. A positive LLR means bit 0. For the in-phase rail (the
quadrature rail is alike) they are given in the following table.

=========  ==================  ==========================================
Mapping    Bit                 LLR
=========  ==================  ==========================================
BPSK       b0                  x
QPSK       b0                  x
16-QAM     b0                  x
16-QAM     b1                  T - abs(x), with T = 5 amp
64-QAM     b0                  x
64-QAM     b1                  T - abs(x), with T = floor(79 amp / 16)
64-QAM     b2                  abs(abs(x) - T) - floor(79 amp / 32)
=========  ==================  ==========================================

The thresholds are the midpoints between the integer levels (80 for 16-QAM,
79 and 39.5 around it for 64-QAM) scaled as above. They are computed once
per block from amp by a shift and a constant multiply. A bit is the sign of
its LLR, and an LLR of zero gives bit 0. The bits of a symbol leave the serializer one per clock in
transmit order (in-phase bits first).

4 Link quality
==============

The link quality in trailer word 2 is

.. code-block:: text

   Q = min(255, floor(8 * sum |LLR| / sum amp))

where both sums run over every demapped bit of the frame, header and
payload sections with their padding, and amp is the amplitude reference
of the bit's block. Q is the mean LLR magnitude in units of amp / 8. It is
computed when the packet is closed, by a restoring division of two clocks
a step, and it is 0 when no bit was demapped. The noise-free values of the
payload mappings are given in the following table. A frame mixes the value
of its header bits (128) with that of its payload bits, weighted by their
numbers. Noise lowers Q.

====  ================  =====================
Code  Mapping           Noise-free Q
====  ================  =====================
0     BPSK, {1,0,0,0}   128
1     BPSK, {1,0}       91
2     BPSK, {1}         64
3     QPSK              45
4     16-QAM            30
5     64-QAM            23
====  ================  =====================

5 Header and payload
====================

The 24 bits of block 0 form the PHY header, unscrambled, and feed the HCS
register. The header is invalid when the rate code is 6 or 7, the MAC
header length is over 16 or the payload length is over 1,500. From block 1
on, every bit is descrambled with the sequence of the air interface
specification, section 3.4, counted from the first MAC header bit. MAC
header octets are held in registers. After the 16th HCS bit the
register is compared with the received HCS. When they match, rxhdr.valid
and evt.hdr_valid pulse, the held octets are released to the packer, and
the payload follows. The payload bits feed the zlib CRC-32, the 32 bits
after them are compared with it, and the padding is ignored. The frame
ends with the last bit of block N_h + N_p - 1.

rxhdr.end_idx is set with rxhdr.valid and holds until the next one. It is

.. code-block:: text

   end_idx = tl.sfd_idx + 4096 (N_h + N_p) - 1   (mod 2^34)

with N_h from the MAC header length and N_p = ceil((8 L + 32) / B). N_p is
found without a divider as floor(w / 3) or floor(w / 9) by a reciprocal
multiply. It is exact for every length from 0 to 1,500 at every rate.

An invalid header or an HCS mismatch is a header error. rxhdr.stop and
evt.hdr_err pulse, the decoder stops, and the packet holds only the
trailer with HDR_INVALID or HCS_ERR. A CRC-32 mismatch sets CRC_ERR, and
the packet keeps its payload.

6 RX buffer and stream
======================

The buffer is 512 words. A frame reserves its four trailer words at
tl.sfd. The reservation succeeds when the free words, less the
words already reserved, are at least four and fewer than eight packets
are queued or reserved. Otherwise the frame is dropped whole: evt.dropped
pulses, nothing is written, and the decoder still runs so that rxhdr
reaches rake and acquisition.

Octets are packed four to a word, MAC header first. A full word is written
only while the free words exceed the reserved words. The first word that
does not fit cuts the payload, evt.cut pulses, the CUT flag is set and no
later word of the frame is written. At the end of the frame the closer
writes any partial word, computes the link quality and writes the four
trailer words. The packet is then queued with its word count, the
o_rx_tkeep of its last data beat and its TUSER bit, and evt.frame_done
pulses with the frame's generation.

The output side is store and forward. It takes one queued packet at a
time and reads the RAM into a two-beat output stage, so a full-rate
packet streams without gaps while i_rx_tready is high. The output stage
adds two words of capacity once a packet is being read. o_rx_tvalid is
gated by i_rst_n. A maximal frame (16 + 1,500 octets) takes 383 words with
its trailer.

7 Frame control
===============

Two frame contexts hold the generation and antenna port of cfg, the
short-estimate flag of est and the timestamp, invalid flag and first-path
offset of ts. The acquisition context is loaded at tl.frame_start and
cleared by tl.abort and rx_cmd.abort. At tl.sfd it is copied into the
decode context, which the trailer uses. est and ts go to the frame that
is waiting for them: est to the acquisition context while it is valid, ts
to the decode context until it has one, because ts always follows the
SFD of its frame. A ts outside a decoded frame is ignored, and a frame
closed before its ts arrives carries TS_INVALID.

The decoder closes a frame in the cases given in the following table.

=============================  ====================================
Cause                          Trailer flags
=============================  ====================================
Last block decoded             CRC_ERR when the CRC-32 failed
Invalid PHY header             HDR_INVALID
HCS mismatch                   HCS_ERR
rx_cmd.abort                   ABORTED, data decoded so far
tl.sfd of the next frame       ABORTED, data decoded so far
=============================  ====================================

SHORT_EST, TS_INVALID and CUT are added in every case. A frame that
reached tl.sfd without a reservation produces no packet in any case.

7.1 STS frames
--------------

An STS frame (cfg.sts_mode set at tl.frame_start, air interface
specification, section 12) has no header or payload. Its contexts also
hold the STS flag and the counter value i_sts_ctr (RX_V[31:0] of the
host), both latched at tl.frame_start. At its SFD the decoder does not
run. It waits instead for the frame's timestamp and its STS result
(sts_res from mub_sts), and closes the frame when both are in. A result
that arrives while no STS frame waits for one is ignored. The packet holds
only the four trailer words, with the fields given in the following table.

=================  ==========================================================
Field              Value in an STS frame
=================  ==========================================================
header fields      0 for the rate code, MAC header length and payload length
STS_DIFF           sts_res.diff, word 1 bits 31:20
quality            sts_res.quality in place of the link quality, which is
                   not computed
STS_FAIL           sts_res.fail, or set when the frame closes without a
                   result
=================  ==========================================================

A frame closed by rx_cmd.abort or by the next SFD before its result
carries ABORTED and STS_FAIL with STS_DIFF and the quality at zero. With
evt.frame_done of an STS packet, o_sts gives its STS_FAIL flag, STS_DIFF,
quality and counter value to the host, which loads RX_STS and RX_STS_CTR
from it. A frame that could not reserve its trailer gives no packet and
no o_sts.

7.2 AoA frames
--------------

A frame is an AoA frame when cfg.sts_mode and cfg.aoa_mode are both set
at tl.frame_start (interface specification, section 5.12). The contexts
latch this flag with the STS flag. The STS result then comes from the AoA
unit together with its AoA fields (i_aoa, valid with i_sts_res.valid),
and the frame takes both in the same clock. The trailer fields of an STS
packet that carry the AoA result are given in the following table.

=================  ==========================================================
Field              Value in an STS packet
=================  ==========================================================
AOA_CLIP           i_aoa.clip, word 1 bit 16 (bit 0 of the rate code, which
                   is zero in an STS frame)
ANGLE              i_aoa.angle, word 3 bits 15:0 (the payload length field
                   and the two bits above it)
AOA_INVALID        i_aoa.invalid, flags bit 8
=================  ==========================================================

The fields of an AoA frame are taken only when the packet closes with its
result and without ABORTED. A packet closed by rx_cmd.abort or by the next
SFD, before or after the result, and a packet closed without a result carry
AOA_INVALID with zero AoA fields. The packet of an STS frame that is not an
AoA frame, and every data packet, has all AoA fields and AOA_INVALID clear,
whatever i_aoa holds. AOA_MODE without STS_MODE therefore changes nothing.

With evt.frame_done of an STS packet, o_aoa gives the packet's AoA fields
(PDOA, ANGLE, MAG0, MAG1, AOA_CLIP and AOA_INVALID) to the host, valid with
o_sts.valid. PDOA, MAG0 and MAG1 travel with the trailer record for this
purpose and are not written into the packet. The assertion
aoa_frame_agrees_a checks that a result taken by an STS frame marks the
same kind of frame as its context, and aoa_invalid_zero_a that an invalid
AoA result has zero fields.

8 Verification
==============

The unit testbench (dv/unit/rx) builds every frame from the air interface
specification on its own: PHY header, HCS, scrambler, Gray mapping,
prespreading, the codeset from its closed form (checked for C^T C = 64 I),
DAC scaling and clipping. Its model is checked against the worked HCS and
scrambler examples of the specification. It drives sym with amp drawn from
400 to 2,047 and Gaussian noise of 4 per rail at amp = 1,024 (scaled with
amp), together with tl, est and ts. A receiver of its own (integer
transpose product, the LLRs of section 3, descrambler and checks) predicts
every packet. With little noise it must agree with the transmitted frame.
Every packet is checked against the predicted octets, flags and link
quality (exactly), the trailer fields, end_idx and the events. Symbols
come at the air rate in rx_b2b_air and with compressed gaps (a block
every 768 / P + 40 clocks) elsewhere. The tests are listed in
dv/tests/unit_rx.yaml and run with make test-sim TESTS=unit_rx. Their
scenarios are given in the following table.

=================  ==========================================================
Test               Scenario
=================  ==========================================================
rx_rates           every rate with payloads of 0, 1, random and 1,500 octets
rx_mhr             MAC headers of 0 to 16 octets
rx_errors          rate codes 6 and 7, MAC header over 16, payload over
                   1,500, HCS and CRC-32 errors, each followed by a good frame
rx_backpressure    random i_rx_tready from 5 % to 95 %
rx_cut_drop        sink stalled: a maximal frame, a cut frame with its exact
                   length, dropped frames, the eight-packet limit
rx_abort           abort before the SFD, in the header and in the payload,
                   symbols ending early with the next SFD closing the frame
rx_b2b             next frame started during the last block of the previous
rx_b2b_air         the same with symbols at the air rate
rx_reset           reset in mid-packet and mid-frame, traffic after it, from a
                   random initial state
rx_noise           16-QAM and 64-QAM with noise of 55 per rail at amp = 1,024,
                   payload bit errors and CRC-32 failures as predicted
rx_sts             STS frames with a passing and a failing result, an abort
                   before the result, the result ahead of the timestamp, an
                   invalid timestamp and a close by the next SFD, between
                   data frames with a result sent during their decode. The
                   trailer fields and o_sts are checked against the values
                   driven
rx_aoa             AoA frames with valid, clipped and invalid results, an
                   abort before the result, the result ahead of the
                   timestamp with and without an abort before the
                   timestamp, a close by the next SFD, STS frames that are
                   not AoA frames given stray AoA fields, and data frames
                   with AOA_MODE set. The trailer fields, the flags and
                   o_aoa are checked against the values driven
=================  ==========================================================

The BER of the demapper against a floating-point receiver is not measured
here. That target belongs to the top-level tests.
