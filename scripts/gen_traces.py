#!/usr/bin/env python3
# =============================================================================
# gen_traces.py : idle-trace families for decision-quality runs
# =============================================================================
"""Writes the four idle-trace families used by the decision-quality runs.

Every trace covers the 16 cores. Each line after the comment header is one
edge of one idle event:

    tick core edge armed deadline wake dirty

tick      time in time-base ticks (1 us), starting at START_TICK
core      core 0-15
edge      1 when the core enters WFI, 0 when it leaves
armed     1 when the core's wake timer is armed for this idle event
deadline  absolute tick of the timer deadline, 0 when not armed
wake      source that ends the event: 0 interrupt, 1 wake timer
dirty     dirty-line count of the core's cluster L2 at that tick

Entry and exit lines repeat the armed, deadline and wake fields of their event.
Lines are sorted by tick, exits ahead of entries within a tick, then by core.
The dirty count D of a cluster follows dD/dt = n w (1 - D/L) - r D/L, where n
is the number of its running cores, w their write rate, r the write-back rate
and L the L2 size in lines. Neither term exceeds CLK_PER_TICK lines per tick,
so an L2 model can follow the count at one step per control cycle.
"""

import argparse
import os
import shlex
import sys

import numpy as np

# =============================================================================
# Fixed parameters
# =============================================================================
N_CORE = 16
CORES_PER_CLUSTER = 4
N_CLUSTER = N_CORE // CORES_PER_CLUSTER
L2_LINES = 65536
CLK_PER_TICK = 480
START_TICK = 1000
MAX_IDLE = 60000
MAX_WRITE_RATE = 110
MAX_WRITEBACK_RATE = 400

WAKE_IRQ = 0
WAKE_TIMER = 1

SEED = {"bimodal": 1, "bursty": 2, "uniform": 3, "timer": 4}
LENGTH = {"bimodal": 240_000, "bursty": 80_000, "uniform": 300_000, "timer": 150_000}

# Per cluster: write rate w of a running core and write-back rate r, lines per tick
DIRTY_RATE = {
    "bimodal": ((20, 40), (20, 40), (20, 40), (20, 40)),
    "bursty":  ((30, 60), (30, 60), (30, 60), (30, 60)),
    "uniform": ((10, 30), (10, 30), (10, 30), (10, 30)),
    "timer":   ((1, 60), (10, 40), (40, 20), (100, 10)),
}


# =============================================================================
# Helpers
# =============================================================================
def lognormal(rng, median, sigma, low, high):
    value = rng.lognormal(np.log(median), sigma)
    return int(min(max(round(value), low), high))


def event(start, end, armed=0, deadline=0, wake=WAKE_IRQ):
    return {"start": start, "end": end, "armed": armed, "deadline": deadline, "wake": wake}


# =============================================================================
# Families
# =============================================================================
def bimodal(rng, length):
    """Interactive load: each core mixes short idles of tens of microseconds
    with long ones of milliseconds. A two-state Markov chain per core picks
    short or long, so runs of one kind repeat and a duration history carries
    information. Busy periods are log-normal around 200 us. Every wake is an
    interrupt and no timer is armed."""
    events = [[] for _ in range(N_CORE)]
    for core in range(N_CORE):
        stay = rng.uniform(0.70, 0.90)
        long_state = rng.random() < 0.5
        now = START_TICK + int(rng.integers(0, 500))
        while True:
            now += lognormal(rng, 200, 0.8, 5, 5000)
            if long_state:
                idle = lognormal(rng, 3000, 0.4, 500, 30000)
            else:
                idle = lognormal(rng, 15, 0.5, 2, 200)
            if now + idle > START_TICK + length:
                break
            events[core].append(event(now, now + idle))
            now += idle
            if rng.random() > stay:
                long_state = not long_state
    return events


def bursty(rng, length):
    """Storm load: each cluster alternates a storm phase, in which every core
    runs very short idles of 1 to 8 us between short bursts of work, with a
    quiet phase in which all four cores sleep for 5 to 40 ms, entering and
    leaving within a few tens of microseconds of each other. Storms test
    demotion, quiet phases give long core and cluster idle events. Every wake
    is an interrupt and no timer is armed."""
    events = [[] for _ in range(N_CORE)]
    for cluster in range(N_CLUSTER):
        now = START_TICK + int(rng.integers(0, 2000))
        while now < START_TICK + length:
            storm_end = now + int(rng.integers(200, 1000))
            for core in range(cluster * CORES_PER_CLUSTER, (cluster + 1) * CORES_PER_CLUSTER):
                t = now + int(rng.integers(0, 20))
                while True:
                    t += int(rng.integers(2, 21))
                    idle = int(rng.integers(1, 9))
                    if t + idle >= storm_end:
                        break
                    events[core].append(event(t, t + idle))
                    t += idle
            quiet = lognormal(rng, 10000, 0.6, 5000, 40000)
            quiet_start = storm_end + int(rng.integers(50, 400))
            quiet_end = quiet_start + quiet
            for core in range(cluster * CORES_PER_CLUSTER, (cluster + 1) * CORES_PER_CLUSTER):
                start = quiet_start + int(rng.integers(0, 50))
                end = quiet_end + int(rng.integers(0, 200))
                if end <= START_TICK + length:
                    events[core].append(event(start, end))
            now = quiet_end + 200 + int(rng.integers(100, 2000))
    return events


def uniform(rng, length):
    """Memoryless load: idle durations uniform over 1 us to 5 ms and busy
    periods uniform over 1 us to 1 ms, independent from event to event and
    from core to core. No predictor can beat the mean here. Every wake is an
    interrupt and no timer is armed."""
    events = [[] for _ in range(N_CORE)]
    for core in range(N_CORE):
        now = START_TICK + int(rng.integers(0, 500))
        while True:
            now += int(rng.integers(1, 1001))
            idle = int(rng.integers(1, 5001))
            if now + idle > START_TICK + length:
                break
            events[core].append(event(now, now + idle))
            now += idle
    return events


def timer(rng, length):
    """Periodic load with armed wake timers and varied L2 dirtiness. Armed
    cores work at the start of each period and sleep with the timer armed for
    the next period boundary; an interrupt ends some sleeps early. Cluster 0
    has four cores on one period (all armed), cluster 1 has cores 4 and 5
    armed and cores 6 and 7 interrupt-driven (some armed), cluster 2 mixes
    periods with frequent early wakes and cluster 3 shares one period. Write
    rates rise from almost clean in cluster 0 to heavily dirty in cluster 3."""
    periods = (1000, 1000, 1000, 1000,
               2000, 500, None, None,
               500, 1000, 2000, 4000,
               2000, 2000, 2000, 2000)
    early = (0.05, 0.30, 0.30, 0.10)
    events = [[] for _ in range(N_CORE)]
    for core in range(N_CORE):
        period = periods[core]
        cluster = core // CORES_PER_CLUSTER
        if period is None:
            now = START_TICK + int(rng.integers(0, 500))
            while True:
                now += lognormal(rng, 300, 0.7, 5, 4000)
                idle = lognormal(rng, 400, 1.2, 2, 20000)
                if now + idle > START_TICK + length:
                    break
                events[core].append(event(now, now + idle))
                now += idle
            continue
        boundary = START_TICK + period
        while boundary + period <= START_TICK + length:
            start = boundary + int(rng.integers(20, max(21, int(0.3 * period))))
            deadline = boundary + period
            if rng.random() < early[cluster]:
                end = int(rng.integers(start + 1, deadline))
                wake = WAKE_IRQ
            else:
                end = deadline
                wake = WAKE_TIMER
            events[core].append(event(start, end, 1, deadline, wake))
            boundary = deadline
    return events


FAMILIES = {"bimodal": bimodal, "bursty": bursty, "uniform": uniform, "timer": timer}


# =============================================================================
# Dirty count and output
# =============================================================================
def dirty_counts(rng, events, rates, length):
    """Dirty count of each cluster at every edge tick of its cores."""
    counts = {}
    for cluster in range(N_CLUSTER):
        cores = range(cluster * CORES_PER_CLUSTER, (cluster + 1) * CORES_PER_CLUSTER)
        write, writeback = rates[cluster]
        edges = []
        for core in cores:
            for ev in events[core]:
                edges.append((ev["start"], -1))
                edges.append((ev["end"], +1))
        edges.sort()
        running = CORES_PER_CLUSTER
        level = float(rng.integers(0, L2_LINES // 4))
        last = START_TICK
        for tick, delta in edges:
            inflow = running * write
            decay = (inflow + writeback) / L2_LINES
            target = inflow / decay
            level = target + (level - target) * np.exp(-decay * (tick - last))
            counts[(cluster, tick)] = int(round(level))
            running += delta
            last = tick
    return counts


def write_trace(path, family, command, events, counts):
    lines = []
    for core in range(N_CORE):
        cluster = core // CORES_PER_CLUSTER
        for ev in events[core]:
            for edge, tick in ((1, ev["start"]), (0, ev["end"])):
                lines.append((tick, edge, core, ev["armed"], ev["deadline"], ev["wake"],
                              counts[(cluster, tick)]))
    lines.sort()
    with open(path, "w") as out:
        out.write(f"# Generated by scripts/gen_traces.py: {command}\n")
        out.write(f"# family {family} seed {SEED[family]}: "
                  "tick core edge armed deadline wake dirty\n")
        for tick, edge, core, armed, deadline, wake, dirty in lines:
            out.write(f"{tick} {core} {edge} {armed} {deadline} {wake} {dirty}\n")
    return len(lines)


def check(events, counts):
    for core in range(N_CORE):
        last_end = 0
        for ev in events[core]:
            assert last_end < ev["start"] < ev["end"] <= ev["start"] + MAX_IDLE
            if ev["armed"]:
                assert ev["start"] < ev["deadline"] and ev["end"] <= ev["deadline"]
                assert (ev["wake"] == WAKE_TIMER) == (ev["end"] == ev["deadline"])
            last_end = ev["end"]
    for cluster in range(N_CLUSTER):
        ticks = sorted(t for (c, t) in counts if c == cluster)
        for a, b in zip(ticks, ticks[1:]):
            step = abs(counts[(cluster, b)] - counts[(cluster, a)])
            assert step <= CLK_PER_TICK * (b - a), (cluster, a, b)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases", help="output directory")
    parser.add_argument("--family", choices=sorted(FAMILIES), action="append",
                        help="family to write (default: all)")
    args = parser.parse_args()
    command = "python3 " + " ".join(shlex.quote(arg) for arg in sys.argv)
    for rates in DIRTY_RATE.values():
        assert all(w <= MAX_WRITE_RATE and r <= MAX_WRITEBACK_RATE for w, r in rates)

    os.makedirs(args.out, exist_ok=True)
    for family in args.family or sorted(FAMILIES):
        rng = np.random.default_rng(SEED[family])
        events = FAMILIES[family](rng, LENGTH[family])
        counts = dirty_counts(rng, events, DIRTY_RATE[family], LENGTH[family])
        check(events, counts)
        path = os.path.join(args.out, f"trace_{family}.txt")
        count = write_trace(path, family, command, events, counts)
        print(f"{path}: {count} lines, {os.path.getsize(path)} bytes")


if __name__ == "__main__":
    main()
