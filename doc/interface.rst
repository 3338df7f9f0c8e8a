==========================================
Wryneck-PF Interface and Method Datasheet
==========================================

1. Overview
===========

Wryneck-PF is a temporal prefetcher for irregular data that sits beside a
shared 2 MB L2. It watches the L2 miss stream, learns per PC which lines follow
sampled key lines, keeps one 64-byte row per key in a metadata table in DRAM
behind a 64 KB on-chip cache, and issues prefetches for the lines that the
recent keys of a PC agree on. The method follows *Exploiting Historical
Context in Irregular Data Prefetching* (sections 5 to 7): sparse key sampling,
fuzzy historical streams, pruning and thinning, and voting by historical
context.

This document specifies what is seen at the ports and registers. Every rule
that decides a prefetch, a row written to memory or a counter is given here,
and the reference model is written from it alone. Where two requests meet on
one resource the outcome is given, or the order is stated to be free.

1.1 Clock and reset
-------------------

The block has one clock, ``clk_i``, shared by every port. The reset ``rst_ni``
is active low and asynchronous. Its release is synchronized inside the block,
so the block leaves reset at the third rising edge after ``rst_ni`` rises,
and from that edge on every port behaves as out of reset. While the
block is in reset:

* ``ev_ready_o`` is low, so no event is accepted;
* ``pf_valid_o``, ``probe_req_valid_o`` and every AXI valid output are low,
  and ``m_axi_bready_o`` and ``m_axi_rready_o`` are low;
* ``pready_o`` is high and the APB port answers every access with
  ``pslverr_o`` high and read data zero;
* ``irq_o`` is low.

A transfer that completes at the third rising edge or earlier still sees the
block in reset. This holds for the APB port as for the others, so an access
phase that completes at that edge is answered with ``pslverr_o`` high and
changes nothing, and the first access answered normally completes at the
fourth edge.

The reset also serves as ARESETn of the metadata AXI port. Integration rules:

* The AXI subordinate must be reset together with the block. Transactions
  outstanding at reset are abandoned by both sides. A memory must apply a
  write only once all of its beats have arrived, so a row in DRAM is never
  torn.
* The L2's prefetch and probe port logic must be reset together with the
  block, discarding credit returns and probe answers that are pending.
  Prefetches outstanding at reset are abandoned, and the L2 frees their
  entries and sends no credit pulse for them. The L2 sends no credit pulse or
  probe answer before the fourth rising edge after ``rst_ni`` rises, and one
  sent at the second edge or earlier is ignored.
* The AXI subordinate must end every read with its last R beat, and every
  write with its B response, at most 4,096 cycles after the first cycle in
  which the transaction's ``m_axi_arvalid_o`` or ``m_axi_awvalid_o`` is
  high. The merge rule of 4.7 needs that bound, although it does not by
  itself keep every predict within the window of 4.7.

1.2 Build options
-----------------

Five features can be left out at build time through parameters of
``wry_top``. Ports and registers are identical in every build, and the
``BUILD`` register reports which features are present.

The build options are listed below.

============  ==========  ================================================
Parameter     BUILD name  Behaviour when the parameter is 0
============  ==========  ================================================
``MDPF_EN``   no_mdpf     no metadata prefetch requests are made
``THIN_EN``   no_thin     no thinning; an over-limit position is pruned
``DECAY_EN``  no_decay    no decay; the row epoch field is written as 0
``PROBE_EN``  no_probe    ``probe_req_valid_o`` is held low
``VOTE_EN``   no_vote     the stream holds the latest merged row only
============  ==========  ================================================

2. Ports
========

All ports are synchronous to ``clk_i``. Valid/ready ports transfer when both
are high at a rising edge. A valid, once raised, is held with stable payload
until the transfer, except where this section says otherwise.

2.1 L2 events
-------------

The L2 sends one event per transfer on the port below.

=================  =====  ===  ==============================================
Signal             Width  Dir  Meaning
=================  =====  ===  ==============================================
``ev_valid_i``     1      in   event valid
``ev_ready_o``     1      out  high whenever the block is out of reset
``ev_i.ev_type``   2      in   0 demand miss, 1 hit on a prefetched line,
                               2 prefetched line evicted unused, 3 reserved
``ev_i.late``      1      in   with type 1, the demand found the prefetch in
                               flight
``ev_i.line``      38     in   line address (physical address bits 43:6)
``ev_i.pc_hash``   16     in   hash of the load PC
``ev_i.part``      2      in   metadata partition
``ev_i.ns``        1      in   1 non-secure, 0 secure
=================  =====  ===  ==============================================

Every transfer is an accepted event. Accepted events are numbered from 0 after
reset, and the low 16 bits of that number are the event's sequence number
``seq``. Every observation record of section 7 that an event causes carries
its ``seq``.

2.2 Prefetch requests
---------------------

================ ===== === ================================================
Signal           Width Dir Meaning
================ ===== === ================================================
``pf_valid_o``   1     out prefetch request valid
``pf_ready_i``   1     in  L2 accepts the request
``pf_o.line``    38    out line to prefetch
``pf_o.part``    2     out partition of the PC that predicted it
``pf_o.ns``      1     out security state of that PC
``pf_credit_i``  1     in  high for one cycle per returned prefetch
================ ===== === ================================================

A request is raised only while the block holds a credit, and each transfer
consumes one. The L2 raises ``pf_credit_i`` for exactly one cycle for every
request it has taken, once it has freed the request's entry, and in no other
cycle. The cycle may come at the earliest after the transfer cycle, and two
returns may come in consecutive cycles.

``pf_valid_o`` may fall without a transfer when the offered line becomes
stale or is dropped by a partition fence or by sampled mode. The line is then
dropped in the cycle in which ``pf_valid_o`` is first low. ``pf_valid_o``
also falls when an ``ISSUE`` write leaves the block no credit, and the line
then stays queued (4.9). A line is never dropped in a cycle in which it is
offered, whatever register write meets it.

2.3 Tag probe
-------------

With the probe built in and enabled (``CTRL.PROBE_EN``), the block asks the
L2 whether a queued line is already present before it issues the line. A
line is probed at most once, and it is issued without a probe only in the
cases that 4.9 gives for a change of ``PROBE_EN``.

===================== ===== === ==========================================
Signal                Width Dir Meaning
===================== ===== === ==========================================
``probe_req_valid_o`` 1     out probe request valid
``probe_req_ready_i`` 1     in  L2 accepts the probe
``probe_req_o``       41    out line, partition and NS, as ``pf_o``
``probe_rsp_valid_i`` 1     in  probe answer valid, one cycle pulse
``probe_rsp_hit_i``   1     in  the line is present or in flight in the L2
===================== ===== === ==========================================

Answers return in request order. A probe is outstanding from the rising
edge at which its request transfers until the rising edge at which its
answer is sampled. For a request that transfers in cycle *h*, the answer
can come in cycle *h* + 1 at the earliest, and any number of cycles later.
At most four probes are outstanding. The L2 must not raise
``probe_rsp_valid_i`` while no probe is outstanding. A request that
transfers in cycle *h* is not yet outstanding in that cycle, so its own
answer must not come in cycle *h*. Such an answer breaks the protocol and is
flagged by an assertion of the block.

The requirements' latency target of 12 cycles from a key event to its first
prefetch holds only under the port conditions below, the first two with
the probe in use:

* ``probe_req_ready_i`` is high in the first cycle of the probe request;
* the answer comes in cycle *h* + 1;
* the block holds a credit when the request is raised;
* ``pf_ready_i`` is high in the first cycle of the request.

2.4 Metadata AXI4 manager
-------------------------

The metadata table is read and written through an AXI4 manager with 44-bit
addresses, 128-bit data and 4-bit IDs. Every transaction is one row: a 4-beat
INCR burst of 16 bytes (``AxLEN`` 3, ``AxSIZE`` 4, ``AxBURST`` 1) at a
64-byte aligned address, with ``AxCACHE`` 0011 and ``AxPROT`` 010. Write
strobes are all ones. ``ARID`` is the miss-handling register index and
``AWID`` is the writeback buffer index. Read beats of different IDs may be
interleaved. ``RRESP`` or ``BRESP`` other than OKAY is a bus error (6.3).

A row occupies 64 bytes in little-endian order: bit *i* of the row is bit
*i* mod 8 of byte *i*/8, and beat *b* carries row bits 128 *b* + 127 down to
128 *b*. The block guarantees:

* at most 16 reads and 8 writes are outstanding;
* at most one read and at most one write of one row are outstanding;
* a read of a row is never issued while a write of that row is outstanding
  (issued on AW and not yet answered on B);
* the address of a row of partition *p* with index *r* is
  ``PART_BASE[p] + 64 * r``;
* out of reset ``m_axi_rready_o`` is high, ``m_axi_bready_o`` is high except
  in a cycle in which a write of a fenced partition is withdrawn before its
  AW valid rises, and the W beats of a write are offered from the cycle in
  which its AW valid rises.

2.5 APB4 completer
------------------

The registers of section 8 are reached through an APB4 completer with a
12-bit byte address and 32-bit data. ``pready_o`` is high in every access
phase, so transfers complete without wait states. ``pstrb_i`` and ``pprot_i``
are ignored, and writes always update whole registers. An access to an
unmapped address, a write to a read-only register, or a write that a register
refuses in its current state completes with ``pslverr_o`` high and changes
nothing. The refusals are those of section 6.4 (partition registers) and of
``CMD`` while a command is in progress.

2.6 Interrupt
-------------

``irq_o`` is a level output, high while any bit of ``IRQ_STATUS`` and the
same bit of ``IRQ_ENABLE`` are both set. A ``WALK_DONE`` bit is set from the
cycle of its ``obs_walk_done_o`` pulse, and a ``BUS_ERR`` bit from the
second cycle after the error response (6.3). A W1C write whose access cycle
is the cycle before that leaves the bit set.

2.7 Observation
---------------

The observation outputs exist for verification and may be left unconnected.
Each record is valid for one cycle. Section 7 gives their use.

===================== ======================================================
Output                Record
===================== ======================================================
``obs_merge_*``       a row returned for a predict was merged or discarded
``obs_batch_*``       a batch left the ranking stage
``obs_pf_*``          the outcome of one line of a batch
``obs_pfdrop_*``      lines of a batch lost at a full input buffer
``obs_upd_*``         the outcome of one training
``obs_acc_*``         the PC table processed an access (mode and shed
                      requests)
``obs_drop_o``        an access was dropped at a full skid buffer
``obs_part_off_o``    per partition, events accepted now are filtered by
                      rule 3 of section 3
``obs_walk_done_o``   per partition, a flush or invalidate of the partition
                      completed and the key filter is cleared in this cycle
``obs_sampled_o``     the block is in sampled mode
``obs_degree_o``      the degree in force
``obs_req_o``         every cycle, the load of the request queue (4.2) and
                      of the trigger queue (4.8)
``obs_mdc_o``         every cycle, the miss registers in use by request kind
                      and what holds the metadata cache lookup
===================== ======================================================

2.8 Test mode
-------------

The scan test input is listed below. It must be tied low in functional
operation.

================= ===== === ================================================
Signal            Width Dir Meaning
================= ===== === ================================================
``scan_mode_i``   1     in  scan test mode, every internal clock gate passes
                            the clock while it is high
================= ===== === ================================================

3. Event intake
===============

Each accepted event is classified by the first rule that applies, in the order
of the table below. Every class has its own PMU counter.

==== ============================================= =========================
Rule Condition                                     Outcome
==== ============================================= =========================
1    type 3                                        filtered, reserved type
2    type 2                                        feedback only
3    ``CTRL.ENABLE`` clear, partition disabled,    filtered, disabled
     or partition fenced (6.2)
4    ``ns`` is 0 and ``CTRL.SECURE_TRAIN`` clear   filtered, secure
5    skid buffer full                              dropped
6    otherwise                                     access, queued for the PC
                                                   table
==== ============================================= =========================

Types 1 and 2 count towards the throttle (5.1) whatever their class. Sampled
mode filters no event. The skid buffer holds 16 accesses. The block never
stalls the L2, so an access that finds it full is dropped. The skid buffer
fills only when accesses arrive faster than the PC table takes them, which
is one per cycle. The PC table never waits for the metadata path (4.2), so
a full skid buffer is not expected in operation, and rule 5 remains as a
safeguard.

Accounting holds at every cycle: accepted events equal accesses processed by
the PC table (``EV_TRAINED``) plus feedback-only events plus filtered and
dropped events plus accesses in flight, where accesses in flight never exceed
24 (the skid buffer and the event pipeline). A shed request (4.2) does not
change this count, because its access is still processed.

4. Method
=========

4.1 Hashes
----------

Every hash below is a fixed function of its inputs. ``L`` is the 38-bit line
address, ``n`` the NS bit and ``p`` the 2-bit partition, and ``^`` is
bitwise XOR.

======================= ==================================================
Hash                    Definition
======================= ==================================================
Row hash (18 bits)      ``L[17:0] ^ {L[26:18], L[35:27]} ^ {15'b0, n, L[37:36]}``
Row index               the low ``PART_CFG.SIZE`` bits of the row hash, upper
                        bits zero
Key tag (20 bits)       ``L[37:18] ^ {L[7:0], L[17:8], n, 1'b1}``
Filter input (41 bits)  ``x = {p, n, L}``
Filter word (9 bits)    ``x[8:0] ^ x[17:9] ^ x[26:18] ^ x[35:27] ^ {4'b0, x[40:36]}``
Filter bit 0 (6 bits)   ``x[5:0] ^ x[23:18] ^ x[40:35]``
Filter bit 1 (6 bits)   ``x[11:6] ^ x[29:24] ^ {x[34:30], x[17]}``
Filter bit 2 (6 bits)   ``x[17:12] ^ x[35:30] ^ x[10:5]``
Sample class (3 bits)   ``L[2:0] ^ L[8:6] ^ L[14:12] ^ L[20:18] ^ L[26:24] ^ L[32:30]``;
                        ``L`` is in the sampled class when it is 0
PC set (4 bits)         ``pc_hash[3:0]``
PC tag (15 bits)        ``{pc_hash[15:4], p, n}``
======================= ==================================================

4.2 PC table
------------

The PC table has 16 sets of 4 ways. An access looks up its set with its PC
tag. On a miss, the first invalid way (lowest index) is allocated, or else the
tree pseudo-LRU victim. The tree has a root bit *b0* and leaf bits *b1* (ways
0 and 1) and *b2* (ways 2 and 3), all zero after reset. The victim is way
*b1* when *b0* is 0 and way 2 + *b2* when *b0* is 1. Every access, hit or
allocation, to way *w* sets *b0* to 1 and *b1* to the inverse of bit 0 of *w*
when *w* < 2, and sets *b0* to 0 and *b2* to the inverse of bit 0 of *w*
otherwise. Allocation empties the entry's history, key list and stream, and
sets its access counter, sparsity counter and batch counter to zero. Entry
valid bits are cleared by reset.

Each entry counts its accesses. The access being processed has the index
*i* equal to the number of earlier accesses of the entry since allocation.
After the access, the counter *A* is *i* + 1. Access indices are compared
modulo 256.

An access of line ``L`` to an entry is processed in these steps:

1. **Key decision.** ``L`` is a member when the key filter (4.3) holds it. A
   member is a key and resets the sparsity counter to 0. Otherwise the
   counter advances by one, and when it is S or more the counter resets to
   0 and ``L`` becomes a new key. In sampled mode a non-member outside the
   sampled class (4.1) is not made a key, although the counter resets as
   usual, while a member is a key in either mode. A member key is not new. A new key is not inserted into the filter here but
   when its training enters the queue (step 4), so until then the line is a
   key only in this entry's history and every access to it, from any PC,
   finds it a non-member.
2. **History.** ``L``, its key flag and its new flag are recorded at index
   *i*. A key is also recorded in the entry's key list, which holds the last
   8 keys as (line, index) pairs.
3. **Predict.** In full mode, a key issues a predict of its row.
4. **Training.** If the entry has had at least H accesses before this one
   since allocation (judged on the true count, not modulo 256) and the
   access at index *i* − H was a key, that
   key issues a training with successors ``s[1..H]``, the lines at indices
   *i* − H + 1 to *i*, when access *i* is processed in full mode, when the
   key was new, or when the key's line is in the sampled class. It carries
   the new flag that the key was given at its own decision. A key made new
   in full mode is therefore trained whatever the mode is by then. When the
   training of a new key enters the queue, the key's line is inserted into
   the filter, as an insertion of access *i*. A shed training inserts
   nothing. A new key that never reaches age H on its entry, because the
   entry is reallocated or a ``METHOD`` write changes H first, is never
   trained, never inserted and not counted as shed.
5. **Batch trigger.** In full mode, the batch counter advances by one, and
   when it is k or more a batch is triggered (4.8) and the counter resets.
   In sampled mode the counter keeps its value. The trigger is shed when the
   trigger queue of the combiner has no room for it (4.8). A shed trigger
   still resets the counter, but no batch follows.

The predict of an access is ordered before its training. Every request
carries the ``seq`` and the stamped decay epoch of the access that issued it.
The PC entry index reported in observation records is the set times 4 plus
the way. Sampled mode is judged when the PC table processes the access, not
when the event is accepted, and the ``obs_acc`` record of the access reports
the mode it was processed in.

The PC table never waits for the metadata cache. Requests pass to the
metadata cache through a queue of 8 entries, which takes up to two requests
per cycle and gives at most one per cycle to the metadata cache. Requests of
one cycle are pushed in event order, the predict of an access ahead of its
training. The free entries *f* are counted at the start of the cycle, before
the head leaves, so an entry that the head leaves in a cycle is free only
from the next cycle on. Each request sees *f* less the requests pushed ahead
of it in the same cycle, so a training whose predict was queued in the same
cycle sees *f* − 1. The table below gives when a request is queued, in terms
of the free entries it sees. A request that is not queued is shed.

============================ ==================================================
Request                      Queued when it sees
============================ ==================================================
predict                      at least 1 free entry, unless the rule of 5.2
                             sheds it
training, member or new key  at least 2 free entries
============================ ==================================================

A predict is thus shed for one of two causes. Either no entry is free, or it
is made after a sampled-mode exit while predicts of earlier periods of full
mode are still outstanding (5.2). A training can be queued after the predict
of its access was shed only in the second case, because a full queue leaves
no room for it. The last entry is left to predicts. On a walk bound by
metadata reads the queue stays nearly full while its head waits for a miss
register. A predict of a key brings the key's row on chip, where the
training of the same key finds it H accesses later, while a training whose
predict was shed needs a DRAM read of its own. Keeping the predicts
therefore gives more useful row reads from the same miss registers. On a
cold walk of that kind, where every key is new, the queue seldom has room
for a training, so almost every new-key training is shed and few keys enter
the filter.

With rows on chip at the default H 4 and S 4, a burst of 32 events at one
per cycle leaves the queue below the training limit, so nothing is shed
(6.1.2 gives the load that ``perf_throughput`` measures). The intake target
of no drop and no shed in such bursts is stated at this default point only.
Closer keys break this. At S 1 every access is a key, so once a loop is
learned each access of a burst pushes a predict and a training while the
lookup takes one request per cycle. The queue reaches the training limit at
the sixth access, and every later training of the burst is shed although its
row is on chip. Many PCs with cached rows that reach a key in the same burst
give the same result, and a row-update write that takes the data-array port
makes the sheds start earlier. Later in such a burst the lookup also waits
for room in the row output to the combiner, so the queue fills and predicts
are shed as well, with every row on chip. The number shed depends on how
long the combiner holds its input, at most 16 cycles a row (4.8), and is not
bounded here.

Metadata prefetches do not use this queue. The access of a shed request still
enters the history. A shed predict gives no merge and no merge batch, a shed
training leaves the row as it was, and a shed new-key training inserts
nothing into the filter, so no line ever becomes a member without its
training. Which requests are shed depends on memory timing and is reported in
the ``obs_acc`` record of the access. Shed requests are counted in
``SHED_PREDICT``, ``SHED_TRAIN`` (member keys) and ``SHED_TRAIN_NEW`` (new
keys), and not in ``PREDICTS`` or ``TRAININGS``.

4.3 Key filter
--------------

The filter has two banks of 512 words of 64 bits. A line is a member when the
three filter bits of its hash are set in its filter word in either bank. An
insertion sets the three bits in the active bank. Each word has a valid flag,
and an invalid word reads as zero. After an insertion that brings the active
bank's insertion count to ``FILTER.ROTATE`` or more, the other bank is cleared, made
active, and its count starts at zero. Reset, the re-enabling of a partition
and the completion of a flush or an invalidate command clear both banks and
make bank 0 active. The flush clears them so that a new key whose training
its fence discarded does not stay a member with a row that can never be
trained. Insertions are made when new-key trainings enter the request queue
(4.2) and count towards rotation as they are made. A query sees every
insertion made by earlier accesses, including one made by the access just
before it.

A clear takes effect at the key decision (4.2, step 1), between two accesses
in event order. The first access decided after one or more clears finds both
banks empty, bank 0 active and the insertion count at zero. Neither it nor
any later access sees an insertion made by an access decided before the
clear, even one that had not yet reached the banks. The ``obs_acc`` record of
that first access carries the filter-clear flag, and any number of clears
since the previous access give a single flag. Reset empties the banks as a
clear does but raises no flag, so the first access after reset is flagged
only for a clear made after reset, such as the write that enabled its
partition. An insertion made by the flagged access itself is the first one
counted in the cleared bank 0. Section 7 gives the cycle from which the flag
is due.

4.4 Rows
--------

A row is one 64-byte line, laid out from bit 0 upward as below.

================== ======= =============================================
Field              Bits    Meaning
================== ======= =============================================
entry[j].line      38      successor line, entry *j* = 0 to 10
entry[j].pos       3       relative position minus one
entry[j].conf      3       confidence, 0 marks an empty entry
key_tag            20      key tag of the row's key
epoch              4       low 4 bits of the decay epoch of the last write
reserved           4       written as 0, ignored on read
================== ======= =============================================

Entry *j* occupies bits 44 *j* to 44 *j* + 43, with ``line`` in the low 38
bits, then ``pos``, then ``conf``. ``key_tag`` starts at bit 484, ``epoch`` at
bit 504 and ``reserved`` at bit 508.

A key's row is identified by its partition and row index. Keys that hash to
the same row share it, and the key tag tells them apart. Software must fill a
partition's region with zeros before enabling it.

Every request to a row is applied in event order. A predict sees exactly the
trainings issued by earlier accesses, whatever the cache state or memory
timing.

4.5 Decay
---------

Let *e* be the stamped decay epoch of a request and *r* the epoch field of the
stored row. The elapsed count is (*e* − *r*) mod 16, and every confidence of
the row is shifted right by the elapsed count (to zero from 3 on). A row
untouched for a multiple of 16 decay epochs therefore looks fresh. Without
decay the elapsed count is always 0.

4.6 Training
------------

A training of key ``K`` (tag *t*, new flag, stamped epoch *e*, successors
``s[1..H]``) is applied to the stored row *R* in these steps:

1. **Decay.** *D* is *R* decayed to *e*.
2. **Tag check.** For a new key whose tag differs from *R*'s, *D* becomes a
   row whose entries are all zero, with key tag *t*. For a member key, a row whose tag differs, or
   whose stored entries (before decay) all have confidence 0, is left
   unchanged and the training is discarded.
3. **Insert or increment.** For each position *q* = 1 to H in order, with
   line ``s[q]``: if an entry holds that line at that position with nonzero
   confidence, its confidence rises by one, saturating at 7 (the entry with
   the lowest index, should a row read from memory hold two). Otherwise the
   line is inserted at confidence 1, as follows.
4. **Thin.** An insertion is over the limit when its position already holds
   ``METHOD.PRUNE_LIMIT`` or more entries, and finds no room when every entry
   is in use. In either case, with thinning built in, every entry of the row
   whose confidence *c* satisfies 8 *c* < ``METHOD.THIN_FRAC`` × *peak* is
   emptied first, where *peak* is the largest confidence in the row at that
   moment. Emptying an entry clears its confidence only, and its line and
   position bits stay as they were.
5. **Prune.** If the position still holds ``PRUNE_LIMIT`` or more entries,
   all of them are emptied and the line is not inserted. Otherwise, if no
   entry is empty, the insertion is dropped and counted. Otherwise the line
   takes the empty entry with the lowest index.

The result takes epoch *e* (0 without decay). It is written back, and the row
becomes dirty, exactly when it differs from the stored row in any bit. A
training that was not discarded is a *match* when every successor was found
at its position in step 3.

4.7 Vote
--------

Each PC entry holds a running stream of up to 24 candidates. A candidate has a
line, a current position, a summed confidence (6 bits, saturating at 63) and a
context count (4 bits, saturating at 15). The current position of every
candidate falls by one with each access of the PC, and a candidate whose
position falls below 1 is removed. Sampled mode entry empties every stream.

A predict returns the decayed row to the PC entry that issued it. The row is
merged only if the entry has not been reallocated since and its key list
still holds the key with the same index; otherwise it is stale. A
reallocation is recognized in every row that is judged at the combiner
within 2^20 cycles of the push of its predict into a request queue. The
memory latency rule of 1.1 bounds each read and write, and the metadata
cache releases its fill register within a bounded time of each fill's
install. A fill from memory is loaded only after every pending fill from
the writeback buffer, however, and no limit on those has been shown, so no
derivation yet keeps a data or translation predict in flight for less than
2^20 cycles (Wryneck-PF Translation Prefetching Specification, section 5).
Key indices
and access counters are held modulo 256, so a listed key of the same line
whose index is congruent to *i* modulo 256 counts as the key. A row that
returns 256 or more accesses of its PC after its predict can thus merge into
a later key of the same line, at that key's age. The model follows this
rule, and ``replay_slow_fill`` reaches it. A row whose
key tag differs from the key's is not merged (tag miss). When the merge
happens the key's age *a* is *A* − 1 − *i*, where *i* is the key's index and
*A* the entry's counter at that moment. A row that hits in the metadata cache
merges at age 0 unless later accesses of the same PC have already passed the
PC table. A row that comes from DRAM merges at the age reached when it
returns.

Each slot of the key list takes at most one row. A row matches the slots
that hold its key's line at an index congruent to its key's index and have
not taken a row. It is stale when it matches none, and a row that merges
(outcome 0) takes every slot it matches, so a key votes with one row only.
Stale rows and tag misses take nothing. A key written into a slot frees the
slot again. The first row to merge is thus the one that counts, whichever of
the two predicts issued it.

Row entries are applied in index order. An entry with confidence *c* > 0 and
position *p* (the ``pos`` field plus one) contributes when *p* ≤ H and
*q* = *p* − *a* ≥ 1. If a candidate with the same line has current position
*q*, its confidence rises by *c* and its context by one. Otherwise a new
candidate with confidence *c* and context 1 is created at position *q*.
Without voting, the stream is first emptied, so it holds only this row's
contributions. The parameters H, k, the ordering and the degree in force when
a merge or a batch is computed are the ones that apply to it. A batch is
ranked three cycles before its ``obs_batch`` record, so it takes the degree
that ``obs_degree_o`` showed three cycles before the record.

The stream is an ordered list of slots. Merging keeps the stream's surviving
candidates in their slot order and appends each new candidate after them, in
row entry order. After every merge the stream is
stored in the active ordering (4.8) of the merge output, and when more than
24 candidates remain only the 24 first are kept. Slot order after a merge is
therefore the active ordering of the merge output, whatever its length. Removing expired candidates and the fall of positions with each
access keep the order of the rest.

4.8 Batch selection
-------------------

A batch is formed after every merge that was not stale or a tag miss, and
when the batch counter of 4.2 reaches k. A merge batch leaves the batch
counter as it is, so trigger batches fall on every k-th access of the PC, as
in the thesis (section 7.2). A batch pools the candidates at current positions 1 to k.
Candidates of one line are combined into one, with their confidences summed
(saturating at 63), the largest context and the nearest position. The pool is
ordered by these keys, first to last:

* ``CTRL.ORDER_CTX`` = 0: higher confidence, then higher context;
* ``CTRL.ORDER_CTX`` = 1: higher context, then higher confidence;
* then nearer position, then earlier slot.

Slot order is that of 4.7: the stream's slots first, then a merged row's new
candidates in entry order. A combined candidate takes the slot of its copy
at the nearest position. Every comparison is therefore over 14 bits of
confidence, context and position, and never needs the line address.

The combiner reads one stream per cycle, for a returned row or for a batch
trigger. Triggers wait in a queue of 16. Rows go first, so the merge batch
of a key whose row is on chip is not held up by triggers, except while 12 or
more triggers wait or the oldest has waited 32 cycles. A row that has waited
8 cycles at the combiner's input goes ahead of every trigger. It can then
still wait for a stream write of its own PC entry and for a row taken before
it, so a row offered to the combiner is taken within 16 cycles, and the
metadata cache never waits on it longer. The PC table sheds a trigger (4.2)
when the queue is full, that is, when the triggers waiting at the start of
the cycle of its decision and a trigger queued in the cycle before add up to
16. A shed trigger is not queued, so it does not count for the next
decision. With k 1 and more than one event per two cycles, triggers and rows
together can need more than one stream read per cycle, and triggers are then
shed. Shed triggers are counted in ``SHED_BATCH`` and reported in the
``obs_acc`` record of the access. At the default operating point nothing is
shed. Entering sampled mode empties the trigger queue (5.2).

The first k × l lines of the ordering form the batch, where l is the degree in
force (5.1). A merge batch pools from the stream as merged, before the cut to
24 candidates. A trigger batch pools at the access count of its record, from
the stream as left by every merge of its PC entry reported on ``obs_merge``
before the batch record and by none reported after it. A batch is emitted
even when it is empty. Its first line is
``line[0]`` of the record. A trigger batch whose PC entry has been
reallocated before it pools is dropped without a record, because the
allocation emptied the stream.

4.9 Issue
---------

The issue stage handles up to four lines per cycle and issues at most one
prefetch per cycle. Four lines per cycle is the largest batch at the default
batch size and degree, and at most one batch appears per cycle, so at the
defaults no line is ever lost at the input buffer, whatever the event rate.

**Input buffer.** The lines of a batch enter an input buffer of 32 lines in
batch order. In every cycle the stage handles up to four lines, taking the
buffered lines first and then the lines of the batch that appears on
``obs_batch`` in that cycle. A line can therefore be handled in the cycle its
batch appears, and one cycle can handle lines of two batches. Lines that are
not handled wait in the buffer. Let *B* be the number of lines in the buffer at the start of a
cycle (0 after reset) and *n* the number of lines of the batch in that cycle
(0 when there is none). Then:

* max(0, *B* + *n* − 36) lines of the batch, its lowest-ranked ones, are
  lost as queue full;
* the buffer holds min(32, max(0, *B* + *n* − 4)) lines at the start of the
  next cycle.

The rule depends on nothing but the batches, so the loss of every batch
follows from the cycles and sizes of the batches on ``obs_batch``.
``obs_pfdrop_count_o`` reports the loss in the cycle the batch appears, and
lost lines have no ``obs_pf`` record. Batches that supply more than four
lines per cycle, which is possible only above the default batch size and
degree, fill the buffer, and once it is full the lines above that rate are
lost. With k = 4 and l = 4, a batch of 16 lines in every cycle loses 4 lines
of the third batch and 12 lines of every later one.

**Line check.** The lines handled in a cycle are checked in the order they
were taken, against the recent filter and the issue queue as they were at
the start of the cycle. A line leaving the queue in that cycle therefore
still counts as queued, and makes no room until the next cycle. Each line
takes the first outcome that applies:

1. Flushed, when the line is handled in sampled mode or waited in the input
   buffer during a cycle of sampled mode. Sampled mode holds in a cycle
   exactly when ``obs_sampled_o`` is high in it.
2. Recent, when the same line, partition and NS are held in the recent
   filter, in the issue queue, or in a line enqueued earlier in the same
   cycle.
3. Queue full, when the queued lines plus the lines enqueued earlier in the
   same cycle number 16.
4. Otherwise the line is enqueued at the tail of the 16-entry issue queue.

The recent filter holds the last issued lines in the organisation below.

=============== ==============================================================
Property        Value
=============== ==============================================================
Entries         64, as 16 sets of 4 ways
Set index       ``L[3:0] ^ L[7:4] ^ L[11:8] ^ L[15:12]``
Match           line, partition and NS all equal
Insertion       every issued line, into its set, from the cycle after issue
Replacement     the oldest line of the set (first in, first out per set)
Reset           empty
=============== ==============================================================

An issued line leaves the queue and enters the recent filter at the same
clock edge, so the recent check never misses it.

**Queue.** While the probe is in use (built in and ``PROBE_EN`` set), queued
lines are probed in queue order. How far ahead of the head a line is probed
is free. A hit drops the line. A line
is issued from the head of the queue once its probe has missed, or at once
without the probe, and only while the block holds a credit. A line offered on
``pf_valid_o`` in the cycle after the access cycle of a ``CTRL`` write that
sets ``PROBE_EN`` stays offered, and is issued without a probe if it is
taken. Every other line that is still queued unprobed when ``PROBE_EN`` is
set is probed before it is offered.

A write that clears ``PROBE_EN`` in access cycle *a* stops new probe
requests, and the last one can be raised in cycle *a* + 1. A raised request
is held until its handshake. Every probe whose request transfers, before or
after the clear, is outstanding until its answer, and the answer applies as
usual, so a hit drops the line and a miss lets it be issued. A line whose
probe request was raised is not offered before its answer. Lines still queued unprobed can be offered
without a probe from cycle *a* + 2 on. When ``PROBE_EN`` is set again, a
line whose probe request was raised is not probed again, and the lines
still unprobed are probed before they are offered.

**Credits.** A prefetch is outstanding from its transfer until a
``pf_credit_i`` return. The count of outstanding prefetches in a cycle takes
the transfers and returns of earlier cycles, and a return while none is
outstanding is ignored. The block holds a credit while the prefetches
outstanding are fewer than the ``CREDITS`` value in force, and every transfer
is made under that condition. An ``ISSUE`` write that leaves ``CREDITS``
unchanged therefore changes nothing of the credits held. A new ``CREDITS``
value is in force from the cycle after the access cycle of its write, and a
transfer in the access cycle itself is judged by the old value.

Raising ``CREDITS`` lets requests be offered again once the register holds
the new value. Lowering it below the prefetches outstanding cannot recall
them, so the L2 may hold up to the largest ``CREDITS`` value in force since
its oldest outstanding prefetch was transferred, and no request is offered
until the count falls below the new value. A request offered when a write
leaves no credit is withdrawn in the cycle after the access cycle, so
``pf_valid_o`` falls without a transfer even if it was held. The withdrawal
itself drops nothing. The line stays at the head and is offered again after
the block holds a credit, unless it has become stale, been flushed or been
hit by its probe by then. A line that is stale in the cycle after the
withdrawal, or whose fence or sampled mode begins in the withdrawal cycle,
is dropped in the cycle after the withdrawal, which is the cycle of its drop
without the withdrawal (2.2). A withdrawn line that was never probed is
probed before it is offered again while the probe is in use (built in and
``PROBE_EN`` set). In a block built without the probe it is offered again
unprobed, whatever ``PROBE_EN`` reads. Credit returns are counted on the
free-running
clock, also while the clock of the issue queue is stopped.

A line handled in cycle *c* is stale from cycle *c* + 1 + ``STALE_LIMIT`` on,
and can be issued up to cycle *c* + ``STALE_LIMIT``. A stale line is dropped
as stale when it is at the head, and ``ISSUE.STALE_LIMIT`` 0 disables the
limit. Staleness in a cycle is judged by the limit held in the cycle before,
so a new limit applies from the second cycle after the access cycle of its
write. A line offered when the limit is lowered therefore stays offered, and
can be issued, in the cycle after the access cycle, unless it is stale by the
old limit in that cycle or withdrawn for want of a credit. If it is stale by
the new limit, ``pf_valid_o`` falls and the line is dropped in the cycle
after that. The age of a queued line saturates at 255 cycles, so a limit
written while it waits is judged against its whole wait.

Sampled mode entry drops every queued line as flushed. A queued line whose
partition is fenced in any cycle while it waits is dropped as flushed when it
reaches the head. A line already offered on ``pf_valid_o`` is an exception,
because a line is never dropped in a cycle in which it is offered. A fence or
a sampled-mode entry applies to it from the next cycle, so it is issued if it
is still offered and ``pf_ready_i`` is high in the cycle the fence or sampled
mode begins, and is dropped as flushed otherwise. A head line that is dropped takes the first of
probe hit, flushed and stale that applies. One line at most leaves the head
per cycle.

**Observation.** ``obs_pf_o`` carries five records, each with its own valid
bit, and ``obs_pf_valid_o`` is high when any of them is valid. The records
of a cycle describe the work of the previous cycle and apply in record
order, as listed below.

====== ========================================================================
Record Content
====== ========================================================================
0 to 3 the *j*-th line handled, valid only when it was dropped (recent, queue
       full or flushed); an enqueued line has no record here
4      the line that left the head of the queue (issued, probe hit, stale or
       flushed)
====== ========================================================================

Each record is 61 bits wide, with ``outcome`` in bits 2:0, ``seq`` in bits
18:3, the line, partition and NS in bits 59:19 as in ``pf_o``, and ``valid``
in bit 60. Record *r* occupies bits 61 *r* to 61 *r* + 60 of ``obs_pf_o``.
The lines of one cycle that are not dropped enter the queue in handling
order.

**Metadata prefetch.** With metadata prefetching built in and enabled
(``CTRL.MDPF_EN``), every issued line is looked up in the key filter in the
filter's idle cycles. A member issues a metadata prefetch of its row, which
reads the row into the metadata cache without merging it. Lookups wait in
issue order in a queue of four entries. An issued line whose partition is
disabled or fenced in its issue cycle gets no lookup and is not counted.
The issue of a prefetch never waits for the lookup queue, so a lookup is
dropped without a query in any of these cases:

* its line is issued while all four entries are taken and none leaves in
  that cycle;
* its partition is disabled or fenced while it is at the head of the queue;
* it has waited ``ISSUE.MDPF_WAIT`` cycles.

Each dropped lookup is counted once in ``MDPF_DROP_WAIT``. A metadata
prefetch that finds fewer than four free miss registers is dropped and
counted in ``MDPF_DROP_MSHR``. A metadata prefetch of a partition that is
disabled or fenced when its lookup is made is never sent, and one whose
partition is fenced by the time it reaches the metadata cache is discarded
as fenced (``FENCED_DISCARD``), so no row of a partition is read while its
mapping may change. A lookup is made in the cycle the key filter takes its
query. A metadata prefetch whose partition is disabled after its lookup and
before the metadata cache takes it is never sent, even when the partition is
enabled again in between. This discard is not counted, and it comes before
the fence and the translation share, so the prefetch is counted neither in
``FENCED_DISCARD`` nor in ``XLAT_SHARE_SHED``, also when its partition is
fenced as well or the share is full in the cycle its partition is disabled.
A member answer of a disabled partition and a non-member answer are not
counted either, so no sum of the metadata prefetch counters equals the
number of lookups.

Metadata prefetches wait in issue order in a queue of two entries until the
metadata cache takes them, without a time limit, because the cache serves
the requests of the PC table first. While both entries are taken no query
is made, and waiting lookups expire after ``ISSUE.MDPF_WAIT`` cycles. A
prefetch that waits here is not yet in flight, so a partition command does
not wait for it (6.2).

A write that clears ``MDPF_EN`` stops the lookups of the lines issued after
its access cycle. Lookups already queued are still made, dropped or expired,
and their metadata prefetches are sent, as with ``MDPF_EN`` set. In sampled
mode a translation line taken by the MMU gets no lookup, but a data line
issued in the first cycle of sampled mode does, so metadata prefetches can
be sent in sampled mode (5.2).

5. Throttling and power
=======================

5.1 Epochs and degree
---------------------

An epoch is ``EPOCH_LEN`` accepted events. During an epoch the block counts
issued prefetches, useful prefetches (type 1 events), late prefetches (type 1
events with ``late``), unused prefetches (type 2 events), trainings that were
not discarded, and matches among them. An epoch of full mode is *low* when
trainings > 0 and 8 × matches < MATCH_LOW × trainings, or when useful +
unused > 0, 8 × useful < ACC_LOW × (useful + unused) and the degree in force
is 1. An epoch of full mode is *very low* when trainings > 0 and 32 ×
matches < MATCH_LOW × trainings, a quarter of the low rate. An epoch of
sampled mode is never low or very low, and neither is the first epoch of
full mode after an exit. A single very low epoch is enough to enter sampled
mode, so an uncorrelated phase that starts within an epoch enters it at the
end of the next epoch at the latest, while a merely low match rate must
last two epochs. At the end of each epoch, with ``CTRL.THROTTLE_EN`` set,
the block applies the first rule that holds:

======= ===================================================== =================
Mode    Condition                                             Action
======= ===================================================== =================
full    this epoch is very low, or this epoch and the one     enter sampled mode
        before it are low
full    useful + unused > 0 and 8 × useful < ACC_LOW ×        halve the degree,
        (useful + unused)                                     down to 1
full    otherwise                                             double the degree,
                                                              up to
                                                              ``METHOD.DEGREE``
sampled trainings > 0 and 8 × matches ≥ MATCH_HIGH ×          full mode at
        trainings                                             degree 1
======= ===================================================== =================

A training counts in the epoch that is open in the cycle of its ``obs_upd``
record, and the cycle that accepts the event ending an epoch still belongs to
that epoch. The mode that an epoch end gives applies to every access whose
``obs_acc`` record is given 6 cycles or more after the acceptance of the event
that ended the epoch, and to no access whose record is given earlier.

The degree in force starts at ``METHOD.DEGREE`` and is reloaded by every
accepted write of ``METHOD``, also one that leaves ``DEGREE`` unchanged. The decay epoch is the number of completed epochs
shifted right by ``DECAY.SHIFT``, and its low four bits are stamped on every
accepted event. The event that completes an epoch is stamped with the epoch
it completes. A ``DECAY`` write changes the stamp of events accepted from the
second cycle after its access cycle. An ``EPOCH_LEN`` write at or below the
count of the open epoch ends that epoch with the next accepted event.

5.2 Sampled mode
----------------

Sampled mode trains one key class in eight and makes no predict, batch or
prefetch. Every access still enters its PC's history and the key decision
(4.2), so a sampled training sees the lines that really followed its key, and
the same keys are sampled on every pass of a loop. A data training that
misses the metadata cache in sampled mode is written around the data array
under the conditions of 6.1 and then makes no data-array access. A training
that hits costs what it costs in full mode, a translation training is
installed as in full mode, and sampled mode has no predict reads. On an
uncorrelated trace whose key lines spread evenly over the eight classes and
whose sampled-class rows miss the cache as often as the others, data-array
accesses therefore fall at least eightfold, also at one event per two cycles
with rows off chip, where full mode is held to the rate of its miss registers
and sheds most of its predicts and trainings. Sampled-class rows that stay
cached, and translation traffic, cut the saving. The Wryneck-PF Top-Level
Verification document, section 8, gives the measured figures.

A correlated workload that starts from reset looks uncorrelated on its first
pass, because every key is new. Its second pass shows matches and returns
the block to full mode, and from its third pass it stays there.

Entering sampled mode drops every queued prefetch and every waiting batch
trigger and empties every stream, and rows that return for predicts are
discarded without an observation record. A line already offered on
``pf_valid_o`` is the exception of 4.9. Key lookups and metadata prefetches
already queued in the issue stage, and the lookup of a line issued in the
first cycle of sampled mode, still complete, so a metadata prefetch can be
sent in sampled mode. Merges and batches in flight are
discarded, so a trigger whose batch record has not appeared by the cycle in
which ``obs_sampled_o`` rises gives no batch. The row of a predict
issued before the most recent entry into sampled mode is also discarded
without a record when it returns after the block has left sampled mode
again, however many entries into sampled mode it stayed outstanding
across. To keep this exact, each period of full mode that queues a predict
takes a period stamp of its own. Three stamps exist. The first predict queued
after an exit takes a stamp that differs from the stamp of the last period
and that no outstanding predict carries. When every stamp is in use, which
needs outstanding predicts of two earlier periods besides the last one, the
predict is shed, reported and counted as a shed predict (4.2), and the next
predict tries again. The clocks of the
prediction units stop once their pipelines are empty, the clock of the issue
queue once no probe is outstanding (credit returns are counted on the
free-running clock), and the metadata data arrays are held in
light sleep while idle.

6. Metadata memory
==================

6.1 Cache
---------

The metadata cache holds 1,024 rows in 128 sets of 8 ways. Its set index is
the low 7 bits of the row index, and a way holds the partition and the upper
row-index bits. Beside them each way keeps the row's key tag and a live flag,
which is set when any entry of the stored row has a nonzero confidence, so a
request whose key does not own the cached row (4.6) is settled without a
data-array read. Misses allocate a way chosen by pseudo-LRU, among the clean
ways while the writeback buffer is full. A dirty victim is written back, and
a clean one is dropped. Sixteen misses can be outstanding,
at most one per row. A miss on a row that is still waiting in the writeback
buffer is served from the buffer without a DRAM read. Which rows are cached at
a given time is not specified, and neither is the order of reads and writes
of different rows on the AXI port.

A training that misses, or that finds a fill of its row outstanding, is
applied to the fill data before the row is written to the data array, so a
missed row is written once, already trained. Further trainings that wait on
the same fill follow in order. Once the row is installed, or the fill is
discarded, no further request joins the miss register. A request of the row
that arrives later, of any kind, waits at admission, with every request
behind it, until the requests that joined have been answered, and then looks
the row up as a new access (a hit, or a miss of a discarded fill).

A fill is *written around* the data array when all of the following hold in
the cycle in which it enters the lookup stage:

* ``obs_sampled_o`` is high;
* its miss register was allocated by a data training, and no other request
  has joined that miss register;
* the row is read from DRAM, not from the writeback buffer;
* a writeback entry is free;
* its set has a way that is neither dirty nor held by an update in flight.

Every other fill is installed as in full mode. This includes a fill whose
miss register was allocated by a metadata prefetch and joined by one data
training, and a fill that meets the conditions only in a later cycle while it
waits in the lookup stage. A written-around fill takes the way above as the
training's slot, invalidates it (so a set gives up at most one clean row in
this way) and writes neither tag nor data. A request of the row that joins
the miss register before the trained row leaves the row update waits, and the
trained row is then installed, dirty if it changed, and not written.
Otherwise a changed row takes the free writeback entry in the cycle in which
the miss register is freed, so a later request of the row finds it there, and
an unchanged row is neither installed nor written. A predict that waited on
the fill ahead of every training takes the fill data as it arrived, and a
later one takes the row with the earlier trainings applied. A request of a
row with a training still waiting or in the row update is never answered from
the key tag and live flag as they stood before that training, nor from data
that lack it. ``DATA_ACCESS`` counts one access per row read or written in
the data array, so a missed row that is trained on its way in costs one
write, and one that is not installed costs none.

The ordering rules below keep every read of a row behind the trainings that
entered before it, and were found necessary by model checking:

* The request that allocated a miss register, and predicts that arrived
  before any training of the row, take the fill data directly. Trainings
  that wait on the fill are applied to it in order, as above. Every other
  request of that row waits for the fill and is replayed in order behind
  those trainings.
* A request whose row has a replay pending or in the lookup stages waits
  behind it, and a metadata prefetch in that case is dropped.
* A training entering the row update takes the result of an update of the
  same row that is still being written, not only of one in flight.
* A row with a request waiting on it is never chosen as a victim and is left
  by the flush walker until the request is served.
* A row filled from the writeback buffer is installed clean unless a
  training changed it on its way in, in which case it is installed dirty.
  A newer
  eviction of a row whose write is already issued waits for that write's
  response before its own write is issued.

6.1.1 Miss register bound on the list walk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the 65,536-node walk of 32 PCs (H 4, S 4) nearly every key misses the
cache, because the walk has far more rows than the cache holds, and the 16
miss registers set the rate of row reads. A miss register is held about 245
cycles per read, so the 16 registers give at most one row read per 15.3
cycles. The table below gives the figures measured in the window of
``perf_listwalk`` (``make top-suite BUILD=full ONLY=perf_listwalk``, last 8
of 16 passes) from ``obs_req_o``, ``obs_mdc_o``, ``obs_acc`` and
``obs_merge``, with the queue rule of 4.2 and with the earlier rule that
shed predicts below 4 free entries and trainings only at a full queue.
False-member predicts are predict misses whose row belonged to another key
(merge outcome 2), counted at the mean hold time of a predict miss.

=========================================== =========== ============
Quantity                                    Rule of 4.2 Earlier rule
=========================================== =========== ============
accesses per cycle                          0.244       0.223
miss register cycles per access             64.5        70.8
of which key predicts                       27.8        5.4
of which false-member predicts              30.0        5.9
of which trainings                          6.6         59.4
of which metadata prefetches                0.05        0.05
miss registers busy, mean of 16             15.8        15.8
predicts per access                         0.377       0.379
predicts with the row on chip               0.3 %       0.1 %
predicts shed                               37.1 %      87.7 %
predicts that missed                        62.6 %      12.2 %
mean requests in the queue                  6.8         6.3
cycles with the queue head waiting at       91 %        92 %
admission
window coverage                             0.204       0.049
=========================================== =========== ============

The bound follows from these figures. At the measured rate of the rule of
4.2 the registers give 16 / (0.244 × 245) = 0.27 row reads per access,
against 0.377 predicts per access, so at most 71 % of predicts can be served,
and only when their trainings find the rows that the predicts brought.
Serving every predict would hold the walk to 16 / (0.377 × 245) = 0.17
accesses per cycle. With 62.9 % of predicts served the window coverage was
0.204, or 0.32 per served predict, so the coverage that 16 registers allow
on this walk is about 0.71 × 0.32 = 0.23, and the measured 0.204 is 0.89 of
it. Under the earlier rule 84 % of the register time went to trainings
whose predicts had been shed. Under the rule of 4.2 nearly half of it goes
to predicts of false members, which only a lower false-member rate of the
filter would return to real keys.

6.1.2 Request queue load in bursts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The burst leg of ``perf_throughput`` (bursts of 32 events at one per cycle
from 4 PCs at H 4 and S 4, rows on chip, ``make top-suite BUILD=full
ONLY=perf_throughput``) left at most 6 requests in the queue of 4.2 over
3,125 bursts, 2.4 on average, and shed no request. A training is shed from 6
queued requests when the predict of its access is queued in the same cycle,
so the margin of this run is at most one entry. The lookup was held for
row-output room in 3.8 % of cycles and for the data array port in 0.4 %, and
the head waited at admission in 1.5 % of cycles.

6.2 Partitions, flush and invalidate
------------------------------------

Each partition has a base, a size and an enable. A flush command writes back
every dirty row of the partition and invalidates its rows. An invalidate
command drops them without writeback. From the command on the partition is
fenced: its new events are filtered, and its requests already in flight are
discarded and counted. For an invalidate, no write of the partition is
issued on AW from the cycle after the ``CMD`` write on. A dirty row of the
partition that is evicted, or that waits in the writeback buffer with its
write not yet issued, is discarded and counted in ``WB_DISCARD``. A write
already issued completes, and a write whose ``m_axi_awvalid_o`` was already
raised counts as issued, because AXI does not allow a raised valid to fall
before its handshake. The command completes once every access of the
partition accepted before the fence has been processed by the PC table
(so any filter insertion it makes comes before the clear), no request of the
partition remains, every row of the partition has been written back or
dropped, and no read or write of the partition is outstanding. A metadata
prefetch that still waits in the issue stage is not in flight, and the
command does not wait for it. If the command completes first, the prefetch
is sent later as usual, unless its partition was disabled meanwhile (4.9).
Completion
sets ``IRQ_STATUS.WALK_DONE`` for the partition and clears the fence, unless
a bus-error invalidate of the partition is waiting, which keeps it fenced
(6.3). The completion of either command also clears the key filter.

6.3 Bus errors
--------------

A read or write response other than OKAY disables the partition of that
transaction, sets ``IRQ_STATUS.BUS_ERR`` and ``STATUS.ERROR`` for it and
starts an invalidate of that partition, which fences it as in 6.2. The
response of a read is its last beat, so a read with an error on any beat is
one error response, given with its last beat. No write of the partition is
issued on AW from the second cycle after the error response on, with the
same exception for a raised ``m_axi_awvalid_o``. A row whose read has an
error on any beat is never installed, merged or trained, and every request
waiting on it is discarded as fenced.
From the second cycle after the error response, whether or not the invalidate
has started, a dirty row of the partition that is evicted, or that waits in
the writeback buffer with ``m_axi_awvalid_o`` not yet raised for it, is
discarded and counted in ``WB_DISCARD``. A flush in progress on that partition
thus discards its remaining dirty rows instead of writing them, so it can
complete and the invalidate can follow. The
partition stays disabled until software enables it again.

6.4 Register writes that meet activity
--------------------------------------

A partition is *idle* when ``STATUS.BUSY`` of the partition reads 0, that
is, when it is not fenced and no command of it is in progress or waiting. It
is *clean* when an invalidate of it (by a ``CMD`` of kind 2 or by a bus
error) has completed while the partition was disabled, and it has not been
enabled since. A flush does not make a partition clean. Every partition is
clean after reset. Rows of a clean partition are neither cached nor in
flight, so only a clean partition can be moved or resized.

The partition registers and ``CMD`` accept writes under the conditions below.
A write that does not meet its condition is refused as a whole.

=============================================== ================================
Write                                           Accepted when
=============================================== ================================
``PART_BASE_LO`` or ``PART_BASE_HI``            disabled, idle and clean
``PART_CFG`` that changes ``SIZE``              disabled, idle and clean
``PART_CFG`` that enables a disabled partition  idle
other ``PART_CFG`` writes                       always
``CMD``                                         ``KIND`` is 1 or 2, no command
                                                in progress and no bus-error
                                                invalidate waiting
=============================================== ================================

A bus error counts in these conditions from the second cycle after its
response, as in the AW rule of 6.3. A ``PART_CFG`` write that enables the
partition in the cycle after the response is therefore accepted, and the
error then disables the partition again and sets ``STATUS.ERROR``. A bus error during a command starts its
invalidate once that command completes. A bus error during an invalidate of
its own partition may start a further invalidate of it or none, and which of
the two is free. Enabling a partition clears the key filter.

``CTRL``, ``METHOD``, ``FILTER``, ``ISSUE`` and the throttle registers take
effect for events accepted after the write, except that a ``DECAY`` write
changes the stamp one cycle later (5.1). Writing them, enabling a partition
or completing an invalidate while events are in flight is allowed.
Which in-flight events see the old register value is free, while the filter
clear meets them at the point given in 4.3.
Accesses already in the skid buffer when a partition is fenced still update
the PC table and the filter, and their requests are discarded.

7. Verification view
====================

The outcome of the block depends on memory and port timing only at the
points below. Each is reported on an observation output, and the reference
model takes it from there after checking that it is legal.

================================ =================== =========================
Decision                         Observation         Legal values
================================ =================== =========================
age at which a predict row       ``obs_merge``       age at least that of a
merges, or that it is stale                          hit; the outcome exactly
                                                     as given below
the access count at which a      ``obs_batch``       between the trigger and
trigger batch pools              ``hdr.acc``         the current count
prefetch line dropped as queue   ``obs_pf``          per the rules of 4.9
full, probe hit, stale or
flushed
the order of merges of one PC    ``obs_merge``       any order of the merges
entry, which sets slot order                         that are pending
the order of trainings and       ``obs_upd``         event order per row
their outcome
the mode an access was processed ``obs_acc``         changes only as 5.1
in, its shed requests and its                        allows; a flag only for
shed batch trigger                                   a request or a trigger
                                                     that the access would
                                                     issue
accesses dropped at a full skid  ``obs_drop_o``       only while the skid
buffer                                               buffer holds 16
the cycle from which a bus error ``obs_part_off_o``  within 8 cycles of the
or command fences a partition                        error response (6.3) or
                                                     the ``CMD`` write
mode and degree changes          ``obs_sampled_o``,  per 5.1
                                 ``obs_degree_o``
the cycle a flush or invalidate  ``obs_walk_done_o`` only once the conditions
completes and clears the key                         of 6.2 hold
filter
the first access to see a filter ``obs_acc``         the first record due
clear                            ``filter_clear``    after a clear, as below
================================ =================== =========================

``obs_drop_o`` pulses once per dropped access, two cycles after its
handshake, so the dropped events are known in acceptance order.
``obs_walk_done_o`` pulses for one cycle for every completed command of the
partition, including an invalidate started by a bus error, in the cycle the
key filter is cleared.

The access decided in the cycle of a filter clear is the first to see it. The
table below gives, for each kind of clear, the first cycle in which a record
can carry its flag.

========================================= =====================================
Clear                                     First record that may carry the flag
========================================= =====================================
completion of a flush or invalidate       given 1 cycle after the
                                          ``obs_walk_done_o`` pulse
``PART_CFG`` write that enables a         given 2 cycles after the APB access
disabled partition                        cycle (``psel_i`` and ``penable_i``
                                          high) of the write
========================================= =====================================

No record given earlier carries the flag for that clear, and the first
record given from that cycle on carries it. When no access is decided for
some cycles the flag waits for the next one.

When a merge and a batch of one PC entry fall on the same access count, the order of their
records gives the order of the two (4.8). A merge record is given in the
cycle its merge batch appears on ``obs_batch``, so a trigger batch includes
exactly the merges of its entry reported before it. The ``obs_merge`` record
holds the PC entry index, the ``seq`` of the key access that issued the
predict (also when the row merges into a later key of the same line), the age
modulo 256,
a hit flag and the outcome (0 merged, 1 stale, 2 tag miss). A stale record
whose PC entry was not reallocated since the predict carries the age *A* − 1
− *i* modulo 256 as a merge does, and stale and tag-miss records are ordered
with the batch records of their entry as merge records are. Otherwise the age
of a stale record carries no information. The outcome is exact. A record is
stale when, at the count given by its age and its place among the batch
records of its entry, the entry was reallocated since the predict or the row
matches no slot of the key list (4.7). Otherwise it merges, or is a tag miss
when the row's key tag differs.
The ``obs_batch`` record holds the PC entry index, the access count *A* at
which it pooled, the ``seq`` of the access or key that caused it, partition,
NS, a merge flag, the number of lines and the lines in order. The ``obs_pf``
record holds the line, partition, NS, the batch's ``seq`` and the outcome
(0 issued, 1 recent, 2 queue full, 3 probe hit, 4 stale, 5 flushed). The
``obs_upd`` record holds the training's ``seq``, partition and outcome
(0 written, 1 unchanged, 2 discarded). A training discarded by a partition
fence never reaches the row update and has no record. The ``obs_acc`` record
of an access is given in the cycle after the PC table decides it, in event
order.
It holds the PC entry index, the ``seq``, the filter-clear flag, the mode the
access was processed in, and whether its batch trigger, its predict and its
training were shed (each flag is 0 when the access made no such trigger or
request). From the top, the 27-bit record holds the PC entry index (bits
26:21), the ``seq`` (bits 20:5), the filter-clear flag (bit 4), the mode (bit
3, 1 for sampled) and the shed flags of the batch trigger (bit 2), the
predict (bit 1) and the training (bit 0).

The fields of the 33-bit ``obs_merge_o`` record are listed below.

====== =========================================================================
Bits   Field
====== =========================================================================
32:27  PC entry index
26:11  ``seq`` of the key access that issued the predict
10:3   age modulo 256
2      hit flag
1:0    outcome (0 merged, 1 stale, 2 tag miss)
====== =========================================================================

The fields of the 21-bit ``obs_upd_o`` record are listed below.

====== =========================================================================
Bits   Field
====== =========================================================================
20:5   ``seq`` of the training
4:3    partition
2:0    outcome (0 written, 1 unchanged, 2 discarded)
====== =========================================================================

The fields of the 647-bit ``obs_batch_o`` record are listed below. Line
fields at and past the number of lines carry no information.

======== =======================================================================
Bits     Field
======== =======================================================================
646:641  PC entry index
640:633  access count *A* at which the batch pooled, modulo 256
632:617  ``seq`` of the access or key that caused the batch
616:615  partition
614      NS
613      merge flag, 1 for a merge batch
612:608  number of lines, 0 to 16
607:0    the lines in batch order, line *j* in bits 38 *j* + 37 to 38 *j*
======== =======================================================================

``obs_req_o`` and ``obs_mdc_o`` report load, not decisions, and the model
does not follow them. Both are registered, so in cycle *c* they show cycle
*c* − 1. Bits 6:3 of ``obs_req_o`` give the count at the start of that
cycle, before its pop and pushes, which is the count from which the free
entries of 4.2 were judged for the access decided in it. That access has its
``obs_acc`` record in cycle *c*, beside this value. Bits 12:8 and 7 give the
trigger queue of 4.8 in the same way. A batch trigger of the access decided
in cycle *c* − 1 is shed exactly when the two add up to 16. The fields of
the 13-bit ``obs_req_o`` are listed below.

====== =========================================================================
Bits   Meaning
====== =========================================================================
12:8   batch triggers waiting in the combiner (4.8)
7      a batch trigger queued in the cycle before, not yet in bits 12:8
6:3    requests in the queue of 4.2
2      the head request waits at admission to the metadata cache
1:0    operation of the head request (0 predict, 1 training)
====== =========================================================================

Bits 1:0 mean something only while bits 6:3 are nonzero. With an empty queue
they repeat the operation of an earlier request (0 after reset), and values
2 and 3 never occur.

The fields of the 19-bit ``obs_mdc_o`` are listed below. A request or replay
held in the lookup stage sets exactly one of bits 3:0, the first in the
order of the table whose condition holds in that cycle.

====== =========================================================================
Bits   Meaning
====== =========================================================================
18:14  miss registers in use, allocated by a predict
13:9   miss registers in use, allocated by a training
8:4    miss registers in use, allocated by a metadata prefetch
3      a row-update write takes the data array port
2      no row-update slot is free
1      the row output to the combiner has no room
0      none of the above, the request waits for an update of its own row
       that is still in flight
====== =========================================================================

Bits 3:0 cover requests and replays only. A fill that waits in the lookup
stage for a victim, because every way of its set has an update in flight or
the writeback buffer has no entry for a dirty victim, sets none of them. The
requests behind such a fill wait at admission, which bit 2 of ``obs_req_o``
shows.

The invariants below hold at every cycle:

* every prefetch line appears in a row of a key in the history of the PC
  whose batch produced it;
* no metadata read returns a row older than a write issued before it;
* the accounting of section 3.

8. Registers
============

8.1 Map
-------

All registers are 32 bits wide. Fields not listed read as zero. The registers
are listed below with their reset values.

====== ================ ==== ============ ================================
Offset Name             Type Reset        Fields
====== ================ ==== ============ ================================
0x000  ID               RO   0x57525950   identification
0x004  CTRL             RW   0x00000038   see 8.2
0x008  METHOD           RW   0x00422244   see 8.3
0x00C  FILTER           RW   0x00002000   [15:0] ROTATE
0x010  EPOCH_LEN        RW   0x00004000   [23:0] numbered events per epoch
0x014  DECAY            RW   0x00000006   [4:0] SHIFT
0x018  ISSUE            RW   0x00104010   see 8.4
0x01C  THROTTLE         RW   0x00000312   [3:0] ACC_LOW, [7:4] MATCH_LOW,
                                          [11:8] MATCH_HIGH, in eighths
0x020  STATUS           RO   0x00040004   see 8.5
0x024  IRQ_STATUS       W1C  0x00000000   [3:0] WALK_DONE per partition,
                                          [7:4] BUS_ERR per partition
0x028  IRQ_ENABLE       RW   0x00000000   same bits as IRQ_STATUS
0x02C  CMD              WO   0x00000000   [1:0] PART, [3:2] KIND
                                          (1 flush, 2 invalidate)
0x030  BUILD            RO   build        [0] MDPF, [1] THIN, [2] DECAY,
                                          [3] PROBE, [4] VOTE
0x034  VERSION          RO   0x00000101   [7:0] MINOR, [15:8] MAJOR
0x040  PART_BASE_LO[0]  RW   0x00000000   [31:6] base address bits 31:6
0x044  PART_BASE_HI[0]  RW   0x00000000   [11:0] base address bits 43:32
0x048  PART_CFG[0]      RW   0x00001200   [0] ENABLE, [12:8] SIZE
0x050  partition 1      RW                as partition 0, stride 0x10
0x060  partition 2      RW                as partition 0
0x070  partition 3      RW                as partition 0
0x100  PMU[0..51]       RO   0            counters, see 8.6
0x1FC  PMU_CTRL         WO   0            [0] clear every counter
0x200  PMU[64..79]      RO   0            translation counters, see 8.6
====== ================ ==== ============ ================================

Every register, counters included, reads as it stood in the setup phase of
the read. A write of a field outside its legal range stores the nearest legal
value.
``FILTER.ROTATE`` ranges from 1 to 65,535, ``EPOCH_LEN`` from 1 to
2^24 − 1 and ``PART_CFG.SIZE`` from 0 to 18.

``VERSION`` reads 0x00000101 (``MAJOR`` 1, ``MINOR`` 1) in a block with
translation prefetching, and software can rely on ``CTRL.XLAT_EN``,
``STATUS.XLAT_DEGREE`` and counters 64 to 79 from that value on. ``BUILD``
has no bit for translation prefetching, because the feature is present in
every build.

8.2 CTRL
--------

=== ============== ===== ==============================================
Bit Field          Reset Meaning
=== ============== ===== ==============================================
0   ENABLE         0     the block trains and predicts
1   SECURE_TRAIN   0     secure (NS 0) events are trained
2   ORDER_CTX      0     0 confidence then context, 1 context then
                         confidence
3   MDPF_EN        1     metadata prefetching in use
4   PROBE_EN       1     tag probe in use
5   THROTTLE_EN    1     epoch rules of 5.1 in use
6   XLAT_EN        0     MMU events are taken, by rule 2 at the
                         handshake (translation
                         specification, 4)
=== ============== ===== ==============================================

8.3 METHOD
----------

======= ============ ===== ======= ======================================
Bits    Field        Reset Range   Meaning
======= ============ ===== ======= ======================================
3:0     HIST         4     1 to 8  history length H
7:4     SPARSITY     4     1 to 15 sparsity S
10:8    BATCH        2     1 to 4  batch size k
14:12   DEGREE       2     1 to 4  degree l
18:16   THIN_FRAC    2     0 to 7  thinning threshold in eighths of the
                                   row's peak
23:20   PRUNE_LIMIT  4     1 to 11 entries allowed per position
======= ============ ===== ======= ======================================

8.4 ISSUE
---------

====== ============ ===== ========== ========================================
Bits   Field        Reset Range      Meaning
====== ============ ===== ========== ========================================
4:0    CREDITS      16    1 to 31    prefetches outstanding at most (4.9)
15:8   STALE_LIMIT  64    0 to 255   cycles a queued line may wait, 0 none
23:16  MDPF_WAIT    16    1 to 255   cycles a filter lookup may wait
====== ============ ===== ========== ========================================

8.5 STATUS
----------

======= ============ ================================================
Bits    Field        Meaning
======= ============ ================================================
0       SAMPLED      sampled mode
3:1     DEGREE       data degree in force
7:4     ENABLED      partition enable per partition
11:8    BUSY         partition fenced or command in progress
15:12   ERROR        bus error recorded per partition
16      CMD_BUSY     a command is in progress or a bus-error
                     invalidate is waiting
19:17   XLAT_DEGREE  translation degree in force
======= ============ ================================================

``ERROR`` of a partition is cleared when software enables the partition.
Every field reads as it stood in the setup phase of the read, the cycle
before its access phase, and ``SAMPLED``, ``DEGREE`` and ``XLAT_DEGREE`` read
as ``obs_sampled_o`` and bits 2:0 and 5:3 of ``obs_degree_o`` stood then. A
``CMD`` write sets ``BUSY`` and ``CMD_BUSY`` from the cycle after its access
cycle, and its completion clears them from the cycle of its
``obs_walk_done_o`` pulse. A waiting bus-error invalidate keeps ``CMD_BUSY``
and the ``BUSY`` bit of its partition set. A bus error changes ``BUSY``,
``ENABLED``, ``ERROR`` and ``CMD_BUSY`` from the second cycle after its
response.

8.6 PMU counters
----------------

Each counter is 32 bits, counts up and wraps. A ``PMU_CTRL`` clear zeroes
every counter from the cycle after its access cycle and drops the increments
still on their way to the counters, so an event within a few cycles before
the clear may go uncounted. Counter *n* is at offset
0x100 + 4 *n*, so counters 0 to 51 occupy 0x100 to 0x1CC and counters 64 to
79 occupy 0x200 to 0x23C. Offsets 0x1D0 to 0x1F8 (indices 52 to 62) are
unmapped. The counters are listed below.

=== ===================== =====================================================
n   Name                  Counts
=== ===================== =====================================================
0   EV_ACCEPTED           accepted events
1   EV_DROP_FULL          accesses dropped at a full skid buffer
2   EV_FILT_DISABLED      events filtered by rule 3
3   EV_FILT_SECURE        events filtered by rule 4
4   SHED_PREDICT          predicts shed at the PC table
5   EV_FILT_RESERVED      events filtered by rule 1
6   EV_FEEDBACK           feedback-only events
7   EV_TRAINED            accesses processed by the PC table
8   KEYS                  keys
9   KEYS_NEW              new keys
10  PREDICTS              predicts issued
11  TRAININGS             trainings issued
12  PC_ALLOC              PC table allocations
13  PREDICT_HIT           predicts that hit in the metadata cache
14  PREDICT_MISS          predicts that missed
15  TRAIN_HIT             trainings that hit
16  TRAIN_MISS            trainings that missed
17  MDPF_HIT              metadata prefetches that hit
18  MDPF_MISS             metadata prefetches that read DRAM
19  MDPF_DROP_MSHR        metadata prefetches dropped for want of MSHRs
20  FILLS                 rows read from DRAM without an error response
21  WRITEBACKS            rows written to DRAM, counted at their B response,
                          OKAY or not, so equal to the writes issued on AW
                          once every write is answered
22  DATA_ACCESS           data-array row reads and writes
23  FENCED_DISCARD        requests discarded by a fence
24  UPD_CHANGED           trainings that wrote their row
25  UPD_UNCHANGED         trainings that left the row unchanged
26  UPD_DISCARDED         trainings discarded by the tag check
27  UPD_INS_DROPPED       trainings that dropped an insertion for want of room
28  UPD_THINNED           trainings in which the thinning step ran
29  UPD_PRUNED            trainings that pruned a position
30  MERGE_DONE            rows merged into a stream
31  MERGE_STALE           rows discarded as stale or tag miss
32  BATCHES               batches formed
33  PF_CANDIDATES         lines offered by batches
34  PF_RECENT             lines dropped as recent
35  PF_DROP_FULL          lines dropped at a full queue
36  PF_DROP_PROBE         lines dropped by a probe hit
37  PF_DROP_STALE         lines dropped as stale, flushed or fenced
38  PF_ISSUED             prefetches issued
39  MDPF_SENT             metadata prefetches sent
40  MDPF_DROP_WAIT        metadata prefetch lookups dropped at a full lookup
                          queue, at the head while their partition is off, or
                          after ``ISSUE.MDPF_WAIT`` cycles
41  DRAM_READ_BYTES       64 bytes for every read, with or without an error
                          response
42  DRAM_WRITE_BYTES      bytes written to DRAM, 64 at every B response
43  BUS_ERRORS            transactions with an error response (a read counts
                          once, however many of its beats failed)
44  PF_USEFUL             type 1 events
45  PF_LATE               type 1 events with the late flag
46  PF_UNUSED             type 2 events
47  MODE_CHANGES          entries into and exits from sampled mode
48  SHED_TRAIN            member-key trainings shed at the PC table
49  WB_DISCARD            dirty rows discarded by an invalidate or a bus
                          error
50  SHED_TRAIN_NEW        new-key trainings shed at the PC table
51  SHED_BATCH            batch triggers shed at the PC table
64  XLAT_EV_ACCEPTED      accepted MMU events
65  XLAT_EV_FILT_RESERVED MMU events filtered by rule 1 at the handshake
                          (translation specification, 4)
66  XLAT_EV_FILT_OFF      MMU events filtered by rule 2 at the handshake
67  XLAT_EV_DROP_FULL     MMU events dropped at a full translation skid buffer
68  XLAT_EV_FEEDBACK      type 2 MMU events that took a number, which are the
                          unused translation prefetches
69  XLAT_EV_FILT_DISABLED MMU events filtered by rule 2 at pipeline entry
70  XLAT_EV_FILT_SECURE   MMU events filtered by rule 3 at pipeline entry
71  XLAT_EV_TRAINED       translation accesses processed by the PC table
72  XLAT_PF_CANDIDATES    translation lines offered by batches
73  XLAT_PF_RECENT        translation lines dropped as recent
74  XLAT_PF_DROP_FULL     translation lines lost at the input buffer or
                          dropped at a full translation queue
75  XLAT_PF_DROP_STALE    translation lines dropped as stale or flushed
76  XLAT_PF_ISSUED        translation prefetches taken by the MMU
77  XLAT_PF_USEFUL        type 1 MMU events that took a number
78  XLAT_PF_LATE          type 1 MMU events with the late flag that took a
                          number
79  XLAT_SHARE_SHED       translation requests shed, and translation metadata
                          prefetches dropped, because 4 translation requests
                          were in flight (translation specification, 5)
=== ===================== =====================================================

Counters 0 to 3, 5 to 7, 33 to 38 and 44 to 46 count the data class alone,
and counters 64 to 79 the translation class alone. The other counters count
both classes.
