=====================
Design Review Record
=====================

1. Scope
========

The plan was reviewed before design work by reviewers who had no part in it
and worked from the requirements and the plan alone. They worked concrete
cases through it and reported only faults they could show. A second reading of
the plan and the requirements added the cases of section 3. Every fault is
kept here with its fix and the test or run that covers it. Sections 5 and 6
keep the same record for the faults found after the first build. The column
*Covered by* names a make target and test. Where that test does not yet exist
or does not yet pass, the row says so. For sections 2 to 4 the fault is also
listed among the known issues in the README.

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

5. Findings after the first build
=================================

The first measured runs of the built design and a further reading of the
requirements against the revised plan gave the cases below. The fix of each
is now part of the specification or, for case 35, of the cache design.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
27   On a cold start every key of the first pass  target    Sampled mode samples by key class and every  top ``perf_listwalk`` fails when its
     of the reference walk is new, so the first             access still enters the history and the key  window holds sampled mode; not yet
     epoch has no match and sampled mode is                 decision (sections 4.2 and 5.2). List-walk   written: cold start of the 65,536-node,
     entered. Window sampling then trained keys             figures are counted only in full mode while  32-PC walk that expects full mode from the
     with successors taken across skipped events,           prefetching.                                 third pass
     nothing matched again, and the block stayed
     in sampled mode for all 16 passes without
     one prefetch.
28   With fixed-rate pacing a PC accessed its     test      The harness runs workloads with dependent    every generator test of ``make test``
     next line 8 to 16 cycles after the last one            timing. Fixed-rate pacing is kept for the    prints coverage, accuracy and lateness
     against a fill of 80 to 200 cycles, and the            port-rate target only.
     credits held the prefetch rate far below the
     event rate. Coverage stayed under 0.08 and
     nearly every prefetch was late.
29   The PC table stalled behind the metadata     target    A predict or member training that finds too  top ``perf_throughput`` in steady state;
     cache, so at one event per two cycles with             little queue room is shed and counted, and   see case 41 for the cold start
     rows off chip about a quarter of the events            its access still enters the history (section
     were dropped and every history had gaps.               4.2).
30   Breaking ties on the 38-bit line address     timing    Ties are broken by slot order, so a compare  ``make synth DESIGN=wry_rank``; whole-top
     made every compare of the ranking matrices             covers confidence, context and position only ``make synth`` not yet run to completion
     52 bits wide. ``wry_rank`` alone came to               (sections 4.7 and 4.8).
     228,375 cells and the whole top did not
     synthesize.
31   A shed training of a new key leaves a filter learning  New-key trainings are never shed, and a key  not yet written: every miss register busy
     member whose row was never written, and                made new in full mode is trained whatever    while new keys age, and sampled-mode entry
     every later training of it is discarded by             the mode is by then (section 4.2, step 4).   with new keys younger than H, each
     the tag check. A key made new in full mode                                                          followed by a pass that shows the key
     that reaches age H after sampled-mode entry                                                         trained
     was lost in the same way.
32   On a cold start the block left sampled mode  target    The key decision runs as in full mode in     not yet written: the cold-start test of
     on the second pass and fell back into it,              every mode, entry needs two low epochs       case 27 checks ``obs_sampled_o`` from the
     because the half of the first pass learned             running, and the epoch after an exit is not  third pass
     in sampled mode looked new again.                      low (sections 5.1 and 5.2).
33   If the sparsity counter waited for an        target    The counter resets at every S-th access      top ``perf_throttle`` (fails, see case 36)
     in-class line in sampled mode, keys came               whatever the mode, and a sampled training
     every 11 accesses and the data-array cut was           costs no more data-array accesses than a
     2.7 to 4 times.                                        full-mode one.
34   Tie order among equal candidates follows     test      The model takes merge order, the first       top random runs in lockstep with memory
     merge order, and the mode decision reads               access under a new mode (``obs_acc``) and    latency from 40 to 400 cycles
     trainings that finish after their fills, so            the queue flush on entry from the            (``slow_ports``, ``random_lines``); see
     correct RTL diverged from the model under              observation outputs.                         case 44
     random memory latency.
35   Two loaded filter banks give a false-member  target    The key tag and a no-live-entry flag are     top ``perf_listwalk`` in full mode
     rate of about 0.2 to 0.3, which pushes the             held per way in the cache tag array, so the
     full-mode walk to 1.1 to 1.2 row accesses              predict and training of a false member are
     per event and the metadata DRAM bytes                  settled without a data read. The DRAM figure
     towards 40%.                                           stays a measured risk.
==== ============================================ ========= ============================================ ==========================================

6. Findings on the revised specification
========================================

The revised sections 2.7, 3, 4, 5, 6 and 7 of the interface datasheet were
read against the requirements, without the RTL. The cases below fail as
written. Cases 36 and 39 were worked with a short script of the key decision,
the filter, the training tag check and the epoch rules of the specification
(not part of the repository), on the 65,536-node, 32-PC walk and on
uncorrelated lines. It counts 3 data-array accesses per new-key training and
one fill per false member, and leaves out timing, prefetch feedback and the
accuracy rule. The other cases were worked by hand. These cases are not yet
in the known issues of the README.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
36   The sample class and the filter word hash    target    Take the class from every other 3-bit group, not yet written: ``make unit-keyflt`` case
     are linearly dependent. The XOR of the three           ``L[2:0] ^ L[8:6] ^ L[14:12] ^ L[20:18] ^    that in-class lines reach every filter
     3-bit groups of the filter word equals the             L[26:24] ^ L[32:30]``. Over GF(2) it is      word; top ``perf_throttle``
     class XOR {n, p}, so in-class lines of one             independent of all 27 filter hash bits with
     partition and NS reach only 64 of the 512              p and n fixed. The same script then gave 359
     words. In sampled mode every insertion goes            false members per epoch and a cut of 9.0.
     to those words. A script of the key decision
     and filter rules gave, after ten sampled
     epochs of uncorrelated lines, 1,377 in-class
     false members per epoch, each costing a
     fill, and a data-array cut of 6.6.
37   Section 5.2 states that data-array accesses  test      State the cut for lines spread evenly over   top ``perf_throttle``
     fall at least eightfold on any trace. A                the eight classes and drop "any trace". The
     sampled training costs as much as a                    requirement names an uncorrelated trace,
     full-mode key, so the cut is the ratio of              which ``perf_throttle`` uses.
     requesting keys, which is 8 only when lines
     spread evenly over the classes. A trace
     whose lines all fall in class 0 (for
     example, every 3-bit group of ``L``
     cancelled by another) is not cut at all.
38   A new key can still lose its training in two learning  On reallocation, a new key younger than H    not yet written: top ``pc_set_thrash``
     ways. PC A makes K new at index i and its              issues its training with the successors      with rows checked against the model over a
     entry is reallocated at i + 2 by a fifth PC            recorded so far. A flush completion clears   second pass, and a flush with new keys in
     of the set, which empties the history. A               the key filter as an invalidate completion   the skid buffer followed by a pass that
     flush command arrives while the accesses at            does.                                        shows them trained
     i and i + H are both in the skid buffer, so
     the training is discarded by the fence, and
     a flush leaves the filter as it is. K then
     stays a member with an untrained row, and on
     a stable walk no insertion ever rotates it
     out.
39   A walk is learned, then uncorrelated lines   target    The two-low rule meets the entry target only not yet written: ``phase`` run with the
     start 8,192 events into epoch E. E has a               for a change on an epoch boundary, as in     change 8,192 events into an epoch after a
     match rate near 0.5 and is not low. E + 1              ``perf_throttle`` from reset. It is listed   learned walk, checking ``obs_sampled_o``
     and E + 2 are low, so sampled mode is                  among the known issues as a missed target,
     entered 40,960 events (2.5 epochs) after the           with this reason. A single low epoch once
     change. Epoch E is low only when more than             the block has left sampled mode after reset
     7/8 of it is uncorrelated, so the delay                would re-enter on the second pass (the last
     reaches almost 2 7/8 epochs against the two            quarter of pass 2 gave 0.108 to 0.123 in the
     required.                                              same script).
40   Shedding starts when "a few entries are      test      Give the depth of the queue to the metadata  not yet written: lockstep check of the
     still free", and the only legality check is            cache and the reserve kept for new-key       shed condition on ``perf_throughput``, and
     that predicts and member trainings alone are           trainings, report the free count in          a mutant that sheds unconditionally must
     shed. RTL that sheds every member request              ``obs_acc``, and let the model check that a  be caught
     never trains a member row and still passes             request is shed only below the reserve.
     every lockstep run.
41   Cold start at one event per two cycles with  test      Drops with rows off chip are allowed by the  top ``perf_throughput`` in steady state;
     rows off chip. Every key is new, so a                  requirement. The cover of case 29 applies    not yet written: cold start at one event
     new-key training arrives every 8 cycles and            once the keys are members, and cold-start    per two cycles reporting ``EV_DROP_FULL``
     none may be shed. Each needs a fill and                drops are checked against ``obs_drop_o`` and
     leaves a dirty row. Eight writes at a mean             the accounting.
     latency of 220 cycles retire one per 27.5
     cycles, so the PC table waits and about 70%
     of the events of the first pass are dropped.
     The cover of case 29 cannot pass there.
42   Key K is its own successor (``selfloop``). K data      The key tag and no-live flag compare takes   top ``self_successor`` at one event per
     is new at index i and a member at i + 1, so            the values of a row held in ``wry_rowupd``   cycle in lockstep; not yet written: ``make
     its trainings T1 and T2 reach the cache on             or being written, as the data path does      unit-mdc`` with both trainings on
     consecutive cycles. T2's key-tag compare               (section 6.1), or sends such a row to the    consecutive cycles, a predict from a
     reads the tag array before T1 has written              data path.                                   second PC, and a row emptied by a prune
     tag t(K) over the old row, and T2 is settled
     as discarded. By section 4.6 it must see
     T1's row and be written. A predict of K from
     a second PC right after T1 gives a tag miss
     in the same way, and a prune that empties a
     row at H 1 leaves the no-live flag wrong for
     the next member training.
43   Section 4.7 stores the stream in the active  test      The stream is stored in the active ordering  not yet written: ``make unit-combine`` and
     ordering only when more than 24 candidates             after every merge, whatever its count.       ``make unit-rank`` case of this stream;
     remain. Stream X (position 1, confidence 1,                                                         top ``listwalk_ctx``
     context 1). Row R1 adds Y (1, 2). Row R2
     adds 2 to X and 1 to Y, so both are (3, 2)
     at position 1. With k 1 and l 1 the batch is
     X if slots keep merge order, but Y if the
     stream was sorted after R1.
44   Slot order follows the order of merges of    test      Section 7 names the order of ``obs_merge``   top ``slow_ports`` and ``random_lines`` in
     one PC, but section 7 names only the age of            records of one PC entry as a decision, and   lockstep
     each merge. PC A keys K1 (index 10, a miss)            the records come in merge order.
     and K2 (index 12, a hit) can both merge at A
     = 14 in either order, and their new
     candidates then break ties differently.
45   A flush is walking partition P with dirty    hang      From the error on, the flush drops its       top ``bus_error_write``; not yet written:
     rows left when a write of P returns SLVERR.            remaining dirty rows as an invalidate does,  SLVERR on the first writeback of a flush
     Section 6.3 forbids further writes of P,               counts them in ``WB_DISCARD`` and completes, with eight dirty rows left, checking
     section 6.4 holds the error invalidate until           and the error invalidate follows.            ``WALK_DONE``
     the flush completes, and the flush completes
     only when every dirty row is written back.
     The walker waits on a write it may not issue
     and the command never completes.
46   ``AWVALID`` for a row of P is raised at      protocol  A write whose ``AWVALID`` was raised before  not yet written: invalidate written while
     cycle t - 1 and held by the subordinate, and           that cycle counts as issued and completes.   an AW of the partition is held by
     an invalidate of P is written at t. AXI                                                             backpressure, with the AXI stability
     requires the valid to stay until the                                                                assertions on
     handshake, but section 6.2 issues no write
     of P from t + 1. The same holds for the
     bus-error rule of 6.3.
==== ============================================ ========= ============================================ ==========================================

The cases below were worked and held:

* From reset the reference walk enters sampled mode at the end of epoch 2,
  leaves it at the end of epoch 5 with a match rate near 0.99, and stays in
  full mode from the third pass. At most one epoch of the second pass falls
  near or below the match threshold (0.108 to 0.126 over seven seeds).
* Uncorrelated lines from reset enter sampled mode at the end of epoch 2.
* A member key made in full mode whose training falls after sampled-mode
  entry trains only when its line is in the class, and its predict row is
  discarded. A new key made in full mode trains in either mode.
* A new-key training waits only for queue room, which returns with every
  fill and write response, so no wait is unbounded. A shed predict of a new
  key loses a merge and no learning.
* The key tag compare of a new key whose tag differs, a member whose stored
  row has no live entry, and a training that meets an outstanding fill
  (replayed after the fill is installed) give the outcomes of section 4.6.
* The cut to 24 and the batch are unique with ties by slot order, and a line
  pooled at several positions takes the slot of its nearest copy.
* An invalidate with writebacks buffered, issued, or with evictions in
  flight drops the unissued rows and completes the issued ones.
