#!/usr/bin/env python3
"""Planted-fault runs: draw mutant lines with shuf, and run each mutant against its unit's tests."""
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest"
SURVIVORS = os.path.join(ROOT, "dv", "mutants", "survivors.txt")
TIMEOUT = 1800  # seconds of wall clock per mutant, build included

# Fixed operator list, tried in this order on a drawn line; the first that applies is used.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + 1'b1", " - 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"valid|ready|state|st_|count|cnt|ptr|busy|credit|last|first|complete|latch|"
                     r"active|pend|stall|grant|req|done|empty|full|hit|err|_ok|flush|clear|walk|run|"
                     r"seen|fire|take|start|ver|sel|idx|head|tail")
SKIP = re.compile(r"^\s*(//|`|assert|assume|cover|localparam|parameter|typedef|import|module|input|output|"
                  r"logic|function|endfunction|for\s*\(genvar)|PNA_ASSERT|PNA_ASSUME|PNA_COVER|\$|rst_ni")


def unit_files(unit):
    flist = os.path.join(ROOT, "rtl", f"pna_{unit}.f")
    with open(flist) as fh:
        return [l.strip() for l in fh if l.strip().endswith(".sv")]


def candidates(unit):
    rows = []
    for path in unit_files(unit):
        with open(os.path.join(ROOT, path)) as fh:
            for number, text in enumerate(fh, 1):
                code = text.split("//")[0]
                if not code.strip() or SKIP.search(code):
                    continue
                for old, new in OPERATORS:
                    if old in code:
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((path, number, kind, old, new))
                        break
    return rows


def shuf(lines, seed):
    # A fixed random source makes the draw repeatable
    src = os.path.join(ROOT, "build", "mutants", "random")
    os.makedirs(os.path.dirname(src), exist_ok=True)
    with open(src, "wb") as fh:
        fh.write((seed * 65536)[:65536].encode())
    proc = subprocess.run(["shuf", f"--random-source={src}"], input="\n".join(lines) + "\n",
                          capture_output=True, text=True, check=True)
    return [l for l in proc.stdout.splitlines() if l]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as fh:
        return [l.rstrip("\n").split("\t") for l in fh if l.strip() and not l.startswith("id\t") and not l.startswith("#")]


def draw(args):
    rows = read_table()
    taken = {(r[2], r[3]) for r in rows}
    next_id = max([int(r[0][1:]) for r in rows], default=0) + 1
    new_rows = []
    for unit, count in (u.split(":") for u in args.units):
        count = int(count)
        pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
        for kind, share in (("control", (count + 1) // 2), ("data", count // 2)):
            keyed = [f"{p}\t{n}\t{k}\t{o}\t{w}" for (p, n, k, o, w) in pool if k == kind]
            for line in shuf(keyed, args.seed)[:share]:
                path, number, kind_, old, new = line.split("\t")
                with open(os.path.join(ROOT, path)) as fh:
                    text = fh.readlines()[int(number) - 1].rstrip("\n")
                mutated = text.replace(old, new, 1)
                new_rows.append([f"M{next_id:02d}", unit, path, number, kind_, text.strip(), mutated.strip(),
                                 f"unit:{unit}"])
                next_id += 1
    with open(TABLE, "a" if rows else "w") as fh:
        if not rows:
            fh.write(HEADER + "\n")
        for r in new_rows:
            fh.write("\t".join(r) + "\n")
    print(f"drew {len(new_rows)} mutants into {os.path.relpath(TABLE, ROOT)}")


def run_one(row, build):
    mid, unit, path, number, kind, old, new, test = row
    work = os.path.join(build, mid)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ("rtl", "dv", "include", "Makefile"):
        src = os.path.join(ROOT, item)
        (shutil.copytree if os.path.isdir(src) else shutil.copy)(src, os.path.join(work, item))
    target = os.path.join(work, path)
    with open(target) as fh:
        lines = fh.readlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # A line that moved is followed when its text is still unique in the file
        found = [i for i, l in enumerate(lines) if l.strip() == old]
        if len(found) != 1:
            return mid, "line-gone", f"{path}:{number} no longer reads '{old}'"
        index = found[0]
    lines[index] = lines[index].replace(old, new, 1)
    with open(target, "w") as fh:
        fh.writelines(lines)
    target_unit = test.split(":", 1)[1]
    try:
        proc = subprocess.run(["make", "-C", work, "unit", f"UNIT={target_unit}", "BUILD=build", "JOBS=1"],
                              capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return mid, "time-out", f"{path}:{number} ran past {TIMEOUT} s (no kill)"
    with open(os.path.join(work, "run.log"), "w") as fh:
        fh.write(proc.stdout + proc.stderr)
    if not os.path.exists(os.path.join(work, "build", "unit", target_unit, "sim")):
        return mid, "build-error", f"{path}:{number} does not build"
    return mid, ("killed" if proc.returncode != 0 else "survived"), f"{path}:{number}"


def prove(mid, module, build):
    row = [r for r in read_table() if r[0] == mid][0]
    unit = row[1]
    work = os.path.join(build, mid, "eqy")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    files = []
    for flist in ("rtl/common.f", f"rtl/pna_{unit}.f"):
        with open(os.path.join(ROOT, flist)) as fh:
            files += [l.strip() for l in fh if l.strip().endswith(".sv")]
    gold = " ".join(os.path.join(ROOT, f) for f in files)
    gate = " ".join(os.path.join(build, mid, f) for f in files)
    inc = f"-I {os.path.join(ROOT, 'rtl', 'common')} -I {os.path.join(ROOT, 'rtl', unit)}"
    with open(os.path.join(work, "check.eqy"), "w") as fh:
        fh.write(f"[gold]\nread_slang -D SYNTHESIS {inc} {gold} --top {module}\nprep -top {module}\n\n"
                 f"[gate]\nread_slang -D SYNTHESIS {inc} {gate} --top {module}\nprep -top {module}\n\n"
                 "[strategy sat]\nuse sat\ndepth 5\n")
    proc = subprocess.run(["eqy", "-f", "check.eqy"], cwd=work, capture_output=True, text=True,
                          timeout=TIMEOUT)
    ok = proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout
    print(f"  {mid}: eqy on {module}: {'equivalent' if ok else 'NOT PROVED'}")
    return ok


def prove_sby(mid, harness, build):
    """Proves a survivor equivalent with a SymbiYosys miter in dv/formal/<harness>.

    The miter instantiates the original module and <module>_mutant, which is the mutated copy of the
    row's file with its module renamed. The harness's .sby names the original RTL by paths relative
    to its folder; they are made absolute here, because the proof runs in the build folder."""
    row = [r for r in read_table() if r[0] == mid][0]
    path = row[2]
    work = os.path.join(build, mid, "sby")
    shutil.rmtree(work, ignore_errors=True)
    source = os.path.join(ROOT, "dv", "formal", harness)
    shutil.copytree(source, work)
    with open(os.path.join(build, mid, path)) as fh:
        text = fh.read()
    found = re.search(r"^module\s+(\w+)", text, re.M)
    if not found:
        print(f"  {mid}: no module in {path}")
        return False
    module = found.group(1)
    text = re.sub(rf"^module\s+{module}\b", f"module {module}_mutant", text, count=1, flags=re.M)
    with open(os.path.join(work, f"{module}_mutant.sv"), "w") as fh:
        fh.write(text)
    sby_file = os.path.join(work, f"{harness}.sby")
    with open(sby_file) as fh:
        lines = fh.read().splitlines()
    with open(sby_file, "w") as fh:
        for line in lines:
            if line.startswith("../"):
                line = os.path.normpath(os.path.join(source, line))
            fh.write(line + "\n")
    try:
        proc = subprocess.run(["sby", "-f", f"{harness}.sby"], cwd=work, capture_output=True, text=True,
                              timeout=TIMEOUT)
        log = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired:
        log = "time-out"
    with open(os.path.join(work, "run.log"), "w") as fh:
        fh.write(log)
    status = ""
    status_file = os.path.join(work, harness, "status")
    if os.path.exists(status_file):
        with open(status_file) as fh:
            status = fh.read().split(" ")[0].strip()
    ok = status == "PASS"
    print(f"  {mid}: SymbiYosys miter {harness}: {'equivalent' if ok else 'NOT PROVED (' + (status or 'no status') + ')'}")
    return ok


def run(args):
    from concurrent.futures import ThreadPoolExecutor
    rows = read_table()
    if args.only:
        rows = [r for r in rows if r[0] in args.only]
    build = os.path.join(ROOT, args.build, "mutants")
    os.makedirs(build, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run_one(r, build), rows))
    survivors, errors = [], []
    for mid, status, where in results:
        print(f"{mid} {where} {status}")
        if status == "survived":
            survivors.append(mid)
        elif status != "killed":
            errors.append(f"{mid}: {where}")
    print(f"mutants: {len(rows)} run, {len(rows) - len(survivors) - len(errors)} killed, "
          f"{len(survivors)} survived, {len(errors)} not run")
    # dv/mutants/survivors.txt: "<id> waived <reason>" (equivalent, at most two), "<id> proved <how>
    # <reason>" or "<id> open <reason>" (a known issue that still needs a test); an unlisted survivor
    # fails the run.
    listed = {}
    if os.path.exists(SURVIVORS):
        with open(SURVIVORS) as fh:
            for line in fh:
                if line.strip() and not line.startswith("#"):
                    mid, kind, reason = line.rstrip("\n").split(" ", 2)
                    listed[mid] = (kind, reason)
    waived = [m for m, (k, _) in listed.items() if k == "waived"]
    if len(waived) > 2:
        print(f"mutants: FAIL, {len(waived)} waivers listed, at most two are allowed")
        sys.exit(1)
    for mid in survivors:
        if mid in listed:
            print(f"  {mid} survives, listed as {listed[mid][0]}: {listed[mid][1]}")
    for mid, (kind, _) in listed.items():
        if mid not in survivors and any(r[0] == mid for r in results):
            print(f"  {mid} is listed as a survivor but was killed")
    # A survivor listed as "proved <module>" is checked equivalent to the original module by eqy, and
    # one listed as "proved sby:<harness>" by the SymbiYosys miter in dv/formal/<harness>
    for mid in survivors:
        if mid in listed and listed[mid][0] == "proved":
            module = listed[mid][1].split(" ", 1)[0]
            if module.startswith("sby:"):
                if not prove_sby(mid, module[4:], build):
                    errors.append(f"{mid}: the miter {module[4:]} did not prove it equivalent")
            elif not prove(mid, module, build):
                errors.append(f"{mid}: eqy did not prove {module} equivalent")
    bad = [m for m in survivors if m not in listed]
    if bad or errors:
        print("mutants: FAIL " + " ".join(bad + [e.split(":")[0] for e in errors]))
        sys.exit(1)
    print("mutants: PASS")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--seed", default="pna")
    d.add_argument("units", nargs="+", help="unit:count")
    r = sub.add_parser("run")
    r.add_argument("--build", default="build")
    r.add_argument("--only", nargs="*")
    r.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    draw(args) if args.cmd == "draw" else run(args)


if __name__ == "__main__":
    main()
