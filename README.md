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
| `make gate-test NETLIST=<file> GATE_REVISION=<commit>` | one top-level test (`smoke_listwalk` by default) on a top netlist in Verilator, in lockstep with the reference model | no |

`.ci/run` runs lint and elab, then test, formal and mutants at the same time,
then coverage. On a clean clone of this revision (less the last documentation
commits) with an empty HOME on 8 cores, `.ci/run` took 1,367 s: lint 35 s,
elab 44 s, then test 1,281 s, formal 472 s and mutants 1,273 s side by side,
and coverage 1 s. Its coverage step first failed on the port cover point of
a full skid buffer, which is now waived with its reason, and was then run
again alone and passed. `make test` ended "154 passed, 0 failed, 2 expected
failures" (12 unit targets and 144 top-level runs on six builds), and
`make mutants` passed all 30 rows. On 2 cores (`taskset -c 0,1`) a clean
clone of the same CI flow with the RTL before this revision's changes took
5,455 s on a machine loaded by other builds: lint 235 s, elab 291 s, then
test 4,921 s, formal 2,116 s and mutants 4,648 s side by side. The 2-core run
was not repeated on this revision.

## Measured results

Every figure below was measured by the make target named beside it, on the
full build. The targets are the requirements' figures, except the cold walk,
whose no-drop rule comes from the review record (`doc/design_review.rst`).

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Burst intake | 1 event per cycle in bursts of 32, no drops and no sheds, rows on chip | 0 drops, 0 sheds | `make test` (`perf_throughput`) |
| Sustained intake | 1 event per 2 cycles over 100,000 events, no drops and no sheds, rows on chip | 0 drops, 0 sheds | `make test` (`perf_throughput`) |
| Cold walk, rows off chip | 1 event per 2 cycles, no drops, sheds counted | 0 drops, 6,418 sheds | `make test` (`drops_rows_off_chip`) |
| Latency | first prefetch within 12 cycles of a key event, row on chip | 12 cycles | `make test` (`perf_latency`) |
| Row accesses | at most 1.0 data-array row access per event, H 4, S 4, list walk | 0.351 | `make test` (`perf_listwalk`) |
| Metadata traffic | metadata DRAM bytes under 40% of demand-miss bytes | 32.9% | `make test` (`perf_listwalk`) |
| Throttle entry | sampled mode within 2 epochs of an uncorrelated trace | 1 epoch, 1.5 epochs from mid-epoch | `make test` (`perf_throttle`, `throttle_mid_epoch`) |
| Throttle saving | data-array accesses cut at least 8 times in sampled mode | 14.9 times | `make test` (`perf_throttle`) |
| Throttle exit | full mode within 2 epochs after correlation resumes | 1 epoch | `make test` (`perf_throttle`) |

The list-walk figures are counted over the last 8 of 16 passes of
`listwalk:nodes=65536:pcs=32` at the default operating point, with dependent
timing (each PC issues its next access once the L2 model has completed the
previous one). The test fails unless that window is processed entirely in
full mode and issues prefetches in every pass. The prefetch figures of some
workloads are listed below, measured over whole runs, except for the
`perf_listwalk` window. The last column gives the coverage of the same test
at revision ce04f16, before new keys were withheld. `cold_start` runs under
`make test-all`, and its figure comes from a run of the same harness.

| Test | Workload | Coverage | Accuracy | Lateness | Sheds | Coverage at ce04f16 |
|---|---|---|---|---|---|---|
| `smoke_listwalk` | 2,048-node walk, 4 PCs | 0.560 | 0.846 | 0.699 | 0 | |
| `listwalk_ctx` | 4,096-node walk, 8 PCs, context ordering | 0.573 | 0.889 | 0.703 | 0 | 0.574 |
| `tree_search` | binary tree lookups | 0.507 | 0.442 | 0.443 | 0 | 0.504 |
| `hash_chain` | hash chains | 0.485 | 0.393 | 0.477 | 0 | 0.487 |
| `aliased` | lines followed by different lines per predecessor | 0.664 | 0.753 | 0.709 | 0 | 0.665 |
| `cold_start` | 65,536-node walk from reset, 32 PCs, 4 passes | 0.207 | 0.975 | 0.569 | 13,060 | 0.180 |
| `perf_listwalk` window | 65,536-node walk, 32 PCs | 0.049 | 0.993 | 0.705 | 227,448 | 0.180 |

Coverage is the share of demand misses and prefetched hits that were
prefetched hits, accuracy the share of prefetched lines used, and lateness
the share of used prefetches still in flight at the demand. Three of the four
short workloads are within 0.003 below their ce04f16 figures, which is within
the run-to-run change of a one-line change of timing, and none of them shed a
request.

`make coverage` on the full-build runs of `make test` measured 99.4% of the
lines and 98.5% of the branches of `rtl/` against 90% required, and hit all
43 required cover points. Three port points of the plan are waived with
their reasons in `dv/coverage/plan_points.txt`. `make formal` passed all its
proof tasks and `make mutants` all 30 rows, two of them waived.

The whole top was synthesized for ASAP7 at 2.5 ns on revision 4730ad9
(`make synth DESIGN=wry_top NUM_CORES=4`, before placement) in 8,653 s with
at most 4.3 GB in one process: 553,746 cells, 108,429 um2 with 71 macros. It
misses setup at the slow corner by 1.7 ps on two paths of `wry_combine`, and
every other path meets setup at both corners. The PC table and filter of the
current RTL, synthesized together (`make synth DESIGN=wry_syn_pctab_keyflt`),
meet setup with 316.9 ps at the slow corner. The table below gives the units
of the top run (`doc/synthesis.rst` section 6).

| Unit | Cells | Area (um2) | Worst setup WC (ps) | Worst setup BC (ps) | Hold WC / BC before layout (ps) |
|---|---|---|---|---|---|
| wry_rank | 113,822 | 13,692 | 720.7 | 1,197.2 | -9.5 / -5.5 |
| wry_combine | 123,069 | 20,640 | -99.7 (port budget), 306.9 inside | 769.9 | -2.1 / -51.9 |
| wry_mdc | 86,970 | 37,160 | 136.9 | 1,098.1 | -6.9 / -47.6 |
| wry_pctab | 58,027 | 12,262 | 578.4 | 1,130.7 | -50.0 / -50.0 |
| wry_pfq | 78,605 | 9,394 | 266.2 | 960.0 | -18.9 / -12.0 |
| wry_rowupd | 44,110 | 5,958 | 954.4 | 1,580.5 | 27.0 / -1.0 |
| wry_csr | 12,557 | 1,752 | 689.3 | 954.5 | 1.1 / -10.8 |
| wry_keyflt | 14,197 | 3,908 | 162.9 | 703.0 | -50.0 / -50.0 |
| wry_mdmem | 10,760 | 1,998 | 733.8 | 1,030.9 | -50.0 / -50.0 |
| wry_evin | 7,057 | 1,018 | 1,008.5 | 1,109.6 | 1.7 / -19.2 |
| wry_thr | 4,533 | 636 | 952.8 | 1,416.1 | 8.8 / -19.2 |
| wry_top | 553,746 | 108,429 | -1.7 | 954.5 | -50.0 / -51.9 |

Started from X in Icarus, the top netlist of that run leaves reset with all 22
of its control outputs known (`make gate DESIGN=wry_top`). `make pnr` laid out
`wry_thr` alone, 4,752 cells and 665 um2: every net routed, no router
violation, setup met at both corners, and hold met at the slow corner but
short by 1.8 ps at the fast one. No other unit finished a layout.

## Known issues

Each line below is a failing test, a missed target, an unfinished check or a
known weakness, with its reason.

* `relearn_after_fence` fails on `WB_DISCARD`, which reads 872 where the
  model expects 871. A writeback buffer entry that is discarded twice within
  one partition drop, both times after a refill, loses the key of its first
  discard, so one dirty row is counted twice. The test is listed in
  `dv/tests/known_failures.txt`.
* Coverage of the 65,536-node, 32-PC list walk is 0.049 in the measured
  window of `perf_listwalk` (0.180 at the revision that withheld new keys).
  The walk is bound by the metadata reads, and with predicts shed at the
  4-entry reserve and trainings only at a full queue, 174,370 predicts were
  shed in the window against 24,366 issued. A trial build that shed
  trainings below 4 free entries after the predict and predicts only at a
  full queue measured 0.197 window coverage, 0.294 row accesses per event,
  27.6% metadata bytes, and 0.225 on `cold_start`, but it shed 10 member
  trainings in the burst leg of `perf_throughput` and left the PC table unit
  test short of its insertion cases, so it was not adopted. The MSHR time
  per event by request kind, the bound it sets, and the filter rotation
  count at a second setting were not measured.
* On `listwalk_ctx`, `hash_chain` and `aliased` coverage is 0.573, 0.485
  and 0.664, 0.001 to 0.002 below the figures of revision ce04f16 (0.574,
  0.487 and 0.665). None of these runs shed a request, and the cause of the
  difference was not isolated. `tree_search` (0.507 against 0.504) and
  `cold_start` (0.207 against 0.180) are above them.
* The whole top misses setup by 1.7 ps at the slow corner before placement,
  on two paths from `read_idx_q` of `wry_combine` back into itself, which end
  in one unsized cell driving 32 loads (972 ps). The RTL fix, a registered
  and duplicated select of the index, was not made, because the combiner
  takes over two hours to synthesize again. The top run is of revision
  4730ad9, and the RTL of `wry_pctab`, `wry_keyflt`, `wry_mdc`, `wry_pfq`,
  `wry_thr` and `wry_combine` changed after it. Only the PC table and filter
  were synthesized again.
* `make pnr` finished one layout, `wry_thr`, which fails hold at the fast
  corner by 1.8 ps after routing. The layout of `wry_evin` was stopped in
  detailed routing with 1,326 open violations, and no other unit was started.
  No unit has a size parameter for a reduced layout, because every array size
  is a package constant, so the six units over 40,000 cells can only be laid
  out at full size. The -51.7 ps hold of the `wry_combine` stream write data
  was not checked after hold repair.
* The whole gate-level top was not run against the reference model. In
  Verilator, `smoke_listwalk` passed in lockstep with the model on the
  netlists of revision 0f57725 with every unit but `wry_combine` gate-level
  (`make gate-test`, Synthesis and Timing, section 9.2). `wry_combine` ran as
  RTL, because its netlist was not finished. The reset check from X was not
  repeated on the netlist of 0f57725.
* `make model` misses its five-minute limit on this machine. `mdc_mem` was cut
  off at 300 s with about half of its 2.4 million states explored, and
  `mdc_pipe`, updated for trainings applied to fill data, passed in 164 s when
  run alone but ran past 300 s in its liveness phase under `make model` while
  the machine was loaded. Neither was run on an idle machine.
* The new ordering rules of the fill path (one install write per fill, no
  answer from a row that lacks a held training) are checked by simulation
  assertions and unit tests only, and no formal property covers them. The
  bounded `fill` proof took 1,539 s of its 1,800 s limit on the loaded
  machine.
* A training queued behind another training on the same fill still reads the
  data array once. Settled trainings of a key that does not own its row
  still take a slot of `wry_rowupd`, because its in-order result stream gives
  their `obs_upd` record and the count of `wry_thr`. The cost, worked out from
  the pipeline depths and not measured, is about 8 cycles of lookup stall for
  a further training of the same slot. A fill whose partition is fenced
  before its first held training replays is discarded and its way cleared,
  and no test reaches that path.
* The model checks shed flags for legality only, because the free count of
  the request queue is not observed. Which accesses in flight see a filter
  clear is free, and `obs_acc` carries no key flag, so a run in which an
  access meets a clear could diverge from the model. The tests clear the
  filter only with no access of a PC in flight.
* `part_move_mdpf` also passes on the RTL from before metadata prefetches of
  a disabled partition were blocked, so it does not show that fault.
* The cause of the rise of lateness in the `perf_listwalk` window from 0.630
  to 0.711 at the revision that withheld new keys was not found. Lateness is
  0.44 to 0.71 on the other list-walk, tree and hash workloads. At the
  default batch size a batch covers the next two accesses of a PC, which
  under dependent timing is less than one miss latency ahead.
* The cold two-pass walks with rows off chip (`drops_rows_off_chip`,
  `shed_slow_memory`) shed requests of every kind and learn nothing within
  their two passes (coverage 0.000).
* The ASAP7 macros have no light-sleep pin. In sampled mode the data arrays
  are only left disabled, which they already are when idle, so sampled mode
  saves array accesses but no leakage.
* `make formal` proves MSHR uniqueness and writeback ordering by induction,
  and checks the fill ordering properties bounded to depth 16 and the
  progress (16 cycles), single-answer and busy-until-answered properties
  bounded to depths 20, 15 and 12 at reduced sizes (2 sets, 4 MSHRs, 2
  writeback entries). No progress property is proved unbounded.
* `make mutants` waives two rows (M02 and M11, both free values under the
  specification). M09 and M26 were restated on the current text of their
  lines, which changed with the RTL.
* Three port cover points of the plan are waived at the top level, with
  their reasons in `dv/coverage/plan_points.txt`: a batch of 16 lines, lines
  lost at a full input buffer, and an access dropped at a full skid buffer,
  which the PC table no longer lets happen. The unit tests of `wry_rank`,
  `wry_pfq` and `wry_evin` drive them.
* `.ci/run` was not timed on 2 cores on this revision. The 2-core figure
  (5,455 s) is of the same CI flow with the RTL before this revision's
  changes, on a loaded machine.
