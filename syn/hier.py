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
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"
CONFIG = ROOT / "syn/config.mk"
SDC = ROOT / "syn/constraint.sdc"
TOPS = ("spb_offload", "spb_inline")

FLOW_HOME = Path(os.environ.get("FLOW_HOME", ""))
WORK = Path(os.environ.get("SYN_WORK", "")).resolve()
CORES = os.environ.get("NUM_CORES", "3")
TIMEOUT = int(os.environ.get("SYN_TIMEOUT", "2400"))
SYN_JOBS = int(os.environ.get("SPB_SYN_JOBS", "2"))
STA_MEMORY_GB = float(os.environ.get("SPB_STA_MEMORY_GB", "8"))

STAT_ROWS = re.compile(r"^\s+\d+\s+\S+\s+cells\n((?:\s+\d+\s+\S+\s+\S+\n)+)", re.M)


class FlowError(Exception):
    pass


def log(message):
    print(f"synth: {message}", flush=True)


def run(name, command, folder, output, env=None):
    """Run one tool under the time limit, and OpenSTA under its memory cap as well."""
    limit = int(STA_MEMORY_GB * 2**30)
    cap = (lambda: resource.setrlimit(resource.RLIMIT_AS, (limit, limit))) if command[0] == "sta" else None
    try:
        with open(output, "w") as out:
            code = subprocess.run(["/usr/bin/time", "-f", "%e %M", "-o", str(output.with_suffix(".time"))] + command,
                                  cwd=folder, stdout=out, stderr=subprocess.STDOUT, env=env, timeout=TIMEOUT,
                                  preexec_fn=cap).returncode
    except subprocess.TimeoutExpired:
        raise FlowError(f"{name}: {command[0]} ran past {TIMEOUT} s (see {output})")
    if code:
        raise FlowError(f"{name}: {command[0]} failed (see {output})")
    seconds, kilobytes = output.with_suffix(".time").read_text().split()[-2:]
    return float(seconds), int(kilobytes) // 1024


def flow_settings():
    folder = WORK / "settings"
    folder.mkdir(parents=True, exist_ok=True)
    names = ("LIB_FILES", "ADDITIONAL_LIBS", "VERILOG_DEFINES")
    printed = subprocess.run(["make", "-s", "-f", str(FLOW_HOME / "Makefile"), f"DESIGN_CONFIG={CONFIG}",
                              "DESIGN_NAME=spb_regs", f"SPB_FILES={RTL / 'spb_regs.sv'}", f"WORK_HOME={folder}",
                              *[f"print-{name}" for name in names]], cwd=folder, capture_output=True, text=True)
    settings = {key: value.split() for key, _, value in
                (line.partition(":") for line in printed.stdout.splitlines()) if key in names}
    if not settings.get("LIB_FILES") or not settings.get("ADDITIONAL_LIBS"):
        raise FlowError(f"the flow gives no library files ({printed.stderr.strip()[-300:]})")
    return settings


# -----------------------------------------------------------------------------
# Blocks and their parameters
# -----------------------------------------------------------------------------
class Node:
    def __init__(self, module, params):
        self.module, self.params = module, params
        self.key = module + "".join(f"-{name}{value}" for name, value in sorted(params.items()))
        self.children = {}
        self.work = WORK / "blocks" / self.key
        self.netlist = self.work / "results/asap7" / module / "base/1_2_yosys.v"
        self.seconds = None


def probe(node, blocks, settings):
    """Elaborate one node with the blocks inside it as black boxes; return its
    block instances as {key: [module, parameters, count]} and its own files."""
    folder = node.work / "probe"
    folder.mkdir(parents=True, exist_ok=True)
    others = [block for block in blocks if block != node.module]
    macros = [Path(library).stem for library in settings["ADDITIONAL_LIBS"]]
    args = ["-D SYNTHESIS", "--keep-hierarchy", "--compat=vcs", "--ignore-assertions", f"--top {node.module}"]
    args += settings.get("VERILOG_DEFINES", []) + [f"-G {name}={value}" for name, value in node.params.items()]
    args += [f"--blackboxed-module {name}" for name in macros + others] + list(map(str, sorted(RTL.glob("*.sv"))))
    script = [f"read_liberty -lib {library}" for library in settings["ADDITIONAL_LIBS"]]
    script += ["read_slang " + " ".join(args), f"hierarchy -top {node.module}",
               "tee -q -o modules.txt select -list-mod *", "select " + " ".join(f"t:{block}" for block in others),
               "write_json -selected blackboxes.json"]
    (folder / "probe.ys").write_text("\n".join(script) + "\n")
    run(node.key, ["yosys", "-q", "probe.ys"], folder, folder / "probe.log")

    children = {}
    for cells in json.loads((folder / "blackboxes.json").read_text())["modules"].values():
        for name, cell in cells.get("cells", {}).items():
            if cell["type"] not in others:
                continue
            source = (RTL / f"{cell['type']}.sv").read_text()
            declared = set(re.findall(r"\bparameter\s+(?:[\w:]+\s+)*?(\w+)\s*=", source))
            params = {}
            for param, value in cell["parameters"].items():
                if param in declared:
                    if not re.fullmatch(r"[01]+", value):
                        raise FlowError(f"{node.key}: parameter {param} of {name} is not a number")
                    params[param] = int(value, 2)
            child = Node(cell["type"], params)
            children.setdefault(child.key, [child, 0])[1] += 1
    modules = {name.split("$")[0].lstrip("\\") for name in (folder / "modules.txt").read_text().split()}
    files = {RTL / f"{module}.sv" for module in modules - set(macros)} | set(RTL.glob("*_pkg.sv"))
    for path in files:
        if not path.is_file():
            raise FlowError(f"{node.key}: module {path.stem} has no file rtl/{path.name}")
    return children, files


def plan(tops, blocks, settings):
    """Every netlist to build, with its block instances and its source files."""
    nodes, own_files = {}, {}
    pending = [Node(top, {}) for top in tops]
    with concurrent.futures.ThreadPoolExecutor(max_workers=3) as pool:
        while pending:
            nodes.update((node.key, node) for node in pending)
            found = {}
            for node, (children, files) in zip(pending, pool.map(lambda n: probe(n, blocks, settings), pending)):
                own_files[node.key] = files
                for key, (child, count) in children.items():
                    node.children[key] = count
                    if key not in nodes:
                        found[key] = child
            pending = list(found.values())

    # slang resolves every instance in a black box too, so a node also reads
    # the sources of the blocks below it. Packages go first, in file list order.
    order = [line.split("//")[0].strip() for top in TOPS for line in (RTL / f"{top}.f").read_text().splitlines()]

    def sources(key):
        return own_files[key].union(*(sources(child) for child in nodes[key].children))

    for node in nodes.values():
        node.files = sorted(sources(node.key), key=lambda path: (
            order.index(f"rtl/{path.name}") if f"rtl/{path.name}" in order else len(order), path.name))
    return nodes


# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
def synthesize(node, nodes, macro_areas):
    extra = []
    if node.params:
        extra.append("VERILOG_TOP_PARAMS=" + " ".join(f"{name} {value}" for name, value in sorted(node.params.items())))
    if node.children:
        extra.append("SYNTH_BLACKBOXES=" + " ".join(sorted({nodes[key].module for key in node.children})))

    # make reuses a netlist newer than its sources, so other settings delete it
    stamp = {"files": [str(path) for path in node.files], "extra": extra,
             "config": hashlib.sha256(CONFIG.read_bytes() + SDC.read_bytes()).hexdigest()}
    stamp_file = node.work / "settings.json"
    if not stamp_file.is_file() or json.loads(stamp_file.read_text()) != stamp:
        for kind in ("results", "logs", "objects", "reports"):
            shutil.rmtree(node.work / kind, ignore_errors=True)
    stamp_file.write_text(json.dumps(stamp, indent=1))

    before = node.netlist.stat().st_mtime if node.netlist.is_file() else None
    seconds, _ = run(node.key, ["make", "-f", str(FLOW_HOME / "Makefile"), f"DESIGN_CONFIG={CONFIG}",
                                f"DESIGN_NAME={node.module}", f"SPB_FILES={' '.join(map(str, node.files))}",
                                f"WORK_HOME={node.work}", f"NUM_CORES={CORES}", *extra, str(node.netlist)],
                     node.work, node.work / "synth.log")
    reused = before is not None and node.netlist.stat().st_mtime == before
    node.seconds = "reused" if reused else f"{seconds:.0f}"
    log(f"{node.key}: {'reused' if reused else 'synthesized'} in {seconds:.0f} s")

    # Size from the flow's statistics, which round the area of each cell kind
    # to three digits, so the logic area is the module's total less the macros.
    stat = node.work / "reports/asap7" / node.module / "base/synth_stat.txt"
    text = stat.read_text() if stat.is_file() else ""
    rows, chip = STAT_ROWS.search(text), re.findall(r"^\s+Chip area for module '\\?(\S+)': (\S+)$", text, re.M)
    if not rows or [name for name, _ in chip] != [node.module]:
        raise FlowError(f"{node.key}: {stat} does not hold exactly the module {node.module}")
    node.size = {"cells": 0, "area": float(chip[0][1]), "macros": 0, "macro_area": 0.0}
    node.macro_kinds, blocks = {}, {}
    for count, kind in re.findall(r"^\s*(\d+)\s+\S+\s+(\S+)$", rows[1], re.M):
        if kind.endswith("_ASAP7_75t_R"):
            node.size["cells"] += int(count)
        elif kind in macro_areas:
            node.size["macros"] += int(count)
            node.size["macro_area"] += int(count) * macro_areas[kind]
            node.macro_kinds[kind] = int(count)
        else:
            blocks[kind] = int(count)
    node.size["area"] -= node.size["macro_area"]
    expected = {}
    for key, count in node.children.items():
        expected[nodes[key].module] = expected.get(nodes[key].module, 0) + count
    if blocks != expected:
        raise FlowError(f"{node.key}: the netlist holds {blocks}, the elaboration {expected}")


# -----------------------------------------------------------------------------
# Link and timing
# -----------------------------------------------------------------------------
def subtree(key, nodes, count=1, tree=None):
    tree = {} if tree is None else tree
    tree[key] = tree.get(key, 0) + count
    for child, instances in nodes[key].children.items():
        subtree(child, nodes, count * instances, tree)
    return tree


def write_netlists(keys, nodes, folder):
    """Copies of the block netlists without parameter lists on block instances,
    which OpenSTA does not read. Each block is synthesized for its parameters."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    files = []
    for key in keys:
        text = re.sub(r"^(\s+\S+) #\(\n(?:\s+\..*\n)+\s+\) ", r"\1 ", nodes[key].netlist.read_text(), flags=re.M)
        if " #(" in text:
            raise FlowError(f"{key}: a parameter list is left in {nodes[key].netlist}")
        files.append(folder / f"{key}.v")
        files[-1].write_text(text)
    if len({nodes[key].module for key in keys}) != len(keys):
        raise FlowError("one module is synthesized with two parameter sets in one top")
    return files


def sta(name, script, folder, **env):
    seconds, megabytes = run(name, ["sta", "-no_splash", "-exit", str(ROOT / "syn" / script)], folder,
                             folder / Path(script).with_suffix(".log").name, dict(os.environ, **env))
    text = (folder / Path(script).with_suffix(".log").name).read_text(errors="replace")
    unlinked = re.search(r".*(?:not found|black box).*", text)
    if unlinked:
        raise FlowError(f"{name}: unlinked module ({unlinked[0].strip()})")
    return seconds, megabytes


def build_model(node, nodes, libraries):
    """Time the block's own register paths and write its timing model, once for both tops."""
    if hasattr(node, "model"):
        return node.model
    folder = node.work / "model"
    model = folder / f"{node.key}.lib"
    files = write_netlists(list(subtree(node.key, nodes)), nodes, folder / "netlists")
    seconds, _ = sta(node.key, "hier_model.tcl", folder, SPB_TOP=node.module, SPB_LIBS=libraries,
                     SPB_NETLISTS=" ".join(map(str, files)), SPB_SDC=str(SDC), SPB_MODEL=str(model),
                     SPB_LIBRARY="model_" + node.key.replace("-", "_"), SPB_TIMING=str(folder / "internal.txt"))
    internal = dict(line.split(" ", 1) for line in (folder / "internal.txt").read_text().splitlines())
    node.internal = f"{node.key} {float(internal['slack']):.1f} {internal['start']} {internal['end']}"
    log(f"{node.key}: timing model in {seconds:.0f} s")
    node.model = float(internal["slack"]), model
    return node.model


def link(root, nodes, settings, models):
    tree = subtree(root.key, nodes)

    # Netlists down to the first modelled block on each branch
    linked, modelled = [], []

    def walk(node):
        if node is not root and node.module in models:
            if node not in modelled:
                modelled.append(node)
        elif node.key not in linked:
            linked.append(node.key)
            for key in node.children:
                walk(nodes[key])

    walk(root)
    libraries = " ".join(settings["LIB_FILES"])
    model_results = [build_model(node, nodes, libraries) for node in modelled]

    # Every netlist of the top goes in its folder, for gate-level simulation too
    folder = WORK / root.module
    folder.mkdir(parents=True, exist_ok=True)
    files = [path for path in write_netlists(list(tree), nodes, folder / "netlists") if path.stem in linked]
    timing = folder / "timing.txt"
    timing.unlink(missing_ok=True)
    seconds, megabytes = sta(root.module, "hier_sta.tcl", folder, SPB_TOP=root.module, SPB_LIBS=libraries,
                             SPB_MODEL_LIBS=" ".join(str(model) for _, model in model_results),
                             SPB_MODELS=" ".join(node.module for node in modelled),
                             SPB_NETLISTS=" ".join(map(str, files)), SPB_SDC=str(SDC), SPB_TIMING=str(timing))
    link_ok = re.search(r"^link_timing_ok\s+(\w+)", timing.read_text() if timing.is_file() else "", re.M)
    if not link_ok:
        raise FlowError(f"{root.module}: timing report missing or incomplete")

    # Sizes through the tree, every instance counted
    total = {field: sum(count * nodes[key].size[field] for key, count in tree.items()) for field in root.size}
    kinds = {}
    for key, count in tree.items():
        for kind, number in nodes[key].macro_kinds.items():
            kinds[kind] = kinds.get(kind, 0) + count * number
    in_models = set().union(*(subtree(node.key, nodes) for node in modelled))
    lines = [("design", root.module), ("stage", "synth, blocks linked"), ("cells", total["cells"]),
             ("cell_area_um2", f"{total['area']:.1f}"), ("macros", total["macros"]),
             ("macro_area_um2", f"{total['macro_area']:.1f}"),
             ("macro_kinds", ",".join(f"{n}x{k}" for k, n in sorted(kinds.items())) or "none"),
             ("", ""), ("# part key instances cells area_um2 macros macro_area_um2 synth_s", None)]
    for key, count in sorted(tree.items(), key=lambda item: -item[1] * nodes[item[0]].size["cells"]):
        node, part = nodes[key], "glue" if key == root.key else "model" if key in in_models else "block"
        lines.append((part, f"{key} {count} {node.size['cells']} {node.size['area']:.1f} {node.size['macros']} "
                            f"{node.size['macro_area']:.1f} {node.seconds}"))
    lines += [("", ""), ("# modelled blocks: worst path inside (slack_ps start end)", None)]
    lines += [("internal", node.internal) for node in modelled]
    internal_ok = all(slack >= 0 for slack, _ in model_results)
    with open(folder / "synth_summary.txt", "w") as out:
        for key, value in lines:
            out.write(key + "\n" if value is None else f"{key:<22} {value}\n" if key else "\n")
        out.write("\n" + timing.read_text())
        out.write(f"{'sta_seconds':<22} {seconds:.0f}\n{'sta_peak_mb':<22} {megabytes}\n")
        out.write(f"{'timing_ok':<22} {'yes' if link_ok[1] == 'yes' and internal_ok else 'no'}\n")
    log(f"{root.module}: linked and timed in {seconds:.0f} s, {megabytes} MB")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Synthesize the tops block by block and time them linked")
    parser.add_argument("tops", nargs="*", default=list(TOPS), help="tops, or other modules that hold blocks")
    parser.add_argument("--plan", action="store_true", help="list the blocks and stop")
    args = parser.parse_args()

    try:
        if not (FLOW_HOME / "Makefile").is_file():
            raise FlowError("FLOW_HOME does not hold the OpenROAD flow")
        for tool in ("yosys", "sta", "make"):
            if not shutil.which(tool):
                raise FlowError(f"{tool} is not on PATH")
        if not os.environ.get("SYN_WORK") or str(WORK).startswith(str(ROOT) + os.sep):
            raise FlowError("SYN_WORK must name a build folder outside the repository")

        # blocks.txt: a module per line, marked model where it is timed as one
        blocks, models = [], set()
        for line in (ROOT / "syn/blocks.txt").read_text().splitlines():
            words = line.split("#")[0].split()
            if words and (not (RTL / f"{words[0]}.sv").is_file() or words[1:] not in ([], ["model"])):
                raise FlowError(f"blocks.txt: cannot read '{line}'")
            blocks += words[:1]
            models |= set(words[:1]) if words[1:] else set()
        if os.environ.get("SPB_STA_NETLISTS_ONLY") == "1":
            models = set()
        for top in args.tops:
            if not (RTL / f"{top}.sv").is_file():
                raise FlowError(f"no module file rtl/{top}.sv")

        settings = flow_settings()
        macro_areas = {Path(library).stem: float(re.search(r"\barea\s*:\s*([\d.]+)", Path(library).read_text())[1])
                       for library in settings["ADDITIONAL_LIBS"]}
        nodes = plan(args.tops, blocks, settings)
        log(f"{len(nodes)} netlists to build for {', '.join(args.tops)}")
        if args.plan:
            for node in nodes.values():
                children = ", ".join(f"{n}x{key}" for key, n in node.children.items())
                print(f"{node.key}: {len(node.files)} files; {children or 'no blocks'}")
            return 0

        # Largest first, from the size of its sources
        order = sorted(nodes.values(), key=lambda node: -sum(path.stat().st_size for path in node.files))
        with concurrent.futures.ThreadPoolExecutor(max_workers=SYN_JOBS) as pool:
            futures = [pool.submit(synthesize, node, nodes, macro_areas) for node in order]
            for future in concurrent.futures.as_completed(futures):
                if future.exception():
                    for other in futures:
                        other.cancel()
                    raise future.exception()
        for top in args.tops:
            link(nodes[Node(top, {}).key], nodes, settings, models)
    except FlowError as error:
        print(f"synth: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
