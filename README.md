# Wryneck-PF

Wryneck-PF is a temporal prefetcher for irregular data that sits beside a
shared 2 MB L2. It learns, per PC, which lines follow sampled key lines, keeps
one 64-byte row per key in a DRAM metadata table behind a 64 KB on-chip cache,
lets the recent keys of a PC vote on future lines, and issues prefetches. The
method is that of *Exploiting Historical Context in Irregular Data
Prefetching* (sections 5 to 7), with lazy epoch decay in place of continuous
forgetting.

## Block diagram

```
   L2 events                                                   prefetch, probe
       |                                                              ^
       v                                                              |
  +----------+   +-----------+   +------------+   +-------------+   +----------+
  | wry_evin |-->| wry_pctab |-->|  wry_mdc   |-->| wry_combine |-->| wry_rank |
  | skid 16  |   | 64 PCs    |   | 1,024 rows |   | 24-candidate|   | matrix   |
  +----------+   | shedding  |   | key tags   |   | streams     |   | sorter   |
                 +-----------+   | 16 MSHRs   |   +-------------+   +----------+
                    |    ^       | 8 WB rows  |                          |
                    v    |       +------------+                          v
               +------------+      |       ^                       +----------+
               | wry_keyflt |      v       |                       | wry_pfq  |
               | 2 x 32 Kbit|   +------------+                     | 4 lines  |
               +------------+   | wry_rowupd |                     | a cycle  |
                     ^          +------------+                     | queue 16 |
                     |          +------------+                     | recent 64|
                     +----------| wry_mdmem  |<--> AXI4 128-bit    +----------+
               metadata-prefetch+------------+     metadata table        |
               lookups                                                   |
  +---------+   +---------+   epochs, degree, sampled mode, clock gates  |
  | wry_csr |   | wry_thr |<-------------------------------------------- +
  | APB4    |   +---------+
  +---------+
```

## Features

The block is built from eleven units with the prefix `wry_`, one shared
package (`rtl/wry_pkg.sv`) and wrappers for the RAMs, the clock gates and the
reset synchronizer. The RAM wrappers map every array over 4,096 bits onto the
ASAP7 SRAM and register-file macros when `WRY_ASAP7_MACROS` is defined.

* Event intake with a 16-entry skid buffer, classification and counted drops.
* 64-entry 4-way PC table with a 16-access history ring, key list and
  sparsity-based key sampling through a two-bank Bloom filter with rotation.
  The PC table never waits for the metadata cache on behalf of a member key.
  Member requests that find too little queue room are shed and counted, and
  new-key trainings are never shed.
* 1,024-row 8-way metadata cache with tag-before-data lookup, key tags and a
  live flag in the tag array (a key that does not own its row costs no data
  read), 16 MSHRs, a 32-entry replay queue, an 8-entry writeback buffer with
  forwarding, admission with reserved resources, flush and invalidate walks.
  An invalidate discards the partition's dirty rows instead of writing them.
* Pipelined row update with decay, insert or increment, thinning before
  pruning, and same-row forwarding.
* AXI4 manager with 16 reads and 8 writes outstanding, interleaved read
  beats and a read-after-write hold per row.
* Multi-key voting with lazy positions and a 24-candidate cut, pooled batch
  selection in both orderings through comparison matrices of 14-bit keys, with
  ties broken by slot order.
* Issue stage that handles four batch lines a cycle, with a 16 x 4 recent
  filter, tag probe, credits, staleness and metadata prefetching.
* Epoch throttle with degree control, key-class sampled mode (one key class
  in eight trains, no prediction), clock gating and light sleep, and APB4
  registers with 50 PMU counters and interrupts.

Five features can be left out at build time: metadata prefetching
(`no_mdpf`), thinning (`no_thin`), epoch decay (`no_decay`), the tag-probe
filter (`no_probe`) and multi-key voting (`no_vote`). Ports are the same in
every build.

The documents are in `doc/`: the interface and method datasheet
(`interface.rst`), the review record (`design_review.rst`), the design notes
of each unit (`design/`), the verification plan and results
(`verification.rst`), coverage (`coverage.rst`), the protocol models
(`protocol_model.rst`), the formal proofs (`formal.rst`), the mutant table
(`mutants.rst`) and synthesis (`synthesis.rst`). The register header for
software is `include/wry_regs.h`.

## Use

The test command, which CI runs through `.ci/run` followed by `make formal`,
is:

```
make lint elab test
```

On 8 cores `make lint elab test` took 24.5 minutes on a clean clone, most
of it in compiling the six harness builds, and `make formal` 8 minutes.

`make test BUILD=no_thin` builds the harness of one build option into
`obj_dir/wry_tb`. `make test` runs the unit tests and the top-level suite on
all six builds in lockstep with the reference model, and its last line counts
the passed and the unexpectedly failed runs, with the expected failures of
`dv/tests/known_failures.txt` apart. A top-level run looks like this:

```
obj_dir/wry_tb --gen listwalk:nodes=65536:pcs=32 --hist 4 --sparsity 4 --batch 2 --degree 2 --order context --seed 3
```

The targets below are also available.

| Target | What it runs | In CI |
|---|---|---|
| `make coverage` | line and branch coverage of `rtl/` over the top-level list, with cover points | not yet |
| `make formal` | SymbiYosys proofs of the metadata cache (`doc/formal.rst`) | yes |
| `make mutants` | the planted test faults of `dv/mutants/mutants.tsv` | not yet |
| `make model` | Murphi models of the metadata ordering (Debian package rumur) | no |
| `make synth DESIGN=<unit>` | ASAP7 synthesis and timing of one unit, or of the top from its units | no |

Coverage and mutants are kept out of `.ci/run` until each has passed whole on
this tree. Their state is given in the known issues.

## Measured results

Every figure below was measured on this tree by the make target named
beside it, on the full build. The targets are the requirements' figures.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Burst intake | 1 event per cycle in bursts of 32, no drops, rows on chip | 0 drops | `make test` (`perf_throughput`) |
| Sustained intake | 1 event per 2 cycles over 100,000 events, no drops | 0 drops | `make test` (`perf_throughput`) |
| Latency | first prefetch within 12 cycles of a key event, row on chip | 12 cycles | `make test` (`perf_latency`) |
| Row accesses | at most 1.0 data-array row access per event, H 4, S 4, list walk | 0.416 | `make test` (`perf_listwalk`) |
| Metadata traffic | metadata DRAM bytes under 40% of demand-miss bytes | 32.3% | `make test` (`perf_listwalk`) |
| Throttle entry | sampled mode within 2 epochs of an uncorrelated trace | 2 epochs | `make test` (`perf_throttle`) |
| Throttle saving | data-array accesses cut at least 8 times in sampled mode | 11.1 times | `make test` (`perf_throttle`) |
| Throttle exit | full mode within 2 epochs after correlation resumes | 1 epoch | `make test` (`perf_throttle`) |

The list-walk figures are counted over the last 8 of 16 passes of
`listwalk:nodes=65536:pcs=32` at the default operating point, with dependent
timing (each PC issues its next access once the L2 model has completed the
previous one). The test fails unless that window is processed entirely in
full mode and issues prefetches in every pass. The prefetch figures of some
workloads are listed below, measured by `make test` over whole runs, except
for the `perf_listwalk` window.

| Test | Workload | Coverage | Accuracy | Lateness |
|---|---|---|---|---|
| `smoke_listwalk` | 2,048-node walk, 4 PCs | 0.568 | 0.866 | 0.694 |
| `listwalk_ctx` | 8,192-node walk, 8 PCs, context ordering | 0.574 | 0.892 | 0.706 |
| `tree_search` | binary tree lookups | 0.504 | 0.436 | 0.448 |
| `hash_chain` | hash chains | 0.487 | 0.394 | 0.478 |
| `aliased` | lines followed by different lines per predecessor | 0.665 | 0.753 | 0.716 |
| `perf_listwalk` window | 65,536-node walk, 32 PCs | 0.188 | 0.988 | 0.630 |

Coverage is the share of demand misses and prefetched hits that were
prefetched hits, accuracy the share of prefetched lines used, and lateness
the share of used prefetches still in flight at the demand.

Each unit was synthesized alone for ASAP7 at 2.5 ns
(`make synth DESIGN=<unit>`, before placement) on earlier revisions of this
tree, which `doc/synthesis.rst` names together with the units changed since.
Every unit but `wry_combine` meets setup at the slow and the fast corner. The
smallest setup slack of each unit is listed below. `doc/synthesis.rst` has the
rest, and the prediction design notes (`doc/design/prediction.rst`) hold the
runs of `wry_rank` and `wry_combine`.

| Unit | Cells | Worst setup slack at the slow corner (ps) |
|---|---|---|
| wry_evin | 7,057 | 1,008 |
| wry_pctab | 55,879 | 627 |
| wry_keyflt | 14,197 | 163 |
| wry_mdc | 88,438 | 275 |
| wry_rowupd | 44,110 | 954 |
| wry_mdmem | 10,760 | 734 |
| wry_combine | 122,491 | -214 (missed, see known issues) |
| wry_rank | 113,822 | 721 |
| wry_pfq | 77,918 | 358 |
| wry_thr | 4,434 | 1,139 |
| wry_csr | 12,377 | 801 |

`make model` passed both Murphi models (about 3 minutes) on an earlier
revision and was not run again on this one.

## Known issues

Each line below is a failing test, a missed target, an unfinished check or a
known weakness, with its reason.

* `drops_rows_off_chip` fails. A cold list walk at one event per two cycles
  with rows off chip drops 19,126 of 32,768 accesses. Every key of a cold walk
  is new, and a new key's training can never be shed, but it needs a fill and
  later a writeback. Eight writes at 40 to 400 cycles retire about one row per
  27 cycles against one new key per 8 cycles, so new-key trainings hold the PC
  table and the skid buffer overflows. Making a line a new key only when the
  request queue has room for its training would remove the stall, but needs a
  change of the key decision and its observation that was not made.
  `cold_start` drops 6,985 accesses of its first pass for the same reason.
* Coverage of the 65,536-node, 32-PC list walk is 0.19 in the measured window
  of `perf_listwalk`, with lateness 0.63. Almost every predict misses in the
  metadata cache (99.6% of those issued), more predicts are shed than issued,
  rows merge from DRAM at a mean age of 1.9, and 78% of batches are empty.
  Metadata prefetches no longer wait behind PC-table requests, but 47,098 of
  47,237 are dropped because fewer than four MSHRs are free in 90% of cycles,
  while the AXI port has 16 reads outstanding in only about 19% of cycles.
  This suggests that MSHRs are held well after their data returns, which has
  not been investigated.
* Lateness is 0.45 to 0.73 on the other list-walk, tree and hash workloads. At
  the default batch size a batch covers the next two accesses of a PC, which
  under dependent timing is less than one miss latency ahead.
* `make synth DESIGN=wry_top` did not finish, for the second time, because the
  mapping pass of the largest units did not end under the machine load of this
  run. The top has no timing figures, and no cross-unit path has been timed
  with logic on both sides. `wry_rank` now synthesizes to 113,822 cells (from
  228,375) with +721 ps of slack. `wry_combine` (122,491 cells) failed setup
  by 213.5 ps on three paths from `pc_state_i` to `keys_rd_idx_o`. The RTL
  change that removes that logic was made after the run and has not been
  synthesized again. The other units were measured on an earlier revision and
  `wry_mdc` and `wry_pfq` have changed since.
* `member_o` of `wry_keyflt` is not registered and leaves the unit about 1.3
  ns after the clock into the key decision of `wry_pctab`, and the L2 event
  inputs reach the filter read address in their own cycle. Both are cross-unit
  paths that only a top-level timing run can close.
* `make pnr`, the gate-level check from X in Icarus and the hold repair were
  not run. The pre-layout hold slack is negative on paths into macros and on
  enable feedback loops.
* Entry into sampled mode needs two low epochs running. An uncorrelated trace
  that starts in the middle of an epoch enters after up to about 2.9 epochs.
  `perf_throttle` starts each phase on an epoch boundary.
* A new key whose PC entry is reallocated before the key reaches age H is
  never trained, so its line stays a filter member with an empty row until the
  filter rotates it out.
* The `obs_acc` record does not carry the free count of the PC table's request
  queue, so the model checks only that shed requests are predicts or member
  trainings, not that each one met a full queue.
* `WB_DISCARD` can count one row twice when an eviction and its buffered write
  are both discarded, and rows dropped by the invalidate walk itself are not
  counted.
* Settled trainings of a key that does not own its row still take a slot of
  `wry_rowupd`, and replays are not settled from the tag array.
* `make coverage` has not completed on this tree. On a coverage harness of an
  earlier revision, 26 of the 31 top-level tests gave 99.6% of lines and
  98.2% of branches of `rtl/` after the exclusions of
  `dv/coverage/exclusions.tsv`, against 90% required. The cover point of a
  sampled-mode exit was not reached in that partial run, because only
  `perf_throttle` reaches it, and the cover point of a row untouched for 16
  decay epochs was not reached because `row_aging` did not exist yet.
  The suite also runs twice, once in `make test` and once in `make coverage`.
* `make formal` proves MSHR uniqueness and writeback ordering by induction,
  checks the fill ordering properties bounded to depth 16, and checks the
  progress (16 cycles), single-answer and busy-until-answered properties
  bounded to depths 20, 15 and 12 at reduced sizes (2 sets, 4 MSHRs, 2
  writeback entries). It passed in 475 s with two tasks at a time, the bounded
  fill task taking 412 s. The progress proof follows only requests taken in
  the first cycles after reset through a miss, and no progress property is
  proved unbounded.
* `make mutants` does not end clean. Of the 30 rows, M13 (its unit test timed
  out under load), M22 and M28 (their eqy proofs did not finish) are
  unresolved, M02 and M11 are waived, and 12 rows were not run again on this
  tree (`doc/mutants.rst`).
* The time of `.ci/run` with coverage, formal and mutants was not measured on
  8 or on 2 cores.
