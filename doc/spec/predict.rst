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

With retention (R) enabled for the kind of a context, a decision also
carries the depth of the event, R or OFF, and the promotion wait of an R
entry, following the Decision section of the retention chapter. The depth
and promotion wait are kept by ``pnc_predict_depth``, which is placed inside
the unit. With R disabled every decision has the depth OFF and the waits and
cycles of release 1.0.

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
   * - ``i_ret_en``
     - in
     - 2
     - R enable of each kind (index 0 core, 1 L2), RET_CTRL.EN_CORE and EN_L2
   * - ``i_ret_deep``
     - in
     - 2
     - Default depth of each kind, 1 = OFF (RET_CTRL.DEPTH_CORE, DEPTH_L2)
   * - ``i_ret_promo_shift``
     - in
     - 2 x 4
     - Shift of ``T_x`` for PW of each kind (RET_CTRL.PROMO_SHIFT_CR, _L2)
   * - ``i_ret_promo_dis``
     - in
     - 2
     - No promotion for the kind (RET_CTRL.PROMO_DIS_CORE, _L2)
   * - ``i_ret_promo``
     - in
     - 2 x 16
     - Promotion constant PC of each kind (RET_PROMO), in ticks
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
   * - ``o_be_ret``
     - out
     - 1
     - R enable of the request, valid with ``o_be_req``
   * - ``i_be_valid``, ``i_be_ctx``
     - in
     - 1, 5
     - Break-even result strobe and its context
   * - ``i_be_tbe``, ``i_be_fallback``
     - in
     - 16, 16
     - Break-even time and fallback wait, in ticks
   * - ``i_be_tx``, ``i_be_tbe_ret``
     - in
     - 16, 16
     - ``T_x`` and ``T_be_ret`` of the result, in ticks
   * - ``i_core_tx``
     - in
     - 16
     - ``T_x`` of the cores in the active coefficient set, in ticks
   * - ``o_dec_valid``, ``o_dec_ctx``, ``o_dec_wait``
     - out
     - 1, 5, 16
     - Decision strobe, its context and its wait
   * - ``o_dec_deep``, ``o_dec_promo``
     - out
     - 1, 16
     - Depth of the decision (1 = OFF) and its promotion wait, in ticks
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
       the table, else ``i_fixed_delay`` or, for an exact event,
       ``WAIT_INF`` (section Table-mode decision)
   * - 6, 7
     - reserved
     - ``WAIT_INF``, as never

Modes 0 to 3 and the reserved codes decide without break-even. Mode 4 sends
one break-even request per entry and decides when its result arrives. Mode 5
decides when the result arrives only if the decision depends on it, and
otherwise decides at once (section Table-mode decision).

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
is taken as its duration. The decision starts in cycle ``e + 2`` from the
final prediction ``P``, the exact bit, and the chooser score ``s`` and the
short bit ``h`` of the context as registered at the start of that cycle
(section Chooser). The table is trusted when ``s`` is at least 1 and ``h``
is 0. The five cases are listed below, where "at once" means that the
register becomes ready in ``e + 2``, like a decision of modes 0 to 3.

.. list-table::
   :header-rows: 1
   :widths: 8 36 20 36

   * - Case
     - Condition in ``e + 2``
     - Break-even
     - Wait
   * - A
     - Exact, ``P > 0``
     - Request, wait
     - 0 if ``P >= T_be``, else ``WAIT_INF``
   * - B
     - Not exact, ``P`` absent or 0
     - None
     - ``i_fixed_delay``, at once
   * - C
     - Not exact, ``P > 0``, table trusted
     - Request, wait
     - 0 if ``P >= T_be``, else ``i_fixed_delay``
   * - D
     - Not exact, ``P > 0``, table not trusted
     - Request, no wait
     - ``i_fixed_delay``, at once
   * - E
     - Exact, ``P = 0``
     - None
     - ``WAIT_INF``, at once

An exact event shorter than ``T_be`` can never pay back power gating, so it
stays clock gated. An exact event with ``P = 0`` has a deadline that has
already passed. Otherwise the table mode follows the fixed-delay policy,
and it departs from that policy only to gate at once, when the table, the
moving average or a timer cap predicts a long event and the chooser trusts
that prediction. A decision that cannot be to gate at once does not wait for
break-even, because the sequencer starts its entry only on the decision and
the domain runs until then. A case D request serves only the chooser and the
short bit. Cases B and E are decided without ``T_be``, even for a
coefficient set that gives ``T_be = 0``.

Depth and promotion wait
------------------------

Sampling
~~~~~~~~

The R enable of an event is ``i_ret_en`` of its context's kind in cycle
``e + 1`` of its entry, like the mode. It is kept in the decision register
and sent as ``o_be_ret`` with the break-even request. With it 0, the
decision is that of release 1.0, with ``o_dec_deep`` = 1 and
``o_dec_promo`` = ``WAIT_INF``, whatever the mode. With it 1, the depth and
promotion wait follow the tables below. A depth of 1 is OFF and 0 is R, and a
promotion wait of ``WAIT_INF`` never ends.

The values in the tables are these, for the kind of the context:

* ``PC`` is ``i_ret_promo`` in cycle ``e + 1``, or ``WAIT_INF`` when
  ``i_ret_promo_dis`` is 1 in that cycle.
* ``PW`` is ``sat16(T_x << i_ret_promo_shift)``, or ``WAIT_INF`` when
  ``i_ret_promo_dis`` is 1. For a decision made when its break-even result
  arrives in cycle ``x``, ``T_x`` is ``i_be_tx`` and the shift and disable
  bit are those of cycle ``x``. For a core decided at once (table mode cases
  B, D and E), ``T_x`` is ``i_core_tx`` and the shift and disable bit are
  those of cycle ``e + 1``.
* ``FR`` is ``i_be_fallback`` of the result, which the break-even unit scales
  from ``T_be_ret`` for a request with ``o_be_ret`` set.
* ``T_be``, ``T_x`` and ``T_be_ret`` are ``i_be_tbe``, ``i_be_tx`` and
  ``i_be_tbe_ret`` of the result. Every compare is unsigned, on 16 bits.

Moving-average mode
~~~~~~~~~~~~~~~~~~~

The decision is made when the result arrives, by the first row of the table
below that applies.

=============================================  ======  =====  ==============
Condition on the prediction p                  Wait    Depth  Promotion wait
=============================================  ======  =====  ==============
Present, ``p >= T_be`` and ``p >= T_x``        0       1      ``WAIT_INF``
Present, ``p >= T_be_ret``                     0       0      PW
Otherwise                                      FR      0      PW
=============================================  ======  =====  ==============

Table mode
~~~~~~~~~~

The cases of section Table-mode decision keep their conditions, their
break-even requests and the cycles in which they decide. Their waits and
depths with R are given below. In cases A and C, ``G`` is ``P >= T_be`` and
``P >= T_x``, and ``N`` is ``P >= T_be_ret``.

====  ======================================  =====  ======================
Case  Wait                                    Depth  Promotion wait
====  ======================================  =====  ======================
A     0 if G or N, else ``WAIT_INF``          G      PW
B     ``i_fixed_delay``                       0      PC, a core PW
C     0 if G or N, else ``i_fixed_delay``     G      PW
D     ``i_fixed_delay``                       0      PC, a core PW
E     ``WAIT_INF``                            0      PC, a core PW
====  ======================================  =====  ======================

The chooser is not changed by R. Its gate bit ``g`` is still ``P >= T_be``,
and the score accounts only for gating at once against the fixed delay.

Other modes
~~~~~~~~~~~

In the modes 0 to 3 and the reserved codes the wait is that of the mode, the
depth is ``i_ret_deep`` of the kind in cycle ``e + 1`` and the promotion wait
is PC. These modes make no break-even request.

Chooser
-------

State
~~~~~

Each context keeps the chooser state listed below. None of it is visible to
software.

.. list-table::
   :header-rows: 1
   :widths: 18 12 12 58

   * - Field
     - Width
     - Reset
     - Meaning
   * - ``s``
     - 12
     - 0
     - Chooser score, two's complement, the table is trusted from 1 up
   * - ``h``
     - 1
     - 0
     - Short bit, the last event with a known ``T_be`` ended below it
   * - ``b``
     - 2
     - none
     - Break-even status of the current event: none, awaited (case D) or
       held (the value field holds ``T_be``)
   * - ``g``
     - 1
     - 0
     - Gate bit, ``P >= T_be`` for the event whose ``T_be`` is held

The score is the energy that gating at once would have saved over the
fixed delay on the context's recent events, in ticks of clock-gated minus
gated power, so one costly loss outweighs several small gains. It starts at
0, below the trust level, so a context gates at once only after its events
have shown a net saving. The short bit vetoes the immediate gate on the
event that follows an event shorter than its own break-even, as in a storm,
and such a vetoed event cannot add to the score. Table mode does not read
the storm demotion flag.

Updates
~~~~~~~

Every live entry written in cycle ``e + 2``, in any mode, sets ``b`` to
awaited in table-mode case D and to none otherwise, and clears ``g``. A
dropped entry leaves ``b`` and ``g`` as they are, which is none and 0 since
the exit of the context's previous event.

A break-even result for the context in cycle ``x`` is applied as follows,
unless an entry is written into the context's register or an exit of the
context arrives in the same cycle, in which case the result is ignored for
these fields.

* If the register is waiting in the table mode (cases A and C) and its event
  is live, it becomes ready as in section Decision registers. The value field
  takes ``T_be``, ``g`` becomes 1 if ``P >= T_be``, and ``b`` becomes held.
  A waiting register whose event is no longer live is emptied instead, and
  ``b`` stays none.
* Otherwise, if ``b`` is awaited, the value field takes ``T_be``, ``g``
  becomes 1 if ``P >= T_be`` with ``P`` taken from the value field, and ``b``
  becomes held, whether or not the event is still live. The state and wait
  source of the register do not change.
* Otherwise the result is ignored.

Every exit of the context in cycle ``e``, whatever the mode and whether or
not its record is valid, updates the state as follows, with ``T`` its
``i_evt_dur``, ``D`` the ``i_fixed_delay`` of cycle ``e``, and the exact bit
and value field of the decision register as the event's entry and result
left them.

* If ``b`` is held, ``h`` becomes 1 if ``T < T_be`` and 0 otherwise, with
  ``T_be`` the value field. If ``b`` is not held, ``h`` keeps its value.
* If ``b`` is held, ``g`` is 1 and the event is not exact, the event is
  scored and ``s`` changes as given below, using the value of ``h`` before
  this exit.
* ``b`` becomes none and ``g`` becomes 0.

A result for a request whose event has ended before the result arrived is
therefore not applied to the chooser, unless the context's next event is in
case A, C or D and is written before the result arrives. That event then
takes the earlier ``T_be``, as in section Break-even requests.

``h``, ``b`` and ``g`` take their new values in cycle ``e + 1`` of the exit,
and ``s`` in cycle ``e + 2``. The next entry of the context arrives after
its exit, so it is written no earlier than cycle ``e + 3`` of the exit and
sees every update. An exit is issued at least three cycles after the idle
flag of its event fell (section Timing of the idle monitor), so the event is
not live in the cycle of its exit and its own entry cannot be written then.
An entry write and an exit of one context therefore never meet in one
cycle.

Score
~~~~~

The score compares the two waits the event could have had, 0 and the fixed
delay ``D``, under the break-even accounting of the block, in which waiting
``W`` on an event of duration ``T`` costs ``T`` when ``T <= W`` and
``W + T_be`` otherwise (in units of clock-gated minus gated power). Gating at
once costs ``T_be``. A scored event is one whose prediction called for
gating at once, whether the chooser trusted it or not, so that an untrusted
context can earn trust. The saving ``d`` of gating at once is given in the
table below, as a signed number.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Saving ``d``
   * - ``T > D``
     - ``D``
   * - ``T <= D``
     - ``T - T_be``

If ``h`` is 1 and ``d`` is positive, ``d`` is taken as 0. The new score is
``s + d`` limited to the range -2048 to 2047. ``T``, ``D`` and ``T_be`` are
16-bit unsigned values and ``d`` is formed without overflow.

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

An entry in the moving-average mode, or in the table mode in cases A, C and
D, raises ``o_be_req`` with ``o_be_ctx`` for one cycle in cycle ``e + 3``,
provided the event is live in cycle ``e + 2``. An event is live in a cycle
when ``i_ctx_idle`` of its context is 1 and ``i_ctx_tag`` of its context
equals the event's tag in that cycle. An entry that is not live in ``e + 2``
is dropped: it sends no request and makes no decision, although its table
read and record stand. There is at most one request per cycle and no
backpressure.

Break-even results return in any order with ``i_be_ctx``. A result is used by
the decision register of its context if that register is waiting for
break-even (below) in the cycle of the result, or by the chooser state of the
context if its status ``b`` is awaited (section Chooser), and is ignored
otherwise. A result for a request that the break-even unit had already
started when a new request for the same context arrived can reach the
register or the chooser state of the newer event. The newer event then uses
a ``T_be`` computed up to one break-even latency earlier, and its own result
is ignored.
Such a result carries the values of the R enable that its chain ran with
(section Requests of the break-even chapter). The register decides with its
own R enable and the values of the result, and a cluster result without R
has ``T_x`` = ``WAIT_INF``, so such a cluster decision takes OFF at once only
for a prediction of 65535.

Decision registers
------------------

States
~~~~~~

Each context has one decision register with a state (empty, waiting for
break-even, ready), a 16-bit value, a wait source, a prediction-present bit,
a table bit (mode 5), an exact bit, the 2-bit tag of its event, and the R
enable, the depth and the 16-bit promotion wait of section Depth and
promotion wait. The value
holds the prediction while waiting. When ready it holds the wait in modes 0
to 4. In mode 5 the wait source selects the issued wait (0,
``i_fixed_delay`` or ``WAIT_INF``), and the value holds ``P`` until the
result and ``T_be`` after it, whatever the state. The updates of one cycle,
for one context, are applied in the order of the table below, and the first
that applies is the one that takes place. The chooser fields are updated as
in section Chooser.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Condition in cycle ``x``
     - Update
   * - A live entry of the context is in cycle ``e + 2 = x``
     - Mode 4, and mode 5 in cases A and C: waiting, with the prediction.
       Mode 5 in cases B and D: ready, with the prediction (any value if
       absent) and the wait source ``i_fixed_delay``. Mode 5 in case E:
       ready, with the wait source ``WAIT_INF``. Other modes: ready, with the
       wait of the mode. The tag, R enable, and the depth and promotion wait
       of a decision made at once are the entry's.
   * - The register is not empty and its event is not live
     - Empty
   * - Waiting, and a result for the context arrives
     - Ready, with the wait of section Moving-average decision or Table-mode
       decision, or with R the wait, depth and promotion wait of section
       Depth and promotion wait
   * - Ready, and the context is selected for issue
     - Empty

A result taken by a context whose ``b`` is awaited (case D) changes only the
value field and the chooser fields. It does so in addition to whichever
update of the table takes place in the same cycle.

Issue
~~~~~

A ready register whose event is live is eligible for issue. In each cycle one
eligible context is selected round robin with a pointer, in the same way as in
the idle monitor: the first eligible context in the order ``p``, ``p + 1``,
..., 19, 0, ..., ``p - 1``, after which the pointer moves to the context
after it. The pointer resets to 0.

A context selected in cycle ``x`` drives ``o_dec_ctx``, ``o_dec_wait``,
``o_dec_deep`` and ``o_dec_promo`` in cycle ``x + 1``, and ``o_dec_valid`` is
high in ``x + 1`` only if the event is still live in ``x + 1``. These four
outputs hold their values in cycles without a selection. A wait taken from ``i_fixed_delay`` is the value
of cycle ``x``. A decision is therefore never issued for a context that is no
longer idle, nor for a later event of the context. A register is emptied in
the cycle after its event ends, so it never carries a decision into the next
event. The tag is first compared with ``i_ctx_tag`` in cycle ``e + 2``, at
most five cycles after the idle monitor took it, and the 2-bit tag cannot
come round in that span (section Flags and tags of the idle monitor). From
then on the register compares it in every cycle and is emptied in the first
cycle in which the event is not live, so a later event with the same tag
never finds it. Every decision therefore applies to the event whose entry
computed it, however many events of the context start and end within the
decision latency.

A decision for a context that was selected but not live in ``x + 1`` is lost,
because its event has ended. Every waiting register receives a result or is
emptied, because every request yields a result, so no register waits
forever.

Policy changes
~~~~~~~~~~~~~~

The mode, ``i_conf_thresh`` and the bin edges are sampled once per event, in
cycle ``e + 1``, and so is ``i_fixed_delay`` in the fixed-delay mode. A write
to them takes effect for the entries that arrive after it. A decision
already issued, a wait already running in a sequencer, and a register
already waiting for break-even are not affected. The table mode is the
exception for ``i_fixed_delay``. It reads it in the issue cycle for its
fixed-delay wait and in the exit cycle for its score, so a write applies to
every table-mode decision not yet issued, including one waiting for
break-even, and to the score of every event that exits after the write,
even if its issued wait used the earlier value.

The R enable, the default depth and the promotion constant are sampled in
cycle ``e + 1`` as well, so a write to them takes effect for the entries that
arrive after it and leaves registers already written, and every issued
depth and promotion wait, alone. The shift and disable bit of PW are read
when PW is formed: in cycle ``e + 1`` for a core decided at once in the
table mode, and in the result cycle for a decision that waits for
break-even. A write to them therefore applies to every waiting decision of
its kind, and a disable bit written while a decision waits makes its
promotion wait ``WAIT_INF``.

The chooser state follows the event, not the current mode. The fields ``b``
and ``g`` are set by the table-mode entry of the event and by its result,
and the exit applies them even if the mode of the cluster has changed since.
An event that entered in another mode leaves ``b`` at none, so its exit
scores nothing and keeps ``h``. ``s`` and ``h`` are read only by table-mode
entries and keep their values while a cluster runs another mode.

Reset
-----

The control reset is synchronous. In every cycle in which ``i_rst_n`` is low,
each register of the unit takes its reset value and the event and result
inputs of that cycle have no effect. The reset empties every decision
register, every record and the entry pipeline, clears every score ``s``,
gate bit ``g`` and short bit ``h``, sets every break-even status ``b`` to
none, clears the break-even request and decision outputs, and returns the
issue pointer to 0. ``o_be_ret`` resets to 0, ``o_dec_deep`` to 1 and
``o_dec_promo`` to ``WAIT_INF``, and every decision register to R disabled. An entry for which ``i_rst_n`` is low in any of the
cycles ``e`` to ``e + 2`` therefore makes no request, no decision and no
valid record, and an exit in a reset cycle trains nothing and scores
nothing.

The idle monitor and the break-even unit share the control reset. The
break-even unit discards its requests in flight, so no result of a request
made before the reset arrives after it, and a request output in a reset
cycle is ignored there. An event that is in progress when the reset ends has
no decision register, and is never decided. The idle monitor clears its idle
flags, so a core that is still idle and awake after the reset starts a new
event, with its own entry and decision (section Core contexts of the idle
monitor). After reset the four tables are cleared in parallel. In the ``n``-th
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
   * - Mode, threshold, fixed delay, bin edges, R enable, default depth and
       PC sampled
     - ``e + 1``
   * - Liveness checked, decision register written
     - ``e + 2``
   * - ``o_be_req`` and ``o_be_ret`` (mode 4, mode 5 cases A, C and D)
     - ``e + 3``
   * - Earliest ``o_dec_valid``, modes 0 to 3, mode 5 cases B, D and E
     - ``e + 4``
   * - Register ready after a result
     - ``x + 1``
   * - Earliest ``o_dec_valid`` after a result
     - ``x + 2``

The decision target is 96 cycles from a change at the idle pins, for every
context, when all 16 cores become idle in one cycle. The budget for the
moving-average and table modes is given below, with ``t`` the cycle in which
the synchronized idle inputs change. It holds with both datapath clients
requesting in every cycle and with any commit of the break-even coefficients.
The break-even unit delivers the last result of such a burst of 20 requests,
arriving one per cycle, no later than 76 cycles after the first request
(section Latency under load of the break-even chapter), and a commit never
delays it.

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
     - 85 at most
   * - Last decision
     - 87 at most

With R enabled for the L2s, the break-even unit delivers the last result of
the burst no later than 79 cycles after the first request, so the last result
is at cycle 88 and the last decision at cycle 90. Without client requests the
figures are 60 and 63 cycles, and the last decision comes at cycle 71, or 74
with R.

Modes 0 to 3 have their last decision at cycle 29. When the issue of ready
registers meets a burst of results, a decision can wait for ready registers
ahead of it, but the last decision is never more than two cycles after the
last result. In the table mode the registers of cases B, D and E become ready
without a result, no later than cycle 28. Take the last cycle ``f`` in which
a context is selected, and the first cycle ``s`` of the run of cycles up to
``f`` in each of which some register is eligible. One register is selected in
every cycle of the run, and each became ready in the run, because none was
eligible in cycle ``s - 1``. If ``s`` is at most 28, the run holds at most
the 20 registers of the burst, so ``f`` is at most 47. Otherwise every
register of the run became ready after a result, at most one per cycle, and
the run ends no later than the last of them, so ``f`` is no later than the
cycle after the last result. The decision is out in ``f + 1``, at cycle 87 at
most, or 90 with R, within the target of 96.

