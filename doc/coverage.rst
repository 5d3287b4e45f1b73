Code coverage
=============

Line and branch coverage of the RTL is measured with Verilator over the unit and top-level benches.
Every bench is built a second time with ``--coverage-line --coverage-user`` into its own folder, runs
its normal tests and writes one coverage data file per simulation. The files are merged with
``verilator_coverage``, and only points in ``rtl/`` are counted, so the testbench never adds to the
figures. The requirements set the target at 90 % of the RTL lines and branches.

Running
-------

You run the measurement with ``make coverage``, which calls ``scripts/coverage.sh build/coverage``.
You can also call the script directly with another output folder. ``COVERAGE_JOBS`` sets how many
benches run at once (2 by default). The last run took 2,490 s with two benches at a time on an
8-core machine that was heavily loaded by other builds. The top-level bench took 1,335 s of it,
most of which is the two data-bit tests.

CI does not run ``make coverage``, because it builds and runs every bench a second time with
coverage on, which costs about as much again as ``make test``. You run it by hand before you update
the figures in Results, and those figures name the run that measured them.

================================= ==============================================================
Output in ``build/coverage``      Contents
================================= ==============================================================
``summary.txt``                   Per-file and per-unit figures, cover point counts
``uncovered.txt``                 Lines never run and branch arms never taken, per file
``coverage.info``                 Merged lcov file written by ``verilator_coverage --write-info``
``annotated/``                    Sources annotated by ``verilator_coverage --annotate``
``merged.dat``, ``dat/``          Merged and per-simulation Verilator data
``logs/``                         Build and run log of every bench
================================= ==============================================================

The script exits with a non-zero status when a bench fails to build or run, when a bench leaves no
data, when the total line or branch figure is below 90 %, or when a test plan cover point is not hit
and not listed in the known issues.

The benches take two empty make variables for the coverage build. ``COVERAGE_FLAGS`` is added
to the Verilator command, and ``COVERAGE_DIR`` names the folder that receives the data files. The
build folder variable of each bench (``CORR_BUILD``, ``TOP_BUILD`` and so on) is set on the make
command line, so the normal test build is untouched. The acquisition bench has no such hook yet. Its
flags are passed through ``ACQ_SIM_FLAGS``, and its data file is collected from the working folder.
The end-to-end bench writes one data file per test.

What is counted
---------------

A line is a source line covered by a Verilator line point, which is placed on procedural
statements only. Continuous assignments and instances carry no point, so ``mrl_fe.sv`` and most of
``mrl_top.sv`` do not appear. The line figure comes from the ``DA`` records of ``coverage.info``.

A branch is one arm of an ``if``, ``else if``, ``else`` or ``case`` item, as Verilator labels its
points (``if``, ``elsif``, ``else``, ``case``). An ``if`` without ``else`` still has an ``else``
arm. Each arm is counted once per source location, and it is covered when any instance in any
bench took it. Toggle and expression coverage are not measured.

Results
-------

The figures below come from ``make coverage`` on the working tree of the test plan's data-bit
tests, with the end-to-end bench included and the exclusions of the next section applied. Without
exclusions the total is 93.61 % of lines (3855 of 4118) and 91.02 % of branches (1409 of 1548).
Every one of the 22 test plan cover points was hit.

======= =============== ======= =============== ======== =====================================
Unit    Lines           Line %  Branches        Branch % Benches that build the unit
======= =============== ======= =============== ======== =====================================
acq     1204 of 1241    97.02   409 of 425      96.24    test-acq, test-ffe, test-top, test-e2e
common  73 of 73        100.00  26 of 26        100.00   all except test-corr
corr    447 of 449      99.55   129 of 135      95.56    test-corr, test-top, test-e2e
csr     541 of 565      95.75   244 of 269      90.71    test-top, test-e2e
fe      122 of 122      100.00  50 of 50        100.00   test-top, test-e2e
ffe     407 of 414      98.31   132 of 138      95.65    test-ffe, test-top, test-e2e
fft     224 of 224      100.00  77 of 77        100.00   test-fft, test-acq, test-top, test-e2e
loop    562 of 563      99.82   201 of 204      98.53    test-loop, test-ffe, test-top, test-e2e
time    272 of 274      99.27   141 of 145      97.24    test-top, test-e2e
top     3 of 3          100.00  0 of 0          100.00   test-top, test-e2e
total   3855 of 3928    98.14   1409 of 1469    95.92
======= =============== ======= =============== ======== =====================================

Two benches had failing tests in this run (``acq.strong_xcorr``, ``acq.strong_with_weak`` and
``ffe.handover_rate``, all in the known issues). Their data is still merged. The top-level bench of
this run did not yet hold the event interrupt, event flush and data-bit level checks that were added
to ``events``, ``firmware_restart`` and the data-bit tests afterwards.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, either as a line range of one file or as a
named rule. Every excluded line had a count of zero.

=============================== ================================================================
Exclusion                       Reason
=============================== ================================================================
``mrl_ram_1p.sv`` lines 21-81,  The macro selection functions are evaluated only for localparams
``mrl_ram_2p.sv`` lines 22-72   during elaboration, so no simulation can reach them.
``properties`` rule             Verilator 5.052 gives each property declaration a line point that
                                never counts, although the assertion is checked every clock.
``function-returns`` rule       Verilator 5.052 never counts a ``case`` item or an ``if`` arm that
                                returns from a function, although the function runs.
=============================== ================================================================

The ``function-returns`` rule excludes only the returning arm and its body, not the ``else`` arm
beside it. It is applied only while ``dv/coverage/return_probe.sv`` shows the fault. The script
builds that module first, and its printed total proves that both returning arms ran while their
counts stay at zero. A Verilator release that counts them will switch the rule off.

Test plan cover points
----------------------

Each cover point of the test plan is a bin of the covergroup in ``dv/coverage/mrl_cover_pkg.sv``,
and ``dv/coverage/cover_points.txt`` names the bin of each point. The top-level and end-to-end
benches sample the bins (the test plan says where), and Verilator writes them to the coverage data
file as covergroup points, which the script reads by bin name. Verilator's ``get_coverage()``
returns 0 and ignores ``binsof``, so no figure is taken from the simulation itself.

The report lists every point as hit, missed or missing (no bin in the data). A point that is not
hit fails the run unless ``doc/known_issues.rst`` lists it as ``cover.<bin>``.

Uncovered areas
---------------

``make coverage`` lists every line and branch arm left at zero in ``build/coverage/uncovered.txt``.
In the run above the main ones are these.

================================== =====================================================================
File                               What is not reached
================================== =====================================================================
``mrl_acq_ctrl.sv``                Abort in six of the search states, a refused snapshot during a long
                                   wait, and the ``default`` items of two state cases.
``mrl_csr_acq.sv``,                Reads of a few acquisition, handover and loop register fields that no
``mrl_csr_ffe.sv``,                bench reads through APB.
``mrl_csr_loop.sv``
``mrl_corr.sv``                    Out-of-range mailbox and latch selects, which never occur.
================================== =====================================================================
