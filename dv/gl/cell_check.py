#!/usr/bin/env python3
# ============================================================================
# cell_check.py
# Liberty cell functions against the platform cell models
# ============================================================================
import argparse
import pathlib
import re
import sys

CELL = re.compile(r"^\s*(\w+_ASAP7_75t_R)\s", re.M)
MODULE = re.compile(r"^module\s+(\w+)\((.*?)\);(.*?)^endmodule", re.M | re.S)
FLOP_PINS = {"inputs": ["CLK", "D"], "outputs": [["Q"], ["QN"]]}
STEPS = 64


def liberty_modules(text):
    modules = {}
    for name, _, body in MODULE.findall(text):
        inputs = re.findall(r"^\s*input\s+(\w+);", body, re.M)
        outputs = re.findall(r"^\s*output\s+(\w+);", body, re.M)
        sequential = re.search(r"^\s*(always|reg)\b", body, re.M) is not None
        modules[name] = (inputs, outputs, sequential, body)
    return modules


def instance(kind, name, pins):
    return f"  {kind} {name} ({', '.join(f'.{pin}({net})' for pin, net in pins)});"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="mapped netlist whose cell types are checked")
    parser.add_argument("models", help="write_verilog output of the liberty cells")
    parser.add_argument("out", help="testbench to write")
    arguments = parser.parse_args()

    used = sorted(set(CELL.findall(pathlib.Path(arguments.netlist).read_text())))
    if not used:
        sys.exit(f"error: no ASAP7 cells in {arguments.netlist}")
    text = pathlib.Path(arguments.models).read_text()
    modules = liberty_modules(text)
    missing = [name for name in used if name not in modules]
    if missing:
        sys.exit(f"error: no liberty function for {' '.join(missing)}")

    # Liberty models under their own names
    renamed = MODULE.sub(lambda m: m.group(0).replace(f"module {m.group(1)}(", f"module lib_{m.group(1)}(", 1),
                         text)
    declarations = []
    instances = []
    steps = []
    for index, name in enumerate(used):
        inputs, outputs, sequential, _ = modules[name]
        stimulus = f"in_{index}"
        width = max(len(inputs), 1)
        declarations.append(f"  reg  [{width - 1}:0] {stimulus};")
        declarations.append(f"  wire [{len(outputs) - 1}:0] ref_{index};")
        declarations.append(f"  wire [{len(outputs) - 1}:0] lib_{index};")
        pins = [(pin, f"{stimulus}[{bit}]") for bit, pin in enumerate(inputs)]
        for kind, prefix in ((name, "ref"), (f"lib_{name}", "lib")):
            connections = pins + [(pin, f"{prefix}_{index}[{bit}]") for bit, pin in enumerate(outputs)]
            instances.append(instance(kind, f"u_{prefix}_{index}", connections))
        compare = (f"if (ref_{index} !== lib_{index}) begin errors = errors + 1; "
                   f"$display(\"MISMATCH {name} in %b platform %b liberty %b\", {stimulus}, ref_{index}, "
                   f"lib_{index}); end checks = checks + 1;")
        steps.append(f"    // {name}")
        if not sequential:
            steps.append(f"    for (value = 0; value < {2 ** len(inputs)}; value = value + 1) begin")
            steps.append(f"      {stimulus} = value; #1;")
            steps.append(f"      {compare}")
            steps.append("    end")
            continue

        # Flops and latches are clocked with random data, and the outputs are
        # compared after every clock and data change once both models have
        # taken a value.
        if inputs != FLOP_PINS["inputs"] or outputs not in FLOP_PINS["outputs"]:
            sys.exit(f"error: sequential cell {name} has pins the check does not drive")
        clock = f"{stimulus}[{inputs.index('CLK')}]"
        data = f"{stimulus}[{inputs.index('D')}]"
        steps.append(f"    {stimulus} = 0; #1;")
        steps.append(f"    for (value = 0; value < {STEPS}; value = value + 1) begin")
        steps.append(f"      {data} = $random(seed); #1;")
        steps.append(f"      if (value > 1) begin {compare} end")
        steps.append(f"      {clock} = ~{clock}; #1;")
        steps.append(f"      if (value > 1) begin {compare} end")
        steps.append("    end")

    bench = [
        "// ============================================================================",
        "// tb_cells.v",
        "// Cell check, written by dv/gl/cell_check.py",
        "// ============================================================================",
        "`timescale 1ns / 1ps",
        "",
        renamed.strip(),
        "",
        "module tb_cells;",
        "",
        "  integer value;",
        "  integer checks;",
        "  integer errors;",
        "  integer seed;",
        *declarations,
        "",
        *instances,
        "",
        "  initial begin",
        "    checks = 0;",
        "    errors = 0;",
        "    seed   = 11;",
        *steps,
        f"    $display(\"cells: {len(used)} types, %0d comparisons, %0d mismatches\", checks, errors);",
        "    if (errors == 0 && checks > 0) $display(\"RESULT PASS\");",
        "    else $display(\"RESULT FAIL\");",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    pathlib.Path(arguments.out).write_text("\n".join(bench) + "\n")
    print(f"cell check: {len(used)} cell types")


if __name__ == "__main__":
    main()
