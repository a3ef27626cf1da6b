# Crawfish-SLC

Crawfish-SLC is one slice of a compressed system-level cache. It holds 2 MiB of data in
64-byte lines that are stored as one to four 16-byte sub-blocks, under super-block tags that
each cover four lines, so that the same storage can hold up to four times as many lines. It
sits between a coherent fabric and an LPDDR5X controller with a 256-bit port on each side,
AXI4 with the AXI5 atomic extension upstream and AXI4 downstream, keeps 32 misses in flight
and runs on one 320 MHz clock in ASAP7. Eight slices are
placed side by side, interleaved by address on 256-byte super-blocks (address bits
[10:8]).

This is version 1.3 of the slice: release 1.0 with the super-block prefetcher, the
compressibility-aware bypass and insertion, and AXI5 atomics executed at the slice, the
first three of the later features. Every feature of the specification is in the RTL. The
targets it misses are listed under Known issues with their best figures.

## Block diagram

```
        upstream AXI4 (256-bit)                         APB --> cf_csr: registers,
               |                                             counters, interrupt
        +------v-------+  prefetches  +-------------+             |
        |  cf_ingress  |<-------------| cf_prefetch |<---+  +------v------+
        | return buf,  |              +-------------+    |  |   cf_maint  |
        | write buf,   |<---- maintenance by address ----+--|  walks,     |
        | order, offer |--- full writes ---+             |  |  scrub,     |
        |              |                   |             |  |  power seq. |
        +--+--------^--+            +------v-------+     |  +------+------+
   reads,  |        | R and B data  |   cf_comp    |     |         | walks, scrub
   partial |        |               |  2 engines   |     |         |
   writes  |        |               +------+-------+     |triggers |
        +--v--------+---+  installs        |             |         |
        |  cf_tagpipe   |<-----------------+             |         |
        |  T0..T3,      |--------------------------------+         |
        |  holding queue|<-----------------------------------------+
        |  + cf_bptr,   |
        |  bypass unit  |
        +--+-------+----+------------------+
 command   |       | MSHR alloc and join   | write-back allocation
 queue     |       |                       | (free entries taken
        +--v-----+ |  +-----------+    +---v------+  at the leave of T3)
        | cf_data| +->|  cf_mshr  |<---| cf_wbuf  |
        | 4 region    | 32 entries|    | 16 lines |
        | SRAMs,      | atomics   |    +----+-----+
        | SECDED |    +-----+-----+         | write-backs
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
  byte and literal word codes) with two four-word-per-cycle engines and a pipelined decompressor that
  takes a line every cycle. All-zero lines hold state only, and lines over 48 bytes are stored raw.
- Back pointers for every slot, an allocator that finds n free slots in n distinct regions
  in one pass, and pseudo-LRU replacement weighted by the sub-blocks a super-block frees. A
  write that changes a line's size never moves another line.
- 32 MSHRs with ordered target lists, secondary-miss merge, fetch-and-merge of partial
  writes and a fill fast path. A 16-entry write-back buffer with forwarding and watermark
  drain, whose entries hand their lines to the downstream master and leave the wait for
  the write response to 16 address-only write trackers. It offers T3 its free entries
  from registers, and reserves an entry by a register for a partial line of a failed
  fill. A pass takes all its write-back entries when it leaves T3, with a bound that is
  registered at T2, and its victim reads wait with it in the data command queue.
- Requests reach the tag pipeline from a registered ingress offer, whose hold check is made
  one cycle ahead, so no array pin waits on a compare across the request queue. A read
  miss, an MSHR join or a partial write writes no row of its set, so the next pass of the
  set follows it through T3 without a bubble.
- A super-block prefetcher (`cf_prefetch`, off at reset). A demand miss that goes to
  memory queues the missing lines of its super-block, at degree 0, 1 or 2, and they enter
  the request queue as prefetches that never hold a demand request back. A prefetched line
  is installed clean with a per-line prefetched bit, and a throttle over windows of 64
  issued prefetches drops the degree to 0 when too few of them are used. Its control,
  status and six counters are APB registers (`PF_CTRL`, `PF_STATUS`, `CNT_PF_*`).
- Compressibility-aware bypass and insertion (`cf_tagpipe_bypass`, off at reset). A clean
  fill from memory of at least a programmed size (raw lines at reset) that would evict a
  line or a super-block is not installed under the aware policy, except every 32nd, and one
  that fits in free space is inserted without an LRU update. Set dueling over 4 (16 and 64
  sets) or 32 (full size) leader sets per policy chooses the policy of the other sets from a
  saturating selector trained by the downstream reads. Its control, status and two counters
  are APB registers (`BYPASS_CTRL`, `BYPASS_STATUS`, `CNT_BYPASS`, `CNT_LOW_PRIORITY`).
- AXI5 atomics executed at the slice (`s_axi_awatop_i`): AtomicStore and AtomicLoad with
  ADD, CLR, EOR, SET, SMAX, SMIN, UMAX and UMIN on 1 to 8 bytes in either endianness,
  AtomicSwap, and AtomicCompare on 2 to 32 bytes outbound. An atomic is dispatched like a
  partial write, joins or opens an MSHR entry, and is performed in its place in the entry's
  walk by a two-stage arithmetic unit (`cf_mshr_atomic`) on the line as the earlier targets
  left it. The walk returns the old 32-byte half on R and sends the completion that lets B
  go. A walk whose only target is an atomic holds the walker for three cycles, and its result
  is installed from a hand-off register while the next walk runs. Atomics never go
  downstream as atomics. Illegal forms and reserved codes answer SLVERR with the beats the
  manager expects. Two counters (`CNT_ATOMIC`, `CNT_ATOMIC_ERROR`) count them.
- Per-ID ordering of R and B, same-line ordering of every request, atomics included, and
  SLVERR for illegal requests, uncorrectable errors and failed fills.
- Clean, invalidate and clean-and-invalidate by address, range, partition and whole slice.
  A range larger than a whole-slice walk is walked set by set with the range as a filter, so
  every operation ends within one walk. Walk passes take turns with requests at the tag
  pipeline, so traffic goes on during walks and power-down. While an invalidate goes by
  walk, a write that goes through an MSHR entry waits in ingress only while its set is among
  those of the walk's next passes (half the sets, at most 16), and each pass waits until
  its set holds no write or entry built from a dirty cached copy. A power-down counts the
  data commands queued at the end of its walk instead of waiting for an idle data path.
  Background scrub that names the owners of a bad
  slot and invalidates clean ones, an ECC invalidation queue that never drops a request,
  region power-down under traffic, partition quotas, event counters and an interrupt sit
  behind APB registers (`include/cf_slice_regs.h`).

## Integration

Eight slices make a 16 MiB cache. The interconnect sends each request to the slice named by
address bits [10:8], so the granule is one 256-byte super-block, and each slice has its
`slice_id_i` tied to its number. The slice does not check these bits. A request routed to
the wrong slice is served as if its select bits held `slice_id_i`, with an OKAY response.
The slice removes the select bits before indexing and restores them on every downstream
address and in the error log.

`rst_ni` asserts asynchronously and is released through two flops. APB transfers complete
from the fourth clock edge after the release of `rst_ni`. The tags are then cleared at one
set per cycle, `STATUS.INIT_DONE` reads 1 after 2,050 edges, and the first AXI handshake can
take place at edge 2,052 at full size.

Regions 1 to 3 are powered down by a write to `POWER_CTRL`. The slice evicts and writes back
the region's lines itself, then raises `pd_req_o[r]` and waits for `pd_ack_i[r]`. Software
waits for `POWER_STATUS.BUSY` to fall.

Errors answer SLVERR upstream (never DECERR), are counted, set a bit of `IRQ_STATUS`, and the
first of them is kept in `ERR_ADDR` and `ERR_INFO`. The sections "Slice select", "Reset",
"Region power handshake" and "Interrupts and the error log" of `doc/interface.rst` give the
rules, and `include/cf_slice_regs.h` the register map.

The specification is in `doc/`: `architecture.rst`, `compression.rst`, `interface.rst`
(ports, request rules and registers), `design_review.rst`, `protocol_models.rst` and
`testbench.rst` (what the top-level testbench checks, and which counters it compares
exactly). The formal proofs are described in `dv/formal/README.rst`.

## Running the checks

The test command is `make ci`, which runs lint, the unit and top-level tests with line and
branch coverage taken from their Verilator runs, the coverage check, the elaboration check,
the mutants and the formal proofs. `make help` lists every target. Build products go to `build/`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator and slang on the shipped builds (`rtl/cf_common.f`, `rtl/cf_slice.f`) |
| `make test` | every test of `dv/tests/tests.list` in the simulator from unknown values, and the tests of the coverage build (`dv/top/tb_cf_top_cover.f`) also in Verilator and with `cf_slice` started from random two-state values |
| `make coverage` | line and branch coverage of the RTL of `cf_slice`, merged over the Verilator runs of `make test`, and the covergroup bins, against 90% (exclusions with reasons in `dv/coverage/exclusions.tsv`) |
| `make elab` | elaboration of `cf_slice` with no latch, loop or badly driven net |
| `make mutants` | every row of `dv/mutants/table.tsv` against its test or its equivalence proof |
| `make formal` | the proofs of `dv/formal/jobs.tsv`, `FORMAL_JOBS` side by side (all cores by default) |
| `make model` | the Murphi models of the protocol (not part of CI) |
| `make synth` | full-size synthesis and timing of `cf_slice` |
| `make pnr` | synthesis and layout of the slice at 64 sets to GDS, and its sign-off figures (not part of CI) |
| `make eqcheck` | equivalence of the full-size synthesized netlist with the RTL, and of the routed 64-set netlist with its synthesized netlist and through it with the RTL (not part of CI) |
| `make gate` | top-level tests on the routed 64-set netlist and a reset from unknown state of its synthesized and routed netlists (not part of CI) |

Every test runs in the simulator. Verilator inlines each task into every test's process,
so a build of the top-level testbench grows with its tests: one that held all of them made
350 MB of C++, took 36 minutes on eight cores, and failed in CI. Verilator therefore builds
`dv/top/tb_cf_top_cover.f`, which holds the 49 runs registered for coverage, and these also
run from a random two-state start (`doc/testbench.rst`, Builds). From the coverage of a
Verilator run of every 16-set test, fifteen of them take every line, branch and bin that
the whole list takes. The 64-set and full-size lists run in the simulator alone.
`dv/tests/simulator_only.list` gives the reasons, and `make test` lists each skipped run.
Runs take a lower priority than builds, and a build has an hour.

A clean-clone `.ci/run` of the present RTL and testbench (commit f7334e7) passed in 74
minutes here on eight cores, most of that time beside a layout and other simulations at a
load of 40 to 60: lint clean, 471 test runs passed, none failed, 3 known failures (the
tests listed with reasons) and 291 Verilator runs skipped as listed, 98.0% line
and 99.2% branch coverage with 160 of 160 bins, elab clean, 76 mutant rows killed, 6 proved
equivalent and 2 waived, and every formal property proved in 675 s. Its cover build in
Verilator took 615 s (1,120 s of CPU). Later commits change only the README and the layout's
floorplan and constraints, which CI does not read.

The mutant table holds 84 rows across the units: 34 from the earlier draws (rows 1 to 44,
the last 8 over the write-back buffer with its write trackers, the T3 leave sequencer and
maintenance), 4 drawn over `cf_prefetch` (rows 45 to 48, against its unit testbench), 8 drawn over the
prefetcher's lines of the ingress queue, the T3 decision, the MSHRs and the registers (rows
49 to 56, `dv/mutants/draw.py --since` the release RTL with write trackers), 9 over the
lines that the bypass added or changed (rows 57 to 65), 11 over the lines that the atomics
added or changed since version 1.2 (rows 66 to 76: 4 in the ingress, 5 in the MSHRs and 2 in
the tag pipeline, whose new lines include its timing changes; `cf_csr` offered no line that
the script takes), 7 over the first form of the invalidate window and the counted
power-down settle (rows 77, 78, 83, 84 and 86 to 88), and 11 over the set window from a base,
the one-cycle drain of the settle, the kept copies and the third-cycle check of the first
pass (rows 90 to 100).

Rows 89 to 94 were drawn with `--since 623b829`, 2 over `cf_maint` (the pass check and the
settle count), 1 over the window distance of the ingress queue, 1 over the kept line copy of
the MSHRs, 1 over the write-pass ring of `cf_tagpipe_flow` and 1 over the size sum of the
compressor engine. The script draws from every line changed since that revision, so it did
not reach all of the new ones. Rows 95 to 98 were therefore written by hand in the script's
fault forms: the step of the checked sets, the move from the count to the drain state (a
line without an operator, so it skips the drain cycle), and the loads of the MSHR set copy
and the T1 line copy. Row 89 left again when the pass check moved to the third cycle of
the window, and rows 99 and 100 were written by hand over the new line, one in the script's
form and one that checks the first pass a cycle early. Rows 86 to 88 were written by hand as
before, because their lines hold no operator.

With the merged RTL, all rows over the changed files (2, 6, 8, 12, 15, 16, 21, 32, 43, 44, 49,
50, 52, 53, 62, 66, 73, 74, 77, 78, 83 and 90 to 100) were run through `dv/mutants/run.sh`,
and every one is killed. Rows 90 and 96 first survived every power-down test, because no check
timed the request after the count. `cf_sva_walk` now checks that `pd_req_o` rises exactly
four cycles after the last counted entry left the data command queue, which kills row 96 in
`test_walk_power_down_saturating_hits`. Row 90 counts up instead of down, which wraps to the
same step count when the queue is full at the walk's end, and the existing tests end their
walks with at most one entry queued. `test_power_stream_settle_queued` ends walks with part
of a queue left to count, and kills it. Rows over unchanged files were last run before the
merge. The merge moved 18 rows to new line numbers, each to the nearest line holding its old
text, except row 16, whose reset line the diff places two lines above the nearest one.
Before the change to the window `make mutants` killed 58 of rows 1 to 76, proved rows 42,
47, 55, 59, 63 and 76 equivalent, and waived 2 with their reasons in
`dv/mutants/waivers.tsv`.

Rows 5, 9, 10, 20, 22, 23, 26, 28, 29, 31, 79, 80, 81, 82, 85 and 89 left the table when the
lines they named were removed from the RTL. Rows 26 and 28 left with the write trackers, row 5
with the per-slot retire of the return buffer, and rows 9 and 10 with the order list's double
link and the MSHR's plain-write count of the atomics. Row 79 left with the three-cycle tail
counter of the settle, row 80 with the shift of the three held sets, rows 81 and 82 with the
combinational set compare of the ingress queue, and row 85 with the shifted write sets of
`cf_tagpipe_flow`. A row that survives its test but cannot
reach any output is listed in `dv/mutants/equivalent.tsv` with an equivalence proof, which
runs in place of the test and must pass. Row 42, which changes only the reset value of a
register that T3 masks, is cleared this way by k-induction at depth 4 in about 3 s, and row
59, the reset value of the bypass unit's low-priority bit, in the same way in about 2 s.
The same proofs applied to rows that change behaviour (41, 58 and 60) fail. Row 47 narrows
the cast of a one-bit pulse inside a wider sum, and an eqy job proves the mutated
`cf_prefetch` equal to the original. Rows 55 and 63 (a useless-prefetch pulse that the line
sum overrides, and a clamp of `MIN_SIZE` whose two branches store the same 4) are proved by
one eqy job over `cf_csr` in 15 s and 41 s. The same job fails on row 54. The row 59 proof
takes `cf_tagpipe_bypass` alone and rests on two facts of `cf_tagpipe` that it does not
prove: T3 loads exactly when a pass moves out of T2, and the low-priority bit is read only
while T3 holds a pass. Row 76 ties the row copy output of the tag pipeline's array wrapper
high in the instances built without a copy, whose output drives nothing. An eqy job over one
such array proves it equal in about 11 s, and the same job fails once that output is read.
That the three instances leave it unread was checked by reading the RTL, not proved.

The tools, their versions and the step that each one runs are listed in
[tools/README.rst](tools/README.rst).

## Layout

The layout, gate-level and routed-equivalence figures under Measured results were measured
on the present RTL by one `make pnr` (synthesis and layout in 21 minutes, the layout on four
cores beside other jobs at a load of 55 to 65), and then by `make eqcheck-layout` and `make
gate`, with the floorplan and constraints described below. Its tree reached the flops from
188.9 ps to 366.1 ps at BC.

The first layout of this RTL, on a core at 50% utilization with 2 um macro halos, did not
close its route. The detailed route stopped with 105 violations, 56 of them shorts on M6
over the register-file macros at the bottom edge, where the four 256-bit buses enter. Repair
routes on that design (`syn/route_repair.tcl`, and others with wires allowed off the tracks)
brought the count down to 28 and no further. The layout now takes a core at 40% utilization
and 4 um macro halos (`syn/config.mk`), and with those its global route took 3 minutes and
its detailed route 4, against 20 and 47 before, and left no violation. The repair scripts are
not part of `make pnr` or of CI.

The layout takes `cf_slice_layout` (`syn/cf_slice_layout.sv`), which is the slice at 64 sets
with every other size the product's and the two slice-select bits of the four-slice
testbench, so that the routed netlist also runs in `tb_cf_top`. Each region SRAM is 20
`fakeram7_256x32` macros, and the tags, back pointers and the line buffers of the ingress,
MSHRs and write-back buffer are 1R1W `fakeregfile` macros, 148 macros in all. The LRU bits
(960) and the MSHR targets (3,328) are under the 4,096-bit limit at this size and stay flops.

`make pnr` synthesizes this top and runs the stock OpenROAD flow from floorplan to GDS with
`syn/config.mk` and `syn/cf_slice_layout.sdc`. `syn/layout_report.py` then prints the figures
and fails on a negative setup or hold slack at WC or BC, a negative recovery or removal
slack, negative hold at a port, a clock tree at BC outside the figures that the constraints
assume, a router DRC or antenna violation left, or a report or section that it cannot
read. It is not part of CI. It has taken 18 to 32 minutes on four to six cores beside other
jobs, and needs about 7 GB of free memory (6.7 GB peak). When other jobs take the rest of
the memory, the kernel can end a step of the flow, so the layout should start with 8 GB or
more free. The constraints are the following:

- One 3,125 ps clock, with 60 ps of setup and 20 ps of hold uncertainty.
- Every input has a maximum delay of 30% of the period and a minimum of 40 ps, and every
  output a maximum of 30% and a minimum of -40 ps. Setup is timed against virtual port
  clocks with 400 ps (inputs) and 250 ps (outputs) of latency, which stand for the clock
  trees of the neighbouring blocks.
- Hold at the ports is timed against our own clock tree at BC: the inputs against a
  sending clock as early as our earliest flop (150 ps) and the outputs against a receiving
  clock as late as our latest flop (410 ps). The figures come from the clock tree reports
  of six layouts, the last two on the larger core (the earliest flop at 163.3 ps, the
  latest at 396.6 ps, at BC), widened by at least 10 ps because the tree moves between
  runs, and the report fails when the tree leaves them.
- Hold is repaired with a margin of 40 ps (`HOLD_SLACK_MARGIN`), and the output paths are
  repaired once more after global routing with 60 ps more (`syn/port_hold.tcl`), because
  the flow does no hold repair after detailed routing. Every hold repair, that one
  included, sees the inputs 60 ps later than the constraints (`syn/input_hold.tcl`),
  because input paths gain that much hold slack once routed, and their padding delays the
  long paths behind the same ports. The final report times them as constrained.
- The reset port, the power acknowledge and the slice number are false paths. Recovery and
  removal of the synchronized reset are timed from the clock tree on (`syn/cts_reset.tcl`).

Synthesis keeps the borders of the units (`cf_ingress`, `cf_tagpipe` with `cf_bptr`,
`cf_data`, `cf_comp`, `cf_decomp`, `cf_mshr`, `cf_wbuf`, `cf_axim`, `cf_maint`, `cf_csr`,
listed in `SYNTH_UNITS` of the Makefile) and writes the flat netlist that is timed and laid
out beside the netlist with those units, which is the one proved. `make eqcheck` proves each
unit's netlist against its RTL with the other units as black boxes on both sides, the top
as the wiring of the units, and the flat netlist against the netlist with units. A routed
netlist is proved against its flat synthesized netlist register by register, and through
it against the RTL. Every job has a wall-clock and a memory budget, and a job that ends
without a verdict fails the target (5,400 s and 6 GB for each job, two jobs of two threads
side by side). The method and its limits are in [tools/README.rst](tools/README.rst).

The jobs of `make eqcheck-full` and of `make eqcheck-layout` took the following wall times
and peak memory on the present RTL, on a machine shared with simulations. Every job ended
`EQUIVALENT`.

| Job | Full size, synthesized netlist | 64 sets, synthesized and routed netlists |
| --- | --- | --- |
| top as the wiring of the units | 13.2 s, 0.5 GB | 6.2 s, 0.4 GB |
| `cf_ingress` | 438.6 s, 1.1 GB | 172.9 s, 1.0 GB |
| `cf_tagpipe` | 734.6 s, 1.3 GB | 282.0 s, 1.4 GB |
| `cf_data` | 1,416.2 s, 2.5 GB | 699.1 s, 2.1 GB |
| `cf_comp` | 246.5 s, 0.9 GB | 98.5 s, 0.8 GB |
| `cf_decomp` | 29.4 s, 0.6 GB | 25.3 s, 0.6 GB |
| `cf_mshr` | 165.7 s, 0.8 GB | 97.2 s, 0.7 GB |
| `cf_wbuf` | 49.0 s, 0.9 GB | 41.8 s, 0.7 GB |
| `cf_axim` | 9.7 s, 0.5 GB | 11.2 s, 0.5 GB |
| `cf_maint` | 9.3 s, 0.5 GB | 10.9 s, 0.4 GB |
| `cf_csr` | 33.5 s, 0.5 GB | 35.6 s, 0.5 GB |
| flat netlist against the netlist with units | 19.3 s, 1.3 GB | 27.5 s, 1.3 GB |
| routed netlist against the flat synthesized netlist |  | 41.2 s, 1.7 GB |

`make gate` runs top-level tests in the simulator on the routed netlist, with the PDK's cell
models and our own macro models (`dv/gate/cf_gate_macros.sv`). The build defines
`CF_NETLIST`, which gives the testbench 64 sets and puts `dv/gate/cf_slice_netlist.sv` in the
place of `cf_slice`. A netlist has none of the internal signals that the testbench watches,
so the SRAM activity checks are skipped and the monitor's data-command checks see no
traffic in this build. The port checks against the reference model run as usual.
In the first `make gate` on this netlist `test_atomic_types_raw` failed, because the
monitor's atomic checks of completions and return-slot writes read the slice wiring, which a
netlist lacks. Those checks are now left out of the gate-level build, and the test then
passed on the same netlist. `make gate` also starts the synthesized and the routed netlist from unknown values and
checks that every control output (valid, ready, `pd_req_o`, `irq_o`, `pready` and
`pslverr`) is known from the second cycle of reset onward.

## Measured results

Each figure below comes from the make target and test named in its row. The synthesis,
layout, equivalence, gate-level, coverage, mutant and formal rows were measured on the
present RTL, the last three by the clean-clone `.ci/run` of commit f7334e7. The figures of
the other test rows come from the clean-clone `.ci/run` of the RTL before the set window and
the counted settle (commit a9112d0). On the present RTL every test of `dv/tests/tests.list`
passed in that `.ci/run` but the three known failures listed with their reasons, which
checks each row's target again, but their figures were not read out. Where the simulator and
Verilator differ, the simulator's figure is given first. The targets are those of the specification. Each release
target is measured with the prefetcher off and again, by the test of the same name ending in
`_pf`, with it enabled at degree 2.

| Target | Required | Measured | Make target | Test |
| --- | --- | --- | --- | --- |
| Idle read hit, raw or zero line, AR handshake to first R beat | 8 cycles or less | 7, and 7 with the prefetcher | `make test` | `test_dr9_idle_hit_latency`, `test_dr9_idle_hit_latency_pf` |
| Idle read hit, compressed line, lower half first | 11 cycles or less | 10, and 10 with the prefetcher | `make test` | `test_dr9_idle_hit_latency`, `test_dr9_idle_hit_latency_pf` |
| Idle read hit, compressed line, upper half first | 11 cycles or less | 11, and 11 with the prefetcher | `make test` | `test_dr9_idle_hit_latency`, `test_dr9_idle_hit_latency_pf` |
| Upstream R beats on random two-beat hits from 16 IDs, over 4,000 cycles | 90% | 93%, and 92% with the prefetcher | `make test` | `test_dr12_line_read_utilization`, `test_dr12_line_read_utilization_pf` |
| Downstream R beats on streaming misses, 60-cycle memory with backpressure | 85% | 87%, and 87% with the prefetcher | `make test` | `test_dr11_streaming_miss_utilization`, `test_dr11_streaming_miss_utilization_pf` |
| Downstream R beats on streaming misses whose every fill evicts dirty data, compressed lines of one sub-block | 85% | 87%, and 88% with the prefetcher | `make test` | `test_dr11_streaming_dirty_utilization`, `test_dr11_streaming_dirty_utilization_pf` |
| The same with raw lines | 85% | 88%, and 88% with the prefetcher | `make test` | `test_dr11_streaming_dirty_utilization`, `test_dr11_streaming_dirty_utilization_pf` |
| Effective capacity at steady state, 16 sets, sizes of one and two sub-blocks | 2.2x | 2.87x (45.9 valid lines per set; Verilator 2.86x), and 2.84x with the prefetcher | `make test` | `test_capacity_dense_super_blocks`, `test_capacity_dense_super_blocks_pf` |
| SRAM activity: tag and back-pointer arrays read once per pass, region reads and writes as the line sizes of the reference model and the data commands name them, prefetch installs, and one tag-row write for the first demand hit on a prefetched line; an atomic's pass counted as a partial-write hit and its install as any install | exact | no difference | `make test` | the end-of-test check of every `tb_cf_top` test of `dv/tests/tests.list` (`doc/testbench.rst`), among them the random profiles with the prefetcher on and the atomic tests |
| Compressor rate, two engines at 4 words per cycle | one line per two cycles | one line per two cycles | `make test` | `comp_roundtrip` |
| Decompressor rate | 8 words per cycle | 8 words per cycle in each of two stages, so one line per cycle | `make test` | `comp_roundtrip` |
| Round trip through the compressor and decompressor | 100,000 generated lines | 100,000 lines, no mismatch, seeds 1 and 2 | `make test` | `comp_roundtrip`, `comp_roundtrip_s2` |
| Prefetcher: cold sequential stream of one-line reads from one ID, one at a time, 60-cycle memory, degree 2, demand reads finding their line valid or in a prefetch MSHR entry | 70% | 75% (192 of 256) on slice 0 and on slice 3, 75% in dueling mode | `make test` | `test_pf_sequential_stream`, `test_pf_sequential_stream_slice3`, `test_pf_sequential_stream_dueling` |
| Prefetcher: the same stream, mean AR-to-first-R latency against the prefetcher off | 40% lower | 62.6% lower (29.1 against 77.7 cycles) on slice 0, 62.5% on slice 3, 62.6% in dueling mode | `make test` | `test_pf_sequential_stream`, `test_pf_sequential_stream_slice3`, `test_pf_sequential_stream_dueling` |
| Prefetcher: random one-line reads from 16 IDs with 4 in flight each, one line per super-block, footprint 16 times the capacity, degree 2, prefetch reads downstream after cycle 2,000 against demand misses | under 10% | 0.6% (24 against 4,062) | `make test` | `test_pf_random_sparse_traffic` |
| Prefetcher throttle: one window of 64 issued prefetches with fewer useful ones than `LOW` sets the degree from 2 to 0 | one window | one window | `make test` | `test_pf_throttle_window_drop` |
| Prefetcher throttle under sparse traffic: four IDs with one read in flight each, so that prefetches find their credits, degree 2; prefetch reads downstream after the first window of 64 issued prefetches against demand misses, and `PF_STATUS.DEGREE` from then on | under 10%, and 0 | 6.8% and 6.9% (seeds 1 and 2), the degree read 0 at every poll; the first window ended at cycle 463 | `make test` | `test_pf_sparse_throttle_s1`, `test_pf_sparse_throttle_s2` |
| Bypass, mixed traffic at 64 sets per slice with 4 leader sets per policy: 16 IDs, 16 reused one-sub-block lines per set and 2 raw lines per set per round, rounds 2 to 10 on slice 0, downstream reads against mode off | 35% fewer in dueling mode, 40% fewer in aware mode | 38% fewer in dueling mode (1,580 against 2,565), 44% fewer in aware mode (1,416) | `make test` | `test_bypass_target_mixed_64sets` |
| Bypass, the same traffic, region row writes against mode off | 50% fewer in dueling mode | 82% fewer in dueling mode (1,040 against 6,021), 93% fewer in aware mode | `make test` | `test_bypass_target_mixed_64sets` |
| Bypass, phase change at 64 sets: mixed traffic until the selector saturates, then raw lines of half the cache read in rounds; follower policy back to normal, and follower hits from round 8 on | within 4 rounds, 95% | normal from round 2, 100% (leader sets: normal 100%, aware 21.9%) | `make test` | `test_bypass_target_phase_64sets` |
| Atomics: idle atomic on a cached line, W beat offered in the cycle after the AW handshake, AW handshake to B and to the R beat of AtomicLoad, AtomicSwap and AtomicCompare, raw and zero lines | 20 cycles or less | B at 17, R at 19, for raw and zero lines | `make test` | `test_atomic_target_idle_latency` |
| Atomics: the same on a compressed line | 24 cycles or less | B at 21, R at 23 | `make test` | `test_atomic_target_idle_latency` |
| Atomics: random atomics from 16 IDs, one in flight per ID, every type, operation, size and endianness, cached lines spread over all sets, over 4,000 cycles | one per 4 cycles | one per 2.9 cycles (1,360 completed) | `make test` | `test_atomic_target_random_throughput` |
| Atomics: contended counter, 16 IDs each with one 8-byte AtomicLoad ADD of 1 in flight to one location, 128 atomics | one per 16 cycles, every ID completes, old values 0 to N-1 once each | one per 12.7 cycles (1,621 cycles), every ID completed, old values 0 to 127 once each | `make test` | `test_atomic_target_contended_counter` |
| Atomics on cached lines: downstream reads and atomics, and the victim write-backs of a result that grows its line in a full set against a size-changing partial write in the same set | none, the same | none; one eviction and one write-back for each | `make test` | `test_atomic_target_idle_latency`, `test_atomic_target_contended_counter`, `test_at3_atomic_growth_full_set`, the monitor's check in every atomic test |
| Release targets and the sequential-stream target with dueling mode | as with mode off | idle hits 7, 10 and 11 cycles; 92% upstream; 87% downstream on streaming misses; 2.83x capacity; stream as above; 88% on the streaming misses whose fills evict dirty lines, whose premise now counts the bypassed fills apart (see Known issues) | `make test` | the tests ending in `_dueling` |
| Line and branch coverage of the RTL of `cf_slice` | 90% and 90% | 98.0% line, 99.2% branch, 160 of 160 covergroup bins, among them each prefetch degree, the window drop and the queue merge, and each bypass mode, follower policy, victim reason, both ends of the selector and the 32nd install | `make coverage` | the Verilator runs of `make test` (the coverage build and the unit tests) |
| Mutants caught | 30 rows, at most 2 waived | 76 of 84 rows caught, 6 proved equivalent, 2 waived, none undecided | `make mutants` | `dv/mutants/table.tsv` |
| Formal proofs of ownership and tracker uniqueness, depth stated | decided | every property of 26 jobs proved: the 9 ownership properties by one-step induction (2 cycles from a free state, `line_size_a` split in three jobs by pass kind, and `bypass_silent_a`, that a bypassed install writes no tag, back-pointer or LRU row), MSHR uniqueness with the prefetch flag and its late event by induction (abc pdr, 489 s with the atomic walker), each atomic target's one completion and, for the kinds with R, one return-slot write bounded at 17 cycles over 2 entries of 2 targets (abc bmc3, 54 s), R and B order by induction, the 24 counters by k-induction, and the write-back buffer's 8 properties over 4 entries and 2 write trackers bounded at 12 cycles, 2 of them also by induction (abc pdr); the ownership proofs take prefetch passes and installs that the bypass unit, with a free mode, minimum size and clean-fill bit, marks bypassed or low priority; the longest job, `mshr`, took 489 s, all 26 jobs 675 s beside other jobs (`.ci/run`) | `make formal` | `dv/formal/jobs.tsv` |
| Worst setup slack, full size, slow corner, 3,125 ps | 0 ps or more | +174.6 ps (no failing endpoint), into the MSHR walker's round-robin; worst in `cf_wbuf` +238.9 ps, in `cf_maint` +251.6 ps, in `cf_data` +296.7 ps (a region macro's address), in `cf_tagpipe` +300.0 ps, in `cf_ingress` +333.4 ps, in `cf_csr` +517.4 ps, in `cf_comp` +796.9 ps; from the input ports at least +494.2 ps (`inputs.rpt`) | `make synth` | |
| Cells and area of `cf_slice`, full size | | 383,190 cells (54,864 registers), 1,012,166 um2 | `make synth` | |
| Layout at 64 sets, setup WNS and TNS at WC | 0 ps or more | +97.0 ps, 0 ps | `make pnr` | |
| Layout at 64 sets, hold WNS and TNS at BC | 0 ps or more | +21.5 ps, 0 ps; at the ports +34.8 ps on the inputs (`s_axi_wdata_i[9]`) and +21.5 ps on the outputs (`m_axi_awaddr_o[15]`) (earliest port clock 150 ps, 38.9 ps before the tree, latest 410 ps, 43.9 ps after it) | `make pnr` | |
| Layout at 64 sets, setup at BC, hold at WC, recovery and removal of the reset | 0 ps or more | +597.7 ps, +8.0 ps, +90.6 ps | `make pnr` | |
| Layout at 64 sets, router DRC and antenna violations | 0 | 0 and 0 | `make pnr` | |
| Layout at 64 sets, core area, utilization, macros, cells | | 224,636 um2, 45.0%, 148, 1,254,902 instances (505,547 without tap and fill cells) | `make pnr` | |
| Equivalence of the full-size synthesized netlist with the RTL, unit by unit | proved | every unit, the top wiring and the flat netlist proved, longest `cf_data` 1,133 s beside the layout (table under Layout) | `make eqcheck-full` | |
| Equivalence of the routed 64-set netlist with its synthesized netlist, register by register | proved | proved in 41 s | `make eqcheck-layout` | |
| Equivalence of the routed 64-set netlist with the RTL through the units | proved | every unit, the top wiring and the flat netlist of its synthesized netlist proved, longest `cf_data` 699 s | `make eqcheck-layout` | |
| Top-level tests on the routed 64-set netlist | pass | pass | `make gate` | `test_read_hit_raw`, `test_read_miss_fill`, `test_full_write_hit`, `test_partial_write_miss`, `test_size_grow`, `test_random`, `test_atomic_types_raw` (seed 1) |
| Synthesized and routed 64-set netlists from unknown values, control outputs known from reset on | known | known | `make gate` | `tb_cf_gate_reset` |

One-beat hit reads of compressed lines reach 45% of the R beats
(`test_dr12_line_read_utilization`), because such a read holds the return port for two
cycles. This is reported, not held to the target. Seeds 1 to 4 of the two-beat stream gave
91% to 92% before the current RTL, so the margin is small.

## Known issues

- Synthesis keeps no margin of its own and spends what its estimate spares on area, so the
  reported worst path moved by up to about 100 ps either way with any change of the RTL, on
  paths that the change had not touched (`tools/README.rst`). It now builds under a late
  derate of 8% and reports with the constraints as written, and `make synth` gives +174.6 ps
  on the present RTL. The misses seen during this change were fixed in the RTL before that: the window's distance compares now sit behind a register per queue entry
  (-343.7 ps into the ingress pick), the MSHR line registers and the T1 pass register give
  their compares copies of their own (-106.7 ps and -4.1 ps), and the write passes in flight
  are a ring that the T3 leave does not shift (-69.4 ps into the write-back buffer). The
  compressor engine's size sum reads its own copy of the nibble counts (-33.6 ps).
- The layout at 64 sets meets every check (`make pnr`), on a larger core than before
  (40% utilization, 4 um macro halos), because at 50% the route did not close (see Layout).
  Its smallest slack is hold at WC, +8.0 ps, and setup at WC fell to +97.0 ps from +278.0 ps
  on the RTL before the set window. The layouts on the larger core placed their trees from
  163.3 ps to 396.6 ps at BC, and the present settings were laid out once, so a later run can
  leave the 150 ps and 410 ps port clocks and fail the report until they are set again.
  The unit jobs of `make eqcheck` run with
  the control rule off, and the references are written by the synthesis tool from the
  linked RTL.
- Walks under traffic:
  - `test_walk_stream_invalidate_partial_writes` and `test_walk_stream_invalidate_atomics`
    are known failures. Under a steady stream of partial writes or atomics to cached lines
    of every set, an invalidate walk at 16 sets takes about 8 (partial writes) and 6 (atomics)
    cycles a pass, against about 3 under the other streams, because a
    pass waits for the entries that its set opened before it entered the window. The walk
    ends while the stream runs, but later than twice its idle bound, which these tests take
    from the statement below.
  - A held write keeps the requests behind it on its line and the responses behind it on its
    ID waiting, and 16 held writes fill the request queue, which then takes no request until
    the window moves on (design review WS6).
  - The `test_walk_sets_*` tests aim writes at every lead from more than the window's span
    plus five passes ahead of a line's pass to more than four after, at the first cycles of
    the hold (WH1), at the start and wrap of the walk, and behind a power sequence (WH3).
  - At 16 sets, where the window covers half the sets, a write whose set is outside the
    window can still wait through several windows. An offer that its set's entry into the
    window drops loses its turn in the round-robin pick, and a set is free for only eight
    passes, about as many ingress grants as there are other eligible entries in a full
    request queue. In `test_walk_sets_joins` at seed 2 a partial write waited 182 cycles
    from its W beat to its grant. The interface gives no bound for this wait, and the test
    bounds it by the pick instead (`doc/testbench.rst`). At 64 sets and at full size a set
    is free for 48 and 2,032 passes, which the pick covers. The bound by the pick does not
    catch a set held outside the window under the joins traffic at 16 sets, which a
    planted hold showed. The same hold fails the idle, read and 64-set forms.
  - The checks of the set window and the counted settle in `cf_sva_walk` have no formal
    proof and run in the top-level tests only. The request's time after the count is
    checked exactly, but only a walk that ends with a scrub write of the region going down
    as the last counted command would show a request one cycle early through the RAM
    enables, and no test aims at that case.
  - The walk race and window tests and the saturating-traffic probes read handshakes inside
    the slice to aim their requests, so they cannot run on a netlist.
  - Under full traffic of other kinds a walk took up to about twice its idle time. The
    interface gives no bound then. The stream tests (`doc/testbench.rst`, Operations under steady streams) hold
    each walk and power change to twice its idle bound, and the other tests check
    completion only.
- At seeds other than those listed, `test_rand_everything` can pick for its single-bit ECC
  episode a line that a range walk under traffic has just invalidated, and can arm its
  downstream write error after the write-back that it aims at. Its closing checks then fail
  with no fault of the design, whose behaviour the reference model matches in every such
  run seen.
- The protocol models cut sizes to stay under five minutes, and some runs free a write-back
  entry only at its B (`doc/protocol_models.rst` lists what each run leaves out). On a
  machine with a load near 50, `pipe_fill` and `pipe_victims` ran past the five-minute
  limit of `make model`, and passed in 164 s and 107 s at a load near 20. The models let any
  candidate install be bypassed, so they do not check that a bypass needs a victim, and the
  policy itself (leader sets, selector, install count, low priority) is not modelled. The
  write error on B is in `msg_bypass` alone, and most runs keep the bypass off to stay
  within the limit. They found one fault of the architecture note's interlock paragraph (a
  partial-write hit that clears a prefetched bit writes a row, so it must not release the
  pass behind it), which the RTL already handled and the note now states.
- Most top-level tests run in the simulator alone, from unknown values. Only the 49 runs of
  the coverage build also run in Verilator and from a random two-state start, so a fault
  that shows only under Verilator's scheduling or from a two-state start in another test
  is not seen (see Running the checks).
- The clean-clone `.ci/run` took 74 minutes on a loaded machine, over the half hour that CI
  aims at. It has not been timed here with nothing else running.
- The formal harnesses of the MSHRs and of the atomic completions now show a newly
  dispatched pass in the first busy stage (T1) and let it look its line up only a cycle
  later, as the tag pipeline does. Before, a pass could reach T3 unseen by the walker's
  registered busy compares, and both jobs gave counterexamples on the present RTL that the
  pipeline cannot produce.
- The write-back buffer proofs cover 4 entries and 2 trackers, and six of their eight
  properties are bounded at 12 cycles. The deliberate bug of the WT1 case is caught only at
  step 11.
- Prefetcher decisions that the plan left open, as the RTL now has them (rules settled in
  the implementation in `doc/architecture.rst`, and `doc/interface.rst`): a failed prefetch fill
  counts in `CNT_FILL` and `CNT_DOWN_READ_ERROR` like any downstream read. Its error log is
  held until its walk is chosen, because a demand can still join it, and such a late log
  that meets a beat error of another entry in the same cycle is dropped (both raise the
  same interrupt, and the log keeps one error). A full write that cannot be placed and
  drops its own prefetched line counts as useful, not useless. A prefetch already in the
  ingress offer register can still go in the cycle after a demand of its line arrives, and
  the demand then joins it as a late prefetch.
- Prefetcher verification gaps: `CNT_PF_DROPPED`, `CNT_PF_USELESS` and `CNT_PF_FAILED` are
  compared with bounds, not exactly (`doc/testbench.rst`). The sequential-stream test counts
  a read as found only if the prefetch's downstream read came first, which errs low. In the
  sparse test where the throttle acts, the one prefetch in 16 that degree 0 keeps makes
  about 6.3 points of the 7%, so its margin under 10% is about 3 points, and the end of the
  first window is found by polling `CNT_PF_ISSUED`, a few cycles late. The protocol models
  check the prefetch pass and the joined-flag rule but not the prefetch unit's queue, degree
  or throttle. The directed tests' eviction cases rely on the release victim policy.
- Compressibility-aware bypass:
  - `test_bypass_target_mixed` at the testbench's 16 sets is a known failure: 4 of the 16
    sets are normal leaders, so dueling cuts the downstream reads by 28% against 35%, and
    aware mode by 43% against 40% (39% in an earlier Verilator run). The targets are stated at
    64 sets with 4 leaders per policy, where `test_bypass_target_mixed_64sets` meets them.
  - `test_dr11_streaming_dirty_utilization_dueling` now judges its premise by what dueling
    does: every fill that is installed must evict a line, the bypassed fills are counted
    apart through `CNT_BYPASS`, and up to `CNT_LOW_PRIORITY` of the evicted lines may be
    clean stream lines placed at low priority. The 85% target is unchanged on the same
    traffic (88%, with 108 of 256 raw fills bypassed and 146 write-backs for 148 evictions).
    It failed in version 1.2, because its premise expected every fill to evict the dirty line.
  - The every-32nd install of the aware policy can evict a reused line and start a chain of
    misses, so the aware target has little margin at 16 sets.
  - The monitor checks the victim reasons only when the power handshake has been quiet, the
    quota reason from 4 cycles after a quota write, and treats a read handed over in the
    access cycle of a `BYPASS_CTRL` write as either counted or not. The unit's install count
    is not compared. The directed tests watch slice 0, and the power test only requires that
    some candidates were bypassed.
  - The row 59 equivalence proof takes `cf_tagpipe_bypass` alone and rests on two facts of
    `cf_tagpipe` that it does not prove (see Running the checks). The simulation copy of the
    ownership property that a bypassed install writes no row fires only in tests that turn
    the bypass on.
- `test_stall_victim_reads` reached a full command queue in one refused cycle before the
  timing changes of the write-back bound and leave, and in none after them, so it failed
  its own check. It now writes four raw lines a round instead of three and reaches ten such
  cycles. Its checks are unchanged.
- AXI5 atomics:
  - The idle latency target is met with one cycle to spare (R at 19 of 20 cycles, 23 of 24
    for compressed lines, `test_atomic_target_idle_latency`).
  - AW is accepted only with a return slot free and AR only with two, whatever AWATOP, so
    that neither ready looks at AWATOP. While atomics hold every return slot, AW waits for R
    beats to be taken, plain writes included (`doc/interface.rst`). An AR no longer takes the
    queue bypass when an AW to its line, legal or not, arrives in the same cycle, which
    costs such a read one cycle.
  - The atomic completion proof (`atomic` in `dv/formal/jobs.tsv`) covers 2 entries of 2
    targets, 2 write and 2 return slots and 2 lines, is bounded at 17 cycles (abc pdr left it
    undecided after 7 minutes), and drives zero line data, so it checks counts and slots but
    not the arithmetic, which `tb_cf_mshr_atomic` checks against its own reference. The MSHR
    uniqueness proof over the atomic walker took 292 s on the present RTL in `.ci/run`
    (144 s before the atomics, 519 s at a load near 30), so the default time-out of `make formal` is now 1,200 s.
  - The message model's atomic runs (`msg_atomic`, `msg_atomic_full`) have no poisoned
    lines, ECC errors, maintenance, prefetch, bypass or fast path, and do not tell the atomic
    kinds apart (`doc/protocol_models.rst`).
  - The reference model learns AWATOP from the testbench's manager, so a test that drives AW
    without it is modelled as a plain write. R order per ID across slices is not checked,
    since the interface orders R within one slice. The directed atomic tests watch slice 0,
    the quota test checks only that occupancy stays within the quota, the double-error test
    does not check `CNT_ECC_UNCORR`, and the AT3 write-backs are compared with those of a
    plain size-changing partial write in a set built the same way, not predicted on their
    own.
  - No directed test puts a full write ahead of an atomic in one entry on a poisoned line or
    a failed fill (design review AT15), so those two outcomes are checked only where the
    random profiles happen to build them.
  - The `cf_mshr_atomic` testbench takes the latency of two cycles from the architecture
    note, and its stimulus and reference share one byte-order mapping, which 23 hand-worked
    cases guard. The `cf_ingress` unit testbench stands in for `cf_mshr` with a result that
    is not the real arithmetic.
  - The slice monitor assumes that write-slot reads answer in request order, catches a
    return-slot write for an AtomicStore only in its completion cycle, and leaves an atomic
    that never gets its B to the drain wait and the watchdog.
  - The walker's timing rests on the atomic fields and the return port's ready coming from
    registers of `cf_ingress`. A fill whose line was in the pipeline one cycle before its
    last beat now closes normally instead of taking the fast path.
  - The write-back bound is looser after its timing fix: a dirty victim line that is the
    candidate of several regions counts once per region, so an install can wait in T3 for up
    to three buffer entries that it does not take. Four top-level tests gave the same cycle
    counts as before, and the case is not measured further.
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
- A write-back that gets an error response leaves a cleaned line cached clean, so its data
  is lost when the line is later evicted (`doc/interface.rst`, downstream master).
- The compressor's eight entries sustain one line per two cycles only while each install
  reaches the head of the data command queue within a few cycles of its header.
- The message model of `doc/protocol_models.rst` checks the ECC invalidation against the
  pipeline stages only, which is looser than the RTL, and the pipeline model has no full
  writes, so the wait of an invalidation behind a full write of its line is checked by
  `test_model_ecc_pass_then_install` alone. Neither model checks that the wait is bounded.
- Test weaknesses:
  - An MSHR entry whose read-only fill failed is freed with no sign on the slice wiring, so
    the monitor closes it only when its line allocates again, and a merge into it in
    between is not caught. Read hits are not checked against the tags at T3.
  - The monitor accepts the issue report of a write-back buffer entry up to two cycles
    after the leave that drops it. It does not fail a forward from an entry that still
    waits for its victim data, and no directed test builds a chain of three drops of one
    line.
  - Two reach counts of the offer tests depend on timing. Of the deliberate test bugs of
    their checks (`dv/tests/test_bugs.tsv`, run by `dv/tests/run_test_bugs.sh` in the
    simulator only), a withheld entry that is never offered again is caught only by the
    hang check.
  - The job `ownership_size_rest` assumes `no_move_a`, which `ownership_move` proves, so
    the two hold only together.
  - The SRAM activity check takes 1% to 3% of line sizes from the data command instead of
    the reference model, takes scrub reads from the command's region mask, and allows the
    enables of the last eight cycles to be missing at the end of a test.
  - The `cf_bptr` testbench checks a rewrite in place only as a pass that commits without
    a row change. The kept slots are checked at the top level (`test_rewrite_in_place`).
  - `test_maint_range_largest` holds the completion bound on an idle slice only. Under
    traffic, where the interface note gives no bound, it checks completion.
  - No test stalls T3 long enough for a full write to reach the pipeline beside the ECC
    invalidation of its line through the gaps that the invalidation's settle count closes.
    Those gaps are checked by the count of early grants in the ECC tests.
  - The ECC request queue's depth rests on an argument and a simulation assertion.
  - `test_capacity_dense_super_blocks_pf` depends on its seed: at seed 2 it counts one
    eviction (`CNT_EVICTION`) where it expects none while it counts by hits with `QUOTA3`
    at 0. Seed 1, the listed one, passes, and the seed 2 case has not been looked into.
  - `test_power_random_sequences` counts reads of `POWER_STATUS.BUSY` low while a request
    is still pending but only prints the count, so it passes on RTL whose busy bit falls
    between two sequences. The busy-bit tests (`test_power_busy_*`) check it, and since a
    register polled alone is read every second cycle, they see a one-cycle gap only about
    every second time, which is why `test_power_busy_between_sequences` runs twenty rounds.
  - The coverage holes left under 100% are listed by `make coverage`. Verilator 5.052 does
    not count case arms that hold only a `return`.
  - The simulator's two-state start is marked as a trial by the simulator.
