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
        |  T0..T3       |<----------------------------------------+
        |  + cf_bptr    |
        +--+-------+----+------------------+
 data cmds |       | MSHR alloc and join   | write-back allocation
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
- Clean, invalidate and clean-and-invalidate by address, range, partition and whole slice,
  background scrub, region power-down under traffic, partition quotas, event counters and an
  interrupt behind APB registers (`include/cf_slice_regs.h`).

The specification is in `doc/`: `architecture.rst`, `compression.rst`, `interface.rst`
(ports, request rules and registers) and `design_review.rst`.

## Running the checks

The test command is `make ci`, which runs lint, the unit and top-level tests, the
elaboration check and the mutants. `make help` lists every target. Build products go to
`build/`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator and slang on the shipped builds (`rtl/cf_common.f`, `rtl/cf_slice.f`) |
| `make test` | every test of `dv/tests/tests.list` in the simulator and in Verilator |
| `make elab` | elaboration of `cf_slice` with no latch, loop or badly driven net |
| `make mutants` | every row of `dv/mutants/table.tsv` against its test |
| `make model` | the Murphi models of the protocol (not part of CI) |
| `make synth` | full-size synthesis and timing of `cf_slice` |

The tools, their versions and the step that each one runs are listed in
[tools/README.rst](tools/README.rst).

## Measured results

Every figure below comes from `make test` (the simulator run of the named test).

| Target | Required | Measured | Test |
| --- | --- | --- | --- |
| Idle read hit, raw or zero line, AR handshake to first R beat | 8 cycles or less | 7 | `test_dr9_idle_hit_latency` |
| Idle read hit, compressed line, lower half first | 11 cycles or less | 10 | `test_dr9_idle_hit_latency` |
| Idle read hit, compressed line, upper half first | 11 cycles or less | 11 | `test_dr9_idle_hit_latency` |
| Upstream R beats on random two-beat hits from 16 IDs | 90% | 94% | `test_dr12_line_read_utilization` |
| Downstream R beats on streaming misses, 60-cycle memory with backpressure | 85% | 92% | `test_dr11_streaming_miss_utilization` |
| Effective capacity at steady state | 2.2x | not measured | none yet |
| Compressor and decompressor rate | one line per two cycles | one line per two cycles | `comp_roundtrip` |

One-beat hit reads of compressed lines reach 45% of the R beats (`test_dr12_line_read_utilization`),
as the decompressor takes two cycles a line. This is reported, not held to the target.

## Known issues

- Verilator does not run the top-level testbench. Its build of that testbench takes tens of
  minutes and the test runner builds it once per test, so `make test` runs the top-level
  tests in the simulator alone and reports each Verilator run as skipped
  (`dv/tests/simulator_only.list`).
- The effective capacity target has no test yet.
- The top-level tests start the slice from unknown values in the four-state simulator, not
  from a random two-state start.
- The slice has not been synthesized or timed as a whole (`make synth` was not run), and
  `make pnr`, `make coverage` and `make formal` do not exist yet. Known timing risks: the tag
  pipeline's T0 ready depends on T3 leaving, on the data command handshake and on the
  write-back buffer's allocation lookup, which itself depends on the buffer's issue choice.
- The reset pins are false paths in `syn/cf_slice.sdc`, so recovery and removal of the
  synchronized reset are not timed yet.
- The two counterexamples of the protocol models (`doc/protocol_models.rst`) have no directed
  test yet (`test_fast_path_same_cycle_dispatch`, `test_clean_behind_open_mshr`). The rules
  that prevent them are in the RTL. The message model runs in four cut-down configurations,
  because the full one does not finish within five minutes.
- Partition quotas and maintenance by range or by partition are built but no top-level test
  exercises them yet.
- cf_bptr has no testbench of its own. The mutant shares of the units tested only at the top
  level (tag pipeline, data path, MSHRs, write-back buffer, downstream master, maintenance,
  registers) are not drawn yet.
- A poisoned dirty line that is later written back, cleaned or not installed reaches memory
  with its corrupted bytes, because AXI4 has no poison signal. Only the error log and the
  interrupt record it.
- An invalidation request after an uncorrectable error on a clean line is dropped when its
  two-entry queue is full. The line is invalidated after a later failing read instead.
- The compressor's eight entries sustain one line per two cycles only while each install
  passes T3 within about four cycles of its header.
