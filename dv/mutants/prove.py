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
    parser.add_argument("--part", action="append", default=[],
                        help="run only this part of a proof in parts (may be repeated)")
    parser.add_argument("--config", type=Path,
                        help="reset-proof configuration to use instead of reset/<id>.ini, for example to check that a "
                        "weakened one fails")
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
    config = args.config.resolve() if args.config else None
    result = run.prove(rows[args.id], folder / "proof", folder / "rtl", config, tuple(args.part))
    parts = folder / "proof" / "parts.log"
    if parts.is_file():
        print(parts.read_text(), end="")
    # A run of some parts only never reports the row as proved.
    if args.part and result == "equivalent":
        result = "parts pass: " + " ".join(args.part)
    print(f"{args.id}: {result} (see {folder / 'proof'})")
    sys.exit(0 if result == "equivalent" or result.startswith("parts pass") else 1)


if __name__ == "__main__":
    main()
