#!/usr/bin/env bash
# =============================================================================
# pnr_summary.sh : figures and verdict of one routed unit
# =============================================================================
# Reads the route timing log, the router DRC report and the route step log of
# PNR_UNIT. Any figure that cannot be found fails the unit.
set -u

sta_log=$PNR_LOGS/route_sta.log
route_log=$PNR_LOGS/5_2_route.log
drc_rpt=$PNR_REPORTS/5_route_drc.rpt
fail=""

value() {
  sed -n "$1" "$sta_log" | head -1
}

# Figures
cells=$(value 's/^cells \([0-9]*\)$/\1/p')
macros=$(value 's/^macros \([0-9]*\)$/\1/p')
area=$(value 's/^cell area \([0-9.]*\)$/\1/p')
unrouted=$(value 's/^unrouted nets \([0-9]*\)$/\1/p')
setup_wc=$(sed -n '/^corner WC/,/^corner/s/^setup slack \(.*\)$/\1/p' "$sta_log" | head -1)
hold_wc=$(sed -n '/^corner WC/,/^corner/s/^hold slack  \(.*\)$/\1/p' "$sta_log" | head -1)
setup_bc=$(sed -n '/^corner BC/,$s/^setup slack \(.*\)$/\1/p' "$sta_log" | head -1)
hold_bc=$(sed -n '/^corner BC/,$s/^hold slack  \(.*\)$/\1/p' "$sta_log" | head -1)
if [ -f "$drc_rpt" ]; then
  drc=$(grep -c 'violation type' "$drc_rpt")
else
  drc=""
fi
peak_kb=$(sed -n 's/.*Peak memory: \([0-9]*\)KB.*/\1/p' "$route_log" 2>/dev/null | tail -1)

# Verdict
for name in cells macros area unrouted setup_wc hold_wc setup_bc hold_bc drc peak_kb; do
  [ -n "${!name}" ] || fail="$fail $name-missing"
done
[ "${unrouted:-1}" = 0 ] || fail="$fail unrouted"
[ "${drc:-1}" = 0 ] || fail="$fail drc"
for name in setup_wc hold_wc setup_bc hold_bc; do
  awk -v s="${!name:-x}" 'BEGIN { exit !(s ~ /^-?[0-9.]+$/ && s >= 0) }' \
    || fail="$fail $name"
done

printf '%-16s cells %6s  macros %s  area %9s um2  setup WC %8s  hold WC %8s  ' \
  "$PNR_UNIT" "$cells" "$macros" "$area" "$setup_wc" "$hold_wc"
printf 'setup BC %8s  hold BC %8s  drc %s  unrouted %s  route peak %s MB\n' \
  "$setup_bc" "$hold_bc" "$drc" "$unrouted" "$(( ${peak_kb:-0} / 1024 ))"
if [ -z "$fail" ]; then
  echo "result pass"
else
  echo "result fail:$fail"
fi
