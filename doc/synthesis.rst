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

The rows of mub_top and mub_fp are measured on commit 97aa6cc (RTL tree
6a25447), the present RTL, on a shared machine. The row of mub_top is
measured by make synth with two synthesis threads, and that of mub_fp by
make synth-fp with one. The rows of mub_host, mub_acq, mub_rake and
mub_aoa are those of make synth-UNIT on commit ad0b120 (RTL tree
a81d93f), whose RTL differs from the present one only in mub_fp. The
rows of mub_rx and mub_sts are those of make synth-UNIT on commit
e3fdda0, and the rows of mub_tx, mub_fe and mub_cir those of make
synth-units on commit 353e408. The RTL of these five units and the
package did not change since, apart from the configuration port of
mub_tx, mub_fe and mub_cir, which grew by one bit with the AoA mode. The
layout synthesized those three again on commit e3fdda0 with the same
script, with the same registers and cells that differ by up to 1.8%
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
mub_host  ad0b120  13,968     3,189      1,910.3     761.9      38.4
mub_tx    353e408  36,126     6,433      6,903.6     1,193.7    32.3
mub_fe    353e408  10,138     1,210      1,266.1     1,373.3    17.5
mub_acq   ad0b120  63,239     15,707     14,733.6    1,008.9    18.9
mub_cir   353e408  41,906     8,123      12,314.7    1,428.9    7.8
mub_fp    97aa6cc  49,929     8,879      7,118.9     1,319.6    21.6
mub_rake  ad0b120  110,552    23,532     17,458.9    107.7      31.3
mub_rx    e3fdda0  16,618     4,283      4,645.9     1,511.2    -0.1
mub_sts   e3fdda0  93,165     11,087     11,807.4    946.0      19.3
mub_aoa   ad0b120  11,519     1,074      1,406.8     825.6      37.8
mub_top   97aa6cc  433,885    83,346     78,585.0    713.5      17.5
========  =======  =========  =========  ==========  =========  =========

The area includes the 66 macros of mub_top. The timer's setup slack of
mub_top on the same netlist is 767.6 ps. On commit e3fdda0, before this
RTL's changes to the host, acquisition, rake, first-path and
angle-of-arrival units, the same run gave 433,698 cells, 83,160
registers and 78,481.9 um2, with 724.5 ps of setup slack. The 186
registers added since then are within 3 of the growth of those five
units alone (mub_rake 159, mub_fp 19, mub_host 4, mub_acq 1, mub_aoa 0
against their e3fdda0 or 353e408 rows).

On commit ad0b120, whose RTL differs from the present one only in the
threshold floor of mub_fp, the same run gave 455,651 cells, 83,348
registers and 80,985.9 um2, with 569.1 ps of setup slack, and a second run
there gave the same netlist figures. mub_top holds 21,766 fewer cells on
97aa6cc than on ad0b120, 2 of them registers. Most of the others are in
the mapping of adders, with 10,039 more full-adder cells (FAx1) and
19,769 fewer XOR2x2, XNOR2x2 and MAJx2 cells on 97aa6cc, and the
remainder is spread over other logic cells. mub_fp alone holds 248 more
cells on 97aa6cc than on ad0b120. The netlist does not keep the hierarchy
of its logic cells, so the changed adders were not assigned to a unit,
and why a difference of two registers in mub_fp moves them was not
traced. On commit 9ca036b, before the
angle-of-arrival unit, mub_top held 398,617 cells. mub_tx holds a second
AES core and chip generator of its own, so mub_top holds two of each. The
worst setup paths of mub_top are given in the following table.

=========  =====  =================================  ==========================
Slack      Cells  Start                              End
=========  =====  =================================  ==========================
713.5      13     i_paddr[7]                         o_prdata[30]
913.7      12     i_tx_tlast                         u_tx.u_fifo.look_r[1][14]
1,196.9    9      u_acq.u_metric.u_b_delay.g_ram     u_rake.u_store.wr_addr_r[4]
                  .wr_addr_r[0]
=========  =====  =================================  ==========================

The first is the APB read path, which passes from the address to the read
data within one clock and so carries both port budgets. The third is the
worst path between registers, from a delay-line address counter of mub_acq
into the write address of the sample store of mub_rake. Synthesis merges
the counters of several delay lines that count alike from reset, also
across units, so the counter drives many loads. Its path from bit 2 to the
read address of the macros of u_acq.u_golay.g_stage[7] and
u_acq.u_metric.u_b_delay has 1,343.8 ps of slack. It had 1,322.5 ps on
commit e3fdda0 and 569.1 ps on commit ad0b120, where it was the worst path
of mub_top. The worst path of a unit alone is in mub_rake, from the input
i_rxhdr into end_blocks_r, with 107.7 ps of slack after the input budget
of 30% of the period. The worst path of mub_sts alone, on commit e3fdda0,
is an input-to-output path (946.0 ps), and its worst path between
registers runs from the pair sums of the second correlator into its energy
(u_corr_other.pair_re_r to u_corr_other.energy_odd_r, 29 cells), with
1,862.7 ps. The hold slack of -0.1 ps in mub_rx alone (total -3.8 ps) is
within the accuracy of a timing without wires and does not appear in
mub_top or in the layout of mub_rx (Mirabilite-UWB layout and sign-off,
section 4).

6 Structural checks
===================

The netlist of mub_top on commit 97aa6cc holds no latch and no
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

make synth-UNIT was run on the present RTL for mub_fp alone. The other
rows of section 5 are those of the commits given there, whose RTL of
each unit and of the package is the present one, apart from the
configuration port of mub_tx, mub_fe and mub_cir.
