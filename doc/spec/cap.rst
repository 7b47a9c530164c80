Power capping, thermal limits and current throttle (pnc_cap)
============================================================

``pnc_cap`` sets a frequency ceiling for each of the seven PLLs and drives
the two limit outputs of the block. Three functions share the unit. A PI loop
runs one step per estimation window on package power against the firmware
limit and turns its output, a ceiling fraction, into a frequency word per
capped PLL on the shared datapath. A thermal controller keeps a ceiling
P-state per rail from the rail temperatures of the sensor front end, and
raises the sticky critical trip, and holds a rail that has lost every sensor
at or below a fail-safe P-state. A current throttle sums the weighted
activity of each cluster's cores over a sliding window of 8 cycles and
drives the cluster's throttle output. The ceiling of a PLL is the lower of
its power-cap ceiling and its thermal ceiling, and ``pnc_dvfs`` applies it
with its ordered voltage and frequency steps.

Every arithmetic rule below is stated on unsigned or signed integers with
exact sums and products. ``>>`` is a floor division of a non-negative
integer by a power of two, ``|x|`` is the magnitude and ``sgn(x)`` is -1, 0
or 1. Cycle ``t + n`` is n control cycles after cycle ``t``, and a register
written at the end of cycle ``t`` shows its new value in cycle ``t + 1``.

Ports
-----

The ports are listed in the table below. All are synchronous to ``i_clk``.
The configuration inputs come from the register fields named in the last
column and are read live unless a rule says that they are sampled.

===================== ===== ===================== =============================================
Port                  Dir   Width                 Function
===================== ===== ===================== =============================================
i_clk                 in    1                     Control clock
i_rst_n               in    1                     Synchronized control reset, active low
i_tick                in    1                     One-cycle pulse per 1 us tick
i_cap_en              in    1                     CAP_CTRL.EN
i_cap_pll_mask        in    7                     CAP_CTRL.PLL_MASK
i_power_limit         in    16                    CAP_LIMIT.LIMIT
i_pi_kp               in    12                    CAP_PI.KP
i_pi_ki               in    12                    CAP_PI.KI
i_pi_band             in    8                     CAP_STEP.BAND
i_cap_min_step        in    12                    CAP_STEP.MIN_STEP
i_therm_hot           in    10                    THERM_LEVEL.HOT
i_therm_hyst          in    10                    THERM_CTRL.HYST
i_therm_crit          in    10                    THERM_LEVEL.CRIT
i_therm_interval      in    16                    THERM_CTRL.INTERVAL, ticks
i_therm_failsafe      in    3                     THERM_CTRL.FAILSAFE
i_cur_weight          in    4 x 6                 CUR_WEIGHT, by activity class
i_cur_limit           in    4 x 12                CUR_LIMIT, by cluster
i_cur_hyst            in    12                    CUR_HYST.HYST
i_pstate              in    7 x 8 x ``pstate_t``  P-state tables
i_pkg_power           in    32                    Package power of the last window
i_pkg_power_valid     in    1                     Pulse when ``i_pkg_power`` is final
i_rail_temp           in    6 x 10                Rail temperature
i_rail_temp_valid     in    6                     Rail temperature is valid
i_sensor_stale        in    16                    Sensor is stale
i_rail_lost           in    6                     Rail has no sensor that is not stale
i_core_activity       in    16 x 4                Registered core activity pulses, by class
i_pll_relock          in    7                     PLL update in progress (``pnc_dvfs``)
i_rail_vid            in    6 x 8                 Settled rail VID (``pnc_dvfs``)
o_ceiling             out   7 x 12                Frequency ceiling per PLL
o_therm_pstate        out   6 x 3                 Thermal ceiling P-state per rail
o_therm_lost          out   6                     Rail is lost (THERM_STATUS.LOST)
o_cap_frac            out   16                    Ceiling fraction, Q0.16
o_cap_sat             out   1                     The cap is saturated
o_cap_hold            out   1                     The next step of the loop holds
o_thermal_trip        out   1                     Sticky critical trip
o_cluster_throttle    out   4                     Throttle per cluster
o_dp_req, o_dp_op     out   1, ``dp_op_t``        Datapath request of client DP_CAP
i_dp_gnt              in    1                     Datapath grant
i_dp_res_valid        in    1                     Datapath result strobe of DP_CAP
i_dp_res              in    32                    Datapath result
o_evt_valid           out   1                     Limits event pending
o_evt_code            out   5                     Pending event code (``evt_code_e``)
o_evt_arg             out   3                     Pending event argument, a rail or 0
i_evt_ack             in    1                     The log has taken the pending event
o_irq_trip            out   1                     Interrupt set pulse, IRQ bit TRIP
o_irq_hot             out   1                     Interrupt set pulse, IRQ bit HOT
o_irq_cap_sat         out   1                     Interrupt set pulse, IRQ bit CAP_SAT
o_irq_stale           out   1                     Interrupt set pulse, IRQ bit STALE
===================== ===== ===================== =============================================

Every output comes straight from a flop, apart from ``o_dp_req`` and
``o_dp_op``, which are decoded from the step registers of the loop. The
``b`` operand of a SCALE operation is the top word of the P-state table,
read live, and no other output depends combinationally on an input.

Rails and PLLs
~~~~~~~~~~~~~~

The thermal rule and the hold rule use the rail of each PLL, given in the
table below. The SOC rail carries two PLLs.

======= ============= ======
PLL     Name          Rail
======= ============= ======
0-3     Cluster c     c
4       Uncore        5 (SOC)
5       GPU           4 (GFX)
6       NPU           5 (SOC)
======= ============= ======

In the rules below ``top[p]`` is the word of entry 7 of PLL p's P-state
table and ``low[p]`` the word of entry 0, both read live.

Power capping loop
------------------

Step
~~~~

The loop keeps the registers in the table below.

=========== ======= ========== ==============================================
Register    Width   Reset      Contents
=========== ======= ========== ==============================================
frac        16      0xFFFF     Ceiling fraction, Q0.16 (``o_cap_frac``)
p_prev      17      0          Clamped power of the last computed step
pv          1       0          p_prev holds the power of a computed step
cap_word    7 x 12  0xFFF      Power-cap ceiling of each PLL
floor       1       0          Every capped PLL was at its lowest word
sat         1       0          ``o_cap_sat``
watch       7       0          PLLs whose cap_word the last step changed
hold        1       0          ``o_cap_hold``
=========== ======= ========== ==============================================

While ``i_cap_en`` is high, a step starts in every cycle ``v`` in which
``i_pkg_power_valid`` is high and no step is running. A strobe that arrives
while a step is running is ignored. A step samples ``i_pkg_power``,
``i_power_limit``, ``i_pi_kp``, ``i_pi_ki``, ``i_pi_band``,
``i_cap_pll_mask`` and the register hold in cycle ``v``. The top and
lowest words of a capped PLL are taken in the first cycle of its SCALE
request and held until the result, so the operation stays stable until its
grant as the datapath requires, and ``i_cap_min_step`` is taken in the cycle
of its result. Firmware
changes them only between steps if it needs a defined result.

When hold is set in cycle ``v``, the step is a held step. It issues no
datapath operation and changes no register other than hold and watch, which
every step clears at the end of cycle ``v``.

Otherwise the step computes the following, in this order. ``P`` is the
sampled power, ``L`` the sampled limit, and ``KP``, ``KI``, ``BAND`` the
sampled gains and band.

::

   Pc     = min(P, 131071)
   e      = L - Pc                                   signed, -131071 .. 65535
   band   = (L * BAND) >> 14
   inband = |e| <= band
   d      = p_prev - Pc                              if pv, signed, |d| < 2^17
            0                                        otherwise
   dp     = sgn(d) * ((|d| * KP) >> 4)
   di     = 0                                        if inband
            sgn(e) * ((|e| * KI) >> 4)               otherwise
   delta  = dp + di
   frac'  = frac                                     if delta < 0 and floor
            min(max(frac + delta, 0), 65535)         otherwise

The proportional term acts on the fall of the power since the last computed
step, and the integral term on the error, so the loop is a PI controller in
velocity form whose integrator is ``frac`` itself. Because the proportional
term takes the power and not the error, a change of the limit reaches
``frac`` through the integral term alone and gives the loop no proportional
kick. A loop enabled at a limit far above the power would otherwise carry
that large error into the first step after the limit falls and drive the
fraction to its floor. The clamp of ``frac`` to 0 and 65535 and the
rule that ``frac`` does not fall while every capped PLL is already at its
lowest word are the anti-windup. ``KP`` and ``KI`` are therefore unsigned
Q8.4 gains from power units to units of 2^-16 of the top word, and both
terms are rounded toward zero. The band is ``BAND / 16384`` of the limit,
at most 255/16384 (1.56 %), so it is always narrower than 3 % of the limit.
Inside the band only the integral term stops.

Each PLL p with bit p of the sampled mask set (a capped PLL) then gets a
candidate word.

::

   s[p]     = ((frac' + 1) * top[p]) >> 16
   low_p    = s[p] <= low[p]
   cand[p]  = low[p] if low_p, s[p] otherwise

A fraction of 0xFFFF therefore gives exactly ``top[p]``. The candidate is
written to ``cap_word[p]`` when it differs from it by at least
``i_cap_min_step`` (absolute difference), or when it equals ``top[p]`` or
``low[p]``. Otherwise ``cap_word[p]`` keeps its value, so the PLL does not
relock for changes smaller than the minimum step. ``cap_word`` of every PLL
outside the sampled mask is set to 0xFFF, which is no ceiling.

The step writes its registers in the cycles below.

- frac = frac', p_prev = Pc and pv = 1, at the end of the second cycle after the
  PROP result.
- ``cap_word[p]`` of a capped PLL, at the end of the cycle in which ``s[p]``
  returns from the datapath, and ``cap_word`` of the other PLLs together
  with frac.
- floor and sat, at the end of the cycle of the last SCALE result, or
  together with frac when no PLL is capped. The step ends in that cycle.

floor is set when the mask has at least one bit set and ``low_p`` holds for
every capped PLL, and cleared otherwise. sat is set when the new floor is set
and ``e < 0``. It is the power-cap saturation: every capped PLL at its lowest
word with power above the limit.

Hold rule
~~~~~~~~~

The loop holds only for the window after its own last ceiling change, and
only when that change made a capped PLL relock or its rail move. Bit p of
watch is set at the end of the cycle in which a computed step changes the
value of ``cap_word[p]``. At the end of cycle ``v`` of every step, held or
computed, watch and hold are cleared. In every other cycle, hold is set at
the end of the cycle when, for some PLL p with its watch bit set in that
cycle, either of the following holds.

- ``i_pll_relock[p]`` is high and was low in the cycle before.
- ``i_rail_vid`` of p's rail differs from its value in the cycle before.

The previous values of ``i_pll_relock`` and ``i_rail_vid`` are registered in
every cycle from reset. The step that next starts is then a held step,
because its window contains the relock or rail move and its power would show
the dip. A relock or rail move of a PLL whose watch bit is clear never sets
hold. A cluster whose idle P-state vote relocks its PLL in every window
therefore holds the loop at most once per ceiling change, and the loop keeps
converging. A held step changes no ceiling, so the loop never holds two
windows in a row.

Sequencing on the datapath
~~~~~~~~~~~~~~~~~~~~~~~~~~

A computed step issues the datapath operations in the table below, one at a
time. The request of each operation rises in the cycle after the result of
the previous one, or in the cycle after ``v`` for the first. Each is an
operation ``sat32((a * b) >> shift) + c`` of client DP_CAP, and no result
reaches the saturation.

======= ==================== ========== ======= === ===========================
Op      a                    b          shift   c   Result
======= ==================== ========== ======= === ===========================
BAND    ``L``                ``BAND``   14      0   ``band``
INT     ``|e|``              ``KI``     4       0   ``(|e| * KI) >> 4``
PROP    ``|d|``              ``KP``     4       0   ``(|d| * KP) >> 4``
SCALE   ``frac' + 1``        ``top[p]`` 16      0   ``s[p]``, one per capped PLL
======= ==================== ========== ======= === ===========================

The SCALE operations run for the capped PLLs in increasing order of p. The
INT operation is issued also when the error is inside the band, and its
result is then not used. With a datapath that grants each request at once,
the three first results return in cycles ``v + 6``, ``v + 12`` and
``v + 18``, ``delta`` is registered at the end of ``v + 19`` and frac' at the
end of ``v + 20``. The SCALE result of the n-th capped PLL returns in cycle
``v + 20 + 6n``, so a step with all seven PLLs capped ends in cycle
``v + 62`` and a step with four in ``v + 44``. Under break-even load every
request is granted at most 22 cycles after it rises (break-even chapter,
section Client share), so each of the ten operations can add at most 22
cycles, and a step with all seven PLLs capped ends by ``v + 282``. Windows
are at least 16 us, so a step ends well before the next strobe.

Enable and disable
~~~~~~~~~~~~~~~~~~

While ``i_cap_en`` is low, frac reads 0xFFFF, pv is clear, every
``cap_word`` is 0xFFF and floor, sat, watch and hold are clear. The registers
take these values at the end of the first cycle with ``i_cap_en`` low. A
step that is running then requests no further operation. An operation
already requested stays requested until its grant, as the datapath requires,
and the step ends without writing anything once the result of its last
granted operation has returned. When
``i_cap_en`` rises, the loop starts at the next strobe from frac = 0xFFFF
with no proportional term in its first computed step.

Thermal limits
--------------

Ceiling P-state
~~~~~~~~~~~~~~~

Each rail r has a thermal ceiling P-state ``tps[r]`` (``o_therm_pstate``),
reset to 7. The rail temperature ``T[r]`` and its valid bit come from the
sensor front end, which takes the highest valid, non-stale reading of the
sensors mapped to the rail. The hot and cool conditions of a rail are

::

   hot[r]  = i_rail_temp_valid[r] and T[r] >= HOT
   cool[r] = i_rail_temp_valid[r] and T[r] + HYST < HOT

An interval counter counts ticks. In a cycle with ``i_tick`` high, the
interval ends when the counter is at or above ``max(INTERVAL, 1) - 1``. The
counter then returns to 0, and otherwise it counts up. The first interval
after reset therefore ends at the ``max(INTERVAL, 1)``-th tick, and the next
every ``max(INTERVAL, 1)`` ticks after that. A write of INTERVAL at or below
the current count ends the interval at the next tick.

At the end of every cycle, each rail takes the first rule that applies.
``FAILSAFE`` is ``i_therm_failsafe``, read live, and ``held[r]`` is the held
P-state of a lost rail, defined under Lost rails below.

#. After a trip, or with a trip in the same cycle, ``tps[r]`` is 0.
#. ``i_rail_lost[r]`` is high: ``tps[r]`` is ``min(FAILSAFE, held[r])``.
#. An interval ends in the cycle and the rail is hot: ``tps[r]`` goes down
   by one, unless it is 0.
#. An interval ends in the cycle and the rail is cool: ``tps[r]`` goes up by
   one, unless it is 7.
#. Otherwise ``tps[r]`` keeps its value.

A rail without a valid temperature that is not lost keeps its P-state. This
is the case during the first ticks after a reset, before the sensors of the
rail have reported and before they are stale.

The thermal ceiling of PLL p is 0xFFF (no ceiling) while ``tps`` of its rail
is 7, and the word of entry ``tps`` of p's table otherwise. Both SOC PLLs
follow the SOC rail.

Lost rails
~~~~~~~~~~

The sensor front end raises ``i_rail_lost[r]`` when no sensor mapped to rail
r is free of the stale flag, which includes a rail with no mapped sensor.
The rule and its timing after a reset, a map change and a package sleep are
given with the sensor front end in the chapter on power estimation. A loss
is a run of cycles with ``i_rail_lost[r]`` high, and it starts in the cycle
in which ``i_rail_lost[r]`` rises, or in the first cycle after the reset
when it is high from then on. ``held[r]`` is the value of ``tps[r]`` in the
first cycle of the loss, which is the reset value 7 for a loss that starts
in the first cycle after the reset. It does not change during the loss, and each new loss takes its own. By
rule 2 a lost rail runs at the lower of FAILSAFE and the P-state it held
when it became lost, so a rail that has stepped down while hot keeps its
lower ceiling when FAILSAFE is above it, and a rail at 7 takes FAILSAFE.

``o_therm_lost`` is ``i_rail_lost`` registered, so with ``i_rail_lost[r]``
rising in cycle t, ``o_therm_lost[r]`` is high from cycle t + 1, ``tps[r]``
is ``min(FAILSAFE, held[r])`` from cycle t + 1 with ``held[r]`` the value
of ``tps[r]`` in cycle t, and the ceilings of the rail's PLLs follow in
cycle t + 2. A change of FAILSAFE
while the rail is lost reaches ``tps`` in the next cycle. A value below
``held[r]`` lowers ``tps[r]`` to it, and a value at or above ``held[r]``
puts ``tps[r]`` at ``held[r]``, so a write can raise the ceiling of a lost
rail back up to its held P-state but never above it. ``FAILSAFE = 7``
leaves a lost rail at its held P-state, and without a thermal ceiling only
when that is 7.

In the block, ``i_rail_lost[r]`` falls in the cycle in which the rail
temperature becomes valid again. ``tps[r]`` then keeps the value that
rule 2 gave it in the last lost cycle, the lower of FAILSAFE in that cycle
and ``held[r]``, and the normal stepping restarts from it by rules 3 to 5
at the first interval end in a cycle with ``i_rail_lost[r]`` low, which can
be the cycle of the fall itself. ``held[r]`` has no effect once the rail is
no longer lost. The interval counter runs on through the lost period and is
not restarted. A rail that was hot before the loss therefore comes back no
higher than the P-state it had reached, and lower when FAILSAFE was lower,
and with the reset FAILSAFE of 0 a cool rail climbs back one P-state per
interval.

A lost rail has no reading, so its critical trip cannot be judged, and
rule 1 reaches it only through a trip of another rail. Rule 1 comes before
rule 2, so after a trip a lost rail stays at P-state 0 whatever FAILSAFE is.

Critical trip
~~~~~~~~~~~~~

In every cycle, a rail with ``i_rail_temp_valid[r]`` high and
``T[r] >= CRIT`` trips the unit. A trip in cycle ``t`` sets the trip flop and
every ``tps`` to 0 at the end of cycle ``t``, so ``o_thermal_trip`` is high
from cycle ``t + 1`` and ``o_ceiling`` holds the word of entry 0 of every
PLL from cycle ``t + 2``. The trip flop is cleared only by the control
reset, and while it is set every ``tps`` stays 0 whatever the temperature.
The trip acts on the ceilings only. Package sleep and the domain sequences
go on, and ``pnc_dvfs`` applies the entry-0 words through its normal steps.

Stale sensors
~~~~~~~~~~~~~

A sensor is stale when it has had no valid reading for the firmware number
of ticks (SENSOR_CTRL). The sensor front end leaves a stale sensor out of
its rail's temperature and reports it in ``i_sensor_stale``. ``pnc_cap``
raises the interrupt and the event below when any bit of
``i_sensor_stale`` rises. A stale sensor on its own does not change any
``tps``. Only the loss of every sensor of a rail does, by rule 2.

Effective ceiling
-----------------

``o_ceiling[p]`` is registered every cycle as the smaller of ``cap_word[p]``
and the thermal ceiling of PLL p, both as they are in that cycle, and resets
to 0xFFF. A change of ``cap_word`` or ``tps`` in cycle ``t`` (written at the
end of ``t - 1``) reaches ``o_ceiling`` in cycle ``t + 1``. ``pnc_dvfs``
takes the smaller of the ceiling and the word of the requested P-state.

Current throttle
----------------

The throttle works on each cluster c, whose cores are 4c to 4c+3. With
``a[k][j]`` the activity pulse of core k and class j in a cycle, and ``W[j]``
the 6-bit weight of class j, the weighted sum of cluster c in that cycle is

::

   S[c] = sum over k = 4c .. 4c+3 and j = 0 .. 3 of a[k][j] * W[j]

which is at most 1008. The sliding sum ``S8[c]`` is the sum of ``S[c]``
over the last 8 cycles. With ``LIM`` the cluster's limit and ``HYST`` the
common hysteresis, the throttle of the cluster is set and cleared as
follows.

- Set when ``S8[c] > 8 * LIM``.
- Cleared when ``S8[c] < 8 * (LIM - HYST)``, which never holds when
  ``HYST >= LIM``.
- Otherwise it keeps its value.

``i_core_activity`` must come straight from a flop, because the adder tree
takes the whole first stage. In the block it is the activity register of
``pnc_top``, which registers the ``i_dom_activity`` pins at the end of every
cycle. The throttle runs through the three register stages in the table
below, where cycle t is the cycle in which the activity is on
``i_core_activity``.

====== ============================== ==============================================
Cycle  Work                           Registered at the end of the cycle
====== ============================== ==============================================
t      Weighted sum (adder tree)      ``S[c]``
t + 1  Sliding sum                    ``S8[c]`` including the activity of cycle t
t + 2  Compare with the thresholds    Throttle flop, ``o_cluster_throttle[c]``
====== ============================== ==============================================

The activity of cycle ``t`` can therefore change ``o_cluster_throttle`` in
cycle ``t + 3`` at the earliest. A sustained step is a run of cycles from
cycle ``t`` on in which ``S[c] > LIM`` in every cycle. Whatever the activity
before it, ``S8[c]`` exceeds ``8 * LIM`` once it covers 8 cycles of the run,
so ``o_cluster_throttle[c]`` is high no later than cycle ``t + 10``. In the
same way, after a run of 8 cycles with ``S[c] < LIM - HYST`` from cycle
``t``, the throttle is low no later than cycle ``t + 10``. Counted from the
pins of the block, with the activity register in front, a sustained step
that starts at the pins in cycle ``t`` raises the throttle no later than
cycle ``t + 11``, inside the 16-cycle bound. The limit and hysteresis are
read live in the compare stage.

Events and interrupts
---------------------

Causes
~~~~~~

The table below gives the causes. An interrupt pulse is high in the cycle
after its cause, for one cycle. Each cause also queues an event of the limits
source (log source 28).

============================================== ============ ================
Cause                                          Interrupt    Event
============================================== ============ ================
The trip flop is set                           TRIP         THERM_TRIP (12)
A rail's hot condition holds after it did not  HOT          none
Rule 3 or 4 changes some ``tps``               none         THERM_LIMIT (16)
sat is set by a step after it was clear        CAP_SAT      CAP_SAT (17)
A bit of ``i_sensor_stale`` rises              STALE        SENSOR_STALE (18)
Bit r of ``i_rail_lost`` rises                 none         SENSOR_LOST (21)
============================================== ============ ================

A rise of ``i_rail_lost`` is taken against ``o_therm_lost``, its value in the
cycle before. Rule 2 never raises THERM_LIMIT, so neither the entry to the
fail-safe nor a change of FAILSAFE while a rail is lost logs one. The STALE
interrupt of a lost rail is set by the register file when the SENSOR_LOST
event is logged or dropped, and not by ``o_irq_stale``, which pulses for a
stale sensor only.

Each event carries an argument (``o_evt_arg``), the ARG field of the log
entry. SENSOR_LOST names its rail. THERM_LIMIT names the lowest rail that
rule 3 or 4 changed in the cycle of its cause. Every other code has ARG 0.

The hot condition is taken for each rail every cycle, and the interrupt
fires when any rail's condition rises. A rail whose temperature dithers
around HOT therefore raises HOT once per rising crossing.

Event queue
~~~~~~~~~~~

The unit holds one pending bit per event code, except SENSOR_LOST, which has
one pending bit per rail, and one output register (``o_evt_valid``,
``o_evt_code``, ``o_evt_arg``). A cause sets its pending bit at the end of
its cycle, and merges with a bit that is already set. Several rails lost in
one cycle therefore set several bits and give one SENSOR_LOST event each,
while a rail lost again before its event is offered gives one. In every
cycle in which the output is empty or ``i_evt_ack`` is high, the output
loads at the end of the cycle the first pending bit, as registered in that
cycle, in the order THERM_TRIP, SENSOR_LOST of rails 0 to 5, SENSOR_STALE,
CAP_SAT, THERM_LIMIT, and that bit is cleared. A lone cause in cycle ``t``
is therefore offered from cycle ``t + 2``. The output is held unchanged
until it is acknowledged.

The rail of THERM_LIMIT is kept in a register of its own, which every
THERM_LIMIT cause writes at the end of its cycle. A THERM_LIMIT event that
merged several causes therefore names the rail of the last of them. The
output takes the register as it is in the cycle of the load, so a cause in
the cycle in which the pending THERM_LIMIT is loaded belongs to the next
THERM_LIMIT event.

Reset
-----

The control reset puts every register of the unit in its reset value:
frac 0xFFFF, every ``cap_word`` and ``o_ceiling`` 0xFFF, every ``tps`` 7,
the interval counter 0, the trip flop, ``o_therm_lost``, the throttle flops,
the sliding sums and their delay lines 0, the THERM_LIMIT rail and
``o_evt_arg`` 0, and no step, pending event, hold or watch. No
datapath request is raised while ``i_rst_n`` is low, and an operation in
flight at a reset is discarded by the datapath, which is reset with the same
reset. The unit has no state in another clock domain.

Assertions
----------

The modules check the following properties with concurrent assertions. They
are disabled while ``i_rst_n`` is low.

- A datapath request holds its operation until the grant, a grant answers a
  request, and a result answers a granted operation.
- A disabled loop leaves every cap ceiling at 0xFFF and frac at 0xFFFF, sat
  implies floor, and a held step leaves watch clear.
- The trip is sticky, holds every ``tps`` at 0, and after it every ceiling
  is at or below the word of entry 0. A rail's ``tps`` moves only at an
  interval end, a trip or while the rail is lost.
- Without a trip, a lost rail is at the lower of FAILSAFE and ``held[r]``
  in the next cycle, ``held[r]`` is stable while the rail is lost and equals
  ``tps[r]`` after a cycle in which it is not, and a rail that is not lost
  moves by at most one P-state per cycle.
- SENSOR_LOST is offered only with the ARG of a rail, and every other code
  but THERM_LIMIT with ARG 0.
- Each sliding sum equals the sum of its delay line, and a sum above the
  set level raises the throttle in the next cycle.
- A pending limits event is held unchanged until it is taken.
