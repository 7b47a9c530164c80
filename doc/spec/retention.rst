Partial-state retention
=======================

Retention (R) is a power-gated state between clock gating and the full
power-off (OFF) of the sequencer chapter, for the 16 cores and the four
cluster L2s. In R the logic of the domain is switched off while part of its
state is kept: a core keeps its architectural state in retention flops, and
an L2 keeps its arrays, dirty lines included, in the retention mode of its
SRAMs. Nothing is flushed or saved out, so R is cheaper to enter and leave
than OFF, and it leaks more. It pays on idle events that are too short for
OFF and too long for clock gating.

Firmware enables R per kind (RET_CTRL.EN_CORE and EN_L2). Both enables reset
to 0, and with R disabled for a kind no domain of that kind ever leaves the
states of release 1.0, so every behaviour, cycle count and figure of release
1.0 is unchanged. The LLC, fabric and device domains have no retention.

This chapter gives every rule of R once. The chapters of the units name the
ports and registers that carry it, and their rules refer here.

Terms
-----

The depth of an idle event is the power state that its entry ends in, R or
OFF. It is held as one bit, ``deep``, which is 1 for OFF. A domain is
retained from the cycle in which its retention acknowledge is first seen high
in an entry until the cycle in which its retention restore completes or a
withdrawal drops its request, and ``o_ret`` of its sequencer is high for
exactly that time. A domain is down when its logic state is given up or
retained behind open or opening switches, that is in the states OFF, FAULT,
RET and R_LOST. A domain in R_LOST may still be powered while it waits for
its children (section Faults). A domain is committed when it is past its
commit point: in N_SWOFF, OFF, FAULT, RET or R_LOST. A child is dark when it
is down (an L2, LLC or device child: off) and every used segment enable and
acknowledge of it reads low.

Ports
-----

Each core and L2 domain has a retention handshake. The table below gives the
new top-level ports. Bit ``d`` belongs to domain ``d``, for ``d`` from 0 to
19.

=================  =====  ===  =====  =====  ==================================
Port               Width  Dir  Clock  Reset  Description
=================  =====  ===  =====  =====  ==================================
o_dom_ret_req      20     out  i_clk  0      Retention request
i_dom_ret_ack      20     in   async  -      Retention acknowledge
=================  =====  ===  =====  =====  ==================================

The handshake is four-phase. The request rising asks the domain to capture
its retained state (the retention flops' save, or the arrays' entry into
retention mode), and the acknowledge rising says that the state is held. The
request falling asks for the retained state to be put back, and the
acknowledge falling says that it is. The request rises only in a cycle in
which it is low and the synchronized acknowledge is low. The acknowledge
passes a two-flop synchronizer in ``pnc_rst_clk`` like every other
acknowledge.

While the retained state is held, the request stays high and the acknowledge
must stay high. The domain must keep its retained state through a switch-off
and through an assertion of its domain reset. The order at the pins is as
follows.

* Entry: the clock enable is low before the request rises, and stays low
  until the exit. Isolation rises after the acknowledge is seen high with the
  rail at its retention VID, the domain reset is asserted after isolation,
  and the segments open after the reset.
* Exit: the segments close and power good is reached, then the clock enable
  rises with the domain reset held, then the request falls. The domain puts
  its state back with its clock running and its reset asserted, and drops the
  acknowledge. The domain reset is released only after the acknowledge is
  seen low, and isolation falls only after the reset is released, at least
  one cycle later.

A request may also fall before isolation, with the clock off and the domain
reset released, when an abort withdraws it (section Abort). The domain has
lost nothing then and only drops its acknowledge. A request withdrawn before
its acknowledge rises may still be taken by a domain that saw it high at the
edge at which it fell. Such a domain raises the acknowledge late and then
drops it as at the end of a restore. The sequencer waits until the
synchronized acknowledge has read low in three consecutive cycles before it
runs the clock again, which covers this case.

The existing save and restore handshake is the full save to memory of OFF,
and R does not use it.

Sequencer states
----------------

Five states are added to ``seq_state_e``. Their clock, reset and isolation
values and status decodes are given in the table below, in the form of the
state table of the sequencer chapter.

==========  =====  =====  =====  =====  ==========================================
State       Value  Clock  Reset  Iso    Step
==========  =====  =====  =====  =====  ==========================================
N_RETAIN    20     0      0      0      Entry: retention request, acknowledge
                                        and rail
RET         21     0      1      1      In retention, segments off
X_RRESTORE  22     1      1      1      Exit: retention restore, reset held
R_FAULT     23     0      0      0      Retention acknowledge missing at entry
R_LOST      24     0      (a)    (a)    Retained state lost
==========  =====  =====  =====  =====  ==========================================

(a) R_LOST keeps isolation as it found it and raises it once every child is
dark. The domain reset is asserted from the cycle after isolation is high.

In the R path of an entry (from N_RETAIN until RET) the clock stays off in
N_ISO and N_RST as well, so the N_ISO and N_RST rows of the state table apply
with a clock of 0 while ``deep`` is 0 and ``o_ret`` is high.

The status decodes are these:

* ``o_off`` is high in OFF, FAULT and R_LOST while the domain is not
  retained. It is low in RET, and low in FAULT while ``o_ret`` is high. An
  off domain has given up its state, and the package and the LLC and fabric
  wait for off.
* ``o_down`` is high in OFF, FAULT, RET and R_LOST. A core that is down is
  dark for its L2 once its enables and acknowledges read low.
* ``o_committed`` is high in N_SWOFF, OFF, FAULT, RET and R_LOST.
* ``o_gated`` is high in N_RETAIN, RET and R_FAULT as well.
* ``o_faulted`` is high in R_FAULT and R_LOST as well.
* ``o_ret`` is high while the domain is retained.
* ``o_ret_busy`` is high from the first cycle of N_RETAIN until the domain is
  RUN or OFF again, and during a promotion (section Promotion).
* ``o_ret_fail`` is set on entering R_FAULT or R_LOST, and by a timeout or a
  fault while ``promo`` is set. It clears when the domain reaches RUN or
  OFF.

Each status output is a decode of the sequencer's registers only, so that
every path from a sequencer through ``pnc_dep`` to another sequencer starts
at a flop.

Entry
-----

A decision carries the depth beside the pre-flush wait (section Decision).
The sequencer registers it at the start of the entry. The steps up to the end
of the pre-flush wait are those of release 1.0. When the wait ends with
``deep`` at 0, the entry goes on as follows.

#. A core goes to N_RETAIN. An L2 goes to N_RETAIN only in a cycle in which
   every core of its cluster is committed, and until then stays in N_WAIT
   with its clock gated. A core that is clock gated can therefore never have
   its L2 in the retain step or past it, so its wake from clock gate keeps the
   release 1.0 latency.
#. N_RETAIN raises the retention request, when low, and waits for the
   acknowledge and for ``i_ret_vid_ok``, which ``pnc_dvfs`` holds high while
   the settled VID of the domain's rail is at or above its RET_VID. ret is
   set when the acknowledge is first seen high. The step completes in the
   first cycle with both, and the sequencer goes to N_ISO. Until the rail is
   ready the domain holds its state in retention powered, clock gated,
   unisolated and out of reset, and the retain timeout stands still, because
   the rail has its own timeout in DVFS. There is no flush and no save.
#. N_ISO raises isolation when every child is dark (an L2 waits, with its
   clock off, for cores that are still switching off), holds it one cycle,
   and goes to N_RST.
#. N_RST asserts the domain reset. It is the commit cycle: the segment
   enables are registered low in it unless a wake is seen, exactly as in an
   OFF entry.
#. N_SWOFF waits for every segment acknowledge to fall and goes to RET. The
   event GATED is logged, and the R entry count of the context is
   incremented.

An L2 loses power with dirty lines only in this path, while its arrays are
held in retention.

A domain in RET keeps its retention request high, its isolation high, its
domain reset asserted and its clock off. A core keeps its quiesce request
high. The promotion wait of the decision counts down in RET, one per tick
(section Promotion).

Exit
----

A wake of a domain in RET runs the R exit. Segments are switched on through
the rush arbiter in X_SEG as in any exit, the clock is enabled with the reset
held once the rail and PLL are ready and the parent's clock runs (X_CLK
rules), and the sequencer then goes to X_RRESTORE instead of X_RST. The rules
of X_RRESTORE are tried in this order.

#. The request is high and the acknowledge reads low: the retained state is
   lost (section Faults).
#. The request is high: it falls.
#. The request and the acknowledge are low: the restore is complete, and the
   sequencer goes to X_ISO, which releases the domain reset and then, no
   earlier than the parent's, isolation.
#. The restore timeout (TIMEOUT4.RRESTORE) has expired: the sequencer goes to
   X_HOLD and logs TO_RRESTORE. A retry returns to X_CLK and so to
   X_RRESTORE, which waits again for the acknowledge to fall.

X_SEG goes straight to X_RRESTORE when power good, readiness and the parent
clock are all present in the same cycle, as it goes to X_RST for OFF. A core
then releases quiesce in X_QUIESCE, and the exit ends in RUN with the event
RUNNING, as for OFF. The full restore of OFF is never run after R, whether a
save was made earlier or not.

Abort
-----

A wake in N_QUIESCE, N_CLKGATE or N_WAIT aborts as in release 1.0. A wake in
a later step of the R path aborts as follows, and logs ABORT.

=========  ========================================  ============================
State      Condition                                 Abort
=========  ========================================  ============================
N_RETAIN   any                                       withdraw (below)
N_ISO      isolation low                             withdraw
N_ISO      isolation high                            X_RRESTORE
N_RST      any                                       X_RRESTORE
N_SWOFF    any                                       kept, R exit after RET
=========  ========================================  ============================

A withdrawal drops the request, clears ret and stays in N_RETAIN with the
clock off, unisolated and out of reset, until the acknowledge has read low in
three consecutive cycles. It then goes to A_UNWIND, which ends in RUN as any
unwind does. An acknowledge that rises during the withdrawal restarts the
count. The retain timeout keeps running through the withdrawal. Because it
stands still while the acknowledge is held, a withdrawal after the
acknowledge has the whole timeout.

Before isolation the domain's logic has never been reset or unpowered, so the
withdrawal only asks for the acknowledge to fall. Once isolation has risen,
an abort runs the R exit order: restore with the reset held (X_RRESTORE),
then reset release and isolation release (X_ISO). No segment has been
dropped before the commit cycle, so X_SEG is not needed. X_RRESTORE is
therefore always entered isolated, and every abort keeps isolation as it
was. In the R path isolation never rises with the clock running, and an L2
never raises it over a core that is not dark. A wake after the commit cycle lets the
switch-off complete and then runs the whole R exit.

Promotion
---------

A domain in RET that is still idle when its promotion wait ends is promoted
to OFF, so that a long idle period reaches OFF, and with it the LLC, fabric
and package sleep. A promotion wait of ``WAIT_INF`` never ends. The
promotion count of the context is incremented when a promotion starts.

A promotion powers the domain up as an R exit does (X_SEG, X_CLK, X_RRESTORE,
X_ISO), with a core's quiesce request held high, and with ``promo`` set. From
X_ISO, once isolation is released, a promoted core goes to N_SAVE and a
promoted L2 to N_FLUSH, and the entry continues as an OFF entry with ``deep``
set. A wake during the power-up clears ``promo``, and the exit ends in RUN.
A wake during the OFF part aborts as in any OFF entry. ``promo`` clears when
the domain reaches OFF.

A promotion never raises a wake, and never starts under a parent that is not
up. A core therefore starts its promotion only in these cases.

* Its own promotion wait has ended and its L2 is in RUN. When the wait ends
  while the L2 is in any other state, the core is only marked (``promo_due``),
  stays in RET and counts as in R for its L2. A marked core promotes in the
  first cycle in which its L2 is in RUN.
* Its L2 holds at the start of its flush (below), whatever the core's own
  promotion wait and mark.

Its power-up then waits for its L2's power good, clock and isolation release
exactly as a wake does.

An L2 that leaves its pre-flush wait with ``deep`` set, or that reaches
N_FLUSH through its own promotion, holds at the start of its flush: it raises
no flush request while any core of its cluster has ``o_ret_busy`` high. In
that hold every core of its cluster in RET is promoted. Cores that are still
in their pre-flush wait have their depth raised to OFF from the cycle in which
the L2 leaves its wait with ``deep`` set until the L2 reaches OFF or aborts.
The flush starts once no core of the cluster is busy with R. With R disabled
for cores no core is ever busy with R, so the hold never applies.

When the promotion wait of an L2 in RET ends, the cluster sequence runs:

#. The L2 powers up, restores its retained state, releases its reset and
   isolation and runs its clock in N_FLUSH, with the cores of its cluster
   still quiesced.
#. Each core of the cluster in RET is promoted, and each core's power-up waits
   for the L2 as a wake does.
#. The L2 starts its flush once every core of the cluster has finished its
   promotion, and continues its own OFF entry. It reaches OFF once every core
   is OFF, as in release 1.0.

The cluster sequence ends early in two cases.

* A wake of the L2 or of any core of its cluster aborts the L2 from N_FLUSH
  to RUN as in any OFF entry. The waking core exits as usual, and every other
  core goes on with its own promotion or stays in RET under its own rules.
* A core that fails to reach OFF stops it. A core fails when its promotion
  times out before its commit point (it then stays clock gated with quiesce
  held, as after any entry timeout) or faults after it, and a core in
  R_FAULT or R_LOST has failed as well. ``o_ret_fail`` of the core is then
  high. An L2 that holds at the start of its flush while any core of its
  cluster has ``o_ret_fail`` high goes to
  N_WAIT with an infinite wait, clock gated, as after a flush timeout. Its
  cores that are OFF stay OFF, and those in RET stay in RET until a wake or
  firmware acts. The failing core has logged its own timeout event and
  raised the TIMEOUT interrupt.

Depth in the tree
-----------------

A domain in R counts as down for the rules about its children, and as on for
the rules about its parent.

* An L2's isolation and, after a lost retention, its switch-off wait for
  every core to be dark. Its retain step waits for every core to be
  committed.
* An L2 reaches OFF only when every core is OFF, which the flush hold and the
  depth raise above ensure.
* The LLC and fabric wait for every L2 to be off, so an L2 in R (or faulted
  with its state retained) keeps them on. Package sleep needs every domain
  off. The package is therefore reached through promotion.
* Cluster promotion (the cores' waits cut to 0 when the L2's wait is 0 in its
  N_CLKGATE cycle) also raises each core's depth to at least the L2's: a core
  whose ``deep`` is 0 takes the L2's ``deep``.
* A wake still brings every ancestor up before the domain.

Faults
------

Three faults are added. Each logs an event with the domain as its source.

**Retain timeout.** When the retention acknowledge has not risen within
TIMEOUT4.RETAIN in N_RETAIN, the request may already have changed the
domain's mode, so the domain is not returned to service. The sequencer goes
to R_FAULT and logs TO_RETAIN, which sets the TIMEOUT interrupt. In R_FAULT
the clock stays off, a core's quiesce request stays high, and the request
stays high. The timeout does not count while the acknowledge is held and the
step waits for the rail. The rules of R_FAULT are tried in this order.

#. The request is high and the acknowledge reads high: the request falls.
#. A retry pulse (DOM_RETRY): the request falls.
#. The request and the acknowledge are low: the domain has either never
   captured or has put its state back. With a wake seen or kept, the
   sequencer goes to A_UNWIND and ends in RUN. Otherwise it goes to N_WAIT
   with an infinite wait, clock gated.

A wake in R_FAULT is kept until rule 3 applies. A wake therefore brings the
domain to running only after a complete rise and fall of the acknowledge or
a firmware retry.

**Restore timeout.** The acknowledge does not fall in X_RRESTORE (section
Exit). The domain is held in X_HOLD, isolated with its reset asserted and
faulted, as every timed-out exit step is.

**Lost retention.** In every cycle in which the retention request is high
and the acknowledge has been seen high since the request rose, an
acknowledge that reads low means that the retained state is lost. The
sequencer goes to R_LOST in the next cycle, whatever state it was in, and
logs RET_LOST, which sets the UNCORR interrupt. The request and ret are
cleared and the clock stops at that edge, while isolation and the segment
enables keep their values. The rules of R_LOST are tried in this order.

#. Isolation is low: it is raised in a cycle with ``i_iso_ok`` high.
#. A segment enable is high: every enable is dropped in a cycle with
   ``i_iso_ok`` high, without the rush budget.
#. A retry pulse (DOM_RETRY) with every used acknowledge low: the save flag is
   cleared and the domain goes to OFF, so its next wake runs a cold exit with
   no restore. A retry before that is ignored.

The domain reset is asserted from the cycle after isolation is high. A
domain lost before its isolation rose (in N_RETAIN or N_ISO) therefore stays
powered, clock gated and out of reset until it may isolate, and an L2 lost at
any step keeps its switches closed until every core of its cluster is dark.
The domain counts as off and faulted. Wakes are ignored, and ``pnc_dep``
passes no wake to a core whose L2 is in R_LOST, so a lost L2 and its cores
stay out of service.

**Core under a lost L2.** An L2 can lose its state in its R entry while its
cores are committed but still switching off, and in its R exit while a core
switches on beneath it, up to the first cycle of the L2's X_RRESTORE. A core
in its exit therefore sees its L2 in R_LOST (``i_parent_lost``) no later than
X_SEG, X_CLK, X_HOLD, X_RST or X_RRESTORE, before its clock has run with the
reset released. In those states it is taken down: every segment enable is dropped,
the clock stops, isolation and the domain reset stay asserted, the request
is kept, and the core goes to N_SWOFF. N_SWOFF ends in RET with ret set and
in OFF otherwise, and logs GATED, so the core keeps its save or its retained
state. A return to RET counts as an R entry. A core whose retention restore
has already been asked for (ret set, request low) cannot keep that state,
and goes to R_LOST instead. Under a lost L2 a core keeps no wake, requests no
segment, and leaves N_SWOFF only to OFF or RET, so the L2's wait for dark
cores ends. The exception is a core left in FAULT with a switch acknowledge
high, which keeps a lost L2 powered in R_LOST until that acknowledge falls,
as any faulted child keeps its parent powered.

A domain that faults after the commit point of an R entry (a switch-off
timeout) goes to FAULT as in release 1.0 and keeps its depth: its request
stays high and ``o_ret`` stays high. Its next exit therefore runs the
retention restore, and never the full restore of OFF, whose save area holds
an older state. A domain faulted in this way is not off for the LLC, fabric
and package.

Decision
--------

Three break-even times decide the depth of an idle event with prediction p,
all in ticks.

* ``T_be_ret``, where R starts to beat clock gating, is a firmware constant
  per kind (RET_TBE).
* ``T_be``, where OFF starts to beat clock gating, is computed as in release
  1.0.
* ``T_x``, where OFF starts to beat R. For a core it is the firmware constant
  RET_TX.CORE. For an L2 it is ``sat16(((d * X_LINE) >> 16) + X_FIXED)``,
  with ``d`` the same dirty-count sample as the L2's other passes, computed
  in one extra datapath pass (``TX``, with a = d, b = X_LINE, shift 16,
  c = X_FIXED).

The coefficients RET_TBE, RET_TX.CORE, X_FIXED and X_LINE are shadow
registers, copied to the active set by BE_COMMIT together with the
break-even sets, so that every value of one decision comes from one set.

X_FIXED and X_LINE fold the overhead energies of R and OFF, the flush and
restore times and the three powers into one affine function of the dirty
count. With P_cg, P_ret and P_off the clock-gated, retention and off powers
of the L2, E_off(d) its OFF overhead energy, E_ret its R entry and exit
energy, T_off(d) the flush plus full restore time of OFF and T_rr the
retention restore time, OFF and R cost the same for an event of duration t
when

::

   T_x(d) = ( E_off(d) - E_ret
            + T_off(d) * (P_cg - P_off)
            - T_rr     * (P_cg - P_ret) ) / (P_ret - P_off)

because OFF draws clock-gated power through its flush and restore and saves
against R only after them, while R draws clock-gated power through its own
restore. With ``E_off(d) = E_fixed + d * E_line`` and
``T_off(d) = t_restore + d * c_line * k_tick`` this is affine in ``d``:
X_FIXED is the value at ``d = 0`` and X_LINE, in Q0.16 ticks per line, the
slope. The quality document gives the values for its energy model.

The sampled R enable of the decision is the enable bit of the context's kind
in cycle ``e + 1`` of the entry, like the mode. With it 0, the decision is
that of release 1.0 with ``deep`` = 1. With it 1, the rules below apply.

In the moving-average mode (4):

==================================================  =====  =====  ================
Condition                                           Wait   Depth  Promotion wait
==================================================  =====  =====  ================
p present, p >= T_be and p >= T_x                   0      OFF    none
p present, p >= T_be_ret, not the row above         0      R      PW
otherwise                                           FR     R      PW
==================================================  =====  =====  ================

In the table mode (5) the five cases of the predictor chapter keep their
conditions and waits, with these depths:

====  ===============================================  ===========================
Case  Wait and depth                                   Promotion wait
====  ===============================================  ===========================
A     0 and OFF if P >= T_be and P >= T_x, else 0      PW
      and R if P >= T_be_ret, else WAIT_INF and R
B     i_fixed_delay and R                              PC (core: PW)
C     0 and OFF if P >= T_be and P >= T_x, else 0      PW
      and R if P >= T_be_ret, else i_fixed_delay
      and R
D     i_fixed_delay and R                              PC (core: PW)
E     WAIT_INF and R                                   PC (core: PW)
====  ===============================================  ===========================

In the modes 0 to 3 and the reserved codes the wait is that of release 1.0,
the depth is the default depth of the kind (RET_CTRL.DEPTH_CORE or
DEPTH_L2, 1 = OFF) and the promotion wait is PC.

Here:

* ``FR``, the fallback wait before R, is ``sat16((T_be_ret * factor) >> 4)``
  with the fallback factor of the kind, and ``WAIT_INF`` for a factor of 0.
  It is computed in the fallback pass, whose operand a is ``T_be_ret``
  instead of ``T_be`` when the request's R enable is set. A wait scaled from
  ``T_be`` would keep a dirty L2 clock gated through events where R already
  wins.
* ``PW`` is ``sat16(T_x << RET_CTRL.PROMO_SHIFT)`` of the kind, or
  ``WAIT_INF`` when RET_CTRL.PROMO_DIS of the kind is set.
* ``PC`` is the promotion constant of the kind (RET_PROMO), or ``WAIT_INF``
  when PROMO_DIS of the kind is set. Cases B, D and E of an L2 decide without
  waiting for break-even, so they have no ``T_x`` and use it.

The decision register carries ``deep`` and the promotion wait beside the
pre-flush wait. A mode, enable or default-depth write takes effect at the
next decision and leaves running waits, depths and promotion waits alone.

Decision latency
~~~~~~~~~~~~~~~~

A break-even request with the R enable set for an L2 issues the pass ``TX``
beside its pass ``T``. Its fallback pass does not depend on ``T``. With 16
cores idle in one cycle the datapath then carries 16 x 2 + 4 x 6 = 56 slots,
against 52 with R disabled, and the last decision lands near cycle 75,
against the target of 96 cycles. With R disabled no ``TX`` pass is issued and
the issue order of release 1.0 is kept.

Voltage, frequency and estimation
---------------------------------

Retention needs a minimum voltage. From the first cycle of a domain's retain
step (N_RETAIN) until its retention restore completes, the target VID of its
rail is at least the rail's RET_VID. ``pnc_dvfs`` reports for each domain,
on ``o_dom_ret_vid_ok``, whether the safe VID of its rail is at or above
RET_VID, and an R entry commits only once that bit is high. The retained
state is therefore never held with the switches off on a rail below RET_VID.
The chapter on voltage and frequency scaling gives the cycle timing of both
rules. A domain that is down counts as off for its PLL's need, for the PLL
enable and for the idle P-state vote. The rail floor and sleep VIDs are
applied as in release 1.0, and the retention VID is applied above them.

The power estimate adds, for each domain in RET, the retention leakage of its
kind (RET_LEAK) in place of its leakage table entry, so capping sees it.

Registers
---------

The registers below are added. The coefficient fields of RET_TBE, RET_TX and
RET_X are shadow registers committed by BE_COMMIT. The counters count events
since the control reset and wrap.

===========  ============  ==============  =====  ======  ======  ==============================================
Offset       Register      Field           Bits   Access  Reset   Description
===========  ============  ==============  =====  ======  ======  ==============================================
0x1D8        TIMEOUT4      RRESTORE        31:16  RW      0x0100  Retention restore acknowledge timeout
\                          RETAIN          15:0   RW      0x0100  Retention acknowledge timeout
0x300        RET_CTRL      PROMO_DIS_L2    17     RW      0       No promotion of an L2 in R
\                          PROMO_DIS_CORE  16     RW      0       No promotion of a core in R
\                          PROMO_SHIFT_L2  15:12  RW      0x2     PW of an L2 is T_x shifted left by this
\                          PROMO_SHIFT_CR  11:8   RW      0x2     PW of a core is T_x shifted left by this
\                          DEPTH_L2        5      RW      1       Default depth of an L2, 1 = OFF, 0 = R
\                          DEPTH_CORE      4      RW      1       Default depth of a core, 1 = OFF, 0 = R
\                          EN_L2           1      RW      0       R enabled for the L2s
\                          EN_CORE         0      RW      0       R enabled for the cores
0x304        RET_TBE       L2              31:16  RW      0x0010  T_be_ret of an L2, ticks
\                          CORE            15:0   RW      0x0004  T_be_ret of a core, ticks
0x308        RET_TX        CORE            15:0   RW      0x0040  T_x of a core, ticks
0x30C        RET_X         X_LINE          31:16  RW      0x0100  T_x slope of an L2, Q0.16 ticks per line
\                          X_FIXED         15:0   RW      0x0100  T_x of a clean L2, ticks
0x310        RET_PROMO     L2              31:16  RW      0x0400  PC of an L2, ticks
\                          CORE            15:0   RW      0x0200  PC of a core, ticks
0x314        RET_VID0      RAIL3..RAIL0    31:0   RW      0x30    Retention VID of rail r in the byte at 8r
0x318        RET_VID1      RAIL5..RAIL4    15:0   RW      0x30    Retention VID of rail r in the byte at 8(r-4)
0x31C        RET_LEAK      L2              31:16  RW      0x0000  Retention leakage of an L2, leakage units
\                          CORE            15:0   RW      0x0000  Retention leakage of a core, leakage units
0x340 + 4x   RET_COUNT[x]  PROMOTIONS      31:16  RO      0       Promotions of context x, x = 0 to 19
\                          ENTRIES         15:0   RO      0       R entries of context x
===========  ============  ==============  =====  ======  ======  ==============================================

Each byte of RET_VID0 and RET_VID1 resets to 0x30. RET_LEAK is in the units
of the leakage table and replaces a domain's table entry while it is in RET.

The event codes below are added. TO_RETAIN and TO_RRESTORE set the TIMEOUT
interrupt like the other timeouts. RET_LOST sets the new interrupt status bit
10, UNCORR, when it is logged or dropped.

====  ============  ==================================================
Code  Name          Event
====  ============  ==================================================
22    TO_RETAIN     Retention acknowledge timeout at entry
23    TO_RRESTORE   Retention restore acknowledge timeout
24    RET_LOST      Retention acknowledge fell while the state was held
====  ============  ==================================================

Unit seams
----------

The signals between units that R adds are listed below. Every one is driven
from a register or a decode of registers.

=====================  ================  ================  =====  ==================================================
Signal                 From              To                Width  Meaning
=====================  ================  ================  =====  ==================================================
be_req_ret             pnc_predict       pnc_breakeven     1      R enable sampled for the request
be_res_tx              pnc_breakeven     pnc_predict       16     T_x of the result
be_res_tbe_ret         pnc_breakeven     pnc_predict       16     Active T_be_ret of the result's kind
dec_deep               pnc_predict       pnc_domain_seq    1      Depth of the decision, 1 = OFF
dec_promo              pnc_predict       pnc_domain_seq    16     Promotion wait of the decision, ticks
seq_down               pnc_domain_seq    pnc_dep, dvfs     27     o_down
seq_ret                pnc_domain_seq    dep, dvfs, est    27     o_ret
seq_ret_busy           pnc_domain_seq    pnc_dep           27     o_ret_busy
seq_committed          pnc_domain_seq    pnc_dep           27     o_committed
seq_ret_fail           pnc_domain_seq    pnc_dep           27     o_ret_fail
seq_deep_hold          pnc_domain_seq    pnc_dep           27     L2 from its wait end with deep set until OFF
seq_flush_hold         pnc_domain_seq    pnc_dep           27     L2 holding at the start of its flush
seq_run                pnc_domain_seq    pnc_dep           27     State is RUN
seq_lost               pnc_domain_seq    pnc_dep           27     State is R_LOST
dom_ret_vid_ok         pnc_dvfs          pnc_domain_seq    27     Rail settled at or above RET_VID
seq_ret_entry          pnc_domain_seq    pnc_regs          20     Pulse: RET reached
seq_promo_start        pnc_domain_seq    pnc_regs          20     Pulse: promotion started
dep_ret_ok             pnc_dep           pnc_domain_seq    27     Every child committed (L2)
dep_depth_off          pnc_dep           pnc_domain_seq    27     Raise depth to OFF (cores)
dep_promote_deep       pnc_dep           pnc_domain_seq    16     Depth of the cluster promotion (cores)
dep_promote_now        pnc_dep           pnc_domain_seq    27     The core's L2 holds at the start of its flush
dep_parent_run         pnc_dep           pnc_domain_seq    27     Parent in RUN
dep_parent_lost        pnc_dep           pnc_domain_seq    27     Parent in R_LOST (cores)
dep_child_ret_fail     pnc_dep           pnc_domain_seq    27     A core of the cluster has o_ret_fail (L2)
dep_child_ret_busy     pnc_dep           pnc_domain_seq    27     A core of the cluster has o_ret_busy (L2)
=====================  ================  ================  =====  ==================================================

An L2's ``i_iso_ok`` counts a core that is down with its enables and
acknowledges low as dark, and the LLC's and fabric's count only domains that
are off. With R disabled ``o_down`` equals ``o_off`` and every added signal is
inert.
