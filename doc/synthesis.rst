======================================
Mirabilite-UWB synthesis and timing
======================================

1 Flow
======

The whole design (mub_top) is synthesized for the ASAP7 PDK at 332.8 MHz
and timed at the slow corner. Each of the ten units can also be
synthesized alone under the same constraints, which takes under two
minutes and shows a failing path before the whole design has been built.
The synthesis tool, its script and the timer that reports hold slack are
described in tools/README.rst.

The targets are listed in the following table.

====================  =========================================================
Target                Result
====================  =========================================================
make synth            mub_top, in build/syn/
make synth-units      every unit in build/syn/units/UNIT/, then a table of all
make synth-UNIT       one unit (UNIT is host, tx, fe, acq, cir, fp, rake, rx,
                      sts or aoa)
====================  =========================================================

The RTL is read from rtl/common/common.f and rtl/mub_top.f, or from the
unit's own file list. The simulation models in rtl/macros/ are not read,
because the memory macros are black boxes given by their Liberty models.
Assertions are not built.

Each run writes the files given in the following table, where TOP is
mub_top or the unit's top module. None of them is committed.

======================  =======================================================
File                    Contents
======================  =======================================================
TOP.v                   gate netlist
TOP.results.rpt         cells, registers, area and slack
TOP.cells.rpt           cell usage and area by cell
TOP.memories.rpt        memories built from flops
TOP.setup.rpt           worst setup paths, one per endpoint
TOP.setup_internal.rpt  worst register-to-register setup paths
TOP.sta_setup.rpt       worst setup paths from the timer
TOP.sta_hold.rpt        worst hold paths from the timer
TOP.summary.txt         slack, checks and the worst path into each module
TOP.log, TOP.sta.log    logs of synthesis and of the timer
======================  =======================================================

A target fails when the setup slack is negative in the synthesis tool's
timing, in its estimate of the layout or in the timer, when a constraint
is not applied, or when the netlist holds a latch, a combinational loop or
an array of flops over 4,096 bits. All reports are written first. Hold slack before layout is reported but does
not fail the target, because hold is repaired after clock tree synthesis.

2 Libraries and macros
======================

Timing uses the slow-corner NLDM Liberty files of the RVT standard cells
(SS, 0.63 V, 100 C), in the groups AO, INVBUF, OA, SEQ and SIMPLE of the
ASAP7 platform of the layout flow. Fractional-drive cells, scan flops and
integrated clock gates are not used, as in the platform's own setup.

Arrays over 4,096 bits are placed in macros by the RAM wrappers of
rtl/common. The macros are listed in the following table.

====================  ==============  ===========================  ===========
Macro                 Wrapper         Organization                 In mub_top
====================  ==============  ===========================  ===========
fakeregfile_128x64    mub_ram_1r1w    128 x 64, one read, one      66
                                      write port
====================  ==============  ===========================  ===========

Note that the macro Liberty models have a single corner (0.7 V, 25 C), so
macro timing is not derated to the slow corner. The read data of
fakeregfile_128x64 is valid 218 ps after the clock.

3 Constraints
=============

syn/mub_top.sdc constrains the top and every unit alone. Times are in ps
and loads in fF. The constraints and their reasons are given in the
following table.

===================  ============  ============================================
Constraint           Value         Reason
===================  ============  ============================================
i_clk period         3,004.8       332.8 MHz
setup uncertainty    60            clock skew and jitter of the layout
hold uncertainty     20            clock skew of the layout
input delay, max     901.4         30% of the period for the sender's
                                   clock-to-output and wiring
input delay, min     50            the sender's shortest clock-to-output
i_rst_n delay, max   300.5         reset synchronizer at the block edge,
                                   leaving the period to the reset tree
output delay, max    901.4         30% of the period for the receiver's
                                   setup and wiring
output delay, min    -20           20 ps hold at the receiver
input drive          BUFx2         a small buffer of the same library
output load          3.0           a few gate inputs and a short wire
max fanout           16            buffer trees are built in synthesis
===================  ============  ============================================

The reset is a synchronous data input and is timed as one. No timing
exception (false path, multicycle path or maximum delay) is set.

A unit synthesized alone sees its inputs from other units at the same 30%
budget. This is pessimistic where the neighbour drives the port from a
register, so a path that starts at such a port and fails only in the unit
run is checked again in the run of mub_top before it is reported.

4 Build
=======

The netlist is built for speed. A build that trades spare time for area
made wide sums into ripple-carry chains that just met the synthesis tool's
own estimate of the layout, and the static timing of that netlist of
mub_top missed the clock by 103 ps. Built for speed, mub_top is about 6%
larger (59,238 um2 against 56,064 um2 for the build for area, both on the
RTL of 2026-12-20 08:18 UTC), and its worst paths are those of the RTL.

Buffer trees for nets of more than 16 readers are built in synthesis, so
that the netlist times close to its layout. Registers keep their polarity,
which the equivalence check needs. A memory of flops over 4,096 bits is an
error of the synthesis run.

5 Results
=========

The rows of mub_top, mub_aoa, mub_sts, mub_host and mub_rx are measured
on commit e3fdda0 of 2026-12-21 (RTL tree a8ee440), the RTL with the
angle-of-arrival unit, from one clone of the repository with one
synthesis thread (SYNTH_THREADS=1) on a shared machine. The row of
mub_top is measured by make synth from 05:01 UTC, and the unit rows by
make synth-UNIT from 05:05 UTC. The rows of the other six units are those
of make synth-units on commit 353e408, run from 00:09 UTC with two
threads, and were not measured again. Their own RTL did not change since,
but their configuration port grew by one bit with the AoA mode. The
layout synthesized them again on commit e3fdda0 with the same script,
with the same registers and cells that differ by up to 1.8%
(Mirabilite-UWB layout and sign-off, section 4).

Setup slack is the synthesis tool's static timing of the netlist at the slow
corner, with wire loads estimated from the area and an ideal clock. Hold
slack is the timer's, on the same netlist with no wire loads and an ideal
clock. The total negative setup slack is zero in every row. The results are
given in the following table.

========  =======  =========  =========  ==========  =========  =========
Block     Commit   Cells      Registers  Area (um2)  Setup WNS  Hold WNS
                                                     (ps)       (ps)
========  =======  =========  =========  ==========  =========  =========
mub_host  e3fdda0  14,184     3,185      1,933.5     770.1      38.4
mub_tx    353e408  36,126     6,433      6,903.6     1,193.7    32.3
mub_fe    353e408  10,138     1,210      1,266.1     1,373.3    17.5
mub_acq   353e408  64,248     15,706     14,835.5    621.3      19.7
mub_cir   353e408  41,906     8,123      12,314.7    1,428.9    7.8
mub_fp    353e408  49,759     8,860      7,095.5     1,298.5    21.6
mub_rake  353e408  109,870    23,373     17,354.3    93.2       31.3
mub_rx    e3fdda0  16,618     4,283      4,645.9     1,511.2    -0.1
mub_sts   e3fdda0  93,165     11,087     11,807.4    946.0      19.3
mub_aoa   e3fdda0  12,430     1,074      1,492.0     949.4      38.4
mub_top   e3fdda0  433,698    83,160     78,481.9    724.5      17.5
========  =======  =========  =========  ==========  =========  =========

The area includes the 66 macros of mub_top. On commit 9ca036b, before the
angle-of-arrival unit, the same run gave mub_top 398,617 cells, 77,094
registers and 73,625.7 um2, with 713.3 ps of setup slack. The 6,066
registers added since then are those of the four units whose RTL changed,
within one register: mub_sts gained 4,590 with its second correlator,
mub_aoa brings 1,074, mub_rx gained 269 and mub_host 134. The cells of
mub_top grew by 35,081, less than the 50,862 by which the four units grew
when each is synthesized alone. The speed goal of the whole design aims
at a period of its own (1,309 ps on commit e3fdda0, 1,334 ps on 9ca036b),
so its units are not built as they are alone, and the difference was not
traced further. mub_tx holds a second AES
core and chip generator of its own, so mub_top holds two of each. The
worst setup paths of mub_top are given in the following table.

=========  =====  =================================  ==========================
Slack      Cells  Start                              End
=========  =====  =================================  ==========================
724.5      13     i_paddr[2]                         o_prdata[20]
825.4      14     i_tx_tlast                         u_tx.u_fifo.look_r[0][17]
1,322.5    3      u_acq.u_metric.u_b_delay.g_ram     macro read address of
                  .wr_addr_r[2]                      u_acq.u_golay.g_stage[7]
=========  =====  =================================  ==========================

The first is the APB read path, which passes from the address to the read
data within one clock and so carries both port budgets. The third is the
worst path between registers, from a delay-line address counter of
mub_acq to the read address of a macro (equal counters of several delay
lines are merged in synthesis). The worst path of a unit alone, on
commit 353e408, is in mub_rake, from the input i_rxhdr into end_blocks_r
(36 cells), with 93.2 ps of slack after the input budget of 30% of the
period. Its worst path between registers runs into the pilot loop
(u_track.sin_r to u_track.p_as_r, 44 cells), with 186.8 ps. The worst path of mub_sts
alone is an input-to-output path (946.0 ps), and its worst path between
registers runs from the pair sums of the second correlator into its
energy (u_corr_other.pair_re_r to u_corr_other.energy_odd_r, 29 cells),
with 1,862.7 ps. The worst path of mub_aoa alone is also an
input-to-output path (949.4 ps), and its worst path between registers
(u_phase.spacing_r to u_phase.space_hi_r, 22 cells) has 1,992.5 ps. The
hold slack of -0.1 ps in mub_rx alone (total -3.8 ps) is within the
accuracy of a timing without wires and does not appear in mub_top or in
the layout of mub_rx (Mirabilite-UWB layout and sign-off, section 4).

6 Structural checks
===================

The netlist of mub_top on commit e3fdda0 holds no latch and no
combinational loop, and no array of flops exceeds 4,096 bits. Flop arrays
are found by instance name, so a large store written as many separately
named registers would not be found. The largest arrays of flops are given
in the following table.

===================================================  ======
Array                                                Bits
===================================================  ======
u_fp.pair_sum_r                                      3,328
u_fp.mag_r                                           3,200
u_rake.u_mrc.buf_r                                   2,496
u_sts.u_corr_ref.acc_re_r, acc_im_r                  1,408 each
u_sts.u_corr_other.acc_re_r, acc_im_r                1,408 each
u_acq.u_golay.g_stage[3].u_delay.g_flops.line_r      1,386
u_tx.u_spread.v_re_r, v_im_r                         1,152 each
===================================================  ======

7 Not run
=========

The following steps belong to make pnr and are not part of the results
above. Their results on the same commit are given in Mirabilite-UWB
layout and sign-off, sections 4 and 6, where the first three were run on
each unit and the last on the netlist of mub_top.

* placement, clock tree synthesis and routing, so no slack includes
  extracted wires or a real clock tree;
* timing at the fast corner, where hold is signed off;
* the equivalence check of the netlist against the RTL;
* simulation of the netlist.

make synth-UNIT of mub_fe, mub_tx, mub_acq, mub_cir, mub_fp and mub_rake
was not run on commit e3fdda0, so their rows in section 5 are those of
commit 353e408.
