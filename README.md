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
(ports, request rules and registers) and `design_review.rst`.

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
| `make pnr` | synthesis and layout of the slice at 64 sets to GDS, and its sign-off figures (not part of CI) |
| `make eqcheck` | equivalence of the full-size synthesized netlist and of the routed 64-set netlist with the RTL (not part of CI) |
| `make gate` | top-level tests on the routed 64-set netlist and a reset from unknown state of its synthesized netlist (not part of CI) |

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

## Layout

The layout takes `cf_slice_layout` (`syn/cf_slice_layout.sv`), which is the slice at 64 sets
with every other size the product's and the two slice-select bits of the four-slice
testbench, so that the routed netlist also runs in `tb_cf_top`. It synthesizes to 266,011
cells, 148 of them macros. Each region SRAM is 20 `fakeram7_256x32` macros, and the tags,
back pointers and the line buffers of the ingress, MSHRs and write-back buffer are 1R1W
`fakeregfile` macros. The LRU bits (960) and the MSHR targets (3,328) are under the 4,096-bit
limit at this size and stay flops.

`make pnr` synthesizes this top and runs the stock OpenROAD flow from floorplan to GDS with
`syn/config.mk` and `syn/cf_slice_layout.sdc`. `syn/layout_report.py` then prints the
figures and fails on a negative setup slack at WC, a negative hold slack at BC, a router DRC
or antenna violation left, or a report or section that it cannot read. It is not part of
CI. It took 65 minutes here, 2.5 minutes of synthesis and 62 minutes of layout on four cores
of a shared machine with little free memory, and the flow's peak memory was 5.7 GB. The
constraints are the following:

- One 3,125 ps clock, with 60 ps of setup and 20 ps of hold uncertainty.
- Every port has a maximum delay of 30% of the period and a minimum of 40 ps, against a
  virtual clock with a source latency of 400 ps that stands for the clock trees of the
  neighbouring blocks.
- The reset port and the power acknowledge are false paths. Recovery and removal of the
  synchronized reset are timed from the clock tree on (`syn/cts_reset.tcl`), once placement
  has buffered the reset.

`make gate` runs top-level tests in the simulator on the routed netlist, with the PDK's cell
models and our own macro models (`dv/gate/cf_gate_macros.sv`). The build defines
`CF_NETLIST`, which gives the testbench 64 sets and puts `dv/gate/cf_slice_netlist.sv` in the
place of `cf_slice`. A netlist has none of the internal signals that the testbench watches,
so the SRAM activity checks are skipped and the monitor's data-command checks see no
traffic in this build. The port checks against the reference model run as usual.
`make gate` also starts the synthesized netlist from unknown values and checks that every
control output (valid, ready, `pd_req_o`, `irq_o`, `pready` and `pslverr`) is known from
the second cycle of reset onward.

## Measured results

The figures below come from `make test` (the simulator run of the named test) and from
`make synth`.

| Target | Required | Measured | Source |
| --- | --- | --- | --- |
| Idle read hit, raw or zero line, AR handshake to first R beat | 8 cycles or less | 7 | `test_dr9_idle_hit_latency` |
| Idle read hit, compressed line, lower half first | 11 cycles or less | 10 | `test_dr9_idle_hit_latency` |
| Idle read hit, compressed line, upper half first | 11 cycles or less | 11 | `test_dr9_idle_hit_latency` |
| Upstream R beats on random two-beat hits from 16 IDs, over 4,000 cycles | 90% | 92% | `test_dr12_line_read_utilization` |
| Downstream R beats on streaming misses, 60-cycle memory with backpressure | 85% | 87% | `test_dr11_streaming_miss_utilization` |
| Effective capacity at steady state, 16 sets, sizes of one and two sub-blocks | 2.2x | 2.85x (45.6 valid lines per set) | `test_capacity_dense_super_blocks` |
| Compressor and decompressor rate | one line per two cycles | one line per two cycles | `comp_roundtrip` |
| Worst setup slack, full size, slow corner, 3,125 ps | 0 ps or more | -419.7 ps (total -145,492 ps) | `make synth` |
| Cells and area of `cf_slice`, full size | | 275,516 cells, 989,866 um2 | `make synth` |
| Layout at 64 sets, setup WNS and TNS at WC | 0 ps or more | +53.9 ps, 0 ps | `make pnr` |
| Layout at 64 sets, hold WNS and TNS at BC | 0 ps or more | -46.8 ps, -4,633 ps (371 output ports) | `make pnr` |
| Layout at 64 sets, router DRC and antenna violations | 0 | 0 and 0 | `make pnr` |
| Layout at 64 sets, core area, utilization, macros, cells | | 151,649 um2, 53.0%, 148, 757,618 instances (321,050 without tap and fill cells) | `make pnr` |
| Equivalence of the full-size and the routed 64-set netlists | proved | no verdict, see the known issues | `make eqcheck` |
| Top-level tests on the 64-set netlist: `test_read_hit_raw`, `test_read_miss_fill`, `test_full_write_hit`, `test_partial_write_miss`, `test_size_grow`, `test_random` (seed 1) | pass | pass on the routed netlist | `make gate` |
| Synthesized 64-set netlist from unknown values, control outputs known from reset on | known | known | `make gate` |

One-beat hit reads of compressed lines reach 45% of the R beats (`test_dr12_line_read_utilization`),
as the decompressor takes two cycles a line. This is reported, not held to the target. Seeds 1
to 6 of the two-beat stream gave 90% to 91% before the tag pipeline's flow-control change,
and seed 1 gives 92% after it, so the margin is small.

## Known issues

- `make synth` at full size misses the clock: worst setup slack -419.7 ps (total negative
  slack -145,492 ps). The worst path runs from the ingress request queue through its hold comparisons and T0 into the read
  enables of the tag, back-pointer and LRU arrays. Next come the MSHR lookup register fed
  from T3 (-180 ps) and the 64-entry pick arbiter of the read return buffer (-56 ps). The
  tag pipeline's flow-control redesign and the registered MSHR, downstream master and
  ingress paths took the slack from -1,033 ps to this figure.
- `make coverage` and `make formal` do not exist yet.
- `make pnr` misses hold at BC by 46.8 ps (total -4,633 ps). All 371 failing endpoints are
  output ports (`m_axi_wdata_o`, `s_axi_rdata_o`, the downstream addresses and IDs,
  `apb_prdata_o`), checked against the 400 ps virtual port clock with a 40 ps minimum
  output delay. After global routing these ends met hold with +0.4 ps, and the flow does
  no hold repair after detailed routing, so the routed wires and the BC tree latency took
  the margin. Internal hold meets with +5.3 ps and reset removal with +61.2 ps. The 400 ps
  is a chosen value, and one fixed latency cannot follow the tree at both WC and BC. An
  earlier run with the port delays against the ideal clock edge had hold slacks down to
  -478 ps on the flops behind the inputs, which led to the virtual port clock.
- `make eqcheck` fails. The routed 64-set netlist ended without a verdict after 23
  minutes: the equivalence check found no partner in the RTL for the reset synchronizer's
  output register (`u_reset_sync.second_q`), which drives the reset tree. It would go on
  only with its glitch checks on clocks and resets turned off, which we did not do. The full-size
  runs were stopped before their wall budget ran out, by the kernel for lack of memory or
  by hand to free memory for the layout. A run without a verdict counts as a failure.
- In the gate-level build the SRAM activity checks are skipped and the data command checks
  of the monitor see no traffic, as described above.
- The layout skips the A-to-Y timing groups of `XOR2x1`, `XOR2x2`, `XNOR2x1` and `XNOR2x2`
  in the PDK's BC library, because the WC cells that the design is linked to have no
  matching group (warning STA-1122), so those arcs are not timed at BC as that library
  gives them.
- `test_scrub_double_error_clean` fails. An uncorrectable error that the scrubber finds on
  a clean line does not request the ECC invalidation pass, because a scrub command carries
  no line address. The line answers SLVERR on every read until a full write replaces it,
  and `CNT_ECC_UNCORR` counts every scrub pass over it.
- The reset pins are false paths in `syn/cf_slice.sdc`, so `make synth` does not time
  recovery and removal of the synchronized reset. The layout times them after the clock
  tree.
- A pass with k dirty victims holds T3 for k + 1 cycles. A stream whose every evicted
  super-block holds a dirty line runs at about 0.40 lines per cycle, below the 0.425 that
  85% of the downstream R beats needs. The target is measured on clean streaming misses,
  and the dirty stream is not measured.
- A poisoned dirty line that is later written back, cleaned or not installed reaches memory
  with its corrupted bytes, because AXI4 has no poison signal. Only the error log and the
  interrupt record it.
- An invalidation request after an uncorrectable error on a clean line is dropped when its
  two-entry queue is full. The line is invalidated after a later failing read instead.
- The compressor's eight entries sustain one line per two cycles only while each install
  reaches the head of the data command queue within a few cycles of its header.
- The tag-pipeline Murphi model (`doc/protocol_models.rst`) checks closing in the cycle of
  the first fill beat. The RTL now sets the closing bit one cycle later and walks three
  cycles after it, and the model has not been updated to that timing.
- Test weaknesses:
  - The random profiles count some events by inference (super-block victims as a lower
    bound, same-line holds as overlapping requests) and do not compare the hit, miss,
    eviction, forward, merge and ECC counters with the reference model.
  - Write-back errors are planted only on lines that are cleaned and invalidated, so a
    failed write-back of a line that stays cached is not exercised.
  - `test_maint_range_largest` asserts its own completion allowance (sets x 16 passes at 4
    cycles each plus 2,000 cycles), not the bound in `doc/interface.rst`.
  - The `cf_bptr` testbench does not drive super-block victims or a rewrite in place. Both
    are exercised at the top level only.
  - Counter wrap at 32 bits and a counter clear meeting an event in the same cycle are not
    tested.
  - Verilator stops at the first `$error`, so its log shows one failure. The simulator's
    two-state start is marked as a trial by the simulator.
