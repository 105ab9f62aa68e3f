#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path


def read_log(path):
    path = Path(path)
    if not path.is_file():
        raise FileNotFoundError(f'{path}: no such log')
    lines = [line.rstrip() for line in path.read_text().splitlines()]
    while lines and not lines[-1]:
        lines.pop()
    if not lines:
        raise ValueError(f'{path}: empty log')
    return lines


def packet_index(line):
    fields = line.split()
    return fields[0] if fields else '?'


def header_of(lines, index):
    """The header or exception line of packet index in a log."""
    for line in lines:
        fields = line.split()
        if len(fields) >= 2 and fields[0] == index and fields[1] in ('@', 'X'):
            return line
    return '<none>'


def compare(expected, actual):
    """The first difference as printable lines, or None when the logs match."""
    for number in range(max(len(expected), len(actual))):
        want = expected[number] if number < len(expected) else '<end of log>'
        got = actual[number] if number < len(actual) else '<end of log>'
        if want == got:
            continue
        index = packet_index(want if number < len(expected) else got)
        return [
            f'mismatch at line {number + 1}, packet {index}',
            f'  expected: {want}',
            f'  actual:   {got}',
            f'  expected header: {header_of(expected, index)}',
            f'  actual header:   {header_of(actual, index)}',
        ]
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(description='Compares two write logs line by line')
    parser.add_argument('expected', help='log of the reference model')
    parser.add_argument('actual', help='log of the commit monitor')
    args = parser.parse_args(argv)

    try:
        expected = read_log(args.expected)
        actual = read_log(args.actual)
    except (OSError, ValueError) as error:
        print(f'FAIL: {error}')
        return 1

    difference = compare(expected, actual)
    if difference:
        print('FAIL: ' + '\n'.join(difference))
        return 1
    print(f'logs match: {len(expected)} lines')
    return 0


if __name__ == '__main__':
    sys.exit(main())
