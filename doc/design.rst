=====================================
Mirabilite-UWB design description
=====================================

1 Block structure
=================

The block is one synchronous design on i_clk with the synchronous
active-low reset i_rst_n. The host unit (mub_host) owns the registers, the
configuration banks, the frame sequencer and device time. The transmit
path is mub_tx. The receive path is mub_fe, mub_acq, mub_cir, mub_fp,
mub_rake and mub_rx. The secure-ranging unit (rtl/sts) checks STS frames
beside mub_fp on the receive side (mub_sts), and mub_tx holds its own
copy of the unit's chip generator, so transmit and receive share no
STS state. The angle-of-arrival unit (mub_aoa, rtl/aoa) follows mub_sts.
It adds the angle of arrival to the STS result of an AoA frame, passes
the result on to mub_rx and the host, runs the phase calibration and
drives the antenna swap that the host applies to o_ant_sel. Units pass
only the packed structures of mub_pkg, connected by name in mub_top. Each
unit has its own directory below rtl/ and its own file list.

The receive side of STS and AoA frames is shown in the following
diagram.

.. code-block:: text

   mub_fe ──(derotated samples)──► mub_sts ──(sts_res, lag values)──► mub_aoa ──(sts_res, AoA fields)──► mub_rx
                                                                       ▲   │                               │
                                             (AOA_CFG, AOA_CAL, START) │   │ (calibration, antenna swap)   │ (STS and AoA packet fields)
                                                                       │   ▼                               │
                                                                      mub_host ◄───────────────────────────┘
                                                                          │
                                                                          └──► o_ant_sel

2 Time and sample indices
=========================

The device time (o_time of mub_host) is 40 bits in 15.65 ps units. It
advances by 192 every clock, and a load from the register port clears its
low 6 bits, so bits 5:0 are always zero. Bits 39:6 are the sample index of
lane 0 in that clock. Lane k carries the sample index plus k.

Every receive-side index is an ADC-port index. An ADC sample on lane k in
a clock whose device time is t has index t[39:6] + k. The front end
carries that index with its output (mub_smp_s.idx is the index of lane 0),
so a unit never counts its own latency into a time. Every index
comparison is made modulo 2^34, and an index more than 2^33 ahead counts
as behind.

A DAC sample on lane k in a clock whose device time is t leaves the port
at index t[39:6] + k.

3 Unit interfaces
=================

3.1 Settings
------------

cfg (mub_cfg_s) is the active bank with its generation number. It changes
only in the clock in which the host applies a commit. A unit that works on
a frame latches cfg when that frame starts at its input and keeps the copy
until it has finished the frame, so a unit still draining one frame never
sees the next frame's settings. The transmit path latches in the clock of
the start command. The receive units latch in the clock of tl.frame_start.
Rake and rx may still be draining the previous frame then, so they keep a
second copy for the frame that follows.

The host never applies a commit in a clock in which acq_evt.acquired or
tx_cmd.start is high, and never while a frame is in progress. This makes
acquisition win over a commit in the same clock.

live (mub_live_s) holds the registers that retune while a frame is in
progress. Units read them directly. sts_ctrl (mub_sts_ctrl_s) carries
STS_CTRL in the same way to mub_sts.

cfg.sts_mode selects STS frames and cfg.sts_seg their segment count. The
key and the counter values are frame settings, but they travel outside
cfg because only the two generators use them. The host drives sts_tx
with the key and the active TX_V and sts_rx with the key and the active
RX_V (mub_sts_key_s). Each also carries ok, high when STS_READY is set
and the counter has room for the frame's 16 N_seg blocks (interface
specification, section 5.11.1). mub_tx latches sts_tx with cfg at
tx_cmd.start, and mub_sts latches sts_rx at tl.frame_start. The counter
that each latch reads never advances in that clock, because a transmit
advance comes in the clock after the start and a receive advance only
with the result of a frame that has started.

3.2 Host to transmit path
-------------------------

tx_cmd.start in clock c starts the frame of the oldest buffered packet.
Its first sample reaches the DAC port in clock c + TX_LATENCY on lane
tx_cmd.lane, and the following samples fill the lanes in order with no
gap until the frame ends. tx_cmd.drop discards the oldest buffered packet
without sending it (a late delayed start). tx_cmd.abort stops the DAC at
once and drops the rest of the packet owned by the frame in progress. A
packet still being written, or queued for a later start, is kept.

tx_stat reports, in the clock after a start or drop, result_valid with the
result and the packet's octet count. TXR_NO_PACKET refuses a start when no
whole packet is buffered. TXR_BAD_LEN refuses a start whose packet is
shorter than the latched MAC header length, longer than that length plus
1,500 octets, or was cut on write at 1,516 octets. The packet is then
dropped. pkt_ready is high while a whole packet or an error entry is
buffered. busy is high from start to the last sample. done pulses in the
clock in which the last sample is on the DAC port, and aborted pulses
instead when an abort ends the frame.

With cfg.sts_mode set, tx_cmd.start sends an STS frame and reads no
packet. The start gives TXR_OK with 0 octets when sts_tx.ok is set and
TXR_BAD_LEN with 0 octets, sending nothing, when it is clear. The host
advances the active TX_V in the clock of that TXR_OK. The host never gives
tx_cmd.drop for an STS frame, because a drop removes the oldest buffered
packet, and tx_cmd.abort of an STS frame stops the generator and drops no
packet.

3.3 Host to receive path
------------------------

rx_cmd.arm is high while the receiver listens. Clearing it stops a search
but lets a frame in progress finish. rx_cmd.abort (one clock) ends
every receive activity: acquisition state is cleared, an open RX packet
is closed with the abort flag, and rake and rx stop their frame. The
correlator output is ignored until the correlator has refilled.
rx_cmd.restart (one clock) restarts the search after a commit applied
while the receiver only listened. An acquisition in the clock of
rx_cmd.restart wins: the restart is ignored, and the frame uses the
settings latched in that clock, which are already the new bank's.

acq_evt.acquired pulses when a preamble is acquired and the frame starts,
in the same clock as tl.frame_start. sfd_found pulses with tl.sfd.
sfd_timeout pulses when no SFD was found within N_rep + 8 pairs and the
search resumes (a false alarm). released pulses with tl.release_fe, when
the frame's last sample plus one estimate window (1,024 samples) has
passed the front end. For commits the receive frame ends there, or at an
abort, an SFD time-out or a header error.

An STS frame has no header. Acquisition takes its end index as
sfd_idx + 5120 N_seg - 1 at tl.sfd, in place of rxhdr.end_idx, and gives
release_fe by the same rule, and rake does not start on it. rxhdr does
not pulse for an STS frame.

rx_evt reports from the back end: hdr_valid when the PHY header and HCS
of block 0 and the MAC header blocks pass, hdr_err when any of them fails,
frame_done when the frame's packet has been written to the RX buffer,
dropped when a frame could not reserve its trailer, cut when a payload was
cut at the trailer reserve, and the frame's generation.

3.4 Front end to acquisition and rake
-------------------------------------

smp carries three derotated samples per clock with FE_W (8) bits per rail
and the index of lane 0. A rail is four units per ADC step, limited to
+-127, so a full-scale ADC sample of +-31 gives +-124 with no offset or
rotation. fectl from acquisition loads a new NCO frequency
(phase continuous) and holds DC removal and the AGC.

3.5 Acquisition to the estimate
-------------------------------

corr carries, per lane, C_a and C_b of the window that ends at sample
idx + lane:

.. code-block:: text

   C_a[n] = sum over c of a[c] * r[n - 2 (511 - c)]
   C_b[n] = sum over c of b[c] * r[n - 2 (511 - c)]

so for a single path C_a peaks on the two samples that hold the last chip
of a, 1,022 and 1,023 samples after the first sample of a, and C_b peaks
1,024 samples later. The correlator works on both sample phases.

tl, the frame timeline, is broadcast by acquisition:

=============  ================================================================
Field          Meaning
=============  ================================================================
frame_start    one clock, acquisition confirmed, settings latched
pair           one clock per pair from confirmation to the SFD
pair_num       pairs since the acquired pair, which is 0
peak_idx       sample index of this pair's tracked C_a peak (the earlier
               plateau sample for a single path), with peak_frac in 1/64
               sample
sign_valid     sign_neg holds this pair's sign (set for a negative pair)
est_start      with pair, this pair is the first of the channel estimate
freq           carrier-offset estimate, as the NCO word now in use
drift          sampling drift in units of 2^-36 sample per sample: a pair's
               peak moves by 2048 (1 + drift 2^-36) samples per pair, so a
               positive drift moves the peaks later
sfd            one clock, SFD found
sfd_idx        index of the SFD reference on the tracked path: peak_idx of
               the last SFD pair plus 1,026
release_fe     one clock, frame's last sample plus 1,024 samples passed
abort          one clock, the frame was abandoned before its SFD
=============  ================================================================

Bin b of a pair whose tracked a-peak is P holds C_a[P - 256 + b] and the
sign-corrected C_b[P + 768 + b], so the acquisition peak lands at bin 256.

3.6 Estimate to first path and rake
-----------------------------------

est pulses once per frame after the last fold with the peak bin, peak and
noise-floor magnitudes, the anchor (the sample index placed at bin 256 at
the start of the estimate), the bin-offset steps made, the number of pairs
accumulated and the short-estimate and empty flags. win then streams the
magnitudes of the 128 bins ahead of the peak, three per clock, in bin
order from peak_bin - 128, with first on the first beat. fingers carries
the 16 strongest taps, each as its bin and a complex weight scaled so that
the strongest has a magnitude near 2^14.

3.7 First path to the back end
------------------------------

ts pulses once per frame with the RX timestamp (device time of the first
path's SFD reference at the ADC port, less the antenna delay of the
frame's port), the invalid flag and the first path's offset ahead of the
peak in 1/64 sample.

3.8 Rake to the back end
------------------------

sym carries the pilot-corrected symbols of the frame's header and payload,
12 per MCIDS block in position order (1, 2, 3, 5, ..., 15), at most one per
clock, first marking the first symbol of each MCIDS block. amp is the
amplitude that a symbol of unit power has at this output.

rxhdr from the back end gives the index of the frame's last sample once
the header is decoded (valid), and stop when the frame ends early
(a header error). Rake stops its frame at either, and acquisition uses
end_idx for release_fe.

3.9 STS check
-------------

mub_sts takes smp, tl (frame_start, sfd, sfd_idx, drift, abort), cfg,
sts_rx, sts_ctrl, ts from mub_fp and rx_cmd.abort. It correlates the STS
of the frame and gives sts_res (mub_sts_res_s) once per STS frame that
reached its SFD: valid, fail, STS_DIFF, the quality and the RX_V[31:0]
that the frame used. The mub_sts description gives the arithmetic and the
clock of the result, which always comes before tl.release_fe. mub_sts
drops its frame at rx_cmd.abort, tl.abort and tl.frame_start, and
sts_res.valid is never high in the clock of any of them.

mub_rx and the host take the STS result from mub_aoa (section 3.10),
which passes sts_res on unchanged in the same clock in a frame that is
not an AoA frame. In the rest of this section sts_res means that
passed-on result.

The back end writes the trailer-only packet of an STS frame when both ts
and sts_res of that frame have arrived, and takes sts_res only while
that STS frame is open. A packet closed before the result, by an abort or
by the SFD of a next frame, carries ABORTED and STS_FAIL with a zero
STS_DIFF and quality. With
rx_evt.frame_done of every STS packet, the back end gives rx_sts
(mub_rx_sts_s) to the host, which loads RX_STS and RX_STS_CTR from it.
The host advances the active RX_V in the clock of sts_res.valid with fail
clear, whether or not the frame could reserve its trailer.

3.10 Angle of arrival
---------------------

mub_aoa takes cfg, rx_cmd.abort, tl (frame_start, sfd, sfd_idx, abort),
smp (valid and idx), the AoA settings and the calibration start from the
host (mub_aoa_ctrl_s), and from mub_sts the STS result with the lag
values of both ports at the STS path's peak (mub_aoa_lag_s), valid in
the same clock. It gives the STS result, the AoA fields (mub_aoa_res_s)
valid with it, the calibration state (mub_aoa_cal_s) and the antenna
swap. In a frame that is not an AoA frame the result passes in the same
clock with zero AoA fields. In an AoA frame it comes a fixed number of
clocks later, below 100, and still before tl.release_fe. The mub_aoa
description gives the arithmetic, the switch timing and the clocks.
mub_aoa drops a result that it holds at rx_cmd.abort, tl.abort and
tl.frame_start, and its result is never valid in the clock of any of
them.

The back end carries the AoA fields with the STS packet fields and gives
them to the host with rx_evt.frame_done, so the host loads RX_AOA and
RX_AOA_INFO together with RX_STS. The host drives o_ant_sel as the active
bank's port, inverted while the antenna swap is set and the sequencer is
in RX_FRAME. The pin comes from one flop, which the host loads from the
next values of the bank's port, the sequencer state and mub_aoa's swap
(o_ant_swap_nxt).

4 Memories
==========

The units' RAMs are instances of mub_ram_1r1w, which keeps an array of up
to 4,096 bits in flops and builds a larger one from 128 x 64 register-file
macros. Read data appears in the clock after i_rd_en and holds until the
next read. A read and a write of the same address in the same clock are
not allowed in either build, because the macro leaves that read undefined
while the flops return the old word, and the two builds would then differ.
The wrapper's assertion collision_a checks this rule in every instance and
in both builds. A unit that needs the word being written must bypass the
RAM in its own logic, and a unit that does not use the read data of that
clock must hold i_rd_en low. The wrapper has no reset, so every unit holds
both enables low in reset. The elaboration check reads the macros as black
boxes, as synthesis does, so the X of the macro's simulation model does not
reach it.
