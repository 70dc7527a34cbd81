#!/usr/bin/env python3
# =============================================================================
# accuracy.py : floating belief propagation against the min-sum model
# =============================================================================
import argparse
import glob
import math
import multiprocessing
import os
import subprocess
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_code  # noqa: E402

Z         = gen_code.Z
ROWS      = gen_code.ROWS
COLS      = gen_code.COLS
N_BITS    = Z * COLS
HEX_CHARS = N_BITS // 4

# Channel: threshold voltage +MU for a zero and -MU for a one, reads at 0,
# +DELTA and -DELTA, a read giving 1 below its threshold
MU    = 1.0
DELTA = 0.3
CODES = 8

FLOAT_MAX_ITER = 50
FIXED_MAX_ITER = 20
LLR_LIMIT      = 15
MSG_LIMIT      = 31
POST_LIMIT     = 127

# Table scale (LSB per nat of exact LLR) and min-sum offset
SCALE  = 1.5
OFFSET = 1

TARGET_RATIO = 2.0
FER_LOW      = 0.01
FER_HIGH     = 0.1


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
        return np.concatenate(cols).astype(np.uint8)


def load_code(package):
    with open(package) as f:
        return Code(gen_code.parse(f.read()))


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def normal_cdf(x):
    return 0.5 * (1.0 + math.erf(x / math.sqrt(2.0)))


# Region bounds of each soft code {plane 2, plane 1, plane 0}
def regions(delta):
    return {0: (delta, math.inf), 2: (0.0, delta), 3: (-delta, 0.0), 7: (-math.inf, -delta)}


def exact_llrs(sigma, delta):
    llr = np.zeros(CODES)
    for code, (low, high) in regions(delta).items():
        zero = normal_cdf((high - MU) / sigma) - normal_cdf((low - MU) / sigma)
        one = normal_cdf((high + MU) / sigma) - normal_cdf((low + MU) / sigma)
        llr[code] = math.log(zero / one)
    return llr


def fixed_table(llr, scale):
    # Round half away from zero, then clip to the 5-bit range used by eu_ms
    scaled = scale * llr
    table = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(table, -LLR_LIMIT, LLR_LIMIT).astype(int)


def table_of_magnitudes(strong, weak):
    table = np.zeros(CODES, dtype=int)
    table[[0, 2, 3, 7]] = [strong, weak, -weak, -strong]
    return table


def soft_codes(bits, sigma, delta, rng):
    voltage = MU * (1.0 - 2.0 * bits) + sigma * rng.standard_normal(bits.size)
    plane0 = voltage < 0.0
    plane1 = voltage < delta
    plane2 = voltage < -delta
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
# A cap above FIXED_MAX_ITER, other limits or a float type are for analysis
# only, because eu_ms stops at 20 and saturates as below.
SPEC_LIMITS = (LLR_LIMIT, MSG_LIMIT, POST_LIMIT)


def decode_fixed(code, channel, offset, max_iter, cap=FIXED_MAX_ITER, trace=None,
                 limits=SPEC_LIMITS, dtype=np.int32):
    llr_limit, msg_limit, post_limit = limits
    limit = min(max_iter, cap)
    posterior = np.clip(channel.astype(dtype), -llr_limit, llr_limit)
    check = [np.zeros(index.shape, dtype=dtype) for index in code.row_index]
    hard = (posterior < 0).astype(np.uint8)
    lanes = np.arange(Z)
    ok = False
    iterations = 0
    while iterations < limit and not ok:
        for r, index in enumerate(code.row_index):
            q = np.clip(posterior[index] - check[r], -msg_limit, msg_limit)
            magnitude = np.abs(q)
            negative = q < 0
            where = np.argmin(magnitude, axis=0)
            min1 = magnitude[where, lanes]
            masked = magnitude.copy()
            masked[where, lanes] = msg_limit + 1
            min2 = masked.min(axis=0)
            edge = np.arange(index.shape[0])[:, None]
            others = np.maximum(np.where(edge == where, min2, min1) - offset, 0)
            parity = np.bitwise_xor.reduce(negative, axis=0)
            message = np.where(parity ^ negative, -others, others)
            check[r] = message
            posterior[index] = np.clip(q + message, -post_limit, post_limit)
        iterations += 1
        hard = (posterior < 0).astype(np.uint8)
        if trace is None:
            ok = code.syndrome_zero(hard)
        else:
            trace.append(code.syndrome_weight(hard))
            ok = trace[-1] == 0
    corrected = int(np.count_nonzero(hard != (channel < 0))) if ok else 0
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
    def __init__(self, sigma, count, seed, args):
        self.sigma = sigma
        self.delta = args.delta
        self.count = count
        self.seed = seed
        self.llr = exact_llrs(sigma, self.delta)
        if args.table:
            self.table = table_of_magnitudes(*args.table)
        else:
            self.table = fixed_table(self.llr, args.scale)
        self.offset = args.offset

    def tag(self):
        return "s%04d" % round(self.sigma * 1000)


def generate(code, point, strict=True):
    rng = np.random.default_rng(point.seed)
    cases = []
    for number in range(point.count):
        bits = code.encode(rng)
        if strict and not code.syndrome_zero(bits):
            raise SystemExit("codeword %d of sigma %.3f has a non-zero syndrome" % (number, point.sigma))
        codes = soft_codes(bits, point.sigma, point.delta, rng)
        cases.append((number, codes, bits))
    return cases


def read_cases(path):
    cases = []
    with open(path) as f:
        f.readline()
        for line in f:
            fields = line.split()
            if len(fields) == 4 and fields[0] == "cw":
                codes = np.frombuffer(fields[2].encode(), dtype=np.uint8) - ord("0")
                cases.append((int(fields[1]), codes, from_hex(fields[3])))
    return cases


def float_file(package, sigma, delta, cases_path):
    # Written under a temporary name, so a present file is always complete
    code = load_code(package)
    llr = exact_llrs(sigma, delta)
    path = cases_path.replace(".cases", ".float")
    with open(path + ".part", "w") as f:
        for number, codes, bits in read_cases(cases_path):
            ok, iterations, hard = decode_float(code, llr[codes])
            good = ok and np.array_equal(hard, bits)
            raw = np.count_nonzero((codes & 1) != bits)
            f.write("cw %d %d %d %d %d\n" % (number, ok, iterations, good, raw))
    os.replace(path + ".part", path)


def read_floats(path):
    floats = {}
    with open(path) as f:
        for line in f:
            fields = line.split()
            floats[int(fields[1])] = tuple(int(v) for v in fields[2:])
    return floats


def compare(code, table, offset, cases, results):
    mismatches = 0
    for number, codes, bits in cases:
        if number not in results:
            print("codeword %d has no model result" % number)
            mismatches += 1
            continue
        ok, iterations, corrected, match, decisions = results[number]
        port = decode_fixed(code, table[codes], offset, FIXED_MAX_ITER)
        port_match = int(np.array_equal(port[3], bits))
        same = (ok, iterations, corrected, match) == (int(port[0]), port[1], port[2], port_match) \
            and np.array_equal(decisions, port[3])
        if not same:
            mismatches += 1
            print("codeword %d: model ok %d iter %d corrected %d match %d, port ok %d iter %d "
                  "corrected %d match %d, decisions differ in %d bits"
                  % (number, ok, iterations, corrected, match, port[0], port[1], port[2], port_match,
                     np.count_nonzero(decisions != port[3])))
    return mismatches


def shard_jobs(out, point, cases, shards):
    jobs = []
    size = math.ceil(len(cases) / shards)
    for s in range(shards):
        part = cases[s * size:(s + 1) * size]
        if not part:
            continue
        path = os.path.join(out, "%s_%d.cases" % (point.tag(), s))
        write_cases(path, point.table, point.offset, FIXED_MAX_ITER, part)
        jobs.append((path, path.replace(".cases", ".results")))
    return jobs


def print_setup(point):
    print("channel      mu %.2f, reads at 0 and +-%.3f" % (MU, point.delta))
    print("sigma %.3f   exact LLR %s" % (point.sigma, " ".join("%.3f" % v for v in point.llr)))
    print("             table %s, offset %d, max_iter %d"
          % (" ".join(str(v) for v in point.table), point.offset, FIXED_MAX_ITER))


# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------
def cmd_sweep(args, code):
    print("%-7s %-6s %-9s %-9s %-9s" % ("sigma", "cw", "float", "fixed", "avg iter"))
    for sigma in args.sigma:
        point = Point(sigma, args.codewords, args.seed, args)
        errors = [0, 0]
        iterations = 0
        for _, codes, bits in generate(code, point):
            ok, used, hard = decode_float(code, point.llr[codes])
            errors[0] += not (ok and np.array_equal(hard, bits))
            iterations += used
            if args.fixed:
                ok, _, _, hard = decode_fixed(code, point.table[codes], point.offset, FIXED_MAX_ITER)
                errors[1] += not (ok and np.array_equal(hard, bits))
        print("%-7.3f %-6d %-9.4f %-9s %-9.1f" % (sigma, point.count, errors[0] / point.count,
                                                  "%.4f" % (errors[1] / point.count) if args.fixed else "-",
                                                  iterations / point.count), flush=True)
    return 0


# -----------------------------------------------------------------------------
# Table search and failure analysis with the NumPy port
# -----------------------------------------------------------------------------
# Workers are forked after these are set, so the cases are shared, not copied
SHARED = {}


def float_error(number):
    code, cases, llr = SHARED["code"], SHARED["cases"], SHARED["llr"]
    _, codes, bits = cases[number]
    ok, _, hard = decode_float(code, llr[codes])
    return not (ok and np.array_equal(hard, bits))


def fixed_errors(candidate):
    strong, weak, offset = candidate
    code, cases, stop = SHARED["code"], SHARED["cases"], SHARED["stop"]
    table = table_of_magnitudes(strong, weak)
    errors = 0
    decoded = 0
    for _, codes, bits in cases:
        ok, _, _, hard = decode_fixed(code, table[codes], offset, FIXED_MAX_ITER)
        errors += not (ok and np.array_equal(hard, bits))
        decoded += 1
        if stop and errors >= stop:
            break
    return candidate, errors, decoded


def cmd_search(args, code):
    candidates = [(strong, weak, offset) for strong in args.strong for weak in args.weak
                  for offset in args.offsets if weak <= strong]
    context = multiprocessing.get_context("fork")
    print("%-7s %-6s %-5s %-9s %-7s %-5s %-7s %-9s %s"
          % ("sigma", "delta", "cw", "float", "strong", "weak", "offset", "fixed", "ratio"), flush=True)
    for sigma in args.sigma:
        for delta in args.deltas:
            args.delta = delta
            point = Point(sigma, args.codewords, args.seed, args)
            SHARED.update(code=code, cases=generate(code, point), llr=point.llr, stop=args.stop)
            with context.Pool(args.jobs) as pool:
                float_count = sum(pool.map(float_error, range(point.count)))
                rows = pool.map(fixed_errors, candidates, chunksize=1)
            for (strong, weak, offset), errors, decoded in sorted(rows, key=lambda row: row[1] / row[2]):
                fixed = "%d/%d" % (errors, decoded)
                ratio = (errors / decoded) / (float_count / point.count) if float_count else math.inf
                print("%-7.4f %-6.3f %-5d %-9.4f %-7d %-5d %-7d %-9s %.2f"
                      % (sigma, delta, point.count, float_count / point.count, strong, weak, offset,
                         fixed, ratio), flush=True)
    return 0


def frame_fate(number):
    code, cases, table, offset, cap = (SHARED[k] for k in ("code", "cases", "table", "offset", "cap"))
    _, codes, bits = cases[number]
    trace = []
    if SHARED["float_offset"] is None:
        ok, iterations, _, hard = decode_fixed(code, table[codes], offset, cap, cap=cap, trace=trace,
                                               limits=SHARED["limits"])
    else:
        ok, iterations, _, hard = decode_fixed(code, SHARED["llr"][codes], SHARED["float_offset"], cap,
                                               cap=cap, trace=trace, limits=(math.inf,) * 3,
                                               dtype=np.float64)
    good = ok and np.array_equal(hard, bits)
    wrong_bits = int(np.count_nonzero(hard != bits))
    float_ok, float_iterations, float_hard = decode_float(code, SHARED["llr"][codes])
    float_good = float_ok and np.array_equal(float_hard, bits)
    return good, ok, iterations, trace, wrong_bits, float_good, float_iterations


def near_then_far(trace):
    low = [i for i, v in enumerate(trace[:FIXED_MAX_ITER]) if v <= 10]
    return bool(low) and max(trace[low[0]:FIXED_MAX_ITER]) > 100


def cmd_diagnose(args, code):
    point = Point(args.sigma[0], args.codewords, args.seed, args)
    print_setup(point)
    cap = max(args.cap, FIXED_MAX_ITER)
    SHARED.update(code=code, cases=generate(code, point), llr=point.llr, table=point.table,
                  offset=point.offset, cap=cap, float_offset=args.float_offset,
                  limits=(LLR_LIMIT, args.msg_limit, args.post_limit))
    if args.float_offset is not None:
        print("analysis: float layered min-sum, offset %.3f, no saturation" % args.float_offset)
    elif (args.msg_limit, args.post_limit) != (MSG_LIMIT, POST_LIMIT):
        print("analysis: message limit %d, posterior limit %d" % (args.msg_limit, args.post_limit))
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        fates = pool.map(frame_fate, range(point.count))

    limits = sorted({FIXED_MAX_ITER, 30, cap} & set(range(cap + 1)))
    success = [sum(1 for f in fates if f[0] and f[2] <= limit) for limit in limits]
    wrong = [f for f in fates if f[1] and not f[0]]
    print("%-28s %s" % ("iteration limit", " ".join("%6d" % v for v in limits)))
    print("%-28s %s" % ("fixed frame errors", " ".join("%6d" % (point.count - v) for v in success)))
    print("%-28s %d" % ("float frame errors", sum(1 for f in fates if not f[5])))
    print("%-28s %d (bits wrong %s)" % ("converged to a wrong word", len(wrong),
                                        " ".join(str(f[4]) for f in wrong[:10])))

    iterations = [f[2] for f in fates if f[0] and f[2] <= FIXED_MAX_ITER]
    if iterations:
        print("%-28s mean %.1f, median %d, max %d" % ("iterations of successes", np.mean(iterations),
                                                         int(np.median(iterations)), max(iterations)))
    float_iterations = [f[6] for f in fates if f[5]]
    if float_iterations:
        print("%-28s mean %.1f, median %d, max %d" % ("float flooding iterations", np.mean(float_iterations),
                                                         int(np.median(float_iterations)),
                                                         max(float_iterations)))

    # Unsatisfied checks of the frames that fail at the limit
    failed = [f for f in fates if not f[1] or f[2] > FIXED_MAX_ITER]
    residual = sorted(f[3][FIXED_MAX_ITER - 1] for f in failed)
    if residual:
        print("%-28s %d frames, median %d, range %d to %d" % ("unsatisfied checks at 20", len(residual),
                                                              residual[len(residual) // 2], residual[0],
                                                              residual[-1]))
        print("%-28s %s" % ("of which 10 or fewer", sum(1 for v in residual if v <= 10)))
        print("%-28s %s" % ("  and float decodes", sum(1 for f in failed if f[5])))
        print("%-28s %d" % ("fell to 10, then above 100", sum(1 for f in failed if near_then_far(f[3]))))
    for f in failed[:args.traces]:
        print("trace %s" % " ".join(str(v) for v in f[3]))
    return 0


def cmd_check(args, code):
    os.makedirs(args.out, exist_ok=True)
    point = Point(args.sigma[0], args.codewords, args.seed, args)
    print_setup(point)
    cases = generate(code, point, strict=False)
    encoded = sum(code.syndrome_zero(bits) for _, _, bits in cases)
    jobs = shard_jobs(args.out, point, cases, 1)
    failures = finish_bench(start_bench(args.bench, jobs))
    results = read_results(jobs[0][1]) if os.path.exists(jobs[0][1]) else {}
    mismatches = compare(code, point.table, point.offset, cases, results)
    float_file(args.package, point.sigma, point.delta, jobs[0][0])
    floats = read_floats(jobs[0][0].replace(".cases", ".float"))
    recovered = sum(1 for v in floats.values() if v[2] and v[3] > 0)
    llr = point.llr
    ordered = llr[0] > llr[2] > 0 > llr[3] > llr[7] and abs(llr[0] + llr[7]) < 1e-9

    checks = [
        ("encoded codewords satisfy every check", encoded == point.count),
        ("model results for every codeword", failures == 0 and len(results) == point.count),
        ("model and NumPy port agree", mismatches == 0 and len(results) == point.count),
        ("exact LLRs ordered and antisymmetric", ordered),
        ("floating decoder corrects raw errors", recovered > 0),
    ]
    passed = 0
    for name, good in checks:
        print("%-40s %s" % (name, "PASS" if good else "FAIL"))
        passed += good
    fixed_errors = sum(1 for v in results.values() if not (v[0] and v[3]))
    print("float FER %.4f, fixed FER %.4f over %d codewords"
          % (sum(1 for v in floats.values() if not v[2]) / point.count, fixed_errors / point.count,
             point.count))
    print("%d passed, %d failed" % (passed, len(checks) - passed))
    return 0 if passed == len(checks) else 1


def cmd_run(args, code):
    os.makedirs(args.out, exist_ok=True)
    points = [Point(sigma, args.codewords, args.seed + i, args)
              for i, sigma in enumerate(args.sigma)]
    jobs = []
    for point in points:
        print_setup(point)
        cases = generate(code, point)
        write_cases(os.path.join(args.out, "%s_sample.cases" % point.tag()), point.table, point.offset,
                    FIXED_MAX_ITER, cases[:args.sample])
        jobs += [(point.sigma, job) for job in shard_jobs(args.out, point, cases, args.shards)]

    # Model and floating shards share a limit on processes, so a run never
    # takes more than --jobs cores of the shared machine
    tasks = []
    for sigma, (cases, results) in jobs:
        tasks.append(([args.bench, "+CASES=" + cases, "+RESULTS=" + results], results + ".log"))
        tasks.append(([sys.executable, os.path.abspath(__file__), "float", "--package", args.package,
                       "--sigma", str(sigma), "--delta", str(args.delta), "--cases", cases],
                      cases.replace(".cases", ".float.log")))
    start = time.time()
    failed = run_limited(tasks, args.jobs) > 0
    print("floating decoder and model %.0f s" % (time.time() - start))
    return cmd_summary(args, code) or failed


def run_limited(tasks, limit):
    failures = 0
    running = []
    pending = list(tasks)
    while pending or running:
        while pending and len(running) < limit:
            command, log_path = pending.pop(0)
            log = open(log_path, "w")
            running.append((subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT), log, log_path))
        time.sleep(1)
        for entry in list(running):
            proc, log, log_path = entry
            if proc.poll() is None:
                continue
            log.close()
            running.remove(entry)
            if proc.returncode != 0:
                print("%s failed (see %s)" % (os.path.basename(proc.args[0]), log_path))
                failures += 1
    return failures


def cmd_compare(args, code):
    with open(args.cases) as f:
        header = f.readline().split()
    table = np.array([int(v) for v in header[1:9]])
    cases = read_cases(args.cases)
    mismatches = compare(code, table, int(header[10]), cases,
                         read_results(args.cases.replace(".cases", ".results")))
    print("%s: %d codewords, %d mismatches" % (args.cases, len(cases), mismatches))
    return 1 if mismatches else 0


def cmd_float(args, code):
    float_file(args.package, args.sigma[0], args.delta, args.cases)
    return 0


def cmd_summary(args, code):
    print("%-7s %-6s %-10s %-10s %-7s %-6s %s" % ("sigma", "cw", "float FER", "fixed FER", "ratio",
                                                  "result", "sample mismatches"))
    failed = False
    for sigma in args.sigma:
        tag = "s%04d" % round(sigma * 1000)
        shards = sorted(glob.glob(os.path.join(args.out, tag + "_[0-9]*.cases")))
        count = 0
        results = {}
        floats = {}
        for path in shards:
            with open(path) as f:
                count += sum(1 for line in f if line.startswith("cw "))
            for name, reader, store in ((".results", read_results, results), (".float", read_floats, floats)):
                if os.path.exists(path.replace(".cases", name)):
                    store.update(reader(path.replace(".cases", name)))
        sample_path = os.path.join(args.out, tag + "_sample.cases")
        with open(sample_path) as f:
            header = f.readline().split()
        table = np.array([int(v) for v in header[1:9]])
        mismatches = compare(code, table, int(header[10]), read_cases(sample_path), results)

        float_fer = sum(1 for v in floats.values() if not v[2]) / max(len(floats), 1)
        fixed_fer = sum(1 for v in results.values() if not (v[0] and v[3])) / max(len(results), 1)
        ratio = fixed_fer / float_fer if float_fer > 0 else math.inf
        complete = count > 0 and len(results) == count and len(floats) == count
        in_band = FER_LOW <= float_fer <= FER_HIGH
        good = complete and in_band and ratio <= TARGET_RATIO and mismatches == 0
        failed |= not good
        notes = []
        if not complete:
            notes.append("%d model and %d floating results of %d" % (len(results), len(floats), count))
        if not in_band:
            notes.append("float FER outside 0.01 to 0.1")
        print("%-7.3f %-6d %-10.4f %-10.4f %-7.2f %-6s %d %s"
              % (sigma, count, float_fer, fixed_fer, ratio, "PASS" if good else "FAIL", mismatches,
                 ", ".join(notes)))
    return 1 if failed else 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("command", choices=["sweep", "search", "diagnose", "check", "run", "float", "compare",
                                           "summary"])
    ap.add_argument("--package", default="rtl/pkg/eu_code_pkg.sv")
    ap.add_argument("--bench", default="build/accuracy/Vtb_accuracy")
    ap.add_argument("--out", default="build/accuracy")
    ap.add_argument("--sigma", type=float, nargs="+", default=[0.45])
    ap.add_argument("--codewords", type=int, default=2000)
    ap.add_argument("--sample", type=int, default=20)
    ap.add_argument("--shards", type=int, default=4)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--scale", type=float, default=SCALE)
    ap.add_argument("--table", type=int, nargs=2, metavar=("STRONG", "WEAK"))
    ap.add_argument("--delta", type=float, default=DELTA)
    ap.add_argument("--offset", type=int, default=OFFSET)
    ap.add_argument("--fixed", action="store_true")
    ap.add_argument("--deltas", type=float, nargs="+", default=[DELTA])
    ap.add_argument("--strong", type=int, nargs="+", default=[8, 10, 12, 15])
    ap.add_argument("--weak", type=int, nargs="+", default=[1, 2, 3, 4])
    ap.add_argument("--offsets", type=int, nargs="+", default=[0, 1, 2, 3])
    ap.add_argument("--stop", type=int, default=0)
    ap.add_argument("--cap", type=int, default=40)
    ap.add_argument("--traces", type=int, default=0)
    ap.add_argument("--jobs", type=int, default=3)
    ap.add_argument("--msg-limit", type=int, default=MSG_LIMIT)
    ap.add_argument("--post-limit", type=int, default=POST_LIMIT)
    ap.add_argument("--float-offset", type=float)
    ap.add_argument("--cases")
    args = ap.parse_args()
    code = load_code(args.package)
    return {"sweep": cmd_sweep, "search": cmd_search, "diagnose": cmd_diagnose, "check": cmd_check,
            "run": cmd_run, "float": cmd_float, "compare": cmd_compare,
            "summary": cmd_summary}[args.command](args, code)


if __name__ == "__main__":
    sys.exit(main())
