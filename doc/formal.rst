============================
Metadata Cache Formal Proofs
============================

1. Design
=========

The metadata cache is proved with SymbiYosys on the unit ``wry_mdc`` as
written, at its full sizes (16 MSHRs, 8 writeback entries, 32 waiter slots,
128 sets of 8 ways). The harness ``formal/wry_mdc_formal.sv`` instantiates the
unit, constrains its inputs, models the update engine and the memory port,
and states the properties. It reads internal state by hierarchical reference,
and the RTL is not changed for the proof. The properties already written in
the RTL under ``FORMAL`` are proved with it.

Four proof files share the harness. ``formal/mdc_order.sby`` proves
ordering and exclusive ownership (MSHR uniqueness and writeback ordering)
and bounds the writeback ordering of the sampled-mode write-around (4.6),
``formal/mdc_progress.sby`` proves progress and the accounting of requests
under the fair environment of section 2.2, which it selects with the define
``MDC_PROGRESS``, ``formal/mdc_small.sby`` checks the two ordering rules
of the fill path (section 4.5), which it selects with the define
``MDC_FILL_ORDER``, ``formal/mdc_wait.sby`` proves the reservation of
waiter slots at admission (section 4.4), and ``formal/mdc_xlat.sby`` checks
the admission and the completion count of translation requests (section
4.7), which it selects with the define ``MDC_XLAT``.

``make formal`` runs every task of every ``.sby`` file in ``formal/`` under
``build/formal/`` and prints one line per property, with the copies made by a
generate loop reported together. A task that ends in a counterexample, an
undecided result, an unreached cover, an error or a time-out fails the
target. The script accepts the variables below.

===================== ======= ===============================================
Variable              Default Meaning
===================== ======= ===============================================
``FORMAL_JOBS``       1       tasks run at the same time
``FORMAL_TASK_LIMIT`` 1800    wall-clock limit of one task, in seconds
``FORMAL_ONLY``       empty   comma-separated task names to run (such as
                              ``mdc_small_fill``), every task when empty
===================== ======= ===============================================

A name in ``FORMAL_ONLY`` that matches no task fails the target.

2. Environment
==============

2.1 Ordering proofs
-------------------

The harness drives every input of the unit from free values under the
assumptions below.

======================= =========================================================
Input                   Assumption
======================= =========================================================
``rst_ni``              low in the first cycle and high from then on
``req_i``               ``op`` is a predict or a training, ``xlat`` is clear,
                        ``row`` as in 3
``req_wait_i``          only while ``req_valid_i`` and ``xreq_valid_i`` are high,
                        and high while ``xreq_first_i`` is high and both heads
                        have one partition and row
``xreq_valid_i``        held until ``xreq_ready_o`` is high, and only while
                        fewer than 4 translation requests are inside the unit
``xreq_i``              unchanged while ``xreq_valid_i`` is held, ``op`` is a
                        predict or a training, ``xlat`` is set, ``row`` as in 3
``xreq_first_i``        only with ``xreq_valid_i`` once the head has been valid
                        for 32 cycles, and then high until the head is taken
``mdpf_i``              ``op`` is a metadata prefetch, ``row`` as in 3, and
                        ``xlat`` only while the translation requests inside
                        the unit and a valid ``xreq_i`` number fewer than 4
``walk_valid_i``        only while no walk is in progress, never with kind 3
``part_drop_i``         only for a fenced partition
``part_fence_i``        free in every cycle
``ls_allow_i``          free in every cycle, except in the ``wb`` task of
                        ``formal/mdc_order.sby``, where it is low (6.4)
``upd_ready_i``         low while the engine model holds two updates
``upd_res_valid_i``     only while the engine model holds an update, with the
                        ``slot`` and ``xlat`` of the oldest one and a free
                        ``outcome``
``fill_rsp_valid_i``    only for an ``id`` whose read was handshaken and not yet
                        answered
``wb_rsp_valid_i``      only for an ``id`` whose write was handshaken and not yet
                        answered
other inputs            free in every cycle, including every ready, ``err`` and
                        all row data
======================= =========================================================

The translation rules are those the PC table keeps (Wryneck-PF Translation
Prefetching Specification, sections 5 and 10). The translation requests inside
the unit are counted by the harness from the handshakes on ``xreq_i`` and of
metadata prefetches with ``xlat`` set, less ``xlat_done_o``. The PC table also
counts its queued requests against the share of 4, and a valid head is one of
them, which gives the two share rules above. The age of the head is counted
by the harness as in ``wry_pctab_req``. Because the data port carries a free
request in every cycle, the data head is not a queue, and ``req_wait_i`` is
tied to it only by the rules above.

The update engine model is a two-entry queue of the slots handed over on
``upd_cmd_o``, as ``wry_rowupd`` holds two updates in flight. The memory port
model records the key (partition and row) of every read and write between its
request handshake and its response. Responses may come in any order and after
any delay.

2.2 Progress proof
------------------

The progress proof adds the assumptions below to those of 2.1. Without them
a memory or a consumer that never answers would stall the unit forever.

======================= =========================================================
Input                   Assumption
======================= =========================================================
``fill_rsp_valid_i``    high, for a due ``id``, whenever a read has been
                        outstanding for 2 cycles, and never with ``err``
``wb_rsp_valid_i``      high, for a due ``id``, whenever a write has been
                        outstanding for 2 cycles
``upd_res_valid_i``     high whenever the oldest update has been in the engine
                        for 2 cycles
``pred_ready_i``,       never low in two cycles running
``fill_req_ready_i``,
``wb_req_ready_i``
``upd_ready_i``         never low in two cycles running while the engine has
                        room
``walk_valid_i``        always low
``part_fence_i``        always low
``req_i.seq``           the value chosen for the tracked request is carried by
                        no other request handshaken after it
======================= =========================================================

The unit only carries ``seq``, so the first request that carries the chosen
value stands for any request. Because fences, walks and failed fills are
excluded, every predict must end on ``pred_o`` and every training on
``upd_cmd_o``.

2.3 Fill-order checks
---------------------

The fill-order task keeps the assumptions of 2.1, so fences, drops, walks,
failed fills and memory latency stay free, and adds the assumptions below
for the two requests it follows (4.5). Both seq values are chosen freely at
reset, as is the tracked row.

======================= =========================================================
Input                   Assumption
======================= =========================================================
``req_i.seq``           the training value is carried by one training of the
                        tracked row, the predict value by one predict of that
                        row taken while the training is held, and neither by
                        any other request
``mdpf_i.seq``          never either value
======================= =========================================================

2.4 Translation checks
----------------------

The translation task keeps the assumptions of 2.1 and adds the ones below.
Both seq values are chosen freely at reset.

======================= =========================================================
Input                   Assumption
======================= =========================================================
``req_i.seq``,          the training value is carried by at most one request,
``xreq_i.seq``          which is a training of either class, and the prefetch
                        value by none
``mdpf_i.seq``          the prefetch value is carried by at most one handshake,
                        and the training value by none
======================= =========================================================

In the progress and fill-order tasks no translation request carries a
tracked seq, because both classes take their numbers from one count.

3. Reductions
=============

The solver sees the whole unit except for the reductions listed below.

=========================== ====================================================
Reduction                   Effect
=========================== ====================================================
Data array cut              ``wry_mdc_data`` is a black box and its read data is
                            a free value in every cycle
Request rows                only row bits 7 and 8 may be set, so every request
                            falls into set 0 and 16 keys (4 rows in each of 4
                            partitions) compete for its 8 ways
Eviction versions           each eviction of one tracked key, chosen freely at
                            reset, reads the next version number in the low 4
                            data bits, and a written-around row of that key is
                            captured from the fill register with the next
                            version in the same bits
=========================== ====================================================

The walker still visits all 128 sets, and the induction starts from any state
that satisfies the properties, so the reduction of the request rows does not
limit the states the induction step covers.

4. Properties
=============

The properties are clocked assertions of one expression each. Those named
``f_`` are in the RTL, and the others are in the harness. A name followed by
``[*]`` stands for one copy per MSHR, writeback entry or pair of them.

4.1 MSHR uniqueness
-------------------

The properties of MSHR uniqueness are listed below.

=============================== ===============================================
Property                        Meaning
=============================== ===============================================
``f_mshr_one_per_row``          no two valid MSHRs hold the same partition and
                                row
``a_mshr_rd_one_per_row``       no read is requested for a row while a read of
                                that row is outstanding on the memory port
``a_mshr_rd_id_free``           no read is requested with the ``id`` of an
                                outstanding read
=============================== ===============================================

4.2 Writeback ordering
----------------------

The properties of writeback ordering are listed below.

=============================== ===============================================
Property                        Meaning
=============================== ===============================================
``f_wb_one_per_row``            no two busy writeback entries hold the same row
``a_wb_wr_one_per_row``         no write is requested for a row while a write
                                of that row is outstanding
``a_wb_wr_id_free``             no write is requested with the ``id`` of an
                                outstanding write
``a_wb_wr_newest``              a write of the tracked row carries the data of
                                its newest eviction, so no buffered write is
                                overtaken by an older one
``f_fill_not_behind_write``     an MSHR allocated while the row is in the
                                writeback buffer is filled from the buffer
``a_fill_not_buffered``         no read is requested for a row held in any
                                writeback entry (pending, issued or done)
``a_fill_rd_not_behind_wr``     no read is requested for a row while a write
                                of that row is outstanding
``a_fill_wr_not_behind_rd``     no write is requested for a row while a read of
                                that row is outstanding
``a_fill_buf_newest``           a miss served from the buffer takes the data of
                                the newest eviction of its row
=============================== ===============================================

4.3 Progress, loss and duplication
----------------------------------

The properties below follow the tracked request of 2.2 from its handshake on
``req_i`` to its answer, which is the handshake of its ``seq`` on ``pred_o``
or ``upd_cmd_o``.

=============================== ===============================================
Property                        Meaning
=============================== ===============================================
``a_req_answered_once``         an answer carries the tracked ``seq`` only
                                after the request was taken, at most once, and
                                on one port
``a_req_held``                  until it is answered, ``part_busy_o`` of its
                                partition is high, so it is never lost
``a_req_progress``              the request is answered within 16 cycles of
                                its handshake
``c_req_miss_answered``         cover: the tracked request misses, its row is
                                read from memory and it is answered
=============================== ===============================================

4.4 Helper invariants
---------------------

The induction needs the invariants below. They are proved together with the
properties.

=============================== ===============================================
Invariant                       Meaning
=============================== ===============================================
``h_mshr_rd_state``             an outstanding read belongs to a valid MSHR that
                                waits for DRAM, under the same key
``h_mshr_rd_or_freq``           such an MSHR has its read either in the request
                                register or outstanding, never both
``h_mshr_need_req``             an MSHR that still needs its request is valid
                                and unfilled
``h_mshr_freq``                 the request register holds a valid unfilled
                                MSHR and its key
``h_mshr_loaded``               a valid filled MSHR is the one in the fill
                                register
``h_mshr_fill_reg``             the fill register holds a valid filled MSHR
``h_mshr_reserved``             free MSHRs cover the requests in the hold
                                register and in S1
``h_mshr_wait_reserved``        free waiter slots cover the same requests
``h_mshr_free_count``           the free MSHR count equals the MSHRs not valid
``h_mshr_wait_free_count``      the free waiter count equals the slots not
                                valid
``h_mshr_wait_len``             the free waiter count and the lengths of all
                                waiter lists add up to the number of slots
``h_mshr_wait_slot``            a valid slot belongs to a listed MSHR, at a
                                place below the length of its list
``h_mshr_wait_next``            a valid slot that is not the last of its list
                                links to a valid slot of that list at the next
                                place
``h_mshr_wait_place``           no two valid slots hold the same place of one
                                list
``h_mshr_wait_list``            a listed MSHR is valid, its head holds the
                                first place and its tail the last, and an MSHR
                                that is not listed has an empty list
``h_wb_wr_state``               an outstanding write belongs to an issued entry
                                with the same key
``h_wb_issued``                 an issued entry is either in the write register
                                or outstanding, never both
``h_wb_out``                    the write register holds an issued entry and its
                                key, with the newest data of the tracked row
``h_wb_pinned``                 a done entry is pinned and a free one is not
``h_wb_data_ok``                an issued or done entry holds its data
``h_wb_no_data``                a pending entry without data is captured in this
                                cycle
``h_wb_capture``                a capture goes to a pending entry without data,
                                either an eviction while its fill or walker
                                step is still in S1, or a written-around row
                                in a cycle with no eviction capture
``h_wb_around_off``             with ``ls_allow_i`` held low, no write-around
                                is open and none is captured (``wb`` task
                                only)
``h_wb_ver``                    a busy entry of the tracked row holds its newest
                                version
``h_fill_s1_tags``              the tag word used in S1 equals the tag array
``h_fill_s1_set``               the set of a request or fill in S1 matches its
                                key
``h_fill_s1_fill``              a fill in S1 is the fill register's row, issued
                                and not yet written
``h_fill_fr_order``             the fill register is written only after it was
                                issued, and a discarded fill is never issued
``h_fill_not_cached``           the row of an unfilled MSHR is in no valid way
``h_fill_not_buffered``         the row of an unfilled MSHR served from DRAM is in
                                no writeback entry
``h_fill_from_buffer``          an unfilled MSHR served from the buffer points
                                to a busy, pinned entry of its row with data
=============================== ===============================================

The list invariants, from ``h_mshr_wait_len`` to ``h_mshr_wait_list``,
read the owner, the place and the list length of each waiter slot, which the
harness records at every push and pop. ``h_mshr_wait_reserved`` and
``h_mshr_wait_free_count`` are not inductive without them, because the free
waiter count stays exact only if every pop frees a valid slot, and that
depends on the shape of the lists.

4.5 Fill order
--------------

The two ordering rules of the fill path (Metadata Cache (wry_mdc) Design
Notes, sections 4.4 and 5) are stated as the properties below. A training is held
from its handshake until its result returns from the update engine or it is
discarded in S1 or at the pop of its waiter list.

=============================== ===============================================
Property                        Meaning
=============================== ===============================================
``a_fill_one_install``          a fill is written at most once, by its fill
                                operation or by its installing training, and
                                a fill whose way is still valid when the fill
                                register is released has been written
``a_fill_held_training``        the tracked predict is not answered in S1
                                while the tracked training taken before it is
                                held
``c_fill_deferred_install``     cover: an installing training leaves S1
``c_fill_held_training``        cover: the tracked predict is answered
=============================== ===============================================

The data array is cut, so these properties follow the decisions and writes
of the unit, not the row contents. The contents are compared by the unit
testbench.

4.6 Sampled-mode write-around
-----------------------------

In sampled mode a DRAM fill whose only waiter is one data training is not
installed, and a changed row takes a free writeback entry in the cycle its
MSHR is freed, with its data captured from the fill register one cycle later
(Metadata Cache (wry_mdc) Design Notes, section 4.7). The harness counts
that capture as a writeback capture of the row and version the fill register
holds, so the properties of 4.2 and the ``h_wb_`` invariants apply to it as
to an eviction. The properties below describe the write-around itself.

=============================== ===============================================
Property                        Meaning
=============================== ===============================================
``a_wb_around_mshr``            an open write-around belongs to a valid, loaded
                                MSHR served from DRAM whose fill operation has
                                run
``a_wb_around_alone``           while a write-around is open, its row is in no
                                writeback entry and no eviction is captured
``a_wb_around_end``             once a write-around has its result or its
                                discard, its training is neither waiting for
                                replay nor in S1
``c_wb_around_capture``         cover: a written-around row is captured into
                                the writeback buffer
=============================== ===============================================

4.7 Translation requests
------------------------

The properties below describe the translation class at admission (Wryneck-PF
Translation Prefetching Specification, sections 5 and 10). A training is in
the unit from its handshake until its result leaves the write stage of
``wry_mdc_update``, including the cycles it is held there by a yield, or until
it is discarded in S1 or at the pop of its waiter list.

=============================== ===============================================
Property                        Meaning
=============================== ===============================================
``a_xlat_one_admission``        no data and translation request are taken in
                                one cycle
``a_xlat_mdpf_dropped``         a metadata prefetch taken in a cycle with a
                                data or translation request is counted as
                                dropped on ``pmu_o`` in the next cycle
``a_xlat_mdpf_not_in``          such a prefetch, when it carries the tracked
                                value, never reaches S1
``a_xlat_row_free``             no translation request is taken while the
                                tracked training of its partition and row is
                                in the unit (bounded only, see 6.5)
``a_xlat_done_taken``           ``xlat_done_o`` never exceeds the translation
                                requests inside the unit plus those taken in
                                the cycle, so the count never goes below zero
``a_xlat_share``                the count never exceeds 4
``c_xlat_mdpf_beside``          cover: a prefetch is dropped beside a
                                translation request
``c_xlat_data_wait``            cover: a translation request is taken while
                                the data head waits for it
``c_xlat_row_wait``             cover: a translation request waits while the
                                tracked training of its row is in the unit
``c_xlat_row_held``             cover: the same, with the training's result
                                held by a yield
``c_xlat_row_after``            cover: a translation request of the row is
                                taken after the tracked training has left
``c_xlat_share_full``           cover: 4 translation requests are inside
=============================== ===============================================

The environment presents a translation request only with room in the share,
so ``a_xlat_share`` follows from the assumptions once ``a_xlat_done_taken``
holds. It checks the harness count, and the RTL is held to its completions
by ``a_xlat_done_taken`` alone.

The rule of ``a_xlat_row_free`` is the one of the specification. The row
check of the RTL is wider (Metadata Cache (wry_mdc) Design Notes, section
4.6), and the wider terms are not checked.

5. Simulation twins
===================

The properties of 4.3 are also written as concurrent assertions in
``dv/unit/mdc/mdc_props.sv``, which is bound into ``wry_mdc`` in the unit
testbench (``make unit-mdc``). There they follow every request, not one, by
its ``seq``, and they also close a request that is discarded in S1 or dropped
from a waiter list, because the unit testbench uses fences and failed fills.
Their forms are listed below.

=============================== ===============================================
Assertion                       Form in simulation
=============================== ===============================================
``a_req_answered_once``         every answer or discard closes an open ``seq``,
                                and no ``seq`` is closed twice in a cycle
``a_req_held``                  a partition with open requests has
                                ``part_busy_o`` high
``a_req_progress``              the oldest open request is at most 4,096
                                cycles old
``a_req_seq_fresh``             the testbench never reuses an open ``seq``
``a_fill_one_install``          the same expression as in the proof
``a_fill_held_training``        trainings are counted per row as they are
                                taken and as they end, and a predict answered
                                in S1 finds the end count of its row at least
                                the take count at its own handshake
=============================== ===============================================

The bound of 4,096 cycles is wider than in the proof because the unit
testbench answers reads after 40 to 400 cycles with random backpressure.

Of the ordering properties, only the three ``f_`` properties have a concurrent
twin in the RTL (``a_mshr_one_per_row``, ``a_wb_one_per_row``,
``a_fill_not_behind_write``) that runs in Verilator. The ``a_`` and ``h_``
properties of 4.1, 4.2, 4.4 and 4.6 run only in these proofs. The properties
of 4.5 have the twins in ``dv/unit/mdc/mdc_props.sv`` listed above. The
RTL states three rules of 4.7 in its own terms (``a_one_admission``,
``a_xreq_row_free`` against its own row check, ``a_xlat_done_bound``), and
these run in simulation only, because the proofs define ``SYNTHESIS``.

6. Results
==========

The ordering tasks use ``smtbmc`` with Bitwuzla at full size. The tasks of
``formal/mdc_progress.sby`` use ``smtbmc`` with Yices, and those of
``formal/mdc_small.sby``, ``formal/mdc_wait.sby`` and ``formal/mdc_xlat.sby``
use ``smtbmc`` with Bitwuzla, at the reduced sizes below (and the index widths that go with
them), which the script writes into a copy of the package before the run.
At full size the progress proof took about three minutes per step from
depth 13 on, so depth 20 was out of reach for CI.

========================== ======== ========
Constant                   Full     Reduced
========================== ======== ========
``MDC_SETS``               128      2
``NUM_MSHR``               16       4
``NUM_WB``                 8        2
``REPLAY_DEPTH``           32       8
``MDPF_MIN_FREE_MSHR``     4        2
========================== ======== ========

``make formal`` passed every task on revision b01d27b in both CI runs of
that revision, in 1,318 s on six cores and in 2,287 s on two (*Wryneck-PF
Top-Level Verification*, section 11.1). The tables of this section give
earlier runs with the time of each task.

The results of an earlier run of ``make formal`` with ``FORMAL_JOBS=2`` are
listed below. The run times are wall-clock times on a machine shared with
other builds, and are given only as a guide.

============= ===================================== ====================== ========
Task          Properties                            Result                 Run time
============= ===================================== ====================== ========
``mshr``      4.1 and the ``h_mshr_`` invariants    proved, k-induction    219 s
                                                    at depth 2
``wb``        4.2 up to ``a_wb_wr_newest`` and the  proved, k-induction    109 s
              ``h_wb_`` invariants                  at depth 2
``fill``      every ordering property and           bounded to depth 16    757 s
              invariant
``progress``  ``a_req_progress``                    bounded to depth 20    173 s
``once``      ``a_req_answered_once``               bounded to depth 15    150 s
``held``      ``a_req_held``                        bounded to depth 12     31 s
``cover``     ``c_req_miss_answered``               reached at step 14      65 s
============= ===================================== ====================== ========

MSHR uniqueness, a single outstanding read and a single outstanding write per
row, and the order of buffered writes are therefore proved for every
reachable state. The ``fill`` task bounds the properties relating fills to
the writeback buffer to depth 16. An earlier run on a machine loaded three
times over its cores did not finish it within 1,800 s. The run of the table
above, on the RTL with the clean-victim choice of the metadata cache, took
about 930 s for the whole of ``make formal`` on a machine loaded four times
over its cores. Every task of ``formal/mdc_order.sby`` and
``formal/mdc_progress.sby`` removes ``h_mshr_wait_reserved``,
``h_mshr_wait_free_count`` and the list invariants of 4.4, and the tasks of
``formal/mdc_small.sby`` keep only the properties of 4.5. The waiter-slot
invariants are proved only by the ``mdc_wait`` task (section 6.3).

The progress proof covers every trace of 20 cycles from reset. The cover
shows that the fastest miss is answered at step 14, so only requests taken in
the first cycles after reset are followed through a miss. Within that window
every request is answered within 16 cycles, is answered once, and keeps its
partition busy until then (the last for 12 cycles).

``make unit-mdc`` passes with the assertions of section 5 bound in.

The install path of the metadata cache (Metadata Cache (wry_mdc) Design
Notes, section 4.4) changes where a missed row is written, not the MSHR,
fill or writeback state these properties describe. No property or
invariant was changed for it. The table above predates it, and the run on
the RTL with the install path is given in section 6.1.

6.1 Run with the install path
-----------------------------

``make formal`` with ``FORMAL_JOBS=1`` passed every task on the RTL with the
install path. The wall-clock times below were taken on a machine loaded
with several other builds. The ``fill`` task came within 261 s of the
1,800 s limit of one task, so a more heavily loaded machine can time it out.

============= ================================= ========
Task          Result                            Run time
============= ================================= ========
``mshr``      proved, k-induction at depth 2    301 s
``wb``        proved, k-induction at depth 2    197 s
``fill``      bounded to depth 16               1,539 s
``progress``  bounded to depth 20               136 s
``once``      bounded to depth 15               512 s
``held``      bounded to depth 12               36 s
``cover``     reached at step 14                88 s
============= ================================= ========

6.2 Fill order at the reduced sizes
-----------------------------------

The two tasks of ``formal/mdc_small.sby`` were run alone with
``FORMAL_ONLY=mdc_small_fill,mdc_small_reach`` and ``FORMAL_JOBS=1``, on a
machine loaded about four times over its cores. The ``fill`` task checks
only the two properties of 4.5, and the ``reach`` task only their covers.

===================== ========================================= ========
Task                  Result                                    Run time
===================== ========================================= ========
``mdc_small_fill``    both properties bounded to depth 14       527 s
``mdc_small_reach``   ``c_fill_held_training`` reached at step  615 s
                      10, ``c_fill_deferred_install`` at 11
===================== ========================================= ========

From step 11 on, each step of the ``fill`` task took two to three times as
long as the one before it (about 2 minutes for step 12 and 4.5 minutes for
step 13), and depth 15 was not run. The two tasks add about 1,140 s of
solver time to ``make formal``. A trace of 14 steps reaches a deferred
install and an answer behind a training, as the covers show. A training
that misses, is installed and is then followed by an answer of the same row
needs about 15 steps by the pipeline depths, which was worked out and not
checked, so that order is likely beyond the bound.

6.3 Waiter-slot reservation
---------------------------

The ``mdc_wait`` task keeps the properties of 4.1 and every ``h_mshr_``
invariant of 4.4, including the waiter-slot and list invariants, and proves
them by k-induction at depth 2 at the reduced sizes of section 6 (4 MSHRs
and 8 waiter slots). Run alone with ``FORMAL_ONLY=mdc_wait`` and
``FORMAL_JOBS=1``, it passed in 24 s.

At larger sizes the induction step did not end in the time tried, on a
machine shared with other builds. With the same invariants in the full-size
``mshr`` task it was stopped after 8 minutes with Bitwuzla and after 12
minutes with Yices, and the ``mdc_wait`` task at full size was stopped by
the 1,800 s limit of one task. At 8 MSHRs and 16 waiter slots it was stopped
after 7 minutes with Bitwuzla. The full-size ``mshr`` task therefore leaves
the waiter-slot invariants out.

``make formal`` with ``FORMAL_JOBS=2`` passed every task, ``mdc_wait``
included, in 203 s of wall-clock time on eight cores shared with other
builds (a load average of about 4). The times of the tasks are listed
below.

============================ ================================== ========
Task                         Result                             Run time
============================ ================================== ========
``mdc_order_mshr``           proved, k-induction at depth 2     21 s
``mdc_order_wb``             proved, k-induction at depth 2     12 s
``mdc_order_fill``           bounded to depth 16                126 s
``mdc_progress_progress``    bounded to depth 20                18 s
``mdc_progress_once``        bounded to depth 15                18 s
``mdc_progress_held``        bounded to depth 12                5 s
``mdc_progress_cover``       reached at step 14                 15 s
``mdc_small_fill``           bounded to depth 14                52 s
``mdc_small_reach``          reached at steps 10 and 11         64 s
``mdc_wait``                 proved, k-induction at depth 2     22 s
============================ ================================== ========

Two further runs at the reduced sizes show that the task can fail. On a
copy of the RTL whose admission also accepts a request when the free waiter
count only equals the reserved requests, the induction step fails on
``h_mshr_wait_reserved``. With the list invariants removed from the task,
it fails on ``h_mshr_wait_free_count``.

6.4 Sampled-mode write-around
-----------------------------

The induction of the writeback ordering does not close when ``ls_allow_i``
is free. The step fails from unreachable states, for example one in which
the update queue returns the result of a write-around whose training has
not been replayed yet, or one in which the row of an open write-around is
already buffered. Ruling these out needs invariants over the update queue,
over the stages that carry a replay and over the fill path, where the
``h_fill_`` invariants are themselves only bounded. Those invariants were
not completed, so the writeback ordering is split over the three tasks of
``formal/mdc_order.sby`` listed below.

========== ============== ========================================= ============
Task       ``ls_allow_i`` Properties                                Result
========== ============== ========================================= ============
``wb``     low            4.2 up to ``a_wb_wr_newest``, the         k-induction
                          ``h_wb_`` invariants and                  at depth 2
                          ``h_wb_around_off``
``around`` free           the properties of ``wb`` without          bounded to
                          ``h_wb_around_off``, and the assertions   depth 20
                          of 4.6
``reach``  free           ``c_wb_around_capture``                   cover, depth
                                                                    20
========== ============== ========================================= ============

The ``wb`` task selects the assumption with the define ``MDC_SAMPLED_OFF``.
The ``mshr`` and ``fill`` tasks and ``mdc_wait`` keep ``ls_allow_i`` free,
so MSHR uniqueness and the waiter-slot reservation are proved by induction
with the write-around included.

A written-around row is first captured at step 16, so the ``around`` task
follows a capture for at most four cycles (steps 16 to 19), and only for a
write-around of the first trace cycles. The ``fill`` task (depth 16) does
not reach a capture. The writeback ordering is therefore proved for every
reachable state only while ``ls_allow_i`` is low, and with the write-around
it is bounded to depth 20. The ``reach`` task writes no VCD trace, because
writing the full-size trace took several minutes.

``make formal FORMAL_JOBS=2`` passed every task on the RTL with the
write-around in 329 s of wall-clock time, on a machine shared with other
builds (a load average of 6 to 8). The times of the tasks are listed below.
In that run the ``wb`` task still held the assertions of 4.6, which are
trivially true there because no write-around is ever open. They were then
removed from the task, which passed alone in 14 s.

============================ ================================== ========
Task                         Result                             Run time
============================ ================================== ========
``mdc_order_mshr``           proved, k-induction at depth 2     31 s
``mdc_order_wb``             proved, k-induction at depth 2,    15 s
                             ``ls_allow_i`` low
``mdc_order_fill``           bounded to depth 16                147 s
``mdc_order_around``         bounded to depth 20                131 s
``mdc_order_reach``          reached at step 16                 56 s
``mdc_progress_progress``    bounded to depth 20                20 s
``mdc_progress_once``        bounded to depth 15                38 s
``mdc_progress_held``        bounded to depth 12                6 s
``mdc_progress_cover``       reached at step 14                 15 s
``mdc_small_fill``           bounded to depth 14                65 s
``mdc_small_reach``          reached at steps 10 and 11         84 s
``mdc_wait``                 proved, k-induction at depth 2     24 s
============================ ================================== ========

In an earlier run of the ``around`` task at depth 24 on the same machine,
steps 19 and 20 took 44 s and 91 s, and the run was stopped in step 21, so
the depth was set to 20.

6.5 Translation port driven
---------------------------

With the translation port driven as in 2.1, every task was run alone with
``FORMAL_ONLY`` and ``FORMAL_JOBS=1`` on a machine shared with a synthesis
and a layout run. The run times below are the elapsed times reported by
SymbiYosys and are given only as a guide.

============================ ================================== ========
Task                         Result                             Run time
============================ ================================== ========
``mdc_order_mshr``           proved, k-induction at depth 2     119 s
``mdc_order_wb``             proved, k-induction at depth 2,    32 s
                             ``ls_allow_i`` low
``mdc_order_fill``           bounded to depth 16                346 s
``mdc_order_around``         bounded to depth 20                404 s
``mdc_order_reach``          reached at step 16                 105 s
``mdc_progress_progress``    bounded to depth 20                56 s
``mdc_progress_once``        bounded to depth 15                257 s
``mdc_progress_held``        bounded to depth 12                23 s
``mdc_progress_cover``       reached at step 14                 43 s
``mdc_small_fill``           bounded to depth 14                153 s
``mdc_small_reach``          reached at step 11                 318 s
``mdc_wait``                 proved, k-induction at depth 2     56 s
``mdc_xlat_admit``           proved, k-induction at depth 2     7 s
``mdc_xlat_flight``          bounded to depth 11                32 s
``mdc_xlat_reach``           every cover reached, the last at   50 s
                             step 15
============================ ================================== ========

The three ``mdc_xlat`` tasks run at the reduced sizes of section 6 with
Bitwuzla. The ``admit`` task proves ``a_xlat_one_admission`` and
``a_xlat_mdpf_dropped``, and the ``flight`` task bounds every property of
4.7. With Yices the ``flight`` task took 31 s to step 10 and 12 minutes to
step 12, and it was stopped at the 1,800 s limit in step 12. With Bitwuzla
step 11 took about 50 s and step 12 did not end within the 240 s limit
set for the trial, so the depth is 11, below the depths of the other
bounded tasks. The three tasks add 89 s to ``make formal`` at the default
``FORMAL_JOBS``.

Every request misses after reset, so results come late in a trace, and the
``reach`` task first finds a training result held by a yield at step 15.
Two faults planted in a copy of ``wry_mdc.sv`` passed the ``flight`` task
(33 s and 36 s). One left the updates in flight out of the row check, and
the other counted a translation predict as completed while ``pred_o`` was
valid without ``pred_ready_i``. The bound of 11 steps is therefore too
short for the part of ``a_xlat_row_free`` after a training leaves S1 for
the update path, and for the completions of ``xlat_done_o`` at ``pred_o``.
The row rule is checked only while the training is in the hold register,
in S1 or in a waiter list, and the count only over the completions that
occur that early, such as discards in S1 and metadata prefetches dropped or
hit. A run of the properties of 4.7 under the fair environment of 2.2, with
Yices and depth 16, ended step 12 after 68 s and was stopped in step 13, so
that environment was not kept. The ``reach`` task writes no VCD trace,
because writing its last trace took more than 4 minutes.

The other tasks took 2 to 7 times as long as in the last table of 6.4,
which was a run of two jobs under another load. No run of the harness with
the port tied was made under the same load, so the part of the driven port
in that rise is not known.

7. Not covered
==============

The following are not covered by these proofs:

* the remaining rules of the install path, which are concurrent assertions
  in the RTL (``a_install_only_train``, ``a_settle_no_training``). The
  proofs read the RTL with ``SYNTHESIS`` defined, which compiles those
  assertions out, so they run only in simulation. The two rules of 4.5 are
  bounded only at the reduced sizes and to depth 14 (section 6.2);
* key tags that change freely between reads. The ``cutpoint`` line of the
  key-tag array, which ``mdc_order.sby`` and ``mdc_small.sby`` share, names
  the module ``wry_mdc_lookup``, which ``read_slang`` flattens away. Yosys
  warns that the selection matches no module, and the cut is not made. The
  tasks therefore read key tags from the array as written, starting from
  free contents;
* progress, duplication and hold of requests at full size, beyond the
  depths of 20, 15 and 12 at the reduced sizes of section 6, and under
  fences, walks, failed fills or slower memory than in 2.2;
* the content of rows, because the data array is cut (forwarding, replay
  order and the update merge are left to the unit testbench);
* reset after the first cycle, so reset with fills or writes in flight;
* states beyond the bound for the properties of the ``fill`` task;
* the waiter-slot reservation and free count at full size (16 MSHRs and 32
  waiter slots), which are proved only at 4 MSHRs and 8 slots (section 6.3).
  At full size only the concurrent assertions of the RTL
  (``a_wait_free_count``, ``a_wait_no_overflow``) check them, in
  simulation;
* an update engine with more than two updates in flight or with results out of
  order;
* versions of the tracked row more than 15 evictions apart, because the
  version number has 4 bits;
* an aged translation head in the bounded tasks. ``xreq_first_i`` needs a
  head that has been valid for 32 cycles, which is beyond every bound, so it
  can be high only in the induction tasks (``mshr``, ``wb``, ``mdc_wait`` and
  ``mdc_xlat_admit``);
* the translation properties of 4.7 other than ``a_xlat_one_admission`` and
  ``a_xlat_mdpf_dropped`` beyond depth 11 and at full size. Two planted
  faults show that this bound misses the row rule after a training leaves
  S1 and the completions at ``pred_o`` (6.5);
* the order of the requests to one row across the two classes;
* a data request queue. The data port takes a free request in every cycle,
  so ``req_wait_i`` is tied to the data head only by the rules of 2.1;
* the sampled-mode write-around in states beyond the bound. The writeback
  ordering of 4.2 is proved by induction only with ``ls_allow_i`` held low,
  and with the write-around it is bounded to the depth of the ``around``
  task (section 6.4), so the write-around is not proved for every reachable
  state.
