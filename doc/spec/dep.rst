Domain tree and rush-current arbiter (pnc_dep)
==============================================

``pnc_dep`` applies the domain tree to the 27 sequencers and stages the
switch-on current of the die. It carries every wake up the tree to the
ancestors of the woken domain, tells each sequencer when its children allow
entry and isolation, passes each parent's power-good, clock and isolation
status down to its children, and routes cluster promotion from each L2 to its
four cores. These functions are combinational. The die-wide rush-current
arbiter (``pnc_rush_arb``) is the only part with state. It grants at most one
switch segment per cycle, round robin among the sequencers that request one,
while the cost of the segments still switching on stays within the firmware
budget.

Package sleep sequencing belongs to this unit and will be added together
with ``pnc_dvfs``. It is not built, and no port below carries anything for
it.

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
i_seg_req          in    N_DOM             Request for the next segment
i_seg_en           in    N_DOM x N_SEG     Segment enable outputs
i_seg_ack          in    N_DOM x N_SEG     Segment acknowledges (synchronized)
o_wake             out   N_DOM             Wake of the domain or a descendant
o_entry_ok         out   N_DOM             Children allow entry
o_iso_ok           out   N_DOM             Every child is off
o_parent_pg        out   N_DOM             Parent has power good
o_parent_clk       out   N_DOM             Parent clock is enabled
o_parent_iso_off   out   N_DOM             Parent isolation is released
o_core_promote     out   N_CORE            Promotion of the core by its L2
o_seg_grant        out   N_DOM             Segment grant, at most one bit set
================== ===== ================= ==========================================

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

The wake is not qualified by the state of the domain that receives it. A
running core that has left WFI holds the wake of its L2, the LLC and the
fabric high, which keeps them from starting an entry beneath it. Each
sequencer decides what a wake means in its current step.

Entry and isolation permission
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_entry_ok`` lets a sequencer start or continue its entry, and ``o_iso_ok``
lets it assert isolation. The values are given in the table below. A domain
without children gets 1 on both.

================ ================================== ==========================
Domain           ``o_entry_ok``                     ``o_iso_ok``
================ ================================== ==========================
L2 c             ``i_gated`` of all four cores      ``i_off`` of all four cores
LLC              ``i_off`` of all four L2s          same as entry
Fabric           ``i_off`` of LLC, GPU common,      same as entry
                 NPU and I/O
GPU common       ``i_off`` of both GPU slices       same as entry
Every other      1                                  1
================ ================================== ==========================

An L2 therefore holds at its first entry step until all four of its cores are
clock gated or off.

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

At the clock edge the registers take these values:

=============== =========================================================
Register        Next value
=============== =========================================================
inflight        base plus ``cost`` of the granted kind (plus 0 without a
                grant)
headroom        ``i_rush_budget`` minus the next ``inflight``
charged[k]      ``charged[k]``, minus 1 if k releases, plus 1 if k is granted
cost[k]         ``i_seg_cost[k]`` when ``charged[k]`` is 0 and kind k is not
                granted, otherwise unchanged
grant_ptr       granted domain, unchanged without a grant
release_ptr     released kind, unchanged without a release
=============== =========================================================

A grant made in cycle t is counted in ``charged`` from cycle t+1, the cycle in
which its enable first reads high and it is first counted in flight, so it is
never released before it has left flight. ``inflight`` always equals the sum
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
the kinds take turns.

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
                      i_ext_wake, i_core_idle, i_awake
o_entry_ok            i_gated, i_off
o_iso_ok              i_off
o_parent_pg           i_pwr_good
o_parent_clk          i_clk_on
o_parent_iso_off      i_iso
o_core_promote        i_promote
o_seg_grant           i_seg_req, arbiter registers
===================== ==================================================

To avoid a combinational loop through ``pnc_domain_seq``, the sequencer must
drive ``i_off``, ``i_gated``, ``i_pwr_good``, ``i_clk_on`` and ``i_awake`` from
its flops only. ``i_seg_req`` and ``i_promote`` may also depend on the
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
- No domain has a segment enabled while its parent is off.
