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
keep the same record for the faults found after the first build, section 7
for those of an independent review of the RTL, section 8 for those of the
review of shedding and new-key withholding, section 10 for those of the
review of the request queue and filter clear, section 11 for those of the
full test run, section 12 for those of the review of the modulo key rule
and the stamp shed, section 13 for those of a second review of the RTL and
of top-level probes with other seeds, and section 15 for those of the review
of the trigger queue and the key-list slot rule.

The column *Covered by* names a make target with its case, a top-level test
of ``make test`` (marked *top*), or a run outside CI such as ``make model``.
Every test named there was read to confirm that it builds the failing case.
Where no test covers a fault, or a test covers only part of it, the row says
*not covered* and gives the reason. The runs behind the column are listed in
section 14.

2. Findings on the plan
=======================

The findings of the first review are listed below.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
1    A list walk misses on every key, trainings   hang      Admission only with the MSHR, replay and     ``make model`` (``mdc_pipe`` liveness);
     wait behind fills, the replay queue fills,             writeback slots reserved. Fills, replays,    ``make unit-mdc`` case
     and the fills wait behind the stalled lookup           write responses and walker steps enter       ``replay_full_slow_fills``; top
     pipeline.                                              through a priority input ahead of admission. ``replay_slow_fill``
2    A cleared filter bank keeps its bits, so a   accuracy  A masked insertion into an invalid word      ``make unit-keyflt`` stale-word case over
     masked insertion into an invalid word                  writes the whole word, and insertions are    two rotations, and random runs against the
     revives them and every line becomes a key.             forwarded to queries of the same word.       filter model
3    A key sampled again as new is allocated      learning  Blank allocation removed. Every key reads    top ``filter_rotation`` (rotation after
     blank and its eviction overwrites the                  its row, and only a new key may take over a  512 insertions, every row compared with
     trained row.                                           row of another key.                          the model after a flush)
4    PC A trains key K while PC B's predict of K  data      Every data-array read of a row held in the   ``make unit-mdc`` case
     reads the array before the write lands.                row update takes the update or waits.        ``train_then_predict_forwarding``; top
                                                                                                         ``shared_key``
5    Pruning before thinning deletes the          learning  Thin first, prune only a position still over ``make unit-rowupd`` cases *thin before
     strongest successor at a full position.                the limit.                                   prune keeps the peak* and *prune a
                                                                                                         position over the limit*
6    Events in the skid buffer dirty rows after   data      The partition is fenced from the command on, top ``flush_invalidate``; ``make
     the flush walker passed their set.                     its requests are discarded at admission and  unit-mdc`` case ``flush_under_traffic``
                                                            at the fill input, and the walk starts once
                                                            none remain upstream.
7    Gating the issue queue in sampled mode loses hang      Credits, probe tracking and every input      top ``perf_throttle``
     credits and probe answers.                             driven during sampled mode stay on the free
                                                            clock; the queue clock stops only when no
                                                            probe is outstanding.
8    Five PCs thrashing one set wrap the          invariant Requests carry the key line and access       ``make unit-combine`` stale merge with the
     generation number during one fill, and a row           index; a row merges only if the entry's key  generation number wrapped; top
     merges into another PC's stream.                       list still holds that key.                   ``pc_set_thrash``
9    A compare-exchange network for 24 candidates timing    Comparison-matrix sorter: pairwise compares  not covered: ``make synth
     needs 10 to 15 cycles.                                 in one stage, win count and placement in the DESIGN=wry_rank`` was stopped in the
                                                            next.                                        mapping pass on the current RTL
10   The latency ledger came to 15 cycles.        target    Ranking pools from the merge output by       top ``perf_latency``
                                                            bypass, the cut moves to the stream write
                                                            path, and the ledger is 12 cycles with the
                                                            probe answered in the next cycle.
11   False filter members push row accesses to    target    A member key whose row is empty or belongs   top ``perf_listwalk``, row accesses per
     1.02 to 1.32 per event.                                to another key never trains it.              event
12   Decay inside the measured window rewrites    target    Rotation count 8,192 by default and a decay  top ``perf_listwalk``, metadata DRAM bytes
     every row, so DRAM reads approach 40%.                 epoch of 2^20 events by default.             per demand byte
13   The memory list omitted 31 register-file     area      Tags, PC history and stream counted in the   ``make synth`` of nine units lists their
     macros.                                                memory plan.                                 macros; not covered: ``wry_rank``,
                                                                                                         ``wry_combine`` and the top did not finish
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
16   A member key's row decays to zero, the tag   learning  Emptiness of a member key's row is judged on ``make unit-rowupd`` case *member key on a
     check treats it as empty, and the key never            the stored row before decay.                 row decayed to zero*; ``make unit-model``
     trains it again.                                                                                    training checks
17   A training after one decay step restores the learning  A row is written when it differs from the    ``make unit-rowupd`` case *restored
     stored confidences, is skipped as unchanged,           stored row in any bit, the epoch field       confidences with a new epoch*; ``make
     and the row never grows.                               included.                                    unit-model`` training checks
18   Probe answers and credits pending at a block data      The L2's prefetch and probe logic must be    top ``reset_mid_traffic``, with probe
     reset are taken as new ones.                           reset with the block, and answers or credits answers and credits driven during reset
                                                            seen in reset are ignored.
19   A re-enabled partition with a zeroed table   learning  Both filter banks are cleared when a         ``make unit-keyflt`` clear case; ``make
     keeps its keys as members, so every training           partition is enabled and when a flush or an  unit-csr`` enable and invalidate cases;
     is discarded.                                          invalidate completes.                        top ``flush_invalidate``
20   Gated combine and rank pipelines resume      invariant Sampled-mode entry discards merges and       ``make unit-combine`` sampled drops;
     after sampled mode with merges for a                   batches in flight, and their clocks stop     ``make unit-rank`` sampled-mode kills
     reallocated PC entry.                                  only once both pipelines are empty.
==== ============================================ ========= ============================================ ==========================================

4. Cases from the protocol models
=================================

Model checking of the metadata ordering (``make model``) found the cases
below in the plan as written. Each fix is stated in section 6.1 of the
interface datasheet and kept by the cache design.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
21   A predict joins a fill behind a held         data      Only the allocating request and predicts     ``make model``; ``make unit-mdc`` case
     training and is answered with the row before           ahead of any training take the fill data,    ``repeated_training_during_fill``
     that training.                                         later requests are replayed in order.
22   Three predicts of one row overflow the       hang      Covered by the replay rule of case 21.       ``make model``
     waiter places of one miss register.
23   A request is admitted between a fill and its data      A request whose row has a replay pending     ``make model``; ``make unit-mdc`` cases
     replay and reads the row first.                        waits behind it.                             ``random_conflicts`` and
                                                                                                         ``random_fast_memory``
24   Two trainings of one row hit on consecutive  data      The row update also forwards the result      ``make model``; ``make unit-rowupd`` case
     cycles and the first is lost.                          being written, not only the one in flight.   *back-to-back same and alternating rows*
25   A metadata prefetch overtakes a held         data      Covered by the rule of case 23; the prefetch ``make model``
     training and fills an older version.                   is dropped.
26   A row is evicted between its fill and its    data      A row with a request waiting is never a      ``make model``; ``make unit-mdc`` case
     replays, so the replay misses again.                   victim and is skipped by the walker.         ``replay_full_slow_fills``
==== ============================================ ========= ============================================ ==========================================

5. Findings after the first build
=================================

The first measured runs of the built design and a further reading of the
requirements against the revised plan gave the cases below. The fix of each
is now part of the specification or, for case 35, of the cache design.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
27   On a cold start every key of the first pass  target    Sampled mode samples by key class and every  top ``cold_start`` (65,536 nodes, 32 PCs,
     of the reference walk is new, so the first             access still enters the history and the key  full mode and prefetches from the third
     epoch has no match and sampled mode is                 decision (sections 4.2 and 5.2). List-walk   pass); top ``perf_listwalk``
     entered. Window sampling then trained keys             figures are counted only in full mode while
     with successors taken across skipped events,           prefetching.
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
     cache, so at one event per two cycles with             little queue room is shed and counted, and   the cold start is case 41
     rows off chip about a quarter of the events            its access still enters the history (section
     were dropped and every history had gaps.               4.2).
30   Breaking ties on the 38-bit line address     timing    Ties are broken by slot order, so a compare  ``make unit-model`` three-way tie case and
     made every compare of the ranking matrices             covers confidence, context and position only ``make unit-rank`` for the order; not
     52 bits wide. ``wry_rank`` alone came to               (sections 4.7 and 4.8).                      covered: timing, as ``make synth
     228,375 cells and the whole top did not                                                             DESIGN=wry_rank`` and the top did not
     synthesize.                                                                                         finish
31   A shed training of a new key leaves a filter learning  New-key trainings are never shed, and a key  top ``mshr_new_keys`` (400-cycle fills,
     member whose row was never written, and                made new in full mode is trained whatever    sampled mode entered, every new-key row
     every later training of it is discarded by             the mode is by then (section 4.2, step 4).   checked after a flush); ``make
     the tag check. A key made new in full mode                                                          unit-pctab`` stalled-queue cases
     that reaches age H after sampled-mode entry
     was lost in the same way.
32   On a cold start the block left sampled mode  target    The key decision runs as in full mode in     top ``cold_start``, no access of the third
     on the second pass and fell back into it,              every mode, entry needs two low epochs       or fourth pass in sampled mode; ``make
     because the half of the first pass learned             running, and the epoch after an exit is not  unit-thr`` low-epoch cases
     in sampled mode looked new again.                      low (sections 5.1 and 5.2).
33   If the sparsity counter waited for an        target    The counter resets at every S-th access      top ``perf_throttle``
     in-class line in sampled mode, keys came               whatever the mode, and a sampled training
     every 11 accesses and the data-array cut was           costs no more data-array accesses than a
     2.7 to 4 times.                                        full-mode one.
34   Tie order among equal candidates follows     test      The model takes merge order, the first       top ``slow_ports`` and ``random_lines`` in
     merge order, and the mode decision reads               access under a new mode (``obs_acc``) and    lockstep with memory latency from 40 to
     trainings that finish after their fills, so            the queue flush on entry from the            400 cycles; see case 44
     correct RTL diverged from the model under              observation outputs.
     random memory latency.
35   Two loaded filter banks give a false-member  target    The key tag and a no-live-entry flag are     top ``perf_listwalk`` in full mode
     rate of about 0.2 to 0.3, which pushes the             held per way in the cache tag array, so the
     full-mode walk to 1.1 to 1.2 row accesses              predict and training of a false member are
     per event and the metadata DRAM bytes                  settled without a data read.
     towards 40%.
62   A cold list walk of 16 PCs at one event per  target    A line that would become a new key is        top ``drops_rows_off_chip`` in lockstep,
     two cycles with rows off chip dropped 19,126           withheld while the new-key trainings still   no access dropped; ``make unit-pctab``
     of 32,768 accesses at the skid buffer. Every           owed and the queued requests number 4 or     held-queue and stalled-queue cases
     key is new, and its training may not be shed           more. It is not a key and is not inserted,
     and needs a fill and a writeback. At 40 to             so it can become a key on a later pass. It
     400 cycles the metadata path retired about             is reported in ``obs_acc`` and counted in
     one row per 27 cycles against one new key              ``KEYS_WITHHELD`` (section 4.2).
     per 8 cycles, so the request queue filled
     and the PC table waited, as case 41 foresaw.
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
accuracy rule. The other cases were worked by hand. The fixes of cases 36,
37 and 42 to 46 are now in the specification or in the cache design. Cases
38, 40 and 41 remain open, and case 39 is accepted as a missed target.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
36   The sample class and the filter word hash    target    The class is taken from every other 3-bit    top ``perf_throttle`` (data-array cut);
     are linearly dependent. The XOR of the three           group, ``L[2:0] ^ L[8:6] ^ L[14:12] ^        ``make unit-model`` class checks. Not
     3-bit groups of the filter word equals the             L[20:18] ^ L[26:24] ^ L[32:30]`` (section    covered: no test shows that in-class lines
     class XOR {n, p}, so in-class lines of one             4.1). Over GF(2) it is independent of all 27 reach every filter word.
     partition and NS reach only 64 of the 512              filter hash bits with p and n fixed. The
     words. In sampled mode every insertion goes            same script then gave 359 false members per
     to those words. A script of the key decision           epoch and a cut of 9.0.
     and filter rules gave, after ten sampled
     epochs of uncorrelated lines, 1,377 in-class
     false members per epoch, each costing a
     fill, and a data-array cut of 6.6.
37   Section 5.2 states that data-array accesses  test      Section 5.2 states the cut for lines spread  top ``perf_throttle``
     fall at least eightfold on any trace. A                evenly over the eight classes and no longer
     sampled training costs as much as a                    names any trace. The requirement names an
     full-mode key, so the cut is the ratio of              uncorrelated trace, which ``perf_throttle``
     requesting keys, which is 8 only when lines            uses.
     spread evenly over the classes. A trace
     whose lines all fall in class 0 (for
     example, every 3-bit group of ``L``
     cancelled by another) is not cut at all.
38   A new key can still lose its training in two learning  Not fixed for the reallocation. A flush      top ``flush_invalidate`` runs on in
     ways. PC A makes K new at index i and its              completion now clears the key filter as an   lockstep after the flush clears the
     entry is reallocated at i + 2 by a fifth PC            invalidate completion does (section 6.2).    filter. Not covered: the loss on
     of the set, which empties the history. A                                                            reallocation, which is not fixed.
     flush command arrives while the accesses at
     i and i + H are both in the skid buffer, so
     the training is discarded by the fence, and
     a flush leaves the filter as it is. K then
     stays a member with an untrained row, and on
     a stable walk no insertion ever rotates it
     out.
39   A walk is learned, then uncorrelated lines   target    Accepted as a missed target. The two-low     not covered: no run changes the trace
     start 8,192 events into epoch E. E has a               rule meets the entry target only for a       within an epoch, because the target is
     match rate near 0.5 and is not low. E + 1              change on an epoch boundary, and             known to be missed there
     and E + 2 are low, so sampled mode is                  ``perf_throttle`` starts its phases on epoch
     entered 40,960 events (2.5 epochs) after the           boundaries. A single low epoch once the
     change. Epoch E is low only when more than             block has left sampled mode after reset
     7/8 of it is uncorrelated, so the delay                would re-enter on the second pass (the last
     reaches almost 2 7/8 epochs against the two            quarter of pass 2 gave 0.108 to 0.123 in the
     required.                                              same script).
40   Shedding starts when "a few entries are      test      Not fixed. ``obs_acc`` does not carry the    ``make unit-pctab`` stalled-queue cases
     still free", and the only legality check is            free count of the queue, so the model checks compare every shed with a model of the
     that predicts and member trainings alone are           only that predicts and member trainings      queue reserve. Not covered at the top,
     shed. RTL that sheds every member request              alone are shed.                              where RTL that sheds every member request
     never trains a member row and still passes                                                          still passes.
     every lockstep run.
41   Cold start at one event per two cycles with  test      Not fixed. Drops with rows off chip are      top ``perf_throughput`` in steady state.
     rows off chip. Every key is new, so a                  allowed by the requirement, but the cover of Not covered: top ``drops_rows_off_chip``
     new-key training arrives every 8 cycles and            case 29 does not hold on a cold walk, whose  fails and is listed as a known failure.
     none may be shed. Each needs a fill and                new-key trainings are bound by write
     leaves a dirty row. Eight writes at a mean             bandwidth.
     latency of 220 cycles retire one per 27.5
     cycles, so the PC table waits and about 70%
     of the events of the first pass are dropped.
     The cover of case 29 cannot pass there.
42   Key K is its own successor (``selfloop``). K data      The key-tag rules of the cache apply only    top ``self_successor`` in lockstep; ``make
     is new at index i and a member at i + 1, so            once no update of the slot is in flight, and unit-mdc`` cases
     its trainings T1 and T2 reach the cache on             a training behind a settled training of its  ``train_then_predict_forwarding`` and
     consecutive cycles. T2's key-tag compare               slot waits in S1 (cache design, section      ``false_member_no_data_access``. Not
     reads the tag array before T1 has written              4.2).                                        covered: a prune that empties a row at H
     tag t(K) over the old row, and T2 is settled                                                        1, which no directed case builds.
     as discarded. By section 4.6 it must see
     T1's row and be written. A predict of K from
     a second PC right after T1 gives a tag miss
     in the same way, and a prune that empties a
     row at H 1 leaves the no-live flag wrong for
     the next member training.
43   Section 4.7 stores the stream in the active  test      The stream is stored in the active ordering  ``make unit-model`` short-stream case;
     ordering only when more than 24 candidates             after every merge, whatever its count        ``make unit-combine`` random merges
     remain. Stream X (position 1, confidence 1,            (section 4.7).                               against a model that sorts after every
     context 1). Row R1 adds Y (1, 2). Row R2                                                            merge; top ``listwalk_ctx``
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
45   A flush is walking partition P with dirty    hang      From the error on, the flush drops its       ``make unit-model`` bus error during a
     rows left when a write of P returns SLVERR.            remaining dirty rows as an invalidate does,  flush, on the model only; top
     Section 6.3 forbids further writes of P,               counts them in ``WB_DISCARD`` and completes, ``bus_error_write`` outside a flush. Not
     section 6.4 holds the error invalidate until           and the error invalidate follows (section    covered: no RTL test returns SLVERR during
     the flush completes, and the flush completes           6.3).                                        a flush.
     only when every dirty row is written back.
     The walker waits on a write it may not issue
     and the command never completes.
46   ``AWVALID`` for a row of P is raised at      protocol  A write whose ``AWVALID`` was raised before  ``make unit-mdmem`` case *write with AW
     cycle t - 1 and held by the subordinate, and           that cycle counts as issued, and             raised before the drop completes*; top
     an invalidate of P is written at t. AXI                ``wry_mdmem`` completes it (sections 6.2 and ``invalidate_order``
     requires the valid to stay until the                   6.3).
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

7. Findings of the RTL review
=============================

An independent review read the RTL against the interface datasheet and
confirmed its cases in unit and top-level runs. Its faults in the prediction
path, the throttle, the issue stage and the registers are listed below with
their fixes. Its findings on the harness and the reference model are kept
with those parts.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
47   An event accepted in the cycle after an      data      The stamp register takes the count that      ``make unit-thr`` stamp check on every
     epoch-ending event is stamped with the old             includes the epoch end of the same cycle     event, with events back to back across
     decay epoch, because the stamp is registered           (section 5.1).                               epoch ends; top run of the review case
     from the epoch count, which is itself                                                               (section 8)
     registered. Rows written by that event carry
     the wrong epoch field.
48   With ``BATCH`` = 1 the access that allocates learning  The trigger carries the generation of its    ``make unit-combine`` (triggers carry
     a PC entry steps the generation at the edge            access from the PC table, and                their generation); top run with
     that raises its trigger, so the trigger is             ``wry_combine`` compares it with the entry's ``--batch 1`` (section 8)
     taken for one of a reallocated entry and               generation when the trigger pools.
     dropped.
49   An APB access phase completing at the third  protocol  ``pslverr_o`` and register writes are gated  ``make unit-csr`` cases
     edge after the release of ``rst_ni`` is                with a registered out-of-reset flag that     *write completing at the third edge* and
     answered with data 0 and no error, and a               rises at the same edge as ``ev_ready_o``     *read completing at the fourth edge*
     write there is applied, while ``ev_ready_o``           (section 1.1).
     still reads 0.
50   A ``PART_BASE`` or ``SIZE`` change is        data      A partition may be moved or resized only     ``make unit-csr`` partition 2 cases
     accepted once the partition is disabled and            when it is disabled, idle and clean, where   (enable and disable, flush, invalidate of
     unfenced, while its dirty rows may still be            clean means an invalidate completed while it the disabled and of the enabled
     cached or in the writeback buffer, so a                was disabled and it has not been enabled     partition). Not covered at the top: no top
     later eviction is written outside the                  since (section 6.4). The rule asks the       test writes ``PART_BASE`` after traffic.
     partition.                                             invalidate to end on a disabled partition,
                                                            because rows can be cached again between an
                                                            invalidate of an enabled partition and its
                                                            disable.
51   A ``METHOD`` write that keeps ``DEGREE``     accuracy  ``wry_csr`` pulses a reload on every         ``make unit-thr`` rewrite with the same
     does not reload the degree in force after a            accepted ``METHOD`` write and ``wry_thr``    degree after a halving; ``make unit-csr``
     halving.                                               reloads on it (section 5.1).                 pulse count
52   A predict issued in full mode whose fill     test      Sampled-mode entries are counted modulo 4 in ``make unit-combine`` rows that return
     returns after a short sampled period has               ``wry_thr``, the PC table stamps the count   after an exit; top run with
     ended is merged and recorded, while the                on each predict, and ``wry_combine`` drops a ``--epoch-len 1`` (section 8)
     reference model discards it.                           row whose stamp differs, with no record
                                                            (section 5.2). Two bits suffice because
                                                            entries are at least four epochs apart, and
                                                            the remaining case is stated in 5.2.
53   Enabling a fenced partition, or one with a   test      The refusal is kept and stated in sections   ``make unit-csr`` cases
     command in progress or waiting, is refused             2.5 and 6.4.                                 *enable refused while fenced* and
     with no rule in the specification, and the                                                          *enable refused while its command runs*
     unit test took its expectation from the
     design.
54   ``STATUS.BUSY`` includes metadata-cache      test      The cache term is removed, so ``BUSY`` is    ``make unit-csr`` case
     activity, which section 8.5 does not list.             the fence or a command in progress. No unit  *STATUS with sampled mode at degree 1*
                                                            uses the cache term. The top walk test reads
                                                            ``BUSY`` only after completion.
55   Light sleep of the data arrays has no        power     Not fixed in the RTL. The feature claim is   not covered: no power run
     effect, because the sleep input is high only           withdrawn from the project summary.
     when the bank is not enabled and the macro
     has no sleep pin.
56   The completion of a command that the harness test      ``obs_walk_done_o`` pulses per partition in  assertion ``top_walk_done_one``. Not
     does not expect, such as an invalidate                 the cycle the key filter is cleared after a  covered at the top until the harness
     started by a second bus error, never reaches           flush or invalidate completes (sections 2.7  drives the model from the output.
     the model, so the model keeps filter members           and 7).
     that the design cleared.
57   Eleven assertions restate the expression of  test      Each is replaced by a property on inputs and the unit targets with assertions on. Only
     the signal they check and cannot fail.                 state: skid pops and pushes against the      ``thr_stamp_next_epoch`` was shown to fail
                                                            valid bits, drops only with 16 buffered and  on the old RTL.
                                                            no pop, output order by ``seq``, filtered
                                                            classes never at the output, a sampled-mode
                                                            entry only four cycles after an epoch end, a
                                                            waiting update held while its slot is in
                                                            stage 1, a filter answer after every granted
                                                            issue-stage query, a held probe request when
                                                            the probe is off, a balance of rows taken
                                                            and merged, trigger generations, and no
                                                            output for a cycle after sampled mode.
58   A head line offered on ``pf_valid_o`` is     test      Section 4.9 lets the fence and sampled-mode  assertion ``top_pf_fall_listed``; no
     issued in the cycle its partition becomes              entry apply to a raised valid from the next  directed case
     fenced, while section 4.9 drops every fenced           cycle.
     line.
59   A credit reload in the cycle of an issue or  protocol  No reload remains. The unit counts the       ``make unit-pfq`` cases credit cycle,
     a credit pulse loses that issue or pulse, so           prefetches outstanding, and a transfer and a credit same and credit lower; assertion
     the block can send one request more than the           pulse in the cycle of a write both count     ``pfq_credit_withdraw``
     L2 has room for.                                       (case 188).
60   No assertion checks the port rules of        test      ``wry_top`` checks ``ev_ready_o`` in reset,  top runs with assertions on. Not covered:
     section 2 or the APB protocol, and several             a held ``pf_valid_o`` that falls only with a the RAM wrappers, clock gate, reset
     modules carry none.                                    stale or flushed head record, at most four   synchronizer and the combinational ranking
                                                            probes, and held probe and AXI requests.     and merge stages still carry no assertion,
                                                            ``wry_csr`` checks the APB requester.        because they have no clock and reset pair
                                                                                                         to state one on.
61   Two enum values and one throttle input are   test      ``UPD_FENCED``, ``MERGE_SAMPLED`` and        ``make lint``
     never used.                                            ``pf_issued_i`` are removed.
==== ============================================ ========= ============================================ ==========================================


8. Findings of the shedding review
==================================

The measured runs of the revision that withheld new keys were read against
the requirements. The cases below follow. Their fixes replace those of cases
31, 40 and 62, so every request kind can now be shed, and no line is withheld.
The rule of case 52 is replaced by the discard of section 5.2, which holds
however many sampled-mode entries a predict stays outstanding across.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
63   Withholding counted the owed new-key         learning  A new key enters the filter only when its    top ``listwalk_ctx``, ``tree_search``,
     trainings of every PC entry against one                training is queued, H accesses later, and    ``hash_chain`` and ``aliased`` in
     limit of four. With more than four PCs each            every request kind can be shed. Predicts are lockstep, figures as in section 9; top
     holding a young new key the limit was                  shed below 4 free queue entries and          ``shed_slow_memory`` with sheds required
     reached with the request queue empty, and              trainings only when none is free. A shed     and every trained new key's row checked;
     coverage fell on every workload (on                    new-key training inserts nothing (sections   ``make unit-model`` cases of shedding and
     ``listwalk_ctx`` from 0.574 to 0.451, on               4.2 and 4.3).                                insertion at training. Not covered:
     ``cold_start`` from 0.180 to 0.098).                                                                ``cold_start``, whose run timed out.
64   The 65,536-node walk of 32 PCs is bound by   target    None in the method. The bound is stated with top ``perf_listwalk`` prints the figure
     the metadata reads. An MSHR is held 247                the measured coverage, and no coverage       and its limits. Not covered: no target
     cycles on average, 92% of it in the DRAM               target applies to this walk.                 applies.
     read, so no MSHR is free in about 80% of
     cycles and coverage in the measured window
     is 0.180.
65   Trainings held in replay at a flush or an    learning  The completion of a command and the          top ``relearn_after_fence`` (a flush and
     invalidate are discarded by the fence, while           re-enabling of a partition clear both filter an invalidate, each with at least four
     their keys stay filter members. Later                  banks (sections 4.3 and 6.2).                trainings outstanding, coverage of the
     trainings of those keys are member trainings                                                        second pass after against the pass
                                                                                                         before). It fails on ``WB_DISCARD``.
     on rows that were never written, and the
     tag check discards them, so the keys never
     learn again.
66   The sampled-mode cut of data-array accesses  target    A training that misses is applied to the     top ``perf_throttle`` (data-array cut)
     was eightfold at best. A sampled training              fill data before the row is written, so a
     that missed cost a write of the filled row             missed row costs one write (section 6.1).
     and a second write of the trained row, as
     much as a full-mode key, so the cut had no
     margin.
67   A new-key training that found the request    target    The PC table never waits. A request that     top ``shed_slow_memory`` (no drop at one
     queue full made the PC table wait. At one              finds too little room is shed, and the       event per cycle with 300 to 400-cycle
     event per cycle with 300 to 400-cycle                  intake target counts sheds as well as drops  memory), ``drops_rows_off_chip`` and
     memory the skid buffer never drained and               (sections 3 and 4.2).                        ``perf_throughput`` (no drop and no shed
     204 to 265 of 16,388 accesses were dropped.                                                         with rows on chip)
68   A training that misses waits in replay for   data      A request of a row with a training waiting   top ``self_successor_slow`` (H 4, S 4,
     its fill. A later request of the same row              or in the row update waits behind it or      400-cycle fills) in lockstep. Not covered:
     could be answered from the key tag and live            takes its result (section 6.1).              the run does not count the requests that
     flag as they stood before that training, or                                                         met a held training.
     from fill data that lack it.
==== ============================================ ========= ============================================ ==========================================

9. Findings on the shedding specification
=========================================

The revised sections 3, 4.2, 4.3, 4.9, 5.2, 6.1, 7 and 8.6 of the interface
datasheet were given alone to a reader who had no part in them. The cases
below are those it showed. The fixes are in the datasheet.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
69   A dirty row waits in the writeback buffer    data      A row filled from the writeback buffer is    ``make unit-mdc`` case
     and a training of it misses. The training              installed dirty when a training changed it   ``training_behind_fill_one_write``; top
     is applied to the fill from the buffer, the            on its way in (section 6.1).                 ``invalidate_order`` and ``rows_same_set``
     row is installed clean, and the buffered                                                            compare every row written
     write sends the untrained data.
70   A command completes while an access of its   learning  A command completes only once the PC table   top ``relearn_after_fence``,
     partition, accepted before the fence, is               has processed every access of the partition  ``flush_invalidate``
     still in the event pipeline. Its new-key               accepted before the fence (section 6.2).
     training then inserts the key after the                The partition busy signals of the intake
     filter clear.                                          and the PC table already cover them.
71   A fill with an error beat reaches a waiting  data      A row with any error beat is never           top ``bus_error_read``,
     predict or training in the cycles before the           installed, merged or trained, and its        ``bus_error_rate``
     fence is raised.                                       waiters are discarded as fenced (6.3).
72   Which in-flight accesses see a filter clear  ambiguity None. The order is free (section 6.4), and   Not covered: the tests clear the filter
     is free, and ``obs_acc`` carries no key                the tests leave no access of a PC in flight  only while no access is in flight, and a
     flag, so the model cannot follow an access             across a clear.                              run that meets such an access may
     that meets the clear.                                                                               diverge. Listed as a known weakness.
73   The shed threshold was stated twice, as 4    ambiguity One rule: requests of a cycle are pushed in  ``make unit-pctab`` (thresholds); the
     free entries and as the last four entries,             event order, a predict is shed below 4 free  model checks each flag for legality only.
     and a flag for any request the access issued           entries and a training only when none is     Not covered: the free count is not
     was legal.                                             free (section 4.2).                          observed, listed as a known weakness.
74   The training condition *i* ≥ H is            learning  The condition is judged on the true access   ``make unit-pctab`` (counter wrap)
     undefined once the 8-bit access counter                count since allocation (section 4.2).
     wraps.
75   The register map ended at counter 49 while   data      The map gives ``PMU[0..50]`` (section 8.1).  top ``registers``
     counter 50 exists.
76   A training that waits on a fill was both     ambiguity Trainings that wait on the fill are          ``make unit-mdc`` case
     applied to the fill data and replayed after            applied to it in order, and only other       ``repeated_training_one_install``
     it, by two rules of section 6.1.                       requests are replayed (section 6.1).
77   Section 3 said ``ev_ready_o`` followed the   ambiguity ``ev_ready_o`` stays high out of reset, and  top ``perf_throughput``; the drop rule is
     skid buffer, while section 2.1 holds it                the drop rule of a full skid buffer remains  not reached in operation (coverage
     high.                                                  as a safeguard (section 3).                  exclusion with its reason)
78   A ``METHOD`` write that changes H leaves     learning  Such a key is never trained, never inserted  top ``method_rewrite``
     pending new keys that never reach age H.               and not counted as shed (section 4.2).
79   Where a metadata prefetch of a partition     ambiguity The partition is judged at the filter        ``make unit-pfq``; top ``part_move_mdpf``
     being fenced is dropped, and which counter             lookup, and a fence by the time it reaches
     counts it, was not stated.                             the cache discards it as ``FENCED_DISCARD``
                                                            (section 4.9). Metadata prefetches do not
                                                            use the request queue.
80   The live flag of the tag array was not       ambiguity Defined in section 6.1.                      ``make unit-mdc``
     defined.
==== ============================================ ========= ============================================ ==========================================

10. Findings on the request queue and filter clear
==================================================

The revised sections 2.7, 4.2, 4.3, 6.4 and 7 of the interface datasheet were
given alone, with the requirements, to a reader who had no part in them. The
cases below are those it showed, each worked through cycle by cycle. Each
was then judged against the RTL of ``wry_pctab``, ``wry_pctab_reqbuf``,
``wry_keyflt``, ``wry_mdc_lookup``, ``wry_mdc_miss`` and ``wry_top`` and
against the measured runs. Cases 81 and 83 to 88 are faults of the text,
which now states what the RTL does. No RTL was changed, so where a case
proposed a new bit or value, the text describes the existing one instead.
Case 82 is a weakness of the queue rule, which is kept for now.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
81   H 4 and S 1, one PC, a loop of cached rows   target    Text. Section 4.2 states the claim for rows  top ``perf_throughput`` (``make test``) at
     on its second pass at one access per cycle,            on chip at the default H 4 and S 4, where    the default point. Not covered: no test
     so every access is a key and so was the                the intake target is stated, and gives the   bursts at S 1 or with many PCs meeting
     access H earlier (with H 4 and S 4 the same            measured load in 6.1.2. It states that       keys at once, a known weakness.
     burst comes whenever 32 PCs with cached rows           trainings are shed from the sixth access of
     reach a key in the same round). Each access            a burst with every row on chip when S is 1
     pushes a predict and a training and the                or many PCs with cached rows meet a key in
     lookup takes one request per cycle. In cycle           one burst. The queue size and the drain are
     k of the burst the queue holds k − 1 after             unchanged.
     the pop, the predict makes k, and the
     training sees the 8 − k entries left. In
     cycle 7 it sees 1 and is shed, and so is
     every later one, so 26 of 32 trainings are
     shed with every row on chip. A row-update
     write that takes the data-array port sheds
     them earlier.
82   First pass of a walk bound by metadata       learning  Design. Not fixed, the rule of 4.2 is kept,  none, because the weakness is kept.
     reads, one event per 2 cycles, H 4 and S 4,            and 4.2 states that on a cold walk bound by  ``shed_slow_memory`` and
     so a new key every 8 cycles pushes a predict           metadata reads almost every new-key training ``drops_rows_off_chip`` (``make test``)
     and the new-key training of the key 4                  is shed. Measured: ``cold_start`` coverage   show it in their shed counts but require
     accesses back. A miss register frees every             0.224 against 0.207 before the rule, and     no learning. A known weakness.
     14 cycles on average and the queue holds 8             ``shed_slow_memory`` and
     requests waiting at admission. Cycle 0, an             ``drops_rows_off_chip`` queued 18 and 523
     admission leaves 7. Cycle 2, the predict               trainings against 4,051 and 4,049 new-key
     takes the last entry and the training sees             trainings shed and learned nothing in their
     none free and is shed. Cycle 10, both are              two passes (coverage 0.000), as before the
     shed. Cycle 14, an admission leaves 7. Cycle           rule (*Wryneck-PF Top-Level Verification*,
     18, predict kept, training shed. The queue             sections 10.14 and 10.15). Proposed for
     never falls below 7 between two keys, so               later: a predict of a new key is shed below
     every training is shed, no key is inserted,            4 free entries as before, and only a predict
     and every later pass finds all keys new. The           of a member key takes the last entry, so
     kept predicts read rows that no training               new-key trainings keep room on a cold walk
     uses.                                                  while trained keys keep their predicts.
83   Section 4.2 sheds a predict only when no     ambiguity Text. Section 4.2 names both causes of a     ``make unit-pctab``, whose model sheds
     entry is free, while section 5.2 sheds a               shed predict, a full queue and the rule of   predicts on the count and the stamps,
     predict made after a sampled-mode exit while           5.2, and states that a training can be       compares every record and request, and
     a predict of an earlier period is                      queued after its predict was shed only in    requires at least 10 predicts shed for
     outstanding. Predict P1 misses, sampled mode           the second case, as ``wry_pctab`` does.      want of a stamp. Not covered at the top:
     is entered and left within its 400-cycle                                                            the reference model fails a training
     fill, and the next key's predict P2 meets an                                                        queued after a shed predict, which 5.2
     empty queue. A design that sheds P2, as 5.2                                                         allows, a known fault of the model.
     allows, breaks the rule of 4.2, so a model
     that checks that rule fails a correct
     design.
84   The queue holds 8 at the start of cycle c,   ambiguity Text. Section 4.2 states that free entries   ``make unit-pctab``, whose model judges
     the head enters the lookup in c, and the               are counted at the start of the cycle, so an every push on the count before the pop of
     access decided in c pushes a predict and a             entry left by the head in a cycle is free    its cycle, pops the head at random over
     training. If the freed entry counts, the               only from the next cycle, as in              full queues and compares every record. Not
     predict is kept and the training shed, and             ``wry_pctab_reqbuf``. Section 7 states that  covered at the top, where ``obs_req_o`` is
     if it does not, both are shed. Section 4.2             bits 6:3 of ``obs_req_o`` in cycle c give    not checked, a known weakness.
     decides neither. ``obs_req_o`` shows the               that count for the access whose ``obs_acc``
     previous cycle without saying whether before           record is given in c. No pop bit was added.
     or after its pop and pushes, and the model
     does not follow it, so it accepts either
     outcome and also a design that sheds a
     training with 5 entries free.
85   Section 4.3 counts reset among the clears,   ambiguity Text. Section 4.3 states that reset empties  ``make unit-pctab``, whose model raises no
     and the first access decided after a clear             the filter but raises no flag, as the reset  flag at reset and compares the first
     carries the flag, but section 7 gives the              values of ``clear_pending_q`` in             record after every reset. Not covered at
     cycle only for a command completion and an             ``wry_pctab`` and of the clear flop of       the top, where every test enables its
     enable write. The access accepted in the               ``wry_csr`` give.                            partitions before the first access.
     first cycle after reset may carry bit 3 of
     ``obs_acc`` or not, and a correct design
     diverges from a model that chose the other.
86   Section 7 gives the ``obs_acc`` record in    ambiguity Text. Section 7 gives the record once, in    top ``clear_in_flight`` (``make test``),
     the cycle the PC table has decided the                 the cycle after the PC table decides the     which compares the flag of every record
     access, and also one cycle after the                   access, which is when ``wry_pctab``          around walk-done clears and enabling
     decision. An access is decided in the cycle            registers it.                                writes.
     t of an ``obs_walk_done_o`` pulse. By the
     first reading its record is given at t,
     before the first cycle allowed for the flag,
     and lacks it. By the second it is given at t
     + 1 and carries it.
87   Section 4.2 refers to 6.1.1 for the measured ambiguity Text. The burst load moved to a section      none, a text fix with no behaviour to
     queue load, and the datasheet has no section           6.1.2 of its own, to which 4.2 refers, with  test.
     6.1.1. A measured figure is a result and               its make target. The rule of 4.2 does not
     cannot support a rule of the datasheet.                rest on the figure, which only shows the
                                                            margin at the default point.
88   Nine rows of one set miss in turn. Eight     ambiguity Text. Bit 0 of ``obs_mdc_o`` covers a        none, because no test or model checks
     ways hold fills with requests waiting, so              request waiting for an update of its own row ``obs_req_o`` or ``obs_mdc_o``, which only
     none can be a victim, and the ninth request            still in flight. A fill waiting for a victim the harness meter reads. A known weakness.
     is held for a way. The same holds when the             or for a writeback entry sets none of bits
     writeback buffer is full and every way is              3:0, and the requests behind it show as an
     dirty. None of bits 3:1 of ``obs_mdc_o``               admission wait. Bits 1:0 of ``obs_req_o``
     applies, so bit 0 is set and reads as a wait           carry no information with an empty queue,
     behind its own row. Bits 1:0 of                        and 2 and 3 never occur. The RTL is
     ``obs_req_o`` have no value for an empty               unchanged, so no bit was added and an empty
     queue.                                                 queue does not read 0.
==== ============================================ ========= ============================================ ==========================================


The cases below were also worked through and held.

* An insertion by the flagged access itself is counted first in the cleared
  bank 0, also at ``ROTATE`` 1, where it rotates at once.
* An insertion by an access decided before the clear and still in flight is
  lost, while its training still trains the row, and nothing is corrupted.
* A rotation brought on by an insertion made before the clear, in the cycle
  of the clear, still leaves bank 0 active with a count of zero.
* Two clears in one cycle, or a walk-done clear and an enabling write one
  cycle apart, give one flag or two exactly as the accesses fall.
* A clear in a cycle with no access flags the next access decided.
* A refused ``PART_CFG`` write, or one to an enabled partition, clears
  nothing, and an access of the partition being enabled cannot be decided
  before the clear, because its events were filtered while it was disabled.
* A flush with accesses of the partition in the skid buffer lets their
  insertions land before the clear, and the clear removes them.
* A new-key training shed while its predict was kept inserts nothing, and
  the predict ends as a tag miss with no merge.
* A training is never queued after its own access's predict was shed at a
  full queue, because that queue leaves no entry.
* A key that is its own successor is still a non-member at its second
  access, because it is inserted only at step 4, and a shed training leaves
  it out of the filter.
* The accounting of section 3 holds with sheds, and the bound of 24 accesses
  in flight is unchanged because the PC table never waits.
* The three invariants of the requirements are untouched by the queue rule
  and by the clear, because a shed predict gives no merge and a clear moves
  no row.
* With every miss register busy, the head waits at admission
  (``obs_req_o`` bit 2) and the PC table keeps taking one access per cycle.
* The widths of ``obs_req_o`` (count to 8) and ``obs_mdc_o`` (counts to 16)
  suffice.


11. Findings of the full test run
=================================

A clean clone ran the whole test suite and diverged from the model in two
tests that had passed before the request-queue rule of section 10. Both come
from predicts that now stay outstanding longer under slow memory. Each case
was traced in the run log and the RTL.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
89   After a sampled-mode exit with predicts of   ambiguity Model. It treated a predict shed with        top ``sampled_fill`` (``make test``),
     three earlier periods of full mode still               entries free as impossible. It now accepts   which diverged on the old model and
     outstanding, no stamp is free, so the                  the shed while a stamp is due and three      passes on the new one, and
     predict of the next key is shed while the              periods of full mode have queued predicts,   ``make unit-pctab``, whose model sheds
     queue has room, and the training of the                which is when section 4.2 allows it.         16,557 predicts for want of a stamp.
     same access is queued.
90   Two PCs, every access a key, memory latency  ambiguity Text. Section 4.7 states that key            top ``replay_slow_fill`` (``make test``),
     400 cycles: a predict stays outstanding                indices are held modulo 256, so a listed     which diverged on the old model at the
     for more than 256 accesses of its PC, whose            key of the same line at a congruent index    merge and passes on the new one.
     key list by then holds the same line at an             counts as the key, and the model follows
     index 256 higher. The row merges at the                it. The RTL is unchanged. Merging an old
     later key's age, where the text asked for              row of the same key line can only add
     a stale record.                                        candidates that row once held.
==== ============================================ ========= ============================================ ==========================================

The refinement proposed for case 82 was built on a copy of the PC table and
measured on the full build. A predict of a new key shed below 4 free entries
queued 730 and 2,248 trainings on ``shed_slow_memory`` and
``drops_rows_off_chip`` (18 and 523 under the rule of 4.2), but their
coverage became only 0.006 and 0.000, while the other figures of the
request-queue round held within measurement noise. The rule of 4.2 was
kept, and case 82 stays a known weakness.

12. Findings on the modulo key rule and the stamp shed
======================================================

Sections 4.2, 4.7 and 5.2 of the interface datasheet, as changed for key
indices held modulo 256 and for the predict shed after a sampled-mode exit,
were read with the rest of the datasheet, the requirements and this record.
Nothing else of the project was opened before the cases below were written
down. Each case was worked through by hand with the figures of the datasheet. No test was run and
no RTL was read for this section. Tests named in the last column are named
from the datasheet or from earlier rows of this record and were not read. The
fixes are proposed as text and are not applied. The reference model was read
once the cases were written, and what it does in each case is given after the
list of cases that held.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
91   H 4 and S 4. The request queue holds 5 at    ambiguity Text. State the table on the count that each none
     the start of cycle c, so *f* is 3. The                 request sees. A predict is queued when it
     access decided in c is a member key, and so            sees at least 1 free entry, and a training
     was the access 4 back. Its predict sees 3              when it sees at least 2, where a request
     free entries and is queued. By the table of            sees *f* less the requests pushed ahead of
     4.2 the training is then queued too, because           it in the same cycle. This keeps the burst
     *f* is 3 with its predict queued. By the               figure of 4.2 and the margin of 6.1.2.
     sentence before the table it sees *f* less
     the predict pushed ahead of it, which is 2,
     so the condition *f* ≥ 3 fails and it is
     shed. The burst of 4.2, whose first training
     is shed at the sixth access, fits the first
     reading, while the second sheds it at the
     fifth.
92   One PC walks a loop of 256 lines at one      accuracy  Text and design. A key-list slot takes at    none. Section 4.7 names
     access per cycle, H 4 and S 4, and its fills           most one row. A row of an earlier predict    ``replay_slow_fill`` for the merge into a
     take about 260 cycles. Member key X at index           counts for a later key of the same line only later key, and whether the later key's own
     *j* issues predict P1, which misses. Its               when that key's own predict was shed, as its predict also merged there was not checked.
     training, issued at *j* + 4, waits on the              ``obs_acc`` flag shows, and is stale
     fill. At *j* + 256 X is a key again, and its           otherwise. Every key then votes once, with
     predict P2 waits behind that training. The             its own row where one was read.
     fill returns just after access *j* + 256
     (*A* = *j* + 257). P1 takes the fill data,
     finds X listed at the congruent index
     *j* + 256 and merges at age 0. P2 is
     replayed behind the training and merges at
     *A* = *j* + 258, age 1. P1's candidates have
     fallen one position by then, so P2's entries
     at positions 2 to 4 land on them, and each
     of those lines gets the confidence of both
     reads and context 2 from one key. P1's row
     also lacks the training of X at *j* and is
     decayed to the epoch of access *j*. Without
     voting the stream keeps the row that merges
     last, and section 7 leaves the order of
     pending merges free, so it can keep P1's
     older row.
93   P1 of X at index *j* misses, as in case 92.  test      Observation and text. Stale and tag-miss     none
     X leaves the key list by *j* + 32, once 8              records are ordered with the batch records
     later keys are made at S 4, and is listed              of their entry, as merge records are, and
     again from *j* + 256 to about *j* + 288. The           carry *A* − 1 − *i* modulo 256 for the
     row returns at *j* + 258. A design that                predict's own index *i*. Section 7 allows
     still compares the exact index reports it              stale only if, at that count, the entry was
     stale, where 4.7 asks for a merge at age 1.            reallocated or lists no key of the line at a
     A stale record carries no age, its cycle is            congruent index.
     not tied to the batch records of its entry,
     and section 7 allows stale whenever the
     entry changed, which it did at *j* + 32. The
     model cannot tell this record from a legal
     stale one at *j* + 40, so a design that
     keeps the old rule passes in lockstep.
94   P1 of X at index *j* merges into the key of  ambiguity Text. The record carries the ``seq`` of the  none. Case 90 reports that
     X at *j* + 256, as in case 92. Section 7               access that issued the predict, and its age  ``replay_slow_fill`` passes on the model,
     gives its ``obs_merge`` record the ``seq``             is that of the listed key that took the row. so the design and the model take one
     of the key access. That is either the                                                               reading, which the text does not name.
     ``seq`` of access *j*, which issued P1, or
     that of access *j* + 256, whose key took the
     row. Under the second reading P1 and P2
     report the same ``seq``, and when P2 was
     shed the record names a predict that was
     never made. A model that pairs records with
     predicts by ``seq`` pairs them differently
     under the two readings.
95   ``EPOCH_LEN`` 1 and 400-cycle fills. Predict test      Observation and text. A row discarded for an none. Case 89 reports stamp sheds in
     P1 misses in full mode, the block enters               earlier period gets an ``obs_merge`` record  ``sampled_fill``, and as the text stands
     sampled mode and leaves it a few epochs                with a new outcome (3, earlier period) and a no check can tell a wrong one.
     later, and P1 is still outstanding. The next           PMU count, so the model knows which predicts
     key meets a queue with 5 entries free. By              are still outstanding. Section 5.2 gives the
     5.2 its predict can be shed, and its                   exact condition for the shed (case 96), and
     training is then queued. P1's row is later             the model then requires it.
     discarded with no record and no counter, so
     no output shows when P1 stops being
     outstanding. A design that sheds every
     predict made after an exit, or one whose
     period stamp sticks and sheds them for ever,
     shows only shed predict flags beside queued
     trainings. A model written from the text
     must accept each of them, because it does
     not follow ``obs_req_o`` and cannot see that
     no earlier predict is still out.
96   Section 5.2 allows the shed while predicts   ambiguity Text. Section 5.2 states the shed exactly. A none
     of any earlier period of full mode are                 predict made after an exit is shed with
     outstanding. Case 89 describes the design as           entries free exactly when predicts of three
     shedding once predicts of three earlier                earlier periods of full mode are still
     periods are outstanding and no stamp is                outstanding, so that no period stamp is
     free, and its model accepts the shed only              free, and in no other case. Sections 4.2 and
     after three periods of full mode have queued           7 refer to that rule.
     predicts. With one earlier period out, as in
     case 95, a design that sheds P2 as 5.2
     allows diverges from that model, and a model
     written from 5.2 alone accepts a design that
     sheds whenever one period is out. The text
     leaves a choice that the design and the
     model do not have.
97   S 4 and H 4. In sampled mode a member key M  ambiguity Text. Step 1 states that the class rule of   none
     outside the sampled class is decided at                sampled mode applies to new keys only. A
     index *i* − 4, and an exit lets access *i*             member is a key in either mode and is
     be processed in full mode. Step 1 of 4.2               trained under the conditions of step 4. The
     says that in sampled mode a line outside the           key lists then match in both modes, and
     class is not made a key. If that covers                sampled mode gains no data-array access,
     members, M is not a key, enters no key list            because such a key is neither predicted nor
     and is never trained. If it covers new keys            trained there.
     only, as the class condition of step 4
     suggests, M is a key, and access *i* issues
     its training in full mode, with an
     ``obs_upd`` record and possibly a row write.
     ``KEYS`` differs as well. The two readings
     write different rows after every exit.
98   PCs A and B share a PC set, A in partition 0 invariant Design, where the RTL has no other check.    none. The RTL was not read, so whether it
     and B in partition 1, and both walk one list           The predict carries the generation of its    compares a generation at the merge is
     from its head. A's key X at index 5 issues a           entry (case 48) or its PC tag, and the merge open. ``pc_set_thrash`` (case 8)
     predict that misses, and B then takes A's              compares it, so every reallocation gives a   reallocates entries with fills
     way and reaches X as a key at index 5.                 stale record as 4.7 states. The text is      outstanding, and whether it meets one line
     Section 4.7 makes the row stale, because the           right as it stands.                          at one index in both PCs was not checked.
     entry was reallocated. The check of case 8,
     where a request carries its key line and
     index and merges if the key list still holds
     that key, finds X at index 5 and merges the
     row of partition 0 into B's stream. B then
     prefetches lines learned in partition 0 as
     partition 1, which breaks the first
     invariant. The key tag holds the NS bit, so
     a change of NS alone ends as a tag miss.
==== ============================================ ========= ============================================ ==========================================

The cases below were also worked through and held.

* In full mode a key is made at least once in every S accesses, so a key
  leaves the list of 8 within 8 × 15 = 120 accesses of its PC. A merge
  therefore never needs an age of 256 or more, and the age modulo 256 in
  ``obs_merge`` is the age of the listed key that took the row.
* A list that holds one line at two indices less than 256 apart, as a loop
  of 4 lines at S 1 gives, lists two keys, and each merges its own row at its
  own age, as voting over several keys intends.
* Sparse keys held for more than 256 accesses in sampled mode, such as one key
  per pass of a 256-line loop, fill the list with one line at congruent
  indices. After an exit the predict of that line merges once, and the age
  taken modulo 256 is that of its own key, whichever copy matches.
* A row of a predict made before a sampled period never merges into a later
  key of the same line, because section 5.2 discards it after the exit, and a
  row that returns during sampled mode is discarded as well.
* A merge into a later congruent key can be placed by the model from the order
  of its record among the trigger batches of its entry, which fall every k
  accesses in full mode, although its age and access count are both given
  modulo 256.
* The training of an access whose predict was shed by the stamp rule needs
  2 free entries and enters the queue alone. With 1 free entry both are shed,
  and after a shed at a full queue no training can follow, as 4.2 states.
* A new-key training queued after a stamp-shed predict inserts its key into
  the filter as every queued training does, so no line becomes a member
  without its training.
* A stamp shed changes neither the accounting of section 3 nor the sum of
  ``PREDICTS`` and ``SHED_PREDICT``, which still equals the keys decided in
  full mode. A stamp-shed predict gives no merge and no merge batch, and the
  trigger batches of its entry still fall every k accesses.
* At the default ``EPOCH_LEN`` of 16,384 events a sampled period lasts at
  least 16,384 cycles, far longer than a predict waits for its row, so no
  stamp shed can occur in the bursts of the intake target with rows on chip.
* Within one PC entry the first invariant holds for a merge into a later key
  of the same line, because the row is a row of a key listed for that PC, read
  earlier. Case 98 is the exception across a reallocation. Neither rule moves a
  read or a write of a row, so the second invariant is untouched.

The reference model, read after the cases above were written, handles them
as listed below.

===== ======================================================================
Case  Reference model
===== ======================================================================
91    It does not judge the free count, so it accepts either reading.
92    It follows the text and merges both rows, so it expects the double
      vote. A design with the proposed fix diverges until the model changes
      with it.
93    It accepts a stale record once the predict's own key has left the
      list, whatever later key of the line is listed, so a design that keeps
      the exact index passes.
94    It pairs records with predicts by the ``seq`` of the access that
      issued the predict, the first reading.
95    It tracks no outstanding predict. A stamp is due after every sampled
      period until the next queued predict, so once three periods of full
      mode have queued predicts, a design that sheds every predict made
      after any later exit keeps the stamp due and passes. A predict shed at
      an access that queues no training is accepted at any queue load.
96    It accepts a stamp shed beside a queued training only once three
      periods of full mode have queued predicts, and never asks whether
      earlier predicts are outstanding. It is narrower than 5.2 on the
      number of periods and wider on the outstanding condition.
97    It takes the second reading. A member is a key in sampled mode and the
      class rule applies to new keys only, as the proposed fix states.
98    It accepts a stale record after a reallocation. It does not refuse a
      merge after one but applies it to the stream of the old entry, so such
      a merge fails only on the access-count bound or on the batch lines
      that follow.
===== ======================================================================

The text fixes of cases 91, 94, 96 and 97 were then applied to the
datasheet, in the rule table of 4.2, the ``obs_merge`` record of section 7,
the stamp rule of 5.2 and step 1 of 4.2. For case 96 section 5.2 now gives
the rule of ``wry_pctab``: three stamps, and a shed only when every stamp is
in use, which needs outstanding predicts of two periods before the last one.
Case 98 is closed by the generation compare of the merge (case 48). The
generation had 4 bits at that time, so a predict outstanding across 16
reallocations of its way could still meet it (case 143 of section 18). The *Wryneck-PF Prediction Path Design Notes*
(section 4) state the same limit for a trigger that waits at the combiner.
Cases 92, 93 and 95 were left open as known weaknesses, because 92 needed a
design change and 93 and 95 needed new record fields. Cases 92 and 93 were
closed later by the slot rule of datasheet section 4.7 and the exact merge
outcome of section 7 (cases 111 and 112, section 15.1). Case 95 is still
open, as *Wryneck-PF Top-Level Verification*, section 11.4, states. No test
was added for this section.

13. Findings of the second RTL review and the seed probes
=========================================================

The RTL was read in full against the interface datasheet by a reviewer who
made no change to it, and the cases below from that reading were each
reproduced in a unit bench before they were fixed. Two further cases came
from top-level runs with seeds, port timing and parameters that the test
list did not use (*Wryneck-PF Top-Level Verification*, section 10.19).

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
99   A prefetch is held on ``pf_valid_o`` by      protocol  Design. A flop records that the request was  ``make unit-pfq`` held-request cases at
     ``pf_ready_i`` low for four cycles, and                offered and not taken. Such a request stays  sampled and fence entry, with
     sampled mode begins with ``pf_ready_i``                up in the first cycle of sampled mode and is ``pf_ready_i`` high and low, which fail on
     high. The valid falls without a handshake,             issued if ready, as 4.9 states. A request    the old lines; assertion
     and the line is flushed two cycles later.              first raised in the cycle its partition is   ``pfq_pf_fall_drops`` no longer excuses
     A request first raised in the cycle its                fenced is withdrawn.                         sampled mode; harness check of the
     partition is fenced could be issued.                                                                prefetch port in every top test
100  An issued line finds the 4-entry lookup      text      Text. Section 4.9 and counter 40 of 8.6      ``make unit-pfq`` lookup drop count
     queue of metadata prefetching full, and is             state the lookup queue, the drop at a full
     dropped at once. A lookup whose partition              queue and at a head whose partition is off,
     is off at the head is dropped without a                and that each drop is counted once. Holding
     query. Both are counted in                             the issue port for the filter is not wanted.
     ``MDPF_DROP_WAIT``, and 4.9 named only the
     drop after ``ISSUE.MDPF_WAIT`` cycles.
101  A read of partition 0 ends with SLVERR and   protocol  Design. The memory port passes the errors of ``make unit-mdmem`` case of errors of two
     a write response of partition 1 with SLVERR            a cycle to the register block as a mask of   partitions in one cycle and
     in the same cycle *t*. The second error                partitions, registered once, and every       ``make unit-csr`` case of the same, both
     left the error queue one cycle later, so               partition in it is fenced at *t* + 2. The    failing on the old lines; assertion
     partition 1 was fenced at *t* + 3, and a               error queue and its R and B stall are        ``a_aw_after_error``; top
     writeback of it taken at *t* + 1 raised                removed, and the PMU counts both errors.     ``bus_error_read``, ``bus_error_write``,
     AW at *t* + 2, against 6.3.                                                                         ``bus_error_rate``
102  An epoch ends one or two events after an     ambiguity Model and text. The degree of a batch is     top ``degree_at_epoch_end``, which
     access whose merge batch is being ranked,              the one ``obs_degree_o`` showed three        diverged on the old model and passes on
     and the degree is halved. The batch leaves             cycles before its record, when the batch is  the new one, and 24 seeds of its trace
     with the old degree three cycles later,                ranked. Section 4.7 states this, and the
     while the model applied the new degree as              model keeps the recent degree changes with
     soon as ``obs_degree_o`` showed it.                    their cycles.
103  One PC at k 1 with learned rows and one      hang      Fixed by the trigger queue rules of section  top ``batch_one_rate``, a known failure
     event per cycle for 1,000 cycles. Every                15.1. At k 1 every access triggers a batch,  until those rules and passing since
     access triggers a batch, so the combiner               and trigger batches that wait take the       (*Wryneck-PF Top-Level Verification*,
     takes a trigger batch in every cycle and no            combiner ahead of rows, so rows wait without section 10.21)
     row. The lookup waits for row-output room              bound. Proposed: a row that has waited a
     without bound, and ``a_hold_progress``                 bounded time takes the combiner ahead of
     fires after 1,024 cycles.                              trigger batches. The stimulus is above the
                                                            sustained intake of one event per 2 cycles,
                                                            and a learned burst of 32 passes.
104  An assertion of the PC table checks that a   review    Removed.                                     none needed
     predict is never made in sampled mode,
     which its own condition already excludes.
105  Some units declare their own enums and       review    Not changed. The types are local to one      none, listed in the known-issues list of
     structs (queue entry states, read kinds,               unit and cross no port.                      the release notes
     walker states and stage records) instead
     of taking them from the package.
==== ============================================ ========= ============================================ ==========================================

The reviewer also listed three long paths of 33 to 36 logic levels, in the
metadata cache, the combiner and the prefetch queue, with 140.8 to 266.2 ps
of slow-corner slack before placement, and the port path into the filter
macros with 81.0 ps. These meet 2.5 ns in synthesis and are left as they are.

14. Runs behind this record
===========================

For sections 2 to 6, every unit target named there and ``make model`` were
run on the tree of that record, and every named case passed. The two protocol models ran to
completion with no error. The top-level results are those of ``make test`` on
the six builds, in which every test passes except ``drops_rows_off_chip``,
which is listed as a known failure with its reason. The synthesis results are
those of the synthesis document, in which ``wry_rank``, ``wry_combine`` and the
whole top were not finished. No row relies on ``make formal``.

For section 7, ``make lint elab`` on the six builds and the unit targets
``unit-thr``, ``unit-csr``, ``unit-combine``, ``unit-pfq``, ``unit-evin``,
``unit-keyflt``, ``unit-rank`` and ``unit-rowupd`` were run on the changed
tree and passed. A full harness, built from the change before assertions in
five files were restated in their final form, ran the suite tests
``smoke_listwalk``, ``smoke_interleave``, ``tree_search``, ``params_k4_l4``,
``slow_ports``, ``fixed_rate_stress``, ``reset_mid_traffic``,
``reset_axi_writes``, ``bus_error_read``, ``bus_error_write``,
``flush_invalidate``, ``invalidate_order`` and ``registers``, each in lockstep
with the reference model. All passed except ``registers``, which stops at its
read of ``0x1C8``. That address now holds counter 50 (``KEYS_WITHHELD``), and
the test still expects it unmapped. It also ran the three review cases below,
which passed. ``make test`` was not run for these rows.

==================== ===========================================================
Case                 Arguments of ``wry_tb``
==================== ===========================================================
decay stamp          ``--test run --gen conflict:lines=12:passes=300 --l2-bypass
                     --sparsity 1 --hist 2 --pace every:1 --epoch-len 1
                     --decay-shift 3 --throttle 0 --flush-check --seed 26``
batch of one         ``--test run --gen listwalk:nodes=2048:pcs=4:passes=3
                     --l2-kb 16 --batch 1 --seed 1``
short sampled mode   ``--test run --gen listwalk:nodes=2048:pcs=4:passes=3
                     --l2-kb 16 --epoch-len 1 --seed 1``
==================== ===========================================================

For section 8, ``make unit-model`` passed, and the full harness was built on
the merge of the PC table and metadata cache changes of this round. It ran
the top-level tests named in that section on the full build only, each in
lockstep with the reference model, and no completed run diverged from it.
``cold_start`` timed out, and ``relearn_after_fence`` fails on the count of
``WB_DISCARD``. Figures are listed with the tests in
*Wryneck-PF Top-Level Verification*, section 10.6. ``make test`` was
not run for these rows.

For section 10 the RTL named in its introduction was read, and no test was
written or changed. ``make unit-pctab`` was run on the tree of this record and
passed all 30 of its checks. It shed 34,093 predicts, 16,557 of them for want
of a stamp, and 16,705 trainings, and flagged 805 accesses after 1,044
filter clears. ``cold_start`` was run alone on the full build from its line
in the test list (``make tb BUILD=full``) and passed, with whole-run coverage
0.224, accuracy 0.973, no drop, and 2,892 predicts, 7,899 member trainings
and 1,189 new-key trainings shed. ``perf_throughput``, ``clear_in_flight``,
``shed_slow_memory`` and ``drops_rows_off_chip`` were not run again, and
their figures are those of the verification document. ``make test`` was not run for these rows. The
interface datasheet and this record were parsed with docutils, which
reported no error.

For section 12 the interface datasheet, the requirements and this record were
read, and the reference model was read after the cases were written. No test, model or
synthesis run was made. This record was parsed with docutils, which reported
no error.

For section 13 the RTL was read for cases 99 to 101, 104 and 105, and each of
cases 99 and 101 was first reproduced in a unit bench. ``make unit-pfq``,
``make unit-mdmem`` and ``make unit-csr`` passed on the fixed RTL, and their
new cases failed on a copy with the old lines. The top-level tests named for
cases 99 to 103 were run on the full build alone, from their lines in the
test list, and ``batch_one_rate`` is the only one that fails. Cases 102 and
103 came from the probes of the verification document, section 10.19.

15. Findings on the trigger queue and the key-list slot rule
============================================================

Sections 4.2, 4.7, 4.8, 7, 8.1 and 8.6 of the *Wryneck-PF Interface and
Method Datasheet*, as changed for the trigger queue of the combiner, the
one-row rule of the key list, the age of stale records, the ``VERSION``
register and the ``SHED_BATCH`` counter, were read with the rest of the
datasheet, the requirements and this record by a reviewer who had no part in
the change. Each case below was worked through by hand with the figures of the
datasheet. Where a figure depends on a pipeline depth that the datasheet does
not give, the case uses a lower bound taken from the stages it names, and the
combiner's input is taken to hold one row. The fixes are proposed as text and
are not applied, and the last column says *to be added* where no test builds
the case.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
106  Default point (H 4, S 4, k 2, l 2) with rows target    Design, or text if the rule stays. Rows go   to be added. The burst leg of
     on chip. 32 PCs, as in the example run of              ahead of triggers until the trigger queue is ``perf_throughput`` drives 4 PCs (6.1.2).
     the requirements, take turns in bursts of 32           nearly full (12 waiting, for example). The
     events at one per cycle, so in every second            excess of this burst, about 8 reads, then
     burst of 32 each PC's batch counter reaches            waits in the trigger queue and no row on
     2 and every access triggers a batch. About             chip waits for a trigger at the default
     one access in four is a key. Triggers arrive           point. If the rule stays, 4.8 states that
     at one per cycle, and each row read leaves             the latency of the requirements holds only
     one more trigger waiting, so from the fourth           while fewer than four triggers wait, and the
     key of the burst on four triggers wait and             target is listed as missed for many PCs in
     go ahead of rows. Each later row waits 8               phase.
     cycles at the combiner, and the row behind
     it waits about 5 cycles longer still. The
     stages that the datasheet names (event
     pipeline and PC table, tag then data read,
     ranking three cycles before the record,
     issue) take at least 7 cycles, so the first
     prefetch of such a key leaves 15 or more
     cycles after its event, against the 12 of
     the requirements.
107  k 1, one event per cycle, rows on chip and   ambiguity Text. State the bound that the rule gives (a to be added. An assertion on the wait of
     four or more triggers waiting. A row is                row offered in cycle *t* is taken by *t* +   the offered row.
     offered at the combiner's input in cycle               8), or state what else holds the combiner's
     *t*. Triggers go ahead of it until *t* + 8,            input so that 16 follows, and give the one
     when it has waited 8 cycles and goes ahead             figure in 4.2 and 4.8.
     of every trigger, so the stated rule has it
     taken by *t* + 8. Section 4.8 concludes a
     bound of 16 cycles from that rule, and 4.2
     repeats it. Nothing in the text (a deeper
     input, a stall of the combiner) accounts for
     the other 8 cycles. An assertion written
     from the rule fails on a design that meets
     16, and one written from the bound passes a
     design that holds a row for 15 cycles.
108  k 1 and one event per cycle until the        test      Observation and text. ``obs_req_o`` gains    to be added. A harness check of each shed
     trigger queue fills and triggers are shed              the trigger count at the start of the cycle  flag against ``obs_req_o``.
     (4.8). A design that takes 15 waiting                  and a bit for a trigger queued in the cycle
     triggers as full, or one that sheds every              before, with the timing of its request
     trigger at k 1, sets bit 2 of ``obs_acc``              count. Section 4.8 counts a trigger queued,
     for triggers that had room. Section 7                  not shed, in the cycle before, and section 7
     accepts the flag for any access that would             allows the shed flag exactly when the two
     trigger, and no output shows the trigger               sum to 16.
     queue as ``obs_req_o`` shows the request
     queue, so the model drops those batches as
     the design does and the run passes in
     lockstep. The count is also unclear. With 16
     waiting at the start of cycle *c* − 1 and
     one leaving in it, the trigger decided in
     *c* − 1 is shed. In *c* 15 wait, and the
     trigger of *c* is shed if the shed trigger
     of *c* − 1 counts as decided, and queued if
     only a queued one counts.
109  ``EPOCH_LEN`` 4, k 1 and one event per       ambiguity Text. Entering sampled mode empties the      to be added
     cycle, with 10 triggers waiting. Trigger T             trigger queue, so a trigger decided before
     of PC entry E is decided in full mode in               the entry gives no batch unless its record
     cycle *c* and waits about 11 cycles. One               appeared before ``obs_sampled_o`` rose.
     epoch end puts the accesses decided from               Section 7 gives this as the legal values of
     about *c* + 2 in sampled mode, and the next            a missing trigger batch.
     returns those from about *c* + 7 to full
     mode. Section 5.2 empties every stream at
     the entry and discards merges and batches in
     flight, but does not name the trigger queue
     of 4.8. T is either discarded, or it pools
     at about *c* + 11 from the emptied stream
     and the merges made after the exit, and its
     record has a count between the trigger and
     the current count, as section 7 allows. The
     model cannot tell which is due, so it must
     also accept a design that loses triggers
     near a mode change.
110  k 1 and l 2, with triggers waiting. A        ambiguity Text, and design if needed. A trigger pools  to be added
     ``METHOD`` write sets k to 4 while trigger T           with the k and ordering that its access was
     of PC entry E, decided under k 1, waits.               processed with, and a merge applies the H of
     Section 4.7 pools a batch with the k in                the access that issued its predict. Section
     force when it is computed, and section 6.4             6.4 gives the ``obs_acc`` record from which
     leaves free which events in flight see the             a ``METHOD`` or ``CTRL`` write applies, as
     old value. T pools over position 1 and takes           5.1 does for the mode.
     at most 2 lines, or over positions 1 to 4
     and takes up to 8. The degree that the write
     reloads is shown on ``obs_degree_o``, but no
     output shows from which cycle the combiner
     uses the new k, nor the new H for a row that
     waits at the combiner across a write of H.
     The model cannot tell a right record from a
     wrong one.
111  S 15, one PC. The row of key X at index *j*  ambiguity Text. A row takes the slot of the newest     to be added
     merges and takes X's slot. The block spends            listed key of its line at a congruent index,
     most of the next 256 accesses of the PC in             and older copies are not looked at. The row
     sampled mode, where its lines, non-members             of an earlier predict of the same line then
     outside the sampled class, make no key, and            still shares one slot with the later key's
     leaves it before *j* + 256. X at *j* + 256             own row.
     is a member key processed in full mode, so
     the list of 8 holds X at *j* with its slot
     taken and X at *j* + 256 with its slot free,
     at congruent indices. The row of the new key
     hits, and 4.7 does not say which of the two
     slots holds its key. A design that takes the
     first match in slot order finds a taken slot
     and reports the row stale, and one that
     takes the newest match merges it at age 0.
112  S 1 and H 4, one PC with rows on chip. The   test      Text and model. Section 7 gives the outcome  to be added
     row of key X, listed in slot 2, is a hit               exactly. A record is stale when, at the
     held at the combiner behind triggers, and it           count given by its age and its place among
     merges in the cycle in which the access 8              the batch records of its entry, the entry
     keys later writes key Y into slot 2. A                 was reallocated, no key of the line is
     design whose flag write from the merge lands           listed at a congruent index, or that key's
     after the clear of the key write leaves slot           slot was taken by an earlier merge record,
     2 taken, so the row of Y is reported stale             and it is merged otherwise. The model
     although Y is listed and no row took its               requires this, which completes the fix of
     slot. A design that never clears a flag                case 93.
     loses every row once each slot has been
     taken. Section 7 still allows stale whenever
     the entry changed, which every access does,
     so the model accepts both designs in
     lockstep, and only the coverage falls.
==== ============================================ ========= ============================================ ==========================================

The cases below were also worked through and held.

* The shed rule never lets more than 16 triggers wait. At most one trigger is
  decided per cycle, and a trigger that enters the queue by the end of the
  cycle after its decision is in the count of every later decision, either in
  the queue or as the trigger of the cycle before.
* The stimulus of case 103 cannot hang under the new rule. At k 1, one event
  per cycle and S 4, four triggers wait after a few cycles, each row is then
  read after 8 cycles and leaves one more trigger waiting, and after roughly
  120 cycles triggers are shed, as 4.8 states. A row is read at least once in 9 cycles, so the lookup
  regains room in the row output and nothing waits without bound.
* At one event per two cycles an access issues at most one trigger and one
  predict, so triggers and rows never need more than one read per cycle on
  average. In a burst of 32 at one event per cycle, four triggers wait after
  at most three row reads and only a row read every 9 cycles adds one more,
  so at most about 8 wait when the burst ends and none is shed at the default
  point, as 4.8 states. Case 106 is such a burst.
* Two rows for one slot in adjacent cycles, as in case 92, are settled by the
  order of their ``obs_merge`` records, which section 7 reports. The first
  takes the slot and the second is stale and carries its age, so the key
  votes once and the model can follow it.
* A reallocation while a trigger waits drops the trigger without a record,
  and one while a row waits makes the row stale with no age. The model places
  both from the allocations that it follows and the order of the records.
* The ``obs_acc`` record adds up to 6 + 16 + 1 + 1 + 3 = 27 bits. ``VERSION``
  at 0x034 and counter 51 at 0x1CC take addresses that were unmapped, and
  both lie below ``PMU_CTRL``.

For this section the interface datasheet, including the change of its
sections 4.2, 4.7, 4.8, 7, 8.1 and 8.6, the requirements and this record were
read. No RTL, testbench, reference model or design note was opened, and no
test, model or synthesis run was made. This record was parsed with docutils,
which reported no error.

15.1 Resolution
---------------

The fixes taken for the cases of this section are listed below. The
datasheet was changed before the RTL and the reference model, and the
verification document gives the tests.

==== ============================================== ============================================
No.  Fix taken                                      Covered by
==== ============================================== ============================================
106  Design and text. Rows go ahead of triggers     ``make unit-combine`` (rows ahead of 4 to 11
     while fewer than 12 triggers wait and the      waiting triggers); top ``perf_latency``,
     oldest has waited less than 32 cycles, so a    ``perf_throughput`` (no batch trigger shed in
     row on chip waits for triggers only when the   either leg)
     queue is nearly full (datasheet 4.8).
107  Text and design. A row that has waited 8       ``make unit-combine`` (a trigger every cycle
     cycles goes first, and 4.8 names what it can   with rows waiting, ``a_row_wait_bound`` and
     still wait for, so the bound is 16 cycles.     ``a_row_turn_taken``); top ``batch_one_rate``,
     The design takes a row at the latest in the    ``batch_one_rate_l4``
     eighth cycle of its wait, and an assertion
     holds the bound of 16.
108  Observation and text. ``obs_req_o`` carries    top, every test (the queue check compares
     the trigger count at the start of the cycle    each ``obs_acc`` shed flag with the trigger
     and a bit for a trigger queued in the cycle    count), ``make unit-pctab``
     before. A shed trigger is not queued, and
     the shed flag is due exactly when the two
     add up to 16 (4.8, section 7).
109  Text. Entering sampled mode empties the        top ``sampled_fill``, ``throttle_mid_epoch``,
     trigger queue, and a trigger whose batch       ``perf_throttle`` (mode changes with
     record has not appeared when                   triggers waiting)
     ``obs_sampled_o`` rises gives no batch (5.2).
110  none. Section 6.4 leaves free which events in  not covered. The model accepts either value
     flight see a ``METHOD`` or ``CTRL`` write, and for a merge or batch in flight at a write,
     the model accepts either value for a merge or  so a design that applied the write to an
     batch in flight at the write.                  event it could not have reached would pass.
111  Text and design. A row matches every free      ``make unit-combine`` (two rows for one slot,
     slot that holds its key's line at a congruent  a tag miss that takes nothing),
     index, and a merged row takes all of them      ``make unit-pctab`` (takes of several slots)
     (4.7), so no ordering of the slots is needed.
112  Text and model. Section 7 gives the merge      top ``slot_one_row`` (fails unless rows are
     outcome exactly, and the model requires it at  judged stale at a taken slot),
     the count that the record's age gives. The     ``replay_slow_fill``; ``make unit-pctab`` (a
     PC table drops a slot written in the merge     write in the merge cycle and in the take
     cycle from the take, and a write in the take   cycle)
     cycle wins over the take.
==== ============================================== ============================================

For this resolution the unit targets of ``make unit`` and the top-level tests
named in the verification document were run on the changed tree. The
synthesis and the layout of the changed units were not run.

16. Findings of the release review
==================================

Before release 1.0 the RTL of ``wry_combine`` and ``wry_pctab`` and their
wiring in ``wry_top`` were read against sections 4.2, 4.7, 4.8, 5.2, 7, 8.1
and 8.6 of the datasheet by a reviewer who made no change to them, and the
testbench, the reference model, the test list and the mutant table were read
by a second reviewer, who worked from the datasheet and the port list and
tried each suspect as a fault planted in a copy of the tree. The cases are
listed below.

====  ============================================  =========  ============================================  ==========================================
No.   Failing case                                  Severity   Fix                                           Covered by
====  ============================================  =========  ============================================  ==========================================
113   One row is on offer in every cycle and        target     Design. Every queue entry counts its own      ``make unit-combine`` (a row taken before
      triggers are pushed in cycles 9, 10 and 11.              wait from its push, saturating at 32, and a   its turn while the oldest trigger has
      They are taken in cycles 43, 44 and 78,                  registered flag per entry marks 32, so the    waited over 37 cycles fails, and fails on
      because the wait of 4.8 was counted at the               head is urgent once the oldest trigger has    the old lines at cycle 13,128 with a wait
      head from the last pop, not from the push.               waited 32 cycles, as 4.8 states.              of 38). The longest trigger wait of the
      With 11 triggers waiting the last waits                                                                unit run fell from 145 to 34 cycles.
      about 11 × 33 cycles.
114   ``a_shed_batch_full``,                        test       The first now compares the shed decision      ``make unit-pctab``. The planted rule
      ``a_shed_batch_alone``,                                  with the trigger count and the trigger        "take wins over a key write" now fails
      ``a_written_slot_free`` and                              queued the cycle before, added as integers.   first at ``a_take_listed``.
      ``a_read_masked`` of ``wry_pctab`` restate               The other three were removed.
      the logic they check, so none can fail.
115   ``trig_live_q`` of ``wry_combine`` is a       style      Reset added and the label corrected. It is    lint and ``make unit-combine``
      control flag without reset, under a wrong                read only for queued entries, so no
      label.                                                   behaviour changes.
116   Bit 2 of ``obs_req_o`` (the head waits at     test       Test. The queue check requires the bit in     top ``batch_one_rate``, where the rule
      admission) tied to 0 passes every test,                  every cycle whose queue is not empty and      required the bit in 1,769 cycles and 144
      because no check requires the bit to be set.             whose head is not popped, as the pushes and   batch triggers were shed. With the bit
                                                               pops that follow show, so the bit is now      tied low at the port the test fails at
                                                               fixed in every cycle. ``batch_one_rate``      cycle 222.
                                                               fails unless the rule required the bit at
                                                               least once and a batch trigger was shed.
117   STATUS bits 3:0 (``SAMPLED`` and ``DEGREE``)  test       Test and text. Every STATUS read compares     top, every test that runs traffic.
      tied at ``wry_csr`` pass ``registers``,                  the two fields with ``obs_sampled_o`` and     ``sampled_short_epoch`` and
      ``sampled_short_epoch`` and                              ``obs_degree_o`` of the setup phase, which    ``bus_error_read`` fail with the two
      ``bus_error_read``, because the harness                  datasheet 8.5 now names, and the harness      inputs tied.
      masks them on every read while the block                 reads STATUS whenever mode or degree has
      runs.                                                    moved.
118   The degree kept at 4 through every epoch end  test       Test. A degree check follows every change of  top ``degree_at_epoch_end`` (fails with
      passes ``degree_at_epoch_end``, because the              ``obs_degree_o`` with the epoch counts of     the degree held, at the first halving).
      model takes the degree of ``obs_degree_o``               the harness and the rules of 5.1, and
      as given. Only ``make unit-thr`` checks the              requires the change an epoch end gives.
      rule of 5.1.
119   A listed known failure that fails for a new   test       Test. A listed failure is expected only when  the runner, shown with a stand-in harness
      reason is counted as expected, because the               its listed reason is part of the run's        outside the tree. No committed test.
      list is matched on the test name alone.                  failure reason.
120   An ``obs_batch`` count of 17 to 31 over 16    test       Test. The model keeps the 5-bit count and     every test with batches. The refusal was
      correct lines compares equal, because the                refuses a count above 16.                     shown with a program outside the tree.
      decoder clamps the count to 16.
121   Mutants M01 and M24 sit on continuation       test       M01 redrawn over the result forward of        M01 killed by the model comparison of
      lines of assertions, which the drawing                   wry_rowupd once its assertion was replaced.   unit-rowupd. M24 is killed only by its own
      script does not skip, so a kill shows only               M24 stays.                                    changed assertion.
      that the changed assertion fires.
122   ``perf_latency`` counts only key events with  test       Test. Each access of the last pass is         top ``perf_latency`` (256 key events, 12
      a prefetch within 48 cycles and needs 8 of               offered alone and settled before the next.    cycles each). A planted stage of delay on
      them, so a fault that delays some prefetches             Every key event with a predict hit whose      the issue path fails it at 13 cycles with
      past 48 cycles passes.                                   merge or trigger batch issues a line is       the model in step.
                                                               measured to the first issue, which the
                                                               model attributes to its batch, and at least
                                                               32 events are required.
====  ============================================  =========  ============================================  ==========================================

The RTL and the verification files named above were read in full. The RTL
of the other units, the layout flow and the documents other than the
datasheet were not part of this review.

16.1 Resolution
---------------

Cases 113, 114, 115 and 117 to 120 were fixed. The design changes of 113 to
115 leave the datasheet as it was, and the text of 117 adds the read timing
of two STATUS fields, which the datasheet had left open. The first run of
the STATUS check read the setup-phase values, so the datasheet gives that
cycle. Case 121 is kept as a known weakness, and cases 116 and 122 were
fixed in the tests of the release candidate. For this
resolution ``make unit-combine`` and ``make unit-pctab`` and the top-level
tests named above were run on the changed tree, each planted fault on a copy
of it. The whole-top synthesis and the test runs of the release revision are
given in *Wryneck-PF Synthesis and Timing* and *Wryneck-PF Top-Level
Verification*.

17. Translation prefetching
===========================

The *Wryneck-PF Translation Prefetching Specification* was read, with the
requirements only, by a reviewer who had no part in it, before any RTL. Cases
123 to 136 are the faults it showed. Cases 137 to 140 were found when the
plan of the feature was reviewed, and the specification already answered
them. They are kept here with their fix as the specification now states it.
Section numbers in the table are those of the specification unless the
datasheet is named.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
123  A line of partition 2 is presented and the   hang      Lines in the translation queue and on the    a flush and an invalidate of the partition
     MMU holds ``mmu_pf_ready_i`` low, and then a           translation prefetch port are not requests   with a line presented and the ready held
     flush of partition 2 is written. If the line           of the partition for command completion      low, each completing with ``WALK_DONE``.
     counted as a request of the partition, the             (sections 2, 10 and 13.7).                   Not yet run, the RTL is not built.
     flush would never complete and ``CMD_BUSY``
     would refuse every later command.
124  With L2 events at one per two cycles and MMU ambiguity A free cycle is defined once (section 4): no ``perf_throughput`` with MMU events at one
     events at one per 8, the L2 skid buffer                L2 handshake in it and no access in the skid per 8 cycles, no MMU event dropped and
     could be judged empty before or after the              buffer of datasheet section 3 at its start.  every entry checked in lockstep. Not yet
     pop of a cycle, and under one reading no               Bits 20:16 of ``obs_req_o`` give that        run, the RTL is not built.
     cycle is free and MMU events are dropped. No           occupancy, against which bit 16 of
     output showed the occupancy for the entry              ``obs_mmu_o`` is checked.
     check.
125  An MMU key access that enters just before a  target    Translation requests wait in a 4-entry queue ``perf_throughput`` with MMU events at one
     burst pushes a predict and a training into             of their own and are shed, counted, when 4   per 8 cycles and rows of both classes on
     the data queue, and their row-update write             are in flight. Data requests are admitted    chip, with no data request shed. Not yet
     takes the data-array port in the burst.                first, and a translation row-update write    run, the RTL is not built.
     Either adds one entry to the burst peak of             yields the port to data reads for at most 2
     6, so a data training is shed.                         consecutive cycles (section 5). The
                                                            remaining exposure is stated in section 12.
126  An MMU key access that trains enters at t    target    The queue, admission and port rules of case  ``perf_latency`` with MMU events at one
     and an L2 key event with its row on chip at            125, and a translation request is admitted   per 8 cycles. Not yet run, the RTL is not
     t + 1, so the data predict reaches the                 only while no training of its row awaits its built.
     metadata cache a cycle late behind the                 write. The claim is deleted, and section 12
     translation predict and training, and the              gives the 12-cycle budget and why it holds
     translation write can hold its data read. No           with MMU events at one per 8 cycles.
     stage budget was given to check the latency
     claim against.
127  An epoch end returns the block to full mode. ambiguity The exit rule wins. A table in section 7     ``degree_at_epoch_end`` with MMU events,
     The full-mode rule doubles the translation             gives the translation degree for each mode   across an exit with high translation
     degree while the exit rule sets it to 1, and           change, and a return to full mode sets both  accuracy. Not yet run, the RTL is not
     no order was given.                                    degrees to 1.                                built.
128  The ready is held low past ``STALE_LIMIT``   ambiguity For translation lines, sampled mode is       the held-ready test of case 138, raising
     and across an epoch end that enters sampled            ``obs_sampled_o`` of the cycle. A transfer   the ready in the entry cycle. Not yet run,
     mode, then raised in the cycle in which                in the entry cycle is taken in sampled mode, the RTL is not built.
     ``obs_sampled_o`` rises. Whether the                   counted as issued, with no insertion and no
     transfer is in sampled mode decides the                lookup (section 6).
     recent-filter insertion, the lookup and the
     metadata-prefetch counters.
129  Three of the four lookup entries are taken,  ambiguity The data lookup is queued first and the      ``xlat_lookup_full``: both ports issuing
     none leaves, and both ports issue in one               translation lookup counts it. It is dropped  in every cycle with the lookup queue full,
     cycle. The lookup queue receives two                   and counted when the entries taken, less one in lockstep. Not yet run, the RTL is not
     entries, and the drop rule of datasheet                that leaves, plus the data lookup number     built.
     section 4.9 was written for one issue per              four (section 6).
     cycle, so ``MDPF_DROP_WAIT`` and the
     metadata prefetches differ between readings.
130  A data line and a translation page with the  ambiguity The data line is inserted first, and the     ``xlat_recent_same_set``: pairs of lines
     same set index of the recent filter issue at           translation line becomes the newest of the   of one set issued at one edge, in
     one edge into a full set. The order of the             set (section 6).                             lockstep. Not yet run, the RTL is not
     two insertions, and so which lines the set                                                          built.
     keeps, was undefined.
131  Data trainings with a very low match rate    learning  Kept. Only data-class trainings decide the   top ``xlat_mode_data_idle``, which
     run beside a well-matched page chase, so the           mode, and section 7 states as specified      requires the block to stay in sampled mode
     block enters sampled mode and stops                    behaviour that translation prefetching stops with no translation line queued. Not yet
     translation predicts. If the data then goes            in sampled mode and that the block stays     run, the RTL is not built.
     idle, no data training fires the exit rule             there in this case.
     and the learned chase stays off.
132  Datasheet section 5.1 and ``EPOCH_LEN``      ambiguity Sections 13.1, 13.6, 13.9 and 13.11          ``xlat_epoch_numbering``: short epochs
     counted accepted events and datasheet                  change datasheet sections 2.1, 5.1, 8.1 and  with MMU events filtered and dropped at
     section 2.1 numbered every accepted event,             8.5. An epoch is ``EPOCH_LEN`` numbered      the handshake, epoch ends checked against
     so MMU events filtered or dropped at the               events, an MMU event takes its number at     the model. Not yet run, the RTL is not
     handshake would have shortened epochs. The             pipeline entry, and section 13.6 uses the    built.
     low-accuracy rule of datasheet section 5.1             data degree.
     named the degree in force without a class.
133  Section 9 gave old widths of 21, 33 and 647  ambiguity Datasheet section 7 gives the three layouts, every lockstep test, which decodes the
     bits for ``obs_upd_o``, ``obs_merge_o`` and            taken from its field lists and the package   three records with their class bits. Not
     ``obs_batch_o``, which the datasheet never             of release 1.0. The ``obs_upd`` outcome is 3 yet run, the RTL is not built.
     stated. The listed ``obs_upd`` fields added            bits wide.
     up to 20 bits, and no layout of the three
     records was given.
134  ``CTRL.XLAT_EN`` is written while MMU events ambiguity Rule 2 takes ``XLAT_EN`` as it stood before  ``xlat_enable_edge``: writes toggling
     arrive. Rule 2 had no effect edge, and bit             the handshake edge, so a handshake at the    ``XLAT_EN`` with an MMU event in every
     18 of ``obs_mmu_o`` was not among the                  edge that ends the write's access cycle sees cycle, bit 18 checked per event. Not yet
     decisions, so the model could not check it.            the old value (section 4). Bit 18 is then    run, the RTL is not built.
                                                            exact and not a decision.
135  Section 5 claimed that the share keeps       style     Reworded. The share bounds the translation   text only. The share assertion of case 140
     translation work from taking the writeback             requests in flight and the miss registers    covers the bound. Not yet run, the RTL is
     slots, but translation rows fill cache ways,           and replay entries they hold, and not cache  not built.
     and their later evictions take writeback               ways or writeback entries (section 5).
     entries, without any bound from the share.
136  ``rst_ni`` falls near a rising edge while a  ambiguity An edge at which ``rst_ni`` is low lies      ``xlat_reset_presented``: reset asserted
     translation prefetch is presented and the              within the reset and is no transfer on       with a line presented and the ready high,
     ready is high, with an MMU that is not reset           either MMU port. An MMU not reset with the   the MMU model kept out of reset. Not yet
     with the block. Whether that edge is a                 block must take none there (section 11).     run, the RTL is not built.
     transfer was undefined.
137  If MMU events took pipeline cycles ahead of  target    MMU events enter the pipeline only in free   ``perf_latency`` and ``perf_throughput``
     L2 events, a 32-event L2 burst meeting MMU             cycles, from an 8-entry skid buffer whose    with MMU events at one per 8 cycles, the
     events at one per 8 cycles would end 3                 overflow is dropped and counted (section 4). L2 latency unchanged and no MMU event
     cycles late, and its last key events would             Section 12 gives the budget with translation dropped. Not yet run, the RTL is not
     prefetch at cycles 13 to 15.                           work.                                        built.
138  The MMU holds the ready low, and a           protocol  A presented line stays until it is taken,    a test that holds the translation ready
     sampled-mode entry or the staleness limit              staleness and the sampled-mode flush remove  low across a sampled-mode entry and past
     drops the presented line at the edge where             only the lines behind it, and its output     the staleness limit, then raises it, every
     the ready rises, or the gated issue clock              register and handshake run on the ungated    transfer checked against the model with
     stops the pop while the ready takes the                clock (sections 2 and 6).                    the handshake assertions on. Not yet run,
     line. The line is withdrawn or sent twice.                                                          the RTL is not built.
139  With both classes counted in the mode rules, target    The mode rules count data-class trainings    ``perf_throttle`` beside a learned
     a learned list walk beside uncorrelated                and prefetches only, an epoch without a data translation stream, and a learned list
     translations enters sampled mode.                      training keeps its mode, and translation     walk beside uncorrelated translations that
     Uncorrelated data beside a learned page                counts set only the translation degree       stays in full mode. Not yet run, the RTL
     chase can flip the mode every epoch, missing           (section 7).                                 is not built.
     the return or the eightfold cut.
140  With translation keys at one per 32 cycles   target    Translation requests wait in a queue of      a data walk with rows on chip beside a
     and their rows off chip, translation fills             their own, at most 4 are in flight and the   cold translation workload, with no data
     hold 7 to 13 of the 16 miss registers. Data            rest are shed and counted, and data requests request shed and an assertion that at most
     predicts wait at admission, and the request            are admitted first (section 5).              4 translation requests are in flight. Not
     queue sheds data requests.                                                                          yet run, the RTL is not built.
==== ============================================ ========= ============================================ ==========================================

Every fix above is now in the translation prefetching specification, which
parses without warning in docutils. The fix of case 126 adds one admission
condition beyond the review, so that no translation request waits in the
lookup for an update of its own row. The notes "not yet run" in the table
give the state at that review, before the RTL was built.

17.1 Runs on the built RTL
--------------------------

The cases were run again once the RTL, the model and the tests of the
feature were built, each in lockstep with the model on the full build. The
results are listed below. The two perf tests ran under ``make test-all``
settings as single runs, and the rest in ``make test``.

========  ==========================================  ==============================================
Case      Test                                        Result
========  ==========================================  ==============================================
123       ``xlat_fence``                              pass, flush and invalidate complete with a line
                                                      presented and the ready low
124, 125  ``perf_throughput_xlat``                    pass once MMU events flow through both
                                                      measured legs (see below)
126, 137  ``perf_latency_xlat``                       pass at seed 22 once MMU events flow through
                                                      the measured pass, and one key at 13 cycles
                                                      at seeds 2, 3 and 23 (``perf_latency_xlat_2``)
127       ``xlat_degree_epoch``                       pass
128, 138  ``xlat_sampled_ready_low``                  pass
129       ``xlat_lookup_full``                        pass
130       ``xlat_recent_same_set``                    pass
131       ``xlat_mode_data_idle``                     pass once the data walk runs through a 16 KB
                                                      L2 (see below)
132       ``xlat_epoch_numbering``                    pass
133       every lockstep test                         pass, records decoded with their class bits
134       ``xlat_enable_edge``                        pass
135       assertion ``a_xlat_share_max``              holds in every run
136       ``xlat_reset_presented``                    pass
139       ``xlat_throttle``                           pass once full mode is required from the third
                                                      pass (see below)
140       ``xlat_cold_share``                         pass, no data request shed
========  ==========================================  ==============================================

Both failures of the first runs were in the tests. In ``xlat_mode_data_idle``
the data walk of 1,024 lines ran through the default 2 MB L2 and so reached
the block on its first pass only, with no data training afterwards. In
``xlat_throttle`` the walk starts from reset, and datasheet section 5.2 gives
full mode for such a walk from its third pass, not its second. Both tests were
corrected and pass with the RTL unchanged (*Wryneck-PF Top-Level Verification*,
section 5.2). The first runs of ``perf_throughput_xlat`` and
``perf_latency_xlat`` measured no MMU event at all, because the warm-up ran
until the MMU trace was used up. Both tests now end the warm-up on the data
stop point and fail a leg that sees no MMU event, fewer than one per
``--xpace`` interval, or an access in sampled mode (*Wryneck-PF Top-Level
Verification*, section 10.25).

For cases 131 and 139 six faults of the mode rule were planted, one at a
time, on scratch copies of the RTL (never in the product) and run against
the two tests on the full build. Translation trainings counted with their
matches, or without them, fail both tests through the model's check of each
mode change. Two faults passed both: translation trainings counted in the
rate with their matches left out and the empty-epoch rule kept to data, and
a translation queue that ignores sampled mode. ``xlat_throttle_dense`` and
``xlat_sampled_queued`` were added for them, and each fails on its fault and
passes on the RTL. The faults of the other cases were not planted.


18. Defects after the translation build
=======================================

Cases 141 to 147 were read from the RTL and seen at the ports in
simulation, or found in the constraints, and each was mended with a test
that fails on the revision before the mend. Cases 148 to 154 come from a
reviewer who had no part in the design and read only the requirements and
the changed sections on admission order, memory latency and the writeback
count. Cases 155 to 162 come from a second such reviewer, who read the
changed sections on the sampled-mode write-around and the stale limit.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
141  Only partition 0 enabled at size 0, three    data corr Each data request carries a mask of the      ``row_order_classes``, unit cases
     MMU events then 24 L2 misses per round. A    uption    older queued translation requests of its     ``xlat_order_one_row`` and
     data training of the one row is admitted               partition and row, and the data head is held ``random_order_both_classes`` of
     while an older translation training of the             while its mask is set, the translation head  ``wry_mdc``, the one-row run of
     row still waits in the translation request             going in its place (translation              ``wry_pctab``. Pass.
     queue, because that queue is served only               specification, section 5).
     when the data queue is empty.
142  A line is offered with the ready low and     protocol  The stale verdict of the head is registered  ``stale_limit_lowered`` and the limit,
     ``ISSUE.STALE_LIMIT`` is lowered, or raised  violation with the request, so staleness is judged by  raised-limit and probe-on cases of the
     to 12 with a second line queued. The head is           the limit of the cycle before and an offered ``wry_pfq`` unit test. Pass.
     dropped as stale while offered, or the                 line is never dropped (datasheet sections
     payload changes without a transfer.                    2.2 and 4.9). The probe enable under an
                                                            offered line was mended the same way.
143  A predict misses with 395 to 400-cycle reads data corr The generation is 20 bits, reads are issued  ``realloc_wrap_16`` and
     while its PC way is reallocated 16 times.    uption    round robin, and datasheet section 1.1       ``realloc_wrap_16_part``, and the
     The 4-bit generation wraps and the row is              bounds memory latency at 4,096 cycles. No    reallocation cases of the ``wry_combine``
     judged against the new owner.                          bound below 2^20 cycles is shown for a       unit test. Pass. The bound is open (cases
                                                            predict of either class (cases 168 and 169). 168 and 169).
144  A flush with ``BRESP`` SLVERR on one of its  counter   ``WRITEBACKS`` counts at the B response, and ``flush_write_error`` and ``make unit-wb-
     first writes. A write handed to              error     a withdrawn write goes back to pending,      count``. Pass.
     ``wry_mdmem`` and withdrawn before AW is               where it is discarded and counted in
     counted in ``WRITEBACKS``.                             ``WB_DISCARD`` once.
145  The synchronized reset is made a false path  timing    Recovery and removal are timed from a flop-  ``make pnr`` of the units laid out on the
     in every unit layout, so its release is                launched reset input, with a false path only new constraints (README).
     timed at no reset flop.                                on the synchronizer's own input (Wryneck-PF
                                                            Synthesis and Timing, section 2).
146  Input minimum delays assume 50 ps of hold    timing    Output minimum delays ask for the hold that  as case 145.
     from the driving unit while outputs are                inputs assume, and every port has a driving
     asked for none, and ports have no load or              cell and a load (Wryneck-PF Synthesis and
     driver.                                                Timing, section 2).
147  Eight PCs at one event per two cycles with   target    A sampled-mode data training that misses is  ``perf_throttle_rated`` (141.7 times) and
     rows off chip. Full mode is held by its 16   missed    written around the data array (datasheet     ``write_around``. Pass.
     miss registers and sampled mode keeps its              sections 5.2 and 6.1).
     trainings, so the cut is 3.4 to 3.8 times
     against 8.
==== ============================================ ========= ============================================ ==========================================

18.1 Review of admission order and memory latency
-------------------------------------------------

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
148  A read of partition p fails while a flush of hang      None in the RTL, which drops p's rows from   No dedicated test. ``bus_error_read`` and
     q runs and p's dirty rows wait in the                  the error on. Datasheet section 6.3 now says ``invalidate_errors`` run errors during
     writeback buffer without AW. Read literally,           so.                                          walks.
     p's rows are neither written nor discarded
     until its invalidate starts, so the buffer
     fills and the flush of q never ends.
149  A translation predict is queued while an L2  hang      A translation head that has waited 32 cycles unit cases ``xlat_aged_busy_data`` and
     walk keeps the data request queue busy. It             goes ahead of the data head unless an older  ``xlat_aged_held``, assertion
     is never admitted, the share fills, and its            data request of its row is queued            ``a_xreq_first_taken``. Pass. No derived
     row can return after 2^20 cycles.                      (translation specification, section 5).      bound below 2^20 (case 169).
150  A flush of partition p while a translation   hang      Bounded by the mend of case 149.             as case 149. No top-level test.
     request of p waits behind a busy data queue.
     The request is discarded only at admission,
     so the command stays open.
151  A page V equal to L xor 8 shares the row of  target    Stated as an exception to the latency figure none, a known weakness.
     data line L. A translation training of V     missed    (translation specification, section 5).
     queued ahead of L's key predict delays it
     past 12 cycles.
152  A bus error during a flush of the same       ambiguity Datasheet section 6.3 and counter 49.        none beyond ``flush_write_error``.
     partition with a walker row in the buffer
     before AW. The text did not say whether the
     flush writes it, and ``WB_DISCARD`` did not
     count it.
153  A ``PMU_CTRL`` clear between AW and B, or a  counter   Both count at the B response, OKAY or not,   ``flush_write_error`` for the error B and
     B with an error. ``WRITEBACKS`` and          error     and the clear rule of section 8.6 is stated. the count at B. No test writes
     ``DRAM_WRITE_BYTES`` timing was undefined.                                                          ``PMU_CTRL`` between AW and B.
154  The latency rule of section 1.1 cannot be    ambiguity Section 2.4 states the block's readiness and none.
     met if the block holds a ready low or delays           W timing.
     W.
==== ============================================ ========= ============================================ ==========================================

18.2 Review of the write-around and the stale limit
---------------------------------------------------

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
155  ``ISSUE`` written to change only             protocol  Mended as case 188.                          ``credits_kept_stale_write``. Pass.
     ``STALE_LIMIT`` while the L2 holds 16        violation
     prefetches. The count is reloaded to 16, so
     the L2 can receive 17 on 16 slots.
156  "Normally not installed" left open when a    ambiguity Datasheet section 6.1 gives the exact        ``write_around`` and the unit cases
     training is written around (no free                    condition, judged when the fill enters the   ``sampled_training_written_around`` and
     writeback entry, joins, mode change, clean             lookup stage.                                ``sampled_training_joined``. Pass.
     or dirty install).
157  A hot sampled-class key whose row stays      ambiguity Datasheet section 5.2 states the condition   ``perf_throttle_rated``.
     cached beside fresh keys of the other                  of the claim.
     classes. The eightfold cut does not follow.
158  A second training of the row reaches the tag data corr None in the RTL, where the changed row takes unit case ``sampled_training_joined``,
     compare after the first leaves the row       uption    its writeback entry in the cycle the miss    formal task ``mdc_order_around`` to depth
     update and before its row is in the                    register is freed and a later request joins  20.
     writeback buffer, and reads DRAM without it.           the miss register until then. Datasheet
                                                            section 6.1 says so.
159  A limit lowered from 10 to 5 with the        ambiguity Datasheet section 4.9: the line stays        ``wry_pfq`` unit test.
     offered line stale by the old limit in the             offered unless it is stale by the old limit.
     next cycle. Two readings.
160  ``PROBE_EN`` set, cleared or toggled with    ambiguity Closed by datasheet 4.9 (cases 206, 209).    unit cases ``withdrawn unprobed``
                                                                                                         and ``probe clear`` of ``unit-pfq``.
     lines queued unprobed or a probe
     outstanding.
161  A fence of the partition of an offered line. ambiguity Open.                                        none, a known weakness.
     The cycle in which the fence begins for the
     issue queue is not tied to a port.
162  The write-around condition differed between  ambiguity Section 5.2 cites 6.1 and states that        none.
     datasheet sections 5.2 and 6.1, and the                translation trainings are installed.
     translation class was not named.
==== ============================================ ========= ============================================ ==========================================

19. Defects after the row-order mend
====================================

Cases 163 to 169 were found by directed tests, a review of the RTL and a
derivation of the wait of a predict, and cases 170 and 171 in the
testbench. Cases 172 and 173 come from unit and top synthesis on the
composed constraints. Each mended case has a test that fails on the revision
before the mend.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
163  H 2, S 1, a page equal to a data key line    target    None in the RTL. The translation             ``xlat_alias_latency``, an expected
     with bit 3 set, so both share a row. The MMU           specification (sections 5 and 12) exempts    failure.
     event of the page arrives 1 to 9 cycles                the case from the latency figure, which the
     before the L2 key event of the line, with              requirements do not.
     both rows on chip. The data predict waits
     for the older translation training of its
     row, and the first prefetch leaves after 13
     to 21 cycles.
164  Data events at one per 2 cycles with rows on target    The data head is held for an aged            ``xlat_aged_hold`` and the unit cases
     chip, beside an aged translation head whose            translation head only in a cycle in which    ``aged head, busy row``, ``aged head, row
     own row waits for a fill. The data head is             that head is admitted (translation           freed`` and ``aged head, same row`` of
     held for the aged head while the head cannot           specification, section 5).                   ``wry_mdc``. Pass.
     enter, so no data request is admitted for
     332 cycles and 80 are shed.
165  A sampled-mode fill enters the lookup stage  counter   The write-around is decided in the fill's    unit case ``write-around decided at
     with no writeback entry free while a result            first cycle in the lookup stage only         entry``. Pass.
     holds the array port, and an entry frees in            (``a_around_at_entry``).
     the next cycle. The fill is written around,
     where the datasheet asks for an install.
166  A miss register allocated by a metadata      ambiguity Datasheet section 6.1 names the register     none, wording.
     prefetch that one data training joins. The             allocated by a data training with no other
     datasheet read as if such a fill could be              request joined.
     written around, and the RTL never does so.
167  The lookup stage kept a drop input that the  style     The input, the constant terms and the empty  ``make unit-mdc`` with the same figures in
     cache ties to zero, so its victim and walk             discard backlog are removed, with no change  every case, ``make formal``. Pass.
     drop terms and a discard count were                    in behaviour.
     constant, and two comments described logic
     that no longer acted.
168  A predict of row R misses and returns first, hang      The waiter list is closed once the fill is   unit case ``hot row beside a fill`` with
     a predict of row X returns while R holds the           in the array, and later requests of the row  ``a_fill_release_bound``. Pass.
     fill register, and predicts of R then arrive           wait in the hold register until the fill
     at least once every 4 cycles. Every request            register is released (*Metadata Cache
     of R joins the draining waiter list, so X's            (wry_mdc) Design Notes*, section 4.4).
     fill waits 4,000 cycles at unit level and
     240,000 at the top level.
169  Trainings of 10 to 16 rows of one set in     target    Open. Loading the DRAM fill first can        none, a known weakness.
     turn. Fills from the writeback buffer are              deadlock on a pinned buffer entry, so no
     loaded ahead of DRAM fills, and a DRAM fill            limit is derived (same notes, section 10).
     waited up to 968 cycles in a probe.
170  The model judged a merge record of a PC      test gap  The model fails a merge or tag-miss record   ``realloc_wrap_16`` and
     entry reallocated since its predict against            of an allocation older than one that has     ``realloc_wrap_16_part`` diverge in the
     the old allocation with no limit, so only a            already given a record (*Wryneck-PF          model on a copy with a 4-bit generation.
     test's own check saw a merge across a                  Top-Level Verification*, section 4.1).       Pass on the RTL.
     reallocation.
171  The harness accepted ``FILLS``,              test gap  The five memory counters are counted from    every bus-error test. Pass.
     ``WRITEBACKS`` and the DRAM byte counts                the AXI model and compared exactly (same
     short by the number of bus errors.                     document, section 4.4).
172  ``make synth DESIGN=wry_combine``: the write timing    The macros take their write enable from an   ``make synth DESIGN=wry_combine``, 161.1
     valid of the cut drives the write enables of           inverted register copy (*Wryneck-PF          ps. Pass.
     the 22 stream macros through one unsized               Synthesis and Timing*, section 6.13).
     inverter, and 123 pool bits fail by 78.4 ps.
173  ``make synth DESIGN=wry_top``: the path from timing    Open. Not changed in the RTL (same document, none, a known issue.
     ``ev_valid_i`` through the skid bypass of              section 6.13).
     ``wry_evin`` to the history read address of
     ``wry_pctab`` fails by 232.7 ps, on two
     unsized drivers of macro address nets.
==== ============================================ ========= ============================================ ==========================================

19.1 Review of the admission rule
---------------------------------

Cases 174 to 179 come from a reviewer who had no part in the design and read
only the requirements, the datasheet and the translation specification after
the mend of case 164.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
174  A translation head aged under section 5 is   ambiguity Section 12 names the two exceptions of       none, wording.
     admitted in the cycle in which an L2 key               section 5.
     event's predict would go, so the predict
     goes a cycle later, while section 12 of the
     translation specification said translation
     work took none of the 12 cycles.
175  A translation request X of row Q waits for   target    Open. Section 5 states that the hold can     none, a known weakness, reasoned only.
     its row's fill at the head of the                      last a fill. No test.
     translation queue, and a predict Y of a page
     on the row of an on-chip data key line L is
     queued behind it. L's predict is held for Y,
     so every data request waits about a fill,
     and about 90 are shed.
176  The admission table of section 10 admitted   ambiguity The table refers to section 5.               none, wording.
     an aged translation head whenever its row
     was free, without the older data request and
     the miss register clauses of section 5,
     which would admit it ahead of an older data
     training of its row.
177  The admission order of requests of different ambiguity Section 5 states that only the event order   none, wording.
     rows is stated in terms of internal stages             of each row and the bounds are specified.
     that the ports do not show.
178  Section 5 claimed that the trainings an aged ambiguity Section 5 states that no bound has been      none, wording.
     head waits for complete within a fill that             shown, as for case 169.
     datasheet section 1.1 bounds.
179  A translation row-update write and a         ambiguity Section 5 states that the write yields to a  none, wording.
     translation read of the data array in one              data predict or training in the lookup stage
     cycle. The yield named only data lookup                only, and that a translation request waits.
     reads, with no winner for a translation
     read.
==== ============================================ ========= ============================================ ==========================================


19.2 Review of the closed waiter list
-------------------------------------

Cases 180 to 187 come from a reviewer who had no part in the design and read
only the requirements, the datasheet, the translation specification and the
design notes of the metadata cache after the mend of case 168. Case 180 was
run, the others were reasoned.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
180  A conflict walk of 64 lines in one set with  test gap  The progress check allows 8,192 cycles, two  ``hold_slow_memory``, which fails on the
     3,000-cycle memory, which datasheet section            write latencies of the memory rule.          earlier bound. Pass.
     1.1 allows. A fill waits in S1 for a write
     response to free a writeback entry, and
     ``a_hold_progress`` fires after 1,024 cycles
     of a full hold register.
181  A write-around with a joined request, or a   ambiguity *Metadata Cache (wry_mdc) Design Notes*,     none, wording.
     walker step in S1 when a fill is loaded. The           section 4.4, names both as outside *M*.
     fill-wait bound *M* left out both.
182  A request joins the waiter list in the cycle ambiguity None in the RTL, whose release needs no join ``a_closed_no_join``, reasoned.
     in which the list could be released. The               in the cycle. Section 4.4 of the same notes
     notes did not say whether the miss register            says so.
     is kept.
183  A translation head of a free row ages while  ambiguity Section 5 names the empty hold register in   none, wording.
     a data request of a closed row waits in the            the bound.
     hold register. The 32-cycle admission bound
     of the translation specification ignored the
     hold register.
184  Translation rows off chip and MMU events at  target    Section 5 of the translation specification   none, a known weakness, reasoned.
     one per 8 cycles. A translation request of a           lists the case among those outside the
     closed row waits in the hold register when             latency figure. Not changed in the RTL.
     an L2 key event's predict arrives, and its
     first prefetch leaves after about 14 cycles.
185  A predict that arrives after the waiter list ambiguity Datasheet section 6.1 states that a later    none, wording.
     closed is a new lookup, which the                      request of any kind waits at admission and
     datasheet's accounting of 6.1 did not                  then looks the row up as a new access.
     describe, nor a metadata prefetch of a
     closed row.
186  A row judged at the combiner after 2^20      ambiguity Both measure it from the push of the predict none, a known weakness.
     cycles, and the two documents measured the             to the judgement at the combiner. The
     window to different events.                            missing bound stays open (case 169).
187  The release of a deferred fill's miss        ambiguity Section 4.4 of the notes gives one release   none, wording.
     register was stated twice with different               rule with every condition.
     conditions.
==== ============================================ ========= ============================================ ==========================================

20. Credits across register writes
==================================

Case 188 was found by a directed top-level run. Cases 189 to 205 come from
a reviewer who had no part in the design and read only the requirements and
the datasheet after the mend of case 188. Case 200 was also found by the unit
test of ``wry_pfq``. The cases were reasoned, and the test named beside each
was run on the mended RTL.

==== ============================================ ========= ============================================ ==========================================
No.  Failing case                                 Severity  Fix                                          Covered by
==== ============================================ ========= ============================================ ==========================================
188  ``CTRL`` 0x29, ``ISSUE`` at its reset value, protocol  ``wry_pfq`` counts the prefetches            ``credits_kept_issue_same`` and
     credits returned 2,500 to 3,000 cycles after violation outstanding and holds a credit while they    ``credits_kept_stale_write``, which fail
     each transfer. After 16 transfers with no              are fewer than ``CREDITS``, so an ``ISSUE``  on the revision before the mend, the
     credit back, ``ISSUE`` is written with its             write changes the credits held only through  credit cases of ``make unit-pfq``,
     own value, or with a new ``STALE_LIMIT``               a new ``CREDITS`` value. The reload pulse of assertions ``top_pf_credit`` and
     only. The count is reloaded to 16, and the             ``wry_csr`` is removed. Datasheet sections   ``pfq_credit_withdraw``. Pass.
     L2 receives 16 more prefetches on 16                   2.2 and 4.9 state the rule.
     credits.
189  ``CREDITS`` lowered below the prefetches     ambiguity Datasheet section 4.9 states that every      ``credits_lowered_withdraw``, which fails
     outstanding, or lowered in the access cycle            transfer is made below the value in force,   on the revision before the mend. Pass.
     of a transfer. The datasheet said the                  and that the L2 may hold up to the largest
     prefetches outstanding never exceed                    value in force since its oldest outstanding
     ``CREDITS``, which no design can keep.                 prefetch was transferred.
190  A credit pulse in the cycle of a transfer    ambiguity Datasheet section 2.2 lets the L2 return a   none, wording.
     with none outstanding. Judged before the               prefetch at the earliest in the cycle after
     transfer, it is ignored and one credit is              its transfer, and section 4.9 counts
     lost for good.                                         transfers and returns of earlier cycles.
191  ``pf_credit_i`` high in two consecutive      ambiguity Datasheet section 2.2 counts every cycle in  unit cases credit idle (a pulse in every
     cycles. Read as one pulse, a credit leaks.             which the input is high as one return.       cycle) and credit full. Pass.
192  The L2 keeps a credit for good. Nothing      ambiguity Datasheet section 2.2 requires exactly one   none, wording.
     obliged it to return one per request, so no            return for every request taken, once its
     progress can be stated.                                entry is freed.
193  A reset while the L2 holds ``CREDITS``       ambiguity Datasheet section 1.1 makes the L2 abandon   ``reset_mid_traffic``, whose L2 model is
     prefetches. The block restarts with none               the prefetches outstanding at reset and send reset with the block. Pass.
     outstanding, and late returns of the old               no pulse for them.
     prefetches would count against new ones.
194  Credit returns while the clock of the issue  test gap  None in the RTL, which counts returns on the ``perf_throttle`` (case 7). Pass.
     queue is stopped in sampled mode.                      free-running clock. Datasheet sections 4.9
                                                            and 5.2 say so.
195  Section 2.2 named only a ``CREDITS`` write   ambiguity Datasheet section 2.2 names any ``ISSUE``    none, wording.
     down to the prefetches outstanding, not one            write that leaves no credit.
     below them, as a cause of a fall.
196  A credit return in the cycle after the       ambiguity Datasheet section 4.9: the count of a cycle  unit case credit cycle. Pass.
     access cycle of a lowering write. Whether              takes the returns of earlier cycles only, so
     the offered line transfers or is withdrawn             the line is withdrawn.
     was not stated.
197  A withdrawn line was offered again "once a   ambiguity Datasheet section 4.9: the line is offered   unit cases credit lower and credit raise,
     credit returns", too early after a large cut           again after the block holds a credit.        ``credits_raised_resume``. Pass.
     and too late after a second write that
     raises ``CREDITS``.
198  One ``ISSUE`` write lowers ``CREDITS`` and   ambiguity Datasheet section 4.9: the withdrawal comes  unit case credit stale, with the two
     ``STALE_LIMIT`` together. The stale rule               first, and the line is dropped as stale in   fields in separate writes. The single
     kept the line offered in the cycle after the           the cycle after.                             write is reasoned.
     access cycle, the credit rule withdrew it.
199  Withdrawal in the cycle a fence of the       ambiguity Datasheet section 4.9: the line is issued    none, reasoned.
     line's partition or sampled mode begins. The           only if it is still offered, and is flushed
     fence rule issued the line, the credit rule            otherwise.
     withdrew it.
200  A line offered unprobed, then ``PROBE_EN``   ambiguity Datasheet section 4.9: a withdrawn line      unit case credit probe. Pass.
     set, then withdrawn for want of a credit.              never probed is probed before it is offered
     Issued unprobed or probed first was free.              again while ``PROBE_EN`` is set. The RTL
                                                            does so.
201  A flush of a partition while a line of       ambiguity None. Datasheet section 6.2 counts requests  none, wording.
     another partition waits at the head without            of the metadata path, not issue-queue lines,
     a credit.                                              and a fenced line is dropped when it reaches
                                                            the head.
202  A head line waits over 256 cycles with       test gap  None in the RTL, whose age saturates at 255. none, reasoned.
     ``STALE_LIMIT`` 0, then a limit is written.            Datasheet section 4.9 says so.
     An age kept modulo 256 would let it issue.
203  No port check covers the credit rule, and a  test gap  ``wry_top`` counts the prefetches            assertion ``top_pf_credit`` and the
     withdrawal leaves no record.                           outstanding at the ports and checks every    harness count of every top-level run.
                                                            offer against ``CREDITS``. The harness keeps Pass.
                                                            its own count of the prefetches the L2
                                                            holds.
204  The 12-cycle latency target says nothing of  target    None. The latency figure is measured with    none, wording.
     credits. With every credit out, a key's                credits held (``perf_latency``), as the
     first prefetch waits for a return.                     requirements' figure assumes an L2 that
                                                            takes the prefetch.
205  Counters 64 to 79 and ``CTRL.XLAT_EN`` cited ambiguity The citations name sections 4 and 5 of the   none, wording.
     datasheet sections 9.4 and 9.5, which do not           translation specification, which also states
     exist, and whether translation prefetches              that the MMU port has no credits.
     take credits was not stated.
206  ``CREDITS`` 2, lines A and B queued with     protocol  Every line is queued unprobed, and only a    unit cases withdrawn unprobed and credit
     ``PROBE_EN`` clear, A issued and B held when violation head that is up on ``pf_valid_o`` stays      pulse of ``make unit-pfq``, which fail on
     ``PROBE_EN`` is set, then ``CREDITS`` 1 and            ready without its probe. Datasheet section   the revision before the mend. Pass.
     one returned credit. B was offered again and           4.9 states that the lines still queued
     issued with no probe, because a line queued            unprobed when ``PROBE_EN`` is set are probed
     with the probe off was marked ready. A                 before their offer, which settles that part
     credit pulse in the first cycle of a lowered           of case 160.
     ``CREDITS`` also raised an unprobed head
     again without its probe.
207  A partition 0 metadata prefetch is held at   data      Each entry of the request queue of           unit case mdpf resize of ``make
     the port, and a partition 1 prefetch of row            ``wry_pfq_mdpf`` keeps a flag set in any     unit-pfq``, which fails on the revision
     739 at ``SIZE`` 10 waits behind it.                    cycle its partition is disabled, and a       before the mend. Pass.
     Partition 1 is disabled for 300 cycles, set            flagged entry is discarded at the head
     to ``SIZE`` 4 and enabled again. The waiting           without a count. A ``SIZE`` write needs a
     prefetch was sent as row 739, outside rows 0           disabled partition (datasheet section 6.4).
     to 15 of the partition, because only the               Datasheet section 4.9 states the rule.
     head was checked and the row index is fixed
     at the filter answer.
208  A metadata prefetch whose partition is       ambiguity None in the RTL, which discards the prefetch unit cases mdpf fence off and mdpf resize
     fenced and disabled. Section 4.9 gave two              at its port without a count once its         of ``make unit-pfq``. Pass.
     outcomes, and "disabled in any cycle after             partition is disabled before the cache takes
     its lookup" also covered a prefetch already            it, fenced or not. Datasheet section 4.9
     sent.                                                  states this outcome.
209  ``PROBE_EN`` cleared with a probe request    ambiguity None in the RTL. The raised request is held  unit case probe clear. Pass.
     up, an answer pending and lines queued. The            to its handshake, answers still apply,
     outcome was not stated.                                unprobed lines can be offered from the
                                                            second cycle after the access cycle, and a
                                                            requested line is not probed again after a
                                                            later set. Datasheet section 4.9 says so.
210  A block built without the probe under        ambiguity None in the RTL, which offers the line again unit case bare withdrawn, on a second
     ``CTRL.PROBE_EN`` 1 and ``STALE_LIMIT`` 0.             unprobed. Datasheet section 4.9 names the    ``wry_pfq`` built with ``PROBE_EN`` 0.
     Read literally, section 4.9 left a withdrawn           probe in use, built in and ``PROBE_EN`` set. Pass.
     line waiting for a probe that is never made.
211  A withdrawal in the cycle in which the line  ambiguity None in the RTL. Datasheet section 4.9: the  unit cases withdrawn stale and withdrawn
     goes stale or sampled mode begins. Section             withdrawal drops nothing, and a stale or     fence. Pass. Sampled mode sets the same
     2.2 dropped the line in the first cycle with           flushed line is dropped in the next cycle,   flush mark as a fence and is reasoned.
     ``pf_valid_o`` low, and section 4.9 kept it.           as without the withdrawal. A probe hit joins
                                                            the outcomes.
212  Metadata prefetch discards for a disabled    ambiguity None in the RTL. A count needs a wider       unit case share off, counter 79 unchanged.
     partition are not counted, and a translation           ``mdpf_drop`` field in the PMU bundle        Pass. The counters do not add up to the
     prefetch meeting a full share in the cycle             outside the issue stage, so the discards     lookups, a known weakness.
     its partition is disabled could count in               stay uncounted. Datasheet section 4.9 states
     ``XLAT_SHARE_SHED`` or not.                            this, and that the disable comes first with
                                                            no share drop.
213  How long a metadata prefetch may wait after  ambiguity None in the RTL. The request queue has no    unit case mdpf resize, a prefetch held
     its lookup, and whether a queued one holds a           time limit, and the command completion of    over 300 cycles and sent. Pass. The
     flush of datasheet section 6.2.                        ``wry_csr`` does not look at the issue       command side is reasoned from the RTL, no
                                                            stage, so no command waits for it. Datasheet hang.
                                                            sections 4.9 and 6.2 say so.
214  Section 2.3 probed every queued line before  ambiguity Section 2.3 probes a line at most once and   none, wording.
     its issue, against the unprobed issues of              refers to the cases of section 4.9.
     section 4.9.
215  When a probe is outstanding, and whether the ambiguity Section 2.3 counts a probe from its          none, wording.
     block ignoring an answer with none                     handshake edge to the edge its answer is
     outstanding was a guarantee.                           sampled, with the earliest answer in cycle
                                                            *h* + 1. An answer with none outstanding is
                                                            an L2 violation, which
                                                            ``pfq_probe_rsp_expected`` flags.
216  Section 5.2 makes no prefetch in sampled     ambiguity None in the RTL. Datasheet sections 4.9 and  unit case mdpf sampled. Pass.
     mode, yet a data line issued in its first              5.2 state that queued lookups and that
     cycle gets a lookup.                                   lookup complete, so a metadata prefetch can
                                                            be sent in sampled mode.
217  The 12-cycle latency needs the probe         target    None. Datasheet section 2.3 lists the port   none, wording.
     answered at the earliest cycle and the ports           conditions. The figure is unchanged.
     ready, which the datasheet did not say.
218  The issue design notes named                 ambiguity The notes name the top-level port.           none, wording.
     ``obs_drop_count_o`` for the top-level port
     ``obs_pfdrop_count_o``.
219  ``MDPF_EN`` cleared with lookups or metadata ambiguity None in the RTL, which gates only the push   unit case mdpf clear. Pass.
     prefetches queued. The outcome was not                 into the lookup queue. Datasheet section
     stated.                                                4.9: queued lookups are made, dropped or
                                                            expired, and their prefetches are sent.
==== ============================================ ========= ============================================ ==========================================

20.1 Review of the issue stage after the probe and flag mends
-------------------------------------------------------------

Cases 208 to 219 come from a reviewer who had no part in the design and read
only the specification after the mends of cases 206 and 207. Each case was
checked against the RTL, which needed no change, and the datasheet now
states the outcome the RTL gives. The unit cases named in the table were
added to ``make unit-pfq`` and run on the current RTL.

