#!/usr/bin/env python3
"""Compare sw/lpw_pvf_regs.h with the register and counter tables of the primary-vertex finder
interface specification, and both with the addresses, bits and reset values of the RTL packages."""

import re
import sys

from check_regs import ROOT, evaluate, header_macros, list_table_rows

PREFIX = "LPW_PVF_"


def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def package_constants(text):
    """Addresses, counter slots and bit positions of the register package, by register name."""
    addresses = {}
    for name, value in re.findall(r"localparam logic \[AddrWidth-1:0\] Addr(\w+) = 12'h([0-9A-F]+);", text):
        addresses[snake(name)] = int(value, 16)
    base = addresses.pop("COUNTER_BASE")
    for name, slot in re.findall(r"localparam int unsigned Slot(\w+) = (\d+);", text):
        addresses[snake(name)] = base + 4 * int(slot)
    bits = {snake(name): int(bit) for name, bit in re.findall(r"unsigned (\w+)Bit = (\d+);", text)}
    shifts = {snake(name): int(bit) for name, bit in re.findall(r"unsigned (\w+)Lsb = (\d+);", text)}
    identity = re.search(r"PvfIdValue = 32'h([0-9A-F_]+);", text)
    return addresses, bits, shifts, int(identity.group(1).replace("_", ""), 16)


def config_defaults(text):
    """Fields of PvfCfgDefault, an array field as one entry per index."""
    body = text[text.index("PvfCfgDefault = '{") :]
    body = body[: body.index("};")]
    defaults = {}
    for name, value in re.findall(r"(\w+): ('\{[^}]*\}|[^,\n]+)", body):
        numbers = [int(sign + digits) for sign, digits in re.findall(r"(-?)\d+'s?d(\d+)", value)]
        if value.startswith("'{"):
            for index, number in enumerate(reversed(numbers)):
                defaults[f"{name}[{index}]"] = number
        else:
            defaults[name] = numbers[0]
    return defaults


def show(value):
    return f"0x{value:X}" if isinstance(value, int) and value >= 0 else str(value)


def field_macro(register, field):
    """REGISTER_FIELD, or REGISTER alone where its name ends with the field's."""
    field = field.upper().replace("[", "").replace("]", "")
    return PREFIX + (register if register.endswith(field) else f"{register}_{field}")


def main():
    text = (ROOT / "doc/pvf_interface.rst").read_text()
    macros = header_macros(ROOT / "sw/lpw_pvf_regs.h")
    package = (ROOT / "rtl/lpw_pvf_control_pkg.sv").read_text()
    addresses, bits, shifts, identity_rtl = package_constants(package)
    defaults = config_defaults((ROOT / "rtl/lpw_pvf_pkg.sv").read_text())
    errors = []
    passed = 0

    def compare(what, actual, expected):
        nonlocal passed
        if actual == expected:
            passed += 1
        else:
            errors.append(f"{what}: {show(actual)} against {show(expected)}")

    rows = list_table_rows(text, "Register map") + list_table_rows(text, "Counters")
    if not rows:
        errors.append("no register rows in the specification")
    registers = set()
    for row in rows:
        names = re.findall(r"``(\w+)``", row[1])
        if not names:
            continue
        register = names[0]
        registers.add(register)
        macro = PREFIX + register
        address = int(row[0], 16)
        if macro not in macros:
            errors.append(f"{register} is missing from the header")
        else:
            compare(f"{register} address, header and specification", evaluate(macros, macro), address)
        compare(f"{register} address, package and specification", addresses.get(register), address)

        contents = row[3] if len(row) > 3 else ""
        fields = re.findall(r"[Bb]its? (\d+)(?::(\d+))? ``(\w+(?:\[\d\])?)``", contents)
        wide = []
        for high, low, field in fields:
            name = field_macro(register, field)
            if not low:
                if name not in macros:
                    errors.append(f"{register}.{field} is missing from the header")
                else:
                    compare(f"{register}.{field} bit in the header", evaluate(macros, name), 1 << int(high))
                compare(f"{register}.{field} bit in the package", bits.get(name[len(PREFIX) :]), int(high))
                continue
            wide.append((int(high), int(low), field))
            for suffix, expected in (("_SHIFT", int(low)), ("_MASK", (1 << (int(high) - int(low) + 1)) - 1)):
                if name + suffix not in macros:
                    errors.append(f"{register}.{field}{suffix.lower()} is missing from the header")
                else:
                    compare(f"{register}.{field}{suffix.lower()}", evaluate(macros, name + suffix), expected)
            if name[len(PREFIX) :] in shifts:
                compare(f"{register}.{field} position in the package", shifts[name[len(PREFIX) :]], int(low))

        # reset values name the wide fields in order
        reset = re.search(r"Reset (-?\d+)(?: and (-?\d+))?\.", contents)
        if reset:
            values = [int(value) for value in reset.groups() if value is not None]
            if len(values) != len(wide):
                errors.append(f"{register}: {len(values)} reset values for {len(wide)} fields")
                continue
            word = 0
            for (high, low, field), value in zip(wide, values):
                word |= (value & ((1 << (high - low + 1)) - 1)) << low
                compare(f"{register}.{field} reset in the package", defaults.get(field), value)
            if f"{macro}_RESET" not in macros:
                errors.append(f"{register} reset value is missing from the header")
            else:
                compare(f"{register} reset value in the header", evaluate(macros, f"{macro}_RESET"), word)

    identity = next(re.match(r"(0x[0-9A-F_]+)", row[3]) for row in rows if "``ID``" in row[1])
    identity = int(identity.group(1).replace("_", ""), 16)
    compare("ID value in the header", evaluate(macros, PREFIX + "ID_VALUE"), identity)
    compare("ID value in the package", identity_rtl, identity)

    # every address and bit of the package is a register or field of the specification
    for register in sorted(set(addresses) - registers):
        errors.append(f"package address {register} is not in the specification")
    for name, bit in bits.items():
        if PREFIX + name not in macros:
            errors.append(f"package bit {name} is missing from the header")
        else:
            compare(f"package bit {name} in the header", evaluate(macros, PREFIX + name), 1 << bit)

    for error in errors:
        print(f"check_pvf_regs: {error}")
    print(f"check_pvf_regs: {passed} passed, {len(errors)} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
