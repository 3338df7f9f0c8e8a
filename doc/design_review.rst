=====================
Design Review Record
=====================

1. Scope
========

The plan was reviewed before design work by reviewers who had no part in it
and worked from the requirements and the plan alone. They worked concrete
cases through it and reported only faults they could show. A second reading of
the plan and the requirements added the cases of section 3. Every fault is
kept here with its fix and the test or run that covers it. The column
*Covered by* names a make target and test. Where that test does not yet exist
or does not yet pass, the row says so, and the fault is also listed among the
known issues in the README.

2. Findings on the plan
=======================

The findings of the first review are listed below.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
1    A list walk misses on every key, trainings   hang      Admission only with the MSHR, replay and     ``make model`` (pipeline model, liveness);
     wait behind fills, the replay queue fills,             writeback slots reserved. Fills, replays,    ``make unit-mdc`` replay-full case; top
     and the fills wait behind the stalled                  write responses and walker steps enter       ``replay_slow_fill``
     lookup pipeline.                                       through a priority input ahead of admission.
2    A cleared filter bank keeps its bits, so a   accuracy  A masked insertion into an invalid word      ``make unit-keyflt`` across two rotations
     masked insertion into an invalid word                  writes the whole word, and insertions are    with a line hashing into a word filled
     revives them and every line becomes a key.             forwarded to queries of the same word.       before the clear
3    A key sampled again as new is allocated      learning  Blank allocation removed. Every key reads    not yet written: list walk with a rotation
     blank and its eviction overwrites the                  its row, and only a new key may take over    period shorter than a pass, rows checked
     trained row.                                           a row of another key.                        against the reference model
4    PC A trains key K while PC B's predict of K  data      Every data-array read of a row held in the   ``make unit-mdc`` predict after training;
     reads the array before the write lands.                row update takes the update or waits.        top ``shared_key``

5    Pruning before thinning deletes the          learning  Thin first, prune only a position still      ``make unit-rowupd`` directed case of
     strongest successor at a full position.                over the limit.                              exactly this row
6    Events in the skid buffer dirty rows after   data      The partition is fenced from the command     top ``flush_invalidate``; ``make unit-mdc``
     the flush walker passed their set.                     on, its requests are discarded at            ``flush_under_traffic``
                                                            admission and at the fill input, and the
                                                            walk starts once none remain upstream.
7    Gating the issue queue in sampled mode       hang      Credits, probe tracking and every input      top ``perf_throttle`` (fails on the access
     loses credits and probe answers.                       driven during sampled mode stay on the       cut only, see known issues)
                                                            free clock; the queue clock stops only
                                                            when no probe is outstanding.
8    Five PCs thrashing one set wrap the          invariant Requests carry the key line and access       ``make unit-combine`` stale after 16
     generation number during one fill, and a               index; a row merges only if the entry's      reallocations; top ``pc_set_thrash``
     row merges into another PC's stream.                   key list still holds that key.
9    A compare-exchange network for 24            timing    Comparison-matrix sorter: pairwise compares  ``make synth DESIGN=wry_rank``, 1,109 ps
     candidates needs 10 to 15 cycles.                      in one stage, win count and placement in
                                                            the next.
10   The latency ledger came to 15 cycles.        target    Ranking pools from the merge output by       top ``perf_latency``, 12 cycles
                                                            bypass, the cut moves to the stream write
                                                            path, and the ledger is 12 cycles with the
                                                            probe answered in the next cycle.
11   False filter members push row accesses to    target    A member key whose row is empty or belongs   top ``perf_listwalk``, 0.049 accesses
     1.02 to 1.32 per event.                                to another key never trains it.
12   Decay inside the measured window rewrites    target    Rotation count 8,192 by default and a decay  top ``perf_listwalk``, 0.036 of demand bytes
     every row, so DRAM reads approach 40%.                 epoch of 2^20 events by default.
13   The memory list omitted 31 register-file     area      Tags, PC history and stream counted in the   ``make synth`` per unit; whole top not run
     macros.                                                memory plan.
14   Reset with AXI writes pending cuts a burst.  data      The reset is the AXI port's ARESETn and the  top ``reset_axi_writes``
                                                            subordinate must be reset with the block.
15   Credits and probe timing change outcomes     test      The issue queue's drops are observation      top ``slow_ports`` in lockstep
     outside the named points.                              points, and batches are compared at the
                                                            ranking output.
==== ============================================ ========= ============================================ ==========================================

3. Cases from the second reading
================================

The cases below held for the plan. Each fix is now part of the specification.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
16   A member key's row decays to zero, the tag   learning  Emptiness of a member key's row is judged    ``make unit-rowupd`` and ``make unit-model``
     check treats it as empty, and the key never            on the stored row before decay.              decayed-to-zero case
     trains it again.
17   A training after one decay step restores     learning  A row is written when it differs from the    ``make unit-rowupd`` and ``make unit-model``
     the stored confidences, is skipped as                  stored row in any bit, the epoch field       restore-after-decay case
     unchanged, and the row never grows.                    included.
18   Probe answers and credits pending at a       data      The L2's prefetch and probe logic must be    top ``reset_mid_traffic``, L2 model
     block reset are taken as new ones.                     reset with the block, and answers or         outstanding
                                                            credits seen in reset are ignored.
19   A re-enabled partition with a zeroed table   learning  Both filter banks are cleared when a         ``make unit-keyflt`` clear case; top
     keeps its keys as members, so every training           partition is enabled and when an             ``flush_invalidate``
     is discarded.                                          invalidate completes.
20   Gated combine and rank pipelines resume      invariant Sampled-mode entry discards merges and        ``make unit-combine`` sampled discard
     after sampled mode with merges for a                   batches in flight, and their clocks stop
     reallocated PC entry.                                  only once both pipelines are empty.
==== ============================================ ========= ============================================ ==========================================

4. Cases from the protocol models
=================================

Model checking of the metadata ordering (``make model``) found the cases
below in the plan as written. Each fix is stated in section 6.1 of the
interface datasheet and kept by the cache design.

==== ============================================ ======== ============================================ ==========================================
No.  Failing case                                 Severity Fix                                          Covered by
==== ============================================ ======== ============================================ ==========================================
21   A predict joins a fill behind a held         data     Only the allocating request and predicts     ``make model``; ``make unit-mdc`` repeated
     training and is answered with the row                 ahead of any training take the fill data,    training during a fill
     before that training.                                 later requests are replayed in order.
22   Three predicts of one row overflow the       hang     Covered by the replay rule of case 21.       ``make model``
     waiter places of one miss register.
23   A request is admitted between a fill and     data     A request whose row has a replay pending     ``make model``; ``make unit-mdc`` random
     its replay and reads the row first.                   waits behind it.                             runs with hot rows
24   Two trainings of one row hit on              data     The row update also forwards the result      ``make model``; ``make unit-rowupd``
     consecutive cycles and the first is lost.             being written, not only the one in flight.   back-to-back slots
25   A metadata prefetch overtakes a held         data     Covered by the rule of case 23; the          ``make model``
     training and fills an older version.                  prefetch is dropped.
26   A row is evicted between its fill and its    data     A row with a request waiting is never a      ``make model``; ``make unit-mdc`` replay-full
     replays, so the replay misses again.                  victim and is skipped by the walker.         case
==== ============================================ ======== ============================================ ==========================================
