#!/usr/bin/env python3
# =============================================================================
# pnr_table.py : routed-unit table of the layout results
# =============================================================================
"""Print the reStructuredText table of doc/layout.rst from the summary.txt of
every unit that make pnr wrote under BUILD/pnr. A unit with no summary, or a
summary that does not parse, is printed as not routed and fails the run."""
import re
import sys
from pathlib import Path

UNITS = ("pnc_rst_clk pnc_regs pnc_idle_mon pnc_predict pnc_breakeven pnc_flush_if "
         "pnc_domain_seq pnc_dep pnc_dvfs pnc_sensor pnc_power_est pnc_cap pnc_pkg_seq").split()
FIGURES = re.compile(
    r"cells\s+(\d+)\s+macros (\d+)\s+area\s+([\d.]+) um2\s+setup WC\s+(-?[\d.]+)\s+"
    r"hold WC\s+(-?[\d.]+)\s+setup BC\s+(-?[\d.]+)\s+hold BC\s+(-?[\d.]+)\s+drc (\d+)\s+"
    r"unrouted (\d+)\s+route peak (\d+) MB")
HEADER = ("Unit", "Cells", "Macros", "Area", "Setup WC", "Hold WC", "Setup BC", "Hold BC",
          "DRC", "Route MB", "Result")
WIDTHS = (16, 7, 6, 7, 9, 8, 9, 8, 4, 9, 10)


def row(unit, build):
    path = build / "pnr" / unit / "summary.txt"
    text = path.read_text() if path.exists() else ""
    figures = FIGURES.search(text)
    verdict = re.search(r"^result (\S+)", text, re.M)
    if not figures or not verdict:
        return (unit,) + ("-",) * 9 + ("not routed",), False
    cells, macros, area, setup_wc, hold_wc, setup_bc, hold_bc, drc, _, peak = figures.groups()
    return (unit, f"{int(cells):,}", macros, f"{float(area):.0f}", setup_wc, hold_wc,
            setup_bc, hold_bc, drc, f"{int(peak):,}", verdict.group(1)), verdict.group(1) == "pass"


def line(cells):
    return "  ".join(str(c).ljust(w) for c, w in zip(cells, WIDTHS)).rstrip()


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else "build")
    rule = "  ".join("=" * w for w in WIDTHS)
    rows = [row(unit, build) for unit in UNITS]
    print("\n".join([rule, line(HEADER), rule] + [line(r) for r, _ in rows] + [rule]))
    return 0 if all(ok for _, ok in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
