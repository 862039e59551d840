#!/usr/bin/env python3
# =============================================================================
# check_regs_header.py : register header against the Interface Specification
# =============================================================================

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "spb_regs.h"

failures = []
checked = 0


def fail(text):
    failures.append(text)


# -----------------------------------------------------------------------------
# Header
# -----------------------------------------------------------------------------
DEFINE = re.compile(r"^#define\s+(SPB_\w+)\s+(0x[0-9A-Fa-f]+|\d+)(?:u|ull|ul)?\b", re.MULTILINE)


def read_header(text):
    return {name: int(value, 0) for name, value in DEFINE.findall(text)}


# -----------------------------------------------------------------------------
# Simple tables of the specification
# -----------------------------------------------------------------------------
RULE = re.compile(r"^=+( +=+)+\s*$")
HEADING = re.compile(r"^(\d+(?:\.\d+)*)\.? (.+)$")


def columns_of(rule):
    return [(match.start(), match.end()) for match in re.finditer(r"=+", rule)]


def cut(line, spans):
    cells = []
    for index, (start, _) in enumerate(spans):
        end = spans[index + 1][0] if index + 1 < len(spans) else len(line)
        cells.append(line[start:end].strip())
    return cells


def read_tables(text):
    """Every simple table as (section number, header cells, rows)."""
    lines = text.splitlines()
    tables = []
    section = ""
    index = 0
    while index < len(lines):
        heading = HEADING.match(lines[index])
        if heading and index + 1 < len(lines) and re.fullmatch(r"[=-]{3,}", lines[index + 1].strip()):
            section = heading[1]
        if RULE.match(lines[index]) and index + 2 < len(lines) and RULE.match(lines[index + 2]):
            spans = columns_of(lines[index])
            header = cut(lines[index + 1], spans)
            rows = []
            index += 3
            while index < len(lines) and not RULE.match(lines[index]):
                if lines[index].strip():
                    cells = cut(lines[index], spans)
                    if cells[0] or not rows:
                        rows.append(cells)
                    else:
                        rows[-1] = [f"{old} {new}".strip() for old, new in zip(rows[-1], cells)]
                index += 1
            tables.append((section, header, rows))
        index += 1
    return tables


def table(tables, section, first_column, second_column=None):
    found = [rows for number, header, rows in tables
             if number == section and header[0] == first_column and second_column in (None, header[1])]
    if len(found) != 1:
        fail(f"Section {section}: expected one table headed '{first_column}', found {len(found)}")
        return []
    return found[0]


# -----------------------------------------------------------------------------
# Comparisons
# -----------------------------------------------------------------------------
def bits(text):
    """Mask and shift of a bit range such as 17:16 or 4."""
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        return None
    high = int(match[1])
    low = int(match[2]) if match[2] else high
    return ((1 << (high - low + 1)) - 1) << low, low


def expect(header, name, value, where):
    global checked
    checked += 1
    if name not in header:
        fail(f"{where}: {name} missing from the header")
    elif header[name] != value:
        fail(f"{where}: {name} is 0x{header[name]:x}, the specification gives 0x{value:x}")


def field_define(prefix, field, aliases):
    return prefix + aliases.get(field, re.sub(r"\W+", "_", field).strip("_").upper())


def expect_field(header, define, bit_text, where):
    """A field is DEFINE_MASK and DEFINE_SHIFT, or DEFINE as its mask."""
    global checked
    decoded = bits(bit_text)
    if decoded is None:
        fail(f"{where}: bits '{bit_text}' do not parse")
        return
    mask, shift = decoded
    if define + "_MASK" in header:
        expect(header, define + "_MASK", mask, where)
        expect(header, define + "_SHIFT", shift, where)
    elif define in header:
        expect(header, define, mask, where)
        if define + "_SHIFT" in header:
            expect(header, define + "_SHIFT", shift, where)
    else:
        checked += 1
        fail(f"{where}: neither {define} nor {define}_MASK is in the header")


def offsets_in_header(text, first, last, pattern):
    """Offset defines between two banner titles of the header."""
    block = text.split(first, 1)[1].split(last, 1)[0]
    return {name for name, value in re.findall(pattern, block, re.MULTILINE)}


# -----------------------------------------------------------------------------
# Header names of the bit fields in the register descriptions, in order
# -----------------------------------------------------------------------------
# None stands for a bit range of the description that names address bits
# rather than a register field.
REGISTER_FIELDS = {
    ("3.1", "VERSION"):       ["SPB_VERSION_NUMBER", "SPB_VERSION_OFFLOAD"],
    ("3.1", "CTRL"):          ["SPB_CTRL_ENABLE"],
    ("3.1", "STATUS"):        ["SPB_STATUS_IDLE", "SPB_STATUS_IN_FLIGHT"],
    ("3.1", "SHADOW_FREE"):   ["SPB_SLOT_MASK_ALL"],
    ("3.1", "VALIDATE_DONE"): ["SPB_SLOT_MASK_ALL"],
    ("3.1", "ERROR_INFO"):    ["SPB_ERROR_INFO_RING", "SPB_ERROR_INFO_WRITE", "SPB_ERROR_INFO_DESC",
                               "SPB_ERROR_INFO_CPL"],
    ("3.2", "CMD"):           ["SPB_SLOT_CMD"],
    ("3.2", "REFCNT"):        ["SPB_SLOT_REFCNT_ACTIVE", "SPB_SLOT_REFCNT_SHADOW"],
    ("3.2", "FIELD"):         ["SPB_SLOT_FIELD_M", "SPB_SLOT_FIELD_POLY"],
    ("3.2", "SIZE"):          ["SPB_SLOT_SIZE_N", "SPB_SLOT_SIZE_M"],
    ("3.2", "DECODE"):        ["SPB_SLOT_DECODE_NM", "SPB_SLOT_DECODE_BUDGET", "SPB_SLOT_DECODE_OFFSET",
                               "SPB_SLOT_DECODE_ITERS"],
    ("3.2", "PUNCT01"):       ["SPB_SLOT_PUNCT_LO", "SPB_SLOT_PUNCT_HI"],
    ("3.2", "PUNCT23"):       ["SPB_SLOT_PUNCT_LO", "SPB_SLOT_PUNCT_HI"],
    ("3.2", "EDGES"):         ["SPB_SLOT_EDGES_COUNT", "SPB_SLOT_EDGES_ENCODABLE"],
    ("3.2", "EDGE_PTR"):      ["SPB_SLOT_EDGE_PTR"],
    ("3.2", "LAYERS"):        ["SPB_SLOT_LAYERS"],
    ("3.3", "SQ_BASE_LO"):    ["SPB_RING_SQ_BASE_LO"],
    ("3.3", "SQ_BASE_HI"):    ["SPB_RING_BASE_HI", None],
    ("3.3", "SQ_SIZE"):       ["SPB_RING_SIZE"],
    ("3.3", "CQ_BASE_LO"):    ["SPB_RING_CQ_BASE_LO"],
    ("3.3", "CQ_BASE_HI"):    ["SPB_RING_BASE_HI", None],
    ("3.3", "CQ_SIZE"):       ["SPB_RING_SIZE"],
    ("3.3", "CTRL"):          ["SPB_RING_CTRL_ENABLE", "SPB_RING_CTRL_PRIORITY"],
    ("3.3", "STATUS"):        ["SPB_RING_STATUS_DESC_ERROR", "SPB_RING_STATUS_CPL_ERROR", "SPB_RING_STATUS_STOPPED",
                               "SPB_RING_STATUS_HELD"],
}


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def main():
    for path in (SPEC, HEADER):
        if not path.is_file():
            print(f"FAIL regs_header: {path.relative_to(ROOT)} missing")
            return 1
    spec_text = SPEC.read_text()
    header_text = HEADER.read_text()
    header = read_header(header_text)
    tables = read_tables(spec_text)

    # Register blocks and their offsets
    for section, prefix, base_name, stride_name, pattern in (
            ("3.2", "SPB_SLOT_", "SPB_SLOT_BASE", "SPB_SLOT_STRIDE",
             r"Slot s \(0 to 7\) has its registers at (0x\w+) \+ (0x\w+)\.s"),
            ("3.3", "SPB_RING_", "SPB_RING_BASE", "SPB_RING_STRIDE",
             r"Ring r \(0 to 3\) has its registers at (0x\w+) \+ (0x\w+)\.r")):
        match = re.search(pattern, spec_text)
        if not match:
            fail(f"Section {section}: base and stride sentence not found")
        else:
            expect(header, base_name, int(match[1], 16), f"Section {section}")
            expect(header, stride_name, int(match[2], 16), f"Section {section}")

    # Offsets in the header are three hex digits (global) or two (slot, ring)
    blocks = (
        ("3.1", "SPB_", "Global registers", "Interrupt causes",
         r"^#define\s+(SPB_[A-Z_]+)\s+(0x0[0-9A-F]{2})u\s*$"),
        ("3.2", "SPB_SLOT_", "Slot registers", "Edge table entry",
         r"^#define\s+(SPB_SLOT_[A-Z_]+)\s+(0x[0-9A-F]{2})u\s*$"),
        ("3.3", "SPB_RING_", "Ring registers", "Descriptor",
         r"^#define\s+(SPB_RING_[A-Z_]+)\s+(0x[0-9A-F]{2})u\s*$"),
    )
    for section, prefix, first, last, pattern in blocks:
        rows = table(tables, section, "Offset")
        documented = set()
        for row in rows:
            offset, name, description = row[0], row[1], row[-1]
            where = f"Section {section}, {name}"
            if not re.fullmatch(r"0x[0-9A-Fa-f]+", offset):
                fail(f"{where}: offset '{offset}' does not parse")
                continue
            documented.add(prefix + name)
            expect(header, prefix + name, int(offset, 16), where)

            # Bit fields of the description, in order
            ranges = re.findall(r"\[(\d+(?::\d+)?)\]", description)
            names = REGISTER_FIELDS.get((section, name), [])
            if len(ranges) != len(names):
                fail(f"{where}: {len(ranges)} bit fields in the description, the check knows {len(names)}")
                continue
            for bit_text, define in zip(ranges, names):
                if define is not None:
                    expect_field(header, define, bit_text, where)

        in_header = offsets_in_header(header_text, first, last, pattern)
        in_header -= {"SPB_SLOT_BASE", "SPB_SLOT_STRIDE", "SPB_RING_BASE", "SPB_RING_STRIDE"}
        for define in sorted(in_header - documented):
            fail(f"header: {define} is not in the register table of Section {section}")

    # Register field tables
    for section, prefix in (("3.2", "SPB_SLOT_STATUS_"), ("2.2", "SPB_EDGE_")):
        for row in table(tables, section, "Bits"):
            expect_field(header, field_define(prefix, row[1], {}), row[0], f"Section {section}, {row[1]}")

    # Interrupt causes
    for row in table(tables, "3.4", "Bit"):
        expect(header, "SPB_IRQ_" + row[1], int(row[0]), f"Section 3.4, {row[1]}")

    # Descriptor and completion record
    words = {
        "4.1": ("SPB_DESC_", {0: "CTRL", 1: "IN_ADDR_LO", 2: "IN_ADDR_HI", 3: "LENGTH", 4: "OUT_ADDR_LO",
                              5: "OUT_ADDR_HI", 6: "HARQ_ADDR_LO", 7: "HARQ_ADDR_HI"},
                {"op": "OP_ENCODE"}),
        "4.2": ("SPB_CPL_", {0: "RESULT", 1: "JOB", 2: "SEQ", 3: "PHASE"}, {"op": "OP_ENCODE"}),
    }
    for section, (prefix, word_names, field_aliases) in words.items():
        rows = table(tables, section, "Word")
        seen_words = set()
        for row in rows:
            word, bit_text, field = int(row[0]), row[1], row[2]
            if word not in seen_words:
                seen_words.add(word)
                expect(header, f"{prefix}W_{word_names[word]}", word, f"Section {section}, word {word}")
            address = re.fullmatch(r"(\w+)_addr\[(\d+):(\d+)\]", field)
            if address:
                if address[2] == "39":
                    expect_field(header, prefix + "ADDR_HI", bit_text, f"Section {section}, {field}")
                continue
            expect_field(header, field_define(prefix, field, field_aliases), bit_text, f"Section {section}, {field}")

    # Burst header and output packet header
    for section, prefix in (("5.1", "SPB_BURST_"), ("5.2", "SPB_OUT_")):
        for row in table(tables, section, "Bits"):
            if row[1] == "-":
                continue
            expect_field(header, field_define(prefix, row[1], {}), row[0], f"Section {section}, {row[1]}")

    # Statuses, job causes and profile causes
    for second_column, prefix in (("Status", "SPB_ST_"), ("Cause", "SPB_CAUSE_")):
        for row in table(tables, "6", "Code", second_column):
            expect(header, prefix + row[1], int(row[0]), f"Section 6, {row[1]}")
    match = re.search(r"The profile cause codes \(SLOT_STATUS\) are: (.+?)\.\n\n", spec_text, re.DOTALL)
    if not match:
        fail("Section 6: list of profile cause codes not found")
    else:
        for code, name in re.findall(r"(\d+) ([A-Z_]+)", match[1]):
            expect(header, "SPB_PROF_" + name, int(code), f"Section 6, profile cause {name}")
    for row in table(tables, "2.5", "No"):
        expect(header, "SPB_PROF_" + row[1], int(row[0]), f"Section 2.5, rule {row[0]}")

    # Identifier and limits
    match = re.search(r"ID\s+RO\s+(0x[0-9A-Fa-f]+)", spec_text)
    if match:
        expect(header, "SPB_ID_VALUE", int(match[1], 16), "Section 3.1, ID")
    else:
        fail("Section 3.1: ID reset value not found")
    limits = {row[0]: row[2] for row in table(tables, "2.1", "Field")}
    for field, pattern, names in (
            ("n", r"1 to ([\d,]+), N\.m at most ([\d,]+)", ("SPB_N_MAX", "SPB_CODE_BITS_MAX")),
            ("mrows", r"1 to ([\d,]+)", ("SPB_M_MAX",)),
            ("nm", r"(\d+) to (\d+)", ("SPB_NM_MIN", "SPB_NM_MAX")),
            ("iter_limit", r"1 to (\d+)", ("SPB_ITER_LIMIT_MAX",)),
            ("edges", r"1 to ([\d,]+)", ("SPB_E_MAX",))):
        match = re.search(pattern, limits.get(field, ""))
        if not match:
            fail(f"Section 2.1: range of {field} not found")
            continue
        for value, name in zip(match.groups(), names):
            expect(header, name, int(value.replace(",", "")), f"Section 2.1, {field}")

    for text in failures:
        print(f"FAIL regs_header: {text}")
    if failures:
        return 1
    print(f"PASS regs_header: {checked} values of the header agree with the Interface Specification")
    return 0


if __name__ == "__main__":
    sys.exit(main())
