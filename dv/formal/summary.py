#!/usr/bin/env python3
# =============================================================================
# summary.py : one result line a SymbiYosys run
# =============================================================================
"""Print PASS or FAIL with the kind of run for the prove and cover tasks of
every .sby given, and exit nonzero unless every proof passed with at least
one assertion and every cover statement was reached."""

import pathlib
import re
import sys

TASKS = ("prove", "cover")


def sections(text):
    parsed = {}
    name = None
    for line in text.splitlines():
        match = re.fullmatch(r"\[(\w+)\]\s*", line)
        if match:
            name = match.group(1)
            parsed[name] = []
        elif name and line.strip():
            parsed[name].append(line.strip())
    return parsed


def for_task(lines, task):
    """Lines of a section that apply to one task, with the task prefix cut."""
    kept = []
    for line in lines:
        match = re.fullmatch(r"(\w+):\s*(.*)", line)
        if match and match.group(1) in TASKS:
            if match.group(1) == task:
                kept.append(match.group(2))
        else:
            kept.append(line)
    return kept


def kind(sby, task):
    parsed = sections(sby.read_text())
    options = dict(line.split(None, 1) for line in for_task(parsed.get("options", []), task))
    engines = for_task(parsed.get("engines", []), task)
    engine = engines[0] if engines else "none"
    mode = options.get("mode", "")
    depth = options.get("depth", "20")
    if mode == "bmc":
        return f"bounded, depth {depth} ({engine})"
    if mode == "cover":
        return f"cover, depth {depth} ({engine})"
    if mode == "prove" and engine.startswith("abc pdr"):
        return f"full ({engine})"
    if mode == "prove":
        return f"full, k-induction depth {depth} ({engine})"
    return f"mode {mode} ({engine})"


def status(work):
    path = work / "status"
    if not path.is_file():
        return "ERROR"
    words = path.read_text().split()
    return words[0] if words else "ERROR"


def statements(work, flavor):
    model = work / "model" / "design.il"
    if not model.is_file():
        return 0
    return model.read_text().count(f'parameter \\FLAVOR "{flavor}"')


def seconds(work):
    log = work / "logfile.txt"
    if not log.is_file():
        return "-"
    found = re.findall(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log.read_text())
    return f"{found[-1]} s" if found else "-"


def main():
    if len(sys.argv) < 3:
        print("usage: summary.py RESULTS_DIR PROOF.sby ...", file=sys.stderr)
        return 2
    results = pathlib.Path(sys.argv[1])
    runs = 0
    failed = 0
    for name in sys.argv[2:]:
        sby = pathlib.Path(name)
        for task in TASKS:
            run = f"{sby.stem}_{task}"
            work = results / run
            flavor = "cover" if task == "cover" else "assert"
            count = statements(work, flavor)
            result = status(work)
            verdict = "PASS" if result == "PASS" and count > 0 else "FAIL"
            note = ""
            if verdict != "PASS":
                note = f"  status {result}, see {results / (run + '.log')}"
                traces = sorted(work.glob("engine_*/trace*.vcd"))
                if traces and task == "prove":
                    note += f", trace {traces[0]}"
            print(f"{verdict}  {run:<20} {kind(sby, task):<34} {count:>3} {flavor}s  "
                  f"{seconds(work):>5}{note}")
            runs += 1
            failed += verdict != "PASS"
    print(f"{runs - failed} runs passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
