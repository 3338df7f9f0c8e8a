=================================================
Wryneck-PF Translation Prefetching Specification
=================================================

This document specifies translation prefetching, which release 1.0 does not
contain and version 1.1 (``VERSION`` 0x101) does. It is written as changes to
the *Wryneck-PF Interface and Method Datasheet*. The register changes of
sections 8 and 13.9 to 13.12 are merged into datasheet section 8, and the
other sections still stand beside the datasheet.

The engine learns, per address space, the order of the MMU's translation
misses and sends translation prefetches to the MMU, which walks the page table
ahead of the demand and fills its prefetch buffer. The MMU reports its misses
on a second event port. Each of its events is handled as an access of the
translation class, with the virtual page number in place of the line address
and the context identifier in place of the PC hash. Both classes share the PC
table, the key filter, the metadata cache, the metadata table and the
prediction path. Translation events enter the pipeline only in cycles that no
L2 event needs, translation requests wait in a queue of their own and hold at
most a small share of the metadata path, and translation prefetches leave
through a queue and a port of their own. The feature is present in all builds,
and the build options of datasheet section 1.2 apply to both classes. With
``CTRL.XLAT_EN`` clear the block behaves as the datasheet specifies for
release 1.0, apart from the mode rule of section 7.

1. MMU events
=============

The MMU sends one event per transfer on the port below.

===================== ===== === ============================================
Signal                Width Dir Meaning
===================== ===== === ============================================
``mmu_ev_valid_i``    1     in  event valid
``mmu_ev_ready_o``    1     out high whenever the block is out of reset
``mmu_ev_i.ev_type``  2     in  0 translation miss that walked the page
                                table, 1 hit on a prefetched translation,
                                2 prefetched translation evicted unused,
                                3 reserved
``mmu_ev_i.late``     1     in  with type 1, the demand found the prefetch
                                walk still in flight
``mmu_ev_i.vpn``      38    in  virtual page number of a 4 KB page
                                (virtual address bits 49:12)
``mmu_ev_i.ctx``      16    in  context identifier, the MMU's ASID and VMID
                                tag, passed through unchanged
``mmu_ev_i.part``     2     in  metadata partition
``mmu_ev_i.ns``       1     in  1 non-secure, 0 secure
===================== ===== === ============================================

``mmu_ev_i`` is 60 bits wide, with ``ev_type`` in bits 59:58, ``late`` in
bit 57, ``vpn`` in bits 56:19, ``ctx`` in bits 18:3, ``part`` in bits 2:1
and ``ns`` in bit 0. ``mmu_ev_ready_o`` is low in reset and rises at the same
edge as ``ev_ready_o``, so the MMU is not stalled once the block is out of
reset. Each transfer is an accepted MMU event. What happens to it is given
in section 4.

2. Translation prefetches
=========================

The block sends translation prefetches to the MMU on the port below.

==================== ===== === ==============================================
Signal               Width Dir Meaning
==================== ===== === ==============================================
``mmu_pf_valid_o``   1     out translation prefetch valid
``mmu_pf_ready_i``   1     in  the MMU takes the prefetch
``mmu_pf_o.vpn``     38    out virtual page number to walk
``mmu_pf_o.ctx``     16    out context identifier of the PC-table entry
                               that predicted it
``mmu_pf_o.part``    2     out partition of that entry
``mmu_pf_o.ns``      1     out security state of that entry
==================== ===== === ==============================================

``mmu_pf_o`` is 57 bits wide and has the layout of bits 56:0 of
``mmu_ev_i``. The context identifier is carried whole, because the MMU needs
it to find the table it walks.

The port has no credits. ``mmu_pf_ready_i`` is its only flow control, and the
MMU may hold it low for any number of cycles. A translation prefetch, once
presented, stays on the port with its payload unchanged until the MMU takes
it, whatever its age, the mode or a fence of its partition, and a flush or
invalidate of its partition completes without waiting for it (section 13.7).
Only a reset removes it untaken (section 11). The output register and the
handshake run on the ungated clock. A transfer therefore completes while the
clock of the issue stage is stopped in sampled mode, that clock gate does not
wait for the MMU, and no line is presented twice. The MMU may discard a
prefetch it has taken, for example one whose context it no longer holds.

3. Classes
==========

Each event has a class *c*, 0 (data) for the L2 event port and 1 (translation)
for the MMU event port. In the translation class the page number stands
wherever datasheet sections 4 to 6 use the line address ``L``, so the 38-bit
line fields of the history, requests, rows, streams and batches hold page
numbers. The context identifier stands wherever they use the PC hash. Between
the PC table and the ranking stage both classes are handled alike and share
the 64 PC-table entries, the key filter and its rotation, the metadata cache,
the metadata table of the event's partition, the combiner and the ranking
stage. Sampled mode, decay, thinning, pruning, flushes, invalidates and bus
errors treat both classes alike. A PC-table entry takes the class of the
access that allocated it, and its batches carry that class.

The class enters the hashes of datasheet section 4.1 as listed below, where
*h* is the PC hash of a data access or the context identifier of a translation
access. For *c* = 0 each hash equals the one in that section. The filter bits,
the sample class and the set index of the recent filter are as in datasheet
sections 4.1 and 4.9, with the page number as ``L``.

======================= ==================================================
Hash                    Definition
======================= ==================================================
Row hash (18 bits)      ``L[17:0] ^ {L[26:18], L[35:27]} ^ {14'b0, c, n, L[37:36]}``
Key tag (20 bits)       ``L[37:18] ^ {L[7:0], L[17:8], n, ~c}``
Filter input (42 bits)  ``x = {c, p, n, L}``
Filter word (9 bits)    ``x[8:0] ^ x[17:9] ^ x[26:18] ^ x[35:27] ^ {3'b0, x[41:36]}``
PC set (4 bits)         ``h[3:0]``
PC tag (16 bits)        ``{c, h[15:4], p, n}``
======================= ==================================================

A PC entry thus holds the whole context identifier, which its translation
prefetches carry. A data access and a translation access whose PC hash and
context identifier are equal fall in one PC set with different tags. A line
address and a page number of equal value fall in different filter words and
have different key tags, and in a partition of 16 rows or more they also
have different rows.

The recent filter of datasheet section 4.9 is shared by both classes, with its
64 entries, set index and replacement. Each entry also holds the class and,
for a translation line, the context identifier. A line matches an entry when
line, partition, NS and class are equal and, for a translation line, the
context identifier as well.

4. Intake
=========

An MMU event is classified at its handshake by the first rule below that
applies.

==== ================================== ====================================
Rule Condition                          Outcome
==== ================================== ====================================
1    type 3                             filtered, reserved type
2    ``CTRL.XLAT_EN`` clear             filtered, translation off
3    translation skid buffer full       dropped
4    otherwise                          queued in the translation skid
                                        buffer
==== ================================== ====================================

Rule 2 takes ``CTRL.XLAT_EN`` as it stood before the edge of the
handshake. An MMU event whose handshake completes at the edge that ends the
access cycle of a ``CTRL`` write, or at an earlier edge, sees the old value,
and one whose handshake completes at a later edge sees the new value.

The translation skid buffer holds 8 events. It is full when it holds 8 events
at the start of the cycle and none leaves it in that cycle. Its events leave
in order, and the oldest one enters the event pipeline in every free cycle and
in no other cycle. A cycle is *free* when no L2 event is accepted in it and
the skid buffer of datasheet section 3 holds no access at its start, so that
no L2 event enters the pipeline in it. An MMU event that arrives at an empty
translation skid buffer in a free cycle enters the pipeline in the cycle of
its handshake. An L2 access accepted while the skid buffer of datasheet
section 3 is empty enters the pipeline in its handshake cycle, and the PC
table takes one access in every cycle, so in operation that buffer stays empty
and every cycle without an L2 handshake is free. At the sustained rate of one
L2 event per two cycles every other cycle is free and the translation skid
buffer drains. A burst of 32 L2 events at one per cycle has no free cycle and
meets about 4 MMU events at one per 8 cycles, which wait in the buffer.

As it enters the pipeline, an MMU event is classified again by the first
rule below that applies, with the registers and partition state of that
cycle.

==== ============================================= =========================
Rule Condition                                     Outcome
==== ============================================= =========================
1    type 2                                        feedback only
2    ``CTRL.ENABLE`` clear, partition disabled,    filtered, disabled
     or partition fenced (datasheet section 6.2)
3    ``ns`` is 0 and ``CTRL.SECURE_TRAIN`` clear   filtered, secure
4    otherwise                                     access, queued for the
                                                   PC table
==== ============================================= =========================

An MMU event takes its number from the count of datasheet section 2.1 (section
13.1) when it enters the pipeline, and one filtered or dropped at its
handshake takes none. A free cycle has no L2 handshake, so no two events take
a number in one cycle and the numbers follow the order in which events enter
the pipeline. The stamps and epochs of datasheet section 5.1 count MMU events
as they count L2 events, so an MMU event can end an epoch.

An MMU event held in the translation skid buffer when its partition is fenced
is filtered by rule 2 if it enters the pipeline while the fence holds. A flush
or invalidate command waits, as in datasheet section 6.2, for the MMU events
that entered the pipeline before the fence, which are handled as the accesses
in the skid buffer of datasheet section 6.4. It does not wait for those still
in the translation skid buffer, and one that enters after the command
completes is processed as usual.

The accounting below holds for the MMU port in each cycle. Accepted MMU events
(``XLAT_EV_ACCEPTED``) equal the sum of counters 65 to 71 of section 8 plus
the MMU events in flight, which never exceed 16 (the translation skid buffer
and the event pipeline). The accounting of datasheet section 3 covers the L2
port alone.

5. Translation requests
=======================

The predicts and trainings of translation accesses do not enter the request
queue of datasheet section 4.2. The PC table pushes them, in the order given
there, into a translation request queue of 4 entries, which passes them to the
metadata cache in order. A translation predict or training is *in flight* from
its push until it completes, and a translation metadata prefetch from the
cycle it is sent to the metadata cache until it completes. Completion happens
in the cases below.

* A predict completes when its row is handed to the combiner or discarded.
* A training completes when the row update has written, kept or discarded
  its row, or when a fence discards it.
* A metadata prefetch completes when it hits, when its row is installed, or
  when it is dropped or discarded.

At most 4 translation requests are in flight, and this is the share of the
translation class. The requests in flight are counted at the start of each
cycle, and one that completes in a cycle leaves the count from the next cycle
on. A translation predict or training is queued when the requests in flight
plus the translation requests pushed ahead of it in the same cycle number
fewer than 4, and is otherwise shed by the share. The queue holds only
requests in flight, so it never overflows. The free entries of datasheet
section 4.2 do not apply to translation requests, and a translation predict
can also be shed by the stamp rule of datasheet section 5.2. A shed
translation request has the effects given in datasheet section 4.2. Its access
still enters the history, a shed new-key training inserts nothing into the
filter, the ``obs_acc`` record sets its shed flag, and it is counted in
``SHED_PREDICT``, ``SHED_TRAIN`` or ``SHED_TRAIN_NEW``. A request shed by the
share is also counted in ``XLAT_SHARE_SHED``.

A translation metadata prefetch is sent only when the requests in flight
plus the translation requests that the PC table pushes in the same cycle
number fewer than 4. Otherwise it is dropped and counted in
``XLAT_SHARE_SHED`` alone.

The metadata cache admits one request per cycle, and the head of the data
request queue goes first. It is held, however, while a translation request of
the same partition and row that was pushed before it is still in the
translation request queue, so the requests to a row are admitted in event
order whatever their class. A translation head is *aged* once it has been
the head for 32 cycles without being admitted, counted from the cycle in
which it became the head. The head of the translation request queue is
admitted in a cycle in which one of the conditions below holds.

* The data request queue is empty at the start of the cycle (bits 6:3 of
  ``obs_req_o`` read 0 for that cycle).
* The data head is held for an older translation request of its row.
* The translation head is aged, no data request of the same partition and
  row that was pushed before it is still in the data request queue, and the
  row condition below is met. The data head is then held, so an aged head
  passes only younger data requests and requests of other rows.

In every case the translation head also needs a free miss register and waiter
slot, and no training of the same row, of either class, between admission and
the write of its result (the row condition). That covers a training in the
hold register ahead of the lookup or in the lookup stage, a miss register
whose waiter list has held a training, until the register is released after
its fill, a training in the replay stage, and one in the row update until its
row is written, kept or discarded. A training settled at the tag check still
passes the row update and holds the row until its result. A training discarded
at the tag check, as by a fence, holds nothing after it. While the row
condition keeps an aged head out, the data head is not held for it, and data
requests of other rows go on being admitted.

A held data request waits for at most the 4 translation requests ahead of it,
and an aged translation head for at most the 8 data requests ahead of it.
These are counts, not times. The translation queue is served in order, so a
data head held for a translation request of its row also waits while a
translation request ahead of that one is kept out by the row condition, which
can last a fill, and every data request behind it waits too.
An aged head kept out by the row condition waits only for trainings of its
row admitted before it, because the younger requests of its row are behind
it in either queue. Each of those completes once its fill is loaded and its
row update is done, for which no bound has been shown (below).
Every hold points at an older request and each admitted request waits only
for work already inside, so the two holds cannot form a cycle. A translation
head with a free miss register, waiter slot and row is therefore admitted
within 32 cycles of becoming the head, with the hold register of the
metadata cache empty, plus the admission of the older data
requests of its row. The row condition keeps a translation request from
waiting in the lookup stage for an update of its own row while data requests
queue behind it. A row-update write of a translation row yields the
data-array port while a data predict or training is in the lookup stage, for
at most 2 consecutive cycles, and takes it in the third. It never yields to a
translation request, which waits for the port.

Only the event order of the requests to one row and the bounds above are
specified. Which of two requests of different rows is admitted first shows at
the ports only in timing, and a test must not depend on it.

No bound has been shown on the time from the push of a translation predict
to the judgement of its row at the combiner, as for a data predict. The metadata cache releases
its fill register within a bounded number of cycles after each fill is
installed, but a fill from memory is loaded only after every pending fill
from the writeback buffer, and no limit on those has been shown. The rule of
datasheet section 4.7 that recognizes a reallocation of the PC entry
therefore covers a translation predict only while its row is judged at the
combiner within 2^20 cycles of the push of its predict.

Data requests take no part of the share and never wait for it. A data request
can wait for an older translation request of its row, which is possible
because a page number can have the row hash of a line, the class entering the
row hash as one bit only. It can also give way to an aged translation head
for the cycle in which that head is admitted. Either makes the data key event
admitted later, by a cycle for the second and for as long as the translation
request waits for the first. A request of either class whose row has a closed
waiter list in the metadata cache also holds admission for both classes until
that list has drained, a few cycles. The latency figure of section 12 and the
intake target assume that none of these happens.

The share bounds the translation requests in the metadata path at one time,
and with them the miss registers and replay entries that translation work
holds. It does not bound the cache ways that translation rows occupy, or the
writeback entries that their later evictions take, which are handled as
those of any row.

6. Issue
========

The issue stage of datasheet section 4.9 handles lines of both classes. The
lines of a batch have the class of their PC entry, and the input buffer, its
loss rule and the handling order of that section apply to both classes alike.
At the default batch size and degree a line is handled in the cycle its batch
appears, whatever its class. From the line check on, the two classes have
separate queues, so a data line does not wait behind a translation line or the
reverse. Data lines are checked, probed, credited and issued as in datasheet
section 4.9. A translation line takes the first outcome that applies of the
line check of that section, with these changes:

* Recent compares the page number, context identifier, partition, NS and
  class against the recent filter, the translation queue with its presented
  line, and the translation lines enqueued earlier in the same cycle.
* Queue full counts the translation queue with its presented line, plus the
  translation lines enqueued earlier in the same cycle, against 8.
* A line that passes is enqueued at the tail of the translation queue.

The translation queue holds up to 8 lines in enqueue order, the presented
line among them. Its lines are not probed and take no credit. For
translation lines, from the line check to the transfer, sampled mode holds
in a cycle exactly when ``obs_sampled_o`` is high in that cycle. In each
cycle the oldest line that is not presented, the next line, is examined once
and takes the first outcome below that applies.

1. Flushed, when sampled mode holds in this cycle or held in a cycle while
   the line waited, or when its partition is fenced in this cycle or was
   fenced in a cycle while the line waited.
2. Stale, when it was handled in cycle *c* and this is cycle *c* + 1 +
   ``ISSUE.STALE_LIMIT`` or later (0 disables the limit). As for data lines,
   the limit held in the cycle before applies.
3. Presented from the next cycle, when no line is presented or the presented
   line is taken in this cycle.
4. Otherwise it stays next.

A flushed or stale line is dropped, except in a cycle with a transfer on the
port, when it stays next until a later cycle. At most one line therefore
leaves the translation queue per cycle, by a transfer or by a drop, and the
lines behind a held presented line can be dropped while it waits. In sampled
mode the lines behind the presented line are dropped as flushed, one per
cycle, before the clock of the issue stage stops.

A transfer issues the presented line, which leaves the queue. A transfer in a
cycle of full mode also inserts the line into the recent filter at the same
edge and gives it the metadata-prefetch lookup of datasheet section 4.9. A
transfer in a cycle of sampled mode is counted as issued, in
``XLAT_PF_ISSUED`` and in the epoch counts of section 7, but its line enters
no recent filter, gets no lookup and is counted in no metadata-prefetch
counter. A transfer in the cycle in which ``obs_sampled_o`` rises is therefore
taken in sampled mode, and one in the cycle in which it falls is taken in full
mode.

When a data line and a translation line are inserted into one set of the
recent filter at the same edge, the data line is inserted first. In a full
set the data line replaces the oldest line and the translation line the
next oldest, and the translation line becomes the newest of the set.

Lookups of both classes wait in issue order in the lookup queue of datasheet
section 4.9, and when both ports issue in one cycle the data line's lookup is
queued first. The translation line's lookup sees it. It is dropped without a
query, and counted in ``MDPF_DROP_WAIT``, when the entries taken at the start
of the cycle, less one that leaves in the cycle, plus a data lookup queued in
the same cycle, number four. The other drop rules of that section apply
unchanged. The lookup of a translation line uses class 1 in the filter input,
the partition rules of datasheet section 4.9 apply to it at its transfer, and
a member sends a metadata prefetch of its translation row under the share of
section 5.

7. Throttling
=============

The throttle keeps the counts of datasheet section 5.1 for each class. For the
translation class, a transfer on the translation prefetch port is an issued
prefetch, a type 1 MMU event a useful one, a type 1 event with ``late`` a late
one and a type 2 MMU event an unused one. An event counts in the epoch that is
open when it takes its number, whatever its second classification, and a
transfer in the epoch open in its cycle. Trainings and matches count by the
class of their ``obs_upd`` record, in the epoch of datasheet section 5.1.

The mode rules of datasheet section 5.1 count the data class alone. An epoch
of full mode is low or very low only when it has at least one data-class
training, so an epoch with none keeps the mode, and a translation stream,
learned or not, can neither put the block into sampled mode nor take it out.
This narrows one case of datasheet section 5.1, where an epoch with low data
accuracy at degree 1 was low even without a training. Translation accesses
follow the mode of the block as data accesses do (datasheet section 5.2).

Translation prefetching therefore stops while the block is in sampled mode,
apart from a line already presented, and only data-class trainings return
the block to full mode. This is the specified behaviour. A learned page
chase that runs beside uncorrelated data enters sampled mode with the data.
If the data traffic then stops, the block stays in sampled mode and queues
no translation line until data trainings with a high match rate return it to
full mode. The top-level test ``xlat_mode_data_idle`` will show this case.

Each class has a degree in force, and the data degree follows datasheet
section 5.1. At each epoch end with ``CTRL.THROTTLE_EN`` set, the translation
degree changes as listed below, by the mode before and after the epoch end.

=========================== ===================================================
Epoch end                   Translation degree
=========================== ===================================================
full mode, stays in full    halved, down to 1, when the translation counts give
mode                        useful + unused > 0 and 8 × useful < ACC_LOW ×
                            (useful + unused), otherwise doubled up to
                            ``METHOD.DEGREE``
full mode, enters sampled   unchanged
mode
sampled mode, returns to    set to 1, as the data degree
full mode
sampled mode, stays in      unchanged
sampled mode
=========================== ===================================================

A return to full mode thus sets both degrees to 1 whatever the translation
counts of the epoch. Each accepted write of ``METHOD`` reloads both degrees
from ``METHOD.DEGREE``, and a batch takes the degree of its class (section
13.4).

8. Registers
============

The feature adds one ``CTRL`` bit, one ``STATUS`` field and 16 PMU counters.
Each of them was unmapped or read as zero in release 1.0, so no register or
field moves. The ``CTRL`` bit is listed below. The reset value of ``CTRL``
stays 0x00000038.

=== ============== ===== ==============================================
Bit Field          Reset Meaning
=== ============== ===== ==============================================
6   XLAT_EN        0     MMU events are taken (rule 2 at the handshake,
                         section 4)
=== ============== ===== ==============================================

The ``STATUS`` field is listed below. It reads as bits 5:3 of
``obs_degree_o`` stood in the setup phase of the read, as ``DEGREE`` does.

======= ============ ================================================
Bits    Field        Meaning
======= ============ ================================================
19:17   XLAT_DEGREE  translation degree in force
======= ============ ================================================

``VERSION`` reads 0x00000101 (``MAJOR`` 1, ``MINOR`` 1) in a block with
translation prefetching. Software can rely on the registers of this section
from that value on. ``BUILD`` is unchanged, because the feature is not a
build option.

The translation counters are listed below. They follow the rules of datasheet
section 8.6, counter *n* is at offset 0x100 + 4 *n*, so they occupy 0x200 to
0x23C, and ``PMU_CTRL`` clears them with the others. Offsets 0x1D0 to 0x1F8
(indices 52 to 62) stay unmapped.

=== ======================= =====================================================
n   Name                    Counts
=== ======================= =====================================================
64  XLAT_EV_ACCEPTED        accepted MMU events
65  XLAT_EV_FILT_RESERVED   MMU events filtered by rule 1 at the handshake
66  XLAT_EV_FILT_OFF        MMU events filtered by rule 2 at the handshake
67  XLAT_EV_DROP_FULL       MMU events dropped at a full translation skid buffer
68  XLAT_EV_FEEDBACK        MMU events of type 2 that took a number, which are
                            the unused translation prefetches
69  XLAT_EV_FILT_DISABLED   MMU events filtered by rule 2 at pipeline entry
70  XLAT_EV_FILT_SECURE     MMU events filtered by rule 3 at pipeline entry
71  XLAT_EV_TRAINED         translation accesses processed by the PC table
72  XLAT_PF_CANDIDATES      translation lines offered by batches
73  XLAT_PF_RECENT          translation lines dropped as recent
74  XLAT_PF_DROP_FULL       translation lines lost at the input buffer or
                            dropped at a full translation queue
75  XLAT_PF_DROP_STALE      translation lines dropped as stale or flushed
76  XLAT_PF_ISSUED          translation prefetches taken by the MMU
77  XLAT_PF_USEFUL          MMU events of type 1 that took a number
78  XLAT_PF_LATE            MMU events of type 1 with ``late`` that took a
                            number
79  XLAT_SHARE_SHED         translation requests shed or dropped because 4
                            translation requests were in flight (section 5)
=== ======================= =====================================================

Counters 0 to 3, 5 to 7, 33 to 38 and 44 to 46 count the data class alone.
The other counters of datasheet section 8.6 count both classes.

9. Verification view
====================

The observation outputs change as listed below. Each existing field keeps the
bits and the meaning that datasheet section 7 gives it, and each output that
grows adds its new bits at the top.

================== ========= ========= =========================================
Output             Old width New width Change
================== ========= ========= =========================================
``obs_mmu_o``      none      19        new output, fields below
``obs_acc_o``      27        28        bit 27 is the class of the access
``obs_upd_o``      21        22        bit 21 is the class of the training
``obs_merge_o``    33        34        bit 33 is the class of the PC entry
``obs_batch_o``    647       648       bit 647 is the class of the batch
``obs_pf_o``       305       372       record 5 in bits 365:305, and bit
                                       366 + *r* is the class of record *r*
``obs_req_o``      13        21        bits 15:13 are the translation
                                       requests in flight (section 5) and bits
                                       20:16 the accesses in the skid buffer
                                       of datasheet section 3, both at the
                                       start of the cycle shown, as bits 6:3
                                       are
``obs_degree_o``   3         6         bits 5:3 are the translation degree in
                                       force
================== ========= ========= =========================================

The fields of ``obs_mmu_o`` are listed below. Bits 18 and 17 describe the MMU
event accepted two cycles earlier, and bit 16 the event that entered the
pipeline two cycles earlier. For that event, ``obs_part_off_o`` of its entry
cycle gives rule 2 of its second classification. Bit 18 follows from the type
of the event and from rule 2 at the edge that section 4 gives, so it is
checked exactly and is not a decision.

====== =========================================================================
Bits   Meaning
====== =========================================================================
18     the event accepted two cycles earlier was filtered by rule 1 or 2 at its
       handshake
17     the event accepted two cycles earlier was dropped at a full translation
       skid buffer
16     an MMU event entered the pipeline two cycles earlier
15:0   the ``seq`` of that event, valid with bit 16
====== =========================================================================

Record 5 of ``obs_pf_o`` has the layout of the other records and reports the
translation line that left the translation queue in the previous cycle,
taken (outcome 0), stale (4) or flushed (5). Records 0 to 3 report dropped
translation lines as they report data lines, and queue full (2) then means
the translation queue. Outcome 3 does not occur for a translation line. In a
record of a translation line the line field holds the page number, and the
context identifier is that of the PC entry of the batch that its ``seq``
names. ``obs_pf_valid_o`` is high when any of the six records is valid.

The decisions below are added to those of datasheet section 7. The model takes
each from its observation after checking that it is legal.

==================== ============================= ==============================
Observation          Decision                      Legal values
==================== ============================= ==============================
``obs_mmu_o`` 16     an MMU event enters the       oldest first, in every free
                     pipeline and takes its        cycle (section 4) in which an
                     number                        event waits, and in no other.
                                                   The model finds the free
                                                   cycles from the L2 handshakes
                                                   and ``obs_req_o`` bits 20:16.
``obs_mmu_o`` 17     an MMU event is dropped at a  only when the buffer holds 8
                     full translation skid buffer  and none leaves
``obs_acc``          a translation request is shed only when the requests in
                     by the share                  flight (``obs_req_o`` 15:13)
                                                   plus earlier translation
                                                   pushes of the cycle reach 4
``obs_pf`` 0 to 3    a translation line is         per section 6
                     dropped at the line check
``obs_pf`` 5         a translation line is taken   per section 6
                     or dropped at the queue
``obs_degree_o``     the translation degree        per section 7
                     changes
==================== ============================= ==============================

The invariants of datasheet section 7 extend to the translation class as
below.

* Every translation prefetch carries a page number held in a row of a key
  in the history of the PC entry whose batch produced it, and that entry's
  context identifier.
* The accounting of section 4 holds.
* At most 4 translation requests are in flight.
* A presented translation prefetch keeps its payload until its transfer,
  outside reset.

10. Requests that meet
======================

The outcome of each case in which requests of the two classes meet is listed
below. Where the order is free, the table says so.

================================== =============================================
Case                               Outcome
================================== =============================================
L2 and MMU event in one cycle      Both are accepted. The L2 event takes its
                                   number in that cycle, and the MMU event
                                   enters its skid buffer and takes a number
                                   in a later free cycle (section 4).
MMU event at a full buffer         The event is queued when the oldest event
                                   leaves the buffer in the same cycle, and is
                                   dropped otherwise.
PC hash equal to a context         Two PC entries with different tags in one
                                   set. They share its 4 ways and its
                                   pseudo-LRU as any two tags do.
page number equal to a line        Different filter words, key tags and
                                   recent-filter matches. In a partition of
                                   fewer than 16 rows they can share a row,
                                   which the key tag gives to one key as for
                                   any two keys.
both classes on one row            Requests to a row are applied in event
                                   order whatever their class (datasheet
                                   section 4.4).
both classes at admission          The data request is admitted first,
                                   unless a translation request of the same
                                   partition and row was pushed before it and
                                   is still queued, or the translation head
                                   is aged and may be admitted under
                                   section 5. The translation head is then
                                   admitted ahead of it. Otherwise the
                                   translation request waits until the data
                                   request queue is empty at the start of
                                   the cycle. In every case it also waits
                                   while a training of its row is between
                                   admission and the write of its result
                                   (section 5).
both classes on the data array     A translation write yields the port to data
                                   reads for at most 2 consecutive cycles and
                                   takes it in the third (section 5).
both classes in one check cycle    Lines are checked in handling order against
                                   the shared recent filter. Each line is
                                   counted against the queue of its class, and
                                   lines of both classes can be enqueued in
                                   the cycle.
both ports issue in one cycle      Both transfers complete. The data line's
                                   metadata-prefetch lookup is queued first,
                                   and the translation lookup counts it
                                   against the four entries (section 6).
                                   Where both lines enter one set of the
                                   recent filter, the data line is inserted
                                   first.
prefetches of the two ports        Their order relative to each other is free.
                                   Each port is compared in its own order
                                   against the model.
ready low across sampled entry     The presented line stays and is issued when
                                   ``mmu_pf_ready_i`` rises, in either mode.
                                   The lines behind it are dropped as flushed.
                                   A transfer in the cycle in which
                                   ``obs_sampled_o`` rises is taken in sampled
                                   mode (section 6).
presented line past the limit      The presented line stays. Only the lines
                                   behind it can be dropped as stale.
fence with translation work        Translation requests of the partition are
                                   discarded as fenced and leave the count in
                                   flight. Its queued translation lines are
                                   dropped as flushed, a presented one stays,
                                   and its MMU events are filtered at pipeline
                                   entry while the fence holds. A flush or
                                   invalidate does not wait for the queued or
                                   presented translation lines (section 13.7).
bus error with translation work    As a fence (datasheet section 6.3). A
                                   translation row whose read had an error is
                                   not installed, merged or trained.
completion and push in one cycle   A request that completes in a cycle leaves
                                   the count in flight from the next cycle.
share full and a data request      The data request is queued by the rule of
                                   datasheet section 4.2 alone.
``XLAT_EN`` written in flight      Rule 2 changes from the MMU handshake after
                                   the edge that ends the write's access cycle
                                   (section 4). Clearing it stops only the
                                   intake. MMU events in the skid buffer,
                                   translation requests, batches and queued
                                   lines complete as usual.
reset with a prefetch presented    It is withdrawn untaken (section 11).
================================== =============================================

11. Reset
=========

The new ports follow the reset of datasheet section 1.1. While the block is in
reset, ``mmu_ev_ready_o`` is low, so no MMU event is accepted, and
``mmu_pf_valid_o`` is low, so no translation prefetch is offered. Neither port
completes a transfer while the block is in reset. A rising edge at which
``rst_ni`` is low lies within the reset and is not a transfer on either port,
whatever the MMU sampled at it, so the last transfer before a reset is at the
last edge at which ``rst_ni`` is high. ``mmu_ev_ready_o`` rises at the edge at
which the block leaves reset, and a transfer that completes at that edge or
earlier sees the block in reset. An MMU event accepted in the first cycle out
of reset, with no L2 event in that cycle, enters the pipeline in that cycle.

A reset empties the translation skid buffer, the translation request queue
and the translation queue and sets the count in flight to zero, and their
events, requests and lines are lost without count or record. It sets
the translation degree to ``METHOD.DEGREE`` and clears the translation
counts of the epoch. A translation prefetch presented when ``rst_ni`` falls
is withdrawn without a transfer, because its output register is reset with
the block. This is the only case in which a presented translation prefetch
leaves the port untaken, and the MMU must not count it as taken. The port
has no credits, so the MMU need not be reset together with the block, unlike
the L2's prefetch port logic, but an MMU that is not must take no transfer
at an edge at which ``rst_ni`` is low. A reset of the MMU alone appears to
the block as a pause of both MMU ports.

12. Targets and figures
=======================

The targets below still hold with translation prefetching in use.

========= ===================================== ==============================
Target    Requirement                           Condition
========= ===================================== ==============================
intake    one L2 event per cycle in bursts of   MMU events at one per 8 cycles
          32 and one per two cycles over        beside the L2 events, rows of
          100,000 events, with no L2 event      both classes on chip
          dropped or delayed, no request of an
          L2 event shed and no MMU event
          dropped
latency   first prefetch within 12 cycles of    row on chip, L2 events offered
          an L2 key event                       one at a time, MMU events at
                                                one per 8 cycles
others    the remaining targets of the block    as stated, on data workloads
========= ===================================== ==============================

The 12 cycles of release 1.0 are spent as listed below, from the cycle of
the key event's handshake.

===== ==========================================================================
Cycle Work
===== ==========================================================================
1     skid bypass, hashes, PC-table and filter reads
2     key decision and tag read
3     tag compare and data read of one bank
4     row out, decay and key tag check
5     merge
6     pool and duplicate merge
7     comparison matrix
8     win count and placement
9     recent filter, enqueue and probe request
10    probe at the L2
11    probe answer sampled
12    prefetch request valid
===== ==========================================================================

Translation work takes none of these cycles from an L2 key event offered
alone, once the work of the L2 event before it has left the metadata cache,
except in the cases of section 5 in which its predict waits at admission
for a translation request.
The event enters the pipeline in cycle 1, because an MMU event enters only
in a free cycle (section 4). Its predict waits in the data request queue,
which holds no translation request, and is admitted in cycle 2 ahead of any
translation request (section 5). A translation request admitted earlier is at
least one stage ahead in a lookup that takes one request per cycle. It is
admitted only while no update of its row is in flight, and at one MMU event
per 8 cycles it finds a row-update slot and room at the combiner, so it does
not hold cycle 3. A translation row-update write takes the data-array port
from a data read only after yielding in two consecutive cycles, and the
predict of an event offered alone follows a cycle without a data read, so it
reads in cycle 3. Translation rows and batches reach the combiner and the
ranking stage at least one cycle ahead of the data row, and each of their
stages takes one item per cycle. Translation lines use no probe, no credit
and no entry of the data issue queue, so cycles 9 to 12 are unchanged.

In a burst of L2 events at one per cycle no cycle is free, so no MMU event
enters the pipeline during the burst, and the data request queue holds no
translation request. Translation work reaches the data path of a burst only
through the at most 4 translation requests in flight. Each translation
training among them can take the data-array port for one cycle with its
row-update write, after yielding to data reads in two consecutive cycles.
Datasheet section 6.1.2 leaves a margin of one queue entry in such bursts, so
whether a write at the peak of a burst sheds a data training is to be shown by
``perf_throughput`` with MMU events at one per 8 cycles.

Translation runs report the figures below. No figure is set for them.

============================== ===============================================
Figure                         Definition
============================== ===============================================
coverage of TLB misses         type 1 MMU events over type 0 and type 1 MMU
                               events
accuracy                       type 1 over type 1 and type 2 MMU events
lateness                       type 1 MMU events with ``late`` over type 1
                               MMU events
key-to-prefetch latency        cycles from the handshake of a translation key
                               event whose row is on chip to the handshake of
                               the first translation prefetch of its merge
                               batch, with ``mmu_pf_ready_i`` held high
============================== ===============================================

13. Changes to the datasheet
============================

When the feature is built, sections 1 to 12 become section 9 of the
datasheet, numbered 9.1 to 9.12, and the datasheet sections below change in
place as given. A reference to a subsection of this section then becomes a
reference to the datasheet section that it changes.

13.1 L2 events (datasheet section 2.1)
--------------------------------------

The paragraph on sequence numbers reads as follows.

Every transfer is an accepted event and takes a number at its handshake.
Events are numbered from 0 after reset in the order in which they take their
numbers, and the low 16 bits of that number are the event's sequence number
``seq``. Every observation record of datasheet section 7 that an event causes
carries its ``seq``. An event of the MMU port takes its number from the same
count when it enters the event pipeline (section 4), so with translation
prefetching in use the numbered events are the accepted L2 events and those
MMU events.

13.2 Observation (datasheet section 2.7)
----------------------------------------

The row of ``obs_degree_o`` changes, and the row of ``obs_mmu_o`` is added at
the end of the table, as listed below.

===================== ======================================================
Output                Record
===================== ======================================================
``obs_degree_o``      the degree in force of each class (section 9)
``obs_mmu_o``         an MMU event entered the pipeline, was dropped or was
                      filtered (section 9)
===================== ======================================================

13.3 PC table (datasheet section 4.2)
-------------------------------------

The paragraph on shed requests begins with the sentence below and is
otherwise unchanged.

Metadata prefetches and translation requests (section 5) do not use this
queue.

13.4 Vote (datasheet section 4.7)
---------------------------------

The sentence on the degree of a batch reads as follows.

A batch is ranked three cycles before its ``obs_batch`` record, so it takes
the degree of its class (sections 7 and 13.6) that ``obs_degree_o`` showed
three cycles before the record.

13.5 Batch selection (datasheet section 4.8)
--------------------------------------------

The sentence that sizes a batch reads as follows.

The first k × l lines of the ordering form the batch, where l is the degree
that the batch takes (section 13.4).

13.6 Epochs and degree (datasheet section 5.1)
----------------------------------------------

The section reads as follows.

An epoch is ``EPOCH_LEN`` numbered events (section 13.1). During an epoch the
block counts, for the data class, issued prefetches, useful prefetches (type
1 L2 events), late prefetches (type 1 L2 events with ``late``), unused
prefetches (type 2 L2 events), trainings that were not discarded, and matches
among them. Section 7 adds the counts of the translation class and narrows
the low rule below. An epoch of full mode is *low* when trainings > 0 and
8 × matches < MATCH_LOW × trainings, or when useful + unused > 0, 8 × useful
< ACC_LOW × (useful + unused) and the data degree in force is 1. An epoch of
full mode is *very low* when trainings > 0 and 32 × matches < MATCH_LOW ×
trainings, a quarter of the low rate. An epoch of sampled mode is never low
or very low, and neither is the first epoch of full mode after an exit. A
single very low epoch is enough to enter sampled mode, so an uncorrelated
phase that starts within an epoch enters it at the end of the next epoch at
the latest, while a merely low match rate must last two epochs. At the end of
each epoch, with ``CTRL.THROTTLE_EN`` set, the block applies the first rule
that holds:

======= ===================================================== =================
Mode    Condition                                             Action
======= ===================================================== =================
full    this epoch is very low, or this epoch and the one     enter sampled mode
        before it are low
full    useful + unused > 0 and 8 × useful < ACC_LOW ×        halve the data
        (useful + unused)                                     degree, down to 1
full    otherwise                                             double the data
                                                              degree, up to
                                                              ``METHOD.DEGREE``
sampled trainings > 0 and 8 × matches ≥ MATCH_HIGH ×          full mode at
        trainings                                             data degree 1
======= ===================================================== =================

A training counts in the epoch that is open in the cycle of its ``obs_upd``
record, and the cycle in which the event ending an epoch takes its number
still belongs to that epoch. The mode that an epoch end gives applies to
every access whose ``obs_acc`` record is given 6 cycles or more after the
cycle in which the event that ended the epoch took its number, and to no
access whose record is given earlier.

The data degree in force starts at ``METHOD.DEGREE`` and is reloaded by every
accepted write of ``METHOD``, also one that leaves ``DEGREE`` unchanged. The
decay epoch is the number of completed epochs shifted right by
``DECAY.SHIFT``, and its low four bits are stamped on every numbered event as
it takes its number. The event that completes an epoch is stamped with the
epoch it completes. A ``DECAY`` write changes the stamp of events numbered
from the second cycle after its access cycle. An ``EPOCH_LEN`` write at or
below the count of the open epoch ends that epoch with the next numbered
event.

13.7 Partitions, flush and invalidate (datasheet section 6.2)
-------------------------------------------------------------

The sentence below follows the conditions under which a flush or invalidate
completes.

Lines in the translation queue of section 6 and a line presented on the
translation prefetch port are not requests of the partition here, so a
translation prefetch that the MMU does not take never holds a command.

13.8 Verification view (datasheet section 7)
--------------------------------------------

The observation outputs change as section 9 lists, ``obs_mmu_o`` is added,
and the decisions and invariants of section 9 are added to those of the
datasheet section. The record layouts that datasheet section 7 gives keep
their bits.

13.9 Map (datasheet section 8.1)
--------------------------------

The rows below change or are added.

====== ================ ==== ============ ================================
Offset Name             Type Reset        Fields
====== ================ ==== ============ ================================
0x010  EPOCH_LEN        RW   0x00004000   [23:0] numbered events per epoch
0x034  VERSION          RO   0x00000101   [7:0] MINOR, [15:8] MAJOR
0x200  PMU[64..79]      RO   0            translation counters, see
                                          section 8
====== ================ ==== ============ ================================

13.10 CTRL (datasheet section 8.2)
----------------------------------

Bit 6, ``XLAT_EN``, is added as section 8 gives.

13.11 STATUS (datasheet section 8.5)
------------------------------------

``DEGREE`` (bits 3:1) is the data degree in force, and ``XLAT_DEGREE`` is
added in bits 19:17 as section 8 gives.

13.12 PMU counters (datasheet section 8.6)
------------------------------------------

Counters 64 to 79 are added, and section 8 gives the counters that count the
data class alone.
