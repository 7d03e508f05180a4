#!/usr/bin/env python3
# ============================================================================
# gen_regs.py
# Register header generator for C and Verilog
# ============================================================================
"""Register headers for C and Verilog, written from the register table."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = "doc/registers.txt"
C_HEADER = "sw/cvh_regs.h"
VERILOG = "rtl/include/cvh_regs.vh"

ACCESS = ("RW", "RO", "W1C", "WC")
PARAMETERS = ("SF_SETS", "TRACKERS", "VICTIMS", "MEM_READS")
BUILD_VALUE = re.compile(r"(log2\()?([A-Z_]+)(?(1)\))$")
RULE = "=" * 76
THIN = "-" * 76


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
class Field:
    def __init__(self, name, msb, lsb, access, reset, meaning, build=None):
        self.name = name
        self.msb = msb
        self.lsb = lsb
        self.access = access
        self.reset = reset
        self.meaning = meaning
        self.build = build

    @property
    def width(self):
        return self.msb - self.lsb + 1

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


class Register:
    def __init__(self, space, name, offset, count, stride):
        self.space = space
        self.name = name
        self.offset = offset
        self.count = count
        self.stride = stride
        self.fields = []

    def mask(self, access=None):
        bits = 0
        for field in self.fields:
            if access is None or field.access == access:
                bits |= field.mask
        return bits

    @property
    def reset(self):
        value = 0
        for field in self.fields:
            value |= field.reset << field.lsb
        return value

    @property
    def from_build(self):
        return any(field.build for field in self.fields)


def fail(line_number, message):
    sys.exit(f"{TABLE}:{line_number}: {message}")


def number(text, line_number):
    try:
        return int(text, 0)
    except ValueError:
        fail(line_number, f"not a number: {text}")


def read_table(path):
    window = None
    registers = {}
    enums = {}
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        columns = line.split(None, 9)
        if len(columns) < 10:
            fail(line_number, "expected ten columns")
        kind, name, offset, count, stride, field, bits, access, value, meaning = columns

        if kind == "window":
            window = (number(offset, line_number), number(count, line_number),
                      number(stride, line_number))
            continue

        if kind == "enum":
            enums.setdefault(name, []).append((field, number(value, line_number), meaning))
            continue

        if kind not in ("global", "slice"):
            fail(line_number, f"unknown kind {kind}")
        if access not in ACCESS:
            fail(line_number, f"unknown access {access}")
        if ":" in bits:
            msb, lsb = (number(part, line_number) for part in bits.split(":"))
        else:
            msb = lsb = number(bits, line_number)
        if not 0 <= lsb <= msb <= 31:
            fail(line_number, f"bad bit range {bits}")

        key = (kind, name)
        if key not in registers:
            register = Register(kind, name, number(offset, line_number),
                                number(count, line_number),
                                0 if stride == "-" else number(stride, line_number))
            if register.offset % 4:
                fail(line_number, f"{name} is not on a 4-byte boundary")
            registers[key] = register
        register = registers[key]

        # Build values are the parameters of cvh_top, fixed only at elaboration
        build = BUILD_VALUE.match(value)
        if build:
            if build.group(2) not in PARAMETERS:
                fail(line_number, f"unknown parameter {build.group(2)}")
            if access != "RO":
                fail(line_number, f"build value of {field} is not read only")
            reset = 0
            build = value
        else:
            reset = number(value, line_number)
            build = None
        new = Field(field, msb, lsb, access, reset, meaning, build)
        if reset >> new.width:
            fail(line_number, f"reset value of {field} does not fit")
        if register.mask() & new.mask:
            fail(line_number, f"{field} overlaps another field of {name}")
        register.fields.append(new)

    if window is None:
        sys.exit(f"{TABLE}: no window row")
    check_overlap([r for r in registers.values() if r.space == "global"], "global")
    check_overlap([r for r in registers.values() if r.space == "slice"], "slice")
    return window, list(registers.values()), enums


def check_overlap(registers, space):
    seen = {}
    for register in registers:
        for index in range(register.count):
            address = register.offset + index * register.stride
            if address in seen:
                sys.exit(f"{TABLE}: {register.name} and {seen[address]} share "
                         f"{space} offset {address:#x}")
            seen[address] = register.name


def enum_title(group):
    return group.replace("ERR_", "Error ").replace("_", " ").lower().capitalize() + " codes"


def plural(name):
    return name + ("ES" if name.endswith("S") else "S")


def enum_width(members):
    return max(1, max(code for _, code, _ in members).bit_length())


# ----------------------------------------------------------------------------
# Output helpers
# ----------------------------------------------------------------------------
def define(prefix, name, value, column=44):
    head = f"{prefix}{name}"
    return f"{head:<{column - 1}} {value}".rstrip()


def verilog_header(window, registers, enums):
    base, count, stride = window
    offset_width = (stride - 1).bit_length()
    lines = [
        "// " + RULE,
        "// cvh_regs.vh",
        f"// Register map, generated by sw/gen_regs.py from {TABLE}",
        "// " + RULE,
        "`ifndef CVH_REGS_VH",
        "`define CVH_REGS_VH",
        "",
        "// " + THIN,
        "// Slice windows",
        "// " + THIN,
        define("`define ", "CVH_SLICE_BASE", f"16'h{base:04X}"),
        define("`define ", "CVH_SLICE_STRIDE", f"16'h{stride:04X}"),
        define("`define ", "CVH_SLICE_COUNT", f"{count}"),
        define("`define ", "CVH_SLICE_OFS_W", f"{offset_width}"),
    ]

    for register in registers:
        global_space = register.space == "global"
        address_width = 16 if global_space else offset_width
        digits = (address_width + 3) // 4
        lines += ["", "// " + THIN, f"// {register.name}", "// " + THIN]
        lines.append(define("`define ", f"CVH_REG_{register.name}",
                            f"{address_width}'h{register.offset:0{digits}X}"))
        if register.count > 1:
            lines.append(define("`define ", f"CVH_REG_{register.name}_STRIDE",
                                f"{address_width}'h{register.stride:0{digits}X}"))
            lines.append(define("`define ", f"CVH_REG_{register.name}_COUNT",
                                f"{register.count}"))
        if register.from_build:
            lines.append(define("`define ", f"CVH_{register.name}_FIXED",
                                f"32'h{register.reset:08X}"))
        else:
            lines.append(define("`define ", f"CVH_{register.name}_RESET",
                                f"32'h{register.reset:08X}"))
        lines.append(define("`define ", f"CVH_{register.name}_MASK",
                            f"32'h{register.mask():08X}"))
        for access in ACCESS:
            bits = register.mask(access)
            if bits:
                lines.append(define("`define ", f"CVH_{register.name}_{access}",
                                    f"32'h{bits:08X}"))
        for field in register.fields:
            name = f"CVH_{register.name}_{field.name}"
            select = f"{field.lsb}" if field.width == 1 else f"{field.msb}:{field.lsb}"
            lines.append(define("`define ", name, select))
            lines.append(define("`define ", f"{name}_LSB", f"{field.lsb}"))
            lines.append(define("`define ", f"{name}_W", f"{field.width}"))

    for group, members in enums.items():
        width = enum_width(members)
        lines += ["", "// " + THIN, f"// {enum_title(group)}", "// " + THIN]
        lines.append(define("`define ", f"CVH_{group}_W", f"{width}"))
        lines.append(define("`define ", f"CVH_{plural(group)}", f"{len(members)}"))
        for member, code, _ in members:
            lines.append(define("`define ", f"CVH_{group}_{member}", f"{width}'d{code}"))

    lines += ["", "`endif", ""]
    return "\n".join(lines)


def c_header(window, registers, enums):
    base, count, stride = window
    lines = [
        "// " + RULE,
        "// cvh_regs.h",
        f"// Register map, generated by sw/gen_regs.py from {TABLE}",
        "// " + RULE,
        "#ifndef CVH_REGS_H",
        "#define CVH_REGS_H",
        "",
        "// " + THIN,
        "// Slice windows",
        "// " + THIN,
        define("#define ", "CVH_SLICE_BASE", f"0x{base:04X}u"),
        define("#define ", "CVH_SLICE_STRIDE", f"0x{stride:04X}u"),
        define("#define ", "CVH_SLICE_COUNT", f"{count}u"),
        define("#define ", "CVH_SLICE_ADDR(k, offset)",
               "(CVH_SLICE_BASE + (k) * CVH_SLICE_STRIDE + (offset))"),
    ]

    for register in registers:
        kinds = sorted({field.access for field in register.fields}, key=ACCESS.index)
        lines += ["", "// " + THIN, f"// {register.name} ({', '.join(kinds)})", "// " + THIN]
        if register.count > 1:
            lines.append(define("#define ", f"CVH_REG_{register.name}(c)",
                                f"(0x{register.offset:04X}u + (c) * 0x{register.stride:02X}u)"))
            lines.append(define("#define ", f"CVH_REG_{register.name}_COUNT",
                                f"{register.count}u"))
        else:
            lines.append(define("#define ", f"CVH_REG_{register.name}",
                                f"0x{register.offset:04X}u"))
        if not register.from_build:
            lines.append(define("#define ", f"CVH_{register.name}_RESET",
                                f"0x{register.reset:08X}u"))
        for field in register.fields:
            name = f"CVH_{register.name}_{field.name}"
            lines.append(define("#define ", f"{name}_SHIFT", f"{field.lsb}u"))
            lines.append(define("#define ", f"{name}_MASK", f"0x{field.mask:08X}u"))

    for group, members in enums.items():
        lines += ["", "// " + THIN, f"// {enum_title(group)}", "// " + THIN]
        for member, code, _ in members:
            lines.append(define("#define ", f"CVH_{group}_{member}", f"{code}u"))

    lines += ["", "#endif", ""]
    return "\n".join(lines)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="compare the committed files with the table")
    args = parser.parse_args()

    window, registers, enums = read_table(ROOT / TABLE)
    outputs = {
        C_HEADER: c_header(window, registers, enums),
        VERILOG: verilog_header(window, registers, enums),
    }

    stale = []
    for name, text in outputs.items():
        path = ROOT / name
        if args.check:
            if not path.exists() or path.read_text() != text:
                stale.append(name)
        else:
            path.write_text(text)
            print(f"wrote {name}")

    if stale:
        for name in stale:
            print(f"{name} differs from {TABLE}, run sw/gen_regs.py")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
