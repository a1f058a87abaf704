#!/usr/bin/env python3
"""Prints the layout figures of a syn/pnr.sh run and fails on a missing report, section or line."""

import re
import sys
from pathlib import Path

SCENES = ("WC", "BC")
TIMING = ("setup_wns_ps", "setup_tns_ps", "hold_wns_ps", "hold_tns_ps")
SCALARS = ("unrouted_nets", "cells", "cell_area_um2", "macros", "macro_area_um2", "core_area_um2",
           "utilization_pct")
VIOLATIONS = re.compile(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?\s*$")


class ReportError(Exception):
    pass


def number(text, where):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{where}: not a number: {text!r}") from None


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def parse_report(text, where):
    fields = {}
    for line_no, line in enumerate(text.splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] in TIMING and len(words) == 3 and words[1] in SCENES:
            key = (words[0], words[1])
        elif words[0] in SCALARS and len(words) == 2:
            key = words[0]
        else:
            raise ReportError(f"{where} line {line_no}: cannot parse {line!r}")
        if key in fields:
            raise ReportError(f"{where} line {line_no}: {key} given twice")
        fields[key] = number(words[-1], f"{where} line {line_no}")
    wanted = [(name, scene) for name in TIMING for scene in SCENES] + list(SCALARS)
    missing = [key for key in wanted if key not in fields]
    if missing:
        raise ReportError(f"{where}: missing {missing}")
    return fields


def route_violations(text, where):
    # The last count that the detailed router prints is that of the finished routing
    counts = [int(m.group(1)) for m in map(VIOLATIONS.match, text.splitlines()) if m]
    if not counts:
        raise ReportError(f"{where}: no violation count")
    return counts[-1]


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_summary.py WORK_DIR DESIGN/VARIANT ...", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    rows = []
    failed = []
    for run in sys.argv[2:]:
        design, _, variant = run.partition("/")
        try:
            report = work / "reports" / "asap7" / design / variant / "pna_pnr.txt"
            fields = parse_report(read(report), report.name)
            log = work / "logs" / "asap7" / design / variant / "5_2_route.log"
            fields["drc"] = route_violations(read(log), log.name)
        except ReportError as error:
            print(f"{run}: {error}", file=sys.stderr)
            failed.append(run)
            continue
        timing = [fields[(name, scene)] for scene in SCENES for name in TIMING]
        clean = (fields["drc"] == 0 and fields["unrouted_nets"] == 0
                 and min(fields[("setup_wns_ps", s)] for s in SCENES) >= 0
                 and min(fields[("hold_wns_ps", s)] for s in SCENES) >= 0)
        if not clean:
            failed.append(run)
        rows.append([design, variant] + [f"{value:+.0f}" for value in timing]
                    + [f"{fields['drc']:d}", f"{fields['unrouted_nets']:.0f}", f"{fields['cells']:,.0f}",
                       f"{fields['cell_area_um2']:,.0f}", f"{fields['utilization_pct']:.1f}",
                       f"{fields['macros']:.0f}", "pass" if clean else "FAIL"])
    header = ["Design", "Size"] + [f"{name[:-3].replace('_', ' ')} {scene}" for scene in SCENES
                                   for name in TIMING] + ["DRC", "Unrouted", "Cells", "Cell area (um2)",
                                                          "Utilization (%)", "Macros", "Result"]
    print("| " + " | ".join(header) + " |")
    print("|" + "|".join("---" for _ in header) + "|")
    for row in rows:
        print("| " + " | ".join(row) + " |")
    if failed:
        print(f"pnr failed: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
