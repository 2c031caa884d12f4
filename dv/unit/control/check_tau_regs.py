#!/usr/bin/env python3
"""Compare sw/lpw_tau_regs.h with the register and counter tables of the tau and isolation engine
interface specification, and both with the addresses, bits and reset values of the RTL packages."""

import re
import sys

from check_regs import ROOT, evaluate, header_macros, list_table_rows

PREFIX = "LPW_TAU_"
GROUPS = ("ELECTRON", "MUON", "PHOTON")


def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def number(text):
    """A SystemVerilog or plain literal, with or without a size."""
    match = re.fullmatch(r"(?:\d+)?'([bdh])([0-9A-Fa-f_]+)|(\d+)", text.strip())
    if match.group(3):
        return int(match.group(3))
    return int(match.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(1)])


def package_constants(text):
    """Addresses, counter slots, target group layout and bit positions of the register package."""
    addresses = {}
    for name, value in re.findall(r"localparam logic \[AddrWidth-1:0\] Addr(\w+) = 12'h([0-9A-F]+);", text):
        addresses[snake(name)] = int(value, 16)
    counter_base = addresses.pop("COUNTER_BASE")
    for name, slot in re.findall(r"localparam int unsigned Slot(\w+) = (\d+);", text):
        addresses[snake(name)] = counter_base + 4 * int(slot)

    # target registers: base, group stride and the offsets inside a group
    target_base = addresses.pop("TARGET_BASE")
    stride = int(re.search(r"TargetGroupBytes = (\d+);", text).group(1))
    offsets = {}
    for name in [name for name in addresses if name.startswith("TARGET_")]:
        offsets[name[len("TARGET_") :]] = addresses.pop(name)
    for group in GROUPS:
        for register in offsets:
            addresses[f"{group}_{register}"] = None
    bits = {snake(name): int(bit) for name, bit in re.findall(r"unsigned (\w+)Bit = (\d+);", text)}
    identity = re.search(r"TauIdValue = 32'h([0-9A-F_]+);", text)
    slots = int(re.search(r"CounterSlots = (\d+);", text).group(1))
    present = number(re.search(r"CounterPresent = ([0-9']+h[0-9A-F_]+);", text).group(1))
    writable = re.search(r"SeedTypesWritable = (\w+);", text).group(1)
    return {
        "addresses": addresses,
        "target_base": target_base,
        "stride": stride,
        "offsets": offsets,
        "bits": bits,
        "identity": int(identity.group(1).replace("_", ""), 16),
        "slots": slots,
        "present": present,
        "writable": writable,
    }


def base_package(text):
    """Group indices, type codes, named masks and configuration defaults of the base package."""
    group_pattern = r"int unsigned Target(Electron|Muon|Photon) = (\d+);"
    groups = {snake(name): int(value) for name, value in re.findall(group_pattern, text)}
    types = {snake(name): number(value) for name, value in re.findall(r"\] Type(\w+) = (\d+'d\d+);", text)}
    masks = {name: number(value) for name, value in re.findall(r"logic \[7:0\] (\w+) = (8'b[01_]+);", text)}

    body = text[text.index("TauCfgDefault = '{") :]
    body = body[: body.index("};")]
    nested = body.index("target:")
    field_pattern = r"(\w+): (\d+'[bdh][0-9A-Fa-f_]+)"
    defaults = {name: number(value) for name, value in re.findall(field_pattern, body[:nested])}
    for group, fields in re.findall(r"Target(\w+): '\{([^}]*)\}", body[nested:]):
        for name, value in re.findall(field_pattern, fields):
            defaults[f"{snake(group)}.{name}"] = number(value)
    return groups, types, masks, defaults


def show(value):
    return f"0x{value:X}" if isinstance(value, int) and value >= 0 else str(value)


def group_of(register):
    return next((group for group in GROUPS if register.startswith(group + "_")), None)


def field_macro(register, field):
    """TARGET_FIELD in a target group, else REGISTER_FIELD, or REGISTER alone where its name ends
    with the field's."""
    field = field.upper()
    if group_of(register):
        return f"{PREFIX}TARGET_{field}"
    return PREFIX + (register if register.endswith(field) else f"{register}_{field}")


def main():
    text = (ROOT / "doc/tau_interface.rst").read_text()
    macros = header_macros(ROOT / "sw/lpw_tau_regs.h")
    package = package_constants((ROOT / "rtl/lpw_tau_control_pkg.sv").read_text())
    groups, types, masks, defaults = base_package((ROOT / "rtl/lpw_tau_pkg.sv").read_text())
    errors = []
    passed = 0

    def compare(what, actual, expected):
        nonlocal passed
        if actual == expected:
            passed += 1
        else:
            errors.append(f"{what}: {show(actual)} against {show(expected)}")

    def header(what, name, expected, argument=None):
        if name not in macros:
            errors.append(f"{what} is missing from the header")
        else:
            compare(f"{what} in the header", evaluate(macros, name, argument), expected)

    def package_address(register):
        group = group_of(register)
        if group is None:
            return package["addresses"].get(register)
        offset = package["offsets"].get(register[len(group) + 1 :])
        if offset is None or group not in groups:
            return None
        return package["target_base"] + package["stride"] * groups[group] + offset

    rows = list_table_rows(text, "Register map") + list_table_rows(text, "Counters")
    if not rows:
        errors.append("no register rows in the specification")
    registers = set()
    counters = 0
    for row in rows:
        names = re.findall(r"``(\w+)``", row[1])
        if not names:
            continue
        register = names[0]
        registers.add(register)
        address = int(row[0], 16)
        counters += address >= 0x100
        header(f"{register} address", PREFIX + register, address)
        compare(f"{register} address in the package", package_address(register), address)

        contents = row[3] if len(row) > 3 else ""
        wide = []
        for high, low, field in re.findall(r"[Bb]its? (\d+)(?::(\d+))? ``(\w+)``", contents):
            name = field_macro(register, field)
            if not low:
                header(f"{register}.{field} bit", name, 1 << int(high))
                bit = package["bits"].get(name[len(PREFIX) :])
                compare(f"{register}.{field} bit in the package", bit, int(high))
                continue
            wide.append((int(high), int(low), field))
            header(f"{register}.{field} shift", name + "_SHIFT", int(low))
            header(f"{register}.{field} mask", name + "_MASK", (1 << (int(high) - int(low) + 1)) - 1)

        # a decimal reset is the value of the one wide field, a hexadecimal one the whole register
        decimal = re.search(r"Reset (\d+)", contents)
        register_value = re.search(r"resets to (0x[0-9A-F_]+)", contents)
        if not (decimal or register_value):
            continue
        if len(wide) != 1:
            errors.append(f"{register}: a reset value for {len(wide)} wide fields")
            continue
        high, low, field = wide[0]
        if decimal:
            word = int(decimal.group(1)) << low
            if re.search(r"Reset \d+ with ``enable`` set", contents):
                word |= 1 << package["bits"].get("TARGET_ENABLE", 0)
        else:
            word = int(register_value.group(1).replace("_", ""), 16)
        header(f"{register} reset value", f"{PREFIX}{register}_RESET", word)

        # every configuration field holds its register's bits from bit 0 up, enable at its own bit
        group = group_of(register)
        key = f"{group}.{field}" if group else field
        if key not in defaults:
            errors.append(f"{register}.{field} has no reset value in the package")
            continue
        compare(f"{register}.{field} reset in the package", defaults[key], word & ((1 << (high + 1)) - 1))
        if group and field == "pt":
            enabled = word >> package["bits"]["TARGET_ENABLE"] & 1
            compare(f"{register}.enable reset in the package", defaults.get(f"{group}.enable"), enabled)

    identity = next(re.match(r"(0x[0-9A-F_]+)", row[3]) for row in rows if "``ID``" in row[1])
    identity = int(identity.group(1).replace("_", ""), 16)
    header("ID value", PREFIX + "ID_VALUE", identity)
    compare("ID value in the package", package["identity"], identity)

    # the target group macros against the electron, muon and photon rows
    header("target group stride", PREFIX + "TARGET_STRIDE", package["stride"])
    for group in GROUPS:
        header(f"{group} group index", f"{PREFIX}TARGET_{group}", groups.get(group))
        if f"{PREFIX}TARGET_{group}" not in macros:
            continue
        index = evaluate(macros, f"{PREFIX}TARGET_{group}")
        for register in package["offsets"]:
            if f"{group}_{register}" in registers:
                expected = int(next(row[0] for row in rows if f"``{group}_{register}``" in row[1]), 16)
                header(f"TARGET_{register}({group})", f"{PREFIX}TARGET_{register}", expected, index)

    # seed type mask and type codes
    if PREFIX + "SEED_TYPES_SHIFT" in macros and PREFIX + "SEED_TYPES_MASK" in macros:
        mask = evaluate(macros, PREFIX + "SEED_TYPES_MASK") << evaluate(macros, PREFIX + "SEED_TYPES_SHIFT")
        compare("SEED_TYPES writable bits against the package", mask, masks.get(package["writable"]))
    else:
        errors.append("SEED_TYPES shift or mask is missing from the header")
    for name, code in types.items():
        header(f"type {name}", f"{PREFIX}TYPE_{name}", code)
        header(f"seed type bit of {name}", PREFIX + "SEED_TYPE", 1 << code, code)

    # counter slots: every slot has a row, and only SNAPSHOT_SEQ is not a counter
    compare("counter rows against the package slots", counters, package["slots"])
    snapshot_slot = (package["addresses"].get("SNAPSHOT_SEQ", 0) - 0x100) // 4
    counter_mask = ((1 << package["slots"]) - 1) & ~(1 << snapshot_slot)
    compare("counter slots present", package["present"], counter_mask)

    # every address and bit of the package is a register or field of the specification
    for register in sorted(set(package["addresses"]) - registers):
        errors.append(f"package address {register} is not in the specification")
    for name, bit in package["bits"].items():
        header(f"package bit {name}", PREFIX + name, 1 << bit)

    for error in errors:
        print(f"check_tau_regs: {error}")
    print(f"check_tau_regs: {passed} passed, {len(errors)} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
