==================================
Mirabilite-UWB top-level test plan
==================================

1 Testbench
===========

The top-level testbench (tb_top, file list dv/tb/tb.f) holds two instances
of mub_top, device A and device B, each with its own clock, reset, APB4
master, transmit stream source, receive stream sink, DAC monitor, gain
amplifier and ADC. Device A's DAC reaches device B's ADC through one
channel model and device B's DAC reaches device A's ADC through another.
Expected transmit values come from the reference model's vectors
(dv/scripts/gen_tx_vectors.py), which a test writes into its build folder
before the simulation. Every random draw comes from the testbench's own
generator, seeded by the run's seed, so a run is reproduced exactly by its
seed in either simulator.

1.1 Clocks and device time
--------------------------

Each clock has the period 3.0048 ns / (1 + ppm 10^-6) with its offset set
by +ppm_a and +ppm_b. Edges are placed from ideal real-valued instants,
so the mean period holds the offset although each edge is rounded to the
1 ps time precision. The channel models use the ideal instants, never the
rounded ones. Device B's first edge follows device A's by up to two
clocks, drawn from the seed.

The testbench keeps its own copy of each device's time. It is zero in
reset and in the clock in which reset rises, steps by 192 every clock and
follows a CMD.TIME_LOAD write in the clock after its access clock. The
DAC monitor stamps every sample with this time plus 64 per lane.

1.2 Agents
----------

The agents and their stimulus are given in the following table.

===================  ==========================================================
Agent                Behaviour
===================  ==========================================================
APB4 master          Write, read and read-expect tasks. Each access starts
                     after 0 to 3 random idle clocks, drives random PPROT and
                     checks PSLVERR against the expected value. No PREADY
                     within 64 clocks fails the test.
Transmit source      One beat per call, held until TREADY. A beat follows a
                     gap of 1 to 4 clocks with probability 0.2 and a gap of
                     30 to 300 clocks with probability 0.01. Idle beats carry
                     random data, keep and last.
Receive sink         TREADY high with probability 0.7, and a stall of 50 to
                     500 clocks with probability 0.002 per clock. A held beat
                     that changes or is withdrawn fails the test.
DAC monitor          Captures every lane with its device time, checks that
                     invalid lanes carry zero, that a frame fills the lanes in
                     order with no gap, that RF transmit enable is high and
                     the antenna select constant while samples are valid.
===================  ==========================================================

1.3 Analog models
-----------------

The DAC is a zero-order hold at 998.4 MS/s. The analog path is a Gaussian
low-pass filter with its -3 dB point at 250 MHz, which is a 500 MHz RF
bandwidth. The combined response of one held sample is tabulated at 1/256
sample from 3 samples before its start to 4 samples after, and it is
interpolated linearly at each of the receiver's sample instants. A delay
that changes by a fraction of a sample therefore changes the ADC samples.
Each sample is held from its DAC-port time, so with a single path the
centre of a held sample reaches the ADC half a sample (32 time units)
after its DAC-port time plus the path delay.

The channel is a list of taps, each with a delay and a complex gain,
normalised to unit total power. The single-path case has one tap with a
random phase. The multipath case draws taps 1 to 3 ns apart with Rayleigh
amplitudes under an exponential power decay (+taps, +decay_ns). Every tap
must be at least 15 ns long, so that the DAC samples a receive instant
needs have already been captured. The carrier offset is a phase ramp at
carrier ratio x 998.4 MHz x (ppm_tx - ppm_rx) 10^-6 with a random start
phase. The sampling offset follows from the two clocks.

The receive tests (dv/tb/tb_top_rx.svh) replace device A's DAC as the
source of the channel into device B. The source relays A's DAC with a gain
per frame, or plays frames from sample files. Frames that the device's own
transmitter refuses to send (invalid header fields, a wrong HCS or CRC-32)
are written by dv/scripts/gen_rx_fault_vectors.py from the reference
model, together with the flags and data octets that the interface
specification gives for them. The source logs the sample index at which
every frame starts, and the expected RX timestamp follows from it through
the channel's first tap and device B's clock. After the last whole frame of
a group, these tests also read B's channel estimate and check it as
section 6 describes.

White Gaussian noise is added to each sample at the per-sample SNR given by
+snr_db. The SNR is the preamble's power at the DAC (100, from chips of
amplitude 10) over the complex noise power per sample.

The gain amplifier follows gain = -30 dB + 1 dB x o_gain. After a change
of the gain word the gain moves linearly in dB to its new value over
40 ns. The ADC rounds to the nearest integer and clips at -32 and +31.

1.4 Second antenna port
-----------------------

The angle-of-arrival tests give the channel into device B a second antenna
port. Port 1 lies d = 0.5 wavelength from port 0 on the side of positive
angles, and every tap has an angle theta from broadside. Following the
AoA unit description (section 7), a tap reaches port 1 earlier by
(d / lambda) sin(theta) / f_c, at most 62.6 ps at a carrier ratio of 8,
and its baseband phase at port 1 leads that at port 0 by
2 pi (d / lambda) sin(theta). Each port multiplies its signal by its own
fixed RF phase and gain. The carrier, the delay change and the phase are
taken from the same f_c, carrier ratio x 998.4 MHz.

Device B's o_ant_sel selects the port that reaches its ADC through a
switch model. The testbench samples o_ant_sel at the rising edge that
ends the clock in which it shows a new value, as it does o_gain, and from
that edge the ADC input fades linearly from one port to the other over
50 ns. A change is therefore complete 53 ns after o_ant_sel moves, well
inside the 432 samples that the interface specification (section
5.12.1) leaves before the correlator reads the new port. Noise is added
once per sample after the switch.

With the second port off, which is the default, the channel computes
exactly what it computed before the port was added. The ADC samples of
both devices in top_loopback, top_sts_link, top_sts_link_port1 and
top_sts_abort on seed 1 were compared line by line with those of the
testbench before the change (+adc_dump_a, +adc_dump_b) and were equal.
top_model_check checks the port's phase and lead against the formulas
above and the switch's fade at its midpoint.

2 Checkers
==========

The following checks run in every top-level test.

=============================  ================================================
Check                          Rule
=============================  ================================================
Reset ports                    From the second clock of reset through the
                               clock in which it rises, PREADY, TX TREADY, RX
                               TVALID, o_irq and both RF enables are low, the
                               DAC is idle with zero samples and o_gain holds
                               one known value. The first clock is exempt
                               because a synchronous reset acts at its end.
Whole or flagged               Every RX packet ends with four full trailer
                               beats, its data beats are full but the last,
                               TUSER is set on the last beat exactly when a
                               flag is set, and an unflagged packet holds the
                               MAC header and payload octets that its trailer
                               states, with valid header fields. The packet of
                               an AoA frame carries ANGLE in place of the
                               payload length and AOA_CLIP in bit 0 of the
                               rate code, AOA_INVALID comes on no other packet,
                               and flag bits 15 to 9 are zero.
Trailer generation             The generation of every RX packet was in force
                               in the testbench's bank model during the frame.
TX time                        Every TX status record of a delayed start
                               reports the programmed time with bits 5:0
                               cleared. An immediate start reports the time
                               given by interface specification section 5.7
                               from its access clock, with TX_LATENCY of 12
                               clocks. Every sent frame also reports the time
                               at which its SFD reference was seen at the DAC.
                               The antenna time adds the port's delay.
TX generation                  Every TX status record carries the generation,
                               port and result that the bank model predicts
                               for its command.
Bank read-back                 After each commit, STATUS.GEN and the ACT
                               registers match the bank model.
Channel estimate               After every good frame on a channel that the
                               test declares single-path, the receiver's
                               estimate is valid, holds the bank's N_cir pairs
                               in the main bank, and no bin outside the path's
                               main lobe exceeds the bound of section 6. This
                               check runs in the single-path tests only.
Watchdog                       A run stops and fails after +max_cycles clocks
                               of device A (3,000,000 unless set).
=============================  ================================================

The bank model applies a boundary commit at once while no transmit frame
is in progress, and at the end of the frame seen at the DAC otherwise.

3 Tests
=======

The tests are listed in dv/tests/top.yaml and run with
``make test-sim TESTS=top``. Each is given in the following table with
the requirement or design-review finding it covers. Cover points are
counted by the testbench and printed at the end of every run, and a test
fails when a point listed in its +cover plusarg was not hit.

===========================  ==============================================  ===============================  ===========================
Test                         Checks                                          Covers                           Cover points
===========================  ==============================================  ===============================  ===========================
top_tx_rates                 DAC stream bit-exact against the model for      Requirement 1, frame chain       tx_rate_0 to tx_rate_5,
                             every rate, immediate starts on lane 0, TX                                       tx_lane_0, txs_result_0,
                             time from the start's access clock, and a                                        commit_in_tx_frame
                             commit requested in mid-frame at random
top_tx_nrep                  N_rep of 64 and 128                             Requirement 2, preamble          tx_nrep_64, tx_nrep_128
top_tx_mhr                   MAC headers of 0, 1, 15 and 16 octets           Requirement 1, HCS               tx_mhr_0, tx_mhr_1,
                                                                                                              tx_mhr_15, tx_mhr_16
top_tx_lengths               Payloads of 0, 1 and 1,500 octets               Requirement 1, CRC-32            tx_len_0, tx_len_1,
                                                                                                              tx_len_1500
top_tx_longest               1,500 octets at rate 0 with N_rep 128           Corner case, longest frame       tx_rate_0, tx_nrep_128,
                                                                                                              tx_len_1500
top_tx_delayed               SFD reference at the programmed time on each    Requirement 3, delayed transmit  tx_lane_0 to tx_lane_2,
                             lane, with both antenna ports, and the TX                                        txs_antenna_0,
                             status and antenna times                                                         txs_antenna_1, txs_delayed
top_tx_late                  Start in the past and inside the pipeline       Corner case, delayed transmit    txs_result_1, txs_result_0
                             lead is not sent and reports LATE, and the      programmed in the past
                             next frame is bit-exact
top_tx_wrap                  Device time wraps between a delayed frame's     Corner case, device time         tx_time_wrap, txs_delayed
                             first sample and its SFD reference              wrapping mid-frame
top_tx_bad_length            Packet cut on write with TREADY high, short     Design review, finding 4         txs_result_2,
                             and over-long packets, a start with no                                           txs_result_3, txs_result_0
                             packet, then a good frame
top_tx_commit_length         A commit between writing and starting a         Requirement 4, safe              txs_result_3, txs_result_0
                             packet judges its length under the new bank     reconfiguration
top_tx_abort                 Abort on air stops the DAC within 3 clocks      Requirement 4, abort             abort_in_tx_frame,
                             of its access clock, abort of a waiting                                          txs_result_4, txs_result_0
                             delayed start, ABORTED records, IRQ, a kept
                             packet, then a good frame
top_tx_reset                 Reset in mid-frame, an APB access and a TX      Requirements, reset under        reset_in_tx_frame,
                             beat in the first clock after reset, then a     traffic                          access_after_reset,
                             frame                                                                            txs_result_0
top_tx_randinit              A frame from a random two-state start           Requirements, random initial     tx_rate_4, txs_result_0
                                                                             state
top_loopback                 A to B on one path at rate 3: payload, CRC-32,  Build order, end-to-end loop     rx_rate_3
                             trailer fields, flags and link quality
top_loopback_rates           The same at every rate, with the devices at     Requirement 5, ±20 ppm           rx_rate_0 to rx_rate_5
                             -20 and +20 ppm and the receiver in
                             continuous mode
top_loopback_rates_single    The same at 20 dB SNR, with the receiver        Requirement 5, ±20 ppm           rx_rate_0 to rx_rate_5
                             re-armed for each frame
top_loopback_multipath       A to B over four taps with an exponential       Acceptance, multipath channel    rx_rate_2
                             power decay of 5 ns at 10 dB SNR
top_loopback_first_path      A to B with a first path 6 dB below and 10 ns   Corner case, weak first path     rx_rate_3
                             ahead of the strongest
top_rx_abort                 Abort of B in mid-payload closes its packet     Requirement 4, abort             rx_rearm_after_abort,
                             with the ABORTED flag, and with RX_REARM B                                       rx_abort_in_frame,
                             listens again within 333 clocks                                                  rx_flag_4
top_rx_reset                 Reset of B in mid-frame, an APB access and a    Requirements, reset under        reset_in_rx_frame,
                             TX beat in its first clock after reset, no      traffic                          access_after_rx_reset
                             packet for the cut frame, then a good frame
top_rx_back_to_back          Two frames from A into B in continuous mode at  Design review, finding 10,       rx_back_to_back_earliest,
                             rates 2 and 4, the second 20 dB stronger and    requirement 5, AGC               rx_agc_step_rate_2,
                             started by a TX_START one clock after the                                        rx_agc_step_rate_4
                             earliest access clock that A accepts. B clips,
                             its gain word falls by 17 to 23, and both
                             packets are whole with their own generation
                             (a commit requested during the first frame)
                             and a timestamp within half a sample of the
                             SFD reference's arrival
top_rx_back_to_back_window   The same with the second frame starting 512     Design review, finding 10        rx_back_to_back_in_window,
                             samples after the first one's last, inside                                       rx_agc_step_rate_2,
                             the estimate window                                                              rx_agc_step_rate_4
top_rx_back_to_back_edge     The same at rates 3 and 5 with 16-pair          Design review, finding 10        rx_back_to_back_in_window,
                             preambles, the second frame starting 1,000                                       rx_agc_step_rate_3,
                             samples after the first one's last, so that                                      rx_agc_step_rate_5
                             it reaches B about when B listens again
top_rx_back_to_back_short    The same as top_rx_back_to_back with 16-pair    Invariant, whole or flagged      rx_back_to_back_earliest,
                             preambles. The second frame gives one packet                                     rx_agc_step_rate_2,
                             if B found its SFD, whole or flagged                                             rx_agc_step_rate_4
top_rx_errors                Frames with rate code 6 and 7, MAC headers of   Interface specification 4 and    rx_error_header_invalid,
                             20 and 31 octets and payload lengths of 1,501   5.9, requirement 1, HCS and      rx_error_hcs, rx_error_crc,
                             and 16,383 (each with a good HCS), a wrong HCS  CRC-32                           rx_good_after_errors,
                             and a wrong CRC-32 played into B. Trailer-only                                   rx_error_chain
                             packets flagged HDR_INVALID or HCS_ERR, the
                             whole payload with CRC_ERR, the header's
                             fields in the trailer, RX_COUNTS and
                             IRQ_STATUS after each, then a good frame
                             whole. Four of the frames are then played
                             again with no gap between them
top_rx_backpressure          RX TREADY held low over four frames. The first  Design review, finding 2,        rx_cut, rx_dropped
                             is whole, the second cut at the word that the   interface specification 4
                             buffer rules of interface specification
                             section 4 predict, with CUT, the other two
                             dropped and counted, with ERROR.RX_CUT and
                             RX_DROPPED. After release the held packets
                             leave in order and a last frame is whole
top_rx_backpressure_edge     The same with three frames whole, leaving six   Design review, finding 2         rx_cut, rx_dropped
                             words free, the fourth cut to the words left
                             after its trailer and the fifth dropped
top_rx_backpressure_count    The same with ten short frames: one being       Interface specification 4        rx_dropped
                             sent, eight waiting behind it and the tenth
                             dropped by the packet limit although words
                             are free
top_rx_backpressure_random   TREADY high with probability 0.002 over four    Design review, finding 2         none
                             1,500-octet frames. Packets in order, each
                             whole or a cut prefix of the sent octets, and
                             packets plus drops equal to the frames
top_rx_partial_word          RX TREADY held low. A 1,504-octet packet        Interface specification 4        rx_dropped
                             leaves 134 words free, and the second frame's
                             partial last word leaves exactly the four-word
                             reserve free. That packet is whole with TKEEP
                             0x3 on its last data beat, and the third frame
                             is dropped
top_rx_partial_word_below    The same with the second frame one word         Interface specification 4        rx_dropped
                             shorter, whole with TKEEP 0x7
top_rx_partial_word_above    The same with the second frame one word         Interface specification 4        rx_cut, rx_dropped
                             longer. Its full words leave only the reserve
                             free, so its partial word does not fit and the
                             packet is cut after 130 words with CUT and
                             TKEEP 0xF
top_rx_drop_header           RX TREADY held low until a whole and a cut      Interface specification 4 and    rx_drop_header_error,
                             frame leave no room for a trailer, then frames  5.9                              rx_cut, rx_good_after_drop
                             with rate code 7, a payload field of 1,501 and
                             a wrong HCS. Each leaves no packet, adds one
                             dropped frame and one header error but no
                             delivered frame to RX_COUNTS, sets
                             ERROR.RX_DROPPED and IRQ_STATUS.RX_HDR_ERR
                             but not RX_DONE, and B listens again. After
                             release the held packets leave as predicted
                             and the next frame is whole
top_rx_drop_header_count     The same with nine short frames filling the     Interface specification 4 and    rx_drop_header_error,
                             packet queue instead of the words, then rate    5.9                              rx_good_after_drop
                             code 6 and a wrong HCS
top_rx_hdr_gap               A rate-0 frame with a wrong HCS and its whole   Design review R4, acquisition    rx_error_hcs,
                             payload section on air (payloads of 20 and 500  on a data section                rx_hdr_gap_clocks,
                             octets) played into B in continuous mode, then                                   rx_hdr_gap_pairs
                             a good frame after gaps of 900, 4,096 and
                             8,192 samples. The failed frame gives one
                             trailer flagged HCS_ERR with TUSER and no
                             packet comes from its data section. RX_COUNTS
                             shows two frames delivered and one header
                             error. The good frame is acquired by its
                             preamble pair 5 and delivered whole with its
                             timestamp and the generation of a commit made
                             after the header error. Its flags are those
                             that its acquisition pair gives (SHORT_EST
                             when it leaves N_cir pairs or fewer before the
                             SFD)
top_rx_hdr_gap_low           The same with DET_THRESHOLD at 3.0, so that B   Design review R4, acquisition    rx_error_hcs,
                             opens many more tracks on the data section. A   on a data section                rx_hdr_gap_clocks,
                             known issue (section 4)                                                          rx_hdr_gap_pairs,
                                                                                                              rx_hdr_gap_track_at_preamble
top_rx_short_est             B in single mode with N_cir 16, armed late      Design review, finding 3         rx_short_est_taken_4 to
                             into a 24-pair preamble so that the SFD stops                                    rx_short_est_taken_7,
                             the estimate after 7, 6, 5 and 4 pairs,                                          cir_sidelobe_check
                             counted from the acquisition seen on o_irq.
                             SHORT_EST, a main-bank estimate of the whole
                             groups folded before the SFD (6, 4, 4 and 2
                             pairs), read whole within the sidelobe bound,
                             the payload and the timestamp
top_rx_short_est_group       The same with 2 and 1 pairs taken, when no      Design review, finding 3 and E4  rx_short_est_taken_2,
                             group is folded: SHORT_EST and TS_INVALID, the                                   rx_short_est_taken_1
                             payload, CIR_INFO.VALID clear and a CIR_RE
                             read refused
top_commit_timed             A timed commit while idle applies at its time   Requirement 4, timed commit      commit_timed_idle,
                             (COMMIT interrupt within 6 clocks, never                                         commit_timed_in_frame
                             early), and one due in mid-frame waits for
                             the frame's end
top_regs                     Reset values, PSLVERR with zero data on         Interface specification 5.1      apb_error_response
                             unmapped addresses and read-only registers,
                             byte strobes, on both devices
top_model_check              CRC-32 check value, normal draws, pulse         Testbench models                 none
                             partition of unity, fractional delay,
                             carrier offset, noise power, amplifier and
                             ADC
top_sts_link                 Three STS frames of one session from A to B     Design review, S5                sts_tx_seg_0,
                             with one segment at 20 dB, 20 ppm apart, the                                     sts_pass_seg_1,
                             last one started with TX_START_AT and its SFD                                    sts_rx_antenna_0,
                             reference checked against the programmed time.                                   sts_tx_delayed
                             Every packet is trailer-only with STS_FAIL
                             clear, STS_DIFF within the timestamp check's
                             half-sample slack, RX_STS and RX_STS_CTR
                             loaded and both counters advanced
top_sts_link_port1           The same with four segments at 0 dB, both       Design review, S6                sts_tx_seg_2,
                             devices on antenna port 1, 40 ppm apart                                          sts_pass_seg_4,
                                                                                                              sts_rx_antenna_1,
                                                                                                              sts_tx_delayed
top_sts_link_low_snr         The same with two segments at -5 dB, the first  Secure ranging, multipath        sts_tx_seg_1,
                             path 6 dB below and 10 ns ahead of the                                           sts_pass_seg_2
                             strongest
top_sts_back_to_back         Frames started at once after each other with    Design review, S3                sts_back_to_back,
                             no commit between, every one on the next                                         sts_pass_seg_2
                             blocks of both counters
top_sts_mismatch             A wrong key, B a frame behind and ahead,        Design review, S3, S12 and S13   sts_mismatch, sts_fail,
                             another sender identifier, an unreachable                                        sts_fail_no_path,
                             STS_MIN_QUAL written while the preamble is on                                    sts_fail_quality,
                             air, a receive counter past the limit                                            sts_fail_rx_limit,
                             (ERROR.STS_LIMIT) and a receiver without its                                     sts_fail_rx_not_ready,
                             counter loads (ERROR.STS_KEY) each fail with                                     sts_rx_ctr_kept_on_fail,
                             B's counter kept, then a resynchronised frame                                    sts_ctrl_in_frame,
                             passes                                                                           sts_pass_seg_1
top_sts_commit               Commits without and with counter writes, a key  Design review, S12 and S13       sts_commit_keeps_counter,
                             load alone clearing STS_READY and refusing a                                     sts_commit_loads_counter,
                             start, and a counter without room for the                                        sts_refused_not_ready,
                             frame's blocks                                                                   sts_refused_limit,
                                                                                                              sts_key_clears_ready
top_sts_abort                An abort inside the STS on A, then on B, each   Design review, S1 and S9         sts_abort_tx, sts_abort_rx,
                             followed by a good frame. A's counter keeps                                      sts_tx_ctr_advance_on_abort,
                             its advance, B's packet carries ABORTED and                                      sts_abort_keeps_packet
                             STS_FAIL, and a data packet written before the
                             first abort is sent whole at the end
top_sts_then_data            A late STS start gives LATE with zero octets    Design review, S4                sts_then_data,
                             and advances nothing, then an STS frame and at                                   sts_pass_seg_1, sts_tx_late
                             once a data frame whose packet was written
                             before both
top_sts_attack               An early copy of the preamble and SFD alone, 4  Secure ranging, early copy       sts_attack_flagged,
                             samples ahead of the frame, sets STS_FAIL with                                   sts_fail, sts_fail_tol,
                             STS_DIFF near the copy's lead, the frame                                         sts_attack_strong_copy,
                             without the copy then passes, and a copy twice                                   sts_pass_seg_2
                             as strong 12 samples ahead fails too
top_sts_attack_field         Cancelling chip pairs, then energy in the gaps  Secure ranging, early copy       sts_attack_field_0,
                             alone, in place of the STS chips, each behind                                    sts_attack_field_1,
                             a half-level preamble copy 55 samples ahead,                                     sts_pass_seg_1
                             must fail, then a clean frame passes. A known
                             issue until the STS energy reference is
                             changed
top_sts_fp_window            A first path 60 samples ahead of a path 6 dB    Design review, S8                sts_fail_fp_offset
                             stronger, beyond the STS lags, with FP_WINDOW
                             64, fails on the first-path offset
top_sts_reset                A reset of B, then of A, inside the STS, each   Requirements, reset under        sts_reset_rx, sts_reset_tx,
                             followed by a good frame                        traffic                          sts_pass_seg_2
top_sts_regs                 Reset values of the STS registers, the key      Design review, S11 and S13       sts_seg_3_refused,
                             reading zero, STS_SEG 3 refused with no                                          sts_ready
                             change, and STS_READY with a start refused
                             without it
top_aoa_angles_n2            AoA frames of two segments at -60, -30, 0, +30  Interface specification 5.12.1   aoa_valid_seg_2_port_0,
                             and +60 degrees, B on port 0, 20 dB, 20 ppm     and 5.12.2, design review A4     aoa_switch_seg_2,
                             apart. PDOA, ANGLE, AOA_CLIP, MAG0 and MAG1                                      aoa_angle_minus_60,
                             against the geometry within the budget of                                        aoa_angle_plus_60,
                             section 3.1, the trailer's ANGLE against                                         sts_pass_seg_2
                             RX_AOA, RX_STS and the STS check as in
                             top_sts_link, and o_ant_sel at the port
top_aoa_angles_n2_port1      The same on port 1, 40 ppm apart, with the      Design review A4 and A10         aoa_valid_seg_2_port_1,
                             ports 110 degrees apart in RF phase and that                                     aoa_switch_seg_2,
                             phase written to AOA_CAL                                                         aoa_angle_minus_60,
                                                                                                              aoa_angle_plus_60
top_aoa_angles_n4            The same with four segments on port 0 and the   Interface specification 5.12.1,  aoa_valid_seg_4_port_0,
                             ports -65 degrees apart in RF phase             design review A1                 aoa_switch_seg_4,
                                                                                                              aoa_angle_minus_60,
                                                                                                              aoa_angle_plus_60,
                                                                                                              sts_pass_seg_4
top_aoa_angles_n4_port1      The same with four segments on port 1 at 0 dB,  Interface specification 5.12.1   aoa_valid_seg_4_port_1,
                             40 ppm apart                                                                     aoa_switch_seg_4,
                                                                                                              aoa_angle_minus_60,
                                                                                                              aoa_angle_plus_60
top_aoa_clip                 SPACING 3.0 written while the ports are half a  Interface specification 5.12.2   aoa_clip,
                             wavelength apart: frames at +60 and -60                                          aoa_valid_seg_4_port_0
                             degrees give a sine beyond one, limited with
                             AOA_CLIP in the trailer and RX_STS, and a
                             frame at 10 degrees gives none
top_aoa_calibration          A calibration run with LOAD over eight frames   Interface specification 5.12.4,  aoa_cal_load,
                             on broadside, ports at a random RF phase        design review A5 and A7          aoa_cal_no_load,
                             offset. A frame of another counter inside the                                    aoa_invalid,
                             run fails its STS check and does not count.                                      aoa_valid_seg_4_port_0
                             MEAN, COHERENCE, DONE, AOA_CAL_DONE on o_irq,
                             AOA_CAL_BUSY and AOA_CAL after LOAD, then
                             three angles measured with the calibrated
                             phase and a run of two frames without LOAD
                             that leaves AOA_CAL
top_aoa_nseg1                AoA frames of one segment pass the STS check    Interface specification 5.12.2   aoa_invalid,
                             with AOA_INVALID, zero fields and no port                                        aoa_switch_none,
                             change                                                                           sts_pass_seg_1
top_aoa_mismatch             An AoA frame under a wrong key fails with       Interface specification 5.12.2   aoa_mismatch, aoa_invalid,
                             STS_FAIL and AOA_INVALID while the ports still                                   aoa_switch_seg_2,
                             change, then the right key gives an angle                                        aoa_valid_seg_2_port_0
top_aoa_other_port           A dead antenna on the other port: the STS       Design review A2                 aoa_other_port_dead,
                             check passes, AOA_INVALID is set and a                                           aoa_invalid,
                             calibration run does not count the frame. With                                   aoa_valid_seg_4_port_0
                             the antenna back the next frame completes the
                             run
top_aoa_abort                B aborts an AoA frame of four segments while    Interface specification 5.12.5,  aoa_abort_rx,
                             on the other port. o_ant_sel is on the frame's  design review A8                 aoa_switch_abort,
                             port from the clock after the access clock,                                      aoa_invalid,
                             the packet carries ABORTED, STS_FAIL and                                         aoa_valid_seg_4_port_1
                             AOA_INVALID with zero fields, then a good
                             frame
top_aoa_tx_start             A TX start on B while it receives an AoA frame  Design review A12                aoa_tx_start_port,
                             on the other port. o_ant_sel is on the bank's                                    aoa_switch_abort,
                             port from the clock after the access clock,                                      aoa_invalid,
                             B's frame is sent on it, the receive packet is                                   aoa_valid_seg_4_port_1
                             aborted as above, then a good frame
top_aoa_reset                B reset while on the other port after a         Requirements, reset under        aoa_reset_on_other_port,
                             finished calibration run: no packet, o_ant_sel  traffic                          aoa_access_after_reset,
                             on port 0 of the reset bank, an AOA_CFG read                                     aoa_valid_seg_4_port_1
                             completed in the first clock after reset with
                             its reset value, every AoA register and
                             FRAME_CFG.AOA_MODE back at reset, then a good
                             frame
top_aoa_commit               Commits requested during AoA frames wait for    Interface specification 5.12.5,  aoa_commit_in_frame,
                             the frame's end: the first moves B to port 1,   design review A3                 aoa_fields_zero,
                             the second clears AOA_MODE, so the third frame                                   aoa_valid_seg_4_port_0,
                             is an STS frame with zero AoA fields and no                                      aoa_valid_seg_4_port_1
                             port change. AOA_CAL written during the first
                             preamble applies to that frame
top_aoa_no_sts               AOA_MODE without STS_MODE: a data frame is      Interface specification 5.12     aoa_mode_without_sts,
                             received whole with no port change and RX_AOA                                    aoa_mode_tx_sts
                             zero, and A's STS frame with AOA_MODE set
                             matches the model sample by sample
top_aoa_regs                 Reset values, field masks, read-only AoA        Interface specification 5.2 and  aoa_regs_cal_start,
                             registers, AOA_CAL_CTRL reading START as zero,  5.12.4, design review A6         aoa_mode_bank,
                             START with its byte strobe low, START during a                                   aoa_access_after_reset
                             run, AOA_MODE through the banks, reset ending
                             a run, and on B an AoA register read in the
                             first clock after reset
top_rx_ts_clean              A to B on one noise-free path, redrawn for      Requirement 3, RX timestamp of   rx_ts_clean_frame
                             every frame with a delay of 20 to 30 ns and a   the first path
                             random phase, with B's AGC off and GAIN_MANUAL
                             at unity gain (about 10 ADC steps): every
                             frame delivered whole, with its RX timestamp
                             within half a sample of the arrival of the
                             path's SFD reference
top_rx_weak_first            A to B over two paths, the first 24 or 28 dB    Requirement 3, RX timestamp of   rx_weak_first_frame
                             under the strongest and 10 ns ahead of it, at   the first path
                             20 dB per sample against the strongest path,
                             with B's reset AGC_CTRL and FP_CTRL, in single
                             mode armed about 1,500 clocks before each
                             frame, two frames a level: every frame
                             delivered whole, its RX timestamp within 8/64
                             sample of the first path's SFD reference,
                             FP_OFFSET from the paths' separation to one
                             sample more with the same slack, and RX_TS_LO
                             and RX_TS_HI as in the trailer. The limit is
                             that of the first-path unit's multipath tests
                             (first-path unit description, section 4), with
                             room for the first path's own noise of at most
                             about 1.4/64 sample RMS
top_rx_deep_first            As top_rx_weak_first, with the first path 34    Requirement 3, RX timestamp of   rx_weak_first_frame
                             or 36 dB under the strongest: every frame       the first path, noise-scaled
                             delivered whole, its RX timestamp within 8/64   first-path threshold
                             sample of the first path's SFD reference,
                             FP_OFFSET and RX_TS as there. A first path 38
                             dB under is not tested, because at 20 dB per
                             sample its pairs do not stand over the
                             noise-scaled threshold in every frame
top_rx_ts_low_level          A to B on one noise-free path with B's AGC off  Requirement 3, RX timestamp of   rx_ts_low_level_frame
                             at unity gain and the level set by the          the first path, at the levels
                             channel, six frames at 5.4 ADC steps, 0.884     of a manual gain
                             sample past B's ADC grid and 0.587 rad, and ten
                             at 4 to 8 steps with a random delay and
                             phase: every frame delivered whole, its RX
                             timestamp within half a sample of the path's
                             SFD reference, FP_OFFSET at most 1.5 samples,
                             and RX_TS_LO and RX_TS_HI as in the trailer
top_rx_drift                 A to B on one path at -15 dB per sample with    Rake unit description,           rx_drift_flagged
                             the devices 40 ppm apart and carrier ratio      section 6, slips of every
                             8.0, rate code 3 and 4-octet payloads, 16       finger
                             frames in continuous mode: every packet whole
                             with the sent octets or flagged, one packet at
                             most per frame, RX_COUNTS, and no rake
                             assertion failing on the close slips that the
                             noisy tracked rate gives
top_rx_acq_confirm           A to B on one path at 0.3 ADC step of noise     Interface specification 5.5,     rx_acq_confirm_pair_1
                             per rail, in single mode with GAIN_MANUAL 32    confirmation on pair 1
                             at unity gain. B is reset before each frame
                             and given RX_START in clock 300, and the
                             frame's first sample reaches its ADC in a
                             listed clock N after reset, 0.81 sample past
                             the grid: RX_ACQ in clock N + 1,408 on pair 1,
                             and every frame delivered whole (section 4)
===========================  ==============================================  ===============================  ===========================

The loopback tests run at 10 dB per-sample SNR unless stated otherwise.
+rx_continuous=0 re-arms the receiver with RX_START before each frame
instead of leaving it in continuous mode. +adc_dump_a and +adc_dump_b
write every ADC sample of a device with its device time for offline
analysis.

3.1 Angle-of-arrival checks
---------------------------

The AoA tests (dv/tb/tb_top_aoa.svh) check every packet of device B
against the channel of section 1.4. AOA_CFG stays at its reset value of
2.0, which matches the channel's half-wave spacing. The expected PDoA is
the channel's phase of port 1 over port 0, geometry and RF offsets
together, less the AOA_CAL in force. A valid frame must give a PDOA within
the budget B of it, in 2^-16 cycle:

.. code-block:: text

   B       = 5 sigma + B_cfo + 16 (+ the calibration's own B after a run)
   sigma   = sqrt(2) / sqrt(2 SNR_lag)       (radians, then 2^-16 cycle)
   SNR_lag = L h^2 P_chip / (sigma_n^2 + P_chip / 1400)

L is the number of chips of one port (2,048 per segment on it), P_chip the
mean DAC power of the STS chips, taken from the vector, and h the smallest
mean level of the two samples of a pair sum over every sub-sample delay
of the channel's pulse. sigma_n is the channel's noise per rail, and
P_chip / 1400 stands for the ADC's and the front end's rounding at the
AGC's level. The factor sqrt(2) joins the two ports' independent errors.
B_cfo is 605 for frames of two segments, the 3.3 degrees of PDoA that the
interface specification (section 5.12.1) gives for a residual carrier
offset of 1.8 kHz, and zero for four segments, whose pattern cancels it.
The last term covers the rounding of the CORDIC table.

With P the expected PDoA in 2^-16 cycle, ANGLE must lie between the
arcsines of S (P - B) / 65536 and S (P + B) / 65536, with S the SPACING
written (2.0 unless a test writes another), each limited to +-32,767 /
32,768 as the unit limits the sine, and widened by 24 units for the
square root and the CORDIC. P gives sin(theta) / S when AOA_CAL holds the
ports' RF offset. Apart from the channel, ANGLE must follow from PDOA and
SPACING by the rules of the interface specification (section 5.12.2),
computed in floating point, within 24 units, and AOA_CLIP must follow
exactly from the integer rounding of the sine. MAG1 / MAG0 must lie within
1.068 x 10^(5 s / 20) x (1 + 5 sigma) of one. 1.068 is the largest error of
the max + 3/8 min estimate. s is the largest shift in samples between the
path's places on the two ports' segments, 1/16 sample of port 1's lead plus
the clock drift over 5,120 samples for two segments or 7,680 for four, and
5 dB per sample follows the losses that the AoA unit description (section
3) gives for a quarter and a half sample. A calibration run's MEAN must lie within B of the RF
offset and its COHERENCE must be at least floor(256 cos(2 pi B / 65536))
- 2, because every phasor lies within B of the offset. The trailer's
ANGLE, AOA_CLIP and AOA_INVALID must equal RX_AOA.ANGLE and RX_STS bits
26 and 25, and an invalid or non-AoA frame must give zero fields.

A watch records every change of B's o_ant_sel with the index of the
first clock that shows it. In an AoA frame the changes must be exactly
those of interface specification, section 5.12.1, each in a clock whose
lane-0 index lies from x_s - 493 to x_s - 485, where x_s is computed
from the true arrival of the SFD reference. The spec's window is x_s -
490 to x_s - 488 around the tracked sfd_idx, and 3 samples on each side
are allowed for the tracked index against the true arrival. After an
abort or a TX start on B, o_ant_sel must be on the frame's port from the
clock after the access clock.

3.2 Angle-of-arrival results
----------------------------

``make test-sim`` with the fifteen top_aoa entries and top_model_check
(31 runs) passed on commit 6a6815a with the testbench of ddb151a, and again
on commit 9166bca (the RTL of 3e29f87) with the same results. Over the
88 valid frames of those runs the largest PDoA error was 0.48 of its
budget (top_aoa_angles_n4, seed 1), and the 192 changes of o_ant_sel lay
from 2.5 samples before to 0.5 samples after x_s - 488 of the true SFD
reference, inside the window of section 3.1.

The checks were shown to fail with deliberate test bugs, applied to copies
of the testbench in the build folder and run by hand on
top_aoa_angles_n4, seed 1. These are deliberate test bugs and are not
part of any test list. The runs are given in the following table.

==============  =======================================  ==================================================
Copy            Test bug                                 Result
==============  =======================================  ==================================================
mub_tb_pkg.sv   port 1's phase turned the other way      Failed in every frame, PDOA +28,321 at -60
                                                         degrees against -28,378 within 102, and ANGLE
                                                         outside its range
mub_tb_pkg.sv   the ADC kept on port 0 whatever          Failed in every frame, PDOA near +11,800, which
                o_ant_sel shows                          is a raw PDoA of zero less the AOA_CAL of -65
                                                         degrees
tb_top_aoa.svh  o_ant_sel expected at x_s - 503          Failed in every frame, each change 9.4 to 11.4
                instead of x_s - 512                     samples outside the window
==============  =======================================  ==================================================

4 Known issues and gaps
=======================

The faults that the first runs of this list showed (frames after the
first flagged SHORT_EST or lost, an SFD never found on one seed, and the
RAM wrapper's address assertions firing from a random start) were fixed in
acquisition and in the RAM enables, and every test of the list passes
but top_rx_hdr_gap_low, which is marked as a known issue in
dv/tests/top.yaml (below).
At rate code 5 the payload can still fail its CRC-32 at low per-sample SNR,
which the DAC error floor of the air interface specification, section 11,
and the channel's own inter-chip interference allow.

No STS_FAIL point stands for an invalid preamble timestamp, because no
test makes the timestamp invalid on purpose, so that cause of STS_FAIL is
not checked at the top level. top_sts_attack_field carries a known issue,
because on its first seed a signal sent in place of the STS chips cancels
the correlator's present energy reference, and the frame passes without
the key.

The following items of the angle-of-arrival unit are not checked at the
top level. The AoA unit's own tests compare its arithmetic with the
reference model bit for bit, and the top level compares ANGLE with PDOA in
floating point within 24 units only.

* Calibration requests in the same clock: a START in the clock of a
  result or of a completion, and a write of AOA_CAL in the clock of a
  LOAD. LOG2N values from 9 to 15 are read back but their effect (runs of
  256 frames) is not run.
* A result dropped by tl.abort or the next frame's SFD, and a frame that
  cannot reserve its trailer but counts in a calibration run.
* A delay difference between the two ports' signal paths, multipath and
  a SPACING other than 2.0 and 3.0. The channel's ports differ only by
  the geometry's lead of at most 1/16 sample and their RF phase and gain.
* The tracked sfd_idx is not visible at the ports, so the window of
  o_ant_sel allows 3 samples on each side of the interface
  specification's, and a change one clock late could pass.
* The budget's sigma is computed from the channel's noise and an
  allowance for the converters' rounding, not measured. The largest
  error seen was under half the budget (section 3.2).

The following items are not yet checked in this list.

* The exact clock in which a timed commit applies. The test accepts a
  COMMIT interrupt from the commit time to 6 clocks after it.
* The time by which an abort stops the DAC, which the interface
  specification gives only as "at once". The test allows 3 clocks after
  the abort's access clock.
* The generation of a receive frame at its exact start. The check confirms
  only that the trailer's generation was in force at some time during the
  frame.

top_rx_ts_clean allows half a sample between the RX timestamp and the
path's arrival, as the other top-level timestamp checks do, because the
interface specification gives the timestamp in 1/64 sample but no accuracy
for a noise-free path. A frame timed on a sidelobe four samples early
fails it, while a bias of a few 1/64 sample would pass.

At -15 dB per sample almost no frame of rate code 3 decodes, so
top_rx_drift checks mostly the flags, the counters and the rake's own
assertions, and compares payloads only on the rare good frame. A frame
that B does not deliver there is counted and not failed, because the
requirements judge delivered frames. The same test over two paths at
-11.6 dB per sample and 34 ppm is not in the list, because no seed
brought two slips that close in about 2,700 such frames (two taps of
exponential decay, and the profile of top_loopback_first_path).

In top_rx_errors, B acquires once on the rest of the frame with a 20-octet
MAC header, whose eight further header blocks are still on air after
HDR_INVALID, and counts a false alarm. The interface specification allows
this, and the next frame is received whole.

In top_rx_hdr_gap at commit ef80fc3, B acquires 2 to 6 times on the data
section of the 500-octet failed frame and up to once on that of the
20-octet one, and every such track ends without an SFD (seeds 1 to 6). On
seeds 3 and 5 a track is still open when the good frame arrives, and on
seed 2 B confirms a candidate from the end of the data section on a
sidelobe of the good frame's first pair. In each case B drops the track
and acquires the good frame on its pair 3 or 4. From pair 4 the SFD stops
the estimate after N_cir pairs, so the frame is delivered with SHORT_EST,
as the estimate's stop table gives for that pair. Otherwise the good frame
is acquired on its pair 1 and delivered with no flag. At the final RTL
(commit 70d2620) the test passes on seeds 1 to 3, and top_rx_short_est,
top_rx_short_est_group, ctrl_cir_readout and targets_ts_short pass on
seeds 1 and 2.

top_rx_short_est_group showed that the design read out the group bank for
a frame whose SFD stops the estimate before its first fold, to the fingers
and through CIR_RE, and that its bins exceeded the sidelobe bound by 8 to
11 dB (section 6.6). An open group has no positive pair after it, so its a
and b cross terms do not cancel, and the design review (finding 3) allows
only whole groups. Since commit ac33ddc such an estimate is empty, and the
test passes.

top_rx_acq_confirm places each frame at a fixed offset after B's reset,
and the channel's noise is seeded again in the last clock of that reset,
so a seed and an offset always give the same samples at B. Its offsets
were found by running the test on every N from 720 to 1,039 and from
5,000 to 5,239 with seeds 1 to 4 (2,240 frames). At commit 3663bf9 five
of those frames were confirmed on pair 2, with RX_ACQ 2,091 clocks after
the first sample (N of 755 and 5,106 on seed 1, and 755, 1,011 and 5,107
on seed 3), and were still delivered whole. Every other frame gave RX_ACQ
exactly 1,408 clocks after its first sample, which the test takes as the
expected clock. After the mend of the search at the window close (commit
3dca3c8), and again with the RTL of commit 9907084, the same sweep gave
1,408 clocks and pair 1 for all 2,240 frames, each delivered whole. The sweep is not in the repository, and the
test repeats the late offsets with their neighbours.

The following test is marked as a known issue.

* top_rx_hdr_gap_low sets DET_THRESHOLD to 3.0 times the noise mean. B
  then opens 22 to 30 tracks on the 500-octet data section. At commit
  ef80fc3 it found an SFD on that section in each of the three sequences
  (5 false SFDs in 77 tracks) and sent trailer-only packets flagged
  HDR_INVALID from it, and the rake assertion a_small_motion fired on such
  a track. Acquisition's false-SFD rate on noise (acquisition unit
  description, section 10) does not hold on a data section. The level
  check of the SFD pairs (commit fa19765) lowers the rate, but on the
  final RTL (commit 70d2620) one false SFD remained in about 330 tracks
  over four runs of seeds 1 and 2, with one packet from the data section
  and the assertion firing, so the test keeps its mark. At the default
  threshold no false SFD was seen.

In continuous mode a false alarm after a frame starts a receive frame,
which clears CIR_INFO.VALID before the testbench reads the estimate. This
happens at the lowered threshold, and the estimate of such a frame is then
not checked. top_rx_hdr_gap skips the check only when it has seen an
acquisition after the frame's SFD reference, and says so in its log.

Listen time-outs, turnaround, commits racing acquisition and SFD detection,
aborts in every state and the reconfiguration target are run by the
sequencing testbench (dv/tb/tb_ctrl.sv, list dv/tests/ctrl.yaml). The
timestamp and BER targets are run by dv/tb/tb_targets.sv (doc/results.rst).
The receive loop across rates, lengths, delays and clock offsets on one
clock is run by dv/integ/tb_integ.sv (list dv/tests/integ.yaml).

5 Sequencing tests
==================

The sequencing testbench (dv/tb/tb_ctrl.sv) holds two devices and the
models of section 1, and adds checkers for every packet whole or flagged,
the generation of every packet against the commits applied during its
frame, ports closed in reset and the TX status record against its command. A
commit flips the antenna port, so the clock in which a commit applies is
seen on o_ant_sel. Acquisition and SFD detection are seen on o_irq with one
interrupt cause enabled. Its tests are given in the following table.

=====================  ========================================================  ====================
Test                   Checks                                                    Requirement
=====================  ========================================================  ====================
ctrl_commit_race       a timed commit due before, at and after the clock of      commit at SFD
                       acquisition and at the clock of SFD detection: before     detection, one
                       acquisition it applies when due and the frame carries     generation per frame
                       the new generation, otherwise it applies after the
                       frame and the frame carries the old one
ctrl_wrap              device time wrapping inside a TX frame, inside an RX      time wrapping
                       frame and across a timed commit                           mid-frame
ctrl_agc_saturation    at least 100 clipped samples in the first pair, the       AGC saturating on
                       gain word falls, the frame is delivered with flags 0      the first pair
ctrl_late              delayed starts in the past and inside the pipeline lead   delayed transmit in
                       give LATE records, the next frame is on its sample        the past
ctrl_long_turnaround   1,500 octets at rate code 0 each way with turnaround      longest frame with
                       delay 0, the reply delivered                              immediate turnaround
ctrl_abort_states      an abort in every sequencer state that the port can       abort, 333-cycle
                       reach, with a stalled RX stream, then a good frame 333    re-arm
                       clocks later
ctrl_timed_abort       a timed commit across an abort, and due in the abort's    abort against a
                       clock                                                     timed commit
ctrl_live              live registers written in a payload: the frame stays      live retune
                       whole and the next frame shows the change. Over a first
                       path 6 dB below and 10 ns ahead of the strongest,
                       FP_WINDOW 4 times the next frame on the strongest path
                       and the reset value times the one after on the first
                       path, and a higher AGC_TARGET raises the gain word
ctrl_reset             reset in mid-frame and with a held packet, and an         reset rules
                       access on every port in the first clock after reset
ctrl_reconfig_short    ranging rounds with a random commit before every frame    reconfiguration
                       and all four invariants, a short form of                  target
                       make target-reconfig
ctrl_cir_readout       the estimate read whole at N_cir 2, 8 and 64 with N_rep   estimate readout,
                       at N_cir + 8, then frames with the receiver armed late    single-path
                       so that an early SFD leaves no folded group, and the      estimate
                       register rules of the readout (section 6.4)
ctrl_listen_edge       a clean frame at 25 dB is acquired in clock q after       listen time-out and
                       RX_START, as a first run finds on o_irq. The same frame   RX_STOP against an
                       and noise are then played from reset with q, q - 1 or     acquisition
                       q - 2 as the last clock in LISTEN, ended by
                       LISTEN_TIMEOUT and by RX_STOP. With q the frame is
                       received as in the first run. Otherwise there is no
                       RX_ACQ, RX_SFD, RX_DONE, count or packet, RX_TIMEOUT is
                       set by the time-out alone, and o_rf_rx_en is high in
                       exactly the listening clocks
ctrl_stop_sfd_timeout  RX_STOP while B shows RX_FRAME on a frame that ends in    RX_STOP in a
                       an SFD time-out (a 26-pair preamble against N_rep 16,     receive frame
                       and noise at DET_THRESHOLD 0), in single and continuous
                       mode: B is idle with o_rf_rx_en low from the clock
                       after the time-out, which a boundary commit marks on
                       o_ant_sel, acquires and delivers nothing more and
                       counts one false alarm
=====================  ========================================================  ====================

The REARM state lasts one clock and cannot be reached from the register
port, so no command is tested in it. The end of a receive frame is not
visible at the ports, so a commit waiting on a receive frame is checked to
apply within 1,341 clocks after the frame's last sample arrives, a margin
chosen by the testbench.

6 Channel estimate checks
=========================

6.1 Sidelobe bound
------------------

For a single path the estimate holds the path's pulse in a few bins and,
by the complementary property of the Golay pair, nothing elsewhere but the
correlation of the sample errors with the code (interface specification,
section 5.10). The checker (class mub_tb_cir in dv/tb/mub_tb_pkg.sv) bounds
each rail of every bin outside the main lobe by

.. code-block:: text

   B   = sqrt(B_q^2 + B_n^2)
   B_q = 6 x e_max x sqrt(1024) x N
   B_n = 6 x sigma_n x g x sqrt(1024 N)

where N is CIR_INFO.PAIRS. Every pair adds 512 samples of a and 512 of b
to a bin, one per chip, each with weight +1 or -1, so a pair sums 1,024
sample errors. The factor 6 leaves about 2 x 10^-9 of a Gaussian value
over the bound per rail, under 10^-5 per estimate of 2,048 rail values.

The quantization term takes every sample at its largest error. The front
end delivers four units per ADC step (front-end unit description, section
2). Rounding in the ADC leaves up to half a step on each rail, which the
NCO rotation can move onto one rail as up to 4 / sqrt(2) units, and the
front end's own rounding adds half a unit, so e_max is 3.33 units. On a
noiseless channel these errors are a fixed function of the neighbouring
chips and repeat in every pair, so they are summed over pairs in
amplitude, and only their correlation with the code is taken as that of a
random sequence.

The noise term follows from the set SNR. The channel adds noise of
sigma_n = sqrt(100 / 10^(SNR/10) / 2) DAC steps per rail, and the noise of
separate pairs adds in power. The gain g from a DAC step to an estimate
unit is taken from the peak itself, g = P / (10 x 1024 x N x h_min)
with P the magnitude of the peak bin, so the amplifier setting need not be
known. h_min is the smallest peak sample of one chip (two held samples
through the channel's pulse) over every sub-sample delay. The checker
computes it from the channel model at run time (0.825). The checker takes
sigma_n from the channel model, so a run that sets the noise against
another reference (tb_targets uses the received preamble power, about 70)
gets its own bound. Runs with the channel's noise off have B_n = 0.

The following table gives the bound for the settings that the tests use,
relative to the peak of a single path. The peak is about 387,000 units at
N_cir 8 with the amplifier as the AGC sets it (top_loopback).

==============  ==========  ==========  ============================
Setting         B_q         B_n / peak  B / peak at N_cir 8
==============  ==========  ==========  ============================
no noise        639 N       0           -37.6 dB
40 dB SNR       639 N       -64.9 dB    -37.6 dB
20 dB SNR       639 N       -44.9 dB    -37.0 dB
10 dB SNR       639 N       -34.9 dB    -33.0 dB
-15 dB SNR      639 N       -9.9 dB     -9.9 dB
==============  ==========  ==========  ============================

The peak must also stand clear of the bound by a factor of two, so an
estimate without a path cannot pass.

6.2 Main lobe
-------------

The channel's pulse table spans 3 samples before a held sample to 4 after
it, and a chip is two held samples. A chip's response therefore covers
bins from 3 before to 4 after the chip's first sample, and the peak bin is
one of its two plateau bins, so every bin of the path lies within 4 of the
peak. One bin more is allowed on each side for the sampling drift between
two bin-offset steps, so the main lobe is PEAK_BIN - 5 to PEAK_BIN + 5.

6.3 Readout
-----------

The checker reads CIR_INFO, then walks the bins with one write of
CIR_CTRL and CIR_RE, CIR_IM pairs, and reads CIR_INFO again, which must be
unchanged. A read of one bin takes about 10 clocks, so a whole estimate
takes about 10,000 clocks. The first estimate of every run is read whole
from a random start bin (+cir_full=N raises the count). Later estimates
are read over the 49 bins around the peak and at 48 random bins beyond
them. Besides the sidelobe bound the checker requires that VALID is set,
that PAIRS equals the bank's N_cir (or the pairs of the whole groups of a
short estimate), that no unlisted CIR_INFO bit is set, that every CIR_RE read
completes within 8 wait states and every CIR_IM read with none, that the
rails are sign-extended from 24 bits, that CIR_CTRL shows the bin after
the last one read, that PEAK_BIN holds at least 0.85 of the largest
magnitude read, and that a single path peaks within 4 bins of bin 256.
+cir_dump=FILE appends every bin read to a file for offline analysis.

The estimate is checked in these tests: top_loopback, top_loopback_rates,
top_loopback_rates_single and top_rx_reset (tb_top, with +taps=1 and no
profile), every frame delivered whole through deliver() in tb_ctrl, whose
channel is always a single path, and targets_ts_short (tb_targets,
profile single). The receive tests of dv/tb/tb_top_rx.svh call the same
check, top_rx_short_est on short estimates of 2, 4 and 6 pairs read whole.
Every estimate that the design offers for reading is held to the bound,
with no exception for a short one. dv/integ/tb_integ.sv has its own copy
of the check (task check_estimate), which reads frame 0 whole and later
frames around the peak and at every sixteenth bin, with h_min = 1 because
its channel interpolates linearly. The multipath and first-path tests do
not run it.

6.4 Readout test
----------------

ctrl_cir_readout runs at 40 dB SNR, where the quantization term dominates.
Before any frame it checks that CIR_INFO reads zero, that CIR_RE gives
PSLVERR with zero data and no wait state, that CIR_CTRL keeps 10 bits, that
CIR_IM returns the zero capture and steps BIN from 1,023 to 0, and that
writes to CIR_INFO, CIR_RE and CIR_IM are refused. After the first frame
it checks that two CIR_RE reads return the same bin, that two CIR_IM
reads return the same capture and advance BIN twice, that the values match
the whole read made before, and that a walk from bin 1,021 wraps to bin 2.

For each of N_cir 2, 8 and 64 it then sends frames of N_rep 16 with the
receiver armed later each time, until the SFD stops the estimate before
the first group is folded. Meanwhile CIR_INFO is polled every few clocks.
VALID must hold through the acquisition clock (seen on o_irq), be clear
from the next poll until the new estimate is read out with PEAK_BIN and
PAIRS unchanged, and CIR_RE must give PSLVERR while it is clear. A short
estimate must hold an even number of pairs below N_cir and pass the
sidelobe bound. A frame whose estimate holds no folded group must carry
SHORT_EST and TS_INVALID, leave VALID clear and refuse a CIR_RE read,
because an open group has no positive pair after it and its a and b cross
terms do not cancel. The test passes in the simulator on seeds 1 and 2 at
commit ef80fc3.

6.5 Planted test bugs
---------------------

The checker was shown to fail with deliberate test bugs, applied to copies
of tb_top.sv and tb_ctrl.sv in the build folder and run by hand. These are
deliberate test bugs and are not part of any test list. Each copy adds a
second tap 300 ns after the path while the test still declares the channel
single-path. The runs are given in the following table.

===========  ===================  ======  ======  =================================================
Copy         Test, seed           SNR     Echo    Result
===========  ===================  ======  ======  =================================================
tb_top.sv    top_loopback, 1      10 dB   -20 dB  Flagged: 29,473 at bin 557, 300 from the peak,
                                                  against the bound of 8,627
tb_top.sv    top_loopback, 1      10 dB   -30 dB  Flagged: 9,561 at bin 557 against 8,629, about
                                                  the smallest echo that this SNR lets the check see
tb_ctrl.sv   ctrl_cir_readout, 1  40 dB   -30 dB  Flagged at N_cir 2, 8 and 64: 4,232 against 1,283,
                                                  13,672 against 5,117 and 116,293 against 40,905
===========  ===================  ======  ======  =================================================

A planted fault in a copy of the RTL (a wrong Golay chip in the
transmitter) was not run.

6.6 Results
-----------

The largest bin outside the main lobe against the bound is given in the
following table for the runs of ``make test-sim TESTS="top_loopback
top_loopback_rates top_loopback_rates_single top_rx_reset ctrl_cir_readout
targets_ts_short"``, with every test passing, and of ``make test-sim
TESTS=top_rx_short_est`` at commit ef80fc3, whose short estimates hold 2,
4 and 6 pairs. A whole read covers 1,013 bins outside the main lobe, a
partial read 86.

=============================  ======  ===  =====================  ========================  =================
Run                            SNR     N    Peak                   Worst / bound             Read
=============================  ======  ===  =====================  ========================  =================
ctrl_cir_readout s1            40 dB   2    99,475                 465 / 1,283               whole
ctrl_cir_readout s1            40 dB   8    394,791                1,272 / 5,117             whole
ctrl_cir_readout s1            40 dB   64   3,150,222              6,704 / 40,905            whole
ctrl_cir_readout s2            40 dB   2    98,164                 295 / 1,283               whole
ctrl_cir_readout s2            40 dB   8    392,357                804 / 5,117               whole
ctrl_cir_readout s2            40 dB   64   3,138,876              4,959 / 40,905            whole
top_loopback s1                10 dB   8    387,028                3,408 / 8,629             whole
top_loopback_rates s1          10 dB   8    345,642 to 367,768     2,726 to 4,852 / 8,042    1 whole, 5 partial
                                                                   to 8,353
top_loopback_rates_single s1   20 dB   8    366,871 to 410,666     1,101 to 1,757 / 5,521    1 whole, 5 partial
                                                                   to 5,619
top_rx_reset s1, s2            10 dB   8    353,758 to 357,706     4,017 to 4,054 / 8,155    whole
                                                                   to 8,210
targets_ts_short s1, s2        -15 dB  8    64,735 to 77,925       7,418 to 9,460 / 18,049   1 whole, 3 partial
                                                                   to 21,481
top_rx_short_est s1, s2        20 dB   2    99,995 to 100,666      650 to 659 / 1,710 to     whole
                                                                   1,715
top_rx_short_est s1, s2        20 dB   4    208,442 to 217,489     956 to 974 / 3,056 to     whole
                                                                   3,096
top_rx_short_est s1, s2        20 dB   6    288,019 to 311,075     1,142 to 1,146 / 4,274    whole
                                                                   to 4,343
=============================  ======  ===  =====================  ========================  =================

In one run of ``make test-sim TESTS="top ctrl"`` at commit b196987 (90
runs, all passing but top_rx_hdr_gap_low, a known issue) 143 estimates
were checked. The largest bin outside the main lobe reached 0.58 of the
bound (top_loopback_rates, the frame at rate code 0).

Before the estimate of a frame with no folded group was made empty, the
design read out the group bank for it. top_rx_short_est_group reached that
case after two pairs and after one, and the group bank then exceeded the
bound by 8 to 11 dB (6,331 against 1,772 after two pairs and 4,562
against 1,006 after one, seeds 1 and 2, design at commit 69a2849).

7 BER short run at the clock-offset limit
=========================================

targets_ber_offset_short (dv/tests/targets.yaml, run by make test) sends
three 1,500-octet QPSK frames from device A at +20 ppm to device B at
-20 ppm over the three-tap channel of the BER target, at an Eb/N0 of
7.5 dB, near a BER of 2e-3. The sample clocks then move the chips by about
12 samples over each frame, and the carrier offset is 40 ppm of the
carrier at a carrier ratio of 8. The testbench records B's ADC samples,
and the floating-point receiver decodes them twice, as recorded and with
the noise at the ADC raised by 0.5 dB (measured results, section 4.1). The
outcomes are given in the following table.

==================================================  ==========================
Condition                                           Outcome
==================================================  ==========================
RTL bit errors at most those of the float receiver  pass
with the noise raised by 0.5 dB
RTL bit errors above that count                     fail
Float receiver with raised noise under 20 errors    fail, the point is too
                                                    clean to decide
A frame that B does not deliver or whose header     counts 12,000 bit errors,
fails                                               and a lost header fails
==================================================  ==========================

The float receiver takes the drift from its own carrier estimate and
resamples the record (measured results, section 4.2). Before that step
was added it lost both frames of a first record at these offsets (QPSK,
9 dB), and the model's test_longest_frame_drift_tracked requires more
than 1,000 of 12,000 bit errors from it without the step, so a receiver
that loses the drift fails the rule by far. On the RTL of commit 82e2a46
the run passed with 86 RTL errors against 103 of the float receiver with
the raised noise (82 as recorded). The margin is smaller than in the 0 ppm
short runs, so another RTL change of the drift path can make it fail.
