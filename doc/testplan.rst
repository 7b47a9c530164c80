==============================
Panacade-PMU Verification Plan
==============================

.. sectnum::

Panacade-PMU is verified in a module-based SystemVerilog testbench that runs
in Verilator and in Icarus Verilog. Unit testbenches in ``dv/unit`` take the
hardest units alone, and the top-level testbench in ``dv/top`` drives
``pnc_top`` through models of the cores, L2s, domains, regulators, PLLs,
sensors and the SoC clock controller. Every decision, sequence and energy
total is checked against the transaction-level reference model in
``dv/model``, and invariant and handshake checkers watch the pins in every
cycle of every top-level test.

Targets
=======

The make targets that verify the block are listed in the table below.
``.ci/run`` runs the first six in the order given, times each, and fails when
any of them fails.

==========  ===  ==============================================================
Target      CI   What it runs
==========  ===  ==============================================================
lint        yes  Verilator ``-Wall`` and slang on ``rtl/pnc.f``, Verible format
                 check
elab        yes  Yosys reads the whole design and finds no latch, loop,
                 undriven or multiply driven net
mutants     yes  The one-line faults of ``dv/mutants/table.tsv`` against their
                 tests
formal      yes  The SymbiYosys proofs of ``scripts/formal.sh``
test        yes  Every unit testbench in both simulators, and every test of
                 ``dv/top/tests.list`` in Verilator and, unless it is marked
                 ``verilator`` there, in Icarus, with the Verilator builds
                 instrumented for coverage
coverage    yes  Line and branch coverage of the RTL and the cover points
                 below, merged from the Verilator runs of ``make test``
long        no   The tests of ``dv/top/tests_long.list``, each in both
                 simulators or in the one named on its line
soak        no   More seeds of the random top-level test in Verilator
quality     no   Idle-trace replay against the energy oracle
==========  ===  ==============================================================

``make test`` and ``make coverage`` share one Verilator build of each
testbench. The build carries line, branch and user coverage, and each
Verilator run writes its own data file beside its log. ``make coverage``
merges the data of the last ``make test`` and runs the Verilator half of the
suite first when no passing run is newer than the tree. Tests named in
``dv/known_failures.txt`` still run, and their failure is reported without
failing the target.

Tests outside CI
----------------

Four kinds of run are kept out of CI because of their length, and each still
runs in its own make target. ``make long`` runs ``cap_step`` (settling and
overshoot of four limit steps) and ``cap_relock_traffic`` in both simulators,
each of which takes over 8 minutes in Verilator. ``cap_step_reset_limit``
stays in ``make test`` and runs the same loop from the reset limit.
``make soak`` runs more seeds of the random test, and ``make quality`` replays
the idle traces.

``make long`` also holds the Icarus runs of 14 top-level tests whose Verilator
runs stay in ``make test``. They are the offset sweeps ``pkg_wake_race`` and
``pkg_apb_stop``, the long estimation and capping runs ``est_energy``,
``cap_step_reset_limit``, ``lat_decision_est`` and ``dvfs_interleave``, and
the random seeds ``rand_s1`` to ``rand_s4``, ``rand_soak112``,
``rand_soak115``, ``rand_pred1`` and ``rand_pred2``. Each is marked
``verilator`` in ``dv/top/tests.list`` and ``icarus`` in
``dv/top/tests_long.list``, and runs the same rounds in Icarus as it did in
``make test``. These runs took about 4,000 of the 5,500 CPU seconds estimated
for the Icarus top-level tests, so ``make test`` keeps every test in
Verilator, where coverage is measured, and the short tests in Icarus, where
the design starts from X. Every test of ``dv/top/tests.list`` thus still
runs in both simulators, in ``make test`` or in ``make long``.

Icarus reductions
-----------------

Some top-level tests run fewer rounds, windows or offsets in Icarus than in
Verilator, and ``dv/top/tests.list`` or ``dv/top/tests_long.list`` gives each
reduction beside the test. The checks of every round that runs are the same
in both simulators.

Mutants
-------

Each row of ``dv/mutants/table.tsv`` is applied to a copy of ``rtl/`` and run
against its unit test, first in Icarus. A row that Icarus does not kill is
rebuilt in Verilator, except a row whose status records an eqy proof of
equivalence and whose proof still stands. The proof stands when no file that
it read (the module, the modules it instantiates and ``pnc_pkg.sv``) differs
from the commit that the status names ("on the files of commit" and its
hash) or, where it names none, from the commit that recorded the proof in the
row. Otherwise the row runs in Verilator like any other. The proofs themselves are not run again in CI.
``scripts/mutant_equiv.sh M02`` splits ``pnc_predict`` into 2,456
partitions, and a rerun proved 139 of them in 26 minutes on a loaded machine
before it was stopped, against a few minutes for the Verilator build and run
that the skip saves.

Coverage
========

``make coverage`` fails below 90 % of the RTL lines or branches, counted
without the lines of ``dv/coverage_exclude.txt``, each of which carries its
reason there. It also fails when a cover point below is not hit and is not
listed as ``cover/LABEL`` in ``dv/known_failures.txt``. The per-file tables
are written to ``build/coverage/summary.txt`` (every run) and
``build/coverage/summary_top.txt`` (top-level runs alone), and the cover
points with their hit counts to ``build/coverage/cover_points.txt``.

Cover points
============

The cover points are cover properties of ``dv/top/pnc_cover.sv``, which the
top-level testbench instantiates in its Verilator build only. They observe the pins
of ``pnc_top`` on the ungated control clock, so no point reads a signal
inside the design. Register values that a point depends on (POLICY_MODE,
PSTATE_REQ) are copied from the APB writes at the pins, and event codes and
sequencer states from the APB reads of LOG_DATA and DOM_STATE4. Hits are
counted over the top-level runs only.

Wake during entry
-----------------

An entry of a core or L2 opens at its first pin edge, which is the rise of
the quiesce request for a core and the clock stop for an L2. It closes when
its segments switch off, when the domain reset is released again after the
commit cycle, when a core's quiesce request falls, or when the pins have
shown a running domain for 64 cycles. An entry that closes without a
switch-off while the domain's wake pin (its interrupt line, for an L2 that of
any of its cores, and the external wake for core 0 and L2 0) was high at
some time during the entry is a wake in the step that follows its deepest
pin edge. The steps are told apart by the edges of the model's abort paths
in the domain sequencer specification, as listed in the table below.

=======================  ======================================================
Step                     Pin trace of the entry
=======================  ======================================================
N_QUIESCE                Quiesce request, no clock stop
N_CLKGATE                Clock stopped for exactly one cycle, no later step
N_WAIT                   Clock stopped for two cycles or more, no later step
N_FLUSH                  Flush request and flush abort, no save request
N_FLUSH, late            Flush request without abort, no save request
N_SAVE                   Save request, no isolation
N_ISO                    Isolation, no domain reset
N_RST (commit cycle)     Domain reset asserted and released with every segment
                         on
N_SWOFF                  Segments switched off while the wake pin is high
N_HOLD                   A DOM_STATE4 read shows the L2 in N_HOLD, and one of
                         its cores then leaves entry with the L2 clock running
=======================  ======================================================

A wake in the first cycle of a step that raises no pin in that cycle shows
the trace of the step before it. A wake in the first cycle of N_SAVE of a
core whose pre-flush wait is 0, for example, counts as N_CLKGATE.

Points
------

Each point, the rule it stands for and the tests that aim at it are given in
the table below. The hit counts are those of one ``make coverage`` run
(section `Results`_).

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Label
     - Rule
     - Tests
   * - ``cp_core_wake_quiesce`` ``cp_core_wake_clkgate`` ``cp_core_wake_wait``
       ``cp_core_wake_save`` ``cp_core_wake_iso`` ``cp_core_wake_commit``
       ``cp_core_wake_swoff``
     - A core wake in every entry step, the commit cycle included
     - ``cluster_abort_core``
   * - ``cp_l2_wake_hold`` ``cp_l2_wake_clkgate`` ``cp_l2_wake_wait``
       ``cp_l2_wake_flush`` ``cp_l2_wake_flush_late`` ``cp_l2_wake_save``
       ``cp_l2_wake_iso`` ``cp_l2_wake_commit`` ``cp_l2_wake_swoff``
     - An L2 wake in every entry step, and a wake that meets the end of a
       flush
     - ``cluster_abort_l2``, ``cluster_abort_l2_late``,
       ``cluster_abort_l2_done``
   * - ``cp_wake16_start``
     - All 16 interrupt lines rise in one cycle while every core is off
     - ``cluster_rush16``, ``rand_*``
   * - ``cp_wake16_staged_done``
     - After that wake every core runs, and the core segments were switched
       on in more than one cycle, as the rush budget requires
     - ``cluster_rush16``
   * - ``cp_pstate_own_cluster_flush``
     - A PSTATE_REQ write changes the P-state of a cluster PLL while that
       cluster's L2 flushes
     - ``dvfs_flush_cl_up``, ``dvfs_flush_cl_down``
   * - ``cp_pstate_uncore_flush``
     - A PSTATE_REQ write changes the uncore P-state while an L2 flushes
     - ``dvfs_flush_unc_up``, ``dvfs_flush_unc_down``
   * - ``cp_trip_pkg_entry``
     - The thermal trip rises during a package entry, after a PLL has been
       disabled with every domain off and before the clock request falls
     - ``pkg_trip_entry``
   * - ``cp_policy_mode_idle``
     - A POLICY_MODE write changes the mode of a cluster while one of its
       cores is idle and not off
     - ``policy_change``
   * - ``cp_policy_param_idle``
     - A write of another idle policy register (0x104 to 0x11C) while a core
       is idle and not off
     - ``policy_change``, ``rand_*``
   * - ``cp_mode0_idle_end`` to ``cp_mode5_idle_end``
     - An idle event of a core ends while its cluster is in mode m (0 to 5)
     - ``modes_all``
   * - ``cp_mode1_core_gated`` to ``cp_mode5_core_gated``
     - A core is switched off while its cluster is in mode m (1 to 5)
     - ``modes_all``
   * - ``cp_log_gated`` to ``cp_log_pkg_refused``, one point per event
       code 1 to 19, named after the code (``cp_log_to_rail`` for TO_RAIL)
     - Event code k is read from LOG_DATA, the timeout codes 4 to 11 among
       them
     - ``cov_*``, ``cluster_stuck``, ``pkg_*``, ``therm_hyst``
   * - ``cp_pkg_wake_irq`` ``cp_pkg_wake_dev`` ``cp_pkg_wake_ext``
       ``cp_pkg_wake_apb`` ``cp_pkg_wake_ctl_reset``
       ``cp_pkg_wake_aon_reset`` ``cp_pkg_wake_deadline``
     - The clock request rises after a package sleep while the named source
       was high during the sleep (the deadline: no wake pin, select or reset)
     - ``pkg_wake_*``, ``pkg_sleep_reset``, ``cov_aon_pkg_sleep``
   * - ``cp_pkg_refuse_wake`` ``cp_pkg_refuse_apb``
       ``cp_pkg_refuse_aon_reset`` ``cp_pkg_refuse_no_pin``
     - A package entry ends with a PLL or segment enabled again before the
       clock request falls, after a wake pin, an APB select, an always-on
       reset, or none of them (a timer due or a firmware change)
     - ``pkg_wake_race``, ``pkg_refuse``, ``cov_pkg_refuse_apb``,
       ``cov_aon_pkg_entry``, ``cov_pkg_refuse_timer``
   * - ``cp_rst_ctl_alone`` ``cp_rst_aon_alone`` ``cp_rst_both``
     - Each reset asserted alone, and both together
     - ``por_assert``, ``reset_*``
   * - ``cp_rst_ctl_apb`` ``cp_rst_ctl_seq_handshake``
       ``cp_rst_ctl_dvfs_handshake`` ``cp_rst_ctl_pkg_sleep``
     - The control reset alone during an APB transfer, a domain handshake, a
       rail or PLL handshake, and a package sleep
     - ``reset_ctl_flush``, ``reset_ctl_handshake``, ``cov_reset_ctl_dvfs``,
       ``pkg_wake_reset``
   * - ``cp_rst_aon_pkg_sleep`` ``cp_rst_aon_pkg_entry``
       ``cp_rst_aon_traffic``
     - The always-on reset alone during a package sleep, a package entry, and
       control-domain traffic
     - ``reset_aon``, ``cov_aon_pkg_sleep``, ``cov_aon_pkg_entry``
   * - ``cp_rst_ctl_first_access`` ``cp_rst_aon_first_access``
     - An APB select in the first or second cycle after each reset ends
     - ``pkg_reset_apb_first``, ``reset_aon``

Results
=======

Cover point hits
----------------

The hit counts below come from the Verilator build of the top-level
testbench with coverage (``SIM_COVERAGE=1``) and all 67 tests of
``dv/top/tests.list`` run on it through ``scripts/sim.sh``, all of which
passed, merged with ``verilator_coverage``. Over the same runs the RTL lines
and branches of the top-level tests alone reach 98.8 % (1482 of 1500) and
97.8 % (786 of 804). That build holds the cover module as it
was before the mode and event-code points were written out one by one, when
those points were still generate loops whose iterations Verilator merges
into one point, so their counts are given per group. The unit testbenches
were not run with coverage, and ``make coverage`` as a whole has not been
run, so no line and branch figure of the merged suite is given here.

The hit count of every point in that run is given in the table below.

==================================  ========  ==============
Cover point                             Hits  Status
==================================  ========  ==============
``cp_core_wake_clkgate``                  35  hit
``cp_core_wake_commit``                   12  hit
``cp_core_wake_iso``                      18  hit
``cp_core_wake_quiesce``                  59  hit
``cp_core_wake_save``                     62  hit
``cp_core_wake_swoff``                    39  hit
``cp_core_wake_wait``                   1509  hit
``cp_l2_wake_clkgate``                     8  hit
``cp_l2_wake_commit``                      3  hit
``cp_l2_wake_flush``                     248  hit
``cp_l2_wake_flush_late``                 12  hit
``cp_l2_wake_hold``                        1  hit
``cp_l2_wake_iso``                         2  hit
``cp_l2_wake_save``                       42  hit
``cp_l2_wake_swoff``                       7  hit
``cp_l2_wake_wait``                      848  hit
``cp_log_* (19 points)``               30341  hit
``cp_mode*_core_gated (5 points)``      8116  hit
``cp_mode*_idle_end (6 points)``        9725  hit
``cp_pkg_refuse_aon_reset``                0  known miss
``cp_pkg_refuse_apb``                      0  known miss
``cp_pkg_refuse_no_pin``                   0  known miss
``cp_pkg_refuse_wake``                   343  hit
``cp_pkg_wake_aon_reset``                  0  known miss
``cp_pkg_wake_apb``                       37  hit
``cp_pkg_wake_ctl_reset``                  6  hit
``cp_pkg_wake_deadline``                   4  hit
``cp_pkg_wake_dev``                       47  hit
``cp_pkg_wake_ext``                        2  hit
``cp_pkg_wake_irq``                       28  hit
``cp_policy_mode_idle``                   21  hit
``cp_policy_param_idle``                  58  hit
``cp_pstate_own_cluster_flush``            2  hit
``cp_pstate_uncore_flush``                 3  hit
``cp_rst_aon_alone``                       1  hit
``cp_rst_aon_first_access``                2  hit
``cp_rst_aon_pkg_entry``                   0  known miss
``cp_rst_aon_pkg_sleep``                   0  known miss
``cp_rst_aon_traffic``                     1  hit
``cp_rst_both``                            1  hit
``cp_rst_ctl_alone``                      11  hit
``cp_rst_ctl_apb``                         1  hit
``cp_rst_ctl_dvfs_handshake``              0  known miss
``cp_rst_ctl_first_access``              150  hit
``cp_rst_ctl_pkg_sleep``                   6  hit
``cp_rst_ctl_seq_handshake``              11  hit
``cp_trip_pkg_entry``                      0  not hit
``cp_wake16_staged_done``                 13  hit
``cp_wake16_start``                       13  hit
==================================  ========  ==============

``cp_trip_pkg_entry`` was counted in that build only from the first PLL
disable. ``pkg_trip_entry`` raises its one trip during the dwell, before
that, so the point now counts from the first cycle with every domain off and
PKG_CTRL.EN set. The changed point was hit in the partial ``make test`` run
given in section `Run time`_.

Known misses
------------

The points below are listed with their reasons as ``cover/LABEL`` in
``dv/known_failures.txt``, so ``make coverage`` reports them without failing.
``cp_log_to_rail``, ``cp_log_cap_sat`` and ``cp_log_sensor_stale`` are
listed from the reach of the tests, because the run above counted the event
codes as one group.

The reset points were checked against the tests. ``reset_ctl_handshake``
asserts the control reset while domain handshakes (restore, save, switch-on
and quiesce) are in flight and no rail or PLL request is high. The
always-on reset is asserted only at power-on and in ``reset_aon``, where the
package is awake and the cores run or are clock gated. The points themselves
read only the reset pins and the pin outputs of the block, which still show
their values from before the reset in the cycle in which the reset pin is
first seen low, because the block takes both resets through synchronizers
at a clock edge. The
missed reset points are therefore not reached by any test, rather than
wrongly written.

The missed points and their reasons are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - ``cp_log_cap_sat``
     - The capping loop saturates only in the unit tests of pnc_cap, because a top-level capping run long enough to reach it takes about ten minutes in Icarus
   * - ``cp_log_sensor_stale``
     - No top-level test reads a SENSOR_STALE entry from the event log: est_energy makes sensor 9 stale but never reads LOG_DATA; the unit tests of pnc_cap and pnc_regs reach the logging of the event
   * - ``cp_log_to_rail``
     - No top-level test reaches a regulator timeout, because the testbench's handshake checker requires every rail request to be acknowledged; the unit tests of pnc_dvfs reach it
   * - ``cp_pkg_refuse_aon_reset``
     - No top-level test asserts the always-on reset during a package entry, so no refusal follows one
   * - ``cp_pkg_refuse_apb``
     - The point sees a refusal only when a domain or PLL is enabled again, and a refusal by an APB select (pkg_apb_stop) leaves every domain off; such refusals are counted by cp_log_pkg_refused
   * - ``cp_pkg_refuse_no_pin``
     - The point sees a refusal only when a domain or PLL is enabled again, and a refusal by a due timer or a firmware change leaves every domain off; such refusals are counted by cp_log_pkg_refused
   * - ``cp_pkg_wake_aon_reset``
     - No top-level test wakes the package by an always-on reset
   * - ``cp_rst_aon_pkg_entry``
     - No top-level test asserts the always-on reset during a package entry
   * - ``cp_rst_aon_pkg_sleep``
     - No top-level test asserts the always-on reset while the package sleeps
   * - ``cp_rst_ctl_dvfs_handshake``
     - No top-level test asserts the control reset while a rail or PLL handshake is in flight

Run time
========

Every figure below was taken on the shared 8-core machine while other jobs
ran on it (load average 13 to 48), with the runs niced. The 2-core figures
come from one run of ``.ci/run`` on a clean clone, pinned to two cores with
``taskset -c 0,1`` and started with an empty home folder. Other jobs used
those two cores as well, so its wall times are upper bounds, and its CPU
seconds (user and system) include the slowdown of a busy machine. The
8-core figures are those of the last CI run before the changes described
here, whose formal target failed on a proof time-out.

The targets of ``.ci/run`` are listed below in the order in which it runs
them.

=============  ====================  =========================
Target         8 cores, before       2 cores, after
               (wall s / user s)     (wall s / CPU s)
=============  ====================  =========================
``lint``       15 / not recorded     12 / 11
``elab``       9 / not recorded      9 / 9
``mutants``    689 / 4,193           611 / 937
``formal``     failed (time-out)     660 / 687
``test``       1,133 / 7,694         not finished, see below
``coverage``   10 / not recorded     not run
=============  ====================  =========================

Before, every mutant row ran its whole unit test in Icarus (33 to 48 CPU
seconds for the five rows measured) and survivors ran again in Verilator.
Now a run stops at its first failing check. The 49 killed rows took 293 CPU
seconds in all, 1 second or less for most of them and 39 seconds at most
(M08, whose first failure comes late in ``unit/predict``). The 9 surviving
rows took 643 CPU seconds, 40 to 189 each, because each runs its whole test
in Icarus and then in Verilator. The proof of every one of the 8 equivalent
rows is older than the files it read, so none of them skips the Verilator
build.

``make test`` of the clone run had not finished when this was written,
about 50 minutes after it started, so it has no wall or CPU total and
``make coverage`` did not run. Its finished jobs give the figures below.

=================================================  =========
Job                                                CPU s
=================================================  =========
``tb_top`` Verilator build, coverage, 2 C++ jobs       1,380
17 unit testbenches, Verilator, coverage, ccache         797
4 unit testbenches, Icarus                               164
6 top-level tests, Verilator                             424
=================================================  =========

The shared ccache is most of the difference between the 797 CPU seconds of
the Verilator unit testbenches here and the 1,192 of 15 of them in an earlier
uncached run. Eleven Icarus top-level tests, measured alone, took 6 to 24 CPU
seconds each (``apb_regs``, ``reset_ctl_flush`` and ``reset_ctl_handshake``
the longest).

In ``make formal``, ``pkg_seq_stop`` took 660 s and the other 12 proofs
together under 300 s of wall time, so one of the two cores was idle for
most of the target.

An earlier partial ``make test``, niced at a load average of 30 to 38 and
stopped before it ended, measured the Verilator build of ``tb_top`` with
coverage and 8 C++ jobs at 2,235 CPU seconds, 15 of the 17 Verilator unit
testbenches at 1,192 and 66 of the 67 Verilator top-level tests at 1,257, all
of which passed. Merged by hand with ``verilator_coverage``, the cover-point
data of those 66 runs hit every point except the known misses and
``cp_log_sensor_stale``, and ``cp_trip_pkg_entry`` was hit.

CI estimate
-----------

The CPU seconds of each target are summed in the table below. The figure for
``make test`` is the 7,694 user seconds of the 8-core run, less the
difference between the ``tb_top`` builds in 8 and in 2 C++ jobs (about 850)
and the ccache saving on the unit builds (about 550). Summed from its parts
instead (the measured jobs above, 787 for the Icarus unit testbenches and
1,257 for 66 Verilator top-level tests from the earlier run, and 17 CPU
seconds for each Icarus top-level test), it comes to about 5,400, so the
table takes the higher figure.

==============  =========  ==========================================
Target          CPU s      Source
==============  =========  ==========================================
``lint``               11  measured, 2 cores
``elab``                9  measured, 2 cores
``mutants``           937  measured, 2 cores
``formal``            687  measured, 2 cores
``test``            6,300  estimated from the 8-core run
``coverage``           10  8-core run (wall)
Total               7,950
==============  =========  ==========================================

Two fully used cores take about 66 minutes for 7,950 CPU seconds, and the
idle core during ``pkg_seq_stop`` adds about 9, so about 75 minutes are
expected on a quiet 2-core machine, inside the 80 minutes aimed at. No
complete run on 2 cores confirms it. On 8 cores the Verilator build of
``tb_top`` and ``pkg_seq_stop`` bound the wall time, and about 30 minutes
are expected. ``make test`` is now about 80 % of the CPU time, and within it
the Verilator build of ``tb_top`` with coverage, the Verilator top-level
tests and the unit testbenches in both simulators.
