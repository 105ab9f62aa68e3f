Instruction set
===============

Stackyard-DSP executes execute packets of 1 to ``ISSUE_W`` ops of 32 bits. The
scalar side executes every packet in order and forwards the vector ops of each
packet, as one vector packet, to the vector queue. Latencies are exposed and the
hardware never interlocks on registers. The encoding is the project's own.

Architectural state
-------------------

.. list-table::
   :header-rows: 1

   * - State
     - Size
     - Reset
   * - Scalar registers ``r0`` to ``r31``
     - 32 bits each, ``r0`` is an ordinary register
     - 0
   * - Predicates ``p0`` to ``p7``
     - 1 bit each
     - 0
   * - Vector registers ``v0`` to ``v15``
     - ``VLEN`` bits each
     - not reset
   * - Lane predicates ``lp0`` to ``lp7``
     - ``VLEN/8`` bits, one per byte lane
     - not reset
   * - Accumulators ``a0`` to ``a7``
     - 48 bits per 16-bit lane, ``VLEN/16`` lanes
     - not reset
   * - Control registers
     - see the interface specification
     - see there
   * - PC
     - address of the next packet
     - ``boot_addr_i``

A program must write a vector register, lane predicate or accumulator before
reading it. The reference model flags a read of a never-written one.

Byte order is little-endian everywhere. Lane ``i`` of a vector with element
size ``e`` bytes occupies bytes ``i*e`` to ``i*e+e-1``. A complex int16 element
is a pair of int16 lanes, the real part in the even lane.

Packets
-------

Bit 31 of an op is its parallel bit. An op with the bit set chains the next op
in memory into the same execute packet, so a packet ends at the first op whose
parallel bit is clear. A packet starts at any 4-byte aligned address and may
cross a fetch-line boundary (a fetch line holds ``ISSUE_W`` ops). A chain of
more than ``ISSUE_W`` ops raises an illegal-packet exception at the packet that
would hold the ``ISSUE_W+1``-th op.

Each op belongs to a class, and the k-th op of a class in a packet goes to unit
k of that class. Op position inside the packet does not matter.

.. list-table::
   :header-rows: 1

   * - Class
     - Encoding classes (bits 24:22)
     - Units
   * - SALU
     - 0, 1
     - ``N_SALU`` (1 small, 2 large)
   * - CTL
     - 2
     - 1
   * - SLS
     - 3
     - 1
   * - VALU
     - 4, 5
     - 1
   * - VMAC
     - 6
     - 1
   * - VLS
     - 7
     - 2

More ops of a class than units, an undefined encoding, an illegal ``.new``, or
a branch, return, SYNC or move to ISTP inside the delay packets of a branch
raises the illegal-packet exception. An undefined encoding raises it whether or
not its guard passes (for the undefined VALU codes see `VALU ops (class 4)`_).
An illegal packet commits nothing.

All sources are read at the start of the packet. A result lands after its
latency, counted in packets of its own side, so the packet issued ``L``
packets after the producer is the first that sees it.

.. list-table::
   :header-rows: 1

   * - Op
     - Latency (packets)
   * - SALU ops, MVC, post-increment of an address register
     - 1
   * - Scalar load (DTCM or AXI), VEXT
     - 3
   * - VALU and permute ops
     - 2
   * - VMAC ops writing a vector register (VMOVA, VACCR out)
     - 4
   * - Vector load
     - 4
   * - Branch and return
     - 3 delay packets

Op word
-------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31
     - ``P``
     - parallel bit
   * - 30
     - ``GN``
     - the guard reads the ``.new`` value of its predicate
   * - 29
     - ``G``
     - the op is guarded
   * - 28
     - ``GZ``
     - guard on the complement
   * - 27:25
     - ``GP``
     - guard predicate
   * - 24:22
     - ``CLS``
     - encoding class
   * - 21:19
     - ``MJ``
     - major opcode
   * - 18:0
     - body
     - per format below

With ``G`` clear the op always executes, and ``GN``, ``GZ`` and ``GP`` must be
zero. With ``G`` set the op executes when ``p[GP] XOR GZ`` is 1. A guarded op
that fails its guard writes nothing, accesses no memory, raises no misaligned
access or bus error and, for a vector op, stays in its vector packet as a
no-op.

Operand notation: ``rd``, ``ra``, ``rb``, ``rs`` are 5-bit scalar register
numbers, ``pd``, ``pa``, ``pb`` 3-bit predicates, ``vd``, ``va``, ``vb`` 4-bit
vector registers, ``lp`` 3-bit lane predicates and ``ac`` a 3-bit accumulator.
``N`` is a 1-bit ``.new`` flag on the scalar source it follows. ``simmN`` is
sign-extended, ``uimmN`` zero-extended. Bits not named are zero. A set unnamed
bit, or a field that must be 0 and is not (``GN``, ``GZ`` and ``GP`` with ``G``
clear, ``rb`` of ABS, the second operand of NOT and MOV in PLOG and VLPLOG),
makes the op an undefined encoding.

SALU ops (classes 0 and 1)
--------------------------

.. list-table::
   :header-rows: 1

   * - CLS.MJ
     - Mnemonic
     - Body
     - Operation
   * - 0.0
     - ALU ``rd, ra, rb, fn``
     - ``rd[18:14] ra[13:9] rb[8:4] fn[3:0]``
     - ``rd = ra fn rb``, fn in the ALU table
   * - 0.1
     - CMP ``pd, ra, rb, cond``
     - ``pd[18:16] ra[13:9] rb[8:4] cond[2:0]``
     - ``pd = (ra cond rb)``
   * - 0.2
     - PLOG ``pd, pa, pb, fn``
     - ``pd[18:16] pa[15:13] pb[12:10] fn[2:0]``
     - ``pd = pa fn pb``
   * - 0.4 to 0.7
     - MVKH ``rd, uimm16``
     - ``rd[20:16] imm[15:0]`` (bits 20:19 overlay ``MJ[1:0]``)
     - ``rd = {imm, rd[15:0]}``
   * - 1.0
     - ADDI ``rd, ra, simm9``
     - ``rd[18:14] ra[13:9] imm[8:0]``
     - ``rd = ra + imm``
   * - 1.1
     - ANDI ``rd, ra, simm9``
     - ``rd[18:14] ra[13:9] imm[8:0]``
     - ``rd = ra & imm``
   * - 1.2
     - SHI ``rd, ra, kind, uimm5``
     - ``rd[18:14] ra[13:9] kind[8:7] sh[4:0]``
     - kind 0 ``<<``, 1 logical ``>>``, 2 arithmetic ``>>``
   * - 1.3
     - CMPI ``pd, ra, simm8, cond``
     - ``pd[18:16] cond[15:13]`` then ``ra[12:8] imm[7:0]``
     - ``pd = (ra cond imm)``
   * - 1.4 to 1.7
     - MOVK ``rd, simm16``
     - ``rd[20:16] imm[15:0]``
     - ``rd = imm``

MOVK and MVKH own bits 20:0, so their major field is only bit 21. Together they
load any 32-bit constant in two packets, MOVK first, because MVKH keeps the low
half of ``rd``. Both in one packet would be a write collision.

ALU functions: 0 ADD, 1 SUB (``ra - rb``), 2 AND, 3 OR, 4 XOR, 5 SLL, 6 SRL,
7 SRA (shift counts use ``rb[4:0]``), 8 MIN, 9 MAX (signed), 10 MINU, 11 MAXU,
12 MPY (signed ``ra[15:0] * rb[15:0]``, 32-bit result), 13 MPYU (unsigned),
14 ABS (``|ra|``, ``rb`` must be 0, ``abs(-2^31) = -2^31``). Code 15 is undefined.
Arithmetic wraps modulo 2^32.

Compare conditions (CMP, CMPI, VCMP): 0 EQ, 1 NE, 2 LT, 3 LE, 4 GT, 5 GE (signed),
6 LTU, 7 GEU (unsigned; CMPI compares with the sign-extended immediate taken as
unsigned).

Predicate functions: 0 AND, 1 OR, 2 XOR, 3 ANDN (``pa & !pb``), 4 NOT (``!pa``),
5 MOV (``pa``). Codes 6 and 7 are undefined. For NOT and MOV ``pb`` must be 0.

CTL ops (class 2)
-----------------

.. list-table::
   :header-rows: 1

   * - MJ
     - Mnemonic
     - Body
     - Operation
   * - 0
     - B ``simm19``
     - ``off[18:0]``
     - branch to ``PKT + 4*off``, where ``PKT`` is the address of the packet's first op
   * - 1
     - BR ``ra``, RETI, RETN, RETE
     - ``kind[18:16] N[15] ra[13:9]``
     - kind 0 branch to ``ra``, 1 to IRP, 2 to NRP, 3 to EPC
   * - 2
     - LOOP ``n, start, len, rc``
     - ``n[18] rc[17:13] start[12:8] len[7:0]``
     - loop ``n`` with count ``rc``
   * - 3
     - LOOPI ``n, start, len, count``
     - ``n[18] count[17:11] start[10:7] len[6:0]``
     - loop ``n`` with count ``uimm7``
   * - 4
     - MVC ``dir, r, cr``
     - ``dir[18] r[17:13] cr[5:0]``
     - dir 0 ``r = CR[cr]``, dir 1 ``CR[cr] = r``
   * - 5
     - SYNC ``mask, m``
     - ``m[16] mask[15:0]``
     - wait for vector registers in ``mask``, and memory with ``m``
   * - 6
     - NOP
     - all zero
     - nothing

The branch target of B, BR and the returns takes effect after 3 delay packets,
counted in executed packets. Targets are 4-byte aligned (BR and the returns
ignore bits 1:0). The returns also restore the saved enable of their level when
they commit (see `Interrupts and exceptions`_).

For LOOP and LOOPI, ``start`` and ``len`` are unsigned word counts. The loop
start is ``PKT + 4*start`` and the end packet is the packet whose first op is
at ``start_address + 4*len``. A count of 0 runs as 1.

SLS ops (class 3)
-----------------

.. list-table::
   :header-rows: 1

   * - MJ
     - Mnemonic
     - Body
     - Operation
   * - 0
     - LD ``rd, [ra + simm5*size]``
     - ``rd[18:14] ra[13:9] size[8:7] z[6] pi[5] off[4:0]``
     - load 1, 2 or 4 bytes, sign-extended unless ``z``
   * - 1
     - ST ``rs, [ra + simm5*size]``
     - ``rs[18:14] ra[13:9] size[8:7] N[6] pi[5] off[4:0]``
     - store the low 1, 2 or 4 bytes of ``rs``
   * - 2
     - VEXT ``rd, vs, rb, size``
     - ``rd[18:14] vs[13:10] size[9:8] z[7] rb[4:0]``
     - ``rd`` = element ``rb mod (VLEN/8/size)`` of ``vs``, sign-extended unless ``z``

``size`` is 0 byte, 1 half, 2 word (3 undefined). With ``pi`` clear the address
is ``ra + off*size``. With ``pi`` set the address is ``ra`` and ``ra`` becomes
``ra + off*size`` with latency 1 (post-increment). A scalar address must be
aligned to its size, or the misaligned-access exception is raised. Addresses
``[0, DTCM_BYTES)`` go to the DTCM and all others to the AXI master.

VEXT reads a vector register through the scalar side's narrow port. It is legal
only after a SYNC naming ``vs`` and before any later vector write to ``vs`` is
forwarded. The model flags other uses.

VALU ops (class 4)
------------------

Element types ``t``: 0 int8, 1 int16, 2 int32, 3 complex int16.

.. list-table::
   :header-rows: 1

   * - MJ
     - Mnemonic
     - Body
     - Operation
   * - 0
     - VARITH ``vd, va, vb, t, s, fn``
     - ``vd[18:15] va[14:11] vb[10:7] t[6:5] s[4] fn[3:0]``
     - per lane ``vd = va fn vb``
   * - 1
     - VARITHS ``vd, va, rs, t, s, fn``
     - ``vd[18:15] va[14:11] rs[10:6] N[5] t[4:3] s[2] fn[1:0]``
     - as VARITH with ``vb`` every lane = ``rs`` truncated to the lane; fn 0 ADD, 1 SUB, 2 MIN, 3 MAX
   * - 2
     - VSHI ``vd, va, sh, t, kind, rnd``
     - ``vd[18:15] va[14:11] sh[10:6] t[5:4] kind[3:2] rnd[1:0]``
     - per lane shift by ``uimm5``
   * - 3
     - VSHR ``vd, va, rs, t, kind, rnd``
     - ``vd[18:15] va[14:11] rs[10:6] t[5:4] kind[3:2] rnd[1:0]``
     - per lane shift by ``rs``, unsigned
   * - 4
     - VCMP ``lpd, va, vb, t, cond``
     - ``lpd[18:16] va[14:11] vb[10:7] t[6:5] cond[2:0]``
     - every byte of lane ``i`` of ``lpd`` = ``(va[i] cond vb[i])``
   * - 5
     - VCMPS ``lpd, va, rs, t, cond``
     - ``lpd[18:16] va[14:11] rs[10:6] N[5] t[4:3] cond[2:0]``
     - as VCMP against ``rs`` truncated to the lane
   * - 6
     - VLOGIC ``vd, va, vb, fn``
     - ``vd[18:15] va[14:11] vb[10:7] fn[2:0]``
     - bitwise: 0 AND, 1 OR, 2 XOR, 3 ANDN (``va & ~vb``), 4 NOT (``~va``)

VARITH functions: 0 ADD, 1 SUB, 2 MIN, 3 MAX, 4 ABS (``|va|``), 5 NEG
(``-va``), 6 AVG (signed ``floor((va + vb + 1) / 2)`` without overflow), 7 CONJ (complex
only: negate the imaginary lane), 8 MINU, 9 MAXU. With ``s`` set, ADD, SUB,
ABS, NEG and CONJ saturate to the lane's signed range, otherwise they wrap.
With type complex int16 only ADD, SUB, NEG and CONJ are defined, each acting
on both int16 lanes. Other codes and combinations are undefined, as are
MIN, MAX, MINU, MAXU and AVG with ``s`` set.

Software can rely on little for such an op, and the same holds for VLOGIC
codes 5 to 7, VARITHS MIN and MAX with ``s`` set or on complex int16, and a
left shift with ``rnd`` set. Its packet either raises the illegal-packet
exception and commits nothing, or commits with the op writing at most its own
destination, whose value is unspecified. No other state changes, no other
exception is raised, the vector ops forwarded earlier complete as usual, and
the core does not hang. The reference model takes the exception, whether or
not the guard passes, and ``valu_undefined`` checks these rules on every build.

With type complex int16, VCMP and VCMPS compare int16 lanes, and a scalar
operand of VARITHS or VCMPS holds the whole pair (real part in bits 15:0), as
for VBCST.

Shift kinds: 0 SLL (wrapping), 1 SLL saturating, 2 SRL, 3 SRA. Complex int16
shifts as int16. Rounding applies to right shifts by ``n > 0``: 0 truncate
(floor), 1 half up (add ``2^(n-1)`` then shift), 2 half to even, 3 half away
from zero. For left shifts ``rnd`` must be 0. A right shift by ``n`` gives
``x / 2^n`` rounded by the mode for any ``n``, so a count at or above the lane
width gives 0, or -1 for a negative lane with truncation. A left shift by the
lane width or more gives 0, or the saturated value.

Permute ops (class 5)
---------------------

.. list-table::
   :header-rows: 1

   * - MJ
     - Mnemonic
     - Body
     - Operation
   * - 0
     - VSEL ``vd, va, vb, lp``
     - ``vd[18:15] va[14:11] vb[10:7] lp[2:0]``
     - per byte ``vd = lp ? va : vb``
   * - 1
     - VBCST ``vd, rs, t``
     - ``vd[18:15] rs[10:6] N[5] t[4:3]``
     - every lane of ``vd`` = ``rs`` truncated to the lane (complex: ``rs`` holds the pair)
   * - 2
     - VSHUF ``vd, va, vb, t``
     - ``vd[18:15] va[14:11] vb[10:7] t[6:5]``
     - lane ``i`` of ``vd`` = lane ``vb[i] mod lanes`` of ``va``
   * - 3
     - VWIN ``vd, va, vb, rs``
     - ``vd[18:15] va[14:11] vb[10:7] rs[5:1] N[0]``
     - ``vd`` = bytes ``k`` to ``k+VLEN/8-1`` of ``{vb, va}``, ``k = rs mod (VLEN/8)``
   * - 4
     - VLPMOV ``dir, v, lp``
     - ``dir[18] v[17:14] lp[2:0]``
     - dir 0 ``v = zero-extended lp``, dir 1 ``lp = v[VLEN/8-1:0]``
   * - 5
     - VLPLOG ``lpd, lpa, lpb, fn``
     - ``lpd[18:16] lpa[15:13] lpb[12:10] fn[2:0]``
     - per bit, functions as PLOG

VSHUF with type complex int16 moves int16 lanes. In VSHUF the lane index is read from lane ``i`` of ``vb`` as an unsigned value
of the lane width. VWIN takes ``va`` as the low half of the concatenation, so a
count of 0 gives ``va``.

VMAC ops (class 6)
------------------

The MAC works on ``VLEN/16`` lanes of 16 bits, each with a 48-bit lane in every
accumulator. ``ow`` selects the overwrite variant (``ac = product``) instead of
``ac += product``. Products are exact and the 48-bit accumulate wraps.

.. list-table::
   :header-rows: 1

   * - MJ
     - Mnemonic
     - Body
     - Operation, per lane ``i``
   * - 0
     - VMAC ``ac, va, vb, ow``
     - ``ac[18:16] ow[15] va[14:11] vb[10:7]``
     - ``ac[i] (+)= va[i] * vb[i]`` (int16)
   * - 1
     - VMACS ``ac, va, rs, ow``
     - ``ac[18:16] ow[15] va[14:11] rs[10:6] N[5]``
     - ``ac[i] (+)= va[i] * rs[15:0]``
   * - 2
     - VMACB ``ac, va, vb, rs, ow``
     - ``ac[18:16] ow[15] va[14:11] vb[10:7] rs[5:1] N[0]``
     - ``ac[i] (+)= va[i] * vb[rs mod (VLEN/16)]``
   * - 3
     - VDOT8 ``ac, va, vb, ow``
     - ``ac[18:16] ow[15] va[14:11] vb[10:7]``
     - ``ac[i] (+)= a[2i]*b[2i] + a[2i+1]*b[2i+1]`` on int8 bytes
   * - 4
     - VCMUL ``ac, va, vb, ow, cj``
     - ``ac[18:16] ow[15] va[14:11] vb[10:7] cj[6]``
     - complex ``va * vb`` (``va * conj(vb)`` with ``cj``): real part into even lanes, imaginary into odd
   * - 5
     - VMOVA ``vd, ac, sh, rnd, s, clr``
     - ``vd[18:15] ac[14:12] sh[11:7] rnd[6:5] s[4] clr[3]``
     - ``vd[i] = (ac[i] >> sh)`` rounded by ``rnd``, low 16 bits or saturated with ``s``; with ``clr`` the accumulator is cleared
   * - 6
     - VACCR ``dir, v, ac, slice``
     - ``dir[18] v[17:14] ac[13:11] slice[10:9]``
     - dir 0 ``v[i] = ac[i][16*slice+15:16*slice]``, dir 1 that slice of ``ac[i]`` = ``v[i]``

Every VMAC op reads and writes its accumulator in the last MAC stage, so a MAC
may follow a MAC on the same accumulator in the next vector packet, and a VMOVA
right after the last MAC sees the final sum. VMOVA with ``clr`` leaves zero in
the accumulator, so the next MAC into it starts a new sum. VACCR slice 3 is
undefined. VACCR in keeps the other two slices, so it reads the accumulator,
which must have been written before. VMOVA and VACCR out write ``vd`` with latency 4.

VLS ops (class 7)
-----------------

Element size ``e``: 0 byte, 1 half, 2 word (3 undefined). Addresses are byte
offsets into the DTCM, taken modulo ``DTCM_BYTES``, so an access that runs past
the top wraps to offset 0. Any byte alignment is legal.

.. list-table::
   :header-rows: 1

   * - MJ
     - Mnemonic
     - Body
     - Operation
   * - 0
     - VLD ``vd, [ra + simm7*2^e]``
     - ``vd[18:15] ra[14:10] e[9:8] pi[7] off[6:0]``
     - ``vd`` = ``VLEN/8`` bytes from the address
   * - 1
     - VST ``vs, [ra + simm7*2^e]``
     - ``vs[18:15] ra[14:10] e[9:8] pi[7] off[6:0]``
     - store ``vs``
   * - 2
     - VLDS ``vd, [ra], rs, e``
     - ``vd[18:15] ra[14:10] e[9:8] rs[4:0]``
     - element ``i`` from ``ra + i*rs``
   * - 3
     - VSTS ``vs, [ra], rs, e``
     - ``vs[18:15] ra[14:10] e[9:8] rs[4:0]``
     - element ``i`` to ``ra + i*rs``
   * - 4
     - VSTM ``vs, [ra + simm4*2^e], lp``
     - ``vs[18:15] ra[14:10] e[9:8] pi[7] lp[6:4] off[3:0]``
     - store the bytes of ``vs`` whose ``lp`` bit is set

Post-increment (``pi``) works as for scalar ops and writes ``ra`` with latency
1 on the scalar side. The stride ``rs`` of VLDS and VSTS is a signed byte
count. A strided access holds vector issue until all its elements are done.
It first spends one cycle forming its element addresses, with no bank access.
Then each cycle it serves, in every bank, the oldest pending bank row together
with every other pending element in that row, so it takes as many cycles as the
largest number of distinct rows that its elements need in one bank (at least
one). The address cycle is hidden when a contiguous op of the same packet runs
ahead of it. Slot 0 runs first, except that a load in slot 1 goes ahead of a
store in slot 0, and a second strided op in the packet pays its own address
cycle. A strided store that writes only part of a bank word keeps that bank
busy one more cycle for the merge, so it takes one cycle more each time the
next row it needs is in that bank, unless that bank was written while the
access still waited for another of its banks.

``.new`` operands
-----------------

A source marked ``N`` (and a guard with ``GN``) takes the value that a SALU op
of the same packet writes to that register or predicate. It is legal for a
guard, the data of ST, the register of BR, and the scalar operand of a vector
op (VARITHS, VCMPS, VBCST, VWIN, VMACS, VMACB). It is illegal, and raises the
illegal-packet exception, when no SALU op of the packet names that register as
its destination, or when a producer itself has a ``.new`` guard. Every SALU op
naming the register is a candidate, and the one that passes its guard supplies
the value. If none passes, ``.new`` reads the register's value at packet start.
Two passing candidates are a write collision.

Write collisions
----------------

Two writes in one packet that pass their guards and target one scalar
register, predicate or vector register raise the write-collision exception,
whatever their latencies, and the packet has no effect. The writers are the
SALU results, MVC to a scalar register, MVC to PRED (which writes all
predicates), a scalar load or VEXT destination, the scalar and vector
post-increments, and the vector destinations of the VALU, VMAC and VLS ops.
Complementary guarded writes are legal.

Shadow rules
------------

The hardware does not check these rules. The reference model flags every
violation, and the random generator never produces one.

- No packet reads a register (scalar, predicate, vector, lane predicate)
  inside the shadow of a pending write to it, that is, after the producer and
  before the packet that first sees the result. Accumulators have no shadow,
  because every VMAC op reads and writes them in vector-packet order.
- A write issued inside the shadow of a pending write to the same register
  lands strictly after it.
- A scalar and a vector access to overlapping bytes with no SYNC (with ``m``)
  between them is flagged. Two stores of one packet to overlapping bytes are
  flagged.
- VEXT outside the window given above is flagged.

Under these rules no stall, bubble or drain changes a result.

Memory ordering
---------------

Scalar accesses take effect in program order, and so do vector accesses.
Inside one packet, loads see memory as it was before the packet's stores (this
holds for the two VLS slots, which the hardware serializes with loads first).
Between the two sides, SYNC with ``m`` is the only ordering point: it waits
until every earlier vector load and store has completed.

SYNC
----

SYNC holds the scalar side until every vector packet forwarded before it has
issued, no pending write to a vector register named in ``mask`` remains, and
with ``m`` every earlier vector memory access has completed. The vector ops of
the SYNC's own packet are forwarded after it completes. SYNC inside the delay
packets of a branch is illegal.

Branches
--------

A branch, BR or return has 3 delay packets, counted in executed packets. The
static shadow of a packet holding a branch op is the 3 packets that follow it
in execution order. They are its delay packets whether or not its guard
passes, so no interrupt or halt is taken before them and a step runs them with
the branch packet. A branch op, a return or a SYNC in that shadow raises the
illegal-packet exception. A scalar load or store in the third delay packet is
also illegal, so that interrupt entry never waits for one (VEXT is allowed
there). A move to ISTP anywhere in the shadow is
illegal as well, because it would send an interrupt that is already waiting for
the shadow to another vector line. If a loop end packet sits among the
delay packets it does its back-edge and decrement as usual. If the branch
lands right after a loop end packet, the branch target replaces the back-edge
target and the count is still decremented.

Hardware loops
--------------

LOOP0 and LOOP1 each hold a start address, an end packet address and a
count. Either loop may be the outer one, and a setup of a live loop starts it
again. Rules:

- The loop start must be the first op of a packet, in the first pass as
  well as after a back-edge, and the model flags other starts. A start
  inside a packet runs correctly but can cost 2 cycles per loop entry on the
  small build.
- The end packet must be at least 3 packets after the setup packet in
  execution order. A MVC to LC must also come at least 3 packets before the
  end packet it affects, a MVC to LE at least 3 packets before both the old
  and the new end packet, and a MVC to LS at least 7 packets before the end
  packet. The new start address is read in EX1 and reaches the ITCM
  request a cycle later, and that request can wait up to 3 cycles for the
  bank behind the DMA. A return (RETI, RETN or RETE) between the move and
  the end packet lifts this rule, because the return reloads fetch from the
  committed loop registers. The model flags a shorter distance.
- When the end packet executes with count above 1, the count drops by one and
  the next packet is the start packet, with no bubble. With count 1 or 0 the
  count becomes 0 and execution falls through. A setup writes its count to LC
  as given, so a count of 0 reads back as 0 and runs the body once. When both loops end on one packet,
  LOOP0 is handled first, and LOOP1 only when LOOP0 falls through.
- Both bodies together must fit the 32-packet loop buffer, which records
  packets in the order they run. A loop is live from its setup, or from a MVC
  that writes a count above 0 to its LC, while its count is above 0, and a
  loop set up with count 0 is live for its single pass. The start packet of
  a loop takes slot 0, or the slot after the previous packet when it runs
  inside the body of the other live loop. Every later packet that runs from
  LS to LE of a live loop takes the next slot, and a back-edge returns to the
  slot of its start packet, so each pass is recorded over the one before. A packet that would take the 33rd slot of a
  pass raises the loop-overflow exception. For bodies with no taken branch
  inside them this is their packet count, inner body once plus the outer
  packets around it. A branch taken inside a body counts the packets as they
  run, so a packet run twice in one pass takes two slots and a skipped
  packet takes none. A later pass that runs other packets than the one
  before it reads them from fetch and records them in their slots, with the
  same results.
- After a return (RETI, RETN or RETE) into the body of a live loop, and
  after a MVC to LS commits, the pass records nothing and raises no loop
  overflow until the next back-edge of the outermost live loop, where
  recording and counting start again from that loop's start slot. Such a
  pass reads no recorded packet, so its packets come from fetch, and it
  still has zero-cycle back-edges. A legal program therefore never
  faults, and an interrupt can move an overflow at most one outer pass
  later.
- A setup, a MVC to LS or LE, and a loop whose count becomes 0 (by falling
  through or by a MVC to LC) release the recorded packets that no longer lie
  from LS to LE of a live loop.
- Fetch does not follow DMA writes into code that it already holds. A
  packet runs the words it was recorded with when a pass reaches it at the
  slot where it was recorded while a live loop covers it. Every other packet
  comes from fetch, and a fetched line, or a released slot that the exit
  after an earlier LE reads, runs the words it was read with until the next
  redirect. Redirects are taken branches, returns, interrupt and exception
  entry, and leaving a halt (resume or step). The rule holds for each
  128-bit ITCM word on its own, so a packet that runs while its words are
  written may mix old and new ops. A DMA write to the ITCM never releases
  the loop buffer and never costs a back-edge cycle. To run code that the
  DMA has written, software lets every loop over it fall through or writes
  its count to 0, and takes a redirect after the write response.
- A guarded setup whose guard fails changes nothing.
- Loop state is architectural in the LC, LS and LE control registers. A
  handler that uses loops saves and restores them.

Control registers
-----------------

MVC reads and writes the control registers listed in the interface
specification (section Control registers). Writes to read-only registers and
reads or writes of undefined numbers raise the illegal-packet exception.

Interrupts and exceptions
-------------------------

The vector table holds one fetch line per entry at ``ISTP + entry *
ISSUE_W*4``. Entry 0 is the NMI, entry ``n+1`` is irq ``n`` and entry 17 is
the exception vector.

An irq is taken when GIE and its IER bit are set, and the NMI whenever the NMI
active bit is clear. Priority is NMI, then irq 0 to 15. An interrupt is taken at
the boundary before the packet in EX1, which must not be a delay packet. That
packet and everything younger is discarded and re-executed after return. Entry
saves the return address (the discarded packet) in IRP or NRP, moves GIE to PGIE
(irq) or NPGIE (NMI) and clears GIE, sets NMI active for an NMI, and pulses
``irq_ack_o``. RETI restores GIE from PGIE, RETN restores GIE from NPGIE and
clears NMI active.

An exception discards the faulting packet, which commits nothing, saves its
address in EPC, its cause in ECAUSE and its data address in EADDR, moves GIE to
EPGIE and clears GIE, sets exception active, and jumps to entry 17. If the
faulting packet is a delay packet of a taken branch, EBT receives the branch
target modulo ``ITCM_BYTES`` and EBD the number of delay packets still owed,
counting the faulting one. RETE restores GIE from EPGIE, clears exception active, and, if EBD is
non-zero, re-arms the branch so that it lands at EBT (bits 1:0 ignored, as for
the returns) after EBD more packets. These
packets are the branch's last EBD delay packets, with the rules of those
positions, so a scalar load or store in the one in the third position is
illegal. An exception while exception active is set is a double fault: the
core halts with ``exc_cause_o`` showing cause 15, ECAUSE 15, and the faulting
packet as its PC. It writes only ECAUSE, so EPC, EADDR, EBT and EBD keep the
values of the first fault. EBT and EBD are 0 after an exception outside the
delay packets of a taken branch. A fault inside RETE's own delay packets
replaces the re-arm that RETE carried.

When one packet has several faults, the exception raised is the first of:
illegal packet, write collision, misaligned access, loop overflow, bus error.
The PC wraps modulo ``ITCM_BYTES``.

.. list-table::
   :header-rows: 1

   * - Cause
     - Name
     - Raised by
   * - 1
     - illegal packet
     - undefined encoding, class overflow, chain too long, illegal ``.new``, branch, return, SYNC or move to ISTP in a delay packet, scalar load or store in the third delay packet, bad control register access
   * - 2
     - write collision
     - two passing writes to one register in a packet
   * - 3
     - misaligned access
     - scalar load or store not aligned to its size
   * - 4
     - bus error
     - SLVERR or DECERR on the AXI master
   * - 5
     - loop overflow
     - a packet that would take the 33rd slot of a pass in the loop buffer
   * - 15
     - double fault
     - an exception with exception active set (halts)

Handler save and restore
------------------------

A handler saves only what it uses. The sequence for full vector state, using
``r1`` as a pointer into a save area in the DTCM:

#. SYNC with every vector register in the mask and ``m`` set, so that every
   pending vector result and memory access has landed.
#. For each vector register: VST to the save area.
#. For each lane predicate: VLPMOV into a free vector register, then VST.
#. For each accumulator: three VACCR out ops (slices 0 to 2), each followed by
   a VST of the vector register four packets later.
#. MVC out of the loop registers and PRED, ST to the save area.

Restore runs the same steps in reverse with VLD, VLPMOV (dir 1) and VACCR
(dir 1), then a SYNC with ``m`` before the return so that the program never
sees a half-restored state.

FIR schedules
-------------

The reference kernel is a 64-tap real int16 FIR over 2,048 outputs,
``y[n] = sat16(round((sum over k of h[k]*x[n+k]) >> 15))`` with the sum in the
48-bit accumulator and half-up rounding, hand modulo-scheduled on each build.
Both schedules keep the MAC slot busy in every kernel packet but the one or two
packets per output vector that move the sum out, and both hardware loops end on
the same packet, so back-edges cost nothing.

Small build (8 lanes, 8 banks of 32 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Sixteen vector registers cannot hold 64 taps and the inputs, so the taps are
streamed. An output vector ``i`` (samples ``8i`` to ``8i+7``) takes 64 MACs in
an inner loop of 4 iterations of 16 packets, one tap per packet. Iteration
``j`` handles taps ``16j`` to ``16j+15``. With ``X[m] = x[8m .. 8m+7]``:

.. list-table::
   :header-rows: 1

   * - Register
     - Holds in iteration ``j``
   * - ``v0``, ``v1`` (T0, T1)
     - taps ``16j .. 16j+7`` and ``16j+8 .. 16j+15``
   * - ``v2``, ``v3`` (XA, XB)
     - ``X[i+2j]``, ``X[i+2j+1]`` for taps ``16j .. 16j+7``
   * - ``v4``, ``v5`` (XC, XD)
     - ``X[i+2j+1]``, ``X[i+2j+2]`` for taps ``16j+8 .. 16j+15``
   * - ``v6``, ``v7`` (W0, W1)
     - windows from VWIN, alternating
   * - ``v8`` (O)
     - the output vector from VMOVA
   * - ``r1`` to ``r8``
     - lane numbers 0 to 7 for VMACB
   * - ``r9`` to ``r16``
     - byte shifts 0, 2, ..., 14 for VWIN

Packet ``p`` of the body issues ``VMACB a0, W[p mod 2], T[p div 8], lane p mod
8`` and ``VWIN W[p mod 2]`` for the tap two packets ahead, from (XA, XB) or
(XC, XD). The windows for taps 0 and 1 of the next iteration come from the next
iteration's XA and XB, which are loaded between their last read (packet 5) and
packet 10. XC and XD for the next iteration are loaded in packets 14 and 15 or
0 to 2, T0 in packets 8 to 12 and T1 in packets 0 to 4. Each iteration makes 6
aligned 16-byte loads, two per packet at most, and the two loads of one packet
use opposite halves of the banks, so they never meet each other.

The outer loop (count 256) adds one packet per output vector before the inner
loop. It sets up LOOP0, moves the finished sum out with VMOVA (shift 15,
half-up rounding, saturation, clear), and stores the output vector moved out
one outer iteration earlier. That is 65 packets per output vector, so the
MAC slot is busy in 64 of 65 kernel packets (98.5%) without contention.

Against the DMA, the kernel's loads occupy 24 bank-cycles per 16 packets and a
DMA stream of one beat every 2 cycles occupies 4 bank-cycles per 2 cycles. A
vector load that meets the DMA on a bank loses at most one cycle per round
robin turn. With half the loads meeting a DMA beat and the DMA winning half of
those turns, the expected loss is about 6 cycles per output vector, which keeps
the MAC slot busy in about 90% of cycles against a target of 85%.

Large build (64 lanes, 16 banks of 128 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

One register holds all 64 taps. An output vector ``i`` (64 samples) needs
``X[i]`` and ``X[i+1]`` with ``X[m] = x[64m .. 64m+63]``. The outer body is
unrolled twice so that the input pair of the next output vector loads into the
other register pair while the current one is still read.

.. list-table::
   :header-rows: 1

   * - Register
     - Holds
   * - ``v0`` (T)
     - taps 0 to 63, loaded once
   * - ``v1``, ``v2`` and ``v6``, ``v7``
     - input pairs for even and odd output vectors
   * - ``v3``, ``v4`` (W0, W1)
     - windows, alternating
   * - ``v5`` (O)
     - the output vector
   * - ``r1``, ``r2``
     - lane number for VMACB and byte shift for VWIN, advanced by ADDI in every packet

Each half of the outer body has two packets before an inner loop of 16
iterations of 4 packets. The two packets issue the VWINs for taps 0 and 1,
move the previous sum out (VMOVA with clear) and store the output vector of the
half before, reset ``r1`` and ``r2``, and set up LOOP0. Inner packet ``p``
issues ``VMACB a0, W[p mod 2], T, r1`` and the VWIN for tap ``p+2``. The two
VWINs of the last inner iteration compute unused windows, which the next half
overwrites. That is 66 packets per output vector, so the MAC slot is busy in
97% of kernel packets. The kernel loads 256 bytes per output vector, so the DMA
meets it in at most two packets in 66.
