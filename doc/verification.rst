=================================
Wryneck-PF Top-Level Verification
=================================

1. Testbench
============

The top-level testbench is a C++ program on Verilator that drives every port
of ``wry_top`` from its own port models and runs the transaction-level
reference model in lockstep. It is built once per build option, with the
parameters of that build and always linked with the model. A model that does
not compile fails the build, and no run can switch the model off. The
harness is built with assertions on (``--assert``) and with
``--x-assign unique`` and ``--x-initial unique``. Every run starts from a
random initial state (``+verilator+rand+reset+2``) on a seed fixed by the
command line, so a failing run repeats exactly.

The testbench is independent of the RTL. It is written from the interface
specification, and the packed port layouts follow the shared package. The
hashes of the specification that the checks need (row index, key tag, sample
class and key filter) are written again in the testbench.

The components are listed below.

=================  ==================================================
Component          Function
=================  ==================================================
Trace generators   demand access streams with known structure (2.1)
L2 model           tag-only L2 that turns demands into events, paces
                   dependent accesses and serves the prefetch, credit
                   and probe ports (3.1)
AXI memory model   metadata DRAM with random timing, protocol checks,
                   the second invariant and write fences (3.2)
APB driver         register programming and PMU reads (3.3)
MMU model          TLB, prefetch buffer and walker that turn demand
                   translations into MMU events and take translation
                   prefetches (3.4)
Lockstep adapter   passes every event and observation record to the
                   reference model in order (4.1)
Tests              generator runs, directed tests and perf tests (5)
Runner             runs the test list on every build and prints one
                   line per run (7)
=================  ==================================================

1.1 Clock and sampling
----------------------

Every output is sampled before the rising edge, and a transfer happens when
valid and ready are both high in that sample. The port models then update and
drive their inputs for the next cycle. Reset is asserted with a falling edge
on ``rst_ni`` so that the asynchronous reset acts from the first cycle. The
block is taken to be out of reset from the third rising edge after
``rst_ni`` rises.

1.2 Command line
----------------

``make tb`` builds the harness for the build selected by ``BUILD`` and copies
it to ``obj_dir/wry_tb``. With another ``OUT`` folder the copy is placed in
``$(OUT)/obj_dir``. A typical run is shown below.

::

   obj_dir/wry_tb --gen listwalk:nodes=65536:pcs=32 --hist 4 --sparsity 4 \
       --batch 2 --degree 2 --order context --seed 3

The main options are listed below. ``wry_tb --help`` lists all of them.

==========================  ===============================================
Option                      Meaning
==========================  ===============================================
``--test NAME``             test of section 5, ``run`` by default
``--gen SPEC``              trace generator and its options (2.1)
``--seed N``                seed of the trace and every port model
``--hist N``                history length H
``--sparsity N``            sparsity S
``--batch N``               batch size k
``--degree N``              degree l
``--order conf|context``    ordering written to ``CTRL.ORDER_CTX``
``--pace SPEC``             event pacing (2.2), ``dep`` by default
``--hit-lat N``             L2 hit latency of a dependent access, 12 cycles
                            by default
``--axi-lat MIN:MAX``       memory latency, 40 to 400 cycles by default
``--axi-err KIND:N``        answer the Nth read or write with SLVERR
``--probe-lat N``           probe answer latency, 1 (the next cycle) by
                            default
``--credit-lat MIN:MAX``    credit return after a prefetch transfer, with
                            the fill by default (3.1)
``--issue-write N``         ``ISSUE`` value written by the credit tests
                            (10.24)
``--window N``              passes counted as steady state, 8 by default
``--full-from N``           pass N (counted from 1) and every later pass must
                            be processed in full mode and issue prefetches
``--max-drops N``           more than N dropped accesses fail the run
``--min-shed N``            fewer than N shed requests fail the run
``--min-taken N``           fewer than N rows that the model judges stale
                            at a taken key-list slot fail the run
``--min-pf N``              fewer than N prefetches taken by the L2 fail the
                            run
``--reallocs N``            in ``realloc_wrap``, the owner of the Nth
                            reallocation of the way repeats the lines (16)
``--phase-offset N``        in the throttle test, start the uncorrelated
                            phase N events into an epoch
``--flush-check``           flush every partition at the end and compare
                            its DRAM rows with the model
``--key-check``             flush at the end and check the row of every new
                            key (4.5)
``--watchdog N``            cycles without progress that fail a run
``--keep-going``            record every failure and run on
``--xgen SPEC``             demand translations of the MMU (2.3)
``--xsame``                 translations repeat the data trace, so pages
                            equal lines and contexts equal PC hashes
``--xpace dep|every:N``     pacing of the demand translations
``--xlat-en 0|1``           ``CTRL.XLAT_EN``, set by default with MMU
                            traffic
``--mmu-ready P``           ``mmu_pf_ready_i`` high with probability P
``--walk-lat MIN:MAX``      page walk latency, 20 to 200 cycles by default
``--tlb-bypass``            every translation misses the TLB
``--xreserved P``           a type 3 MMU event after a share P of demands
``--min-xpf N``             fewer than N translation prefetches taken fail
                            the run
``--min-xdrops N``          fewer than N MMU events dropped at a full
                            translation skid buffer fail the run
``--min-xshare N``          fewer than N cycles with 4 translation requests
                            in flight fail the run
``--min-xshed N``           fewer than N translation requests shed fail the
                            run
``--no-xdrops``             any MMU event dropped fails the run
``--no-data-shed``          any data request shed after the first pass
                            fails the run
==========================  ===============================================

A run prints the port counts, the mode, the three invariants, the cover
points of section 6, the figures of section 8, the first divergence from the
model and a closing line ``result PASS`` or ``result FAIL`` with the first
failure. The exit status is zero only for a pass.

2. Stimulus
===========

2.1 Trace generators
--------------------

A generator produces demand accesses (line, PC hash, partition, NS). Lines
are drawn at random over the 38-bit line space and never repeat within a
structure, so that consecutive nodes share no cache set or row. PC hashes are
spread over the 16 sets of the PC table unless ``sameset=1`` is given. The
generators are listed below.

==============  ===============================  ===============================
Generator       Options                          Access pattern
==============  ===============================  ===============================
``listwalk``    nodes, pcs, passes, chunk        one scattered list per PC, the
                                                 PCs interleaved in random runs
                                                 of 1 to ``chunk`` accesses
``interleave``  as ``listwalk``                  lists walked in strict
                                                 round robin, one access each
``tree``        depth, lookups, keys, passes     binary search from the root of
                                                 a scattered tree
``hash``        buckets, chain, lookups, passes  bucket head (one PC) then chain
                                                 nodes (a second PC)
``alias``       hubs, variants, len, passes      a hub line preceded and
                                                 followed by different lines in
                                                 each variant
``selfloop``    lines, repeat, passes            every line repeated back to
                                                 back
``shared``      nodes, offset, passes            two PCs on one list, the second
                                                 ``offset`` nodes behind,
                                                 alternating
``random``      count, pcs, lines                uncorrelated lines, or random
                                                 picks among ``lines`` lines
``phase``       warm, count, then as             ``warm`` passes of a list walk,
                ``listwalk``                     ``count`` uncorrelated lines,
                                                 then the same walk again
``conflict``    lines, sets, passes              a loop over lines whose rows
                                                 share one metadata cache set,
                                                 or ``sets`` consecutive sets
``blend``       nodes, passes, hot, fresh        a list walk on one PC, each
                                                 access followed by one of a
                                                 second PC to a hot line, or
                                                 to a fresh line every
                                                 ``fresh``-th time
==============  ===============================  ===============================

Every generator also takes ``part``, ``parts`` (PCs spread over partitions)
and ``ns``. The ``alias`` pattern follows the aliased micro-benchmark of
*Exploiting Historical Context in Irregular Data Prefetching*, section 8.1.

2.2 Pacing
----------

With dependent pacing each stream (PC, partition and NS) issues its next
access only once the L2 model has answered its previous one, as a core
chasing pointers would. The answer takes the hit latency, the rest of the
fill time of a prefetch still in flight, or a miss latency drawn like a
prefetch fill (80 to 200 cycles). The L2 takes at most one demand per cycle
and holds at most 8 events waiting for the port, so the number of streams
sets the memory-level parallelism. Streams are served oldest trace position
first from a look-ahead of 2,048 accesses. Every generator test,
``perf_listwalk`` and ``perf_throttle`` use this pacing.

The fixed-rate paces below are kept for the port-rate target
(``perf_throughput``), for the saving of sampled mode at the rated intake
(``perf_throttle_rated``), for ``fixed_rate_stress`` and for the directed tests
that need a given event rate. The L2 never stalls, so an event that finds
``ev_ready_o`` low fails the run.

===================  ====================================================
Pace                 Offer
===================  ====================================================
``dep``              dependent pacing, the default
``every:N``          one event every N cycles
``burst:N:GAP``      N events on consecutive cycles, then GAP idle cycles
``random:P``         an event in a cycle with probability P
===================  ====================================================

2.3 Translations
----------------

The MMU model takes demand translations (page number, context identifier,
partition, NS) from the generators of section 2.1, which then produce page
numbers in place of lines and context identifiers in place of PC hashes. A
list walk is a page-level pointer chase, ``tree`` a search tree and ``hash``
hash probes, each over pages drawn at random from the 38-bit page space.
With ``--xsame`` the translations are the data trace itself, taken from the
same generator and seed, so every page equals a line and every context
identifier equals a PC hash. ``--gen none`` runs translations alone.

With dependent pacing each context stream issues its next translation once
the previous one is ready. A TLB hit is ready after 2 cycles, a walk after
its walk latency, and a hit on a prefetched translation after the rest of
its walk. ``every:N`` offers one translation every N cycles, and with
``--tlb-bypass`` each of them gives one MMU event, which sets the MMU event
rate of the perf tests. The MMU holds at most 8 events waiting for the port.

3. Port models
==============

3.1 L2 model
------------

The L2 model is a tag-only cache of 2 MB with 64-byte lines, 16 ways and LRU
replacement. Each demand access is looked up and produces the events below.
A plain hit produces no event.

======================================  ======  =============================
Case                                    Type    Note
======================================  ======  =============================
miss                                    0       the line is allocated
hit on a prefetched line not yet used   1       ``late`` when its fill is
                                                still in flight
eviction of a prefetched line not used  2       by a demand or a prefetch
======================================  ======  =============================

A prefetch transfer allocates the line as prefetched, and its fill completes
80 to 200 cycles later. Each completed prefetch returns one ``pf_credit_i``
pulse, at most one per cycle. With ``--credit-lat`` the credit is returned
after a latency of its own, drawn apart from the fill. A prefetch of a line already present is counted
as redundant and also returns its credit. Probes are answered in order, one
per cycle, after the probe latency. A line present or in flight is a hit.
``pf_ready_i`` and ``probe_req_ready_i`` can be lowered at random.

The port logic of the L2 model is reset with the block, so pending credit
returns and probe answers are discarded. The tag contents are kept. The reset
test drives random credit pulses and probe answers while the block is in
reset, which the block must ignore.

3.2 AXI memory model
--------------------

The memory holds rows sparsely and reads every unwritten row as zero, so the
partition regions are zero-filled at start. Read data is taken when the read
address is accepted. Every transaction is answered after a random latency of
40 to 400 cycles. ``ARREADY``, ``AWREADY`` and ``WREADY`` are random in every
cycle, and ``RVALID`` and ``BVALID`` are withheld at random. Read beats of
different IDs are interleaved at random, and reads of one ID return in order.

A written row is compared with the model once all four beats have arrived,
and it reaches the memory only with its write response. A read accepted
between the last beat and the response therefore returns the old row, which
AXI allows, so the block must wait for the response. A reset abandons every
transaction in flight. A write cut by reset before its last beat is never
applied, and one whose beats had all arrived is applied. A chosen read or
write can be answered with SLVERR.

The model checks the rules below and fails the run at the first violation.

=============================================  ================================
Rule                                           Source
=============================================  ================================
``AxLEN`` 3, ``AxSIZE`` 4, ``AxBURST`` 1,      interface 2.4
``AxCACHE`` 0011, ``AxPROT`` 010
address 64-byte aligned, within 44 bits        interface 2.4
address inside a programmed partition region   interface 2.4
``WSTRB`` all ones, ``WLAST`` on beat 4 only   interface 2.4
at most 16 reads and 8 writes outstanding      interface 2.4
at most one read and one write per row         interface 2.4
no read of a row with its write outstanding    interface 2.4
no write of a partition raised on AW from the  interface 6.2
cycle after an invalidate ``CMD`` write until
the command completes
no write of a partition raised on AW from the  interface 6.3
second cycle after an error response until
the invalidate completes
valid held with stable payload until ready     AXI4
=============================================  ================================

A write counts as issued in the cycle its ``m_axi_awvalid_o`` rises, because
a raised valid may not fall before its handshake. A write raised before a
fence and accepted after it is counted and printed.

3.3 APB driver
--------------

The driver makes APB4 transfers of a setup and an access phase. It programs
the four partitions (bases 4 GB apart, size 18 unless given), ``METHOD``,
``FILTER``, ``EPOCH_LEN``, ``DECAY``, ``ISSUE`` and ``CTRL`` from the command
line, and reads ``STATUS``, ``IRQ_STATUS`` and the 51 PMU counters. Every
write is mirrored to the model, which says whether the write must be refused,
and the answer on ``pslverr_o`` is compared with it.

3.4 MMU model
-------------

The MMU model holds a TLB of 64 entries with LRU replacement and a prefetch
buffer of 16 entries in fill order, both keyed by page, context and
partition. Each demand translation produces the events below. A TLB hit
produces no event.

=================================================  ======  ======================
Case                                               Type    Note
=================================================  ======  ======================
TLB miss that walks the page table                 0       filled into the TLB
TLB miss that hits the prefetch buffer             1       ``late`` while the
                                                           prefetch walk runs
prefetched translation evicted from the buffer     2       by a later prefetch
unused
=================================================  ======  ======================

A prefetch taken on ``mmu_pf`` starts a walk of 20 to 200 cycles into the
prefetch buffer. One of a translation already in the TLB or the buffer is
counted as redundant and dropped. ``mmu_pf_ready_i`` is drawn in every cycle
from ``--mmu-ready`` unless a test holds it.

The MMU model is not reset with the block. An event it offers stays on
``mmu_ev_i`` through a reset of the block and is taken at the first edge
with ``mmu_ev_ready_o`` high, and no edge at which ``rst_ni`` is low counts
as a transfer on either MMU port. A reset of the MMU alone drops its TLB,
its buffer and the events it holds, and keeps both ports idle for the
cycles of the reset.

4. Checks
=========

4.1 Lockstep with the model
---------------------------

The model takes each cycle in the order below.

1. Each event accepted two cycles earlier, with its drop flag from
   ``obs_drop_o``, and ``obs_sampled_o`` and ``obs_part_off_o`` of its
   acceptance cycle. Register writes, bus errors and walk completions are
   placed among the events by the edge at which they happened.
2. The ``obs_acc`` record of the cycle, which processes the access in the
   mode and with the shed requests it reports. A shed flag is legal only for
   a request the access issued. A training queued by an access whose
   predict was shed is a divergence unless a sampled-mode stamp can be due
   (datasheet section 5.2), because a full queue sheds the training as well.
   The batch shed flag is legal only for an access that triggers a batch in
   full mode. Such a trigger still resets the model's batch counter, and no
   batch record may follow it.
   A new key is inserted into the model's filter
   by the access that queues its training, and a shed training of a new key
   inserts nothing. A record with the filter-clear flag empties the model's
   filter before its key decision.
3. The other observation records (``obs_upd``, ``obs_merge``, ``obs_batch``
   with its cycle, then the valid ``obs_pf`` records in record order, each
   with its cycle and record number).
4. Changes of ``obs_sampled_o`` and of the data degree in ``obs_degree_o``
   bits 2:0.
5. Register writes, walk completions, bus errors and rows written on AXI.

Ahead of step 2 the model also takes the ports of the cycle that the
translation class needs: the L2 handshake of the cycle, ``obs_req_o``,
``obs_mmu_o``, ``obs_part_off_o``, ``obs_degree_o`` and the ``mmu_pf`` port.
Each MMU handshake is passed with its cycle, at the latest two cycles after
it. The classes of the records are read from their top bits
(*Wryneck-PF Translation Prefetching Specification*, section 9).

Every ``obs_merge`` record is judged exactly at the access count that its
age gives, which is the latest count congruent to *i* + 1 + age modulo 256
that the PC entry has reached (*i* is the predict's key index). The model
keeps a taken flag for each listed key. A row matches the listed keys of its
key's line at an index congruent to *i* whose flag is clear. It must be
stale when its entry was reallocated or it matches none, a tag miss when its
key tag differs, and merged otherwise, and a merged row sets the flag of
every key it matched. A key that leaves the list takes its flag with it, so a
new key in the slot starts clear.

The model numbers the allocations of the PC table without wrapping, and
every predict keeps the number of the allocation that issued it. The records
of one entry come in the order in which the combiner judged them (datasheet
section 7), so a row recorded after an ``obs_merge`` or ``obs_batch`` record
of a later allocation of its entry was judged after the reallocation. Such a
row must be stale, and a merge or tag miss is a divergence. Between the
``obs_acc`` record of the reallocation and the first record of the new
allocation, the ports do not show whether a row was judged before the
reallocation. A stale record in that window is accepted with its age
ignored, and a merge or tag miss is judged on the old allocation as far as
it went. The run prints how the records were judged on a ``model`` line,
with the rows merged into a later key of their line and the rows stale
because the slot had already taken a row.

A drop in ``obs_pf`` records 0 to 3 is matched to the line handled in that
position of its cycle. A trigger batch and a merge batch of one access can
hold the same line, and only the position tells the copy that was dropped.
Walk completions are taken from ``obs_walk_done_o``, one per pulse and
partition, so the invalidate of every bus error reaches the model, also one
whose completion raises no new edge on ``irq_o``.

The model clears its filter only at a flagged ``obs_acc`` record and checks
the flag against the clears it knows. A walk completion makes the flag due
from the cycle after its pulse, and a ``PART_CFG`` write that enables a
disabled partition from the second cycle after its APB access cycle. The
first record given from that cycle on must carry the flag, and a flag on any
other record is a divergence. The fence of a walk is lifted in the cycle of
its pulse, so the completion is passed to the model ahead of the events
accepted in that cycle. A flagged record that reaches the model before its
clear waits up to 4 cycles for it. Accesses of every PC may be in flight at
a clear.

Every ``STATUS`` read is compared with the model's ``ENABLED``, ``BUSY`` and
``ERROR`` fields, and with ``CMD_BUSY`` where the model has no command. A read
within 8 cycles of a command, a completion, a bus error or a partition write
is not compared, because those reach ``STATUS`` and the observation outputs
in different cycles. The model refuses partition and ``CMD`` writes by the
rules of interface 6.4, and every refusal it expects must come with
``pslverr_o``.

The model also keeps a ledger of the prefetch credits (datasheet section
4.9). It takes the prefetch port in every cycle, and an ``ISSUE`` write at
the end of its access cycle, apart from the event order above. A prefetch is
outstanding from its transfer until a ``pf_credit_i`` pulse returns it, and a
pulse with none outstanding at the start of its cycle returns nothing.
``pf_valid_o`` high while the prefetches outstanding are not fewer than
``CREDITS`` is a divergence. The harness counts the prefetches that the L2
holds on its own (4.3).

Each record is checked for legality and compared with the model. Batches are
compared line by line, the prefetch outcomes against the model's batches less
the drops it has checked, and every row written to memory against the row the
model holds after the trainings reported so far. The first divergence stops
the run and is printed with the batch or row concerned.

The MMU intake is judged two cycles behind the ports, from the record of
``obs_mmu_o`` that describes the cycle. A cycle is free when it has no L2
handshake and ``obs_req_o`` bits 20:16 read 0. The model keeps its own copy
of the translation skid buffer and checks the decisions listed below.

==============================  =============================================
Observation                     Check
==============================  =============================================
``obs_mmu_o`` bit 18            exactly, from the type and ``CTRL.XLAT_EN``
                                as it stood before the handshake edge
``obs_mmu_o`` bit 17            set exactly when 8 events wait and none
                                leaves in the cycle
``obs_mmu_o`` bit 16            set exactly in a free cycle with an event
                                waiting or arriving, and the oldest takes the
                                next number of the shared count
second classification           rule 2 from ``obs_part_off_o`` of the entry
                                cycle, then the secure rule
MMU accounting                  ``XLAT_EV_ACCEPTED`` equals counters 65 to
                                71 plus the events in flight, at most 16
translation share               a translation request is shed exactly
                                when ``obs_req_o`` bits 15:13 in the cycle of
                                its ``obs_acc`` record plus the translation
                                pushes ahead of it reach 4, and bits 15:13
                                never exceed 4
translation degree              ``obs_degree_o`` bits 5:3 follow the table of
                                the specification, section 7
translation queue               record 5 takes the oldest line for a
                                transfer and the next line for a stale or
                                flushed drop, by the rules of section 6
``mmu_pf`` port                 every transfer carries the line of the next
                                record 5 transfer with the context identifier
                                of its PC entry, and a presented payload
                                holds until its transfer outside reset
==============================  =============================================

The ``obs_acc`` record and the ``obs_req_o`` value beside it both describe
the cycle in which the PC table decided the access (datasheet section 7),
and bits 15:13 give the translation requests in flight at the start of that
cycle (specification, section 9). The share is judged on that one value, and
a record of the class without it is a divergence. The return to full mode
is taken from the fall of ``obs_sampled_o``, which sets the translation
degree to 1, and an epoch end in full mode is judged 8 cycles after it,
unless ``obs_sampled_o`` rose in between. Translation prefetches
are compared in their own order, apart from the data prefetches. The mode
rules count data trainings alone, so the model lets an epoch count as low
only when a data training falls in its window.

Each transfer on ``mmu_pf`` in full mode gives the model a metadata-prefetch
lookup of the page number with class 1 (specification, section 6), when
metadata prefetching is built in and ``CTRL.MDPF_EN`` is set. A partition that
is off at the transfer, with no change of that state in the 8 cycles before,
gives none. The block reports neither the cycle of a lookup nor whether its
prefetch was sent, so each lookup is given a window from its transfer to
``ISSUE.MDPF_WAIT`` + 4 cycles after it. The lookup is a member when the
model's filter holds the page number at a check in any cycle of the window. A
member may have had its prefetch dropped by the share when a cycle of its
window starts with requests in flight that, with the translation requests
queued in it, reach 4. A cycle missing from the model's record counts as such
a cycle. The model keeps no row for these prefetches, because a metadata
prefetch reads its row without changing it.

4.2 Invariants
--------------

The three invariants of the specification (section 7) are checked apart from
the comparison with the model, each by its own code, and every run prints
how often each was checked and how often it failed. A violation stops the
run.

======  ==============================================  ==========================
Number  Check                                           When
======  ==============================================  ==========================
1       every line of a batch is held in the row of a   every ``obs_batch``
        key in that PC entry's key list, asked of the   record, before the batch
        model's rows (``line_in_key_rows``)             is compared
2       a read of a row returns the data of the last    every AR handshake of a
        write of that row raised on AW before it, by    row written before
        issue order in the AXI model
3       accesses accepted at the port equal those       every cycle
        reported on ``obs_acc`` plus those dropped
        plus those in flight, with 0 to 24 in flight
======  ==============================================  ==========================

Accepted events are numbered as the block numbers them. An L2 event takes
the next number at its handshake and an MMU event when it enters the
pipeline, so the ``seq`` of every record is looked up in one table that
holds both classes. The third invariant covers the L2 port alone. The MMU
port has its own accounting (4.3).

For the third invariant the harness classes every event at acceptance. Type 3
is filtered, type 2 is feedback, a type 0 or 1 event of a partition that
``obs_part_off_o`` reports in that cycle is filtered by rule 3, a secure
event with ``CTRL.SECURE_TRAIN`` clear is filtered by rule 4, and every other
event is an access.

4.3 Port checks
---------------

The checks below run in every cycle of every test.

=================================================  ============================
Check                                              When
=================================================  ============================
``ev_ready_o`` high whenever out of reset          every cycle
outputs quiet and APB answering ``pslverr`` with   every cycle in reset
zero data while in reset (interface 1.1)
``pf_valid_o`` only while the L2 holds fewer       every cycle
prefetches than ``CREDITS`` (datasheet 4.9),
counted at the ports
a fall of ``pf_valid_o`` without a transfer        every cycle
dropped by the head record of the next cycle,
unless it is the withdrawal of 10.24
a withdrawn line offered next, unless the head     every cycle
record drops it first
every prefetch transfer matches the next           every transfer, within 64
issued head record of ``obs_pf``                   cycles
``obs_pf`` records 0 to 3 only recent, queue       every cycle
full or flushed, record 4 never recent or queue
full, ``obs_pf_valid_o`` high exactly when a
record is valid
at most four probes outstanding, probe request     every cycle
held until accepted, none without the probe
``pf_o`` unchanged while ``pf_valid_o`` stays      every cycle
high without a transfer
no stale head record of a line that                every cycle
``pf_valid_o`` offered in the cycle before
``obs_drop_o`` only two cycles after an event      every cycle
no assertion of the design fails                   every cycle
progress within the watchdog limit                 every cycle
=================================================  ============================

The MMU port is checked in every cycle as listed below. The harness keeps
its own copy of the 8-entry translation skid buffer. A cycle is free when
no L2 event is accepted in it and bits 20:16 of ``obs_req_o`` read zero,
and the oldest MMU event enters the pipeline in every free cycle in which
one waits. Events are classified at the handshake and at entry by the rules
of the translation specification, with ``CTRL.XLAT_EN`` as last written
before the edge and ``obs_part_off_o`` of the entry cycle.

=================================================  ============================
Check                                              When
=================================================  ============================
``mmu_ev_ready_o`` high out of reset, low with     every cycle
``mmu_pf_valid_o`` in reset
``obs_mmu_o`` bits 18, 17 and 16 and the ``seq``   every cycle, two cycles
equal to the skid buffer copy                      after the events
MMU events in flight (skid buffer and accesses     every cycle
without their ``obs_acc`` record) at most 16
``obs_acc`` records of the translation class in    every record
entry order, on a ``seq`` an MMU event took, and
records of the data class never on one
a translation training shed only with 3 or more    every record
translation requests in flight
``obs_req_o`` bits 15:13 at most 4, bits 20:16 at  every cycle
most 16
a presented translation prefetch keeps its         every cycle out of reset
payload until taken, and none is newly presented
in a cycle of sampled mode that follows another
every transfer on ``mmu_pf`` reported taken in     one cycle after the
``obs_pf`` record 5 with its page, partition and   transfer
NS, and no record 5 taken without one
``obs_pf`` record 4 never of the translation       every cycle
class, records 0 to 3 of that class only recent,
queue full or flushed, record 5 only taken,
stale or flushed
=================================================  ============================

The data request queue check of 4.1 takes only the ``obs_acc`` records of
the data class, because translation requests never enter that queue. The
epochs of the degree check count both classes by the cycle in which each
event took its number. The data degree counts type 1 and type 2 L2 events,
and the translation degree, checked in every run that sets
``CTRL.XLAT_EN``, counts type 1 and type 2 MMU events against the same
rules. ``STATUS.XLAT_DEGREE`` is compared with bits 5:3 of
``obs_degree_o`` in the setup phase of every read.

Every MMU handshake is also passed to the reference model in its cycle,
ahead of the observation records of the cycle two edges later, and the
model judges the intake, the translation records and the translation
degree on its own.

The translation counters are read only in runs that set ``CTRL.XLAT_EN``
or accept an MMU event, because a block without translation prefetching
leaves their offsets unmapped.

4.4 End of run
--------------

A run ends by draining the block until no transfer or record has been seen
for 64 cycles, with no AXI transaction or probe outstanding. The PMU counters
are then read and compared with the counts below. The counters the model
knows exactly are compared with the model as well.

=====================================  ======================================
Counter                                Expected
=====================================  ======================================
``EV_ACCEPTED``                        events accepted at the port
``EV_DROP_FULL``                       ``obs_drop_o`` pulses
``EV_FILT_RESERVED``                   type 3 events
``EV_FILT_DISABLED``                   events of a partition reported on
                                       ``obs_part_off_o`` at acceptance
``EV_FILT_SECURE``                     secure events with
                                       ``CTRL.SECURE_TRAIN`` clear
``EV_FEEDBACK``, ``PF_UNUSED``         type 2 events
``EV_TRAINED``                         ``obs_acc`` records
``SHED_PREDICT``                       shed predict flags of ``obs_acc``
``SHED_TRAIN``, ``SHED_TRAIN_NEW``     shed training flags of ``obs_acc``,
                                       against the sum of the two
``SHED_BATCH``                         batch shed flags of ``obs_acc``
``PF_USEFUL``, ``PF_LATE``             type 1 events, and those with ``late``
``PF_ISSUED``                          prefetch transfers
``FILLS``                              read transactions without an error
                                       response
``DRAM_READ_BYTES``                    64 bytes for every read transaction,
                                       with or without an error response
``WRITEBACKS``, ``DRAM_WRITE_BYTES``   write transactions answered on B,
                                       with OKAY or not, 64 bytes each
``BUS_ERRORS``                         transactions with an error response
``MODE_CHANGES``                       changes of ``obs_sampled_o``
=====================================  ======================================

The translation counters are read as well and compared with the counts
below.

=====================================  ======================================
Counter                                Expected
=====================================  ======================================
``XLAT_EV_ACCEPTED``                   MMU events accepted at the port
``XLAT_EV_FILT_RESERVED``,             events filtered at the handshake by
``XLAT_EV_FILT_OFF``                   type 3 and by ``XLAT_EN``
``XLAT_EV_DROP_FULL``                  events dropped at a full skid buffer
``XLAT_EV_FEEDBACK``                   type 2 events that entered
``XLAT_EV_FILT_DISABLED``,             events filtered at entry
``XLAT_EV_FILT_SECURE``
``XLAT_EV_TRAINED``                    ``obs_acc`` records of the class
``XLAT_PF_ISSUED``                     transfers on ``mmu_pf``
``XLAT_PF_USEFUL``, ``XLAT_PF_LATE``   type 1 events that entered, and those
                                       with ``late``
``XLAT_PF_RECENT``                     recent outcomes of the class
``XLAT_PF_DROP_STALE``                 stale and flushed lines of the class
``XLAT_PF_DROP_FULL``,                 at least the queue-full records and
``XLAT_SHARE_SHED``                    the shed trainings of the class
=====================================  ======================================

With nothing in flight, ``XLAT_EV_ACCEPTED`` must equal the sum of counters
65 to 71. ``EV_TRAINED`` counts the data class alone, and the shed counters
count both classes.

The lockstep adapter also compares counters 64 to 79 with the model once the
run has drained (``Lockstep::check_xlat_counters``). ``XLAT_SHARE_SHED`` must
lie between the translation requests shed by the share and that number plus
the lookups whose prefetch may have been dropped (4.1), and it is compared
exactly when there are none. The end of a run in the harness does not yet
call this comparison, so the runs of ``make test`` compare these counters
only with the counts above.

The five memory counters are counted by the lockstep adapter from the
transactions of the AXI model, and each must match exactly. A read answered
with ``SLVERR`` on any beat is one error response, so it counts in
``DRAM_READ_BYTES`` and ``BUS_ERRORS`` but not in ``FILLS`` (datasheet
section 8.6). After a ``PMU_CTRL`` clear the five are not compared until the
next reset, because a clear can drop increments on their way. With nothing in
flight, ``EV_ACCEPTED`` must equal the sum of ``EV_TRAINED``,
``EV_FEEDBACK``, the three filter counters and ``EV_DROP_FULL``.

The model predicts counters 0 to 12, 24 to 38 and 44 to 51, and each is
compared with it, as are counters 20, 21 and 41 to 43 from the lockstep
adapter. It also predicts counters 64 to 79, which are compared as given
above. ``SHED_TRAIN`` and ``SHED_TRAIN_NEW`` are told apart by the
model, which knows whether the shed training was of a new key.
``WB_DISCARD`` is predicted from a dirty flag that the model keeps for each
row. A training that changes the row sets it, and a completed write whose data
equal the row's current content clears it, whether the write is answered
with OKAY or with an error, because the row has left the cache either way. A
write of older data, such as a buffered eviction of a row that was trained
again in the meantime, leaves the flag set. The count is the number of dirty
rows of the partition when an invalidate completes, or when a flush completes
that met a bus error and so discarded its remaining dirty rows. A row is
therefore counted once, whether it was cached or waited in the writeback
buffer. A row that later trainings brought back to its DRAM content is still
dirty and is counted, as interface section 4.6 requires. The counter is not
compared while an invalidate is in progress, or after a ``PMU_CTRL`` clear
that met one. An invalidate that a bus error may or may not add after the
one it met stays open in the model to the end of a run. The counter is still
compared then, once that partition holds no dirty row, because such an
invalidate can discard nothing. Counters 13 to 19, 22, 23, 39 and 40 depend
on the cache contents and memory timing and are not compared with the model.
Every run prints the names of the counters compared and of those that were
not.

4.5 Rows after a flush
----------------------

``--flush-check`` flushes every partition that saw traffic at the end of the
run and compares every DRAM row of it, and every row its accesses could have
trained, with the model. ``--key-check`` does the same and then replays the
``obs_acc`` records through the key decision of the specification (its own
two-bank filter, the sparsity counter per PC entry and the sample class).
A new key is inserted when the access H accesses later on the same
allocation queues its training, and not when that training was shed. A
record with the filter-clear flag empties that filter as well. A PC entry
that is reached by a different PC starts a new allocation. The row of
every new key whose training was queued must hold the key's tag and each
successor at its position. Rows that a later new key took over, shed
trainings and keys whose entry was reallocated before age H are skipped and
counted.

4.6 Failures
------------

A protocol violation, an assertion, a divergence from the model, an
invariant, the watchdog or a time-out stops the run. Other failures are
recorded and the run goes on, so that one run reports every wrong counter.
``--keep-going`` records every failure and lets the run go on, which the
planted-fault runs of section 9 use.

5. Tests
========

The test list holds one test per line, with its suite, the builds it runs on,
a time limit in seconds and its arguments. Every test uses a fixed seed and
runs in lockstep. The tests are listed below.

=========================  =======  ==================================================
Test                       Suite    Purpose
=========================  =======  ==================================================
smoke_listwalk             smoke    list walk of 4 PCs
smoke_interleave           smoke    8 PCs in round robin, bursts of 32
listwalk_ctx               main     list walk, context-then-confidence ordering
tree_search                main     binary search tree
hash_chain                 main     hash chains on two PCs
aliased                    main     aliased stream at H 8
random_lines               main     uncorrelated lines, every key new
params_k4_l4               main     k 4, l 4, H 6, S 2
no_probe_ctrl              main     probe and metadata prefetch off in ``CTRL``
slow_ports                 main     2 credits, staleness 8, slow probe answers and
                                    ready. On the full build every line goes stale
                                    before its 20-cycle probe answer, so no prefetch
                                    is taken and the credits and the ready are not
                                    reached (10.22)
slow_ports_issue           main     ``slow_ports`` with staleness 40, at least 1,000
                                    prefetches taken (10.22)
fixed_rate_stress          main     list walk of 8 PCs at one event per cycle
self_successor             main     a key that is its own successor, S 1
replay_slow_fill           main     repeated training of rows whose fill is
                                    outstanding, 400-cycle memory
slot_one_row               main     one PC loops 256 lines whose rows share one
                                    metadata cache set, at one event per cycle with
                                    260-cycle fills, so a late row meets the next key
                                    of its line (10.21)
hold_slow_memory           main     a conflict walk of 64 lines in one set with
                                    3,000-cycle memory, so fills wait for write
                                    responses within the memory latency rule
shared_key                 main     two PCs sharing a key, training and predict of one
                                    row on consecutive cycles
pc_set_thrash              main     five PCs on one PC-table set with slow fills
rows_same_set              main     12 keys whose rows share one metadata cache set,
                                    so rows are written back and read again at once
reset_mid_traffic          main     reset in traffic, an event waiting from the
                                    release, an APB read whose setup phase falls on
                                    the third edge and a write completing at the third
                                    edge (refused), credits and probe answers in reset
                                    ignored
reset_axi_writes           main     reset with an AXI write missing beats, the row
                                    left unchanged in DRAM
bus_error_read             main     SLVERR on a read: partition disabled, interrupt,
                                    invalidate, write fence, re-enable
bus_error_write            main     SLVERR on a write, as above
flush_invalidate           main     flush then invalidate of a partition with its
                                    traffic in flight, every DRAM row of the partition
                                    compared with the model after each
clear_in_flight            main     8 PCs on two partitions at one event per cycle
                                    throughout (S 8, 40 to 60-cycle memory), while the
                                    filter is cleared by a flush and an invalidate of
                                    partition 1, by enabling it again after a disable
                                    and by enabling the partition of a bus error
                                    again. Accesses must be in flight at each clear
                                    and every PC must decide an access within 64
                                    cycles of it
invalidate_order           main     partition 1 fills evict dirty rows of partition 0
                                    while it is invalidated, with the write fence of
                                    6.2 and ``WB_DISCARD`` above zero
filter_rotation            main     ``FILTER.ROTATE`` 512, so the filter rotates eight
                                    times a pass, rows compared after a flush
row_aging                  main     list walk with a decay epoch every 256 events
                                    (``EPOCH_LEN`` 256, ``DECAY.SHIFT`` 0) and
                                    throttling off, so a row is aged by about 32 decay
                                    epochs between passes and the elapsed count wraps
                                    (datasheet 4.5)
mshr_new_keys              main     every MSHR busy (400-cycle memory, S 1) while new
                                    keys age, with a sampled-mode entry, every new
                                    key's row checked (4.5)
shed_slow_memory           main     list walks with rows off chip at one event per
                                    cycle and 300 to 400-cycle memory, no drop allowed
                                    and at least one request shed, every trained new
                                    key's row checked
drops_rows_off_chip        main     list walks at one event per two cycles with rows
                                    off chip, no drop allowed
burst_s1_loop              main     loop of 256 lines on one PC at H 4 and S 1,
                                    learned and then run in bursts of 32. In every
                                    judged burst the first training is shed at the
                                    sixth access and none is queued after it, and at
                                    least 16 bursts must be judged (10.17)
burst_many_pcs             main     as ``burst_s1_loop`` with 32 PCs of the
                                    ``stagger`` generator at S 4. A burst whose lookup
                                    was held by a row-update write may shed from an
                                    earlier access, and at least one such burst is
                                    required (10.17)
cold_start                 main     65,536-node walk of 32 PCs from reset, full mode
                                    and prefetches from the third pass on
registers                  main     reset values, ``pslverr`` on unmapped addresses
                                    and read-only registers, legal ranges, base and
                                    size refused while enabled
decay_every_cycle          main     a 64-line loop in bursts of 8 events with
                                    ``EPOCH_LEN`` 1, so an event follows every epoch
                                    end in the next cycle, and ``DECAY.SHIFT`` 7, so
                                    about half of the trainings meet a row aged by
                                    decay; a used prefetch and a row decayed and
                                    trained again are required
batch_one_listwalk         main     k 1 on a list walk, so the allocating access
                                    triggers its batch
batch_one_tree             main     k 1 on the tree generator
sampled_short_epoch        main     ``EPOCH_LEN`` 1, with predicts issued before a
                                    sampled-mode entry returning after its exit
method_rewrite             main     ``METHOD`` rewritten with a new ``HIST`` (6, 2, 8,
                                    then 3) and ``CTRL.ORDER_CTX`` flipped, each after
                                    the degree was lowered: the degree reloaded,
                                    batches compared after each write, a raised
                                    ``HIST`` deepening the model's rows, and every row
                                    compared after a flush
method_rewrite_s113        main     ``method_rewrite`` at seed 113, where a ``METHOD``
                                    write raises H from 2 to 8 at the edge that
                                    accepts a new key (10.20)
part_move_unclean          main     a disabled partition with rows cached refuses base
                                    and size changes and an enable during its
                                    invalidate, and accepts them once clean
bus_error_rate             main     random error responses (1 %), every error
                                    invalidate passed to the model
invalidate_errors          main     invalidate of partition 0 at one event per cycle
                                    with error responses from the command on (the
                                    second read after it, and 0.5 % at random) until
                                    every partition is idle. Rows of partition 0 are
                                    newer than DRAM at the command, ``WB_DISCARD`` is
                                    above zero and an error comes during the walk
alias_burst_k4             main     aliased stream at k 4, l 4 in bursts, a line in
                                    both the trigger and merge batch of one access
pf_port_stalled            main     ``pf_ready_i`` never high and a staleness limit of
                                    255 (k 4, l 4, H 8, S 1, throttling off) while
                                    partition 0 is flushed and then invalidated, every
                                    DRAM row of the partition compared with the model
                                    after each
relearn_after_fence        main     a flush from pass 3 and an invalidate of an
                                    14-pass walk with 300 to 400-cycle memory, each
                                    written with at least four trainings outstanding.
                                    The second pass after the pass of each completion
                                    must reach half the coverage of the last pass
                                    before the write
self_successor_slow        main     self-successor walk at H 4 and S 4 with 400-cycle
                                    fills
part_move_mdpf             main     partition 0 disabled just after a metadata
                                    prefetch read DRAM (150 to 250-cycle memory), with
                                    the issue queue full of its lines, then
                                    invalidated, moved 64 MB up and enabled.
                                    ``MDPF_SENT``, ``MDPF_HIT`` and ``MDPF_MISS`` must
                                    not rise from 8 cycles after the disable until the
                                    partition is clean, lines must be issued in that
                                    time, and the walk goes on in lockstep under the
                                    new base (10.10)
sampled_fill               main     ``EPOCH_LEN`` 1 with 1,500-cycle memory, so fills
                                    issued in full mode return in full mode after
                                    several sampled-mode entries; at least one must
                                    span four or more entries
write_around               main     a cold list walk of 8,192 nodes whose first pass
                                    enters sampled mode, so trainings of rows off chip
                                    are written around the cache, and whose later
                                    passes predict those rows in full mode. A row
                                    written in sampled mode within the largest read
                                    latency and 200 cycles of its sampled-mode read
                                    counts as written around. At least one must be
                                    read again in full mode
fence_fill                 main     96 flushes, each placed 0 to 23 cycles after a
                                    400-cycle fill of a row falls due, with two or
                                    more trainings of that row processed while the
                                    fill was outstanding, and the DRAM rows compared
                                    with the model after each (10.12)
listwalk_k4_l4             main     the walk of ``perf_listwalk`` at k 4 and l 4, for
                                    the trade of batch size against lateness, under
                                    ``make test-all`` only (10.11)
batch_one_rate             main     learned rows at k 1 and one event per cycle
                                    (10.19, 10.21)
batch_one_rate_l4          main     as ``batch_one_rate`` at degree 4, with 10,240
                                    events at one per cycle after two passes at
                                    dependent pace (10.21)
degree_at_epoch_end        main     batches ranked around a halving of the degree at
                                    the end of an epoch (10.19)
input_buffer_loss          main     batches of 16 lines and lines lost at a full input
                                    buffer (10.19)
one_row_partition          main     ``PART_CFG.SIZE`` 0, every key of the partition in
                                    one row, rows compared after a flush (10.19)
secure_four_parts          main     secure events trained in four partitions (10.19)
warm_every_cycle           main     learned rows at one event per cycle, k 2, l 4, S 1
                                    and H 8 (10.19)
prune_thin_limits          main     ``THIN_FRAC`` 7 and ``PRUNE_LIMIT`` 1 (10.19)
probe_method_same_edge     main     ``method_rewrite`` at one event per cycle, with an
                                    access accepted at the edge of a ``METHOD`` write
                                    that raises H from 2 to 8 (10.20, case 2)
probe_method_merge_h       main     ``method_rewrite`` at one event per cycle, with a
                                    predict accepted before a ``METHOD`` write that
                                    lowers H from 6 to 2 and merged after it (10.20,
                                    case 1)
probe_mode_flip_epoch      main     ``sampled_short_epoch`` at seed 112, which enters
                                    and leaves sampled mode at two consecutive epoch
                                    ends (10.20, case 3)
probe_mode_epoch_rate      main     ``sampled_short_epoch`` at one event per cycle,
                                    where the mode changes are judged by their latency
                                    from the epoch end (10.20, case 4)
probe_walk_fast_axi        main     ``flush_invalidate`` with 2 to 12-cycle memory and
                                    AXI ready and valid always high (10.20)
probe_inval_fast_axi       main     ``invalidate_order`` with the same memory (10.20)
probe_sampled_one_credit   main     ``sampled_short_epoch`` with one credit and
                                    ``pf_ready_i`` high in 30 % of cycles (10.20)
probe_bus_error_slow_axi   main     ``bus_error_read`` with ``ARREADY``, ``AWREADY``
                                    and ``WREADY`` high in 10 % of cycles and R and B
                                    valid in 15 % (10.20)
stale_limit_lowered        main     ``ISSUE`` written with ``STALE_LIMIT`` 2, 3, 4 and 5
                                    while a line has been offered with ``pf_ready_i``
                                    low for 30 to 50 cycles, then with 12 after 53 or
                                    more cycles with a line just queued behind it, the
                                    line offered in the cycle after the access cycle
                                    and dropped as stale in the next (10.22)
realloc_wrap_16            main     a predict row that returns after its PC entry's
                                    way was allocated 16 times, the last owner
                                    listing its key's line at the same index, must
                                    be stale (10.22)
realloc_wrap_16_part       main     as ``realloc_wrap_16`` with the last owner in
                                    partition 1 and the rows holding the keys' tags
                                    (10.22)
realloc_wrap_128           main     as ``realloc_wrap_16`` with 128 allocations of the
                                    way and 2,600 to 2,700-cycle memory (10.22)
realloc_wrap_128_part      main     as ``realloc_wrap_16_part`` with 128 allocations
                                    of the way and 2,600 to 2,700-cycle memory (10.22)
flush_write_error          main     four flushes of a 64-row partition, each with
                                    one of its first three writes answered with
                                    ``SLVERR``, ``WRITEBACKS`` and ``WB_DISCARD``
                                    checked in each round, and ``WRITEBACKS`` read
                                    during each flush against the B responses
                                    (10.22)
credits_kept_issue_same    main     ``ISSUE`` written with its own value while the L2
                                    holds 16 prefetches, no transfer until a credit
                                    returns (10.24)
credits_kept_stale_write   main     as ``credits_kept_issue_same``, the write changing
                                    ``STALE_LIMIT`` alone (10.24)
credits_kept_mdpf_write    main     as ``credits_kept_issue_same``, the write changing
                                    ``MDPF_WAIT`` alone (10.24)
credits_lowered_withdraw   main     ``CREDITS`` lowered from 16 to 4 with 14 prefetches
                                    outstanding and a line offered and held, which is
                                    withdrawn and taken first once fewer than 4 are
                                    outstanding, ahead of the next credit return
                                    (10.24)
credits_raised_resume      main     ``CREDITS`` raised from 4 to 8 with 4 outstanding,
                                    4 transfers ahead of any credit return (10.24)
perf_throughput            main     target 1 (section 8)
perf_latency               main     target 2
perf_listwalk              main     targets 3 and 4, full mode from pass 9 on
perf_throttle              main     target 5
throttle_mid_epoch         main     target 5 with the uncorrelated phase started 8,192
                                    events into an epoch
perf_throttle_rated        main     target 5 at one event per two cycles, with the cut
                                    at one per 4 and per 8 cycles printed
perf_throughput_xlat       main     target 1 with MMU events at one per 8 cycles,
                                    under ``make test-all`` only
perf_latency_xlat          main     target 2 with MMU events at one per 8 cycles,
                                    under ``make test-all`` only
=========================  =======  ==================================================

5.2 Translation tests
---------------------

The translation tests run the MMU model of section 3.4 beside or without the
L2 traffic, and every run with MMU traffic prints the translation figures
of section 8. The tests are listed below.

=========================  ==================================================
Test                       Purpose
=========================  ==================================================
xlat_chase                 page-level list walk of 4 contexts alone, at least
                           256 translation prefetches taken
xlat_tree                  search tree of pages alone
xlat_hash                  hash probes of pages alone
xlat_mixed                 hash probes of pages beside a data list walk, on
                           all six builds
xlat_mixed_alias           translations that repeat the data walk, so every
                           context equals a PC hash and every page a line
xlat_backpressure          ``mmu_pf_ready_i`` high in 20 % of cycles with a
                           staleness limit of 16
xlat_reset_mid             a block reset with an MMU event held through it
                           and a line presented, one with an L2 event and an
                           MMU event in the first cycle, and a reset of the
                           MMU alone with a line presented
xlat_off                   ``XLAT_EN`` clear, every MMU event filtered at the
                           handshake and the data path in lockstep as in
                           release 1.0, on all six builds
xlat_share                 cold pages at one per 4 cycles with 300 to
                           400-cycle memory, 4 translation requests in
                           flight and a request shed by the share
xlat_skid_full             MMU events in every cycle beside L2 bursts of 64,
                           the translation skid buffer full and dropping
xlat_mode_data_idle        uncorrelated data enters sampled mode beside a
                           learned page chase, then the data stops. The
                           block must stay in sampled mode and take no
                           translation line for eight epochs, and return to
                           full mode on a data list walk
xlat_sampled_ready_low     the ready held low across a sampled-mode entry
                           and past a staleness limit of 8, then raised. The
                           presented line must be taken alone
xlat_sampled_queued        as ``xlat_sampled_ready_low`` with no staleness
                           limit, so lines wait behind the presented line at
                           the entry and must be flushed (case 131)
xlat_fence                 a bus error, then a flush and an invalidate of
                           partition 0 with translation requests in flight
                           and a line presented with the ready low, each
                           completing
xlat_lookup_full           both ports issuing at one event per two cycles at
                           k 4, l 4 with slow memory (review case 129)
xlat_recent_same_set       pages equal to lines issued together, so both
                           classes enter one recent-filter set (case 130)
xlat_epoch_numbering       ``EPOCH_LEN`` 64 with MMU events filtered as type 3
                           and dropped at a full skid buffer (case 132)
xlat_enable_edge           ``XLAT_EN`` toggled 64 times with an MMU event in
                           every cycle (case 134)
xlat_reset_presented       three block resets, each with a line presented and
                           the ready raised at the reset edge (case 136)
xlat_degree_epoch          ``degree_at_epoch_end`` beside a page chase, with
                           both degrees checked (case 127)
xlat_throttle              a data walk from reset beside uncorrelated
                           translations, in full mode from pass 3 (case 139)
xlat_throttle_dense        a data walk from reset at one access per 16
                           cycles beside uncorrelated translations at one per
                           2 cycles, in full mode from pass 3 (case 139)
xlat_throttle_dense_99     the same with seed 99, an expected failure
xlat_cold_share            a data walk beside cold translations at one per 32
                           cycles, with no data request shed after the first
                           pass (case 140)
row_order_classes          three MMU misses and 24 L2 misses a round on
                           partition 0 of one row, so both classes train and
                           predict one row (10.22)
xlat_alias_latency         translation trainings on the rows of data keys
                           just ahead of the key events (10.23)
xlat_aged_hold             data at one event per 2 cycles beside an aged
                           translation head whose row waits for a fill (10.23)
=========================  ==================================================

``xlat_mode_data_idle`` waits at most 8 epochs of ``EPOCH_LEN`` 512 with
the data idle, counted once the noise accesses that the harness has already
drawn (up to 2,048) have all been offered, and fails if an L2 event is
accepted in that time. Its data walk runs through a 16 KB L2, because with
the default 2 MB L2 the walk of 1,024 lines misses only on its first pass.
The block then saw 1,024 L2 events of the walk, all of new keys, and no data
training after them, so the return rule of datasheet section 5.1 could not
fire. With the 16 KB L2 the second pass of the walk returns the block to full
mode at the end of the epoch after the one in which that pass begins.

``xlat_throttle`` starts its walk from reset, so it requires full mode from
the third pass, as datasheet section 5.2 gives for a correlated workload from
reset. The first pass has only new keys and enters sampled mode, and the
second pass returns the block to full mode at the first epoch end whose
sampled trainings reach ``MATCH_HIGH``. With seed 99 the first epoch holds
1,270 accesses of the walk and 778 MMU events, its 312 data trainings have
no match and the block enters sampled mode. The second holds the last 778
accesses of the first pass and the first 451 of the second, with 12 matches
in 32 sampled trainings, which meets ``MATCH_HIGH`` 3, so the first 451
accesses of the second pass are processed in sampled mode and the last two
passes in full mode. With seeds 100 to 102 the return comes one epoch
later, within the second pass.

``xlat_sampled_queued`` builds the case that ``xlat_sampled_ready_low``
misses. With a staleness limit of 8 every line behind the presented one is
dropped as stale before the entry, so the flush at the entry is never
reached. With the limit off, seed 92 holds 7 lines in the translation queue
at the entry, and all 7 must be flushed. A translation queue that ignores
sampled mode presents them in sampled mode, and the harness fails the run.

``xlat_throttle_dense`` runs so many uncorrelated translation trainings
beside the walk that a match rate taken over both classes would stay below
``MATCH_LOW``, and the block would then stay in sampled mode from the first
pass on. ``xlat_throttle`` cannot show this, because its translation
trainings are too few to pull the rate of the learned walk below
``MATCH_LOW``.

Seeds 99 to 101 were run on the full-build harness (``make tb``) with
``--model-trace``, which files every data training in its epoch. The counts
at every epoch end were also read from a copy of ``wry_thr`` that prints them,
and the figures below are those of the copy. At a few epoch ends of each run
they differ from the filed counts by one training, which the model files an
epoch early. The rules of datasheet section 5.1, applied to the counts of the
copy by a separate script, give the mode and the degree that the copy shows at
all 43 epoch ends of each run.

MMU events count towards ``EPOCH_LEN`` as L2 events do (Wryneck-PF Translation
Prefetching Specification, section 4), so an epoch of 2,048 events holds about
227 accesses of the walk and a pass spans 9 epochs. Only the first epoch of
pass 1 runs in full mode. It has no match and is very low, and the rest of
pass 1 makes keys of the sampled class alone. With seed 99, 299 of the 397
keys of pass 2 are therefore new and cannot match, and an epoch of full mode
in pass 2 matches at about the share of the sampled class. That share is one
in eight, which is also the reset value of ``MATCH_LOW``, so such epochs fall
on either side of the threshold by chance. The epochs of seed 99 are listed
below, with the data trainings and matches of each and the result under
datasheet section 5.1 at ``THROTTLE`` 0x312.

=======  =======  =========  =======  ======================================
Epoch    Mode     Trainings  Matches  Result
=======  =======  =========  =======  ======================================
0        full     49         0        very low, sampled mode entered
1 to 8   sampled  45         0        sampled mode kept
9        sampled  7          6        full mode resumed in pass 2
10       full     52         15       first epoch after a return
11       full     58         5        low
12       full     58         6        low, sampled mode entered
13       sampled  8          6        full mode resumed
14       full     53         8        first epoch after a return
15       full     57         6        low
16       full     56         2        low, sampled mode entered
17       sampled  7          2        sampled mode kept (8 × 2 < 3 × 7)
18       sampled  4          4        full mode resumed in pass 3
=======  =======  =========  =======  ======================================

Epoch 18 is the first epoch of pass 3 and holds the 227 accesses of that pass
that are processed in sampled mode. From epoch 19 on every epoch is in full
mode and not low. Seeds 100 and 101 also enter sampled mode again in pass 2,
once each, and return within it (4 mode changes, 455 and 454 accesses of
pass 2 in sampled mode). Both keep full mode from pass 3 by a margin of one
match. Epoch 16 of seed 100 has 7 matches in 56 trainings, exactly
``MATCH_LOW``, and epoch 17 of seed 101 has 8 in 58. With one match fewer,
seed 100 would enter sampled mode at the end of epoch 16 as seed 99 does, and
seed 101 at the end of epoch 17, which would put the first epoch of pass 3 in
sampled mode.

``wry_thr`` therefore keeps the rules of datasheet section 5.1 in the three
runs, and the model accepts every mode change of them. The statement of
datasheet section 5.2 that a correlated workload from reset stays in full mode
from its third pass does not follow from those rules when the first epoch
covers only a part of the first pass. This is an open question of the
specification, and the test keeps the expectation of section 5.2.
``xlat_throttle_dense_99`` therefore stays listed in
``dv/tests/known_failures.txt``, and ``xlat_throttle_dense`` passes by the
margin of one match.

``xlat_reset_mid`` checks that the event held through reset is taken at the
first edge out of reset. That event is filtered by rule 2,
because ``CTRL.XLAT_EN`` is clear after reset.

``sampled_fill`` runs the ``blend`` generator, in which every access of a
list walk on one PC is followed by an access of a second PC to one of 64 hot
lines or, every fourth time, to a fresh line whose row is off chip. Matching
and unmatched trainings then alternate and the mode changes often, while the
predicts of fresh lines wait 1,500 cycles for their rows. The harness takes
the sampled-mode entries from ``obs_sampled_o`` and retires the reads in
issue order, which the fixed latency keeps to within a few cycles, so a read
that returns within 16 cycles of a mode change is not counted. A predict of
such a fill must be discarded without a record (interface 5.2), which the
model checks.

The sampled-mode write-around of the datasheet, section 6.1, moved the
timing of fills and writebacks, and the earlier seeds of two directed tests
then stayed in lockstep but no longer built their case. Seeds 33, 34, 35 and
38 were tried for ``sampled_fill``. All four built the case on the design
with the write-around, and 35 and 38 also on the design without it, so seed
38 is used. Seeds 52 and 58 to 61 were tried for ``invalidate_errors``. All
five built the case with the write-around, and 52, 58 and 61 also without
it. Seed 52 is used, because with the write-around two error responses of
partition 1 come during the invalidate of partition 0.

5.1 Builds
----------

Every test runs against the model built with the same features left out,
because the model takes the build from the harness. The builds of a test are
named in its line of the test list, and most tests run on all six.
``decay_every_cycle`` does not run on ``no_decay`` and ``part_move_mdpf``
does not run on ``no_mdpf``, because each needs the feature that the build
leaves out. The translation tests run on the full build only, except
``xlat_mixed`` and ``xlat_off``, which run on all six. They are the last
lines of the list, so that the share of the reduced builds below keeps the
tests it had, and ``make test`` runs ``xlat_mixed`` on ``no_thin`` and
``no_vote`` and ``xlat_off`` on ``no_decay``. Apart from them,
twenty-nine tests run on the full build only. They are
``cold_start``, ``listwalk_k4_l4``, the target tests ``perf_throughput``,
``perf_latency``, ``perf_listwalk``, ``perf_throttle``,
``perf_throttle_rated`` and ``throttle_mid_epoch``, the probes ``input_buffer_loss``,
``one_row_partition``, ``secure_four_parts``, ``warm_every_cycle`` and
``prune_thin_limits`` of section 10.19, and the control probes
``probe_walk_fast_axi``, ``probe_inval_fast_axi``,
``probe_sampled_one_credit`` and ``probe_bus_error_slow_axi`` of section
10.20, ``stale_limit_lowered``, ``realloc_wrap_16``,
``realloc_wrap_16_part``, ``realloc_wrap_128``, ``realloc_wrap_128_part``,
``flush_write_error`` and ``slow_ports_issue`` of section 10.22, and the
five credit tests of section 10.24. Five more run on some builds only, as
listed below.

=========================  ==============================================
Test                       Builds
=========================  ==============================================
``batch_one_rate``         ``full``, ``no_mdpf``, ``no_thin``, ``no_vote``
``batch_one_rate_l4``      ``full``, ``no_mdpf``, ``no_thin``, ``no_vote``
``probe_mode_flip_epoch``  ``full``, ``no_mdpf``, ``no_thin``, ``no_vote``
``degree_at_epoch_end``    ``full``, ``no_mdpf``
``method_rewrite_s113``    ``no_probe``
=========================  ==============================================

A test can be run on a build that its line does not name by running the
harness of that build with the arguments of the line (section 1.2). The
targets of the perf tests are stated for the block as shipped. A test that
sets a ``CTRL`` bit of a feature that is left out (``no_probe_ctrl`` on
``no_probe`` and ``no_mdpf``) runs with the feature absent, which the model
follows.

``make test``, which CI runs, runs every test of the list on the full build
except ``cold_start`` and ``listwalk_k4_l4`` (``TB_RELEASE_ONLY``). On two
processors ``cold_start`` alone would add about 500 s of CPU to the
full-build runs, which are the longest chain of the target. A reduced build
runs the smoke suite, the tests of its own feature and one in three of the
main tests that run on every build. The third is taken by position in the
list, from an offset that follows the place of the build in the order
``no_mdpf``, ``no_thin``, ``no_decay``, ``no_probe``, ``no_vote``, so every
main test that runs on all six builds also runs on at least one reduced
build. A test whose line names only some builds takes the position of the
test before it, so ``make test`` also runs ``batch_one_rate``,
``batch_one_rate_l4`` and ``degree_at_epoch_end`` on ``no_mdpf`` and
``part_move_mdpf`` on ``no_thin`` and ``no_vote``. A new test in the list
joins this selection without any change to the makefiles. The feature tests
of each build are listed below.

============  =================================================================
Build         Feature tests
============  =================================================================
``no_mdpf``   registers, no_probe_ctrl, replay_slow_fill, pc_set_thrash,
              mshr_new_keys, drops_rows_off_chip
``no_thin``   registers, aliased, alias_burst_k4, params_k4_l4,
              self_successor, rows_same_set
``no_decay``  registers, row_aging, decay_every_cycle, sampled_short_epoch,
              method_rewrite, rows_same_set
``no_probe``  registers, no_probe_ctrl, slow_ports, pf_port_stalled,
              alias_burst_k4, method_rewrite_s113
``no_vote``   registers, aliased, alias_burst_k4, listwalk_ctx, shared_key,
              hash_chain, batch_one_tree
============  =================================================================

``registers`` reads the build register, so it runs on every build. The list
of a build is kept in ``TB_FEATURE_<build>`` of ``dv/tb/tb.mk``, and a name
there that the test list does not hold fails the target. ``make test-all``
runs every test of the list on all six builds, ``cold_start`` included, which
is 376 runs at present against 218 in ``make test``. It is not part of CI and
must pass before a release.

6. Cover points
===============

Every run prints the port-level cover points below with their counts. A
point that stays at zero over the whole suite is a hole in the stimulus.

==========================================  ===================================
Cover point                                 Seen at
==========================================  ===================================
access processed in sampled mode, predict   ``obs_acc``
shed, training shed, new-key training shed
batch after a merge, on the access count,   ``obs_batch``
empty, of 16 lines
merge done, stale, tag miss, filled row     ``obs_merge``
merged at age above 0
training written, unchanged, discarded      ``obs_upd``
line issued, recent, queue full, probe      ``obs_pf``
hit, stale, flushed, several records in
one cycle
lines lost at a full input buffer           ``obs_pfdrop_*``
access dropped at a full skid buffer        ``obs_drop_o``
sampled mode entered, full mode resumed,    ``obs_sampled_o``, ``obs_degree_o``
degree halved and raised
credits exhausted, prefetch held by ready   prefetch port
four probes outstanding                     probe port
16 reads outstanding, 8 writes outstanding  AXI port
reads and writes outstanding together,      AXI port
read beats interleaved across IDs
bus error response                          AXI port
partition command completed                 ``irq_o``
==========================================  ===================================

Runs with MMU traffic also print the points below. They are not yet points
of the plan.

==========================================  ===================================
Cover point                                 Seen at
==========================================  ===================================
translation request shed, translation       ``obs_acc``
access in sampled mode
translation line recent, queue full,        ``obs_pf`` records 0 to 3 and 5
flushed, stale
translation prefetch taken, taken in        translation prefetch port
sampled mode, held by ``mmu_pf_ready_i``
MMU event filtered with translation off,    MMU event port
dropped at a full translation skid buffer,
translation skid buffer full
translation share reached                   ``obs_req_o`` bits 15:13
==========================================  ===================================

The points of the first table are kept one per line, by the name the testbench
prints, in ``dv/coverage/plan_points.txt``. The testbench also prints
``batch trigger shed`` for the batch shed flag of ``obs_acc``, and ``offer
withdrawn by a CREDITS write``, ``withdrawn line offered again`` and
``withdrawn line dropped at the head`` for the withdrawal of 10.24, which are
not points of the plan. ``make coverage`` sums them over
the full-build runs and fails when one of them stays at zero. The runs of the
other builds are not counted. Line and branch coverage of the RTL and the
cover properties bound into the design are described in *Wryneck-PF RTL
Coverage*.

7. Running the tests
====================

``make test`` runs the unit tests and the top-level runs of section 5.1 on
all six builds. Each build has its own harness and its own runner, and the
runner of a build starts as soon as its harness is built. No top-level run
waits for the unit tests. Each runner starts its longest tests first.

Verilator only writes the C++ of a harness, and a sub-make compiles its
files on the make jobserver, so the compilers of all builds share the ``-j``
limit. Every file is compiled at ``TB_OPT`` (``-O1``), except
the Verilated constructors and initial code, which run once and are compiled
at ``-O0``. The harness and model sources that do not include the Verilated
model are compiled once into ``build/tb/shared/libwry_tb.a`` and linked into
every harness. When ccache is installed every compile goes through it, with
its cache in ``build/ccache`` unless ``CCACHE_DIR`` is set. CI starts from an
empty cache, so only files compiled twice within one run are saved.

The full harness followed by ``perf_listwalk`` is the longest chain of the
target, so the full harness is built first, and the full runner is held to
half of ``TB_JOBS`` runs at once so that the other harnesses get their slots.
Building them after the full harness also keeps the compilers within memory.
The unit tests start once every harness is built. The other harnesses, the
unit tests and the runs of the other builds are started with ``nice``, so
that the full-build runs keep their processors.

The runners take their run slots from the make jobserver, one slot for every
run beyond the first, so ``make -jN test`` keeps at most N jobs of harness
builds, unit tests and runs in flight. A harness build counts as one job
whatever its compile jobs. Without a jobserver a runner starts up to
``TB_JOBS`` runs at once. ``TB_JOBS`` is the number of processors by default,
which follows ``taskset``.

Each run prints one line with its verdict, its wall-clock and CPU time and the
target and figure lines of the run. The verdicts are listed below.

=======  ====================================================================
Verdict  Meaning
=======  ====================================================================
PASS     exit status zero and closing line ``result PASS``
FAIL     any other end, including a crash, a time-out or a missing result
         line, for a test not listed in ``dv/tests/known_failures.txt``
XFAIL    a failure of a listed test
XPASS    a pass of a listed test, counted as passed and flagged
=======  ====================================================================

A runner records its runs in ``build/tb/<build>/results.tsv`` and every unit
target records its status under ``build/unit/status``, so that a failure in
one part does not stop the others. ``make test`` then reads the records and
closes with one line ``N passed, M failed, K expected failures`` for the
whole target. ``N`` counts the unit targets and top-level runs that passed,
``M`` the unexpected failures and every unit target or run of the test list
without a record, and ``K`` the listed failures. The target fails when ``M``
is above zero. Logs are kept per build and test under
``build/tb/<build>/logs``.

The full-build harness carries the coverage instrumentation of ``make
coverage`` (*Wryneck-PF RTL Coverage*, section 1), and every full-build run
writes its coverage data file. The instrumentation only counts, so the cycle
counts, and with them the figures of section 8, are those of an
uninstrumented harness.

The make targets of the test flow are listed below.

=====================================  ======================================  ==============================
Target                                 Runs                                    Does not run
=====================================  ======================================  ==============================
``make test``                          the unit targets and the top-level      the coverage report, formal
                                       runs of section 5.1 on all six builds   proofs and planted faults
``make test-all``                      ``make test`` with every top-level run  as ``make test``
                                       of the list on all six builds
``make top``                           the top-level runs of ``make test``     the unit targets
``make unit``                          the unit targets, stopping at the       the top-level runs
                                       first failure
``make coverage``                      the coverage report over the recorded   the other builds, which are
                                       full-build runs, running them first     not instrumented
                                       only when their record is missing or
                                       older than the harness
``make top-suite BUILD=b ONLY=t,t``    selected tests of one build, with a     the tally of ``make test``
                                       closing line of its own
=====================================  ======================================  ==============================

Longer list walks and other seeds are run by calling the binary directly.

8. Targets and figures
======================

The perf tests measure the targets of the requirements and print each figure
with the make target that ran it, as met or missed. A missed target fails its
test, and the test is then listed in the known-failures file with the figure.
A figure taken while the block was in sampled mode or issued no prefetch is
reported as not measured, which also fails the test. The targets and their
measurement are listed below.

======  ===========================================  ============================================
Target  Requirement                                  Measurement
======  ===========================================  ============================================
1       one event per cycle in bursts of 32, and     ``perf_throughput``: a 1,024-node walk of
        one per two cycles over 100,000 events,      4 PCs through a 16 KB L2, warmed for two
        no drops while rows hit on chip              passes, then 100,000 events at
                                                     ``burst:32:32`` and 100,000 at ``every:2``.
                                                     Drops counted from ``obs_drop_o`` and
                                                     ``EV_DROP_FULL``, shed requests from
                                                     ``obs_acc`` and shed batch triggers from
                                                     ``SHED_BATCH``, and all three must be
                                                     zero. A leg
                                                     with accesses in sampled mode or a predict
                                                     hit rate under 0.95 is not a measurement.
2       first prefetch within 12 cycles of a key     ``perf_latency``: after three passes of a
        event whose row is on chip                   1,024-node walk, the accesses of the fourth
                                                     pass are offered one at a time, each settled
                                                     in the model before the next, and a wait over
                                                     4,000 cycles fails the test. A key event with
                                                     a predict hit (``KEYS`` and ``PREDICT_HIT``
                                                     each rose by one) is measured when a line of
                                                     its merge or trigger batch is issued, from
                                                     its handshake edge to the first issue of
                                                     those batches, which the model attributes.
                                                     Probes are answered in the next cycle. Fewer
                                                     than 32 measured events is not a
                                                     measurement, and the worst case is the
                                                     figure.
3       at most 1.0 data-array row access per event  ``perf_listwalk``: 65,536 nodes, 32 PCs, 16
        at H 4, S 4 on a list walk                   passes at H 4 and S 4, dependent pacing.
                                                     ``DATA_ACCESS`` over accepted events over
                                                     the last 8 passes, which must all be
                                                     processed in full mode and issue
                                                     prefetches.
4       metadata DRAM bytes under 40% of             ``perf_listwalk``: AXI read and write bytes
        demand-miss bytes                            over 64 bytes per type 0 and type 1 event,
                                                     over the same window.
5       sampled mode within two epochs, data-array   ``perf_throttle``: 4 passes of a 4,096-node
        accesses cut at least eightfold, full mode   walk of 16 PCs, 65,536 uncorrelated lines,
        within two epochs after correlation resumes  then 12 passes of the same walk, at
                                                     dependent pacing. Each phase
                                                     starts on an epoch boundary, reached with
                                                     type 3 events, which change nothing but the
                                                     epoch count. Entry and return are counted in
                                                     epoch ends from the start of their phase.
                                                     ``DATA_ACCESS`` is read every 1,024 events
                                                     of the uncorrelated phase, and accesses per
                                                     event in full mode are set against those in
                                                     sampled mode. ``throttle_mid_epoch`` places
                                                     the last warm pass so that the uncorrelated
                                                     phase starts near the middle of an epoch,
                                                     and entry is counted in events from the
                                                     start of the phase over ``EPOCH_LEN``.
                                                     ``perf_throttle_rated`` measures the same
                                                     three targets at one event per two
                                                     cycles, as described below.
======  ===========================================  ============================================

With dependent pacing each of the 16 streams of ``perf_throttle`` waits 80
to 200 cycles for the L2 answer to a miss, so its uncorrelated phase runs at
about one event per 9 cycles. At seed 24 its 65,536 uncorrelated lines took
about 609,000 cycles, read from the meter segments of a run of the harness of
``make tb BUILD=full`` with the arguments of its line. This is far below the
sustained rate of target 1, one event per two cycles, so the cut of that run
holds for this slower rate only. Its figures are listed below.

=======================================  =========================
Figure                                   Seed 24
=======================================  =========================
full mode, uncorrelated phase            0.953 accesses per event
                                         over 16,384 events
sampled mode                             0.007 accesses per event
                                         over 48,128 events
cut                                      131.8
entry, return                            1 epoch end each
drops                                    0
shed predicts, member and new-key        24, 82 and 8
trainings (whole run)
coverage (whole run)                     0.183
=======================================  =========================

``perf_throttle_rated`` measures target 5 at one event per two cycles with
fixed pacing, because the rate is that of the event port. ``EPOCH_LEN`` is
2,048, ``CTRL`` is 0x39, and ``METHOD`` and ``THROTTLE`` keep their defaults.
The L2 model holds 16 KB, so a list access misses unless it hits a prefetch,
and the AXI model answers in 40 to 400 cycles with random ready and valid
(3.2). Eight PCs walk eight lists of 128 lines four times, type 3 events pad
the trace to an epoch boundary, and the same PCs then send 12,288
uncorrelated lines, six epochs. After a second pad the lists are walked six
more times. ``DATA_ACCESS`` is read every 512 events and once more after the
uncorrelated phase has drained. Full mode is measured from the start of the
uncorrelated phase to the last read before the entry, sampled mode from the
first read after the entry for as long as ``obs_sampled_o`` stays high, and
the cut is the ratio of their accesses per event. The full-mode figure of
the correlated phase is taken over its passes 2 to 4 and has no target. A
window with no accepted event or no data-array access, or one whose events
did not arrive at the set rate, is not a measurement, which fails the test
in the judged leg. After the judged leg the block is reset and the trace is
run with the next seed at one event per 4 cycles and with the seed after
that at one per 8 cycles, and the cuts of these legs are printed without a
target.

The figures below were measured on the full build with the harness of
``make tb BUILD=full`` and the arguments of the ``perf_throttle_rated`` line,
at seeds 24, 1 and 2. Each run holds three legs, the leg at one event per 4
cycles taking the next seed and the leg at one per 8 cycles the seed after
that. Accesses per event are ``DATA_ACCESS`` over accepted events, and entry
and return are counted in epoch ends from the start of their phase.

=========  ====  ==========  ============  =======  ======  =====  ======
Cycles     Seed  Full mode,  Full mode,    Sampled  Cut     Entry  Return
per event        correlated  uncorrelated  mode
=========  ====  ==========  ============  =======  ======  =====  ======
2          24    0.619       0.131         0.001    141.65  1      1
2          1     0.593       0.126         0.000    306.72  1      1
2          2     0.625       0.124         0.001    200.58  1      1
4          25    0.748       0.343         0.003    128.42  1      1
4          2     0.748       0.344         0.010    34.57   1      1
4          3     0.732       0.353         0.012    28.62   1      1
8          26    0.752       0.530         0.015    35.39   1      1
8          3     0.748       0.514         0.016    32.53   1      1
8          4     0.753       0.518         0.017    31.13   1      1
=========  ====  ==========  ============  =======  ======  =====  ======

Entry and return took one epoch end in every leg, and no leg dropped an
event. The cut meets the eightfold target at one event per two cycles, at
141.7 to 306.7 times, so ``perf_throttle_rated`` passes. In sampled mode a
data training that misses is written around the data array (datasheet,
section 6.1), so sampled mode makes almost no data-array access, while full
mode at this rate is held to the rate of the 16 miss registers and sheds
most predicts and new-key trainings. In the full-mode window of seed 24, 230
predicts and 467 new-key trainings were shed, 240 and 468 at seed 1 and 241
and 472 at seed 2, and none in the legs at one event per 8 cycles. Sampled
mode shed nothing in any leg. The coverage of the correlated phase over its
passes 2 to 4 was 0.118, 0.106 and 0.091 at one event per two cycles for
seeds 24, 1 and 2.

``perf_throughput_xlat`` and ``perf_latency_xlat`` measure targets 1 and 2
again with MMU events at one per 8 cycles, from a page chase of 4 contexts
whose translations all miss the TLB. The chase runs through the warm passes,
so rows of both classes are on chip. ``perf_throughput_xlat`` adds two
figures to each leg, which must both be zero: MMU events dropped, and the
peak of bits 20:16 of ``obs_req_o``, since an L2 event that waits in the L2
skid buffer is delayed. Its shed requests are those of L2 accesses alone.
``perf_latency_xlat`` keeps the MMU events flowing between the accesses it
offers, so it settles each access for 32 cycles instead of draining.

Every run with MMU traffic prints the translation figures below. No target
is set for them.

=================================  ==============================================
Figure                             Definition
=================================  ==============================================
coverage of TLB misses             type 1 MMU events over type 0 and type 1 MMU
                                   events, of those that took a number
accuracy                           type 1 over type 1 and type 2 MMU events
lateness                           type 1 MMU events with ``late`` over type 1
key-to-prefetch latency            cycles from the MMU handshake of the event
                                   whose ``seq`` an ``obs_pf`` record 5 names to
                                   the first transfer of that ``seq``, taken
                                   only in runs with ``mmu_pf_ready_i`` always
                                   high
mode and degree                    ``obs_sampled_o`` and both degrees at the end
=================================  ==============================================

The key-to-prefetch latency is taken over every first transfer of a
``seq``. It does not yet tell keys whose row was on chip from the others,
because the reference model does not attribute translation batches.

Every generator and perf run prints the figures below over the whole run and,
when the trace has more passes than the window, over the window. A list walk
also prints them per pass.

=================================  ==============================================
Figure                             Definition
=================================  ==============================================
coverage                           type 1 events over type 0 and type 1 events
accuracy                           type 1 events over prefetch transfers
lateness                           type 1 events with ``late`` over type 1 events
metadata bytes per demand byte     AXI bytes read and written over 64 bytes per
                                   type 0 and type 1 event
row accesses per event             ``DATA_ACCESS`` over accepted events
drops                              ``obs_drop_o`` pulses
shed predicts, member trainings    shed flags of ``obs_acc``, with trainings of
and new-key trainings              new keys told apart by the model
full mode                          share of ``obs_acc`` records in full mode
=================================  ==============================================

The lines marked ``limit`` give what keeps misses from becoming prefetched
hits. They are listed below.

=================================  ==============================================
Limit                              Source
=================================  ==============================================
credits withheld                   cycles in which the harness holds no credit
lines recent, queue full, probe    ``obs_pf`` outcomes, and ``obs_pfdrop_count_o``
hit, stale, flushed, lost
empty batches, lines per batch     ``obs_batch`` line counts
merges hit and filled, mean age    ``obs_merge`` records with outcome merged
of filled rows
merged too old                     merges at an age of H or more, which add
                                   nothing to positions 1 to H
stale and tag-miss merges          ``obs_merge`` outcomes
predict misses in the metadata     ``PREDICT_MISS`` over ``PREDICTS``
cache, shed predicts and           ``SHED_PREDICT``, ``SHED_TRAIN``,
trainings                          ``SHED_TRAIN_NEW``
metadata prefetching timeliness    ``MDPF_SENT``, ``MDPF_HIT``, ``MDPF_MISS``,
                                   ``MDPF_DROP_MSHR``, ``MDPF_DROP_WAIT``
=================================  ==============================================

9. Planted faults
=================

Each invariant check was run once against a planted fault, to show that it
fires on its own. The faults were placed in a scratch clone outside the
repository, in a wrapper that takes the name ``wry_top`` and passes every port
to the original top except the faulted ones, so no RTL body was changed. A
plusarg of the scratch build selects the fault, and the same binary without
it was run as the control. Every run used ``--keep-going`` so that each
check reports. The runs are listed below.

=========================================  ===============  ==================  ================================
Fault                                      Arguments of     Invariant that      Other checks that fired
                                           test             fired
=========================================  ===============  ==================  ================================
none (control)                             smoke_listwalk   none (4,212 lines,  the ``PF_CANDIDATES`` counter,
                                                            35 reads, 151,348   as in every run of that RTL
                                                            cycles checked)
bit 0 of the first line of every           smoke_listwalk   1, on 2,194 of      batch comparison with the model
non-empty ``obs_batch`` record flipped                      4,212 lines
write response given to the block as its   rows_same_set    2, on 17 of 100     AXI rule of a read with its
last W beat leaves, and the memory's                        reads of written    write outstanding, model
response swallowed                                          rows                divergence on a training
every 64th accepted event withheld from    smoke_listwalk   3, from 25          model divergence at the first
the block while ``ev_ready_o`` stays high                   accesses in flight  lost event, ``EV_ACCEPTED``
=========================================  ===============  ==================  ================================

The fault wrapper and its runs are not part of the repository, and they were
not repeated after the runs of section 10.

10. Results
===========

10.1 What was run
-----------------

Sections 10.1 to 10.4 give the figures of revision 9efb02f, before the
shedding revision of section 10.6, and are kept for comparison with the later
runs. They come from one run of ``.ci/run`` on a clean clone of that revision
on 8 cores. ``make test`` ended with ``232 passed, 0 failed, 13 expected
failures``, which counts the 12 unit targets and 233 top-level runs on the
six builds. ``drops_rows_off_chip`` passed on every build while it
was still listed as a known failure, and it was taken off the list after this
run. ``make coverage`` passed on the data of the same runs.

10.2 Targets
------------

The figures below were measured by ``make test`` on the full build. Every
target of the requirements was met except the saving in sampled mode.

======  =====================================================  ==========  ===================
Target  Figure                                                 Value       Test
======  =====================================================  ==========  ===================
1       drops at one event per cycle in bursts of 32           0           perf_throughput
1       drops at one event per two cycles over 100,000 events  0           perf_throughput
1       drops of a cold walk at one event per two cycles,      0           drops_rows_off_chip
        rows off chip
2       worst first-prefetch latency after a key event         12 cycles   perf_latency
3       data-array row accesses per event, last 8 passes       0.426       perf_listwalk
4       metadata DRAM bytes per demand byte, last 8 passes     0.325       perf_listwalk
5       epochs to enter sampled mode                           1           perf_throttle
5       data-array accesses per event, full over sampled       2.6,        perf_throttle
                                                               missed
5       epochs to return to full mode                          1           perf_throttle
======  =====================================================  ==========  ===================

The ``perf_listwalk`` window was processed entirely in full mode, issued
prefetches in every pass and dropped no access. ``cold_start`` was in full
mode and prefetching from its third pass on, as required. The saving in
sampled mode was 11.1 times before new keys were withheld. In the
uncorrelated phase of ``perf_throttle`` full mode now withholds most new keys
and trains few rows, so the full-mode figure that sampled mode is compared
with fell to 0.224 row accesses per event, against 0.086 in sampled mode.

10.3 Figures of the full build
------------------------------

The figures below are whole-run figures of ``make test`` on the full build,
with the number of lines withheld from becoming new keys.

======================  ========  ========  ========  ========  ========  ======  ========  =========
Test                    Coverage  Accuracy  Lateness  Metadata  Row       Drops   Withheld  Full mode
                                                      bytes     accesses
======================  ========  ========  ========  ========  ========  ======  ========  =========
smoke_listwalk          0.516     0.866     0.699     0.084     0.697     0       104       1.000
listwalk_ctx            0.451     0.902     0.679     0.157     0.660     0       807       1.000
tree_search             0.468     0.444     0.435     0.045     0.735     0       149       1.000
hash_chain              0.419     0.393     0.474     0.073     0.580     0       327       1.000
aliased                 0.576     0.791     0.702     0.044     0.507     0       528       1.000
params_k4_l4            0.451     0.970     0.514     0.164     0.617     0       5,089     1.000
no_probe_ctrl           0.459     0.992     0.715     0.161     0.652     0       812       1.000
slow_ports              0.000     0.000     0.000     0.162     0.663     0       755       1.000
filter_rotation         0.030     0.992     0.714     0.193     0.419     0       4,482     1.000
fixed_rate_stress       0.009     0.945     0.979     0.074     0.208     1,056   4,361     1.000
drops_rows_off_chip     0.014     0.924     0.684     0.104     0.210     0       5,563     1.000
withhold_slow_memory    0.010     0.867     0.924     0.043     0.130     265     3,057     1.000
cold_start              0.098     0.976     0.579     0.169     0.295     0       26,514    0.687
perf_listwalk (whole)   0.156     0.988     0.711     0.288     0.406     0       48,367    0.922
perf_listwalk (window)  0.180     0.989     0.711     0.325     0.426     0       5,937     1.000
======================  ========  ========  ========  ========  ========  ======  ========  =========

Against the results of revision ce04f16, before new keys were withheld and
before the fixes of the RTL review, coverage fell on every list, tree, hash
and alias workload (``listwalk_ctx`` from 0.574, ``filter_rotation`` from
0.141, ``cold_start`` from 0.179), while the drops of the cold walks went to
zero. Every run withheld lines. The limit of four owed new-key trainings and
queued requests is reached whenever more than four PC entries hold a young
new key, even with the request queue empty, so withholding is the likely
cause, but its share was not isolated. In the ``perf_listwalk`` window almost
every predict misses in the metadata cache, and an MSHR is held 247 cycles on
average, 92% of it in the DRAM read (*Metadata Cache (wry_mdc) Design
Notes*), so the walk is bound by metadata reads. ``slow_ports`` (2 credits,
staleness 8) prefetches nothing useful.

10.4 Tests per build
--------------------

The results per build are listed below. Each build ran the smoke and main
suites of section 5, and the full build also ran ``cold_start`` and the
perf tests. XPASS counts ``drops_rows_off_chip``, which passed while listed.

==========  ======  ======  =====  =====  ==============================================
Build       Runs    Passed  XPASS  XFAIL  Expected failures
==========  ======  ======  =====  =====  ==============================================
full        43      39      1      3      invalidate_errors, withhold_slow_memory,
                                          perf_throttle
no_mdpf     38      35      1      2      invalidate_errors, withhold_slow_memory
no_thin     38      35      1      2      invalidate_errors, withhold_slow_memory
no_decay    38      35      1      2      invalidate_errors, withhold_slow_memory
no_probe    38      35      1      2      invalidate_errors, withhold_slow_memory
no_vote     38      35      1      2      invalidate_errors, withhold_slow_memory
==========  ======  ======  =====  =====  ==============================================

``withhold_slow_memory`` drops 204 to 265 accesses at one event per cycle
with 300 to 400-cycle memory, because the skid buffer never drains at that
rate. ``invalidate_errors`` misses its case in the stimulus: its error
responses come before the invalidate command, so no dirty row is left to
discard. ``perf_throttle`` misses the saving of 10.2.

10.5 Time
---------

``.ci/run`` must finish within 30 minutes on 8 cores and within 100 minutes
on 2 cores, and CI stops it at 120 minutes. It runs ``make lint`` and
``make elab`` first. ``make test``, ``make formal`` and ``make mutants`` then
run at the same time, and ``make coverage`` follows ``make test``.
``make formal`` and ``make mutants`` run at nice 5, with three eighths and
half of the processors (``FORMAL_JOBS`` and ``MUTANT_JOBS``, one each on 2
cores). Formal starts its three longest tasks first and the mutants their
``unit-pctab`` row, because those would otherwise end after everything else.
In ``make test`` the reduced builds run at nice 10, and the unit targets at
nice 5 as soon as the full harness is built, the four longest
(``unit-pctab``, ``unit-combine``, ``unit-rowupd`` and ``unit-mdc``) first.
All share the ``-j`` limit of make through its jobserver. Verilator writes
every generated C++ file as its own compile unit, so the tree and each
mutant copy of a testbench take the files that a fault leaves unchanged
from ccache. The runner of the full build keeps half the processors as run
slots of its own beside that limit (``--reserved`` of
``dv/tb/run_tests.py``, set in ``dv/tb/tb.mk``), because with jobserver
tokens alone the other runners and the unit targets took nearly every free
token and the full-build runs went one at a time. The full harness and
``perf_listwalk`` are the longest chain, and the other work fills the
processors around it. Every step prints its wall time and the CPU time of all
its processes.

Every time below was taken on the shared 8-core machine, which held a load
average of 20 to 30 from other builds throughout, so the CPU times are the
useful figures and the wall times are far above those of an idle machine.
The build of one harness is listed below, before and after the compile
changes of section 7. Each build was made by ``make tb`` with two compile
jobs and without ccache.

=========================================================  ============  =========
Harness build                                              CPU time      Wall time
=========================================================  ============  =========
``full`` with coverage, every file at ``-O2`` (before)      1,257 s       1,178 s
``full`` with coverage, hot code at ``-O1``                  377 s         679 s
``no_vote``, hot code at ``-O2``, constructors at ``-O0``   516 s         2,260 s
``no_vote``, hot code at ``-O1``, constructors at ``-O0``   327 s         1,879 s
=========================================================  ============  =========

Before this change ``-O2`` was passed in the C flags of every harness, which
Verilator places after its own levels, so every file was compiled at ``-O2``
and the levels meant for the reduced builds and the constructors had no
effect. ``-O1`` was chosen because it cost 37% less build time than ``-O2``,
while ``smoke_listwalk``, ``listwalk_ctx`` and ``tree_search`` took 31 s of
CPU on the ``-O1`` harness and 38 s on the ``-O2`` harness, a difference
within the spread of the loaded machine. On the full harness at ``-O1``,
``perf_listwalk`` took 927 s of CPU, ``smoke_listwalk`` 33.6 s and
``perf_latency`` 8.0 s, against 1,028.6 s, 38.0 s and 9.0 s at ``-O2`` in the
table at the end of this section, with the same figures. ``-O0`` was not
tried, because the full-build runs are the longest part of the target.

The unit tests are built once in ``make test`` and again in every mutant
row, so their levels were measured too. The results are listed below, in CPU
seconds of one build and one run. The ``unit-pfq`` testbench runs its
per-cycle driver and checks in one clocked process, which its stimulus waits
on, so they are compiled once rather than at each of its waits.

==================================  =======  =========  ========  ====
Unit test                           Level    Build (s)  Run (s)   Used
==================================  =======  =========  ========  ====
``unit-pfq``                        default  32         0.5       yes
``unit-pfq``                        ``-O0``  23         4.2
``unit-combine``, voting variant    ``-O1``  136        3.7
``unit-combine``, voting variant    ``-O0``  73         25.6      yes
``unit-mdc``                        ``-Os``  58         12.3      yes
``unit-mdc``                        ``-O0``  49         20.8
==================================  =======  =========  ========  ====

``unit-mdc`` keeps ``-Os``, because both levels cost the same in total.

A clean clone of revision 0aeae73, before the unit-test levels above and
before ``cold_start`` left ``make test``, was run through ``.ci/run`` with an
empty home folder under ``taskset -c 0,1``. The machine held a load average
of 30 to 45, and the run got about 0.9 of a processor on average. Lint
passed in 243 s with 197 s of CPU and elaboration in 321 s with 280 s of
CPU. After 40 minutes the run had used 2,138 s of CPU: 1,117 s in
``make test``, which had built the full harness in 612 s and was running the
full-build tests, 315 s in ``make formal``, which had passed the ``mshr`` and
``wb`` tasks, and 221 s in ``make mutants``, which had proved M10
equivalent. It was then stopped so that a later revision could be run in
its place, and the revision of that run was not recorded. Section 11.1
gives later two-core runs. No run of ``.ci/run`` on 8 cores was made at that
time, because the machine was fully loaded by other builds.

The times of an unloaded machine are projected from the CPU times below,
which are measured except where marked. ``make test`` needs about 1,830 s
for the six harnesses, 2,670 s for the full-build runs (the runs of the last
8-core run less ``cold_start``), about 880 s for the reduced-build runs
(projected from the earlier runs of the same tests) and about 1,000 s for the
unit tests (projected). ``make mutants`` is projected at about 3,200 s and
``make formal`` at about 650 s. With lint and elaboration this is about
10,700 s of CPU, or about 90 minutes on 2 cores, close to the limit of 100.
On 8 cores the longest chain is lint, elaboration, the full harness and
``perf_listwalk`` (927 s to 1,164 s of CPU in the runs above), about 1,100 s
to 1,350 s, so the run is projected at 20 to 27 minutes. Both projections must be confirmed by a run on an unloaded
machine.

The coverage instrumentation of the full harness makes its runs several times
slower. The CPU times of the same tests on the two harnesses, built from the
same tree, are listed below. Their figure, target, count, model, invariant,
cover and result lines were identical in all six tests.

==================  ================  =============
Test                Without coverage  With coverage
==================  ================  =============
smoke_listwalk      10.1 s            38.0 s
perf_latency        3.0 s             9.0 s
perf_throughput     26.1 s            92.4 s
perf_throttle       43.0 s            206.2 s
cold_start          95.1 s            422.4 s
perf_listwalk       242.1 s           1,028.6 s
==================  ================  =============

The 32 full-build runs took 2,587 s of CPU time with coverage, against about
700 s without, and ``perf_listwalk`` with coverage is the longest chain of
``make test``. Running the suite once for both targets still costs less
than running it again for coverage, which needs the same instrumented runs
and a second full harness.

10.6 Runs of the shedding revision
----------------------------------

Sections 10.1 to 10.5 describe revision 9efb02f, which still withheld new
keys. The runs below were made on the merge of this branch with the PC table
change that inserts new keys at training (89ed035) and the metadata cache
change that applies trainings to fill data (e383353). The full harness was
built with ``make tb BUILD=full`` and each test was run alone from the test
list, on the full build only. Tests of the list not named below were not
run, and ``make test`` and ``make coverage`` were not run on this revision.
The outcomes are listed below.

======================  =======  ========  ========  ========  =====  =============  ======================
Test                    Result   Coverage  Accuracy  Lateness  Drops  Shed (predict  Reason of a failure
                                                                      member, new)
======================  =======  ========  ========  ========  =====  =============  ======================
smoke_listwalk          pass     0.560     0.846     0.699     0      0, 0, 0
listwalk_ctx            pass     0.573     0.889     0.703     0      0, 0, 0
tree_search             pass     0.507     0.442     0.443     0      0, 0, 0
hash_chain              pass     0.485     0.393     0.477     0      0, 0, 0
aliased                 pass     0.664     0.753     0.709     0      0, 0, 0
drops_rows_off_chip     pass     0.000     0.000     0.000     0      8,267, 1,345,
                                                                      3,914
shed_slow_memory        pass     0.000     0.000     0.000     0      4,078, 276,
                                                                      3,021
self_successor_slow     pass     0.000     0.000     0.000     0      2,742, 824,
                                                                      430
registers               pass
perf_throughput         pass     0.143     0.671     0.961     0      0, 0, 0
perf_throttle           pass     0.180     0.858     0.724     0      516, 43, 0
throttle_mid_epoch      fail     0.179     0.863     0.723     0      633, 40, 0     entry after 2.5 epochs
invalidate_order        fail                                                         ``WB_DISCARD`` 7, model
                                                                                     911
flush_invalidate        fail                                                         ``WB_DISCARD`` 0, model
                                                                                     263
relearn_after_fence     fail                                                         ``WB_DISCARD`` 0, model
                                                                                     871
cold_start              timeout                                                      1,800 s limit reached
                                                                                     after 503 s of CPU
filter_rotation         timeout                                                      600 s limit reached
                                                                                     after 90 s of CPU
======================  =======  ========  ========  ========  =====  =============  ======================

Coverage is back at the figures of revision ce04f16 (``listwalk_ctx`` 0.574,
``tree_search`` 0.504, ``hash_chain`` 0.487, ``aliased`` 0.665) within 0.003
on the four short workloads, and no request was shed on them. The cold walks
with rows off chip shed requests of every kind and dropped no access. Their
coverage over two passes is 0.000, against 0.014 for ``drops_rows_off_chip``
on the revision that withheld new keys.

The throttle figures are listed below. ``perf_throttle`` now meets all three
targets, where the revision that withheld new keys cut data-array accesses
only 2.6 times. With the uncorrelated phase started 8,192 events into an
epoch, entry took 2.5 epochs, because the epoch of the change is not low and
entry needs two low epochs running. This is case 39 of the review record.

==================  ================  ===============================  ===========
Test                Entry (epochs)    Data-array accesses per event,   Exit
                                      full over sampled                (epochs)
==================  ================  ===============================  ===========
perf_throttle       2                 0.914 over 0.061 (15.0 times)    1
throttle_mid_epoch  2.5, missed       0.889 over 0.062 (14.2 times)    1
==================  ================  ===============================  ===========

``perf_throughput`` dropped no event and shed no request in either leg with
rows on chip. ``cold_start`` and ``filter_rotation`` reached their time limits
while the machine ran at a load average of 20 to 30, after 503 s and 90 s of
CPU time, so neither was decided and no ``cold_start`` figure was measured.

In ``relearn_after_fence`` the coverage of a pass was 0.684 before the
flush, 0.130 in the pass after it, while every key was made new again, and
0.686 in the pass after that. Around the invalidate it was 0.130, 0.147 and
0.631. Its coverage check passes, and the test fails on ``WB_DISCARD`` alone.
That check was rerun with the second pass as the judged one after the first
run had judged the next pass and failed it at 0.130. Note that the pass
before the invalidate is the relearning pass of the flush, so the invalidate
half of the check is weak.

Every failure on ``WB_DISCARD`` has the same cause. The design counts the
dirty rows it discards from the writeback buffer but not the dirty rows that
the invalidate walk drops from the cache, which the counter must also count.
The model counts every row whose trained state never reached DRAM once per
invalidate. No completed run diverged from the model in any record.

10.7 Tests of revision 3ac8b06
------------------------------

The five tests below were added or changed in this revision. Each was run
alone on the full build from the command line of the test list, on the RTL
of revision 3ac8b06 and on that revision with the metadata cache fixes of
revision 3a07e68 merged. They were not yet run through ``make test`` or on
the other builds. The results are listed below.

=====================  =======  =======  ============================================
Test                   3ac8b06  3a07e68  Figures
=====================  =======  =======  ============================================
invalidate_errors      pass     pass     888 rows of partition 0 newer than DRAM at
                                         the command, one error response during the
                                         walk, ``WB_DISCARD`` 4 on 3ac8b06 and 879 on
                                         3a07e68, 15,850 rows compared after the walk
decay_every_cycle      pass     pass     coverage 0.096, 1,918 row writes in the
                                         model, 944 of them to a row aged by decay
                                         that kept confidence
method_rewrite         pass     pass     four rewrites (``HIST`` 6, 2, 8, 3), 301 to
                                         1,081 batches compared after each, deepest
                                         row position 4 to 6 and 6 to 8 after the
                                         raises, 4,063 rows compared after a flush
part_move_mdpf         pass     pass     9 reads outstanding at the disable, no
                                         metadata prefetch made after it, 8,080 rows
                                         compared in the new region
sampled_fill           fail     not run  a fill spanning four entries, then an
                                         ``obs_merge`` record (stale) for a predict
                                         that the model had discarded at the entry
                                         (seq 3181)
=====================  =======  =======  ============================================

``part_move_mdpf`` made no metadata prefetch after the disable on 3ac8b06
either, so it does not reach the case of interface 4.9 that 3ac8b06 gets
wrong. The stimulus was also tried with memory of 60 to 100 cycles and with
the default latency at S 2, with the same outcome. Its stimulus was changed
later so that it reaches the case (10.10). ``invalidate_errors`` no
longer misses its case and passes, so it left the known failures.
``sampled_fill`` is listed there with its divergence. It was not run on a
branch with the fix of interface 5.2, because none was available.

10.8 Lateness of the perf_listwalk window
-----------------------------------------

Lateness in the ``perf_listwalk`` window rose from 0.630 on revision ce04f16
to 0.711 on revision 3ac8b06. Both were run again from the command line of
the test, on harnesses without coverage. The run of 3ac8b06 had the metadata
cache fixes of 3a07e68 merged and gave the window figures of 10.3 exactly.
The window figures of the two runs are listed below.

============================================  ========  ========
Window figure (passes 9 to 16)                ce04f16   3ac8b06
============================================  ========  ========
prefetched hits                               98,725    94,369
of them late                                  62,224    67,139
of them in time                               36,501    27,230
cycles with a line ready and no credit        36,567    7,910
lines dropped as stale                        120       2
rows merged from DRAM, mean age               42,161,   43,653,
                                              1.88      1.76
merges with a tag miss                        45,651    48,802
predicts issued, shed                         87,953,   92,598,
                                              122,338   99,556
trainings issued, shed                        85,249,   90,626,
                                              125,042   101,524
============================================  ========  ========

Prefetched hits in time fell by a quarter and late ones rose by 8%, while
the issue stage waited far less for credits, fewer lines went stale and rows
merged younger, so the delay is not in the issue stage or in the metadata
reads. Over the whole run the keys fell from 393,284 to 296,954, and
48,367 lines were withheld from becoming new keys on 3ac8b06, but the rows
merged in the window did not fall. The revisions between the two were not
run one by one, so the cause was not traced.

10.9 Integrated revision
------------------------

Sections 10.6 and 10.7 were measured on branches before they were joined.
On the joined RTL ``make test`` ran on all six builds and ended "154 passed,
0 failed, 2 expected failures" (12 unit targets, 144 top-level runs). The two
expected failures are ``relearn_after_fence`` on the full and ``no_decay``
builds, where ``WB_DISCARD`` reads 872 against 871 in the model.
``throttle_mid_epoch`` passes after the entry rule of one very low epoch
(interface section 5.1) and measures 1.5 epochs, and ``sampled_fill`` passes
after the prefetch port withdraws its request in the first cycle of sampled
mode. A request already held on the port is issued in that cycle if
``pf_ready_i`` is high (review record, case 99). ``cold_start``, which only
``make test-all`` runs, was run alone on the
same harness and passed with coverage 0.207.

10.10 Metadata prefetches after a disable
-----------------------------------------

A metadata prefetch is looked up when its line is issued, so the case of
interface 4.9 needs lines of the partition issued after its disable. A
disabled partition is not fenced, so its lines already in the issue queue
are still issued. With the default prefetch port the queue holds few lines
at the disable, and whether any of them is issued late enough depends on
the timing of the run. The test now runs with ``pf_ready_i`` high in 5% of
cycles and no stale limit (``--pf-ready 0.05 --stale 0``), so the queue
holds lines of partition 0 at the disable and issues them over the next few
hundred cycles. It also fails when no line is issued from 8 to 2,008 cycles
after the disable, because the case is then not reached.

The test was run from its line of the test list on a harness of the current
RTL and on one of a copy of the tree in which the changes of
``rtl/wry_pfq_mdpf.sv`` and ``rtl/wry_pfq.sv`` by revisions d3dcd29 and
91ba2fc were reversed. Both harnesses were built like the full build, without
the coverage instrumentation. The results are listed below.

===============  =======  ==============  ================  =====================
RTL              Result   Lines issued    Metadata          Reads outstanding
                          after the       prefetches sent,  at the disable
                          disable         hit and read
                                          DRAM after it
===============  =======  ==============  ================  =====================
current          pass     9               0, 0, 0           2
before d3dcd29   fail     9               7, 0, 7           2
===============  =======  ==============  ================  =====================

Both runs compared 8,080 rows with the model after the move and flush, with
no difference and no divergence. Each took 48 s of CPU time. On a
``no_probe`` harness of the current RTL the test passed with 11 lines issued
after the disable. It was not run on the other reduced builds.

The copy with the old lines was also run with the earlier line of the test
(default prefetch port and stale limit, otherwise the same). It failed as
well, with 5 lines issued after the disable and 2 metadata prefetches sent
and read from DRAM. The pass recorded in 10.6 was on revision 3ac8b06 with
the line of that time (300 to 400-cycle memory), which was not run again.

10.11 Lateness and the batch size
---------------------------------

Under dependent timing a PC issues its next access only once its previous
one has completed, so the accesses of one PC arrive about one miss latency
apart. At the default batch size and degree (k 2, l 2) a batch covers the
next two accesses of its PC. The prefetch of the next line is then issued
less than one miss latency before its demand, and a prefetch fill takes 80
to 200 cycles, so most used prefetches are still in flight when the demand
arrives. A high lateness on list walks therefore follows from the workload
and is not a fault.

To show the trade, the walk of ``perf_listwalk`` (``listwalk:nodes=65536:pcs=32``,
16 passes, H 4, S 4, seed 23) was run at k 4 and l 4 as ``listwalk_k4_l4``,
which only ``make test-all`` runs. Both runs were made from their lines of
the test list on one full harness of revision c4076d2, built without the
coverage instrumentation (``make tb BUILD=full OUT=build/meas TB_COVER=``),
which leaves the cycles and figures of a run unchanged. The window figures
(passes 9 to 16) are listed below.

================================  ====================  ====================
Window figure                     k 2, l 2              k 4, l 4
                                  (``perf_listwalk``)   (``listwalk_k4_l4``)
================================  ====================  ====================
coverage                          0.204                 0.198
accuracy                          0.988                 0.991
lateness                          0.713                 0.619
row accesses per event            0.339                 0.332
metadata bytes per demand byte    0.296                 0.291
shed requests                     231,230               232,523
================================  ====================  ====================

At k 4 and l 4 lateness falls from 0.713 to 0.619 at the same accuracy and
metadata traffic. Coverage does not rise, because on this walk the
prefetches are bound by the metadata reads. Both runs were in full mode over
the whole window and passed, and took 250 s and 224 s of CPU time.

On the RTL before the request queue kept its last entry for predicts, the
same pair of runs gave a coverage of 0.049 and 0.048 and a lateness of 0.705
and 0.577.

10.12 Fence after a fill with held trainings
--------------------------------------------

A fill whose partition is fenced before the first training held behind it
replays is discarded and its way cleared. ``fence_fill`` aims a flush at that
window from the ports. Six lines are accessed at random by two PCs at H 1 and
S 1 (one event every 4 cycles), so every access trains the row of the
previous access of its PC, with 400-cycle memory and AXI ready and valid
always high. The harness takes the issue edge of every read of partition 0,
counts the trainings of its row processed while it is outstanding, and waits
for a read with two or more. It then times the ``CMD`` write so that the
flush takes effect a chosen number of cycles after that read falls due. The
trace is held until the flush completes, and every DRAM row of the
partition is compared with the model. The offsets 0 to 23 are swept four
times, because the four beats of up to six reads due in the same cycle
leave one fill up to 24 cycles late. The test fails when fewer flushes than
planned follow a fill with held trainings, and on any divergence.

On the current RTL ``fence_fill`` passed in 4.2 s of CPU time. Every one of
the 96 flushes landed at its planned offset after a read with at least two
trainings of its row, 557 rows were read and every comparison with the
model matched. ``FENCED_DISCARD`` is read after every flush. The 96 flushes
discarded 3,785 requests, 151 to 160 at each offset over its four flushes,
so requests of the partition were still held at every offset. Most trainings of the run were
shed (7,876 member and 223 new-key trainings against 2,050 issued), because
the rows wait 400 cycles for their fills.

The harness cannot show that any flush fell inside the window. The ports
and observation records show neither when a fill is written nor when its
first held training replays, ``FENCED_DISCARD`` does not tell a discarded
fill from the requests held behind it, and no cover point of the design
marks the discard. The test therefore shows that fences in that neighbourhood leave
rows and counters as the model expects, not that the path was taken. A
cover point in ``wry_mdc`` on the discard would settle it. The test also
passed on a ``no_probe`` harness and was not run on the other reduced
builds.

10.13 Filter rotation count
---------------------------

``FILTER.ROTATE`` sets how many insertions the active bank of the key filter
takes before the other bank is cleared and made active, 8,192 by default
(interface section 8). The count was measured at 8,192 and 4,096 on revision
c4076d2, on a full harness built without the coverage instrumentation
(``make tb BUILD=full OUT=build/meas TB_COVER=``), which leaves the cycles and
figures of a run unchanged. Each test was run with the arguments of its line
in the test list and ``--rotate`` added, for example:

::

   build/meas/tb/full/wry_tb --test run --gen listwalk:nodes=4096:pcs=8:passes=4 \
       --l2-kb 32 --order context --seed 3 --rotate 4096 +verilator+rand+reset+2

The runs at 8,192 write the register as well, so that both counts start from
the same configuration sequence. That extra register write changes the timing
of the run, so their figures differ slightly from those of the test lines
without it (``cold_start`` coverage 0.223 against 0.224).

A false-member read is a predict or a training that the metadata cache
settles at the tag compare, because its key does not own the row. They are
counted as tag-miss merges (``obs_merge`` outcome 2) and as trainings
discarded by the tag check (``obs_upd`` outcome 2, ``UPD_DISCARDED``). The
predict of a new key also misses the tag, because the row is not yet its
own, so the new keys (``KEYS_NEW``) are listed beside them. New keys and
discarded trainings are counted over the whole run, as the harness prints
them. The other figures of ``perf_listwalk`` are those of its window (passes
9 to 16), and those of the other tests are whole-run figures. Full mode is
the share of accesses processed in full mode over the same span. The results
are listed below.

=============  ======  ========  ========  ========  ========  ========  =========  ========  ========  ========  ========
Test           Rotate  Coverage  Accuracy  Lateness  New keys  Tag-miss  Discarded  Shed      Row       Metadata  Full
                                                               merges    trainings  predicts  accesses  bytes     mode
=============  ======  ========  ========  ========  ========  ========  =========  ========  ========  ========  ========
perf_listwalk  8,192   0.202     0.987     0.716     31,228    64,979    40,835     73,517    0.335     0.295     1.000
perf_listwalk  4,096   0.275     0.975     0.717     181,568   36,496    13,637     31,070    0.523     0.355     1.000
cold_start     8,192   0.223     0.973     0.564     13,744    43,095    28,971     2,877     0.635     0.400     0.750
cold_start     4,096   0.081     0.978     0.564     30,886    30,639    6,432      592       0.537     0.306     0.562
listwalk_ctx   8,192   0.576     0.891     0.709     1,024     1,047     23         0         0.861     0.244     1.000
listwalk_ctx   4,096   0.576     0.891     0.709     1,024     1,047     23         0         0.861     0.244     1.000
tree_search    8,192   0.505     0.432     0.457     330       330       0          0         0.815     0.046     1.000
tree_search    4,096   0.505     0.432     0.457     330       330       0          0         0.815     0.046     1.000
hash_chain     8,192   0.486     0.392     0.488     584       596       12         0         0.642     0.080     1.000
hash_chain     4,096   0.486     0.392     0.488     584       596       12         0         0.642     0.080     1.000
aliased        8,192   0.665     0.753     0.709     283       288       5          0         0.721     0.043     1.000
aliased        4,096   0.665     0.753     0.709     283       288       5          0         0.721     0.043     1.000
=============  ======  ========  ========  ========  ========  ========  =========  ========  ========  ========  ========

The short workloads make at most 1,024 new keys, so their filter never
rotates at either count and every figure is the same. Both ``perf_listwalk``
windows and every short run were processed entirely in full mode, and each of
those runs passed. Each ``perf_listwalk`` run took about 250 s of CPU,
``cold_start`` about 100 s and each short run 11 s or less.

The whole-run figures of ``cold_start`` are not a measurement of full mode at
either count. The throttle is in sampled mode for most of the first pass and
part of the second, 65,537 accesses at 8,192 and 67,273 at 4,096. At
4,096 it entered sampled mode again in the third pass (47,415 of 65,459
accesses), and the run failed its check that passes 3 and 4 run in full mode.
The fourth pass ran in full mode at both counts, and its coverage, from the
pass lines of the same runs, was 0.411 at 8,192 and 0.172 at 4,096.

On the ``perf_listwalk`` window 4,096 cuts the tag-miss merges by 44% and
raises coverage from 0.202 to 0.275, at a lower accuracy (0.975 against
0.987). Row accesses per event rise to 0.523 and metadata bytes per demand
byte to 0.355, within the limits of the specification (1.0 and 0.40). These
limits are judged on the ``perf_listwalk`` window only, so the whole-run
0.400 of ``cold_start`` at 8,192 (0.3995 before rounding) is not held against
them. On ``cold_start`` the same count more than doubles the new keys, sends
the run back to sampled mode in its third pass and cuts the coverage of its
fourth pass from 0.411 to 0.172. 4,096 is therefore not better on every
workload, and the default of 8,192 stays. Only these two walks rotate their
filter, so no other workload bears on the choice.

On revision 2487cbe, which has the same queue rule, both ``perf_listwalk``
runs gave the same coverage, new keys, tag-miss merges, discarded trainings,
shed predicts, row accesses and metadata bytes as above, and ``cold_start``
was not run at 4,096. On revision 85cb64f, which shed predicts below 4 free queue entries,
the short workloads gave the same coverage, new keys, tag-miss merges and
discarded trainings as above, and the ``perf_listwalk`` runs (about 940 s of
CPU each) gave the figures below.

======  ========  ========  ========  =========  ========  ========
Rotate  Coverage  New keys  Tag-miss  Discarded  Shed      Row
                            merges    trainings  predicts  accesses
======  ========  ========  ========  =========  ========  ========
8,192   0.047     15,789    12,080    135,128    176,742   0.351
4,096   0.010     212,495   2,474     15,030     132,503   0.348
======  ========  ========  ========  =========  ========  ========

At 8,192 about half of the 270,985 trainings of that run were discarded at
the tag compare. Halving the count cut those false members ninefold, but a
bank then held too few of the 16,384 keys of a pass, and window coverage fell
from 0.047 to 0.010.

10.14 Filter clears with accesses in flight
-------------------------------------------

The filter-clear rule of interface sections 4.3 and 7 was run on revision
f104b9f, which holds the RTL of the rule, with the model and harness of
revision 0de762a. Each harness was built with ``make tb BUILD=<build>``, and
``clear_in_flight`` was run alone from its line in the test list. On
revision 85cb64f, where the flag is always 0, the test fails at its first
access (seq 0), whose record carries no flag although the enabling writes of
the configuration made it due. Every other test fails there in the same way.

The clears of the full-build run and the first record due after each are
listed below. Cycles are harness cycles.

==================================  ======  =========  ========  ========
Clear                               Cycle   Accesses   Flag due  Flagged
                                            in flight  from      record
==================================  ======  =========  ========  ========
flush of partition 1                4,627   1          4,628     4,629
invalidate of partition 1           8,148   2          8,149     8,149
enable of partition 1 after a       11,654  1          11,656    11,657
disable
invalidate after a bus error on     15,639  1          15,640    15,640
partition 0
enable of partition 0 after the     16,145  1          16,147    16,148
bus error
==================================  ======  =========  ========  ========

At one event per cycle the PC table decides one access a cycle and the skid
buffer stays empty, so only one or two accesses are in flight at a clear.
Every one of the 8 PCs decided an access within 64 cycles of each clear
except the invalidate after the bus error, where partition 0 was still
disabled. The run shed 217 predicts and 15 new-key trainings.

The test passed on all six builds of f104b9f. After the RTL of the queue
rule of 10.12 was merged (revision 2487cbe), it was run again on the full,
``no_mdpf``, ``no_thin`` and ``no_decay`` builds, and the others were not
reached in time. The results are listed below.

========  =======  =======  =======
Build     f104b9f  CPU (s)  2487cbe
========  =======  =======  =======
full      pass     2.7      pass
no_mdpf   pass     1.1      pass
no_thin   pass     0.8      pass
no_decay  pass     0.8      pass
no_probe  pass     0.9      not run
no_vote   pass     1.4      not run
========  =======  =======  =======

In every run 6 of the 9 clears were taken by a flagged record, because the
four enabling writes of the configuration come before the first access and
share its flag. The full-build time includes the coverage instrumentation.

10.15 Request queue rule
------------------------

The model follows the queue rule of interface 4.2, under which a predict is
shed only at a full queue and a training below 2 free entries. A training
queued by an access whose predict was shed is therefore a divergence. On
revision f104b9f, which did not yet have the RTL of that rule,
``shed_slow_memory``, ``drops_rows_off_chip``, ``perf_throughput``,
``flush_invalidate``, ``bus_error_read`` and ``part_move_unclean`` diverged
on it within their first 120 events, where a predict was shed below 4 free
entries and its training was queued. The tests that shed requests were run
again on the full build of revision 2487cbe, which merges the RTL of the rule
(``make tb BUILD=full``, each test alone from its line in the test list). The
results are listed below.

====================  ======  ========  ========  =========  =========
Test                  Result  Coverage  Shed      Shed       Shed
                                        predicts  member     new-key
                                                  trainings  trainings
====================  ======  ========  ========  =========  =========
smoke_listwalk        pass    0.560     0         0          0
listwalk_ctx          pass    0.573     0         0          0
shed_slow_memory      pass    0.000     3,307     11         4,051
drops_rows_off_chip   pass    0.000     1,982     0          4,049
perf_throughput       pass    0.146,    0         0          0
                              0.136
clear_in_flight       pass    0.000     67        0          94
====================  ======  ========  ========  =========  =========

The two coverage figures of ``perf_throughput`` are those of its burst leg
and its leg at one event per two cycles, and both legs met their targets of
no drop and no shed. ``shed_slow_memory`` queued 18 trainings against 4,051
new-key trainings shed, and ``drops_rows_off_chip`` 523 against 4,049, so
on these cold walks with rows off chip almost no new key is trained and
neither learns anything within its two passes.

10.16 Dirty rows and relearning after a fence
---------------------------------------------

A row becomes dirty when a training changes it in any bit, and it stays dirty
until its current content is written to memory (interface section 4.6). The
model used to count in ``WB_DISCARD`` only the rows whose content differed
from DRAM at the invalidate. A row trained three times after its last
write-back and brought back to its DRAM content by the last of them was
therefore counted by the design and not by the model, and
``relearn_after_fence`` read 872 against 871 on the full, ``no_decay`` and
``no_thin`` builds. The model now keeps a dirty flag per row as described in
section 4.4.

On ``no_probe`` the coverage check of ``relearn_after_fence`` failed because
it judged a fixed pass. The flush is written once four trainings are
outstanding, which on that build happened only after 1,787 of the 4,096
accesses of pass 4, and the rest of that pass was held until it completed.
Pass 5 was then the pass in which the keys
were made new again (coverage 0.255) and pass 6 reached 0.761, against 0.742
in pass 3. The relearning itself behaved as on the full build, so this was a
fault of the check and not of the design. The test now judges the second pass
after the pass of each completion against the last whole pass before the
write, and it writes the invalidate only after the judged pass of the flush.
The original schedule also judged the flush on the pass that held the
invalidate. The walk was lengthened from 7 to 14 passes to hold both
commands, and the wait for four trainings from 100,000 to 250,000 cycles,
because they line up rarely once the rows are cached again.

The runs below were made on harnesses built from this revision. Each line
gives the pass in which each command was written and completed, the coverage
of the pass before the write and of the judged pass, and ``WB_DISCARD``,
which the model matched in every run. The test passed on all six builds,
so it is no longer listed as a known failure.

==========  ======================  ======================  ===========  ======
Build       Flush written,          Invalidate written,     WB_DISCARD   Result
            completed, coverage     completed, coverage
==========  ======================  ======================  ===========  ======
full        3, 3, 0.684 to 0.707    7, 7, 0.670 to 0.702    869          pass
no_probe    4, 4, 0.742 to 0.761    9, 9, 0.720 to 0.756    865          pass
no_decay    3, 3, 0.684 to 0.707    7, 7, 0.670 to 0.702    869          pass
no_thin     3, 3, 0.684 to 0.707    7, 7, 0.670 to 0.702    869          pass
no_mdpf     3, 3, 0.629 to 0.623    6, 6, 0.623 to 0.621    877          pass
no_vote     3, 3, 0.683 to 0.686    9, 9, 0.659 to 0.691    809          pass
==========  ======================  ======================  ===========  ======

On the full build the tests that read ``WB_DISCARD`` or write rows under an
invalidate were run with the new model, and all passed. The counter is
compared with the model in ``invalidate_order``, ``flush_invalidate`` and
``part_move_unclean``, and is not compared in ``invalidate_errors``,
``bus_error_read`` and ``bus_error_write``, which meet bus errors.

==================  ===========  ======
Test                WB_DISCARD   Result
==================  ===========  ======
invalidate_order    873          pass
flush_invalidate    263          pass
part_move_unclean   734          pass
invalidate_errors   912          pass
bus_error_read      52           pass
bus_error_write     587          pass
==================  ===========  ======

10.17 Request queue in bursts of keys
-------------------------------------

Section 4.2 of the datasheet states three things about bursts of 32 events at
one per cycle with rows on chip. At H 4 and S 4 nothing is shed, which
``perf_throughput`` measures. At S 1, once a loop is learned, the queue
reaches the training limit at the sixth access of a burst and every later
training of the burst is shed. Many PCs that reach a key in one burst give
the same result, and a row-update write that takes the data array port makes
the sheds start earlier. The last two statements are held by the tests below.

==================  ==========  ===================================================
Test                Test kind   Stimulus
==================  ==========  ===================================================
``burst_s1_loop``   burst_loop  ``listwalk`` loop of 256 lines on one PC, H 4 and
                                S 1, bursts of 32 with 64 idle cycles
``burst_many_pcs``  burst_pcs   ``stagger`` trace of 32 PCs with 32 lines each,
                                H 4 and S 4, bursts of 32 with 7 idle cycles
==================  ==========  ===================================================

The ``stagger`` generator (options nodes, pcs, passes, lead and shift) loops
each PC over its own lines, one access of each PC in turn, so a burst holds
one access of every PC and every fourth burst is a key at each access. The
last ``lead`` PCs give their first ``shift`` turns to a spare PC and run that
many accesses behind the others. With lead 4 and shift 3 their keys fall at
the end of the burst before, and the row-update writes of their trainings
reach the data array port early in the next burst.

Both tests run every demand as a miss event (``--l2-bypass``) with
``CTRL.THROTTLE_EN`` clear, so the block stays in full mode. The trace is
learned at one event per 4 cycles, and its last 16 passes run in bursts. From
the ``obs_acc`` records the test takes the access of each burst at which the
first training is shed and the number of trainings shed. It takes the queue
load of each access from bits 6:3 of ``obs_req_o`` and the holds of the
lookup from bits 3:0 of ``obs_mdc_o``. Which accesses issued a predict and a
training is taken from the model, which runs in lockstep as in every test.

A burst is judged when it starts with at least 12 accesses that each issued
a predict and a training, when its accesses were decided in consecutive
cycles from an empty queue, and when no row was read on AXI from its first
access to the next burst. The expected first shed is the sixth access, and
no training after it may be queued. In ``burst_pcs`` a burst whose lookup was
held by a row-update write before its first shed (bit 3 of ``obs_mdc_o``)
only needs its first shed at the sixth access or earlier, and the test fails
unless at least one such burst is judged. Either test fails when fewer than
16 bursts can be judged or when an access is dropped.

The results of ``make top-suite BUILD=full ONLY=burst_s1_loop,burst_many_pcs``
are listed below. Predicts shed are counted over the judged bursts.

==================  ======  ======  =============  ======================  ========  ======
Test                Bursts  Judged  First shed at  Trainings shed per      Predicts  Wall
                                    (bursts)       burst (bursts)          shed      time
==================  ======  ======  =============  ======================  ========  ======
burst_s1_loop       128     128     6 (128)        27 (128)                1,349     8.1 s
burst_many_pcs      512     128     6 (118),       23 (118), 24 (10)       1,910     15.4 s
                                    5 (10)
==================  ======  ======  =============  ======================  ========  ======

On the ``no_mdpf`` build (``make top-suite BUILD=no_mdpf`` with the same
tests) both tests passed with the same figures, in 3.1 s and 5.4 s. The other
reduced builds were not run.

The checks were also run against bursts that break the claim, with the
harness of the full build called directly. The ``burst_loop`` kind on the
trace of ``burst_many_pcs`` fails on the 10 bursts that shed from the fifth
access, and ``burst_s1_loop`` at S 2 fails because no burst can be judged.

Both statements hold on these runs. In ``burst_many_pcs`` the 10 bursts that
shed from the fifth access are exactly those whose lookup was held by a
row-update write, first seen at the fourth access. A burst of keys from an
empty queue cannot shed early through its own trainings, because the first
of their writes took the port at the 13th access or later in every burst of
``burst_s1_loop``. Only writes of trainings queued before the burst move the
first shed forward.

From about the 13th access the lookup also waits for room in the row output
to the combiner (2,252 cycles over the 128 bursts of ``burst_s1_loop``), so
the queue reaches 8 entries and predicts are shed as well. The queue load at
the accesses of the first burst of ``burst_s1_loop`` was 0, 2, 3, 4, 5, then
6 up to the 12th access and 7 or 8 after it. About 10.5 predicts of each
burst of that test were shed, and 14.9 of each burst of keys of
``burst_many_pcs``, with every row on chip. Section 4.2 of the datasheet
states that these bursts shed predicts too, without a bound on their number,
and the tests do not judge them.

10.18 Request queue and miss register checks
--------------------------------------------

The harness keeps a copy of the request queue of interface section 4.2,
holding the operation of each queued request, and checks ``obs_req_o``,
``obs_mdc_o`` and the shed flags of ``obs_acc`` against it in every cycle out
of reset. The model tells the harness which requests each access issues and
whether a predict of it may be shed under the rule of interface section 5.2.
The cycles are aligned as interface section 7 gives them, so the count shown
beside an ``obs_acc`` record is the count from which the free entries *f* of
that access were judged. The trigger queue of datasheet section 4.8, which
``obs_req_o`` shows in bits 12:7 with the same timing, is checked against the
batch shed flags in the same way. A cycle is checked once the next cycle
shows the count it led to.

The checks are listed below. A failing check stops the run with a message
that starts with ``queue:``, and every run prints its figures on its
``queue`` lines.

=====  ===========================================================  =========
Check  Rule                                                         Interface
                                                                    section
=====  ===========================================================  =========
1      bits 6:3 of ``obs_req_o`` are at most 8                      4.2
2      bits 1:0 are never 2 or 3, and with a queue that is not      7
       empty they give the operation of the oldest request of
       the copy
3      bit 2 is set only with a queue that is not empty             7
4      the count equals the size of the copy, which takes the       4.2, 7
       requests queued by each record and at most one pop a cycle
5      a pop removes a head present at the start of its cycle       4.2, 7
       that did not wait at admission
6      a predict is queued exactly when *f* is at least 1, except   4.2, 5.2
       that it may be shed with entries free while a predict of
       an earlier period of full mode can be outstanding
7      a training is queued exactly when *f*, less 1 when the       4.2
       predict of its access was queued, is at least 2
8      the miss registers of ``obs_mdc_o`` are at most 16 in all    2.4, 6.1
       and at least the AXI reads outstanding after the previous
       edge, because ``ARID`` is the miss register index
9      at most one of the hold bits 3:0 is set                      7
10     hold bits 3, 2 and 0 appear only once a training has been    7
       queued since reset, and bit 1 only once a predict has
11     no miss register is held by a metadata prefetch on a build   1.2
       without metadata prefetching
12     bits 12:8 of ``obs_req_o`` and bit 7 add up to at most 16,   4.8, 7
       and the batch trigger of an access is shed exactly when
       they add up to 16
13     bit 7 is set in the cycle after an ``obs_acc`` record        4.8, 7
       exactly when that access queued a trigger
14     bits 12:8 grow by no more than bit 7 and fall by at most     4.8, 5.2
       one a cycle, except within 4 cycles of a rise of
       ``obs_sampled_o``, which empties the trigger queue
15     bit 2 is set in every cycle whose queue is not empty and     4.2, 7
       whose head is not popped, as the next count and the pushes
       of the cycle show
=====  ===========================================================  =========

Checks 3, 5 and 15 together fix bit 2 in every cycle. Check 15 counts the
cycles in which it requires the bit, and the options ``--min-head-waits N``
and ``--min-shed-batch N`` fail a run in which fewer than *N* cycles require
it or fewer than *N* batch triggers are shed. ``batch_one_rate`` uses both
with *N* 1. A head pushed in its own cycle and the last cycle before a reset
are not judged.

The datasheet leaves some points open, and they are checked loosely or not at
all:

* The ports do not show when a predict of an earlier period of full mode
  completes, because its row is discarded without a record. Check 6
  therefore accepts a predict shed with entries free for any access in full
  mode once a predict has been queued in a period of full mode that has
  ended since reset. The model keeps its own, narrower test of this case for
  a predict shed ahead of a queued training (section 4.1).
* Checks 3 and 5 read "the head request" and "before its pop and pushes" of
  interface section 7 as a head present at the start of the cycle. The
  datasheet does not say so outright.
* The datasheet does not say whether the requests of a fenced partition
  enter the queue and leave through its head. The harness counts them as any
  other request, and the runs with fences below followed the count exactly.
* The model tells the harness whether each access triggers a batch. When a
  ``BATCH`` write in flight leaves that open, checks 12 to 14 skip the
  access, because a trigger that is queued shows on no record.
* The hold bits are not timed against ``obs_upd`` or ``obs_merge``, the
  number of row-update slots is not given, and the kind of a miss register is
  not compared with any record. These fields are therefore checked only by
  checks 8 to 11. A fill that waits for a victim sets no hold bit.

The full-build harness of revision d6ad496 was built with the rule behind
``make tb BUILD=full``, and each test below was run alone from its line in
the test list, as ``make top-suite BUILD=full ONLY=<name>`` runs it. Every
run passed every check. The figures come from the ``queue`` lines. Cycles
are the cycles checked, and free-entry sheds are predicts shed with entries
free.

======================  =========  ====  =========  ========  ===========  =========
Test                    Cycles     Peak  Cycles at  Predicts  Free-entry   Trainings
                                         8          shed at   sheds        shed
                                                    8
======================  =========  ====  =========  ========  ===========  =========
smoke_listwalk          152,226    3     0          0         0            0
shed_slow_memory        18,185     8     14,083     3,307     0            4,062
drops_rows_off_chip     66,237     8     20,256     1,982     0            4,049
clear_in_flight         18,381     8     571        67        0            94
replay_slow_fill        6,437      8     3,590      3,589     0            5,993
sampled_fill            119,192    8     1,396      87        60           90
perf_throughput         405,299    8     1,499      141       0            293
perf_listwalk           4,374,876  8     1,360,140  124,623   0            275,395
======================  =========  ====  =========  ========  ===========  =========

Check 6 allowed a free-entry shed for 780 of the 877 predicts of
``sampled_fill`` and for 354,354 of the 358,474 predicts of
``perf_listwalk``, which leaves sampled mode in its second pass, so in that
test a free-entry shed would have been accepted for the rest of the run.
Seven of these tests fill the queue and shed predicts and trainings in the
same run, so no test was added for that case. The sheds of
``perf_throughput`` fall in its warm-up passes, while most rows are still
off chip, and not in the two legs its targets judge. ``perf_listwalk`` took
890 s of CPU against its time limit of 3,600 s.

The same check, built before its failure messages were reworded, was also
run on ``reset_mid_traffic``, ``reset_axi_writes``, ``bus_error_read``,
``bus_error_write``, ``flush_invalidate``, ``invalidate_order``,
``part_move_unclean``, ``invalidate_errors``, ``bus_error_rate``,
``fence_fill``, ``relearn_after_fence``, ``sampled_short_epoch``,
``method_rewrite``, ``mshr_new_keys``, ``pc_set_thrash``,
``fixed_rate_stress``, ``smoke_interleave``, ``self_successor_slow``,
``perf_throttle`` and ``throttle_mid_epoch``, and all of them passed. On the
``no_mdpf`` build, where check 11 applies, ``smoke_listwalk``,
``replay_slow_fill``, ``drops_rows_off_chip`` and ``mshr_new_keys`` passed on
the harness of revision d6ad496. The other tests of the list and the other
reduced builds were not run with the check.

10.19 Seed and stress probes
----------------------------

The smoke, generator, burst, shed and batch tests of the list were run again
with other seeds, other port behaviour and parameters that the list does not
use, to look for faults that their fixed seeds miss. The control and
directed tests (registers, resets, bus errors, flushes, invalidates,
partition moves, method rewrites, fences, sampled mode and decay) were left
out of this sweep. Every run was in lockstep with the model, so every
expected value came from the model. The harnesses were built without
coverage instrumentation, and each run called the binary directly, two runs
at a time, as below.

::

   make tb BUILD=full OUT=build/probe TB_COVER=
   build/probe/tb/full/wry_tb <arguments of the run> +verilator+rand+reset+2

10.19.1 Warm test kind
~~~~~~~~~~~~~~~~~~~~~~

A ``run`` test at ``--pace every:1`` from reset reads almost every row from
DRAM, so the queue of interface section 4.2 fills and most requests are shed
before any row is on chip. The test kind ``warm`` was added to
``dv/tb/tb_tests.cpp`` to drive learned rows at a fixed rate. It runs the
passes before the window at dependent pacing, drains the block and runs the
window at the pace given by ``--pace``. With no more passes than the window
it fails. The other test kinds are unchanged, and ``wry_tb --help`` does not
list the new kind.

10.19.2 Runs
~~~~~~~~~~~~

The runs are listed below. A variant run took the arguments of its test's
line with a new seed and the options of the variant appended, which
override those of the line.

=================================================  ========  ====  ======
Sweep                                              Build     Runs  Failed
=================================================  ========  ====  ======
18 tests, seeds 101, 202, 303, 404, 505 and 606    full      108   0
16 tests, each with 6 of the 12 variants below     full      96    0
18 tests, seeds 111 and 222                        no_vote   36    0
18 tests, seeds 333 and 444                        no_mdpf   36    0
40 parameter probes of ``run``                     full      40    0
24 probes of ``warm`` at one event per cycle       full      24    1
10 further probes of ``run``                       full      10    2
23 passing ``warm`` probes, 3 more seeds each      full      69    0
k 4 and l 4 on four generators, short epochs       full      24    0
20 mixed probes                                    full      20    0
16 probes of many PCs, fast fills, short epochs    full      16    0
reductions of the two cases below                  four      95    34
=================================================  ========  ====  ======

The 18 tests are ``smoke_listwalk``, ``smoke_interleave``, ``listwalk_ctx``,
``tree_search``, ``hash_chain``, ``aliased``, ``random_lines``,
``params_k4_l4``, ``no_probe_ctrl``, ``slow_ports``, ``fixed_rate_stress``,
``shed_slow_memory``, ``drops_rows_off_chip``, ``burst_s1_loop``,
``burst_many_pcs``, ``batch_one_listwalk``, ``batch_one_tree`` and
``alias_burst_k4``. The variant sweep left out the two burst tests, whose
pace is part of their claim. The reductions ran on the ``full``,
``no_vote``, ``no_mdpf`` and ``no_thin`` builds. The variants are listed below.

===============  ==================================================
Variant          Options
===============  ==================================================
every cycle      ``--pace every:1``
bursts           ``--pace burst:32:32``
fast memory      ``--axi-lat 40:40 --axi-ready 1 --axi-valid 1``
slow memory      ``--axi-lat 300:1200``
one credit       ``--credits 1 --pf-ready 0.2``
31 credits       ``--credits 31 --pf-ready 1``
slow AXI ports   ``--axi-ready 0.1 --axi-valid 0.1``
bus errors       ``--axi-err rate:0.003``
slow probe       ``--probe-lat 40 --probe-ready 0.3``
stale limit 1    ``--stale 1``
fast L2          ``--hit-lat 1 --pf-lat 1:3``
L2 bypass        ``--l2-bypass``
===============  ==================================================

The parameter probes set partition sizes 0, 2, 6 and 9, k and l up to 4 at
S 1 and H 8, H 1 with S 15, ``THIN_FRAC`` 7 with ``PRUNE_LIMIT`` 1 and
``THIN_FRAC`` 0 with ``PRUNE_LIMIT`` 11, ``FILTER.ROTATE`` 1 and 3,
``DECAY.SHIFT`` 0 with epochs of 16 and 64 events, secure events with
``CTRL.SECURE_TRAIN`` set and clear, PCs spread over four partitions, PCs on
one PC-table set, ``MDPF_WAIT`` 1 and 255, a 1 KB L2 and 1 to 3-cycle
memory. The further probes added 70 to 128 PCs, H 8 with S 15 at k 4 and
l 4, and k 4 with l 4 on a 1 KB L2. The short-epoch runs used the
``listwalk``, ``alias``, ``hash`` and ``interleave`` generators on a 1 KB L2
with epochs of 512, 1,024 and 2,048 events. The mixed probes added bus errors
over four partitions, secure events with bus errors, k 1 at ``random:0.5``
and ``burst:32:32`` after learning, and H 1 at k 4 and l 4 at one event per
cycle. The last 16 probes ran 80 PCs over the 64 PC-table entries at one
event per cycle and at dependent pacing, 1-cycle prefetch fills with 31
credits, and the ``phase`` trace with epochs of 256 events at one event per
cycle. Another 24 runs of ``warm`` used an L2
that held the whole trace, so their windows held no events, and they are not
counted above.

10.19.3 Cases
~~~~~~~~~~~~~

Two faults were found. Both are taken as faults of the design, because the
datasheet sections named give the expected behaviour. Neither was traced
into a unit.

**Case 1. Merges starve at k 1 and one event per cycle.** The shortest
failing run found is shown below.

::

   build/probe/tb/full/wry_tb --test run --gen listwalk:nodes=640:pcs=1:passes=3 \
       --window 2 --l2-bypass --batch 1 --pace every:1 --seed 1 +verilator+rand+reset+2

The first pass is learned, the block is drained, and the last two passes run
at one event per cycle from cycle 1401. In that leg the lookup is held for
row-output room (bit 1 of ``obs_mdc_o``) in 1,023 cycles, the request queue
holds 8 entries in 96 % of cycles, and 251 of its 252 predicts are shed. At
cycle 2444 the design assertion ``a_hold_progress`` of ``wry_mdc`` fires,
and the run ends with ``result FAIL: cycle 2444: assertion failed in the
design`` and ``divergence none``. Datasheet section 4.2 has the PC table take
one access per cycle and the lookup take one request per cycle, and section
4.3 of this document fails any design assertion. The lockstep comparison
found no divergence, because every shed was legal at a full queue.

The same run fails at cycle 2444 on ``no_vote``, ``no_mdpf`` and
``no_thin``. It also fails with 4 PCs, on the ``interleave`` generator, at
H 8, S 1, l 4, with metadata prefetching and the probe off, and through the
``warm`` kind on a 1 KB L2. It passes at k 2 and 3, and with the same trace
at ``every:2``, ``burst:32:1``, ``burst:64:8`` and ``random:0.9``, so in
these runs one idle cycle in 33 let the merges go on. Runs from reset with
no learned leg passed with up to 3,072 accesses at one event per cycle, but
in them almost every request was shed and no row was merged.

**Case 2. A batch keeps the old degree after a degree change.** The
shortest failing run found is shown below.

::

   build/probe/tb/full/wry_tb --test run --gen tree:depth=12:lookups=512:passes=3:pcs=16 \
       --l2-kb 1 --batch 4 --degree 4 --epoch-len 1024 --seed 11 +verilator+rand+reset+2

The first epoch ends at event 1,023, the degree is halved from 4 to 2 and
``obs_degree_o`` shows the change. The merge batch of seq 1021 (PC entry 0,
count 54) then leaves with 16 lines, k 4 times l 4, where the model takes 8
lines at the degree of 2 then in force. The run stops at cycle 7533 with the
divergence below, shortened here.

::

   divergence seq 1021: batch of entry 0 at count 54 (merge) expected
   [0xe0ae8feea 0x846e62297 0x133db5f932 0x19059556d7 0xc54480abd
   0x35ed3517a1 0x300ec40add 0x2ac3206185], seen [the same 8 lines, then
   0x3605289aed 0x285925c06e 0x34237a6590 0x17abea401 0x160fefaac6
   0x3e5260c278 0x25a9cf5770 0xad3226b07]

Datasheet section 4.7 applies the degree in force when a merge or a batch is
computed, and section 7 does not list the degree of a batch among the
points where timing may change the outcome. In a longer run of the same kind
(depth 14, 1,024 lookups, the default ``EPOCH_LEN``, seed 908) the event
that ended the epoch was accepted at cycle 82314, a merge batch of 12 lines
passed at cycle 82316, and the failing merge batch of seq 16381 left at
cycle 82321. The model therefore took the new degree from ``obs_degree_o``
between cycles 82317 and 82320, before the batch left. The harness does not
print the cycle of a degree change, and the cycle at which the design
computed the batch is not observable, so a short pipeline delay that the
datasheet does not state cannot be ruled out.

Every failing batch came from an access 1 or 2 events before the end of an
epoch. Six of 24 seeds of the short trace failed, at epochs of 1,024 and
2,048 events, while the 24 short-epoch runs on the other generators passed. A trigger batch fails in the same way (``--batch 2 --degree 4``
on the longer run, seq 16381, 8 lines against 4). The short run fails on
``no_mdpf`` in the same way. It passes on ``no_vote`` and ``no_thin``, where
the same seed gives other streams, and two more seeds on each of those
builds also passed.

Case 2 was traced to the model. The rank stage takes the degree when the
batch enters it, three cycles before the ``obs_batch`` record, while the
model applied a change of ``obs_degree_o`` at once. Datasheet section 4.7
now states the three cycles, and the model keeps the recent degree changes
with their cycles. On a full harness of the joined revision the short run
above and the longer run of seed 908 at ``--batch 2`` passed, as did seeds
1 to 24 of the short trace, and ``degree_at_epoch_end`` is no longer a
known failure. Case 1 is case 103 of the *Design Review Record* (section
13).

10.19.4 Test lines
~~~~~~~~~~~~~~~~~~

The probes below were added to the test list at revision aed5267. The two
that failed there were listed in ``dv/tests/known_failures.txt`` and run on
the builds where they had been seen to fail, and the passing ones run on the
full build only. The verdicts and times of the table are those of aed5267,
taken with the command below on the shared machine under load, with
``--builds`` set to each build in turn.

::

   python3 dv/tb/run_tests.py --list dv/tests/cases/top_tests.txt \
       --known dv/tests/known_failures.txt --bins build/probe/tb \
       --builds full --jobs 2 --plusargs "+verilator+rand+reset+2" --only <names>

===================  ================  =======  =======  ====================================
Test                 Builds            Verdict  Time     Condition reached
===================  ================  =======  =======  ====================================
batch_one_rate       full, no_mdpf,    XFAIL    0.1 to   case 1
                     no_thin, no_vote           0.4 s
degree_at_epoch_end  full, no_mdpf     XFAIL    0.5 s    case 2
input_buffer_loss    full              PASS     22.7 s   batches of 16 lines and lines lost at
                                                         a full input buffer, throttle off
one_row_partition    full              PASS     11.7 s   ``PART_CFG.SIZE`` 0, so every key of
                                                         the partition shares one row, rows
                                                         compared after a flush
secure_four_parts    full              PASS     5.4 s    secure events trained in all four
                                                         partitions, rows compared after a
                                                         flush
warm_every_cycle     full              PASS     2.5 s    learned rows at one event per cycle,
                                                         k 2, l 4, S 1 and H 8
prune_thin_limits    full              PASS     4.2 s    ``THIN_FRAC`` 7 and ``PRUNE_LIMIT`` 1
===================  ================  =======  =======  ====================================

``input_buffer_loss`` gave 9,328 batches of 16 lines and lost 3,128 lines at
a full input buffer, two port cover points that ``dv/coverage/plan_points.txt``
waives at the top level, and the model checked each loss against the rule of
datasheet section 4.9. ``make coverage`` was not run with the new lines, so
the waivers were left as they are. ``make test`` was not run on aed5267, and
no probe ran there on ``no_decay`` or ``no_probe``, whose harnesses were not
built.

Neither of the two is an expected failure now, and ``dv/tests/known_failures.txt``
lists no test. ``degree_at_epoch_end`` has passed since the model change of
case 2 (section 10.19.3). ``batch_one_rate`` was taken off the list at
revision 04d4ba1, whose ``full``, ``no_mdpf``, ``no_thin`` and ``no_vote``
harnesses it passed (section 10.21). ``make test-all`` passed every line of
the list on the code of b01d27b (section 11.1).

10.20 Control probes
--------------------

The control and directed tests of the list were run again with other seeds
and other port timing, to look for faults of the design through the top-level
testbench alone. No RTL body was read. Harnesses were built with ``make tb
BUILD=<build> OUT=build/probe TB_COVER=`` for all six builds. Each run called the
harness directly with the arguments of the test's line, with the seed
replaced and the options of the table below appended, and with
``+verilator+rand+reset+2``. The workload tests (smoke, generators, burst
and shed tests) were left out.

The option sets are listed below.

====================  ===================================================
Option set            Options appended
====================  ===================================================
fast memory           ``--axi-lat 2:12 --axi-ready 1 --axi-valid 1``
slow prefetch ports   ``--credits 1 --pf-ready 0.2 --probe-ready 0.2
                      --probe-lat 30 --stale 16``
slow AXI handshakes   ``--axi-ready 0.1 --axi-valid 0.15``
fixed rate            ``--pace every:1``
random rate           ``--pace random:0.3``
one credit            ``--credits 1 --pf-ready 0.3``
====================  ===================================================

The runs are listed below. A run that passed ended with ``result PASS``.

====================  =======  =====  ========  ====  ======
Option set            Seeds    Tests  Builds    Runs  Passed
====================  =======  =====  ========  ====  ======
none                  101-106  21     full      126   118
none                  111-113  13     3 others  117   115
none                  111-113  13     2 others  78    76
fast memory           201-204  16     full      64    60
slow prefetch ports   301-304  13     full      52    39
slow AXI handshakes   401-403  9      full      27    24
fixed rate            501-503  9      full      27    21
random rate           601-603  8      full      24    17
one credit            701-702  2      full      4     3
====================  =======  =====  ========  ====  ======

The other builds of the second line are ``no_mdpf``, ``no_thin`` and
``no_decay``, and those of the third are ``no_probe`` and ``no_vote``. On
``no_probe``, ``method_rewrite`` at seed 113 failed the request queue check
at cycle 184505 (``obs_req_o count moved from 0 to 2 with 1 pushes``). It
was traced later on the revision of that run. A ``METHOD`` write raised H
from 2 to 8 at the edge that accepted access 10705, a new key with a key 8
accesses back. The design used H 8 and queued a predict and a training, as
datasheet section 6.4 allows for an access in flight at a write, while the
model of that revision applied the write only to later accesses and expected
the predict alone. The model was at fault, and its later change that applies
``METHOD`` and ``CTRL`` writes to accesses in flight already follows the
design. The run is now the line ``method_rewrite_s113`` of the test list on
``no_probe``, and it passes. Seed 113 passes on the full build. Tests whose line fixes an option were run with the appended
value in its place. No divergence from the model was seen in the reset, bus
error, flush, invalidate, partition move, filter rotation, row aging and
stalled prefetch port tests. Every divergence came from a ``METHOD`` write
or from a mode change at ``EPOCH_LEN`` 1. In cases 1 to 3 below the design
follows the datasheet and the model does not, and case 4 is not decided by
the datasheet. The cases are given in order of importance.

**Case 1, METHOD applied by acceptance.** The model takes ``HIST`` and
``BATCH`` of ``METHOD``, and ``ORDER_CTX`` of ``CTRL``, as they stood at the
edge that accepted the access, and it computes a merge with the values of
the access that issued the predict. Datasheet section 4.7 states that the H, k,
ordering and degree in force when a merge or a batch is computed apply to
it, and section 6.4 leaves free which in-flight events see the old value.
The shortest run found is shown below, and it fails in 0.5 s.

::

   wry_tb --test method --gen listwalk:nodes=4096:pcs=8:passes=4 --l2-kb 16 \
       --degree 4 --epoch-len 256 --pace every:1 --seed 501

The predict of seq 9475 is accepted at edge 9528, and a ``METHOD`` write that
lowers ``HIST`` from 6 to 2 completes at edge 9531. The row merges at age 3
after the write. At H 2 no entry of the row qualifies (position at most H
and at least age plus 1), so the merge batch is empty. The design gave an
empty batch and the model expected two lines, with the divergence line
``seq 9475: batch of entry 24 at count 1203 (merge) expected [0x2ecde7df6c
0x35544a276f], seen []``. The same fault was first seen with
``method_rewrite`` at ``--seed 303`` and the slow prefetch port options,
where a predict accepted two cycles before a write that raised ``HIST`` from 2
to 8 gave a trigger batch of two lines against one in the model, and again at
``--seed 701`` with ``--credits 1 --pf-ready 0.3``. The run at seed 501
fails on all six builds. The
test line is ``probe_method_merge_h``.

The model now follows sections 4.7 and 6.4 for merges and batches. A merge
or batch of an access accepted after a ``METHOD`` or ``CTRL`` write takes the
new ``HIST``, ``BATCH`` and ``ORDER_CTX``. A merge or batch of an access in
flight at the write may take the values at acceptance or those left by any
later write that the model has seen before the record. The model keeps one stream per PC
entry for every outcome still legal, and each merge or trigger batch record
keeps only the streams that give its lines. A PC entry with more than 64
such streams fails the run. With this change ``probe_method_merge_h`` passes
on the full build. The merge of seq 9475 left three streams, and the empty
merge batch matched at least one of them.

**Case 2, an access accepted at the edge of a METHOD write.** The run below
fails in 0.6 s.

::

   wry_tb --test method --gen listwalk:nodes=4096:pcs=8:passes=4 --l2-kb 16 \
       --degree 4 --epoch-len 256 --pace every:1 --seed 503

Seq 11490 (entry 16, index 1351) is accepted at edge 11543, the edge at which
a ``METHOD`` write raises ``HIST`` from 2 to 8. At H 8 the key at index 1343,
a new key, is due for training, and the design reported that training shed,
while the model judged the access at H 2 and found no training, with the
divergence line ``seq 11490: obs_acc sheds a training, but the access issues
none``.
Datasheet section 6.4 allows either value for an access in flight at the
write, so the model is narrower than the datasheet. With ``--seed 104`` and
dependent pacing, ``method_rewrite`` fails the same way at seq 10706, accepted
at edge 183741 with the write (the request queue check of 10.18 fires first,
at cycle 183744). The run at seed 503 fails on all six builds, and the one at
seed 104 on the four builds it was run on (full, ``no_mdpf``, ``no_thin`` and
``no_decay``). The test line is ``probe_method_same_edge``. The test can avoid
both method cases by writing ``METHOD`` only while no access is in flight and
no predict is outstanding, but the model must still follow section 4.7 for
merges.

The model now judges an access in flight at a ``METHOD`` or ``CTRL`` write
with the value at acceptance and with every value written since. It drops
the values that the shed flags of the ``obs_acc`` record rule out and
processes the access with the newest one left. The merge of its predict and
its batches may take any value from the oldest one left on, as in case 1.
At seq 11490 only H 8 is left. Note that the record cannot tell
every pair of values apart, because a training that is not shed shows only
on ``obs_upd``. An access that the design processed with an older value can
then still diverge later. The harness gives a write to the model two cycles
after its edge, so a write at the edge before a record is not among the
values tried for that record. With this change ``probe_method_same_edge``
passes on the full build. In the run of ``method_rewrite`` at ``--seed 104``
the record of seq 10706 allows both H 2 and H 8. With H 8 the run passes.
Built with H 2 preferred for such a record, the model gave no divergence,
but the request queue check failed at cycle 183744 as before, because the
model queued a training that H 8 does not issue.

The runs below were made on the full build after the change. The list
tests were run with the ``run_tests.py`` command given later in this section
and ``--only`` naming them. The other list tests are ``params_k4_l4``,
``batch_one_listwalk``, ``batch_one_tree``, ``alias_burst_k4``,
``degree_at_epoch_end``, ``perf_throttle``, ``throttle_mid_epoch``,
``sampled_fill``, ``smoke_listwalk`` and ``listwalk_ctx``. The
``method_rewrite`` seeds were run with the harness called directly, as above.
The model self-test (``make unit-model``) passed 500 of 500 checks.

==============================  =================================  ======
Run                             Options                            Result
==============================  =================================  ======
``probe_method_merge_h``        as listed                          PASS
``probe_method_same_edge``      as listed                          PASS
``method_rewrite``              as listed                          PASS
other list tests                as listed                          PASS
``method_rewrite`` seed 303     ``--credits 1 --pf-ready 0.3``     PASS
``method_rewrite`` seed 303     slow prefetch ports                FAIL
``method_rewrite`` seed 701     ``--credits 1 --pf-ready 0.3``     PASS
``method_rewrite`` seed 104     none                               PASS
==============================  =================================  ======

With the slow prefetch port options, seed 303 showed no divergence from the
model, but the test failed its own check ``no batch compared with the model
after HIST 3 was written``, because no batch record appeared in the 2,000
events after the last rewrite. The cause was not traced.

On each of the five other builds, ``probe_method_merge_h``,
``probe_method_same_edge`` and ``method_rewrite`` passed with the same
``run_tests.py`` command, and ``method_rewrite`` at ``--seed 104`` passed
with the harness called directly. The other runs of the table were not made
on those builds.

**Case 3, two mode changes on consecutive epoch ends.** The run below fails
on the full, ``no_mdpf``, ``no_thin`` and ``no_vote`` builds and passes on
``no_decay`` and ``no_probe``.

::

   wry_tb --test run --gen listwalk:nodes=2048:pcs=4:passes=3 --l2-kb 16 \
       --epoch-len 1 --seed 112

At ``EPOCH_LEN`` 1 epoch *n* is ended by the event of seq *n*. The training
of seq 4523 (a new key, no match) is reported on ``obs_upd`` at
cycle 155264 and that of seq 4524 (a match) at cycle 155267, one cycle after
seq 4525 is accepted. The design entered sampled mode after 4,526 accepted
events, at the end of epoch 4525, and left it after 4,527, at the end of
epoch 4526. Datasheet section 5.1 allows both changes, because the first
epoch held one training without a match and the second one training with a
match (``THROTTLE`` at reset, ``MATCH_HIGH`` 3). The model gave epoch end
4526 to the entry, trying the newest end first, and then found no later end
with a match, giving ``seq 4527: obs_acc reports full mode, which no epoch
end allows: epoch 4530 cannot have a high match rate (trainings 0, matches
0)``. Had it given end 4525 to the entry, end 4526 would have been legal for
the exit. The test line is ``probe_mode_flip_epoch``. A run of
``sampled_short_epoch`` at ``--pace random:0.3 --seed 602`` diverged with the
same message at seq 5026 and was not traced.

The model now tries the unused epoch ends oldest first and gives the change
to the first end that allows it. An earlier end leaves every end open to the
next change that a later one would, so no sequence that section 5.1 allows is
refused for the choice. With the timing of case 4 the ends open to two
successive changes do not overlap. The run above now passes in 8.6 s on the
full build, and its model trace (``--model-trace``) gives the entry to epoch
end 4525 and the exit to epoch end 4526. The run of ``sampled_short_epoch``
at ``--pace random:0.3 --seed 602`` passes in 0.9 s.

**Case 4, mode change latency at one event per cycle.** The run below fails
at seq 138 on all six builds.

::

   wry_tb --test run --gen listwalk:nodes=2048:pcs=4:passes=3 --l2-kb 16 \
       --epoch-len 1 --pace every:1 --seed 501

The only training that can make an epoch low (seq 62) is reported on
``obs_upd`` at cycle 289, when the model has counted the events up to seq
132, so the model places it in epoch 133. Seq 138 is the first access
processed in sampled mode, and for it the model tries epoch ends 138 to 141,
each over itself and the epoch before, which gives ``seq 138: obs_acc reports
sampled mode, which no epoch end allows: epoch 141 cannot be low``. Datasheet
section 5.1 applies the rules at the end of each epoch but gives no latency
from an epoch end to the change seen on ``obs_acc``, and section 7 allows the
changes that 5.1 allows. Neither side is shown wrong. The datasheet needs to
bound the latency, and the model's look-back of 4 epoch ends must then cover
it. The test line is ``probe_mode_epoch_rate``.

The latency was taken from the throttle unit and the epoch count of the
intake, the only RTL read for this case, and from the top-level ports. The
event that ends an epoch is counted in its acceptance cycle, the four rule
stages decide 4 cycles later, and the mode register changes at the end of
that cycle. The runs of case 3, of this case and of ``sampled_short_epoch``
at ``--pace random:0.3 --seed 602`` were traced on the full build, with 150,
51 and 31 mode changes. At every change ``obs_sampled_o`` moved 5 cycles after
the acceptance of an epoch-ending event, every ``obs_acc`` record given up to
that cycle was in the old mode and every later one in the new mode. A script
written for this check and not kept in the repository counted each training
in the epoch open in the cycle of its ``obs_upd`` record, and found the match
rate rules of section 5.1 met at all 232 epoch ends. Counted a cycle earlier,
9 of the 31 changes at seed 602 were left unexplained. Datasheet section 5.1
now states both rules.

The model now tries exactly the unused epoch ends whose event was accepted 6
cycles or more before the record of the change and less than 6 cycles before
the record ahead of it, and all of them are known when the record arrives.
The harness passes no cycle with an ``obs_upd`` record, so the model still
files a training by the events it has been told of, at most one epoch early,
and judges an epoch on the trainings filed in it and in the epoch before.
The training counts therefore remain a necessary condition. The run above now
passes in 0.4 s, with the entry at seq 138 given to epoch end 134.

The harness shows a fault of its own in cases 1 and 2. After the first
failure, ``Tb::apb`` stops stepping the clock and leaves an access phase
open, so the next transfer trips the design's ``csr_apb_setup_then_access``
and ``csr_apb_address_held`` assertions and the register reads that follow
return wrong data. The closing line then names the assertion, a few cycles
after the divergence, and only the divergence line of the log gives the
first failure.

The failures below come from stimulus that no longer reaches the condition
its test requires, and no divergence from the model was seen in them.

=======================  ===================  =========  =================================
Test                     Option set           Seeds      Failure
=======================  ===================  =========  =================================
``invalidate_errors``    none                 101, 102,  no error response while the
                                              103, 105   invalidate was in progress, which
                                                         completed about 300 cycles after
                                                         the command
``sampled_fill``         none                 101, 103,  no fill held across four or more
                                              106        sampled-mode entries
``fence_fill``           fast memory          201-204    refused at cycle 0, because the
                                                         test needs a fixed latency
``part_move_mdpf``       slow prefetch ports  301-304    no metadata prefetch read DRAM
``part_move_mdpf``       random rate          601-603    as above
``relearn_after_fence``  slow prefetch ports  301-304    four trainings never outstanding
                                                         within 250,000 cycles
``decay_every_cycle``    slow prefetch ports  301-304    no prefetched line used
``reset_axi_writes``     slow AXI handshakes  401-403    no AXI write with beats missing
                                                         within 400,000 cycles (2 writes)
``clear_in_flight``      random rate          601-603    no access in flight at a clear
=======================  ===================  =========  =================================

With the slow prefetch port options every queued line went stale before its
probe was answered (probe latency 30 against a limit of 16 cycles), so no
prefetch was issued in those runs.

Four passing probes were added to the list, each for a port behaviour that
no other line uses. The new lines were run on the full build with the
command below, two runs at a time, and the times in the table are its
wall-clock times.

::

   python3 dv/tb/run_tests.py --list dv/tests/cases/top_tests.txt \
       --known dv/tests/known_failures.txt --bins build/probe/tb --builds full \
       --logs build/probe/rt --jobs 2 --plusargs +verilator+rand+reset+2 \
       --only <the eight probe names>

============================  =============================================  ======
Test                          Condition                                      Time
============================  =============================================  ======
``probe_walk_fast_axi``       flush and invalidate with 2 to 12-cycle        4.2 s
                              memory and AXI ready and valid always high
                              (3,055 and 5,864 rows compared)
``probe_inval_fast_axi``      ``invalidate_order`` with the same memory,     1.8 s
                              9 dirty rows discarded
``probe_sampled_one_credit``  ``EPOCH_LEN`` 1 with one credit and            8.1 s
                              ``pf_ready_i`` high in 30 % of cycles
                              (credits exhausted in 8,703 cycles)
``probe_bus_error_slow_axi``  read error with ``ARREADY``, ``AWREADY`` and   2.4 s
                              ``WREADY`` high in 10 % of cycles and R and B
                              valid in 15 %
============================  =============================================  ======

The four probes of cases 1 to 4 first failed, and the same command reported
each as XFAIL on every build its line names. Once the model was changed as
described under each case, all four passed on the full build and are no
longer listed in ``dv/tests/known_failures.txt``. Their lines still name the
builds on which they first failed, and they run there in ``make test``.

10.21 Trigger queue and key-list slot
-------------------------------------

The access record grew to 27 bits with the batch shed flag in bit 2, and
``obs_req_o`` to 13 bits with the trigger queue of the combiner in bits 12:7.
The model takes a shed trigger as made, so it resets the batch counter and
no batch record may follow it, and it counts ``SHED_BATCH``. It judges every
``obs_merge`` record exactly with the taken flags of section 4.1, and the
harness checks each batch shed flag against the trigger queue (section
10.18, checks 12 to 14). ``perf_throughput`` requires ``SHED_BATCH`` to stay
at zero in both legs, with rows on chip, and the register test reads
``VERSION`` and counter 51. The reference model passed its self-test
(``make unit-model``, 534 checks).

``slot_one_row`` builds case 92 of the *Design Review Record*. One PC loops
256 lines whose rows share one metadata cache set, so a row is evicted
before its line returns and every predict of a key reads DRAM for 260
cycles. At S 15 a pass makes 17 keys. The row read for key X at index *j*
returns after access *j* + 256, while X at *j* + 256 is listed, and merges
there. The predict of X at *j* + 256 waits on the same fill and finds the slot
taken. The run fails unless the model judges at least one row stale for that
reason (``--min-taken 1``). At S 4, the figures of the review case, 64 keys
a pass need more fills than 16 miss registers can give at 260 cycles, most
predicts are shed, and the same stimulus at seed 70 met the case 1, 4 and 5
times with the rows in 1, 2 and 4 sets. S 8 met it 48 times and S 15 79
times.

On the design before this change (revision b5d2984), ``slot_one_row`` failed
at access count 1,069 with ``seq 766: merged at age 46 (access count 1069),
stale expected``, a second row merged into a slot that had already taken
one. That run used a copy of the testbench that decodes the 26-bit record of
that revision and, because its stale records carry no age, accepts every
stale record.

The full-build harness of revision 04d4ba1 (RTL of 99d9b3c) was built with
``make tb BUILD=full``, and each test below was run alone from its line in
the test list. All passed with no divergence. Coverage, accuracy and
lateness are over the whole run, sheds count the shed predicts and trainings
of both kinds, and batch sheds the shed triggers. ``sampled_fill`` and ``method_rewrite`` print
no lateness, and their coverage and accuracy come from their ``count`` line.
The ``--l2-bypass`` tests send every demand as a miss, so they report no
prefetched hit.

========================  ========  ========  ========  ======  ======  ======  =====
Test                      Coverage  Accuracy  Lateness  Sheds   Batch   Full    Slot
                                                                sheds   mode    taken
========================  ========  ========  ========  ======  ======  ======  =====
smoke_listwalk            0.566     0.855     0.716     0       0       1.000   0
batch_one_rate            0.000     0.000     0.000     726     144     1.000   0
batch_one_rate_l4         0.000     0.000     0.000     3,958   1,146   1.000   0
slot_one_row              0.000     0.000     0.000     65      0       1.000   79
replay_slow_fill          0.000     0.000     0.000     9,585   0       1.000   0
perf_throughput, burst    0.141     0.652     0.961     0       0       1.000   0
perf_throughput, every2   0.137     0.640     0.962     0       0       1.000   0
sampled_fill              0.000     0.273               237     0       0.082   0
method_rewrite            0.027     0.993               0       0       0.250   0
========================  ========  ========  ========  ======  ======  ======  =====

``slot_one_row`` merged 186 rows, 72 of them into a later key of their line,
and judged 79 rows stale at a taken slot and 53 stale with no key of their
line listed. ``batch_one_rate``, ``batch_one_rate_l4`` and ``slot_one_row``
also passed on the ``no_mdpf``, ``no_thin`` and ``no_vote`` harnesses of the
same revision, and ``slot_one_row`` on ``no_decay`` and ``no_probe``, with the
same merge figures. ``batch_one_rate`` is therefore no longer an expected failure.
``perf_latency`` met its target at 12 cycles, and ``perf_throttle`` entered
sampled mode in 1 epoch, cut data-array accesses 14.9 times and returned in 1
epoch. The other tests of the list that run on the full build passed as
well, one at a time, except ``cold_start``, ``listwalk_k4_l4``,
``perf_listwalk`` and ``throttle_mid_epoch``, which were not run.

At k 1 and one event per cycle the combiner needs more than one stream read a
cycle, and the design sheds triggers and holds rows as datasheet section 4.8
describes. In the window of ``batch_one_rate_l4``, with every row on chip,
the lookup waited for room at the row output in 9,072 of 10,345 cycles and
the request queue held 7.6 of 8 entries on average. Of 2,560 predicts 1,410
were shed, 11 merged and 1,139 were stale, because their key had left the
list of 8 before the row reached the combiner. 2,548 member trainings and
1,146 of 10,240 triggers were shed. This rate is above the sustained intake
of one event per 2 cycles, where ``perf_throughput`` sheds nothing.

10.22 Row order, offered lines, reallocation and writeback counts
-----------------------------------------------------------------

Five tests hold the design to rules of the datasheet and the translation
specification that the earlier tests did not reach. They run on the full
build.

``row_order_classes`` enables partition 0 alone with ``PART_CFG.SIZE`` 0, so
every key of both classes shares its one row. Each of 20 rounds sends three
MMU misses of context 0x4321 on consecutive cycles, waits 6 cycles, sends 24
L2 misses of PC hash 0x1234 at one per cycle and then waits 0 to 40 cycles,
on lines drawn from a set of 16. The model applies the trainings of a row in
event order whatever their class, so an ``obs_upd`` record that comes ahead of
an earlier training of its row is a divergence, and every merge and batch is
compared with rows that hold exactly the earlier trainings. The model counts
the trainings queued while trainings of the other class on their row were
still without an ``obs_upd`` record, by how many of those were ahead, and the
test fails unless at least 8 were queued behind exactly one and at least 8
behind more than one. The ports do not show whether such an earlier training
still waited in its queue or had been admitted, so the count bounds the cases
from above. Seeds 1, 2 and 3 gave 17, 15 and 21 behind one and 25, 23 and 34
behind more than one.

``stale_limit_lowered`` learns a list walk with the probe off and
``STALE_LIMIT`` 0, then holds ``pf_ready_i`` low once a line is offered.
``ISSUE`` is written with ``STALE_LIMIT`` 2, 3, 4 and 5 in four rounds, after
the line has been offered for 30 to 50 cycles. In the fifth round the
offered line must be alone in the queue. Events are let in one at a time,
and a line that entered with the offered one (the merge and the trigger
batch of one access at k 1) is offered once ``pf_ready_i`` has been high for
one cycle. Once the offered line has waited 53 cycles, events are let in
until a line enters the queue behind it, and ``STALE_LIMIT`` 12 is then
written. Two port checks were added for it and run in every test.

* ``pf_o`` must not change while ``pf_valid_o`` stays high without a
  transfer (datasheet section 2).
* The head record must not report as stale a line that ``pf_valid_o``
  offered in the cycle before, because a line leaves the head as stale only
  in a cycle in which ``pf_valid_o`` is low (datasheet section 4.9).

Every offered line has waited longer than the new limit when it is written,
and the limit before was 0. The test therefore requires the line to be
offered in the cycle after the access cycle, ``pf_valid_o`` to be low in the
cycle after that and the head record of the next cycle to drop the line as
stale, so a new limit applied a cycle early or late fails the run. A write
that meets sampled mode is not judged and is printed as such. The test also
fails when the offered line is still offered 16 cycles after the write.

``realloc_wrap_16`` uses H 4, S 1 and 395 to 400-cycle memory. PC hashes
0x25, 0x35 and 0x45 take three ways of one PC table set, and 0x15 the fourth
with six accesses whose predicts read DRAM. PC hashes 0x645, 0x655 and so on
then make one access each to a line whose row is on chip, each offered once
the one before has its ``obs_acc`` record. The harness follows the tree
pseudo-LRU of datasheet section 4.2 and fails the run when an allocation
takes another way. The PC hash that takes the way of 0x15 for the 16th time
repeats its six lines. The row of the first predict cannot return earlier
than 395 cycles after the predict, and the way was first reallocated before
that, so its ``obs_merge`` record must be stale, and the test checks this in
the cycle of the record. ``realloc_wrap_16_part`` first trains the rows of
the six lines by another PC and flushes partition 0, so the rows in DRAM
hold the keys' tags, and the last owner makes its accesses in partition 1.
Every batch is checked against the first invariant as in any run, which
covers every prefetch issued.

The model finds this case by itself as well (section 4.1). The
reallocations of the last owners give ``obs_merge`` and ``obs_batch`` records
before the row returns, so a merge or tag miss of the row is a divergence. On
a copy of the tree whose package narrows the PC-entry generation to 4 bits,
so that it wraps at the 16th reallocation, the model stopped both tests
before their own check. ``realloc_wrap_16`` reported ``seq 4: tag miss at age
5, stale expected: entry 23 was reallocated since the predict (allocation 5
issued it, a record of allocation 69 came first)``, and
``realloc_wrap_16_part`` reported the merge of the row of seq 15 at age 4 in
the same words.

Sixteen allocations find only a generation narrowed to 4 bits or fewer.
``realloc_wrap_128`` and ``realloc_wrap_128_part`` run the same cases with
the 128th allocation of the way as the last owner (``--reallocs 128``) and
memory of 2,600 to 2,700 cycles, within the 4,096 cycles of datasheet section
1.1, so a generation compared on 7 bits or fewer would give a merge or tag
miss where the model expects a stale row. On seed 1 the series took about
2,050 cycles, and the row of the first predict was recorded stale about 2,660
cycles after the predict in both. A wider narrowing
cannot be reached, because 256 allocations take about 4,100 cycles at the
rate of the series, beyond the latency bound.

The unit test of ``wry_combine`` drives the generation of each PC entry
itself, so it covers every bit. For each of the 20 bits it takes one
reallocation whose generation differs from that of the predict in that bit
alone, with the new owner listing the predict's line at the same index, and
requires the row to be stale and the new owner's own row to merge. With the
testbench changed for a trial to drive only the low 4 bits of the generation,
the cases of bits 4 to 19 failed, and with the unchanged testbench all 20
pass in both variants of the test. The unit test of ``wry_mdc`` gives every
data and translation request a generation from a hash of its number and
compares the generation of every predict response with it, and each random
case must have set every one of the 20 bits in some predict. A trial with the
top bit of the response cleared in the testbench failed at the first
predict.

``flush_write_error`` runs four rounds on partition 0 of 64 rows
(``PART_CFG.SIZE`` 6) with 4 to 20-cycle memory, ``AWREADY``, ``ARREADY``
and ``WREADY`` high in half the cycles, and R and B valid as soon as they
are due. Each round runs 3,000 random accesses of 8 PCs, drains, flushes
partition 0 and answers one of the first three writes after the command
with ``SLVERR``, waits until every partition is idle and enables partition
0 again. In each round ``WRITEBACKS`` must rise by
the writes raised on ``AW``, less at most the writes answered with an error,
and the dirty rows of the partition at the command, from the dirty flag of
the model, must equal the writes raised on ``AW`` plus the rise of
``WB_DISCARD``. At the end of the run both counters are also held exactly to
the writes of the AXI model and to the model's discards (section 4.4).

Both of those checks read the counters with nothing in flight, where a count
at ``AW`` and a count at B give the same value. While each flush runs,
``WRITEBACKS`` is therefore read over APB again and again until the write
error is seen, and every read must show no more than the B responses up to
its access cycle. The test fails unless at least one read met a write raised
on ``AW`` at least 2 cycles before its access cycle and not yet answered. On
seed 1, 58 of 82 reads did.

On the full build ``slow_ports`` takes no prefetch at all, so its 2 credits
and its ``pf_ready_i`` of 0.3 test nothing there. With ``STALE_LIMIT`` 8 and
probe answers 20 cycles after the request, all 11,195 queued lines of seed 10
were dropped as stale, the credits were never exhausted and ``pf_ready_i``
never held a request. ``slow_ports_issue`` runs the same walk with
``STALE_LIMIT`` 40 and requires at least 1,000 prefetches taken
(``--min-pf 1000``). On seed 10 the L2 took 2,377, the block was without a
credit in 146,494 cycles, ``pf_ready_i`` held a request in 5,659 and 8,520
lines went stale. ``slow_ports`` is kept as it is, and its runs on the
reduced builds, the ``no_probe`` build among them, were not measured for this.

The five tests pass on the design of this revision. Each was run once on the
full build, as ``obj_dir/wry_tb`` with the arguments of its line in
``dv/tests/cases/top_tests.txt``. The checks of the row count, the stale
timing and the ``WRITEBACKS`` reads, and the two tests of 128 allocations,
came later and pass in the same way. They were not run on a copy of the RTL
with the faults they guard against.

10.23 Translation requests on the rows of data keys
---------------------------------------------------

Two tests measure what the row-order rule of the translation specification
(section 5) costs the data class, once where a translation request meets a
data key on its row and once where an aged translation head meets data at
admission. They run on the full build in lockstep with the model, so every
prefetch is also checked.

``xlat_alias_latency`` uses H 2, S 1 and 96 lines
of one PC, each drawn with bit 3 clear and on a row of its own. The page of
a line is the line with bit 3 set, which has the line's row index because the
class enters the row hash at bit 3. One context first makes three passes over
the pages, each event settled before the next, so every page is a member key
whose row holds its tag. The PC then makes three passes over the lines, and
their new-key trainings take the rows with the lines' tags, so every later
training of a page is discarded at the tag check. In the three measured
passes each access of line *j* is offered alone once the one before has
settled. Eleven of every twelve are led by the MMU event of page *j* + 2, 0
to 10 cycles ahead, whose access trains the page of line *j* on the row of
the key event. The twelfth has no MMU event. A key event is measured when
every predict of the pair hit (``KEYS``, ``PREDICT_HIT`` and
``PREDICT_MISS``), from its handshake to the first issue of its merge or
trigger batches, as ``perf_latency`` takes it. A slot with fewer than 8
measured events is not a measurement.

The translation specification (section 5) states that a data request can wait
for an older translation request of its row, and that the latency figure of
its section 12 assumes this does not happen. It gives no bound in cycles for
the case, so the test holds every measured key event to the 12 cycles of
target 2 (section 8).

The figures of seed 1 are listed below, from ``make top-suite BUILD=full
ONLY=xlat_alias_latency``.

===================  ========  ====================  ====================
MMU event ahead      Measured  First prefetch,       Merge record,
                               mean and max          mean and max
===================  ========  ====================  ====================
0 cycles             24        12.00, 12             9.00, 9
1                    24        12.38, 21             9.38, 18
2                    21        20.00, 20             17.00, 17
3                    24        19.00, 19             16.00, 16
4                    18        18.00, 18             15.00, 15
5                    18        17.00, 17             14.00, 14
6                    21        16.00, 16             13.00, 13
7                    24        15.00, 15             12.00, 12
8                    24        14.00, 14             11.00, 11
9                    24        13.00, 13             10.00, 10
10                   21        12.00, 12             9.00, 9
none                 21        12.00, 12             9.00, 9
===================  ========  ====================  ====================

With the MMU event 2 to 9 cycles ahead, the first prefetch came 22 cycles
after the MMU handshake, which is 13 to 20 cycles after the key event. The
merge record is late by the same amount, so the predict waited before its
merge. With both events in one cycle the L2 event takes the lower number and
no hold applies. With the MMU event one cycle ahead, 23 of the 24 events took
12 cycles and one took 21, so in most of them the predict did not wait for
the older training of its row. That training is discarded at the tag check,
so the order changes no result and the model cannot see it. Seeds 2 and 3
gave the same figures for every lead but one cycle ahead, where every event
took 12 cycles, and a worst case of 20 cycles.

``xlat_aged_hold`` uses H 4, S 4, memory of 300 to 400 cycles and prefetch
fills of 10 to 20 cycles, so the credits of the prefetch port do not limit the
issue. Four PCs walk 32 lines each, one line of each PC in turn, and four
passes at one event per 16 cycles bring the rows of their keys on chip. Two
windows of three passes at one event per 2 cycles follow. The first has no
MMU event. In the second, nine MMU events of one context arrive at one per 8
cycles from cycle 16. The fourth page is a cold new key, whose predict waits
for its fill. The eighth access trains that key, which joins a training to
the miss register, and the ninth repeats the page. Its predict then heads the
translation request queue until the fill returns, and it is aged after 32
cycles. Every cycle of a window is sampled for the data head waiting at
admission (bits 6:3 and 2 of ``obs_req_o``) and for the hit flag of each data
merge record.

Each window is held to the intake target as section 8 measures target 1 and
the translation specification (section 12) states it. No data event may be
dropped (``EV_DROP_FULL``) and no request of an L2 event may be shed
(``obs_acc``), and every key predict of the window must hit, or the window is
not a measurement. The second window must also show 4 translation requests
in flight for at least 100 cycles, so that the head is known to have waited
on the fill.

The figures of seed 1 are listed below, from a single run of
``xlat_aged_hold`` on the full build.

===============================================  ===========  ===========
Figure                                           Alone        Beside
===============================================  ===========  ===========
data events                                      384          384
data events dropped                              0            0
requests of L2 events shed (obs_acc)             0            0
longest run of cycles with the data head         0            2
waiting at admission
cycles with 4 translation requests in flight     0            362
key predicts that hit                            96           96
key to merge record, mean and max cycles         9.00, 9      9.09, 12
key to first prefetch, mean and max cycles       12.00, 12    12.09, 15
===============================================  ===========  ===========

While the aged head waits for its fill, data requests of other rows are
admitted, and the head goes in at the first cycle its row is free, holding
the data head for at most 2 cycles. A key event admitted behind it reaches
its first prefetch up to 3 cycles later, which the translation
specification (section 5) exempts from the latency figure and this test does
not check.

``xlat_alias_latency`` fails on the design of this revision and is listed in
``dv/tests/known_failures.txt``, with the reason below.

========================  ======================================================
Test                      Failure
========================  ======================================================
``xlat_alias_latency``    first prefetch after a key on a page's row at 21
                          cycles, against 12
========================  ======================================================

10.24 Credits across ISSUE writes
---------------------------------

The block holds ``CREDITS`` less the prefetches outstanding, and an
``ISSUE`` write changes that only through a new ``CREDITS`` value
(datasheet sections 2.2 and 4.9). Five tests hold the design to this rule
with prefetches outstanding at the write. They run on the full build with
``CTRL`` 0x29, so the probe is off and metadata prefetching and the throttle
are on. Two PCs walk lists of 120 lines for 8 passes at one event per 3
cycles through a 4 KB L2, so every pass misses. ``pf_ready_i`` is high
except where a test lowers it, and the L2 model returns each credit 2,500 to
3,000 cycles after its transfer (``--credit-lat 2500:3000``). The first pass
trains the rows, and the prefetches of the second pass take every credit
within a few hundred cycles, so each write meets the credits outstanding. A
credit that returns before the test reaches its write point fails the run,
because the case would not be built.

The writes and the checks of each test are listed below.

============================  ==========  ==========  =================================
Test                          ISSUE       Written     Written when
                              before
============================  ==========  ==========  =================================
``credits_kept_issue_same``   0x00104010  0x00104010  the L2 holds 16 prefetches and
                                                      ``pf_valid_o`` is low
``credits_kept_stale_write``  0x00104010  0x00104110  as above
``credits_kept_mdpf_write``   0x00104010  0x00204010  as above
``credits_lowered_withdraw``  0x00100010  0x00100004  the L2 holds 14 or 15 prefetches
                                                      and a line is offered with
                                                      ``pf_ready_i`` held low
``credits_raised_resume``     0x00100004  0x00100008  the L2 holds 4 prefetches and has
                                                      held them for 200 cycles
============================  ==========  ==========  =================================

The three tests that keep ``CREDITS`` require that no prefetch is transferred
between the write and the first credit pulse after it, and that transfers
resume once a credit has returned. ``credits_lowered_withdraw`` requires that
``pf_valid_o`` falls in the cycle after the access cycle of the write, that
the first line transferred afterwards is the withdrawn line, and that it is
transferred only once the L2 holds fewer than 4 prefetches, and before the
credit return that follows the one that brought the count below 4. ``STALE_LIMIT``
is 0 in that test, so the withdrawn line cannot go stale while it waits for
credits, and it waits about 2,900 cycles. ``credits_raised_resume`` requires
4 transfers after the write ahead of the first credit return, which is the
room the new value gives. Its queue also runs with ``STALE_LIMIT`` 0, so
lines are waiting at the write. The two tests with ``STALE_LIMIT`` 0 end only
once every credit has returned and the queue has emptied.

Every test also runs the credit checks that hold in every run. The harness
counts the prefetches that the L2 holds at the ports and fails a cycle in
which ``pf_valid_o`` is high while that count is not below ``CREDITS`` in
force, and the credit ledger of the model judges the same cycle from its own
count (4.1). A new ``CREDITS`` value is in force from the cycle after the
access cycle of its write. A fall of ``pf_valid_o`` without a transfer is
accepted without a head drop record only in that cycle, when the new value
leaves no credit and differs from the old one. The withdrawn line must then
be the next line offered, unless a head record drops it as stale or flushed
first, which the model judges as any head drop.

Each of the first four tests was first run on the RTL of the revision before
the credit change (523d2eb), with the harness of this revision, and then on
the RTL of this revision. The results are listed below.
``credits_kept_mdpf_write`` came later and was run on this RTL alone.

============================  ==================================================  ======
Test                          Revision 523d2eb                                    This
                                                                                  RTL
============================  ==================================================  ======
``credits_kept_issue_same``   FAIL at cycle 1054, ``pf_valid_o`` raised with the  PASS
                              L2 holding 16 prefetches, 4 cycles after the write
``credits_kept_stale_write``  FAIL at cycle 1135, the same with 16 held           PASS
``credits_lowered_withdraw``  FAIL at cycle 1004, the offer held in the cycle     PASS
                              after the access cycle with 14 held and
                              ``CREDITS`` 4
``credits_raised_resume``     FAIL at cycle 1238, ``pf_valid_o`` raised with 8    PASS
                              held and ``CREDITS`` 8
============================  ==================================================  ======

The model ledger reported the same cycle as a divergence in each failure.
On this revision the runs gave the results below, from
``make top-suite BUILD=full``. Cycles are the harness edges.

============================  ========================================================
Test                          Result
============================  ========================================================
``credits_kept_issue_same``   written at cycle 1050, first credit returned at 3575,
                              first transfer after the write at 3576
``credits_kept_stale_write``  written at cycle 1102, first credit returned at 3595,
                              first transfer after the write at 3596
``credits_kept_mdpf_write``   written at cycle 1034, first credit returned at 3539,
                              first transfer after the write at 3540
``credits_lowered_withdraw``  written at cycle 1003 with 14 held, offer withdrawn at
                              1004, first credit returned at 3470, the withdrawn line
                              transferred first at 3872 with 3 held before it
``credits_raised_resume``     written at cycle 1232, 4 transfers before the first
                              credit return, the first at 1234, in the second cycle
                              after the access cycle
============================  ========================================================

The L2 held at most 16, 16, 14 and 8 prefetches in the four runs, and no
credit pulse came with none outstanding. The runs take 2 to 3 s each. Their
figures are listed below for completeness and are no measurement of the
prefetcher, because the credits admit 16 prefetches in about 2,700 cycles
against some 900 misses, and a prefetched line is demanded a few events
after its transfer, well inside its 80 to 200-cycle fill, so every useful
prefetch is late. Every access was processed in full
mode and none was dropped.

============================  ========  ========  ========  =====  ============
Test                          Coverage  Accuracy  Lateness  Drops  Full mode
============================  ========  ========  ========  =====  ============
``credits_kept_issue_same``   0.003     0.188     1.000     0      1.000
``credits_kept_stale_write``  0.001     0.062     1.000     0      1.000
``credits_lowered_withdraw``  0.003     0.147     1.000     0      1.000
``credits_raised_resume``     0.002     0.094     1.000     0      1.000
============================  ========  ========  ========  =====  ============

The tests of the credits and the prefetch port that were already in the
list, with the smoke tests and a few main tests, were run again on the full
build with the harness of this revision, all with ``make top-suite
BUILD=full TB_JOBS=1``. Every run passed, as listed below.

============================  ======  ========  ========  ========  ==========
Test                          Time    Coverage  Accuracy  Lateness  Full mode
============================  ======  ========  ========  ========  ==========
``smoke_listwalk``            40.5 s  0.561     0.847     0.704     1.000
``smoke_interleave``          2.0 s   0.049     0.407     1.000     1.000
``slow_ports``                73.1 s  0.000     0.000     0.000     1.000
``probe_sampled_one_credit``  41.2 s  0.011     0.958     0.662     0.184
``reset_mid_traffic``         12.2 s  none
``stale_limit_lowered``       21.1 s  none
``pf_port_stalled``           33.1 s  none
``no_probe_ctrl``             58.2 s  0.567     0.987     0.730     1.000
``listwalk_ctx``              49.4 s  0.575     0.891     0.705     1.000
``tree_search``               24.1 s  0.505     0.432     0.457     1.000
``method_rewrite``            69.6 s  none
``registers``                 0.2 s   none
============================  ======  ========  ========  ========  ==========

A test marked none prints no whole-run figure. No run dropped an access.
``probe_sampled_one_credit`` processed most of
its accesses in sampled mode by design, so its figures are no measurement,
and ``method_rewrite`` processed 73 % of its accesses in sampled mode.
``slow_ports`` transferred no prefetch, as in section 10.3, because every
line goes stale at ``STALE_LIMIT`` 8 before its probe answer returns after
20 cycles. It never used up its 2 credits, so it does not reach the credit
rule.

10.25 Intake beside MMU events
------------------------------

The throughput test warms the walk at one event per two cycles for two
passes. When an MMU trace is given, the walk goes on in whole passes until
the page chase has also made two passes, and the warm-up ends on the data
stop point. Both sources are then paused for the drain, so the MMU trace is
not run to its end and keeps flowing at its pace through both legs. A
warm-up that runs until the MMU trace is used up leaves only MMU events
flowing for millions of cycles and none for the legs.

A leg fails when it accepts no MMU event, when it makes fewer translations
than one per pace interval of the MMU trace, or when any access of either
class is processed in sampled mode. A figure taken in sampled mode is
reported as not measured. The L2 skid peak is taken over each leg alone.
The shed target counts requests of L2 accesses, and translation requests
shed by the share are printed beside it.

The legs of seed 21 are listed below, from runs of the harness of ``make tb
BUILD=full`` with the arguments of each test line. ``perf_throughput_xlat``
warmed for 8 data passes (8,192 events, 2,057 MMU events, 16,573 cycles)
and ``perf_throughput`` for 2 passes (2,048 events, 4,535 cycles). Both
ended the warm-up in full mode, and both tests passed.

============================  ===========  ===========  ===========  ===========
Figure                        ``perf_throughput_xlat``  ``perf_throughput``
----------------------------  ------------------------  ------------------------
                              burst        every:2      burst        every:2
============================  ===========  ===========  ===========  ===========
events                        100,000      100,000      100,001      100,000
cycles                        199,969      200,000      199,968      200,000
translations                  24,996       25,000       none         none
MMU events accepted           31,978       36,299       none         none
MMU events dropped            0            0            none         none
events dropped                0            0            0            0
L2 requests shed              0            0            0            0
batch triggers shed           0            0            0            0
translation predicts shed     138          123          none         none
translation trainings shed    456          478          none         none
translation prefetches taken  16,244       23,987       none         none
L2 skid peak                  0            0            0            0
predict hits, misses          30,704, 394  30,759, 366  24,996, 6    24,995, 0
mode                          full         full         full         full
============================  ===========  ===========  ===========  ===========

Every intake target was met in both legs with MMU events at one per 8
cycles, and no data request was shed at the peak of a burst. ``PREDICT_HIT``
and ``PREDICT_MISS`` count predicts of both classes (*Wryneck-PF Translation
Prefetching Specification*, section 8), so the hit rate that decides whether
rows are on chip is taken over both. No figure of the test shows on its own
that the rows of the page chase are on chip, apart from the translation
prefetches taken.

The ``perf_throughput_xlat`` line also passed at seeds 22 and 1, with both
legs in full mode and no MMU event dropped or L2 request shed. Two runs
with a shorter page chase showed that the new checks fail the test. A chase
of 20 passes ran dry in the burst leg and failed on 18,430 translations in
199,969 cycles, and a chase of one pass failed the warm-up after 100 data
passes.

The latency test warms the walk for three passes at its own pace. With an
MMU trace, the warm-up ends on the data stop point and the page chase goes
on alone until it has made two passes, as in the throughput test. Both
sources are then paused for the drain, and MMU events flow at their pace
through the measured pass. The test fails when the measured pass accepts no
MMU event, when it makes fewer translations than one per pace interval of
the MMU trace, or when any access of either class in it is processed in
sampled mode, and the latency target is then reported as not measured.

``KEYS`` and ``PREDICT_HIT`` count both classes, so beside MMU events a
data key is measured when the ``obs_merge`` record of its predict was seen
and ``PREDICT_MISS`` did not rise between the counter reads around the
access. A data key whose window held a predict miss of either class is left
out and counted. Without MMU events the key selection of section 8 is
unchanged. The first access of the measured pass stays in the look-ahead of
the harness at the stop point and is never offered, so both tests offer
1,023 of the 1,024 accesses of that pass.

The measured passes of seed 22 are listed below, from runs of the harness
of ``make tb BUILD=full`` with the arguments of each test line
(both run under ``make test``). The warm-up
of ``perf_latency_xlat`` took 16,747 cycles (3,072 events and 2,053 MMU
events) and its measured pass 58,524 cycles. Both tests passed.

=====================================  =====================  ================
Figure                                 ``perf_latency_xlat``  ``perf_latency``
=====================================  =====================  ================
key events with the row on chip        247                    256
key events with a prefetch             247                    256
latency min, mean, max (cycles)        12, 12.00, 12          12, 12.00, 12
translations                           7,315                  none
MMU events accepted                    10,218                 none
MMU events dropped                     0                      none
data keys left out for a predict miss  10                     none
mode                                   full                   full
=====================================  =====================  ================

An earlier form of the change ended the warm-up on the data stop point
without the further chase, when the chase had made one pass (12,625
cycles). That run of seed 22 measured 242 key events and missed the target
at 13 cycles, with no MMU event dropped and full mode throughout.

The ``perf_latency_xlat`` line was also run at seeds 1, 2, 3, 21 and 23.
Seeds 1 and 21 passed. Seeds 2, 3 and 23 missed the target at 13 cycles on
one key event each, listed below. In each case the first prefetch came from
the merge batch.

====  ===============  =====  ============  =================  ==============
Seed  Keys measured    seq    Line          Handshake (cycle)  First prefetch
====  ===============  =====  ============  =================  ==============
2     248              5748   0x2836a3fdb0  20,747             20,760
3     243              5515   0x1cf5e7abd4  19,378             19,391
23    233              6006   0x03c5f1214d  22,841             22,854
====  ===============  =====  ============  =================  ==============

The model trace of seed 2 (``--model-trace``) shows the access of seq 5748
processed 2 cycles after its handshake, its predict row merged 10 cycles
after the handshake and its first line issued 3 cycles after the merge. The
key of seq 5715 in the same pass was merged 9 cycles after its handshake
and issued at 12. A translation access with a new key (seq 5745) made a
predict 16 cycles ahead of the handshake of seq 5748. What held the merge for the
extra cycle was not established from the model trace. A trace of the RTL
showed that the key loses one cycle at admission to ``wry_mdc`` to translation
work of other rows already inside. At seeds 2 and 23 the fill of a
translation miss takes stage 0 in cycle 2 of the key, and at seed 3 a
translation result takes the data-array port and stalls a translation
training in stage 1, so the predict waits one cycle in the hold register. No
translation request of the key's own row was involved. The seed 2 line is in
the test list as ``perf_latency_xlat_2``, an expected failure.

Two runs with a shorter page chase showed that the new checks fail the
test. A chase of 4 passes ran dry in the measured pass and failed on 2,047
translations in 57,940 cycles. A chase of one pass failed the warm-up (1
of 2 passes) and accepted no MMU event in the measured pass. Both reported
the target as not measured. No run entered sampled mode, so the
sampled-mode check was not seen to fail a run. Both translation perf tests
run under ``make test``, in about 105 s and 17 s.

11. Release checks and known issues
===================================

11.1 CI runs
------------

``.ci/run`` on a clean clone of 0a8ca48 with an empty HOME on 8 cores passed
in 1,992 s, over the specification's 1,800 s: ``make test`` 1,924 s (240
passed, 0 failed, 3 expected failures), ``make formal`` 1,897 s,
``make mutants`` 1,793 s with all 34 rows as the table expects, and coverage
of 99.6 % of lines, 98.7 % of branches and 74 of 74 points, with about
15,200 s of CPU in all. An earlier run of the same tree beside a stopped
layout that held 16 GB took 2,316 s and failed, because ``mdc_order_fill``
and ``mdc_order_around`` reached the 1,800 s limit of a formal task. The
2-core run was not made.

``.ci/run`` runs ``make lint`` and ``make elab``, then ``make test``,
``make formal`` and ``make mutants`` side by side, then ``make coverage``.
The latest run was made on a clean clone of revision 8068b30 with an empty
home folder, on all 8 cores of the machine while a layout was stopped and
one single top-level run of another tree used part of one core. It passed
in 1,221 s: lint 21 s, elaboration 21 s, ``make test`` 1,174 s with 234 runs
passed, 1 expected failure and none unexpected, ``make formal`` 943 s,
``make mutants`` 1,039 s with all 30 rows as expected, and ``make
coverage`` 2 s with 99.6 % of the lines, 98.7 % of the branches and 43 of 43
cover points. The steps used about 8,600 s of CPU in all (``make test``
5,676 s, ``make mutants`` 1,760 s, ``make formal`` 944 s, lint and
elaboration 222 s). The commits after 8068b30 add the tests
``xlat_sampled_queued``, ``xlat_throttle_dense`` and
``xlat_throttle_dense_99`` and change documents. No two-core run was made on
these revisions, so the 100-minute limit is not measured on them. From the
CPU time above a two-core run needs at least 4,300 s. The run before, on
3c8c1fb on cores 2 to 7 beside a two-core run, passed in 2,643 s.
The runs before it were made on clean clones with an empty home
folder, on all 8 cores for revision 0ac72da and on cores 0 and 1 for
revision 970f7ec, which adds the test ``hold_slow_memory``, a larger bound of
the assertion ``a_hold_progress`` and documents. Their wall times are listed
below.

==================  ============  ============
Step                0ac72da,      970f7ec,
                    8 cores       2 cores
==================  ============  ============
``make lint``       20 s          44 s
``make elab``       24 s          52 s
``make test``       1,160 s       3,584 s
``make formal``     942 s         1,973 s
``make mutants``    885 s         2,573 s
``make coverage``   1 s           1 s
whole run           1,209 s       3,683 s
==================  ============  ============

In the 8-core run ``make test`` passed 223 runs with 3 expected failures and
none unexpected, ``make coverage`` measured 99.6 % of the lines and 98.6 % of
the branches of ``rtl/`` and hit all 43 required cover points, ``make
formal`` passed every task, and ``make mutants`` passed all 30 rows. The
testbench of ``wry_pfq`` now builds in about 30 s, where it took about 25
minutes in the run of 8d9f6c4 (3,885 s in all). The 2-core run passed with 224 runs, 3 expected failures and none unexpected, within the 100 minutes of section 10.5.

Earlier runs are kept below. Clean clones of the two revisions below were run with an empty home folder,
and both runs passed. The six-core run used six cores of the shared machine
while the other two ran the two-core run. The two-core run was held to cores
0 and 1 (``taskset -c 0,1``), and every other process of the machine was kept
off those two cores. Revision 84ddfc0 has the RTL, harness and CI scripts of
e23f9cc, and the commits between them changed only the reference model, the
expected failures and documents. The wall times of the steps are listed
below.

==================  ============  ============
Step                e23f9cc,      84ddfc0,
                    six cores     two cores
==================  ============  ============
``make lint``       22 s          50 s
``make elab``       31 s          72 s
``make test``       1,314 s       3,729 s
``make formal``     714 s         1,479 s
``make mutants``    1,538 s       3,645 s
``make coverage``   1 s           1 s
whole run           1,595 s       3,856 s
==================  ============  ============

The two-core run is within the 100 minutes of section 10.5. Neither revision
was run on all 8 cores, and section 10.1 gives such a run of the earlier
revision 9efb02f.

In the run of e23f9cc ``make coverage`` measured 99.5 % of the lines and
98.6 % of the branches of ``rtl/``, against 90 % required, and all 43
required cover points were hit. Three port cover points of the plan are
waived at the top level, with their reasons in
``dv/coverage/plan_points.txt``. ``make formal`` passed every proof task, and
``make mutants`` passed all 30 rows, two of them waived (*Wryneck-PF
Mutants*, section 4).

Revision b01d27b, with the trigger queue and key-list slot changes, was run
the same way, with the six-core run on cores 2 to 7 and the two-core run on
cores 0 and 1. A synthesis of ``wry_combine`` shared core 7 with the six-core
run for its whole length. The two runs started their package installs at
the same moment, and the two-core run found the package lock taken, so it ran
without ``ccache`` and compiled every copy of the mutant run from nothing.
In the six-core run ``make lint`` passed in 32 s, ``make elab`` in 49 s,
``make test`` in 2,123 s (192 passed, 0 failed) and ``make formal`` in 1,318
s. Its ``make mutants`` was stopped after about 50 minutes, with 20 of the
rows done and each as the table expects, so that ``make test-all`` could use
the cores, and its ``make coverage`` did not run. Neither figure is a run on
all 8 cores of an otherwise idle machine. The two-core run had passed
``make lint`` (79 s), ``make elab`` (141 s) and ``make formal`` (2,287 s)
and was still running the unit targets of ``make test`` and row 22 of the 30
of ``make mutants`` after 92 minutes, when the run was stopped, so this
revision has no two-core figure. ``make test-all`` then passed on
the code of b01d27b (12 unit targets and 329 top-level runs on six builds,
6,464 s of CPU in the top-level runs), and ``make coverage`` on its
full-build runs measured 99.5 % of the lines and 98.5 % of the branches of
``rtl/`` and hit all 43 required cover points.

11.2 Workload figures
---------------------

The sheds of the workload runs and their coverage before the request queue
kept its last entry for predicts (datasheet section 4.2) are listed below,
beside the present coverage. Sheds count predicts and trainings of both
kinds. The figures are over whole runs, except for the window (passes 9 to
16) of the ``perf_listwalk`` walk and of ``listwalk_k4_l4``. ``cold_start``
and ``listwalk_k4_l4`` run under ``make test-all`` only. The ``cold_start``
figures come from a run of the same harness, and those of
``listwalk_k4_l4`` from its line of the test list on the harness of revision
c4076d2 (section 10.11). The earlier coverage figures are those of sections
10.6, 10.9 and 10.11.

=========================  ========  ========  ===============
Test                       Coverage  Sheds     Coverage before
=========================  ========  ========  ===============
``smoke_listwalk``         0.560     0         0.560
``listwalk_ctx``           0.573     0         0.573
``tree_search``            0.507     0         0.507
``hash_chain``             0.485     0         0.485
``aliased``                0.664     0         0.664
``cold_start``             0.224     11,980    0.207
``perf_listwalk`` window   0.204     231,230   0.049
``listwalk_k4_l4`` window  0.198     232,523   0.048
=========================  ========  ========  ===============

The ``perf_listwalk`` walk is bound by the 16 miss registers (datasheet
section 6.1.1). In its window the miss registers are busy 15.75 of 16 on
average. Predicts hold 57.8 and trainings 6.6 register-cycles per access,
and predicts of false filter members take about 30 of them. Of the issued
predicts, 99.6 % miss the metadata cache. The bound of datasheet section
6.1.1 allows a coverage of about 0.23 on this walk, and the measured 0.204
is 0.89 of it. The request queue holds 6.8 of its 8 entries on average in
the window, while in the burst leg of ``perf_throughput`` its peak per burst
stays at 6 or below and nothing is shed. These figures come from the
``meter`` lines that every perf run prints.

11.3 Cold walks bound by metadata reads
---------------------------------------

On cold walks with rows off chip, the last queue entry kept for predicts
sheds almost every new-key training. ``shed_slow_memory`` and
``drops_rows_off_chip`` shed 4,051 and 4,049 new-key trainings and learn
nothing in their two passes (section 10.15). They learned nothing under the
earlier rule either, while ``cold_start`` rose from 0.207 to 0.224.

The refinement proposed as case 82 of the *Design Review Record* (section
10) sheds the predict of a new key below 4 free entries as before and gives
the last entry only to predicts of member keys. It was built and measured on
a branch (*Design Review Record*, section 11). It queued 730 and 2,248
trainings on the two walks, against 18 and 523 under the present rule, but
``shed_slow_memory`` covered only 0.006 and ``drops_rows_off_chip`` 0.000.
The second pass of ``drops_rows_off_chip`` runs in sampled mode under either
rule. ``perf_listwalk``, ``perf_throughput``, ``perf_throttle``,
``cold_start`` and the other workloads kept their figures (``make top-suite
BUILD=full``). A limit of 6 free entries, and a limit of 4 with the last
entry open to new-key trainings, did no better, with a coverage of 0.004 and
0.002. A gain that small did not justify changing the PC table again, so
the rule was not adopted.

11.4 Predict sheds with entries free
------------------------------------

Datasheet section 5.2 allows a predict to be shed with entries free only
while predicts of earlier periods of full mode are outstanding, and the
ports do not show when such a predict completes. Check 6 of section 10.18
therefore accepts that shed for any access in full mode once a predict has
been queued in a period of full mode that has ended since reset. The model
accepts it ahead of a queued training whenever a sampled-mode stamp is due
and three periods of full mode have queued predicts, which is looser than
the count of outstanding predicts per stamp that the RTL keeps.
``sampled_fill`` meets this case.

A row discarded because it belongs to an earlier period of full mode has no
record and no counter. The model therefore cannot tell when a predict stops
being outstanding, and it accepts any stamp shed once three periods of full
mode have queued predicts (*Design Review Record*, section 12, case 95).

11.5 Runs of the first release candidate
----------------------------------------

The first candidate for release 1.0 was revision c945bd1, and the commits
after it up to 84f0103 change documents only. Its RTL is that of 291c095, which made the trigger wait of each queue
entry count from its push and reset the trigger live flags, and its harness
adds the STATUS, degree and batch-count checks and the matching of known
failures on their reason (*Design Review Record*, section 16).

A clean clone of revision f068d2f was run through ``.ci/run`` with an empty
home folder on all 8 cores, with nothing else running on the machine. Its
RTL, flow and CI scripts are those of c945bd1, and its harness and test list
are those before the checks named above. The steps are listed below with
their wall and CPU times.

==================  =========  ===========  =====================================
Step                Wall time  CPU time     Result
==================  =========  ===========  =====================================
``make lint``       26 s       148 s        pass
``make elab``       38 s       224 s        pass
``make test``       1,472 s    5,980 s      192 passed, 0 failed
``make formal``     1,126 s    973 s        every task passed
``make mutants``    1,171 s    3,078 s      30 rows as the table expects
``make coverage``   2 s        2 s          99.5 % of lines, 98.5 % of
                                            branches, 43 of 43 points
whole run           1,542 s                 pass
==================  =========  ===========  =====================================

The full-build runner now keeps four run slots of its own, so the 68
full-build runs took 918 s, against 1,980 s in the six-core run of b01d27b,
where they waited for tokens of the jobserver and ran one at a time for most
of the run. The mutants ran with four jobs in 1,171 s.

A clean clone of c945bd1 was run the same way under ``taskset -c 0,1``,
with the whole-top synthesis and ``make test-all`` held to the other six
cores, and passed in 4,982 s, within the 100 minutes of section 10.5. Its
steps are listed below.

==================  =========  ===========  =====================================
Step                Wall time  CPU time     Result
==================  =========  ===========  =====================================
``make lint``       77 s       154 s        pass
``make elab``       111 s      214 s        pass
``make test``       4,788 s    5,733 s      192 passed, 0 failed
``make formal``     2,445 s    1,007 s      every task passed
``make mutants``    3,939 s    2,775 s      30 rows as the table expects
``make coverage``   2 s        2 s          99.5 % of lines, 98.5 % of
                                            branches, 43 of 43 points
whole run           4,982 s                 pass
==================  =========  ===========  =====================================

``make test-all`` passed on a copy of c945bd1 (12 unit targets and 329
top-level runs on six builds, 5,684 s of CPU in the top-level runs), run on
six cores at a lower priority beside the whole-top synthesis. Its figures
are those of the README results and workload tables, and they equal those of
the eight-core CI run above. ``make coverage`` on its 70 full-build runs
measured 99.5 % of the lines and 98.5 % of the branches of ``rtl/`` and hit
all 43 required cover points.

``make model`` passed on c945bd1 in 128 s of wall time, with 270,094 states
for ``mdc_mem`` in 20 s and 1,782,342 states for ``mdc_pipe`` in 67 s, while
the machine ran the whole-top synthesis and the two-core CI run at a load
average near 16.

11.6 Runs of the release candidate
----------------------------------

The candidate for release 1.0 is now revision b001c76. Its RTL is that of
f37eddb, which changes the stream write and read paths of ``wry_combine``
for timing (*Wryneck-PF Synthesis and Timing*, section 6.10), and its harness
adds check 15 of section 10.18 and the measurement of every key event in
``perf_latency`` (section 8, target 2). Before the candidate was named,
``make unit-combine`` and twelve full-build tests that reach the stream
(``smoke_listwalk``, ``slot_one_row``, ``batch_one_rate``,
``batch_one_rate_l4``, ``method_rewrite``, ``aliased``, ``listwalk_ctx``,
``rows_same_set``, ``replay_slow_fill``, ``sampled_fill``,
``clear_in_flight`` and ``perf_latency``) passed on the changed RTL.

``make test-all`` passed on a clean clone of b001c76 on four cores beside
the two-core CI run, with 12 unit targets and 329 top-level runs on six
builds, none failed, in 28 minutes of wall time and 4,368 s of CPU in the
top-level runs. Its figures are those of the README results and workload
tables and equal those of section 11.5 to the last digit. ``perf_latency``
measured 256 key events, each at 12 cycles. ``make coverage`` on its 70
full-build runs measured 99.5 % of the lines and 98.5 % of the branches of
``rtl/`` and hit all 43 required cover points.

A clean clone of b001c76 was run through ``.ci/run`` with an empty home
folder under ``taskset -c 0,1``, beside ``make test-all`` on four other
cores, the gate-level test and a layout of a small unit on the last two.
It passed in 3,362 s, within the 100 minutes of section 10.5. Its steps are
listed below.

==================  =========  ===========  =====================================
Step                Wall time  CPU time     Result
==================  =========  ===========  =====================================
``make lint``       50 s       99 s         pass
``make elab``       65 s       127 s        pass
``make test``       3,240 s    3,938 s      192 passed, 0 failed
``make formal``     1,510 s    598 s        every task passed
``make mutants``    2,739 s    1,907 s      30 rows as the table expects
``make coverage``   1 s        1 s          99.5 % of lines, 98.5 % of
                                            branches, 43 of 43 points
whole run           3,362 s                 pass
==================  =========  ===========  =====================================

A clean clone of b001c76 was then run through ``.ci/run`` with an empty home
folder on all 8 cores, with the running layout of a small unit stopped
for the whole run and nothing else running. It passed in 914 s, within the
30 minutes of section 10.5. Its steps are listed below.

==================  =========  ===========  =====================================
Step                Wall time  CPU time     Result
==================  =========  ===========  =====================================
``make lint``       17 s       92 s         pass
``make elab``       18 s       113 s        pass
``make test``       876 s      4,108 s      192 passed, 0 failed
``make formal``     610 s      522 s        every task passed
``make mutants``    704 s      1,850 s      30 rows as the table expects
``make coverage``   1 s        1 s          99.5 % of lines, 98.5 % of
                                            branches, 43 of 43 points
whole run           914 s                   pass
==================  =========  ===========  =====================================

The eight-core run took 914 s against 1,542 s for f068d2f in section 11.5.
Both ran on an idle machine, and the test step alone fell from 1,472 s to
876 s. The cause was not measured.

``make model`` passed on d93a65b, whose model files are those of b001c76, in
111 s of wall time, with 270,094 states for ``mdc_mem`` in 24 s and
1,782,342 states for ``mdc_pipe`` in 62 s, beside the whole-top synthesis.

The two tests that could not fail were each run against a deliberate test
fault on a copy of the tree outside the repository. With bit 2 of
``obs_req_o`` tied low at the port, ``batch_one_rate`` fails at cycle 222 on
check 15. With one more stage between the queue and the prefetch port of
``wry_pfq`` (the same-cycle paths of an enqueued line and of a probe miss
into the port register removed), ``perf_latency`` fails the 12-cycle target
at 13 cycles on all 256 events, with the model in step.

