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
        | order, offer |                   |               | power seq.  |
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
 queue     |       |                       | (free entries taken
        +--v-----+ |  +-----------+    +---v------+  at the leave of T3)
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
  drain. A pass takes all its write-back entries when it leaves T3, and its victim reads
  wait with it in the data command queue.
- Requests reach the tag pipeline from a registered ingress offer, whose hold check is made
  one cycle ahead, so no array pin waits on a compare across the request queue.
- Per-ID ordering of R and B, same-line ordering of every request, and SLVERR for illegal
  requests, uncorrectable errors and failed fills.
- Clean, invalidate and clean-and-invalidate by address, range, partition and whole slice.
  A range larger than a whole-slice walk is walked set by set with the range as a filter, so
  every operation ends within one walk. Background scrub that names the owners of a bad
  slot and invalidates clean ones, an ECC invalidation queue that never drops a request,
  region power-down under traffic, partition quotas, event counters and an interrupt sit
  behind APB registers (`include/cf_slice_regs.h`).

The specification is in `doc/`: `architecture.rst`, `compression.rst`, `interface.rst`
(ports, request rules and registers), `design_review.rst`, `protocol_models.rst` and
`testbench.rst` (what the top-level testbench checks, and which counters it compares
exactly). The formal proofs are described in `dv/formal/README.rst`.

## Running the checks

The test command is `make ci`, which runs lint, the unit and top-level tests with line and
branch coverage taken from their Verilator runs, the coverage check, the elaboration check
and the mutants. `make help` lists every target. Build products go to `build/`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator and slang on the shipped builds (`rtl/cf_common.f`, `rtl/cf_slice.f`) |
| `make test` | every test of `dv/tests/tests.list` in Verilator and in the simulator, there both from unknown values and with `cf_slice` started from random two-state values |
| `make coverage` | line and branch coverage of the RTL of `cf_slice`, merged over the Verilator runs of `make test`, and the covergroup bins, against 90% (exclusions with reasons in `dv/coverage/exclusions.tsv`) |
| `make elab` | elaboration of `cf_slice` with no latch, loop or badly driven net |
| `make mutants` | every row of `dv/mutants/table.tsv` against its test |
| `make formal` | the proofs of `dv/formal` (not part of CI, see the known issues) |
| `make model` | the Murphi models of the protocol (not part of CI) |
| `make synth` | full-size synthesis and timing of `cf_slice` |
| `make pnr` | synthesis and layout of the slice at 64 sets to GDS, and its sign-off figures (not part of CI) |
| `make eqcheck` | equivalence of the full-size synthesized netlist and of the routed 64-set netlist with the RTL (not part of CI) |
| `make gate` | top-level tests on the routed 64-set netlist and a reset from unknown state of its synthesized netlist (not part of CI) |

`make ci` took 16 minutes on eight cores here. The mutant table holds 32 rows across the
units: 30 are caught by their tests and 2 are waived with their reasons in
`dv/mutants/waivers.tsv`. Rows 20, 22, 23 and 31 left the table when the lines they named
were removed from the RTL.

The tools, their versions and the step that each one runs are listed in
[tools/README.rst](tools/README.rst).

## Layout

The layout figures below were measured on the RTL as it stood before the ingress offer
register, the registered picks, the queued victim reads and the scrub invalidation were
merged. `make pnr` has not been run on the current RTL.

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

The figures below come from `make test` (the simulator run of the named test), `make
coverage`, `make mutants`, `make formal` and `make synth`, run on the current RTL, and from
`make pnr`, `make eqcheck` and `make gate` on the earlier RTL named under Layout.

| Target | Required | Measured | Source |
| --- | --- | --- | --- |
| Idle read hit, raw or zero line, AR handshake to first R beat | 8 cycles or less | 7 | `test_dr9_idle_hit_latency` |
| Idle read hit, compressed line, lower half first | 11 cycles or less | 10 | `test_dr9_idle_hit_latency` |
| Idle read hit, compressed line, upper half first | 11 cycles or less | 11 | `test_dr9_idle_hit_latency` |
| Upstream R beats on random two-beat hits from 16 IDs, over 4,000 cycles | 90% | 92% | `test_dr12_line_read_utilization` |
| Downstream R beats on streaming misses, 60-cycle memory with backpressure | 85% | 87% | `test_dr11_streaming_miss_utilization` |
| Downstream R beats on streaming misses whose every fill evicts dirty data, compressed lines of one sub-block | 85% | 52% (missed) | `test_dr11_streaming_dirty_utilization` |
| The same with raw lines | 85% | 74% (missed) | `test_dr11_streaming_dirty_utilization` |
| Effective capacity at steady state, 16 sets, sizes of one and two sub-blocks | 2.2x | 2.84x (45.4 valid lines per set) | `test_capacity_dense_super_blocks` |
| SRAM activity: tag and back-pointer arrays read once per pass, region reads and writes as the data commands name them | exact | checked from the RAM probes at the end of every top-level test that does not scrub | `make test` |
| Compressor and decompressor rate | one line per two cycles | one line per two cycles | `comp_roundtrip` |
| Round trip through the compressor and decompressor | 100,000 generated lines | 100,000 lines, no mismatch | `comp_roundtrip` |
| Line and branch coverage of the RTL of `cf_slice` | 90% and 90% | 97.7% line, 99.4% branch, 105 of 105 covergroup bins | `make coverage` |
| Mutants caught | 30 rows, at most 2 waived | 30 of 32 caught, 2 waived | `make mutants` |
| Formal proofs | decided, depth stated | 13 of 14 properties pass: 7 ownership properties by one-step induction, MSHR, response order and counters by induction, the write-back buffer bounded at 12 cycles. `line_size_a` is undecided | `make formal` |
| Worst setup slack, full size, slow corner, 3,125 ps | 0 ps or more | -164.4 ps (total -13,608 ps, 271 endpoints) | `make synth` |
| Cells and area of `cf_slice`, full size | | 315,442 cells, 994,577 um2 | `make synth` |
| Layout at 64 sets, setup WNS and TNS at WC | 0 ps or more | +53.9 ps, 0 ps | `make pnr` |
| Layout at 64 sets, hold WNS and TNS at BC | 0 ps or more | -46.8 ps, -4,633 ps (371 output ports) | `make pnr` |
| Layout at 64 sets, router DRC and antenna violations | 0 | 0 and 0 | `make pnr` |
| Layout at 64 sets, core area, utilization, macros, cells | | 151,649 um2, 53.0%, 148, 757,618 instances (321,050 without tap and fill cells) | `make pnr` |
| Equivalence of the full-size and the routed 64-set netlists | proved | no verdict, see the known issues | `make eqcheck` |
| Top-level tests on the 64-set netlist: `test_read_hit_raw`, `test_read_miss_fill`, `test_full_write_hit`, `test_partial_write_miss`, `test_size_grow`, `test_random` (seed 1) | pass | pass on the routed netlist | `make gate` |
| Synthesized 64-set netlist from unknown values, control outputs known from reset on | known | known | `make gate` |

One-beat hit reads of compressed lines reach 46% of the R beats (`test_dr12_line_read_utilization`),
as the decompressor takes two cycles a line. This is reported, not held to the target.
Seeds 1 to 4 of the two-beat stream gave 91% to 92%, so the margin is small.

## Known issues

- `make synth` at full size misses the clock: worst setup slack -164.4 ps (total negative slack
  -13,608 ps, 271 failing endpoints). Most failing
  endpoints start at the write-back buffer's registered allocations (`u_wbuf.alloc_q`) and
  run through its free count and the T3 leave into the MSHR entries and the back-pointer
  group register. Two attempts were made on the current design. Offering ingress requests
  to T0 from a register, with per-array read selects, and registering the return-buffer
  and MSHR read picks took the slack from -419.7 ps to -192.9 ps. Computing every
  super-tag's freed sub-blocks and slots before the late cold-group select, and selecting
  the group super-tag at T2, took it to -121.7 ps. Keeping a write-back buffer entry back for a
  partial line, a fix found by the formal proof, then put a select on the same leave path
  and gave the present figure. The leave path had positive slack before the victim reads
  were queued with their pass, and registering the buffer's free count a cycle earlier is
  the next step.
- `test_dr11_streaming_dirty_utilization` fails. Streaming misses whose every fill evicts
  dirty data reach 52% of the downstream R beats with compressed lines of one
  sub-block and 74% with raw lines, against 85%. T3 no longer holds a cycle per dirty
  victim. The compressed stream is bound by the data path, which executes in order and
  feeds the decompressor at most every other cycle, so four victim reads and four installs
  take 11 cycles. The raw stream is bound by the 16 write-back buffer entries against the
  20-cycle write response of the memory model. Clean streaming misses meet the target.
- `make formal` fails and is not part of CI. The property `line_size_a` of the ownership
  proof is undecided (stopped after 700 s with bitwuzla and 510 s with yices), and the
  decided jobs take about ten minutes together. The other seven ownership properties, the
  MSHR, response-order and counter proofs pass, and the write-back buffer proofs are
  bounded at 12 cycles (`dv/formal/README.rst`).
- `make pnr`, `make eqcheck` and `make gate` were last run on the RTL before the changes
  named under Layout, and not on the current RTL. There the layout missed hold at BC by
  46.8 ps (total -4,633 ps) on 371 output ports (`m_axi_wdata_o`, `s_axi_rdata_o`, the
  downstream addresses and IDs, `apb_prdata_o`), checked against the 400 ps virtual port
  clock with a 40 ps minimum output delay. These ends met hold with +0.4 ps after global
  routing, and the flow does no hold repair after detailed routing. The 400 ps is a chosen
  value, and one fixed latency cannot follow the clock tree at both WC and BC.
- `make eqcheck` has given no verdict. The routed 64-set netlist ended after 23 minutes
  without one, because the check found no partner in the RTL for the reset synchronizer's
  output register, which drives the reset tree. The full-size runs were stopped for lack of
  memory. A run without a verdict counts as a failure.
- In the gate-level build the SRAM activity checks are skipped and the data command checks
  of the monitor see no traffic, because a netlist has none of the signals they watch.
- The layout skips the A-to-Y timing groups of `XOR2x1`, `XOR2x2`, `XNOR2x1` and `XNOR2x2`
  in the PDK's BC library, because the WC cells that the design is linked to have no
  matching group, so those arcs are not timed at BC as that library gives them.
- The reset pins are false paths in `syn/cf_slice.sdc`, so `make synth` does not time
  recovery and removal of the synchronized reset. The layout times them after the clock
  tree.
- A poisoned dirty line that is later written back, cleaned or not installed reaches memory
  with its corrupted bytes, because AXI4 has no poison signal. Only the error log and the
  interrupt record it. A cleaned line stays cached clean with its bad sub-block, so it is
  invalidated at its next read or scrub pass, and later reads return the corrupted bytes
  from memory with OKAY.
- A full write that joins the open MSHR entry of a poisoned line replaces every byte, but
  the line is still installed poisoned, so its reads answer SLVERR until a later full write
  replaces it. This was found by reading `cf_mshr` and is not tested.
- A write-back that gets an error response leaves a cleaned line cached clean, so its data
  is lost when the line is later evicted (`doc/interface.rst`, downstream master).
- The compressor's eight entries sustain one line per two cycles only while each install
  reaches the head of the data command queue within a few cycles of its header.
- The message model of `doc/protocol_models.rst` keeps the write-back rules from before the
  victim reads were queued, and neither model holds the ECC invalidation pass or its queue.
- Test weaknesses:
  - The random profiles compare hits, misses and merges only as a sum with per-kind bounds,
    evictions only as an upper bound in `test_rand_everything`, and do not compare
    `CNT_FORWARD` (`doc/testbench.rst`).
  - SRAM activity is checked against the data commands and the tag-pipeline passes seen on
    the slice wiring, not against line sizes taken from the reference model, and not in
    tests that scrub.
  - The `cf_bptr` testbench names a super-block victim on both `evict_group_i` and
    `super_victim_i` and never raises `block_i`, because the unit's port contract is not
    written down. A rewrite in place commits the row without an allocation there, and the
    kept slots are checked at the top level (`test_rewrite_in_place`).
  - `test_maint_range_largest` holds the completion bound on an idle slice only. Under
    traffic, where the interface note gives no bound, it checks completion.
  - The ECC request queue's depth rests on an argument and a simulation assertion. The
    burst test reached 4 queued requests and the unit test fills all 17 entries.
  - The coverage holes left under 100% are listed by `make coverage`. Verilator 5.052 does
    not count case arms that hold only a `return`.
  - The simulator's two-state start is marked as a trial by the simulator.
