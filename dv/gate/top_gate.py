#!/usr/bin/env python3
# =============================================================================
# top_gate.py : file lists of a build top on its unit netlists
# =============================================================================

import argparse
import hashlib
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


def glue_netlist(syn, plan):
    top = plan["top"]
    path = os.path.join(syn, f"top_{plan['build']}", "glue", "orfs", "results", "asap7", top, "base",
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
            glue = glue_netlist(args.syn, plan)
            report.append(f"glue {glue}")
            files = sorted(set(netlists.values())) + [glue]
            cells = check_cells(files, args.models)
            packages = expand_list("rtl/pkg/files.f")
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
    except GateError as error:
        print(f"top_gate: FAIL {error}", file=sys.stderr)
        return 1
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(f"top_gate: {line}" for line in report))
    return 0


if __name__ == "__main__":
    sys.exit(main())
