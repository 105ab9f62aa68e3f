#!/usr/bin/env python3
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = Path(__file__).resolve().parent / 'exclusions.txt'
KINDS = ('file', 'line', 'branch', 'cover')


# SOURCES
def rtl_files(rtl_dir):
    """Design sources named by sy_dsp.f, relative to the repository."""
    files = set()
    for text in (rtl_dir / 'sy_dsp.f').read_text().split():
        if text.startswith('+') or text.startswith('-'):
            continue
        files.add(relative((rtl_dir / text).resolve()))
    return files


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


# EXCLUSIONS
def read_exclusions(path):
    entries, problems = [], []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith('#'):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or fields[0] not in KINDS:
            problems.append(f'{path.name}:{number}: needs a kind ({", ".join(KINDS)}), '
                            f'a target and a reason')
            continue
        kind, target, reason = fields
        entry = {'kind': kind, 'target': target, 'reason': reason, 'used': 0, 'where': number}
        if kind in ('line', 'branch'):
            match = re.fullmatch(r'(.+):(\d+)(?:-(\d+))?', target)
            if not match:
                problems.append(f'{path.name}:{number}: {kind} target must be FILE:LINE or FILE:FIRST-LAST')
                continue
            entry['file'] = match.group(1)
            entry['first'] = int(match.group(2))
            entry['last'] = int(match.group(3) or match.group(2))
        entries.append(entry)
    return entries, problems


def excluded(entries, kind, file, line=None, name=None):
    for entry in entries:
        if entry['kind'] == 'file' and kind in ('line', 'branch') and fnmatch.fnmatch(file, entry['target']):
            entry['used'] += 1
            return True
        if entry['kind'] == kind and kind in ('line', 'branch') and entry['file'] == file \
                and entry['first'] <= line <= entry['last']:
            entry['used'] += 1
            return True
        if entry['kind'] == kind == 'cover' and fnmatch.fnmatch(name, entry['target']):
            entry['used'] += 1
            return True
    return False


# COVERAGE DATA
def parse_points(path):
    """(fields, count) for every point of a Verilator coverage file."""
    points = []
    lines = path.read_text(errors='replace').splitlines()
    if not lines or not lines[0].startswith('# SystemC::Coverage'):
        raise ValueError(f'{path} is not Verilator coverage data')
    for number, text in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise ValueError(f'{path}:{number}: unparsed line')
        fields = {}
        for item in match.group(1).split('\x01'):
            if item:
                key, _, value = item.partition('\x02')
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def line_numbers(text):
    numbers = set()
    for part in text.split(','):
        if '-' in part:
            first, last = part.split('-')
            numbers.update(range(int(first), int(last) + 1))
        elif part:
            numbers.add(int(part))
    return numbers


def cover_name(fields):
    if fields.get('t') == 'covergroup':
        return fields['h']
    return fields.get('o') or fields['h']


def merge(files, output):
    command = ['verilator_coverage', '--write', str(output)] + [str(path) for path in files]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not output.is_file():
        raise RuntimeError('verilator_coverage merge failed: ' + (result.stderr or result.stdout)[-500:])


# REPORT
def main():
    parser = argparse.ArgumentParser(description='Merges the coverage of the Verilator runs and checks it.')
    parser.add_argument('--work-dir', type=Path, required=True)
    parser.add_argument('--builds', required=True)
    parser.add_argument('--rtl-dir', type=Path, default=ROOT / 'rtl')
    parser.add_argument('--line-min', type=float, required=True)
    parser.add_argument('--branch-min', type=float, required=True)
    args = parser.parse_args()

    problems = []
    entries, entry_problems = read_exclusions(EXCLUSIONS)
    problems += entry_problems
    design = rtl_files(args.rtl_dir.resolve())

    # runs
    files = []
    for build in args.builds.split():
        cases = sorted(path.parent for path in (args.work_dir / build).glob('*/seed*/sim.log'))
        if not cases:
            problems.append(f'no runs of the {build} build under {args.work_dir / build}')
        for case in cases:
            data = case / 'coverage.dat'
            if data.is_file():
                files.append(data)
            else:
                problems.append(f'no coverage data from {relative(case)}')
    if not files:
        problems.append('no coverage data at all')
        return finish(problems, [])

    merged = args.work_dir / 'merged.dat'
    try:
        merge(files, merged)
        points = parse_points(merged)
    except (RuntimeError, ValueError, OSError) as error:
        problems.append(str(error))
        return finish(problems, [])

    # line and branch points of the design
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    covers = defaultdict(int)
    design_covers = defaultdict(int)
    for fields, count in points:
        kind = fields.get('t')
        if kind in ('user', 'covergroup'):
            plan = relative(fields.get('f', '')).startswith('dv/coverage/')
            (covers if plan else design_covers)[cover_name(fields)] += count
            continue
        file = relative(fields.get('f', ''))
        if file not in design:
            continue
        if kind == 'line':
            for number in line_numbers(fields.get('S', fields.get('l', ''))):
                line_hits[(file, number)] += count
        elif kind == 'branch':
            branch_hits[(file, int(fields['l']), fields.get('n', ''), fields.get('o', ''))] += count
    if not line_hits or not branch_hits:
        problems.append('the merged data holds no line or no branch points of the design')

    lines = {key: hits for key, hits in line_hits.items()
             if not excluded(entries, 'line', key[0], line=key[1])}
    branches = {key: hits for key, hits in branch_hits.items()
                if not excluded(entries, 'branch', key[0], line=key[1])}
    line_pct = 100.0 * sum(1 for hits in lines.values() if hits) / max(1, len(lines))
    branch_pct = 100.0 * sum(1 for hits in branches.values() if hits) / max(1, len(branches))

    report = []
    report.append(f'runs merged: {len(files)} ({args.builds})')
    report.append(f'lines: {sum(1 for h in lines.values() if h)} of {len(lines)} = {line_pct:.1f}% '
                  f'(target {args.line_min:g}%, {len(line_hits) - len(lines)} excluded)')
    report.append(f'branches: {sum(1 for h in branches.values() if h)} of {len(branches)} = '
                  f'{branch_pct:.1f}% (target {args.branch_min:g}%, '
                  f'{len(branch_hits) - len(branches)} excluded)')
    if line_pct < args.line_min:
        problems.append(f'line coverage {line_pct:.1f}% is below {args.line_min:g}%')
    if branch_pct < args.branch_min:
        problems.append(f'branch coverage {branch_pct:.1f}% is below {args.branch_min:g}%')

    # per file
    report.append('')
    report.append('file  lines  branches')
    for file in sorted(design):
        file_lines = [hits for key, hits in lines.items() if key[0] == file]
        file_branches = [hits for key, hits in branches.items() if key[0] == file]
        if file_lines or file_branches:
            report.append(f'{file}  {sum(1 for h in file_lines if h)}/{len(file_lines)}  '
                          f'{sum(1 for h in file_branches if h)}/{len(file_branches)}')

    # cover points
    report.append('')
    report.append('cover point  hits')
    if not covers:
        problems.append('no cover points in the merged data')
    for name in sorted(covers):
        note = ''
        if covers[name] == 0:
            if excluded(entries, 'cover', None, name=name):
                note = '  (excluded)'
            else:
                problems.append(f'cover point {name} has no hit')
                note = '  MISSED'
        report.append(f'{name}  {covers[name]}{note}')

    if design_covers:
        report.append('')
        report.append('cover points of the design, not required  hits')
        report += [f'{name}  {design_covers[name]}' for name in sorted(design_covers)]

    for entry in entries:
        if not entry['used']:
            report.append(f'exclusion on line {entry["where"]} matches nothing: {entry["target"]}')

    (args.work_dir / 'coverage_report.txt').write_text('\n'.join(report) + '\n')
    missed = [f'{file}:{number}' for (file, number), hits in sorted(lines.items()) if not hits]
    missed += [f'{file}:{number} branch {column} {what}'
               for (file, number, column, what), hits in sorted(branches.items()) if not hits]
    (args.work_dir / 'coverage_missed.txt').write_text('\n'.join(missed) + '\n')
    return finish(problems, report)


def finish(problems, report):
    print('\n'.join(report))
    for problem in problems:
        print(f'FAIL coverage: {problem}')
    print('coverage: ' + ('FAILED' if problems else 'PASSED'))
    return 1 if problems else 0


if __name__ == '__main__':
    sys.exit(main())
