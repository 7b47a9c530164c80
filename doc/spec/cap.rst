Power capping (not in this release)
===================================

``pnc_cap`` is not part of this release. Its registers are implemented as
plain storage, its status registers read 0, ``o_thermal_trip`` and
``o_cluster_throttle`` are held low, and every PLL ceiling is held at the
largest frequency word. The rules below are fixed
ahead of their design, because other units already depend on them.

Capping loop
------------

One PI step runs per window on package power against the firmware limit,
with anti-windup. Integration stops while the error is inside the firmware
band, which is narrower than 3 %. The output is a ceiling fraction that the
shared datapath scales by each capped PLL's top frequency word, and a
minimum step keeps the PLLs from relocking for smaller changes.

The loop holds its integrator and ceiling only for the window that follows
its own last ceiling change, and only when that change made a capped PLL
relock or its rail move. A relock or rail move with any other cause, such as
an idle P-state vote of a cluster that power gates and wakes every window,
never holds the loop, so the loop keeps converging under such traffic.

Thermal limits and current throttle
-----------------------------------

Each rail's temperature is the highest reading of its mapped sensors. The
rail's ceiling steps down one P-state per thermal interval while the
temperature is at or above the hot threshold, and back up once it is below
the hot threshold minus the hysteresis. A reading at or above the critical
threshold sets the sticky trip output, forces every ceiling to the lowest
P-state and raises an interrupt. Package entry goes on after a trip.

The current throttle sums the weighted activity of each cluster's cores
every cycle and keeps an 8-cycle sliding sum, compared against 8 times the
cluster's limit. The throttle output asserts within 11 cycles of a sustained
step above the limit and releases below the limit minus the hysteresis.
