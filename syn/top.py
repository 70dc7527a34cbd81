#!/usr/bin/env python3
# =============================================================================
# top.py : assembled-top timing from out-of-context unit netlists
# =============================================================================

import concurrent.futures
import contextlib
import fcntl
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys

SLANG = ["slang", "-q", "--compat=vcs", "-DSYNTHESIS", "-DEU_ASAP7_MACROS"]

# Files besides its sources that shape a unit netlist
SETTINGS = ["syn/config.mk", "syn/constraint.sdc", "syn/rom.tcl", "syn/boxes.tcl", "syn/unit.sh",
            "syn/flow.sh"]

# Synthesized on their own wherever a unit holds them, so that no run holds
# several copies (eu_bf_array holds one eu_bf a decoder)
SPLIT = ["eu_bf"]

# Clock latency of the unit layouts, written by syn/latency.py
LATENCY = "syn/clock_latency.txt"


class FlowError(Exception):
    pass


def log(text):
    print(f"top: {text}", flush=True)


def digest(path):
    with open(path, "rb") as handle:
        return hashlib.file_digest(handle, "sha256").hexdigest()


def run(command, log_path, env=None):
    timed = ["/usr/bin/time", "-f", "%e %M", "-o", log_path + ".time"] + command
    with open(log_path, "w") as output:
        code = subprocess.run(timed, stdout=output, stderr=subprocess.STDOUT, env=env).returncode
    if code:
        tail = open(log_path, errors="replace").read()[-3000:]
        raise FlowError(f"{' '.join(command[:2])} failed, exit {code}, see {log_path}\n{tail}")


def slang(args):
    result = subprocess.run(SLANG + args, capture_output=True, text=True)
    if result.returncode:
        raise FlowError(f"slang failed on {args[-1]}:\n{result.stdout}{result.stderr}")


def nodes(tree):
    if isinstance(tree, dict):
        yield tree
        tree = list(tree.values())
    if isinstance(tree, list):
        for value in tree:
            yield from nodes(value)


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------
def file_list(path):
    files = []
    for entry in open(path).read().split("\n"):
        if entry.startswith("-f "):
            files += file_list(entry[3:])
        elif entry.strip():
            files.append(entry.strip())
    return files


def instances(ast_path, top, units):
    """Unit instances below the build top, with their parameter values"""
    design = json.load(open(ast_path))["design"]

    # A body shared by several instances is given once and then by address
    bodies = {str(node["addr"]): node for node in nodes(design)
              if node.get("kind") == "InstanceBody" and "addr" in node}
    found = []

    def walk(members, path):
        for member in members:
            kind = member.get("kind")
            if kind == "Instance":
                body = member["body"]
                if isinstance(body, str):
                    body = bodies[body.split()[0]]
                name = path + [member["name"]]
                if body["name"] not in units:
                    walk(body.get("members", []), name)
                    continue
                params = port_params(body)
                found.append({"path": ".".join(name), "unit": body["name"], "params": params})
            elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                walk(member.get("members", []), path + [member["name"]] if member["name"] else path)
            elif kind == "GenerateBlockArray":
                genvars = {item["name"] for item in member["members"] if item.get("kind") == "Genvar"}
                for block in member["members"]:
                    if block.get("kind") == "GenerateBlock" and not block.get("isUninstantiated"):
                        index = [item["value"] for item in block["members"]
                                 if item.get("kind") == "Parameter" and item["name"] in genvars]
                        walk(block["members"], path + [f"{member['name']}[{index[0]}]"])
            elif kind == "InstanceArray" and set(re.findall(r"\w+", json.dumps(member))) & units:
                raise FlowError(f"unit instance array {member['name']} is not supported")

    for member in design["members"]:
        if member.get("kind") == "Instance" and member["name"] == top:
            walk(member["body"]["members"], [])
    return found


def port_params(body):
    return {item["name"]: item["value"] for item in body.get("members", [])
            if item.get("kind") == "Parameter" and item.get("isPort") and not item.get("isLocal")}


def layout_latency(plan_data, work, table_path=LATENCY):
    """Clock latency of each instance from the layout of its unit at its parameters"""
    table = {}
    for line in open(table_path).read().split("\n"):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        unit, size, params, corner, early, late, reference = fields[:7]
        if size == "-":
            table.setdefault((unit, params), {})[corner] = (float(early), float(late), float(reference))
    files = file_list(f"rtl/eu_{plan_data['top'][len('eu_top_'):]}.f")
    result = {}
    for (unit, params), corners in sorted(table.items()):
        overrides = [] if params == "-" else [f"-G{pair}" for pair in params.split(",")]
        ast = os.path.join(work, f"latency_{unit}.json")
        slang(["--ignore-unknown-modules", "--allow-toplevel-iface-ports", "--top", unit,
               "--ast-json", ast] + overrides + files)
        design = json.load(open(ast))["design"]
        laid_out = [port_params(member["body"]) for member in design["members"]
                    if member.get("kind") == "Instance" and member["name"] == unit]
        for item in plan_data["instances"]:
            if item["unit"] == unit and laid_out and item["params"] == laid_out[0]:
                result[item["path"]] = corners
    return result


def plan(build, work):
    top = f"eu_top_{build}"
    files = file_list(f"rtl/eu_{build}.f")
    modules = {name: path for path in files
               for name in re.findall(r"^module\s+(\w+)", open(path).read(), re.M)}

    # Units are the modules that eu_top places
    tree = os.path.join(work, "eu_top_cst.json")
    slang(["--parse-only", "--cst-json", tree, "--cst-json-mode", "no-trivia", modules["eu_top"]])
    units = [node["type"]["text"] for node in nodes(json.load(open(tree)))
             if node.get("kind") == "HierarchyInstantiation"]
    units = [name for name in dict.fromkeys(units) if name in modules]

    # The glue is elaborated with every unit cut down to its header
    os.makedirs(os.path.join(work, "stub"), exist_ok=True)
    glue_files = [os.path.abspath(path) for path in files if path not in {modules[unit] for unit in units}]
    for unit in units:
        header = re.search(rf"^module\s+{unit}\b.*?\n\);", open(modules[unit]).read(), re.M | re.S)
        if not header:
            raise FlowError(f"no module header of {unit} found in {modules[unit]}")
        glue_files.append(os.path.join(work, "stub", f"{unit}.sv"))
        open(glue_files[-1], "w").write(header.group(0) + "\n\nendmodule\n")
    ast = os.path.join(work, "glue_ast.json")
    slang(["--ignore-unknown-modules", "--top", top, "--ast-json", ast] + glue_files)
    placed = instances(ast, top, set(units))
    for unit in set(units) - {item["unit"] for item in placed}:
        raise FlowError(f"{unit} is placed in eu_top but no instance was elaborated")

    settings = {path: digest(path) for path in SETTINGS}
    tools = subprocess.run(["yosys", "-V"], capture_output=True, text=True).stdout.strip()
    tools += " " + os.environ.get("FLOW_HOME", "")
    blocks = {}

    def block(unit, params):
        key = unit + json.dumps(params, sort_keys=True)
        if key not in blocks:
            deps = os.path.join(work, f"deps_{unit}_{len(blocks)}.txt")
            slang(["--ignore-unknown-modules", "--allow-toplevel-iface-ports", "--top", unit,
                   "--Mall", deps, "--depfile-trim"]
                  + [f"-G{name}={value}" for name, value in sorted(params.items())] + files)
            sources = sorted(line.strip() for line in open(deps) if line.strip())
            boxes = [name for name in SPLIT if name != unit and modules.get(name) in sources]
            record = {"unit": unit, "params": params, "blackboxes": boxes,
                      "sources": {path: digest(path) for path in sources},
                      "settings": settings, "tools": tools}
            record["stamp"] = hashlib.sha256(json.dumps(record, sort_keys=True).encode()).hexdigest()
            blocks[key] = record
            for name in boxes:
                if re.search(r"^module\s+\w+\s*#", open(modules[name]).read(), re.M):
                    raise FlowError(f"split module {name} takes parameters, which is not supported")
                block(name, {})
        return blocks[key]

    for item in placed:
        item["block"] = block(item["unit"], item["params"])["stamp"]
    result = {"top": top, "units": units, "instances": placed, "blocks": list(blocks.values()),
              "glue_files": glue_files}
    json.dump(result, open(os.path.join(work, "plan.json"), "w"), indent=1)
    return result


# -----------------------------------------------------------------------------
# Unit netlists
# -----------------------------------------------------------------------------
def store(block, folder, netlist, origin):
    os.makedirs(folder, exist_ok=True)
    json.dump(dict(block, origin=origin), open(os.path.join(folder, "stamp.json"), "w"), indent=1)
    shutil.copyfile(netlist, os.path.join(folder, "netlist.part"))
    os.replace(os.path.join(folder, "netlist.part"), os.path.join(folder, "netlist.v"))


def import_netlist(block, folder, netlist):
    """A netlist made elsewhere, taken once its sources are found equal"""
    unit = block["unit"]
    if not os.path.isfile(netlist):
        raise FlowError(f"no netlist at {netlist}")

    # A unit folder of this flow records its parameters and source digests,
    # and a netlist of make synth UNIT=<unit> is checked against its own tree
    record_path = os.path.join(os.path.dirname(netlist), "stamp.json")
    if os.path.isfile(record_path):
        record = json.load(open(record_path))
        if (record["params"], record["blackboxes"]) != (block["params"], block["blackboxes"]):
            raise FlowError(f"{netlist} is of {unit} with parameters {record['params']} "
                            f"and black boxes {record['blackboxes']}")
        theirs = record["sources"]
    elif block["params"]:
        raise FlowError(f"{unit} takes parameters, which a netlist without stamp.json cannot match")
    else:
        root = os.environ.get(f"EU_SOURCE_{unit}") or netlist[:os.path.abspath(netlist).rfind("/build/")]
        theirs = {path: digest(os.path.join(root, path)) for path in block["sources"]
                  if os.path.isfile(os.path.join(root, path))}
    differ = sorted(set(block["sources"].items()) ^ set(theirs.items()))
    if differ:
        names = " ".join(dict.fromkeys(path for path, _ in differ))
        raise FlowError(f"{netlist} was made from other sources of {unit}: {names}")
    log(f"{unit}: importing {netlist}, {len(theirs)} source files equal")
    store(block, folder, netlist, f"imported from {os.path.abspath(netlist)}")


def held(variable):
    """The lock file named by an environment variable, taken, or no lock"""
    path = os.environ.get(variable)
    if not path:
        return contextlib.nullcontext()
    handle = open(path, "a")
    log(f"waiting for {path}")
    fcntl.flock(handle, fcntl.LOCK_EX)
    return handle


def unit_netlist(block, units_dir):
    unit = block["unit"]
    folder = os.path.join(units_dir, f"{unit}-{block['stamp'][:12]}")
    netlist = os.path.join(folder, "netlist.v")
    if os.path.isfile(netlist):
        log(f"{unit}: reusing {netlist}")
        return netlist
    if os.environ.get(f"EU_NETLIST_{unit}"):
        import_netlist(block, folder, os.environ[f"EU_NETLIST_{unit}"])
        return netlist
    big = unit in os.environ.get("EU_BIG_UNITS", "").split()
    with held("EU_BIG_LOCK" if big else "EU_LOCK"):
        params = " ".join(f"{name} {value}" for name, value in sorted(block["params"].items()))
        log(f"{unit}: synthesizing with parameters '{params}' into {folder}")
        os.makedirs(folder, exist_ok=True)
        run(["sh", "syn/unit.sh", unit, os.path.join(folder, "orfs"), params,
             " ".join(block["blackboxes"])], os.path.join(folder, "synth.log"))
        result = os.path.join(folder, "orfs", "results", "asap7", unit, "base", "1_2_yosys.v")
        store(block, folder, result, "synthesized by syn/unit.sh")
        log(f"{unit}: done, {spent(os.path.join(folder, 'synth.log')).strip()}")
    return netlist


def unit_netlists(plan_data, units_dir):
    blocks = plan_data["blocks"]
    missing = [f"{block['unit']} (stamp {block['stamp'][:12]})" for block in blocks
               if block["unit"] in os.environ.get("EU_NO_SYNTH", "").split()
               and not os.environ.get(f"EU_NETLIST_{block['unit']}")
               and not os.path.isfile(os.path.join(units_dir, f"{block['unit']}-{block['stamp'][:12]}",
                                                   "netlist.v"))]
    if missing:
        raise FlowError(f"no netlist of {', '.join(missing)}, which are not synthesized here")

    # The large units run beside the others under their own lock, and the
    # rest share EU_SYNTH_JOBS workers, largest source set first
    big = [block for block in blocks if block["unit"] in os.environ.get("EU_BIG_UNITS", "").split()]
    rest = sorted((block for block in blocks if block not in big),
                  key=lambda block: -sum(os.path.getsize(path) for path in block["sources"]))
    jobs = max(1, int(os.environ.get("EU_SYNTH_JOBS", "1")))
    netlists = {}
    errors = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=1) as big_pool:
        futures = {big_pool.submit(unit_netlist, block, units_dir): block for block in big}
        futures.update({pool.submit(unit_netlist, block, units_dir): block for block in rest})
        for future in concurrent.futures.as_completed(futures):
            try:
                netlists[futures[future]["stamp"]] = future.result()
            except FlowError as error:
                errors.append(str(error))
                log(f"FAIL {error}")
    if errors:
        raise FlowError(f"{len(errors)} unit synthesis runs failed:\n" + "\n".join(errors))
    return netlists


# -----------------------------------------------------------------------------
# Glue and timing
# -----------------------------------------------------------------------------
def glue(plan_data, work):
    top = plan_data["top"]
    folder = os.path.join(work, "glue")
    os.makedirs(folder, exist_ok=True)
    open(os.path.join(folder, "files.txt"), "w").write(" ".join(plan_data["glue_files"]))
    with open(os.path.join(folder, "cells.txt"), "w") as handle:
        for item in plan_data["instances"]:
            handle.write(f"{item['unit']} {item['unit']}${top}.{item['path']}\n")
    run(["sh", "syn/glue.sh", top, os.path.join(folder, "orfs"), os.path.join(folder, "files.txt"),
         os.path.join(folder, "cells.txt")], os.path.join(folder, "glue.log"))
    return os.path.join(folder, "orfs", "results", "asap7", top, "base", "1_2_yosys.v")


def flow_libs(corner):
    name = f"{corner}_LIB_FILES"
    libs = subprocess.run(["sh", "-c", ". syn/flow.sh && UNIT=eu_top OUT=/tmp orfs syn/config.mk "
                           f"print-{name}"], capture_output=True, text=True).stdout
    libs = re.search(rf"^{name}: (.+)$", libs, re.M)
    if not libs:
        raise FlowError(f"the flow gives no {name}")
    return libs.group(1)


def timing(plan_data, work, netlists, glue_netlist, latency):
    """Setup at the slow corner, then hold at the fast corner, one log each"""
    files = sorted(set(netlists.values())) + [glue_netlist]
    for path in files:
        if not os.path.isfile(path):
            raise FlowError(f"missing netlist {path}")
    env = dict(os.environ,
               EU_TOP=plan_data["top"],
               EU_WORST_PATHS=os.environ.get("EU_WORST_PATHS", "20"),
               EU_LINK_PATHS=os.environ.get("EU_LINK_PATHS", "100000"),
               EU_LIBS=flow_libs("WC"),
               EU_NETLISTS=" ".join(files),
               EU_INSTANCES=" ".join(f"{{{item['path']}}} {item['unit']}"
                                     for item in plan_data["instances"]),
               EU_SPLIT=" ".join(SPLIT),
               EU_SDC=os.path.abspath("syn/constraint.sdc"))
    env.pop("EU_HOLD", None)
    hold_env = dict(env, EU_HOLD="1", EU_LIBS=flow_libs("BC"),
                    EU_LATENCY=" ".join(f"{{{path}}} {corners['BC'][0]} {corners['BC'][1]} {corners['BC'][2]}"
                                        for path, corners in sorted(latency.items())))
    logs = (os.path.join(work, "sta.log"), os.path.join(work, "sta_hold.log"))
    sta = [os.environ.get("OPENSTA_EXE", "sta"), "-exit", "-no_splash", "syn/top.tcl"]
    # The large build's timing peaked near 15 GB, so each run waits for the big-memory lock
    with held("EU_BIG_LOCK"):
        log("timing the assembled top, setup at the slow corner")
        run(sta, logs[0], env)
    with held("EU_BIG_LOCK"):
        log("timing the assembled top, hold at the fast corner")
        run(sta, logs[1], hold_env)
    return logs


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
NUMBER = r"-?[0-9]+\.[0-9]"
RECORDS = {
    "fail":    r"(.+)",
    "reset":   r"(\S+)",
    "regreg":  rf"({NUMBER})  (\S+) -> (\S+)  (\S+) -> (\S+)",
    "cross":   rf"({NUMBER})  (\S+) -> (\S+)  (\S+) -> (\S+)",
    "link":    rf"({NUMBER})  (\S+) -> (\S+)  paths ([0-9]+)",
    "port":    rf"(in|out) (\S+) ([0-9]+) (clock|none|({NUMBER})  (\S+) -> (\S+)  (\S+) -> (\S+))",
    "group":   rf"(\w+) (none|({NUMBER})  (\S+) -> (\S+))",
    "worst":   rf"({NUMBER}) period ({NUMBER})",
    "failing": rf"([0-9]+) tns ({NUMBER})",
    "time":    r"(\S+) ([0-9]+)",
    "latency": rf"(\S+) (\w+) (layout|none) ({NUMBER}) ({NUMBER}) ({NUMBER}) sinks ([0-9]+)",
    "holdunit": rf"({NUMBER})  (\S+)  pins ([0-9]+)  (\S+) -> (\S+)  (\S+)",
    "holdcross": rf"({NUMBER})  (\S+) -> (\S+)  (\S+) -> (\S+)",
    "holdlink": rf"({NUMBER})  (\S+) -> (\S+)  (\S+) -> (\S+)",
    "holdport": rf"({NUMBER})  (\S+) -> (\S+)  (\S+) -> (\S+)",
    "holdworst": rf"({NUMBER}) budget ({NUMBER})",
    "holdfailing": r"([0-9]+) pins ([0-9]+) ports ([0-9]+) untimed ([0-9]+)",
    "end":     r"",
}


def read_report(log_path, required=("end", "worst", "failing", "regreg")):
    """Records of the timing log, every line after the report marker understood"""
    lines = open(log_path, errors="replace").read().split("\n")
    if "== report" not in lines:
        raise FlowError(f"no report in {log_path}")
    result = {name: [] for name in RECORDS}
    for line in lines[lines.index("== report") + 1:]:
        tag, _, rest = line.partition(" ")
        match = re.fullmatch(RECORDS[tag], rest) if tag in RECORDS else None
        if line and not match:
            raise FlowError(f"line not understood in {log_path}: {line}")
        if line:
            result[tag].append(match.groups())
    if result["fail"] and not result["end"]:
        fails = "".join(f"\n  {text}" for (text,) in result["fail"][:40])
        raise FlowError(f"design checks failed, timing stopped:{fails}")
    for tag in required:
        if not result[tag]:
            raise FlowError(f"no {tag} record in {log_path}")
    if "regreg" in required and sorted(item[0] for item in result["group"]) != ["clk", "feedthrough"]:
        raise FlowError(f"path group records not understood in {log_path}")
    return result


def spent(log_path):
    """Wall time and peak memory of a step, from its time file"""
    fields = open(log_path + ".time").read().split() if os.path.isfile(log_path + ".time") else []
    return f"{float(fields[-2]):6.0f} s {int(fields[-1]) / (1 << 20):5.2f} GB" if len(fields) >= 2 else ""


def write_summary(plan_data, result, hold, work, netlists):
    def label(name):
        units = [item["unit"] for item in plan_data["instances"] if item["path"] == name]
        return (f"{units[0]} ({name})" if name.count(".") > 1 else units[0]) if units else name

    def rule(title):
        out.extend(["", "-" * 79, title, "-" * 79])

    worst, period = map(float, result["worst"][0])
    failing, tns = int(result["failing"][0][0]), float(result["failing"][0][1])
    hold_worst, budget = map(float, hold["holdworst"][0])
    hold_failing, pins, ports, untimed = map(int, hold["holdfailing"][0])
    fails = result["fail"] + hold["fail"]
    passed = worst >= 0 and hold_worst >= 0
    out = ["=" * 79, f"{plan_data['top']} : assembled-top setup at the ASAP7 slow corner and hold at "
           "the fast corner", "=" * 79,
           *(f"DESIGN CHECK FAILED: {text}" for (text,) in fails),
           "result            " + ("FAIL, design checks failed" if fails else
                                   f"{'PASS' if passed else 'FAIL'} against 0 ps"),
           f"period            {period:.1f} ps",
           f"worst slack       {worst:.1f} ps",
           f"failing endpoints {failing}, total negative slack {tns:.1f} ps"]
    for name, text, slack, start, end in sorted(result["group"]):
        path = f"{float(slack):.1f} ps, {start} -> {end}" if slack else "no path"
        out.append(f"group {name:<11} {path}")
    out.append(f"worst hold slack  {hold_worst:.1f} ps, unit inputs against the {budget:.1f} ps hold "
               "budget and top outputs")
    out.append(f"failing hold      {hold_failing} of {pins} timed unit input pins and {ports} top outputs, "
               f"{untimed} unit input pins untimed")
    out.append(f"constraints       syn/constraint.sdc, 1500 ps input and output delay, {budget:.1f} ps "
               f"input and {-budget:.1f} ps output minimum, rst_n a false path")
    out.append(f"reset only        {len(result['reset'])} endpoints reached by rst_n alone, untimed")
    out.extend(f"                  {name}" for (name,) in sorted(result["reset"]))

    rule("Unit netlists, stamp, synthesis time and peak memory, parameters")
    blocks = {block["stamp"]: block for block in plan_data["blocks"]}
    for stamp in sorted(netlists, key=lambda stamp: blocks[stamp]["unit"]):
        block = blocks[stamp]
        params = " ".join(f"{name}={value}" for name, value in sorted(block["params"].items())) or "-"
        made = spent(os.path.join(os.path.dirname(netlists[stamp]), "synth.log")) or "imported       "
        out.append(f"{block['unit']:<14} {stamp[:12]}  {made}  {params}")

    for tag, title in (("regreg", "register-to-register paths"), ("cross", "paths between units, by link")):
        rule(f"Worst {len(result[tag])} {title}")
        for slack, source, sink, start, end in result[tag]:
            out.append(f"{float(slack):9.1f}  {label(source)} -> {label(sink)}  {start} -> {end}")
    rule("Unit links, worst of the endpoints' worst entering paths")
    for slack, source, sink, count in sorted(result["link"], key=lambda item: float(item[0])):
        out.append(f"{float(slack):9.1f}  {label(source)} -> {label(sink)}  ({count} paths)")
    rule("Top ports, worst path a bus")
    for direction, bus, width, kind, slack, source, sink, start, end in result["port"]:
        if kind == "clock":
            text = "clock"
        elif kind == "none":
            text = "untimed, false path" if bus == "rst_n" else "no timed path"
        else:
            text = f"{float(slack):9.1f}  {label(sink if direction == 'in' else source)}  {start} -> {end}"
        out.append(f"{direction:<3} {bus:<18} {width:>4}  {text}")
    rule("Clock latency at the fast corner from the unit layouts, earliest, latest and reference sink")
    for path, unit, source, early, late, reference, sinks in hold["latency"]:
        origin = "layout" if source == "layout" else "not laid out at these parameters"
        out.append(f"{label(path):<40} {float(early):7.1f} {float(late):7.1f} {float(reference):7.1f}  "
                   f"{sinks:>6} sinks  {origin}")
    rule("Hold of unit inputs at the fast corner, worst pin a unit")
    for slack, head, count, source, start, pin in sorted(hold["holdunit"], key=lambda item: float(item[0])):
        out.append(f"{float(slack):9.1f}  {label(source)} -> {label(head)}  ({count} pins)  {start} -> {pin}")
    rule("Hold of unit inputs driven from another unit, worst pin a unit among its earliest 200 pins")
    for slack, source, sink, start, end in sorted(hold["holdcross"], key=lambda item: float(item[0])):
        out.append(f"{float(slack):9.1f}  {label(source)} -> {label(sink)}  {start} -> {end}")
    rule(f"Worst {len(hold['holdlink'])} unit input pins, with the start of the worst hold path through each")
    for slack, source, sink, start, end in hold["holdlink"]:
        out.append(f"{float(slack):9.1f}  {label(source)} -> {label(sink)}  {start} -> {end}")
    rule(f"Worst {len(hold['holdport'])} hold paths to top outputs")
    for slack, source, sink, start, end in hold["holdport"]:
        out.append(f"{float(slack):9.1f}  {label(source)}  {start} -> {end}")
    rule("Steps")
    out.append(f"glue synthesis  {spent(os.path.join(work, 'glue', 'glue.log'))}")
    out.append(f"timing setup    {spent(os.path.join(work, 'sta.log'))}")
    out.extend(f"  at {name:<24} {int(seconds):6d} s" for name, seconds in result["time"])
    out.append(f"timing hold     {spent(os.path.join(work, 'sta_hold.log'))}")
    out.extend(f"  at {name:<24} {int(seconds):6d} s" for name, seconds in hold["time"])
    text = "\n".join(out) + "\n"
    open(os.path.join(work, "summary.txt"), "w").write(text)
    return text, passed


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("large", "small"):
        print("usage: syn/top.py large|small OUT")
        return 2
    work = os.path.abspath(sys.argv[2])
    units_dir = os.path.abspath(os.environ.get("EU_UNITS_DIR", os.path.join(work, "..", "units")))
    os.makedirs(work, exist_ok=True)
    try:
        plan_data = plan(sys.argv[1], work)
        log(f"{plan_data['top']}: {len(plan_data['instances'])} unit instances, "
            f"{len(plan_data['blocks'])} netlists")
        netlists = unit_netlists(plan_data, units_dir)
        glue_netlist = glue(plan_data, work)
        latency = layout_latency(plan_data, work)
        setup_log, hold_log = timing(plan_data, work, netlists, glue_netlist, latency)
        result = read_report(setup_log)
        hold = read_report(hold_log, ("end", "holdworst", "holdfailing", "latency"))
        text, passed = write_summary(plan_data, result, hold, work, netlists)
        print(text, end="")
        log(f"{plan_data['top']}: {'PASS' if passed else 'FAIL'}, worst setup slack "
            f"{float(result['worst'][0][0]):.1f} ps, worst hold slack {float(hold['holdworst'][0][0]):.1f} ps, "
            f"summary in {os.path.relpath(os.path.join(work, 'summary.txt'))}")
        if result["fail"] or hold["fail"]:
            fails = "".join(f"\n  {text}" for (text,) in (result["fail"] + hold["fail"])[:40])
            raise FlowError(f"design checks failed:{fails}")
        if not passed:
            raise FlowError("negative setup or hold slack")
    except FlowError as error:
        log(f"FAIL {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
