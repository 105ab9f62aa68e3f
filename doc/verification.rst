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
     - decode legality, DTCM arbitration, vector queue, RAM wrapper, VALU against the model's vector functions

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
