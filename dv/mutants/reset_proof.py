#!/usr/bin/env python3
import configparser
import json
import re
import shutil
import subprocess
from pathlib import Path

# A fault in a reset value is invisible to eqy, which compares matched
# registers from any state. These rows are proved from reset instead: the
# unmutated and mutated designs run side by side on the same inputs, every
# register pair but the mutated one stays equal, the mutated pair is equal
# whenever the row's condition holds, and the outputs never differ.

FLOP_TYPES = re.compile(r"^\$(a?l?dffe?|adffe?|sdffc?e?|dffsre?|aldffe?)$")


def yosys(script, folder, log, timeout):
    (folder / log).with_suffix(".ys").write_text(script)
    try:
        result = subprocess.run(["yosys", "-q", "-l", log, "-s", Path(log).with_suffix(".ys").name],
                                cwd=folder, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0


def flop_wires(module):
    """Names of the wires of one side that hold register state, with widths."""
    q_bits = set()
    for cell in module["cells"].values():
        if FLOP_TYPES.match(cell["type"]):
            q_bits.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
    wires = {}
    for name, net in module["netnames"].items():
        bits = net["bits"]
        if name.startswith(("gold.", "gate.")) and bits and all(bit in q_bits for bit in bits):
            wires[name] = len(bits)
    return wires


def escaped(name):
    return "\\" + name + " "


def condition_wires(module, matters):
    """Wires of the unmutated side that the row's condition names."""
    names = set(re.findall(r"\b([A-Za-z_]\w*)\b", matters))
    return {"gold." + name for name in names if "gold." + name in module["netnames"]}


def harness(ports, flops, register, matters, bounded=False, settles=False):
    inputs = [(name, width) for name, (direction, width) in ports.items() if direction == "input"]
    lines = ["module harness ("]
    lines.append(",\n".join(f"    input [{width - 1}:0] {escaped(name)}" for name, width in inputs))
    lines.append(");")
    for name, (direction, width) in ports.items():
        if direction == "output":
            lines.append(f"  wire [{width - 1}:0] {escaped(name)};")
    lines.append("  miter u_miter (")
    lines.append(",\n".join(f"      .{escaped(name)}({escaped(name)})" for name in ports))
    lines.append("  );")

    pairs = [name[5:] for name in flops if name.startswith("gold.") and "gate." + name[5:] in flops]
    kept = [name for name in pairs if name != register]
    same = " && ".join(f"{escaped('gold.' + name)} == {escaped('gate.' + name)}" for name in kept) or "1'b1"
    if bounded:
        # Both sides start in reset from one state, but for the mutated
        # register, and from then on the outputs are compared. With settles,
        # every register pair must also be equal once reset has been off for a
        # cycle.
        every = " && ".join(f"{escaped('gold.' + name)} == {escaped('gate.' + name)}" for name in pairs) or "1'b1"
        lines += [
            "  reg first = 1'b1;",
            "  reg settled = 1'b0;",
            f"  always @(posedge {escaped('in_clk_i')}) first <= 1'b0;",
            f"  always @(posedge {escaped('in_clk_i')}) settled <= {escaped('in_rst_ni')};",
            "  always @* begin",
            "    if (first) begin",
            f"      assume (!{escaped('in_rst_ni')});",
            f"      assume ({same});",
            "    end",
            f"    assert (!{escaped('trigger')});",
        ]
        if settles:
            lines.append(f"    if (!first && settled && {escaped('in_rst_ni')}) assert ({every});")
        lines += ["  end", "endmodule"]
        return "\n".join(lines) + "\n", len(pairs)
    condition = re.sub(r"\b([A-Za-z_]\w*)\b",
                       lambda match: escaped("gold." + match.group(1))
                       if "gold." + match.group(1) in ports else match.group(1), matters)
    # The mutated register holds its own reset value in every reset and in the
    # cycle after it, so its pair is compared only once reset has been off for
    # a cycle.
    lines += [
        "  reg first = 1'b1;",
        "  reg settled = 1'b0;",
        f"  always @(posedge {escaped('in_clk_i')}) first <= 1'b0;",
        f"  always @(posedge {escaped('in_clk_i')}) settled <= {escaped('in_rst_ni')};",
        "  always @* begin",
        "    if (first) begin",
        f"      assume (!{escaped('in_rst_ni')});",
        f"      assume ({same});",
        "    end else begin",
        f"      assert ({same});",
        "    end",
        f"    assert (!{escaped('trigger')});",
        f"    if (!first && settled && {escaped('in_rst_ni')} && ({condition}))",
        f"      assert ({escaped('gold.' + register)} == {escaped('gate.' + register)});",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n", len(kept)


def prove(folder, config_path, timeout):
    """Run the reset proof in folder, which holds gold/ and gate/ copies of rtl/."""
    config = configparser.ConfigParser()
    config.read(config_path)
    design = config["design"]
    top = design["top"]
    files = design["files"].split()
    parameters = " ".join(f"-G {item}" for item in design.get("parameters", "").split())
    bounded = design.get("mode", "induction") == "bounded"
    settles = design.getboolean("settles", False)
    register = design.get("register", "")
    matters = design.get("matters", "1'b1")
    depth = design.getint("depth", 2)

    # Sources beside the configuration, such as a wrapper that feeds the
    # mutated unit from its neighbours, are read on both sides after the RTL.
    extra = design.get("sources", "").split()
    for name in extra:
        shutil.copy(Path(config_path).parent / name, folder / name)

    reads = []
    for side in ("gold", "gate"):
        sources = " ".join([f"{side}/{name}" for name in files] + extra)
        reads.append(f"read_slang -DSYNTHESIS -I {side}/pkg {parameters} {sources} --top {top}\n"
                     f"rename {top} {side}\n")
    script = "".join(reads) + (
        "proc\nmemory -nomap\nmemory_map\nopt_clean\n"
        "miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter\n"
        "hierarchy -top miter\nopt_clean\nwrite_json miter.json\n"
    )
    if not yosys(script, folder, "miter.log", timeout):
        return False
    module = json.loads((folder / "miter.json").read_text())["modules"]["miter"]
    flops = flop_wires(module)
    if not bounded and "gold." + register not in flops:
        return False

    exposed = set(flops) | condition_wires(module, matters)
    selection = " ".join(f"miter/w:{name}" for name in sorted(exposed))
    script = "".join(reads) + (
        "proc\nmemory -nomap\nmemory_map\nopt_clean\n"
        "miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter\n"
        f"hierarchy -top miter\nopt_clean\nexpose {selection}\n"
        "write_rtlil miter.il\nwrite_json ports.json\n"
    )
    if not yosys(script, folder, "expose.log", timeout):
        return False
    module = json.loads((folder / "ports.json").read_text())["modules"]["miter"]
    ports = {name: (port["direction"], len(port["bits"])) for name, port in module["ports"].items()}
    text, count = harness(ports, flops, register, matters, bounded, settles)
    (folder / "harness.v").write_text(text)
    (folder / "proof.sby").write_text(
        f"[options]\nmode {'bmc' if bounded else 'prove'}\n"
        f"depth {depth}\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n"
        "read_rtlil miter.il\nread_verilog -formal harness.v\nprep -top harness\n\n"
        "[files]\nmiter.il\nharness.v\n"
    )
    try:
        result = subprocess.run(["sby", "-f", "proof.sby"], cwd=folder, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False
    (folder / "sby.log").write_text(result.stdout + result.stderr)
    if bounded:
        return result.returncode == 0 and "DONE (PASS, rc=0)" in result.stdout
    return result.returncode == 0 and "successful proof by k-induction" in result.stdout
