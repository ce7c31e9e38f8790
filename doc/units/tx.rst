===========================
mub_tx transmit path
===========================

1 Structure
===========

The transmit path buffers the MAC's packets and, on a start command, sends
the oldest one as a frame on the three DAC lanes. The preamble and SFD are
generated from the chip index. The header and payload are built block by
block (bits, scrambling, mapping, prespreading and the codeset product) into
one of two block buffers while the other is spread with its pilots. The
unit is built from the leaf modules given in the following table.

=================  ==============================================================
Module             Function
=================  ==============================================================
mub_tx_fifo        packet RAM, length queue, write-side cut, octet reader
mub_tx_bits        octet stream, HCS, CRC-32, scrambler, bit buffer and mapper
mub_tx_ccdm        prespread buffer and codeset product, eight terms per clock
mub_tx_spread      block buffers, preamble, SFD, pilots, MCIDS spreading, lanes
mub_tx             command decode, status, frame settings, block scheduling
=================  ==============================================================

2 Packet FIFO
=============

Packets are written one beat per word into a 512 x 32 RAM, so every packet
starts on a word. A beat with TLAST and TKEEP zero adds no word and closes
a packet of no octet. The write side counts octets, and a packet that
reaches 1,516 octets keeps its stored part, takes the rest of its beats
with TREADY high and is marked oversize. Its count stays at 1,516.

Each TLAST pushes one entry (octets, words and the oversize mark) into a
512-entry length queue. The queue is a RAM behind a two-entry look-ahead
register, so the oldest entry is always in flops for the start checks and
a pop in every clock is served. A push goes straight into the look-ahead
when the RAM is empty, and the look-ahead is full whenever the RAM holds
entries, so pkt_ready is high in every clock in which an entry is held.

TREADY is low only in the following cases:

* while i_rst_n is low and in the clock in which it rises;
* while the 512 data words are held, unless the packet being written has
  reached its cut length;
* while the length queue holds 512 entries.

The words of the frame in progress stay held until its last sample or its
abort, so a packet written during a frame sees the FIFO as full earlier.
A drop or a refused start frees the packet's words at once, or at the end
of the frame in progress if there is one.

Neither RAM reads the address that it writes in the same clock (design
description, section 4). The octet reader starts only on a whole packet and
stops at its last word, so it stays behind the write pointer. The length
queue reads only while its RAM holds entries and takes no push while it is
full, so its two pointers meet only when one of the two ports is idle.

3 Commands and status
=====================

Commands are taken in the clock in which they are high, and tx_stat shows
the result in the next clock. The outcomes are given in the following
table.

=======================================  ===============  ==================
Command and state                        Result           Octets
=======================================  ===============  ==================
start, no entry held                     TXR_NO_PACKET    0
start, oversize entry                    TXR_BAD_LEN      1,516
start, fewer octets than MHR_LEN         TXR_BAD_LEN      packet's count
start, more than MHR_LEN + 1,500         TXR_BAD_LEN      packet's count
start, length fits                       TXR_OK           packet's count
drop, entry held                         TXR_DROPPED      packet's count
drop, no entry held                      TXR_NO_PACKET    0
=======================================  ===============  ==================

A refused or dropped packet is removed. The lengths are checked against
the MAC header length of i_cfg in the clock of the start, which is also
when rate, MAC header length and N_rep are latched for the frame.

A start is accepted while no frame is in progress and in the clock of
done, so frames can follow each other with no idle clock. The host must
not start while busy is high otherwise (assertion a_start_when_idle). A
start and an abort in the same clock give an abort only, and a drop in the
clock of a start is ignored.

busy is high from the clock after an accepted start to the clock of done.
done is high in the clock in which the last sample is on the DAC port.
An abort while busy is high, outside the clock of done, clears the DAC
lanes from the next clock, pulses aborted in that clock and drops the rest
of the frame's packet. Packets behind it, including one still being
written, are kept. An abort while idle or in the clock of done has no
effect.

4 Frame building
================

4.1 Octet stream
----------------

The frame is built as one stream of octets. The PHY header leaves first as
three plain octets. The MAC header, the HCS, the header padding, the
payload, the CRC-32 and the payload padding follow, scrambled with one
scrambler state that steps by eight bits per octet. The HCS is computed
octet by octet over the PHY and MAC headers and sent from bit 15 down, so
its two octets are bit-reversed. The CRC-32 is computed over the payload
octets and sent least significant octet first. The stream is cut into
blocks of the sizes given in the following table, and the section that
ends a block decides what the next block carries.

===================  =======  =======  ===========  ===  ====
Block                Octets   Symbols  Bits/symbol  P    G_P
===================  =======  =======  ===========  ===  ====
header (any rate)    3        24       1            4    80
rate 0               3        24       1            4    80
rate 1               6        48       1            2    57
rate 2               12       96       1            1    40
rate 3               24       96       2            1    40
rate 4               48       96       4            1    40
rate 5               72       96       6            1    40
===================  =======  =======  ===========  ===  ====

A bit buffer of 16 bits joins the octets to the symbols. The mapper takes
one symbol per clock and writes it to p[P i] of the prespread buffer.

4.2 Codeset product
-------------------

Output n of a block is formed in eight clocks, one for each non-zero
shifted sequence (r = 0 to 7). Each clock reads the eight prespread
symbols of block column 8 ib to 8 ib + 7, with ib = (floor(n / 8) - r)
mod 12, applies the signs (-1)^popcount(r AND rev3(m XOR (n mod 8))) and
sums them in a three-level adder tree. Symbols between the prespread
positions are masked. A block takes 768 clocks, and the pipeline stages
are given in the following table.

=====  ===========================  =========================================
Stage  Step                         Content
=====  ===========================  =========================================
0      counters                     output n, sequence r, column ib
1      row read                     eight symbols per rail, eight signs
2      terms                        signed terms, 10 bits
3 - 5  adder tree                   4, 2 and 1 sums per rail
6      accumulate                   sum of eight rows, y[n]
7      gain                         y[n] x G_P
8      round                        add 2,048, shift by 12, saturate at 31
=====  ===========================  =========================================

4.3 Block schedule
------------------

Block 0 starts in the clock after the start is accepted and block 1 when
block 0 is done, both long before the preamble ends. Block n (n of 2 or
more) starts when the spreader reads block n - 1, which frees the other
buffer. The mapping takes at most about 100 clocks and the product 777,
against 1,365 1/3 clocks per block on air. Assertions a_block_built_a and
a_block_built_b check that no block is spread before it is built. The
frame's end is fixed when its last block is built.

5 Spreading and DAC lanes
=========================

A start accepted in clock c is registered in clock c + 1. A sample counter
then starts in clock c + 7 at minus the start lane and advances by three
per clock. Every clock covers exactly two chips, whose indices go through
five registered stages to the DAC port, so the first sample leaves in
clock c + 12 (TX_LATENCY) on the start lane. The stages are given in the
following table.

=====  ===========================================================
Stage  Content
=====  ===========================================================
1      two chip indices and the lane valids, end of frame
2      offset into the data section, pair index and SFD position
3      chip sign and block-buffer address
4      chip value (preamble, pilot or block output)
5      signed chip on its lanes, idle lanes zero (DAC port)
=====  ===========================================================

A preamble chip of index n (0 to 511) in a has the sign
XOR over t of x_t AND (W_t negative XOR x_(t-1)), where x_t is the bit of
n that carries delay D_t and x_0 is zero. A chip of b differs from a where
bit 8 of n is set. The alternation and the SFD signs are applied from the
pair index. In the data section chip 16 j + m of MCIDS block g carries
(-1)^popcount(j AND m) times a pilot or a block output.

6 Reset
=======

Reset clears every control register, both queues and the frame in
progress. TREADY and the DAC lanes are gated by i_rst_n directly, so they
are idle from the clock in which reset falls. The RAM enables are gated
the same way. The block buffers and the prespread buffer are not reset.
Their contents are used only after a block has been written.

7 Settings out of range
=======================

The host refuses rate codes 6 and 7, MAC header lengths over 16 and N_rep
outside 16 to 128, so those values cannot reach the unit. The case
statements of mub_tx and mub_tx_bits still map rate codes 6 and 7 to the
row of rate 0. These branches are not reached by any test.

8 Assertions
============

The concurrent assertions are given in the following table.

=============================  ===========================================
Assertion                      Property
=============================  ===========================================
a_no_ready_in_reset            TREADY low while i_rst_n is low
a_no_overflow                  no word written into a full FIFO
a_len_no_overflow              no entry pushed into a full length queue
a_len_no_underflow             no pop without an entry
a_head_when_buffered           head valid whenever an entry is held
a_read_inside_fifo             reads only inside the held words
a_dac_idle_in_reset            DAC lanes idle while i_rst_n is low
a_continuous_lanes             valid lanes contiguous within a clock
a_full_until_last              all lanes valid in every clock but the last
a_no_gap                       no idle clock inside a frame
a_block_built_a, _b            no block spread before it is built
a_start_when_idle              no start while a frame is in progress
=============================  ===========================================

9 Verification
==============

The unit testbench (dv/unit/tx) drives i_cmd, i_cfg and the stream input
and checks the DAC port in every clock. For every frame it checks the
clock and lane of the first sample, the sample count of the air interface
specification (section 9), done in the clock of the last sample,
contiguous lanes, idle lanes at zero, the preamble and SFD against a and b
built by the recursive construction in the testbench, every pilot chip
and the two samples of every chip. Frames of the reference model's
vectors (dv/scripts/gen_tx_vectors.py) are also compared sample by
sample. The tests are given in the following table.

=====================  ======================================================
Test                   Stimulus
=====================  ======================================================
tx_model_*             18 model frames: every rate, N_rep 16 and 128, MAC
                       headers of 0 to 16 octets, payloads of 0, 1, 12, 700
                       and 1,500 octets, every lane, idle gaps in the stream
tx_model_after_*       a model frame after an abort or a reset in the middle
                       of another frame, or started in the clock of done
tx_model_bad_*         the model's too long, too short and cut packets
tx_lengths             empty FIFO, cut with TREADY high, short and long
                       packets, a commit between write and start, drop
tx_fifo_full           TREADY low only at 2,048 octets held, release at the
                       end of a frame, a cut packet that fills the FIFO
tx_queue               200 short packets, drops in every clock while writing,
                       512 empty packets filling the length queue
tx_abort               abort in the preamble, in the payload while the next
                       packet is written, inside the latency, in the clock of
                       done, while idle, and a drop during a frame
tx_reset               reset in a frame and during a write, a beat in the
                       first clock after reset
tx_back_to_back        second start in the clock of done
tx_random              random packets (some unfit), starts, drops and aborts
                       against a queue model in the testbench
tx_randinit_*          a model frame and the abort test from a random
                       two-state start of the unit
=====================  ======================================================

The tests are listed in dv/tests/unit_tx.yaml and run with
``make test-sim TESTS=unit_tx``. All 50 runs passed in the simulator.

The faults in the following table were applied one at a time to a copy of
the RTL in a build folder and caught by the test named. They are
deliberate test faults, not part of the design, and they are not rerun by
CI. They were applied while the unit was written and have not been
repeated after the last change to the packet FIFO.

==================================================  ==========================
Fault                                               Caught by
==================================================  ==========================
64-QAM magnitude bits 01 and 10 swapped             model frame, rate 5
lane 1 takes the second chip on an even base        model frame
SFD sign taken from the reversed pair index         back_to_back
CRC-32 computed over the MAC header                 model frame
FIFO space released when the frame starts           fifo_full
abort does not release the frame's packet           abort
cut at 1,520 octets                                 lengths
codeset sign without the bit reversal of rev3       model frame
look-ahead slot from a non-zero count               queue
push bypasses the RAM while it holds entries        queue
octet reader writes both words into one slot        model frame
start refused in the clock of done                  model frame after frame
TREADY low at the cut length with the FIFO full     fifo_full
==================================================  ==========================

10 Limitations
==============

- A start while busy is high (outside the clock of done) gives no result.
  The host must not issue one.
- A last beat with TKEEP zero waits while the FIFO is full, although it
  needs no word.
- TREADY and the DAC lanes depend on i_rst_n through gates only, which
  adds a path from the reset input to these outputs.
- The data section of a frame is compared with the reference model only
  in the tx_model tests. The other tests check its pilots and length.
