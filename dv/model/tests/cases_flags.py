from dv.model import isa
from dv.model.tests.common import program


def _case(name, packets, flags, build='small'):
    p = program(isa.BUILDS[build]['issue_w'])
    for ops in packets:
        p.emit(isa.packet(ops))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    return dict(name=f'flag_{name}', build=build, program=p, stop='end', flags=flags)


def same_packet_vector(reverse):
    # A move-out and the store of the same register read the old value in either order
    last = [isa.vmova(2, 0, 15, 'hup', s=True, clr=True), isa.vst(2, 1, 4, e=2),
            isa.vwin(3, 3, 3, 1)]
    return [[isa.movk(1, 0)], [isa.vbcst(2, 1, 'i16'), isa.vld(3, 1, 0)], [isa.sync(0xFFFF)],
            [isa.vmac(0, 2, 2, ow=True)], last[::-1] if reverse else last]


def ls_move_before_end(between):
    # Move to LS0 5 packets before the end, and a return landing on the end
    return [[isa.loopi(0, 9, 0, 1)], [isa.movk(2, 36)], [isa.mvc_to('irp', 2)], [isa.movk(1, 36)],
            [isa.mvc_to('ls0', 1)], [between], [isa.nop()], [isa.nop()], [isa.nop()]]


def le_move_before_old_end(distance):
    # Move LE0 from word 3 + distance to word 8, the move in word 3
    body = [[isa.nop()] for _ in range(4)]
    return [[isa.loopi(0, 1, 2 + distance, 2)], [isa.movk(1, 32)], [isa.nop()],
            [isa.mvc_to('le0', 1)]] + body


def flag_cases():
    return [
        _case('scalar_shadow', [[isa.ld(2, 0, 0)], [isa.add(3, 2, 2)]],
              ['r2 read inside the shadow']),
        _case('scalar_after_shadow', [[isa.ld(2, 0, 0)], [isa.nop()], [isa.nop()],
                                      [isa.add(3, 2, 2)]], []),
        _case('write_lands_early', [[isa.ld(2, 0, 0)], [isa.movk(2, 1)]],
              ['r2 write lands before an older pending write']),
        _case('never_written_vector', [[isa.varith(1, 2, 2, 'i8', False, 'add')]],
              ['v2 read before it was ever written']),
        _case('vector_shadow', [[isa.vbcst(1, 0, 'i8')], [isa.vlogic(2, 1, 1, 'or')]],
              ['v1 read inside the shadow']),
        _case('vector_shadow_ignores_scalar_packets',
              [[isa.vbcst(1, 0, 'i8')], [isa.nop()], [isa.nop()], [isa.vlogic(2, 1, 1, 'or')]],
              ['v1 read inside the shadow']),
        _case('vector_write_lands_early', [[isa.vld(1, 0)], [isa.vbcst(1, 0, 'i8')]],
              ['v1 write lands before an older pending write']),
        _case('vext_without_sync', [[isa.vbcst(1, 0, 'i8')], [isa.sync(0)], [isa.vext(2, 1, 0, 'b')]],
              ['VEXT of v1 outside its SYNC window']),
        _case('vext_after_sync', [[isa.vbcst(1, 0, 'i8')], [isa.sync(1 << 1)],
                                  [isa.vext(2, 1, 0, 'b')]], []),
        _case('vext_after_new_write', [[isa.vbcst(1, 0, 'i8')], [isa.sync(1 << 1)],
                                       [isa.vbcst(1, 0, 'i16')], [isa.vext(2, 1, 0, 'b')]],
              ['VEXT of v1 outside its SYNC window']),
        _case('overlap_without_sync', [[isa.vbcst(1, 0, 'i8')], [isa.vbcst(2, 0, 'i8')],
                                       [isa.vst(1, 0)], [isa.ld(2, 0, 1)]],
              ['scalar load overlaps a vector store']),
        _case('overlap_with_sync', [[isa.vbcst(1, 0, 'i8')], [isa.vbcst(2, 0, 'i8')],
                                    [isa.vst(1, 0)],
                                    [isa.sync(0, m=True)], [isa.ld(2, 0, 1)]], []),
        _case('two_stores_one_packet', [[isa.vbcst(1, 0, 'i8')], [isa.vbcst(2, 0, 'i8')],
                                        [isa.vst(1, 0), isa.vst(1, 0, 1)]],
              ['two stores of the packet']),
        _case('loop_end_too_close', [[isa.loopi(0, 2, 0, 2)], [isa.nop()], [isa.nop()]],
              ['LOOP0 end packet fewer than 3 packets after its setup']),
        _case('mvc_loop_register_too_close',
              [[isa.loopi(0, 5, 0, 1)], [isa.movk(1, 2)], [isa.nop()], [isa.mvc_to('lc0', 1)],
               [isa.nop()], [isa.nop()]],
              ['MVC to a LOOP0 register fewer than 3 packets']),
        _case('ls_move_too_close', ls_move_before_end(isa.nop()),
              ['MVC to LS0 fewer than 7 packets before its end packet']),
        _case('ls_move_before_return', ls_move_before_end(isa.reti()), []),
        _case('le_move_near_old_end', le_move_before_old_end(1),
              ['MVC to LE0 fewer than 3 packets before its old end packet']),
        _case('le_move_three_before_old_end', le_move_before_old_end(3), []),
        _case('loop_start_inside_packet',
              [[isa.loopi(0, 3, 3, 1)], [isa.nop()], [isa.movk(1, 0), isa.nop()], [isa.nop()],
               [isa.nop()], [isa.nop()]],
              ['LOOP0 start is not the first op of a packet']),
        _case('loop_start_inside_setup_packet',
              [[isa.loopi(0, 1, 4, 1), isa.movk(1, 0)], [isa.nop()], [isa.nop()], [isa.nop()],
               [isa.nop()]],
              ['LOOP0 start is not the first op of a packet']),
        _case('ls_above_itcm', [[isa.movk(1, -4)], [isa.mvc_to('ls1', 1)]],
              ['MVC writes 0xfffffffc to LS1, at or above ITCM_BYTES']),
        _case('le_at_itcm_top', [[isa.movk(1, 1)], [isa.slli(1, 1, 15)], [isa.mvc_to('le0', 1)]],
              ['MVC writes 0x8000 to LE0, at or above ITCM_BYTES']),
        _case('vsts_overlapping_elements',
              [[isa.vbcst(1, 0, 'i8'), isa.movk(2, 1)], [isa.vbcst(2, 0, 'i8')],
               [isa.vsts(1, 0, 2, 1)]],
              ['two elements of the VSTS write byte 0x1']),
        _case('vsts_adjacent_elements',
              [[isa.vbcst(1, 0, 'i8'), isa.movk(2, 2)], [isa.vbcst(2, 0, 'i8')],
               [isa.vsts(1, 0, 2, 1)]], []),
        _case('loop_count_zero_end_too_close', [[isa.loopi(0, 2, 0, 0)], [isa.nop()], [isa.nop()]],
              ['LOOP0 end packet fewer than 3 packets after its setup']),
        _case('same_packet_scalar_read', [[isa.movk(1, 4)], [isa.ld(1, 0, 0), isa.addi(2, 1, 1)],
                                          [isa.nop()], [isa.nop()],
                                          [isa.addi(3, 1, 1), isa.ld(1, 0, 0)]], []),
        _case('same_packet_vector_read', same_packet_vector(False), []),
        _case('same_packet_vector_read_reversed', same_packet_vector(True), []),
        _case('never_written_accumulator', [[isa.vbcst(1, 0, 'i16')], [isa.nop()],
                                            [isa.vmova(2, 3)]],
              ['a3 read before it was ever written']),
    ]


CASES = []
GROUPS = [flag_cases]
