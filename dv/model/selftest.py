import contextlib
import io
import sys
import tempfile
from pathlib import Path

from dv.model import compare_logs
from dv.model.tests import cases_control, cases_flags, cases_itcm_top, cases_scalar, cases_vector
from dv.model.tests.check_lanes import run_checks
from dv.model.tests.common import check_case

MODULES = [cases_scalar, cases_control, cases_vector, cases_flags, cases_itcm_top]


def program_cases():
    for module in MODULES:
        for make in module.CASES:
            yield make()
        for group in module.GROUPS:
            yield from group()


def compare_checks():
    errors = []
    with tempfile.TemporaryDirectory() as folder:
        folder = Path(folder)
        good = folder / 'good.log'
        good.write_text('0 @ 00000000\n0 R 1 00000001\n1 @ 00000004\n')
        same = folder / 'same.log'
        same.write_text(good.read_text())
        wrong = folder / 'wrong.log'
        wrong.write_text('0 @ 00000000\n0 R 1 00000002\n1 @ 00000004\n')
        short = folder / 'short.log'
        short.write_text('0 @ 00000000\n0 R 1 00000001\n')
        expectations = [
            ((good, same), 0), ((good, wrong), 1), ((good, short), 1),
            ((good, folder / 'missing.log'), 1), ((good, folder / 'empty.log'), 1),
        ]
        (folder / 'empty.log').write_text('')
        for (expected, actual), code in expectations:
            with contextlib.redirect_stdout(io.StringIO()):
                got = compare_logs.main([str(expected), str(actual)])
            if got != code:
                errors.append(f'{actual.name}: exit {got}, expected {code}')
    return errors


def main():
    results = []
    for case in program_cases():
        try:
            errors = check_case(case)
        except Exception as error:  # a crash of the model fails the case
            errors = [f'{type(error).__name__}: {error}']
        results.append((case['name'], errors))
    for name, errors in run_checks().items():
        results.append((name, errors))
    results.append(('compare_logs', compare_checks()))

    failed = 0
    for name, errors in results:
        print(f'{"PASS" if not errors else "FAIL"} {name}')
        for line in errors[:5]:
            print(f'    {line}')
        failed += bool(errors)
    print(f'{len(results) - failed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
