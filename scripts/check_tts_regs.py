#!/usr/bin/env python3
# Time-transfer core register header against its interface specification

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
HEADER = ROOT / "include" / "mrl_tts_regs.h"
SPEC = ROOT / "doc" / "tts" / "interface.rst"
PREFIX = "MRL_TTS_"

# Header names of the regions in the register map
REGION_NAMES = {
    "Global": "GLOBAL",
    "Time of day": "TOD",
    "Timestamps": "STAMP",
    "Servo": "SERVO",
    "DDMTD": "DMTD",
}

ACCESS_TYPES = ("R", "RW", "W", "RW1C")
RULE = re.compile(r"^=+( +=+)+$")

failures = []
checked = set()


def fail(message):
    failures.append(message)
    print(f"FAIL regs_tts: {message}")


def bits_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def parse_number(text):
    text = text.replace("_", "").replace(",", "")
    if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", text):
        return int(text, 0)
    return None


# Read the header, failing on any line that is not a comment, guard or define
def parse_header(path):
    defines = {}
    in_comment = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if in_comment:
            in_comment = "*/" not in line
            continue
        if not line or line == "#endif":
            continue
        if line.startswith("/*"):
            in_comment = "*/" not in line
            continue
        if line in ("#ifndef MRL_TTS_REGS_H", "#define MRL_TTS_REGS_H"):
            continue
        match = re.fullmatch(r"#define (MRL_TTS_\w+) (0x[0-9A-Fa-f]+|\d+)u", line)
        if match:
            name = match.group(1)
            if name in defines:
                fail(f"{path.name} line {number} defines {name} twice")
            defines[name] = int(match.group(2), 0)
            continue
        match = re.fullmatch(r"#define (MRL_TTS_\w+) \(1u << (MRL_TTS_\w+)\)", line)
        if match and match.group(2) in defines:
            defines[match.group(1)] = 1 << defines[match.group(2)]
            continue
        fail(f"{path.name} line {number} cannot be parsed: {line}")
    return defines


# Split the document into simple tables, keeping the line of each row
def parse_tables(path):
    lines = path.read_text().splitlines()
    tables = []
    k = 0
    while k < len(lines):
        if RULE.match(lines[k]) and k + 2 < len(lines):
            starts = [m.start() for m in re.finditer(r"=+", lines[k])]

            def cells(text):
                row = []
                for index, start in enumerate(starts):
                    end = starts[index + 1] if index + 1 < len(starts) else len(text)
                    row.append(text[start:end].strip())
                return row

            if not RULE.match(lines[k + 2]):
                fail(f"{path.name} line {k + 3}: table header is not one line")
                k += 1
                continue
            header = cells(lines[k + 1])
            rows = []
            j = k + 3
            while j < len(lines) and not RULE.match(lines[j]):
                if lines[j].strip():
                    row = cells(lines[j])
                    if row[0] == "" and rows:
                        rows[-1]["cells"] = [(a + " " + b).strip() for a, b in zip(rows[-1]["cells"], row)]
                    else:
                        rows.append({"cells": row, "line": j + 1})
                j += 1
            tables.append({"header": header, "rows": rows, "line": k + 1})
            k = j + 1
            continue
        k += 1
    return tables


# Fields named by a description cell
# A range is named by a field in double back quotes or by one plain lower-case word after it, or
# it is the unnamed value of the register. Ranges above bit 31 describe the value, not the word.
FIELD = re.compile(r"(?:\b[Bb]its?\s+)?\b(\d+)(?::(\d+))?(?=[\s,.:;)]|$)(\s+``([A-Z_0-9]+)``|\s+([a-z]+)\b)?")
RANGE = re.compile(r"\b[Bb]its?\s+\d+(?::\d+)?|\b\d+:\d+\b")


def description_fields(name, text, where):
    fields = []
    consumed = []
    for match in FIELD.finditer(text):
        span_text = match.group(0)
        starts_with_bits = re.match(r"[Bb]its?\s", span_text) is not None
        is_range = match.group(2) is not None
        if not starts_with_bits and not is_range:
            continue
        high = int(match.group(1))
        low = int(match.group(2)) if is_range else high
        consumed.append((match.start(), match.end()))
        if high > 31:
            continue
        if match.group(4):
            fields.append((match.group(4), high, low))
        elif match.group(5) and match.group(5) not in ("of", "to", "in", "is", "and", "or"):
            fields.append((match.group(5).upper(), high, low))
        elif (high, low) != (31, 0):
            fields.append((None, high, low))
    for match in RANGE.finditer(text):
        if not any(start <= match.start() < end for start, end in consumed):
            fail(f"{name} at {where}: bit range '{match.group(0)}' in the description is not understood")
    return fields


def expect(name, value, what):
    checked.add(name)
    if name not in defines:
        fail(f"{name} is missing from the header ({what} is {value:#x})")
    elif defines[name] != value:
        fail(f"{name} is {defines[name]:#x} in the header and {value:#x} in the specification ({what})")


print(f"check_tts_regs: reading {HEADER.relative_to(ROOT)} and {SPEC.relative_to(ROOT)}")
if not HEADER.exists() or not SPEC.exists():
    print("check_tts_regs: FAILED, the header or the specification is missing")
    sys.exit(1)
defines = parse_header(HEADER)
print(f"check_tts_regs: {len(defines)} defines in the header")
tables = parse_tables(SPEC)
text = re.sub(r"\s+", " ", SPEC.read_text())

# Map size and region bases
match = re.search(r"APB4 slave with a (\d+) KiB register map", text)
if match:
    expect(PREFIX + "MAP_SIZE", int(match.group(1)) * 1024, "size of the register map")
else:
    fail("the size of the register map is not stated in the text")

print("check_tts_regs: register map regions")
regions = 0
for table in tables:
    if table["header"][:2] != ["Range", "Region"]:
        continue
    for row in table["rows"]:
        cells = row["cells"]
        match = re.fullmatch(r"(0x[0-9A-F]+) to (0x[0-9A-F]+)", cells[0])
        if not match or cells[1] not in REGION_NAMES:
            fail(f"region row at line {row['line']} cannot be parsed: {cells[0]} {cells[1]}")
            continue
        expect(PREFIX + REGION_NAMES[cells[1]] + "_BASE", int(match.group(1), 16), f"base of {cells[1]}")
        regions += 1
if regions == 0:
    fail("no register map table found")

# Registers, resets and fields
print("check_tts_regs: register tables")
registers = 0
for table in tables:
    header = table["header"]
    if header[0] == "Offset" and header[:5] != ["Offset", "Name", "Access", "Reset", "Description"]:
        fail(f"table at line {table['line']} has an offset column but not the register table layout")
        continue
    if header[:5] != ["Offset", "Name", "Access", "Reset", "Description"]:
        continue
    for row in table["rows"]:
        offset_text, name, access, reset_text, description = row["cells"][:5]
        where = f"line {row['line']}"
        offset = parse_number(offset_text)
        reset = parse_number(reset_text)
        if offset is None or not re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
            fail(f"register row at {where} cannot be parsed: {offset_text} {name}")
            continue
        if access not in ACCESS_TYPES:
            fail(f"{name} at {where}: access '{access}' is not one of {', '.join(ACCESS_TYPES)}")
        if reset is None:
            fail(f"{name} at {where}: reset value '{reset_text}' cannot be parsed")
        register = PREFIX + name
        expect(register, offset, f"offset at {where}")
        if reset is not None:
            expect(register + "_RESET", reset, f"reset value at {where}")
        for field, high, low in description_fields(name, description, where):
            owner = register if field is None else f"{register}_{field}"
            expect(owner + "_MASK", bits_mask(high, low), f"bits {high}:{low} of {name} at {where}")
            expect(owner + "_SHIFT", low, f"bits {high}:{low} of {name} at {where}")
        registers += 1
if registers == 0:
    fail("no register table found")

# Interrupt bits
print("check_tts_regs: interrupt bits")
sources = 0
for table in tables:
    if table["header"][:2] != ["Bit", "Source"]:
        continue
    all_bits = 0
    for row in table["rows"]:
        bit_text, source = row["cells"][:2]
        if not bit_text.isdigit() or not re.fullmatch(r"[A-Z][A-Z0-9_]*", source):
            fail(f"interrupt row at line {row['line']} cannot be parsed: {bit_text} {source}")
            continue
        expect(f"{PREFIX}INT_{source}_SHIFT", int(bit_text), f"interrupt bit at line {row['line']}")
        expect(f"{PREFIX}INT_{source}_MASK", 1 << int(bit_text), f"interrupt bit at line {row['line']}")
        all_bits |= 1 << int(bit_text)
        sources += 1
    expect(PREFIX + "INT_ALL_MASK", all_bits, "every interrupt bit")
if sources == 0:
    fail("no interrupt table found")

# Every define must come from the specification
for name in sorted(set(defines) - checked):
    fail(f"{name} has no entry in the specification")

print(f"check_tts_regs: {len(checked)} names checked against {registers} registers, {regions} regions "
      f"and {sources} interrupt sources")
if failures:
    print(f"check_tts_regs: FAILED, {len(failures)} differences")
    sys.exit(1)
print("check_tts_regs: header matches the specification")
