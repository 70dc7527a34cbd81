#!/usr/bin/env python3
# =============================================================================
# top_gate.py : file lists of a build top on its unit netlists
# =============================================================================

import argparse
import hashlib
import itertools
import json
import os
import re
import sys

MODULE = re.compile(r"^\s*(?:module|primitive)\s+(\\\S+|[A-Za-z_]\w*)", re.M)
CELL = re.compile(r"^  (\\?\S+) (\\\S+ |\S+) +\($")
PORT = re.compile(r"^  (input|output|inout) (\[[0-9:]+\] )?(\\\S+ |\w+) ?;")
BIND = re.compile(r"^bind\s+(\w+)\s", re.M)


class GateError(Exception):
    pass


def sha_file(path):
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def expand_list(path):
    files = []
    with open(path) as handle:
        for line in handle:
            entry = line.strip()
            if not entry:
                continue
            if entry.startswith("-f "):
                files += expand_list(entry[3:])
            else:
                files.append(entry)
    return files


def defined_modules(path):
    with open(path, errors="replace") as handle:
        return {name.lstrip("\\") for name in MODULE.findall(handle.read())}


# -----------------------------------------------------------------------------
# Netlists of the plan
# -----------------------------------------------------------------------------
def load_plan(syn, build):
    path = os.path.join(syn, f"top_{build}", "plan.json")
    if not os.path.isfile(path):
        raise GateError(f"no plan {path}, run make synth UNIT=eu_top_{build}")
    return json.load(open(path))


def check_sources(block):
    """The netlist was made from the sources of this tree"""
    differ = [path for path, digest in block["sources"].items()
              if not os.path.isfile(path) or sha_file(path) != digest]
    if differ:
        raise GateError(f"the {block['unit']} netlist was made from other sources: {' '.join(differ)}")


def unit_netlist(syn, block):
    folder = os.path.join(syn, "units", f"{block['unit']}-{block['stamp'][:12]}")
    netlist = os.path.join(folder, "netlist.v")
    stamp = os.path.join(folder, "stamp.json")
    if not os.path.isfile(netlist) or not os.path.isfile(stamp):
        raise GateError(f"no netlist of {block['unit']} (stamp {block['stamp'][:12]}) in {folder}")
    if json.load(open(stamp)).get("stamp") != block["stamp"]:
        raise GateError(f"{stamp} is not the stamp of the plan")
    return os.path.abspath(netlist)


def glue_netlist(syn, plan, build):
    top = plan["top"]
    path = os.path.join(syn, f"top_{build}", "glue", "orfs", "results", "asap7", top, "base",
                        "1_2_yosys.v")
    if not os.path.isfile(path):
        raise GateError(f"no glue netlist {path}")
    # The glue is made from the top files of the tree it ran in
    for source in plan["glue_files"]:
        index = source.rfind("/rtl/")
        if index < 0:
            continue
        local = source[index + 1:]
        if not os.path.isfile(local) or not os.path.isfile(source) or sha_file(local) != sha_file(source):
            raise GateError(f"the glue was made from another {local}")
    return os.path.abspath(path)


def cells_of(path):
    used = set()
    with open(path, errors="replace") as handle:
        for line in handle:
            match = CELL.match(line)
            if match:
                used.add(match.group(1).lstrip("\\"))
    return used


def check_cells(netlists, models):
    """Every cell of the netlists is a module of the netlists or a model"""
    known = set()
    for path in list(netlists) + list(models):
        known |= defined_modules(path)
    missing = {}
    for path in netlists:
        for name in cells_of(path) - known:
            missing.setdefault(name, path)
    if missing:
        raise GateError("cells without a model:\n  " +
                        "\n  ".join(f"{name} (in {path})" for name, path in sorted(missing.items())))
    return len(known)


def netlist_ports(path, top):
    ports = []
    inside = False
    with open(path) as handle:
        for line in handle:
            if line.startswith("module "):
                inside = re.match(rf"module \\?{re.escape(top)}\b", line) is not None
            elif inside:
                match = PORT.match(line)
                if match:
                    ports.append(match.group(3).strip().lstrip("\\"))
                elif line.startswith("endmodule"):
                    break
    if not ports:
        raise GateError(f"no ports of {top} found in {path}")
    return ports


# -----------------------------------------------------------------------------
# Unit netlists inside the RTL top
# -----------------------------------------------------------------------------
def renamed_copy(source, target, unit, inner):
    """The netlist with its top renamed, and the units it holds pointed at their netlists"""
    found = False
    with open(source) as handle, open(target, "w") as output:
        output.write(f"// Generated by dv/gate/top_gate.py from {source}\n")
        for line in handle:
            if re.match(rf"module {re.escape(unit)}\(", line):
                line = f"module {unit}_netlist" + line[len("module ") + len(unit):]
                found = True
            else:
                match = CELL.match(line)
                if match and match.group(1).lstrip("\\") in inner:
                    line = f"  {match.group(1).lstrip(chr(92))}_netlist {match.group(2)} (\n"
            output.write(line)
    if not found:
        raise GateError(f"no module {unit} at the top of {source}")


def rtl_header(unit, files):
    for path in files:
        text = open(path).read()
        start = re.search(rf"^module\s+{unit}\b", text, re.M)
        if start:
            end = text.find("\n);", start.start())
            if end < 0:
                raise GateError(f"no end of the {unit} header in {path}")
            return path, text[start.start():end + 3]
    raise GateError(f"no module {unit} in the RTL file list")


def write_shell(unit, params, header, ports, path):
    lines = [
        "// " + "=" * 77,
        f"// {os.path.basename(path)} : interface ports around the {unit} netlist",
        "// " + "=" * 77,
        "",
        "// Generated by dv/gate/top_gate.py",
        "",
        header,
        "",
    ]
    if params:
        test = " || ".join(f"({name} != {value})" for name, value in sorted(params.items()))
        given = ", ".join(f"{name} {value}" for name, value in sorted(params.items()))
        lines += [
            f"  if ({test}) begin : g_params",
            f"    $error(\"{unit} netlist is synthesized with {given}\");",
            "  end",
            "",
        ]
    width = max(len(name) for name in ports)
    connections = []
    for name in ports:
        pin = f"\\{name} " if not re.fullmatch(r"[A-Za-z_]\w*", name) else name
        connections.append(f"      .{pin:<{width + 2}}({name})")
    lines.append(f"  {unit}_netlist u_netlist (")
    lines.append(",\n".join(connections))
    lines += ["  );", "", "endmodule", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def checker_lists(units, unit_sources):
    """Checker files kept, those dropped, and the bound modules inside the netlists"""
    kept = []
    dropped = []
    inside = []
    for path in expand_list("rtl/eu_checkers.f"):
        targets = set(BIND.findall(open(path).read()))
        if targets & set(units):
            dropped.append((path, sorted(targets)))
        else:
            kept.append(path)
            for target in sorted(targets):
                holders = [unit for unit, sources in unit_sources.items()
                           if any(target in defined_modules(source) for source in sources)]
                if holders:
                    inside.append((path, target, holders))
    return kept, dropped, inside


# -----------------------------------------------------------------------------
# Combinational cells as user-defined primitives
# -----------------------------------------------------------------------------
# Icarus spends about 11 kB of memory on every module instance of a cell while
# it compiles, which puts the whole small build near 26 GB. Each combinational
# cell is therefore given to it as one user-defined primitive for each output,
# whose table is the cell model evaluated on every 0, 1 and X input, so the
# two agree on every input, unknown values included. The bench written by
# write_primitive_check shows this in simulation before a netlist is compiled.
GATE = {"and", "or", "not", "buf", "nand", "nor", "xor", "xnor"}
PRIMITIVE_INPUTS = 6
PIN = re.compile(r"^ *\.(\w+)\((.*)\),?$")


def cell_models(paths):
    """PDK cells built of gate primitives alone, with their pins and gates"""
    models = {}
    for path in paths:
        text = re.sub(r"//[^\n]*", "", open(path, errors="replace").read())
        for match in re.finditer(r"^module (\w+) \(([^)]*)\);(.*?)^endmodule", text, re.M | re.S):
            name, header, body = match.groups()
            body = re.sub(r"specify.*?endspecify", "", body, flags=re.S)
            model = {"pins": [pin.strip() for pin in header.split(",")], "inputs": [], "outputs": [],
                     "gates": []}
            for statement in (item.strip() for item in body.split(";")):
                word = statement.split(" ")[0].split("(")[0].strip()
                if not statement or word == "wire":
                    continue
                if word in ("input", "output"):
                    model[word + "s"] += [pin.strip() for pin in statement[len(word):].split(",")]
                elif word in GATE:
                    terms = [term.strip() for term in statement[statement.index("(") + 1:
                                                                statement.rindex(")")].split(",")]
                    model["gates"].append((word, terms[0], terms[1:]))
                else:
                    break
            else:
                if model["inputs"] and len(model["inputs"]) <= PRIMITIVE_INPUTS:
                    models[name] = model
    return models


def evaluate(model, values):
    """Outputs of a cell on inputs of 0, 1 and x, as its gates give them"""
    known = dict(values, **{"1'b0": "0", "1'b1": "1"})
    pending = list(model["gates"])
    while pending:
        waiting = []
        for kind, out, terms in pending:
            if any(term not in known for term in terms):
                waiting.append((kind, out, terms))
                continue
            bits = [known[term] for term in terms]
            if kind in ("and", "nand"):
                value = "0" if "0" in bits else "x" if "x" in bits else "1"
            elif kind in ("or", "nor"):
                value = "1" if "1" in bits else "x" if "x" in bits else "0"
            elif kind in ("xor", "xnor"):
                value = "x" if "x" in bits else str(bits.count("1") % 2)
            else:
                value = bits[0]
            if kind in ("nand", "nor", "xnor", "not"):
                value = {"0": "1", "1": "0", "x": "x"}[value]
            known[out] = value
        if len(waiting) == len(pending):
            raise GateError(f"gates of a cell form a loop or read an undriven net: {waiting}")
        pending = waiting
    return {pin: known[pin] for pin in model["outputs"]}


def write_primitives(models, used, path):
    lines = ["// Generated by dv/gate/top_gate.py from the PDK cell models", ""]
    for name in sorted(used):
        model = models[name]
        rows = [(combo, evaluate(model, dict(zip(model["inputs"], combo))))
                for combo in itertools.product("01x", repeat=len(model["inputs"]))]
        for output in model["outputs"]:
            lines += [f"primitive eu_udp_{name}_{output} ({output}, {', '.join(model['inputs'])});",
                      f"  output {output};",
                      f"  input {', '.join(model['inputs'])};",
                      "  table"]
            lines += [f"    {' '.join(combo)} : {values[output]};" for combo, values in rows]
            lines += ["  endtable", "endprimitive", ""]
    open(path, "w").write("\n".join(lines))


def write_primitive_check(models, used, path):
    """Bench that drives every cell and its primitives with every 0, 1, X and Z input"""
    lines = ["// Generated by dv/gate/top_gate.py", "", "module eu_udp_check;",
             "  integer failed = 0;", "  integer rows = 0;", ""]
    body = []
    for index, name in enumerate(sorted(used)):
        model = models[name]
        inputs, outputs = model["inputs"], model["outputs"]
        lines.append(f"  reg [{len(inputs) - 1}:0] in_{index};")
        pins = [f".{pin}(in_{index}[{bit}])" for bit, pin in enumerate(inputs)]
        for output in outputs:
            lines.append(f"  wire cell_{index}_{output}, udp_{index}_{output};")
            pins.insert(0, f".{output}(cell_{index}_{output})")
            ports = ", ".join([f"udp_{index}_{output}"] + [f"in_{index}[{bit}]" for bit in range(len(inputs))])
            lines.append(f"  eu_udp_{name}_{output} u_udp_{index}_{output} ({ports});")
        lines.append(f"  {name} u_cell_{index} ({', '.join(pins)});")
        compare = " || ".join(f"(cell_{index}_{output} !== udp_{index}_{output})" for output in outputs)
        body += [f"    for (int code = 0; code < {4 ** len(inputs)}; code++) begin",
                 f"      for (int pin = 0; pin < {len(inputs)}; pin++) in_{index}[pin] = value((code >> (2 * pin)) & 3);",
                 "      #1;",
                 "      rows = rows + 1;",
                 f"      if ({compare}) begin",
                 "        failed = failed + 1;",
                 f"        if (failed <= 20) $display(\"FAIL {name} input %b\", in_{index});",
                 "      end",
                 "    end"]
    lines += ["",
              "  function automatic logic value(input integer code);",
              "    case (code)",
              "      0: value = 1'b0;",
              "      1: value = 1'b1;",
              "      2: value = 1'bx;",
              "      default: value = 1'bz;",
              "    endcase",
              "  endfunction",
              "",
              "  initial begin", *body,
              f"    $display(\"primitives: {len(used)} cells, %0d input patterns\", rows);",
              "    $display(\"%0d passed, %0d failed\", rows - failed, failed);",
              "    $finish;",
              "  end",
              "endmodule", ""]
    open(path, "w").write("\n".join(lines))


def primitive_netlist(source, target, models):
    """Copy of a netlist with every primitive cell as its primitives and no attributes"""
    count = 0
    with open(source) as handle, open(target, "w") as output:
        output.write(f"// Generated by dv/gate/top_gate.py from {source}\n")
        lines = iter(handle)
        for line in lines:
            if line.lstrip().startswith("(*"):
                continue
            match = CELL.match(line)
            if not match or match.group(1) not in models:
                output.write(line)
                continue
            model = models[match.group(1)]
            pins = {}
            for pin_line in lines:
                if pin_line.startswith("  );"):
                    break
                pin = PIN.match(pin_line)
                if not pin:
                    raise GateError(f"{source}: pin not understood: {pin_line.strip()}")
                pins[pin.group(1)] = pin.group(2)
            if set(pins) - set(model["pins"]):
                raise GateError(f"{source}: {match.group(1)} has no pin {' '.join(set(pins) - set(model['pins']))}")
            instance = match.group(2).strip()
            for out in model["outputs"]:
                if not pins.get(out, "").strip():
                    continue
                name = f"{instance}_{out}" if len(model["outputs"]) > 1 else instance
                if name.startswith("\\"):
                    name += " "
                terms = [pins[out]] + [pins.get(pin, "").strip() and pins[pin] or "1'bz" for pin in model["inputs"]]
                output.write(f"  eu_udp_{match.group(1)}_{out} {name} ({', '.join(terms)});\n")
            count += 1
    return count


def primitive_files(files, models, out, report):
    """Netlist copies on primitives, the primitive file first, and the check bench"""
    cells = cell_models(path for path in models if re.search(r"asap7sc7p5t_\w+_RVT_", path))
    used = set()
    for path in files:
        used |= cells_of(path) & set(cells)
    folder = os.path.join(out, "netlist")
    os.makedirs(folder, exist_ok=True)
    primitives = os.path.abspath(os.path.join(out, "primitives.v"))
    write_primitives(cells, used, primitives)
    write_primitive_check(cells, used, os.path.join(out, "primitive_check.v"))
    copies = [primitives]
    total = 0
    for index, path in enumerate(files):
        copy = os.path.abspath(os.path.join(folder, f"{index:02d}_{os.path.basename(os.path.dirname(path))}.v"))
        total += primitive_netlist(path, copy, cells)
        copies.append(copy)
    report.append(f"primitives {len(used)} cell kinds, {total} cells, the rest kept as module instances")
    return copies


# -----------------------------------------------------------------------------
# Macro models from a seeded random state
# -----------------------------------------------------------------------------
MEMORY = re.compile(r"^( *)logic \[([0-9]+):0\] mem\[([0-9]+)\];\n", re.M)


def random_macros(models, folder):
    """Copies of the macro models whose words and idle read data are drawn from eu_gate_seed"""
    os.makedirs(folder, exist_ok=True)
    copies = []
    for source in models:
        text = open(source).read()
        found = MEMORY.findall(text)
        if len(found) != 1:
            raise GateError(f"{source}: {len(found)} memory arrays, expected one")
        indent, high, depth = found[0]
        width = int(high) + 1
        draw = (f"{indent}function automatic logic [{high}:0] eu_draw();\n"
                f"{indent}  logic [{width + 31}:0] word;\n"
                f"{indent}  word = '0;\n"
                f"{indent}  repeat ({(width + 31) // 32}) word = {{word[{high}:0], $random(eu_gate_seed.seed)}};\n"
                f"{indent}  return word[{high}:0];\n"
                f"{indent}endfunction\n\n"
                f"{indent}initial #0 for (int i = 0; i < {depth}; i++) mem[i] = eu_draw();\n")
        text = MEMORY.sub(lambda match: match.group(0) + "\n" + draw, text)
        text = text.replace("<= 'x;", "<= eu_draw();")
        if "'x" in text:
            raise GateError(f"{source}: an unknown value is left after the random start was added")
        copy = os.path.join(folder, os.path.basename(source))
        open(copy, "w").write(f"// Generated by dv/gate/top_gate.py from {source}\n" + text)
        copies.append(os.path.abspath(copy))
    return copies


def write_list(path, files):
    with open(path, "w") as handle:
        handle.write("\n".join(files) + "\n")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="file lists of a build top on its unit netlists")
    parser.add_argument("build", choices=["large", "small"])
    parser.add_argument("syn", help="folder of make synth, holding top_<build> and units")
    parser.add_argument("out")
    parser.add_argument("--units", default="all",
                        help="all for the whole netlist, else the units taken at gate level")
    parser.add_argument("--models", nargs="*", default=[], help="cell and macro models")
    parser.add_argument("--primitives", action="store_true",
                        help="combinational cells as user-defined primitives, for Icarus")
    parser.add_argument("--random-macros", nargs="*", default=[],
                        help="macro models to copy with a seeded random start into OUT/macros")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    report = []
    try:
        plan = load_plan(args.syn, args.build)
        blocks = {block["unit"]: block for block in plan["blocks"]}
        if len(blocks) != len(plan["blocks"]):
            raise GateError("a unit has two netlists in the plan, which a shell cannot tell apart")
        rtl = expand_list(f"rtl/eu_{args.build}.f")

        if args.units == "all":
            chosen = sorted(blocks)
        else:
            chosen = args.units.split(",")
            unknown = [unit for unit in chosen if unit not in blocks]
            if unknown:
                raise GateError(f"no netlist of {' '.join(unknown)} in the plan")
            # A unit that holds another as a black box needs that one's netlist
            for unit in list(chosen):
                for held in blocks[unit]["blackboxes"]:
                    if held not in chosen:
                        chosen.append(held)
                        report.append(f"added {held}, held as a black box by {unit}")

        netlists = {}
        for unit in chosen:
            check_sources(blocks[unit])
            netlists[unit] = unit_netlist(args.syn, blocks[unit])
            report.append(f"netlist {unit} {netlists[unit]}")

        if args.units == "all":
            glue = glue_netlist(args.syn, plan, args.build)
            report.append(f"glue {glue}")
            files = sorted(set(netlists.values())) + [glue]
            cells = check_cells(files, args.models)
            packages = expand_list("rtl/pkg/files.f")
            if args.primitives:
                files = primitive_files(files, args.models, args.out, report)
            write_list(os.path.join(args.out, "netlist.f"), files)
            write_list(os.path.join(args.out, "design.f"), packages + files)
            report.append("checkers none, the bound checkers apply to RTL modules only")
        else:
            files = []
            for unit in chosen:
                copy = os.path.join(args.out, f"{unit}_netlist.v")
                renamed_copy(netlists[unit], copy, unit, set(chosen))
                files.append(os.path.abspath(copy))
            cells = check_cells(files, args.models)
            shells = []
            removed = []
            for unit in chosen:
                source, header = rtl_header(unit, rtl)
                removed.append(source)
                shell = os.path.join(args.out, f"{unit}_shell.sv")
                write_shell(unit, blocks[unit]["params"], header,
                            netlist_ports(files[chosen.index(unit)], f"{unit}_netlist"), shell)
                shells.append(os.path.abspath(shell))
            kept_rtl = [path for path in rtl if path not in removed]
            kept, dropped, inside = checker_lists(
                chosen, {unit: list(blocks[unit]["sources"]) for unit in chosen})
            write_list(os.path.join(args.out, "netlist.f"), files)
            write_list(os.path.join(args.out, "design.f"), kept_rtl + shells + files + kept)
            for path, targets in dropped:
                report.append(f"checker dropped {path}, binds {' '.join(targets)}")
            for path, target, holders in inside:
                report.append(f"checker {path} binds {target}, no instance inside "
                              f"the netlist of {' '.join(holders)}")
        report.append(f"cells resolved against {cells} modules and models")
        if args.random_macros:
            copies = random_macros(args.random_macros, os.path.join(args.out, "macros"))
            write_list(os.path.join(args.out, "macros.f"), copies)
            report.append(f"macro models with a random start {len(copies)}")
    except GateError as error:
        print(f"top_gate: FAIL {error}", file=sys.stderr)
        return 1
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(f"top_gate: {line}" for line in report))
    return 0


if __name__ == "__main__":
    sys.exit(main())
