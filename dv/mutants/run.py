#!/usr/bin/env python3
# =============================================================================
# run.py : mutants against their tests
# =============================================================================
# The mutants are deliberate test bugs. Each is applied to its own copy of
# the tracked files, never to the tree itself.
import argparse
import concurrent.futures
import fcntl
import heapq
import itertools
import os
import shutil
import string
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
COLUMNS = ("id", "unit", "kind", "file", "old", "new", "test", "status", "note")
MAX_WAIVED = 2
RUN_LIMIT_S = 3600
FAILING = ("survived", "error", "contradicted")
CACHE = None
RESULTS = None
BASELINE_COST = float("inf")


class Slots:
    """Job slots, each handed to the waiting run of the highest cost."""

    def __init__(self, count):
        self.free = count
        self.waiting = []
        self.order = itertools.count()
        self.cond = threading.Condition()

    def acquire(self, cost):
        with self.cond:
            ticket = (-cost, next(self.order))
            heapq.heappush(self.waiting, ticket)
            while self.free == 0 or self.waiting[0] != ticket:
                self.cond.wait()
            heapq.heappop(self.waiting)
            self.free -= 1
            self.cond.notify_all()

    def release(self):
        with self.cond:
            self.free += 1
            self.cond.notify_all()

    def grow(self, count):
        with self.cond:
            self.free += count
            self.cond.notify_all()


def widen_after_test(done_path, since, extra):
    """Add job slots once the make test beside this run has finished."""
    while not (os.path.isfile(done_path) and os.path.getmtime(done_path) >= since):
        time.sleep(5)
    print("mutants: make test finished, %d more jobs at a time" % extra, flush=True)
    SLOTS.grow(extra)


SLOTS = Slots(1)


def test_cost(test):
    """Wall time of the test in make test, 0 when it has none.

    A mutant copy rebuilds and reruns its test, so the longest tests are
    started first and the shortest fill the end of the run."""
    try:
        with open(os.path.join(RESULTS, "%s.time" % test)) as handle:
            return float(handle.read().split()[0])
    except (OSError, ValueError, IndexError, TypeError):
        return 0.0


def read_table():
    rows = []
    with open(TABLE) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                raise SystemExit("%s:%d: %d fields, %d expected" % (TABLE, number, len(fields),
                                                                    len(COLUMNS)))
            row = dict(zip(COLUMNS, fields))
            if row["status"] not in ("killed", "proved", "waived"):
                raise SystemExit("%s:%d: status %r is not killed, proved or waived" % (
                    TABLE, number, row["status"]))
            if row["status"] == "waived" and not row["note"].strip():
                raise SystemExit("%s:%d: a waiver needs a reason" % (TABLE, number))
            rows.append(row)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        raise SystemExit("%s: an id is repeated" % TABLE)
    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        raise SystemExit("%s: %d waived (%s), at most %d allowed" % (
            TABLE, len(waived), ", ".join(waived), MAX_WAIVED))
    return rows


def tracked_files():
    listing = subprocess.run(["git", "ls-files", "-z"], cwd=ROOT, stdout=subprocess.PIPE,
                             check=True).stdout.decode().split("\0")
    return [path for path in listing if path and os.path.isfile(os.path.join(ROOT, path))]


def make_copy(dest, files, source):
    if os.path.isdir(dest):
        shutil.rmtree(dest)
    for path in files:
        target = os.path.join(dest, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(source, path), target)


def apply_mutant(tree, row):
    """Replace the line whose text, without its indent, is the old text (or its n-th)."""
    name, _, nth = row["file"].partition("@")
    path = os.path.join(tree, name)
    with open(path) as handle:
        lines = handle.readlines()
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"].strip()]
    if nth:
        if len(hits) < int(nth):
            return "old text found %d times in %s, line %s wanted" % (len(hits), name, nth)
        hits = [hits[int(nth) - 1]]
    elif len(hits) != 1:
        return "old text found %d times in %s" % (len(hits), name)
    i = hits[0]
    indent = lines[i][:len(lines[i]) - len(lines[i].lstrip())]
    lines[i] = indent + row["new"].strip() + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def run_test(tree, test, log_path, cost):
    SLOTS.acquire(cost)
    try:
        return run_make(tree, test, log_path)
    finally:
        SLOTS.release()


def run_make(tree, test, log_path):
    """Exit status (None past the limit), start and end of one make run."""
    start = time.time()
    with open(log_path, "w") as log:
        try:
            cache = ["EU_CCACHE_DIR=%s" % CACHE] if CACHE else []
            proc = subprocess.run(["make", "--no-print-directory", "BUILD=build", "JOBS=1"] +
                                  cache + ["test-%s" % test], cwd=tree, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=RUN_LIMIT_S)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = None
    return code, start, time.time()


def binary_built(tree, since):
    """Time the newest Verilator model binary was written, None when make wrote none.

    A binary means the failure is the test's, and its time splits the build
    from the run."""
    newest = None
    for folder, _, names in os.walk(os.path.join(tree, "build")):
        for name in names:
            path = os.path.join(folder, name)
            if name.startswith("V") and os.access(path, os.X_OK) and \
                    os.path.getmtime(path) >= since and "." not in name:
                newest = max(newest or 0.0, os.path.getmtime(path))
    return newest


def wait_for_status(status_path, done_path, since):
    """Wait for a make test running beside this one to finish the test."""
    while True:
        if os.path.isfile(status_path) and os.path.getmtime(status_path) >= since:
            return True
        if os.path.isfile(done_path) and os.path.getmtime(done_path) >= since:
            return os.path.isfile(status_path) and os.path.getmtime(status_path) >= since
        time.sleep(5)


def baseline(test, out, files, source, results, wait_since):
    status_path = os.path.join(results, "%s.status" % test)
    if wait_since is not None:
        wait_for_status(status_path, os.path.join(results, "..", "test.done"), wait_since)
    if os.path.isfile(status_path) and (wait_since is None or
                                        os.path.getmtime(status_path) >= wait_since):
        with open(status_path) as handle:
            return handle.read().strip() == "0", "from %s" % status_path
    tree = os.path.join(out, "base_%s" % test, "tree")
    make_copy(tree, files, source)
    log = os.path.join(out, "base_%s.log" % test)
    code, start, end = run_test(tree, test, log, BASELINE_COST)
    built = binary_built(tree, start)
    shutil.rmtree(os.path.dirname(tree), ignore_errors=True)
    return code == 0, "ran in %.0f s%s, log %s" % (end - start, split(start, built, end), log)


def split(start, built, end):
    """Build and run time of one make run, when a binary was written."""
    if built is None:
        return ""
    return ", build %.0f s, run %.0f s" % (built - start, end - built)


def run_mutant(row, out, files, source):
    tree = os.path.join(out, row["id"], "tree")
    make_copy(tree, files, source)
    problem = apply_mutant(tree, row)
    log = os.path.join(out, "%s.log" % row["id"])
    if problem:
        return "error", problem, (0.0, None, 0.0)
    code, start, end = run_test(tree, row["test"], log, test_cost(row["test"]))
    built = binary_built(tree, start)
    result = None
    if code is None:
        result = ("error", "wall-clock limit of %d s passed" % RUN_LIMIT_S)
    elif code == 0:
        result = ("survived", "test passed")
    elif built is None:
        result = ("error", "build failed, see %s" % log)
    else:
        result = ("killed", "test failed, see %s" % log)
    return result[0], result[1], (start, built, end)


def run_proof(row, out, source):
    config = os.path.join(HERE, "eqy", "%s.eqy" % row["id"])
    if not os.path.isfile(config):
        return False, "no proof %s" % os.path.relpath(config, ROOT)
    work = os.path.join(out, "eqy_%s" % row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    log = os.path.join(out, "eqy_%s.log" % row["id"])
    # The config names the unchanged snapshot and the mutant copy by these
    # variables, so the two designs are read from the trees the test ran on
    trees = {"EU_ROOT": ROOT, "EU_SOURCE_TREE": source,
             "EU_MUTANT_TREE": os.path.join(out, row["id"], "tree")}
    with open(config) as handle:
        text = string.Template(handle.read()).safe_substitute(trees)
    expanded = os.path.join(work, os.path.basename(config))
    with open(expanded, "w") as handle:
        handle.write(text)
    with open(log, "w") as handle:
        try:
            proc = subprocess.run(["eqy", "-f", "-d", os.path.join(work, "run"), expanded],
                                  cwd=work, env=dict(os.environ, **trees), stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=RUN_LIMIT_S)
        except subprocess.TimeoutExpired:
            return False, "proof passed the wall-clock limit"
    with open(log, errors="replace") as handle:
        text = handle.read()
    if proc.returncode == 0 and "Successfully proved designs equivalent" in text:
        return True, "eqy proved equivalent, log %s" % log
    return False, "eqy did not prove equivalence, log %s" % log


def judge(result, status, prove):
    """Verdict of one mutant from its test result and its table status.

    A surviving mutant passes only with a waiver or a proof of equivalence,
    and a mutant whose test kills it contradicts a proof of equivalence.
    prove() runs the proof and returns (ok, how)."""
    if result == "survived" and status == "proved":
        ok, how = prove()
        return ("proved" if ok else "survived"), how
    if result == "survived" and status == "waived":
        return "waived", None
    if result == "killed" and status == "proved":
        return "contradicted", "test kills a mutant marked proved equivalent"
    return result, None


def check_judge():
    """Verdict table, checked before every run."""
    cases = [
        ("killed", "killed", None, "killed", False),
        ("survived", "killed", None, "survived", True),
        ("error", "killed", None, "error", True),
        ("survived", "waived", None, "waived", False),
        ("killed", "waived", None, "killed", False),
        ("survived", "proved", True, "proved", False),
        ("survived", "proved", False, "survived", True),
        ("killed", "proved", True, "contradicted", True),
        ("error", "proved", True, "error", True),
    ]
    for result, status, proof, wanted, fails in cases:
        got, _ = judge(result, status, lambda: (proof, "-"))
        if got != wanted or (got in FAILING) != fails:
            raise SystemExit("verdict of a %s mutant marked %s is %s, %s expected" % (
                result, status, got, wanted))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--only", default="",
                        help="comma-separated mutant ids, every row by default")
    parser.add_argument("--test", default="",
                        help="run the chosen rows against this test instead of their own")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--beside-test", action="store_true",
                        help="take each baseline from a make test started beside this run")
    parser.add_argument("--jobs-after-test", type=int, default=0,
                        help="jobs at a time once the make test beside this run has finished")
    parser.add_argument("--cache", default="",
                        help="compiler cache of make test, by default <build>/ccache")
    args = parser.parse_args()

    check_judge()
    rows = read_table()
    if args.only:
        wanted = set(args.only.split(","))
        missing = wanted - {row["id"] for row in rows}
        if missing:
            raise SystemExit("mutants: no row %s in the table" % ", ".join(sorted(missing)))
        rows = [row for row in rows if row["id"] in wanted]
    if args.test:
        if not args.only:
            raise SystemExit("mutants: --test needs --only")
        for row in rows:
            row["test"] = args.test
    build = os.path.join(ROOT, args.build) if not os.path.isabs(args.build) else args.build
    out = os.path.join(build, "mutants")
    os.makedirs(out, exist_ok=True)

    # A second run would remove the copies of this one
    lock = open(os.path.join(build, "mutants.lock"), "w")
    try:
        fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except OSError:
        raise SystemExit("mutants: %s is held by another run in this folder" % lock.name)

    # Every copy is taken from one snapshot, so a change to the tree during
    # the run reaches none of them
    files = tracked_files()
    source = os.path.join(out, "source")
    make_copy(source, files, ROOT)
    global RESULTS
    RESULTS = os.path.join(build, "results")
    results = RESULTS

    # Copies compile through the compiler cache of make test, which holds
    # the baseline objects
    global CACHE
    CACHE = os.path.abspath(args.cache) if args.cache else os.path.join(build, "ccache")

    print("mutants: %d in the table, %d jobs at a time" % (len(rows), args.jobs), flush=True)
    failures = []

    # Every make run holds one of the job slots, and a mutant waits for its
    # test's baseline without one. Baselines take a free slot first, then the
    # mutant whose test took longest in make test.
    global SLOTS
    SLOTS = Slots(args.jobs)
    tests = sorted({row["test"] for row in rows}, key=lambda t: (not t.startswith("top_"), t))
    live = sorted(rows, key=lambda row: (not row["test"].startswith("top_"), row["id"]))
    with concurrent.futures.ThreadPoolExecutor(len(tests) + len(live)) as pool:
        since = time.time() - 5 if args.beside_test else None
        # The mutants run at a low priority beside make test, and the machine
        # is theirs once it has finished
        if since is not None and args.jobs_after_test > args.jobs:
            threading.Thread(target=widen_after_test, daemon=True,
                             args=(os.path.join(build, "test.done"), since,
                                   args.jobs_after_test - args.jobs)).start()
        base = {t: pool.submit(baseline, t, out, files, source, results, since) for t in tests}

        def after_baseline(row):
            if not base[row["test"]].result()[0]:
                return None
            return run_mutant(row, out, files, source)

        pending = {row["id"]: pool.submit(after_baseline, row) for row in live}
        for test in tests:
            ok, how = base[test].result()
            print("baseline %-32s %s (%s)" % (test, "passes" if ok else "FAILS", how), flush=True)
            if not ok:
                failures.append("baseline %s fails without a fault" % test)
        outcome = {}
        for key, future in pending.items():
            if future.result() is not None:
                outcome[key] = future.result()

    counts = {"killed": 0, "proved": 0, "waived": 0, "survived": 0, "error": 0,
              "contradicted": 0, "not run": 0}
    for row in rows:
        if row["id"] not in outcome:
            counts["not run"] += 1
            print("%-4s %-11s %-8s NOT RUN (baseline of %s fails)" % (
                row["id"], row["unit"], row["kind"], row["test"]))
            continue
        result, why, (start, built, end) = outcome[row["id"]]
        took = end - start
        verdict, how = judge(result, row["status"], lambda: run_proof(row, out, source))
        if verdict == "waived":
            why = row["note"]
        elif how:
            why = how
        counts[verdict] += 1
        if verdict in FAILING:
            failures.append("%s %s" % (row["id"], verdict))
        print("%-4s %-11s %-8s %-9s %5.0f s  %s  [%s%s]" % (
            row["id"], row["unit"], row["kind"], verdict.upper(), took, row["test"], why,
            split(start, built, end)), flush=True)
        if verdict != "error":
            shutil.rmtree(os.path.join(out, row["id"]), ignore_errors=True)

    print("mutants: %d killed, %d proved equivalent, %d waived, %d survived, %d errors, "
          "%d killed against their proof, %d not run" % (
              counts["killed"], counts["proved"], counts["waived"], counts["survived"],
              counts["error"], counts["contradicted"], counts["not run"]))
    for line in failures:
        print("FAIL  %s" % line)
    return 1 if failures or counts["not run"] else 0


if __name__ == "__main__":
    sys.exit(main())
