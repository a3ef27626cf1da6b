# Crawfish-SLC

Crawfish-SLC is one slice of a compressed system-level cache. It holds 2 MiB of data in
64-byte lines that are stored as one to four 16-byte sub-blocks, under super-block tags that
each cover four lines, so that the same storage can hold up to four times as many lines. It
sits between a coherent fabric and an LPDDR5X controller with an AXI4 256-bit port on each
side, keeps 32 misses in flight and runs on one 320 MHz clock in ASAP7. Eight slices are
placed side by side, interleaved by address.

## Block diagram

```
        upstream AXI4 (256-bit)                         APB --> cf_csr: registers,
               |                                             counters, interrupt
        +------v-------+                                          |
        |  cf_ingress  |                                   +------v------+
        | return buf,  |<--- maintenance by address -------|   cf_maint  |
        | write buf,   |--- full writes ---+               | walks, scrub|
        | order, hold  |                   |               | power seq.  |
        |              |                   |               +------+------+
        +--+--------^--+            +------v-------+              | walks, scrub
   reads,  |        | R and B data  |   cf_comp    |              |
   partial |        |               |  2 engines   |              |
   writes  |        |               +------+-------+              |
        +--v--------+---+  installs        |                      |
        |  cf_tagpipe   |<-----------------+                      |
        |  T0..T3,      |<----------------------------------------+
        |  holding queue|
        |  + cf_bptr    |
        +--+-------+----+------------------+
 command   |       | MSHR alloc and join   | write-back allocation
 queue     |       |                       | (registered lookup)
        +--v-----+ |  +-----------+    +---v------+
        | cf_data| +->|  cf_mshr  |<---| cf_wbuf  |
        | 4 region    | 32 entries|    | 16 lines |
        | SRAMs,      +-----+-----+    +----+-----+
        | SECDED |          | fills         | write-backs
        +--+-----+    +-----v---------------v-----+
           |          |          cf_axim          |
     +-----v-----+    +-------------+-------------+
     | cf_decomp |                  |
     +-----------+       downstream AXI4 (256-bit)
```

## Features

- 2,048 sets, each with 16 super-tags (64 lines) and 64 sub-block slots in four region
  SRAMs with SECDED per sub-block. A line's sub-blocks lie in distinct regions, so one access
  reads a whole line.
- The product's own line compression (zero, dictionary, upper-three-byte, sign-extended
  byte and literal word codes) with two four-word-per-cycle engines and an eight-word-per-cycle
  decompressor. All-zero lines hold state only, and lines over 48 bytes are stored raw.
- Back pointers for every slot, an allocator that finds n free slots in n distinct regions
  in one pass, and pseudo-LRU replacement weighted by the sub-blocks a super-block frees. A
  write that changes a line's size never moves another line.
- 32 MSHRs with ordered target lists, secondary-miss merge, fetch-and-merge of partial
  writes and a fill fast path. A 16-entry write-back buffer with forwarding and watermark
  drain.
- Per-ID ordering of R and B, same-line ordering of every request, and SLVERR for illegal
  requests, uncorrectable errors and failed fills.
- Clean, invalidate and clean-and-invalidate by address, range, partition and whole slice.
  A range larger than a whole-slice walk is walked set by set with the range as a filter, so
  every operation ends within one walk. Background scrub, region power-down under traffic,
  partition quotas, event counters and an interrupt sit behind APB registers
  (`include/cf_slice_regs.h`).

The specification is in `doc/`: `architecture.rst`, `compression.rst`, `interface.rst`
(ports, request rules and registers) and `design_review.rst`. `testbench.rst` describes the
top-level testbench and how it checks the event counters.

## Running the checks

The test command is `make ci`, which runs lint, the unit and top-level tests, the
elaboration check and the mutants. `make help` lists every target. Build products go to
`build/`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator and slang on the shipped builds (`rtl/cf_common.f`, `rtl/cf_slice.f`) |
| `make test` | every test of `dv/tests/tests.list` in Verilator and in the simulator, there both from unknown values and with `cf_slice` started from random two-state values |
| `make elab` | elaboration of `cf_slice` with no latch, loop or badly driven net |
| `make mutants` | every row of `dv/mutants/table.tsv` against its test |
| `make model` | the Murphi models of the protocol (not part of CI) |
| `make synth` | full-size synthesis and timing of `cf_slice` |

`make ci` takes about 12 minutes on eight cores. The mutant table holds 35 rows across the
units. 31 are caught by their tests and 2 are waived with their reasons in
`dv/mutants/waivers.tsv`. Rows 23 and 31 survive, so `make mutants` fails until they are
settled. Row 23 sets the write-back flag of every pass, which changes nothing because the
write-back bound of a pass without the flag is already zero. Row 31 clears the full flag of
every write, which only selects all-ones merge strobes, and the write data buffer holds
exactly those strobes for a full write. We found no port at which either fault shows, and
the two waivers allowed are taken.

The tools, their versions and the step that each one runs are listed in
[tools/README.rst](tools/README.rst).

## Measured results

The figures below come from `make test` (the simulator run of the named test) and from
`make synth`.

| Target | Required | Measured | Source |
| --- | --- | --- | --- |
| Idle read hit, raw or zero line, AR handshake to first R beat | 8 cycles or less | 7 | `test_dr9_idle_hit_latency` |
| Idle read hit, compressed line, lower half first | 11 cycles or less | 10 | `test_dr9_idle_hit_latency` |
| Idle read hit, compressed line, upper half first | 11 cycles or less | 11 | `test_dr9_idle_hit_latency` |
| Upstream R beats on random two-beat hits from 16 IDs, over 4,000 cycles | 90% | 91% | `test_dr12_line_read_utilization` |
| Downstream R beats on streaming misses, 60-cycle memory with backpressure | 85% | 87% | `test_dr11_streaming_miss_utilization` |
| Effective capacity at steady state, 16 sets, sizes of one and two sub-blocks | 2.2x | 2.85x (45.6 valid lines per set) | `test_capacity_dense_super_blocks` |
| Compressor and decompressor rate | one line per two cycles | one line per two cycles | `comp_roundtrip` |
| Worst setup slack, full size, slow corner, 3,125 ps | 0 ps or more | -198.3 ps (total -10,492 ps) | `make synth` |
| Cells and area of `cf_slice`, full size | | 277,551 cells, 990,177 um2 | `make synth` |

One-beat hit reads of compressed lines reach 45% of the R beats (`test_dr12_line_read_utilization`),
as the decompressor takes two cycles a line. This is reported, not held to the target. Seeds 1
to 4 of the two-beat stream give 91% to 92%, so the margin is small.

## Known issues

- `make synth` at full size misses the clock: worst setup slack -198.3 ps (total negative
  slack -10,492 ps, 205 endpoints). The worst path runs at T2 from the LRU row's forwarding
  select through the cold group into the back-pointer group results. Next come T3's
  decision into the data command register of `cf_data` (-149 ps) and into the back-pointer
  write register (-40 ps). No path into an array read pin of the tag pipeline and none in
  ingress fails, since ingress offers from a register.
- `make pnr`, `make coverage` and `make formal` do not exist yet.
- The reset pins are false paths in `syn/cf_slice.sdc`, so recovery and removal of the
  synchronized reset are not timed yet.
- A pass with k dirty victims holds T3 for k + 1 cycles. A stream whose every evicted
  super-block holds a dirty line runs at about 0.40 lines per cycle, below the 0.425 that
  85% of the downstream R beats needs. The target is measured on clean streaming misses,
  and the dirty stream is not measured.
- A poisoned dirty line that is later written back, cleaned or not installed reaches memory
  with its corrupted bytes, because AXI4 has no poison signal. Only the error log and the
  interrupt record it. A cleaned line stays cached clean with its bad sub-block, so it is
  invalidated at its next read or scrub pass, and later reads return the corrupted bytes
  from memory with OKAY.
- The compressor's eight entries sustain one line per two cycles only while each install
  reaches the head of the data command queue within a few cycles of its header.
- Test weaknesses:
  - The random profiles compare hits, misses and merges only as a sum with per-kind bounds,
    evictions only as an upper bound in `test_rand_everything`, and do not compare
    `CNT_FORWARD` (`doc/testbench.rst`).
  - The `cf_bptr` testbench names a super-block victim on both `evict_group_i` and
    `super_victim_i` and never raises `block_i`, because the unit's port contract is not
    written down. A rewrite in place commits the row without an allocation there, and the
    kept slots are checked at the top level (`test_rewrite_in_place`).
  - `test_maint_range_largest` holds the completion bound on an idle slice only. Under
    traffic, where the interface note gives no bound, it checks completion.
  - Counter wrap at 32 bits and a counter clear meeting an event in the same cycle are not
    tested.
  - The simulator's two-state start is marked as a trial by the simulator.
