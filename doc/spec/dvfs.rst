Voltage and frequency scaling (pnc_dvfs)
========================================

``pnc_dvfs`` sets the frequency word of each of the seven PLLs and the VID of
each of the six rails, and tells the domain sequencers when a domain's clock
may run. A three-stage pipeline turns the P-state requests, the domain states
and the frequency ceilings into a word and a VID need per PLL and a target VID
per rail. One engine per rail (``pnc_dvfs_rail``) then moves its regulator and
its PLLs towards those targets, one handshake at a time. An engine raises the
rail before it raises any frequency on it, and lowers the rail only after the
frequencies above the new VID have been lowered, so no rail is ever below the
VID that the current frequency of a clocked domain needs. The LLC and fabric
clock can follow the fastest cluster, as the shared-cache clock does in
"Energy Efficiency Aspects of the AMD Zen 2 Architecture", section V.

The rails, their PLLs and their domains are given in the table below. The
I/O domain runs on a fixed clock and needs only its rail at IO_VID.

========= ============== ==========================================
Rail      PLLs           Domains
========= ============== ==========================================
CL0-CL3   cluster c      Cores 4c to 4c+3, L2 c
GFX       GPU (5)        GPU common, GPU slices 0 and 1
SOC       uncore (4),    LLC and fabric (uncore), NPU (NPU PLL),
          NPU (6)        I/O (no PLL)
========= ============== ==========================================

Throughout this section a cycle is named by the value of the registers
during it, and every input is taken as seen in the cycle. The regulator
acknowledges and the PLL locks arrive through the synchronizers of
``pnc_rst_clk``. The frequency words of all PLLs are on one scale, so that
the words of two PLLs can be compared.

Ports
-----

The ports are listed in the table below. They are connected by name at
``u_dvfs`` in ``pnc_top``. Timeouts are in units of 16 control cycles, and 0
disables a timeout.

================== ===== ===================== ==========================================
Port               Dir   Width                 Function
================== ===== ===================== ==========================================
i_clk              in    1                     Control clock
i_rst_n            in    1                     Synchronized control reset, active low
i_pstate           in    7 x 8 x ``pstate_t``  P-state tables (word, minimum VID)
i_pstate_req       in    7 x 3                 Requested P-state per PLL
i_idle_pstate      in    7 x 3                 Idle P-state per PLL
i_idle_pstate_en   in    7                     Idle P-state enable per PLL
i_rail_floor       in    6 x 8                 VID of a rail whose domains are all off
i_rail_sleep       in    6 x 8                 VID of each rail in package sleep
i_io_vid           in    8                     VID needed by the I/O domain
i_llc_follow       in    1                     Uncore PLL follows the fastest cluster
i_to_rail          in    16                    Regulator handshake timeout
i_to_pll           in    16                    PLL handshake timeout
i_dom_state        in    27 x 5                Sequencer state (``seq_state_e``)
i_ceiling          in    7 x 12                Frequency ceiling per PLL
i_pkg_sleep        in    1                     Package sleep request
i_dom_down         in    27                    Domain down (``o_down`` of its sequencer)
i_dom_ret          in    27                    Domain retained (``o_ret`` of its sequencer)
i_ret_vid          in    6 x 8                 Retention VID per rail (RET_VID)
o_rail_vid         out   6 x 8                 Requested VID, to the regulator
o_rail_req         out   6                     VID change request
i_rail_ack         in    6                     Regulator acknowledge (synchronized)
o_pll_freq         out   7 x 12                Frequency word, to the PLL
o_pll_update       out   7                     Frequency update request
o_pll_en           out   7                     PLL enable
i_pll_lock         in    7                     PLL lock (synchronized)
o_dom_ready        out   27                    Rail and PLL of the domain are ready
o_dom_ret_vid_ok   out   27                    Rail of the domain is at or above its RET_VID
o_pll_relock       out   7                     PLL update in progress
o_rail_vid_now     out   6 x 8                 Settled VID of each rail (RAIL_VID)
o_pll_freq_now     out   7 x 12                Word of each enabled PLL (PLL_FREQ)
o_sleep_ready      out   1                     PLLs disabled and rails at their sleep VIDs
o_evt_valid        out   1                     Package event pending
o_evt_code         out   EVT_CODE_W            Pending event code (``evt_code_e``)
o_evt_arg          out   EVT_ARG_W             Rail or PLL of the pending event
i_evt_ack          in    1                     The log has taken the pending event
================== ===== ===================== ==========================================

``o_rail_vid``, ``o_rail_req``, ``o_pll_freq``, ``o_pll_update``,
``o_pll_en``, ``o_dom_ready``, ``o_dom_ret_vid_ok``, ``o_pll_relock``,
``o_rail_vid_now``, ``o_sleep_ready``, ``o_evt_valid``, ``o_evt_code`` and
``o_evt_arg`` come straight from flops, and
``o_pll_freq_now`` is the word gated by the enable. No output depends
combinationally on an input.

Domain classes
--------------

Three classes of domain are used, as the table below gives. A domain is
down while ``i_dom_down`` is high, which its sequencer sets in OFF, FAULT, RET
and R_LOST (chapter Partial-state retention). The other classes are decoded
from ``i_dom_state``. A domain that is clock gated or in its pre-flush wait is
neither down nor past the wait, so its PLL keeps its frequency and its rail
keeps its VID, and a wake from clock gate never waits for a relock or a
regulator.

================================ ======== ========= =======
Domain                           Not down Past the  Clocked
                                          wait
================================ ======== ========= =======
Down (OFF, FAULT, RET, R_LOST)   0        1         0
X_SEG, X_CLK, X_HOLD             1        0         0
N_FLUSH, N_SAVE, N_RETAIN,       1        1         1
N_ISO, N_RST, N_SWOFF
Every other state                1        0         1
================================ ======== ========= =======

A PLL is on when any of its domains is not down, and votes idle when each of
its domains is past the wait. A retained domain is therefore off for its PLL,
and a cluster whose domains are all retained, or retained and past their
waits, votes idle. Clocked marks the states in which the domain's clock can
run without a further readiness check. It is used only by the rail
invariant.

A PLL is needed in cycle t when its stage-2 on bit is set in t, that is when
at least one of its domains had ``i_dom_down`` low in cycle t - 2. A waking
domain (X_SEG, X_CLK, X_HOLD and the later exit steps) and a running or
entering domain (RUN, the ``N_`` steps and A_UNWIND) therefore both make their
PLL needed. A domain in FAULT, RET or R_LOST does not. The I/O domain has no
PLL and is never counted.

A rail is retaining in cycle t when any domain on it, as the rail table
gives, is in N_RETAIN or has ``i_dom_ret`` high in t. A domain is therefore
retaining from the first cycle of its retain step until its retention restore
completes. With R disabled ``i_dom_down`` is high exactly in OFF and FAULT,
no domain enters N_RETAIN and ``i_dom_ret`` is 0, so every class, target and
cycle count is that of release 1.0.

Selection pipeline
------------------

Stage 1: P-state vote and ceiling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the end of cycle t, stage 1 registers for each PLL p a word ``word1`` and
its on bit, the not-down bit of the I/O domain and the retaining bit of each
rail, all from the inputs of cycle t. The vote of p is ``i_idle_pstate[p]`` when ``i_idle_pstate_en[p]``
is set and p votes idle, and ``i_pstate_req[p]`` otherwise. The vote word is
the word of that entry of p's table. The requested word is the vote word,
except for the uncore PLL while ``i_llc_follow`` is set, whose requested word
is the larger of its vote word and the follow word. ``word1`` is the smaller
of the requested word and ``i_ceiling[p]``.

The follow word is a register of its own. At the end of cycle t it takes the
largest ``word1`` of the cluster PLLs whose stage-1 on bit is set, as the
stage-1 registers read during cycle t, and 0 when none is set. That value is
limited to the top word, which is the word of entry 7 of the uncore table as
read in cycle t. The uncore's stage 1 in cycle t therefore uses cluster words
computed from the inputs of cycle t - 2. The register keeps the four-way
maximum and the limit out of the stage-1 path.

The LLC clock thus follows the fastest cluster that has a domain not off,
with the uncore's own vote as the lower bound, the top word as the upper
bound and two cycles of lag. A cluster in its idle vote contributes its idle
word. The cluster and uncore tables are written separately, and a cluster
word above every uncore entry has no operating point of the LLC and fabric.
The limit keeps the uncore inside its own table, so a fast cluster raises the
uncore at most to entry 7 and never past the VIDs that firmware gave it.

Stage 2: VID need
~~~~~~~~~~~~~~~~~

At the end of cycle t + 1, stage 2 copies ``word1``, the on bits and the
retaining bits and registers the need ``need2`` of each PLL from its table as read in that
cycle. The need of a word w is the VID of the lowest-numbered entry whose
word is at least w. When no entry qualifies, the need is the VID of entry 7.
A ``word1`` is at most the word of the voted entry, and for the uncore while
it follows at most the larger of that word and the top word. An entry
therefore qualifies whenever the table has not changed in the two cycles
before stage 2. No entry qualifies only just after a write that lowers entry
words below a word already registered, until the follow register and stage 1
have read the new table. A table whose words do not increase with the entry
number is used as written, so the first qualifying entry from entry 0 gives
the need.

Stage 3: rail target
~~~~~~~~~~~~~~~~~~~~

At the end of cycle t + 2, stage 3 registers the target of each rail r from
the stage-2 registers and the inputs of that cycle, by the first rule below
that applies.

1. With ``i_pkg_sleep`` high and every ``o_pll_en`` of the die low, the
   target is ``i_rail_sleep[r]``.
2. When any PLL of the rail has its stage-2 on bit set, or for SOC the
   stage-2 I/O bit is set, the target is the largest need among those PLLs,
   together with ``i_io_vid`` when the I/O bit is set.
3. Otherwise every domain on the rail is down, and the target is
   ``i_rail_floor[r]``.

The retention rule is then applied above the rule that was taken. When the
stage-2 retaining bit of rail r is set and ``i_ret_vid[r]`` is above that
target, the target is ``i_ret_vid[r]``. ``i_ret_vid`` is read in the stage-3
cycle, like the floor and sleep VIDs. A domain that is retaining in cycle t
therefore holds the stage-3 target of its rail at RET_VID or above from the
end of cycle t + 2, and its engine sees it from cycle t + 3. A raise to
RET_VID from an idle engine has ``o_rail_req`` high in t + 4. The rail is
released with the same latency after the last domain of the rail stops
retaining.

The target is raised from the start of the retain step, before the retention
acknowledge can rise, and stays raised through every cycle in which the
domain is down in R. A sequencer commits an R entry only once
``o_dom_ret_vid_ok`` is high (section Retention VID reached), so a retained
state is never held with the switches off on a rail below RET_VID. A
retained domain is not off for ``pnc_pkg_seq``, which therefore never
requests package sleep with one. The rule still holds while the request is
high, so rule 1 never takes such a rail below RET_VID.

The engines start in the fourth cycle after reset (cycle 3 when the first
cycle with ``i_rst_n`` high is cycle 0), once every stage holds data computed
after reset. An engine reads the stage-3 target and the stage-2 word and need
of its PLLs, so in cycle u it sees the domain states, down bits and retaining
bits of cycle u - 3 through the target and those of cycle u - 2 through the
words and needs.

Rail engine
-----------

Registers
~~~~~~~~~

Each engine holds the registers in the table below. The PLL registers are
kept once per PLL of the rail. Every register is cleared by the control
reset.

=========== ======= ====================================================
Register    Width   Contents
=========== ======= ====================================================
state       3       Current step
vid         8       Settled VID, a lower bound of the rail voltage
req_vid     8       Requested VID (``o_rail_vid``)
req         1       Regulator request (``o_rail_req``)
sync        1       The regulator is known to hold vid
known       1       A regulator handshake has completed since reset
quiet       2       Consecutive acknowledge lows seen in RAIL_REL
current     1       PLL served by the current step
turn        1       PLL served first by the next step (SOC only)
en          1       PLL enable (``o_pll_en``)
upd         1       PLL update request (``o_pll_update``)
lost        1       The last update timed out, so the PLL word is unknown
freq        12      PLL word (``o_pll_freq``)
need        8       Recorded need of the PLL
=========== ======= ====================================================

The safe VID of a rail is the smaller of vid and req_vid while the engine is
in RAIL_REQ, and vid otherwise. It is the lowest voltage the rail can have in
the cycle. In the rules below, the word and need of a PLL are its stage-2
word and need, and its recorded need is the register need.

Two rules apply in every cycle, independently of the step.

- A disabled PLL's freq follows its word, so the word has been stable for at
  least one cycle when the enable rises.
- From the fourth cycle after reset, every PLL that is enabled after this
  cycle's step records a need from the need of its freq, looked up in the
  table of this cycle. A PLL that is being enabled in this cycle, or that is
  neither updating nor lost after the step, takes that need as its recorded
  need, whatever its word. A PLL that is updating or lost after the step
  keeps the larger of its recorded need and that need, because it may still
  run at its old word. A completed update therefore records the new word's
  need at once, and a table write reaches the recorded need in the next
  cycle.

Steps
~~~~~

In IDLE, from the fourth cycle after reset, the first rule of the table below
that holds is applied. Its terms are these:

- up: the target is above vid, or sync is clear and the target equals vid.
- down: the target is below vid.
- down_safe: every PLL of the rail that is enabled and on in this cycle (from
  ``i_dom_state`` directly) has a recorded need at or below the target, and
  for SOC, IO_VID is at or below the target when the I/O domain is not off in
  this cycle.
- eligible: outside package sleep, the PLL can be enabled (en low, lock low,
  known set, freq equal to its word, need at or below vid, and the PLL
  needed) or updated (en high, lock high, lost set or freq different from its
  word, need at or below vid). An update does not depend on the PLL being
  needed.

============================== ==================================================
Condition                      Action and next state
============================== ==================================================
1. ``i_pkg_sleep``, any en     Clear every en of the rail
2. up                          Rail request
3. a PLL eligible              PLL step on the lowest-numbered PLL that can be
                               enabled, or when there is none on the first
                               eligible PLL from turn. current = that PLL,
                               turn = the PLL after it
4. down and down_safe          Rail request
============================== ==================================================

A rail request goes to RAIL_REL without raising req when the acknowledge is
high. Otherwise it raises req with req_vid = target and goes to RAIL_REQ. A
PLL step on an enabled PLL raises upd with freq = word and need = the larger
of the recorded need and the word's need, and goes to PLL_ACK. On a disabled
PLL it raises en and goes to EN_LOCK, and the need of its freq is recorded
by the rule above.

The remaining steps are given in the table below, in which lock is the lock
of PLL current.

=========== ========================== =====================================
State       Condition                  Action and next state
=========== ========================== =====================================
RAIL_REQ    1. ``i_rail_ack``          drop req, vid = req_vid, set sync
                                       and known, RAIL_REL
            2. timeout                 drop req, vid = safe VID, clear
                                       sync, log TO_RAIL, RAIL_REL
RAIL_REL    1. ``i_rail_ack`` low,     IDLE
               and sync set or quiet
               at 2
            2. timeout                 log TO_RAIL, IDLE
PLL_ACK     1. lock low                PLL_LOCK
            2. timeout                 drop upd, set lost, log TO_PLL, IDLE
PLL_LOCK    1. lock high               drop upd, clear lost, IDLE
            2. timeout                 drop upd, set lost, log TO_PLL, IDLE
EN_LOCK     1. lock high               IDLE
            2. timeout                 log TO_PLL, IDLE
=========== ========================== =====================================

The quiet register counts the cycles in RAIL_REL with the acknowledge low
since the last one with it high, saturating at 2, and is cleared in every
other state. With sync set, RAIL_REL ends in the first cycle with the
acknowledge low. With sync clear, it ends only in the third consecutive cycle
of RAIL_REL with the acknowledge low. That wait covers a regulator that
acknowledges in the last cycle of a request that timed out. Its acknowledge
takes up to three cycles to pass the regulator flop and the two synchronizer
flops, so it is seen in RAIL_REL and never taken for the next request. The
wait does not apply after a completed handshake, so the nominal latency is
unchanged. A RAIL_REL timeout cannot fall inside the wait, because it needs
at least 16 cycles in the state.

A rail request is therefore raised only with the acknowledge low, and a PLL
update only with the lock high. The enable rises only with the lock low, so a
lock left high from before a reset or a package sleep is never taken for the
new one.

Ordering
~~~~~~~~

The ordering rules follow from the step order. A rail is raised (rule 2)
before any PLL step, and a PLL is enabled or moved only to a word whose need
is at or below vid, so a frequency rises only after the rail supports it.
A PLL is enabled only when it is needed.
The rail is lowered (rule 4) only when no PLL step is eligible and every
enabled PLL that is on needs no more than the new VID, so a frequency falls
before the rail does. A PLL whose rail is at its floor because all of its
domains are down may be left above what the floor supports, because none of
its domains can be clocked. When one of them wakes, the PLL is on again, the
target includes its need, and the rail is raised before the domain is ready.

PLL enable
~~~~~~~~~~

A PLL is enabled outside package sleep once it is needed, its rail has
completed a handshake since reset, and the rail supports the PLL's word. A
PLL that is not needed is never enabled, whatever its rail supports. After
reset and after every package sleep, each PLL therefore stays disabled until
the first of its domains is no longer down, and is then enabled through
the normal steps: the rail is raised to the new target if it must be, then
the PLL is enabled and waits in EN_LOCK, and its domains become ready once
it has locked.

Once enabled, a PLL stays enabled until package sleep, also while all of its
domains are off, so a later wake whose word has not changed does not wait
for a lock. A PLL that was needed when its enable was decided is enabled
even if its domains have gone off again in the meantime.

When several PLLs of a rail are needed at once, as the uncore and NPU PLLs
of SOC are after a package sleep woken through the NPU, the steps run in the
order below.

1. The rail is raised once, to the largest need of the needed PLLs and, for
   SOC, IO_VID when the I/O domain is on (stage-3 target).
2. The PLLs are enabled one at a time, the lowest-numbered PLL of the rail
   first (the uncore PLL before the NPU PLL), because the uncore domains are
   the parents of the NPU. An enable occupies the engine until its lock is
   seen high or its timeout expires. The next enable rises two cycles after the lock of the previous
   one is first seen high, unless the rail must be raised again first.
3. A PLL whose domain wakes later, while the rail is already running, is
   enabled by the same rules when it becomes needed, after any step that is
   running then. If its need is above vid, the rail is raised first.

The readiness a waking domain waits for covers only its own PLL and its
rail. The domains of one PLL can wait for the engine while it serves another
needed PLL of the same rail, but never for a PLL whose domains are all off.

Timeouts
~~~~~~~~

Each engine has one timeout counter. It holds at zero in IDLE and restarts
at every state change. Let k be the number of cycles since the state was
entered, with k = 0 in its first cycle. With a limit L other than 0 (the
regulator limit in RAIL_REQ and RAIL_REL, the PLL limit in the other states),
the timeout expires in the first cycle with k at least 16 x L. The count
saturates at 0xFFFF units, and the limit is read live. A completion in the
cycle of the expiry wins.

Every timeout ends its step, so no engine waits on a broken regulator or PLL
without end. A regulator that never acknowledges a raise is asked again
when the quiet wait ends (sync is clear), so the request rises again four
cycles after it fell. A TO_RAIL timeout is logged at every attempt, and no
PLL of the rail moves meanwhile. A regulator that holds its acknowledge high makes
the engine pass through RAIL_REL, with a TO_RAIL timeout every 16 x L + 2
cycles, for as long as it wants to move the rail. While the rail is to be
raised, no PLL of the rail moves, and while it is to be lowered, the PLL
steps still run. A PLL whose update timed out is not ready and is lost. It is
updated again to its word as soon as its lock is high, and its recorded need
does not fall until an update completes. A
PLL whose enable timed out stays enabled and becomes ready when it locks.
Domains that wait for a broken rail or PLL time out in their own X_CLK step
(TO_READY).

Readiness
---------

The readiness of a PLL is registered every cycle. A PLL is ready when it is
enabled, locked, not updating and not lost, its rail has known set, and the
rail's safe VID is at or above the PLL's recorded need. A PLL that is ready
is at rest, so its recorded need is the need of the word it runs at, in the
table of the cycle before, and not the need of the word it is to move to. A
PLL left at a word whose need a table write has raised is therefore not
ready until the rail supports that need or the PLL has moved to its new
word, whichever the engine reaches first. The readiness of the
I/O domain is registered as known set for SOC and the safe VID of SOC at or
above ``i_io_vid``. ``o_dom_ready[d]`` is the readiness of the domain's PLL,
or of the I/O domain, and is seen one cycle after the engine state it was
computed from.

A domain is therefore not ready while its PLL relocks, and a sequencer in
X_CLK waits. A domain that is already running when its PLL relocks keeps its
clock enable, and the PLL gives no clock until it has locked again. The
flush watchdog of an L2 pauses while ``o_pll_relock`` of its cluster PLL is
high, so a P-state change in the middle of a flush only slows the flush. The
pause is bounded by the PLL timeout.

Readiness one cycle late is safe, because every engine step keeps the rail
at or above the recorded need of every enabled PLL that is on, and a domain
in X_SEG or X_CLK is on.

Retention VID reached
---------------------

``o_dom_ret_vid_ok`` is registered once per rail and fanned out to the
domains of the rail. Bit d is high in cycle u when, in cycle u - 1, the rail
of domain d had known set and its safe VID at or above ``i_ret_vid`` of
that rail. Every domain takes the bit of its rail, also a domain without
retention, which never enters R and whose sequencer does not use it. The
bit falls in the cycle after a write raises RET_VID above the safe VID, and
in the cycle after a request below RET_VID rises. Its rise after a raise is
given in section Latency.

A domain may rely on the bit from the fourth cycle of its retain step. When
the domain enters N_RETAIN in cycle t, its engine sees the raised target from
t + 3, so every rail request decided from then on is at or above RET_VID. A
lowering decided earlier is in RAIL_REQ by t + 3 and holds the bit low from
t + 4. A bit that is high in t + 4 or later therefore means that the rail is
at or above RET_VID and stays there for as long as the domain is retaining,
unless RET_VID is raised.

Rail invariant
--------------

In every cycle, for every clocked domain whose PLL is enabled, the safe VID
of its rail is at or above the recorded need of the PLL, at or above the need
(from the table of the cycle) of the word the PLL ran at before its current
update, and during an update at or above the need of the new word. For a
clocked I/O domain, the safe VID of SOC is at or above ``i_io_vid``. This
holds as long as firmware follows the rule in the section on firmware. The
invariant rests on readiness, because a domain is clocked only after it was
ready, and readiness compares the safe VID with the need of the running word,
one cycle behind the table, and never with a need kept from an older table.

DVFS and the sequencers cannot deadlock. Every engine step waits only on a
regulator or a PLL, and its timeout ends it when that fails. The sequencers
wait on DVFS only in X_CLK, for readiness, and readiness depends only on
engine state. No engine step waits for a sequencer to move, so a P-state
request in any phase of an entry or an exit is served, and an entry that
meets a relock only waits for it.

Package sleep
-------------

``i_pkg_sleep`` comes from the package sleep sequence (``pnc_pkg_seq``),
which raises it only when every domain is off. While it is high the units
take the package down in two ordered steps, frequency first and voltage
second.

1. PLLs off. Every engine clears the enables of its PLLs (rule 1 of the IDLE
   step table), once any step that is running when the request rises has
   ended. A PLL step never starts while the request is high, so no PLL is
   enabled or updated and no PLL domain is ready. The clock of every PLL
   therefore stops before any rail moves towards its sleep VID, because the
   PLL rule comes ahead of the rail rules in IDLE.
2. Sleep VIDs. Stage 3 registers ``i_rail_sleep[r]`` as the target of rail r
   from the cycle after the first cycle in which the request is high and
   every ``o_pll_en`` of the die is low, and each engine moves its rail to it
   through the normal rail request, up or down. An engine that is still
   finishing a rail step when the request rises therefore holds every other
   rail at its domain target until its own PLLs are off. Every PLL is
   disabled, so down_safe holds. The SOC rail does not fall below IO_VID
   while the I/O domain is not off.

``o_sleep_ready`` is a flop. It is high in cycle t + 1 when all of the
following hold in cycle t: ``i_pkg_sleep`` is high in t and in t - 1, every
``o_pll_en`` is low in t - 1 and in t, and every engine is in IDLE with sync set and vid equal
to its stage-3 target. It is low in every cycle in which ``i_pkg_sleep`` was
low in the cycle before. A regulator that times out clears sync and is asked
again, so ``o_sleep_ready`` stays low while a rail cannot reach its sleep VID,
and the package sequence waits in its RAIL step until a wake aborts it. A
write to RAIL_SLEEP while the request is high moves the rails again and is
reflected in ``o_sleep_ready`` in the same way.

When the request falls, stage 3 returns to the domain needs in the next
cycle. Each rail is raised to the highest need of its domains that are not
off, or returns to its floor when they are all off. Only the PLLs that are
needed are enabled, each once its rail has completed a handshake and supports
its word (PLL enable rule), so voltage rises before frequency. A PLL whose
domains are all off stays disabled until one of them wakes. Every enable
rises with the lock low and waits in EN_LOCK for the lock, so each PLL
relocks after the sleep and no lock from before the sleep is taken for the
new one. A domain that woke during the sleep waits in X_CLK until its PLL is
ready.

Frequency ceilings that change while the request is high, such as the lowest
P-state forced by a thermal trip, reach stage 1 as usual. A disabled PLL's
freq follows its word, so each PLL is enabled at the word that the request
and the ceiling give when it is enabled again, and the rail is raised to that
word's need first. A ceiling never delays the entry, because no PLL step runs
during it.

Reset and boot
--------------

The control reset clears every register. The regulator and PLL outputs are
low, and no domain is ready. In cycle 3 after reset each engine requests its
rail's target (sync is clear), after waiting in RAIL_REL if the acknowledge
is still high. That target is the floor, because it was computed from the
domain states of cycle 0, when every sequencer is in OFF.
The boot domains (fabric, LLC, L2 0, core 0, I/O) leave OFF in cycle 1, so the
targets of CL0 and SOC rise to their needs from cycle 4, and those rails are
raised after their first handshake. The cluster 0 and uncore PLLs are then
enabled, and the boot domains become ready in X_CLK once their PLL has
locked, the I/O domain once SOC reaches IO_VID. The other clusters and the
GPU keep their rails at the floor. Their PLLs and the NPU PLL stay disabled
until one of their domains wakes, also when the rail already supports their
word.

A control reset in the middle of a handshake drops the request. The next
regulator request waits for the acknowledge to fall, and the next PLL enable
waits for the lock to fall after the enable was cleared by the reset. A late
acknowledge from before the reset is therefore never taken for a new one.

Events
------

The unit is the package event source of the event log (index N_DOM). It
holds one event with ``o_evt_valid`` until ``i_evt_ack``. A timeout is taken
when nothing is pending or the pending event is acknowledged in the same
cycle, as TO_RAIL when any engine's regulator timeout expires in that cycle
and as TO_PLL otherwise. Timeouts that meet a pending event are dropped, and
so are the others of the same cycle. The event argument (``o_evt_arg``, a
flop loaded with the code) is the rail number of a TO_RAIL, the lowest rail
whose regulator timeout expired, and the PLL number of a TO_PLL, the lowest
PLL whose lock timeout expired. It is 0 while no event is pending.

Firmware rules
--------------

The table, IO_VID, the floors and the ceilings are read live and may be
written at any time, with one limit. A write that raises the need of the
word a PLL with a clocked domain is running at (raising the VID of the entry
the word maps to, or lowering the word of an earlier entry so that a later
entry with a higher VID becomes the first that qualifies), or raising IO_VID
while the I/O domain is clocked, leaves the domain below its new need until
the engine has raised the rail. That takes the pipeline and one regulator
handshake. Because readiness lags the recorded need by a cycle, the same
holds for a domain that becomes ready in the cycle after the write. Firmware
makes such a write only while the domains of the PLL are off and not being
woken, or first moves the PLL to another entry. In a table whose VIDs
increase with the entry number, lowering a VID or raising a word never raises
a need. Likewise, a write that raises RET_VID while a domain on the rail is
retaining leaves the retained state below the new value until the engine has
raised the rail, so firmware raises RET_VID only while no domain on the rail
is retaining.

Neighbour requirements
----------------------

The unit relies on the following behaviour beyond its ports.

- A regulator latches the VID at the rising edge of its request, raises the
  acknowledge only for a request that is still high, and, when a request
  falls before it has settled, acknowledges nothing for it and takes the VID
  of the next request. Its voltage moves monotonically from the old VID to
  the new one.
- A PLL keeps its lock low while disabled, drops it within the PLL timeout of
  an update, and raises it again once it runs at the new word. While the
  lock is low it gives no clock above the larger of the old and new words.
- ``pnc_rst_clk`` synchronizes the acknowledges and locks, and
  ``pnc_flush_if`` pauses its watchdog on ``o_pll_relock`` of its cluster.

Latency
-------

The counts in the table below assume a change of the inputs in cycle t and
an idle engine. For the enable of a PLL that is not yet needed, t is the
first cycle in which one of its domains has ``i_dom_down`` low. For a raise
to RET_VID, t is the first cycle in which a domain on the rail is
retaining. A count after a handshake is given from the cycle in which the DUT
first sees the acknowledge or lock change.

============================================ =========================================
Case                                         Output at the flop
============================================ =========================================
Raise (target above vid)                     ``o_rail_req`` high in t + 4
Raise to RET_VID (RET_VID above vid)         ``o_rail_req`` high in t + 4
PLL step when the rail already supports it   ``o_pll_update`` or ``o_pll_en`` in t + 3
Request fall after a raise                   ``o_rail_req`` low one cycle after the
                                             acknowledge is first seen high
PLL step after a raise                       two cycles after the acknowledge is
                                             first seen low (RAIL_REL, IDLE)
Readiness after a raise, no PLL step         ``o_dom_ready`` two cycles after the
                                             acknowledge is first seen high
RET_VID reached after a raise                ``o_dom_ret_vid_ok`` two cycles after
                                             the acknowledge is first seen high
Readiness after an enable                    ``o_dom_ready`` one cycle after the lock
                                             is first seen high (EN_LOCK)
Readiness after an update                    ``o_dom_ready`` two cycles after the
                                             lock is first seen high (PLL_LOCK)
Lowering after the last PLL step             two cycles after the lock is seen high
============================================ =========================================

A rail handshake occupies its engine from the request until the acknowledge
has been seen low, and a PLL update from the update until the lock is seen
high again. The readiness of the domains on a PLL is low from the cycle after
its update rises until the cycle after it falls.

Assertions
----------

The modules check the following properties with concurrent assertions. They
are disabled while ``i_rst_n`` is low and in the first cycle after it.

- The rail VID is stable while its request is high. The request rises only
  with the acknowledge low and falls only after the acknowledge or a timeout.
  With sync clear, RAIL_REL ends on a low acknowledge only when the
  acknowledge was also low in the two cycles before, both in RAIL_REL.
- The PLL word is stable while its update is high. The update rises only
  when the PLL is enabled and locked, and falls only after the lock has
  fallen and risen again, or at a timeout. The enable rises only with the
  lock low, and falls only in package sleep and never during an update.
- A PLL is enabled or updated only when the need of its new word is at or
  below vid, and enabled only when it is needed. The rail is lowered only
  when down_safe holds and no update is in progress, and no rail request
  overlaps a PLL update.
- The rail invariant holds for every domain. A PLL that is ready had its
  rail's safe VID of the cycle before at or above the need of its freq in
  the table of that cycle, whenever that table had not changed in the cycle
  before it.
- Three cycles after a rail is retaining, its stage-3 target is at or above
  its RET_VID.
- Stage 2 finds a qualifying entry for the word of every PLL when the table
  of that PLL has not changed in the two cycles before.
- A pending event is held unchanged until it is taken.
