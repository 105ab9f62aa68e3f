from dv.model import isa
from dv.tests.common import Case, emit, finish, irq_script, log_events, nops, program, \
    vector_entry, wait_loop

OUTER = 3
INNER = 4
BLOCKS = 12


def build(params):
    prog = program(params)
    vector_entry(prog, params, 1, 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))

    # Both loops end on one packet. Each block raises an irq in its last but one
    # inner pass, a cycle later than the block before, to hit every packet of
    # the last pass.
    raises = []
    for block in range(BLOCKS):
        outer, inner, end = f'outer{block}', f'inner{block}', f'end{block}'
        emit(prog, isa.loopi(1, outer, end, OUTER))
        nops(prog, 2)
        prog.label(outer)
        emit(prog, isa.loopi(0, inner, end, INNER), isa.addi(3, 3, 1))
        emit(prog, isa.addi(4, 4, 1))
        emit(prog, isa.addi(5, 5, 1))
        prog.label(inner)
        emit(prog, isa.addi(6, 6, 1))
        emit(prog, isa.addi(7, 7, 1))
        prog.label(end)
        emit(prog, isa.addi(8, 8, 1))
        prog.label(f'after{block}')
        emit(prog, isa.mvc_from(9, 'lc0'))
        emit(prog, isa.mvc_from(10, 'lc1'))
        emit(prog, isa.add(11, 11, 9))
        emit(prog, isa.add(11, 11, 10))
        raises.append((prog.labels[inner], OUTER * INNER - 1, 0, block, block, 0, 0))
    wait_loop(prog, 40)
    finish(prog)
    labels = prog.labels

    # returns into the last pass, counted by the inner start packets before them
    def sim_check(case_dir, result, params):
        headers = [line.split() for line in (case_dir / 'rtl.log').read_text().splitlines()
                   if ' @ ' in line]
        starts = {labels[f'inner{block}'] for block in range(BLOCKS)}
        passes, seen = {}, 0
        for fields in headers:
            passes[int(fields[0])] = seen
            if int(fields[2], 16) in starts:
                seen += 1
        hit = set()
        for packet, _, pc in log_events(case_dir, 'I'):
            if passes.get(packet, 0) % (OUTER * INNER) == 0:
                hit.add(pc)
        problems = []
        for name, offset in (('second', 4), ('end', 0)):
            wanted = {labels[f'{"inner" if offset else "end"}{block}'] + offset
                      for block in range(BLOCKS)}
            if not hit.intersection(wanted):
                problems.append(f'no interrupt returned to the {name} packet of a last pass')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[irq_script(*raises), '+ack_check', '+irq_wait_max=3000'])
