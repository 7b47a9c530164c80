L2 flush interface (pnc_flush_if)
=================================

One ``pnc_flush_if`` is placed per cluster L2. It decodes the L2's dirty-line
count, runs the four-phase flush handshake with abort on behalf of the L2's
sequencer, and watches the flush for progress. The sequencer asks for a flush
with a level (``i_go``) and sees completion, abort and error as pulses and a
busy level. ``o_l2_flush_req`` and ``o_l2_flush_abort`` are driven straight
from flops.

Ports
-----

The interface has the following ports. All are synchronous to ``i_clk``. The
two L2 inputs come from the synchronizer bank in ``pnc_rst_clk``.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_to_flush``
     - in
     - 16
     - Watchdog limit in units of 16 cycles, zero disables
   * - ``i_dirty_gray_s``
     - in
     - 17
     - Synchronized Gray-coded dirty count
   * - ``o_dirty``
     - out
     - 17
     - Decoded dirty count, registered
   * - ``i_go``
     - in
     - 1
     - Flush wanted (level from the sequencer)
   * - ``i_pause``
     - in
     - 1
     - Watchdog pause, high while the cluster PLL relocks
   * - ``o_busy``
     - out
     - 1
     - Handshake not at rest (``o_l2_flush_req`` high, or
       ``i_l2_flush_done_s`` high outside IDLE)
   * - ``o_done``
     - out
     - 1
     - One-cycle pulse when a flush completed normally
   * - ``o_error``
     - out
     - 1
     - One-cycle pulse when the watchdog expired or done was high at the
       request
   * - ``o_l2_flush_req``
     - out
     - 1
     - Flush request to the L2
   * - ``o_l2_flush_abort``
     - out
     - 1
     - Flush abort to the L2, only while the request is high
   * - ``i_l2_flush_done_s``
     - in
     - 1
     - Synchronized flush done from the L2

Dirty count
-----------

The L2 changes its count by at most one per ``i_clk`` cycle and presents it
Gray coded, so every synchronized sample is a count the L2 has held. The count
is decoded (bit 16 passes, each lower bit is the exclusive OR of its Gray bit
and the binary bit above it) and registered. ``o_dirty`` in cycle ``t + 1`` is
the decode of ``i_dirty_gray_s`` in cycle ``t``, so it trails the pins by three
cycles including the synchronizer. It resets to zero. The break-even unit and
the register file read ``o_dirty`` directly.

Flush handshake
---------------

The interface has four states. The request and abort outputs are functions
of the state alone.

.. list-table::
   :header-rows: 1
   :widths: 12 8 8 72

   * - State
     - req
     - abort
     - Leaves when
   * - IDLE
     - 0
     - 0
     - ``i_go`` high, done low and ``o_error`` low, to FLUSH
   * - FLUSH
     - 1
     - 0
     - done high, to DRAIN (normal completion). Otherwise ``i_go`` low or a
       watchdog expiry, to ABORT
   * - ABORT
     - 1
     - 1
     - done high, to DRAIN
   * - DRAIN
     - 0
     - 0
     - done low and ``i_go`` low, to IDLE

In this table done is ``i_l2_flush_done_s``, and every transition takes effect
at the end of the cycle in which its condition holds. When the conditions of
FLUSH meet in one cycle, done wins over ``i_go`` low, and ``i_go`` low wins
over the expiry. A flush whose done arrives in the same cycle as ``i_go``
falls therefore completes normally, and ``o_done`` pulses although ``i_go``
is low. The interface returns to IDLE only when ``i_go`` is low, so a
sequencer that holds ``i_go`` after a completion or an error never starts a
second flush by accident. A request is raised only after done has been seen
low, so a done left over from before a control reset is never taken for a
new one.

Done high at the request
~~~~~~~~~~~~~~~~~~~~~~~~

In IDLE the L2 owes nothing, so a done seen there was not caused by a
request. The interface keeps the value of ``i_go`` of the previous cycle,
which is 0 after reset, and ``i_go`` rises in a cycle in which it is high
and its previous value is low. When ``i_go`` rises in IDLE with done high,
the interface registers a protocol error in that cycle, and ``o_error`` is
high in the next cycle only. Done is taken as high at the request when it
is high in the cycle in which ``i_go`` rises, whether it was already high
before or rises in that same cycle. A done that is first seen high one
cycle later finds the interface in FLUSH and ends the flush normally, as
any done that rises after the request.

The protocol error raises neither the request nor the abort. The interface
stays in IDLE, and the transition to FLUSH is held off in the cycle of
``o_error``, so that a done that falls in that cycle cannot start a flush
that the sequencer has just given up. ``o_busy`` is low throughout, because
done is ignored in IDLE. A sequencer that keeps ``i_go`` high gets no
further error, and its request rises in the cycle after the first cycle
with done low and ``o_error`` low. Done high while ``i_go`` is already high
cannot occur in IDLE, because ``i_go`` high with done low leaves IDLE at
once.

Sequencer view
~~~~~~~~~~~~~~

The sequencer sees the following in each case. Cycle ``g`` is the first cycle
with ``i_go`` high in IDLE and done low, and cycle ``t`` is the first cycle in
which done is seen high in FLUSH or ABORT.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Outputs
   * - Normal flush
     - ``o_l2_flush_req`` and ``o_busy`` rise in ``g + 1``. The request falls
       in ``t + 1``, ``o_done`` is high in ``t + 2`` only, and ``o_busy``
       falls in the first cycle in which done is low again.
   * - Abort by ``i_go``
     - ``i_go`` low in cycle ``a`` while in FLUSH with done low raises
       ``o_l2_flush_abort`` in ``a + 1``, with the request still high. Both
       fall together in ``t + 1``. ``o_done`` does not pulse, and ``o_busy``
       falls when done falls.
   * - Watchdog expiry
     - ``o_error`` is high for one cycle, and if the interface was in FLUSH,
       ``o_l2_flush_abort`` rises in the same cycle. The handshake then ends
       as an abort. The sequencer sees ``o_error`` and no ``o_done``.
   * - Done held after a handshake
     - A done still high after a completion or an abort holds the interface
       in DRAIN and ``o_busy`` high until done falls. The watchdog counts
       while done is held, so a done that never falls produces ``o_error``
       after every ``16 x i_to_flush`` cycles.
   * - Done high at the request
     - ``i_go`` rises in cycle ``r`` in IDLE with done high. ``o_error`` is
       high in ``r + 1`` only, with ``o_busy`` low, the request stays low
       and ``o_done`` does not pulse.

``o_done`` means only that the L2 said done. The interface does not check the
count. The sequencer checks that ``o_dirty`` is zero (``i_dirty_zero`` of the
sequencer) in the cycle of ``o_done`` before it saves state. ``o_done`` comes
one cycle after the request falls, so that ``o_dirty`` in that cycle is the
decode of a sample taken one cycle after done was first seen. A count that
the L2 lowered no later than it raised done is therefore included, even when
the done and count synchronizers resolve one cycle apart.

Watchdog
--------

The watchdog measures how long the L2 owes a transition without progress.
A cycle counts when all of the following hold: the interface is not in
IDLE, the request and done differ (the L2 owes done rising or falling),
``i_pause`` is low, ``i_to_flush`` is not zero, and there is no progress. Progress in a cycle means that the decode
of ``i_dirty_gray_s`` is lower than ``o_dirty``, that is the count fell.

The count of counted cycles restarts at zero in every cycle in which the
interface is in IDLE, the request and done are equal, ``i_to_flush`` is
zero, or there is progress. It
holds in cycles that are paused without progress. The watchdog expires in the
cycle of the ``16 x i_to_flush``-th counted cycle since the last restart, and
the count restarts at the expiry. The limit is compared live, so a limit
lowered below the current count expires at the next multiple of 16 counted
cycles. ``o_error`` is high in the cycle after the expiry.

With no progress and no pause, the abort and ``o_error`` therefore rise
exactly ``16 x i_to_flush`` cycles after the request rose. An L2 that never
answers an abort, or never drops done, produces a further ``o_error`` pulse
after every ``16 x i_to_flush`` counted cycles. The request and abort stay high
until done is seen, as the protocol requires. ``o_error`` can therefore pulse
after ``i_go`` has fallen. A done that is high in IDLE is never counted,
because it is reported as a protocol error at the next rise of ``i_go``
instead. The sequencer takes ``o_error`` throughout its flush step, except in
a cycle in which it raises ``i_go``, so a handshake that does not come to
rest within the limit also ends the flush step. The sequencer drops
``i_go`` at ``o_done`` and at every ``o_error``, so a watchdog expiry with
``i_go`` high happens only in FLUSH and leaves the request high in the cycle
of ``o_error``. An ``o_error`` with ``i_go`` high and ``o_busy`` low is
therefore always the protocol error, which the sequencer logs as FLUSH_ERR.

Reset
-----

The control reset puts the interface in IDLE with the request and abort low,
clears the watchdog, ``o_done``, ``o_error`` and the previous value of
``i_go``, and sets ``o_dirty`` to zero.
The first decode is registered in the first cycle after reset.
