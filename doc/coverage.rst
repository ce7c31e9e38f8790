=================================
Mirabilite-UWB code coverage
=================================

1 Measurement
=============

Line and branch coverage of the RTL is measured with Verilator, because
the simulator counts neither. Every testbench is built with Verilator
(``--binary --timing --assert --coverage-line --coverage-user``, C++ at
-O1) and runs the entries of its test list with the same plusargs and
pre-steps as in the simulator. The data of the passing runs are merged
with verilator_coverage and counted over the files under rtl/, leaving
out the memory macro models in rtl/macros/ and every testbench file. A
point is counted once over all instances of its module, so a line of
mub_top's units is covered when any bench or either device of the
system testbench reaches it.

The kinds of point are given in the following table.

=========  ====================================================================
Kind       Counted as
=========  ====================================================================
Line       A source line inside a procedural block that Verilator
           instruments. It is covered when a block that spans it has run.
           Continuous assignments and declarations carry no line point.
Branch     Each arm written in an if or a case, default included, and both
           arms of every ``?:`` inside a procedural block. An if without an
           else has no point for the path around it.
Cover      A ``cover NAME COUNT`` line printed by the system testbench at the
           end of a passing run. Each test entry lists its points in its
           +cover plusarg.
=========  ====================================================================

A run counts only when it exits with 0, prints TEST PASSED and writes
its coverage data. A run that fails adds no data, even when its entry
carries a known issue. An entry marked randinit is run with
``+verilator+rand+reset+2``, which draws the start state of every
variable of the model (the testbench's included), whereas the simulator
draws that of the named module only.

2 Running
=========

``make coverage`` builds the benches side by side, each build taking two
job slots, and starts a bench's runs as soon as it is built. Builds and
runs start longest first, by the processor times recorded in
dv/scripts/durations.tsv. The data are then merged and the report is
written to build/coverage/report.txt. ``make coverage-report`` judges the
data of the last run again, for example after an exclusion changes.

Runs with the same pre-steps on the same sources, such as the seeds of
one entry, run the pre-steps once and take copies of their files from
build/pre-steps. The coverage and test runs use the same folder. Under
``make ci`` the job slots come from make's jobserver and are shared with
the other CI steps.

The settings are given in the following table.

=============  ================================================================
Variable       Meaning
=============  ================================================================
COV_JOBS       Job slots (3 by default). A build takes two of them.
COV_SEEDS      ``first`` (the default) runs the first seed of every entry
               and every seed of an entry with a known issue. ``all`` runs
               every seed.
COV_LISTS      Test lists of dv/tests/ to run. The default is every unit
               list, top and integ.
COV_BUILD      Output folder (build/coverage by default).
=============  ================================================================

The target fails when any of the following holds:

* A bench does not build, a run fails that carries no known issue, or a
  run listed as a known issue passes or fails other than as listed (by
  its test entry, or by dv/coverage/known_issues.txt for the coverage
  build alone).
* Line or branch coverage over rtl/ is under 90% after exclusions.
* A cover point listed by a run entry was not hit in any passing run,
  unless every run that lists it fails as a known issue. Such a point is
  reported as unmet with the failing runs' names, because the failing
  test is already a known issue.
* A module under rtl/ with procedural code has no point, because no bench
  built it.
* An exclusion matches no point, or its text is not on exactly one line.
* The data cannot be merged or hold no point of rtl/.

3 Exclusions
============

The points left out are listed in dv/coverage/exclusions.txt, one entry
and reason a line. An entry names a file and a line, a range of lines or
a text that must occur on exactly one line of the file, which keeps the
entry on its line when the file is edited above it. The report gives for
each entry the number of points it removed and how many of them were
hit, so an unreachable point that was reached shows at once.

Two kinds of point are excluded today. The first is an unreachable
default item: that of a state machine whose every state has its own item
and whose state register is reset (ten items in acq, cir, fe, host, rake
and sts), and that of the AES S-box, whose 256 input bytes each have
their own item. The second
is every point on the lines of an if or case arm that returns from a
function (eight functions in fe, tx, rake and host). Verilator 5.052 does
not count such an arm. In a small case, a function called 20 times showed
0 on each of its returning arms. These arms are
therefore not measured at all, and whether the tests reach them is not
known.

4 Results
=========

The figures below were measured by ``make coverage`` as part of a CI run
(.ci/run) from a fresh clone of commit 3da54a8, the present RTL, on 22
December 2026, with eight job slots on an 8-core machine. The first seed
of every entry of the lists of dv/coverage.mk was run, and every seed of
an entry with a known issue, 311 runs in all. 308 runs passed and the
three runs listed in dv/coverage/known_issues.txt failed as listed
(section 5). The target took 21 minutes of wall time beside the other CI
steps and 3,971 processor seconds. On the same data the totals without
exclusions are 98.8% of lines (6415/6490) and 97.0% of branches
(2786/2871).

Coverage by unit, after exclusions, is given in the following table.

=========  ================  ========  ================  ==========
Unit       Lines hit/total   Line %    Branches hit/all  Branch %
=========  ================  ========  ================  ==========
acq        906/927           97.7      311/327           95.1
aoa        406/406           100.0     202/202           100.0
cir        632/632           100.0     210/211           99.5
common     4/4               100.0     2/2               100.0
fe         425/426           99.8      302/303           99.7
fp         231/231           100.0     76/76             100.0
host       738/739           99.9      297/298           99.7
rake       847/862           98.3      345/362           95.3
rx         731/731           100.0     284/292           97.3
sts        795/795           100.0     483/483           100.0
tx         691/695           99.4      265/266           99.6
Total      6406/6448         99.3      2777/2822         98.4
=========  ================  ========  ================  ==========

All 161 cover points listed by the entries of these lists were hit.

4.1 Lowest file
---------------

The lowest file is rtl/acq/mub_acq_freq.sv at 90.4% of its branches
(93.9% of its lines). Its missed points are given in the following table.
They are gaps of the tests, not unreachable code, and none of them is
excluded.

==================  ===========================================================
Lines               Not reached because
==================  ===========================================================
443 to 446          The refined frequency word never saturated.
479 to 484, 486,    The tests use only a few carrier-ratio settings, so the
487                 items of this table for the others are never selected.
504 to 507          The drift rate never saturated.
==================  ===========================================================

The other points not hit are listed by the target at the end of its
report. They include the drift and centre saturation of
rtl/rake/mub_rake_center.sv (reached only beyond about 1,950 ppm), a few
saturation and clamp arms of the rake's tracking and four branches of the
acquisition control.

4.2 Secure-ranging unit
-----------------------

The STS unit was measured by ``make coverage`` within one ``make ci``
run from a fresh clone of commit 4663e8d, with four job slots on the
shared machine (load average 15 to 23 on 8 cores). The lists were those
of section 4 with unit_sts added, 230 runs in all. 229 passed and the one
run of top_rx_hdr_gap_low failed as a known issue. The target passed in
72 minutes of wall time and 5,879 processor seconds, with lines at 99.2%
(5776/5822) and branches at 98.0% (2478/2528) over rtl/, and all 119
cover points listed by passing entries were hit, the 29 STS points of
top.yaml among them.

The S-box default was excluded after that run, and ``make
coverage-report`` on the same data then gave the figures of the
following table for the STS unit, with totals of 99.2% of lines
(5776/5820) and 98.1% of branches (2478/2526).

==================  ================  ========  ================  ==========
File                Lines hit/total   Line %    Branches hit/all  Branch %
==================  ================  ========  ================  ==========
mub_sts.sv          39/39             100.0     13/13             100.0
mub_sts_aes.sv      51/51             100.0     19/19             100.0
mub_sts_corr.sv     129/129           100.0     53/53             100.0
mub_sts_fp.sv       174/174           100.0     78/80             97.5
mub_sts_gen.sv      86/86             100.0     33/33             100.0
mub_sts_sbox.sv     258/258           100.0     256/256           100.0
Unit                737/737           100.0     452/454           99.6
==================  ================  ========  ================  ==========

The two branches not hit are the energy floor of mub_sts_fp (a frame
whose energy is zero) and the saturation of the quality at 255. They are
gaps of the tests and are not excluded.

A second ``make ci`` run, from a fresh clone of commit 86ebdd3 with six
job slots, measured 99.2% of lines (5791/5835) and 98.1% of branches
(2483/2531), with all 129 listed cover points hit (39 of them STS
points) and the STS unit at 752/752 lines and 457/459 branches, the same
two branches missed. The target failed in that run, because host_random
(seed 1) failed in the Verilator build only. Its end check requires an
advance of both STS counters, and the random draws of that build gave
none of the receive counter. That run added no data, and the failure is
not listed as a known issue.

5 Failures and gaps
===================

dv/coverage/known_issues.txt lists three runs. The Verilator build of
acq_x_start holds no unknown values, so that four-state test refuses to
run there and adds no coverage. The other two fail in that build
otherwise than their test entry says, because it stops at the first
failed assertion or testbench error.
top_rx_hdr_gap_low (seed 1) stops at a_small_motion, before the false SFD
that its top.yaml entry names. acq_weak_sfd_pair stops at its first
error, the SFD not seen after the time-out, before the summary lines that
its unit_acq.yaml entry names. Neither run adds data. The
cover points of top_rx_hdr_gap_low are also listed by its own seed 2,
which passed, and every one was hit. A cover point listed only by runs
that fail as known issues would be reported as unmet without failing the
target.

The following were not run or are not measured:

* The lists ctrl, targets and unit_common are not part of the target
  (COV_LISTS). They run in the simulator with ``make test-sim``.
* Seeds other than the first are not run unless the entry has a known
  issue. ``COV_SEEDS=all`` runs them.
* Continuous assignments, expressions and toggles carry no points, so a
  module of wiring alone (mub_top) shows no figure.
* The arms excluded as returning from a function are not measured.
* Runs that failed add no data, so their lines count only when another
  run reaches them.
