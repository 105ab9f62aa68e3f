from dv.model import isa
from dv.tests.common import Case, address_list, align, backedge_problems, emit, finish, line_bytes, \
    nops, program, trace
from dv.tests.loop_exit_refetch import exit_packet, exit_problems
from dv.tests.loop_ls_move import SHORT

MOVED = [(5, 0, 6), (6, 1, 7), (9, 2, 5), (12, 3, 4)]  # body packets, pad, count


def build(params):
    prog = program(params)
    line = line_bytes(params)
    exits = []
    edges = []

    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))

    # A loop set up by MVC alone, as a handler restores one, with the moves
    # ahead of the body. The move to LS0 is 6 packets before the end, short
    # of the 7 that the distance rule asks for, so the model must flag it and
    # the first back-edge is not timed.
    emit(prog, isa.movk(20, 7))
    emit(prog, isa.Ref(lambda address, labels: isa.movk(21, labels['restored']), 'movk'))
    emit(prog, isa.Ref(lambda address, labels: isa.movk(22, labels['restored_end']), 'movk'))
    emit(prog, isa.mvc_to('lc0', 20))
    emit(prog, isa.mvc_to('ls0', 21))
    emit(prog, isa.mvc_to('le0', 22))
    nops(prog, 2)
    prog.label('restored')
    for k in range(3):
        if k == 2:
            prog.label('restored_end')
        emit(prog, isa.addi(5 + k, 5 + k, 1))
    exit_packet(prog, exits, 'restored', 2)

    # Every pass moves LE0 to a packet that never runs and back, at least 3
    # packets before the end. The moves release the captured body, so the
    # back-edge must be followed by fetch.
    for index, (body, pad, count) in enumerate(MOVED):
        name = f'moved{index}'
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(23, labels[f'{name}_end']), f'movk {name}'))
        emit(prog, isa.Ref(lambda address, labels: isa.movk(22, labels['spin'] + 4 * line),
                           'movk spin'))
        align(prog)
        nops(prog, pad)
        emit(prog, isa.loopi(0, name, f'{name}_end', count))
        nops(prog, 2)
        prog.label(name)
        emit(prog, isa.mvc_to('le0', 22))
        emit(prog, isa.mvc_to('le0', 23))
        for k in range(body - 3):
            emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
        prog.label(f'{name}_end')
        emit(prog, isa.addi(9, 9, 1))
        edges.append((f'{name}_end', name))
        exit_packet(prog, exits, name, 1 + index)
    finish(prog)

    labels = prog.labels

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        restored = (labels['restored_end'], labels['restored'])
        problems, seen = backedge_problems(events, {restored}, {restored})
        if restored not in seen:
            problems.append('the restored loop never took its back-edge')
        measured_problems, measured = exit_problems(events, labels, exits)
        problems += measured_problems
        missing = [name for _, name in exits if name not in measured]
        if missing:
            problems.append(f'exits not measured: {" ".join(missing)}')
        return problems

    edges_arg = address_list('zero_backedge', *[(labels[end], labels[start])
                                                for end, start in edges])
    return Case(prog, sim_check=sim_check, plusargs=[edges_arg, '+commit_trace'], flags=[SHORT])
