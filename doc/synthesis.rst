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

Every row is measured on commit fcbba00 (RTL tree 9fee9b2), the present
RTL, on a shared machine. The row of mub_top is measured by make synth
and the rows of the units by make synth-units, both with two synthesis
threads.

Setup slack is the synthesis tool's static timing of the netlist at the slow
corner, with wire loads estimated from the area and an ideal clock. Hold
slack is the timer's, on the same netlist with no wire loads and an ideal
clock. The total negative setup slack is zero in every row. The results are
given in the following table.

========  =======  =========  =========  ==========  =========  =========
Block     Commit   Cells      Registers  Area (um2)  Setup WNS  Hold WNS
                                                     (ps)       (ps)
========  =======  =========  =========  ==========  =========  =========
mub_host  fcbba00  13,968     3,189      1,910.3     761.9      38.4
mub_tx    fcbba00  36,397     6,433      6,928.8     1,160.6    32.3
mub_fe    fcbba00  10,318     1,210      1,290.3     1,389.2    17.5
mub_acq   fcbba00  63,477     15,707     14,748.7    1,031.1    19.7
mub_cir   fcbba00  43,669     8,358      12,544.2    1,432.1    7.8
mub_fp    fcbba00  50,065     8,898      7,137.9     1,272.8    21.6
mub_rake  fcbba00  110,552    23,532     17,458.9    107.7      31.3
mub_rx    fcbba00  16,869     4,283      4,641.4     1,478.0    -0.1
mub_sts   fcbba00  93,165     11,087     11,807.4    946.0      19.3
mub_aoa   fcbba00  11,519     1,074      1,406.8     825.6      37.8
mub_top   fcbba00  440,404    83,599     79,161.3    714.4      17.5
========  =======  =========  =========  ==========  =========  =========

The area includes the 66 macros of mub_top. The timer's setup slack of
mub_top on the same netlist is 768.6 ps. mub_host, mub_rake, mub_sts and
mub_aoa gave the figures of their earlier runs (commits ad0b120 and
e3fdda0) to the digit.

On commit 97aa6cc the same run of make synth gave 433,885 cells, 83,346
registers and 78,585.0 um2, with 713.5 ps of setup slack (767.6 ps in the
timer) and 17.5 ps of hold slack. Its RTL differs from the present one in
the acquisition control of mub_acq, the spread of the noise bins in
mub_cir and in the estimate record of the package, and the graded
threshold floor of mub_fp. mub_top holds 6,519 more cells on fcbba00, 253
of them registers, which are those of mub_cir (235) and mub_fp (18) by
their names in the netlist. make synth-UNIT on an export of 97aa6cc gave
41,874 cells for mub_cir and 63,239 for mub_acq, and the row of mub_fp on
that commit was 49,929 cells. The three units alone therefore grow by
2,169 cells (mub_cir 1,795, mub_acq 238 and mub_fp 136), and 4,350 cells
of the growth of mub_top are not explained by them. The netlist does not
keep the hierarchy of its logic cells, so these cells were not assigned to
a unit. Most of the difference is in the mapping of adders, with 1,819
fewer full-adder cells (FAx1) and 3,976 more AO32x1, 1,431 more AO332x1,
1,058 more OR2x2, 1,022 more XOR2x2 and 845 more MAJx2 cells on fcbba00.
Between commit ad0b120 (455,651 cells) and 97aa6cc mub_top lost 21,766
cells while mub_fp alone gained 248, a change of the same kind in the
other direction, with 10,039 more FAx1 cells on 97aa6cc.

mub_rx alone holds 251 more cells than on 97aa6cc (16,618), with the same
registers. Its RTL differs only in its estimate port, which carries the
new spread field that mub_rx does not read. mub_tx and mub_fe hold 271 and
180 more cells than on commit 353e408, where their RTL differed only in
the configuration port, one bit narrower before the AoA mode. On commit
9ca036b, before the angle-of-arrival unit, mub_top held 398,617 cells.
mub_tx holds a second AES core and chip generator of its own, so mub_top
holds two of each. The worst setup paths of mub_top are given in the
following table.

=========  =====  =================================  ==========================
Slack      Cells  Start                              End
=========  =====  =================================  ==========================
714.4      11     i_paddr[8]                         o_prdata[24]
974.0      9      i_tx_tlast                         u_tx.u_fifo.look_r[0][11]
1,340.8    3      u_acq.u_metric.u_b_delay.g_ram     read address of the macros
                  .wr_addr_r[2]                      of u_acq.u_metric.u_b_delay
                                                     and u_acq.u_golay
                                                     .g_stage[7]
=========  =====  =================================  ==========================

The first is the APB read path, which passes from the address to the read
data within one clock and so carries both port budgets. The third is the
worst path between registers, from a delay-line address counter of mub_acq
to the read address of the macros of two other delay lines. Synthesis
merges the counters of several delay lines that count alike from reset,
also across units, so the counter drives many loads. The same path had
1,340.8 ps on commit 97aa6cc, 1,322.5 ps on commit e3fdda0 and 569.1 ps
on commit ad0b120, where it was the worst path of mub_top. On 97aa6cc the
worst path between registers ran from bit 0 of that counter into the
write address of the sample store of mub_rake (1,196.9 ps), and on
fcbba00 that path is not among the hundred worst paths between
registers. The worst path of a unit alone is in mub_rake, from the input
i_rxhdr into end_blocks_r, with 107.7 ps of slack after the input budget
of 30% of the period. The worst path of mub_sts alone is an
input-to-output path (946.0 ps), and its worst path between registers
runs from the pair sums of the second correlator into its energy
(u_corr_other.pair_re_r to u_corr_other.energy_odd_r, 29 cells), with
1,862.7 ps. The hold slack of -0.1 ps in mub_rx alone (total -3.5 ps) is
within the accuracy of a timing without wires and does not appear in
mub_top or in the layout of mub_rx (Mirabilite-UWB layout and sign-off,
section 4).

6 Structural checks
===================

The netlist of mub_top on commit fcbba00 holds no latch and no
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
above. Their results are given in Mirabilite-UWB layout and sign-off,
sections 4 and 6. The first three were run on each unit, on the commits
given there, and the last on the netlist of mub_top of commit fcbba00.

* placement, clock tree synthesis and routing, so no slack includes
  extracted wires or a real clock tree;
* timing at the fast corner, where hold is signed off;
* the equivalence check of the netlist against the RTL;
* simulation of the netlist.
