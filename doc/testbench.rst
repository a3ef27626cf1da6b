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

Ownership invariant
-------------------

Once the reset walk has ended, every set written through the array write ports
is checked in the cycle after the write:

* every valid line owns exactly as many slots as its size, zero lines none
* the slots of a line lie in distinct regions
* no slot is owned by a line whose valid bit is clear.

A slot holds one back pointer, so it never has two owners, and owned plus free
slots are 64 by construction. The testbench decodes a tag row as eight
super-tags, super-tag 0 lowest, each with its four 7-bit line states below the
tag. This layout is not part of the interface, and a wrong decode shows up as
a broken invariant on the first install, not as a miscount.

Event counters in the random profiles
-------------------------------------

The profiles (``test_rand_*``) read every counter at the end, after a
whole-slice clean has left the downstream port quiet, and compare it over the
window since the last reset.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - counter
     - comparison
     - source and reason
   * - ``CNT_FILL``, ``CNT_WRITE_BACK``, ``CNT_DOWN_READ_ERROR``,
       ``CNT_DOWN_WRITE_ERROR``
     - exact
     - AR and AW handshakes, reads with an error beat and B with an error on
       the downstream port.
   * - ``CNT_ILLEGAL``
     - exact
     - Upstream requests that break the request rules of the interface note.
   * - ``CNT_READ_HIT``, ``CNT_READ_MISS``, ``CNT_WRITE_HIT``,
       ``CNT_WRITE_MISS``, ``CNT_MSHR_MERGE``
     - exact sum, bounded each
     - Every legal request counts once at T3, so the five add up to the legal
       requests accepted. Read hits and misses are at most the reads, and
       write hits and misses at most the writes. Which of the three a request
       makes depends on victim choices and on when an MSHR entry closes, which
       the reference model does not time.
   * - ``CNT_EVICTION``
     - exact, or upper bound in ``test_rand_everything``
     - Valid lines that left the tags, counted from the tag array writes (a
       valid bit cleared, or a super-tag taken by another tag). Only
       evictions remove lines in the capacity, hot-line and streaming
       profiles. In ``test_rand_everything`` maintenance, power-down and ECC
       invalidation remove lines too, and the testbench does not tell their
       passes apart.
   * - ``CNT_ECC_CORR``, ``CNT_ECC_UNCORR``
     - exact
     - Each planted bit flip is kept per data RAM word until the word is
       written. A line read counts once by its worst sub-block, and a scrub
       pass counts once over the slots that the back-pointer shadow shows as
       owned. A poisoned install counts as an uncorrectable word.
   * - ``CNT_FORWARD``
     - not compared
     - A forward needs a miss to meet a queued full write-back entry of its
       line, which depends on downstream timing. ``test_rand_hot_lines``
       requires at least one.

``test_counter_events`` compares all fourteen counters exactly after each step
of a directed sequence, where the interface note fixes every outcome.
