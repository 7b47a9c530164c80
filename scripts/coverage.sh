#!/usr/bin/env bash
# =============================================================================
# coverage.sh : RTL line and branch coverage over the test suite
# =============================================================================
# usage: coverage.sh BUILD_DIR
# Every unit testbench and the top-level tests of dv/top/tests.list, less
# those of top_skip below, run once in Verilator with line and branch
# coverage of the RTL. A run that fails and is not in dv/known_failures.txt,
# a build that fails, a passing run without coverage data or a total below
# COV_MIN percent fails the target. The lines of dv/coverage_exclude.txt are
# left out of the table, each with its reason. COV_JOBS sets the parallel
# runs and COV_REUSE=1 keeps existing builds.
set -u
out=$1
jobs=${COV_JOBS:-4}
min=${COV_MIN:-90}
known=dv/known_failures.txt
exclude=dv/coverage_exclude.txt

# Top-level tests left out: the two long capping runs take over 8 minutes
# each without coverage, and cap_step_reset_limit runs the same loop; the
# soak seeds are known failures.
top_skip="cap_step cap_relock_traffic rand_soak112 rand_soak115"

[ "${COV_REUSE:-0}" = 1 ] || rm -rf "$out"
rm -rf "$out/data" "$out/annotated"
mkdir -p "$out/data"

# Only the RTL is instrumented, which keeps the testbench code out of the
# build
cat >"$out/rtl_only.vlt" <<'VLT'
`verilator_config
coverage_off -file "dv/*"
VLT

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
builds="$out/builds.txt"
: >"$builds"
echo "tb_top dv/top/files.f $out/top" >>"$builds"
for dir in dv/unit/*/; do
  [ -f "$dir/files.f" ] || continue
  unit=$(basename "$dir")
  echo "tb_$unit $dir/files.f $out/unit-$unit" >>"$builds"
done

# The top-level build uses the C++ settings of scripts/sim.sh and reports
# its peak memory in its log.
build_one() {
  top=$1 filelist=$2 build=$3
  [ "${COV_REUSE:-0}" = 1 ] && [ -x "$build/obj/V$top" ] && { echo "BUILT $top"; return 0; }
  mkdir -p "$build"
  if /usr/bin/time -v verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 --x-assign unique --x-initial unique -j 4 --coverage-line \
    --output-split 10000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    -Irtl --top-module "$top" -Mdir "$build/obj" "$COV_VLT" -f "$filelist" \
    >"$build/build.log" 2>&1; then
    echo "BUILT $top $(sed -n 's/.*Maximum resident set size (kbytes): //p' "$build/build.log") kB"
  else
    tail -20 "$build/build.log"
    echo "BUILD FAILED $top"
  fi
}
export -f build_one
export COV_VLT="$out/rtl_only.vlt"

# The top-level build is the longest, so it starts first, and the unit
# builds share the remaining jobs
build_one tb_top dv/top/files.f "$out/top" >"$out/builds-top.log" &
grep -v '^tb_top ' "$builds" | xargs -P "$jobs" -L 1 bash -c 'build_one "$@"' _ >"$out/builds-unit.log"
wait
cat "$out/builds-top.log" "$out/builds-unit.log" >"$out/builds.log"
grep -v '^BUILT ' "$out/builds.log"
grep '^BUILT tb_top ' "$out/builds.log"

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
runs="$out/runs.txt"
: >"$runs"
while read -r top filelist build; do
  if [ "$top" = tb_top ]; then
    for t in $(grep -v '^\s*#' dv/top/tests.list | grep -v '^\s*$' \
      | grep -vxF -f <(printf '%s\n' $top_skip)); do
      echo "top/$t $filelist $top $build $t.log +TEST=$t" >>"$runs"
    done
  else
    echo "unit/${top#tb_} $filelist $top $build run.log" >>"$runs"
  fi
done <"$builds"

run_one() {
  id=$1 filelist=$2 top=$3 build=$4 log=$5
  shift 5
  data="$COV_DATA/${id//\//-}.dat"
  [ -x "$build/obj/V$top" ] || { echo "FAIL $top: no build"; return 1; }
  SIM_REUSE=1 SIM_LOG="$log" scripts/sim.sh verilator "$filelist" "$top" "$build" \
    "$@" "+verilator+coverage+file+$data"
}
export -f run_one
export COV_DATA="$out/data"

xargs -P "$jobs" -L 1 bash -c 'id=$0; res=$(run_one "$0" "$@" 2>&1); rc=$?; printf "%s\n" "$res" | sed "s|^|[$id] |"; echo "STATUS $id $rc"' \
  <"$runs" >"$out/results.txt"

# -----------------------------------------------------------------------------
# Results and merge
# -----------------------------------------------------------------------------
bad=0 merged=()
while read -r id filelist _; do
  rc=$(sed -n "s|^STATUS $id ||p" "$out/results.txt")
  data="$out/data/${id//\//-}.dat"
  if [ "$rc" != 0 ]; then
    if grep -qE "^$id( |$)" "$known"; then
      echo "known failure, not merged: $id"
    else
      grep -F "[$id]" "$out/results.txt" | tail -5
      echo "FAIL $id"
      bad=1
    fi
  elif [ ! -s "$data" ]; then
    echo "FAIL $id: no coverage data"
    bad=1
  else
    merged+=("$data")
  fi
done <"$runs"
[ ${#merged[@]} -gt 0 ] || { echo "coverage: no data to merge"; exit 1; }

tops=()
for data in "${merged[@]}"; do
  case "$data" in */top-*) tops+=("$data") ;; esac
done
[ ${#tops[@]} -gt 0 ] || { echo "coverage: no top-level data"; exit 1; }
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
  python3 - "$1" rtl/pnc.f "$2" "$3" "$exclude" "$5" >"$4" <<'EOF'
import re, sys
excluded = {}
for row in open(sys.argv[5]):
    if row.strip() and not row.startswith("#"):
        name, lines, *reason = row.split()
        if not reason:
            sys.exit(f"exclusion without a reason: {row.strip()}")
        first, _, last = lines.partition("-")
        excluded.setdefault(name, set()).update(range(int(first), int(last or first) + 1))
hits = {}
for row in open(sys.argv[1], encoding="latin-1"):
    m = re.match(r"C '(.*)' (\d+)$", row.strip())
    if not m:
        continue
    key = dict(field.split("\x02", 1) for field in m.group(1).split("\x01")[1:])
    if key.get("t") not in ("line", "branch"):
        continue
    if key["t"] == "line":
        points = []
        for span in key.get("S", key["l"]).split(","):
            first, _, last = span.partition("-")
            points += [(key["f"], "line", line) for line in range(int(first), int(last or first) + 1)]
    else:
        points = [(key["f"], "branch", int(key["l"]), key.get("n"), key.get("o"))]
    for point in points:
        if point[2] not in excluded.get(point[0], ()):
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
print(f"without the {sum(map(len, excluded.values()))} lines of {sys.argv[5]}\n")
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
    for point in sorted((p for p, count in hits.items() if count == 0 and p[0].startswith("rtl/")), key=lambda p: (p[0], p[2], p[1])):
        print(point[0], point[2], *point[1:2], *point[4:], file=missed)
EOF
}
per_file "$out/merged.dat" ${#merged[@]} "$out/uncovered.txt" "$out/summary.txt" "" || exit 1
per_file "$out/merged_top.dat" ${#tops[@]} "$out/uncovered_top.txt" "$out/summary_top.txt" \
  " of top-level tests" || exit 1
cat "$out/summary.txt"
echo
cat "$out/summary_top.txt"

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
read -r line_pct branch_pct < <(awk '$1 == "total" { print $3, $5 }' "$out/summary.txt")
[ -n "${line_pct:-}" ] && [ "$line_pct" != - ] || { echo "coverage: no RTL data"; exit 1; }
if awk -v l="$line_pct" -v b="$branch_pct" -v m="$min" 'BEGIN { exit !(l < m || b < m) }'; then
  echo "coverage: below the target of $min % of lines and branches"
  bad=1
fi
[ "$bad" -eq 0 ]
