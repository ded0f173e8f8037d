#!/usr/bin/env python3
"""Register map check of the specification, the C header and the register decode"""
import re
import sys
from pathlib import Path

repo = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
problems = []


def problem(message):
    problems.append(message)
    print(f"register map: {message}")


def number(text):
    text = text.strip().rstrip("uU").replace("_", "").replace(",", "")
    return int(text, 0)


def sv_number(text):
    """Value of a SystemVerilog literal such as 12'h03c, 6'h00, 32'h4348_0001 or W'(4096)."""
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), {"h": 16, "d": 10, "b": 2}[match.group(1)])
    match = re.fullmatch(r"\w+'\((\d+)\)", text)
    if match:
        return int(match.group(1))
    return int(text, 0)


def field_bits(text):
    """Bit positions of one field, such as [23:16] or [31]."""
    match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", text)
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, high


def mask(low, high):
    return ((1 << (high - low + 1)) - 1) << low


def fields(text):
    """The fields of a table cell: a list of (low, high, words)."""
    result = []
    for match in re.finditer(r"(\[\d+(?::\d+)?\])\s+([^,;\[]*)", text):
        low, high = field_bits(match.group(1))
        words = re.sub(r"[`(].*", "", match.group(2)).strip()
        result.append((low, high, words))
    return result


# Register tables of the specification
def read_tables():
    lines = (repo / "doc/interface.rst").read_text().split("\n")
    tables = {}
    index = 0
    while index < len(lines):
        match = re.match(r"\.\. list-table:: (Global registers|Region registers.*)$", lines[index])
        if not match:
            index += 1
            continue
        title = match.group(1)
        rows = []
        index += 1
        while index < len(lines) and (lines[index].startswith("   ") or lines[index] == ""):
            line = lines[index]
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - "):
                rows[-1].append(line[7:].strip())
            elif line.strip() and not line.strip().startswith(":"):
                problem(f"unparsed table line: {line.strip()}")
            index += 1
        header, body = rows[0], rows[1:]
        if header != ["Offset", "Name", "Access", "Reset", "Fields"]:
            problem(f"table {title} has columns {header}")
        table = {}
        for row in body:
            if len(row) != 5:
                problem(f"table {title} row {row} does not have five cells")
                continue
            offset, name, access, reset, cells = row
            name_match = re.fullmatch(r"``(\w+)``", name)
            if not name_match:
                problem(f"table {title} row name {name} unparsed")
                continue
            table[name_match.group(1)] = {
                "offset": number(offset.lstrip("+")),
                "access": access,
                "reset": None if reset in ("\\-", "-") else number(reset),
                "fields": cells,
            }
        tables[title] = table
    return tables


tables = read_tables()
global_table = tables.get("Global registers", {})
region_titles = [title for title in tables if title.startswith("Region registers")]
if not global_table or len(region_titles) != 1:
    problem("the Global registers and Region registers tables were not both found")
    sys.exit(1)
region_title = region_titles[0]
region_table = tables[region_title]
block = re.search(r"at (0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) \* r", region_title)
doc_region_base = int(block.group(1), 16)
doc_region_stride = int(block.group(2), 16)
print(f"register map: {len(global_table)} global and {len(region_table)} region registers "
      "in the specification")

# Register decode of the RTL
rtl_text = (repo / "rtl/region_ctrl/cha_regs.sv").read_text()
rtl = {}
for match in re.finditer(r"localparam\s+(?:logic|int unsigned)\s*(?:\[[^\]]*\])?\s*(\w+)\s*=\s*([^;]+);",
                         rtl_text):
    rtl[match.group(1)] = match.group(2).strip()
rtl_global = {name[5:]: sv_number(value) for name, value in rtl.items() if name.startswith("ADDR_")}
rtl_region = {name[4:]: sv_number(value) for name, value in rtl.items() if name.startswith("REG_")}

# Package enumerations
package = (repo / "rtl/pkg/cha_pkg.sv").read_text()
error_codes = {name: sv_number(value)
               for name, value in re.findall(r"\b(ERR_\w+)\s*=\s*(4'h[0-9a-fA-F]+)", package)}
region_states = {name: sv_number(value)
                 for name, value in re.findall(r"\bREGION_(\w+)\s*=\s*(2'h[0-3])", package)}
product = package.split("`else", 1)[1].split("`endif", 1)[0]
product_sizes = {name: int(value)
                 for name, value in re.findall(r"localparam int unsigned (\w+) = (\d+);", product)}

# Header defines
header = {}
for line in (repo / "sw/cha_regs.h").read_text().split("\n"):
    match = re.match(r"#define\s+(CHA_\w+)(\([^)]*\))?\s+(.*)$", line)
    if match:
        header[match.group(1)] = (match.group(2), match.group(3).strip())
checked = set()


def header_value(name):
    """Value of a plain numeric define, or of a shifted bit (1u << N)."""
    checked.add(name)
    if name not in header:
        problem(f"sw/cha_regs.h has no {name}")
        return None
    text = header[name][1]
    shift = re.fullmatch(r"\(1u << (\d+)\)", text)
    if shift:
        return 1 << int(shift.group(1))
    try:
        return number(text)
    except ValueError:
        problem(f"sw/cha_regs.h {name} value {text} unparsed")
        return None


def header_region_bit(name):
    """Bit of region 0 of a per-region macro (1u << (N + (uint32_t)(region)))."""
    checked.add(name)
    if name not in header:
        problem(f"sw/cha_regs.h has no {name}")
        return None
    match = re.fullmatch(r"\(1u << \((\d+)u \+ \(uint32_t\)\(region\)\)\)", header[name][1])
    if not match:
        problem(f"sw/cha_regs.h {name} value {header[name][1]} unparsed")
        return None
    return int(match.group(1))


def same(what, *values):
    known = [value for value in values if value is not None]
    if len(set(known)) > 1:
        problem(f"{what} differs: " + ", ".join(str(value) for value in values))


# Offsets, in all three
for name, entry in global_table.items():
    same(f"offset of {name} (spec, header, RTL)", entry["offset"],
         header_value(f"CHA_{name}_OFFSET"), rtl_global.get(name, "missing"))
for name in rtl_global:
    if name not in global_table:
        problem(f"RTL decodes ADDR_{name}, which the specification does not list")
for name, entry in region_table.items():
    same(f"offset of region {name} (spec, header, RTL)", entry["offset"],
         header_value(f"CHA_REGION_{name}"), rtl_region.get(name, "missing"))
for name in rtl_region:
    if name not in region_table:
        problem(f"RTL decodes REG_{name}, which the specification does not list")
same("region block base (spec, header, RTL)", doc_region_base, header_value("CHA_REGION_BASE"),
     sv_number(rtl["REGION_BASE"]))
same("region block stride (spec, header, RTL)", doc_region_stride,
     header_value("CHA_REGION_STRIDE"), 1 << int(rtl["REGION_STRIDE_W"]))
checked.add("CHA_REGION_OFFSET")

# Reset values and sizes
same("ID value (spec, header, RTL)", global_table["ID"]["reset"], header_value("CHA_ID_VALUE"),
     sv_number(rtl["ID_VALUE"]))
same("TIMEOUT reset (spec, header, RTL)", global_table["TIMEOUT"]["reset"],
     header_value("CHA_TIMEOUT_RESET"), sv_number(rtl["TIMEOUT_RESET"]))
same("WALK_LIMIT reset (spec, header, package)", global_table["WALK_LIMIT"]["reset"],
     header_value("CHA_WALK_LIMIT_RESET"), product_sizes["WALK_MAX"])
same("CREDITS reset (spec, header, package)", region_table["CREDITS"]["reset"],
     header_value("CHA_CREDITS_PER_REGION"), product_sizes["REGION_CREDITS"])
same("regions (header, package)", header_value("CHA_NUM_REGIONS"), product_sizes["NUM_REGIONS"])
depth = re.search(r"The error log is a FIFO of (\d+) records",
                  (repo / "doc/interface.rst").read_text())
same("log depth (spec, header, RTL)", int(depth.group(1)) if depth else "missing",
     header_value("CHA_ERRLOG_DEPTH"), int(rtl["LOG_DEPTH"]))

# Single-field registers
for name, macro in (("TIMEOUT", "CHA_TIMEOUT_MASK"), ("WALK_LIMIT", "CHA_WALK_LIMIT_MASK"),
                    ("ERRLOG_ADDR_HI", "CHA_ERRLOG_ADDR_HI_MASK"),
                    ("WIN0_BASE_HI", "CHA_WIN_HI_MASK"), ("WIN0_BASE_LO", "CHA_WIN_LO_MASK"),
                    ("CREDIT_COUNT", "CHA_CREDIT_COUNT_MASK")):
    table = global_table if name in global_table else region_table
    parsed = fields(table[name]["fields"])
    same(f"{name} field mask (spec, header)", mask(parsed[0][0], parsed[0][1]),
         header_value(macro))

# Registers with several fields: specification words to header names
FIELD_MACROS = {
    ("CONFIG", "regions"): "CHA_CONFIG_REGIONS",
    ("CONFIG", "trackers"): "CHA_CONFIG_TRACKERS",
    ("CONFIG", "victim slots"): "CHA_CONFIG_VICTIMS",
    ("ERRLOG_STATUS", "records held"): "CHA_ERRLOG_COUNT",
    ("ERRLOG_STATUS", "records lost because the log was full"): "CHA_ERRLOG_OVERFLOW",
    ("ERRLOG_INFO", "code"): "CHA_ERRLOG_CODE",
    ("ERRLOG_INFO", "port"): "CHA_ERRLOG_PORT",
    ("ERRLOG_INFO", ""): "CHA_ERRLOG_TXN_ID",
    ("ERRLOG_INFO", "valid"): "CHA_ERRLOG_VALID",
    ("STATE", "state"): "CHA_STATE",
    ("STATE", "epoch"): "CHA_EPOCH",
    ("CMD", "quiesce"): "CHA_CMD_QUIESCE",
    ("CMD", "enable"): "CHA_CMD_ENABLE",
    ("WIN_ENABLE", "window 0 enabled"): "CHA_WIN_ENABLE_WIN0",
    ("WIN_ENABLE", "window 1 enabled"): "CHA_WIN_ENABLE_WIN1",
}
for name in ("CONFIG", "ERRLOG_STATUS", "ERRLOG_INFO", "STATE", "CMD", "WIN_ENABLE"):
    table = global_table if name in global_table else region_table
    for low, high, words in fields(table[name]["fields"]):
        macro = FIELD_MACROS.get((name, words))
        if macro is None:
            problem(f"{name} field [{high}:{low}] {words!r} has no header name")
            continue
        if f"{macro}_MASK" in header:
            same(f"{name} {words} mask (spec, header)", mask(low, high),
                 header_value(f"{macro}_MASK"))
            same(f"{name} {words} shift (spec, header)", low, header_value(f"{macro}_SHIFT"))
        else:
            same(f"{name} {words} bit (spec, header)", mask(low, high), header_value(macro))

# Interrupt bits
IRQ_MACROS = {
    "quiesce done per region": ("CHA_IRQ_QUIESCE_DONE", "IRQ_QUIESCE_LSB"),
    "region failed per region": ("CHA_IRQ_REGION_FAILED", "IRQ_FAILED_LSB"),
    "scrub done per region": ("CHA_IRQ_SCRUB_DONE", "IRQ_SCRUB_LSB"),
    "error logged": ("CHA_IRQ_ERROR_LOGGED", "IRQ_ERROR_BIT"),
    "log overflow": ("CHA_IRQ_LOG_OVERFLOW", "IRQ_OVERFLOW_BIT"),
    "memory error": ("CHA_IRQ_MEMORY_ERROR", "IRQ_MEMORY_BIT"),
}
all_bits = 0
for low, high, words in fields(global_table["IRQ_STATUS"]["fields"]):
    all_bits |= mask(low, high)
    if words not in IRQ_MACROS:
        problem(f"IRQ_STATUS field {words!r} has no header name")
        continue
    macro, rtl_name = IRQ_MACROS[words]
    if words.endswith("per region"):
        same(f"IRQ {words} (spec, header, RTL)", low, header_region_bit(macro),
             int(rtl[rtl_name]))
        same(f"IRQ {words} width (spec, regions)", high - low + 1, product_sizes["NUM_REGIONS"])
    else:
        same(f"IRQ {words} (spec, header, RTL)", 1 << low, header_value(macro),
             1 << int(rtl[rtl_name]))
same("IRQ_ALL (spec, header)", all_bits, header_value("CHA_IRQ_ALL"))

# Error codes and region states
for name, value in error_codes.items():
    same(f"error code {name} (package, header)", value, header_value(f"CHA_{name}"))
for name, value in region_states.items():
    same(f"region state {name} (package, header)", value, header_value(f"CHA_STATE_{name}"))
# Port numbers: regions first, then the host
checked.update({"CHA_PORT_HOST", "CHA_PORT_REGION"})
if header.get("CHA_PORT_HOST", (None, ""))[1] != "CHA_NUM_REGIONS":
    problem("CHA_PORT_HOST is not CHA_NUM_REGIONS")
if header.get("CHA_PORT_REGION", (None, ""))[1] != "((uint32_t)(region))":
    problem("CHA_PORT_REGION is not the region number")

# Every header define must have been compared
for name in header:
    if name not in checked and name != "CHA_REGS_H":
        problem(f"sw/cha_regs.h define {name} is not compared with anything")

if problems:
    print(f"register map: FAILED, {len(problems)} differences or unparsed entries")
    sys.exit(1)
print(f"register map: PASSED, {len(checked)} header defines agree with the specification and RTL")
