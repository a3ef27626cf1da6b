Protocol models
===============

Same-line ordering across ingress, the tagpipe, the MSHRs, the write-back
buffer and memory is checked in two Murphi models before the hold logic,
cf_mshr and cf_wbuf are written. Both run at the smallest size at which
requests collide: one set that holds one line, two lines, two upstream IDs,
two MSHRs with two targets each, two write-back entries, two write trackers
and two cf_comp entries. Because the set holds one line, installing either
line evicts the other. Both models follow the write-back rules of the
architecture note: a pass takes all its write-back entries when it leaves T3,
a new write-back drops the line's unissued entry, victim data arrives after
the pass because the victim reads are queued behind it, and an issued write
leaves its entry and waits for its B in a tracker. Both also hold the ECC
invalidation pass and its request queue, the prefetch pass of
``cf_prefetch`` with its flagged MSHR entries and the prefetched bit, and the
install that the compressibility-aware policy bypasses. The message model also
holds the AXI5 atomics, which the walk of an MSHR entry performs.

The message model (``dv/protocol/cf_msg.m``) treats each unit as a state
machine that exchanges messages with the others in any order. The pipeline
model (``dv/protocol/cf_pipe.m``) runs T0 to T3 one clock cycle per step,
because the tagpipe reads the tracker and the set state in one cycle and
writes them in a later one.

Data
----

Data is kept as a version age per line. Age 0 is the newest accepted write
and age k is k writes older. Accepting a write ages every copy of its line,
in the cache, the MSHR line buffers and targets, cf_comp, the write-back
buffer, memory and the operations in flight. A partial write merged onto any
base other than the version just before it yields a corrupt value, which no
later write can repair. A full write replaces the line. An atomic is a partial
write whose walk also reads the line, so it must find exactly the version
before its own. Ages saturate at 3
in the message model and at 4 in the pipeline model, and both models assert
that a pending write or read never ages that far.

Message model
-------------

The model contains these parts:

- Upstream has two IDs with one request each. It sends reads, full writes,
  partial writes, and a partial write and read to one line accepted in the
  same cycle (write first) whose W beats arrive later.
- Ingress keeps requests in acceptance order and applies the four hold
  conditions and the MSHR credits. A full write goes to cf_comp, or as a merge
  through the tagpipe when its line has an MSHR.
- The tagpipe holds the operations in T0 to T3 as an ordered list. T3 is one
  atomic step. A pass with a write-back leaves only while the buffer offers a
  free entry, one fewer than are free while a partial line of cf_mshr waits.
- Each MSHR is sourced from memory, the write-back buffer or the cache, keeps
  its target list, closes, hands off and takes the fast path from the first R
  beat to the last. A failed fill answers its reads with SLVERR, writes its
  merged writes back strobed and installs nothing.
- cf_comp keeps its entries in order until their install passes T3. An
  install may be placed (evicting the other line) or not placed, which stands
  for size, region power and quota.
- The write-back buffer allocates at T3 and receives the data some time
  later, for victims, cleaned lines and installs that are not placed alike.
  Data of different entries may arrive in any order, which is more than the
  in-order data path allows. A new write-back drops the line's unissued
  entry. A dropped entry is never issued or forwarded. It is freed once its
  data has arrived and the write that replaced it has had its B, and it
  follows that write into its tracker when the write is issued.
- An entry is issued only while a tracker is free and no tracker of its line
  is busy. The issue frees the entry and moves the line into the tracker,
  which waits for B. A miss forwards only from the line's unissued entry
  (the youngest that is not dropped), if it holds a full line and has its
  data, so an issued write is never forwarded. A miss that finds no such
  entry reads memory once the line has no entry and no tracker left.
- The merged writes of a failed fill take an entry of their own once the
  line has no unissued entry and two entries are free, and wait for the B of
  any tracker of the line.
- Memory has AR, R, AW, W and B per MSHR and per tracker, each on its own ID,
  so responses reorder freely. Memory reads the line when it sends the first
  R beat and takes a write when it sends B. The tracker therefore keeps the
  data of its write in the model, while the RTL has handed it to the master.
- A prefetch of either line can be inserted into ingress at any time while
  no maintenance runs, which covers every trigger, candidate and degree. At
  most one prefetch is in ingress and T0 to T3. It has no ID, takes a credit
  like a read, waits behind older demand entries of its line and never
  counts as an older entry for them. At T3 it is dropped and returns its
  credit when its line is present, has an MSHR or has any write-back entry
  or tracker. Otherwise it allocates an MSHR that reads memory, with no
  target and the prefetch flag. The first demand join clears the flag.
- At hand-off an entry whose flag is still set installs clean with the
  prefetched bit, and every other fill installs as before, dirty if a write
  merged. A failed fill with no target installs nothing and writes nothing
  back. A demand hit clears the prefetched bit.
- An MSHR entry sourced from memory that no write joined and whose fill did
  not fail hands its line to cf_comp as a bypass candidate, prefetch fills
  included. At T3 a candidate install may leave without installing, whatever
  the set holds, which covers both policies, the set dueling, the install
  count and every reason for a victim. A bypassed install changes nothing in
  the set and takes no write-back entry, and its cf_comp entry is freed. The
  model asserts that a later read of the line, which misses, would get
  exactly the bypassed line from memory and the write-back buffer.
- Against every other request of its line an atomic is a write. It is
  accepted with its W beat, ages the line like a write, waits in ingress under the
  same rules and takes one credit. At T3 it joins the line's entry or
  allocates one from the cache, the write-back buffer or memory like a
  partial write, but T3 sends no B. Its target is walked in its place. The
  walk checks that the line as it stands, which the R beat returns, is
  exactly the last version accepted before the atomic, writes the atomic's
  own version and sends B. An AR accepted in the same cycle as an atomic to
  its line is ordered behind it.
- An entry whose last target is a performed atomic goes to the hand-off
  register, which holds one line. The entry stays valid and closing, so
  ingress holds its line, and it is not walked again. The register installs
  the line dirty when cf_comp has room and only then frees the entry and
  returns its credit. While the register is full the walker hands no other
  line over.
- A failed fill answers every atomic of its entry SLVERR on B and R. The
  atomic has no effect, so its version holds the bytes of the one before it,
  and the model renumbers every older copy of the line one version newer.
  The strobed partial line carries only the plain writes, and an entry whose
  write targets are all atomics writes nothing back and does not hold an
  entry of the buffer for a partial line.
- An error response on B leaves memory as it was and frees the tracker as
  if the write had succeeded, once per run. The interface note accepts that
  the write is lost to a later miss, so the data and order checks of a line
  stop after its write error. The bypass check above does not.
- Maintenance covers clean and clean-and-invalidate by address through the
  ingress hold, and a flush that drains the MSHR and cf_comp snapshot, walks
  the set and completes by the completion rule.
- One uncorrectable error per run is put into the cached line while it is
  clean. A read of the bad line answers SLVERR. A read or a scrub pass that
  finds it asks for an ECC invalidation, and so does a partial write hit,
  which then refetches the line through the write-back buffer lookup while
  the bad copy stays cached. Requests wait in a queue that must never be
  full when one arrives. While the queue holds a request, no ingress request
  enters T0. The invalidation enters T0 only while no pass of its line is in
  T0 to T3, and drops the line only if it is still present, clean and bad.
  A scrub pass enters T0 only while the line is bad, at most one at a time.

A message that its receiver does not expect is an assertion, for example an
install that meets an MSHR of its line, a merge that finds no MSHR, a fill
installed onto a present line, a maintenance operation that meets an MSHR or
an ECC request that finds the queue full.

The full model does not finish in five minutes, so ``make model`` runs it in
ten configurations that together cover every part. Two constants cut the
write-back buffer down. ``EarlyFree`` set to false counts an issued write
against the free entries until its B, as the buffer did before the trackers,
and ``TrackerCount`` set to 1 leaves one write outstanding downstream. The
issue still moves the write and any maintenance mark into a tracker.

.. list-table::
   :header-rows: 1

   * - run
     - contents
   * - msg_requests
     - reads, full and partial writes, same-cycle pairs, fast path, installs
       not placed, no fill errors, no maintenance, entries kept until B
   * - msg_trackers
     - reads and partial writes, entries freed at issue and two trackers, one
       cf_comp entry, no full writes, no same-cycle pairs, no fast path, no
       fill errors, no installs left unplaced, no maintenance
   * - msg_errors
     - reads, full and partial writes, fast path, fill errors, no installs
       left unplaced, no same-cycle pairs, no maintenance, entries kept until
       B
   * - msg_clean
     - one upstream ID, reads and partial writes, clean-and-invalidate by
       address, no writes accepted while it runs, no fast path, entries kept
       until B and one tracker
   * - msg_flush
     - one upstream ID, reads and partial writes, flush started between
       requests, no writes accepted while it runs, no fast path, entries kept
       until B
   * - msg_ecc
     - one upstream ID, reads and partial writes, fill errors, the ECC error,
       scrub and invalidation, a queue of two (one read and the scrub pass),
       no full writes, no same-cycle pairs, no installs left unplaced, no fast
       path, no maintenance, entries kept until B and one tracker
   * - msg_prefetch
     - one upstream ID and one request or unmerged write in flight, reads,
       full and partial writes and prefetches, fast path, fill errors,
       entries freed at issue and one tracker, no same-cycle pairs, no
       installs left unplaced, no maintenance
   * - msg_bypass
     - one upstream ID and one request or unmerged write in flight, reads and
       partial writes, bypassed installs, one write error, fast path, entries
       freed at issue and one tracker, no full writes, no same-cycle pairs, no
       fill errors, no installs left unplaced, no maintenance
   * - msg_atomic
     - reads, partial writes and atomics, same-cycle pairs (a partial write or
       an atomic with a read), fill errors, one cf_comp entry, entries kept
       until B, no full writes, no fast path, no installs left unplaced, no
       maintenance
   * - msg_atomic_full
     - reads, full and partial writes and atomics, fill errors, one cf_comp
       entry, entries kept until B and one tracker, no same-cycle pairs, no
       fast path, no installs left unplaced, no maintenance

Only msg_ecc has the ECC error, only msg_prefetch has prefetches, and only
msg_atomic and msg_atomic_full have atomics (the constant ``Atomics``). Bypassed
installs are in msg_bypass, msg_clean and msg_flush, and the write error in
msg_bypass alone. In
every run an acknowledged write that has not been merged yet still counts
against the two IDs, which keeps writes from piling up in the target lists.

Pipeline model
--------------

The pipeline model holds the stage registers T0 to T3, the set state, the MSHR
table, the write-back table, cf_comp and the ingress queue. One rule firing is
one cycle, and every decision in it reads the registers as they stood at the
start of the cycle:

- T0 arbitration takes an install, then the ECC invalidation, then ingress.
- T1 reads the set. T2 compares on the set state at the start of the cycle,
  which holds the write of every pass that left T3 in an earlier cycle
  (same-set forwarding). T3 decides on the T2 result and the exact tracker
  tables.
- When the pass in T3 leaves and writes rows, the pass in T2 stays one more
  cycle and recomputes, and T3 is empty in the next cycle. The hold is
  decided from the kind of the pass in T3, its T2 hit, the prefetched bit of
  the line it hit and its MSHR match. Installs, ECC invalidations and read
  hits hold the pass behind. A read that misses or joins, a partial write and
  a prefetch pass release it at once, except a partial write hit on a line
  with the prefetched bit, which clears the bit with a tag-row write. In the
  cycle of a hold T0 grants nothing, where the RTL can still grant a pass
  into its holding queue.
- A pass that writes the set must not act on a T2 result taken in a cycle in
  which T3 wrote the set. The model checks this at T3.
- The ingress hold covers an earlier request to the line still in ingress,
  the line in T0 to T3 or cf_comp, a closing MSHR and a full target list.
  The closing bit is registered. An entry is closing from the cycle after its
  first R beat, so a request can still be dispatched in the cycle of the beat.
- The walk of an entry follows the registered check of ``cf_mshr``. In every
  cycle in which the entry is closing, its line is compared with T0 to T3 and
  the result is registered. In the next cycle an entry whose line was clear
  and whose line buffer is full is picked, and its walk and hand-off come in
  any later cycle. A fill from memory whose first beat comes in cycle c is
  closing from cycle c + 1, and its walk starts in cycle c + 3 at the earliest,
  as in the RTL.
- The fast path is decided at the last R beat, which comes at least one cycle
  after the first. It needs no write target and no operation on the line in T0
  to T3 in that cycle.
- A dirty victim takes a write-back entry when its pass leaves T3, and its data
  arrives later, because the victim read waits in the data command queue
  behind the pass. The pass leaves T3 only while the buffer reports a free
  entry. A new write-back of a line drops the line's unissued entry, which is
  freed once its data has arrived and the write that replaced it has had its
  B. The issue of an entry takes a free tracker and frees the entry, and
  memory takes the data with the B in a later cycle. An entry is not issued
  while a tracker of its line is busy. A miss forwards only from an
  unissued entry whose data has arrived. Otherwise it reads memory once no
  entry or tracker of the line is left.
- A prefetch of either line can be inserted in any cycle, with room of its
  own in the ingress queue, and at most one is in ingress and T0 to T3. It
  follows the rules of the message model. A dropped pass returns its credit
  from a register, so ingress can use it two cycles after the pass left T3.
  A fast-path fill carries the flag as it stands at the last beat.
- A candidate install is the same as in the message model. Whether the
  policy would bypass it is chosen freely when the MSHR hands it to cf_comp,
  and T2 marks it bypassed if its line is absent. The mark is registered
  into T3 with the pass, and T3 acts on it without a recheck. A bypassed
  install writes no row, needs no write-back entry and releases the pass
  behind it like a read miss, and the interlock reads the registered bypass
  bit.
- One uncorrectable error per run is put into the cached line while it is
  clean. A read or partial write that hits the bad line at T3 answers or
  refetches as in the message model, and its command takes one of
  ``DataDepth`` (1) places between T3 and the data path output, where the ECC
  request is made. T3 holds while that place is taken. The request queue is
  offered to T0 from the cycle after its first request arrives, and from then
  T0 grants no ingress request until it is empty. The queue holds
  ``RequestCount`` + ``DataDepth`` requests, the passes that can still ask
  once ingress stops.
- T0 takes installs with no line check, so the ECC invalidation waits until
  its line is out of the way of an install. As in ``cf_tagpipe_arb``, the
  head's line is compared at the end of each cycle with the stages of the
  next cycle, the cf_comp entries (one pushed in that cycle by a hand-off or
  a fast-path fill included) and the MSHR entries, and the result is
  registered. The check counts from the fourth cycle of the offer
  (``EccSettle`` = 3), so T0 grants the invalidation in the fifth cycle at
  the earliest. Ingress holds the head's line from the second cycle of the
  offer until the grant.
- Outside events come at most one per cycle: first or last R beat, local data
  for an MSHR, MSHR hand-off to cf_comp, victim data for a write-back entry, a
  write-back issued, a B, cf_comp done with a line, the uncorrectable error,
  or a failing read leaving the data path.

Up to three requests and unmerged acknowledged writes are in flight, so a
target list can fill and hold ingress. T3 acts on the T2 result as the RTL does. A
stale set state therefore shows up as a read of another line's slots or an
install over a line it did not evict.

We had to decide three points that the RTL does not force on a model:

- The victim data is the line as T3 saw it. ``cf_data`` executes in queue
  order and the victim read is queued before the write of the install, so the
  read returns exactly that, and only its arrival is left open.
- The RTL keeps one write-back entry for the partial lines of ``cf_mshr`` and
  lets T3 take only entries beyond it. The pipeline model has no partial
  lines, so T3 may take every free entry. The message model keeps the entry
  from the cycle in which the failed fill is closing, which is earlier than
  the RTL's request.
- An entry issued in the cycle in which T3 writes the same line back again is
  moved to its tracker first, which stands for the rule that an entry picked
  for issue in that cycle is kept and the new entry waits for its B.

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ownership
     - one MSHR per line, one cf_comp entry per line, a line is never cached
       while a fill of it is in an MSHR or cf_comp (a refetch after an
       uncorrectable error excepted), one operation per line in T0 to T3
       (pipeline), credits balance (message)
   * - data
     - no read returns a corrupt line, an acknowledged write always has a copy
       in the cache, an MSHR, cf_comp, the write-back buffer or memory, and a
       line with nothing in flight holds its last write
   * - order
     - a read returns exactly the last write accepted before it on its line,
       which is never older than the last acknowledged one. A clean completes
       only once every write accepted before it is in memory, and a flush
       once every write acknowledged before it started is.
   * - ECC requests
     - no request finds the queue full, and an ECC invalidation never drops
       a line that holds data newer than memory (through the data checks)
   * - prefetch
     - a prefetch allocates only for a line that is absent and has no MSHR,
       write-back entry or tracker (through the ownership checks), a line
       with the prefetched bit is clean, and an entry that a write joined
       installs that write (PF2, through the data checks)
   * - atomics
     - the walk of an atomic finds exactly the version accepted before it, its
       B comes from the walk with the outcome of the atomic, and the line of
       an entry in the hand-off register stays held until it is installed
       (message, through the ownership and data checks)
   * - bypass
     - a bypassed install is a candidate, and a later read of its line would
       get exactly the bypassed line (message). A bypassed install writes no
       row, and the pass that it releases never acts on a stale T2 result
       (pipeline, through the interlock check)
   * - interlock
     - a pass that writes the set never acts on a T2 result taken while T3
       wrote the set (pipeline)
   * - progress
     - deadlock check in both, and in the message model every accepted
       request, maintenance operation and ECC request can still complete from
       every state

Results
-------

Neither model finishes in five minutes as a whole, so each runs in parts that
together cover every rule. The message runs are listed above. The pipeline
runs are these, where ``TrackerDelay`` set to false takes a write's B in the
cycle of its issue:

.. list-table::
   :header-rows: 1

   * - run
     - contents
   * - pipe_fill
     - victim data reaches its entry at T3, B with the issue, one cf_comp
       entry, no ECC error, no prefetches, no bypass, everything else as
       above
   * - pipe_victims
     - victim data arrives later, B in a later cycle with one tracker, one
       cf_comp entry, no fast path, one request or unmerged write in flight
       at a time, no ECC error, no prefetches, no bypass
   * - pipe_ecc
     - the ECC error, its invalidation and the queue (two entries), victim
       data at T3, B with the issue, one write-back entry, no fast path, one
       request or unmerged write in flight, no prefetches, no bypass
   * - pipe_prefetch
     - prefetches, one upstream ID and one request or unmerged write in
       flight, victim data at T3, B with the issue, no ECC error, no bypass
   * - pipe_bypass
     - bypassed installs, one upstream ID and one request or unmerged write
       in flight, victim data at T3, B with the issue, no ECC error, no
       prefetches

Trial runs that did not finish, or finished over a bound, show where the
limits are:

- the whole pipeline model, stopped after 15 minutes at 1,220,000 states
- pipe_victims with two requests in flight, stopped after 25 minutes at
  820,000 states
- pipe_ecc with two upstream IDs, stopped at 1,230,000 states after 204 s, and
  with one ID but two requests in flight, 1,630,000 states at the 300 s bound,
  both before the ECC line check covered cf_comp and the MSHRs and counted
  from the fourth cycle, which together made pipe_ecc a third larger
- msg_ecc with two upstream IDs, and with one ID but full writes, both past
  1,600,000 states at 126 s
- msg_requests with entries freed at issue, stopped at 2,450,000 states after
  156 s with two trackers, and with one tracker complete at about 2,250,000
  states
- msg_trackers with two cf_comp entries, 1,526,315 states in 159 s, and the
  same count with three passes in T0 to T3 instead of four
- msg_prefetch with full writes and two requests or unmerged writes in
  flight, stopped at 2,040,000 states after 324 s, and without full writes
  and fill errors 1,633,464 states in 230 s. With one request or unmerged
  write in flight and no full writes it took 560,653 states
- pipe_fill with the B in a later cycle and one tracker, stopped at 1,230,000
  states after 313 s, with the B at the issue and two cf_comp entries
  1,068,642 states in 206 s, and with two cf_comp entries but two requests
  or unmerged writes in flight 617,904 states in 216 s
- pipe_victims with two trackers, stopped at the 300 s bound after 1,230,000
  states, and with one tracker and two cf_comp entries stopped at 330 s
  after 820,000 states
- pipe_ecc with two write-back entries, stopped at the 300 s bound after
  820,000 states
- pipe_prefetch with two requests or unmerged writes in flight, stopped at
  1,230,000 states after 326 s
- msg_atomic with full writes, the fast path and two cf_comp entries, about
  2,010,000 states after 146 s and its liveness check still running after
  another minute, with one tracker, no fast path and no same-cycle pairs
  instead stopped at 1,640,000 states after 167 s, and msg_atomic_full with
  two trackers 1,217,168 states in 255 s.

The trackers and the hold in T2 made the runs larger. Entries freed at issue
add a place for a write, which doubled msg_requests, so only msg_trackers and
msg_prefetch free them there. The hold replaced a bubble at T0 that followed
every install, so a pass can now be granted right behind an install, and
pipe_fill grew by about 60% although its B still comes with the issue.

``make -j3 model`` with the bypass gave the figures below on the shared
machine, which other jobs loaded to a load average of 20 to 60 on eight
cores. Every run without the bypass kept its earlier state count, and so did
msg_clean and msg_flush with it. In that call pipe_fill and pipe_victims ran
past the 300 s bound while the load stood near 50. The unchanged model of the
release took 247 s for pipe_victims at the same time, against 104 s in the
earlier run, so both were run again once the load fell to about 20, and the
table gives that run. pipe_ecc and pipe_prefetch took 246 s and 289 s under
the higher load, and the table gives their later run on the final pipeline
model.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - time (s)
   * - msg_requests
     - 1,176,483
     - 132
   * - msg_trackers
     - 1,056,038
     - 135
   * - msg_errors
     - 935,442
     - 148
   * - msg_clean
     - 807,795
     - 89
   * - msg_flush
     - 320,010
     - 26
   * - msg_ecc
     - 1,371,295
     - 81
   * - msg_prefetch
     - 1,069,199
     - 114
   * - msg_bypass
     - 532,795
     - 71
   * - pipe_fill
     - 785,980
     - 164
   * - pipe_victims
     - 622,762
     - 107
   * - pipe_ecc
     - 383,133
     - 42
   * - pipe_prefetch
     - 420,353
     - 71
   * - pipe_bypass
     - 63,941
     - 9

msg_ecc is within 9% of the state bound. The times depend on the load more
than on the model, so a run near the time bound can fail on a busy machine.

With the atomics, one ``make model`` call built and ran all fifteen runs, one at
a time, in 45 minutes of wall time, most of it under a load average of 35 to 40
on the shared machine. Every run reported no error and stayed within both
bounds. The runs without atomics set ``Atomics`` to false and kept their state
counts, except msg_requests, msg_errors and msg_clean, which moved by less than
0.01%. We take this for the symmetry reduction of the verifier, which is not
exact and depends on the layout of the state, which the new variables change.
msg_atomic_full is the largest atomic run, at 78% of the state bound.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - time (s)
   * - msg_requests
     - 1,176,371
     - 178
   * - msg_trackers
     - 1,056,038
     - 126
   * - msg_errors
     - 935,428
     - 128
   * - msg_clean
     - 807,732
     - 143
   * - msg_flush
     - 320,010
     - 66
   * - msg_ecc
     - 1,370,926
     - 213
   * - msg_prefetch
     - 1,069,185
     - 219
   * - msg_bypass
     - 532,795
     - 87
   * - msg_atomic
     - 674,159
     - 126
   * - msg_atomic_full
     - 1,172,611
     - 134
   * - pipe_fill
     - 785,980
     - 141
   * - pipe_victims
     - 622,762
     - 85
   * - pipe_ecc
     - 383,133
     - 58
   * - pipe_prefetch
     - 420,353
     - 98
   * - pipe_bypass
     - 63,941
     - 12

Every run reported no error. ``make model`` fails on an error,
an invariant, a deadlock, a liveness failure, a run over 300 s, a run over
1,500,000 states or a missing result line.

Review findings
---------------

Each finding is prevented by a rule that the models contain, and each rule has
a constant that removes it. ``make model-switches`` sets one constant at a
time and requires a counterexample. In the last run every one appeared
within seconds and after at most 39,075 states. The three bypass switches
were run alone with the runs above, and the two atomic switches alone with
msg_atomic, each within a second. The verifier explores with
two threads, so the first counterexample it reports, and its state count, can
change from run to run. In that run ``NoIngressOrder`` ended on the model's
own bound on pending versions, which a read reaches when writes to its line
keep passing it, and ``NoFastPathCheck`` of the message model on a line held
by an MSHR and cf_comp at once. The counts below are from that run.

.. list-table::
   :header-rows: 1

   * - finding
     - rule
     - constant
     - counterexample
   * - DR1
     - an MSHR match takes precedence over a tag hit at T3
     - NoMshrFirst
     - a read after a partial write hit misses the write (both models)
   * - DR2
     - an MSHR hands off only when no operation on its line is in T0 to T3
     - NoClosingWait
     - a second MSHR or cf_comp entry for a line (both models)
   * - DR4
     - a new write-back drops the line's unissued entry, one write
       outstanding per line, forwarding from the youngest entry
     - NoSingleUnissued
     - memory ends with the older of two write-backs
   * - DR5
     - a request waits for an earlier request to its line still in ingress
     - NoIngressOrder
     - a read passes a write waiting for its W beats
   * - DR6
     - an entry that an MSHR or maintenance waits on is issued, with an age
       bound
     - NoForcedIssue
     - deadlock after a failed fill with a merged write
   * - DR7
     - maintenance by address passes the ingress hold
     - NoMaintHold
     - clean-and-invalidate completes while the write is in an MSHR
   * - DR7
     - a flush walk starts after the MSHR and cf_comp snapshot installs
     - NoWalkDrain
     - flush completes before an acknowledged write reached memory
   * - SR1
     - fast path only with no operation on the line in T0 to T3 at the first
       beat, hold from the first beat
     - NoFastPathCheck
     - second fill of a line that is in cf_comp (both models)
   * - SR2
     - a new write-back takes a new entry and drops the unissued one, so late
       victim data lands in the dropped entry
     - NoDropOlder
     - late victim data replaces an acknowledged write
   * - SR2
     - a miss forwards only from an entry whose data has arrived
     - NoForwardWait
     - a read returns a line forwarded before its data arrived
   * - SR4
     - completion waits for every entry in scope at the end of the last pass
     - OwnWritebacksOnly
     - flush completes with an older eviction still queued
   * - ECC
     - an ECC invalidation drops its line only if it is still clean and bad
     - NoEccCleanCheck
     - the invalidation drops a line that a partial write made dirty, and
       the write is lost (both models)
   * - ECC
     - no ingress request enters T0 while the ECC queue holds a request
     - NoEccIngressStop
     - repeated reads of the bad line overflow the queue (both models)
   * - trackers
     - an entry is not issued while a tracker of its line is busy
     - NoTrackerWait
     - two writes of a line are outstanding and the older B comes last, so
       memory ends with the older line (message model)
   * - PF2
     - the first demand join clears the prefetch flag, and only an entry
       with the flag installs clean
     - NoPrefetchJoinClear
     - a partial write joins a prefetch entry, the merged line installs
       clean and is evicted without a write-back, and the write is lost
       (both models)
   * - PF
     - a prefetch pass is dropped when its line is present, has an MSHR or
       has a write-back entry or tracker
     - NoPrefetchDrop
     - a prefetch of a line with a demand miss in flight takes a second
       MSHR for the line (both models)
   * - BY3
     - a fill from the write-back buffer is no bypass candidate
     - NoBypassSourceCheck
     - a read forwards its line from a victim entry, the entry's write gets
       an error response, and the install is bypassed, so the next read
       would get the older line from memory (807 states)
   * - bypass
     - a fill that a write joined is no bypass candidate
     - NoBypassCleanCheck
     - a partial write misses, its MSHR merges it onto the line from
       memory, and the install is bypassed, so the write is lost (35 states)
   * - atomics
     - an atomic is acknowledged by its walk, with its outcome, and not at T3
     - NoAtomicWalkAck
     - an atomic misses and is acknowledged OKAY at T3, then its fill fails,
       so the B reports an atomic that had no effect (301 states)
   * - AT6
     - the entry of an atomic in the hand-off register stays valid and
       closing until cf_comp takes the line
     - NoHandoffHold
     - an atomic misses and a read of its line is accepted behind it. The
       walk frees the entry at once, the read passes ingress, misses at T3
       and allocates a second entry, which reads memory while the register
       still holds the result, and the install then meets that entry
       (1,989 states)

The pipeline model also removes its own rules. Without the hold in T2
(``NoInterlock``) or without forwarding (``NoForwarding``), T3 acts on a stale
set state, and an install overwrites a line it did not evict or a read hits
on the slots of another line. Its other switches are these:

.. list-table::
   :header-rows: 1

   * - rule
     - constant
     - counterexample
   * - the walk's check is taken only once the closing bit is visible to
       ingress
     - NoClosingDelay
     - a read dispatched in the cycle in which a forwarded line arrives is
       not seen by the walk, and later returns data without the write it
       should see (19,952 states)
   * - a new write-back drops the line's unissued entry
     - NoDropOlder
     - the older of two write-backs reaches memory last (5,433 states)
   * - the interlock releases the pass behind an install from the
       registered bypass bit alone
     - NoBypassBitCheck
     - a candidate install that T2 did not bypass releases a read of the
       other line, which then hits on the slots that the install took
       (485 states)
   * - a partial write hit on a line with the prefetched bit holds the pass
       behind it in T2
     - NoPrefetchHitHold
     - the hit clears the bit, and the install of the other line follows it
       into T3 with its T2 result from before that write (7,628 states)
   * - a miss forwards only from an entry whose victim data has arrived
     - NoForwardWait
     - a read returns a line forwarded before its victim data arrived
       (1,546 states)
   * - T0 grants an ECC invalidation only after a registered check that its
       line is in no stage
     - NoEccBusyCheck
     - a read of the line is in T2 behind an install that T3 holds for a
       write-back entry, and the invalidation is granted, so two passes of
       one line are in T0 to T3 (39,075 states)
   * - an ECC invalidation drops its line only if it is still clean and bad
     - NoEccCleanCheck
     - the invalidation drops a line that a partial write made dirty, and
       the write is lost (17,268 states)
   * - T0 grants an ECC invalidation only when its line has no cf_comp or
       MSHR entry (case M1 below)
     - NoEccInstallWait
     - the refetch of a partial write hit is installed behind the
       invalidation of its line, so two passes of one line are in T0 to T3
       (4,091 states)

``NoEccBusyCheck`` needs the most states, because a pass of the line has to
stay in the stages for four cycles of the offer, which takes a stall at T3.
With one write-back entry in pipe_ecc that stall comes sooner than with two,
which took 201,896 states.

The pipeline model also has ``NoTrackerWait``, which is not in ``make
model-switches``, because every pipeline run has at most one tracker. Run by
hand with two trackers and two cf_comp entries in pipe_victims, it gave the
older B last and memory ending with the older line (11,611 states).

The ingress stop behind the ECC queue also has a constant in the pipeline
model (``NoEccIngressStop``), but it is not in ``make model-switches``,
because it gives no counterexample. With the pipe_ecc settings before the
trackers it completed with no error (866,525 states, 221 s, run by hand
outside ``make``), and with
two requests in flight it reached the 300 s bound at 1,630,000 states before
the new ECC line check. With one request in flight the queue of two cannot
fill. The message model, which leaves the T0 order free, shows the overflow.

What the models found
---------------------

Two counterexamples appeared with the design's rules as the architecture
states them. Both are fixed by the first and third rules below, which the
models then contained, and each became a directed test. The first rule (a
hold in the cycle of the first beat) has since been replaced in the RTL and in
the pipeline model by the registered closing bit and a fast-path decision at
the last beat, which prevents the same case. The constant NoMaintMshrHold
still removes the third.

.. list-table::
   :header-rows: 1

   * - case
     - directed test
   * - A read of X is dispatched in the cycle in which the first R beat of
       X's fill arrives. The stages were empty at the start of that cycle, so
       the fill takes the fast path, frees its MSHR on the last beat and
       installs X while the read is still in T1. The read then misses and
       starts a second fill of X.
     - test_fast_path_same_cycle_dispatch
   * - A read miss on X leaves an open MSHR that is not yet closing. A
       clean-and-invalidate of X passes the four hold conditions and meets
       the MSHR at T3, where the architecture gives it no action.
     - test_clean_behind_open_mshr

Both tests drive these sequences at the top level, and they fail if X is
fetched from memory twice or is still cached after the clean-and-invalidate
completes.

The pipeline model with the registered closing check and the queued victim
reads found no counterexample. The message model with the drop rule found
none either.

The pipeline model with the ECC invalidation found one case (M1), which the
RTL showed too and which is now fixed there:

.. list-table::
   :header-rows: 1

   * - case
     - directed test
   * - M1. An access to a clean line X with an uncorrectable error asks for
       an ECC invalidation, and a new copy of X enters cf_comp before the
       invalidation is granted. In the model the copy is the merged line of
       the MSHR that refetched X after a partial write hit. In the test it is
       a full write of X, which ingress sent to cf_comp once the failing
       read had left T3, because ingress held only the line of an
       invalidation whose check had passed. The invalidation was granted, and
       the install of X reached T0 while the invalidation was still in T1 to
       T3. T0 checks no line for an install, so two passes of X were in the
       pipeline, which the architecture rules out and
       ``one_pass_per_line_a`` asserts. The interlock ordered the two
       passes, so the data stayed correct.
     - test_model_ecc_pass_then_install

Before the fix, ``one_pass_per_line_a`` failed in the simulator at a write
delay of 6 cycles behind three other bad lines, while every read and the
final memory compare passed. The RTL now grants the invalidation only when
its line was in no stage, cf_comp entry, cf_comp input or MSHR entry in the
cycle before, counts that check from the fourth cycle of the offer and holds
the line in ingress from the second. The pipeline model holds the same rule
apart from the full-write path, which it does not have, and the strict
invariant passes in pipe_ecc. ``NoEccInstallWait`` leaves
cf_comp and the MSHRs out of the check and brings the case back, through the
refetch path above.

``test_model_ecc_pass_then_install`` reads up to three other bad lines first,
so that the request of X waits in the queue, and sweeps the delay of the
write from 0 to 23 cycles. Besides ``one_pass_per_line_a``, it fails on any
ECC grant made while X was in the ingress offer stage, cf_comp or an MSHR.
It is an ordinary test in ``dv/tests/tests.list``.

One path that msg_ecc holds had no top-level test, so it got one as well:
``test_model_refetch_fill_error`` makes a partial write hit a clean line with
an uncorrectable error and fails the refetch, so the merged bytes reach memory
as a strobed write while the bad copy waits for its invalidation. It passes.

With the write trackers, the release of a pass that writes no row and the
prefetcher, both models found no counterexample under the rules of the
architecture note but one (M2). The interlock paragraph lets every partial
write release the pass behind it, judged from the kind, the registered tag
match and the registered MSHR match. The prefetcher section adds a tag-row
write to a demand hit on a line with the prefetched bit, which a partial
write hit then makes. The pipeline model holds the pass behind such a hit,
and ``NoPrefetchHitHold`` shows the case:

.. list-table::
   :header-rows: 1

   * - case
     - directed test
   * - M2. A prefetch of X installs X clean with the prefetched bit. A read
       miss of Y in the same set hands off, and its install waits in
       cf_comp. A partial write hits X and reaches T3 while the install of Y
       is in T2. The write clears the bit of X with a row write and releases
       the install, whose T2 result still holds the bit. The install then
       writes its rows from that stale result, which sets the bit of X again
       in the RTL's super-tag row, and the assertion that a released pass
       leaves without an array write fails.
     - none yet

The T2 result must therefore register the prefetched bit of the line hit, and
the interlock must hold the pass behind a partial write hit when that bit is
set. The merged ``cf_tagpipe_decide`` already does so, because its rows-kept
fact excludes a demand write's first hit on a prefetched line, and the rule
list at the end of the architecture note names the exception and the
prefetch pass. The paragraph on the interlock still lets every partial write
release and does not name the prefetch pass, so the case stands against that
paragraph only.

With atomics, msg_atomic and msg_atomic_full found no counterexample under
the rules of the architecture and interface notes. The two atomic switches
give the cases below, and each needs a directed test that drives it at the
top level:

.. list-table::
   :header-rows: 1

   * - case
     - directed test
   * - NoAtomicWalkAck. An atomic on a line that is not cached allocates an
       entry that reads memory, and the fill returns an error. The B must be
       SLVERR and come only after the error, with no other write waiting on
       the fill, so no strobed write reaches memory.
     - test_atomic_fill_error_mixed, with an entry whose only target is the
       atomic beside the mixed one
   * - NoHandoffHold. An atomic misses, and a read or another atomic of the
       same line is accepted right behind it. The second request must wait
       until the result is installed, and must then see it, with one memory
       read of the line in all.
     - test_atomic_target_contended_counter, whose atomics reach the line
       while the result of the one before is in the hand-off register

With the bypassed install neither model found a counterexample under the
rules of the architecture note. In the message model the set holds one line,
so a bypass of a clean fill from memory leaves the state that an install and a
later clean eviction of the same line also reach, and the runs hardly grow.
What the bypass adds there is the check at T3 that memory and the write-back
buffer give a later read the bypassed line. The switches above show that the
check sees a fill forwarded from the buffer after a write error (BY3) and a
fill that a write joined. A write that arrives while the bypassed install is
in cf_comp or T0 to T3 waits in ingress, as for every install, and then
misses and reads memory. In the pipeline model the bypass changes the timing,
because the pass behind a bypassed install follows it into T3 at once.

Rules settled by the models
---------------------------

The architecture left these points open. The models use them and the
specification must state them:

- An MSHR entry is closing from the cycle after its first R beat. A request
  dispatched in the cycle of the beat is in T0 to T3 when the walk's check and
  the fast-path decision are taken, so both see it.
- The operation in T3 counts as in T0 to T3 during its decision cycle, for
  the ingress hold, the closing wait and the fast-path test.
- Maintenance by address is also held while its line has any MSHR entry, and
  takes effect in acceptance order with the requests to its line.
- The fast path is taken only if cf_comp can accept the line at the first
  beat. Otherwise the fill is written to the line buffer and closes normally.
- A fill is failed if any of its beats carries an error. On the fast path
  cf_comp drops the streamed line at the last beat and the reads get SLVERR.
- The merged writes of a failed fill form one write-back entry, which is full
  if a full write is among them. The MSHR hands off only once that entry is
  allocated, which waits until the line has no unissued entry.
- An install that is not placed removes the line's old copy in the same T3
  update. It is written back if dirty and dropped if clean.
- A new write-back of a line drops the line's unissued entry, also while that
  entry still waits for its victim data, so T3 never waits for victim data. A
  miss whose youngest entry still waits for its data reads memory once no
  entry of the line is left. These replace the earlier rule that T3 held
  both.
- The data of an install that is not placed comes from its compressor entry
  through the data path, later than the pass, like victim data.
- While the ECC request queue is not empty, no ingress request enters T0, and
  an ECC invalidation drops its line only if it is still clean and holds the
  bad slots. A line placed again since the request is left alone.
- T0 takes installs with no line check, so an ECC invalidation is granted
  only when its line also has no cf_comp or MSHR entry. An invalidation that
  waited behind an install of its line finds the line dirty and leaves it.
- A full write sent to cf_comp takes no MSHR credit. A full write sent as a
  merge takes one, which T3 returns.
- A line whose partial write hit is still in its MSHR may be chosen as a
  victim. Its install then places the merged line again.
- A pass in T2 stays one more cycle behind a pass of its set that writes
  rows. A partial write releases it at once only when it misses, joins an
  MSHR entry or hits a line whose prefetched bit is clear, so the T2 result
  must register the prefetched bit of the line hit. A prefetch pass writes no
  row and releases it as well.

Left out
--------

- Slots, sizes, regions, LRU and super-blocks. A line is present at most once
  by construction, and not placing an install stands for size, power and
  quota. The slot check of the ECC invalidation is reduced to "the line has
  not been placed again since the error".
- cf_data timing except the delay of victim data and, in the pipeline model,
  of the ECC request. Slot reads are taken at T3, which is sound because
  cf_data executes commands in order.
- Watermark drains and the drain on an empty read queue, which only add
  issue opportunities. The age bound is modelled as an entry being free to
  issue at any time.
- Uncorrectable errors in dirty lines and poisoned lines, whose data is lost
  whatever the slice does, and more than one error per run. Malformed
  compressed streams, which act as uncorrectable errors.
- The queue depth of 17 itself. Each model sizes its queue by its own bound
  (one request per upstream ID, plus the scrub pass in the message model and
  the failing read in the data path in the pipeline model) and checks the
  rule that makes the bound hold: no ingress request enters T0 while the
  queue holds a request.
- Partitions, range maintenance, partition walks and region power-down, and
  with them the hold of an install behind a pass that can change occupancy.
- Clean by address without invalidate, writes during maintenance, the fast
  path together with maintenance, and the credit-wait case of DR5 (it needs
  three requests and unmerged writes in flight).
- The pipeline model also leaves out full writes, maintenance, fill errors,
  scrub, late W beats, partial lines of cf_mshr, the forced issue and
  liveness, so it does not see DR6. Every entry may issue in any cycle.
- The holding queue of T1. In the cycle in which T2 holds, the pipeline model
  grants nothing at T0 and keeps T0 and T1 as they are, while the RTL can
  grant one more pass and move the pass in T1 into the holding queue.
- The prefetch unit itself: the trigger, the candidates, its queue, the
  degree and the throttle, the insert conditions (8 free queue entries,
  fewer than 4 prefetches, 9 free credits), the counters and the quiet
  inputs other than maintenance. A prefetch of any line at any time covers
  every trigger. The partition of a prefetch install and the rule that it
  leaves the LRU bits alone are not modelled, because the models have
  neither.
- The bypass policy itself: the mode, the minimum size, the leader sets, the
  selector, the install count and the write timing of ``BYPASS_CTRL``. A
  candidate may be bypassed whatever the set holds, which is more than the
  RTL allows, so the rule that a bypass needs a victim is not checked. The
  low-priority insertion is not modelled, because the models have no LRU
  bits, and neither are ``CNT_BYPASS`` and the useless count of a bypassed
  prefetch fill. An install of another set that a bypass releases is not
  modelled, because both models have one set. In the pipeline model the
  choice is fixed at the hand-off, so a pass held in T2 keeps it, while the
  RTL decides again in every cycle from the install count.
- Write errors only in msg_bypass, once per run. After it the data and order
  checks of its line stop, because the interface note lets a later miss get
  memory's older contents, and only the bypass check still applies. The
  pipeline model has no write errors, so BY3 is checked in the message
  model alone. Fill errors are not in msg_bypass, so a failed fill is kept
  out of the candidates by construction in that run (it installs nothing).
- The kind of an atomic. Every atomic reads its line in the walk and writes
  a new version, and the model checks the version it reads, which is what the
  R beat of AtomicLoad, Swap and Compare returns and what every kind computes
  from. The arithmetic, the lanes, the byte order and the compare outcome are
  left out, so a compare that does not match writes a version like any other
  atomic. Illegal atomics and the per-ID order of R and B belong to ingress
  and are not modelled.
- Atomics on poisoned lines, because the model has no poisoned lines. Neither
  atomic run has the ECC error, so the refetch of a clean line with a bad copy
  is not checked with atomics, and neither has maintenance, prefetches,
  bypassed installs, write errors or the fast path. An atomic entry never
  takes the fast path, but a read-only fill beside it could.
- The walker's timing with atomics: the early write-slot read of a chained
  atomic, the two credit returns of one cycle, the grant of the second
  cf_comp input between the register, the walker and a fast fill, and the
  RTL's fallback in which the walker keeps an entry that the register cannot
  take in time and hands it off itself. In the model the walker waits while
  the register is full, which gives the same messages.
- A failed atomic is taken out of the line's history by making every older
  copy one version newer. Copies that are already stale stay stale, which
  can only turn an exact copy into a stale one, never the reverse. A failed
  atomic whose bytes reached the line would give the same version, so the
  rule that the strobed partial line carries none of them is held by the
  model but not checked by it.
- The message model has no cycle timing, so it cannot see M1, which needs the
  registered line check of the ECC invalidation and the grant order of T0.
- The pipeline model has no full writes, so the part of the ECC line check
  that covers a full write on its way to cf_comp is not checked by a model.
  That is also the only reason for the settle count of ``EccSettle`` cycles,
  which the model keeps so that its grant comes as late as the RTL's. The
  ingress hold of the head's line changes nothing in the checked runs,
  because T0 already grants no ingress request while the queue holds one. It
  matters only with ``NoEccIngressStop``. The test
  ``test_model_ecc_pass_then_install`` covers the full-write path.
- Each run leaves out a part: pipe_fill takes victim data at T3 and the B
  with the issue and has one cf_comp entry, pipe_victims has no fast path,
  one tracker, one cf_comp entry and one request in flight, pipe_ecc takes
  victim data at T3 and the B with the issue and has one write-back entry,
  no fast path and one request or unmerged write in flight, and
  pipe_prefetch takes victim data at T3 and the B with the issue, so a
  prefetch dropped for a busy tracker is seen only in msg_prefetch. No
  pipeline run has two writes outstanding, so the wait of a line's newer
  entry for its tracker is checked in the message model only. msg_ecc has no
  full writes, so an ECC invalidation meets a dirty line only through a
  partial write hit that refetched it. Only msg_trackers and msg_prefetch
  free an entry at its issue, and they have no maintenance, so no model has
  maintenance waiting while T3 takes the entry of a write whose B is still
  due.
