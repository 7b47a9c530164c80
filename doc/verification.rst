=========================
Panacade-PMU Verification
=========================

.. sectnum::

Panacade-PMU is verified in simulation at two levels. The units and small
groups of units have testbenches of their own in ``dv/unit``, and the whole
block runs in one top-level testbench, ``tb_top`` in ``dv/top``, where a test
is selected with ``+TEST``. Every testbench checks itself and runs in Icarus
Verilog and in Verilator. The design's concurrent assertions are compiled in
the Verilator runs only. Expected values come from the reference models in
``dv/model`` or from calculations written into the testbenches from the
specification. Decision quality is measured
by a separate idle-trace replay, which the decision quality document
describes.

Testbenches
===========

Unit testbenches
----------------

Each unit testbench drives the ports of its unit and checks the outputs
cycle by cycle or per transaction. The testbenches and the RTL that each one
loads are listed below.

==================  ================================================================
Testbench           RTL under test
==================  ================================================================
``breakeven``       ``pnc_breakeven`` with the shared datapath
``cap``             ``pnc_cap`` (PI loop, thermal limits, throttle) on the datapath
``cap_live``        ``pnc_cap`` with P-state writes while requests are open
``dep``             ``pnc_dep`` and ``pnc_rush_arb``
``domain_seq``      ``pnc_domain_seq`` in chains with domain models, the L2 also behind ``pnc_flush_if``
``dvfs``            ``pnc_dvfs`` and ``pnc_dvfs_rail``
``flush_if``        ``pnc_flush_if``
``idle_mon``        ``pnc_idle_mon`` against a behavioural model, with ``pnc_predict`` on its events
``pkg_seq``         ``pnc_pkg_seq``
``power_est``       ``pnc_power_est`` on the datapath
``power_est_big``   ``pnc_power_est`` with a long window driven into saturation
``power_est_live``  ``pnc_power_est`` with settings written while windows run
``predict``         ``pnc_predict`` with an idle source and a break-even responder or ``pnc_breakeven``
``ram``             ``pnc_ram_sp`` and ``pnc_rf_1r1w`` on the RAM macro models
``regs``            ``pnc_regs`` and ``pnc_regs_log``
``rst_clk``         ``pnc_rst_clk`` with ``pnc_aon``, ``pnc_timers`` and the synchronizers
``sensor``          ``pnc_sensor``
==================  ================================================================

Port models
-----------

The top-level harness (``pnc_harness``) places ``pnc_top`` among models of
every interface it controls. Each model takes its delays from the test, and
the random tests draw them per run. The models are listed below.

=====================  =========================================================
Model                  Behaviour
=====================  =========================================================
``pnc_core_bfm``       Core with WFI, wake, quiesce acknowledge and activity
``pnc_l2_bfm``         Cluster L2 with a dirty count and a flush of set bandwidth,
                       and a flush done that can be held high
``pnc_domain_bfm``     Power domain with staged switch segments and retention
``pnc_rail_bfm``       Voltage regulator with slew delay, and one acknowledge
                       withheld on request
``pnc_pll_bfm``        PLL with update handshake and lock time, and the lock of
                       one enable or update withheld on request
``pnc_sensor_bfm``     Digital thermal sensor
``pnc_apb_bfm``        APB4 master with read and write tasks
``pnc_cap_plant``      Activity that follows each PLL's frequency
``tb_top``             SoC clock controller with ready and the control clock
                       gate, in one of the modes below
=====================  =========================================================

The domain model flags a domain that loses unsaved state and a domain that
leaves isolation before its restore, and the checkers turn both flags into
failures. A regulator request or a PLL enable or update taken while the
test holds the model's withhold input is never answered. A withheld PLL
lock stays low until the test releases the input and then takes the full
lock time, so a test can hold a lost PLL for as long as it needs and then
watch the recovery.

A test sets the flush done of each L2 model to one of the modes in the table
below. The hold modes break the four-phase handshake on the L2's side on
purpose, so ``ack_follows_request`` is not applied to that L2 while its mode
is not normal. Every rule on the PMU's request still is.

===============  ==============================================================
Mode             Flush done
===============  ==============================================================
Normal           Rises when the count reaches zero or an abort stops at a line
                 boundary, and falls with the request
Hold after       Rises as in normal mode, or a set number of cycles after the
                 request rises with lines still dirty, and then stays high
Hold now         Rises in the next cycle whatever the request, and stays high
Early            Rises in the next cycle whatever the request, stays high until
                 the first request after it has fallen, and then acts as in
                 normal mode
===============  ==============================================================

Done falls with the request low in the first cycle after the mode returns to
normal.

The clock controller raises ready a set number of reference cycles after the
clock request rises and starts the control clock first. A test sets its
answer to a falling request to one of the modes in the table below. In
every mode a request that rises again before ready has fallen ends the stop,
and ready then stays high, unless a commit lag is set. The stop has then
begun, and ready falls that many reference edges (1 to 7) after the new
request, stays low for three cycles and rises once the clock runs again.

=========  ===================================================================
Mode       Answer to a falling clock request
=========  ===================================================================
Normal     Ready falls and the clock stops two reference cycles later
Late       Ready falls and the clock stops a set number of reference cycles
           later
Kept       Ready stays high and the clock keeps running
=========  ===================================================================

The mixed random seed ``rand_mix4`` draws the mode, the delay and the commit
lag at every fall of the request from a seed of its own.

Reference models
----------------

The reference models are SystemVerilog packages written from the
specification. Each test gives them the stimulus it drives at the pins and
compares their predictions with what the design does. They are listed below.

========================  =======================================================================
Package                   Predicts
========================  =======================================================================
``pnc_model_dec_pkg``     Break-even times and every gating decision
``pnc_model_seq_pkg``     The order of the domain steps at the pins, rush-current staging, the
                          flush watchdog's clock stop, log words and their interrupt causes
``pnc_model_pkgslp_pkg``  Package sleep steps, rail and PLL targets, refusal windows and counters
``pnc_model_est_pkg``     Window energy per domain and the package power
``pnc_model_cap_pkg``     PI steps, scaled ceilings, thermal steps, lost rails and their fail-safe
                          P-state, and cluster throttle sums
========================  =======================================================================

The test ``rush_multi_kind`` carries its own cycle model of the rush-current
arbiter and of the X_SEG, X_HOLD and OFF steps of the sequencer, written from
the domain tree and sequencer chapters. It is stepped from the synchronized
segment acknowledges and the DOM_ON, DOM_OFF and DOM_RETRY writes seen at the
pins, and predicts every segment enable. A second copy charges every grant,
so the test also reports the first enable edge that depends on the take-over
of a waiting charge.

Checkers
--------

``pnc_checkers`` watches the pins in every cycle of every top-level test and
counts each violation by kind. A test with any violation fails. The rules
are listed below.

=======================================  =====================================================================
Rule                                     Failure
=======================================  =====================================================================
``iso_before_switch_off``                Isolation low while the domain is not powered
``reset_before_switch_off``              Domain reset released while the domain is not powered
``no_power_loss_with_dirty_lines``       An L2 segment enable falls while the L2 holds dirty lines
``no_power_loss_with_unsaved_state``     The domain model reports state lost
``iso_held_until_restore``               The domain model reports isolation released before the restore
``parent_powered_while_child_on``        A child segment is on while its parent is not powered
``child_clock_not_before_parent``        A child's exit clock is enabled while its parent's clock is off
``child_iso_release_not_before_parent``  A child leaves isolation while its parent is isolated
``wake_reaches_running_in_bound``        A wake exceeds its bound (random tests)
``request_rises_with_ack_low``           A request rises while its acknowledge is high
``request_falls_with_ack_high``          A request falls before its acknowledge has risen
``ack_follows_request``                  An acknowledge rises without a request or falls while it is requested
``segment_enable_rises_with_ack_low``    A segment enable rises while its acknowledge is high
``flush_abort_rules``                    A flush abort without a request, or dropped while requested
``rail_vid_stable_in_request``           A rail VID changes during its request
``pll_update_sequence``                  A PLL word changes in an update, or the update ends before relock
``clock_request_handshake``              The clock request falls with ready low, or ready rises with the request
                                         low, falls 8 or more reference edges after the request rose again, or
                                         stays low for fewer than 3 reference cycles
``outputs_known``                        An output to the SoC is X or Z
``rail_at_or_above_clocked_need``        A clocked domain's rail is below the need of its PLL word
``rail_timeout_as_specified``            A withheld regulator request falls other than 16 x TIMEOUT3.RAIL + 1
                                         cycles after it rose, or the next request rises inside the quiet wait
``pll_timeout_as_specified``             A withheld PLL update falls other than 16 x TIMEOUT3.PLL + 4 cycles
                                         after the lock fell at the pin, or the next update of that PLL rises
                                         with the lock low
``apb_select_held_while_clock_stopped``  ``i_psel`` falls in a clock stop after a reference edge saw it high
``pll_at_failsafe_when_sensors_lost``    An enabled PLL runs above the word of THERM_CTRL.FAILSAFE while every
                                         sensor mapped to its rail has been silent for SENSOR_CTRL.STALE + 1
                                         ticks, or none is mapped, after 512 cycles with its rail engine quiet
=======================================  =====================================================================

The fail-safe rule counts the ticks seen on the control clock, one per
clock restart, and takes SENSOR_CTRL, SENSOR_MAP and THERM_CTRL.FAILSAFE
from the APB writes at the pins. A quiet rail engine has its request low
and no update of a PLL on the rail, and any change of those settings or of
the P-state table starts the wait again.

Save, restore and quiesce requests may fall before their acknowledge,
because the sequencer withdraws them on an abort or a timeout. Flush and
regulator requests must wait for the acknowledge, and a PLL update for the
relock, except where the model withholds it. The PLL figure counts two
synchronizer cycles, the PLL_ACK cycle that sees the lock low and the
16 x TIMEOUT3.PLL + 1 cycles of PLL_LOCK, as the DVFS specification gives
them.

Retention
---------

Each core and L2 domain model answers the retention handshake of the
retention chapter and keeps a state token for the domain. The token steps
at every release of the domain (isolation released, or the clock enabled
outside isolation), is destroyed by a reset or a loss of power, comes back
from a completed save through the full restore, and is captured when the
retention acknowledge rises. When the request falls over a high
acknowledge after the live token was destroyed, the model needs power good
and a running clock, writes the held token back and drops the acknowledge.
At each release it checks that the token is the one the domain last ran
with, so a state that was lost, restored from an older save or never put
back is a failure. A loss that the model caused itself, by dropping its
acknowledge, is accepted. The L2 model keeps its dirty lines through a
switch-off while its domain's retention acknowledge is high.

A test sets the retention behaviour of each domain model as the table
below gives it.

==================  ============================================================
Setting             Behaviour
==================  ============================================================
Capture delay       The acknowledge rises this many cycles after the request
Put-back delay      The acknowledge falls this many cycles after the request
                    falls, counted with power good and the clock on when the
                    state must be written back
Stuck low           The acknowledge never rises
Stuck high          The acknowledge never falls
Drop after N        The acknowledge falls unasked N cycles after it rose
Drop now            The acknowledge falls unasked while the input is high
Late take           A request withdrawn before its acknowledge is still taken,
                    and its acknowledge rises and falls late
==================  ============================================================

The model also checks the order of the pins given in the Ports section of
the retention chapter. A failure is counted when:

* the request rises with the clock enabled;
* the clock rises while the request or acknowledge is high, or within 3
  cycles of the acknowledge falling, other than with power good and the
  domain reset asserted;
* isolation rises before the acknowledge;
* the reset is asserted before isolation, or a segment switches off before
  the reset;
* the request falls over a state to put back without power good, the clock
  and the reset asserted;
* the reset is released before the acknowledge has fallen and the state is
  back;
* isolation falls in the same cycle as the reset release or before it.

The checkers add the rules in the table below.

=============================================  ======================================================================
Rule                                           Failure
=============================================  ======================================================================
``retention_pin_order``                        The domain model reports a step out of the order above
``retained_state_token_returns``               The domain model reports a lost or stale token at a release
``iso_held_until_retention_restore``           Isolation falls while a retention request or acknowledge is high
``retention_request_held_until_power_good``    A retention request rises while isolated, or falls over a high
                                               acknowledge before power good
``rail_at_or_above_retention_vid``             A rail with a domain whose acknowledge is high is requested below
                                               its RET_VID, or sits below it for 32 cycles with no request in flight
``core_power_up_after_l2_clock``               With R enabled, a core's first segment enable rises while its L2's
                                               clock is off and no wake pin of the core has been high since its
                                               clock fell
``clock_enable_rises_for_a_cause``             With R enabled, a core or L2 clock enable rises with its reset
                                               released and none of the causes below
=============================================  ======================================================================

``no_power_loss_with_dirty_lines`` does not apply to an L2 whose retention
acknowledge is high, and ``no_power_loss_with_unsaved_state`` accepts a
switch-off while the retention acknowledge is high.

The clock enable rule is the checkable form of the requirement that a
clock runs only for a wake, a handshake step or a rule of the tree. Out of
reset, a core or L2 clock enable may rise only when one of these holds:

* a wake pin of the domain or of one of its cores has been high since the
  domain's clock last fell (an unwind or a kept wake);
* the domain's save request or, for an L2, its flush request rises within
  4 cycles (the clock of N_SAVE or N_FLUSH);
* for an L2, a core of its cluster holds its retention request high (the
  hold at the start of the flush, which promotes those cores).

Exits and the single reset cycle of a parked L2 raise the clock with the
reset asserted and are judged by the pin order rules. Both R-only rules
apply while RET_CTRL.EN_CORE or EN_L2, as written at the pins, is set, so
release 1.0 tests are unaffected. Tests that wake a domain by a timer or by
DOM_ON with R enabled set the harness input that suspends them.

Test runs
=========

``make test`` runs every unit testbench and every test of
``dv/top/tests.list``, each in both simulators, except that the tests marked
``verilator`` there run in Verilator alone. Their Icarus runs are in
``dv/top/tests_long.list`` and run in ``make long``. A run passes only when the
simulator exits normally and its last result line reports no failure. The
Verilator runs start every variable at a random value, and the Icarus runs
start them at X.

The Verilator build of ``tb_top`` is the longest job, so it starts first and
uses every core for its C++ compile. The unit tests and the Icarus top-level
tests run beside it at a lower priority. The Verilator top-level tests
follow the build, those with more rounds in Verilator first. Verilator
compiles the model's C++ at ``-O1`` and its run-once code at ``-O0``. Where
ccache is installed, every Verilator build of a run shares one cache in
``build/ccache``, so the Verilator runtime (about 24 CPU seconds) is compiled
once for each set of flags instead of once for each build. The
wall and processor seconds of every job are written to
``build/test/times.txt``.

Several top-level tests run a shorter form in Icarus to keep the suite
short. The reductions are listed below, and ``dv/top/tests.list`` and
``dv/top/tests_long.list`` repeat them beside the tests. The Icarus runs of
every test in the table are in ``make long``, with the rounds given here.

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Test
     - Verilator
     - Icarus
   * - ``pkg_wake_race``
     - Every wake offset at three clock phases
     - Every sixth offset up to 16 cycles before the clock stop and every
       offset from there, at one rotating phase
   * - ``est_energy``
     - 40 windows
     - 16 windows
   * - ``lat_decision_est``
     - 12 idle instants
     - 4 idle instants
   * - ``lat_decision_commit``
     - 45 bursts over the idle instant, the commit offset and the mode
     - 13 bursts
   * - ``cap_step``, ``cap_step_reset_limit``, ``cap_relock_traffic``
     - Every limit step, 24 windows of code 4 per step
     - The first limit step over 8 windows of code 1, with every loop step
       replayed on the model and the settling and overshoot targets left to
       Verilator
   * - ``dvfs_interleave``
     - 6 rounds
     - 2 rounds
   * - ``rand_s1`` to ``rand_s4``, ``rand_soak112``, ``rand_soak115``
     - 60 rounds
     - 10 rounds
   * - ``rand_pred1``, ``rand_pred2``
     - 40 rounds
     - 4 rounds
   * - ``rand_mix1`` to ``rand_mix4``
     - 60 rounds
     - 8 rounds

A test named in ``dv/known_failures.txt`` with its reason still runs in
``make test``. Its failure is reported and does not fail the suite, and a
listed test that passes is reported as well.

The suite holds 17 unit testbenches and 114 top-level tests. ``make test``
makes 236 runs: every unit testbench in both simulators, the 111 tests of
``dv/top/tests.list`` not marked ``icarus`` in Verilator and the 91 not
marked ``verilator`` in Icarus. ``make long`` runs the other half of the 22
marked tests and both runs of ``cap_step`` and ``cap_relock_traffic``. The
run times are given in the test plan.

The clock handoff tests ``pkg_ccu_normal``, ``pkg_ccu_kept`` and
``pkg_ccu_late`` take the package into sleep against one controller mode and
wake it from every wake class: a core interrupt, a device wake, the external
wake, a timer deadline, an APB read held as the interface requires, a
control reset, and a device wake that rises just before the request falls,
which the control domain has seen when the always-on part accepts the
handoff (the cancel class). The cancel wake is moved one cycle earlier per
run until a handoff is still accepted with the wake high at the pin. The
kept controller holds ready for 200 reference cycles before the wake, and
the late controller drops it 300 cycles after the fall, with the wake at
150 and at 400 cycles. ``pkg_ccu_late_race`` sweeps the wake from 10
reference cycles before a drop at 60 cycles to 2 after it, with commit lags
of 0, 1, 4 and 7.

In every run the wake must reach its target, the clock request must rise 3
or 4 reference edges after a pin or select wake (1 or 2 after a control
reset, 1 after the deadline tick, at most 4 after the fall for a cancel)
whether ready has fallen or not, and the handoff counts as a sleep exactly
when ready fell in it. The entry, the exit, PKG_STATUS.ENTRIES,
PKG_RESIDENCY, the package interrupts and the package log entries are then
checked against the package model as in the other package tests. A held
read that ends a handoff with the clock kept running must complete after
the 11th reference edge from the request rise and within 12 control cycles
of it, and a test's cycle budget is its reference-cycle watchdog.

The package sleep tests ``pkg_sleep_long_idle``, ``pkg_sleep_short_idle``
and ``pkg_sleep_wrap_idle`` fill the rings of the four cores of cluster 0
and of the cluster context with seven short events and an eighth that spans
a package sleep. The sleep lasts 2^17 + 64 ticks in the first test. In the
other two it lasts 8192 ticks across a change of bit 16 of NOW, which is
preset to 0x0000_F000, or to 0xFFFF_F000 so that NOW also wraps. The
sleep counters and interrupts are checked as in the other package tests, so
PKG_RESIDENCY is also checked across 2^17 ticks and across the wrap.
Every entry and exit time is bracketed between harness ticks from the pins,
and the bounds of the eight durations go through the ring of
``pnc_model_dec_pkg``. The break-even time of each coefficient set is then
set to a bound of the moving average, and the wait of the next
moving-average decision (0 or infinite) shows at the pins on which side of
the bound the reported average fell. The two short sleeps check the low bound at
the ninth entry and the high bound at the tenth. While the control clock is
stopped, the test runs the reference clock at a period of 100 ps instead of
2858 ps and restores it before the wake. The always-on part counts the same
reference cycles either way and no control clock edge sees the faster clock,
but the models on the free-running clock run far fewer cycles.

Random regression
=================

The random top-level tests drive random idle and wake traffic on every core,
timers, device and external wakes, P-state requests, policy and coefficient
writes, and random model delays. The decision reference model follows the
predictor state from the pins (idle monitor arbitration, moving-average
rings, bin histories, pattern tables, choosers and storm flags) and checks
every gating decision. The sequence model checks every pin sequence, every
event-log entry is checked with its time stamp, and every wake is held to a
bound built from the specification's exit figures and the model delays
drawn.

Pin changes land three cycles after the reference edge of a tick, so the
tick of every event is exact. A firmware write can land inside the sampling
window of a decision, and then the outcome of every possible register value
is allowed. A seed fails when more than 5 % of its decisions in modes 3 to 5
have more than one allowed outcome.

The named seeds are listed below. ``make soak`` runs further seeds of the
general test in Verilator, outside CI, from seed ``SOAK_FROM`` (100 by
default) for ``SOAK_SEEDS`` seeds. ``SOAK_TEST=rand_pred`` or
``SOAK_TEST=rand_mix`` runs them on the predictor-depth or the mixed test
instead.

================  =====  ============================================
Test              Seed   Purpose
================  =====  ============================================
``rand_s1``       1      General traffic
``rand_s2``       2      General traffic
``rand_s3``       3      General traffic
``rand_s4``       4      General traffic
``rand_soak112``  112    Soak seed kept as a regression case
``rand_soak115``  115    Soak seed kept as a regression case
``rand_pred1``    201    Predictor depth
``rand_pred2``    202    Predictor depth
``rand_mix1``     301    Mixed traffic
``rand_mix2``     302    Mixed traffic
``rand_mix3``     303    Mixed traffic
``rand_mix4``     304    Mixed traffic, clock controller drawn per sleep
================  =====  ============================================

The general seeds reach little predictor state. In Verilator, only 3 to 47
of the 190 to 244 decisions per seed read a full moving-average ring, a
confident table entry, a moved chooser or a storm demotion, and model copies
whose chooser never moves or whose durations are one tick long pass them.

The predictor-depth tests exist for that state. Most of their rounds run 12
to 24 idle events of the same cores, with durations that follow a pattern of
period 2 to 4 over a short and a long duration, and the pattern is inverted
two thirds into the run. A seed also fails when none of its decisions reads
a full ring, a confident table entry, a chooser off its reset value or a
storm demotion. Their reach in Verilator is given below.

=====================================  ==============  ==============
Decisions                              ``rand_pred1``  ``rand_pred2``
=====================================  ==============  ==============
Checked                                6892            7335
Reading a full ring                    5186            5377
Reading a confident table entry        2059            3157
Reading a moved chooser                3004            3384
Reading a storm demotion               1493            1462
With more than one allowed outcome     18              18
=====================================  ==============  ==============

Model copies whose chooser never moves, whose durations are one tick too
long, or whose table confidence is not raised on a match each fail one of
the two tests in Icarus. In Icarus both seeds run 4 rounds and pass, with
965 and 1073 decisions checked, of which 40 and 275 read a moved chooser.

Mixed traffic
-------------

``rand_mix`` runs the rounds of the general test together with the traffic
that the other tests keep apart. Each round draws one of 20 actions: twelve
are the rounds of the general test, two write the capping limit or enable or
disable the loop with random gains, mask and limit, two move the target
temperature of one rail's sensors between 280 and 410 at a new rate, two
take the package into sleep, and two make one to six register accesses.
Each seed draws its own tops for the model delays (quiesce, switch, save and
restore acknowledges, regulator slew and settling, PLL lock and L2 flush
bandwidth), and every handshake draws below them as in the general test.

Every model and checker of the general test stays on. Beside them:

* The capping loop runs on the shortest estimation window, and every step
  is replayed on the capping model, as in the capping tests. The first window
  after reset still lasts 1024 ticks (about 34,000 cycles), so the 8 rounds
  of an Icarus run end before the loop takes its first step, and only the
  limit writes and their read-back are checked there.
* A thermal follower keeps every sensor reading from the pins and, at every
  interval end, steps the range of ceiling P-states that each rail may hold
  with the model's thermal step. Because the sensor front end scans one
  sensor per cycle, the rail temperature may mix readings from 44 cycles
  before to 8 cycles after the tick, so every temperature between the
  largest of the mapped sensors' lowest readings and the largest of their
  highest readings in that span is taken. The hot threshold is drawn
  between 340 and 370 and the interval between 6 and 16 ticks. THERM_PSTATE
  and, with the cap off, PLL_CEIL must read within that range, and a sure
  move of a ceiling must log THERM_LIMIT.
* A package round puts every cluster in mode 1, releases the devices and
  puts every running core into WFI. Once every domain is off, the package is
  woken from a device or by an APB write of PKG_CTRL, either after the clock
  has stopped or, in a quarter of the rounds, at a random point of the entry.
  The entry, the exit and the counters are checked against the package
  model, and the log must hold PKG_SLEEP and PKG_WAKE for a sleep and at most
  one PKG_REFUSED otherwise. A round is skipped while the cap is on or a rail
  is below P-state 7, because the package model takes no ceiling.
* Register reads are checked against the pins or the written values: ID,
  DOM_FAULT, NOW, DOM_STATE of leaf domains whose pins have been stable,
  PSTATE_REQ, CAP_CTRL, CAP_LIMIT, IRQ_ENABLE and CUR_LIMIT after random
  writes, L2_DIRTY, PLL_FREQ, RAIL_VID, THERM_STATUS, SENSOR_STATUS,
  PKG_STATUS, POLICY_DELAY and THERM_LEVEL.

At the end the cap is disabled, every sensor cools, and the test waits until
the thermal follower and THERM_PSTATE show P-state 7 on every rail. Every
domain is then brought up as in the general test, and every DOM_STATE must
read RUN. No trip, stale sensor, timeout or always-on reset may be logged.

Package wakes from a core interrupt, the external wake or a wake timer are
not used. Each of them ends an idle event of a core at the first cycles
after the clock restarts, which are not away from a tick edge, and the
predictor follower would then hold that core's context as unknown for the
rest of the run. The thermal trip is not driven, because it holds every
ceiling at P-state 0 until the next control reset.

When the test was added it had been run in Icarus only: seeds 301 to 303 of
the named tests and seeds 1001 to 1005 of ``rand_mix``, 8 to 12 rounds each,
all of which passed, with nine package rounds (eight sleeps and one wake
that refused the entry) among them. No Verilator run of it had been made.

Mutants
=======

The mutant table, ``dv/mutants/table.tsv``, holds one-line faults of the RTL
as the old text, the new text and the unit test that runs against it.
``scripts/mutants.py draw`` lists the candidate lines of the named units,
shuffles them once with ``shuf`` from a fixed random source, and gives each
drawn line the first operator of a fixed list that applies to it. Half of
each draw is control logic and half is datapath, and rows are only
appended. The 58 rows come from four draws of 24, 6, 20 and 8 rows, and 29
of them are control faults. The line column gives the line at the draw. Where
later edits have moved a row's old text, the row is applied to the one line
that now holds that text, and a row whose text is gone or no longer unique is
reported as broken, which fails the run.

``make mutants`` applies each row to a copy of ``rtl/`` under
``build/mutants`` and runs its test there, first in Icarus and, only when
Icarus does not kill the mutant, in Verilator. A failing check, assertion or
cycle watchdog in either simulator is a kill. A build error or a wall-clock
time-out is never a kill, and in Verilator it fails the run. Each run stops
at its first ``FAIL`` line (``SIM_STOP_ON_FAIL`` of ``scripts/sim.sh``),
because every testbench prints that line only after counting the failed
check, so the rest of the run cannot change the verdict. A killed row
therefore costs its build and the cycles up to its first failure, and only
the rows that survive Icarus run their whole test. The rows run in parallel
on the cores that the run may use (its CPU affinity), with the rows that
survived the last run started first, and the log gives the wall and CPU
seconds of each row. A survivor must
be proved equivalent with ``scripts/mutant_equiv.sh``, or be waived with its
reason. At most two rows may be waived. The script runs eqy on the unit with
the signals named in the row left unmatched, or, with ``--miter``, proves a
SymbiYosys miter of the unit and its mutant copy (section Mutant equivalence
of the formal proofs chapter). A row proved by a miter runs its proof again
in every ``make mutants`` once it survives Icarus, instead of its Verilator
run, and fails the run unless the proof passes.

The outcome of the last run is given below.

===================  =====  =====================================================
Outcome              Rows   Ids
===================  =====  =====================================================
Killed               49     Every row not named below
Proved equivalent    9      M02, M04, M18, M33, M34, M37, M38, M40, M43
Waived               0
===================  =====  =====================================================

Each proved row gives its command line in its status. The equivalence
script fails, as it must, on the killed rows M20 and M32. M04 sets the reset
value of the time-base register of the idle monitor, which is reloaded in
every cycle after reset. eqy cannot prove it, because the epoch counts
differ between design and mutant until each context enters, so it is proved
by the miter. On the killed row M15 the same miter, searched 8 steps deep
without its helper invariants, finds the outputs differing at step 5. The
table comes from the ``make mutants`` run of the final CI, in which the M04
proof took 87 s.

Coverage
========

``make coverage`` merges the line and branch coverage of the RTL from the
Verilator runs of the last ``make test``, whose builds carry it. When
``build/test`` holds no results newer than every source file, it first runs
the Verilator half of the suite there. It writes lines and branches per file
to ``build/coverage/summary.txt``, for the top-level tests alone to
``build/coverage/summary_top.txt``, and the hits of every cover point of the
test plan over the top-level runs to ``build/coverage/cover_points.txt``. It
runs in CI. The target fails on a failed run that is not a known failure, a
passing run without coverage data, a total below 90 % of lines or branches,
or a cover point that is neither hit nor listed in
``dv/known_failures.txt``.

Lines are Verilator's line points, which are the statements in procedural
blocks, so a continuous assignment has none. Branches are its ``if``,
``else``, ``case`` and ``?:`` arms. A line or branch counts once over every
instance of its module. Only the RTL is instrumented.

Code that cannot be measured is left out by coverage pragmas in the RTL. A
``// verilator coverage_off`` line is placed before the code and a
``// verilator coverage_on`` line after it in the same file. The reason is
written in the comment lines directly above the ``coverage_off`` line, or
after the pragma on the same line when the pragma is a block comment.
Verilator creates no point between the two, so a region moves with its
code. An ``if`` statement
inside a region is dropped whole, its fall-through arm included. Note that
Verilator reads every comment whose first word is ``verilator`` as a pragma,
so a reason must not begin with that word.

``make coverage`` lists every region with its file, lines and reason in its
summary and in ``build/coverage/excluded.txt``. It fails on a
``coverage_off`` without its ``coverage_on`` in the same file, on one without
a reason, on any other coverage pragma in the RTL, and on a data point that
lies inside a region. The regions are of the three kinds given in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Kind
     - Code
     - Reason
   * - Return arms
     - ``pll_rail`` (``pnc_cap``, ``pnc_cap_pi``, ``pnc_dvfs``),
       ``rail_pll`` (``pnc_dvfs``), ``clk_of``, ``rst_of``, ``gated_of``,
       ``down_of``, ``faulted_of`` and ``legal_of`` (``pnc_domain_seq``),
       ``rank_of`` (``pnc_seq_event``), ``remaining`` (``pnc_predict``)
     - Verilator 5.052 counts no hit in a branch whose body is a function
       return, so the arm reads 0 however often it runs
   * - Elaboration only
     - ``children_of`` (``pnc_dep``), ``pll_doms`` and ``rail_doms``
       (``pnc_dvfs``), ``kind_domains`` and ``kind_segments``
       (``pnc_rush_arb``)
     - Only localparams call these functions, so they never run in
       simulation
   * - Unused state codes
     - Default arms of the loop state (``pnc_cap_pi``) and the package
       state (``pnc_pkg_seq``)
     - The loop state uses 7 of its 8 codes and the package state 8 of its
       16, and neither reset nor any step enters the others

The top-level tests ``cap_step`` and ``cap_relock_traffic`` run in
``make long`` only, so they are left out, because each runs for over 8
minutes without coverage and ``cap_step_reset_limit`` runs the same loop.

The table below gives the result of one ``make coverage`` run on this tree,
over the 157 passing Verilator runs of the suite (17 unit testbenches and 140
top-level tests). The 8 top-level tests of ``dv/known_failures.txt`` ran and
failed as listed there, and their data are not merged. The last two columns
count the top-level tests alone.

====================  =====================  ===================  ====================  ===================
File                  Lines                  Branches             Lines, top level      Branches, top level
====================  =====================  ===================  ====================  ===================
pnc_pkg.sv            none                   none                 none                  none
pnc_regs_pkg.sv       none                   none                 none                  none
pnc_sync.sv           1 / 1 (100.0 %)        2 / 2 (100.0 %)      1 / 1 (100.0 %)       2 / 2 (100.0 %)
pnc_rst_sync.sv       1 / 1 (100.0 %)        2 / 2 (100.0 %)      1 / 1 (100.0 %)       2 / 2 (100.0 %)
pnc_ram_sp.sv         1 / 1 (100.0 %)        4 / 4 (100.0 %)      1 / 1 (100.0 %)       4 / 4 (100.0 %)
pnc_rf_1r1w.sv        7 / 7 (100.0 %)        8 / 8 (100.0 %)      1 / 1 (100.0 %)       4 / 4 (100.0 %)
pnc_aon.sv            46 / 46 (100.0 %)      30 / 30 (100.0 %)    45 / 46 (97.8 %)      30 / 30 (100.0 %)
pnc_timers.sv         4 / 4 (100.0 %)        8 / 8 (100.0 %)      4 / 4 (100.0 %)       8 / 8 (100.0 %)
pnc_rst_clk.sv        15 / 15 (100.0 %)      12 / 12 (100.0 %)    15 / 15 (100.0 %)     12 / 12 (100.0 %)
pnc_regs_log.sv       24 / 24 (100.0 %)      30 / 30 (100.0 %)    24 / 24 (100.0 %)     30 / 30 (100.0 %)
pnc_regs_rd.sv        201 / 201 (100.0 %)    4 / 4 (100.0 %)      201 / 201 (100.0 %)   4 / 4 (100.0 %)
pnc_regs_cfg.sv       235 / 235 (100.0 %)    8 / 8 (100.0 %)      234 / 235 (99.6 %)    8 / 8 (100.0 %)
pnc_regs.sv           36 / 36 (100.0 %)      34 / 34 (100.0 %)    36 / 36 (100.0 %)     34 / 34 (100.0 %)
pnc_idle_mon.sv       68 / 68 (100.0 %)      84 / 84 (100.0 %)    68 / 68 (100.0 %)     84 / 84 (100.0 %)
pnc_pattern_table.sv  26 / 26 (100.0 %)      26 / 26 (100.0 %)    26 / 26 (100.0 %)     26 / 26 (100.0 %)
pnc_predict_depth.sv  30 / 30 (100.0 %)      20 / 20 (100.0 %)    28 / 30 (93.3 %)      20 / 20 (100.0 %)
pnc_predict.sv        110 / 112 (98.2 %)     68 / 68 (100.0 %)    110 / 112 (98.2 %)    68 / 68 (100.0 %)
pnc_datapath.sv       16 / 16 (100.0 %)      34 / 34 (100.0 %)    16 / 16 (100.0 %)     33 / 34 (97.1 %)
pnc_breakeven.sv      103 / 103 (100.0 %)    44 / 44 (100.0 %)    103 / 103 (100.0 %)   44 / 44 (100.0 %)
pnc_flush_if.sv       28 / 28 (100.0 %)      20 / 20 (100.0 %)    28 / 28 (100.0 %)     20 / 20 (100.0 %)
pnc_seq_timer.sv      19 / 19 (100.0 %)      2 / 2 (100.0 %)      19 / 19 (100.0 %)     2 / 2 (100.0 %)
pnc_seq_event.sv      9 / 9 (100.0 %)        2 / 2 (100.0 %)      9 / 9 (100.0 %)       2 / 2 (100.0 %)
pnc_seq_ret.sv        17 / 17 (100.0 %)      8 / 8 (100.0 %)      17 / 17 (100.0 %)     8 / 8 (100.0 %)
pnc_domain_seq.sv     218 / 218 (100.0 %)    92 / 94 (97.9 %)     209 / 218 (95.9 %)    91 / 94 (96.8 %)
pnc_rush_arb.sv       56 / 56 (100.0 %)      17 / 18 (94.4 %)     56 / 56 (100.0 %)     17 / 18 (94.4 %)
pnc_dep.sv            13 / 13 (100.0 %)      6 / 6 (100.0 %)      13 / 13 (100.0 %)     6 / 6 (100.0 %)
pnc_dvfs_rail.sv      85 / 85 (100.0 %)      50 / 50 (100.0 %)    83 / 85 (97.6 %)      49 / 50 (98.0 %)
pnc_dvfs.sv           79 / 79 (100.0 %)      60 / 60 (100.0 %)    79 / 79 (100.0 %)     59 / 60 (98.3 %)
pnc_sensor.sv         22 / 22 (100.0 %)      18 / 18 (100.0 %)    22 / 22 (100.0 %)     18 / 18 (100.0 %)
pnc_est_count.sv      66 / 69 (95.7 %)       47 / 48 (97.9 %)     63 / 69 (91.3 %)      46 / 48 (95.8 %)
pnc_est_energy.sv     81 / 81 (100.0 %)      71 / 78 (91.0 %)     81 / 81 (100.0 %)     70 / 78 (89.7 %)
pnc_power_est.sv      none                   none                 none                  none
pnc_cap_pi.sv         64 / 64 (100.0 %)      80 / 80 (100.0 %)    64 / 64 (100.0 %)     71 / 80 (88.8 %)
pnc_cap_therm.sv      32 / 32 (100.0 %)      16 / 16 (100.0 %)    32 / 32 (100.0 %)     15 / 16 (93.8 %)
pnc_cap_throttle.sv   16 / 16 (100.0 %)      10 / 10 (100.0 %)    16 / 16 (100.0 %)     10 / 10 (100.0 %)
pnc_cap.sv            36 / 36 (100.0 %)      16 / 16 (100.0 %)    36 / 36 (100.0 %)     15 / 16 (93.8 %)
pnc_pkg_seq.sv        45 / 45 (100.0 %)      36 / 36 (100.0 %)    45 / 45 (100.0 %)     36 / 36 (100.0 %)
pnc_top.sv            35 / 35 (100.0 %)      2 / 2 (100.0 %)      35 / 35 (100.0 %)     2 / 2 (100.0 %)
total                 1845 / 1850 (99.7 %)   971 / 982 (98.9 %)   1821 / 1844 (98.8 %)  950 / 978 (97.1 %)
====================  =====================  ===================  ====================  ===================

Of the 16 points missed over every run, 11 are in ``pnc_est_count`` and
``pnc_est_energy``, which carry no coverage pragma. They are the return arms
of ``leaking``, ``kind_of`` and ``rail_of`` and the saturations of the
leaking-tick count and the window power. The other 5 are two sequencer
branches, two predictor lines and one branch of the rush arbiter, which
``build/coverage/uncovered.txt`` lists by line.

The top-level tests of ``dv/top/tests_cov.svh`` were written for logic that
only unit tests reached. They cover storm counter saturation, the status and
configuration registers that no other top-level test touched, a PLL whose
enable times out while a domain waits for it (TO_READY, then a retry with
every segment on), a control reset during the acknowledge of a package wake,
a flush watchdog abort (TO_FLUSH), a restore timeout with retry (TO_RESTORE)
and a quiesce timeout in the unwind of a clock-gated core (TO_QUIESCE). What
the top-level tests still leave to the unit tests is listed in
``build/coverage/uncovered_top.txt``.

The Verilator build of ``tb_top`` with line and branch coverage took 26
minutes (2,432 CPU seconds) with two C++ jobs on four cores of a machine
shared with other builds. Its largest processes held 3.9 GB (Verilator) and
8.2 GB and 7.3 GB (the two C++ compiles) resident, as read from ``ps``, so
the build held about 19 GB with two jobs. ``SIM_BUILD_JOBS`` caps its C++
jobs on a machine short of memory.
