#!/usr/bin/env python3
"""Merge the coverage of a test run and check it against the limits.

Lines and branches of rtl/ come from lcov on verilator_coverage's info file. Cover points are the
checkers' cover properties, each of which must be hit at least once.
"""
import argparse
import glob
import os
import re
import subprocess
import sys


def run(cmd):
    res = subprocess.run(cmd, capture_output=True, text=True)
    if res.returncode != 0:
        print(f"error: {cmd[0]} failed\n{res.stdout}{res.stderr}")
        sys.exit(1)
    return res.stdout


def main():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--dir", required=True, help="folder of the tests' .dat files")
    p.add_argument("--limit", type=float, default=90.0, help="percent of lines and of branches")
    p.add_argument("--known", default="", help="figures below the limit that are listed known issues")
    p.add_argument("--exclude", default="", help="rtl files left out, each with its reason in the Makefile")
    p.add_argument("--tests", default="", help="tests of the run, each of which must have left its data")
    p.add_argument("--sources", default="", help="rtl files of the design, each of which must have data")
    p.add_argument("--known-points", default="",
                   help="cover properties that only a long-tier test hits, listed as known issues")
    args = p.parse_args()

    failed = 0
    data = sorted(glob.glob(os.path.join(args.dir, "*.dat")))
    data = [d for d in data if os.path.basename(d) != "merged.dat"]
    if not data:
        print("error: no coverage data in " + args.dir)
        return 1
    for t in args.tests.split():
        if not os.path.exists(os.path.join(args.dir, t + ".dat")):
            print(f"error: test {t} left no coverage data")
            failed += 1
    merged = os.path.join(args.dir, "merged")
    run(["verilator_coverage", "--write", merged + ".dat", "--write-info", merged + ".info"] + data)
    rc = ["--rc", "branch_coverage=1", "--ignore-errors", "unused,unused"]
    run(["lcov", "--extract", merged + ".info", "rtl/*", "-o", merged + "_rtl.info"] + rc)
    for f in args.exclude.split():
        if not os.path.exists(f):
            print(f"error: excluded file {f} does not exist")
            failed += 1
        run(["lcov", "--remove", merged + "_rtl.info", f, "-o", merged + "_rtl.info"] + rc)
        print(f"excluded: {f}")
    print(run(["lcov", "--list", merged + "_rtl.info"] + rc))
    summary = run(["lcov", "--summary", merged + "_rtl.info"] + rc)

    # every design file must be in the figures, or its lines would silently leave the totals
    covered = set()
    for line in open(merged + "_rtl.info"):
        if line.startswith("SF:"):
            covered.add(os.path.relpath(line[3:].strip()))
    for f in args.sources.split():
        if f not in covered and f not in args.exclude.split():
            print(f"error: no line or branch data for {f}")
            failed += 1
    for kind in ("lines", "branches"):
        m = re.search(rf"{kind}\.*: ([\d.]+)% \((\d+) of (\d+)", summary)
        if not m:
            print(f"error: lcov gave no {kind} figure")
            failed += 1
            continue
        ok = float(m.group(1)) >= args.limit
        known = kind in args.known.split(",")
        print(f"{kind}: {m.group(1)} % ({m.group(2)} of {m.group(3)}), limit {args.limit} %"
              + ("" if ok else ", below the limit" + (" (known issue)" if known else "")))
        failed += not ok and not known

    # cover properties from each test's own data: one entry per instance, hit if any instance counted
    # it. A line that is neither a comment nor a point fails the check, because verilator_coverage
    # drops such lines from the merge without a word.
    points = {}
    entry = re.compile(r"^C '(.*)' (\d+)$")
    for path in data:
        for number, line in enumerate(open(path, errors="replace"), 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            m = entry.match(line)
            if not m:
                print(f"error: unparsed line {number} of {path}: {line[:80]!r}")
                failed += 1
                continue
            fields = dict(f.split("\x02", 1) for f in m.group(1).split("\x01") if "\x02" in f)
            if fields.get("t") != "user":
                continue
            if "f" not in fields or "l" not in fields:
                print(f"error: cover point without file or line on line {number} of {path}")
                failed += 1
                continue
            key = f"{fields['f']}:{fields['l']} {fields.get('o', '')}"
            points[key] = points.get(key, 0) + int(m.group(2))
    known = args.known_points.split()
    missed = sorted(k for k, n in points.items() if n == 0)
    for k in missed:
        print(f"cover point not hit: {k}" + (" (known issue)" if k.split()[-1] in known else ""))
    for k, n in sorted(points.items()):
        if n and k.split()[-1] in known:
            print(f"known cover point now hit: {k}")
    print(f"cover points: {len(points) - len(missed)} of {len(points)} hit")
    failed += any(k.split()[-1] not in known for k in missed) or not points
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
