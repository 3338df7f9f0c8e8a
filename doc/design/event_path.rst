=========================
Event Path Design Notes
=========================

1. Event intake
===============

wry_evin takes one L2 event per cycle. ``ev_ready_o`` is a flop that is low
in reset and high from the first cycle after it, so the L2 is never stalled.
The event is classified and stamped with the sequence number and
``decay_epoch_i`` in its handshake cycle (cycle 0). While the skid buffer is
empty, an access is offered to the PC table in that same cycle. Otherwise, or
when the PC table does not take it, the access joins the tail of the 16-entry
skid buffer, and the head is offered instead.

The timing of the outputs is listed below, in cycles after the handshake.

===================== ===== =================================================
Output                Cycle Condition
===================== ===== =================================================
``acc_valid_o``       0     every accepted event, with its type and late flag
``ev_valid_o``        0     access, skid buffer empty
PMU class pulses      1     one per accepted event, by class
``pmu_o.drop_full``   2     access that found the skid buffer full
===================== ===== =================================================

An access is dropped in its handshake cycle when the buffer holds 16 accesses
and none leaves in that cycle. The drop pulse is delayed by one flop so that
it appears two cycles after the handshake. ``part_busy_o`` is set for every
partition with an access in the skid buffer. An access that passed straight
through is counted as busy by the PC table from cycle 1 on.

The pass-through puts the L2 event inputs on a combinational path to the
filter read port (event class, the PC table's acceptance and the filter
hash). The PC table's acceptance is a flop-based compare, so the path holds
no more than the classification, one AND and the hash.

2. PC table
===========

2.1 Pipeline
------------

wry_pctab is a three-stage pipeline that takes one access per cycle and
never stalls once an access is taken. The stages are listed below by cycle
after the handshake at wry_evin, for an access that passes straight through.

===== ===== ==================================================================
Cycle Stage Step
===== ===== ==================================================================
0     A     access taken, filter query issued
1     B     tag match, allocation and pseudo-LRU update, history read issued,
            filter answer, key decision, entry counters, key list write,
            batch counter, predict queued or shed
2     C     history data, training built, queued or shed, history slot
            written; the predict is on ``md_req_valid_o``, the filter
            insertion on ``flt_insert_valid_o``, the trigger on
            ``trig_valid_o`` and ``pc_state_o`` shows the new count
3     --    ``obs_acc_valid_o``; the training is on ``md_req_valid_o`` when
            the queue was empty
===== ===== ==================================================================

The entry index is ``{set, way}``. Lookup, allocation and every counter
update happen in stage B, so the next access in stage B always sees them. An
allocation starts the counters, key-list valid bits and stream flag from
zero and increments the generation, and requests of the access carry the new
generation.

2.2 Latency and registered boundaries
-------------------------------------

``md_req_valid_o``, ``md_req_o``, ``flt_insert_valid_o`` and
``flt_insert_o`` are flop outputs. Registering the request would have
delayed the predict by one cycle. That cycle is taken back at the intake: the
filter query moves from cycle 1 to the handshake cycle, so the key decision
and the registered predict both finish in cycle 1, and the predict reaches
the metadata cache in cycle 2 as the latency budget requires. Trainings are
not on the latency path and leave one cycle later than before. Every field of
``pc_state_o`` is a flop.

2.3 Entry state and arrays
--------------------------

The per-entry fields and arrays are listed below.

======================= ======== ==================== =========================
State                   Bits     Kind                 Cleared by
======================= ======== ==================== =========================
valid, tag              1 + 15   flops                reset
generation              4        flops                never, +1 on allocation
access counter A        8        flops                allocation
warm flag               1        flops                allocation
sparsity counter        4        flops                allocation
batch counter           3        flops                allocation, batch done
key pointer             3        flops                allocation
key-list valid          8        flops                allocation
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

2.4 Key decision
----------------

The sparsity counter is compared as counter + 1 ≥ S, and the batch counter
as counter + 1 ≥ k, so a value lowered at run time takes effect at the next
access. A non-member resets the counter when it reaches S in either mode. It
becomes a new key, and is inserted into the filter, unless the access is
processed in sampled mode and its line is outside the sampled class. Members
are keys in both modes. The mode is ``sampled_i`` in stage B and is carried
with the access to stage C.

The training of the key at index *i* − H is issued in stage C when access
*i* was processed in full mode, when that key was new, or when its line is
in the sampled class. The class flag is stored in the history slot, so stage
C needs no hash of the key line. Predicts and batch triggers are made in full
mode only.

2.5 Request queue and shedding
------------------------------

Requests leave through an 8-entry queue that takes up to two requests per
cycle and issues one, in order. When a training and a predict are queued in
the same cycle, the training of the older access goes first. Room is judged
from the entry count at the start of the cycle, so a request leaving in that
cycle does not count as room.

The rules below decide, with *f* free entries at the start of a cycle,
whether a request is queued or shed.

============================= =============================== ==============
Request                       Queued when                     Otherwise
============================= =============================== ==============
training of a new key         always                          (never shed)
training of a member key      *f* ≥ 4                         shed
predict                       *f* ≥ 4 + 1 if stage C holds an shed
                              access, else *f* ≥ 4
new access in stage A         *f* > accesses in stages B, C   not taken
============================= =============================== ==============

The reserve is therefore 4 entries. Member requests alone leave at least 3
entries free, which is one more than the two accesses that stages B and C can
hold, so the PC table waits only after new-key trainings have used up part of
the reserve. The acceptance rule keeps one free entry for the possible
new-key training of every access in the pipeline, so a new-key training
always finds room once its access has been taken.

Shed requests are counted in ``pmu_o.shed_predict`` and
``pmu_o.shed_train``. A shed access still enters the history, the key list
and the filter.

The wait of stage A is kept rare by withholding new keys. Each PC entry
counts the new-key trainings it still owes, and the counts are summed in two
registered steps. A line that would become a new key is withheld while that
sum, as it stood three cycles earlier, plus the queue count of the previous
cycle reaches 4. A withheld line is not a key, is not inserted and issues no
request, and it is counted in ``pmu_o.key_withheld`` and flagged in its
``obs_acc`` record. An entry's count is cleared when the entry is
reallocated, when ``METHOD.HIST`` changes and when the entry has no access for
2,048 cycles, so the sum can only err low, which costs at most a wait.

2.6 Access record
-----------------

One ``obs_acc`` record is given per access, in event order, in the cycle
after stage C. Its fields are listed below.

================= ==============================================================
Field             Value
================= ==============================================================
``idx``           PC entry index, set × 4 + way
``seq``           sequence number of the access
``sampled``       1 when the access was processed in sampled mode
``shed_predict``  1 when the access made a predict and it was shed
``shed_train``    1 when the access made a member training and it was shed
================= ==============================================================

2.7 Hazards and bypasses
------------------------

The cases in which two operations meet on one piece of state are listed
below with their outcome.

========================================== ====================================
Case                                       Outcome
========================================== ====================================
stage C writes entry X while stage B reads the next access takes the whole ring
X's ring (back-to-back accesses of a PC)   of X from the forward register, not
                                           from the array
stream write meets an access of the entry  write first, then the distance
                                           check, then an allocation of that
                                           entry clears the stream flag
``keys_rd_idx_i`` meets a key-list write   the written slot is forwarded, other
of the same entry                          slots are read from their own arrays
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

The PC table inserts a line two cycles after its query, so the access behind
it has its query answered in the insertion cycle, and the one after that
queries in the insertion cycle. An answer is therefore built as the word
stands at the end of the answer cycle: the array word, the insertion of the
query cycle when it hit the same word, and the insertion, rotation and clear
of the answer cycle. When the insertion of the query cycle wrote through the
mask into the word being read, the array returns garbage. The old word is
then taken from the answer given one cycle before the insertion, which is the
inserting access's own answer. An assertion checks this rule.

4. Unit tests
=============

The tests are SystemVerilog testbenches built with ``verilator --binary
--assert`` on fixed seeds. The models are written from the specification and
from the rules of this document. The results below are from ``make
unit-evin unit-pctab unit-keyflt unit-thr``.

================ ============================================================== ========
Target           Checks                                                         Result
================ ============================================================== ========
``unit-evin``    every output on every cycle against a cycle model, order and   5 of 5
                 loss scoring, skid fill and drop, pass-through with ready
                 held high, resets in traffic and the first cycle after them
``unit-keyflt``  random queries, insertions two cycles after their query and    5 of 5
                 filter lookups at ROTATE 1, 37 and 400; a word filled before
                 its bank was cleared; a key that is its own successor into an
                 invalid and a valid word; ``clear_i`` with a same-cycle
                 insertion; filter lookups held off by event queries
``unit-pctab``   every request, trigger, access record, ``pc_state_o``,         20 of 20
                 ``keys_rd_data_o`` and ``ev_ready_o`` on every cycle against
                 a model with the shedding rules of 2.5, at four operating
                 points; long metadata stalls with shedding, new-key trainings
                 into the reserve and waits; sampled mode throughout and with
                 mode changes, with in-class and out-of-class lines; one PC
                 back to back with no stall; PMU totals
``unit-thr``     417 epochs against the epoch rule table, directed entry after  all
                 two low epochs running, exit at degree 1, the epoch after an
                 exit, decay epoch, clock enables and counter pulses
================ ============================================================== ========
