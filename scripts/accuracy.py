#!/usr/bin/env python3
# =============================================================================
# accuracy.py : floating belief propagation against the min-sum model
# =============================================================================
import argparse
import glob
import math
import multiprocessing
import os
import re
import subprocess
import sys
import time
import zlib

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
SCALE  = 2.885
OFFSET = 0

TARGET_RATIO = 2.0
FER_LOW      = 0.01
FER_HIGH     = 0.1


# -----------------------------------------------------------------------------
# Code
# -----------------------------------------------------------------------------
class Code:
    def __init__(self, base, order):
        self.base = base
        self.order = order
        self.row_cols = []
        self.row_index = []
        m = np.arange(Z)
        for r in range(ROWS):
            cols = [c for c in range(COLS) if base[r][c] >= 0]
            self.row_cols.append(cols)
            self.row_index.append(np.array([c * Z + (m + base[r][c]) % Z for c in cols]))
        self.row_lanes = [np.ascontiguousarray(index.T) for index in self.row_index]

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
        text = f.read()
    return Code(gen_code.parse(text), package_order(text))


def package_order(text):
    # Layer order of the min-sum schedule, the row decoded at each position
    match = re.search(r"LAYER_ORDER \[CODE_ROWS\] = '\{([^}]*)\}", text)
    if not match:
        raise SystemExit("package has no LAYER_ORDER table")
    order = [int(v) for v in re.findall(r"\d+", match.group(1))]
    if sorted(order) != list(range(ROWS)):
        raise SystemExit("LAYER_ORDER %s is not a permutation of the %d rows"
                         % (" ".join(str(v) for v in order), ROWS))
    return order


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
# Fixed-point layered min-sum, integer port of eu_ms
# -----------------------------------------------------------------------------
# A cap above FIXED_MAX_ITER, other limits or a float type are for analysis
# only, because eu_ms stops at 20 and saturates as below.
SPEC_LIMITS = (LLR_LIMIT, MSG_LIMIT, POST_LIMIT)


# The specified rule, of which a case file carries the offset alone
SPEC_RULE = ["linear", "39", "wide", "1", "second", "2"]


class Rule:
    """Check-node magnitudes of the specified rule and of screened candidates.

    The specified rule is linear 39, wide 1, second 2 (section 7.2): a log-sum
    of the weights round(2^((39 - |q|) / 2)) in half-bit steps, with the first
    and second edges leaving their own weight out, and posteriors rebuilt from
    the 8-bit extrinsic value (wide). The other fields exist for screening.
    Without linear, count or ideal, a check sends low = f(min1) to every edge
    but the first minimum and high = f(min2) to that edge, where
    f(m) = max(m - (m >> shift) - (m >> shift2) - offset - extra, 0) and a
    shift of 0 takes no part. The extra of low is gap0 when min2 = min1 and
    gap1 when min2 = min1 + 1, and that of high the same of min3 - min2 when
    third is set. Before iteration early_iters, early is added to both. A
    check with near or more inputs at min1 or min1 + 1 adds near_extra to low.
    Count subtracts a log2 (half set: 2 log2) of the inputs within frac steps
    of each minimum, each weighted by its distance (exclude: per edge without
    its own weight, single: the second from the counts of the first). Ideal
    is an exact sum-product per edge at ideal / 1000 steps a nat.
    """
    FIELDS = ("offset", "shift", "shift2", "gap0", "gap1", "third", "early", "early_iters", "near",
              "near_extra", "count", "frac", "round", "half", "exclude",
              "ideal", "wide", "single", "linear", "tie", "second")

    def __init__(self, offset=OFFSET, shift=0, shift2=0, gap0=0, gap1=0, third=0, early=0, early_iters=0,
                 near=0, near_extra=0, count=0, frac=0, round=0, half=0, exclude=0,
                 ideal=0, wide=0, single=0, linear=0, tie=0, second=0):
        self.offset = offset
        self.shift = shift
        self.shift2 = shift2
        self.gap0 = gap0
        self.gap1 = gap1
        self.third = third
        self.early = early
        self.early_iters = early_iters
        self.near = near
        self.near_extra = near_extra
        self.count = count
        self.frac = frac
        self.round = round
        self.half = half
        self.exclude = exclude
        self.ideal = ideal
        self.wide = wide
        self.single = single
        self.linear = linear
        self.tie = tie
        self.second = second

    @classmethod
    def spec(cls, offset=OFFSET):
        return cls.parse(SPEC_RULE + ["offset", str(offset)])

    def header(self):
        if self.values() != Rule.spec(self.offset).values():
            raise SystemExit("the model bench decodes with the specified rule only, not %s" % self.text())
        return "offset %d" % self.offset

    def values(self):
        return [getattr(self, name) for name in self.FIELDS]

    def text(self):
        return " ".join("%s %s" % (name, value) for name, value in zip(self.FIELDS, self.values()))

    @classmethod
    def parse(cls, words):
        rule = cls()
        for name, value in zip(words[::2], words[1::2]):
            if name not in cls.FIELDS:
                raise SystemExit("unknown rule field %s" % name)
            setattr(rule, name, int(value))
        return rule

    def gap_extra(self, gap):
        return np.where(gap == 0, self.gap0, np.where(gap == 1, self.gap1, 0))

    def scaled(self, m):
        if self.shift:
            m = m - (m >> self.shift) - ((m >> self.shift2) if self.shift2 else 0)
        return m

    def magnitudes(self, min1, min2, min3, near, iteration):
        offset = self.offset + (self.early if iteration < self.early_iters else 0)
        low = self.scaled(min1) - offset
        high = self.scaled(min2) - offset
        low = low - self.gap_extra(min2 - min1)
        if self.third:
            high = high - self.gap_extra(min3 - min2)
        if self.near:
            low = low - np.where(near >= self.near, self.near_extra, 0)
        if self.count:
            low = low - self.log_count(near[0])
            high = high - self.log_count(near[1])
        return np.maximum(low, 0), np.maximum(high, 0)

    def steps(self):
        return 2 if self.half else 1

    def weight_table(self):
        k = self.steps()
        return [int(math.floor(2.0 ** (self.frac - d / k) + 0.5)) for d in range(self.frac * k + 1)]

    def thresholds(self):
        k = self.steps()
        bias = 0.5 if self.round else 0.0
        return [int(math.ceil(2.0 ** (self.frac + (j - bias) / k) - 1e-9)) for j in range(1, 8 * k)]

    def log_count(self, weight):
        value = np.zeros(weight.shape, dtype=weight.dtype)
        for threshold in self.thresholds():
            value += weight >= threshold
        return value


    def edge_magnitudes(self, magnitude, min1, min2, near, iteration):
        # Each edge's own weight left out of the first weight
        table = np.array(self.weight_table() + [0] * 64)
        own = table[np.minimum(magnitude - min1[:, :, None], 63)]
        low = min1[:, :, None] - self.offset - self.log_count(near[0][:, :, None] - own)
        high = min2 - self.offset - self.log_count(near[1])
        return np.maximum(low, 0), np.maximum(high, 0)


class FloatRule(Rule):
    # Float offset min-sum for analysis
    def magnitudes(self, min1, min2, min3, near, iteration):
        return np.maximum(min1 - self.offset, 0), np.maximum(min2 - self.offset, 0)


def ideal_magnitudes(magnitude, rule):
    # Analysis only: exact sum-product of the other inputs at ideal / 1000 LSB
    # per nat, rounded, less the offset
    scale = rule.ideal / 1000.0
    t = np.tanh(magnitude / (2.0 * scale))
    zero = t == 0
    logs = np.log(np.where(zero, 1.0, t))
    total = logs.sum(axis=2, keepdims=True)
    zeros = zero.sum(axis=2, keepdims=True)
    product = np.exp(total - logs)
    product = np.where((zeros - zero) > 0, 0.0, product)
    value = np.floor(2.0 * scale * np.arctanh(np.minimum(product, 1 - 1e-15)) + 0.5).astype(magnitude.dtype)
    return np.maximum(value - rule.offset, 0)


def half_log(weight):
    # round(2 log2(weight)) from the leading one and four bits below it
    lead = np.zeros(weight.shape, dtype=weight.dtype)
    for k in range(1, 40):
        lead += weight >= (1 << k)
    mantissa = np.where(lead >= 4, weight >> np.maximum(lead - 4, 0), weight << np.maximum(4 - lead, 0)) & 15
    return 2 * lead + (mantissa >= 3) + (mantissa >= 11)


def check_weights(base):
    return np.array([int(math.floor(2.0 ** ((base - m) / 2.0) + 0.5)) for m in range(MSG_LIMIT + 1)],
                    dtype=np.int64)


def linear_magnitudes(magnitude, min1, min2, rule):
    # Log-sum of the weights round(2^((linear - m) / 2)), without one edge's own
    # weight as the rule says
    table = check_weights(rule.linear)
    terms = table[magnitude]
    total = terms.sum(axis=2)

    def value(sum_):
        return np.clip(rule.linear - half_log(sum_) - rule.offset, 0, MSG_LIMIT).astype(magnitude.dtype)

    high = value(total - table[min1])
    if rule.exclude:
        return value(total[:, :, None] - terms), high
    if rule.second == 1:
        return value(total - table[min2]), high
    if rule.second == 2:
        # The second minimum's edge, the lower of two equal ones
        position = np.arange(magnitude.shape[2])[None, None, :]
        first = np.argmin(magnitude, axis=2)[:, :, None]
        masked = np.where(position == first, MSG_LIMIT + 1, magnitude)
        second = np.argmin(masked, axis=2)[:, :, None]
        return np.where(position == second, value(total - table[min2])[:, :, None],
                        value(total)[:, :, None]), high
    low = value(total)
    if rule.tie:
        low = np.where(min1 == min2, high, low)
    return low, high


def weights(magnitude, min1, min2, table, single=0):
    # Inputs at min + d weighted table[d]. The second weight leaves out the
    # first minimum. With single set, the second weight is taken from the
    # counts of the first, so levels beyond min1 + len(table) - 1 are lost.
    first = np.zeros(min1.shape, dtype=magnitude.dtype)
    second = np.zeros(min1.shape, dtype=magnitude.dtype)
    counts = [np.count_nonzero(magnitude == (min1 + d)[:, :, None], axis=2) for d in range(len(table))]
    gap = min2 - min1
    for d, w in enumerate(table):
        first += counts[d] * w
        if single:
            level = gap + d
            for e in range(d, len(table)):
                second += np.where(level == e, counts[e] * w, 0)
        else:
            second += np.count_nonzero(magnitude == (min2 + d)[:, :, None], axis=2) * w
    second -= (min1 == min2) * table[0]
    return first, second


def decode_batch(code, channels, rule, max_iter, cap=FIXED_MAX_ITER, traces=None, limits=SPEC_LIMITS,
                 dtype=np.int32, order=None):
    # Codewords in rows, each stopping at its own first zero syndrome. An order
    # other than LAYER_ORDER of eu_code_pkg is for screening only, because the
    # schedule and the model decode in that order.
    llr_limit, msg_limit, post_limit = limits
    layers = code.order if order is None else order
    limit = min(max_iter, cap)
    count = channels.shape[0]
    channels = np.clip(channels.astype(dtype), -llr_limit, llr_limit)
    posterior = channels.copy()
    check = [np.zeros((count,) + index.shape, dtype=dtype) for index in code.row_lanes]
    ids = np.arange(count)
    ok = np.zeros(count, dtype=bool)
    iterations = np.zeros(count, dtype=int)
    hard = (posterior < 0).astype(np.uint8)
    iteration = 0
    while iteration < limit and ids.size:
        for r in layers:
            index = code.row_lanes[r]
            extrinsic = np.clip(posterior[:, index] - check[r], -post_limit, post_limit)
            q = np.clip(extrinsic, -msg_limit, msg_limit)
            magnitude = np.abs(q)
            negative = q < 0
            where = np.argmin(magnitude, axis=2)
            order = np.partition(magnitude, 2, axis=2)
            min1, min2, min3 = order[:, :, 0], order[:, :, 1], order[:, :, 2]
            near = None
            if rule.near:
                near = np.count_nonzero(magnitude <= min1[:, :, None] + 1, axis=2)
            if rule.count:
                near = weights(magnitude, min1, min2, rule.weight_table(), rule.single)
            edge = np.arange(index.shape[1])[None, None, :]
            if rule.ideal:
                others = ideal_magnitudes(magnitude, rule)
            elif rule.linear:
                low, high = linear_magnitudes(magnitude, min1, min2, rule)
                others = np.where(edge == where[:, :, None], high[:, :, None],
                                  low if low.ndim == 3 else low[:, :, None])
            elif rule.exclude:
                low, high = rule.edge_magnitudes(magnitude, min1, min2, near, iteration)
                others = np.where(edge == where[:, :, None], high[:, :, None], low)
            else:
                low, high = rule.magnitudes(min1, min2, min3, near, iteration)
                others = np.where(edge == where[:, :, None], high[:, :, None], low[:, :, None])
            parity = (np.count_nonzero(negative, axis=2) & 1).astype(bool)
            message = np.where(parity[:, :, None] ^ negative, -others, others).astype(dtype)
            check[r] = message
            posterior[:, index] = np.clip((extrinsic if rule.wide else q) + message, -post_limit, post_limit)
        iteration += 1
        now = (posterior < 0).astype(np.uint8)
        weight = np.zeros(ids.size, dtype=int)
        for index in code.groups:
            weight += np.count_nonzero(np.bitwise_xor.reduce(now[:, index], axis=2), axis=(1, 2))
        if traces is not None:
            for i, w in zip(ids, weight):
                traces[i].append(int(w))
        hard[ids] = now
        iterations[ids] = iteration
        done = weight == 0
        ok[ids[done]] = True
        if done.any():
            keep = ~done
            ids = ids[keep]
            posterior = posterior[keep]
            check = [c[keep] for c in check]
    corrected = np.where(ok, np.count_nonzero(hard != (channels < 0), axis=1), 0)
    return ok, iterations, corrected, hard


def decode_fixed(code, channel, rule, max_iter, cap=FIXED_MAX_ITER, trace=None, limits=SPEC_LIMITS,
                 dtype=np.int32, order=None):
    traces = None if trace is None else [trace]
    ok, iterations, corrected, hard = decode_batch(code, channel[None, :], rule, max_iter, cap, traces,
                                                   limits, dtype, order)
    return bool(ok[0]), int(iterations[0]), int(corrected[0]), hard[0]


# -----------------------------------------------------------------------------
# Case and result files
# -----------------------------------------------------------------------------
def to_hex(bits):
    nibbles = bits.reshape(-1, 4) @ np.array([1, 2, 4, 8])
    return "".join("0123456789abcdef"[v] for v in nibbles)


def from_hex(text):
    nibbles = np.array([int(ch, 16) for ch in text])
    return ((nibbles[:, None] >> np.arange(4)) & 1).astype(np.uint8).ravel()


def write_cases(path, table, rule, max_iter, cases):
    with open(path, "w") as f:
        f.write("table %s %s max_iter %d\n" % (" ".join(str(v) for v in table), rule.header(), max_iter))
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
        if args.rule:
            self.rule = Rule.parse(["offset", str(args.offset)] + args.rule[0])
        else:
            self.rule = Rule.spec(args.offset)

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


def read_header(path):
    with open(path) as f:
        header = f.readline().split()
    return np.array([int(v) for v in header[1:9]]), Rule.spec(int(header[10]))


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
            floats[int(fields[1])] = tuple(int(v) for v in fields[2:6])
    return floats


# -----------------------------------------------------------------------------
# Floating results kept between runs
# -----------------------------------------------------------------------------
# The floating decoder does not depend on the min-sum settings, so its result
# of each codeword is kept with a CRC of the codes and bits, and a cached line
# is used only for the very same codeword.
def case_crc(codes, bits):
    return zlib.crc32(codes.tobytes() + bits.tobytes())


def cache_path(cache, point):
    return os.path.join(cache, "s%04d_d%04d_r%d.float" % (round(point.sigma * 1000),
                                                         round(point.delta * 1000), point.seed))


def read_cache(cache, point, cases):
    path = cache_path(cache, point)
    crcs = {number: case_crc(codes, bits) for number, codes, bits in cases}
    floats = {}
    if os.path.exists(path):
        with open(path) as f:
            for line in f:
                fields = line.split()
                if len(fields) == 7 and fields[0] == "cw" and crcs.get(int(fields[1])) == int(fields[6]):
                    floats[int(fields[1])] = tuple(int(v) for v in fields[2:6])
    return floats


def add_to_cache(cache, point, cases, floats):
    os.makedirs(cache, exist_ok=True)
    known = read_cache(cache, point, cases)
    with open(cache_path(cache, point), "a") as f:
        for number, codes, bits in cases:
            if number in floats and number not in known:
                f.write("cw %d %d %d %d %d %d\n" % ((number,) + tuple(floats[number])
                                                     + (case_crc(codes, bits),)))


def write_floats(path, cases, floats):
    with open(path, "w") as f:
        for number, _, _ in cases:
            f.write("cw %d %d %d %d %d\n" % ((number,) + tuple(floats[number])))


def float_result(number):
    code, cases, llr = SHARED["code"], SHARED["cases"], SHARED["llr"]
    _, codes, bits = cases[number]
    ok, iterations, hard = decode_float(code, llr[codes])
    good = ok and np.array_equal(hard, bits)
    return number, (int(ok), iterations, int(good), int(np.count_nonzero((codes & 1) != bits)))


def cached_floats(code, point, cases, cache, jobs):
    floats = read_cache(cache, point, cases)
    missing = [i for i, (number, _, _) in enumerate(cases) if number not in floats]
    if not missing:
        return floats

    # Lines are appended as they come, so a stopped fill keeps its work
    os.makedirs(cache, exist_ok=True)
    SHARED.update(code=code, cases=cases, llr=point.llr)
    with multiprocessing.get_context("fork").Pool(jobs) as pool, open(cache_path(cache, point), "a") as f:
        for number, result in pool.imap(float_result, missing, chunksize=4):
            f.write("cw %d %d %d %d %d %d\n" % ((number,) + result
                                                 + (case_crc(*cases[number][1:]),)))
            f.flush()
            floats[number] = result
    return floats


def compare(code, table, rule, cases, results):
    # Port decodes in batches, each codeword stopping on its own
    mismatches = 0
    for start in range(0, len(cases), BATCH):
        part = cases[start:start + BATCH]
        channels = np.stack([table[codes] for _, codes, _ in part])
        decoded = zip(*decode_batch(code, channels, rule, FIXED_MAX_ITER))
        for (number, codes, bits), (port_ok, port_iterations, port_corrected, port_hard) in zip(part, decoded):
            if number not in results:
                print("codeword %d has no model result" % number)
                mismatches += 1
                continue
            ok, iterations, corrected, match, decisions = results[number]
            port_match = int(np.array_equal(port_hard, bits))
            port = (int(port_ok), int(port_iterations), int(port_corrected), port_match)
            same = (ok, iterations, corrected, match) == port and np.array_equal(decisions, port_hard)
            if not same:
                mismatches += 1
                print("codeword %d: model ok %d iter %d corrected %d match %d, port ok %d iter %d "
                      "corrected %d match %d, decisions differ in %d bits"
                      % ((number, ok, iterations, corrected, match) + port
                         + (np.count_nonzero(decisions != port_hard),)))
    return mismatches


def shard_jobs(out, point, cases, shards):
    jobs = []
    size = math.ceil(len(cases) / shards)
    for s in range(shards):
        part = cases[s * size:(s + 1) * size]
        if not part:
            continue
        path = os.path.join(out, "%s_%d.cases" % (point.tag(), s))
        write_cases(path, point.table, point.rule, FIXED_MAX_ITER, part)
        jobs.append((path, path.replace(".cases", ".results")))
    return jobs


def print_setup(point):
    print("channel      mu %.2f, reads at 0 and +-%.3f" % (MU, point.delta))
    print("sigma %.3f   seed %d, exact LLR %s" % (point.sigma, point.seed,
                                                   " ".join("%.3f" % v for v in point.llr)))
    print("             table %s, %s, max_iter %d"
          % (" ".join(str(v) for v in point.table), point.rule.text(), FIXED_MAX_ITER))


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
                ok, _, _, hard = decode_fixed(code, point.table[codes], point.rule, FIXED_MAX_ITER)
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


BATCH = 8


def chunk_errors(task):
    number, start = task
    table, rule, order = SHARED["candidates"][number]
    part = SHARED["cases"][start:start + BATCH]
    channels = np.stack([table[codes] for _, codes, _ in part])
    bits = np.stack([sent for _, _, sent in part])
    ok, _, _, hard = decode_batch(SHARED["code"], channels, rule, SHARED["cap"], cap=SHARED["cap"],
                                  limits=SHARED["limits"], order=order)
    return number, int(np.count_nonzero(~(ok & np.all(hard == bits, axis=1))))


def candidate_errors(code, cases, candidates, jobs, cap=FIXED_MAX_ITER, limits=SPEC_LIMITS):
    SHARED.update(code=code, cases=cases, candidates=candidates, cap=cap, limits=limits)
    tasks = [(n, start) for n in range(len(candidates)) for start in range(0, len(cases), BATCH)]
    errors = [0] * len(candidates)
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        for number, count in pool.imap_unordered(chunk_errors, tasks):
            errors[number] += count
    return errors


def layer_order(words):
    if words is None:
        return None
    order = [int(v) for v in words]
    if sorted(order) != list(range(ROWS)):
        raise SystemExit("layer order %s is not a permutation of the %d rows" % (" ".join(words), ROWS))
    return order


def order_text(order):
    return "schedule order" if order is None else "order " + " ".join(str(v) for v in order)


def cmd_search(args, code):
    rules = args.rule or [[]]
    orders = [layer_order(words) for words in args.order] if args.order else [None]
    candidates = [(strong, weak, offset, words, order) for strong in args.strong for weak in args.weak
                  for offset in args.offsets for words in rules for order in orders if weak <= strong]
    print("%-7s %-6s %-5s %-5s %-6s %-6s %-5s %-6s %-7s %s"
          % ("sigma", "delta", "seed", "cw", "float", "strong", "weak", "fixed", "ratio", "rule"), flush=True)
    for sigma in args.sigma:
        for delta in args.deltas:
            args.delta = delta
            point = Point(sigma, args.codewords, args.seed, args)
            cases = generate(code, point)
            floats = cached_floats(code, point, cases, args.cache, args.jobs)
            float_count = sum(1 for v in floats.values() if not v[2])
            built = [(table_of_magnitudes(strong, weak), Rule.parse(["offset", str(offset)] + words), order)
                     for strong, weak, offset, words, order in candidates]
            if (args.msg_limit, args.post_limit) != (MSG_LIMIT, POST_LIMIT) or args.cap is not None:
                cap = args.cap or FIXED_MAX_ITER
                print("analysis: message limit %d, posterior limit %d, %d iterations"
                      % (args.msg_limit, args.post_limit, cap))
                errors = candidate_errors(code, cases, built, args.jobs, cap,
                                          (LLR_LIMIT, args.msg_limit, args.post_limit))
            else:
                errors = candidate_errors(code, cases, built, args.jobs)
            rows = sorted(zip(errors, candidates, built), key=lambda row: row[0])
            for count, (strong, weak, _, _, _), (_, rule, order) in rows:
                ratio = count / float_count if float_count else math.inf
                print("%-7.3f %-6.3f %-5d %-5d %-6d %-6d %-5d %-6d %-7.2f %s, %s"
                      % (sigma, delta, point.seed, point.count, float_count, strong, weak, count, ratio,
                         rule.text(), order_text(order)), flush=True)
    return 0


def frame_fate(number):
    code, cases, table, rule, cap = (SHARED[k] for k in ("code", "cases", "table", "rule", "cap"))
    _, codes, bits = cases[number]
    trace = []
    if SHARED["float_offset"] is None:
        ok, iterations, _, hard = decode_fixed(code, table[codes], rule, cap, cap=cap, trace=trace,
                                               limits=SHARED["limits"], order=SHARED["order"])
    else:
        ok, iterations, _, hard = decode_fixed(code, SHARED["llr"][codes],
                                               FloatRule(offset=SHARED["float_offset"]), cap,
                                               cap=cap, trace=trace, limits=(math.inf,) * 3,
                                               dtype=np.float64, order=SHARED["order"])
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
    cap = max(args.cap or 40, FIXED_MAX_ITER)
    SHARED.update(code=code, cases=generate(code, point), llr=point.llr, table=point.table,
                  rule=point.rule, cap=cap, float_offset=args.float_offset,
                  limits=(LLR_LIMIT, args.msg_limit, args.post_limit),
                  order=layer_order(args.order[0]) if args.order else None)
    if args.order:
        print("analysis: layers in %s" % order_text(SHARED["order"]))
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
    mismatches = compare(code, point.table, point.rule, cases, results)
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
    points = run_points(args)
    jobs = []
    for point in points:
        print_setup(point)
        cases = generate(code, point)
        write_cases(os.path.join(args.out, "%s_sample.cases" % point.tag()), point.table, point.rule,
                    FIXED_MAX_ITER, cases[:args.sample])
        jobs += [(point, job) for job in shard_jobs(args.out, point, cases, args.shards)]

    # Model and floating shards share a limit on processes, so a run never
    # takes more than --jobs cores of the shared machine. A shard whose
    # floating results are all cached takes them from the cache.
    tasks = []
    fresh = []
    for point, (case_path, results) in jobs:
        tasks.append(([args.bench, "+CASES=" + case_path, "+RESULTS=" + results], results + ".log"))
        part = read_cases(case_path)
        cached = read_cache(args.cache, point, part)
        float_path = case_path.replace(".cases", ".float")
        if len(cached) == len(part):
            write_floats(float_path, part, cached)
            continue
        if os.path.exists(float_path):
            os.remove(float_path)
        fresh.append((point, part, float_path))
        tasks.append(([sys.executable, os.path.abspath(__file__), "float", "--package", args.package,
                       "--sigma", str(point.sigma), "--delta", str(point.delta), "--cases", case_path],
                      case_path.replace(".cases", ".float.log")))
    print("%d of %d shards take floating results from the cache" % (len(jobs) - len(fresh), len(jobs)))
    start = time.time()
    failed = run_limited(tasks, args.jobs) > 0
    print("floating decoder and model %.0f s" % (time.time() - start))
    for point, part, float_path in fresh:
        if os.path.exists(float_path):
            add_to_cache(args.cache, point, part, read_floats(float_path))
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


def run_points(args):
    # Every measured point takes its own seed, never the screening seed
    seeds = args.seeds or []
    if len(seeds) != len(args.sigma):
        raise SystemExit("--seeds needs one seed for each of the %d points" % len(args.sigma))
    if len(set(seeds)) != len(seeds) or args.screen_seed in seeds:
        raise SystemExit("seeds %s are not distinct from each other and from the screening seed %s"
                         % (" ".join(str(v) for v in seeds), args.screen_seed))
    return [Point(sigma, args.codewords, seed, args) for sigma, seed in zip(args.sigma, seeds)]


def cmd_floats(args, code):
    for point in run_points(args):
        floats = cached_floats(code, point, generate(code, point), args.cache, args.jobs)
        errors = sum(1 for v in floats.values() if not v[2])
        print("sigma %.3f seed %d: float frame errors %d of %d" % (point.sigma, point.seed, errors,
                                                                  len(floats)), flush=True)
    return 0


def cmd_compare(args, code):
    table, rule = read_header(args.cases)
    cases = read_cases(args.cases)
    mismatches = compare(code, table, rule, cases,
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
        table, rule = read_header(sample_path)
        mismatches = compare(code, table, rule, read_cases(sample_path), results)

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
                                           "summary", "floats"])
    ap.add_argument("--package", default="rtl/pkg/eu_code_pkg.sv")
    ap.add_argument("--bench", default="build/accuracy/Vtb_accuracy")
    ap.add_argument("--out", default="build/accuracy")
    ap.add_argument("--sigma", type=float, nargs="+", default=[0.45])
    ap.add_argument("--codewords", type=int, default=2000)
    ap.add_argument("--sample", type=int, default=20)
    ap.add_argument("--shards", type=int, default=4)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--seeds", type=int, nargs="+")
    ap.add_argument("--screen-seed", type=int)
    ap.add_argument("--scale", type=float, default=SCALE)
    ap.add_argument("--table", type=int, nargs=2, metavar=("STRONG", "WEAK"))
    ap.add_argument("--delta", type=float, default=DELTA)
    ap.add_argument("--offset", type=int, default=OFFSET)
    ap.add_argument("--fixed", action="store_true")
    ap.add_argument("--deltas", type=float, nargs="+", default=[DELTA])
    ap.add_argument("--strong", type=int, nargs="+", default=[8, 10, 12, 15])
    ap.add_argument("--weak", type=int, nargs="+", default=[1, 2, 3, 4])
    ap.add_argument("--offsets", type=int, nargs="+", default=[0, 1, 2, 3])
    ap.add_argument("--cap", type=int)
    ap.add_argument("--traces", type=int, default=0)
    ap.add_argument("--jobs", type=int, default=3)
    ap.add_argument("--msg-limit", type=int, default=MSG_LIMIT)
    ap.add_argument("--post-limit", type=int, default=POST_LIMIT)
    ap.add_argument("--float-offset", type=float)
    ap.add_argument("--cases")
    ap.add_argument("--cache", default="build/accuracy/float")
    ap.add_argument("--rule", nargs="+", action="append", metavar="FIELD VALUE")
    ap.add_argument("--order", nargs=ROWS, action="append", metavar="ROW")
    args = ap.parse_args()
    code = load_code(args.package)
    return {"sweep": cmd_sweep, "search": cmd_search, "diagnose": cmd_diagnose, "check": cmd_check,
            "run": cmd_run, "float": cmd_float, "compare": cmd_compare,
            "summary": cmd_summary, "floats": cmd_floats}[args.command](args, code)


if __name__ == "__main__":
    sys.exit(main())
