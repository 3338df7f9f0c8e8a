=======================
Wryneck-PF RTL Coverage
=======================

1. Measurement
==============

Line and branch coverage of ``rtl/`` is taken from Verilator's own
instrumentation (``--coverage-line``) of the top-level testbench on the
``full`` build. The cover properties of the design review cases are written
in ``dv/coverage/wry_cover.sv``, which is bound into ``wry_top`` in that
build and counted with ``--coverage-user``. The RTL is not changed for the
measurement.

The data is collected by ``make test``, whose full-build harness is built
with the instrumentation. Every full-build run writes its own data file
``build/tb/full/coverage/<test>.dat`` from the ``final`` block of the bound
module, named by a plusarg that the runner passes. The suite is therefore run
once for both targets. The instrumentation counts without changing the cycle
behaviour, so the perf figures of that build stay valid.

``make coverage`` runs ``scripts/coverage.py`` on the recorded runs, which
performs the steps below. It runs the full-build tests itself only when their
record is missing or older than the sources of the harness.

1. Reads the runner's record of the full-build runs and checks that every
   test of the list that applies to the full build has a record, that none
   failed unexpectedly and that every run left its data file. The tests that
   ``make test`` leaves to ``make test-all`` (``cold_start`` and
   ``listwalk_k4_l4``) are not required, and their data is merged when a
   record of them is present.
2. Merges the files with ``verilator_coverage`` and writes an lcov info file
   and annotated sources under ``build/coverage``.
3. Reads the info file, removes the excluded lines, and prints the figures
   per file and every point not reached.
4. Prints the count of every cover property of the bound module and of every
   port-level cover point of the test plan, summed over the logs of the runs.

The target fails in the cases below.

* Line or branch coverage of ``rtl/`` is below 90%.
* A cover property or a port-level cover point of the plan has a count of
  zero or no count at all.
* A full-build test has no record, failed without being listed as a known
  failure, or left no data file or log.
* A line of the record, the info file, the data file or a cover line of a log
  cannot be parsed, or an exclusion no longer matches its source.

Only the ``full`` build is instrumented, so code that exists only in the other
builds is not measured. Unit-test runs are not merged in.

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
``wry_combine_merge.sv``    ``!VOTE_EN`` branch               build parameter, constant in ``full``
``wry_rowupd.sv``           ``DECAY_EN`` and ``THIN_EN``      as above
                            selections
``wry_mdc_walk.sv``         ``default`` of the walker state   the case lists all four states
=========================== ================================= ==============================================

3. Cover points
===============

The cover properties of the design review cases are listed below. Each must
be hit at least once over the full-build runs.

=============================== ===============================================
Cover property                  Condition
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

The port-level cover points of the test plan are those of *Wryneck-PF
Top-Level Verification*, section 6, kept by their printed names in
``dv/coverage/plan_points.txt``. Points that the testbench prints but the plan
does not list are reported with their counts and not judged.

4. Results
==========

The figures below come from ``make coverage`` on the 70 full-build runs of
``make test-all`` of revision c945bd1, the candidate for release 1.0, which
include ``cold_start`` and ``listwalk_k4_l4``. The runs of b01d27b gave the
same percentages, and the 68 full-build runs of ``make test`` in the CI run
of f068d2f did too.

========== ======== ======
Metric     Coverage Target
========== ======== ======
Lines      99.5%    90%
Branches   98.5%    90%
========== ======== ======

All 43 required cover points were hit, which are the 9 cover properties of
section 3 and the 34 port cover points of the plan that are not waived.
Three port cover points of the plan are waived at the top level, with their
reasons in ``dv/coverage/plan_points.txt``. The target prints their counts
without requiring them. The waived points are listed below.

=========================================  ==============================================
Waived cover point                         Reason
=========================================  ==============================================
``batch of 16 lines``                      no suite test formed 16 distinct lines in a
                                           batch when the point was waived, and the unit
                                           test of ``wry_rank`` drives such pools instead
``lines lost at a full input buffer``      needs 16-line batches at more than four lines
                                           a cycle, and the unit test of ``wry_pfq``
                                           measures the loss instead
``access dropped at a full skid buffer``   the PC table takes one access every cycle and
                                           never waits for the metadata path, so one
                                           event a cycle never fills the skid buffer, and
                                           the unit test of ``wry_evin`` drives the drop
=========================================  ==============================================

``input_buffer_loss``, added to the test list after the first two waivers,
forms batches of 16 lines and loses lines at a full input buffer on the full
build (*Wryneck-PF Top-Level Verification*, section 10.19.4). The counts of
the waived points, the counts of the cover properties and the lines not
reached are printed by the target and not repeated here.

4.1 Run of revision 9efb02f
---------------------------

An earlier run of ``make coverage``, as the coverage step of ``.ci/run`` on a
clean clone of revision 9efb02f on 8 cores, merged the data of the 43
full-build runs of ``make test`` in 1 s and passed. Its figures are listed
below.

========== =============== ======== ======
Metric     Points hit      Coverage Target
========== =============== ======== ======
Lines      2,770 of 2,776  99.8%    90%
Branches   1,163 of 1,175  99.0%    90%
========== =============== ======== ======

The exclusions of section 2 removed 72 points. Every cover property of
section 3 was hit, with the counts below.

=============================== ========
Cover property                  Count
=============================== ========
``c_replay_queue_full``         10,303
``c_key_own_successor``         1,213
``c_train_fill_outstanding``    26,797
``c_row_untouched_16_epochs``   7,992
``c_flush_fills_writes``        18,007
``c_reset_writes_pending``      58
``c_shed``                      267,459
``c_sampled_entry``             39
``c_sampled_exit``              37
=============================== ========

Every one of the 35 required port cover points of the plan at that revision
was hit, the least often ``line flushed`` (3, in ``pf_port_stalled``) and
``bus error response`` (7). The plan then waived only ``batch of 16 lines``
and ``lines lost at a full input buffer``, and both counts were 0.

The lines and branches not reached are the credit-sum saturation in
``wry_pfq``, a read waiting for a write of its row and a dropped AW in
``wry_mdmem``, a writeback slot replaced in ``wry_mdc_wb``, three
``else`` branches and a line of ``wry_csr``, and single branches of
``wry_combine_merge``, ``wry_rank`` and the read-during-write model of
``wry_ram_1r1w``. The full list is printed by the target.
