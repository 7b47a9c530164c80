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
| `make coverage` | Every unit testbench and the top-level tests of `dv/top/tests.list` but the two long capping runs, once in Verilator with line and branch coverage of the RTL, merged, with lines and branches per file in `build/coverage/summary.txt`, and for the top-level tests alone in `build/coverage/summary_top.txt` (outside CI) |
| `make synth` | OpenROAD flow synthesis on ASAP7 and timing of the netlist at both corners |
| `make place` | Synthesis and placement with the flow's repair steps, then slow-corner timing with placement parasitics |
| `make pnr` | The whole flow to a routed block, then setup and hold timing at both corners with the extracted parasitics, unrouted nets and router DRC count |

Tests named in `dv/known_failures.txt` still run in `make test`. Their
failure is reported and does not fail the suite.

The random top-level tests (`rand_*`) drive random idle and wake traffic on
every core, timers, device and external wakes, P-state requests, policy and
coefficient writes and random model delays. They follow the predictor state
from the pins (idle monitor arbitration, moving-average rings, bin
histories, pattern tables, choosers and storm flags) in the decision
reference model and check every gating decision against it, every pin
sequence against the sequence model, every event-log entry with its time
stamp, and every wake against a bound built from the specification's exit
figures and the model delays drawn. Pin changes land three cycles after a
tick's reference edge so that every event's tick is exact. Where a firmware
write lands inside a decision's sampling window, the outcomes of every
possible register value are allowed, and a seed fails when more than 5 % of
its decisions in modes 3 to 5 have more than one allowed outcome.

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
| Controller cycles of the DVFS handshakes a power-gated exit waits on, pin to pin: regulator acknowledge rise to request fall and acknowledge fall to PLL step / lock rise to clock enable after an enable and after an update / acknowledge rise to clock enable without a PLL step | as specified: 3 and 4 / 4 and 5 / 5 cycles | 3 and 4 / 4 and 5 / 5 cycles, the core one cycle after its L2 | `make test` (`lat_dvfs_hs`) |
| Last gating decision with all 16 cores idle in one cycle, core / L2 | at most 96 cycles | 71 / 63 cycles | `make test` (`lat_decision`) |
| The same with the power estimate at its shortest window and every domain active | at most 96 cycles | 71 cycles | `make test` (`lat_decision_est`) |
| Decision quality, table mode energy over the oracle's: bimodal / bursty / uniform / timer (40,000-tick prefixes, 120 cycles per tick) | within 10 % on every family | +1.3 / +0.5 / +1.6 / +1.1 % | `make quality` |
| Decision quality, fixed-delay mode energy over the oracle's: bimodal / bursty / uniform / timer (same runs) | none | +1.7 / +0.3 / +2.0 / +4.0 % | `make quality` |
| Decision quality, table mode energy over fixed-delay mode's: bimodal / bursty / uniform / timer (same runs) | no worse on any family | -0.3 / +0.15 / -0.4 / -2.8 %, missed on bursty | `make quality` |
| Decision quality on whole traces at 480 cycles per tick, table mode energy over the oracle's: bimodal / bursty / uniform / timer | within 10 % on every family | +1.1 / +0.18 / +1.4 / +0.99 % | `dv/quality/run_quality.sh build/qual-nominal 480 0` (bursty, timer) and the same with `QUAL_FAMILIES="bimodal uniform"` (bimodal, uniform) |
| Decision quality on whole traces at 480 cycles per tick, table mode energy over fixed-delay mode's: bimodal / bursty / uniform / timer | no worse on any family | -0.38 / +0.036 / -0.58 / -4.1 %, missed on bursty | the same runs |
| RTL coverage without the lines of `dv/coverage_exclude.txt`: lines / branches | at least 90 % / 90 % | 100.0 / 100.0 % of the 1506 lines and 808 branches of all 31 files (98.7 / 97.6 % from the top-level tests alone) | `make coverage` |
| Capping step: windows until package power stays within 3 % of the limit, four steps | within 20 windows | 8 / 8 / 8 / 8 windows | `make test` (`cap_step`) |
| Capping step: overshoot, four steps / from the reset limit | at most 5 % | 0.26 / 0.68 / 0.33 / 0.00 % and 0.26 % | `make test` (`cap_step`, `cap_step_reset_limit`) |
| Current throttle from a sustained activity step at the pins | within 16 cycles | 11 cycles (release 11) | `make test` (`throttle_lat`) |
| Package exit overhead beyond model delays, per wake source: interrupt / device / external / timer / APB / control reset | none | 39 / 32 / 39 / 48 / 13 / 53 cycles | `make test` (`pkg_wake_*`) |
| Random top-level regression in Verilator, seeds 100 to 159 of 60 rounds | none | 60 of 60 seeds passed | `make soak SOAK_SEEDS=60` |

The capping figures use windows of 256 ticks with the testbench's regulator
slew and PLL lock times, and the package exit overhead is taken as twice the
elapsed time at one model delay less the time at twice that delay.

The suite runs 17 unit testbenches and 69 top-level tests in both
simulators. `make test` passes 171 of its 172 runs, and the one failing run
is the known failure of `dv/known_failures.txt` (`rand_pred1` in Icarus).
`make mutants` runs 58 one-line faults: 49 are killed, 8 survivors are proved
equivalent and 1 is waived. `scripts/mutant_equiv.sh` proves M02, M18, M33,
M34, M37, M38, M40 and M43 equivalent in eqy, with the command line given in
each row, and fails on the killed rows M20 and M32. M04 is waived with the
argument written in its row.

Coverage per RTL file is given in the table below, from one `make coverage`
run of 17 unit testbenches and 60 top-level tests, all of which passed. The
top-level tests `cap_step` and `cap_relock_traffic` are left out, because each
runs for over 8 minutes without coverage and `cap_step_reset_limit` runs the
same loop, and so are the two soak seeds, which failed on the measured tree. Lines are
those of Verilator's line points, that is statements in procedural blocks (a
continuous assignment has none), and branches are its if, else, case and `?:`
arms. A line or branch counts once over every instance of its module, and only
passing runs are merged. The target leaves out the lines of
`dv/coverage_exclude.txt`, each with its reason there: branches whose body is a
function return, which Verilator 5.052 never counts, functions that only set
localparams, two unreachable default arms, and two saturations of the power
estimate that cannot occur at the specification's clocks. The test plan's
cover points are not collected. Only the RTL is instrumented. The Verilator
build of `tb_top` with line and branch coverage took 11 minutes on a lightly
loaded machine and 30 on a loaded one, with at most 2.1 GB in one process
(`/usr/bin/time -v`), and its runs took 13 minutes with two jobs.

The last two columns count the top-level tests alone. The tests of
`dv/top/tests_cov.svh` were written for logic that only unit tests reached:
storm counter saturation, the status and configuration registers that no other
top-level test touched, a PLL whose enable times out while a domain waits for
it (TO_READY and a retry with every segment on), a control reset during the
acknowledge of a package wake, a flush watchdog abort (TO_FLUSH), a restore
timeout with retry (TO_RESTORE) and a quiesce timeout in the unwind of a
clock-gated core (TO_QUIESCE). Each of them passed in Icarus and in the
Verilator coverage build, and `make test` has not been run with them. What
the top-level tests still leave to the unit tests is listed in
`build/coverage/uncovered_top.txt`.

| File | Lines hit | Branches hit | Lines hit, top-level tests alone | Branches hit, top-level tests alone |
|---|---|---|---|---|
| `pnc_pkg.sv` | none | none | none | none |
| `pnc_sync.sv` | 1 / 1 (100.0 %) | 2 / 2 (100.0 %) | 1 / 1 (100.0 %) | 2 / 2 (100.0 %) |
| `pnc_rst_sync.sv` | 1 / 1 (100.0 %) | 2 / 2 (100.0 %) | 1 / 1 (100.0 %) | 2 / 2 (100.0 %) |
| `pnc_ram_sp.sv` | 1 / 1 (100.0 %) | 4 / 4 (100.0 %) | 1 / 1 (100.0 %) | 4 / 4 (100.0 %) |
| `pnc_rf_1r1w.sv` | 7 / 7 (100.0 %) | 8 / 8 (100.0 %) | 1 / 1 (100.0 %) | 4 / 4 (100.0 %) |
| `pnc_aon.sv` | 43 / 43 (100.0 %) | 28 / 28 (100.0 %) | 42 / 43 (97.7 %) | 28 / 28 (100.0 %) |
| `pnc_timers.sv` | 4 / 4 (100.0 %) | 8 / 8 (100.0 %) | 4 / 4 (100.0 %) | 8 / 8 (100.0 %) |
| `pnc_rst_clk.sv` | 15 / 15 (100.0 %) | 12 / 12 (100.0 %) | 15 / 15 (100.0 %) | 12 / 12 (100.0 %) |
| `pnc_regs_log.sv` | 13 / 13 (100.0 %) | 16 / 16 (100.0 %) | 13 / 13 (100.0 %) | 16 / 16 (100.0 %) |
| `pnc_regs.sv` | 394 / 394 (100.0 %) | 42 / 42 (100.0 %) | 391 / 394 (99.2 %) | 42 / 42 (100.0 %) |
| `pnc_idle_mon.sv` | 66 / 66 (100.0 %) | 84 / 84 (100.0 %) | 66 / 66 (100.0 %) | 84 / 84 (100.0 %) |
| `pnc_pattern_table.sv` | 26 / 26 (100.0 %) | 26 / 26 (100.0 %) | 26 / 26 (100.0 %) | 26 / 26 (100.0 %) |
| `pnc_predict.sv` | 94 / 94 (100.0 %) | 50 / 50 (100.0 %) | 92 / 94 (97.9 %) | 49 / 50 (98.0 %) |
| `pnc_datapath.sv` | 14 / 14 (100.0 %) | 32 / 32 (100.0 %) | 14 / 14 (100.0 %) | 31 / 32 (96.9 %) |
| `pnc_breakeven.sv` | 88 / 88 (100.0 %) | 36 / 36 (100.0 %) | 88 / 88 (100.0 %) | 36 / 36 (100.0 %) |
| `pnc_flush_if.sv` | 27 / 27 (100.0 %) | 18 / 18 (100.0 %) | 27 / 27 (100.0 %) | 18 / 18 (100.0 %) |
| `pnc_domain_seq.sv` | 167 / 167 (100.0 %) | 62 / 62 (100.0 %) | 165 / 167 (98.8 %) | 62 / 62 (100.0 %) |
| `pnc_rush_arb.sv` | 50 / 50 (100.0 %) | 16 / 16 (100.0 %) | 50 / 50 (100.0 %) | 16 / 16 (100.0 %) |
| `pnc_dep.sv` | 6 / 6 (100.0 %) | 2 / 2 (100.0 %) | 6 / 6 (100.0 %) | 2 / 2 (100.0 %) |
| `pnc_dvfs_rail.sv` | 79 / 79 (100.0 %) | 44 / 44 (100.0 %) | 77 / 79 (97.5 %) | 41 / 44 (93.2 %) |
| `pnc_dvfs.sv` | 63 / 63 (100.0 %) | 46 / 46 (100.0 %) | 61 / 63 (96.8 %) | 45 / 46 (97.8 %) |
| `pnc_sensor.sv` | 21 / 21 (100.0 %) | 14 / 14 (100.0 %) | 21 / 21 (100.0 %) | 14 / 14 (100.0 %) |
| `pnc_est_count.sv` | 56 / 56 (100.0 %) | 42 / 42 (100.0 %) | 53 / 56 (94.6 %) | 41 / 42 (97.6 %) |
| `pnc_est_energy.sv` | 76 / 76 (100.0 %) | 62 / 62 (100.0 %) | 76 / 76 (100.0 %) | 61 / 62 (98.4 %) |
| `pnc_power_est.sv` | none | none | none | none |
| `pnc_cap_pi.sv` | 64 / 64 (100.0 %) | 80 / 80 (100.0 %) | 62 / 64 (96.9 %) | 71 / 80 (88.8 %) |
| `pnc_cap_therm.sv` | 16 / 16 (100.0 %) | 12 / 12 (100.0 %) | 16 / 16 (100.0 %) | 11 / 12 (91.7 %) |
| `pnc_cap_throttle.sv` | 17 / 17 (100.0 %) | 12 / 12 (100.0 %) | 17 / 17 (100.0 %) | 12 / 12 (100.0 %) |
| `pnc_cap.sv` | 24 / 24 (100.0 %) | 14 / 14 (100.0 %) | 21 / 24 (87.5 %) | 13 / 14 (92.9 %) |
| `pnc_pkg_seq.sv` | 40 / 40 (100.0 %) | 34 / 34 (100.0 %) | 40 / 40 (100.0 %) | 34 / 34 (100.0 %) |
| `pnc_top.sv` | 33 / 33 (100.0 %) | none | 33 / 33 (100.0 %) | none |
| total | 1506 / 1506 (100.0 %) | 808 / 808 (100.0 %) | 1480 / 1500 (98.7 %) | 785 / 804 (97.6 %) |

## Known issues

- Decision quality misses "no worse than fixed-delay mode" on the bursty
  family after two redesigns of table mode (the fixed-delay fallback with a
  per-context chooser, kept, and a storm-demotion veto, which changed no
  figure and was reverted): by 0.15 % on the 40,000-tick prefix at 120
  cycles per tick and by 0.036 % on the whole trace at the nominal 480
  cycles per tick. The loss is on core events gated at once at the start of
  a storm, before demotion takes effect. The other three families meet both
  targets at both rates. The energy model, both attempts and the runs are
  in `doc/quality.rst`.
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
- The random seeds `rand_s1` to `rand_s4` reach little predictor state:
  of their 190 to 244 decisions per seed in Verilator, only 3 to 47 read a
  full moving-average ring, a confident table entry, a moved chooser or a
  storm demotion, and model copies whose chooser never moves or whose
  durations are one tick long pass them. The predictor-depth seeds
  `rand_pred1` and `rand_pred2` exist for that state. In Verilator (40
  rounds) they check 6892 and 7335 decisions, of which 5186 and 5377 read
  a full ring, 2059 and 3157 a confident entry, 3004 and 3384 a moved
  chooser and 1493 and 1462 a demotion, and 18 of each have more than one
  allowed outcome. Model copies whose chooser never moves, whose durations
  are one tick too long or whose table confidence is not raised on a match
  each fail one of them in Icarus. In Icarus (2 rounds) `rand_pred1`
  reads no moved chooser and fails its own reach check, so it is listed in
  `dv/known_failures.txt`; its decision checks pass.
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
- `make coverage` runs outside CI and leaves `cap_step` and
  `cap_relock_traffic` out. No top-level test reaches a regulator timeout
  (TO_RAIL) or a PLL update whose lock falls and never rises again, because
  the testbench's handshake checker requires a rail request to be
  acknowledged, and a PLL update to see its lock fall and rise, before the
  request falls, which those timeouts of the specification break. The unit
  tests of `pnc_dvfs` reach both. The capping loop's saturation (CAP_SAT) and
  its disable in mid-step are reached by unit tests only, because a top-level
  capping run takes about ten minutes in Icarus.
