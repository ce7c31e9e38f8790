==================================
Mirabilite-UWB layout and sign-off
==================================

1 Flow
======

The design synthesizes to about 440,000 cells with 66 register-file
macros, which is far past the 40,000 cells that the layout flow takes
whole. It is therefore laid out unit by unit. Each of the ten units is
synthesized alone, then placed, given its clock tree and routed on ASAP7
by the router under the stock OpenROAD flow scripts. Every unit uses the
same flow settings (syn/config.mk) and the same constraints
(syn/mub_top.sdc, described in Mirabilite-UWB synthesis and timing,
section 3). The five units with macros also read a placement file of
their own (section 3). The routed netlist of each unit is then proved
equal to the unit's RTL. The synthesized netlist of the whole design,
mub_top, is simulated at the top level. The tools behind each step are
listed in tools/README.rst.

The layout reads an export of the last commit into build/pnr/src, so
that edits in the work tree during a run do not mix two versions of a
unit. PNR_SRC names another export folder, which is how the units of
section 4 were laid out from the commits given there. The flow settings
and placement files are read from the work tree.

The targets are listed in the following table. Every output is written
under build/pnr/ and none of it is committed.

====================  ==========================================================
Target                Steps
====================  ==========================================================
make pnr              every unit, the netlist simulations and the summary in
                      build/pnr/pnr_summary.txt
make pnr-UNIT         one unit: synthesis, layout, equivalence and its row
make pnr-flow-UNIT    synthesis and layout of one unit
make pnr-eq-UNIT      as pnr-flow-UNIT, then the equivalence check
make pnr-gate         the top-level test and the start from X on the
                      synthesized mub_top
make pnr-report       the summary of the runs already made, with the router
                      violations of each unit sorted by rule, layer and place
make pnr-clean        removes build/pnr, so that the next run exports the
                      last commit again
====================  ==========================================================

UNIT is fe, aoa, host, rx, tx, cir, fp, acq, sts or rake. The units run
in this order, smallest first. The layout flow of each unit runs on three cores
(PNR_CORES), and one unit is laid out at a time. A target fails when any
unit or check misses, after every unit has run.

2 Flow settings
===============

The settings of syn/config.mk are given in the following table. Other
settings are the defaults of the flow's ASAP7 platform.

=========================  ===============  ===================================
Setting                    Value            Reason
=========================  ===============  ===================================
cell libraries             RVT, NLDM        as synthesis
corners                    WC, BC           slow (SS, 0.63 V, 100 C) and fast
                                            (FF, 0.77 V, 25 C)
macros                     fakeregfile      LEF and Liberty of the platform;
                           128x64           the GDS is empty
die of the units with      fixed per unit   the die that a core utilization of
macros                     (section 3)      40% (mub_rx, mub_tx, mub_cir) or
                                            30% (mub_acq, mub_rake) gave, held
                                            so that the placement files stay
                                            valid
core utilization of the    40%              room for the buffers of timing
other units                                 repair
macro placement            one file per     section 3
                           unit
port pins of the units     top and bottom   the left and right core edges hold
with macros                edges only       the backs of the macro columns
placement density          0.55             a little under the platform's 0.60,
                                            for the same buffers
macro halo                 2 um on the pin  room for the wires that leave the
                           side only        pins; wider halos routed worse
                                            (section 7)
M5 keep-out of mub_acq     40 to 200 nm     no V4 on the M5 tracks inside the
and mub_rake               inside each pin  macro (section 7.4)
                           edge
hold margin                5 ps             room for the extracted wires after
                                            the repair
router seed (OR_SEED)      1, and 2 for     seed 1 left two violations in
                           mub_acq          mub_acq on the release RTL
                                            (section 7.2)
cell padding of mub_rake   1 site on each   the hold buffers crowded the rows
                           side in global,  beside a macro and left the route
                           2 in detailed    unfinished (sections 7.3 and 7.4)
                           placement
=========================  ===============  ===================================

The clock, the port delays and their minimum and maximum values come from
syn/mub_top.sdc alone. No timing exception is set.

3 Macro placement
=================

The register-file macro of the platform (fakeregfile_128x64, 8.36 by
33.6 um) has all 210 of its signal pins on one long edge, in M4, each a
24 nm square 144 nm from the next. Its own M4 power straps start 48 nm
inside that edge. The other long edge (the back) and the short edges
have no pins. Each unit with macros places them by a file of its own,
syn/mub_UNIT_macros.tcl, read through the flow's MACRO_PLACEMENT_TCL. Each
file lists the position, orientation and halo of every macro of the unit
and stops the flow if a macro of the netlist is missing from it. The
files are written by syn/macro_placement.py from a table of columns and
the core of each unit in syn/config.mk.

The macros stand in columns that span the core height. A column at the
left core edge is turned MY, so that its pins face right, and a column at
the right edge is turned R0, so that its pins face left. Both have their
backs on the core edge. Columns between them hold pairs of macros back to
back, the left one turned R0 and the right one MY. Every pin edge thus
faces standard-cell rows, never the die edge or another macro's back.
The rows between a pin edge and the nearest macro across them are 35.7
um wide in mub_rx, 41 to 55 um in mub_tx, mub_cir and mub_acq, and 212
um in mub_rake. The macros of one column are spread evenly over the core
height, so that rows and wires pass between them.

The position of each macro is set to the nanometre by the following
rules.

* Every pin centre lies on an M4 track (macro bottom edge a multiple of
  48 nm, as the tracks start 12 nm above the die edge and the first pin
  centre lies 60 nm above the macro's bottom edge).
* Every pin centre lies midway between two M5 tracks, 24 nm from each.
  The router then enters each pin on M4 from outside the macro. A V4 via
  on the pin itself would put its M4 enclosure within 13 nm of the
  macro's power strap (section 7.1). The macro has no shape on M5.
* The pin edge keeps at least 0.6 um from the M5 power stripes of the
  grid, which run every 5.4 um.
* The two macros of a pair are 56 nm apart, the least gap that keeps the
  pins of both off the M5 tracks.

The halo keeps cells 2 um off the pin edge, and no halo is set on the
other edges. The platform's rows stop 2 um short of every macro edge
(MACRO_ROWS_HALO_X and MACRO_ROWS_HALO_Y), so cells keep that distance
from the other edges too.

In mub_acq and mub_rake the placement file also sets a routing
obstruction on M5 over the pin strip of every macro, from 40 to 200 nm
inside the pin edge and over the macro's height. It closes the M5 tracks
that lie over the macro next to its pins, where a V4 would put its M4
enclosure against the macro's power strap, and keeps 40 nm from a wire
on the first track outside the edge. The flow removes the obstruction
before its final report.

The columns of each unit are given in the following table, from left to
right. The macro names are those of the RAM wrapper (tiles g_row and
g_col of each array).

========  ================================  ==============================
Unit      Column                            Macros, bottom up
========  ================================  ==============================
mub_rx    left edge                         u_buf rows 0, 1
          pair                              u_buf rows 2, 3 (left) and
                                            u_ccdm columns 2, 3 (right)
          right edge                        u_ccdm columns 0, 1
mub_tx    left edge                         u_ram rows 0, 1
          pair                              u_ram rows 2, 3 (left) and
                                            u_len_ram rows 2, 3 (right)
          right edge                        u_len_ram rows 0, 1
mub_cir   left edge                         bank 0, main rows 0, 1 and
                                            group rows 0, 1
          pair                              bank 1 (left), bank 2 (right)
          pair                              u_delay row 0 (left) and row 1
                                            (right), columns 0 to 3
          right edge                        bank 3
mub_acq   left edge                         metric column 0, rows 0 to 3
          pair                              metric column 1 (left), Golay
                                            stage 8 (right)
          pair                              Golay stage 7 (left), stage 5
                                            (right)
          right edge                        metric column 2, rows 0 to 3
mub_rake  left edge                         u_store rows 0 to 2
          right edge                        u_store rows 3 to 5
========  ================================  ==============================

4 Results by unit
=================

Every unit is laid out from the present RTL (RTL tree 9fee9b2, commit
71cf6d9 and later) or from an earlier commit whose RTL of that unit is
the same, by make pnr-UNIT on a shared machine. Since the earlier commits
the package has only gained the spread field of the estimate record
(mub_est_s). Cells are the placed standard cells without fill, tap and
decap cells, and every die is square. The commit of each row is the
export that the layout read, as follows:

* mub_fe, mub_rx, mub_tx and mub_sts on commit e3fdda0 (RTL tree
  a8ee440), from 05:01 UTC, each on one core (PNR_CORES=1) and mub_sts on
  two. Of these units only mub_rx carries the estimate record, on an
  input port whose new spread field it does not read, and its layout was
  not repeated.
* mub_host and mub_aoa on commit 58a9663, whose RTL differs from the
  present one only in mub_rake, mub_acq, mub_cir, mub_fp and the
  estimate record, one at a time on two cores from 14:48 UTC.
* mub_rake on commit ad0b120, whose RTL differs from the present one
  only in mub_acq, mub_cir, mub_fp and the estimate record, with the flow
  settings of commit 1343d84 (the M5 keep-out of section 3 and the cell
  padding of section 2), from 16:07 UTC on three cores.
* mub_acq on commit 7107587 (rtl/acq tree c99bf8e, as on the present
  commit) on three cores.
* mub_cir on commit 5e7fa7d (RTL tree a93c799), whose RTL differs from
  the present one only in mub_fp, on three cores.
* mub_fp on commit 71cf6d9 (RTL tree 9fee9b2) on three cores.

The flow settings and placement files of commits 7107587, 5e7fa7d and
71cf6d9 are those of the present commit.

The size and route of each unit are given in the following table.

========  =======  ========  ======  ========  ==========  =====  ========  =====
Unit      Commit   Placed    Macros  Die side  Router      Open   Flow      Cores
                   cells             (um)      violations  nets   time (s)
========  =======  ========  ======  ========  ==========  =====  ========  =====
mub_fe    e3fdda0  10,903    0       60.80     0           0      94        1
mub_aoa   58a9663  12,656    0       63.26     0           0      75        2
mub_host  58a9663  17,002    0       73.11     0           0      82        2
mub_rx    e3fdda0  21,581    8       109.32    0           0      194       1
mub_tx    e3fdda0  42,720    8       122.46    0           0      1,112     1
mub_cir   5e7fa7d  54,873    24      180.70    0           0      117       3
mub_fp    71cf6d9  55,049    0       137.58    0           0      85        3
mub_acq   7107587  71,969    20      224.10    0           0      101       3
mub_sts   e3fdda0  100,982   0       175.81    0           0      309       2
mub_rake  ad0b120  136,016   6       233.34    0           0      1,425     3
========  =======  ========  ======  ========  ==========  =====  ========  =====

The worst slack in ps at each corner, from extracted wires with the clock
tree in place, and the equivalence check are given in the following
table. The total negative slack is zero in every row.

========  =======  ========  =======  ========  =======  ============  =========
Unit      Commit   Setup WC  Hold WC  Setup BC  Hold BC  Equivalence   Check
                                                                       time (s)
========  =======  ========  =======  ========  =======  ============  =========
mub_fe    e3fdda0  1,467.8   37.4     1,774.8   5.7      equal         23
mub_aoa   58a9663  799.9     44.0     974.3     15.6     equal         25
mub_host  58a9663  630.8     30.3     892.2     11.0     equal         10
mub_rx    e3fdda0  1,409.9   39.0     1,589.9   5.2      equal         22
mub_tx    e3fdda0  691.4     38.3     1,294.0   7.5      equal         42
mub_cir   5e7fa7d  1,354.5   33.3     1,735.4   6.0      equal         8
mub_fp    71cf6d9  1,448.3   38.8     1,774.5   6.5      equal         100
mub_acq   7107587  556.5     31.9     1,354.4   5.5      equal         18
mub_sts   e3fdda0  787.0     42.9     977.0     7.5      equal         525
mub_rake  ad0b120  2.5       16.1     1,107.6   6.7      equal         109
========  =======  ========  =======  ========  =======  ============  =========

Every unit meets the requirements of the release: every net is routed with
no router violation, setup and hold slack from extracted wires is positive
at both corners, and the routed netlist is equal to the RTL. The flow time
is the wall time of the layout flow on a machine shared with other jobs (a
load average of 7 to 24 during the runs up to commit ad0b120), and varies
with its load. mub_rake routed clean at its first attempt on commit
ad0b120, and mub_acq, mub_cir and mub_fp at theirs on the commits above,
with the settings that the fourth attempts of mub_acq and mub_rake on
commit b7aeed1 found (section 7.4).

On commit ad0b120, before the change of the acquisition control, mub_acq
had 73,313 placed cells and 687.0 ps of setup slack at the slow corner.
Its worst setup path at that corner now runs from the input i_smp[54] into
u_ctrl.state_r[2], with 556.5 ps of slack. mub_cir holds 5,998 fewer
placed cells than on commit b7aeed1 (60,871), although its netlist from
synthesis grew by about 1,800 cells with the spread of the noise bins
(Mirabilite-UWB synthesis and timing, section 5), and its hold slack rose
from 10.2 and 2.8 ps to 33.3 and 6.0 ps. The cause of that difference was
not traced.

The worst setup path of mub_rake at the slow corner runs from the input
i_rxhdr into end_blocks_r, with 2.5 ps of slack (10.4 ps on the RTL of
commit b7aeed1 and 111.2 ps in the layout of commit 9ca036b), and starts
after the input budget of 30% of the period (Mirabilite-UWB synthesis and
timing, section 3). The hold repair of mub_rake added 17,384 buffers after
clock tree synthesis and 918 after global routing. The worst setup path
of mub_sts on commit e3fdda0 runs from the input i_tl to the output
o_lag, with 787.0 ps of slack, and carries the budgets of both ports.

5 Equivalence
=============

The reference of each unit is written from the unit's RTL by the
synthesis tool, with the memory macros as black boxes compared at their
pins. The checker then proves the routed netlist (6_final.v of the
flow, fill and tap cells removed) against it, guided by the inner stages
that the unit's synthesis run keeps. Only an exit code of 0 passes. A
route that ended with violations still leaves a netlist, and it is
checked as well.

The pass is one of a replacement. Registers are not paired one to one,
because synthesis merges registers of equal value and drops constant
ones (117 register bits in mub_host alone). The check proves that every
power-up state of the netlist behaves as some power-up state of the RTL,
from the first clock on. The form of clocks and resets is not judged,
and no clock crossing is signed off, as the design has one clock. A check with registers paired one to one was tried on
mub_host and ended without an answer, for the same merged and constant
registers.

6 Netlist simulation
====================

The synthesized netlist of mub_top, built from the same commit with the
same script as make synth, is simulated with the platform's Verilog cell
models of the RVT cells, the project's models of the memory macros and
no timing (zero-delay cells). Every register and every memory word starts
unknown.

The top-level test is top_regs (dv/tests/top.yaml), the shortest test
that drives both devices' register ports after reset. It reads the reset
values of eight registers, checks the error response of unmapped reads
and writes and of a write to the read-only ID register, and writes
through byte strobes. The testbench is the
two-device testbench of the RTL tests, read from its own file list
without the RTL, with both devices replaced by the netlist.

The start from X is the testbench tb_gate_xstart (dv/gate). It drives the
clock, holds i_rst_n low for 8 clocks with every handshake input low, and
leaves every data input unknown (the ADC samples are zero). In the clock
in which i_rst_n rises it checks the reset values of the interface
specification, section 2, and that every control output is known. It
then checks for 64 idle clocks that every control output stays known. The
control outputs are o_pready, o_pslverr, o_irq, o_tx_tready,
o_rx_tvalid, o_dac_valid, o_rf_tx_en, o_rf_rx_en, o_gain and o_ant_sel.

The results are given in the following table, measured by make pnr-gate
on commit fcbba00 (RTL tree 9fee9b2, the present RTL) on a shared
machine. The netlist is identical byte for byte to that of make synth on
the same commit.

=====================================  ===============  =======  ==========
Check                                  Netlist          Result   Run time
=====================================  ===============  =======  ==========
top_regs, seed 1 (pnr-gate-test)       mub_top,         passed   5 s
                                       440,404 cells
start from X (pnr-gate-xstart)         the same         passed   2 s
=====================================  ===============  =======  ==========

In the start from X, every control output was known from the first clock
of reset on, held the values of the interface specification in the clock
in which i_rst_n rose and stayed known through the 64 idle clocks.

The same checks passed on commit 97aa6cc on a netlist of 433,885 cells, on
commit ad0b120 on one of 455,651 cells, on commit e3fdda0 on one of
433,698 cells, on commit 9ca036b on one of 398,617 cells, on commit
353e408 on one of 382,504 cells, and on commit 70d2620, the RTL of release
1.0, on one of 320,343 cells.

On commit 5d31259, with the angle-of-arrival registers of mub_host, the
start from X failed while top_regs passed. o_rf_rx_en became unknown
in the first idle clock and stayed so for all 64, because the unknown
write strobes (i_pstrb) reached the sequencer state (u_host.u_seq.state_r)
through two terms of the command path that reconverge. With the strobes
held at all zeros or all ones and every other data input still unknown,
the same netlist passed, so the unknown is taken to come from the
pessimism of the cell models rather than from the logic. Since commit
123be21 the host forces its strobes to zero outside an access phase, and
the check passes.

Both checks were shown to fail on the netlists of release 1.0 and of
commits 97aa6cc and fcbba00 by the deliberate test bugs below, which were
not applied to the netlists of the other commits. With o_pslverr tied low
in a copy of the netlist, a deliberate test bug that is not part of the
design, top_regs reports eight errors. With no reset clock (the testbench
parameter RESET_CLOCKS set to 0), the start from X reports every control
output unknown.

7 Routing at the memory macros
==============================

7.1 Cause
---------

Before the placement files of section 3, the flow's macro placer set the
macros side by side in rows, and all five units with macros ended their
route with violations. Each was routed again on commit 4089be2 with
those settings (make pnr-flow-UNIT) and its violations were sorted by
rule, layer and place (make pnr-report, which reads the router's report
and the routed DEF). The route of mub_acq was stopped by hand after its
sixth iteration, and the route of mub_rake stopped with one net open, so
their markers are placed on the global-route DEF. The totals are given
in the following table.

========  ==========  ===========  ===========  ===============  ==========
Unit      Router      Within 3 um  On M4 or V4  Against the      On write
          violations  of a pin                  macro's straps   mask nets
                      edge                      or obstruction
========  ==========  ===========  ===========  ===============  ==========
mub_rx    96          96           81           74               22
mub_tx    180         180          175          175              65
mub_cir   2,358       2,347        2,212        2,084            659
mub_acq   1,648       1,647        1,514        (not sorted)     497
mub_rake  544         543          527          527              157
========  ==========  ===========  ===========  ===============  ==========

The rules were M4 spacing, end of line, corner spacing and shorts, and
V4 cut spacing. In the three routed DEFs nearly every violation involves
a net that the router took into a macro pin from above, with a V4 via on
the pin: 87 of 96 in mub_rx, all 180 in mub_tx and 2,327 of 2,358 in
mub_cir. The via's M4 enclosure reaches 11 nm past the 24 nm pin towards
the macro's power strap and M4 obstruction, which start 48 nm and 100 nm
inside the edge, and breaks the spacing to both. The router entered 242
of the 1,680 pins of mub_rx this way, 66 of mub_tx and 889 of the 5,040
of mub_cir, and only on macros whose pin centres fell within 13 nm of an
M5 track. The other pins were entered on M4 from outside the macro.

Where a macro's pin edge faced decided whether the router had room to
enter on M4. The following table counts the macros by what their pin
edge faced, and the violations at those pin edges.

========  =====================  =====================  =====================
Unit      Back of the next       Pin edge of the next   Rows (pin edge 8 um
          macro, 2.1 to 3.1 um   macro, 4.9 um          or more away)
========  =====================  =====================  =====================
mub_rx    4 macros, 15           2 macros, 7            2 macros, 74
mub_tx    4 macros, 180          4 macros, 0            none
mub_cir   18 macros, 1,736       2 macros, 163          4 macros, 448
mub_acq   12 macros, 1,090       6 macros, 387          2 macros, 170
mub_rake  4 macros, 437          2 macros, 106          none
========  =====================  =====================  =====================

A pin edge 2.1 to 3.1 um from the back of the next macro has about 50
M5 tracks for 210 pins, and the 64 tie cells that the floorplan puts in
front of the write mask pins (one for each pin, 512 in mub_rx) crowd the
same strip. The 74 violations of mub_rx in the last column are on
u_ccdm column 1, whose pin edge faced the pin edge of column 0 across
13 um of rows, with its pin centres 4 nm from an M5 track.

The fix was therefore aimed at the placement: every pin edge faces rows
across a wide channel, and every pin centre lies on an M4 track and
midway between M5 tracks, so that no via lands on a pin.

7.2 Attempts
------------

The following table lists every attempt at the five units with macros
and the router violations that it left (make pnr-UNIT). Attempts 1 and 2
are those of the earlier flow, where the flow's macro placer set the
macros, made on the RTL of commits 90adc78 and 12cb541. Two attempts
were allowed for the approach of section 3, which starts at attempt 3.

========  =======  ================================  ====================
Unit      Attempt  Setting                           Router violations
========  =======  ================================  ====================
mub_rx    1        macros by the placer, 40% core    96
mub_rx    2        as 1, halo 6 by 6 um              830
mub_rx    3        placement file (section 3)        0
mub_tx    1        macros by the placer, 40% core    180
mub_tx    2        as 1, halo 16 by 2 um             532
mub_tx    3        placement file                    0
mub_cir   1        macros by the placer, 40% core    1,649
mub_cir   2        as 1, 30% core                    1,987, nets open
mub_cir   3        placement file                    0
mub_acq   1        macros by the placer, 40% core    1,691
mub_acq   2        as 1, 30% core                    1,361
mub_acq   3        placement file                    0 on commit 4089be2,
                                                     2 on the release
                                                     RTL
mub_acq   4        as 3, router seed 2               0 on the release RTL
mub_rake  1        macros by the placer, 40% core    203
mub_rake  2        as 1, 30% core                    0 on commit 90adc78;
                                                     544 and a net open
                                                     on 12cb541 and
                                                     4089be2; 703 at a
                                                     25% core
mub_rake  3        placement file                    0
========  =======  ================================  ====================

Attempt 3 closed every unit on the RTL that it was first made on, so the
later steps of the approach were not applied: the load at the pin edge
(the tie cells of the write mask) and the router's and pin-access
settings of the flow are as before. Attempt 3 was made on commit 4089be2
for mub_rx, mub_tx, mub_cir and mub_acq, and repeated with the same
settings on the later RTL of mub_cir (commit 7a680f6), with the same
result, and of mub_acq (the release RTL), which left 2 violations, an
M5 end-of-line keep-out between two nets that leave neighbouring pins of
u_metric column 2, row 2 on the M5 track 12 nm outside the pin edge.
Attempt 4 on mub_acq changed only the router's seed (make pnr-acq
PNR_SEED=2, now set for mub_acq in syn/config.mk) and routed clean. On mub_rake it was made on commit 83985aa, after a first
run on commit 4089be2 had been stopped by hand at global routing, when
the rake RTL became final. In the routed DEFs of attempt 3 on commit
4089be2, every macro pin of mub_rx, mub_tx and mub_cir (1,680, 1,680 and
5,040 pins) is entered on M4 from outside the macro, with no via on the
pin.

7.3 Hold buffers of mub_rake
----------------------------

On the present RTL, mub_rake needs far more hold buffers than on the RTL
of release 1.0. The clock tree reaches the flops of the unit 440 to 500
ps after the clock port at the slow corner, while the input ports keep
their minimum delay of 50 ps against the ideal clock. Every short path
from an input into a flop therefore misses hold until buffers are added.
The worst such path before repair ran from i_fingers into next_fingers_r.
The hold repair and the route of each attempt (make pnr-rake) are given
in the following table, where the first row is the layout of release
1.0.

=======  ===================  ===========  ===========  ====================
Attempt  Setting              Hold         Hold         Router violations
                              endpoints    buffers
                              before
                              repair
=======  ===================  ===========  ===========  ====================
1.0      section 2            2,463        21,286       0
1        section 2            4,920        33,833       687, nets open
2        as 1, one site of    3,151        23,879       0
         cell padding
=======  ===================  ===========  ===========  ====================

In attempt 1 the repair after clock tree synthesis stopped at its limit
of 24,493 buffers with hold still missed by up to 426.5 ps, and the
repair after global routing added 9,346 more. Of the 687 violations, 602
lay in the rows 10 to 30 um to the right of the pin edge of the top
macro of the left column (u_store row 2), between y = 180 and 220 um,
where the router found more nets than tracks. With one site of padding on
each side of every cell (attempt 2), the repair after clock tree
synthesis closed hold with 23,476 buffers, the repair after global
routing added 403, and the route ended with no violation. The padding
applies to mub_rake alone.

7.4 Attempts on the RTL of commit e3fdda0
-----------------------------------------

The attempts at mub_acq and mub_rake on the RTL of commit e3fdda0 are
given in the following table. Attempt 1 of each unit was made on commit
e3fdda0 and the others on commit b7aeed1, whose RTL of both units is the
same (section 4). Every attempt but attempt 3 of mub_acq is a whole run of
make pnr-UNIT. Attempt 3 of mub_acq routed again in detail from the global
route of attempt 2, the only step that the router seed acts on. Attempts
3 and 4 of mub_rake gave their padding on the command line
(PNR_FLOW_VARS), and that of attempt 4 is now set in syn/config.mk.

========  =======  ==============================  ==========  ====================
Unit      Attempt  Setting                         Router      Timing
                                                   violations
========  =======  ==============================  ==========  ====================
mub_acq   1        router seed 2, no keep-out,     3           not reported
                   one core
mub_acq   2        as 1, two cores                 3           not reported
mub_acq   3        as 2, router seed 3             3           not reported
mub_acq   4        as 2, M5 keep-out               0           met
mub_rake  1        one site of cell padding in     36          not reported
                   both placements, no keep-out,
                   two cores
mub_rake  2        as 1, three cores               36          not reported
mub_rake  3        as 2, M5 keep-out, two sites    0           hold -0.8 ps at the
                   of padding in both placements               fast corner
mub_rake  4        as 2, M5 keep-out, two sites    0           met
                   of padding in detailed
                   placement
========  =======  ==============================  ==========  ====================

A route with shorts gets no timing report, because the extraction of the
final report refuses it. The routed netlists of attempts 2 and 4 of
mub_acq and 1 to 4 of mub_rake were proved equal to the RTL, and those of
the other attempts were not checked.

In attempts 1 to 3 of mub_acq the router entered the pin rdata_out[24]
(x = 68.05 um, y = 73.40 um) with a V4 on the M5 track 36 nm inside the
macro edge, because the track outside the edge was taken there by the
wire of pin rdata_out[21], which rises on M5 past it. The via's M4
enclosure reached the macro's power strap and its M4 obstruction (a
short, a spacing and an end-of-line fault). The seed moved other wires
but not this one, and the router's report gives the place as a pin hemmed
in by obstructions and supply wires, where violations do not move. With
the M5 keep-out of section 3 the route of attempt 4 ended with no
violation and no open net, and the unit met setup and hold at both
corners (section 4).

In attempt 2 of mub_rake, 14 of the 36 violations lay at the pin edges
of u_store rows 0 and 2 (left column), where the router again put a V4 on
an M5 track inside the macro, 84 nm from its edge. Two were an M5
end-of-line keep-out between two wires on the first track outside the pin
edge of row 4. The other 20 lay in the rows 13 to 17 um to the right of
the pin edge of row 2, at y = 195 to 197 um, where the router found more
nets than tracks. A square of 20 um around that place held 2,610 placed
cells, 1,055 of them hold buffers, against 844 to 1,273 in four squares of
the same size away from the corner. The hold repair had found 3,209
endpoints below the margin after clock tree synthesis and added 22,422
buffers, and 544 more after global routing. The hold buffers gather at
the left ends of the top and bottom edges, beside the 689 pins of
i_fingers, which lie within 57 um of the left core edge.

Attempt 3 of mub_rake, with the M5 keep-out and two sites of padding in
global and detailed placement, routed with no violation. The wider
global placement raised the hold endpoints after clock tree synthesis to
3,958, and the repair stopped at its limit of 24,530 buffers. The repair
after global routing added 3,910 more, and hold at the fast corner still
missed by 0.8 ps on the path from i_smp[36] into wdata_in of u_store row 5.
Attempt 4 kept one site of padding in global placement and two in
detailed placement, which also places the buffers of the hold repair. The
repair after clock tree synthesis found 3,075 endpoints and closed them
with 21,314 buffers, the repair after global routing added 1,365, and the
route ended with no violation and no open net. Both corners were met, with
4.5 ps of hold slack at the fast corner and 10.4 ps of setup slack at the
slow corner (section 4).

8 Known issues
==============

The following are open, each with its reason.

- The die of each unit with macros is fixed in syn/config.mk. A unit whose
  cells grow past the room of its die, or whose RAM wrapper names its
  macros anew, needs a new core in syn/config.mk and its placement file
  written again by syn/macro_placement.py. The flow stops when a macro
  of the netlist is missing from the file.
- The write mask of every macro is still tied by the floorplan with one
  tie cell for each of its 64 pins (512 tie cells in mub_rx). The units
  routed clean without a change there on their first attempt, so the
  shared tie cells of syn/macro_placement.py (SHARED_TIES) are off and
  their effect on the route was not measured. They were tried on the floorplan of mub_rx
  only (44 tie cells instead of 656).
- Hold repair adds about 18,300 delay buffers to mub_rake, about an
  eighth of its placed cells, because its input ports keep a minimum delay of 50
  ps against the ideal clock while its own clock tree arrives 440 to 500
  ps later (section 7.3). The route needed cell padding and the M5
  keep-out to close, and two sites of padding in global placement already
  stopped the hold repair at its buffer limit (section 7.4), so the
  settings leave little room for a larger netlist. Whether the port
  minimum delays should count the sending unit's own clock tree is a
  matter of the constraints, which were kept.
- The setup slack of mub_rake at the slow corner is 2.5 ps, on the path
  from i_rxhdr into end_blocks_r that starts after the input budget of
  30% of the period (section 4).
- The hold slack at the fast corner is 5.2 to 15.6 ps, and under 7 ps in
  six of the ten units, close to the repair margin of 5 ps that is kept
  for the extracted wires (section 2).
- The start from X of section 6 fails on a netlist whose cell models
  carry an unknown through reconverging logic, with no change of logic.
  It failed in this way on commit 5d31259, and a new synthesis result can
  make it fail again.

9 Not run
=========

The following steps were not run:

* the whole of mub_top in the layout flow, which is past its size
  (section 1), so the wires between units are not timed, and the unit
  port budgets of Mirabilite-UWB synthesis and timing, section 3, stand
  in for them;
* make pnr as one run, as the units were laid out by make pnr-UNIT from
  exports of commits e3fdda0, 58a9663, ad0b120, 7107587, 5e7fa7d and
  71cf6d9, and make pnr-gate was run alone (section 6);
* the layout flow with a second seed on any unit but mub_acq;
* the deliberate test bugs of section 6 on the netlists after release 1.0
  other than those of commits 97aa6cc and fcbba00;
* the platform's KLayout DRC deck and any LVS, so the design rules are
  checked by the router alone;
* the equivalence of the synthesized netlist of mub_top against the RTL
  (each unit is checked after routing instead).

