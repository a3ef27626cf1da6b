Slice interface
===============

``cf_slice`` is the block that an integrator places. It serves the coherent
fabric on an AXI4 slave port and reaches memory through an AXI4 master port,
both with 256-bit data. Software sees it through APB registers and one
interrupt. A four-bit handshake controls the power switches of data regions 1 to
3. Everything is synchronous to ``clk_i`` except ``rst_ni`` and ``pd_ack_i``.

Ports
-----

The one parameter is ``Cfg`` of type ``cf_pkg::cf_cfg_t``. The widths below use
its fields, with the full-size value (``CfDefaultCfg``) in parentheses.

.. list-table:: Configuration fields that set port widths
   :header-rows: 1
   :widths: 25 15 60

   * - field
     - full size
     - meaning
   * - ``UpIdWidth``
     - 8
     - upstream AXI ID bits
   * - ``DnIdWidth``
     - 6
     - downstream AXI ID bits, at least 5
   * - ``AddrWidth``
     - 40
     - address bits on both AXI ports
   * - ``SliceLsb``
     - 8
     - lowest slice-select address bit, at least 8
   * - ``SliceWidth``
     - 3
     - slice-select bits, 0 to 3. ``slice_id_i`` has
       ``SliceIdWidth`` = max(``SliceWidth``, 1) bits.
   * - ``Sets``
     - 2048
     - sets in the slice, a power of two

Clock, reset and static inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 8 17 50

   * - port
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - the one clock, 320 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``slice_id_i``
     - in
     - ``SliceIdWidth`` (3)
     - this slice's number, tied off by the integrator (see `Slice select`_).
       Ignored when ``SliceWidth`` is 0.

Upstream AXI4 slave
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 8 17 50

   * - port
     - dir
     - width
     - description
   * - ``s_axi_awid_i``
     - in
     - ``UpIdWidth`` (8)
     - write ID
   * - ``s_axi_awaddr_i``
     - in
     - ``AddrWidth`` (40)
     - write byte address
   * - ``s_axi_awlen_i``
     - in
     - 8
     - beats minus one
   * - ``s_axi_awsize_i``
     - in
     - 3
     - must be 5 (32 bytes), except for atomics
   * - ``s_axi_awburst_i``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``s_axi_awlock_i``
     - in
     - 1
     - exclusive access, treated as normal
   * - ``s_axi_awcache_i``
     - in
     - 4
     - ignored
   * - ``s_axi_awprot_i``
     - in
     - 3
     - ignored
   * - ``s_axi_awqos_i``
     - in
     - 4
     - ignored
   * - ``s_axi_awuser_i``
     - in
     - 2
     - partition
   * - ``s_axi_awatop_i``
     - in
     - 6
     - AXI5 atomic operation (AWATOP), 0 for a plain write (see `Atomic
       transactions`_)
   * - ``s_axi_awvalid_i``, ``s_axi_awready_o``
     - in, out
     - 1
     - AW handshake
   * - ``s_axi_wdata_i``
     - in
     - 256
     - write data
   * - ``s_axi_wstrb_i``
     - in
     - 32
     - byte strobes
   * - ``s_axi_wlast_i``
     - in
     - 1
     - last beat, not used (beats are counted from AWLEN)
   * - ``s_axi_wvalid_i``, ``s_axi_wready_o``
     - in, out
     - 1
     - W handshake
   * - ``s_axi_bid_o``
     - out
     - ``UpIdWidth`` (8)
     - response ID
   * - ``s_axi_bresp_o``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axi_bvalid_o``, ``s_axi_bready_i``
     - out, in
     - 1
     - B handshake
   * - ``s_axi_arid_i``
     - in
     - ``UpIdWidth`` (8)
     - read ID
   * - ``s_axi_araddr_i``
     - in
     - ``AddrWidth`` (40)
     - read byte address
   * - ``s_axi_arlen_i``
     - in
     - 8
     - beats minus one
   * - ``s_axi_arsize_i``
     - in
     - 3
     - must be 5
   * - ``s_axi_arburst_i``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``s_axi_arlock_i``
     - in
     - 1
     - exclusive access, treated as normal
   * - ``s_axi_arcache_i``
     - in
     - 4
     - ignored
   * - ``s_axi_arprot_i``
     - in
     - 3
     - ignored
   * - ``s_axi_arqos_i``
     - in
     - 4
     - ignored
   * - ``s_axi_aruser_i``
     - in
     - 2
     - partition
   * - ``s_axi_arvalid_i``, ``s_axi_arready_o``
     - in, out
     - 1
     - AR handshake
   * - ``s_axi_rid_o``
     - out
     - ``UpIdWidth`` (8)
     - read response ID
   * - ``s_axi_rdata_o``
     - out
     - 256
     - read data
   * - ``s_axi_rresp_o``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axi_rlast_o``
     - out
     - 1
     - last beat
   * - ``s_axi_rvalid_o``, ``s_axi_rready_i``
     - out, in
     - 1
     - R handshake

Downstream AXI4 master
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 8 17 50

   * - port
     - dir
     - width
     - description
   * - ``m_axi_awid_o``
     - out
     - ``DnIdWidth`` (6)
     - write tracker index (0 to 15)
   * - ``m_axi_awaddr_o``
     - out
     - ``AddrWidth`` (40)
     - line address, bits [5:0] zero
   * - ``m_axi_awlen_o``
     - out
     - 8
     - always 1
   * - ``m_axi_awsize_o``
     - out
     - 3
     - always 5
   * - ``m_axi_awburst_o``
     - out
     - 2
     - always INCR
   * - ``m_axi_awcache_o``
     - out
     - 4
     - always 4'b0011
   * - ``m_axi_awprot_o``
     - out
     - 3
     - always 3'b000
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1
     - AW handshake
   * - ``m_axi_wdata_o``
     - out
     - 256
     - write data, lower half of the line first
   * - ``m_axi_wstrb_o``
     - out
     - 32
     - all ones, or the merged strobes of a partial entry
   * - ``m_axi_wlast_o``
     - out
     - 1
     - second beat
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1
     - W handshake
   * - ``m_axi_bid_i``
     - in
     - ``DnIdWidth`` (6)
     - response ID
   * - ``m_axi_bresp_i``
     - in
     - 2
     - write response
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1
     - B handshake
   * - ``m_axi_arid_o``
     - out
     - ``DnIdWidth`` (6)
     - MSHR entry index
   * - ``m_axi_araddr_o``
     - out
     - ``AddrWidth`` (40)
     - line address, bits [5:0] zero
   * - ``m_axi_arlen_o``
     - out
     - 8
     - always 1
   * - ``m_axi_arsize_o``
     - out
     - 3
     - always 5
   * - ``m_axi_arburst_o``
     - out
     - 2
     - always INCR
   * - ``m_axi_arcache_o``
     - out
     - 4
     - always 4'b0011
   * - ``m_axi_arprot_o``
     - out
     - 3
     - always 3'b000
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1
     - AR handshake
   * - ``m_axi_rid_i``
     - in
     - ``DnIdWidth`` (6)
     - read response ID
   * - ``m_axi_rdata_i``
     - in
     - 256
     - read data
   * - ``m_axi_rresp_i``
     - in
     - 2
     - read response
   * - ``m_axi_rlast_i``
     - in
     - 1
     - last beat
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1
     - R handshake

APB, power and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 8 17 50

   * - port
     - dir
     - width
     - description
   * - ``apb_psel_i``
     - in
     - 1
     - select
   * - ``apb_penable_i``
     - in
     - 1
     - access phase
   * - ``apb_pwrite_i``
     - in
     - 1
     - write
   * - ``apb_paddr_i``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``apb_pwdata_i``
     - in
     - 32
     - write data
   * - ``apb_prdata_o``
     - out
     - 32
     - read data
   * - ``apb_pready_o``
     - out
     - 1
     - ready, high in every access phase once out of reset
   * - ``apb_pslverr_o``
     - out
     - 1
     - error, for unmapped offsets
   * - ``pd_req_o``
     - out
     - 4
     - power-down request per region, bit 0 always 0
   * - ``pd_ack_i``
     - in
     - 4
     - powered-down acknowledge per region, asynchronous, bit 0 ignored
   * - ``irq_o``
     - out
     - 1
     - interrupt, active high, level

Slice select
------------

Eight slices share the address space, and the interconnect sends each request
to the slice whose number is in address bits [``SliceLsb`` + ``SliceWidth`` - 1
: ``SliceLsb``], bits [10:8] at full size. Consecutive 256-byte super-blocks
therefore go to slices 0 to 7 in turn. The granule must be at least one
super-block (``SliceLsb`` at least 8), because the four lines of a super-block
share one tag.

Each slice has ``slice_id_i`` tied to its own number, 0 to 7. The slice removes
the select bits from every upstream address before it takes the set and tag,
and puts ``slice_id_i`` back into every downstream address and into
``ERR_ADDR``.

.. list-table:: Address fields at full size (40-bit address, eight slices)
   :header-rows: 1
   :widths: 30 70

   * - bits
     - use
   * - [5:0]
     - byte in the line
   * - [7:6]
     - line in the super-block
   * - [10:8]
     - slice select, equal to ``slice_id_i`` for every request the slice should get
   * - [21:11]
     - set (2,048 sets)
   * - [39:22]
     - tag

The select bits of upstream requests are not checked. A request that reaches
the wrong slice is served as a request to the address with its select bits
replaced by ``slice_id_i``. It reads or changes that line, fetches and writes
back that address downstream, and answers OKAY. No DECERR or SLVERR tells it
apart, so the interconnect must decode the same bits that ``slice_id_i``
names. Maintenance by address and range does compare the select bits (see
`Maintenance`_).

Upstream requests
-----------------

A request is legal when all of the following hold:

* AxSIZE is 5 (32-byte beats)
* AxLEN is 0 or 1
* the burst stays inside one 64-byte line. An INCR burst of two beats must
  start in the lower half (address bit 5 is 0)
* a WRAP burst has two beats and a 32-byte aligned address
* a FIXED burst has one beat.

The slice ignores AxCACHE, AxPROT and AxQOS, and caches every legal request. A
one-beat read returns the half of the line selected by address bit 5, and a
two-beat read returns the half at the address first. Address bits [4:0] do not
change the data returned. Writes use WSTRB as given. A write of two beats with
all 64 strobes set is a full write. Every other write, including one with no
strobe set, is a partial write.

Every other request is illegal and has no effect on the cache or on the
downstream port. An illegal read returns AxLEN + 1 beats with RRESP SLVERR,
RDATA zero and RLAST on the last beat. An illegal write has all of its AxLEN + 1
W beats accepted and discarded, and then B carries SLVERR. Both count in
``CNT_ILLEGAL`` and keep their place in the response order of their ID. On
every other SLVERR beat (errors below) RDATA has no meaning and is not
checked.

Exclusive accesses (AxLOCK set) are performed as normal accesses and answered
OKAY, which tells the master that the exclusive access failed. EXOKAY is never
returned.

The partition of a request is AxUSER. A line keeps the partition of the request
that installed it (see the partitions section of the architecture note).

Atomic transactions
~~~~~~~~~~~~~~~~~~~

The upstream port is AXI4 with the AXI5 atomic extension, which adds only
``s_axi_awatop_i``. The slice performs every atomic on its own copy of the
line, fetching the line with an ordinary fill when it is not cached. Atomics
never go downstream as atomics.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - AWATOP
     - transaction
     - effect
   * - ``000000``
     - plain write
     - as in `Upstream requests`_
   * - ``01 e ooo``
     - AtomicStore
     - location := f(old, operand), B only
   * - ``10 e ooo``
     - AtomicLoad
     - location := f(old, operand), B and one R beat
   * - ``110000``
     - AtomicSwap
     - location := operand, B and one R beat
   * - ``110001``
     - AtomicCompare
     - if old equals the compare value, location := swap value. B and one R
       beat
   * - any other value
     - reserved
     - illegal

``e`` (AWATOP[3]) is the endianness, 0 little and 1 big. ``ooo`` (AWATOP[2:0])
is the operation f:

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - ooo
     - name
     - new value of the location
   * - 000
     - ADD
     - old + operand, modulo 2 to the power of the size in bits
   * - 001
     - CLR
     - old AND NOT operand
   * - 010
     - EOR
     - old XOR operand
   * - 011
     - SET
     - old OR operand
   * - 100
     - SMAX
     - the larger of old and operand as two's complement numbers of the size
   * - 101
     - SMIN
     - the smaller of the two, signed
   * - 110
     - UMAX
     - the larger of the two, unsigned
   * - 111
     - UMIN
     - the smaller of the two, unsigned

Let A be AWADDR[5:0], the byte offset in the line, and S = 2^AWSIZE bytes. An
atomic is legal when AWLEN is 0, AWLOCK is 0 and:

* AtomicStore, AtomicLoad and AtomicSwap: S is 1, 2, 4 or 8, A is a multiple of
  S and the burst is INCR.
* AtomicCompare: S (the outbound size) is 2 to 32, so AWSIZE is 1 to 5. The
  location holds L = S/2 bytes and A is a multiple of L. The burst is INCR when
  A is a multiple of S and WRAP otherwise. This one-beat WRAP is legal for
  AtomicCompare alone.

Lanes. Byte i of the line is byte i mod 32 of the beat that holds it, and a
one-beat write carries the half of the line selected by A[5]. The location is
bytes A to A + L - 1 of the line, where L = S for the first three types. Their
operand is the W data in the same lanes. For AtomicCompare, the compare value
is the W data in the location's lanes, and the swap value is the W data in the
other half of the outbound window, which is the S bytes from A rounded down to
a multiple of S. So the swap value lies at A + L when the burst is INCR and at
A - L when it is WRAP. ``WSTRB`` is not used by atomics, and the data lanes
named above are taken whatever their strobes. Every other byte of the beat is
ignored.

Endianness. Under little endian the byte at the lowest address of the
location is the least significant, and under big endian the most significant.
It changes the result of ADD and of the four comparisons only. Old value,
operand and result are read and written in the same byte order. The compare of
AtomicCompare is a byte-by-byte equality.

R data. AtomicLoad, AtomicSwap and AtomicCompare return one R beat with RLAST
and RID equal to AWID, whose data is the 32-byte half of the line selected by
A[5] as it was before the atomic, with every earlier write and atomic of the
line applied. The location's lanes carry its old value, and the other lanes
the rest of that half. AtomicStore returns no R beat. The R beat and the B of
one atomic may come in either order.

Outcome. Every legal atomic answers OKAY on B, and on R where it has one,
unless one of the errors below applies. A compare that does not match is a
performed atomic and writes nothing. A performed atomic leaves the line dirty,
even when it writes nothing or its result equals the old value. The line's new
size comes from its new contents, as for any write.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - error
     - outcome
   * - illegal atomic, or reserved AWATOP
     - No effect. All AWLEN + 1 W beats are accepted and discarded, and B
       answers SLVERR. If AWATOP[5] is set, R answers SLVERR with RDATA zero
       and RLAST on the last beat, in (AWLEN + 1) / 2 beats (rounded down, at
       least one) for AWATOP ``110001`` and AWLEN + 1 beats otherwise. It counts
       in ``CNT_ILLEGAL`` only.
   * - the fill of the line returns an error
     - The atomic answers SLVERR on B and on R and has no effect, even behind
       a full write that waited on the same fill. The strobed write of the
       entry's plain writes carries none of its bytes, and no write is sent
       when no plain write waited on the fill.
   * - uncorrectable error in the cached copy of a clean line
     - The line is fetched again from memory and the atomic is performed on
       the new copy, as for a partial write.
   * - uncorrectable error in the cached copy of a dirty line (poisoned)
     - The atomic is not performed and answers SLVERR on B and on R. The line
       keeps its data and its poison. A full write accepted before the atomic
       and waiting with it replaces the bad line, and the atomic is then
       performed on the full write's data with OKAY.

The two errors after dispatch count in ``CNT_ATOMIC_ERROR``, and every
performed atomic in ``CNT_ATOMIC``. Apart from these two counters, an atomic
counts, logs and raises interrupts as a partial write to its line would.

Acceptance and order. An AW is accepted only when a write data slot, a request
queue entry and a read return slot are free, whatever its AWATOP, and an AR
only when two read return slots are free. An atomic with AWATOP[5] set takes a
return slot at its AW handshake, so an AR in the same cycle always finds one.
The R beat of an atomic keeps its place among the reads of its ID, and its B
among the writes of its ID. AXI5 forbids a manager to issue an atomic while it
has other transactions outstanding with the atomic's ID. The slice does not
rely on that, and keeps its responses in order per ID either way. In
particular, when an AR and an atomic with R of the same ID are accepted in the
same cycle, the atomic's R comes first. A plain write is acknowledged when its
effect is ordered. An atomic is acknowledged once it has been performed or has
failed.

Handshakes and ordering
~~~~~~~~~~~~~~~~~~~~~~~

AR is accepted only when two read return slots are free, and AW only when a
write data slot, a request queue entry and a read return slot are free. W beats
are accepted only after their AW. Because every
response has its storage before its request is accepted, backpressure on R or B
never stalls the cache.

Responses are in order per ID, separately for reads and for writes. There is no
order between different IDs or between reads and writes. The two beats of a
read are never interleaved with beats of another read.

A write is acknowledged on B once its effect is ordered, and an atomic once it
has been performed. Every read of the line accepted after the write's AW sees
the write, whether or not its B has been sent.

Where requests meet
~~~~~~~~~~~~~~~~~~~

Requests to the same line take effect in the order the slice accepts them.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - case
     - outcome
   * - AR and AW to the same line accepted in the same cycle
     - The write is ordered first, and the read returns the written bytes.
   * - read accepted after the AW of a write to its line, acknowledged or not
     - The read returns the written bytes.
   * - read accepted before the AW of a write to its line
     - The read returns the data without the write.
   * - two writes to the same line
     - They take effect in AW order, and the later bytes win.
   * - read of a line whose write-back is queued
     - The read returns the queued line. If the queued entry is a strobed
       partial line, the read waits for its write to complete and then reads
       memory.
   * - read or partial write of a line whose write-back has been sent and
       has no B yet
     - The request waits for the B and then reads memory, which holds the
       written line unless the write got an error response. A partial write is
       acknowledged when it joins the miss, as usual. A clean by address of
       the line completes only after that B. A read that meets the line close
       to a write-back that ends in an error may return either the written
       line or memory's old contents, and the order is free.
   * - fill that returns an error (SLVERR or DECERR on either beat)
     - Every read waiting on the fill answers SLVERR on every beat. Writes
       waiting on it were already acknowledged OKAY, and their bytes reach
       memory as one strobed write. The line is not installed, and the next
       access fetches it again.
   * - uncorrectable ECC error on a read of a clean line
     - The read answers SLVERR. The line is invalidated, and the next access
       refetches it from memory.
   * - uncorrectable ECC error on a dirty line
     - Every read answers SLVERR until a full write replaces the line or a
       clean writes it back (see below). A
       partial write is acknowledged OKAY, and the line stays poisoned, so
       reads keep answering SLVERR. If the line is written back, memory gets
       the data as decoded, and the error is logged.
   * - uncorrectable ECC error found by the scrubber in a slot of a clean line
     - The line is invalidated, and the next access refetches it from memory.
       ``CNT_ECC_UNCORR`` counts the scrub pass once, and later scrub passes
       skip the slot, which has no owner then. A read of the line before the
       invalidation answers SLVERR and is counted as well.
   * - uncorrectable ECC error found by the scrubber in a slot of a dirty line
     - The line keeps its data and answers SLVERR as above. Every scrub pass
       over the slot counts the error again until a full write replaces the
       line or a clean writes it back.
   * - clean of a dirty line with an uncorrectable error
     - Memory receives the data as decoded, and the line stays cached as a clean
       line with its bad sub-block. The next read answers SLVERR, or a scrub
       pass finds it, and the line is invalidated. Later reads return the
       decoded data with OKAY.
   * - uncorrectable ECC errors on many clean lines at once, from reads and
       the scrubber
     - Every line is invalidated. No invalidation is lost, whatever the
       number of failing lines.
   * - uncorrectable ECC error found by a partial write to a clean line
     - The line is refetched from memory and the write is merged onto it. Later
       reads return OKAY data.
   * - single-bit ECC error
     - Corrected. The response is OKAY and the error is counted.
   * - maintenance by address, or by a range that goes by line, against
       traffic on its line
     - The operation is ordered with the line's requests at ingress. It covers
       every write whose B was received before the write that set GO.
       Requests accepted while the operation runs may fall on either side,
       and the order is free.
   * - partition, whole-slice or walked range maintenance against traffic
     - The same coverage as above. Traffic continues during the walk, whose
       passes take turns with requests at the tag pipeline. While an
       invalidate that goes by walk runs, a partial write, an atomic or a
       full write to a line with an MSHR entry waits in ingress while its set
       is among the sets of the walk's next passes (half the sets, at most
       16), and a pass waits until the partial writes and atomics of its set
       that hit a dirty line have installed. A held write therefore waits for
       those passes and the installs that they wait for. Requests behind it wait as
       well: those of the same line, the responses of the same ID, and every
       new request while the request queue is full. A dirty line in scope
       that such a write meets during the walk reads afterwards as memory
       held it, with or without the bytes of that write, and never as the
       discarded dirty data. A read accepted before the GO of an invalidate
       that goes by walk may return the line with or without the dirty data
       that the invalidate discards.
   * - region power-down under traffic
     - Every request completes with correct data and its usual response. Only
       latency and hit rate change. While a region is off, lines that need
       four sub-blocks are served from memory.
   * - atomic and a read of the same line
     - The atomic is a write. A read accepted after its AW returns the result,
       and one accepted before it the old data. An AR and an atomic accepted in
       the same cycle are ordered atomic first.
   * - atomic and a plain write of the same line
     - They take effect in AW order. An atomic reads the bytes of every earlier
       write, and a later write overwrites its result.
   * - two atomics on the same line or the same bytes
     - They take effect in AW order, each on the result of the one before.
       Each returns the value that the one before it left.
   * - atomic on a line with an MSHR entry for other requests
     - It joins the entry and is performed in its place among the entry's
       requests, once the line has arrived. Reads before it return the line
       without its result and reads after it with it.
   * - atomic on a line whose write-back is queued or in flight
     - As for a partial write: the atomic is performed on the queued line, or
       waits for the write's B and is performed on memory's copy.
   * - atomic and maintenance of its line
     - The atomic is a write. A clean or clean-and-invalidate ordered after it
       writes its result back. An invalidate or clean-and-invalidate ordered
       before it leaves the line to be fetched again for it, and a clean
       ordered before it leaves the line cached.
   * - AR and atomic with R of one ID accepted in the same cycle
     - Both are answered, the atomic's R beat first, to the same line or to
       different lines.
   * - requests to different lines
     - The order is free, apart from the per-ID response order.

Completion of a maintenance operation (``MAINT_STATUS.DONE``) means the
following for the lines in its scope:

* After a clean, memory holds every write acknowledged before GO, unless a
  later write changed the line or a write-back got an error response. DONE is
  reported after such an error as well, and ``WB_ERROR`` tells it apart.
* After an invalidate, every line that was cached before GO has been dropped
  unless a later request brought it back, and its dirty data was discarded. A
  dirty line that traffic evicted before the operation reached it was written
  back as usual.
* After a clean-and-invalidate, both hold, and dirty data was written back
  first.

In every case no write-back in the scope that existed when the last pass
finished is still queued or waiting for its B, so a reset after completion
loses no written-back data.

Downstream master
-----------------

The slice reads and writes whole lines. Every transaction has AxLEN 1, AxSIZE
5, INCR, a line-aligned address with the select bits from ``slice_id_i``,
AxCACHE 4'b0011 and AxPROT 3'b000. The lower half of the line is the first
beat. Exclusive access is never used.

* Reads use the MSHR entry index as ARID, so at most 32 reads are outstanding
  and IDs are never reused before their last R beat.
* Writes use the write tracker index as AWID, at most 16 outstanding. A
  tracker is taken when the slice starts a write and freed when its B
  arrives, so an AWID is never reused before its B.
  W beats follow AW order.
* Responses may return in any order across IDs.
* At most one write of a line is outstanding, and no read of a line is issued
  while the write-back buffer holds any entry or busy tracker for it, so no
  read passes a queued or outstanding write of the same line.
* WSTRB is all ones for a full line. A partial entry from a failed fill carries
  the merged strobes of its writes, so memory keeps every other byte.
* RREADY and BREADY can be low for some cycles.

An error response (SLVERR or DECERR) on R fails the fill as described above. It
is counted in ``CNT_DOWN_READ_ERROR`` once per fill, logged and raises
``FILL_ERROR``. A failed prefetch fill that no demand request joined is counted
in ``CNT_DOWN_READ_ERROR`` and ``CNT_PF_FAILED``, and is neither logged nor
raises an interrupt. An error response on B is counted in ``CNT_DOWN_WRITE_ERROR``,
logged with the line address and raises ``WB_ERROR``. The write's tracker is
freed and the data is not retried. A later read that misses gets memory's contents, and a
line still cached keeps its data. The error does not make a cached line dirty
again. A line that a clean left cached stays clean, so memory keeps its old
contents and the data is lost when the line is later evicted or invalidated.
The counter, the error log and the interrupt are the only record of this.

Region power handshake
----------------------

Each of regions 1 to 3 has a four-phase handshake with its power switch.
Software needs no clean or invalidate first. It writes ``POWER_CTRL.DOWN`` and
waits for ``POWER_STATUS.BUSY`` to fall or for ``IRQ_STATUS.POWER_DONE``. The
slice then powers a region down in this order:

1. The region stops taking allocations as soon as the sequence starts.
2. Once any maintenance operation in progress has completed, a walk evicts
   every line that owns a sub-block in the region. Dirty lines are written
   back.
3. The slice waits until every write-back buffer entry and every sent write
   present at the end of the walk has received its B, and then until the data
   commands queued at that point have been executed, at most four commands
   and four cycles after the last of them leaves the queue. No later command
   reads the region, so traffic does not delay this step.
4. ``pd_req_o[r]`` rises. The switch may remove power only after this, and
   raises ``pd_ack_i[r]`` once the region is off. The region counts as
   powered down (``POWER_STATUS.OFF[r]``) when the synchronized acknowledge
   is high, and the sequence ends.

To power up, the slice lowers ``pd_req_o[r]``. The switch restores power and
then lowers ``pd_ack_i[r]``. The region takes allocations only after the
synchronized acknowledge has fallen, and its RAM contents are lost.

``pd_req_o`` comes straight from flops. ``pd_ack_i`` may change at any time
relative to ``clk_i``, because each bit passes a two-flop synchronizer, and the
slice sees a change two or three cycles later. The acknowledge must change only
in answer to its request and hold until the next change of the request. There
is no time-out. ``pd_req_o[0]`` is always 0, and ``pd_ack_i[0]`` is ignored and
may hold or change to any value.

A reset of the slice alone lowers every request while a switch may still be
off. A region whose synchronized acknowledge is still high after the reset
takes no allocations and keeps its RAMs clock gated until the acknowledge
falls. ``POWER_STATUS.OFF`` reads 0 for it, because the request is low. A
power-down of such a region raises its request only after the acknowledge has
fallen, which keeps the handshake four-phase across the reset.

Interrupt
---------

``irq_o`` is a registered level. It is high in the cycle after
``IRQ_STATUS & IRQ_ENABLE`` becomes non-zero and low in the cycle after it
becomes zero again. Software clears the cause by writing 1 to its status bit.

Reset
-----

``rst_ni`` asserts asynchronously. While the internal reset is asserted, every
AXI ready and valid output, ``apb_pready_o``, ``pd_req_o`` and ``irq_o`` are
low. The release of ``rst_ni`` passes a two-flop synchronizer. We count the first rising edge of ``clk_i`` at which ``rst_ni``
is high as edge 1. After the release the tags, back pointers and LRU bits are
cleared at one set per cycle, and the timing is fixed:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - edge
     - event
   * - 2
     - The internal reset is released.
   * - 3
     - ``apb_pready_o`` rises, so the first APB transfer completes at edge 4
       at the earliest. An earlier access phase is held with wait states.
   * - ``Sets`` + 2 (2,050)
     - Initialization ends, and ``STATUS.INIT_DONE`` is 1 from this edge on.
   * - ``Sets`` + 3 (2,051)
     - AWREADY and ARREADY can rise, so the first AW or AR handshake is at edge
       ``Sets`` + 4 (2,052) at the earliest.

Software learns that the slice is ready by polling ``STATUS.INIT_DONE``. There
is no interrupt for it. A maintenance GO or a ``POWER_CTRL`` write made before
then is held and starts when initialization ends. The downstream port issues
nothing before initialization ends.

No port accepts a transfer while the logic behind it is in reset or
initializing. Reset abandons every outstanding transaction on both ports, so
the fabric and the memory controller must be reset together with the slice. A
response that arrives for a transaction from before the reset is a protocol
error. The data RAMs are not cleared, and every line is invalid after reset.

Registers
---------

The registers sit on an APB3 slave with 32-bit data and a 12-bit byte address.
Accesses are word aligned and ``apb_paddr_i[1:0]`` is ignored. Once out of
reset, every transfer completes without wait states. An unmapped offset answers
PSLVERR and reads zero. A write to a read-only register or field is ignored without an error.
Reserved bits read zero and ignore writes. In the table, "sets" is
``Cfg.Sets`` and W1C bits are cleared by writing 1.

.. list-table::
   :header-rows: 1
   :widths: 8 18 9 13 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4346534C
     - [31:0] block identifier ("CFSL")
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00000103
     - [15:8] MAJOR, [7:0] MINOR
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] SCRUB_ENABLE
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] INIT_DONE, [1] MAINT_BUSY, [2] POWER_BUSY
   * - 0x010
     - ``WB_HIGH``
     - RW
     - 12
     - [4:0] high watermark, unissued entries
   * - 0x014
     - ``WB_LOW``
     - RW
     - 4
     - [4:0] low watermark, unissued entries
   * - 0x018
     - ``WB_AGE``
     - RW
     - 4096
     - [15:0] age bound in cycles, 0 disables
   * - 0x01C
     - ``SCRUB_INTERVAL``
     - RW
     - 0
     - [23:0] cycles between slot-row passes, 0 is off
   * - 0x020 to 0x02C
     - ``QUOTA0`` to ``QUOTA3``
     - RW
     - 64 x sets
     - [17:0] sub-block quota of partition 0 to 3
   * - 0x030 to 0x03C
     - ``OCCUPANCY0`` to ``OCCUPANCY3``
     - RO
     - 0
     - [17:0] sub-blocks held by partition 0 to 3
   * - 0x040
     - ``MAINT_CMD``
     - RW
     - 0
     - [1:0] OP, [5:4] SCOPE, [9:8] PARTITION, [31] GO (write 1 to start,
       reads busy)
   * - 0x044
     - ``MAINT_START_LO``
     - RW
     - 0
     - [31:6] start address bits [31:6], [5:0] read zero
   * - 0x048
     - ``MAINT_START_HI``
     - RW
     - 0
     - [31:0] start address bits [63:32]
   * - 0x04C
     - ``MAINT_END_LO``
     - RW
     - 0
     - [31:6] end address bits [31:6], [5:0] read zero
   * - 0x050
     - ``MAINT_END_HI``
     - RW
     - 0
     - [31:0] end address bits [63:32]
   * - 0x054
     - ``MAINT_STATUS``
     - RO, W1C
     - 0
     - [0] BUSY (RO), [1] DONE (W1C)
   * - 0x060
     - ``POWER_CTRL``
     - RW
     - 0
     - [3:1] DOWN, requested powered-down regions 1 to 3. [0] reads zero.
   * - 0x064
     - ``POWER_STATUS``
     - RO
     - 0
     - [3:0] OFF, regions powered down (bit 0 is 0), [4] BUSY
   * - 0x070
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ECC_UNCORR, [1] WB_ERROR, [2] FILL_ERROR, [3] MAINT_DONE,
       [4] POWER_DONE
   * - 0x074
     - ``IRQ_ENABLE``
     - RW
     - 0
     - the same bits as ``IRQ_STATUS``
   * - 0x080
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - [31:6] line address bits [31:6] of the first error, [5:0] zero
   * - 0x084
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - [31:0] line address bits [63:32] of the first error
   * - 0x088
     - ``ERR_INFO``
     - RO, W1C
     - 0
     - [0] VALID (W1C), [5:4] KIND (RO)
   * - 0x090
     - ``PF_CTRL``
     - RW
     - 0x20080F20
     - [0] ENABLE, [5:4] MAX_DEGREE, [11:8] PART_MASK, [22:16] LOW,
       [30:24] HIGH
   * - 0x094
     - ``PF_STATUS``
     - RO
     - 0
     - [1:0] DEGREE
   * - 0x098
     - ``BYPASS_CTRL``
     - RW
     - 0x00000040
     - [1:0] MODE, [6:4] MIN_SIZE
   * - 0x09C
     - ``BYPASS_STATUS``
     - RO
     - midpoint
     - [11:0] SELECTOR, [16] AWARE
   * - 0x0FC
     - ``CNT_CLEAR``
     - WO
     - 0
     - [0] CLEAR, write 1 to clear every counter. Reads zero.
   * - 0x100 to 0x15C
     - ``CNT_*``
     - RO
     - 0
     - [31:0] event counters, see below

Mapped offsets are 0x000 to 0x054 in steps of 4, 0x060, 0x064, 0x070, 0x074,
0x080 to 0x088, 0x090 to 0x09C, 0x0FC and 0x100 to 0x15C. Every other offset is
unmapped.

Control, status and the write-back buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``STATUS.INIT_DONE`` rises when the reset initialization ends. The busy bits
repeat ``MAINT_STATUS.BUSY`` and ``POWER_STATUS.BUSY``.

The write-back buffer issues its entries oldest first while it drains. It
drains while the downstream read queue is empty, while fewer than eight entries
are free, while a pass waits for entries or maintenance or a power-down waits on
it, and from the cycle in which its count of unissued entries reaches
``WB_HIGH`` until the count is at or below ``WB_LOW``. An entry that a miss
waits on, or one ``WB_AGE`` cycles old, is issued at once. A ``WB_HIGH`` above
16 is never reached.

Scrubbing runs when ``CTRL.SCRUB_ENABLE`` is 1 and ``SCRUB_INTERVAL`` is not 0.
One slot row (one slot of every powered region of one set) is checked per
interval. One scrub pass is in flight at a time, and on an idle slice two passes are at
least six cycles apart, so an interval below six checks one row every six
cycles.

Quotas and occupancy
~~~~~~~~~~~~~~~~~~~~

A partition whose occupancy would exceed its quota can only replace its own
lines. The reset quota, 64 x sets (131,072 at full size), is no limit. A quota
change applies to passes decided after the write and evicts nothing.
``OCCUPANCY`` counts the sub-blocks owned by the partition's lines and changes
in the cycle a pass's decision stage writes the set. Zero lines count zero.

Maintenance
~~~~~~~~~~~

.. list-table:: ``MAINT_CMD`` encodings
   :header-rows: 1
   :widths: 20 15 65

   * - field
     - value
     - meaning
   * - OP
     - 0
     - clean
   * - OP
     - 1
     - invalidate
   * - OP
     - 2
     - clean-and-invalidate
   * - OP
     - 3
     - reserved, a GO with it is ignored
   * - SCOPE
     - 0
     - the line at ``MAINT_START``
   * - SCOPE
     - 1
     - every line from ``MAINT_START`` to ``MAINT_END`` inclusive
   * - SCOPE
     - 2
     - every line of partition PARTITION
   * - SCOPE
     - 3
     - the whole slice

A write with GO set starts the operation and sets ``MAINT_STATUS.BUSY``.
Addresses, operation, scope and partition are taken at that write. A write to
``MAINT_CMD`` while BUSY is 1 is ignored completely. If a power sequence is
running, the operation starts after it ends and BUSY is already 1 meanwhile.
Addresses are system byte addresses. Bits [5:0] are ignored, and bits at or
above ``AddrWidth`` are stored but ignored. Lines of a range that belong to
other slices are skipped, and an address of another slice completes with no
effect. A line is in the range when its line address lies between those of the
start and end addresses, whatever bits [5:0] hold. A range whose end is below
its start acts on no line, and so does a range that holds no line of this
slice (for example the last super-block of the address space asked of slice 0,
or 0x000 to 0x0FF asked of slice 7 at full size). Such a range completes like
any other operation and is never carried out as a walk.

On completion BUSY falls, DONE is set and ``IRQ_STATUS.MAINT_DONE`` is set.

An operation is carried out in passes through the tag pipeline, by one of two
methods:

* By line. One pass per line of this slice, in address order, through the
  ingress hold. An address operation and a range that holds at most
  ``Sets`` x 16 lines of this slice use it.
* By walk. One pass per super-tag, ``Sets`` x 16 passes (32,768 at full
  size), each acting on the lines of its super-tag that are in scope.
  Partition and whole-slice operations and every larger range use it.

A range therefore never takes more than ``Sets`` x 16 passes. A range with
exactly ``Sets`` x 16 lines of this slice goes by line, and one with a line
more goes by walk.

The completion time can be checked on an otherwise idle slice, with no request
outstanding at the GO write, AWREADY and WREADY held high and every downstream
B returned within 16 cycles of its last W beat. DONE is then set at most
2 x (P + W) + 64 cycles after the access phase of the GO write, where P is the
number of passes and W the number of lines written back. A whole-slice walk of
a cache with no dirty line thus completes within 65,600 cycles at full size.

Region power
~~~~~~~~~~~~

``POWER_CTRL.DOWN`` is the requested state. A change starts a sequence that
powers up the released regions and then powers down the new ones, and
``POWER_STATUS.BUSY`` is 1 until it ends. A write while BUSY is 1 is taken when
the sequence ends. ``POWER_STATUS.BUSY`` is 1 from a ``POWER_CTRL`` write that
changes DOWN until the state it asks for is reached, also while the write waits
for initialization or for the running sequence to end. Each ended sequence sets ``IRQ_STATUS.POWER_DONE``.
``POWER_STATUS.OFF[r]`` is 1 while ``pd_req_o[r]`` and the synchronized
``pd_ack_i[r]`` are both high.

Prefetcher
~~~~~~~~~~

When a read or partial write misses and its line is fetched from memory, the
prefetcher can fetch the other lines of the same super-block (the four lines of
an aligned 256-byte block) and install them clean. A prefetch never crosses a
super-block. It changes no response, read data, write-back or line size, so
every request sees what it would see with the prefetcher off. The effects are
extra downstream reads, shorter hit latency, occupancy and the prefetch
counters. A prefetch read looks like any other fill on the downstream port and
counts in ``CNT_FILL``. A prefetch is neither a read nor a write, so it counts
in none of the hit and miss counters. A prefetched line that is never used is
clean and leaves without a write-back.

.. list-table:: ``PF_CTRL`` fields
   :header-rows: 1
   :widths: 18 10 10 62

   * - field
     - bits
     - reset
     - meaning
   * - ENABLE
     - [0]
     - 0
     - prefetching on
   * - MAX_DEGREE
     - [5:4]
     - 2
     - highest degree, 0 to 2. A write of 3 is stored as 2. A lower value
       also lowers the degree in use.
   * - PART_MASK
     - [11:8]
     - 0xF
     - partitions whose misses start prefetches, one bit each
   * - LOW
     - [22:16]
     - 8
     - a window with fewer useful events sets the degree to 0
   * - HIGH
     - [30:24]
     - 32
     - a window with at least this many useful events raises the degree by one

The degree sets how many lines a miss asks for. At degree 2 it asks for every
line of its super-block that is not cached, and at degree 1 only for the next
line, where line 0 follows line 3. At degree 0 only one miss in 16 asks for its
next line, so that usefulness can still be measured. Up to 8 super-blocks wait
for their prefetches, and a miss that finds all 8 taken by other super-blocks
is counted in ``CNT_PF_DROPPED``.

The useful events are counted over windows of 64 issued prefetches. They are
the events of ``CNT_PF_USEFUL`` and ``CNT_PF_LATE``. At the end of a window the
degree is set to 0 when the count is below LOW, and raised by one, up to
MAX_DEGREE, when it is at least HIGH. A write that changes ENABLE from 0 to 1
starts at MAX_DEGREE with an empty window. ``PF_STATUS.DEGREE`` gives the degree in use
and reads 0 while ENABLE is 0.

While ``STATUS.INIT_DONE`` is 0, or a maintenance operation or power sequence
is running, no prefetch is started and the waiting ones are discarded.
Prefetches already sent to the tag pipeline finish.

Compressibility-aware bypass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A clean fill from memory whose compressed size is at least MIN_SIZE is a
candidate. Under the aware policy a candidate whose install would evict a line
or a super-block, or whose partition is at quota, is not installed (bypassed),
except every 32nd such candidate of the slice. Candidates that are installed
under the aware policy leave the LRU bits unchanged. The policy changes no
response, read data, write-back or line size. Its effects are which lines stay
cached, downstream read traffic, region activity, occupancy and its counters. A
bypassed prefetch fill that no demand joined counts in ``CNT_PF_USELESS``. The exact rules are in the
architecture note, section "Compressibility-aware bypass and insertion".

.. list-table:: ``BYPASS_CTRL`` fields
   :header-rows: 1
   :widths: 18 10 10 62

   * - field
     - bits
     - reset
     - meaning
   * - MODE
     - [1:0]
     - 0
     - 0 off (normal policy in every set), 1 dueling, 2 aware in every set.
       A write of 3 is stored as 0.
   * - MIN_SIZE
     - [6:4]
     - 4
     - smallest candidate size in sub-blocks. A write of 0 is stored as 1, and
       a write above 4 as 4.

A write of ``BYPASS_CTRL`` takes effect for every pass that enters T2 after the
write, and a pass already in T2 may use the old or the new value. The count of
candidates that needed a victim, which selects every 32nd one, is cleared while
MODE is 0. A line larger than the number of allocatable regions is never a
candidate.

.. list-table:: ``BYPASS_STATUS`` fields
   :header-rows: 1
   :widths: 18 10 10 62

   * - field
     - bits
     - reset
     - meaning
   * - SELECTOR
     - [11:0]
     - midpoint
     - the policy selector, log2(``Cfg.LeaderSets``) + 4 bits wide (9 at full
       size, 6 at 64 sets), zero-extended. Its midpoint is half its range
       (256 at full size, 32 at 64 sets).
   * - AWARE
     - [16]
     - 0
     - the follower sets use the aware policy: 1 in mode 2, SELECTOR above the
       midpoint in mode 1, 0 in mode 0

The selector is held at its midpoint in mode 0 and holds its value in mode 2.
In mode 1 it counts every downstream read that an MSHR entry issues, up for a
line in a normal leader set and down for one in an aware leader set, and
saturates at 0 and at its top value. A read of a prefetch that no demand has
joined does not count. The count is made when the MSHR entry hands the read to
the downstream read queue, under the mode of the cycle after it, and the reads leave
the queue in order. A read that is still queued when the mode is written can
therefore count under the old mode. The reset value is the midpoint, 0x100 at
full size and 0x020 at 16 and 64 sets with 4 leader sets per policy. At 16 sets
the normal leaders are sets 0, 5, 10 and 15 and the aware leaders sets 3, 6, 9
and 12, and at 64 sets they are 0, 17, 34 and 51 and 15, 30, 45 and 60. The
general rule is in the architecture note.

Interrupts and the error log
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An ``IRQ_STATUS`` bit is set by its event whatever ``IRQ_ENABLE`` holds. When
an event and a clearing write meet in the same cycle, the event wins.

* ECC_UNCORR: an uncorrectable ECC error or a malformed compressed line, in any
  read, victim read or scrub.
* WB_ERROR: an error response on a downstream write.
* FILL_ERROR: an error response on a downstream read.
* MAINT_DONE: a maintenance operation completed.
* POWER_DONE: a power sequence ended.

The error log keeps the first error while ``ERR_INFO.VALID`` is 1. The address
is the byte address of the line, with the slice-select bits from
``slice_id_i``. A scrub pass reads a slot row and not a line, so an error that
it finds is logged with the set and slice-select bits alone and every other
address bit reads 0. Writing 1 to VALID clears the log, address and kind included.
When errors of several kinds arrive in the same cycle, the lowest KIND is kept.

.. list-table:: ``ERR_INFO.KIND``
   :header-rows: 1
   :widths: 15 85

   * - value
     - error
   * - 0
     - uncorrectable ECC error or malformed compressed line
   * - 1
     - error response on a downstream write
   * - 2
     - error response on a downstream read

Only the first error is logged. Later errors are still counted and set their
``IRQ_STATUS`` bit, but their addresses are lost until software clears VALID.
The slice never answers DECERR or EXOKAY upstream, and a downstream DECERR is
handled like SLVERR. Every error the slice reports is listed below.

.. list-table:: Errors
   :header-rows: 1
   :widths: 20 20 17 13 8 22

   * - event
     - upstream response
     - counter
     - ``IRQ_STATUS``
     - KIND
     - data lost
   * - illegal request
     - SLVERR on every R beat or on B
     - ``CNT_ILLEGAL``
     - none
     - not logged
     - none, the request has no effect
   * - single-bit ECC error
     - OKAY, corrected data
     - ``CNT_ECC_CORR``
     - none
     - not logged
     - none
   * - uncorrectable error in a clean line
     - SLVERR on every beat of the read
     - ``CNT_ECC_UNCORR``
     - ECC_UNCORR
     - 0
     - none, the line is invalidated and refetched
   * - uncorrectable error in a dirty line
     - SLVERR on every read until a full write replaces the line, or a clean
       writes it back and it is invalidated
     - ``CNT_ECC_UNCORR``
     - ECC_UNCORR
     - 0
     - the bytes of the bad sub-block, which reach memory as decoded
   * - error response on a downstream read
     - SLVERR to every read waiting on the fill
     - ``CNT_DOWN_READ_ERROR``
     - FILL_ERROR
     - 2
     - none, merged writes reach memory as a strobed write
   * - error response on a downstream write
     - none, the line was acknowledged earlier
     - ``CNT_DOWN_WRITE_ERROR``
     - WB_ERROR
     - 1
     - the written-back data, kept only by a copy that a clean left cached,
       until that copy is evicted
   * - unmapped APB offset
     - PSLVERR, read data zero
     - none
     - none
     - not logged
     - none

Event counters
~~~~~~~~~~~~~~

Every counter is 32 bits, wraps and is read-only. A write of 1 to
``CNT_CLEAR[0]`` clears them all, and the clear wins over an event in the same
cycle. Illegal requests count only in ``CNT_ILLEGAL``.

An event reaches its counter one cycle after its pulse, so a read returns the
events of every cycle up to two cycles before the read. The pulse of
``CNT_DOWN_WRITE_ERROR`` is the cycle after the B handshake, that of
``CNT_DOWN_READ_ERROR`` the cycle after the last R beat, and that of
``CNT_FILL`` the second cycle after it. The clear also drops
the events of the cycle before the clearing write: they are not in the value
read before the clear, and the counters read 0 in the cycle after it. Counting
starts again with the events of that cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 28 62

   * - offset
     - name
     - counts
   * - 0x100
     - ``CNT_READ_HIT``
     - reads that find their line present and no MSHR entry at T3, zero lines
       included
   * - 0x104
     - ``CNT_READ_MISS``
     - reads that allocate an MSHR entry
   * - 0x108
     - ``CNT_WRITE_HIT``
     - writes that find their line present and no MSHR entry at T3 (a full
       write counts at its install)
   * - 0x10C
     - ``CNT_WRITE_MISS``
     - writes that find their line absent and no MSHR entry at T3
   * - 0x110
     - ``CNT_FILL``
     - downstream reads, counted at their last R beat
   * - 0x114
     - ``CNT_EVICTION``
     - valid lines removed to make room (victim lines and the lines of victim
       super-blocks), not those removed by maintenance, power-down or ECC
       invalidation
   * - 0x118
     - ``CNT_WRITE_BACK``
     - downstream writes, counted when the buffer hands the line to the
       downstream master
   * - 0x11C
     - ``CNT_FORWARD``
     - MSHR entries sourced from the write-back buffer
   * - 0x120
     - ``CNT_MSHR_MERGE``
     - reads and writes that join an existing MSHR entry
   * - 0x124
     - ``CNT_ECC_CORR``
     - line reads and scrub passes with at least one corrected sub-block and
       no uncorrectable one
   * - 0x128
     - ``CNT_ECC_UNCORR``
     - line reads and scrub passes with an uncorrectable sub-block, or a
       malformed compressed line
   * - 0x12C
     - ``CNT_DOWN_READ_ERROR``
     - downstream reads with an error response on either beat
   * - 0x130
     - ``CNT_DOWN_WRITE_ERROR``
     - downstream writes with an error response on B
   * - 0x134
     - ``CNT_ILLEGAL``
     - upstream requests answered SLVERR because they are illegal
   * - 0x138
     - ``CNT_PF_ISSUED``
     - prefetches that allocate an MSHR entry, each of which reads its line
       from memory
   * - 0x13C
     - ``CNT_PF_DROPPED``
     - misses whose prefetches find the prefetch queue full, and prefetches
       not issued because their line is cached, has an MSHR entry or is held by
       the write-back buffer
   * - 0x140
     - ``CNT_PF_USEFUL``
     - first demand hits on prefetched lines, full writes included
   * - 0x144
     - ``CNT_PF_LATE``
     - prefetches whose line a demand request asks for before the fill is
       installed, once per prefetch
   * - 0x148
     - ``CNT_PF_USELESS``
     - prefetched lines removed before any demand hit, one per line, whatever
       removed them
   * - 0x14C
     - ``CNT_PF_FAILED``
     - prefetch fills with an error response that no demand request waited on
   * - 0x150
     - ``CNT_BYPASS``
     - candidate installs bypassed, counted when they leave T3
   * - 0x154
     - ``CNT_LOW_PRIORITY``
     - candidate installs placed at low priority under the aware policy,
       counted when they leave T3 having placed their line
   * - 0x158
     - ``CNT_ATOMIC``
     - atomics performed, compares that do not match included
   * - 0x15C
     - ``CNT_ATOMIC_ERROR``
     - legal atomics answered SLVERR, after a failed fill or on a poisoned line

Software
~~~~~~~~

The header ``include/cf_slice_regs.h`` gives every offset as ``CF_REG_*`` and
every field as a ``_SHIFT`` and an in-place ``_MASK`` macro, with the encodings
and reset values above. It is written by hand. It also gives the slice select
of the full-size configuration (``CF_SLICE_LSB``, ``CF_SLICE_BITS``), the bit
of region r in ``POWER_CTRL`` and ``POWER_STATUS`` (``CF_REGION_BIT(r)``) and
the offset of counter i (``CF_REG_CNT(i)``, in the order of the table above).
