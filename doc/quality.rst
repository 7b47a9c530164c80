=====================================
Panacade-PMU Decision Quality
=====================================

.. sectnum::

Decision quality is measured by replaying generated idle traces into
``pnc_top`` and charging the energy that the cores and cluster L2s spend, as
seen at the block's domain outputs, against an energy model. The same model
gives an oracle that knows every idle duration in advance. The target is an
energy within 10% of the oracle's on each of the four trace families, and no
more than fixed-delay mode on any family. Both targets apply with
retention (R) disabled, where the figures of release 1.0 must repeat, and
with R enabled for the cores and the L2s, where the oracle chooses among
clock gating, R and OFF.

Energy model
============

Power states
------------

Each core and each cluster L2 is in one of four states in every control
cycle, decided from its outputs at the pins. A domain is unpowered when
every used switch segment enable (``o_dom_seg_en``) is low. It is then
retained while its retention request (``o_dom_ret_req``) is high and off
otherwise. A powered domain runs when its clock enable (``o_dom_clk_en``) is
high and is clock gated when it is low. Energy is counted in energy units
(eu) and time in ticks of 1 us, so power is in eu per tick. The powers of
each state are given below.

============  ============  ============  ============  ============
Domain        Running       Clock gated   Retained      Off
============  ============  ============  ============  ============
Core          1024          288           96            32
Cluster L2    648           288           128           32
============  ============  ============  ============  ============

The retained power lies between the off and clock-gated powers. It is a
larger share of an L2's clock-gated power than of a core's, because the L2
keeps its arrays, dirty lines included, in the retention mode of its SRAMs,
while a core keeps only its retention flops.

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

Each R entry costs the entry-and-exit energy ``E_ret`` for the capture and
restore of the retained state and the switch charge. The retention restore
takes ``T_rr`` ticks in which the domain draws clock-gated power instead of
retained power, which adds ``(P_cg - P_ret) x T_rr`` to every R entry. The
block starts its exit only at the wake, so the meter cannot see this time
at the pins and adds the charge per R switch-off. An R that is promoted to
OFF has run its retention restore in the promotion's power-up, and it pays
both its own R charges and the overhead of the OFF entry that follows. The
values are listed below.

============  ==============  ===================================
Quantity      Value           Applies to
============  ==============  ===================================
E_ret         384 eu          every R switch-off of a core
T_rr          2 ticks         every R switch-off of a core
E_ret         1920 eu         every R switch-off of an L2
T_rr          4 ticks         every R switch-off of an L2
============  ==============  ===================================

Idle event cost
---------------

An idle event of duration ``T`` ticks of a domain with ``d`` dirty lines
(``d`` = 0 for a core) costs the following under the two pure choices.

=====================  ============================================================
Choice                 Energy of the event
=====================  ============================================================
Clock gating only      ``P_cg x T``
Gating at once         ``E_fixed + d x E_line + P_run x t_f + P_off x (T - t_f)``
R at once              ``E_ret + (P_cg - P_ret) x T_rr + P_ret x T``
=====================  ============================================================

Here ``t_f = d / 120`` is the flush time in ticks. An event shorter than its
flush is charged as if it lasted ``t_f``. The two costs are equal at the
break-even time

``T_be = (E_fixed + d x E_line + (P_run - P_off) x t_f) / (P_cg - P_off)``,

which is 20 ticks for a core and ``128 + 0.027865 x d`` ticks for an L2
(about 685 ticks at 20,000 dirty lines). The model follows the C6 overhead
terms of the CPU/CPU-GPU idle-behavior and power-gating study, section III.

R and clock gating cost the same at

``T_be_ret = E_ret / (P_cg - P_ret) + T_rr``,

which is 4 ticks for a core and 16 ticks for an L2. OFF and R cost the same
at ``T_x``, which section Retention coefficients derives. It is 68 ticks for
a core and ``314.67 + 0.074306 x d`` ticks for an L2 (about 1801 ticks at
20,000 dirty lines). For every dirty count the thresholds of a kind lie in
the order ``T_be_ret < T_be < T_x``, so the cheapest choice is clock gating
below ``T_be_ret``, R up to ``T_x`` and OFF beyond it.

Oracle
------

The oracle takes the core idle events from the trace, and the cluster idle
events as the spans in which all four cores of a cluster are idle, with
``d`` the trace's dirty count at the start of the span. With R disabled it
picks for each event the cheaper of clock gating and gating at once. With R
enabled it picks the cheapest of clock gating, R at once and gating at once,
and never promotes, because it knows the duration and a single depth is
then always cheapest. Outside its idle events a domain runs. The oracle
treats the contexts independently. Because a core's break-even (20 ticks)
is below that of a clean L2 (128 ticks), every cluster event that the oracle
gates lies inside core events that it also gates, so the tree rule that an
L2 switches off only after its cores is met. With R enabled the same holds
for both depths: a core's ``T_be_ret`` (4 ticks) is below an L2's (16 ticks)
and a core's ``T_x`` (68 ticks) is below every L2's, so an L2 that the
oracle retains has every core retained or off, and an L2 that it switches
off has every core off.

Accounting of a run
-------------------

The testbench counts, for each core and L2 in every control cycle of the
measurement window, the state read at the pins, and counts the switch-offs
(the edge at which the last segment enable falls) and the lines the L2 model
flushes. The energy of a run is the sum over the 20 domains of

``(n_run x P_run + n_cg x P_cg + n_off x P_off + n_ret x P_ret) / C + n_sw x E_fixed + n_line x E_line + n_rsw x (E_ret + (P_cg - P_ret) x T_rr)``,

where ``n_run``, ``n_cg``, ``n_off`` and ``n_ret`` are cycle counts and
``C`` is the run's control cycles per tick. A switch-off with the retention
request high counts in ``n_rsw`` and every other one in ``n_sw``. A
promotion is therefore charged as the block runs it: the R switch-off, the
retained residency, the power-up and the flush or save with the clock as
the pins show it, and then the OFF switch-off with its overhead and flushed
lines. Decision latency, handshakes and aborted entries are charged as they
happen, whereas the oracle gates at the first idle tick with no latency.
The retention terms are added only when they are not zero, so that a run
with R disabled sums exactly the terms of release 1.0.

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

Retention coefficients
----------------------

With R enabled the block also reads ``T_be_ret`` per kind, a core's
``T_x`` and an L2's ``X_FIXED`` and ``X_LINE``. They follow from the energy
model by the formula of the Decision section of the retention
specification,

``T_x(d) = (E_off(d) - E_ret + T_off(d) x (P_cg - P_off) - T_rr x (P_cg - P_ret)) / (P_ret - P_off)``.

OFF's overhead energy ``E_off(d) = E_fixed + 5 x d`` holds the clock-on
excess of the flush, as ``E_LINE`` does, and OFF's flush and restore time
``T_off(d) = d / 120`` has no restore term because ``T_RESTORE`` is 0. The
time terms carry the weights (P_cg - P_off) / (P_ret - P_off), 4 for a core
and 8/3 for an L2, and (P_cg - P_ret) / (P_ret - P_off), 3 for a core and
5/3 for an L2. The formula is exactly the duration at which the cost of
gating at once equals that of R at once in section Idle event cost. For a
core, with ``d`` = 0,

``T_x = (5120 - 384 - 2 x 192) / 64 = 68`` ticks.

For an L2 the value at ``d`` = 0 and the slope are

``X_FIXED = (32768 - 1920 - 4 x 160) / 96 = 314.67`` ticks and

``X_LINE = (5 + 256 / 120) / 96 = 0.0743056`` ticks per line,

which is 4869.69 in Q0.16. Both are floored, so the block's ``T_x`` is never
above the model's and is at most 2.36 ticks below it. ``T_be_ret`` is
``384 / 192 + 2 = 4`` ticks for a core and ``1920 / 160 + 4 = 16`` ticks for
an L2, exactly. The promotion wait uses the same crossing: a domain
retained for ``T_x`` ticks has spent the energy that OFF would have saved
against R, so the promotion shift is 0, ``PW = T_x``, and the promotion
constants of the modes without break-even are the core's ``T_x`` and a
clean L2's ``X_FIXED``. The fallback wait before R is ``T_be_ret`` itself,
with a fallback factor of 1.0 for both kinds. The values are given in the
table below.

==============  ==========  ==========  ===========================================
Field           Core        L2          Derivation
==============  ==========  ==========  ===========================================
RET_TBE         0x0004      0x0010      ``T_be_ret``
RET_TX.CORE     0x0044      -           ``T_x`` of a core, 68 ticks
RET_X.X_FIXED   -           0x013A      ``T_x`` of a clean L2, 314 ticks
RET_X.X_LINE    -           0x1305      ``T_x`` slope, 4869 in Q0.16
PROMO_SHIFT     0           0           ``PW = T_x``
RET_PROMO       0x0044      0x013A      ``T_x`` of a core and of a clean L2
Fallback        0x10        0x10        fallback wait before R is ``T_be_ret``
==============  ==========  ==========  ===========================================

The testbench checks before each run with R enabled that the programmed
``T_be_ret`` equals the model's and that R and clock gating cost the same
there, that the core's ``T_x`` equals the model's, and that for every dirty
count from 0 to 65535 in steps of 257 the block's ``T_x`` lies between the
model's and three ticks below it, that gating at once and R at once cost the
same at the model's ``T_x``, and that it lies above ``T_be`` and above the
core's ``T_x``.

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
the trace's count while the cores write. An L2 in R keeps its count, because
its arrays hold their lines while its retention request is high. The lines actually flushed in a run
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
gates at once only when the prediction reaches the break-even time, the
context's chooser score is positive and its last event did not end below its
break-even. An exact timer event below the break-even stays clock gated, and
every other event waits the fixed delay, decided without waiting for
break-even (sections Table-mode decision and Chooser of the predictor
specification). The table mode does not read the fallback factors. They keep
the values of the earlier designs, and the testbench still checks the rule
that set the L2 factor: the largest Q4.4 value for which the fallback wait
of a clean L2 is no longer than that of a core, 2/16 = 0.125 (0x02).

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

With R enabled, the registers below change, in both modes, and the rest
keep the values above. The fixed delay becomes the core's ``T_be_ret``, by
the rule that set it to the core break-even with R disabled, because the
depth that follows the wait is then R. The default depth is read by the
fixed-delay mode only, and the table mode takes its depths and waits from
the cases of the retention specification's Decision section.

=================  ==============================  ==============================
Register           Table mode                      Fixed-delay mode
=================  ==============================  ==============================
RET_CTRL           EN_CORE and EN_L2 set,          same
                   DEPTH_CORE and DEPTH_L2 0 (R),
                   promotion shifts 0, promotion
                   enabled
POLICY_CTRL        core factor 0x10, L2 factor     same
                   0x10, threshold 2, N = 8
POLICY_DELAY       fixed delay 4 ticks             fixed delay 4 ticks (the core
                                                   ``T_be_ret``)
RET_TBE, RET_TX,   see Retention coefficients      same
RET_X, RET_PROMO
=================  ==============================  ==============================

``TIMEOUT4``, ``RET_VID0``, ``RET_VID1`` and ``RET_LEAK`` keep their reset
values. The retention VID equals the boot VID of every rail, so R does not
move the regulators.

Results
=======

The figures below were obtained with ``make quality`` on the 40,000-tick
prefixes at 120 cycles per tick, with the policy settings above, on the
present predictor (cost-weighted chooser, short-event veto, immediate
decisions). Every run passed its checks (section Checks). Energies are in
eu, and the ratios are to the oracle. The totals below come from a run of
all eight with R disabled (``QUAL_RET=0 make quality``) on the present tree. They are 0.003 to 0.032 % above those of the
release before the code-review fixes (table mode 174,411,494 / 149,365,333 /
202,089,015 / 263,897,273 eu, fixed-delay mode 174,876,358 / 149,365,333 /
202,576,291 / 271,384,545 eu), in both modes, and the bursty runs keep
their switch-off and flush counts. The rise is consistent with the first wake of a cluster
whose PLL is no longer enabled at reset, which now waits for that PLL's
enable and lock, but it was not traced.

========  ===========  ===========  ===========  =======  =======  ===========  ===========
Family    Table        Fixed delay  Oracle       Table    Fixed    Within 10%   Table not
                                                 ratio    ratio                 above fixed
========  ===========  ===========  ===========  =======  =======  ===========  ===========
bimodal   174,467,818  174,932,149  172,021,415  1.0142   1.0169   met          met
bursty    149,370,436  149,370,436  148,873,971  1.0033   1.0033   met          met
uniform   202,151,422  202,637,767  198,704,168  1.0173   1.0198   met          met
timer     263,942,431  271,444,886  261,040,002  1.0111   1.0399   met          met
========  ===========  ===========  ===========  =======  =======  ===========  ===========

Table mode is within 10% of the oracle on every family and uses no more
energy than fixed-delay mode on any family. It uses less on the bimodal (by
0.27%), uniform (0.24%) and timer (2.76%) families and exactly as
much on the bursty family. The two bursty runs match to the unit, with 48
core and 12 L2 switch-offs and 490,974 lines flushed in each, so table mode
acted as fixed-delay mode there. A context gates at once only after its
scored events show a net saving. In the bursty family the quiet phases
follow storms, so the table predicts them short and they are not scored,
and the storm starts that the moving average predicts long are losses, so
no saving builds up. Table mode decides the events it does not gate at once
without waiting for break-even, in the same cycle as fixed-delay mode.

The idle energy, the total less the busy time at running power, is given
below.

========  ===========  ===========  ===========  =======  =======
Family    Table        Fixed delay  Oracle       Table    Fixed
                                                 ratio    ratio
========  ===========  ===========  ===========  =======  =======
bimodal   35,961,642   36,425,973   33,515,239   1.073    1.087
bursty    28,327,068   28,327,068   27,830,603   1.018    1.018
uniform   35,969,190   36,455,535   32,521,936   1.106    1.121
timer     36,577,471   44,079,926   33,675,042   1.086    1.309
========  ===========  ===========  ===========  =======  =======

The split between cores and L2s is listed below (energy in millions of eu,
table / fixed delay / oracle).

========  ==========================  ==========================
Family    Cores                       L2s
========  ==========================  ==========================
bimodal   113.95 / 114.38 / 113.21    60.52 / 60.55 / 58.81
bursty    123.07 / 123.07 / 122.63    26.30 / 26.30 / 26.25
uniform   131.05 / 131.49 / 130.35    71.11 / 71.14 / 68.35
timer     189.80 / 192.41 / 189.60    74.14 / 79.03 / 71.44
========  ==========================  ==========================

Retention disabled on the tree with retention
---------------------------------------------

A replay of the eight prefixes with ``make quality`` on the release 1.0
RTL, before the retention changes of the testbench, repeated the totals of
the table above to the unit. The replay with ``QUAL_RET=0`` on the tree
with the retention RTL and the present testbench was started but had not
finished, so the repetition with the retention RTL in place is not shown.

Retention enabled
-----------------

The figures below were obtained with ``QUAL_RET=1 make quality`` (which
runs ``dv/quality/run_quality.sh build/qual`` with R enabled) on the
40,000-tick prefixes at 120 cycles per tick, with the retention settings
of section Policy settings. Energies are in eu, and the ratios are to the
three-way oracle. Only the bimodal and bursty families had finished. Every
run passed its checks, and the R entries of the block's counters equalled
the R switch-offs of the meter.

========  ===========  ===========  ===========  =======  =======  ===========  ===========
Family    Table        Fixed delay  Oracle       Table    Fixed    Within 10%   Table not
                                                 ratio    ratio                 above fixed
========  ===========  ===========  ===========  =======  =======  ===========  ===========
bimodal   174,511,654  175,671,815  168,102,961  1.0381   1.0450   met          met
bursty    150,779,793  150,779,793  148,217,777  1.0173   1.0173   met          met
uniform   not run      not run      not run
timer     not run      not run      not run
========  ===========  ===========  ===========  =======  =======  ===========  ===========

The oracle with R is 2.28 % below the oracle without it on the bimodal
prefix, but table mode with R spends 43,836 eu (0.03 %) more than table
mode without it. Its cores spend 0.55 million eu more and its L2s 0.51
million eu less. The table-mode run entered R 390 times (212 core and 178
L2 entries) and promoted 148 of them, against 160 core and 127 L2 events
that the oracle retains. A core event that the predictor does not see as
long waits the fixed delay, enters R and is promoted after ``T_x``, which
costs more than release 1.0's fixed delay followed by OFF. A core whose
promotion wait ends while its L2 is in R stays retained at 96 eu per tick,
instead of 32 when off, until its L2 promotes or a wake comes. Neither
effect has been measured apart.

On the bursty prefix the two modes match to the unit, as with R disabled,
and both spend 1,409,357 eu (0.94 %) more than with R disabled, while the
oracle is 0.44 % lower. The runs made 986 core R entries (the oracle
retains 938 core events) and 60 promotions. The increase has not been
traced. With the fixed delay at the core's ``T_be_ret`` of 4 ticks, storm
idles of 4 to 8 ticks, which stayed clock gated with R disabled, now enter
R at a loss, and each long event that the predictor misses pays an R entry
and a promotion after ``T_x`` where release 1.0 switched it off after 20
ticks. A fixed delay of 20 ticks with R enabled was not measured.

The whole traces with R enabled were not replayed. They need the eight runs
of ``QUAL_RET=1 dv/quality/run_quality.sh build/qual-nominal 480 0``, each
of 38 to 144 million control cycles, about two hours of processor time for
the longest and of the order of ten processor hours for all eight.

Whole traces at the nominal rate
--------------------------------

The whole traces are replayed at the nominal 480 control cycles per tick
with the policy settings above, with ``QUAL_MODES=table
dv/quality/run_quality.sh build/qual-nominal 480 0`` and the same command
with ``QUAL_FAMILIES=bursty QUAL_MODES=fixed``. Each whole trace takes
between 38 and 144 million control cycles at that rate, and the longest run
took about two hours of processor time. The measurement window runs from
trace tick 1000 to the end of the trace. Every run passed its checks. The
results are given below, with energies in eu.

========  =============  =============  =============  =======  =======  ==========
Family    Table          Fixed delay    Oracle         Table    Fixed    Table over
                                                       ratio    ratio    fixed
========  =============  =============  =============  =======  =======  ==========
bimodal   1,031,005,873  1,034,881,724  1,019,396,204  1.0114   1.0152   -0.37 %
bursty    454,112,214    454,112,214    453,450,509    1.0015   1.0015   0.00 %
uniform   1,519,771,428  1,527,631,687  1,498,251,304  1.0144   1.0196   -0.51 %
timer     970,857,231    1,012,583,997  961,361,633    1.0099   1.0533   -4.12 %
========  =============  =============  =============  =======  =======  ==========

Both targets hold on every whole trace. Table mode is within 1.5 % of the
oracle, and it spends less than fixed-delay mode on three families and
exactly as much on the bursty one, as on the prefixes.

The table-mode runs of every family and the fixed-delay run of the bursty
family were made on the final tree. The fixed-delay totals of the bimodal,
uniform and timer traces come from the runs of the third design of section
Earlier designs, which was the last whole-trace fixed-delay run of those
families, because each of those runs takes up to two hours of processor
time. Fixed-delay mode does not use the table-mode choice. Its bursty total
on the final tree, 454,112,214 eu, equals that earlier run's to the unit,
and the prefix runs of ``make quality`` on the final tree gave the totals of
section Results to the unit, in both modes and on every family.

Earlier designs
---------------

Five earlier designs of the table-mode choice were measured with ``make
quality`` on the same prefixes and settings. Their table-mode totals are
given below. The fixed-delay totals were the same in every run (section
Results).

=====================================  ===========  ===========  ===========  ===========
Design                                 bimodal      bursty       uniform      timer
=====================================  ===========  ===========  ===========  ===========
Fallback factor 1.0 for cores and L2s  176,095,220  153,304,341  203,885,305  261,208,133
Fallback factor by kind (L2 0.125)     174,469,056  150,086,371  201,991,107  268,233,041
Fixed-delay fallback, 2-bit chooser    174,311,278  149,587,395  201,863,617  263,888,914
Same, with a storm-demotion veto       174,311,278  149,587,395  201,863,617  263,888,914
Immediate decisions, 2-bit chooser     174,432,025  149,365,333  202,052,367  not run
=====================================  ===========  ===========  ===========  ===========

The first two designs fell back to the break-even time times a firmware
factor and had no chooser. A common factor gated the cores on storm idles of
a few ticks and made the L2s wait long, so each kind was given its own
factor. Their bursty totals were 2.64% and 0.48% above fixed delay.

The third design waited the fixed delay whenever it did not gate at once and
kept a 2-bit chooser counter per context, which started trusted and moved by
one step per win or loss (cleared by a loss when ``T_be`` was at least twice
the fixed delay). It missed the bursty target by 0.15% on the prefix and by
0.036% on the whole trace at the nominal rate. Its whole-trace results at
480 cycles per tick are given below, with energies in eu. Every run passed
its checks.

========  =============  =============  =============  =======  =======
Family    Table          Fixed delay    Oracle         Table    Fixed
                                                       ratio    ratio
========  =============  =============  =============  =======  =======
bimodal   1,030,932,615  1,034,881,724  1,019,396,204  1.0113   1.0152
bursty    454,277,934    454,112,214    453,450,509    1.0018   1.0015
uniform   1,518,703,962  1,527,631,687  1,498,251,304  1.0137   1.0196
timer     970,840,871    1,012,583,997  961,361,633    1.0099   1.0533
========  =============  =============  =============  =======  =======

Two causes of its bursty loss were found. Every table-mode event waited for
its break-even result before it was decided, 12 cycles more than a fixed-delay
decision for a core, and the core runs until its decision arrives. Over the
1,934 core events of the bursty prefix that is about 0.14 million eu at 736
eu per tick, by calculation from the cycle counts. The rest came from 19 more
core switch-offs than in fixed-delay mode, on storm starts that the moving
average predicted long while the counter still trusted the table. A veto of
every entry with the storm demotion flag set changed no total, because the
idle monitor demotes a context only in the interval after its storm began.

The fifth design decided at once every event that could not gate at once,
started the 2-bit counter untrusted and added the short-event veto. It met
the bursty target on the prefix, but a review of its specification showed
cases in which wins and losses of different sizes moved the counter alike,
for example runs of long events that restored trust before each storm, and
it was replaced by the cost-weighted score of the present design before its
timer run finished. It was a working version and was not kept.

Checks
------

Each run fails if any of these checks fails:

* the trace opens, names its family and starts at tick 1000;
* the break-even of the programmed coefficients equals the model's
  (section Break-even coefficients), the fixed delay equals the core
  break-even, and the L2 fallback factor follows its rule (section Policy
  settings);
* with R enabled, the retention coefficients meet their checks (section
  Retention coefficients), the fixed delay equals the core's ``T_be_ret``,
  RET_CTRL reads back as written, and the R entries counted by the block in
  RET_COUNT equal the R switch-offs of the meter;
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
  wait cut within 16 cycles of its L2 stopping its clock, or, for an L2 with
  R enabled, a wait that ends within 32 cycles of the last switch-off of a
  core of its cluster, because an L2 starts its retain step only once every
  core is committed and its flush only once no core is busy with R (the end
  of a wait with R is the rise of the retention request);
* the run finishes within its window plus 2000 ticks.

The design's own concurrent assertions are enabled after power-on.

Running
=======

``make quality`` builds ``tb_quality`` once in Verilator into ``build/qual``,
runs the eight replays with R disabled and the eight with R enabled at 120
cycles per tick on the 40,000-tick prefixes, prints every ``MEASURE quality
<family> <mode> <energy>`` line, ``MEASURE quality_ret`` for R enabled
(with ``oracle`` as the mode for the oracle), and one table for each
setting, and fails if a run cannot build, run or report, or if any of its
checks fails. A missed target is printed as MISSED and does not fail the
target. The eight runs with R disabled took between 3.5 and 7.5 minutes on an 8-core
build machine shared with other jobs. The same script takes the control
cycles per tick and the prefix as optional arguments, so
``dv/quality/run_quality.sh build/qual-nominal 480 0`` replays the whole
traces at the nominal 480 cycles per tick. ``QUAL_FAMILIES``,
``QUAL_MODES`` and ``QUAL_RET`` (0 for R disabled, 1 for R enabled, both by
default) limit the families, modes and settings, and ``QUAL_JOBS`` the
number of runs in parallel (every processor by default). The summary table needs both
modes of a family and reports it as not measured otherwise.

A single run is started with the plusargs ``+TRACE``, ``+FAMILY``, ``+MODE``
(table or fixed), ``+CUT`` (prefix in ticks, 0 for the whole trace),
``+CLK_PER_TICK``, ``+RET`` (1 enables R with the settings of section
Policy settings), ``+FALLBACK`` and ``+FALLBACK_L2`` (the core and L2
factors, Q4.4 in decimal, read by the moving-average mode only), and
``+EVENT_LOG=1``
prints the clock stop, wait end and switch-off of every idle event. The
harness runs in Verilator only.
