from dv.model import isa
from dv.tests.common import Case, emit, expect_fault, finish, nops, program, skipping_handler


def build(params):
    prog = program(params)
    skipping_handler(prog, params)
    emit(prog, isa.cmpi(1, 0, 0, 'ne'))  # p1 = 0, so the branches below fall through

    # class overflow and too long a chain
    expect_fault(prog, [isa.ld(1, 0, 0), isa.st(1, 0, 1)], 'after_sls')
    expect_fault(prog, [isa.vbcst(1, 0, 'i32'), isa.vbcst(2, 0, 'i32')], 'after_valu')
    expect_fault(prog, [isa.addi(1 + k, 0, k) for k in range(params['n_salu'] + 1)], 'after_salu')
    expect_fault(prog, [isa.vld(1, 0, 0), isa.vld(2, 0, 1), isa.vst(3, 0, 2)], 'after_vls')
    expect_fault(prog, [isa.nop() for _ in range(params['issue_w'] + 1)], 'after_chain')

    # undefined encodings, illegal .new, bad control register access
    expect_fault(prog, [isa.alu(1, 2, 3, 15)], 'after_alu15')
    expect_fault(prog, [isa.vaccr(0, 1, 0, 3)], 'after_slice3')
    expect_fault(prog, [isa.encode(isa.CLS_CTL, 7, 0)], 'after_ctl7')
    expect_fault(prog, [isa.st(5, 0, 0, n=True)], 'after_new')
    expect_fault(prog, [isa.mvc_to('ifr', 1)], 'after_ifr')
    expect_fault(prog, [isa.mvc_from(1, 40)], 'after_cr40')

    # branch, return, SYNC or a move to ISTP in the delay packets, LD or ST in the third one
    for name, op, slot in (('br_in_delay', isa.b(0), 1), ('reti_in_delay', isa.reti(), 2),
                           ('sync_in_delay', isa.sync(0), 3), ('ld_third', isa.ld(2, 0, 0), 3),
                           ('st_third', isa.st(2, 0, 0), 3),
                           ('istp_in_delay', isa.mvc_to('istp', 0), 2)):
        label = 'after_' + name
        resume = isa.Ref(lambda address, labels, label=label: isa.movk(29, labels[label]), 'movk')
        prog.emit(isa.packet([resume]))
        emit(prog, isa.b('spin', g=('p', 1)))
        nops(prog, slot - 1)
        emit(prog, op)
        prog.label(label)
        nops(prog, 3)
    finish(prog)
    return Case(prog)
