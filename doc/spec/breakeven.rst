Break-even and shared datapath (pnc_breakeven, pnc_datapath)
=============================================================

Every multiply in the block runs through one pipelined fixed-point
multiply-add, ``pnc_datapath``, which is placed inside ``pnc_breakeven``. The
break-even unit uses it to turn each idle request from the predictor into a
break-even time and a fallback wait, and shares the issue slots with the
estimation and capping clients. One operation starts per cycle. A
decision is a short chain of dependent operations, and the chains of different
contexts are interleaved so that the multiplier issues every cycle while work
is waiting.

The break-even time is the idle duration beyond which power gating saves more
energy than it costs. It follows the C6 overhead model of the CPU/CPU-GPU
idle-behavior and power-gating study, section III: a fixed entry and exit
energy, a flush energy and time that grow with the number of dirty lines, and
the restore time.

A request made with retention (R) enabled for its kind also returns ``T_x``,
the duration beyond which OFF beats R, and the fallback wait before R, as the
Decision section of the retention chapter defines them. An L2 request with R
takes one more pass for ``T_x``. A request without R runs exactly as in
release 1.0.

Ports
-----

The unit has the following ports. All are synchronous to ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_be_shadow``
     - in
     - 2 x ``be_coef_t``
     - Shadow coefficient sets written by firmware (index 0 core, 1 L2)
   * - ``i_be_commit``
     - in
     - 1
     - Firmware commit request for the shadow sets
   * - ``o_be_committed``
     - out
     - 1
     - One-cycle pulse after the active sets were loaded
   * - ``i_fallback_factor``
     - in
     - 2 x 8
     - Fallback factors, Q4.4 (index 0 core, 1 L2)
   * - ``i_l2_dirty``
     - in
     - 4 x 17
     - Decoded dirty-line count of each L2 (from ``pnc_flush_if``)
   * - ``i_req``, ``i_req_ctx``
     - in
     - 1, 5
     - Break-even request for a context (0-15 cores, 16-19 clusters)
   * - ``i_req_ret``
     - in
     - 1
     - R enable of the request, as sampled by the predictor
   * - ``o_res_valid``
     - out
     - 1
     - One-cycle result strobe
   * - ``o_res_ctx``
     - out
     - 5
     - Context of the result
   * - ``o_res_tbe``
     - out
     - 16
     - Break-even time in ticks, saturated
   * - ``o_res_fallback``
     - out
     - 16
     - Fallback wait in ticks, ``WAIT_INF`` for infinite
   * - ``o_res_tx``
     - out
     - 16
     - ``T_x`` of the result in ticks, saturated
   * - ``o_res_tbe_ret``
     - out
     - 16
     - ``t_be_ret`` of the result's kind, from the bank its chain ran on
   * - ``o_core_tx``
     - out
     - 16
     - ``x_fixed`` of the current core set, the ``T_x`` of every core
   * - ``i_dp_req``, ``i_dp_op``
     - in
     - 2, 2 x ``dp_op_t``
     - Datapath requests of the clients (0 estimation, 1 capping)
   * - ``o_dp_gnt``
     - out
     - 2
     - Grant, at most one bit set, in the cycle the operation is taken
   * - ``o_dp_res_valid``
     - out
     - 2
     - Result strobe of each client
   * - ``o_dp_res``
     - out
     - 32
     - Result, shared by both clients

Coefficients
------------

There are two coefficient sets, one for core contexts and one for cluster
contexts. The fields below are unsigned. A core decision uses only
``e_fixed``, ``recip`` and ``t_restore`` of the core set, because its dirty
count is zero, so ``e_line``, ``c_line``, ``k_tick`` and ``x_line`` of the
core set have no effect. The last three fields serve requests with R. They
are the RET_TBE, RET_TX and RET_X registers of the retention chapter, and
the core's ``T_x`` (RET_TX.CORE) is the ``x_fixed`` of the core set.

.. list-table::
   :header-rows: 1
   :widths: 16 10 16 58

   * - Field
     - Width
     - Format
     - Meaning
   * - ``e_fixed``
     - 24
     - integer
     - Fixed entry and exit energy, in energy units
   * - ``e_line``
     - 16
     - Q8.8
     - Flush energy per dirty line, in energy units
   * - ``recip``
     - 16
     - Q0.16
     - Ticks per energy unit, the reciprocal of clock-gated minus gated power
   * - ``c_line``
     - 8
     - Q4.4
     - Flush cycles per dirty line
   * - ``k_tick``
     - 16
     - Q0.24
     - Ticks per flush cycle (value ``k_tick / 2^24``, so at most 2^-8)
   * - ``t_restore``
     - 16
     - integer
     - Restore time in ticks
   * - ``t_be_ret``
     - 16
     - integer
     - Break-even time of R against clock gating, in ticks
   * - ``x_fixed``
     - 16
     - integer
     - ``T_x`` of a clean L2, and the ``T_x`` of a core, in ticks
   * - ``x_line``
     - 16
     - Q0.16
     - Slope of an L2's ``T_x``, in ticks per dirty line

There is one fallback factor per context kind, element 0 of
``i_fallback_factor`` for core contexts and element 1 for cluster contexts.
The factors are Q4.4 and are not part of a coefficient set.

Arithmetic
----------

Result definition
~~~~~~~~~~~~~~~~~

For a request of context ``x``, let ``d`` be 0 when ``x`` is a core context and
the dirty count ``i_l2_dirty[x - 16]`` when ``x`` is a cluster context, sampled
as given in section Scheduling. Let every coefficient come from the set of the
context's kind in the bank that the chain runs on, and let ``factor`` be the fallback factor of that kind.
Every ``>>`` below is a floor division of a non-negative integer by a power of
two, every product and sum is exact, and ``sat16(v)`` is ``v`` when ``v`` is
below 65536 and 65535 otherwise.

::

   E_ovh    = e_fixed + ((d * e_line) >> 8)
   T_be     = sat16( ((E_ovh * recip) >> 16)
                   + ((d * c_line * k_tick) >> 28)
                   + t_restore )
   fallback = 65535                          if factor == 0
              sat16( (T_be * factor) >> 4 )  otherwise

``o_res_tbe`` is ``T_be`` and ``o_res_fallback`` is ``fallback``. They and
``o_res_ctx`` are defined only while ``o_res_valid`` is high. The value
65535 is ``WAIT_INF`` in both outputs, so a saturated fallback also means an
infinite wait. The three terms of ``T_be`` are floored separately and added
before the saturation. No other rounding or saturation takes place, because
no intermediate value can overflow its field (table below).

A chain runs with R when the R enable kept with its request is set (section
Requests). With R, the fallback is scaled from ``t_be_ret`` instead of
``T_be``, and a cluster chain computes ``T_x``:

::

   fallback = 65535                              if factor == 0
              sat16( (t_be_ret * factor) >> 4 )  otherwise
   T_x      = sat16( ((d * x_line) >> 16) + x_fixed )

``T_be`` is the same with and without R. The two retention outputs are
defined as follows, with every field taken from the set of the context's kind
in the bank that the chain ran on.

============================  ===================  ===================
Result                        ``o_res_tx``         ``o_res_tbe_ret``
============================  ===================  ===================
Core, with or without R       ``x_fixed``          ``t_be_ret``
Cluster with R                ``T_x``              ``t_be_ret``
Cluster without R             65535                ``t_be_ret``
============================  ===================  ===================

``o_core_tx`` is ``x_fixed`` of the core set of the current bank in every
cycle, so that
the predictor can form the promotion wait of a core decided without a
result.

Passes
~~~~~~

The result is computed as a chain of datapath operations, each of the form
``((a * b) >> shift) + c``. A cluster decision takes the passes F, G, E, T
and FB below in this order, and a core decision takes only the pass ``T``
(with ``E = e_fixed``, ``G = t_restore``) and the pass ``FB``. A cluster
chain with R issues the pass TX first and then the five passes of a chain
without R. Each pass issues when the one before it has its result, so a
decision is a chain of two, five or six passes. The table gives the operands
and the largest value of each result. ``R`` is the result of the previous
pass of the same chain.

.. list-table::
   :header-rows: 1
   :widths: 8 16 12 8 16 20 20

   * - Pass
     - a
     - b
     - shift
     - c
     - Result
     - Bound
   * - F
     - ``d``
     - ``c_line``
     - 0
     - 0
     - ``d * c_line``
     - below 2^25
   * - G
     - ``R`` (F)
     - ``k_tick``
     - 28
     - ``t_restore``
     - ``G``
     - below 2^17
   * - E
     - ``d``
     - ``e_line``
     - 8
     - ``e_fixed``
     - ``E_ovh``
     - below 2^26
   * - T
     - ``R`` (E)
     - ``recip``
     - 16
     - ``G``
     - ``T``, then ``T_be = sat16(T)``
     - below 2^27
   * - FB
     - ``T_be``, or ``t_be_ret`` with R
     - factor
     - 4
     - 0, or 2^16 for a zero factor
     - ``sat16`` gives ``fallback`` (65535 for a zero factor)
     - below 2^20
   * - TX
     - ``d``
     - ``x_line``
     - 16
     - ``x_fixed``
     - ``sat16`` gives ``T_x``, kept until the result
     - below 2^18

Because ``(F * k_tick) >> 28`` equals ``(d * c_line * k_tick) >> 28`` exactly,
the chain gives the result definition above bit for bit. The passes TX, F and
E read one sample of ``d``, which is kept in a per-cluster register, and the
saturated TX result is kept in a second per-cluster register until the
chain's result. The datapath saturates at 32 bits, which none of these
passes reaches. TX is issued first because the dirty sample register holds
``G`` from the pass E on. The fallback pass with R does not depend on ``T``,
but it stays last, because the result leaves with the last pass and the
chain has no other slot.

Datapath
--------

``pnc_datapath`` computes, for unsigned ``a`` (26 bits), ``b`` (16 bits),
``shift`` (5 bits) and ``c`` (32 bits),

::

   result = min( ((a * b) >> shift) + c, 2^32 - 1 )

with the product and sum exact. It has five register stages after the
arbitration, so a result is out five cycles after its issue cycle. The stages
are as follows.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - Work
   * - Issue
     - Operands of the selected operation are registered
   * - Multiply 1
     - ``a * b[7:0]`` and ``a * b[15:8]`` are formed and registered
   * - Multiply 2
     - The two partial products are summed into the 42-bit product
   * - Add
     - The product is shifted right and ``c`` is added
   * - Saturate
     - The sum is compared against 2^32 - 1 and clamped

An operation issued in cycle ``i`` has its result in cycle ``i + 5``. One
operation can issue in every cycle, and results leave in issue order.

Scheduling
----------

Requests
~~~~~~~~

The unit keeps a pending bit and an in-flight bit per context. A request
(``i_req`` high in cycle ``r``) sets the pending bit of ``i_req_ctx``, which is
seen from cycle ``r + 1``. There is no backpressure. A request for a context
whose pending bit is already set merges with it and yields no further result.
This includes a request in the cycle in which that context's chain starts. A
request for a context that is in flight but not pending sets the pending bit,
and a new chain for it starts after the current one has delivered its result.
Each chain delivers exactly one result, so a context gets at most one result
per request.

Each context keeps an R enable beside its pending bit. Every request of the
context writes ``i_req_ret`` into it, except a request in the cycle in which
the context's chain starts, which merges into that chain and leaves the bit
alone. A chain runs with the bit it finds at its start, so a pending context
runs with the R enable of its latest request. Its result then serves the
newest event of the context.

A chain starts when its first pass issues. Starting clears the pending bit and
sets the in-flight bit, and the result cycle clears the in-flight bit. A
context is eligible to start when it is pending and not in flight.

Issue order
~~~~~~~~~~~

In every cycle at most one operation issues, chosen in this order of
priority.

#. The next pass of a chain whose previous pass has its result in this cycle.
   At most one result leaves per cycle, so this never conflicts, and a chain
   never waits between passes.
#. An operation of an urgent client. A client is urgent in a cycle when it
   requests and its request was held without a grant in each of the 8
   cycles before.
#. The first pass of an eligible context, unless a client is urgent.
   Cluster contexts are
   served ahead of core contexts because their chains are longer, so that
   cores fill the gaps between the passes of cluster chains. Within each
   group, contexts are served round robin: the search starts at the context
   after the one that last started in that group and wraps (cores 0-15,
   clusters 16-19). After reset each search starts at the lowest context.
#. An operation of a client that requests.

The clients are served round robin whenever one is granted, among the urgent
clients in step 2 and among the requesting clients in step 4. The pointer
is shared by both steps, moves to the client after the one granted and starts
at client 0 after reset.

A core chain that starts in cycle ``s`` issues ``FB`` in ``s + 5`` and
delivers its result in cycle ``s + 10``, with or without R. A cluster chain
without R that starts in cycle ``s`` issues ``G``, ``E``, ``T`` and ``FB`` in
``s + 5``, ``s + 10``, ``s + 15`` and ``s + 20`` and delivers its result in
cycle ``s + 25``. A cluster chain with R issues ``TX`` in ``s``, ``F``,
``G``, ``E``, ``T`` and ``FB`` in ``s + 5`` to ``s + 25``, and delivers its
result in cycle ``s + 30``. With an idle unit, a request in cycle ``r``
starts in ``r + 1``, so the shortest latency is 11 cycles for a core, 26
cycles for a cluster and 31 cycles for a cluster with R.

Operand sampling
~~~~~~~~~~~~~~~~

The dirty count ``d`` of a cluster chain is ``i_l2_dirty`` in its start cycle
``s``, for every pass of the chain. The factor is the element of
``i_fallback_factor`` for the chain's kind in the issue cycle of ``FB``,
which is five cycles before the result. Every pass reads its coefficients
from the bank that the chain started on, which is not loaded while the chain
is in flight (section Coefficient commit).

Client share
~~~~~~~~~~~~

A client request is granted at most 22 cycles after its first cycle, whatever
the break-even load. The request becomes urgent in its ninth cycle, and from
then on no chain starts. Each of the five slot positions of the pipeline
holds at most one chain, and at most four of them hold a cluster chain,
because there are four cluster contexts. The fifth position holds nothing or
a core chain of two passes, so it is free at most 9 cycles after the first
urgent cycle. When both clients are urgent, the one served second takes the
slot that the first one's operation frees 5 cycles later. After a grant the
next request of the same client becomes urgent 9 cycles later at the
earliest, so each client takes at most one slot ahead of the chain starts in
every 9 cycles.

Latency under load
~~~~~~~~~~~~~~~~~~

The decision budget assumes a burst in which the 16 core contexts and the 4
cluster contexts each request once, one request per cycle over 20 consecutive
cycles, into an idle unit. The 20 chains need 52 issue slots.
For any order of the 20 requests, the last result must be delivered no later
than 60 cycles after the cycle of the first request. The slot count sets a
floor of 57 cycles, most orders take 58, and the slowest order known takes 59
(contexts 7, 1, 13, 16, 10, 9, 12, 6, 14, 4, 11, 15, 3, 5, 18, 2, 19, 17, 8,
0). These figures hold with no client request held for 8 cycles during the
burst. A commit never delays a start, so every figure of this section holds
with any commit during the burst.

With R enabled for the L2s the 20 chains need 16 x 2 + 4 x 6 = 56 slots, and
the last result is delivered exactly 63 cycles after the cycle of the first
request, for every order of the 20 requests. The slot count sets a floor of
61. The timing of a burst depends only on the positions of the four cluster
requests in it, because chains of one kind are alike and the round robin only
chooses among them. The unit testbench runs all 4,845 placements of the four
with R for both kinds, and each one takes 63 cycles. Every seventh placement
is also run without R and takes 58 or 59 cycles. R for the cores alone
changes no issue cycle, because a core chain has two passes either way.

Clients that request in every cycle take their urgent slots from the burst,
at most one per client in every 9 cycles. With the estimation client
requesting, the last result must come no later than 68 cycles after the
first request, and 76 cycles with both clients, or 71 and 79 cycles with R
for the L2s, which allows 8 cycles per client over the figures above. The
unit testbench runs 160 bursts of the 20 contexts, in random orders and in
the slowest known order, with the clients requesting in every cycle from 0
to 9 cycles before the first request. The slowest bursts took 62 and 71
cycles without R and 70 and 76 cycles with R.

Coefficient commit
------------------

The active sets are held in two banks, each with a core set and a cluster set.
New chains start on the current bank and keep their bank until their result,
so a commit never waits for the pipeline to drain and never delays a start.

Firmware writes both shadow sets and then sets ``i_be_commit``. While
``i_be_commit`` is high and ``o_be_committed`` is low, the commit is waiting.
In the first cycle in which a commit is waiting and no chain in flight runs on
the other bank, that bank is loaded from ``i_be_shadow`` of that cycle and
becomes the current bank in the next cycle, and ``o_be_committed`` is high in
that next cycle for one cycle. A chain that starts in the load cycle runs on
the bank that was current before it. Chains that start from the next cycle
run on the new sets, while chains already in flight finish on the old ones.
The register file clears the commit bit on the pulse, so ``i_be_commit`` must
be low in the cycle after the pulse unless firmware set it again.

A commit therefore loads in its first cycle unless it follows another commit
closely. Only chains that started no later than the previous load run on the
other bank, so a commit is loaded at most 26 cycles after the previous load,
or 31 cycles while cluster chains with R run, and cannot starve under steady
traffic. The retention fields ``t_be_ret``, ``x_fixed`` and ``x_line`` are
loaded with the rest of each set. Every pass of every chain reads one bank,
and a result equals the definition above evaluated with either the sets
before the commit or the sets after it, never a mix.

In the first cycle after reset, the shadow sets are loaded as a commit would
load them, but ``o_be_committed`` does not pulse. The reset values of the
shadow registers are therefore in force until the first commit.

Client ports
------------

A client holds ``i_dp_req`` high with a stable ``i_dp_op`` until it sees its
``o_dp_gnt`` bit. The grant is combinational in the cycle the operation is
taken. A grant is given only in a cycle in which no break-even pass issues,
and within the bound of section Client share. The result of an operation granted in cycle ``g`` is in
``o_dp_res`` in cycle ``g + 5``, with the client's ``o_dp_res_valid`` bit high
for that cycle only. Results return in grant order.

Reset
-----

The control reset clears every pending and in-flight bit and the wait of
both clients, empties the pipeline and returns the round-robin searches to
their first entries. No
request or client operation is taken while reset is asserted, and operations
in flight are discarded without results. A request in the first cycle after
reset is accepted, and its chain starts in the second cycle with the sets
loaded in the first.
