Formal proofs
=============

The units whose faults simulation finds least easily are proved with
SymbiYosys: the rush-current arbiter, the shared datapath with its issue
order, the event log FIFO, the domain tree, the domain sequencer, the rail
engine and the package sleep handoff across both clocks. Each proof is a harness in
``formal/<name>/`` that instantiates the unit, drives its inputs freely
within the assumptions given below, and holds the properties as immediate
assertions. Every property is taken from the chapter that specifies the unit.
The same properties are also written as concurrent assertions at the end of
the unit's RTL, so they run in Verilator under the unit and top-level tests.

A proof is unbounded unless its table says otherwise. An unbounded proof is
either a k-induction (``smtbmc``, depth k) or a property-directed
reachability run (``abc pdr``). A bounded proof holds for every input
sequence of the stated number of cycles from reset and says nothing about
later cycles.

Running the proofs
------------------

``make formal`` runs ``scripts/formal.sh``, which runs every
``formal/*/*.sby`` in parallel, up to one proof per core (``FORMAL_JOBS``),
each under a time limit of 1,800 s (``FORMAL_TIMEOUT``). It prints one line
per proof with its name, the sby status and its run time, and then
``formal: N passed, N failed``. Only a PASS counts. A failed property, an
undecided induction, an elaboration error, a missing status or a time-out
fails the proof, and any failed proof fails the target. Run directories and
logs are placed in ``build/formal/``. sby is started in the folder of each
proof, so the ``[files]`` paths of a proof are given from that folder.

The proofs are summarized in the table below.

=================== ================== =========================== ===============================
Proof               Unit               Size                        Method
=================== ================== =========================== ===============================
regs_log            ``pnc_regs_log``   3 sources, 4 entries        Unbounded, abc pdr
dep                 ``pnc_dep``        27 domains                  Unbounded, abc pdr
rush_arb_wait       ``pnc_rush_arb``   27 domains                  Unbounded, k-induction depth 1
rush_arb_budget     ``pnc_rush_arb``   2 domains, 2 kinds          Unbounded, k-induction depth 4
datapath            ``pnc_breakeven``  20 contexts, 2 clients      Unbounded, k-induction depth 6
domain_seq_l2       ``pnc_domain_seq`` Cluster 0 L2, 4 segments    Bounded, abc bmc3 depth 60
domain_seq_core     ``pnc_domain_seq`` Core 0, 2 segments          Unbounded, abc pdr
dvfs_rail_soc       ``pnc_dvfs_rail``  2 PLLs and the I/O domain   Unbounded, k-induction depth 6
dvfs_rail_cluster   ``pnc_dvfs_rail``  1 PLL                       Unbounded, k-induction depth 6
dvfs_rail_ack_race  ``pnc_dvfs_rail``  1 PLL, domains off          Unbounded, k-induction depth 8
pkg_seq_entry       ``pnc_pkg_seq``,   Both clocks, 32-bit time    Unbounded, abc pdr
                    ``pnc_aon``        base
pkg_seq_stop        ``pnc_pkg_seq``,   Both clocks, 32-bit time    Unbounded, abc pdr
                    ``pnc_aon``        base
pkg_seq_wake        ``pnc_pkg_seq``,   Both clocks, 32-bit time    Unbounded, abc pdr
                    ``pnc_aon``        base
aon_wake            ``pnc_aon``        Control inputs free         Unbounded, abc pdr
cap_therm           ``pnc_cap_therm``  6 rails, 16-bit interval    Unbounded, abc pdr
=================== ================== =========================== ===============================

Every harness starts in reset. Unless stated otherwise, every input is free
in every cycle, and so is the reset after the first cycle.

A run of ``make formal`` in the CI run of this tree, on the loaded 8-core
machine, passed all 15 proofs (``cap_therm`` included) in 274 s of wall time, about
the time of ``datapath``, which ran beside the others.
The per-proof results in the table below are from an earlier run of the 14
proofs before the code-review fixes, with ``FORMAL_JOBS=4`` at a load average
of about 15, which took 58 s of wall time and 102 s of processor time. The times include the sby start-up and grow several-fold with
the load of the machine. An earlier run, with the budget proof still bounded,
took 890 s at a load average of 24 to 41, with 592 s for ``datapath``.

=================== ========================== ========== ==========
Proof               Method                     Result     Wall time
=================== ========================== ========== ==========
pkg_seq_entry       abc pdr                    PASS       5 s
dep                 abc pdr                    PASS       10 s
rush_arb_budget     k-induction, depth 4       PASS       17 s
domain_seq_core     abc pdr                    PASS       6 s
dvfs_rail_soc       k-induction, depth 6       PASS       23 s
domain_seq_l2       abc pdr                    PASS       7 s
aon_wake            abc pdr                    PASS       2 s
dvfs_rail_ack_race  k-induction, depth 8       PASS       5 s
dvfs_rail_cluster   k-induction, depth 6       PASS       6 s
pkg_seq_wake        k-induction, depth 4       PASS       2 s
pkg_seq_stop        k-induction, depth 4       PASS       3 s
rush_arb_wait       k-induction, depth 1       PASS       21 s
regs_log            abc pdr                    PASS       24 s
datapath            k-induction, depth 6       PASS       58 s
=================== ========================== ========== ==========

In that run ``pkg_seq_stop`` and ``pkg_seq_wake`` still ran by k-induction.
They now run by ``abc pdr`` (domain sequencer proofs, section Package sleep
handoff proofs), and the full ``make formal`` has not been run again since.

Event log
---------

The harness instantiates ``pnc_regs_log`` with 3 sources, a depth of 4
entries and a 2-bit time field. A full log, a wrap of both pointers and a
round-robin wrap all occur at this size. A LOG_DATA read and a LOG_CTRL write
are never accepted in one cycle, because the register file accepts one
transfer per cycle. The harness keeps a
reference log built from section Event log of the register file chapter: a
queue of entries, the count, DROPS and the source taken last. The properties
are given in the table below and hold in every cycle out of reset.

================= ===============================================================
Property          Statement
================= ===============================================================
p_ack_order       The acknowledge goes to the first valid source after the one
                  taken last, and to none when no source is valid
p_count           COUNT equals the reference count
p_drops           DROPS equals the reference count of dropped events, saturated
                  at 255 and cleared by CLEAR
p_read_valid      An entry is returned exactly in the cycle after a read of a
                  non-empty log
p_read_entry      The entry returned is the oldest stored entry, so no entry is
                  lost, duplicated or reordered
p_first           IRQ_LOG is set exactly when an event is stored in an empty log
                  or in the cycle of a clear
p_dropped         IRQ_LOG_OVF is set exactly when an event is taken while the log
                  holds its depth at the start of the cycle without a clear
p_timeout         IRQ_TIMEOUT is set exactly when the event taken has code 4 to 11
================= ===============================================================

Domain tree
-----------

The harness instantiates ``pnc_dep`` at its full size, because the tree is
fixed by the domain table. Each of the 27 sequencers is replaced by an
abstract one that follows only the power rules of the sequencer chapter:

- a domain in OFF starts its exit only on ``o_wake`` and while
  ``o_parent_pg`` is high;
- a running domain raises isolation only when ``o_iso_ok`` is high and its
  wake is low;
- a domain with isolation raised aborts on its wake, otherwise it is either
  switched off or faults with any set of its acknowledges stuck high, which
  can then only fall;
- a faulted domain restarts its exit on a wake while its parent has power
  good;
- a core or an L2 with isolation raised may instead retain, an L2 only while
  ``o_ret_ok`` is high, and a retained domain restarts its exit on a wake
  while its parent has power good;
- a core or an L2 that is retained, in RET or in its exit before power good,
  may lose its state. Its acknowledges can then only fall, it takes no wake,
  and a retry takes it to OFF once they are all low.

Power good is high while the domain is running or isolating, ``i_off`` is
high when the domain is off, faulted or lost, ``i_down`` also in RET,
``i_committed`` equals ``i_down``, and ``i_ret`` is high from RET until the
exit reaches power good. The segment enables are free, as every sequencer
status that the rules above do not drive, and every wake source. The harness
does not let a domain lose its state while it has power good, as it can in
X_CLK and X_RRESTORE, so the wait of a lost L2 for its cores is checked by the
sequencer proofs and the unit testbench instead. The properties are given in
the table below.

================= ===============================================================
Property          Statement
================= ===============================================================
p_parent_powered  A domain that is powered, that is not down or with a used
                  acknowledge high, has a parent with power good
p_core_parent_up  A core with a segment on or switching on has an L2 with power
                  good that is neither down nor lost
p_l2_iso_down     An L2 that is isolated or powered down has all four cores
                  down
p_no_iso_over_ret The LLC and the fabric are isolated or powered down only
                  while no L2 is retained
p_core_lost_wake  A lost core, and a core of a lost L2, have no wake
p_l2_lost_wake    A lost L2 has no wake
p_wake_tree       ``o_wake`` of a domain is the OR of the own wakes of the domain
                  and all its descendants, so a wake reaches every ancestor in
                  the same cycle
p_iso_ok          ``o_iso_ok`` is high exactly when every child is dark: a core
                  down, any other child off, with all its used enables and
                  acknowledges low
p_entry_ok        ``o_entry_ok`` of an L2 is high exactly when its four cores are
                  gated, and of every other domain it equals ``o_iso_ok``
p_parent_status   ``o_parent_pg``, ``o_parent_clk`` and ``o_parent_iso_off``
                  follow the parent, and are 1 for the fabric
p_promote         ``o_core_promote`` of a core follows the promotion of its L2
p_ret_status      The retention outputs follow the table of section Retention
                  status of the domain tree chapter, ``o_parent_lost``
                  included
================= ===============================================================

The own wake of each domain is computed in the harness from the table of
section Wake propagation, with the lost wakes dropped, and the descendants
from ``dom_parent()``. p_ret_status stands for p_ret_ok, p_child_ret_fail,
p_child_ret_busy, p_parent_run, p_root_run, p_depth_off, p_promote_now,
p_promote_deep, p_parent_lost and p_depth_off_zero in the harness.

Rush-current arbiter
--------------------

Both arbiter proofs replace the sequencers and switches with a model of the
rules of section Rush-current arbiter. A grant raises the lowest used
segment enable of the domain that is low, at the next clock edge. Any enable
can fall in any cycle, as at the commit or after a switch-on timeout. An
acknowledge rises only while its enable is high and falls only while it is
low. A domain requests only while it has a used segment off whose
acknowledge reads low. The budget and the four segment costs are free in
every cycle, and the reset is not asserted again after the first cycle.

The waiting-time proof runs all 27 domains. A domain is eligible when it
requests and its kind fits, as defined by rules 2 and 3 of section
Accounting. Because every grant moves the pointer to a domain strictly
between the old pointer and a waiting domain, a domain that stays eligible is
granted within 27 cycles. Two lemmas make the induction close: the grant
pointer is below 27, and a domain that has waited w cycles has at most
26 - w domains between the pointer and itself.

The budget proof runs core 0 and GPU common, so two kinds with two segments
each, and the other domains never request. Because any enable can fall in
any cycle and be granted again in the same cycle, the proof covers a
switch-on timeout followed at once by a retry, and faster toggling than any
sequencer produces. The k-induction closes at depth 4 with the lemmas below,
of which ``p_charged_*`` bounds each charged count by the segments that can
carry a charge. The properties of both proofs are given in the table below.

================= ===============================================================
Property          Statement
================= ===============================================================
p_one_grant       At most one grant per cycle (both proofs)
p_grant_requested A grant goes only to a requesting domain (both proofs)
p_idle_progress   With nothing charged and a request present, a grant is made, so
                  a budget below one segment cost cannot hang the die (both
                  proofs)
p_wait_bound      A domain that is eligible for 27 consecutive cycles is granted
                  in one of them (waiting time)
p_within_budget   In the cycle after a grant, the cost in flight at the charged
                  kind costs is within the budget of the cycle before the grant,
                  or one segment is in flight (budget)
l_inflight_sum    ``inflight`` equals the sum over kinds of ``charged[k]`` times
                  ``cost[k]`` (budget)
l_charged_*       ``charged[k]`` is at least the number of kind-k segments in
                  flight (budget)
p_charged_*       ``charged[k]`` is at most the number of used kind-k segments of
                  the domains in the proof (budget)
l_headroom        ``headroom`` equals the budget of the last cycle minus
                  ``inflight`` (budget)
================= ===============================================================

The concurrent assertion ``a_charged_max`` (``charged[k]`` never above the
segment count of its kind) is the full-size form of ``p_charged_*`` and runs
in simulation. The proof holds it at the size above only.

Shared datapath
---------------

The harness instantiates ``pnc_breakeven`` with its datapath at full size:
20 contexts and two clients. Requests, their R enables, contexts, client
requests and operations, commits, coefficients and dirty counts are free.
The harness observes the datapath issue and result ports and keeps the
pending and in-flight bits and the R enables of section Scheduling of the
break-even chapter. A chain starts when a core context issues its pass T, or
a cluster context its pass TX, or its pass F without R. The properties are
given in the table below. Result values are not part of the proof, because
the multiplier is too large for the solvers. The concurrent assertion
``a_result`` checks them against the definition in simulation.

=================== ===============================================================
Property            Statement
=================== ===============================================================
p_result_follows    Every issue gives exactly one datapath result five cycles later
p_result_tag        A result carries the tag of its issue, so results leave in
                    issue order
p_no_early_result   No result leaves within five cycles of reset
p_gnt_one           At most one client grant per cycle
p_gnt_requested     A grant goes only to a requesting client
p_gnt_issue         A grant issues that client's operation in the same cycle
p_client_result     A client's result strobe is high exactly five cycles after its
                    grant, so every grant returns one result, to that client, in
                    grant order
p_chain_next        A pass result of a chain that is not finished issues the next
                    pass of the same chain, with the same R enable, in the same
                    cycle
p_start_eligible    A chain starts only for a context that is pending and not in
                    flight
p_start_ret         A chain starts with the R enable kept for its context
p_start_bank        A chain starts on the current bank
p_start_taken       When no chain goes on, no client is urgent and a context is
                    eligible, a chain starts, whether or not a commit is waiting
p_cluster_first     A core chain does not start while a cluster context is eligible
p_gnt_priority      A client is granted only when no chain goes on, no chain starts
                    and no context is eligible, unless a client is urgent
p_committed         The commit pulse follows every load but the one after reset,
                    and a load takes place in the first cycle in which a commit
                    waits and no chain in flight runs on the other bank
p_urgent_first      No chain starts while a client is urgent, which is when its
                    request was held without a grant in each of the 8 cycles
                    before
p_urgent_gnt        While a client is urgent and no chain goes on, an urgent
                    client is granted
p_res_in_flight     A break-even result is for a context in flight
p_bank_in_use       The bank being loaded is never the bank of a chain pass in
                    any pipeline stage
p_chain_time        A core chain delivers its result 10 cycles, a cluster chain
                    25 cycles and a cluster chain with R 30 cycles after its
                    start, and in no other cycle
p_chain_bound       No chain stays in flight longer than that
p_set_loaded        Every chain pass reads a bank that has been loaded
p_tx_operands       A pass TX takes the live dirty count of its start cycle,
                    ``x_line``, shift 16 and ``x_fixed`` of the L2 set of its
                    chain's bank
p_core_operands     A core pass T takes ``e_fixed``, ``recip`` and ``t_restore``
                    of the core set of its chain's bank
p_cluster_operands  The passes F, G, E and T of a cluster chain take their
                    coefficients from the L2 set of the chain's bank
p_dirty_sample      The passes E, and F after TX, take the dirty count sampled
                    at the start of their chain
p_fb_ret            A pass FB with R takes ``t_be_ret`` of its kind from its
                    chain's bank
p_res_tbe_ret       A result carries ``t_be_ret`` of its kind from its chain's bank
p_res_core_tx       A core result carries ``x_fixed`` of its chain's bank
p_core_tx           ``o_core_tx`` is ``x_fixed`` of the current core set
p_res_tx            A cluster result carries the saturated TX result of its own
                    chain with R, and 65535 without R
=================== ===============================================================

The induction uses lemmas over the unit's own pending and in-flight
registers and its pipeline stages: both bit vectors equal the reference, each
valid pipeline stage that holds a chain pass belongs to a context in flight
with a pass of its kind, no context has two passes in the pipeline, and a
chain in flight holds the pipeline stage, pass and R enable given by its age.
The wait counter of each client equals the reference count of its held
cycles, up to 8. The harness keeps its own copy of both banks, loaded by the
commit rule of the break-even chapter, and lemmas tie the unit's banks, its
current bank and the bank of each chain in flight to that copy. Two more
lemmas keep a cluster chain's dirty sample in its
register until its pass E issues and its T_x from its TX result on.

The grant bound of 22 cycles (break-even chapter, section Client share)
follows from p_urgent_first, p_urgent_gnt and p_chain_time, but it is not a
property of the proof. The assertion ``a_client_bound`` checks it in
simulation. The proof with the two coefficient banks passed by k-induction
at depth 6 in about 3.7 minutes of wall time, in one run of this proof alone
on the shared 8-core machine.

Thermal ceilings
----------------

The harness instantiates ``pnc_cap_therm`` at its full size with every input
free, the rail temperatures, the valid and lost bits, the thresholds, the
interval and FAILSAFE included. It keeps a reference of section Thermal
limits of the capping chapter: the interval counter, the sticky trip, one
ceiling P-state per rail stepped by the five rules in their order, and for
each rail its lost bit of the last cycle and the ceiling of the first cycle
of its loss. The
properties are given in the table below and hold in every cycle out of reset.

================= ===============================================================
Property          Statement
================= ===============================================================
p_pstate          Every rail's ceiling P-state equals the reference, so a lost
                  rail is at the lower of FAILSAFE and the ceiling it held when
                  it became lost from the next cycle unless a trip holds it at
                  0, and it steps on from there once it is no longer lost
p_trip            The trip flop equals the reference sticky trip
p_limit_cause     A THERM_LIMIT cause is raised exactly when rule 3 or 4 changes
                  some rail
p_limit_rail      The rail of a THERM_LIMIT cause is the lowest rail changed
p_limit_not_lost  The rail named by a THERM_LIMIT cause is not lost
================= ===============================================================

Mutant equivalence
------------------

Mutant M04 of the mutant table sets the reset value of ``now_high_r`` in
``pnc_idle_mon`` to all ones. It cannot be proved by matching signals in eqy,
because the epoch counts ``epoch_r`` of design and mutant differ until each
context enters. It is proved instead by a miter, which ``make mutants`` runs
again for the row and ``make formal`` does not run.
``scripts/mutant_equiv.sh --miter M04`` writes the mutant copy from the
table row with ``scripts/mutants.py``, renames its module
``pnc_idle_mon_mutant``, and proves the harness in ``formal/idle_mon_equiv/``,
which instantiates the unit and the copy side by side on the same inputs.

Both copies power up in one common state, which is otherwise free except
that the contexts of stages 1 and 2 are in range, and the reset is asserted
in the first cycle and free afterwards. The range is needed because the
proof reads an array out of range as a free value that differs between the
copies, where a netlist gives both copies the same value. Every other input
is free in every cycle. The ring files of both copies are cut points, so
their read data is free, and it is assumed equal in both copies. This holds
because both files power up alike, their inputs are asserted equal in every
cycle, and the read data is registered, so it depends on earlier inputs
only. The unpacked arrays of the unit are read as separate flops. The
properties and the helper invariants that make them inductive are given in
the table below, and all are proved together.

================= ===============================================================
Property          Statement
================= ===============================================================
p_outputs         Every output is equal in both copies in every cycle after the
                  first
p_ring_inputs     The inputs of the two ring files are equal in every cycle
l_same_*          Every flop other than ``now_high_r``, the epoch counts and the
                  ring files is equal in both copies
l_s*_range        The contexts of stages 1 and 2 are below 20
l_exit_valid      Stage 1 holds an exit only as a valid event
l_now_*           ``now_high_r`` differs only in a state with no idle context, no
                  pending entry or exit and stage 1 empty, which is the state
                  after a reset
l_epoch_*         A context whose epoch counts differ has, while idle, its entry
                  pending or in stage 1, has no pending exit unless its entry is
                  in stage 1, and has no exit in stage 1
================= ===============================================================

The induction runs in bitwuzla, because yices had not finished the induction
step after five minutes. One run on the shared machine at a load average of
about 25 passed in 167 s of wall time and 58 s of processor time, including
the Yosys start-up. The proof must fail for a mutant that is not equivalent.
For the killed row M15 (storm demotion compared with ``>`` instead of
``>=``), a bounded search of the same harness over 8 steps with the helper
invariants left out (``MITER_MODE=bmc MITER_DEPTH=8 MITER_LEMMAS=0``) finds
outputs that differ at step 5. The proof of M15 itself ends undecided
(sby UNKNOWN, so not proved): its base case of 2 steps is too short to reach
a demotion, and its induction fails on ``l_same_state``.

Assertions in simulation
------------------------

The concurrent assertions below were added to the RTL for these properties.
They are checked in Verilator, and Icarus builds the units without them.

================= ================== ==========================================
Unit              Assertion          Property
================= ================== ==========================================
pnc_regs_log      a_ack_order        Round-robin acknowledge order
pnc_regs_log      a_count_ref        COUNT against a reference queue
pnc_regs_log      a_drop_full        An event is dropped exactly when the log
                                     is full without a clear
pnc_regs_log      a_drops_count      DROPS counts every dropped event
pnc_regs_log      a_read_valid       A read of a non-empty log returns an entry
pnc_regs_log      a_read_order       The entry returned is the oldest stored
pnc_datapath      a_result           Result equals the saturated
                                     ``((a * b) >> shift) + c`` of its issue
pnc_breakeven     a_urgent_first     No chain starts while a client is urgent
pnc_breakeven     a_client_bound     A held client request is granted within
                                     22 cycles
pnc_rush_arb      a_inflight_sum     Charged cost equals the charged counts
                                     times the kind costs
pnc_rush_arb      a_headroom         Headroom follows the budget
pnc_rush_arb      a_idle_grant       An idle arbiter grants a request
pnc_rush_arb      a_charged_flight   Charged count covers the segments in
                                     flight
pnc_rush_arb      a_charged_max      No charged count exceeds the segment
                                     count of its kind
pnc_rush_arb      a_wait_bound       An eligible domain is granted within 27
                                     cycles
pnc_dep           a_own_wake         An own wake raises the domain's wake
pnc_dep           a_wake_parent      A wake raises the parent's wake
pnc_dep           a_parent_status    Parent status follows the parent
pnc_dep           a_iso_ok_dark      Isolation is allowed only with every child
                                     dark
pnc_dep           a_core_parent_up   No core segment on under an L2 that is not
                                     at power good
pnc_dep           a_core_rise_up     No core segment switched on under an L2
                                     that is not at power good, is down or is
                                     lost
pnc_dep           a_l2_iso_down      An L2's isolation rises only with its four
                                     cores down
pnc_dep           a_llc_iso_ret      The LLC's isolation rises only with no L2
                                     retained
pnc_dep           a_fabric_iso_ret   The fabric's isolation rises only with no
                                     L2 retained
pnc_dep           a_core_lost_wake   No wake to a lost core or a core of a lost
                                     L2
pnc_dep           a_l2_lost_wake     No wake to a lost L2
pnc_cap_therm     a_failsafe         A lost rail without a trip is at the
                                     lower of FAILSAFE and its held P-state in
                                     the next cycle
pnc_cap_therm     a_held             The held P-state equals the ceiling after
                                     a cycle in which the rail is not lost
pnc_cap_therm     a_held_stable      The held P-state is stable while the rail
                                     is lost
pnc_cap_therm     a_step_size        A rail that is not lost moves by at most
                                     one P-state per cycle
================= ================== ==========================================

.. include:: formal_seq.rst
