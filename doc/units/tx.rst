===========================
mub_tx transmit path
===========================

1 Structure
===========

The transmit path buffers the MAC's packets and, on a start command, sends
the oldest one as a frame on the three DAC lanes. The preamble and SFD are
generated from the chip index. The header and payload are built block by
block (bits, scrambling, mapping, prespreading and the codeset product) into
one of two block buffers while the other is spread with its pilots. With
STS_MODE set in the bank, a start sends an STS frame instead, whose chips
come from the unit's own STS generator (section 6). The unit is built from
the leaf modules given in the following table.

=================  ==============================================================
Module             Function
=================  ==============================================================
mub_tx_fifo        packet RAM, length queue, write-side cut, octet reader
mub_tx_bits        octet stream, HCS, CRC-32, scrambler, bit buffer and mapper
mub_tx_ccdm        prespread buffer and codeset product, eight terms per clock
mub_tx_spread      block buffers, preamble, SFD, pilots, MCIDS spreading, lanes
mub_tx             command decode, status, frame settings, block scheduling
mub_sts_gen        STS chips from AES-128 in counter mode (rtl/sts)
=================  ==============================================================

rtl/tx/tx.f reads rtl/sts/sts.f first, so every build that reaches tx.f
(the whole design, make synth-tx and the unit testbench) reads the
generator exactly once. rtl/mub_top.f must therefore not list sts.f again.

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
STS start, i_sts.ok set                  TXR_OK           0
STS start, i_sts.ok clear                TXR_BAD_LEN      0
=======================================  ===============  ==================

A refused or dropped packet is removed. The lengths are checked against
the MAC header length of i_cfg in the clock of the start, which is also
when rate, MAC header length and N_rep are latched for the frame. An STS
start takes no packet, so it is never refused for TXR_NO_PACKET and leaves
the queue and pkt_ready as they were, whether it is accepted or refused.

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
3      chip sign and block-buffer address, STS chip or gap
4      chip value (preamble, pilot, block output, STS chip or zero)
5      signed chip on its lanes, idle lanes zero (DAC port)
=====  ===========================================================

A preamble chip of index n (0 to 511) in a has the sign
XOR over t of x_t AND (W_t negative XOR x_(t-1)), where x_t is the bit of
n that carries delay D_t and x_0 is zero. A chip of b differs from a where
bit 8 of n is set. The alternation and the SFD signs are applied from the
pair index. In the data section chip 16 j + m of MCIDS block g carries
(-1)^popcount(j AND m) times a pilot or a block output.

6 STS frames
============

6.1 Start
---------

With i_cfg.sts_mode set, an accepted start sends the STS frame of the air
interface specification, section 12, after the usual preamble and SFD.
In the clock of the start, mub_sts_gen latches the key and counter value
of i_sts and the STS_SEG code, and mub_tx latches the code and N_rep. The
host advances the active TX_V in the next clock, which the frame
therefore does not see. A refused STS start sends nothing and leaves the
generator idle.

No block is built for an STS frame, so its end is set at the launch from
N_rep and the segment count. Every launch clears the block schedule,
because an STS frame started in the clock of a data frame's done would
otherwise take that frame's block count as its length (assertion
a_sts_no_blocks).

6.2 Gaps and chips
------------------

The spreader keeps its two chip indices per clock and its five stages.
In an STS frame, stage 3 sorts every chip after the SFD by its offset d
from the SFD reference in chips, which stage 2 gives. The chip lies in a
gap when d mod 2,560 is below 512, is an STS chip when it is not in a gap
and d is below 2,560 N_seg, and is sent as zero otherwise. Gap samples
are zero on both rails with the lane valids high. STS chips take the
preamble amplitude with the generator's sign, and no block buffer is
read.

The generator shows its next two chips from registers, and stage 3 takes
them in the same clock. A chip index that appears in two clocks is taken
once, as given in the following table.

============  ===========================  =================================
Sample base   Chip 0                       Chip 1
============  ===========================  =================================
even          next generator chip          the one after it when chip 0 is
                                           an STS chip, else the next one
odd           sign held from chip 1 of     next generator chip
              the previous clock
============  ===========================  =================================

The generator has its first blocks 16 clocks after the start and gives
128 chips per 10 clocks after that. The first STS chip is needed more than
16,000 clocks after the start, and the spreader takes 1.5 chips per clock
on average, so the generator is never empty when a chip is taken
(assertion a_sts_chips_ready). All 2,048 N_seg chips are taken by the
clock of done (a_sts_ends_with_frame).

6.3 Abort
---------

An abort of an STS frame clears the DAC lanes as for a data frame, stops
the generator and drops no packet. The next start flushes the generator
again, so the stop only idles the AES core early (a_sts_idle_after_abort).
A drop during an STS frame frees its packet's words at once, because the
STS frame owns none.

6.4 Synthesis
-------------

make synth-tx gives the unit with its generator 36,126 cells, 6,433
registers and an area of 6,903.6 um2. At 332.8 MHz in the slow corner the
synthesis timing gives a setup WNS of +1,193.7 ps, and the timer +1,288.2
ps for setup and +32.3 ps for hold (unit alone, ideal clock, no wires).
Of the register-to-register paths, the worst one into the generator has
a slack of +2,061.1 ps.

7 Reset
=======

Reset clears every control register, both queues and the frame in
progress. TREADY and the DAC lanes are gated by i_rst_n directly, so they
are idle from the clock in which reset falls. The RAM enables are gated
the same way. The block buffers and the prespread buffer are not reset.
Their contents are used only after a block has been written.

8 Settings out of range
=======================

The host refuses rate codes 6 and 7, MAC header lengths over 16 and N_rep
outside 16 to 128, so those values cannot reach the unit. The case
statements of mub_tx and mub_tx_bits still map rate codes 6 and 7 to the
row of rate 0. These branches are not reached by any test.

The register port refuses STS_SEG code 3, so it cannot reach the unit
either. The spreader would send it as four segments, as the generator
counts it, and the generator's assertion fires on a start with that code.

9 Assertions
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
a_sts_no_blocks                no block scheduled or built in an STS frame
a_sts_chips_ready              no STS chip taken before the generator has it
a_sts_no_underrun              generator never reports an underrun
a_sts_ends_with_frame          every STS chip taken by the clock of done
a_sts_idle_after_abort         generator idle in the clock of aborted
=============================  ===========================================

10 Verification
===============

The unit testbench (dv/unit/tx) drives i_cmd, i_cfg and the stream input
and checks the DAC port in every clock. For every frame it checks the
clock and lane of the first sample, the sample count of the air interface
specification (section 9), done in the clock of the last sample,
contiguous lanes, idle lanes at zero, the preamble and SFD against a and b
built by the recursive construction in the testbench, every pilot chip
and the two samples of every chip. Frames of the reference model's
vectors (dv/scripts/gen_tx_vectors.py) are also compared sample by
sample.

For an STS frame the testbench checks the same timing and preamble, the
sample count of the air interface specification (section 12.1), zero
gap samples and chips of +-10 on the in-phase rail held for two samples.
The STS vectors of dv/scripts/sts_model_vectors.py are compared sample
by sample. In every STS test the bank and i_sts are replaced by random
values in the clock after the start, so a setting read later than the
start shows as a difference from the model. The tests are given in the
following table.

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
tx_randinit_*          a model frame, the abort test and a model STS frame
                       from a random two-state start of the unit
tx_sts_model_*         5 model STS frames: STS_SEG 0 to 2, N_rep 16 to 128,
                       every lane, and one at the highest counter value
                       that the limit allows
tx_sts_after_*         a model STS frame after an STS frame aborted or reset
                       inside its STS part, or started in the clock of done
                       of a data frame or of an STS frame (two model frames
                       with consecutive counter values)
tx_sts_queue           refused STS starts with and without a buffered
                       packet, an STS start with an empty queue, a drop
                       and a write during an STS frame
tx_sts_abort           aborts in the latency, the preamble, a gap, the
                       chips and the last clocks of STS frames, and in the
                       clock of done, then a model STS frame
tx_random_sts          tx_random with a quarter of the starts STS starts,
                       one in ten of them refused
=====================  ======================================================

Every tx_sts test except tx_sts_queue and tx_random_sts also keeps a data
packet in the queue across the STS frames and sends it whole afterwards.

The tests are listed in dv/tests/unit_tx.yaml and run with
``make test-sim TESTS=unit_tx``. All 73 runs passed in the simulator.

The data-frame faults in the following table were applied one at a time
to a copy of the RTL in a build folder and caught by the test named. They
are deliberate test faults, not part of the design, and they are not rerun
by CI. They were applied while the unit was written and have not been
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

The STS faults in the following table were applied in the same way, one
at a time, and each faulty copy was run with seed 1 in six tests: a model
STS frame alone (tx_sts_model), after a data frame (tx_sts_after_frame)
and after an STS frame (tx_sts_after_sts), tx_sts_queue, tx_sts_abort and
tx_random_sts, with vectors of sts_model_vectors.py drawn from other
seeds than those of the test list. They are also deliberate test faults,
not part of the design, and they are not rerun by CI.

==============================================  ==================================
Fault                                           Caught by
==============================================  ==================================
odd base, chip 0 from the generator, not held   all six
chip 0 taken on an odd base as well             all six
gap of 510 chips                                all six
block schedule kept at an STS launch            tx_sts_after_frame, tx_random_sts
STS start pops the queue head                   all six
generator started one clock after the start     all six
gap chips not silenced                          all six
generator not stopped at an abort               tx_sts_abort, tx_random_sts
==============================================  ==================================

11 Limitations
==============

- A start while busy is high (outside the clock of done) gives no result.
  The host must not issue one.
- A last beat with TKEEP zero waits while the FIFO is full, although it
  needs no word.
- TREADY and the DAC lanes depend on i_rst_n through gates only, which
  adds a path from the reset input to these outputs.
- The data section of a frame is compared with the reference model only
  in the tx_model tests. The other tests check its pilots and length.
- The STS part of a frame is compared with the model only in the tests
  with vectors. tx_sts_queue and tx_random_sts check its gaps, chip
  amplitudes, chip holds and length.
- mub_tx takes i_sts.ok as given and does not check the counter limit or
  STS_READY itself.
