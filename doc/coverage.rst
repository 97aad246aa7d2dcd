Coverage
========

We measure line and branch coverage of ``rtl/`` in Verilator, because the simulator that runs the
regression counts neither. The top-level testbench and every unit testbench are built a second
time in Verilator with coverage counters, the tests of ``dv/coverage/tests.list`` are run with
the same seed and plusargs as in ``make test``, and the counts of all runs are merged. The figures below are the
merged result over all testbenches, since a unit testbench reaches corners that the top level
cannot steer to. The same runs also count the test plan's cover points (Verification, Cover
points), so there is no separate run for them.

``make coverage`` does all of this and is part of ``make ci``. It fails when a testbench does not
build, when a test fails other than as a known issue (below), when line or branch coverage of the
whole of ``rtl/`` is below 90%, or when a cover point of ``dv/coverage/cover_points.txt`` was not
hit, is missing from the data, or is in the data but not in the list. The Makefile picks the
target up from ``dv/coverage/coverage.mk``.

Known issues come from two lists, ``dv/tests/known_issues.list``, which ``make test`` reads too,
and ``dv/coverage/known_failures.txt`` for tests that fail in the Verilator build alone. A line
names the test, the checks it may fail (rate figures, or in the second list also assertion
labels, joined by commas) and the reason. ``dv/coverage/run.py`` runs a listed test past its
assertions to its own report, so that a waiver never hides what the rest of the test would find.
The test counts as a known issue only when it reached its final report, every failure it printed
is one of its line's checks, and the report counts exactly its rate misses. A listed test that
fails for any other reason, times out or crashes fails ``make coverage``. For example,
``one_way_reads`` may read below its floor in this build, but a wrong data byte in it still fails
the run.

Running it
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Command
     - What it does
   * - ``make coverage``
     - Builds, runs the tests of ``dv/coverage/tests.list`` (``JOBS`` at a time), merges and
       reports. Without the list it runs every test.
   * - ``make coverage-all``
     - Runs every test of every list once, outside CI, into ``build/coverage-all/``, and
       chooses a new ``dv/coverage/tests.list`` from what each test adds (below).
   * - ``make coverage-report``
     - Reports again from the data of the last run, for instance after editing the exclusions.
   * - ``python3 dv/coverage/run.py --bench rx``
     - Runs one testbench only (``top`` or a unit name). ``--test NAME`` picks single tests.

``COVERAGE_JOBS`` sets how many tests run at once (``JOBS``, so all cores under ``make ci``) and
``COVERAGE_TARGET`` the threshold. A testbench's tests start as soon as its own build is done, so
the unit tests run while the top level still compiles, and the slowest tests start first. Everything lands in ``build/coverage/``:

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

The testbenches are built with ``--coverage-line``, ``--coverage-user`` and ``--assert``, so the
design assertions and the properties bound from ``formal/`` stay armed while coverage is
collected. Toggle coverage is off. Verilator places a counter on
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
inlines every testbench task at each of its calls, which leaves coroutines of several megabytes.
The default optimization had compiled less than a tenth of the top level after ten minutes. We
therefore compile the few files that hold coroutines (the testbench processes, 14 MB of the top
level) unoptimized and without the precompiled header, and the design files at ``-O1``. The top
level then takes 9.5 CPU minutes to build, and runs three to five times faster than an
unoptimized build (``reset_mid`` in 62 s, ``smoke`` in 8 s).

Results
-------

Figures from the ``make coverage`` of a clean-clone ``.ci/run`` of this tree (8fae3ab): 97 tests,
those of ``dv/coverage/tests.list`` and the ones newer than it, of which 96 passed and
``tx_ack_storm_stall`` failed only in its listed rate figures, and all 22 cover points hit.

.. list-table:: Coverage of this tree, by unit
   :header-rows: 1

   * - Unit
     - Lines
     - %
     - Branches
     - %
   * - common
     - 23 of 23
     - 100.0%
     - 20 of 20
     - 100.0%
   * - complete
     - 602 of 602
     - 100.0%
     - 200 of 200
     - 100.0%
   * - csr
     - 394 of 395
     - 99.7%
     - 168 of 171
     - 98.2%
   * - guard
     - 104 of 104
     - 100.0%
     - 37 of 37
     - 100.0%
   * - ingress
     - 333 of 333
     - 100.0%
     - 139 of 139
     - 100.0%
   * - rx
     - 1,307 of 1,312
     - 99.6%
     - 412 of 417
     - 98.8%
   * - shaper
     - 254 of 254
     - 100.0%
     - 87 of 87
     - 100.0%
   * - target
     - 1,162 of 1,162
     - 100.0%
     - 487 of 489
     - 99.6%
   * - top
     - 6 of 6
     - 100.0%
     - 2 of 2
     - 100.0%
   * - tx
     - 1,139 of 1,150
     - 99.0%
     - 484 of 487
     - 99.4%
   * - total
     - 5,324 of 5,341
     - 99.7%
     - 2,036 of 2,049
     - 99.4%

The rest of this section is from an earlier full run of every test list, kept for the failures it
found.

Figures from one full run of every test list, 104 tests in two parallel jobs, of which 93 passed.
The run was built before the last merge of main, so the newer csr checks (``IRQ_ENABLE``, ``irq_o``,
ACL read-back) are not in it. Nine failed that are listed as known issues, and two failed that
are not: ``rx_line_rate_256`` (a new top-level test) and ``complete_abandon`` (a new unit test),
both from the present main. A failing test writes no data, so these eleven add nothing. The run
took about 80 minutes of wall time on a machine loaded far beyond its 8 cores (two builds of the
top level of 19 minutes each, 160 minutes of test time in all). ``throughput`` was not in the
list when the run started and is not in it.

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
     - 570 of 570
     - 100.0%
     - 186 of 186
     - 100.0%
   * - csr
     - 369 of 398
     - 92.7%
     - 135 of 167
     - 80.8%
   * - guard
     - 85 of 85
     - 100.0%
     - 31 of 31
     - 100.0%
   * - ingress
     - 326 of 326
     - 100.0%
     - 133 of 133
     - 100.0%
   * - rx
     - 730 of 732
     - 99.7%
     - 231 of 233
     - 99.1%
   * - shaper
     - 240 of 240
     - 100.0%
     - 86 of 87
     - 98.9%
   * - target
     - 796 of 796
     - 100.0%
     - 359 of 359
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
     - 3822 of 3853
     - 99.2%
     - 1507 of 1542
     - 97.7%

``common`` is the package, the FIFO and the RAM wrapper, and ``top`` is ``hsk_top``. Both totals are
above 90%. 21 of the 22 cover points were hit. ``cp_guard_commit_in_flight`` was missed
(Verification, Cover points). It was then found to count only node 0's events, and a coverage run
of guard_commit_in_flight alone hit it once the covergroup was sampled per node, so it has left
``dv/coverage/known_misses.txt``. A point listed there is reported as a known miss instead of
failing ``make coverage``, as the known-issues list does for tests.

Five tests passed in the simulator of ``make test`` but failed in the Verilator build. Each was
traced, and four of the causes were in the testbenches, uncovered by Verilator's own random
sequence rather than by a difference in semantics:

- ``rx_all_1``: a random guard hold fell on the lookup cycle of the read in the idle latency probe,
  which added two cycles. The probe now runs without holds.
- ``complete_abandon``: the stand-in for rx sent the response of a request whose peer had been
  abandoned twice within 32 cycles, because it took the first abandonment for a recent commit.
- ``restart_burst``: the read returned the untouched HBM bytes that only the stale held write could
  have changed, which is correct. A write accepted after the read settled those bytes in the
  reference model before the R beats came back, so the check expected the held write's data. A read
  now leaves unchecked every byte that was open when it was accepted.
- ``e2e_late_read``: 17 requests timed out before the test drained the fault log, and the 16-entry
  log correctly dropped one and counted it as an overflow. The test now drains the log as the
  traffic runs and fails on any overflow.

The fifth, ``peer_restart``, failed on tx's ``a_rsp_stable``, which fired when the target withdrew a
waiting response to a peer that tx had just abandoned. The target's unit document specifies that
withdrawal, and the target's own copy of the assertion exempts the abandonment cycle, but tx's copy
did not. tx's assertion now exempts it too, and the test passes in the Verilator build. The tx unit
testbench's target model now withdraws such responses, so ``make test`` covers the case
(``tx_seq3_5`` fails with the old assertion).

``tx_seq3_5`` failed there as well, and the cause was in the tx unit testbench, not the RTL. A frame
whose elements were all skipped after a restart carries slot 0 alone, and Verilator returned that
slot for the empty slice ``frame_slots[1:$]``. Slot 0 of a replay carries fresh acknowledgements,
so the replay looked different from its original. The testbench now copies the slots after slot 0
one by one, and the test passes in both simulators.

Choosing the tests
------------------

``make coverage`` in CI runs only the tests of ``dv/coverage/tests.list``, because the builds and a
second run of every test cost too much on a two-core machine. ``make coverage-all`` runs every test
once and ``dv/coverage/choose.py`` then writes the list from the per-test data. It takes, one at a
time, the test with the most new line, branch and cover-plan points per CPU second, where a test
that needs a build of its own (a define such as ``HSK_TB_SEQW``) also pays for that build. It stops
when no test adds a point and then drops any chosen test whose points the others hit anyway. The
chosen tests therefore hit every point that the whole regression hits, and the figures above stay
as they are. The list names each dropped test with a leading ``!``. A test that fails in the
Verilator build is dropped as well, because the failing run stops before it writes its data, so it
cannot add coverage in CI either. A test that was not run stays, because nothing shows that it adds
nothing, and so does a test added after the list was written, which the list does not name. The
header of the list records the runs it came from.

The present list comes from per-test data of every test on 6a18753. A clean-clone ``make
coverage`` measured the 83 tests that the earlier list still ran, and ``dv/coverage/run.py`` with
``--reuse`` ran the 46 that it had dropped on the same builds. Of the 129 tests, 120 passed and
16 of them were chosen, whose runs took 443 of the 5,214 CPU seconds of all 120. Merged, the data
of the 16 gives the same figures as the whole regression: 4,671 of 4,677 lines (99.9%) and 1,790
of 1,801 branches (99.4%) of ``rtl/``, and all 22 cover points. seq_wrap_lost_ack adds no point,
so the top-level build with ``HSK_TB_SEQW`` has left the coverage run, and with it about 1,500 CPU
seconds of build.

Nine tests failed in the Verilator build and are dropped. Five are in the known-issues list
(``throughput`` and the four response-unit rate tests). ``one_way_reads`` reads 87.5% of the link
there against 90.3% in ``make test``, because its rate sits at the floor and the random streams of
the two simulators differ, and it is in ``dv/coverage/known_failures.txt``. ``tx_small_8``,
``tx_seq3_5`` and ``tx_full_6`` stopped on tx fetch's assertion that the descriptor matches its
grant. The cause was in the tx unit testbench: its shaper model freed a locally completed qid in
the edge at which tx read that qid's descriptor, and could draw it again in the same edge, so the
order of two processes decided which descriptor tx got. The qid now stays busy until its local
error is seen, and the three pass in the Verilator build. They are still left out of the list
above, which was chosen before the fix.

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
   * - ``crc16_slot`` (``hsk_pkg``) and ``state_bits``
       (``hsk_tx_pack``)
     - These functions run at elaboration only, to compute parameters (the CRC XOR trees and a
       slot 0 mask), and never during simulation.
   * - The ``else`` of the tag range checks of the two row lookups in ``hsk_complete_match``
     - At full size every tag value is below the tag count, so the check never fails. It matters
       only in a reduced configuration.
   * - Case arms whose whole body is ``return`` (``rsp_matches``, ``pend_kind`` and ``elem_kind``
       in ``hsk_complete_match``, and their like elsewhere)
     - Not measurable. Verilator never counts such an arm, even when it is taken. The function
       around the arm is counted.

The last entry is a limit of the tool, not unreachable code. A small example shows it: a function
whose case arms each ``return`` reads zero on every arm, while the same function written with an
assignment per arm and one return at the end reads the true counts.

What is not covered
-------------------

The points that no test reaches, by unit. Line numbers move with edits, so ``report.txt`` of the
latest run is the reference.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Where
     - What is missed
   * - ``hsk_csr`` and ``hsk_csr_decode``
     - Writes of the EtherType, ``IRQ_ENABLE``, the counter peer select and the restart command,
       and reads of ``IRQ_STATUS``, the upper session-up word and the link counters.
   * - ``hsk_csr_counters``
     - The counter clear and per-peer counts, whose event inputs are still tied off at the top
       level.
   * - ``hsk_csr_fault_log``
     - Saturation of the overflow counter, which needs more dropped faults than the counter holds.
   * - ``hsk_rx_elem``
     - A session reset of the peer while a response frame waits for its frame end.
   * - ``hsk_rx_parse``
     - The beat counter held at its maximum, which only a frame of 32 beats or more reaches.
   * - ``hsk_token_bucket``
     - A rate larger than the burst, where the level is clamped to the burst.

Limits of the measurement
-------------------------

A test that fails stops at ``$fatal`` and writes no coverage data, so the tests listed as known
issues add nothing to the figures while they fail.

Verilator checks concurrent assertions, but not the sequence operators ``or``, ``within`` and
``[->N]``, so a property that uses them is checked only by the regular regression.

Verilator counts covergroup bins (``--coverage-user``) but its ``get_coverage()`` returns 0 and it
ignores ``binsof``. The cover points are therefore plain bins of single expressions, read from the
coverage data by ``dv/coverage/report.py``, and no test reads its own coverage. A clocked
covergroup in a module bound into several instances is built once in Verilator, on the nets of the
first instance, so ``hsk_tb_cover`` computes its events in each instance and passes them to
``sample()``.
