=====================================
Metadata Cache (wry_mdc) Design Notes
=====================================

1. Design
=========

The metadata cache holds 1,024 rows in 128 sets of 8 ways. Every request,
fill, replay and walker step passes one in-order lookup pipeline of three
stages. Requests from the PC table and metadata prefetches enter at the
admission point. Fills, replays and walker steps enter through a priority
input ahead of it, so they never wait behind a request held there.

Besides its address tag, each way keeps the key tag of its row and a flag
that is set while the row has a live entry (a nonzero confidence). A predict or
training whose key does not own the cached row is settled at the tag compare
without a data-array access.

The unit is split into the files below.

===================== =======================================================
File                  Contents
===================== =======================================================
``wry_mdc.sv``        admission, stage 0, data-array port, busy, PMU,
                      translation completion count
``wry_mdc_lookup.sv`` tag arrays, stage 1, valid, dirty and LRU state
``wry_mdc_update.sv`` updates in flight, result write stage
``wry_mdc_resp.sv``   stage 2, response queue, update queue
``wry_mdc_miss.sv``   miss registers, waiter lists, fill register, replay
``wry_mdc_wb.sv``     writeback buffer and the write port
``wry_mdc_data.sv``   data array of four banks
``wry_mdc_walk.sv``   flush and invalidate walker
===================== =======================================================

2. Pipeline
===========

A request handshaken in cycle 2 moves through the stages below. A predict
that hits is valid on ``pred_o`` in cycle 5, whether or not it reads the
data array.

===== ========= ===============================================================
Cycle Stage     Work
===== ========= ===============================================================
2     S0        source select, tag read of the set
3     S1        tag compare, key-tag check, MSHR and buffer lookup, decision,
                one data access
4     S2        row out, decay with the request's epoch, key-tag check
5     queue     ``pred_o`` or ``upd_cmd_o`` from a two-entry output queue
===== ========= ===============================================================

S0 takes, in this order: a replay, a fill, a walker step, the hold register, a
new request. A new request is the head of the data request queue unless
``req_wait_i`` holds it, else the head of the translation request queue (4.6),
else a metadata prefetch. A request accepted while S1 cannot take it goes into
the hold register, and ``req_ready_o`` is low while the hold register is full.
S0 takes nothing in a cycle in which a changed row writes the tags of the set
it would read, because the key-tag array returns undefined data on such a
read.

``req_ready_o`` is a function of flops only, and the free MSHR and waiter
counts it compares are kept as counters. ``req_wait_i``, which it also takes,
is a select of flops in the PC table. A metadata prefetch enters the pipeline
only in a cycle in which ``req_ready_o`` is high and ``req_valid_i`` is low.
In other cycles it is accepted and dropped at admission when fewer than
``MDPF_MIN_FREE_MSHR`` MSHRs are left over the reserved ones (4.3).

S1 keeps its operation while it stalls and holds a copy of the tag word it
read, into which the tag writes of its set are merged. ``pred_next_valid_o``
is raised in S2 when the response queue holds at most one entry, so it names
the next response whenever ``pred_ready_i`` is high.

``pmu_o`` and ``part_busy_o`` are registered and lag the events by one
cycle. The registered ``part_busy_o`` also includes a request accepted in the
previous cycle, so it is high whenever work of the partition is inside.

3. Storage
==========

The storage of the unit is listed below.

=================== ================= =========================================
Item                Size              Kind
=================== ================= =========================================
Data array          1,024 x 512       4 banks, each 2 x ``wry_ram_1p`` 256 x 256
Address tags        128 x (8 x 13)    ``wry_ram_1r1w``, two 128 x 64 macros
Key tags            128 x (8 x 21)    ``wry_ram_1r1w``, three 128 x 64 macros
Waiter requests     32 x 447          ``wry_ram_1r1w``
Valid, dirty        1,024 each        flops
Pseudo-LRU          128 x 7           flops
MSHRs               16                flops
Writeback buffer    8 x 512           flops
Fill register       1 x 512           flops
Updates in flight   8 slots           flops
Held result         1 x 512           flops
=================== ================= =========================================

A slot is ``{set, way}``. Ways 2b and 2b+1 share bank b, and the address in a
bank is ``{way[0], set}``. A bank not accessed in a cycle is in light sleep
while ``ls_allow_i`` is high.

A way of the two tag arrays holds the fields below (``wry_mdc_tag_t``). The
address tag is kept apart because only the key tag and the live flag are
written by changed rows.

=========== ==== ============================================================
Field       Bits Contents
=========== ==== ============================================================
``tag``     13   partition and upper row-index bits
``key_tag`` 20   key tag of the stored row
``live``    1    the stored row has an entry with nonzero confidence
=========== ==== ============================================================

A fill writes the whole way from the fill data. A row written by
``wry_rowupd`` writes ``key_tag`` and ``live`` of its way in the cycle it
writes the data array. The two never meet, because a fill waits while such a
row is written.

4. Requests
===========

4.1 Lookup
----------

S1 resolves a request by the first rule that applies.

==== ===================================== ====================================
Rule Condition                             Action
==== ===================================== ====================================
1    partition fenced                      discarded, ``fenced_discard``
2    an MSHR holds the row                 appended to its waiter list
                                           (metadata prefetch: counted hit)
3    tag hit                               predict: read, respond; training:
                                           read, send to ``wry_rowupd``;
                                           metadata prefetch: counted hit
                                           (4.2 settles some without a read)
4    miss                                  allocate an MSHR, predict and
                                           training become its first waiter
==== ===================================== ====================================

A metadata prefetch that misses while fewer than ``MDPF_MIN_FREE_MSHR`` MSHRs
are free is dropped and counted, as is one dropped at admission (4.3). A miss
on a row held in the writeback buffer allocates an MSHR that is filled from
the buffer, and no DRAM read is made. Such a miss counts as a metadata
prefetch hit.

4.2 Key-tag settlement
----------------------

A key owns the cached row when the way's ``live`` flag is set and its
``key_tag`` equals the request's. The tag array holds every earlier result of
the row once no update of the slot is in flight, so the rules below apply
only then.

============================== ===========================================
Request on a hit               Action without ownership
============================== ===========================================
predict                        answered with an empty row that carries the
                               stored key tag, so ``tag_ok`` is low for a
                               foreign key and high for an empty own row
member training (``new_key``   sent to ``wry_rowupd`` with the same empty
0)                             row, which it discards as ``UPD_DISCARDED``
new-key training               reads the row as before
============================== ===========================================

Settled requests count as hits and make no data-array access. The empty row
gives the same merge outcome and the same training outcome as the stored
row, because ``wry_combine`` reads only live entries and the key tag, and the
member-key check of ``wry_rowupd`` discards both. The training's
observation record therefore comes from ``wry_rowupd`` as before.

``wry_rowupd`` forwards its last results to later updates of the same slot,
and would hand the empty row on. A training of a slot with a settled training
in flight therefore waits in S1 until that result has left. Replays are not
settled, and a way filled by a fill has no update in flight.

4.3 Admission
-------------

Every request in the hold register or in S1 has one MSHR and one waiter slot
reserved. A request is accepted only when the free MSHR count and the free
waiter count both exceed the number of such requests. The victim and its
writeback slot are chosen at fill time, where the fill waits at S1 until a way
and a buffer entry are available. Both become available without the lookup
pipeline, so the wait always ends.

A metadata prefetch reserves nothing until it is in the pipeline. In a
cycle in which it cannot enter, and the free MSHR count is below
``MDPF_MIN_FREE_MSHR`` plus the reserved count, ``mdpf_ready_o`` is high and
the prefetch is dropped and counted without a lookup. A PC-table request
that waits for an MSHR therefore never holds a prefetch back, and the
prefetch queue of ``wry_pfq`` keeps draining instead of letting its filter
lookups expire. A prefetch dropped this way is counted in
``MDPF_DROP_MSHR`` even when its row is cached. The admission drop waits one
cycle while S1 holds a prefetch, because both can drop in one cycle and the
counter takes one pulse.

The load of the unit is reported on ``obs_o`` for the measurements of the
list walk, and no logic reads it back. Each MSHR keeps the operation of the
request that allocated it (``mshr_op_q``), a metadata prefetch when the
allocation came without a waiter, and ``wry_mdc_miss`` counts the busy MSHRs
of each operation. ``wry_mdc_lookup`` gives one cause for a request or replay
that stays in S1: the data-array port taken by a row-update result, no
row-update slot, no room in the row output, or else a wait behind an earlier
request of the row. ``wry_top`` registers both before the port.

4.4 Fills and replays
---------------------

One fill is handled at a time. The fill register takes a fill from the
writeback buffer first, then one from ``fill_rsp_i``, and holds the row until
all waiters of its MSHR have been replayed. The fill operation chooses the
victim, evicts a dirty victim into the writeback buffer (one read), and then
writes the tag, key tag, live flag and valid bit of the way.

The row itself is written by one of two paths. If no training waits on the
MSHR, the fill operation writes the fill data (one write). If a training
waits, the fill is deferred. The fill operation leaves the data array alone,
and the first training of the waiter list takes the fill data from the fill
register into ``wry_rowupd``. Its result installs the row (one write). The
result is written whatever its outcome, because the array still holds the
victim's data, but only a changed row sets the dirty bit. An unchanged
result therefore installs the row clean, with its reserved bits cleared. A
discarded result carries the fill data unchanged. Each MSHR keeps a flag
that is set when a training joins its list, and the fill operation reads it
in S1, where no request can join in the same cycle.

While the writeback buffer has no free entry, the victim is chosen among the
clean and invalid ways of the set, if it has any. A dirty victim would hold
S1, and with it every request, replay and later fill, until a write response
frees an entry, which takes 40 to 400 cycles on the reference memory. A fill
waits at S1 for an entry only when every way it may take is dirty.

The replay engine then pops the MSHR's waiter list in order, one per cycle,
through the priority input. The list is closed from the cycle after the fill
operation has written the way, or after a discarded fill was loaded. A
request of the row that is in S1 in the first closed cycle still joins the
list, and no later request of the row enters S1 while the fill register
holds it. Such a request waits in the hold register, which stops admission.
It enters S0 after the release and finds the row installed, or misses as a
new access of the row when the fill was discarded. Replays go ahead of the
hold register in S0, so the drain needs no admission and the wait always
ends. The MSHR and the fill register are freed in the first cycle in which
the list is empty, no request joins it, no bypassed replay is still in S1
and, for a deferred fill, the installing training has left S1, so a request
that joins in the cycle of a possible release keeps both. A write-around
keeps the list open until its
training's result returns, because the requests that join it are installed
with the trained row (4.7).

The closed list bounds the time for which a fill holds the fill register.
The cycles below are counted only when S1 is empty or advances and S0 is not
stalled by a result write. In the other cycles S1 waits for room in the row
output, an update slot, the data-array port or an earlier update of the
slot, and the predict output, ``wry_rowupd`` and the writeback buffer end
those waits, never a new request. The terms of the bound are given in the
table below.

========================== ======================== ============================
Phase                      Counted cycles           Reason
========================== ======================== ============================
install                    3                        load, fill operation in S0,
                                                    way written in S1
drain, *N*                 ``REPLAY_DEPTH`` + 2     at most ``REPLAY_DEPTH``
                           (34)                     waiters, one popped per
                                                    cycle, then the last replay
                                                    taken by S0 and leaving S1
load of the next fill      1                        ``fill_rsp_ready_o`` rises
                                                    after the release
========================== ======================== ============================

A fill at the head of ``fill_rsp_i`` therefore waits at most *M* =
``REPLAY_DEPTH`` + 6 (38) counted cycles while no fill from the writeback
buffer is pending. A dirty victim adds the wait for a buffer entry when every
way the fill may take is dirty and the buffer is full, which a write
response ends. A training among the waiters adds up to one row-update turn
for each predict replayed after it, because that predict waits in S1 for the
training's result. Fills from the writeback buffer still go first, and no
limit on the number of them that can go ahead of a DRAM fill has been shown
(section 10). *M* also leaves out a write-around in flight, which holds the
fill register for its training's row-update turn and, when a request has
joined, a second fill operation before the list closes, and a walker step
already in S1 when the fill is loaded, which reads up to 8 dirty ways one per
cycle.

``a_closed_no_join`` of ``wry_mdc_miss`` checks that no waiter joins a closed
list after its first cycle, and ``a_fill_release_bound`` of the unit
testbench checks *N* with the count above. The case ``hot_row_fill_wait`` of
``make unit-mdc`` has a fill return while another row holds the fill
register, with requests of that row offered without end. The returned fill
waited 37 cycles under back-to-back predicts and 33 cycles under one predict
every 4 cycles, against *M* = 38. With a training in every third request it
waited 99 cycles. The case allows 10 cycles per replay there, the stand-in
update latency of 5 cycles and 5 for the pipeline, and that allowance is not
derived.

Until the first training of the list, replays take the row from the fill
register and make no data-array access, so such predicts get the fill data
decayed as it arrived. A predict after a training waits in S1 until every
update of its slot in flight has been written, then reads the array. A
later training reads the array at once, and the row it read is replaced on
its way to the engine by each result of its slot (section 5).

The MSHR of a deferred fill is released once the installing training has
left S1, which happens before its result returns. From then on the update in
flight guards the way, as for a training that hits. A predict of the row
waits in S1, the way is never chosen as a victim, and the walker waits for
the result. The update-in-flight entry of the installing training carries a
flag, so the result is written even when it is unchanged or discarded.

A fill with ``err`` set, or of a fenced partition, is not written. Its waiters
are dropped and counted as fenced discards, and the MSHR is freed. If the
partition is fenced after a deferred fill was placed, the installing training
is passed to S1 rather than dropped at the pop. S1 discards it and clears the
valid bit of the way, which was never written.

4.5 Data-array accesses
-----------------------

``DATA_ACCESS`` counts one per row read or written. The accesses of the
common request cases are listed below.

=================================================== ========================
Case                                                Accesses
=================================================== ========================
predict or training that hits its owned row         1 read, and 1 write for
                                                    a changed training
predict or member training settled at the tag       none
compare (4.2)
miss with no training waiting, at the fill          1 write
miss with a training waiting, at the install        1 write, whatever the
                                                    outcome
dirty victim of a fill                              1 read
predict replayed ahead of every training            none
predict replayed behind a training                  1 read
further training replayed behind the same fill      1 read, and 1 write when
                                                    changed
training miss written around in sampled mode (4.7)  none
=================================================== ========================

In full mode a training that misses on an uncorrelated trace therefore costs
one write, plus one read when its victim is dirty. In sampled mode it costs
none.

4.6 Translation requests
------------------------

Translation requests (``xreq_i``, ``xlat`` set) pass the same pipeline as
data requests and take one admission slot. The head of the translation
request queue is taken only when all of the conditions below hold in the
cycle.

=================================== ==========================================
Condition                           Source
=================================== ==========================================
``admit_free`` is high              hold register, free MSHR and waiter
                                    counts, as for ``req_ready_o``
``req_valid_i`` is low, or          the PC table presents its data queue head
``req_wait_i`` is high, or          from flops, so this is the data queue
``xreq_first_i`` is high            being empty at the start of the cycle,
                                    its head waiting for an older
                                    translation request of its row, or the
                                    translation head being aged
no training of the same row is in   hold register, S1, replay register, an
the unit                            MSHR whose list has held a training, the
                                    updates in flight and the held result
=================================== ==========================================

Every term of the row check is read from flops and compared with the
payload of the queue head, which also comes from flops. The row check is
wider than required, because a training that is still in the hold register
or in S1 also holds the translation head. Without that, a translation
predict taken in the same cycle would reach S1 behind the training and wait
there for its result. A metadata prefetch enters only in a cycle in which
neither queue head is taken, and keeps its drop rule (4.3).

Requests to one row are admitted in event order across the two queues.
``req_wait_i`` is high while the head of the data request queue has a
translation request of its partition and row queued ahead of it, in push
order. wry_pctab_req keeps, for every data queue entry, a mask of the
translation queue entries that were queued with the same partition and row
when it was pushed, and clears a bit when that translation request leaves.
Every access pushes into one queue only, so those are exactly the older
translation requests. While ``req_wait_i`` is high, ``req_ready_o`` is low
and the translation head can be taken in the cycle instead. That head is
older than every queued data request, because both queues keep event
order, so it passes no data request of its own row.

``xreq_first_i`` is high when the translation head has been the head for 32
cycles (``XLAT_AGE`` in wry_pctab_req, counted from the cycle it became the
head) and no data request of its partition and row that was pushed before it
is still queued. wry_pctab_req keeps, for every translation entry, the
mirror mask over the 8 data entries, with the same care about a request
leaving in the push cycle and a freed slot pushed again. While
``xreq_first_i`` is high and the row check passes, ``req_ready_o`` is low,
so the aged head passes only younger data requests and requests of other
rows. It is taken in that cycle unless ``admit_free`` is low, which holds
both heads. While the row check holds the aged head, the data head is not
held, so data requests of other rows keep going in while a fill or update of
the row is outstanding. The younger data requests of the row stay behind the
aged head through ``req_wait_i``. Both flags are read from flops in the PC
table. The row check reaches ``req_ready_o`` through one gate, as it reaches
``xreq_ready_o``.

The held data head always gets through. At most 4 translation requests are
queued ahead of it, no new one is added to its mask after its push, and the
translation head waits only for the hold register, the free MSHR and waiter
counts and the trainings of its row already in the unit. All of these drain
through fills, replays and results, which enter S0 ahead of admission. A
held translation head gets through in the same way, because at most 8 data
requests are ahead of it and no new one is added to its mask after its push.
An aged head that the row check holds waits only for trainings of its row
admitted before it, because the younger requests of the row wait behind it
in either queue. Each of those ends within a fill, bounded by the memory
latency rule (Wryneck-PF Interface and Method Datasheet, section 1.1), and
its row update. The row then frees, the data head is held, and the aged head
is taken at the first free MSHR and waiter slot. Every hold points at an
older request, and each admitted request waits only for work already inside,
so no cycle of holds can form. A translation head with a free miss register,
waiter slot and row therefore waits at most 32 cycles plus the admission of
the older data requests of its row. A metadata prefetch reads no row out and
writes none, so its place among the requests of its row is free, and it
still enters only while the data queue is empty.

A row-update result of a translation row yields the data-array port when S1
holds a data predict or training, for at most ``XWRITE_YIELD`` (2)
consecutive cycles, and is written in the next cycle. The yield is decided
from flops, ahead of the tag compare, so it can also be given to a data
lookup that then makes no read. The yielding result waits in the held result
register of ``wry_mdc_update``. Only one result is held, so a held result is
written in the cycle in which the next result arrives, and that result is
held for one cycle in turn. Results therefore leave in order. Every consumer
of a result (the array, the tag write, the dirty bit, the updates in flight,
and the forwarding in S2 and the update queue) sees it in the cycle it
leaves, not when it arrives. ``upd_row_o`` takes the held row when the
command at the head of the update queue is of the held slot, because the
engine forwards only from its output of this cycle and the last one.

``xlat_done_o`` is the number of translation requests completing in the
cycle, as the sum of the events below.

=============================== =============================================
Event                           Completion
=============================== =============================================
``pred_o`` handshake            predict handed to the combiner
result leaves the write stage   training written, kept or discarded
S1 discard of a fenced request  predict, training or metadata prefetch
waiter dropped at the pop       predict or training of a fenced partition or
                                a failed read
S1 hit or drop                  metadata prefetch that hits, is counted as a
                                hit on a pending MSHR, or is dropped
fill written by its operation   metadata prefetch that allocated the MSHR
fill discarded at its load      the same, after a read error or a fence
admission drop                  metadata prefetch (``mdpf_i.xlat``)
=============================== =============================================

The sum is formed for both values of the row check of the translation head
and selected by it at the port, so that in the RTL the row check reaches
``xlat_done_o`` through one select. The waiter dropped at the pop and
the admission drop are added after the other terms, because they follow the
replay take and the row check. The replay take compares the set of the
replay register with a result write on its own, and not through the stall
of S0, which would follow the source select of a new request.

A metadata prefetch served from the writeback buffer completes when that
fill is written, not at its S1 hit. A read error and a fence treat
translation work as data work, so a translation row whose read failed is
neither installed nor trained, and its waiters are dropped and counted.

4.7 Write-around in sampled mode
--------------------------------

While ``ls_allow_i`` is high, which is exactly while the block is in sampled
mode, a DRAM fill whose MSHR was allocated by a data training and joined by
no other request is written around the data array. Each MSHR keeps a flag
that is set at its allocation by a data training and cleared when any further
request joins its list. A fill from the writeback buffer, a fill whose list
holds a predict, a second request or a translation training, and a fill of
an MSHR allocated by a metadata prefetch, even one that a single data
training joined, are installed as in 4.4.

The write-around is decided only in the first cycle of the fill operation in
S1, from the mode, the flag, a free writeback entry and a clean or invalid
way without an update in flight, as they stand in that cycle. A write-around leaves S1 in the cycle it is decided. A
fill that is not written around in its first cycle is installed as in 4.4,
however long it then waits for the array port or for a writeback entry, so
an entry or a clean way that frees later, or sampled mode rising, does not
change the decision (``a_around_at_entry``). A fill that runs again after a
write-around is never written around.

The fill operation takes a way of the set that is clean or invalid and has
no update in flight, an invalid one first, and clears its valid bit. It
writes no tag and no data and evicts nothing. The way gives the training its
slot in ``wry_rowupd``, which forwards results by slot, and because the way
is invalid no other row can be trained in it while the training is in
flight. A set therefore gives up at most one cached row to write-arounds. If
in the first cycle every way is dirty or in flight, or the writeback buffer
has no free entry, the fill is installed as in 4.4.

The training is replayed from the fill register as usual, and its
update-in-flight entry is marked, so its result writes neither the array nor
the tags and sets no dirty bit. The result is kept in the fill register. The
fill register and the MSHR are held until the result returns, and no later
waiter is popped before it. The outcomes are listed below.

=========================================== ===================================
Case at the result                          Action
=========================================== ===================================
no request joined, row changed              MSHR and fill register freed, the
                                            row takes a free writeback entry
                                            in the same cycle and its data
                                            the cycle after
no request joined, row unchanged or         MSHR and fill register freed,
discarded                                   nothing written
a request joined while the training was     the fill operation runs again with
in flight                                   the trained row and installs it
                                            without deferral (one write),
                                            dirty if the training changed it,
                                            and the waiters replay as in 4.4
=========================================== ===================================

Because the MSHR is freed in the cycle the entry is taken, a later request
of the row finds it either in the MSHR or in the buffer. The written-around
row then follows section 6 like an evicted row, so a miss on it is served
from the buffer and a dropped partition discards and counts it once.

From the fill operation until the entry is taken, S1 sees the writeback
buffer as full. No other fill can reach S1 in that time, and a walker step
that finds no entry leaves S1 and is issued again (section 7), so the entry
the result needs stays free. A training dropped at the pop or discarded in
S1 under a fence ends the write-around as an unchanged result does.

5. Ordering rules
=================

The rules below give every read all earlier trainings of its row.

* Requests to one row are admitted in event order, whatever their class
  (4.6), and resolved in S1 in that order. While an MSHR holds the row,
  every request joins its list, so none overtakes a waiter. The MSHR of a
  deferred fill is held until its installing training has left S1.
* A training that hits is sent to ``wry_rowupd`` without a wait, unless a
  settled training of its slot is in flight (4.2). The engine forwards
  between its own updates and from results on its output in this cycle and
  the last one. ``upd_row_o`` carries every earlier result, because S2 and
  the update queue take each written result of their slot as it arrives. A
  waiting ``upd_row_o`` can therefore change before the handshake. Written
  results are the changed ones and every installing one, so a training that
  read a way before its install still reaches the engine with the installed
  row.
* A predict, an eviction or a walker read of a slot with an update in flight
  waits in S1 until its result has been written.
* A request is settled at the tag compare only when no MSHR holds its row
  and no update of its slot is in flight. Until the last training of the row
  has been written, the key tag and live flag in the tag array can be older
  than that training, so a predict waits and a member training reads the
  row.
* The victim is never a way with an update in flight. A way filled by a fill
  cannot be chosen again before its waiters are replayed, because fills are
  handled one at a time.
* A changed row from ``wry_rowupd`` is written in the cycle it leaves the
  write stage (4.6) and sets the dirty bit. It has the data array that
  cycle, and an S1 access waits.
* A written-around row is held by its MSHR until it is in the writeback
  buffer or installed, so requests of the row wait in the MSHR's list as for
  any fill (4.7).

6. Writeback buffer
===================

An entry goes from pending to issued when it is copied to the write register,
and is freed by its write response. A response that ``wry_mdmem`` marks as
dropped (the write was withdrawn before AW) returns the entry to pending, where
the drop of section 7 discards it. An eviction of a row that is still
pending replaces its data. An eviction of a row whose write is issued waits.
Two writes of one row are therefore never outstanding, and no fill is
requested for a row in the buffer.

An entry that serves a miss is pinned until the fill register copies it. A
write response for a pinned entry leaves it in a done state until then. A
fill from the buffer is taken ahead of one from DRAM, because a DRAM fill that
waits for a buffer entry would otherwise wait for the pinned ones forever.

7. Partition walk and drop
==========================

``walk_valid_i`` starts the walker. It waits until nothing of the partition
is in S1 as a fill, in S2, in the update queue, in flight in ``wry_rowupd`` or
in the fill register, then issues one step per set. A flush step reads one
dirty way of the partition per cycle into the writeback buffer, then clears
the valid bits of the partition's ways. An invalidate step only clears them.
``walk_done_o`` pulses once the last step has left S1 and the partition has
no work left in the unit.

Only one step is in the pipeline at a time, and a new step is issued no
earlier than the cycle after the previous one left S1. That cycle is open to
the hold register and to new requests, so a walk takes about two cycles per
set plus one per dirty row.

A flush step that finds no writeback entry for its next dirty row leaves S1
with the set unfinished and is issued again once an entry is free. The entries
are freed by write responses, which can take hundreds of cycles, and a step
that waited in S1 would hold back every request, fill and replay for that
long.

While ``part_drop_i`` of a partition is high, no row of it is handed to
``wry_mdmem``. The rules below apply from the first cycle it is high.

===================================== =========================================
Item of the dropped partition         Action
===================================== =========================================
dirty victim of a fill                read into the buffer like any other,
                                      then discarded as a pending entry
dirty row met by a walker step        read into the buffer (an invalidate
                                      walks as a flush), then discarded
write in the write register, not yet  withdrawn (``wb_req_valid_o`` falls),
handshaken                            entry freed, counted
pending entry with its data captured  freed without a write, one per cycle,
                                      counted
pending entry awaiting its data       freed in a later cycle, counted
handed to ``wry_mdmem``, AW not yet   withdrawn by ``wry_mdmem``, returned to
raised                                pending, then discarded and counted
write raised on AW                    completes
===================================== =========================================

A freed entry that is pinned by a miss keeps its data in the done state until
the fill register has copied it, so a miss served from it never reads a reused
entry. Such a fill belongs to a fenced partition and is discarded. Each count
is one pulse of ``pmu_o.wb_discard``. Clean rows cleared by the walker are not
counted.

Every dirty row of a dropped partition therefore passes the buffer, which
counts it. A row refilled from a buffer entry can also be cached dirty while
the entry waits, and is then discarded twice, once from the entry and once
as an eviction of the cached copy. The buffer keeps the row of each
discarded refilled entry until the drop of its partition ends, and an
eviction of a kept row is discarded without a count. The rows are kept in
one slot per partition and entry (32 slots of 18 bits). No entry is refilled
for a partition while it is dropped, because its requests are fenced, so a
slot is written at most once per drop (``a_wb_gone_once``). The drops of two
partitions can overlap, and one entry can then be refilled and discarded for
each of them, which is why the slots are kept per partition.

``part_busy_o`` covers the hold register, S1, S2, the response and update
queues, updates in flight, the replay register, MSHRs, waiters, the fill
register and writeback entries.

8. Assertions
=============

The concurrent assertions are listed below.

=============================== ===============================================
Assertion                       Property
=============================== ===============================================
``a_mshr_one_per_row``          no two valid MSHRs for one row
``a_wb_one_per_row``            no two buffered writes of one row
``a_fill_not_behind_write``     no DRAM fill for a row in the writeback buffer
``a_wb_req_not_dropped``        no write of a dropped partition is presented
``a_*_stable``                  ``pred``, ``upd``, ``fill_req``, ``wb_req``
                                hold while not ready (``upd_row_o`` excepted
                                as in section 5, ``wb_req`` when withdrawn)
``a_*_no_overflow``             response, update and in-flight queues, waiter
                                slots, discard backlog
``a_ifq_in_order``              results return in update order
``a_array_one_access``          one data-array access per cycle
``a_tag_read_clear``            no tag read is taken while its set is written
``a_replay_not_settled``        no replay meets a settled training of its slot
``a_install_written``           an installing result is always written
``a_install_only_train``        only a training reads a way whose install is
                                in flight
``a_settle_no_training``        no request is settled while an MSHR holds its
                                row or an update of its slot is in flight
``a_install_before_release``    the MSHR of a deferred fill is not freed before
                                its installing training has been replayed
``a_install_listed``            that training is in the waiter list until then
``a_free_count``,               the free counters equal the free MSHRs and
``a_wait_free_count``           waiter slots
``a_hold_progress``             the hold register empties within 8,192 cycles
``a_mdpf_single_drop``          no admission drop in a cycle with an S1 drop
``a_walk_step_*``               one walker step in the pipeline at a time
``a_wb_gone_once``              a kept row of a discarded refilled entry is
                                not overwritten during the drop of its
                                partition
``a_one_admission``             no data and translation request taken in one
                                cycle
``a_xreq_data_first``           no translation request taken while
                                ``req_valid_i`` is high and ``req_wait_i``
                                and ``xreq_first_i`` are low
``a_xreq_first_valid``          ``xreq_first_i`` only with a translation head
``a_xreq_first_taken``          an aged translation head is taken in every
                                cycle with ``admit_free`` high and its row
                                free
``a_data_not_past_xlat``        no data request taken while ``req_wait_i``
                                is high
``a_data_past_busy_xrow``       the data head is never held for an aged
                                translation head whose row is busy
``a_data_held_for_xreq``        a data head held with admission room gives
                                its cycle to a translation request that is
                                taken
``a_xreq_row_free``             no translation request taken while a training
                                of its row is in the unit
``a_rp_take_go``                the replay take equals a replay in S0 that
                                goes ahead
``a_xlat_done_sum``             ``xlat_done_o`` equals the plain sum of its
                                six terms
``a_result_not_lost``           a held result leaves when the next arrives
``a_yield_bound``,              only a translation result yields, and never
``a_yield_xlat_only``           more than ``XWRITE_YIELD`` cycles
``a_xlat_done_bound``           ``xlat_done_o`` never exceeds the translation
                                requests taken and not yet completed
``a_around_clean``,             a write-around takes a clean or invalid way
``a_around_no_install``         and writes no tag
``a_around_dram_only``          no fill from the writeback buffer is written
                                around
``a_around_at_entry``           a write-around happens only in the first S1
                                cycle of its fill and leaves S1 in that cycle
``a_around_one_pop``            only the training is popped before the result
``a_around_result_once``        one result or discard per write-around
``a_around_closes``             the result frees the MSHR unless a request
                                joined
``a_around_wb_free``,           a written-around row takes a free entry in a
``a_around_cap_alone``          cycle with no eviction, and its capture meets
                                no other
``a_around_data_only``,         a written-around result is a data result and
``a_around_not_install``        never an installing one
``a_closed_no_join``            no waiter joins a closed list after its first
                                closed cycle
``a_closed_key``,               the closed row is that of the fill register,
``a_closed_row_held``           and a request of it waits in the hold register
=============================== ===============================================

The first three are also written, under ``FORMAL``, as clocked assertions of
one expression each. The harness holds the free-counter properties in the
same form. The MSHR counter is proved by induction in the ``mshr`` task.
The waiter counter is checked in simulation only, because its induction
would need an invariant over the waiter lists, and both counter properties
are left out of the bounded ``fill`` task, where they kept its last step
from finishing.

9. Verification
===============

The two ordering rules of the fill path (one install write per fill, and no
answer while a training of the row taken earlier is held) are stated as
``a_fill_one_install`` and ``a_fill_held_training`` in the formal harness
and, in the same form, in the assertions bound into the unit testbench
(Metadata Cache Formal Proofs, sections 4.5 and 5).

``make unit-mdc`` runs a Verilator testbench with a flat reference store that
applies trainings in request order. A stand-in update engine sets a counter
and the ``seq`` in the row, discards a member-key training of a row it does
not own, and forwards as ``wry_rowupd`` does. The memory model answers after
40 to 400 cycles with random backpressure and flags any write of a dropped
partition presented to it. Every predict response is compared with the
decayed reference row, every training's input row with the reference row
before it, and every row written to memory with a version of that row no
older than the last one written. The row of a tag miss and the empty entries
of a row are not compared, because ``wry_combine`` does not read them. A
settled training must carry a row that the member-key rule discards. Each
random run ends with a flush walk of every partition, after which memory must
equal the reference. A run with no progress for 20,000 cycles fails. Seeds
are fixed.

Translation requests are driven on their own port, at most 4 in flight. In
every case the testbench fails a translation request taken while
``req_valid_i`` is high and ``req_wait_i`` low, a data request taken while
``req_wait_i`` is high, a translation request taken while a training of its
row is between its update command and its result, and a count on
``xlat_done_o`` beyond the translation requests taken. At the end of a case
the two counts must be equal. A monitor on the data-array port fails a read
while a changed data result waits for its write, except in the cycle in
which the result arrives behind a held one (section 10), and a third read in
a row while a changed translation result waits. In the two order cases every
request carries an event number, the testbench drives ``req_wait_i`` from
its own queues of both classes, and a request taken after a younger request
of its row fails. In the sampled-mode cases, where a data result can be
written around, the port monitor watches translation results only. The
other cases drive ``ls_allow_i`` low.

The cases run are listed below, and all of them pass in ``make unit-mdc``.
The two order cases also ran against a copy of the RTL from before the row
order, with ``req_wait_i`` left open, and failed with 483 and 2,780 errors.

=================================== ==========================================
Case                                Checks
=================================== ==========================================
random, three sets                  conflicts, evictions, 6,000 requests, one
                                    in ten with a foreign key tag
random, heavy backpressure          stalls on every port
random, one set, fast memory        victim pressure, writeback buffer reuse
replay queue full, 400-cycle fills  no hang
predict after its training          forwarding, a key that is its own
                                    successor
training during an outstanding fill one fill, replays in order
training behind a fill              a changed, an unchanged and a discarded
                                    training that miss each make exactly one
                                    data-array access, and a predict after
                                    each reads the trained row
repeated training behind a fill     ten requests on one 400-cycle fill make
                                    the accesses of the table in 4.5
new key tag behind a fill           a training takes a new key tag while the
                                    fill is outstanding, a second predict
                                    joins behind it, and 160 further requests
                                    with either tag arrive while the install
                                    is in the engine (update latency 12)
miss on a buffered row              no DRAM read, later flush correct
clean victim, buffer full           with writes held back and every entry
                                    taken, 48 predicts still fill clean
                                    ways, no write presented
metadata prefetch drop              dropped with 13 MSHRs in use
metadata prefetch behind a wait     three prefetches dropped within 12 cycles
                                    while a predict waits for an MSHR
fenced partition                    discards, invalidate walk completes
hit latency                         3 cycles after the handshake, one per
                                    cycle
fill error                          waiters dropped and counted
flush under traffic                 flush of 256 dirty rows with 300 to 400
                                    cycle writes while the other partition
                                    hits, no request held over 1,000 cycles
invalidate with dirty rows          partition 1 fills evict dirty rows of
                                    partition 0 while it is dropped, no write
                                    of partition 0 presented, at least 32
                                    rows counted as discarded
false member                        foreign-key predict and member training,
                                    and both on an empty own row, make no
                                    data-array access and count as hits; a
                                    training behind a settled one sees the
                                    stored row
fence before the install            a deferred fill is fenced while its
                                    installing training waits to replay, and
                                    its way is invalid again with no
                                    data-array access, write or discard made
                                    for it. Every request taken before the
                                    fence is answered or counted once, and
                                    the next predict of the row reads memory
overlapping drops                   a refilled and trained row of partition 0
                                    and one of partition 1 pass one buffer
                                    entry under two overlapping drops, and
                                    ``WB_DISCARD`` counts each once
translation admission               24 data predicts back to back hold four
                                    translation predicts, which are taken in
                                    the first free cycles, and interleaved
                                    traffic leaves no free cycle unused
translation row wait                a translation predict waits while a data
                                    and then a translation training of its
                                    row is in the engine, is taken within 4
                                    cycles of the result and hits in 3
translation write yield             beside back-to-back data reads a
                                    translation write is made 2 cycles after
                                    its result, a data write at once, and a
                                    translation write with no data lookup at
                                    once
translation completions             one count per predict (miss and hit), per
                                    training written, kept or discarded, per
                                    fenced training, and per metadata
                                    prefetch that hits, installs or is
                                    dropped, each in its cycle
translation read error              a predict and a training waiting on a
                                    failed read and a metadata prefetch of
                                    another failed read are dropped and
                                    counted, and both rows are read again
random, both classes                4,000 data and 1,500 translation requests
                                    on shared rows, with the reference store
                                    and the final flush compare
order on one row                    20 rounds of 3 translation requests and
                                    24 data requests of one row, all queued
                                    at once, with 40 to 400 cycle memory;
                                    each data head waits and the translation
                                    requests are taken in its place
random order, both classes          4,000 requests in one event order, 30 %
                                    translation, on 12 rows of 2 partitions
sampled training written around     a changed, an unchanged and a discarded
                                    training that miss make no data-array
                                    access, only the changed row is written,
                                    and a predict behind it is served from
                                    the buffer while the others read memory
sampled training joined             a predict joined before the fill installs
                                    the row, and a predict or a training that
                                    joins while the training is in the engine
                                    (join time swept, update latency 40) gets
                                    the trained row installed dirty with no
                                    row write
random, sampled mode                the first two random cases with
                                    ``ls_allow_i`` high
hot row beside a fill               a fill of another row returns while a
                                    stream of predicts, or of predicts and
                                    trainings, of the fill register's row
                                    goes on, and is loaded within the bound
                                    of 4.4 (``a_fill_release_bound``)
write-around decided at entry       a sampled training miss whose fill enters
                                    S1 with every writeback entry taken while
                                    a result holds the array port, with an
                                    entry freed in the next cycle, is
                                    installed
aged head, busy row                 data requests of other rows are admitted
                                    while an aged translation head waits for a
                                    training fill of its row
aged head, row freed                the aged head is taken ahead of the data
                                    head in the first cycle its row is free
aged head, same row                 a younger data request of the aged head's
                                    row stays behind it
=================================== ==========================================

``make formal`` proves the MSHR-uniqueness properties of
``formal/mdc_order.sby`` and its writeback-ordering properties with
``ls_allow_i`` low, checks the writeback ordering with the sampled-mode
write-around only to depth 20, and bounds the two fill-order rules of
``formal/mdc_small.sby`` (Metadata Cache Formal Proofs, section 6.4). The data array is cut, so its read data is free.
The key-tag array is meant to be cut in the same way, but the cut is not
made (Metadata Cache Formal Proofs, section 7), so the proofs read key tags
from the array as written, starting from free contents. The outputs go to
``build/formal``, or to the folder named by ``FORMAL_OUT`` relative to the
repository.

10. Limitations
===============

* A changed row written by ``wry_rowupd`` stalls any S1 data access in that
  cycle, not only one to the same bank, and holds back an S0 tag read of its
  set for that cycle.
* Fills are handled one at a time, and ``fill_rsp_ready_o`` is low while a
  fill's waiters are replayed.
* A request of a row whose waiter list is closed stops admission in the hold
  register until the list has drained, up to ``REPLAY_DEPTH`` + 2 counted
  cycles (4.4), so requests of other rows wait behind it.
* Fills from the writeback buffer are loaded ahead of DRAM fills, so a
  stream of misses on rows held in the buffer can hold a DRAM fill back, and
  no limit on that wait has been derived. A probe on a copy of the unit
  testbench, which is not a make target, trained 10 to 16 rows of one set in
  turn with every ready input high, and a DRAM fill of another row returned
  during the stream. It waited up to 968 cycles (read and write latency 100,
  16 rows), against 38 for one fill ahead, and the wait ended in every run,
  also in runs of 48,000 trainings. Loading a waiting DRAM fill first is not
  safe as it stands. A DRAM fill that waits in S1 for a buffer entry holds S1, and an
  entry pinned by a buffer fill queued behind it would never be freed. A
  bound needs a DRAM fill loaded ahead of buffer fills only while enough
  entries stay unpinned for its victim, which is not done.
* A settled member training still passes through ``wry_rowupd``. Its
  ``UPD_DISCARDED`` result is the only source of its ``obs_upd`` record, of
  the engine's discard counter and of the result count that ``wry_thr``
  takes, and all three follow the engine's single in-order result stream.
  Settling it without a slot would need a second, ordered result source in
  those units. The cost is one engine input cycle and one of the eight
  in-flight entries, but no data-array access. With the engine ready, the
  result returns eight cycles after the training leaves S1. The eight
  in-flight entries sustain about eight trainings every nine cycles, settled
  or not, so a settled training delays trainings of other slots no more than
  a read one does. A further training of the same slot waits in S1 for the
  settled result, holding S1 up to eight cycles. These figures follow from
  the pipeline depths and were not measured.
* A training replayed behind another training of the same fill reads the
  data array although its row is replaced by forwarding, one read per such
  training (4.5).
* On the uncorrelated phase of ``perf_throttle`` (``make top-suite
  BUILD=full ONLY=perf_throttle``), write-around lowers the sampled-mode
  cost to 0.007 row accesses per event against 0.953 in full mode, a cut of
  131.8 times. At one event per two cycles (``make top-suite BUILD=full
  ONLY=perf_throttle_rated``) the figures are 0.001 and 0.131, a cut of
  141.6 times.
* Rows trained in sampled mode are not kept in the cache, so after a return
  to full mode their predicts miss where they used to hit. A changed row is
  also written to memory at once rather than at its eviction.
* A write-around holds the fill register until its training's result
  returns, about eight cycles beyond an installed fill, and
  ``fill_rsp_ready_o`` stays low meanwhile.
* Replays are not settled from the tags.
* A translation result can yield to a data lookup in S1 that then makes no
  read, because the yield is decided before the tag compare. Under
  back-to-back results a held translation result is written when the next
  result arrives, so it yields fewer than ``XWRITE_YIELD`` cycles, and the
  results behind it are written one cycle late.
* The row check that holds the translation head also counts trainings in
  the hold register, in S1 and in MSHR lists that held a training since
  their allocation, so a translation request can wait longer than the
  specification requires.
* No worst-case bound in cycles has been derived for the admission of a
  translation predict, or for a data predict that waits behind aged
  translation heads, so the 2^20-cycle window of the generation check is not
  shown to hold for them from the memory latency rule. The share of 4 limits
  the aged heads that can be in flight at one time.
* On the list walk of ``perf_listwalk`` (``make top-suite BUILD=full``),
  predicts and trainings miss in more than 99 % of cases, and the 16 MSHRs
  bound the rate of row reads. An MSHR is held mostly by its DRAM read, and
  the fill, its replays and the release add about 15 cycles. This was
  measured on an instrumented copy of the RTL running the same test, which
  is not a make target (section 11). No MSHR is free in most cycles, so
  nearly every metadata prefetch is dropped at admission. Of 47,404 sent in
  the measured window, 47,231 were dropped and 146 read DRAM, and the window
  coverage was 0.190.
* The bounded ``fill`` task of ``formal/mdc_order.sby`` (depth 16) took
  147 s in one ``make formal FORMAL_JOBS=2`` run on a loaded machine, within
  the 1,800 s limit of ``scripts/formal.sh``.
* The two fill-order rules are bounded only to depth 14 and only at the
  reduced sizes of ``formal/mdc_small.sby`` (Metadata Cache Formal Proofs,
  section 6.2). At full size they are checked in simulation only.

11. MSHR hold time
==================

The hold time of an MSHR, from allocation to release, was split into the
phases below on an instrumented copy of the RTL running ``perf_listwalk``
before the clean-victim choice of 4.4. The copy logged each phase of every
MSHR. The 137,039 MSHRs released in the measured window (the last 8 of 16
passes) give the cycle counts below.

====================================== ====== ===== ===== =====
Phase                                  Mean   p50   p90   p99
====================================== ====== ===== ===== =====
allocation to fill request taken       2.0    2     2     2
fill request to AR handshake           2.4    2     3     5
AR handshake to last read beat         226.8  227   372   404
last beat to fill register             8.9    6     14    35
fill register to fill operation in S0  1.0    1     1     1
fill operation in S1                   1.4    1     2     3
fill written to release                4.0    4     4     4
total                                  246.6  247   391   424
====================================== ====== ===== ===== =====

The DRAM read is 92 % of the hold time. The last-beat phase includes the
row assembly in ``wry_mdmem``, which reads the four beats from the beat
buffer after the last one arrives (6 cycles), and the wait for the single
fill register. The release follows the replay of the waiter, which is one
predict or training in almost every case (1.01 waiters per MSHR on
average). The longest holds (up to 572 cycles) include waits of up to 152
cycles in S1 for a writeback entry, 24,253 cycles of S1 in all. With the
clean-victim choice an instrumented copy measured 11 such cycles, a mean hold of
245.8 cycles, a p99 of 423 and a maximum of 473. At least 14 reads were
outstanding in 80 % of the window's cycles and all 16 in 22 %, because a
few MSHRs are always in the short phases after the read.

Two further copies lowered the metadata-prefetch threshold from four free
MSHRs to one, and gave metadata prefetches an MSHR ahead of PC-table
requests. The window coverage stayed between 0.188 and 0.191 in every case,
because no MSHR is free in about 80 % of cycles and a prefetch that takes
one leaves one fewer for the PC table's own misses. The admission rule of
4.3 is therefore unchanged.

The figures above predate the install path of 4.4 and were not measured
again. That path leaves the release rule as it was. The MSHR of a deferred
fill is released once its replays have left S1, and the install write
follows about eight cycles later, guarded by the update in flight. The fill
operation of a deferred fill makes no data-array access, so it no longer
competes with S1 for the array port.
