#!/usr/bin/env python3
# =============================================================================
# accuracy.py : floating belief propagation against the min-sum model
# =============================================================================
import argparse
import math
import multiprocessing
import os
import subprocess
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_code  # noqa: E402

Z = gen_code.Z
ROWS = gen_code.ROWS
COLS = gen_code.COLS
N_BITS = Z * COLS
HEX_CHARS = N_BITS // 4

# Channel: threshold voltage +MU for a zero and -MU for a one, reads at 0,
# +DELTA and -DELTA, a read giving 1 below its threshold
MU = 1.0
DELTA = 0.3
CODES = 8

FLOAT_MAX_ITER = 50
FIXED_MAX_ITER = 20
LLR_LIMIT = 15
MSG_LIMIT = 31
POST_LIMIT = 127

# Table scale (LSB per nat of exact LLR) and min-sum offset
SCALE = 1.5
OFFSET = 1

TARGET_RATIO = 2.0
FER_LOW = 0.01
FER_HIGH = 0.1


# -----------------------------------------------------------------------------
# Code
# -----------------------------------------------------------------------------
class Code:
    def __init__(self, base):
        self.base = base
        self.row_cols = []
        self.row_index = []
        m = np.arange(Z)
        for r in range(ROWS):
            cols = [c for c in range(COLS) if base[r][c] >= 0]
            self.row_cols.append(cols)
            self.row_index.append(np.array([c * Z + (m + base[r][c]) % Z for c in cols]))

        # Rows of equal degree stacked for the flooding decoder
        self.groups = []
        for degree in sorted({len(c) for c in self.row_cols}):
            rows = [r for r in range(ROWS) if len(self.row_cols[r]) == degree]
            self.groups.append(np.stack([self.row_index[r] for r in rows]))

    def syndrome_zero(self, hard):
        for index in self.groups:
            if np.any(np.bitwise_xor.reduce(hard[index], axis=1)):
                return False
        return True

    def syndrome_weight(self, hard):
        return sum(int(np.count_nonzero(np.bitwise_xor.reduce(hard[index], axis=1)))
                   for index in self.groups)

    def encode(self, rng):
        sys_cols = [rng.integers(0, 2, Z, dtype=np.uint8) for _ in range(gen_code.SYS_COLS)]
        cols = gen_code.encode(self.base, sys_cols)
        bits = np.concatenate(cols).astype(np.uint8)
        if not self.syndrome_zero(bits):
            raise SystemExit("encoded codeword has a non-zero syndrome")
        return bits


def load_code(package):
    with open(package) as f:
        return Code(gen_code.parse(f.read()))


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def normal_cdf(x):
    return 0.5 * (1.0 + math.erf(x / math.sqrt(2.0)))


# Region bounds of each soft code {plane 2, plane 1, plane 0}
REGIONS = {0: (DELTA, math.inf), 2: (0.0, DELTA), 3: (-DELTA, 0.0), 7: (-math.inf, -DELTA)}


def exact_llrs(sigma):
    llr = np.zeros(CODES)
    for code, (low, high) in REGIONS.items():
        zero = normal_cdf((high - MU) / sigma) - normal_cdf((low - MU) / sigma)
        one = normal_cdf((high + MU) / sigma) - normal_cdf((low + MU) / sigma)
        llr[code] = math.log(zero / one)
    return llr


def fixed_table(llr, scale):
    # Round half away from zero, then clip to the 5-bit range used by eu_ms
    scaled = scale * llr
    table = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(table, -LLR_LIMIT, LLR_LIMIT).astype(int)


def soft_codes(bits, sigma, rng):
    voltage = MU * (1.0 - 2.0 * bits) + sigma * rng.standard_normal(bits.size)
    plane0 = voltage < 0.0
    plane1 = voltage < DELTA
    plane2 = voltage < -DELTA
    return (plane0 + 2 * plane1 + 4 * plane2).astype(np.uint8)


# -----------------------------------------------------------------------------
# Floating sum-product decoder, flooding schedule
# -----------------------------------------------------------------------------
def phi(x):
    x = np.clip(x, 1e-12, 40.0)
    return -np.log(np.tanh(0.5 * x))


def decode_float(code, llr):
    hard = (llr < 0).astype(np.uint8)
    if code.syndrome_zero(hard):
        return True, 0, hard
    check = [np.zeros(index.shape) for index in code.groups]
    posterior = llr.copy()
    for iteration in range(1, FLOAT_MAX_ITER + 1):
        total = llr.copy()
        for g, index in enumerate(code.groups):
            q = posterior[index] - check[g]
            negative = q < 0
            magnitude = phi(np.abs(q))
            others = phi(np.maximum(magnitude.sum(axis=1, keepdims=True) - magnitude, 1e-12))
            parity = np.bitwise_xor.reduce(negative, axis=1, keepdims=True)
            check[g] = np.where(parity ^ negative, -others, others)
            total += np.bincount(index.ravel(), check[g].ravel(), N_BITS)
        posterior = total
        hard = (posterior < 0).astype(np.uint8)
        if code.syndrome_zero(hard):
            return True, iteration, hard
    return False, FLOAT_MAX_ITER, hard


# -----------------------------------------------------------------------------
# Fixed-point layered offset min-sum, integer port of eu_ms
# -----------------------------------------------------------------------------
def decode_fixed(code, channel, offset, max_iter):
    limit = min(max_iter, FIXED_MAX_ITER)
    posterior = np.clip(channel.astype(np.int32), -LLR_LIMIT, LLR_LIMIT)
    check = [np.zeros(index.shape, dtype=np.int32) for index in code.row_index]
    hard = (posterior < 0).astype(np.uint8)
    lanes = np.arange(Z)
    ok = False
    iterations = 0
    while iterations < limit and not ok:
        for r, index in enumerate(code.row_index):
            q = np.clip(posterior[index] - check[r], -MSG_LIMIT, MSG_LIMIT)
            magnitude = np.abs(q)
            negative = q < 0
            where = np.argmin(magnitude, axis=0)
            min1 = magnitude[where, lanes]
            masked = magnitude.copy()
            masked[where, lanes] = MSG_LIMIT + 1
            min2 = masked.min(axis=0)
            edge = np.arange(index.shape[0])[:, None]
            others = np.maximum(np.where(edge == where, min2, min1) - offset, 0)
            parity = np.bitwise_xor.reduce(negative, axis=0)
            message = np.where(parity ^ negative, -others, others)
            check[r] = message
            posterior[index] = np.clip(q + message, -POST_LIMIT, POST_LIMIT)
        iterations += 1
        hard = (posterior < 0).astype(np.uint8)
        ok = code.syndrome_zero(hard)
    corrected = int(np.count_nonzero(hard != (channel < 0)))
    return ok, iterations, corrected, hard


# -----------------------------------------------------------------------------
# Case and result files
# -----------------------------------------------------------------------------
def to_hex(bits):
    nibbles = bits.reshape(-1, 4) @ np.array([1, 2, 4, 8])
    return "".join("0123456789abcdef"[v] for v in nibbles)


def from_hex(text):
    nibbles = np.array([int(ch, 16) for ch in text])
    return ((nibbles[:, None] >> np.arange(4)) & 1).astype(np.uint8).ravel()


def write_cases(path, table, offset, max_iter, cases):
    with open(path, "w") as f:
        f.write("table %s offset %d max_iter %d\n" % (" ".join(str(v) for v in table), offset, max_iter))
        for number, codes, bits in cases:
            f.write("cw %d %s %s\n" % (number, (codes + ord("0")).tobytes().decode(), to_hex(bits)))


def read_results(path):
    results = {}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields or fields[0] != "cw":
                continue
            results[int(fields[1])] = (int(fields[2]), int(fields[3]), int(fields[4]), int(fields[5]),
                                       from_hex(fields[6]))
    return results


def start_bench(bench, jobs):
    # Every shard runs as its own process, so the slow model uses several cores
    procs = []
    for cases, results in jobs:
        log = open(results + ".log", "w")
        procs.append((subprocess.Popen([bench, "+CASES=" + cases, "+RESULTS=" + results],
                                       stdout=log, stderr=subprocess.STDOUT), log, results))
    return procs


def finish_bench(procs):
    failed = 0
    for proc, log, results in procs:
        proc.wait()
        log.close()
        if proc.returncode != 0:
            print("bench failed on %s (see %s.log)" % (results, results))
            failed += 1
    return failed


# -----------------------------------------------------------------------------
# One operating point
# -----------------------------------------------------------------------------
class Point:
    def __init__(self, sigma, count, seed, scale, offset):
        self.sigma = sigma
        self.count = count
        self.seed = seed
        self.llr = exact_llrs(sigma)
        self.table = fixed_table(self.llr, scale)
        self.offset = offset
        self.float_errors = 0
        self.fixed_errors = 0
        self.mismatches = 0
        self.compared = 0
        self.float_iterations = 0
        self.float_recovered = 0
        self.float_inconsistent = 0

    def tag(self):
        return "s%04d" % round(self.sigma * 1000)


def generate(code, point):
    rng = np.random.default_rng(point.seed)
    cases = []
    for number in range(point.count):
        bits = code.encode(rng)
        codes = soft_codes(bits, point.sigma, rng)
        cases.append((number, codes, bits))
    return cases


def float_pass(code, point, cases):
    for _, codes, bits in cases:
        ok, iterations, hard = decode_float(code, point.llr[codes])
        if ok and not code.syndrome_zero(hard):
            point.float_inconsistent += 1
        raw_errors = np.count_nonzero((codes & 1) != bits)
        good = ok and np.array_equal(hard, bits)
        point.float_errors += not good
        point.float_recovered += good and raw_errors > 0
        point.float_iterations += iterations


def compare_pass(code, point, cases, results):
    for number, codes, bits in cases:
        if number not in results:
            print("codeword %d has no model result" % number)
            point.mismatches += 1
            continue
        ok, iterations, corrected, match, decisions = results[number]
        port = decode_fixed(code, point.table[codes], point.offset, FIXED_MAX_ITER)
        port_match = int(np.array_equal(port[3], bits))
        point.fixed_errors += not (ok and match)
        point.compared += 1
        same = (ok, iterations, corrected, match) == (int(port[0]), port[1], port[2], port_match) \
            and np.array_equal(decisions, port[3])
        if not same:
            point.mismatches += 1
            print("codeword %d: model ok %d iter %d corrected %d match %d, port ok %d iter %d "
                  "corrected %d match %d, decisions differ in %d bits"
                  % (number, ok, iterations, corrected, match, port[0], port[1], port[2], port_match,
                     np.count_nonzero(decisions != port[3])))


def float_worker(package, point, cases):
    float_pass(load_code(package), point, cases)
    return point.float_errors, point.float_recovered, point.float_inconsistent, point.float_iterations


def compare_worker(package, point, cases, out, jobs):
    results = {}
    for case_path, path in jobs:
        if os.path.basename(case_path).startswith(point.tag()) and os.path.exists(path):
            results.update(read_results(path))
    compare_pass(load_code(package), point, cases, results)
    return point.fixed_errors, point.mismatches, point.compared


def shard_jobs(out, point, cases, shards, table_offset):
    jobs = []
    size = math.ceil(len(cases) / shards)
    for s in range(shards):
        part = cases[s * size:(s + 1) * size]
        if not part:
            continue
        path = os.path.join(out, "%s_%d.cases" % (point.tag(), s))
        write_cases(path, point.table, table_offset, FIXED_MAX_ITER, part)
        jobs.append((path, path.replace(".cases", ".results")))
    return jobs


def print_setup(point):
    print("channel      mu %.2f, reads at 0 and +-%.2f" % (MU, DELTA))
    print("sigma %.3f   exact LLR %s" % (point.sigma, " ".join("%.3f" % v for v in point.llr)))
    print("             table %s, offset %d, max_iter %d"
          % (" ".join(str(v) for v in point.table), point.offset, FIXED_MAX_ITER))


# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------
def cmd_sweep(args, code):
    print("%-7s %-6s %-9s %-9s %-9s" % ("sigma", "cw", "float", "fixed", "avg iter"))
    for sigma in args.sigma:
        point = Point(sigma, args.codewords, args.seed, args.scale, args.offset)
        cases = generate(code, point)
        float_pass(code, point, cases)
        fixed = 0
        if args.fixed:
            for _, codes, bits in cases:
                ok, _, _, hard = decode_fixed(code, point.table[codes], point.offset, FIXED_MAX_ITER)
                fixed += not (ok and np.array_equal(hard, bits))
        print("%-7.3f %-6d %-9.4f %-9s %-9.1f" % (sigma, point.count, point.float_errors / point.count,
                                                  "%.4f" % (fixed / point.count) if args.fixed else "-",
                                                  point.float_iterations / point.count), flush=True)
    return 0


def cmd_check(args, code):
    os.makedirs(args.out, exist_ok=True)
    point = Point(args.sigma[0], args.codewords, args.seed, args.scale, args.offset)
    print_setup(point)
    cases = generate(code, point)
    jobs = shard_jobs(args.out, point, cases, 1, point.offset)
    failures = finish_bench(start_bench(args.bench, jobs))
    results = {}
    for _, path in jobs:
        if os.path.exists(path):
            results.update(read_results(path))
    compare_pass(code, point, cases, results)
    float_pass(code, point, cases)

    checks = [
        ("model results for every codeword", failures == 0 and len(results) == point.count),
        ("model and NumPy port agree", point.mismatches == 0 and point.compared == point.count),
        ("floating decoder corrects raw errors", point.float_recovered > 0),
        ("floating successes satisfy every check", point.float_inconsistent == 0),
    ]
    passed = 0
    for name, good in checks:
        print("%-40s %s" % (name, "PASS" if good else "FAIL"))
        passed += good
    print("float FER %.4f, fixed FER %.4f over %d codewords"
          % (point.float_errors / point.count, point.fixed_errors / point.count, point.count))
    print("%d passed, %d failed" % (passed, len(checks) - passed))
    return 0 if passed == len(checks) else 1


def cmd_run(args, code):
    os.makedirs(args.out, exist_ok=True)
    points = [Point(sigma, args.codewords, args.seed + i, args.scale, args.offset)
              for i, sigma in enumerate(args.sigma)]
    all_cases = {}
    jobs = []
    for point in points:
        print_setup(point)
        all_cases[point.tag()] = generate(code, point)
        cases = all_cases[point.tag()]
        write_cases(os.path.join(args.out, "%s_sample.cases" % point.tag()), point.table, point.offset,
                    FIXED_MAX_ITER, cases[:args.sample])
        jobs += shard_jobs(args.out, point, cases, args.shards, point.offset)

    # Model shards run in the background while each point's floating decoder
    # runs in its own process
    start = time.time()
    procs = start_bench(args.bench, jobs)
    with multiprocessing.Pool(len(points)) as pool:
        floats = pool.starmap(float_worker, [(args.package, point, all_cases[point.tag()])
                                             for point in points])
    for point, counts in zip(points, floats):
        point.float_errors, point.float_recovered, point.float_inconsistent, \
            point.float_iterations = counts
    failed = finish_bench(procs) > 0
    print("floating decoder and model %.0f s" % (time.time() - start))

    with multiprocessing.Pool(len(points)) as pool:
        compared = pool.starmap(compare_worker, [(args.package, point, all_cases[point.tag()],
                                                  args.out, jobs) for point in points])
    for point, counts in zip(points, compared):
        point.fixed_errors, point.mismatches, point.compared = counts
    print()
    print("%-7s %-6s %-10s %-10s %-7s %-6s %s" % ("sigma", "cw", "float FER", "fixed FER", "ratio",
                                                  "result", "port mismatches"))
    for point in points:
        float_fer = point.float_errors / point.count
        fixed_fer = point.fixed_errors / max(point.compared, 1)
        ratio = fixed_fer / float_fer if float_fer > 0 else math.inf
        in_band = FER_LOW <= float_fer <= FER_HIGH
        good = in_band and ratio <= TARGET_RATIO and point.mismatches == 0 \
            and point.compared == point.count
        failed |= not good
        print("%-7.3f %-6d %-10.4f %-10.4f %-7.2f %-6s %d%s"
              % (point.sigma, point.count, float_fer, fixed_fer, ratio, "PASS" if good else "FAIL",
                 point.mismatches, "" if in_band else " (float FER outside 0.01 to 0.1)"))
    return 1 if failed else 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("command", choices=["sweep", "check", "run"])
    ap.add_argument("--package", default="rtl/pkg/eu_code_pkg.sv")
    ap.add_argument("--bench", default="build/accuracy/Vtb_accuracy")
    ap.add_argument("--out", default="build/accuracy")
    ap.add_argument("--sigma", type=float, nargs="+", default=[0.45])
    ap.add_argument("--codewords", type=int, default=2000)
    ap.add_argument("--sample", type=int, default=20)
    ap.add_argument("--shards", type=int, default=4)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--scale", type=float, default=SCALE)
    ap.add_argument("--offset", type=int, default=OFFSET)
    ap.add_argument("--fixed", action="store_true")
    args = ap.parse_args()
    code = load_code(args.package)
    return {"sweep": cmd_sweep, "check": cmd_check, "run": cmd_run}[args.command](args, code)


if __name__ == "__main__":
    sys.exit(main())
