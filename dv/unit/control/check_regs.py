#!/usr/bin/env python3
"""Compare sw/lpw_regs.h with the register and counter tables of the interface specification."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


def list_table_rows(text, heading):
    """Rows of the first list-table after a section heading, as lists of cells."""
    start = text.index(f"\n{heading}\n")
    table = text.index(".. list-table::", start)
    rows = []
    for line in text[table:].splitlines()[1:]:
        if line and not line.startswith(" "):
            break
        item = re.match(r"   ([* ]) - (.*)", line)
        if item:
            if item.group(1) == "*":
                rows.append([])
            rows[-1].append(item.group(2).strip())
        elif rows and line.startswith("       ") and rows[-1]:
            rows[-1][-1] += " " + line.strip()
    return rows[1:]


def header_macros(path):
    macros = {}
    for line in path.read_text().splitlines():
        match = re.match(r"#define (LPW_\w+)(\((\w)\))? (.+)", line)
        if match:
            macros[match.group(1)] = (match.group(3), match.group(4))
    return macros


def evaluate(macros, name, argument=None):
    parameter, body = macros[name]
    expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
    for other in re.findall(r"LPW_\w+", expression):
        expression = expression.replace(other, str(evaluate(macros, other)))
    if parameter:
        expression = re.sub(rf"\b{parameter}\b", str(argument), expression)
    return eval(expression, {"__builtins__": {}})


def main():
    text = (ROOT / "doc/interface.rst").read_text()
    macros = header_macros(ROOT / "sw/lpw_regs.h")
    errors = []
    checked = 0

    rows = list_table_rows(text, "Register map") + list_table_rows(text, "Counters")
    for row in rows:
        address, name = row[0], row[1]
        names = re.findall(r"``(\w+)``", name)
        if not names:
            continue
        macro = "LPW_" + names[0]
        if macro not in macros:
            errors.append(f"{names[0]} is missing from the header")
            continue
        region = re.fullmatch(r"(0x[0-9A-F]+) \+ 0x20 r", address)
        table = re.fullmatch(r"(0x[0-9A-F]+) \+ 4 j", address)
        if region:
            expected = [int(region.group(1), 16) + 0x20 * r for r in range(4)]
            actual = [evaluate(macros, macro, r) for r in range(4)]
        elif table:
            expected = [int(table.group(1), 16) + 4 * j for j in range(256)]
            actual = [evaluate(macros, macro, j) for j in range(256)]
        else:
            expected = [int(address, 16)]
            actual = [evaluate(macros, macro)]
        if expected != actual:
            errors.append(f"{names[0]}: header 0x{actual[0]:03X}, specification 0x{expected[0]:03X}")
        checked += 1

        # single-bit fields named in the contents, such as Bit 2 ``snapshot``
        for bit, field in re.findall(r"Bit (\d+) ``(\w+)``", row[3] if len(row) > 3 else ""):
            field_macro = f"{macro}_{field.upper()}"
            if field_macro not in macros:
                errors.append(f"{names[0]}.{field} is missing from the header")
            elif evaluate(macros, field_macro) != 1 << int(bit):
                errors.append(f"{names[0]}.{field}: header differs from bit {bit}")
            checked += 1

        reset = re.search(r"Reset (-?\d+)\.", row[3] if len(row) > 3 else "")
        if reset and f"{macro}_RESET" in macros:
            if evaluate(macros, f"{macro}_RESET") != int(reset.group(1)):
                errors.append(f"{names[0]}: reset value differs")
            checked += 1

    identity = next((re.match(r"(0x[0-9A-F_]+)", row[3]) for row in rows if "``ID``" in row[1]), None)
    if identity is None or evaluate(macros, "LPW_ID_VALUE") != int(identity.group(1).replace("_", ""), 16):
        errors.append("ID value differs")
    checked += 1

    for error in errors:
        print(f"check_regs: {error}")
    print(f"check_regs: {checked - len(errors)} passed, {len(errors)} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
