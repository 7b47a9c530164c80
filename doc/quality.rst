=====================================
Panacade-PMU Decision Quality
=====================================

.. sectnum::

Decision quality is measured by replaying generated idle traces into
``pnc_top`` and charging the energy that the cores and cluster L2s spend, as
seen at the block's domain outputs, against an energy model. The same model
gives an oracle that knows every idle duration in advance. The target is an
energy within 10% of the oracle's on each of the four trace families, and no
more than fixed-delay mode on any family.

Energy model
============

Power states
------------

Each core and each cluster L2 is in one of three states in every control
cycle, decided from its outputs at the pins. A domain is off when every used
switch segment enable (``o_dom_seg_en``) is low. Otherwise it runs when its
clock enable (``o_dom_clk_en``) is high and is clock gated when it is low.
Energy is counted in energy units (eu) and time in ticks of 1 us, so power
is in eu per tick. The powers of each state are given below.

============  ============  ============  ============
Domain        Running       Clock gated   Off
============  ============  ============  ============
Core          1024          288           32
Cluster L2    648           288           32
============  ============  ============  ============

Overheads
---------

Each switch-off of a domain costs a fixed energy ``E_fixed`` for the save,
the switch charge and the restore that it entails. Every line that an L2
writes back during a flush costs ``E_line``. The flush runs with the clock on
at 4 control cycles per line, which is 120 lines per tick at the nominal
480 cycles per tick, and its time is charged at running power through the
state residency. The values are listed below.

============  ==============  ===================================
Quantity      Value           Applies to
============  ==============  ===================================
E_fixed       5120 eu         every switch-off of a core
E_fixed       32768 eu        every switch-off of an L2
E_line        2 eu            every line flushed by an L2
Flush rate    120 lines/tick  L2 flush, clock on
============  ==============  ===================================

The restore runs after the wake, when the domain would be clocked in any
case, so it adds no energy of its own beyond its share of ``E_fixed``.

Idle event cost
---------------

An idle event of duration ``T`` ticks of a domain with ``d`` dirty lines
(``d`` = 0 for a core) costs the following under the two pure choices.

=====================  ============================================================
Choice                 Energy of the event
=====================  ============================================================
Clock gating only      ``P_cg x T``
Gating at once         ``E_fixed + d x E_line + P_run x t_f + P_off x (T - t_f)``
=====================  ============================================================

Here ``t_f = d / 120`` is the flush time in ticks. An event shorter than its
flush is charged as if it lasted ``t_f``. The two costs are equal at the
break-even time

``T_be = (E_fixed + d x E_line + (P_run - P_off) x t_f) / (P_cg - P_off)``,

which is 20 ticks for a core and ``128 + 0.027865 x d`` ticks for an L2
(about 685 ticks at 20,000 dirty lines). The model follows the C6 overhead
terms of the CPU/CPU-GPU idle-behavior and power-gating study, section III.

Oracle
------

The oracle takes the core idle events from the trace, and the cluster idle
events as the spans in which all four cores of a cluster are idle, with
``d`` the trace's dirty count at the start of the span. For each event it
picks the cheaper of the two choices above. Outside its idle events a domain
runs. The oracle treats the contexts independently. Because a core's
break-even (20 ticks) is below that of a clean L2 (128 ticks), every cluster
event that the oracle gates lies inside core events that it also gates, so
the tree rule that an L2 switches off only after its cores is met.

Accounting of a run
-------------------

The testbench counts, for each core and L2 in every control cycle of the
measurement window, the state read at the pins, and counts the switch-offs
(the edge at which the last segment enable falls) and the lines the L2 model
flushes. The energy of a run is the sum over the 20 domains of

``(n_run x P_run + n_cg x P_cg + n_off x P_off) / C + n_sw x E_fixed + n_line x E_line``,

where ``n_run``, ``n_cg`` and ``n_off`` are cycle counts and ``C`` is the
run's control cycles per tick. Decision latency, handshakes and aborted
entries are therefore charged as they happen, whereas the oracle gates at the
first idle tick with no latency.

Break-even coefficients
-----------------------

The block is programmed with coefficients for which its break-even equals the
model's. The block adds the flush time to ``E_ovh x R``, so the excess of
running over clock-gated power during the flush, (648 - 288) x 4 / 480 = 3 eu
per line, is folded into the programmed ``E_LINE``, and ``T_RESTORE`` is 0.
Both coefficient sets carry the same flush fields. The values are given in
the table below.

===========  ==========  ==========  ===============================================
Field        Core        L2          Derivation
===========  ==========  ==========  ===============================================
E_FIXED      0x001400    0x008000    ``E_fixed``
RECIP        0x0100      0x0100      ``1 / (P_cg - P_off)`` = 1/256 in Q0.16
E_LINE       0x0500      0x0500      ``E_line`` + 3 = 5.0 in Q8.8
C_LINE       0x40        0x40        4.0 cycles per line in Q4.4
K_TICK       0x8889      0x8889      1/480 tick per cycle, x 2^24
T_RESTORE    0           0           restore adds no energy
===========  ==========  ==========  ===============================================

The testbench checks before each run that the block's break-even formula,
evaluated bit for bit on these words, lies between the model's ``T_be`` and
two ticks below it (the block floors its three terms separately) for every
dirty count from 0 to 65535 in steps of 257, and that the core break-even is
exactly 20 ticks.

Replay harness
==============

Stimulus
--------

The testbench ``dv/quality/tb_quality.sv`` instantiates ``pnc_top`` with the
core, domain, regulator and PLL models of ``dv/bfm`` through the harness that
the top-level testbench also uses (``dv/top/pnc_harness.sv``), and adds the
APB model and its own L2 driver. It reads a trace of ``dv/tests/cases`` (format given at the top of
``scripts/gen_traces.py``) and applies each line at its tick, six control
cycles after the tick has reached the block. Trace tick 1000 is mapped to
the second tick after configuration.

The cores are driven as follows.

* An entry requests WFI from the core model. If the event has an armed wake
  timer, ``TIMER_DL`` and ``TIMER_ARM`` are written first, as the core's
  software would before WFI.
* An exit raises the core's interrupt line, which stays high until the core
  executes again. An armed event that ends by interrupt before its deadline
  disarms its timer through ``TIMER_DISARM``. An event that ends by its timer
  also raises the interrupt at the deadline, as the timer interrupt would.
* An entry that arrives while the previous wake is still owed is deferred
  until the core executes. The count of deferred entries is reported and was
  0 in every run.

The L2 driver ``pnc_qual_l2`` presents the trace's dirty count of its
cluster in Gray code and moves it by one line per control cycle toward that
count: up only while a core of the cluster executes, down whenever the L2
runs. A flush lowers the count at the model's flush rate and raises done when
the count is zero, or at once on an abort. An unpowered L2 holds no lines, so
after a switch-off the count starts again from zero and climbs back toward
the trace's count while the cores write. The lines actually flushed in a run
were 0.85 to 1.03 times the trace's counts at the starts of the gated events
in a sample of bimodal and uniform runs. The oracle uses the trace's counts.

Other models
------------

The domain models acknowledge segments after 4 cycles on and 3 cycles off,
and save and restore after 5 cycles. Each flags a domain that loses unsaved
state or releases isolation before its restore, and a run fails on either.
The core models acknowledge quiesce after 4 clocked cycles and leave WFI in
the cycle after their interrupt is seen. Regulators (2 cycles per VID step,
4 to settle) and PLLs (40 cycles to lock) answer their four-phase handshakes.
``pnc_dvfs`` keeps its reset settings, so the idle P-state is disabled. The
regulators moved 22 to 226 times per run, as a rail fell to its floor with
all its domains off and rose again, and no PLL relocked. The LLC, the fabric
and the I/O domain are held on through ``DOM_ON``, so the package never
sleeps and the control clock never stops. Every core and L2 is powered
through ``DOM_ON`` at the start and then released, so all of them run when
the replay begins.

Time compression and prefix
---------------------------

The runs use 120 control cycles per tick instead of 480, so the reference
clock runs four times faster than nominal (a half period of 5211 ps against
1042 ps for the control clock, 120.023 cycles per tick). The flush is scaled
with it to one line per control cycle, which keeps 120 lines per tick, and is
the fastest rate at which a Gray count may move. Control-cycle latencies
(about 35 cycles from an idle pin to a clock-gated core, and the handshakes)
last four times more ticks than at nominal rates. On 5000-tick prefixes of
the bimodal and bursty traces, runs at 480 and at 120 cycles per tick
differed by at most 0.02% and 0.14% in total energy (measured before
``pnc_dvfs`` was part of the build).

The design simulates at about 30,000 to 60,000 control cycles per second in
Verilator on the build machines, so each run replays a fixed prefix of its
trace: the first 40,000 ticks (out of 240,000 for bimodal, 80,000 for
bursty, 300,000 for uniform and 150,000 for timer). An event still idle at
the end of the prefix is ended there by an interrupt, in the replay and in
the oracle alike. The measurement window runs from trace tick 1000 to 4 ticks
past the end of the prefix.

Policy settings
---------------

The two measured modes are programmed as in the table below. The confidence
threshold was fixed before any measurement. The first bin edge is the core
break-even time and the third is the break-even of a clean L2. The table mode
waits the fixed delay whenever it does not gate at once, except on an event
whose timer deadline is known and below the break-even, which stays clock
gated (section Table-mode decision of the predictor specification). It does
not read the fallback factors. They keep the values of the earlier design, whose results are in
section Earlier designs, and the testbench still checks the rule that set the
L2 factor: the largest Q4.4 value for which the fallback wait of a clean L2 is
no longer than that of a core, 2/16 = 0.125 (0x02).

=================  ==============================  ==============================
Register           Table mode                      Fixed-delay mode
=================  ==============================  ==============================
POLICY_MODE        5 on every cluster              2 on every cluster
POLICY_CTRL        core factor 0x10, L2 factor     same
                   0x02, threshold 2, N = 8
POLICY_DELAY       fixed delay 20 ticks            fixed delay 20 ticks (the core
                                                   break-even time)
BIN_EDGE           20, 40, 128, 256, 512, 1024,    same
                   2048
BE coefficients    see Break-even coefficients     same
=================  ==============================  ==============================

Results
=======

The figures below were obtained with ``make quality`` on the 40,000-tick
prefixes at 120 cycles per tick, with the policy settings above, on the
predictor with the fixed-delay fallback and the chooser. Every run passed its
checks (section Checks). Energies are in eu, and the ratios are to the
oracle. Figures from the whole traces at the nominal rate are given in
section Whole traces at the nominal rate.

========  ===========  ===========  ===========  =======  =======  ===========  ===========
Family    Table        Fixed delay  Oracle       Table    Fixed    Within 10%   Table not
                                                 ratio    ratio                 above fixed
========  ===========  ===========  ===========  =======  =======  ===========  ===========
bimodal   174,311,278  174,876,358  172,021,415  1.0133   1.0166   met          met
bursty    149,587,395  149,365,333  148,873,971  1.0048   1.0033   met          missed
uniform   201,863,617  202,576,291  198,704,168  1.0159   1.0195   met          met
timer     263,888,914  271,384,545  261,040,002  1.0109   1.0396   met          met
========  ===========  ===========  ===========  =======  =======  ===========  ===========

Table mode is within 10% of the oracle on every family. It uses less energy
than fixed-delay mode on the bimodal (by 0.32%), uniform (0.35%) and timer
(2.76%) families and more on the bursty family (by 0.15%), so the second
target is still missed on bursty, by less than the 0.48% of the earlier
design. This is the best bursty figure of the designs measured, which include
a storm-demotion veto that changed no figure (section Storm-demotion veto),
so the bursty miss stands as a known issue against the unchanged target.

The idle energy, the total less the busy time at running power, is given
below.

========  ===========  ===========  ===========  =======  =======
Family    Table        Fixed delay  Oracle       Table    Fixed
                                                 ratio    ratio
========  ===========  ===========  ===========  =======  =======
bimodal   35,805,102   36,370,182   33,515,239   1.068    1.085
bursty    28,544,027   28,321,965   27,830,603   1.026    1.018
uniform   35,681,385   36,394,059   32,521,936   1.097    1.119
timer     36,523,954   44,019,585   33,675,042   1.085    1.307
========  ===========  ===========  ===========  =======  =======

The split between cores and L2s is listed below (energy in millions of eu,
table / fixed delay / oracle).

========  ==========================  ==========================
Family    Cores                       L2s
========  ==========================  ==========================
bimodal   113.80 / 114.35 / 113.21    60.51 / 60.53 / 58.81
bursty    123.29 / 123.07 / 122.63    26.30 / 26.30 / 26.25
uniform   130.88 / 131.46 / 130.35    70.99 / 71.12 / 68.35
timer     189.76 / 192.37 / 189.60    74.13 / 79.01 / 71.44
========  ==========================  ==========================

On the bursty family the L2s now spend what they spend in fixed-delay mode,
because an L2 without a trusted long prediction waits the fixed delay. The
remaining 0.22 million eu are lost on the cores, which switched off 67 times
against 48 in fixed-delay mode. These are core events that the table, the
moving average or a timer cap predicted long and that ended below the core
break-even. A core's break-even equals the fixed delay (20 ticks), so a core
loss only decrements its chooser counter, and a few short events in a storm
are gated before the counter vetoes them. On the timer family the exact
deadlines keep every short timer event clock gated, so the L2s switched off
71 times and flushed 706,890 lines, against 105 and 2,351,017 in fixed-delay
mode.

Whole traces at the nominal rate
--------------------------------

Every whole trace was replayed at the nominal 480 control cycles per tick,
with the policy settings above, on the same design. The bursty and timer
traces come from ``dv/quality/run_quality.sh build/qual-nominal 480 0`` and
the bimodal and uniform traces from ``QUAL_FAMILIES="bimodal uniform"
dv/quality/run_quality.sh build/qual-nominal2 480 0``, which replays only
those two. Each whole trace takes between 38 and 144 million control cycles
at that rate, and the longest runs took about two hours of processor time.
The measurement window runs from trace tick 1000 to the end of the trace.
Every run passed its checks.

The results are given in the table below, with energies in eu.

========  =============  =============  =============  =======  =======  ===========  ===========
Family    Table          Fixed delay    Oracle         Table    Fixed    Within 10%   Table not
                                                       ratio    ratio                 above fixed
========  =============  =============  =============  =======  =======  ===========  ===========
bimodal   1,030,932,615  1,034,881,724  1,019,396,204  1.0113   1.0152   met          met
bursty    454,277,934    454,112,214    453,450,509    1.0018   1.0015   met          missed
uniform   1,518,703,962  1,527,631,687  1,498,251,304  1.0137   1.0196   met          met
timer     970,840,871    1,012,583,997  961,361,633    1.0099   1.0533   met          met
========  =============  =============  =============  =======  =======  ===========  ===========

At the nominal rate table mode uses less energy than fixed-delay mode on the
bimodal (by 0.38%), uniform (0.58%) and timer (4.1%) families, and 0.036%
more on the bursty family, against 0.15% on the prefix at 120 cycles per
tick, so the bursty miss stands at both rates. Again the loss is on the
cores, which switched off 107 times against 84 in fixed-delay mode, while
the L2s spent the same.

Storm-demotion veto
-------------------

A later design was built and measured with ``make quality`` on the same
prefixes and settings, and was not kept. In the table mode it dropped the
base prediction of every entry whose storm demotion flag (``i_evt_demoted``)
was set, so that a demoted context gated at once only on an exact timer
prediction and otherwise waited the fixed delay. It added no state, because
the flag already travels with the entry. Every run passed its checks, and all
eight totals were equal to the unit to those in the table above, so the
bursty family still used 149,587,395 eu in table mode against 149,365,333 in
fixed-delay mode.

The veto comes too late for the events that cost the energy. A context is
demoted for the storm interval after the one in which its entries reached the
threshold, which these runs leave at its reset values of 1024 ticks and 16
entries. A count made from the bursty trace file, outside ``make quality``,
places 170 to 480 of the roughly 1,930 core entries of the prefix in a
demoted interval, depending on the phase of the intervals. Those entries lie
inside storms, where the history holds only short bins and the table already
predicts a short event, so none of them had been gated at once. The core
events that were gated at once and ended below the break-even come at the
start of a storm, before the storm counter has demoted the context.

Earlier designs
---------------

The first two designs fell back to the break-even time times a firmware
factor, not to the fixed delay, and had no chooser. The second split the
factor by context kind and used an L2 factor of 0.125. Its results, on the
same prefixes and settings, are given below. It missed the second target on
the bursty family by 0.48%.

========  ===========  ===========  ===========  =======  =======  ===========  ===========
Family    Table        Fixed delay  Oracle       Table    Fixed    Within 10%   Table not
                                                 ratio    ratio                 above fixed
========  ===========  ===========  ===========  =======  =======  ===========  ===========
bimodal   174,469,056  174,876,358  172,021,415  1.0142   1.0166   met          met
bursty    150,086,371  149,365,333  148,873,971  1.0081   1.0033   met          missed
uniform   201,991,107  202,576,291  198,704,168  1.0165   1.0195   met          met
timer     268,233,041  271,384,545  261,040,002  1.0276   1.0396   met          met
========  ===========  ===========  ===========  =======  =======  ===========  ===========

Table mode is within 10% of the oracle on every family. It uses less energy
than fixed-delay mode on the bimodal (by 0.23%), uniform (0.29%) and timer
(1.16%) families and more on the bursty family (by 0.48%), so the second
target is missed on bursty.

Idle energy of the second design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most of the energy is spent while the cores run, which every policy pays
alike. The table below gives the idle energy, the total less the busy time at
running power, in which the policies differ more sharply.

========  ===========  ===========  ===========  =======  =======
Family    Table        Fixed delay  Oracle       Table    Fixed
                                                 ratio    ratio
========  ===========  ===========  ===========  =======  =======
bimodal   35,962,880   36,370,182   33,515,239   1.073    1.085
bursty    29,043,003   28,321,965   27,830,603   1.044    1.018
uniform   35,808,875   36,394,059   32,521,936   1.101    1.119
timer     40,868,081   44,019,585   33,675,042   1.214    1.307
========  ===========  ===========  ===========  =======  =======

Breakdown of the second design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The split between cores and L2s is listed below (energy in millions of eu,
table / fixed delay / oracle).

========  ==========================  ==========================
Family    Cores                       L2s
========  ==========================  ==========================
bimodal   113.71 / 114.35 / 113.21    60.76 / 60.53 / 58.81
bursty    123.36 / 123.07 / 122.63    26.73 / 26.30 / 26.25
uniform   130.86 / 131.46 / 130.35    71.13 / 71.12 / 68.35
timer     189.74 / 192.37 / 189.60    78.50 / 79.01 / 71.44
========  ==========================  ==========================

Table mode spends less than fixed-delay mode on the cores of every family
except bursty, and is within 0.6% of the oracle on them. On the bursty
family it loses 0.29 million eu on the cores and 0.43 million on the L2s. A
cluster event that the predictor does not place at or above the L2's
break-even waits the L2 fallback time before it flushes, which is 50 to 172
ticks at the dirty counts of these traces (10,000 to 45,000 lines), against
20 ticks in fixed-delay mode. Every wait measured at the pins was one that
the mode allows (section Checks), so the decisions follow the specification.
In the bursty family the quiet phases follow storms whose cluster events are
short, so the history before a quiet phase predicts a short event, and fixed
delay is close to the oracle there.

The short L2 wait costs the timer family, whose L2 energy rises from 71.43
to 78.50 million eu. Its L2s switched off 91 times and flushed 2,069,518
lines, against 41 switch-offs and 152,507 lines with an L2 factor of 1.0.
The oracle gated 39 cluster events, so most of the added switch-offs fell on
events shorter than the L2's break-even.

First design
~~~~~~~~~~~~

Before the factor was split by kind, one factor of 1.0 set both the core
wait and the L2 wait, which is the setting ``+FALLBACK_L2=16``. Table-mode
runs with that setting on the present design gave the totals below, the same
to the unit as the runs made before the split. The fixed-delay runs did not
change, because that mode does not read the factors.

========  ===========  ===========  =======  ===========
Family    Table, one   Fixed delay  Table    Table not
          factor 1.0                ratio    above fixed
========  ===========  ===========  =======  ===========
bimodal   176,095,220  174,876,358  1.0237   missed
bursty    153,304,341  149,365,333  1.0298   missed
uniform   203,885,305  202,576,291  1.0261   missed
timer     261,208,133  271,384,545  1.0006   met
========  ===========  ===========  =======  ===========

The L2 energies of those runs were 62.38, 29.94, 73.01 and 71.43 million eu.
With one factor, table mode used more energy than fixed-delay mode on the
bimodal (by 0.70%), bursty (2.64%) and uniform (0.65%) families. Runs made
before the split with one factor of 0.25 and of 0.5 for both kinds, outside
``make quality``, gave the table-mode totals below. They show the cost of
shortening the core wait along with the L2 wait.

========  ===========  ===========
Family    Factor 0.25  Factor 0.5
========  ===========  ===========
bimodal   174,663,779  175,170,913
bursty    153,661,079  151,423,721
uniform   201,929,824  203,046,985
timer     266,204,106  264,745,489
========  ===========  ===========

A small common factor gates the cores on storm idles of a few ticks, which
is why the bursty family did worse at 0.25 than at 1.0. Splitting the factor
keeps the core wait at one break-even and shortens only the L2 wait.

Checks
------

Each run fails if any of these checks fails:

* the trace opens, names its family and starts at tick 1000;
* the break-even of the programmed coefficients equals the model's
  (section Break-even coefficients), the fixed delay equals the core
  break-even, and the L2 fallback factor follows its rule (section Policy
  settings);
* the boot domains run, NOW matches the testbench's tick count, the
  coefficient commit completes and every core and L2 powers up;
* every APB transfer completes without PSLVERR;
* every core wakes once per trace event and executes at the end of the
  window;
* no domain loses unsaved state or exposes state before its restore;
* every domain is metered for the whole window, whose length matches the
  window in ticks;
* every pre-flush wait that ends in the window, measured at the pins from
  the clock stop to the save request of a core or the flush request of an
  L2, is one the mode allows: the fixed delay, or in table mode 0 or the
  fixed delay (from 1 tick below to 16 cycles above), or, for a core, a
  wait cut within 16 cycles of its L2 stopping its clock;
* the run finishes within its window plus 2000 ticks.

The design's own concurrent assertions are enabled after power-on.

Running
=======

``make quality`` builds ``tb_quality`` once in Verilator into ``build/qual``,
runs the eight replays in parallel at 120 cycles per tick on the
40,000-tick prefixes, prints every ``MEASURE quality <family>
<mode> <energy>`` line (with ``oracle`` as the mode for the oracle) and the
tables above, and fails if a run cannot build, run or report, or if any of
its checks fails. A missed target is printed as MISSED and does not fail the
target. The whole target took between 3.5 and 7.5 minutes on an 8-core
build machine shared with other jobs. The same script takes the control
cycles per tick and the prefix as optional arguments, so
``dv/quality/run_quality.sh build/qual-nominal 480 0`` replays the whole
traces at the nominal 480 cycles per tick.

A single run is started with the plusargs ``+TRACE``, ``+FAMILY``, ``+MODE``
(table or fixed), ``+CUT`` (prefix in ticks, 0 for the whole trace),
``+CLK_PER_TICK``, ``+FALLBACK`` and ``+FALLBACK_L2`` (the core and L2
factors, Q4.4 in decimal, read by the moving-average mode only), and
``+EVENT_LOG=1``
prints the clock stop, wait end and switch-off of every idle event. The
harness runs in Verilator only.
