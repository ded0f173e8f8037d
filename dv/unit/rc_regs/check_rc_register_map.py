#!/usr/bin/env python3
"""Region cache register map check of the specification, the C header and the register decode"""
import re
import sys
from pathlib import Path

repo = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
problems = []


def problem(message):
    problems.append(message)
    print(f"rc register map: {message}")


def sv_number(text):
    """Value of a SystemVerilog literal such as 12'h03c, 24'h01_0000 or 7."""
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), {"h": 16, "d": 10, "b": 2}[match.group(1)])
    return int(text, 0)


def mask(low, high):
    return ((1 << (high - low + 1)) - 1) << low


def read(path):
    full = repo / path
    if not full.exists():
        problem(f"{path} is missing")
        print(f"rc register map: FAILED, {len(problems)} differences or unparsed entries")
        sys.exit(1)
    return full.read_text()


# Register tables of the specification: every list-table with the register columns
REGISTER_COLUMNS = ["Offset", "Name", "Access", "Reset", "Fields"]


def read_tables():
    lines = read("doc/region_cache.rst").split("\n")
    rows_by_name = {}
    index = 0
    while index < len(lines):
        if not lines[index].startswith(".. list-table::"):
            index += 1
            continue
        rows = []
        index += 1
        while index < len(lines) and (lines[index].startswith("   ") or lines[index] == ""):
            line = lines[index]
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - ") and rows:
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] += " " + line.strip()
            elif line.strip() and not line.strip().startswith(":"):
                problem(f"unparsed table line: {line.strip()}")
            index += 1
        if not rows or rows[0] != REGISTER_COLUMNS:
            continue
        for row in rows[1:]:
            if len(row) != 5:
                problem(f"register row {row} does not have five cells")
                continue
            offset, name, access, reset, cells = row
            name_match = re.fullmatch(r"``(\w+)``", name)
            offset_match = re.fullmatch(
                r"(0x[0-9A-Fa-f]+)(?:\s*\+\s*(\d+)\s*\*?\s*([a-z]))?", offset)
            if not name_match or not offset_match:
                problem(f"register row {name} at {offset} unparsed")
                continue
            reset_value = None
            if reset not in ("\\-", "-"):
                try:
                    reset_value = int(reset.replace(",", "").replace("_", ""), 0)
                except ValueError:
                    problem(f"register {name} reset {reset} unparsed")
            rows_by_name[name_match.group(1)] = {
                "offset": int(offset_match.group(1), 16),
                "stride": int(offset_match.group(2)) if offset_match.group(2) else None,
                "access": access,
                "reset": reset_value,
                "fields": cells,
            }
    return rows_by_name


def fields(name, text):
    """The fields of a table cell, as (low, high, phrase); a field starts the cell or a clause."""
    result = []
    for match in re.finditer(r"(?:^|[,;:]\s*)\[([^\]]*)\]\s*([^,;]*)", text):
        bits = re.fullmatch(r"(\d+)(?::(\d+))?", match.group(1))
        if not bits:
            problem(f"{name} field [{match.group(1)}] unparsed")
            continue
        high = int(bits.group(1))
        low = int(bits.group(2)) if bits.group(2) else high
        phrase = re.sub(r"\(.*|`|\s*\[[^\]]*\]", "", match.group(2)).strip()
        result.append((low, high, phrase))
    return result


spec = read_tables()
print(f"rc register map: {len(spec)} registers in the specification")
if not spec:
    problem("doc/region_cache.rst has no register table with the columns "
            + ", ".join(REGISTER_COLUMNS))

# Package: offsets, sizes, error codes and counter events
package = read("rtl/rc/cha_rc_pkg.sv")
pkg_offsets = {name: sv_number(value) for name, value in re.findall(
    r"localparam logic \[APB_ADDR_W-1:0\] RC_REG_(\w+) = ([^;]+);", package)}
product = package.split("`else", 1)[1].split("`endif", 1)[0]
sizes = {name: int(value)
         for name, value in re.findall(r"localparam int unsigned (\w+) = (\d+);", package)}
sizes.update({name: int(value)
              for name, value in re.findall(r"localparam int unsigned (\w+) = (\d+);", product)})
timeout_reset = re.search(r"RC_MISS_TIMEOUT_RESET = ([^;]+);", package)
error_codes = {name: sv_number(value)
               for name, value in re.findall(r"\bRC_(ERR_\w+)\s*=\s*(4'h[0-9a-fA-F]+)", package)}
events = re.search(r"typedef struct packed \{([^{}]*)\} cha_rc_events_t;", package)
event_fields = re.findall(r"(\w+);", events.group(1)) if events else []
if len(event_fields) != 8:
    problem(f"cha_rc_events_t fields unparsed: {event_fields}")
    event_fields = []

# Register decode of the RTL
rtl_text = read("rtl/rc/cha_rc_regs.sv")
rtl = {name: value.strip() for name, value in re.findall(
    r"localparam\s+(?:logic|int unsigned)\s*(?:\[[^\]]*\])?\s*(\w+)\s*=\s*([^;]+);", rtl_text)}
rtl_decoded = set(re.findall(r"\bRC_REG_(\w+)\b", rtl_text))

# Header defines, with their parameter if they take one
header = {}
for line in read("sw/cha_rc_regs.h").split("\n"):
    match = re.match(r"#define\s+(CHA_RC_\w+)(?:\((\w+)\))?\s+(.*)$", line)
    if match:
        header[match.group(1)] = (match.group(2), match.group(3).strip())
checked = set()


def header_value(name, argument=0, quiet=False):
    """Value of a header define, expanding the defines it uses; None if missing or unparsed."""
    if name not in header:
        if not quiet:
            problem(f"sw/cha_rc_regs.h has no {name}")
        return None
    checked.add(name)
    parameter, text = header[name]
    text = text.replace("(uint32_t)", "")
    if parameter:
        text = re.sub(rf"\b{parameter}\b", str(argument), text)
    text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", text)

    def expand(match):
        inner = match.group(1)
        call = re.match(r"(\w+)\((\d+)\)", inner)
        value = header_value(call.group(1), int(call.group(2))) if call else header_value(inner)
        return "0" if value is None else str(value)

    text = re.sub(r"\b(CHA_RC_\w+(?:\(\d+\))?)", expand, text)
    if not re.fullmatch(r"[0-9xXa-fA-F\s()+*<>|&~-]+", text):
        problem(f"sw/cha_rc_regs.h {name} value {header[name][1]} unparsed")
        return None
    return eval(text)  # only numbers and operators remain


def same(what, *values):
    known = [value for value in values if value is not None]
    if len(set(known)) > 1:
        problem(f"{what} differs: " + ", ".join(str(value) for value in values))


# Offsets, in the specification, the header, the package and the decode
# A register of each home is a row per home (LINES_VALID0), and each counter is a row named after
# its event, at the counter block's base plus 4 times the event's place in cha_rc_events_t.
COUNTER_NAMES = {"hit": "HITS", "miss": "MISSES", "recall": "RECALLS",
                 "recall_data": "RECALL_DATA", "writebacks": "WRITEBACKS", "evicts": "EVICTS",
                 "error_answers": "ERROR_ANSWERS", "timeouts": "TIMEOUTS"}
PER_HOME = ("LINES_VALID",)
home_count = sizes.get("RC_HOMES", 0)
base_name = {}
for name, entry in spec.items():
    indexed = re.fullmatch(r"(" + "|".join(PER_HOME) + r")(\d+)", name)
    if indexed:
        block, home = indexed.group(1), int(indexed.group(2))
        base_name[name] = block
        same(f"offset of {name} (spec, header, package)", entry["offset"],
             header_value(f"CHA_RC_{block}_OFFSET", home),
             pkg_offsets[block] + 4 * home if block in pkg_offsets else "missing")
        if block not in rtl_decoded:
            problem(f"the register decode has no RC_REG_{block}")
    elif name in COUNTER_NAMES.values():
        base_name[name] = "COUNTER"
        index = header_value(f"CHA_RC_COUNTER_{name}")
        same(f"offset of {name} (spec, header, package)", entry["offset"],
             header_value("CHA_RC_COUNTER_OFFSET", index or 0),
             pkg_offsets["COUNTER"] + 4 * (index or 0) if "COUNTER" in pkg_offsets else "missing")
    else:
        base_name[name] = name
        same(f"offset of {name} (spec, header, package)", entry["offset"],
             header_value(f"CHA_RC_{name}_OFFSET"), pkg_offsets.get(name, "missing"))
        if name not in rtl_decoded:
            problem(f"the register decode has no RC_REG_{name}")
for block in PER_HOME:
    for home in range(home_count):
        if f"{block}{home}" not in spec:
            problem(f"the specification has no {block}{home}")
same("LINES_VALID base (header, package)", header_value("CHA_RC_LINES_VALID_BASE"),
     pkg_offsets.get("LINES_VALID", "missing"))
same("counter base (header, package)", header_value("CHA_RC_COUNTER_BASE"),
     pkg_offsets.get("COUNTER", "missing"))
if "COUNTER" not in rtl_decoded:
    problem("the register decode has no RC_REG_COUNTER")
for name in pkg_offsets:
    if name not in base_name.values():
        problem(f"the package has RC_REG_{name}, which the specification does not list")

# Counters: the order of the event fields, in the header, the decode and the specification
for order, field in enumerate(event_fields):
    counter = COUNTER_NAMES.get(field)
    if counter is None:
        problem(f"event field {field} has no counter name")
        continue
    if counter not in spec:
        problem(f"the specification has no counter {counter}")
    same(f"counter {counter} index (events, header, RTL)", order,
         header_value(f"CHA_RC_COUNTER_{counter}"), int(rtl.get(f"COUNTER_{counter}", -1)))
same("counters (header, package)", header_value("CHA_RC_COUNTERS"), sizes.get("RC_COUNTERS"))

# Sizes and reset values
same("homes (header, package)", header_value("CHA_RC_HOMES"), sizes.get("RC_HOMES"))
same("tags (header, package)", header_value("CHA_RC_TAGS"), sizes.get("RC_TAGS"))
same("log depth (header, package)", header_value("CHA_RC_ERRLOG_DEPTH"),
     sizes.get("RC_LOG_DEPTH"))
same("MISS_TIMEOUT reset (spec, header, package)",
     spec.get("MISS_TIMEOUT", {}).get("reset", "missing"), header_value("CHA_RC_MISS_TIMEOUT_RESET"),
     sv_number(timeout_reset.group(1)) if timeout_reset else "missing")
for name, entry in spec.items():
    if entry["access"] in ("RW", "RO", "W1C") and entry["reset"] is None:
        problem(f"{name} is {entry['access']} and has no reset value")

# Fields: the words of the specification name a header define
FIELD_DEFINES = {
    ("FAB_CTRL", "accelerator port enable"): "CHA_RC_FAB_CTRL_ENABLE",
    ("FAB_STATUS", "request ready open at the crossing"): "CHA_RC_FAB_STATUS_PORT_READY",
    ("FAB_STATUS", "held after a fabric reset"): "CHA_RC_FAB_STATUS_RESET_HOLD",
    ("FAB_STATUS", "fabric side in reset"): "CHA_RC_FAB_STATUS_FAB_IN_RESET",
    ("FAB_STATUS", "requests in the cache"): "CHA_RC_FAB_STATUS_REQS_MASK",
    ("MISS_TIMEOUT", "entry timeout period in cycles"): "CHA_RC_MISS_TIMEOUT_MASK",
    ("HOME_CMD", "abort home"): "CHA_RC_HOME_CMD_ABORT",
    ("HOME_STATUS", "abort in progress per home"): "CHA_RC_HOME_STATUS_ABORT_BUSY",
    ("HOME_STATUS", "epoch of each home"): "CHA_RC_HOME_STATUS_EPOCH_MASK",
    ("IRQ_STATUS", "error logged"): "CHA_RC_IRQ_RECORD",
    ("IRQ_STATUS", "log overflow"): "CHA_RC_IRQ_RECORD_LOST",
    ("IRQ_STATUS", "entry timeout"): "CHA_RC_IRQ_TIMEOUT",
    ("IRQ_STATUS", "abort done per home"): "CHA_RC_IRQ_ABORT_DONE",
    ("LINES_VALID", "valid lines of home"): "CHA_RC_LINES_VALID_MASK",
    ("ERRLOG_INFO", "valid"): "CHA_RC_ERRLOG_INFO_VALID",
    ("ERRLOG_INFO", "code"): "CHA_RC_ERRLOG_INFO_CODE_MASK",
    ("ERRLOG_INFO", "home"): "CHA_RC_ERRLOG_INFO_HOME_MASK",
    ("ERRLOG_INFO", "id"): "CHA_RC_ERRLOG_INFO_ID_MASK",
    ("ERRLOG_ADDR_HI", "head record line byte address"): "CHA_RC_ERRLOG_ADDR_HI_MASK",
    ("ERRLOG_STATUS", "records held"): "CHA_RC_ERRLOG_STATUS_COUNT_MASK",
    ("ERRLOG_STATUS", "records lost because the log was full"): "CHA_RC_ERRLOG_STATUS_LOST_MASK",
    ("COUNTER_CLEAR", "clear every counter"): "CHA_RC_COUNTER_CLEAR_ALL",
}

irq_bits = 0
for register, entry in spec.items():
    block = base_name.get(register, register)
    for low, high, phrase in fields(register, entry["fields"]):
        if register == "IRQ_STATUS":
            irq_bits |= mask(low, high)
        if (low, high) == (0, 31):
            continue
        words = re.sub(r"\s+\d+$", "", phrase) if block != register else phrase
        define = FIELD_DEFINES.get((block, words))
        if define is None:
            problem(f"{register} field [{high}:{low}] {phrase!r} has no header define")
            continue
        per_home = header.get(define, (None, ""))[0] is not None
        value = header_value(define, 0)
        if value is None:
            continue
        if per_home:
            width = bin(value).count("1")
            same(f"{register} {words} low bit (spec, header)", low, value.bit_length() - width)
            same(f"{register} {words} width (spec, homes)", high - low + 1, width * home_count)
        else:
            same(f"{register} {words} bits (spec, header)", mask(low, high), value)
        if define.endswith("_MASK") and f"{define[:-5]}_SHIFT" in header:
            same(f"{register} {words} shift (spec, header)", low,
                 header_value(f"{define[:-5]}_SHIFT", 0))
if "IRQ_STATUS" in spec:
    same("IRQ_ALL (spec, header)", irq_bits, header_value("CHA_RC_IRQ_ALL"))
checked.add("CHA_RC_HOME_STATUS_EPOCH_SHIFT")

# Bit positions of the decode
same("IRQ record bit (header, RTL)", header_value("CHA_RC_IRQ_RECORD"),
     1 << int(rtl.get("IRQ_RECORD_BIT", 99)))
same("IRQ record lost bit (header, RTL)", header_value("CHA_RC_IRQ_RECORD_LOST"),
     1 << int(rtl.get("IRQ_LOST_BIT", 99)))
same("IRQ timeout bit (header, RTL)", header_value("CHA_RC_IRQ_TIMEOUT"),
     1 << int(rtl.get("IRQ_TIMEOUT_BIT", 99)))
same("IRQ abort done bit (header, RTL)", header_value("CHA_RC_IRQ_ABORT_DONE", 0),
     1 << int(rtl.get("IRQ_ABORT_LSB", 99)))
same("REQS shift (header, RTL)", header_value("CHA_RC_FAB_STATUS_REQS_SHIFT"),
     int(rtl.get("REQS_LSB", -1)))
same("epoch shift (header, RTL)", header_value("CHA_RC_HOME_STATUS_EPOCH_SHIFT", 0),
     int(rtl.get("EPOCH_LSB", -1)))
same("lost count width (header, RTL)", bin(header_value("CHA_RC_ERRLOG_STATUS_LOST_MASK") or 0)
     .count("1"), int(rtl.get("LOST_W", -1)))

# Error codes
for name, value in error_codes.items():
    same(f"error code {name} (package, header)", value, header_value(f"CHA_RC_{name}"))

# Every header define must have been compared
for name in header:
    if name not in checked and name != "CHA_RC_REGS_H":
        problem(f"sw/cha_rc_regs.h define {name} is not compared with anything")

if problems:
    print(f"rc register map: FAILED, {len(problems)} differences or unparsed entries")
    sys.exit(1)
print(f"rc register map: PASSED, {len(checked)} header defines agree with the specification "
      "and RTL")
