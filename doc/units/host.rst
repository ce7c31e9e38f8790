==========================================
mub_host registers, banks and sequencer
==========================================

1 Structure
===========

The host unit holds the APB4 register file, the shadow, pending and
active configuration banks, the frame sequencer, the device time and the
TX status FIFO. The registers and their behaviour are those of the
interface specification, section 5. The unit is built from the modules
given in the following table.

=================  ==============================================================
Module             Function
=================  ==============================================================
mub_reg_pkg        register offsets, fields, limits and private types
mub_host_regs      APB4 slave, register file, interrupts, counters, readout
mub_host_aoa       angle-of-arrival registers, inside mub_host_regs
mub_host_bank      pending and active banks with commit control
mub_host_seq       frame sequencer and delayed transmit
mub_host_txs       transmit status record FIFO
mub_host           device time and the connection of the above
=================  ==============================================================

2 Register port
===============

Every access completes in its first access clock, with one exception. A
read of CIR_RE while the channel estimate is readable waits for the bin
from mub_cir. PREADY is low in reset and in the clock in which reset
rises, so an access held over reset completes in the first clock after
it. PSLVERR and the zero read data follow the interface specification,
section 5.1.

The byte strobes are forced to zero outside an access phase, and the
command bits, every register write and the RX_COUNTS clears take the
forced strobes. Without this, synthesis of the whole design merged PSTRB
into the command logic in a form that kept an unknown PSTRB between
accesses alive in the sequencer state of a gate-level simulation that
starts from unknown flops (dv/gate/tb_gate_xstart.sv).

3 Channel estimate readout
==========================

The register file keeps the bin pointer (CIR_CTRL.BIN) and the captured
imaginary part (CIR_IM). The estimate itself, its readable flag and its
summary stay in mub_cir, which answers bin requests (see the mub_cir
description, section 5). The actions of the four registers are given in
the following table.

==========================  =================================================
Access                      Action
==========================  =================================================
CIR_CTRL write              BIN takes the written bits 9:0 under PSTRB
CIR_RE read, readable       request for bin BIN in the first access clock,
                            PREADY with the response, CIR_IM captured
CIR_RE read, not readable   PSLVERR and zero data in the first access
                            clock, no request and no capture
CIR_IM read                 returns the capture, BIN advances modulo 1,024
CIR_INFO read               readable flag and summary from mub_cir
==========================  =================================================

The request is made combinationally in the first access clock, so the
readable flag that decides between a request and PSLVERR is the one that
mub_cir samples with the request. Once the request is made the access
waits for the response even if the flag drops in the meantime, as it does
when a receive frame starts. The host adds no clock to the response, so a
CIR_RE read has the 4 wait states of the mub_cir read port. Reset clears
the wait, BIN and the capture, and the read stages of mub_cir with them.

The assertion a_cir_wait_bounded checks that no access waits for more
than 8 clocks, a_cir_bin_awaited that a response arrives only for a
request, and a_ready_in_access that PREADY comes only in an access phase.

4 STS key and counter values
============================

The shadow words of STS_KEY, STS_TX_V and STS_RX_V and their written flags
are held in mub_host_regs. mub_host_bank holds the pending and active
copies and STS_READY, and drives the key structures of the transmit and
receive generators (o_sts_tx and o_sts_rx) straight from the active
registers. The rules are those of the interface specification, section
5.11. The events that change the active values are given in the following
table.

=================  =========================================  ==================================
Event              Clock                                      Effect
=================  =========================================  ==================================
commit             application clock                          flagged values copied, pending
                                                              flags cleared
TX advance         tx_stat.result_valid with TXR_OK after     TX_V[31:0] grows by 16 N_seg of
                   an STS start                               the start
RX advance         sts_res.valid without fail, outside a      RX_V[31:0] grows by 16 N_seg
                   clock of rx_cmd.abort                      latched at acq_evt.acquired
=================  =========================================  ==================================

An advance in the clock of an application acts on the old value, and the
application overwrites it only for a flagged value. The ok bit of each key
structure needs no adder. V[31:0] + 16 N_seg is at most FFFFFFFF exactly
when bits 31 down to 4 + log2 N_seg of V are not all set, so ok is
STS_READY and one AND reduction selected by STS_SEG.

The sequencer latches STS_MODE with the TX command. It gives no
tx_cmd.drop for an STS frame, and every record of an STS frame carries zero
octets. It latches ok and STS_READY in the clock of tx_cmd.start, when the
transmit path takes the key, and sets ERROR.STS_KEY or ERROR.STS_LIMIT in
the clock of the start's result when ok was clear. For a receive frame the
host latches the same two bits at acq_evt.acquired and sets the error bits
in the clock of the check result.

A late or aborted delayed start writes its record two clocks after the
sequencer decides the drop. A TX command can be accepted in the clock
between, so the record's time, generation, port and antenna delay are
copied when the drop is decided.

The assertion a_sts_no_drop checks that no drop is given in STS mode,
a_sts_refused that an STS start without ok is not answered with TXR_OK, and
a_sts_result_alone that no check result comes with an acquisition. The
proof host_sts of the formal verification description checks
mub_host_bank against a model of the flags, loads, advances and
STS_READY, and its properties also run as concurrent assertions in the
test sva_host_sts.

5 Angle of arrival
==================

mub_host_aoa holds AOA_CFG, AOA_CAL, AOA_CAL_CTRL, AOA_CAL_RES, RX_AOA,
RX_AOA_INFO and the AOA_INVALID and AOA_CLIP bits of RX_STS. It takes the
writes as mub_host_regs decodes them and returns the read word of its
registers. mub_host_regs adds STATUS.AOA_CAL_BUSY, IRQ_STATUS.AOA_CAL_DONE
and the AOA_MODE bit of FRAME_CFG, which passes through the pending and
active banks like every other frame setting. The rules are those of the
interface specification, section 5.12. The signals that the host exchanges
with the AoA unit are given in the following table.

==============  ===  ==============  ============================================
Port            Dir  Type            Use
==============  ===  ==============  ============================================
o_aoa_ctrl      out  mub_aoa_ctrl_s  SPACING and PHASE, cal_start with LOAD and
                                     LOG2N
i_aoa_cal       in   mub_aoa_cal_s   busy, the completion event with MEAN,
                                     COHERENCE and its LOAD flag
i_ant_swap      in   logic           the AoA unit's request for the other port
i_rx_aoa        in   mub_aoa_res_s   AoA fields of an STS packet from mub_rx,
                                     valid with i_rx_sts.valid
==============  ===  ==============  ============================================

i_sts_res now carries the STS result as the AoA unit passes it on, so the
RX_V advance and the STS error bits follow that result. The clocks of the
register actions are given in the following table, with a the access
clock of the write and d the clock of i_aoa_cal.done.

===============================  ==========================================================
Event                            Action
===============================  ==========================================================
AOA_CFG or AOA_CAL write         o_aoa_ctrl shows the value from clock a + 1
AOA_CAL_CTRL write with START    cal_start is high in clock a + 1 only, with cal_load and
                                 cal_log2n as written (9 to 15 are passed on unclamped).
                                 DONE is cleared at the end of a + 1
AOA_CAL_CTRL write, START clear  LOAD and LOG2N are stored, no cal_start
completion in clock d            AOA_CAL_RES takes DONE, COHERENCE and MEAN and
                                 IRQ_STATUS.AOA_CAL_DONE is set, from d + 1
completion with LOAD             AOA_CAL.PHASE takes MEAN from d + 1, and a write of
                                 AOA_CAL in clock d is lost
completion in a cal_start clock  ignored, because the run has restarted
STS packet (i_rx_sts.valid)      RX_AOA, RX_AOA_INFO and the two RX_STS bits load from
                                 the next clock
===============================  ==========================================================

STATUS.AOA_CAL_BUSY shows i_aoa_cal.busy as it is. o_ant_sel is the
ANT_SEL of the active bank, inverted while i_ant_swap is set and the
sequencer is in RX_FRAME. It is a flop loaded from the next values of the
three (section 6), so a TX start or an ABORT in access clock a puts it back
on the bank's port from clock a + 1, the clock of tx_cmd.start. The
assertion a_tx_on_own_port checks that o_ant_sel is the bank's port
whenever o_rf_tx_en is high, a_load_only_with_done that the AoA unit gives
LOAD only with a completion, and a_load_wins that a LOAD sets the phase.

6 Receive sequencing and RF pins
================================

The sequencer follows the interface specification, section 5.5. The
acquisition unit decides an acquisition on the rx_cmd.arm of the clock
before its event, so acq_evt.acquired can arrive in the first clock after
listening ended by the time-out, by RX_STOP or by a TX command. The host
therefore counts an acquisition only in a clock in which rx_cmd.arm is
high. mub_host_seq forms this qualified event (o_acquired), and the state,
the commit block of the bank, IRQ_STATUS.RX_ACQ and the STS latch of the
receive frame all take it. An event in a clock with rx_cmd.arm low starts
no frame. It pulses rx_cmd.abort in the next clock and changes nothing
else. The outcomes when that clock also holds another command or a commit
application are given in the following table, with d the clock of the
event.

=============================  ==================================================
Also in clock d                Outcome
=============================  ==================================================
nothing                        rx_cmd.abort in d + 1, no RX_ACQ, state unchanged
RX_START accepted              rx_cmd.abort and rx_cmd.arm both high in d + 1,
                               and the new listen lasts LISTEN_TIMEOUT clocks
TX_START accepted              tx_cmd.start and rx_cmd.abort in d + 1
ABORT                          one rx_cmd.abort in d + 1, IRQ_STATUS.ABORT, and
                               with RX_REARM the arm rises in d + 2
commit application             the bank is applied in d, seen on o_cfg from d + 1
=============================  ==================================================

An acquisition in a clock with rx_cmd.arm high wins as before, also in the
last clock of LISTEN_TIMEOUT and in the access clock of RX_STOP.

RX_STOP accepted in LISTEN or RX_FRAME sets a stop flag that holds while
the receive frame lasts, and that frame's end (acq_evt.released,
acq_evt.sfd_timeout or rx_evt.hdr_err) returns the sequencer to IDLE in
the next clock, in single and continuous mode. The flag is cleared in
every clock whose next state is not RX_FRAME, so each new listen starts
without it. An RX_STOP in LISTEN that meets an acquisition therefore lets
that frame run and ends in IDLE after it.

o_rf_tx_en, o_rf_rx_en and o_ant_sel are each driven by one flop with a
synchronous reset to zero, with no logic between the flop and the port of
mub_host or mub_top. The flops are loaded from next-state values, so each
pin has the level that its former decode had in the same clock. The
sources are given in the following table.

==========  ==========================================================
Pin         Loaded from
==========  ==========================================================
o_rf_tx_en  next state TX_SEND
o_rf_rx_en  next state LISTEN, RX_FRAME or REARM
o_ant_sel   next ANT_SEL of the active bank (o_ant_sel_nxt of
            mub_host_bank), inverted when the next value of the AoA
            swap (i_ant_swap_nxt) is set and the next state is RX_FRAME
==========  ==========================================================

The assertions a_rf_tx_en_decode, a_rf_rx_en_decode and a_ant_sel_decode
compare each pin in every clock with the former decode of the state, the
active bank and i_ant_swap. a_late_acquisition_aborted checks the abort
of a late event and a_stopped_frame_idle the return to IDLE of a stopped
frame. The proof host_commit shows that a late event is aborted in the
next clock and leaves an idle sequencer idle. The structural check
rf_pins of ``make formal`` (dv/formal/rf_pins/rf_pins.ys) elaborates
mub_top flat and fails unless each of the three port nets has exactly
one driver, the Q output of a flop.

7 Tests
=======

The testbench (dv/unit/host) drives the APB4 port and models the transmit
path, the receive events and the mub_cir read port. The bin values of the
model are a fixed function of the bin number, with negative values, so
the sign extension is checked. The tests of ``make test-sim
TESTS=unit_host`` are given in the following table.

=============  ==================================================================
Test           Stimulus and check
=============  ==================================================================
host_regs      reset values, access types, strobes, error responses,
               interrupts, counters and time
host_tx        immediate and delayed starts on every lane, late starts, time
               wrap and loads, TX status FIFO
host_commit    boundary, timed and replacing commits, acquisition in the
               commit clock, abort against commits
host_rx        listen time-out, single and continuous modes, turnaround, TX
               start against the receiver, re-arm
host_late      acquisition in the last listening clock and in the access clock
               of RX_STOP, and one clock after the time-out or RX_STOP, alone
               and with RX_START, TX_START, ABORT with and without re-arm and a
               commit application in its clock
host_rx_stop   RX_STOP in a receive frame that ends at acq_evt.sfd_timeout,
               acq_evt.released, rx_evt.hdr_err, the time-out in the clock of
               RX_STOP, an acquisition in that clock, and release with a late
               acquisition, in single and continuous mode, and the listen that
               follows a stopped frame or a re-arm
host_reset     reset in traffic and accesses in the first clock after reset,
               from a random initial state
host_corner    commands that meet in one write or one clock, a TX command
               accepted in the clock of a late drop
host_random    random commands, receive events, STS results and key and
               counter writes against the commit and record rules and a
               model of the STS loads and advances
host_limits    each frame setting limit and one past it, STS_SEG included,
               partial strobes, the N_REP and N_CIR cross-check
host_cir       readout reset values, PSLVERR while not readable, CIR_INFO
               fields, CIR_CTRL under all 16 strobe patterns, wait states for
               bin latencies 1 to 8, the BIN walk across 1,023 to 0, a readable
               flag that drops in a wait, reset in a wait, CIR_CTRL write and
               CIR_RE read in the first clock after reset
host_sts       STS register reset values, key word order and write-only reads,
               written flags under all strobes, STS_READY over key and counter
               loads, the counter limit for each STS_SEG, TX and RX advances,
               an advance against a commit application, a write, a read and a
               commit request in an advance clock, late, aborted and refused
               STS starts, a result with rx_cmd.abort, a TX start with the SFD
               or the result of a receive frame, RX_STS and reset
host_aoa       AoA register reset values, AOA_CFG and AOA_CAL under strobes and
               their clock on o_aoa_ctrl, START with its LOAD and LOG2N, random
               AOA_CAL_CTRL writes against a model, STATUS.AOA_CAL_BUSY,
               completions with and without LOAD and their IRQ bit, LOAD
               against a write of AOA_CAL, DONE cleared by START, a completion
               in the access clock of START and in the clock of cal_start,
               RX_AOA, RX_AOA_INFO and RX_STS loading, AOA_MODE through the
               commit path and a commit held by a receive frame, the port swap
               on both ports with a TX start that aborts the frame, and reset
=============  ==================================================================

All of them passed in the simulator. The header test
dv/unit/host/test_regs_header.py (``make test-model``) checks that every
offset and field of mub_reg_pkg appears in sw/mub_regs.h with the same
value.
