#!/usr/bin/env python3
# =============================================================================
# draw.py : one-time draw of the mutant lines
# =============================================================================
# The table's lines were drawn once with this script on the RTL of commit
# 802e9e7. It is kept so the draw can be read and repeated on that RTL, and is
# never run again on later RTL, because a survivor is never redrawn.
import argparse
import glob
import os
import re
import subprocess
import sys

SEED = "eupheme-ldpc mutant draw 2026-12-19"
TOTAL = 30
TOTAL_CONTROL = 15

UNITS = {
    "eu_ingress": ["rtl/ingress"],
    "eu_precheck": ["rtl/precheck"],
    "eu_out": ["rtl/out"],
    "eu_enc": ["rtl/enc"],
    "eu_bf": ["rtl/bf"],
    "eu_seq": ["rtl/seq"],
    "eu_rec": ["rtl/rec"],
    "eu_regs": ["rtl/regs"],
    "eu_llr": ["rtl/llr"],
    "eu_ms": ["rtl/ms"],
    "eu_xor": ["rtl/xor"],
    "eu_patrol": ["rtl/patrol"],
    "library": ["rtl/lib"],
}

CONTROL_UNITS = ("eu_seq", "eu_rec", "eu_regs", "eu_patrol")

EXCLUDED_FILES = {
    "rtl/lib/eu_edge_pkg.sv",     # generated constant table
    "rtl/seq/eu_seq_pkg.sv",      # types and constants
    "rtl/ms/eu_ms_pkg.sv",
    "rtl/regs/eu_regs_pkg.sv",
}

CONTROL_WORDS = (
    "valid", "ready", "vld", "rdy", "state", "cnt", "count", "ptr", "head",
    "tail", "busy", "full", "empty", "grant", "gnt", "req", "ack", "credit",
    "owner", "done", "start", "pend", "kick", "stall", "hold", "lock", "fire",
    "idle", "last", "first", "sel", "iter", "phase", "free", "alloc", "release",
    "deadline", "timer", "take", "push", "pop", "issue", "wait", "stop", "run",
    "active", "en", "we", "re", "hit", "miss", "flush", "evict", "pass",
)

SKIP_START = re.compile(
    r"^(localparam|parameter|input|output|inout|typedef|import|module|endmodule|"
    r"function|endfunction|task|endtask|package|endpackage|generate|endgenerate|"
    r"genvar|for\s*\(|end\b|begin\b|else\s*$|else\s+begin|case|endcase|default\s*:\s*$|"
    r"logic\b|wire\b|reg\b|int\b|bit\b|`|\.|\)|//)")
RESET_IF = re.compile(r"^if\s*\(\s*!\s*rst_n\s*\)")
SIM_ONLY = re.compile(r"\$(display|error|fatal|warning|info|finish|urandom)|\bassert\b|\bcover\b")
LOGIC = re.compile(r"\bassign\b|<=|(?<![=!<>])=(?!=)|\bif\s*\(|\?")
WORD = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def is_control(code):
    for word in WORD.findall(code):
        parts = word.lower().split("_")
        for part in parts:
            if part in CONTROL_WORDS:
                return True
    return False


def candidates(path):
    out = []
    in_block_comment = False
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            stripped = line.strip()
            if in_block_comment:
                if "*/" in stripped:
                    in_block_comment = False
                continue
            if stripped.startswith("/*"):
                in_block_comment = "*/" not in stripped
                continue
            code = strip_comment(stripped)
            if code.startswith("end") and re.search(r"\bif\s*\(", code):
                code = re.sub(r"^end\s+", "", code)
            if not code or SKIP_START.match(code) or SIM_ONLY.search(code) or RESET_IF.match(code):
                continue
            if not LOGIC.search(code):
                continue
            out.append((number, code))
    return out


def unit_files(dirs):
    files = []
    for folder in dirs:
        for path in sorted(glob.glob(os.path.join(folder, "*.sv"))):
            if path.endswith("_chk.sv") or path in EXCLUDED_FILES:
                continue
            files.append(path)
    return files


def share(total, sizes):
    whole = sum(sizes.values())
    exact = {name: total * size / whole for name, size in sizes.items()}
    floor = {name: int(value) for name, value in exact.items()}
    left = total - sum(floor.values())
    order = sorted(exact, key=lambda name: (exact[name] - floor[name], sizes[name]), reverse=True)
    for name in order[:left]:
        floor[name] += 1
    return floor


def random_source(tag):
    path = "/tmp/eu_mutant_draw_%s.bin" % re.sub(r"[^a-z0-9]", "_", tag.lower())
    data = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pass", "pass:%s %s" % (SEED, tag), "-nosalt",
         "-pbkdf2"],
        input=bytes(1 << 20), stdout=subprocess.PIPE, stderr=subprocess.DEVNULL, check=True).stdout
    with open(path, "wb") as handle:
        handle.write(data)
    return path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--counts", action="store_true")
    args = parser.parse_args()

    pools = {}
    for unit, dirs in UNITS.items():
        pools[unit] = {"control": [], "data": []}
        for path in unit_files(dirs):
            for number, code in candidates(path):
                control = unit in CONTROL_UNITS or is_control(code)
                kind = "control" if control else "data"
                pools[unit][kind].append("%s:%d\t%s" % (path, number, code))

    sizes = {u: len(p["control"]) + len(p["data"]) for u, p in pools.items()}
    unit_share = share(TOTAL, sizes)
    control_share = {u: unit_share[u] if u in CONTROL_UNITS else 0 for u in UNITS}
    left = TOTAL_CONTROL - sum(control_share.values())
    datapath = [u for u in UNITS if u not in CONTROL_UNITS]
    weights = {u: len(pools[u]["control"]) for u in datapath}
    while left > 0:
        room = {u: weights[u] for u in datapath if control_share[u] < unit_share[u]}
        extra = share(left, room)
        for unit, count in extra.items():
            take = min(count, unit_share[unit] - control_share[unit])
            control_share[unit] += take
            left -= take
    data_share = {u: unit_share[u] - control_share[u] for u in UNITS}

    if args.counts:
        for unit in UNITS:
            print("%-12s control %4d -> %d   data %4d -> %d" % (
                unit, len(pools[unit]["control"]), control_share[unit],
                len(pools[unit]["data"]), data_share[unit]))
        return 0

    for unit in UNITS:
        for kind, count in (("control", control_share[unit]), ("data", data_share[unit])):
            if count == 0:
                continue
            source = random_source("%s %s" % (unit, kind))
            drawn = subprocess.run(
                ["shuf", "-n", str(count), "--random-source=%s" % source],
                input="\n".join(pools[unit][kind]) + "\n", stdout=subprocess.PIPE,
                text=True, check=True).stdout.splitlines()
            for line in drawn:
                print("%s\t%s\t%s" % (unit, kind, line))
    return 0


if __name__ == "__main__":
    sys.exit(main())
