Overview
========

Block structure
---------------

The block is built from the units in the table below. All of them run on the
control clock except the always-on part of ``pnc_rst_clk``.

============== ==============================================================
Unit           Function
============== ==============================================================
pnc_regs       APB4 slave, register map, event log and interrupts
pnc_rst_clk    Resets, time base, wake timers, synchronizers, always-on part
pnc_idle_mon   Idle entry and exit of 20 contexts, durations, bins, storms
pnc_predict    Policy modes, pattern tables, timer override, decisions
pnc_breakeven  Shared multiply-add datapath and break-even computation
pnc_flush_if   Dirty count decode and flush handshake of one L2
pnc_domain_seq Entry, abort and exit steps of one domain
pnc_dep        Domain tree rules, wake propagation and rush arbiter
pnc_pkg_seq    Package sleep sequence and package event source
pnc_dvfs       P-state selection and ordered rail and PLL steps
pnc_power_est  Activity-based power and energy estimation
pnc_cap        Power capping, thermal limits and current throttle
============== ==============================================================

``pnc_power_est`` and ``pnc_cap`` are not part of this release. Their
outputs are held at their off values, every PLL ceiling is held at the largest
frequency word, and their registers are implemented as plain storage.

Domains
-------

The domain table is a constant of ``pnc_pkg``. The parent column gives the
tree that ``pnc_dep`` enforces. A parent powers down only after all of its
children are off and powers up before any of them.

======= =============== ======= =========== ====== ============ ========
Id      Domain          Kind    Parent      Rail   PLL          Segments
======= =============== ======= =========== ====== ============ ========
0-15    Core 0-15       core    L2 of its   CL0-3  Cluster 0-3  2
                                cluster
16-19   L2 0-3          L2      LLC         CL0-3  Cluster 0-3  4
20      LLC             uncore  fabric      SOC    Uncore       4
21      Fabric          uncore  none        SOC    Uncore       4
22      GPU common      device  fabric      GFX    GPU          2
23-24   GPU slice 0-1   device  GPU common  GFX    GPU          4
25      NPU             device  fabric      SOC    NPU          4
26      I/O             device  fabric      SOC    fixed        2
======= =============== ======= =========== ====== ============ ========

Core ``n`` belongs to cluster ``n / 4``. The domains powered by the boot
sequence after a control reset are the fabric, the LLC, L2 0, core 0 and the
I/O domain.

Idle contexts
-------------

The idle decision path keeps 20 contexts. Contexts 0 to 15 are the cores and
contexts 16 to 19 are the clusters, whose decisions drive L2 0 to 3. A
decision is a pre-flush wait in ticks of the time base.

Time base
---------

One tick is 1 us, counted on the reference clock as 24 reference cycles. All
durations, waits, deadlines and break-even times are in ticks.
