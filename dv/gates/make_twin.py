#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output)\s+(.*\S)\s+(\w+)\s*,?\s*$")
TRACE = re.compile(r"^\s*(logic|\w+_t)\b.*\b(trc_\w+)\b.*;\s*$")
LOCALPARAM = re.compile(r"^\s*localparam\b.*;\s*(//.*)?$")


def split_top(text):
    start = text.index("module sy_dsp\n")
    header_end = text.index("\n);\n", start) + len("\n);\n")
    header = text[start:header_end]
    body = text[header_end:].splitlines()
    return header, body


def parse(text):
    header, body = split_top(text)
    ports = []
    for line in header.splitlines():
        match = PORT.match(line)
        if match:
            ports.append((match.group(1), match.group(2), match.group(3)))
    if not ports:
        raise SystemExit("make_twin: no ports found in the RTL top")
    params = re.findall(r"parameter\s+int\s+unsigned\s+(\w+)\s*=", header)
    localparams = [line for line in body if LOCALPARAM.match(line)]
    traces = []
    for line in body:
        match = TRACE.match(line)
        if match:
            traces.append((line, match.group(2)))
    if not traces:
        raise SystemExit("make_twin: no trace signals found in the RTL top")
    return header, params, ports, localparams, traces


# The twin takes its outputs from the netlist and its trace signals, which the
# commit monitor reads, from an RTL copy that runs beside it. Every output of
# the netlist is compared with the RTL copy in every cycle after reset.
def twin(header, params, ports, localparams, traces):
    lines = ["// Gate-level twin of sy_dsp, written by dv/gates/make_twin.py.", header.rstrip()]
    lines += [""] + localparams + [""]
    lines += [line for line, _ in traces]
    lines += [f"  assign {name} = u_rtl.{name};" for _, name in traces]
    lines.append("")
    for direction, kind, name in ports:
        if direction == "output":
            lines.append(f"  {kind} {name}_rtl;")
    lines.append("")

    overrides = ",\n".join(f"      .{name}({name})" for name in params)
    rtl_ports = ",\n".join(
        f"      .{name}({name}_rtl)" if direction == "output" else f"      .{name}({name})"
        for direction, _, name in ports)
    gate_ports = ",\n".join(f"      .{name}({name})" for _, _, name in ports)
    lines.append(f"  sy_dsp_rtl #(\n{overrides}\n  ) u_rtl (\n{rtl_ports}\n  );\n")
    lines.append(f"  sy_dsp_gates u_gates (\n{gate_ports}\n  );\n")

    # Outputs are compared from the third cycle after reset, once the reset
    # synchronizer has released both copies.
    lines.append("  int unsigned released;")
    lines.append("  always @(posedge clk_i or negedge rst_ni) begin")
    lines.append("    if (!rst_ni) released <= 0;")
    lines.append("    else if (released < 3) released <= released + 1;")
    lines.append("  end")
    lines.append("")
    lines.append("  always @(negedge clk_i) begin")
    lines.append("    if (released == 3) begin")
    for direction, _, name in ports:
        if direction == "output":
            lines.append(f"      if ({name} !== {name}_rtl)")
            lines.append(f"        $error(\"gates: {name} is %h, RTL %h\", {name}, {name}_rtl);")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Gate-level twin of sy_dsp and its file lists")
    parser.add_argument("--rtl-dir", type=Path, required=True)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--cell-models", type=Path, nargs="+", required=True)
    parser.add_argument("--out", type=Path, required=True, help="folder of the gate-level file lists")
    args = parser.parse_args()

    rtl_dir = args.rtl_dir.resolve()
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_text = (rtl_dir / "sy_dsp.sv").read_text()

    (out / "sy_dsp_twin.sv").write_text(twin(*parse(top_text)))
    (out / "sy_dsp_rtl.sv").write_text(top_text.replace("module sy_dsp\n", "module sy_dsp_rtl\n", 1))
    netlist = args.netlist.read_text()
    if "module sy_dsp(" not in netlist:
        raise SystemExit(f"make_twin: {args.netlist} holds no module sy_dsp")
    (out / "sy_dsp_gates.v").write_text(netlist.replace("module sy_dsp(", "module sy_dsp_gates(", 1))

    # FILE LISTS
    sources = ["+define+SY_RTL_TOP=sy_dsp_rtl"]
    for line in (rtl_dir / "sy_dsp.f").read_text().splitlines():
        word = line.strip()
        if not word or word.startswith("//"):
            continue
        if word.startswith("+incdir+"):
            sources.append("+incdir+" + str(rtl_dir / word[len("+incdir+"):]))
        elif word == "sy_dsp.sv":
            sources += [str(out / "sy_dsp_rtl.sv"), str(out / "sy_dsp_twin.sv"), str(out / "sy_dsp_gates.v")]
        else:
            sources.append(str(rtl_dir / word))
    (out / "sy_dsp.f").write_text("\n".join(sources) + "\n")

    models = [str(rtl_dir / line.strip()) for line in (rtl_dir / "sim.f").read_text().splitlines()
              if line.strip() and not line.strip().startswith("//")]
    models += [str(path.resolve()) for path in args.cell_models]
    (out / "sim.f").write_text("\n".join(models) + "\n")
    (out / "builds.mk").write_text((rtl_dir / "builds.mk").read_text())
    return 0


if __name__ == "__main__":
    sys.exit(main())
