#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies only).

draw:   append rows for the given units to dv/mutants/mutants.tsv, lines chosen by shuf.
run:    apply each row to a copy of the tree, build it, then run its tests there.
locate: follow rows whose line moved, within its file or into a file split off from it.
"""
import argparse
import csv
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants/mutants.tsv"
# limits in seconds on the processor time of each process of a build of a copy and of a test run
# after it; the copies share the host with the rest of CI at a lower priority, so their wall time says
# little, and a build or run still going after WALL_LIMIT is ended as well
BUILD_LIMIT = 3600
RUN_LIMIT = 900
WALL_LIMIT = 14400
# variables given to every make in a copy, such as COVERAGE=1 to build with the flags of the suite
MAKE_VARS = []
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
# reset conditions and elaboration-time checks are left out: a mutant there only stops the unit or the build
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
    "ptp": ["btm_ptp"],
}


def unit_files(unit, root="."):
    out = subprocess.run(["git", "ls-files", "rtl"], capture_output=True, text=True, check=True,
                         cwd=root).stdout
    names = [f for f in out.split() if f.endswith(".sv") and not f.endswith("_pkg.sv")]
    return sorted(f for f in names
                  if any(os.path.basename(f).startswith(p) for p in UNIT_FILES[unit]))


def mutate(text):
    for name, pattern, repl in OPERATORS:
        m = re.search(pattern, text)
        if m:
            return name, text[:m.start()] + repl(m) + text[m.end():]
    return None, None


def added_lines(f, since):
    # line numbers of f that are new or changed since the given revision
    out = subprocess.run(["git", "diff", "-U0", since, "--", f], capture_output=True, text=True,
                         check=True).stdout
    if not out:
        tracked = subprocess.run(["git", "cat-file", "-e", f"{since}:{f}"], capture_output=True)
        return None if tracked.returncode == 0 else set(range(1, 100000))
    lines = set()
    for m in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.M):
        start, count = int(m.group(1)), int(m.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def candidates(files, since=""):
    rows = []
    for f in files:
        fresh = added_lines(f, since) if since else None
        if since and not fresh:
            continue
        for n, text in enumerate(open(f).read().splitlines(), 1):
            if fresh is not None and n not in fresh:
                continue
            # reset conditions are left out, since a mutant there only stops the unit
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
        cands = [c for c in candidates(unit_files(unit), args.since) if (c[0], str(c[1])) not in taken]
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


# a row's line may have moved since the draw, within its file or into a file split off from it
def locate(row, root="."):
    old_file = row["file"]
    n = int(row["line"]) - 1
    lines = open(os.path.join(root, old_file)).read().split("\n") if os.path.exists(
        os.path.join(root, old_file)) else []
    if n < len(lines) and lines[n].strip() == row["old"]:
        return old_file, n + 1, ""
    stem = os.path.basename(old_file)[:-len(".sv")]
    out = subprocess.run(["git", "ls-files", "rtl"], capture_output=True, text=True, check=True,
                         cwd=root).stdout.split()
    unit = unit_files(row["unit"], root) if row["unit"] in UNIT_FILES else []
    siblings = [f for f in out if f.endswith(".sv") and f != old_file
                and (os.path.basename(f).startswith(stem) or f in unit)]
    for files in ([old_file] if lines else [], siblings):
        hits = []
        for f in files:
            for i, text in enumerate(open(os.path.join(root, f)).read().split("\n")):
                if text.strip() == row["old"]:
                    hits.append((f, i + 1))
        if len(hits) == 1:
            f, line = hits[0]
            return f, line, f"moved to {f}:{line}"
        if len(hits) > 1:
            where = ", ".join(f"{f}:{line}" for f, line in hits)
            return None, None, f"line ambiguous ({where})"
    return None, None, "line gone"


# a make in a copy, ended with its whole process group at the limit so no simulation is left behind
def make(work, goals, limit, cpu_limit=None):
    cmd = ["make", "-C", work, "--no-print-directory", "BUILD=build"] + MAKE_VARS
    cmd += goals if isinstance(goals, list) else [goals]

    def limit_cpu():
        if cpu_limit:
            resource.setrlimit(resource.RLIMIT_CPU, (cpu_limit, cpu_limit))

    proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True, preexec_fn=limit_cpu)
    try:
        out, _ = proc.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return None
    return subprocess.CompletedProcess(cmd, proc.returncode, out, "")


def run_one(row, build, every=False):
    work = os.path.join(build, "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", "build-*", ".git"))
    f, line, note = locate(row)
    if f is None:
        return row, note, []
    path = os.path.join(work, f)
    lines = open(path).read().split("\n")
    lines[line - 1] = lines[line - 1].replace(row["old"], row["new"])
    open(path, "w").write("\n".join(lines))

    # the build has its own limit and is never a kill; only the run is timed
    verdict, times = "survived", []
    for t in row["test"].split():
        res = make(work, f"build-{t}", WALL_LIMIT, BUILD_LIMIT)
        if res is None or "CPU time limit" in res.stdout:
            verdict = "build timed out"
            break
        if res.returncode != 0:
            tail = " ".join(res.stdout.strip().split("\n")[-1:])
            verdict = f"build error ({tail[:120]})"
            break
        start = time.monotonic()
        res = make(work, f"test-{t}", WALL_LIMIT, RUN_LIMIT)
        secs = time.monotonic() - start
        if res is None or "CPU time limit" in res.stdout:
            times.append((t, "timed out", secs))
            verdict = "timed out"
            if every:
                continue
            break
        if re.search(rf"^PASS {re.escape(t)} ", res.stdout, re.M):
            times.append((t, "passed", secs))
            continue
        # only a failure that a testbench itself reports counts as a kill
        log_path = os.path.join(work, "build", "log", f"{t}.log")
        log = open(log_path, errors="replace").read() if os.path.exists(log_path) else ""
        if re.search(r"TEST FAILED|^%Error|^%Fatal|Assertion failed|watchdog", log, re.M):
            times.append((t, "killed", secs))
            verdict = "killed"
            if not every:
                break
        else:
            times.append((t, "crashed", secs))
            if verdict != "killed":
                verdict = "crashed"
            if not every:
                break
    if verdict == "killed":
        shutil.rmtree(work, ignore_errors=True)
    return row, verdict + (f", {note}" if note else ""), times


def test_info():
    out = subprocess.run(["make", "--no-print-directory", "-s", "list-tests"], capture_output=True,
                         text=True, check=True).stdout
    info = {}
    for text in out.splitlines():
        name, build, seconds = text.split()
        info[name] = (build, float(seconds))
    return info


# unmutated builds first, so that every copy finds the unchanged objects in the compiler cache
def warm(rows, build, jobs):
    info = test_info()
    first = {}
    for r in rows:
        for t in r["test"].split():
            if t in info:
                first.setdefault(info[t][0], t)
    base = os.path.join(build, "mutants", "base")
    shutil.rmtree(base, ignore_errors=True)
    shutil.copytree(".", base, ignore=shutil.ignore_patterns("build", "build-*", ".git"))
    # a build that fails here fails again in its rows, where it is reported
    make(base, ["-k", "-j", str(jobs)] + [f"build-{t}" for t in first.values()], WALL_LIMIT,
         BUILD_LIMIT)
    return info


def run(args):
    rows = read_table()
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    # one compiler cache for the copies, as when make runs the script
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(args.build, "ccache")))
    info = warm(rows, args.build, args.jobs) if not args.no_warm else test_info()
    # longest first, by the expected time of the row's first test
    rows.sort(key=lambda r: -info.get(r["test"].split()[0], ("", 0.0))[1])
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda r: run_one(r, args.build, args.every), rows))
    results.sort(key=lambda x: int(x[0]["id"]))
    bad = 0
    for row, verdict, times in results:
        waived = row["waiver"].strip()
        runs = " ".join(f"{t}:{v}:{secs:.0f}s" for t, v, secs in times)
        survived = verdict.startswith("survived")
        print(f"mutant {row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']} {verdict}"
              + (f" (waived: {waived})" if waived and survived else "")
              + (f" [{runs}]" if runs else ""))
        if not verdict.startswith("killed") and not (survived and waived):
            bad += 1
    killed = sum(1 for _, v, _ in results if v.startswith("killed"))
    print(f"{killed} passed, {bad} failed")
    return 1 if bad else 0


# rewrite the file and line of every row whose text moved, and list the rows whose text is gone
def relocate(args):
    rows = read_table()
    for r in rows:
        f, line, note = locate(r)
        if f is None:
            print(f"mutant {r['id']:>3} {r['file']}:{r['line']} {note}")
        elif note:
            print(f"mutant {r['id']:>3} {r['file']}:{r['line']} {note}")
            r["file"], r["line"] = f, line
    write_table(rows)
    return 0


def main():
    global TABLE
    p = argparse.ArgumentParser(description=__doc__)
    sub = p.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--seed", default="batumi")
    d.add_argument("--since", default="", help="draw only lines added or changed since this revision")
    d.add_argument("units", nargs="+", help="unit:count:test[,test...]")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=os.cpu_count())
    r.add_argument("--build", default="build")
    r.add_argument("--ids", default="")
    r.add_argument("--every", action="store_true", help="run every test of a row, to time each")
    r.add_argument("--table", default="")
    r.add_argument("--no-warm", action="store_true", help="leave out the unchanged builds")
    r.add_argument("--set", action="append", default=[], metavar="VAR=VALUE",
                   help="make variable for the builds and runs of the copies")
    loc = sub.add_parser("locate")
    loc.add_argument("--table", default="")
    args = p.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    if args.table:
        TABLE = args.table
    if args.cmd == "locate":
        return relocate(args)
    MAKE_VARS.extend(args.set)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
