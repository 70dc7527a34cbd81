#!/usr/bin/env python3
# =============================================================================
# summary.py : one result line a SymbiYosys proof
# =============================================================================
"""Print PASS or FAIL with the proof kind for every .sby given, and exit
nonzero unless every proof passed with at least one assertion."""

import pathlib
import re
import sys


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


def kind(sby):
    parsed = sections(sby.read_text())
    options = dict(line.split(None, 1) for line in parsed.get("options", []))
    engine = parsed.get("engines", ["none"])[0]
    mode = options.get("mode", "")
    depth = options.get("depth", "20")
    if mode == "bmc":
        return f"bounded, depth {depth} ({engine})"
    if mode == "prove" and engine.startswith("abc pdr"):
        return f"full ({engine})"
    if mode == "prove":
        return f"full, k-induction depth {depth} ({engine})"
    return f"mode {mode} ({engine})"


def result(work):
    status = work / "status"
    if not status.is_file():
        return "ERROR"
    words = status.read_text().split()
    return words[0] if words else "ERROR"


def assertions(work):
    model = work / "model" / "design.il"
    if not model.is_file():
        return 0
    return model.read_text().count('parameter \\FLAVOR "assert"')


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
    failed = 0
    for name in sys.argv[2:]:
        sby = pathlib.Path(name)
        work = results / sby.stem
        status = result(work)
        count = assertions(work)
        verdict = "PASS" if status == "PASS" and count > 0 else "FAIL"
        note = "" if verdict == "PASS" else f"  status {status}, see {results / (sby.stem + '.log')}"
        trace = sorted(work.glob("engine_*/trace*.vcd"))
        if trace:
            note += f", trace {trace[0]}"
        print(f"{verdict}  {sby.stem:<12} {kind(sby):<40} {count:>3} assertions  {seconds(work):>6}{note}")
        failed += verdict != "PASS"
    print(f"{len(sys.argv) - 2 - failed} proofs passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
