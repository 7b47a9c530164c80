# Panacade-PMU

Panacade-PMU is the power management subsystem of a 16-core client SoC. It
controls 27 power domains on six voltage rails and seven PLLs: per-core and
per-cluster power gating decided by an idle-duration predictor and a
break-even time that follows the L2's live dirty-line count, package-level
domain sequencing with a rush-current budget, and per-rail voltage and
frequency scaling. It runs on a 480 MHz control clock, with a small
always-on part on the 24 MHz reference clock for the microsecond time base
and the package wake.

## Block diagram

```
              APB4 ──► pnc_regs ──► irq, event log
                          │ policy, coefficients, tables, limits
 cores ──► pnc_idle_mon ──► pnc_predict ──► pnc_breakeven (shared multiply-add datapath)
   ▲           ▲                  │ decision        ▲               ▲
   │           │                  ▼                 │               │
   │     pnc_rst_clk ◄────► pnc_domain_seq x27   pnc_power_est ◄─ pnc_sensor ◄─ sensors
   │     (time base,              │    ▲            │ package power │
   │      timers, sync,           │    │            ▼               ▼
   │      resets, clk en,         │    └──► pnc_dep ◄──► pnc_pkg_seq  pnc_cap ─► trip, throttle
   │      always-on wake) ◄───────┼─────────────────────┘ (package     │ ceilings
   │                              ▼                        sleep)      ▼
   │                    domains, L2s (pnc_flush_if)        pnc_dvfs ──► rails (VID), PLLs
   └──────────────────────────────────────────────────────────────
```

## Features

- Idle monitor for 16 core and 4 cluster contexts: timestamps in 1 us
  ticks, eight duration bins with firmware edges, a three-bin history, duration
  rings of 8, 16 or 32 events with running sums, storm counters and event
  tags that drop stale decisions.
- Predictor with six run-time modes per cluster (never, always, fixed delay,
  storm demotion, moving average, pattern table), a 512-entry pattern table
  per cluster with confidence counters, and the armed wake timer taken as the
  exact duration, with the cluster rule over its four cores.
- Break-even per idle event in one pipelined fixed-point multiply-add
  datapath (two multiply stages, add, saturate), from the L2's live dirty
  count, with shadow coefficient sets and a commit that never splits a
  decision. Estimation and capping are two further clients, granted only in
  slots that break-even work leaves free.
- Per-domain sequencer: quiesce, clock gate, pre-flush wait, flush, save,
  isolate, domain reset and switch-off, with a defined commit cycle, abort
  from every step, timeouts on every handshake and firmware retry.
- Domain tree: parents down after all children, wake propagation to every
  ancestor in the same cycle, L2 hold until its cores are clock gated,
  cluster promotion, and a die-wide rush-current arbiter with one grant per
  cycle against a firmware budget.
- DVFS: eight P-states per PLL, rail VID as the highest need of its running
  domains, voltage up before frequency and frequency down before voltage, an
  idle P-state vote only when every domain of the PLL is past its pre-flush
  wait, and the LLC clock following the fastest cluster.
- Package sleep once every domain is off and firmware permits it: PLLs off,
  then rails to their sleep VIDs, APB held off, the earliest armed deadline
  found wrap-safe, and the control clock handed to the always-on part, which
  wakes the package on any wake source, the deadline, an APB select or a
  control reset. Entries and residency are counted for firmware.
- Resets, a wrap-safe 32-bit time base crossed in Gray code, 16 wake timers,
  the synchronizer bank, and an always-on part that captures a control reset
  and refuses a package-sleep handoff while a wake or APB transfer is pending.
- Power estimation over windows of 16 us to 4 ms: per-domain activity
  counters drained round robin into a two-bank register file that flips by
  window, weights and a leakage table by kind, VID and temperature bucket
  applied on the shared datapath, 64-bit running energy per domain and for
  the package, and the package power of the last window. A sensor front end
  gives each rail the highest usable reading of its sensors and flags stale
  sensors.
- Capping: a PI loop per estimation window on package power (proportional
  term on the power, integral on the error, anti-windup, a band narrower
  than 3 %), ceilings scaled on the shared datapath with a minimum step and
  a hold only after the loop's own relocks; thermal ceilings per rail with
  hysteresis and a sticky critical trip; and a per-cluster current throttle
  on an 8-cycle sliding sum that asserts within 11 cycles.
- APB4 register file with the full register map, an event log of 32 entries
  and a level interrupt. The register header is `sw/pnc_regs.h`.

The datasheets are `doc/interface.rst` (ports and registers),
`doc/specification.rst` (behaviour of every unit), `doc/design_review.rst`
(review findings and their tests) and `doc/quality.rst` (decision-quality
energy model and results).

## Building and testing

The test command is `make lint test elab mutants`, which `.ci/run` also runs,
one target at a time with its wall time. It needs Verilator 5.052, Icarus
Verilog 13, Yosys with `read_slang`, slang, Verible and Python 3 with NumPy.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/pnc.f`, Verible format check |
| `make test` | Every unit testbench in `dv/unit` and every top-level test in `dv/top/tests.list`, each in Icarus and Verilator |
| `make elab` | Yosys `read_slang` of the whole design; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | The one-line faults of `dv/mutants/table.tsv`, each applied to a copy of `rtl/` and run against its unit test in Icarus, then in Verilator if Icarus did not kill it |
| `make quality` | Idle-trace replay through the whole block in Verilator, against the model's energy oracle |
| `make soak` | More seeds of the random top-level regression in Verilator (outside CI) |
| `make coverage` | Every unit testbench and top-level test once in Verilator with line coverage, merged, with RTL lines and branches per file in `build/coverage/summary.txt` (outside CI) |
| `make synth` | OpenROAD flow synthesis on ASAP7 and timing of the netlist at both corners |
| `make place` | Synthesis and placement with the flow's repair steps, then slow-corner timing with placement parasitics |
| `make pnr` | The whole flow to a routed block, then setup and hold timing at both corners with the extracted parasitics, unrouted nets and router DRC count |

Tests named in `dv/known_failures.txt` still run in `make test`. Their
failure is reported and does not fail the suite.

`make test` starts the Verilator build of the top-level testbench first,
because it is the longest job, and runs the unit tests and the Icarus
top-level tests beside it at a lower priority. The Verilator top-level tests
follow the build, those with more rounds in Verilator first. Verilator compiles the model's C++
at `-O1` and its run-once code at `-O0`. Each job's wall and CPU seconds are
written to `build/test/times.txt`.

`make mutants` runs each row's test first in Icarus and, only when Icarus
does not kill the mutant, in Verilator. A failing check, assertion or cycle
watchdog in either simulator is a kill. A build error or a wall-clock
time-out is never a kill, and in Verilator it fails the run.

## Measured results

Each figure names the target that measured it. Figures from `make test` are
the Verilator runs of the named tests.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cell area, full configuration (RAMs as ASAP7 fakeram macros) | at most 40,000 um^2 | 15,894 um^2 | `make synth` |
| Worst slack at 480 MHz, slow corner, placed, ideal clocks: setup / hold | not negative | +33 / +34 ps (see known issues) | `make place` |
| Worst slack at 480 MHz after clock-tree synthesis, propagated clocks, placement parasitics: slow corner setup / hold, fast corner setup / hold | not negative | -150 / +47 ps, +897 / -0.9 ps (see known issues) | `make pnr`, stopped after clock-tree synthesis (`STA_STAGE=4_cts`) |
| Block after clock-tree synthesis: standard cells and macros, cell count | none | 17,457 um^2 at 49 % utilization, 116,385 cells and 12 macros | `make pnr`, stopped after clock-tree synthesis |
| Wake from clock gate to clock enable, L2 running and L2 clock gated | at most 6 cycles | 3 and 3 cycles | `make test` (`lat_clkgate`) |
| Wake from clock gate to clock enable with the idle P-state enabled | at most 6 cycles | 3 cycles, no relock | `make test` (`dvfs_dr1`) |
| Controller overhead of a power-gated core exit beyond model delays, L2 running / L2 off / L2 and LLC off / L2, LLC and fabric off, rails at the top VID | at most 40 cycles | 14 / 22 / 30 / 38 cycles | `make test` (`lat_exit`) |
| Controller overhead of a power-gated core exit, rail at its floor and idle P-state active | at most 40 cycles | 16 cycles (39 elapsed, 23 in the models) | `make test` (`lat_exit_floor`) |
| Last gating decision with all 16 cores idle in one cycle, core / L2 | at most 96 cycles | 71 / 63 cycles | `make test` (`lat_decision`) |
| The same with the power estimate at its shortest window and every domain active | at most 96 cycles | 71 cycles | `make test` (`lat_decision_est`) |
| Decision quality, table mode energy over the oracle's: bimodal / bursty / uniform / timer (40,000-tick prefixes, 120 cycles per tick) | within 10 % on every family | +1.3 / +0.5 / +1.6 / +1.1 % | `make quality` |
| Decision quality, fixed-delay mode energy over the oracle's: bimodal / bursty / uniform / timer (same runs) | none | +1.7 / +0.3 / +2.0 / +4.0 % | `make quality` |
| Decision quality, table mode energy over fixed-delay mode's: bimodal / bursty / uniform / timer (same runs) | no worse on any family | -0.3 / +0.15 / -0.4 / -2.8 %, missed on bursty | `make quality` |
| Decision quality on whole traces at 480 cycles per tick, table mode energy over the oracle's: bursty / timer | within 10 % on every family | +0.18 / +0.99 % (bimodal and uniform not finished) | `dv/quality/run_quality.sh build/qual-nominal 480 0` |
| Decision quality on whole traces at 480 cycles per tick, table mode energy over fixed-delay mode's: bursty / timer | no worse on any family | +0.036 / -4.1 %, missed on bursty | `dv/quality/run_quality.sh build/qual-nominal 480 0` |
| RTL coverage without the lines of `dv/coverage_exclude.txt`: lines / branches | at least 90 % / 90 % | partial, 99.7 / 99.4 % of the 1447 lines and 794 branches of the 27 files that 13 unit testbenches reach, `pnc_sensor` and `pnc_top` not measured | `make coverage` (its builds and runs of 13 unit testbenches, see below) |
| Capping step: windows until package power stays within 3 % of the limit, four steps | within 20 windows | 8 / 8 / 8 / 8 windows | `make test` (`cap_step`) |
| Capping step: overshoot, four steps / from the reset limit | at most 5 % | 0.26 / 0.68 / 0.33 / 0.00 % and 0.26 % | `make test` (`cap_step`, `cap_step_reset_limit`) |
| Current throttle from a sustained activity step at the pins | within 16 cycles | 11 cycles (release 11) | `make test` (`throttle_lat`) |
| Package exit overhead beyond model delays, per wake source: interrupt / device / external / timer / APB / control reset | none | 39 / 32 / 39 / 48 / 13 / 53 cycles | `make test` (`pkg_wake_*`) |
| Random top-level regression in Verilator, seeds 100 to 159 of 60 rounds | none | 55 of 60 seeds passed | `make soak SOAK_SEEDS=60` |

The capping figures use windows of 256 ticks with the testbench's regulator
slew and PLL lock times, and the package exit overhead is taken as twice the
elapsed time at one model delay less the time at twice that delay.

The suite runs 17 unit testbenches and 57 top-level tests in both
simulators. `make test` on the tree before the two soak seeds were added
passed all 144 runs; the two soak seeds are known failures in Verilator. `make mutants` runs 58 one-line faults: 49 are killed, 8 survivors are proved
equivalent and 1 is waived. `scripts/mutant_equiv.sh` proves M02, M18, M33,
M34, M37, M38, M40 and M43 equivalent in eqy, with the command line given in
each row, and fails on the killed rows M20 and M32. M04 is waived with the
argument written in its row.

Coverage per RTL file is given in the table below, from the `make coverage`
builds and runs of the unit testbenches `breakeven`, `cap`, `cap_live`, `dep`,
`domain_seq`, `dvfs`, `flush_if`, `idle_mon`, `pkg_seq`, `power_est`,
`predict`, `regs` and `rst_clk`. Lines are those of Verilator's line points,
that is statements in procedural blocks (a continuous assignment has none),
and branches are its if, else, case and `?:` arms. A line or branch counts
once over every instance of its module, and only passing runs are merged. The
target leaves out the lines of `dv/coverage_exclude.txt`, each with its reason
there: branches whose body is a function return, which Verilator 5.052 never
counts, functions that only set localparams, and two unreachable default arms.
The test plan's cover points are not collected.

| File | Lines hit | Branches hit |
|---|---|---|
| `pnc_sync.sv` | 1 / 1 (100.0 %) | 2 / 2 (100.0 %) |
| `pnc_rst_sync.sv` | 1 / 1 (100.0 %) | 2 / 2 (100.0 %) |
| `pnc_ram_sp.sv` | 1 / 1 (100.0 %) | 4 / 4 (100.0 %) |
| `pnc_rf_1r1w.sv` | 1 / 1 (100.0 %) | 4 / 4 (100.0 %) |
| `pnc_aon.sv` | 41 / 43 (95.3 %) | 28 / 28 (100.0 %) |
| `pnc_timers.sv` | 4 / 4 (100.0 %) | 8 / 8 (100.0 %) |
| `pnc_rst_clk.sv` | 15 / 15 (100.0 %) | 12 / 12 (100.0 %) |
| `pnc_regs_log.sv` | 13 / 13 (100.0 %) | 16 / 16 (100.0 %) |
| `pnc_regs.sv` | 394 / 394 (100.0 %) | 42 / 42 (100.0 %) |
| `pnc_idle_mon.sv` | 66 / 66 (100.0 %) | 83 / 84 (98.8 %) |
| `pnc_pattern_table.sv` | 26 / 26 (100.0 %) | 26 / 26 (100.0 %) |
| `pnc_predict.sv` | 94 / 94 (100.0 %) | 50 / 50 (100.0 %) |
| `pnc_datapath.sv` | 14 / 14 (100.0 %) | 32 / 32 (100.0 %) |
| `pnc_breakeven.sv` | 88 / 88 (100.0 %) | 36 / 36 (100.0 %) |
| `pnc_flush_if.sv` | 27 / 27 (100.0 %) | 18 / 18 (100.0 %) |
| `pnc_domain_seq.sv` | 165 / 167 (98.8 %) | 61 / 62 (98.4 %) |
| `pnc_rush_arb.sv` | 50 / 50 (100.0 %) | 16 / 16 (100.0 %) |
| `pnc_dep.sv` | 6 / 6 (100.0 %) | 2 / 2 (100.0 %) |
| `pnc_dvfs_rail.sv` | 79 / 79 (100.0 %) | 44 / 44 (100.0 %) |
| `pnc_dvfs.sv` | 63 / 63 (100.0 %) | 46 / 46 (100.0 %) |
| `pnc_est_count.sv` | 57 / 57 (100.0 %) | 42 / 44 (95.5 %) |
| `pnc_est_energy.sv` | 76 / 76 (100.0 %) | 63 / 64 (98.4 %) |
| `pnc_cap_pi.sv` | 64 / 64 (100.0 %) | 80 / 80 (100.0 %) |
| `pnc_cap_therm.sv` | 16 / 16 (100.0 %) | 12 / 12 (100.0 %) |
| `pnc_cap_throttle.sv` | 17 / 17 (100.0 %) | 12 / 12 (100.0 %) |
| `pnc_cap.sv` | 24 / 24 (100.0 %) | 14 / 14 (100.0 %) |
| `pnc_pkg_seq.sv` | 40 / 40 (100.0 %) | 34 / 34 (100.0 %) |
| total of these files | 1443 / 1447 (99.7 %) | 789 / 794 (99.4 %) |

## Known issues

- Decision quality misses "no worse than fixed-delay mode" on the bursty
  family after two redesigns of table mode (the fixed-delay fallback with a
  per-context chooser, kept, and a storm-demotion veto, which changed no
  figure and was reverted): by 0.15 % on the 40,000-tick prefix at 120
  cycles per tick and by 0.036 % on the whole trace at the nominal 480
  cycles per tick. The loss is on core events gated at once at the start of
  a storm, before demotion takes effect. Of the whole traces at the nominal
  rate only bursty and timer were replayed to the end; the bimodal and
  uniform runs were stopped unfinished. The energy model, both attempts and
  the runs are in `doc/quality.rst`.
- No port presets NOW, so `pkg_timer_wrap` reaches the wrap of the time
  base through a testbench force on the always-on Gray count, with the
  one-step assertions of the time base off while the jump crosses.
- Mutant M04 (a reset value of the idle monitor masked after reset)
  survives and is the one waived row. Its row gives the argument for
  equivalence, but no tool proves it. In eqy, `scripts/mutant_equiv.sh`
  fails on its epoch counts, which do differ until each context enters.
- The placed slack comes from `make place` on the tree before the last
  fixes of the capping loop, the DVFS sleep order and table mode. `make
  synth` on the final tree gives the area in the table (15,613 um^2 before
  those fixes). Placement was not rerun on the final tree. Before placement
  the slow corner shows -718 ps of setup slack on unbuffered high-fanout
  nets, which the flow's repair steps buffer.
- The top-level random regression checks every core and L2 decision in
  every policy mode, but it does not follow the moving averages, bin
  histories, pattern tables and choosers of the idle monitor and predictor,
  nor the storm flags of the cluster contexts. Where a decision depends on
  them (moving-average and table mode without an armed timer, storm mode of
  an L2), the wait is checked against the waits the mode can give: 0 or the
  fallback wait, 0 or the fixed delay, 0 or infinite. Timer events in
  moving-average and table mode, storm demotion of the cores and the other
  modes are checked against one outcome, or against the outcomes of both
  values where a policy, storm or coefficient write lands in the decision's
  window. The per-wake bound allows 6 controller cycles for each regulator
  or PLL handshake that a wake waits on, a figure the specification does
  not give.
- `make soak SOAK_SEEDS=60` passes 55 of 60 seeds. Seeds 112, 118 and 139
  show an L2 going from running to off with the pin steps `iso+ rst_n-
  clk_en- seg_off`, which no chain of the sequence model's scenarios
  matches. The sequence monitor closes a segment while an L2 that has saved
  waits in N_ISO with its pins as in RUN, which is the likely cause. Seeds
  115 and 144 show an L2 going from running to running with `clk_en-
  clk_en+ flush_req+ flush_req-`, which matches no scenario either (a flush
  abort shows its abort pulse, and an abort in the save step a save
  request). Neither case is triaged between the test and the design. Seeds
  112 and 115 run in `make test` as `rand_soak112` and `rand_soak115` and
  are listed in `dv/known_failures.txt`.
- In the Icarus runs, the capping tests replay every loop step on the model
  over one limit step but leave the settling and overshoot targets to
  Verilator, and the package race sweep takes every sixth offset up to 16
  cycles before the clock stop and every offset from there;
  `dv/top/tests.list` states each reduction.
- `make pnr` was stopped in global routing, so no routed figure exists.
  The whole block is about 116,000 cells, too large to route in the time
  available. Past 40,000 cells the layout may run at reduced sizes or unit
  by unit, and neither has been run.
  The power grid reaches every macro (`check_power_grid` on the placed
  block). After clock-tree synthesis the clock insertion delay reaches
  about 520 ps at the slow corner. The inputs carry a minimum delay of 0, so
  hold repair inserts delay buffers on input paths (17,599 hold buffers in
  the block), and those chains cost setup at the slow corner. The worst
  path runs from `i_sensor_valid[15]` to `u_sensor.o_sensor_stale[15]`
  (-150 ps) through 32 hold buffers and a carry chain, and paths from
  `i_paddr[8]` to the `u_regs.o_cfg` registers follow (-89 ps). Both start
  at an input port that feeds logic directly. The worst fast-corner hold path
  runs from `u_idle_mon.o_evt_hist[1]` to the address of
  `u_predict.u_table.g_ram[3]` (-0.9 ps).
  Gate-level simulation has not been run. No formal target exists yet.
- `make coverage` has not completed a run. Its Verilator build of `tb_top`
  with coverage did not finish, so no top-level test has run with coverage,
  and only 13 of the 17 unit testbenches were built and run through it.
  `pnc_sensor` and `pnc_top` are not measured, and `pnc_pkg` and
  `pnc_power_est` hold no line points. No unit test reaches the saturation
  of the storm counter in `pnc_idle_mon` (an entry that finds its 8-bit
  count at 255), a control reset that reaches `pnc_aon` while it waits in
  its acknowledge state of the package wake, the saturation of the activity
  and tick counts in `pnc_est_count`, the clamp of the window power to its
  maximum in `pnc_est_energy`, or, in `pnc_domain_seq`, an X_SEG step that
  ends with every segment on before the rail, the PLL or the parent clock is
  ready, and an N_ISO step that waits for a child to turn off.
