Domain sequencer (pnc_domain_seq)
=================================

``pnc_domain_seq`` moves one power domain between running and power gated.
One instance is placed per domain, 27 in all, selected by the parameter
``DOM``. The domain's kind, number of switch segments and parent come from
``dom_kind()``, ``dom_segs()`` and ``dom_parent()`` in ``pnc_pkg``. The entry
follows the C6 steps of the CPU/CPU-GPU idle-behavior and power-gating study,
section III: quiesce, clock gate, pre-flush wait, flush, state save,
isolation, domain reset and switch-off. The exit runs them in reverse.

The sequencer is a single state register with one flop for every handshake
output to the SoC, a 16-bit wait countdown, one shared timeout counter and
one pending event. It is split into the modules in the table below.

===================== ========================================================
Module                Contents
===================== ========================================================
``pnc_domain_seq``    State register, step rules, handshake and segment
                      flops, wait countdown, clock and reset of the next state
``pnc_seq_timer``     Timeout limit of the current state and the timeout
                      counter
``pnc_seq_event``     Ranked pending event for the event log
``pnc_seq_ret``       Retention request, held and retained flags, quiet
                      count, promotion wait, R busy and fail status, and the
                      count pulses of R entries and promotions
===================== ========================================================

Partial-state retention (R) adds a second, shallower end to the entry for
cores and L2s. Its rules are given in the section on retention below, and
every rule elsewhere in this chapter applies to R except where that section
says otherwise. With ``i_dec_deep`` held at 1 no R state is ever reached, and
the sequencer behaves exactly as without retention, cycle for cycle.

The domain clock enable and domain reset are registered in ``pnc_rst_clk``
from ``o_clk_en_nxt`` and ``o_rst_n_nxt``, which the sequencer computes as the
clock and reset values of its next state. The clock enable and reset at the
pins are therefore a function of the current state, and they change at the
same clock edge as the state.

Throughout this section a cycle is named by the value of the state register
during it. An action "registered in cycle t" is computed in cycle t and is
seen at the flop output, and at the pin for outputs to the SoC, from cycle
t + 1. Every input is taken as seen in the cycle, after the two-flop
synchronizers of ``pnc_rst_clk`` where the input comes from outside the block.

Ports
-----

The ports are listed in the table below. They are connected by name at
``g_seq[d].u_seq`` in ``pnc_top``. Timeouts are in units of 16 control cycles,
and 0 disables a timeout. ``S`` is ``dom_segs(DOM)``. Only segments 0 to
S - 1 are used, and the outputs of unused segments are constant 0.

================== ===== ====== ==============================================
Port               Dir   Width  Function
================== ===== ====== ==============================================
i_clk              in    1      Control clock
i_rst_n            in    1      Synchronized control reset, active low
i_rst_sw_n         in    1      Reset of the segment enable flops, active low
i_tick             in    1      One-cycle pulse per time-base tick
i_sw_on            in    1      Firmware keeps the domain on (DOM_ON bit)
i_retry            in    1      Retry pulse for a held exit (DOM_RETRY bit)
i_to_quiesce       in    16     Quiesce acknowledge timeout
i_to_save          in    16     Save acknowledge timeout
i_to_restore       in    16     Restore acknowledge timeout
i_to_switch        in    16     Segment acknowledge timeout
i_to_ready         in    16     Readiness timeout of the clock-on step
i_to_retain        in    16     Retention acknowledge timeout (TIMEOUT4)
i_to_rrestore      in    16     Retention restore timeout (TIMEOUT4)
i_uncore_delay     in    16     Entry delay of the LLC and fabric, ticks
i_dec_valid        in    1      Decision for this domain's context
i_dec_wait         in    16     Pre-flush wait of the decision, ticks
i_dec_deep         in    1      Depth of the decision, 1 = OFF, 0 = R
i_dec_promo        in    16     Promotion wait of the decision, ticks
i_promote          in    1      Cluster promotion (cores only)
i_wake             in    1      Wake of the domain or a descendant
i_entry_ok         in    1      Children allow entry
i_iso_ok           in    1      Every child is dark
i_parent_pg        in    1      Parent has power good
i_parent_clk       in    1      Parent clock is enabled
i_parent_iso_off   in    1      Parent isolation is released
o_seg_req          out   1      Request for a grant of the next segment
i_seg_grant        in    1      Grant from the rush arbiter
i_ready            in    1      Rail and PLL of the domain are ready
i_ret_ok           in    1      Every core of the cluster committed (L2)
i_depth_off        in    1      The L2 holds its depth at OFF (cores)
i_promote_deep     in    1      Depth of the cluster promotion (cores)
i_promote_now      in    1      The L2 holds at the start of its flush
                                (cores)
i_parent_run       in    1      Parent in RUN
i_parent_lost      in    1      Parent in R_LOST (cores)
i_child_ret_fail   in    1      A core of the cluster has ``o_ret_fail``
                                (L2)
i_child_ret_busy   in    1      A core of the cluster has ``o_ret_busy``
                                (L2)
i_ret_vid_ok       in    1      Rail settled at or above its RET_VID
i_idle             in    1      Core in WFI (1 for other kinds)
i_quiesce_ack      in    1      Quiesce acknowledge (0 for other kinds)
i_save_ack         in    1      Retention save acknowledge
i_restore_ack      in    1      Retention restore acknowledge
i_seg_ack          in    4      Segment acknowledges
i_ret_ack          in    1      Retention acknowledge, synchronized
o_flush_go         out   1      Flush wanted, to ``pnc_flush_if`` (L2 only)
i_flush_busy       in    1      Flush handshake not at rest
i_flush_done       in    1      Flush completed, one-cycle pulse
i_flush_error      in    1      Flush watchdog expired, one-cycle pulse
i_dirty_zero       in    1      L2 dirty count is zero (1 for other kinds)
o_quiesce_req      out   1      Quiesce request (cores only)
o_iso              out   1      Isolation, 1 = outputs clamped
o_save_req         out   1      Retention save request
o_restore_req      out   1      Retention restore request
o_seg_en           out   4      Segment enables
o_ret_req          out   1      Retention request, to the pin
o_clk_en_nxt       out   1      Next value of the domain clock enable flop
o_rst_n_nxt        out   1      Next value of the domain reset flop
o_state            out   5      Current state (``seq_state_e``)
o_off              out   1      Unpowered with its state given up
o_gated            out   1      Clock gated in entry, or later, or off
o_pwr_good         out   1      Every used segment enabled and acknowledged
o_clk_on           out   1      Domain clock enable at the pin
o_awake            out   1      Running or quiescing
o_faulted          out   1      In FAULT, X_HOLD, R_FAULT or R_LOST
o_promote          out   1      L2 promotes its cores (one-cycle pulse)
o_down             out   1      In OFF, FAULT, RET or R_LOST
o_ret              out   1      State held in retention
o_ret_busy         out   1      Busy with R, from N_RETAIN to RUN or OFF
o_committed        out   1      Past the commit point
o_ret_fail         out   1      An R entry or promotion has failed
o_deep_hold        out   1      L2 leaving or past its wait with depth OFF
o_flush_hold       out   1      L2 at the start of a flush, go low
o_run              out   1      State is RUN
o_lost             out   1      State is R_LOST
o_ret_entry        out   1      R switch-off completed (one-cycle pulse)
o_promo_start      out   1      Promotion started (one-cycle pulse)
o_evt_valid        out   1      An event is pending
o_evt_code         out   5      Code of the pending event (``evt_code_e``)
i_evt_ack          in    1      The log has taken the pending event
================== ===== ====== ==============================================

``o_iso``, ``o_quiesce_req``, ``o_save_req``, ``o_restore_req``,
``o_ret_req``, ``o_seg_en``, ``o_flush_go``, ``o_evt_valid``, ``o_evt_code``,
``o_ret``, ``o_ret_busy``, ``o_ret_fail``, ``o_ret_entry`` and
``o_promo_start`` come straight from flops. ``o_off``, ``o_gated``,
``o_clk_on``, ``o_awake``, ``o_faulted``, ``o_promote``, ``o_state``,
``o_down``, ``o_committed``, ``o_deep_hold``, ``o_flush_hold``, ``o_run`` and
``o_lost`` are decodes of flops. For the LLC, fabric and device domains every
retention output is constant 0, except ``o_down``, which equals ``o_off``
there.
``o_pwr_good`` is a function of the segment enable flops and the synchronized
acknowledges. ``o_seg_req`` depends on flops, the synchronized acknowledges,
``i_parent_pg`` and ``i_parent_lost``. None of these depends on ``i_wake``
or ``i_seg_grant``.
``o_clk_en_nxt`` and ``o_rst_n_nxt`` depend combinationally on every input
that can change the state, ``i_wake`` included.

Registers
---------

The sequencer holds the registers in the table below. All are reset by
``i_rst_n`` except the segment enables.

============== ======= ============== =======================================
Register       Width   Reset          Contents
============== ======= ============== =======================================
state          5       OFF            Current step (``seq_state_e``)
iso            1       1              Isolation output
quiesce        1       1 (core), 0    Quiesce request output
save           1       0              Save request output
restore        1       0              Restore request output
go             1       0              Flush request to ``pnc_flush_if``
seg_en         S       0              Segment enable outputs
wait           16      0              Pre-flush wait countdown, ticks
to_cycle       4       0              Timeout prescaler, cycles (timer)
to_count       16      0              Timeout count, units of 16 cycles
                                      (timer)
saved          1       0              A save has completed since reset
park           1       0              L2 clock stopped in N_ISO
wake_pend      1       boot           Wake to serve once power-down ends,
                                      or the retain step withdrawn
deep           1       1              Depth of the entry, 1 = OFF
promo          1       0              Promotion in progress
evt_valid      1       0              Event pending (event module)
evt_code       5       0              Pending event code (event module)
ret_req        1       0              Retention request output (ret module)
held           1       0              Acknowledge seen high since the
                                      request rose (ret module)
ret            1       0              State held in retention (ret module)
quiet          2       0              Cycles with request and acknowledge
                                      low, saturating at 2 (ret module)
promo_wait     16      0              Promotion wait countdown, ticks (ret
                                      module)
busy           1       0              ``o_ret_busy`` (ret module)
fail           1       0              ``o_ret_fail`` (ret module)
entry          1       0              ``o_ret_entry`` (ret module)
promo_start    1       0              ``o_promo_start`` (ret module)
============== ======= ============== =======================================

For the LLC, fabric and device domains ``deep`` is constant 1 and every
register of the ret module is constant 0.

``seg_en`` is reset by ``i_rst_sw_n``, which asserts two cycles after
``i_rst_n``. While ``i_rst_n`` is low and ``i_rst_sw_n`` is still high the
enables hold their values, so that isolation, which takes its reset value at
the first reset edge, always leads the switch-off of a control reset.
``wake_pend`` resets to ``BOOT_MASK[DOM]``.

Timer, event and retention modules
----------------------------------

``pnc_seq_timer``, ``pnc_seq_event`` and ``pnc_seq_ret`` are placed once in
every sequencer, as ``u_timer``, ``u_event`` and ``u_ret``, and are connected
by name. The timer and event modules do not depend on ``DOM``. The ports of ``pnc_seq_timer`` are given in the table below.

================== ===== ====== ==============================================
Port               Dir   Width  Function
================== ===== ====== ==============================================
i_clk              in    1      Control clock
i_rst_n            in    1      Synchronized control reset, active low
i_to_quiesce       in    16     Quiesce acknowledge timeout
i_to_save          in    16     Save acknowledge timeout
i_to_restore       in    16     Restore acknowledge timeout
i_to_switch        in    16     Segment acknowledge timeout
i_to_ready         in    16     Readiness timeout of the clock-on step
i_to_retain        in    16     Retention acknowledge timeout
i_to_rrestore      in    16     Retention restore timeout
i_state            in    5      Current state of the sequencer
i_restart          in    1      The count restarts at the end of the cycle
o_expired          out   1      The timeout of ``i_state`` has expired
================== ===== ====== ==============================================

The timeout inputs come straight from the sequencer's ports. ``i_restart`` is
high in every cycle at whose end the state changes, and in X_SEG as the
section on timeouts gives. ``o_expired`` is the expiry defined there, a
decode of the counter flops and of ``i_state`` and the limits. The ports of
``pnc_seq_event`` are given in the table below.

================== ===== ====== ==============================================
Port               Dir   Width  Function
================== ===== ====== ==============================================
i_clk              in    1      Control clock
i_rst_n            in    1      Synchronized control reset, active low
i_code             in    5      Event registered in this cycle, NONE for none
o_valid            out   1      An event is pending (``o_evt_valid``)
o_code             out   5      Code of the pending event (``o_evt_code``)
i_ack              in    1      The log has taken the pending event
================== ===== ====== ==============================================

``i_code`` carries the event that the step rules log in the cycle, and the
module keeps or replaces the pending event by the ranking given in the
section on events. ``o_valid`` and ``o_code`` come straight from its flops.

``pnc_seq_ret`` holds the retention handshake and the R status registers. Its
parameter ``EN`` is 1 for cores and L2s and 0 for every other kind, which
holds all its flops at 0. The step rules compute the next values of the
request and of the retained flag, and the module registers them. Its ports
are given in the table below.

================== ===== ====== ==============================================
Port               Dir   Width  Function
================== ===== ====== ==============================================
i_clk              in    1      Control clock
i_rst_n            in    1      Synchronized control reset, active low
i_tick             in    1      One-cycle pulse per time-base tick
i_state            in    5      Current state of the sequencer
i_state_nxt        in    5      Next state of the sequencer
i_req_nxt          in    1      Next value of the retention request
i_ret_nxt          in    1      Next value of the retained flag
i_promo_nxt        in    1      Next value of promo
i_evt              in    5      Event registered in this cycle
i_promo_load       in    1      Entry starts, load the promotion wait
i_promo_wait       in    16     Promotion wait of the decision
i_ret_ack          in    1      Retention acknowledge, synchronized
o_req              out   1      Retention request flop (``o_ret_req``)
o_ret              out   1      Retained flag (``o_ret``)
o_lost             out   1      Request and held high, acknowledge low
o_quiet            out   1      Request and acknowledge low for the third
                                cycle running
o_promo_due        out   1      Promotion wait reads 0
o_busy             out   1      ``o_ret_busy``
o_fail             out   1      ``o_ret_fail``
o_entry            out   1      ``o_ret_entry``
o_promo_start      out   1      ``o_promo_start``
================== ===== ====== ==============================================

The registers of the module change as follows, at the end of every cycle.

* ``held`` is set when the request and the acknowledge are high together and
  cleared when the request is registered low.
* ``quiet`` counts the cycles in which the request and the acknowledge are
  both low, up to 2, and restarts at 0 in any other cycle. ``o_quiet`` is
  high in a cycle with both low and ``quiet`` at 2, which is the third such
  cycle in a row.
* ``promo_wait`` is loaded from ``i_promo_wait`` when an entry starts from
  RUN. In RET it is lowered by one in each cycle with ``i_tick`` high,
  unless it reads 0 or WAIT_INF, and it holds in every other state.
* ``busy`` is set when the next state is N_RETAIN and cleared when the next
  state is RUN or OFF.
* ``fail`` is set in a cycle with ``busy`` high that logs a timeout,
  FLUSH_ERR or RET_LOST, and cleared when the next state is RUN or OFF.
* ``entry`` is set for one cycle at the end of N_SWOFF when ``ret`` is high
  and the next state is RET or X_SEG. ``promo_start`` is set for one cycle
  when RET moves to X_SEG with promo set.

States
------

The state encoding is ``seq_state_e`` in ``pnc_pkg``, also read by firmware in
DOM_STATE. The table below gives, for every state, the domain clock enable
and domain reset at the pins and the status decodes. A 1 under reset means the
domain reset is asserted (``o_dom_rst_n`` low).

========== ===== ===== ===== ===== ===== ======= ==========================
State      Value Clock Reset off   gated awake   Step
========== ===== ===== ===== ===== ===== ======= ==========================
OFF        0     0     1     1     1     0       Powered off
X_SEG      1     0     1     0     0     0       Switching segments on
X_CLK      2     0     1     0     0     0       Waiting to enable the
                                                 clock
X_RST      3     1     1     0     0     0       Clock on, reset held
X_RESTORE  4     1     0     0     0     0       Retention restore
X_ISO      5     1     0     0     0     0       Waiting to release
                                                 isolation
X_QUIESCE  6     1     0     0     0     0       Quiesce release
RUN        7     1     0     0     0     1       Running
N_HOLD     8     1     0     0     0     0       L2 waiting for its cores
N_QUIESCE  9     1     0     0     0     1       Quiesce
N_CLKGATE  10    0     0     0     1     0       First clock-gated cycle
N_WAIT     11    0     0     0     1     0       Pre-flush wait
N_FLUSH    12    1     0     0     1     0       L2 flush
N_SAVE     13    1     0     0     1     0       Retention save
N_ISO      14    1 (a) 0     0     1     0       Isolation
N_RST      15    1 (b) 1     0     1     0       Domain reset, commit cycle
N_SWOFF    16    0     1     0     1     0       Switching segments off
A_UNWIND   17    1     0     0     0     0       Entry aborted
FAULT      18    0     1     1 (c) 1     0       Timed out after commit
X_HOLD     19    0     1     0     0     0       Exit held until retried
N_RETAIN   20    0     0     0     1     0       Retention request and
                                                 acknowledge
RET        21    0     1     0     1     0       In retention, segments
                                                 off
X_RRESTORE 22    1     1     0     0     0       Retention restore, reset
                                                 held
R_FAULT    23    0     0     0     1     0       Retention acknowledge
                                                 missing at entry
R_LOST     24    0     1 (d) 1     0     0       Retained state lost
========== ===== ===== ===== ===== ===== ======= ==========================

(a) The clock of N_ISO is 0 while park is set, which only an L2 does, and
while ret is set.

(b) The clock of N_RST is 0 while ret is set.

(c) ``o_off`` is 0 in FAULT while ret is set.

(d) The reset of R_LOST is asserted only while isolation is high, so it
follows the isolation rise by one cycle.

``o_clk_on`` is the clock of the current state, park and ret, and
``o_clk_en_nxt`` is the clock of the next state, next park and next ret.
``o_rst_n_nxt`` is the inverse of the reset column of the next state, taken
with the current isolation for R_LOST.
``o_faulted`` is high in FAULT, X_HOLD, R_FAULT and R_LOST. The other outputs
follow their registers.

Only some states are reached by each kind, as the table below shows. Every
other encoding is illegal and is checked by an assertion.

=========== ================================================================
Kind        States never reached
=========== ================================================================
Core        N_HOLD, N_FLUSH
L2          N_QUIESCE, X_QUIESCE
LLC, fabric N_HOLD, N_QUIESCE, N_FLUSH, X_QUIESCE, N_RETAIN, RET, X_RRESTORE,
            R_FAULT, R_LOST
Device      N_HOLD, N_QUIESCE, N_FLUSH, X_QUIESCE, N_RETAIN, RET, X_RRESTORE,
            R_FAULT, R_LOST
=========== ================================================================

Step rules
----------

The state changes at most once per cycle. In each state the rules below are
tried in the order given, and the first whose condition holds is applied.
Actions listed with a rule are registered in the same cycle, so they appear
together with the new state. A state left without a rule holds. Requests
that a step raises "when low" follow the four-phase rule: the request rises
only in a cycle in which it is low and its acknowledge is seen low, so an
acknowledge left over from an earlier handshake or from before a control
reset is never taken for a new one. A step that completes on an acknowledge
drops its request at once and does not wait for the acknowledge to fall.
That wait happens before the next request of the same handshake.

``next`` is the lowest-numbered used segment whose enable is low, and
"all on" means every used segment has its enable and its acknowledge high.
After the wait, the entry goes to N_FLUSH for an L2 and to N_SAVE for every
other kind when its depth is OFF, and to N_RETAIN when its depth is R (see
the section on retention, which also gives when an L2 may take that step). "Timeout" is the expiry defined in the section on timeouts.

Entry
~~~~~

Entry starts from RUN when the trigger of the domain's kind holds together
with ``i_wake`` low, ``i_sw_on`` low and ``i_idle`` high. The triggers are
given in the table below. A decision and a wake in the same cycle leave the
domain in RUN, and the decision is dropped. A decision in any other state is
ignored. A core or L2 that starts its entry also loads ``deep`` from
``i_dec_deep`` and the promotion wait from ``i_dec_promo``.

========= ===================== ========== ==================================
Kind      Trigger               Next state ``wait`` loaded with
========= ===================== ========== ==================================
Core      ``i_dec_valid``       N_QUIESCE  ``i_dec_wait``
L2        ``i_dec_valid``       N_HOLD     ``i_dec_wait``
LLC,      ``i_entry_ok``        N_CLKGATE  ``i_uncore_delay``
fabric
Device    ``i_entry_ok``        N_CLKGATE  0
========= ===================== ========== ==================================

The entry steps are given in the table below.

=========== ========================================= =============================
State       Condition                                 Action and next state
=========== ========================================= =============================
N_HOLD      1. ``i_wake``                             RUN, log ABORT
            2. ``i_entry_ok``                         N_CLKGATE
N_QUIESCE   1. ``i_wake``                             A_UNWIND, log ABORT
            2. quiesce high, ``i_quiesce_ack``        N_CLKGATE
            3. timeout                                A_UNWIND, log TO_QUIESCE
            4. quiesce low, ``i_quiesce_ack`` low     raise quiesce
N_CLKGATE   1. ``i_wake``                             A_UNWIND, log ABORT
            2. wait is 0 or ``i_promote``             step after the wait
            3. otherwise                              N_WAIT
N_WAIT      1. ``i_wake``                             A_UNWIND, log ABORT
            2. wait is 0                              step after the wait
            3. ``i_promote``                          wait = 0
            4. ``i_tick``, wait is not WAIT_INF       wait = wait - 1
N_FLUSH     1. ``i_wake``                             drop go, A_UNWIND, log ABORT
            2. go high, ``i_flush_done``,             drop go, N_SAVE
               ``i_dirty_zero``
            3. go high, ``i_flush_done``              drop go (flush again)
            4. go low, ``i_flush_busy`` low,          raise go
               ``i_child_ret_busy`` low
            5. ``i_flush_error``, go high,            drop go, wait = WAIT_INF,
               ``i_flush_busy`` low                   N_WAIT, log FLUSH_ERR
            6. ``i_flush_error``                      drop go, wait = WAIT_INF,
                                                      N_WAIT, log TO_FLUSH
            7. go low, ``i_child_ret_fail``           wait = WAIT_INF, N_WAIT
N_SAVE      1. ``i_wake``                             drop save, A_UNWIND,
                                                      log ABORT
            2. save high, ``i_save_ack``              drop save, set saved, N_ISO
            3. timeout                                drop save, wait = WAIT_INF,
                                                      N_WAIT, log TO_SAVE
            4. save low, ``i_save_ack`` low,          raise save
               ``i_dirty_zero``
N_ISO       1. ``i_wake``, ret and iso high           X_RRESTORE, log ABORT
            2. ``i_wake``, ret high                   drop the request, clear
                                                      ret, set wake_pend,
                                                      N_RETAIN, log ABORT
            3. ``i_wake``, park and iso high          clear park, A_UNWIND,
                                                      log ABORT
            4. ``i_wake``                             drop iso, clear park,
                                                      A_UNWIND, log ABORT
            5. iso high                               clear park, N_RST
            6. ``i_iso_ok``                           raise iso
            7. L2, ret low                            set park
N_RST       1. ``i_wake``                             X_RST (ret low) or
                                                      X_RRESTORE (ret high),
                                                      log ABORT
            2. otherwise                              drop every seg_en, N_SWOFF
N_SWOFF     1. every used ``i_seg_ack`` low,          clear wake_pend, X_SEG,
               ``i_wake`` or wake_pend,               log GATED
               ``i_parent_lost`` low
            2. every used ``i_seg_ack`` low           OFF (ret low) or RET (ret
                                                      high), log GATED
            3. timeout                                FAULT, log TO_SWITCH, set
                                                      wake_pend if ``i_wake``
            4. ``i_wake``                             set wake_pend
=========== ========================================= =============================

Quiesce is used by cores only, and the flush by L2s only. Every step before
N_RST keeps the domain powered, out of reset and (before N_ISO) not isolated,
so those steps can be undone. The flush always runs at least once, even when
the dirty count already reads zero. ``i_flush_done`` is taken only while go
is high. A flush that completes with a nonzero count is run again once
``pnc_flush_if`` is at rest. ``i_flush_error`` is taken whether go is high
or low, and is dropped only in a cycle that raises go, because the handshake
has just come to rest. An L2 that never drops done after a flush, or never
answers an abort, holds ``i_flush_busy`` high, so go never rises again. The
watchdog of ``pnc_flush_if`` then ends the entry with TO_FLUSH. A done that is
already high when go rises is a protocol error, which ``pnc_flush_if``
reports at once (see below). The save request is never raised while the
dirty count is nonzero, which for an L2 is checked in the same cycle as the
request.

An error that arrives while go is high and ``i_flush_busy`` is low can only
be the protocol error of ``pnc_flush_if``, because a watchdog error that
arrives while go is high always finds the flush request high. Rule 5 logs it as
FLUSH_ERR. Its outcome is that of TO_FLUSH in every other respect. Let f be
the first cycle of N_FLUSH, with ``i_flush_busy`` low, and let done be high
at the interface in cycle f + 1, the first cycle with go high. The error is
seen in f + 2, the state is N_WAIT from f + 3 with FLUSH_ERR pending, and the
clock enable reads low at the pin from f + 3. The flush request never rises
at the L2 pins. A wake in f, f + 1 or f + 2 aborts the entry by rule 1
instead, and nothing is logged for the error.

Isolation is raised in N_ISO once every child is dark. N_ISO lasts at least
two cycles, so isolation reads high at the pins for one full cycle before the
domain reset is asserted, and for two before the segments switch off. The
clock runs in N_RST, so the domain sees one clock edge with its reset
asserted. The clock stops together with the segment enables.

L2 waiting for its cores
~~~~~~~~~~~~~~~~~~~~~~~~

An L2 reaches N_ISO once its cores are gated, which includes cores that
stay clock gated in N_WAIT for an unbounded time. The L2 has then flushed
and saved, so it waits with its clock stopped. The wait is held by park,
which is set only in N_ISO of an L2 and cleared on every exit from N_ISO.
The state stays N_ISO throughout, so DOM_STATE, ``o_gated`` and the rail and
PLL votes of ``pnc_dvfs`` are as for any other cycle of N_ISO.

Let n be the first cycle of N_ISO, which always has the clock on because
N_SAVE does. When ``i_iso_ok`` is high in n, the step runs exactly as in a
domain of any other kind, isolation is raised in n and N_RST follows in
n + 2. When ``i_iso_ok`` is low in n, park is set at the end of n, and the
clock enable reads low at the pin from n + 1. Let k be the first cycle after
n with ``i_iso_ok`` high. The sequence is then the following.

=================================== ================ ======================
Step                                Cycle (state)    Pin change
=================================== ================ ======================
Save acknowledge seen (N_SAVE)      n - 1            -
First N_ISO cycle, park set         n                save request low in n
Waiting, clock stopped              n + 1 to k       clock low in n + 1
Every core off, isolation raised    k                isolation in k + 1
N_RST, park cleared                 k + 2            clock and reset in
                                                     k + 2
N_SWOFF                             k + 3            clock and enables low
                                                     in k + 3
=================================== ================ ======================

The clock enable is low at the pin from n + 1 through k + 1 and high again
for the single N_RST cycle. Isolation therefore rises while the clock is
stopped and the clock never runs outside isolation between the save and the
domain reset, so the saved state stays valid. Isolation and the clock still
never change at the same edge. The energy model of the decision-quality
chapter charges each of the k - n + 1 cycles from n + 1 to k + 1 at
clock-gated power (288 eu per tick for an L2) instead of running power (648
eu per tick), because it classifies a powered domain by its clock enable at
the pin.

A wake while park is set aborts through A_UNWIND to RUN exactly as from
N_ISO without park. In the cycles n + 1 to k isolation is low, and the edge
that ends the wake cycle a enters A_UNWIND and turns the clock on, so the
clock enable reads high at the pin in a + 1 and RUN follows in a + 2. A core
woken from N_WAIT sees the same wake in the same cycle, so the clocks of the
core and of its L2 read high at the pins in the same cycle. In cycle k + 1
isolation is already high with the clock stopped. A wake there enters
A_UNWIND with the clock on and isolation still high, isolation falls at the
end of the first A_UNWIND cycle, and RUN follows one cycle later, in a + 3.

Commit point
~~~~~~~~~~~~

N_RST lasts exactly one cycle, and that cycle is the commit cycle: at its end
the sequencer registers every segment enable low unless ``i_wake`` is high.
Switch-off is not budgeted, and all used segments are switched off together.
A wake seen in the commit cycle or in any earlier entry cycle aborts the
entry. A wake seen in N_SWOFF, from the cycle after the commit cycle, is kept
in wake_pend. Power-down then completes, GATED is logged, and the exit starts
in the cycle after every acknowledge has been seen low, without a cycle in
OFF.

Pre-flush wait
~~~~~~~~~~~~~~

``wait`` counts ticks. It is loaded at the start of entry (see the trigger
table) and counts only in N_WAIT, where each cycle with ``i_tick`` high
lowers it by one. The value WAIT_INF (0xFFFF) never counts, so the domain
stays clock gated until a wake or a promotion. The step after the wait starts
in the cycle after the first N_WAIT cycle in which ``wait`` reads 0. With a
wait W between 1 and 0xFFFE, ``wait`` reads 0 in the cycle after the W-th
tick pulse seen in N_WAIT, so the next step starts two cycles after that
pulse. A wait of 0 passes through N_CLKGATE for one cycle without entering
N_WAIT. Ticks seen in N_HOLD, N_QUIESCE or N_CLKGATE are not counted.

``i_promote`` from the cluster's L2 cuts a core's wait to 0 in N_CLKGATE and
N_WAIT, and has no effect in any other state. A wake in the same cycle as a
promotion wins. An L2 raises ``o_promote`` for the one cycle it spends in
N_CLKGATE when its own wait is 0. Because an L2 leaves N_HOLD only when all
four cores report ``o_gated``, the promotion reaches each core in N_WAIT or
in a later step. A core in N_WAIT reads a wait of 0 in the cycle after the
pulse and starts its next step one cycle later.

Abort
~~~~~

A wake before the commit cycle unwinds the completed steps. The edge that
enters A_UNWIND drops isolation, the save request and the flush request and
turns the clock on. A_UNWIND then releases quiesce, as the rules below show.

========= ========================================= =========================
State     Condition                                 Action and next state
========= ========================================= =========================
A_UNWIND  1. iso high                               drop iso
          2. quiesce high                           drop quiesce
          3. quiesce low, ``i_quiesce_ack`` low     RUN
          4. timeout                                RUN, log TO_QUIESCE
========= ========================================= =========================

Isolation is high in A_UNWIND only after an L2 wake in N_ISO with park and
isolation both high. For every kind other than a core, quiesce and its
acknowledge are low, so A_UNWIND lasts one cycle, or two in that case. A flush aborted by the dropped go ends inside
``pnc_flush_if``, and the sequencer does not wait for it. The next flush
waits for ``i_flush_busy`` low, or ends with TO_FLUSH if the L2 never
completes the abort. An abort never changes isolation and the
clock at the same edge, because the entry raises isolation only while the
clock runs.

A wake can meet the start or the end of an L2 flush. A wake in the first
cycle of N_FLUSH comes before go rises and leaves no flush step at the pins.
Let t be the first cycle in which ``pnc_flush_if`` sees done. A later wake
in N_FLUSH up to cycle t - 2 drops go while the interface still waits for
done, so ``o_l2_flush_abort`` rises. A wake from cycle t - 1 drops go no
earlier than cycle t, and the interface, which takes done ahead of a dropped
go, ends the flush normally without an abort. The same holds for a wake in
the first cycle of N_SAVE (t + 3), which comes before the save request
rises. For a wake in cycles t - 1 to t + 3 the L2 pins therefore show the
clock stop, the clock restart, the rise of the flush request and its fall
with no abort, and the domain returns to RUN with ABORT logged. The L2 has
written back its lines, and the entry starts again from RUN through its
trigger.

A wake in the commit cycle, after the domain reset has been asserted, runs
the end of the normal exit instead, because the domain's state is gone. The
domain goes to X_RST with its clock on and its reset held, releases the
reset, restores (a save has completed, so saved is set), releases isolation
once the parent's is off, and for a core releases quiesce. ABORT is logged at
the commit cycle and RUNNING when RUN is reached.

The table below gives the path and the first cycles of every abort. Cycle a
is the cycle with ``i_wake`` high, and the clock column is the first cycle in
which the clock enable reads high at the pin.

=========== ============================ ======== ============================
Abort in    Path                         Clock on Undone at the edge ending a
=========== ============================ ======== ============================
N_HOLD      RUN                          running  nothing
N_QUIESCE   A_UNWIND, RUN                running  nothing (quiesce drops at
                                                  the end of a + 1)
N_CLKGATE   A_UNWIND, RUN                a + 1    clock
N_WAIT      A_UNWIND, RUN                a + 1    clock
N_FLUSH     A_UNWIND, RUN                running  go
N_SAVE      A_UNWIND, RUN                running  save request
N_ISO       A_UNWIND, RUN                running  isolation
N_ISO, park A_UNWIND, RUN                a + 1    clock (isolation drops at
                                                  the end of a + 1 if high)
N_RST       X_RST, X_RESTORE, X_ISO,     running  nothing (the exit tail
            X_QUIESCE, RUN                        follows)
=========== ============================ ======== ============================

For a core with every acknowledge prompt, an abort from N_WAIT reads RUN in
a + 5 with quiesce released at the pin in a + 2. Its clock enable reads high
at the pin in a + 1, which is the wake from clock gate.

Exit
~~~~

The exit starts from OFF or FAULT when ``i_wake`` or wake_pend is high, and
clears wake_pend. Its steps are given in the table below.

=========== ========================================= ==========================
State       Condition                                 Action and next state
=========== ========================================= ==========================
OFF, FAULT  1. ``i_wake`` or wake_pend,               clear wake_pend, X_SEG
               ``i_parent_lost`` low
X_SEG       1. all on, ``i_ready``, ``i_parent_clk``  X_RST (ret low) or
                                                      X_RRESTORE (ret high)
            2. all on                                 X_CLK
            3. timeout, no grant                      drop every seg_en whose
                                                      ack is low, X_HOLD, log
                                                      TO_SWITCH
            (every cycle) ``i_seg_grant``             raise seg_en[next]
X_CLK       1. ``i_ready``, ``i_parent_clk``          X_RST (ret low) or
                                                      X_RRESTORE (ret high)
            2. timeout                                X_HOLD, log TO_READY
X_RST       1. saved                                  X_RESTORE
            2. otherwise                              X_ISO
X_RESTORE   1. restore high, ``i_restore_ack``,       drop restore, drop iso,
               ``i_parent_iso_off``                   X_QUIESCE (core) or RUN
                                                      with RUNNING logged
            2. restore high, ``i_restore_ack``        drop restore, X_ISO
            3. timeout                                drop restore, X_HOLD, log
                                                      TO_RESTORE
            4. restore low, ``i_restore_ack`` low     raise restore
X_ISO       1. ``i_parent_iso_off``, promo high,       drop iso, N_SAVE (core) or
               ``i_wake`` low                         N_FLUSH (L2)
            2. ``i_parent_iso_off``                   drop iso, X_QUIESCE (core)
                                                      or RUN with RUNNING logged
X_QUIESCE   1. quiesce high                           drop quiesce
            2. quiesce low, ``i_quiesce_ack`` low     RUN, log RUNNING
            3. timeout                                RUN, log TO_QUIESCE
X_HOLD      1. ``i_retry``, all on                    X_CLK
            2. ``i_retry``                            X_SEG
=========== ========================================= ==========================

``o_seg_req`` is high in X_SEG while ``i_parent_pg`` is high, a used segment
has its enable low, and the acknowledge of ``next`` is low. A grant in that
cycle raises ``seg_en[next]`` at its end, so the enable reads high in the
cycle after the grant and the request moves to the following segment in the
same cycle. All segments are requested one grant at a time without waiting
for acknowledges in between, and the step then waits until every used
acknowledge is high. A grant without a request, or outside X_SEG, is ignored.

The restore runs only when a save has completed since the control reset
(saved set). The first exit after a reset, the boot of the domains in
``BOOT_MASK`` included, skips X_RESTORE and releases isolation from X_ISO.
``i_wake`` has no effect in the exit states and in X_HOLD. A domain whose
wake has gone away by the time it reaches RUN starts its entry again from
RUN through its trigger.

Timeouts
--------

Each step that waits on the SoC has a timeout, and one counter serves them
all. The limit of each state is given in the table below. Every other state
has no timeout.

============================== ==============
State                          Limit
============================== ==============
N_QUIESCE, A_UNWIND, X_QUIESCE ``i_to_quiesce``
N_SAVE                         ``i_to_save``
N_SWOFF, X_SEG                 ``i_to_switch``
X_CLK                          ``i_to_ready``
X_RESTORE                      ``i_to_restore``
N_RETAIN                       ``i_to_retain``
X_RRESTORE                     ``i_to_rrestore``
============================== ==============

The counter restarts at the edge at which the state changes. In X_SEG it also
restarts after every cycle with a grant and after every cycle in which X_SEG
waits on no acknowledge (no enabled segment unacknowledged, and ``next``
absent or its acknowledge low). In N_RETAIN it also restarts after every cycle
with ret set, so the retain timeout stands still while the acknowledge is held
and the step waits for the rail. Let k be the number of cycles since the last
restart, with k = 0 in the first cycle. A timeout with a limit L other than 0
expires in every cycle with k at least 16 x L. The count saturates at 0xFFFF
units, and the limit is read live, so a change applies at once. When a step's
completion condition holds in the cycle of the expiry, the completion wins,
and in X_SEG a grant also wins. The flush has no timeout of its own in the
sequencer. Its watchdog is in ``pnc_flush_if`` and arrives as
``i_flush_error``.

The outcome of each timeout, and of the flush protocol error, is given in
the table below.

=============== ================ ==============================================
Step            Event            Outcome
=============== ================ ==============================================
N_QUIESCE       TO_QUIESCE       Quiesce released through A_UNWIND, domain left
                                 running
N_FLUSH         TO_FLUSH         Domain left clock gated (N_WAIT, WAIT_INF)
N_FLUSH         FLUSH_ERR        Domain left clock gated (N_WAIT, WAIT_INF)
N_SAVE          TO_SAVE          Domain left clock gated (N_WAIT, WAIT_INF)
N_SWOFF         TO_SWITCH        FAULT, isolated and in reset, counts as off
X_SEG           TO_SWITCH        Unacknowledged enables dropped, X_HOLD
X_CLK           TO_READY         X_HOLD
X_RESTORE       TO_RESTORE       X_HOLD, clock stopped and reset asserted again
X_QUIESCE       TO_QUIESCE       RUN
A_UNWIND        TO_QUIESCE       RUN
N_RETAIN        TO_RETAIN        R_FAULT, clock off, request held
X_RRESTORE      TO_RRESTORE      X_HOLD, clock stopped and reset asserted
                                 again, state still retained
=============== ================ ==============================================

A timeout before the commit point abandons the entry and leaves the domain
clock gated. Clock gated here is the state N_WAIT with an infinite wait: the
domain is powered, out of reset and not isolated, with its clock stopped and
a core still quiesced. It reports ``o_gated``, its PLL keeps its frequency, and a wake restarts the clock through A_UNWIND exactly as
after a WAIT_INF decision. A promotion starts the entry again from the step
after the wait. A quiesce timeout is the exception. A core that has not
acknowledged quiesce can still have traffic in flight, so its clock is never
stopped. The quiesce request is withdrawn and the core stays in RUN until its
next idle event.

At or after the commit point only the switch-off acknowledge can time out.
The domain then stays isolated and in reset with every enable low, in FAULT,
which counts as off for ``o_off`` and the domain tree. A wake in FAULT, or a
wake kept in wake_pend, runs the full exit, restore included. A segment whose
acknowledge is still high is requested again only after it falls, and the
X_SEG timeout covers that wait.

A segment-on timeout drops the enable of every segment not yet acknowledged,
which removes its cost from the rush arbiter, and leaves acknowledged
segments on. The domain holds isolated in X_HOLD. A retry goes to X_SEG,
which requests each dropped segment again once its acknowledge is low. A
readiness or restore timeout also holds in X_HOLD, with the clock stopped and
the reset asserted. A retry then runs the exit again from X_CLK, so a
restore is retried from a fresh domain reset. X_HOLD and FAULT set
``o_faulted``. ``i_retry`` is taken only in X_HOLD and is meant as a one-cycle
pulse per firmware write. A level held high retries again after each
timeout.

Events
------

The sequencer logs the events in the table below, at the edge of the
transition named.

=============== ========================================================
Event           Logged when
=============== ========================================================
GATED           N_SWOFF completes (every acknowledge low), for OFF and R
RUNNING         RUN is entered from X_RESTORE, X_ISO or X_QUIESCE
ABORT           A wake aborts the entry (N_HOLD to N_RST, N_RETAIN)
TO_QUIESCE      A quiesce timeout in N_QUIESCE, A_UNWIND or X_QUIESCE
TO_FLUSH        ``i_flush_error`` in N_FLUSH, except as below
FLUSH_ERR       ``i_flush_error`` in N_FLUSH with go high and
                ``i_flush_busy`` low (flush done high at the request)
TO_SAVE         A save timeout
TO_SWITCH       A segment timeout in X_SEG or N_SWOFF
TO_RESTORE      A restore timeout
TO_READY        A readiness timeout in X_CLK
TO_RETAIN       A retention acknowledge timeout in N_RETAIN
TO_RRESTORE     A retention restore timeout in X_RRESTORE
RET_LOST        The retained state is lost (section on retention)
=============== ========================================================

One event is held at a time in ``evt_code``, with ``evt_valid`` high until
``i_evt_ack``. The log takes the event presented in the cycle of the
acknowledge. A new event is taken when nothing is pending or the pending one
is acknowledged in the same cycle. Otherwise the events are ranked: RET_LOST
ranks highest, then every timeout (TO_RETAIN and TO_RRESTORE included) and
FLUSH_ERR, then ABORT, then GATED and RUNNING. The new event replaces the
pending one when its rank is equal or higher, and is dropped when it is
lower. RET_LOST ranks above the timeouts because it is the only
uncorrectable error, so a pending RET_LOST is never replaced before the log
takes it. An abort in the commit cycle therefore logs ABORT and
then RUNNING, and RUNNING is dropped if ABORT has not yet been taken.

Retention
---------

This section gives the sequencer's side of partial-state retention, as the
retention chapter defines it at the ports and in the tree. A core or L2
enters R when its entry leaves the pre-flush wait with depth R. The R path
replaces the flush and the save with the retain step, N_RETAIN, and keeps the
clock off from N_CLKGATE until the exit. The domain then sits in RET with its
segments off, its request high, isolation high and its reset asserted. Its R
exit runs the exit of the table above with X_RRESTORE in place of X_RST and
X_RESTORE.

Depth
~~~~~

``deep`` is loaded from ``i_dec_deep`` when an entry starts. The depth of a
cycle of N_CLKGATE or N_WAIT is OFF when ``deep`` is set, and for a core also
when ``i_depth_off`` is high or when ``i_promote`` and ``i_promote_deep`` are
both high. ``deep`` takes the depth of the cycle at the end of every cycle of
N_CLKGATE and N_WAIT, so that a raise seen once holds, and it is set when a
promotion starts. The step after the wait takes the depth of the cycle in
which it is decided.

With depth R a core goes to N_RETAIN. An L2 goes to N_RETAIN only in a cycle
with ``i_ret_ok`` high. An L2 whose wait ends without it goes from N_CLKGATE
to N_WAIT, or stays in N_WAIT, with its wait at 0 and its clock gated, and
leaves in the first cycle with ``i_ret_ok`` high. Its cores are then all in a
state in which they cannot wake from clock gate, so a core's wake from clock
gate keeps the latency given below.

R steps
~~~~~~~

The steps of the R states are given in the table below, in the form of the
entry and exit tables. N_ISO, N_RST, N_SWOFF, X_SEG, X_CLK and X_ISO follow
those tables, whose rules name ret and promo where R changes them.

=========== ========================================= =============================
State       Condition                                 Action and next state
=========== ========================================= =============================
N_RETAIN    1. wake_pend, quiet                       clear wake_pend, A_UNWIND
            2. wake_pend, timeout                     R_FAULT, log TO_RETAIN
            3. wake_pend                              hold (withdrawal)
            4. ``i_wake``                             drop the request, clear
                                                      ret, set wake_pend, log
                                                      ABORT
            5. request high, ``i_ret_ack``,           set ret, N_ISO
               ``i_ret_vid_ok``
            6. request high, ``i_ret_ack``            set ret (hold for the
                                                      rail)
            7. timeout                                R_FAULT, log TO_RETAIN
            8. request low, ``i_ret_ack`` low         raise the request
R_FAULT     (every cycle) ``i_wake``                  set wake_pend
            1. request high, ``i_ret_ack`` or         drop the request
               ``i_retry``
            2. quiet, ``i_wake`` or wake_pend         clear wake_pend, A_UNWIND
            3. quiet                                  wait = WAIT_INF, N_WAIT
RET         1. ``i_wake``                             X_SEG
            2. promotion start (below)                set promo, set deep, X_SEG
            (every cycle) ``i_tick``, promotion       promotion wait - 1
            wait neither 0 nor WAIT_INF
X_RRESTORE  1. request high                           drop the request
            2. ``i_ret_ack`` low                      clear ret, X_ISO
            3. timeout                                X_HOLD, log TO_RRESTORE
R_LOST      1. iso low                                raise iso if
                                                      ``i_iso_ok``
            2. a seg_en high                          drop every seg_en if
                                                      ``i_iso_ok``
            3. ``i_retry``, every used                clear saved, OFF
               ``i_seg_ack`` low
=========== ========================================= =============================

"Quiet" is ``o_quiet`` of ``pnc_seq_ret``: the request and the acknowledge
read low in this cycle and in the two before it. A withdrawal therefore ends
in the cycle after the third consecutive cycle with the acknowledge low,
counted from the cycle after the request was dropped, and an acknowledge
that rises in that time starts the count again. The retain timeout keeps
counting through a withdrawal, because the state does not change, and a
withdrawal that times out goes to R_FAULT with its wake kept in wake_pend.

R_FAULT ends only through the quiet count, also after a retry. A retry can
withdraw a request that the domain saw high at the edge at which it fell, and
the count covers the late acknowledge of such a domain, as for a withdrawal.
A wake in R_FAULT is kept until the count has run, so the domain reaches
running only after a full rise and fall of its acknowledge or a retry.

X_RRESTORE is entered only isolated, from X_SEG, X_CLK, N_ISO with iso
high and N_RST. A request that is already low, after a restore timeout and a
retry, is not raised again: the step waits for the acknowledge to fall.

The rules below apply in every state, after the rules of the state, and the
later ones take precedence.

* A cycle with ``i_wake`` high clears promo, and so does every transition to
  RUN or OFF.
* Lost parent (cores). A cycle with ``i_parent_lost`` high clears wake_pend.
  In X_SEG, X_CLK, X_HOLD, X_RST and X_RRESTORE it also takes the core down:
  the next state is N_SWOFF, every seg_en is dropped, the request keeps its
  value, promo is cleared, and nothing is logged in that cycle. With ret set
  and the request low the core goes to R_LOST as below instead.
* Lost retention. In a cycle in which the request and ``held`` are high and
  ``i_ret_ack`` is low, the next state is R_LOST whatever rule the state
  applied. Isolation and the segment enables keep their values, park,
  wake_pend, promo, the request and ret are cleared, and RET_LOST is logged.
  R_LOST ignores ``i_wake``.

The entry to A_UNWIND from N_RETAIN or R_FAULT undoes the outputs as any
abort does. Isolation, save and go are already low there, so A_UNWIND only
turns the clock on and releases quiesce.

Promotion
~~~~~~~~~

The promotion wait counts down in RET as the pre-flush wait does in N_WAIT.
With a wait P between 1 and 0xFFFE it reads 0 in the cycle after the P-th
tick pulse seen in RET. A core starts its promotion in a RET cycle without
``i_wake`` in which the wait reads 0 and ``i_parent_run`` is high, or in which
``i_promote_now`` is high whatever its wait. A core whose wait reads 0 under
a parent that is not in RUN is marked: it stays in RET and promotes in the
first cycle with ``i_parent_run`` high. An L2 starts its promotion in the
first RET cycle without ``i_wake`` in which its wait reads 0. Its parent, the
LLC, is always in RUN then, because the LLC enters only once every L2 is
off, and ``i_parent_run`` is not used for an L2. A promotion whose wait is 0
in the cycle RET is entered starts in the next cycle. With the parent
running, a promotion with wait P therefore leaves RET two cycles after the
P-th tick.

A promotion leaves RET for X_SEG with promo and deep set and runs the R
exit. In X_ISO, once isolation is released with promo still set and no wake
in that cycle, a core goes to N_SAVE and an L2 to N_FLUSH, without a cycle in
X_QUIESCE or RUN and without the RUNNING event. A core keeps its quiesce
request high throughout. The entry then continues as an OFF entry with its
depth at OFF. A wake in any cycle of the promotion clears promo, so the
power-up ends in RUN and an abort of the OFF part ends in RUN as in any OFF
entry.

Flush hold
~~~~~~~~~~

An L2 in N_FLUSH has depth OFF, because the R path never reaches N_FLUSH. It
raises go only while ``i_child_ret_busy`` is low (rule 4 of N_FLUSH), so it
holds at the start of its flush, and after every round of it, while any core
of its cluster is busy with R. ``o_flush_hold`` is high in N_FLUSH with go
low, and ``pnc_dep`` gives it to the cores of the cluster as
``i_promote_now``, which promotes each core in RET. When a core of the
cluster has ``o_ret_fail`` high and go is low, and no earlier rule of
N_FLUSH applies, the L2 goes to N_WAIT with an infinite wait and logs
nothing, because the core has logged its own event (rule 7). With R disabled
for cores ``i_child_ret_busy`` is always low and the hold never applies.

Faults
~~~~~~

A switch-off timeout after an R commit goes to FAULT as in any entry. ret and
the request stay high there, so ``o_off`` is low and the next exit from FAULT
runs X_RRESTORE, and never X_RESTORE, whether saved is set or not. A lost
retention in FAULT goes to R_LOST. The retry of R_LOST clears saved, so the
next exit from OFF skips every restore and releases isolation from X_ISO.

A lost domain waits in R_LOST, powered where it was powered, until
``i_iso_ok`` lets it isolate and switch off. For an L2, ``i_iso_ok`` is high
once every core is dark, and each core under it reaches that state by its
own switch-off or by being taken down (rule Lost parent above). The
retention chapter, section Faults, gives the states in which each case can
arise.

``o_ret_fail`` is set by every timeout, FLUSH_ERR or RET_LOST logged while
``o_ret_busy`` is high. This covers the retain timeout, a lost retention, a
timeout of a promotion before or after its commit point, and a switch-off
timeout after an R commit, which leaves a core that no promotion can bring to
OFF. It clears when the domain reaches RUN or OFF.

R status outputs
~~~~~~~~~~~~~~~~

The retention outputs are decodes of registers as follows.

* ``o_down`` is high in OFF, FAULT, RET and R_LOST.
* ``o_ret`` is ret. It rises in the cycle after the acknowledge is first
  seen high in N_RETAIN, which is the first cycle of N_ISO when the rail is
  ready, and falls in the first cycle of X_ISO after the restore, of a
  withdrawal, or of R_LOST. It is high in FAULT and X_HOLD while the state is
  still retained.
* ``o_off`` is high in OFF, FAULT and R_LOST while ret is low.
* ``o_committed`` is high in N_SWOFF, OFF, FAULT, RET and R_LOST.
* ``o_ret_busy`` is high from the first cycle of N_RETAIN until the first
  cycle of RUN or OFF, through every promotion and fault.
* ``o_deep_hold`` is high for an L2 with deep set in N_CLKGATE and N_WAIT
  while its wait reads 0, and in N_FLUSH, N_SAVE, N_ISO, N_RST and N_SWOFF.
  It is therefore high in the cycle of the L2's ``o_promote`` exactly when the
  L2's depth is OFF, and ``pnc_dep`` can give it to the cores as both
  ``i_depth_off`` and ``i_promote_deep``.
* ``o_flush_hold`` is high for an L2 in N_FLUSH with go low.
* ``o_run`` is high in RUN and ``o_lost`` in R_LOST.
* ``o_ret_entry`` is high for one cycle, the first cycle of RET, or of X_SEG
  when a wake kept in N_SWOFF skips RET. ``o_promo_start`` is high for one
  cycle, the first X_SEG cycle of a promotion.

R timing
~~~~~~~~

The cycle counts below assume the conditions of the latency section. The
table below gives the R entry of a core with a decision of wait 0 and depth R
in cycle d.

=================================== ================ ==================
Step                                Cycle (state)    Pin change
=================================== ================ ==================
Decision seen in RUN                d                -
N_QUIESCE, quiesce raised           d + 1            request in d + 2
Quiesce acknowledge seen            d + 4            clock stopped in
                                                     d + 5
N_CLKGATE                           d + 5            -
N_RETAIN, retention request raised  d + 6            request in d + 7
Retention acknowledge seen          d + 9            -
N_ISO, isolation raised, ret set    d + 10           isolation in d + 11
N_RST (commit cycle)                d + 12           reset in d + 12
N_SWOFF                             d + 13           enables low in d + 13
Every acknowledge seen low, RET     d + 16           -
=================================== ================ ==================

The clock enable reads low at the pin from d + 5 until the exit. The table
below gives the R exit of one domain with S segments from RET, with the wake
seen in cycle w, its parent running and a rush budget that admits all S
segments at once.

=================================== ================ ================
Step                                Cycle (state)    Pin change
=================================== ================ ================
Wake seen in RET                    w                -
Grant of segment i (i = 0 to S - 1) w + 1 + i        enable in
                                                     w + 2 + i
Last acknowledge seen, X_SEG ends   w + S + 3        -
X_RRESTORE, clock on, reset held    w + S + 4        clock in w + S + 4
Request dropped                     w + S + 4        request low in
                                                     w + S + 5
Acknowledge seen low                w + S + 7        -
X_ISO                               w + S + 8        reset released in
                                                     w + S + 8
Isolation released                  w + S + 8        isolation low in
                                                     w + S + 9
X_QUIESCE (core)                    w + S + 9        quiesce released
                                                     in w + S + 10
RUN (core)                          w + S + 13       -
RUN (other kinds)                   w + S + 9        -
=================================== ================ ================

Every cycle of the table is that of the OFF exit with a restore, so the
cases of the exit overhead table hold for an R exit as well, and a
retention acknowledge delay of D adds D. A promotion runs the same steps up
to the isolation release, and its N_SAVE or N_FLUSH starts in w + S + 9.

The aborts of the R path are given in the table below. Cycle a is the cycle
with ``i_wake`` high, every model answers at once, and RUN is given for a
core. L is the last cycle from a on in which ``i_ret_ack`` reads high, or a
when there is none.

=================== ============================ ========= ==================
Abort in            Path                         Clock on  RUN (core)
=================== ============================ ========= ==================
N_RETAIN            withdrawal, A_UNWIND, RUN    L + 4     L + 8
N_ISO, iso low      withdrawal, A_UNWIND, RUN    L + 4     L + 8
N_ISO, iso high     X_RRESTORE, X_ISO,           a + 1     a + 10
                    X_QUIESCE, RUN
N_RST               X_RRESTORE, X_ISO,           a + 1     a + 10
                    X_QUIESCE, RUN
N_SWOFF             switch-off, X_SEG, R exit    R exit    R exit
=================== ============================ ========= ==================

With the acknowledge held at the wake and every model prompt, L is a + 2, so
a withdrawal reads RUN in a + 10. An abort never changes isolation before
the restore has completed, never releases the reset before the acknowledge
has read low, and never asserts the reset before isolation.

Status outputs
--------------

``o_gated`` is high from the first cycle with the clock stopped in entry
(N_CLKGATE) through N_SWOFF, in OFF and FAULT, and in N_RETAIN, RET and
R_FAULT. ``o_awake`` is high in RUN
and N_QUIESCE, so that a core that leaves WFI while its quiesce is pending
raises its own wake through ``pnc_dep`` and aborts the entry. Between them
the two cover every cycle of an entry from RUN to OFF, so the idle context of
a core never sees a gap. ``o_pwr_good`` is the AND over the used segments of
enable and acknowledge, which falls at the commit edge because every enable
falls together. ``o_seg_req`` drops in the cycle after the last grant.
``o_promote`` is high only in N_CLKGATE of an L2 whose wait is 0.

Reset and boot
--------------

The control reset puts every domain in OFF: isolation high from the first
reset edge, the domain reset asserted and the clock stopped through the flops
of ``pnc_rst_clk``, quiesce high for a core, every other request low, and
the segment enables low two cycles later. The control reset is the cold
reset of the domain, so nothing is saved (saved clear).

The sequencer boots itself. wake_pend resets to ``BOOT_MASK[DOM]``, so the
fabric, the LLC, the cluster 0 L2, core 0 and the I/O domain leave OFF in the
first cycle after reset and run the normal exit without a restore. Each waits
in X_SEG for its parent's power good, so the tree comes up from the fabric.
A grant taken while ``i_rst_sw_n`` still holds the enables low is lost
without harm, because ``next`` is derived from the enables and the segment is
requested again. The I/O domain stays on after boot only because the reset
value of DOM_ON keeps ``i_sw_on`` high for it. Every device entry starts as
soon as its ``i_sw_on`` is low and its children are off.

Latency
-------

The cycle counts in this section assume every acknowledge at the pins
answers in the same cycle as its request (zero delay in the domain models),
``i_ready`` high, an idle rush arbiter, and the two cycles of the
synchronizers in ``pnc_rst_clk``. The rush budget is stated where it matters.
A delay of D cycles in a domain model adds D to every count after the step
it answers. Cycle w is the first cycle with ``i_wake`` high, two cycles after
the first synchronizer edge that sees the wake at the pin.

Wake from clock gate
~~~~~~~~~~~~~~~~~~~~

A wake in N_CLKGATE or N_WAIT moves the state to A_UNWIND at the end of cycle
w, and ``o_clk_en_nxt`` follows ``i_wake`` combinationally in cycle w. The
domain clock enable therefore reads high at the pin in w + 1, three clock
edges after the first synchronizer edge and within four cycles of the wake
at the pin. This holds for a core whose L2 is also clock gated, in N_WAIT or
in N_ISO with park set, because the wake reaches both in the same cycle and
neither waits for the other. The L2 clock enable then also reads high at the
pin in w + 1.

Power-gated exit
~~~~~~~~~~~~~~~~

The table below gives each step of the exit of one domain with S segments,
from OFF, with its parent running and a rush budget that admits all S
segments at once.

=================================== ================ ================
Step                                Cycle (state)    Pin change
=================================== ================ ================
Wake seen in OFF                    w                -
Grant of segment i (i = 0 to S - 1) w + 1 + i        enable in
                                                     w + 2 + i
Last acknowledge seen, X_SEG ends   w + S + 3        -
X_RST, clock on with reset held     w + S + 4        clock in w + S + 4
X_RESTORE, restore raised           w + S + 5        reset released in
                                                     w + S + 5, request
                                                     in w + S + 6
Restore acknowledge seen            w + S + 8        isolation released
                                                     in w + S + 9
X_QUIESCE (core)                    w + S + 9        quiesce released
                                                     in w + S + 10
RUN (core)                          w + S + 13       -
RUN (other kinds)                   w + S + 9        -
=================================== ================ ================

At the reset values of RUSH_BUDGET (16 units) and SEG_COST (8 units for an
L2, LLC, fabric or device segment, 4 for a core segment), only two segments
of an L2, the LLC, the fabric or a device are in flight at once. A domain of
these kinds with four segments is granted segments 0 and 1 in w + 1 and
w + 2, and segments 2 and 3 in w + 5 and w + 6, in the cycle after the
acknowledge of segment 0 is seen. Every later step of the table moves two
cycles later, and a segment acknowledge delay of D moves them by a further
D. Core segments fit four at a time, so a core follows the table as given.

A child starts switching on in the cycle in which its parent reports power
good and requests all its segments back to back, and the clock, restore and
isolation steps of the ancestors overlap with the switch-on of the levels
below them. Each level therefore adds its own switch-on time between its
parent's power good and its own: S + 2 cycles (6 for four segments) when the
budget admits all its segments at once, and 8 cycles for an L2, the LLC or
the fabric at the reset values. The exit overhead is given in the table
below for the cases that the latency target names, for a budget of at least
32 units (four segments of every kind at the reset costs) and for the reset
values. The columns from the pin add the two synchronizer cycles.

=================================== ========= ========== ========= ========= =========
Case                                Budget    Power good RUN       Quiesce   RUN
                                                         from w    release   from pin
                                                                   from pin
=================================== ========= ========== ========= ========= =========
Core, L2 running                    both      w + 5      w + 15    14        17
Core, L2 off                        >= 32     w + 11     w + 21    20        23
Core, L2 and LLC off                >= 32     w + 17     w + 27    26        29
Core, L2, LLC and fabric off        >= 32     w + 23     w + 33    32        35
Core, L2 off                        reset     w + 13     w + 23    22        25
Core, L2 and LLC off                reset     w + 21     w + 31    30        33
Core, L2, LLC and fabric off        reset     w + 29     w + 39    38        41
L2 or device with four segments     >= 32     w + 7      w + 13    -         15
L2 or device with four segments     reset     w + 9      w + 15    -         17
=================================== ========= ========== ========= ========= =========

The exit of a core is complete when quiesce release reaches its pin, with the
core clocked, out of reset and not isolated. Every case is within the 40-cycle
target there beyond the domain model delays, the four-level chain at the reset
values included. RUN follows three cycles later, once the core's quiesce
acknowledge is seen low. With a delay of D per segment acknowledge, a level
adds D once when all its segments are in flight together, because it waits
only for its last segment, and 2D for an L2, the LLC or the fabric at the
reset values, because each pair waits for an acknowledge. The second pair is
granted L = D + 2 cycles after the first, where D includes the two
synchronizer cycles, as given in the rush-current section of ``pnc_dep``. When
many domains wake together, the arbiter staggers their grants as given there.
Each domain then reads RUN 13 cycles (core) or 9 cycles (other kinds) after
its last grant, plus its delays.

Exit waiting on DVFS
~~~~~~~~~~~~~~~~~~~~

An exit whose rail must be raised, or whose PLL is enabled or updated, waits
in X_CLK until ``i_ready`` rises. Every regulator handshake and PLL lock on
that path then adds the response times of the regulator or PLL and a fixed
number of controller cycles. The controller cycles are given in the table
below, each from a change at the pins to the next step at the pins. Each is
the two synchronizer cycles of ``pnc_rst_clk``, then the ``pnc_dvfs`` count
of the latency table in its chapter, then, where the count ends at a clock
enable, the X_CLK cycle whose edge registers the enable. ``pnc_dep`` adds no
cycle, because the wake reaches every ancestor in the cycle it arrives and
the parent status is combinational. A first synchronizer stage that resolves
late adds one cycle to a count.

======================================================== ======
Interval at the pins                                     Cycles
======================================================== ======
Regulator acknowledge rise to request fall               3
Regulator acknowledge fall to the PLL update or enable   4
Regulator acknowledge rise to clock enable, no PLL step  5
Lock rise after an enable to clock enable                4
Lock rise after an update to clock enable                5
======================================================== ======

The clock enable is that of the highest domain of the chain on the PLL. A
core that waits on the same PLL as its L2 reads its own clock enable one
cycle later, because X_CLK also waits for ``i_parent_clk``. A regulator
handshake followed by a PLL step therefore adds 7 controller cycles to the
exit, one without a PLL step at most 6, and a PLL lock at most 6. Every
regulator handshake or PLL lock on the path of a wake adds at most 7 cycles
beyond the regulator and PLL delays.

Entry timing
~~~~~~~~~~~~

The entry is not budgeted. The table below gives its steps for a core with
a decision of wait 0, from the decision in cycle d.

=================================== ================ ==================
Step                                Cycle (state)    Pin change
=================================== ================ ==================
Decision seen in RUN                d                -
N_QUIESCE, quiesce raised           d + 1            request in d + 2
Quiesce acknowledge seen            d + 4            clock stopped in
                                                     d + 5
N_CLKGATE                           d + 5            -
N_SAVE, save raised                 d + 6            clock in d + 6,
                                                     request in d + 7
Save acknowledge seen               d + 9            -
N_ISO, isolation raised             d + 10           isolation in d + 11
N_RST (commit cycle)                d + 12           reset in d + 12
N_SWOFF                             d + 13           enables and clock
                                                     low in d + 13
Every acknowledge seen low, OFF     d + 16           -
=================================== ================ ==================

A nonzero wait W adds one cycle in N_WAIT plus the time to W ticks. An L2
adds N_HOLD (one cycle once its cores are gated) and the flush, which starts
with go raised in the first cycle of N_FLUSH and ends in the cycle after
``i_flush_done``. An L2 whose cores are not all off in its first N_ISO cycle
adds the wait with park set and one cycle more, as given in the section on
the L2 wait for its cores.

Neighbour requirements
----------------------

The sequencer relies on the following behaviour of the units around it.

- ``pnc_flush_if`` raises ``i_flush_done`` only for a flush started by go,
  raises ``i_flush_error`` only after a cycle in which its handshake was not
  at rest or in the cycle after go rose with done high, keeps
  ``i_flush_busy`` high until its handshake is at rest, shows
  ``i_flush_error`` with go high and ``i_flush_busy`` low only for the
  protocol error, and presents in the cycle of ``i_flush_done`` a dirty count
  that includes every line the L2 cleaned before raising done.
- ``pnc_dep`` gives the fabric 1 on ``i_parent_pg``, ``i_parent_clk`` and
  ``i_parent_iso_off``, and includes ``i_sw_on`` in every domain's wake.
- ``pnc_dep`` drives the retention tree inputs from the status outputs of
  the other sequencers as the retention chapter gives them: a core's
  ``i_depth_off`` and ``i_promote_deep`` from its L2's ``o_deep_hold``, its
  ``i_promote_now`` from its L2's ``o_flush_hold`` and its ``i_parent_run``
  from its L2's ``o_run``, and an L2's ``i_ret_ok``, ``i_child_ret_fail``
  and ``i_child_ret_busy`` from its cores' ``o_committed``, ``o_ret_fail``
  and ``o_ret_busy``, and a core's ``i_parent_lost`` from its L2's
  ``o_lost``. With R disabled every one of them is 0 except
  ``i_parent_run``, and ``i_dec_deep`` is 1.
- ``pnc_dvfs`` drives ``i_ret_vid_ok`` high while the settled VID of the
  domain's rail is at or above its RET_VID, and raises the rail target to
  RET_VID from N_RETAIN on. The input is read only in N_RETAIN.
- ``pnc_regs`` presents DOM_RETRY as a one-cycle pulse and resets DOM_ON with
  the I/O bit set.
- ``pnc_rst_clk`` resets the domain clock enable flop to 0 and the domain
  reset flop to asserted, and registers ``o_clk_en_nxt`` and ``o_rst_n_nxt``
  every cycle.

Assertions
----------

The module checks the following properties with concurrent assertions. They
are disabled while ``i_rst_n`` is low.

- Isolation is high whenever a used segment is not both enabled and
  acknowledged, and in N_RST, N_SWOFF, OFF, FAULT, X_SEG, X_CLK, X_RST,
  X_RESTORE, X_HOLD, RET and X_RRESTORE.
- No segment enable falls except at the commit edge, at a segment-on
  timeout, when a core is taken down under a lost L2, or in R_LOST with
  isolation and ``i_iso_ok`` high. At the commit edge isolation is high, and
  either the dirty count is zero and a save has completed in the current
  entry, or ret, the retention request and its acknowledge are high.
- Each of the quiesce, save, restore, flush and segment requests rises only
  while its acknowledge (for the flush, ``i_flush_busy``) is low.
- A segment enable rises only after a grant in X_SEG, and at most one per
  cycle.
- The domain clock is on whenever the save, restore or flush request is high.
- A flush error in N_FLUSH that no earlier rule takes leads to N_WAIT with
  go low, an infinite wait and FLUSH_ERR pending when go was high and
  ``i_flush_busy`` low, and TO_FLUSH pending otherwise.
- Isolation and the domain clock never change at the same edge.
- Park is high only in N_ISO of an L2, and only after a cycle of N_ISO with
  ``i_iso_ok`` low and ret low. While it is high the clock at the pin is low.
- Isolation rises only in a cycle with ``i_iso_ok`` high, in N_ISO without
  a wake or in R_LOST, and the domain clock is on in every cycle of A_UNWIND
  and of N_RST with ret low.
- The commit cycle leads to N_SWOFF, or on a wake to X_RST or X_RRESTORE by
  ret, unless the retained state is lost in it. After the commit point
  nothing aborts: N_SWOFF and RET lead only to N_SWOFF, OFF, FAULT, X_SEG,
  RET or R_LOST.
- The retention request is high whenever ret is high and the domain is not
  fully powered, and isolation rises with ret set only while the request is
  high, so the request stays high from before isolation until after power
  good. The request falls only in N_RETAIN, N_ISO, R_FAULT or X_RRESTORE with
  every segment on, or at the entry to R_LOST.
- Isolation is high in every cycle of X_RRESTORE, and the domain reset is
  released with ret set only at the end of X_RRESTORE, with the request and
  the acknowledge low.
- N_RETAIN leads to N_ISO only with ``i_ret_vid_ok`` high.
- A core taken down under a lost L2 is in N_SWOFF with every enable low, or
  in R_LOST, in the next cycle. A wake kept in N_SWOFF or FAULT is served
  unless ``i_parent_lost`` is high.
- The clock is off in N_RETAIN, RET, R_FAULT and R_LOST, and in N_ISO, N_RST
  and N_SWOFF while ret is set.
- A withdrawal or R_FAULT reaches A_UNWIND only with the quiet count run and
  the request low.
- The state is legal for the domain's kind, and a kind without retention
  never raises the request or sets ret or promo, and its ``o_down`` equals
  ``o_off``.

``pnc_seq_timer`` checks that its count saturates and that a state without
a limit never expires. ``pnc_seq_event`` checks that a pending event stays
until it is acknowledged and is replaced only by an event of equal or higher
rank. ``pnc_seq_ret`` checks that the request rises only with the
acknowledge low, that held is set only with the request high, that fail is
set only with busy, and that with ``EN`` at 0 its outputs stay low.
