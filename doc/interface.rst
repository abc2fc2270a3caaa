Kladno-LDPC interface specification
===================================

Kladno-LDPC decodes and encodes quasi-cyclic non-binary LDPC codes over
GF(4), GF(8) and GF(16), and on the wide-field build also over GF(32) and
GF(64). Software places 32-byte descriptors on four rings in
memory and the block fetches them, reads samples, profile images and HARQ
buffers over its AXI4 master, and writes results, HARQ buffers and 16-byte
completion records back over the same port. Every node operation of the
decoder is a lookup in run-time tables that software loads with a profile.

This document is the contract for software and for verification. Everything
seen at the ports is given here. Cycle timing inside the block is not part of
the contract, except where a section says so.

.. contents::
   :local:
   :depth: 1

Parameters and ports
--------------------

One clock and one synchronous active-low reset drive the whole block.

.. list-table:: Build parameters of ``kl_top``
   :header-rows: 1

   * - parameter
     - default
     - legal values
     - meaning
   * - ``LANES``
     - 16
     - 8, 16, 32
     - decoder lanes and memory banks
   * - ``EDGES``
     - 6144
     - 2048 to 12288, a multiple of ``LANES`` times 128
     - edge memory capacity (circulants times Z of a profile)
   * - ``MSG_W``
     - 5
     - 4, 5, 6
     - decoder message width in bits
   * - ``GF_M_MAX``
     - 4
     - 4, or 6 with ``MSG_W`` = 6
     - largest field degree m that the build decodes and encodes

A build with ``GF_M_MAX`` other than 4, or other than 6 with ``MSG_W`` = 6,
stops at elaboration. The shipped wide-field build has 16 lanes, 6,144 edges,
``MSG_W`` = 6 and ``GF_M_MAX`` = 6. Every other shipped build has
``GF_M_MAX`` = 4.

.. list-table:: Ports of ``kl_top``
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 384 MHz target
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low, registered once inside the block (see
       HALT and reset)
   * - ``test_en``
     - in
     - 1
     - scan test mode, opens every clock gate; held low in functional operation
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - slave
     - 32-bit data, 12-bit address
     - AXI4-Lite register port (``awaddr``, ``awprot``, ``awvalid``,
       ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``,
       ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arprot``,
       ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid``,
       ``rready``)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - master
     - 128-bit data, 32-bit address, 4-bit ID
     - AXI4 memory port (``id``, ``addr``, ``len``, ``size``, ``burst``,
       ``lock``, ``cache``, ``prot``, ``valid``, ``ready`` on AW and AR;
       ``data``, ``strb``, ``last``, ``valid``, ``ready`` on W; ``id``,
       ``resp``, ``valid``, ``ready`` on B; ``id``, ``data``, ``resp``,
       ``last``, ``valid``, ``ready`` on R)
   * - ``irq``
     - out
     - 1
     - level interrupt from a flop, see Interrupts

The master issues INCR bursts of 16-byte beats (``size`` 4) with ``len`` at
most 15, never crossing a 4 KB boundary, with ``lock``, ``cache`` and ``prot``
tied to 0. Write bursts always carry their W beats in the order of their AW
requests, and the W beats of a burst are never held back by a read. The
W beats of a burst never wait for ``AWREADY``. The first can be offered from
the cycle after its AW request appears, so a slave may take the address and
the data in either order. At most
eight read and eight write bursts are outstanding. Each internal client uses
its own ID, so responses of one ID come back in order, and responses of
different IDs may be interleaved by the slave at burst granularity.
The block asks only for read beats it can take at once. Every internal
reader issues a request only when it has room for all of its beats and
takes each beat in the cycle it arrives, so ``RREADY`` is held high while
read bursts are outstanding.

All byte addresses given to the block (ring bases, buffers, images) must be
16-byte aligned. The low four bits of such a register or descriptor field
are ignored.

Register map
------------

Registers are 32 bits wide. A write with a partial ``wstrb`` updates only the
enabled bytes. Unmapped addresses read as 0 and ignore writes, with an
``OKAY`` response. Access types: RO read-only, RW read-write, W1C write one to
clear, W1S write one to set (reads return the current state), WO write-only
(reads return 0).

.. list-table:: Global registers
   :header-rows: 1

   * - offset
     - name
     - bits
     - access
     - reset
     - meaning
   * - 0x000
     - ``ID``
     - 31:0
     - RO
     - 0x4B4C4450
     - block identifier
   * - 0x004
     - ``BUILD``
     - 15:0 ``EDGES``, 23:16 ``LANES``, 27:24 ``MSG_W``, 31:28 version (1)
     - RO
     - build
     - build parameters
   * - 0x008
     - ``CTRL``
     - 0 ``HALT``, 1 ``PAIR``
     - RW
     - 0
     - ``HALT`` stops dispatch and new bursts (see HALT and reset).
       ``PAIR`` lets two short decodes share the decoder (see Pairs of short
       codewords)
   * - 0x00C
     - ``STATUS``
     - 0 ``IDLE``, 1 ``BUSY``, 2 ``QUIET``
     - RO
     - 0x5
     - ``IDLE``: no burst outstanding and none can start; ``BUSY``: a job is
       in flight; ``QUIET``: no job in flight and every unit idle (see
       Quiescing)
   * - 0x010
     - ``IRQ_STATUS``
     - 3:0 ring completion, 7:4 ring error, 8 idle reached
     - W1C
     - 0
     - set by the events named, see Interrupts
   * - 0x014
     - ``IRQ_ENABLE``
     - 8:0 as ``IRQ_STATUS``
     - RW
     - 0
     - interrupt enables
   * - 0x018
     - ``PROFILE_STATUS``
     - per slot s, bits 8s+7:8s: 0 valid, 1 load pending, 2 held job, 7:4
       generation (0 after reset, plus one (mod 16) at each completed load)
     - RO
     - 0
     - profile slot state
   * - 0x01C
     - ``BUILD_GF``
     - 3:0 ``GF_M_MAX``
     - RO
     - build
     - largest field degree of the build (``BUILD`` has no free field, so it
       sits beside it)
   * - 0x020
     - ``CN_ACTIVE``
     - 31:0
     - RO
     - 0
     - check-node lane-cycles (see Activity counters)
   * - 0x024
     - ``VN_ACTIVE``
     - 31:0
     - RO
     - 0
     - variable-node lane-cycles
   * - 0x028
     - ``SYN_ACTIVE``
     - 31:0
     - RO
     - 0
     - syndrome accumulator lane-cycles
   * - 0x02C
     - ``TABLE_LOADS``
     - 31:0
     - RO
     - 0
     - table sets loaded into lane table banks (see Activity counters)
   * - 0x030
     - ``COUNTER_CLEAR``
     - 0
     - WO
     - 0
     - writing 1 clears the four counters above, ``TABLE_WAIT`` and
       ``PAIRED``
   * - 0x034
     - ``TABLE_WAIT``
     - 31:0
     - RO
     - 0
     - cycles in which the decoder waits for a table set (see Activity
       counters)
   * - 0x038
     - ``PAIRED``
     - 31:0
     - RO
     - 0
     - decodes that ran as members of a pair (see Pairs of short codewords)

Each ring r (0 to 3) has a block of registers at 0x100 + 0x40 r.

.. list-table:: Ring registers (offset within the ring block)
   :header-rows: 1

   * - offset
     - name
     - bits
     - access
     - reset
     - meaning
   * - 0x00
     - ``RING_CTRL``
     - 0 ``ENABLE``, 1 ``ABORT``
     - RW, W1S
     - 0
     - ``ENABLE`` lets the ring fetch. A write with ``ABORT`` = 1 aborts the
       ring, and its ``ENABLE`` bit is ignored (see Abort)
   * - 0x04
     - ``RING_STATUS``
     - 0 ``HALTED``, 1 ``ABORTING``, 15:8 halt cause, 23:16 jobs in flight
     - RO
     - 0
     - halt cause is the status code that halted the ring (0 none)
   * - 0x08
     - ``DESC_BASE``
     - 31:4
     - RW
     - 0
     - descriptor ring base address
   * - 0x0C
     - ``DESC_SIZE``
     - 15:0
     - RW
     - 0
     - entries in the descriptor ring, 2 to 4096
   * - 0x10
     - ``DESC_PROD``
     - 15:0
     - RW
     - 0
     - producer index, written by software
   * - 0x14
     - ``DESC_CONS``
     - 15:0
     - RW
     - 0
     - consumer index, advanced by the block
   * - 0x18
     - ``CPL_BASE``
     - 31:4
     - RW
     - 0
     - completion ring base address
   * - 0x1C
     - ``CPL_SIZE``
     - 15:0
     - RW
     - 0
     - entries in the completion ring, 2 to 4096
   * - 0x20
     - ``CPL_PROD``
     - 15:0
     - RW
     - 0
     - completion producer index, advanced by the block
   * - 0x24
     - ``CPL_CONS``
     - 15:0
     - RW
     - 0
     - completion consumer index, written by software
   * - 0x28
     - ``DROP_COUNT``
     - 15:0
     - RO
     - 0
     - completion records dropped after a completion write error
   * - 0x2C
     - ``DROP_COOKIE``
     - 31:0
     - RO
     - 0
     - cookie of the first dropped record

``DESC_BASE``, ``DESC_SIZE``, ``DESC_CONS``, ``CPL_BASE``, ``CPL_SIZE`` and
``CPL_PROD`` can be written only while ``ENABLE`` is 0 and the ring has no job
in flight. Writes to them at other times are ignored. ``DESC_PROD`` and
``CPL_CONS`` can be written at any time. Indices count entries and wrap from
SIZE - 1 to 0. A ring is empty when ``DESC_CONS`` equals ``DESC_PROD``, so
software keeps at most SIZE - 1 descriptors posted. Enabling a ring with a
``DESC_SIZE`` or ``CPL_SIZE`` outside 2 to 4096 halts it at once with halt
cause ``DESC_INVALID``.

Writing ``ENABLE`` from 0 to 1 clears ``HALTED``, the halt cause,
``DROP_COUNT`` and ``DROP_COOKIE``. The block clears ``ENABLE`` itself when
it halts the ring or when an abort completes.

Rings, descriptors and completion records
-----------------------------------------

Descriptor r.i lies at ``DESC_BASE`` + 32 i. The block fetches a descriptor
when its ring is enabled, not empty, not halted, not aborting, the global
``HALT`` is 0, fewer than four jobs are active over all rings, the ring has
fewer than four jobs in flight, and the completion ring has room for one
more record than the ring has jobs in flight (room is
``CPL_SIZE`` - 1 - ((``CPL_PROD`` - ``CPL_CONS``) mod ``CPL_SIZE``)), and its
next descriptor is not a LOAD_PROFILE that was refused at its last fetch
because its slot has a load pending or a held job. That descriptor is read
again once the slot has neither. Among rings that can fetch, the lowest ring
number wins at every fetch (strict priority). The lowest-numbered ring that
can fetch has its fetch issued within 32 cycles, not counting cycles in
which an AR request waits for ``ARREADY``, eight read bursts are outstanding or a descriptor read waits for its last
beat. For this rule a job stops being active at the write response of its
last data write, or of its record for a job that writes no data, and a
register write takes effect at its handshake. A fetched descriptor is accepted, and ``DESC_CONS`` advanced, when
its two beats have arrived. From then on the job is in flight and completes
exactly once.

.. list-table:: Descriptor (32 bytes, little-endian 32-bit words)
   :header-rows: 1

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 7:0
     - ``OPCODE``
     - 1 DECODE, 2 ENCODE, 3 LOAD_PROFILE, others invalid
   * - 0
     - 9:8
     - ``SLOT``
     - profile slot
   * - 0
     - 16
     - ``HARQ_IN``
     - DECODE: combine with the HARQ buffer
   * - 0
     - 17
     - ``HARQ_OUT``
     - DECODE: write the combined channel indices to the HARQ buffer
   * - 0
     - 29:24
     - ``MAX_ITER``
     - DECODE: iteration limit, 1 to 32
   * - 1
     - 31:0
     - ``COOKIE``
     - returned in the completion record
   * - 2
     - 15:0
     - ``E``
     - DECODE and ENCODE: symbols in the transmission, 1 to 8192
   * - 2
     - 31:16
     - ``K0``
     - DECODE and ENCODE: start offset in the circular buffer, below T
   * - 3
     - 15:0
     - ``S``
     - DECODE and ENCODE: shortened symbols, below K
   * - 3
     - 31:16
     - ``P``
     - DECODE and ENCODE: punctured tail symbols, at most N - K
   * - 4
     - 31:0
     - ``SRC``
     - samples (DECODE), information (ENCODE), profile image (LOAD_PROFILE)
   * - 5
     - 31:0
     - ``DST``
     - result (DECODE), transmission (ENCODE)
   * - 6
     - 31:0
     - ``HARQ``
     - HARQ buffer (DECODE with ``HARQ_IN`` or ``HARQ_OUT``)
   * - 7
     - 31:0
     - reserved
     - ignored

Unused fields of an opcode are ignored. Bits not listed are reserved and
ignored.

A completion record is 16 bytes at ``CPL_BASE`` + 16 ``CPL_PROD``. The block
writes it, waits for its write response, and only then advances
``CPL_PROD`` and sets the ring's completion interrupt bit. Records of one ring
are written in the order in which the ring's descriptors were accepted.

.. list-table:: Completion record (16 bytes, little-endian 32-bit words)
   :header-rows: 1

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 31:0
     - ``COOKIE``
     - the descriptor's cookie (0 after a descriptor fetch error)
   * - 1
     - 7:0
     - ``STATUS``
     - status code
   * - 1
     - 15:8
     - ``ITERATIONS``
     - DECODE: iterations run (see Decoding), else 0
   * - 1
     - 23:16
     - ``OPCODE``
     - the descriptor's opcode (0 after a descriptor fetch error)
   * - 2
     - 15:0
     - ``SYNDROME_WEIGHT``
     - DECODE: checks with a nonzero syndrome in the delivered decisions
   * - 2
     - 31:16
     - ``DESC_INDEX``
     - the descriptor's index in its ring
   * - 3
     - 23:0
     - ``CRC``
     - DECODE with CRC: the CRC field received in the decoded information
   * - 3
     - 24
     - ``CRC_CHECKED``
     - DECODE: a CRC was checked
   * - 3
     - 25
     - ``CRC_OK``
     - DECODE: the CRC matched

Fields that do not apply are 0. An ``ABORTED`` record has ``ITERATIONS``,
``SYNDROME_WEIGHT`` and the CRC fields 0. A ``DMA_WRITE_ERR`` decode has the
CRC fields 0 and the ``ITERATIONS`` and ``SYNDROME_WEIGHT`` of its decode,
both 0 if it was not decoded.

.. list-table:: Status codes
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 0
     - ``OK``
     - job done; for DECODE a zero syndrome and a passed or absent CRC
   * - 1
     - ``NOT_CONVERGED``
     - DECODE: the syndrome was nonzero after ``MAX_ITER`` iterations
   * - 2
     - ``CRC_FAIL``
     - DECODE: zero syndrome, CRC mismatch
   * - 3
     - ``DESC_INVALID``
     - bad opcode or fields, nothing processed
   * - 4
     - ``PROFILE_INVALID``
     - slot invalid with no load pending, or its pending load was refused
   * - 5
     - ``PROFILE_REFUSED``
     - LOAD_PROFILE: the image broke a validation rule, the slot is invalid
   * - 6
     - ``DMA_READ_ERR``
     - SLVERR or DECERR on one of the job's reads
   * - 7
     - ``DMA_WRITE_ERR``
     - SLVERR or DECERR on one of the job's writes
   * - 8
     - ``DESC_FETCH_ERR``
     - SLVERR or DECERR on the descriptor fetch, the ring halts
   * - 9
     - ``ABORTED``
     - the ring was aborted while the job was in flight

A DECODE or ENCODE job is ``DESC_INVALID`` when any of these holds, checked
against the slot's profile at dispatch: ``MAX_ITER`` outside 1 to 32 (DECODE
only), ``E`` outside 1 to 8192, ``S`` ≥ K, ``P`` > N - K, T = 0, ``K0`` ≥ T,
or, for DECODE with a CRC profile, (K - ``S``) m ≤ L where L is the CRC
length. These checks need a valid profile, so ``PROFILE_INVALID`` is decided
first.

Jobs and ordering
-----------------

A job is in flight from its acceptance until its completion record is
written or dropped. It is active from its acceptance until its outcome is
known: its unit has finished it, or its status was decided without a unit
(for example ``DESC_INVALID``, ``PROFILE_INVALID`` or ``DESC_FETCH_ERR``).
A job of an aborted ring that a unit has taken stays active until the unit
has stopped it.
At most four jobs are active at once over all rings, and a ring has at most
four jobs in flight. ``RING_STATUS`` counts the jobs in flight, ``STATUS.BUSY``
is 1 while any ring has one, and a ring's protected registers stay locked
until its last record is written or dropped. The completion ring room
required at each fetch covers every job in flight, so a record never waits
for room. A job that is no longer active but whose record waits
for an earlier job of its ring counts against its own ring only, never
against the four active jobs. So a ring whose records wait behind its own
long decode never keeps another ring from fetching. For example, ring 3
posts a DECODE that runs 20 iterations and then three ENCODEs. The encodes
finish first and their records wait for the decode, and ring 3 now has four
jobs in flight and fetches no more. Only the decode is active, so ring 0 can
still have three jobs active, and a job posted on ring 0 is fetched,
dispatched and completed while the decode runs. Ring 3's four records are
then written in acceptance order once the decode finishes.

Decode jobs pass in
acceptance order through the frontend, the decoder and the output stage.
Encode jobs and profile loads run in their own units beside them, each in
acceptance order. Completion order across rings is free. Within a ring it is
acceptance order, whatever order the units finish in.

A job is dispatched to its unit once its fields have been checked. Each unit
takes its own jobs in acceptance order over all rings, except that later jobs
pass a job held by a profile load (below). A decode with ``HARQ_IN`` does not
pass a held decode with ``HARQ_OUT``. There is no order between units: a
job waits for its unit, for earlier jobs of the same unit and for the profile
rules below, never for a job of another unit. For example, while a long decode
runs and the next decode waits for the decoder, encodes and a LOAD_PROFILE for
another slot, on the same ring or another, start as soon as the encoder and
the profile unit are free, and they can complete while the first decode still
runs. Their completion records are still written in ring order, so on the ring
that holds the decodes a record waits for the decodes accepted before it.

Profile loads are ordered by acceptance:

* A LOAD_PROFILE for slot s is not accepted (the ring waits at that
  descriptor) while slot s has a load pending or a held job. This keeps at
  most one pending load per slot.
* Accepting it sets the slot's load-pending flag. The load starts once every
  job on slot s accepted before it is no longer active. A record that waits
  for ring order does not hold the load back. Jobs on slot s accepted
  while the load is pending are held: they count as in flight but do nothing
  until the load ends. Other jobs and rings go on.
* While the load is pending and has not started, the jobs accepted before it
  keep using the slot's current profile and tables, including table reloads
  for later phases.
* When the load ends the flag clears. After a completed load the slot is
  valid with a new generation and the held jobs run on the new profile. After
  a refused or failed load the slot is invalid and the held jobs complete
  with ``PROFILE_INVALID``.
* A DECODE or ENCODE on a slot that is invalid with no load pending completes
  with ``PROFILE_INVALID`` and nothing is processed.

HARQ reads wait for HARQ writes: a job's HARQ buffer read is issued only
after the write responses of every HARQ write of earlier decode jobs have
returned, so back-to-back transmissions of one codeword combine correctly
whatever the memory's read and write ordering. No other ordering exists
between the buffers of different jobs. Software must not let a job read a
buffer that an earlier job in flight writes, except through this HARQ rule.

Codes and profiles
------------------

A code has a base matrix of Mb rows and Nb columns over GF(2^m) with Z x Z
circulants. N = Nb Z symbols, K = (Nb - Mb) Z information symbols in
columns 0 to Nb - Mb - 1, and parity in the last Mb columns. Symbol v = j Z +
z lies in base column j. A circulant (r, j, s, h) connects check r Z + z to
symbol j Z + ((z + s) mod Z) with label h, for z = 0 to Z - 1. A codeword c
satisfies, for every check, the sum of h times c over its edges equal to 0.

GF(2^m) elements are m-bit integers in the polynomial basis with these
primitive polynomials. Bit b of a symbol is the coefficient of x^b.

.. list-table::
   :header-rows: 1

   * - m
     - field
     - polynomial
   * - 2
     - GF(4)
     - x^2 + x + 1
   * - 3
     - GF(8)
     - x^3 + x + 1
   * - 4
     - GF(16)
     - x^4 + x + 1
   * - 5
     - GF(32)
     - x^5 + x^2 + 1
   * - 6
     - GF(64)
     - x^6 + x + 1

A build decodes and encodes m from 2 to ``GF_M_MAX``.

Parity column Nb - Mb + j (j = 0 to Mb - 1) has exactly two circulants, both
with shift 0: one in row j (label d_j) and one in row (j + 1) mod Mb (label
l_j). The product of the l_j divided by the product of the d_j must not be 1,
so the parity part is solvable.

Profile image
~~~~~~~~~~~~~

LOAD_PROFILE reads a profile image of 288 + 32 (4 W_PH + W_FE) bytes from
``SRC``, where W_PH and W_FE are the phase image and frontend image sizes in
256-bit words (below). The format is the same on every build. The header
names the message width and field limit that the tables were made for, and
these fix the image's layout, so an image made for another build is refused
rather than read with the wrong layout. Multi-byte fields are little-endian.

.. list-table:: Profile image header (288 bytes)
   :header-rows: 1

   * - bytes
     - field
     - rule
   * - 0
     - magic 0x4B
     - must match
   * - 1
     - version 3, or 2 for an image without a schedule byte
     - 2 or 3
   * - 2
     - m
     - 2 to ``GF_M_MAX``
   * - 3
     - Z
     - 16 to 128, a multiple of 16 and of ``LANES``
   * - 4
     - Mb
     - 2 to 8
   * - 5
     - Nb
     - Mb + 1 to 16
   * - 6
     - C, circulant count
     - 1 to 48, and C Z at most ``EDGES``
   * - 7
     - CRC type
     - 0 none, 1 CRC-16, 2 CRC-24
   * - 8 to 11
     - phase start, one byte per phase 0 to 3
     - phase 0 starts at 1, each start at least the one before
   * - 12
     - erasure index
     - below 64
   * - 13
     - known-zero index
     - below 64
   * - 14 to 15
     - puncture mask, bit j for base column j
     - bits at Nb and above are 0
   * - 16 to 207
     - row-order list, 48 entries of 4 bytes: row, column, shift, label
     - first C entries used, the rest ignored
   * - 208 to 255
     - column-order list, 48 entries of 1 byte: index into the row-order list
     - first C entries used, the rest ignored
   * - 256
     - table message width W
     - equal to ``MSG_W``
   * - 257
     - table field limit
     - equal to ``GF_M_MAX``
   * - 258
     - schedule (version 3)
     - 0 flooding, 1 layered. A version 2 image is flooding, and its byte 258
       is ignored as before
   * - 259 to 287
     - reserved
     - ignored

The row-order list gives every circulant once, with the circulants of a row
contiguous. Rows may come in any order. The column-order list is a
permutation of 0 to C - 1 with the circulants of a column contiguous. The
list orders fix the edge order inside every check and every variable node
(see Decoding). The table designer lists rows and columns in non-decreasing
degree order, and the block also accepts any other order.

The load refuses the image, with ``PROFILE_REFUSED``, when any rule in the
table above fails, or when:

* an entry's row is at least Mb, its column at least Nb, its shift at least
  Z, or its label 0 or at least 2^m;
* two entries have the same row and column;
* a row's circulants are not contiguous in the row-order list, or a row has
  fewer than 4 or more than 12;
* the column-order list is not a permutation, or a column's circulants are
  not contiguous in it;
* an information column has a degree other than 2 or 3, or a base column
  has none;
* a parity column breaks the rule above (rows, shifts or label ratio).

A refused load leaves its slot invalid, so jobs on the slot complete with
``PROFILE_INVALID`` until a later load of it succeeds.

The rules of the header table and the range rules of the row-order entries
are decided as the header arrives. Once one of them fails, the block
requests no more of the image, takes and drops the beats it has already
requested, and writes the completion after the last of them. Such a load
reads at most 146 beats (2,336 bytes) of its image, which is the 18 header
beats and 128 beats requested ahead. The other list rules are decided up to
about 150 cycles after the header. A load refused by one of them stops
reading in the same way, but it may have read more of the image by then, or
all of it. A read error on a beat that the load requested gives
``DMA_READ_ERR``, also when the image is refused. A read error on a beat
that a refused load never requests is not seen, and the load completes
with ``PROFILE_REFUSED``.

After the header come the four phase images, phase 0 first, and then the
frontend image, each a whole number of 256-bit words. A 256-bit word is two
16-byte beats, low beat first, and bit b of a word is bit b mod 8 of byte
b / 8.

Phase table image
~~~~~~~~~~~~~~~~~

A phase image holds seven tables, each starting on a word boundary and padded
to a whole word, in the order below. With W = ``MSG_W`` and L = 2^``GF_M_MAX``
- 1 label rows, entry i of a table of width w occupies bits i w to i w + w - 1
of the table's bit string. A label h indexes its row as h - 1, so labels 1 to
2^m - 1 of a smaller field use the first rows and the rest are padding.

.. list-table:: Phase image tables
   :header-rows: 1

   * - table
     - set
     - index
     - entry width
     - words at W = 4 / 5 / 6, ``GF_M_MAX`` = 4
     - words at W = 6, ``GF_M_MAX`` = 6
   * - ``CN_MUL``
     - check node
     - (label - 1) × 2^W + message
     - W
     - 4 / 10 / 23
     - 95
   * - ``CN_CONV``
     - check node
     - a × 2^W + b
     - W
     - 4 / 20 / 96
     - 96
   * - ``CN_INV``
     - check node
     - (label - 1) × 2^W + product
     - W
     - 4 / 10 / 23
     - 95
   * - ``CH2MSG``
     - check node
     - channel index
     - W
     - 1 / 2 / 2
     - 2
   * - ``VN_A``
     - variable node
     - channel index × 2^W + message
     - W
     - 16 / 40 / 96
     - 96
   * - ``VN_B``
     - variable node
     - a × 2^W + message
     - W
     - 4 / 20 / 96
     - 96
   * - ``VN_DEC``
     - variable node
     - a × 2^W + message
     - ``GF_M_MAX``
     - 4 / 16 / 64
     - 96
   * - check-node set W_CN
     -
     -
     -
     - 13 / 42 / 144
     - 288
   * - variable-node set
     -
     -
     -
     - 24 / 76 / 256
     - 288
   * - total W_PH
     -
     -
     -
     - 37 / 118 / 400
     - 576

The first W_CN words of a phase image are its check-node set and the rest its
variable-node set. The decoder loads the two sets into its lane tables at
different times (see Activity counters and Quiescing).

Frontend table image
~~~~~~~~~~~~~~~~~~~~

The frontend image holds ``GF_M_MAX`` tables of 6-bit entries, in this order:
``T1`` indexed by s0 × 16 + s1 (6 words), then ``T2`` to ``T(GF_M_MAX - 1)``
each indexed by index × 16 + sample (24 words each), and ``COMB`` indexed by
a × 64 + b (96 words). W_FE is 150 words when ``GF_M_MAX`` is 4 and 198 when
it is 6.

Decoding
--------

Channel indices
~~~~~~~~~~~~~~~

Samples are 4-bit codes. Symbol i of a transmission has m samples, s_b for
symbol bit b. The channel index of a received symbol is x_1 = ``T1[s0, s1]``
for m = 2, and otherwise x_(m-1), where x_k = ``Tk[x_(k-1), s_k]`` for k = 2
to m - 1. So m = 4 gives ``T3[T2[T1[s0, s1], s2], s3]`` and m = 6 chains
``T1`` to ``T5``.

Rate matching
~~~~~~~~~~~~~

Rate matching is the same for both directions. The shortened symbols are the
last ``S`` information symbols, K - S to K - 1. The punctured symbols are the
symbols of columns set in the puncture mask and the last ``P`` symbols, N - P
to N - 1, leaving out shortened ones. The remaining T symbols, in increasing
symbol order, form the circular buffer B[0] to B[T - 1]. A transmission is
the sequence B[(K0 + i) mod T] for i = 0 to E - 1, so a symbol can appear
several times when E exceeds T.

The decoder starts every symbol at the erasure index, or with ``HARQ_IN`` at
its byte in the HARQ buffer. Shortened symbols are set to the known-zero
index and stay there. Then, for i = 0 to E - 1 in order, with x the channel
index of symbol i of the transmission and v its codeword symbol, the stored
value y of v becomes x at the first occurrence of v in the transmission when
``HARQ_IN`` is 0, and ``COMB[y, x]`` otherwise.

With ``HARQ_OUT`` the final N channel indices are written to the HARQ buffer,
one byte per symbol (bits 5:0, bits 7:6 zero), N bytes at ``HARQ``. With
``HARQ_IN`` the same layout is read, bits 7:6 ignored.

Iterations
~~~~~~~~~~

A profile's schedule byte selects flooding or the layered schedule below.
Under flooding, iteration k (1 to ``MAX_ITER``) is a check-node pass and
then a variable-node pass, both with the tables of phase p(k), the largest p
whose start is at most k.

Check-node pass. For check (r, z) let its edges be the circulants of row r in
row-order list order, k = 0 to d - 1, with labels h_k, and let y_k be the
message on edge k: ``CH2MSG[ch(v_k)]`` in iteration 1 and the
variable-to-check message of iteration k - 1 otherwise. Then, with all table
arguments as in the index column above::

    t_k  = CN_MUL[h_k, y_k]
    f_0  = t_0,       f_k = CN_CONV[f_(k-1), t_k]
    b_(d-1) = t_(d-1), b_k = CN_CONV[t_k, b_(k+1)]
    c_0  = b_1,       c_(d-1) = f_(d-2),   c_k = CN_CONV[f_(k-1), b_(k+1)]
    check-to-variable message on edge k = CN_INV[h_k, c_k]

In iterations 2 and up the pass also computes, for every check, the sum over
its edges of h_k times the decision of v_k from the previous variable-node
pass. When every sum is zero the decoder stops after this pass and delivers
those decisions, with ``ITERATIONS`` = k.

Variable-node pass. For symbol v with channel index x let its edges be the
circulants of its column in column-order list order, with check-to-variable
messages y_0, y_1 and, for degree 3, y_2::

    degree 2:  out_0 = VN_A[x, y_1]   out_1 = VN_A[x, y_0]
    degree 3:  a_0 = VN_A[x, y_0]     a_1 = VN_A[x, y_1]
               out_0 = VN_B[a_1, y_2] out_1 = VN_B[a_0, y_2] out_2 = VN_B[a_0, y_1]
    decision  = VN_DEC[out_0, y_0]

and out_k is the variable-to-check message on edge k. For m below
``GF_M_MAX`` only the low m bits of a ``VN_DEC`` entry form the decision, in the syndrome and in
the result. Shortened symbols are decoded like every other symbol, from
their known-zero channel index, and their decisions count in the syndrome.

After the variable-node pass of the last allowed iteration a final check
computes the syndrome of its decisions without running the tables. The job
then ends with ``ITERATIONS`` = ``MAX_ITER``, converged when the syndrome is
zero. ``SYNDROME_WEIGHT`` counts the checks with a nonzero sum in the
delivered decisions, so it is 0 for a converged decode.

Layered schedule
~~~~~~~~~~~~~~~~

A layered profile runs its base rows as layers. Layer order is the order in
which the rows appear in the row-order list, and iteration k (1 to
``MAX_ITER``) runs every layer once in that order with both table sets of
phase p(k). The decoder keeps one message per edge, the check-to-variable
message of the edge's last update, and the decisions of all N symbols. Each
layer sees every message and decision written by the layer before it in
layer order.

For an edge of row r on symbol v in column j, let a and b be the column's
other circulants, a being the one earlier in the column-order list (a degree-2
column has only a). Their messages on symbol v are y_a and y_b. In iteration
1 an other circulant counts as available when its row comes before r in the
layer order, and in every later iteration it is always available. The
message from v into the check (v2c) is then, with x the channel index of v:

.. list-table::
   :header-rows: 1

   * - available
     - v2c
   * - neither
     - ``CH2MSG[x]``
   * - a only
     - ``VN_A[x, y_a]``
   * - b only
     - ``VN_A[x, y_b]``
   * - a and b
     - ``VN_B[VN_A[x, y_a], y_b]``

The check runs the check-node equations of a flooding pass on these v2c
messages (``CN_MUL``, the chains, the combine and ``CN_INV``), in row-order
list edge order. For every edge, c2v is the result of ``CN_INV``. The
edge's message becomes c2v, and the decision of v becomes ``VN_DEC[v2c, c2v]``
(low m bits). A row never holds a column twice, so the checks of one layer
touch every symbol at most once.

Each layer also computes, for every check of the row, the sum of h_k times
the decisions of its symbols as read before the layer's writes. The layer is
clean when every such sum is zero and no decision written by the layer
differs from the decision read for that symbol. Let c count consecutive
clean layers. It is 0 at the start of a job and stays 0 through iteration 1.
From layer 0 of iteration 2 on, each clean layer adds one and each layer that
is not clean sets it to 0. When c reaches Mb the job ends with status OK,
``ITERATIONS`` = the iteration in which that layer ran, and
``SYNDROME_WEIGHT`` = 0, and the decisions then held are delivered.

Otherwise, after the last layer of iteration ``MAX_ITER``, the decisions held
are checked as in the final check of flooding. The job ends with
``ITERATIONS`` = ``MAX_ITER``, OK when every check sums to zero and
NOT_CONVERGED otherwise, with ``SYNDROME_WEIGHT`` the number of nonzero
checks. The decisions held after iteration 1 depend only on this job, so the
result never depends on an earlier job.

Pairs of short codewords
~~~~~~~~~~~~~~~~~~~~~~~~

This section specifies a feature that the present RTL does not build yet:
``CTRL.PAIR`` reads 0 whatever is written, ``PAIRED`` reads 0, and every
decode runs alone.

A short code leaves most of the decoder idle, so two decodes of a short
profile can share it. A profile is short when its codeword has at most 1,024
symbols (Nb Z) and at most ``EDGES`` / 2 edges (C Z), for example 3,072 edges
at the default build and 1,024 at a 2,048-edge build. The loader decides this
once per load.

While ``CTRL.PAIR`` is 1, two decodes pair when they reach the frontend one
after the other and both use the same slot and generation of a short
profile. Only decodes reach the frontend, so an ENCODE or a LOAD_PROFILE of
another slot accepted between them does not keep them apart, while a
completed LOAD_PROFILE of their own slot between them does, because it
changes the generation. Rings, priorities, ``MAX_ITER``, the HARQ flags and
rate matching play no part, and neither does the outcome of the first
decode's sample read. ``CTRL.PAIR`` is read when the frontend starts filling
a channel-memory half with a decode, so a write takes effect from the next
half whose fill starts after it, and a half whose fill has started keeps the
value it read.

The first decode of a pair is filled as usual. When its fill ends and the
next decode at the frontend pairs with it, that decode is filled into the
same half. If no decode is waiting yet, the half waits for one while the
decoder is busy with the other half, and goes to the decoder alone once the
decoder waits for it and no decode is waiting at the frontend. A decode that
does not pair ends the wait, and the half goes alone. Pairing therefore adds
no wait while the decoder is busy, and at most the second decode's fill to
the first one's latency when the decoder is idle. Whether a decode pairs can
so depend on the cycle in which it is dispatched. Two decodes of one short
slot and generation always pair when ``CTRL.PAIR`` is 1 before the first
one's fill starts, the second is dispatched before that fill ends, and the
decoder is busy with the other half until both fills have ended.

The HARQ rule below holds inside a pair too. The first decode's HARQ write
is issued as soon as its fill ends, and a later decode's HARQ read, its
partner's included, waits for the write responses of every earlier HARQ
write, so a pair can hold two transmissions of one codeword.

Each decode of a pair is decoded exactly as it would be alone: every decoded
symbol, ``STATUS``, ``ITERATIONS``, ``SYNDROME_WEIGHT`` and CRC field is the
one given above for that decode alone, whatever its partner does. Only the
timing changes. The two decodes run their passes (or layers) interleaved,
and each stops on its own. Their results are written in the order in which
they were filled, so a second decode that ends first waits for the first
one's result write. Completion records keep their ring order, and across
rings their order stays free, as for any two decodes.

A decode whose fill ends with an error or an abort completes with that
status as it would alone, and its partner decodes on alone to its own result.
An abort of one member's ring during the decode ends that member with
``ABORTED`` and leaves the other member's decode and result unchanged, and
the same holds for a result write error of one member. A reset clears
``CTRL.PAIR``.

``PAIRED`` adds two each time a half that holds two decodes whose fills both
ended without error or abort goes to the decoder, also when one of them is
aborted before it decodes. It wraps at 2^32 and is cleared by
``COUNTER_CLEAR``. A half whose fill started with ``CTRL.PAIR`` at 0 never
adds to it.

Results
~~~~~~~

The result of a decode is the K - S unshortened information symbols of the
delivered decisions, packed m bits each into a bit stream (symbol i in bits
i m to i m + m - 1, bit j of the stream is bit j mod 8 of byte j / 8),
written to ``DST`` as ceil((K - S) m / 8) bytes. Unused bits of the last byte
are 0. Bytes past the end are not written. A result is written for OK,
NOT_CONVERGED and CRC_FAIL.

With a CRC profile of length L (16 or 24) the last L bits of the result
stream hold the CRC, most significant bit first, and the CRC covers the bits
before it in stream order. The CRC register starts at 0 with no final
inversion and no reflection, with the polynomials 0x1021 (CRC-16) and
0x864CFB (CRC-24). ``CRC`` in the record is the received field, and
``CRC_OK`` says whether it equals the CRC computed over the decoded
information. The CRC is checked, and the three fields filled, for every
result that is written, so also for ``NOT_CONVERGED``, which stays the status
whatever the CRC gives. A decode whose result write fails completes with
``DMA_WRITE_ERR`` and all three fields 0.

Encoding
~~~~~~~~

ENCODE reads K - S information symbols from ``SRC`` in the result packing,
sets the shortened symbols to zero, computes the parity so that every check
sums to zero, and writes the E symbols of the transmission to ``DST`` in the
same packing (ceil(E m / 8) bytes).

Sample buffer
~~~~~~~~~~~~~

A decode reads E m samples from ``SRC``, two to a byte, low nibble first, in
transmission order (symbol i's sample s_b is sample i m + b).
ceil(E m / 32) beats are read.

Activity counters
-----------------

``CN_ACTIVE`` adds, every cycle, the number of check-node lanes whose
datapath enable is high, and ``VN_ACTIVE`` the same for variable-node lanes.
A lane's datapath enable is the OR of the enables of its message and chain
registers. ``SYN_ACTIVE`` counts the syndrome accumulators' enabled
lane-cycles. ``TABLE_LOADS`` counts table set loads that complete into a lane
table bank, a check-node set and a variable-node set counting one each, so
the first load of a phase counts two. The counters wrap at 2^32.

The lane tables hold two banks of each set. The check-node set of a job's
next phase is loaded during the variable-node pass before the phase changes,
and its variable-node set during the first check-node pass of the new phase,
so no set is loaded for a phase that the job does not enter. A pass whose set
has not finished loading waits for it, and the wait counts in the job's
latency. Back-to-back decodes of one profile whose jobs end in the first
phase load no set after the first job (``TABLE_LOADS`` stays constant).

A layered job uses both sets of its phase in every layer. Let p(k) be the
phase of iteration k. When p(k + 1) differs from p(k) and k + 1 is at most
the job's ``MAX_ITER``, both sets of p(k + 1) are loaded, the check-node set
first: from layer 0 of iteration 1 when k = 1, and otherwise once the first
layer of iteration k that is not clean has finished its last write, because
the job cannot then end in iteration k. A layer whose sets have not finished
loading waits before its first step. ``TABLE_WAIT`` adds one for every cycle
in which the first step of a pass or a layer of either schedule is held only
because a table set of its phase is not yet loaded, plus one cycle per wait
for the load's completion to be seen. A cycle in which the decoder also waits
for the previous job's decisions to be read out does not count. It wraps at
2^32 like the other counters. With a pair in the decoder a cycle counts once,
also when both decodes wait for tables, and it does not count while the
waiting decode's stream still issues the other decode's pass or layer.

A pair uses the same sets. A set of a phase is loaded when either decode of
the pair will enter that phase within its own ``MAX_ITER``, by the rules
above, and a load that has started is cancelled, when its decode ends or its
ring is aborted, only if neither decode left in the decoder nor the decode
waiting next at the decoder needs that set. Two decodes of a pair that end
in the first phase load no set, as for one decode.

For a run of decodes of the default profile, ``CN_ACTIVE`` must stay within
1.05 × (edges of the code) × (iterations run), and ``VN_ACTIVE`` the same.
The limit applies to the default flooding profile. Layered jobs count their
lane-cycles in the same counters, and their figures are reported as
measured.

Quiescing
---------

The block stops every clock and memory access it does not need. Consider the
cycle in which the write response of the last completion record arrives,
when no job is in flight, no descriptor is being fetched and no burst is
outstanding. Within 16 cycles of it, every lane's datapath and syndrome
enable, every memory enable (SRAM chip select and flop RAM read and write
enables) and every clock gate enable of the decoder, encoder, frontend and
profile units is low, and ``STATUS.QUIET`` reads 1. They stay so until a
descriptor is fetched again. This holds also when the last job ends while a
table set of its next phase is loading (a decode that converges in the first
check-node pass of a new phase): a set load that no job in the decoder needs
any longer stops within four cycles of the job's end.

``STATUS.QUIET`` reads 1 only while no job is in flight and every unit is
idle, and all the enables named above are then low. It drops as soon as a
job is dispatched. The register port and the job queue are not bound by
this rule, because they answer software at any time: a register write or a
descriptor fetch may open their own clock gates while ``STATUS.QUIET`` reads
1.

``test_en`` opens every clock gate for scan test. It must be held low in
functional operation, where the quiescing rule applies.

Interrupts
----------

``IRQ_STATUS`` bit r is set when a completion record of ring r has been
written. Bit 4 + r is set when ring r halts (descriptor fetch error,
completion write error, or a SIZE out of range). Bit 8 is set when ``STATUS.IDLE``
rises while ``CTRL.HALT`` is 1, and by every write of 1 to ``CTRL.HALT``
that finds ``STATUS.IDLE`` at 1, whether ``HALT`` was 0 or 1 before. So
software can wait for bit 8 after every ``HALT`` write. ``irq`` is
registered. It is high from the cycle after a status bit that is also set in
``IRQ_ENABLE`` is set, and low from the cycle after the last such bit
clears.

Errors
------

.. list-table:: Error outcomes
   :header-rows: 1

   * - condition
     - outcome
   * - SLVERR or DECERR on a read of a job (samples, HARQ, information,
       profile image)
     - the job completes with ``DMA_READ_ERR``; its remaining reads drain and
       nothing more is written for it; later jobs go on. A failed profile
       load leaves the slot invalid
   * - SLVERR or DECERR on a data write of a job (result, transmission,
       HARQ)
     - the job completes with ``DMA_WRITE_ERR`` once all its write responses
       have returned
   * - error on a descriptor fetch
     - a record with ``DESC_FETCH_ERR`` and cookie 0 is written, the ring
       halts, ``DESC_CONS`` advances past the descriptor
   * - error on a completion record write
     - the ring halts with halt cause ``DMA_WRITE_ERR``; ``CPL_PROD`` does not
       advance over the record; that job and every later job of the ring
       still in flight finish, and their records are dropped and counted in
       ``DROP_COUNT``, with the first one's cookie in ``DROP_COOKIE``. A
       descriptor whose fetch was in flight counts as in flight
   * - bad descriptor fields
     - ``DESC_INVALID``, nothing processed

Abort
~~~~~

Writing 1 to ``RING_CTRL.ABORT`` stops the ring's fetching and clears
``ENABLE``. Every job of the ring in flight completes once with ``ABORTED``,
whatever its unit reports. The units stop such jobs early where they can,
letting issued bursts finish. ``ABORT`` reads 1 until the last of them has
completed. Jobs of other rings are not affected, and a lane table load made
for a job of another ring goes on. An abort of a LOAD_PROFILE
that has started leaves its slot invalid and its held jobs complete with
``PROFILE_INVALID``. A LOAD_PROFILE aborted before it has started leaves the
slot as it was, and its held jobs then run on the slot's current profile, or
complete with ``PROFILE_INVALID`` if the slot is invalid.

``ABORT``, and a write that clears ``ENABLE``, act at the edge after the
write's handshake. A descriptor fetch started before then still reads its
descriptor, however late its AR request appears, and the job is accepted
(with ``ABORTED`` after an abort).

HALT and reset
--------------

The block registers ``rst_n`` once, and its logic is held in reset at every
clock edge that follows an edge at which ``rst_n`` was sampled low. Every
valid and ready output of both ports comes straight from a flop that is
cleared at each edge at which ``rst_n`` is sampled low. So at every edge at
which the logic is in reset, no valid or ready output is high, and no
transfer is accepted or issued. Seen at the ports, the reset takes effect
one edge late:

* At the first edge at which ``rst_n`` is sampled low, the ports still work
  as in the cycle before, and a transfer may complete there. A burst whose
  AR or AW is taken at that edge is abandoned like every other burst in
  flight. From the next edge on, every valid and ready output is low.
* The first edge at which ``rst_n`` is sampled high again is still a reset
  edge for the logic. In the cycle after it the register port's
  ``AWREADY``, ``WREADY`` and ``ARREADY`` are high, so a register access
  presented in the first cycle after ``rst_n`` rises is taken at the second
  edge at which ``rst_n`` is high. From then on both ports follow their
  normal rules, and AW and W may come in either order.

Reset returns every register to its reset value, disables the
rings, invalidates every profile slot and drops every job in flight. AXI4
write data carries no ID, so a reset in the middle of a write burst would
leave the interconnect waiting for beats. The interconnect and the memory
must therefore be reset together with the block, or the block must first
reach IDLE:

1. Software sets ``CTRL.HALT``. No descriptor is fetched and no job is
   dispatched. An AR or AW request can still appear at the edge after the
   handshake of the ``HALT`` write, and none appears later.
2. Bursts already issued finish, with every W beat sent and every response
   taken.
3. ``STATUS.IDLE`` then reads 1 (and ``IRQ_STATUS`` bit 8 is set). No burst
   can start while ``HALT`` stays 1, so the block may now be reset alone.

Clearing ``HALT`` without a reset resumes every job where it stopped.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
     - covering test
   * - a register read and a write of the same register
     - a read whose AR handshake is at or before the later of the write's AW
       and W handshakes returns the value before the write, and a later read
       the new value
     - none aims at these cycles
   * - an event that sets an ``IRQ_STATUS`` bit in the cycle in which a write
       of 1 clears it
     - the bit stays set
     - none aims at this cycle
   * - ``DESC_PROD`` written while a descriptor of the ring is being fetched
     - the fetch completes; the new index is seen at the next fetch decision
     - ``top_races`` (``prod_during_fetch``)
   * - ``ABORT`` written while a job of the ring is completing
     - if the write of its record has not begun, the record says
       ``ABORTED``, and from the start of the write until the write response
       the record keeps the unit's status. Seen at the ports, let A be the
       first clock edge at which ``m_axi_awvalid`` is high with the record's
       address, and H the edge at which the register port takes the
       ``ABORT`` write (the later of its AW and W handshakes). With H at
       A - 5 or later the record keeps the unit's status. With H at A - 6
       or earlier the record says ``ABORTED`` if the write address channel
       was free, that is, as sampled at edge A - 2, ``m_axi_awvalid`` was low,
       fewer than eight write bursts were outstanding and ``HALT`` was 0. A
       burst whose B handshake is at edge A - 3 or A - 2 still counts as
       outstanding there, because the block registers write responses at
       the port. Otherwise the record may have waited for the
       channel after its write began, and either outcome is correct
     - ``top_races`` (``abort_during_record_write``,
       ``abort_between_record_address_and_data``), ``top_record_race``
       (``abort_around_record_address``)
   * - ``ABORT`` while a descriptor fetch of the ring is in flight
     - the fetch completes and the job is accepted and completes with
       ``ABORTED``, whatever its opcode. A LOAD_PROFILE fetched this way is
       accepted even if its slot has a load pending or a held job, and it
       changes no slot state
     - ``top_races`` (``abort_during_fetch``,
       ``abort_blocked_load_during_fetch``), unit ``regs_jobq_flow``
   * - completion record write error while a descriptor fetch of the ring
       is in flight
     - the fetch completes, the job is accepted and runs, and its record is
       dropped, as for every job of the halted ring
     - ``top_halts`` (``record_error_with_fetch_in_flight``)
   * - LOAD_PROFILE and jobs on one slot
     - as in Jobs and ordering
     - ``top_profile_order``, ``top_errors`` (``abort_profile_load``),
       ``top_dispatch`` (``decode_behind_queued_loads``),
       ``top_ring_priority_waits`` (``load_behind_waiting_record``)
   * - completion ring full
     - the ring fetches nothing until software advances ``CPL_CONS``; other
       rings go on
     - ``top_races`` (``completion_ring_full``), ``top_back_to_back``
       (``one_ring``)
   * - write to a protected ring register while the ring is enabled or has
       jobs in flight
     - ignored, ``OKAY`` response
     - ``top_registers`` (``protected_ring_registers``)
   * - two rings ready at one fetch decision
     - the lower ring number is fetched
     - ``top_back_to_back`` (``two_rings_priority``)
   * - a ring's records wait behind its own long job while another ring
       posts jobs
     - the waiting records hold no active place, so the other ring is
       fetched and completes, as in Jobs and ordering
     - ``top_ring_priority_waits`` (``records_wait_behind_long_decode``)
   * - ``HALT`` written while the block is already idle
     - ``IRQ_STATUS`` bit 8 is set
     - ``top_halts`` (``halt_while_idle``)
   * - ``HALT`` set while a job runs
     - the job pauses at its next burst and resumes when ``HALT`` clears
     - ``top_errors`` (``halt_and_resume``)
   * - ``COUNTER_CLEAR`` in a cycle in which a counter adds
     - the counter reads 0 afterwards; that cycle's count is lost
     - ``top_races`` (``counter_clear_while_adding``), which clears while
       the counters add but aims at no particular cycle
   * - a symbol repeated in a transmission within a few symbols
     - every occurrence is combined in order, as specified above
     - ``top_rate_match`` (case T = 3, E = 12)
