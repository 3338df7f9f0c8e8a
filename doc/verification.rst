=================================
Wryneck-PF Top-Level Verification
=================================

1. Testbench
============

The top-level testbench is a C++ program on Verilator that drives every port
of ``wry_top`` from its own port models and runs the transaction-level
reference model in lockstep. It is built once per build option, with the
parameters of that build, with assertions on (``--assert``) and with
``--x-assign unique`` and ``--x-initial unique``. Every run starts from a
random initial state (``+verilator+rand+reset+2``) on a seed fixed by the
command line, so a failing run repeats exactly.

The testbench is independent of the RTL. It is written from the interface
specification, and the packed port layouts follow the shared package.

The components are listed below.

=================  ==================================================
Component          Function
=================  ==================================================
Trace generators   demand access streams with known structure (2)
L2 model           tag-only 2 MB L2 that turns demands into events and
                   serves the prefetch, credit and probe ports (3.1)
AXI memory model   metadata DRAM with random timing and protocol
                   checks (3.2)
APB driver         register programming and PMU reads (3.3)
Lockstep adapter   passes every event and observation record to the
                   reference model in order (4.1)
Tests              generator runs, directed tests and perf tests (5)
Runner             runs the test list of a build and prints one line
                   per test (7)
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

``make tb`` builds ``obj_dir/wry_tb`` for the build selected by ``BUILD``,
and the binary is rebuilt when ``BUILD`` changes. A typical run is shown
below.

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
``--pace SPEC``             event pacing (2.2)
``--axi-lat MIN:MAX``       memory latency, 40 to 400 cycles by default
``--axi-err KIND:N``        answer the Nth read or write with SLVERR
``--probe-lat N``           probe answer latency, 1 (the next cycle) by
                            default
``--model on|auto|off``     lockstep with the reference model, which
                            ``on`` requires to be linked
``--window N``              passes counted as steady state, 8 by default
``--watchdog N``            cycles without progress that fail a run
``--keep-going``            record a failing design assertion and run on
==========================  ===============================================

A run prints the port counts, the cover points of section 6, the figures of
section 8, the first divergence from the model and a closing line
``result PASS`` or ``result FAIL`` with the first failure. The exit status is
zero only for a pass.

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
``phase``       count, then as ``listwalk``      ``count`` uncorrelated lines,
                                                 then a list walk
==============  ===============================  ===============================

Every generator also takes ``part``, ``parts`` (PCs spread over partitions)
and ``ns``. The ``alias`` pattern follows the aliased micro-benchmark of
*Exploiting Historical Context in Irregular Data Prefetching*, section 8.1.

2.2 Pacing
----------

Events are offered at the pace below. The L2 never stalls, so an event that
finds ``ev_ready_o`` low is held and the run fails.

===================  ====================================================
Pace                 Offer
===================  ====================================================
``every:N``          one event every N cycles (``every:2`` by default)
``burst:N:GAP``      N events on consecutive cycles, then GAP idle cycles
``random:P``         an event in a cycle with probability P
===================  ====================================================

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
pulse, at most one per cycle. A prefetch of a line already present is counted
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
A write is applied to the memory only once all four beats have arrived. A
reset of the block abandons every transaction in flight, and a write cut by
reset is never applied. A chosen read or write can be answered with SLVERR.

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
no read of a row with its write outstanding    interface 2.4, invariant two
valid held with stable payload until ready     AXI4
=============================================  ================================

3.3 APB driver
--------------

The driver makes APB4 transfers of a setup and an access phase. It programs
the four partitions (bases 4 GB apart, size 18 unless given), ``METHOD``,
``FILTER``, ``EPOCH_LEN``, ``DECAY``, ``ISSUE`` and ``CTRL`` from the command
line, and reads ``STATUS``, ``IRQ_STATUS`` and the 48 PMU counters. Every
write is mirrored to the model, which says whether the write must be refused,
and the answer on ``pslverr_o`` is compared with it.

4. Checks
=========

4.1 Lockstep with the model
---------------------------

The model takes the cycles in the order below.

1. Each event accepted two cycles earlier, with its drop flag from
   ``obs_drop_o``, and ``obs_sampled_o`` and ``obs_part_off_o`` of its
   acceptance cycle. Register
   writes, bus errors and walk completions are placed among the events by
   the edge at which they happened.
2. The observation records of the cycle (``obs_upd``, ``obs_merge``,
   ``obs_batch``, ``obs_pf``).
3. Changes of ``obs_sampled_o`` and ``obs_degree_o``.
4. Register writes, walk completions, bus errors and rows written on AXI.

Each record is checked for legality and compared with the model. Batches are
compared line by line, the prefetch outcomes against the model's batches less
the drops it has checked, and every row written to memory against the row the
model holds after the trainings reported so far. The first divergence stops
the run and is printed with the batch or row concerned.

Two batches can carry one ``seq`` (a trigger batch of a key access and the
merge batch of the same key), so ``obs_pf`` records are matched to the lines
in the order the batches appeared, each to the first copy whose outcome is
legal. The lines counted by ``obs_pfdrop_count_o`` are the last lines of the
batch of the same cycle and get no ``obs_pf`` record. Such a loss is legal
only when the lines still waiting for an outcome and the kept lines fill the
32-line input buffer, allowing one line to leave in the same cycle.

The model judges sampled mode for predicts and the batch counter by
``obs_sampled_o`` of the cycle in which it takes the access. The PC table
may meet the change of mode a few accesses earlier or later, because
accesses wait in the skid buffer, so ``PREDICTS`` may fall short of the model
by the predicts discarded at entry into sampled mode. A trigger batch may pool
before or after any of the merges at its own access count.

Rule 3 of the event intake is taken from the bit of ``obs_part_off_o`` for
the event's partition in its handshake cycle. The bit may differ from the
model's own view of ``CTRL.ENABLE``, ``PART_CFG.ENABLE`` and the fence only
up to 8 cycles after the last ``CTRL``, ``CMD`` or ``PART_CFG`` write or bus
error response of that partition. A later difference is a divergence.

4.2 Port checks
---------------

The testbench makes the checks below on its own, whether the model is linked
or not.

=================================================  ============================
Check                                              When
=================================================  ============================
``ev_ready_o`` high whenever out of reset          every cycle
outputs quiet and APB answering ``pslverr`` with   every cycle in reset
zero data while in reset (interface 1.1)
``pf_valid_o`` only while a credit is held,        every cycle
counted from ``ISSUE.CREDITS`` and the pulses
every prefetch transfer matches the next           every transfer, within 64
``obs_pf`` record with outcome issued              cycles
at most four probes outstanding, probe request     every cycle
held until accepted, none without the probe
``obs_drop_o`` only two cycles after an event      every cycle
no assertion of the design fails                   every cycle
progress within the watchdog limit                 every cycle
=================================================  ============================

4.3 End of run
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
``EV_FEEDBACK``, ``PF_UNUSED``         type 2 events
``PF_USEFUL``, ``PF_LATE``             type 1 events, and those with ``late``
``PF_ISSUED``                          prefetch transfers
``FILLS``, ``DRAM_READ_BYTES``         read transactions, 64 bytes each
``WRITEBACKS``, ``DRAM_WRITE_BYTES``   write transactions, 64 bytes each
``BUS_ERRORS``                         error responses
``MODE_CHANGES``                       changes of ``obs_sampled_o``
=====================================  ======================================

A read or write answered with an error may or may not count as a row read or
written, so those four counters may fall short of the transaction count by the
number of error responses.

The accounting invariant is checked with nothing in flight: ``EV_ACCEPTED``
equals the sum of ``EV_TRAINED``, ``EV_FEEDBACK``, the four filter counters
and ``EV_DROP_FULL``.

4.4 Failures
------------

A protocol violation, an assertion, a divergence from the model, the watchdog
or a time-out stops the run. Other failures are recorded and the run goes on,
so that one run reports every wrong counter. A run that needs the model fails
with ``model: not linked`` when the harness was built without it. The
harness is built without the model only when the model sources do not
compile, and the build says so.

5. Tests
========

The test list holds one test per line, with its suite, the builds it runs on,
a time limit and its arguments. The smoke suite runs on every build, and the
main suite on the build under test. Every test uses a fixed seed. The tests
are listed below.

=====================  =======  ==================================================
Test                   Suite    Purpose
=====================  =======  ==================================================
smoke_listwalk         smoke    list walk of 4 PCs in lockstep
smoke_interleave       smoke    8 PCs in round robin, bursts of 32
listwalk_ctx           main     list walk, context-then-confidence ordering
tree_search            main     binary search tree
hash_chain             main     hash chains on two PCs
aliased                main     aliased stream at H 8
random_lines           main     uncorrelated lines, every key new
params_k4_l4           main     k 4, l 4, H 6, S 2
no_probe_ctrl          main     probe and metadata prefetch off in ``CTRL``
slow_ports             main     2 credits, staleness 8, slow probe answers and
                                ready
self_successor         main     a key that is its own successor, S 1
replay_slow_fill       main     repeated training of rows whose fill is
                                outstanding, 400-cycle memory
shared_key             main     two PCs sharing a key, training and predict of
                                one row on consecutive cycles
pc_set_thrash          main     five PCs on one PC-table set with slow fills
reset_mid_traffic      main     reset in traffic, event and APB access in the
                                first cycle after reset, credits and probe
                                answers in reset ignored
reset_axi_writes       main     reset with an AXI write missing beats, the row
                                left unchanged in DRAM
bus_error_read         main     SLVERR on a read: partition disabled, interrupt,
                                invalidate, re-enable
bus_error_write        main     SLVERR on a write, as above
flush_invalidate       main     flush then invalidate of a partition with its
                                traffic in flight, every DRAM row of the
                                partition compared with the model after each
registers              main     reset values, ``pslverr`` on unmapped addresses
                                and read-only registers, legal ranges, base and
                                size refused while enabled
perf_throughput        main     target 1 (section 8)
perf_latency           main     target 2
perf_listwalk          main     targets 3 and 4
perf_throttle          main     target 5
=====================  =======  ==================================================

Each build is tested against the model built with the same feature left out,
because the model takes the build from the harness.

6. Cover points
===============

Every run prints the port-level cover points below with their counts. A
point that stays at zero over the whole suite is a hole in the stimulus.

==========================================  ===================================
Cover point                                 Seen at
==========================================  ===================================
batch after a merge, on the access count,   ``obs_batch``
empty, of 16 lines
merge done, stale, tag miss, filled row     ``obs_merge``
merged at age above 0
training written, unchanged, discarded      ``obs_upd``
line issued, recent, queue full, probe      ``obs_pf``
hit, stale, flushed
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

Line and branch coverage of the RTL and the cover points inside the units are
not collected by this testbench.

7. Running the tests
====================

``make test`` runs the unit tests and the top-level tests. The top-level part
builds the harness for every build, runs the smoke suite on each and the main
suite on ``BUILD`` (``full`` by default). The runner prints one line per test
(``PASS``, ``FAIL``, ``XFAIL`` for a test in the known-failures list, or
``XPASS`` for a listed test that passed) and closes with ``N passed, M
failed``. It exits non-zero on any failure not listed. A crash, a time-out or
a run without its closing result line is a failure. Logs are kept per build
and test under the build folder.

The main suite on the other builds, longer list walks and other seeds are not
run in CI. They are run with ``make top-suite BUILD=<build>`` or by calling
the binary directly.

8. Targets
==========

The perf tests measure the targets of the requirements and print each figure
with the make target that ran it, as met or missed. A missed target fails its
test, and the test is then listed in the known-failures file with the figure.
The targets and their measurement are listed below.

======  ===========================================  ============================================
Target  Requirement                                  Measurement
======  ===========================================  ============================================
1       one event per cycle in bursts of 32, and     ``perf_throughput``: a 1,024-node walk of
        one per two cycles over 100,000 events,      4 PCs through a 16 KB L2, warmed for two
        no drops while rows hit on chip              passes, then 100,000 events at
                                                     ``burst:32:32`` and 100,000 at ``every:2``.
                                                     Drops counted from ``obs_drop_o`` and
                                                     ``EV_DROP_FULL``, and the predict hit rate
                                                     printed to show the rows were on chip.
2       first prefetch within 12 cycles of a key     ``perf_latency``: after three passes of a
        event whose row is on chip                   1,024-node walk, events of the fourth pass
                                                     are offered one at a time. A key event with
                                                     a predict hit (``KEYS`` and ``PREDICT_HIT``
                                                     each rose by one) counts, from its handshake
                                                     edge to the first prefetch handshake edge,
                                                     with probes answered in the next cycle. The
                                                     worst case is the figure.
3       at most 1.0 data-array row access per event  ``perf_listwalk``: 65,536 nodes, 32 PCs, 16
        at H 4, S 4 on a list walk                   passes at H 4 and S 4. ``DATA_ACCESS`` over
                                                     accepted events, counted over the last 8
                                                     passes.
4       metadata DRAM bytes under 40% of             ``perf_listwalk``: AXI read and write bytes
        demand-miss bytes                            over 64 bytes per type 0 and type 1 event,
                                                     over the last 8 passes.
5       sampled mode within two epochs, data-array   ``perf_throttle``: 98,304 uncorrelated lines,
        accesses cut at least eightfold, full mode   then a 1,024-node walk. ``DATA_ACCESS`` is
        within two epochs after correlation resumes  read every 1,024 events, and accesses per
                                                     event in full mode are set against those in
                                                     sampled mode.
======  ===========================================  ============================================

For targets 3 and 4 the whole-run figures are printed beside the steady-state
ones. Every run also prints the figures below, over the whole run and, when
the trace has more passes than the window, over the window.

=================================  ==============================================
Figure                             Definition
=================================  ==============================================
coverage                           type 1 events over type 0 and type 1 events
accuracy                           type 1 events over prefetch transfers
lateness                           type 1 events with ``late`` over type 1 events
metadata bytes per demand byte     AXI bytes read and written over 64 bytes per
                                   type 0 and type 1 event
row accesses per event             ``DATA_ACCESS`` over accepted events
=================================  ==============================================
