=====================================
Panacade-PMU Layout Results
=====================================

.. sectnum::

Panacade-PMU is laid out in ASAP7 with the stock OpenROAD flow, driven by one
flow configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``).
The whole block holds more than 100,000 cells after synthesis, and a routed
ASAP7 block of about 60,000 cells already needs 18 GB, so the block cannot be
routed in the memory of one build machine. It is therefore synthesized and
placed whole, and routed unit by unit: every module instantiated in
``pnc_top`` is laid out alone with its submodules, from the same
configuration and the same SDC.

Constraints
===========

Clocks
------

The block has two clocks, given below. The reference clock exists only in
``pnc_top`` and in ``pnc_rst_clk``, which holds the always-on part, so the SDC
creates it only where its port is found.

==========  ============  ==========  ==========================================
Clock       Port          Period      Domain
==========  ============  ==========  ==========================================
clk         i_clk         2083 ps     Control logic, 480 MHz
ref_clk     i_ref_clk     41667 ps    Always-on time base and package sleep, 24 MHz
==========  ============  ==========  ==========================================

The two clocks are asynchronous. Every path between them is timed against a
data-path bound (``set_max_delay -ignore_clock_latency``) in place of a clock
relationship, and hold is not checked between them (``set_false_path
-hold``). These are the only timing exceptions. The bounds are given below.

=============  ============================================  ========  ==============================================
Crossing       Paths                                         Bound     Reason
=============  ============================================  ========  ==============================================
To reference   Package sleep request, restart acknowledge,   2083 ps   The wake sources and the cancel share one
               control reset and the OR of the cancel and              synchronizer through an OR, which can glitch
               the wake sources, into the synchronizers of             low for as long as the skew between two of its
               ``pnc_aon``                                             inputs. The design absorbs that as one
                                                                       reference cycle of delay at most
Deadline       ``i_pkg_deadline`` and                        41667 ps  The deadline is launched with the request and
               ``i_pkg_deadline_valid`` into the package               first read two reference edges after the
               sleep state, clock request, acknowledge and             request synchronizer takes the request. The
               slept flops, with no synchronizer                       bound keeps one reference period in hand
To control     Gray time base, restart flag, package         1041 ps   After an always-on reset the restart flag
               acknowledge and slept flag, and the control             must be taken no more than one control cycle
               reset release, into their synchronizers                 after the first torn Gray bit. Half a control
                                                                       period is left to clock skew
=============  ============================================  ========  ==============================================

The deadline bound takes precedence over the control-to-reference bound
because it names its start points. In the whole block these are the flops
that drive the ``pkg_deadline`` and ``pkg_deadline_valid`` nets of
``pnc_top`` (``best_r`` and ``best_valid_r`` of ``pnc_pkg_seq``). In the
``pnc_rst_clk`` run they are input ports, and the input delay counts against
the bound. The SDC stops with an error unless it finds all 33.

Hold is not checked between the clocks because their phase is unknown and
every receiving flop takes an early arrival safely. A synchronizer stage does
so by design, and a package sleep flop because the deadline is held from the
request until the acknowledge. Note that a clock group or a setup false path
between the clocks would override these bounds.

``syn/crossing.tcl`` reports every endpoint between the clocks with its worst
path, in the timing of ``make synth`` and of each routed corner. It counts
the endpoints, those timed against a bound, and the worst slack.

Port delays
-----------

Every port of the block, and of each unit, faces logic on the same clock
tree. The SDC therefore takes each port delay from the clock pin of one of
the block's own flops (``-reference_pin``). Once clocks are propagated that
pin carries the tree's insertion delay, so a neighbour flop launches and
captures with the same insertion as the flops inside. Before clock-tree
synthesis the pin sees the ideal edge, like the port. The delays are listed
below. Ports of the reference clock domain (``i_ref_rst_n``, ``i_clk_ready``
and ``o_clk_req``) take the same rule against ``ref_clk``.

============  ========  ================================================
Delay         Value     Models
============  ========  ================================================
Input, max    20 %      Logic outside the block, 417 ps at 480 MHz
Input, min    30 ps     Clock-to-output of the fastest ASAP7 flop (32 ps)
Output, max   20 %      Logic outside the block, 417 ps at 480 MHz
Output, min   -15 ps    Hold time of the neighbour flop (about 11 ps)
============  ========  ================================================

Without the reference pin the ports would be timed against an ideal clock
while the flops inside see their insertion delay, and hold repair would then
add a delay chain to every input.

Note that the skew between the reference flop and the flop at the far end of
a port path is not budgeted separately. It is of the order of the clock-tree
skew inside a unit.

Flow settings
-------------

The core utilization is 45 % and the placement density 0.55. The settings
of ``syn/config.mk`` that differ from these or from the flow's defaults for
a reason of their own are listed below.

=====================  ==========  ==================================================
Setting                Value       Reason
=====================  ==========  ==================================================
MACRO_PLACE_HALO       2 um        Units. The whole block takes 3 um, because at 2 um
                                   the placer left two of its twelve macros 4.4 um
                                   apart, a 0.4 um channel that the power grid could
                                   not repair
HOLD_SLACK_MARGIN      20 ps       Detailed routing moved the register-file data pins
                                   of the idle monitor by up to 8 ps after hold repair
                                   had left them just passing at the fast corner.
                                   ``pnc_regs`` takes 40 ps, because its event-log
                                   register file ended 3.4 ps short at the fast
                                   corner after detailed routing with 20 ps
CORE_UTILIZATION       32 %        ``pnc_regs`` only. Its boundary pins, which carry
                                   the whole configuration and every event source,
                                   do not fit the perimeter of a die above about
                                   34 % at the flow's pin pitch
CORE_UTILIZATION       25 %        ``pnc_dep`` only. Its 1,235 boundary pins need a
                                   perimeter of about 125 um, which a die above
                                   about 27 % does not have
=====================  ==========  ==================================================

Routed units
============

Each unit is routed by ``make pnr UNIT=<unit>``, and ``make pnr`` routes every
unit in turn. A run is timed with propagated clocks and the parasitics
extracted from its routed layout, at the slow (WC) and fast (BC) corners. It
passes only if every net is routed, the router reports no DRC violation and
no setup or hold slack is negative at either corner. The sequencer is built
for the cluster 0 L2 domain (``DOM`` = 16), the kind with the most logic.
The results are given below. Cells and area (in um^2) leave out fillers and
tap cells. Slacks are in ps and the route memory is the peak resident size of
the detailed route step.

================  =======  ======  =======  =========  ========  =========  ========  ====  =========  ==========
Unit              Cells    Macros  Area     Setup WC   Hold WC   Setup BC   Hold BC   DRC   Route MB   Result
================  =======  ======  =======  =========  ========  =========  ========  ====  =========  ==========
pnc_rst_clk       5,364    0       734      524.4      23.9      935.2      25.8      0     2,524      pass
pnc_regs          29,270   3       4637     241.9      52.4      895.8      25.5      0     11,833     pass
pnc_idle_mon      11,442   2       2108     517.4      42.9      1176.6     16.7      0     4,768      pass
pnc_predict       14,833   4       2593     284.9      65.1      1024.1     22.0      0     5,719      pass
pnc_breakeven     9,006    0       1230     660.1      45.0      986.3      34.0      0     3,682      pass
pnc_flush_if      535      0       65       902.2      57.2      1200.5     42.7      0     1,372      pass
pnc_domain_seq    1,373    0       158      409.5      52.9      877.1      44.0      0     1,744      pass
pnc_dep           2,630    0       266      77.6       32.7      905.4      24.2      0     2,119      pass
pnc_dvfs          13,862   0       1574     396.6      38.0      1079.6     32.3      0     4,596      pass
pnc_sensor        5,154    0       672      875.3      81.5      1305.5     43.6      0     2,816      pass
pnc_power_est     12,549   3       2282     866.9      52.1      1073.5     13.1      0     5,026      pass
pnc_cap           11,622   0       1486     445.2      50.5      1046.3     37.3      0     4,232      pass
pnc_pkg_seq       3,318    0       334      758.0      68.7      1187.8     41.9      0     2,229      pass
================  =======  ======  =======  =========  ========  =========  ========  ====  =========  ==========

The table is printed by ``syn/pnr_table.py`` from the summaries that
``make pnr`` writes. Every unit was routed on the RTL of this tree.
``pnc_idle_mon`` and ``pnc_breakeven`` were routed again after their last
change, and the RTL of the other units is the same as in their runs. The runs
of ``pnc_flush_if``, ``pnc_pkg_seq``, ``pnc_sensor`` and ``pnc_predict``
were made before the clock crossings got their bounds, with the clock group
in their place. Those units have no reference clock, so no line of the SDC
that changed applies to them. The run of ``pnc_rst_clk`` was made before the
last change to the SDC, which only alters how the deadline start points are
found in the whole block, and the SDC that the flow writes for that unit is
the same with both versions.

Whole block
===========

Synthesis
---------

``make synth`` synthesizes the whole block flat. Its figures are given below.

==========================  ================================================
Figure                      Value
==========================  ================================================
Cells                       129,783, of which 15,918 flops and 12 RAM macros
Area                        19,158 um^2, of which 5,802 um^2 in flops
==========================  ================================================

The synthesized netlist, timed before any repair with ideal clocks, shows a
worst setup slack of -777.8 ps at the slow corner and a worst hold slack of
-2.7 ps at the fast corner. Every clock crossing meets its bound at both corners. Placement repairs such paths, and the placed figures below are the
ones that count. The cells of each unit, from ``make synth-hier`` on this
tree, are given below. That run keeps every module boundary, which stops
some optimization across them. The report prints areas above 1,000 um^2 to
three digits, and the rows that sum several modules (``pnc_domain_seq`` and
``pnc_power_est``) add those figures.

=====================  ========  ===========
Unit                   Cells     Area (um^2)
=====================  ========  ===========
pnc_rst_clk            4,053     631
pnc_regs               26,568    4,320
pnc_idle_mon           11,185    2,010
pnc_predict            15,734    2,620
pnc_breakeven          9,020     1,210
pnc_domain_seq (27)    30,500    3,625
pnc_dep                1,836     211
pnc_dvfs               12,307    1,435
pnc_sensor             4,785     624
pnc_power_est          11,980    2,161
pnc_cap                12,519    1,570
pnc_pkg_seq            2,517     271
Top level              2,356     305
Whole block            145,360   21,000
=====================  ========  ===========

The flow dissolves the smallest module boundaries, so the four flush
interfaces, the local logic of ``pnc_dep`` and ``pnc_regs`` and the glue of
``pnc_power_est`` are counted in the top level. The ``pnc_dep`` row holds its
rush arbiter alone, the ``pnc_regs`` row its configuration, read, event log
and leakage table parts, and the ``pnc_power_est`` row its counter and
energy parts.

Placement
---------

``make place PLACE_STEP=cts`` places the whole block with the flow's repair
steps and goes on to clock-tree synthesis, which fits easily in memory (the
peak was 1.9 GB). Its figures on this tree are given below, with slacks in
ps. The placed block is timed at the slow corner with ideal
clocks and the clock tree at both corners with propagated clocks, both with
parasitics estimated from placement.

===================  ===========================  ==========  ========
Figure               Value                        Corner      Stage
===================  ===========================  ==========  ========
Setup slack          +149.5                       WC          Placed
Hold slack           +39.3                        WC          Placed
Cells                128,886 and 12 macros        none        CTS
Area                 19,714 um^2 (46 % of core)   none        CTS
Hold buffers added   648                          none        CTS
Setup slack          +142.5                       WC          CTS
Hold slack           +24.7                        WC          CTS
Setup slack          +913.2                       BC          CTS
Hold slack           +20.0                        BC          CTS
===================  ===========================  ==========  ========

The cell count leaves out the 2,632 tap cells and 1,530 end caps, and the
area includes them. No slack is negative, and no routed figure exists for
the whole block. With
the ports timed against an ideal clock instead of a reference flop, the same
step had added 17,599 hold buffers on the input paths.

Gate-level simulation
=====================

``make gls`` simulates the netlist of ``make synth`` in Icarus with the
platform's typical-corner cell models and the project's RAM macro models.
It runs two tests, listed below.

=================  ==============================================================
Test               Checks
=================  ==============================================================
``tb_gls_reset``   Every flop and RAM word starts at X. With the inputs held
                   known, every control output is 0 or 1 at each control clock
                   edge from 32 cycles into the reset until 2000 cycles after it
``core_e2e``       The top-level test of one core gating and waking, through the
                   bench's models and reference model, on the netlist
=================  ==============================================================

The outputs checked by ``tb_gls_reset`` are the domain clock enables,
isolation, resets, switch segment enables, save and restore requests, the
core quiesce requests, the L2 flush requests and aborts, the rail requests
and VIDs, the PLL enables, updates and frequency words, the interrupt, the
APB ready and error, the thermal trip, the cluster throttles and the clock
request. APB read data is left out because it is only defined with
``o_pready`` on a read.

Both tests pass on the netlist of this tree. ``tb_gls_reset`` makes 40,640
output checks with no X or Z, and ``core_e2e`` passes its 83 checks. The two
runs took about 1.5 minutes of Icarus together.

The top-level bench reads a few signals inside the design in some of its
tests. The netlist build (``GLS`` defined) leaves those tests out, together
with the step trace, and keeps every pin check and checker.
