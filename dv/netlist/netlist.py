#!/usr/bin/env python3
# =============================================================================
# netlist.py : gate-level simulation of synthesized units
# =============================================================================

import argparse
import concurrent.futures
import hashlib
import os
import random
import re
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
UNITS = ROOT / "dv/netlist/units.txt"
MACROS = ROOT / "dv/netlist/macros/macros.f"
BUILD_DIR = Path(os.environ.get("SPB_BUILD_DIR", "build"))

SEQUENTIAL_CELLS = "asap7sc7p5t_SEQ_RVT_TT_220101.v"
CELL_FILES = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
              "asap7sc7p5t_OA_RVT_TT_201020.v", SEQUENTIAL_CELLS, "asap7sc7p5t_SIMPLE_RVT_TT_201020.v"]

TOPS = ("spb_offload", "spb_inline")
RESET_CYCLES = 4
# rst_async_n is the raw reset of a unit that keeps a copy of the synchronizer
RESETS = ("rst_n", "rst_async_n")
XCHECK_CYCLES = 64
COMPARE_CYCLES = 3000
SIM_TIMEOUT = 1800
# Netlist models compile at -O0, because gcc takes several times longer at -Os
# on flattened cells and a short test does not need the speed.
VERILATOR_OPT = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
MEMORY_GB = float(os.environ.get("SPB_NETLIST_MEMORY_GB", "10"))


class CheckError(Exception):
    pass


def say(text):
    print(text, flush=True)


# -----------------------------------------------------------------------------
# Unit list
# -----------------------------------------------------------------------------
def read_units():
    """Unit name to its control outputs and held inputs (name, name[bit] or name[msb])."""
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


# -----------------------------------------------------------------------------
# Tools, synthesis and cell models
# -----------------------------------------------------------------------------
def need_tools(names):
    for name in names:
        if shutil.which(name) is None:
            raise CheckError(f"{name} is not on PATH")
    if not os.environ.get("FLOW_HOME"):
        raise CheckError("FLOW_HOME is not set, so the ASAP7 cell models are not available")


def synthesize(unit, reuse):
    """Run the project flow on one unit and return its netlist and cell count.

    The flow names its build folder (SYN_WORK or its own default) in its first
    line, and the netlist is looked up there.
    """
    sources = list((ROOT / "rtl").glob("*.sv")) + [ROOT / "syn/config.mk"]
    if reuse and os.environ.get("SYN_WORK"):
        folder = Path(os.environ["SYN_WORK"]).resolve() / unit
        netlist = folder / "results/asap7" / unit / "base/1_2_yosys.v"
        summary = folder / "synth_summary.txt"
        newest = max(path.stat().st_mtime for path in sources)
        if netlist.exists() and summary.exists() and netlist.stat().st_mtime > newest:
            say(f"{unit}: netlist up to date")
            return netlist, cell_count(unit, summary)

    start = time.monotonic()
    say(f"{unit}: synthesizing with syn/flow.sh")
    process = subprocess.run([str(ROOT / "syn/flow.sh"), "synth", unit], cwd=ROOT, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True)
    folder = re.search(rf"^synth {unit}: build folder (\S+), log", process.stdout, re.MULTILINE)
    # Negative slack fails the flow but leaves a usable netlist.
    done = re.search(rf"^synth {unit}: done in", process.stdout, re.MULTILINE)
    tail = " / ".join(process.stdout.strip().splitlines()[-3:])
    if not folder or not done:
        raise CheckError(f"{unit}: synthesis failed: {tail}")
    netlist = Path(folder[1]) / "results/asap7" / unit / "base/1_2_yosys.v"
    summary = Path(folder[1]) / "synth_summary.txt"
    if not netlist.exists() or netlist.stat().st_mtime < time.time() - (time.monotonic() - start) - 5:
        raise CheckError(f"{unit}: the flow left no new netlist at {netlist}")
    say(f"{unit}: synthesized in {time.monotonic() - start:.0f} s")
    return netlist, cell_count(unit, summary)


def cell_count(unit, summary):
    cells = re.search(r"^cells\s+(\d+)", summary.read_text(), re.MULTILINE) if summary.exists() else None
    if not cells:
        raise CheckError(f"{unit}: no cell count in {summary}")
    return int(cells[1])


def cell_models(folder, simulator="icarus"):
    """The platform's ASAP7 cell models, as the simulator reads them.

    Icarus stops at the edge-sensitive ifnone paths of the sequential models,
    so their copy leaves those lines out. Verilator takes the flow's own flop
    models and dv/netlist/asap7_flops.v instead of the sequential file.
    """
    platform = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/verilog/stdcell"
    names = [name for name in CELL_FILES if name != SEQUENTIAL_CELLS]
    names += [SEQUENTIAL_CELLS] if simulator == "icarus" else ["dff.v"]
    files = []
    for name in names:
        if not (platform / name).exists():
            raise CheckError(f"cell model {platform / name} missing")
        files.append(platform / name)
    if simulator != "icarus":
        return files + [ROOT / "dv/netlist/asap7_flops.v"]
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / SEQUENTIAL_CELLS
    write_if_changed(copy, "".join(line for line in files[-1].read_text().splitlines(keepends=True)
                                   if not re.match(r"\s*ifnone\s*\(\s*(posedge|negedge)", line)))
    return files[:-1] + [copy]


def write_if_changed(path, text):
    """Write a generated file only when its text changes, so make can reuse what was built from it."""
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def macro_models():
    files = [ROOT / line.strip() for line in MACROS.read_text().splitlines() if line.strip()]
    for path in files:
        if not path.exists():
            raise CheckError(f"macro model {path} missing")
    return files


# -----------------------------------------------------------------------------
# Ports and testbench
# -----------------------------------------------------------------------------
def top_ports(netlist, unit):
    """Ports of the unit's module in the netlist, in order: (direction, name, width)."""
    text = netlist.read_text()
    body = re.search(rf"^module {unit}\(.*?^endmodule", text, re.MULTILINE | re.DOTALL)
    if not body:
        raise CheckError(f"module {unit} not found in {netlist}")
    ports = []
    for direction, msb, lsb, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;",
                                                body[0], re.MULTILINE):
        width = int(msb) - int(lsb) + 1 if msb else 1
        ports.append((direction, name, width))
    names = [name for _, name, _ in ports]
    for required in ("clk", "rst_n"):
        if required not in names:
            raise CheckError(f"{unit}: no {required} port in the netlist")
    return ports


def control_bits(unit, ports, controls):
    """Expressions of the control outputs that must be known, with their labels,
    and the held inputs as (name, bit or None)."""
    widths = {name: (direction, width) for direction, name, width in ports}
    checks, held = [], []
    for direction, names in zip(("output", "input"), controls):
        for control in names:
            match = re.fullmatch(r"(\w+)(?:\[(\d+|msb)\])?", control)
            if not match or widths.get(match[1], ("",))[0] != direction or match[1] in RESETS:
                raise CheckError(f"{unit}: '{control}' is not a control {direction} of the netlist")
            name, bit = match[1], match[2]
            width = widths[name][1]
            index = None if bit is None else width - 1 if bit == "msb" else int(bit)
            if index is not None and index >= width:
                raise CheckError(f"{unit}: '{control}' is past the width of {name}")
            if direction == "input":
                held.append((name, index))
            else:
                checks.append((control, name if index is None else f"{name}[{index}]"))
    return checks, held


def testbench(unit, ports, checks, held, mode, cycles):
    """One testbench for both modes and both simulators.

    xcheck drives every input from X, except the resets and the held inputs
    (or bits), which stay at zero. compare applies the lines of stimulus.txt,
    one cycle each, and writes every output to outputs.txt. Inputs change on
    the falling edge and outputs are sampled just before it.
    """
    inputs = [(name, width) for direction, name, width in ports if direction == "input" and name != "clk"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    text = ["`timescale 1ns/10ps", "module spb_netlist_tb;", "  reg clk = 1'b0;"]
    whole = {name for name, bit in held if bit is None}
    for name, width in inputs:
        unknown = mode == "xcheck" and name not in RESETS and name not in whole
        text.append(f"  reg [{width - 1}:0] {name} = {width}'{'bx' if unknown else 'd0'};")
    for name, width in outputs:
        text.append(f"  wire [{width - 1}:0] {name};")
    text += ["  integer cycle;", "  integer unknown;", "  integer stimulus;", "  integer response;",
             "  integer fields;", ""]
    connections = ",\n".join(f"    .{name}({name})" for _, name, _ in ports)
    text += [f"  {unit} u_dut (", connections, "  );", "", "  always #5 clk = ~clk;", ""]

    text.append("  task check_controls;")
    text.append("    begin")
    for label, expression in checks:
        text.append(f"      if (^({expression}) === 1'bx) begin")
        text.append(f"        $display(\"XOUT {label} cycle %0d value %b\", cycle, {expression});")
        text.append("        unknown = unknown + 1;")
        text.append("      end")
    text += ["    end", "  endtask", ""]

    text += ["  initial begin", "    unknown = 0;", "    rst_n = 1'b0;"]
    if mode == "xcheck":
        text += [f"    {name}[{bit}] = 1'b0;" for name, bit in held if bit is not None]
        text += [f"    for (cycle = -{RESET_CYCLES}; cycle < {cycles}; cycle = cycle + 1) begin",
                 "      @(negedge clk);",
                 "      if (cycle == 0) rst_n = 1'b1;",
                 *(["      if (cycle == -2) rst_async_n = 1'b1;"] if "rst_async_n" in dict(inputs) else []),
                 "      if (cycle >= -2) check_controls;",
                 "    end"]
        for name, width in outputs:
            text.append(f"    $display(\"OUT {name} %b\", {name});")
        text += ["    $display(\"XCHECK %0d unknown\", unknown);", "    $finish;", "  end"]
    else:
        reads = " ".join(f"%b" for _ in inputs)
        targets = ", ".join(name for name, _ in inputs)
        writes = " ".join(f"%b" for _ in outputs)
        values = ", ".join(name for name, _ in outputs)
        text += ["    stimulus = $fopen(\"stimulus.txt\", \"r\");",
                 "    response = $fopen(\"outputs.txt\", \"w\");",
                 "    cycle = 0;",
                 "    fields = 1;",
                 "    while (fields > 0) begin",
                 "      @(negedge clk);",
                 "      if (cycle > 0) begin",
                 f"        $fdisplay(response, \"{writes}\", {values});",
                 "      end",
                 f"      fields = $fscanf(stimulus, \"{reads}\\n\", {targets});",
                 "      cycle = cycle + 1;",
                 "    end",
                 "    $fclose(response);",
                 "    $display(\"COMPARE %0d cycles\", cycle - 1);",
                 "    $finish;",
                 "  end"]
    text += ["endmodule", ""]
    return "\n".join(text)


def run(command, folder, log, timeout=SIM_TIMEOUT):
    """Run one tool under the address-space cap of MEMORY_GB.

    Returns its output, seconds and peak resident memory in GB (the largest
    of the tool and the processes it waited for).
    """
    limit = int(MEMORY_GB * 2**30)

    def cap():
        resource.setrlimit(resource.RLIMIT_AS, (limit, limit))

    start = time.monotonic()
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=folder, stdout=output, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, preexec_fn=cap,
                                   start_new_session=True)
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() - start > timeout:
                os.killpg(process.pid, 9)
                os.wait4(process.pid, 0)
                raise CheckError(f"{Path(command[0]).name} timed out after {timeout} s (see {log})")
            time.sleep(0.2)
    seconds = time.monotonic() - start
    peak = usage.ru_maxrss / 2**20
    code = os.waitstatus_to_exitcode(status)
    if code != 0:
        text = log.read_text(errors="replace")
        memory = re.search(r"bad_alloc|out of memory|Cannot allocate|memory exhausted", text, re.IGNORECASE)
        reason = f" past the memory cap of {MEMORY_GB:g} GB" if memory else ""
        raise CheckError(f"{Path(command[0]).name} failed with exit code {code}{reason} after {seconds:.0f} s, "
                         f"peak {peak:.1f} GB (see {log})")
    return log.read_text(errors="replace"), seconds, peak


def icarus(unit, folder, netlist, cells, macros):
    """Compile and run the testbench in Icarus; return the output and a figure line."""
    command = ["iverilog", "-g2012", "-o", "netlist.vvp", "-s", "spb_netlist_tb", "tb.v", str(netlist)]
    command += [str(path.resolve()) for path in cells + macros]
    _, compile_seconds, compile_peak = run(command, folder, folder / "iverilog.log")
    text, seconds, peak = run(["vvp", "-n", "netlist.vvp"], folder, folder / "vvp.log")
    figures = (f"Icarus compile {compile_seconds:.1f} s {compile_peak:.2f} GB, "
               f"run {seconds:.1f} s {peak:.2f} GB")
    return text, figures


def verilator_netlist(unit, folder, netlist, cells, macros):
    """Build and run the same testbench on the netlist in Verilator."""
    model = folder / "obj"
    command = ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN",
               "--x-initial", "0", "--x-assign", "0", "--top-module", "spb_netlist_tb",
               "-Mdir", str(model.resolve()), "-j", "2"] + VERILATOR_OPT
    command += [str((folder / "tb.v").resolve()), str(netlist)]
    command += [str(path.resolve()) for path in cell_models(None, "verilator") + macros]
    _, build_seconds, build_peak = run(command, folder, folder / "verilator.log", timeout=3600)
    text, seconds, peak = run([str((model / "Vspb_netlist_tb").resolve())], folder, folder / "sim.log")
    figures = (f"Verilator build {build_seconds:.0f} s {build_peak:.2f} GB, "
               f"run {seconds:.1f} s {peak:.2f} GB")
    return text, figures


# -----------------------------------------------------------------------------
# Netlist files of a top
# -----------------------------------------------------------------------------
def netlist_files(sources):
    """Netlist files from .v files, folders (their .v files) or lists of paths, one a line."""
    files = []
    for source in sources:
        path = Path(source)
        if path.is_dir():
            files += sorted(path.glob("*.v"))
        elif path.suffix == ".v" and path.is_file():
            files.append(path)
        elif path.is_file():
            for line in path.read_text().splitlines():
                if line.strip() and not line.startswith("#"):
                    files += netlist_files([str((path.parent / line.strip()).resolve())])
        else:
            raise CheckError(f"netlist {source} missing")
    if not files:
        raise CheckError(f"no netlist file in {' '.join(sources)}")
    return [file.resolve() for file in files]


def netlist_tree(files):
    """The file that defines each module of the netlists, and each module's child modules."""
    owner, bodies = {}, {}
    for path in files:
        for name, body in re.findall(r"^module\s+(\S+?)\s*\((.*?)^endmodule", path.read_text(errors="replace"),
                                     re.MULTILINE | re.DOTALL):
            owner[name], bodies[name] = path, body
    children = {name: {child for child in re.findall(r"^\s+(\w+)\s+(?:\\\S+|\w+)\s*\(", body, re.MULTILINE)
                       if child in bodies and child != name} for name, body in bodies.items()}
    return owner, children


def hierarchy_cells(files, top):
    """Standard cells under top, counting every instance of a netlist module."""
    bodies = {}
    for path in files:
        for name, body in re.findall(r"^module\s+(\S+?)\s*\((.*?)^endmodule", path.read_text(),
                                     re.MULTILINE | re.DOTALL):
            bodies[name] = body
    counts = {}

    def cells(name):
        if name not in counts:
            body = bodies.get(name, "")
            children = re.findall(r"^\s+(\w+)\s+(?:\\\S+|\w+)\s*\(", body, re.MULTILINE)
            counts[name] = len(re.findall(r"_ASAP7_75t_R\s", body)) + sum(
                cells(child) for child in children if child in bodies and child != name)
        return counts[name]

    return cells(top)


def rtl_parameters(module):
    """Names of the parameters in the header of an RTL module."""
    path = ROOT / "rtl" / f"{module}.sv"
    if not path.exists():
        return set()
    header = re.search(rf"^module\s+{module}\b(.*?)\);", path.read_text(), re.MULTILINE | re.DOTALL)
    return set(re.findall(r"\bparameter\b[^=;]*?(\w+)\s*=", header[1])) if header else set()


def unparameterized(files, folder):
    """Copies of the netlist files without parameters on instances of netlist modules.

    A block netlist is synthesized for the parameters it gets in the top and
    declares none, so the glue's parameter lists on its instances are dropped.
    Every instance of one block must carry the same parameters. Synthesis also
    lists local parameters on the instances of black boxes, and those are
    dropped where the RTL takes the block's place.
    """
    texts = {path: path.read_text(errors="replace") for path in files}
    defined = set()
    for text in texts.values():
        defined.update(re.findall(r"^module\s+(\S+?)\s*\(", text, re.MULTILINE))
    instance = re.compile(r"^(\s+)(\w+)\s+#\(\s*((?:\.\w+\([^()]*\)\s*,?\s*)+)\)", re.MULTILINE)
    settings = {}

    def strip(match):
        if match[2] not in defined:
            names = rtl_parameters(match[2])
            kept = [item for item in re.findall(r"\.(\w+)\(([^()]*)\)", match[3]) if item[0] in names]
            overrides = ", ".join(f".{name}({value})" for name, value in kept)
            return f"{match[1]}{match[2]} #({overrides})" if kept else f"{match[1]}{match[2]}"
        values = " ".join(match[3].split())
        if settings.setdefault(match[2], values) != values:
            raise CheckError(f"instances of {match[2]} carry different parameters, but one netlist serves them")
        return f"{match[1]}{match[2]}"

    folder.mkdir(parents=True, exist_ok=True)
    copies = []
    for index, (path, text) in enumerate(texts.items()):
        # Verilator stops inside lines of some 300,000 characters (the wide
        # concatenations of the glue), so those are broken after each comma.
        text = "\n".join(line.replace(" , ", " ,\n") if len(line) > 10000 else line
                         for line in instance.sub(strip, text).split("\n"))
        unique = [other.name for other in texts].count(path.name) == 1
        copy = folder / (path.name if unique else f"{index:02d}_{path.name}")
        write_if_changed(copy, text)
        copies.append(copy.resolve())
    return copies


# -----------------------------------------------------------------------------
# Start-from-X check
# -----------------------------------------------------------------------------
def xcheck(unit, controls, options, cells, macros, units):
    """Start the unit from X; return the verdict, a summary and the last output values.

    With --netlists, the unit takes its blocks from the given netlists, and
    every block named by --stubs is first checked alone and then entered as a
    stub. A stub drives the control outputs with the values its own check
    ended on and every other output at X, and reports each cycle after reset
    in which one of its held inputs is unknown.
    """
    folder = BUILD_DIR / "netlist" / unit / "xcheck"
    folder.mkdir(parents=True, exist_ok=True)
    stubs, notes = [], []
    if options.netlists:
        files = unparameterized(netlist_files(options.netlists), BUILD_DIR / "netlist" / "xcheck_netlists")
        owner, children = netlist_tree(files)
        if unit not in owner:
            raise CheckError(f"{unit}: no module {unit} in the netlist files")
        kept, stubbed = set(), []

        def walk(name):
            if name != unit and name in options.stubs:
                stubbed.append(name)
                return
            kept.add(name)
            for child in children[name]:
                walk(child)

        walk(unit)
        for name in sorted(set(stubbed)):
            if name not in units:
                raise CheckError(f"{unit}: stub {name} is not in the unit list")
            passed, summary, values = xcheck(name, units[name], options, cells, macros, units)
            say(f"{'PASS' if passed else 'FAIL'} xcheck {summary}")
            if not passed:
                raise CheckError(f"{unit}: stub {name} failed its own check")
            stubs.append(stub_model(name, top_ports(owner[name], name), units[name], values, folder))
        netlist = owner[unit]
        extra = sorted({owner[name] for name in kept} - {netlist})
        count = hierarchy_cells([owner[name] for name in kept], unit)
        if stubbed:
            notes.append(f"stubs for {' '.join(sorted(set(stubbed)))}")
    elif unit in TOPS:
        raise CheckError(f"{unit}: a top is checked from its block netlists (--netlists)")
    else:
        (netlist, count), extra = synthesize(unit, options.reuse), []
    ports = top_ports(netlist, unit)
    checks, held = control_bits(unit, ports, controls)
    (folder / "tb.v").write_text(testbench(unit, ports, checks, held, "xcheck", XCHECK_CYCLES))
    text, figures = icarus(unit, folder, netlist, extra + stubs + cells, macros)
    result = re.search(r"^XCHECK (\d+) unknown", text, re.MULTILINE)
    if not result:
        raise CheckError(f"{unit}: no XCHECK line in {folder / 'vvp.log'}")
    values = dict(re.findall(r"^OUT (\w+) ([01xz]+)$", text, re.MULTILINE))
    data_unknown = sum(value.count("x") + value.count("z") for value in values.values())
    unknown = [line for line in text.splitlines() if line.startswith("XOUT")]
    names = sorted({line.split()[1] for line in unknown})
    busy = sorted({" ".join(line.split()[1:3]) for line in text.splitlines() if line.startswith("STUBIN")})
    summary = (f"{unit}: {count} cells{''.join(', ' + note for note in notes)}, {len(checks)} control outputs, "
               f"{figures}, {data_unknown} other output bits unknown after {XCHECK_CYCLES} idle cycles")
    if unknown or busy:
        return False, f"{summary}; unknown after reset: {' '.join(names) or 'none'}; stub inputs unknown: " \
                      f"{', '.join(busy) or 'none'}", values
    return True, summary, values


def stub_model(module, ports, controls, values, folder):
    """A stand-in for a block that passed its own check, written into folder."""
    outputs = {re.match(r"\w+", name)[0] for name in controls[0]}
    held = {re.match(r"\w+", name)[0] for name in controls[1]}
    lines = [f"module {module} ({', '.join(name for _, name, _ in ports)});"]
    for direction, name, width in ports:
        lines.append(f"  {direction} [{width - 1}:0] {name};")
    for direction, name, width in ports:
        if direction == "output":
            value = f"{width}'b{values[name]}" if name in outputs else f"{{{width}{{1'bx}}}}"
            lines.append(f"  assign {name} = {value};")
    for name in sorted(held):
        lines += [f"  always @(negedge clk) if (rst_n === 1'b1 && ^{name} === 1'bx)",
                  f"    $display(\"STUBIN %m {name} %b\", {name});"]
    lines += ["endmodule", ""]
    path = folder / f"stub_{module}.v"
    write_if_changed(path, "\n".join(lines))
    return path


# -----------------------------------------------------------------------------
# Netlist against RTL
# -----------------------------------------------------------------------------
def rtl_files():
    files = sorted((ROOT / "rtl").glob("*.sv"))
    packages = [path for path in files if path.name.endswith("_pkg.sv")]
    order = ["spb_pkg.sv"]
    packages.sort(key=lambda path: (path.name not in order, path.name))
    return packages + [path for path in files if path not in packages]


def compare(unit, controls, options, cells, macros):
    netlist, count = synthesize(unit, options.reuse)
    folder = BUILD_DIR / "netlist" / unit / ("compare_" + options.simulator)
    rtl_folder = folder / "rtl"
    rtl_folder.mkdir(parents=True, exist_ok=True)
    ports = top_ports(netlist, unit)
    checks, _ = control_bits(unit, ports, controls)
    bench = testbench(unit, ports, checks, [], "compare", 0)
    (folder / "tb.v").write_text(bench)

    # Stimulus: random inputs, a reset at the start and one in mid-run
    generator = random.Random(options.seed)
    inputs = [(name, width) for direction, name, width in ports if direction == "input" and name != "clk"]
    lines = []
    for cycle in range(options.cycles):
        values = []
        for name, width in inputs:
            if name in RESETS:
                low = cycle < RESET_CYCLES or options.cycles // 2 <= cycle < options.cycles // 2 + 2
                values.append("0" if low else "1")
            else:
                values.append(format(generator.getrandbits(width), f"0{width}b"))
        lines.append(" ".join(values))
    (folder / "stimulus.txt").write_text("\n".join(lines) + "\n")
    shutil.copy(folder / "stimulus.txt", rtl_folder / "stimulus.txt")

    # RTL with Verilator, through the same macro mapping as the netlist. Its
    # state starts at zero, because synthesis ties a register that only ever
    # loads a constant (the low bits of an aligned address) to that constant.
    command = ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN",
               "--x-initial", "0", "--x-assign", "0", "-O1", "+define+SPB_SYNTH_MACROS",
               "--top-module", "spb_netlist_tb", "-Mdir", str((rtl_folder / "obj").resolve()), "-j", "2",
               str((folder / "tb.v").resolve())]
    command += [str(path.resolve()) for path in rtl_files() + macros]
    run(command, rtl_folder, rtl_folder / "verilator.log", timeout=3600)
    run([str((rtl_folder / "obj/Vspb_netlist_tb").resolve())], rtl_folder, rtl_folder / "sim.log")
    simulate = verilator_netlist if options.simulator == "verilator" else icarus
    text, figures = simulate(unit, folder, netlist, cells, macros)

    expected = (rtl_folder / "outputs.txt").read_text().splitlines()
    actual = (folder / "outputs.txt").read_text().splitlines()
    if len(expected) != options.cycles or len(actual) != options.cycles:
        raise CheckError(f"{unit}: {len(expected)} RTL and {len(actual)} netlist output lines "
                         f"for {options.cycles} cycles")
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    control_names = {re.match(r"\w+", control)[0] for control in controls[0]}
    mismatches, unknown, compared, toggles, wrong = {}, 0, 0, 0, 0
    previous = None
    for cycle, (rtl_line, gate_line) in enumerate(zip(expected, actual)):
        rtl_values, gate_values = rtl_line.split(), gate_line.split()
        if len(rtl_values) != len(outputs) or len(gate_values) != len(outputs):
            raise CheckError(f"{unit}: cannot parse output line {cycle}")
        if previous is not None and rtl_values != previous:
            toggles += 1
        previous = rtl_values
        for (name, width), rtl_value, gate_value in zip(outputs, rtl_values, gate_values):
            if len(rtl_value) != width or len(gate_value) != width or re.search(r"[^01]", rtl_value):
                raise CheckError(f"{unit}: cannot parse {name} on output line {cycle}")
            for rtl_bit, gate_bit in zip(rtl_value, gate_value):
                if gate_bit in "xz":
                    unknown += 1
                    if name in control_names and cycle >= RESET_CYCLES:
                        mismatches.setdefault(name, f"{name} unknown at cycle {cycle}")
                        wrong += 1
                elif gate_bit != rtl_bit:
                    mismatches.setdefault(name, f"{name} at cycle {cycle}: RTL {rtl_value}, netlist {gate_value}")
                    wrong += 1
                    break
                else:
                    compared += 1
    summary = (f"{unit}: {count} cells, {options.cycles} cycles, {compared} output bits equal, "
               f"{unknown} unknown in the netlist, outputs changed on {toggles} cycles, {figures}")
    if toggles == 0:
        return False, f"{summary}; the outputs never changed"
    if mismatches:
        return False, f"{summary}; {wrong} mismatches, first of each output: {'; '.join(mismatches.values())}"
    return True, summary


# -----------------------------------------------------------------------------
# Top-level test on the netlist
# -----------------------------------------------------------------------------
# The lane blocks are verilated once and shared by their instances (eight, and
# sixteen of spb_gf_perm), as in the RTL top build.
SHARED_BLOCKS = ["spb_fb_unit", "spb_vn_unit", "spb_decision", "spb_gf_perm"]
TOP_BUILD_TIMEOUT = 3 * 3600
TOP_TEST_TIMEOUT = 3600


def block_libraries(top, files, models, folder, options):
    """Verilate every block under the glue on its own into a library of the top.

    Verilator's hierarchical mode first elaborates the whole netlist and runs
    past 10 GB on a full top, so each block is verilated alone (with the
    netlists below it) by --lib-create, the mechanism hierarchical mode uses,
    and the glue instantiates the wrappers. Returns (block, wrapper,
    archive) per block, the seconds and the peak memory in GB.
    """
    owner, tree = netlist_tree(files)

    def subtree(name):
        names = {name}
        for child in tree[name]:
            names |= subtree(child)
        return names

    if top not in owner:
        raise CheckError(f"no module {top} in the netlist files")
    # The smallest block goes first to show the libraries link early, then the
    # largest, so the longest builds overlap
    blocks = sorted(tree[top], key=lambda name: -owner[name].stat().st_size)
    blocks = blocks[-1:] + blocks[:-1]

    def build(block):
        sources = sorted({owner[name] for name in subtree(block)})
        options_text = ["--cc", "--build", "--lib-create", f"{block}_lib", "--top-module", block, "-Wno-fatal",
                        "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN", "--x-initial", "unique", "--x-assign",
                        "unique", "-j", "1"] + VERILATOR_OPT
        # Both tops share a library built from the same netlists and models
        digest = hashlib.sha1(" ".join(options_text).encode())
        for path in sources + [path.resolve() for path in models]:
            digest.update(path.read_bytes())
        obj = (BUILD_DIR / "netlist" / "blocks" / f"{block}-{digest.hexdigest()[:12]}").resolve()
        obj.mkdir(parents=True, exist_ok=True)
        if (obj / f"lib{block}_lib.a").exists() and (obj / f"{block}.sv").exists():
            say(f"top {top}: block {block} reused from {obj.name}")
            return (block, obj / f"{block}.sv", obj / f"lib{block}_lib.a"), 0.0, 0.0
        command = ["verilator", "-Mdir", str(obj)] + options_text
        command += [str(path) for path in sources] + [str(path.resolve()) for path in models]
        _, seconds, peak = run(command, ROOT, folder / f"block_{block}.log", timeout=TOP_BUILD_TIMEOUT)
        say(f"top {top}: block {block} built in {seconds:.0f} s, peak {peak:.1f} GB")
        # The wrapper is named after the library, and the glue names the block
        wrapper = obj / f"{block}_lib.sv"
        if not wrapper.exists():
            raise CheckError(f"block {block}: no library wrapper {wrapper}")
        renamed = obj / f"{block}.sv"
        write_if_changed(renamed, re.sub(rf"^module {block}_lib\b", f"module {block}", wrapper.read_text(),
                                         flags=re.MULTILINE))
        return (block, renamed, obj / f"lib{block}_lib.a"), seconds, peak

    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        results = list(pool.map(build, blocks))
    for (block, wrapper, archive), _, _ in results:
        if not wrapper.exists() or not archive.exists():
            raise CheckError(f"block {block}: no library wrapper {wrapper.name} or archive {archive.name}")
    return [result[0] for result in results], time.monotonic() - start, max(result[2] for result in results)


def top_test(options, macros):
    top = f"spb_{options.build}"
    folder = BUILD_DIR / "netlist" / top
    folder.mkdir(parents=True, exist_ok=True)
    files = unparameterized(netlist_files(options.netlists), folder / "netlists")
    modules = set()
    for path in files:
        modules.update(re.findall(r"^module\s+(\S+?)\s*\(", path.read_text(errors="replace"), re.MULTILINE))
    rtl = []
    if options.rtl:
        # Modules without a netlist come from the top's RTL file list
        listed = [ROOT / line.split("//")[0].strip() for line in (ROOT / f"rtl/{top}.f").read_text().splitlines()
                  if line.split("//")[0].strip()]
        rtl = [path for path in listed if path.stem not in modules]
        modules.update(path.stem for path in rtl)
    elif top not in modules:
        raise CheckError(f"no module {top} in the netlist files")
    shared = [name for name in SHARED_BLOCKS if name in modules]

    # Harness model from the netlist, without checkers or coverage
    model = (folder / "obj").resolve()
    cells = cell_models(None, "verilator")
    harness = sorted((ROOT / "dv/harness").glob("*.cpp")) + sorted((ROOT / "dv/model").glob("*.cpp"))
    flags = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN", "--x-initial", "unique", "--x-assign", "unique",
             "+define+SPB_SYNTH_MACROS"]
    command = ["verilator", "--cc", "--exe", "--top-module", top, "-Mdir", str(model)] + flags
    for include in ("dv/harness", "sw", "dv/model", "dv/tb/common"):
        command += ["-CFLAGS", f"-I{ROOT / include}"]
    command += ["-CFLAGS", f"-DSPB_BUILD_{options.build.upper()}"]
    libraries = []
    if options.rtl:
        hier = folder / "hier.vlt"
        write_if_changed(hier, "`verilator_config\n" + "".join(f'hier_block -module "{name}"\n' for name in shared))
        command += ["--hierarchical", str(hier.resolve())] + [str(path) for path in rtl + files]
    else:
        libraries, library_seconds, library_peak = block_libraries(top, files, cells + macros, folder, options)
        glue = [path for path in files if re.search(rf"^module {top}\(", path.read_text(), re.MULTILINE)]
        command += ["--build", "-j", str(options.jobs)] + VERILATOR_OPT + [str(path) for path in glue]
        command += [str(wrapper) for _, wrapper, _ in libraries]
        for _, _, archive in libraries:
            command += ["-LDFLAGS", str(archive)]
    command += [str(path.resolve()) for path in cells + macros] + [str(path) for path in harness]
    _, verilate_seconds, verilate_peak = run(command, ROOT, folder / "verilator.log", timeout=TOP_BUILD_TIMEOUT)
    if options.rtl:
        makefile = ["make", "-C", str(model), "-f", f"V{top}_hier.mk"]
        _, library_seconds, library_peak = run(makefile + ["-j", "1", "hier_verilation"], ROOT,
                                               folder / "hier_verilation.log", timeout=TOP_BUILD_TIMEOUT)
        _, compile_seconds, compile_peak = run(makefile + ["-j", str(options.jobs), "hier_build"] +
                                               VERILATOR_OPT[1].split(), ROOT, folder / "build.log",
                                               timeout=TOP_BUILD_TIMEOUT)
        verilate_seconds += compile_seconds
        verilate_peak = max(verilate_peak, compile_peak)
    build_seconds = verilate_seconds + library_seconds
    build_peak = max(verilate_peak, library_peak)

    # Test, with the random initial state of the harness
    command = [str(model / f"V{top}"), "--test", options.test, "--seed", str(options.seed),
               "+verilator+rand+reset+2", f"+verilator+seed+{options.seed}"]
    log = folder / f"{options.test}.log"
    try:
        text, seconds, peak = run(command, ROOT, log, timeout=options.timeout)
    except CheckError as error:
        text = log.read_text(errors="replace") if log.exists() else ""
        failures = [line for line in text.splitlines() if line.startswith("FAIL")]
        raise CheckError(f"{error}{': ' + failures[0] if failures else ''}")
    count = hierarchy_cells(files, top)
    partial = f", RTL of {len(rtl)} modules" if rtl else ""
    blocks = f"{len(libraries)} block libraries" if libraries else f"shared blocks {' '.join(shared) or 'none'}"
    summary = (f"{top} {options.test}: {len(files)} netlist files, {count} standard cells{partial}, {blocks}, "
               f"build {build_seconds:.0f} s (blocks {library_seconds:.0f} s, top {verilate_seconds:.0f} s), "
               f"peak {build_peak:.1f} GB, test {seconds:.0f} s, peak {peak:.1f} GB")
    failures = [line for line in text.splitlines() if line.startswith("FAIL")]
    if failures or not any(line.startswith("PASS") for line in text.splitlines()):
        return False, f"{summary}; {failures[0] if failures else 'no PASS line'}"
    return True, summary


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Gate-level simulation of synthesized units and tops.")
    parser.add_argument("mode", choices=["xcheck", "compare", "top"])
    parser.add_argument("units", nargs="*", help="units of the unit list (default: all for xcheck)")
    parser.add_argument("--build", choices=["inline", "offload"], default="inline", help="top of the top mode")
    parser.add_argument("--netlists", nargs="+", default=[],
                        help="netlist files (of the top, or of one unit and its blocks in xcheck), folders "
                             "of them or lists of their paths; xcheck then synthesizes nothing")
    parser.add_argument("--stubs", nargs="+", default=[],
                        help="xcheck with --netlists: blocks checked alone and entered as stubs")
    parser.add_argument("--rtl", action="store_true",
                        help="top mode: take modules absent from the netlists from the RTL (a partial netlist top)")
    parser.add_argument("--test", default="e2e_small64_inline", help="harness test of the top mode")
    parser.add_argument("--timeout", type=int, default=TOP_TEST_TIMEOUT, help="seconds of the top-level test")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("SPB_TOP_JOBS", "2")),
                        help="C++ compile jobs of the top mode")
    parser.add_argument("--reuse", action="store_true", help="keep a netlist in SYN_WORK newer than the RTL")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=COMPARE_CYCLES)
    parser.add_argument("--simulator", choices=["icarus", "verilator"], default="icarus",
                        help="simulator of the netlist in compare (the RTL always runs in Verilator)")
    options = parser.parse_args()
    os.chdir(ROOT)

    if options.mode == "top":
        try:
            need_tools(["verilator", "make"])
            passed, summary = top_test(options, macro_models())
        except CheckError as error:
            passed, summary = False, str(error)
        say(f"{'PASS' if passed else 'FAIL'} top {summary}")
        return 0 if passed else 1

    results = []
    try:
        need_tools(["iverilog", "vvp", "yosys"] + (["verilator"] if options.mode == "compare" else []))
        units = read_units()
        chosen = options.units or ([unit for unit in units if unit not in TOPS] if options.mode == "xcheck" else [])
        if not chosen:
            raise CheckError("compare needs a unit")
        for unit in chosen:
            if unit not in units:
                raise CheckError(f"{unit} is not in the unit list")
        cells = cell_models(BUILD_DIR / "netlist" / "cells")
        macros = macro_models()
    except CheckError as error:
        say(f"FAIL {options.mode}: {error}")
        return 1

    for unit in chosen:
        try:
            if options.mode == "xcheck":
                passed, summary, _ = xcheck(unit, units[unit], options, cells, macros, units)
            else:
                passed, summary = compare(unit, units[unit], options, cells, macros)
        except CheckError as error:
            passed, summary = False, str(error)
        say(f"{'PASS' if passed else 'FAIL'} {options.mode} {summary}")
        results.append(passed)
    say(f"{options.mode}: {results.count(True)} passed, {results.count(False)} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
