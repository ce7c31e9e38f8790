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

White Gaussian noise is added to each sample at the per-sample SNR given by
+snr_db. The SNR is the preamble's power at the DAC (100, from chips of
amplitude 10) over the complex noise power per sample.

The gain amplifier follows gain = -30 dB + 1 dB x o_gain. After a change
of the gain word the gain moves linearly in dB to its new value over
40 ns. The ADC rounds to the nearest integer and clips at -32 and +31.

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
                               states, with valid header fields.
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
===========================  ==============================================  ===============================  ===========================

The loopback tests run at 10 dB per-sample SNR unless stated otherwise.
+rx_continuous=0 re-arms the receiver with RX_START before each frame
instead of leaving it in continuous mode. +adc_dump_a and +adc_dump_b
write every ADC sample of a device with its device time for offline
analysis.

4 Known issues and gaps
=======================

The faults that the first runs of this list showed (frames after the
first flagged SHORT_EST or lost, an SFD never found on one seed, and the
RAM wrapper's address assertions firing from a random start) were fixed in
acquisition and in the RAM enables, and every test of the list passes. At
rate code 5 the payload can still fail its CRC-32 at low per-sample SNR,
which the DAC error floor of the air interface specification, section 11,
and the channel's own inter-chip interference allow.

The following items are not yet checked in this list.

* The exact clock in which a timed commit applies. The test accepts a
  COMMIT interrupt from the commit time to 6 clocks after it.
* The time by which an abort stops the DAC, which the interface
  specification gives only as "at once". The test allows 3 clocks after
  the abort's access clock.
* The generation of a receive frame at its exact start. The check confirms
  only that the trailer's generation was in force at some time during the
  frame.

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
ports closed in reset and the TX status record against its command. A
commit flips the antenna port, so the clock in which a commit applies is
seen on o_ant_sel. Acquisition and SFD detection are seen on o_irq with one
interrupt cause enabled. Its tests are given in the following table.

====================  ========================================================  ====================
Test                  Checks                                                    Requirement
====================  ========================================================  ====================
ctrl_commit_race      a timed commit due before, at and after the clock of      commit at SFD
                      acquisition and at the clock of SFD detection: before     detection, one
                      acquisition it applies when due and the frame carries     generation per frame
                      the new generation, otherwise it applies after the
                      frame and the frame carries the old one
ctrl_wrap             device time wrapping inside a TX frame, inside an RX      time wrapping
                      frame and across a timed commit                           mid-frame
ctrl_agc_saturation   at least 100 clipped samples in the first pair, the       AGC saturating on
                      gain word falls, the frame is delivered with flags 0      the first pair
ctrl_late             delayed starts in the past and inside the pipeline lead   delayed transmit in
                      give LATE records, the next frame is on its sample        the past
ctrl_long_turnaround  1,500 octets at rate code 0 each way with turnaround      longest frame with
                      delay 0, the reply delivered                              immediate turnaround
ctrl_abort_states     an abort in every sequencer state that the port can       abort, 333-cycle
                      reach, with a stalled RX stream, then a good frame 333    re-arm
                      clocks later
ctrl_timed_abort      a timed commit across an abort, and due in the abort's    abort against a
                      clock                                                     timed commit
ctrl_live             live registers written in a payload: the frame stays      live retune
                      whole and the next frame shows the change
ctrl_reset            reset in mid-frame and with a held packet, and an         reset rules
                      access on every port in the first clock after reset
ctrl_reconfig_short   ranging rounds with a random commit before every frame    reconfiguration
                      and all four invariants, a short form of                  target
                      make target-reconfig
====================  ========================================================  ====================

The REARM state lasts one clock and cannot be reached from the register
port, so no command is tested in it. The end of a receive frame is not
visible at the ports, so a commit waiting on a receive frame is checked to
apply within 1,341 clocks after the frame's last sample arrives, a margin
chosen by the testbench.
