=========================
Event Path Design Notes
=========================

1. Event intake
===============

1.1 L2 events
-------------

wry_evin takes one L2 event and one MMU event per cycle. ``ev_ready_o`` and
``mmu_ev_ready_o`` are driven by one flop that is low in reset and high from
the first cycle after it, so neither the L2 nor the MMU is ever stalled. An L2
event is classified and stamped with the sequence number and
``decay_epoch_i`` in its handshake cycle (cycle 0). While the skid buffer is
empty, an access is offered to the PC table in that same cycle. Otherwise, or
when the PC table does not take it, the access joins the tail of the 16-entry
skid buffer, and the head is offered instead.

An access is dropped in its handshake cycle when the buffer holds 16 accesses
and none leaves in that cycle. The drop pulse is delayed by one flop so that
it appears two cycles after the handshake. ``skid_count_o`` is the count flop
of the skid buffer, which is the number of accesses held at the start of the
cycle.

1.2 MMU events
--------------

An MMU event is filtered at its handshake when its type is 3 or
``cfg_i.xlat_en`` is clear. ``cfg_i.xlat_en`` is the ``CTRL`` flop of
wry_csr, so a handshake at the edge that ends the access cycle of a ``CTRL``
write sees the old value. Every other MMU event is queued, unstamped, in the
8-entry translation skid buffer, or dropped when the buffer holds 8 events
and none leaves in the cycle.

A cycle is free when no L2 event is accepted, the skid buffer count is zero
and ``ev_ready_i`` is high. The PC table holds ``ev_ready_i`` high in every
cycle out of reset, so the last term does not change which cycles are free
in the block. It keeps an MMU event from being offered to a PC table that
cannot take it, because that event has already taken its number and ``ev_o``
could not be held for it. In a free cycle the oldest event of the
translation skid buffer enters the pipeline, or, with the buffer empty, the
event of the handshake. The entering event is classified again with
``cfg_i`` and ``part_fence_i`` of that cycle, takes its number from the
count shared with the L2 port and is stamped with ``decay_epoch_i``. Only an
access is offered on ``ev_valid_o``, with ``ev_o.xlat`` set, the page number
in ``ev_o.ev.line`` and the context identifier in ``ev_o.ev.pc_hash``.

``part_busy_o`` is set for every partition with an access in the L2 skid
buffer and ignores the translation skid buffer, so a flush or invalidate does
not wait for MMU events that have not entered. An MMU access that enters is
taken by the PC table in its entry cycle and counted as busy there from the
next cycle on, as an L2 access that passed straight through. An MMU event
that enters while its partition is fenced is filtered.

1.3 Output timing
-----------------

The timing of the outputs is listed below, in cycles after the handshake of
an L2 event or the pipeline entry of an MMU event.

===================================== ===== ====================================
Output                                Cycle Condition
===================================== ===== ====================================
``acc_valid_o``                       0     every accepted L2 event and every
                                            MMU event that enters, with
                                            ``acc_xlat_o`` for the latter
``ev_valid_o``                        0     access, skid buffer empty, or MMU
                                            access
PMU class pulses                      1     one per accepted L2 event, by class
``pmu_o.drop_full``                   2     access that found the skid buffer
                                            full
``x_accepted``, ``x_filt_reserved``,  1     after the MMU handshake
``x_filt_off``, ``x_drop_full``
``x_feedback``, ``x_filt_disabled``,  1     after the pipeline entry
``x_filt_secure``
``obs_mmu_o``                         2     bits 18 and 17 after the MMU
                                            handshake, bits 16 to 0 after the
                                            pipeline entry
===================================== ===== ====================================

1.4 State
---------

The state of the unit is listed below. Every flop is cleared by reset, so
the events held in either buffer are lost without a count.

========================= ======== ==============================================
State                     Bits     Content
========================= ======== ==============================================
skid buffer               16 x 81  stamped L2 accesses, with valid bits
translation skid buffer   8 x 60   MMU events as they arrived
read and write pointers   4 + 3    one pair per buffer
counts                    5 + 4    events held at the start of the cycle
``seq_q``                 16       next number, shared by both ports
PMU pulses                13       ``pmu_o``
``obs_mmu_o`` stages      17 + 19  entry flag and number, then the record
========================= ======== ==============================================

1.5 Paths
---------

The pass-through puts the L2 event inputs on a combinational path to the
filter read port and to the history read port of the PC table (event class,
filter hash, tag match). The PC table's ready is a flop, so the path holds no
more than the classification, the hash or the tag match, and the read
address. An MMU event that enters from an empty translation skid buffer takes
the same path from ``mmu_ev_i``.

The history read address of the PC table is the set and the chosen way ANDed
with the PC table's ready flop. The history is read only while that flop is
high, and the gate keeps the address pins of the history macros off the set
bits of ``ev_i`` and off the way select that loads ``b_way_q``
(*Wryneck-PF Synthesis and Timing*, section 6.16).

``ev_o.ev`` is one 2:1 select between ``ev_i`` and a word chosen by flops
alone (the skid head, the translation skid head or ``mmu_ev_i``). Its select
is ``ev_valid_i`` with an empty skid buffer, because an MMU event can enter
only when no L2 event is offered. ``ev_o.seq`` and ``ev_o.epoch`` come from
``seq_q`` and ``decay_epoch_i`` for both ports and take no part in that
select. The times below are from unit synthesis at ASAP7 (``make synth
DESIGN=wry_evin``, slow corner, before placement, inputs at 625 ps).

========================== ============== ==============
Path                       Before the MMU With the MMU
                           port (ps)      port (ps)
========================== ============== ==============
``ev_i`` to ``ev_o``       758.0          772.0
``ev_valid_i`` to ``ev_o`` none           844.6
``ev_i`` to ``ev_valid_o`` 959.3          890.0
``mmu_ev_i`` to any output none           921.1
========================== ============== ==============

The L2 data now reaches ``ev_o`` about 87 ps later than before through the
buffer tree of its select, which drives 60 bits. The PC table hashes the
class bit from the same select in any case. The path of the top through the
filter hash to the filter banks must therefore be timed again with the MMU
port connected.

1.6 Assertions
--------------

The assertions of the MMU port are listed below.

========================== ========================================================
Assertion                  Property
========================== ========================================================
``a_mmu_ready_with_l2``    ``mmu_ev_ready_o`` equals ``ev_ready_o``
``a_xskid_bound``          the translation skid buffer holds at most 8 events
``a_xskid_wrap``           the pointers differ by the count, modulo 8
``a_xdrop_only_full``      a drop finds 8 events held and none entering
``a_xenter_free_only``     an MMU event enters only with the skid buffer empty, no
                           L2 event offered and the PC table ready
``a_one_number``           no cycle numbers an event of each port
``a_xlat_out_access``      an MMU event on ``ev_o`` is an access under the rules of
                           its entry cycle
``a_xlat_acc_flag``        ``acc_xlat_o`` comes with ``acc_valid_o`` and no L2
                           handshake
========================== ========================================================

2. PC table
===========

2.1 Pipeline
------------

wry_pctab is a two-stage pipeline that takes one access per cycle. Its
``ev_ready_o`` is a flop that is low in reset and high from the first cycle
after it, so the PC table never waits and the skid buffer alone decides
drops. The stages are listed below by cycle after the handshake at wry_evin,
for an access that passes straight through.

===== ===== ==================================================================
Cycle Stage Step
===== ===== ==================================================================
0     A     access taken, filter query issued, tag match and way choice,
            history read issued
1     B     filter answer, key decision, entry counters, pseudo-LRU update,
            key list and history slot written, batch counter, predict,
            training and batch trigger queued or shed, filter insertion
            registered
2     --    predict on ``md_req_valid_o`` (``xreq_valid_o`` for a
            translation access) when its queue was empty, then the
            training, ``flt_insert_valid_o``, ``trig_valid_o``,
            ``obs_acc_valid_o``, and ``pc_state_o`` shows the new count
===== ===== ==================================================================

The entry index is ``{set, way}``. The tag match of stage A takes the way and
pseudo-LRU bits of the access in stage B from that stage, because stage B
writes them at the same edge. Every counter update happens in stage B, so the
next access in stage B always sees it. An allocation starts the counters,
key-list valid bits and stream flag from zero and increments the generation,
and requests of the access carry the new generation.

2.2 Latency and registered boundaries
-------------------------------------

``md_req_valid_o``, ``md_req_o``, ``xreq_valid_o``, ``xreq_o``,
``xlat_inflight_o``, ``flt_insert_valid_o``, ``flt_insert_o``, ``stamp_o``
and every field of ``pc_state_o`` are flop outputs. ``md_req_wait_o`` is a
flop selected by the read pointer flop, and ``xlat_room_o`` is
combinational (2.5). The filter query is issued in the handshake cycle, so the key
decision and the registered predict both finish in cycle 1 and the predict
reaches the metadata cache in cycle 2. The history is read in cycle 0 for
the same reason: the key that an access trains, and with it the filter
insertion, is known in cycle 1, so the insertion can leave a register in
cycle 2.

2.3 Entry state and arrays
--------------------------

The per-entry fields and arrays are listed below.

======================= ======== ==================== =========================
State                   Bits     Kind                 Cleared by
======================= ======== ==================== =========================
valid, tag              1 + 16   flops                reset
generation              4        flops                never, +1 on allocation
access counter A        8        flops                allocation
warm flag               1        flops                allocation
sparsity counter        4        flops                allocation
batch counter           3        flops                allocation, batch done
key pointer             3        flops                allocation
key-list valid          8        flops                allocation
key-list taken          8        flops                reset, key write
stream base, live       8 + 1    flops                live: allocation, sampled
pseudo-LRU (per set)    3        flops                reset
history ring            64 x 656 wry_ram_1r1w         not cleared
key list                8 x      wry_ram_1r1w, one    not cleared
                        64 x 46  per slot
======================= ======== ==================== =========================

A history slot holds the line and three flags of one access at ring index
*i* mod 16: key, new key, and sampled class. The ring is never cleared. Slots
are read only for indices from *i* − H on, which the current owner has
written, because a training needs *i* ≥ H. That test uses the warm flag, set
once the entry has taken 8 accesses, so it still holds after A wraps at 256.

2.4 Key decision and filter insertion
-------------------------------------

The sparsity counter is compared as counter + 1 ≥ S, and the batch counter
as counter + 1 ≥ k, so a value lowered at run time takes effect at the next
access. A non-member resets the counter when it reaches S in either mode. It
becomes a new key unless the access is processed in sampled mode and its
line is outside the sampled class. Members are keys in both modes. The mode
is ``sampled_i`` in stage B.

The training of the key at index *i* − H is built in stage B when access *i*
is processed in full mode, when that key was new, or when its line is in the
sampled class. The class flag is stored in the history slot, so the training
needs no hash of the key line for the class. Predicts and batch triggers are
made in full mode only.

A new key is inserted into the filter only when its training is queued. The
insertion is registered in stage B and applied in the next cycle, which is
the answer cycle of the next access. The filter folds an insertion of the
answer cycle into the answer (section 3), so the next access sees it, and the
path into the key decision starts at the insertion register as before. A
shed training and a key whose entry is reallocated before age H insert
nothing.

2.5 Request queues and shedding
-------------------------------

The queue-or-shed decision, both request queues, the count of translation
requests in flight and the stamps of 2.8 are placed in wry_pctab_req. Stage B
gives it the predict and training that the access makes, their payloads and
the class of the access, and takes back whether each was queued or shed.
Every request queue is a wry_pctab_reqbuf, which takes up to two requests
per cycle and issues one, in order, with the predict of an access ahead of
its training. Its valid and payload come from flops, so a request pushed in
a cycle is offered from the next cycle on.

Data requests use an 8-entry queue on ``md_req_valid_o``. Room is judged from
the entry count at the start of the cycle, so a request leaving in that cycle
does not count as room. The rules below decide, with *f* free entries at the
start of a cycle, whether a data request is queued or shed.

============================= =============================== ==============
Request                       Queued when                     Otherwise
============================= =============================== ==============
predict                       *f* ≥ 1 and a stamp is free     shed
                              (2.8)
training, member or new key   *f* ≥ 2, or *f* ≥ 3 when the     shed
                              predict of the same access was
                              queued
============================= =============================== ==============

A predict is therefore shed at a full queue or when no stamp is free, and
the last entry is kept for predicts. Only a predict shed for want of a stamp
can be followed by a queued training of the same access. On the list walk the
head of the queue waits for a miss register most of the time, and a predict
that is queued brings the row that the key's own training hits H accesses
later. Both training tests are compared from the count flops, and
``predict_push`` only selects one of them after the filter answer. The 8
entries are flops (about 3,400 bits), below the size at which the queue would
move to a register-file macro.

The predict and training of a translation access go to a 4-entry queue on
``xreq_valid_o`` instead, and the free entries of the data queue do not
apply to them. A 3-bit count holds the translation requests in flight. A
push raises it, and so does ``xlat_mdpf_sent_i`` for a translation metadata
prefetch sent by wry_pfq. ``xlat_done_i`` lowers it by the number of
translation requests that the metadata cache completes in the cycle, at the
edge that ends the cycle, so a completion gives room only from the next
cycle. ``xlat_inflight_o`` is the count flop. With *n* in flight at the start
of the cycle, a translation request is queued or shed as listed below.

============================= =============================== ==============
Request                       Queued when                     Otherwise
============================= =============================== ==============
predict                       *n* < 4 and a stamp is free     shed
training, member or new key   *n* < 4, or *n* < 3 when the    shed by the
                              predict of the same access was  share
                              queued
============================= =============================== ==============

A translation predict at *n* = 4 is shed by the share, also when no stamp is
free. One that finds a place in the share but no stamp is shed by the stamp
rule and is not counted against the share. Only requests in flight are
queued, so the queue cannot overflow. Data requests never wait for the
share, and a full data queue does not shed a translation request.

``xlat_room_o`` tells wry_pfq in the same cycle whether a translation
metadata prefetch fits in the share, that is, whether *n* plus the
translation requests pushed in the cycle is below 4. The predict push waits
for the filter answer, so the output is built as a select between two
compares of the count flop, one for a predict that takes a place and one for
none. A training adds one place to both compares whether or not it is
queued, because a training that is shed leaves the share full anyway. The
filter answer therefore passes only the key decision and one select on its
way to ``xlat_room_o``. ``xlat_mdpf_sent_i`` feeds only the count flop, so
the two units form no loop.

``md_req_valid_o`` is high exactly when the data queue held a request at the
start of the cycle, and no request reaches it in its push cycle. The metadata
cache can take ``md_req_valid_o`` low (or ``req_count_o`` zero) as the data
queue being empty at the start of the cycle when it admits a translation
request.

``md_req_wait_o`` keeps the requests of one row in event order across the
two queues. It is high while the head of the data queue has a translation
request of its partition and row queued ahead of it, and the metadata cache
then holds the data head and can take the translation head instead. Each
data entry keeps a 4-bit mask of the translation entries that held its
partition and row when it was pushed. An access pushes into one queue only,
so these are exactly the older translation requests. A translation request
that leaves in the push cycle is left out of the mask, and its bit is
cleared in every entry when it leaves. The key compares are made against
the predict and the training separately, and ``predict_push`` only selects
between them after the filter answer. The translation keys and both read
and write pointers are kept beside the two buffers, whose pointers they
follow. ``md_req_wait_o`` is low while the data queue is empty.

``xreq_first_o`` bounds the wait of the translation head. A 6-bit count
starts at 0 in the cycle a request becomes the translation head, rises in
every cycle in which it is not taken and stops at 32 (``XLAT_AGE``). The head
is aged at 32, and ``xreq_first_o`` is high while it is aged and no data
request of its partition and row that was pushed before it is still queued.
The metadata cache then holds the data head and takes the translation head
in a cycle in which the row of the translation head is free.
For the second condition each translation entry keeps an 8-bit mask of the
data entries that held its partition and row at its push, the mirror of the
4-bit masks. A data request that leaves in the push cycle is left out, a
bit is cleared in every mask when its data request leaves, and a data push
sets no bit, so a slot freed and pushed again in one cycle carries no stale
bit. The data keys are kept beside the data buffer as the translation keys
are. The count and the masks are flops, and ``xreq_first_o`` is their AND
after a 4-way select and an 8-input OR.

Neither hold can wait on the other. A data head held by ``md_req_wait_o``
waits for an older translation request, so the translation head is older
than it and has no older data request of its row queued. A translation head
held by its mask waits for an older data request, which reaches the data
head and is admitted, because no older translation request of its row
remains. Every hold points at an older request, so the holds form no cycle.

Shed requests are counted in ``pmu_o.shed_predict``, ``pmu_o.shed_train``
(member keys) and ``pmu_o.shed_train_new`` (new keys) for both classes, and a
translation request shed by the share also in ``pmu_o.x_share_shed``, which
counts 0 to 2 in a cycle. A shed access still enters the history and the
key list, and a shed new-key training inserts nothing into the filter.
``pmu_o.access`` pulses for a data access and ``pmu_o.x_trained`` for a
translation access. Reset empties both queues and clears the count in
flight.

The assertions below cover the translation queue and the share.

============================ ==================================================
Assertion                    Property
============================ ==================================================
``a_xlat_share_max``         the count in flight is never above 4
``a_xlat_share_next``        pushes and sends of a cycle, less its
                             completions, never take the count above 4
``a_xlat_done_in_flight``    no more requests complete than are in flight
``a_xlat_queue_no_overflow`` the translation queue never takes a request
                             beyond its 4 entries
``a_xlat_queue_in_flight``   every queued translation request is counted in
                             flight
``a_xlat_room``              ``xlat_room_o`` equals the count plus the pushes
                             of the cycle compared with 4, added as integers
``a_xlat_mdpf_room``         a translation metadata prefetch is sent only
                             with ``xlat_room_o`` high
``a_xlat_share_shed``        a request is shed by the share only when the
                             count plus the pushes ahead of it reach 4
``a_data_no_share``          a data access pushes no translation request and
                             sheds nothing by the share
``a_data_valid_at_start``    ``md_req_valid_o`` is high exactly when the data
                             queue count is nonzero
``a_wait_older_xlat``        with a data head, ``md_req_wait_o`` is high
                             exactly when a translation request of its row
                             with an older ``seq`` is queued
``a_wait_xlat_head_first``   while ``md_req_wait_o`` is high, a translation
                             head is presented and no queued data request of
                             its row has an older ``seq``
``a_wait_empty``             ``md_req_wait_o`` is low with the data queue
                             empty
``a_xlat_keys_held``         the kept translation keys number the requests in
                             the translation queue
``a_holds_not_both``         the data head and the translation head are never
                             both held by an older request of the other class
``a_age_idle``               the age count is 0 while no translation head is
                             presented
``a_xlat_held_older_data``   with a translation head, its mask is nonempty
                             exactly when a data request of its row with an
                             older ``seq`` is queued
``a_first_no_pass``          ``xreq_first_o`` is never high while a data
                             request of the head's row with an older ``seq``
                             is queued
``a_data_keys_held``         the kept data keys follow the valid slots of the
                             data buffer
============================ ==================================================

``a_wait_older_xlat``, ``a_wait_xlat_head_first``, ``a_xlat_held_older_data``
and ``a_first_no_pass`` compare ``seq`` modulo 2^16 from the contents of the
two buffers, so they check the masks by a second route. They are compiled
for simulation only, as are ``a_wait_empty`` and the two assertions on the
kept keys.

2.6 Batch triggers
------------------

A batch trigger is decided in stage B and leaves on ``trig_valid_o`` in the
next cycle, from ``trig_valid_q``, for the 16-entry trigger queue of
wry_combine. The combiner gives the count of that queue at the start of
every cycle on ``trig_count_i``, from a flop. The trigger in
``trig_valid_q`` enters the queue at the end of the cycle and is not yet in
that count. A trigger is therefore queued only when the count, plus one
while ``trig_valid_q`` is set, is below 16, and it is shed otherwise. The two
compares (count below 16 and below 15) start from the count flop, and
``trig_valid_q`` only selects one of them, as ``predict_push`` does for the
training room of 2.5.

A shed trigger resets the batch counter as a queued one does, so the next
trigger of the entry falls k accesses later. It leaves ``trig_valid_q`` low
and so takes no place in the next decision. It sets ``shed_batch`` in the
access record and pulses ``pmu_o.shed_batch``, and it is not counted as a
batch. A queued trigger always finds a place, so the queue never overflows,
which ``a_trig_room`` checks. ``a_shed_batch_full`` checks the decision
itself, with the count and ``trig_valid_q`` added as integers rather than
through the two compares. In sampled mode no trigger is made, and the
combiner empties its queue.

2.7 Access record
-----------------

One ``obs_acc`` record is given per access, in event order, in the cycle
after stage B. Its fields are listed below.

================= ==============================================================
Field             Value
================= ==============================================================
``xlat``          class of the access, 1 for translation
``idx``           PC entry index, set × 4 + way
``seq``           sequence number of the access
``filter_clear``  1 on the first access decided after one or more filter
                  clears
``sampled``       1 when the access was processed in sampled mode
``shed_batch``    1 when the access triggered a batch and the trigger was shed
``shed_predict``  1 when the access made a predict and it was shed, by either
                  queue rule, the share or the stamp rule
``shed_train``    1 when the access made a training, of a member or a new key,
                  and it was shed
================= ==============================================================

2.8 Sampled-mode stamps
-----------------------

Every predict of either class carries a 2-bit stamp, and wry_combine
discards a row whose stamp differs from ``stamp_o``. wry_pctab_req counts
the outstanding predicts of each partition and stamp value in 7-bit
counters. A count rises when a
predict is queued and falls when its row leaves the metadata cache
(``pred_done_i``, whether the combiner takes it or sampled mode drops it).
A completed flush or invalidate clears the counts of its partition, because
predicts discarded by its fence return no row and none of its requests
remains when it completes.

Sampled mode makes the stamp due. While it is due, ``stamp_o`` is 0, a value
that no predict carries, so every row in flight is discarded. The first
predict queued after the exit takes the lowest value from 1 to 3 that is not
the current one and has a count of zero in every partition, and that value
becomes the stamp. A row of a predict issued before the most recent entry
therefore never matches, however many entries it stayed outstanding across.
When no value is free the predict is shed and flagged as such in its
``obs_acc`` record. This needs three stamp values held by predicts issued in
three different periods of full mode, so it is rare. The free test reads the
counter flops only and is settled before the filter answer arrives.

2.9 Key-list takes
------------------

Each key-list slot carries a taken flag, so that one key votes with one row.
The flags are flops (64 × 8), cleared by reset. wry_combine reports a row
that merged on ``key_take_valid_i``, with the entry and a mask of the slots
that listed its key on ``key_take_i``, in the cycle after the merge, and the
flags are set at the end of that cycle. ``keys_rd_data_o`` shows a taken
slot as not valid, so a later row of the same key finds its key unlisted and
is stale. The combiner reads no stream of a merged entry for two cycles
after the merge, so the next row of the entry is judged with the flags in
place.

Writing a key into a slot clears its flag, and the write wins over a take of
the same slot in the same cycle. The take names the slots as the merge read
them, a cycle earlier. When the access in stage B wrote one of them in the
merge cycle, the key that the row matched there has already been replaced,
so that slot is dropped from the take. A register of the last key write
(entry and slot) gives this compare. An allocation clears the valid bits and
leaves the flags, because a slot becomes valid again only through a write,
which clears its flag.

The assertions below cover the flags.

======================= =======================================================
Assertion               Property
======================= =======================================================
``a_take_listed``       every slot of a take was valid and not taken in the
                        merge cycle
``a_take_slot``         a take names at least one slot
======================= =======================================================

Two earlier assertions, that a slot written in the cycle before is not taken
and that each valid bit on ``keys_rd_data_o`` is the key-list bit less the
taken flag, restated the flag update and the read mux term for term, so they
could not fail and were removed.

2.10 Hazards and bypasses
-------------------------

The cases in which two operations meet on one piece of state are listed
below with their outcome.

========================================== ====================================
Case                                       Outcome
========================================== ====================================
stage B writes entry X while stage A reads the next access takes the whole ring
X's ring (back-to-back accesses of a PC)   of X from the forward register, not
                                           from the array
stage B updates the set that stage A       stage A takes the way, tag and
matches                                    pseudo-LRU bits of stage B
stream write meets an access of the entry  write first, then the distance
                                           check, then an allocation of that
                                           entry clears the stream flag
``keys_rd_idx_i`` meets a key-list write   the written slot is forwarded, other
of the same entry                          slots are read from their own arrays
key take meets a key write of the same     the write wins, and the slot stays
slot                                       valid with the new key
key take of a slot written in the merge    the slot is dropped from the take
cycle
key take of an entry allocated in the      the flag is set on a slot that is
merge cycle                                not valid, and the next key write
                                           into the slot clears it
translation completion meets a push or a   the completion leaves the count at
shed of the share in its cycle             the edge, so the push or shed is
                                           judged with the count before it
data and translation access with equal     two entries of one set with
PC hash and context                        different tags, as for any two PCs
========================================== ====================================

3. Key filter
=============

wry_keyflt holds two banks of 512 words of 64 bits in wry_ram_1r1w arrays
with a bit write mask. The word-valid bits (2 x 512), the active bank and the
insertion count are flops. A query reads the same word of both banks and the
answer is valid in the next cycle. Filter lookups of wry_pfq share the read
port and are accepted only in cycles without an event query.

Within one cycle the updates are applied in this order:

1. An insertion sets its word's valid bit in the active bank and adds one to
   the count. It writes the three bits through the mask into a valid word, or
   writes the whole word into an invalid one.
2. If the count before the insertion plus one is at least ``FILTER.ROTATE``,
   the other bank's valid bits are cleared, it becomes active and the count
   restarts at 0. A ROTATE of 0 therefore acts as 1.
3. ``clear_i`` clears both banks, selects bank 0 and zeroes the count. An
   insertion in the same cycle is lost.

An answer is built as the word stands at the end of the answer cycle: the
array word, the held insertion of that word, and the insertion, rotation and
clear of the answer cycle. The PC table applies the insertion of one access
in the answer cycle of the next, so the next access sees it through this
last term.

The arrays return garbage when a read meets a write of the same word, and
the inserted word is in general not the one being read. An insertion whose
word is read in its cycle is therefore held in a register of its bank and
written in a later cycle in which the read port is on another word. Each
bank holds one insertion. A second insertion into the held word is merged
with it, and one into another word is written at once, because only one
word is read per cycle. A held insertion into a word that was not valid
keeps its whole-word write, and the answer then ignores the array word.
Rotation drops the held insertion of the bank it clears, and ``clear_i``
drops both. Assertions check that no write meets the read of its word and
that a held word is valid.

``clear_i`` comes from a flop of wry_csr, set in the cycle after a command
completes (the cycle of ``obs_walk_done_o``) or after the APB access cycle of
a write that enables a partition. Because the answer is built after the clear
of the answer cycle, the access in stage B of the PC table in the clear cycle
finds the filter empty, and the insertion of the access before it, which is
applied in that cycle, is lost. The clear thus falls exactly between two
accesses. The PC table takes the same flop on ``flt_clear_i`` and sets
``filter_clear`` in the record of the access in stage B, or, when stage B is
empty, keeps the flag in ``clear_pending_q`` for the next access. Several
clears before one access set the flag once.

4. Unit tests
=============

The tests are SystemVerilog testbenches built with ``verilator --binary
--assert`` on fixed seeds. The models are written from the specification and
from the rules of this document. The ``unit-pctab`` row is from a run of
``make unit-pctab`` after the row order of 2.5 was added, and the
``unit-evin`` row from a run of ``make unit-evin`` after the MMU port was
added. The other rows give the results of the earlier run of ``make
unit-keyflt unit-pctab unit-thr unit-combine``, and those targets were not
run again for this change.

================ ============================================================== ========
Target           Checks                                                         Result
================ ============================================================== ========
``unit-evin``    every output on every cycle against a cycle model of both      12 of 12
                 ports, order and loss scoring of each port, skid fill and
                 drop, pass-through with ready held high, resets in traffic
                 and the first cycle after them; an L2 and an MMU event in
                 one cycle; MMU events at a full translation skid buffer with
                 and without the oldest leaving; bursts of 32 L2 events with
                 MMU events at one per 8 cycles and the 4 waiting events
                 entering in the next 4 cycles; L2 events at one per two
                 cycles with MMU events at one per 8 and one per 2 cycles and
                 no drop; ``XLAT_EN`` cleared and set with events buffered; a
                 fence over buffered MMU events with ``part_busy_o`` low; 60
                 resets with MMU events buffered, each followed by an MMU
                 event that enters in the first cycle
``unit-keyflt``  random queries, filter lookups and insertions of any word,     7 of 7
                 many of them into the word read in the same cycle, at ROTATE
                 1, 37 and 400; a word filled before its bank was cleared; a
                 key that is its own successor; insertions held behind twelve
                 reads of their word and merged; a held whole-word write over
                 stale bits; ``clear_i`` with a same-cycle insertion; a clear
                 that drops a held insertion, then rotation after exactly
                 ROTATE insertions; filter lookups held off by event queries
``unit-pctab``   every request, filter insertion, trigger, access record,       63 of 63
                 stamp, shed pulse, ``pc_state_o``, ``keys_rd_data_o`` and
                 ``ev_ready_o`` on every cycle against a model with the rules
                 of 2.4 to 2.9, at four operating points; a model of the
                 combiner's trigger queue, held at times so that it fills,
                 and a run with a trigger on every access against a queue
                 that drains at half rate, with triggers queued into the last
                 place and shed at 15 and at 16; takes in 30% of cycles, one
                 in ten of several slots, with taken slots read back as not
                 valid, rewritten slots read back as valid, and takes that
                 meet a key write in their own cycle or in their merge
                 cycle; long metadata stalls
                 with shed predicts, member trainings and new-key trainings;
                 sampled mode throughout and with mode changes; queries that
                 see the insertion of the access just before; new keys found
                 no member before their training; rows held across four or
                 more entries never matching the stamp, and predicts shed for
                 want of a stamp; filter clears at one access per cycle and
                 with gaps, with clears that drop the insertion of the
                 access before and several clears before one access; one PC
                 back to back with ready never low; PMU totals, shed
                 batches included; translation accesses alone and beside data
                 accesses of equal PC hash and context, with the translation
                 queue, the count in flight, ``xlat_room_o``, the partitions
                 busy and the class PMU pulses checked on every cycle;
                 completions held so that the share fills, sheds and pushes
                 in cycles with completions, trainings shed behind their own
                 predict, new-key trainings shed by the share, metadata
                 prefetches sent and refused by the room, translation
                 predicts shed for want of a stamp, translation requests
                 admitted only behind an empty data queue, resets with
                 translation requests queued and in flight; a consumer that
                 holds a data head while ``md_req_wait_o`` is high, and a
                 check at every pop that no data request passes an older
                 translation request of its row and, where translation
                 heads are taken only behind an empty or held data queue,
                 none passes an older data request; both classes on one row
                 of each partition, with at least 500 held heads and 200
                 translation heads taken ahead of them
``unit-thr``     417 epochs against the epoch rule table, directed entry after  all
                 two low epochs running, exit at degree 1, the epoch after an
                 exit, decay epoch, clock enables and counter pulses
``unit-combine`` stale-row check against the stamp, with rows met while the     all
                 stamp reads 0 after an exit, among the merge checks of the
                 combiner
================ ============================================================== ========

``unit-pctab`` was also run against a copy of the PC table from before the
row order, with ``md_req_wait_o`` read as 0 in a copy of the testbench. It
failed 3 of 63 checks. The run of both classes on one row found 7,299 data
requests that passed an older translation request of their row, and no head
was held.

``unit-pctab`` was also run against the PC table of the revision before the
batch shed and the taken flags, with the three new ports left open in a
copy of the testbench. It failed 15 of its 41 checks. The trigger, access
record and shed pulse checks each found 26,070 mismatches, one for every
shed, the PMU totals differed in the shed count, and the key-slot check
found 203,016 taken slots read as valid. Four copies of the new PC table,
each with one rule changed, failed as listed below.

============================================ ==================================
Change                                       First failure
============================================ ==================================
take of a slot written in the merge cycle    key-slot check, then
kept                                         ``a_take_listed``
take wins over a key write in its cycle      ``a_written_slot_free`` (since
                                             removed), and ``a_take_listed``
                                             in the present testbench
trigger in ``trig_valid_q`` left out of the  trigger, access record and shed
room                                         pulse checks, then ``a_trig_room``
batch counter not reset by a shed            access record, shed pulse and
                                             trigger checks, then
                                             ``a_trig_room``
============================================ ==================================

The present testbench was also run against seven copies of wry_pctab_req or
wry_pctab, each with one rule of the translation share changed, as listed
below. The first two copies were run with the simulation stopped at the first
assertion error, and the other five to the end.

============================================ ==================================
Change                                       First failure
============================================ ==================================
training share test not moved by the         ``a_xlat_share_next``
predict of the same access
``xlat_room_o`` without the training of the  ``a_xlat_room``
cycle
completions taken from the count in their    access record, PMU pulse and
own cycle                                    translation checks, 6 of 60 failed
metadata prefetch sends left out of the      translation checks, 9 of 60
count                                        failed
shed new-key trainings inserted into the     filter insertion check, then
filter                                       ``a_insert_with_training``, 15 of
                                             60 failed
first request of a translation access        data queue count and request
also pushed into the data queue              checks, 5 of 60 failed
translation predict shed for want of a       PMU pulse check and
stamp counted as shed by the share           ``a_xlat_share_shed``, 2 of 60
                                             failed
============================================ ==================================
