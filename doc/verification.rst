Verification
============

We check the RTL at the top level against a transaction-level reference model
and against independent NumPy and SciPy computations of each kernel. The model
and the tests are written from the ISA and interface documents only, without
reading the RTL, and where the two disagree the specification decides which is
fixed. A few hard units also have testbenches of their own.

Parts
-----

.. list-table::
   :header-rows: 1

   * - Part
     - Location
     - Job
   * - Reference model
     - ``dv/model/sy_model.py``
     - executes the ITCM and DTCM images packet by packet, writes the write log and flags every rule violation
   * - Encoding helpers
     - ``dv/model/isa.py``
     - op encoders, packet builder and image builder shared by tests, kernels and the generator
   * - Testbench
     - ``dv/tb/``
     - AXI4 master on the DMA port, AXI4 slave memory with random latency and error injection on the master port, interrupt driver, commit monitor, port checks
   * - Runner
     - ``dv/run_tests.py``
     - builds each program, runs the simulator and the model, compares the logs and the final DTCM, and runs each test's own checks
   * - Directed tests and kernels
     - ``dv/tests/``, ``dv/kernels/``
     - one program per feature group, plus the benchmark kernels
   * - Random generator
     - ``dv/gen/``
     - legal, flag-free random programs on fixed seeds
   * - Unit testbenches
     - ``dv/unit/``
     - decode legality, DTCM arbitration, vector queue, RAM wrapper

A test passes when the simulation ends without an assertion failure or
timeout, the model reports no flag, the two write logs are equal, the final
DTCM equals the model's outside the background-traffic window, and the test's
own checks hold. The testbench's cycle watchdog (``+max_cycles``) fails a run
that hangs.

Write log
---------

The commit monitor and the model both write the log below, one line per write,
in commit order. ``n`` is the index of the packet in commit order from 0. A
packet that raises an exception also takes an index and commits nothing. Hex is
lower case and fixed width.

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``n I id retpc``
     - interrupt taken before packet ``n`` (id 0 to 15, or 16 for the NMI)
   * - ``n X cause pc``
     - exception raised by the packet at ``pc`` (decimal cause)
   * - ``n @ pc``
     - header of a committed packet
   * - ``n R idx value``
     - scalar register write
   * - ``n P idx bit``
     - predicate write
   * - ``n C idx value``
     - MVC write to a control register, with the source value
   * - ``n V idx hex``
     - vector register write, most significant digit first
   * - ``n L idx hex``
     - lane-predicate write
   * - ``n A idx hex``
     - accumulator write, lane 0 least significant
   * - ``n M addr byte``
     - one DTCM byte written by the core

Inside a packet the header comes first, then R, P, C, V, L and A lines by
index, then M lines by address. Writes belong to the packet that issued them,
whatever their latency, and a vector op's writes belong to the scalar packet
that forwarded it. Writes whose guard failed are not logged, and the DMA's
writes are not logged. An MVC to PRED logs C 15 and a P line for every
predicate. The model replays the interrupt entries of the testbench's log at
the same packet boundaries, so handler packets are checked too.

Running
-------

``make test`` runs every test on the small, large and mid-span builds with seed
1, and ``make random`` runs random programs with seeds 1 to 8 on the same
builds. ``make mutants`` runs the mutant table. ``make test BUILD=small
TESTS=fir SEED=2`` runs one case with another seed.
``python3 dv/run_tests.py --model-only`` checks the programs on the model alone.
Tests listed in ``dv/tests/known_issues.txt`` run and are reported, but do not
fail the suite. That file is the project's one list of known issues, and also
holds missed targets and features not yet built, one line each with its
reason.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - Does not run
   * - ``make lint``
     - Verilator lint with every warning and slang with warnings as errors, on the RTL and the macro models of each build
     - the testbench, the unit testbenches or the model
   * - ``make elab``
     - synthesis elaboration of each build with latches, combinational loops and undriven or multiply driven nets refused
     - the macro models, which are black boxes, or any mapping or timing
   * - ``make unit``
     - the RAM wrapper, decode, vector queue and DTCM testbenches on the simulator, the DTCM one on the small and the large geometry
     - the mid-span geometry
   * - ``make test``
     - every top-level test and kernel with seed 1 on the small, large and mid-span builds, on the simulator, checked against the model
     - other seeds, coverage
   * - ``make random``
     - random programs with seeds 1 to 8 on the three builds
     - interrupts, exceptions or DMA traffic, which the generator does not produce
   * - ``make coverage``
     - every top-level test with seed 1 and the random programs with seeds 1 to 8 under Verilator on the small and large builds, with assertions, line, branch and user coverage, and the report below
     - the mid-span build (add it with ``COVERAGE_BUILDS``), toggle or expression coverage, the unit testbenches
   * - ``make mutants``
     - each row of the mutant table on a copy of the RTL, with its own test on the small build and seed 1
     - the large and mid-span builds

Coverage
--------

``make coverage`` builds the top-level testbench with Verilator, with
assertions, line, branch and user coverage on, for each build in
``COVERAGE_BUILDS`` (small and large by default). It runs every top-level test
with seed 1 and the random programs with seeds 1 to 8, at most
``COVERAGE_JOBS`` runs at a time (default 4). ``dv/coverage/report.py`` merges
the runs' coverage data and writes ``coverage_report.txt`` and
``coverage_missed.txt`` under ``build/coverage``. The target fails when a test
fails outside the known issues, when a run leaves no coverage data or the data
cannot be parsed, when line or branch coverage of the RTL named by
``rtl/sy_dsp.f`` is below 90%, or when a cover point of the plan has no hit.
Every exclusion of a line, branch, file or cover point sits in
``dv/coverage/exclusions.txt`` with its reason.

Verilator gives the testbench a random initial state as well as the core in
the random initial state tests, where the simulator randomizes only the core.

The cover points sit in ``dv/coverage/tb_cover.sv``, which is bound into the
testbench only for coverage runs. They read the ports, the trace signals, the
ITCM image and the request ports of the DTCM and the vector queue, and decode
each committed packet from the image. The counts are read from the coverage
data, because covergroup ``get_coverage()`` returns 0 under Verilator.

.. list-table::
   :header-rows: 1

   * - Group
     - Bins
   * - ``guard_cg``
     - every op class (SALU, CTL, SLS, VALU, VMAC, VLS) crossed with every guard form (none, true, complement, ``.new``)
   * - ``valu_type_cg``
     - VARITH, VARITHS, VSHI, VSHR, VCMP, VCMPS, VBCST and VSHUF crossed with int8, int16, int32 and complex int16
   * - ``mac_type_cg``
     - every VMAC op, whose element type is fixed by the op
   * - ``dotnew_cg``
     - ``.new`` guards, scalar sources and vector scalar operands, crossed with a producer that passes its guard or is predicated off
   * - ``irq_cg``
     - irq 0 to 15 and the NMI crossed with the boundary they are taken at: an ordinary packet, a loop back-edge, the last pass of the inner loop, the last pass of the outer loop, the packet after a SYNC
   * - ``exception_cg``
     - causes 1 to 5 and the double fault
   * - ``dma_burst_cg``
     - DMA reads and writes crossed with FIXED, INCR and WRAP bursts
   * - ``vls_cg``
     - contiguous and strided accesses crossed with a start off a bank word and with a wrap past the top of the DTCM
   * - cover properties
     - a SYNC after the vector queue was full, and every pair of DTCM requesters (scalar, vector, DMA write, DMA read) asking for one bank in one cycle

A boundary is classed by the last committed packet before the interrupt. It
is a back-edge when that packet is the end packet of an active loop and the
return address is the loop start, and the last pass of that loop when the
return address is anything else.
