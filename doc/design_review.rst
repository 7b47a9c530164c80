=====================
Design Review Results
=====================

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan added the
cases S1 to S5, a later review of the sequencing added L1, the capping step
test added C1, a review of the predictor's table-mode choice added P1 to
P6, the proof of the rail engine added F1, a review of the RTL added R1
and R2, a cover of the rush arbiter's proof added R3, a review of the
RTL before release added R4, a code review of the release added R5 to
R12, and a review of the design with retention added R13 to R19, and a later review of the design added R20 and R21. The plan of partial-state retention was reviewed in the same way
(DR12 to DR16), amended for two faults found while its RTL and models were
built and reviewed again (DR17 to DR22). The plan was
fixed as listed below, and the last column names the test or run that covers
each finding. A test id is a testbench under
``dv/unit`` or a top-level test selected with ``+TEST`` in ``dv/top``.

.. sectnum::

Findings
========

The table below gives every finding with its failing case, its severity, the
fix and its covering test.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Cores 8-11 and L2 2 clock gated. The PLL voted its idle P-state and
       the rail fell to its floor, so a wake from clock gate waited for a
       relock, and a flushing L2 ran at the floor voltage.
     - high
     - A domain that is not off counts for its rail, and clock-gated and
       pre-flush domains count as running. A PLL takes its idle P-state only
       when each of its domains is off or past its pre-flush wait.
     - ``dvfs`` (idle vote and rail target with clock-gated, pre-flush and
       flushing domains, a wake from clock gate without relock), top
       ``dvfs_dr1`` (wake within 6 cycles with the idle P-state enabled)
   * - DR2
     - Budget of one segment and a segment acknowledge that never rises.
       The cost stayed in flight and no later power-up was granted.
     - high
     - A segment timeout drops the enable, waits for the acknowledge to fall
       and releases the cost.
     - ``dep`` (stuck acknowledge), top ``cluster_stuck``, ``cluster_rush16``
   * - DR3
     - A switch-off acknowledge stuck after commit. The timed-out entry
       released isolation and reset on an unpowered domain, and the next
       wake skipped restore.
     - high
     - After commit a timeout keeps isolation and reset, and the domain is
       faulted and counts as off, so its next wake runs the full exit.
     - ``domain_seq``, top ``cluster_stuck``
   * - DR4
     - Deadlines either side of the time-base wrap, and an always-on reset
       that moved armed deadlines far away.
     - high
     - Deadline arithmetic relative to now with a signed fire test, arming
       below 2^31 ticks, and every armed timer fires on an always-on reset.
     - ``rst_clk`` (wrap at a 10-bit time base), ``pkg_seq`` (earliest
       deadline across the wrap), top ``reset_aon`` and ``pkg_timer_wrap``
   * - DR5
     - A control reset alone while an L2 flushes and while a regulator
       handshake is open.
     - high
     - The control reset is the cold reset of every controlled domain.
       Isolation leads switch-off, and every handshake starts its next
       request only after its acknowledge reads low.
     - top ``reset_ctl_flush``, ``reset_ctl_handshake``, ``apb_regs``,
       ``cov_reset_in_ack``
   * - DR6
     - Four cores idle together with a slow quiesce. The L2 flushed while the
       cores were still draining.
     - high
     - An L2 holds at its first entry step until all four cores are clock
       gated or off, and promotion is applied then.
     - top ``cluster_slow_quiesce``, ``cluster_abort_l2`` (wake in the hold)
   * - DR7
     - A core wakes inside its cluster's decision latency, and the late
       decision moved a running L2 into entry.
     - high
     - Each context has an event tag, and a result for an ended event is
       discarded.
     - ``predict``, top ``cluster_stale_decision``, ``tag_three_events``
   * - DR8
     - A coefficient write between two passes of one decision.
     - medium
     - Shadow coefficient sets, and a commit that loads a second bank of
       active sets, while each chain keeps the bank it started on (R21).
     - ``breakeven`` (commits inside bursts), top ``commit_burst``
   * - DR9
     - A core whose L2 is off paid two full exits in series.
     - high
     - A child's switch-on starts at its parent's power good, and its clock
       and isolation release wait for the parent's.
     - top ``lat_exit``, ``lat_exit_floor``
   * - DR10
     - The capping loop reacted to the power dips of its own relocks.
     - high
     - The loop holds for the window after its own ceiling change when that
       change made a capped PLL relock or its rail move, and stops
       integrating inside a band of at most 1.56 % of the limit.
     - ``cap`` (hold after a relock of a PLL the step changed, band and
       anti-windup against the reference model), top ``cap_step`` (nonzero
       lock and slew, windows of 256 ticks)
   * - DR11
     - A first-order current filter took 17 to 21 cycles to react to a step.
     - high
     - An 8-cycle sliding sum compared against 8 times the limit. The
       throttle output is high within 11 cycles of a sustained step.
     - ``cap`` (sustained step just above the limit and release), top
       ``throttle_lat``
   * - S1
     - An abort after the domain reset released reset and isolation before
       any restore, so the domain restarted with its state lost.
     - high
     - An abort in the commit cycle runs the tail of the normal exit (clock
       on with reset held, reset release, restore, isolation release,
       quiesce release). Earlier aborts unwind.
     - ``domain_seq`` (abort in the commit cycle), top
       ``cluster_abort_core``, ``cluster_abort_l2_late``
   * - S2
     - A control reset during package sleep found no clock, so the boot mask
       never powered up.
     - high
     - The always-on part captures the control reset, raises the clock
       request and holds the control reset until the clock has run.
     - ``rst_clk`` (control reset during sleep), top ``pkg_sleep_reset``,
       ``pkg_wake_reset``, ``pkg_reset_apb_first``, ``cov_reset_in_ack``
   * - S3
     - A cluster that gates and wakes every window relocks its PLL in every
       window, so a loop that holds on any relock never moves the ceiling.
     - high
     - The loop holds only for the window after its own ceiling change that
       caused a relock or rail move. Only a relock or rail move of a PLL
       whose cap ceiling that change moved counts.
     - ``cap`` (no hold after a relock of a PLL the step left alone), top
       ``cap_relock_traffic``
   * - S4
     - An APB access during package sleep found no clock and hung the
       management core.
     - high
     - APB select is a wake of the always-on part and refuses the sleep
       handoff. PREADY is held low from the sleep request until the clock
       runs again.
     - ``rst_clk`` (refusal on APB select), ``pkg_seq`` (hold interval and
       refusal on a select in HOLD or SCAN), top ``pkg_sleep_apb``,
       ``pkg_wake_apb``, ``pkg_apb_stop``
   * - S5
     - A core exit with the L2, the LLC and the fabric also off added the
       ancestors' serial segment times to the exit overhead.
     - high
     - A domain requests all of its segments at once, staged by the rush
       budget, and waits for all acknowledges together. A segment's cost is
       released in the cycle its acknowledge is seen, so each level costs 8
       cycles at the reset rush budget and 6 with a budget of four segments.
     - top ``lat_exit`` (rails held at the top VID), ``cluster_rush16``
   * - L1
     - A switch-off that timed out left a child faulted with a switch
       acknowledge still high. The child counted as off, so its parent
       isolated and switched off while the child was powered.
     - high
     - A parent asserts isolation, and an LLC, fabric or GPU common starts
       its entry, only when every child is off with every used switch
       acknowledge low. The parent stays powered until the child's switch
       reports off or firmware recovers the child. Package sleep also needs
       every domain in OFF, not faulted.
     - ``dep`` (faulted core, L2 and GPU slice with a switch on), ``pkg_seq``
       (faulted domain blocks entry), top ``fault_child_parent``,
       ``l2_iso_wait``
   * - C1
     - The capping loop was enabled at the reset limit, far above the power,
       and the limit was then stepped to 3500. The proportional term acted on
       the change of the error, which carried the remembered uncapped error
       of about +60,000, so the first capped step drove the fraction to its
       floor and power overshot by 74 %.
     - high
     - The proportional term acts on the fall of the clamped power since the
       last computed step, so a limit change reaches the fraction through the
       integral term alone. The first step after enable has no proportional
       term.
     - ``cap`` (PI step against the reference model), top
       ``cap_step_reset_limit``
   * - P1
     - One core in table mode, fixed delay 100, break-even 300, confidence
       threshold 1, repeating 4 events of 5000 ticks and 8 of 10 ticks. The
       chooser counted wins, so three long events restored trust and the
       first short event of every storm, predicted long by the moving
       average, was gated at once. Under the block's break-even accounting
       table mode spent 11 % more than fixed delay.
     - high
     - The chooser keeps a 12-bit signed score of the energy that gating at
       once would have saved over the fixed delay, saturated at -2048 and
       2047, and trusts the table only while it is positive. An event vetoed
       by the short bit cannot raise the score, so the storms of this case
       keep the score negative.
     - unit ``predict`` (``chooser_cost``, waits worked by hand), ``make
       quality``
   * - P2
     - Independent events with fixed delay 1000 and break-even 100, 60 %
       of 110 ticks and 40 % of 5 ticks, and with fixed delay 100 and
       break-even 190, 60 % of 2000 and 40 % of 5 ticks. A loss and a win
       moved the 2-bit counter by one step whatever their cost, so under the
       block's break-even accounting table mode spent 17.7 % and 3.5 % more
       than fixed delay.
     - medium
     - The same cost-weighted score as P1. Both mixes lose more than they
       save, so the score turns negative after the first losses and stays
       there.
     - unit ``predict`` (``chooser`` and random traffic against the model)
   * - P3
     - An entry in cycle 100 and the control reset low in cycle 101 only,
       an event in progress across a reset, and a break-even request in
       flight at the reset. The specification did not say whether these
       survive the reset.
     - medium
     - The reset is synchronous and the event and result inputs of a reset
       cycle have no effect. An entry with the reset low in any of its
       cycles ``e`` to ``e + 2`` is lost. The break-even unit discards its
       requests in flight, and a core still idle after the reset starts a
       new event.
     - unit ``predict`` (``reset_in_traffic``, ``reset_alone``)
   * - P4
     - An entry of core 0 in cycle 100 in case D and its own exit in cycle
       102. The entry and exit rules both wrote the break-even status, with
       no priority.
     - low
     - None needed. An exit is issued at least three cycles after the idle
       flag of its event fell, so the entry is not live in the cycle of its
       exit and is not written. The specification now says so.
     - assertion ``a_exit_empty`` in every test
   * - P5
     - An exact event whose timer deadline had already passed (prediction
       0) waited for break-even with its domain running, and then took
       ``WAIT_INF``.
     - low
     - Such an event is decided at once with ``WAIT_INF`` and sends no
       break-even request (case E).
     - unit ``predict`` (random traffic with passed deadlines, 35 case E
       entries)
   * - P6
     - A write of the fixed delay while a table-mode register waited for
       break-even, and the liveness argument of the issue rule. The policy
       text said the register was not affected, and the tag argument
       counted only five cycles.
     - low
     - The specification states that the table mode reads the fixed delay
       in the issue and exit cycles, and bases the tag argument on the
       register being emptied in the first cycle its event is not live.
     - unit ``predict`` (random traffic with fixed-delay writes against the
       model)
   * - F1
     - A regulator acknowledged in the last cycle of a request that the rail
       engine ended by a timeout. The engine saw the acknowledge still low
       behind the synchronizer in RAIL_REL, raised the next request (0xfd)
       and took the late acknowledge for it, so the settled VID ran ahead of
       the rail (still at 0x2e) and a domain could be made ready below its
       need.
     - high
     - After a regulator timeout (sync clear), RAIL_REL ends only in the third
       consecutive cycle with the acknowledge low, which covers the
       regulator flop and the two synchronizer flops. The wait does not
       apply after a completed handshake, so the nominal latency is
       unchanged.
     - ``dvfs`` (acknowledge in the last cycle of a timed-out request, retry
       at a higher VID), proof ``dvfs_rail_ack_race``, assertion
       ``a_rel_quiet``
   * - R1
     - L2 0 running, decision wait 0, five dirty lines. The L2 raised done
       four cycles after the request and held it high. The flush ended
       normally with the count nonzero, so the sequencer dropped go to flush
       again and waited for ``i_flush_busy`` low, which never came. The
       watchdog of ``pnc_flush_if`` fired every 16 x TO_FLUSH cycles, but the
       sequencer read ``i_flush_error`` only with go high, so the L2 stayed
       clocked in N_FLUSH with no event and held off the LLC, fabric and
       package entries until a wake. A done stuck high before the first go
       held N_FLUSH in the same way.
     - low
     - In N_FLUSH the error rule now follows the rule that raises go and no
       longer needs go high. An error while the handshake is not at rest
       ends the entry in N_WAIT with an infinite wait and TO_FLUSH logged,
       as an error with go high does. The wake, done and commit rules are
       unchanged.
     - ``domain_seq`` (done stuck after the first flush and before the
       first go, behind a real ``pnc_flush_if``), ``flush_if`` (done held
       after a completion and before any request), proof ``domain_seq_l2``,
       assertion ``a_flush_error_ends``, top ``flush_done_held``,
       ``flush_done_stuck``, ``flush_hold_wake``
   * - R2
     - An uncore table below the cluster tables (entry e at word 0x060 x
       (e + 1) and VID 0x30 + 5e, so entry 7 is 0x300 at 0x53), the cluster
       tables at reset (entry 7 is 0x400 at 0x68), LLC_FOLLOW set and
       P-state 7 requested on every PLL, with core 0, L2 0, the LLC and the
       fabric running. The uncore word became the follow word 0x400, which
       no uncore entry reaches, so the need fell back to the VID of entry 7
       and the LLC and fabric ran above every operating point of their
       table with the SOC rail at 0x53.
     - medium
     - The follow word is limited to the word of entry 7 of the uncore
       table before it is registered, so the uncore never runs above its
       own table and stage 2 finds an entry whenever the table has held for
       two cycles. The limit is compared beside the maximum tree, and no
       stage or latency moves.
     - unit ``dvfs`` (the failing tables with P-state 7 everywhere, a
       cluster word below the limit and an uncore ceiling), assertion
       ``a_need_entry``, top ``dvfs_follow_low``
   * - R3
     - A core's switch-on timeout dropped the enables of three segments
       that were not yet acknowledged, and a DOM_RETRY write landed in the
       first cycle of X_HOLD, so X_SEG asked again for the lowest of them
       in the next cycle. The core kind lost the release turns of those two
       cycles to other kinds, so the re-granted segment was charged on top
       of the charge still waiting for release. The charged count of the
       kind then exceeded the segments switched, and kept budget from later
       grants until the releases caught up.
     - low
     - A grant of a kind with a charge waiting for release takes that charge
       over instead of adding one (rule 6 of the arbiter). When the kind also
       releases in that cycle, the design adds no charge and drops that
       release from the count, which leaves the registers as the chapter's
       charge and release do. The charged count of a kind
       never exceeds its segments switched, whatever the enables do.
     - unit ``dep`` (timeouts retried in the cycle the enable first reads
       low and one cycle later), proof ``rush_arb_budget`` (unbounded, with
       the charged count bounded by the segments switched), top
       ``rush_multi_kind`` (retry in the first cycle of X_HOLD, every
       enable edge against a cycle model)
   * - R4
     - Core 0 clock gated and idle at time 0x0001_0100, a package sleep of
       2^17 + 50 ticks, core 0 woken after the clock restarts. The time base
       kept counting while the control clock was stopped and moved by the
       whole sleep in one cycle. The idle monitor counted at most one change
       of bit 16 per cycle, so it saw none, and the exit carried a duration
       of 50 ticks instead of 65535. Every context idle across a sleep whose
       length modulo 2^17 was below 2^16 trained its ring, history and table
       with a short duration.
     - medium
     - The changes of bit 16 in one cycle are taken from the difference of
       bits 31 to 16 of the time base from the cycle before, and a
       difference of two or more sets every context's count to two. A sleep
       longer than a multiple of 2^32 ticks by less than 2^17 ticks can
       still go undetected, as the idle monitor chapter states.
     - ``idle_mon`` (random jumps of up to 2^22 ticks against the model and
       six directed jumps, across bit 16 and the 32-bit wrap), top
       ``pkg_sleep_long_idle``, ``pkg_sleep_short_idle`` and
       ``pkg_sleep_wrap_idle``
   * - R5
     - Package sleep with a clock controller that never drops ready after
       the request falls. The always-on part waited for ready to fall before
       it acted on any wake, so every wake and the held APB transfer waited
       for ever, with no timeout and no event.
     - high
     - The clock request may rise again before ready falls, and the
       interface states what the clock controller must then do. A wake in
       SLEEP raises the request at once. A ready that was never seen low is
       taken as a running clock only after the longest permitted late stop
       has passed, and a handoff whose clock never stopped counts as
       refused.
     - ``rst_clk``, ``pkg_seq``, proofs ``pkg_seq_*``, top
       ``pkg_ccu_normal``, ``pkg_ccu_kept``, ``pkg_ccu_late``,
       ``pkg_ccu_late_race`` (every wake class against each controller
       mode), ``rand_mix4``
   * - R6
     - Every sensor mapped to rail 0 stops reporting while the rail is hot.
       The rail temperature had no usable reading, so the rail got no
       thermal ceiling step and no critical trip and ran unprotected.
     - high
     - A rail without a usable sensor is lost. Its thermal ceiling is the
       lower of the firmware fail-safe P-state (THERM_CTRL.FAILSAFE, reset 0)
       and the ceiling it held when it became lost, it is shown
       in THERM_STATUS.LOST, SENSOR_LOST is logged with the rail and STALE is
       raised, and normal control returns with the next valid reading.
     - ``sensor``, ``cap``, top ``sensor_lost_hot``,
       ``sensor_lost_stepped``, ``sensor_lost_traffic``, ``sensor_lost_traffic2``,
       ``sensor_lost_unmapped``, ``sensor_lost_boot``,
       ``sensor_lost_sleep``
   * - R7
     - A package sleep woken through the fabric. The rail engine enabled
       every PLL of the SOC rail in turn order, so the fabric waited for the
       lock of the NPU PLL (107 cycles in one random seed), whose domains
       were all off.
     - medium
     - A PLL is enabled only while one of its domains is not off, and
       enables go lowest PLL first. A PLL whose domains are off stays
       disabled until its first domain wakes.
     - ``dvfs``, proofs ``dvfs_rail_*``, top ``pllwake_fabric``,
       ``pllwake_dev``, ``pllwake_core``, ``pllwake_rand1``,
       ``pllwake_rand2``
   * - R8
     - A regulator acknowledge withheld on rail 3 and a PLL lock withheld on
       PLL 6. TO_RAIL and TO_PLL named neither, and PLL_FREQ read the word
       of the update that timed out, so firmware could not tell what was
       lost.
     - medium
     - LOG_DATA carries ARG, the rail of TO_RAIL and THERM_LIMIT and
       SENSOR_LOST, and the PLL of TO_PLL.
     - ``regs``, proof ``regs_log``, ``pkg_seq``, top ``evt_arg_rail``
       (every rail), ``evt_arg_pll`` (every PLL)
   * - R9
     - Cores of cluster 1 clock gated with an infinite core wait and a
       finite L2 wait. The L2 flushed and saved, then waited in N_ISO with
       its clock running until a wake.
     - low
     - The L2 stops its clock while it waits in N_ISO for its cores and
       restarts it in the cycle it aborts, so its cores' wake from clock
       gate is unchanged. The quality energy model charges the wait as
       clock gated.
     - ``domain_seq`` (with the energy meter), top ``l2wait_clock``,
       ``l2_iso_wait``
   * - R10
     - L2 flush done already high when the flush request would rise. The
       entry waited for the flush watchdog, up to 16 x TIMEOUT0.FLUSH
       cycles, before TO_FLUSH.
     - medium
     - Done high at the request is a protocol error at once. FLUSH_ERR is
       logged, the TIMEOUT interrupt is raised, and the outcome is that of
       TO_FLUSH.
     - ``flush_if``, ``domain_seq``, top ``flush_err_done_high``,
       ``flush_err_wake``, ``flush_done_stuck``
   * - R11
     - The README stated a release tag that a clone does not hold, and
       firmware read the release only from an ID register that no document
       tied to the release line.
     - low
     - The README states the release by the number that the ID register
       reads (BLOCK 0x504E, MAJOR 1, MINOR 0), and no longer claims a tag.
     - top ``apb_regs`` (ID after power-on and after a failed write)
   * - R12
     - The sequencers' pre-flush output was driven and never read, under a
       lint waiver.
     - low
     - The output and its waiver are removed. The idle P-state vote still
       decodes the sequencer state.
     - ``make lint``
   * - R13
     - Boot with cores 1 to 3 never started, mode always, and core 0 idle.
       The cluster context waited for four idle cores, so L2 0 got no
       decision and stayed running, and the LLC, fabric and package never
       entered.
     - high
     - A core counts as idle for its cluster while its own event lasts or
       while it is off and not being woken, and a cluster event whose four
       cores are all off needs its L2 in RUN (R20).
     - ``idle_mon``, top ``cluster_unstarted``, ``cluster_unstarted_pkg``,
       ``cluster_half_started``
   * - R14
     - The P-state table of PLL 1 rewritten while cluster 1 was off, raising
       the need of its running word to 0x61. A wake clocked L2 1 and core 4
       with rail 1 at 0x40, because the recorded need came from the old
       table.
     - high
     - A PLL at rest or being enabled records the need of the word it runs
       at, from the table of the cycle, and during an update its need only
       rises. Readiness, the rail floor and lowering read that need.
     - ``dvfs``, top ``dvfs_table_wake`` and the rail checker of every test
   * - R15
     - RET_VID of rail 1 written to 0x40 with the rail at 0x30, then an R
       entry of core 5. The core held its retained state with its segments
       off while the rail was still rising.
     - high
     - The rail's target is at least RET_VID from the retain step on, and
       the entry leaves N_RETAIN only once the rail's settled VID is at or
       above RET_VID.
     - ``dvfs``, ``domain_seq``, top ``ret_vid_commit`` and the retention
       voltage checker of every test
   * - R16
     - A wake in the cycle in which the retention acknowledge rises. The
       sequencer raised isolation in X_RRESTORE with the clock running, and
       an L2 raised it over a core that was switching on.
     - high
     - A wake before isolation withdraws the retention request with the
       clock off and isolation low, and X_RRESTORE is entered only with
       isolation already high.
     - ``domain_seq``, top ``ret_core_abort``, ``ret_l2_abort``,
       ``ret_abort_iso_core``, ``ret_abort_iso_l2``
   * - R17
     - An L2 lost its retained state while powered, in its exit with core 7
       switching on and in its entry with core 4's switches still closed.
       It dropped its switches at once under a powered core.
     - high
     - A lost L2 holds its isolation and switches until every core of its
       cluster is dark, and a core switching on under it is switched off
       first.
     - ``domain_seq``, ``dep``, top ``ret_lost_l2_exit``,
       ``ret_lost_l2_entry``
   * - R18
     - A storm of core idle events with infinite fallback waits. The
       datapath granted the estimate only in cycles free of break-even
       work, so PKG_ENERGY stood still for 20 windows, the leaking-tick
       count saturated and capping took no step.
     - high
     - A client that has waited 8 cycles goes ahead of new chains, so it is
       granted within 22 cycles. A row waiting for its grant is kept, flip
       deferral is bounded and the tick count cannot saturate.
     - ``breakeven``, ``power_est``, ``cap``, top ``est_be_storm``
   * - R19
     - The asynchronous clock group left the deadline bus into the always-on
       part and the Gray time base into its synchronizer untimed.
     - medium
     - Every crossing has its own maximum delay with clock latency left
       out, and hold is not checked between the clocks.
     - ``make synth`` and ``make pnr UNIT=pnc_rst_clk`` crossing reports
   * - R20
     - Mode always, DOM_ON and then DOM_OFF of L2 1 with cores 4 to 7 never
       started, and the same for L2 2 after its cores had idled and powered
       off. The cluster context had no new event, so the L2 got no decision
       and stayed in RUN, and the LLC, fabric and package never slept. An L2
       held by DOM_ON while its cores idled stayed up after its release.
     - high
     - A wake of the L2 ends its cluster event and holds off the next one,
       and with all four cores off an event begins while the L2 is in RUN
       and lasts through its power-down.
     - ``idle_mon``, top ``l2_alone_unstarted``, ``l2_alone_after_run``,
       ``l2_alone_early_release``, ``l2_alone_core_wake``,
       ``l2_hold_release``, ``l2_unwind_reidle``, ``l2_core_fault``
   * - R21
     - All 16 cores idle in one cycle with estimation and capping using the
       datapath and a BE_COMMIT accepted 32 cycles after the idle pins. The
       waiting commit blocked chain starts until the pipeline drained, and
       the last core decision came 97 cycles after the pins.
     - high
     - The active sets are held in two banks. A commit loads the bank that
       no chain in flight uses, and each chain keeps the bank it started on,
       so a commit never delays a start.
     - ``breakeven``, ``make formal`` (``datapath``), top
       ``lat_decision_commit``
   * - DR12
     - Moving-average mode, the four cores of cluster 0 between ``T_be_ret``
       and ``T_x`` enter R and the L2 above ``T_x`` switches off. The cores'
       promotion needs a powered parent, so they stay in R, the package
       never sleeps and the rail stays at its retention VID.
     - high
     - An L2 reaches OFF only when every core is OFF, cluster promotion raises
       each core's depth to at least the L2's, and promotion inside a
       cluster whose L2 is in R is one sequence run through the L2's flush
       hold.
     - ``domain_seq``, ``dep``, top ``ret_cluster_pkg`` (cluster in R
       promoted to OFF, package sleep and wake), ``ret_dr20_a``
   * - DR13
     - Core 5 in R past its commit point with a segment acknowledge stuck.
       The timed-out domain counted as off and its next wake ran the full
       restore of an older save.
     - high
     - A fault after an R commit keeps the depth and the retention request,
       the next exit runs the retention restore, and an acknowledge that
       falls unasked is a lost retention (RET_LOST, UNCORR interrupt, the
       domain and an L2's cores out of service until firmware retries).
     - ``domain_seq``, top ``ret_dr13`` (token checked by the domain model),
       ``ret_lost_ret``, ``ret_lost_iso``, ``ret_lost_xseg``
   * - DR14
     - L2 1's retention acknowledge stuck low. The timeout returned the L2
       to clock gated, and a core wake enabled its clock with its arrays
       possibly in retention.
     - medium
     - The timeout moves the domain to R_FAULT with quiesce held and the
       clock off. It runs again only after a complete rise and fall of the
       acknowledge or a firmware retry.
     - ``domain_seq``, top ``ret_dr14_late``, ``ret_dr14_stuck``,
       ``ret_dr14_l2``
   * - DR15
     - A wake in the commit cycle of an R entry. The literal reverse
       released reset and isolation before the restore.
     - medium
     - Once the retain step has completed, an abort runs the R exit order:
       restore with the reset held, then reset release, then isolation
       release.
     - ``domain_seq`` (every abort row), top ``ret_core_abort``,
       ``ret_l2_abort``
   * - DR16
     - An L2 whose fallback wait ended before a core's raised its retention
       request, and the core's wake from clock gate then waited for the L2's
       restore.
     - medium
     - An L2 starts its retain step only when every core of its cluster is
       past its commit point, and waits clock gated until then.
     - ``domain_seq``, ``dep``, top ``ret_dr16`` (wake within 6 cycles)
   * - DR17
     - P_cg 3 mW, P_ret 2 mW, P_off near 0, flush and restore 100 us. A
       time weight of 1 put ``T_x`` at 100 us against a true crossover of
       150 us, so a 120 us event went OFF at a higher energy than R.
     - medium
     - ``T_x`` of an L2 is ``X_FIXED + dirty x X_LINE`` in one datapath
       pass, with the time terms of the coefficients weighted by the powers
       as the retention chapter derives.
     - ``breakeven``, top ``ret_tx_sweep`` (timer-exact L2 events either
       side of ``T_x`` at four dirty counts), ``make quality``
   * - DR18
     - Cluster 0's L2 and cores in R, the L2's promotion wait ends, and a
       core powered up beneath an L2 whose clock was still gated.
     - high
     - The L2 powers up, restores and runs its clock in N_FLUSH before any
       core is promoted, and a promoted core's power-up waits for its L2 as
       a wake does.
     - ``domain_seq``, top ``ret_dr18`` (slow L2 segment, restore and PLL
       models, a bench check that no core powers up before its L2's clock)
   * - DR19
     - Core 0 in R with a promotion wait that ends while its L2 waits in its
       own entry. A wake raised for the L2 aborted its entry.
     - high
     - The core is only marked, stays in R and counts as in R for its L2.
       Promotion never raises a wake, and the L2 promotes its marked cores.
     - ``domain_seq``, top ``ret_dr19``
   * - DR20
     - Moving-average mode, R for cores only, core promotion disabled, the
       cluster's fallback ends with depth OFF. The L2 flushed and waited for
       cores that nothing promoted.
     - high
     - An L2 leaving its wait with depth OFF raises its waiting cores to OFF
       and promotes its cores in R before its flush, whatever their own
       promotion waits and disable bits.
     - ``domain_seq``, ``dep``, top ``ret_dr20_a``, ``ret_dr20_b``,
       ``ret_dr20_c``
   * - DR21
     - Cluster 0 in R, the L2 up with its cores quiesced, and core 1's save
       times out in its promotion. The L2 stayed clocked and outside every
       decision, and a wake of core 2 had no rule.
     - high
     - A wake aborts the L2 to running and every other core goes on under
       its own rules. A core that fails to reach OFF stops the sequence with
       the L2 clock gated.
     - ``domain_seq``, top ``ret_dr21_wake``, ``ret_dr21_save_to``
   * - DR22
     - A dirty L2 with ``T_be`` 900 us and ``T_be_ret`` 10 us stayed clock
       gated through a 300 us event after a change of N, because its
       fallback was scaled from ``T_be``.
     - medium
     - With R enabled for the kind the fallback wait is ``T_be_ret`` times
       the fallback factor.
     - ``breakeven``, ``predict``, top ``ret_fallback``
