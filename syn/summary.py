#!/usr/bin/env python3
"""Prints the synthesis and timing figures of a syn/synth.sh run and checks that every report is whole."""

import re
import sys
from pathlib import Path

PATH_COUNT = 20
SCALARS = [
    "unit",
    "cells",
    "flops",
    "cell_area_um2",
    "macro_area_um2",
    "macros",
    "macro_kinds",
    "setup_problems",
    "wns_unbuffered_ps",
    "wns_ps",
    "tns_ps",
    "negative_endpoints",
]
NUMBERS = [key for key in SCALARS if key not in ("unit", "macro_kinds")]


class ReportError(Exception):
    pass


def report_dir(work, unit):
    variant = "joined" if unit == "pna_top" else "base"
    return work / "reports" / "asap7" / unit / variant


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path.name}")
    return text


def to_number(key, value):
    try:
        return float(value) if "." in value else int(value)
    except ValueError:
        raise ReportError(f"{key} is not a number: {value!r}") from None


def parse_summary(text, unit):
    fields = {}
    parts = []
    paths = []
    interfaces = []
    for number, line in enumerate(text.splitlines(), 1):
        key, _, rest = line.partition(" ")
        if key in SCALARS:
            if key in fields:
                raise ReportError(f"summary line {number}: {key} given twice")
            fields[key] = rest
        elif key == "glue_fanout":
            words = rest.split()
            if len(words) != 2 or "glue_fanout" in fields:
                raise ReportError(f"summary line {number} does not parse: {line!r}")
            fields["glue_fanout"] = [to_number("glue fan-out", words[0]), words[1]]
        elif key == "part":
            words = rest.split()
            if len(words) != 5:
                raise ReportError(f"summary line {number}: part needs five fields")
            parts.append([words[0]] + [to_number("part", w) for w in words[1:]])
        elif key == "path":
            words = rest.split()
            if len(words) != 5:
                raise ReportError(f"summary line {number}: path needs five fields")
            paths.append([to_number("path slack", words[0])] + words[1:])
        elif key == "interface":
            words = rest.split()
            if len(words) != 7:
                raise ReportError(f"summary line {number}: interface needs seven fields")
            counts = [to_number("interface net count", w) for w in words[2:4]]
            if counts[0] > counts[1]:
                raise ReportError(f"summary line {number}: more failing nets than nets")
            interfaces.append([to_number("interface slack", words[0]), words[1]] + counts + words[4:])
        else:
            raise ReportError(f"summary line {number} does not parse: {line!r}")

    missing = [key for key in SCALARS if key not in fields]
    if missing:
        raise ReportError("summary lacks " + ", ".join(missing))
    if fields["unit"] != unit:
        raise ReportError(f"summary is of {fields['unit']}, not {unit}")
    for key in NUMBERS:
        fields[key] = to_number(key, fields[key])

    kinds = {}
    if fields["macro_kinds"]:
        for item in fields["macro_kinds"].split(", "):
            match = re.fullmatch(r"(\d+) (\S+)", item)
            if not match:
                raise ReportError(f"macro kind does not parse: {item!r}")
            kinds[match.group(2)] = int(match.group(1))
    if sum(kinds.values()) != fields["macros"]:
        raise ReportError("macro kinds do not add up to the macro count")
    fields["macro_kinds"] = kinds

    if not parts:
        raise ReportError("summary has no cell count per part")
    if sum(p[1] for p in parts) != fields["cells"] or sum(p[2] for p in parts) != fields["flops"]:
        raise ReportError("cells or flops per part do not add up to the totals")
    if sum(p[4] for p in parts) != fields["macros"]:
        raise ReportError("macros per part do not add up to the total")
    if len(paths) != PATH_COUNT:
        raise ReportError(f"summary lists {len(paths)} endpoints, not {PATH_COUNT}")
    if any(paths[i][0] > paths[i + 1][0] for i in range(len(paths) - 1)):
        raise ReportError("endpoints are not sorted by slack")
    if round(paths[0][0]) != fields["wns_ps"]:
        raise ReportError("worst endpoint slack differs from the worst slack")
    if fields["wns_ps"] < 0 and fields["negative_endpoints"] == 0:
        raise ReportError("negative worst slack but no violating endpoint")
    if fields["tns_ps"] > 0 or (fields["tns_ps"] < 0) != (fields["wns_ps"] < 0):
        raise ReportError("total negative slack disagrees with the worst slack")
    fields["parts"] = parts
    fields["paths"] = paths
    fields["interfaces"] = interfaces
    return fields


def check_timing(text, fields):
    """The timing report must hold whole paths, and its worst one must be the summary's."""
    blocks = text.split("Startpoint: ")[1:]
    if not blocks:
        raise ReportError("timing report has no path")
    slacks = []
    endpoints = set()
    for block in blocks:
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)", block, re.M)
        if not end or not slack:
            raise ReportError("timing report holds a path without endpoint or slack")
        value = float(slack.group(1))
        if (value < 0) != (slack.group(2) == "VIOLATED"):
            raise ReportError("timing report slack sign and verdict disagree")
        slacks.append(value)
        endpoints.add(end.group(1))
    if abs(min(slacks) - fields["wns_ps"]) > 1.0:
        raise ReportError("timing report worst slack differs from the summary")
    worst_end = fields["paths"][0][4]
    if not any(worst_end == e or worst_end.startswith(e + "/") for e in endpoints):
        raise ReportError(f"worst endpoint {worst_end} is not in the timing report")


def load(work, unit):
    directory = report_dir(work, unit)
    fields = parse_summary(read_text(directory / "pna_summary.txt"), unit)
    check_timing(read_text(directory / "pna_timing.txt"), fields)
    checks = directory / "pna_check_setup.txt"
    if not checks.is_file():
        raise ReportError("missing report pna_check_setup.txt")
    if not (directory / "pna_electrical.txt").is_file():
        raise ReportError("missing report pna_electrical.txt")
    if unit != "pna_top" and not (work / "results" / "asap7" / unit / "base" / "pna_repaired.v").is_file():
        raise ReportError("missing repaired netlist pna_repaired.v")
    if unit == "pna_top":
        if "glue_fanout" not in fields:
            raise ReportError("whole engine gives no fan-out of its own nets")
        names = {p[0] for p in fields["parts"]}
        rtl = Path(__file__).resolve().parent.parent / "rtl"
        every = sorted(f.stem for f in rtl.glob("pna_*.f"))
        absent = [u for u in every if u not in names]
        if absent:
            raise ReportError("whole engine lacks cells of " + ", ".join(absent))
        if not fields["interfaces"]:
            raise ReportError("whole engine lists no path between units")
    return fields


def effort(work, unit):
    """Wall time and peak memory of the flow steps, from the lines the flow's logs end with."""
    variant = "joined" if unit == "pna_top" else "base"
    seconds = 0.0
    peak = 0
    for log in sorted((work / "logs" / "asap7" / unit / variant).glob("*.log")):
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\S*.*Peak memory: (\d+)KB",
                                 log.read_text(errors="replace")):
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))
    if peak == 0:
        return ["not recorded", "not recorded"]
    return [f"{seconds / 60:.1f}", f"{peak / 1024 / 1024:.1f}"]


def verdict(fields):
    if fields["setup_problems"] != 0:
        return "FAIL check_setup"
    if fields["wns_ps"] < 0:
        return "FAIL timing"
    return "PASS"


def table(header, rows):
    print("| " + " | ".join(header) + " |")
    print("|" + "|".join("---" if i == 0 else "---:" for i in range(len(header))) + "|")
    for row in rows:
        print("| " + " | ".join(str(x) for x in row) + " |")
    print()


def main():
    if len(sys.argv) < 3:
        print("usage: syn/summary.py WORK_DIR UNIT ...", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    units = ["pna_" + u if not u.startswith("pna_") else u for u in sys.argv[2:]]

    results = {}
    failed = []
    for unit in units:
        try:
            results[unit] = load(work, unit)
        except ReportError as error:
            failed.append(unit)
            results[unit] = None
            print(f"{unit}: {error}", file=sys.stderr)

    # RUN TABLE
    rows = []
    for unit in units:
        f = results[unit]
        if f is None:
            rows.append([unit] + [""] * 8 + ["FAIL report"])
            continue
        rows.append([
            unit, f["cells"], f["flops"], f["cell_area_um2"], f["macro_area_um2"], f["macros"],
            f["wns_ps"], f["tns_ps"], f["negative_endpoints"], verdict(f)
        ])
        if verdict(f) != "PASS":
            failed.append(unit)
    table([
        "run", "cells", "flops", "cell area (um2)", "macro area (um2)", "macros", "WNS (ps)", "TNS (ps)",
        "failing endpoints", "result"
    ], rows)
    top = results.get("pna_top")
    if top:
        fanout, net = top["glue_fanout"]
        print(f"pna_top joins the units' netlists after their own fan-out repair. Its own nets are not "
              f"repaired, and the largest timed one ({net}) has {fanout} loads.")
        print()

    # FLOW EFFORT
    # The timing report step records no time, so only synthesis is counted.
    table(["run", "synthesis wall time (min)", "peak memory (GB)"], [[u] + effort(work, u) for u in units])

    # MACROS
    rows = []
    for unit in units:
        if results[unit]:
            for kind, count in sorted(results[unit]["macro_kinds"].items()):
                rows.append([unit, kind, count])
    table(["run", "macro", "count"], rows)

    # WHOLE ENGINE
    if top:
        table(["unit", "cells", "flops", "cell area (um2)", "macros"],
              [p for p in sorted(top["parts"])])
        table(["slack (ps)", "start unit", "end unit", "start point", "end point"],
              [[p[0], p[1], p[2], p[3], p[4]] for p in top["paths"]])
        table(["slack (ps)", "units", "failing nets", "nets", "worst net", "start point", "end point"],
              top["interfaces"])

    # UNIT PATHS
    rows = []
    for unit in units:
        f = results[unit]
        if f is None or unit == "pna_top":
            continue
        negative = [p for p in f["paths"] if p[0] < 0]
        for p in negative or f["paths"][:1]:
            rows.append([unit, p[0], p[1], p[2], p[3], p[4]])
    if rows:
        table(["run", "slack (ps)", "start part", "end part", "start point", "end point"], rows)

    if failed:
        print("synth failed: " + " ".join(dict.fromkeys(failed)))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
