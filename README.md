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
                 L2 events                                   prefetch, probe
                     |                                              ^
                     v                                              |
  +----------+   +----------+   +-----------+   +-------------+   +----------+
  | wry_evin |-->| wry_pctab|-->|  wry_mdc  |-->| wry_combine |-->| wry_rank |
  |  skid 16 |   | 64 PCs   |   | 1,024 rows|   | 24-candidate|   | matrix   |
  +----------+   +----------+   | 16 MSHRs  |   | streams     |   | sorter   |
                   |     ^      | 8 WB      |   +-------------+   +----------+
                   v     |      +-----------+                          |
               +------------+     |      ^                             v
               | wry_keyflt |     v      |                        +---------+
               | 2 x 32 Kbit|   +------------+                    | wry_pfq |
               +------------+   | wry_rowupd |                    | queue 16|
                     ^          +------------+                    | recent64|
                     |          +------------+                    +---------+
                     +----------| wry_mdmem  |<---> AXI4 128-bit     |
                 metadata-      +------------+      metadata table   |
                 prefetch lookups                                    |
                                                                     |
  +---------+  +---------+  epoch counts, degree, sampled mode, clock gates
  | wry_csr |  | wry_thr |<-------------------------------------------+
  |  APB4   |  +---------+
  +---------+
```

## Features

The block is organised as eleven units with the prefix `wry_`, one shared
package and four wrappers for RAMs, clock gates and the reset synchronizer.
The specification is `doc/interface.rst` (ports, registers and the method in
full), and `doc/design_review.rst` keeps the review record.

Five features can be left out at build time: metadata prefetching
(`no_mdpf`), thinning (`no_thin`), epoch decay (`no_decay`), the tag-probe
filter (`no_probe`) and multi-key voting (`no_vote`).

## Use

The test command is:

```
make lint elab test
```

`make test BUILD=no_thin` builds and tests one build option. A top-level run
looks like this:

```
obj_dir/wry_tb --gen listwalk:nodes=65536:pcs=32 --hist 4 --sparsity 4 --batch 2 --degree 2 --order context --seed 3
```

`make model` runs the Murphi models of the metadata ordering (Debian package
rumur, outside CI).

The register header for software is `include/wry_regs.h`.

## Measured results

Results are filled in from the runs named beside each figure.

## Known issues

Each line below is a failing test, a missed target or a feature not yet
built, with its reason.
