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
soak        no   More seeds of a random top-level test in Verilator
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
``make soak`` runs more seeds of the general or the mixed random test, and
``make quality`` replays the idle traces.

``make long`` also holds the Icarus runs of 37 top-level tests whose Verilator
runs stay in ``make test``. They are the offset sweeps ``pkg_wake_race``,
``pkg_apb_stop`` and ``pkg_ccu_late_race``, the long estimation, capping and
latency runs ``est_energy``, ``est_be_storm``, ``cap_step_reset_limit``,
``lat_decision_est``, ``lat_decision_ret``, ``lat_decision_commit`` and
``dvfs_interleave``, the random seeds ``rand_s1`` to ``rand_s4``,
``rand_soak112``, ``rand_soak115``, ``rand_pred1``, ``rand_pred2``,
``rand_mix1`` to ``rand_mix4`` and ``rand_ret1`` to ``rand_ret3``, the
retention sweeps ``ret_dec_modes`` and ``ret_tx_sweep``, the cover-point
tests ``cov_pkg_refuse_timer`` and ``cov_cap_sat``, and the eight longest
Icarus runs of the rest, ``lat_decision``, ``pkg_ccu_late``,
``l2_alone_early_release``, ``therm_hyst``, ``pkg_ccu_kept``,
``cov_storm_saturate``, ``pkg_refuse`` and ``sensor_lost_hot``, which took
about 1,340 CPU seconds of a CI run together. Each is marked ``verilator`` in ``dv/top/tests.list`` and ``icarus`` in
``dv/top/tests_long.list``, and runs the same rounds in Icarus as it did in
``make test``. The 14 of them listed first took about 4,000 of the 5,500 CPU
seconds estimated for the Icarus top-level tests, so ``make test`` keeps every test in
Verilator, where coverage is measured, and the short tests in Icarus, where
the design starts from X. The one exception is ``pkg_sleep_long_idle``,
whose package sleep of 3.1 million reference cycles takes 2 CPU minutes in
Icarus, which evaluates only the always-on logic at each reference edge, and
over 12 in Verilator, which evaluates the whole model. It is marked
``icarus`` in ``dv/top/tests.list`` and ``verilator`` in
``dv/top/tests_long.list``. Every test of ``dv/top/tests.list`` thus still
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
row. Otherwise the row runs in Verilator like any other. The eqy proofs
themselves are not run again in CI. A row proved by a miter (M04) runs its
miter proof again in place of the Verilator run, which took 58 s of
processor time in one run.
``scripts/mutant_equiv.sh M02`` splits ``pnc_predict`` into 2,456
partitions, and a rerun proved 139 of them in 26 minutes on a loaded machine
before it was stopped, against a few minutes for the Verilator build and run
that the skip saves.

Cycle-exact directed tests
--------------------------

Two top-level tests check a rule of the specification at the pins against a
model that the test itself carries, and neither has a cover point of its own.
They are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checked
   * - ``dvfs_follow_low``
     - Uncore table below the cluster tables (entry e at word 0x060 x (e + 1)
       and VID 0x30 + 5e) with LLC_FOLLOW set, then P-state 7 on every PLL,
       then cluster 0 at P-state 4 with the uncore at P-state 2
     - Each SOC rail request VID and uncore PLL update word and their order,
       the settled PLL_FREQ and RAIL_VID values, and no SOC request above
       the VID of uncore entry 7
   * - ``rush_multi_kind``
     - Power-gated exits of cores, L2s, the LLC and devices started by one
       DOM_ON write at the reset budget and costs, and a core switch-on
       timeout retried in the first cycle of X_HOLD
     - Every switch enable edge against a cycle model of the rush arbiter and
       of the X_SEG, X_HOLD and OFF steps, and a re-grant that takes over a
       charge waiting for release

L2s over cores that are off, and commits in the burst
-----------------------------------------------------

Eight top-level tests cover an L2 that is up while its four cores are off or
faulted, and a BE_COMMIT written during the burst of 16 simultaneous idle
entries. The points ``cp_cluster_l2_alone_start`` and
``cp_cluster_l2_on_end`` belong to the first seven. The tests are listed in
the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checked
   * - ``l2_alone_unstarted``
     - Boot, POLICY_MODE 0x1111, DOM_ON of L2 1 with cores 4 to 7 never
       started, DOM_OFF 50 cycles after it runs
     - One decision in RUN, L2 1 powers off with its steps and log against
       the sequence model, and the cluster flag follows the decision model
   * - ``l2_alone_after_run``
     - Cores 8 to 11 run, idle and power off with L2 2, then DOM_ON and
       DOM_OFF of L2 2
     - The L2 wake ends the cluster event, the release starts the next one,
       and L2 2 powers off again
   * - ``l2_alone_early_release``
     - DOM_OFF in every state of the L2's exit, for cores never started and
       for cores that ran before
     - The event begins in the first cycle of RUN and the L2 powers off
   * - ``l2_alone_core_wake``
     - A core interrupt under an L2 released alone, then its WFI
     - The cluster behaves as a normal cluster, L2 down after its cores
   * - ``l2_hold_release``
     - An L2 held by DOM_ON while its four cores idle and power off, or are
       clock gated, released in RUN and during its exit
     - No cluster event while held, and the L2 clock stops within 100
       cycles of the release
   * - ``l2_unwind_reidle``
     - A core woken in each L2 entry state before the commit, back in WFI at
       once or a few cycles later
     - The L2 still powers off after its cores in every run
   * - ``l2_core_fault``
     - A core in FAULT under an L2 whose other cores are off, then a core
       whose exit timed out (X_HOLD) and its retry
     - The L2 powers down over the faulted core, stays up over X_HOLD, and
       both come back after the retry
   * - ``lat_decision_commit``
     - All 16 idle pins at once with both datapath clients busy and a
       BE_COMMIT at offsets across the burst, in the table, moving-average
       and R modes
     - Every decision within 96 cycles of the pins, and each on the
       coefficient set in force before or after the commit

Unstarted cores, table writes and datapath load
-----------------------------------------------

Five top-level tests cover clusters with cores that have not run since the
control reset, a P-state table write made while the domains of its PLL are
off, and the estimate and capping loop under a break-even storm. None has a
cover point of its own. They are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checked
   * - ``cluster_unstarted``
     - Boot, POLICY_MODE 0x1111, core 0 in WFI, cores 1 to 3 never started
     - Core 0 and then L2 0 power off, with their steps and log against the
       sequence model and the cluster flag against the decision model
   * - ``cluster_unstarted_pkg``
     - As ``cluster_unstarted`` with PKG_CTRL.EN set and the I/O domain
       released, then an interrupt of core 0
     - The LLC and the fabric follow L2 0, the control clock stops, and the
       wake counts one package entry
   * - ``cluster_half_started``
     - Cores 4 and 5 started and 6 and 7 never, then WFI of 4, of 5, an
       interrupt of 6 and its WFI
     - L2 1 stays running while core 5 runs, powers off after it, comes up
       before core 6, and powers off again after core 6
   * - ``dvfs_table_wake``
     - Cluster 1 off with PLL 1 at 0x080 and rail 1 at 0x30, then a table
       whose entry e needs 0x60 + e (entry 0: word 0x040 at 0x40), then an
       interrupt of core 4
     - No clock of L2 1 or core 4 while rail 1 is below the need of the
       running word in the written table, and PLL 1 and rail 1 settle at
       0x040 and 0x40
   * - ``est_be_storm``
     - 480 cycles per tick, POLICY_MODE 0x4444 with fallback factor 0, every
       core idling and waking without pause, weights 0, every leakage entry
       1, window code 0, capping with no PLL capped
     - Each window adds 23 x 16 EU to PKG_ENERGY and gives PKG_POWER 23 and
       one capping step against the capping model (20 windows in
       Verilator, 3 in Icarus)

Retention order tests
---------------------

Five top-level tests check the rules of the retention chapter on the
retention VID at the commit, on isolation in an abort after the retain step,
and on an L2 that loses its retained state while powered. The checkers judge
the same rules in every cycle of every top-level test, as follows.

* A retained domain with a used segment enable low sits on a rail whose
  settled VID is at or above its RET_VID. The settled VID is the lower of
  the last acknowledged VID and the regulator output. After a RET_VID write
  the rail is excused until its next acknowledge, or for 32 cycles with no
  request in flight.
* From a retention request until the domain reset is released with the
  request, acknowledge and isolation low, isolation rises only with the clock
  enable low.
* A parent's isolation rises only when every child had its used segment
  enables and acknowledges low in that cycle and in the one before.

The tests are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Covers
   * - ``ret_vid_commit``
     - R entries of core 5 and of L2 1 with RET_VID 0x40 on rail 1 above the
       0x30 of its P-state, with a fast and a slow regulator, committing only
       over RET_VID
   * - ``ret_abort_iso_core``
     - A wake of core 5 in the cycle of its retention acknowledge rise and up
       to 3 cycles later, withdrawn or restored with isolation kept as it was
   * - ``ret_abort_iso_l2``
     - A core wake 0 to 11 cycles after the retention request of L2 1 over
       its cores in OFF, with the L2's isolation kept and never raised over a
       core that switches on
   * - ``ret_lost_l2_exit``
     - The retention acknowledge of L2 1 falling while core 7 switches on,
       which is taken down before the L2 opens its switches, with UNCORR,
       RET_LOST and both out of service until DOM_RETRY
   * - ``ret_lost_l2_entry``
     - The same loss with the cores of L2 1 committed and their acknowledges
       still high, where the L2 isolates and opens its switches only once
       every core is dark

Coverage
========

``make coverage`` fails below 90 % of the RTL lines or branches. Code
between a ``coverage_off`` and a ``coverage_on`` pragma of the RTL is not
counted, and every such region carries its reason in the comment above it,
as described in the Coverage section of Panacade-PMU Verification. The
target also fails when a cover point below is not hit and is not listed as
``cover/LABEL`` in ``dv/known_failures.txt``. The per-file tables are
written to ``build/coverage/summary.txt`` (every run) and
``build/coverage/summary_top.txt`` (top-level runs alone), the excluded
regions to ``build/coverage/excluded.txt``, and the cover points with their
hit counts to ``build/coverage/cover_points.txt``.

Cover points
============

The cover points are cover properties of ``dv/top/pnc_cover.sv``, which the
top-level testbench instantiates in its Verilator build only. They observe the pins
of ``pnc_top`` on the ungated control clock, so no point reads a signal
inside the design. Register values that a point depends on (POLICY_MODE,
PSTATE_REQ, TIMEOUT3, DOM_ON) are copied from the APB writes at the pins, and event codes and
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

Cluster events
--------------

A cluster event is taken to run while the L2's DOM_ON bit, copied from the
APB writes of DOM_ON and DOM_OFF, is clear, no interrupt line of the cluster
is high (nor the external wake, for cluster 0), and each of its four cores
is idle at its pin or has every segment off. It begins when these hold and
one of the cores is idle with its segments on, or when the L2 runs at its
pins over four cores whose segments are all off. It ends when one of the
conditions fails or a DOM_ON write sets the L2's bit. This is the cluster
rule of the idle monitor chapter (section Cluster contexts) as far as the
pins show it, with the segments standing for the off level of a core.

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
   * - ``cp_pll_enable_timeout``
     - A PLL enable whose lock stays low for more than 16 x TIMEOUT3.PLL
       cycles after it rose (TIMEOUT3.PLL copied from the APB writes)
     - ``pll_enable_timeout``, ``cov_pll_timeout``
   * - ``cp_pll_update_timeout``
     - A PLL update falls with the lock low at the pin
     - ``pll_update_timeout``, ``pll_ready_timeout``
   * - ``cp_log_gated`` to ``cp_log_sensor_lost``, one point per event
       code 1 to 21, named after the code (``cp_log_to_rail`` for TO_RAIL)
     - Event code k is read from LOG_DATA, the timeout codes 4 to 11 among
       them
     - ``cov_*``, ``cluster_stuck``, ``pkg_*``, ``therm_hyst``, ``flush_*``,
       ``sensor_lost_*``
   * - ``cp_log_to_flush_done_held``
     - TO_FLUSH is read from LOG_DATA while an L2 holds its flush done high
       with its request low
     - ``flush_done_held``, ``flush_hold_wake``
   * - ``cp_flush_err_done_held``
     - FLUSH_ERR is read from LOG_DATA while an L2 holds its flush done high
       with its request low
     - ``flush_done_stuck``, ``flush_err_done_high``, ``flush_err_wake``,
       ``flush_err_offsets``
   * - ``cp_sensor_lost_stepped``
     - SENSOR_LOST is read for a rail that a THERM_PSTATE read showed below
       P-state 7 before the loss
     - ``sensor_lost_hot``, ``sensor_lost_stepped``
   * - ``cp_sensor_lost_unmapped``
     - SENSOR_LOST is read for a rail to which the SENSOR_MAP writes map no
       sensor
     - ``sensor_lost_unmapped``
   * - ``cp_sensor_lost_cap_on``
     - SENSOR_LOST is read while the capping loop is enabled
     - ``sensor_lost_traffic``, ``sensor_lost_traffic2``
   * - ``cp_therm_lost_read`` ``cp_therm_lost_cleared``
     - A THERM_STATUS read shows a rail lost, and a later read shows it no
       longer lost
     - ``sensor_lost_*``
   * - ``cp_therm_failsafe_written``
     - A THERM_CTRL write sets FAILSAFE to a value other than its reset
       value 0
     - ``sensor_lost_hot``, ``sensor_lost_stepped``, ``sensor_lost_unmapped``
   * - ``cp_pkg_wake_irq`` ``cp_pkg_wake_dev`` ``cp_pkg_wake_ext``
       ``cp_pkg_wake_apb`` ``cp_pkg_wake_ctl_reset``
       ``cp_pkg_wake_aon_reset`` ``cp_pkg_wake_deadline``
     - The clock request rises after a package sleep while the named source
       was high during the sleep (the deadline: no wake pin, select or reset)
     - ``pkg_wake_*``, ``pkg_sleep_reset``, ``cov_aon_pkg_sleep``
   * - ``cp_pkg_entry_rails_only``
     - A package entry begins with every PLL already disabled, so it is seen
       only as rail requests at the sleep VIDs
     - ``cov_pkg_refuse_apb``, ``pkg_wake_apb``
   * - ``cp_pkg_refuse_wake`` ``cp_pkg_refuse_apb``
       ``cp_pkg_refuse_aon_reset`` ``cp_pkg_refuse_no_pin``
     - A package entry ends before the clock request falls with a segment or
       PLL enabled, or with a rail that had reached its sleep VID requested
       at another VID, after a wake pin, an APB select, an always-on reset,
       or none of them (a timer due or a firmware change). The entry is
       taken to begin, with every segment off, at a PLL disable or at a rail
       request at a sleep VID that differs from the rail's floor.
     - ``pkg_wake_race``, ``pkg_refuse``, ``cov_pkg_refuse_apb``,
       ``cov_aon_pkg_entry``, ``cov_pkg_refuse_timer``
   * - ``cp_pkg_wake_npu_pll_off``
     - After a package wake the NPU PLL is still disabled 255 cycles after the
       uncore PLL first locked
     - ``pllwake_fabric``, ``pllwake_rand1``
   * - ``cp_pkg_wake_pll_late_en``
     - After a package wake a PLL enable rises 256 cycles or more after the
       uncore PLL first locked, for a domain woken later
     - ``pllwake_*``
   * - ``cp_log_to_rail_arg_nonzero`` ``cp_log_to_rail_arg_last``
       ``cp_log_to_pll_arg_nonzero`` ``cp_log_to_pll_arg_last``
     - TO_RAIL or TO_PLL is read from LOG_DATA with an ARG other than 0, and
       with the last rail (5) or PLL (6)
     - ``evt_arg_rail``, ``evt_arg_pll``
   * - ``cp_l2_iso_wait_clock_off``
     - An L2 whose save has completed is seen with its clock enable low and
       its isolation low, so it waits in N_ISO with its clock stopped
     - ``l2wait_clock``
   * - ``cp_cluster_l2_alone_start``
     - An L2 whose DOM_ON bit is clear runs at its pins while every segment
       of its four cores is off, outside a cluster event. This is the start
       of a cluster event with all four cores off and the L2 awake, but the
       pins do not tell it from an L2 that runs before a core woken by a
       timer has switched on, so random and exit tests hit it too
     - ``l2_alone_*``, ``l2_hold_release``, ``l2_core_fault``
   * - ``cp_cluster_l2_on_end``
     - A DOM_ON write sets the bit of an L2 during a cluster event, which
       its own wake then ends
     - ``l2_alone_after_run``, ``l2_alone_early_release``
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

The hit counts below come from the ``make coverage`` run of a CI run of
this tree, over the 160 passing Verilator runs of top-level tests. The 6
known failures of ``dv/known_failures.txt`` that run in Verilator are not
merged. Of the 133 points, 126 were hit. The 7 missed are retention points,
each listed as ``cover/LABEL`` in ``dv/known_failures.txt`` with its reason.
Over the same runs the RTL lines and branches of the top-level tests alone
reach 99.3 % (1867 of 1880) and 98.2 % (976 of 994), and with the unit
testbenches 99.8 % (1882 of 1886) and 99.8 % (996 of 998).

==================================  ========  ==============
Cover point                             Hits  Status
==================================  ========  ==============
``cp_cluster_l2_alone_start``            380  hit
``cp_cluster_l2_on_end``                  93  hit
``cp_cluster_seq_flush``                   0  known miss
``cp_cluster_seq_off``                     0  known miss
``cp_cluster_seq_stop``                    0  known miss
``cp_cluster_seq_wake``                   46  hit
``cp_core_promo_off``                     45  hit
``cp_core_promo_start``                   46  hit
``cp_core_promo_wake_off_part``            1  hit
``cp_core_promo_wake_power_up``          173  hit
``cp_core_ret_reached``                  240  hit
``cp_core_ret_restore``                  218  hit
``cp_core_ret_wake_commit``                4  hit
``cp_core_ret_wake_iso``                   0  known miss
``cp_core_ret_wake_retain``                1  hit
``cp_core_ret_wake_retain_ack``           10  hit
``cp_core_ret_wake_swoff``                10  hit
``cp_core_wake_clkgate``                  29  hit
``cp_core_wake_commit``                   18  hit
``cp_core_wake_iso``                      10  hit
``cp_core_wake_quiesce``                  47  hit
``cp_core_wake_save``                     59  hit
``cp_core_wake_swoff``                    50  hit
``cp_core_wake_wait``                  45659  hit
``cp_flush_err_done_held``                 7  hit
``cp_l2_iso_wait_clock_off``           24461  hit
``cp_l2_promo_off``                        0  known miss
``cp_l2_ret_reached``                    122  hit
``cp_l2_ret_restore``                     46  hit
``cp_l2_ret_wake_commit``                  4  hit
``cp_l2_ret_wake_iso``                     0  known miss
``cp_l2_ret_wake_retain``                  3  hit
``cp_l2_ret_wake_retain_ack``              9  hit
``cp_l2_ret_wake_swoff``                   7  hit
``cp_l2_wake_clkgate``                    75  hit
``cp_l2_wake_commit``                     11  hit
``cp_l2_wake_flush``                     266  hit
``cp_l2_wake_flush_late``                 16  hit
``cp_l2_wake_hold``                        1  hit
``cp_l2_wake_iso``                         4  hit
``cp_l2_wake_save``                       42  hit
``cp_l2_wake_swoff``                      31  hit
``cp_l2_wake_wait``                      988  hit
``cp_log_abort``                        8128  hit
``cp_log_aon_reset``                       3  hit
``cp_log_cap_sat``                         1  hit
``cp_log_flush_err``                       7  hit
``cp_log_gated``                       11909  hit
``cp_log_pkg_refused``                   460  hit
``cp_log_pkg_sleep``                     164  hit
``cp_log_pkg_wake``                      164  hit
``cp_log_ret_lost``                        5  hit
``cp_log_running``                     12226  hit
``cp_log_sensor_lost``                     7  hit
``cp_log_sensor_stale``                    8  hit
``cp_log_therm_limit``                   126  hit
``cp_log_therm_trip``                      1  hit
``cp_log_to_flush``                        3  hit
``cp_log_to_flush_done_held``              2  hit
``cp_log_to_pll``                         11  hit
``cp_log_to_pll_arg_last``                 1  hit
``cp_log_to_pll_arg_nonzero``             10  hit
``cp_log_to_quiesce``                      2  hit
``cp_log_to_rail``                        15  hit
``cp_log_to_rail_arg_last``                1  hit
``cp_log_to_rail_arg_nonzero``             6  hit
``cp_log_to_ready``                        2  hit
``cp_log_to_restore``                      1  hit
``cp_log_to_retain``                       3  hit
``cp_log_to_rrestore``                     1  hit
``cp_log_to_save``                         2  hit
``cp_log_to_switch``                       6  hit
``cp_mode0_idle_end``                    555  hit
``cp_mode1_core_gated``                 2443  hit
``cp_mode1_idle_end``                   1953  hit
``cp_mode2_core_gated``                  182  hit
``cp_mode2_idle_end``                    317  hit
``cp_mode3_core_gated``                  675  hit
``cp_mode3_idle_end``                   1448  hit
``cp_mode4_core_gated``                 2372  hit
``cp_mode4_idle_end``                  46591  hit
``cp_mode5_core_gated``                 4034  hit
``cp_mode5_idle_end``                   4386  hit
``cp_pkg_entry_rails_only``                1  hit
``cp_pkg_refuse_aon_reset``                1  hit
``cp_pkg_refuse_apb``                     46  hit
``cp_pkg_refuse_no_pin``                   1  hit
``cp_pkg_refuse_wake``                   297  hit
``cp_pkg_wake_aon_reset``                  1  hit
``cp_pkg_wake_apb``                       45  hit
``cp_pkg_wake_ctl_reset``                 10  hit
``cp_pkg_wake_deadline``                  10  hit
``cp_pkg_wake_dev``                      100  hit
``cp_pkg_wake_ext``                        6  hit
``cp_pkg_wake_irq``                       69  hit
``cp_pkg_wake_npu_pll_off``               93  hit
``cp_pkg_wake_pll_late_en``              511  hit
``cp_pll_enable_timeout``                680  hit
``cp_pll_update_timeout``                 11  hit
``cp_policy_mode_idle``                   30  hit
``cp_policy_param_idle``                  84  hit
``cp_pstate_own_cluster_flush``            5  hit
``cp_pstate_uncore_flush``                 4  hit
``cp_ret_late_ack``                        4  hit
``cp_ret_lost_in_iso``                     1  hit
``cp_ret_lost_in_ret``                     1  hit
``cp_ret_lost_in_xseg``                    2  hit
``cp_rst_aon_alone``                       5  hit
``cp_rst_aon_first_access``                4  hit
``cp_rst_aon_pkg_entry``                   1  hit
``cp_rst_aon_pkg_sleep``                   1  hit
``cp_rst_aon_traffic``                     5  hit
``cp_rst_both``                            1  hit
``cp_rst_ctl_alone``                      26  hit
``cp_rst_ctl_apb``                         1  hit
``cp_rst_ctl_dvfs_handshake``              6  hit
``cp_rst_ctl_first_access``              358  hit
``cp_rst_ctl_pkg_sleep``                   7  hit
``cp_rst_ctl_seq_handshake``              26  hit
``cp_sensor_lost_cap_on``                  2  hit
``cp_sensor_lost_stepped``                 3  hit
``cp_sensor_lost_unmapped``                1  hit
``cp_state_n_retain``                     64  hit
``cp_state_r_fault``                       3  hit
``cp_state_r_lost``                        9  hit
``cp_state_ret``                         215  hit
``cp_state_x_rrestore``                    0  known miss
``cp_therm_failsafe_written``              8  hit
``cp_therm_lost_cleared``                  6  hit
``cp_therm_lost_read``                   232  hit
``cp_trip_pkg_entry``                      1  hit
``cp_wake16_staged_done``                 19  hit
``cp_wake16_start``                       19  hit
==================================  ========  ==============

Run time
========

One run of ``.ci/run`` on a clean clone of the final tree, with an empty
home folder and nothing else running, passed every target in 40.4 minutes of
wall time on the 8-core machine. The targets, in the order in which the
script runs them, are listed below with the wall time and the processor time
(user and system, with every child).

=============  ==========  ==========
Target         Wall s      CPU s
=============  ==========  ==========
``lint``              11          11
``elab``               9          11
``mutants``          212       1,149
``formal``           274         454
``test``           1,908      13,016
``coverage``          14          14
Total              2,428      14,655
=============  ==========  ==========

``make test`` made 330 runs. The 322 that are not listed in
``dv/known_failures.txt`` passed, and the 8 listed ones failed as listed.
Its longest job was the Verilator build of ``tb_top`` with coverage (1,137 s
wall, 3,214 CPU seconds), whose front end holds about 12.7 GB and whose C++
is compiled with four jobs once the front end has exited. The longest runs
after it were ``rand_pred2``, ``rand_pred1``, ``cap_step_reset_limit`` and
``lat_decision_commit`` in Verilator, about seven to eight minutes each. The
run misses the aim of 30 minutes on 8 cores. This machine is slower than the
one of the earlier figure of 24.9 minutes, whose build of ``tb_top`` took
2,017 CPU seconds.

A mutant run stops at its first failing check, so a killed row costs 1 CPU
second or less in most cases and 102 at most (M42, which survives Icarus
and is killed by ``unit/power_est`` in Verilator). The 8 rows that survive
run their whole test in Icarus. The 7 rows proved by eqy then run it in
Verilator as well, because each proof is older than the files it read, and
M04 reruns its miter proof instead, which took 38 s in this run. None of
the files that the eqy proofs read changed with the cluster rule or the
coefficient banks. The Verilator builds share
one ccache in ``build/ccache``, which saves the runtime compile of every
build after the first.

Two cores
---------

No run on two cores was completed on the final tree. Its 14,655 CPU
seconds put such a run near the 120 minutes that CI allows. An earlier tree
took 81.4 minutes on two cores of a faster machine (``taskset -c 0,1``).
