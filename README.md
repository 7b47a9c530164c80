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
- Power capping by a PI loop per estimation window on package power
  (proportional term on the power, integral on the error, anti-windup, a
  band narrower than 3 %), with ceilings scaled on the shared datapath, a
  minimum step and a hold only after the loop's own relocks.
- Thermal ceilings per rail with hysteresis and a sticky critical trip.
- A per-cluster current throttle on an 8-cycle sliding sum that asserts
  within 11 cycles.
- APB4 register file with the full register map, an event log of 32 entries
  and a level interrupt. The register header is `sw/pnc_regs.h`.

## Documents

The datasheets are in `doc/`:

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, protocols and the register map |
| `doc/specification.rst` | Behaviour of every unit, with its chapters in `doc/spec/` |
| `doc/design_review.rst` | Review findings, their fixes and the tests that cover them |
| `doc/quality.rst` | Decision-quality energy model, trace families and results |
| `doc/verification.rst` | Testbenches, models, checkers, random regression, mutants and coverage |
| `doc/testplan.rst` | Test plan and cover points |
| `doc/layout.rst` | Synthesis and layout results |

## Building and testing

The tools are Verilator 5.052, Icarus Verilog 13, Yosys with `read_slang`,
slang, Verible and Python 3 with NumPy. `make synth`, `make place` and
`make pnr` also need the OpenROAD flow scripts with the ASAP7 platform in
`$FLOW_HOME`.

The test command, which `.ci/run` also runs one target at a time with its
wall time, is:

```
make lint test elab mutants
```

The make targets are listed below.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/pnc.f`, and the Verible format check |
| `make test` | Every unit testbench in `dv/unit` and every top-level test in `dv/top/tests.list`, each in Icarus and Verilator |
| `make elab` | Yosys `read_slang` of the whole design, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | Each one-line fault of `dv/mutants/table.tsv` on a copy of `rtl/`, against its unit test |
| `make coverage` | RTL line and branch coverage over the unit and top-level tests in Verilator (outside CI) |
| `make soak` | More seeds of the random top-level test in Verilator (outside CI) |
| `make quality` | Idle-trace replay through the whole block in Verilator, against the energy oracle |
| `make synth` | Synthesis on ASAP7 and timing of the netlist at both corners |
| `make place` | Synthesis and placement with the flow's repair steps, then slow-corner timing |
| `make pnr` | The whole flow to a routed block, then timing at both corners, unrouted nets and router DRC count |

A test listed in `dv/known_failures.txt` still runs in `make test`, and its
failure is reported without failing the suite. Test scheduling, the random
regression, the mutant rules and the coverage method are described in
`doc/verification.rst`.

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
is the known failure `rand_pred1` in Icarus. `make mutants` runs 58
one-line faults, of which 49 are killed, 8 survivors are proved equivalent
in eqy and 1 (M04) is waived with the argument written in its row. RTL
coverage per file is given in `doc/verification.rst`.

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
- The general random seeds `rand_s1` to `rand_s4` reach little predictor
  state, and model copies whose chooser never moves or whose durations are
  one tick long pass them. The predictor-depth seeds `rand_pred1` and
  `rand_pred2` exist for that state, and their reach is given in
  `doc/verification.rst`. In Icarus (2 rounds) `rand_pred1` reads no moved
  chooser and fails its own reach check, so it is listed in
  `dv/known_failures.txt`. Its decision checks pass.
- In the Icarus runs, the capping tests replay every loop step on the model
  over one limit step but leave the settling and overshoot targets to
  Verilator, and the package race sweep takes every sixth offset up to 16
  cycles before the clock stop and every offset from there. Every reduction
  is stated in `dv/top/tests.list` and listed in `doc/verification.rst`.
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
- Gate-level simulation has not been run.
- No formal target exists yet.
- `make coverage` runs outside CI and leaves `cap_step` and
  `cap_relock_traffic` out. No top-level test reaches a regulator timeout
  (TO_RAIL) or a PLL update whose lock falls and never rises again, because
  the testbench's handshake checker requires a rail request to be
  acknowledged, and a PLL update to see its lock fall and rise, before the
  request falls, which those timeouts of the specification break. The unit
  tests of `pnc_dvfs` reach both. The capping loop's saturation (CAP_SAT) and
  its disable in mid-step are reached by unit tests only, because a top-level
  capping run takes about ten minutes in Icarus.
- The test plan's cover points are not collected. `make coverage` measures
  RTL lines and branches only.
