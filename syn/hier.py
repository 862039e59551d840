#!/usr/bin/env python3
# =============================================================================
# hier.py : block synthesis and linked timing of the full tops
# =============================================================================

import argparse
import concurrent.futures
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
STAT_CELLS = re.compile(r"^\s+\d+\s+\S+\s+cells\n((?:\s+\d+\s+\S+\s+\S+\n)+)", re.M)
STAT_TYPE = re.compile(r"^\s*(\d+)\s+\S+\s+(\S+)$", re.M)
STAT_AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([\d.]+)$", re.M)
STAT_UNKNOWN = re.compile(r"Area for cell type \\(\S+) is unknown")
INSTANCE_PARAMS = re.compile(r"^(\s+\S+) #\(\n(?:\s+\..*\n)+\s+\) ", re.M)


class FlowError(Exception):
    pass


def log(message):
    print(f"synth: {message}", flush=True)


# -----------------------------------------------------------------------------
# Flow settings
# -----------------------------------------------------------------------------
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


def macro_areas(settings):
    # OpenSTA holds Liberty values in single precision, so the areas are
    # printed to seven digits, as the libraries give them.
    folder = WORK / "settings"
    script = folder / "macro_areas.tcl"
    script.write_text("foreach library $::env(SPB_LIBS) { read_liberty $library }\n"
                      "foreach cell [get_lib_cells */*] {\n"
                      "  puts \"macro [get_name $cell] [format %.7g [get_property $cell area]]\"\n"
                      "}\n")
    run_sta("macros", script, {"SPB_LIBS": " ".join(settings["ADDITIONAL_LIBS"])}, folder)
    text = (folder / "macro_areas.log").read_text()
    return {name: float(area) for name, area in re.findall(r"^macro (\S+) (\S+)$", text, re.M)}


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
        self.stat = self.work / "reports/asap7" / module / "base/synth_stat.txt"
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
    command = ["make", "-f", str(FLOW_HOME / "Makefile"), f"DESIGN_CONFIG={CONFIG}",
               f"DESIGN_NAME={node.module}", f"SPB_FILES={' '.join(str(f) for f in node.files)}",
               f"WORK_HOME={node.work}", f"NUM_CORES={CORES}", *extra, str(node.netlist)]
    start = time.time()
    try:
        with open(log_file, "w") as out:
            code = subprocess.run(command, cwd=node.work, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=TIMEOUT).returncode
    except subprocess.TimeoutExpired:
        raise FlowError(f"{node.key}: synthesis ran past {TIMEOUT} s (see {log_file})")
    if code or not node.netlist.is_file():
        raise FlowError(f"{node.key}: synthesis failed (see {log_file})")
    node.seconds = time.time() - start
    node.reused = before is not None and node.netlist.stat().st_mtime == before
    log(f"{node.key}: {'reused' if node.reused else 'synthesized'} in {node.seconds:.0f} s")


def block_size(node, nodes, areas):
    """Cells, macros and black boxes of one netlist, from the flow's statistics."""
    text = node.stat.read_text() if node.stat.is_file() else ""
    cells, chip = STAT_CELLS.search(text), STAT_AREA.findall(text)
    if not cells or len(chip) != 1 or chip[0][0] != node.module:
        raise FlowError(f"{node.key}: {node.stat} does not hold exactly the module {node.module}")
    counts = {name: int(count) for count, name in STAT_TYPE.findall(cells.group(1))}

    # Only the blocks below may lack an area, and each must be there as often
    # as the elaboration found it.
    blocks = {nodes[key].module for key in node.children}
    unknown = set(STAT_UNKNOWN.findall(text))
    if unknown != blocks:
        raise FlowError(f"{node.key}: cells without area {sorted(unknown)}, blocks {sorted(blocks)}")
    for module in blocks:
        expected = sum(n for key, n in node.children.items() if nodes[key].module == module)
        if counts.pop(module) != expected:
            raise FlowError(f"{node.key}: the netlist and the elaboration differ in instances of {module}")

    kinds = {name: counts.pop(name) for name in list(counts) if name in areas}
    macro_area = sum(count * areas[name] for name, count in kinds.items())
    node.size = {"cells": sum(counts.values()), "area": float(chip[0][1]) - macro_area,
                 "macros": sum(kinds.values()), "macro_area": macro_area, "macro_kinds": kinds}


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


def write_netlists(keys, nodes, folder):
    """Copies of the block netlists without parameters on the block instances.

    Each block is synthesized for the parameters it gets in its parent, and
    OpenSTA reads no parameter list on an instance, so the lists are dropped.
    """
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    owner = {}
    files = []
    for key in keys:
        module = nodes[key].module
        if module in owner:
            raise FlowError(f"module {module} is defined by both {owner[module]} and {key}")
        owner[module] = key
        text = INSTANCE_PARAMS.sub(r"\1 ", nodes[key].netlist.read_text())
        if " #(" in text:
            raise FlowError(f"{key}: a parameter list is left in {nodes[key].netlist}")
        path = folder / f"{key}.v"
        path.write_text(text)
        files.append(path)
    return files


def build_model(node, nodes, settings):
    """Time a block's own paths and write its timing model."""
    folder = node.work / "model"
    model = folder / f"{node.key}.lib"
    keys = list(subtree(node, nodes))
    sources = [nodes[key].netlist for key in keys] + [SYN / "hier_model.tcl", SDC]
    if not (model.is_file() and all(model.stat().st_mtime > p.stat().st_mtime for p in sources)):
        model.unlink(missing_ok=True)
        files = write_netlists(keys, nodes, folder / "netlists")
        period = re.search(r"^set clk_period (\d+)", SDC.read_text(), re.M)
        if not period:
            raise FlowError("no clk_period in the constraint file")
        env = {"SPB_TOP": node.module, "SPB_LIBS": " ".join(settings["LIB_FILES"]),
               "SPB_NETLISTS": " ".join(str(f) for f in files), "SPB_PERIOD": period.group(1),
               "SPB_LIBRARY": "model_" + node.key.replace("-", "_"), "SPB_MODEL": str(model),
               "SPB_TIMING": str(folder / "internal.txt")}
        seconds, _ = run_sta(node.key, SYN / "hier_model.tcl", env, folder)
        if not model.is_file():
            raise FlowError(f"{node.key}: no timing model written")
        log(f"{node.key}: timing model in {seconds:.0f} s")
    internal = dict(line.split(" ", 1) for line in
                    (folder / "internal.txt").read_text().splitlines())
    node.internal = (float(internal["slack"]), internal["start"], internal["end"])
    return model


def link(root, nodes, settings, models):
    tree = subtree(root, nodes)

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
    model_libs = [build_model(node, nodes, settings) for node in model_nodes]

    top_work = WORK / root.module
    top_work.mkdir(parents=True, exist_ok=True)
    # Every netlist of the top goes in its folder, for gate-level simulation too.
    files = write_netlists(list(tree), nodes, top_work / "netlists")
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
    link_ok = re.search(r"^link_timing_ok\s+(\w+)", timing.read_text() if timing.is_file() else "", re.M)
    if not link_ok:
        raise FlowError(f"{root.module}: timing report missing or incomplete")

    # Size per block, instances counted through the tree
    total = {"cells": 0, "area": 0.0, "macros": 0, "macro_area": 0.0}
    kinds = {}
    for key, count in tree.items():
        size = nodes[key].size
        for field in total:
            total[field] += count * size[field]
        for kind, number in size["macro_kinds"].items():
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
        out.write("\n# part key instances cells area_um2 macros macro_area_um2 synth_s\n")
        for key, count in sorted(tree.items(), key=lambda item: -item[1] * nodes[item[0]].size["cells"]):
            node = nodes[key]
            part = "glue" if node is root else ("model" if key in modelled else "block")
            seconds = "reused" if node.reused else f"{node.seconds:.0f}"
            put(part, f"{key} {count} {node.size['cells']} {node.size['area']:.1f} "
                      f"{node.size['macros']} {node.size['macro_area']:.1f} {seconds}")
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

        areas = macro_areas(settings)
        for node in nodes.values():
            block_size(node, nodes, areas)
        for top in args.tops:
            link(roots[top], nodes, settings, models)
        log(f"done in {time.time() - start:.0f} s")
    except FlowError as error:
        print(f"synth: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
