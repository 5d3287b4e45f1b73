#!/usr/bin/env python3
# Register header against the interface specification

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
HEADER = ROOT / "include" / "mrl_regs.h"
SPEC_MAIN = ROOT / "doc" / "interface.rst"
SPEC_REGS = {
    "loop": ROOT / "doc" / "interface" / "loop_regs.rst",
    "acq": ROOT / "doc" / "interface" / "acq_regs.rst",
    "ffe": ROOT / "doc" / "interface" / "ffe_regs.rst",
}
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"

# Header base names of the regions in the register map
REGION_BASES = {
    "Global": "MRL_GLOBAL_BASE",
    "Front end": "MRL_FE_BASE",
    "Time": "MRL_TIME_BASE",
    "Event": "MRL_EVENT_BASE",
    "Channels": "MRL_CHANNEL_BASE",
    "Measurement": "MRL_MEAS_BASE",
    "Loop": "MRL_LOOP_BASE",
    "Acquisition": "MRL_ACQ_BASE",
    "Handover": "MRL_HANDOVER_BASE",
}

# Header constants that the specification states in its text: name, file, pattern of the value
TEXT_CONSTANTS = [
    ("MRL_MAP_SIZE", "main", r"APB4 slave with a (\d+) KiB register map", lambda v: int(v) * 1024),
    ("MRL_ACQ_RESULT_PRN_MASK", "acq", r"``ACQ_RESULT_PRN`` \(bits (\d+:\d+)\)", "mask"),
    ("MRL_ACQ_RESULT_CODE_MASK", "acq", r"``code_phase`` \(bits (\d+:\d+),", "mask"),
    ("MRL_HO_MIN_LEAD_MASK", "ffe", r"Bits (\d+:\d+) hold the minimum lead H", "mask"),
    ("MRL_HO_REQUEST_START_MASK", "ffe", r"Writing 1 to bit (\d+) \(``START``\)", "mask"),
    ("MRL_HO_REQUEST_START_SHIFT", "ffe", r"Writing 1 to bit (\d+) \(``START``\)", int),
    ("MRL_LOOP_INIT_COMMIT_CHANNEL_MASK", "loop", r"channel number to INIT_COMMIT bits (\d+:\d+)", "mask"),
    ("MRL_LOOP_INIT_COMMIT_CHANNEL_SHIFT", "loop", r"channel number to INIT_COMMIT bits \d+:(\d+)", int),
    ("MRL_NUM_CHANNELS", "main", r"baseband with (\d+) tracking channels", int),
    ("MRL_EPOCH_MIN_SPACING", "main", r"less than (\d+) samples after the last taken epoch", int),
    ("MRL_PPS_FRAC_BITS", "main", r"cycle time with (\d+) fraction bits", int),
    ("MRL_PPS_GUARD_MIN", "main", r"``PPS_GUARD`` below (\d+) is refused", int),
    ("MRL_EVENT_FIFO_DEPTH", "main", r"The event FIFO holds (\d+) entries", int),
    ("MRL_EVENT_MIN_SPACING", "main", r"Events closer than (\d+) cycles are merged", int),
    ("MRL_EVENT_SYNC_STAGES", "main", r"passes through a (\w+)-stage synchronizer",
     lambda v: {"one": 1, "two": 2, "three": 3}[v]),
    ("MRL_MEAS_FIFO_WORDS", "main", r"The FIFO holds (\d+) words", int),
    ("MRL_REC_WORDS", "main", r"A record is (\d+) words", int),
    ("MRL_REC_HEADER_WORDS", "main", r"(\d+) header words", int),
    ("MRL_REC_CHANNEL_WORDS", "main", r"and (\d+) words for each of the", int),
    ("MRL_OP_IDLE", "main", r"``OP`` is (\d+) IDLE", int),
    ("MRL_OP_START", "main", r"``OP`` is .*?(\d+) START", int),
    ("MRL_OP_RATES", "main", r"``OP`` is .*?(\d+) RATES", int),
    ("MRL_OP_PROFILE", "main", r"``OP`` is .*?(\d+) PROFILE", int),
    ("MRL_OP_SPACING", "main", r"``OP`` is .*?(\d+) SPACING", int),
    ("MRL_MODE_IDLE", "main", r"MODE +(\d+) idle, \d+ acquire", int),
    ("MRL_MODE_ACQUIRE", "main", r"``MODE`` uses (\d+) for acquire", int),
    ("MRL_MODE_TRACK", "main", r"``MODE`` uses \d+ for acquire and (\d+) for track", int),
    ("MRL_SPACING_HALF", "main", r"``SPACING`` (\d+) for 0\.5 chip", int),
    ("MRL_SPACING_QUARTER", "main", r"``SPACING`` .*?(\d+) for 0\.25 chip", int),
    ("MRL_SPACING_TENTH", "main", r"``SPACING`` .*?(\d+) for 0\.1 chip", int),
    ("MRL_LOOP_PROFILE_STRIDE", "loop", r"0x000\+(0x[0-9A-F]+)p", lambda v: int(v, 16)),
    ("MRL_LOOP_CH_STRIDE", "loop", r"0x100\+(0x[0-9A-F]+)c", lambda v: int(v, 16)),
    ("MRL_HO_STATE_IDLE", "ffe", r"STATE +(\d+) idle,", int),
    ("MRL_HO_STATE_STARTING", "ffe", r"STATE +\d+ idle, (\d+) starting,", int),
    ("MRL_HO_STATE_ACQUIRE", "ffe", r"STATE +\d+ idle, \d+ starting, (\d+) collecting", int),
]

failures = []
checked = set()


def fail(name, message):
    failures.append((name, message))
    print(f"FAIL regs.{name}: {message}")


def bits_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


# Read the header, failing on any line that is not a comment, guard or define
def parse_header(path):
    defines = {}
    macros = {}
    in_comment = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if in_comment:
            if "*/" in line:
                in_comment = False
            continue
        if not line or line in ("#endif",):
            continue
        if line.startswith("/*"):
            in_comment = "*/" not in line
            continue
        if re.fullmatch(r"#ifndef MRL_REGS_H|#define MRL_REGS_H", line):
            continue
        match = re.fullmatch(r"#define (MRL_\w+)\((\w+)\) \((0x[0-9A-Fa-f]+|\d+)u \+ (0x[0-9A-Fa-f]+|\d+)u \* \(unsigned\)\(\2\)\)", line)
        if match:
            macros[match.group(1)] = (int(match.group(3), 0), int(match.group(4), 0))
            continue
        match = re.fullmatch(r"#define (MRL_\w+) (0x[0-9A-Fa-f]+|\d+)u", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
            continue
        match = re.fullmatch(r"#define (MRL_\w+) \(1u << (MRL_\w+)\)", line)
        if match and match.group(2) in defines:
            defines[match.group(1)] = 1 << defines[match.group(2)]
            continue
        fail("header_parse", f"{path.name} line {number} cannot be parsed: {line}")
    return defines, macros


# Split reStructuredText into simple tables, each with the paragraph line before it
def parse_tables(path):
    lines = path.read_text().splitlines()
    tables = []
    k = 0
    last_text = ""
    while k < len(lines):
        line = lines[k]
        if re.fullmatch(r"=+( +=+)+", line) and k + 2 < len(lines):
            starts = [m.start() for m in re.finditer(r"=+", line)]
            ends = [m.end() for m in re.finditer(r"=+", line)]

            def cells(text):
                row = []
                for index, start in enumerate(starts):
                    end = ends[index] if index + 1 < len(starts) else len(text)
                    if index + 1 < len(starts):
                        end = starts[index + 1]
                    row.append(text[start:end].strip())
                return row

            header = cells(lines[k + 1])
            if not re.fullmatch(r"=+( +=+)+", lines[k + 2]):
                fail("spec_parse", f"{path.name} line {k + 3}: table header is not one line")
                k += 1
                continue
            rows = []
            j = k + 3
            while j < len(lines) and not re.fullmatch(r"=+( +=+)+", lines[j]):
                if lines[j].strip():
                    row = cells(lines[j])
                    if row[0] == "" and rows:
                        rows[-1] = [(a + " " + b).strip() for a, b in zip(rows[-1], row)]
                    else:
                        rows.append(row)
                j += 1
            tables.append({"header": header, "rows": rows, "before": last_text, "file": path.name,
                           "line": k + 1})
            k = j + 1
            continue
        if line.strip() and not re.fullmatch(r"[=\-~^]+", line.strip()):
            last_text = line.strip()
        k += 1
    return tables


def parse_number(text):
    text = text.replace(",", "")
    if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", text):
        return int(text, 0)
    return None


# Fields named in a description cell, as (name or None, high, low)
def description_fields(text):
    fields = []
    for match in re.finditer(r"(?:[Bb]its?\s+)?(\d+)(?::(\d+))?\s+``([A-Z_]+)``", text):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        fields.append((match.group(3), high, low))
    if not fields:
        match = re.search(r"[Bb]its (\d+):(\d+)\b", text)
        if match:
            high, low = int(match.group(1)), int(match.group(2))
            if high > 31:
                high, low = high - low, 0
            fields.append((None, high, low))
    return fields


def expect(name, value, what, key=None):
    checked.add(name)
    key = key or name.removeprefix("MRL_")
    if name not in defines:
        fail(key, f"{name} is missing from the header ({what} is {value:#x})")
    elif defines[name] != value:
        fail(key, f"{name} is {defines[name]:#x} in the header and {value:#x} in the specification ({what})")


def expect_macro(name, base, stride, what):
    checked.add(name)
    if name not in macros:
        fail(name.removeprefix("MRL_"), f"macro {name} is missing from the header ({what})")
    elif macros[name] != (base, stride):
        fail(name.removeprefix("MRL_"), f"header has {macros[name][0]:#x} + {macros[name][1]:#x} * n, "
             f"specification has {base:#x} + {stride:#x} * n ({what})")


# Check one field against its MASK and SHIFT, allowing the register's own name for a lone field
def expect_field(register, field, high, low, where):
    mask = bits_mask(high, low)
    key = register.removeprefix("MRL_")
    if field is None:
        if f"{register}_MASK" in defines:
            expect(f"{register}_MASK", mask, f"bits {high}:{low} of {where}", key)
        if f"{register}_SHIFT" in defines:
            expect(f"{register}_SHIFT", low, f"bits {high}:{low} of {where}", key)
        return
    field = field.upper()
    name = f"{register}_{field}"
    if f"{name}_MASK" not in defines and register.endswith(field) and f"{register}_MASK" in defines:
        name = register
    expect(f"{name}_MASK", mask, f"field {field} at bits {high}:{low} of {where}", key)
    expect(f"{name}_SHIFT", low, f"field {field} at bits {high}:{low} of {where}", key)


def expect_reset(register, reset_text, where):
    reset = parse_number(reset_text)
    if reset is None:
        fail(register, f"reset value '{reset_text}' in {where} cannot be parsed")
        return
    for suffix in ("_RESET", "_VALUE"):
        if f"{register}{suffix}" in defines:
            expect(f"{register}{suffix}", reset, f"reset value in {where}")


def known_issue_names():
    names = set()
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            match = re.fullmatch(r"\s*\* - ``([^`]+)``\s*", line)
            if match:
                names.add(match.group(1))
    return names


print(f"check_regs: reading {HEADER.relative_to(ROOT)}")
defines, macros = parse_header(HEADER)
print(f"check_regs: {len(defines)} defines and {len(macros)} indexed macros")
texts = {"main": SPEC_MAIN.read_text()}
tables = parse_tables(SPEC_MAIN)
for key, path in SPEC_REGS.items():
    texts[key] = path.read_text()
region_tables = {key: parse_tables(path) for key, path in SPEC_REGS.items()}
registers = {}

# Check the region bases of the register map
print("check_regs: register map regions")
bases = {}
for table in tables:
    if table["header"][:2] == ["Range", "Region"]:
        for row in table["rows"]:
            match = re.fullmatch(r"(0x[0-9A-F]+) to (0x[0-9A-F]+)", row[0])
            if not match:
                fail("spec_parse", f"region range '{row[0]}' cannot be parsed")
                continue
            bases[row[1]] = int(match.group(1), 16)
            if row[1] in REGION_BASES:
                expect(REGION_BASES[row[1]], bases[row[1]], f"base of the {row[1]} region")
            elif row[1] != "Reserved":
                fail("spec_parse", f"region {row[1]} has no header base name")
if not bases:
    fail("spec_parse", "no register map table found")

# Check the register tables of the main section
print("check_regs: global, front end, time, event, channel and measurement registers")
for table in tables:
    header = table["header"]
    where = f"{table['file']} table at line {table['line']}"
    if header[:4] == ["Offset", "Name", "Access", "Reset"]:
        for row in table["rows"]:
            offset, name, access, reset, description = row[:5]
            if access not in ("R", "RW", "W", "RW1C"):
                fail(name, f"access '{access}' in {where} is not R, RW, W or RW1C")
            indexed = re.search(r"channel ``c`` at ``(0x[0-9A-F]+) \+ (\d+)c``", description)
            register = "MRL_" + name
            expect(register, int(offset, 16), f"offset in {where}")
            registers[name] = access
            if indexed:
                expect_macro(re.sub(r"_0$", "", register), int(indexed.group(1), 16), int(indexed.group(2)),
                             f"per-channel offset in {where}")
            expect_reset(register, reset, where)
            for field, high, low in description_fields(description):
                expect_field(register, field, high, low, f"{name} in {where}")
    elif header[:2] == ["Bits", "Field"] and "CH_STATUS_c" in table["before"]:
        for row in table["rows"]:
            high, _, low = row[0].partition(":")
            expect_field("MRL_CH_STATUS", row[1], int(high), int(low or high), f"CH_STATUS_c in {where}")
    elif header[:2] == ["Bit", "Name"]:
        all_bits = 0
        for row in table["rows"]:
            expect(f"MRL_INT_{row[1]}_SHIFT", int(row[0]), f"interrupt bit in {where}")
            expect(f"MRL_INT_{row[1]}_MASK", 1 << int(row[0]), f"interrupt bit in {where}")
            all_bits |= 1 << int(row[0])
        expect("MRL_INT_ALL_MASK", all_bits, f"every interrupt bit in {where}")
    elif header[:2] == ["Word", "Name"]:
        prefix = "MRL_REC_CH_" if "channel ``c`` start at word" in table["before"] else "MRL_REC_"
        if prefix == "MRL_REC_CH_":
            match = re.search(r"start at word ``(\d+) \+ (\d+)c``", table["before"])
            if match:
                expect_macro("MRL_REC_CHANNEL", int(match.group(1)), int(match.group(2)), f"record words in {where}")
            else:
                fail("spec_parse", f"channel record start in {where} cannot be parsed")
        for row in table["rows"]:
            expect(prefix + row[1], int(row[0]), f"record word in {where}")
            for field, high, low in description_fields(row[2]):
                if field is not None:
                    expect_field(prefix + row[1], field, high, low, f"record word {row[1]} in {where}")

# Check the loop, acquisition and handover regions
for key, prefix, region in (("loop", "MRL_LOOP_", "Loop"), ("acq", "MRL_", "Acquisition"),
                            ("ffe", "MRL_", "Handover")):
    print(f"check_regs: {region.lower()} registers")
    base = bases.get(region, 0)
    field_owner = None
    for table in region_tables[key]:
        header = table["header"]
        where = f"{table['file']} table at line {table['line']}"
        if header[:3] == ["Offset", "Name", "Access"]:
            with_reset = header[3] == "Reset"
            for row in table["rows"]:
                offset_text, name, access = row[:3]
                if access not in ("R", "RW", "W", "RW1C"):
                    fail(name, f"access '{access}' in {where} is not R, RW, W or RW1C")
                repeated = re.fullmatch(r"(0x[0-9A-F]+)\+(0x[0-9A-F]+)([pc])", offset_text)
                if repeated:
                    offset, stride = int(repeated.group(1), 16), int(repeated.group(2), 16)
                    short = name.replace("PROFILEp_", "PROFILE_").replace("CHc_", "CH_")
                    expect_macro(prefix + short, base + offset, stride, f"offset in {where}")
                    registers[(prefix + short).removeprefix("MRL_")] = access
                    for index in range(4 if repeated.group(3) == "p" else 16):
                        expanded = prefix + name.replace("p_", f"{index}_", 1) if repeated.group(3) == "p" else None
                        if expanded and expanded in defines:
                            expect(expanded, base + offset + stride * index, f"offset in {where}")
                    continue
                channel = re.search(r"channel ``c`` at ``(0x[0-9A-F]+) \+ (\d+)c``", row[-1])
                offset = parse_number(offset_text)
                if offset is None:
                    fail("spec_parse", f"offset '{offset_text}' in {where} cannot be parsed")
                    continue
                register = prefix + name
                expect(register, base + offset, f"offset in {where}")
                registers[register.removeprefix("MRL_")] = access
                if channel:
                    expect_macro(re.sub(r"_0$", "", register), base + int(channel.group(1), 16),
                                 int(channel.group(2)), f"per-channel offset in {where}")
                if with_reset:
                    expect_reset(register, row[3], where)
        elif header[:3] == ["Register", "Bits", "Field"]:
            for row in table["rows"]:
                high, _, low = row[1].partition(":")
                high, low = int(high), int(low or high)
                if (high, low) == (31, 0):
                    continue
                expect_field(prefix + row[0].replace("CHc_", "CH_"), row[2], high, low, f"{row[0]} in {where}")
        elif header[:2] == ["Bits", "Field"]:
            before = table["before"].rstrip(":")
            if "share one layout" in before:
                # Check the shared layout under the one name the header gives it, and report the name
                before = "the shared coefficient layout"
                owners = ["MRL_LOOP_PROFILE_" + name for name in ("PLL_C0", "PLL_C1", "PLL_C2", "FLL_C1",
                                                                 "FLL_C2", "DLL_C0", "DLL_C1")]
                if "``MRL_LOOP_COEF_MANT``" in (ROOT / "doc" / "interface" / table["file"]).read_text():
                    owners = ["MRL_LOOP_COEF"]
                elif not any(name.startswith("MRL_LOOP_PROFILE_PLL_C0_") for name in defines):
                    owners = ["MRL_LOOP_COEF"]
                    fail("LOOP_PROFILE_COEFFICIENTS", "the shared layout of PROFILEp_PLL_C0 to PROFILEp_DLL_C1 is "
                         "MRL_LOOP_COEF_<FIELD> in the header, a name the specification does not give; its naming "
                         "rule gives MRL_LOOP_PROFILE_PLL_C0_MANT_MASK and so on")
            else:
                match = re.fullmatch(r"(?:PROFILEp_)?([A-Z_0-9]+?)(?:_c)?", before)
                if not match:
                    fail("spec_parse", f"owner of the field table in {where} cannot be found: {before}")
                    continue
                short = before.replace("PROFILEp_", "PROFILE_")
                owners = [prefix + re.sub(r"_c$", "", short)]
            for row in table["rows"]:
                high, _, low = row[0].partition(":")
                for owner in owners:
                    expect_field(owner, row[1], int(high), int(low or high), f"{before} in {where}")
        elif header[:2] == ["Code", "Name"]:
            for row in table["rows"]:
                expect(f"MRL_REFUSE_{row[1]}", int(row[0]), f"refusal code in {where}")
        elif header[:2] == ["Code", "Outcome"]:
            for row in table["rows"]:
                expect(f"MRL_HO_OUTCOME_{row[1]}", int(row[0]), f"outcome code in {where}")
    if key == "ffe":
        expect("MRL_REFUSE_NONE", 0, "REFUSE_NONE, the code of no refusal")

# Check the constants the specification gives in its text
print("check_regs: constants stated in the text")
for name, source, pattern, convert in TEXT_CONSTANTS:
    match = re.search(pattern, re.sub(r"\s+", " ", texts[source]))
    if not match:
        fail("spec_parse", f"{name}: the specification text has no match for '{pattern}'")
        continue
    if convert == "mask":
        high, _, low = match.group(1).partition(":")
        value = bits_mask(int(high), int(low or high))
    else:
        value = convert(match.group(1))
    expect(name, value, f"stated in the {source} text")

# Fail every header define that no rule reached, under the register it belongs to
unchecked = sorted(set(defines) - checked) + sorted(set(macros) - checked)
print(f"check_regs: {len(checked)} header names checked against {len(registers)} specified registers")
for name in unchecked:
    owners = [key for key in registers if name.startswith(f"MRL_{key}_")]
    fail(max(owners, key=len) if owners else "header_extra",
         f"{name} has no entry in the specification's tables or text")
print("check_regs: access types are not in the header, so they are checked only by the top-level tests")

# Report, treating a difference listed in the known issues as known
known = known_issue_names()
unexpected = [name for name, _ in failures if f"regs.{name}" not in known]
for name in sorted({name for name, _ in failures}):
    if f"regs.{name}" in known:
        print(f"check_regs: known issue regs.{name}")
if unexpected:
    print(f"check_regs: FAILED, {len(set(unexpected))} unexpected differences")
    sys.exit(1)
print(f"check_regs: header matches the specification ({len(failures)} known differences)")
