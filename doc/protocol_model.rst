=========================================
Wryneck-PF Metadata Ordering Model Checks
=========================================

1. Design
=========

The ordering of the metadata cache (``wry_mdc``) and its DRAM port
(``wry_mdmem``) is checked with two Murphi models in ``model/``. The first,
``mdc_mem.m``, exchanges messages between the cache, the DRAM port and the
memory, and treats each lookup as one atomic step. The second,
``mdc_pipe.m``, steps the lookup pipeline one clock at a time with its
tables. Both are explicit-state models checked by Rumur at the smallest sizes
at which requests collide on one row, one set and one table slot.

Row contents are abstracted to a version number, the count of trainings
applied to the row. Each request is stamped at admission with the count of
trainings that entered before it, so every read can be compared with exactly
the version it must see. Data fields of empty slots are left undefined, so
that an idle slot has a single state.

Deadlock is checked in two ways. The generated checker fails in any state
with no enabled rule. A liveness property requires that from every reachable
state a quiet state (no request, fill, write or command in flight) can still
be reached, with memory returning fills and write responses as late as it
likes. A state from which the block can never drain, however fills arrive,
therefore fails.

2. Message model
================

2.1 Contents
------------

Requests (predict reads and trainings) are served by ``wry_mdc`` in one step.
A hit is served at once. A request to a row with a fill outstanding is
queued on that row's MSHR and is applied, in admission order, when the fill
is written. A miss takes a victim way that is not awaiting a fill, moves a
dirty victim into the writeback buffer and either takes the row from the
buffer or allocates an MSHR and sends a fill request. Rules that enable a
request only when the MSHR, waiter and writeback slots it needs are free
stand for the reservation at admission.

``wry_mdmem`` holds a fill read while a write of its row is outstanding on
AXI, then issues it. The memory serves reads and writes of different IDs in
any order, takes the read data from its current contents and may answer one
transaction with an error. A write answered with an error is not applied.

A flush or invalidate command fences its partition. Walker steps visit each
way, write back dirty rows of the partition for a flush and invalidate them.
The command completes when the walk is done and no MSHR or writeback entry
of the partition remains. A bus error disables the partition, drops its
unsent writeback entries and starts an invalidate. Software may enable the
partition again after the invalidate completes.

Each message is held in a slot of its ID (MSHR index for reads, writeback
index for writes). A receiver that finds its own state not expecting the
message fails an assertion.

2.2 Sizes
---------

The sizes of the message model are listed below.

==================== ====== ===============================================
Parameter            Value  Note
==================== ====== ===============================================
Rows                 2      row 0 in partition 0, row 1 in partition 1
Sets and ways        1, 2   every row maps to the one set
MSHRs                2
Waiting requests     2      per MSHR
Writeback entries    2
Partitions           2
Trainings            2      in the whole run, so versions are 0 to 2
Bus errors           1      on any read or write response
==================== ====== ===============================================

Predict reads, commands and re-enables are unbounded.

2.3 Checks
----------

The checks of the message model are listed below.

================================ ==========================================
Check                            Form
================================ ==========================================
One MSHR per row                 invariant
A row cached in one way at most  invariant
One write of a row in flight     invariant over sent writeback entries, and
                                 assertion when ``wry_mdmem`` accepts a write
One unsent copy of a row         invariant
No read and write of a row out   assertions when a read or write is issued
together
No buffered copy of a row with   invariant
a fill outstanding
Fill data is the newest version  assertion when the fill is written
Every read sees the newest       assertion on every hit, forward and waiting
version                          request
No lost update                   every training finds the version it expects
Completed flush                  no way of the partition valid or pending,
                                 and memory holds every applied training
Completed invalidate or error    no way of the partition valid or pending
Unexpected message               assertion in every receiving rule
Deadlock                         no stuck state, and a quiet state is always
                                 reachable
================================ ==========================================

2.4 What it leaves out
----------------------

The message model leaves out the following:

* pipeline timing, the replay queue and ``wry_rowupd``, which the pipeline
  model covers;
* pseudo-LRU (any way without a pending fill may be the victim);
* AXI beats, interleaving of beats and ID reuse, so a read or write is one
  message;
* the partition base, size and address decode, row tags, decay and merging;
* metadata prefetches and reset;
* a second row in one partition, so rows of one partition never evict each
  other, and a flush or invalidate never walks or buffers two rows of its own
  partition.

The model had three rows, two of them in partition 0, until its checker
reached 2.4 million states and ran past the time limit of ``make model`` on
a loaded machine. The
cut keeps the collisions of one row (a fill while a write of the row is sent
or buffered, a miss served from the buffer, a newer eviction behind a sent
write), a fill that meets a flush, invalidate or bus error of its partition,
and the eviction of a dirty row of one partition while the other is walked.

3. Pipeline model
=================

3.1 Contents
------------

Each firing of the ``clock`` rule is one cycle. The environment places one
request (predict, training or metadata prefetch of either row) at the
admission point, returns fills, completes writes and asks for walker steps
between cycles.

The pipeline has a tag read stage (``s0``) and a tag compare stage (``s1``)
that reads the data array. One request enters ``s0`` per cycle, chosen from
the priority input in this order: a returned fill, a write response, the
head of the replay queue once its row has no MSHR, a walker step (only while
a writeback slot is free and unreserved). Admission is served only when none
of these is offered. A request is admitted only while an MSHR, and for a
predict or training a replay slot, are free beyond those reserved by
requests already in the pipeline. The reservation is released or turned into
the real entry at ``s1``.

At ``s1`` a predict hit reads the row, a training hit enters ``wry_rowupd``,
and a miss allocates an MSHR and a way, or takes the row from the writeback
buffer. A predict that misses, or that meets the fill before any training of
the row, joins the MSHR as a reader and is answered from the fill data as it
arrived. The first training that misses or meets the fill joins it as well.
Such a fill does not write the array as it arrived. It enters
``wry_rowupd`` with the training at ``s1``, so the row is written once,
already trained. Every later predict or training of the row, and every
request with a request of its row held before it, is placed in the replay
queue and replayed in order once the fill is written. Readers and held
requests share the replay slots. A metadata prefetch that would be held, or
that misses while not every MSHR is free, is dropped. A predict or walker
step whose row is in ``wry_rowupd`` holds ``s1`` until the update is
written. Fills without a training write the array at ``s1``.

The way of a fill with a training is marked from ``s1`` until the update is
written. A predict never reads a marked way, and a training that reads it
takes the trained row through same-row forwarding, as for any update in
flight.

``wry_rowupd`` has a modify stage and a write stage and accepts one training
per cycle. A training takes the result of a same-row update in the write
stage when it enters, and again when it moves to the write stage. The data
array is read before it is written in the same cycle.

A walker step reads one way, moves a dirty row into the writeback buffer and
invalidates the way. It stands for any eviction. Fills return the memory's
current contents, and a completed write updates memory before its response
enters the priority input.

3.2 Sizes
---------

The sizes of the pipeline model are listed below.

==================== ====== ===============================================
Parameter            Value  Note
==================== ====== ===============================================
Rows                 2
Sets and ways        1, 2
MSHRs                2
Replay slots         2
Writeback entries    1
Updates in flight    2      ``wry_rowupd`` modify and write stages
Requests waiting     1      at the admission point
Trainings            2      in the whole run, so versions are 0 to 2
==================== ====== ===============================================

The metadata prefetch threshold of four free MSHRs out of sixteen is scaled
to both MSHRs free.

3.3 Checks
----------

The checks of the pipeline model are listed below.

================================ ==========================================
Check                            Form
================================ ==========================================
Order                            every predict read, from the array or from
                                 the fill, and every training entering the
                                 write stage sees exactly the trainings
                                 admitted before it
Fill readers                     a predict that joins a fill expects the
                                 version the fill returns
Merged training                  no predict reads a marked way (assertion),
                                 and a marked way has its training in
                                 ``wry_rowupd`` (invariant)
Fill data is the newest version  assertion when the fill is written
One MSHR per row                 invariant
A row cached in one way at most  invariant
An updated row stays in its way  invariant
No overflow                      assertions on the replay queue, MSHRs,
                                 ways and writeback entries
Deadlock                         a quiet state is always reachable, with the
                                 replay queue full and fills as slow as the
                                 memory likes
================================ ==========================================

3.4 What it leaves out
----------------------

The pipeline model leaves out the following:

* partitions, fences, flush and invalidate commands and bus errors, which
  the message model covers;
* conflict evictions, because two rows in two ways never compete for a way
  (the walker step stands for them);
* the read hold of ``wry_mdmem`` and AXI ordering;
* the single data-array port, whose read and write in one cycle are
  modelled as read before write;
* the single write of a trained fill, which the model makes as a write of
  the fill data and a write of the update result, with nothing allowed to
  read between them;
* the key tag and live flag, which change only with a training and are
  therefore part of the version, so a request settled from the tags is
  checked like a data read;
* the event pipeline above the admission point, and sampled mode.

4. Results
==========

``make model`` runs ``scripts/model.sh``. It generates each checker with
Rumur (two threads, deadlock detection on stuck states), compiles it with
``cc -O2 -mcx16``, and runs it with a limit of 300 s. The target fails when
Rumur is missing, when a checker reports an error, or when it runs past the
limit. Rumur is the Debian package ``rumur``, and the target is not part of
CI.

The results of ``make model`` on the current revision are listed below. The
whole target was run under ``taskset -c 7``, so both checker threads shared
one core, while the machine ran other builds at a load average of 25 to 29
on 8 cores. Each checker ran alone, the time is the one the target prints
and both models passed the liveness check.

=========== =========== ============= ======== =========
Model       States      Rules fired   Time     Result
=========== =========== ============= ======== =========
mdc_mem     270,094     1,134,874     31 s     no error
mdc_pipe    1,782,342   5,185,614     128 s    no error
=========== =========== ============= ======== =========

A second run of the target under ``taskset -c 5``, at a load average of 28
to 30, took 20 s for ``mdc_mem`` and 59 s for ``mdc_pipe``.

Each checker was also run once on its own on one core (``taskset``).
``mdc_pipe`` took 42 s at a load average of 7 to 11. The three-row message
model took 208 s for 2,408,448 states at a load average of 7 to 29, of which
84 s were the search and the rest the liveness check. The time of
``mdc_pipe`` depends mostly on its liveness check, which ran several times
slower on the more heavily loaded core. A third run of the target, with no
``taskset`` and the two threads free to use any core, took 7 s for
``mdc_mem`` and 22 s for ``mdc_pipe`` (37 s of wall time for the whole
target, compilation included). It ran in the first minutes of a four-way
top-level synthesis run, so the machine was not idle then either.

Before trainings were applied to fill data, the pipeline model was also run
once with three trainings, outside ``make model``. It explored 6,166,794
states in 128 s with no error. That run has not been repeated on the current
model.

The checks themselves were exercised on altered copies. On the two-row
message model, a miss that reads DRAM instead of the writeback buffer fails
the invariant on buffered copies, and a fill that is installed although a
flush or invalidate fences its partition fails the check of a completed
command. On the pipeline model, fills that enter through the admission
point instead of the priority input violate the liveness property, which is
the replay-queue deadlock of the design review, and with the hold of ``s1``
lifted for a predict whose row has a merged training in ``wry_rowupd`` the
model fails the check that no predict reads a marked way. The pipeline
alterations were not run again on the current model.

5. Findings and decisions
=========================

5.1 Counterexamples
-------------------

Each rule below was added after the pipeline model produced the trace given
with it. Rows are A and B, *P* is a predict, *T* a training, *M* a metadata
prefetch, and each trace is listed in clock order. Each trace is to become a
directed test.

=== ============================================== =========================
No. Trace                                          Rule added
=== ============================================== =========================
1   T(A) misses, allocates the MSHR and is held.   Only the predict that
    P(A) is admitted in the next cycle and joins   allocated an MSHR takes
    the MSHR. The fill returns version 0 and P(A)  the fill data. Every later
    is answered from it, although T(A) entered     predict or training of
    first (version 1 expected).                    the row is held in the
                                                   replay queue in order, so
                                                   predicts reserve a replay
                                                   slot at admission too.
2   Three predicts of A are admitted while A's     Covered by rule 1. An
    fill is outstanding and overflow the two       MSHR holds one reader and
    waiter places of the MSHR.                     no waiter list.
3   M(B) allocates B's MSHR. T(B) reaches ``s1``   At ``s1``, a new request
    and is held as the fill enters ``s0``. P(B)    whose row has a request
    is admitted while the fill is in ``s1``. The   in the replay queue, or a
    fill is written and T(B)'s replay enters       replay of that row in
    ``s0``, but P(B) is already in ``s1``, hits    ``s0``, is held as well.
    and reads version 0 (version 1 expected).      The replay queue rows are
                                                   compared at ``s1``.
4   T1(A) and T2(A) hit one cycle apart. T2 reads  A training entering
    the array while T1 is in the write stage. One  ``wry_rowupd`` takes the
    cycle later T1 has retired, nothing is         result of a same-row
    forwarded, and T2 applies to version 0, so     update in the write stage.
    T1 is lost.                                    Forwarding between the two
                                                   stages alone is not
                                                   enough.
5   T(B) is held behind B's fill. After the fill   Covered by rule 3. A
    and a walker step evict B, M(B) misses,        metadata prefetch to a
    bypasses the held T(B) and allocates a fill    row with a held request
    whose version is older than the one M(B) must  is dropped.
    see.
6   T(A) is held behind A's fill. The fill is      A row with a request in
    written and a walker step evicts A (clean)     the replay queue, or a
    before T(A) replays. T(A) misses and is        replay in ``s0``, is
    queued again behind P(A), which was held       never evicted. The victim
    meanwhile. After the second fill P(A) replays  choice skips it, and the
    first and reads version 0.                     walker leaves it.
7   P1(A) misses and allocates the MSHR. P2(A) and Each predict that joins a
    P3(A) follow and meet the fill before any      fill takes a replay slot,
    training of A, so each joins the fill as a     reserved at admission as
    reader. With two replay slots the third        for a held request, until
    reader finds no place.                         the fill is written.
=== ============================================== =========================

Rules 1 and 2 were relaxed when trainings came to be applied to fill data.
Predicts that meet a fill ahead of every training join it, and the first
training that misses or meets the fill is applied to it. Trace 1 cannot
recur, because a predict that arrives after a training is held. Trace 7 was
found by the model after that change.

Rule 6 also means that a replay always hits, so it never needs an MSHR that
was not reserved. The walker of a flush or invalidate meets no held request
of its partition in the complete design, because the walk starts only once no
request of the partition remains before ``wry_rowupd``, and the replay queue
counts as such a place.

5.2 Decisions
-------------

The points below were left open by the architecture and were fixed to build
the models:

* The first training that misses or meets a fill is applied to the fill data
  in ``wry_rowupd``. The fill enters the update at ``s1`` in place of its
  array write. Later trainings of the row are held, replayed in order and
  take the trained row through same-row forwarding.
* A predict that meets a fill before any training of the row joins it as a
  reader. One that meets it after a training is held and replayed, so it
  reads the trained row.
* The way of a fill with a training is marked until the update is written.
  A predict that finds its row in ``wry_rowupd`` holds ``s1``, which covers
  the marked way without a check of its own.

* The victim way is allocated when the miss passes ``s1``, and a dirty
  victim is read in that pass. The way waits for its fill, so a fill needs
  no resource when it enters the priority input.
* A miss that finds its row in the writeback buffer installs it clean, from
  the newest entry of that row.
* A newer eviction of a row whose write is already sent takes a writeback
  entry of its own, which is not sent until the older write's response
  returns. The lookup pipeline does not stall for it. A newer eviction of a
  row whose entry is unsent replaces that entry's data.
* On a bus error, unsent writeback entries of the partition are dropped and
  sent ones complete. A fill with an error installs nothing, and the
  requests waiting on it are discarded. An error during a flush of the same
  partition turns the rest of the walk into an invalidate.
* Requests discarded by a fence are taken out of the reference, so a
  completed flush is compared with the trainings actually applied.
* A bus error may start an invalidate while a command of another partition
  is in progress. Software commands still run one at a time.

5.3 Other findings
------------------

The read hold in ``wry_mdmem`` never engages. The writeback buffer keeps an
entry until its write response returns, and a miss to a buffered row is
served from the buffer, so no fill read of a row with a write outstanding
reaches ``wry_mdmem``. With the hold removed, the message model explored the
same number of states with no error. The hold is kept, because the port
guarantees it on its own and it covers any later change to when buffer
entries are freed.

A miss whose set has every way awaiting a fill has no victim. The message
model lets such a request wait at admission, which requires the admission
point to know the count of pending ways per set. The pipeline model cannot
reach this case with two rows in two ways. The architecture does not yet
state the rule, and the full-size cache can reach it when nine rows of one
set miss together.
