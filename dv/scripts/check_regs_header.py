#!/usr/bin/env python3
# =============================================================================
# check_regs_header.py : register header against the register tables
# =============================================================================

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SPEC = (ROOT / "doc/interface.rst").read_text()
HEADER = {name: int(value, 0) for name, value in re.findall(
    r"^#define\s+(SPB_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", (ROOT / "sw/spb_regs.h").read_text(), re.M)}


HEADING = r"^\d+(?:\.\d+)*\.? [^\n]*\n[-=]+\n"


def section(number):
    match = re.search(rf"^{re.escape(number)} [^\n]*\n-+\n(.*?)(?={HEADING})", SPEC, re.M | re.S)
    return match[1] if match else ""


def field(prefix, bits):
    """Expected defines of one field given as [high:low] or [bit]."""
    high, _, low = bits.partition(":")
    high, low = int(high), int(low or high)
    mask = ((1 << (high - low + 1)) - 1) << low
    return {prefix + "_SHIFT": low, prefix + ("_MASK" if high > low else ""): mask}


expected = {}

# Offsets, named fields and block bases
for number, prefix, offset in (("3.1", "SPB_", "0x0[0-9A-F]{2}"), ("3.2", "SPB_SLOT_", "0x[0-9A-F]{2}"),
                               ("3.3", "SPB_RING_", "0x[0-9A-F]{2}")):
    text = section(number)
    rows = re.findall(rf"^({offset})\s+([A-Z0-9_]+)\s+\S+\s+\S+\s+(.*)$", text, re.M)
    if not rows:
        expected[f"register table of Section {number}"] = None
    for value, name, description in rows:
        expected[prefix + name] = int(value, 16)
        for bits, label in re.findall(r"\[(\d+(?::\d+)?)\] ([A-Z][A-Z_]+)\b", description):
            expected.update(field(f"{prefix}{name}_{label}", bits))
    base = re.search(r"registers at (0x\w+) \+ (0x\w+)\.", text)
    if prefix != "SPB_":
        expected[prefix + "BASE"] = int(base[1], 16) if base else None
        expected[prefix + "STRIDE"] = int(base[2], 16) if base else None

# Slot status fields and interrupt causes
for bits, name in re.findall(r"^(\d+(?::\d+)?)\s+([a-z_]+)\s", section("3.2"), re.M):
    expected.update(field("SPB_SLOT_STATUS_" + name.upper(), bits))
for bit, name in re.findall(r"^(\d)\s+([A-Z_]+)\s", section("3.4"), re.M):
    expected["SPB_IRQ_" + name] = int(bit)

failures = [f"{name}: header {HEADER.get(name)}, specification {value}"
            for name, value in expected.items() if HEADER.get(name) != value or value is None]
for text in failures:
    print(f"FAIL regs_header: {text}")
if not failures:
    print(f"PASS regs_header: {len(expected)} values agree with the register tables")
sys.exit(1 if failures else 0)
