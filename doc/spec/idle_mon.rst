Idle monitor
============

``pnc_idle_mon`` follows the idle events of the 16 core contexts and the 4
cluster contexts. It detects the start and the end of each event, timestamps
both from the time base, and hands them to the predictor as a stream of at
most one event per cycle. At every exit it measures the duration, sorts it
into one of eight bins and updates the context's bin history and duration
ring. At every entry it reports the history, the moving average of the ring
and the storm demotion flag of the context.

Each context has one pending-entry bit and one pending-exit bit, served round
robin, so no burst of idle changes can overflow the unit. The durations of
all rings share one one-read, one-write register file (``pnc_rf_1r1w``, 640
words of 16 bits), so that an exit can read the oldest duration of its ring
in the same cycle in which an earlier exit writes its own.

Ports
-----

The unit has the following ports. All are synchronous to ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous control reset, active low
   * - ``i_ma_len``
     - in
     - 2
     - Ring length code (0: N = 8, 1: N = 16, 2 and 3: N = 32)
   * - ``i_bin_edge``
     - in
     - 7 x 16
     - Bin edges ``edge[0]`` to ``edge[6]`` in ticks
   * - ``i_storm_interval``
     - in
     - 16
     - Storm interval in ticks
   * - ``i_storm_thresh``
     - in
     - 8
     - Entries per interval that demote a context
   * - ``i_now``, ``i_now_valid``, ``i_tick``
     - in
     - 32, 1, 1
     - Time base, its validity and the tick strobe
   * - ``i_aon_reset``
     - in
     - 1
     - Pulse when an always-on reset alone has been seen
   * - ``i_core_idle``
     - in
     - 16
     - Synchronized core idle (WFI) levels
   * - ``i_core_wake``
     - in
     - 16
     - Wake of each core domain (``o_wake`` of ``pnc_dep``)
   * - ``i_core_awake``
     - in
     - 16
     - Core domain awake (``o_awake`` of its sequencer)
   * - ``i_core_down``
     - in
     - 16
     - Core domain down (``o_down`` of its sequencer)
   * - ``i_l2_wake``
     - in
     - 4
     - Wake of each L2 domain (``o_wake`` of ``pnc_dep``)
   * - ``i_l2_awake``
     - in
     - 4
     - L2 domain awake (``o_awake`` of its sequencer)
   * - ``o_ctx_idle``, ``o_ctx_tag``
     - out
     - 20, 20 x 2
     - Idle level and event tag of each context
   * - ``o_evt_valid``
     - out
     - 1
     - Event strobe
   * - ``o_evt_ctx``, ``o_evt_entry``, ``o_evt_tag``
     - out
     - 5, 1, 2
     - Context, kind (1 entry, 0 exit) and tag of the event
   * - ``o_evt_dur``, ``o_evt_bin``
     - out
     - 16, 3
     - Duration and bin (exit only)
   * - ``o_evt_hist``
     - out
     - 9
     - Bin history of the context
   * - ``o_evt_ma``, ``o_evt_ma_valid``
     - out
     - 16, 1
     - Moving average and its validity (entry only)
   * - ``o_evt_demoted``
     - out
     - 1
     - Storm demotion (entry only)
   * - ``o_init_done``
     - out
     - 1
     - Initialisation after reset finished

Contexts
--------

Core contexts
~~~~~~~~~~~~~

Context ``i`` (0 to 15) follows core ``i``. Its idle flag ``idle[i]`` is a
register that is updated every cycle from the inputs of that cycle as
follows.

* While ``idle[i]`` is low, it is set when ``i_core_idle[i]`` and
  ``i_core_awake[i]`` are high and ``i_core_wake[i]`` is low.
* While ``idle[i]`` is high, it is cleared when ``i_core_wake[i]`` is high,
  or when ``i_core_idle[i]`` is low while ``i_core_awake[i]`` is high.

The idle input is therefore used only while the core is awake. Once an event
has started, it goes on through clock gating, quiesce and power-down, and
only a wake ends it. A pending wake blocks the start of an event, because
such an event would end in the cycle it began.

Cluster contexts
~~~~~~~~~~~~~~~~

Context ``16 + k`` follows cluster ``k``, whose cores are ``4k`` to ``4k + 3``,
and its L2, domain ``16 + k``. A core counts as idle for its cluster while its
own idle flag is set or while it is off. Core ``i`` is off in a cycle in which
``i_core_wake[i]`` is low and ``i_core_down[i]`` is high in that cycle and in
the cycle before. The idle flag of the cluster is registered in the same cycle
as those of its cores. Its next value is 1 when, in the current cycle, all
three of the following hold.

* Each of the four cores either has a next idle flag of 1 or is off.
* ``i_l2_wake[k]`` is low.
* The cluster flag is already set, or one of the four cores is not off, or
  ``i_l2_awake[k]`` is high.

While no core is off and the L2 has no wake, this is the AND of the next
values of the four core flags. A cluster event then begins in the cycle in
which the last of its four cores begins one. With some cores off, it begins in
the cycle in which the last core that is not off begins its own event. It can
also begin when a core becomes off while the other three already count as
idle. The event ends in the first cycle in which a core neither keeps its idle
flag nor is off, or in which the L2 has a wake. That is a wake of any of the
four cores, including a core that is off and has no event of its own, a core
that leaves WFI while awake, or a wake of the L2 itself (DOM_ON). The entry
time, the exit time and the duration are taken as for any context (section
Timestamps and durations).

When all four cores are off, an event begins only while the L2 is awake (RUN)
and has no wake. This is the case of an L2 that firmware powers on while its
cores stay off. Its wake holds off the event, and the release (DOM_OFF) starts
one in the same cycle when the L2 is in RUN, or in the first cycle of RUN when
the release comes during its exit. Because the L2 is in RUN when the event
begins, its decision finds it there. The event then lasts through the L2's
power-down and ends at the next wake of a core or of the L2, so its duration
runs from the release (or the first cycle of RUN) to that wake. A DOM_ON that
wakes an L2 during an event of its cluster ends that event, and the release
starts the next one by the same rule, so every release of an L2 over four
cores that are off leads to a decision. An L2 whose wake is held by firmware
has no event while it is held, whatever its cores do.

A woken core leaves its down state in the cycle after the wake, so it does not
count as idle during its exit. It is down again only after an idle event of
its own or when its retained state is lost. A core in R_LOST counts as off,
because its wake is dropped and it is out of service. A core in FAULT counts
as off in the same way, so an L2 in RUN above four cores that are off or in
FAULT gets an event.

The off condition reads ``i_core_down`` (OFF, FAULT, RET and R_LOST) rather
than ``i_core_awake``, because a core is not awake during its exit or an
entry abort, and its wake can be a one-cycle pulse (a timer fire). Down must
hold for two cycles because a core whose switch-off times out with a wake kept
in wake_pend spends one cycle in FAULT, down with ``i_core_wake`` low, before
its exit starts.

After boot the cores and the L2s of clusters 1 to 3 are off, so their
contexts issue no entry, take no break-even pass and write nothing into their
rings until one of their domains is woken. The boot domains leave OFF in the
first cycle after reset, so core 0 is not off while L2 0 comes up. Core 0
starts the first event of cluster 0 at its first WFI, with cores 1 to 3 off.
A cluster whose cores all idled and powered off keeps its event, because their
flags stay set until a wake.

Flags and tags
~~~~~~~~~~~~~~

``o_ctx_idle`` is the idle flag register itself. Every context also has a
2-bit tag register, ``o_ctx_tag``, which is incremented modulo 4 in the cycle
in which its idle flag rises and is otherwise constant. An idle event is named
by the tag it has while it lasts. If the inputs of cycle ``t`` start or end an
event, the flag and the tag change at ``t + 1``. Both registers reset to 0.

Two events of one context that are four entries apart carry the same tag. The
predictor compares an event's tag with ``o_ctx_tag`` at most five cycles after
the tag was taken (section Timing of the predictor). An event lasts at least
one cycle and the gap between two events at least one cycle, so at most two
more entries of the context fit in that span, and a tag is never mistaken for
that of a later event.

Event service
-------------

Pending bits
~~~~~~~~~~~~

A context whose idle flag rises sets its pending-entry bit. When its idle
flag falls, one of two things happens. If its pending-entry bit is still set,
the entry has not been served and is dropped, together with the exit, so the
predictor sees neither. Otherwise the pending-exit bit is set and the tag of
the event that ended is kept with it for the exit. A bit set by the inputs of
cycle ``t`` is visible from ``t + 1``.

The service cycle of a bit clears it. If an entry is served in the cycle in
which the event ends, the entry is issued and the exit becomes pending. A
context with both bits set is served with its exit first, and its entry
follows at a later turn. These rules keep at most one unserved entry and one
unserved exit per context, and the exit always belongs to an event that is
older than the entry.

Round robin
~~~~~~~~~~~

In each cycle, one context with a pending bit is served. A pointer ``p``
(0 to 19, reset to 0) selects it: the served context is the first context with
either bit set in the order ``p``, ``p + 1``, ..., 19, 0, ..., ``p - 1``, and
the pointer then moves to the context after the served one (19 is followed by
0). The pointer does not move in a cycle without service. When all 20
contexts become idle in one cycle after reset, they are served in the order
0 to 19.

Event outputs
~~~~~~~~~~~~~

An entry or exit served in cycle ``g`` is issued on the event outputs in cycle
``g + 3``, with ``o_evt_valid`` high for that one cycle. An exit whose
duration is discarded (section Always-on reset) is served and takes its turn
but issues no event. Every event output that the table below does not list
for the kind of the event is zero, and every event output is zero in a cycle
without an event.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Output
     - Kind
     - Value
   * - ``o_evt_ctx``
     - both
     - Context served
   * - ``o_evt_entry``
     - both
     - 1 for an entry, 0 for an exit
   * - ``o_evt_tag``
     - both
     - Tag of the event (for an exit, the tag of the event that ended)
   * - ``o_evt_hist``
     - both
     - History of the context before this event's exit updates it
   * - ``o_evt_ma``
     - entry
     - Moving average, ``sum >> log2(N)``
   * - ``o_evt_ma_valid``
     - entry
     - The ring holds N durations since its last restart
   * - ``o_evt_demoted``
     - entry
     - The context is demoted for the current storm interval
   * - ``o_evt_dur``
     - exit
     - Duration in ticks, saturated at 65535
   * - ``o_evt_bin``
     - exit
     - Bin of the duration

The exit of an event carries the same history as its entry, because the
history only changes at exits and no other event of the context is issued in
between. The predictor uses it as the address at which to train its table.

Timestamps and durations
------------------------

The time of an entry or exit served in cycle ``g`` is ``i_now`` in cycle
``g + 1``. The duration is the exit time minus the entry time, as the number
of ticks that elapsed, saturated at 65535. Wrap of the 32-bit time base is
handled, and an event longer than 2^32 ticks still gives 65535.

Only 17 bits of the entry time are stored. Each context also counts the
changes of bit 16 of ``i_now`` after its entry time, up to two, and an exit
that sees two or more such changes up to and including its own time gives
65535. Otherwise the event was shorter than 2^17 ticks and the 17-bit
difference is exact, so the result is the same as that of a full-width
subtraction.

The time base can move by many ticks in one cycle, because it keeps counting
while the control clock is stopped in package sleep. The changes of bit 16 in
one cycle are therefore taken as the difference of bits 31 to 16 of
``i_now`` from the cycle before, and a difference of two or more sets the
count of every context to two. A sleep that is longer than a nonzero
multiple of 2^32 ticks by less than 2^17 ticks can go undetected, and an
event across it then gives its duration modulo 2^32.

Bins and history
----------------

The bin of a duration ``d`` is the lowest ``b`` from 0 to 6 for which
``d < edge[b]``, and 7 when there is none. For increasing edges this is bin
``b`` with ``edge[b-1] <= d < edge[b]``, taking ``edge[-1] = 0`` and
``edge[7]`` as infinite. Edges need not increase. With any edges, a duration
in bin ``b > 0`` is at least ``edge[b-1]``, and a bin whose edge is not above
every lower-numbered edge is never chosen. Equal edges therefore leave the
upper bins of the group empty. The edges are sampled in cycle ``g + 2``.

Each context has a 9-bit history of the bins of its last three durations,
newest in bits [2:0], that resets to 0. At an exit with a kept duration the
history becomes ``{hist[5:0], bin}``.

Duration rings
--------------

Each context has a ring of the last N durations, a running sum of them
(21 bits), a write pointer and a full flag. At an exit with a kept duration
``d``, the duration is written at the pointer, the pointer advances modulo N,
and the full flag is set when the pointer wraps to 0. If the ring was full,
the sum becomes ``sum - old + d``, where ``old`` is the duration overwritten,
and otherwise ``sum + d``. An entry reports ``sum >> log2(N)``, truncated, as
``o_evt_ma`` and the full flag as ``o_evt_ma_valid``. The sum never exceeds
``32 x 65535``, so the average always fits 16 bits.

N follows ``i_ma_len``, with 3 treated as 2. A change of N restarts every
ring: every sum, pointer and full flag of the 20 contexts is cleared. If cycle
``t`` is the first cycle in which ``i_ma_len`` gives the new N, the restart
takes effect between the events issued in cycles ``t + 1`` and ``t + 2``. The
exit issued in ``t + 1`` is processed with the old N and then lost, and
events issued from ``t + 2`` use the new N and the empty rings. Firmware
writes of ``i_ma_len`` that keep N (2 and 3) do not restart.

A ring slot is read only when its ring is full, and every slot of a full ring
has been written since the last restart. The register file is therefore never
read before it is written, and it is not cleared after reset.

Storm counters
--------------

A global interval counter counts ``i_tick`` pulses. An interval ends on the
tick at which the number of ticks since the previous end (or since reset),
counting this one, reaches ``i_storm_interval``. A value of 0 or 1 ends an
interval on every tick. Lowering ``i_storm_interval`` below the current count
ends the interval on the next tick.

Each context counts its issued entries in the current interval, saturating
at 255. When an interval ends, each context's demotion flag becomes 1 if its
count reached ``i_storm_thresh``, that is ``count >= i_storm_thresh``, and 0
otherwise, and the count restarts from 0. A threshold of 0 therefore demotes
every context. Dropped entries are not counted. An entry reports its
context's demotion flag as ``o_evt_demoted``, so a context that stormed in the
last interval is demoted for the whole current one, as in the storm demotion
policy of the CPU/CPU-GPU idle-behavior and power-gating study, section IV-A.

If an interval ends in cycle ``t``, entries issued up to cycle ``t + 2`` are
counted in the interval that ends and carry the flags of the previous end.
Entries issued from ``t + 3`` are counted in the next interval and carry the
new flags. The flags and counts reset to 0, and the interval counter restarts
from 0 at reset.

Always-on reset
---------------

An idle event that spans an always-on reset has no meaningful duration. A
context's event is marked void if ``i_now_valid`` is low or ``i_aon_reset``
is high in any cycle from the entry time cycle (``g + 1`` of the entry)
through the exit time cycle (``g + 1`` of the exit), inclusive. The exit of a
void event issues no event on the outputs: ``o_evt_valid`` stays low in its
issue cycle. Its duration is not written into the ring, and the sum,
pointer, history and full flag are left as they were, so the predictor's
table is not trained either. The entry of a void event is issued normally,
because a decision is still needed. An always-on reset alone clears no idle
flag, so a cluster event with off cores that spans it is void in the same
way.

Reset and initialisation
------------------------

The control reset clears every idle flag, tag, pending bit, history, ring
sum, pointer, full flag, storm count, demotion flag, the round-robin pointer
and the registered down level of every core, and discards the events in the
pipeline. A core is therefore not off in the first cycle after the reset. The
register file keeps its contents, which are never read before they are
rewritten (section Duration rings). ``o_init_done`` is low during reset and
in the first cycle in which ``i_rst_n`` is high, and high from the next cycle
on.

Timing
------

The table below gives the latency of each step, counted from the cycle whose
inputs change the idle flag.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Step
     - Cycle
   * - Inputs change the idle flag
     - ``t``
   * - ``o_ctx_idle``, ``o_ctx_tag`` and the pending bit change
     - ``t + 1``
   * - Earliest service ``g``
     - ``t + 1``
   * - Event time sampled (``i_now``)
     - ``g + 1``
   * - Bin edges sampled
     - ``g + 2``
   * - Event issued
     - ``g + 3``, at least ``t + 4``

When all 16 cores and so all 4 clusters become idle in one cycle, the 20
entries are served in 20 consecutive cycles and issued in cycles ``t + 4`` to
``t + 23``.
