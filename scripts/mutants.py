#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Draw one-line faults into dv/mutants/table.tsv, or run the table.

draw: candidate lines are listed per unit, shuffled once with shuf from a
fixed random source, and each drawn line gets the first operator of the fixed
list that applies to it. With --since, only lines added or changed since that
commit are candidates, so a change draws its rows on its own lines. Rows are
only ever appended.

run: each row is applied to a copy of rtl/ and its test is run on the copy,
first in Icarus and, only when Icarus does not kill it, in Verilator. The
mutant is killed when the test fails in simulation in either simulator (a
check, an assertion or the cycle watchdog). A run stops at its first failing
check, because that alone decides the row. A build error or a time-out
(CPU_LIMIT seconds in one process, or WALL_LIMIT for the run) is not a kill:
in Icarus the row goes on to Verilator, and in Verilator it fails the run.
A survivor whose status starts with "equivalent: proved" (an eqy proof by
scripts/mutant_equiv.sh) is resolved. A row proved by a miter (its status
names "mutant_equiv.sh --miter") runs that proof again after Icarus instead
of Verilator, and only a passing proof resolves it. Any other proved row is
not rebuilt in Verilator when it survives Icarus and no file that its proof
read (its module, the modules below it and the package) has changed since
the commit that the status names ("on the files of commit ...") or else
since the commit that recorded the proof; otherwise it runs in Verilator like
any other row.
A survivor whose status starts with "waived" (at most two, each with its
reason) or "known survivor" is reported but does not fail the run. A killed
row counts as killed whatever its status says.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/table.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]
MAX_WAIVED = 2

# Run limits. A hung simulation spins in one process, so the limit is on CPU
# seconds per process, which a loaded machine does not run out; the
# wall-clock limit only backs it up.
CPU_LIMIT = 900
WALL_LIMIT = 4 * 3600

# Fixed operator list: (name, pattern, replacement, kind)
OPERATORS = [
    ("eq-to-ne", r"==", "!=", "control"),
    ("ne-to-eq", r"!=", "==", "control"),
    ("and-to-or", r"&&", "||", "control"),
    ("or-to-and", r"\|\|", "&&", "control"),
    ("one-to-zero", r"1'b1", "1'b0", "control"),
    ("zero-to-one", r"1'b0", "1'b1", "control"),
    ("drop-not", r"!(?=[a-z_(])", "", "control"),
    ("ge-to-gt", r">=", ">", "datapath"),
    ("gt-to-ge", r" > ", " >= ", "datapath"),
    ("lt-to-le", r" < ", " <= ", "datapath"),
    ("add-to-sub", r" \+ ", " - ", "datapath"),
    ("sub-to-add", r" - ", " + ", "datapath"),
    ("shl-to-shr", r"<<", ">>", "datapath"),
    ("shr-to-shl", r">>", "<<", "datapath"),
    ("bitand-to-or", r" & ", " | ", "datapath"),
    ("bitor-to-and", r" \| ", " & ", "datapath"),
]

# Unit of each RTL file and the test that runs against it
UNITS = {
    "pnc_regs": ("rtl/pnc_regs.sv", "unit/regs"),
    "pnc_regs_log": ("rtl/pnc_regs_log.sv", "unit/regs"),
    "pnc_rst_clk": ("rtl/pnc_rst_clk.sv", "unit/rst_clk"),
    "pnc_aon": ("rtl/pnc_aon.sv", "unit/rst_clk"),
    "pnc_timers": ("rtl/pnc_timers.sv", "unit/rst_clk"),
    "pnc_idle_mon": ("rtl/pnc_idle_mon.sv", "unit/idle_mon"),
    "pnc_predict": ("rtl/pnc_predict.sv", "unit/predict"),
    "pnc_pattern_table": ("rtl/pnc_pattern_table.sv", "unit/predict"),
    "pnc_predict_depth": ("rtl/pnc_predict_depth.sv", "unit/predict"),
    "pnc_datapath": ("rtl/pnc_datapath.sv", "unit/breakeven"),
    "pnc_breakeven": ("rtl/pnc_breakeven.sv", "unit/breakeven"),
    "pnc_flush_if": ("rtl/pnc_flush_if.sv", "unit/flush_if"),
    "pnc_domain_seq": ("rtl/pnc_domain_seq.sv", "unit/domain_seq"),
    "pnc_seq_timer": ("rtl/pnc_seq_timer.sv", "unit/domain_seq"),
    "pnc_seq_event": ("rtl/pnc_seq_event.sv", "unit/domain_seq"),
    "pnc_seq_ret": ("rtl/pnc_seq_ret.sv", "unit/domain_seq"),
    "pnc_rush_arb": ("rtl/pnc_rush_arb.sv", "unit/dep"),
    "pnc_dep": ("rtl/pnc_dep.sv", "unit/dep"),
    "pnc_dvfs": ("rtl/pnc_dvfs.sv", "unit/dvfs"),
    "pnc_dvfs_rail": ("rtl/pnc_dvfs_rail.sv", "unit/dvfs"),
    "pnc_sensor": ("rtl/pnc_sensor.sv", "unit/sensor"),
    "pnc_power_est": ("rtl/pnc_power_est.sv", "unit/power_est"),
    "pnc_est_count": ("rtl/pnc_est_count.sv", "unit/power_est"),
    "pnc_est_energy": ("rtl/pnc_est_energy.sv", "unit/power_est"),
    "pnc_cap": ("rtl/pnc_cap.sv", "unit/cap"),
    "pnc_cap_pi": ("rtl/pnc_cap_pi.sv", "unit/cap"),
    "pnc_cap_therm": ("rtl/pnc_cap_therm.sv", "unit/cap"),
    "pnc_cap_throttle": ("rtl/pnc_cap_throttle.sv", "unit/cap"),
    "pnc_pkg_seq": ("rtl/pnc_pkg_seq.sv", "unit/pkg_seq"),
}

SKIP = re.compile(r"^\s*(//|`|module|endmodule|import|parameter|localparam|input|output|"
                  r"logic|typedef|assert|cover|assume|property|endproperty|for|end|begin|"
                  r"case|default|\$)")


def logic_lines(path):
    """Lines of synthesizable logic: before the assertion section, not declarations."""
    out = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if "ifndef SYNTHESIS" in text:
                break
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            out.append((number, code.rstrip("\n")))
    return out


def mutate(code):
    for name, pattern, replacement, kind in OPERATORS:
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1), kind
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to a copy of rtl/ by "
                     "scripts/mutants.py, never to the product.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def added_lines(path, since):
    """Line numbers of path that are new or changed since the commit since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(start)
        numbers.update(range(first, first + (1 if count == "" else int(count))))
    return numbers


def draw(args):
    rows = [r for r in read_table()]
    taken = {(r["file"], r["line"]) for r in rows}
    candidates = []
    for unit in args.units:
        path, test = UNITS[unit]
        fresh = added_lines(path, args.since) if args.since else None
        for number, code in logic_lines(path):
            if (path, str(number)) in taken or (fresh is not None and number not in fresh):
                continue
            found = mutate(code)
            if found:
                candidates.append(f"{unit}\t{path}\t{number}\t{found[2]}")
    shuffled = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {args.seed})"],
        input="\n".join(candidates) + "\n", capture_output=True, text=True, check=True
    ).stdout.split("\n")
    per_kind = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    # A dropped row leaves its id unused, so new ids follow the highest one
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for entry in shuffled:
        if not entry or per_kind.get(entry.split("\t")[3], 0) == 0:
            continue
        unit, path, number, kind = entry.split("\t")
        code = open(path).read().split("\n")[int(number) - 1]
        _, new, kind = mutate(code.split("//")[0])
        per_kind[kind] -= 1
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number,
                     "kind": kind, "old": code.strip(), "new": new.strip(),
                     "test": UNITS[unit][1], "status": "not run"})
        next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE}")


def run_test(root, test, sim):
    """Run the row's test on the copy, stopped at its first failing check, which decides
    the row. Returns (failed, build failed, timed out, CPU seconds)."""
    kind, name = test.split("/")
    if kind != "unit":
        raise SystemExit(f"unsupported test {test}")
    cmd = ["bash", "-c", f'ulimit -t {CPU_LIMIT} && exec "$@"', "limit", "scripts/sim.sh", sim,
           f"dv/unit/{name}/files.f", f"tb_{name}", f"build/{sim}"]
    env = dict(os.environ, SIM_JOBS="2", SIM_STOP_ON_FAIL="1", SIM_COVERAGE="0",
               CCACHE_DIR=os.path.abspath("build/ccache"))
    with open(f"{root}/{sim}.out", "w") as output:
        proc = subprocess.Popen(cmd, cwd=root, env=env, stdout=output, stderr=subprocess.STDOUT,
                                start_new_session=True)

    # The process is reaped here rather than by subprocess, for its CPU time
    deadline = time.monotonic() + WALL_LIMIT
    timed_out = False
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            break
        if time.monotonic() > deadline and not timed_out:
            os.killpg(proc.pid, 9)
            timed_out = True
        time.sleep(0.5)
    proc.returncode = os.waitstatus_to_exitcode(status)
    output = open(f"{root}/{sim}.out").read()

    # A simulator ended by the CPU limit (SIGXCPU, then SIGKILL) has timed out
    if re.search(r"rc=(152|137)\s*$", output):
        timed_out = True
    return (proc.returncode != 0, "BUILD FAILED" in output, timed_out,
            usage.ru_utime + usage.ru_stime)


def proof_files(path, seen=None):
    """The file of a proved module, the files of the modules it instantiates, and the package."""
    seen = seen if seen is not None else {"rtl/pnc_pkg.sv"}
    seen.add(path)
    for name in re.findall(r"^\s*(pnc_\w+)\s*(?:#|u_)", open(path).read(), re.M):
        child = f"rtl/{name}.sv"
        if os.path.exists(child) and child not in seen:
            proof_files(child, seen)
    return sorted(seen)


def proof_stands(row):
    """True when no file that an equivalent row's eqy proof read has changed since the
    commit that the status names as proved, or else since the commit that recorded the
    proof in the row's status."""
    named = re.search(r"on the files of commit ([0-9a-f]{7,40})", row["status"])
    if named:
        commit = named.group(1)
    else:
        found = subprocess.run(["git", "log", "-1", "--format=%H", "-S", row["status"], "--",
                                TABLE], capture_output=True, text=True)
        commit = found.stdout.strip() if found.returncode == 0 else ""
    if not commit:
        return False, "commit of the proof not found"
    files = proof_files(row["file"])
    same = subprocess.run(["git", "diff", "--quiet", commit, "--"] + files)
    if same.returncode != 0:
        return False, f"changed since the proof in {commit[:8]}"
    return True, f"proof of {commit[:8]} stands, {' '.join(files)} unchanged, not rebuilt in Verilator"


def run_row(row):
    """Apply one row and time it; return (id, outcome, detail)."""
    start = time.monotonic()
    ident, outcome, detail, cpu = apply_and_run(row)
    return ident, outcome, f"{detail}, {time.monotonic() - start:.0f} s wall, {cpu:.0f} s CPU"


def write_mutant(row, path):
    """Write the row's file with its one line changed to path; False if the line is gone."""
    lines = open(row["file"]).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line that moved is found by its text; a line that is gone or
        # no longer unique breaks the row.
        found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return False
        index = found[0]
    lines[index] = lines[index].replace(row["old"], row["new"])
    open(path, "w").write("\n".join(lines))
    return True


def apply(args):
    """Write the mutated file of one row, for scripts/mutant_equiv.sh."""
    row = next((r for r in read_table() if r["id"] == args.id), None)
    if row is None or not write_mutant(row, args.out):
        print(f"row {args.id} not found or its line is gone")
        return 1
    return 0


def miter_proof(row):
    """Run the row's miter proof again; returns (outcome, detail)."""
    proof = subprocess.run(["scripts/mutant_equiv.sh", "--miter", row["id"]],
                           capture_output=True, text=True)
    lines = proof.stdout.strip().split("\n")
    if proof.returncode == 0 and lines[-1] == f"EQUIVALENT {row['id']}":
        return "equivalent", f"miter proof passed ({lines[-2] if len(lines) > 1 else ''})"
    return "unproved", f"miter proof failed: {' / '.join(lines[-3:])}"


def apply_and_run(row):
    """Apply one row to a copy of rtl/ and run its test; return (id, outcome, detail, CPU s)."""
    root = os.path.abspath(f"build/mutants/{row['id']}")
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    shutil.copytree("rtl", f"{root}/rtl")
    for link in ("dv", "scripts"):
        os.symlink(os.path.abspath(link), f"{root}/{link}")
    if not write_mutant(row, f"{root}/{row['file']}"):
        return row["id"], "broken", f"line gone: {row['file']}:{row['line']}", 0.0

    # Icarus builds in seconds, so it goes first
    failed, build_failed, timed_out, cpu = run_test(root, row["test"], "icarus")
    if failed and not build_failed and not timed_out:
        return row["id"], "killed", f"{row['test']} (icarus)", cpu
    if row["status"].startswith("equivalent: proved") and "mutant_equiv.sh --miter" in row["status"]:
        return (row["id"],) + miter_proof(row) + (cpu,)
    if row["status"].startswith("equivalent: proved"):
        stands, detail = proof_stands(row)
        if stands:
            return row["id"], "equivalent", detail, cpu
    failed, build_failed, timed_out, more = run_test(root, row["test"], "verilator")
    cpu += more
    if timed_out:
        return row["id"], "broken", "time-out (not a kill)", cpu
    if build_failed:
        return row["id"], "broken", "build failed (not a kill)", cpu
    if failed:
        return row["id"], "killed", f"{row['test']} (verilator)", cpu
    return row["id"], "survived", f"{row['file']}:{row['line']} {row['new']}", cpu


def run(args):
    rows = read_table()
    selected = [r for r in rows if r["test"] in args.tests or not args.tests]
    # Rows that survived last time run their whole test, so they start first
    selected.sort(key=lambda r: r["status"] == "killed")
    workers = len(os.sched_getaffinity(0))
    outcomes = {"killed": 0, "survived": 0, "broken": 0, "equivalent": 0, "waived": 0,
                "known": 0, "unproved": 0}
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        for ident, outcome, detail in pool.map(run_row, selected):
            row = next(r for r in selected if r["id"] == ident)
            if outcome == "survived" and row["status"].startswith("equivalent: proved"):
                outcome = "equivalent"
            elif outcome == "survived" and row["status"].startswith("waived"):
                outcome = "waived"
            elif outcome == "survived" and row["status"].startswith("known survivor"):
                outcome = "known"
            outcomes[outcome] += 1
            print(f"{ident} {outcome}: {detail}")
    print(f"proved equivalent: {outcomes['equivalent']}, waived survivors: "
          f"{outcomes['waived']}, known survivors: {outcomes['known']}")

    # The waiver limit holds over the whole table, whichever rows ran
    waived = [r["id"] for r in rows if r["status"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        print(f"more than {MAX_WAIVED} waived rows: {' '.join(waived)}")
    failed = outcomes["survived"] + outcomes["broken"] + outcomes["unproved"]
    passed = outcomes["killed"] + outcomes["equivalent"] + outcomes["waived"]
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed or len(waived) > MAX_WAIVED else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", default="panacade")
    p_draw.add_argument("--since", help="draw only on lines added or changed since this commit")
    p_draw.add_argument("units", nargs="+")
    p_run = sub.add_parser("run")
    p_run.add_argument("tests", nargs="*")
    p_apply = sub.add_parser("apply")
    p_apply.add_argument("id")
    p_apply.add_argument("out")
    args = parser.parse_args()
    sys.exit({"draw": draw, "run": run, "apply": apply}[args.command](args))


if __name__ == "__main__":
    main()
