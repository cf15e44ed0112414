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
    return subprocess.run(cmd, capture_output=True, text=True, check=True).stdout


def main():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--dir", required=True, help="folder of the tests' .dat files")
    p.add_argument("--limit", type=float, default=90.0, help="percent of lines and of branches")
    p.add_argument("--known", default="", help="figures below the limit that are listed known issues")
    p.add_argument("--exclude", default="", help="rtl files left out, each with its reason in the Makefile")
    args = p.parse_args()

    data = sorted(glob.glob(os.path.join(args.dir, "*.dat")))
    if not data:
        print("error: no coverage data in " + args.dir)
        return 1
    merged = os.path.join(args.dir, "merged")
    run(["verilator_coverage", "--write", merged + ".dat", "--write-info", merged + ".info"] + data)
    rc = ["--rc", "branch_coverage=1", "--ignore-errors", "unused,unused"]
    run(["lcov", "--extract", merged + ".info", "rtl/*", "-o", merged + "_rtl.info"] + rc)
    for f in args.exclude.split():
        run(["lcov", "--remove", merged + "_rtl.info", f, "-o", merged + "_rtl.info"] + rc)
        print(f"excluded: {f}")
    print(run(["lcov", "--list", merged + "_rtl.info"] + rc))
    summary = run(["lcov", "--summary", merged + "_rtl.info"] + rc)

    failed = 0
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

    # cover properties: one entry per instance, hit if any instance counted it
    points = {}
    for line in open(merged + ".dat", errors="replace"):
        if not line.startswith("C '") or "\x01t\x02user" not in line:
            continue
        fields = dict(f.split("\x02", 1) for f in line[3:line.rindex("'")].split("\x01") if "\x02" in f)
        key = f"{fields.get('f')}:{fields.get('l')} {fields.get('o', '')}"
        points[key] = points.get(key, 0) + int(line.rsplit(" ", 1)[1])
    missed = sorted(k for k, n in points.items() if n == 0)
    for k in missed:
        print(f"cover point not hit: {k}")
    print(f"cover points: {len(points) - len(missed)} of {len(points)} hit")
    failed += len(missed) > 0 or not points
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
