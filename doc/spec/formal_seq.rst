Domain sequencer proofs
-----------------------

The sequencer is proved at the parameters that ``pnc_top`` gives it, once for
the cluster 0 L2 (``DOM`` = 16, four segments, a boot domain) and once for
core 0 (``DOM`` = 0, two segments, a boot domain). The harness
``pnc_formal_domain_seq`` connects the kind-dependent inputs as ``pnc_top``
does (promotion, WFI and quiesce acknowledge for cores only, the dirty count
for L2s only, the retention tree inputs of each kind as in the sequencer
chapter, and the other kind's ones at 0), derives the switch reset from the control reset with the two
cycles of lag of ``pnc_rst_clk``, and leaves every other input free in every
cycle. Resets may arrive at any time after the first three cycles, which are
held in reset because the switch enables need them after power-up.

Two assumptions describe the neighbours.

- A segment acknowledge rises only while its enable is high and falls only
  while it is low, as the staged switches behind the synchronizers answer.
- An L2 whose flush completed with a zero dirty count keeps the count at zero
  until a wake, because its cores are clock gated or off from N_HOLD on.

The harness keeps its own record of the entry from the handshakes at the
ports. A save counts when ``o_save_req`` and ``i_save_ack`` are high together
in N_SAVE, a clean flush when ``o_flush_go``, ``i_flush_done`` and a zero
dirty count are high together in N_FLUSH, and both records clear in RUN. A
restore counts when ``o_restore_req`` and ``i_restore_ack`` are high together
in X_RESTORE, and that record clears in X_RST. A retention restore counts
when X_RRESTORE sees the request and the acknowledge low, and that record
clears in X_RST, RUN and OFF. The harness also keeps the acknowledge as held
from the first cycle it is high with the request high until the request
falls, and takes a held acknowledge that reads low as a lost state. A lost
state discards the record of a save, because the retry of R_LOST clears
saved. The retention acknowledge, the rail status ``i_ret_vid_ok`` and, for
a core, ``i_parent_lost`` are free in every cycle. The harness also keeps the
clock enable and domain reset flops of ``pnc_rst_clk``. The properties are
given in the table below. Each is checked in every cycle after the first
three.

=============== ==================================================================
Property        Statement
=============== ==================================================================
Switch-off      A segment enable falls only at the edge that ends the commit cycle
                (N_RST without a wake or a lost state), with isolation high in
                the commit cycle and the cycle before it, and either a save in
                the current entry and, for an L2, a clean flush in the current
                entry and a zero dirty count in the commit cycle, or the
                retention request and acknowledge high and ret set in the
                commit cycle. The other cases are an X_SEG timeout, which drops
                only enables whose acknowledge is low, a core taken down under
                a lost L2 with isolation high, R_LOST with isolation and
                ``i_iso_ok`` high, and a control reset, with isolation high for
                the two cycles before.
Commit          The commit edge leads to N_SWOFF with every enable low. N_SWOFF
                is entered only from N_RST, or from X_SEG, X_CLK, X_HOLD, X_RST
                or X_RRESTORE of a core under a lost L2, and left only to OFF,
                FAULT, X_SEG,
                RET or R_LOST, to OFF, X_SEG or RET only with every used
                acknowledge low. RET is entered only from N_SWOFF with ret set
                and left only to X_SEG or R_LOST, so nothing aborts after the
                commit point.
Commit wake     A wake in the commit cycle leads to X_RST, or to X_RRESTORE
                when ret is set.
Wake kept       A wake seen in N_SWOFF or FAULT is dropped only under a lost
                L2. OFF is otherwise never entered with such a wake pending,
                and FAULT with a pending wake leads to X_SEG.
Lost parent     A core under a lost L2 in X_SEG, X_CLK, X_HOLD, X_RST or
                X_RRESTORE goes to N_SWOFF with every enable low and its
                request unchanged, or to R_LOST.
Rail            N_RETAIN leads to N_ISO only with ``i_ret_vid_ok`` high and ret
                set.
Isolation       Isolation is high whenever a used segment is not both enabled
                and acknowledged, and in N_RST, N_SWOFF, OFF, FAULT, X_SEG,
                X_CLK, X_RST, X_RESTORE, X_HOLD, RET and X_RRESTORE, in whose
                first cycle it was already high, so every abort into the
                retention restore keeps isolation as it was.
Isolation rise  Isolation rises only after a cycle with ``i_iso_ok`` high, in
                N_ISO without a wake or in R_LOST. It never changes at the
                edge at which the clock changes. The domain reset at the pin
                follows the reset column of the state, which in R_LOST is the
                isolation of the cycle before.
Release         Isolation falls only from X_RESTORE or X_ISO with every segment
                on, the parent's isolation released, the clock on and the domain
                reset released at the pin, ret low, and with a restore or a retention
                restore in this exit when any save has completed since the
                control reset, or from N_ISO on an abort by a wake without ret.
Clock           The clock at the pin is off in N_RETAIN, RET, R_FAULT and
                R_LOST, and differs from the clock column only while an L2
                parks in N_ISO or in N_ISO and N_RST with ret set, where it is
                off.
=============== ==================================================================

The core proof (``domain_seq_core``) is unbounded, by ``abc pdr``, and took
6 s of processor time (27 s of wall time on a loaded machine) in its last
run. The L2 proof (``domain_seq_l2``) is bounded, a search of depth 60 from
reset by ``abc bmc3``. It took 46 s of processor time and 164 s of wall time
in its last run. Depth 60 covers the boot exit, an R entry with its timeouts at one unit
(16 cycles), and an R exit, promotion or lost state after it. With the
retention logic added, ``abc pdr`` did not finish the L2 proof within 25
minutes, also with every decision held at depth OFF, where the proof of the
sequencer without retention took 7 s. The same rules are checked in
simulation by the concurrent assertions ``a_commit_ready``, ``a_commit_off``,
``a_commit_abort``, ``a_no_abort_after_commit``, ``a_swoff_ends_unpowered``,
``a_swoff_wake_kept``, ``a_off_without_wake``, ``a_iso_release``,
``a_seg_fall``, ``a_iso_rise``, ``a_clock_iso_apart``, ``a_iso_rrestore``,
``a_rst_release``, ``a_take_down``, ``a_ret_vid`` and ``a_ret_clock_off`` at
the end of ``pnc_domain_seq``, beside the assertions listed in its chapter.

Rail engine proofs
------------------

The rail engine is proved with two PLLs and the I/O domain, as the SOC rail
uses it, and with one PLL, as a cluster rail uses it. The harness
``pnc_formal_dvfs_rail`` holds the models below, each written from the
neighbour requirements of the DVFS chapter.

- The stage 1 to 3 pipeline of ``pnc_dvfs`` for the rail, fed with a free
  word per PLL in every cycle, a free floor, a free sleep VID and free enables
  of the other rails' PLLs.
- One P-state table per PLL and IO_VID, free but constant, so the firmware
  rule on table writes holds.
- A regulator that latches the VID at the rise of its request, moves the rail
  voltage monotonically towards it, and raises its acknowledge only for a
  request that is still high once the voltage has arrived. The acknowledge
  passes two synchronizer flops.
- PLLs whose lock rises only while enabled. A PLL runs at the word of its
  enable, and in an update at the old or the new word until its lock has
  fallen and risen again, after which it runs at the new word.
- One tracked domain per PLL and the I/O domain, each off, waiting for
  readiness or clocked. A waiting domain becomes clocked only with the
  registered readiness that ``pnc_dvfs`` would give it, and a domain that has
  just left OFF waits at least two cycles, because its segments must be
  granted and acknowledged first. Other domains of a PLL keep it on through
  a free input.
- Package sleep starts only with every domain off.

The clocked need of a PLL is the highest need, in its own table, of the words
it can be running at. The properties are given in the table below.

================ =================================================================
Property         Statement
================ =================================================================
Safe VID         The safe VID is never above the rail voltage.
Rail invariant   For every clocked domain whose PLL is enabled, the rail voltage
                 and the safe VID are at or above the clocked need of the PLL,
                 and the safe VID is at or above its recorded need. A clocked
                 I/O domain has the voltage and the safe VID at or above IO_VID.
Recorded need    An enabled PLL that is neither updating nor lost has a recorded
                 need equal to the need of the word it runs at.
Voltage first    A PLL is enabled or updated only to a word whose need is at or
                 below the settled VID of the cycle before.
Frequency first  A request that lowers the rail leaves every enabled PLL that had
                 a domain not off when it was decided at a clocked need at or
                 below the new VID, with no update running, and IO_VID at or
                 below the new VID when the I/O domain was not off.
================ =================================================================

Both proofs (``dvfs_rail_soc`` and ``dvfs_rail_cluster``) are unbounded, by
k-induction in ``smtbmc`` with yices at depth 6. On a loaded machine the
cluster proof took under 30 seconds and the SOC proof about 3 minutes. The
harness also asserts helper invariants that make the properties inductive:
the bookkeeping of the engine state, the pipeline need, the
regulator position against the settled VID, and the recorded need against the
clocked need. They are proved together with the properties. Values keep the
package widths (8-bit VIDs, 12-bit words) and the tables have all eight
entries. The concurrent assertions ``a_rail_down_need``, ``a_rail_down_io``,
``a_update_need`` and ``a_safe_below_vid`` at the end of ``pnc_dvfs_rail``
check the engine side of these rules in simulation, and ``a_rail_invariant``
of ``pnc_dvfs`` checks the rail invariant against the recorded need.

Acknowledge race
~~~~~~~~~~~~~~~~

The proofs above assume that no regulator timeout expires while an
acknowledge is crossing the synchronizer. The proof ``dvfs_rail_ack_race``
drops that assumption, with the domains off, no package sleep, a regulator
limit of 1 and no PLL limit. It checks the properties of the table above and
one more, that a request rises only with the acknowledge low at the
regulator and in both synchronizer flops.

Run as a bounded search of depth 34 against the engine without the quiet
wait, and before the added property, it found a fault at step 27. The
regulator acknowledged in the last cycle of a request that the engine ended by
a timeout. The engine saw the acknowledge still low in RAIL_REL, returned to
IDLE and raised the next request (VID 0xfd), and the delayed acknowledge then
arrived and was taken for it. The settled VID took the new value while the
rail was still at the old one (0x2e), so a domain could be declared ready
below its need. The neighbour requirements allow this timing, so the fault was
in the engine. It is fixed by the quiet wait of RAIL_REL after a timeout
(DVFS chapter, rail engine steps).

Against that engine the proof now fails at step 26, on the added property.
With the fix the proof is unbounded, by k-induction in ``smtbmc`` with yices
at depth 8, with the helper invariants of the proofs above asserted as well;
it takes a few seconds. An unbounded run by ``abc pdr`` without the helper
invariants took 6 minutes on one loaded machine and did not finish within
30 minutes on another, so it is not used. The concurrent
assertion ``a_rel_quiet`` of ``pnc_dvfs_rail`` checks the wait in simulation.

Package sleep handoff proofs
----------------------------

The handoff is proved across both clocks. The harness
``pnc_formal_pkg_seq`` places ``pnc_aon`` on the reference clock and
``pnc_pkg_seq`` on the control clock, and rebuilds between them the crossing
of ``pnc_rst_clk``: the reset chains of 2 and 8 flops, the synchronizers of
the acknowledge, the slept flag and the wake, the delayed acknowledge and the
wake pulse. The proofs run with the multiclock option of SymbiYosys. Both
clocks are free inputs, so their edges come in any order and at any ratio,
and the control clock also stops. A clock controller model
(``pnc_formal_clk_ctrl``, shared with the always-on harness below) begins a
stop of the control clock only while ``o_clk_req`` is low and completes it
any number of reference cycles later. When the request rises again before
the stop completes, the stop completes no later than the 8th reference edge
after the rise. The interface permits a fall of ready up to the 7th, and the
8th stands for a first synchronizer stage that resolves late. The model
starts the clock only while the request is high and after at least three
reference cycles stopped, and reports ready while the clock runs. A synchronizer flop takes the value present at its clock edge, so
metastability is not modelled beyond the two-flop delay. The time base keeps
its 32 bits and 24 reference cycles per tick.

The assumptions are these.

- The always-on reset and the control reset are applied at the start, and the
  control reset is held until the control clock has given every control flop
  its reset edges. The control reset pin may then pulse at any time.
- A wake pin stays high for three reference cycles and until the control
  domain has seen it. The wake pin drives the external wake of the always-on
  part and, through two control flops, ``i_wake_any`` of the sequence. The
  other sequence inputs are free.
- In ``pkg_seq_wake`` only, an APB select that is high at a reference edge
  while the control clock is stopped stays high until the clock runs, because
  the bus cannot complete the transfer before. This is an integration
  requirement of the APB slave (section APB4 slave of the interface
  specification), and the top-level checker
  ``apb_select_held_while_clock_stopped`` holds the testbench to it in every
  top-level test.

The first assumption matters at power-on. When the control clock gives no
edge while the control reset is low, the handoff request flop keeps its
power-up value, and the always-on part can take it for a request and
acknowledge it. The properties are given in the table below.

=============== ================ =================================================
Proof           Property         Statement
=============== ================ =================================================
pkg_seq_entry   Entry            ``o_handoff_req`` is high only after an entry in
                                 which every control cycle from PLL_OFF to the end
                                 of SCAN saw PKG_CTRL.EN, a valid time base, every
                                 domain asleep, no DOM_ON bit and no wake.
pkg_seq_entry   Cancel           A wake, or a domain not asleep, seen in a control
                                 cycle with the request high keeps ``o_cancel``
                                 high from the next control cycle to the end of
                                 the wake-pulse cycle.
pkg_seq_stop    Stop             The control clock request falls only at a
                                 reference edge at which the sequence is in
                                 HANDOFF with its request high.
pkg_seq_wake    Wake             A wake source (the wake pin, the APB select or
                                 ``o_cancel`` of the sequence) never meets a low
                                 clock request for more than three reference
                                 cycles, whether or not the clock has stopped.
pkg_seq_wake    Acknowledge      The always-on acknowledge is high only while the
                                 control clock runs.
=============== ================ =================================================

All three proofs are unbounded and run by ``abc pdr``. For ``pkg_seq_stop``
and ``pkg_seq_wake`` the harness also asserts helper invariants, which are
proved together with the properties:

- the reset chains fill in order, the 2-flop and 8-flop control chains agree
  in their first two flops, and a control flop sampled in reset holds its
  reset value;
- at power-on the always-on flops hold their reset values from the third to
  the ninth reference edge, and the control reset is not seen released before
  the ninth;
- the always-on state matches its clock request and acknowledge, CLEAR holds
  the boot flag, and the clock-ready flag passes its two synchronizer flops in
  order, falling only in SLEEP or WAKE and rising only outside SLEEP, with no
  stop begun outside those two states;
- each phase of the handshake (before the request, in HANDOFF, after the wake
  pulse) fixes the always-on state and the flops of both synchronizers, a
  request left from before a control reset stays in the request synchronizer
  while the boot flag is set, so CLEAR cannot end before it falls, and a
  request seen in RUN with the clock running belongs to the current HANDOFF;
- for ``pkg_seq_wake``, a wake source counted against a low request has
  reached the first wake synchronizer flop, after two counts the second, and
  after three the always-on part has left SLEEP.

The run times below were measured with the four package proofs started
together on the shared 8-core machine at a load average of about 34, and
include the sby start-up.

=============== ========== ==========
Proof           Engine     Wall time
=============== ========== ==========
pkg_seq_entry   abc pdr    32 s
pkg_seq_stop    abc pdr    43 s
pkg_seq_wake    abc pdr    44 s
=============== ========== ==========

The stop and wake proofs ran by k-induction at depth 4 until the clock request
was allowed to rise before ready falls. In WAKE a begun stop may now still
complete, so the ready invariant no longer holds there and the two proofs
were moved to ``abc pdr``. The helper invariants keep ``abc pdr`` fast. On
the harness before that change, the stop property took 586 s without them
while the load average rose from 9 to 28, and 10 s with them. Note that the
invariants fix the handshake timing exactly, so a change of that timing can
fail an invariant while the property still holds. Holding
``o_handoff_req`` one control cycle past HANDOFF, for example, keeps the Stop
property true (``abc pdr`` without the invariants passes in 1,069 s), but
``pkg_seq_stop`` then fails on the invariant that ties the request to HANDOFF.

The wake rule is also proved on the always-on part alone (``aon_wake``). The
harness ``pnc_formal_aon`` leaves every control-domain input of ``pnc_aon``
free, which covers every timing of the request, the deadline and the cancel,
and keeps the clock controller model above. It assumes that a wake source
that is high while the clock is stopped stays high until the clock runs
again, which ``pkg_seq_wake`` shows for the cancel flop of the sequence. It
also proves that the acknowledge is high only while the clock runs, and that
the slept flag during the acknowledge is 1 exactly when the clock stopped
since the always-on part last left RUN or CLEAR. The proof is unbounded, by
``abc pdr``, and takes a few seconds. With 10 cycles of clock confirmation in
place of 11 it fails on both of these properties, so the confirmation is no
longer than the late-resolving stop of the model requires. Together with the
Cancel property, the wake proofs show that a wake seen by the control domain
in the handoff restarts the clock.

The concurrent assertions ``a_req_after_clean_entry``, ``a_cancel_on_wake``
and ``a_cancel_held`` of ``pnc_pkg_seq`` and ``a_sleep_on_request`` and
``a_wake_restarts_clock``, ``a_kept_clock_waits`` and ``a_slept_on_stop`` of
``pnc_aon`` check the two halves of these rules in simulation.

Fault checks
------------

Each proof was run against a copy of the RTL with one line changed, as the
table below gives. A fault marked failed gave a counterexample. A fault marked
not proved left the induction step of the rail engine proof failing on one of
its invariants, without a counterexample from the reset state within the
depth of 6. The copies are not kept.

================== ================================================================ ==========
Proof              Fault                                                            Result
================== ================================================================ ==========
domain_seq_l2      N_SWOFF goes to OFF with wake_pend set                           failed
domain_seq_l2      N_ISO moves to N_RST without waiting for isolation               failed
domain_seq_l2      N_FLUSH accepts a done with a nonzero dirty count                failed
domain_seq_l2      N_SAVE accepts an acknowledge without its request                failed
domain_seq_core    X_RESTORE accepts an acknowledge without its request             failed
domain_seq_core    X_ISO releases isolation before the parent's                     failed
domain_seq_core    A wake in N_SWOFF goes to X_RST                                  failed
domain_seq_core    R_LOST drops the enables without ``i_iso_ok``                    failed
domain_seq_core    N_RETAIN completes without ``i_ret_vid_ok``                      failed
domain_seq_core    A core under a lost L2 is not taken down from X_RST              failed
domain_seq_core    A wake in N_ISO with isolation low goes to X_RRESTORE            failed
dvfs_rail_cluster  An update is eligible above the settled VID                      not proved
dvfs_rail_cluster  down_safe ignores the recorded needs                             not proved
dvfs_rail_cluster  The safe VID is the settled VID also while lowering              not proved
dvfs_rail_cluster  An update records only the new word's need                       not proved
dvfs_rail_ack_race RAIL_REL ends on the first acknowledge low also after a timeout  failed
pkg_seq_entry      A faulted domain counts as asleep                                failed
pkg_seq_entry      A domain that leaves OFF in HANDOFF does not set cancel          failed    
aon_wake           Cancel is left out of the wake sources                           failed
aon_wake           SLEEP is left only on a wake with the deadline                   failed
aon_wake           The clock request stays low in WAKE                              failed
aon_wake           WAKE confirms the clock after 10 cycles in place of 11           failed
aon_wake           WAKE takes any high ready as a running clock                     failed
aon_wake           The slept flag is set on entry to SLEEP                          failed
aon_wake           SLEEP is left on a wake only once ready is low                   failed
================== ================================================================ ==========

The stop and wake proofs by ``abc pdr`` were run against the faults in the
table below, two at a time at a load average of about 35. A fault marked with a
step gave a counterexample from reset on an assertion of the proof, either
its property or a helper invariant, at that step of the multiclock model, in
which either clock or both may have an edge.

=============== ============================================================= ====================
Proof           Fault                                                         Result
=============== ============================================================= ====================
pkg_seq_stop    The always-on part sleeps without a request                   step 26, 6 s
pkg_seq_stop    ACK returns to RUN without waiting for the request to fall    step 156, 1,181 s
pkg_seq_stop    Boot ignores a control reset until the boot flag is set       step 20, 5 s
pkg_seq_wake    Cancel is left out of the wake sources                        no result in 1,200 s
pkg_seq_wake    SLEEP is left only on a wake with the deadline                step 17, 16 s
pkg_seq_wake    The clock request stays low in WAKE                           step 31, 6 s
pkg_seq_wake    WAKE confirms the clock after 10 cycles in place of 11        step 191, 41 s
pkg_seq_wake    WAKE takes any high ready as a running clock                  step 157, 65 s
pkg_seq_wake    SLEEP is left on a wake only once ready is low                step 21, 5 s
=============== ============================================================= ====================

The cancel fault is caught by ``aon_wake`` in 3 s.
