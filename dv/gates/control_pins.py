#!/usr/bin/env python3
import argparse
import collections
import re
import sys
from pathlib import Path

INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
CONNECTION = re.compile(r"\.(\w+)\(\s*([^()]*?)\s*\)")
OUTPUT_PINS = ("Y", "QN", "Q", "H", "L")
CLOCK_PINS = ("CLK", "clk")
CLEAR_PINS = ("RESETN", "SETN")


def read_netlist(path):
    instances = {}
    drivers = {}
    for cell, name, body in INSTANCE.findall(path.read_text()):
        pins = dict(CONNECTION.findall(body))
        instances[name] = (cell, pins)
        for pin in OUTPUT_PINS:
            if pin in pins:
                drivers[pins[pin]] = (cell, name, pin)
    return instances, drivers


# Follow buffers and inverters back to the first other driver
def source(net, drivers, instances):
    inversions = 0
    while net in drivers:
        cell, name, pin = drivers[net]
        if cell.startswith(("BUF", "HB")):
            net = instances[name][1]["A"]
        elif cell.startswith(("INV", "CKINV")):
            inversions += 1
            net = instances[name][1]["A"]
        else:
            return cell, name, inversions
    return None, net, inversions


def main():
    parser = argparse.ArgumentParser(
        description="Checks that clocks and clears of a netlist come from their ports, "
                    "tie cells or the reset synchronizer alone")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--reset", default="rst_ni")
    parser.add_argument("--synchronizer", default="u_rst_sync.",
                        help="instance path of the reset synchronizer")
    args = parser.parse_args()

    instances, drivers = read_netlist(args.netlist)
    counts = collections.Counter()
    faults = []
    for name, (cell, pins) in instances.items():
        for pin, net in pins.items():
            if pin in CLOCK_PINS:
                kind, start, inversions = source(net, drivers, instances)
                if kind is None and start == args.clock and inversions % 2 == 0:
                    counts["clock from " + args.clock] += 1
                else:
                    faults.append(f"{name}.{pin} is clocked from {start}")
            elif pin in CLEAR_PINS:
                kind, start, _ = source(net, drivers, instances)
                if kind is None and start == args.reset:
                    counts["clear from " + args.reset] += 1
                elif kind is not None and kind.startswith("TIEHI"):
                    counts["clear tied off"] += 1
                elif kind is not None and start.lstrip("\\").startswith(args.synchronizer):
                    counts["clear from the reset synchronizer"] += 1
                else:
                    faults.append(f"{name}.{pin} is driven from {start}")

    for label, count in sorted(counts.items()):
        print(f"control_pins: {count} pins with {label}")
    for fault in faults[:20]:
        print(f"control_pins: {fault}")
    if faults or not counts:
        print(f"control_pins: FAILED, {len(faults)} pins")
        return 1
    print("control_pins: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
