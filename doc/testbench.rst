Top-level testbench
===================

``tb_cf_top`` runs four slices at 16 sets behind an address interleaver. An AXI4
master and an APB master drive them, and each slice has its own memory model.
Monitors on the upstream ports feed the transaction-level reference model in
``cf_tb_pkg``, which keeps every version of every line, so that each read and
each downstream write is checked against the data that its line held. Probes
bound into the RAM wrappers count the enables of every array, and the probes of
the tag and back-pointer arrays keep a shadow of the rows written through the
array write ports.

Builds
------

Every test of ``dv/tests/tests.list`` runs in the simulator from unknown
values. Verilator inlines each task into every process that calls it, and the
testbench runs each test in a process of its own, so a Verilator build grows
with the tests it holds. One that held every test made 350 MB of C++ and took
36 minutes on eight cores. The Verilator build therefore takes
``dv/top/tb_cf_top_cover.f``, which defines ``CF_TB_COVERAGE_BUILD`` and holds
only the tests registered with ``CF_TB_COVER_TEST``. The same tests also run in
the simulator with ``cf_slice`` started from random two-state values. The test
list names this file list for them, and ``dv/tests/simulator_only.list`` gives
the reason for every other one.

We chose these 49 runs from the coverage of a Verilator run of every 16-set
test. Fifteen of them take every line, branch and covergroup bin that the whole
list takes. The rest add the random profiles, the measured targets at 16 sets
and one test of each feature, so that a fault that shows only in Verilator's
scheduling or two-state start still meets every unit. A new test joins them
when it takes a point that they miss.

Ownership invariant
-------------------

Once the reset walk has ended, every set written through the array write ports
is checked in the cycle after the write:

* every valid line owns exactly as many slots as its size, zero lines none
* the slots of a line lie in distinct regions
* no slot is owned by a line whose valid bit is clear.

A slot holds one back pointer, so it never has two owners, and owned plus free
slots are 64 by construction. The testbench decodes a tag row as eight
super-tags, super-tag 0 lowest, each with its four line states below the
tag. The width of a line state is taken from the tag pipeline's own type, so
the prefetched bit widens the decode without a change here. This layout is
not part of the interface, and a wrong decode shows up as a broken invariant
on the first install, not as a miscount.

SRAM activity
-------------

At the end of every top-level test the enables counted by the RAM probes of
each slice are compared with the work that the slice was given since its
initialization ended:

* Every set-indexed array of the tagpipe is read once per pass, counted from
  the request, install, maintenance and scrub handshakes at T0.
* The data regions are written once per sub-block of every install, by the
  reference size of the installed line (four for a poisoned line), and once per
  single-bit error that a scrub command corrects in an owned slot.
* The data regions are read once per sub-block of every line read, by the
  reference size of the line as last installed, and once per owned slot that
  a scrub command checks, taken from the command's region mask.

An install that leaves T3 without a data command has placed a zero line when
the model holds the line as zeros, and otherwise has left the line out. A line
read takes its size from its command in two cases, and the log gives how many
did (a few percent in the random profiles):

* its install has not yet been checked against the reference
* it comes within 200 cycles of an install of its line without a data command,
  because that install changes the size when it leaves T3, while a read
  queued ahead of it may still wait in the command queue.

The enables of a command come a few cycles after it, and a scrub can still be
running when a test ends, so the enables of the commands of the last eight
cycles may be missing at the check. A netlist run has no probes and skips the
check.

Event counters in the random profiles
-------------------------------------

The profiles (``test_rand_*``) compare all fourteen counters of every slice
exactly, and none only as a bound. With the prefetcher on they also compare
its six counters (see `Prefetcher`_), and they always compare the two bypass
counters (see `Compressibility-aware bypass`_). They read them through APB at
the end, after a whole-slice clean, and
at a few points inside the profile where the traffic has been stopped. Before
each reading the downstream channels of every slice must have shown no valid
for 64 cycles, so that no event is still on its way to a counter. The window
starts at the end of initialization or at the last reset.

The reference model cannot time which requests meet an open MSHR entry, or
which lines an install chooses as victims. For these counters the slice monitor
counts the event where it shows on the wiring between the units, and checks
each one against the model's view of the line when it happens.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - counter
     - expected count
   * - ``CNT_READ_HIT``
     - Read commands of the data path whose sink is a return slot. Only a read
       hit sends one, and a zero line sends one without regions.
   * - ``CNT_READ_MISS``
     - MSHR requests that allocate an entry for a read.
   * - ``CNT_WRITE_HIT``
     - MSHR allocations for a partial write with the cache as source, and
       installs of full writes whose line the tag shadow holds when the install
       leaves T3.
   * - ``CNT_WRITE_MISS``
     - The other MSHR allocations for a partial write, and installs of full
       writes whose line the tag shadow does not hold.
   * - ``CNT_MSHR_MERGE``
     - MSHR requests that join an entry, for reads and writes.
   * - ``CNT_FORWARD``
     - MSHR allocations whose source is the write-back buffer.
   * - ``CNT_EVICTION``
     - Valid lines that leave the tag shadow in the row write of an install,
       which comes in the cycle after the install leaves T3. The install's own
       older copy, dropped when the new one cannot be placed, is not counted.
       Lines removed by maintenance, power-down or ECC invalidation leave in
       the row writes of other passes.
   * - ``CNT_FILL``, ``CNT_WRITE_BACK``
     - AR and AW handshakes on the downstream port.
   * - ``CNT_DOWN_READ_ERROR``, ``CNT_DOWN_WRITE_ERROR``
     - Downstream reads with an error beat, and B with an error.
   * - ``CNT_ILLEGAL``
     - Upstream requests that break the request rules of the interface note.
   * - ``CNT_ECC_CORR``, ``CNT_ECC_UNCORR``
     - Each planted bit flip is kept per data RAM word until the word is
       written. A line read counts once by its worst sub-block, and a scrub
       pass counts once over the slots that the back-pointer shadow shows as
       owned. A poisoned install counts as an uncorrectable word.

A full write is told from an MSHR hand-off by the acknowledge flag of its
install. The tag shadow is current when a pass leaves T3, because a pass of
the same set leaves at least two cycles after the one before it and rows are
written one cycle after the leave.

The monitor checks every counted event as it happens:

* A read miss, a forward and a partial write that does not read the cache find
  their line absent from the tag shadow, and a partial write that reads the
  cache finds it present.
* A merge names an entry that was allocated for its line and has not yet
  handed its line to the compressor or its failed fill to the write-back
  buffer. No line has two open entries. An entry whose fill failed with only
  read targets is freed without a hand-off, so the monitor closes it when its
  line allocates a new entry, and a merge into it in between is not caught.
* A forward names the youngest write-back buffer entry of its line, which
  holds a whole line that has not been issued (see below), and comes with the
  forward request for the same entry pair. The forwarded data equals a
  version of the line in the model.
* At each comparison, hits, misses and merges of reads add up to the legal
  reads accepted, and those of writes to the legal writes. Full-write installs
  equal the full writes sent to the compressor, and forwarded lines equal the
  forwarding allocations.

A read hit is not checked against the tag shadow, because its command can
leave the command queue after a later pass of the set has changed the tags.
Its command must still match the placement of the line's last install.

``test_counter_events`` compares all fourteen counters exactly after each step
of a directed sequence, where the interface note fixes every outcome.

Atomics
-------

The manager's ``atomic`` task queues one AW with its AWATOP and AWLEN + 1 W
beats that all carry the same 32-byte data, with every strobe set unless the
caller passes others. Plain writes and reads send AWATOP 0. The interleaver
routes an atomic's AW and W like any write, and its R beats take the same
merge as read beats, which keeps the order of each slice and holds a burst of
SLVERR beats together until RLAST. The slice monitors do not see AWATOP and
AWLOCK, so the manager leaves them in ``up_awatop`` and ``up_awlock`` of
``cf_tb_pkg``, where ``on_aw`` reads them at the handshake.

An atomic is a write in the model. A legal one takes the next version of its
line at its AW, as a plain write does, and that version is made when its W
beat arrives, by functions of the model's own that follow the interface note
byte by byte (lanes, endianness, size, operation and the compare window). An
atomic with AWATOP[5] set also enters the read order of its ID at the AW, ahead
of an AR of the same ID accepted in that cycle. Its R beat must carry RLAST
and the half of the line at A[5] of the version before the atomic. Later
reads, installs and write-backs are judged against the versions that include
it, so where and when the slice runs the atomic changes no expected value.

The outcome of a legal atomic is fixed in three ways:

* On a line whose reads are expected OKAY the atomic must answer OKAY on R and
  B.
* A test can fix the outcome of a line's atomics with ``set_atomic_mode``, for
  example SLVERR on a poisoned line or on the first fill of a line with a
  planted fill error.
* On any other line either answer is taken, R and B must agree, and the first
  SLVERR takes the atomic's effect back and rebuilds the later versions of the
  line without it.

A read of such a line that answers OKAY after the atomic's AW but before the
atomic's first response is judged as if the atomic had been performed. In the
profiles nothing else waits on an atomic's ID, so its B leaves within a few
cycles of its walk, well before a refetch could answer a later read.

An illegal atomic or a reserved AWATOP must answer SLVERR on B, and, with
AWATOP[5] set, the number of SLVERR beats with zero data that the interface
note gives. It changes no version.

The model counts the atomics answered OKAY and those answered SLVERR after
dispatch per slice at their B. The random profiles compare ``CNT_ATOMIC`` and
``CNT_ATOMIC_ERROR`` with these counts exactly, at the same points and over the
same window as the other counters. The cover module judges an AW by its plain
fields alone, so the comparison of ``CNT_ILLEGAL`` and of the write outcomes
moves each atomic that the model judges otherwise to its right side.

The atomic profiles keep the AXI5 rule for IDs. Atomics use IDs 64 to 79, each
with at most one atomic outstanding, and plain traffic uses IDs 0 to 15. About
6% of the atomics are illegal or reserved, and a quarter of the legal ones
carry random strobes, which the slice must ignore.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - traffic
   * - ``test_random_atomics``
     - 1,500 requests on three sets of every slice, 40% atomics, prefetcher and
       bypass off, with a counter comparison half way.
   * - ``test_random_atomics_hot``
     - 2,000 requests on six hot lines per slice and raw fillers, half of them
       atomics from sixteen IDs, with bursts of downstream AW stalls.
   * - ``test_random_atomics_prefetch_bypass``
     - 1,500 requests on fresh super-blocks and on a capacity window with an
       aware leader, 35% atomics in all four partitions, prefetcher on and
       bypass dueling.
   * - ``test_random_atomics_errors``
     - Six rounds of three cases and hot traffic. An atomic is the first
       request to a fresh line whose fill fails and must answer SLVERR, and
       other atomics, a partial write and a read follow it. An atomic on a
       cleaned line with a double bit flip must be performed on a new copy.
       An atomic on a dirty line with a double bit flip (poisoned) must
       answer SLVERR, and the line keeps its data until a full write.

Atomic checks on the wiring
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice monitor follows every atomic of its slice from its AW to its last
response with its own decode of AWATOP, AWLOCK and the AW fields, and does not
use the model's. An atomic pass at T0 is matched to the oldest legal atomic of
its line that has not yet been dispatched, which gives the atomic its write slot
and return slot. The monitor then checks:

* An atomic pass is a ``TpWrite`` of a legal atomic, so an illegal atomic never
  reaches the tag pipeline.
* At T3 the atomic's MSHR request is a write of its line with the return slot of
  its pass, and no write acknowledge comes for its write slot. Every other
  write that leaves T3 with an MSHR request, and every full-write install that
  leaves T3, is acknowledged in that cycle with its own slot.
* The walker reads the write slot only after T3. The slot returns the type, size
  and offset of the atomic, for AtomicStore and AtomicLoad also its operation
  and endianness, and the W beat in the operand lanes (the whole outbound window
  for AtomicCompare).
* With AWATOP[5] set, the return slot is written exactly once, before or with
  the completion, and the completion carries the error of that write. An
  AtomicStore has no return slot write in its completion cycle. The atomic owns
  its slot until a younger read or atomic shows the same return slot at T0,
  because the slot is free again once its beat has been issued to the R output
  queue, which can be long before the R handshake under backpressure. Writes to
  the slot after that belong to the new owner.
* Every dispatched atomic gets exactly one completion, after its write slot was
  read. A completion that names a write slot with no atomic pass fails, which
  covers every plain write.
* A completion on an entry whose fill failed has the error bit. A completion
  with the error bit needs a failed fill, or cache or forwarded data with an
  error, in its entry.
* The B of a legal atomic comes after its completion and carries SLVERR exactly
  when the completion has the error bit. Its R beat has RLAST and the response
  of the return slot write and, when OKAY, the half of that line at A[5].
* An illegal atomic answers SLVERR on B and, with AWATOP[5] set, the number of
  SLVERR beats with zero data that the interface note gives.
* An entry sourced from the cache that holds an atomic sends no downstream AR
  unless the cached copy came with an uncorrectable error, so an atomic on a
  line that was cached when its pass reached T3 reads nothing from memory.
* The hand-off of an entry with a performed atomic is dirty, and a failed fill
  whose write targets were all atomics sends no partial line.

The SRAM activity check is unchanged. It counts passes, data commands and
installs where they show on the wiring, and there an atomic's pass is a
partial-write hit or miss and its line an ordinary install.

The values that an atomic writes and returns are judged by the model. The
monitor does not know the return slot of an AtomicStore, so a stray write there
is caught only in its completion cycle. Write slot reads are taken to return in
request order. A legal atomic whose B comes without a completion fails, and one
that never gets its B is left to the drain wait and the watchdog.

Two faults planted at the slice wiring of a copy of the tree were caught in the
simulator: a T3 acknowledge delayed by one cycle, in
``test_partial_write_hit``, and the completion error inverted on its way to the
ingress, in ``test_atomic_types_raw``. At the end of a run each monitor prints
how many atomics it followed and how many completions it saw.

The cover points of ``cf_tb_cover`` for atomics are listed below. Type, size,
operation and endianness are sampled for performed atomics, that is legal ones
answered OKAY, and the operation and endianness for AtomicStore and AtomicLoad
alone. A compare that does not match is told at the port from the old value in
the R beat and the compare value in the W beat. The event counts of the cover
module still judge an atomic's AW by its plain-write fields, as the counter
comparisons of the random profiles expect. Which of these bins the tests hit
has not yet been measured in a Verilator run.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - covergroup
     - bins
   * - ``atomic_kind_cg``
     - Store, Load, Swap, Compare, and AWSIZE 0 to 5.
   * - ``atomic_op_cg``
     - The eight operations, little and big endian.
   * - ``atomic_source_cg``
     - Source of the entry at T3: memory, write-back buffer, cache, or joined
       an existing entry.
   * - ``atomic_outcome_cg``
     - Performed and written, compare mismatch, error after dispatch, illegal.
   * - ``atomic_illegal_cg``
     - Reserved AWATOP, AWLEN not 0, AWLOCK set, size, alignment and burst,
       each counted by the first rule broken in that order.
   * - ``atomic_walk_cg``
     - Two completions in one MSHR entry between its allocation and the next.
   * - ``atomic_with_read_cg``
     - An AR and an atomic with AWATOP[5] set of one ID accepted in one cycle.

Prefetcher
----------

The even seeds of every random profile (``_s2`` and ``_s4``) turn the
prefetcher on with ``prefetch_setup`` at a maximum degree of 2 for all four
partitions, at the start and again after every reset episode, and the odd
seeds leave it off. ``_s2`` keeps the reset thresholds (``LOW`` 8, ``HIGH``
32), so the throttle acts. ``_s4`` sets both thresholds to zero, so the degree
stays at 2. ``test_random_pf`` runs ``test_random`` at seed 2 with the
prefetcher on and compares all counters at its end. Each of these tests
checks that ``PF_STATUS`` reads 2 right after the enable, and fails when no
prefetch was issued in the whole run. With the prefetcher on, the read error
episode also plants one error on each other line of its fresh super-blocks,
so that their prefetch fills fail with no target.

A prefetch must change no read, no write-back and no line size, so the
reference model stays the judge of all of them and no check is relaxed. The
monitor adds these checks on the slice wiring:

* A ``TpPrefetch`` request at T0 carries a credit. Its super-block has had a
  demand allocation with source memory in the same partition since the last
  reset, so a prefetch never leaves the super-block of a trigger.
* A prefetch MSHR request allocates, reads memory, is not a write and is
  clean. It finds its line absent from the tag shadow, with no other open
  entry, no write-back buffer entry that is not dropped and no busy tracker.
* A hand-off carries the prefetch bit exactly when its entry was allocated by
  a prefetch and no request has joined it, and then the partition of the
  allocation. A failed prefetch fill with no join is neither handed to the
  compressor nor sent as a partial line.
* An install carries the bit of its hand-off, and a full write never has it.
  A prefetch install is clean, not poisoned and in the partition of its
  hand-off, and its line must be absent from the tag shadow when it leaves
  T3.
* The cycle after a prefetch pass leaves T3 has no write to any array of the
  tag pipeline.

A prefetch never answers upstream. The model already fails an R or B that no
open request is waiting for, and any data that is not the version of the line
that the request saw.

Prefetched lines
~~~~~~~~~~~~~~~~

The model marks a line as prefetched when an install with the prefetch bit
leaves T3. The mark is not read from the tag rows. It ends at the first
demand hit, at a non-prefetch install of the line, or when the tag shadow
sees the line leave. Demand hits are taken from the wiring:

* a read command of the data path whose sink is a return slot
* an MSHR allocation of a partial write with the cache as source
* an install of a full write that leaves T3 while the tag shadow holds the
  line.

The first read or partial-write hit on a marked line must bring exactly one
tag-row write in which that line keeps its tag, valid bit and size and
changes other state bits, and in which no other line changes. A full write
needs no such write, because its own install clears the bit. The command of a
read hit can reach the data path before or after that row write, so each side
waits for the other. A row write of this kind on a marked line without a hit,
or a hit without one, fails at every counter comparison and, when older than
200 cycles, at the end of every test. A marked line that leaves after its row
write and before its read command is still counted as useful and not as
useless.

SRAM activity of prefetches
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A prefetch install is checked like every other install, so it writes exactly
the reference size of its line in the data regions. The log gives the
sub-blocks that prefetch installs wrote and the tag-row writes of first hits.
A prefetch fill can still be on its way to its install when the upstream port
goes idle. Every test therefore waits, before the activity check, until no
prefetch entry waits for its fill and the wiring has shown no prefetch for 64
cycles.

Prefetch counters
~~~~~~~~~~~~~~~~~

The six counters are compared at the same points as the others and over the
same window. The prefetcher's own queue is not on the wiring that the monitor
watches, so one counter is only bounded, and two have a case that the wiring
cannot decide.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - counter
     - check
     - expected count
   * - ``PF_ISSUED``
     - exact
     - MSHR allocations with the prefetch bit.
   * - ``PF_DROPPED``
     - bound
     - At least the prefetch passes granted at T0 less the issued ones, which
       are the passes dropped at T3. At most that plus one for every demand
       allocation with source memory, because only such a pass can send a
       trigger and a trigger lost to a full queue counts once.
   * - ``PF_USEFUL``
     - exact
     - First demand hits on marked lines.
   * - ``PF_LATE``
     - exact
     - First joins of an entry allocated by a prefetch.
   * - ``PF_USELESS``
     - bound
     - Marked lines that leave the tag shadow, plus up to one for each full
       write that hit a marked line and could not be placed, whose older copy
       leaves in the row write of the same install. The note does not say
       whether that copy still counts.
   * - ``PF_FAILED``
     - bound
     - Prefetch entries without a join whose fill ends with an error beat,
       less up to one for each of them that a request joins after that beat.
       The note does not fix whether such a late join still makes it a failed
       prefetch with no target.

A prefetch pass counts as none of the read and write hits and misses, so an
MSHR allocation with the prefetch bit is left out of ``CNT_READ_MISS``, and
the sums of hits, misses and merges still equal the requests accepted. The
other counters keep their rules, so a prefetch fill counts in ``CNT_FILL``
and the victims of a prefetch install in ``CNT_EVICTION``. ``PF_STATUS`` must
read a degree of at most 2 at every comparison.

Prefetcher targets
~~~~~~~~~~~~~~~~~~

The target tests watch the upstream and downstream ports of one slice. A
downstream read of a line that no demand read has asked for is counted as a
prefetch read, and every other downstream read as a demand miss. A demand
read finds its line when the line's last downstream AR came before the
demand's own AR.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - ``test_pf_sequential_stream``, ``test_pf_sequential_stream_slice3``
     - One ID reads 256 lines of the slice in address order, one read at a
       time, against a 60-cycle memory, first with the prefetcher off and then
       at degree 2 from an empty slice. At least 70% of the reads must find
       their line, and the mean latency from AR to the first R beat must fall
       by at least 40%. The first test runs on slice 0 and the second on slice
       3, whose two select bits are both set, so that every prefetch address
       must carry them back to memory.
   * - ``test_pf_sparse_throttle_s1``, ``test_pf_sparse_throttle_s2``
     - Random one-line reads, one line per super-block over a footprint of 16
       times the capacity, from four IDs with one read in flight each, at
       degree 2 with ``LOW`` at 8. With so few misses open every prefetch finds
       its credits. None of the prefetches can be used, so the first window
       of 64 issued prefetches must set the degree to 0, and no later window
       may raise it. A second process polls ``CNT_PF_ISSUED`` until it has
       risen by 64 and fails the test if that never happens within the 30,000
       cycles of traffic. From then on every read of ``PF_STATUS`` must give
       degree 0, and the prefetch reads must stay under 10% of the demand
       misses.

Compressibility-aware bypass
----------------------------

The monitor takes each decision from the bypass unit of the tag pipeline
through a probe bound into it (``move_o``, ``bypass_o``, ``low_priority_o``,
the three ``need_*_o`` reasons, ``aware_o`` and the two leader outputs). It
checks every decision against its own rules, which it computes from the slice
wiring, the tag and back-pointer shadows, the reference model and the
register writes it sees on APB. A move from T2 into T3 belongs to the next
install that leaves T3, because T3 holds one pass and the pass ahead of it
leaves no later than the cycle of the move.

Candidates
~~~~~~~~~~

The monitor records for every MSHR entry its source, whether a write
allocated or joined it and whether its fill failed. A hand-off must carry
``clean_fill`` exactly when the source was memory, no write merged, the fill
did not fail and the line is not poisoned. Its install must carry the same bit,
and a full write never has it. The install of a clean fill must also have the
reference size of the handed-off line.

An install is a candidate when it is a clean fill whose reference size is at
least ``MIN_SIZE`` and no more than the allocatable regions of its last T2
cycle, and whose line the tag shadow does not hold when it leaves T3. In modes
1 and 2 every candidate must have a decision, and in every mode a decision must
belong to a candidate.

The allocatable regions are taken from the slice wiring between ``cf_maint``
and the tag pipeline (``region_alloc``) in every cycle. For a decided install
the last T2 cycle is the cycle of its move. For one without a decision the
monitor knows only that the cycle lies between its T0 and its leave. When the
allocatable regions of that window give both answers, the install is an
uncertain candidate, which may have a decision or none, and a decision is then
checked like any other. The log gives the number of uncertain candidates. The
wiring is checked against the power handshake in turn: a region is never
allocatable while its ``pd_req`` or ``pd_ack`` is high. The converse is not
checked, because a ``POWER_CTRL`` write made while a sequence runs waits for
its end, and the walk of a power-down shows nothing on the handshake.

Decisions
~~~~~~~~~

Each decision is checked as follows:

* The leader outputs match the leader rule of the architecture note, which
  the testbench decodes on its own (sets 0, 5, 10 and 15 are normal leaders
  and sets 3, 6, 9 and 12 aware leaders at 16 sets).
* ``need_quota`` matches the partition's occupancy, summed from the tag
  shadow, plus the size against the last quota written, except within 4 cycles
  of a quota write.
* Below quota, ``need_free`` matches the regions with a free slot in the
  back-pointer shadow against the reference size, and ``need_tag`` matches the
  tag shadow, where a super-tag without a valid line is free. Only regions
  allocatable in the cycle of the move count as free. The quota check selects
  last, so at quota only the three reasons together are compared.
  ``need_free`` is checked only while no region is requested off and
  ``pd_req`` and ``pd_ack`` have been low for 8 cycles, because a power-down
  walk changes the back-pointer shadow while passes are in flight.
* ``aware`` matches the policy of the set: normal in mode 0, aware in mode 2,
  the leader's own policy for a leader in mode 1, and for a follower in mode 1
  the side of the midpoint on which the whole selector range lies (see below).
  Where the range spans the midpoint, the policy is not checked. The outcome
  below is always checked under the unit's policy, so that a wrong policy is
  reported once for each candidate and not again through the count.
* Under the aware policy a candidate that needs a victim is bypassed unless
  the testbench's own count of such candidates stands at 31, in which case it
  is placed at low priority and the count wraps. A candidate without a victim
  is placed at low priority. Under the normal policy neither bit is set. The
  count is cleared at reset and by a write of mode 0.

A decision within 4 cycles of a ``BYPASS_CTRL`` write may have used either
setting, so only the candidate rule is checked, under either minimum size, and
the count follows the unit.

After the leave of a bypassed install we check that no data is due, that no
write-back entry is allocated in the cycle of the leave, that no array of the
tag pipeline is written in the next cycle and that the tag shadow then lacks
the line. A read hit or a data write of the line fails until another install
of it leaves T3. A low-priority install must not write the LRU row in the
cycle after its leave. The log gives how many other placed installs did write
it, which shows that the LRU probe sees those writes.

The SRAM activity check needs no change for a bypassed install. It is an
install pass, so the tag and back-pointer arrays count its one read, and it
sends no data command, so no region write is expected.

Selector prediction
~~~~~~~~~~~~~~~~~~~

The testbench keeps the selector of each slice from the reads that
``cf_mshr`` reports to the tag pipeline (``read_issue_valid`` and
``read_issue_laddr`` in ``cf_slice``). A report comes one cycle after the
hand-over to the read queue, and the selector takes it at the end of that
cycle, so a decision at T2 in cycle d sees every report up to cycle d - 1. In
mode 1 a report of a normal leader counts up and one of an aware leader counts
down, both saturating at 0 and at 63. The prediction is held at the midpoint
32 in mode 0 and at reset, and kept in mode 2. With these the prediction is
exact, and a follower decision is checked against it.

A read counts under the mode of its hand-over cycle, but it reaches the
selector one cycle later. The interface note leaves open what a report does
when ``BYPASS_CTRL`` was written in its hand-over cycle, so such a report is
uncertain when either mode is 1 and the new mode is not 0. An uncertain read
moves only the end of the prediction range that it points to. A saturating
step is monotonic, so the range stays one interval. SELECTOR must lie in it,
AWARE is checked where the whole range lies on one side of the midpoint, and
the range must be one value while no uncertain read has been seen.

The reports are checked against the downstream AR handshakes, which leave the
read queue in hand-over order:

* A report names an open MSHR entry of its line whose read has had neither an
  AR nor a report. A report of a prefetch entry needs a join at least two
  cycles before it, that is, before the hand-over.
* Every report meets the next AR of its line, in order and with the entry as
  ARID. An AR of a line whose report still waits behind an older report
  fails, because the read left the queue out of order.
* An AR without a report must read a prefetch entry. Its hand-over came after
  that of the last reported read before it, so a join before that report
  would have made the read count, and fails.

With the prefetcher off the reports and the ARs are therefore the same
sequence.

``check_bypass_status()`` also compares ``BYPASS_CTRL`` with the value last
written, clamped as the interface note gives. Tests call it at points where no
transaction is open, and the random profiles call it at every counter
comparison.

Bypass counters
~~~~~~~~~~~~~~~

``CNT_BYPASS`` and ``CNT_LOW_PRIORITY`` are compared exactly at the same
points and over the same window as the other counters. The expected counts are
the decisions of the unit at the leave of their installs, after the checks
above, and a low-priority install counts only when it has placed its line. A
bypassed prefetch fill adds one to the expected ``CNT_PF_USELESS``.

Modes of the random profiles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mode of a profile run is (seed + k) mod 3, where k is 0 for
``test_rand_capacity``, 1 for ``test_rand_hot_lines``, 2 for
``test_rand_streaming`` and 3 for ``test_rand_everything``. ``MIN_SIZE`` is 4
at seed 1, 2 at seeds 2 and 5, 1 at seed 3 and 3 at seed 4. Each of the three
modes therefore runs with the prefetcher both on and off. The setting is
written at the start and again after every reset episode.
``test_rand_everything`` also moves to the next mode at every checkpoint, so
that dueling starts from a held value. A dueling capacity run takes a window
of sets with an aware leader and no normal one, so that its selector falls to
0, and the hot-lines profile, whose hot set is a normal leader, drives it to
the top.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - profile
     - seed 1
     - seed 2 (prefetcher on)
     - seed 3
     - seed 4 (prefetcher on)
   * - ``test_rand_capacity``
     - dueling
     - aware
     - off
     - dueling
   * - ``test_rand_hot_lines``
     - aware
     - off
     - dueling
     - aware
   * - ``test_rand_streaming``
     - off
     - dueling
     - aware
     - off
   * - ``test_rand_everything``
     - dueling, then in turn
     - aware, then in turn
     - off, then in turn
     - dueling, then in turn

``test_rand_capacity_s5`` (aware) and ``test_rand_streaming_s5`` (dueling) run
with the prefetcher off at a minimum size of 2.

The cover points of ``cf_tb_cover`` take each mode as written, each follower
policy and both ends of the selector as the unit reports them in mode 1, and
from the monitor's decisions a bypass, a low-priority install, a bypassed
prefetch fill, the 32nd candidate with a victim and each of the three victim
reasons.

What is not checked
~~~~~~~~~~~~~~~~~~~

* The unit's own count (``install_count_o``) and its selector output are not
  compared, because the note does not fix when they change. The selector is
  compared through ``BYPASS_STATUS``.
* ``need_free`` is not checked while a region is being powered down or up, and
  ``need_quota`` not right after a quota write.
* The every-32nd rule and the policy are checked only where the testbench
  knows the mode, that is outside the 4 cycles around a ``BYPASS_CTRL`` write.

Downstream writes and trackers
------------------------------

The monitor keeps a shadow of the write-back buffer of each slice from the
wiring between its units. An entry is queued from its allocation at the leave
of T3, or from the partial-line handshake, until the buffer reports its issue
with the entry and the tracker it takes. It is issued from then until the
downstream master takes its line, and sent from then until the B of its
tracker. A new entry of a line drops the line's queued entry. An issue report
may still name an entry that the shadow dropped up to two cycles before,
because the buffer writes T3's allocations a cycle after the leave, does not
drop an entry that it picks for issue in that cycle, and reports the issue a
cycle after its data read. The monitor checks:

* An issue takes a tracker below ``WbufTrackers`` that is not busy, while no
  tracker of its line is busy, and names a queued entry of its line. A
  dropped entry is never issued.
* The master takes the line of an issued entry with the tracker of its issue,
  and the AW that follows carries that tracker as AWID and the same line.
* An AWID is busy from its AW to its B and is not reused in between. A B
  names a busy AWID.
* An entry is not allocated again while it holds a queued or issued line.
* A forward names the youngest entry of its line, which must still be queued
  in the cycle of the forward request. A forward from an issued or sent entry
  fails.
* A line has at most one sent write, and no AW of a line is accepted while
  another write of it has no B.
* No AR of a line is accepted while the line has a queued entry, a busy
  tracker or a write without B.

The memory model checks the last two again on its own port. It can hold the B
of the whole slice (``mem_hold_b``) or only of chosen lines
(``mem_hold_b_line``), in which case other B pass the held ones, and it records
the writes outstanding, their maximum, and the cycles of the last complete
write, B and AR of every line. With no line held the B order is unchanged.
The gate-level build has no wiring to watch, so there only the port checks run.

``test_counter_events`` and ``test_writeback_error_forwarded_line`` forward a
line whose write-back is held at AW. Four full writes of partition 1 at a
quota of zero are sent first, so that they fill the master's write queue and
the buffer's output register and the line stays queued in its entry.

The tests of the trackers (``test_tracker_*``) hold the B of one line once its
write has been sent, that is once the memory model has its AW and both W
beats. Lines leave either by a full write of partition 1 at a quota of zero,
which is never placed and goes straight to the buffer, or by a
clean-and-invalidate by address. Each test prints how often its case was met
and fails below the count given.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - what it checks
   * - ``test_tracker_read_sent_line``
     - A read of the line is not answered and reads nothing downstream while
       the B is held. After the B it reads memory, its AR comes after the B,
       and no forward is counted.
   * - ``test_tracker_partial_write_sent_line``
     - A partial write of the line is acknowledged while the B is held, reads
       memory only after the B, and a clean then puts the merged line in
       memory.
   * - ``test_tracker_clean_waits_for_b``
     - ``MAINT_STATUS.DONE`` stays low while the B is held, for a clean that
       sends the line's write-back, for a clean that finds only the sent
       write of an evicted line, and for an evicted line written again while
       its first write has no B. The newer write-back must wait for that B,
       and memory holds it at DONE.
   * - ``test_tracker_writeback_error``
     - A B with SLVERR, released while three other writes keep their B held,
       is counted, logged with its line and raises ``WB_ERROR``. An evicted
       line then reads memory's old contents. A line that a clean left cached
       keeps its data, is not written back again while clean, and reaches
       memory after a new write.
   * - ``test_tracker_all_busy``
     - With every B held, exactly 16 writes are outstanding. At least eight
       later write-backs are allocated and read hits are answered meanwhile,
       and the data entries hold 16 lines at most. Everything drains once B
       resumes.
   * - ``test_tracker_reset_busy``
     - A reset with at least eight writes outstanding. A read and a write
       presented through the reset are accepted 18 to 23 edges after its
       release at 16 sets, as in ``test_first_access_after_init``, and later
       write-backs start from free trackers.

Write-back buffer offer
-----------------------

The offer tests watch slice 0 on the wiring between its units. A shadow marks a
data entry as held from the leave of T3 that takes it, or from the cycle in
which the partial-line port takes a line, until the buffer's busy output shows
it free. The port does not name its entry, so the shadow gives the partial line
the entry that turns busy with its line address and that no allocation holds.
A leave must take the lowest offered entries, no more than its limit or the
count offered, and never a held entry, and every entry taken must show busy
with its line within four cycles. A partial line must have been announced
with its line address in the cycle before it is presented, and its entry must
not be one that the offer listed in the cycle of the take. A partial line or a
T3 pass that waits 3,000 cycles fails the test, and every test ends with a
whole-slice clean and a comparison of memory with the model.

* ``test_wb_offer_queue_stalled_leave``: hits of lines of size two take the
  decompressor two cycles each and fill the command queue, so an install with
  write-backs stays in T3 for queue room alone. The reach counts are such a
  late leave and an install behind it that allocates within two cycles.
* ``test_wb_resv_part_last_free``: with B held the installs fill the buffer and
  wait, and a partial line arrives at a sweep of cycles in the drain. The reach
  counts are a partial line arriving, and one announced, in a cycle in which
  T3 takes every entry offered.
* ``test_wb_resv_part_same_entry``: the buffer is full and both a partial line
  and T3 wait while AW lets one entry free at a time. The reach count is a
  cycle with exactly one free entry that both want.
* ``test_wb_resv_withheld_return``: a leave whose bound exceeds its write-backs
  withholds the rest of its limit for one cycle. Every withheld entry must be
  offered again two cycles after the leave, and the reach count is a pass right
  behind that could not leave without them and takes them.
* ``test_wb_holds_below_high_mark``: four write-backs wait in the buffer for
  400 cycles while a downstream read is queued behind a stalled AR, the buffer
  is below ``WB_HIGH`` and more than eight entries are free. None may be
  written before the read leaves, and all four must be written after it.

Region power and busy bits
--------------------------

The tests of the busy bits keep the expected state from their own writes. A
``POWER_CTRL`` write that changes DOWN makes the power busy bits 1 until the
handshake of slice 0 has reached DOWN, and a GO makes the maintenance busy bits
1 until DONE. Every read of ``STATUS``, ``POWER_STATUS``, ``MAINT_STATUS`` or
``MAINT_CMD`` is checked against this state:

* A power busy bit read as 0 needs ``pd_req_o`` and ``pd_ack_i`` of regions 1
  to 3 equal to DOWN, and ``POWER_STATUS.OFF`` equal to DOWN.
* A maintenance busy bit read as 1 needs a GO whose DONE has not yet been read.
* Once a busy bit has read 0, no busy bit of the same kind may read 1 before the
  next change of DOWN or the next GO.

The APB master can chain reads with no idle cycle between them. A register
polled alone is then read every second cycle, so a busy bit that is low for two
cycles is always seen and one low for a single cycle about every second time.

The acknowledge of region 0 is set by the test (``power_ack_region0``), and
the acknowledge model drives bits 1 to 3 as before. The slice monitor ignores
bit 0 when it checks which regions are allocatable, as the slice does.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - what it checks
   * - ``test_power_ack_region0_high``
     - ``pd_ack_i`` is ``4'b0001`` from before the release of reset and DOWN
       stays 0. A line of every size hits after its write, region 0 takes
       installs, traffic over eight sets answers no SLVERR and matches the
       model, and ``POWER_STATUS`` and ``STATUS`` read 0 and 1 throughout.
   * - ``test_power_ack_region0_changes``
     - ``pd_ack_i[0]`` rises during traffic and falls again during later
       traffic, at no fixed phase of the clock. The checks are those above.
   * - ``test_status_maint_busy_before_init``
     - A whole-slice clean written at edge 4 after the release of reset.
       ``STATUS``, ``MAINT_STATUS`` and ``MAINT_CMD`` are read in turn until
       DONE, and some of the reads must fall before ``STATUS.INIT_DONE``.
   * - ``test_status_maint_busy_behind_power``
     - A whole-slice clean written 20 cycles into a power-down of regions 1 to
       3. Both kinds of busy bit are read in turn, and DONE must come after the
       power sequence has ended.
   * - ``test_power_busy_between_sequences``
     - DOWN ``4'b1110`` and, 100 cycles later, ``4'b1000``, in twenty rounds,
       the last four under traffic. ``POWER_STATUS`` is polled alone, and
       together with ``STATUS`` in two of the rounds under traffic. Regions 1
       and 2 must go down and come back once in every round.
   * - ``test_power_busy_random_pairs``
     - Thirty pairs of DOWN values 0 to 400 cycles apart, drawn from a seed of
       the test's own so that every simulator runs the same pairs. Half of them
       run under traffic.
   * - ``test_power_busy_during_init``
     - DOWN ``4'b1110`` written at edge 4 after the release of reset. Both
       power busy bits must read 1 before ``STATUS.INIT_DONE`` and until the
       regions are off.

Requests beside walks
---------------------

Partition, whole-slice and power-down walks share T0 with ingress, so a request
accepted during a walk must be answered long before the walk ends. The directed
tests run on slice 0. Each one fills every set with clean and dirty lines of
partitions 0 and 1, writes the GO or ``POWER_CTRL`` (region 1 off) and sends one
request with ID 96 twenty cycles after the access phase of that write. The end
of the operation is taken from ``irq_o``, and the walk passes are the
maintenance handshakes at T0. The model checks the data, and a test fails when:

* the first R beat or the B comes later than the bound below
* the answer comes after the walk's last pass was granted or after the
  operation ended
* a read hit fetches its line from memory
* the operation does not end, or ends with the wrong status.

A read hit waits at T0 for at most one walk pass, for one interlock bubble
behind a walk pass of its set, and in the command queue for the victim reads of
the four passes that can be ahead of it. With the 11-cycle target of a
compressed line this gives 29 cycles, and we use 32. A partial write is
acknowledged at T3 and a full write once its install passes T3, which is about
20 cycles with the compressor, so writes are held to 32 cycles as well. A miss
adds the memory latency (20 cycles), the downstream AR and the fill, for a bound
of 68. A walk at 16 sets has 256 passes, so a slice that held ingress for the
whole walk would answer these requests 245 cycles or more after them. After the
walk under test, each maintenance test runs the same operation again on the
idle slice with new dirty lines, which must meet 2 x (P + W) + 64 cycles.

The probes stream one-beat reads from 16 IDs, kept eight deep at the manager,
to zero lines and lines of one sub-block outside region 1, so every read hits
and T0 takes a request in about two cycles of three. A third probe streams
two-beat reads, which fill the R channel. Walk passes then take every second
grant, which doubles the pass term of the idle bound. A
whole-slice clean must end within 2 x (2P + W) + 64 cycles. A power-down must
also wait for the switch model, which acknowledges within 200 ns (64 cycles),
and for the synchronizer, so its bound is 67 cycles longer. Both probes also
require that some read accepted during the walk is answered before its last
pass and that no read goes downstream.

``test_rand_walks_under_traffic`` runs four slices with mixed hot, capacity and
random traffic from 16 IDs in all four partitions, 4,000 requests in all, while
one process starts walks on every slice back to back: partition and whole-slice
clean and clean-and-invalidate, a range clean over 1 MiB (a walk), a power
change, and a maintenance GO written while a power-down runs. Plain invalidate
is left out, because the model cannot follow dirty data that an invalidate
discards while writes run. A window opens at the first walk pass of a slice and
closes with its last. A window in which at least 8 reads were accepted must
answer at least one of them inside it, at least half of all such reads must be
answered inside their window, and at least 8 windows must count. The profile
ends with the counter comparison of the other profiles.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - test
     - walk and request
   * - ``test_walk_read_hit_partition_clean``
     - Clean of partition 1, two-beat read of a clean line of set 1.
   * - ``test_walk_read_hit_slice_clean``
     - Whole-slice clean, the same read.
   * - ``test_walk_read_hit_slice_invalidate``
     - Whole-slice invalidate after a clean, read of a line of set 12, which
       the walk reaches after the read.
   * - ``test_walk_read_hit_slice_clean_invalidate``
     - Whole-slice clean-and-invalidate, read of a line of set 12.
   * - ``test_walk_read_hit_power_down``
     - Region 1 powered down, read of a line outside region 1.
   * - ``test_walk_read_miss_partition_clean``, ``test_walk_read_miss_power_down``
     - Read of an absent line of set 1.
   * - ``test_walk_write_slice_clean``, ``test_walk_write_power_down``
     - A partial write of a cached line, then under a second walk a full write
       of an absent line.
   * - ``test_walk_slice_clean_saturating_hits``
     - Whole-slice clean under the read stream.
   * - ``test_walk_power_down_saturating_hits``
     - Region 1 powered down under the read stream.
   * - ``test_walk_power_down_saturating_line_reads``
     - Region 1 powered down under a stream of two-beat reads.
   * - ``*_64sets``
     - The partition clean read hit, the power-down read miss and the
       saturating clean at 64 sets (1,024 passes), built from
       ``dv/top/tb_cf_top_64.f``.
   * - ``test_rand_walks_under_traffic_s1``, ``_s2``
     - The random profile, with the prefetcher on at seed 2.

The walk of a power-down ends within about 2P cycles under each stream. The
sequence then waits only for the write-backs present at the end of the walk and
for the data commands queued at that point, so it ends within its bound while
the stream runs.

Operations under steady streams
-------------------------------

These tests keep one request stream running on slice 0 through a whole power
change or whole-slice walk, so that every wait of the operation meets traffic
that never pauses. Sets 0 to 31 (all 16 sets of the small build) are first
filled with sixteen lines each, of one or two sub-blocks, by full writes. The
stream runs for 200 cycles, and then ``POWER_CTRL`` (region 1 off, or back on)
or a whole-slice GO is written. The end is taken from ``irq_o``, with
``IRQ_ENABLE`` holding the one cause of the operation. A test fails when:

* the operation has not ended 1,000 cycles past its bound, after which the
  stream is stopped and the test reports how long the end then took
* it ends later than its bound
* at the end ``pd_req_o`` and ``pd_ack_i`` differ from the requested regions,
  ``POWER_STATUS`` is not the requested OFF with BUSY low, ``MAINT_STATUS`` is
  not DONE, or ``IRQ_STATUS`` lacks the cause
* no request was accepted between the write and the end
* the model finds a wrong read, response or memory line.

Under full traffic a walk takes up to about twice its idle time, so the bound
is twice the idle bound, 2 x (2 x (P + W) + 64) cycles after the access phase
of the write, with P = ``Sets`` x 16 walk passes and W the downstream writes
from the write to the end, those of the stream included. A power change adds
67 cycles for the switch model, which acknowledges within 200 ns (64 cycles),
and for the synchronizer. A power-up has no walk, so P and W are 0 and the
bound is 195 cycles. A power-down written 200 cycles after a whole-slice clean
counts both walks, 2 x (2 x (2P + W) + 128) + 67 cycles from the clean's GO,
and the clean must meet its own bound.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - stream
     - requests
   * - line reads
     - Two-beat reads of random filled lines from 16 IDs, a new AR whenever
       fewer than four wait at the manager. Lines of region 1 miss once the
       power-down walk has evicted them.
   * - dense hits
     - One- and two-beat reads in equal parts, from 16 IDs with eight waiting,
       of the filled lines outside region 1, so every read hits and reads the
       data RAMs.
   * - partial writes
     - Two-beat writes of zeros under four random byte strobes to the lines
       outside region 1, eight waiting.
   * - atomics
     - AtomicLoad ADD of one on eight bytes of those lines, eight waiting.
   * - dirty misses
     - Two-beat reads of new lines, four waiting, each followed by a partial
       write of its line, so that later fills evict dirty lines. The operation
       is written once 16 write-backs have been seen.
   * - full writes
     - Full writes of new lines of one or two sub-blocks, eight waiting, with
       the same start as the dirty misses.

The filled lines are cleaned before an invalidate or clean-and-invalidate.
Under an invalidate every line that the stream writes leaves the data checks of
the model, as the walk race tests do, because the walk may discard its dirty
data before or after any write. Reads of lines that were never written are
still checked.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - test
     - operation and stream
   * - ``test_power_stream_line_reads_full``
     - Region 1 powered down under line reads at 2,048 sets (P = 32,768), built
       from ``dv/top/tb_cf_top_full.f``.
   * - ``test_power_stream_dense_hits``, ``test_power_stream_dense_hits_64sets``
     - Region 1 powered down under dense hits at 16 and at 64 sets.
   * - ``test_power_stream_partial_writes``, ``_atomics``, ``_dirty_misses``,
       ``_full_writes``
     - Region 1 powered down under each write and miss stream.
   * - ``test_power_up_stream_dense_hits``
     - Region 1, powered down on the idle slice, powered up under dense hits.
   * - ``test_power_stream_settle_queued``
     - Region 1 powered down and up again under dense hits for up to 24 rounds,
       with memory answering write-backs 300 cycles late and 32 new lines
       written after each power-up (see below).
   * - ``test_power_stream_behind_clean_line_reads``, ``_dense_hits``
     - Region 1 powered down by a write 200 cycles after the GO of a whole-slice
       clean, under line reads or dense hits. ``irq_o`` shows MAINT_DONE
       first, which is then cleared and disabled.
   * - ``test_walk_stream_clean_*``, ``test_walk_stream_clean_invalidate_*``,
       ``test_walk_stream_invalidate_*``
     - A whole-slice walk under each of dense hits, partial writes, atomics,
       dirty misses and full writes.

``test_power_stream_settle_queued`` times the settle of the power-down with
entries still queued. While the walk waits for the late B of its last
write-backs, ingress has T0 to itself and the data command queue fills, so a
walk can end with entries left to count. The checks of ``cf_sva_walk`` time
each request (see ``dv/formal/README.rst``). The rounds stop once three walks
have ended with one to three entries left to count, and the test fails when 24
rounds give fewer. A full queue is not enough, because a count that steps the
wrong way wraps through zero after four entries as well. The first run took
seven rounds.

The invalidates under partial writes and under atomics are listed as known
failures. A pass of an invalidate walk waits until no write of its set is in
flight, and under these streams the walk took 20 to 30 cycles per pass at 16
sets, against about three under the other streams. It ends while the stream runs,
but five to seven times later than its bound.

The full-size build runs in the simulator alone (``simulator_only.list``),
because a Verilator build of the top-level testbench at that size would not fit
the time of CI. Its closing clean goes by range over the four filled
super-tags, since a whole-slice clean at 2,048 sets takes about 65,600 cycles.

Writes beside invalidate walks
------------------------------

While an invalidate goes by walk, a write that would go through an MSHR entry
may wait only while its set is at the walk's next pass or one of the two after
it. The tests of ``cf_tb_tests_walk_hold.svh`` measure that wait on slice 0
under three walks:

* ``MAINT_CMD`` = 0x80000021, partition 0, while every write is of partition 1
* ``MAINT_CMD`` = 0x80000031, the whole slice
* ``MAINT_CMD`` = 0x80000011, a range from 0 to the end of tag 63 of every set
  (1 MiB at 16 sets), which holds more lines of the slice than a walk has
  passes.

Before GO the slice holds dirty lines of partition 1 in walk passes 0 to 119 or
more, and eight dirty lines of partition 0, which lie outside the range in the
range case. A walk takes super-tag w of set s in pass w x Sets + s, and the pass
of every line is read from the tag shadow. The walk's position is the count of
maintenance handshakes at T0. An idle walk grants a pass per cycle and a write
reaches ingress about six cycles after it is issued, so writes are aimed six
passes or more ahead of the walk. P is the number of walk passes.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - requests and bounds
   * - ``test_walk_hold_partition_partial_atomic``, ``_slice_``, ``_range_``
     - Twenty cycles after the GO write, a two-beat partial write with 16
       strobes set to the first line at least six passes ahead, and an
       AtomicLoad ADD of 8 bytes (AWATOP 0x20, AWSIZE 3) to a line two passes
       further. Both B and the atomic's R beat must come within P / 2 cycles of
       their AW handshake and before the walk's last pass, and
       ``MAINT_STATUS.BUSY`` must still read 1 after them.
   * - ``test_walk_hold_partition_write_burst``, ``_slice_``, ``_range_``
     - Forty partial writes from eight IDs to lines two passes apart, each
       issued 1 to 24 passes ahead of its line (all at once for the partition
       walk), then a full write of an absent line from a ninth ID and a
       two-beat read of a clean line in the last round of the walk. The full
       write's B must come within P / 2 + 2 x 40 cycles of its issue to the
       manager, which sends AWs in order, and the read's first beat within the
       same bound of ARVALID, before the walk's last pass and without a
       downstream read.

After DONE, memory must hold every dirty line in scope as before GO, and every
line is read back. A line in scope must read as follows:

* with no request, as memory held it (M)
* with a partial write or the full write, as M or as M with the write
* with the atomic, as M with an old value from the dirty copy, or as M with the
  atomic and an old value from M.

The reference model judges the lines out of scope and the atomic's R beat on
them. Every touched line is then cleaned by address, and memory must match the
model and the values read back. Each test fails when it runs longer than
20,000 + 6P cycles, and when its build has another set count than its name.

The ``_64sets`` tests run the same cases from ``dv/top/tb_cf_top_64.f``, and
the ``_full`` tests from ``dv/top/tb_cf_top_full.f`` at 2,048 sets (32,768
passes). ``dv/tests/simulator_only.list`` names the full-size file list, so
``dv/run_tests.sh`` runs those tests in the simulator alone. A full-size test
takes about 40,000 cycles.

.. list-table:: Waits measured in the simulator at 16 sets (cycles)
   :header-rows: 1
   :widths: 40 30 30

   * - wait
     - hold to the walk's last pass
     - window of 8 sets
   * - partial write, AW to B
     - 254
     - 13
   * - atomic, AW to B and to R
     - 265 to 283, 267 to 285
     - 29 to 47, 31 to 49
   * - full write of the burst, issue to B
     - 254 to 318
     - 22 to 100
   * - read of the burst, ARVALID to the first beat
     - 11 to 260, a miss in scope
     - 11

Edges of the invalidate window
------------------------------

While an invalidate goes by walk, ingress holds the partial writes, atomics and
joining full writes of the set of the next pass and of the sets after it, and a
pass waits until the entries of its set that copied a dirty line have
installed. The window spans half the sets, at most 16 (``SetsWindow``, 8 at 16
sets and 16 at 64 sets). The ``test_walk_sets_*`` tests aim writes at the edges of that window
on slice 0 and judge every line by the reference outcomes. Each trial starts
from reset and fills every set with ten dirty lines (six at 64 sets), one per
super-tag, whose bytes outside the write differ from memory in both halves.
Three clean zero lines and three clean raw lines, read from memory, fill the
other super-tags, so no request during the walk needs a victim. The pass of a
line is its super-tag slot times the number of sets plus its set, taken from the
tag shadow, and every in-scope line must leave the tags within 40 cycles of that
pass (five cycles in the runs so far).

The tests take the walk passes, the requests and the installs from their T0
handshakes inside the slice, as the walk race tests do, and use them only to
aim the writes and to place them against the passes. The lead of a write is
the number of passes still to be granted before its line's pass when T0 grants
the write. Its set is held while it is the set of the next pass or one of the
``SetsWindow`` - 1 after, counted modulo the number of sets, and a pass of it is
left. The
window opens when the drains at the start of the walk end, which shows at no
port, so no set counts as held before the first pass. A test fails when:

* a line reads other than its allowed outcome. In scope that is memory's data
  with or without the write's bytes. The old value of an atomic comes from the
  dirty line when the atomic comes first and from memory otherwise. Out of
  scope the line keeps its dirty data with the write merged. Memory must be
  unchanged at DONE, and after the final clean it must equal what was read
* T0 grants a write of a held set in any cycle but the first two after the
  pass that brought the set into the window, or grants a write of the first
  ``SetsWindow`` sets in the cycle before the first pass. A full write counts when its line shows
  a T0 grant for each of its requests, because it then joined the entry
* a write granted ahead of its line's pass has its install granted after that
  pass
* a write that has its data and whose set is not held sees more than 20 other
  ingress requests granted (at T0 or to the compressor) before its own grant,
  counted from the cycle in which its set last left the window and never before
  the first pass, when the window's place is not known. The interface
  leaves the order of requests to different lines free, so only the
  round-robin pick of ingress bounds this wait, by one grant of each of the 16
  queue entries, with four more for the offer already made and the cycles the
  hold takes to follow the window
* such a write waits 32 cycles with its set not held in which ingress granted
  no request at all, counted over its free stretches and started again by any
  ingress grant. An eligible write is offered within two cycles, and T0 takes
  an ingress offer after at most one walk pass and the installs ahead of it.
  Trials with the compressor,
  fill or command queue loads leave this check and the one above out, because
  their credits and compressor stage can keep a write from being eligible
* the walk has other than ``Sets`` x 16 passes or does not complete.

Each test prints the grants against the lead, from more than ``SetsWindow`` + 5
passes ahead to more than 4 after, with the first two hold cycles counted apart. The
two sweeps also require at least 8 grants at each of ``SetsWindow`` + 3 to
``SetsWindow`` passes ahead, in the first two hold cycles at ``SetsWindow`` - 1
ahead, and at 1 and 2 passes after. A write issued while its set is held shows
up in the bins after its pass.

With a full write F or a read R after the write W, the outcome follows the
order in which the slice accepted the AW and AR of the line (a write first in a
shared cycle). The invalidate may fall before, between or after them, and the
read and the final line must agree with one such place. Behind a power
sequence the deferred walk can meet lines that the power-down walk wrote back,
and a merged raw line that cannot be installed with a region off goes to
memory, so a line there reads as memory holds it at DONE, or for the writes
issued at ``POWER_DONE`` as that memory with the write merged.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - walk and writes
   * - ``test_walk_sets_edges_idle``
     - Whole-slice invalidate with no other traffic, so a pass is granted in
       every free cycle. Every line gets a partial write or an atomic, issued
       ``SetsWindow`` to ``SetsWindow`` + 9 passes ahead of its pass. Four
       trials (three at 64 sets).
   * - ``test_walk_sets_edges_reads``
     - The same with one-beat reads of the zero lines, at most three open, so
       passes take turns with requests.
   * - ``test_walk_sets_wrap``
     - Writes to the last three and the first three sets only, across the
       wrap from one super-tag index to the next, with and without the reads.
       The last two trials run the scrubber with an interval of 1, whose
       passes take T0 between walk passes and must not move the window. At
       least one scrub pass must fall inside a walk.
   * - ``test_walk_sets_slow``
     - Writes ``SetsWindow`` - 1 to ``SetsWindow`` + 10 passes ahead under
       four loads in turn: full writes that
       rewrite the clean lines with their own data and keep the compressor
       busy, misses beside the lines of the next passes with memory latency
       60 and R gaps of one in two, two-beat reads of the raw lines with
       RREADY at 15% so that the data command queue fills, and all three. At
       least one pass must wait for the install of an entry of its line.
   * - ``test_walk_sets_scopes``
     - A range walk over six super-tags, which ends with the first half of the
       rounds, and a walk of partition 1, whose other rounds are in partition
       2, each with and without the reads.
   * - ``test_walk_sets_joins``
     - Partial writes, each followed within six cycles by a full write of the
       line, a read of it, or both.
   * - ``test_walk_sets_go``
     - Writes to the lines of sets 0 to 2 in the first two rounds and to a
       third of the other lines of the first round, issued from about 15
       cycles before the access phase of the GO write to 15 after. In the last
       trial misses to middle sets with memory latency 120 are open at the
       GO, so the start drains wait for them, and the writes are spread over
       60 cycles. Six trials (three at 64 sets).
   * - ``test_walk_sets_behind_power``
     - Region 1 powered down, and the GO of the invalidate written while
       ``POWER_STATUS.BUSY`` is 1. 24 writes issued one every eight cycles
       during the sequence must each have their B within 64 cycles of the
       AW. The ``Sets`` x 16 passes of the power-down walk must all come
       before ``POWER_DONE`` and the invalidate's passes after it. The first
       lines of sets 0 to 2 get their writes at ``POWER_DONE``.
   * - ``*_64sets``
     - Every test above at 64 sets, built from ``dv/top/tb_cf_top_64.f``.

A write that is offered in the cycle in which its set enters the window is
dropped from the offer register, and the pick's pointer has already moved past
it, so it waits for the pick to come round again. At 16 sets a set is free for
eight passes, which under the joins traffic carry about eight ingress grants
while up to fifteen other entries are eligible, so a write can wait through
several windows. In ``test_walk_sets_joins`` at seed 2 a partial write of set 1
waited 182 cycles from its W beat to its grant, through three such edges, with
at most ten other grants in any one stretch of its set outside the window. Each
test prints the longest wait of a write with its data and its set not held,
and the longest part of it after the last ingress grant (11 cycles in the
joins test at seed 2).

The two checks are weaker than a bound in cycles. A hold of set 1 for the whole
walk, planted in a copy of ``cf_ingress_queue``, fails
``test_walk_sets_edges_idle_s1`` and ``test_walk_sets_edges_reads_s1`` through
the second check and ``test_walk_sets_joins_64sets_s1`` through the first, but
passes ``test_walk_sets_joins_s2``, whose traffic at 16 sets gives no stretch
more than 20 grants and never leaves ingress quiet for long.

Every test is listed at seeds 1 and 2.

Deliberate test bugs
--------------------

Three checks of the offer tests are shown to catch a fault by deliberate test
bugs: no entry taken twice, withheld entries offered again, and the partial
line announced a cycle ahead. Each row of ``dv/tests/test_bugs.tsv`` gives a
file, a text of it and the text that replaces it, the test that holds the
check and the message that the check prints. ``dv/tests/run_test_bugs.sh``
plants each row in its own copy of ``rtl/``, ``dv/`` and ``include/`` and runs
the test there through ``dv/run_one.sh`` with ``TREE`` set to the copy, in the
simulator by default. A row is caught when the test fails and its log holds
the message. The bugs are never planted in the product, and the table is not
part of ``make test`` or ``make mutants``.

.. list-table:: Deliberate test bugs and their runs in the simulator
   :header-rows: 1
   :widths: 14 36 18 32

   * - bug
     - fault planted
     - test
     - result
   * - ``take_twice``
     - ``cf_wbuf`` drops the reserved partial-line entry from what its next
       offer holds back, so T3 is offered the entry that a partial line holds
       or has just taken.
     - ``test_wb_resv_part_same_entry``
     - Caught. A partial line took entry 1, which was offered to T3 in the
       take cycle (cycle 4,308). That check failed 14 times and the check of
       an entry taken by T3 while held 3 times, and 4 lines reached memory
       with wrong data. The buffer's own assertion on the reserved entry fired
       before the first of them.
   * - ``withheld_late``
     - In a cycle after an allocating leave, ``cf_wbuf`` holds back every
       entry that is neither offered nor valid, so the entries that a leave
       withheld come back a cycle late, or later while leaves follow each
       other.
     - ``test_wb_resv_withheld_return``
     - Caught. Entry 4, withheld in cycle 4,266, was not offered two cycles
       later, and 183 more errors of the same check followed. No other check
       and no assertion fired.
   * - ``unannounced``
     - The MSHR walker announces a partial line only in the cycle in which
       its walk starts, and not while it holds the line before presenting it.
     - ``test_wb_resv_part_last_free``
     - Caught. A partial line was presented without its announcement in the
       cycle before (cycle 1,176). The buffer's assertion then fired, and the
       partial line was never taken, so the hang check and the drain wait
       failed too.
   * - ``withheld_lost``
     - The hold of ``withheld_late`` in every cycle, so that a withheld entry
       is never offered again.
     - ``test_wb_resv_withheld_return``
     - Caught by the hang check alone (T3 waited 3,000 cycles for write-back
       entries). Every entry is lost while the test fills its sets, and the
       offer is already empty when the shadow starts in cycle 4,296, so no
       leave with a spare limit is left for the check of withheld entries to
       see.

Bypass targets
--------------

The targets of the compressibility-aware bypass run on slice 0 alone with the
prefetcher off. At the testbench's 16 sets with 4 leader sets per policy, the
normal leaders are sets 0, 5, 10 and 15 and the aware leaders sets 3, 6, 9 and
12, so half the sets are leaders and the selector has 6 bits (top value 63,
midpoint 32). Both tests first check the testbench's own leader decode against
the 64-set leaders that the interface note lists and against the full-size
pattern of the architecture note.

The targets are stated at 64 sets with 4 leader sets per policy, where an
eighth of the sets are leaders. ``dv/top/tb_cf_top_64.f`` builds the same
testbench with the slices at 64 sets (the size of the gate-level build), and
``test_bypass_target_mixed_64sets`` and ``test_bypass_target_phase_64sets`` run
the two tests there. At 64 sets the normal leaders are sets 0, 17, 34 and 51
and the aware leaders sets 15, 30, 45 and 60. The runs at 16 sets stay in the
list. The mixed traffic misses its dueling target there, because the 4 normal
leaders are a quarter of the sets.

We count downstream reads as the AR handshakes of the memory model and region
row writes as the write enables of the four data RAMs, taken from the RAM
probes. A read hits when no downstream AR of its line comes between its AR and
its last R beat.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - traffic and target
   * - ``test_bypass_target_mixed``
     - Sixteen IDs read a working set of 16 one-sub-block lines per set, one
       per super-block, in rounds, and 2 raw lines per set in every round, each
       in a new super-block and read once, shuffled among them. The slice is
       emptied and the traffic runs for 10 rounds in mode off, then dueling,
       then aware, and rounds 2 to 10 are measured. Dueling must make at least
       35% fewer downstream reads and 50% fewer region row writes than mode
       off, and aware mode at least 40% fewer downstream reads.
   * - ``test_bypass_target_phase``
     - The mixed traffic in dueling mode until ``BYPASS_STATUS`` reads a
       SELECTOR of 63, polled every 8 cycles during each round and failing
       after 60,000 cycles. Then 8 raw lines per set, as two whole
       super-blocks (half the cache), are read in 10 shuffled rounds. AWARE
       must read 0 after round 4 at the latest, and from round 8 on at least
       95% of the reads to follower sets must hit. The hit rates of both kinds
       of leader are printed beside it.
   * - ``*_dueling``
     - ``test_dr9_idle_hit_latency``, ``test_dr12_line_read_utilization``,
       both ``test_dr11`` tests, ``test_capacity_dense_super_blocks`` and
       ``test_pf_sequential_stream`` run unchanged after a write of
       ``BYPASS_CTRL.MODE`` = 1 to every slice, with their own targets and the
       SRAM activity check at their end.

The mixed test also checks its own counting in every mode. Reads alone cause no
write-back, so the region row writes must equal the downstream reads plus
three for every raw line read, less four for every bypass in ``CNT_BYPASS``.
In mode off it expects no bypass or low-priority insertion and a SELECTOR of
32.

The phase test uses whole super-blocks because the release victim choice
cannot hold a raw working set spread one line per super-block beside the stale
hot lines. Each miss evicts the member of the cold group that frees the most
sub-blocks, which is then mostly another raw line of the working set, and with
8 such lines per set only about 30% of the reads hit in every set, whatever the
mode.

The dueling targets were set for 64 sets, where 8 of 64 sets are leaders. At
16 sets the 4 normal leaders are a quarter of the sets and keep their share of
the misses of mode off in every mode, so the dueling mode cannot cut the
downstream reads of the mixed traffic by much more than three quarters of what
the aware mode cuts. The test measures 28% against its 35% and is listed as a
known failure. The aware mode cuts them by 43% in the simulator and 39% in
Verilator, whose shuffles differ, so its 40% has no margin either.
