#!/usr/bin/env python3
import configparser
import json
import re
import shutil
import subprocess
import time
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


def drop_aliases(module, flops, registers):
    """Leave out other names of the excluded registers, such as the input port
    of a wrapper instance that reads them, so that no pair asserts them equal."""
    listed = [name for name in flops if excluded(name[5:], "", registers)]
    bits = {bit for name in listed for bit in module["netnames"][name]["bits"]}
    return {name: width for name, width in flops.items()
            if name in listed or not bits.intersection(module["netnames"][name]["bits"])}


def escaped(name):
    return "\\" + name + " "


def condition_wires(module, matters):
    """Wires of the unmutated side that the row's condition names."""
    names = set(re.findall(r"\b([A-Za-z_]\w*)\b", matters))
    return {"gold." + name for name in names if "gold." + name in module["netnames"]}


def excluded(name, register, registers):
    """Whether a register pair is left out of the pairs that must stay equal."""
    if name == register:
        return True
    return any(name == prefix or name.startswith(prefix + "[") for prefix in registers)


def reset_start(state):
    """Harness lines that hold reset in the first cycle and start both sides where state holds.
    They leave the checking block and its first branch open."""
    return [
        "  reg first = 1'b1;",
        "  reg settled = 1'b0;",
        f"  always @(posedge {escaped('in_clk_i')}) first <= 1'b0;",
        f"  always @(posedge {escaped('in_clk_i')}) settled <= {escaped('in_rst_ni')};",
        "  always @* begin",
        "    if (first) begin",
        f"      assume (!{escaped('in_rst_ni')});",
        f"      assume ({state});",
    ]


def harness(ports, flops, register, matters, registers=()):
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
    kept = [name for name in pairs if not excluded(name, register, registers)]
    # Views are compared here as well as through the trigger. The miter lets a
    # gold bit that may be undefined match anything, and the prover is free to
    # take that choice in the steps that induction assumes, so the trigger
    # alone carries no equality from one step to the next.
    views = [name[5:] for name in ports if name.startswith("gold_view_") and "gate_" + name[5:] in ports]
    equal = [(f"gold.{name}", f"gate.{name}") for name in kept] + [(f"gold_{name}", f"gate_{name}")
                                                                   for name in views]
    same = " && ".join(f"{escaped(gold)} == {escaped(gate)}" for gold, gate in equal) or "1'b1"
    # Registers excluded by the list may differ later, but both sides start
    # from one state. Only the mutated reset-value register starts apart.
    start = " && ".join([f"{escaped('gold.' + name)} == {escaped('gate.' + name)}"
                         for name in pairs if name != register] + [same])
    condition = re.sub(r"\b([A-Za-z_]\w*)\b",
                       lambda match: escaped("gold." + match.group(1))
                       if "gold." + match.group(1) in ports else match.group(1), matters)
    # The mutated register holds its own reset value in every reset and in the
    # cycle after it, so its pair is compared only once reset has been off for
    # a cycle.
    lines += reset_start(start) + [
        "    end else begin",
        f"      assert ({same});",
        "    end",
        f"    assert (!{escaped('trigger')});",
    ]
    if register:
        lines += [
            f"    if (!first && settled && {escaped('in_rst_ni')} && ({condition}))",
            f"      assert ({escaped('gold.' + register)} == {escaped('gate.' + register)});",
        ]
    lines += ["  end", "endmodule"]
    return "\n".join(lines) + "\n", len(kept)


def run_sby(folder, mode, depth, script, files, timeout):
    (folder / "proof.sby").write_text(
        f"[options]\nmode {mode}\ndepth {depth}\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n{script}\n"
        "[files]\n" + "".join(f"{name}\n" for name in files)
    )
    try:
        result = subprocess.run(["sby", "-f", "proof.sby"], cwd=folder, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return None
    (folder / "sby.log").write_text(result.stdout + result.stderr)
    return result


def prove_property(folder, design, reads, timeout):
    """Prove the assertions of a harness that instantiates the unmutated RTL."""
    top = design["top"]
    if not yosys(reads[0] + "proc\nmemory -nomap\nmemory_map\nopt_clean\nwrite_rtlil design.il\n",
                 folder, "design.log", timeout):
        return False
    result = run_sby(folder, "prove", design.getint("depth", 2), f"read_rtlil design.il\nprep -top {top}\n",
                     ["design.il"], timeout)
    return result is not None and result.returncode == 0 and "DONE (PASS, rc=0)" in result.stdout


def prove_matched(folder, design, reads, timeout):
    """Prove that the two sides keep every pair of equally named signals equal
    from any state in which the register pairs are equal. Both sides reset
    alike, so this holds from reset as well. Logic behind equal registers is
    merged by structure, so a wide multiplier costs no solver time."""
    unmatched = design.get("unmatched", "").split()
    (folder / "unmatched.txt").write_text("".join(f"{name}\n" for name in unmatched))
    depth = design.getint("depth", 1)
    script = "".join(reads) + (
        "proc\nmemory -nomap -nordff\nmemory_map\nsetattr -mod -set keep_hierarchy 0 *\n"
        "flatten -nocleanup gold gate\nopt_clean\nasync2sync\n"
        "equiv_make -blacklist unmatched.txt gold gate equiv\nhierarchy -top equiv\n"
        f"equiv_struct\nequiv_simple -seq {depth}\nequiv_induct -seq {depth}\nequiv_status -assert\n"
    )
    if not yosys(script, folder, "equiv.log", timeout):
        return False
    return "Equivalence successfully proven!" in (folder / "equiv.log").read_text()


def prove_part(folder, design, config_dir, timeout, in_parts=False):
    top = design["top"]
    files = design["files"].split()
    mode = design.get("mode", "induction")
    register = design.get("register", "")
    matters = design.get("matters", "1'b1")
    registers = design.get("registers", "").split()
    depth = design.getint("depth", 2)

    # Sources beside the configuration, such as a wrapper that feeds the
    # mutated unit from its neighbours, are read on both sides after the RTL.
    extra = design.get("sources", "").split()
    for name in extra:
        shutil.copy(config_dir / name, folder / name)

    # A wrapper may take other parameter values on each side, for example to
    # clear the input fields that the unit never reads on one side only.
    reads = []
    for side in ("gold", "gate"):
        values = design.get("parameters", "").split() + design.get(f"{side}_parameters", "").split()
        parameters = " ".join(f"-G {item}" for item in values)
        sources = " ".join([f"{side}/{name}" for name in files] + extra)
        reads.append(f"read_slang -DSYNTHESIS -I {side}/pkg {parameters} {sources} --top {top}\n"
                     f"rename {top} {side}\n")
    if mode == "property":
        reads[0] = reads[0].replace(f"rename {top} gold\n", "")
        return prove_property(folder, design, reads, timeout)
    if mode == "matched":
        return prove_matched(folder, design, reads, timeout)

    # A part of a proof in parts pairs every register by name, so no flop may
    # be merged into a memory read port, where it would lose its name and
    # start free on each side.
    memory = "memory -nomap -nordff" if registers or in_parts else "memory -nomap"
    script = "".join(reads) + (
        f"proc\n{memory}\nmemory_map\nopt_clean\n"
        "miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter\n"
        "hierarchy -top miter\nopt_clean\nwrite_json miter.json\nwrite_rtlil whole.il\n"
    )
    if not yosys(script, folder, "miter.log", timeout):
        return False
    module = json.loads((folder / "miter.json").read_text())["modules"]["miter"]
    flops = flop_wires(module)
    if register and "gold." + register not in flops:
        return False
    # Every register named for exclusion must exist, so that a renamed
    # register cannot leave the proof unnoticed.
    for name in registers:
        if not any(excluded(wire[5:], "", [name]) for wire in flops if wire.startswith("gold.")):
            return False

    flops = drop_aliases(module, flops, registers)
    exposed = set(flops) | condition_wires(module, matters)
    selection = " ".join(f"miter/w:{name}" for name in sorted(exposed))
    script = (f"read_rtlil whole.il\nhierarchy -top miter\nexpose {selection}\n"
              "write_rtlil miter.il\nwrite_json ports.json\n")
    if not yosys(script, folder, "expose.log", timeout):
        return False
    module = json.loads((folder / "ports.json").read_text())["modules"]["miter"]
    ports = {name: (port["direction"], len(port["bits"])) for name, port in module["ports"].items()}
    text, count = harness(ports, flops, register, matters, registers)
    (folder / "harness.v").write_text(text)
    result = run_sby(folder, "prove", depth,
                     "read_rtlil miter.il\nread_verilog -formal harness.v\nprep -top harness\n",
                     ["miter.il", "harness.v"], timeout)
    if result is None or result.returncode != 0:
        return False
    return "successful proof by k-induction" in result.stdout


def prove(folder, config_path, timeout, only=()):
    """Run the reset proof in folder, which holds gold/ and gate/ copies of rtl/.
    With only, run just the named parts of a proof in parts."""
    config = configparser.ConfigParser()
    config.read(config_path)
    config_dir = Path(config_path).parent
    parts = [name for name in config.sections() if name == "design" or name.startswith("design ")]
    if parts == ["design"] and not only:
        return prove_part(folder, config["design"], config_dir, timeout)
    if not parts or "design" in parts:
        return False
    names = [name.split(None, 1)[1] for name in parts]
    if set(only) - set(names):
        return False

    # A proof in several parts passes only if every part passes, and all of
    # them share the time limit of the row. Each part's result and wall time
    # go to parts.log.
    deadline = time.monotonic() + timeout
    log = folder / "parts.log"
    log.write_text("")
    for name in names:
        if only and name not in only:
            continue
        part = folder / name
        part.mkdir()
        for side in ("gold", "gate"):
            (part / side).symlink_to(folder / side)
        begin = time.monotonic()
        left = deadline - begin
        passed = left > 0 and prove_part(part, config["design " + name], config_dir, left, True)
        with log.open("a") as stream:
            stream.write(f"{name}\t{'pass' if passed else 'fail'}\t{time.monotonic() - begin:.0f} s\n")
        if not passed:
            return False
    return True
