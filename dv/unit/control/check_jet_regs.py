#!/usr/bin/env python3
"""Compare sw/lpw_jet_regs.h with the register and counter tables of the jet finder interface
specification, and both with the addresses, bits and reset values of the RTL packages."""

import re
import sys

from check_regs import ROOT, evaluate, header_macros, list_table_rows

PREFIX = "LPW_JET_"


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
    identity = re.search(r"JetIdValue = 32'h([0-9A-F_]+);", text)
    return addresses, bits, int(identity.group(1).replace("_", ""), 16)


def config_defaults(text):
    """Fields of JetCfgDefault by name."""
    body = text[text.index("JetCfgDefault = '{") :]
    body = body[: body.index("};")]
    return {name: int(value) for name, value in re.findall(r"(\w+): \d+'d(\d+)", body)}


def show(value):
    return f"0x{value:X}" if isinstance(value, int) and value >= 0 else str(value)


def field_macro(register, field):
    """REGISTER_FIELD, or REGISTER alone where its name ends with the field's."""
    field = field.upper()
    return PREFIX + (register if register.endswith(field) else f"{register}_{field}")


def main():
    text = (ROOT / "doc/jet_interface.rst").read_text()
    macros = header_macros(ROOT / "sw/lpw_jet_regs.h")
    addresses, bits, identity_rtl = package_constants((ROOT / "rtl/lpw_jet_control_pkg.sv").read_text())
    defaults = config_defaults((ROOT / "rtl/lpw_jet_pkg.sv").read_text())
    errors = []
    passed = 0

    def compare(what, actual, expected):
        nonlocal passed
        if actual == expected:
            passed += 1
        else:
            errors.append(f"{what}: {show(actual)} against {show(expected)}")

    def header(what, name, expected):
        if name not in macros:
            errors.append(f"{what} is missing from the header")
        else:
            compare(f"{what} in the header", evaluate(macros, name), expected)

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
        address = int(row[0], 16)
        header(f"{register} address", PREFIX + register, address)
        compare(f"{register} address in the package", addresses.get(register), address)

        contents = row[3] if len(row) > 3 else ""
        wide = []
        for high, low, field in re.findall(r"[Bb]its? (\d+)(?::(\d+))? ``(\w+)``", contents):
            name = field_macro(register, field)
            if not low:
                header(f"{register}.{field} bit", name, 1 << int(high))
                compare(f"{register}.{field} bit in the package", bits.get(name[len(PREFIX) :]), int(high))
                continue
            wide.append(field)
            header(f"{register}.{field} shift", name + "_SHIFT", int(low))
            header(f"{register}.{field} mask", name + "_MASK", (1 << (int(high) - int(low) + 1)) - 1)

        # a staged register holds one field, and its reset value leads the sentence
        reset = re.search(r"Reset (\d+)", contents)
        if reset:
            if len(wide) != 1:
                errors.append(f"{register}: a reset value for {len(wide)} fields")
                continue
            value = int(reset.group(1))
            compare(f"{register}.{wide[0]} reset in the package", defaults.get(wide[0]), value)
            header(f"{register} reset value", f"{PREFIX}{register}_RESET", value)

    identity = next(re.match(r"(0x[0-9A-F_]+)", row[3]) for row in rows if "``ID``" in row[1])
    identity = int(identity.group(1).replace("_", ""), 16)
    header("ID value", PREFIX + "ID_VALUE", identity)
    compare("ID value in the package", identity_rtl, identity)

    # every address and bit of the package is a register or field of the specification
    for register in sorted(set(addresses) - registers):
        errors.append(f"package address {register} is not in the specification")
    for name, bit in bits.items():
        header(f"package bit {name}", PREFIX + name, 1 << bit)

    for error in errors:
        print(f"check_jet_regs: {error}")
    print(f"check_jet_regs: {passed} passed, {len(errors)} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
