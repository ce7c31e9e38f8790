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

5 Tests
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
=============  ==================================================================

All of them passed in the simulator. The header test
dv/unit/host/test_regs_header.py (``make test-model``) checks that every
offset and field of mub_reg_pkg appears in sw/mub_regs.h with the same
value.
