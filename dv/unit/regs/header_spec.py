#!/usr/bin/env python3
# ============================================================================
# header_spec.py : register header against the specification's tables
# ============================================================================

import argparse
import ctypes
import re
import sys

BORDER = re.compile(r"^=+( +=+)*\s*$")
FIELD = re.compile(r"\[(\d+)(?::(\d+))?\]([^\[]*)")
NAME = re.compile(r"^[A-Z][A-Z0-9_]*$")
STEP_NAMES = {2: "HALF", 4: "QUARTER", 8: "EIGHTH", 16: "SIXTEENTH"}


class Checker:

    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, good, text):
        if good:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL: {text}")
        return good


# ----------------------------------------------------------------------------
# Specification tables
# ----------------------------------------------------------------------------
def simple_tables(lines):
    """Every reStructuredText simple table, as its header and body rows.
    A row whose first cell is blank continues the row above it."""
    tables = []
    index = 0
    while index < len(lines):
        starts = [match.start() for match in re.finditer(r"=+", lines[index])]
        if not BORDER.match(lines[index]) or len(starts) < 2:
            index += 1
            continue
        borders = [index]
        end = index + 1
        while end < len(lines) and len(borders) < 3:
            if BORDER.match(lines[end]):
                borders.append(end)
            elif not lines[end].strip():
                break
            end += 1
        if len(borders) < 3:
            index += 1
            continue

        def cells(line):
            bounds = starts[1:] + [None]
            return [line[start:stop].strip() for start, stop in zip(starts, bounds)]

        header = cells(lines[borders[0] + 1])
        rows = []
        for line in lines[borders[1] + 1:borders[2]]:
            row = cells(line)
            if row[0] or not rows:
                rows.append(row)
            else:
                rows[-1] = [(old + " " + new).strip() for old, new in zip(rows[-1], row)]
        tables.append((header, rows))
        index = borders[2] + 1
    return tables


def one_table(checker, tables, header):
    found = [rows for head, rows in tables if head == header]
    checker.check(len(found) == 1, f"exactly one table headed {header}, found {len(found)}")
    return found[0] if found else []


def number(text):
    return int(text, 0)


def parse_fields(checker, register, text):
    fields = []
    if "[" not in text:
        return fields
    checker.check(
        text.startswith("["), f"{register}: text before the first field in '{text}'")
    for match in FIELD.finditer(text):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        label = re.sub(r"\([^)]*\)", "", match.group(3).split(",")[0]).strip()
        words = label.split()
        name = "_".join(word.upper() for word in words) if words and NAME.match(words[0]) else None
        checker.check(high >= low and high < 32, f"{register}: field [{high}:{low}] in a 32-bit word")
        fields.append({"high": high, "low": low, "name": name, "label": label})
    return fields


def register_map(checker, rows):
    registers = {}
    stat_base = None
    for offset_text, name, kind, fields_text, reset in rows:
        if name == "STAT" and offset_text.endswith("+"):
            stat_base = number(offset_text[:-1])
            checker.check("0x200 + 4i" in fields_text, "STAT row gives the counter address 0x200 + 4i")
            continue
        try:
            offset = number(offset_text)
        except ValueError:
            checker.check(False, f"register map row '{offset_text} {name}' has no offset")
            continue
        if name.endswith("_LO/HI"):
            stem = name[:-len("_LO/HI")]
            for word, delta in (("LO", 0), ("HI", 4)):
                registers[f"{stem}_{word}"] = {"offset": offset + delta, "fields": [],
                                               "reset": reset, "text": fields_text}
            continue
        checker.check(NAME.match(name) is not None, f"register name '{name}'")
        registers[name] = {"offset": offset, "fields": parse_fields(checker, name, fields_text),
                           "reset": reset, "text": fields_text}
    checker.check(stat_base is not None, "register map gives the counter base")
    return registers, stat_base


def numbered(checker, rows, what):
    entries = {}
    for row in rows:
        try:
            entries[row[1]] = int(row[0])
        except ValueError:
            checker.check(False, f"{what} row '{row[0]} {row[1]}' has no number")
    checker.check(sorted(entries.values()) == list(range(len(entries))), f"{what} numbers run from 0 without gaps")
    return entries


# ----------------------------------------------------------------------------
# Header values, taken by the C compiler
# ----------------------------------------------------------------------------
def header_values(path):
    library = ctypes.CDLL(path)
    library.frc_hdr_name.restype = ctypes.c_char_p
    library.frc_hdr_value.restype = ctypes.c_longlong
    values = {}
    for index in range(library.frc_hdr_count()):
        values[library.frc_hdr_name(index).decode()] = library.frc_hdr_value(index) & 0xFFFFFFFFFFFFFFFF
    return values, library.frc_hdr_stat, library.frc_hdr_irq_bit


# ----------------------------------------------------------------------------
# Comparison
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spec", required=True)
    parser.add_argument("--lib", required=True)
    args = parser.parse_args()

    checker = Checker()
    with open(args.spec) as source:
        lines = source.read().splitlines()
    tables = simple_tables(lines)
    values, stat_of, irq_bit_of = header_values(args.lib)
    checked = set()

    def value(name):
        checked.add(name)
        if not checker.check(name in values, f"header defines {name}"):
            return None
        return values[name]

    def expect(name, wanted, text=None):
        got = value(name)
        if got is not None:
            checker.check(got == wanted, f"{name} is {got:#x} in the header, {wanted:#x} in the specification"
                          + (f" ({text})" if text else ""))

    registers, stat_base = register_map(checker,
                                        one_table(checker, tables, ["Offset", "Name", "Type", "Fields", "Reset"]))
    irqs = numbered(checker, one_table(checker, tables, ["Bit", "Name", "Raised in a cycle with"]), "interrupt")
    events = numbered(checker, one_table(checker, tables, ["Index", "Name", "Counts"]), "counter")
    checker.check(len(registers) > 40 and len(irqs) > 0 and len(events) > 0, "tables were found and read")

    # offsets
    for name, register in registers.items():
        expect(f"FRC_REG_{name}", register["offset"])
    if stat_base is not None:
        expect("FRC_REG_STAT_BASE", stat_base)
        for index in events.values():
            checker.check(stat_of(index) == stat_base + 4 * index, f"FRC_REG_STAT({index})")
    for name in values:
        if name.startswith("FRC_REG_") and name not in checked:
            checker.check(False, f"{name} is not in the register map")
            checked.add(name)

    access = " ".join(lines)
    match = re.search(r"every counter address above ``(0x[0-9A-Fa-f]+)``", access)
    if checker.check(match is not None, "the access rules give the last counter address"):
        checker.check(
            stat_base is not None and number(match.group(1)) == stat_base + 4 * (len(events) - 1),
            "the last counter address matches the counter table")

    # fields
    owners = sorted(registers, key=len, reverse=True)
    header_fields = {}
    for name in values:
        if not name.endswith("_MASK") or name in ("FRC_IRQ_ALL_MASK", "FRC_DESC_HI_MASK"):
            continue
        rest = name[len("FRC_"):-len("_MASK")]
        owner = next((reg for reg in owners if rest.startswith(reg + "_")), None)
        checked.add(name)
        if not checker.check(owner is not None, f"{name} belongs to a register of the map"):
            continue
        header_fields.setdefault(owner, []).append(rest[len(owner) + 1:])

    for name, register in registers.items():
        found = set()
        for field in register["fields"]:
            width = field["high"] - field["low"] + 1
            mask = ((1 << width) - 1) << field["low"]
            matches = [
                other for other in header_fields.get(name, []) if values.get(f"FRC_{name}_{other}_MASK") == mask
            ]
            where = f"{name}[{field['high']}:{field['low']}] {field['label']}"
            if not checker.check(len(matches) == 1, f"{where} has one header field with mask {mask:#010x}"):
                continue
            other = matches[0]
            found.add(other)
            if field["name"] is not None:
                checker.check(other == field["name"], f"{where} is named {other} in the header")
            expect(f"FRC_{name}_{other}_SHIFT", field["low"], where)
        for other in header_fields.get(name, []):
            checker.check(other in found, f"FRC_{name}_{other}_MASK is a field of {name} in the register map")
    for name in values:
        if name.endswith("_SHIFT") and name not in checked:
            checker.check(False, f"{name} matches no field of the register map")
            checked.add(name)

    match = re.search(r"``_HI`` word of a 48-bit value holds bits (\d+):(\d+) in its low half", access)
    if checker.check(match is not None, "the map gives the bits of a _HI word"):
        expect("FRC_DESC_HI_MASK", (1 << (int(match.group(1)) - int(match.group(2)) + 1)) - 1)

    identity = {field["label"]: field for field in registers.get("ID", {"fields": []})["fields"]}
    magic = [label for label in identity if re.match(r"^0x[0-9A-Fa-f]+$", label)]
    version = [label for label in identity if re.match(r"^version \d+$", label)]
    if checker.check(len(magic) == 1 and len(version) == 1, "ID gives its magic and version values"):
        expect("FRC_ID_MAGIC_VALUE", number(magic[0]))
        expect("FRC_ID_VERSION_VALUE", int(version[0].split()[1]))

    # reset values of the television build
    for name, register in registers.items():
        macro = f"FRC_{name}_RESET"
        if macro not in values:
            continue
        cell = register["reset"]
        parts = [part.strip() for part in cell.split(",")]
        named = [field for field in register["fields"] if field["name"] is not None]
        if all(re.match(r"^(0x[0-9A-Fa-f]+|\d+)$", part) for part in parts) and len(parts) == 1:
            expect(macro, number(parts[0]))
        elif all(re.match(r"^\d+$", part) for part in parts) and len(parts) == len(named):
            expect(macro, sum(int(part) << field["low"] for part, field in zip(parts, named)), cell)
        elif cell == "build max":
            checked.add(macro)
            print(f"{macro}: the map gives the build's maximum, so only the RTL checks it")
        else:
            checked.add(macro)
            checker.check(False, f"{name}: reset '{cell}' is not a number")
    for name in values:
        if name.endswith("_RESET") and name not in checked:
            checker.check(False, f"{name} matches no register of the map")
            checked.add(name)

    # interrupts and counters
    for name, bit in irqs.items():
        expect(f"FRC_IRQ_{name}", bit)
        checker.check(irq_bit_of(bit) == 1 << bit, f"FRC_IRQ_BIT({bit})")
    expect("FRC_NUM_IRQS", len(irqs))
    expect("FRC_IRQ_ALL_MASK", (1 << len(irqs)) - 1)
    for name, index in events.items():
        expect(f"FRC_EV_{name}", index)
    expect("FRC_NUM_EVENTS", len(events))

    # codes of SEQ_CTRL.STEP and CAD_STATUS.CADENCE
    steps = re.findall(r"1/(\d+)", registers.get("SEQ_CTRL", {"text": ""})["text"])
    if checker.check(steps and all(int(step) in STEP_NAMES for step in steps), "SEQ_CTRL lists its step codes"):
        for code, step in enumerate(steps):
            expect(f"FRC_STEP_{STEP_NAMES[int(step)]}", code, f"1/{step}")
    cadence = [row for head, rows in tables if head == ["Register", "Field", "Meaning"] for row in rows
               if row[:2] == ["CAD_STATUS", "CADENCE"]]
    if checker.check(len(cadence) == 1, "one table gives the codes of CAD_STATUS.CADENCE"):
        for code, label in re.findall(r"(\d+) ([0-9A-Za-z:]+)", cadence[0][2]):
            expect(f"FRC_CADENCE_{label.replace(':', '').upper()}", int(code), label)

    for prefix in ("FRC_IRQ_", "FRC_EV_", "FRC_STEP_", "FRC_CADENCE_", "FRC_NUM_", "FRC_ID_"):
        for name in values:
            if name.startswith(prefix) and name not in checked:
                checker.check(False, f"{name} has no counterpart in the specification")
                checked.add(name)
    for name in sorted(set(values) - checked):
        checker.check(False, f"{name} is not compared with the specification")

    print(f"spec: {checker.passed} passed, {checker.failed} failed")
    return 0 if checker.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
