=========================
Event Path Design Notes
=========================

1. Event intake
===============

wry_evin takes one L2 event per cycle. ``ev_ready_o`` is a flop that is low
in reset and high from the first cycle after it, so the L2 is never stalled.
The event is classified in its handshake cycle (cycle 0), stamped with the
sequence number and ``decay_epoch_i``, and an access is captured in the input
stage. With the skid buffer empty the input stage drives ``ev_valid_o`` in
cycle 1 directly. Otherwise the access joins the tail of the 16-entry skid
buffer and the head is presented.

The timing of the outputs is listed below, in cycles after the handshake.

===================== ===== =================================================
Output                Cycle Condition
===================== ===== =================================================
``acc_valid_o``       0     every accepted event, with its type and late flag
``ev_valid_o``        1     access, skid buffer empty
PMU class pulses      1     one per accepted event, by class
``pmu_o.drop_full``   2     access that found the skid buffer full
===================== ===== =================================================

The drop is decided in cycle 1, when the input stage can neither bypass nor
push because the buffer holds 16 accesses and none leaves in that cycle. An
access therefore waits at most in the input stage and the skid buffer, 17
places in all. ``part_busy_o`` is set for every partition with an access in
either.

2. PC table
===========

2.1 Pipeline
------------

wry_pctab is a two-stage pipeline that takes one access per cycle. Stage 1 is
the cycle in which the access is on ``ev_valid_i`` and is accepted. Stage 2
is the next cycle. The steps are listed below by cycle after the event's
handshake at wry_evin.

===== ========================================================================
Cycle Step
===== ========================================================================
1     tag match in the set, allocation and pseudo-LRU update, history read
      issued, filter query issued, row index and key tag of the line computed
2     history and filter answer arrive, key decision, filter insertion, history
      and key-list writes, entry counters updated, predict and training built,
      first request presented on ``md_req_valid_o``
3     batch trigger on ``trig_valid_o``, ``pc_state_o`` shows the new count
===== ========================================================================

The entry index is ``{set, way}``. Tags, allocation and pseudo-LRU are kept
in stage 1, so an access always sees the allocations of every earlier access.
An allocation clears the entry's counters, key-list valid bits and stream
flag in stage 1 and takes priority over a stage 2 write of the same entry in
that cycle, which belongs to the previous owner.

2.2 Entry state and arrays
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
history ring            64 x 640 wry_ram_1r1w         not cleared
key list                8 x      wry_ram_1r1w, one    not cleared
                        64 x 46  per slot
======================= ======== ==================== =========================

A history slot holds the line, the key flag and the new flag of one access at
ring index *i* mod 16. The ring is never cleared. Slots are read only for
indices from *i* − H on, which the current owner has written, because a
training needs *i* ≥ H. That test uses the warm flag, set once the entry has
taken 8 accesses, so it still holds after A wraps at 256.

2.3 Key decision and requests
-----------------------------

The sparsity counter is compared with S as counter + 1 ≥ S, and the batch
counter as counter + 1 ≥ k, so a value lowered at run time takes effect at
the next access instead of after a wrap. A new key is inserted into the key
filter in stage 2 with the hash queried in stage 1.

An access leaves up to two requests, the predict first and then the training.
The first goes straight to ``md_req_o`` when the request buffer is empty, and
the rest wait in the 4-entry buffer, which issues in order. An access is
accepted in stage 1 only while the buffer count plus two for the access in
stage 2 plus two for the new one is at most 4, or at most 5 when a buffered
request leaves in that cycle. A key event with two requests therefore costs
no bubble while the metadata cache is ready. Stage 2 never stalls, so a
filter answer is always used in the cycle it arrives.

``stream_live`` is set by ``stream_wr_valid_i`` and cleared on any access
that brings A − ``stream_base`` (mod 256) to 8 or more, after a stream write
of the same cycle. It is held clear in sampled mode.

2.4 Hazards and bypasses
------------------------

The cases in which two operations meet on one piece of state are listed
below with their outcome.

========================================== ====================================
Case                                       Outcome
========================================== ====================================
stage 2 writes entry X while stage 1 reads  the next access takes the whole ring
X's ring (back-to-back accesses of one PC)  of X from the forward register, not
                                           from the array
allocation of X in stage 1 meets stage 2   allocation wins, the stage 2
of X                                       requests keep the old generation
``batch_done_valid_i`` meets an access of  counter is 0, the trigger of that
the same entry                             access still fires
stream write meets an access of the entry  write first, then the distance check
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

A query answers from the state after these updates, so it sees an insertion
made in its own cycle. The answer is built from the array word, the valid
flop of the word after the cycle, and the insertion of the query cycle when
it hit the same word. When that insertion wrote through the mask into the
word being read, the array returns garbage. The old word is then taken from
the previous answer, which is of the same word because the PC table inserts
only the line it queried one cycle earlier. An assertion checks this rule.

4. Unit tests
=============

Both tests are SystemVerilog testbenches built with ``verilator --binary
--assert`` on fixed seeds. The models are written from the specification.

================ ==============================================================
Target           Checks
================ ==============================================================
``unit-keyflt``  random queries, insertions and filter lookups over thousands
                 of rotations at ROTATE 1, 37 and 400; a word filled before
                 its bank was cleared; a key that is its own successor into an
                 invalid and a valid word; ``clear_i`` with a same-cycle
                 insertion and query; filter lookups held off by event queries
``unit-pctab``   every request field and order, triggers, ``pc_state_o`` and
                 ``keys_rd_data_o`` on every cycle, PMU totals, at four
                 operating points with random backpressure, stream writes,
                 batch completions and sampled mode; one PC back to back with
                 no stall
================ ==============================================================
