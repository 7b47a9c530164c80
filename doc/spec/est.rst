Power estimation and sensor front end (pnc_power_est, pnc_sensor)
==================================================================

``pnc_power_est`` estimates the energy of every domain from its activity
events and from a leakage table, over windows of 16 us to 4 ms on the
microsecond time base. It keeps a 64-bit running energy counter per domain
and for the package, and gives the capping loop the package power of the
last window. ``pnc_sensor`` turns the 16 thermal sensor readings into one
temperature per rail and flags sensors that stopped reporting. Its outputs
are shared by the estimate (leakage temperature bucket) and by ``pnc_cap``.

The estimate works in three stages.

#. Counting. Every activity pulse and every leaking tick of a domain is
   counted in a 7-bit counter. A drain visits the counters of one domain half
   every second cycle and adds them into a window count held in a two-bank
   register file, one bank per window, so that no event is lost or counted
   twice.
#. Processing. While the next window is counted, every count of the closed
   window is multiplied by its weight or leakage entry on the shared datapath
   (client ``DP_EST``), and the products of each domain are summed into its
   window energy.
#. Accounting. The window energy of each domain is added to its running
   counter and to the package counter, with 64-bit adds split into 32-bit
   halves and a registered carry, and the package window energy gives the
   package power.

Throughout this section cycle 0 is the first cycle in which ``i_rst_n`` is
high after a reset, and the cycles of a rule are counted from it.

Ports
-----

The estimation unit has the following ports. All are synchronous to
``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 24 6 16 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous control reset, active low
   * - ``i_tick``
     - in
     - 1
     - One-cycle pulse per 1 us tick
   * - ``i_window_log2``
     - in
     - 4
     - Window code k, window of 16 x 2^k ticks (EST_CTRL.WINDOW)
   * - ``i_act_weight``
     - in
     - 4 x 4 x 12
     - Weight of kind k and class c, Q8.4 energy units per event
   * - ``i_energy_clear``
     - in
     - 1
     - Pulse, clears every running energy counter
   * - ``i_energy_sel``, ``i_energy_sel_wr``
     - in
     - 5, 1
     - Domain of the snapshot and its one-cycle capture request
   * - ``i_dom_activity``
     - in
     - 27 x 4
     - One-cycle event pulses of each domain and class, from a flop
   * - ``i_dom_state``
     - in
     - 27 x 5
     - Sequencer state of each domain (``seq_state_e``)
   * - ``i_rail_vid``
     - in
     - 6 x 8
     - Settled VID of each rail (RAIL_VID)
   * - ``i_rail_temp``, ``i_rail_temp_valid``
     - in
     - 6 x 10, 6
     - Rail temperatures from ``pnc_sensor``
   * - ``i_dom_ret``, ``i_dom_down``
     - in
     - 27, 27
     - Retained (``o_ret``) and down (``o_down``) of each sequencer, bits 0
       to 19 used
   * - ``i_ret_leak``
     - in
     - 2 x 16
     - Retention leakage of kind k, core 0 and L2 1 (RET_LEAK)
   * - ``o_leak_rd_en``, ``o_leak_rd_addr``
     - out
     - 1, 8
     - Read of the leakage table held by ``pnc_regs``
   * - ``i_leak_rd_data``
     - in
     - 16
     - Leakage entry, valid the cycle after ``o_leak_rd_en``
   * - ``o_dp_req``, ``o_dp_op``
     - out
     - 1, ``dp_op_t``
     - Datapath request and operation, held until granted
   * - ``i_dp_gnt``, ``i_dp_res_valid``, ``i_dp_res``
     - in
     - 1, 1, 32
     - Grant, result strobe and result of the datapath
   * - ``o_pkg_power``, ``o_pkg_power_valid``
     - out
     - 32, 1
     - Package power of the last window, and its one-cycle update strobe
   * - ``o_pkg_energy``
     - out
     - 64
     - Package running energy
   * - ``o_energy_snap``, ``o_energy_snap_valid``
     - out
     - 64, 1
     - Snapshot of the selected domain's running energy, and its ready level

The sensor front end has the following ports, also synchronous to ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 24 6 16 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_rst_n``, ``i_tick``
     - in
     - 1, 1
     - Synchronous control reset, active low, and the tick pulse
   * - ``i_sensor_temp``, ``i_sensor_valid``
     - in
     - 16 x 10, 16
     - Sensor readings and their valid strobes
   * - ``i_sensor_map``
     - in
     - 16 x 3
     - Rail of each sensor, values 6 and 7 map to no rail
   * - ``i_stale_ticks``
     - in
     - 16
     - Ticks without a valid reading before a sensor is stale, 0 disables
   * - ``o_rail_temp``, ``o_rail_temp_valid``
     - out
     - 6 x 10, 6
     - Highest usable reading of each rail, and whether there is one
   * - ``o_sensor_stale``
     - out
     - 16
     - Sensor s is stale
   * - ``o_rail_lost``
     - out
     - 6
     - Rail r has no mapped sensor that is not stale

Number formats
--------------

The energy unit (EU) is the least significant bit of every running energy
counter. Firmware chooses its physical value through the weights and the
leakage table. Every value below is an unsigned integer or fixed-point
number, and every ``>>`` is a floor division by a power of two.

.. list-table::
   :header-rows: 1
   :widths: 28 10 16 46

   * - Quantity
     - Width
     - Format
     - Meaning
   * - Weight ``W[k][c]``
     - 12
     - Q8.4
     - EU per event of class c in a domain of kind k
   * - Leakage entry ``L[k][v][t]``
     - 16
     - integer
     - EU per tick of one powered domain of kind k
   * - Class count ``n[d][c]``
     - 22
     - integer
     - Events of class c in domain d in a window, saturating at 2^22 - 1
   * - Leaking ticks ``m[d]``
     - 13
     - integer
     - Ticks in which domain d leaked, at most 4,204
   * - Retention leakage ``R[k]``
     - 16
     - integer
     - EU per tick of one retained domain of kind k (0 or 1)
   * - Retained ticks ``r[d]``
     - 13
     - integer
     - Ticks in which core or L2 d was retained, at most 4,204
   * - Domain window energy ``E[d]``
     - 33
     - integer
     - EU of domain d in one window
   * - Package window energy ``P``
     - 38
     - integer
     - Sum of ``E[d]`` over the 27 domains
   * - Package power
     - 32
     - integer
     - EU per tick, in the unit of CAP_LIMIT
   * - Running energy
     - 64
     - integer
     - EU, wrapping modulo 2^64

Window energy
-------------

For domain d of kind k (``dom_kind``) on rail r (``dom_rail``), the energy
of a window is

::

   E[d] = sum over c = 0..3 of ((n[d][c] * W[k][c]) >> 4)
        + m[d] * L[k][v][t]
        + r[d] * R[k]

where ``v`` is ``VID[7:5]`` of rail r and ``t`` is ``TEMP[9:7]`` of rail r,
or 7 when the rail temperature is not valid, both sampled in the flip cycle
that ends the window (section Windows). The term ``r[d] * R[k]`` exists
for the cores and L2s (domains 0 to 19) only, and is 0 for the others. The
four class terms are floored separately. No term or sum saturates: a class
term is below 2^30, the leakage and retention terms below 2^29 and ``E[d]``
below 2^33.

The weights are read from ``i_act_weight`` and the leakage entries from the
table while the window is processed, which is during the next window
(section Processing). A weight is taken in the first cycle of the request of
its operation and held until the grant, and a leakage entry and ``R[k]``
(``i_ret_leak``) when their row is read. A weight or table entry written by firmware during the processing of a
window is therefore used by the operations requested after the write.

The package window energy is ``P = sum over d of E[d]``, and the package
power of the window is

::

   power = min( P >> (4 + k), 2^32 - 1 )

with k the window code of that window, so the power is the mean number of EU
per tick over the window. The capping loop compares CAP_LIMIT with this
value.

Domain states
-------------

A domain leaks in a tick when its sequencer state in the tick cycle is one
in which its switches are closed. The table below gives the mapping. Every
activity pulse is counted whatever the state, so a clock-gated domain, which
raises no activity, adds leakage only. A retained domain leaks at its own
rate instead (section Retained ticks).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Class
     - States (``i_dom_state``)
   * - Powered, clock on
     - X_RST, X_RESTORE, X_ISO, X_QUIESCE, RUN, N_HOLD, N_QUIESCE, N_FLUSH,
       N_SAVE, N_ISO, N_RST, A_UNWIND, X_RRESTORE
   * - Powered, clock gated
     - X_CLK, N_CLKGATE, N_WAIT, X_HOLD, N_RETAIN, R_FAULT
   * - Power gated (no leakage from the table)
     - OFF, X_SEG, N_SWOFF, FAULT, RET, R_LOST, and the unused encodings 25
       to 31

A domain is leaking in a tick when it is in one of the first two classes.
X_SEG and N_SWOFF count as power gated because the switches are still
opening or closing.

Retained ticks
~~~~~~~~~~~~~~

Core or L2 d (0 to 19) is retained in a tick when ``i_dom_ret[d]`` and
``i_dom_down[d]`` are both high in the tick cycle. The sequencer has both
high in RET, and in FAULT after a switch-off timeout of a retention entry.
Its states there are power gated, so a tick is never both leaking and
retained. Bits 20 to 26 of both inputs are ignored. With retention disabled
no domain is ever retained, and every rule of this chapter gives the
figures of release 1.0.

Counting and drain
------------------

Counters
~~~~~~~~

Each domain has four class counters and one leak counter, 7 bits each, and
each core and L2 one retention counter of 7 bits more. A
class counter counts the cycles in which ``i_dom_activity[d][c]`` is high.
The input must come straight from a flop, because it feeds the counter's
increment. In the block it is the activity register of ``pnc_top``, so a
pulse on the ``i_dom_activity`` pins in cycle t is an event of cycle t + 1
for every rule of this section.
The leak counter counts the cycles in which ``i_tick`` is high and the
domain is leaking, and the retention counter the cycles in which ``i_tick``
is high and the domain is retained. The counters are cleared by reset and
count from cycle 0.

Rows and banks
~~~~~~~~~~~~~~

The window counts are held in a one-read, one-write register file
(``pnc_rf_1r1w``) of 108 rows of 57 bits. Row ``54b + 2d + h`` belongs to
bank b (0 or 1), domain d and half h. The contents of a row are given in the
table below.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Half
     - Bits 56:44
     - Bits 43:22
     - Bits 21:0
   * - 0
     - ``m[d]``
     - ``n[d][1]``
     - ``n[d][0]``
   * - 1
     - ``r[d]``, 0 for d >= 20
     - ``n[d][3]``
     - ``n[d][2]``

The row index ``q = 2d + h`` (0 to 53) names a row pair, one row in each
bank. The retention counter of domain d belongs to row pair 2d + 1 and is
drained into its top field, so a retained tick follows the drain and window
rules below like every other event of that row pair.

Drain schedule
~~~~~~~~~~~~~~

The drain runs in sweeps of 108 cycles. Sweep j starts in cycle
``S(j) = 108 j`` and visits row pair q in cycle ``108 j + 2q``, an even
cycle. Odd cycles are left to the processing reads.

In a visit cycle, the values that the counters of row pair q hold (the
events of the cycles before the visit cycle, back to the previous visit cycle
included) are taken, and the counters restart, counting an event of the
visit cycle itself. The taken values are added to the row of the bank of the
sweep's window, with saturation of each field, and written back the cycle
after. In the first sweep of a window the taken values overwrite the row
instead, so no clearing of the banks is needed, and the register file is
not read.

Because a counter is visited every 108 cycles and counts at most one event
per cycle, it never holds more than 108, and no event is lost at any rate.

Windows
-------

Window length
~~~~~~~~~~~~~

A window is ``N = 16 x 2^k`` ticks long, with ``k = i_window_log2`` clamped
to 8 (codes 9 to 15 act as 8), so N runs from 16 to 4096 ticks. The code of
window 0 is sampled in cycle 0, and the code of window n + 1 in the boundary
tick cycle of window n. Window 0 starts in cycle 0. The boundary tick of a
window is the N-th cycle with ``i_tick`` high counted from the window start,
and the next window starts in the cycle after it. A change of EST_CTRL.WINDOW
takes effect at the next boundary.

Boundary rule
~~~~~~~~~~~~~

Let the boundary tick of window n be in cycle B. The closing sweep of window
n is the first sweep that starts after B (``S(j) > B``). It drains into the
bank of window n, like the sweeps before it. Window n + 1 gets the other bank
and starts draining with the sweep after the closing sweep, ``S(j + 1)``,
which is the bank flip.

An event is drained by the first visit of its row pair after the event's
cycle, and belongs to the window of that visit's sweep. So every event up to
and including the boundary tick cycle belongs to window n, and so do the
events of row pair q in the cycles from B + 1 up to, but not including, its
visit in the closing sweep. Every event is counted in exactly one window. At
480 cycles per tick the closing sweep ends before the next tick, so a window
then holds exactly its N ticks of leakage.

Bank 0 holds window 0 and the banks alternate from there. The rail VID and
temperature buckets ``v`` and ``t`` of window n are sampled in its flip
cycle ``S(j + 1)``, where processing starts.

Flip deferral
~~~~~~~~~~~~~

The bank of window n + 1 still holds window n − 1 until that window has
been processed. Processing of window n − 1 has finished once its
``o_pkg_power_valid`` pulse has been given. If that pulse has not come by the
last cycle of the closing sweep, the flip waits. Sweep j + 1 and as many
further sweeps as needed also drain into the bank of window n, and the flip
happens at the start of the first sweep that begins after the processing has
finished. Window n then holds the events of the extra sweeps, and its power
is still divided by its nominal N. A boundary tick that comes while an
earlier window is still closing makes the window after the flip a closing
window at once.

A boundary is pending from its cycle until its window starts closing, which
is at the next sweep start, or at the flip for a boundary that came while an
earlier window was closing. A boundary that comes while another one is
pending is merged. It ends no window, its events stay in the pending
window, the tick count restarts and the code of the next window is sampled
as at any boundary. The pending window keeps the code of its own N for its
power. Boundaries merge only while flips are deferred, or with fewer than 7
cycles per tick.

The deferral is bounded because processing is. Processing ends at most 3,681
cycles after its flip under any break-even load (section Processing), so a
deferred flip comes at most 3,789 cycles after the flip before it. No flip is
deferred while ticks are at least 237 cycles apart, which includes the
specification's 480 cycles per tick, whatever the break-even load. With the
datapath free of break-even work and retained ticks, processing takes at most
230 cycles, and no flip is deferred while ticks are at least 33 cycles apart.

At any tick rate a window whose flip was not deferred therefore holds at most
``N + 108`` ticks, and a deferred one at most 3,789, so no window holds more
than 4,204. The leaking and retained tick fields of 13 bits hold this without
saturation. A window holds
at most ``N x C + 108`` cycles of events, with C the control cycles per tick,
so the class counts saturate only above 1,023 cycles per tick.

Processing
----------

Processing of window n starts in the cycle of the flip that ends it. The
domains are processed in order 0 to 26. Each domain takes two register file
reads in odd cycles (row pair 2d + 1, then 2d, in the bank of window n), one
read of the leakage table together with the second row read, and five
datapath operations in the order below, or six for a core or L2 with
``r[d]`` other than 0. A row is read in the first odd cycle in which at most
one operation of the row before it is still waiting. The row and its leakage
entry are taken in the cycle after the read when that operation has been
granted by then. Otherwise they are parked in a row buffer and taken in the
cycle after its grant. Every row is read exactly once per window.

.. list-table::
   :header-rows: 1
   :widths: 10 22 22 10 8 28

   * - Op
     - a
     - b
     - shift
     - c
     - Result
   * - 0
     - ``n[d][2]``
     - ``W[k][2]``
     - 4
     - 0
     - class 2 term
   * - 1
     - ``n[d][3]``
     - ``W[k][3]``
     - 4
     - 0
     - class 3 term
   * - R
     - ``r[d]``
     - ``R[k]``
     - 0
     - 0
     - retention term, only when ``r[d]`` is not 0
   * - 2
     - ``n[d][0]``
     - ``W[k][0]``
     - 4
     - 0
     - class 0 term
   * - 3
     - ``n[d][1]``
     - ``W[k][1]``
     - 4
     - 0
     - class 1 term
   * - 4
     - ``m[d]``
     - ``L[k][v][t]``
     - 0
     - 0
     - leakage term

The leakage read uses address ``64k + 8v + t`` on ``o_leak_rd_addr``.
``R[k]`` is taken from ``i_ret_leak`` in the cycle after the read of row
pair 2d + 1, when that row is captured, and holds until the retention
operation is granted. The results return in grant order and are summed into
``E[d]``. Operations 0 to 4 of every domain issue even when their counts are
0, and operation R issues only when ``r[d]`` is not 0, so a window without
retained ticks takes exactly five datapath slots per domain, as in release
1.0. With no break-even work a domain takes 8 cycles, and
``o_pkg_power_valid`` comes at most 230 cycles after the flip. Each slot
taken by break-even or by operation R can delay it by up to two more cycles,
so a window in which all 20 cores and L2s were retained ends at most 270
cycles after the flip.

Under break-even load every operation is granted at most 22 cycles after its
request rises (break-even chapter, section Client share). The next operation
of a row is requested in the cycle after a grant, and the first operation of
a row at most 3 cycles after the last grant of the row before, or 3 cycles
after the flip for the first row. The 54 rows and at most 155 operations
therefore take at most ``155 x 23 + 54 x 2 = 3,673`` cycles to their last
grant, and ``o_pkg_power_valid`` comes at most 3,681 cycles after the flip.

Running energy
--------------

Domain counters
~~~~~~~~~~~~~~~

When the fifth result of domain d has returned, ``E[d]`` is added to the
running energy of domain d, held in two register files of 27 words of 32
bits (low and high halves), and to the package running energy, held in
flops. Each 64-bit add takes the low half in one cycle and the high half with
the registered carry in the next, and both halves are written in the same
cycle, so a counter is never seen with one half updated. The package counter
therefore always equals the sum of the domain counters modulo 2^64, and
``o_pkg_energy`` is a coherent 64-bit value in every cycle.

Package power
~~~~~~~~~~~~~

The window energies of the 27 domains are also summed into ``P``.
``o_pkg_power`` takes the power of the window, and ``o_pkg_power_valid`` is
high for one cycle, in the first cycle in which ``o_pkg_energy`` includes
domain 26 of the window. ``o_pkg_power`` holds its value until the next window.

Snapshot
~~~~~~~~

A cycle with ``i_energy_sel_wr`` high requests a snapshot of domain
``i_energy_sel``. ``o_energy_snap_valid`` is low from the next cycle until
the snapshot is in ``o_energy_snap``, and then high until the next request.
The snapshot is ready at most 7 cycles after the request cycle. For a domain
number of 27 to 31 the snapshot is 0. The snapshot is the domain's running
energy either before or after an update that is in progress while it is
taken, never a mix of the two. A request in the cycle in which a snapshot is
being taken restarts the capture for the new domain.

Clear
~~~~~

A cycle with ``i_energy_clear`` high clears the package counter and every
domain counter, which read 0 from the next cycle. A domain update that is in
progress in the clear cycle is dropped from the domain and from the package
counter, and every later update adds to zero. The clear does not change the
window counts, ``E[d]``, ``P`` or the package power. The domain counters are
cleared through one flag per domain, set by the clear and by reset, which
makes the next update treat the stored value as 0, so the clear takes one
cycle.

Sensor front end
----------------

Per-sensor state
~~~~~~~~~~~~~~~~

Each sensor s keeps its last valid reading, a seen flag, a registered copy
of its valid strobe, an age in ticks (16 bits, saturating at 65535) and a
stale flag. Reset clears all five. At the end of a cycle t with
``i_sensor_valid[s]`` high, the reading of cycle t is taken and the seen flag
is set. The strobe is registered at the end of every cycle, and the age
follows the registered strobe, so that the strobe pin feeds no counter or
compare. In cycle t + 1, with the registered strobe high, the age restarts at
0. In every other cycle the age counts when ``i_tick`` is high.

``o_sensor_stale[s]`` is a flop. In every cycle it takes the value
``(T != 0) && (age' >= T)``, where ``T`` is ``i_stale_ticks`` of that cycle
and ``age'`` is the age after the cycle's update. A sensor that has never
reported becomes stale T ticks after reset. A valid reading in cycle t clears
the stale flag from cycle t + 2, while the new reading is in the sensor's
state from cycle t + 1. A sensor is usable when it has been seen and is not
stale.

Rail temperature
~~~~~~~~~~~~~~~~

A scan visits sensor s in every cycle c with ``c mod 16 = s``. In that
cycle, when sensor s is usable and ``i_sensor_map[s]`` is a rail (0 to 5),
its reading enters the running maximum of that rail. At the end of the cycle
that visits sensor 15, every rail's running maximum and its valid flag are
loaded into ``o_rail_temp`` and ``o_rail_temp_valid``, and the running values
restart empty. The outputs therefore change only at the start of cycles
16, 32, 48 and so on. A rail with no usable mapped sensor in a scan has
``o_rail_temp_valid`` low and ``o_rail_temp`` 0. The outputs are 0 after
reset.

Lost rails
~~~~~~~~~~

The same scan finds the rails that have lost every sensor. Each rail keeps a
fresh flag, which is set in the cycle that visits sensor s when
``i_sensor_map[s]`` is the rail and the stale flag of sensor s is low in that
cycle. At the end of the cycle that visits sensor 15, ``o_rail_lost[r]`` is
loaded with ``(T != 0) && !fresh[r]``, where ``T`` is ``i_stale_ticks`` of
that cycle and ``fresh[r]`` includes the visit of that cycle, and the fresh
flags restart clear. ``o_rail_lost`` therefore changes together with
``o_rail_temp_valid``, and it is 0 after reset.

A rail is lost when every sensor mapped to it was stale at its visit, or when
no sensor is mapped to it. A usable sensor is never stale, so a lost rail
always has ``o_rail_temp_valid`` low. The opposite does not hold. A rail
whose mapped sensors have not reported since the reset, and are not yet
stale, has no valid temperature and is not lost. The cases below follow from
the rule and need no logic of their own.

- After a control reset every age starts at 0, so a sensor that never
  reports goes stale T ticks after the reset, and a rail with a mapped sensor
  cannot be lost before then. The reset value of SENSOR_MAP maps sensors to
  every rail, so no rail is lost during boot while its sensors report within
  T ticks.
- A rail becomes lost at the end of the first scan in which the last of its
  mapped sensors is seen stale, at most 32 cycles after that stale flag
  rises. It stops being lost at the end of the first scan that visits one of
  its mapped sensors from cycle t + 2 on, where t is the cycle of a valid
  reading, so at most 33 cycles after the reading.
- With ``T = 0`` no sensor is stale and no rail is ever lost, which turns the
  fail-safe off along with the stale flags.
- ``i_sensor_map`` is read at every visit. A write that leaves a rail with no
  mapped sensor makes it lost at the next scan end. Firmware that moves
  sensors between rails with two register writes should order them so that no
  rail is left without a sensor in between. A sensor that is moved keeps its
  age, reading and stale flag.
- The age counts ``i_tick``, which is high once at the wake from package
  sleep whatever the length of the sleep. A sleep adds one tick to every age,
  so a wake makes a rail lost only when its sensors were already one tick
  from stale.

Reset
-----

A control reset clears every counter, the drain and window state, the
processing state, the package counter and power, the snapshot and its valid,
and sets the cleared flag of every domain counter, so the register file
contents need no initialization. Window 0 begins in cycle 0 with bank 0.
No activity pulse, tick or sensor reading is taken while reset is asserted,
and operations in flight on the datapath are discarded by its own reset.
Events in cycle 0 are counted.

Timing
------

The longest paths are the 22-bit saturating add of the drain, the 32-bit
halves of the running energy adds and the 38-bit package window sum, each in
a stage of its own. All multiplies run on the shared datapath.
