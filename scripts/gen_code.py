#!/usr/bin/env python3
# =============================================================================
# gen_code.py : base matrix and schedule tables for eu_code_pkg
# =============================================================================
"""Generate rtl/pkg/eu_code_pkg.sv, or check the committed copy.

  gen_code.py --out rtl/pkg/eu_code_pkg.sv     write the package
  gen_code.py --check rtl/pkg/eu_code_pkg.sv   parse the package, check girth,
                                               encode random messages, and
                                               compare with a fresh generation
  gen_code.py --z 32 --out build/layout/eu_code_z32.svh
                                               write the layout table at a
                                               reduced circulant size
  gen_code.py --z 32 --check build/layout/eu_code_z32.svh

A layout table is the full base matrix with every shift taken modulo the
reduced size. The parity part keeps its shifts of 0 and 1, so the
dual-diagonal stays and every check but girth still holds.
"""
import argparse
import random
import re
import sys

import numpy as np

Z = 256
LAYOUT_Z = (128, 64, 32, 16, 8)
FORMAT_MIN_Z = 64
ROWS = 16
COLS = 145
SYS_COLS = 129
P0_COL = 129
SYS_WEIGHT = 4
P0_SHIFT = 1
P0_MID_ROW = 7
SEED = 20261219
BEATS = 73
EDGE_SLOTS = 8
CRC_W = 16
CRC_POLY = 0xA2EB
CRC_INIT = 0xFFFF
CRC_A_BEATS = 32


# -----------------------------------------------------------------------------
# Construction
# -----------------------------------------------------------------------------
def parity_part(base):
    base[0][P0_COL] = P0_SHIFT
    base[P0_MID_ROW][P0_COL] = 0
    base[ROWS - 1][P0_COL] = P0_SHIFT
    for j in range(ROWS - 1):
        base[j][P0_COL + 1 + j] = 0
        base[j + 1][P0_COL + 1 + j] = 0


def has_four_cycle_with(base, col):
    rows = [r for r in range(ROWS) if base[r][col] >= 0]
    for other in range(COLS):
        if other == col:
            continue
        shared = [r for r in rows if base[r][other] >= 0]
        for i in range(len(shared)):
            for j in range(i + 1, len(shared)):
                a, b = shared[i], shared[j]
                d = (base[a][col] - base[b][col] - base[a][other] + base[b][other]) % Z
                if d == 0:
                    return True
    return False


def build():
    rng = random.Random(SEED)
    base = [[-1] * COLS for _ in range(ROWS)]
    parity_part(base)

    # Row loads of the systematic part: the rows that carry three parity
    # circulants take one fewer systematic edge.
    total = SYS_COLS * SYS_WEIGHT
    load = [total // ROWS] * ROWS
    extra = total - sum(load)
    spare_rows = [r for r in range(ROWS) if r != P0_MID_ROW]
    for r in spare_rows[:extra]:
        load[r] += 1

    for col in range(SYS_COLS):
        for _attempt in range(2000):
            remaining = SYS_COLS - col
            weights = [load[r] / remaining + rng.random() * 1e-3 for r in range(ROWS)]
            order = sorted(range(ROWS), key=lambda r: -weights[r])
            rows = order[:SYS_WEIGHT]
            for r in rows:
                base[r][col] = rng.randrange(Z)
            if not has_four_cycle_with(base, col):
                break
            for r in rows:
                base[r][col] = -1
        else:
            raise SystemExit("no four-cycle-free placement for column %d" % col)
        for r in rows:
            load[r] -= 1
    return base


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_girth(base, z=Z):
    for c1 in range(COLS):
        for c2 in range(c1 + 1, COLS):
            shared = [r for r in range(ROWS) if base[r][c1] >= 0 and base[r][c2] >= 0]
            for i in range(len(shared)):
                for j in range(i + 1, len(shared)):
                    a, b = shared[i], shared[j]
                    d = (base[a][c1] - base[b][c1] - base[a][c2] + base[b][c2]) % z
                    if d == 0:
                        return "four-cycle at rows %d,%d columns %d,%d" % (a, b, c1, c2)
    return None


def check_structure(base):
    for c in range(SYS_COLS):
        w = sum(1 for r in range(ROWS) if base[r][c] >= 0)
        if w != SYS_WEIGHT:
            return "column %d has weight %d" % (c, w)
    expect = [[-1] * COLS for _ in range(ROWS)]
    parity_part(expect)
    for r in range(ROWS):
        for c in range(P0_COL, COLS):
            if base[r][c] != expect[r][c]:
                return "parity part differs at row %d column %d" % (r, c)
    weights = [sum(1 for c in range(COLS) if base[r][c] >= 0) for r in range(ROWS)]
    if max(weights) - min(weights) > 1:
        return "row weights unbalanced: %s" % weights
    return None


def rot(v, s):
    # out[j] = v[(j + s) mod Z], the product of P^s with v
    return np.roll(v, -s)


def syndrome(base, cols):
    syn = np.zeros((ROWS, len(cols[0])), dtype=np.uint8)
    for r in range(ROWS):
        for c in range(COLS):
            if base[r][c] >= 0:
                syn[r] ^= rot(cols[c], base[r][c])
    return syn


def encode(base, sys_cols):
    lam = np.zeros((ROWS, len(sys_cols[0])), dtype=np.uint8)
    for r in range(ROWS):
        for c in range(SYS_COLS):
            if base[r][c] >= 0:
                lam[r] ^= rot(sys_cols[c], base[r][c])
    p0 = np.bitwise_xor.reduce(lam, axis=0)
    par = [p0]
    prev = lam[0] ^ rot(p0, P0_SHIFT)
    par.append(prev)
    for i in range(1, ROWS - 1):
        nxt = lam[i] ^ prev
        if i == P0_MID_ROW:
            nxt ^= p0
        par.append(nxt)
        prev = nxt
    return list(sys_cols) + par


def check_solvable(base, z=Z):
    rng = np.random.default_rng(SEED)
    for _ in range(4):
        sys_cols = [rng.integers(0, 2, z, dtype=np.uint8) for _ in range(SYS_COLS)]
        cw = encode(base, sys_cols)
        if syndrome(base, cw).any():
            return "encoded codeword has a non-zero syndrome"
    return None


# -----------------------------------------------------------------------------
# Derived tables
# -----------------------------------------------------------------------------
def degree_class(w):
    return {4: 0, 3: 1, 2: 2}[w]


def tables(base):
    col_edges = []
    for c in range(COLS):
        col_edges.append([(r, base[r][c]) for r in range(ROWS) if base[r][c] >= 0])
    beat = []
    for b in range(BEATS):
        slots = []
        for half in range(2):
            c = 2 * b + half
            edges = col_edges[c] if c < COLS else []
            for e in range(4):
                if e < len(edges):
                    slots.append((1, edges[e][0], edges[e][1]))
                else:
                    slots.append((0, 0, 0))
        beat.append(slots)

    sched = []
    reads, _writes = ms_orders(base)
    for r in LAYER_ORDER:
        cols = reads[r]
        for i, c in enumerate(cols):
            sched.append((r, c, base[r][c], 1 if i == 0 else 0, 1 if i == len(cols) - 1 else 0))
    return col_edges, beat, sched


# -----------------------------------------------------------------------------
# Min-sum schedule and its stall estimate
# -----------------------------------------------------------------------------
# Pipeline distances of eu_ms in cycles, counted between issue cycles
MS_RD_GAP = 7       # last read of a layer to its first write
MS_FWD_GAP = 2      # write of a column to a read that takes it forwarded
MS_WR_GAP = 4       # write of a column to a read that sees it in the RAM
MS_ITER_GAP = 8     # last write of an iteration to the first of the next
MS_QBANKS = 3       # layers held in the message buffer
MS_HOLDS = 2        # layers of check state held for the write engine
MS_ITERS = 20

# Row decoded at each layer position. The most-shared order, adopted by the
# schedule screening on seed 500 of the verification plan.
LAYER_ORDER = [0, 8, 1, 7, 6, 9, 10, 4, 12, 5, 11, 14, 2, 3, 13, 15]


def layer_row(position):
    return LAYER_ORDER[position % ROWS]


def ms_orders(base):
    """Read and write order of the circulants of each row.

    A layer writes first the columns that the next layer reads, then those of
    the layer after, and reads last the columns that the two layers before it
    write, in the order they are written. Neighbours are taken in LAYER_ORDER,
    and the last layer of an iteration is followed by the first.
    """
    cols = [[c for c in range(COLS) if base[r][c] >= 0] for r in range(ROWS)]
    writes = [None] * ROWS
    for p, r in enumerate(LAYER_ORDER):
        nxt = set(cols[layer_row(p + 1)])
        after = set(cols[layer_row(p + 2)])
        writes[r] = sorted(cols[r], key=lambda c: (0 if c in nxt else 1 if c in after else 2, c))
    reads = [None] * ROWS
    for p, r in enumerate(LAYER_ORDER):
        prev = writes[layer_row(p - 1)]
        before = writes[layer_row(p - 2)]

        def key(c):
            if c in prev:
                return (2, prev.index(c))
            if c in before:
                return (1, before.index(c))
            return (0, c)
        reads[r] = sorted(cols[r], key=key)
    return reads, writes


MS_OTHERS = 3


def first_index(sched, row):
    return next(i for i, e in enumerate(sched) if e[0] == row)


def flat_table(w, vals, fmt):
    lines = [vals[i:i + 16] for i in range(0, len(vals), 16)]
    for i, chunk in enumerate(lines):
        sep = "," if i < len(lines) - 1 else ""
        w("    " + ", ".join(fmt % v for v in chunk) + sep)
    w("  };")


def check_schedule(base, z=Z):
    if sorted(LAYER_ORDER) != list(range(ROWS)):
        return "layer order is not a permutation of the rows"
    _col_edges, _beat, sched = tables(base)
    slots = ms_write_tables(base, sched, z)
    for r in range(ROWS):
        cols = sorted(c for c in range(COLS) if base[r][c] >= 0)
        if sorted(e[1] for e in sched if e[0] == r) != cols:
            return "read order of row %d is not its row" % r
        if sorted(sl["col"] for sl in slots if sched[sl["sidx"]][0] == r) != cols:
            return "write order of row %d is not its row" % r
    rows = [e[0] for e in sched]
    decode = [r for r in LAYER_ORDER for c in range(COLS) if base[r][c] >= 0]
    if rows != decode or [sched[sl["sidx"]][0] for sl in slots] != rows:
        return "a circulant moved across layers"
    for i, e in enumerate(sched):
        first = i == 0 or sched[i - 1][0] != e[0]
        last = i == len(sched) - 1 or sched[i + 1][0] != e[0]
        if (e[3], e[4]) != (int(first), int(last)):
            return "first or last flag of schedule entry %d is off its layer" % i
    if any(len(sl["others"]) > MS_OTHERS for sl in slots):
        return "a column has more than %d other rows" % MS_OTHERS
    older = ms_timing(base, sched, MS_ITERS)[4]
    if older:
        return "%d reads find two writes of their column in flight" % older
    return None


def print_stalls(base):
    _col_edges, _beat, sched = tables(base)
    for n, stalls, hazard, forwards, cycles in ms_stall_report(base, sched):
        print("min-sum %2d iterations: %d read stall cycles (%d on a pending column), %d forwarded reads,"
              " write stream %d cycles" % (n, stalls, hazard, forwards, cycles))


def ms_write_tables(base, sched, z=Z):
    """Write slots in decode order, each naming its schedule entry."""
    _reads, writes = ms_orders(base)
    index = {(e[0], e[1]): i for i, e in enumerate(sched)}
    first = {}
    for i, e in enumerate(sched):
        first.setdefault(e[0], i)
    slots = []
    for r in LAYER_ORDER:
        for k, c in enumerate(writes[r]):
            sidx = index[(r, c)]
            others = [(r2, (base[r2][c] - base[r][c]) % z) for r2 in range(ROWS)
                      if r2 != r and base[r2][c] >= 0]
            slots.append({"sidx": sidx, "pos": sidx - first[r], "col": c, "shift": base[r][c],
                          "last": 1 if k == len(writes[r]) - 1 else 0, "others": others})
    return slots


def ms_timing(base, sched, iterations):
    """Issue cycles of both engines over the given iterations, no early stop.

    A read of a column waits until MS_FWD_GAP cycles after the write of the
    layer that read it last. It takes the value from the write pipeline when
    it issues less than MS_WR_GAP cycles after that write, else from the RAM.
    Reads that find the write before the newest one still in flight are
    counted as well, because the scoreboard forwards the newest write only.
    """
    slots = ms_write_tables(base, sched)
    layer_reads = [[e for e in sched if e[0] == r] for r in LAYER_ORDER]
    layer_writes = [[s for s in slots if sched[s["sidx"]][0] == r] for r in LAYER_ORDER]
    col_write = {}
    col_older = {}
    older_owed = 0
    last_write = []
    read_time = []
    t = -1
    u = -1
    iter_end = []
    hazard_stalls = 0
    forwards = 0
    hazard_by_iter = []
    forward_by_iter = []
    for it in range(iterations):
        for p in range(ROWS):
            seq = it * ROWS + p
            reads = layer_reads[p]
            for i, e in enumerate(reads):
                t += 1
                window = t
                if i == 0 and seq >= MS_QBANKS:
                    window = max(window, last_write[seq - MS_QBANKS] + 1)
                if i == len(reads) - 1 and seq >= MS_HOLDS:
                    window = max(window, last_write[seq - MS_HOLDS] + 1)
                ready = col_write[e[1]] + MS_FWD_GAP if e[1] in col_write else t
                if ready > window:
                    hazard_stalls += ready - window
                t = max(window, ready)
                if e[1] in col_write and t < col_write[e[1]] + MS_WR_GAP:
                    forwards += 1
                if e[1] in col_older and t < col_older[e[1]] + MS_WR_GAP:
                    older_owed += 1
            read_time.append(t)
            for k, s in enumerate(layer_writes[p]):
                u = max(u + 1, t + MS_RD_GAP)
                if k == 0 and p == 0 and it > 0:
                    u = max(u, iter_end[-1] + MS_ITER_GAP)
                if s["col"] in col_write:
                    col_older[s["col"]] = col_write[s["col"]]
                col_write[s["col"]] = u
            last_write.append(u)
        iter_end.append(u)
        hazard_by_iter.append(hazard_stalls)
        forward_by_iter.append(forwards)
    return read_time, iter_end, hazard_by_iter, forward_by_iter, older_owed


def ms_stall_report(base, sched):
    """Read stalls, forwarded reads and write-stream length of n iterations."""
    read_time, iter_end, hazard, forward, _older = ms_timing(base, sched, MS_ITERS)
    report = []
    for n in (1, 5, MS_ITERS):
        stalls = read_time[n * ROWS - 1] + 1 - n * len(sched)
        report.append((n, stalls, hazard[n - 1], forward[n - 1], iter_end[n - 1] + 1))
    return report


# -----------------------------------------------------------------------------
# Package text
# -----------------------------------------------------------------------------
def sv_array(rows, width):
    return "'{" + ", ".join(width % v for v in rows) + "}"


def crc_of_zeros(bits):
    crc = CRC_INIT
    for _ in range(bits):
        crc = ((crc << 1) & 0xFFFF) ^ (CRC_POLY if crc & 0x8000 else 0)
    return crc


def crc_k(z):
    """CRC of the zero message of CRC-A: 32 beats of 2Z bits and one metadata half."""
    return crc_of_zeros(CRC_A_BEATS * 2 * z + (z - 2 * CRC_W) // 2)


def layout_name(z):
    return "eu_code_z%d.svh" % z


def emit(base, z=Z):
    """The package at the full size, or the table body of a layout size."""
    out = []
    w = out.append
    w("// =============================================================================")
    if z == Z:
        w("// eu_code_pkg.sv : QC-LDPC base matrix and schedule tables (generated)")
        w("// =============================================================================")
        w("// Generated by scripts/gen_code.py --out rtl/pkg/eu_code_pkg.sv. Do not edit.")
        w("")
        w("package eu_code_pkg;")
        w("")
        w("  // A layout build (EU_LAYOUT_Z) takes the table of its reduced size")
        w("`ifdef EU_LAYOUT_Z")
        w("`define EU_CODE_TABLE(z) `\"eu_code_z``z``.svh`\"")
        w("  `include `EU_CODE_TABLE(`EU_LAYOUT_Z)")
        w("`undef EU_CODE_TABLE")
        w("`else")
        body(w, base, z)
        w("`endif")
        w("")
        w("endpackage")
    else:
        w("// %s : layout code table at Z = %d (generated)" % (layout_name(z), z))
        w("// =============================================================================")
        w("// Generated by scripts/gen_code.py --z %d into the build folder. Do not edit." % z)
        w("// The base matrix of the full code with every shift taken modulo %d. Girth" % z)
        w("// is not kept at this size, so the table serves layout and gate runs only")
        w("// and gives no accuracy figure.")
        if z < FORMAT_MIN_Z:
            w("// The codeword format needs Z = %d or more, so CRC_K is left at zero." % FORMAT_MIN_Z)
        w("")
        body(w, base, z)
    return "\n".join(out) + "\n"


def body(w, base, z):
    col_edges, beat, sched = tables(base)
    sw = (z - 1).bit_length()
    shift_typ = "logic [%d:0]" % (sw - 1)
    shift_fmt = "%d'd%%d" % sw
    w("  localparam int CODE_Z       = %d;" % z)
    w("  localparam int CODE_ROWS    = %d;" % ROWS)
    w("  localparam int CODE_COLS    = %d;" % COLS)
    w("  localparam int P0_SHIFT     = %d;" % P0_SHIFT)
    w("  localparam int P0_MID_ROW   = %d;" % P0_MID_ROW)
    w("  localparam int BEAT_SLOTS   = %d;" % EDGE_SLOTS)
    w("  localparam int SCHED_LEN    = %d;" % len(sched))
    w("  localparam int MAX_ROW_DEG  = %d;" % max(sum(1 for c in range(COLS) if base[r][c] >= 0) for r in range(ROWS)))
    w("")
    w("  // CRC of the zero message of CRC-A, the offset of an even XOR of codewords")
    w("  localparam logic [15:0] CRC_K = 16'h%04X;" % (crc_k(z) if z >= FORMAT_MIN_Z else 0))
    w("")
    w("  // ---------------------------------------------------------------------------")
    w("  // Base matrix (BASE_NZ marks a circulant, BASE_SHIFT is its shift)")
    w("  // ---------------------------------------------------------------------------")
    w("  localparam logic BASE_NZ [CODE_ROWS][CODE_COLS] = '{")
    for r in range(ROWS):
        sep = "," if r < ROWS - 1 else ""
        w("    " + sv_array([1 if base[r][c] >= 0 else 0 for c in range(COLS)], "1'b%d") + sep)
    w("  };")
    w("")
    w("  localparam %s BASE_SHIFT [CODE_ROWS][CODE_COLS] = '{" % shift_typ)
    for r in range(ROWS):
        sep = "," if r < ROWS - 1 else ""
        w("    " + sv_array([max(base[r][c], 0) for c in range(COLS)], shift_fmt) + sep)
    w("  };")
    w("")
    w("  // Degree class of a column: 0 for weight 4, 1 for weight 3, 2 for weight 2")
    w("  localparam logic [1:0] COL_CLASS [CODE_COLS] = " +
      sv_array([degree_class(len(col_edges[c])) for c in range(COLS)], "2'd%d") + ";")
    w("")
    w("  localparam logic [2:0] COL_DEGREE [CODE_COLS] = " +
      sv_array([len(col_edges[c]) for c in range(COLS)], "3'd%d") + ";")
    w("")
    w("  // ---------------------------------------------------------------------------")
    w("  // Edges of each beat: slots 0 to 3 belong to column 2b, 4 to 7 to column 2b+1")
    w("  // ---------------------------------------------------------------------------")
    for name, idx, fmt in (("BEAT_EDGE_VALID", 0, "1'b%d"), ("BEAT_EDGE_ROW", 1, "4'd%d"),
                           ("BEAT_EDGE_SHIFT", 2, shift_fmt)):
        typ = {"BEAT_EDGE_VALID": "logic      ", "BEAT_EDGE_ROW": "logic [3:0]",
               "BEAT_EDGE_SHIFT": shift_typ}[name]
        w("  localparam %s %s [%d][BEAT_SLOTS] = '{" % (typ, name, BEATS))
        for b in range(BEATS):
            sep = "," if b < BEATS - 1 else ""
            w("    " + sv_array([s[idx] for s in beat[b]], fmt) + sep)
        w("  };")
        w("")
    w("  // ---------------------------------------------------------------------------")
    w("  // Layered schedule: one entry a circulant, layers in LAYER_ORDER")
    w("  // ---------------------------------------------------------------------------")
    w("  localparam int unsigned LAYER_ORDER [CODE_ROWS] = " + sv_array(LAYER_ORDER, "%d") + ";")
    w("")
    for name, idx, typ, fmt in (("SCHED_ROW", 0, "logic [3:0]", "4'd%d"),
                                ("SCHED_COL", 1, "logic [7:0]", "8'd%d"),
                                ("SCHED_SHIFT", 2, shift_typ, shift_fmt),
                                ("SCHED_FIRST", 3, "logic      ", "1'b%d"),
                                ("SCHED_LAST", 4, "logic      ", "1'b%d")):
        w("  localparam %s %s [SCHED_LEN] = '{" % (typ, name))
        vals = [s[idx] for s in sched]
        lines = [vals[i:i + 16] for i in range(0, len(vals), 16)]
        for i, chunk in enumerate(lines):
            sep = "," if i < len(lines) - 1 else ""
            w("    " + ", ".join(fmt % v for v in chunk) + sep)
        w("  };")
        w("")
    w("  localparam logic [5:0] SCHED_POS [SCHED_LEN] = '{")
    flat_table(w, [i - first_index(sched, e[0]) for i, e in enumerate(sched)], "6'd%d")
    w("")
    slots = ms_write_tables(base, sched, z)
    w("  // ---------------------------------------------------------------------------")
    w("  // Min-sum write order: one slot a circulant, each naming its schedule entry")
    w("  // ---------------------------------------------------------------------------")
    w("  localparam int MS_OTHER_ROWS = %d;" % MS_OTHERS)
    w("")
    for name, key, typ, fmt in (("WRITE_SIDX", "sidx", "logic [9:0]", "10'd%d"),
                                ("WRITE_POS", "pos", "logic [5:0]", "6'd%d"),
                                ("WRITE_COL", "col", "logic [7:0]", "8'd%d"),
                                ("WRITE_SHIFT", "shift", shift_typ, shift_fmt),
                                ("WRITE_LAST", "last", "logic      ", "1'b%d")):
        w("  localparam %s %s [SCHED_LEN] = '{" % (typ, name))
        flat_table(w, [sl[key] for sl in slots], fmt)
        w("")
    w("  // Other rows of the written column and the shift from this row to each")
    for name, idx, typ, fmt in (("WRITE_OTHER_VALID", None, "logic      ", "1'b%d"),
                                ("WRITE_OTHER_ROW", 0, "logic [3:0]", "4'd%d"),
                                ("WRITE_OTHER_SHIFT", 1, shift_typ, shift_fmt)):
        w("  localparam %s %s [SCHED_LEN][MS_OTHER_ROWS] = '{" % (typ, name))
        vals = []
        for sl in slots:
            row = []
            for o in range(MS_OTHERS):
                if o < len(sl["others"]):
                    row.append(1 if idx is None else sl["others"][o][idx])
                else:
                    row.append(0)
            vals.append(row)
        for i, row in enumerate(vals):
            sep = "," if i < len(vals) - 1 else ""
            w("    " + sv_array(row, fmt) + sep)
        w("  };")
        w("")
    w("  // ---------------------------------------------------------------------------")
    w("  // Expected min-sum read stalls, forwarded reads and write-stream length")
    w("  // (no early stop)")
    w("  // ---------------------------------------------------------------------------")
    for n, stalls, hazard, forwards, cycles in ms_stall_report(base, sched):
        w("  localparam int MS_STALLS_%-2d   = %d;" % (n, stalls))
        w("  localparam int MS_HAZARDS_%-2d  = %d;" % (n, hazard))
        w("  localparam int MS_FORWARDS_%-2d = %d;" % (n, forwards))
        w("  localparam int MS_CYCLES_%-2d   = %d;" % (n, cycles))


def parse(text):
    m = re.search(r"BASE_NZ \[CODE_ROWS\]\[CODE_COLS\] = '\{(.*?)\n  \};", text, re.S)
    s = re.search(r"BASE_SHIFT \[CODE_ROWS\]\[CODE_COLS\] = '\{(.*?)\n  \};", text, re.S)
    if not m or not s:
        raise SystemExit("package has no BASE_NZ or BASE_SHIFT table")
    nz = [[int(v) for v in re.findall(r"1'b(\d)", line)] for line in m.group(1).strip().splitlines()]
    sh = [[int(v) for v in re.findall(r"\d+'d(\d+)", line)] for line in s.group(1).strip().splitlines()]
    if len(nz) != ROWS or len(sh) != ROWS or any(len(r) != COLS for r in nz + sh):
        raise SystemExit("base matrix tables have the wrong shape")
    return [[sh[r][c] if nz[r][c] else -1 for c in range(COLS)] for r in range(ROWS)]


def reduce(base, z):
    return [[v % z if v >= 0 else -1 for v in row] for row in base]


def check_reduction(full, z):
    def check(base):
        return None if base == reduce(full, z) else "shifts are not the full matrix modulo %d" % z
    return check


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--z", type=int, default=Z)
    ap.add_argument("--out")
    ap.add_argument("--check")
    args = ap.parse_args()
    z = args.z
    if z != Z and z not in LAYOUT_Z:
        raise SystemExit("layout sizes are %s" % ", ".join(str(v) for v in LAYOUT_Z))
    full = build()

    # Girth holds at the full size only
    checks = [("structure", check_structure)]
    if z == Z:
        checks.append(("girth", check_girth))
    else:
        checks.append(("reduction", check_reduction(full, z)))
    checks.append(("solvability", lambda b: check_solvable(b, z)))
    checks.append(("schedule", lambda b: check_schedule(b, z)))

    if args.out:
        base = reduce(full, z)
        for _name, check in checks:
            err = check(base)
            if err:
                raise SystemExit("generated matrix fails: " + err)
        with open(args.out, "w") as f:
            f.write(emit(base, z))
        print_stalls(base)
        return 0
    if args.check:
        text = open(args.check).read()
        base = parse(text)
        failures = 0
        for name, check in checks:
            err = check(base)
            print("%-12s %s" % (name, "PASS" if err is None else "FAIL " + err))
            failures += err is not None
        same = emit(reduce(full, z), z) == text
        print("%-12s %s" % ("regenerate", "PASS" if same else "FAIL package differs from generator"))
        failures += not same
        print("%d passed, %d failed" % (len(checks) + 1 - failures, failures))
        if z != Z:
            print("girth        not kept at Z = %d, layout table only" % z)
        print_stalls(base)
        return 1 if failures else 0
    ap.print_help()
    return 2


if __name__ == "__main__":
    sys.exit(main())
