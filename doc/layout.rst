==================================
Mirabilite-UWB layout and sign-off
==================================

1 Flow
======

The design synthesizes to about 286,000 cells with 66 register-file
macros, which is far past the 40,000 cells that the layout flow takes
whole. It is therefore laid out unit by unit. Each of the eight units is
synthesized alone, then placed, given its clock tree and routed on ASAP7
by the router under the stock OpenROAD flow scripts. Every unit uses the same flow settings (syn/config.mk) and the same
constraints (syn/mub_top.sdc, described in Mirabilite-UWB synthesis and
timing, section 3). The routed netlist of each unit is then proved equal to the
unit's RTL. The synthesized netlist of the whole design, mub_top, is
simulated at the top level. The tools behind each step are listed in
tools/README.rst.

The layout reads an export of the last commit into build/pnr/src, so
that edits in the work tree during a run do not mix two versions of a
unit. The results below were measured on commit 90adc78, whose RTL is
that of commit 3117754.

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
make pnr-report       the summary of the runs already made
make pnr-clean        removes build/pnr, so that the next run exports the
                      last commit again
====================  ==========================================================

UNIT is host, fe, rx, tx, fp, cir, acq or rake. The units run in this
order, smallest first. The layout flow of each unit runs on three cores,
and one unit is laid out at a time. A target fails when any unit or check
misses, after every unit has run.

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
core utilization           40%, 30% for     room for the macros and for the
                           mub_acq and      buffers of timing repair, and for
                           mub_rake         the pins of the macros in the two
                                            largest units (section 6)
placement density          0.55             a little under the platform's 0.60,
                                            for the same buffers
macro halo                 2 um             wider halos routed worse
                                            (section 6)
hold margin                5 ps             room for the extracted wires after
                                            the repair
=========================  ===============  ===================================

The clock, the port delays and their minimum and maximum values come from
syn/mub_top.sdc alone. No timing exception is set.

3 Results by unit
=================

The results of each unit were measured by make pnr-UNIT (one unit each)
on commit 90adc78, with the settings of section 2. Cells are the placed
standard cells without fill, tap and decap cells, and the die is square.
Slack is in ps, from extracted wires at the slow (WC) and fast (BC)
corner with the clock tree in place. The run time is the wall time of the
layout flow and of the equivalence check, on three cores of a shared
machine. It varies with the machine's load: the same layout of mub_host
took 211 s once and 80 s at its last run, with the same result.

The size and route of each unit are given in the following table.

========  ==========  ==========  ======  =============  ========  ==========  =======
Unit      Synthesis   Placed      Macros  Die (um)       Nets      Router      Flow
          cells       cells                              without   violations  time (s)
                                                         wire
========  ==========  ==========  ======  =============  ========  ==========  =======
mub_host  8,320       9,243       0       57.4 x 57.4    0         0           80
mub_fe    10,215      10,875      0       60.5 x 60.5    0         0           76
mub_rx    15,094      18,733      8       109.3 x 109.3  0         96          508
mub_tx    24,068      27,344      8       122.5 x 122.5  0         180         319
mub_fp    33,732      36,756      0       110.7 x 110.7  0         0           129
mub_cir   41,341      57,458      24      180.2 x 180.2  0         1,649       729
mub_acq   60,634      76,000      20      223.9 x 223.9  0         1,361       358
mub_rake  96,036      114,596     6       231.1 x 231.1  0         0           503
========  ==========  ==========  ======  =============  ========  ==========  =======

The worst slack at each corner and the result of the equivalence check
are given in the following table.

========  ========  =======  ========  =======  ===========  =========
Unit      Setup WC  Hold WC  Setup BC  Hold BC  Equivalence  Check
                                                             time (s)
========  ========  =======  ========  =======  ===========  =========
mub_host  669.3     35.5     910.5     10.4     equal        9
mub_fe    1,496.7   35.2     1,787.9   5.4      equal        13
mub_rx    1,360.1e  40.8e    1,566.5e  7.8e     equal        75
mub_tx    730.9e    40.5e    1,419.7e  7.6e     equal        99
mub_fp    1,472.1   35.9     1,781.5   5.1      equal        36
mub_cir   1,390.1e  20.9e    1,731.2e  6.6e     equal        47
mub_acq   821.1e    15.5e    1,475.9e  6.5e     equal        51
mub_rake  206.2     44.4     1,170.2   9.3      equal        87
========  ========  =======  ========  =======  ===========  =========

mub_host, mub_fe, mub_fp and mub_rake meet every requirement of the
release: every net is routed with no router violation, setup and hold
slack is positive at both corners, and the routed netlist is equal to the
RTL. The total negative slack is zero in every row. The other four units
carry a wire on every net but end their route with violations
(section 6).

A figure marked e is the slack of a unit whose route did not close. The
extraction refuses a route with violations, so these units are timed on
wires estimated from their placement (syn/layout_estimate.tcl), which is
not a sign-off figure.

3.1 Final RTL
-------------

The RTL of the host, estimate, acquisition, first-path and rake units
changed after commit 90adc78. make pnr was run again on commit 12cb541,
whose RTL is the final one, with the settings of section 2. The results
are given in the following table (placed cells, die side in um, router
violations, slack in ps, flow and check times in s).

========  =======  ======  ==========  ==========================  ========  ===========
Unit      Placed   Die     Router      Setup WC, hold WC,          Flow      Equivalence
          cells            violations  setup BC, hold BC           time      (time)
========  =======  ======  ==========  ==========================  ========  ===========
mub_host  9,385    57.4    0           656.2, 34.8, 906.8, 7.7     78        equal (7)
mub_fe    10,875   60.5    0           1,496.7, 35.2, 1,787.9,     84        equal (16)
                                       5.4
mub_fp    53,595   135.6   0           1,366.9, 35.9, 1,734.4,     193       equal (210)
                                       7.7
mub_cir   53,589   180.7   2,358       1,314.7e, 38.8e, 1,702.3e,  285       equal (20)
                                       7.2e
mub_acq   70,907   224.1   1,447       663.8e, 21.6e, 1,406.9e,    241       equal (50)
                                       6.7e
mub_rake  118,352  255.2   703         190.8, 32.7, 1,165.4, 8.5   351       equal (69)
========  =======  ======  ==========  ==========================  ========  ===========

mub_host, mub_fe and mub_fp meet every requirement of the release on the
final RTL. The RTL of mub_rx and mub_tx did not change, so their rows of
section 3 stand. The final mub_rake no longer routes clean. At the 30%
core of section 2 its route stopped with nets left unrouted and 544
violations, and a second attempt at 25% routed every net but left the 703
violations of the table. A third attempt on mub_rx and mub_tx, at a 30%
core, left 598 and 782 violations, more than their first attempts, so
section 2 keeps 40% for them. The netlist checks of section 5 passed again
on the final RTL's synthesized mub_top (top_regs in 9 s, the start from X
in 6 s).

4 Equivalence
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

5 Netlist simulation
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

The results are given in the following table, measured by make pnr-gate.

=====================================  ===============  =======  ==========
Check                                  Netlist          Result   Run time
=====================================  ===============  =======  ==========
top_regs, seed 1 (pnr-gate-test)       mub_top,         passed   38 s
                                       285,791 cells
start from X (pnr-gate-xstart)         the same         passed   10 s
=====================================  ===============  =======  ==========

The run times are those of the first run. Repeated on the same netlist,
the two took 5 s and 1 s.

In the start from X, every control output was known from the first clock
of reset on, held the values of the interface specification in the clock
in which i_rst_n rose and stayed known through the 64 idle clocks.

Both checks were shown to fail. With o_pslverr tied low in a copy of the
netlist, a deliberate test bug that is not part of the design, top_regs
reports eight errors. With no reset clock (the testbench parameter
RESET_CLOCKS set to 0), the start from X reports every control output
unknown.

6 Routing at the memory macros
==============================

At the settings of section 2, four of the five units with memory macros
(mub_rx, mub_tx, mub_cir and mub_acq) end their route with violations,
and every violation that was looked at lies at the pin edge of a macro.
The register-file macro of the platform has all 210 of its pins on one
side edge, in M4, each 24 nm wide and 144 nm apart, and its own M4 power
straps start 48 nm inside that edge. Wires that end on these pins break
the spacing, end-of-line and corner rules against the straps and against
each other, and the router stops when the count no longer falls. In the
first route of mub_tx they gathered at a pin edge that faced the back of
the next macro 2.75 um away, where every pin has to turn onto M5. The
units without macros route clean, and so does mub_rake
with its six macros in a core at 30% utilization.

Every unit with macros got a second attempt, as given in the following
table (make pnr-UNIT, the count of router violations left). On mub_rx and
mub_tx it was a wider macro halo, and on the three larger units a core
utilization of 30% instead of 40% (given as
PNR_FLOW_VARS="CORE_UTILIZATION=30"). The larger core routed mub_rake
clean and left fewer violations in mub_acq, so syn/config.mk now gives
both units 30%. The first attempt stands for the other units. Section 3
gives the better attempt of each unit.

========  =======  ==========================  ==========================
Unit      Attempt  Setting                     Router violations left
========  =======  ==========================  ==========================
mub_rx    1        as section 2                96
mub_rx    2        macro halo 6 x 6 um         830
mub_tx    1        as section 2                180
mub_tx    2        macro halo 16 x 2 um        532
mub_cir   1        as section 2                1,649
mub_cir   2        core utilization 30%        1,987, with nets left
                                               without wire
mub_acq   1        as section 2                1,691
mub_acq   2        core utilization 30%        1,361
mub_rake  1        as section 2                203
mub_rake  2        core utilization 30%        0
========  =======  ==========================  ==========================

The router's own clean-up step, run by hand on the first route of mub_rx
and not part of the flow, left 81 of the 96. A core at 30% utilization
was not tried on mub_rx and mub_tx, whose second attempts went to the
halo. If it does not close them, a clean route needs another memory
macro or another view of this one, which is a change of the RAM wrapper.

7 Known issues
==============

The following misses of make pnr are open, each with its reason.

- Five units with memory macros do not route clean after two attempts
  each on the final RTL (mub_rx 96, mub_tx 180, mub_cir 2,358, mub_acq
  1,447 and mub_rake 703 router violations), because the router leaves
  spacing and short violations at the pin edges of the register-file
  macros (sections 3.1 and 6).
- For mub_rx, mub_tx, mub_cir and mub_acq no slack from extracted wires
  exists, because
  the extraction refuses a route with shorts. Their slack on
  placement-estimated wires is positive at both corners, which is no
  sign-off.
- The netlist simulation covers one top-level test (top_regs) and the
  start from X, on the synthesized netlist with zero-delay cells. No
  routed netlist of a unit is simulated, and no test runs with delays.
- The gate harness (dv/gate) was run in the project's simulator only,
  not in Verilator, because the netlist needs the platform's cell models.

8 Not run
=========

The following steps were not run:

* the whole of mub_top in the layout flow, which is past its size
  (section 1), so the wires between units are not timed, and the unit
  port budgets of Mirabilite-UWB synthesis and timing, section 3, stand
  in for them;
* the layout flow with a second seed, or a third attempt on any unit but
  mub_rx and mub_tx (section 3.1);
* the platform's KLayout DRC deck and any LVS, so the design rules are
  checked by the router alone;
* the equivalence of the synthesized netlist of mub_top against the RTL
  (each unit is checked after routing instead).
