=======================================
Wryneck-PF Prediction Path Design Notes
=======================================

1. Design
=========

The prediction path is two units on the gated prediction clock. ``wry_combine``
merges each returning key row into the running stream of its PC entry, writes
the stream back in the active ordering after cutting it to 24 candidates, and
forms the pools of merge and trigger batches. ``wry_rank`` turns a pool into a
batch of at most k × l lines with a comparison-matrix sorter. Both take one
pool per cycle and neither can stall the other.

The stream array has one row per PC entry, 24 candidates of 58 bits
(``wry_stream_cand_t``), in a 64 x 1,392 ``wry_ram_1r1w``, which maps to 22
``fakeregfile_64x64`` macros. A candidate's position is stored as of the
stream's last write. The access count of that write (the base) and a live
flag are held by ``wry_pctab``, so the current position is the stored
position minus (*A* − base), and an access never writes the array.

Both classes share the path. The pool header carries the class and the
context identifier of the PC entry into the batch, where ``wry_pfq`` takes
them for a translation prefetch. ``wry_combine`` takes both in the merge or
trigger cycle from the entry state it already selects, the class from
``xlat`` and the context as ``ctx_hi`` above the set bits of the entry index.
A merge takes them only from an entry of the generation that issued the
predict, and a trigger only from the entry that raised it.

Every ordering compare is 14 bits wide (confidence, context and position).
Ties are broken by slot, so the line address never enters a compare. Lines
are told apart by a line id that travels with each candidate. Candidates of
one line carry the same id, and candidates of different lines carry
different ids. Stored ids are 5 bits and pool ids are 6 bits.

2. Merge pipeline
=================

The cycles below count edges after the key event's handshake, for a row that
hits with a correct early index.

===== ==================== ===============================================
Cycle Unit                 Step
===== ==================== ===============================================
4     ``wry_combine``      stream and key-list reads issued from the hint
5     ``wry_combine``      row arrives, stale and tag checks, shift, merge
6     ``wry_combine``      pool out, comparison matrix of the cut
6     ``wry_rank``         pool filter and duplicate merge
7     ``wry_combine``      win count, placement and id renumbering of the
                           cut
7     ``wry_rank``         comparison matrix
8     ``wry_combine``      stream write and base announcement
8     ``wry_rank``         win count and placement
9     ``wry_rank``         batch out, merge record out
===== ==================== ===============================================

The merge itself is one cycle. Stream candidates are shifted to the current
count and their expired entries dropped. Each row entry is compared with
every live candidate (264 line compares), and its target position with the
candidate's current position. A training never leaves two nonzero entries
with one line and position in a row, so a candidate meets at most one entry
and the added confidence is an OR of the matching entries. This is checked
by an assertion on every row response. The 11 unmatched entries become new
candidates in slots 24 to 34 of the pool, after the stream's slots 0 to 23.

The line compares of the merge also give the ids of the new candidates. A
row entry whose line is held by a live candidate takes that candidate's id.
Any other entry takes 24 plus the index of the first row entry with the same
line (55 compares inside the row). Stored ids are below 24, so a new line
never takes the id of a stored one.

The cut keeps the 24 first candidates of the active ordering. It reuses the
matrix and placement of ``wry_rank``, so the stream is stored in order and a
tie keeps the earlier slot. After placement each kept candidate takes as its
id the first slot that holds the same pool id (276 compares of 6 bits). Ids
stored in the array are therefore slot numbers below 24.

A row that merges takes every key-list slot that lists its key, and
``wry_pctab`` then presents those slots as not valid, so a later row of the
same key finds it unlisted and is stale. Stale rows and tag misses take
nothing. The slots are the eight key compares that already decide whether
the key is listed, registered as a mask. Two slots match only when two keys
of one line have indices that differ by a multiple of 256. The take leaves
on the ports below in the cycle after the merge.

==================== ===== ================================================
Port                 Bits  Meaning
==================== ===== ================================================
``key_take_valid_o`` 1     a row merged in the cycle before
``key_take_o.idx``   6     PC entry of that merge
``key_take_o.mask``  8     key-list slots taken by it
==================== ===== ================================================

``wry_pctab`` sets the taken flag at the edge after ``key_take_valid_o``
and masks the valid bits of the key read with flags held in flops. A row
merged in cycle *M* blocks every read of its entry judged in *M* + 1 and
*M* + 2 (the hazard of section 3), so the next row of that entry is judged
in *M* + 3 or later and sees the slot taken. An assertion checks that no row
of the entry is judged in *M* + 1.

The take names the slots as the merge read them. An access that writes a
new key into one of them in the merge cycle has replaced the key before the
flag is set, so ``wry_pctab`` must drop that slot from a take that follows
the write by one cycle. A write in the take cycle wins over the take.

3. Stream read port
===================

A consumer uses the stream in the cycle after its read. The read address of
each cycle is chosen in this order:

1. the held row, when one is waiting;
2. the head of the trigger queue, when the queue is urgent;
3. a row that is presented but not yet accepted;
4. the early index (``pred_next_idx_i``);
5. the head of the trigger queue.

A row that arrives without a read of its own entry is accepted into a hold
register and merged two cycles later. ``pred_ready_o`` is low while the hold
register is full, while the trigger queue is urgent, and when the row that was
read for would meet a hazard.

A read of entry *x* meets a hazard when a merge of *x* is in the pool or cut
stage, or when the array was written for *x* in the cycle of the read. The
consumer then re-reads. The write in progress is forwarded whole, together
with its base, when its entry still has the generation it was merged under.
Two merges of one PC are therefore at least three cycles apart.

A row that has waited ``ROW_TURN`` (8) cycles at the input is no longer held
back by an urgent queue. It is accepted in that cycle, into the hold register
unless its own read is back, and the held row's read then goes ahead of every
trigger. A 4-bit counter of the cycles the input row has waited, cleared on
its handshake, gives the turn.

Because the row is always accepted in its first turn cycle, a row first
offered in cycle *t* is taken by *t* + 8. No merge can start while a row waits
at the input, because merges come only from that row and from the hold
register, and the hold register cannot be refilled without it. A held row
entered the register in *t* − 1 at the latest and is merged within two
cycles, because with merges of one entry three cycles apart its read meets a
hazard at most once. The last merge is therefore made in *t* + 1 at the
latest, and its hazards fall in *t* + 2, *t* + 3 and *t* + 5. In *t* + 8 the
hold register is empty and no read meets a hazard, so the row is accepted.
Assertions check this turn and the bound of the datasheet, that a row is
taken within ``ROW_WAIT_MAX`` (16) cycles of its first offer, the cycle of
the offer counted as the first. Sampled mode withdraws the row and clears
the counter.

The hazard, ``pred_ready_o`` and the read address use no field of
``pc_state_i``, so none of the three outputs follows the 64-entry state bus.
The bus is selected by ``read_idx_q`` in the merge cycle, by ``trig_i.idx``
at a trigger push and by a copy of the write stage's index for the owner
check of a write. The first selection starts the merge path and is not
registered, because a copy taken at the read edge would lag the key list,
which ``wry_pctab`` forwards from the same edge.

The next read index is built twice from the same read selects. The priority
form drives the read address of the 22 stream macros and nothing else. An
AND-OR form drives the index registers and ``keys_rd_idx_o``, so the key
array of ``wry_pctab`` is not timed through a net that carries 132 macro
pins. In a cycle that starts no read the macro form takes the next row's
index and the register form keeps ``read_idx_q``. The two therefore differ
in function, and the equivalence merging of the mapper cannot join them.
Assertions check that both agree whenever a read starts. The macro read
enable is the OR of the four sources of a read (a held row, a row on offer,
the next row and a waiting trigger), which covers every read select in two
gate levels, and a read that no consumer takes is ignored.

A write whose entry was reallocated since its merge, or that meets sampled
mode, is dropped. The drop applies to the base announcement, the live flags
and the forward, but the stream macros are written on the write valid alone,
because the owner check is too deep for the write enables of 22 macros. The
stored stream then belongs to no live entry and is never read, since a new
owner's stream becomes live only through a write of its own. Reads that meet
any macro write in the array are retried as before. The same rule is
expected of ``wry_pctab``: a base announcement that meets an allocation of
the same entry in one cycle must lose, and ``stream_live`` must be cleared
before *A* − base can wrap.

4. Trigger batches
==================

Triggers are queued in a 16-entry FIFO. Rows go first, so the merge batch of
a key whose row is on chip is not held back by triggers. The queue becomes
urgent at 12 entries or when its oldest trigger has waited 32 cycles since
its push. Every entry keeps its own saturating wait count and a registered
flag that is set at 32, so ``pred_ready_o`` sees one flag through the read
pointer's mux. An urgent queue takes the read port and holds ``pred_ready_o`` low
except for a row on its turn, so triggers drain at one per cycle between
rows. With a trigger in every cycle the rows' reads let the queue fill. Its count at the start of the cycle
leaves from a flop (``trig_count_o``), and ``wry_pctab`` sheds a trigger
whose decision finds that count, plus one for a trigger decided in the cycle
before, at 16. The queue therefore never overflows, which an assertion
checks.

A trigger raised at count *T* pools at *T* when the stream's base is *T* or
earlier. When a merge of the entry was written after the trigger was raised,
the stream no longer holds positions for *T*, and the pool is taken at the
base instead, with every candidate at its stored position. ``hdr.acc`` is the
count the pooled positions are relative to in both cases, and it lies
between the trigger and the current count.

``wry_pctab`` clears the live flag of a stream once its entry is 8 accesses
past the base, when every candidate has expired. A trigger that waits can
see that happen although *T* is within the span, so each queued trigger
keeps a live flag of its own. The flag is set when the stream is live at the
push, and again by every stream write of the entry while the trigger waits,
including one in the push cycle. A write can land after the push for a
merge counted before *T*, and the flag then still lets the pool find the
candidates due after *T*.

Each trigger carries the generation of the access that raised it, taken by
``wry_pctab`` after any allocation by that access, and the queued trigger
keeps it. A trigger whose entry has another generation when it reaches the
head is dropped without a pool, because a later allocation emptied the
stream it was raised for. The trigger of an allocating access (possible when
``METHOD.BATCH`` is 1) therefore carries the new generation and is pooled.

Because rows go first, a trigger behind fifteen others can wait about
16 × 33 cycles while rows take the read port in every cycle. That is far
below the 2^20 allocations after which the generation repeats (section 9), so
a queued trigger never meets its own generation in a new owner.

5. Ordering rules seen by the model
===================================

Pools reach ``wry_rank`` in the order they are formed, and a pool sees every
merge whose pool left ``wry_combine`` before it. The merge record
(``obs_merge``) is delayed by ``RANK_DEPTH`` (3) cycles, so it leaves in the
cycle its merge batch leaves ``wry_rank``. The merge records seen before a
batch record are therefore exactly the merges that the batch pooled after. A
merge batch reports *A* of its merge in ``hdr.acc``, and the record's age is
*A* − 1 − the key's index at that moment.

Stale and tag-miss records take their age in the same way, with *A* the
count of the entry in the cycle the row is checked. When the entry was not
reallocated since the predict, that is the entry's own count, so a stale
record carries *A* − 1 − *i* as a merge would. After a reallocation *A*
belongs to the new owner and the age means nothing. These records pass
through the same delay as merge records, so they leave in order with the
batch records of their entry.

The class in a merge record comes with the row, which carries the class of
the key access that issued the predict. A stale record of an entry that has
since been given to a PC of the other class therefore keeps the class of its
own predict.

When ``sampled_i`` is high, every record, pool and stream write of that cycle
is suppressed, and the held row, the trigger queue, the record delay and both
pipelines are cleared. ``wry_rank`` clears its stages in the same cycles, so
a merge loses its record exactly when it loses its batch. ``idle_o`` is high
once nothing is held, queued or in flight, and the prediction clock can then
stop.

6. Batch selection
==================

``wry_rank`` has three stages. The first pools the candidates at positions 1
to k and merges the copies of a line. Copies are found by line id (595
compares of 6 bits). They sit at distinct positions, so the sum takes one
term per position (four at most). The copy at the nearest position stands
for the line and keeps its slot, which is the slot the ordering sees. The
second stage compares every pair of the 35 slots on the 14-bit key
{confidence, context, position} or {context, confidence, position}, with the
earlier slot ahead on a tie. The third counts each candidate's losses with a
balanced adder tree, places it in that slot, and keeps the first
min(k × l, pool size) slots.

The degree l is that of the pool's class, ``degree_i`` or ``xdegree_i``, as
it stands in the cycle the pool enters, which is three cycles before the
batch leaves. Both products k × l are formed from registered values, and the
class of the pool selects one of them, so the class adds a single mux ahead
of the stage 1 register. Registering the degrees instead would make a batch
take the degree of the cycle before its pool.

The data registers of the two units are listed below.

=================== ====== ===========================================
Stage               Bits   Contents
=================== ====== ===========================================
combine pool        2,136  header, 35 merged candidates, generation
combine hold        608    one row response
combine cut order   2,694  595 pair bits, 35 candidates, entry, base,
                           generation
combine write       1,426  24 stored candidates, entry, base,
                           generation
combine triggers    816    16 queued triggers, generations and live flags
combine row turn    12     cycles the input row has waited, slots of
                           the last merge's key
combine records     105    three merge records in delay
rank stage 1        2,122  header, ordering, pick count, 35 candidates
rank stage 2        2,016  header, count, 595 pair bits, 35 lines,
                           valid flags
rank stage 3        664    batch
=================== ====== ===========================================

Synthesis of each unit alone with ``make synth DESIGN=wry_rank`` and
``make synth DESIGN=wry_combine`` gives the figures below. The former
``wry_rank`` with 52-bit keys and line compares had 228,375 cells, and the
former ``wry_combine`` did not finish. These are synthesis figures before
placement.

================================== ============ ===============
Figure                             ``wry_rank`` ``wry_combine``
================================== ============ ===============
cells                              113,822      122,491
macros                             0            22
area                               13,692 um2   20,641 um2
worst setup slack, slow corner     720.7 ps     −213.5 ps
register to register, slow corner  1,135.4 ps   430.5 ps
input to register, slow corner     720.7 ps     138.9 ps
worst hold slack, slow corner      −9.5 ps      −18.9 ps
================================== ============ ===============

The worst ``wry_rank`` path starts at ``pool_i`` and ends in the stage 1
registers of the duplicate merge. The ``wry_combine`` run read a revision in
which the read hazard still used the forwarding check, and its three failing
paths run from ``pc_state_i`` through that check to ``keys_rd_idx_o``. The
hazard no longer uses ``pc_state_i`` (section 3), and ``wry_combine`` has not
been synthesized again since. Its worst input path runs from ``pc_state_i``
through the merge to the pool registers. Hold is not fixed before placement,
and no clock tree was built. Both runs predate the class and context fields
of the header, which add 17 bits to the pool and to each ranking stage.

7. Verification
===============

The unit testbenches take their expected values from models written from the
method description alone. Both models keep candidates in slot order and sort
with position and slot as the last keys, and neither reads a line id.

================== ========================================================
Test               Coverage
================== ========================================================
``unit-rank``      6,000 random pools of both classes with duplicates and
                   ties, both orderings, every k and l, back-to-back pools,
                   empty and full batches, sampled mode in flight, latency
                   and ``idle_o``, pairs tied up to the slot, lines with
                   three or more copies, and lines whose nearest copy
                   follows a farther one in slot order. Both degrees are
                   drawn afresh in every cycle, and each batch must take
                   the degree of its class from its pool cycle
``unit-combine``   hit at age 0 merged on arrival, late rows, a stale row
                   after 16 reallocations with the key list emptied, rows
                   with and without their tag that return after 16
                   reallocations to an owner listing a key of the same line
                   at the same index, a trigger queued across 16
                   reallocations, a key that left the list, tag miss, the cut at
                   24 with ties kept in slot order in both orderings,
                   back-to-back merges of one PC, triggers under merge
                   traffic, a trigger that pools after a later merge of its
                   PC, a trigger raised before the write of an earlier merge
                   and pooled after the stream died, triggers whose entry is
                   reallocated in the trigger cycle or while queued,
                   sampled-mode discard, wrong and missing early indexes,
                   line ids checked against lines in every pool, rows
                   taken ahead of 4 to 11 waiting triggers, a trigger in
                   every cycle while rows wait until the queue is full and
                   triggers are shed, two rows of one key back
                   to back and apart, a tag miss followed by another row
                   of its key, two keys of one line 256 accesses apart,
                   merge and trigger pools of both classes with the class
                   and context of their entry, and merge records of rows
                   whose entry has passed to the other class;
                   run with and without voting
================== ========================================================

The combine testbench models ``wry_pctab`` and the row source. It checks
every pool in slot order, every base announcement, every merge record in
the cycle ``RANK_DEPTH`` after its pool, the wait of every row against
``ROW_WAIT_MAX`` and every key take against the free slots that list the
key, and it requires each case above to be reached. Its model of the PC
table pushes a trigger only under the shed rule of section 4, and marks a
slot taken only when it still holds the key the merge read. A trigger pool must sit at the later of its own count and the
count of the last merge pooled before it. ``unit-rank`` was also run against
the former matrix with line-address ties, and ``unit-combine`` against copies
with the earlier trigger live flag, without the record delay, with
line-address ties and without id renumbering. Every copy failed. Against
the combiner before the row turn, the row wait check failed in the existing
trigger bursts and in the case with a trigger every cycle, where a row
waited 778 cycles.

The model of the PC table counts generations without a limit, and each row
keeps the generation of its predict, so the width of the design's
generation does not enter the expected values. Against the former 4-bit
generation, the row with its tag merged into the new owner's stream, the
row without it was recorded as a tag miss, and the queued trigger pooled
from the new owner's stream, while the earlier cases passed.

8. Issue stage
==============

8.1 Lanes and input buffer
--------------------------

``wry_pfq`` handles four lines per cycle in four lanes, which covers one
batch per cycle at the default batch size and degree. ``wry_pfq_lbuf``
holds 32 lines in a ring. Each cycle the lanes take the oldest buffered
lines and then the lines of the arriving batch, so a batch that meets an
empty buffer is checked in the cycle it leaves ``wry_rank``. All taken lines
are written to the ring, including those the lanes consume at once, and the
head then skips them. The ring accepts up to 36 − *B* lines of a batch, where
*B* is its fill, because the four lanes free their slots at the same edge.
The drain rate never depends on the queue, credits or probes, so the loss of
a batch follows from the batch cycles alone.

Each slot also holds the class and the context identifier of its batch. The
lanes therefore carry lines of both classes, and a cycle that takes buffered
lines and a new batch can mix them. Lines lost at the buffer are counted in
``drop_overflow`` or ``x_drop_overflow`` by the class of the batch.

8.2 Line check and enqueue
--------------------------

Every lane compares its line with the queue of its class and looks it up in
``wry_pfq_recent``, and each lane also compares with the earlier lanes of its
class that enqueue. A data lane compares with the 16 issue queue entries. A
translation lane compares page number, context identifier, partition and NS
with the waiting translation lines and the presented one. The lanes then
decide in order, each counting the lines of its class that the earlier lanes
enqueued, against 16 entries for data and 8 for translation. Enqueued lines are packed by their
running count and written at the tail, up to four per cycle. The first
packed line also feeds the probe request register and the prefetch request
register when the probe pointer or the head is at the tail, which keeps the
latency ledger of cycle 9 for the recent check, enqueue and probe request.

``wry_pfq_recent`` is 16 sets of 4 ways in flops, shared by both classes.
The set index is the XOR of the four low nibbles of the line or page, and
each set replaces its oldest way through a 2-bit pointer. An entry holds the
class and the context identifier besides the line, partition and NS. Data
entries and data lookups use a zero context, so one 58-bit compare serves
both classes. A lookup is a 16-way mux of four entries per lane and four
compares, so four lookups cost 16 compares instead of the 256 that a fully
associative filter would need.

The filter has one insert port per class. When a data issue and a
translation transfer fall in one set at the same edge, the data line is
written to the oldest way, the page to the way after it, and the pointer
advances by two.

8.3 Queue head and observation
------------------------------

The head, probe pointer, staleness, credits and metadata prefetch lookups
handle one line at a time. ``obs_pf_o`` carries one record per lane
for dropped lines and one for the head, registered one cycle after the
decision. The PMU fields ``candidate``, ``filt_recent``, ``drop_full`` and
``drop_stale`` are counts of up to five per cycle.

``wry_pfq_mdpf`` makes no metadata prefetch of a partition that is disabled
or fenced when its lookup is made, because the rows of such a partition may
be moved before it is enabled again, and a row read under the old mapping
would then be hit. An issued line of such a partition is not looked up, and
a lookup that reaches the head of the lookup queue while its partition is
off is dropped and counted in ``MDPF_DROP_WAIT``, like one that waited too
long.

After the lookup, a fence is left to the cache, which discards the prefetch
at admission and counts it in ``FENCED_DISCARD``. A disabled partition is
checked up to the port, because its invalidate can complete, and the fence
clear, while a prefetch still waits in the request queue. A filter answer of
a disabled partition is therefore discarded, and a queued prefetch at the
head is withdrawn in the cycle its partition is disabled, even when its
request was already raised. The cache samples the request only in the cycle
it takes it, so the withdrawal is safe.

A prefetch behind the head carries a flag that is set in any cycle its
partition is disabled, and it is discarded when it reaches the head, also
after the partition is enabled again. Its row index was fixed at the filter
answer, and a partition can be resized only while it is disabled, so the
flag keeps a row index of an old ``SIZE`` from the port. None of these
discards is counted, and a translation prefetch discarded in a cycle in
which the share is full is not counted as a share drop either.

The request queue waits for the cache without a time limit, and no
partition command waits for it. Clearing ``MDPF_EN`` stops only new
lookups, and the unit does not see sampled mode, so the lookup of a data
line issued in the first cycle of sampled mode is made and its prefetch can
be sent in sampled mode.

Requests of the PC table need no such check. The walk of an invalidate starts
only after the event path holds no work of the partition, and a disabled
partition takes no new events, so no request of a partition whose
invalidate has completed reaches the cache.

8.4 Translation queue
---------------------

``wry_pfq_xlat`` holds the waiting translation lines in an 8-entry ring on
the gated clock and the presented line in the port register on ``clk_i``.
The line check counts the ring plus the port register against 8, so the two
together never hold more than 8 lines. The registers are listed below.

=================== ====== ================================================
Register            Clock  Contents
=================== ====== ================================================
ring entries        gated  page, context, partition, NS, ``seq``
ring state          gated  valid, 8-bit age and flush mark per entry,
                           head, tail and count
port register       free   valid, payload of ``mmu_pf_o`` and ``seq``
=================== ====== ================================================

The ring head is the next line. It is examined once per cycle and takes the
first of flushed, stale, presented and stays. A flushed or stale line is held
back in a cycle with a transfer, so one line at most leaves per cycle. Ages
and flush marks follow the data queue, and a fence in the enqueue cycle
marks the line. There is no bypass into the port register, so a line
enqueued in cycle *t* is examined in *t* + 1 and presented from *t* + 2,
one cycle after a data line without the probe would be offered.

``mmu_pf_valid_o`` comes straight from the port register and is never
withdrawn by the mode or a fence. The register has an asynchronous reset, so
a presented line disappears as ``rst_ni`` falls. ``idle_o`` waits for the
ring to empty but not for the port register, so the issue clock can stop
while the MMU holds a line. The handshake, record 5 and the counters then
still run on ``clk_i``. A transfer in full mode always finds the issue clock
running, because the throttle enables it in every cycle of full mode, and
only such a transfer writes the recent filter.

A transfer in full mode also pushes a lookup into ``wry_pfq_mdpf`` behind
the data lookup of the same cycle. The translation lookup is dropped when
the four entries are taken after the pop and the data push of the cycle,
and ``mdpf_drop`` counts up to two drops per cycle. Lookups and prefetches
carry the class, which selects the class bit of the filter input, row hash
and key tag and sets ``md_req.xlat``.

``xlat_room_i`` arrives late from ``wry_pctab``, so it gates only
``mdpf_valid_o``. The prefetch queue still pops on ``mdpf_ready_i``, and a
translation prefetch at its head in a cycle without room is dropped and
counted in ``x_share_drop``. The drop is taken only in a cycle in which the
cache would take the request, so a prefetch that waits for the cache is not
lost while the share is full.

The translation PMU fields are listed below with the counters they feed.
Lines lost at the input buffer count as offered and as dropped at a full
queue, as for data.

===================== =====================================================
Field                 Counter
===================== =====================================================
``x_candidate``       72, together with ``x_drop_overflow``
``x_recent``          73
``x_drop_full``       74, together with ``x_drop_overflow``
``x_drop_stale``      75, lanes flushed and lines dropped from the queue
``x_issued``          76, every transfer in either mode
``x_share_drop``      79, together with the sheds of ``wry_pctab``
===================== =====================================================

8.5 Verification
----------------

``unit-pfq`` checks every record, probe request, prefetch and counter
against a cycle model written from the issue rules, including the input
buffer loss in the batch cycle. The model keeps the translation queue with
its presented line, and it requires ``mmu_pf_valid_o`` and ``mmu_pf_o`` to
equal the presented line in every cycle. It also fails any metadata
prefetch whose row lies outside the ``SIZE`` of its partition in the cycle
it is sent. Its directed cases are listed below, with
the losses measured by ``make unit-pfq``.

==================== ========================================================
Case                 Result
==================== ========================================================
burst 4              32 back-to-back batches of 4 lines, none lost
sustained 4          2,000 back-to-back batches of 4 lines, none lost
overload 16          100 back-to-back batches of 16 lines (k 4, l 4),
                     1,168 of 1,600 lines lost
overload 16/2        100 batches of 16 lines one cycle apart, 772 of 1,600
                     lines lost
recent sets          all 64 ways hit, another partition misses, a fifth
                     line replaces only the oldest way of its set
xlat issue           a page enqueued in cycle *t* is presented from *t* + 2,
                     and a line held for 20 cycles keeps its payload
xlat recent          a line and a page of equal value, and one page under
                     two contexts, never match, while a page matches the
                     filter and the presented line of its own context
xlat full            12 pages against a held port, 8 kept and 4 dropped as
                     queue full
xlat same set        a data line and a page enter one full set at one edge,
                     only the two oldest ways are replaced, and the next
                     insertion replaces the data line and keeps the page
xlat sampled         the lines behind a held page are flushed, the issue
                     clock stops, and the page is taken in sampled mode
                     without entering the filter
xlat stale           3 lines go stale behind a held page, 3 more are
                     flushed by a fence, and the held page is issued
xlat reset           a presented page is withdrawn as reset falls, and a
                     page offered in the first cycle after reset is
                     presented two cycles later with ready held high
credit same          writes of ``STALE_LIMIT`` and ``MDPF_WAIT`` with 4 of
                     4 credits outstanding neither offer the waiting fifth
                     line nor withdraw it once it is held
credit lower         ``CREDITS`` lowered to the count withdraws a held line
                     with ``pf_ready_i`` high, without a record, and the
                     line comes back after two returned credits under
                     ``CREDITS`` 2
credit stale         a withdrawn line is dropped as stale under
                     ``STALE_LIMIT`` 30, and a later line is issued
credit raise         ``CREDITS`` 2 to 5 with 2 outstanding issues three lines
                     from the second cycle of the new value, then one per
                     returned credit
credit idle          12 pulses with nothing outstanding return nothing, and
                     under ``CREDITS`` 1 with a pulse in every cycle the
                     lines go every other cycle
credit cycle         ``CREDITS`` lowered in a cycle with ``pf_ready_i`` high
                     and a pulse, and raised in a cycle with a transfer and
                     a pulse
credit full          31 outstanding under ``CREDITS`` 31, then ``CREDITS``
                     1, and only the 31st returned credit lets the last
                     line go
credit probe         a line held while the probe is switched on and then
                     withdrawn by ``CREDITS`` 1 is probed before it can be
                     offered again, and dropped on the hit
credit pulse         as credit probe, with the credit returned in the first
                     cycle of ``CREDITS`` 1
withdrawn unprobed   two lines queued with the probe off under ``CREDITS``
                     2, the first issued and the second held while the probe
                     is switched on, then withdrawn by ``CREDITS`` 1, probed
                     after a returned credit and dropped on the hit
mdpf resize          a partition 1 prefetch of row 739 at ``SIZE`` 10 waits
                     behind a held partition 0 prefetch while partition 1 is
                     disabled for 300 cycles and enabled at ``SIZE`` 4, and
                     only the partition 0 prefetch is sent
withdrawn stale      a held line withdrawn by ``CREDITS`` 1 in its last
                     cycle before it is stale under ``STALE_LIMIT`` 20 has
                     no record for the withdrawal cycle and is dropped as
                     stale in the next cycle
withdrawn fence      as withdrawn stale, with a fence of the line's
                     partition in the withdrawal cycle, and the line is
                     dropped as flushed in the next cycle
probe clear          ``PROBE_EN`` cleared with a request up and an answer
                     pending 30 cycles, then set again before the answer,
                     and the request is held 6 cycles to its handshake, the
                     pending hit drops its line, no line is probed twice,
                     2 issued and 1 probe hit
bare withdrawn       a second ``wry_pfq`` built with ``PROBE_EN`` 0 under
                     ``CTRL.PROBE_EN`` 1 and ``STALE_LIMIT`` 0 offers a
                     withdrawn line again in the cycle after a returned
                     credit, with no probe request
mdpf clear           ``MDPF_EN`` cleared with 2 lookups queued, both are
                     queried and sent, and a line issued after the clear
                     gets no lookup
mdpf fence off       a prefetch whose partition is fenced and disabled
                     together is discarded without a count, and one whose
                     partition is only fenced is sent under the fence
mdpf sampled         a held member line issued in the first cycle of sampled
                     mode gets its lookup, and its prefetch is sent in
                     sampled mode
share off            a translation prefetch with the share full and its
                     partition disabled in the cycle the cache would take it
                     is discarded with no share drop
==================== ========================================================

In the credit cases the model gives the exact cycle of every request from
the prefetches outstanding and the ``CREDITS`` values of the present and the
previous cycle.

Random phases cover credits withheld, ``CREDITS`` lowered and raised under
held requests, slow and hitting probes, staleness, repeated lines, a full
queue, buffer overflow, sampled periods, fences, metadata prefetch lookups
against a busy filter, partitions disabled or fenced while their prefetches
wait, and the probe switched off. The phase of disabled partitions fails
unless at least five queued prefetches were withdrawn and two filter answers
discarded, and the phase of ``CREDITS`` writes fails unless at least three
held requests were withdrawn. A quarter of the random batches (half in the
lookup phase) are translation batches over three contexts, with
``mmu_pf_ready_i`` and ``xlat_room_i`` driven at random. The run fails
unless every translation outcome, a buffer loss, a share drop, a translation
lookup, a transfer in sampled mode and a double insertion into one set were
reached.

Synthesis of ``wry_pfq`` alone with the flow of ``make synth DESIGN=wry_pfq``
gives 81,767 cells and 9,562 um2, against 47,623 cells and 6,196 um2 for the
one-lane stage. The worst setup slack at the slow corner is 1,380.5 ps
between registers and 370.5 ps over all paths, where the worst path starts at
an input port. This is a synthesis figure before placement, and the unit has
not been laid out. The figures predate the translation queue, and the stage
has not been synthesized since.

9. Generation and memory latency
================================

Each PC entry keeps a 20-bit generation (``GEN_W``) that moves on with every
allocation of the entry. Predicts and triggers carry the generation of their
access, and ``wry_combine`` compares it with the entry's generation when it
takes the row or trigger. The generation is only incremented, in stage B of
``wry_pctab``, and compared for equality. At most one entry is allocated per
cycle, and the PC table never waits for the metadata cache, so allocations
go on while a row is away. The compare therefore recognizes every
reallocation for a row that is judged within 2^20 (1,048,576) cycles of
its push, and for a trigger, which waits for about 528 cycles at most
(section 4). A row whose predict was issued before a sampled period is
dropped by its stamp whatever its generation, so only a wait inside one
period of full mode counts.

No bound on that wait has been shown, for a data predict or for a
translation predict. A predict that misses gets its row through the single
fill register of ``wry_mdc``. The fill register is released within a
bounded number of cycles after its fill is installed (9.2), but fills from
the writeback buffer are loaded ahead of DRAM fills, and no limit on the
number of them that go ahead of one DRAM fill has been shown (9.3). Such a
DRAM fill waits in ``wry_mdmem``, although its read has ended within the
memory latency rule (Wryneck-PF Interface and Method Datasheet, section
1.1).

9.1 Waits of a predict
----------------------

The places where a predict or its row can wait are listed below, with what
ends each wait. *N* is the 4,096-cycle limit of the memory latency rule.

====================================== ========================================
Wait                                   Ends when
====================================== ========================================
translation request queue              at most 3 older translation requests
                                       (share of ``XSHARE``, 4) are admitted
translation head not yet aged          32 cycles (``XLAT_AGE``), data
                                       requests going first
aged translation head, older data      at most 8 data requests (``REQ_DEPTH``)
request of its row queued              are admitted
translation head, training of its row  that training's miss register is
in the unit                            released and its result written
data request queue                     at most 7 older data requests and 4
                                       translation requests are admitted
admission                              an MSHR (``NUM_MSHR``, 16) and a waiter
                                       slot (``REPLAY_DEPTH``, 32) are free,
                                       which needs fills and replays
hold register                          S0 is free of replays, fills and walker
                                       steps (a walk takes at most every other
                                       cycle)
S1                                     room in the row output, an update slot,
                                       the data-array port (``XWRITE_YIELD``,
                                       2) and earlier updates of the slot
AR and the read                        *N* from the first ARVALID cycle, with
                                       at most 15 reads ahead in round-robin
                                       order
write of the same row ahead of the     *N* from the first AWVALID cycle
read
completed rows in ``wry_mdmem``        the fill register loads the rows ahead
                                       in completion order, after every
                                       pending fill from the writeback
                                       buffer, with no shown limit (9.3)
fill register                          each fill ahead holds it at most
                                       ``REPLAY_DEPTH`` + 6 (38) unstalled
                                       cycles, and a dirty victim can add a
                                       writeback-entry wait (9.2)
combiner input                         ``ROW_WAIT_MAX`` (16) cycles
====================================== ========================================

``pf_ready_i``, ``mmu_pf_ready_i`` and the probe port have no path back to
the rows, because ``wry_rank`` and ``wry_pfq`` take every batch and drop
lines at their inputs. In sampled mode ``wry_top`` takes every row at the
combiner port. A predict that a fence, a command or a bus error discards
returns no row and is never judged. The AXI waits are set by the memory and
bounded by the datasheet. The number of fills from the writeback buffer
that go ahead of a DRAM fill is set by the events that the L2 sends, and no
limit on it has been shown.

Once admitted, a translation predict waits as a data predict does, so 9.2
and 9.3 apply to both classes.

9.2 Fill register hold
----------------------

The waiter list of a fill is closed once the fill is written into the array
or discarded (Metadata Cache (wry_mdc) Design Notes, section 4.4). A request
of the row that is in S1 in the first closed cycle still joins, and later
requests of the row wait in the hold register until the release. The list
therefore only shrinks, and the fill register is released at most
``REPLAY_DEPTH`` + 2 (34) cycles after closing, counting the cycles in which
S1 is empty or advances and S0 is not stalled by a result write. A fill at
the head of ``fill_rsp_i`` waits at most ``REPLAY_DEPTH`` + 6 (38) such
cycles for the fill ahead of it, while no fill from the writeback buffer is
pending. The cycles not counted wait for the row output, the row update or
a writeback entry, and no request of the row adds to them.

The case below is ``hot_row_fill_wait`` of ``make unit-mdc``, which drives
the testbench wrapper of ``wry_mdc`` with every ready input high and a read
latency of 100 cycles.

1. A predict of row *R* misses and its read returns first, so the fill
   register takes *R*.
2. A predict of row *X* misses, and its read returns while *R* is in the
   fill register.
3. Requests of *R* are then offered without end, with no further miss.

In the PC table, step 3 can be one line that a different PC accesses each
time, so that every access allocates a PC entry, is a key and issues a
predict but no training. The results of the case are given in the table
below.

======================================== =========== ===================
Step 3                                   Fill of *X* Predict of *X*
                                         waited      answered after
======================================== =========== ===================
2,000 predicts offered back to back      37 cycles   147 cycles
1,000 predicts, one every 4 cycles       33 cycles   143 cycles
2,000 requests, every third a training   99 cycles   215 cycles
======================================== =========== ===================

The predict of *X* is counted from its admission, so its figure includes the
read latency. The replays of the third run wait in S1 for the results of
the trainings among them. The top-level runs of this case were not repeated
with the closed list.

9.3 Miss register hold time
---------------------------

The memory latency rule alone does not bound the hold time of a miss
register. A bound built from it, *H* = 49 *N* + 9,844 = 210,548 cycles,
takes at most 15 fills ahead of a DRAM fill and lets each fill hold the
fill register for at most 2 *N* + 608 cycles (a writeback entry and the
replay of 32 waiters). The closed list of 9.2 fixes the waiters of a fill
when it is installed, so the replay term is now bounded, although its
constant was not checked again. The loading of buffer fills ahead of DRAM
fills still breaks the first limit, so *H* and the data predict figure of
2 *H* + 108 = 421,204 cycles built on it are not bounds. The round-robin AR order and the completion order of ``wry_mdmem``,
on which the other terms of *H* rest, match the RTL, and the constants of
those terms were not checked again.

Even with *H* as a bound, the wait of a translation predict would not be
shown below 2^20 cycles. Each of up to four translation heads, ahead of and
including its own, can wait about *H* while the older data requests of its
row are admitted and about *H* more for the miss register of a training of
its row, and the predict's own miss adds one *H*. That is about 9 *H*, or
1.9 million cycles, above 2^20.

A bound would need fills to load in the order in which they became ready, or
a DRAM fill to be loaded ahead of buffer fills after a limited wait. Either
changes ``wry_mdc_miss`` and must keep a writeback entry free for the DRAM
fill's victim (Metadata Cache (wry_mdc) Design Notes, section 10). A memory slower than the rule would void any such bound,
and ``wry_mdmem`` checks the rule in simulation with the assertions
``a_read_latency_rule`` and ``a_write_latency_rule``.
