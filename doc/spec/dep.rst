Domain tree and rush-current arbiter (pnc_dep)
==============================================

``pnc_dep`` applies the domain tree to the 27 sequencers and stages the
switch-on current of the die. It carries every wake up the tree to the
ancestors of the woken domain, tells each sequencer when its children allow
entry and isolation, passes each parent's power-good, clock and isolation
status down to its children, and routes cluster promotion from each L2 to its
four cores. It also carries the retention (R) status of chapter
Partial-state retention between the cores and their L2s. These functions
are combinational. The die-wide rush-current
arbiter (``pnc_rush_arb``) is the only part with state. It grants at most one
switch segment per cycle, round robin among the sequencers that request one,
while the cost of the segments still switching on stays within the firmware
budget.

The package sleep sequence is a unit of its own, ``pnc_pkg_seq``, placed
beside ``pnc_dep`` in ``pnc_top``. It is specified in section
`Package sleep sequence (pnc_pkg_seq)`_ at the end of this chapter.

Ports
-----

The ports are listed in the table below. Every input from outside the block
has passed the synchronizers of ``pnc_rst_clk``. Index ``d`` is a domain id, ``k`` a domain
kind (``kind_e``: core 0, L2 1, uncore 2, device 3) and ``s`` a segment.

================== ===== ================= ==========================================
Port               Dir   Width             Meaning
================== ===== ================= ==========================================
i_clk              in    1                 Control clock
i_rst_n            in    1                 Synchronized control reset, active low
i_rush_budget      in    COST_W            Rush budget in cost units
i_seg_cost         in    N_KIND x COST_W   Cost of one segment, by domain kind
i_sw_on            in    N_DOM             Firmware power-on request per domain
i_core_idle        in    N_CORE            Core in WFI (synchronized)
i_core_irq         in    N_CORE            Core interrupt (synchronized)
i_timer_fire       in    N_CORE            Wake timer pulse per core
i_dev_wake         in    N_DEV             Device wake (synchronized)
i_ext_wake         in    1                 External wake (synchronized)
i_off              in    N_DOM             Sequencer status: off or faulted
i_gated            in    N_DOM             Sequencer status: clock gated or off
i_pwr_good         in    N_DOM             Sequencer status: power good
i_clk_on           in    N_DOM             Sequencer status: clock enabled
i_iso              in    N_DOM             Isolation output of each domain
i_awake            in    N_DOM             Sequencer status: core awake
i_promote          in    N_DOM             L2 promotion pulse
i_down             in    N_DOM             Sequencer status: down (``o_down``)
i_ret              in    N_DOM             Sequencer status: retained (``o_ret``)
i_ret_busy         in    N_DOM             Sequencer status: busy with R
i_committed        in    N_DOM             Sequencer status: past the commit point
i_ret_fail         in    N_DOM             Sequencer status: R failure
i_deep             in    N_DOM             Sequencer status: depth of the entry, 1 = OFF
i_deep_hold        in    N_DOM             Sequencer status: L2 past its wait with
                                           depth OFF
i_flush_hold       in    N_DOM             Sequencer status: L2 holding at its flush
i_run              in    N_DOM             Sequencer status: state is RUN
i_lost             in    N_DOM             Sequencer status: state is R_LOST
i_seg_req          in    N_DOM             Request for the next segment
i_seg_en           in    N_DOM x N_SEG     Segment enable outputs
i_seg_ack          in    N_DOM x N_SEG     Segment acknowledges (synchronized)
o_wake             out   N_DOM             Wake of the domain or a descendant
o_entry_ok         out   N_DOM             Children allow entry
o_iso_ok           out   N_DOM             Every child is dark
o_parent_pg        out   N_DOM             Parent has power good
o_parent_clk       out   N_DOM             Parent clock is enabled
o_parent_iso_off   out   N_DOM             Parent isolation is released
o_core_promote     out   N_CORE            Promotion of the core by its L2
o_seg_grant        out   N_DOM             Segment grant, at most one bit set
o_ret_ok           out   N_DOM             Every child is committed
o_depth_off        out   N_DOM             Depth of the core raised to OFF
o_promote_deep     out   N_CORE            Depth of a cluster promotion
o_promote_now      out   N_DOM             Promotion of the core by its holding L2
o_parent_run       out   N_DOM             Parent is in RUN
o_parent_lost      out   N_DOM             Parent is in R_LOST (cores)
o_child_ret_fail   out   N_DOM             A child has an R failure
o_child_ret_busy   out   N_DOM             A child is busy with R
================== ===== ================= ==========================================

``i_deep`` is the depth bit that the sequencer registers at the start of an
entry (chapter Partial-state retention, section Entry). It is read for the
L2s only, in the cycle of their promotion pulse.

Domain tree
-----------

The tree is fixed by ``dom_parent()`` in ``pnc_pkg``. The children of each
domain are given in the table below, and every rule of this section is
stated over them.

============== ============= ======================================
Domain         Parent        Children
============== ============= ======================================
Core 0-15      L2 of cluster none
L2 0-3         LLC           Cores 4c to 4c+3 of cluster c
LLC            Fabric        L2 0-3
Fabric         none          LLC, GPU common, NPU, I/O
GPU common     Fabric        GPU slice 0, GPU slice 1
GPU slice 0-1  GPU common    none
NPU            Fabric        none
I/O            Fabric        none
============== ============= ======================================

Wake propagation
~~~~~~~~~~~~~~~~

``o_wake[d]`` is the own wake of domain ``d`` ORed with ``o_wake`` of each of
its children. A wake source therefore raises the wake of its own domain and of
every ancestor in the same cycle, through up to four levels (core, L2, LLC,
fabric). The own wake of each domain is given in the table below.

================ ==========================================================
Domain           Own wake
================ ==========================================================
Core i           ``i_core_irq[i] | i_timer_fire[i] | i_sw_on[i] |
                 (!i_core_idle[i] & i_awake[i])``, and ``i_ext_wake`` for
                 core 0 only
L2, LLC, fabric  ``i_sw_on[d]``
Device d         ``i_dev_wake[d - DEV_BASE] | i_sw_on[d]``
================ ==========================================================

The wake is not qualified by the state of the domain that receives it, with
one exception below. A running core that has left WFI holds the wake of its
L2, the LLC and the fabric high, which keeps them from starting an entry
beneath it. Each sequencer decides what a wake means in its current step.

The exception is lost retention. The own wake of a core is forced to 0 while
``i_lost`` of the core or of its L2 is high, and the own wake of an L2 while
its own ``i_lost`` is high. Such a wake is dropped, not kept, and it reaches
no ancestor, so a lost L2 and its cores stay out of service and nothing above
them is woken for them. ``i_lost`` of the other domains is not read. A wake
that is still present when ``i_lost`` falls passes from that cycle on.

Entry and isolation permission
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_entry_ok`` lets a sequencer start or continue its entry, and ``o_iso_ok``
lets it assert isolation.

A core is dark when ``i_down`` is high and every one of its used segment
enables ``i_seg_en`` and acknowledges ``i_seg_ack`` is low. Any other child is
dark when ``i_off`` is high and every one of its used enables and
acknowledges is low. A retained core therefore
counts as powered down for its L2, while a retained L2 is not off and keeps
the LLC, and through it the fabric, on. The values are given in the table
below. A domain without children gets 1 on both.

================ ================================== ==========================
Domain           ``o_entry_ok``                     ``o_iso_ok``
================ ================================== ==========================
L2 c             ``i_gated`` of all four cores      All four cores dark
LLC              All four L2s dark                  same as entry
Fabric           LLC, GPU common, NPU and I/O dark  same as entry
GPU common       Both GPU slices dark               same as entry
Every other      1                                  1
================ ================================== ==========================

An L2 therefore holds at its first entry step until all four of its cores are
clock gated or off. With R disabled ``i_down`` equals ``i_off``, and both
outputs are those of release 1.0.

Faulted children
~~~~~~~~~~~~~~~~

A switch-off that times out leaves the child in FAULT with its switch
acknowledges possibly still high. FAULT counts as off for ``i_off``, so the
acknowledges are checked as well. A lost child (R_LOST) also counts as off
while it may still hold its switches closed, which the enables show. A
parent never asserts isolation, and so never starts its switch-off, while a
child has a used segment enable or acknowledge high. An L2 in that case completes its flush and save and waits in N_ISO with
its clock running, and an LLC, fabric or GPU common does not start its entry.
The parent therefore stays powered until the child's switch reports off or
firmware recovers the child. The fault itself is logged by the child's
sequencer (TO_SWITCH). Firmware recovers the child by setting its DOM_ON bit,
which wakes the child and its ancestors and runs the child's full exit. The
parent's wait has no timeout of its own, and a wake of the parent ends it as
an abort.

Parent status and cluster promotion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each domain sees its parent's status on three outputs:
``o_parent_pg[d] = i_pwr_good[p]``, ``o_parent_clk[d] = i_clk_on[p]`` and
``o_parent_iso_off[d] = !i_iso[p]``, where ``p = dom_parent(d)``. The fabric
has no parent and gets 1 on all three. Cluster promotion is routed as
``o_core_promote[i] = i_promote[DOM_L2_0 + i / 4]``.

None of these adds a cycle. A child sees its parent's power good in the cycle
in which the parent's sequencer reports it, so a chain of four levels adds no
latency in ``pnc_dep`` at any handoff.

Retention status
~~~~~~~~~~~~~~~~

The retention outputs are given in the table below, with ``p = dom_parent(d)``
and the children of the domain table. The child rules are computed for every
domain and the parent rules for the cores, but only the sequencers of the
cores and L2s read them.

================== ================================== ==============================
Output             Domain d                           Value
================== ================================== ==============================
o_ret_ok           every domain                       ``i_committed`` of every child,
                                                      1 without children
o_child_ret_fail   every domain                       OR of ``i_ret_fail`` of the
                                                      children, 0 without children
o_child_ret_busy   every domain                       OR of ``i_ret_busy`` of the
                                                      children, 0 without children
o_depth_off        core                               ``i_deep_hold[p]``
o_promote_now      core                               ``i_flush_hold[p]``
o_promote_deep     core                               ``i_deep[p]``
o_depth_off        every other                        0
o_promote_now      every other                        0
o_parent_run       every domain but the fabric        ``i_run[p]``
o_parent_run       fabric                             1
o_parent_lost      core                               ``i_lost[p]``
o_parent_lost      every other                        0
================== ================================== ==============================

An L2's ``o_ret_ok`` is thus high when all four of its cores are past their
commit point, which is the condition of its retain step. ``o_promote_deep``
gives a core the depth of its L2 together with ``o_core_promote``: an L2 in the
R path of its entry gives 0, one in the OFF path 1. ``o_promote_now`` is the
promotion of every core of an L2 that holds at the start of its flush, and
``o_depth_off`` raises the depth of every core of an L2 that has left its wait
with depth OFF. ``o_parent_lost`` tells each core of a lost L2 to take
itself down. The L2 keeps its switches closed until all four cores are dark
(chapter Partial-state retention, section Faults). No retention output is a
wake, and no wake depends on a retention input other than ``i_lost``, so a
promotion never raises a wake.

Every retention output is combinational and follows its inputs in the same
cycle. Because the sequencers drive the retention status from their flops,
a status change that a sequencer registers at the end of cycle t reaches the
other sequencers in cycle t + 1, and their reaction is registered at the end
of that cycle.

With R disabled ``i_down`` equals ``i_off`` and the other retention inputs are
0. Every output of release 1.0 then has its release 1.0 value, and the
retention outputs are constant: ``o_ret_ok`` is 1 for the domains without
children and 0 elsewhere, ``o_parent_run`` is 1 for the fabric, and the
others, ``o_parent_lost`` included, are 0.

Rush-current arbiter
--------------------

A sequencer that wants to switch on its next segment holds ``i_seg_req``
high. The arbiter grants at most one segment per cycle over the whole die.
The grant is combinational in the cycle of the request, and the sequencer
registers the segment's enable at the end of that cycle, so the enable reads
high one cycle after the grant. A sequencer requests all of its segments one
grant at a time without waiting for acknowledges in between, and drops its
request in the cycle after its last grant. Switch-off is never requested and
never budgeted.

Cost and in-flight segments
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A segment of domain ``d`` costs ``i_seg_cost[dom_kind(d)]`` units (0 to 255),
and ``i_rush_budget`` is given in the same units. Only the first
``dom_segs(d)`` segments of a domain are used, and the arbiter ignores the
enables and acknowledges of the others. There are 72 used segments: 32 of
cores, 16 of L2s, 8 of the LLC and fabric and 16 of devices. A used segment
is in flight while ``i_seg_en`` is high and ``i_seg_ack`` is low. It leaves
flight when its acknowledge rises or when its enable falls, as after a
switch-on timeout, so a broken switch releases its cost.

Accounting
~~~~~~~~~~

The arbiter charges a segment's cost when it grants the segment and releases
a charged cost when it sees a segment of that kind leave flight. It keeps per
kind the number of charged segments and compares it with the number in
flight in the current cycle. Because every segment of one kind has the same
cost, no per-segment state is kept. Each kind's cost is held in a register so
that a segment is released at the cost it was charged at. The registers are
listed in the table below. All are reset by ``i_rst_n``.

=============== ============== ================ =====================================
Register        Width          Reset            Contents
=============== ============== ================ =====================================
charged[k]      6, 5, 4, 5     0                Charged segments of kind k
cost[k]         8              i_seg_cost[k]    Cost of a kind-k segment
inflight        8              0                Charged cost
headroom        9, signed      0                Budget minus charged cost, for the
                                                next cycle
grant_ptr       5              26               Domain granted last
release_ptr     2              3                Kind released last
=============== ============== ================ =====================================

In every cycle the following rules are applied, with every input taken in the
current cycle and every register at its current value:

1. The arbiter is idle when every ``charged[k]`` is 0.
2. Kind ``k`` fits when the arbiter is idle or when ``headroom`` (signed) is
   at least ``cost[k]``.
3. Domain ``d`` is eligible when ``i_seg_req[d]`` is high and its kind fits.
   The grant goes to the first eligible domain in the order
   ``grant_ptr + 1``, ``grant_ptr + 2`` and so on, modulo 27, so domain 0 is
   first after reset. No grant is made when no domain is eligible.
4. Kind ``k`` can release when ``charged[k]`` is greater than the number of
   used kind-k segments in flight in the current cycle. One kind releases per
   cycle, the first that can in the order
   ``release_ptr + 1``, ``release_ptr + 2`` and so on, modulo 4.
5. The base is ``inflight`` minus ``cost`` of the released kind, or
   ``inflight`` when no kind releases.
6. A grant of kind ``k`` is charged unless kind ``k`` can release and does
   not release in this cycle. An uncharged grant takes over one of the kind-k
   charges that wait for release, which was made at the same ``cost[k]``.

At the clock edge the registers take these values:

=============== =========================================================
Register        Next value
=============== =========================================================
inflight        base plus ``cost`` of the granted kind when the grant is
                charged (plus 0 otherwise)
headroom        ``i_rush_budget`` minus the next ``inflight``
charged[k]      ``charged[k]``, minus 1 if k releases, plus 1 if k is granted
                and the grant is charged
cost[k]         ``i_seg_cost[k]`` when ``charged[k]`` is 0 and kind k is not
                granted, otherwise unchanged
grant_ptr       granted domain, unchanged without a grant
release_ptr     released kind, unchanged without a release
=============== =========================================================

A grant made in cycle t is counted in ``charged`` from cycle t+1, the cycle in
which its enable first reads high and it is first counted in flight, so it is
never released before it has left flight. ``charged[k]`` minus the kind-k
segments in flight is the number of kind-k charges that wait for release.
A charge waits only after its segment has left flight, and a grant of kind k
takes over a waiting charge rather than add one (rule 6), so the waiting
charges never outnumber the used kind-k segments out of flight. Therefore
``charged[k]`` never exceeds the used segment count of its kind (32, 16, 8
and 16), in whatever cycles the enables fall and are granted again, as after
a switch-on timeout followed at once by a retry. This holds because a
sequencer requests only while one of its used segments has its enable low.
``inflight`` always equals the sum
over kinds of ``charged[k]`` times ``cost[k]``, so it is never below the cost
actually in flight, and a grant is made only when the charged cost plus the
new segment is within the budget. In the cycle after a grant, the cost in
flight (taken at ``cost[k]``) is therefore within the budget read in the cycle
before the grant, or the granted segment is the only one in flight.
``inflight`` never exceeds 255, because a grant either fits the budget or is
made from idle, and it is 0 whenever the arbiter is idle.

The release of a segment follows its leaving flight. A segment that leaves
flight in cycle a (acknowledge first reads high, or enable first reads low) is
released in a when its kind wins the release order. Its cost can fund a grant
in a+1, because the fit is taken from the registered ``headroom``. When
several segments leave flight together they are released one per cycle, and
the kinds take turns. A grant of kind k made while kind k can release but
loses the release order adds no charge, because it takes over one of the
waiting charges.

A budget below the cost of one segment cannot hang the die, because the idle
rule grants one segment whenever nothing is charged. Segments are then
switched on one at a time.

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

``i_rush_budget`` is read into ``headroom`` every cycle, so a new budget
applies to grants from the next cycle. Lowering it revokes nothing that is
already in flight. A new ``i_seg_cost[k]`` is taken into ``cost[k]`` at the
first clock edge at which no kind-k segment is charged and none is being
granted. Until then, kind-k segments are charged and released at the old
cost, so a cost write never unbalances the accounting. Under continuous
switch-on traffic of one kind the new cost waits for that traffic to pause.

Wake bound for simultaneous wakes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When many domains of one kind request together, the arbiter's loop latency
sets the pace. Let every requester start in cycle t0 from an idle arbiter,
with G segments in all of cost c, no other requester, and every synchronized
acknowledge rising D cycles after its enable first reads high. A grant in
cycle t can then fund a new grant in cycle t + L, with L = D + 2. At most
n = floor(B / c) segments fit the budget B, with n = 1 when c > B and no
limit when c = 0. Grant i (counting from 0) is then made in cycle

    t_i = t0 + i + floor(i / n) * max(0, L - n)

and the last grant in cycle t0 + (G - 1) + floor((G - 1) / n) * max(0, L - n).
At the top level D is the acknowledge delay of the switch model plus the two
cycles of the synchronizer. When all 16 cores wake at once with their L2s
running, G is 32. Examples with a switch model that acknowledges 4 cycles
after its enable (D = 6, L = 8) are given in the table below.

============================ ========== ==========================
Budget                       n          Last grant
============================ ========== ==========================
B >= 8c                      8 or more  t0 + 31
B = 4c                       4          t0 + 59
B = 2c                       2          t0 + 121
B < c                        1          t0 + 248
============================ ========== ==========================

The expression is exact under these conditions, and with acknowledge delays
of at most D it is an upper bound. Each core's switch-on ends once its last
segment's acknowledge is seen, D cycles after that segment's enable. The
steps of the exit after power good are those of ``pnc_domain_seq``.

The same expression with G = ``dom_segs(d)`` gives the switch-on of one
domain alone, from its first grant to its last. Its power good follows D + 1
cycles after its last grant. At the reset values (budget 16, 8 units for an
L2, LLC, fabric or device segment, 4 for a core segment) n is 2 for every
kind but the cores, so a four-segment domain is granted in t0, t0 + 1,
t0 + D + 2 and t0 + D + 3 and reports power good in t0 + 2D + 4. A budget of
at least 4c lets all four go back to back, with power good in t0 + D + 4.

In a chain from the fabric down to a core, each level starts to request in the
cycle in which its parent reports power good. When the parent's acknowledges
arrive in grant order, every segment of the parent but the last has been
released by then, so the child's first grant is made in that cycle whenever
the budget holds the parent's last segment and one of the child's (at the
reset values 16 >= 8 + 8), and one cycle later from idle otherwise. The chain
therefore costs the sum of its levels' switch-on times, and ``pnc_dep`` adds
no cycle between them.

Combinational paths
-------------------

Every output is a function of the inputs listed in the table below and of
the arbiter's registers. No output depends on another output.

===================== ==================================================
Output                Depends on
===================== ==================================================
o_wake                i_sw_on, i_core_irq, i_timer_fire, i_dev_wake,
                      i_ext_wake, i_core_idle, i_awake, i_lost
o_entry_ok            i_gated, i_off, i_down, i_seg_en, i_seg_ack
o_iso_ok              i_off, i_down, i_seg_en, i_seg_ack
o_parent_pg           i_pwr_good
o_parent_clk          i_clk_on
o_parent_iso_off      i_iso
o_core_promote        i_promote
o_seg_grant           i_seg_req, arbiter registers
o_ret_ok              i_committed
o_child_ret_fail      i_ret_fail
o_child_ret_busy      i_ret_busy
o_depth_off           i_deep_hold
o_promote_now         i_flush_hold
o_promote_deep        i_deep
o_parent_run          i_run
o_parent_lost         i_lost
===================== ==================================================

To avoid a combinational loop through ``pnc_domain_seq``, the sequencer must
drive ``i_off``, ``i_gated``, ``i_pwr_good``, ``i_clk_on``, ``i_awake`` and
every retention input from its flops only. ``i_seg_req`` and ``i_promote`` may also depend on the
sequencer's own ``i_parent_pg`` and ``i_entry_ok``, but never on ``i_wake`` or
``i_seg_grant``. The wake path is combinational into the sequencer for the
clock-gate wake, and nothing that the sequencer derives from ``i_wake``
combinationally returns to this unit.

Reset
-----

While ``i_rst_n`` is low every register holds its reset value. The other
outputs are combinational and follow their inputs. ``o_seg_grant`` follows
``i_seg_req``, which is low while the sequencers are in reset. After reset
the arbiter is idle, so its first grant is made without reference to the
budget.

Assertions
----------

The unit checks the following properties with concurrent assertions. They
are disabled while ``i_rst_n`` is low.

- At most one grant per cycle, and only to a domain that requests.
- A used segment's enable rises only in the cycle after a grant to its
  domain, and an unused segment's enable stays low.
- In the cycle after a grant, the cost of the segments in flight, taken at
  ``cost[k]``, is within the budget read in the cycle before the grant, or
  only one segment is in flight.
- No release exceeds the charged cost, and the charged cost never passes 255.
- No charged count exceeds the number of used segments of its kind.
- No domain has a segment enabled while its parent is off without power
  good.
- A parent's isolation rises only when every child was dark in the cycle
  before.
- No core has a segment enabled while its L2 is not at power good, and no
  core raises a segment enable unless its L2 was at power good and neither
  down (RET, OFF, FAULT) nor lost (R_LOST) in the cycle before.
- An L2's isolation rises only when all four of its cores were down in the
  cycle before.
- The isolation of the LLC or the fabric rises only when no L2 was retained
  in the cycle before.
- No wake is given to a lost core or L2, or to a core of a lost L2.

Package sleep sequence (pnc_pkg_seq)
------------------------------------

When every domain is off and firmware permits it, ``pnc_pkg_seq`` takes the
package into package sleep. It asks ``pnc_dvfs`` to disable the PLLs and move
every rail to its sleep VID, holds off the APB, finds the earliest armed wake
timer deadline and hands the package to the always-on part of
``pnc_rst_clk``, which drops the control clock request. When the always-on
part acknowledges the handoff, after a wake or after a refusal, the sequence
releases DVFS and the APB, counts the sleep and logs it. The domains then
wake through their own sequencers as their wake sources require. The unit
also merges every package-level event into event source EVT_SRC_PKG (27).

Throughout this section a cycle is a cycle of ``i_clk`` named by the value of
the registers during it, and every input is taken as seen in the cycle.

Ports
~~~~~

The ports are listed in the table below.

==================== ===== ================ ===============================================
Port                 Dir   Width            Meaning
==================== ===== ================ ===============================================
i_clk                in    1                Control clock
i_rst_n              in    1                Synchronized control reset, active low
i_en                 in    1                PKG_CTRL.EN
i_sw_on              in    N_DOM            DOM_ON bits
i_off                in    N_DOM            Sequencer status: off or faulted
i_faulted            in    N_DOM            Sequencer status: faulted (FAULT or X_HOLD)
i_wake_any           in    1                ``o_wake`` of the fabric, the OR of every wake
i_psel               in    1                APB select
i_now                in    TICK_W           Time base
i_now_valid          in    1                Time base valid
i_timer_arm          in    N_CORE           Wake timer arm bits
i_timer_deadline     in    N_CORE x TICK_W  Wake timer deadlines
o_dvfs_sleep         out   1                Package sleep request to ``pnc_dvfs``
i_pll_en             in    N_PLL            PLL enables (``o_pll_en``)
i_dvfs_ready         in    1                ``pnc_dvfs`` reports PLLs off, rails at sleep
o_apb_hold           out   1                Hold off new APB transfers
o_handoff_req        out   1                Handoff request to the always-on part
o_deadline           out   TICK_W           Earliest armed deadline
o_deadline_valid     out   1                Some timer is armed
o_cancel             out   1                Wake seen during the handoff
i_handoff_ack        in    1                Handoff acknowledge, synchronized
i_wake_pulse         in    1                Handoff ended (``o_pkg_wake``)
i_slept              in    1                The control clock stopped in the handoff
o_state              out   PKG_STATE_W      PKG_STATUS.STATE
o_residency          out   TICK_W           PKG_RESIDENCY
o_irq_sleep          out   1                Interrupt set pulse, IRQ_PKG_SLEEP
o_irq_wake           out   1                Interrupt set pulse, IRQ_PKG_WAKE
i_aon_reset          in    1                Always-on reset pulse from ``pnc_rst_clk``
i_dvfs_evt_valid     in    1                DVFS timeout event pending
i_dvfs_evt_code      in    EVT_CODE_W       DVFS event code
i_dvfs_evt_arg       in    EVT_ARG_W        DVFS event argument (rail or PLL)
o_dvfs_evt_ack       out   1                DVFS event taken
o_evt_valid          out   1                Event pending at source 27
o_evt_code           out   EVT_CODE_W       Its code
o_evt_arg            out   EVT_ARG_W        Its argument, 0 for the package's own events
i_evt_ack            in    1                The log has taken the event
==================== ===== ================ ===============================================

Every output comes from a flop, except ``o_evt_valid``, ``o_evt_code``,
``o_evt_arg`` and ``o_dvfs_evt_ack``, which are decoded from flops and the DVFS event inputs,
and ``o_irq_sleep`` and ``o_irq_wake``, which are decoded from flops.

States
~~~~~~

The sequence has the states below. ``o_state`` reads the encoding given, and
firmware reads it as PKG_STATUS.STATE. The columns give the outputs that are
high in each state.

===== ========= ========== ======== ======== ================================
Value State     dvfs_sleep apb_hold req      Step
===== ========= ========== ======== ======== ================================
0     RUN       0          0        0        Package running
1     PLL_OFF   1          0        0        PLLs being disabled
2     RAIL      1          0        0        Rails moving to their sleep VIDs
3     HOLD      1          1        0        APB held, transfers draining
4     SCAN      1          1        0        Earliest deadline search
5     HANDOFF   1          1        1        Handoff to the always-on part
6     RESUME    0          1        0        Counters and events updated
7     RELEASE   0          0        0        Waiting for the acknowledge to fall
===== ========= ========== ======== ======== ================================

``o_dvfs_sleep``, ``o_apb_hold`` and ``o_handoff_req`` are flops that change
with the state, so each is high exactly in the cycles of the states marked.
Values 8 to 15 are not used.

Entry condition
~~~~~~~~~~~~~~~

A domain is asleep when ``i_off`` is high and ``i_faulted`` is low, that is
its sequencer is in OFF. A faulted domain is not asleep, so a domain in FAULT
or X_HOLD blocks package sleep until firmware recovers it. The entry
condition E holds in a cycle when all of the following hold in it:

1. ``i_en`` is high;
2. ``i_now_valid`` is high;
3. every one of the 27 domains is asleep;
4. every ``i_sw_on`` bit is low, so a domain that firmware holds on blocks
   entry even before its sequencer has left OFF;
5. ``i_wake_any`` is low;
6. no package event is pending (``sleep_pend``, ``wake_pend``,
   ``refused_pend`` and ``aon_pend`` below are all clear).

In RUN a dwell counter counts the consecutive cycles in which E holds. It is
cleared in every cycle in which E does not hold and in every state other
than RUN. The sequence moves to PLL_OFF at the end of the 32nd consecutive
cycle of RUN in which E holds. The dwell lets a wake timer that is already
due fire first, because the timers are checked once every 16 cycles, and the
first cycle of RUN after a handoff is a cycle in which a timer due during the
sleep may not have fired yet.

Entry steps
~~~~~~~~~~~

The steps are given in the table below. Each row is checked in every cycle of
its state. The abort condition of a step is checked first, and when it holds
the sequence goes to RUN at the end of the cycle with ``refused_pend`` set.
Otherwise the progress condition is checked.

========= ====================================== ===============================================
State     Abort when                             Progress
========= ====================================== ===============================================
PLL_OFF   A1                                     Every ``i_pll_en`` low: to RAIL
RAIL      A1                                     ``i_dvfs_ready`` high: to HOLD
HOLD      A1 or ``i_psel``                       In the 4th cycle of HOLD: to SCAN
SCAN      A1, ``i_psel``, or timer k due         In the 16th cycle of SCAN: to HANDOFF
========= ====================================== ===============================================

A1 holds when any term of E but the sixth fails: ``i_en`` low,
``i_now_valid`` low, a domain not asleep, a DOM_ON bit set or ``i_wake_any``
high. An abort in any entry step therefore drops ``o_dvfs_sleep`` and
``o_apb_hold`` at the same clock edge, and ``pnc_dvfs`` returns the rails to
their targets and re-enables the PLLs by its normal rules.

HOLD lasts exactly 4 cycles. A transfer that the register file accepted in
the cycle before ``o_apb_hold`` rose completes within 3 cycles, so its
effect on the timer registers is visible before SCAN starts, and no later
write can reach the timers or PKG_CTRL before the handoff ends. An APB
select seen in HOLD or SCAN means that a transfer is in flight or waiting,
and the entry is refused, so the transfer completes at once without waiting
for a sleep.

Earliest deadline
~~~~~~~~~~~~~~~~~

SCAN lasts exactly 16 cycles and checks timer k in its cycle k (k = 0 to 15).
A timer k is due when ``i_timer_arm[k]`` is high and ``i_now - dl[k]``,
modulo 2^32 and taken as signed, is not negative. A due timer aborts the
entry. Otherwise, when the timer is armed, it becomes the best deadline when
no timer is held yet or when ``dl[k] - best``, modulo 2^32 and taken as
signed, is negative. Ties keep the lower index. Every deadline compared in
this way lies less than 2^31 ticks ahead of ``i_now``, so two deadlines
differ by less than 2^31 and the signed difference orders them across the
wrap of the time base. For example, with ``i_now`` at 0xFFFF_FF00 and
deadlines 0xFFFF_FFF0 and 0x0000_0100, the first is the earlier, because
0xFFFF_FFF0 - 0x0000_0100 = 0xFFFF_FEF0 is negative.

At the end of SCAN ``o_deadline`` holds the best deadline and
``o_deadline_valid`` is high when any timer was armed. Both are registers and
are stable from the first cycle of HANDOFF until the sequence leaves it.

Handoff
~~~~~~~

``o_handoff_req`` is high in HANDOFF and is the request of the four-phase
handoff of section Control clock request and package sleep of the reset and
clock chapter. HANDOFF cannot be aborted. In every cycle of HANDOFF in which
``i_wake_any`` is high or a domain is not asleep, the cancel flop is set,
and ``o_cancel`` is high from the next cycle until the end of the wake-pulse
cycle. The always-on part takes ``o_cancel`` as a wake source. A wake that
the control domain sees in the handoff cycle or after it therefore either
refuses the handoff or, when the always-on part has already accepted it,
wakes the package again as soon as the clock has stopped. The cancel flop
holds its value while the clock is stopped, so no wake is lost.

The sequence leaves HANDOFF at the end of the cycle in which ``i_wake_pulse``
is high. At that edge ``o_handoff_req``, ``o_cancel`` and ``o_dvfs_sleep``
fall, ``i_slept`` is registered as ``slept``, and the time elapsed since the
request is registered (section `Residency and entries`_).

Exit
~~~~

RESUME lasts one cycle. At its end ``o_apb_hold`` falls and the counters and
event flags are updated. RELEASE then waits for ``i_handoff_ack`` to be low
and moves to RUN at the end of the first cycle in which it is low.

The sequence itself wakes no domain. After the clock runs again the wake
sources reach the sequencers through the synchronizers of ``pnc_rst_clk``,
and a deadline fires its timer from the round-robin check. The woken domains
run their exits in tree order, fabric first, staged by the rush-current
arbiter, while ``pnc_dvfs`` raises each rail to the highest need of its
domains before it enables the PLLs, each of which relocks, and before any
domain is ready. A refused handoff, from the always-on part or from an abort
in the control domain, leaves the package in the same condition as a wake.

A thermal trip during the entry does not change the sequence. The trip lowers
the frequency ceilings, which reach only PLLs that are already disabled or
being disabled, and the entry goes on to the handoff or is aborted by a wake.
No step waits on the trip, so a trip never leaves the package half entered.
The ceilings in force when ``o_dvfs_sleep`` falls apply to the PLLs as they
are enabled again.

Residency and entries
~~~~~~~~~~~~~~~~~~~~~

A handoff slept when the control clock stopped in it, as reported by
``i_slept`` in the wake-pulse cycle. A handoff that the always-on part
accepted but in which the clock controller kept the clock running reports
``i_slept`` low, so it is counted and logged exactly as a refused handoff. A
handoff in which the clock stopped only after a wake had raised the clock
request again reports ``i_slept`` high and is a sleep (reset and clock
chapter, section Clock confirmation). At the end of the last SCAN
cycle the start register takes ``i_now``. At the end of the wake-pulse cycle
it takes ``i_now`` minus its value, modulo 2^32. At the end of RESUME, when
the handoff slept, ``o_residency`` is increased by that difference, modulo
2^32. PKG_STATUS.ENTRIES is counted by the register file, which adds one for
every IRQ_PKG_SLEEP set pulse, so it also counts exactly the handoffs that
slept, at the end of RESUME. Residency therefore counts
the ticks from the cycle before the request rose to the wake pulse of every
handoff that slept. The time base keeps counting in the always-on part while
the clock is stopped and ``i_now`` catches up within 3 cycles of the restart,
which is before the acknowledge is seen. A refused handoff changes neither
counter. The residency of a sleep includes the ticks of the handoff
before the clock stopped, and those after it restarted. Both are cleared by the control reset only.

Events and interrupts
~~~~~~~~~~~~~~~~~~~~~

The unit keeps four event flags. At the end of RESUME ``sleep_pend`` and
``wake_pend`` are set when the handoff slept, and ``refused_pend`` when it did
not. An abort of an entry step sets ``refused_pend``. ``i_aon_reset`` sets
``aon_pend``. ``o_irq_sleep`` and ``o_irq_wake`` are high together for the one
cycle of RESUME when the handoff slept.

Source 27 offers one event at a time, the first in the order below that is
pending. The log takes it in a cycle with ``i_evt_ack`` high, and its flag
clears at the end of that cycle. A flag that is set and taken in the same
cycle stays set.

===== ============ ==================================
Order Code         Pending while
===== ============ ==================================
1     AON_RESET    ``aon_pend``
2     PKG_SLEEP    ``sleep_pend``
3     PKG_WAKE     ``wake_pend``
4     PKG_REFUSED  ``refused_pend``
5     DVFS code    ``i_dvfs_evt_valid``
===== ============ ==================================

``o_dvfs_evt_ack`` is ``i_evt_ack`` in a cycle in which the DVFS event is the
one offered. ``pnc_dvfs`` holds its event until it is taken, so a DVFS event
waits behind at most four package events. Because entry waits until the
three package flags are clear, a sleep is always logged as PKG_SLEEP followed
by PKG_WAKE, and no package event is merged with a later one of the same
code. Two always-on resets that ``pnc_rst_clk`` reports as one pulse give one
AON_RESET.

APB hold
~~~~~~~~

``o_apb_hold`` drives ``i_apb_hold`` of ``pnc_regs``. It is high from the
first cycle of HOLD through RESUME, so PREADY is low from 20 cycles before
the request rises until after the acknowledge is seen, and the control clock
stops only inside that interval. A transfer that starts at any cycle around
the clock stop waits with PREADY low and completes once the hold has fallen,
after the counters and the state have been updated. A transfer already in
flight when HOLD starts refuses the entry.

Resets
~~~~~~

The control reset returns the sequence to RUN and clears every register,
including the counters and the event flags, so ``o_handoff_req`` is low in
the first cycle after it. A control reset during the sleep itself is handled
by the always-on part, which raises the clock request and holds the control
reset until the clock runs. An always-on reset during a handoff makes the
always-on part refuse or end it without a slept report, so it is counted as
refused, and the time base restarts. ``i_now_valid`` stays low until the
restart has been crossed, which blocks the next entry.

Latency
~~~~~~~

Let P be the first cycle of PLL_OFF, so the entry condition held in cycles
P - 32 to P - 1. With every PLL already disabled and every rail already at
its sleep VID, RAIL is cycles P + 1 and P + 2 (``i_dvfs_ready`` is first
high in P + 2), HOLD is P + 3 to P + 6, SCAN is P + 7 to P + 22, and the
request is high from P + 23. Otherwise PLL_OFF
waits for the DVFS engines to finish their running steps and disable the
PLLs, and RAIL waits for one regulator handshake per rail. From the wake
pulse, ``o_dvfs_sleep`` is low in the next cycle and ``o_apb_hold`` two cycles
later.

Assertions
~~~~~~~~~~

The unit checks these properties with concurrent assertions, disabled while
``i_rst_n`` is low:

- ``o_handoff_req`` rises only at the end of SCAN with ``o_apb_hold`` and
  ``o_dvfs_sleep`` high, and falls only in the wake-pulse cycle.
- ``o_deadline`` and ``o_deadline_valid`` are stable while the request is
  high.
- ``o_apb_hold`` is high whenever the request is high.
- ``o_cancel`` is high only in HANDOFF.
- A pending package event stays offered until it is taken, unless an
  always-on reset event arrives ahead of it, and PKG_WAKE is never pending
  without PKG_SLEEP having been set with it.
- The entry starts only when every domain is asleep.
