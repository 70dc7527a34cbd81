#!/usr/bin/env python3
# =============================================================================
# check_header.py : C header offsets and fields against the register map
# =============================================================================

import re
import subprocess
import sys
from pathlib import Path


# -----------------------------------------------------------------------------
# Simple reStructuredText tables
# -----------------------------------------------------------------------------
def tables(text):
    lines = text.splitlines()
    rule = re.compile(r"^=+( +=+)*$")
    index = 0
    while index < len(lines):
        if not rule.match(lines[index]):
            index += 1
            continue
        spans = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[index])]
        rows = []
        index += 1
        while index < len(lines) and not rule.match(lines[index]):
            rows.append(lines[index])
            index += 1
        header = rows
        index += 1
        body = []
        while index < len(lines) and not rule.match(lines[index]):
            body.append(lines[index])
            index += 1
        index += 1

        def cells(line):
            result = []
            for number, (start, end) in enumerate(spans):
                last = number == len(spans) - 1
                result.append(line[start:] if last else line[start:end])
            return [cell.strip() for cell in result]

        names = cells(header[0])
        yield names, [dict(zip(names, cells(line))) for line in body if line.strip()]


def bit_range(bits):
    if ":" in bits:
        high, low = bits.split(":")
        return int(high), int(low)
    return int(bits), int(bits)


def mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


# Register arrays named with a lower-case index letter (STRIPE_Gg_LO, PATROL_LIST_i)
# give their macros without the letter: EU_STRIPE_G_LO_OFFSET(g), EU_PATROL_LIST_BLOCK
ARRAY_COUNTS = {"STRIPE_G": "EU_STRIPE_GROUPS", "PATROL_LIST": "EU_PATROL_LIST_ENTRIES"}


def array_name(name):
    match = re.fullmatch(r"([A-Z0-9_]+?)_?([a-z])((?:_[A-Z0-9]+)*)", name)
    if not match:
        return None
    return match[1], match[2], match[1] + match[3]


# -----------------------------------------------------------------------------
# Expected macro values
# -----------------------------------------------------------------------------
def expectations(text):
    checks = []
    offsets = {}
    entry_half = {}
    array_last = {}

    def field(prefix, bits):
        high, low = bit_range(bits)
        checks.append((f"{prefix}_SHIFT", low))
        checks.append((f"{prefix}_MASK", mask(high, low)))

    for names, rows in tables(text):
        if names[:2] == ["Offset", "Name"]:
            for row in rows:
                name = row["Name"]
                offset = int(row["Offset"], 16)
                offsets[name] = offset
                retry = re.fullmatch(r"RETRY_P(\d)_(LO|HI)", name)
                table = re.fullmatch(r"BF_(BOUND|THRESH)(\d)", name)
                llr = re.fullmatch(r"LLR_Tt_(LO|HI)", name)
                if llr:
                    # "t = 0 to 63 at 0x1000 + 8t" gives the last table and the stride
                    span = re.search(r"t = 0 to (\d+) at 0x[0-9A-Fa-f]+ \+ (\d+)t",
                                     row["Description"])
                    last, stride = int(span[1]), int(span[2])
                    checks.append((f"EU_LLR_T_{llr[1]}_OFFSET(0)", offset))
                    checks.append((f"EU_LLR_T_{llr[1]}_OFFSET({last})", offset + stride * last))
                    checks.append(("EU_LLR_TABLES", last + 1))
                    for code in range(8):
                        if (code >= 4) == (llr[1] == "HI"):
                            checks.append((f"EU_LLR_CODE_OFFSET({last}, {code})",
                                           offset + stride * last))
                elif retry:
                    checks.append((f"EU_RETRY_P_{retry[2]}_OFFSET({retry[1]})", offset))
                elif table:
                    checks.append((f"EU_BF_{table[1]}_OFFSET({table[2]})", offset))
                elif name == "STAT_n":
                    checks.append(("EU_STAT_OFFSET(0)", offset))
                elif array_name(name):
                    # "g = 0 to 15 at 0x0A00 + 16g" on the first register of an array,
                    # "at 0x0A04 + 16g" on the others
                    prefix, letter, base = array_name(name)
                    span = re.search(rf"{letter} = 0 to (\d+) at 0x[0-9A-Fa-f]+ \+ (\d+){letter}",
                                     row["Description"])
                    if span:
                        array_last[prefix] = int(span[1])
                        if prefix in ARRAY_COUNTS:
                            checks.append((ARRAY_COUNTS[prefix], int(span[1]) + 1))
                    else:
                        span = re.search(rf"at 0x[0-9A-Fa-f]+ \+ (\d+){letter}",
                                         row["Description"])
                    stride = int(span[2] if span.lastindex == 2 else span[1])
                    last = array_last[prefix]
                    checks.append((f"EU_{base}_OFFSET(0)", offset))
                    checks.append((f"EU_{base}_OFFSET({last})", offset + stride * last))
                else:
                    checks.append((f"EU_{name}_OFFSET", offset))
                if name == "ID":
                    checks.append(("EU_ID_VALUE", int(row["Reset"], 16)))
        elif names[:3] == ["Offset", "n", "Name"]:
            for row in rows:
                index = int(row["n"])
                checks.append((f"EU_{row['Name']}", index))
                checks.append((f"EU_STAT_OFFSET(EU_{row['Name']})", int(row["Offset"], 16)))
            checks.append(("EU_STAT_COUNT", len(rows)))
        elif names[:2] == ["Bit", "Field"]:
            for row in rows:
                field(f"EU_IRQ_{row['Field']}", row["Bit"])
        elif names[:2] == ["Field", "Bits"]:
            for row in rows:
                field(f"EU_RECORD_{row['Field']}", row["Bits"])
        elif names[:3] == ["Register", "Field", "Bits"]:
            for row in rows:
                register = row["Register"]
                name = row["Field"]
                entry = re.fullmatch(r"ENTRY(\d)", name)
                if register.startswith("RETRY_P") and entry:
                    high, low = bit_range(row["Bits"])
                    number = int(entry[1])
                    checks.append((f"EU_RETRY_ENTRY_SHIFT({number})", low))
                    checks.append((f"EU_RETRY_ENTRY_MASK({number})", mask(high, low)))
                    entry_half[number] = register[-2:]
                elif re.fullmatch(r"BF_BOUND\d", register):
                    field(f"EU_BF_BOUND_{name}", row["Bits"])
                elif register == "BF_THRESHl":
                    field(f"EU_BF_THRESH_{name}", row["Bits"])
                elif array_name(register):
                    field(f"EU_{array_name(register)[2]}_{name}", row["Bits"])
                else:
                    field(f"EU_{register}_{name}", row["Bits"])

    # Code c of an LLR table: bits 8 (c mod 4) + 4 to 8 (c mod 4)
    if "LLR_Tt_LO" in offsets:
        for code in range(8):
            checks.append((f"EU_LLR_CODE_SHIFT({code})", 8 * (code % 4)))
            checks.append((f"EU_LLR_CODE_MASK({code})", mask(8 * (code % 4) + 4, 8 * (code % 4))))

    # Register of each retry entry
    for page_type in range(4):
        for number, half in entry_half.items():
            checks.append((f"EU_RETRY_ENTRY_OFFSET({page_type}, {number})",
                           offsets[f"RETRY_P{page_type}_{half}"]))
    return checks


# -----------------------------------------------------------------------------
# Compile and run
# -----------------------------------------------------------------------------
def main():
    document = Path(sys.argv[1]).read_text()
    header = Path(sys.argv[2])
    build = Path(sys.argv[3])
    build.mkdir(parents=True, exist_ok=True)
    checks = expectations(document)

    source = [f'#include "{header.name}"', "#include <stdio.h>", "int main(void) {",
              "  int passed = 0, failed = 0;"]
    for macro, value in checks:
        source.append(f"  if ((unsigned long)({macro}) == {value}ul) passed++; else "
                      f"{{ failed++; printf(\"FAIL %s = %#lx, expected %#lx\\n\", "
                      f"\"{macro}\", (unsigned long)({macro}), {value}ul); }}")
    source += ['  printf("%d passed, %d failed\\n", passed, failed);',
               "  return failed != 0 || passed == 0;", "}"]
    program = build / "check_header.c"
    program.write_text("\n".join(source) + "\n")
    binary = build / "check_header"
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic",
                    f"-I{header.parent}", str(program), "-o", str(binary)], check=True)
    return subprocess.run([str(binary)], check=False).returncode


if __name__ == "__main__":
    sys.exit(main())
