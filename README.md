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
                          │ policy, coefficients, tables
 cores ──► pnc_idle_mon ──► pnc_predict ──► pnc_breakeven (shared multiply-add datapath)
   ▲           ▲                  │ decision: pre-flush wait
   │           │                  ▼
   │     pnc_rst_clk ◄────► pnc_domain_seq x27 ◄────► pnc_dep (tree, wake, rush arbiter)
   │     (time base,              │    ▲                 │
   │      timers, sync,           │    │                 └──► pnc_dvfs ──► rails (VID), PLLs
   │      resets, clk en,         ▼    │
   │      always-on wake)   domains, L2s (pnc_flush_if)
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
  decision. Two client ports are reserved for estimation and capping.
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
- APB4 register file with the full register map, an event log of 32 entries
  and a level interrupt. The register header is `sw/pnc_regs.h`.

The datasheets are `doc/interface.rst` (ports and registers),
`doc/specification.rst` (behaviour of every unit), `doc/design_review.rst`
(review findings and their tests) and `doc/quality.rst` (decision-quality
energy model and results).

## Building and testing

The test command is `make lint test elab mutants`, which `.ci/run` also calls. It
needs Verilator 5.052, Icarus Verilog 13, Yosys with `read_slang`, slang,
Verible and Python 3 with NumPy.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/pnc.f`, Verible format check |
| `make test` | Every unit testbench in `dv/unit` and every top-level test in `dv/top/tests.list`, each in Icarus and Verilator |
| `make elab` | Yosys `read_slang` of the whole design; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | The one-line faults of `dv/mutants/table.tsv`, each applied to a copy of `rtl/` and run against its unit test |
| `make quality` | Idle-trace replay through the whole block in Verilator, against the model's energy oracle |
| `make synth` | OpenROAD flow synthesis on ASAP7 and timing of the netlist at both corners |
| `make place` | Synthesis and placement with the flow's repair steps, then slow-corner timing with placement parasitics |
| `make pnr` | The whole flow to a routed block (not run for this release) |

Tests named in `dv/known_failures.txt` still run in `make test`. Their
failure is reported and does not fail the suite.

## Measured results

Each figure names the target that measured it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cell area, full configuration (RAMs as ASAP7 fakeram macros) | at most 40,000 um^2 | 11,406 um^2 | `make synth` |
| Worst slack at 480 MHz, slow corner, placed, ideal clocks: setup / hold | not negative | +173 / +34 ps | `make place` |
| Wake from clock gate to clock enable, L2 running and L2 clock gated | at most 6 cycles | 3 and 3 cycles | `make test` (`lat_clkgate`) |
| Controller overhead of a power-gated core exit beyond model delays, L2 running / L2 off / L2 and LLC off / L2, LLC and fabric off | at most 40 cycles | 14 / 22 / 30 / 38 cycles | `make test` (`lat_exit`) |
| Last gating decision with all 16 cores idle in one cycle, core / L2 | at most 96 cycles | 71 / 63 cycles | `make test` (`lat_decision`) |
| Decision quality, table mode energy over the oracle's: bimodal / bursty / uniform / timer | within 10 % on every family | +1.4 / +0.8 / +1.7 / +2.8 % | `make quality` |
| Decision quality, table mode energy over fixed-delay mode's: bimodal / bursty / uniform / timer | no worse on any family | -0.2 / +0.5 / -0.3 / -1.2 %, missed on bursty | `make quality` |
| Capping step response | within 3 % in 20 windows, 5 % overshoot | not built | none |

The test suite itself runs 10 unit testbenches and 22 top-level tests in
both simulators (`make test`: 60 passed, 0 failed, with the 4 known failures
below). `make mutants` kills 26 of the 30 mutants, with 2 equivalent ones
waived and 2 known survivors.

## Known issues

- The power estimate and the sensor front end have no committed unit
  testbench in this tree yet. The capping target has no
  figure. Design-review findings DR10, DR11 and S3 are rules in the
  specification without RTL.
- Decision quality misses "no worse than fixed-delay mode" on the bursty
  family by 0.5 % after two attempts (one fallback factor, then one per
  break-even kind). The per-kind factor also costs the timer family 2.7 %
  against the single factor. The figures and the energy model are in
  `doc/quality.rst`.
- The exit-overhead test holds every rail at the top VID. With a rail at its
  floor, an exit also waits for the regulator to climb and the PLL to relock.
  That wait is model delay, but the linear-delay method of the test cannot
  separate it from controller cycles, so that case has no overhead figure.
- No top-level test runs a wake from clock gate with the idle P-state
  enabled (design-review DR1). The DVFS unit test covers the vote rule.
- Mutants M04 and M08 survive. Both change the reset value of a register
  whose effect is masked while no context is idle after reset. They are not
  yet proved equivalent.
- The predictor's event tag is one bit. When a context has three idle events
  within one decision latency, a late decision can land on the third event,
  which is idle with the same tag.
- Timing of the synthesized netlist before placement (`make synth`) shows
  -750 ps of setup slack at the slow corner on unbuffered high-fanout nets
  in `pnc_idle_mon`. The flow's repair steps buffer them, and the placed
  figure above meets timing, but clock-tree and routed timing are not yet
  measured.
- `make pnr` (routing, both corners, gate-level simulation) has not been run.
  No coverage or formal target exists yet.
