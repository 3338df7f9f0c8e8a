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
  A new key enters the filter only when its training is queued, H accesses
  later. The PC table never waits for the metadata cache. Every predict and
  training that finds too little room in the 8-entry request queue is shed
  and counted by kind, and a shed new-key training inserts nothing, so no
  line becomes a member without its row.
* 1,024-row 8-way metadata cache with tag-before-data lookup, key tags and a
  live flag in the tag array (a key that does not own its row costs no data
  read), 16 MSHRs, a 32-entry replay queue, an 8-entry writeback buffer with
  forwarding, a clean victim while that buffer is full, admission with
  reserved resources, flush and invalidate walks. A training that misses is
  applied to the fill data before the row is written, so a missed row is
  written once, already trained.
* Pipelined row update with decay, insert or increment, thinning before
  pruning, and same-row forwarding.
* AXI4 manager with 16 reads and 8 writes outstanding, interleaved read
  beats and a read-after-write hold per row.
* Multi-key voting with lazy positions and a 24-candidate cut, pooled batch
  selection in both orderings through comparison matrices of 14-bit keys, with
  ties broken by slot order.
* Issue stage that handles four batch lines a cycle, with a 16 x 4 recent
  filter, tag probe, credits, staleness and metadata prefetching. No metadata
  prefetch is made for a partition that is disabled or fenced.
* Epoch throttle with degree control, key-class sampled mode (one key class
  in eight trains, no prediction), entry after one very low epoch or two low
  ones, clock gating of the prediction path with a scan test-mode input, and
  APB4 registers with 51 PMU counters and interrupts. A partition can be
  moved or resized only after an invalidate while it was disabled.

Five features can be left out at build time: metadata prefetching
(`no_mdpf`), thinning (`no_thin`), epoch decay (`no_decay`), the tag-probe
filter (`no_probe`) and multi-key voting (`no_vote`). Ports are the same in
every build.

The documents are in `doc/`: the interface and method datasheet
(`interface.rst`), the review record (`design_review.rst`), the design notes
of each unit (`design/`), the verification plan and results
(`verification.rst`), coverage (`coverage.rst`), the protocol models
(`protocol_model.rst`), the formal proofs (`formal.rst`), the mutant table
(`mutants.rst`) and synthesis and layout (`synthesis.rst`). The register
header for software is `include/wry_regs.h`.

## Use

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants
```

`make test` runs the unit tests and the top-level tests in lockstep with the
reference model on all six builds. The full build runs every test of
`dv/tests/cases/top_tests.txt` except `cold_start`. Each reduced build runs
the smoke suite, the tests of its own feature and one in three of the other
main tests, so every main test runs on the full build and on at least one
reduced build (`doc/verification.rst` section 5.1). The last line counts the
passed and the unexpectedly failed runs, with the expected failures of
`dv/tests/known_failures.txt` apart. `make coverage` then merges and judges
the coverage data of the full-build runs of `make test`. `make tb
BUILD=no_thin` builds the harness of one build option into `obj_dir/wry_tb`.
A top-level run looks like this:

```
obj_dir/wry_tb --gen listwalk:nodes=65536:pcs=32 --hist 4 --sparsity 4 --batch 2 --degree 2 --order context --seed 3
```

The targets below are also available.

| Target | What it runs | In CI |
|---|---|---|
| `make coverage` | line and branch coverage of `rtl/` and the plan's cover points, from the full-build runs of `make test` (`doc/coverage.rst`) | yes |
| `make formal` | SymbiYosys proofs of the metadata cache (`doc/formal.rst`) | yes |
| `make mutants` | the planted test faults of `dv/mutants/mutants.tsv`, with eqy proofs of the equivalent ones (`doc/mutants.rst`) | yes |
| `make test-all` | every top-level test, `cold_start` included, on all six builds, with the unit tests | no, required before a release |
| `make model` | Murphi models of the metadata ordering (Debian package rumur) | no |
| `make synth DESIGN=<unit>` | ASAP7 synthesis and timing of the top, a unit or a synthesis wrapper | no |
| `make pnr` | OpenROAD layout of the units, one at a time, with routed timing at both corners | no |
| `make gate DESIGN=<unit>` | a synthesized netlist started from X in Icarus, failing on any unknown control output after reset | no |

`.ci/run` runs lint and elab, then test, formal and mutants at the same time,
then coverage. CI_TIMES_PARAGRAPH

## Measured results

Every figure below was measured by the make target named beside it, on the
full build. The targets are the requirements' figures, except the cold walk,
whose no-drop rule comes from the review record (`doc/design_review.rst`).

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Burst intake | 1 event per cycle in bursts of 32, no drops, rows on chip | 0 drops | `make test` (`perf_throughput`) |
| Sustained intake | 1 event per 2 cycles over 100,000 events, no drops | 0 drops | `make test` (`perf_throughput`) |
| Cold walk, rows off chip | 1 event per 2 cycles, no drops | 0 drops | `make test` (`drops_rows_off_chip`) |
| Latency | first prefetch within 12 cycles of a key event, row on chip | 12 cycles | `make test` (`perf_latency`) |
| Row accesses | at most 1.0 data-array row access per event, H 4, S 4, list walk | 0.426 | `make test` (`perf_listwalk`) |
| Metadata traffic | metadata DRAM bytes under 40% of demand-miss bytes | 32.5% | `make test` (`perf_listwalk`) |
| Throttle entry | sampled mode within 2 epochs of an uncorrelated trace | 1 epoch | `make test` (`perf_throttle`) |
| Throttle saving | data-array accesses cut at least 8 times in sampled mode | 2.6 times, missed | `make test` (`perf_throttle`) |
| Throttle exit | full mode within 2 epochs after correlation resumes | 1 epoch | `make test` (`perf_throttle`) |

The list-walk figures are counted over the last 8 of 16 passes of
`listwalk:nodes=65536:pcs=32` at the default operating point, with dependent
timing (each PC issues its next access once the L2 model has completed the
previous one). The test fails unless that window is processed entirely in
full mode and issues prefetches in every pass. The prefetch figures of some
workloads are listed below, measured by `make test` over whole runs, except
for the `perf_listwalk` window.

| Test | Workload | Coverage | Accuracy | Lateness | Lines withheld |
|---|---|---|---|---|---|
| `smoke_listwalk` | 2,048-node walk, 4 PCs | 0.516 | 0.866 | 0.699 | 104 |
| `listwalk_ctx` | 4,096-node walk, 8 PCs, context ordering | 0.451 | 0.902 | 0.679 | 807 |
| `tree_search` | binary tree lookups | 0.468 | 0.444 | 0.435 | 149 |
| `hash_chain` | hash chains | 0.419 | 0.393 | 0.474 | 327 |
| `aliased` | lines followed by different lines per predecessor | 0.576 | 0.791 | 0.702 | 528 |
| `cold_start` | 65,536-node walk from reset, 32 PCs, 4 passes | 0.098 | 0.976 | 0.579 | 26,514 |
| `perf_listwalk` window | 65,536-node walk, 32 PCs | 0.180 | 0.989 | 0.711 | 5,937 |

Coverage is the share of demand misses and prefetched hits that were
prefetched hits, accuracy the share of prefetched lines used, and lateness
the share of used prefetches still in flight at the demand.

`make coverage` on the full-build runs of `make test` measured 99.8% of the
lines and 99.0% of the branches of `rtl/` after 72 excluded points, against
90% required, and hit all 44 required cover points (35 port points of the
plan and 9 cover properties). `make formal` passed all seven proof tasks.

Each unit was synthesized alone for ASAP7 at 2.5 ns
(`make synth DESIGN=<unit>`, before placement), on the revisions that
`doc/synthesis.rst` names. `wry_pctab` and `wry_keyflt` were synthesized
together in the wrapper `wry_syn_pctab_keyflt`, which times the unregistered
filter answer into the key decision (+605.7 ps at the slow corner). Every unit
meets setup at the slow and the fast corner. The smallest setup slack of each
unit is listed below.

| Unit | Revision | Cells | Worst setup slack at the slow corner (ps) |
|---|---|---|---|
| wry_evin | 29f492d | 7,057 | 1,008 |
| wry_pctab | 4887356 | 58,027 | 578 |
| wry_keyflt | 4887356 | 14,197 | 163 |
| wry_mdc | b1e0429 | 86,981 | 141 |
| wry_rowupd | 29f492d | 44,110 | 954 |
| wry_mdmem | 29f492d | 10,760 | 734 |
| wry_combine | ce04f16 | 123,095 | 184 |
| wry_rank | 0c89e49 | 113,822 | 721 |
| wry_pfq | 29f492d | 78,605 | 266 |
| wry_thr | 29f492d | 4,533 | 953 |
| wry_csr | 29f492d | 12,557 | 689 |

`make model` passed both Murphi models (about 3 minutes) on an earlier
revision and was not run again on this one.

## Known issues

Each line below is a failing test, a missed target, an unfinished check or a
known weakness, with its reason.

* `perf_throttle` misses the sampled-mode saving on the full build. Data-array
  accesses per event fall 2.6 times in sampled mode against the 8 times
  required. It was 11.1 times before new keys were withheld.
  Withholding under queue pressure leaves few rows trained in the
  uncorrelated phase in full mode, so the full-mode figure that sampled mode
  is compared with fell. Entry took 1 epoch and the return to full mode
  1 epoch. The test is listed in `dv/tests/known_failures.txt`.
* Withholding costs learning on every workload, not only under memory
  pressure. The limit of four counts owed new-key trainings of all PC
  entries, and with more than four PCs each holding a young new key it is
  reached with the request queue empty. Against revision ce04f16, before
  withholding and the fixes of the RTL review, coverage fell on
  `listwalk_ctx` from 0.574 to 0.451, on `tree_search` from 0.504 to 0.468,
  on `hash_chain` from 0.487 to 0.419, on `aliased` from 0.665 to 0.576 and on
  `cold_start` from 0.180 to 0.098. Every one of these runs withheld lines,
  but the share of the loss due to withholding was not isolated. `cold_start`
  still meets its criterion (full mode and prefetching from pass 3) and drops
  no access where it dropped 6,985. A first rule that also required the queue
  to have held four requests since it was last empty dropped 982 accesses of
  `drops_rows_off_chip`, and limits of 5 to 8 were measured only on that
  test. The rule needs retuning against both the no-drop test and the
  coverage of the suite.
* Lateness in the `perf_listwalk` window rose from 0.630 to 0.711 over the
  changes of this revision. The cause was not traced.
* `withhold_slow_memory` fails. At one event per cycle with 300 to 400-cycle
  memory a list walk drops 204 to 265 of 16,388 accesses, depending on the
  build, because the skid buffer never drains at that rate and a wait of the
  PC table for a new-key training ends in drops.
* `invalidate_errors` fails in its stimulus. Both error responses come before
  the invalidate command, so partition 0 holds no dirty row to discard and
  the check it was written for is not reached. No divergence from the model
  was seen.
* Coverage of the 65,536-node, 32-PC list walk is 0.180 in the measured
  window of `perf_listwalk`. The walk is bound by the metadata reads. An MSHR
  is held 247 cycles on average, of which the DRAM read is 92%, so no MSHR is
  free in about 80% of cycles, the PC table sheds predicts and trainings, and
  metadata prefetches are dropped at admission. Lowering the admission
  threshold of metadata prefetches did not raise coverage (0.191).
* Lateness is 0.44 to 0.83 on the other list-walk, tree and hash workloads. At
  the default batch size a batch covers the next two accesses of a PC, which
  under dependent timing is less than one miss latency ahead.
* `make synth DESIGN=wry_top` did not finish, for the second time, and the top
  has no timing figures. Two cross-unit paths were timed with logic on one
  side only: `keys_rd_idx_o` of `wry_combine` is not registered and drives
  the key-array macro address in `wry_pctab`, and the L2 event inputs reach
  the filter read address in their own cycle. The member path from
  `wry_keyflt` into the key decision was timed in a wrapper at +605.7 ps.
  `wry_combine`, `wry_mdc` and `wry_rank` were not synthesized again after the
  latest changes to them or to the request record.
* The `wry_combine` flops that drive the write data of its stream macros
  have a hold slack of -51.7 ps at the fast corner before layout, 1.7 ps
  beyond the -50 ps that the other macro inputs show before hold repair.
  `make pnr`, the gate-level check and hold repair were not run.
* The ASAP7 macros have no light-sleep pin. In sampled mode the data arrays
  are only left disabled, which they already are when idle, so sampled mode
  saves array accesses but no leakage.
* The 2-bit count of sampled-mode entries on predicts lets a row outstanding
  across exactly four entries merge, where the model discards it. This needs
  a fill outstanding for 11 or more epochs.
* Metadata prefetches of a disabled partition are not blocked, so a clean
  partition can have clean rows read into the cache. After a move and a
  re-enable such a row could be hit. Nothing is written to a wrong address.
* Entry into sampled mode needs two low epochs running. An uncorrelated trace
  that starts in the middle of an epoch enters after up to about 2.9 epochs.
* A new key whose PC entry is reallocated before the key reaches age H is
  never trained, so its line stays a filter member with an empty row until the
  filter rotates it out.
* The `obs_acc` record does not carry the free count of the request queue or
  the owed count, so the model checks only that shed requests are predicts or
  member trainings and that withheld lines would have been new keys.
* `WB_DISCARD` can count one row twice when an eviction and its buffered write
  are both discarded, and rows dropped by the invalidate walk itself are not
  counted. Settled trainings of a key that does not own its row still take a
  slot of `wry_rowupd`.
* Two port cover points of the plan are waived at the top level, with their
  reasons in `dv/coverage/plan_points.txt`: a batch of 16 lines and lines lost
  at a full input buffer. The unit tests of `wry_rank` and `wry_pfq` drive
  them. `decay_every_cycle` checks row epochs but learns nothing (coverage 0,
  1,500 of 3,600 lines withheld), and `method_rewrite` rewrites `METHOD` with
  the same value rather than a new `HIST`.
* `make formal` proves MSHR uniqueness and writeback ordering by induction,
  and checks the fill ordering properties bounded to depth 16 and the
  progress (16 cycles), single-answer and busy-until-answered properties
  bounded to depths 20, 15 and 12 at reduced sizes (2 sets, 4 MSHRs, 2
  writeback entries). No progress property is proved unbounded.
* `make mutants` passes whole, but two rows are waived (M02 and M11, both
  free values under the specification), and the proof of M22 holds only with
  undefined values set to zero, so a synthesis tool that resolves the
  out-of-range read otherwise could issue a wrong writeback entry
  (`doc/mutants.rst`). The mutant step adds about half an hour to CI, so
  `.ci/run` misses the 30-minute aim on 8 cores.
* `.ci/run` does not finish well inside 120 minutes on two cores. The
  two-core run of an earlier revision of this flow took 7,420 s without
  mutants, on a loaded machine, and compiling the six harnesses dominates it.
  A two-core run of this revision, and one with mutants, was not made.

