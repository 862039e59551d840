#!/usr/bin/env python3
# =============================================================================
# hier.py : block synthesis and linked timing of the full tops
# =============================================================================

import argparse
import concurrent.futures
import gzip
import hashlib
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SYN = ROOT / "syn"
RTL = ROOT / "rtl"
TOPS = ("spb_offload", "spb_inline")
CONFIG = SYN / "config.mk"
SDC = SYN / "constraint.sdc"

FLOW_HOME = Path(os.environ.get("FLOW_HOME", ""))
WORK = Path(os.environ.get("SYN_WORK", "")).resolve()
CORES = os.environ.get("NUM_CORES", "3")
TIMEOUT = int(os.environ.get("SYN_TIMEOUT", "2400"))
SYN_JOBS = int(os.environ.get("SPB_SYN_JOBS", "2"))
STA_MEMORY_GB = float(os.environ.get("SPB_STA_MEMORY_GB", "8"))

PARAM_DECL = re.compile(r"\bparameter\s+(?:[\w:]+\s+)*?(\w+)\s*=")
MODULE_DEF = re.compile(r"^module\s+(\\\S+|[\w$]+)\s*\((.*?)^endmodule", re.M | re.S)
INSTANCE = re.compile(
    r"^(\s+)(\\\S+|[A-Za-z_][\w$]*)\s+(#\((?:[^()]|\([^()]*\))*\)\s*)?(\\\S+ |[A-Za-z_][\w$]*)\s*\(",
    re.M,
)
PARAM_VALUE = re.compile(r"\.(\w+)\(([^()]*)\)")
VERILOG_INT = re.compile(r"(\d+)'s?([bodh])([0-9a-fA-F_]+)$")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "always", "initial"}


class FlowError(Exception):
    pass


def log(message):
    print(f"synth: {message}", flush=True)


# -----------------------------------------------------------------------------
# Flow settings
# -----------------------------------------------------------------------------
def flow_make(work_home, design, files, extra, target, log_file):
    command = [
        "make", "-f", str(FLOW_HOME / "Makefile"),
        f"DESIGN_CONFIG={CONFIG}",
        f"DESIGN_NAME={design}",
        f"SPB_FILES={' '.join(str(f) for f in files)}",
        f"WORK_HOME={work_home}",
        f"NUM_CORES={CORES}",
        *extra,
        target,
    ]
    with open(log_file, "a") as out:
        return subprocess.run(command, cwd=work_home, stdout=out, stderr=subprocess.STDOUT,
                              timeout=TIMEOUT).returncode


def flow_settings():
    probe_home = WORK / "settings"
    probe_home.mkdir(parents=True, exist_ok=True)
    names = ("LIB_FILES", "ADDITIONAL_LIBS", "VERILOG_DEFINES")
    out = subprocess.run(
        ["make", "-s", "-f", str(FLOW_HOME / "Makefile"), f"DESIGN_CONFIG={CONFIG}",
         "DESIGN_NAME=spb_regs", f"SPB_FILES={RTL / 'spb_regs.sv'}", f"WORK_HOME={probe_home}",
         *[f"print-{name}" for name in names]],
        cwd=probe_home, capture_output=True, text=True)
    settings = {}
    for line in out.stdout.splitlines():
        key, _, value = line.partition(":")
        if key in names:
            settings[key] = value.split()
    for name in names:
        if not settings.get(name) and name != "VERILOG_DEFINES":
            raise FlowError(f"the flow gives no {name} ({out.stderr.strip()[-300:]})")
    return settings


def liberty_areas(libraries):
    areas = {}
    for library in libraries:
        opener = gzip.open if library.endswith(".gz") else open
        with opener(library, "rt") as handle:
            text = handle.read()
        cells = list(re.finditer(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)", text))
        for index, cell in enumerate(cells):
            end = cells[index + 1].start() if index + 1 < len(cells) else len(text)
            area = re.search(r"\barea\s*:\s*([-\d.eE+]+)", text[cell.end():end])
            if not area:
                raise FlowError(f"{library}: cell {cell.group(1)} has no area")
            areas[cell.group(1)] = float(area.group(1))
    return areas


# -----------------------------------------------------------------------------
# Blocks and their parameters
# -----------------------------------------------------------------------------
def read_blocks():
    blocks, models = [], set()
    for line in (SYN / "blocks.txt").read_text().splitlines():
        words = line.split("#")[0].split()
        if not words:
            continue
        if not (RTL / f"{words[0]}.sv").is_file():
            raise FlowError(f"blocks.txt: no module file rtl/{words[0]}.sv")
        if words[1:] not in ([], ["model"]):
            raise FlowError(f"blocks.txt: cannot read '{line}'")
        blocks.append(words[0])
        if words[1:]:
            models.add(words[0])
    return blocks, models


def overridable(module):
    return set(PARAM_DECL.findall((RTL / f"{module}.sv").read_text()))


def file_order():
    order = []
    for top in TOPS:
        for line in (RTL / f"{top}.f").read_text().splitlines():
            line = line.split("//")[0].split("#")[0].strip()
            if line and line not in order:
                order.append(line)
    return order


def node_key(module, params):
    return module + "".join(f"-{name}{value}" for name, value in sorted(params.items()))


class Node:
    def __init__(self, module, params):
        self.module = module
        self.params = params
        self.key = node_key(module, params)
        self.children = {}
        self.files = []
        self.work = WORK / "blocks" / self.key
        self.netlist = self.work / "results/asap7" / module / "base/1_2_yosys.v"
        self.seconds = None
        self.reused = False


def probe(node, blocks, settings):
    """Elaborate one node with the blocks inside it as black boxes."""
    node.work.mkdir(parents=True, exist_ok=True)
    folder = node.work / "probe"
    folder.mkdir(exist_ok=True)
    others = [block for block in blocks if block != node.module]
    args = ["-D", "SYNTHESIS", "--keep-hierarchy", "--compat=vcs", "--ignore-assertions",
            "--top", node.module, *settings["VERILOG_DEFINES"]]
    args += [f"-G {name}={value}" for name, value in sorted(node.params.items())]
    macros = [Path(lib).stem for lib in settings["ADDITIONAL_LIBS"]]
    args += [f"--blackboxed-module {name}" for name in macros + others]
    args += [str(path) for path in sorted(RTL.glob("*.sv"))]
    script = [f"read_liberty -lib {lib}" for lib in settings["ADDITIONAL_LIBS"]]
    script += [
        "read_slang " + " ".join(args),
        f"hierarchy -top {node.module}",
        "tee -q -o modules.txt select -list-mod *",
        "select " + " ".join(f"t:{block}" for block in others),
        "write_json -selected blackboxes.json",
    ]
    (folder / "probe.ys").write_text("\n".join(script) + "\n")
    done = subprocess.run(["yosys", "-q", "-l", "probe.log", "probe.ys"], cwd=folder,
                          capture_output=True, text=True, timeout=TIMEOUT)
    if done.returncode:
        raise FlowError(f"{node.key}: elaboration failed (see {folder}/probe.log)")

    modules = set()
    for line in (folder / "modules.txt").read_text().split():
        modules.add(line.split("$")[0].lstrip("\\"))
    children = {}
    for cells in json.loads((folder / "blackboxes.json").read_text())["modules"].values():
        for name, cell in cells.get("cells", {}).items():
            child = cell["type"]
            if child not in others:
                continue
            keep = overridable(child)
            params = {}
            for param, value in cell["parameters"].items():
                if param in keep:
                    if not re.fullmatch(r"[01]+", value):
                        raise FlowError(f"{node.key}: parameter {param} of {name} is not a number")
                    params[param] = int(value, 2)
            key = node_key(child, params)
            children.setdefault(key, [child, params, 0])[2] += 1

    needed = {module for module in modules if module not in macros}
    needed |= {child for child, _, _ in children.values()}
    files = []
    for module in needed:
        path = RTL / f"{module}.sv"
        if not path.is_file():
            raise FlowError(f"{node.key}: module {module} has no file rtl/{module}.sv")
        files.append(f"rtl/{module}.sv")
    files += [f"rtl/{path.name}" for path in RTL.glob("*_pkg.sv")]
    node.own_files = set(files)
    return children


def plan(tops, blocks, settings):
    nodes = {}
    pending = [Node(top, {}) for top in tops]
    roots = {node.module: node for node in pending}
    with concurrent.futures.ThreadPoolExecutor(max_workers=3) as pool:
        while pending:
            for node in pending:
                nodes[node.key] = node
            results = list(pool.map(lambda n: (n, probe(n, blocks, settings)), pending))
            pending = []
            for node, children in results:
                for key, (child, params, count) in children.items():
                    node.children[key] = count
                    if key not in nodes and all(p.key != key for p in pending):
                        pending.append(Node(child, params))

    # slang resolves every instance in a black box too, so a node also reads
    # the sources of the blocks below it.
    def sources(node):
        files = set(node.own_files)
        for key in node.children:
            files |= sources(nodes[key])
        return files

    order = file_order()
    for node in nodes.values():
        files = sorted(sources(node), key=lambda f: (order.index(f) if f in order else len(order), f))
        node.files = [ROOT / f for f in files]
    return nodes, roots


# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
def synthesize(node, nodes):
    blackboxes = sorted({nodes[key].module for key in node.children})
    extra = []
    if node.params:
        params = " ".join(f"{name} {value}" for name, value in sorted(node.params.items()))
        extra.append(f"VERILOG_TOP_PARAMS={params}")
    if blackboxes:
        extra.append(f"SYNTH_BLACKBOXES={' '.join(blackboxes)}")

    # A netlist is reused while its settings hold and make finds it newer
    # than its sources.
    stamp = {
        "files": [str(path) for path in node.files],
        "extra": extra,
        "config": hashlib.sha256(CONFIG.read_bytes() + SDC.read_bytes()).hexdigest(),
    }
    stamp_file = node.work / "settings.json"
    if stamp_file.is_file() and json.loads(stamp_file.read_text()) != stamp:
        for folder in ("results", "logs", "objects", "reports"):
            shutil.rmtree(node.work / folder, ignore_errors=True)
    stamp_file.write_text(json.dumps(stamp, indent=1))

    before = node.netlist.stat().st_mtime if node.netlist.is_file() else None
    log_file = node.work / "synth.log"
    log_file.write_text("")
    start = time.time()
    try:
        code = flow_make(node.work, node.module, node.files, extra, str(node.netlist), log_file)
    except subprocess.TimeoutExpired:
        raise FlowError(f"{node.key}: synthesis ran past {TIMEOUT} s (see {log_file})")
    if code or not node.netlist.is_file():
        raise FlowError(f"{node.key}: synthesis failed (see {log_file})")
    node.seconds = time.time() - start
    node.reused = before is not None and node.netlist.stat().st_mtime == before
    log(f"{node.key}: {'reused' if node.reused else 'synthesized'} in {node.seconds:.0f} s")


def peak_memory(node):
    peak = 0
    logs = node.work / "logs/asap7" / node.module / "base"
    for name in ("1_1_yosys_canonicalize.log", "1_2_yosys.log"):
        path = logs / name
        if path.is_file():
            for value in re.findall(r"Peak memory: (\d+)KB", path.read_text(errors="replace")):
                peak = max(peak, int(value))
    return peak // 1024


# -----------------------------------------------------------------------------
# Netlists
# -----------------------------------------------------------------------------
def verilog_int(text):
    text = text.strip()
    match = VERILOG_INT.match(text)
    if match:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2)]
        return int(match.group(3).replace("_", ""), base)
    return int(text)


def read_netlist(node, nodes, areas, macros):
    """Strip the parameters of black-box instances after checking them, and count cells."""
    text = node.netlist.read_text()
    child_of = {nodes[key].module: nodes[key] for key in node.children}
    defined = {match.group(1) for match in MODULE_DEF.finditer(text)}
    if node.module not in defined:
        raise FlowError(f"{node.key}: module {node.module} missing from {node.netlist}")
    counts = {}

    def strip(match):
        cell_type, params = match.group(2), match.group(3)
        if cell_type in KEYWORDS:
            return match.group(0)
        if cell_type in child_of:
            child = child_of[cell_type]
            given = {}
            for name, value in PARAM_VALUE.findall(params or ""):
                if name in overridable(cell_type):
                    given[name] = verilog_int(value)
            if given != child.params:
                raise FlowError(f"{node.key}: {match.group(4).strip()} has parameters {given}, "
                                f"but {cell_type} was synthesized with {child.params}")
        elif params:
            raise FlowError(f"{node.key}: unexpected parameters on {cell_type}")
        counts.setdefault(cell_type, 0)
        counts[cell_type] += 1
        return f"{match.group(1)}{cell_type} {match.group(4)}("

    stripped = INSTANCE.sub(strip, text)
    for module, child in child_of.items():
        expected = sum(n for key, n in node.children.items() if nodes[key].module == module)
        if counts.get(module, 0) != expected:
            raise FlowError(f"{node.key}: {counts.get(module, 0)} instances of {module} in the "
                            f"netlist, {expected} in the elaborated design")
    cells = area = macro_count = macro_area = 0
    macro_kinds = {}
    for cell_type, count in counts.items():
        if cell_type in child_of:
            continue
        if cell_type in macros:
            macro_count += count
            macro_area += count * areas[cell_type]
            macro_kinds[cell_type] = macro_kinds.get(cell_type, 0) + count
        elif cell_type in areas:
            cells += count
            area += count * areas[cell_type]
        elif cell_type in defined:
            raise FlowError(f"{node.key}: kept submodule {cell_type} is not counted")
        else:
            raise FlowError(f"{node.key}: cell {cell_type} is neither a library cell nor a block")
    node.size = {"cells": cells, "area": area, "macros": macro_count, "macro_area": macro_area,
                 "macro_kinds": macro_kinds}
    node.defined = defined
    return stripped


# -----------------------------------------------------------------------------
# Link and timing
# -----------------------------------------------------------------------------
def limit_memory():
    # OpenSTA runs on a shared machine, so it stops at a memory ceiling
    # (SPB_STA_MEMORY_GB) instead of pushing other jobs out.
    limit = int(STA_MEMORY_GB * 2**30)
    resource.setrlimit(resource.RLIMIT_AS, (limit, limit))


def run_sta(name, script, env, folder):
    sta_log = folder / f"{script.stem}.log"
    usage = folder / f"{script.stem}.time"
    usage.unlink(missing_ok=True)
    env = dict(os.environ, **env)
    with open(sta_log, "w") as out:
        try:
            code = subprocess.run(["/usr/bin/time", "-o", str(usage), "-f", "%e %M", "sta",
                                   "-no_splash", "-exit", str(script)],
                                  stdout=out, stderr=subprocess.STDOUT, env=env,
                                  timeout=TIMEOUT, preexec_fn=limit_memory).returncode
        except subprocess.TimeoutExpired:
            raise FlowError(f"{name}: OpenSTA ran past {TIMEOUT} s (see {sta_log})")
    text = sta_log.read_text(errors="replace")
    if code or not usage.is_file():
        raise FlowError(f"{name}: OpenSTA failed (see {sta_log})")
    unlinked = re.findall(r".*(?:not found|black box).*", text)
    if unlinked:
        raise FlowError(f"{name}: unlinked module ({unlinked[0].strip()})")
    seconds, kilobytes = usage.read_text().split()[-2:]
    return float(seconds), int(kilobytes) // 1024


def subtree(node, nodes, count=1, tree=None):
    tree = {} if tree is None else tree
    tree[node.key] = tree.get(node.key, 0) + count
    for key, instances in node.children.items():
        subtree(nodes[key], nodes, count * instances, tree)
    return tree


def write_netlists(keys, nodes, folder, stripped):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    owner = {}
    files = []
    for key in keys:
        for module in nodes[key].defined:
            if module in owner:
                raise FlowError(f"module {module} is defined by both {owner[module]} and {key}")
            owner[module] = key
        path = folder / f"{key}.v"
        path.write_text(stripped[key])
        files.append(path)
    return files


def build_model(node, nodes, settings, stripped):
    """Time a block's own paths and write its timing model."""
    folder = node.work / "model"
    model = folder / f"{node.key}.lib"
    keys = list(subtree(node, nodes))
    sources = [nodes[key].netlist for key in keys] + [SYN / "hier_model.tcl", SDC]
    if model.is_file() and all(model.stat().st_mtime > p.stat().st_mtime for p in sources):
        node.model_seconds, node.model_mb = None, None
    else:
        model.unlink(missing_ok=True)
        files = write_netlists(keys, nodes, folder / "netlists", stripped)
        period = re.search(r"^set clk_period (\d+)", SDC.read_text(), re.M)
        if not period:
            raise FlowError("no clk_period in the constraint file")
        env = {"SPB_TOP": node.module, "SPB_LIBS": " ".join(settings["LIB_FILES"]),
               "SPB_NETLISTS": " ".join(str(f) for f in files), "SPB_PERIOD": period.group(1),
               "SPB_LIBRARY": "model_" + node.key.replace("-", "_"), "SPB_MODEL": str(model),
               "SPB_TIMING": str(folder / "internal.txt")}
        node.model_seconds, node.model_mb = run_sta(node.key, SYN / "hier_model.tcl", env, folder)
        if not model.is_file():
            raise FlowError(f"{node.key}: no timing model written")
        log(f"{node.key}: timing model in {node.model_seconds:.0f} s")
    internal = dict(line.split(" ", 1) for line in
                    (folder / "internal.txt").read_text().splitlines())
    node.internal = (float(internal["slack"]), internal["start"], internal["end"])
    return model


def link(root, nodes, settings, areas, models):
    macros = {Path(lib).stem for lib in settings["ADDITIONAL_LIBS"]}
    tree = subtree(root, nodes)
    stripped = {key: read_netlist(nodes[key], nodes, areas, macros) for key in tree}

    # Netlists down to the first modelled block on each branch
    linked, model_nodes = [], []

    def walk(node):
        if node is not root and node.module in models:
            model_nodes.append(node)
            return
        if node.key not in linked:
            linked.append(node.key)
        for key in node.children:
            walk(nodes[key])

    walk(root)
    model_nodes = list({node.key: node for node in model_nodes}.values())
    model_libs = [build_model(node, nodes, settings, stripped) for node in model_nodes]

    top_work = WORK / root.module
    top_work.mkdir(parents=True, exist_ok=True)
    # Every netlist of the top goes in its folder, for gate-level simulation too.
    files = write_netlists(list(tree), nodes, top_work / "netlists", stripped)
    files = [path for path in files if path.stem in linked]
    summary = top_work / "synth_summary.txt"
    timing = top_work / "timing.txt"
    for path in (summary, timing):
        path.unlink(missing_ok=True)
    env = {"SPB_TOP": root.module, "SPB_LIBS": " ".join(settings["LIB_FILES"]),
           "SPB_MODEL_LIBS": " ".join(str(lib) for lib in model_libs),
           "SPB_MODELS": " ".join(node.module for node in model_nodes),
           "SPB_NETLISTS": " ".join(str(f) for f in files), "SPB_SDC": str(SDC),
           "SPB_TIMING": str(timing)}
    sta_seconds, sta_mb = run_sta(root.module, SYN / "hier_sta.tcl", env, top_work)
    if not timing.is_file():
        raise FlowError(f"{root.module}: no timing report")
    link_ok = re.search(r"^link_timing_ok\s+(\w+)", timing.read_text(), re.M)
    if not link_ok:
        raise FlowError(f"{root.module}: timing report incomplete")

    # Size per block, instances counted through the tree
    total = {"cells": 0, "area": 0.0, "macros": 0, "macro_area": 0.0}
    kinds = {}
    for key, count in tree.items():
        node = nodes[key]
        for field in total:
            total[field] += count * node.size[field]
        for kind, number in node.size["macro_kinds"].items():
            kinds[kind] = kinds.get(kind, 0) + count * number

    modelled = set()
    for node in model_nodes:
        modelled |= set(subtree(node, nodes))
    internal_ok = all(node.internal[0] >= 0 for node in model_nodes)
    with open(summary, "w") as out:
        def put(key, value):
            out.write(f"{key:<22} {value}\n")

        put("design", root.module)
        put("stage", "synth, blocks linked")
        put("cells", total["cells"])
        put("cell_area_um2", f"{total['area']:.1f}")
        put("macros", total["macros"])
        put("macro_area_um2", f"{total['macro_area']:.1f}")
        put("macro_kinds", ",".join(f"{n}x{k}" for k, n in sorted(kinds.items())) or "none")
        out.write("\n# part key instances cells area_um2 macros macro_area_um2 synth_s peak_mb\n")
        for key, count in sorted(tree.items(), key=lambda item: -item[1] * nodes[item[0]].size["cells"]):
            node = nodes[key]
            part = "glue" if node is root else ("model" if key in modelled else "block")
            seconds = "reused" if node.reused else f"{node.seconds:.0f}"
            put(part, f"{key} {count} {node.size['cells']} {node.size['area']:.1f} "
                      f"{node.size['macros']} {node.size['macro_area']:.1f} "
                      f"{seconds} {peak_memory(node)}")
        out.write("\n# modelled blocks: worst path inside (slack_ps start end)\n")
        for node in model_nodes:
            put("internal", f"{node.key} {node.internal[0]:.1f} {node.internal[1]} {node.internal[2]}")
        out.write("\n")
        out.write(timing.read_text())
        put("sta_seconds", f"{sta_seconds:.0f}")
        put("sta_peak_mb", sta_mb)
        put("timing_ok", "yes" if link_ok.group(1) == "yes" and internal_ok else "no")
    log(f"{root.module}: linked and timed in {sta_seconds:.0f} s, {sta_mb} MB, summary {summary}")
    return summary


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Synthesize the tops block by block and time them linked")
    parser.add_argument("tops", nargs="*", default=list(TOPS))
    parser.add_argument("--plan", action="store_true", help="list the blocks and stop")
    args = parser.parse_args()

    try:
        if not (FLOW_HOME / "Makefile").is_file():
            raise FlowError("FLOW_HOME does not hold the OpenROAD flow")
        for tool in ("yosys", "sta", "make"):
            if not shutil.which(tool):
                raise FlowError(f"{tool} is not on PATH")
        for top in args.tops:
            if top not in TOPS:
                raise FlowError(f"unknown top {top}")
        if not os.environ.get("SYN_WORK"):
            raise FlowError("SYN_WORK does not name a build folder")
        if str(WORK).startswith(str(ROOT) + os.sep):
            raise FlowError(f"the build folder {WORK} must lie outside the repository")

        start = time.time()
        settings = flow_settings()
        blocks, models = read_blocks()
        if os.environ.get("SPB_STA_NETLISTS_ONLY") == "1":
            models = set()
        nodes, roots = plan(args.tops, blocks, settings)
        log(f"{len(nodes)} netlists to build for {', '.join(args.tops)} "
            f"(planned in {time.time() - start:.0f} s)")

        if args.plan:
            for node in nodes.values():
                children = ", ".join(f"{n}x{key}" for key, n in node.children.items())
                print(f"{node.key}: {len(node.files)} files; {children or 'no blocks'}")
            return 0

        # Largest first, from the size of its sources
        order = sorted(nodes.values(), key=lambda n: -sum(f.stat().st_size for f in n.files))
        with concurrent.futures.ThreadPoolExecutor(max_workers=SYN_JOBS) as pool:
            futures = [pool.submit(synthesize, node, nodes) for node in order]
            failures = []
            for future in concurrent.futures.as_completed(futures):
                if future.exception():
                    failures.append(future.exception())
                    for other in futures:
                        other.cancel()
            if failures:
                raise failures[0]

        areas = liberty_areas(settings["LIB_FILES"])
        for top in args.tops:
            link(roots[top], nodes, settings, areas, models)
        log(f"done in {time.time() - start:.0f} s")
    except FlowError as error:
        print(f"synth: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
