Slice microarchitecture
=======================

Crawfish-SLC is one slice of a memory-side cache. It sits between the coherent
fabric, which it serves as an AXI4 slave, and an LPDDR5X controller, which it
drives as an AXI4 master. Both ports are 256 bits wide. Eight slices are placed
side by side and the interconnect interleaves addresses across them. Each slice
holds 2 MiB of data in 16-byte sub-blocks and keeps up to four times as many
line tags as an uncompressed cache of that size.

The whole slice runs on one clock (``clk_i``, 320 MHz in ASAP7 at the slow
corner, 3.125 ns) and has one active-low asynchronous reset (``rst_ni``). The
organization of super-block tags, back pointers and separately addressed
sub-blocks follows "Decoupled Compressed Cache: Exploiting Spatial Locality for
Energy-Optimized Compressed Caching" (sections "Decoupled Super-Blocks" and
"Non-Contiguous Sub-Blocks"). The compression format, the pipeline and every
rule below are our own.

Sizes are fields of the configuration struct ``cf_pkg::cf_cfg_t``. Figures in
this note are for the full-size configuration (``CfDefaultCfg``). Tests run at
reduced set counts (4 to 64 sets).

Address map and storage
-----------------------

A line is 64 bytes. Four aligned lines form a super-block of 256 bytes, which
shares one super-tag. The interleave granule of the interconnect must be at
least one super-block, so that the four lines of a super-block always reach the
same slice.

The slice removes the slice-select bits (``Cfg.SliceLsb``, ``Cfg.SliceWidth``)
from the upstream address and works on the internal line address ``laddr``,
which is the address without its byte offset and without the select bits. Its
width is ``AddrWidth - 6 - SliceWidth``. The select bits of upstream addresses
are not checked. On downstream addresses they are restored from the static input
``slice_id_i``.

.. list-table:: Fields of ``laddr`` (40-bit address, 8 slices, 2,048 sets)
   :header-rows: 1
   :widths: 25 25 50

   * - field
     - bits of ``laddr``
     - system address bits
   * - line in super-block
     - [1:0]
     - [7:6]
   * - set
     - [12:2]
     - [21:11]
   * - tag
     - [30:13]
     - [39:22]

Bits [10:8] of the system address are the slice select in this example and are
not part of ``laddr``.

Every set holds:

* 16 super-tags. Each has the tag and, for each of its four lines, a valid bit,
  a dirty bit, a size of 0 to 4 sub-blocks and a 2-bit partition. A valid line
  of size 0 is an all-zero line and owns no sub-block. Size 4 is a raw line,
  and sizes 1 to 3 are compressed.
* 64 back pointers, one per sub-block slot. Each is a valid bit plus the owning
  super-tag index (4 bits) and line index (2 bits).
* 64 sub-block slots, 16 in each of 4 regions. Slot k of region r in set s is
  word {s, k} of region r's own SRAM. A stored sub-block is 128 data bits and 9
  check bits.
* 15 bits of tree pseudo-LRU state over the super-tags.

A line's sub-blocks always lie in distinct regions, and sub-block k of a line is
stored in the k-th lowest of its regions. One access with up to four region
enables therefore reads a whole line, and no alignment network or ordering
field is needed.

Arrays and wrappers
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - array
     - organization at full size
     - ports
   * - super-tags, two arrays of eight
     - 2 x 2,048 x (8 x (18-bit tag + 4 x 7 state bits))
     - 1R1W
   * - back pointers
     - 2,048 x 448
     - 1R1W
   * - pseudo-LRU
     - 2,048 x 15
     - 1R1W
   * - data region 0 to 3
     - 32,768 x 137 each
     - 1RW, own enable and address, power-down input
   * - read return buffer
     - 64 x 512
     - 1R1W
   * - write data buffer
     - 32 x (512 data + 64 strobes)
     - 1R1W
   * - MSHR line buffers
     - 32 x 512
     - 1R1W
   * - write-back buffer data
     - 16 x 512
     - 1R1W

The super-tags are split in two arrays because one array of all sixteen is too
wide to map onto register files at full size. The wrapper would then use a pair
of one-port banks, whose live-bank table adds about 2 ns in front of the macro
address pins.

The tag and back-pointer arrays have two ports because streaming misses need a
lookup and an install for up to 0.45 lines per cycle, about 1.3 array accesses
per cycle.

Every RAM sits behind ``cf_ram_1rw`` or ``cf_ram_1r1w``. The wrappers hold the
simulation model and, for synthesis, map any array over 4,096 bits onto the
ASAP7 fakeram and fakeregfile macros. The data region wrapper also takes a
power-down input, and its model loses its contents while powered down. Clock
gates sit behind ``cf_clock_gate``, the reset synchronizer behind
``cf_reset_sync`` and the two-flop synchronizers behind ``cf_sync``. The slice
has no second clock. The only asynchronous inputs are ``rst_ni`` and the region
power acknowledges ``pd_ack_i``, and each enters through its own synchronizer
(see `Reset`_).

Units
-----

``cf_slice`` only instantiates and wires the units below. ``cf_bptr`` is
instantiated inside ``cf_tagpipe`` because it is part of stages T1 to T3.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - unit
     - job
   * - ``cf_ingress``
     - AXI4 slave. Checks requests, holds write data in the write data buffer,
       owns the read return buffer, returns R and B in order per ID, applies
       the hold rules one cycle ahead and offers one request per cycle from its
       offer register to the tagpipe or the compressor. Holds the MSHR credit
       counter.
   * - ``cf_tagpipe``
     - The one pipeline that every operation passes (T0 to T3). Reads
       super-tags, back pointers and LRU bits, decides, writes the new set
       state and issues data commands, MSHR requests and write-back requests.
       Runs the reset initialization walk.
   * - ``cf_bptr``
     - Back-pointer match, free map, allocator and victim-line choice.
   * - ``cf_data``
     - Region SRAM control, per-region enables, SECDED encode and check, scrub
       commands and routing of read data to its sink.
   * - ``cf_comp``
     - Two compression engines and the compressor entries that hold each line
       until its install has passed T3.
   * - ``cf_decomp``
     - Pipelined decompressor, one line per cycle.
   * - ``cf_mshr``
     - 32 miss entries with ordered target lists, line buffers, merge and the
       fill fast path.
   * - ``cf_wbuf``
     - 16-entry write-back buffer with a line CAM, forwarding and drain
       control.
   * - ``cf_axim``
     - Downstream AXI4 master with a 32-deep read queue.
   * - ``cf_maint``
     - Maintenance walker, scrubber, region power sequencer and the
       completion rule.
   * - ``cf_csr``
     - APB registers, quotas, occupancy, event counters, error log and the
       interrupt.

Operation kinds
---------------

Every operation makes exactly one pass through ``cf_tagpipe``, and every pass
reads the super-tags and back pointers of its set once. What happens at the
decision stage (T3) depends on the kind.

.. list-table::
   :header-rows: 1
   :widths: 18 17 65

   * - kind
     - from
     - at T3
   * - read
     - ingress
     - If the line has an MSHR entry, join it, even when the tags hit. On a hit,
       read the line's regions into the return slot (a zero line enables no
       region). On a miss, allocate an MSHR.
   * - partial write
     - ingress
     - If the line has an MSHR entry, join it. On a hit, allocate an MSHR with
       source "cache" and read the old line into its line buffer. On a miss,
       allocate an MSHR.
   * - full write merge
     - ingress
     - A full write whose line has an MSHR entry at dispatch joins the list
       like a partial write with every strobe set.
   * - install
     - ``cf_comp``
     - Place the new encoding (see `Allocation and replacement`_). It comes
       from a full write (dirty) or from an MSHR hand-off (clean, or dirty if
       any write merged, or poisoned). If the line is present it is replaced.
   * - clean, invalidate, clean-and-invalidate
     - ``cf_maint``
     - By address and range, act on one line. In a walk, act on the lines of
       one super-tag.
   * - region eviction
     - ``cf_maint``
     - Evict every line of one super-tag that owns a slot in a region being
       powered down.
   * - ECC invalidation
     - ``cf_maint``
     - Drop a clean line after an uncorrectable error, if it is still clean
       and still owns every slot that the request names.
   * - scrub
     - ``cf_maint``
     - Check and correct one slot row (slot k of all four regions of a set),
       and name the owner of each slot.
   * - initialization
     - ``cf_tagpipe``
     - Clear the tags, back pointers and LRU bits of one set after reset.

A full write whose line has no MSHR entry is sent to ``cf_comp`` and reaches the
tagpipe as an install. A full write is one of two beats with all 64 strobes set.
Every other write is partial, including a write with no strobe set.

At T3 an MSHR match always takes precedence over the tag result. An
install, a maintenance pass or a walk never assumes that its line is present.
Each acts on the tag state that T3 sees, so an install whose line was removed in
the meantime is placed as a new line.

Tag pipeline
------------

The stages of ``cf_tagpipe`` are:

T0
   Arbitration and array read addresses. The order is installs, then ECC
   invalidations, then walk passes and ingress requests, which take turns,
   then scrub. A scrub pass that has waited ``Cfg.ScrubStarveLimit`` cycles
   (64) wins over ingress, and waits while ``cf_maint`` offers any operation.
   While the ECC request queue holds a request, T0 grants no ingress pass,
   even when the invalidation must wait because its line is still in the
   pipeline or on its way to an install, or because a walk pass offered before
   it has not yet been granted. This bounds the ECC request queue (see SECDED).

   A walk pass and an ingress request share T0 so that traffic continues
   during a walk. A turn register decides between them. It passes to the walk
   when an ingress request is granted while a walk pass waits, and back to
   ingress when a walk pass is granted. Cycles with no grant, an install or an
   ECC invalidation leave it as it is, so a full pipeline or a run of installs
   does not hand every grant to one side. Under traffic the two alternate, and
   on a slice with no request offered a walk pass is granted in every cycle, so
   a walk on an idle slice takes no longer than before.
T1
   Array read of super-tags, back pointers and LRU bits.
T2
   Tag compare over 16 super-tags and back-pointer match over 64 slots, the
   free map, and everything else that depends only on the set state: the
   sub-blocks that each super-tag would free, the super-block victim of each
   of the four groups, the slot mask of every line of every super-tag, and per
   region the preferred victim line with its slot mask. The LRU bits arrive
   late through the forward from T3, so they only select the cold group's
   victim, and the group way then selects the group's slot masks and super-tag
   for T3. The bound on the pass's write-backs (see `T3 outputs`_). The MSHR
   lookup of the line, registered into T3.
T3
   Decision. Hit or miss, the write-back buffer lookup,
   removal of the line's own slots and of excluded victims, one merge of the
   free map, one priority pass, the new tag and back-pointer rows, the LRU
   update, occupancy, and the data command.

Splitting the allocator this way keeps T3 to about two add stages. A fifth
stage would need two bubbles between same-set writers and would cut installs
into one super-block to one per three cycles, below the streaming target.

Installs reach T0 from a register of their own, and ingress requests from the
ingress offer register (see `Ingress offer register`_). Neither the compressor's
choice among its entries nor the ingress pick among its queue entries reaches
the array read address in the same cycle. The compressor keeps the entry, and
with it the line's hold, until the install leaves T3. The line address and valid
bit of T1, T2, T3, the cycle after T3 and each holding entry are exported to the
tracker as the busy lines.

The RTL follows the stages:

* ``cf_tagpipe_arb``, the install register, the T0 choice and the read select
  of each array
* ``cf_tagpipe_flow``, the grant count, the holding queue, the interlock and the
  busy lists
* ``cf_tagpipe_array``, one array with its write register, T1 capture, holding
  rows and T2 row
* ``cf_tagpipe_lookup``, the T2 tag compare and super-block victim
* ``cf_bptr``, the T2 back-pointer match and victim lines, and the T3 allocator
* ``cf_tagpipe_bypass``, the bypass candidate and its victim need at T2, the
  leader sets, the selector, the install count and the two decision bits of T3
  (see `Compressibility-aware bypass and insertion`_)
* ``cf_tagpipe_decide``, the T3 decision, new rows, tracker requests and the
  prefetch trigger
* ``cf_tagpipe_occupancy``, the sub-blocks held per partition
* ``cf_tagpipe_seq``, the T3 output sequence and the leave
* ``cf_tagpipe_cmdq``, the data command queue.

Flow control
~~~~~~~~~~~~

T0 never looks at the outcome of T3 in the same cycle. Its grant, and with it
every array's read address and enable, depends only on registered state and on
the requests offered to it. This keeps the decision logic of T3 off the path to
the array macros, which have a long address setup.

* A registered count holds the passes that T0 has granted and that have not yet
  left T3. T0 grants a pass only while the count is below 4. The count is
  updated at the end of each cycle with the grant and the pass that left T3.
* A pass leaves T1 into T2 when T2 is empty or its pass moves on in that cycle.
  Otherwise it enters a two-entry holding queue together with the rows it read.
  T2 always takes the oldest held pass before the pass in T1, so passes keep
  their order.
* With the count limited to 4, at most one pass is granted after T3 stops, and a
  pass that is in T1 when T3 stops also has to wait. Two holding entries are
  therefore enough. An idle pipeline grants at once and the holding queue is
  bypassed, so the idle read-hit budget below is unchanged.
* A held pass keeps the rows it read and never reads the arrays again, so every
  pass reads super-tags, back pointers and LRU bits exactly once.
* The grant and the read set and enable of every array are a few gates after
  registers: the grant count, the install register, the maintenance and scrub
  requests, the walk's turn, and the ingress offer register with its
  withdrawal. No line comparison and no pick among queue entries lies on this
  path. The ready of the ingress request port depends on the count and on the
  other sources only, never on the ingress valid. The ready of a walk pass and
  of a scrub pass do depend on it.
* Each of the four arrays (the two super-tag halves, LRU and back pointers)
  has its own copy of the offer's set, of the install register's set and of
  the read select. The copies are kept apart in synthesis, so one select drives
  the pins of one array only and not the 320 register-file macros of all four.
* An ECC invalidation names a line, which must not be in T1 to T3 or the
  holding queue when it is granted, and must not be on its way to an install.
  Its line is compared with the busy lines of the next cycle, the ``cf_comp``
  entries and inputs and the MSHR entries, and the result is registered (see
  `Tracker and hold rules`_). A new ECC invalidation waits four cycles before
  T0 can take it.

When a stall ends, the holding queue refills T2 while T0 restarts from the
registered count, so the stall costs no cycle beyond its own length.

Same-set forwarding and the interlock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows that T3 decides are registered in a write register at the end of the
cycle in which the pass leaves T3. The write register drives the array write
ports in the next cycle, so the arrays hold the new rows from the end of that
cycle. A read sampled at the same edge returns the old row. While the write
register is valid, every pass of the same set that has already sampled its
array read takes its rows from the write register: the pass in T2 through a mux
in front of its compare logic, the holding entries, and the pass in T1, whose
captured rows are replaced. The pass granted in that same cycle samples its read
at the edge of the write and gets the old row, so the write register's contents
are kept for one more cycle and replace the rows of that pass in T1 as well.
With these, no pass works on a set state older than the newest decided write.
Neither the forwarding nor the interlock below uses the combinational outcome of
T3.

A pass in T2 whose T2 results were computed while an older pass of the same set
was in T3 must not use them when that older pass writes the set. So a pass in
T2 never follows a row-writing pass of its own set into T3 directly: when the
pass in T3 leaves, a pass in T2 of the same set stays one more cycle and
recomputes from the forwarded rows, and T3 is empty in the next cycle. The set
compare is registered when the pass enters T2. A pass that writes no row of its
set releases the pass behind it at once. These are a read that misses or joins
an MSHR entry, a partial write, whose passes only allocate or join an MSHR
entry, and a prefetch pass. A partial write that hits a line whose prefetched
bit is set is the exception, because it clears the bit with a tag-row write. These facts come from T3 registers (the kind, the registered tag match,
the registered line state with its prefetched bit and the registered MSHR
match), so the interlock still uses no outcome of T3's decision. The rows of the set are then unchanged, and the pass in T2 looks up
its own line, which differs from the older pass's line, so its MSHR match is
unchanged as well. Streaming misses into one super-block therefore pass T3 in
consecutive cycles. An assertion checks that such a pass leaves without an array
write. The same
one-cycle hold applies to an install in T2 behind a pass that can change a
partition's occupancy, because the quota check is made at T2 and occupancy
changes when that pass leaves T3. That hold applies across sets. These are the
only interlocks: one bubble when a pass follows a pass of its own set that
writes rows, and one when an install follows a pass that can change occupancy.
T0 does not compare sets. Installs arrive at most one every two cycles, so
streaming fills into one super-block lose nothing.

T3 outputs
~~~~~~~~~~

No ready signal from another unit reaches the decision of T3 in the same cycle.
A pass leaves T3 in its first cycle unless the command queue or the write-back
buffer lacks room. A pass shows nothing to another unit before the cycle in
which it leaves.

* Data commands enter a four-entry command queue in front of ``cf_data``. One
  entry holds all that a pass gives the data path: the reads of its dirty
  victims (up to eight) and its own command. T3 sees only the registered count
  of free queue entries and pushes one entry while one is free. ``cf_data``
  takes the victim reads of the head entry one per cycle, group lines first and
  then the victim line of each region, then the pass's own command. The entry
  leaves the queue with the last of them.
* An empty queue hands a pass that has no victim reads straight into
  ``cf_data``'s command register when ``cf_data`` can take it, so an idle read
  hit still has its region addresses registered at the end of cycle 4. A pass
  with victim reads is always stored first. The region macros' address and
  enable pins are driven from registers only. ``cf_data``'s own hold for
  reserved output cycles acts on the head command. The queue is a FIFO, so the
  order rule of the data path holds.
* A command that reads a compressor entry (an install's write, or the copy of a
  line that is not installed) frees the entry only when ``cf_data`` takes it
  from the head of the queue. ``install_done`` is sent when the install leaves
  T3 and says whether such a command is still due. The compressor then keeps the
  entry until ``cf_data`` releases it, so a compressor entry can never be reused
  before its data has been read.
* The queue reports when it is empty, that is, when every command of every
  entry has been taken. Together with an idle ``cf_data`` this tells the power
  sequence that no read of a region is still waiting.
* The write-back buffer offers T3 a count of free entries and its lowest free
  entries in index order, both straight from registers. A pass with k
  write-backs takes the k lowest offered entries, one per write-back in item
  order, in the cycle it leaves, so no lookup and no extra cycle is spent per
  write-back. The allocations take effect in the buffer one cycle later. The
  entry reserved for a partial line of ``cf_mshr`` is never offered (see
  `Write-back buffer`_). A pass that stays in T3 because its bound, and from
  its second cycle also its k, exceeds the count offered makes the buffer
  drain.
* Every pass carries a bound on k into T3 in a register. The bound is computed
  at T2 from the set state that the pass leaves T2 with: the dirty lines of
  each group that the pass may write back, counted per group and selected by
  the cold-group choice, the regions whose victim candidate is dirty, and an
  install's own dirty line. The bound of a pass that cannot
  write back is zero, so such a pass never waits for the buffer. Every pass
  also registers its exact k in its first cycle in T3.
* A dirty line that is the victim candidate of several regions counts once
  per region, although it is written back once, because comparing the
  candidates of the region pairs did not fit in T2. Such an install can wait
  in its first cycle in T3 for up to three more entries than it takes, and
  only while the buffer offers fewer entries than its bound. From its second
  cycle its registered k decides.
* The cold group, the group way and the quota check end late in T2. The
  dirty lines of every super-tag are therefore counted from the tag row alone
  and summed with every victim count from zero to four and with the install's
  own line ahead. The super-block choice and the victim count only select
  among these sums. The dirty victim candidates of the regions are found for every
  cold group and both outcomes of the quota check, and the cold group selects
  among them. The back-pointer victims take the cold group from their own copy
  of the top three LRU nodes, behind a forward select of its own, so their
  loads do not slow the cold group of the lookup. The bound is formed for
  both outcomes of the quota check, which selects last. The
  bound equals the one that the T3 registers of the pass would give, because
  T2 recomputes from the forwarded rows before the pass moves (see
  `Same-set forwarding and the interlock`_) and a pass that waits in T3 keeps
  its bound register.
* The bound counts the victim candidates of all four regions, whether or not a
  region is allocatable, and an install's own dirty line whether or not the
  line will be installed. T3 decides with the allocatable regions of its own
  cycle, which can differ from those of the pass's last T2 cycle. For example,
  a region that finishes powering up between the two cycles lets T3 place a
  raw install that T2 would have left uninstalled, and that placement can
  evict a dirty victim in every region. A bound taken from the regions seen at
  T2 would then be below k, and entries that the pass takes would be offered
  again in the next cycle.
* A pass leaves in its first cycle when its registered bound is no more than
  the count offered, and from its second cycle when its bound or its registered
  k is. A pass that stays in T3, for lack of entries or of command queue room,
  holds the allocatable regions and the free MSHR that its decision reads.
* In the cycle it leaves, the pass also gives the buffer a limit on k: its
  bound when it leaves in its first cycle, and its registered k when it leaves
  later. The limit is zero when no pass leaves and never exceeds the count
  offered. The buffer leaves the lowest offered entries up to the limit out of
  the next offer. Entries inside the limit that the pass does not take come
  back one cycle later.
* The leave of T3 and the limit therefore depend only on registers: the bound
  register, the registered k, the registered queue room and the registered
  offer of the write-back buffer. Neither the decision of T3 nor the allocator
  reaches them, and from them to the buffer's offer registers there is one
  compare per entry and the final select.
* Victim reads read dirty lines only, so they never ask for an ECC
  invalidation. Only the pass's own command can read a clean line.
* MSHR requests, forward requests, write acknowledgements and install done
  signals are valid-only and need no ready.

Idle read-hit latency
~~~~~~~~~~~~~~~~~~~~~

Cycle 0 is the AR handshake, and the slice is otherwise idle.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - step
   * - 0
     - bypass check, ingress offer register loaded
   * - 1
     - T0 from the offer register
   * - 2
     - T1 array read
   * - 3
     - T2 compare and match
   * - 4
     - T3 decision, region addresses registered
   * - 5
     - region SRAM read
   * - 6
     - SECDED check and correct
   * - 7
     - first R beat of a raw or zero line
   * - 7 to 9
     - three decompressor stages for a compressed line
   * - 10
     - first R beat of a compressed line, lower half first
   * - 11
     - first R beat of a compressed line read upper half first

The targets are 8 cycles for raw or zero lines and 11 for compressed lines. The
R output register is loaded straight from the SECDED or decompressor output when
the read is the oldest of its ID and R is idle. The return slot is written in
parallel. A path through the return buffer RAM and its pick register would
add several cycles and miss both targets. Raw and zero lines bypass
``cf_decomp``. Words 8 to 15 of a compressed line decode one cycle after words
0 to 7, which is why a read that starts with the upper half needs cycle 11.

Read return buffer
~~~~~~~~~~~~~~~~~~

Every read owns a return slot from its AR handshake until its last beat has
been issued to the R output queue. Per ID, the slots are linked in AR order and
only the head of each list may issue. Each slot has a ready bit and an error
flag per half. The bits are set:

* by a write from ``cf_data``, which gives one half or both halves in a cycle
  (a compressed line gives its upper half one cycle after the lower half)
* by the MSHR walker, which writes the whole line in one cycle, with the error
  flag of both halves set for a failed fill
* at allocation for an illegal read, whose halves are never written and
  answer zeros with SLVERR.

A read issues in one of two ways:

* straight from the data path, as in the latency table above. This needs an
  empty output queue, no RAM read in flight, an idle current-read register, an
  empty pick register, the slot at the head of its ID, and ``cf_data`` giving
  the read's first half in that cycle.
* from the buffer RAM, through the pick register.

The pick register holds one slot chosen from the buffer, with its first half,
length, ID and error flag. A slot is eligible when it is allocated, heads its
ID, has the ready bit of its first half set, and is neither the slot in the
pick register nor an issued read that has not yet retired. The round-robin over
the 64 eligible bits loads the register when it is empty or when its slot
issues in the same cycle. The issue itself reads only registers: the pick
register, the current read and the output queue count. The RAM read address and
enables come from the pick register or the current read.

A slot stays eligible until it issues. Each half is written once, a slot
retires only by its own issue, and only the head of an ID can be eligible. A
slot cannot issue straight while it is eligible, because the straight path needs
the first half to arrive in that cycle, and a half that has arrived is not
given again. A pick that waits behind a read in progress is therefore still
valid when it issues.

A waiting pick goes before a read that could go straight, and that read is
written to the buffer like any other. The pick register's enables then depend
on registers and RREADY only, not on the late return from ``cf_data``. An idle
slice has an empty pick register, so the latency table holds.

The output queue in front of R holds two beats. A RAM read lands in the queue
one cycle after it is issued, so a read is issued only when the queued beats
plus the beat in flight do not exceed one plus the beat that R takes in this
cycle. A two-beat read that issues from the pick register in cycle i reads its
first half in cycle i. The current-read register reads the second half in
cycle i+1 once its ready bit is set, and the read retires then. The next pick
issues in cycle i+2, so under load the RAM is read in every cycle and R is busy
in every cycle. A new pick starts only while the current-read register is idle,
so bursts of different IDs never interleave. One-beat reads issue one per
cycle.

The pick register adds one cycle to a read that waits in the buffer, counted
from the cycle in which its first half becomes ready. Under load it costs no R
beat, because the register is refilled in the cycle its slot issues.

Throughput
~~~~~~~~~~

The rates of the stages, in lines per cycle, are:

* upstream R channel, 0.5 (two beats per line)
* tagpipe, one pass per cycle, so 0.5 for misses, which take a read pass and
  an install pass
* data regions, 1
* ``cf_decomp``, 1
* ``cf_comp``, 0.5
* downstream R channel, 0.5.

The 64 return slots cover 32 misses and the hit pipeline, so random hits from 16
IDs keep R busy. The utilization targets are measured on line-sized (two-beat)
reads, which is what the fabric issues, with RREADY always high upstream.
One-beat reads of compressed lines still take the return port for two cycles,
because both halves are written to the return slot, so such a stream reaches at
most half the R beats. We measure and report it but
do not hold it to the target.

For streaming misses an MSHR credit lives from dispatch to hand-off, about 72
cycles behind a 60-cycle memory. 32 credits then carry 0.44 lines per cycle
against the 0.425 that 85% of the downstream R beats need. The target is
measured with this memory model:

* 60 cycles from the AR handshake to the first R beat, and the two beats of a
  burst back to back
* responses in the order of the AR handshakes
* ARREADY, AWREADY and WREADY low in one cycle of every eight, in a fixed
  pattern
* BVALID 20 cycles after the last W beat.

When every evicted line is dirty, each fill causes one write-back. At 0.425
lines per cycle the budget per line is as follows.

* T3 takes a read pass and an install pass per line, so it is 85% busy and may
  be empty for at most 0.353 cycles per line. T3 is empty for one cycle when a
  pass in T2 follows a pass of its own set that writes rows, and when an install
  in T2 follows a pass that can change occupancy, on any set (see `Same-set
  forwarding and the interlock`_). Streaming misses come in runs of four lines
  of one super-block, because the interleave granule is at least a super-block.
  Read misses write no row, so a run of them passes T3 in consecutive cycles.
  Installs that follow each other cost one empty cycle each, on any set.
* A pass that may write back leaves T3 in its first cycle only when the bound on
  its write-backs fits in the entries offered. Otherwise it leaves once its
  exact count fits, which may take several lines taken by the downstream
  master.
* An MSHR credit may live 75 cycles (32 credits), and a compressor entry 18.8
  cycles (8 entries).
* The data path takes one victim read and one write per line, in order. The
  decompressor takes a line in every cycle, so compressed victims are read back
  to back like raw ones, and a super-block of four dirty lines of one sub-block
  takes eight cycles (0.5 lines per cycle). A raw fill that replaces a raw
  dirty victim reads and writes each region once.
* The downstream W channel takes two beats per line, and with WREADY low one
  cycle in eight it carries 0.4375 lines per cycle, 97% busy at the target.
* A write-back buffer entry lives from the leave of T3 until the downstream
  master takes its line: the wait in the command queue, the victim read (3
  cycles raw, 7 compressed), the wait for its issue and two cycles out. Its
  write tracker then lives until the cycle after the B, about 26 cycles behind
  the 20 cycles of the memory model's response. At 0.425 lines per cycle about
  11 of the 16 trackers are busy.

With the write trackers the buffer no longer holds T3 back in these streams.
Raw victims reached the target with the trackers alone. Compressed victims
stayed below it, at 76%, because T3 was empty for too many cycles, most of them
after the interlock on same-set passes. Once a read miss released the pass of
its set behind it at once, the same test gave 307 beats (87%) for compressed
victims and 309 (88%) for raw ones. The table below was measured before that
change.

The simulator run of ``test_dr11_streaming_dirty_utilization``, which ``make
test`` runs, gave the figures below in its two 350-cycle windows. The first row
is the test's own count. The other rows were counted for that run by a probe
bound into slice 0, which is not part of the repository. The release figures
are those of the 16-entry buffer without trackers.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - cycles of the window
     - size one, release
     - size one, trackers
     - raw, release
     - raw, trackers
   * - downstream R beats
     - 172 (49%)
     - 268 (76%)
     - 280 (80%)
     - 310 (88%)
   * - T3 empty after an interlock
     - 86
     - 47
     - 30
     - 0
   * - T3 empty with nothing in T2
     - 28
     - 30
     - 23
     - 45
   * - T3 holding a pass for the command queue
     - 0
     - 1
     - 0
     - 0
   * - T3 holding a pass for write-back entries
     - 51
     - 0
     - 10
     - 0
   * - mean MSHR busy, allocation to free
     - 79
     - 70
     - 72
     - 69
   * - mean entry life, leave of T3 to the master's take
     - 39 (to B)
     - 18
     - 34 (to B)
     - 11
   * - mean tracker life, issue to the cycle after B
     - none
     - 26
     - none
     - 26
   * - mean busy entries, trackers and MSHRs
     - not measured
     - 6.5, 9.8, 26.6
     - not measured
     - 4.4, 11.4, 29.5

The release column of MSHR life gives the credit life from dispatch to hand-off,
and the trackers column the time from the MSHR request at T3 to the cycle its
entry is freed, so the two rows are close but not the same measure.

Data path
---------

``cf_data`` executes data commands strictly in order, one per cycle, taking
them from the command queue described under T3 outputs. The commands are read
regions to a sink, write regions from a compressor entry, copy a compressor
entry's original line to the write-back buffer, and scrub one slot row. A scrub
command also carries, for each region, the tag and line index of the slot's
owner and whether that line is valid and clean, taken at T3 from the
back-pointer and tag rows. The victim reads of a pass are executed before its
own command and after every command of the passes that left T3 before it, so a
slot is never overwritten before an earlier read of it.

Read data leaves ``cf_data`` on three valid-only outputs with no backpressure,
because every sink is reserved before its command is issued:

* to ``cf_ingress`` for a return slot, per half line (a compressed line gives
  the lower half one cycle before the upper half, raw and zero lines give both
  halves at once)
* to ``cf_mshr``, the whole old line of a partial write hit
* to ``cf_wbuf``, the whole line of a dirty victim.

Each output carries an uncorrectable-error flag.

Compressed lines pass through ``cf_decomp`` on the way. A compressed stream
that the decompressor flags as malformed is treated as an uncorrectable error.

SECDED
~~~~~~

Each stored sub-block is protected by a (137,128) Hsiao code with 9 check bits
(``cf_secded_pkg``). The policy is:

* A single-bit error is corrected on the fly and counted. The stored copy is
  left as it is, and only the scrubber writes corrections back.
* An uncorrectable error (a double error or a malformed stream) is counted,
  logged and raises the error interrupt. A read answers SLVERR on every beat.
* For a clean line, ``cf_data`` requests an ECC invalidation pass through
  ``cf_maint``. The request names the line and the slots that were read. The
  pass first checks that the line is still present, clean and owns every named
  slot, and then drops it, so the next access refetches it from memory. This
  holds whatever the sink of the failing read, and for a slot that the scrubber
  finds bad (see Scrub).
* Requests wait in a queue in ``cf_data`` that is never full when a request
  arrives, so no request is dropped. The queue takes up to five requests in one
  cycle (a scrub row with four bad slots of different owners, and a
  decompressed read) and is sized below.
* A dirty line keeps its bad sub-block. Every read of it answers SLVERR until a
  full write replaces it or a clean writes it back (see Scrub).
* A dirty victim or a cleaned line with an uncorrectable error is still written
  back, with the data as decoded. The error is counted and logged again.

A partial write hit reads the old line into the MSHR. When that read has an
uncorrectable error there is no read to answer, so the error travels with the
merge:

* If the line was clean, the MSHR drops the old data and refetches the line from
  memory (subject to the write-back buffer lookup like any miss) and merges onto
  it. The ECC invalidation pass of the clean line runs as usual, so a failed
  refetch leaves no stale copy behind.
* If the line was dirty, the merged line is installed poisoned. It is stored raw
  (size 4), never as a zero line, and every sub-block is written with check bits
  0 and 1 inverted, which every later read sees as an uncorrectable error. A
  partial write to a poisoned line keeps it poisoned, and a full write replaces
  it with a clean encoding.

The same holds for writes that join the MSHR entry of a partial write hit of a
dirty line whose old copy had an uncorrectable error. When the walker merges a
write with every strobe set, it clears the entry's poison and error flags.
Reads behind that write in the target list answer OKAY with the merged line,
reads ahead of it answer SLVERR, and the line is installed dirty with a clean
encoding. Partial writes keep the poison even when their strobes together cover
the line. Two such writes that reach the line one after the other leave it
poisoned, and the outcome must not depend on whether they met in one entry. A
failed fill from memory is not poisoned and follows `Failed fills`_ whatever
its writes cover.

A poisoned line that cannot be installed (fewer than four allocatable regions,
or its partition at quota with no own victim) is written back with its merged
data like any dirty line that is not installed.

The ECC request queue is sized to the requests that can be outstanding at
once. A request is registered in the queue's request stage before it is written
to an entry, to keep the region reads and the check off the entry write. The
head of the queue is therefore ready two cycles after the first request is
made, and from then until the queue is empty T0 grants only installs and
maintenance passes, neither of which reads a clean line. A walk pass offered
before the head became ready stays offered ahead of it until it is granted,
and ingress is held from the queue's valid, not from the offer. This holds
however long the head waits for its line (see `Tracker and hold rules`_), so
only commands already in flight and the one pass that T0 grants in the cycle
between can add requests:

* up to 4 passes granted and not yet out of T3 (``MaxPasses``)
* up to 4 entries in the data command queue (``CommandDepth``), one per pass
* up to 6 commands in ``cf_data`` between the command handshake and the
  decompressor output, where the last request of a compressed read is made
* one pass granted while the first request is in the request stage
  (``EccStagedGrants``).

The request stage registers the requests of all five lanes of a cycle and never
refuses one, and the assertion on the queue's room counts them when they are
written to entries.

Only the own command of a pass (a read for a return slot or an MSHR, or a scrub)
can ask for an invalidation. The reads of dirty victims and of lines that a
clean writes back go to the write-back buffer, which never asks, and an
assertion checks that they are of dirty lines. Each of these 15 therefore makes
at most one request, except the one scrub command that can be outstanding, which
makes up to four. This gives 18 entries (``EccQueueDepth``). An assertion checks
that no request finds the queue full. If the command queue or the pass count
grows, ``EccQueueDepth`` grows with them, because it is computed from the same
constants. The queue is not a source of backpressure on purpose: a data path
that waited for room would stop the command queue, T3 and with it the T0 grant
of the very pass that empties the queue.

Allocation and replacement
--------------------------

An install places a line of n sub-blocks (n = 0 for a zero line) at T3 in five
steps. Allocatable regions are the powered regions that are not being powered
down.

1. The line's own old slots count as free, because the same update frees them.
   A line whose size does not change keeps exactly its old slots and is
   rewritten in place.
2. If free slots exist in at least n allocatable regions, the line takes the
   lowest free slot in each of the n lowest such regions. This is one cycle of
   four 16-way priority encoders.
3. Otherwise victim lines are chosen. If f allocatable regions have a free
   slot, then for each of the n - f lowest allocatable regions without one, the
   victim is the line that owns a slot there, never the line being
   installed, preferring lines of the cold group and then the lowest slot. All
   chosen victims (at most four, fewer when one line covers two regions) are
   evicted, their slots join the free map, and step 2 is applied to the merged
   map.
4. If the line's super-block has no super-tag in the set, it takes the lowest
   super-tag that has no valid line. If there is none, a whole super-block is
   the victim. Its slots join the free map before step 2.
5. Dirty victims are written back. Each takes a write-back buffer entry when
   the pass leaves T3, and T3 holds while the buffer offers fewer entries than
   the pass has write-backs.

The cold group is the four super-tags that the two top levels of the LRU tree
point at. The super-block victim is the member of the cold group that frees the
most sub-blocks (the sum of its valid lines' sizes), the lowest index on a tie.
This is the pseudo-LRU weighted by freed sub-blocks. A line never moves. A size
change frees the old slots and writes exactly the new size.

The LRU tree has nodes 0 to 14 in heap order (children of node i are 2i+1 and
2i+2) and super-tags 0 to 15 as leaves from left to right. A node bit of 0
points to its left subtree as the colder side. A read hit and every install
that places a line set each node on the super-tag's path to point away from it.
Misses, merges, maintenance and scrub leave the LRU bits alone.

A line is not installed when it needs more sub-blocks than there are
allocatable regions, or when its partition is at quota and the set holds no
suitable own victim. If an older copy of the line is present it is invalidated
in the same pass, and a dirty line is written back from its compressor entry.
The line stays correct because memory or the write-back buffer then holds it.

An install that evicts at most one super-block and four lines can cause eight
write-backs, which need eight entries. The buffer has 16 entries, so T3 can
always be satisfied once the buffer drains.

Back-pointer unit ports
~~~~~~~~~~~~~~~~~~~~~~~

``cf_bptr`` holds the back-pointer array and does the slot work of every pass:
the match of the line and its group at T2, the victim line of each region, and
at T3 the free map, the allocation and the new row. It knows the tags only
through its T2 inputs, so ``cf_tagpipe`` names each case on the ports below and
on no other. T2 inputs are taken in the cycle in which the pass moves to T3
(``stage_i.t2_move``). T3 inputs may change in any cycle of the pass in T3, and
the outputs follow them in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 34 14 34

   * - port
     - meaning
     - when valid
     - caller guarantees
   * - ``read_i``, ``read_set_i``
     - array read of the pass's set
     - T0
     - one read per pass
   * - ``stage_i``
     - T2 load and move, holding queue load and shift
     - every cycle
     - the same controls as the tag arrays get
   * - ``clear_i``, ``clear_set_i``
     - clear the row of one set
     - reset walk
     - no pass is in T1 to T3
   * - ``commit_i``, ``commit_set_i``
     - a pass leaves T3 and writes its set
     - leave cycle
     - raised for every pass that writes any array of the set, so that
       forwarding sees it
   * - ``write_i``
     - ``new_row_o`` is written
     - with ``commit_i``
     - raised when ``placed_o`` is set, ``own_free_i`` is set or
       ``evict_group_i`` is not zero, and only then
   * - ``line_i``, ``tag_hit_i``
     - line index of the pass, and the super-tag of its super-block
     - T2
     - at most one bit of ``tag_hit_i`` set, none when the super-block has no
       super-tag
   * - ``group_way_i``
     - the group super-tag: the walk's super-tag, the free super-tag or the
       super-block victim of an install whose super-block has none, and
       otherwise the line's own super-tag
     - T2
     - the super-block victim is a member of ``cold_group_i``
   * - ``line_valid_i``, ``line_dirty_i``, ``line_part_i``
     - valid bit, dirty bit and partition of every line of the set
     - T2
     - taken from the same forwarded tag rows as the rest of the pass
   * - ``at_quota_i``, ``charge_part_i``
     - the install's partition is at quota, and that partition
     - T2
     - ``at_quota_i`` is set only for installs
   * - ``cold_group_i``, ``scrub_slot_i``
     - cold group of the LRU tree, and the slot row of a scrub pass
     - T2
     -
   * - ``place_i``
     - the pass is an install that takes new slots
     - T3
     - low for a rewrite in place and for every other kind, and never set
       together with ``evict_group_i``
   * - ``block_i``
     - the install needs a super-block victim and the cold group has none that
       it may take, so the line is not placed
     - with ``place_i``
     - set only together with ``restrict_i``, and ``super_victim_i`` is then
       ignored
   * - ``size_i``
     - sub-blocks of the new encoding, 0 to 4
     - with ``place_i``
     -
   * - ``region_alloc_i``
     - allocatable regions
     - T3
     - held while the pass waits in T3
   * - ``restrict_i``
     - no free slot may be taken, only the line's own slots, those of the
       super-block victim and those of region victims of its partition
     - with ``place_i``
     - equal to ``at_quota_i`` of the same pass
   * - ``own_free_i``
     - the line's old slots count as free, and they are cleared whether or not
       the line is placed
     - with ``place_i``
     - set only when the line is present
   * - ``evict_group_i``
     - lines of the group super-tag that a maintenance pass removes, whose
       slots are cleared
     - T3
     - zero while ``place_i`` is set
   * - ``super_victim_i``
     - the valid lines of the group super-tag, which is the super-block
       victim. Their slots count as free and are cleared when the line is
       placed.
     - with ``place_i``
     - named only here and never on ``evict_group_i``. ``tag_hit_i`` was zero.
   * - ``owner_way_i``, ``owner_line_i``
     - super-tag and line index written into the allocated slots
     - with ``place_i``
     - the line's own super-tag, or the one that it takes

The outputs are the following.

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - port
     - meaning
     - when valid
   * - ``own_o``, ``group_o``
     - slots of the line, and of each line of the group super-tag
     - T3
   * - ``victim_o``
     - per region, the victim line with its slots, valid clear when the region
       has no candidate
     - T3
   * - ``scrub_owner_o``
     - per region, the back pointer of the scrub row's slot
     - T3
   * - ``dirty_victims_o``
     - regions whose victim line is dirty and is not the victim of a lower
       region, without (index 0) and with (index 1) the quota check
     - T2
   * - ``placed_o``
     - the line got ``size_i`` slots in distinct allocatable regions. It is low
       without ``place_i`` and with ``block_i``.
     - T3
   * - ``alloc_o``
     - regions and slots taken
     - with ``placed_o``
   * - ``victim_evict_o``
     - regions whose victim line is evicted, each line named once, and zero
       unless ``placed_o`` is set
     - T3
   * - ``new_row_o``
     - the new row of the set, without the slots of the lines removed and with
       the allocated slots
     - when ``write_i`` is due

Tracker and hold rules
----------------------

The tracker is the set of line operations in flight outside the tagpipe: lines
in ``cf_comp``, MSHR entries and write-back buffer entries. Ingress does not
offer a request in a cycle in which any of the following is true:

* an earlier-accepted request or maintenance request to the same line is still
  in ingress (waiting for W beats, a credit or its own hold)
* the line has an operation in T1 to T3, in the cycle after T3 or in the
  holding queue, or an entry in ``cf_comp``
* the line's MSHR entry has its registered closing bit set
* the line's MSHR target list is full (``Cfg.MshrTargets``, 8).

A maintenance request by address is also held while its line has any MSHR
entry. These rules are checked one cycle ahead, against the state that the
next cycle will have (see `Ingress offer register`_). A pass that is in T3 in
the checking cycle is in the cycle after T3 in the offer cycle, which is why
the check names T3 and leaves the cycle after T3 out. A same-line pair is
therefore granted five cycles apart on an idle pipeline. At most one operation
per line is therefore in the tagpipe, and the tracker state seen at T3 is exact.
An ECC invalidation comes from ``cf_maint`` and not through ingress, so it
has a hold of its own. Installs are granted at T0 with no line check, which
is only safe while no other pass of the line can be in the tagpipe. T0
therefore grants an ECC invalidation only when, in the cycle before, its line
was not in any of these:

* T1 to T3 or the holding queue, counting the pass that T0 grants in that
  cycle
* a ``cf_comp`` entry (the install register holds one of these), or the write
  or fill offered to ``cf_comp`` in that cycle
* a full write in the ingress offer register or in its write data read, on its
  way to ``cf_comp``
* an MSHR entry, whose hand-off to ``cf_comp`` becomes an install.

``cf_maint`` offers the head of the request queue in every cycle until T0
takes it, because an offer that is not taken stays selected, and no walk pass
comes between. Ingress holds the line from the second cycle of the offer until
it is granted, and the tagpipe holds it after that. A full write that ingress
picked before its hold began reaches the offer register a cycle later, and can
wait there and in its data read for the read port that ingress shares with
``cf_mshr``. Both stages are in the check, and the check is counted only from
the fourth cycle of the offer, so T0 grants the invalidation in the fifth cycle
at the earliest. A new MSHR
entry of the line needs a pass of the line in T3, which the check sees. Once
the check has passed, no install of the line can start until the invalidation
has left T3.

An invalidation that waits behind a full write of its line reaches T3 after
the install and finds the line dirty, so it leaves the line alone (see
SECDED). The wait is bounded, because everything it waits for finishes
without a pass that T0 holds back while the invalidation is offered: installs
are granted first, and an MSHR entry needs only its fill from memory, its walk
and a ``cf_comp`` entry.

The MSHR match that T3 acts on is looked up in the last cycle of the pass in
T2 and registered with the pass, so the 32 line compares stay off the decision.
The registered match cannot go stale while the pass waits in T3:

* No other pass allocates an entry for the line, because at most one operation
  per line is in the tagpipe and ``busy`` still lists a pass in the cycle after
  it leaves T3.
* The line's entry is not freed, because its walk waits until the line has
  left the tagpipe.
* The entry may become closing, or its target count may grow only by this pass,
  and a join is correct in both cases.

A read or write dispatched to the tagpipe takes one MSHR credit from the counter
in ingress and waits for one if none is left. The tagpipe returns the credit
when the pass does not allocate an entry, and ``cf_mshr`` returns it when an
entry is freed. T3 therefore never waits for an MSHR, which matters because
entries are freed by installs that need the tagpipe.

A full write is acknowledged on B when its install passes T3, and a partial or
merged write when it joins or allocates an MSHR at T3. From that cycle every
later pass on the line sees the write. The write data slot is released
separately, by ingress once a full write's line has gone to ``cf_comp`` and by
``cf_mshr`` once a merged write has been applied.

Ingress offer register
~~~~~~~~~~~~~~~~~~~~~~

Ingress offers at most one request per cycle, to T0 or, for a full write
without an MSHR entry, to its compressor stage. The offer comes from a register
that holds the valid bit, the queue entry, line address, kind, partition,
return and write slots, the route and a mask of the MSHR entries that hold the
line. A full write that joins an MSHR entry needs no flag of its own, because
its slot in the write data buffer holds every strobe set.

In every cycle ingress computes the eligibility of each queue entry for the
next cycle, picks one eligible entry round-robin and loads it into the offer
register. An entry is eligible when all of these hold:

* It is valid, its last W beat arrived in an earlier cycle, it is not sent or
  removed in this cycle, and no older entry of its line is in the queue. Older
  entries are counted before this cycle's removals, because a line removed from
  the queue is in T1 or in ``cf_comp`` in the next cycle. The W channel arrives
  late in the cycle and is kept out of the pick, so a write is offered at the
  earliest in the second cycle after its last W beat.
* Its line is not in T1, T2, T3 or a holding entry, and is not the line of an
  ECC invalidation that ``cf_maint`` offered in the cycle before and T0 did not
  take then, because T0 may grant that one in this cycle. The cycle after T3 is
  left out, because the pass that is there has gone in the next cycle. An
  install's line needs no such rule, as ``cf_comp`` lists it until the install
  leaves T3.
* Its line has no ``cf_comp`` entry, no closing MSHR entry and no full target
  list, and a maintenance request's line has no MSHR entry at all. These use the
  registered state of this cycle. A pass that allocates or joins an MSHR entry
  in this cycle is in T3, so the rule above already holds its line.
* A read or partial write has a credit left after this cycle's take and
  returns. A full write for the compressor needs the compressor stage free in
  the next cycle.

Whether T0 takes the offer is known late in the cycle, so two next offers are
prepared and the take only chooses between them. An offer that was not taken
stays in the register while its own entry is still eligible, and the register
is empty for one cycle when it is not. Otherwise the round-robin pick among the
other eligible entries loads the register, and counts the credit and compressor
stage of the current offer as used. The pointer moves only on such a pick. A
taken offer is removed from the queue at the end of its cycle and is never
offered twice.

The one hold that can start in the cycle of the offer is the MSHR closing bit,
which ``cf_mshr`` sets at the end of the cycle of the first fill beat, the
forward or the cache hand-off. The offer is withdrawn in any cycle in which an
entry of its MSHR mask has its closing bit set. This is an AND-OR of 32 pairs of
register bits and the only condition that withdraws an offer. Every other hold
that starts in the offer's cycle was known a cycle earlier, so the offer was
never loaded.

A read or maintenance request accepted in cycle 0 bypasses the queue when no
offer is kept and no queue entry is eligible for cycle 1. It is checked in cycle
0 against the same rules, with every valid queue entry of its line and a write
of its line accepted in the same cycle as older entries, and loaded straight
into the offer register. It is still inserted into the queue, and T0 can take
it in cycle 1, as in `Idle read-hit latency`_. Writes never bypass, because
they wait for W.

Every AR and AW handshake writes its request into a free queue entry, and the
field checks decide only whether that entry becomes valid. An illegal request
therefore leaves its entry free, is never offered and is answered from its
return or write slot alone. The checks arrive late in the cycle from the
upstream ports, so we let them reach the valid bits, the same-line bits and the
bypass as data and keep them off the write enables of the entry fields.

The eligibility, the pick and the bypass end at the offer register. Their paths
hold the compare of every queue entry with 32 MSHR lines and the pick, but none
of them reaches an array pin.

MSHR entries and closing
~~~~~~~~~~~~~~~~~~~~~~~~

An entry keeps its targets (reads by return slot, writes by write slot) in
arrival order. Its source is memory, the write-back buffer (the line was
evicted and its full entry is still queued) or the cache (partial write hit).

An entry becomes closing when its data arrives. For a memory source that is the
cycle of the first R beat, and ``cf_mshr`` sets the closing bit at the end of
that cycle. A request granted in the cycle of the first beat is allowed and
joins the closing entry, because the walk starts only after the line has left
the pipeline. From the next cycle ingress grants no request to the line, and an
offer of the line is withdrawn. The entry then waits until no operation on its line is left in T0 to T3 or
the holding queue, and walks its list. The wait is bounded
by the longest T3 stall. A
write merges its strobed bytes into the line buffer, and a read gets a copy of
the line as it stands at that point. Ingress lends ``cf_mshr`` a read port on
the write data buffer for the merges and a write port on the return buffer for
the read copies. The return port has a ready signal, because writes from
``cf_data`` always win. The result goes to the second input of ``cf_comp`` with
the dirty flag set if any write merged. The entry is freed in the cycle that
``cf_comp`` accepts the line, and ``cf_comp`` reports the line to the tracker
from the next cycle, so the line is never outside the tracker in between.

The RTL of ``cf_mshr`` holds the entry table, the target list, the lookups and
the memory read picks. ``cf_mshr_walker`` takes the fill beats, the fast path,
the walks with their merges and the hand-offs, and ``cf_mshr_lines`` holds the
line buffers.

The hand-off marks a clean fill (``clean_fill``) when the entry's source was
memory from its allocation, no write merged, the line is not poisoned and the
fill did not fail. An entry whose cached copy was bad keeps a refetch bit, so
the read it then makes from memory never yields a clean fill. The mark is taken
with the rest of the entry state when the walk or the fast path starts.

``cf_mshr`` reports every read that it hands to the read queue, with its line
address, one cycle after the handshake and in handshake order. The read of a
prefetch entry that no demand has joined before the handshake is not reported.
A demand that joins in the handshake cycle itself is too late to make the read
count, because the report is formed from the entry flags of that cycle.

Fast path
~~~~~~~~~

Freeing an entry at hand-off keeps its credit life near 70 cycles. To keep
margin for memory backpressure, a fill from memory takes the fast path when both
of these hold in the cycle of its last beat:

* the entry has only read targets
* no operation on the line is in T0 to T3 or in the holding queue.

Because the closing hold starts with the first beat, no target can be added
after this check. The check uses the compare of every entry with the ``busy``
lines that ``cf_mshr`` registers each cycle, so it sees the pipeline as it was
one cycle before the last beat. From the cycle after the first beat a pass on
the line can only move between busy stages, so that compare covers every stage
but T1. A request handshaked in the cycle of the first beat reaches T1 in the
next cycle, which is the last beat when the beats are back to back, so T1 alone
is compared live with the line registered at the first beat. A pass that was in
the pipeline one cycle before the last beat therefore counts even when it has
left by the last beat, and the fill then closes normally. The beats then go
straight from the downstream R register to the return slots and to ``cf_comp``,
and the entry is freed when ``cf_comp`` accepts the line. Otherwise the beats
fill the line buffer and the entry closes normally. A fill from the write-back
buffer or the cache always closes normally.

If the return-slot port or ``cf_comp`` cannot take a beat, RREADY is held low.

Failed fills
~~~~~~~~~~~~

A fill fails when either downstream beat carries SLVERR or DECERR. Every read
target answers SLVERR on every beat. The merged writes are collected in the line
buffer with their strobes and sent from ``cf_mshr`` to the write-back buffer as
one partial entry, which memory receives as a strobed write. The line is not
installed. A fill that took the fast path has no write targets and answers its
reads the same way.

Write-back buffer
-----------------

The write-back buffer holds lines on their way to memory in two parts. Sixteen
data entries hold full lines, and strobed partial lines from failed fills,
until the downstream master takes them. Sixteen write trackers
(``Cfg.WbufTrackers``) hold only the line address and partition of a write that
has been sent and wait for its B. Data entries are allocated at T3 (victims,
lines not installed, maintenance) or by ``cf_mshr`` (partial lines). A tracker
is taken when an entry is issued and freed when its B returns. An entry's data
is freed in the cycle that the downstream master takes the line into its write
queue, which holds it until the last W beat has been accepted. The data of a
line therefore occupies an entry only from the leave of T3 until its write
starts, and the 20 cycles of the memory's response are spent in a tracker.

Entry states are free, awaiting (victim data due), queued and issued. An entry
counts as issued from the cycle in which its data is read out for the
downstream write. In that cycle it takes the lowest free tracker, which copies
its line address and partition. The tracker index is the write's AWID. An entry
is issued only while a tracker is free, so the trackers hold back the issue and
never a downstream response.

The rules for one line are:

* A line has at most one entry that has not been issued. A new write-back of a
  line that has an unissued entry takes a new entry, and the older entry is
  dropped in the same cycle. Every write-back from T3 is a whole line, so the
  older entry holds nothing that the new one lacks.
* A dropped entry is never issued or forwarded. Its victim data, if still due
  from ``cf_data``, is written into it and never used, so late victim data
  never replaces a newer line, and T3 never waits for it.
* A dropped entry stays allocated until its data has arrived and the write that
  replaced it has received its B. The dropped entry follows its successor into
  the successor's tracker when the successor is issued. A dropped entry whose
  successor is dropped in turn waits until that successor leaves, so every
  dropped entry of a line waits, directly or along the chain, for the B of the
  newest write. A maintenance completion or a power-down drain that waits for
  the dropped entry therefore waits for the newer write too.
* At most one write of a line is outstanding downstream. An entry is not issued
  while a tracker of its line is busy. The dependency is registered when the
  entry is allocated (T3 ports in their registered cycle, and partial lines):
  the new line is compared with every busy tracker that no B frees in that
  cycle, and with the tracker taken in the same cycle by an entry of the line
  that is picked for issue. The entry waits for the B of the tracker found and
  is cleared by it. A new entry that drops an older one finds the older entry's
  tracker the same way, so it inherits its dependency.
* An entry that waits for victim data is neither issued nor forwarded until the
  data has arrived.

An entry that an MSHR is being forwarded from is never dropped, and its data is
not freed until the forward has read it, even when the master has already
taken its line. Its line is absent from the tags until that MSHR hands off,
which is after the forward, so the line cannot be a victim or a maintenance
target in between.

A miss on a line looks the buffer up. If the line's unissued entry holds a full
line, the MSHR is sourced from it (forwarding). The forward request pins the
entry at the end of its cycle, and an entry's data is never freed while it is
pinned. An issue takes at least two cycles before the master can take the
line, so the pin is always registered in time, and T3's forward request never
reaches the free mask. If the unissued entry is partial or still waits for its
victim data, or the line has only an issued entry or a tracker, the MSHR waits
until the line has no entry and no tracker left and then reads memory. Any entry or tracker of the line
blocks the MSHR's memory read, so a downstream read never passes a write of the
same line. A read or a partial write that misses on a line whose write has been
sent therefore waits for that write's B and reads memory, and a maintenance
operation by address counts the tracker like an entry (see `Maintenance`_).

Sizing the trackers. A tracker lives from the issue of its entry until the
cycle after its B: one cycle for the data read, one in the output register, at
most four behind the two lines of the master's write queue, two W beats, the 20
cycles of the memory model's response and one cycle for the registered B. That
is at most about 30 cycles, and at the 0.425 lines per cycle of the streaming
target 13 trackers are busy, so 16 cover it with room for W backpressure. Every
AWID of the master then fits in four bits. The data entries now live from the
leave of T3 until the master takes the line, about 15 cycles for raw victims and
19 for compressed ones (command queue wait, victim read, issue wait and two
cycles out), so 7 to 8 of the 16 are taken at the target rate.

T3 allocates without a lookup. The buffer offers T3 a count of free entries and
the lowest eight free entries in index order, both held in registers. A leaving
pass takes the lowest k of them for its k write-backs, and k is no more than
the count offered. The new entries are written in the next cycle and are busy
from the cycle after. The pass takes the lowest offered entries in port order,
so an entry is taken when its offered rank is below the number of allocating
ports. The buffer registers the taken entries from that number and the ranks
of the offer, which come from registers, and it registers which ports
allocate and each port's count of lower allocating ports. In the next cycle
each new entry belongs to the port whose count equals its rank. The entry indices on the ports are not
read, so neither the rank sums of T3 nor an index decode lies between the
decision and the buffer's registers. Nothing can look up their lines in that
cycle.
Every pass that can take write-back entries writes rows of its set, so the
interlock holds the next pass of the same set, which reaches T3 two cycles after
such a leave at the earliest. A pass that releases the pass behind it at once
(see `Same-set forwarding and the interlock`_) takes no entry, and an assertion
checks that its limit is zero.

The offer is registered a cycle ahead, so it must already leave out what can be
taken in the current cycle. At the end of every cycle the buffer registers the
entries that will be free in the next cycle, less the lowest offered entries up
to the limit that a leaving pass gives (see `T3 outputs`_), and less the entry
reserved for a partial line. Entries freed now by the master taking a line or
by a dropped entry leaving are included. The limit is computed from registers
only, so it reaches the offer's registers through one compare per entry and
the final select. Entries inside the limit that the pass did not take are
missing from the offer for one cycle and are offered again in the next. At
reset every entry is offered.

The limit withholds exactly its number of the lowest offered entries, and every
one of them is still open, so the rank of an entry drops by its offered rank or
by the limit, whichever is less, and the count drops by the limit. The limit
only selects between these two cases.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - register
     - contents
   * - ``free_q``
     - the offered entries, a mask over all 16
   * - ``free_rank_q``
     - per entry, the number of offered entries below it, which selects the
       entries that the next limit withholds
   * - ``free_list_q``
     - the indices of the lowest eight offered entries, given to T3
   * - ``offer_count_q``
     - the count given to T3, the number of offered entries
   * - ``alloc_new_q``
     - the entries that T3 took in the last cycle, which count as taken until
       their state is written
   * - ``alloc_valid_q``
     - the ports that allocated in the last cycle
   * - ``claimed_q``
     - the entries inside the last cycle's limit
   * - ``claimed_rank_q``
     - the offered rank of every entry in the last cycle
   * - ``port_rank_q``
     - per port, the allocating ports below it in the last cycle, which is
       matched with ``claimed_rank_q`` to give the port of each new entry
   * - ``part_resv_q``
     - the entry reserved for the partial line that ``cf_mshr`` presents, with
       its valid bit
   * - ``part_block_q``
     - the partial line's line has an unissued entry, from the compare made a
       cycle ahead

Partial lines from ``cf_mshr``. The walker that collects a failed fill's writes
gives the buffer the line address of its partial line one cycle before it can
present the request, as the next value of its own line register. While it is
idle it announces the entry that it has chosen to walk next, whether or not the
walk starts in that cycle, so the start decision stays off the buffer. The
buffer compares the announced address with every unissued entry and with the
allocations that take effect in the current cycle, and registers the result in
``part_block_q``. The compare is made again in every cycle from the next state
of the entries. A pass leaving T3 is left out of it, so that the decision of T3
never reaches these registers. If such a pass writes back the partial line's
own line, its allocation takes effect in the cycle in which the port takes the
partial line, and the partial line is dropped for it as the older write of the
two, as if the allocation had come a cycle later.

The announcement is registered too. In a cycle in which the registered
announcement is valid and no entry is reserved, the highest entry of the next
offer is reserved in ``part_resv_q`` and left out of that offer. It is chosen
after the limit, among the entries that the limit does not withhold, so it is
never an entry that a pass leaving in that cycle takes, and nothing is
reserved when the limit withholds every offered entry. No offered entry lies
above it, so the ranks of the offered entries stay exact and only the count
and the mask leave it out. A walk starts at least three cycles before
its partial line can be presented, so the reservation costs the port no cycle.
The partial-line port is ready when an entry is reserved, victim data is not
being written and ``part_block_q`` is clear, and the line takes the reserved
entry. No compare of the request's line and no choice of an entry lies between
the port and the next offer. A reservation that was not used is returned to the
offer two cycles after the walker withdraws its announcement. The reserved
entry is never in the offer, so T3 and the partial line never take the same
entry, and T3 can never keep the port waiting longer than one drain of the
buffer.

An entry's data is read out for the downstream write in the cycle of its issue.
Neither the issue choice nor the downstream AW and W ready signals reach T3.

The buffer issues entries oldest first. It drains when:

* the count of unissued entries reaches ``WB_HIGH``, and it keeps draining until
  the count is at or below ``WB_LOW`` (draining = count >= ``WB_HIGH``, or
  draining in the previous cycle and count > ``WB_LOW``)
* a pass in T3 waits for entries (see `T3 outputs`_)
* fewer than eight entries are free, the most that one pass can take, so that
  T3 seldom waits behind entries whose write has not started
* the downstream read queue is empty
* ``cf_maint`` requests a drain.

An entry that an MSHR or a maintenance operation waits on is issued at once,
ahead of older ones. An entry older than ``WB_AGE`` cycles, counted from its
allocation, is issued at once (0 disables the bound).

The buffer reports every busy entry and every busy tracker with its line address
and partition. It reports each issue with its entry and the tracker it takes one
cycle after the data read, when both show busy. A maintenance operation or a power-down drain that waits for
an entry waits for its tracker too (see `Maintenance`_).

An error response on a write-back is counted and logged with the line address
held by its tracker, and it raises the interrupt. The tracker is freed as if
the write had succeeded, so the data it carried is lost. A later read that
misses gets memory's contents, while a line that is still cached (after a
clean, or installed again from the entry by forwarding) keeps its data and is
written back again if it is dirty.

Compression engines
-------------------

The line format is given bit-exact in the compression note (`compression.rst
<compression.rst>`_). In short, each of the 16 words gets a 3-bit code and a
payload, codes come first, and a line whose stream exceeds 384 bits is stored
raw.

``cf_comp`` has two inputs, full-line writes from ingress and MSHR hand-offs,
and takes hand-offs first. It runs two engines that each take one four-word
group per cycle and alternates lines between them, which gives one line per two
cycles. Results leave in input order. Each line waits in one of
``Cfg.CompEntries`` (8) entries, which holds both the encoded sub-blocks and the
original line. Only the install header goes to the tagpipe. When T3 issues the
data command, ``cf_data`` reads the entry by index, the encoded sub-blocks for
an install or the original line for a dirty line that is written back instead.
The line leaves the tracker when its install passes T3, and the entry is freed
when the tagpipe reports that no data is needed or when ``cf_data`` has read it.

``cf_decomp`` computes all 16 payload offsets with one prefix sum, then decodes
words 0 to 7 and words 8 to 15 in consecutive cycles. Each half has its own
stage and output register, so the decompressor takes a line in every cycle.
Words 8 to 15 may refer to words 0 to 7 of their own line, which their stage
reads from the first output register, and words 12 to 15 also to words 8 to 11
decoded in the same stage. A copy of the first output register travels with
the second half so that the whole line leaves in one cycle. Two lines taken in
consecutive cycles therefore show the second half of the older line and the
first half of the younger one in the same cycle, and each output carries the
error flags of its own line. The decompressor never refuses a line after the
first cycle out of reset and its stages never stall, because no sink behind it
can refuse one. ``cf_data`` asserts that the input is ready whenever it offers a
line. The outputs are:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - output
     - cycle after the input
     - use
   * - words 0 to 7, malformed flag, context with the SECDED error flag
     - 3
     - return slots (lower half), ECC invalidation request, error log
   * - words 8 to 15, the same flags and context
     - 4
     - return slots (upper half)
   * - whole line, with the same flags and context
     - 4
     - MSHR and write-back buffer

The data path reserves the return port for both halves of a read for a return
slot, so at most one of the two half outputs carries such a read in any cycle.

Maintenance
-----------

``cf_maint`` runs one maintenance operation at a time. The operations are
clean, invalidate and clean-and-invalidate, and the scopes are one address, an
inclusive address range, one partition, and the whole slice.

* Clean writes every dirty line back and keeps it as a clean line.
* Invalidate drops lines without writing them back, so dirty data in the cache
  is discarded.
* Clean-and-invalidate writes dirty lines back and drops every line.

Operations by address, and by a range that holds no more of this slice's lines
than a whole-slice walk has passes (sets x 16), are sent line by line to ingress
through its maintenance request port. They pass the ingress hold like requests, so they act
after every request to the line accepted before them and after the line's MSHR
and compressor work has installed. Range lines whose slice-select bits differ
from ``slice_id_i`` belong to other slices and are skipped, and so is an
address of another slice. A range whose end lies below its start acts on no
line.

Partition and whole-slice operations, and ranges larger than that, walk the
arrays directly, one super-tag per pass, which bounds a pass to four
write-backs. For a range walk, ``cf_maint`` turns the range once into the first
and last line address of this slice, and each walk pass acts only on the lines
of its super-tag that lie between them. The first and last line addresses are
computed with a carry and a borrow bit, so a range that holds no line of this
slice (below its first line or above its last) is found empty before the method
is chosen, and acts on no line. A line is in the range when its line address
lies between those of the start and end addresses, which include their lines
whatever bits [5:0] hold. A range operation therefore never takes more passes
than a whole-slice walk, whatever the size of the range. A walk waits first for the
MSHR entries present at its start to be freed, then for the compressor entries
present at that point to install. Every write acknowledged before the walk
started has then reached the tags. A partition walk acts only on lines of its
partition.

Walk passes take turns with requests at T0, so traffic goes on during a walk.
Clean, clean-and-invalidate and region eviction walks write a dirty line back
before they act on it, so an install from an older copy after the pass leaves a
correct result, and they hold nothing.

An invalidate discards dirty data, so no line may be installed after its walk
pass from a dirty copy that was read from the cache before the pass. Such
copies come only from partial writes and atomics that hit a dirty line. They
open an MSHR entry whose source is the cache, and the entry hands the merged
line to the compressor, which installs it. A walk takes the sets in turn for
each super-tag index, so consecutive passes have consecutive sets, and we close
the hazard set by set:

* While an invalidate goes by walk, ``cf_maint`` names to ingress the set of
  the walk's next pass. Ingress holds every write that would go through an MSHR
  entry (partial writes, atomics and full writes that join an entry) whose set
  lies less than the window's span after that set, counted modulo the number
  of sets. The span is half the sets, at most 16 (8 at 16 sets, 16 at 64 and
  2,048 sets). Each queue entry registers whether its set is in the window,
  and a new write compares its own line in its insert cycle, so the distance
  compares stay off the pick. The hold therefore reaches the pick one cycle
  after the window moves, and the offer register, which lets no held offer
  stay, one cycle after that. Reads, full writes that go to the compressor and
  writes of every other set go on.
* A walk pass is offered only when, in the previous cycle, its set had no write
  pass (kind write, which covers partial writes, atomics and full writes that
  join an entry) between T1 and T3 or in the holding queue, no MSHR entry
  copied from a dirty cached line, and no compressor entry made from such an
  entry. The check is registered, and it is made for two sets in each cycle,
  the set of the next pass and the one after, so that passes can still follow
  one per cycle. The MSHR entry carries its source and the dirty bit of the
  copy, and the compressor entry a flag set by the MSHR hand-off. A write pass
  that leaves T3 opens or joins its entry in that cycle, the MSHR entry is
  freed no earlier than the cycle in which ``cf_comp`` takes its line, and a
  compressor entry is busy until its install has left T3, so the check has no
  gap.
* When the pass is granted, the window moves on by one set. ECC invalidations
  and scrub passes do not move it. The window opens when the MSHR and
  compressor drains at the start of the walk have ended, and it is dropped
  once the last pass has been granted.

A write of a set can still be granted from the offer register in the cycle
after the set entered the window, so it reaches T1 two cycles after. The first
pass of a walk is offered in the fourth cycle of the window at the earliest,
so the check of set 0 is made in its third cycle. Every later set enters the
window when the pass a span before its own is granted, and passes are granted
at most one per cycle, so it enters at least two cycles before its check (the
span is at least four, which ``cf_ingress_queue`` asserts). From the check on,
no write of the set is granted until the pass, so the entries of the set can
only go, and the check stays true while the pass waits for its turn. A write
granted after the pass reaches T3 after it and finds the line dropped.

A held write waits while its set is in the window, for the span's passes and
their waits. The lead of the window gives the entries that a set opened before
it entered the window time to install before its pass comes, and they never
wait for the walk or for a held write. A write is offered only once all its
data has arrived, an MSHR entry needs only the targets it already has, and
``cf_comp`` takes full writes and MSHR lines in turn when both wait, so a
stream of full writes cannot keep an entry from installing.

Completion is reported only when every write-back buffer entry within the
operation's scope that existed when its last pass left T3 has received its B.
``cf_maint`` registers the busy entries and trackers in scope two cycles after
that leave, when the pass's own new entries show busy, and when the buffer
reports the issue of a registered entry, its mark moves to the tracker that the
entry took. An entry issued in the cycle of the snapshot is still busy then,
and its issue is reported in the cycle after. A mark is cleared in the first
cycle in which its entry or tracker is not busy, and a tracker that a B frees
is not busy for at least one cycle before it is taken again, so a reused
tracker never carries an old mark. The wait ends when no mark is left.
This includes entries that ordinary evictions created before or during the
operation. The scope of an entry is judged by its line address for address and
range operations, by the partition recorded with the entry for a partition
walk, and covers every entry for the whole slice. Invalidate does not discard
write-back buffer entries, because they have already left the cache and an MSHR
may be sourced from them. It waits for them like the other operations.

Scrub
~~~~~

When scrubbing is enabled and ``SCRUB_INTERVAL`` is not zero, ``cf_maint`` sends
one scrub pass every ``SCRUB_INTERVAL`` cycles. Passes walk the slot rows in
order of set and then slot, and wrap around. The pass reads the back pointers at
T1 and gives ``cf_data`` one scrub command, which reads slot k of every powered
region of the set, checks it and writes a corrected sub-block back before
``cf_data`` takes its next command. A correction can therefore never land after
a younger write to the same slot. Only owned slots are checked and counted,
because unowned slots hold whatever the RAM held after reset.

At T3 the scrub pass names the owner of each owned slot. The back pointer of the
slot gives the super-tag and line index, the tag row gives the tag and the
line's state, and the command carries the tag, the line index and a clean flag
per region. An uncorrectable error in a slot whose owner was clean requests the
ECC invalidation of that line, naming the set, the slot and every failing
region of the same owner, as a failing read would. The pass checks the line
against the tag state of its own T3, so a line that was written (and is now
dirty) or replaced in the meantime is left alone. Once the line is dropped the
slot is unowned, later scrub passes skip it and the error is counted once. A
dirty owner keeps its bad sub-block, and every scrub pass over it counts the
error again until a full write replaces the line or a clean writes it back.

Every scrub pass issues its command, also for a row with no owned slot (the
command then enables no region), and ``cf_maint`` sends the next pass only
after ``cf_data`` has checked the row of the previous one. At most one scrub
command is therefore outstanding, which the ECC queue bound needs. On an idle
slice the check comes five cycles after the grant and the next grant one cycle
later, so scrub passes are at least six cycles apart, whatever
``SCRUB_INTERVAL`` holds.

A clean of a dirty line with a bad sub-block writes the data as decoded back to
memory and leaves the line clean, bad sub-block included. From then on the line
is treated as a clean line: the next read answers SLVERR and asks for its
invalidation, or the scrubber does, and the access after that reads the
decoded data from memory with OKAY. The error log and the interrupt are the only
record, as for a poisoned line that is written back.

Power-down
----------

Regions 1 to 3 can be powered down. Region 0 always stays on. A write to
``POWER_CTRL`` starts a sequence that first powers up the regions being
released and then powers down the newly requested ones. A request written while
a sequence is busy is taken when the sequence ends.

Powering down a set of regions works as follows:

1. The regions stop taking allocations at once.
2. After any maintenance operation in progress, a walk passes every super-tag
   and evicts each line that owns a slot in the regions. Dirty lines are
   written back. Installs after step 1 never use the regions, and an install
   of a line that the walk removed places it as a new line, so the regions are
   empty when the walk ends.
3. The write-back buffer drains until every entry and tracker present at the
   end of the walk has received its B. ``cf_maint`` then takes the number of
   entries in the data command queue, less one that leaves in that cycle, and
   counts them down as they leave the queue for ``cf_data``. An entry whose
   victim reads leave one by one counts when its last command leaves. The last
   of them reaches the region RAMs in the access stage of ``cf_data`` one
   cycle after it leaves, and a scrub command writes its corrected codeword
   two cycles after that. ``pd_req_o`` rises one cycle later, four cycles
   after the last counted command left the queue. Every command queued before the walk's last pass left T3
   has then been executed, so a read of a region that is about to lose power
   can no longer be waiting. The wait is bounded by the queue depth, whatever
   traffic follows.
4. ``pd_req_o`` of each region is raised, and the region counts as powered down
   when its synchronized acknowledge is high.

Powering up lowers ``pd_req_o`` and waits for the synchronized acknowledge to
fall before the region takes allocations again. Traffic continues throughout.
While fewer than four regions are allocatable, raw lines cannot be installed and
are served from memory. The scrubber skips powered-down regions.

Partitions and quotas
---------------------

Every request carries a 2-bit partition on AxUSER. A line takes the partition of
the request that installs it from a miss, or of a full write that finds it
absent. Hits keep the line's partition. Each partition has a quota in
sub-blocks (``QUOTA0`` to ``QUOTA3``) and an occupancy, the number of sub-blocks
its lines own. Occupancy changes at T3 whenever a pass writes the set, by the
sizes of every line placed, replaced, evicted or dropped. The passes that can
change it are installs, invalidations and clean-and-invalidations, region
eviction walks and ECC invalidations.

An install of n sub-blocks for partition p, replacing its own old size s, is at
quota when occupancy(p) - s + n > quota(p). At quota:

* free slots other than the line's own old slots are not used
* per-region victims are chosen only among lines of partition p
* the super-block victim is the cold group's member that frees the most
  sub-blocks among those whose valid lines all belong to partition p. If the
  cold group has none, the line is not installed.

Occupancy never grows at quota, because each victim frees at least one slot in each region it stands
for. A quota written below the current occupancy evicts nothing, and the
partition only stops growing. A pass uses the quota and occupancy that it sees in its last cycle in T2.

Super-block prefetcher
----------------------

A demand miss to one line of a super-block is a strong hint that its
neighbours follow, and the super-tag that the miss installs has room for all
four lines. ``cf_prefetch`` fetches the missing lines of that super-block from
memory and installs them clean. It never crosses a super-block, so it never
crosses a page, and it never changes what a request observes at the ports:
data, responses, write-backs and line sizes are those of a slice without it.
Its only visible effects are hit latency, downstream read traffic, occupancy
and its own counters. The unit is disabled at reset.

Trigger
~~~~~~~

A read or partial-write pass whose T3 outcome is a new MSHR entry with source
memory sends one trigger to ``cf_prefetch``: the demand line address, its
partition and the mask of lines that T3 saw valid in the super-tag (zero on a
super-tag miss). There is at most one trigger per cycle. Joins of an existing
entry, installs, full writes, maintenance, scrub and prefetch passes never
trigger. A trigger is taken only while the unit is enabled and the bit of its
partition is set in ``PF_CTRL``.

Candidates, queue and degree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The candidates are the lines of the super-block that are not valid, are not
the demand line, and are allowed by the current degree:

* degree 2 takes every such line
* degree 1 takes only the next line after the demand line within the
  super-block, wrapping from line 3 to line 0
* degree 0 takes the degree 1 candidate of one trigger in 16, counted over the
  triggers taken, so that accuracy can still be measured.

The unit queues up to 8 super-blocks, each with a line mask, its partition and
its demand line. A trigger for a super-block that is already queued ORs its
candidates into that entry. A trigger with candidates that finds the queue full
is dropped and counted as dropped. The oldest entry issues first, and its lines
in order from the line after the demand line, wrapping, so a sequential stream
gets its next line first. An entry is freed when its mask is empty.

Path into the pipeline
~~~~~~~~~~~~~~~~~~~~~~

A prefetch is one line. It enters the ingress request queue through the read
insert port as a request kind of its own, in a cycle in which no AR handshake
and no maintenance request uses that port, and only while:

* at least 8 queue entries are free
* fewer than 4 prefetches are queued
* at least 9 MSHR credits are free, so demand misses keep a quarter of the
  entries and at most 4 prefetches can hold a credit below that line.

A queued prefetch has no ID and no return slot. It needs one credit to leave
the queue like a read, and obeys the busy-line hold, the offer register and the
order behind older entries of its line. It never counts as an older entry of
its line, in the eligibility rule or in the bypass check, so a demand request
never waits for one. The demand goes first and the prefetch is then dropped at
T3 (PF1 in the design review).

While ``INIT_DONE`` is low, or while a maintenance operation, a partition or
whole-slice walk, a flush or a power-down sequence is active, the unit inserts
nothing and empties its queue. Prefetches already in the ingress queue or the
tag pipeline finish like any request.

T3 of a prefetch pass
~~~~~~~~~~~~~~~~~~~~~

A prefetch pass writes no array row and takes no write-back buffer entry. At T3
it is dropped when its line is valid, has an MSHR entry, or has any write-back
buffer entry or write tracker. A dropped pass counts as dropped and returns its
credit from a register in the cycle after it leaves T3, because the write-back
buffer lookup is made at T3 and must not reach the ingress pick (PF3).
Otherwise the pass allocates an MSHR entry with source memory, no target and
the prefetch flag set, and counts as issued.

Demand reads and writes that meet that entry join it exactly as they join any
entry. The first join clears the flag and counts as a late prefetch.

Fill and install
~~~~~~~~~~~~~~~~

A prefetch fill follows the fast path or the normal close and hand-off by the
usual rules, and returns nothing upstream unless a target joined. The flag at
hand-off decides the install (PF2):

* An entry whose flag is still set installs clean, in the partition of its
  trigger, with the line's prefetched bit set. It leaves the LRU bits unchanged
  unless it allocates the super-tag.
* An entry that a demand joined installs like any other fill: dirty if a write
  merged, LRU updated, prefetched bit clear.

A failed prefetch fill with no target installs nothing, answers nothing, writes
no error log, raises no interrupt and counts as failed. If a target joined, the
rules of `Failed fills`_ apply.

Usefulness and throttle
~~~~~~~~~~~~~~~~~~~~~~~

Each line state of the super-tag carries a prefetched bit. A demand read or
write hit on a line with the bit set clears it with a tag-row write at T3 and
counts as useful. A full write that finds the line valid with the bit set
counts as useful too, and its install clears the bit. A line that leaves with
the bit set (victim line, super-block victim, any invalidation, region
eviction) counts as useless, one count per line. Tag and back-pointer reads stay
at one per pass. The tag-row write of a first demand hit is the only new array
activity.

The unit counts useful events, late prefetches included, over windows of 64
issued prefetches. At the end of a window it sets the degree to 0 when the
window's useful events are fewer than ``PF_CTRL.LOW``, and raises it by one, up
to ``PF_CTRL.MAX_DEGREE``, when they are at least ``PF_CTRL.HIGH``. Otherwise
the degree is kept. A single poor window drops the degree straight to 0, so a
useless stream stops prefetching after one window rather than several (PF4).
Setting ``PF_CTRL.ENABLE`` starts the unit at the maximum degree with an empty
window.

Compressibility-aware bypass and insertion
------------------------------------------

A raw line costs four sub-blocks, four times a line that compresses to one.
When such a line is not reused, installing it can evict up to four lines or a
whole super-block that would have been reused, writes four region rows and can
cause dirty write-backs. The aware insertion policy keeps these lines out of
the cache when installing them would evict something, and inserts them at low
priority when they fit in free space. Set dueling decides in each slice whether
the policy helps the present traffic. Only clean fills from memory are ever
bypassed, and memory then holds the line's data, so every decision below is a
performance choice and none can make a request see other data.

Candidates
~~~~~~~~~~

A candidate is an install that meets all of the following:

* it is the fill of an MSHR entry whose source was memory, into which no write
  merged, that was not poisoned and whose fill did not fail (reads joined or
  none, prefetch fills included). ``cf_mshr`` sets ``clean_fill`` in the line
  it hands to ``cf_comp``, and the install carries it to the tag pipeline
* its compressed size is at least ``BYPASS_CTRL.MIN_SIZE`` (1 to 4 sub-blocks,
  4 at reset, so only raw lines), and no more than the number of allocatable
  regions
* its line is not valid in the set at T2.

A line larger than the allocatable regions can be placed by neither policy, so
it is not a candidate, counts nowhere and is not installed, as before.

Fills sourced from the write-back buffer are never candidates, because after a
write-back error the installed copy is the only good one (BY3). Full writes,
merged and poisoned fills, refetches of partial-write hits (source cache),
rewrites, invalidations and scrub passes are never candidates either.

A candidate needs a victim when its install would evict a line or a
super-block, for any of three reasons:

* fewer allocatable regions have a free slot than its size
* its super-block has no super-tag in the set and no super-tag is free
* its partition is at quota.

Policies
~~~~~~~~

Under the normal policy every install behaves as in the sections above. Under
the aware policy a candidate that needs a victim is bypassed, except that every
32nd such candidate in the slice is installed. A candidate installed under the
aware policy, with or without a victim, is inserted at low priority: it leaves
the LRU bits unchanged, even when it allocates its super-tag, and writes no LRU
row. Everything that is not a candidate is installed as usual under both
policies.

A slice-wide 5-bit install count decides the every-32nd rule. It advances when
a candidate that needs a victim moves from T2 into T3 under the aware policy,
so a pass held in T2 by the interlock advances it once. The candidate that
moves while the count holds 31 (its value before that move) is installed, and
the count wraps to 0. The count is
cleared at reset and while the mode is off, and the clear wins over an advance
in the same cycle. After a write of the aware or the dueling mode from mode off,
the 32nd candidate that needs a victim under the aware policy is the first one
installed.

Decision at T2
~~~~~~~~~~~~~~

The decision is made at T2 from the set state that the pass leaves T2 with,
the same state that the write-back bound uses. The free-region count and the
super-tag result give the victim need without quota, and the quota check
selects last between that need and "needs a victim". The policy of the set,
the install count and the registered mode and minimum size complete it.
``BYPASS_CTRL`` changes at the end of the APB access cycle of the write. A pass
uses the mode and minimum size of its last cycle in T2, so every pass that
enters T2 after the write uses the new values, and a pass held in T2 across
the write may use either.

The outcome is registered into T3 with the pass, as two bits: bypass and low
priority. A bypassed pass has a bound of zero. T3 never rechecks the decision,
even when its allocatable regions differ from those of T2, because either
outcome is correct. No late path of T3 gains a gate: the bypass bit masks the
row, LRU, command and write-back requests of the pass where they are formed
from T3 registers, and the low-priority bit masks the LRU write.

Bypass
~~~~~~

A bypassed install needs no room in the command queue or the write-back
buffer, so it leaves T3 in its first cycle, with no tag, back-pointer or
LRU row write, no data command, no write-back, no occupancy change and no
prefetched bit. It sends ``install_done`` with no data due, so the compressor
frees its entry, and it leaves the tracker as every install does when it
leaves T3. The fill's reads were answered before the install, at the walk or
on the fast path, so nothing changes upstream. The next request to the line
misses and reads memory, which holds the same data. A bypassed prefetch fill
whose prefetch flag was still set at hand-off counts as a useless prefetch. A
prefetch entry that a demand joined installs as a demand fill and has already
counted as late, so its bypass is not counted again.

A bypassed install writes no row and changes no occupancy, so it releases the
pass behind it like a read miss: a pass of its own set in T2 follows it into
T3 without a bubble, and so does an install of any set. The interlock reads
the registered bypass bit, not an outcome of T3.

Set dueling
~~~~~~~~~~~

Each policy has ``Cfg.LeaderSets`` leader sets (L, a power of two, 32 at full
size and 4 at 16 and 64 sets), which always use their own policy. The other sets are
followers. Let the set index s have W = log2(Sets) bits and let K = log2(L),
with 2K no more than W. The top K bits of s are the constituency c and the low
W - K bits are the offset o. Set s is

* a normal leader when o equals c zero-extended to W - K bits
* an aware leader when o equals the bitwise complement of that value
* a follower otherwise.

Each constituency of Sets / L sets therefore holds one leader of each kind.
A stream of sets at a stride of 2^j meets leaders of both kinds for j up to 5 at
full size and up to 2 at 64 sets. A larger power-of-two stride meets only one
kind. At full size
(W = 11, K = 5) the normal leaders are {c, 0, c} and the aware leaders
{c, 1, ~c}. The reduced configurations are these:

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 29 29

   * - configuration
     - sets
     - L
     - normal leaders
     - aware leaders
   * - gate-level build and layout
     - 64
     - 4
     - 0, 17, 34, 51
     - 15, 30, 45, 60
   * - top-level testbench (``CfTestCfg``)
     - 16
     - 4
     - 0, 5, 10, 15
     - 3, 6, 9, 12
   * - formal
     - 2
     - 1
     - 0
     - 1

At 16 and 64 sets half or more of the sets are followers. The formal
configuration has no follower, and its proofs do not need one. Elaboration
fails when 2K exceeds W.

The selector is a saturating counter of K + 4 bits (9 at full size, 6 at 64
sets) whose midpoint is 2^(K+3) (256 at full size, 32 at 64 sets), which is
also its reset value. It is 6 bits wide with midpoint 32 at 16 sets as well. ``cf_mshr`` reports every downstream read
that an MSHR entry hands to the read queue of ``cf_axim``, with its line
address. In dueling mode the selector counts up by one for a read whose set is
a normal leader and down by one for a read whose set is an aware leader, unless
the entry is a prefetch entry that no demand has joined when the read is
handed over. A demand that joins in the cycle of the hand-over has not joined
yet, so that read does not count. The refetch of a partial-write hit whose old copy had an
uncorrectable error counts like any other read (BY4). Installs and maintenance
never count. ``cf_mshr`` registers its report, so the selector takes a read
in the cycle after its hand-over, under the mode of that cycle, and a decision
at T2 sees the reads handed over at least two cycles earlier. The read queue
issues in order, so the selector sees the reads in the order of their AR
handshakes. A read that waits in the queue when the mode is written may
therefore count under the old mode. The follower sets use the aware policy
while the selector is above its midpoint. With the prefetcher disabled and no
prefetch entry in flight every downstream read counts, so the selector can be
predicted exactly from the AR addresses, provided that the mode is written only
while no downstream read is outstanding.

In mode off every set uses the normal policy and the selector is held at its
midpoint. In aware mode every set uses the aware policy and the selector holds
its value. Dueling mode starts from the value held.

SRAM activity
~~~~~~~~~~~~~

A bypassed install reads the tags and back pointers once, as every pass does,
and enables no array for writing. A low-priority insertion writes its tag and
back-pointer rows and its data as usual but no LRU row.

AXI5 atomics executed at the slice
----------------------------------

A far atomic performed in the slice saves the fabric a line migration and
memory a read-modify-write round trip, which is what shared counters, locks and
reference counts want. The upstream port takes the AXI5 atomic extension
(``s_axi_awatop_i``). The slice performs AtomicStore, AtomicLoad, AtomicSwap
and AtomicCompare on its own copy of the line, which it fetches with an
ordinary fill when the line is not cached, and never sends an atomic
downstream. The interface note gives the transactions bit-exact (`Atomic
transactions` there). Below is how the slice carries them out.

Acceptance and checks
~~~~~~~~~~~~~~~~~~~~~

``cf_ingress`` decodes AWATOP with the other AW fields. The checks of the legal
atomic forms join the AW field checks, and their outcome is a registered data
bit of the write slot and queue entry, as for every write, so no check reaches
a ready or an enable. An AW needs a write slot, a queue entry and a return slot
free, and an AR needs two return slots free. Both readies come from registers
alone and do not look at AWATOP. An atomic with AWATOP[5] set takes the lowest
free return slot and an AR the highest, so both fit in the same cycle.

The atomic's return slot is linked into the read order list of its ID at the AW
handshake, and its write slot into the B order list as for any write. The read
order list links two slots in a cycle: when an AR and an atomic with R of the
same ID arrive together, the atomic's slot is linked first and the AR's slot
behind it (AT4). An illegal atomic is an illegal write: its W beats are taken
and dropped, and its B is SLVERR. If AWATOP[5] is set, its return slot is
marked illegal with the number of R beats that the interface note gives (AT2),
and it answers SLVERR beats like an illegal read.

The atomic's fields (type, operation, endianness, size and offset) are kept
with its write slot and read out with its data. A legal atomic enters the
request queue as a partial write with the atomic bit and its return slot, and
obeys every hold rule of a write. Against requests to the same line it is a
write.

Tag pipeline pass
~~~~~~~~~~~~~~~~~

An atomic's pass is a partial write at T3. It joins the line's MSHR entry, or
allocates one with source cache (hit), write-back buffer or memory, and needs
one MSHR credit. It differs from a partial write only in that T3 sends no B
for it, and that its MSHR target carries the atomic bit. For the prefetcher's
trigger and first-hit rule, the bypass candidate rule, the hit and miss
counters and the SRAM activity check it is a partial write.

Execution in the walk
~~~~~~~~~~~~~~~~~~~~~

The walk executes an atomic target in its place among the entry's targets. Like
a write target it reads its write slot, which brings the operand line and the
atomic fields. In the cycle the data arrives the walker:

* hands the line as it stands and the operand line to ``cf_mshr_atomic``
* writes the line as it stands, which holds the old value, to the atomic's
  return slot for the three types with R
* reports the completion (write slot and response) to ``cf_ingress``, which
  marks the B of that slot as ready. This port is taken in the same cycle as a
  T3 acknowledge, since the B order table sets one bit for each.

``cf_mshr_atomic`` is a fixed pipeline of two register stages. The first
selects the location and operand lanes by offset and size, swaps bytes for big
endian and registers the operand and old value as 64-bit numbers (32 bytes for
AtomicCompare). The second computes the sum, the logic operations, the signed
and unsigned comparisons and the compare match, and merges the result into the
line, so the adder and the comparators have a cycle of their own.

If the atomic is not the entry's last target, the walker reads the next target's
write slot while the arithmetic runs and gives the next atomic the result line
straight from ``cf_mshr_atomic``, so the next target sees the result without
waiting for the line register. A plain write in that place merges into the
result in the same way, and chained atomics complete two cycles apart. If it is
the last target, was performed and the fill did not fail, the walker leaves the
entry to a hand-off register behind ``cf_mshr_atomic`` and takes the next entry
at once. A walk whose only target is an atomic thus holds the walker for three
cycles (start, target and write slot read, data), and the next walk overlaps the
arithmetic (AT1). The hand-off register takes the result, offers the line to
``cf_comp`` as dirty, with the entry's poison flag, and frees the entry and
returns its credit when ``cf_comp`` accepts it. Until then the entry stays valid
and closing, so ingress holds its line as during any walk, and the entry cannot
be chosen for a walk again, because its complete bit was cleared when its walk
was chosen. An entry whose atomic was not performed (failed fill, poisoned line)
ends in the walker as before, so a failed fill is never installed and a poisoned
line keeps its poison.

Two entries can be freed in one cycle, one by the walker and one by the
hand-off register, so ``cf_mshr`` returns up to two credits a cycle. A fast
fill reaches ``cf_comp`` through the walker as one line, so the second input of
``cf_comp`` is taken a line at a time, and the hand-off register wins over the
walker there.

If the return port is busy in the cycle the data arrives, the walker keeps the
old line on the port and copies the half of the write data that holds the
outbound window, and it starts the arithmetic and reports the completion in the
cycle the port takes the line. The hand-off register is the output register of
the arithmetic, which keeps a handed-over line until ``cf_comp`` takes it. While
it holds one, the walker feeds no atomic and keeps the data as when the return
port is busy, so the return and the completion wait too. The walker decides
this from registers alone, which keeps the ready of ``cf_comp`` off the end of
the walk. For AtomicCompare the first stage registers the byte-by-byte equality
of the line and the write data, with the half of the write data that holds the
swap value, and the second stage reduces the equality over the location and
writes the swap value on a match. The arithmetic and the hand-off register are
placed in ``cf_mshr_handoff``.

An entry with an atomic target has a write target, so it never takes the fast
path, its fill is never a clean fill and so never a bypass candidate, and it is
installed dirty once an atomic is performed, even when the atomic wrote
nothing.

Errors
~~~~~~

* A failed fill (error on either beat) answers every atomic of the entry
  SLVERR on R and B. The atomic has no effect, and its bytes are not merged into
  the partial line that carries the entry's plain writes to memory. An entry
  whose write targets are all atomics sends no partial line.
* A partial-write hit on a clean line whose cached copy has an uncorrectable
  error refetches the line from memory, and an atomic target does the same and
  is performed on the new copy.
* On a poisoned line (dirty, uncorrectable) the atomic is not performed. It
  answers SLVERR on R and B, and the line keeps its data and its poison.

``cf_mshr`` counts each completion in ``CNT_ATOMIC`` (performed, compare
mismatch included) or ``CNT_ATOMIC_ERROR`` (answered SLVERR). Illegal atomics
count in ``CNT_ILLEGAL`` alone.

Budgets
~~~~~~~

Idle atomic on a cached line, cycle 0 being the AW handshake and the W beat
offered from cycle 1: the W beat completes the write slot at cycle 1, the
request passes T0 at 3 and T3 at 6 as a partial-write hit, the old line is in
the MSHR line buffer at about 8 (four cycles later for a compressed line, which
goes through the decompressor), the walk runs from about 11 to 13, B leaves at
about 15 and the R beat at 16 to 17. A compressed line gives B at about 19 and
R at 20 to 21. The targets are 20 and 24, so the margin is three to four
cycles.

Contended counter (16 IDs, one location, the line compressed to one
sub-block after the first add): the pass of one atomic leaves T3 before the
next request to the line can be granted, so each entry collects the atomics
that reach T3 before its old line arrives, about two. The entry's walk, its
install and the next entry's read of the line take about 31 cycles, so one
atomic completes about every 15.5 cycles against the target of one per 16. The
margin is small, which is why the walker overlaps a chained atomic's write slot
read with the arithmetic.

Random atomics on different lines each need their own walk. At three walker
cycles per atomic-only entry the walker carries one atomic per three cycles,
above the target of one per four. Each atomic also takes two tag pipeline
passes (the partial-write hit and the install) and one compressor slot, within
their rates.

Reset
-----

``rst_ni`` is asserted asynchronously and released synchronously through
``cf_reset_sync``, which has two flops. The internal reset is released at the
second rising edge of ``clk_i`` at which ``rst_ni`` is high. Every flop of the
slice uses the internal reset, and its recovery and removal are timed. Each
region's acknowledge ``pd_ack_i[r]`` passes a two-flop ``cf_sync``, reset to
zero, before it reaches the sequencer.

Reset clears all control state and abandons every outstanding transaction on
both ports, so the fabric and the memory controller must be reset with the
slice. The slice has one clock domain, and no part of it can be reset alone.

After reset, ``cf_tagpipe`` clears the tags, back pointers and LRU bits of one
set per cycle and then reports initialization done. Ingress keeps AWREADY and
ARREADY low until then. The APB port is served from the first cycle after the
internal reset is released. The data RAMs are not cleared. Nothing reads an
unowned slot except the scrubber, which ignores it. After reset ``pd_req_o`` is
zero, and a region takes allocations only once its synchronized acknowledge is
low.

Rules settled in the implementation
-----------------------------------

The rules below were left open above and were fixed while the units were built.
The tests hold the design to them.

Tag pipeline and allocation:

* Slot s of a set is region s / 16, slot s mod 16. A back pointer holds a valid
  bit, the super-tag index and the line index. An invalid line is stored as all
  zeros, and a super-tag is free when none of its lines is valid.
* T0 is the handshake cycle itself, so ``busy`` lists the operations in T1, T2,
  the holding queue and T3 and in the cycle after T3. Walk and scrub passes
  show no line.
* A pass in T2 is held one cycle when the pass leaving T3 is of the same set
  and may write its rows (every pass but a read that misses or joins an MSHR
  entry, a partial write that does not hit a prefetched line, a prefetch
  pass and a bypassed install), or can change occupancy while the pass in T2
  is an install and the pass leaving is not a bypassed install, because
  quotas are checked at T2. A pass uses the quota and occupancy of its last cycle in
  T2, so a quota write applies to passes that leave T2 from the cycle after
  the register is written.
* The cold group is the four super-tags chosen by the root LRU bit and the bit
  below it. The super-block victim is the member that frees the most sub-blocks,
  the lowest index on a tie. A free super-tag is taken at the lowest index. The
  victim line of a region is the lowest slot owned by a cold-group line, or else
  the lowest slot, and never the line being placed.
* A line whose size is unchanged is rewritten in place only while every region
  it holds can still take allocations. Otherwise it is handled as a size change,
  so a region under power-down never receives new data.
* The new dirty bit of an install is its own dirty bit or that of the line it
  replaces. A line keeps the partition it was installed with.
* The victim need of a bypass candidate for lack of free slots is taken from
  the back-pointer row at T2. A region counts when it is allocatable in that
  cycle and holds a slot whose back pointer is not valid.
* A bypassed install has no data command, so it leaves T3 in its first cycle
  even when the command queue is full.
* ``install_done`` is sent when the install leaves T3. When a data command of
  the install still reads the compressor entry, the entry is freed by the
  release of ``cf_data`` in the cycle that it takes that command from the head
  of the command queue, and the data path may read the entry in that same
  cycle.

Ingress:

* The ingress withdraws an offer only while an MSHR entry of its line has its
  closing bit set. The request port therefore has no stability rule, and the
  tag pipeline never waits on a stale request.
* Full writes sent to the compressor and maintenance requests take no MSHR
  credit. Reads and partial writes take one.
* A write slot stays allocated until its B has been sent, so a write slot names
  exactly one unacknowledged write.
* WREADY stays low until the write's AW has been accepted. R bursts of
  different IDs are never interleaved.
* A queued prefetch waits for every demand request of its line, also one
  accepted after it, so the demand is offered first. A prefetch that is already
  in the offer register when such a request arrives can still be taken in the
  next cycle, and is not kept there after that.
* While a prefetch is in the offer register, no other entry of its line is
  picked, because the pick assumes the offer is taken. A prefetch is never
  loaded through the bypass.
* The free entries, the prefetches queued and the credits that decide whether
  a prefetch is taken are counted from registers. A returned prefetch credit
  counts from the cycle after it arrives, like the other returns.

Miss path:

* The fill fast path is taken only for a memory fill with read targets alone,
  no error on either beat, and no operation on its line in the tag pipeline at
  the last beat. The entry is freed once the compressor has taken the line and
  the last read has been answered. A fast fill starts only while the walker is
  idle, so a walk that ends in the same cycle holds the beat for one cycle.
* One walker serves the MSHRs, so at most one entry is freed per cycle. A walk
  of n targets takes about n + 2 cycles, and a normal walk starts at the
  earliest three cycles after the closing bit is set.
* A memory read of an MSHR passes three registers in turn: the pick register,
  the write-back buffer lookup and the request offered to the read queue. The
  round-robin over the entries that need a read, leaving out the entries held
  in any of the three, loads the pick register when it is empty or its entry
  moves on to the lookup. A lookup that hits drops the entry, which is picked
  again later. An entry that needs a read cannot close, be freed or change its
  line, so a waiting pick is still valid when it moves on. The pick register
  adds one cycle between allocation and the downstream AR.
* A strobed partial line from a failed fill never merges into an unissued
  entry. It waits until the line has no unissued entry, takes an entry of its
  own, and is issued only after the B of the line's busy tracker.
* The write-back buffer issues first the entries that an MSHR or a partial line
  waits on, then entries past the age bound, then the oldest entry while
  draining. The age counts cycles from allocation and saturates.
* A miss forwards from the buffer only when the line's unissued entry holds a
  full line. Otherwise the MSHR waits until the line has no entry and no
  tracker, that is, for the B of every write of the line, and reads memory.
* Downstream reads and writes use AxLEN 1, AxSIZE 5, INCR, AxCACHE 0011 and
  AxPROT 000. The read ID is the MSHR index and the write ID the tracker index.
* A prefetch entry is allocated with an empty target list, and its fill counts
  in ``CNT_FILL`` like any other downstream read. A demand that is already in
  the tag pipeline can still join it after its last beat, so the error of a
  failed prefetch fill is not logged at the beat. It is logged when the walk of
  the entry is chosen, and only if a demand has joined by then. Otherwise
  ``pf_failed`` is pulsed in the cycle after that choice. A late log that falls
  in the same cycle as a logged beat error is not sent, because the error log
  keeps one error of a cycle and both raise ``FILL_ERROR``.

Data path:

* The data path reserves, at the command handshake, the cycles in which a
  command will use the return port, the MSHR and buffer outputs and the
  decompressor input, and holds a command whose cycles are taken. A compressed
  read takes the decompressor input for one cycle, so compressed reads for the
  MSHRs and the write-back buffer can follow each other in every cycle. A
  compressed read for a return slot takes the return port for two cycles.
* A scrub pass reads, checks and writes back its slot row before the next
  command is taken. An uncorrectable error found by the scrubber is counted and
  logged with the set in the address, once per scrub command.
* An uncorrectable error or a malformed stream on a clean line read for a return
  slot or an MSHR asks for one invalidation pass, and so does each clean owner
  of a failing slot in a scrub row. A raw read and a decompressed read can
  both ask in the same cycle, and both requests are queued.
* The ECC invalidation pass compares the named slots with the line's own slots
  as a subset. A request from a read names all of the line's slots, and a
  request from the scrubber names slot k in its failing regions.
* The compressor takes seven cycles from its input handshake to the install
  header. The decompressor gives words 0 to 7 three cycles after its input
  handshake, and words 8 to 15 together with the whole line one cycle later.

Power:

* One power sequence first powers up the regions released, then evicts and
  powers down the regions newly requested off, and reports done once.

Prefetcher:

* A trigger is taken when the unit is enabled, not quiet and its partition bit
  is set in the cycle in which it arrives. Its candidates are found in the next
  cycle with the degree of that cycle, and it is lost if the unit is quiet or
  disabled by then.
* The degree 0 sample is every sixteenth taken trigger counted from the cycle
  in which ``PF_CTRL.ENABLE`` was set, that is the 16th, the 32nd and so on.
* The queue is full when all 8 entries were held at the start of the cycle, so
  a trigger is dropped even when the oldest entry leaves in that cycle. A line
  that a merge adds in the cycle in which the same line leaves for the ingress
  is not queued again.
* The request to the ingress comes from a register and is withdrawn when the
  unit becomes quiet or disabled. At most one line is inserted per cycle.
* Issued, useful and late events enter the window in the cycle after their
  pulse. ``PF_STATUS.DEGREE`` reads 0 while the unit is disabled, and a
  ``MAX_DEGREE`` below the degree in use lowers it in the next cycle.
