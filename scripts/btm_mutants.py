#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies only).

draw: append rows for the given units to dv/mutants/mutants.tsv, lines chosen by shuf.
run:  apply each row to a copy of the tree and run its test there.
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("negate-condition", r"\bif \((.+)\)", lambda m: f"if (!({m.group(1)}))"),
    ("and-to-or", r"&&", lambda m: "||"),
    ("or-to-and", r"\|\|", lambda m: "&&"),
    ("eq-to-ne", r"==", lambda m: "!="),
    ("ne-to-eq", r"!=", lambda m: "=="),
    ("lt-to-le", r"(?<![<=])<(?![<=])", lambda m: "<="),
    ("ge-to-gt", r">=", lambda m: ">"),
    ("one-to-zero", r"1'b1", lambda m: "1'b0"),
    ("zero-to-one", r"1'b0", lambda m: "1'b1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", lambda m: "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", lambda m: "+"),
    ("drop-invert", r"~(?=[\w(])", lambda m: ""),
    ("shift-left-to-right", r"<<", lambda m: ">>"),
    ("xor-to-or", r"\^", lambda m: "|"),
    ("bit-and-to-or", r"(?<=\s)&(?=\s)", lambda m: "|"),
]

CONTROL = re.compile(r"\b(if|case)\b|valid|ready|state|enable|_en\b|count|full|empty|run|done|last|ptr|"
                     r"addr|epoch|pop|push|grant|busy|stop|sweep|flight|room|phase|sel")
SKIP = re.compile(r"^\s*(//|input|output|logic|localparam|parameter|typedef|module|endmodule|import|"
                  r"end\b|begin\b|else\s*$|default:|\.|\)|assert|cover|property|`|for\s*\()")
# reset branches and elaboration-time checks are left out: a mutant there only stops the unit or the build
NOT_LOGIC = re.compile(r"rst_ni|genvar|unused|: g_|\$error|\$fatal")


# file name prefixes of each unit
UNIT_FILES = {
    "modif": ["btm_modif"],
    "sinc": ["btm_sinc"],
    "droop": ["btm_droop"],
    "halfband": ["btm_halfband", "btm_hb_"],
    "final_fir": ["btm_final_fir", "btm_fir_"],
    "pair": ["btm_pair"],
    "framer": ["btm_framer"],
    "regs": ["btm_regs"],
    "timebase": ["btm_timebase", "btm_cycle_counter", "btm_pulse_"],
    "servo": ["btm_servo"],
    "token": ["btm_token_", "btm_ctx_fifo"],
    "resampler": ["btm_resampler"],
    "local": ["btm_local_cfg"],
    "test": ["btm_test"],
}


def unit_files(unit):
    out = subprocess.run(["git", "ls-files", "rtl"], capture_output=True, text=True, check=True).stdout
    names = [f for f in out.split() if f.endswith(".sv") and not f.endswith("_pkg.sv")]
    return sorted(f for f in names
                  if any(os.path.basename(f).startswith(p) for p in UNIT_FILES[unit]))


def mutate(text):
    for name, pattern, repl in OPERATORS:
        m = re.search(pattern, text)
        if m:
            return name, text[:m.start()] + repl(m) + text[m.end():]
    return None, None


def candidates(files):
    rows = []
    for f in files:
        for n, text in enumerate(open(f).read().splitlines(), 1):
            # reset branches are left out, since a mutant there only stops the unit
            if not text.strip() or SKIP.match(text) or NOT_LOGIC.search(text):
                continue
            op, new = mutate(text)
            if op:
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((f, n, kind, op, text, new))
    return rows


def shuf(lines, count, seed):
    # shuf takes its random bytes from a stream made of the seed, so a draw can be repeated
    proc = subprocess.run(f"shuf -n {count} --random-source=<(yes {seed})", shell=True,
                          executable="/bin/bash", input="\n".join(lines) + "\n",
                          capture_output=True, text=True, check=True)
    return [int(x) for x in proc.stdout.split()]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as fh:
        return list(csv.DictReader(fh, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as fh:
        w = csv.DictWriter(fh, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        w.writeheader()
        w.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = max([int(r["id"]) for r in rows], default=0) + 1
    for spec in args.units:
        unit, count, test = spec.split(":")
        test = " ".join(test.split(","))
        count = int(count)
        cands = [c for c in candidates(unit_files(unit)) if (c[0], str(c[1])) not in taken]
        for kind, share in (("control", (count + 1) // 2), ("data", count // 2)):
            pool = [c for c in cands if c[2] == kind] or cands
            picks = shuf([str(i) for i in range(len(pool))], share, f"{args.seed}-{unit}-{kind}")
            for i in picks:
                f, n, k, op, old, new = pool[i]
                rows.append(dict(id=next_id, unit=unit, file=f, line=n, kind=k, operator=op,
                                 old=old.strip(), new=new.strip(), test=test, waiver=""))
                taken.add((f, str(n)))
                next_id += 1
    write_table(rows)


def run_one(row, build):
    work = os.path.join(build, "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", "build-*", ".git"))
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    n = int(row["line"]) - 1
    if n >= len(lines) or lines[n].strip() != row["old"]:
        # the line may have moved since the draw; it is gone only if its text is not there once
        moved = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(moved) != 1:
            return row, "line gone"
        n = moved[0]
    lines[n] = lines[n].replace(row["old"], row["new"])
    open(path, "w").write("\n".join(lines))
    tests = row["test"].split()
    try:
        res = subprocess.run(["make", "-C", work, "--no-print-directory", "-k", "BUILD=build"]
                             + [f"test-{t}" for t in tests], capture_output=True, text=True, timeout=900)
    except subprocess.TimeoutExpired:
        return row, "timed out"
    out = res.stdout
    passed = [t for t in tests if re.search(rf"^PASS {re.escape(t)} ", out, re.M)]
    if len(passed) == len(tests):
        return row, "survived"
    # only a failure that a testbench itself reports counts as a kill
    for t in tests:
        log_path = os.path.join(work, "build", "log", f"{t}.log")
        log = open(log_path, errors="replace").read() if os.path.exists(log_path) else ""
        if re.search(r"TEST FAILED|^%Error|^%Fatal|Assertion failed|watchdog", log, re.M):
            return row, "killed"
    if re.search(r"^FAIL ", out, re.M):
        return row, "crashed"
    return row, "not built"


def run(args):
    rows = read_table()
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda r: run_one(r, args.build), rows))
    bad = 0
    for row, verdict in results:
        waived = row["waiver"].strip()
        print(f"mutant {row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']} {verdict}"
              + (f" (waived: {waived})" if waived and verdict == "survived" else ""))
        if verdict != "killed" and not (verdict == "survived" and waived):
            bad += 1
    killed = sum(1 for _, v in results if v == "killed")
    print(f"{killed} passed, {bad} failed")
    return 1 if bad else 0


def main():
    p = argparse.ArgumentParser(description=__doc__)
    sub = p.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--seed", default="batumi")
    d.add_argument("units", nargs="+", help="unit:count:test[,test...]")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=os.cpu_count())
    r.add_argument("--build", default="build")
    r.add_argument("--ids", default="")
    args = p.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
