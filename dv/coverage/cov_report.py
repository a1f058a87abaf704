#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0


def fail(msg):
    print(f"FAIL coverage: {msg}")
    sys.exit(1)


def read_test_list(path, has_build):
    """Names of the lines of a test list, as the runners name their data files."""
    lines = []
    for raw in Path(path).read_text().splitlines():
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split()
        if has_build:
            if len(words) < 2:
                fail(f"{path}: cannot parse line '{raw}'")
            seed = "1"
            for word in words[2:]:
                if word.startswith("+seed="):
                    seed = word[len("+seed="):]
            lines.append((words[0], words[1], f"{words[0]}_{words[1]}_s{seed}"))
        else:
            lines.append((words[0], "", words[0]))
    return lines


def read_known(path, width):
    known = set()
    if not Path(path).exists():
        return known
    for raw in Path(path).read_text().splitlines():
        words = raw.split()
        if len(words) < width or raw.lstrip().startswith("#"):
            continue
        known.add(tuple(words[:width]))
    return known


def expected_data(root, build):
    """Every data file the regression must have written, and the known failures that write none."""
    files = []
    excused = []
    known_top = read_known(root / "dv/top/known_failures.txt", 2)
    for name, cfg, stem in read_test_list(root / "dv/top/tests.txt", True):
        item = (f"top {stem}", build / "top" / f"{stem}.dat")
        (excused if (name, cfg) in known_top else files).append(item)
    known_unit = read_known(root / "dv/unit/known_failures.txt", 2)
    for tests in sorted(root.glob("dv/unit/*/tests.txt")):
        unit = tests.parent.name
        for name, _, stem in read_test_list(tests, False):
            item = (f"unit {unit} {stem}", build / "unit" / unit / f"{stem}.dat")
            (excused if (unit, name) in known_unit else files).append(item)
    return files, excused


def parse_point(line, path, number):
    match = re.fullmatch(r"C '(.*)' (\d+)", line)
    if not match:
        fail(f"{path}:{number}: cannot parse '{line[:80]}'")
    fields = {}
    for item in match.group(1).split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    for key in ("f", "l", "t", "h"):
        if key not in fields:
            fail(f"{path}:{number}: point without '{key}'")
    return fields, int(match.group(2))


def read_points(path):
    points = []
    text = Path(path).read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        fail(f"{path}: not a coverage data file")
    for number, line in enumerate(text[1:], start=2):
        if line.strip():
            points.append(parse_point(line, path, number))
    return points


def read_exclusions(path, root):
    """Rules of the exclusion file. A rule names its lines by number, or by a quoted text that must be
    found on exactly one line of the files that its path (a glob) matches, so that it follows the line
    when the code around it moves."""
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path}:{number}"
        match = re.fullmatch(r'(\S+)\s+(?:(\d+)(?:-(\d+))?|"([^"]+)")\s+(branch|line|all)\s+(.*\S)', text)
        if not match or len(match.group(6).split()) < 3:
            fail(f"{where}: expected 'file first[-last]|\"text\" branch|line|all reason', got '{raw}'")
        file = match.group(1)
        if match.group(4) is None:
            first = int(match.group(2))
            last = int(match.group(3) or first)
        else:
            found = []
            for source in sorted(root.glob(file)):
                for line, content in enumerate(source.read_text().splitlines(), start=1):
                    if match.group(4) in content:
                        found.append((source.relative_to(root).as_posix(), line))
            if len(found) != 1:
                fail(f"{where}: '{match.group(4)}' is on {len(found)} lines of {file}, not on one")
            file, first = found[0]
            last = first
        rules.append({"file": file, "first": first, "last": last, "kind": match.group(5),
                      "reason": match.group(6), "where": where, "hits": 0})
    return rules


def unit_of(file):
    parts = Path(file).parts
    if len(parts) == 2:
        stem = Path(parts[1]).stem
        return stem[len("pna_"):] if stem.startswith("pna_") else stem
    return parts[1]


def generate_suffix(hier):
    """Generate-block scopes and label at the end of a cover point's hierarchy."""
    parts = hier.split(".")
    tail = [parts[-1]]
    for part in reversed(parts[:-1]):
        if not part.startswith("g_"):
            break
        tail.insert(0, part)
    return ".".join(tail)


def source_lines(fields):
    """Source lines of a line point: field S lists ranges such as 4-5,8."""
    spans = fields.get("S", fields["l"])
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            fail(f"cannot parse source lines '{spans}' of {fields['f']}:{fields['l']}")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="coverage build folder")
    parser.add_argument("--merged", help="merged coverage data file")
    parser.add_argument("--exclusions")
    parser.add_argument("--check-inputs", action="store_true",
                        help="only check that every test wrote its data file")
    args = parser.parse_args()
    root = Path(__file__).resolve().parents[2]
    build = Path(args.build)

    # INPUTS
    if args.check_inputs:
        files, excused = expected_data(root, build)
        missing = [name for name, path in files if not path.is_file()]
        for name, path in excused:
            state = "has data" if path.is_file() else "no data"
            print(f"NOTE coverage: known failure {name}: {state}")
        for name in missing:
            print(f"MISSING coverage data: {name}")
        if missing:
            fail(f"{len(missing)} of {len(files)} runs wrote no coverage data")
        print(f"coverage data: {len(files)} runs")
        return

    if not args.merged or not args.exclusions:
        fail("--merged and --exclusions are needed for the report")
    points = read_points(args.merged)
    rules = read_exclusions(args.exclusions, root)

    # SOURCE POINTS
    # Instances of one module are merged, so a line or branch counts as hit when any instance hits it.
    # Every point stands for the source lines of its block or branch arm (field S), and each line is
    # counted once.
    code = {}
    user = {}
    for fields, count in points:
        file = fields["f"]
        kind = fields["t"]
        if kind == "user":
            key = (file, int(fields["l"]), generate_suffix(fields["h"]))
            user[key] = user.get(key, 0) + count
        elif kind == "covergroup":
            key = (file, int(fields["l"]), ".".join(fields["h"].split(".")[-3:]))
            user[key] = user.get(key, 0) + count
        elif kind in ("line", "branch"):
            if not file.startswith("rtl/"):
                continue
            for line in source_lines(fields):
                key = ("line", file, line, "")
                code[key] = code.get(key, 0) + count
            if kind == "branch":
                key = ("branch", file, int(fields["l"]), f"{fields.get('n', '')} {fields.get('o', '')}")
                code[key] = code.get(key, 0) + count
        else:
            fail(f"unexpected point type '{kind}' in {file}")
    if not code:
        fail("no line or branch points of rtl/ in the merged data")

    # EXCLUSIONS
    excluded = set()
    for key in code:
        kind, file, line, _ = key
        for rule in rules:
            if rule["file"] == file and rule["first"] <= line <= rule["last"] and \
                    rule["kind"] in (kind, "all"):
                rule["hits"] += 1
                excluded.add(key)
    stale = [rule for rule in rules if rule["hits"] == 0]
    for rule in stale:
        print(f"STALE exclusion {rule['where']}: {rule['file']} {rule['first']}-{rule['last']} "
              f"matches no point")

    # FIGURES
    totals = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excl": [0, 0]})
    gaps = defaultdict(list)
    for key, count in code.items():
        kind, file, line, detail = key
        for group in (unit_of(file), "ALL"):
            if key in excluded:
                totals[group]["excl"][kind == "branch"] += 1
                continue
            totals[group][kind][1] += 1
            if count > 0:
                totals[group][kind][0] += 1
        if count == 0 and key not in excluded:
            gaps[unit_of(file)].append((file, line, f"{kind} {detail}".strip()))

    below = []
    print(f"{'unit':<10} {'lines':>20} {'branches':>20} {'excluded lines, branches':>25}")
    for group in sorted(totals, key=lambda g: (g == "ALL", g)):
        row = totals[group]
        cells = []
        for kind in ("line", "branch"):
            hit, total = row[kind]
            value = percent(hit, total)
            cells.append(f"{hit:>6}/{total:<6} {value:5.1f} %")
            if value < TARGET:
                below.append(f"{group} {kind}s {value:.1f}%")
        print(f"{group:<10} {cells[0]:>20} {cells[1]:>20} {row['excl'][0]:>15} {row['excl'][1]:>9}")

    gap_file = build / "gaps.txt"
    with open(gap_file, "w") as out:
        for unit in sorted(gaps):
            for file, line, what in sorted(gaps[unit]):
                out.write(f"{unit} {file}:{line} {what}\n")
    print(f"unhit lines and branches by unit: {gap_file}")

    # COVER POINTS
    print("cover points and covergroup bins (hits, source, name):")
    unhit = []
    for key in sorted(user):
        file, line, name = key
        print(f"{user[key]:>10}  {file}:{line}  {name}")
        if user[key] == 0:
            unhit.append(f"{file}:{line} {name}")
    if not user:
        fail("no cover points in the merged data")

    status = 0
    for item in below:
        print(f"BELOW {TARGET:.0f}%: {item}")
        status = 1
    for item in unhit:
        print(f"NOT HIT cover point: {item}")
        status = 1
    if stale:
        status = 1
    if status:
        fail("coverage target not met")
    print(f"PASS coverage: every unit at or above {TARGET:.0f}% of lines and branches, "
          f"every cover point hit")


if __name__ == "__main__":
    main()
