#!/usr/bin/env bash
# =============================================================================
# coverage.sh : RTL coverage and test plan cover points of the test suite
# =============================================================================
# usage: coverage.sh BUILD_DIR TEST_DIR
# The data are those of the Verilator runs of scripts/run_tests.sh in
# TEST_DIR, whose builds carry line, branch and cover-point coverage. When
# TEST_DIR holds no finished suite with Verilator runs, newer than every
# source file, the Verilator half of the suite is run there first. Every
# passing Verilator run must have left its data, and a failing run that is
# not in dv/known_failures.txt fails the target. Verilator leaves the code
# between the coverage_off and coverage_on pragmas of the RTL out of the
# data, and each such region is listed with its reason. The target fails
# below COV_MIN percent of lines or branches, or when a cover point of
# dv/top/pnc_cover.sv is not hit and not listed as cover/LABEL in
# dv/known_failures.txt.
set -u
out=$1
test=$2
min=${COV_MIN:-90}
known=dv/known_failures.txt

# Every entry of the known failures must be top/TEST, unit/UNIT or
# cover/LABEL followed by its reason, or it could match nothing
bad_known=$(grep -vE '^\s*(#|$)' "$known" | grep -vE '^(top|unit|cover)/[A-Za-z0-9_]+[[:space:]]+[^[:space:]]')
[ -z "$bad_known" ] || { echo "$known: not an entry of the form id reason: $bad_known"; exit 1; }

rm -rf "$out"
mkdir -p "$out"

# -----------------------------------------------------------------------------
# Excluded regions
# -----------------------------------------------------------------------------
# Every coverage_off pragma needs its coverage_on further down the same file,
# and a reason in the comment lines directly above it or after it on its own
# line. Verilator reads a comment that begins with its name as a pragma, so a
# misspelt one fails the build rather than passing silently.
python3 - rtl/*.sv* >"$out/excluded.txt" <<'EOF' || exit 1
import re, sys
pragma = re.compile(r"(//|/\*)\s*verilator\s+(coverage_\w+)(.*)", re.I)
comment = re.compile(r"\s*//(?!\s*[=-]{8})\s*(.*)")
failed = 0
for name in sys.argv[1:]:
    lines = open(name).read().split("\n")
    start = None
    for number, text in enumerate(lines, 1):
        m = pragma.search(text)
        if not m:
            continue
        kind = m.group(2).lower()
        if kind not in ("coverage_off", "coverage_on"):
            print(f"{name}:{number}: {kind} is not listed, use coverage_off and coverage_on",
                  file=sys.stderr)
            failed = 1
        elif kind == "coverage_off" and start is None:
            reason = re.sub(r"^\s*\*/\s*(//)?\s*", "", m.group(3)).strip()
            above = number - 1
            while not reason and above >= 1 and comment.match(lines[above - 1]) \
                    and not pragma.search(lines[above - 1]):
                above -= 1
            if not reason:
                reason = " ".join(comment.match(line).group(1) for line in lines[above:number - 1])
            start = (number, reason)
        elif kind == "coverage_on" and start is not None:
            if not start[1]:
                print(f"{name}:{start[0]}: coverage_off without a reason", file=sys.stderr)
                failed = 1
            span = f"{start[0] + 1}" + (f"-{number - 1}" if number - 1 > start[0] + 1 else "")
            print(f"{name}\t{span}\t{start[1]}")
            start = None
        else:
            print(f"{name}:{number}: {kind} out of order", file=sys.stderr)
            failed = 1
    if start is not None:
        print(f"{name}:{start[0]}: coverage_off without its coverage_on", file=sys.stderr)
        failed = 1
sys.exit(failed)
EOF

# -----------------------------------------------------------------------------
# Test runs
# -----------------------------------------------------------------------------
stale=1
if grep -q '^STATUS [^ ]* verilator ' "$test/results.txt" 2>/dev/null; then
  stale=$(find rtl dv scripts Makefile -newer "$test/results.txt" -type f | head -1 | wc -l)
fi
if [ "$stale" != 0 ]; then
  echo "coverage: no suite in $test newer than the sources, running the Verilator tests"
  TEST_SIMS=verilator SIM_COVERAGE=1 scripts/run_tests.sh "$test"
fi
[ -f "$test/results.txt" ] || { echo "coverage: no test results"; exit 1; }

# -----------------------------------------------------------------------------
# Data of the Verilator runs
# -----------------------------------------------------------------------------
bad=0 merged=() tops=()
while read -r _ id sim rc; do
  [ "$sim" = verilator ] || continue
  case "$id" in
    top/*) data="$test/top-verilator/${id#top/}.dat" ;;
    unit/*) data="$test/unit-${id#unit/}-verilator/run.dat" ;;
    *) echo "coverage: unknown run $id"; exit 1 ;;
  esac
  if [ "$rc" != 0 ]; then
    if grep -qE "^$id( |$)" "$known"; then
      echo "known failure, not merged: $id"
      continue
    fi
    echo "FAIL $id"
    bad=1
    continue
  fi
  [ -s "$data" ] || { echo "FAIL $id: no coverage data"; bad=1; continue; }
  merged+=("$data")
  case "$id" in top/*) tops+=("$data") ;; esac
done < <(grep '^STATUS ' "$test/results.txt")
[ ${#tops[@]} -gt 0 ] || { echo "coverage: no top-level data"; exit 1; }
[ ${#merged[@]} -gt ${#tops[@]} ] || { echo "coverage: no unit data"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${merged[@]}" || exit 1
verilator_coverage --write "$out/merged_top.dat" "${tops[@]}" || exit 1
verilator_coverage --annotate-min 1 --annotate "$out/annotated" "$out/merged.dat" >/dev/null || exit 1

# -----------------------------------------------------------------------------
# Per-file tables
# -----------------------------------------------------------------------------
# A source line or branch counts once over every instance of its module, and
# is hit when any instance hit it. The second table takes the top-level runs
# alone.
per_file() {
  python3 - "$1" rtl/pnc.f "$2" "$3" "$out/excluded.txt" "$5" >"$4" <<'EOF'
import re, sys
excluded = {}
for row in open(sys.argv[5]):
    name, lines, _ = row.split("\t", 2)
    first, _, last = lines.partition("-")
    excluded.setdefault(name, set()).update(range(int(first), int(last or first) + 1))
hits = {}
for row in open(sys.argv[1], encoding="latin-1"):
    m = re.match(r"C '(.*)' (\d+)$", row.strip())
    if not m:
        continue
    key = dict(field.split("\x02", 1) for field in m.group(1).split("\x01")[1:])
    if key.get("t") not in ("line", "branch") or not key["f"].startswith("rtl/"):
        continue
    if key["t"] == "line":
        points = []
        for span in key.get("S", key["l"]).split(","):
            first, _, last = span.partition("-")
            points += [(key["f"], "line", line) for line in range(int(first), int(last or first) + 1)]
    else:
        points = [(key["f"], "branch", int(key["l"]), key.get("n"), key.get("o"))]
    for point in points:
        # A point inside a region means that its pragma did not take
        if point[2] in excluded.get(point[0], ()):
            sys.exit(f"coverage point inside an excluded region: {point[0]}:{point[2]}")
        hits[point] = hits.get(point, 0) + int(m.group(2))
table = {}
for (name, kind, *_), count in hits.items():
    row = table.setdefault(name, {"line": [0, 0], "branch": [0, 0]})
    row[kind][0] += count > 0
    row[kind][1] += 1
def cell(hit, total):
    pct = f"{100 * hit / total:.1f}" if total else "-"
    return f"{hit:6d}/{total:<6d} {pct:>6}"
print(f"RTL line and branch coverage over {sys.argv[3]} passing Verilator runs{sys.argv[6]},")
regions = sum(1 for _ in open(sys.argv[5]))
print(f"without the {regions} regions between coverage pragmas listed below\n")
print(f"{'File':<26} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
total = {"line": [0, 0], "branch": [0, 0]}
for name in open(sys.argv[2]).read().split():
    row = table.get(name, {"line": [0, 0], "branch": [0, 0]})
    print(f"{name:<26} {cell(*row['line'])} {cell(*row['branch'])}")
    for kind in total:
        total[kind][0] += row[kind][0]
        total[kind][1] += row[kind][1]
print(f"{'total':<26} {cell(*total['line'])} {cell(*total['branch'])}")
with open(sys.argv[4], "w") as missed:
    for point in sorted((p for p, count in hits.items() if count == 0), key=lambda p: (p[0], p[2], p[1])):
        print(point[0], point[2], *point[1:2], *point[4:], file=missed)
EOF
}
per_file "$out/merged.dat" ${#merged[@]} "$out/uncovered.txt" "$out/summary.txt" "" || exit 1
per_file "$out/merged_top.dat" ${#tops[@]} "$out/uncovered_top.txt" "$out/summary_top.txt" \
  " of top-level tests" || exit 1
cat "$out/summary.txt"
echo
cat "$out/summary_top.txt"
echo
awk -F '\t' 'BEGIN { printf "%-24s %-9s %s\n", "Excluded region", "Lines", "Reason" }
  { printf "%-24s %-9s %s\n", substr($1, 5), $2, $3 }' "$out/excluded.txt"
echo

# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
# Every cover property of dv/top/pnc_cover.sv with its hit count over the
# top-level runs, by label. Verilator merges the points of a generate loop,
# so each point there is written out on its own.
python3 - "$out/merged_top.dat" dv/top/pnc_cover.sv "$known" >"$out/cover_points.txt" <<'EOF'
import re, sys
counts = {}
for row in open(sys.argv[1], encoding="latin-1"):
    m = re.match(r"C '(.*)' (\d+)$", row.strip())
    if not m:
        continue
    key = dict(field.split("\x02", 1) for field in m.group(1).split("\x01")[1:])
    if key.get("t") != "user" or not key.get("f", "").endswith(sys.argv[2]):
        continue
    label = key.get("o", "?")
    counts[label] = counts.get(label, 0) + int(m.group(2))
known = {}
for row in open(sys.argv[3]):
    if row.startswith("cover/"):
        name, *reason = row.split(None, 1)
        known[name[len("cover/"):]] = " ".join(reason).strip()
if not counts:
    print("no cover points in the data")
    sys.exit(1)
width = max(map(len, counts))
print(f"{'Cover point':<{width}} {'Hits':>8}  Status")
failed = 0
for label in sorted(counts, key=lambda l: [int(x) if x.isdigit() else x for x in re.split(r"(\d+)", l)]):
    hits = counts[label]
    if hits:
        status = "hit" if label not in known else "hit, listed as a known miss"
    elif label in known:
        status = "known miss: " + known[label]
    else:
        status = "NOT HIT"
        failed += 1
    print(f"{label:<{width}} {hits:>8}  {status}")
for label in sorted(set(known) - set(counts)):
    print(f"{label:<{width}} {'-':>8}  listed in {sys.argv[3]} but not a cover point")
    failed += 1
print(f"\n{len(counts)} cover points, {sum(1 for c in counts.values() if c)} hit, {failed} failed")
sys.exit(1 if failed else 0)
EOF
cover_rc=$?
cat "$out/cover_points.txt"

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
read -r line_pct branch_pct < <(awk '$1 == "total" { print $3, $5 }' "$out/summary.txt")
[ -n "${line_pct:-}" ] && [ "$line_pct" != - ] || { echo "coverage: no RTL data"; exit 1; }
if awk -v l="$line_pct" -v b="$branch_pct" -v m="$min" 'BEGIN { exit !(l < m || b < m) }'; then
  echo "coverage: below the target of $min % of lines and branches"
  bad=1
fi
[ "$cover_rc" -eq 0 ] || { echo "coverage: a cover point is not hit"; bad=1; }
[ "$bad" -eq 0 ]
