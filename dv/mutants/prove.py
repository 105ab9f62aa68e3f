#!/usr/bin/env python3
import argparse
import csv
import shutil
import subprocess
import sys
from pathlib import Path

import run

ROOT = Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser(
        description="Prove a mutant equivalent to the committed RTL with eqy/<id>.eqy or reset/<id>.ini."
    )
    parser.add_argument("id")
    parser.add_argument("--work-dir", type=Path, default=ROOT / "build" / "prove")
    args = parser.parse_args()

    rows = {row["id"]: row for row in csv.DictReader(run.TABLE.open(newline=""), delimiter="\t")}
    if args.id not in rows:
        sys.exit(f"no row {args.id}")

    folder = (args.work_dir / args.id).resolve()
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", "HEAD", "rtl"],
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(folder)], input=archive, check=True)
    result = run.prove(rows[args.id], folder / "proof", folder / "rtl")
    print(f"{args.id}: {result} (see {folder / 'proof'})")
    sys.exit(0 if result == "equivalent" else 1)


if __name__ == "__main__":
    main()
