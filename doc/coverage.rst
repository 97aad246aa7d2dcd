Coverage
========

We measure line and branch coverage of ``rtl/`` in Verilator, because the simulator that runs the
regression counts neither. The top-level testbench and every unit testbench are built a second
time in Verilator with coverage counters, every test of their lists is run with the same seed and
plusargs as in ``make test``, and the counts of all runs are merged. The figures below are the
merged result over all testbenches, since a unit testbench reaches corners that the top level
cannot steer to.

``make coverage`` does all of this and fails when a testbench does not build, when a test fails
that is not listed in ``dv/tests/known_issues.list``, or when line or branch coverage of the whole
of ``rtl/`` is below 90%. The Makefile picks the target up from ``dv/coverage/coverage.mk``.

Running it
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Command
     - What it does
   * - ``make coverage``
     - Builds, runs every test (four at a time), merges and reports.
   * - ``make coverage-report``
     - Reports again from the data of the last run, for instance after editing the exclusions.
   * - ``python3 dv/coverage/run.py --bench rx``
     - Runs one testbench only (``top`` or a unit name). ``--test NAME`` picks single tests.

``COVERAGE_JOBS`` sets how many tests run at once (4 by default) and ``COVERAGE_TARGET`` the
threshold. Everything lands in ``build/coverage/``:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File
     - Contents
   * - ``report.txt``
     - Figures per unit and per file, the points each exclusion removed, and every uncovered
       line range and branch arm.
   * - ``merged.dat``
     - Merged Verilator coverage data, readable by ``verilator_coverage``.
   * - ``annotate/``
     - Every source file with its counts in the margin (``%000000`` marks a line never run).
   * - ``tests.txt``, ``logs/``
     - Verdict and run time of each test, and its log. The next run starts the slowest tests first.

How the counts are taken
------------------------

The testbenches are built with ``--coverage-line`` and ``--assert``, so the design assertions
stay armed while coverage is collected. Toggle coverage is off. Verilator places a counter on
every block of procedural statements and on every arm of an ``if``, ``case`` or ``?:``, including
the implicit ``else`` of an ``if`` without one. From these we count:

* a *line* is a source line inside a procedural block, and it is covered when the block that holds
  it ran at least once. Continuous assignments without ``?:`` carry no counter and do not count.
* a *branch* is one arm of an ``if``, ``case`` or ``?:``, and it is covered when it was taken at
  least once.

Counts are summed over instances and parameter sets of a module, so a line is covered when any
instance ran it. Verilator starts two-state. A test with ``+init=random`` starts from random
register and memory contents (``+verilator+rand+reset+2``), in the testbench as well as in the
design, and the others start from zero.

The generated C++ of these testbenches is large (over 100 MB for the top level), and Verilator
inlines every testbench task at each of its calls, which leaves single functions of several
megabytes. We build it unoptimized
(``OPT_FAST=-O0``) with ``-fno-inline-funcs-eager``. The top level then builds in about six
minutes, where the default optimization had compiled less than a tenth of it after ten.

Results
-------

Figures from one full run of every test list, 97 tests of which 91 passed. The six that failed
(latency, tag caps, shaping, loaded latency, ``restart_burst`` and ``ack_sent_cycle``) fail in the
regular regression as well and are listed as known issues. The run took 47 minutes with four tests
at a time on a shared machine, most of it in the top-level reset and throughput tests (5 to 20
minutes each), so the half-hour CI budget needs more parallel jobs.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - common
     - 16 of 16
     - 100.0%
     - 14 of 14
     - 100.0%
   * - complete
     - 477 of 477
     - 100.0%
     - 157 of 157
     - 100.0%
   * - csr
     - 320 of 327
     - 97.9%
     - 123 of 130
     - 94.6%
   * - guard
     - 85 of 85
     - 100.0%
     - 31 of 31
     - 100.0%
   * - ingress
     - 298 of 298
     - 100.0%
     - 126 of 126
     - 100.0%
   * - rx
     - 730 of 732
     - 99.7%
     - 231 of 233
     - 99.1%
   * - shaper
     - 229 of 229
     - 100.0%
     - 80 of 81
     - 98.8%
   * - target
     - 702 of 702
     - 100.0%
     - 306 of 306
     - 100.0%
   * - top
     - 6 of 6
     - 100.0%
     - 2 of 2
     - 100.0%
   * - tx
     - 684 of 684
     - 100.0%
     - 330 of 330
     - 100.0%
   * - total
     - 3547 of 3556
     - 99.7%
     - 1400 of 1410
     - 99.3%

``common`` is the package, the FIFO and the RAM wrapper, and ``top`` is ``hsk_top``.

Exclusions
----------

Exclusions live in ``dv/coverage/exclusions.txt``, one a line with its reason. Each removes a
whole function, a conditional block or the points on matching lines, never a bare line number,
so they keep up with edits to the RTL. The report counts the points that each one removed and
names any exclusion that no longer matches.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Excluded
     - Reason
   * - Code inside ```ifndef SYNTHESIS`` in every RTL file
     - Assertions and the helper logic that only they read. This is not part of the design.
   * - ``crc16_slot`` (``hsk_pkg``), ``crc_rows`` (``hsk_tx_crc16``) and ``state_bits``
       (``hsk_tx_pack``)
     - These functions run at elaboration only, to compute parameters (the CRC XOR trees and a
       slot 0 mask), and never during simulation.
   * - The ``else`` of the tag range checks on ``hdr_view`` and ``walk_view`` in
       ``hsk_complete``
     - At full size every tag value is below the tag count, so the check never fails. It matters
       only in a reduced configuration.
   * - Case arms whose whole body is ``return`` (``rsp_matches``, ``pend_kind`` and ``elem_kind``
       in ``hsk_complete``, and their like elsewhere)
     - Not measurable. Verilator never counts such an arm, even when it is taken. The function
       around the arm is counted.

The last entry is a limit of the tool, not unreachable code. A small example shows it: a function
whose case arms each ``return`` reads zero on every arm, while the same function written with an
assignment per arm and one return at the end reads the true counts.

What is not covered
-------------------

The few points that no test reaches are listed here by unit. Line numbers are those of the RTL
that was measured and move with edits, so ``report.txt`` of the latest run is the reference.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Where
     - What is missed
   * - ``hsk_csr`` (write decode)
     - Writes to the EtherType and IRQ enable registers. No test changes the EtherType from its
       reset value or enables an interrupt.
   * - ``hsk_csr`` (read decode)
     - Reads of the IRQ status, IRQ enable and the upper session-up word (peers 32 to 63), and
       a read of a staged guard row. The CSR test reads neither.
   * - ``hsk_csr_fault_log``
     - Saturation of the overflow counter, which needs more dropped faults than the counter holds.
   * - ``hsk_rx_elem``
     - A session reset of the peer while a response frame waits for its frame end. The wait is
       then cancelled without accepting the frame.
   * - ``hsk_rx_parse``
     - The beat counter held at its maximum. Only a frame of 32 beats or more reaches it, far past
       the largest legal frame of 12 beats, and the MAC models never send one.
   * - ``hsk_token_bucket``
     - A rate larger than the burst, where the level is clamped to the burst. The tests always set
       a burst of at least one cycle of rate.

Every other line and arm in ``rtl/`` was reached. The first two rows need only a few more APB
accesses in the CSR test. The others need a directed case (a session restart timed into a response
frame, an overlong frame from the MAC, a bucket with rate above burst).

Limits of the measurement
-------------------------

A test that fails stops at ``$fatal`` and writes no coverage data, so the tests listed as known
issues add nothing to the figures while they fail.

Verilator checks concurrent assertions, but not the sequence operators ``or``, ``within`` and
``[->N]``, so a property that uses them is checked only by the regular regression.

The testbenches hold no covergroups or cover properties, so there are no functional cover points
to report yet.
