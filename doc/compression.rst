Line compression format
=======================

Every line is stored either as a compressed stream of one to three sub-blocks,
as a raw line of four sub-blocks, or as no sub-block at all when every byte is
zero. The compressor (``cf_comp``) writes the stream and the decompressor
(``cf_decomp``) reads it back. This note defines the stream bit for bit. The
reference model in the testbench follows it, and where the RTL and this note
disagree, this note decides.

Words and groups
----------------

A line is 512 bits (64 bytes), little-endian, so byte *b* is line bits
``[8b+7:8b]``. We number the words and groups as follows:

- word *i* (0 to 15) is line bits ``[32i+31:32i]``,
- group *g* (0 to 3) contains words 4\ *g* to 4\ *g* + 3.

Word codes
----------

Each word gets a 3-bit code and a payload. Payloads are packed LSB first.

.. list-table::
   :header-rows: 1
   :widths: 10 10 40 10 30

   * - Code
     - Name
     - Condition
     - Payload bits
     - Payload contents
   * - ``000``
     - ZERO
     - the word is zero
     - 0
     - none
   * - ``001``
     - DICT
     - the word equals word *j* for some *j* < 4\ *g*
     - 4
     - *j*
   * - ``010``
     - SEXT
     - the word is nonzero and equals the sign extension of its low byte
       (-128 to 127 as a signed 32-bit integer)
     - 8
     - ``word[7:0]``
   * - ``011``
     - UPPER
     - ``word[31:8]`` equals ``word_j[31:8]`` for some *j* < 4\ *g*
     - 12
     - bits 3:0 hold *j*, bits 11:4 hold ``word[7:0]``
   * - ``100``
     - LITERAL
     - always applies
     - 32
     - the word
   * - ``101``, ``110``, ``111``
     - reserved
     - never written
     - none
     - a decoder flags the stream as malformed

Dictionary
----------

The dictionary is the line itself, indexed by word position. A word may only
refer to words of earlier groups (*j* < 4\ *g*), so group 0 never uses DICT or
UPPER, group 1 sees 4 entries, group 2 sees 8 and group 3 sees 12. Because a
word never refers to its own group, the four words of a group can be encoded
in parallel.

Encoder choice
--------------

The encoder takes the shortest payload that applies, which gives the priority
ZERO, DICT, SEXT, UPPER, LITERAL. DICT and UPPER take the lowest *j* that
matches. Note the consequences at the edges:

- a small value that also appears in an earlier group is coded DICT, not SEXT,
- 0xFFFFFF80 (-128) and 0x0000007F (127) are SEXT, while 0x00000080 (128) and
  0xFFFFFF7F (-129) are not, and become UPPER or LITERAL,
- UPPER may refer to a zero word, so 0x00000080 after a zero word in an
  earlier group is UPPER with that zero word as *j*.

Stream layout
-------------

Stream bits ``[3i+2:3i]`` hold the code of word *i*, so the 48 code bits come
first. The payloads follow in word order 0 to 15, each packed LSB first at bit
48 plus the payload sizes of the words before it. The stream length is
L = 48 + the sum of the payload sizes, between 48 and 560 bits. Because every
offset is a prefix sum of sizes known from the codes, the decoder finds every
payload in one step.

Size and raw threshold
----------------------

The size of a line counts its sub-blocks of 128 bits.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Line
     - Size
     - Stored sub-blocks
   * - every word zero
     - 0
     - none
   * - L ≤ 384
     - ceil(L / 128)
     - the stream, zero padded to 128 × size bits
   * - L > 384
     - 4 (raw)
     - the line itself

Payload sizes are multiples of 4 bits, so L moves in steps of 4. The largest
streams of each size are 128, 256 and 384 bits, and the shortest raw line has
L = 388. A poisoned line is always stored raw, even when it is zero.

Sub-blocks and regions
----------------------

Sub-block *k* holds stream bits ``[128k+127:128k]`` (line bits of the same
range for a raw line). A line of size *n* occupies *n* slots in *n* distinct
regions of its set, and sub-block *k* is placed in the *k*-th lowest of those
regions, so region 0 of the set, when used, holds sub-block 0. No alignment
network is needed. Each sub-block is stored with 9 SECDED check bits.

Malformed streams
-----------------

A stream of size 1 to 3 is malformed when any of these holds:

- a code is reserved,
- a DICT or UPPER index *j* is not below 4\ *g* for the group *g* of its word,
- L > 128 × size, which means a payload lies past the sub-blocks present.

A malformed stream must be flagged on both halves of the decoded line, never
silently decoded. Padding bits between L and 128 × size are written as zero
and ignored when read, and so are any bits of sub-blocks that are not present.
A stream need not be the encoder's own choice to be valid. A DICT index that
is not the lowest match, or a size larger than ceil(L / 128), decodes normally.

Worked examples
---------------

Lines are given as their nonzero words, and sub-blocks as 128-bit hex values.
Every example is also in the testbench's examples file.

Single small word
  Word 0 is 0x00000001, every other word is zero. Word 0 is SEXT with payload
  0x01 at bit 48. L = 56, size 1.

  ``sub-block 0 = 00000000000000000001000000000002``

Dictionary match
  Words 0 and 4 are 0x12345678. Word 0 is LITERAL, word 4 is DICT with *j* = 0.
  L = 84, size 1.

  ``sub-block 0 = 00000000000012345678000000001004``

Upper bytes match
  Word 0 is 0x12345678 and word 4 is 0x123456AB. Word 4 is UPPER with payload
  0xAB0 (*j* = 0, low byte 0xAB) at bit 80. L = 92, size 1.

  ``sub-block 0 = 000000000ab012345678000000003004``

Repeated word
  Every word is 0xDEADBEEF. Words 0 to 3 are LITERAL and words 4 to 15 are DICT
  with *j* = 0. L = 48 + 128 + 48 = 224, size 2.

  ``sub-block 0 = beefdeadbeefdeadbeef249249249924``

  ``sub-block 1 = 00000000000000000000deadbeefdead``

Boundary values
  Words 0, 1, 4, 5, 8 and 12 are 0x00000080, 0xFFFFFF7F, 0x000000FF,
  0xFFFFFF80, 0x00000080 and 0xFFFFFF00. The codes are LITERAL, LITERAL, UPPER
  (*j* = 0), SEXT, DICT (*j* = 0) and UPPER (*j* = 1). L = 148, size 2.

  ``sub-block 0 = 0ff0ffffff7f00000080003001013024``

  ``sub-block 1 = 00000000000000000000000000000108``

Raw line
  Sixteen random words that share no upper bytes give sixteen LITERAL codes and
  L = 560, so the line is stored raw in four sub-blocks.

Verification
------------

The reference model (``cf_ref_comp_pkg``) implements the encoder and decoder
as plain functions. The compressor testbench checks the RTL against it on
directed lines and on 100,000 generated lines, and checks that every stream
decodes back to its line. The generators cover every code in every group,
every DICT and UPPER index with ties, the SEXT boundaries, streams of 4 bits
below, at and above each sub-block boundary and the raw threshold, zero lines,
lines with one nonzero word and random data. The testbench also checks the
timing below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Property
     - Required
   * - compressor throughput, both inputs busy, install ready
     - one line per two cycles
   * - decompressor throughput
     - one line per cycle
   * - decompressor latency, words 0 to 7
     - three cycles after the input handshake
   * - decompressor latency, words 8 to 15
     - four cycles after the input handshake
