#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
from pathlib import Path

import reset_proof

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
EQY_DIR = ROOT / "dv" / "mutants" / "eqy"
RESET_DIR = ROOT / "dv" / "mutants" / "reset"
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"
PROOF_TIMEOUT = 1800


def make(target, log, **variables):
    command = ["make", "-C", str(ROOT), target] + [f"{name}={value}" for name, value in variables.items()]
    with log.open("w") as stream:
        stream.write(" ".join(command) + "\n")
        stream.flush()
        return subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT).returncode == 0


def apply(row, rtl_copy):
    path = rtl_copy / Path(row["file"]).relative_to("rtl")
    if not path.is_file():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    # A row is never moved by its text alone, because the same text elsewhere
    # may do another job. A row whose line changed is moved by hand to the
    # line that now does its job.
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def prove(row, folder, clean, reset_config=None, parts=()):
    """Prove a row equivalent to the clean RTL with eqy, or from reset, by the row's configuration."""
    # A reset configuration given by the caller takes the place of the row's.
    config = EQY_DIR / f"{row['id']}.eqy"
    if reset_config is not None:
        config = Path(os.devnull)
    else:
        reset_config = RESET_DIR / f"{row['id']}.ini"
    if not config.is_file() and not reset_config.is_file():
        return "no-proof"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(clean, folder / "gold")
    shutil.copytree(clean, folder / "gate")
    if not apply(row, folder / "gate"):
        return "line-changed"
    if not config.is_file():
        return "equivalent" if reset_proof.prove(folder, reset_config, PROOF_TIMEOUT, parts) else "unproved"
    shutil.copy(config, folder / "proof.eqy")
    log = folder / "eqy.log"
    with log.open("w") as stream:
        try:
            result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=folder, stdout=stream,
                                    stderr=subprocess.STDOUT, timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            return "unproved"
    # Anything short of a full proof, a time-out or an undecided partition
    # included, leaves the row unproved.
    if result.returncode == 0 and "DONE (PASS, rc=0)" in log.read_text():
        return "equivalent"
    return "unproved"


def run_mutant(row, args, baseline):
    folder = args.work_dir / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    rtl_copy = folder / "rtl"
    shutil.copytree(args.clean, rtl_copy)
    variables = {"RTL_DIR": rtl_copy, "BUILD": args.build, "SEED": args.seed, "WORK_DIR": folder / "work"}

    if row["test"].startswith("waived"):
        result = "waived"
    elif row["test"].startswith("equivalent"):
        result = prove(row, folder / "proof", args.clean)
    elif not apply(row, rtl_copy):
        result = "line-changed"
    elif not baseline[row["test"]].result():
        result = "no-baseline"
    elif not make("elab", folder / "elab.log", **variables):
        result = "build-error"
    elif make("test", folder / "test.log", TESTS=row["test"], **variables):
        result = "survived"
    else:
        result = "killed"

    if not args.keep:
        shutil.rmtree(rtl_copy)
    return result


def run_baseline(test, args):
    if args.no_baseline:
        return True
    folder = args.work_dir / f"baseline-{test}"
    folder.mkdir(parents=True, exist_ok=True)
    # The clean copy is the same for every test, so its runs share one cache
    # of compiled testbenches.
    passed = make("test", folder / "test.log", RTL_DIR=args.clean, TESTS=test, BUILD=args.build,
                  SEED=args.seed, WORK_DIR=folder / "work", SIM_CACHE=args.work_dir / "clean" / "sim-cache")
    if not passed:
        print(f"baseline failed: {test} (see {folder / 'test.log'})", flush=True)
    return passed


def main():
    parser = argparse.ArgumentParser(
        description="Apply mutants to a copy of rtl/ and run each against its test through make."
    )
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows when none is given")
    parser.add_argument("--build", default="small")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--work-dir", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--no-baseline", action="store_true", help="skip the run of each test on the clean RTL")
    parser.add_argument("--keep", action="store_true", help="keep the mutated RTL copies")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    args.work_dir = args.work_dir.resolve()

    # Mutants apply to the committed RTL, so that edits in progress never
    # enter a run.
    args.clean = args.work_dir / "clean" / "rtl"
    shutil.rmtree(args.clean.parent, ignore_errors=True)
    args.clean.parent.mkdir(parents=True)
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", "HEAD", "rtl"],
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(args.clean.parent)], input=archive, check=True)

    with TABLE.open(newline="") as stream:
        rows = list(csv.DictReader(stream, delimiter="\t"))
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"not in {TABLE.name}: {' '.join(sorted(unknown))}")
        rows = [row for row in rows if row["id"] in args.ids]

    # The proofs take longest, so their rows start first. The runs of the tests
    # on the clean RTL come next, and each test row waits for its own, because
    # a mutant only counts as killed by a test that passes there. The pool
    # starts its work in this order, so a waiting row never holds up a run it
    # needs.
    tests = sorted({row["test"] for row in rows if not row["test"].startswith(("waived", "equivalent"))})
    proofs = [row for row in rows if row["test"].startswith("equivalent")]
    counts = {}
    results_seen = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {row["id"]: pool.submit(run_mutant, row, args, {}) for row in proofs}
        baseline = {test: pool.submit(run_baseline, test, args) for test in tests}
        for row in rows:
            if row["id"] not in futures:
                futures[row["id"]] = pool.submit(run_mutant, row, args, baseline)
        for row in rows:
            result = futures[row["id"]].result()
            results_seen.append((row, result))
            counts[result] = counts.get(result, 0) + 1
            print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{result}", flush=True)

    print(f"{len(rows)} rows: " + ", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    # A survivor listed in the known-issues file is waived like a waived row.
    listed = set()
    for line in KNOWN_ISSUES.read_text().splitlines():
        words = line.split()
        if len(words) > 2 and words[:2] == ["-", "mutant"]:
            listed.add(words[2])
    known = [row["id"] for row, result in results_seen if result == "survived" and row["id"] in listed]
    if known:
        print(f"{len(known)} survivors listed as known issues: {' '.join(known)}")
        counts["survived"] -= len(known)
        if not counts["survived"]:
            del counts["survived"]
    waived = counts.get("waived", 0) + len(known)
    if waived > 2:
        print(f"{counts.get('waived', 0)} waived rows and {len(known)} listed survivors, at most 2 are allowed")
    sys.exit(0 if set(counts) <= {"killed", "waived", "equivalent"} and waived <= 2 else 1)


if __name__ == "__main__":
    main()
