=======================
Wryneck-PF RTL Coverage
=======================

1. Measurement
==============

Line and branch coverage of ``rtl/`` is taken from Verilator's own
instrumentation (``--coverage-line``) of the top-level testbench, built for
the ``full`` build. Cover points of the design review cases are written as
``cover property`` statements in ``dv/coverage/wry_cover.sv``, which is bound
into ``wry_top`` for this build only and counted with ``--coverage-user``. The
RTL is not changed for the measurement.

``make coverage`` runs ``scripts/coverage.py``, which performs the steps
below.

1. Builds the harness with the Verilator command and C++ flags of the
   top-level testbench, plus the coverage options, the bound cover module
   and a DPI function that writes the coverage data file when the run ends.
2. Runs the whole top-level test list on that build with the runner of
   ``make test``. Every run writes its own data file under
   ``build/coverage/data``.
3. Merges the files with ``verilator_coverage`` and writes an lcov info file
   and annotated sources (``build/coverage/annotated``).
4. Reads the info file, removes the excluded lines, and prints the figures
   per file, every point not reached and every cover point with its count.

The target fails when line or branch coverage of ``rtl/`` is below 90%, when
a cover point has a count of zero, and also when the harness does not build,
the suite has a failure that is not in the known-failures list, a run leaves
no data file, a line of the info or data file cannot be parsed, or an
exclusion no longer matches its source line.

Note that the suite runs twice in CI, once in ``make test`` and once here,
because the harness of ``make test`` is built without coverage. Only the
``full`` build is instrumented, so code that exists only in the other builds
is not measured. Unit-test runs are not merged in.

2. Exclusions
=============

The exclusions are listed in ``dv/coverage/exclusions.tsv``, one source range
per line with its reason. A range is found by the text of its first and last
lines, so it follows edits of the file. The ranges are listed below.

=========================== ================================= ==============================================
File                        Range                             Reason
=========================== ================================= ==============================================
``wry_combine.sv``          functions ``row_unique``,         read only by assertions, so the failing
                            ``stream_sane``                   branch is never taken in a passing run
``wry_combine_cut.sv``      functions ``slots_packed``,       as above
                            ``flags_agree``
``wry_rank.sv``             function ``pool_unique``          as above
``wry_combine_merge.sv``    ``!VOTE_EN`` branch               taken only in the ``no_vote`` build
``wry_rowupd.sv``           ``DECAY_EN`` and ``THIN_EN``      taken only in the ``no_decay`` and
                            selections                        ``no_thin`` builds
``wry_mdc_walk.sv``         ``default`` of the walker state   the case lists all four states
=========================== ================================= ==============================================

3. Cover points
===============

The cover points of the design review cases are listed below. Each must be
hit at least once over the suite.

=============================== ===============================================
Cover point                     Condition
=============================== ===============================================
``c_replay_queue_full``         all 32 waiter slots of the metadata cache in use
``c_key_own_successor``         a training whose first successor is its own key
                                line
``c_train_fill_outstanding``    a training joins the waiter list of a row whose
                                fill is outstanding
``c_row_untouched_16_epochs``   a row is requested 16 or more decay epochs after
                                its last training
``c_flush_fills_writes``        a flush walk runs with AXI reads and writes
                                outstanding
``c_reset_writes_pending``      reset is asserted with AXI writes outstanding
``c_shed``                      the PC table sheds a predict or a training
``c_sampled_entry``             sampled mode is entered
``c_sampled_exit``              full mode is resumed
=============================== ===============================================

The port-level cover points that every run of the testbench prints are
summed over the suite and checked in the same way.

4. Results
==========

A complete ``make coverage`` run did not finish on the shared machine: the
long runs (``perf_*`` and ``cold_start``) of the coverage build hit their
time limits of the test list. The figures below come from the coverage
harness built from the tree of that run and run with the runner on the other
26 tests of the list, then reported with ``scripts/coverage.py
--report-only``. The test list changed while the run was under way, so three
tests (``tree_search``, ``hash_chain``, ``aliased``) stopped at once on
options that harness did not know. The figures are therefore a partial
measurement, not the result of ``make coverage``.

========== =============== ======== ======
Metric     Points hit      Coverage Target
========== =============== ======== ======
Lines      2,662 of 2,673  99.6%    90%
Branches   1,101 of 1,121  98.2%    90%
========== =============== ======== ======

The exclusions of section 2 removed 69 points. The counts of the cover points
of section 3 in that run are listed below.

=============================== ======
Cover point                     Count
=============================== ======
``c_replay_queue_full``         2,459
``c_key_own_successor``         1,233
``c_train_fill_outstanding``    1,677
``c_row_untouched_16_epochs``   0
``c_flush_fills_writes``        19,779
``c_reset_writes_pending``      38
``c_shed``                      44,978
``c_sampled_entry``             5
``c_sampled_exit``              0
=============================== ======

Every port-level cover point printed by the testbench was hit. Two review
cover points were not. ``c_sampled_exit`` is reached only by
``perf_throttle``, which was not part of the partial run. No test of the list
at the time of the run left a row untouched for 16 decay epochs and then
requested it. A test of rows left untouched for 32 decay epochs was added to
the list afterwards, and whether it hits ``c_row_untouched_16_epochs`` was
not measured.

The branches not reached include misaligned APB accesses and a refused
partition enable in ``wry_csr``, the degree halving on low accuracy in
``wry_thr``, the confidence saturation in ``wry_rank`` and
``wry_combine_merge``, the read-during-write model of ``wry_ram_1r1w``, and
a few queue and credit corner cases in ``wry_pfq`` and ``wry_mdmem``. The
full list is printed by the target.
