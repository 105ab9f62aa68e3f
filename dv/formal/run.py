#!/usr/bin/env python3
import argparse
import concurrent.futures
import configparser
import re
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent

# A constant x bit in the prepared model is a net the prover may set to any
# value in every use, as an undriven free input reads. Asynchronous read
# ports carry an unused x clock.
X_CONSTANT = re.compile(r"^\s*connect\s+\\(\S+)\s+.*\b\d+'[01]*x", re.MULTILINE)
X_ALLOWED = {"RD_CLK"}


def tasks_of(config):
    names = []
    section = None
    for line in config.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]", line)
        if match:
            section = match.group(1)
        elif section == "tasks" and line.strip():
            names.append(line.split()[0])
    return names


def mode_and_depth(folder):
    config = (folder / "config.sby").read_text()
    mode = re.search(r"^mode\s+(\w+)", config, re.MULTILINE).group(1)
    depth = re.search(r"^depth\s+(\d+)", config, re.MULTILINE)
    return mode, int(depth.group(1)) if depth else 20


def depth_of(config, task):
    result = subprocess.run(["sby", "--dumpcfg", str(config), task], cwd=HERE, capture_output=True, text=True)
    depth = re.search(r"^depth\s+(\d+)", result.stdout, re.MULTILINE)
    return int(depth.group(1)) if depth else 20


def run_task(config, task, work_dir, timeout):
    folder = work_dir / f"{config.stem}_{task}"
    command = ["sby", "-f", "-d", str(folder), str(config), task]
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=HERE, capture_output=True, text=True, timeout=timeout)
        log = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return task, config.stem, "TIMEOUT", "", time.monotonic() - start
    seconds = time.monotonic() - start
    (work_dir / f"{config.stem}_{task}.log").write_text(log)

    status = folder / "status"
    verdict = status.read_text().split()[0] if status.is_file() else "ERROR"
    if result.returncode != 0 and verdict == "PASS":
        verdict = "ERROR"
    mode, depth = mode_and_depth(folder) if (folder / "config.sby").is_file() else ("?", 0)
    if verdict == "PASS" and mode == "prove":
        if "successful proof by k-induction" not in log:
            verdict = "UNDECIDED"
        how = f"induction, k={depth}"
    elif mode == "cover":
        how = f"every cover reached within {depth} cycles"
    else:
        how = f"bounded to {depth} cycles"
    if verdict == "FAIL" and mode == "cover":
        how = f"a cover not reached within {depth} cycles"
    elif verdict == "FAIL":
        step = re.search(r"failed assertion .* step (\d+)", log)
        how = f"counterexample at step {step.group(1)}" if step else "counterexample"

    model = folder / "model" / "design_prep.il"
    if verdict == "PASS":
        if not model.is_file():
            verdict = "ERROR"
        else:
            loose = {name for name in X_CONSTANT.findall(model.read_text())} - X_ALLOWED
            if loose:
                verdict = "X-CONSTANT " + " ".join(sorted(loose))
    return task, config.stem, verdict, how, seconds


def main():
    parser = argparse.ArgumentParser(description="Run every SymbiYosys task in dv/formal.")
    parser.add_argument("--work-dir", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per task")
    args = parser.parse_args()
    args.work_dir.mkdir(parents=True, exist_ok=True)

    runs = [(config, task) for config in sorted(HERE.glob("*.sby")) for task in tasks_of(config)]
    if not runs:
        sys.exit("no proof tasks found")

    start = time.monotonic()
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # The deepest tasks take longest, so they start first and none is left
        # to run alone at the end.
        depths = list(pool.map(lambda run: depth_of(*run), runs))
        futures = {}
        for index in sorted(range(len(runs)), key=lambda index: -depths[index]):
            config, task = runs[index]
            futures[index] = pool.submit(run_task, config, task, args.work_dir.resolve(), args.timeout)
        for index in range(len(runs)):
            future = futures[index]
            task, proof, verdict, how, seconds = future.result()
            failed += verdict != "PASS"
            print(f"{proof:6} {task:14} {verdict:8} {how:40} {seconds:6.0f} s", flush=True)

    print(f"{len(runs) - failed} passed, {failed} failed")
    print(f"wall time {time.monotonic() - start:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
