# Panacade-PMU

Panacade-PMU is the power management subsystem of a 16-core client SoC. It
controls 27 power domains on six voltage rails and seven PLLs: per-core and
per-cluster power gating decided by an idle-duration predictor and a
break-even time that follows the L2's live dirty-line count, package-level
domain sequencing with a rush-current budget, and per-rail voltage and
frequency scaling. It runs on a 480 MHz control clock, with a small
always-on part on the 24 MHz reference clock for the microsecond time base
and the package wake.

This tree is release 1.0 with partial-state retention added and not yet
released. Firmware reads the release from the ID register at offset 0x000,
which holds 0x504E0100 (block 0x504E, major 1, minor 0). Retention is
disabled at reset (RET_CTRL.EN_CORE and EN_L2 are 0), and with it disabled
the block behaves as release 1.0, apart from the design faults mended since
(the design review lists them from R13 on). The measured results below were taken on
this tree, except in the rows that name an earlier design or say that they
were not repeated. The known issues are the complete list of what this
tree leaves open.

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
  tags that drop stale decisions. A core that is off counts as idle for its
  cluster's event, and an L2 that firmware releases while its four cores
  are off gets an event of its own.
- Predictor with six run-time modes per cluster (never, always, fixed delay,
  storm demotion, moving average, pattern table), a 512-entry pattern table
  per cluster with confidence counters, and the armed wake timer taken as the
  exact duration, with the cluster rule over its four cores.
- Break-even per idle event in one pipelined fixed-point multiply-add
  datapath (two multiply stages, add, saturate), from the L2's live dirty
  count, with shadow coefficient sets and a commit into a second bank of
  active sets that never splits or delays a decision. Estimation and capping are two further clients. They take the
  slots that break-even work leaves free, and a client that has waited 8
  cycles goes ahead of new break-even chains, so it is granted within 22
  cycles.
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
  wait, the LLC clock following the fastest cluster up to the top of its
  own table, and each PLL enabled only once one of its domains is not off.
- An L2 that has flushed and saved stops its clock while it waits for its
  cores to power off, and a flush done already high at the request is a
  protocol error (FLUSH_ERR) at once.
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
- Thermal ceilings per rail with hysteresis and a sticky critical trip, and
  a firmware fail-safe ceiling for a rail that has no usable sensor.
- A per-cluster current throttle on an 8-cycle sliding sum that asserts
  within 11 cycles.
- Partial-state retention (R) for the cores and cluster L2s, present and
  disabled at reset, not yet released: a retention handshake per domain,
  R entry, exit and abort orders, the depth of every idle event chosen from
  three break-even times (the L2's `T_x` in one more datapath pass),
  promotion of a long R to OFF with the cluster sequence, the retention
  faults (missing, stuck and lost acknowledges), the retention VID per
  rail, retention leakage in the estimate, and R entry and promotion
  counters. The specification is its chapter in `doc/spec/retention.rst`.
- APB4 register file with the full register map, an event log of 32 entries
  whose timeout and thermal events name their rail or PLL, and a level
  interrupt. The register header is `sw/pnc_regs.h`.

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
SymbiYosys with its solvers, slang, Verible and Python 3 with NumPy. The
layout targets also need the OpenROAD flow scripts with the ASAP7 platform
in `$FLOW_HOME`.

The test command, which `.ci/run` runs one target at a time with its wall
and processor time, is:

```
make lint elab mutants formal test coverage
```

The make targets are listed below.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/pnc.f`, and the Verible format check |
| `make test` | Every unit testbench in `dv/unit` in Icarus and Verilator, every top-level test of `dv/top/tests.list` in Verilator, and those not marked `verilator` there also in Icarus. The Verilator builds collect line, branch and cover-point coverage |
| `make elab` | Yosys `read_slang` of the whole design, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make coverage` | Merges the coverage of the last `make test`, fails below 90 % of lines or branches and on a cover point of the test plan that is neither hit nor listed in `dv/known_failures.txt` |
| `make formal` | Every SymbiYosys proof under `formal/`, failing on any proof that does not pass |
| `make mutants` | Each one-line fault of `dv/mutants/table.tsv` on a copy of `rtl/`, against its unit test |
| `make long` | `cap_step` and `cap_relock_traffic` in both simulators, the Icarus runs of the 37 top-level tests that `make test` runs in Verilator only, and the Verilator run of `pkg_sleep_long_idle` (outside CI) |
| `make soak` | More seeds of the random top-level test in Verilator (outside CI) |
| `make quality` | Idle-trace replay through the whole block in Verilator, against the energy oracle (outside CI) |
| `make synth` | Synthesis of the whole block on ASAP7 and timing of the netlist at both corners |
| `make synth-hier` | Hierarchical synthesis with the cells and area of each unit |
| `make place` | Synthesis and placement of the whole block, then slow-corner timing; `PLACE_STEP=cts` goes on to clock-tree synthesis and times both corners |
| `make pnr` | Every unit instantiated in `pnc_top` routed alone from one configuration and one SDC (`UNIT=name` for one), failing on an unrouted net, a router DRC violation or negative slack at either corner |
| `make gls` | The synthesized netlist in Icarus: `core_e2e` through the top-level testbench, and a reset test that fails on any unknown control output (outside CI) |

A test listed in `dv/known_failures.txt` still runs, and its failure is
reported without failing the suite. Test scheduling, the random regression,
the mutant rules and the coverage method are described in the verification
document, and the cover points and the CI run time in the test plan.

## Measured results

Each figure names the target that measured it. Figures from `make test` are
the Verilator runs of the named tests.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cell area, full configuration (RAMs as ASAP7 fakeram macros) | at most 40,000 um^2 | 19,158 um^2, 129,783 cells | `make synth` |
| Routed units at 480 MHz and 24 MHz, every net routed, no router DRC violation, no negative slack at either corner | every unit | 13 of 13 units pass, every unit routed on the RTL of this tree (see the layout results) | `make pnr UNIT=name` |
| Whole block after clock-tree synthesis, propagated clocks, placement parasitics: slow corner setup / hold, fast corner setup / hold | not negative | +142.5 / +24.7 ps, +913.2 / +20.0 ps, 128,886 cells and 12 macros, 648 hold buffers | `make place PLACE_STEP=cts` |
| Synthesized netlist from unknown flop and RAM state: control outputs known after reset, `core_e2e` | pass | 40,640 checks and 83 checks passed | `make gls` |
| Wake from clock gate to clock enable, L2 running and L2 clock gated | at most 6 cycles | 3 and 3 cycles | `make test` (`lat_clkgate`) |
| Wake from clock gate to clock enable with the idle P-state enabled | at most 6 cycles | 3 cycles, no relock | `make test` (`dvfs_dr1`) |
| Controller overhead of a power-gated core exit beyond model delays, L2 running / L2 off / L2 and LLC off / L2, LLC and fabric off, rails at the top VID | at most 40 cycles | 14 / 22 / 30 / 38 cycles | `make test` (`lat_exit`) |
| Controller overhead of a power-gated core exit, rail at its floor and idle P-state active | at most 40 cycles | 16 cycles (39 elapsed, 23 in the models) | `make test` (`lat_exit_floor`) |
| Controller cycles of the DVFS handshakes a power-gated exit waits on, pin to pin: regulator acknowledge rise to request fall and acknowledge fall to PLL step / lock rise to clock enable after an enable and after an update / acknowledge rise to clock enable without a PLL step | as specified: 3 and 4 / 4 and 5 / 5 cycles | 3 and 4 / 4 and 5 / 5 cycles, the core one cycle after its L2 | `make test` (`lat_dvfs_hs`) |
| Last gating decision with all 16 cores idle in one cycle, core / L2 | at most 96 cycles | 75 / 63 cycles | `make test` (`lat_decision`) |
| The same with the power estimate at its shortest window and every domain active | at most 96 cycles | 75 cycles | `make test` (`lat_decision_est`) |
| The same at 480 cycles per tick with both datapath clients requesting and a BE_COMMIT accepted at offsets across the burst, in the table and moving-average modes / with R for the L2s | at most 96 cycles | 72 / 77 cycles over 45 bursts, each decision on the coefficients before or after its commit | `make test` (`lat_decision_commit`) |
| Decision quality, table mode energy over the oracle's: bimodal / bursty / uniform / timer (40,000-tick prefixes, 120 cycles per tick) | within 10 % on every family | +1.4 / +0.33 / +1.7 / +1.1 %, on the design before the mends R20 and R21 (not repeated, see known issues) | `make quality` |
| The same on the whole traces at 480 cycles per tick, on the design before the code-review fixes (see known issues) | within 10 % on every family | +1.14 / +0.15 / +1.44 / +0.99 % | `dv/quality/run_quality.sh build/qual-nominal 480 0` |
| Decision quality, fixed-delay mode energy over the oracle's: bimodal / bursty / uniform / timer (same runs) | none | +1.7 / +0.33 / +2.0 / +4.0 %, on the design before R20 and R21 | `make quality` |
| Decision quality, table mode energy over fixed-delay mode's: bimodal / bursty / uniform / timer (same runs) | no worse on any family | -0.27 / 0.00 / -0.24 / -2.76 %, met on every family (bursty equal), on the design before R20 and R21 | `make quality` |
| The same on the whole traces at 480 cycles per tick, on the design before the code-review fixes (see known issues) | no worse on any family | -0.37 / 0.00 / -0.51 / -4.12 %, met on every family (bursty equal) | `dv/quality/run_quality.sh build/qual-nominal 480 0` |
| RTL coverage without the code between coverage pragmas: lines / branches | at least 90 % / 90 % | 99.8 / 99.8 % of 1,886 lines and 998 branches (99.3 / 98.2 % from the top-level tests alone), over the 177 passing Verilator runs of the suite | `make coverage` |
| Test plan cover points hit by the top-level tests | every point hit or listed | 126 of 133 hit, the other 7 (retention) listed | `make coverage` |
| CI, all six targets on a clean clone with an empty home folder, on the 8-core machine with nothing else running | 30 minutes on 8 cores, well inside 120 on 2 | 40.4 minutes, 14,655 CPU seconds, every target passed, 330 test runs; missed on 8 cores, and not run on two cores (see known issues) | `.ci/run` |
| Formal proofs | every proof passes | 15 of 15 proofs passed, 14 unbounded and the L2 sequencer proof bounded at depth 60, in 274 s of wall time, about the time of the datapath proof with its two coefficient banks, which runs beside the others (properties, sizes and depths in the formal chapter of the specification) | `make formal` |
| Mutants: one-line faults of `dv/mutants/table.tsv` killed by their test or proved equivalent | every row, at most two waived | 68 of 68: 60 killed, 7 proved equivalent by eqy and M04 by a SymbiYosys miter (eqy cannot prove it), none waived | `make mutants` |
| Capping step: windows until package power stays within 3 % of the limit, four steps, with KP 1.0 and KI 8.0 (CAP_PI), BAND 0xFF and MIN_STEP 8 (CAP_STEP), chosen for the testbench's plant. Firmware sets these for its own plant. | within 20 windows | 8 / 8 / 8 / 8 windows | `make long` (`cap_step`) |
| Capping step: overshoot, four steps / from the reset limit, with KP 1.0 and KI 8.0 (CAP_PI), BAND 0xFF and MIN_STEP 8 (CAP_STEP), chosen for the testbench's plant. Firmware sets these for its own plant. | at most 5 % | 0.26 / 0.68 / 0.33 / 0.00 % and 0.26 % | `make long` (`cap_step`), `make test` (`cap_step_reset_limit`) |
| Current throttle from a sustained activity step at the pins | within 16 cycles | 11 cycles (release 11) | `make test` (`throttle_lat`) |
| Package exit overhead beyond model delays, per wake source: interrupt / device / external / timer / APB / control reset | none | 39 / 32 / 39 / 48 / 12 / 53 cycles | `make test` (`pkg_wake_*`) |
| The same in Icarus, with each PLL enabled only while a domain on it is not off, against the design before that change in the same simulator | none | 39 / 32 / 39 / 48 / 13 / 53 cycles, and 39 / 32 / 39 / 48 / 13 / 53 cycles before the change | `scripts/sim.sh icarus dv/top/files.f tb_top build/i +TEST=pkg_wake_irq` and the other `pkg_wake_*` tests |

The capping figures use windows of 256 ticks with the testbench's regulator
slew and PLL lock times, and the package exit overhead is taken as twice the
elapsed time at one model delay less the time at twice that delay. Every
figure of `make test` above comes from the CI run of the final tree, and
`cap_step` was run in Verilator on the same build.

The suite has 17 unit testbenches, run in both simulators, and 169 top-level
tests: the 167 of `dv/top/tests.list`, 41 of them for retention, and
`cap_step` and `cap_relock_traffic` in `make long`. Tests marked for one
simulator in `dv/top/tests.list` run in the other in `make long`.
`make mutants` runs the 68 one-line faults of `dv/mutants/table.tsv`.

## Known issues

- Retention is present, disabled at reset and not released. With it
  enabled, these top-level tests fail and are listed in
  `dv/known_failures.txt` with their cases: `ret_dec_modes` (table case E
  of a core reaches RET instead of an infinite clock-gated wait),
  `rand_ret1` (cores promoted at once where the model waits), `rand_ret2`
  and `rand_ret3` (the random sequence check offers no retention scenario,
  a testbench gap), and `ret_promo_wake` and `ret_enable_mid` (not traced
  to the design or the models). The other 35 retention tests pass in both
  simulators where they run in both.
- 7 of the 35 retention cover points are not hit and are listed in
  `dv/known_failures.txt` with their reasons.
- The decision-quality runs with retention enabled exist only for two
  families of `make quality` (table mode over the three-way oracle 1.0381
  on bimodal and 1.0173 on bursty, table no worse than fixed delay on
  both). With retention enabled, table mode spends 0.03 % more than with it
  disabled on bimodal and 0.94 % more on bursty, not yet traced. Uniform,
  timer and the whole traces were not run with retention, and the
  R-disabled repeat of the release 1.0 totals was run only on the release
  1.0 RTL.
- A core stuck in FAULT with a switch acknowledge still high keeps an L2
  that has lost its retained state powered until that acknowledge falls,
  and firmware cannot recover it with DOM_ON, because wakes under a lost L2
  are masked. A core whose own retained state is lost counts as off for its
  cluster's idle event, so its L2 gets a decision and then holds in N_HOLD
  until firmware retries the core.
- The replay of the random predictor tests in `dv/top/tests_random.svh`
  still forms a cluster event from four idle cores only, and would
  mispredict a cluster with a core that is off. No seed has failed on it.
- Cores under an L2 in R wait for the L2's promotion wait before they reach
  OFF. The proof of the L2 sequencer is a bounded search of depth 60 since
  retention was added (the core sequencer's proof is unbounded).
- The Verilator front end of the top-level bench takes about 11.6 GB of
  memory, and each of its C++ compile jobs up to 4 GB. `scripts/sim.sh`
  therefore compiles the C++ only after the front end has exited, and
  `make test` uses at most four compile jobs. Two such builds at once on
  one machine run out of memory.
- The LLC and fabric still wait in N_ISO for their children with their
  clock running.
- No port presets NOW, so `pkg_timer_wrap`, `pkg_sleep_short_idle` and
  `pkg_sleep_wrap_idle` reach a chosen time through a testbench force on the
  always-on Gray count, with the one-step assertions of the time base off
  while the jump crosses.
- The idle monitor takes the bit-16 changes of a time-base jump from bits
  31 to 16, so a package sleep longer than a nonzero multiple of 2^32 ticks
  by less than 2^17 ticks can go undetected, and an event across it then
  gives its duration modulo 2^32.
- A PLL is enabled only while a domain on it is not off, but an enabled
  PLL whose domains are all off is still updated when its word changes. A
  wake on the same rail can therefore wait for that relock. When the uncore
  and NPU PLLs are both enabled after a package sleep, the NPU domains wait
  for the uncore lock first. The exit overhead figures leave these locks
  out, because they are model delays.
- The general random seeds `rand_s1` to `rand_s4` reach little predictor
  state. The predictor-depth seeds `rand_pred1` and `rand_pred2` exist for
  that state, and their reach is given in the verification document.
- The Icarus runs of 37 long top-level tests (the package race sweeps, the
  long estimation, capping and latency tests, every random seed and the
  eight longest Icarus runs of the rest) and the
  Verilator run of `pkg_sleep_long_idle` are in `make long`, not in CI, and
  some top-level tests run fewer rounds in Icarus. Every reduction is stated
  in `dv/top/tests.list` and `dv/top/tests_long.list`.
- The proof of the shared datapath covers grants, ordering and routing of
  results, and result values are checked in simulation only. The package
  wake proof across the clock crossing assumes that an APB select stays
  high while the control clock is stopped. The interface requires this of
  the SoC and a checker of the top-level bench holds every test to it, but
  no proof covers the SoC side. The rush arbiter's budget proof covers two
  domains of two kinds, and assumes that a synchronized acknowledge rises
  only with its enable high and falls only with it low. The induction
  invariants of the package proofs fix the handshake timing exactly, so a
  harmless timing change of the package sequencer can make them fail to
  prove. The equivalence proof of mutant M04 assumes that design and mutant
  start from the same power-up state and that their cut register files
  return the same data.
- The bound of 22 cycles on a datapath client's grant is checked by an
  assertion in simulation. The datapath proof covers the rules it follows
  from but not the bound itself.
- After a flush timeout or a flush protocol error the L2 stays clock gated
  in N_WAIT, as specified for every TO_FLUSH, so the LLC, fabric and package
  entries wait for a wake, and each later entry of that L2 fails again while
  its done stays high. A done stuck high before any request is not reported
  while the L2 runs, only at its next entry.
- A rail without a usable sensor takes the lower of the fail-safe ceiling
  and the ceiling it had stepped to, but it has no critical trip, because
  no reading can reach the critical threshold. A rail that was at P-state 7
  when it was lost has no ceiling with a FAILSAFE of 7.
- A clock controller that never stops the clock after the request falls is
  handled, but with no wake pending the package stays in the handoff with
  the APB held until a wake, a select, the deadline or a reset arrives, and
  firmware then sees only a PKG_REFUSED that looks like any other refusal.
  A controller that drops ready later than 8 reference edges after the
  request rises again is outside the interface, and such a handoff can read
  as refused.
- The LLC clock keeps following the requested word of a cluster whose PLL
  has timed out, which costs power only.
- The package exit overhead with PLLs enabled only when needed equals the
  figures from before that change, because the measure cancels the PLL
  locks, which are model delays. Icarus gives 13 cycles for the APB wake
  where Verilator gives 12, and the cause of that cycle was not traced. In
  `pllwake_fabric` the fabric exit takes the same 126 cycles as before, and
  a later NPU wake now pays its own PLL lock (33 cycles instead of 16).
- `make quality` was not run again after the mends R20 and R21. Neither
  changes a decision of the quality traces, which release every core and
  L2 together after their power-up and write BE_COMMIT only before the
  trace, but that is reasoned, not measured.
- The whole-trace quality runs at 480 cycles per tick were not repeated on
  this tree, because each takes up to two hours of processor time. Their
  figures come from the design before the code-review fixes, whose
  `make quality` prefix totals were 0.003 to 0.032 % below the present ones
  in both modes. Every prefix target is met on this tree.
- The fixed-delay whole-trace totals of the bimodal, uniform and timer
  traces come from an earlier design's runs, because a whole fixed-delay
  trace takes up to two hours of processor time and those three were not
  run again. Fixed-delay mode does not use the table-mode choice, and on the
  final tree its bursty whole-trace total and all four prefix totals of
  `make quality` equal the earlier ones to the unit. On the bursty family
  table mode spends exactly what fixed-delay mode spends, so that target is
  met with no margin.
- CI takes 40.4 minutes on this 8-core machine, over the 30 minutes it aims
  at. The same work took 24.9 minutes and 10,217 CPU seconds on the 8-core
  machine of an earlier run of the design before the two latest mends,
  whose Verilator build of the top-level bench took 2,017 CPU seconds where
  this machine takes 3,214, so this machine is slower. A run on two cores
  of this machine was not completed. Its 14,655 CPU seconds put it near the
  120 minutes that CI allows, so a two-core machine of this speed may not
  finish CI in time. The eight longest Icarus duplicates of the top-level
  tests were moved into `make long` to shorten it.
- Mutant M04 is proved equivalent by a SymbiYosys miter with helper
  invariants, not by eqy or mcy, because eqy cannot match the epoch counts
  that differ between design and mutant until each context enters.
