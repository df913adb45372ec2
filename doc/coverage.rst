Line and branch coverage
========================

You measure the line and branch coverage of the RTL with::

   make coverage

The target builds the top-level harness and every unit testbench in Verilator
with line coverage, runs the whole suite on them, merges the data and writes a
table by unit. Each unit of the table is one RTL file. The suite is the same as
in ``make test``: every seed of every unit in ``dv/unit`` and every line of
``dv/top/tests.list``. The target is not part of CI.

The result is written to ``doc/coverage_gaps.rst``, which holds the table and
every uncovered or excluded line and branch by file and line with its reason.
That file is generated, so you change the reasons in
``dv/scripts/coverage_reasons.txt`` and run the target again. The merged data is
left in ``coverage/merged.dat`` in the build folder, with an lcov copy in
``coverage/merged.info``.

Target
------

Every unit must reach 90% of its lines and 90% of its branches. A line or
branch that no test reaches is either covered by a new test or listed with its
reason. A unit that has no coverage point at all does not meet the target.

What is counted
---------------

Verilator places a line point on every block of procedural code and a branch
point on each arm of an ``if``, of a ``?:`` inside procedural code and of a
``case``. A point counts as covered when any instance of its file reached it,
in any test. Continuous assignments carry no point, so logic written as
``assign`` statements is not measured, and a file made only of instances and
assignments has no point.

A point is excluded only when it cannot be reached in the built design, for
example a constant function that runs when the design is elaborated, or a loop
guard that is always true at the built sizes. Each exclusion is a line of
``dv/scripts/coverage_reasons.txt`` and is listed in the generated file. The
default arm of a state register is not excluded, because a register that powers
up in an unused encoding reaches it in the first cycle, before the unit's reset
copy is high.

Build and run
-------------

The coverage build is tuned for build time and memory rather than run speed.
Modules are kept apart (``-fno-inline``), so every instance of one parameter set
shares its code, and the output is split into small files compiled one per job
(``--output-split``, ``--output-split-cfuncs`` and ``--output-groups 0``). The
fast path is compiled with ``-O1`` and the slow path with ``-O0``. One harness
build serves every top-level test. The unit testbenches are built one at a time
while the top-level tests run, so the build and the runs stay within 4 GB.
Their builds unroll loops of at most four iterations (``--unroll-count``),
because Verilator's default unrolling of the update testbench takes more than
5.5 GB. The limit changes no behaviour.

=======================  ===================================================
Variable                 Meaning
=======================  ===================================================
``COVERAGE_JOBS``        Compile jobs of the harness, and tests run at a time
                         (4)
``COVERAGE_BUILD_JOBS``  Compile jobs of each unit testbench build (3)
``TEST_TIMEOUT``         Wall-clock limit of one test in seconds
=======================  ===================================================

A test that fails, times out, writes no coverage data or cannot be built makes
the target fail, with a line that names it. So does a unit under target. A test
listed as a known failure still counts its coverage and does not fail the
target.

Run time
--------

These times were measured by ``make coverage`` on the shared machine, at a
load average between 30 and 38 on eight cores, so an idle machine is faster.

====================================  ==========================================
Step                                  Time
====================================  ==========================================
Harness, first build                  16 min 39 s with four jobs (commit c58cd1c)
Harness, after RTL changes            13 min 36 s with three jobs, 1.7 GB at the
                                      peak of the whole run (commit 8663675)
Harness, earlier grouped build        about 60 min
Core testbench                        9 to 16 min
Other unit testbenches                1 to 8 min each
The 56 top-level tests, three at      about 9 min, ``exact_fill`` alone 5 min
a time
Whole target                          about 48 min (commit 8663675)
Harness, after checker changes        11 min 37 s with three jobs (commit
                                      cefa505)
Harness, after more checker changes   9 min 21 s with three jobs (commit
                                      da4eeff, load average about 15)
The 60 top-level tests and the unit   9 min, with only the core and update
testbenches                           testbenches built again (commit da4eeff)
Harness, after the reset copies       17 min 3 s with three jobs (commit
                                      6357c9d, load average 20 to 35)
Harness, fresh build                  16 min 14 s with three jobs (commit
                                      f7110c1, load average 15 to 25)
The 72 top-level tests and the unit   20 min, every testbench built again
testbenches                           (commit f7110c1)
Whole target                          36 min (commit f7110c1)
Harness, fresh build                  9 min 26 s with two jobs (commit 57e1e11,
                                      load average about 9)
The 74 top-level tests and the unit   61 min, two at a time, every testbench
testbenches                           built again with two jobs (commit
                                      57e1e11, load average 17 to 29)
Whole target                          71 min with two jobs (commit 57e1e11)
The 110 top-level tests and the       15 min, three at a time, every testbench
unit testbenches                      built again (commit e0cbc14, 8 cores
                                      shared with layout runs)
The same, unit builds kept            10 min, two at a time (commit 5e1416b)
====================================  ==========================================

Verilator leaves an output file untouched when its text is the same, so a
rebuild recompiles only the files whose text changed. Coverage points are
numbered across the whole design, though, so a change that adds or removes a
point anywhere, in the RTL or in a checker, recompiles nearly every file.
