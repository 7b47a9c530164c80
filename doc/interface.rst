========================================
Panacade-PMU Interface Specification
========================================

.. sectnum::

Panacade-PMU is seen by the SoC through the ports of ``pnc_top`` and by
firmware through a 4 KB register window on an APB4 slave. Every output to the
SoC comes from a flop, apart from the APB response, which is decoded from
flops in its own cycle. Every asynchronous input passes a two-flop
synchronizer, every synchronous input is registered before it reaches a
counter, an adder or a wide decode, and every request to the SoC is a
four-phase handshake. The behaviour of each
unit behind the registers is given in its own section of the functional
specification.

Conventions
===========

Domains, rails and PLLs are numbered as below. A port or register field
indexed by domain uses the domain id as the index.

========  ===============  ======  ================  ==========
Id        Domain           Kind    Rail              PLL
========  ===============  ======  ================  ==========
0-15      core 0-15        core    CL0-CL3 (id / 4)  0-3 (id / 4)
16-19     cluster L2 0-3   L2      CL0-CL3           0-3
20        LLC              uncore  SOC               4 (uncore)
21        fabric           uncore  SOC               4 (uncore)
22        GPU common       device  GFX               5 (GPU)
23-24     GPU slice 0-1    device  GFX               5 (GPU)
25        NPU              device  SOC               6 (NPU)
26        I/O              device  SOC               none
========  ===============  ======  ================  ==========

Rails are numbered CL0-CL3 = 0-3, GFX = 4 and SOC = 5. Kinds are numbered
core = 0, L2 = 1, uncore = 2 and device = 3. Cores, GPU common and I/O have two
switch segments (0 and 1), every other domain has four.

In the port tables the clock column gives the clock a signal is synchronous to,
or "async" for a level that is synchronized inside the block. The reset column
gives the value an output takes while its clock domain is in reset.

Ports
=====

Clocks and resets
-----------------

The block runs on two clocks. The control clock is gated by the SoC clock
controller during package sleep and the reference clock is always on.

=============  =====  ===  =====  =====  ====================================
Port           Width  Dir  Clock  Reset  Description
=============  =====  ===  =====  =====  ====================================
i_clk          1      in   -      -      Control clock, 480 MHz
i_rst_n        1      in   async  -      Control reset, active low
i_ref_clk      1      in   -      -      Reference clock, 24 MHz, always on
i_ref_rst_n    1      in   async  -      Always-on reset, active low
=============  =====  ===  =====  =====  ====================================

Each reset may assert asynchronously at the pin and must be held low for at
least two cycles of its own clock. Both are synchronized inside the block, so
the logic leaves reset a few cycles after the pin rises. The control reset is
the cold reset of every domain the block controls and must be asserted together
with those domains' own resets. After it, the block clears its RAMs and powers
up the boot domains (fabric, LLC, cluster 0 L2, core 0 and I/O) through the
normal exit sequence. The always-on reset alone restarts the time base and
fires every armed wake timer.

APB4 slave
----------

The register file is an APB4 slave with PCLK = ``i_clk`` and PRESETn = the
synchronized control reset.

============  =====  ===  =====  =====  =====================================
Port          Width  Dir  Clock  Reset  Description
============  =====  ===  =====  =====  =====================================
i_psel        1      in   i_clk  -      PSEL
i_penable     1      in   i_clk  -      PENABLE
i_pwrite      1      in   i_clk  -      PWRITE
i_paddr       12     in   i_clk  -      PADDR, byte address
i_pwdata      32     in   i_clk  -      PWDATA
i_pstrb       4      in   i_clk  -      PSTRB, byte lane enables on writes
i_pprot       3      in   i_clk  -      PPROT
o_prdata      32     out  i_clk  0      PRDATA
o_pready      1      out  i_clk  0      PREADY
o_pslverr     1      out  i_clk  0      PSLVERR
============  =====  ===  =====  =====  =====================================

The slave follows the AMBA APB4 protocol with these properties:

* ``o_pready`` is low from reset until the post-reset RAM clearing has ended.
  A transfer started in that time is held in its access phase and is carried
  out once clearing ends. No transfer is accepted while the control logic is
  in reset.
* PADDR, PWRITE, PPROT and PSTRB are registered in the setup phase and
  PWDATA is used in the access phase, so all five must be valid from the
  setup phase, as APB4 requires. The slave does not read PENABLE. It
  treats every cycle with PSEL high that follows a cycle with PSEL high and
  PREADY low as an access phase, which is where an APB4 master has PENABLE
  high. ``o_pready``, ``o_pslverr`` and
  ``o_prdata`` are decoded in the access phase from flops and from no input
  pin, and are 0 outside a response.
* Writes, register reads and error responses complete with no wait state.
  Reads of the event log data register and of the leakage table window take
  one wait state. An access of the leakage table window waits one more cycle
  for each cycle in which the power estimation reads the table at the moment
  the access would start.
* ``i_paddr[1:0]`` is ignored. Byte lanes whose ``i_pstrb`` bit is low are
  not written, and a write with ``i_pstrb`` = 0 completes without effect.
* ``i_pprot[0]`` must be 1 (privileged). An unprivileged access completes
  with ``o_pslverr`` high, has no effect and reads 0. ``i_pprot[1]`` and
  ``i_pprot[2]`` are ignored.
* ``o_pslverr`` is also returned for an address outside the register map and
  for a write to a read-only register. Such a transfer has no effect and reads
  0. Writes to reserved bits of a mapped register are ignored without error.
* ``o_prdata`` is 0 for writes and error responses.
* While the package sleeps and the control clock is stopped, ``i_psel`` is
  seen by the always-on part as a wake and raises the control clock request.
  The transfer completes once the clock runs again. A select that is high at
  an edge of ``i_ref_clk`` while the control clock is stopped must stay high,
  with the other setup-phase signals held, until the control clock runs
  again. The APB master must therefore never abandon or time out a transfer
  while the block sleeps. The package wake by APB is specified only for a
  select held in this way.
* The package sleep sequence holds the register file from 20 cycles before
  the control clock request can fall until the package has woken and
  PKG_STATUS and PKG_RESIDENCY have been updated. In that time no transfer is
  started, so ``o_pready`` stays low, and a transfer posted in that time is
  carried out once the hold ends. A transfer started before the hold
  completes normally, and one that is in flight when the hold starts refuses
  the package sleep.

The cycle-level timing is given in the register file section of the
functional specification.

Interrupt
---------

The interrupt output is a level for the management core.

======  =====  ===  =====  =====  ===========================================
Port    Width  Dir  Clock  Reset  Description
======  =====  ===  =====  =====  ===========================================
o_irq   1      out  i_clk  0      High while any enabled IRQ_STATUS bit is set
======  =====  ===  =====  =====  ===========================================

Cores
-----

Each of the 16 cores has an idle level and a quiesce handshake.

===================  =====  ===  =====  =====  ==============================
Port                 Width  Dir  Clock  Reset  Description
===================  =====  ===  =====  =====  ==============================
i_core_idle          16     in   async  -      Core is in WFI
o_core_quiesce_req   16     out  i_clk  1      Quiesce request
i_core_quiesce_ack   16     in   async  -      Quiesce acknowledge
===================  =====  ===  =====  =====  ==============================

``i_core_idle[i]`` is high while core i waits for an interrupt. A core leaves
WFI only when its interrupt line ``i_core_irq[i]`` is high while its clock is
enabled, its domain reset released and its isolation off, and it then drops
idle. The quiesce handshake is four-phase: the request rises, the core drains
its outstanding traffic and raises the acknowledge, the request falls and the
acknowledge falls. A new request is raised only after the acknowledge has been
seen low. A core domain that is off is held quiesced, so the request is high
in reset and is released as the last step of the exit sequence. Once its
domain is powered and out of reset, the core may acknowledge the held request
or keep the acknowledge low.

The request is withdrawn, falling before its acknowledge, when a wake aborts
the entry or the quiesce times out. A core that took the request at the clock
edge at which it fell may still raise the acknowledge, which then reads high
at the latest in the first ``i_clk`` cycle in which the request reads low. The
core drops such an acknowledge as at the end of a handshake, and the PMU does
not take it as the answer to a later request. Apart from this case the
acknowledge rises only while the request is high and falls only while it is
low.

Activity
--------

Activity events feed the power estimate and the current throttle.

===============  ======  ===  =====  =====  ===================================
Port             Width   Dir  Clock  Reset  Description
===============  ======  ===  =====  =====  ===================================
i_dom_activity   27 x 4  in   i_clk  -      One-cycle pulse per event, by class
===============  ======  ===  =====  =====  ===================================

Each cycle in which ``i_dom_activity[d][c]`` is high counts one event of class
c in domain d. Every event is counted, at any rate up to one per cycle on
every input, from the first cycle after a control reset. The energy of an
event is the ACT_WEIGHT of its domain's kind and class. The pins are
registered at the block boundary, so an event at the pins in cycle t reaches
the estimate and the current throttle in cycle t + 1, and the functional
specification counts it there.

L2 caches
---------

Each of the four cluster L2 caches reports its dirty-line count and takes
flush requests.

=================  ======  ===  =====  =====  ================================
Port               Width   Dir  Clock  Reset  Description
=================  ======  ===  =====  =====  ================================
i_l2_dirty_gray    4 x 17  in   async  -      Dirty-line count, Gray coded
o_l2_flush_req     4       out  i_clk  0      Flush request
o_l2_flush_abort   4       out  i_clk  0      Flush abort
i_l2_flush_done    4       in   async  -      Flush done
=================  ======  ===  =====  =====  ================================

The dirty count is an unsigned count of 64-byte lines in Gray code. It changes
by at most one count per ``i_clk`` cycle, so each bit is synchronized on its
own. The flush handshake is four-phase: the request rises, the L2 writes back
every dirty line and raises done, the request falls and done falls. To abort,
the PMU raises ``o_l2_flush_abort`` while the request is still high. The L2
then stops at a line boundary and raises done, the PMU drops request and abort
together, and the L2 drops done. An abort and the L2's done can meet. When
the PMU has seen done before it raises the abort, the flush ends normally and
the abort stays low, even when a wake has ended the domain's entry. The
request then falls with done high as after a completed flush, and the domain
returns to running with its lines written back.
After a flush timeout the L2's clock is stopped with the request and abort
still high. The L2 may raise done then or once its clock runs again.

Done must be low when a flush is due to start. A done that is already high,
or rises, in the cycle in which the PMU would raise the request is a
protocol error. The request is not raised, FLUSH_ERR is logged and the L2
stays clock gated as after a flush timeout (domain sequencer chapter).

Power domains
-------------

Each of the 27 domains has a clock enable, isolation, reset, a retention save
and restore handshake and up to four power switch segments.

===================  ======  ===  =====  =====  ==============================
Port                 Width   Dir  Clock  Reset  Description
===================  ======  ===  =====  =====  ==============================
o_dom_clk_en         27      out  i_clk  0      1 = domain clock runs
o_dom_iso            27      out  i_clk  1      1 = domain outputs clamped
o_dom_rst_n          27      out  i_clk  0      0 = domain held in reset
o_dom_save_req       27      out  i_clk  0      Retention save request
i_dom_save_ack       27      in   async  -      Retention save acknowledge
o_dom_restore_req    27      out  i_clk  0      Retention restore request
i_dom_restore_ack    27      in   async  -      Retention restore acknowledge
o_dom_seg_en         27 x 4  out  i_clk  0      Switch segment enable
i_dom_seg_ack        27 x 4  in   async  -      Switch segment acknowledge
===================  ======  ===  =====  =====  ==============================

The save and restore handshakes are four-phase and start only after the
acknowledge has been seen low. A save request is withdrawn when a wake aborts
the entry or the save times out, and a restore request when the restore times
out. The acknowledge of a withdrawn request follows the rule given for the
quiesce handshake. A segment acknowledge follows its enable: it is
high when the segment is powered and low when it is off. A domain has power
good when every one of its segments is acknowledged on. Domains with two
segments keep enables 2 and 3 low and ignore acknowledges 2 and 3. During a
control reset, clock enable, isolation and domain reset take their reset values
at once and the segment enables fall two cycles later, so isolation is applied
before any switch opens.

Retention
---------

The 16 cores and four L2s (domains 0 to 19) have a retention handshake for
partial-state retention (R). The LLC, fabric and device domains have none.

================  =====  ===  =====  =====  ===================================
Port              Width  Dir  Clock  Reset  Description
================  =====  ===  =====  =====  ===================================
o_dom_ret_req     20     out  i_clk  0      Capture the retained state of domain d
i_dom_ret_ack     20     in   async  -      Retained state of domain d is held
================  =====  ===  =====  =====  ===================================

The handshake is four-phase. A rising request asks the domain to capture the
state it keeps in R (the retention flops of a core, the retention mode of an
L2's arrays), and the domain raises the acknowledge once that state is held.
A falling request asks the domain to put the state back, and the domain drops
the acknowledge once it has. The request rises only while it is low and the
synchronized acknowledge is low. From the rise of the acknowledge until the
request falls, the acknowledge must stay high and the domain must keep its
retained state through the switch-off and through its domain reset. An
acknowledge that falls in that time is taken as lost retention. The retention
handshake is separate from the save and restore handshake, which R does not
use.

The pins follow this order:

* Entry: the clock enable falls before the request rises and stays low until
  the exit. Isolation rises after the acknowledge is seen high with the rail
  at its retention VID, the domain reset asserts after isolation, and the
  segments open after the reset.
* Exit: the segments close and power good is reached, the clock enable rises
  with the domain reset still asserted, and the request falls. The domain puts
  its state back with its clock running and its reset asserted, then drops the
  acknowledge. The domain reset is released only after the acknowledge is seen
  low, and isolation falls at least one cycle after the reset is released.

A wake that aborts the entry before isolation rises withdraws the request,
with the clock enable low and the domain reset released, whether or not the
acknowledge has risen. The domain then only drops its acknowledge. A domain
that saw the request high at the clock edge at which it fell may still raise
the acknowledge, and it then drops it as at the end of a restore. The PMU
runs the domain clock again only after the synchronized acknowledge has read
low in three consecutive cycles, so such a late acknowledge is never taken
for a later request.

After a lost retention the clock enable is low. Isolation rises, if it is
not high already, once every child of the domain is dark, the domain reset
asserts one cycle after isolation, and the segments open once isolation is
high and every child is dark. An L2 therefore keeps its segments closed
until the segments of all four of its cores are open.

Voltage rails
-------------

Each of the six rails has a regulator with a VID request.

============  =====  ===  =====  =====  =======================================
Port          Width  Dir  Clock  Reset  Description
============  =====  ===  =====  =====  =======================================
o_rail_vid    6 x 8  out  i_clk  0      Requested voltage identifier
o_rail_req    6      out  i_clk  0      VID change request
i_rail_ack    6      in   async  -      Rail settled at the requested VID
============  =====  ===  =====  =====  =======================================

The handshake is four-phase. ``o_rail_vid`` is set and is stable while
``o_rail_req`` is high. The regulator raises ``i_rail_ack`` once the rail has
settled, the request falls and the acknowledge falls. A new request is raised
only after the acknowledge has been seen low.

A request that is not acknowledged within the regulator timeout (TIMEOUT.RAIL)
is dropped and logged as TO_RAIL. The regulator may still acknowledge it in
the last cycle in which the request is high. After a timeout, the next
request on that rail is therefore raised only once the synchronized
acknowledge has been low for three consecutive control cycles. An acknowledge
that rises at the pin while the request is high, or in the control cycle
after it falls, is seen within that wait and is never taken for the next
request.

PLLs
----

Each of the seven PLLs takes a frequency word.

==============  ======  ===  =====  =====  ====================================
Port            Width   Dir  Clock  Reset  Description
==============  ======  ===  =====  =====  ====================================
o_pll_freq      7 x 12  out  i_clk  0      Frequency word
o_pll_update    7       out  i_clk  0      Frequency update request
o_pll_en        7       out  i_clk  0      1 = PLL enabled
i_pll_lock      7       in   async  -      PLL locked
==============  ======  ===  =====  =====  ====================================

``o_pll_freq`` is stable while ``o_pll_update`` is high. After the update
rises, the PLL drops ``i_pll_lock`` to acknowledge it and raises it again when
it has locked to the new word, and the update then falls. A disabled PLL keeps
lock low, and after enable rises the PMU waits for lock before using the
clock.

Thermal sensors
---------------

The 16 digital sensors deliver readings synchronous to the control clock.

===============  =======  ===  =====  =====  ==================================
Port             Width    Dir  Clock  Reset  Description
===============  =======  ===  =====  =====  ==================================
i_sensor_temp    16 x 10  in   i_clk  -      Temperature reading
i_sensor_valid   16       in   i_clk  -      Reading valid in this cycle
===============  =======  ===  =====  =====  ==================================

A reading is used only in a cycle in which its valid is high, and it is held
from the next cycle until the next valid reading. A sensor with no valid
reading for SENSOR_CTRL.STALE ticks is stale (SENSOR_STATUS). A valid reading
in cycle t clears the stale flag from cycle t + 2, because the valid strobe is
registered before it restarts the sensor's age. Each rail's
temperature (RAIL_TEMP) is the highest held reading of the sensors mapped to
it that have reported since the control reset and are not stale, refreshed
every 16 cycles. Thresholds in the thermal registers are in the same
unsigned units as the readings.

A rail is lost (THERM_STATUS.LOST) when every sensor mapped to it is stale,
or when no sensor is mapped to it. A SENSOR_CTRL.STALE value of 0 leaves
every rail not lost. A sensor that has not reported since the control reset goes
stale SENSOR_CTRL.STALE ticks after the reset, so no rail is lost while its
sensors report within that time. The rail logs SENSOR_LOST when it becomes
lost, which sets the STALE interrupt. The thermal ceiling of a lost rail is
the lower of the P-state THERM_CTRL.FAILSAFE and the thermal ceiling P-state
that the rail had when it became lost (its held P-state), so a loss never
raises the ceiling of a rail that has stepped down while hot. THERM_PSTATE
shows this value from the cycle in which LOST sets. FAILSAFE is read live
while the rail is lost. A write below the held P-state lowers the ceiling, and
a write at or above it returns the ceiling to the held P-state, never higher.
When a mapped sensor reports again, the rail leaves the lost state, keeps the
ceiling it had while lost and steps on from it at the following thermal
intervals. A lost rail has no reading, so it cannot raise the critical trip
itself. After a trip every ceiling stays at P-state 0 whatever FAILSAFE is.

Wake sources
------------

Wake sources are asynchronous levels. Each wakes the domain given below and,
through the domain tree, every ancestor of it that is not running.

============  =====  ===  =====  =====  =======================================
Port          Width  Dir  Clock  Reset  Description
============  =====  ===  =====  =====  =======================================
i_core_irq    16     in   async  -      Interrupt line of core i, wakes core i
i_dev_wake    5      in   async  -      Device wake k, wakes domain 22 + k
i_ext_wake    1      in   async  -      External wake, wakes core 0
============  =====  ===  =====  =====  =======================================

Device wake k also sets bit 22 + k of DOM_ON, so the device stays on after the
wake falls until firmware clears the bit.

Limits
------

The thermal trip and the current throttle go to the SoC.

===================  =====  ===  =====  =====  ===============================
Port                 Width  Dir  Clock  Reset  Description
===================  =====  ===  =====  =====  ===============================
o_thermal_trip       1      out  i_clk  0      Critical temperature seen
o_cluster_throttle   4      out  i_clk  0      Throttle cluster c
===================  =====  ===  =====  =====  ===============================

``o_thermal_trip`` is sticky and falls only at a control reset.
``o_cluster_throttle[c]`` is a level that is high while cluster c must
throttle.

Control-clock request
---------------------

The always-on part asks the SoC clock controller for the control clock.

=============  =====  ===  =========  =====  ===================================
Port           Width  Dir  Clock      Reset  Description
=============  =====  ===  =========  =====  ===================================
o_clk_req      1      out  i_ref_clk  1      Control clock requested
i_clk_ready    1      in   async      -      Control clock running
=============  =====  ===  =========  =====  ===================================

The handshake is four-phase. The clock controller raises ``i_clk_ready`` once
``i_clk`` runs after ``o_clk_req`` rises, and drops it after it has stopped
the clock in answer to ``o_clk_req`` falling. The request resets to 1 with the
always-on reset. ``i_clk_ready`` is low only while ``i_clk`` is stopped, so it
never falls while the clock runs. The controller may take any time to stop
the clock after the request falls, and it may also keep the clock running.

``o_clk_req`` rises again on a wake without waiting for ``i_clk_ready`` to
fall. When the request rises while ready is still high, the controller must
do one of the following:

* keep ``i_clk`` running and ``i_clk_ready`` high;
* when it has already begun to stop the clock, complete the stop, drop
  ``i_clk_ready`` before the 8th rising edge of ``i_ref_clk`` after the rise
  of ``o_clk_req``, and raise it again once ``i_clk`` runs.

Every time ``i_clk_ready`` falls it must stay low for at least 3 reference
cycles, so that the block sees the stop through its synchronizer. A fall
within that bound counts the handoff as a package sleep, and a ready that
stays high through it counts the handoff as refused (functional specification,
reset and clock chapter, section Control clock request and package sleep).

Register map
============

The register window is 4 KB. Registers are 32 bits wide at word-aligned
offsets and are grouped by the unit that uses them, with gaps between groups.
An offset that is not listed is unmapped. Bits not listed in a register are
reserved: they read 0 and ignore writes.

Access types
------------

Every field has one of the access types below.

======  =====================================================================
Access  Meaning
======  =====================================================================
RW      Read and write
RO      Read only. A write returns PSLVERR and changes nothing
W1C     Read returns the bits. Writing 1 clears a bit, writing 0 has no effect
W1S     Read returns the bits. Writing 1 sets a bit, writing 0 has no effect
W1P     Reads 0. Writing 1 gives a one-cycle pulse, writing 0 has no effect
RP      Read only. A read returns the oldest log entry and removes it
======  =====================================================================

Bits that hardware also changes (wake timer arm bits and domain on requests)
are written through a W1S and a W1C register, so firmware never needs a
read-modify-write on them.

A write updates its register at the end of the cycle in which the slave
accepts the transfer, and the new value drives the unit in the following
cycle. A read returns the value held in the accept cycle.

Block registers
---------------

These registers identify the block and hold the interrupt controller and the
event log.

======  ============  ===========  =====  ======  ==========  ======================================
Offset  Register      Field        Bits   Access  Reset       Description
======  ============  ===========  =====  ======  ==========  ======================================
0x000   ID            BLOCK        31:16  RO      0x504E      Block identifier
\                     MAJOR        15:8   RO      0x01        Major version
\                     MINOR        7:0    RO      0x00        Minor version
0x004   IRQ_STATUS    STATUS       10:0   W1C     0x000       Pending interrupts, see below
0x008   IRQ_ENABLE    ENABLE       10:0   RW      0x000       Interrupt enables
0x010   LOG_DATA      VALID        31     RP      0           1 = an entry was returned
\                     ARG          30:28  RP      0           Rail or PLL named by the event
\                     CODE         27:23  RP      0           Event code
\                     SOURCE       22:18  RP      0           Domain id, 27 = package, 28 = limits
\                     TIME         17:0   RP      0           NOW[17:0] when the event was logged
0x014   LOG_STATUS    DROPS        15:8   RO      0x00        Events dropped, saturates at 255
\                     COUNT        5:0    RO      0           Entries in the log, 0 to 32
0x018   LOG_CTRL      CLEAR        0      W1P     0           Empty the log and zero DROPS
======  ============  ===========  =====  ======  ==========  ======================================

The interrupt status bits are set by the events below. ``o_irq`` is high while
``IRQ_STATUS & IRQ_ENABLE`` is not zero.

===  =========  ===============================================================
Bit  Name       Set when
===  =========  ===============================================================
0    LOG        An event is written into an empty log
1    LOG_OVF    An event is dropped because the log is full
2    TIMEOUT    An event with a timeout code (4 to 11, 22 or 23) or FLUSH_ERR is logged or dropped
3    TRIP       The critical thermal trip is reached
4    AON_RST    The control domain sees an always-on reset alone
5    HOT        A rail temperature crosses the hot threshold
6    PKG_WAKE   The package wakes from package sleep
7    PKG_SLEEP  The package enters package sleep (seen after the wake)
8    CAP_SAT    The power cap reaches its lowest ceiling with power above the limit
9    STALE      A thermal sensor becomes stale, or a SENSOR_LOST event is logged or dropped
10   UNCORR     A RET_LOST event is logged or dropped
===  =========  ===============================================================

The event log holds 32 entries. Each domain, the package sequence and the
limits (capping, thermal and sensor events) hold at most one pending event,
and the log takes one event per cycle from them in round-robin order. ARG
names the rail or PLL of the events marked below and is 0 for every other
event. The event codes are these:

====  ============  ========================================================================
Code  Name          Event
====  ============  ========================================================================
1     GATED         Domain reached off (power gated)
2     RUNNING       Domain reached running after an exit
3     ABORT         Entry aborted by a wake
4     TO_QUIESCE    Quiesce acknowledge timeout
5     TO_FLUSH      Flush made no progress within its timeout
6     TO_SAVE       Save acknowledge timeout
7     TO_SWITCH     Switch segment acknowledge timeout
8     TO_RESTORE    Restore acknowledge timeout
9     TO_READY      Rail and PLL readiness timeout
10    TO_RAIL       Regulator acknowledge timeout, ARG = rail
11    TO_PLL        PLL lock timeout, ARG = PLL
12    THERM_TRIP    Critical thermal trip
13    AON_RESET     Always-on reset alone
14    PKG_SLEEP     Package entered sleep
15    PKG_WAKE      Package woke
16    THERM_LIMIT   A rail's thermal ceiling changed, ARG = rail
17    CAP_SAT       Power cap saturated at its lowest ceiling
18    SENSOR_STALE  A thermal sensor became stale
19    PKG_REFUSED   Package sleep abandoned before the clock stopped
20    FLUSH_ERR     Flush done was already high when the flush request rose
21    SENSOR_LOST   A rail has no usable sensor and took its fail-safe ceiling, ARG = rail
22    TO_RETAIN     Retention acknowledge timeout at entry
23    TO_RRESTORE   Retention restore acknowledge timeout
24    RET_LOST      Retention acknowledge fell while the retained state was held
====  ============  ========================================================================

Time base and wake timers
-------------------------

The time base counts ticks of 1 us. Each core has a wake timer with a 32-bit
deadline in ticks. A timer fires when it is armed and NOW minus its deadline,
taken as a signed 32-bit number, is not negative, and its arm bit clears when
it fires. Firmware must arm a timer less than 2^31 ticks ahead.

============  ==============  ========  =====  ======  ==========  ==================================
Offset        Register        Field     Bits   Access  Reset       Description
============  ==============  ========  =====  ======  ==========  ==================================
0x040         NOW             NOW       31:0   RO      0           Time base, ticks
0x044         NOW_STATUS      VALID     0      RO      0           1 = NOW is valid
0x048         TIMER_ARM       ARM       15:0   W1S     0x0000      Arm timer i
0x04C         TIMER_DISARM    ARM       15:0   W1C     0x0000      Disarm timer i (reads as TIMER_ARM)
0x080 + 4i    TIMER_DL[i]     DEADLINE  31:0   RW      0           Deadline of timer i, i = 0 to 15
============  ==============  ========  =====  ======  ==========  ==================================

NOW_STATUS.VALID is 0 after an always-on reset until the restarted time base
has crossed into the control domain. A deadline may be changed while its timer
is armed, and the new deadline applies from the next cycle.

Idle policy
-----------

These registers set the idle monitor and the predictor. MODE selects the
policy per cluster (it applies to the cluster context and its four cores):
0 never, 1 always, 2 fixed delay, 3 storm demotion, 4 moving average, 5 table.
Values 6 and 7 are reserved.

======  ==============  =============  =====  ======  ==========  ================================================
Offset  Register        Field          Bits   Access  Reset       Description
======  ==============  =============  =====  ======  ==========  ================================================
0x100   POLICY_MODE     MODE3          14:12  RW      2           Policy of cluster 3
\                       MODE2          10:8   RW      2           Policy of cluster 2
\                       MODE1          6:4    RW      2           Policy of cluster 1
\                       MODE0          2:0    RW      2           Policy of cluster 0
0x104   POLICY_CTRL     FALLBACK_L2    23:16  RW      0x20        L2 fallback factor of mode 4, Q4.4, 0 = infinite
\                       FALLBACK_CORE  15:8   RW      0x20        Core fallback factor of mode 4, Q4.4, 0 = infinite
\                       CONF_THRESH    5:4    RW      2           Table confidence threshold
\                       MA_LEN         1:0    RW      0           Moving average length 8 << MA_LEN, 3 reserved
0x108   POLICY_DELAY    UNCORE_DELAY   31:16  RW      0x0080      LLC and fabric entry delay, ticks
\                       FIXED_DELAY    15:0   RW      0x0040      Wait of mode 2 and fallback of mode 5, ticks
0x10C   STORM           THRESH         23:16  RW      0x10        Entries per interval for demotion
\                       INTERVAL       15:0   RW      0x0400      Storm interval, ticks
0x110   BIN_EDGE01      EDGE1          31:16  RW      0x0020      Duration bin edge 1, ticks
\                       EDGE0          15:0   RW      0x0010      Duration bin edge 0, ticks
0x114   BIN_EDGE23      EDGE3          31:16  RW      0x0080      Duration bin edge 3, ticks
\                       EDGE2          15:0   RW      0x0040      Duration bin edge 2, ticks
0x118   BIN_EDGE45      EDGE5          31:16  RW      0x0200      Duration bin edge 5, ticks
\                       EDGE4          15:0   RW      0x0100      Duration bin edge 4, ticks
0x11C   BIN_EDGE6       EDGE6          15:0   RW      0x0400      Duration bin edge 6, ticks
======  ==============  =============  =====  ======  ==========  ================================================

Bin edges must be written in increasing order.

Break-even coefficients
-----------------------

Two shadow coefficient sets are held, set 0 for core contexts and set 1 for
cluster L2 contexts, at a stride of 0x10. They take effect only through
BE_COMMIT, and their use is given in the section "Break-even and shared
datapath" of the functional specification. The formats are unsigned fixed point: E_LINE is
Q8.8, RECIP is Q0.16, C_LINE is Q4.4 and K_TICK holds bits 2^-9 to 2^-24 of a
Q0.24 number (its value is K_TICK x 2^-24). E_FIXED is in integer energy units
and T_RESTORE in ticks.

===========  ============  =========  =====  ======  =================  ==========================================
Offset       Register      Field      Bits   Access  Reset (k=0, k=1)   Description
===========  ============  =========  =====  ======  =================  ==========================================
0x140+0x10k  BE_E_FIXED    E_FIXED    23:0   RW      0x000800 0x004000  Fixed overhead energy
0x144+0x10k  BE_ENERGY     RECIP      31:16  RW      0x0200 0x0100      Reciprocal of gated power saving, Q0.16
\                          E_LINE     15:0   RW      0x0100 0x0100      Energy per dirty line, Q8.8
0x148+0x10k  BE_FLUSH      C_LINE     23:16  RW      0x10 0x40          Flush cycles per line, Q4.4
\                          K_TICK     15:0   RW      0x8889 0x8889      Ticks per cycle, x 2^-24
0x14C+0x10k  BE_RESTORE    T_RESTORE  15:0   RW      0x0004 0x0010      Restore time, ticks
0x160        BE_COMMIT     COMMIT     0      W1S     0                  Copy shadow sets to the active sets
===========  ============  =========  =====  ======  =================  ==========================================

COMMIT stays 1 until the break-even unit has copied both shadow sets, and then
clears. The copy goes into a second bank of active sets, so it never delays a
decision. It takes place at once unless the previous commit was less than 31
cycles earlier. Firmware must not write the shadow sets while COMMIT reads 1.

Domains
-------

These registers request and release device domains, retry failed exits,
report sequencer state and set handshake timeouts and the rush-current budget.
Bit d of DOM_ON, DOM_OFF, DOM_RETRY and DOM_FAULT belongs to domain d.

======  =============  ============  =====  ======  ============  ==============================================
Offset  Register       Field         Bits   Access  Reset         Description
======  =============  ============  =====  ======  ============  ==============================================
0x180   DOM_ON         ON            26:0   W1S     0x4000000     Keep domain d on (software on request)
0x184   DOM_OFF        ON            26:0   W1C     0x4000000     Release domain d (reads as DOM_ON)
0x188   DOM_RETRY      RETRY         26:0   W1P     0             Retry a timed-out exit step of domain d
0x18C   DOM_FAULT      FAULT         26:0   RO      0             Domain d is faulted
0x1A0   DOM_STATE0     STATE3..0     see    RO      0             State of domains 0 to 3
0x1A4   DOM_STATE1     STATE7..4     below  RO      0             State of domains 4 to 7
0x1A8   DOM_STATE2     STATE11..8           RO      0             State of domains 8 to 11
0x1AC   DOM_STATE3     STATE15..12          RO      0             State of domains 12 to 15
0x1B0   DOM_STATE4     STATE19..16          RO      0             State of domains 16 to 19
0x1B4   DOM_STATE5     STATE23..20          RO      0             State of domains 20 to 23
0x1B8   DOM_STATE6     STATE26..24          RO      0             State of domains 24 to 26
0x1C0   TIMEOUT0       FLUSH         31:16  RW      0x0400        Flush progress timeout
\                      QUIESCE       15:0   RW      0x0100        Quiesce acknowledge timeout
0x1C4   TIMEOUT1       RESTORE       31:16  RW      0x0100        Restore acknowledge timeout
\                      SAVE          15:0   RW      0x0100        Save acknowledge timeout
0x1C8   TIMEOUT2       READY         31:16  RW      0x1000        Rail and PLL readiness timeout
\                      SWITCH        15:0   RW      0x0100        Switch segment acknowledge timeout
0x1CC   TIMEOUT3       PLL           31:16  RW      0x0800        PLL lock timeout
\                      RAIL          15:0   RW      0x1000        Regulator acknowledge timeout
0x1D0   RUSH_BUDGET    BUDGET        7:0    RW      0x10          Rush-current budget, cost units
0x1D4   SEG_COST       DEVICE        31:24  RW      0x08          Segment cost of a device domain
\                      UNCORE        23:16  RW      0x08          Segment cost of an uncore domain
\                      L2            15:8   RW      0x08          Segment cost of an L2 domain
\                      CORE          7:0    RW      0x04          Segment cost of a core domain
0x1D8   TIMEOUT4       RRESTORE      31:16  RW      0x0100        Retention restore acknowledge timeout
\                      RETAIN        15:0   RW      0x0100        Retention acknowledge timeout
0x1E0   PKG_CTRL       EN            0      RW      0             Permit package sleep
0x1E4   PKG_STATUS     ENTRIES       31:16  RO      0             Package sleep entries, wraps
\                      STATE         3:0    RO      0             Package sequence state
0x1E8   PKG_RESIDENCY  TICKS         31:0   RO      0             Time spent in package sleep, ticks, wraps
======  =============  ============  =====  ======  ============  ==============================================

The reset value of DOM_ON has only the I/O domain bit set. Timeouts count in
units of 16 control cycles, and a value of 0 disables the timeout. PKG_STATUS.ENTRIES
counts package sleep entries since the last control reset.

PKG_STATUS.STATE reads the package sequence state: 0 RUN, 1 PLL_OFF, 2 RAIL,
3 HOLD, 4 SCAN, 5 HANDOFF, 6 RESUME, 7 RELEASE. Firmware sees only RUN,
PLL_OFF, RAIL and RELEASE, because the APB is held in the other states. ENTRIES counts the package
sleeps in which the control clock stopped, and TICKS adds the time base ticks
from the request to the wake of each of them. The rules are given in the
package sleep section of the domain tree chapter of the functional
specification.

DOM_STATEn holds the state of domain 4n + j in bits [8j+4:8j], for j = 0 to 3.
The state encoding is given in the table below. The reset value 0 is OFF,
which every domain holds in reset before the boot sequence starts.

=====  ===========  ======================================================
Value  State        Step
=====  ===========  ======================================================
0      OFF          Powered off
1      X_SEG        Exit: switching segments on
2      X_CLK        Exit: clock on, reset held
3      X_RST        Exit: reset release
4      X_RESTORE    Exit: retention restore
5      X_ISO        Exit: isolation release
6      X_QUIESCE    Exit: quiesce release
7      RUN          Running
8      N_HOLD       Entry: L2 waiting for its cores
9      N_QUIESCE    Entry: quiesce
10     N_CLKGATE    Entry: clock gate
11     N_WAIT       Entry: pre-flush wait
12     N_FLUSH      Entry: L2 flush
13     N_SAVE       Entry: retention save
14     N_ISO        Entry: isolation
15     N_RST        Entry: domain reset
16     N_SWOFF      Entry: switch segments off
17     A_UNWIND     Entry aborted, unwinding
18     FAULT        Timed out at or after the commit point, counts as off
19     X_HOLD       Exit step timed out, held until retried
20     N_RETAIN     Entry: retention request and acknowledge
21     RET          In retention, segments off
22     X_RRESTORE   Exit: retention restore, reset held
23     R_FAULT      Retention acknowledge missing at entry
24     R_LOST       Retained state lost
=====  ===========  ======================================================

Retention
---------

These registers enable and tune retention (R) per kind, core or L2, and count
R entries and promotions per context. R is disabled at reset, and with both
enables 0 no domain leaves the states of release 1.0. The coefficient fields
of RET_TBE, RET_TX and RET_X are shadow fields of the break-even sets, core
set 0 and L2 set 1, and take effect through BE_COMMIT together with the other
coefficients. Their use, and that of the other fields, is given in the
partial-state retention chapter of the functional specification.

===========  ============  ==============  =====  ======  ======  ================================================
Offset       Register      Field           Bits   Access  Reset   Description
===========  ============  ==============  =====  ======  ======  ================================================
0x300        RET_CTRL      PROMO_DIS_L2    17     RW      0       No promotion of an L2 in R
\                          PROMO_DIS_CORE  16     RW      0       No promotion of a core in R
\                          PROMO_SHIFT_L2  15:12  RW      0x2     Promotion wait of an L2 is T_x shifted left by this
\                          PROMO_SHIFT_CR  11:8   RW      0x2     Promotion wait of a core is T_x shifted left by this
\                          DEPTH_L2        5      RW      1       Default depth of an L2, 1 = OFF, 0 = R
\                          DEPTH_CORE      4      RW      1       Default depth of a core, 1 = OFF, 0 = R
\                          EN_L2           1      RW      0       R enabled for the L2s
\                          EN_CORE         0      RW      0       R enabled for the cores
0x304        RET_TBE       L2              31:16  RW      0x0010  Break-even time of R against clock gating, L2, ticks
\                          CORE            15:0   RW      0x0004  Break-even time of R against clock gating, core, ticks
0x308        RET_TX        CORE            15:0   RW      0x0040  Break-even time of OFF against R, core, ticks
0x30C        RET_X         X_LINE          31:16  RW      0x0100  Slope of the L2's OFF against R time, Q0.16 ticks per line
\                          X_FIXED         15:0   RW      0x0100  OFF against R time of a clean L2, ticks
0x310        RET_PROMO     L2              31:16  RW      0x0400  Promotion constant of an L2, ticks
\                          CORE            15:0   RW      0x0200  Promotion constant of a core, ticks
0x314        RET_VID0      RAIL3..RAIL0    31:0   RW      0x30    Retention VID of rail r in the byte at bit 8r
0x318        RET_VID1      RAIL5..RAIL4    15:0   RW      0x30    Retention VID of rail r in the byte at bit 8(r - 4)
0x31C        RET_LEAK      L2              31:16  RW      0x0000  Retention leakage of an L2, leakage table units
\                          CORE            15:0   RW      0x0000  Retention leakage of a core, leakage table units
0x340 + 4x   RET_COUNT[x]  PROMOTIONS      31:16  RO      0       Promotions of context x, x = 0 to 19, wraps
\                          ENTRIES         15:0   RO      0       R entries of context x, wraps
===========  ============  ==============  =====  ======  ======  ================================================

Each byte of RET_VID0 and RET_VID1 resets to 0x30, so RET_VID0 reads
0x30303030 and RET_VID1 0x00003030 after reset. RET_LEAK replaces the leakage
table entry of a core or L2 for every tick in which it is retained. Context x
is core x for x = 0 to 15 and the L2 of cluster x - 16 for x = 16 to 19.
ENTRIES counts each arrival of the domain in RET and PROMOTIONS each start of
a promotion from RET to OFF, one count per cycle of the sequencer's pulse,
from 0 after the control reset. Offsets 0x320 to 0x33C and 0x390 to 0x3FC are
unmapped.

L2 status
---------

The synchronized dirty-line count of each L2 can be read.

==========  ===========  =====  =====  ======  =====  ==============================
Offset      Register     Field  Bits   Access  Reset  Description
==========  ===========  =====  =====  ======  =====  ==============================
0x200 + 4c  L2_DIRTY[c]  DIRTY  16:0   RO      0      Dirty lines in L2 c, c = 0 to 3
==========  ===========  =====  =====  ======  =====  ==============================

Voltage and frequency scaling
-----------------------------

These registers set the P-state selection and the rail voltages. P-state 0 is
the lowest frequency. Entry e of the table of PLL p gives the frequency word
and the minimum VID of that P-state, and entries must increase in both with e.
PSTATE_REQ and IDLE_PSTATE hold PLL p in the nibble at bit 4p, and RAIL_VID
holds rail r in the byte at bit 8(r mod 4).

======================  =============  ==========  =====  ======  ======  ==========================================
Offset                  Register       Field       Bits   Access  Reset   Description
======================  =============  ==========  =====  ======  ======  ==========================================
0x400                   PSTATE_REQ     PSTATE6     26:24  RW      4       Requested P-state of PLL 6
\                                      ...                                PLLs 5 to 1 in the nibbles between
\                                      PSTATE0     2:0    RW      4       Requested P-state of PLL 0
0x404                   IDLE_PSTATE    EN6         27     RW      0       Enable the idle P-state of PLL 6
\                                      PSTATE6     26:24  RW      0       Idle P-state of PLL 6
\                                      ...                                PLLs 5 to 1 in the nibbles between
\                                      EN0         3      RW      0       Enable the idle P-state of PLL 0
\                                      PSTATE0     2:0    RW      0       Idle P-state of PLL 0
0x408                   RAIL_FLOOR0    FLOOR3      31:24  RW      0x30    VID floor of rail 3
\                                      FLOOR2      23:16  RW      0x30    VID floor of rail 2
\                                      FLOOR1      15:8   RW      0x30    VID floor of rail 1
\                                      FLOOR0      7:0    RW      0x30    VID floor of rail 0
0x40C                   RAIL_FLOOR1    FLOOR5      15:8   RW      0x30    VID floor of rail 5
\                                      FLOOR4      7:0    RW      0x30    VID floor of rail 4
0x410                   RAIL_SLEEP0    SLEEP3      31:24  RW      0x20    Package sleep VID of rail 3
\                                      SLEEP2      23:16  RW      0x20    Package sleep VID of rail 2
\                                      SLEEP1      15:8   RW      0x20    Package sleep VID of rail 1
\                                      SLEEP0      7:0    RW      0x20    Package sleep VID of rail 0
0x414                   RAIL_SLEEP1    SLEEP5      15:8   RW      0x20    Package sleep VID of rail 5
\                                      SLEEP4      7:0    RW      0x20    Package sleep VID of rail 4
0x418                   DVFS_CTRL      LLC_FOLLOW  8      RW      1       LLC clock follows the fastest cluster
\                                      IO_VID      7:0    RW      0x40    VID needed by the I/O domain
0x420                   RAIL_VID0      VID3..0     31:0   RO      0       Current VID of rails 0 to 3, by byte
0x424                   RAIL_VID1      VID5..4     15:0   RO      0       Current VID of rails 4 and 5, by byte
0x430 + 4j              PLL_FREQ[j]    FREQ2j+1    27:16  RO      0       Frequency word of PLL 2j + 1, j = 0 to 2
\                                      FREQ2j      11:0   RO      0       Frequency word of PLL 2j, j = 0 to 3
0x440 + 4j              PLL_CEIL[j]    CEIL2j+1    27:16  RO      0       Frequency ceiling of PLL 2j + 1, j = 0 to 2
\                                      CEIL2j      11:0   RO      0       Frequency ceiling of PLL 2j, j = 0 to 3
0x500 + 0x20p + 4e      PSTATE[p][e]   VID         23:16  RW      note    Minimum VID of P-state e of PLL p
\                                      FREQ        11:0   RW      note    Frequency word of P-state e of PLL p
======================  =============  ==========  =====  ======  ======  ==========================================

The P-state table spans 0x500 to 0x5DC for PLLs 0 to 6, and 0x5E0 to 0x5FC is
unmapped. The reset table is the same for every PLL: entry e holds FREQ =
0x080 x (e + 1) and VID = 0x30 + 8e, so it runs from word 0x080 at VID 0x30 to
word 0x400 at VID 0x68 (the word of entry e reads 0x00300080 + e x 0x00080080).
PLL_FREQ3 and PLL_CEIL3 hold PLL 6 in bits 11:0 only.

With LLC_FOLLOW set, the uncore PLL (PLL 4) runs at the larger of its own
P-state word and the follow word. The follow word is the word of the fastest
cluster PLL that has a domain not off, limited to the word of entry 7 of the
uncore table. The uncore ceiling (CEIL4) applies to the result.

Power estimation
----------------

These registers set the activity weights and the estimation window, and
report package power and energy.

=================  =============  ========  =====  ======  =======  ===============================================
Offset             Register       Field     Bits   Access  Reset    Description
=================  =============  ========  =====  ======  =======  ===============================================
0x600              EST_CTRL       CLEAR     8      W1P     0        Clear every running energy counter
\                                 WINDOW    3:0    RW      6        Window of 16 us x 2^WINDOW, 9 to 15 reserved
0x604              PKG_POWER      POWER     31:0   RO      0        Package power of the last window
0x608              PKG_ENERGY_LO  ENERGY    31:0   RO      0        Package running energy, bits 31:0
0x60C              PKG_ENERGY_HI  ENERGY    31:0   RO      0        Package running energy, bits 63:32
0x610              ENERGY_SEL     VALID     31     RO      0        The snapshot of the selected domain is ready
\                                 DOM       4:0    RW      0        Domain whose running energy is captured
0x614              DOM_ENERGY_LO  ENERGY    31:0   RO      0        Snapshot of the selected domain, bits 31:0
0x618              DOM_ENERGY_HI  ENERGY    31:0   RO      0        Snapshot of the selected domain, bits 63:32
0x620 + 8k + 4h    ACT_WEIGHT     W[2h+1]   27:16  RW      0x010    Weight of class 2h + 1 in kind k
\                  [k][h]         W[2h]     11:0   RW      0x010    Weight of class 2h in kind k
=================  =============  ========  =====  ======  =======  ===============================================

A read of PKG_ENERGY_LO captures bits 63:32 of the same value, and the next
read of PKG_ENERGY_HI returns the captured half, so reading LO then HI gives
one coherent 64-bit value. PKG_ENERGY_HI returns the last captured half until
the next PKG_ENERGY_LO read, and 0 after a control reset until the first one. A write of ENERGY_SEL clears VALID, captures the
running energy of the selected domain into DOM_ENERGY_LO and DOM_ENERGY_HI
within 8 cycles, and then sets VALID. Domain values 27 to 31 capture 0.

Capping, thermal and current
----------------------------

These registers set the power capping loop, the thermal limits and the
current throttle.

======  =============  =========  =====  ======  ==========  =================================================
Offset  Register       Field      Bits   Access  Reset       Description
======  =============  =========  =====  ======  ==========  =================================================
0x700   CAP_CTRL       PLL_MASK   14:8   RW      0x0F        PLLs under the power cap
\                      EN         0      RW      0           Enable the power capping loop
0x704   CAP_LIMIT      LIMIT      15:0   RW      0xFFFF      Package power limit
0x708   CAP_PI         KI         27:16  RW      0x010       Integral gain
\                      KP         11:0   RW      0x040       Proportional gain
0x70C   CAP_STEP       MIN_STEP   27:16  RW      0x010       Smallest ceiling change applied, frequency word
\                      BAND       7:0    RW      0x04        Error band without integration
0x720   THERM_LEVEL    CRIT       25:16  RW      0x1A4       Critical trip threshold
\                      HOT        9:0    RW      0x168       Hot threshold
0x724   THERM_CTRL     INTERVAL   31:16  RW      0x0400      Thermal step interval, ticks
\                      FAILSAFE   14:12  RW      0           Highest thermal ceiling P-state of a rail without a usable sensor
\                      HYST       9:0    RW      0x014       Hysteresis below hot
0x728   SENSOR_MAP0    RAIL7..0   30:0   RW      0x22111000  Rail of sensor s in bits 4s+2:4s
0x72C   SENSOR_MAP1    RAIL15..8  30:0   RW      0x55443332  Rail of sensor s in bits 4s-30:4s-32
0x730   THERM_STATUS   LOST       13:8   RO      0           Rail r has no usable sensor, bit 8 + r
\                      TRIP       0      RO      0           Critical trip seen
0x734   RAIL_TEMP0     TEMP1      25:16  RO      0           Temperature of rail 1
\                      TEMP0      9:0    RO      0           Temperature of rail 0
0x738   RAIL_TEMP1     TEMP3      25:16  RO      0           Temperature of rail 3
\                      TEMP2      9:0    RO      0           Temperature of rail 2
0x73C   RAIL_TEMP2     TEMP5      25:16  RO      0           Temperature of rail 5
\                      TEMP4      9:0    RO      0           Temperature of rail 4
0x740   CUR_WEIGHT     W3..0      29:0   RW      0x08040201  Weight of activity class c in bits 8c+5:8c
0x744   CUR_LIMIT0     LIMIT1     27:16  RW      0xFFF       Current limit of cluster 1
\                      LIMIT0     11:0   RW      0xFFF       Current limit of cluster 0
0x748   CUR_LIMIT1     LIMIT3     27:16  RW      0xFFF       Current limit of cluster 3
\                      LIMIT2     11:0   RW      0xFFF       Current limit of cluster 2
0x74C   CUR_HYST       HYST       11:0   RW      0x010       Current throttle release hysteresis
0x750   CAP_STATUS     HOLD       17     RO      0           The loop holds in the current window
\                      SAT        16     RO      0           The cap is at its lowest ceiling, power above limit
\                      FRAC       15:0   RO      0xFFFF      Ceiling fraction of the top frequency word, Q0.16
0x754   THERM_PSTATE   PS5..0     22:0   RO      0x777777    Thermal ceiling P-state of rail r in bits 4r+2:4r
0x758   SENSOR_CTRL    STALE      15:0   RW      0x0100      Ticks without a valid reading before a sensor is stale
0x75C   SENSOR_STATUS  STALE      15:0   RO      0           Sensor s is stale
0x760   CUR_STATUS     THROTTLE   3:0    RO      0           Throttle output of cluster c
======  =============  =========  =====  ======  ==========  =================================================

SENSOR_MAP resets to sensors 0-2 on rail 0, 3-5 on rail 1, 6-8 on rail 2,
9-11 on rail 3, 12-13 on rail 4 and 14-15 on rail 5. Rail values 6 and 7 are
reserved. CUR_WEIGHT resets to 1, 2, 4 and 8 for classes 0 to 3.

Leakage table
-------------

The leakage table of the power estimate is a RAM of 256 entries of 16 bits,
one entry per word, indexed by kind k, VID bucket v and temperature bucket t.

=========================  ===========  =====  =====  ======  =====  ====================================
Offset                     Register     Field  Bits   Access  Reset  Description
=========================  ===========  =====  =====  ======  =====  ====================================
0xC00 + 4(64k + 8v + t)    LEAK[k,v,t]  LEAK   15:0   RW      0      Leakage power of one powered domain
=========================  ===========  =====  =====  ======  =====  ====================================

The table is cleared to 0 after every control reset, before ``o_pready`` first
rises. A read of the window takes one wait state. The power estimation reads
the table through a port of its own that has priority, and each of its reads
that meets the start of an access of the window delays that access by one
cycle. A write delayed this way is applied after those reads.

Registers of other units
------------------------

The DVFS, power estimation, capping, thermal and package sleep registers above
are registers of units whose behaviour is specified in their own sections of
the functional specification.

Concurrent updates
------------------

A write and a hardware update of the same bit in the same cycle have the
outcomes below. Any bit not listed is changed only by writes.

=====================  ==================================  ====================================
Bit                    Meeting                             Outcome
=====================  ==================================  ====================================
TIMER_ARM bit i        Timer i fires, no write             Cleared
TIMER_ARM bit i        Timer i fires, TIMER_ARM writes 1   Cleared for one cycle, then set
TIMER_ARM bit i        Timer i fires, TIMER_DISARM 1       Cleared
BE_COMMIT.COMMIT       Commit done, no write               Cleared
BE_COMMIT.COMMIT       Commit done, BE_COMMIT writes 1     Set (a second commit follows)
DOM_ON bit 22 + k      Device wake k, DOM_OFF writes 1     Set
IRQ_STATUS bit n       Set event, IRQ_STATUS writes 1      Set
LOG_DATA               Event pushed, log read              Both take place, COUNT is unchanged
LOG_DATA               Event pushed while COUNT = 32       Dropped even if a read removes an entry
LOG_CTRL.CLEAR         Event pushed, CLEAR written         The log holds only the new event
=====================  ==================================  ====================================

A timer is armed anew only after its arm bit has been seen low, so a write of
1 to TIMER_ARM in the cycle in which the same timer fires clears the bit for
one cycle and sets it again in the next. The timer then fires on its current
deadline.
