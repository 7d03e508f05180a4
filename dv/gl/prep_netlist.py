#!/usr/bin/env python3
# ============================================================================
# prep_netlist.py
# Slice netlist and macro models for simulation
# ============================================================================
import argparse
import pathlib
import re
import sys

MACRO = re.compile(r"^\s*(fakeram7|fakeregfile)_(\d+)x(\d+)\s+\S+\s*\(", re.M)
HEADER = re.compile(r"^module\s+cvh_slice\s*\((.*?)\);", re.M | re.S)
MODEL = {"fakeram7": "cvh_gl_fakeram", "fakeregfile": "cvh_gl_fakeregfile"}


def macro_models(netlist):
    lines = [
        "// ============================================================================",
        "// cvh_gl_macros.v",
        "// Macro names of the slice netlist, written by dv/gl/prep_netlist.py",
        "// ============================================================================",
    ]
    found = sorted(set(MACRO.findall(netlist)), key=lambda m: (m[0], int(m[1]), int(m[2])))
    for kind, depth, width in found:
        ports = ("clk, ce_in, we_in, addr_in, wd_in, rd_out" if kind == "fakeram7" else
                 "rclk, wclk, wen_in, waddr_in, wdata_in, wmask_in, ren_in, raddr_in, rdata_out")
        address = (int(depth) - 1).bit_length()
        lines.append("")
        lines.append(f"module {kind}_{depth}x{width} (")
        lines.append("    " + ports)
        lines.append(");")
        if kind == "fakeram7":
            lines.append("  input wire clk, ce_in, we_in;")
            lines.append(f"  input wire [{address - 1}:0] addr_in;")
            lines.append(f"  input wire [{int(width) - 1}:0] wd_in;")
            lines.append(f"  output wire [{int(width) - 1}:0] rd_out;")
        else:
            lines.append("  input wire rclk, wclk, wen_in, ren_in;")
            lines.append(f"  input wire [{address - 1}:0] waddr_in, raddr_in;")
            lines.append(f"  input wire [{int(width) - 1}:0] wdata_in, wmask_in;")
            lines.append(f"  output wire [{int(width) - 1}:0] rdata_out;")
        lines.append("")
        lines.append(f"  {MODEL[kind]} #(")
        lines.append(f"      .DEPTH ({depth}),")
        lines.append(f"      .WIDTH ({width}),")
        lines.append(f"      .ADDR_W({address})")
        lines.append("  ) u_model (")
        names = [name.strip() for name in ports.split(",")]
        lines.append(",\n".join(f"      .{name}({name})" for name in names))
        lines.append("  );")
        lines.append("")
        lines.append("endmodule")
    return "\n".join(lines) + "\n", [f"{k}_{d}x{w}" for k, d, w in found]


def top_copy(text, slices):
    """cvh_top with the chosen slice instances taken by the netlist module"""
    start = text.find("      cvh_slice #(")
    end = text.find("\n      );\n", start)
    if start < 0 or end < 0:
        sys.exit("error: no slice instance found in the top level")
    end += len("\n      );\n")
    instance = text[start:end]
    picked = [int(k) for k in slices.split(",")]
    condition = " || ".join(f"(k == {k})" for k in picked)
    indent = lambda block: "".join("  " + line if line.strip() else line for line in block.splitlines(True))
    wrapped = (f"      if ({condition}) begin : g_gl\n"
               + indent(instance.replace("cvh_slice #(", "cvh_slice_gl #(", 1))
               + "      end else begin : g_rtl\n"
               + indent(instance)
               + "      end\n")
    return ("// Top level with netlist slices, written by dv/gl/prep_netlist.py\n"
            + text[:start] + wrapped + text[end:])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--param", action="append", default=[],
                        help="NAME=VALUE the netlist was synthesized at")
    parser.add_argument("--top", help="cvh_top source to copy with netlist slices")
    parser.add_argument("--slices", default="0,1,2,3,4,5,6,7", help="slices that take the netlist")
    arguments = parser.parse_args()

    text = pathlib.Path(arguments.netlist).read_text()
    out = pathlib.Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)

    header = HEADER.search(text)
    if not header:
        sys.exit(f"error: no module cvh_slice in {arguments.netlist}")
    if len(re.findall(r"^module\s", text, re.M)) != 1:
        sys.exit(f"error: {arguments.netlist} holds more than one module")

    # The top level overrides the slice parameters, which the mapped module no
    # longer has. They are declared again, and any value other than the one
    # the netlist was mapped at stops the simulation at time zero.
    params = [item.split("=", 1) for item in arguments.param]
    items = ["", "  // Configuration the netlist was mapped at"]
    for name, value in params:
        items.append(f"  parameter {name} = {value};")
    if params:
        mismatch = " || ".join(f"({name} != {value})" for name, value in params)
        setting = ", ".join(f"{name}={value}" for name, value in params)
        items.append("  initial begin")
        items.append(f"    if ({mismatch}) begin")
        items.append(f"      $fatal(1, \"slice netlist mapped at {setting}, parameters differ\");")
        items.append("    end")
        items.append("  end")
    body = text[:header.start()] + f"module cvh_slice_gl({header.group(1)});" + "\n".join(items) \
        + text[header.end():]
    (out / "cvh_slice_gl.v").write_text(
        "// Slice netlist with its configuration, written by dv/gl/prep_netlist.py\n" + body)

    if arguments.top:
        (out / "cvh_top.v").write_text(top_copy(pathlib.Path(arguments.top).read_text(), arguments.slices))

    models, names = macro_models(text)
    (out / "cvh_gl_macros.v").write_text(models)
    cells = sorted(set(re.findall(r"^\s*(\w+_ASAP7_75t_R)\s", text, re.M)))
    kind = f"{len(cells)} cell types" if cells else "gates and flops"
    print(f"{arguments.netlist}: {kind}, macros {' '.join(names) if names else 'none'}")


if __name__ == "__main__":
    main()
