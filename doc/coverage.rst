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

The translation points of the plan are counted at the MMU ports, the
observation outputs and the PMU as listed below. A point of the data class
such as ``training written`` counts records of both classes.

======================================================= ==============================================
Port cover point                                        Condition
======================================================= ==============================================
``MMU event of type 0 accepted`` (also types 1 and 2)   a transfer on the MMU event port of that type
``MMU event filtered, reserved type``                   a transfer of type 3
``MMU event filtered, translation off``                 a transfer with ``CTRL.XLAT_EN`` clear
``MMU event dropped at a full translation skid buffer`` a transfer dropped at 8 buffered events, as
                                                        the testbench rebuilds the buffer
``translation skid buffer full``                        a cycle that starts with 8 buffered events
``MMU event filtered, partition disabled or fenced``    rule 2 at pipeline entry
``MMU event filtered, secure``                          rule 3 at pipeline entry
``secure MMU access queued``                            an MMU access with ``ns`` 0 queued for the PC
                                                        table
``MMU access of partition 1 to 3 queued``               an MMU access of a partition above 0 queued
``translation share reached``                           ``obs_req_o`` bits 15:13 read 4
``translation request shed``                            a translation ``obs_acc`` record with a shed
                                                        predict or training
``translation training shed``                           the same record with a shed training, which
                                                        only the share sheds
``translation predict shed with the share full``        a shed translation predict while bits 15:13
                                                        read 4 in the cycle of its record or the one
                                                        before
``translation access in sampled mode``                  a translation ``obs_acc`` record in sampled
                                                        mode
``translation training written``                        an ``obs_upd`` record with bit 21 set and
                                                        outcome 0, and likewise ``unchanged`` (1) and
                                                        ``discarded`` (2)
``training queued behind the other class on its row``   a training pushed while a training of the
                                                        other class on its partition and row has no
                                                        ``obs_upd`` record yet, as the model tracks it
``translation metadata prefetch sent``                  ``MDPF_SENT`` at the end of a run without L2
                                                        events
``translation metadata prefetch dropped by the share``  ``XLAT_SHARE_SHED`` above the translation
                                                        predicts and trainings shed, counted by the
                                                        excess, which is a lower bound
``translation line recent`` (also queue full)           ``obs_pf`` record 0 to 3 of a translation line
                                                        with outcome 1 or 2
``translation line stale`` (also flushed)               outcome 4 or 5 in record 5, flushed also in
                                                        records 0 to 3
``translation prefetch taken``                          a transfer on ``mmu_pf_valid_o`` with
                                                        ``obs_sampled_o`` low
``translation prefetch taken in sampled mode``          the same with ``obs_sampled_o`` high
``translation prefetch held by mmu_pf_ready_i``         a cycle with ``mmu_pf_valid_o`` high and
                                                        ``mmu_pf_ready_i`` low
``translation degree lowered`` (also raised)            a change of ``obs_degree_o`` bits 5:3, from
                                                        any cause
======================================================= ==============================================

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

4.2 Translation cover points
----------------------------

``make coverage`` has not been run since the translation points were added,
so the figures of sections 4 and 4.1 do not include them. Each translation
test of the full build was run alone instead, with the runner of
``make top-suite`` (``dv/tb/run_tests.py --only <test>``) on the instrumented
full harness of revision dda5175. The 29 runs were every full-build test
whose arguments drive the MMU port, except ``perf_throughput_xlat`` and
``perf_latency_xlat``, which ran under ``make test-all`` only at that
revision. They include the two
expected failures ``xlat_throttle_dense_99`` and ``xlat_alias_latency``, whose
logs the target also reads. Every translation point of the plan was hit, with
the sums below and the run with the most hits.

======================================================= ======= ==== ===================================
Port cover point                                          Count Runs Most hits in
======================================================= ======= ==== ===================================
``MMU event of type 0 accepted``                        242,208   29 ``xlat_throttle_dense_99`` (80,000)
``MMU event of type 1 accepted``                         18,260   13 ``xlat_degree_epoch`` (7,273)
``MMU event of type 2 accepted``                         15,982    4 ``xlat_tree`` (7,799)
``MMU event filtered, reserved type``                       314    1 ``xlat_epoch_numbering`` (314)
``MMU event filtered, translation off``                   4,420    4 ``xlat_off`` (3,072)
``MMU event dropped at a full translation skid buffer``   3,854    2 ``xlat_skid_full`` (2,040)
``translation skid buffer full``                          6,208    2 ``xlat_skid_full`` (3,993)
``MMU event filtered, partition disabled or fenced``        233    1 ``xlat_fence`` (233)
``MMU event filtered, secure``                              512    1 ``xlat_secure_filtered`` (512)
``secure MMU access queued``                                768    1 ``xlat_secure_part`` (768)
``MMU access of partition 1 to 3 queued``                   768    1 ``xlat_secure_part`` (768)
``translation share reached``                           320,166   26 ``xlat_throttle_dense`` (123,636)
``translation request shed``                             35,723   20 ``xlat_throttle_dense`` (15,621)
``translation training shed``                            35,372   20 ``xlat_throttle_dense`` (15,557)
``translation predict shed with the share full``         30,467   18 ``xlat_throttle_dense`` (13,599)
``translation access in sampled mode``                   48,185    8 ``xlat_throttle_dense_99`` (21,846)
``translation training written``                         16,766   27 ``xlat_throttle`` (4,212)
``translation training unchanged``                        2,101    5 ``xlat_degree_epoch`` (1,496)
``translation training discarded``                          608    8 ``xlat_throttle`` (320)
``training queued behind the other class on its row``        42    1 ``row_order_classes`` (42)
``translation metadata prefetch sent``                    8,286    5 ``xlat_tree`` (4,959)
``translation metadata prefetch dropped by the share``       18    5 ``xlat_mixed`` (10)
``translation line recent``                              13,982   15 ``xlat_tree`` (6,064)
``translation line queue full``                           1,550    4 ``xlat_sampled_queued`` (518)
``translation line stale``                                  691    2 ``xlat_sampled_ready_low`` (532)
``translation line flushed``                                 10    2 ``xlat_sampled_queued`` (7)
``translation prefetch taken``                           36,652   17 ``xlat_tree`` (10,820)
``translation prefetch taken in sampled mode``                2    2 ``xlat_sampled_ready_low`` (1)
``translation prefetch held by mmu_pf_ready_i``         174,951    5 ``xlat_sampled_ready_low`` (72,440)
``translation degree lowered``                               15    8 ``xlat_throttle_dense_99`` (3)
``translation degree raised``                                19    8 ``xlat_degree_epoch`` (7)
======================================================= ======= ==== ===================================

Two points were reached by no test of the list before the tests
``xlat_secure_part`` and ``xlat_secure_filtered`` were added for them. They
send the MMU events of a secure context in partition 1 with
``CTRL.SECURE_TRAIN`` set and clear. Six points are reached by one test each
(``xlat_epoch_numbering``, ``xlat_fence``, ``row_order_classes``,
``xlat_secure_filtered`` and, for two points, ``xlat_secure_part``), and ``translation prefetch taken in sampled mode`` was hit only
twice. The same runs hit the waived point ``batch of 16 lines`` 16 times in
``xlat_degree_epoch``.
