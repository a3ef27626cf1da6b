Design review
=============

The plan was reviewed twice before design work on the affected units. In the
first review, reviewers who had no part in the plan got the requirements and
the plan and worked concrete cases through it step by step: operations that
meet on the same line or resource, full queues, errors and resets in mid
operation, and the latency, timing and bandwidth budgets. They reported only
faults they could show with a failing case (DR1 to DR12). The second review
(SR1 to SR5) was done the same way, by reading only, and nothing was run. Every
finding below held for the plan, and the fix is part of the architecture note.

A third review (TR1 to TR9) covered the change of the tag pipeline's flow
control, the data command queue, the registered write-back buffer lookup and
range maintenance by set walk, before their RTL was written. It was done the
same way, by one reviewer who got only the requirements and the changed plan,
and nothing was run.

A fourth review (UR1 to UR15) covered four changes while their RTL was
written: the ingress offer register with its hold check made one cycle ahead
and the per-array read selects of the tag pipeline (UR1), the registered picks
of the read return buffer and of the MSHR memory reads (UR3 to UR6), victim
reads queued in their pass's command queue entry with every write-back buffer
entry of a pass taken when it leaves T3 (UR7 to UR13), and the scrubber naming
the owners of its slots with an ECC request queue that never drops a request
(UR13 to UR15). It was done the same way, by one reviewer who had no part in
the changes and got only the requirements, the architecture and interface
notes and the changed plan. The reviewer worked cases through them by reading
only and ran nothing. Where a finding changed the fix of an earlier row, that
row now gives the current fix. The tests named in its rows were run in the
simulator, the offer tests also from a random two-state start and in
Verilator, and ``make synth`` was run on the merged design.

UR16 to UR19 come from a review of the write-back buffer offer registered a
cycle ahead, made while its RTL was written. It was done the same way, by one
reviewer who had no part in the change and got the requirements, the
architecture note and the changed plan. Seven findings were reported, and the
rows group them by the rule they concern. The tests of these rows were run in
the simulator.

WT1 to WT9 come from a review of the write trackers behind the write-back
buffer, the partial-line entry reserved by a register and the bound on a pass's
write-backs registered at T2, before their RTL was finished. IL1 to IL4 come
from a review of the interlock change that lets a pass which writes no row of
its set release the pass of its set behind it at once. Each was done by one
reviewer who had no part in the change, got the requirements, the architecture
and interface notes and the changed plan, worked cases by reading only and ran
nothing.

PF1 to PF4 come from a review of the super-block prefetcher plan before its RTL
was written. It was done the same way, by one reviewer who had no part in the
plan, got the requirements, the architecture and interface notes and the plan,
worked cases by reading only and ran nothing. Four faults were found, and the
plan was fixed as the rows say.

BY1 to BY4 come from a review of the compressibility-aware bypass plan
before its RTL was written. One reviewer who had no part in the plan got the
requirements, the architecture and interface notes and the plan, and worked
cases by reading and with a small model of the plan's replacement rules. BY5
to BY10 come from a second review of the same feature as written into the
architecture and interface notes, by another reviewer with no part in it, who
got the requirements and the changed notes, worked cases by reading only and
ran nothing. The notes were fixed as the rows say before the RTL was merged.

UR28 to UR30 come from a second review, of the wait of an ECC invalidation
behind every source of an install of its line, of the request stage in front
of the ECC request queue, and of the write-back buffer offer ranked over the
open entries. It was done the same way, by one reviewer who had no part in
these changes, got the requirements, the architecture note and the changed
passages, worked cases by reading only and ran nothing. UR27 was found by the
pipeline model before that review.

UR25 and UR26 were found by reading ``cf_mshr`` and the port list of
``cf_bptr`` against the architecture note, not by a review of a plan. UR27 was
found by the pipeline model in its ``pipe_ecc`` run (``make model``) and then
reproduced by a directed test.

Rows UR20 to UR24 come from a review of the decompressor that takes a line in
every cycle and of the budget for streaming misses that evict dirty lines. One
reviewer who had no part in the change got the requirements, the architecture
and compression notes and the changed plan, worked cases through them by
reading only, opened no RTL and ran nothing. Findings 5 and 6 of that review
are both in UR24.

AT1 to AT5 come from a review of the AXI5 atomics plan before its RTL was
written. One reviewer who had no part in the plan got the requirements, the
architecture and interface notes and the plan, and worked cases by reading.
Five faults were found, and the plan was fixed as the rows say. AT6 to AT16
come from a second review, of the plan as written into the architecture and
interface notes with the walker's hand-off register and the new readies, by
another reviewer who had no part in it, got the requirements and the changed
notes, worked cases by reading only and ran nothing. The notes were fixed as
the rows say before the RTL was merged.

WK1 to WK4 come from a review of walk passes and requests taking turns at T0,
and WH1 to WH5 from a review of the hold of partial writes and atomics during
an invalidate that goes by walk, which WK2 led to. Each was done by one
reviewer who had no part in the change, got the requirements and the changed
architecture and interface notes, worked cases by reading only and ran
nothing. WK2 was then built by a directed test, which failed on 409 of 1,024
lines before the hold and passes with it.

That hold kept every such write for the whole walk, so WK2 is now closed set by
set, and WK3 by a counted wait. WS1 to WS10 come from a review of the set window
and the counted power-down settle as written into the architecture note, by one
reviewer who had no part in them, got the requirements and the changed
sections, worked cases cycle by cycle by reading only and ran nothing. The
notes and the RTL were fixed as the rows say. The window was then widened from
three sets to half the sets, at most 16, because with three sets an invalidate
walk under a steady stream of partial writes took about 29 cycles a pass.

Every test named below is a top-level test of ``dv/tests/tests.list``. ``make test`` runs
it in the simulator from unknown values and from a random two-state start, and in
Verilator. A test that does not pass yet carries its reason in the list and stands in the
known issues of the README. Checks marked "not run" have not been done.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - A partial write hits X, opens an MSHR with source "cache" and is
       acknowledged. A read of X dispatched right after it still hits the old
       data at T3 and returns it without the write.
     - high
     - At T3 an MSHR match takes precedence over the tag result for every
       operation.
     - test_dr1_partial_hit_then_read
   * - DR2
     - A read of X is dispatched while X's MSHR is open. The fill hands off
       and frees the entry before the read reaches T3, so the read opens a
       second MSHR and returns data without the merged write.
     - high
     - An entry whose data has arrived is closing. Ingress holds its line, and
       it hands off only when no operation on the line is left in T0 to T3.
     - test_dr2_read_before_fill_close, tagpipe model check
   * - DR3
     - Dirty X waits unissued in the write-back buffer. A partial write miss
       on X reads memory and merges onto stale bytes.
     - medium
     - A miss is sourced from the write-back buffer when it holds a full entry
       for the line.
     - test_dr3_partial_miss_queued_writeback
   * - DR4
     - X is evicted twice and has two buffer entries. The older may be issued
       last, or a read may forward from it, and the newer write is lost.
     - high
     - At most one unissued entry per line, which a new write-back replaces.
       A new entry behind an issued one waits for its B. Forwarding takes the
       youngest full entry.
     - test_dr4_evict_rewrite_evict
   * - DR5
     - An AW and an AR to X are accepted in the same cycle. The AR dispatches
       before the W beats arrive and returns old data. A read waiting for a
       credit can also be passed by a later write to its line.
     - medium
     - Ingress holds a request while an earlier-accepted request to the same
       line is still in ingress.
     - test_dr5_aw_ar_same_cycle_late_w,
       test_dr5_credits_exhausted_random
   * - DR6
     - A failed fill leaves a partial entry below the high watermark while the
       read queue never empties. A read of the line waits for its B forever,
       and a clean by address stalls the same way.
     - high
     - An entry that an MSHR or a maintenance operation waits on is issued at
       once, and every entry has an age bound.
     - test_dr6_fill_error_partial_entry
   * - DR7
     - A partial write miss is acknowledged. A clean of X passes T3 while X is
       only in the MSHR and reports completion, and the write installs dirty
       afterwards. A flush walk misses it the same way.
     - high
     - Maintenance by address and range passes the ingress hold. A walk starts
       after the MSHR and compressor entries present at its start have
       installed.
     - test_dr7_clean_after_partial_miss,
       test_dr7_flush_under_writes
   * - DR8
     - A scrub finds a single-bit error in a slot that a same-size write
       rewrites one cycle later. The correction lands afterwards and restores
       old data. The ECC invalidation of a clean line has the same race.
     - high
     - The scrub read, check and correction are one command of the in-order
       data path. The ECC invalidation checks that the line is still clean and
       owns the same slots.
     - test_dr8_scrub_vs_same_size_write,
       test_dr8_ecc_invalidate_vs_write
   * - DR9
     - Hit data written to the return buffer and read back gives the first R
       beat at cycle 9 for raw lines and 12 for compressed lines.
     - high
     - The R register is loaded straight from the SECDED or decompressor
       output when the read is its ID's oldest and R is idle.
     - test_dr9_idle_hit_latency
   * - DR10
     - Victim choice, free-map merge, victim lines and a second allocation
       pass in series at T3 take about 4.1 ns against 3.125 ns.
     - high
     - Everything that depends only on the set state moves to T2. T3 keeps one
       merge and one priority pass, with no fifth stage.
     - test_dr10_same_set_back_to_back, synthesis timing of cf_tagpipe and
       cf_bptr at full size (not run)
   * - DR11
     - An MSHR credit lives about 70 cycles, and memory backpressure adds 6
       more. Streaming misses then reach 84% of the downstream R beats.
     - medium
     - Fills with only read targets take the fast path and free the entry on
       hand-off. The backpressure profile of the measurement is specified.
     - test_dr11_streaming_miss_utilization
   * - DR12
     - One-beat reads of compressed lines hold the decompressor for two
       cycles each, capping R at 50%.
     - medium
     - None in the design. The targets are measured on line-sized reads, and
       the one-beat limit is documented and reported.
     - test_dr12_line_read_utilization
   * - SR1
     - A fill takes the fast path while a partial write to its line is in T2.
       The write joins the entry as it is freed and is never merged, or it
       misses a cycle later and starts a second fill.
     - high
     - The closing hold starts at the first beat. The fast path is taken only
       if no operation on the line is in the input register or T0 to T3 then.
     - test_sr1_fast_path_vs_late_write
   * - SR2
     - An install evicts dirty X and its victim read is still in flight. A
       newer write-back of X overwrites the unissued entry, and the late victim
       data then replaces it.
     - high
     - A new write-back takes a new entry and drops the line's unissued
       entry. Victim data for a dropped entry is never used.
     - test_sr2_victim_data_vs_newer_writeback
   * - SR3
     - A partial write hits a dirty line with a double error. The merge
       installs the line with fresh check bits, and later reads return
       corrupt bytes with OKAY.
     - high
     - A clean line is refetched from memory and merged. A dirty line is
       installed poisoned, raw and with check bits forced uncorrectable.
     - test_sr3_partial_write_double_error
   * - SR4
     - A flush finds no dirty line and completes while an earlier eviction of
       X is still queued. A reset then loses X.
     - high
     - Completion waits for the B of every buffer entry in the operation's
       scope that existed when its last pass finished.
     - test_sr4_flush_waits_for_queued_writeback
   * - SR5
     - Reset release and the power acknowledge enter flops without
       synchronizers. Flops leave reset in different cycles and the
       initialization walk can skip a set, and the sequencer can go
       metastable.
     - high
     - A reset synchronizer with asynchronous assertion and synchronous
       release, and a two-flop synchronizer on each acknowledge, behind
       wrappers.
     - recovery and removal timing of the internal reset (not run),
       test_sr5_power_ack_sync
   * - TR1
     - Installs A and B of set S are granted two cycles apart with a pass of
       another set between them. A writes S at T3 while B's array read has
       already been sampled, and only the pass in T2 is forwarded, so B
       reaches T2 with the rows from before A and a slot gets two owners.
     - high
     - T3's rows go to a write register that drives the array write ports in
       the next cycle, and every pass of the set that has sampled its read
       (T2, holding entries, T1) takes its rows from that register.
     - test_stall_same_set_after_stall, test_dr10_same_set_back_to_back,
       test_rand_capacity_s1 to s4 (ownership checker)
   * - TR2
     - An install's write command waits in the full command queue, but its
       compressor entry is freed when T3 pushes it. The next hand-off reuses
       the entry and ``cf_data`` writes another line into the install's slots.
     - high
     - A command that reads a compressor entry frees it only when ``cf_data``
       takes it from the queue head. ``install_done``, sent when the install
       leaves T3, tells the compressor that such a command is still due.
     - test_stall_data_queue_full, test_stall_victim_reads
   * - TR3
     - With the registered lookup a pass with k write-backs holds T3 for
       k + 1 cycles. A stream whose every evicted super-block holds one dirty
       line falls to 0.40 lines per cycle, and the plan's rule "used while T3
       still presents the same address" allowed no pipelining at all.
     - medium
     - Superseded by the fourth review: a pass takes all its entries in the
       cycle it leaves T3, and its victim reads wait in its command queue
       entry, so T3 no longer holds one cycle per write-back.
     - test_dr11_streaming_miss_utilization (clean stream),
       test_dr11_streaming_dirty_utilization (dirty streams, known failure,
       see UR12)
   * - TR4
     - An entry's AWVALID is up but not yet accepted when a new write-back of
       the same line overwrites it. The W beats then carry the old line and
       the newer data is lost at the B.
     - medium
     - An entry counts as issued from the cycle its data is read for the
       downstream write, before AWVALID rises, and its data is frozen from
       then.
     - test_stall_writeback_refused, test_dr4_evict_rewrite_evict
   * - TR5
     - A read of L waits in the holding queue behind a T3 stall while L's
       MSHR closes. The closing and fast-path rules named only T0 to T3, so
       the MSHR hands off and the read later hits data older than an
       acknowledged write.
     - medium
     - The holding queue is part of every busy list (ingress hold, MSHR
       closing, fast path), and the old five-cycle bound on closing is gone.
     - test_stall_writeback_refused (same-line passes behind the stall),
       test_rand_hot_lines_s1 to s4
   * - TR6
     - A read of a clean line in region 3 waits in the command queue when the
       power-down walk evicts the line. No write-back is made, so
       ``pd_req_o`` rises at once and the queued read reads an unpowered
       region.
     - high
     - Power-down also waits until ``cf_data`` has executed every command
       queued before the walk's last pass left T3.
     - test_power_down_under_traffic (no region enable between request and
       power-up, from the RAM probes)
   * - TR7
     - Slice 0 is asked to invalidate the last super-block of the address
       space, which holds none of its lines. The first line address wraps to
       0, the range looks larger than the slice, and the walk drops every
       line of slice 0.
     - medium
     - First and last line addresses carry a carry and a borrow bit, a range
       with no line of this slice is empty before the method is chosen, and
       the line rule is stated once.
     - test_maint_range_clean, test_maint_range_invalidate,
       test_maint_range_clean_invalidate (address of another slice, empty
       range, and a range in the last super-block of the address space)
   * - TR8
     - An install waits in T2 behind a stall while a quota is lowered. Three
       rules in the plan gave different placements for it.
     - low
     - One rule: a pass uses the quota and occupancy of its last cycle in T2.
     - test_part_quota_lowered (checked after a settling time, not to the
       cycle)
   * - TR9
     - Forwarding and the interlock driven from T3's combinational outcome,
       and the command queue bypass in front of the data macros, bring back
       long paths to macro pins.
     - low
     - Forwarding and the interlock use the registered write and a set
       compare registered at T2 entry. The region macros' pins are driven
       from registers only.
     - make synth (see the README for its worst slack)
   * - UR1
     - A read of L is offered in the cycle of L's first fill beat and
       granted, because the closing bit is set only at the end of that cycle.
       The plan still said that ingress dispatches nothing from the beat
       cycle on, and its hold list named T0 and the cycle after T3 while the
       one-cycle-ahead check leaves the cycle after T3 out, so an
       implementation could put an unregistered closing bit on the grant path
       or lose a cycle on every same-line pair.
     - low
     - The hold list is stated for the offer cycle and says that it is
       checked one cycle ahead. The closing rule says that a request granted
       in the beat cycle joins the closing entry, and that an offer of the
       line is withdrawn from the next cycle.
     - test_offer_withdrawn_by_closing, test_offer_bypass_idle (same-line
       pair granted five cycles apart), test_fast_path_same_cycle_dispatch
   * - UR3
     - A fast-path fill writes its return slot one downstream beat at a time.
       A two-beat read that is picked after the first beat reads its second
       half before the late second beat is written, and R returns stale data
       with OKAY.
     - high
     - Each half of a slot has a ready bit. A slot is eligible once its first
       half is ready, and the current read issues its second half only when
       that half is ready. The MSHR walker writes both halves in one cycle, and
       the halves from ``cf_data`` come at most one cycle apart.
     - test_rbuf_pick_waits (two-beat reads picked before their second half
       is ready), assertion read_half_written in every test
   * - UR4
     - An illegal read, or a read of a failed fill, owns a slot that no RAM
       write fills. It never becomes eligible, and every later read of its ID
       hangs.
     - medium
     - An illegal read has both ready bits set at allocation and answers zeros
       with SLVERR. The MSHR walker sets both ready bits with the error flag
       for a failed fill.
     - test_rbuf_pick_unwritten_slots, test_illegal_requests
   * - UR5
     - A compressed read's lower half is written to the buffer while R is busy.
       R is idle when the upper half arrives, the read issues straight with the
       upper half first, and the pick register issues it a second time.
     - medium
     - A read issues straight only when ``cf_data`` gives its first half in
       that cycle and the pick register is empty. A half arrives once, so a
       slot that is eligible can never issue straight.
     - test_rbuf_pick_waits (second halves given alone with the straight path
       free), assertion straight_never_picked in every test
   * - UR6
     - Read literally, a two-beat read keeps the current-read register for two
       cycles after its issue, which gives two R beats in three cycles, and the
       output queue depth was not given.
     - low
     - The plan gives the issue cycles (one RAM read in every cycle under
       load) and the two-beat output queue with its room rule.
     - test_dr12_line_read_utilization, test_rbuf_pick_waits
   * - UR7
     - The leave of T3 now waits on the count of write-backs, which comes from
       the T3 decision (own and victim slot removal, free-map merge, victim
       choice), and the leave drives many load enables.
     - medium
     - A bound on the write-backs from the T3 registers alone (dirty group
       lines, dirty victim candidates once per line, the install's own line)
       lets a pass leave in its first cycle. Otherwise the exact count is
       registered and used from the second cycle, with the decision's inputs
       held. Allocations take effect in the buffer one cycle after the leave.
     - make synth (worst path through the leave in the README),
       test_dr11_streaming_dirty_utilization (bound_holds_a and count_held_a)
   * - UR8
     - Step 5 of the allocation asked for more free entries than T3 outputs
       (k + 1 against k), so the model and the RTL could differ by one entry.
     - low
     - One condition: a pass with k write-backs leaves when k is no more than
       the entries offered. Eight write-backs need eight entries.
     - test_stall_writeback_refused (T3 fills all 16 entries)
   * - UR9
     - A clean of L waits for entry E1, which is still unissued. A later
       write-back of L drops E1, E1 is freed when its data lands, and DONE
       rises while the newer entry is unissued. A reset then loses the data.
     - medium
     - A dropped entry stays allocated until its data has arrived and the entry
       that replaced it has been freed, so every snapshot holding it waits for
       the newer write.
     - test_victims_clean_waits_for_replacement
   * - UR10
     - E1 of L is issued and waits for its B, E2 waits behind it, and E3 drops
       E2. Nothing made E3 wait for E1, so two writes of L could be out.
     - medium
     - A new entry waits for the B of the line's issued entry whatever it
       drops. This was already so in the RTL, and the text now says it.
     - test_victims_drop_behind_issued (B withheld, at most one write of a line
       outstanding)
   * - UR11
     - A read of L misses while L's victim data is still queued. The MSHR waits
       for the entry's B and reads memory, and a write error on that B makes
       the read return the line from before the eviction.
     - medium
     - No change. An entry that waits for victim data was never forwarded, and
       data lost to a failed write-back is the stated outcome of a write
       error. Without an error the read returns the evicted line.
     - test_victims_read_while_queued (reads that meet queued victim data)
   * - UR12
     - With compressed dirty victims the data path runs four victim reads on
       alternate cycles and then four writes, 0.364 lines per cycle, below the
       0.425 of the downstream target that the plan claimed.
     - medium
     - The claim is withdrawn. The plan gives both bounds (data path for
       compressed victims, write-back buffer for raw ones), and the dirty
       streams are measured and listed as a known failure.
     - test_dr11_streaming_dirty_utilization (known failure)
   * - UR13
     - The ECC queue bound counted four commands in the data command queue.
       Once a queue entry holds a pass's victim reads and its own command, the
       queue holds up to 36 commands, and the bound holds only because victim
       reads never ask for an invalidation, which the plan did not say.
     - low
     - The bound counts queue entries, one per pass, and states that only a
       pass's own command can ask. An assertion in ``cf_data`` checks that every
       read for the write-back buffer is of a dirty line, and the request logic
       ignores that sink.
     - victim_read_dirty_a and the queue's never_full_a in every top-level
       test, test_stall_victim_reads, test_victims_queue_full_depth,
       test_ecc_invalidation_burst
   * - UR14
     - The plan gave seven cycles from a scrub grant to its check. The idle
       pipeline gives five, and the next grant follows one cycle later, so a
       test of the scrub rate with a short interval could not tell which
       figure was meant.
     - low
     - Both notes give one figure: scrub passes are at least six cycles
       apart on an idle slice.
     - test_scrub_shortest_spacing
   * - UR15
     - A clean writes a dirty line with a bad sub-block back as decoded and
       leaves it clean. The next scrub pass or read then has it invalidated,
       and later reads return the decoded data with OKAY, while the plan said
       that reads answer SLVERR until a full write.
     - low
     - No change of the design, because memory already holds the decoded data
       once the clean has written it back. Both notes state that a clean ends
       the SLVERR period and what memory receives.
     - test_scrub_double_error_cleaned
   * - UR16
     - A partial line is taken in one cycle and the next request is presented
       in the following cycle. If that request counted as waiting at once, the
       port and an install leaving with k equal to the count could take the
       same entry. The plan tied the count of one less to two different
       conditions, and said "the highest offered entry", which can be read as
       the highest of the eight listed entries, which T3 also takes. With the
       rule of two, T3 could take every entry that appears while one is
       offered, and keep the partial line waiting.
     - high
     - One registered bit marks a waiting request: valid and not taken in the
       cycle before. It makes the port ready and reduces the count, so a
       request after a handshake starts at its first cycle. The port takes
       the highest entry of the offered mask, and it is ready whenever one
       entry is offered, because T3 can never reach that entry. An assertion
       checks that the port and a T3 allocation never name the same entry.
     - test_wb_offer_partial_lines (partial lines taken in the cycle after an
       allocation, and with nine or more entries offered). A take in the same
       cycle as an allocation was not reached there, and is left to the
       assertion in every top-level test.
   * - UR17
     - With four entries offered and a partial line waiting from the next
       cycle, an install that takes all four leaves nothing, and a count of
       one less could wrap to its highest value. The plan gave no reset value
       for the offer.
     - high
     - The count stops at zero, and an assertion holds it equal to the
       offered entries less the waiting bit. Reset sets the offer to every
       entry, with known values from the first cycle.
     - test_wb_offer_partial_lines (cycles with a partial line waiting and
       nothing offered), test_wb_offer_reset_waiting
   * - UR18
     - A pass whose bound fits the count but that stays in T3 for lack of
       command queue room leaves in a later cycle. If its exact k were
       registered only when it waits for entries, its limit would be stale
       and the next pass could take its entries again. The drain list also
       named "T3 is waiting" without saying what waiting is.
     - medium
     - Every pass registers its exact k in its first cycle, and a pass that
       leaves later gives that k as its limit. The drain trigger is a pass
       that stays in T3 because its bound, and from its second cycle also
       its k, exceeds the count offered.
     - test_wb_offer_queue_stalled_leave
   * - UR19
     - A clean by address leaves T3 and takes an entry that is written in the
       next cycle. The finding asked whether completion, which waits for the
       entries present when the last pass has left, could miss it.
     - none
     - No change. The operation reads the busy entries two cycles after its
       last pass leaves, once its count of passes in flight has dropped, and
       the new entry is busy from that cycle. The note now says when new
       entries become busy.
     - test_wb_offer_clean_own_writeback (one clean leaving in its first
       cycle and one from a later cycle)
   * - UR20
     - A compressed read for a return slot with a malformed stream enters the
       decompressor one cycle before a good victim read. When its upper half
       is written, the first output holds the victim's flag, so a plan that
       gave the malformed flag only with words 0 to 7 would answer the second
       beat OKAY, and the MSHR would merge onto a malformed line.
     - high
     - Each output carries the malformed and SECDED flags of its own line. The
       RTL already did, and the plan's table now says so. An assertion in
       ``cf_data`` checks that both halves of a line carry the same error
       flag.
     - comp_roundtrip and comp_roundtrip_s2 (malformed and good lines side by
       side in both orders, checked against the reference decoder),
       test_victims_decomp_error_beside_line, dec_halves_agree_a
   * - UR21
     - At 0.425 lines per cycle T3 is 85% busy, and the measured interlock
       cycles alone use up what is left. Credit life, compressor entries and
       the write-back buffer were missing from the budget, and the plan gave
       no conclusion for the dirty streams.
     - high
     - The plan gives the T3 allowance, the credit, compressor-entry and
       write-back entry lives and the window counts before and after the
       change. The target is not reached, and the write-back buffer's 16
       entries bound both streams.
     - test_dr11_streaming_dirty_utilization (known failure)
   * - UR22
     - Runs of four reads of one super-block are the normal streaming
       traffic, and three interlock cycles per run do not explain the 97
       measured. The plan named neither.
     - medium
     - The plan states the rule for runs of four and names the other cause,
       an install in T2 behind a pass that can change occupancy. No change of
       the interlock is part of this change, so its bubbles stay in the
       budget.
     - test_dr11_streaming_dirty_utilization (known failure). A directed test
       that counts bubbles per run is not written.
   * - UR23
     - An install whose bound exceeds the entries offered leaves only once its
       exact count fits, which can take several B responses, not from its
       second T3 cycle.
     - medium
     - The text now says that the pass leaves once its exact count fits, and
       the window counts give the hold cycles.
     - test_dr11_streaming_dirty_utilization (known failure)
   * - UR24
     - The plan did not say whether the decompressor input can refuse a line,
       which would move halves into cycles reserved for other reads. It also
       said that words 8 to 15 refer only to words 0 to 7, while words 12 to
       15 may use words 8 to 11.
     - low
     - The text states that the decompressor never refuses a line after the
       first cycle out of reset and never stalls, and which words each stage
       reads. ``cf_data`` asserts that the input is ready whenever it offers a
       line.
     - comp_roundtrip and comp_roundtrip_s2 (a line taken in every cycle of
       valid input), dec_ready_a in every top-level test
   * - UR25
     - A partial write hit on a dirty line with a bad sub-block opens an MSHR
       entry, and a full write joins it before the old line arrives. The full
       write replaces every byte, but the line was installed poisoned, so its
       reads answered SLVERR until a later full write. This was found by
       reading ``cf_mshr``.
     - medium
     - A merged write with every strobe set clears the entry's poison, as a
       full write hit does. Partial writes keep it, whatever their strobes
       cover together.
     - test_poison_full_write_merge, test_poison_partial_write_merge
   * - UR26
     - The port contract of ``cf_bptr`` was not written down, and its
       testbench named a super-block victim on ``evict_group_i`` as well as on
       ``super_victim_i`` and never raised ``block_i``. A copy of the RTL that
       ignored ``block_i``, and one that left the lines of ``evict_group_i`` in
       the new row, both passed it.
     - low
     - The architecture note gives the contract of every port. The testbench
       drives each legal combination (placements with and without a
       super-block victim, refused installs, present lines that are not
       placed, maintenance evictions) and checks the new row whenever the
       row is written. Both faulty copies fail it.
     - bptr, bptr_s2
   * - UR27
     - A read of a clean line X finds an uncorrectable error and asks for its
       ECC invalidation, and a full write of X goes to ``cf_comp`` once the
       read has left T3. The invalidation's check saw T1 to T3 and the
       holding queue but not ``cf_comp``, so T0 granted it, and two cycles
       later granted the install of X, which has no line check. Both were in
       the tagpipe together and ``one_pass_per_line_a`` failed. The data
       stayed correct, because the interlock kept the install a cycle behind.
     - medium
     - The invalidation also waits while X has a ``cf_comp`` entry, is offered
       to ``cf_comp`` or has an MSHR entry. Ingress holds X from the second
       cycle of the offer, and the check counts from its fourth cycle, so a
       full write already on its way to ``cf_comp`` is seen. An invalidation
       granted after the install finds X dirty and leaves it.
     - test_model_ecc_pass_then_install (write delay and queue position
       swept), test_model_refetch_fill_error (an MSHR entry of the line).
       Both count invalidations granted beside a source of an install.
       ``one_pass_per_line_a`` is asserted in every top-level test.
   * - UR28
     - An ECC invalidation counted its line check from the fourth cycle of its
       offer, on the assumption that a full write picked just before the
       ingress hold reaches ``cf_comp`` by then. The write can wait in the
       ingress offer register and in its data read for the read port that
       ingress shares with ``cf_mshr``, and the plan did not say that the
       offer of the invalidation is never broken by a walk pass.
     - medium
     - The check also covers a full write of the line in the ingress offer
       register and in its data read. The note states that ``cf_maint`` keeps
       an offer that is not taken selected, so no walk pass comes between.
     - test_model_ecc_pass_then_install, test_model_refetch_fill_error (each
       counts invalidations granted while the line is on its way to an
       install). No test holds the shared read port during the wait.
   * - UR29
     - The plan spoke of "a request" in the stage in front of the ECC request
       queue, which takes up to five in a cycle, and did not define the rank
       of an entry of the write-back buffer that is not offered.
     - low
     - The note states that the stage registers every lane and never refuses
       one, and that the room assertion counts them at the entry write. The
       rank is defined for every entry as the number of offered entries
       below it, and the assertions ``offered_rank`` and ``offered_list``
       hold it.
     - inv_queue (fills all 18 entries), test_ecc_invalidation_burst,
       test_wb_offer_partial_lines
   * - UR30
     - The interlock that costs an install one cycle behind a pass that can
       change occupancy did not name the passes, and an ECC invalidation in
       T3 ahead of an install of the same partition is a common pair under
       the new wait.
     - low
     - The note lists the passes that change occupancy, the ECC invalidation
       among them, as the RTL already does.
     - test_model_ecc_pass_then_install
   * - WT1
     - A new write-back of a line whose earlier write waits for its B in a
       tracker found no issued entry of the line, so it took no dependency
       and was sent while the older write was still outstanding. A
       dependency on a tracker whose B arrived in the allocation cycle would
       have left the entry waiting forever.
     - high
     - At allocation the new line is compared with every busy tracker and
       with the tracker taken in the same cycle, and the dependency is set
       only if that tracker is still busy in the next cycle. A replacing
       entry inherits the dependency of the entry it drops.
     - test_tracker_clean_waits_for_b (a line written again while its first write has no B), the monitor check of one write of a line at a time in every top-level test, one_write_per_line_a of ``make formal``
   * - WT2
     - A miss that reached T3 in the cycle the master took the entry's line
       asked for a forward, and the entry could be freed and taken again
       before the forward read it.
     - high
     - A miss forwards only from an entry that the registered state shows
       unissued. An issued entry is treated like a tracker, and the miss
       waits for the B and reads memory. The forward pins the entry from the
       next cycle, before the master can take its line.
     - test_tracker_read_sent_line, the monitor check that a forward names a queued entry in every top-level test
   * - WT3
     - The completion snapshot taken in the cycle of the last leave missed
       the pass's own new entries, and an entry issued in the snapshot cycle
       left with its mark before its tracker was busy.
     - high
     - The snapshot is taken when the pass's own entries are busy, and it
       also marks the tracker of any marked entry issued in that cycle. The
       power-down drain follows the same rule.
     - test_tracker_clean_waits_for_b, test_wb_offer_clean_own_writeback
   * - WT4
     - Marks that stayed on trackers after their B rode on unrelated writes
       when the tracker was taken again, so DONE could wait as long as
       traffic kept the trackers busy.
     - medium
     - A mark is cleared in the first cycle its entry or tracker is not
       busy, and the wait ends when no mark is left.
     - test_tracker_clean_waits_for_b. No test holds a tracker busy across reuse during a clean.
   * - WT5
     - An entry dropped by an entry that was itself dropped never followed a
       tracker, so it was never freed and a clean or power-down drain that
       held it hung.
     - medium
     - When an entry is dropped, every dropped entry that followed it moves
       to the new entry in the same cycle.
     - test_victims_clean_waits_for_replacement. No directed test builds a chain of three drops.
   * - WT6
     - A partial line announced while a leaving pass took the last offered
       entries could reserve one of them, so two writes landed in one entry.
     - medium
     - The reserved entry is never one that the limit of the same cycle
       withholds, and the count offered drops by one while an entry is
       reserved.
     - test_wb_resv_part_last_free, test_wb_resv_part_same_entry
   * - WT7
     - A bound computed at T2 over the allocatable regions of T2 fell short
       of k when a region became allocatable, or started to power down,
       between T2 and T3.
     - low
     - The bound counts the dirty victim candidates of all four regions, whatever is allocatable, and an install's own dirty line. ``bound_registered_a`` checks it against the bound of the T3 registers.
     - bound_holds_a and bound_registered_a in every top-level test, test_power_down_under_traffic
   * - WT8
     - The throughput budget still gave the old entry lives and concluded
       that the dirty streams miss the target.
     - low
     - The budget gives the entry and tracker lives of the new buffer and the
       figures measured by the streaming test.
     - test_dr11_streaming_dirty_utilization
   * - WT9
     - The interface note spoke only of buffer entries in the completion and
       power-down rules and for a failed write-back, and said that memory
       holds the written line also after an error response.
     - low
     - The note names sent writes in both rules, frees the tracker on an
       error response, and says that a read near a failed write-back may
       return either line.
     - test_tracker_writeback_error, test_tracker_clean_waits_for_b
   * - IL1
     - The throughput budget still said that T3 is empty after any same-set
       pair, and it counted install bubbles on one set only, while the
       occupancy hold applies across sets.
     - low
     - The budget names both holds as they now are.
     - test_dr11_streaming_dirty_utilization
   * - IL2
     - The measured table of the dirty streams came from the run before the
       change, and the text presented it as the current result.
     - low
     - The text gives the figures of the changed design and says that the
       table was measured before it.
     - test_dr11_streaming_dirty_utilization
   * - IL3
     - The reason why T3 can allocate write-back entries without a lookup
       rested on the removed rule that a same-set pass reaches T3 two cycles
       after a leave.
     - low
     - The reason now rests on every pass that can take entries writing rows,
       so the interlock still holds the next pass of its set. An assertion
       checks that a pass that releases its set takes no entry.
     - released_takes_no_entry_a and rows_kept_writes_nothing_a in every
       top-level test
   * - IL4
     - The note called the same-set hold the only interlock.
     - low
     - The note names both holds.
     - not a behaviour, no test
   * - PF1
     - Prefetching is on for partition 0 only, and a DMA stream in partition 1
       keeps 24 misses in flight. A CPU miss to line 0 of a super-block queues
       prefetches of lines 1 to 3, which wait for 9 free credits. The CPU's
       next read of line 1 holds behind the queued prefetch of its line until
       the DMA ends, and every later read of its ID waits behind it in R order.
     - high
     - The 9-credit reserve is checked when a prefetch is inserted, and in the
       queue a prefetch needs one credit like a read. A queued prefetch never
       counts as an older entry of its line, in the eligibility rule or in the
       bypass check.
     - test_pf_demand_passes_queued_prefetch
   * - PF2
     - A prefetch of a line allocates an MSHR entry. A partial write to the line
       joins the entry and is acknowledged. The fill merges the write, and the
       line is installed clean as a prefetch. It is later evicted without a
       write-back and the write is lost.
     - high
     - The flag at hand-off decides. Only an entry that no demand joined
       installs clean with the prefetched bit and no LRU update. A joined entry
       installs like any fill.
     - test_pf_partial_write_joins, test_pf_full_write_joins, random profiles
       with the prefetcher enabled
   * - PF3
     - A prefetch dropped at T3 for a write-back buffer entry of its line
       returns its credit in that cycle. The credit count feeds every queue
       entry's eligibility and the pick into the ingress offer register, so 16
       line compares at T3 land on the ingress offer path.
     - medium
     - A dropped prefetch's credit is returned from a register one cycle after
       it leaves T3.
     - make synth at full size, test_pf_line_in_write_back_buffer
   * - PF4
     - The traffic of the second prefetch target paced like the first (one read
       in flight, one miss per 75 cycles). Windows of 64 issued prefetches
       step the degree down by one, so degree 0 is reached after about 6,450
       cycles, and every miss until then issues prefetches.
     - medium
     - A window under the low threshold sets the degree to 0. The target is
       stated with 16 IDs and 4 reads in flight each.
     - test_pf_random_sparse_traffic, test_pf_throttle_window_drop
   * - BY1
     - Mixed traffic with mode off at 64 sets, 16 one-sub-block working-set
       lines per set, one per super-block. A raw line takes the cold group's
       super-block victim, a working-set line, but the next raw install in
       that group evicts the raw line, since it frees 4 sub-blocks against 1.
       With 8 or more raw lines per set per round the reduction that the
       policy gives falls to 26% and below.
     - medium
     - The mixed-traffic target uses 16 working-set lines and 2 raw lines per
       set per round, where a model of the rules gave 49% (dueling) and 53%
       (aware) fewer downstream reads and about 90% fewer row writes, against
       targets of 35%, 40% and 50%.
     - test_bypass_target_mixed_64sets in modes off, dueling and aware (at 64
       sets, as the target is stated)
   * - BY2
     - Phase change from a saturated 8-bit selector with 4 leader sets per
       policy. Only the 4 aware leader sets count down, so the followers
       return to normal in round 6 to 11, and follower hits in round 8 can be
       21%.
     - medium
     - The selector is log2 of the leader sets per policy plus 4 bits (6 bits
       at 64 sets, 9 at full size). The second phase starts from a saturated
       selector with a working set of at most half the cache.
     - test_bypass_target_phase_64sets, test_bypass_target_phase
   * - BY3
     - Dirty raw X is evicted to an unissued entry E. A read of X is sourced
       from E and answered, and its install is bypassed. E's write-back gets
       SLVERR. The next read of X misses and returns memory's old contents.
     - low
     - Only fills whose MSHR entry had source memory are candidates.
     - test_bypass_forwarded_fill_write_back_error
   * - BY4
     - Prefetcher off, in a leader set. A partial write hits a clean line whose
       old copy has an uncorrectable error and refetches from memory with
       source cache. That read makes no selector count, so a selector
       predicted from downstream reads is off by one.
     - low
     - The selector counts every downstream read that an MSHR entry issues,
       unless the entry is a prefetch entry that no demand has joined.
     - test_bypass_refetch_counts_in_selector
   * - BY5
     - Mode 1. Three misses in normal leader sets are handed to the read queue
       while memory holds ARREADY low, and the selector counts them. MODE is
       then written to 2, and the ARs complete later. A selector predicted
       from AR handshakes misses those three counts, and every later follower
       decision differs.
     - medium
     - The count is made at the hand-over to the read queue under the mode of
       that cycle, and the notes say so. The selector is predicted exactly
       only where the mode is written with no downstream read outstanding and
       the prefetcher disabled, and within bounds elsewhere.
     - the selector check of the random profiles,
       test_bypass_mode_changes_under_traffic
   * - BY6
     - A region is powered down. A raw candidate always has fewer allocatable
       regions with a free slot than its size, so it counted as needing a
       victim, advanced the install count and counted as bypassed although no
       victim could make room. At a count of 31 it was chosen for install,
       placed nowhere and counted nowhere.
     - low
     - A line larger than the number of allocatable regions is not a
       candidate.
     - test_bypass_power_down_under_traffic
   * - BY7
     - The note claimed that no power-of-two stride of sets falls on one
       leader kind alone. A stride of 64 sets at full size, or of 16 at 64
       sets, fixes the offset and meets one leader kind only.
     - low
     - The note gives the strides that meet both kinds (up to 2^5 sets at full
       size, 2^2 at 64 sets).
     - not a behaviour, no test
   * - BY8
     - A pass held in T2 across a write of ``BYPASS_CTRL`` could use either
       value, the interface said "enter T2 after the write", and a candidate
       moving to T3 in the cycle that MODE became 0 left open whether the
       clear or the advance of the install count wins.
     - low
     - The register changes at the end of the APB access cycle, a pass uses
       the values of its last T2 cycle, the clear wins, and the every-32nd
       rule is stated from mode off.
     - test_bypass_every_32nd, test_bypass_mode_changes_under_traffic
   * - BY9
     - A prefetch entry that a demand joined counts as late. Its fill installs
       as a demand fill and, when bypassed, was counted useless as well.
     - low
     - Only a bypassed prefetch fill whose flag was still set at hand-off
       counts as useless.
     - test_bypass_prefetch_fill
   * - BY10
     - The leader sets of the reduced configurations were not given, the
       formal configuration has no follower set, and the reset value of
       ``BYPASS_STATUS`` was given as "midpoint".
     - low
     - The architecture note lists the leaders of each configuration,
       elaboration fails when 2K exceeds W, and the reset value is 0x100 at
       full size (0x020 at 64 sets).
     - tagpipe_bypass (leader decode at 16, 64 and 2,048 sets),
       test_register_map
   * - AT1
     - Random atomics from 16 IDs on lines spread over the sets. Each is a
       partial-write hit whose entry has one target, and one walker serves
       every entry. A walker that waits for the arithmetic holds each atomic
       about 5 cycles, so at most one atomic per 5 cycles completes against
       the target of one per 4.
     - high
     - A walk whose only target is an atomic holds the walker at most 3
       cycles. The next entry's walk overlaps the arithmetic and the merge,
       and only the next target of the same entry waits for the result.
     - test_atomic_target_random_throughput
   * - AT2
     - An illegal AtomicLoad with AWLEN 1. One W beat was taken and one R beat
       sent, while the manager sends two W beats and expects two R beats, so
       the second W beat became the data of the next write and RLAST came a
       beat early.
     - medium
     - All AWLEN + 1 W beats are accepted, as for any illegal write. R answers
       SLVERR in AWLEN + 1 beats, or half that and at least one for the
       AtomicCompare code.
     - test_at2_illegal_atomics
   * - AT3
     - An 8-byte AtomicSwap on a cached one-sub-block line writes a random
       value into two zero words, so the line needs two sub-blocks. In a full
       set a victim is taken, and a dirty victim is written back, while the
       target said that an atomic on a cached line sends nothing downstream.
     - medium
     - The target says no read and no atomic downstream. The victim
       write-backs of a result that changes the line's size are those of any
       size-changing write hit.
     - test_at3_atomic_growth_full_set, the downstream check of the atomic
       tests
   * - AT4
     - An AR and an AtomicLoad with the same ID are accepted in one cycle. The
       read order list links one slot a cycle, so one link is lost, that slot
       never heads its ID, and every later R of the ID hangs.
     - low
     - Both slots are linked in that cycle, the atomic's first. A directed test
       uses a manager that breaks the AXI5 ID rule.
     - test_at4_ar_atomic_same_cycle
   * - AT5
     - The plan named the new input AWATOMIC, while AXI5 calls it AWATOP. The
       latency target put the W beat in the AW cycle, but the port takes W
       only after its AW.
     - low
     - The input is ``s_axi_awatop_i``. The latency is counted from the AW
       handshake, with the W beat offered from the next cycle.
     - test_atomic_target_idle_latency
   * - AT6
     - An entry whose only target is an atomic goes to the hand-off register
       and stays valid and closing. Under a rule of "closing and clear of the
       pipeline" alone, the idle walker picks it again, reads a write slot that
       may already belong to a new AW, applies the atomic twice and completes
       it twice.
     - high
     - An entry's complete bit is cleared when its walk is chosen, so it is
       never chosen again. The note says so.
     - the one-completion check of the slice monitor in every atomic test
   * - AT7
     - A failed fill with targets [partial write, atomic] hands its last
       atomic to the hand-off register, which installs the bad fill dirty. A
       poisoned line with the same targets is installed without its poison.
     - medium
     - Only an entry whose last atomic was performed on a good line goes to
       the register, and the register carries the poison flag. Others end in
       the walker as before.
     - test_atomic_fill_error, test_atomic_double_error
   * - AT8
     - The register frees an entry in the cycle that the walker frees another
       (a failed read-only fill). A credit return of one a cycle loses a
       credit each time, and 32 losses stop every read and partial write.
     - medium
     - ``cf_mshr`` returns up to two credits a cycle.
     - test_random_atomics, test_atomic_target_random_throughput, and the
       ``cf_mshr`` unit test's credit count
   * - AT9
     - The register and a fast fill both feed the second input of
       ``cf_comp``. The register could enter between a fast fill's two beats,
       or wait without limit behind a stream of fast fills.
     - medium
     - The input is granted a line at a time. A fast fill that has sent its
       first beat keeps it, and the register wins over a fast fill that has
       not started.
     - test_random_atomics_prefetch_bypass
   * - AT10
     - Contended counter: each entry collects about two atomics, and the walk
       with the chained atomic waiting for the line register, the install and
       the next read of the line take 33 cycles, 16.5 per atomic against one
       per 16.
     - high
     - A chained atomic's write slot is read during the arithmetic and takes
       the result line from ``cf_mshr_atomic``. The note gives the budget of
       about 15.5 cycles.
     - test_atomic_target_contended_counter
   * - AT11
     - The idle budget put T3 at cycle 7 and two decompressor cycles on a
       compressed line. Recomputed, T3 is at 6 and the decompressor adds four.
     - low
     - The note gives the corrected budget, 15 to 17 cycles raw and 19 to 21
       compressed against 20 and 24.
     - test_atomic_target_idle_latency
   * - AT12
     - The AR acceptance rule named the return slots only, although an AR
       also needs a queue entry and AW now takes one as well.
     - low
     - The interface note states that AR needs two free queue entries.
     - test_at4_ar_atomic_same_cycle
   * - AT13
     - 63 reads and one atomic hold every return slot while RREADY is low. AW
       then waits for plain writes too, which the interface did not say.
     - low
     - The interface note says so.
     - not a change of behaviour, no test
   * - AT14
     - The maintenance row said that a clean ordered before an atomic leaves
       the line to be fetched again, which contradicts the check that an
       atomic on a cached line reads nothing downstream.
     - low
     - Only an invalidate or clean-and-invalidate ordered before the atomic
       makes it fetch the line.
     - not a change of behaviour, no test
   * - AT15
     - A full write and an atomic waiting on one poisoned line, or on one
       failed fill, had no stated outcome.
     - low
     - The error table gives both: performed with OKAY on the full write's
       data, and SLVERR with no effect after a failed fill.
     - not run: no directed test puts a full write ahead of an atomic in one
       entry, which the README lists among the known issues
   * - AT16
     - RID of an atomic's R, the order of its R and B, and the data that an
       atomic behind writes of its entry returns were not stated.
     - low
     - The interface note states them.
     - the reference model's checks in every atomic test
   * - WK1
     - The turn passed to the walk after every cycle in which its pass waited.
       With the grant count at 4 behind walk passes that wait for write-back
       entries or command queue room, and with installs granted in between,
       every grant went to the walk, and requests waited for most of the walk.
     - high
     - The turn moves only on a grant: to the walk when an ingress request is
       granted while a walk pass waits, and back when a walk pass is granted.
       Because a walk pass offered before the head of the ECC request queue
       can now wait without the turn, ingress is held from the queue's valid.
     - test_walk_slice_clean_saturating_hits (and at 64 sets),
       test_rand_walks_under_traffic_s1, test_rand_walks_under_traffic_s2,
       the simulation assertions of ``cf_tagpipe_arb``
   * - WK2
     - A partial write or atomic hits dirty line L just before the pass of an
       invalidate walk over L, and opens an MSHR entry that reads the dirty
       copy. The pass drops L, and the entry installs the discarded data with
       the write merged, which neither order of the two allows.
     - medium
     - While an invalidate goes by walk, ingress holds the writes that go
       through an MSHR entry to the sets of the next passes (half the sets, at
       most 16), and a pass is offered only once its set has no write pass in
       the pipeline and no MSHR or compressor entry made from a dirty cached
       copy.
     - test_maint_walk_race_invalidate, test_maint_walk_race_clean_invalidate,
       test_maint_walk_race_clean, and the test_walk_hold and test_walk_sets
       tests, which count every entry that installs after its pass, the
       simulation assertions of ``cf_sva_walk`` at every invalidate pass, and
       the window cases of the ingress unit testbench
   * - WK3
     - Under a steady stream of read hits the data path is never idle, so the
       power-down sequence never leaves the wait for the commands queued
       before its walk's last pass, and ``pd_req_o`` stays low until the
       stream stops.
     - medium
     - The sequencer takes the count of the data command queue at the end of
       the walk, counts the entries out as they leave for ``cf_data`` and
       raises the request four cycles after the last of them left, once its
       scrub write is done. The other waits of the walker and sequencer
       are snapshots of busy entries, and the write-back buffer issues aged
       entries whatever the read queue does.
     - test_walk_power_down_saturating_hits, test_power_stream_line_reads_full,
       test_power_stream_dense_hits, test_power_stream_dense_hits_64sets,
       test_power_stream_behind_clean_dense_hits
   * - WK4
     - A read accepted before the GO of an invalidate walk, and still waiting
       in ingress for a credit, can be passed by the walk and return memory's
       data, which the ordering table did not allow.
     - low
     - The interface note allows either outcome for such a read.
     - not a change of behaviour, no test
   * - WH1
     - The hold reaches the ingress pick one cycle after it starts, so a
       partial write picked in the cycle before can be granted in the first
       cycle of the hold and reach T3 after the check.
     - high
     - Each set is in the window at least two cycles before the check of its
       pass, one for the registered flag of ingress and one for its offer
       register, so such a write is in T1 at the check and is waited for.
     - test_walk_sets_edges_idle_s1, test_walk_sets_edges_reads_s1 and their
       other seeds and 64-set forms, which aim writes at every offset from
       six passes before their line's pass to two after, and
       test_walk_sets_go
   * - WH2
     - "Write pass" could be read to include installs, which a stream of full
       writes keeps in the pipeline, so the wait would not end.
     - medium
     - The check counts passes of kind write only, which the window stops,
       including full writes that join an MSHR entry.
     - test_walk_sets_joins_s1, test_walk_hold_slice_write_burst
   * - WH3
     - A hold from the GO write would hold writes for a whole power sequence
       when the GO waits behind one.
     - low
     - The window opens when the walk's drains end.
     - test_walk_sets_behind_power_s1, test_walk_sets_go_s1
   * - WH4
     - The interface row did not say what else waits behind held writes.
     - low
     - The interface row says so: requests of the same line, responses of the
       same ID, and every new request while the request queue is full.
     - not a change of behaviour, no test
   * - WH5
     - A dirty line that traffic evicts before the walk reaches it is written
       back, which the completion rule of an invalidate did not allow.
     - low
     - The completion rule says so.
     - not a change of behaviour, no test
   * - WS1
     - A walk whose drains end at once could check its first pass in the first
       cycle of the window, when a write granted from the old offer is not yet
       in T1.
     - high
     - The window opens when the drains end, and the first pass is offered in
       its fourth cycle at the earliest, so the check of set 0 is made in its
       third, when a write granted from the offer register of the window's
       second cycle is in T1.
     - test_walk_sets_go_s1, the assertion ``hold_settled_at_offer_a`` of
       ``cf_maint``
   * - WS2
     - The window moves by one set a pass, which is right only if consecutive
       passes have consecutive sets. The order was not stated.
     - medium
     - The note states that a walk takes the sets in turn for each super-tag
       index, and ``cf_maint`` asserts that the window follows the walk.
     - test_walk_sets_wrap_s1, the assertion ``hold_follows_walk_a``
   * - WS3
     - A stream of full writes could keep ``cf_comp`` busy so that an MSHR
       entry made from a dirty copy never hands its line over, and the pass
       of its set would wait for ever.
     - medium
     - ``cf_comp`` takes full writes and MSHR lines in turn when both wait,
       which the note now states.
     - test_walk_sets_slow_s1, test_walk_stream_invalidate_full_writes
   * - WS4
     - "Write pass" was not defined in the check.
     - medium
     - It is a pass of kind write (partial writes, atomics and full writes
       that join an entry). Installs and full writes to the compressor are
       not counted.
     - test_walk_stream_invalidate_full_writes
   * - WS5
     - A check of only the next pass's set would give two cycles a pass on an
       idle slice.
     - medium
     - The check is made for the set of the next pass and the one after, in
       each cycle, so passes follow one per cycle.
     - the idle walk bound of every walk test (``walk_idle_bound``)
   * - WS6
     - Held writes can fill the 16-entry request queue, and then no request
       is accepted until the window moves on.
     - medium
     - A write is offered only once all its data has arrived, and an entry
       that a pass waits for needs nothing that the held writes hold, so the
       stall ends within the window's passes. The interface row states it.
     - test_walk_hold_partition_write_burst and its 64-set and full-size forms
   * - WS7
     - The rules for requests behind a held write were not stated, and writes
       to the first sets waited through the walk's drains.
     - low
     - The interface row states them, and the window opens after the drains.
     - test_walk_hold_slice_write_burst
   * - WS8
     - A count taken in a cycle in which an entry leaves would wait for one
       leave too many, which on an idle slice never comes.
     - medium
     - The count is loaded less the leave of that cycle, and an entry counts
       when its last command leaves.
     - test_power_one_region_on, test_power_late_ack and the other power-down
       tests on an idle slice
   * - WS9
     - The three cycles after the last counted command could not be checked
       against the stages of ``cf_data``.
     - low
     - The note gives the stages (the RAM access one cycle after the command
       leaves the queue, a scrub write two cycles after that), and the request
       now rises in the cycle after the scrub write, which is one cycle of
       margin and no more. A simulation assertion checks that no region RAM
       is enabled while its power-down request is high, and another that the
       request rises exactly four cycles after the last counted command left.
     - the assertions of ``cf_sva_walk`` in every top-level test, and
       test_power_stream_settle_queued, whose walks end with commands left to
       count
   * - WS10
     - What moves the window was not stated.
     - low
     - Only the grant of a walk pass moves it, never an ECC invalidation or a
       scrub pass.
     - test_walk_sets_wrap_s1
