Resets, time base and wake timers (pnc_rst_clk)
===============================================

``pnc_rst_clk`` produces the control resets, keeps the microsecond time base,
runs the 16 core wake timers, synchronizes every asynchronous input of the
block and holds the clock-enable and reset output flops of the 27 domains. It
contains the always-on part ``pnc_aon``, which is the only logic of the block
on ``i_ref_clk``. The always-on part counts the time base, requests the
control clock from the SoC clock controller and wakes the package from
package sleep. Everything else in the unit runs on ``i_clk``.

Ports
-----

The unit has the ports below. Inputs marked async are synchronized inside
the unit. The control-domain outputs are listed with the clock ``i_clk``.

===================== ===== ================= ========= ==========================================
Port                  Dir   Width             Clock     Meaning
===================== ===== ================= ========= ==========================================
i_clk                 in    1                 -         Control clock
i_rst_n               in    1                 async     Control reset pin
i_ref_clk             in    1                 -         Reference clock, always on
i_ref_rst_n           in    1                 async     Always-on reset pin
o_rst_n               out   1                 i_clk     Synchronized control reset
o_rst_sw_n            out   1                 i_clk     Reset of the switch-enable flops
o_now                 out   TB_W              i_clk     Time base, ticks
o_now_valid           out   1                 i_clk     ``o_now`` is valid
o_tick                out   1                 i_clk     Pulse when ``o_now`` advances
o_aon_reset           out   1                 i_clk     Pulse when an always-on reset alone is seen
i_timer_deadline      in    16 x TB_W         i_clk     Deadline of each wake timer
i_timer_arm           in    16                i_clk     Arm bit of each wake timer
o_timer_fire          out   16                i_clk     Wake timer fire pulse
i_core_idle ...       in    see below         async     Inputs to the synchronizer bank
o_core_idle_s ...     out   see below         i_clk     Synchronized inputs
i_dom_clk_en_nxt      in    27                i_clk     Next domain clock enable
i_dom_rst_n_nxt       in    27                i_clk     Next domain reset
o_dom_clk_en          out   27                i_clk     Domain clock enable output flops
o_dom_rst_n           out   27                i_clk     Domain reset output flops
i_pkg_sleep_req       in    1                 i_clk     Package sleep handoff request
i_pkg_deadline        in    TB_W              i_clk     Earliest armed deadline
i_pkg_deadline_valid  in    1                 i_clk     ``i_pkg_deadline`` is used
o_pkg_sleep_ack       out   1                 i_clk     Handoff acknowledge, synchronized
o_pkg_wake            out   1                 i_clk     Pulse when a handoff ends
o_pkg_slept           out   1                 i_clk     The clock stopped in the handoff
i_pkg_cancel          in    1                 i_clk     Wake seen by the control domain
i_psel                in    1                 i_clk     APB select, a wake source
o_clk_req             out   1                 i_ref_clk Control clock request
i_clk_ready           in    1                 async     Control clock running
===================== ===== ================= ========= ==========================================

The parameters are given in the next table. The block uses the defaults. A
narrower ``TB_W`` is used by the unit testbench to reach the wrap of the time
base in a short run.

============== ======= ==========================================================
Parameter      Default Meaning
============== ======= ==========================================================
TB_W           32      Width of the time base and of every deadline
REF_PER_TICK   24      Reference cycles per tick (1 us at 24 MHz)
============== ======= ==========================================================

Resets
------

Control reset
~~~~~~~~~~~~~

The control reset asserts asynchronously and releases synchronously. When
``i_rst_n`` falls, ``o_rst_n`` falls at once, without waiting for an edge of
either clock, so every control flop is reset at the first rising edge of
``i_clk``, also when that edge is the first one after the control clock was
stopped. Asynchronous assertion is used because the control clock is stopped
during package sleep and a control reset must still take hold (section
`Control reset during package sleep`_). The reset synchronizers
(``pnc_rst_sync``) are the only flops of the block with an asynchronous
reset. Every other flop uses a synchronous reset.

The pin is first captured on ``i_ref_clk`` by a two-flop reset synchronizer
in the always-on part, which holds the control reset as described below and
then releases it. The released reset drives two chains on ``i_clk`` in
parallel. Let R1 be the first rising edge of ``i_ref_clk`` after ``i_rst_n``
rises. The always-on part releases the control reset at R3 at the earliest.
``o_rst_n`` comes from a chain of 8 flops and rises at the 8th rising edge of
``i_clk`` after that release. The early reset comes from a chain of 2 flops
and rises at the 2nd edge. It resets the synchronizer bank and the time base
receiver, so that every synchronized input and ``o_now`` hold live values in
the first cycle after ``o_rst_n`` rises.

The always-on part holds the control reset until all of the following hold
in one reference cycle: the captured control reset has been released (R3
above), the synchronized ``i_clk_ready`` is high and the synchronized
``i_pkg_sleep_req`` is low. The release therefore waits for the clock
controller, and ``o_rst_n`` is low at no fewer than 8 rising edges of
``i_clk`` after ``i_clk_ready`` rises. At the nominal clock rates the
synchronization of ``i_clk_ready`` adds 40 to 60 further edges. Every
control flop needs one edge with ``o_rst_n`` low, and the switch-enable flops
need three, so 8 edges leave room for a pipelined reset tree in layout.

``o_rst_sw_n`` resets only the switch segment enable flops. It is sampled low
two edges after ``o_rst_n`` is first sampled low, so isolation, domain clock
and domain reset take their off values two cycles before the switch enables
fall. It rises together with ``o_rst_n``. Its two delay flops have no reset,
so it is unknown for the first two edges after power-up, while ``o_rst_n`` is
low. The sequence on assertion, counted in rising edges of ``i_clk`` from the
first edge at which ``o_rst_n`` is sampled low (edge 1), is the following.

===== ====================================================================
Edge  Outputs reset at this edge
===== ====================================================================
1     Every control flop, ``o_dom_clk_en`` (0), ``o_dom_rst_n`` (0) and the
      sequencers' isolation outputs (1)
3     Switch segment enables (0)
===== ====================================================================

Always-on reset
~~~~~~~~~~~~~~~

``i_ref_rst_n`` passes a two-flop synchronizer on ``i_ref_clk`` and resets
the always-on part synchronously, because the reference clock always runs.
The always-on flops are reset from the 3rd rising edge of ``i_ref_clk``
after the pin falls, and the first edge at which they leave reset is the 3rd
after the pin rises. The pin must be low for at least two reference cycles.
The always-on reset resets the time base to 0, raises the restart indication
(section `Always-on reset indication`_), sets ``o_clk_req`` to 1, returns the
package sleep state to RUN and clears the held control reset.

Reset of one domain alone
~~~~~~~~~~~~~~~~~~~~~~~~~

The table below gives what each reset does when it is applied alone.

================ ================================================= ===================================================
Item             Control reset alone                               Always-on reset alone
================ ================================================= ===================================================
Time base        Keeps counting                                    Restarts at 0
``o_now_valid``  High again before ``o_rst_n`` rises               Low until the restart handshake completes
``o_aon_reset``  No pulse                                          One pulse
Wake timers      Pointer, guards and fire flops reset              Every armed timer fires
``o_rst_n``      Low, then released as above                       Unaffected
``o_clk_req``    Raised if low (package sleep is left)             Set to 1 at once
Package sleep    State goes to CLEAR, acknowledge falls            State goes to RUN, a pending request is refused
================ ================================================= ===================================================

When both resets are applied together, as at power-on, the restart
indication is acknowledged while the control logic is still in reset, so no
``o_aon_reset`` pulse is produced and ``o_now_valid`` is high from the first
cycle after ``o_rst_n`` rises. If ``i_rst_n`` is released while the always-on
part is still in reset, the control reset is released without waiting for
``i_clk_ready``. The SoC must therefore release ``i_ref_rst_n`` no later than
``i_rst_n`` at power-on.

Time base
---------

Count
~~~~~

The always-on part counts ticks in a ``TB_W``-bit counter that wraps from
all ones to 0. A prescaler counts ``REF_PER_TICK`` reference cycles per tick.
With the reset released at reference edge E0 (the 2nd edge after
``i_ref_rst_n`` rises), the count after edge E0 + n is n divided by 24,
rounded down. The first tick therefore lands at the 26th rising edge of
``i_ref_clk`` after the pin rises. The counter is held in Gray code, so
exactly one bit of the crossed value changes per tick and none changes in
other reference cycles.

Crossing
~~~~~~~~

The Gray value is synchronized bit by bit into ``i_clk`` with two flops,
decoded and registered in ``o_now``. When the count changes at reference edge
X, ``o_now`` takes the new value at the 3rd rising edge of ``i_clk`` after X,
or at the 4th when a first-stage flop resolves late. ``o_tick`` is high for
exactly the cycle that follows that edge, which is the first cycle in which
``o_now`` shows the new value. At the nominal rates a tick lasts 480 cycles
of ``i_clk``. The crossing requires 24 reference cycles to span at least
four cycles of ``i_clk``.

``o_now`` is meaningful only while ``o_now_valid`` is high. While it is high,
``o_now`` either holds or advances by one from one cycle to the next, and
``o_tick`` is high exactly in the cycles in which it advanced. ``o_tick`` is
never high while ``o_now_valid`` is low. The exception is the restart of the
control clock after package sleep. ``o_now`` then jumps, at the 3rd edge
after the restart, to the count reached during the stop, and ``o_tick`` is
high once. A unit that counts ``o_tick`` therefore does not see the ticks of a
package sleep, which is harmless because every domain is off during it.

Deadline arithmetic
~~~~~~~~~~~~~~~~~~~

Every deadline is compared relative to the current time. A deadline D is
reached when ``o_now - D``, computed modulo 2^TB_W and taken as a signed
``TB_W``-bit number, is not negative. A deadline must lie less than
2^(TB_W-1) ticks ahead of the time at which it is armed. Under this rule the
wrap of the counter has no effect. For example, with ``o_now`` at
0xFFFF_FF00, a deadline of 0xFFFF_FFF0 is reached 240 ticks later and a
deadline of 0x0000_0100 is reached 512 ticks later, after the wrap.

Always-on reset indication
--------------------------

An always-on reset moves the time base backwards and changes many of its
bits in one reference cycle, so the control domain must not use the crossed
value until it has learned of the restart. The always-on part sets a restart
flag in the same reference cycle in which it clears the counter. The flag is
crossed to ``i_clk`` and acknowledged with a four-phase handshake.

* While the synchronized flag or its acknowledge is high, ``o_now_valid`` is
  low. It falls in the same cycle in which the synchronized flag rises, which
  is no later than the first cycle in which ``o_now`` can show a value taken
  during the restart.
* In the cycle after the synchronized flag is first seen high,
  ``o_aon_reset`` is high for one cycle and every armed wake timer fires
  (section `Wake timers`_). The acknowledge rises at the same edge.
* The always-on part clears the flag at the 3rd reference edge after the
  acknowledge rises. ``o_now_valid`` rises at the 3rd rising edge of
  ``i_clk`` after the flag falls, together with the fall of the acknowledge.

A second always-on reset that arrives before the control domain has seen the
flag fall is merged with the first. ``o_now_valid`` stays low throughout, and
``o_aon_reset`` pulses once. A control reset clears the receiving side with
the acknowledge high, so a restart that is still being signalled completes
without a pulse.

Wake timers
-----------

Each of the 16 wake timers has an arm bit and a deadline held in the register
file. Timer i is due in a cycle when all of the following hold in that cycle:
``o_now_valid`` is high, ``i_timer_arm[i]`` is high, the timer has not fired
since the arm bit was last seen low, and ``i_timer_deadline[i]`` is reached
as defined above.

One timer is checked per cycle. A free-running four-bit pointer, reset to 0,
selects the timer, and its deadline is compared with ``o_now`` in that cycle.
In the n-th cycle of ``i_clk`` after ``o_rst_n`` rises (n = 0 for the first),
timer n mod 16 is checked. When the checked timer is due,
``o_timer_fire[i]`` is high in the next cycle, for one cycle. Each timer is therefore checked once every 16 cycles, and
``o_timer_fire[i]`` rises between 1 and 16 cycles after the first cycle in
which the timer is due. Counted from the reference edge that advanced the
count to the deadline, the fire follows after 4 to 19 rising edges of
``i_clk``. A tick lasts 480 cycles, so a fire is never a tick late. The
deadline is read in the cycle of the check, so a deadline written while its
timer is armed is used from the next check of that timer.

A timer fires once per arming. After it fires it does not fire again until
its arm bit has been seen low for at least one cycle, however long the
register file takes to clear the bit. The register file clears the bit in the
cycle after the fire.

In the cycle of an ``o_aon_reset`` pulse, ``o_timer_fire[i]`` is high for
every timer that was armed in the previous cycle and had not fired since its
arm bit was last seen low. An early
wake is safe, because the woken core finds its deadline not yet reached and
goes idle again. The round-robin check is suspended while ``o_now_valid`` is
low.

Synchronizer bank
-----------------

Each asynchronous input passes a two-flop synchronizer (``pnc_sync``) on
``i_clk``. The L2 dirty counts are synchronized bit by bit in Gray code and
decoded in ``pnc_flush_if``. The synchronized value lags the pin by two rising
edges of ``i_clk``, or three when a first stage resolves late. The bank is
reset by the early control reset, which releases six cycles before
``o_rst_n``, so no unit sees a reset value after the control reset ends. The
reset values are chosen so that a unit still in reset sees no request, no
acknowledge and no wake.

The inputs and their reset values are listed below.

====================== ============= ======= ==========================================
Input                  Width         Reset   Reason
====================== ============= ======= ==========================================
i_core_idle            16            0       No idle entry is started
i_core_quiesce_ack     16            0       No acknowledge
i_core_irq             16            0       No wake
i_l2_dirty_gray        4 x 17        0       Count of zero
i_l2_flush_done        4             0       No acknowledge
i_dom_save_ack         27            0       No acknowledge
i_dom_restore_ack      27            0       No acknowledge
i_dom_ret_ack          20            0       No retention acknowledge
i_dom_seg_ack          27 x 4        0       Segment off
i_rail_ack             6             0       No acknowledge
i_pll_lock             7             0       Not locked
i_dev_wake             5             0       No wake
i_ext_wake             1             0       No wake
====================== ============= ======= ==========================================

The always-on part synchronizes its own inputs on ``i_ref_clk`` with two
flops each, reset by the always-on reset. These are ``i_clk_ready``, the
restart acknowledge and the OR of the wake sources, which reset to 0, and
``i_pkg_sleep_req``, which resets to 1 so that no handoff is decided on a
reset value. The wake sources are ORed ahead of one synchronizer. The OR can glitch low
only when one source falls as another rises, which delays a wake by at most
one reference cycle.

Domain clock-enable and reset outputs
-------------------------------------

``o_dom_clk_en[d]`` and ``o_dom_rst_n[d]`` are flops that take
``i_dom_clk_en_nxt[d]`` and ``i_dom_rst_n_nxt[d]`` at each rising edge of
``i_clk``. They go to 0 (clock off, domain in reset) at the first edge at
which ``o_rst_n`` is low.

Control clock request and package sleep
---------------------------------------

Clock request
~~~~~~~~~~~~~

``o_clk_req`` is a flop on ``i_ref_clk`` and resets to 1. It is 0 only in
SLEEP. It falls only while the synchronized ready is high, at the edge at
which a handoff is accepted, and it rises at the edge at which the state
leaves SLEEP, whether or not the clock controller has already dropped
``i_clk_ready``. The always-on reset sets it at once. The clock controller
must answer a request that rises again before ready has fallen as section
Control-clock request of the interface specification requires, and the
always-on part relies on those rules to tell a stopped clock from a running
one (section `Clock confirmation`_).

Handoff protocol
~~~~~~~~~~~~~~~~

Package sleep is handed from the control domain to the always-on part with a
four-phase handshake. The control domain raises ``i_pkg_sleep_req`` and holds
``i_pkg_deadline`` and ``i_pkg_deadline_valid`` stable until it has seen
``o_pkg_sleep_ack`` high. The always-on part reads the deadline directly,
because it does not change while it is used. The control domain drops the
request after the acknowledge has risen, and raises a new request only after
the acknowledge has been seen low.

Every request ends with an acknowledge, whether the package slept or the
handoff was refused, unless a control reset intervenes. The acknowledge rises
only when the control clock runs, and ``o_pkg_wake`` is high for one cycle in
the cycle after the synchronized acknowledge rises. A refused handoff is an
acknowledge without a stop of the clock. The control domain wakes the domains
the same way after both, and tells them apart only to count and log the
sleep.

The always-on part keeps a slept flag, which records that the control clock
stopped during the handoff. It is set at the end of every cycle of SLEEP or
WAKE in which the synchronized ready is low. It is cleared when the state
enters RUN or CLEAR, and at the always-on reset. It therefore does not change
while the acknowledge is high. It is 1 during the acknowledge of a handoff in
which the clock stopped, and 0 during the acknowledge of a refused handoff or
of an accepted one in which the clock controller kept the clock running. It
crosses to ``i_clk`` through a two-flop synchronizer reset by the early
control reset, and ``o_pkg_slept`` is the synchronized value. In the cycle of
``o_pkg_wake``, ``o_pkg_slept`` reads the flag of the handoff that just ended.

The deadline is the earliest armed wake timer deadline. It is found by the
package sleep sequence in the control domain before the request rises, with
the wrap-safe comparison of section `Deadline arithmetic`_, because the
timers cannot change while the APB is held (domain tree chapter, Package
sleep sequence). The always-on part compares it with its own count every
reference cycle.

States
~~~~~~

The always-on part has the five states below. ``o_clk_req`` is 0 only in
SLEEP and the acknowledge is 1 only in ACK.

======= ========= ===== =====================================================================
State   clk_req   ack   Leaves when
======= ========= ===== =====================================================================
RUN     1         0     A control reset is held, to CLEAR. Otherwise request high and ready
                        high, to ACK when refused and to SLEEP when accepted
SLEEP   0         0     A wake, the deadline or a control reset, to WAKE
WAKE    1         0     Clock confirmed, to CLEAR when a control reset is held, else to ACK
ACK     1         1     A control reset is held, to CLEAR. Otherwise request low, to RUN
CLEAR   1         0     Control reset released, ready high and request low, to RUN
======= ========= ===== =====================================================================

In the table request, ready and wake are the synchronized values on
``i_ref_clk``. A transition takes effect at the reference edge that ends the
cycle in which its condition holds. A request is seen at the 3rd reference
edge after ``i_pkg_sleep_req`` rises.

The handoff is refused when any of the following holds in the cycle in which
it is decided:

* a wake source is high (any ``i_core_irq``, any ``i_dev_wake``,
  ``i_ext_wake``, ``i_psel`` or ``i_pkg_cancel``), so an APB transfer that is
  in progress refuses the handoff, and so does a wake that the control domain
  has seen since it raised the request;
* ``i_pkg_deadline_valid`` is high and the deadline is reached in the
  always-on time base;
* the restart flag or its synchronized acknowledge is high;
* an always-on reset has occurred since the request was last seen low. A
  request that was pending across an always-on reset is thereby refused,
  because its deadline belongs to the old time base and the control domain
  must first see its timers fire.

In SLEEP the same wake sources, the deadline and a held control reset wake
the package. The state goes to WAKE and ``o_clk_req`` rises at once, also
when the clock controller has not yet dropped ready, so a wake never waits on
the controller. An APB select during sleep is a wake. ``i_pkg_cancel`` is a
flop of the control domain that keeps its value while the clock is stopped,
so a wake that the control domain saw in the last cycles before the stop
wakes the package. The register file keeps ``PREADY`` low while
``i_apb_hold`` is high, which covers the interval from before the rise of
``i_pkg_sleep_req`` until after ``o_pkg_wake``, so a transfer started during
the handoff waits for the handoff to end. While a clock controller keeps the
clock running in SLEEP, the control domain waits in HANDOFF. Every event that
needs the control domain (a wake source, an APB select, the deadline or a
control reset) ends SLEEP, so the block never waits on the controller.

The wake sources are levels. A source must stay high until its domain has
left OFF, and at least three reference cycles, so that both the always-on
part and the control domain see it. A pulse shorter than that can be missed
by the always-on part while the clock is stopped.

Clock confirmation
~~~~~~~~~~~~~~~~~~

A synchronized ready that is high in WAKE may be stale, because the clock
controller may have begun to stop the clock just before the request rose
again. The always-on part therefore leaves WAKE only once the clock is
confirmed. The cycles of WAKE are numbered from 0, the cycle that follows
the edge at which ``o_clk_req`` rose. The clock is confirmed in cycle n of
WAKE when the synchronized ready is high and either the slept flag is set or
n is 10. The slept flag is set when ready was seen low in SLEEP or in an
earlier cycle of WAKE, so ready has since risen on a running clock. With the
flag clear in cycle 10, ready has been high in every cycle of WAKE. A ready
fall that the interface permits after the rise of ``o_clk_req`` is seen by
cycle 10 at the latest, also when a synchronizer stage resolves late, so it
sets the flag before the acknowledge can rise. The acknowledge therefore
never rises while the control clock is stopped.

The outcomes of an accepted handoff are given in the table below, by what the
clock controller does.

=============================== ============== ==================================== ===== =======
Clock controller                Ready seen low Acknowledge                          Slept Result
=============================== ============== ==================================== ===== =======
Stops the clock before the wake In SLEEP       3rd edge after ready rises           1     Sleep
Stops the clock after the wake  In WAKE        3rd edge after ready rises           1     Sleep
Keeps the clock running         Never          11th edge after ``o_clk_req`` rises  0     Refused
=============================== ============== ==================================== ===== =======

When ready falls just as the request rises, the fall is seen either in the
last cycle of SLEEP or in a cycle of WAKE, and the handoff ends as in the
first or second row. The result column is what the control domain counts
and logs (domain tree chapter, Package sleep sequence, section Residency and
entries). With a control reset held, CLEAR is entered in place of ACK at the
same edge and no acknowledge is raised.

Latency
~~~~~~~

The delays of the handoff are given below, in rising edges of the clock
named.

============================================== ===================================================
Step                                           Delay
============================================== ===================================================
Request to acknowledge or to clk_req low       3 edges of ``i_ref_clk`` after the request rises
Wake source to clk_req high                    3 edges of ``i_ref_clk``, whether or not ready fell
Deadline to clk_req high                       1 edge of ``i_ref_clk`` after the count reaches it
Control reset to clk_req high                  1 edge of ``i_ref_clk``
Ready high to acknowledge, clock stopped       3 edges of ``i_ref_clk``
clk_req high to acknowledge, clock kept        11 edges of ``i_ref_clk``
Acknowledge to ``o_pkg_wake``                  3 edges of ``i_clk``
============================================== ===================================================

Each synchronized input can take one edge more when its first stage resolves
late. The 11 edges of a kept clock are counted, so they are exact.

Control reset during package sleep
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The always-on part captures ``i_rst_n`` with a reset synchronizer on
``i_ref_clk`` that asserts asynchronously, so a pulse of any length is seen
even while the control clock is stopped. A captured control reset is held in
a flag until the state leaves CLEAR. In SLEEP it acts as a wake, so
``o_clk_req`` rises at the next reference edge, and the control reset stays
asserted until the clock is confirmed in WAKE and the conditions of CLEAR
are met. A control reset therefore always leads to the boot sequence, also
when no wake source or deadline is pending. The request seen in CLEAR may
still be the one from before the reset, so CLEAR waits for it to fall, and a
handoff is never accepted on a request from before the reset.
``o_pkg_sleep_ack`` is low in the first cycle after the control reset.

Checked properties
------------------

The RTL carries concurrent assertions for the rules below. They run in
Verilator with assertions enabled and are left out of synthesis.

===================== ==============================================================
Module                Property
===================== ==============================================================
``pnc_aon``           The Gray count changes in at most one bit per reference cycle
``pnc_aon``           ``o_clk_req`` falls only with ready high and rises only when the
                      state leaves SLEEP or at the always-on reset
``pnc_aon``           A wake, the deadline or a control reset in SLEEP raises
                      ``o_clk_req`` at the next edge, whatever the state of ready
``pnc_aon``           WAKE moves on only with ready high, after ready was seen low or
                      in its 11th cycle
``pnc_aon``           The slept flag is set only in SLEEP or WAKE with ready low
``pnc_aon``           The acknowledge rises only on a request and falls only when the
                      request is low, at a control reset or at an always-on reset
``pnc_aon``           No handoff is accepted while a control reset is held, and the
                      control reset is held throughout CLEAR
``pnc_timers``        A timer fires only when armed, at most once per arming, and
                      every live timer fires with the always-on reset pulse
``pnc_timers``        No round-robin fire while ``o_now_valid`` is low
``pnc_rst_clk``       ``o_rst_sw_n`` is sampled low two edges after ``o_rst_n`` and
                      rises with it
``pnc_rst_clk``       Domain outputs are off one edge after ``o_rst_n`` is sampled low
``pnc_rst_clk``       ``o_now`` steps by at most one outside package sleep, and
                      ``o_tick`` marks exactly the steps
``pnc_aon``           The slept flag does not change while the acknowledge is high,
                      except at the always-on reset
``pnc_rst_clk``       ``o_aon_reset`` and ``o_pkg_wake`` last one cycle
``pnc_rst_clk``       The control domain keeps ``i_pkg_sleep_req`` and the deadline
                      stable until the acknowledge and raises a request only after
                      the acknowledge was seen low
===================== ==============================================================
