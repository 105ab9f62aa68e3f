from dv.model import isa
from dv.model.sy_model import ItcmTrace, Model

EXC_VECTOR = {'small': 17 * 16, 'large': 17 * 32, 'mid': 17 * 32}


def lines(text):
    return [line.strip() for line in text.strip().splitlines() if line.strip()]


def check_case(case):
    """Runs one case on the model, returns error lines."""
    build = case.get('build', 'small')
    params = isa.BUILDS[build]
    program = case['program']
    stop = case['stop']
    stop = program.labels[stop] if isinstance(stop, str) else stop
    events = case.get('itcm_events')
    trace = ItcmTrace(events=events) if events is not None else None
    result = Model(build, quiet=True).run(
        program.image(params['itcm_bytes']), program.dtcm_image(params['dtcm_bytes']),
        case.get('boot', 0), stop, case.get('replay', ()), case.get('max_packets', 10000), trace)
    errors = []
    if result.reason != case.get('reason', 'stop'):
        errors.append(f'ended by {result.reason}')

    expected = case.get('log')
    if expected is not None:
        want = lines(expected)
        for number in range(max(len(want), len(result.log))):
            a = want[number] if number < len(want) else '<end>'
            b = result.log[number] if number < len(result.log) else '<end>'
            if a != b:
                errors.append(f'log line {number + 1}: expected {a!r}, model {b!r}')
                break

    wanted_flags = case.get('flags', [])
    for text in wanted_flags:
        if not any(text in flag for flag in result.flags):
            errors.append(f'missing flag {text!r}')
    if not wanted_flags and result.flags:
        errors.append(f'unexpected flags: {result.flags}')
    if wanted_flags and len(result.flags) != len(wanted_flags):
        errors.append(f'flags: {result.flags}')

    for address, values in case.get('dtcm', {}).items():
        got = list(result.dtcm[address:address + len(values)])
        if got != list(values):
            errors.append(f'DTCM {address:#x}: expected {list(values)}, model {got}')
    return errors


def program(issue_w=4):
    return isa.Program(issue_w)
