from dv.model import isa
from dv.tests.common import Case, const, emit, log_events, model_run, nops, pattern, program, \
    vector_fill

INPUT = 0x1000
SCALAR_RESULTS = 0x2C00
RESULTS = 0x8000
OUTER = 8
INNER = 5


class Handler:
    """An interrupt handler that saves and restores the vector, loop and predicate state it uses."""

    def __init__(self, name, vregs, acc, lane_pred, pred, loop, vector_ptr, scalar_ptr, work,
                 vector_save, scalar_save, results, ret):
        self.__dict__.update(locals())


IRQ = Handler('irq_handler', vregs=(1, 3, 4, 5), acc=0, lane_pred=0, pred=0, loop=0,
              vector_ptr=29, scalar_ptr=24, work=(19, 20, 21, 22, 23), vector_save=0x3000,
              scalar_save=0x4000, results=0x4400, ret=isa.reti)
NMI = Handler('nmi_handler', vregs=(2, 4, 8, 6), acc=1, lane_pred=1, pred=2, loop=1,
              vector_ptr=28, scalar_ptr=27, work=(12, 13, 14, 15, 16), vector_save=0x3800,
              scalar_save=0x4100, results=0x4600, ret=isa.retn)


def emit_handler(prog, params, h, entry):
    vbytes = params['vlen'] // 8
    step = vbytes // 4
    c0, c1, c2, scratch = h.vregs
    w0, w1, w2, w3, w4 = h.work
    loop_regs = [f'{kind}{h.loop}' for kind in ('lc', 'ls', 'le')]
    mask = sum(1 << reg for reg in h.vregs)
    pv, ps = h.vector_ptr, h.scalar_ptr

    def v(*ops):
        emit(prog, *ops)

    def filler(*ops):
        emit(prog, isa.vbcst(scratch, 0, 'i32'), *ops)

    # vector table entry, with the save pointers set in its delay packets
    here = prog.addr
    prog.at(entry * 4 * params['issue_w'])
    emit(prog, isa.b(h.name))
    emit(prog, isa.movk(pv, h.vector_save))
    emit(prog, isa.movk(ps, h.scalar_save))
    emit(prog, isa.nop())
    prog.at(0x800 if h is IRQ else 0xA00)
    prog.label(h.name)

    # SAVE
    emit(prog, isa.sync(mask, m=True))
    v(isa.vst(c0, pv, step, e=2, pi=True), isa.mvc_from(w0, loop_regs[0]))
    v(isa.vst(c1, pv, step, e=2, pi=True), isa.mvc_from(w1, loop_regs[1]),
      isa.st(w0, ps, 1, pi=True))
    v(isa.vst(c2, pv, step, e=2, pi=True), isa.mvc_from(w2, loop_regs[2]),
      isa.st(w1, ps, 1, pi=True))
    v(isa.vst(scratch, pv, step, e=2, pi=True), isa.mvc_from(w3, 'pred'),
      isa.st(w2, ps, 1, pi=True))
    v(isa.vlpmov(0, c0, h.lane_pred), isa.st(w3, ps, 1, pi=True))
    filler()
    v(isa.vst(c0, pv, step, e=2, pi=True))
    v(isa.vaccr(0, c0, h.acc, 0))
    v(isa.vaccr(0, c1, h.acc, 1))
    v(isa.vaccr(0, c2, h.acc, 2))
    filler()
    v(isa.vst(c0, pv, step, e=2, pi=True))
    v(isa.vst(c1, pv, step, e=2, pi=True))
    v(isa.vst(c2, pv, step, e=2, pi=True))

    # work: VALU, VMAC, lane predicates, predicates and a hardware loop
    emit(prog, isa.movk(w4, h.results), isa.loopi(h.loop, f'{h.name}_body', f'{h.name}_end', 3))
    emit(prog, isa.cmpi(h.pred, w0, 0, 'gt'))
    emit(prog, isa.nop())
    prog.label(f'{h.name}_body')
    v(isa.vbcst(c0, w0, 'i16'))
    v(isa.vmacs(h.acc, c1, w1))
    v(isa.varith(c1, c0, c0, 'i16', 0, 'add'))
    v(isa.vcmp(h.lane_pred, c0, c2, 'i16', 'gt'))
    prog.label(f'{h.name}_end')
    v(isa.vst(c1, w4, 0), isa.addi(w0, w0, 1, g=('p', h.pred)))

    # RESTORE
    emit(prog, isa.movk(ps, h.scalar_save))
    emit(prog, isa.ld(w0, ps, 0), isa.movk(pv, h.vector_save + (len(h.vregs) + 1) * vbytes))
    v(isa.vld(c0, pv, step, e=2, pi=True), isa.ld(w1, ps, 1))
    v(isa.vld(c1, pv, step, e=2, pi=True), isa.ld(w2, ps, 2))
    v(isa.vld(c2, pv, step, e=2, pi=True), isa.ld(w3, ps, 3))
    filler(isa.mvc_to(loop_regs[0], w0))
    v(isa.vaccr(1, c0, h.acc, 0), isa.mvc_to(loop_regs[1], w1))
    v(isa.vaccr(1, c1, h.acc, 1), isa.mvc_to(loop_regs[2], w2))
    v(isa.vaccr(1, c2, h.acc, 2), isa.movk(pv, h.vector_save + len(h.vregs) * vbytes))
    v(isa.vld(c0, pv, 0))
    filler()
    filler()
    filler(isa.movk(pv, h.vector_save))
    v(isa.vlpmov(1, c0, h.lane_pred))
    for reg in h.vregs:
        v(isa.vld(reg, pv, step, e=2, pi=True))
    emit(prog, isa.mvc_to('pred', w3))
    emit(prog, isa.sync(mask, m=True))
    emit(prog, h.ret())
    nops(prog, 3)
    prog.at(here)


def main_program(prog, params):
    vbytes = params['vlen'] // 8
    step = vbytes // 4
    prog.data(INPUT, pattern(OUTER * INNER * vbytes + 2 * vbytes, 7))

    # state that the handlers save, written once before interrupts are enabled
    const(prog, 1, INPUT)
    const(prog, 2, RESULTS)
    const(prog, 5, SCALAR_RESULTS)
    emit(prog, isa.movk(4, 7))
    emit(prog, isa.vld(2, 1, step, e=2, pi=True))
    emit(prog, isa.vld(7, 1, step, e=2, pi=True))
    for reg in (1, 3, 4, 5, 6, 8):
        emit(prog, isa.vbcst(reg, 4, 'i16'))
    vector_fill(prog, 2)
    emit(prog, isa.vmac(0, 2, 7, ow=True), isa.vcmp(0, 2, 7, 'i16', 'gt'))
    emit(prog, isa.vmac(1, 2, 7, ow=True), isa.vcmp(1, 7, 2, 'i16', 'gt'))
    vector_fill(prog, 2)
    emit(prog, isa.movk(9, 0xF))
    emit(prog, isa.mvc_to('ier', 9))
    emit(prog, isa.movk(9, 1))
    emit(prog, isa.mvc_to('csr', 9))
    prog.label('enabled')

    # nested loops of VALU, VMAC, loads and stores
    emit(prog, isa.loopi(1, 'outer', 'outer_end', OUTER))
    nops(prog, 2)
    prog.label('outer')
    emit(prog, isa.loopi(0, 'inner', 'inner_end', INNER), isa.addi(3, 3, 1))
    emit(prog, isa.vbcst(6, 3, 'i16'))
    emit(prog, isa.vmacs(1, 2, 3))
    prog.label('inner')
    emit(prog, isa.vld(1, 1, step, e=2, pi=True), isa.cmpi(1, 3, 3, 'gt'))
    emit(prog, isa.varith(3, 2, 6, 'i16', 0, 'add'))
    emit(prog, isa.vmac(0, 2, 7))
    emit(prog, isa.vcmp(0, 3, 2, 'i16', 'gt'))
    emit(prog, isa.varith(4, 1, 3, 'i16', 1, 'add'), isa.addi(6, 6, 1, g=('p', 1)))
    emit(prog, isa.vlogic(8, 3, 2, 'xor'))
    emit(prog, isa.vsel(5, 4, 3, 0))
    emit(prog, isa.vst(8, 2, step, e=2, pi=True))
    prog.label('inner_end')
    emit(prog, isa.vst(5, 2, step, e=2, pi=True))
    emit(prog, isa.vmova(6, 0, 4, 'hup', s=True))
    emit(prog, isa.vmac(1, 4, 5))
    emit(prog, isa.varith(8, 8, 1, 'i16', 0, 'add'))
    emit(prog, isa.vcmps(1, 5, 3, 'i16', 'gt'))
    emit(prog, isa.vst(6, 2, step, e=2, pi=True), isa.st(6, 5, 1, pi=True))
    prog.label('outer_end')
    emit(prog, isa.vsel(8, 5, 4, 1))

    # final accumulator and vector
    emit(prog, isa.vmova(6, 1, 8, 'heven', s=True))
    vector_fill(prog, 3)
    emit(prog, isa.vst(6, 2, step, e=2, pi=True))
    emit(prog, isa.vst(8, 2, step, e=2, pi=True))
    emit(prog, isa.sync(0, m=True))
    return (OUTER * (2 * INNER + 1) + 2) * vbytes


def build(params):
    prog = program(params)
    emit_handler(prog, params, IRQ, 1)
    for entry in (2, 3, 4):
        here = prog.addr
        prog.at(entry * 4 * params['issue_w'])
        emit(prog, isa.b(IRQ.name))
        emit(prog, isa.movk(IRQ.vector_ptr, IRQ.vector_save))
        emit(prog, isa.movk(IRQ.scalar_ptr, IRQ.scalar_save))
        emit(prog, isa.nop())
        prog.at(here)
    emit_handler(prog, params, NMI, 0)
    result_bytes = main_program(prog, params)
    prog.label('stop')
    emit(prog, isa.nop())
    prog.label('spin')
    emit(prog, isa.b('spin'))
    nops(prog, 3)

    # The program's results must not depend on where the interrupts hit it.
    def sim_check(case_dir, result, params):
        taken = log_events(case_dir, 'I')
        problems = [] if len(taken) >= 4 else [f'only {len(taken)} interrupts were taken']
        reference = model_run(prog, params)
        dump = (case_dir / 'dtcm_out.hex')
        if not dump.is_file():
            return problems + ['no DTCM dump']
        from dv.run_tests import read_dump
        final = read_dump(dump, params['dtcm_bytes'])
        for base, size in ((RESULTS, result_bytes), (SCALAR_RESULTS, 4 * OUTER)):
            for address in range(base, base + size):
                if final[address] != reference.dtcm[address]:
                    problems.append(f'DTCM byte {address:08x} is {final[address]:02x}, '
                                    f'{reference.dtcm[address]:02x} without interrupts')
                    return problems
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=['+irq_random=4', '+irq_random_mask=f', '+nmi_random=2', '+ack_check',
                          f'+irq_random_from={prog.labels["enabled"]:x}', '+irq_wait_max=5000'])
