import re
import shutil
import subprocess
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles

ROOT = Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "tnb_regs.h"
SOURCE_DIRS = ("doc", "dv", "rtl", "sw", "syn")
C_FLAGS = ("-std=c11", "-Wall", "-Werror")
CLOCK_PS = 1740
RESET_CYCLES = 4
PREFIX = "TNB_"

# BAR0 sections whose tables carry an offset and a name column
REGISTER_SECTIONS = ("General block", "Containment block", "Message block", "Requester-ID table")

# Range counts for registers written as NAME0 to NAMEk
RANGE_COUNTS = {
    "ERR_HDR": "ERR_HDRS",
    "CONT_HDR": "CONT_HDRS",
    "SPAD": "SPADS",
    "PEER_SPAD": "SPADS",
    "RID_ENTRY": "RID_ENTRIES",
}

# Fields by the register (or table part) and the start of their description
FIELDS = {
    ("WINDOWS", "segment shift of window 0"): "WINDOWS_SHIFT0",
    ("WINDOWS", "segment shift of window 1"): "WINDOWS_SHIFT1",
    ("SIDE", "is 0 on side A"): "SIDE_B",
    ("ERR_CAUSE", "valid"): "ERR_CAUSE_VALID",
    ("ERR_CAUSE", "cause"): "ERR_CAUSE_CODE",
    ("CONT_STATUS", "contained"): "CONT_STATUS_CONTAINED",
    ("CONT_STATUS", "flush finished"): "CONT_STATUS_FLUSHED",
    ("CONT_STATUS", "side A armed"): "CONT_STATUS_A_ARMED",
    ("CONT_STATUS", "side B armed"): "CONT_STATUS_B_ARMED",
    ("CONT_STATUS", "side A in reset"): "CONT_STATUS_A_RESET",
    ("CONT_STATUS", "side B in reset"): "CONT_STATUS_B_RESET",
    ("CONT_CTRL", "ARM"): "CONT_CTRL_ARM",
    ("CONT_CTRL", "ALL_ONES"): "CONT_CTRL_ALL_ONES",
    ("CONT_CAUSE", "valid"): "CONT_CAUSE_VALID",
    ("CONT_CAUSE", "CONT_HDR holds a header"): "CONT_CAUSE_HDR",
    ("CONT_CAUSE", "failed side"): "CONT_CAUSE_SIDE",
    ("CONT_CAUSE", "event code"): "CONT_CAUSE_CODE",
    ("CPL_TIMEOUT", "completion timeout"): "CPL_TIMEOUT_US",
    ("STALL_TIMEOUT", "time in microseconds"): "STALL_TIMEOUT_US",
    ("EVENT_VECTOR", "MSI-X vector"): "EVENT_VECTOR",
    ("RID_ENTRY", "VALID"): "RID_ENTRY_VALID",
    ("RID_ENTRY", "Requester ID"): "RID_ENTRY_ID",
    ("RID_CTRL", "ENABLE"): "RID_CTRL_ENABLE",
    ("SEG_LOW", "VALID"): "SEG_LOW_VALID",
    ("SEG_LOW", "base address bits 31:20"): "SEG_LOW_BASE",
    ("MSIX_CTRL", "Mask"): "MSIX_CTRL_MASK",
}

# Bits that read as zero carry no field macro
RESERVED_FIELD = "read 0"

# Segment entry DWs and MSI-X entry DWs by their name in the specification
SEGMENT_DWS = {"0": "SEG_LOW", "1": "SEG_HIGH"}
MSIX_DWS = {
    "Message Address low": "MSIX_ADDR_LO",
    "Message Address high": "MSIX_ADDR_HI",
    "Message Data": "MSIX_DATA",
    "Vector Control": "MSIX_CTRL",
}

# Code tables by the start of each description. A code that is reserved has no macro.
CAUSES = {
    "malformed TLP": "CAUSE_MALFORMED",
    "unsupported type": "CAUSE_UNSUPPORTED",
    "no BAR hit": "CAUSE_NO_BAR",
    "Memory Space Enable clear": "CAUSE_MEM_DISABLED",
    "requester-ID table miss": "CAUSE_RID_MISS",
    "invalid segment": "CAUSE_INVALID_SEG",
    "BAR0 access longer than 2 DW": "CAUSE_BAR0_LENGTH",
    "poisoned request": "CAUSE_POISONED",
    "unexpected completion": "CAUSE_UNEXPECTED_CPL",
    "Bus Master Enable of the far side clear": "CAUSE_MASTER_OFF",
    "configuration request to a function other than 0": "CAUSE_BAD_FUNCTION",
    "reserved": None,
}
EVENTS = {
    "i_link_up of side X falls": "EVENT_LINK_DOWN",
    "i_hot_reset of side X rises": "EVENT_HOT_RESET",
    "i_flr of side X rises": "EVENT_FLR",
    "Initiate Function Level Reset written": "EVENT_INIT_FLR",
    "egress stall": "EVENT_STALL",
}

HEADING_MARKS = set("=-~^")
FIELD_CLAUSE = re.compile(r"(?:^|[,.]\s+)bits? (\d+)(?::(\d+))? ([^,(]+)")
NAME_RANGE = re.compile(r"^(\w+?)(\d+) to (\w+?)(\d+)$")
OFFSET_RANGE = re.compile(r"^(0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)$")
OFFSET_STEP = re.compile(r"^(0x[0-9A-Fa-f]+) \+ (\d+)n$")
OFFSET_ONE = re.compile(r"^(0x[0-9A-Fa-f]+)$")


# SPECIFICATION PARSING
class Spec:
    def __init__(self, text):
        self.text = text
        self.lines = text.splitlines()
        self.tables = self._tables()

    def _heading(self, index):
        line = self.lines[index]
        if index + 1 >= len(self.lines) or not line.strip():
            return None
        mark = self.lines[index + 1].rstrip()
        if len(mark) >= len(line.rstrip()) and len(set(mark)) == 1 and mark[0] in HEADING_MARKS:
            return line.strip()
        return None

    def _tables(self):
        tables = []
        section = None
        index = 0
        while index < len(self.lines):
            heading = self._heading(index)
            if heading:
                section = heading
            line = self.lines[index]
            if line.startswith(".. list-table::"):
                title = line[len(".. list-table::"):].strip()
                rows, index = self._rows(index + 1)
                tables.append({"section": section, "title": title, "header": rows[0], "rows": rows[1:]})
                continue
            index += 1
        return tables

    def _rows(self, index):
        rows = []
        cell = None
        while index < len(self.lines):
            line = self.lines[index]
            stripped = line.strip()
            if stripped and not line.startswith(" "):
                break
            if stripped.startswith("* - "):
                rows.append([stripped[4:]])
                cell = rows[-1]
            elif stripped.startswith("- ") and rows:
                rows[-1].append(stripped[2:])
            elif stripped.startswith(":") and not rows:
                pass
            elif stripped and rows:
                rows[-1][-1] += " " + stripped
            index += 1
        if cell is None:
            raise ValueError(f"list-table ending at line {index} has no rows")
        return [[plain(text) for text in row] for row in rows], index

    def section_tables(self, section):
        return [table for table in self.tables if table["section"] == section]

    def find(self, pattern, what):
        match = re.search(pattern, self.text)
        if not match:
            raise ValueError(f"the specification no longer states {what} ({pattern})")
        return match


def plain(text):
    return re.sub(r"\s+", " ", text.replace("``", "").replace("*", "")).strip()


def number(text):
    return int(text.replace(",", ""), 0)


def field_clauses(content):
    """(low bit, high bit, label) of every "bit n label" or "bits h:l label" clause."""
    clauses = []
    for match in FIELD_CLAUSE.finditer(content):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        clauses.append((low, high, match.group(3).strip()))
    return clauses


def field_mask(low, high):
    return ((1 << (high - low + 1)) - 1) << low


# CHECK COLLECTION
class Checks:
    def __init__(self, macros):
        self.object_macros = {name for name, params in macros.items() if params is None}
        self.function_macros = {name for name, params in macros.items() if params is not None}
        self.asserts = []
        self.problems = []
        self.used = set()

    def value(self, name, expected, label):
        macro = PREFIX + name
        if macro not in self.object_macros:
            self.problems.append(f"{label}: no macro {macro}")
            return
        self.used.add(macro)
        self.asserts.append((f"{macro} == {expected:#x}u", f"{label} is {expected:#x}"))

    def indexed(self, name, args, expected, label):
        macro = PREFIX + name
        if macro not in self.function_macros:
            self.problems.append(f"{label}: no macro {macro}(...)")
            return
        self.used.add(macro)
        arguments = ", ".join(f"{arg}u" for arg in args)
        self.asserts.append((f"{macro}({arguments}) == {expected:#x}u", f"{label} is {expected:#x}"))

    def field(self, name, low, high, label):
        self.value(name + "_SHIFT", low, label + " shift")
        self.value(name + "_MASK", field_mask(low, high), label + " mask")

    def fields(self, owner, content):
        for low, high, label in field_clauses(content):
            if label.startswith(RESERVED_FIELD):
                continue
            names = [macro for (register, start), macro in FIELDS.items()
                     if register == owner and label.startswith(start)]
            if len(names) != 1:
                self.problems.append(f"{owner} field '{label}' (bits {high}:{low}) matches {len(names)} macros")
                continue
            self.field(names[0], low, high, f"{owner} field '{label}'")

    def program(self):
        lines = [f'#include "{HEADER}"', ""]
        for condition, message in self.asserts:
            lines.append(f'_Static_assert({condition}, "{message}");')
        return "\n".join(lines) + "\n"


def register_rows(spec, checks):
    """Every named register of the BAR0 block tables, one assert per register."""
    count = 0
    for section in REGISTER_SECTIONS:
        tables = [table for table in spec.section_tables(section)
                  if table["header"][:2] == ["offset", "name"]]
        if len(tables) != 1:
            checks.problems.append(f"section {section}: {len(tables)} register tables, expected 1")
            continue
        for row in tables[0]["rows"]:
            offset, name, _access, content = row
            names = NAME_RANGE.match(name)
            if names:
                base, first, _, last = names.groups()
                indices = range(int(first), int(last) + 1)
                span = OFFSET_RANGE.match(offset)
                step = OFFSET_STEP.match(offset)
                if span:
                    start, end = (int(value, 16) for value in span.groups())
                    stride = (end - start) // (len(indices) - 1)
                    if start + stride * (len(indices) - 1) != end:
                        checks.problems.append(f"{name}: offsets {offset} do not divide evenly")
                        continue
                elif step:
                    start, stride = int(step.group(1), 16), int(step.group(2))
                else:
                    checks.problems.append(f"{name}: offset '{offset}' not understood")
                    continue
                for index in indices:
                    checks.indexed(base, (index,), start + stride * (index - indices[0]), f"{base}{index}")
                    count += 1
                checks.value(RANGE_COUNTS[base], len(indices), f"{base} count")
                checks.fields(base, content)
            else:
                single = OFFSET_ONE.match(offset)
                if not single or not re.fullmatch(r"\w+", name):
                    checks.problems.append(f"row '{offset}' '{name}' not understood")
                    continue
                checks.value(name, int(single.group(1), 16), name)
                checks.fields(name, content)
                count += 1
    return count


def code_table(spec, checks, title_check, names, label):
    tables = [table for table in spec.tables if title_check(table)]
    if len(tables) != 1:
        checks.problems.append(f"{label}: {len(tables)} tables found, expected 1")
        return
    for row in tables[0]["rows"]:
        code, description = int(row[0]), row[1]
        matches = [name for start, name in names.items() if description.startswith(start)]
        if len(matches) != 1:
            checks.problems.append(f"{label} {code} '{description}' matches {len(matches)} entries")
        elif matches[0] is not None:
            checks.value(matches[0], code, f"{label} {code}")


def block_checks(spec, checks):
    """Blocks that the specification describes in prose: BAR0 size, segment tables, MSI-X and PBA."""
    size = spec.find(r"BAR0 is (\d+) KB\.", "the BAR0 size")
    checks.value("BAR0_SIZE", int(size.group(1)) * 1024, "BAR0 size")

    ident = [table for table in spec.section_tables("General block") if table["header"][:2] == ["offset", "name"]]
    ident_rows = [row for table in ident for row in table["rows"] if row[1] == "ID"]
    if len(ident_rows) == 1:
        checks.value("ID_VALUE", int(ident_rows[0][3], 16), "ID value")
    else:
        checks.problems.append("the ID register row was not found")

    timeout = [row for table in spec.section_tables("Containment block") for row in table["rows"]
               if row[1] == "CPL_TIMEOUT"]
    limits = re.search(r"microseconds for this side's reads, ([\d,]+) to ([\d,]+)", timeout[0][3]) if timeout else None
    if limits:
        checks.value("CPL_TIMEOUT_MIN", number(limits.group(1)), "CPL_TIMEOUT minimum")
        checks.value("CPL_TIMEOUT_MAX", number(limits.group(2)), "CPL_TIMEOUT maximum")
    else:
        checks.problems.append("the CPL_TIMEOUT range was not found")

    # Segment tables
    bases = spec.find(r"Window 0's table starts at (0x[0-9A-F]+) and window 1's at (0x[0-9A-F]+)\.",
                      "the segment table bases")
    stride = int(spec.find(r"Entry \*n\* is at ``table \+ (\d+)n``", "the segment entry stride").group(1))
    segments = int(spec.find(r"BARs of (\d+) segments", "the segment count").group(1))
    checks.value("SEG_ENTRIES", segments, "segment count")
    for window, base in enumerate(int(value, 16) for value in bases.groups()):
        checks.indexed("SEG_TABLE", (window,), base, f"segment table {window}")
        for index in (0, 1, segments - 1):
            checks.indexed("SEG_ENTRY", (window, index), base + stride * index, f"segment {window} entry {index}")
    segment_tables = [table for table in spec.section_tables("Segment tables") if table["header"][0] == "DW"]
    if len(segment_tables) != 1:
        checks.problems.append(f"segment tables: {len(segment_tables)} entry layouts found, expected 1")
    else:
        for dw, _access, content in segment_tables[0]["rows"]:
            if dw not in SEGMENT_DWS:
                checks.problems.append(f"segment entry DW {dw} has no name")
                continue
            checks.value(SEGMENT_DWS[dw], 4 * int(dw), f"segment entry DW {dw}")
            checks.fields(SEGMENT_DWS[dw], content)

    # MSI-X table and PBA
    table = spec.find(r"The table at (0x[0-9A-F]+) has (\d+) entries of (\d+) bytes: (.*?)\. ",
                      "the MSI-X table layout")
    table_base, entries, entry_size = int(table.group(1), 16), int(table.group(2)), int(table.group(3))
    checks.value("MSIX_TABLE", table_base, "MSI-X table")
    checks.value("MSIX_ENTRIES", entries, "MSI-X entry count")
    checks.value("MSIX_ENTRY_SIZE", entry_size, "MSI-X entry size")
    for index in range(entries):
        checks.indexed("MSIX_ENTRY", (index,), table_base + entry_size * index, f"MSI-X entry {index}")
    parts = re.findall(r"([A-Z][A-Za-z ]+?) \(DW (\d)(?:, ([^)]*))?\)", plain(table.group(4)))
    if len(parts) != entry_size // 4:
        checks.problems.append(f"MSI-X entry: {len(parts)} DWs described, expected {entry_size // 4}")
    for name, dw, detail in parts:
        name = name.removeprefix("and ").strip()
        if name not in MSIX_DWS:
            checks.problems.append(f"MSI-X entry DW '{name}' has no name")
            continue
        checks.value(MSIX_DWS[name], 4 * int(dw), f"MSI-X {name}")
        checks.fields(MSIX_DWS[name], detail or "")
    pba = spec.find(r"The PBA at (0x[0-9A-F]+) is one read-only DW", "the PBA offset")
    checks.value("PBA", int(pba.group(1), 16), "PBA")


# TOOLS
def compiler():
    for name in ("cc", "gcc"):
        path = shutil.which(name)
        if path:
            return path
    return None


def header_macros(cc, work):
    """Macros of the header as the preprocessor sees them, name to parameter list or None."""
    result = subprocess.run([cc, *C_FLAGS, "-dM", "-E", str(HEADER)], capture_output=True, text=True,
                            check=False)
    assert result.returncode == 0, f"preprocessing {HEADER} failed:\n{result.stderr}"
    (work / "macros.txt").write_text(result.stdout)
    macros = {}
    for line in result.stdout.splitlines():
        match = re.match(r"#define (" + PREFIX + r"\w+)(\(([^)]*)\))?", line)
        if match:
            macros[match.group(1)] = match.group(3) if match.group(2) else None
    return macros


def work_dir():
    work = Path.cwd().resolve() / "regs_header"
    for folder in SOURCE_DIRS:
        assert not work.is_relative_to(ROOT / folder), f"{work} is inside the sources"
    assert work.parent != ROOT, f"{work} is not under a build folder"
    work.mkdir(parents=True, exist_ok=True)
    return work


@cocotb.test()
async def test_regs_header_matches_spec(dut):
    """Every BAR0 register, code and field of the specification against sw/tnb_regs.h, by the C compiler."""
    # The bridge is only held in reset, so that its assertions stay quiet
    dut.i_rst_n.setimmediatevalue(0)
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, units="ps").start())
    await ClockCycles(dut.i_clk, RESET_CYCLES)

    cc = compiler()
    assert cc, "no C compiler (cc or gcc) on PATH"
    assert HEADER.is_file(), f"{HEADER} is missing"
    work = work_dir()

    macros = header_macros(cc, work)
    assert macros, f"{HEADER} defines no {PREFIX} macro"
    spec = Spec(SPEC.read_text(encoding="utf-8"))
    checks = Checks(macros)

    registers = register_rows(spec, checks)
    code_table(spec, checks, lambda table: table["title"] == "Error cause codes", CAUSES, "cause")
    code_table(spec, checks, lambda table: table["section"] == "Events", EVENTS, "event")
    block_checks(spec, checks)

    cocotb.log.info(f"{registers} registers, {len(checks.asserts)} asserts, {len(macros)} header macros")
    guard = {PREFIX + "REGS_H"}
    unchecked = sorted(set(macros) - checks.used - guard)
    for macro in unchecked:
        checks.problems.append(f"{macro} is in the header but in no table of the specification")
    assert registers > 0, "no register rows parsed"
    assert not checks.problems, "\n".join(checks.problems)

    source = work / "tnb_regs_check.c"
    source.write_text(checks.program())
    result = subprocess.run([cc, *C_FLAGS, "-c", "-o", str(work / "tnb_regs_check.o"), str(source)],
                            capture_output=True, text=True, check=False)
    (work / "cc.log").write_text(result.stdout + result.stderr)
    assert result.returncode == 0, f"{source} does not compile:\n{result.stderr}"
