#!/usr/bin/env python3
# =============================================================================
# netlist.py : gate-level simulation of synthesized units and tops
# =============================================================================

import argparse
import concurrent.futures
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
UNITS = ROOT / "dv/netlist/units.txt"
MACROS = ROOT / "dv/netlist/macros/macros.f"
WORK = ROOT / os.environ.get("SPB_BUILD_DIR", "build") / "netlist"

TOPS = ("spb_offload", "spb_inline")
RESETS = ("rst_n", "rst_async_n")
RESET_CYCLES = 4
IDLE_CYCLES = 64
SIM_TIMEOUT = 1800
BUILD_TIMEOUT = 3 * 3600
MEMORY_GB = float(os.environ.get("SPB_NETLIST_MEMORY_GB", "10"))

SEQUENTIAL = "asap7sc7p5t_SEQ_RVT_TT_220101.v"
COMBINATIONAL = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
                 "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SIMPLE_RVT_TT_201020.v"]

# Netlist models compile at -O0, because gcc takes several times longer at -Os
# on flattened cells and a short test does not need the speed.
VERILATOR = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN", "--x-initial", "unique",
             "--x-assign", "unique", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]

MODULE = re.compile(r"^module\s+(\S+?)\s*\((.*?)^endmodule", re.MULTILINE | re.DOTALL)
INSTANCE = re.compile(r"^\s+(\w+)\s+(?:\\\S+|\w+)\s*\(", re.MULTILINE)


class CheckError(Exception):
    pass


def say(text):
    print(text, flush=True)


def write_if_changed(path, text):
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


# -----------------------------------------------------------------------------
# Tools and models
# -----------------------------------------------------------------------------
def run(command, folder, log, timeout=SIM_TIMEOUT):
    """Run one tool under the memory cap; return its output, seconds and peak GB."""
    limit = int(MEMORY_GB * 2**30)
    usage = log.resolve().with_suffix(".time")
    usage.unlink(missing_ok=True)
    with open(log, "w") as output:
        process = subprocess.Popen(["/usr/bin/time", "-f", "%e %M", "-o", str(usage)] + command, cwd=folder,
                                   stdout=output, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True,
                                   preexec_fn=lambda: resource.setrlimit(resource.RLIMIT_AS, (limit, limit)))
        try:
            code = process.wait(timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            raise CheckError(f"{Path(command[0]).name} ran past {timeout} s (see {log})")
    figures = usage.read_text().split()[-2:] if usage.exists() else []
    if code or len(figures) != 2:
        raise CheckError(f"{Path(command[0]).name} failed with exit code {code} under a memory cap of "
                         f"{MEMORY_GB:g} GB (see {log})")
    return log.read_text(errors="replace"), float(figures[0]), int(figures[1]) / 2**20


def cell_models(simulator):
    """The platform's ASAP7 cell models, as the simulator reads them.

    Icarus stops at the edge-sensitive ifnone paths of the sequential models,
    so its copy leaves those lines out. Verilator takes the flop models of
    dv/netlist/asap7_flops.v instead.
    """
    platform = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/verilog/stdcell"
    files = [platform / name for name in COMBINATIONAL + [SEQUENTIAL if simulator == "icarus" else "dff.v"]]
    for path in files:
        if not path.exists():
            raise CheckError(f"cell model {path} missing")
    if simulator == "verilator":
        return files + [ROOT / "dv/netlist/asap7_flops.v"]
    copy = WORK / "cells" / SEQUENTIAL
    copy.parent.mkdir(parents=True, exist_ok=True)
    write_if_changed(copy, "".join(line for line in files[-1].read_text().splitlines(keepends=True)
                                   if not re.match(r"\s*ifnone\s*\(\s*(posedge|negedge)", line)))
    return files[:-1] + [copy.resolve()]


def macro_models():
    files = [ROOT / line.strip() for line in MACROS.read_text().splitlines() if line.strip()]
    for path in files:
        if not path.exists():
            raise CheckError(f"macro model {path} missing")
    return files


def synthesize(unit):
    """Run the project flow on one unit; return its netlist and cell count."""
    say(f"{unit}: synthesizing with syn/flow.sh")
    process = subprocess.run([str(ROOT / "syn/flow.sh"), "synth", unit], cwd=ROOT, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True)
    folder = re.search(rf"^synth {unit}: build folder (\S+), log", process.stdout, re.MULTILINE)
    cells = re.search(r"^cells\s+(\d+)$", process.stdout, re.MULTILINE)
    # Negative slack fails the flow but leaves a usable netlist.
    if not folder or not cells or not re.search(rf"^synth {unit}: done in", process.stdout, re.MULTILINE):
        raise CheckError(f"{unit}: synthesis failed: {' / '.join(process.stdout.strip().splitlines()[-3:])}")
    netlist = Path(folder[1]) / "results/asap7" / unit / "base/1_2_yosys.v"
    if not netlist.exists():
        raise CheckError(f"{unit}: the flow left no netlist at {netlist}")
    return netlist, int(cells[1])


# -----------------------------------------------------------------------------
# Netlist files
# -----------------------------------------------------------------------------
def netlist_files(sources):
    """Netlist files from .v files, folders (their .v files) or lists of paths, one a line."""
    files = []
    for source in sources:
        path = Path(source)
        if path.is_dir():
            files += sorted(path.glob("*.v"))
        elif path.is_file() and path.suffix == ".v":
            files.append(path)
        elif path.is_file():
            files += netlist_files([str(path.parent / line.strip()) for line in path.read_text().splitlines()
                                    if line.strip() and not line.startswith("#")])
        else:
            raise CheckError(f"netlist {source} missing")
    if not files:
        raise CheckError(f"no netlist file in {' '.join(sources)}")
    return [path.resolve() for path in files]


def netlist_tree(files):
    """The file and the child modules of every netlist module."""
    owner, bodies = {}, {}
    for path in files:
        for name, body in MODULE.findall(path.read_text(errors="replace")):
            owner[name], bodies[name] = path, body
    children = {name: [child for child in INSTANCE.findall(body) if child in bodies and child != name]
                for name, body in bodies.items()}
    return owner, children, bodies


def hierarchy_cells(files, top):
    """Standard cells under top, counting every instance of a netlist module."""
    _, children, bodies = netlist_tree(files)

    def cells(name):
        return len(re.findall(r"_ASAP7_75t_R\s", bodies[name])) + sum(cells(child) for child in children[name])

    return cells(top)


def unparameterized(files, folder):
    """Copies of the netlist files without parameter lists on instances.

    A block netlist is synthesized for the parameters it gets in the top and
    declares none, so every instance of one block must carry the same list.
    Verilator stops inside lines of some 300,000 characters (the wide
    concatenations of the glue), so those are broken after each comma.
    """
    instance = re.compile(r"^(\s+)(\w+)\s+#\(\s*((?:\.\w+\([^()]*\)\s*,?\s*)+)\)", re.MULTILINE)
    settings = {}

    def strip(match):
        values = " ".join(match[3].split())
        if settings.setdefault(match[2], values) != values:
            raise CheckError(f"instances of {match[2]} carry different parameters, but one netlist serves them")
        return f"{match[1]}{match[2]}"

    folder.mkdir(parents=True, exist_ok=True)
    names = [path.name for path in files]
    copies = []
    for index, path in enumerate(files):
        text = instance.sub(strip, path.read_text(errors="replace"))
        text = "\n".join(line.replace(" , ", " ,\n") if len(line) > 10000 else line for line in text.split("\n"))
        copy = folder / (path.name if names.count(path.name) == 1 else f"{index:02d}_{path.name}")
        write_if_changed(copy, text)
        copies.append(copy.resolve())
    return copies


# -----------------------------------------------------------------------------
# Start-from-X check
# -----------------------------------------------------------------------------
def read_units():
    units = {}
    for number, raw in enumerate(UNITS.read_text().splitlines(), start=1):
        fields = raw.split("#", 1)[0].split("|")
        tokens = fields[0].split()
        if not tokens:
            continue
        if len(tokens) < 2 or len(fields) > 2:
            raise CheckError(f"{UNITS.name}:{number}: a unit needs control outputs, then held inputs after one |")
        units[tokens[0]] = (tokens[1:], fields[1].split() if len(fields) > 1 else [])
    return units


def top_ports(netlist, unit):
    """Ports of the unit's module in the netlist, as (direction, name, width)."""
    body = re.search(rf"^module {unit}\(.*?^endmodule", netlist.read_text(), re.MULTILINE | re.DOTALL)
    if not body:
        raise CheckError(f"module {unit} not found in {netlist}")
    ports = [(direction, name, int(msb) - int(lsb) + 1 if msb else 1) for direction, msb, lsb, name in
             re.findall(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", body[0], re.MULTILINE)]
    for required in ("clk", "rst_n"):
        if required not in [name for _, name, _ in ports]:
            raise CheckError(f"{unit}: no {required} port in the netlist")
    return ports


def control_bits(unit, ports, controls):
    """Control outputs to check as (label, expression), held inputs as (name, bit or None)."""
    widths = {name: (direction, width) for direction, name, width in ports}
    checks, held = [], []
    for direction, names in zip(("output", "input"), controls):
        for control in names:
            match = re.fullmatch(r"(\w+)(?:\[(\d+|msb)\])?", control)
            if not match or widths.get(match[1], ("",))[0] != direction or match[1] in RESETS:
                raise CheckError(f"{unit}: '{control}' is not a control {direction} of the netlist")
            name, bit, width = match[1], match[2], widths[match[1]][1]
            index = None if bit is None else width - 1 if bit == "msb" else int(bit)
            if index is not None and index >= width:
                raise CheckError(f"{unit}: '{control}' is past the width of {name}")
            if direction == "input":
                held.append((name, index))
            else:
                checks.append((control, name if index is None else f"{name}[{index}]"))
    return checks, held


def testbench(unit, ports, checks, held):
    """Every input but the resets and the held inputs (or bits) is X. Inputs
    change on the falling edge, and outputs are checked just before it."""
    inputs = [(name, width) for direction, name, width in ports if direction == "input" and name != "clk"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    zero = set(RESETS) | {name for name, bit in held if bit is None}
    text = ["`timescale 1ns/10ps", "module spb_netlist_tb;", "  reg clk = 1'b0;"]
    text += [f"  reg [{width - 1}:0] {name} = {width}'{'d0' if name in zero else 'bx'};" for name, width in inputs]
    text += [f"  wire [{width - 1}:0] {name};" for name, width in outputs]
    text += ["  integer cycle;", "  integer unknown = 0;", "", f"  {unit} u_dut ("]
    text += [",\n".join(f"    .{name}({name})" for _, name, _ in ports), "  );", "", "  always #5 clk = ~clk;", ""]
    text += ["  task check_controls;", "    begin"]
    for label, expression in checks:
        text += [f"      if (^({expression}) === 1'bx) begin",
                 f"        $display(\"XOUT {label} cycle %0d value %b\", cycle, {expression});",
                 "        unknown = unknown + 1;", "      end"]
    text += ["    end", "  endtask", "", "  initial begin"]
    text += [f"    {name}[{bit}] = 1'b0;" for name, bit in held if bit is not None]
    text += [f"    for (cycle = -{RESET_CYCLES}; cycle < {IDLE_CYCLES}; cycle = cycle + 1) begin",
             "      @(negedge clk);", "      if (cycle == 0) rst_n = 1'b1;"]
    if "rst_async_n" in dict(inputs):
        text.append("      if (cycle == -2) rst_async_n = 1'b1;")
    text += ["      if (cycle >= -2) check_controls;", "    end"]
    text += [f"    $display(\"OUT {name} %b\", {name});" for name, _ in outputs]
    text += ["    $display(\"XCHECK %0d unknown\", unknown);", "    $finish;", "  end", "endmodule", ""]
    return "\n".join(text)


def stub_model(module, ports, controls, values, folder):
    """A block that passed its own check, driving its control outputs at the
    values the check ended with and every other output at X."""
    outputs = {re.match(r"\w+", name)[0] for name in controls[0]}
    lines = [f"module {module} ({', '.join(name for _, name, _ in ports)});"]
    lines += [f"  {direction} [{width - 1}:0] {name};" for direction, name, width in ports]
    for direction, name, width in ports:
        if direction == "output":
            value = f"{width}'b{values[name]}" if name in outputs else f"{{{width}{{1'bx}}}}"
            lines.append(f"  assign {name} = {value};")
    for name in sorted({re.match(r"\w+", name)[0] for name in controls[1]}):
        lines += [f"  always @(negedge clk) if (rst_n === 1'b1 && ^{name} === 1'bx)",
                  f"    $display(\"STUBIN %m {name} %b\", {name});"]
    path = folder / f"stub_{module}.v"
    write_if_changed(path, "\n".join(lines + ["endmodule", ""]))
    return path


def xcheck(unit, units, options, cells, macros):
    """Start the unit from X; return the verdict, a summary and the last output values."""
    folder = WORK / unit / "xcheck"
    folder.mkdir(parents=True, exist_ok=True)
    extra, note = [], ""
    if options.netlists:
        files = unparameterized(netlist_files(options.netlists), WORK / "xcheck_netlists")
        owner, children, _ = netlist_tree(files)
        if unit not in owner:
            raise CheckError(f"{unit}: no module {unit} in the netlist files")
        kept, stubbed = set(), set()

        def walk(name):
            if name != unit and name in options.stubs:
                stubbed.add(name)
            elif name not in kept:
                kept.add(name)
                for child in children[name]:
                    walk(child)

        walk(unit)
        for name in sorted(stubbed):
            if name not in units:
                raise CheckError(f"{unit}: stub {name} is not in the unit list")
            passed, summary, values = xcheck(name, units, options, cells, macros)
            say(f"{'PASS' if passed else 'FAIL'} xcheck {summary}")
            if not passed:
                raise CheckError(f"{unit}: stub {name} failed its own check")
            extra.append(stub_model(name, top_ports(owner[name], name), units[name], values, folder))
        netlist = owner[unit]
        extra += sorted({owner[name] for name in kept} - {netlist})
        count = hierarchy_cells([owner[name] for name in kept], unit)
        note = f", stubs for {' '.join(sorted(stubbed))}" if stubbed else ""
    elif unit in TOPS:
        raise CheckError(f"{unit}: a top is checked from its block netlists (--netlists)")
    else:
        netlist, count = synthesize(unit)

    ports = top_ports(netlist, unit)
    checks, held = control_bits(unit, ports, units[unit])
    (folder / "tb.v").write_text(testbench(unit, ports, checks, held))
    command = ["iverilog", "-g2012", "-o", "netlist.vvp", "-s", "spb_netlist_tb", "tb.v", str(netlist)]
    _, compile_seconds, compile_peak = run(command + [str(path.resolve()) for path in extra + cells + macros],
                                           folder, folder / "iverilog.log")
    text, seconds, peak = run(["vvp", "-n", "netlist.vvp"], folder, folder / "vvp.log")

    if not re.search(r"^XCHECK (\d+) unknown", text, re.MULTILINE):
        raise CheckError(f"{unit}: no XCHECK line in {folder / 'vvp.log'}")
    values = dict(re.findall(r"^OUT (\w+) ([01xz]+)$", text, re.MULTILINE))
    data_unknown = sum(value.count("x") + value.count("z") for value in values.values())
    unknown = sorted({line.split()[1] for line in text.splitlines() if line.startswith("XOUT")})
    busy = sorted({" ".join(line.split()[1:3]) for line in text.splitlines() if line.startswith("STUBIN")})
    summary = (f"{unit}: {count} cells{note}, {len(checks)} control outputs, Icarus compile {compile_seconds:.1f} s "
               f"{compile_peak:.2f} GB, run {seconds:.1f} s {peak:.2f} GB, {data_unknown} other output bits "
               f"unknown after {IDLE_CYCLES} idle cycles")
    if unknown or busy:
        return False, (f"{summary}; unknown after reset: {' '.join(unknown) or 'none'}; "
                       f"stub inputs unknown: {', '.join(busy) or 'none'}"), values
    return True, summary, values


# -----------------------------------------------------------------------------
# Top-level test
# -----------------------------------------------------------------------------
def block_libraries(top, files, models, options):
    """Verilate every block under the glue alone into a library of the top.

    Verilator's hierarchical mode first elaborates the whole netlist and runs
    past 10 GB on a full top, so each block is verilated alone (with the
    netlists below it) by --lib-create, the mechanism hierarchical mode uses.
    """
    owner, children, _ = netlist_tree(files)
    if top not in owner:
        raise CheckError(f"no module {top} in the netlist files")

    def subtree(name):
        return {name}.union(*map(subtree, children[name]))

    # The smallest block goes first to show early that the libraries link,
    # then the largest, so the longest builds overlap.
    blocks = sorted(set(children[top]), key=lambda name: -owner[name].stat().st_size)
    blocks = blocks[-1:] + blocks[:-1]

    def build(block):
        sources = sorted({owner[name] for name in subtree(block)})
        flags = ["--cc", "--build", "--lib-create", f"{block}_lib", "--top-module", block, "-j", "1"] + VERILATOR
        digest = hashlib.sha1(" ".join(flags).encode())
        for path in sources + models:
            digest.update(path.read_bytes())
        obj = (WORK / "blocks" / f"{block}-{digest.hexdigest()[:12]}").resolve()
        obj.mkdir(parents=True, exist_ok=True)
        wrapper, archive = obj / f"{block}.sv", obj / f"lib{block}_lib.a"
        if wrapper.exists() and archive.exists():
            say(f"top {top}: block {block} reused from {obj.name}")
            return wrapper, archive, 0.0
        command = ["verilator", "-Mdir", str(obj)] + flags + [str(path) for path in sources + models]
        _, seconds, peak = run(command, ROOT, WORK / top / f"block_{block}.log", timeout=BUILD_TIMEOUT)
        say(f"top {top}: block {block} built in {seconds:.0f} s, peak {peak:.1f} GB")
        # The wrapper is named after the library, and the glue names the block
        library = obj / f"{block}_lib.sv"
        if not library.exists() or not archive.exists():
            raise CheckError(f"block {block}: no library wrapper {library.name} or archive {archive.name}")
        write_if_changed(wrapper, re.sub(rf"^module {block}_lib\b", f"module {block}", library.read_text(),
                                         flags=re.MULTILINE))
        return wrapper, archive, seconds

    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        return list(pool.map(build, blocks))


def top_test(options, macros):
    top = f"spb_{options.build}"
    folder = WORK / top
    folder.mkdir(parents=True, exist_ok=True)
    files = unparameterized(netlist_files(options.netlists), folder / "netlists")
    models = [path.resolve() for path in cell_models("verilator") + macros]
    libraries = block_libraries(top, files, models, options)

    # Harness model from the netlist, without checkers or coverage
    glue = [path for path in files if re.search(rf"^module {top}\(", path.read_text(), re.MULTILINE)]
    command = ["verilator", "--cc", "--exe", "--build", "--top-module", top, "-Mdir", str((folder / "obj").resolve()),
               "-j", str(options.jobs), "+define+SPB_SYNTH_MACROS"] + VERILATOR
    for include in ("dv/harness", "sw", "dv/model", "dv/tb/common"):
        command += ["-CFLAGS", f"-I{ROOT / include}"]
    command += ["-CFLAGS", f"-DSPB_BUILD_{options.build.upper()}"] + [str(path) for path in glue]
    for wrapper, archive, _ in libraries:
        command += [str(wrapper), "-LDFLAGS", str(archive)]
    command += [str(path) for path in models]
    command += [str(path) for name in ("dv/harness", "dv/model") for path in sorted((ROOT / name).glob("*.cpp"))]
    _, build_seconds, build_peak = run(command, ROOT, folder / "verilator.log", timeout=BUILD_TIMEOUT)

    # Test, from the random initial state of the harness
    command = [str((folder / "obj" / f"V{top}").resolve()), "--test", options.test, "--seed", str(options.seed),
               "+verilator+rand+reset+2", f"+verilator+seed+{options.seed}"]
    log = folder / f"{options.test}.log"
    try:
        text, seconds, peak = run(command, ROOT, log, timeout=3600)
    except CheckError as error:
        failures = [line for line in log.read_text(errors="replace").splitlines() if line.startswith("FAIL")]
        raise CheckError(f"{error}{': ' + failures[0] if failures else ''}")
    summary = (f"{top} {options.test}: {len(files)} netlist files, {hierarchy_cells(files, top)} standard cells, "
               f"{len(libraries)} block libraries, build "
               f"{build_seconds + sum(item[2] for item in libraries):.0f} s, peak {build_peak:.1f} GB, "
               f"test {seconds:.0f} s, peak {peak:.1f} GB")
    failures = [line for line in text.splitlines() if line.startswith("FAIL")]
    if failures or not any(line.startswith("PASS") for line in text.splitlines()):
        return False, f"{summary}; {failures[0] if failures else 'no PASS line'}"
    return True, summary


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Gate-level simulation of synthesized units and tops.")
    parser.add_argument("mode", choices=["xcheck", "top"])
    parser.add_argument("units", nargs="*", help="units of the unit list (default: all but the tops)")
    parser.add_argument("--netlists", nargs="+", default=[],
                        help="netlist files, folders of them or lists of their paths (no synthesis)")
    parser.add_argument("--stubs", nargs="+", default=[], help="xcheck: blocks checked alone, then stubbed")
    parser.add_argument("--build", choices=["inline", "offload"], default="inline", help="top: the build")
    parser.add_argument("--test", default="e2e_small64_inline", help="top: harness test")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("SPB_TOP_JOBS", "2")), help="top: jobs")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    os.chdir(ROOT)

    try:
        for name in ["verilator", "make"] if options.mode == "top" else ["iverilog", "vvp", "yosys"]:
            if shutil.which(name) is None:
                raise CheckError(f"{name} is not on PATH")
        if not os.environ.get("FLOW_HOME"):
            raise CheckError("FLOW_HOME is not set, so the ASAP7 cell models are not available")
        if options.mode == "top":
            passed, summary = top_test(options, macro_models())
            say(f"{'PASS' if passed else 'FAIL'} top {summary}")
            return 0 if passed else 1
        units = read_units()
        chosen = options.units or [unit for unit in units if unit not in TOPS]
        for unit in chosen:
            if unit not in units:
                raise CheckError(f"{unit} is not in the unit list")
        cells, macros = cell_models("icarus"), macro_models()
    except CheckError as error:
        say(f"FAIL {options.mode} {error}")
        return 1

    results = []
    for unit in chosen:
        try:
            passed, summary, _ = xcheck(unit, units, options, cells, macros)
        except CheckError as error:
            passed, summary = False, str(error)
        say(f"{'PASS' if passed else 'FAIL'} xcheck {summary}")
        results.append(passed)
    say(f"xcheck: {results.count(True)} passed, {results.count(False)} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
