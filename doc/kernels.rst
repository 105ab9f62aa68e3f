Benchmark kernels
=================

Besides the FIR (Instruction set, section FIR schedules), six kernels are
hand-scheduled for the core. Each is one Python module that places the
program and its data and computes the expected results with NumPy or SciPy.
We keep one schedule per kernel, written for any ``VLEN`` from 128 to 1024,
and run it on the small, mid and large builds. Loop bodies hold at most four
ops and one SALU op per packet, so one body serves every build, while the
straight-line code is packed for the build at hand.

All kernels share a few habits:

- Straight-line code around the loops is placed by an in-order list
  scheduler (``dv/kernels/schedule.py``). It puts every op into the first
  packet where its unit is free and its operands have landed, and gives every
  packet without a vector op a filler ``VBCST v15``. Vector latencies are
  counted in vector packets, so a scalar-only packet would not let them pass.
- Loop bodies are written out packet by packet, with loads placed exactly
  four packets ahead of their consumer and rotating register names where a
  register is live across the load latency.
- Where a pipelined loop has a fill or drain stage, we run extra iterations
  on padded data and seed the state so that those iterations cannot change a
  result. This keeps the loop bodies uniform and short enough for the
  32-packet loop buffer.
- Results are stored with ``VST`` or ``ST`` and checked in the final DTCM
  image. The write log is compared with the reference model as for every
  other test, and the model must raise no flag.

Figures
-------

Packets are counted by the reference model from the first kernel packet
(label ``outer``) to the closing ``SYNC`` (label ``kend``), both inclusive.
MAC packets issue ``VMAC``, ``VMACS``, ``VMACB``, ``VDOT8`` or ``VCMUL``.
Cycles are the testbench's count over the same window in the simulator
(seed 1, no DMA traffic), so they include bank conflicts and queue stalls.

.. list-table::
   :header-rows: 1

   * - Kernel
     - Problem
     - Build
     - Packets
     - MAC packets
     - Cycles
   * - Dot product
     - 4,096 int16 pairs
     - small / mid / large
     - 552 / 179 / 121
     - 512 / 128 / 64
     - 555 / 182 / 124
   * - Max index
     - 4,096 int16
     - small / mid / large
     - 1,715 / 483 / 283
     - none
     - 1,720 / 488 / 288
   * - Autocorrelation
     - 1,024 int16, 32 lags (64 on large)
     - small / mid / large
     - 4,146 / 1,038 / 1,038
     - 4,096 / 1,024 / 1,024
     - 4,150 / 1,042 / 1,042
   * - Cascaded IIR
     - 4 biquads, ``VLEN/16`` channels, 2,048 samples in all
     - small / mid / large
     - 6,221 / 1,613 / 1,613
     - 5,180 / 1,340 / 1,340
     - 6,743 / 1,751 / 1,751
   * - LMS
     - 128 samples, 32 taps (64 on large)
     - small / mid / large
     - 9,094 / 9,219 / 9,987
     - 1,024 / 256 / 256
     - 9,482 / 9,479 / 10,247
   * - VQ MSE
     - 16 components, 64 codewords, 64 inputs (128 on large)
     - small / mid / large
     - 10,617 / 2,655 / 2,655
     - 8,448 / 2,112 / 2,112
     - 16,683 / 4,243 / 4,243

Dot product
-----------

``x . y`` of two int16 vectors with a 48-bit sum per lane. The result is the
exact sum, wrapped to 48 bits and stored sign-extended as an int64.

The loop body has 4 packets and each packet loads the next ``x`` and ``y``
vectors into one of four register pairs (``v0`` to ``v3`` and ``v4`` to
``v7``) and issues ``VMAC a0`` on the pair loaded four packets earlier. The
MAC and both load slots are busy in every loop packet. The ``y`` array starts
an odd number of vectors after ``x``, so the two loads of a packet use
opposite halves of the banks. The loop reads four vectors past the end of
each array.

The lane sum takes the three 16-bit slices of ``a0`` out with ``VACCR``. Each
slice is split into its even and odd lanes as unsigned int32 values (``VLOGIC``
with a ``0x0000ffff`` mask and ``VSHI`` right by 16), added, and folded by
``VWIN`` rotations and int32 adds until lane 0 holds the slice sum. The three
slice chains are interleaved to cover the VALU latency. After a ``SYNC``, three
``VEXT`` bring the sums to the scalar side, where
``low = s0 + (s1 << 16)`` with its carry and ``high = s2 + (s1 >> 16) + carry``
are formed, and ``high`` is sign-extended from bit 15.

The reduction costs 40 packets on the small build and 57 on the large one, so
on the large build it is close to the loop itself for this length.

Max index
---------

The maximum of an int16 array and the first index where it occurs.

Four lane sets keep their own state so that every set sees the VALU latency
behind each update. Set ``u`` takes vectors ``4k + u``.

.. list-table::
   :header-rows: 1

   * - Register
     - Holds
   * - ``v0`` to ``v3``
     - samples of the four sets
   * - ``v4`` to ``v7``
     - running maxima
   * - ``v8`` to ``v11``
     - ramp value when the lane last won, per lane
   * - ``v12``
     - index ramp, lane ``i`` = ``4Lk + i`` in iteration ``k`` (``L`` lanes)
   * - ``lp0`` to ``lp3``
     - lanes where the new sample is strictly greater

The loop body has 13 packets for four vectors: four ``VCMP`` (greater than),
four ``VARITH MAX`` with the loads of the next four vectors, four ``VSEL`` of
the ramp into the index registers, and one ``VARITHS`` that moves the ramp on
by ``4L``. Only the ramp of set 0 is kept, and set ``u`` adds ``uL`` after the
loop. A strict compare keeps the first index inside a lane.

After the loop, the four maxima are merged and folded with ``VWIN``
rotations until every lane holds the maximum. Each set then selects its index
where its maximum equals it (``0x7fff`` elsewhere), and a ``MIN`` fold over
sets and lanes gives the first index.

Autocorrelation
---------------

``r[k] = sum over n of x[n] * x[n+k]`` for ``k`` from 0 to ``G*L-1``, with
``G = max(1, 32/L)`` lag groups. The sequence is padded with zeros, so every
lag sums over all ``N`` samples. The result is stored exactly as the three
16-bit slices of each 48-bit lane, one vector per slice and lag group.

Lags go across the lanes. For sample ``n`` and group ``g`` the kernel loads
the unaligned window ``x[n + gL ..]`` and issues
``VMACB a_g, window, window_n0, r0`` with ``r0 = 0``, where ``window_n0`` is
the group 0 window of the same sample, whose lane 0 is ``x[n]``. One such task
runs per packet:

- the window load for task ``t`` (``VLD`` at byte alignment) sits four
  packets ahead of its MAC, in a ring of ``max(4, G+3)`` registers rounded up
  to a multiple of four (``v0`` to ``v7`` on the small build, ``v0`` to ``v3``
  on the others), so the group 0 window lives until the last group of its
  sample has used it,
- the window pointer ``r1`` moves on by one sample in the first task of each
  sample (``pi``), and the other groups use the offset ``gL - 1``.

The loop body is 8 packets on the small build and 4 on the mid and large
builds. It holds no scalar load, VALU or SALU op, so only the vector load
unit meets the DTCM and the MAC slot is busy in every loop packet. An
earlier form that took ``x[n]`` by a scalar load lost every second cycle on
the mid and large builds, because the scalar load and the window fell in the
same bank in nearly every packet.

Cascaded IIR
------------

Four direct form I biquads with Q14 coefficients, on ``L`` independent
channels, one per lane::

    acc  = b0*x[t] + b1*x[t-1] + b2*x[t-2] - a1*y[t-1] - a2*y[t-2]
    y[t] = sat16((acc + 2^13) >> 14)

The coefficients are an eighth-order Butterworth low-pass (cutoff 0.25 of the
Nyquist rate) with the gain spread evenly over the sections. The expected
output comes from the fixed-point recursion written out in NumPy. We also
run ``scipy.signal.sosfilt`` with the quantized coefficients on the
even channels, which stay small enough not to saturate, and require the two to
agree within 48 LSB (they differ by about 3.5 LSB). The odd channels run at
full scale and saturate.

Each section reads its input and writes its output through a delay line in
the DTCM, one vector per sample. Round ``n`` runs section ``s`` on sample
``n - s``, so a round only reads what earlier rounds stored and its four
sections are independent. A section takes six packets of the MAC unit: five
``VMACS`` with coefficient registers (the first with ``ow``) and one ``VMOVA``
(shift 14, half up, saturated).

.. list-table::
   :header-rows: 1

   * - Resource
     - Use
   * - ``r1`` to ``r5``
     - delay line pointers for the input, the three inner signals and the output
   * - ``r10`` to ``r29``
     - ``b0``, ``b1``, ``b2``, ``-a1``, ``-a2`` of each section
   * - ``v0`` to ``v3``
     - operands, each loaded four packets ahead of its MAC
   * - ``v4``, ``v5``
     - section outputs, stored four packets after the ``VMOVA``

The loop body is 24 packets per round, with one MAC-unit op in every packet
(83% MAC ops). Loads for the first four packets of a round are issued at the
end of the round before, and the store of the last section lands four packets
into the next round, so the first round stores a zero output of a round that
never ran. Each pointer moves on once per round by ``ADDI``, in a packet
chosen so that every access offset fits the ``simm7`` word field (at most two
vectors back on the large build). The loop runs ``N + 3`` rounds, and the
delay lines carry zero padding before and after the samples.

LMS
---

An adaptive FIR with ``M = max(32, L)`` taps and a Q15 step ``mu = 0.25``::

    y[n] = sat16((w . u + 2^14) >> 15),   u = x[n .. n+M-1]
    e    = sat16(d[n] - y[n])
    g    = (mu * e + 2^14) >> 15
    w    = sat16(w + sat16((g * u + 2^14) >> 15))

The desired signal comes from an unknown FIR plus noise, with a few
full-scale samples so that the error saturates. The reference is the same
loop in NumPy.

The weights of one sample depend on the error of the one before, so samples
cannot overlap and every sample is one dependent chain:

#. Unaligned loads of ``u`` and ``M/L`` MACs into ``a0``.
#. The lane sum of ``a0``, as for the dot product (``v5`` to ``v7`` and
   ``v9`` to ``v14``).
#. ``SYNC``, three ``VEXT``, and the rounding and saturation on the scalar
   side, which needs only ``2*s1 + (s2 << 17) + ((s0 + 2^14) >> 15)``.
#. The error, the step, and the store of ``y[n]``.
#. ``u`` reloaded, ``VMACS`` with the step into ``a1`` and up, ``VMOVA``
   (shift 15, half up, saturated) and a saturating add into the weights
   ``v0`` to ``v3``.

One sample takes 71 packets on the small build, 72 on the mid and 78 on the
large, of which 4 are the branch and its delay packets. The loop uses a
branch because the body does not fit the loop buffer. Nearly all of the time
is the lane sum and its way to the scalar side.

VQ MSE
------

For every input vector and every codeword of a 64-entry codebook, the mean
squared error over 16 components,
``mse = (sum over d of (v[d] - c[d])^2 + 8) >> 4``, and the first codeword
with the smallest MSE. The data are centred 8-bit values in int16, so an MSE
fits 16 unsigned bits exactly (at most 65,025). The kernel stores the whole
MSE table, the least MSE and the best index of every input.

Inputs go across the lanes, ``L`` inputs per batch, stored transposed so that
component ``d`` of a batch is one vector. The codebook is read with scalar
loads. A codeword takes a period of 20 packets:

.. list-table::
   :header-rows: 1

   * - Slot
     - VALU
     - MAC unit
   * - 0
     - ``VBCST`` of codeword index ``c - 2``, store of its MSE
     - MAC 14 of ``c - 1``
   * - 1
     - ``VCMP`` unsigned less than the running minimum
     - MAC 15 of ``c - 1``
   * - 2
     - ``MINU`` into the running minimum
     - ``VMOVA`` of ``c - 1`` (shift 4, half up)
   * - 3
     - ``VSEL`` of the index
     -
   * - 4 to 19
     - ``VARITHS`` difference, component ``slot - 4`` of ``c``
     - MACs 0 to 13 of ``c`` from slot 6

The component vectors load four packets ahead of their difference into
``v0`` to ``v3``, and the codebook values three packets ahead into
``r11`` to ``r14``. Differences alternate between ``v4`` and ``v5``. The
MSE of codeword ``c`` lands in slot 6 of the next period and is used two
periods after its own, so the inner loop runs 66 periods. Before the first
batch ``a0`` is cleared whole, and before each batch it is loaded with
``0xffff0`` by ``VACCR`` (which moves out as ``0xffff``, above every real
MSE) and the running minimum with ``0xffff``, so the two periods that finish
codewords ``-2`` and ``-1`` cannot win. The batch setup and the result
stores add 7 packets, and the outer loop body is 27 packets. The VALU is busy
in every inner packet and the MAC unit in 17 of 20.

The simulator shows about 1.6 cycles per packet for this kernel. The scalar
codebook load and the component load of a packet meet in one bank about
every other packet, and the scalar side waits for the bank.

Instruction set notes
---------------------

The kernels run on the instruction set as it is. These additions would help
most:

- A lane sum of an accumulator into a scalar register, with the shift,
  rounding and saturation of ``VMOVA``. It would replace the 40 to 57
  packets of reduction in the dot product, and we estimate that it would cut
  the LMS sample chain to well under half its length.
- A maximum that also writes the lane predicate of the lanes where the second
  operand won. Max index would drop from 13 to 9 packets per four vectors.
- An unsigned saturating ``VMOVA``. VQ MSE could then take data wider than
  8 bits and still keep a valid running minimum.
