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

RESULTS

## Known issues

Each line below is a failing test, a missed target, an unfinished check or a
known weakness, with its reason.

KNOWN
