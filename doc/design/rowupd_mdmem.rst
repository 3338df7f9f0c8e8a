=============================================
Row Update and Metadata Memory Design Notes
=============================================

1. Row update engine
====================

1.1 Pipeline
------------

wry_rowupd applies one training to one stored row (interface section 4.6)
and returns the result to wry_mdc. It accepts one update per cycle and has
no output backpressure. The insertion steps depend on each other through the
free entries, the per-position counts and the peak, so they are spread over
four stages, two steps in each. Line and position matches do not depend on
earlier steps and are computed once, in stage 0, against the stored row.

The stages are listed below.

===== ============================================================
Stage Work
===== ============================================================
in    command and stored row registered, forwarding applied
0     forwarding from the output, decay, tag check, line compares,
      limit flags per position and level
1     steps 1 and 2
2     steps 3 and 4
3     steps 5 and 6
4     steps 7 and 8, compare against the stored row, outcome
out   result registered on ``out_o``
===== ============================================================

A result leaves five cycles after its handshake. The peak confidence is
carried from step to step. Thinning never removes the peak entry, so only a
prune has to recount it.

The limit check of a step holds no adder. For every position and every
confidence level, stage 0 flags whether the decayed row holds
``PRUNE_LIMIT`` or more live entries at that position with at least that
confidence. Until its own step, a position loses entries only to thinning,
and thinning empties every entry below a level. Each update therefore carries
the highest level thinned so far, and a step reads the flag of its position
at that level, or at its own thinning level when that is higher and the step
thins.

After synthesis for ASAP7 the worst register-to-register path has about
950 ps of slack at 2.5 ns in the slow corner, before layout. It runs through
the limit flags of stage 0 (29 logic levels), and the steps leave about
1,000 ps. The engine takes about 44,000 cells, 5,700 of them flops.

``in_ready_o`` depends on registered state only. It is low while stage 0
holds an update that waits for an older update of its slot.

1.2 Forwarding
--------------

An update starts from the result of the latest earlier update of the same
slot that is still in the engine. The engine covers these cases:

* an older update in stages 1 to 4 holds the newer one in stage 0 until its
  result reaches the output register, which stage 0 then reads directly;
* a result on ``out_o`` in the handshake cycle or the cycle before it
  replaces ``in_row_i`` when the command is registered.

``in_row_i`` must therefore include every result presented on ``out_o`` two
or more cycles before the handshake. Two trainings of one slot sent back to
back complete five cycles apart. Updates of different slots are not delayed.

1.3 Outputs
-----------

The fields of ``out_o`` are listed below.

================= ==========================================================
Field             Value
================= ==========================================================
``slot``          slot of the command
``part``, ``seq`` copied from the command
``outcome``       ``UPD_CHANGED``, ``UPD_UNCHANGED`` or ``UPD_DISCARDED``
``all_present``   every successor was found at its position (a match)
``ins_dropped``   number of insertions dropped for want of an empty entry
``row``           the result, or the stored row when discarded
================= ==========================================================

The metadata cache writes ``row`` for a changed result, and for any result
of a training that installs a missed row (Metadata Cache (wry_mdc) Design
Notes, section 4.4). ``row`` is therefore a complete row for every outcome,
and forwarding passes it on whatever the outcome.

``pmu_o`` pulses with ``out_valid_o``. ``thinned`` is set when the thinning
step ran for at least one insertion, even if it emptied nothing. ``pruned``
is set when a position was emptied. ``ins_dropped`` is set when
``out_o.ins_dropped`` is not zero.

1.4 Interpretations
-------------------

The interface leaves a few bit-level details open. The engine resolves them
as the reference model does:

* emptying an entry by thinning or pruning clears its confidence only, and
  its line and position bits are kept, as for an entry that decayed to zero;
* a new key that takes over another key's row starts from an all-zero row;
* if two entries hold one line at one position, the lower index is
  incremented;
* reserved bits read as zero, so a stored row that differs from the result
  only there is unchanged, and a written row carries zeros.

Without thinning the fraction is ignored and an over-limit position is pruned
at once. Without decay the stored confidences are used as read and the result
carries epoch 0.

2. Metadata memory port
=======================

2.1 Reads
---------

wry_mdmem keeps one read slot per miss register, so ``fill_req_ready_o`` is
high whenever the block is out of reset. A slot holds the partition and row,
a mask of the writes it waits for, a beat count and an error flag. Ready
slots are loaded into the AR register in round-robin order, starting from
the slot after the one loaded last, so a ready read waits for at most 15
others. The address is formed there as ``PART_BASE[part] + 64 * row``.
ARVALID rises two cycles after the request at the earliest.

R beats of different IDs may interleave. Each beat is written into the beat
buffer, a 64 x 128 1R1W RAM addressed by ID and beat. ``m_axi_rready_o`` is
high except in reset. The beat count,
not RLAST, marks the end of a row, and an assertion checks that the two agree.
A finished row joins a 16-entry queue. Its four beats are read into the
response register one per cycle, and ``fill_rsp_valid_o`` rises once the last
one lands. A new row starts in the cycle the previous one is taken, so fill
responses leave at most once every five cycles. The slot is freed by the
response handshake.

2.2 Writes and ordering
-----------------------

A writeback request loads the AW register and a 512-bit data register. W
beats are shifted out after AWVALID has risen, with all strobes set and WLAST
on the fourth. The next request is accepted once the AW has been taken and
the last W beat has left, which is at most once every five cycles. A write is
tracked from its request until its B response, and ``wb_rsp_valid_o`` pulses
in the cycle after B.

The ordering rules are these:

* a read waits while a write of its row is tracked, including a write
  requested in the same cycle;
* a write requested while a read of its row waits in its slot makes that read
  wait too;
* an AW is held back while the AR register carries a read of its row, so that
  read is issued first, and once raised the AW stays up until taken.

A read is therefore never issued while a write of its row is outstanding.
wry_mdc must not request a second write of a row whose write is tracked,
and an assertion checks this.

2.3 Invalidate drop
-------------------

``part_drop_i`` has one bit per partition. While the bit of the held write's
partition is high and its AWVALID has not yet risen, the write is dropped.
AWVALID stays low, no W beat leaves, the write stops being tracked, so reads
waiting on it go ahead, and ``wb_rsp_valid_o`` pulses in the next cycle with
``err`` clear and ``dropped`` set. ``m_axi_bready_o`` is low in the drop
cycle, so the two kinds of write response never meet. The writeback buffer
of ``wry_mdc`` returns a dropped write to its pending state, where the drop
of its partition discards it and counts it in ``WB_DISCARD``. It counts
``WRITEBACKS`` at a write response without ``dropped``, so the counter
follows the writes issued on AW. A write whose AWVALID
rose before the bit went high cannot be withdrawn under AXI and completes
with its B response. Because the block holds one write at a time, that is
the only write of the partition that can reach AW after the bit rises.
Reads are not affected.

2.4 Errors and counters
-----------------------

A read with any beat other than OKAY completes with ``err`` set on its fill
response, and a B other than OKAY sets ``err`` on its write response. Each
failed transaction also sets the bit of its partition, taken from the slot of
its ID, in ``err_mask_o`` one cycle after the response, so a read and a write
that fail in the same cycle are reported together and both partitions are
fenced in the same cycle. R and B are never stalled for errors.

The PMU pulses are listed below.

=============== ==========================================================
Pulse           Event
=============== ==========================================================
``dram_rd_row`` the last beat of a read arrived, one cycle later
``dram_wr_row`` a B response arrived, one cycle later
``bus_error``   a failed transaction, one cycle later, or two cycles later
                for the second failure of a cycle
=============== ==========================================================

In reset every valid and both ``m_axi_rready_o`` and ``m_axi_bready_o`` are
low, and every slot, queue and tracking bit is cleared.

In simulation the unit checks the memory latency rule of the datasheet
(Wryneck-PF Interface and Method Datasheet, section 1.1). A counter per read
slot and per write runs from the first cycle of the transaction's ARVALID or
AWVALID, and ``a_read_latency_rule`` and ``a_write_latency_rule`` fail when a
read has not had its last beat, or a write its B response, after 4,096
cycles.

3. Verification
===============

Both units have C++ testbenches on Verilator with assertions on. The row
update test runs in the full, no_thin and no_decay builds against its own
implementation of the training rule. It acts as the metadata cache and
offers each command with the stored row as read one cycle earlier, so
forwarding is needed whenever a result is less than two cycles old.

The row update cases are listed below.

================================== ==========================================
Case                               Check
================================== ==========================================
thin before prune                  B at 7 and C, D, E at 1 on one position,
                                   limit 4, F arrives. B and F remain. Without
                                   thinning all four are pruned
member key on a decayed row        the training applies and inserts
restored confidences               written, because the epoch changed
saturation                         two hits at 7 leave the row unchanged
full row                           the insertion is dropped and counted
prune after thinning               two strong entries over a limit of 2
key that is its own successor      three positions, then all found again
member key, foreign or empty row   discarded, stored row returned
reserved bits                      ignored in the compare
back-to-back trainings             eight of one slot, then two alternating
distinct rows                      64 updates in 64 cycles
random                             70,000 trainings on 4 hot rows, all 1,024
                                   slots, one slot and two alternating slots,
                                   random limits, fractions and epochs, and a
                                   reset now and then
================================== ==========================================

The DRAM port test drives the cache side and models the memory, with random
latency from 40 to 400 cycles, interleaved R beats, backpressure on every
channel and injected SLVERR. A write takes effect in memory when its B is
taken and a read samples memory when its AR is taken, so a read issued over a
write returns old data. The test checks data, burst shape and addresses, the
outstanding bounds, that no read is issued over an outstanding write of its
row, that a held read leaves within 200 cycles of its write response, error
reports and PMU counts. It also resets the block in mid-traffic and offers a
fill in the first cycle after reset.

For the invalidate drop, the test checks on every AW that its partition's
drop bit is low or that its AWVALID was already up in the previous cycle,
and accepts a write response without B only for a write that never reached
AW while its drop bit was high. A dropped row keeps its old contents in the
memory model. The directed cases are listed below.

================================== ==========================================
Case                               Check
================================== ==========================================
write of a dropped partition       no AW, answered as done, the read of the
                                   same row held behind it returns the old
                                   row
AW raised before the drop          the write completes with its B response
drops under traffic                60,000 cycles with drop bits toggled at
                                   random, with both dropped writes and AWs
                                   raised before a drop seen
================================== ==========================================

The test also requires ``dropped`` on exactly the write responses of writes
that never reached AW.

``make unit-wb-count`` joins the writeback buffer of ``wry_mdc`` and
``wry_mdmem`` with a scripted memory that answers every write 20 cycles
after its last W beat. It counts AW handshakes, ``writeback_o`` and
``discard_o`` pulses, and compares them after each case below. All cases
pass. Against the former count at the hand-over, the run failed from the
second case on, with ``WRITEBACKS`` one above the AW count and the dropped
row not counted in ``WB_DISCARD``.

================================== ==========================================
Case                               Counts after the case
================================== ==========================================
write with an OKAY response        one AW, one written
write taken by ``wry_mdmem`` and   no AW, not written, one discarded
dropped before its AW
AW raised before the drop, ready   one AW, one written, none discarded
held low for three cycles
write answered with SLVERR         one AW, one written
AW raised and held, a second row   one AW and one written for the first,
of the partition withdrawn from    one discarded for the second
the request register by the drop
row refilled from its entry,       one discarded for the row in all, no AW
dropped before its AW and evicted
again within the same drop
================================== ==========================================
