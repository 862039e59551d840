#!/usr/bin/env python3
# =============================================================================
# check_structure.py : DMA flop budget and response ready drivers
# =============================================================================
"""Elaborates spb_dma with Yosys and checks four structural rules.

Beat buffers are RAMs, so the flops of the whole DMA stay within FLOP_BITS_MAX.
RREADY and BREADY are driven by flip-flops, never by a reset or another port.
The control flops of the channels named in RESET_FLOPS have an asynchronous
reset. No divide or modulo operator works on a signal.
"""
import json
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SOURCES = ["spb_pkg.sv", "spb_rst_sync.sv", "spb_ram_1r1w.sv", "spb_dma_rd_chan.sv", "spb_dma_wr_chan.sv",
           "spb_dma.sv"]
TOP = "spb_dma"

# The channels, their beat stages and the order queues hold about 4,100 flop
# bits; one 16 x 128 buffer more in flops would add 2,048. A memory of at most
# REGISTER_BITS_MAX bits stays in registers, as in the RAM wrappers, so its
# bits count as flops.
FLOP_BITS_MAX = 5000
REGISTER_BITS_MAX = 4096
READY_PORTS = ["axi_rready", "axi_bready"]
# read_slang turns an asynchronous reset into an asynchronous load of a constant
ASYNC_RESET_TYPES = ("$adff", "$adffe", "$aldff", "$aldffe")
DIVIDE_TYPES = ("$div", "$mod", "$divfloor", "$modfloor")
RESET_FLOPS = {
    "g_rd": ["popped_q", "out_count_q", "pos_q", "err_q"],
    "g_wr": ["in_left_q", "tail_q"],
}
FLOP_TYPES = ("$dff", "$adff", "$aldff", "$dffe", "$adffe", "$aldffe", "$sdff", "$sdffe", "$sdffce", "$dffsr",
              "$dffsre")


def fail(message):
    print(f"FAIL dma_structure: {message}")
    sys.exit(1)


def elaborate(folder):
    netlist = folder / "dma.json"
    files = " ".join(str(ROOT / "rtl" / name) for name in SOURCES)
    script = (f"read_slang --top {TOP} {files}; hierarchy -top {TOP}; proc; flatten; opt_clean; "
              f"write_json {netlist}")
    try:
        run = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True, timeout=600,
                             cwd=folder)
    except FileNotFoundError:
        fail("yosys is not on PATH")
    except subprocess.TimeoutExpired:
        fail("yosys did not finish within 600 s")
    if run.returncode != 0 or not netlist.exists():
        fail(f"yosys exited with {run.returncode}: {run.stderr.strip()[-500:]}")
    return json.loads(netlist.read_text())


def main():
    with tempfile.TemporaryDirectory() as temp:
        design = elaborate(Path(temp))
    module = design.get("modules", {}).get(TOP)
    if module is None:
        fail(f"no module {TOP} in the netlist")

    # Flop bits, small memories included
    flop_bits = 0
    drivers = {}
    for name, cell in module["cells"].items():
        kind = cell["type"]
        if kind in FLOP_TYPES:
            width = int(cell["parameters"]["WIDTH"], 2)
            flop_bits += width
        for port, direction in cell.get("port_directions", {}).items():
            if direction == "output":
                for bit in cell["connections"][port]:
                    drivers[bit] = (name, kind)
    ram_bits = 0
    for memory in module.get("memories", {}).values():
        bits = int(memory["width"]) * int(memory["size"])
        if bits > REGISTER_BITS_MAX:
            ram_bits += bits
        else:
            flop_bits += bits
    print(f"{TOP}: {flop_bits} flop bits, at most {FLOP_BITS_MAX} allowed, and {ram_bits} RAM bits")

    # Drivers of the ready ports
    ports = module["ports"]
    inputs = {bit for port in ports.values() if port["direction"] == "input" for bit in port["bits"]}
    problems = []
    for name in READY_PORTS:
        if name not in ports:
            fail(f"port {name} missing")
        for bit in ports[name]["bits"]:
            if bit in inputs or isinstance(bit, str):
                problems.append(f"{name} is driven by an input port or a constant")
            elif bit not in drivers:
                problems.append(f"{name} has no driver")
            elif drivers[bit][1] not in FLOP_TYPES:
                problems.append(f"{name} is driven by a {drivers[bit][1]} cell, not a flop")
            else:
                print(f"{name}: driven by flop {drivers[bit][0]}")

    # Reset of the channels' control flops, in every channel instance
    netnames = module.get("netnames", {})
    for block, names in RESET_FLOPS.items():
        for name in names:
            wires = [wire for wire in netnames if wire.startswith(block + "[") and wire.endswith(".u_chan." + name)]
            if not wires:
                problems.append(f"no flop {block}[*].u_chan.{name} in the netlist")
            for wire in sorted(wires):
                kinds = {drivers.get(bit, ("", "undriven"))[1] for bit in netnames[wire]["bits"]
                         if not isinstance(bit, str)}
                if not kinds or not kinds <= set(ASYNC_RESET_TYPES):
                    problems.append(f"{wire} is driven by {', '.join(sorted(kinds)) or 'constants'}, "
                                    f"not a flop with an asynchronous reset")
            print(f"{block}[*].u_chan.{name}: {len(wires)} instances checked")

    # Divide and modulo operators
    dividers = sorted(name for name, cell in module["cells"].items() if cell["type"] in DIVIDE_TYPES)
    print(f"{len(dividers)} divide or modulo cells")
    if dividers:
        problems.append(f"{len(dividers)} divide or modulo cells on signals ({', '.join(dividers[:3])})")

    if flop_bits > FLOP_BITS_MAX:
        problems.append(f"{flop_bits} flop bits, beat buffers belong in RAM")
    if problems:
        fail("; ".join(problems))
    print("PASS dma_structure")


if __name__ == "__main__":
    main()
