# Wryneck-PF

Wryneck-PF is a temporal prefetcher for irregular data that sits beside a
shared 2 MB L2. It learns, per PC, which lines follow sampled key lines,
keeps one 64-byte row per key in a DRAM metadata table behind a 64 KB
on-chip cache, lets the recent keys of a PC vote on future lines, and issues
prefetches. The method is that of *Exploiting Historical Context in
Irregular Data Prefetching* (sections 5 to 7), with lazy epoch decay in
place of continuous forgetting.

Revision b001c76 is the candidate for release 1.0. It passes every test and
its whole-top synthesis meets timing at both corners, and the release waits
for the layouts named under known issues. Main has since added translation
prefetching for the MMU (`VERSION` 0x101): the engine also learns, per
address space, the order of the MMU's translation misses and sends
translation prefetches to the MMU. Its RTL, reference model and tests are
built, and what is not yet measured or run is listed under known issues.
Main has also mended the defects of *Design Review Record* sections 18 to
20 and writes sampled-mode trainings around the data array, so the RTL of
`wry_mdc`, `wry_mdmem`, `wry_pctab`, `wry_pfq`, `wry_combine` and `wry_csr`
differs from the candidate.

## Block diagram

```
   L2 and MMU events                                  prefetch, probe, translation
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
package (`rtl/wry_pkg.sv`) and wrappers for the RAMs, the clock gates and
the reset synchronizer. The RAM wrappers map every array over 4,096 bits
onto the ASAP7 SRAM and register-file macros when `WRY_ASAP7_MACROS` is
defined.

* Event intake with a 16-entry skid buffer, classification and counted
  drops, and an MMU event port whose events wait in an 8-entry skid buffer
  and enter the pipeline only in cycles that no L2 event needs.
* 64-entry 4-way PC table with a 16-access history ring, key list and
  sparsity-based key sampling through a two-bank Bloom filter with rotation.
  The PC table never waits for the metadata cache. Its requests pass through
  an 8-entry queue that sheds a training below two free entries and a
  predict only at a full queue, and a shed new-key training inserts nothing.
* 1,024-row 8-way metadata cache with tag-before-data lookup, key tags and a
  live flag in the tag array, 16 MSHRs, a 32-entry replay queue, an 8-entry
  writeback buffer with forwarding, admission with reserved resources, and
  flush and invalidate walks. A training that misses is applied to the fill
  data, so a missed row is written once, and in sampled mode such a row is
  written around the data array straight to memory. The waiter list of a
  returned fill closes once the row is installed, so no stream of requests
  to one row holds other fills back. Requests of one row are admitted in
  event order across the two request classes.
* Pipelined row update with decay, insert or increment, thinning before
  pruning, and same-row forwarding.
* AXI4 manager with 16 reads and 8 writes outstanding, interleaved read
  beats and a read-after-write hold per row.
* Multi-key voting with lazy positions and a 24-candidate cut, one row per
  key-list slot, and pooled batch selection in both orderings through
  comparison matrices of 14-bit keys. The combiner takes a waiting row
  within 16 cycles and sheds batch triggers, counted, when its 16-entry
  trigger queue is full.
* Issue stage that handles four batch lines a cycle, with a 16 x 4 recent
  filter, tag probe, credits, staleness and metadata prefetching.
* Translation prefetching from the same engine. MMU events are accesses of
  a translation class, with the page number as the line and the context
  identifier as the PC hash. Translation requests wait in a 4-entry queue
  of their own and hold at most 4 places of the metadata path, a head that
  has waited 32 cycles goes ahead of the data requests of other rows once
  its own row is free, and
  translation lines leave through an 8-line queue and a port of their own
  with a degree of their own. Only data-class trainings decide the mode.
* Epoch throttle with degree control and a key-class sampled mode (one key
  class in eight trains, no prediction), clock gating of the prediction path
  with a scan test-mode input, and APB4 registers with 68 PMU counters and
  interrupts.

Five features can be left out at build time: metadata prefetching
(`no_mdpf`), thinning (`no_thin`), epoch decay (`no_decay`), the tag-probe
filter (`no_probe`) and multi-key voting (`no_vote`). Ports are the same in
every build.

The documents in `doc/` are the *Wryneck-PF Interface and Method Datasheet*
(the datasheet), the *Wryneck-PF Translation Prefetching Specification*, the
*Design Review Record*, *Wryneck-PF Top-Level Verification*, *Wryneck-PF RTL
Coverage*, *Metadata Cache Formal Proofs*, *Wryneck-PF Metadata Ordering Model
Checks*, *Wryneck-PF Mutants*, *Wryneck-PF Synthesis and Timing*, and the
design notes of each unit. The register header for software is
`include/wry_regs.h`.

## Use

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants
```

`make test` runs the unit tests and the top-level tests in lockstep with the
reference model on all six builds. The full build runs every test of
`dv/tests/cases/top_tests.txt` that names it, except `cold_start` and
`listwalk_k4_l4`, and each reduced build runs a selection (*Wryneck-PF Top-Level Verification*,
section 5.1). The last line counts the passed and the unexpectedly failed
runs, with the expected failures of `dv/tests/known_failures.txt` apart.
`make tb BUILD=no_thin` builds the harness of one build into
`obj_dir/wry_tb`, and a top-level run looks like this:

```
obj_dir/wry_tb --gen listwalk:nodes=65536:pcs=32 --hist 4 --sparsity 4 --batch 2 --degree 2 --order context --seed 3
```

The make targets are listed below.

| Target | What it runs | In CI |
|---|---|---|
| `make lint` | Verilator and slang lint of every build | yes |
| `make elab` | Yosys elaboration of every build, rejecting latches, loops and bad nets | yes |
| `make test` | unit tests and the top-level tests of the CI selection on all six builds | yes |
| `make coverage` | line and branch coverage of `rtl/` and the required cover points of the test plan, from the full-build runs of `make test` (*Wryneck-PF RTL Coverage*) | yes |
| `make formal` | SymbiYosys proofs of the metadata cache (*Metadata Cache Formal Proofs*) | yes |
| `make mutants` | the planted test faults of `dv/mutants/mutants.tsv`, with eqy proofs of the equivalent ones (*Wryneck-PF Mutants*) | yes |
| `make test-all` | every top-level test, `cold_start` and `listwalk_k4_l4` included, on all six builds, with the unit tests | no, required before a release |
| `make model` | Murphi models of the metadata ordering (Debian package rumur) | no |
| `make synth DESIGN=<unit>` | ASAP7 synthesis and timing of the top, a unit or a synthesis wrapper | no |
| `make pnr` | OpenROAD layout of the units, one at a time, with routed timing at both corners | no |
| `make gate DESIGN=<unit>` | a synthesized netlist started from X in Icarus, failing on any unknown control output after reset | no |
| `make gate-test NETLIST=<file> GATE_REVISION=<commit>` | one top-level test (`smoke_listwalk` by default) on a top netlist in Verilator, in lockstep with the reference model | no |

## Measured results

Every figure below was measured on the full build by the make target named
beside it, in the CI run of `make test` on 0ac72da. The targets are the
requirements' figures, except the cold walk, whose no-drop rule comes from
the *Design Review Record* (cases 62 and 67).

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Burst intake | 1 event per cycle in bursts of 32, no drops and no sheds, rows on chip | 0 drops, 0 sheds, 0 batch triggers shed | `make test` (`perf_throughput`) |
| Sustained intake | 1 event per 2 cycles over 100,000 events, no drops and no sheds, rows on chip | 0 drops, 0 sheds, 0 batch triggers shed | `make test` (`perf_throughput`) |
| Cold walk, rows off chip | 1 event per 2 cycles, no drops, sheds counted | 0 drops, 6,031 sheds | `make test` (`drops_rows_off_chip`) |
| Latency | first prefetch within 12 cycles of a key event, row on chip | 12 cycles on each of 256 key events | `make test` (`perf_latency`) |
| Row accesses | at most 1.0 data-array row access per event, H 4, S 4, list walk | 0.339 | `make test` (`perf_listwalk`) |
| Metadata traffic | metadata DRAM bytes under 40% of demand-miss bytes | 29.7% | `make test` (`perf_listwalk`) |
| Throttle entry | sampled mode within 2 epochs of an uncorrelated trace | 1 epoch, 1.5 epochs from mid-epoch | `make test` (`perf_throttle`, `throttle_mid_epoch`) |
| Throttle saving | data-array accesses cut at least 8 times in sampled mode | 140.6 times at dependent pacing (about 1 event per 9 cycles), 141.6 times at 1 event per 2 cycles | `make test` (`perf_throttle`, `perf_throttle_rated`) |
| Throttle exit | full mode within 2 epochs after correlation resumes | 1 epoch | `make test` (`perf_throttle`) |
| Code coverage | 90% of the lines and of the branches of `rtl/`, every required cover point | 99.6% of lines, 98.6% of branches, 43 of 43 points | `make coverage` (on the full-build runs of `make test`) |

The list-walk figures are counted over the last 8 of 16 passes of
`listwalk:nodes=65536:pcs=32` at the default operating point, with dependent
timing, all in full mode (*Wryneck-PF Top-Level Verification*, section 8).

## Workloads

The prefetch figures of some workloads are listed below, from the same CI
run, over whole runs except for the two list-walk windows. Coverage,
accuracy and lateness are defined in *Wryneck-PF Top-Level Verification*,
section 8. `cold_start` and `listwalk_k4_l4` run under `make test-all` only,
and their figures are of its run on 3093a08, whose RTL is that of the CI run
but for the bound of one assertion. Lateness on list walks follows from dependent timing
and is not a fault (section 10.11 of the same document).

| Test | Workload | Coverage | Accuracy | Lateness |
|---|---|---|---|---|
| `smoke_listwalk` | 2,048-node walk, 4 PCs | 0.561 | 0.847 | 0.704 |
| `listwalk_ctx` | 4,096-node walk, 8 PCs, context ordering | 0.575 | 0.891 | 0.705 |
| `tree_search` | binary tree lookups | 0.505 | 0.432 | 0.457 |
| `hash_chain` | hash chains | 0.486 | 0.392 | 0.488 |
| `aliased` | lines followed by different lines per predecessor | 0.665 | 0.753 | 0.709 |
| `cold_start` | 65,536-node walk from reset, 32 PCs, 4 passes | 0.223 | 0.975 | 0.564 |
| `perf_listwalk` window | 65,536-node walk, 32 PCs | 0.203 | 0.987 | 0.712 |
| `listwalk_k4_l4` window | the same walk at batch 4 and degree 4 | 0.195 | 0.992 | 0.619 |

The translation runs below come from the full build in the same CI run. Coverage is type 1 MMU events over type 0 and type 1,
accuracy type 1 over type 1 and type 2, and lateness the share of type 1
events with `late`. The latency runs from the handshake of a translation
key event to the first translation prefetch of its merge batch, over every
key with a transfer, whether its row was on chip or not. No target is set
for these figures.

| Test | Workload | Coverage | Accuracy | Lateness | Latency mean, max (cycles) |
|---|---|---|---|---|---|
| `xlat_chase` | page chase of 1,024 pages, 4 contexts, 4 passes | 0.563 | 1.000 | 0.395 | 10.57, 12 |
| `xlat_tree` | page-level tree lookups, 4 contexts | 0.438 | 0.229 | 0.519 | 10.51, 17 |
| `xlat_hash` | page-level hash probes, 4 threads | 0.241 | 0.195 | 0.306 | 11.91, 21 |
| `xlat_mixed` | the hash probes beside a data list walk | 0.243 | 0.199 | 0.309 | 12.27, 273 |
| `xlat_mixed_alias` | pages and contexts equal to the lines and PC hashes of a data walk | 0.496 | 1.000 | 0.399 | 11.75, 325 |

## Sign-off

The release checks are listed below with the revision each ran on, and
main may have changed the files a check reads since that revision. *Wryneck-PF Synthesis and Timing* gives the
synthesis, layout and gate-level runs, and *Wryneck-PF Top-Level
Verification*, sections 11.1 and 11.6, the test and CI runs. The run of
`make test-all` on 3093a08 is recorded in this table only.

| Check | Make target | Revision | Result |
|---|---|---|---|
| Every test on all six builds | `make test-all` | 3093a08 | pass, 13 unit targets and 372 top-level runs, 381 passed, 0 failed, 4 expected failures |
| Code coverage | `make coverage` | 0ac72da, runs of `make test` in CI | pass, 99.6% of lines, 98.6% of branches, 43 of 43 points |
| Metadata ordering models | `make model` | d93a65b, same model files | pass, `mdc_mem` in 24 s and `mdc_pipe` in 62 s, within the 300 s limit |
| Formal proofs | `make formal` | 0ac72da, in the CI run | pass, every proof task |
| Synthesis of the top | `make synth DESIGN=wry_top` | 1161b4c, composed constraints | fail, WC setup -232.7 ps on the `ev_valid_i` path into the PC table and -78.4 ps between registers in `wry_combine`, BC setup met at 960.0 ps apart from the reset release. Over all paths setup is -165101.2 ps WC and -68901.8 ps BC, from the recovery checks of the unbuffered reset net, whose figures are extrapolations. 640,168 cells, 3,183 s |
| Combiner after its mend | `make synth DESIGN=wry_combine` | b639015 | pass, WC setup 161.1 ps, BC 940.7 ps |
| Combiner and PC table | `make synth DESIGN=wry_syn_combine_pctab` | f37eddb, unit netlists of the top run, earlier constraints | pass, WC setup 377.7 ps, BC 1060.4 ps |
| Event input and PC table | `make synth DESIGN=wry_syn_evin_pctab` | 8cfbe00 | pass from `ev_valid_i`, WC setup 500.3 ps, BC 909.5 ps, reg-reg 387.0 ps WC |
| Metadata cache after the admission rewrite | `make synth DESIGN=wry_mdc` | 5497171 | fail, WC setup -48.1 ps on the `xlat_done_o` output budget, reg-reg 199.3 ps WC, BC 600.4 ps |
| Reset check of the top netlist | `make gate DESIGN=wry_top` | netlist of the top run of f37eddb | pass, 22 of 22 control outputs known |
| Top netlist against the model | `make gate-test` | netlist of the top run of f37eddb, harness of b001c76 | pass, `smoke_listwalk` in 151,882 cycles, 596 s of simulation |
| CI on 8 cores | `.ci/run` | 0a8ca48 | pass in 1,992 s, over the limit of 1,800 s, with 240 runs passed and 3 expected failures in `make test` (1,924 s), `make formal` 1,897 s, `make mutants` 1,793 s with 34 rows as expected, coverage 99.6 % of lines, 98.7 % of branches, 74 of 74 points. About 15,200 s of CPU. Later commits change documents only |
| CI on 2 cores | `taskset -c 0,1 .ci/run` | 970f7ec | pass in 3,683 s, limit 6,000 s. Not measured since. The 8-core run of 0a8ca48 used about 15,200 s of CPU, so a 2-core run now needs at least 7,600 s and misses the limit |
| Layout per unit | `make pnr` | table below | 6 of 11 units pass on the composed port and reset constraints, `wry_pctab` routed with a fast-corner hold miss of 14.4 ps, 4 not routed (`wry_combine` stopped in detailed routing) |

The layout of each unit is listed below, as measured by `make pnr-<unit>`.
The RTL of the unit at the revision of its row is that of main unless the
row says otherwise. The package of 94c1d12 and f1bb4bf differs from that of
main only in types that `wry_thr`, `wry_evin` and `wry_keyflt` do not use.
Slack is in picoseconds at 2.5 ns.

| Unit | Size | Revision | Result |
|---|---|---|---|
| `wry_thr` | full | 94c1d12, composed constraints | pass, 6,417 cells, setup 670.2 WC and 1268.5 BC, hold 31.3 WC and 1.8 BC, recovery 1433.0 WC and 1634.5 BC, removal 41.7 WC and 20.5 BC, no DRC, 817 s |
| `wry_evin` | full | 94c1d12, composed constraints | pass, 12,185 cells, setup 644.3 WC and 946.7 BC, hold 39.5 WC and 1.0 BC, recovery 1171.7 WC and 1492.3 BC, removal 43.9 WC and 26.3 BC, no DRC, 1,444 s |
| `wry_mdmem` | full | d0c77f6, composed constraints | pass, 16,872 cells, setup 421.6 WC and 1035.6 BC, hold 14.6 WC and 5.6 BC, recovery 1307.2 WC and 1551.2 BC, removal 56.3 WC and 38.0 BC, no DRC, 2,321 s |
| `wry_csr` | full | 18f905b, composed constraints | pass, 18,950 cells, setup 591.0 WC and 897.2 BC, hold 20.7 WC and 0.2 BC, recovery 1101.7 WC and 1456.3 BC, removal 20.7 WC and 10.4 BC, no DRC, 5,749 s |
| `wry_keyflt` | full | f1bb4bf, composed constraints | pass, 15,313 cells, setup 14.5 WC and 622.0 BC, hold 35.5 WC and 4.8 BC, recovery 1191.7 WC and 1513.0 BC, removal 35.5 WC and 14.9 BC, no DRC, 2,533 s |
| `wry_rank` | layout | d0db969, composed constraints | pass, 39,590 cells on a core of 30 % utilization with padded cells, setup 178.6 WC and 1023.3 BC, hold 39.9 WC and 3.8 BC, recovery 1734.0 WC and 1773.4 BC, removal 49.0 WC and 22.2 BC, no DRC, 4,664 s |
| `wry_pfq` | layout | d0c77f6, composed constraints | not routed in two attempts, 59,766 cells, killed for memory in the second router pass at 19.4 GB with 16,683 violations (21,580 after the first). The credit count changed the RTL since, and the present layout set synthesizes to 42,057 cells. |
| `wry_combine` | layout | f8f138f, composed constraints, RTL equal in logic to main (names, comments and simulation checks differ) | not routed in its first attempt, stopped in the second pass of detailed routing at 13,074 violations (20,318 after the first pass, 14.8 GB) for the CI run. Its hold repair after global routing was capped at 1,170 buffers with about twenty macro write-data pins at -20.0 ps against the raised macro uncertainty |
| `wry_pctab` | layout | f096ca6, composed constraints, RTL before the history read address of *Wryneck-PF Synthesis and Timing* section 6.16 | fail, routed with no DRC and no unrouted net, 66,327 cells, setup 92.5 WC and 687.0 BC, hold 32.8 WC and -14.4 BC on the output `pc_state_o[856]`, recovery 938.7 WC and 1354.1 BC, removal 118.0 WC and 46.5 BC, 8,225 s with a stop of 22 minutes |
| `wry_rowupd` | layout | none | not started |
| `wry_mdc` | layout | none | not started |

## Known issues

Each item is a missed target, an unfinished check or a known weakness, with
its reason. Three tests are expected failures, listed in
`dv/tests/known_failures.txt` and below. No item is a hang or data
corruption seen in a run. The reallocation window of 2^20 cycles has no
derived bound, so a merge into a reallocated PC entry is not excluded by
proof (the item on the generation below). Sections without a
document name are those of *Wryneck-PF Top-Level Verification*.

* `.ci/run` takes 1,992 s on 8 cores (revision 0a8ca48), over the specification's 30 minutes, and at least 7,600 s on 2 cores from its CPU time, over its 100 minutes (not measured). The translation perf tests, the freed translation port of the formal harness (the fill and write-around bounds took about 17 and 19 minutes of their 30-minute task limit) and four more mutant rows added to it.
* Only `wry_thr`, `wry_evin`, `wry_keyflt`, `wry_csr`, `wry_mdmem` and `wry_rank` are laid out on the composed port budgets and the timed reset release (*Wryneck-PF Synthesis and Timing*, sections 2 and 8.8 to 8.11), `wry_pctab` is routed but misses fast-corner hold at one output, and `wry_mdc`, `wry_pfq`, `wry_combine` and `wry_rowupd` have no routed layout. The top's reset tree from the synchronizer to each unit is not timed against the unit input budget, and hold between units rests on the composed budgets alone, because the block is never laid out whole.
* `wry_pfq` was not routed in two attempts on the earlier layout size set. That set had grown to 59,766 cells with the translation parts of the issue stage, above the 40,000 that it was sized for. On d0c77f6 its global route had no overflow, the first router pass left 21,580 violations at 17.7 GB, and the second pass was killed for lack of memory at 19.4 GB with 16,683 violations left (section 8.9 of the same document). The first attempt, on an earlier revision, was stopped after its first pass with 12,778. The present set has 4 issue and translation queue entries and 2 recent sets and synthesizes to 42,057 cells (section 8.3). It has not been laid out.
* `wry_rowupd` and `wry_mdc` were never started in layout, because each large layout needs one to two hours or more with five cores and up to 23 GB, and the machine ran one at a time beside the release checks (sections 8.4 to 8.7 and 8.11 of the same document). `wry_combine` was started once and stopped in its second pass of detailed routing, so that the CI run could use the machine. Its hold repair after global routing stalled on about twenty write-data pins of the stream macros and is now capped (section 8.1), and those pins meet the sign-off uncertainty with about zero margin before detailed routing, so fast-corner hold at them is at risk. `wry_pctab` routed on its third attempt with no violation but fails hold at the fast corner by 14.4 ps on the registered output `pc_state_o[856]`, whose flop reaches the port 84.5 ps after its clock against the 100 ps that the composed output budget asks. No repair of it was run (section 8.11).
* `wry_mdc` (58,295 cells at the layout size set, `make synth DESIGN=wry_mdc WRY_SIZE=layout` on 5497171), `wry_rowupd` (44,107) and `wry_pfq` (42,057) stay above 40,000 cells at the layout size set, because they carry whole rows or batches through stage registers and queues (*Wryneck-PF Synthesis and Timing*, sections 8.3 and 6.17).
* `xlat_throttle_dense_99` fails and is listed in `dv/tests/known_failures.txt`. Beside uncorrelated translations at one per 2 cycles, a data walk from reset at one access per 16 cycles processes 227 of the 2,048 accesses of its third pass in sampled mode, where datasheet section 5.2 gives full mode from that pass. The RTL and the model both keep the rules of datasheet section 5.1 at every epoch end. MMU events count towards `EPOCH_LEN`, so an epoch holds only about 227 walk accesses, the walk learns one key in eight while it is in sampled mode, and in full mode the second pass then matches at about the reset `MATCH_LOW` of one in eight. Each epoch falls on either side of the threshold by chance, and seeds 100 and 101 pass by one match. The claim of section 5.2 does not follow from the rules of section 5.1 when an epoch covers less than a pass, and neither was changed (section 5.2).
* `perf_latency_xlat_2` fails and is listed in `dv/tests/known_failures.txt`. With MMU events at one per 8 cycles through the measured pass, the latency target is met at seeds 22, 1 and 21 (12 cycles on each of 247 keys at seed 22), and missed by one cycle on one key each at seeds 2, 3 and 23 (two keys at 14 at seed 5), about one key in 240. The key loses a cycle at admission to `wry_mdc` through translation work of other rows already inside: at seeds 2 and 23 the fill of a translation miss takes stage 0 in cycle 2, and at seed 3 a translation result takes the data-array port and stalls a translation training in stage 1, so the predict waits in the hold register. Traces of other seeds showed a translation result writing the tags of the key's set, replays of a translation fill, and a translation training parked in the hold register. This contradicts the claim of section 12 of the *Wryneck-PF Translation Prefetching Specification* that translation work takes none of the 12 cycles outside the cases of its section 5. A trial on a scratch copy (fills and replays yield stage 0 to a data head of another row for up to 2 cycles, a translation result also yields the array port to a waiting data head, and a translation head that is not aged is not taken while stage 0 has a replay, fill or walker step pending) gave 12 cycles at seeds 1 to 5, 21, 22 and 23, but changes the stage-0 order and was neither synthesized nor reviewed, so it was not built (section 10.25).
* The top synthesis on the composed constraints (`make synth DESIGN=wry_top` on 1161b4c) failed setup at the slow corner, and the top was not synthesized again since. Its worst path, from the port `ev_valid_i` through the skid bypass of `wry_evin` into the way register `b_way_q` (-232.7 ps) and the history read address (-99.8 ps) of `wry_pctab`, is mended: the history macros now take an address of their own, gated by the PC table's ready, so the way select no longer drives 12 macro pins. The wrapper of the two units (`make synth DESIGN=wry_syn_evin_pctab`) gives 500.3 ps from `ev_valid_i` at the slow corner against -232.7 ps before (*Wryneck-PF Synthesis and Timing*, section 6.16). The margin rests on the mapper not merging the gated address with the ungated one. The 78.4 ps between registers in `wry_combine` of the same run is mended on b639015 (sections 6.12 and 6.13). `make synth DESIGN=wry_mdc` fails the unit output budget of `xlat_done_o` by 48.1 ps after a rewrite of the same function (-240.9 ps before), on the feedthrough from `part_fence_i` through the stage-1 advance and the waiter drop. The mapper works to the clock period and does not see the port budgets, and registering the waiter-drop term would report a dropped waiter one cycle late, which was not built (section 6.17). The synthesis wrappers other than that of `wry_evin` and `wry_pctab` were not run on the composed constraints.
* The translation cover points are counted from the ports and from the model, and some are bounds: a translation predict shed with the share full uses the two-cycle rule of the model, "metadata prefetch dropped by the share" is a lower bound, "metadata prefetch sent" counts only in runs without L2 events, and six points rest on one test each (*Wryneck-PF RTL Coverage*, section 4.2). The planted faults drawn over translation lines (M32 to M35) are all in `wry_pfq`, because rows in `wry_evin` took about 7 minutes each and none was run in `wry_pctab_req`.
* The formal harness of `wry_mdc` drives the translation request port under the rules of the PC table, and every earlier task passes with it. The new translation task `mdc_xlat` proves one admission a cycle by induction, but bounds the row check and the count of translation requests in flight to depth 11 only, and two faults planted on scratch copies (the updates-in-flight term of the row check removed, a translation predict counted done without `pred_ready_i`) pass it. The order of one row across the two classes is not checked formally (*Metadata Cache Formal Proofs*, section 6.5).
* The model predicts `XLAT_SHARE_SHED` as a range, exact only when no metadata-prefetch lookup of a translation line could have met a full share, because the ports show neither the cycle of a lookup nor whether its prefetch was sent. The lookup window of `MDPF_WAIT` plus 4 cycles and the 8-cycle settle of a partition change are margins of the model, not figures of the specification. Data-line lookups and the counters `MDPF_SENT`, `MDPF_DROP_WAIT`, `MDPF_HIT` and `MDPF_MISS` are not modelled, and the key-to-prefetch latency counts the first transfer of every translation key, whether its row was on chip or not (section 4.4).
* `wry_thr` keeps per-epoch counts of the translation class only for useful and unused prefetches, because no rule reads its issued prefetches, trainings or matches.
* Cold walks bound by metadata reads learn next to nothing, because the last request-queue entry is kept for predicts and almost every new-key training is shed (section 11.3).
* Bursts of keys at one event per cycle shed trainings from the sixth access and some predicts, because the 8-entry request queue has no margin at its peak, and no test bounds the predict sheds (section 10.17).
* Predicts of false filter members take about 30 of 64.5 miss-register cycles per access on `perf_listwalk`, because the key tag is checked only once the fill returns (datasheet section 6.1.1).
* Neither measured `FILTER.ROTATE` count is better on both long walks, so the default stays at 8,192 (section 10.13).
* Predict sheds with entries free are accepted more loosely than datasheet section 5.2 allows, because the ports do not show when a predict of an earlier period of full mode completes (section 11.4, and *Design Review Record*, case 95).
* The 20-bit PC-entry generation recognizes a reallocation for 2^20 cycles, and no derivation shows a data or translation predict returning within that. The fill register is now released within a bounded time, but a fill from memory is loaded only after every pending fill from the writeback buffer, with no derived limit (968 cycles of wait seen in a unit probe), and a data head held for a translation request of its row waits for the translation requests ahead of it (*Wryneck-PF Prediction Path Design Notes*, section 9, and *Design Review Record*, cases 169 and 175). The top-level testbench does not check how long a row is out, and its 16-bit access number wraps after 65,536 accesses.
* While the waiter list of a returned fill is closed, a request of its row waits in the hold register and stops admission for up to 34 counted cycles (*Metadata Cache (wry_mdc) Design Notes*, section 4.4). With translation rows off chip, such a wait can delay an L2 key event's predict, so its first prefetch leaves after about 14 cycles, which was reasoned by a reviewer and not run (*Design Review Record*, case 184). `smoke_listwalk` went from coverage 0.566 and accuracy 0.855 to 0.561 and 0.847 with this mend.
* `row_order_classes` checks the order of trainings across the two request classes on every record, but its rounds give only about 2 merges in 540 accesses, so the order of predicts against earlier trainings on one row is checked on few rows (section 10.22).
* Between the `obs_acc` record of a reallocation and the first record of the new allocation, the model accepts a stale record of the old allocation as well as a merge or tag miss judged on it, because the ports do not show on which side of the reallocation a row was judged (*Wryneck-PF Top-Level Verification*, section 4.1).
* A translation training on the row of a data key line, 1 to 9 cycles ahead of the key event, delays the line's first prefetch to 13 to 21 cycles. The translation specification (section 5) exempts the case from the 12-cycle figure, the requirements do not, and `xlat_alias_latency` fails on it (*Wryneck-PF Top-Level Verification*, section 10.23, and *Design Review Record*, case 163). Its expected failure is matched on the reason without the measured latency, so a longer delay of that first prefetch would still count as the expected failure. A data head held for a translation request of its row also waits while a translation request ahead of that one waits for a fill, which stops data admission for about a fill and sheds data requests with every data row on chip. This was reasoned by a reviewer and has no test (case 175).
* A metadata prefetch discarded because its partition was disabled while it waited, and a filter answer for a disabled partition, are counted nowhere, so no sum of the metadata-prefetch counters matches the lookups, and a queued metadata prefetch has no wait limit behind PC-table requests (datasheet section 4.9, *Design Review Record*, section 20.1). A withdrawal in the first cycle of sampled mode was reasoned and not run, and the no_probe rule of section 4.9 is checked on a second issue stage in the unit test of `wry_pfq`, not on the no_probe build of the top. The cycle in which a fence begins for the issue queue is not defined by the datasheet (case 161).
* The model cannot see when a bus-error invalidate starts, so it accepts a second invalidate after an error that met a waiting one, which the datasheet does not allow, as well as the single one it does.
* The sampled-mode write-around is checked by `make formal` only to depth 20 (task `mdc_order_around`), and the writeback-ordering induction assumes sampled mode off. The waiter-slot reservation of the miss registers is proved by induction only at the reduced sizes (task `mdc_wait`, 4 miss registers and 8 waiter slots), and at full size only the RTL's simulation assertions check it (*Metadata Cache Formal Proofs*, sections 6.4 and 7).
* At k 1 and one event per cycle, above the sustained intake rate, prediction all but stops, because most predicts are shed or find their key gone from the list, and triggers are shed (section 10.21).
* Which events in flight see a `METHOD` or `CTRL` write is free, and the model accepts either value, so a wrong choice there would pass (*Design Review Record*, case 110).
* Of `obs_mdc_o` only the miss-register total and the hold bits are checked, because the datasheet gives no timing for the rest (section 10.18, *Design Review Record*, cases 84 and 88).
* `fence_fill` cannot show from the ports that a flush fell between a fill and its first held replay, which only the unit test of `wry_mdc` checks (section 10.12).
* `relearn_after_fence` can time out with another seed while it waits for trainings in flight, and then fails and says so (section 10.16).
* The earlier-rule column of datasheet section 6.1.1 was measured on an uncommitted copy of the RTL.
* The model files a training in an epoch by the events seen when its record arrives, so the match-rate check of datasheet section 5.1 is necessary but not exact (section 10.20).
* The fill-order proofs of `make formal` are bounded to depth 14, and no progress property is proved unbounded (*Metadata Cache Formal Proofs*, sections 6.2 and 7).
* `make model` was timed only on a loaded machine, and `mdc_mem` is cut to one row per partition (*Wryneck-PF Metadata Ordering Model Checks*, sections 2.2 and 4).
* Some units declare local enums and structs for state that crosses no port (*Design Review Record*, case 105).
* The ASAP7 macros have no light-sleep pin, so sampled mode saves array accesses but no leakage (*Wryneck-PF Synthesis and Timing*, section 5).
* `make mutants` waives M02 and M11, whose changes are free values under the specification. M24 sits on a continuation line of an assertion and M05 in a function that only assertions call, so their kills say nothing of the tests (*Wryneck-PF Mutants*, sections 4 and 5, and *Design Review Record*, case 121).
* Three port cover points are waived at the top level and driven by unit tests instead (`dv/coverage/plan_points.txt`).
