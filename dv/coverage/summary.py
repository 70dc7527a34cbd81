#!/usr/bin/env python3
# =============================================================================
# summary.py : merged RTL coverage against its limits
# =============================================================================
import argparse
import collections
import fnmatch
import glob
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0
WORST_FILES = 15


# -----------------------------------------------------------------------------
# Exclusions and cover points
# -----------------------------------------------------------------------------
def read_exclusions(path):
    files, lines, tests = [], [], {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or fields[0] not in ("file", "lines", "test"):
                raise SystemExit("%s:%d: expected 'file|lines|test <what> <reason>'" %
                                 (path, number))
            kind, what, reason = fields
            if kind == "file":
                files.append((what, reason))
            elif kind == "test":
                tests[what] = reason
            else:
                name, _, span = what.rpartition(":")
                first, _, last = span.partition("-")
                if not name or not first.isdigit() or not (last or first).isdigit():
                    raise SystemExit("%s:%d: expected <file>:<first>-<last>" % (path, number))
                lines.append((name, int(first), int(last or first), reason))
    return files, lines, tests


def read_points(path):
    points = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            label, tab, plan = text.partition("\t")
            if not tab or not plan.strip() or " " in label:
                raise SystemExit("%s:%d: expected '<label><TAB><cover point>'" % (path, number))
            points.append((label, plan.strip()))
    return points


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def read_data(path):
    points = collections.Counter()
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            if not text.startswith("C '") or "' " not in text:
                raise SystemExit("%s:%d: unparsed line" % (path, number))
            key, _, count = text[3:].rpartition("' ")
            if not count.strip().isdigit():
                raise SystemExit("%s:%d: unparsed count" % (path, number))
            fields = {}
            for part in key.split("\x01")[1:]:
                name, _, value = part.partition("\x02")
                fields[name] = value
            if "f" not in fields or "t" not in fields or "l" not in fields:
                raise SystemExit("%s:%d: point without file, type or line" % (path, number))
            span = []
            for piece in fields.get("S", fields["l"]).split(","):
                first, _, last = piece.partition("-")
                if not first.isdigit() or not (last or first).isdigit():
                    raise SystemExit("%s:%d: unparsed line span" % (path, number))
                span.extend(range(int(first), int(last or first) + 1))
            name = (fields["t"], fields["f"], int(fields["l"]), fields.get("n", ""),
                    fields.get("o", ""), tuple(span))
            points[name] += int(count)
    return points


def excluded(path, line, files, lines):
    for pattern, _ in files:
        if fnmatch.fnmatch(path, pattern):
            return True
    for name, first, last, _ in lines:
        if path == name and first <= line <= last:
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of the per-run data files")
    parser.add_argument("--results", required=True, help="folder of the make test results")
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--exclude", default=os.path.join(HERE, "exclude.txt"))
    parser.add_argument("--points", default=os.path.join(HERE, "cover_points.txt"))
    parser.add_argument("--gaps", default=os.path.join(HERE, "known_gaps.txt"))
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()

    files, lines, no_data = read_exclusions(args.exclude)
    plan = read_points(args.points)
    gaps = dict(read_points(args.gaps))
    failures = []
    listed_gaps = []

    # Every test has its data files
    runs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    runs = [run for run in runs if os.path.basename(run) != "merged.dat"]
    known = set(args.known.split())
    for test in args.tests.split():
        status_path = os.path.join(args.results, "%s.status" % test)
        if not os.path.isfile(status_path):
            failures.append("%s has no make test result" % test)
            continue
        with open(status_path) as handle:
            passed = handle.read().strip() == "0"
        mine = [run for run in runs if os.path.basename(run) in ("%s.dat" % test,) or
                os.path.basename(run).startswith("%s." % test)]
        if test in no_data:
            if mine:
                failures.append("%s is listed as a test without data but wrote %d files" %
                                (test, len(mine)))
            continue
        if mine:
            continue
        if not passed and test in known:
            print("note: %s, a listed known issue, failed without writing coverage data" % test)
        else:
            failures.append("%s wrote no coverage data" % test)
    if not runs:
        failures.append("no coverage data in %s" % args.data)
        for line in failures:
            print("FAIL  %s" % line)
        return 1

    # Merge with verilator_coverage
    merged = os.path.join(args.data, "merged.dat")
    try:
        proc = subprocess.run([args.tool, "--write", merged] + runs, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT)
    except FileNotFoundError:
        print("FAIL  %s is not installed" % args.tool)
        return 1
    if proc.returncode != 0 or not os.path.isfile(merged):
        sys.stdout.write(proc.stdout.decode(errors="replace"))
        print("FAIL  %s could not merge the %d data files" % (args.tool, len(runs)))
        return 1
    points = read_data(merged)
    print("coverage: %d data files merged into %s" % (len(runs), merged))

    # Lines and branches of rtl/
    line_hit = collections.defaultdict(dict)
    branch_hit = collections.defaultdict(dict)
    user = collections.Counter()
    for (kind, path, line, column, comment, span), count in points.items():
        if not path.startswith("rtl/"):
            continue
        if kind == "user":
            user[comment] += count
            continue
        if kind == "line":
            for number in span:
                if not excluded(path, number, files, lines):
                    line_hit[path][number] = line_hit[path].get(number, False) or count > 0
        elif kind == "branch":
            if not excluded(path, line, files, lines):
                key = (line, column, comment)
                branch_hit[path][key] = branch_hit[path].get(key, False) or count > 0
        else:
            failures.append("point of unknown type %s in %s:%d" % (kind, path, line))

    def total(table):
        hit = sum(sum(1 for v in entry.values() if v) for entry in table.values())
        return hit, sum(len(entry) for entry in table.values())

    line_done, line_all = total(line_hit)
    branch_done, branch_all = total(branch_hit)
    if line_all == 0 or branch_all == 0:
        failures.append("no line or branch points of rtl/ in the data")
        line_all, branch_all = max(line_all, 1), max(branch_all, 1)
    line_pct = 100.0 * line_done / line_all
    branch_pct = 100.0 * branch_done / branch_all
    print("lines    %6d of %6d  %5.1f %%  (limit %.0f %%)" % (line_done, line_all, line_pct,
                                                            LINE_LIMIT))
    print("branches %6d of %6d  %5.1f %%  (limit %.0f %%)" % (branch_done, branch_all,
                                                            branch_pct, BRANCH_LIMIT))
    if line_pct < LINE_LIMIT:
        failures.append("line coverage %.1f %% is %.1f points below %.0f %%" % (
            line_pct, LINE_LIMIT - line_pct, LINE_LIMIT))
    if branch_pct < BRANCH_LIMIT:
        failures.append("branch coverage %.1f %% is %.1f points below %.0f %%" % (
            branch_pct, BRANCH_LIMIT - branch_pct, BRANCH_LIMIT))

    # Files with the most uncovered lines and branches
    missed = []
    for path in set(line_hit) | set(branch_hit):
        lines_missed = sum(1 for v in line_hit[path].values() if not v)
        branches_missed = sum(1 for v in branch_hit[path].values() if not v)
        missed.append((lines_missed + branches_missed, lines_missed, branches_missed, path))
    missed.sort(reverse=True)
    print("files with the most uncovered lines and branches:")
    print("  %-44s %13s %17s" % ("file", "lines missed", "branches missed"))
    for _, lines_missed, branches_missed, path in missed[:WORST_FILES]:
        if lines_missed + branches_missed == 0:
            break
        print("  %-44s %6d of %4d %8d of %6d" % (path, lines_missed, len(line_hit[path]),
                                                branches_missed, len(branch_hit[path])))

    # Cover points of the test plan
    print("cover points:")
    listed = set()
    for label, text in plan:
        listed.add(label)
        if label not in user:
            print("  %-28s %8s  %s" % (label, "MISSING", text))
            if label in gaps:
                listed_gaps.append("%s (%s)" % (label, gaps[label]))
            else:
                failures.append("cover point %s has no cover property in the data" % label)
            continue
        print("  %-28s %8d  %s" % (label, user[label], text))
        if user[label] == 0 and label in gaps:
            listed_gaps.append("%s (%s)" % (label, gaps[label]))
        elif user[label] == 0:
            failures.append("cover point %s never reached" % label)
        elif label in gaps:
            print("note: %s, a listed gap, was reached and can leave the list" % label)
    for label in sorted(set(user) - listed):
        print("  %-28s %8d  (cover property outside the plan list)" % (label, user[label]))
        if user[label] == 0:
            failures.append("cover property %s never reached" % label)

    for label in sorted(set(gaps) - listed):
        failures.append("listed gap %s is not a cover point of the plan" % label)
    for line in listed_gaps:
        print("KNOWN %s" % line)
    for line in failures:
        print("FAIL  %s" % line)
    print("coverage: %s, %d listed cover-point gaps" % ("FAIL" if failures else "PASS",
                                                        len(listed_gaps)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
