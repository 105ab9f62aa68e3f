#!/usr/bin/env python3
import argparse
import concurrent.futures
import importlib
import inspect
import multiprocessing
import os
import re
import resource
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT))

from dv.model import isa, sy_model  # noqa: E402

TESTS_DIR = ROOT / 'dv' / 'tests'
TB_LIST = ROOT / 'dv' / 'tb' / 'tb.f'
KNOWN_ISSUES = TESTS_DIR / 'known_issues.txt'
NOT_TESTS = {'common', '__init__'}
BEAT_BYTES = 16

PARAM_NAMES = {
    'ISSUE_W': 'issue_w',
    'VLEN': 'vlen',
    'N_SALU': 'n_salu',
    'VQ_DEPTH': 'vq_depth',
    'ITCM_BYTES': 'itcm_bytes',
    'DTCM_BYTES': 'dtcm_bytes',
    'DTCM_BANKS': 'dtcm_banks',
    'DTCM_BANK_W': 'dtcm_bank_w',
}


# BUILD PARAMETERS
def build_overrides(rtl_dir, build):
    """The -G options of a build, from the environment that make exports or from builds.mk."""
    text = os.environ.get(f'PARAMS_{build}')
    if text is None:
        makefile = (rtl_dir / 'builds.mk').read_text().replace('\\\n', ' ')
        match = re.search(rf'^PARAMS_{build}\s*:?=(.*)$', makefile, re.M)
        if not match:
            raise SystemExit(f'build {build} is not in {rtl_dir / "builds.mk"}')
        text = match.group(1)
    return text.split()


def build_params(overrides):
    params = {}
    for option in overrides:
        name, value = option[2:].split('=', 1)
        params[PARAM_NAMES[name]] = int(value, 0)
    return params


# SIMULATORS
def simulator_command(choice):
    if choice == 'verilator':
        return 'verilator'
    if choice:
        return choice
    for variable in ('SIM_CMD', 'SIM', 'SY_SIM'):
        if os.environ.get(variable):
            flags = os.environ.get('SIM_FLAGS', '') if variable == 'SIM' else ''
            return f'{os.environ[variable]} {flags}'.strip()
    raise SystemExit('no simulator: set SIM_CMD (make test passes SIM) or give --sim')


def source_lists(rtl_dir):
    return ['-F', str(rtl_dir / 'sy_dsp.f'), '-F', str(rtl_dir / 'sim.f'), '-F', str(TB_LIST)]


COVER_LIST = ROOT / 'dv' / 'coverage' / 'cover.f'


class Verilator:
    """One executable per build, compiled before the runs of that build start."""

    def __init__(self, rtl_dir, work_dir, coverage=False):
        self.rtl_dir = rtl_dir
        self.work_dir = work_dir
        self.coverage = coverage

    def compile(self, build, jobs):
        folder = self.work_dir / build / ('verilator-coverage' if self.coverage else 'verilator')
        folder.mkdir(parents=True, exist_ok=True)
        command = ['verilator', '--binary', '--timing', '--assert', '--timescale', '1ns/1ps',
                   '-Wno-fatal', '-Wno-lint', '-Wno-style', '--top-module', 'tb_top',
                   '-Mdir', str(folder), '-o', 'tb_top', '-j', str(jobs)]
        command += build_overrides(self.rtl_dir, build) + source_lists(self.rtl_dir)
        if self.coverage:
            command += ['--coverage-line', '--coverage-user', '-F', str(COVER_LIST)]
        log = folder / 'build.log'
        with log.open('w') as stream:
            stream.write(shlex.join(command) + '\n')
            stream.flush()
            code = subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT).returncode
        if code != 0:
            print(f'verilator build of {build} failed, see {log}', flush=True)
            return None
        return folder / 'tb_top'


def random_init_flags(seed):
    """Simulator options for a random initial state, from the make variable SIM_RANDOM_INIT."""
    flags = os.environ.get('SIM_RANDOM_INIT')
    return shlex.split(flags.replace('{seed}', str(seed))) if flags else None


def simulate(sim, executable, case_dir, overrides, seed, plusargs, rtl_dir, random_init=False):
    log = case_dir / 'sim.log'
    if sim == 'verilator':
        if executable is None:
            return False, 'testbench did not build'
        command = [str(executable), f'+verilator+seed+{seed}', '+verilator+error+limit+100']
        # Random initial values reach the testbench too, which sets what it reads.
        if random_init:
            command.append('+verilator+rand+reset+2')
        command += plusargs
    else:
        command = shlex.split(sim) + ['--top', 'tb_top', '--seed', str(seed)]
        if random_init:
            flags = random_init_flags(seed)
            if flags is None:
                return False, 'no random initial state: SIM_RANDOM_INIT is not set'
            command += flags
        command += overrides + source_lists(rtl_dir) + plusargs
    with log.open('w') as stream:
        stream.write(shlex.join(command) + '\n')
        stream.flush()
        code = subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT, cwd=case_dir).returncode
    # Verilator keeps running past $error up to its error limit and then
    # exits 0, so the log is searched as well as the exit code.
    text = log.read_text()
    failure = re.compile(r'^ERROR|%Error|[Ee]rror:|Assertion failed|watchdog')
    first = next((line for line in text.splitlines()[1:] if failure.search(line)), None)
    if code != 0 or first or 'tb: PASSED' not in text:
        return False, f'simulation failed: {(first or f"exit code {code}").strip()}'
    return True, ''


# MODEL
class BusMemory(sy_model.AxiMemory):
    """The testbench's master-port memory: address-derived background, error window."""

    def __init__(self, error=None):
        super().__init__()
        self.error = error

    def __call__(self, write, address, size, data=0):
        if self.error and self.error[0] <= address < self.error[0] + self.error[1]:
            self.accesses.append(('w' if write else 'r', address, size, data))
            return False, 0
        if not write:
            for offset in range(size):
                byte = address + offset
                if byte not in self.bytes:
                    self.bytes[byte] = (byte ^ (byte >> 8) ^ (byte >> 16) ^ (byte >> 24) ^ 0x5A) & 0xFF
        return super().__call__(write, address, size, data)


def interrupt_replay(log_path):
    entries = []
    if log_path.is_file():
        for line in log_path.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 4 and fields[1] == 'I':
                entries.append(('irq', int(fields[0]), int(fields[2])))
    return entries


def loaded_itcm(image, plusargs):
    """The ITCM as the testbench loads it, with the +itcm_old words in place of the image's."""
    loaded = bytearray(image)
    for arg in plusargs:
        if arg.startswith('+itcm_old='):
            for entry in arg.split('=', 1)[1].split(','):
                address, word = (int(text, 16) for text in entry.split(':'))
                loaded[address:address + 4] = word.to_bytes(4, 'little')
    return bytes(loaded)


def itcm_trace(log_path, image):
    """The ITCM writes, the halts, the op words and the register writes of the
    testbench's log. A write puts the image's own bytes back, so its data comes
    from the image."""
    trace = sy_model.ItcmTrace()
    if log_path.is_file():
        for line in log_path.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 3 and fields[1] == 'O':
                trace.ops[int(fields[0])] = tuple(int(word, 16) for word in fields[2:])
            elif len(fields) == 4 and fields[1] == 'R':
                trace.registers[(int(fields[0]), int(fields[2]))] = int(fields[3], 16)
            elif len(fields) == 4 and fields[1] == 'W':
                address, size = int(fields[2], 16), int(fields[3])
                trace.events.setdefault(int(fields[0]), []).append(
                    ('W', address, image[address:address + size]))
            elif len(fields) == 3 and fields[1] == 'H' and fields[2] in ('halt', 'run', 'step'):
                trace.events.setdefault(int(fields[0]), []).append(('H', fields[2]))
    return trace


def read_dump(path, size):
    data = bytearray()
    for line in path.read_text().split():
        data += int(line, 16).to_bytes(BEAT_BYTES, 'little')
    if len(data) != size:
        raise ValueError(f'{path.name} holds {len(data)} bytes, expected {size}')
    return bytes(data)


# ONE TEST
def run_case(name, build, seed, args, executable):
    overrides = build_overrides(args.rtl_dir, build)
    params = build_params(overrides)
    case_dir = args.work_dir / build / name / f'seed{seed}'
    case_dir.mkdir(parents=True, exist_ok=True)
    module = importlib.import_module(f'dv.tests.{name}')
    accepts_seed = 'seed' in inspect.signature(module.build).parameters
    case = module.build(params, seed=seed) if accepts_seed else module.build(params)
    prog = case.program
    itcm = prog.image(params['itcm_bytes'])
    dtcm = prog.dtcm_image(params['dtcm_bytes'])
    isa.write_hex(case_dir / 'itcm.hex', itcm, BEAT_BYTES)
    isa.write_hex(case_dir / 'dtcm.hex', dtcm, BEAT_BYTES)
    stop = prog.labels[case.stop]

    # simulation
    rtl_log = case_dir / 'rtl.log'
    dump = case_dir / 'dtcm_out.hex'
    for stale in (rtl_log, dump, case_dir / 'coverage.dat'):
        stale.unlink(missing_ok=True)
    plusargs = ['+itcm=itcm.hex', '+dtcm=dtcm.hex', '+log=rtl.log', '+dump=dtcm_out.hex',
                f'+stop_pc={stop:x}', f'+boot_addr={case.boot:x}', f'+seed={seed}',
                f'+max_cycles={case.max_cycles}', '+axi_log=axi.log']
    if case.kernel:
        plusargs += [f'+kstart_pc={prog.labels[case.kernel[0]]:x}',
                     f'+kend_pc={prog.labels[case.kernel[1]]:x}']
    if case.traffic:
        plusargs += [f'+bg_base={case.traffic[0]:x}', f'+bg_bytes={case.traffic[1]:x}']
    if case.axi_error:
        plusargs += [f'+axi_err_base={case.axi_error[0]:x}',
                     f'+axi_err_bytes={case.axi_error[1]:x}', f'+axi_err_resp={case.axi_error[2]}']
    plusargs += case.plusargs
    problems = []
    if not args.model_only:
        ok, message = simulate(args.sim, executable, case_dir, overrides, seed, plusargs,
                               args.rtl_dir, case.random_init)
        if not ok:
            problems.append(message)
        if case.mac_busy_min is not None:
            problems += mac_busy_problems(case_dir / 'sim.log', case.mac_busy_min)

    # reference model
    replay = interrupt_replay(rtl_log) if case.interrupts else ()
    model = sy_model.Model({key: params[key] for key in
                            ('issue_w', 'vlen', 'n_salu', 'itcm_bytes', 'dtcm_bytes')},
                           quiet=True, axi=BusMemory(case.axi_error))
    if args.model_only:
        result = model.run(itcm, dtcm, case.boot, stop, replay)
    else:
        result = model.run(loaded_itcm(itcm, case.plusargs), dtcm, case.boot, stop, replay,
                           trace=itcm_trace(rtl_log, itcm))
    (case_dir / 'model.log').write_text(result.log_text())
    unexpected = [flag for flag in result.flags if not any(text in flag for text in case.flags)]
    if unexpected:
        problems.append(f'model flags the program: {unexpected[0]}')
    problems += [f'model does not flag {text!r}' for text in case.flags
                 if not any(text in flag for flag in result.flags)]
    if result.reason != case.end:
        problems.append(f'model ended by {result.reason}')
    if case.check:
        problems += [f'check: {message}' for message in case.check(result.dtcm, params)]
    if args.model_only:
        return problems

    # comparisons
    compare = subprocess.run([sys.executable, str(ROOT / 'dv' / 'model' / 'compare_logs.py'),
                              str(case_dir / 'model.log'), str(rtl_log)],
                             capture_output=True, text=True)
    (case_dir / 'compare.log').write_text(compare.stdout + compare.stderr)
    if compare.returncode != 0:
        problems.append('log mismatch: ' + ' | '.join(
            line.strip() for line in (compare.stdout + compare.stderr).splitlines()[:3]))
    try:
        final = read_dump(dump, params['dtcm_bytes'])
        skip = range(case.traffic[0], case.traffic[0] + case.traffic[1]) if case.traffic else range(0)
        for address in range(params['dtcm_bytes']):
            if final[address] != result.dtcm[address] and address not in skip:
                problems.append(f'DTCM byte {address:08x} is {final[address]:02x}, '
                                f'model {result.dtcm[address]:02x}')
                break
    except (OSError, ValueError) as error:
        problems.append(f'DTCM dump: {error}')
    if case.sim_check:
        problems += [f'check: {message}' for message in case.sim_check(case_dir, result, params)]
    return problems


def mac_busy_problems(log, minimum):
    found = re.findall(r'MAC busy: (\d+) / (\d+) = ([\d.]+)%', log.read_text() if log.is_file() else '')
    if not found:
        return ['no MAC-busy figure in the simulation log']
    issued, cycles, _ = found[-1]
    percent = 100.0 * int(issued) / int(cycles) if int(cycles) else 0.0
    if percent < minimum:
        return [f'MAC busy {issued} / {cycles} = {percent:.1f}%, target at least {minimum}%']
    return []


# CPU TIME
def cpu_seconds():
    """User and system time of this process and its finished children."""
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


def timed_case(name, build, seed, args, executable):
    # Each worker process runs one case at a time, so the difference is the case's own.
    start = cpu_seconds()
    problems = run_case(name, build, seed, args, executable)
    return problems, cpu_seconds() - start


# SUITE
def test_names():
    return sorted(path.stem for path in TESTS_DIR.glob('*.py') if path.stem not in NOT_TESTS)


SIMULATORS = ('verilator', 'simulator')


def build_names():
    makefile = (ROOT / 'rtl' / 'builds.mk').read_text()
    match = re.search(r'^BUILDS\s*:?=(.*)$', makefile, re.M)
    return set(match.group(1).split()) if match else set()


def known_issues():
    """Listed failures by test, each as (builds, seeds, simulators, reason). An
    empty set stands for every build, seed or simulator."""
    issues = {}
    if not KNOWN_ISSUES.is_file():
        return issues
    builds = build_names()
    for number, line in enumerate(KNOWN_ISSUES.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith(('#', '-')):
            continue
        name, qualifiers, reason = re.fullmatch(r'(\S+)(?:\s+\[([^\]]*)\])?\s*(.*)', line).groups()
        scope = (set(), set(), set())
        words = words_of([qualifiers or ''])
        index = 0
        while index < len(words):
            word = words[index]
            index += 1
            if word in ('seed', 'seeds') and index < len(words) and words[index].isdigit():
                while index < len(words) and words[index].isdigit():
                    scope[1].add(int(words[index]))
                    index += 1
            elif word in builds:
                scope[0].add(word)
            elif word in SIMULATORS:
                scope[2].add(word)
            else:
                raise SystemExit(f'{KNOWN_ISSUES}:{number}: {word!r} in brackets is no build, '
                                 'seed number or simulator')
        issues.setdefault(name, []).append((*scope, reason))
    return issues


def listed_reason(issues, name, build, seed, simulator):
    for builds, seeds, simulators, reason in issues.get(name, ()):
        if (not builds or build in builds) and (not seeds or seed in seeds) \
                and (not simulators or simulator in simulators):
            return reason
    return None


def words_of(values):
    return [word for value in values for word in value.replace(',', ' ').split()]


def main():
    parser = argparse.ArgumentParser(description='Builds, simulates and checks the directed tests.')
    parser.add_argument('--build', '--builds', dest='builds', action='append', default=[],
                        help='build name from rtl/builds.mk, repeatable or space separated')
    parser.add_argument('--seed', '--seeds', dest='seeds', action='append', default=[])
    parser.add_argument('--random-seeds', action='append', default=[],
                        help='seeds of random_prog, in place of --seeds')
    parser.add_argument('--test', '--tests', dest='tests', action='append', default=[])
    parser.add_argument('--build-tests', nargs=2, action='append', default=[], metavar=('BUILD', 'TESTS'),
                        help='run only these of the tests on BUILD, repeatable')
    parser.add_argument('--sim', help="'verilator', or the simulator command "
                        '(default: SIM_CMD, SIM with SIM_FLAGS, or SY_SIM from the environment)')
    parser.add_argument('--rtl-dir', type=Path, default=ROOT / 'rtl')
    parser.add_argument('--work-dir', type=Path, default=ROOT / 'build' / 'test')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 1)
    parser.add_argument('--model-only', action='store_true',
                        help='check the programs on the model alone, without simulating')
    parser.add_argument('--list', action='store_true')
    parser.add_argument('--coverage', action='store_true',
                        help='with --sim verilator, build with line, branch and user coverage '
                        'and leave coverage.dat in each case folder')
    args = parser.parse_args()

    names = test_names()
    if args.list:
        print('\n'.join(names))
        return 0
    builds = words_of(args.builds) or ['small']
    seeds = [int(seed) for seed in words_of(args.seeds)] or [1]
    random_seeds = [int(seed) for seed in words_of(args.random_seeds)] or seeds
    tests = words_of(args.tests) or names
    subsets = {build: set(words_of([text])) for build, text in args.build_tests}
    unknown = sorted(set(tests).union(*subsets.values()) - set(names))
    if unknown:
        raise SystemExit(f'no such test: {" ".join(unknown)}')
    args.rtl_dir = args.rtl_dir.resolve()
    args.work_dir = args.work_dir.resolve()
    if not args.model_only:
        args.sim = simulator_command(args.sim)
    issues = known_issues()
    if args.model_only:
        simulator = None
    else:
        simulator = 'verilator' if args.sim == 'verilator' else 'simulator'
    times = []

    # The model is Python and holds the interpreter lock while it runs, so
    # every case gets a process of its own.
    # Wider builds run longest, so they start first and leave a short tail.
    widths = {build: build_params(build_overrides(args.rtl_dir, build)) for build in builds}
    order = sorted(builds, key=lambda build: -widths[build]['issue_w'] * widths[build]['vlen'])
    runs = {build: [(name, build, seed) for name in tests if name in subsets.get(build, tests)
                    for seed in (random_seeds if name == 'random_prog' else seeds)] for build in order}
    passed = failed = known = 0
    # The workers start from a fresh interpreter, because the Verilator
    # builds run on threads of this process while the first workers start.
    context = multiprocessing.get_context('forkserver')
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs), mp_context=context) as pool:
        futures = {}

        def start(build, executable=None):
            futures.update({pool.submit(timed_case, *run, args, executable): run for run in runs[build]})

        if args.sim == 'verilator' and not args.model_only:
            # Much of verilating runs on one thread, so the builds go side by
            # side. Verilator joins its C++ files into one group per compile
            # job, and a group of the large build takes minutes to compile,
            # so each build gets every job. The runs of a build start as soon
            # as its testbench is built.
            verilator = Verilator(args.rtl_dir, args.work_dir, args.coverage)
            jobs = max(1, args.jobs)
            begin = cpu_seconds()
            with concurrent.futures.ThreadPoolExecutor(max_workers=len(order)) as compiler:
                compiles = {compiler.submit(verilator.compile, build, jobs): build for build in order}
                for done in concurrent.futures.as_completed(compiles):
                    start(compiles[done], done.result())
            times.append((cpu_seconds() - begin, 'verilator builds'))
        else:
            for build in order:
                start(build)
        for future in concurrent.futures.as_completed(futures):
            name, build, seed = futures[future]
            try:
                problems, seconds = future.result()
                times.append((seconds, f'{name} {build} seed {seed}'))
            except Exception as error:  # a broken test definition fails like any other
                problems = [f'{type(error).__name__}: {error}']
            where = f'{name} [{build} seed {seed}]'
            reason = listed_reason(issues, name, build, seed, simulator)
            if not problems:
                passed += 1
                note = ' (listed as a known issue)' if reason is not None else ''
                print(f'PASS {where}{note}', flush=True)
            elif reason is not None:
                known += 1
                print(f'known issue {where}: {reason}; {problems[0]}', flush=True)
            else:
                failed += 1
                print(f'FAIL {where}: {problems[0]}', flush=True)
                for problem in problems[1:4]:
                    print(f'     {problem}', flush=True)
    if known:
        print(f'{known} known issues')
    args.work_dir.mkdir(parents=True, exist_ok=True)
    (args.work_dir / 'cpu_times.txt').write_text(
        ''.join(f'{seconds:8.1f}  {what}\n' for seconds, what in sorted(times, reverse=True)))
    print(f'CPU time {sum(seconds for seconds, _ in times):.0f} s, each run in {args.work_dir / "cpu_times.txt"}')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
