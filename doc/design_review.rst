=====================================
Mirabilite-UWB design review findings
=====================================

1 Scope
=======

The microarchitecture was reviewed against the requirements before design
work began, by working concrete cases through it: operations that meet on
the same state, full queues, errors and resets in mid-operation, and the
budgets. A second review of the plan added six cases, and the channel
estimate readout added later was reviewed the same way. A code review of
the design before release added three cases (section 5), and the plan of
the secure-ranging unit was reviewed before its design work (section
6), as was the plan of the angle-of-arrival unit (section 7). Each
finding below
gives the failing case, its severity, the fix now in the design and the
test or run that covers it. Test names are entries of the lists in
dv/tests/ and run with ``make test-sim TESTS=name``.

2 Findings of the first review
==============================

The findings of the first review are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A first path 6 dB below and 10 ns ahead of the strongest, separated
       from the peak by noise-only bins, is missed by a search that stops
       at the first gap, so the strongest path is timed about 3 m late.
     - High
     - The first-path search takes the earliest position in a
       programmable window ahead of the peak where two adjacent bins
       exceed the noise-scaled threshold, gaps allowed, then interpolates
       about that path's local maximum.
     - fp_multipath, fp_chain_multipath, top_loopback_first_path, and
       make target-ts-multipath (doc/results.rst)
   * - 2
     - Under RX back-pressure a maximal frame fills most of the RX buffer
       and the next frame's trailer finds no room, so packets merge or the
       receiver stalls.
     - High
     - Trailer space is reserved at SFD detection, the payload is cut with
       a flag at the reserve, and a frame that cannot reserve its trailer
       is dropped whole and counted.
     - rx_backpressure, rx_cut_drop
   * - 3
     - An early SFD during the channel estimate adds about 260 bins of a
       negative pair with the wrong sign and leaves an odd pair count, and
       an add-in-place RAM cannot undo it.
     - High
     - Two-pair groups are summed in a group bank and folded into the main
       bank only once the following pair is known positive, behind a
       sign-latency delay of 408 samples. An early SFD leaves an exact sum
       of whole groups and the SHORT_EST flag.
     - cir_early_sfd, cir_groups, acq_early_sfd
   * - 4
     - A 2,100-octet packet into the 2,048-octet TX FIFO blocks the port
       before TLAST and every later start is refused.
     - Medium
     - The write side cuts a packet at 1,516 octets, keeps TREADY high,
       discards through TLAST and marks the entry, so the start reports
       BAD_LEN.
     - tx_model_bad_cut, tx_lengths, top_tx_bad_length
   * - 5
     - An abort of a silent listen activates a timed commit armed 8 ms
       ahead of its time.
     - Medium
     - An abort applies only a boundary-mode commit. A timed commit stays
       armed, and interface.rst section 5 states the outcome when the
       abort and the commit time meet in one clock.
     - host_commit, host_corner, ctrl_timed_abort
   * - 6
     - In the longest frame at +-20 ppm the preamble's drift estimate is
       about 1.7 ppm uncertain, so fingers slip over 3 samples and the
       CRC-32 fails.
     - High
     - The carrier offset is refined every pair with phase-continuous NCO
       updates, and the pilot loop's frequency state, divided by the
       carrier ratio, corrects the drift rate during header and payload.
     - rake_loop (pilot loop closing the drift), acq_cfo_pos, acq_cfo_neg,
       integ_offset_limit (+-40 ppm), integ_longest (16 MAC header and
       1,500 payload octets at rate code 0 behind 128 pairs, devices 40 ppm
       apart)
   * - 7
     - Drift entered the timestamp three times (tracked SFD index, bin
       steps and an explicit correction), about 1 ns at 40 ppm.
     - High
     - The timestamp is built from one anchor with the drift applied once
       and the bin steps added back.
     - fp_formula, fp_chain_drift, make target-ts
   * - 8
     - A bin step between the a and b halves of one pair puts R_aa and
       R_bb one sample apart, leaving sidelobes near -44 dB.
     - Medium
     - Bin steps are made only between two-pair groups.
     - cir_step
   * - 9
     - A coarse carrier offset from two pairs only unwraps wrongly in about
       0.2 % of frames, putting the NCO 487.5 kHz off.
     - High
     - The coarse step is averaged over the halves of both a and b for at
       least four pairs and used only to unwrap the fine estimate.
     - acq_cfo_pos, acq_cfo_neg, integ_offset_limit,
       integ_offset_limit_negative
   * - 10
     - Back-to-back responses lose their first 3.6 preamble pairs when the
       front end is released only at the trailer.
     - Medium
     - The front end and acquisition re-arm when the frame's last sample
       plus one estimate window has passed, while rake and rx drain under
       their own latched settings.
     - rake_back_to_back, rx_b2b, top_loopback_rates (continuous receive),
       ctrl_reconfig_short

3 Cases of the second review
============================

The cases of the second review are given in the following table. Every
case held for the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - With 40 ppm between devices and N_cir = 8 the accumulated peak
       already holds the drift up to the mean time of its segments, and
       adding the drift over the whole span again biases the timestamp by
       about 300 ps.
     - High
     - The drift is applied only from the mean time of the folded segments
       to the SFD reference, and the mean bin-offset step of those groups
       is added back.
     - fp_chain_drift (a copy of fp that counts the drift twice fails it
       by 17 to 19 units)
   * - R2
     - The coarse carrier estimate at -15 dB per sample is about 40 kHz
       RMS, so a rejection limit of +-319.5 kHz restarts about half of the
       valid frames at the edge of the range.
     - High
     - The coarse estimate serves only to unwrap, and the search restarts
       only beyond about +-560 kHz.
     - acq_cfo_pos, acq_cfo_neg (+-319.5 kHz at -15 dB per sample),
       integ_offset_limit_negative
   * - R3
     - A commit between writing a packet and starting it changes the MAC
       header length, so a length checked on write is wrong at the start.
     - High
     - Packets are limited only to 1,516 octets on write. The length is
       checked against the frame's latched MAC header length at the start,
       and a failing packet is dropped with BAD_LEN.
     - top_tx_commit_length, tx_model_bad_long, tx_model_bad_short
   * - R4
     - After an HCS failure the frame both ends (front end re-armed) and
       keeps decoding a payload of false length.
     - High
     - An HCS failure is a header error everywhere. Rake and rx stop the
       frame, only the flagged trailer is sent and the front end re-arms.
     - rx_errors
   * - R5
     - The outcome of a transmit start during reception is undefined.
     - Medium
     - An accepted start takes priority, aborts any receive frame (its
       packet is closed with the ABORTED flag) and keeps its programmed
       time (interface.rst section 5).
     - host_corner
   * - R6
     - An abort could discard a packet that is still being written for a
       later frame, leaving every later start one packet off.
     - High
     - An abort drops only the unread remainder of the packet owned by the
       frame in progress. Packets being written or queued are kept.
     - tx_abort, top_tx_abort

4 Review of the channel estimate readout
========================================

The readout of the estimate through the register port (interface
specification, section 5.10) adds a path from the host to the estimate
banks. Its cases are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A host read that meets the estimate's own bank reads or writes
       corrupts either the readout to the first-path unit and the rake or
       the bin returned.
     - High
     - A read is accepted only while the estimate is readable, from the
       end of its readout to the next acquisition, when the banks are
       idle. An assertion in the estimate unit checks that a host read
       never meets a bank update, write or readout read.
     - cir_readout, and the assertion in every test that runs the
       estimate unit
   * - E2
     - A read waiting on its bin while the next frame is acquired returns
       a bin of the new estimate.
     - Medium
     - The bin is requested in the first access clock and returns four
       clocks later. The first bank write of a new frame comes at least
       one pair (683 clocks) after acquisition, so the read returns the
       old bin, as the specification states.
     - cir_readout (frame start 0 to 3 clocks after a read)
   * - E3
     - A reset during a read with wait states completes the access in
       reset or returns a bin captured before it.
     - Medium
     - PREADY stays low in reset. After reset the estimate is not
       readable, so the waiting access completes in the first clock with
       PSLVERR and zero data.
     - host_cir
   * - E4
     - An estimate stopped before its first pair leaves the banks of an
       earlier frame, which would be read as this frame's estimate.
     - Medium
     - CIR_INFO.VALID is set only for an estimate of at least one folded
       group (case C3 of section 5).
     - ctrl_cir_readout, cir_readout
   * - E5
     - APB accesses were specified without wait states, so a master or a
       proof that assumes none breaks on the read with wait states.
     - Low
     - Only CIR_RE has wait states, at most eight clocks, and the register
       port section says so. The register-port proofs exclude it and bound
       its wait.
     - host_cir, make formal (apb)

5 Cases of the code review before release
=========================================

The code review of the landed design found the cases given in the
following table. C1 concerns every memory, C2 acquisition and C3 the
channel estimate.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A read and a write of one address in one clock of a mub_ram_1r1w
       instance. The macro returns an undefined word and the flop build
       the old word, so the two builds could differ with no check
       failing. The same undefined read was the source of the
       elaboration check's warnings on RAM read data.
     - Medium
     - The wrapper asserts in both builds and every instance that no
       read meets the write address. A unit that needs the new word
       bypasses it in its own logic, and one that does not use the read
       data holds its read enable low. No instance needed either, and
       the estimate banks assert their own access spacing. The
       elaboration check reads the macros as black boxes.
     - ram_traffic, ram_collision_flops, ram_collision_macro, and every
       test list, in which the assertion is active
   * - C2
     - Device B listens in continuous mode after a rate-0 frame whose
       header fails its HCS. A track on the failed frame's data section
       that lies within 4 samples of the next preamble's a peak runs
       into that preamble with the old pair count, and the good frame
       is lost. At a low detection threshold tracks on the data section
       also gave false SFDs and trailer-only packets.
     - Medium
     - A new preamble whose peak lands on the tracked peak ends the
       track (own peak over 32 times the threshold after one under 4
       times). An SFD is accepted only when each of its eight pairs
       keeps at least half the track's running level.
     - acq_capture_aligned, acq_hdr_gap, acq_sfd_level, top_rx_hdr_gap.
       top_rx_hdr_gap_low, at a detection threshold of 3.0, still finds
       one false SFD in about 330 data-section tracks and is a known
       issue
   * - C3
     - The receiver is armed late and the SFD stops the estimate after 1
       or 2 pairs, before the first two-pair group is folded. The open
       group went to the first-path unit, the rake fingers and the
       register port, and its a and b cross terms do not cancel (8 to
       11 dB over the sidelobe bound at the top level).
     - Medium
     - The open group is never read out. Such a frame gets an empty
       estimate, as a stop at the first pair does: SHORT_EST and
       TS_INVALID, the rake's single default finger and CIR_INFO.VALID
       clear. CIR_INFO.GROUP is removed and its bit is reserved.
     - cir_early_sfd_golay, cir_early_sfd, top_rx_short_est,
       top_rx_short_est_group, ctrl_cir_readout

6 Review of the secure-ranging unit
===================================

The plan of the secure-ranging unit (STS frames, air interface
specification, section 12) was reviewed before its design work in the
same way, against the requirements and the released design. Its cases
are given in the following table. A row whose test does not exist yet
says so.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An STS frame is aborted while segment 1 is on the air. The counter
       advanced only at the end of a sent frame, so the next frame sends
       the same counter blocks again, and a recording of the first frame
       predicts its chips.
     - High
     - TX_V advances by 16 N_seg with the transmit path's TXR_OK for the
       start, whatever the frame's later end, so an aborted frame has
       used its blocks.
     - host_sts (a started STS frame aborted, and an abort in the start
       clock), top_sts_abort
   * - S2
     - A TX start is accepted while an STS frame is received, and the
       receiver finds its SFD in the clock of tx_cmd.start. With one
       counter, the transmit frame latched the value before the receive
       advance and sent the blocks that the peer was sending.
     - High
     - Separate counters TX_V and RX_V. The transmit frame uses TX_V,
       and RX_V advances only with a passing result, never at an SFD.
     - host_sts (transmit frames leave RX_V and receive frames TX_V, the
       SFD of an STS receive frame in the clock of tx_cmd.start with TX_V
       and RX_V checked clock by clock, a passing receive result in the
       clock of the TX command and in the clock of its start), make
       formal (host_sts: each counter moves only by its own load or
       advance)
   * - S3
     - Three devices share one key and one counter. One misses a reply,
       stays behind and then sends blocks that another device has
       already sent. A plain preamble and SFD, or a false SFD, also
       advanced the counter with no check.
     - High
     - Software puts a sender identifier in V[127:32], so each sender has
       its own counter space. RX_V advances only on a frame that passes,
       and RX_STS_CTR reports the counter that a frame used, so software
       can resynchronise.
     - top_sts_back_to_back, top_sts_mismatch (counters behind and
       ahead, another sender identifier), top_sts_attack (a plain
       preamble and SFD ahead of the frame)
   * - S4
     - A late, refused or aborted STS start drops the oldest buffered
       data packet, which belongs to a later frame, and an STS start
       with an empty queue is refused with NO_PACKET.
     - High
     - An STS frame never reads, drops or frees a queue entry. A late
       start writes LATE and a refused start BAD_LEN, both with zero
       octets.
     - host_sts (late and aborted waiting STS starts give no drop and
       zero octets), tx_sts_queue and tx_sts_abort (refused and accepted
       STS starts with and without buffered packets, aborts in every part
       of an STS frame), top_sts_then_data
   * - S5
     - One noise-free path. The STS offset from sfd_idx was compared with
       the preamble first path measured from the estimate's peak bin,
       which is 256 in one frame and 257 in the next, so STS_DIFF moved by
       a whole sample and left out the timestamp's corrections and its
       half-sample term. A frame with an invalid timestamp passed.
     - High
     - The STS first path is a time in the timestamp's units with a
       fixed alignment term (mub_sts description, section 5.3),
       STS_DIFF is its difference to the RX timestamp, and a frame with
       TS_INVALID fails.
     - test_single_path_every_fraction of the reference model's
       test_sts_rx.py (64 fractions, N_seg 1 and 4, within 4/64 sample of
       the true time), sts_rx_clean, sts_rx_ts_invalid, top_sts_link
   * - S6
     - Devices 40 ppm apart. The STS peak lies at the mean time of its
       chips, up to 0.43 sample after the SFD reference at N_seg 4, so
       STS_DIFF carried up to 28/64 sample of drift.
     - High
     - The drift from tl.drift is removed over the mean chip offset
       (mub_sts description, section 5.3). The peak loss of 0.5 to 1.3 dB
       from the spread over the frame is not corrected.
     - test_drift_correction of the reference model's test_sts_rx.py
       (+-40 ppm, N_seg 1 and 4), top_sts_link_port1 (40 ppm, four
       segments)
   * - S7
     - A clean frame at high SNR. The sequence's own sidelobes against a
       noise mean over 16 lags exceeded a factor of 16 on about 7 % of
       frames, which then took an early first path.
     - High
     - The noise reference is the received energy E, the exact
       expectation of the power at an empty lag, and a lag must also
       reach the largest power shifted right by STS_FLOOR.
     - make target-sts on commit 4505a55: no early STS path in 500
       honest frames at -15 and +20 dB per sample (doc/results.rst,
       section 6.2)
   * - S8
     - A first path 40 samples ahead of the strongest. The preamble
       search finds it, but the STS lags -32 to +15 do not reach it and
       its power raised the noise lags, so an honest frame failed.
     - Medium
     - The lags are -56 to +7 with no noise lags. A frame whose preamble
       first path lies more than 56 samples ahead fails, and FP_WINDOW
       should be at most 56 bins for STS frames.
     - sts_rx_far_path (FP_OFFSET one unit past the lag window),
       top_sts_fp_window (a first path 60 samples ahead with FP_WINDOW
       64)
   * - S9
     - An abort in segment 2 left the back end waiting for an STS result
       that never came, so the output stalled, or a late result passed to
       the next frame.
     - Medium
     - mub_sts drops its frame at rx_cmd.abort, tl.abort and
       tl.frame_start. The back end takes a result only inside its own
       frame, and an aborted packet carries ABORTED and STS_FAIL with a
       zero STS_DIFF and quality.
     - host_sts (a result in the clock of rx_cmd.abort is discarded),
       sts_rx_abort and sts_rx_abort_readout (aborts in the correlation
       and the read-out), top_sts_abort
   * - S10
     - A counter is written, a commit requested and then replaced by a
       second request, and the written mark is lost. An advance in the
       clock of a commit application had no stated outcome.
     - Medium
     - Written flags are ORed into the pending bank by each request and
       cleared when the commit is applied. An advance in that clock acts
       on the old value and is overwritten by a loading commit
       (interface specification, section 5.11.5).
     - host_sts (a replacing request keeps the load, an abort in the
       start clock meets a commit application, and a write, a read and a
       request in the clock of an advance), and the proof host_sts of
       make formal (written flags, loads and advances, bounded at depth
       6)
   * - S11
     - STS_SEG code 3 was let into the bank and treated differently by
       transmit and receive, against the rule that the banks hold no
       setting out of range.
     - Medium
     - Code 3 is a range error at the register port (PSLVERR). The
       generator asserts that it never reaches a start.
     - host_limits (STS_SEG 3 refused with and without STS_MODE, and not
       refused when its byte is not strobed), top_sts_regs
   * - S12
     - A long session or a badly chosen counter wraps V[31:0] and repeats
       every block.
     - Medium
     - A frame may run only when V[31:0] + 16 N_seg is at most FFFFFFFF.
       Otherwise the start is refused or the frame fails, and
       ERROR.STS_LIMIT is set. The counter never wraps.
     - host_sts (the last frame below the limit, then the refusal),
       sts_gen_seg2_limit (generator at the last counter value allowed),
       top_sts_commit
   * - S13
     - After a reset the key is zero, and STS frames run under a key that
       anyone can compute.
     - Medium
     - STATUS.STS_READY needs a loaded key and both counters loaded with
       it or later. Without it a start is refused and a frame fails, and
       ERROR.STS_KEY is set.
     - host_sts (STS_READY after reset and after partial loads, refusals
       with ERROR.STS_KEY), top_sts_regs
   * - S14
     - The register fields, resets, word lengths and edge rules (zero
       energy, the last lag, the peak for the quality) were not given,
       so two implementers would differ.
     - Low
     - The interface specification, sections 5.2 and 5.11, and the
       mub_sts description, sections 5 and 7, give them.
     - test_regs_header.py of make test-model (mub_reg_pkg against
       sw/mub_regs.h), host_sts (reset values and fields)
   * - S15
     - Found after the plan was fixed. A sender without the key puts a
       weak copy of a plain preamble and SFD 55 samples ahead, so the
       preamble first path is reported 55 samples early. In the STS it
       sends sample pairs b, -b aligned with the receiver's chip pairs.
       Every pair sum at lag zero is then zero, so the energy reference
       taken at lag zero holds only noise, while every odd lag carries
       large random power. Lag -55 passes the threshold, STS_DIFF is near
       zero and the frame passes, 55 samples (about 16 m) short. Energy
       placed only in the gap before the chips, which lags -56 to -1 read
       and lag zero does not, works the same way.
     - High
     - The energy reference is the larger of the two parity sums of the
       squared pair sums over every pair start that any lag reads
       (mub_sts description, section 4.1). It bounds the mean power of
       every lag whatever the signal, so such a frame fails except by
       chance.
     - sts_rx_cancel_pairs, sts_rx_gap_energy, top_sts_attack_field
       (both forms behind a copy 55 samples ahead), and
       test_signals_off_the_chips_find_no_path of the reference model's
       test_sts_rx.py

7 Review of the angle-of-arrival unit
=====================================

The plan of the angle-of-arrival unit (interface specification, section
5.12) was reviewed before its design work against the requirements, the
released design and the secure-ranging unit. The reviewer worked the
cases below from the documents, without simulation. Its findings are
given in the following table. The tests named in it passed in make
test-sim at commit a7c829b (unit_aoa, host_aoa and rx_aoa), 5d31259
(unit_sts) and 6a6815a (the top_aoa and top_sts tests, on a clean
copy), and in the
reference model's pytest suite at a7c829b.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - One clean path at a fractional delay of half a sample. Both ports
       were read at t_f, the leading lag, 9.5 dB below the peak. With
       port O's cable 0.5 ns longer, O's path moves by one lag and its
       value at t_f holds only sidelobes and noise, while the STS check
       passes and the angle is reported as valid.
     - High
     - Both instances are read at t_m, the peak lag of the STS first
       path. The two ports' signal paths must match within a quarter
       sample (interface specification, section 5.12.1), and ANT_DELAY
       does not correct the phase.
     - test_port_delay_difference_loss and
       test_noise_free_angle_from_the_correlations of the reference
       model's test_aoa.py, sts_rx_aoa_* (lag values of both instances
       at t_m against the model, sts_rx_aoa_late_peak and
       sts_rx_aoa_last_lag at the end of the window), top_aoa_angles_n2,
       top_aoa_angles_n4 and their _port1 forms (MAG1 against MAG0). No
       test has a cable delay between the ports
   * - A2
     - Port O is disconnected, or a jammer sends only during the O
       segments. Instance R passes, so the angle of noise is reported as
       valid, and a calibration run with LOAD writes a biased phase.
     - High
     - mub_sts also checks port O's lag at t_m against port O's own
       energy reference with the frame's STS_THRESH (other_ok).
       AOA_INVALID is set when it fails, and only valid frames count in
       a calibration run.
     - aoa_random and aoa_edges (other_ok clear gives AOA_INVALID and
       zero fields), aoa_cal_log2n (invalid frames between the counted
       ones do not count), sts_rx_aoa_other_noise,
       sts_rx_aoa_other_weak, sts_rx_aoa_seg1 and top_aoa_other_port (port O dead, STS passes, AOA_INVALID)
   * - A3
     - A frame that is not an AoA frame. Its STS result, delayed by one
       clock in the AoA unit, met an abort in the next clock and was
       discarded, so RX_V did not advance where it does today. In AoA
       frames the RX_V advance and the packet could follow different
       results.
     - Medium
     - The AoA unit passes the STS result on in the same clock in a
       frame that is not an AoA frame. In an AoA frame every consequence
       of the STS result follows the passed-on result, and an abort
       before it closes the frame as before the STS result (interface
       specification, sections 5.12.2 and 5.12.5).
     - aoa_random and aoa_edges (results of other frames in the same
       clock, zero AoA fields), aoa_clear, rx_aoa, top_aoa_commit,
       top_aoa_abort, top_aoa_no_sts and every top_sts test
   * - A4
     - theta = +30 degrees. The plan gave port 1 a later delay and a
       leading phase, which contradict each other, so two channel models
       would give opposite angles.
     - Medium
     - One geometry (AoA unit description, section 7). Port 1 lies at
       +d, its delay is shorter by (d / lambda) sin(theta) / f_c and its
       phase leads, and both channel models follow it.
     - test_port_taps_follow_the_geometry and
       test_noise_free_angle_from_the_correlations of the reference
       model's test_aoa.py, top_aoa_angles_* (-60 to +60 degrees, both
       frame ports)
   * - A5
     - A calibration run of equal phases. COHERENCE divided the
       CORDIC's x output by the gain once instead of twice and read 421,
       so every run with a mean phasor longer than 0.605 read 255.
     - Medium
     - COHERENCE = min(255, floor(X C / 2^(n + 30))) with C =
       6,186,701, which is 256 times the mean phasor's length (AoA unit
       description, section 5).
     - aoa_cal_log2n and aoa_cal_meet against the model,
       test_coherence_formula and
       test_coherence_of_equal_and_spread_phases of the reference
       model's test_aoa.py, top_aoa_calibration
   * - A6
     - LOG2N = 12 wraps the 26-bit sums after 1,244 frames. A write of
       LOG2N during a run could leave the run waiting for a count it has
       passed, so BUSY never dropped.
     - Medium
     - LOG2N and LOAD are latched at START, and values 9 to 15 act as 8.
     - aoa_cal_log2n, aoa_cal_meet (LOG2N and LOAD written in every clock
       but the start), host_aoa (LOAD and LOG2N as written, 15
       unclamped), test_calibration_run_states of the reference model's
       test_aoa.py, top_aoa_regs
   * - A7
     - START in the clock of a frame's sum, START in the clock of a
       completion, a frame with no packet and a frame that began before
       START had no stated outcome.
     - Medium
     - A table of outcomes (interface specification, section 5.12.5).
       Results count by the clock in which they are passed on.
     - aoa_cal_meet (START in the computation, the output clock, between
       completion and done and in the done clock), host_aoa (LOAD
       against a write of AOA_CAL, DONE after START, a completion in the
       START's access clock and in the cal_start clock),
       top_aoa_calibration, top_aoa_regs
   * - A8
     - RX_AOA loaded straight from the AoA unit changed before RX_STS
       and for a frame with no packet, and could not show an aborted
       packet.
     - Medium
     - The back end carries the AoA fields with the STS packet, and the
       host loads RX_AOA, RX_AOA_INFO and RX_STS together from the clock
       after rx_evt.frame_done. AOA_INVALID and AOA_CLIP are bits 25 and
       26 of RX_STS.
     - host_aoa (the registers load in the clock after the packet, hold
       without one, zero for other frames), rx_aoa (trailer fields, an
       abort before and after the result, a close by the next SFD),
       top_aoa_abort and every top_aoa test
   * - A9
     - The half-turn start negated a prescaled -2^30 into an overflow,
       a 180 degree error. The conjugation, the CORDIC width, the table,
       the rule at y = 0 and the width of c15 were not given, so the
       model and the RTL could differ bit for bit.
     - Medium
     - Port-numbered lag values with no conjugation, a prescale to 30
       bits, a 33-bit CORDIC with its table and rules, and c15 unsigned
       (AoA unit description, section 4).
     - aoa_random, aoa_edges, aoa_clear and aoa_model_files, bit for bit
       against the model, and the arithmetic tests of the reference
       model's test_aoa.py (test_half_turn_after_prescale_fits_the_datapath,
       test_vectoring_cordic_hand_trace,
       test_zero_vector_follows_the_iterations and others)
   * - A10
     - Two segments with a residual carrier offset of 1.8 kHz. The
       5,120 samples between the O and R segments give up to 3.3
       degrees of PDoA, with a sign that depends on the frame's port.
     - Medium
     - Not cancelled by the design. The interface specification
       (section 5.12.1) states the budget and recommends four segments,
       whose pattern cancels the linear part.
     - test_residual_carrier_offset of the reference model's test_aoa.py
       (605 units of PDoA with the port's sign for two segments, none
       for four), make target-aoa on commit b2e734f at N_seg 2 with both
       frame ports (doc/results.rst, section 8.2)
   * - A11
     - An ordinary STS frame. Instance O, idle, took no chips, and an
       assertion of equal takes would fire. A mask that gated the takes
       would shift the chips of instance R.
     - Medium
     - The mask gates only the accumulation of lags and energy. Both
       instances run in every STS frame (STS unit description, section
       4.4).
     - test_masked_correlation_and_energy of the reference model's
       test_aoa.py, every sts_rx test (instance O's lags and energy,
       zero in a frame that is not an AoA frame) with the assertions
       takes_equal_a and done_equal_a
   * - A12
     - A TX start during an O segment. o_ant_sel stayed on port O for
       about two clocks of TX_SEND.
     - Low
     - The host applies the swap only in RX_FRAME, so o_ant_sel is on
       the bank's port from the clock after the TX command's access
       clock.
     - host_aoa (the swap only in RX_FRAME, the bank's port in the clock
       of tx_cmd.start, assertion a_tx_on_own_port), top_aoa_tx_start
   * - A13
     - The way port O's lag is read was not given, and a third read-out
       would leave little margin to tl.release_fe.
     - Low
     - Both lag values reach the AoA unit with the STS result (STS unit
       description, section 5.6). With the timestamp on time the AoA
       result comes at most 249 clocks after the last needed sample,
       against about 339 to tl.release_fe (AoA unit description,
       section 6).
     - every frame test of unit_aoa (69 clocks exactly), every
       sts_rx_aoa test (lag values in the clock of the STS result), and
       every top_aoa test, which needs the packet
   * - A14
     - The drift-correction K of a masked segment set, the quality bound
       and the miss rate of an AoA frame of two segments were not given.
     - Low
     - The STS unit description gives K for every mask, the bound with
       N_R segments and the expected miss rate (sections 5.1, 5.3 and
       5.4).
     - test_drift_k_of_segment_sets of the reference model's
       test_aoa.py, sts_rx_aoa_seg2_* and sts_rx_aoa_seg4_* (a random
       drift with K of 16,383 and 21,503 in ts_sts)
