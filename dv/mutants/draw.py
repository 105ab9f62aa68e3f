#!/usr/bin/env python3
import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test"]

UNIT_DIRS = ["fetch", "decode", "scalar", "vector", "mem", "ctrl"]

# Test run against a mutant of each file, until a row is given a closer one
FILE_TEST = {
    "sy_fetch": "loops",
    "sy_fetch_align": "branch",
    "sy_fetch_itcm": "dma_check",
    "sy_fetch_loop": "loops",
    "sy_fetch_loop_state": "loops",
    "sy_fetch_lookup": "loops",
    "sy_fetch_pa": "loops",
    "sy_fetch_predecode": "loops",
    "sy_fetch_queue": "loops",
    "sy_loop_buffer": "loops",
    "sy_decode": "illegal",
    "sy_dispatch": "illegal",
    "sy_scalar_rf": "salu",
    "sy_pred_rf": "predication",
    "sy_salu": "salu",
    "sy_branch": "branch",
    "sy_sls": "scalar_mem",
    "sy_axi_master": "axi_master",
    "sy_vcap": "vls",
    "sy_vq": "vmac",
    "sy_vissue": "valu",
    "sy_valu": "valu",
    "sy_valu_adder": "valu",
    "sy_valu_decode": "valu",
    "sy_valu_word": "valu",
    "sy_vperm": "vperm",
    "sy_vmac": "vmac",
    "sy_vlsu": "vls",
    "sy_dtcm": "vls",
    "sy_tcm_bank": "scalar_mem",
    "sy_dma_slave": "dma_check",
    "sy_dma_fifo": "dma_check",
    "sy_ctrl": "interrupts",
}

# A line is control logic when the signal it assigns, or for an if or case line
# any name in its condition, contains one of these words. Every other line that
# an operator below applies to is datapath.
CONTROL_WORDS = re.compile(
    r"state|valid|ready|stall|flush|grant|gnt|req|sel|cnt|count|ptr|busy|"
    r"full|empty|push|pop|ack|halt|pend|hold",
    re.IGNORECASE,
)

IDENT = re.compile(r"[A-Za-z_]\w*")
ASSIGN = re.compile(r"^\s*(?:[\w']+\s*:\s*)?([A-Za-z_][\w.]*)(?:\s*\[[^\]]*\])*\s*(?:<=|=(?!=))")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?(if|case[zx]?)\s*\(")
IF_CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?if\s*\(")
LITERAL = re.compile(r"(\d+)?'([bBhHdD])([0-9a-fA-F_]+)|'([01])\b|(?<![\w'])(\d+)\b")


# OPERATORS
# Each operator acts on the first match outside part-selects and cast widths,
# so that no mutant changes a declared width.
def mask_casts(masked):
    for tick in range(len(masked) - 1, 0, -1):
        if masked[tick] != "'" or masked[tick + 1 : tick + 2] != ["("]:
            continue
        if masked[tick - 1] == ")":
            depth = 0
            for pos in range(tick - 1, -1, -1):
                depth += {")": 1, "(": -1}.get(masked[pos], 0)
                if depth == 0:
                    masked[pos + 1 : tick - 1] = "#" * (tick - 2 - pos)
                    break
        else:
            pos = tick
            while pos > 0 and (masked[pos - 1].isalnum() or masked[pos - 1] == "_"):
                pos -= 1
            masked[pos:tick] = "#" * (tick - pos)
    return masked


def mask_ranges(code, everywhere=False):
    masked = list(code)
    opens = []
    for pos, char in enumerate(code):
        if char == "[":
            opens.append(pos)
        elif char == "]" and opens:
            start = opens.pop()
            if everywhere or ":" in code[start:pos]:
                masked[start + 1 : pos] = "#" * (pos - start - 1)
    return "".join(mask_casts(masked))


def binary(symbol, others):
    # The symbol must follow an operand and not be part of a longer operator.
    return re.compile(r"(?<=[\w)\]}])(\s*)" + re.escape(symbol) + r"(?![" + others + r"])")


def replace_first(pattern, replacement):
    def apply(code):
        match = pattern.search(mask_ranges(code))
        if not match:
            return None
        return code[: match.start()] + match.expand(replacement) + code[match.end() :]

    return apply


def increment_literal(code):
    match = LITERAL.search(mask_ranges(code, everywhere=True))
    if not match:
        return None
    size, base, digits, fill, plain = match.groups()
    if fill is not None:
        text = "'1" if fill == "0" else "'0"
    elif plain is not None:
        text = str(int(plain) + 1)
    else:
        radix = {"b": 2, "h": 16, "d": 10}[base.lower()]
        value = int(digits.replace("_", ""), radix) + 1
        if size:
            value %= 1 << int(size)
        text = f"{size or ''}'{base}{format(value, {2: 'b', 16: 'x', 10: 'd'}[radix])}"
    return code[: match.start()] + text + code[match.end() :]


def negate_condition(code):
    match = IF_CONDITION.search(code)
    if not match:
        return None
    start = match.end()
    depth = 1
    for pos in range(start, len(code)):
        depth += code[pos] == "("
        depth -= code[pos] == ")"
        if depth == 0:
            return code[:start] + "!(" + code[start:pos] + ")" + code[pos:]
    return None


OPERATORS = [
    replace_first(re.compile(r"(?<![=!])==(?!=)"), "!="),
    replace_first(re.compile(r"!=(?!=)"), "=="),
    replace_first(re.compile(r"&&"), "||"),
    replace_first(re.compile(r"\|\|"), "&&"),
    replace_first(binary("&", "&="), r"\1|"),
    replace_first(binary("|", "|="), r"\1&"),
    replace_first(binary("+", "+:="), r"\1-"),
    replace_first(binary("-", "-:=>"), r"\1+"),
    replace_first(re.compile(r"~(?![&|^])"), ""),
    replace_first(re.compile(r"!(?!=)"), ""),
    increment_literal,
    negate_condition,
]


# CANDIDATE LINES
def split_comment(text):
    pos = text.find("//")
    return (text, "") if pos < 0 else (text[:pos], text[pos:])


def count_words(code, words):
    return sum(len(re.findall(r"\b" + word + r"\b", code)) for word in words)


def candidates(path):
    """Yield (line number, text, class) for each logic line of one RTL file."""
    assertion_depth = 0
    in_always = False
    in_assign = False
    opened = False
    depth = 0
    target = ""
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code, _ = split_comment(text)
        stripped = code.strip()

        # Assertion sections may nest blocks of their own (`ifndef FORMAL).
        if stripped.startswith("`ifndef SYNTHESIS") or (
            assertion_depth and stripped.startswith(("`ifdef", "`ifndef"))
        ):
            assertion_depth += 1
        if assertion_depth:
            assertion_depth -= stripped.startswith("`endif")
            continue

        logic_line = False
        if in_always:
            logic_line = True
            depth += count_words(code, ["begin", "case", "casez", "casex"])
            depth -= count_words(code, ["end", "endcase"])
            opened = opened or depth > 0
            if depth <= 0 and (opened or ";" in code):
                in_always = False
        elif re.match(r"always(_ff|_comb)?\b", stripped):
            depth = count_words(code, ["begin", "case", "casez", "casex"])
            opened = depth > 0
            in_always = opened or ";" not in code
            continue
        elif stripped.startswith("assign") or in_assign:
            logic_line = True
            in_assign = ";" not in code

        if not logic_line or "\t" in text or "rst_n" in code or re.match(r"for\b", stripped):
            continue

        assignment = ASSIGN.match(code.replace("assign ", "", 1))
        condition = CONDITION.search(code)
        if assignment:
            target = assignment.group(1)
            names = target
        elif condition:
            names = " ".join(IDENT.findall(code[condition.end() :]))
        else:
            names = target
        if ";" in code:
            target = ""

        if any(op(code) not in (None, code) for op in OPERATORS):
            kind = "control" if CONTROL_WORDS.search(names) else "datapath"
            yield number, text, kind


def mutate(text, start):
    code, comment = split_comment(text)
    for step in range(len(OPERATORS)):
        new = OPERATORS[(start + step) % len(OPERATORS)](code)
        if new not in (None, code):
            return (new + comment).strip()
    raise ValueError(f"no operator applies to: {text}")


# DRAW
def shuffle(keys, seed, workdir):
    source = Path(workdir) / "random-source"
    with source.open("wb") as stream:
        for block in range(1 << 15):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as stream:
        return list(csv.DictReader(stream, delimiter="\t"))


def main():
    parser = argparse.ArgumentParser(
        description="Draw one-line mutants of the RTL units and append them to the mutant table."
    )
    parser.add_argument("--count", type=int, default=30, help="rows wanted in the table in all")
    parser.add_argument("--seed", default="stackyard", help="seed of the shuf random source")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}

    pools = {"control": [], "datapath": []}
    lines = {}
    for unit in UNIT_DIRS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            file = path.relative_to(ROOT).as_posix()
            for number, text, kind in candidates(path):
                if (file, str(number)) not in taken:
                    key = f"{file}:{number}"
                    pools[kind].append(key)
                    lines[key] = (unit, kind, text)

    # Ids of rows that left the table are never given again.
    history = subprocess.run(["git", "-C", str(ROOT), "log", "-p", "--format=", "--", str(TABLE)],
                             capture_output=True, text=True).stdout
    used = [int(number) for number in re.findall(r"^[-+ ]?M(\d{3})\t", history, re.MULTILINE)]
    next_id = 1 + max([int(row["id"][1:]) for row in rows] + used, default=0)
    with tempfile.TemporaryDirectory() as workdir:
        for kind, pool in pools.items():
            have = sum(row["class"] == kind for row in rows)
            want = args.count // 2 + (args.count % 2 if kind == "control" else 0)
            drawn = shuffle(pool, args.seed, workdir)[: max(0, want - have)] if pool else []
            if have + len(drawn) < want:
                print(f"only {have + len(drawn)} {kind} lines for {want} rows", file=sys.stderr)
            for key in drawn:
                unit, kind, text = lines[key]
                file, number = key.rsplit(":", 1)
                rows.append(
                    {
                        "id": f"M{next_id:03d}",
                        "unit": unit,
                        "class": kind,
                        "file": file,
                        "line": number,
                        "old": text.strip(),
                        "new": mutate(text, next_id),
                        "test": FILE_TEST[Path(file).stem],
                    }
                )
                next_id += 1

    with TABLE.open("w", newline="") as stream:
        writer = csv.DictWriter(stream, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
