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
  +----------+   +-----------+   | 16 MSHRs   |   | streams     |   | sorter   |
                    |    ^       | 8 WB rows  |   +-------------+   +----------+
                    v    |       +------------+                          |
               +------------+      |       ^                             v
               | wry_keyflt |      v       |                       +----------+
               | 2 x 32 Kbit|   +------------+                     | wry_pfq  |
               +------------+   | wry_rowupd |                     | queue 16 |
                     ^          +------------+                     | recent 64|
                     |          +------------+                     +----------+
                     +----------| wry_mdmem  |<--> AXI4 128-bit          |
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
* 1,024-row 8-way metadata cache with tag-before-data lookup, 16 MSHRs, a
  32-entry replay queue, an 8-entry writeback buffer with forwarding,
  admission with reserved resources, flush and invalidate walks.
* Pipelined row update with decay, insert or increment, thinning before
  pruning, and same-row forwarding.
* AXI4 manager with 16 reads and 8 writes outstanding, interleaved read
  beats and a read-after-write hold per row.
* Multi-key voting with lazy positions and a 24-candidate cut, pooled batch
  selection in both orderings through a comparison-matrix sorter.
* Issue queue with a 64-entry recent filter, tag probe, credits, staleness
  and metadata prefetching.
* Epoch throttle with degree control, sampled mode, clock gating and light
  sleep, and APB4 registers with 48 PMU counters and interrupts.

Five features can be left out at build time: metadata prefetching
(`no_mdpf`), thinning (`no_thin`), epoch decay (`no_decay`), the tag-probe
filter (`no_probe`) and multi-key voting (`no_vote`). Ports are the same in
every build.

The documents are in `doc/`: the interface and method datasheet
(`interface.rst`), the review record (`design_review.rst`), the design notes
of each unit (`design/`), the verification plan (`verification.rst`), the
protocol models (`protocol_model.rst`), the formal proofs (`formal.rst`), the
mutant table (`mutants.rst`) and synthesis (`synthesis.rst`). The register
header for software is `include/wry_regs.h`.

## Use

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test
```

`make test BUILD=no_thin` builds the harness for one build option and runs
its tests. A top-level run looks like this:

```
obj_dir/wry_tb --gen listwalk:nodes=65536:pcs=32 --hist 4 --sparsity 4 --batch 2 --degree 2 --order context --seed 3
```

The targets below are run outside the per-landing CI.

| Target | What it runs |
|---|---|
| `make model` | Murphi models of the metadata ordering (Debian package rumur) |
| `make formal` | SymbiYosys proofs of MSHR uniqueness and writeback ordering |
| `make mutants` | the 30 planted test faults of `dv/mutants/mutants.tsv` |
| `make synth DESIGN=<unit>` | ASAP7 synthesis and timing of one module |

## Measured results

Every figure below was measured on this tree by the make target named
beside it. The targets are the requirements' figures.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Burst intake | 1 event per cycle in bursts of 32, no drops, rows on chip | 0 drops | `make test` (`perf_throughput`) |
| Sustained intake | 1 event per 2 cycles over 100,000 events, no drops | 0 drops | `make test` (`perf_throughput`) |
| Latency | first prefetch within 12 cycles of a key event, row on chip | 12 cycles | `make test` (`perf_latency`) |
| Row accesses | at most 1.0 data-array row access per event, H 4, S 4, list walk | 0.049 | `make test` (`perf_listwalk`) |
| Metadata traffic | metadata DRAM bytes under 40% of demand-miss bytes | 3.6% | `make test` (`perf_listwalk`) |
| Throttle entry | sampled mode within 2 epochs of an uncorrelated trace | 1 epoch | `make test` (`perf_throttle`) |
| Throttle saving | data-array accesses cut at least 8 times in sampled mode | 4.8 times (missed) | `make test` (`perf_throttle`) |
| Throttle exit | full mode within 2 epochs after correlation resumes | 1 epoch | `make test` (`perf_throttle`) |

The list-walk figures are counted over the last 8 of 16 passes of
`listwalk:nodes=65536:pcs=32` at the default operating point. Each unit was
also synthesized alone for ASAP7 at 2.5 ns (`make synth DESIGN=<unit>`,
before placement). No unit has a negative setup slack at the slow or the fast
corner. The table below gives the smallest setup slack of each unit;
`doc/synthesis.rst` has the rest.

| Unit | Cells | Worst setup slack at the slow corner (ps) |
|---|---|---|
| wry_evin | 7,182 | 1,168 |
| wry_pctab | 47,636 | 337 |
| wry_keyflt | 10,887 | 731 |
| wry_mdc | 84,683 | 171 |
| wry_rowupd | 44,110 | 954 |
| wry_mdmem | 10,775 | 930 |
| wry_rank | 228,375 | 684 |
| wry_pfq | 47,623 | 752 |
| wry_thr | 4,371 | 877 |
| wry_csr | 11,747 | 756 |

`make model` passes both Murphi models (about 3 minutes), and `make formal`
proves MSHR uniqueness and writeback ordering by induction, with the fill
ordering checks bounded to depth 16.

## Known issues

Each line below is a failing test, a missed target, an unfinished check or a
known weakness, with its reason.

* `aliased` and `no_probe_ctrl` (top-level, full build) fail: a trigger batch
  that waits in `wry_combine` until after a later merge of its PC pools from
  the merged stream but reports the trigger's access count, so its lines come
  out empty. The batch header must carry the count its positions are relative
  to (interface section 7); the fix is not yet made.
* `perf_throttle` misses the throttle saving: data-array accesses are cut 4.8
  times in sampled mode against the 8 required (0.251 row accesses per event
  in full mode, 0.052 in sampled mode). Part of the gap comes from full-mode
  events dropped at the skid buffer on this memory-bound trace, which lowers
  the full-mode rate. This is the first attempt at the target.
* During an invalidate, a fill of another partition can still evict and write
  back a dirty row of the fenced partition before the walk starts, because
  the cache learns the command's kind only with the walk. A drop input from
  the registers to the cache would close it.
* `wry_pfq` handles one batch line per cycle. Under sustained traffic some
  lines are lost at its 32-line input buffer; they are reported on
  `obs_pfdrop_*` and counted as queue full.
* `make synth` was run unit by unit only. The whole top and `wry_combine`
  did not finish (`wry_rank` alone took 69 minutes in ABC), and `make pnr`,
  the gate-level check from X in Icarus and the hold repair were not run. The
  pre-layout hold slack is negative on paths into macros and on enable
  feedback loops.
* The coverage target (90% of lines and branches) has no make target yet and
  was not measured.
* `make formal` bounds the fill ordering checks to depth 16; the progress
  property was not proved.
* `make mutants` ends with 25 of 30 rows killed or waived. M22 and M23 were
  proved equivalent with Yosys and eqy by hand, outside the make target, and
  M10, M13 and M28 survive with an equivalence argument but no proof
  (`doc/mutants.rst`). The mutants are therefore not yet part of CI.
* CI (`bash .ci/run`) took 12 minutes 48 seconds on 8 cores on a clean
  clone, against the ten minutes aimed at. Most of it is the compilation of
  the six harness builds.
* `wry_mdc.sv` is longer than the 600 lines of logic after which a module is
  split.
* The review case of a key filter rotating within one list-walk pass has no
  top-level test yet.
* The model checks the input buffer of the issue queue only against an upper
  bound, and takes the sampled-mode boundary from `obs_sampled_o` rather than
  from the exact access the PC table processed last.
* A corner of the row update (a prune that lowers the peak between two
  thinnings at different levels) was checked against the previous design
  outside the repository but is not reached by `make unit-rowupd`.
