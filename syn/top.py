#!/usr/bin/env python3
# =============================================================================
# top.py : assembled-top synthesis from unit netlists and timing
# =============================================================================

import gzip
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.getcwd()
SLANG_DEFINES = ["-DSYNTHESIS", "-DEU_ASAP7_MACROS"]

# Files whose contents change a unit netlist besides its sources
STAMP_CONFIG = ["syn/config.mk", "syn/constraint.sdc", "syn/rom.tcl"]

# Modules synthesized on their own wherever a unit instantiates them, so no
# single synthesis holds several copies (eu_bf_array holds one eu_bf a decoder)
SPLIT_MODULES = os.environ.get("EU_SPLIT_MODULES", "eu_bf").split()

MIN_FREE_GB = float(os.environ.get("EU_MIN_FREE_GB", "6"))
ABORT_FREE_GB = float(os.environ.get("EU_ABORT_FREE_GB", "1.5"))


# Netlists taken from other sources on request, which make the run fail
OTHER_SOURCES = []


class FlowError(Exception):
    pass


def log(text):
    print(f"top: {text}", flush=True)


def sha_file(path):
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def sha_text(text):
    return hashlib.sha256(text.encode()).hexdigest()


def mem_available_gb():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / (1 << 20)
    raise FlowError("no MemAvailable in /proc/meminfo")


# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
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


def module_files(files):
    modules = {}
    for path in files:
        for match in re.finditer(r"^module\s+(\w+)", open(path).read(), re.M):
            modules[match.group(1)] = path
    return modules


def run_slang(args, what):
    result = subprocess.run(["slang", "-q", "--compat=vcs"] + SLANG_DEFINES + args,
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise FlowError(f"slang failed on {what}:\n{result.stdout}{result.stderr}")


def instance_types(path, work):
    """Module and interface types instantiated in one file, from its syntax tree"""
    tree = os.path.join(work, "core_cst.json")
    run_slang(["--parse-only", "--cst-json", tree, "--cst-json-mode", "no-trivia", path], path)
    found = []

    def walk(node):
        if isinstance(node, dict):
            if node.get("kind") == "HierarchyInstantiation":
                found.append(node["type"]["text"])
            for value in node.values():
                walk(value)
        elif isinstance(node, list):
            for value in node:
                walk(value)

    walk(json.load(open(tree)))
    return list(dict.fromkeys(found))


def write_stub(unit, source, path):
    """Module header of a unit with an empty body, for the glue synthesis"""
    text = open(source).read()
    start = re.search(rf"^module\s+{unit}\b", text, re.M)
    end = text.find("\n);", start.start() if start else 0)
    if not start or end < 0:
        raise FlowError(f"no module header of {unit} found in {source}")
    with open(path, "w") as handle:
        handle.write(text[start.start():end + 3] + "\n\nendmodule\n")


def unit_instances(ast_path, top, units):
    """Every unit instance below the build top with its parameter values"""
    design = json.load(open(ast_path))["design"]
    found = []

    # Repeated instance bodies are given once and referred to by address
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[str(node["addr"])] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    collect(design)

    def params_of(body):
        values = {}
        for member in body.get("members", []):
            if isinstance(member, dict) and member.get("kind") == "Parameter" \
                    and member.get("isPort") and not member.get("isLocal"):
                if "value" not in member:
                    raise FlowError(f"parameter {member['name']} of {body['name']} has no value")
                values[member["name"]] = member["value"]
        return values

    def walk(members, path):
        for member in members:
            if not isinstance(member, dict):
                continue
            kind = member.get("kind")
            if kind == "Instance":
                body = member.get("body")
                if isinstance(body, str):
                    body = bodies.get(body.split()[0])
                if not isinstance(body, dict):
                    raise FlowError(f"no body found for instance {member['name']}")
                name = path + [member["name"]]
                if body["name"] in units:
                    found.append({"path": ".".join(name), "unit": body["name"],
                                  "params": params_of(body)})
                else:
                    walk(body.get("members", []), name)
            elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                walk(member.get("members", []), path + [member["name"]] if member["name"] else path)
            elif kind == "GenerateBlockArray":
                genvars = [item["name"] for item in member["members"] if item.get("kind") == "Genvar"]
                for block in member["members"]:
                    if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                        continue
                    index = [item["value"] for item in block["members"]
                             if item.get("kind") == "Parameter" and item["name"] in genvars]
                    if len(index) != 1:
                        raise FlowError(f"no loop index found in generate block {member['name']}")
                    walk(block["members"], path + [f"{member['name']}[{index[0]}]"])
            elif kind == "InstanceArray":
                types = re.findall(r'"body": "[0-9]+ (\\w+)"', json.dumps(member))
                if set(types) & units:
                    raise FlowError(f"unit instance array {member['name']} is not supported")

    for unit in design["members"]:
        if unit.get("kind") == "Instance" and unit["name"] == top:
            walk(unit["body"]["members"], [])
    return found


def tool_version():
    result = subprocess.run(["yosys", "-V"], capture_output=True, text=True)
    return result.stdout.strip() + " " + os.environ.get("FLOW_HOME", "")


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------
def plan(build, work):
    top = f"eu_top_{build}"
    files = expand_list(f"rtl/eu_{build}.f")
    modules = module_files(files)
    if "eu_top" not in modules or top not in modules:
        raise FlowError(f"eu_top or {top} not declared in rtl/eu_{build}.f")

    units = [name for name in instance_types(modules["eu_top"], work) if name in modules]
    if not units:
        raise FlowError("no unit instances found in eu_top")

    stub_dir = os.path.join(work, "stub")
    os.makedirs(stub_dir, exist_ok=True)
    stubs = []
    for unit in units:
        stub = os.path.join(stub_dir, f"{unit}.sv")
        write_stub(unit, modules[unit], stub)
        stubs.append(stub)
    unit_files = {modules[unit] for unit in units}
    glue_files = [os.path.abspath(path) for path in files if path not in unit_files] + stubs

    ast = os.path.join(work, "glue_ast.json")
    run_slang(["--ignore-unknown-modules", "--top", top, "--ast-json", ast] + glue_files,
              f"the {top} glue")
    instances = unit_instances(ast, top, set(units))
    for unit in units:
        if not any(item["unit"] == unit for item in instances):
            raise FlowError(f"{unit} is declared in eu_top but no instance was elaborated")

    config = {path: sha_file(path) for path in STAMP_CONFIG}
    tools = tool_version()
    blocks = {}

    def add_block(unit, params, blackboxes):
        key = unit + json.dumps(params, sort_keys=True)
        if key in blocks:
            return blocks[key]
        dep_file = os.path.join(work, f"deps_{unit}_{len(blocks)}.txt")
        overrides = [f"-G{name}={value}" for name, value in sorted(params.items())]
        run_slang(["--ignore-unknown-modules", "--allow-toplevel-iface-ports", "--top", unit,
                   "--Mall", dep_file, "--depfile-trim"] + overrides + files, unit)
        sources = sorted(line.strip() for line in open(dep_file) if line.strip())
        block = {
            "unit": unit,
            "params": params,
            "blackboxes": blackboxes,
            "sources": {path: sha_file(path) for path in sources},
            "config": config,
            "tools": tools,
        }
        block["stamp"] = sha_text(json.dumps(block, sort_keys=True))
        blocks[key] = block
        return block

    for item in instances:
        probe = add_block(item["unit"], item["params"], [])
        held = [name for name in SPLIT_MODULES
                if name != item["unit"] and name in modules and modules[name] in probe["sources"]]
        if held:
            del blocks[item["unit"] + json.dumps(item["params"], sort_keys=True)]
            for name in held:
                header = open(modules[name]).read().split("\n);")[0]
                if re.search(r"#\s*\(", header):
                    raise FlowError(f"split module {name} has parameters, which is not supported")
                add_block(name, {}, [])
        item["block"] = add_block(item["unit"], item["params"], held)["stamp"]

    result = {
        "build": build,
        "top": top,
        "units": units,
        "instances": instances,
        "blocks": list(blocks.values()),
        "glue_files": glue_files,
    }
    with open(os.path.join(work, "plan.json"), "w") as handle:
        json.dump(result, handle, indent=1)
    return result


# -----------------------------------------------------------------------------
# Steps with their time and memory
# -----------------------------------------------------------------------------
STEPS = []

# A step runs in its own process group, so a stopped flow stops it too
CHILDREN = []


def stop(signum, frame):
    for pid in CHILDREN:
        try:
            os.killpg(pid, signal.SIGTERM)
        except ProcessLookupError:
            pass
    sys.exit(1)


def run_step(name, command, log_path, env=None):
    """Run a command in its own process group, timed, stopped when memory runs out"""
    times = log_path + ".time"
    full = ["/usr/bin/time", "-f", "%e %M", "-o", times] + command
    started = time.time()
    with open(log_path, "w") as output:
        process = subprocess.Popen(full, stdout=output, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        CHILDREN.append(process.pid)
        low = False
        while process.poll() is None:
            if mem_available_gb() < ABORT_FREE_GB:
                low = True
                os.killpg(process.pid, signal.SIGTERM)
                process.wait()
                break
            time.sleep(2)
    CHILDREN.remove(process.pid)
    wall = time.time() - started
    peak_gb = 0.0
    if os.path.exists(times):
        fields = open(times).read().split()
        if len(fields) >= 2 and fields[-1].isdigit():
            peak_gb = int(fields[-1]) / (1 << 20)
    STEPS.append((name, wall, peak_gb, process.returncode))
    log(f"step {name}: {wall:.0f} s, peak {peak_gb:.2f} GB, exit {process.returncode}")
    if low:
        raise FlowError(f"{name} stopped, less than {ABORT_FREE_GB} GB of memory left, see {log_path}")
    if process.returncode != 0:
        tail = open(log_path, errors="replace").read()[-3000:]
        raise FlowError(f"{name} failed, exit {process.returncode}, see {log_path}\n{tail}")


class Lock:
    """Optional flock around a synthesis, with the memory check after it is taken"""

    def __init__(self, path):
        self.path = path
        self.handle = None

    def __enter__(self):
        if self.path:
            import fcntl
            self.handle = open(self.path, "a")
            log(f"waiting for {self.path}")
            fcntl.flock(self.handle, fcntl.LOCK_EX)
        return self

    def __exit__(self, *args):
        if self.handle:
            self.handle.close()


def wait_for_memory(name):
    deadline = time.time() + float(os.environ.get("EU_MEMORY_WAIT", "1800"))
    while mem_available_gb() < MIN_FREE_GB:
        if time.time() > deadline:
            raise FlowError(f"{name} not started, less than {MIN_FREE_GB} GB available")
        time.sleep(20)


# -----------------------------------------------------------------------------
# Unit netlists
# -----------------------------------------------------------------------------
def module_name(line):
    rest = line[len("module "):]
    if rest.startswith("\\"):
        return rest[1:rest.index(" ")]
    return rest[:rest.index("(")].strip()


def unique_modules(source, target, top, prefix):
    """Copy a netlist with every module but its top renamed with the unit prefix"""
    names = set()
    with open(source) as handle:
        for line in handle:
            if line.startswith("module "):
                names.add(module_name(line))
    if top not in names:
        raise FlowError(f"{source} holds no module {top}")
    names.discard(top)
    last = ""
    parameters = None
    with open(source) as handle, open(target + ".part", "w") as output:
        for line in handle:
            # A black-box cell carries the local parameters of its module,
            # which the netlist reader does not take, so they are dropped
            if parameters is not None:
                if line.startswith("  ) "):
                    line = parameters + line[len("  ) "):]
                    parameters = None
                else:
                    continue
            elif line.startswith("  ") and line.endswith(" #(\n"):
                parameters = line[:-len("#(\n")]
                continue
            if line.startswith("module "):
                name = module_name(line)
                if name != top:
                    rest = line[len("module "):]
                    tail = rest[rest.index(" ") + 1:] if rest.startswith("\\") else rest[rest.index("("):]
                    line = f"module \\{prefix}{name} {tail}"
            elif line.startswith("  ") and line[2] not in " .)/":
                token = line.split(None, 1)[0]
                bare = token[1:] if token.startswith("\\") else token
                if bare in names:
                    line = f"  \\{prefix}{bare} " + line[2 + len(token):].lstrip(" ")
            if line.strip():
                last = line.strip()
            output.write(line)
    if last != "endmodule":
        raise FlowError(f"{source} does not end with endmodule, so it is incomplete")
    os.replace(target + ".part", target)
    return len(names)


def cache_dir(units_dir, block):
    return os.path.join(units_dir, f"{block['unit']}-{block['stamp'][:12]}")


def cached(units_dir, block):
    folder = cache_dir(units_dir, block)
    stamp = os.path.join(folder, "stamp.json")
    netlist = os.path.join(folder, "netlist.v")
    if os.path.exists(stamp) and os.path.exists(netlist):
        if json.load(open(stamp)).get("stamp") == block["stamp"]:
            return netlist
    return None


def store(block, folder, source, origin):
    prefix = f"{block['unit']}_{block['stamp'][:8]}__"
    renamed = unique_modules(source, os.path.join(folder, "netlist.v"), block["unit"], prefix)
    record = dict(block)
    record["origin"] = origin
    record["renamed_modules"] = renamed
    with open(os.path.join(folder, "stamp.json"), "w") as handle:
        json.dump(record, handle, indent=1)
    return os.path.join(folder, "netlist.v")


def import_netlist(block, folder, netlist):
    """Seed the cache with a netlist made elsewhere from the same sources"""
    unit = block["unit"]
    if block["params"]:
        raise FlowError(f"{unit} takes parameters, so a netlist made elsewhere cannot be matched")
    if not os.path.isfile(netlist):
        raise FlowError(f"no netlist at {netlist}")
    source_root = os.environ.get(f"EU_SOURCE_{unit}")
    if not source_root:
        index = os.path.abspath(netlist).rfind("/build/")
        if index < 0:
            raise FlowError(f"no source tree known for {netlist}, set EU_SOURCE_{unit}")
        source_root = os.path.abspath(netlist)[:index]
    differ = []
    for path, digest in block["sources"].items():
        other = os.path.join(source_root, path)
        if not os.path.isfile(other) or sha_file(other) != digest:
            differ.append(path)
    if differ and unit not in os.environ.get("EU_OTHER_SOURCES", "").split():
        raise FlowError(f"{netlist} was made from other sources of {unit}: {' '.join(differ)}")
    if differ:
        # Kept apart from the stamp of these sources, so it is never reused as theirs
        folder = os.path.join(os.path.dirname(folder), f"{unit}-other-{sha_file(netlist)[:12]}")
        OTHER_SOURCES.append(f"{unit} from {netlist}, {len(differ)} source files differ "
                             f"({' '.join(differ)})")
        log(f"{unit}: importing {netlist} made from other sources, {len(differ)} files differ")
        origin = f"imported from {netlist}, other sources in {source_root}: {' '.join(differ)}"
    else:
        log(f"{unit}: importing {netlist}, {len(block['sources'])} source files equal")
        origin = f"imported from {netlist}, sources in {source_root}"
    os.makedirs(folder, exist_ok=True)
    return store(block, folder, netlist, origin)


def unit_netlists(plan_data, units_dir):
    netlists = {}
    missing = []
    no_synth = os.environ.get("EU_NO_SYNTH", "").split()
    big_units = os.environ.get("EU_BIG_UNITS", "eu_ms").split()
    # Split blocks first, because they are the largest runs
    order = sorted(plan_data["blocks"], key=lambda block: block["unit"] not in SPLIT_MODULES)
    for block in order:
        unit = block["unit"]
        folder = cache_dir(units_dir, block)
        found = cached(units_dir, block)
        seed = os.environ.get(f"EU_NETLIST_{unit}")
        if found:
            log(f"{unit}: reusing {found}")
        elif seed:
            found = import_netlist(block, folder, seed)
        elif unit in no_synth:
            missing.append(f"{unit} (stamp {block['stamp'][:12]})")
            continue
        else:
            found = synthesize(block, folder, big_units)
        netlists[block["stamp"]] = found
    if missing:
        raise FlowError(f"no netlist of {', '.join(missing)}, which are not synthesized here")
    return netlists


def synthesize(block, folder, big_units):
    unit = block["unit"]
    lock = os.environ.get("EU_BIG_LOCK" if unit in big_units else "EU_LOCK", "")
    params = " ".join(f"{name} {value}" for name, value in sorted(block["params"].items()))
    with Lock(lock):
        # Another run sharing the cache may have made it while this one waited
        found = cached(os.path.dirname(folder), block)
        if found:
            log(f"{unit}: reusing {found}")
            return found
        wait_for_memory(unit)
        log(f"{unit}: synthesizing with parameters '{params}' into {folder}")
        os.makedirs(folder, exist_ok=True)
        run_step(f"synthesis {unit}",
                 ["sh", "syn/unit.sh", unit, os.path.join(folder, "orfs"), params,
                  " ".join(block["blackboxes"])],
                 os.path.join(folder, "synth.log"))
        result = os.path.join(folder, "orfs", "results", "asap7", unit, "base", "1_2_yosys.v")
        return store(block, folder, result, "synthesized by syn/unit.sh")


# -----------------------------------------------------------------------------
# Glue
# -----------------------------------------------------------------------------
GLUE_CELL = re.compile(r"^  (\\?\S+) (\\\S+ |\S+) +\($")
LIBERTY_CELL = re.compile(r'^\s*cell\s*\(\s*"?([A-Za-z_][\w$]*)"?\s*\)')
GLUE_PIN = re.compile(r"^    \.(\\\S+ |[A-Za-z_]\w*)\s*\(")


def glue(plan_data, work):
    top = plan_data["top"]
    folder = os.path.join(work, "glue")
    os.makedirs(folder, exist_ok=True)
    files = os.path.join(folder, "files.txt")
    with open(files, "w") as handle:
        handle.write(" ".join(plan_data["glue_files"]))
    cell_map = os.path.join(folder, "cells.txt")
    with open(cell_map, "w") as handle:
        for item in plan_data["instances"]:
            handle.write(f"{item['unit']} {item['unit']}${top}.{item['path']}\n")
    run_step("glue synthesis", ["sh", "syn/glue.sh", top, os.path.join(folder, "orfs"), files, cell_map],
             os.path.join(folder, "glue.log"))
    return os.path.join(folder, "orfs", "results", "asap7", top, "base", "1_2_yosys.v")


def glue_cells(netlist):
    """Unit cells of the glue netlist with the pins each one connects"""
    cells = {}
    current = None
    with open(netlist) as handle:
        for line in handle:
            match = GLUE_CELL.match(line)
            if match:
                name = match.group(2).strip().lstrip("\\")
                current = cells.setdefault(name, {"type": match.group(1).lstrip("\\"), "pins": set()})
                continue
            if current is not None:
                pin = GLUE_PIN.match(line)
                if pin:
                    current["pins"].add(pin.group(1).strip().lstrip("\\"))
                elif line.startswith("  );"):
                    current = None
    return cells


PORT_DECLARATION = re.compile(r"^  (input|output|inout) (\[[0-9:]+\] )?(\\\S+ |\w+) ?;")


def netlist_ports(netlist, top):
    """Ports of the top module of a unit netlist, as OpenSTA will read them"""
    ports = {}
    inside = False
    with open(netlist) as handle:
        for line in handle:
            if line.startswith("module "):
                inside = module_name(line) == top
            elif inside:
                match = PORT_DECLARATION.match(line)
                if match:
                    ports[match.group(3).strip().lstrip("\\")] = match.group(1)
                elif line.startswith("endmodule"):
                    break
    if not ports:
        raise FlowError(f"no ports of {top} found in {netlist}")
    return ports


def check_boundaries(plan_data, glue_netlist, netlists):
    """Every unit cell of the glue against the ports of its netlist"""
    cells = glue_cells(glue_netlist)
    ports_of = {}
    problems = []
    for item in plan_data["instances"]:
        path = item["path"]
        cell = cells.get(path)
        if cell is None:
            problems.append(f"{path}: no cell in the glue netlist")
            continue
        if cell["type"] != item["unit"]:
            problems.append(f"{path}: glue cell of type {cell['type']}, not {item['unit']}")
        if item["block"] not in ports_of:
            ports_of[item["block"]] = netlist_ports(netlists[item["block"]], item["unit"])
        ports = ports_of[item["block"]]
        extra = sorted(cell["pins"] - set(ports))
        open_inputs = sorted(name for name, direction in ports.items()
                             if direction == "input" and name not in cell["pins"])
        if extra:
            problems.append(f"{path}: glue pins missing on the {item['unit']} netlist: {' '.join(extra)}")
        if open_inputs:
            problems.append(f"{path}: {item['unit']} inputs left open by the glue: {' '.join(open_inputs)}")
    # Split modules inside a unit netlist, against their own netlists
    blocks = {block["stamp"]: block for block in plan_data["blocks"]}
    by_unit = {blocks[stamp]["unit"]: path for stamp, path in netlists.items()}
    for stamp, path in netlists.items():
        held = blocks[stamp]["blackboxes"]
        if not held:
            continue
        inner = {name: cell for name, cell in glue_cells(path).items() if cell["type"] in held}
        if not inner:
            problems.append(f"{blocks[stamp]['unit']}: no instance of {' '.join(held)} in {path}")
        for name, cell in inner.items():
            ports = netlist_ports(by_unit[cell["type"]], cell["type"])
            extra = sorted(cell["pins"] - set(ports))
            open_inputs = sorted(port for port, direction in ports.items()
                                 if direction == "input" and port not in cell["pins"])
            if extra or open_inputs:
                problems.append(f"{blocks[stamp]['unit']}/{name}: pins {' '.join(extra + open_inputs)} "
                                f"do not match the {cell['type']} netlist")
    unknown = sorted(set(cells) - {item["path"] for item in plan_data["instances"]})
    for name in unknown:
        if cells[name]["type"] in plan_data["units"]:
            problems.append(f"{name}: unit cell not in the plan")
    if problems:
        raise FlowError("unit boundaries do not match:\n  " + "\n  ".join(problems))
    log(f"boundaries: {len(cells)} glue cells match their unit netlists")


def liberty_cells(libs):
    cells = set()
    for path in libs:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            for line in handle:
                match = LIBERTY_CELL.match(line)
                if match:
                    cells.add(match.group(1))
    return cells


def check_netlists(netlist_files, libs):
    """Every module defined once, and every cell type a module or a library cell"""
    owner = {}
    used = {}
    clashes = []
    for path in netlist_files:
        with open(path) as handle:
            for line in handle:
                if line.startswith("module "):
                    name = module_name(line)
                    if name in owner and owner[name] != path:
                        clashes.append(f"{name} in {owner[name]} and {path}")
                    owner[name] = path
                    continue
                match = GLUE_CELL.match(line)
                if match:
                    used.setdefault(match.group(1).lstrip("\\"), path)
    if clashes:
        raise FlowError("modules defined twice:\n  " + "\n  ".join(clashes[:20]))
    known = liberty_cells(libs)
    unresolved = sorted(f"{name} (in {path})" for name, path in used.items()
                        if name not in owner and name not in known)
    if unresolved:
        raise FlowError("cell types that are neither a module nor a library cell:\n  "
                        + "\n  ".join(unresolved[:20]))
    log(f"netlists: {len(owner)} modules defined once each over {len(netlist_files)} netlists, "
        f"{len(used)} cell types resolved")


# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
def flow_libs():
    result = subprocess.run(
        ["sh", "-c", ". syn/flow.sh && UNIT=eu_top OUT=/tmp orfs syn/config.mk print-LIB_FILES"],
        capture_output=True, text=True)
    for line in result.stdout.splitlines():
        if line.startswith("LIB_FILES: "):
            libs = line[len("LIB_FILES: "):].split()
            if libs:
                return libs
    raise FlowError("the flow gives no LIB_FILES")


def timing(plan_data, work, netlists, glue_netlist):
    files = sorted(set(netlists.values())) + [glue_netlist]
    for path in files:
        if not os.path.isfile(path):
            raise FlowError(f"missing netlist {path}")
    libs = flow_libs()
    check_netlists(files, libs)
    instances = " ".join(f"{{{item['path']}}} {item['unit']}" for item in plan_data["instances"])
    env = dict(os.environ)
    env.update({
        "EU_TOP": plan_data["top"],
        "EU_WORST_PATHS": os.environ.get("EU_WORST_PATHS", "20"),
        "EU_LINK_PATHS": os.environ.get("EU_LINK_PATHS", "100000"),
        "EU_LIBS": " ".join(libs),
        "EU_NETLISTS": " ".join(files),
        "EU_INSTANCES": instances,
        "EU_SDC": os.path.abspath(os.environ.get("EU_TOP_SDC", "syn/constraint.sdc")),
    })
    log_path = os.path.join(work, "sta.log")
    sta = os.environ.get("OPENSTA_EXE", "sta")
    wait_for_memory("timing")
    run_step("timing", [sta, "-exit", "-no_splash", "syn/top.tcl"], log_path, env=env)
    return log_path


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
NUMBER = r"-?[0-9]+\.[0-9]"
PATH_LINE = re.compile(rf"^(regreg|cross)  slack +({NUMBER})  units (\S+) -> (\S+)  from (\S+)  to (\S+)$")
LINK_LINE = re.compile(rf"^link  (\S+) -> (\S+) +paths +([0-9]+)  worst +({NUMBER})$")
PORT_LINE = re.compile(rf"^port  (in|out) +(\S+) +width +([0-9]+)  (clock|no path|slack +({NUMBER})"
                       rf"(?:  units (\S+) -> (\S+)  from (\S+)  to (\S+))?)$")
UNIT_LINE = re.compile(r"^unit instance (\S+) (\w+)$")
SECTIONS = ["link begin", "link end", "sdc begin", "sdc end", "check_setup begin", "check_setup end",
            "untimed endpoints", "worst register-to-register paths", "unit links", "worst paths between units",
            "top ports", "totals", "end"]

# The reset is a false path in the constraints, so its missing input delay is
# the one finding of check_setup that is expected
EXPECTED_SETUP = ["Warning: There is 1 input port missing set_input_delay.", "  rst_n"]


def parse_timing(log_path, plan_data):
    lines = open(log_path, errors="replace").read().splitlines()
    sections = {}
    current = None
    elapsed = []
    for line in lines:
        match = re.match(r"^time (\S+) +([0-9]+) s$", line)
        if match:
            elapsed.append((match.group(1), int(match.group(2))))
            continue
        if line.startswith("== "):
            current = line[3:]
            sections[current] = []
        elif current is not None:
            sections[current].append(line)
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        raise FlowError(f"sections missing from {log_path}: {', '.join(missing)}")

    problems = []
    for name in ("link begin", "sdc begin", "sdc end"):
        for line in sections[name]:
            if line.strip():
                problems.append(f"{name.split()[0]}: {line}")
    linked = [line for line in sections["link end"] if UNIT_LINE.match(line)]
    count = re.search(r"^unit instances ([0-9]+) of ([0-9]+)$", "\n".join(sections["link end"]), re.M)
    for line in sections["link end"]:
        if not UNIT_LINE.match(line) and not re.match(r"^unit instances [0-9]+ of [0-9]+$", line) \
                and line.strip():
            problems.append(f"link: {line}")
    if not count or int(count.group(1)) != len(plan_data["instances"]) \
            or len(linked) != len(plan_data["instances"]):
        problems.append("link: not every unit instance is linked to its netlist")
    reset_only = set()
    untimed_total = None
    for line in sections["untimed endpoints"]:
        match = re.match(r"^reset-only endpoint (\S+)$", line)
        total = re.match(r"^untimed endpoints ([0-9]+)$", line)
        if match:
            reset_only.add(match.group(1))
        elif total:
            untimed_total = int(total.group(1))
        elif line.strip():
            problems.append(f"timing: {line}")
    if untimed_total is None:
        problems.append("timing: no total of untimed endpoints")
    setup = [line for line in sections["check_setup begin"] if line.strip()]
    listed = []
    for index, line in enumerate(setup):
        if re.match(r"^Warning: There (is|are) [0-9]+ unconstrained endpoints?\.$", line):
            listed = [name.strip() for name in setup[index + 1:] if name.startswith("  ")]
            setup = setup[:index] + setup[index + 1 + len(listed):]
            break
    if setup != EXPECTED_SETUP:
        problems.append("check_setup: " + " | ".join(setup))
    if untimed_total is not None and len(listed) != untimed_total:
        problems.append(f"check_setup lists {len(listed)} unconstrained endpoints, "
                        f"{untimed_total} were classified")
    for name in listed:
        if name not in reset_only:
            problems.append(f"unconstrained endpoint {name}")

    def section(name, pattern, total_text):
        records = []
        for line in sections[name]:
            if not line.strip():
                continue
            match = pattern.match(line)
            if match:
                records.append(match)
                continue
            total = re.match(rf"^{total_text} ([0-9]+)$", line)
            if total:
                if int(total.group(1)) != len(records):
                    raise FlowError(f"{name}: {len(records)} lines but the total says {total.group(1)}")
                return records
            raise FlowError(f"{name}: line not understood: {line}")
        raise FlowError(f"{name}: no closing total line")

    result = {
        "elapsed": elapsed,
        "problems": problems,
        "reset_only": sorted(reset_only),
        "regreg": section("worst register-to-register paths", PATH_LINE, "register-to-register paths"),
        "links": section("unit links", LINK_LINE, "unit links"),
        "cross": section("worst paths between units", PATH_LINE, "paths between units"),
        "ports": section("top ports", PORT_LINE, "top port buses"),
    }
    totals = "\n".join(sections["totals"])
    worst = re.search(rf"^worst slack ({NUMBER}) ps at period ({NUMBER}) ps$", totals, re.M)
    failing = re.search(rf"^failing endpoints ([0-9]+), total negative slack ({NUMBER}) ps$", totals, re.M)
    if not worst or not failing:
        raise FlowError(f"totals not understood in {log_path}")
    if not result["regreg"]:
        raise FlowError("no register-to-register path found")
    groups = re.findall(rf"^group (\w+) (?:no path|worst ({NUMBER}) ps from (\S+) to (\S+))$", totals, re.M)
    if sorted(group[0] for group in groups) != ["clk", "feedthrough"]:
        raise FlowError(f"path group totals not understood in {log_path}")
    result["groups"] = groups
    result["worst"] = float(worst.group(1))
    result["period"] = float(worst.group(2))
    result["failing"] = int(failing.group(1))
    result["tns"] = float(failing.group(2))
    return result


def unit_label(name, plan_data):
    for item in plan_data["instances"]:
        if item["path"] == name:
            return f"{item['unit']} ({name})" if name.count(".") > 1 else item["unit"]
    return name


def write_summary(plan_data, result, work, netlists):
    label = lambda name: unit_label(name, plan_data)
    verdict = "PASS" if result["worst"] >= 0 else "FAIL"
    if result["problems"]:
        verdict = "FAIL"
    out = []
    out.append("=" * 79)
    out.append(f"{plan_data['top']} : assembled-top timing at the ASAP7 slow corner")
    out.append("=" * 79)
    for text in OTHER_SOURCES:
        out.append(f"NOT A MEASUREMENT OF THESE SOURCES: {text}")
    for text in result["problems"]:
        out.append(f"DESIGN CHECK FAILED: {text}")
    if result["problems"]:
        out.append("result            FAIL, design checks failed")
    else:
        out.append(f"result            {verdict} against 0 ps")
    out.append(f"period            {result['period']:.1f} ps")
    out.append(f"worst slack       {result['worst']:.1f} ps")
    out.append(f"failing endpoints {result['failing']}, total negative slack {result['tns']:.1f} ps")
    for name, slack, start, end in result["groups"]:
        text = f"{float(slack):.1f} ps, {start} -> {end}" if slack else "no path"
        out.append(f"group {name:<11} {text}")
    out.append("constraints       syn/constraint.sdc, 1500 ps input and output delay, rst_n a false path")
    out.append(f"reset only        {len(result['reset_only'])} endpoints reached by rst_n alone, untimed")
    for name in result["reset_only"]:
        out.append(f"                  {name}")
    out.append("")
    out.append("-" * 79)
    out.append("Unit netlists, stamp, synthesis time and peak memory, parameters")
    out.append("-" * 79)
    blocks = {block["stamp"]: block for block in plan_data["blocks"]}
    for stamp, path in sorted(netlists.items(), key=lambda entry: blocks[entry[0]]["unit"]):
        block = blocks[stamp]
        params = " ".join(f"{name}={value}" for name, value in sorted(block["params"].items())) or "-"
        times = os.path.join(os.path.dirname(path), "synth.log.time")
        fields = open(times).read().split() if os.path.exists(times) else []
        if len(fields) >= 2:
            made = f"{float(fields[-2]):6.0f} s {int(fields[-1]) / (1 << 20):5.2f} GB"
        else:
            made = "imported       "
        out.append(f"{block['unit']:<14} {stamp[:12]}  {made}  {params}")
    out.append("")
    out.append("-" * 79)
    out.append(f"Worst {len(result['regreg'])} register-to-register paths")
    out.append("-" * 79)
    for match in result["regreg"]:
        out.append(f"{float(match.group(2)):9.1f}  {label(match.group(3))} -> {label(match.group(4))}  "
                   f"{match.group(5)} -> {match.group(6)}")
    out.append("")
    out.append("-" * 79)
    out.append(f"Worst {len(result['cross'])} paths between units, by link")
    out.append("-" * 79)
    for match in result["cross"]:
        out.append(f"{float(match.group(2)):9.1f}  {label(match.group(3))} -> {label(match.group(4))}  "
                   f"{match.group(5)} -> {match.group(6)}")
    out.append("")
    out.append("-" * 79)
    out.append("Unit links, worst of the endpoints' worst entering paths")
    out.append("-" * 79)
    for match in sorted(result["links"], key=lambda item: float(item.group(4))):
        out.append(f"{float(match.group(4)):9.1f}  {label(match.group(1))} -> {label(match.group(2))}  "
                   f"({match.group(3)} paths)")
    out.append("")
    out.append("-" * 79)
    out.append("Top ports, worst path a bus")
    out.append("-" * 79)
    for match in result["ports"]:
        direction, bus, width, kind = match.group(1), match.group(2), match.group(3), match.group(4)
        if kind == "clock":
            text = "clock"
        elif kind == "no path":
            text = "untimed, false path" if bus == "rst_n" else "no timed path"
        elif match.group(6):
            inside = match.group(7) if direction == "in" else match.group(6)
            text = f"{float(match.group(5)):9.1f}  {label(inside)}  {match.group(8)} -> {match.group(9)}"
        else:
            text = f"{float(match.group(5)):9.1f}"
        out.append(f"{direction:<3} {bus:<18} {width:>4}  {text}")
    out.append("")
    out.append("-" * 79)
    out.append("Steps")
    out.append("-" * 79)
    for name, wall, peak, code in STEPS:
        out.append(f"{name:<28} {wall:8.0f} s  {peak:6.2f} GB")
    for name, seconds in result["elapsed"]:
        out.append(f"  timing at {name:<17} {seconds:8d} s")
    text = "\n".join(out) + "\n"
    with open(os.path.join(work, "summary.txt"), "w") as handle:
        handle.write(text)
    return text, verdict


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    modes = ("all", "units", "summary")
    if len(sys.argv) not in (3, 4) or sys.argv[1] not in ("large", "small") \
            or (len(sys.argv) == 4 and sys.argv[3] not in modes):
        print("usage: syn/top.py large|small OUT [all|units|summary]")
        return 2
    build, work = sys.argv[1], os.path.abspath(sys.argv[2])
    mode = sys.argv[3] if len(sys.argv) == 4 else "all"
    units_dir = os.path.abspath(os.environ.get("EU_UNITS_DIR", os.path.join(work, "..", "units")))
    os.makedirs(work, exist_ok=True)
    try:
        # A summary is read again from the timing log of the last run
        if mode == "summary":
            plan_data = json.load(open(os.path.join(work, "plan.json")))
            last = json.load(open(os.path.join(work, "run.json")))
            netlists = last["netlists"]
            STEPS.extend(last["steps"])
            OTHER_SOURCES.extend(last["other_sources"])
            log_path = os.path.join(work, "sta.log")
        else:
            plan_data = plan(build, work)
            log(f"{plan_data['top']}: {len(plan_data['instances'])} unit instances, "
                f"{len(plan_data['blocks'])} netlists")
            netlists = unit_netlists(plan_data, units_dir)
            if mode == "units":
                return 0
            glue_netlist = glue(plan_data, work)
            check_boundaries(plan_data, glue_netlist, netlists)
            log_path = timing(plan_data, work, netlists, glue_netlist)
            with open(os.path.join(work, "run.json"), "w") as handle:
                json.dump({"netlists": netlists, "steps": STEPS, "other_sources": OTHER_SOURCES},
                          handle, indent=1)
        result = parse_timing(log_path, plan_data)
        text, verdict = write_summary(plan_data, result, work, netlists)
        print(text, end="")
        log(f"{plan_data['top']}: {verdict}, worst slack {result['worst']:.1f} ps, "
            f"summary in {os.path.relpath(os.path.join(work, 'summary.txt'))}")
        if result["problems"]:
            raise FlowError("design checks failed:\n  " + "\n  ".join(result["problems"][:40]))
        if OTHER_SOURCES:
            raise FlowError("netlists made from other sources: " + "; ".join(OTHER_SOURCES))
    except FlowError as error:
        log(f"FAIL {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
