Predictor
=========

``pnc_predict`` turns each idle entry of a context into a decision: the
pre-flush wait, in ticks, that the context's sequencer spends clock gated
before it starts to power down. A wait of 0 powers down at once, and
``WAIT_INF`` (65535) keeps the domain clock gated for the whole event.

Each cluster has its own policy mode, which applies to its four core
contexts and to its cluster context. Four modes decide from the mode alone.
The moving-average and table modes predict the duration of the event and
compare it with the break-even time, which ``pnc_breakeven`` computes for
every event from the live dirty count. The prediction comes from the moving
average reported by the idle monitor, from a history-pattern table, or from
the deadline of an armed wake timer. The predictor keeps one decision
register per context and issues at most one decision per cycle.

Ports
-----

The unit has the following ports. All are synchronous to ``i_clk``. The event
inputs are the event outputs of the idle monitor of the same name.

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
   * - ``i_mode``
     - in
     - 4 x 3
     - Policy mode of each cluster
   * - ``i_conf_thresh``
     - in
     - 2
     - Confidence at which the table prediction is used
   * - ``i_fixed_delay``
     - in
     - 16
     - Wait of the fixed-delay mode, in ticks
   * - ``i_bin_edge``
     - in
     - 7 x 16
     - Bin edges, as in the idle monitor
   * - ``i_timer_deadline``, ``i_timer_arm``
     - in
     - 16 x 32, 16
     - Wake timer deadline and arm bit of each core
   * - ``i_now``
     - in
     - 32
     - Time base
   * - ``i_ctx_idle``, ``i_ctx_tag``
     - in
     - 20, 20 x 2
     - Idle level and event tag of each context
   * - ``i_evt_*``
     - in
     - 55
     - Idle event stream (valid, ctx, entry, tag, dur, bin, hist, ma,
       ma_valid, demoted)
   * - ``o_be_req``, ``o_be_ctx``
     - out
     - 1, 5
     - Break-even request for a context
   * - ``i_be_valid``, ``i_be_ctx``
     - in
     - 1, 5
     - Break-even result strobe and its context
   * - ``i_be_tbe``, ``i_be_fallback``
     - in
     - 16, 16
     - Break-even time and fallback wait, in ticks
   * - ``o_dec_valid``, ``o_dec_ctx``, ``o_dec_wait``
     - out
     - 1, 5, 16
     - Decision strobe, its context and its wait
   * - ``o_init_done``
     - out
     - 1
     - Pattern tables cleared after reset

The cluster of core context ``i`` is ``i / 4`` and that of cluster context
``16 + k`` is ``k``.

Modes
-----

Throughout this section ``e`` is the cycle in which an event arrives on the
event inputs. The mode of an idle event is ``i_mode`` of its cluster in cycle
``e + 1`` of its entry. The modes
and their waits are listed below. Never and always bound the others. Fixed
delay, storm demotion and moving average are the three industry policies of
the CPU/CPU-GPU idle-behavior and power-gating study, section IV-A, and the
table mode is the history-pattern predictor of this block.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Code
     - Mode
     - Wait
   * - 0
     - never
     - ``WAIT_INF``
   * - 1
     - always
     - 0
   * - 2
     - fixed delay
     - ``i_fixed_delay`` in cycle ``e + 1``
   * - 3
     - storm demotion
     - ``WAIT_INF`` when ``i_evt_demoted`` of the entry is 1, else 0
   * - 4
     - moving average
     - 0 if a prediction exists and is at least ``T_be``, else the fallback
       wait
   * - 5
     - table
     - 0 if a prediction exists, is at least ``T_be`` and the chooser trusts
       the table, else ``i_fixed_delay`` (section Table-mode decision)
   * - 6, 7
     - reserved
     - ``WAIT_INF``, as never

Modes 0 to 3 and the reserved codes decide without break-even. Modes 4 and 5
send one break-even request per entry and decide when its result arrives.

Prediction
----------

Base prediction
~~~~~~~~~~~~~~~

A prediction is a duration in ticks and may be absent. In the moving-average
mode the base prediction is ``i_evt_ma`` if ``i_evt_ma_valid`` is 1 and is
absent otherwise, so the average is not used until the ring holds N
durations. In the table mode the base prediction is the lower edge of the
predicted bin ``pb`` when the table entry's confidence is at least
``i_conf_thresh``, and otherwise it is the same as in the moving-average mode.
The lower edge of bin 0 is 0, and that of bin ``b > 0`` is ``edge[b-1]``
(``i_bin_edge`` in cycle ``e + 1``).

The lower edge is used, not the midpoint, because every duration that falls
in bin ``b`` is at least ``edge[b-1]``, whatever the edges are (section Bins
and history of the idle monitor). A lower edge that reaches ``T_be``
therefore means that every event like those that trained the entry was long
enough to pay back power gating. A midpoint would also gate the events in the
lower half of the bin, some of which are shorter than ``T_be``.

Timer override
~~~~~~~~~~~~~~

In the moving-average and table modes an armed wake timer overrides or caps
the base prediction. For core ``i`` the remaining time is
``i_timer_deadline[i] - i_now``, computed modulo 2^32 and taken as a signed
32-bit number. A remaining time of 0 or less gives 0, and one above 65535
gives 65535. ``i_timer_arm``, ``i_timer_deadline`` and ``i_now`` are sampled
in cycle ``e``.

The final prediction is then as follows.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Context
     - Armed timers
     - Prediction
   * - core ``i``
     - timer ``i`` armed
     - Remaining time of core ``i``
   * - core ``i``
     - timer ``i`` not armed
     - Base prediction
   * - cluster ``k``
     - all four cores
     - Least remaining time of the four
   * - cluster ``k``
     - one to three cores
     - Least of the base prediction and the remaining times of the armed
       cores, or absent if the base prediction is absent
   * - cluster ``k``
     - none
     - Base prediction

A cluster event ends no later than the earliest timer of its cores, so a
partly armed cluster can only cap its prediction. Without a base prediction it
has only an upper bound, which is not used as a prediction.

Moving-average decision
~~~~~~~~~~~~~~~~~~~~~~~

When the break-even result for the context arrives with ``T_be`` and the
fallback wait ``F``, the wait is 0 if a prediction exists and is at least
``T_be`` (unsigned 16-bit compare), and ``F`` otherwise. ``F`` is
``WAIT_INF`` when the fallback factor of the context's kind is 0 or the
product saturates.

Table-mode decision
~~~~~~~~~~~~~~~~~~~

The table mode does not use ``F``. An event whose prediction comes from
timers alone (a core with its own timer armed, or a cluster with all four of
its cores armed) is exact, because a timer bounds the event and the deadline
is taken as its duration. When the result arrives, ``gate`` is 1 if a
prediction exists and is at least ``T_be``, and the wait is chosen as listed
below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Exact
     - ``gate``
     - Wait
   * - yes
     - 1
     - 0
   * - yes
     - 0
     - ``WAIT_INF``
   * - no
     - 1
     - 0 if the context's chooser trusts the table, else ``i_fixed_delay``
   * - no
     - 0
     - ``i_fixed_delay``

An exact event shorter than ``T_be`` can never pay back power gating, so it
stays clock gated. Otherwise the table mode falls back to the fixed-delay
policy, and it departs from that policy only to gate at once, when the table,
the moving average or a timer cap predicts a long event and the chooser
trusts that prediction.

Chooser
-------

Each context has a 2-bit chooser counter ``s``. The table is trusted when
``s`` is at least 2. A non-exact table-mode event with ``gate`` = 1 is scored
at its exit, whether the chooser trusted the table or not, so that a vetoed
context can earn trust back. The score compares the two waits the event
could have had, 0 and the fixed delay ``D``, under the break-even accounting
of the block, in which waiting ``W`` on an event of duration ``T`` costs
``T`` when ``T <= W`` and ``W + T_be`` otherwise (in units of clock-gated
minus gated power). Gating at once costs ``T_be``. With ``T`` the exit's
``i_evt_dur`` and ``D`` the ``i_fixed_delay`` of the exit cycle, the outcome
is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Outcome
   * - ``T > D`` and ``D > 0``
     - Win (the fixed delay would have paid ``D`` more)
   * - ``T <= D`` and ``T > T_be``
     - Win
   * - ``T <= D`` and ``T < T_be``
     - Loss
   * - otherwise
     - Tie

A win increments ``s`` up to 3. A loss clears ``s`` when ``T_be >= 2 x D``
and otherwise decrements it down to 0. A tie leaves ``s`` unchanged. When
``T_be >= 2 x D`` a loss costs ``T_be - T >= D``, which is at least what any
win saves, so one loss removes the trust of any number of wins. This is the
case of an L2 with a fixed delay near the core break-even.

The score needs the event's ``T_be``, which the decision register keeps in
its value field after the result (section Decision registers), and a
score-armed bit per context. The bit is set by the result of a scored event,
and cleared by the exit of the context and by every entry written into the
register. Each exit arrives after its register was emptied, so a score never
meets a result for the same context. The score uses only comparisons.

Pattern table
-------------

Each cluster has a table of 512 entries in one single-port RAM
(``pnc_ram_sp``, 512 words of 5 bits), shared by the cluster's four core
contexts and its cluster context. An entry holds a predicted bin in bits
[4:2] and a confidence from 0 to 3 in bits [1:0]. It is addressed by the
9-bit history ``i_evt_hist`` of the event.

Read at entry
~~~~~~~~~~~~~

Every entry, in every mode, reads the entry of its cluster's table at its
history in cycle ``e`` and keeps the value read, ``{pb, pc}``, with the
context as its record. The read returns the contents after every training
write of an earlier event. An entry that arrives while the tables are being
cleared (section Reset) does not read and takes ``{0, 0}`` for its prediction,
and its record is marked invalid.

Training at exit
~~~~~~~~~~~~~~~~

An exit arrives with the actual bin ``a`` (``i_evt_bin``) and the same history
as its entry. If the context's record is valid, the exit writes the entry at
that history in cycle ``e``, with the value below, and the record becomes
invalid. An exit without a valid record writes nothing.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - New entry ``{bin, conf}``
   * - ``a == pb``
     - ``{pb, min(pc + 1, 3)}``
   * - ``a != pb`` and ``pc > 0``
     - ``{pb, pc - 1}``
   * - ``a != pb`` and ``pc == 0``
     - ``{a, 0}``

The write is computed from the record alone, not from the current contents of
the entry. Two contexts of one cluster whose events share a history can
therefore overwrite each other's training: the later exit wins and the update
of the earlier one is lost. Which one is later depends only on the order of
their exits, which the design leaves free, and neither outcome is an error.
Training takes place in every mode, so a table is warm when firmware selects
the table mode.

Port use
~~~~~~~~

Each event accesses one table at most once, in its cycle ``e``, and at most
one event arrives per cycle. Events do not access the tables during clearing,
so reads, writes and clearing never meet on a RAM port. An exit that arrives
in the cycle after its own entry takes its record directly from the value
that entry read.

Break-even requests
-------------------

An entry in the moving-average or table mode raises ``o_be_req`` with
``o_be_ctx`` for one cycle in cycle ``e + 3``, provided the event is live in
cycle ``e + 2``. An event is live in a cycle when ``i_ctx_idle`` of its
context is 1 and ``i_ctx_tag`` of its context equals the event's tag in that
cycle. An entry that is not live in ``e + 2`` is dropped: it sends no request
and makes no decision, although its table read and record stand. There is at
most one request per cycle and no backpressure.

Break-even results return in any order with ``i_be_ctx``. A result is used by
the decision register of its context if that register is waiting for
break-even (below) in the cycle of the result, and is ignored otherwise. A
result for a request that the break-even unit had already started when a new
request for the same context arrived can reach the register of the newer
event; the decision then uses a ``T_be`` computed a few cycles earlier, and
the newer request's own result is ignored.

Decision registers
------------------

States
~~~~~~

Each context has one decision register with a state (empty, waiting for
break-even, ready), a 16-bit value, a wait source, a prediction-present bit,
a table bit (mode 5), an exact bit and the 2-bit tag of its event. The value
holds the prediction while waiting. When ready it holds the wait in modes 0
to 4 and ``T_be`` in mode 5, where the wait source selects the issued wait
(0, ``i_fixed_delay`` or ``WAIT_INF``). The updates of one cycle, for one
context, are applied in the order of the table below, and the first that
applies is the one that takes place. The chooser counter and the score-armed
bit are updated as in section Chooser.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Condition in cycle ``x``
     - Update
   * - A live entry of the context is in cycle ``e + 2 = x``
     - Modes 4 and 5: waiting, with the prediction. Other modes: ready, with
       the wait of the mode. The tag is the entry's.
   * - The register is not empty and its event is not live
     - Empty
   * - Waiting, and a result for the context arrives
     - Ready, with the wait of section Moving-average decision or Table-mode
       decision
   * - Ready, and the context is selected for issue
     - Empty

Issue
~~~~~

A ready register whose event is live is eligible for issue. In each cycle one
eligible context is selected round robin with a pointer, in the same way as in
the idle monitor: the first eligible context in the order ``p``, ``p + 1``,
..., 19, 0, ..., ``p - 1``, after which the pointer moves to the context
after it. The pointer resets to 0.

A context selected in cycle ``x`` drives ``o_dec_ctx`` and ``o_dec_wait`` in
cycle ``x + 1``, and ``o_dec_valid`` is high in ``x + 1`` only if the event is
still live in ``x + 1``. ``o_dec_ctx`` and ``o_dec_wait`` hold their values in
cycles without a selection. A wait taken from ``i_fixed_delay`` is the value
of cycle ``x``. A decision is therefore never issued for a context that is no
longer idle, nor for a later event of the context. A register is emptied in
the cycle after its event ends, so it never carries a decision into the next
event. The tag is compared with ``i_ctx_tag`` at most five cycles after the
idle monitor took it, and the 2-bit tag cannot come round in that span
(section Flags and tags of the idle monitor). Every decision therefore
applies to the event whose entry computed it, however many events of the
context start and end within the decision latency.

A decision for a context that was selected but not live in ``x + 1`` is lost,
because its event has ended. Every waiting register receives a result or is
emptied, because every request yields a result, so no register waits
forever.

Policy changes
~~~~~~~~~~~~~~

The mode, ``i_conf_thresh``, ``i_fixed_delay`` and the bin edges are sampled
once per event, in cycle ``e + 1``. A write to them takes effect for the
entries that arrive after it. A decision already issued, a wait already
running in a sequencer, and a register already waiting for break-even are not
affected. The table mode also reads ``i_fixed_delay`` in the issue cycle for
its fixed-delay wait and in the exit cycle for its score, so a write to it
applies to table-mode decisions that have not yet been issued.

Reset
-----

The control reset empties every decision register and every record, clears
every score-armed bit, sets every chooser counter to 2 (trusted), clears
the break-even request and decision outputs, and returns the issue pointer to
0. After reset the four tables are cleared in parallel. In the ``n``-th
cycle after reset (``n = 0`` for the first cycle in which ``i_rst_n`` is
high), address ``n`` of every table is written with ``{0, 0}``, for ``n`` from
0 to 511. ``o_init_done`` is high from cycle 512. Entries and exits that
arrive during clearing follow the rules of the section Pattern table, and
their decisions are made normally.

Timing
------

The latencies inside the unit are listed below, with ``e`` the cycle in which
an entry arrives and ``x`` the cycle in which its break-even result arrives.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Step
     - Cycle
   * - Timers and ``i_now`` sampled, table read or trained
     - ``e``
   * - Mode, threshold, fixed delay and bin edges sampled
     - ``e + 1``
   * - Liveness checked, decision register written
     - ``e + 2``
   * - ``o_be_req`` (modes 4 and 5)
     - ``e + 3``
   * - Earliest ``o_dec_valid``, modes 0 to 3
     - ``e + 4``
   * - Register ready after a result
     - ``x + 1``
   * - Earliest ``o_dec_valid`` after a result
     - ``x + 2``

The decision target is 96 cycles from a change at the idle pins, for every
context, when all 16 cores become idle in one cycle. The budget for the
moving-average and table modes is given below, with ``t`` the cycle in which
the synchronized idle inputs change. The break-even unit guarantees that the
last result of such a burst of 20 requests, arriving one per cycle, is out no
later than 60 cycles after the first request.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Step
     - Cycles from the pins
   * - Synchronizers
     - 2
   * - Idle monitor, first and last entry issued
     - 6 and 25
   * - Break-even requests, first and last
     - 9 and 28
   * - Last break-even result
     - 69 at most
   * - Last decision
     - 71 at most

Modes 0 to 3 have their last decision at cycle 29. When the issue of ready
registers meets a burst of results, a decision can wait one cycle for each
ready register ahead of it. With all contexts in break-even modes at most one
result arrives per cycle and no decision waits.
