#!/usr/bin/env python3
"""Compare the register map and reason codes of the interface specification with sw/ptg_regs.h."""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

DEFINE = re.compile(r"^#define\s+(PTG_\w+)(?:\((\w+)\))?\s+(.+?)\s*$")
ARRAY_VALUE = re.compile(r"^\(\s*(0x[0-9A-Fa-f]+)u?\s*\+\s*(\d+)u?\s*\*\s*\((\w+)\)\s*\)$")
SCALAR_VALUE = re.compile(r"^(0x[0-9A-Fa-f]+|\d+)u?$")
NAME = re.compile(r"``(\w+)(?:\[(\w)\])?``")


def list_table(lines, caption):
    """Rows of the list-table with this caption, each a list of cell strings."""
    for start, line in enumerate(lines):
        if line.strip() == f".. list-table:: {caption}":
            break
    else:
        raise ValueError(f"table {caption!r} not found")
    rows = []
    for line in lines[start + 1:]:
        if line.strip() and not line.startswith(" "):
            break
        text = line.strip()
        if text.startswith("* - "):
            rows.append([text[4:]])
        elif text.startswith("- ") and rows:
            rows[-1].append(text[2:])
        elif text and rows and not text.startswith(":"):
            rows[-1][-1] += " " + text
    if len(rows) < 2:
        raise ValueError(f"table {caption!r} has no rows")
    return rows[1:]


def spec_registers(lines):
    """Name to (base offset, stride, count); stride 0 for a single register, count 0 if open."""
    registers = {}
    for row in list_table(lines, "Register map"):
        offset, name = row[0], row[1]
        names = NAME.findall(name)
        if not names:
            raise ValueError(f"register row without a name: {row}")
        single = re.fullmatch(r"0x([0-9A-Fa-f]+)", offset)
        series = re.fullmatch(r"0x([0-9A-Fa-f]+) to 0x([0-9A-Fa-f]+)", offset)
        array = re.fullmatch(r"0x([0-9A-Fa-f]+) \+ (\d+)(\w)", offset)
        if single and len(names) == 1 and not names[0][1]:
            registers[names[0][0]] = (int(single.group(1), 16), 0, 1)
        elif series and len(names) == 2:
            first = re.fullmatch(r"([A-Z_]+?)(\d+)", names[0][0])
            last = re.fullmatch(r"([A-Z_]+?)(\d+)", names[1][0])
            if not first or not last or first.group(1) != last.group(1) or first.group(2) != "0":
                raise ValueError(f"register series not understood: {row}")
            low, high = int(series.group(1), 16), int(series.group(2), 16)
            count = int(last.group(2)) + 1
            if count < 2 or (high - low) % (count - 1):
                raise ValueError(f"register series spacing not understood: {row}")
            registers[first.group(1)] = (low, (high - low) // (count - 1), count)
        elif array and len(names) == 1 and names[0][1] == array.group(3):
            registers[names[0][0]] = (int(array.group(1), 16), int(array.group(2)), 0)
        else:
            raise ValueError(f"register row not understood: {row}")
    return registers


def spec_reasons(lines):
    reasons = {}
    for row in list_table(lines, "Reason codes in priority order"):
        names = NAME.findall(row[1])
        if not re.fullmatch(r"\d+", row[0]) or len(names) != 1:
            raise ValueError(f"reason row not understood: {row}")
        reasons[names[0][0]] = int(row[0])
    return reasons


def header_defines(path):
    """Scalar defines as integers and one-argument address macros as (base, stride)."""
    scalars, arrays = {}, {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            match = DEFINE.match(line)
            if not match:
                continue
            name, argument, value = match.groups()
            if argument:
                array = ARRAY_VALUE.match(value)
                if array and array.group(3) == argument:
                    arrays[name] = (int(array.group(1), 16), int(array.group(2)))
                continue
            scalar = SCALAR_VALUE.match(value)
            if scalar:
                scalars[name] = int(scalar.group(1), 0)
            elif name.startswith(("PTG_REG_", "PTG_REASON_")):
                raise ValueError(f"{path}:{number}: value of {name} not understood")
    return scalars, arrays


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spec", default=os.path.join(ROOT, "doc", "interface.rst"))
    parser.add_argument("--header", default=os.path.join(ROOT, "sw", "ptg_regs.h"))
    args = parser.parse_args()

    with open(args.spec) as handle:
        lines = handle.read().splitlines()
    registers = spec_registers(lines)
    reasons = spec_reasons(lines)
    scalars, arrays = header_defines(args.header)
    errors = []

    # registers, both ways
    for name, (base, stride, count) in registers.items():
        macro = f"PTG_REG_{name}"
        if stride == 0:
            if scalars.get(macro) != base:
                errors.append(f"{macro}: header {scalars.get(macro)!r}, specification {base:#05x}")
        elif arrays.get(macro) != (base, stride):
            errors.append(f"{macro}(): header {arrays.get(macro)!r}, specification "
                          f"base {base:#05x} stride {stride}")
        elif count and scalars.get(f"PTG_{name}_WORDS") != count:
            errors.append(f"PTG_{name}_WORDS: header {scalars.get(f'PTG_{name}_WORDS')!r}, "
                          f"specification {count}")
    for macro in [*(m for m in scalars if m.startswith("PTG_REG_")),
                  *(m for m in arrays if m.startswith("PTG_REG_"))]:
        if macro[len("PTG_REG_"):] not in registers:
            errors.append(f"{macro}: not in the specification")

    # reason codes, both ways
    for name, code in reasons.items():
        macro = f"PTG_REASON_{name}"
        if scalars.get(macro) != code:
            errors.append(f"{macro}: header {scalars.get(macro)!r}, specification {code}")
    for macro in (m for m in scalars if m.startswith("PTG_REASON_")):
        if macro[len("PTG_REASON_"):] not in reasons:
            errors.append(f"{macro}: not in the specification")

    for error in errors:
        print(f"check_regs: {error}")
    print(f"check_regs: {len(registers)} registers and {len(reasons)} reason codes compared, "
          f"{len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"check_regs: {error}")
        sys.exit(1)
