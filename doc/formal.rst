==================================
Mirabilite-UWB formal verification
==================================

1 Method
========

The proofs cover the control blocks whose faults simulation finds least
easily: the transmit packet FIFO, the RX buffer and its stream output, the
commit of the configuration banks, the APB4 port of the host with the
wait states of the channel estimate readout, the chip buffer of the STS
generator, the host's STS key and counter values and the control of the
angle-of-arrival unit. Each proof has its own folder
below dv/formal with a SymbiYosys job. The tx_fifo and rx_buf folders also
hold the harness modules, which the proofs tx_fifo_space, rx_buf_space,
rx_stream and rx_close share, each selecting its own group of properties by
a define. A harness instantiates the block, drives its inputs freely within
assumptions taken from the unit's interface, keeps a small reference model
where a property needs one, and checks the properties as immediate
assertions. Internal signals are read by hierarchical name, and the RTL is
never changed.

The prover reads only immediate assertions and single-expression clocked
properties, so each RTL file is read from a copy with its assertion
section removed. The copy is made by dv/formal.mk, which stops if the
removed section holds any logic outside a checker's own block under
ifndef SYNTHESIS. The RAM wrapper mub_ram_1r1w is replaced
by a formal model with the wrapper's ports and timing (read data one clock
after the enable, held until the next read, contents not reset). A read of
the address written in the same clock returns an arbitrary word, which
stands for the X of the macro model. The AES S-box mub_sts_sbox is
replaced by a formal model whose output byte is free in every clock, so
the cipher's results are arbitrary blocks and the AES core keeps only its
own round control.

Every harness asserts reset in its first clock. Only the apb, host_cir and
aoa proofs also assert reset at arbitrary later clocks.

An induction whose invariants the solver cannot decide together may be
split into parts. Each invariant then carries a part name as an attribute,
and the proof script holds one task per part. A task asserts the
invariants of its own part and turns those of the other parts into
assumptions delayed by one clock, so they hold in every clock before the
induction step but not in the step itself. When every task passes, the
whole set is inductive, because the first clock in which any invariant
fails would be a step that one task covers. rx_buf_space is proved this
way.

2 Running
=========

``make formal`` runs every proof and then reruns a set of unit tests with
the proved properties bound in as concurrent SVA (section 5). It fails when
a proof ends in anything but PASS (a failed assertion, an induction that
does not close, a time-out or a tool error) unless the proof is listed in
dv/formal/known_issues.txt and fails on exactly the properties listed there.
It also fails when a listed proof passes and when any SVA rerun fails.
The structural check rf_pins (dv/formal/rf_pins) runs with the proofs. It
elaborates mub_top flat and fails unless each of o_rf_tx_en, o_rf_rx_en
and o_ant_sel has exactly one driver, the output of a flop. The
time-out is 600 s for tx_fifo, tx_fifo_space, rx_buf, rx_abort and
sts_gen, 400 s for each part of rx_buf_space and 300 s for the others. The
parts of a split proof run three at a time (FORMAL_TASK_JOBS), and the proof passes
only when every part passes. ``make formal-NAME`` runs one proof. Logs,
traces and the status of each proof are written to build/formal. The proofs
use the smtbmc engine with the yices or bitwuzla solver.

3 Proofs
========

3.1 Summary
-----------

The proofs, their bounds and the results of the run made for this document
are given in the following table. A bounded proof (BMC) shows that no
property fails within the stated number of clocks from reset. A k-induction
proof holds in every reachable state.

==============  ============================  =================  ===========  ========
Proof           Block and size                Bound              Result       Run time
==============  ============================  =================  ===========  ========
tx_fifo         mub_tx_fifo, 4 words,         BMC, 12 clocks     PASS         18 s
                2 length entries
tx_fifo_space   mub_tx_fifo, 4 words,         BMC, 10 clocks     PASS         25 s
                2 length entries
tx_fifo_cut     mub_tx_fifo, 512 words,       k-induction, 6     PASS         1 s
                512 length entries
rx_buf          mub_rx_buf, full size         BMC, 22 clocks     PASS         37 s
rx_buf_space    mub_rx_buf, full size         k-induction, 1,    PASS         25 s
                                              six parts
rx_stream       mub_rx_buf, full size         k-induction, 8     PASS         2 s
rx_close        mub_rx_buf, full size         BMC, 40 clocks     PASS         8 s
rx_abort        mub_rx, full size             BMC, 56 clocks     PASS         44 s
host_commit     mub_host_bank with            k-induction, 12    PASS         12 s
                mub_host_seq
apb             mub_host                      k-induction, 4     PASS         3 s
host_cir        mub_host_regs                 k-induction, 10    PASS         3 s
sts_gen         mub_sts_gen with              k-induction, 20    PASS         81 s
                mub_sts_aes, free S-box
host_sts        mub_host_bank, STS key and    k-induction, 6     PASS         44 s
                counter values
aoa             mub_aoa, full size            k-induction, 4     PASS         3 s
==============  ============================  =================  ===========  ========

The sts_gen figure is from one ``make formal-sts_gen`` run on a machine
with a load average of about 12 on 8 cores. In the ``make ci`` run from a
fresh clone of commit 4663e8d, with four job slots at a load average of 15
to 23, all twelve proofs and the 23 SVA reruns passed again, and the
formal step took 474 s of wall time and 284 processor seconds. host_sts
landed after that run. Its figure is from one ``make formal-host_sts`` run
from a fresh clone of commit 6f9855d, under a similar load. The aoa figure
is from one ``make formal-aoa`` run on the commit that added the proof,
in which ``make formal`` passed as a whole.

In the CI run (.ci/run) of commit 3da54a8, the present RTL, every proof,
the structural check rf_pins and the 34 SVA reruns passed, and the formal
step took 157 s of wall time and 160 processor seconds. Every proof and
SVA rerun passed also in the CI run of commit 92877fd, whose RTL is that
of release 1.0, in 219 processor seconds. The
run times were measured by one ``make formal BUILD=build/formal``,
which runs the proofs one after another and took 194 s with the SVA
reruns, on a shared machine whose load average fell from about 40 to 17 on
8 cores during the run. The six parts of rx_buf_space took from 3 s
(reader) to 23 s (slot_length) each, three at a time. An earlier run at a
load average of 40 to 50 took 67 s for rx_buf_space, with 66 s for
slot_length.

3.2 Transmit packet FIFO
------------------------

The harness of tx_fifo and tx_fifo_space writes packets whose every word
names its packet number and word index, so each octet read out shows which
packet and position it came from. The model counts packets written and
popped, records the words and octets of each packet, and follows the
packet owned by the frame in progress. Its assumptions are the transmit
path's use of the FIFO:

* TKEEP is 1111 on every beat but the last, and contiguous from bit 0 on
  the last;
* a pop only while a packet is at the head;
* a frame begins only with a pop of a packet that is not oversize, and
  only while no frame is in progress or in the clock in which one ends;
* a frame ends only while one is in progress (by its last sample or an
  abort);
* an octet is taken only while offered, while its frame is in progress and
  not in the clock that ends it;
* no pop, frame command or take in the reset clock.

The properties are given in the following table.

==============  ================================================================
Proof           Property
==============  ================================================================
tx_fifo         Octets are offered only while a frame owns a packet.
tx_fifo         Every offered octet is the expected byte of the expected word
                of the owned packet, which is the oldest packet not yet
                popped. Packets therefore leave whole and in order, with
                nothing lost or duplicated, and an abort leaves the packets
                behind the owned one untouched.
tx_fifo         No word beyond the owned packet's last is offered.
tx_fifo         While words of the owned packet remain, the next one is
                offered within three clocks.
tx_fifo         The head entry is valid exactly while a packet is queued, and
                its octet count equals the count written.
tx_fifo_space   The held words equal the model's (queued packets, the owned
                packet and any packet dropped during the frame), never exceed
                the depth, and no word is written into a full FIFO.
tx_fifo_space   TREADY is low exactly while the words or the length entries
                are full.
tx_fifo_cut     The write count is a whole number of words and at most 1,516.
tx_fifo_cut     While the tail of a cut packet is discarded, the count is at
                the cut length, TREADY stays high, no word is stored and the
                packet's entry is oversize with 1,516 octets.
tx_fifo_cut     No write into a full FIFO and no push into a full length
                queue. The length count equals the RAM, in-flight and
                look-ahead entries, and the head is valid whenever the count
                is not zero.
==============  ================================================================

The cut at 1,516 octets needs 379 stored words, which the small FIFO of the
bounded proofs cannot hold, so the cut is proved only by tx_fifo_cut at
full size. That proof uses the same assumptions without the word tags.

A cover run made here with the tx_fifo harness reached, within its 12
clocks, a packet read whole with a second packet popped (clock 10) and an
abort of a frame with words left while another packet was queued (clock
4).

3.3 RX buffer and stream
------------------------

The harness drives mub_rx_buf as mub_rx does. Its assumptions are:

* a reservation only with o_can_reserve, while no frame is open or waiting
  to close, and never with a close;
* octets only inside an open frame and only while the closer is idle, because
  a payload word and a trailer word share the write port (the decoder keeps
  to this, as a frame's first octet follows its reservation by at least one
  CCDM block);
* a close only for an open frame, held until accepted, with no octets while
  it is pending;
* in every proof but rx_close, a quality denominator of zero, which takes
  the divider's short exit and keeps the bounded search deep enough to
  finish a packet.

Each octet carries the low bits of its frame number and octet index, and
each trailer carries the frame number (timestamp word), its inverse
(first-path offset field) and the frame's octet count (payload length
field, and the angle field of an STS frame, which takes its place in word
3), with the CUT flag clear on entry. The properties are given in the
following table.

==============  ================================================================
Proof           Property
==============  ================================================================
rx_buf          Every data beat but the last of a packet has TKEEP 1111, and
                its octets are the next octets of the packet's own frame.
rx_buf          The last beat closes four trailer words of the expected frame
                (timestamp word and first-path field), TUSER equals a
                non-zero flag word, and the data octets equal the payload
                length, or do not exceed it when CUT is set.
rx_buf          No packet leaves before its frame is queued, and no frame is
                queued before its close is accepted.
rx_buf          A stalled beat stays offered and unchanged.
rx_buf          A queued packet is offered within four clocks while TREADY
                is high.
rx_buf_space    The written and reserved words never exceed the 512-word
                buffer, so payload never takes a trailer's room.
rx_buf_space    A read never addresses the word written in the same clock.
rx_stream       The output stage never holds more than two beats, its write
                slot follows its read slot, and a stalled beat stays offered
                and unchanged.
rx_close        An accepted close leaves its packet queued within 23 clocks,
                with the full quality division.
==============  ================================================================

3.4 Trailer reserve invariants
------------------------------

The difference of the write and read pointers is not inductive alone. From
a state that reset cannot reach, the read pointer passes the write pointer
and the difference wraps. rx_buf_space therefore ties the pointers to the
packets that own the words between them, which in buffer order are the
packet being read, the queued packets in descriptor order, the packet in
the closer and the packer's words. The harness records each queued
packet's end pointer when its descriptor is pushed, so that every
invariant compares neighbours only. A sum of the packet lengths over the
descriptor window was tried first, and the solver did not finish its
induction step within 10 minutes. Distances are taken ahead of the read
pointer, modulo 1,024. The invariants of each part are given in the
following table, and every one is proved.

============  ================================================================
Part          Invariants
============  ================================================================
reserve       The written and reserved words are at most 512. The reserved
              packets are the open or closing frame plus the closer's packet,
              and the reserved words are four per reserved packet less the
              trailer words already written. The closer state is valid, and
              the packer holds no word outside a frame or while the closer is
              busy. The write pointer is the closer's start plus the closer's
              and the packer's words, and the closer's start lies within the
              used words. The queued plus reserved packets are at most eight,
              and the descriptor write index is the read index plus the count.
reader        The reader's end is its remaining words ahead of the read
              pointer and is not beyond the closer's start. An active reader
              has one to four trailer words left, all four while data words
              remain, and an idle reader has none. The read and write
              addresses differ whenever both are used.
slot_length   Every queued packet ends its data words plus four trailer words
              after the end of the packet before it, or after the reader's
              end for the oldest.
slot_order    Every queued packet ends after it starts.
slot_reader   Every queued packet ends after the reader's end.
slot_closer   No queued packet ends beyond the closer's start.
============  ================================================================

3.5 Run time of rx_buf
----------------------

Each step of the rx_buf search costs several times the one before, from the
512-word buffer and the octet tags. A depth of 22 clocks took about 50 s
alone and 77 s under the load of section 3.1. The first packet then leaves
whole, and the second frame is reserved, filled, closed and queued, but its
last beat lies beyond the bound, so the order between two packets is not
shown by this proof. A cover run made here with the same harness reached
two queued frames, with the first packet delivered, at clock 18, and did
not reach the second packet's last beat within 22 clocks. A single run at
a depth of 24 clocks took 81 s and passed.

3.6 Receive abort
-----------------

rx_abort takes the whole receive back end (mub_rx) with every input free
except that no SFD, frame start or second abort follows an abort. The
leaf modules mub_rx_ccdm, mub_rx_demap and mub_rx_parse are cut out and
their outputs left free, which covers any behaviour of the decoder and
keeps the search fast. It
checks that the decoder is idle in the clock after rx_cmd.abort and that
the closer is idle with no close pending 48 clocks after it, which is one
close already in the closer and the aborted frame's own close, at 23 clocks
each. The bound is checked only for aborts in the first 8 clocks of the
56-clock search. The same proof with a bound of 40 clocks fails, so the
bound is close to the closer's real worst case.

3.7 Bank commit and generation
------------------------------

host_commit connects mub_host_bank and mub_host_seq as mub_host does, with
every command, time, event and shadow setting free. Device time steps by
three samples per clock or is loaded. A model records the last requested
bank, whether a request is pending, the commit time and whether that time
has been reached (comparison modulo 2^34, a difference with its top bit
set counts as not yet reached). The properties are given in the following
table.

===============  ==========================================================
Topic            Property
===============  ==========================================================
Generation       The active bank changes only in the clock after an
                 application, and the generation then increases by exactly
                 one.
Replacement      The applied bank is the last one requested before the
                 application, so a second request replaces the pending
                 bank.
Frame boundary   An application happens only with a request pending, never
                 while a frame is in progress, and never in the clock of an
                 acquisition while armed, an accepted TX command or a TX
                 start.
Timed commit     A timed commit applies only after its time has been
                 reached.
Promptness       A pending bank whose time has come applies in the first
                 clock with no frame, acquisition or accepted TX command.
One generation   While a TX frame waits or is sent, its recorded generation
                 equals the active one. While an RX frame is in progress,
                 the active generation equals the one at its acquisition.
Abort            An abort leaves the sequencer idle or re-arming in the
                 next clock, with the receive abort pulsed and no TX start.
                 A re-arm with no command is listening in the next clock.
Late event       An acquisition while rx_cmd.arm is low pulses the receive
                 abort in the next clock, and leaves an idle sequencer with
                 no command idle.
===============  ==========================================================

3.8 APB4 port
-------------

apb takes the whole host unit with free APB4 inputs, free events,
estimate responses and AoA unit outputs from the other units and a reset that may be asserted in
any clock. The properties are that PREADY is high only in an access phase
(PSEL and PENABLE) while reset is high and was high in the clock before,
that PSLVERR is high only with PREADY, that every access phase out of reset
but a CIR_RE read completes with no wait state, that PRDATA is zero unless
a read completes without error, and that bits 5:0 of the device time are
zero. The wait states of a CIR_RE read depend on the channel estimate
unit's answer, so their bound is proved by host_cir.

3.9 Channel estimate readout
----------------------------

host_cir takes mub_host_regs alone, with free APB4 inputs, free views and
events and a reset that may be asserted in any clock. Its assumptions are:

* an access phase that does not see PREADY is held into the next clock with
  the same address, direction, data and strobes;
* the estimate read port answers every bin request exactly once, within 4
  clocks, and gives no response without a request, and reset clears it
  together with the register block.

The read port of mub_cir answers in exactly 4 clocks (its assertion
response_a), which the assumption covers. The properties are given in the
following table.

================  ==========================================================
Topic             Property
================  ==========================================================
Bounded wait      In a CIR_RE read, PREADY is high by the eighth clock of
                  the access phase, that is, after at most 7 wait states.
No wait           Every access phase out of reset that is not a CIR_RE read
                  completes in its first clock.
Refusal           A CIR_RE read that starts while CIR_INFO.VALID is clear
                  completes in its first clock with PSLVERR.
Response          PREADY is high only in an access phase out of reset, and
                  PSLVERR only with PREADY. PRDATA is zero unless a read
                  completes without error.
Requests          A bin request is made only by a CIR_RE read while VALID is
                  set, and never while one is outstanding.
Wait count        The wait states so far equal the clocks since the read's
                  request, so a CIR_RE read waits exactly as long as the
                  read port takes, at most 4 clocks.
================  ==========================================================

The interface specification (section 5.10) bounds the wait at 8 clocks
after the access phase starts. The proof checks the stricter reading, in
which PREADY falls within the first 8 clocks of the access phase.

3.10 STS chip buffer
--------------------

sts_gen takes mub_sts_gen with its own mub_sts_aes, whose results come
from the free S-box. The start, stop, key, counter value, segment code and
chip takes are free, within these assumptions:

* STS_SEG code 3 is never started;
* a take is at most two chips, and never more than the chips of the frame
  not yet taken (a take beyond the chips offered is allowed and counts only
  the chips offered);
* no start, stop or take in the reset clock.

One chip of the frame is followed, chosen by two registers that hold an
arbitrary value for the whole search (block 0 to 63 and bit 0 to 127 of
the block). The harness records its bit when that block leaves the core
and checks it when that chip is taken. Because the chip is arbitrary, the
check holds for every chip. A start in the clock of a stop starts a frame,
as the generator does. The properties are given in the following table.

================  ==========================================================
Topic             Property
================  ==========================================================
Order             The chip taken at index 128 j + b of the frame is bit
                  127 - b of the j-th block that left the core. Chips
                  therefore leave whole and in order, with nothing lost or
                  duplicated, and never before their block is done.
Counter           The j-th block started in a frame is the frame's counter
                  value plus j, under the key and upper bits latched at the
                  start.
Room              A finished block always lands in a free buffer. At most
                  two blocks are held or in flight, and the current block
                  holds at most 128 chips.
Frame end         No more chips are offered than the frame has left, and
                  o_busy is high exactly while chips of the frame remain.
Pace              From the 16th clock after a start (LEAD_CLOCKS), two chips,
                  or the frame's last one, are offered in every clock, at
                  any take pattern up to two chips a clock.
================  ==========================================================

The induction rests on invariants that tie the buffer to the model (blocks
started, finished and taken, the followed bit's place in the current or
next block) and on refill margins after the lead. While a block is in the
core at round r, the held chips plus any block landing in that clock are at
least 24 - 2r. With no block in flight and room for one, at least 24 chips
are held. A depth of 20 clocks lets the search pass the whole lead, whose
state after a start is fixed.

3.11 STS key and counter values
-------------------------------

host_sts takes mub_host_bank alone. Every shadow value, written flag,
commit input, frame flag, acquisition and counter advance is free within
the host's own use of the bank:

* the shadow STS_SEG code is at most 2;
* a transmit advance comes one clock after a clock with the transmit key
  ready, no application and no other transmit advance, at that clock's
  STS_SEG;
* a receive advance comes at most once for each acquisition that had the
  receive key ready, with no application between, never in the clock of
  an acquisition, and at the STS_SEG of that acquisition.

A model ORs the written flags into the pending bank at a request (less
those an application takes in the same clock), clears them at an
application, loads the flagged values over an advance of the same clock,
and follows the loaded state of the key and both counters as the
interface specification, section 5.11.1, gives it. The properties are
that the values, the flags and STS_READY equal the model's, that the ok
bit of each generator's key equals STS_READY with room for the frame's
blocks (V[31:0] + 16 N_seg at most FFFFFFFF, taken as a 33-bit sum), that
a counter value changes only by its own load or advance and the key only
by its load, and that an advance never wraps V[31:0] nor changes
V[127:32].

3.12 Angle-of-arrival unit
--------------------------

aoa takes mub_aoa at full size with all its modules, the arithmetic
included, and nothing is cut or replaced. The bank, the receive commands,
the timeline, the sample index, the AoA controls, the lag values and the
STS results are free in every clock, and reset is free after the first
clock. The only assumption is the STS unit's own rule: mub_sts gives at
most one result between two clears (rx_cmd.abort, tl.abort or
tl.frame_start), because it accepts one SFD per frame and its clear
drops the search (STS unit description, section 4.2). A result in a
clear's clock is allowed, although mub_sts never gives one, so the
assumption is wider than the STS unit's behaviour.

The harness keeps a model of the frame, the held result, the calibration
run and the antenna swap, written from the AoA unit description
(sections 2, 5, 6 and 8.2) with AOA_LATENCY = 69 and AOA_CAL_LATENCY = 21.
A tl.frame_start starts an AoA frame when the bank has sts_mode and
aoa_mode set and rx_cmd.abort is low in the same clock, as in mub_sts.
The model counts a result for a run in progress when o_res.valid,
o_aoa.frame and not o_aoa.invalid are seen outside a cal_start clock and
fewer than 2^n results have counted. The properties are given in the
following table.

================  ==========================================================
Topic             Property
================  ==========================================================
Result time       In an AoA frame o_res.valid is high exactly 69 clocks
                  after a result accepted in that frame (i_sts_res.valid
                  outside a clear's clock), unless a clear comes between.
                  It is never high at other clocks, never high in a clear's
                  clock and never high twice for one accepted result.
Result fields     The passed-on STS fields equal those of the accepted
                  result. o_aoa.frame equals o_res.valid, o_aoa.invalid is
                  set exactly for a one-segment frame, a failed STS check
                  or a clear other_ok, and PDOA, ANGLE, AOA_CLIP, MAG0 and
                  MAG1 are zero when invalid is set or no result is given.
Other frames      In a frame that is not an AoA frame, and before any
                  frame, o_res equals i_sts_res in the same clock and o_aoa
                  is zero.
Count             The unit adds a phasor to the sums exactly when the model
                  counts a result, so a run counts at most 2^n results.
Completion        o_cal.done is high exactly 21 clocks after the result
                  that completed the count, once, unless a cal_start comes
                  between or in that clock, which drops it. o_cal.load is
                  done with LOAD latched.
Busy              o_cal.busy is high from the clock after a cal_start up to
                  and including the clock of the run's done.
Swap count        o_ant_swap changes at most twice between two clears,
                  not counting the change made by a clear or reset.
Swap clear        o_ant_swap is low in the clock after a clear or reset,
                  and low in every clock of a frame that is not an AoA
                  frame or has one segment.
Swap time         A change that no clear or reset makes falls exactly in
                  the clock after the clock that carries sample x_0 - 512
                  and x_1 - 512 (two segments) or x_1 - 512 and x_3 - 512
                  (four segments), counted from the clock after the frame's
                  first SFD.
================  ==========================================================

The induction rests on invariants that tie the unit to the model: the
frame, segment and SFD registers, the held result and its invalid flag,
the state of mub_aoa_phase with its step, CORDIC and square root counters
at every clock of the 69-clock schedule, the calibration run's count,
n, LOAD and pipeline at every clock of the 21-clock completion, and the
swap's index, step and remaining changes. With them a depth of 4 clocks
closes.

The harness holds cover statements under the define COVERS. A cover run
of 16 clocks made with them reached, within 14 clocks of reset, a result
accepted in an AoA frame of four segments, a valid result held for 12
clocks, a calibration run of one frame in progress, the swap to port O
and both swaps of a frame, so the properties are not met vacuously.

4 Known failures
================

No proof is listed in dv/formal/known_issues.txt. rx_buf_space first found
that a reservation granted in the closer's flush clock could overbook the
buffer by the partial word written in that clock. mub_rx_buf now counts
that word in o_can_reserve, and the same fault applied to a copy of the
RTL makes the proof fail (section 6).

5 Properties in simulation
==========================

Every property above that can be written without the harness's model is
also a concurrent assertion, either in the RTL or in a checker bound into
the RTL by dv/formal/sva. dv/formal/sva/tests.yaml reruns 34 unit test
runs of the transmit path, the receive back end, the host, the STS
generator and the AoA unit with the checkers bound in. sva_host_aoa and sva_rx_aoa, the
AoA register and AoA frame tests with the checkers bound in, were added
with the AoA fields of the host and the receive back end. The 16 runs of the first three
passed in the simulator in the run of section 3.1, all 23 but sva_host_sts
in the CI run of commit 4663e8d, and the two runs of sva_host_sts in the
run that gave its proof's figure. The correspondence is given in the
following table.

==============  =============================================================
Proof           Concurrent assertions
==============  =============================================================
tx_fifo         f_octets_in_frame, and in the RTL a_head_when_buffered,
                a_len_count_sum, a_len_no_overflow
tx_fifo_space   f_ready_with_room, and in the RTL a_no_overflow
tx_fifo_cut     f_count_words, f_discard_at_cut, f_nothing_past_cut,
                f_cut_entry, f_ready_at_cut, f_ready_with_room, and in the
                RTL a_no_overflow, a_len_no_overflow, a_len_count_sum,
                a_look_ahead_bound, a_head_when_buffered
rx_buf          f_reserve_kept, f_close_queued, and in the RTL
                stable_while_stalled_a, no_buffer_overflow_a
rx_buf_space    f_reserve_kept
rx_stream       f_out_stage, and in the RTL out_queue_bound_a,
                stable_while_stalled_a
rx_close        f_close_queued
rx_abort        f_abort_decoder_idle, f_abort_closed
host_commit     f_apply_once, f_apply_bank, f_apply_timed, f_apply_free,
                f_replace, f_abort_idle, f_rearm_listen, f_tx_generation,
                and in the RTL a_gen_only_on_apply, a_bank_only_on_apply,
                a_no_apply_in_frame, a_no_commit_in_frame
apb             f_no_wait, f_read_data_zero, f_ready_in_access,
                f_err_with_ready, and in the RTL a_no_ready_in_reset
host_cir        f_cir_wait_bounded, f_cir_refused_at_once, f_no_wait,
                f_ready_in_access, f_err_with_ready, f_read_data_zero,
                f_one_request, f_cir_done_on_response, and in the RTL
                a_cir_wait_bounded, a_cir_bin_awaited, a_cir_issue_readable
sts_gen         f_chip_order_first, f_chip_order_second, f_counter_order,
                f_no_chip_past_frame, f_busy_while_left, f_pace_after_lead,
                and in the RTL a_done_has_room, a_held_bound,
                a_empty_cur_empty_next, a_count_range,
                a_no_underrun_after_lead
host_sts        f_sts_request, f_sts_flags_taken, f_sts_flags_kept,
                f_sts_key, f_sts_tx_v, f_sts_rx_v, f_sts_no_wrap,
                f_sts_loaded, f_sts_ready, f_sts_ok
aoa             f_aoa_result_time, f_aoa_result_once,
                f_aoa_no_result_at_clear, f_aoa_result_fields, f_aoa_flags,
                f_aoa_invalid_zero, f_aoa_other_frame, f_cal_count,
                f_cal_count_bound, f_cal_done, f_cal_load, f_cal_busy,
                f_swap_changes, f_swap_low_after_clear, f_swap_aoa_only,
                f_swap_time, and in the RTL one_result_at_a_time_a,
                result_in_time_a, result_not_early_a, no_result_at_clear_a,
                done_in_time_a, done_not_early_a
==============  =============================================================

The AoA checker carries the proof's models and its assumption, the latter
as f_aoa_one_result. Seven runs of the AoA unit tests carry it: random
frames (300), the clears, the calibration runs of every LOG2N, the
calibration meets and the antenna swap. The unit tests aoa_after_reset and
aoa_overlap are not rerun, because both give STS results that the
assumption excludes (several results with no frame, and a second result
while one is held). f_aoa_one_result fired in aoa_after_reset as expected.
All seven runs passed in the simulator when the proof was added.

In simulation the order is checked on every chip. The STS checker keeps
the bits of every block that left the core in a queue and compares each
taken chip with the oldest bit. Seven runs of the generator's unit tests
(dv/formal/sva/tests.yaml) carry it, at the largest, the transmit and a
random take pace, with stops and with takes before the first chip.

The order and content properties of tx_fifo and rx_buf (octet tags, trailer
frame numbers, octet counts), the held-word model of tx_fifo_space, the
invariants of rx_buf_space, the RX-frame generation check and the
device-time check exist only in the harnesses.

The unit test behind sva_host_cir also answers bin requests later than the
read port does (up to 8 clocks), to test the wait states themselves. The
checker therefore applies f_cir_wait_bounded only while the outstanding
request is no older than 4 clocks, which is the proof's assumption written
as a condition. Without that condition the property failed in the test's
8-clock case, as expected. In simulation the unit tests compare frame data with the
reference model instead.

6 Planted faults
================

To show that the harnesses can fail, the faults in the following table were
applied by hand to copies of the RTL in the build folder and the proof was
run against each copy. These are deliberate test bugs. They are not part
of ``make formal`` and the RTL does not contain them.

==============  ===========  ===================================================
Proof           Result       Fault in the copy
==============  ===========  ===================================================
tx_fifo_cut     UNKNOWN      TREADY without the cut-length bypass
                             (``at_cut || !full`` becomes ``!full``)
tx_fifo         FAIL         head pointer advanced one word too far at a pop
host_commit     FAIL         bank applied in the clock of an acquisition
rx_buf          FAIL         trailer word 0 with its bit 0 inverted
apb             FAIL         PREADY in the setup phase
rx_close        FAIL         closer held in its third trailer state after the
                             short divider exit
rx_buf_space    UNKNOWN      reservation granted in the flush clock without
                             room for the partial word (``+ flush_wr``
                             removed from o_can_reserve)
rx_buf_space    UNKNOWN      descriptor length one word longer than the packet
                             (slot_length part)
host_cir        FAIL         CIR_RE read never refused while VALID is clear
                             (cir_re_refused tied low)
==============  ===========  ===================================================

The first fault needs 379 stored words to show, and the rx_buf_space fault
a nearly full buffer, so the base case does not reach them and the
induction step fails instead (in the reserve and slot_length parts for rx_buf_space).
``make formal`` counts that as a failure. host_cir was also run with the
read port's latency raised to 8 clocks in a copy of its harness, and its
base case then failed on the bounded wait, as it should.

sts_gen was run against five faulty copies of mub_sts_gen.sv, with these
results:

==============  ===========  ===================================================
Proof           Result       Fault in the copy
==============  ===========  ===================================================
sts_gen         FAIL         o_busy with its first OR made an AND (mutant M32)
sts_gen         FAIL         the two offered chips swapped
sts_gen         FAIL         the counter advanced by two for each block
sts_gen         UNKNOWN      a block started with two blocks held
                             (``held < 2`` made ``held <= 2``)
sts_gen         UNKNOWN      a block started only when none is held
                             (``held < 2`` made ``held < 1``)
==============  ===========  ===================================================

The last two faults show first when the first block has been taken, beyond
the 20 clocks of the base case, so the induction step fails instead (on the
held bound and on the refill margin).

host_sts failed in its base case on each of four faulty copies of
mub_host_bank: an advance taking precedence over a load of the same clock,
the receive counter's written flag not ORed into the pending bank, the
receive counter's loaded state kept over a key load, and a room check one
group of blocks short. f_sts_tx_v failed in sva_host_sts on the first of
these copies.

aoa was run against the 14 faulty copies of the AoA modules in the
following table, which are deliberate test bugs as well. The proof column
gives the result of ``make formal-aoa`` on the copy. Its 4-clock base case
reaches only the faults that show within 4 clocks of reset, and for the
others the induction step fails, which ``make formal`` counts as a
failure. The assertion that fails first is then mostly an invariant.

To see the stated properties fail, the harness can leave its invariants
out (define NO_INVARIANTS), and each copy was also run as a bounded check
from reset made that way, with the phase outputs (pdoa_r, clip_r, mag0_r,
mag1_r and the CORDIC angle) cut to free values. A run to 10 clocks was
enough for the faults that show early. For the others the assertions were
checked only from the clock in which the fault first shows (sby option
skip), because the checks of the earlier clocks, which hold no failure,
did not finish within minutes. The third column gives the property of
section 3.12 that failed and the clock of the failure, or 10 for the runs
to 10 clocks. The same copies were simulated
with the AoA checker bound in, in the unit test named in brackets (with
50 to 100 random or clear frames, or the calibration and swap tests), and
the checker properties that fired are listed.

========  ==================================  ====================================
Proof     Fault in the copy                   Bounded run (clocks); checker (test)
========  ==================================  ====================================
UNKNOWN   ST_ABS goes to ST_SHIFT, one clock  result time (70); f_aoa_result_time
          early                               (random)
UNKNOWN   no ``!clear`` in the result         result time and no result at a clear
                                              (71); f_aoa_no_result_at_clear,
                                              f_aoa_result_time (clear)
UNKNOWN   pending not cleared by the result,  result time and result once (106);
          and ST_ANGLE back to ST_RADICAND    none fired (random, clear,
                                              cal_meet)
UNKNOWN   phase sequence not cleared by a     result time (71); f_aoa_result_time
          clear                               (clear)
FAIL      AoA frame without aoa_mode          other frames (10); f_aoa_other_frame
                                              (random)
UNKNOWN   result counted in a cal_start       count (71); f_cal_count (cal_meet)
          clock
UNKNOWN   count compared before the add       completion (92); f_cal_busy,
                                              f_cal_done, f_cal_load (cal_log2n)
UNKNOWN   done not dropped at cal_start       completion (92); f_cal_done
                                              (cal_meet)
UNKNOWN   done held high                      completion (93); f_cal_done,
                                              f_cal_load (cal_log2n)
UNKNOWN   busy cleared one clock early        busy (92); f_cal_busy (cal_log2n,
                                              cal_meet)
UNKNOWN   swap kept at a clear                swap clear (10); f_swap_aoa_only,
                                              f_swap_low_after_clear (switch)
FAIL      three swaps a frame                 swap count and swap time (10); none
                                              fired (switch)
FAIL      swaps in a one-segment frame        swap clear and swap time (10); none
                                              fired (switch)
FAIL      swap lead of 509 samples            swap time (10); f_swap_time (switch)
========  ==================================  ====================================

The unit tests' own checks passed with the faults of the added count and
the early busy, and only the checker caught them. Three faults were
caught by the proof alone: the repeated result, which the clear of the
next frame hid in every unit test tried, and the third swap and the
one-segment swaps, whose swap samples lie past the end of every frame of
the swap test.

The bound checkers of section 5 were checked the same way. A checker
asserting that TREADY is always low failed in sva_tx_lengths, and
f_apply_once with its consequent inverted failed in sva_host_commit. The
STS checker with f_busy_while_left inverted, and with the expected first
chip inverted, failed in the unit test at the largest pace.

7 Not proved
============

The following was not proved:

* the AXI4-Stream and APB4 ports of mub_top as a whole, which is too large
  for the prover, so the ports are proved on mub_rx_buf and mub_host;
* packet order across two RX packets (section 3.5), and any order property
  beyond 12 clocks in the transmit FIFO;
* the RX buffer with octets arriving while the closer is busy, and the
  order proof with a non-zero quality denominator;
* the RAM wrapper itself, including its macro tiling, which the formal
  model replaces;
* the abort progress of mub_acq, mub_cir, mub_fp and mub_rake, and the
  re-arm within 333 cycles at the top level (only the sequencer's abort, the
  RX closer bound and the abort of mub_rx are proved);
* reset in mid-operation, except in the apb, host_cir and aoa proofs;
* the read port's latency of 4 clocks, which host_cir assumes and which
  only the concurrent assertion response_a of mub_cir_read checks in
  simulation, and the readout with mub_cir connected, whose wait bound is
  not proved;
* the content of the CIR_RE and CIR_IM words and the advance of
  CIR_CTRL.BIN, which the unit and top-level tests check;
* the AES-128 result itself, which the proof leaves free and the unit tests
  compare with the reference model;
* the values of the AoA result and the calibration (PDOA, ANGLE, MAG0,
  MAG1, AOA_CLIP, MEAN and COHERENCE), which the AoA unit tests compare
  with the model. aoa proves only that they are zero where the interface
  specification requires it;
* the antenna swap against a real sample stream, in which tl.sfd comes
  before sample x_0 - 512 (STS unit description, section 4.2). aoa leaves
  the sample index free, and a swap sample that has already passed at
  the SFD is missed until the index wraps;
* the generator of the transmit path inside mub_tx, and the receive side of
  the STS unit.
