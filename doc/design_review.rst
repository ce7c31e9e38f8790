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
the design before release added three cases (section 5). Each finding below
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
