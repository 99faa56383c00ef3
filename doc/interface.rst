Interface specification
=======================

mixite-llc is a memory-side system cache placed between four AXI4 agents and
four AXI4 memory controllers. It holds 8 MB in eight slices of 1 MB, each
16-way set associative with 1,024 sets of 64-byte lines. To the agents it
behaves as memory. To the memory controllers it is a manager that reads and
writes whole lines. Software sees it through an APB4 register window.

We specify here what is seen at the ports and registers, fully enough to
write the reference model and the top-level tests without the RTL. The
microarchitecture is in the architecture note. Sizes are those of the full
build (``MxlFullCfg``). The layout build (``MxlLayoutCfg``) has one ingress
port, two slices of 64 sets and one memory port, and every width below that
depends on the configuration follows from it.

Ports
-----

The block has one clock and one reset. Every input is sampled and every
output is driven on the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 18 6 20 12 44

   * - Port
     - Dir
     - Type
     - Count
     - Use
   * - ``clk_i``
     - in
     - ``logic``
     - 1
     - Clock, 600 MHz
   * - ``rst_ni``
     - in
     - ``logic``
     - 1
     - Asynchronous reset, active low, synchronized inside
   * - ``s_axi_req_i``
     - in
     - ``axi_s_req_t``
     - 4 (layout 1)
     - Subordinate port p, from agent p
   * - ``s_axi_rsp_o``
     - out
     - ``axi_s_rsp_t``
     - 4 (layout 1)
     - Subordinate port p, to agent p
   * - ``m_axi_req_o``
     - out
     - ``axi_m_req_t``
     - 4 (layout 1)
     - Manager port k, to memory controller k
   * - ``m_axi_rsp_i``
     - in
     - ``axi_m_rsp_t``
     - 4 (layout 1)
     - Manager port k, from memory controller k
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - 1
     - Register access, APB4 requester side
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - 1
     - Register access, APB4 completer side
   * - ``irq_o``
     - out
     - ``logic``
     - 1
     - Interrupt, level, active high
   * - ``pwr_down_o``
     - out
     - ``logic``
     - 8 (layout 4)
     - Bit g is asserted when every way of power group g is disabled and
       walked

The AXI and APB ports are packed structs from ``mxl_pkg``, first field most
significant. The bit positions below are those of the full build. In the
layout build only the manager ID is narrower (5 bits, 1 + 1 + 3), which moves
every field above it.

Power group g holds ways ``PWR_GROUP_WAYS * g`` to ``PWR_GROUP_WAYS * g +
PWR_GROUP_WAYS - 1``. In the full build a group is a pair of ways, because the
data macros are addressed by way and then set and each macro holds two ways.
In the layout build a data half of 1,024 words maps onto macros 256 words
deep, so a group is four ways. Elaboration fails if the ways held by one data
macro and ``PWR_GROUP_WAYS`` disagree.

Subordinate ports
~~~~~~~~~~~~~~~~~

.. rubric:: ``axi_s_ax_t``, 77 bits

AW and AR of a subordinate port.


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``id``
     - 76:73
     - 4
     - Transaction ID, any of 16
   * - ``addr``
     - 72:33
     - 40
     - Byte address
   * - ``len``
     - 32:25
     - 8
     - Beats minus one
   * - ``size``
     - 24:22
     - 3
     - Bytes per beat, log2, 0 to 5
   * - ``burst``
     - 21:20
     - 2
     - 0 FIXED, 1 INCR, 2 WRAP
   * - ``lock``
     - 19
     - 1
     - 1 exclusive access
   * - ``cache``
     - 18:15
     - 4
     - Allocate hint when bit 1 and bit 2 or 3 are set, bit 0 ignored
   * - ``prot``
     - 14:12
     - 3
     - Ignored
   * - ``qos``
     - 11:8
     - 4
     - Ignored
   * - ``region``
     - 7:4
     - 4
     - Ignored
   * - ``user``
     - 3:0
     - 4
     - Partition ID

.. rubric:: ``axi_w_t``, 289 bits

W of both port kinds.


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``data``
     - 288:33
     - 256
     - Write data, byte lane i is address bit 4:0 = i
   * - ``strb``
     - 32:1
     - 32
     - Byte strobes
   * - ``last``
     - 0
     - 1
     - Last beat of the burst

.. rubric:: ``axi_s_b_t``, 6 bits


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``id``
     - 5:2
     - 4
     - ID of the write burst
   * - ``resp``
     - 1:0
     - 2
     - 0 OKAY, 1 EXOKAY, 2 SLVERR, 3 DECERR

.. rubric:: ``axi_s_r_t``, 263 bits


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``id``
     - 262:259
     - 4
     - ID of the read burst
   * - ``data``
     - 258:3
     - 256
     - Read data
   * - ``resp``
     - 2:1
     - 2
     - Response of this beat
   * - ``last``
     - 0
     - 1
     - Last beat of the burst

.. rubric:: ``axi_s_req_t``, 448 bits

Agent to block.


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``aw``
     - 447:371
     - 77
     - Write address
   * - ``aw_valid``
     - 370
     - 1
     - Handshake
   * - ``w``
     - 369:81
     - 289
     - Write data
   * - ``w_valid``
     - 80
     - 1
     - Handshake
   * - ``b_ready``
     - 79
     - 1
     - Handshake
   * - ``ar``
     - 78:2
     - 77
     - Read address
   * - ``ar_valid``
     - 1
     - 1
     - Handshake
   * - ``r_ready``
     - 0
     - 1
     - Handshake

.. rubric:: ``axi_s_rsp_t``, 274 bits

Block to agent.


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``aw_ready``
     - 273
     - 1
     - Handshake
   * - ``ar_ready``
     - 272
     - 1
     - Handshake
   * - ``w_ready``
     - 271
     - 1
     - Handshake
   * - ``b_valid``
     - 270
     - 1
     - Handshake
   * - ``b``
     - 269:264
     - 6
     - Write response
   * - ``r_valid``
     - 263
     - 1
     - Handshake
   * - ``r``
     - 262:0
     - 263
     - Read data

Manager ports
~~~~~~~~~~~~~

The W channel of a manager port uses ``axi_w_t`` as above.

.. rubric:: ``axi_m_ax_t``, 81 bits

AW and AR of a manager port.


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``id``
     - 80:73
     - 8
     - {slice within port, source, index}, see the address map
   * - ``addr``
     - 72:33
     - 40
     - Line base, plus 32 for a read whose critical half is 1
   * - ``len``
     - 32:25
     - 8
     - Always 1 (two beats)
   * - ``size``
     - 24:22
     - 3
     - Always 5 (32 bytes)
   * - ``burst``
     - 21:20
     - 2
     - 2 WRAP on AR, 1 INCR on AW
   * - ``lock``
     - 19
     - 1
     - Always 0
   * - ``cache``
     - 18:15
     - 4
     - Always 0b0010 (normal, non-cacheable, non-bufferable)
   * - ``prot``
     - 14:12
     - 3
     - Always 0
   * - ``qos``
     - 11:8
     - 4
     - Always 0
   * - ``region``
     - 7:4
     - 4
     - Always 0
   * - ``user``
     - 3:0
     - 4
     - Always 0

.. rubric:: ``axi_m_b_t``, 10 bits


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``id``
     - 9:2
     - 8
     - ID of the write
   * - ``resp``
     - 1:0
     - 2
     - Write response from memory

.. rubric:: ``axi_m_r_t``, 267 bits


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``id``
     - 266:259
     - 8
     - ID of the read
   * - ``data``
     - 258:3
     - 256
     - Read data, one line half
   * - ``resp``
     - 2:1
     - 2
     - Response of this beat
   * - ``last``
     - 0
     - 1
     - Second beat

.. rubric:: ``axi_m_req_t``, 456 bits

Block to memory.


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``aw``
     - 455:375
     - 81
     - Handshake
   * - ``aw_valid``
     - 374
     - 1
     - Handshake
   * - ``w``
     - 373:85
     - 289
     - Handshake
   * - ``w_valid``
     - 84
     - 1
     - Handshake
   * - ``b_ready``
     - 83
     - 1
     - High once out of reset
   * - ``ar``
     - 82:2
     - 81
     - Handshake
   * - ``ar_valid``
     - 1
     - 1
     - Handshake
   * - ``r_ready``
     - 0
     - 1
     - High once out of reset

.. rubric:: ``axi_m_rsp_t``, 282 bits

Memory to block.


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``aw_ready``
     - 281
     - 1
     - Handshake
   * - ``ar_ready``
     - 280
     - 1
     - Handshake
   * - ``w_ready``
     - 279
     - 1
     - Handshake
   * - ``b_valid``
     - 278
     - 1
     - Handshake
   * - ``b``
     - 277:268
     - 10
     - Handshake
   * - ``r_valid``
     - 267
     - 1
     - Handshake
   * - ``r``
     - 266:0
     - 267
     - Handshake

APB
~~~

.. rubric:: ``apb_req_t``, 54 bits


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``paddr``
     - 53:42
     - 12
     - Byte address
   * - ``pprot``
     - 41:39
     - 3
     - Ignored
   * - ``psel``
     - 38
     - 1
     - Handshake
   * - ``penable``
     - 37
     - 1
     - Handshake
   * - ``pwrite``
     - 36
     - 1
     - Handshake
   * - ``pwdata``
     - 35:4
     - 32
     - Handshake
   * - ``pstrb``
     - 3:0
     - 4
     - Ignored, every write is a full word

.. rubric:: ``apb_rsp_t``, 34 bits


.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Use
   * - ``pready``
     - 33
     - 1
     - Handshake
   * - ``prdata``
     - 32:1
     - 32
     - Handshake
   * - ``pslverr``
     - 0
     - 1
     - Unmapped address or refused write

Address map
-----------

The line address is ``addr[39:6]``, and ``addr[5]`` selects the line half.
The set is ``addr[18:9]`` and the tag is ``addr[39:19]``. The slice depends
on ``CTRL.HASH_PLAIN``:

- Plain mode: the slice is ``addr[8:6]``.
- Fold mode (default): slice bit j, for j = 0 to 2, is ``addr[6+j]`` XOR
  every ``addr[9+3k+j]`` with 9 + 3k + j no greater than 39. The groups are
  ``addr[11:9]``, ``addr[14:12]`` and so on up to ``addr[38:36]``, and
  ``addr[39]`` folds into slice bit 0.

The fold reads only the bits above the slice field, so a line address is
rebuilt from its slice, set and tag. In the layout build the slice is one
bit (``addr[6]`` in plain mode, and ``addr[6]`` XOR every bit of
``addr[39:7]`` in fold mode), the set is ``addr[12:7]`` and the tag is
``addr[39:13]``.

.. list-table:: Examples, full build
   :header-rows: 1
   :widths: 22 14 14 12 14 24

   * - Address
     - Slice, fold
     - Slice, plain
     - Set
     - Tag
     - Memory port, fold
   * - 0x00_0000_0040
     - 1
     - 1
     - 0x000
     - 0x00000
     - 0
   * - 0x00_0000_0200
     - 1
     - 0
     - 0x001
     - 0x00000
     - 0
   * - 0x80_0000_0000
     - 1
     - 0
     - 0x000
     - 0x100000
     - 0
   * - 0x12_3456_7890
     - 0
     - 2
     - 0x33C
     - 0x2468A
     - 0

Slices 2k and 2k + 1 share memory port k. On that port, the manager ID is
``{s, source, index}`` from most to least significant:

- ``s`` (1 bit) is the slice number modulo 2.
- ``source`` (1 bit) is 0 for a transaction of an MSHR (fill or
  write-through) and 1 for a write-back.
- ``index`` (6 bits) is the MSHR number for source 0, and for source 1 the
  number of the write-pending entry (below ``NUM_WPT``) that tracks the
  write until its B.

Subordinate AXI behaviour
-------------------------

Transfers
~~~~~~~~~

Each subordinate port accepts every burst that AXI4 allows on a 256-bit bus:
INCR of 1 to 256 beats, WRAP of 2, 4, 8 or 16 beats from an address aligned
to the beat size, FIXED of 1 to 16 beats, beat sizes of 1 to 32 bytes,
narrow beats, and unaligned start addresses. Bursts that break an AXI4 rule
(a 4 KB crossing, a wrong WRAP length or alignment) must not be issued. The
block does not check for them.

W beats are taken only for a burst whose AW has been accepted, and
`Outstanding transactions`_ gives every case in which ``w_ready`` is low. A W beat whose strobes are all clear writes
nothing. A write piece with no strobe set at all is not sent to a slice. It
changes nothing, clears no reservation, is not counted and adds OKAY to its
burst's B.

Read data of a beat is valid on the byte lanes the beat addresses. Other
lanes carry unspecified data.

Line pieces
~~~~~~~~~~~

A burst is split in beat order into line pieces. A piece is a run of
consecutive beats that address one line. For INCR and WRAP a new piece starts
whenever the next beat lies in another line, so a WRAP burst that starts
inside a line and wraps back into it gives two pieces of that line. A FIXED
burst gives one piece per beat.

The line piece is the unit of atomicity and of ordering:

- Every byte of a read piece is read at one instant, and every byte of a
  write piece is written at one instant.
- Pieces of one burst are not atomic together. A write by another agent can
  fall between two pieces of a read burst.

A slice answers a read piece with one response per line half that the piece
touches, the critical half (that of the piece's first beat) first. This is
not seen on R, where beats appear in burst order, but it sets the latency of
the first beat.

Ordering and interleaving
~~~~~~~~~~~~~~~~~~~~~~~~~

- Read bursts of one ID return in AR order. Bursts of different IDs may
  return in any order.
- The R beats of one line piece are contiguous. Beats of different IDs
  interleave only at line-piece boundaries.
- B responses of one ID return in AW order. Writes of different IDs may
  complete in any order, and a burst's B is never held back by an older
  burst of another ID, such as a write-through waiting on memory.
- Reads and writes are not ordered against each other, as in AXI4, even on
  one ID and one line.
- Same-ID reads whose lines lie in different slices still return in AR
  order. A slice that is slow on one piece delays only that ID.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Response
     - When
   * - OKAY
     - Normal completion. An exclusive access that is not supported.
   * - EXOKAY
     - Every beat of a supported exclusive read. The B of an exclusive write
       that passed.
   * - SLVERR
     - A read beat whose half was filled with SLVERR, or whose half holds an
       uncorrectable error on a dirty line, or is poisoned. A write piece
       that was a partial write to a half holding an uncorrectable error on
       a dirty line, or a write-through that returned SLVERR. A write merged
       into a fill that returns SLVERR takes the response of its
       write-through. A partial write to a poisoned half is not an error in itself
       (see Poison table).
   * - DECERR
     - A read beat whose half was filled with DECERR. A write piece whose
       write-through returned DECERR.

Every R beat carries the response of the line half that holds its bytes.
Each write burst gets one B, with the worst response of its pieces in the
order DECERR, SLVERR, EXOKAY, OKAY.

Outstanding transactions
~~~~~~~~~~~~~~~~~~~~~~~~

A port holds up to 64 bursts (``MAX_TXNS``), reads and writes together, with
any mix of its 16 IDs. A read burst is outstanding from its AR handshake to
its last R handshake, and a write burst from its AW handshake to its B
handshake. The limit is the only one that ``ar_ready`` and ``aw_ready``
follow. It holds whatever the memory latency, and whether or not the master
takes R and B.

Once the port is open after reset (see `Reset and initialisation`_), the
ready signals depend only on the number of bursts outstanding at the start
of the cycle:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Outstanding
     - ``ar_ready`` and ``aw_ready``
   * - 0 to 62
     - Both high.
   * - 63
     - Exactly one of them high, AR and AW in alternate cycles, so that
       neither channel can keep the last place from the other. An AR or AW
       presented alone is accepted in that cycle or the next.
   * - 64
     - Both low. They rise in the cycle after the R or B handshake that
       completes a burst.

Bursts that are accepted but cannot yet be worked on wait in the port, reads
in AR order and writes in AW order, in queues that hold ``MAX_TXNS`` bursts
each. A read line piece is sent to its slice only once it holds one of the
port's ``ROB_LINES`` reorder lines (32), which it keeps from then until its
data has been read out for R. Read bursts beyond those lines wait in the
port, so a master that holds ``r_ready`` low or a slow memory delays its
reads but not their acceptance. The layout build has 8 of each
(``MAX_TXNS``, ``ROB_LINES``).

W beats are taken in AW order, each for the oldest accepted write burst whose
data is not yet complete. ``w_ready`` is low in these cases only:

- No write burst accepted in an earlier cycle waits for data. The port does
  not take W ahead of its AW, nor in the cycle of the AW handshake.
- The port's two line buffers both hold complete write pieces that wait to
  be sent, for a crossbar credit of their slice or for the port's request
  output, which reads and prefetches share. That wait depends on the slices
  alone and ends without any R or B handshake.

A write burst holds its B response from its AW handshake, and its pieces
are written into the cache as they arrive, whether or not B is taken. With
``b_ready`` held low a port therefore accepts 64 write bursts and all their W
beats, every write takes effect and is seen by later reads of any port, and
the 64 B responses follow in AW order per ID once ``b_ready`` rises. Held B
responses and held R data never stop the port from accepting W beats.

Exclusive bursts count towards the 64 and wait in the same queues as other
bursts. A waiting exclusive has no effect on the monitor. Each rule of
`Exclusive access`_ applies when the exclusive line piece arrives at its
slice, however long it waited in the port. A write of any port that arrives
at the slice between an exclusive read and the matching exclusive write
therefore clears the reservation and the exclusive write fails. Because
reads and writes are not ordered against each other, a master must wait for
the response of its exclusive read before it issues the matching exclusive
write, as AXI4 requires.

A master that holds ``r_ready`` or ``b_ready`` low stalls only its own port.
Requests of other ports, to any slice or line, go on completing.

Cache attributes and user bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A request carries the allocate hint when ``cache[1]`` (modifiable) is set
  and ``cache[2]`` or ``cache[3]`` (either allocate bit) is set. The same
  rule applies to AR and AW.
- A read miss with the hint allocates. Without it, the read fetches the
  line, returns it and does not install it.
- A full-line write miss with the hint allocates without a fetch (a stash).
  Without it, the write goes to memory as a write-through with its strobes
  and does not allocate. A partial write miss goes to memory as a
  write-through whatever its hint, unless it meets a pending allocating read
  of its line, into which it merges.
- A miss with the hint that finds no way to allocate (every candidate
  reserved by a pending miss, or none allowed by the mask, the disabled ways
  or the quota) behaves as without the hint.
- Hits are served from the cache whatever the hints. A write hit makes the
  line dirty.
- A hit never changes the partition of its line. The line keeps the
  partition it was allocated with, even when the request that hits it comes
  from another partition.
- ``cache[0]``, ``prot``, ``qos`` and ``region`` are ignored.
  Every address behind the block is treated as normal memory, so device
  regions must not be routed to it.
- ``user`` is the partition ID on AR and AW. It selects the way mask, quota
  and insertion policy for allocation, and the counters.

A full-line write piece is one whose strobes cover all 64 bytes of the line.

Exclusive access
~~~~~~~~~~~~~~~~

The block keeps up to 16 reservations (``NUM_EXCL``), each for one port and
ID at line granularity. The line piece's arrival order at its slice decides
every exclusive outcome. Pieces that arrive at different slices in the same
cycle take effect in slice order, slice 0 first, so each sees what the
pieces at lower-numbered slices did.

- An exclusive read that is one line piece sets a reservation for its port
  and ID on that line, replacing any earlier reservation of the same port and
  ID, and returns EXOKAY. The reservation becomes the youngest.
- An exclusive read that the slice answers with SLVERR or DECERR still sets
  its reservation, because the monitor acts when the piece arrives at the
  slice, before its data is known. Its beats carry the error.
- At the end of every cycle, after all of that cycle's pieces, the oldest
  reservations beyond 16 are dropped. A reservation dropped this way still
  counts for the pieces of its last cycle.
- An exclusive write that is one line piece passes if its port and ID hold a
  reservation on that line that no write has cleared since it was set. It
  then writes its data and gets EXOKAY. Otherwise it fails, changes nothing
  and gets OKAY.
- Every write piece with a strobe set, plain or passing exclusive, from any
  port, clears every reservation on its line, its own included. A failing
  exclusive write clears only the reservation of its own port and ID.
- Exclusive reads that reach different slices in the same cycle are all
  younger than every older reservation, so replacement never drops one of
  them.
- An exclusive burst of more than one line piece is carried out as a normal
  access and gets OKAY, meaning exclusives of that size are not supported.
  Being normal, its write pieces clear reservations.

Memory-side behaviour
---------------------

Every memory transaction moves one line:

- A read is a two-beat WRAP burst of size 5 at the critical half (``addr`` is
  the line base plus 32 times the half). The first R beat is that half.
- A write is a two-beat INCR burst of size 5 at the line base, half 0 first.
  A write-back has every strobe set except those of a poisoned half. A
  write-through has the strobes of the write pieces it carries (several when
  writes merged into a fill that failed), and a beat whose half has no
  strobe set is still sent.
- ``lock``, ``prot``, ``qos``, ``region`` and ``user`` are 0, and ``cache``
  is 0b0010 (normal, non-cacheable, non-bufferable), so that every B comes
  from the memory itself and a completed clean has reached it.

At most one memory transaction per line is outstanding at any time, over all
manager ports, and IDs are unique among a port's outstanding transactions.
``r_ready`` and ``b_ready`` are high whenever the block is out of reset. The
memory may return R and B in any order across IDs and may interleave the R
beats of different IDs.

A fill whose beat carries SLVERR or DECERR gives that response to the read
beats of that half and installs nothing. The write data of the block follows
AXI4, so W may be presented before, with or after its AW.

Writes wait at each memory port while reads go first. A port starts draining
writes when ``WR_WATERMARK.HIGH`` or more wait and goes on until
``WR_WATERMARK.LOW`` or fewer wait. It also sends a write whenever no read
waits, and drains at once while a maintenance operation waits on
write-backs. A write's wait is counted from its arrival at the memory port
until memory accepts its last W beat. Once the oldest waiting write has
waited ``WR_AGE.CYCLES``, the port issues no read until that write's data has
been accepted, so a write is never held back by reads for longer than the
write age plus the reads already issued.

Each slice offers its read misses and its writes to its memory port on two
separate channels, and the port takes reads from its two slices in turn.
Writes waiting at the port or in a slice, however many, never hold back a
read miss by their number alone. A read miss waits only behind other reads,
a drain between the watermarks and the write-age rule. While memory holds
the port's ``ar_ready`` high at least once in every ``N`` cycles, no drain
between the watermarks runs (``WR_WATERMARK.HIGH`` above the number of
writes the port can hold, ``MemWrDepth`` per slice, keeps it from starting)
and no waiting write has reached ``WR_AGE.CYCLES``, a read that misses in a
slice with no other read of that slice waiting at the port is presented on
``ar_valid`` within ``32 + 4N`` cycles after its AR handshake at the
subordinate port. The bound does not cover a read that must wait for a
write of its own:

- a read of a line whose write-back or write-through waits at the port or
  for its B, because one memory transaction per line is outstanding;
- a read miss that finds every MSHR of its slice busy, for example with
  write-throughs waiting at the port;
- a read miss whose victim is dirty while every write-back buffer entry of
  its slice holds a write-back waiting at the port.

Such a read waits until that write has been sent, which the write-age rule
bounds.

A port that is sending writes keeps its W channel busy. While it drains
writes (from the high watermark, past the write age, for maintenance or
because no read waits) and writes remain to be sent, it sends a W beat in at
least 85% of the cycles in which ``w_ready`` is high. This holds also while
the victims' data is read from the slices' data stores at the rate at which
four subordinate ports streaming full-line writes evict them (see
Performance). A write held back by the watermark rule leaves W idle.

Stream prefetcher
-----------------

Every subordinate port has a prefetcher of its own with ``NumStreams``
stream entries (16, and 4 in the layout build). It learns from the read line
pieces that the port sends to the slices and sends prefetch requests on the
same path. A prefetch never changes data or any response. It is seen only as
memory reads of lines that no agent has asked for yet, as later hits, and in
the ``PREFETCH`` counter. It takes no ROB line and no transaction slot.

Training
~~~~~~~~

Every read line piece that the port sends trains that port's streams, in the
order sent. Write pieces, prefetches and other ports' reads do not train, so a
write to a line of a stream does not disturb it.

- A piece matches a stream when its line is the stream's last line, or the
  line just above or just below it. Only the line address is compared, so
  one stream carries on across bursts and AXI IDs, and streams of different
  IDs stay apart because their addresses differ.
- When several streams match, the lowest-numbered entry takes the piece.
- An unconfirmed stream matched by the line above or below its last line is
  confirmed, as ascending or descending, and that line becomes its last
  line.
- A confirmed stream matched by the next line in its direction takes that
  line as its last line. A repeat of the last line, or the line one step
  back, changes neither (a WRAP burst of two lines gives both).
- A piece that matches no stream starts an unconfirmed stream in the first
  empty entry, or else in the least recently used entry, which is lost.
- The piece makes its stream the most recently used, and the stream takes
  the piece's partition.

Issue
~~~~~

A confirmed stream with last line ``L`` prefetches ``L+1``, ``L+2`` and so on
when ascending, or ``L-1``, ``L-2`` and so on when descending, in that order,
while fewer than ``PF_CTRL.DISTANCE`` of its prefetched lines lie beyond
``L``. Demand that reaches a line already prefetched does not send it again,
and the stream may then send one more line at its far end. Demand that
reaches the next line before it was prefetched moves the stream on to the
line after it.

- A prefetch that is ready is sent ahead of the port's demand pieces when
  its slice has a request credit and no earlier prefetch of the port still
  holds a credit of that slice, so prefetches alone never take a slice's
  last credit. A port never sends prefetches in three consecutive cycles,
  counted from the cycles in which they leave. Streams that may prefetch
  are served in turn.
- A demand piece that is otherwise ready (its address present and, for a
  read, a reorder-buffer line free) loses a cycle to prefetches when a
  prefetch is sent in its place, or when it waits for a credit while a
  prefetch of the port holds a credit of a slice that has none left (for a
  write piece, of its own slice). Once it has lost two cycles, no prefetch
  is sent until it has been sent. A demand piece therefore waits at most two
  cycles for prefetches while its slice takes requests at once and no other
  demand piece of the port takes the slice's other credit while it waits.
  Otherwise a credit held by a prefetch costs it cycles until the fifth
  cycle after that prefetch left, four cycles in all, and a slice that holds
  back requests can cost more.
- Demand reads of a stream that hits take every other request cycle of the
  port, at the R channel's rate of one line per two cycles. A prefetcher
  limited to the remaining cycles could not gain on such a stream, and every
  cycle lost to a slice without credit would bring demand closer to lines
  whose fills are still in flight.
- Each port keeps a usefulness balance from 0 to 63, which is 0 after reset.
  It rises by two for every prefetch of any port that allocates in a slice
  (one ``PREFETCH`` count) and falls by one for each prefetch that the port
  sends. While it is 0 the port sends at most one prefetch in any 32
  consecutive cycles, counted from the cycles in which prefetches leave the
  port. The balance is the one before the send's own decrement, so two
  sends at full rate can take it from 2 to 0.
  Streams over resident data are then trained and advanced as usual but
  cost the slices few lookups, and the first prefetches that allocate
  restore the full rate.
- A prefetch is a line request with the prefetch opcode, the stream's
  partition, a full byte mask and the allocate hint.
- Streams cross 4 KB boundaries. The block sees physical addresses with only
  memory behind it, and the long streams it is built for come from buffers
  that are allocated physically contiguous, where stopping at each 4 KB
  boundary would leave the first lines of every page uncovered. A line
  beyond either end of the address space is never prefetched.
- A demand piece that skips ahead into the prefetched range starts a new
  stream, which sends some of those lines again. The slice drops them.
- While ``PF_CTRL.ENABLE`` is 0 no prefetch is sent and every stream is
  dropped, so streams train afresh after it returns to 1.
- An invalidate or clean-and-invalidate of scope all turns prefetching off in
  the same way from the second cycle after the access of its ``START`` write
  until the cycle after ``MAINT_STATUS.DONE`` is set. ``PF_CTRL.ENABLE``
  still reads back the value written. The walk's first set pass comes later
  than that second cycle, so a prefetch that allocated before it is found by
  the walk and acted on after its fill. With every port idle from before the
  ``START`` write, no line is valid when ``DONE`` is set. A ``DISTANCE`` of 0
  sends nothing, and a smaller ``DISTANCE`` applies to lines not yet sent.
- Reset empties every stream.

In the slice
~~~~~~~~~~~~

A slice drops a prefetch, with no effect and no response, when its line is in
a valid way, an MSHR, the write-back buffer or the write-pending table, or
waits in the replay queue. It also drops one when ``MSHR_THRESHOLD.VALUE`` or
more of the slice's MSHRs are busy, when no way of the partition can take it,
when it finds no free MSHR or no free write-back entry for a dirty victim, and
when it reaches the lookup while prefetching is off (``PF_CTRL.ENABLE`` is 0,
or a walk of scope all holds it off as above). A prefetch that is not dropped
allocates like a read miss and fetches the line.
A demand read that merges into a prefetch still in flight counts as a
``MISS``, and one that finds the filled line counts as a ``HIT``.

Reset and initialisation
------------------------

``rst_ni`` resets the whole block, which is one clock domain. It is asserted
asynchronously and released through a synchronizer, so the internal reset
ends within 4 cycles after ``rst_ni`` rises. Reset clears every register to
its reset value and every table: the ROBs, exclusive reservations, prefetch
streams, crossbar queues, replay queues, MSHRs, write-back buffers,
write-pending tables, poison tables, error log and counters. Dirty data held
in the cache is lost. Memory contents are outside the block and unchanged by
it.

While the block is in reset:

- ``aw_ready``, ``w_ready``, ``ar_ready``, ``b_valid`` and ``r_valid`` of every
  subordinate port are low.
- ``aw_valid``, ``w_valid``, ``ar_valid``, ``r_ready`` and ``b_ready`` of
  every manager port are low.
- ``pready`` is low, ``irq_o`` is low and ``pwr_down_o`` is all low.

After the internal reset ends, each slice clears its tag and NRU arrays, one
set per cycle. The subordinate ports keep ``aw_ready``, ``w_ready`` and
``ar_ready`` low until every slice has finished, which is at most
``NumSets + 76`` cycles after ``rst_ni`` rises (1,100 cycles in the full
build, 140 in the layout build). ``STATUS.INIT_DONE`` rises one cycle
earlier. The first AR or AW presented is accepted in the first cycle that the
ready rises and is served normally. The APB port accepts accesses as soon as the
internal reset ends, including during tag initialisation. An access started
earlier waits with ``pready`` low and completes within 6 cycles after
``rst_ni`` rises. The data arrays are not cleared, because nothing reads an
invalid line.

A reset in mid-traffic abandons every transaction in flight. The block does
not complete them, and a memory response that arrives after the reset would
be taken for a new transaction with the same ID. The agents and the memory
controllers must therefore be reset with the block. AXI4 requires this of
both ends of a link in any case. The memory array itself keeps its contents,
and a write that was in flight at the memory controller may or may not have
been applied.

Performance
-----------

The first four rows are the targets of the requirements. The targets are
stated and measured for the full build, each by the tests named in the test
plan.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Measure
     - Target
   * - Idle read hit latency
     - At most 16 cycles from the AR handshake to the first R beat.
   * - Hit bandwidth
     - Four ports streaming reads of 64-beat bursts over a cache-fitting
       4 MB set together deliver at least 115 bytes per cycle. One port alone
       delivers at least 30.
   * - Miss bandwidth
     - Against a 160-cycle memory model at 32 bytes per cycle per port, a
       read stream of fresh data keeps each memory port at least 85% busy.
   * - Prefetch coverage
     - In the same run the prefetcher turns at least 75% of the demand reads
       into hits.
   * - Write-back rate
     - Four ports streaming full-line allocating writes, each of which evicts
       a dirty line, keep the W channel of each memory port busy in at least
       85% of the cycles in which ``w_ready`` is high. This holds for every
       ``w_ready`` pattern. The test plan names the patterns that are
       measured (memory taking W in every cycle, in every other cycle, and
       in 512 of every 1,024 cycles).

Port-to-slice rate
~~~~~~~~~~~~~~~~~~

Every pair of one subordinate port and one slice has two credits in each
direction, with a round trip of five cycles. The pair therefore carries at
most two line requests, two write-data flits and two responses every five
cycles. A port whose lines all map to one slice (for example a 512-byte
stride in plain hash mode) is limited to 0.4 read beats per cycle, 12.8 bytes
per cycle, and to 0.4 line requests per cycle. The targets above are stated
for traffic that the hash spreads over the slices, and they hold for it.

Register map
------------

The register window is 4 KB, addressed by the 12-bit ``paddr``. Every
register is 32 bits wide and word aligned. We use these access types:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Behaviour
   * - RO
     - Read only. Writes are ignored and complete without error.
   * - RW
     - Read and write. A read returns the last value written.
   * - W1C
     - Read returns the state. Writing 1 clears the bit, writing 0 has no
       effect.
   * - W1S
     - Writing 1 starts an action. The bit always reads 0.

APB rules:

- ``pstrb`` and ``pprot`` are ignored. Every write writes the whole register.
- ``paddr[1:0]`` is ignored, so any byte address inside a register's word
  reaches that register.
- An access to an address that holds no register (any address not listed
  below) completes with ``pslverr`` asserted. A read of it returns 0 and a
  write changes nothing.
- Reserved bits of a register read 0 and ignore writes.
- An access takes at most two wait states.
- The writes listed under `Refused writes`_ complete with ``pslverr`` and
  change nothing.

Every field in the map is built, as the Built column of each table shows.

Summary
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Offset
     - Name
     - Contents
   * - 0x000
     - ``ID``
     - Identification constant
   * - 0x004
     - ``VERSION``
     - Major and minor version
   * - 0x008
     - ``CFG_PORTS``
     - Ports, memory ports, slices, partitions
   * - 0x00C
     - ``CFG_SLICE``
     - Sets, ways, line size
   * - 0x010
     - ``CFG_TABLES``
     - MSHRs, write-back buffer, write-pending table, poison table
   * - 0x014
     - ``CFG_INGRESS``
     - IDs, outstanding bursts, ROB lines, prefetch streams
   * - 0x018
     - ``CFG_MISC``
     - Exclusive reservations, ways per power group, address width
   * - 0x01C
     - ``STATUS``
     - Initialisation done
   * - 0x020
     - ``CTRL``
     - Hash mode
   * - 0x024
     - ``XBAR_CTRL``
     - Crossbar aging limit
   * - 0x028
     - ``PF_CTRL``
     - Prefetch enable and distance
   * - 0x02C
     - ``MSHR_THRESHOLD``
     - Prefetch drop threshold
   * - 0x030
     - ``WR_WATERMARK``
     - Memory-port write drain, high and low watermarks
   * - 0x034
     - ``WR_AGE``
     - Memory-port write age
   * - 0x038
     - ``SCRUB_CTRL``
     - Scrubber enable
   * - 0x03C
     - ``SCRUB_INTERVAL``
     - Scrubber interval
   * - 0x040
     - ``WAY_DISABLE``
     - Disabled ways
   * - 0x044
     - ``PWR_STATUS``
     - Ways walked and power-down outputs
   * - 0x048
     - ``TRIM_STATUS``
     - Trim walk pending or running
   * - 0x050
     - ``MAINT_CTRL``
     - Maintenance operation, scope, start
   * - 0x054
     - ``MAINT_STATUS``
     - Maintenance busy, done, write-back error
   * - 0x058, 0x05C
     - ``MAINT_FIRST_LO``, ``MAINT_FIRST_HI``
     - First line of an address range
   * - 0x060, 0x064
     - ``MAINT_LAST_LO``, ``MAINT_LAST_HI``
     - Last line of an address range
   * - 0x068
     - ``MAINT_PART``
     - Partition of a partition operation
   * - 0x06C
     - ``MAINT_SET_WAY``
     - Slice, set and way of a set-and-way operation
   * - 0x074
     - ``PWR_WAKE``
     - Wake time of a powered-down way group
   * - 0x080
     - ``IRQ_STATUS``
     - Interrupt causes
   * - 0x084
     - ``IRQ_ENABLE``
     - Interrupt enables
   * - 0x088
     - ``CNT_CTRL``
     - Counter clear
   * - 0x090
     - ``ERR_STATUS``
     - First-error record valid and kind, count clear
   * - 0x094, 0x098
     - ``ERR_ADDR_LO``, ``ERR_ADDR_HI``
     - Address of the first error
   * - 0x09C
     - ``ERR_LOC``
     - Slice, set, way and half of the first error
   * - 0x0A0
     - ``ERR_INFO``
     - Syndrome and memory response of the first error
   * - 0x0C0 + 4k
     - ``ERR_COUNT[k]``
     - Error count of kind k, k = 0 to 8
   * - 0x100 + 8p
     - ``PART_WAYS[p]``
     - Way mask of partition p, p = 0 to 15
   * - 0x104 + 8p
     - ``PART_CFG[p]``
     - Quota and insertion policy of partition p
   * - 0x400 + 64p + 8c
     - ``CNT_LO[p][c]``
     - Counter c of partition p, bits 31:0, c = 0 to 4
   * - 0x404 + 64p + 8c
     - ``CNT_HI[p][c]``
     - Counter c of partition p, bits 47:32

Identification and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every field here is RO. The configuration fields read the values of
the build's configuration struct, given here for the full and layout builds.

.. list-table::
   :header-rows: 1
   :widths: 14 12 26 16 16

   * - Register
     - Bits
     - Field
     - Full
     - Layout
   * - ``ID``
     - 31:0
     - ``ID`` (ASCII "MXLC")
     - 0x4D584C43
     - 0x4D584C43
   * - ``VERSION``
     - 7:0
     - ``MINOR``
     - 0
     - 0
   * - ``VERSION``
     - 15:8
     - ``MAJOR``
     - 1
     - 1
   * - ``CFG_PORTS``
     - 7:0
     - ``NUM_PORTS``
     - 4
     - 1
   * - ``CFG_PORTS``
     - 15:8
     - ``NUM_MEM_PORTS``
     - 4
     - 1
   * - ``CFG_PORTS``
     - 23:16
     - ``NUM_SLICES``
     - 8
     - 2
   * - ``CFG_PORTS``
     - 31:24
     - ``NUM_PARTS``
     - 16
     - 16
   * - ``CFG_SLICE``
     - 15:0
     - ``NUM_SETS``
     - 1024
     - 64
   * - ``CFG_SLICE``
     - 23:16
     - ``NUM_WAYS``
     - 16
     - 16
   * - ``CFG_SLICE``
     - 31:24
     - ``LINE_BYTES``
     - 64
     - 64
   * - ``CFG_TABLES``
     - 7:0
     - ``NUM_MSHRS`` (per slice)
     - 48
     - 8
   * - ``CFG_TABLES``
     - 15:8
     - ``NUM_WBB`` (per slice)
     - 16
     - 8
   * - ``CFG_TABLES``
     - 23:16
     - ``NUM_WPT`` (per slice)
     - 48
     - 8
   * - ``CFG_TABLES``
     - 31:24
     - ``NUM_POISON`` (per slice)
     - 8
     - 8
   * - ``CFG_INGRESS``
     - 7:0
     - ``NUM_IDS`` (per port)
     - 16
     - 16
   * - ``CFG_INGRESS``
     - 15:8
     - ``MAX_TXNS`` (per port)
     - 64
     - 8
   * - ``CFG_INGRESS``
     - 23:16
     - ``ROB_LINES`` (per port)
     - 32
     - 8
   * - ``CFG_INGRESS``
     - 31:24
     - ``NUM_STREAMS`` (per port)
     - 16
     - 4
   * - ``CFG_MISC``
     - 7:0
     - ``NUM_EXCL``
     - 16
     - 4
   * - ``CFG_MISC``
     - 15:8
     - ``PWR_GROUP_WAYS``
     - 2
     - 4
   * - ``CFG_MISC``
     - 23:16
     - ``ADDR_WIDTH``
     - 40
     - 40
   * - ``STATUS``
     - 0
     - ``INIT_DONE``
     - see text
     - see text

``STATUS.INIT_DONE`` reads 0 from reset until every slice has cleared its tag
and NRU arrays, and 1 from then on. The AXI subordinate ports accept no
transfer while it is 0.

Global control
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 8 10 10 30

   * - Register
     - Bits
     - Field
     - Type
     - Reset
     - Built
     - Meaning
   * - ``CTRL``
     - 0
     - ``HASH_PLAIN``
     - RW
     - 0
     - built
     - 0 selects the XOR-fold slice hash, 1 the plain hash. See the
       hash-mode rule below.
   * - ``XBAR_CTRL``
     - 3:0
     - ``AGE_LIMIT``
     - RW
     - 4
     - built
     - A request or response that has waited at least 4 x ``AGE_LIMIT``
       cycles at the head of its crossbar queue is served ahead of younger
       heads. 0 gives plain round-robin.
   * - ``PF_CTRL``
     - 0
     - ``ENABLE``
     - RW
     - 1
     - built
     - Prefetcher enable, all ports.
   * - ``PF_CTRL``
     - 15:8
     - ``DISTANCE``
     - RW
     - 112
     - built
     - Lines ahead of the demand stream that a confirmed stream may
       prefetch. 0 issues no prefetch.
   * - ``MSHR_THRESHOLD``
     - 5:0
     - ``VALUE``
     - RW
     - 47
     - built
     - A slice drops a prefetch when at least ``VALUE`` of its MSHRs are
       busy. The field is 6 bits in both builds. In the layout build (8
       MSHRs) a value above 8 is never reached.
   * - ``WR_WATERMARK``
     - 7:0
     - ``HIGH``
     - RW
     - 16
     - built
     - A memory port starts draining writes when ``HIGH`` or more writes
       wait at it.
   * - ``WR_WATERMARK``
     - 15:8
     - ``LOW``
     - RW
     - 8
     - built
     - A drain that started at ``HIGH`` stops when ``LOW`` or fewer writes
       wait.
   * - ``WR_AGE``
     - 11:0
     - ``CYCLES``
     - RW
     - 512
     - built
     - A write that has waited ``CYCLES`` cycles at its memory port is sent
       next, ahead of reads.
   * - ``SCRUB_CTRL``
     - 0
     - ``ENABLE``
     - RW
     - 0
     - built
     - Scrubber enable, all slices.
   * - ``SCRUB_INTERVAL``
     - 19:0
     - ``CYCLES``
     - RW
     - 4096
     - built
     - Cycles between two scrub visits in one slice. A visit reads and
       checks one valid way of one set. 0 acts as 1.

The watermarks and the age count writes at one memory port, from both of its
slices. A write waits at a port from the cycle the port accepts it from its
slice until its AW handshake, and both its age and the watermark count run
over that time only.

**Hash mode.** The hash decides which slice holds a line, so the mode may
change only while the block holds no valid line and has no request in flight.
The hardware does not check this. Software reaches that state as follows:

#. Stop issuing on every subordinate port and wait for every outstanding R
   and B.
#. Clear ``MAINT_STATUS.DONE`` by writing 1 to it, then run a
   clean-and-invalidate of scope all (a ``START`` refused with ``pslverr``
   is written again once ``BUSY`` is 0) and wait for ``DONE``.
#. Write ``CTRL.HASH_PLAIN``. The new mode applies to every address
   handshake from the fourth cycle after the access.
#. Resume traffic from that cycle.

A mode change at any other time leaves the contents of the cache and of memory unpredictable,
because a line can then be cached in two slices and a write-back can go to a
wrong address.

Way disable and power
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 8 10 10 30

   * - Register
     - Bits
     - Field
     - Type
     - Reset
     - Built
     - Meaning
   * - ``WAY_DISABLE``
     - 15:0
     - ``WAYS``
     - RW
     - 0
     - built
     - Bit w set removes way w from allocation in every slice and starts its
       disable walk.
   * - ``PWR_STATUS``
     - 15:0
     - ``WAYS_OFF``
     - RO
     - 0
     - built
     - Bit w is set once way w is disabled and its walk and write-backs are
       complete. It reads 0 while ``WAY_DISABLE`` bit w is 0.
   * - ``PWR_STATUS``
     - 23:16
     - ``PWR_DOWN``
     - RO
     - 0
     - built
     - Copy of ``pwr_down_o``, one bit per power group.
   * - ``TRIM_STATUS``
     - 0
     - ``BUSY``
     - RO
     - 0
     - built
     - A trim walk is pending or running.
   * - ``TRIM_STATUS``
     - 7:4
     - ``PART``
     - RO
     - 0
     - built
     - Partition of the trim walk that is running or ran last. A trim
       that waits behind another operation shows only in ``BUSY``.
   * - ``PWR_WAKE``
     - 15:0
     - ``CYCLES``
     - RW
     - 16
     - built
     - Cycles from the fall of a group's ``pwr_down_o`` until its ways
       return to allocation.

Maintenance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 8 10 10 30

   * - Register
     - Bits
     - Field
     - Type
     - Reset
     - Built
     - Meaning
   * - ``MAINT_CTRL``
     - 1:0
     - ``OP``
     - RW
     - 0
     - built
     - 1 clean, 2 invalidate, 3 clean and invalidate.
   * - ``MAINT_CTRL``
     - 6:4
     - ``SCOPE``
     - RW
     - 0
     - built
     - 0 address range, 1 partition, 2 set and way, 3 all.
   * - ``MAINT_CTRL``
     - 31
     - ``START``
     - W1S
     - 0
     - built
     - Starts the operation given by ``OP`` and ``SCOPE`` of the same write.
       A write with ``START`` set and ``OP`` 0 or ``SCOPE`` above 3 is
       ignored whole. Nothing is stored and no error is given.
   * - ``MAINT_STATUS``
     - 0
     - ``BUSY``
     - RO
     - 0
     - built
     - A maintenance operation, way-disable walk or trim walk is pending or
       running.
   * - ``MAINT_STATUS``
     - 1
     - ``DONE``
     - W1C
     - 0
     - built
     - Set when an operation or way-disable walk completes.
   * - ``MAINT_STATUS``
     - 2
     - ``WB_ERR``
     - W1C
     - 0
     - built
     - Set when a write-back that the operation waited for returned SLVERR or
       DECERR.
   * - ``MAINT_FIRST_LO``
     - 31:6
     - ``ADDR``
     - RW
     - 0
     - built
     - Address bits 31:6 of the first line of the range.
   * - ``MAINT_FIRST_HI``
     - 7:0
     - ``ADDR``
     - RW
     - 0
     - built
     - Address bits 39:32 of the first line.
   * - ``MAINT_LAST_LO``
     - 31:6
     - ``ADDR``
     - RW
     - 0
     - built
     - Address bits 31:6 of the last line of the range (inclusive).
   * - ``MAINT_LAST_HI``
     - 7:0
     - ``ADDR``
     - RW
     - 0
     - built
     - Address bits 39:32 of the last line.
   * - ``MAINT_PART``
     - 3:0
     - ``PART``
     - RW
     - 0
     - built
     - Partition of scope 1.
   * - ``MAINT_SET_WAY``
     - 9:0 (layout 5:0)
     - ``SET``
     - RW
     - 0
     - built
     - Set of scope 2.
   * - ``MAINT_SET_WAY``
     - 19:16
     - ``WAY``
     - RW
     - 0
     - built
     - Way of scope 2.
   * - ``MAINT_SET_WAY``
     - 26:24 (layout 24)
     - ``SLICE``
     - RW
     - 0
     - built
     - Slice of scope 2.

The behaviour of operations is given under `Maintenance, way disable and
trim`_.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` and ``IRQ_ENABLE`` have one bit per error kind (bit k for kind
k of the error log) and one for maintenance. A status bit is set by every
event of its cause, whether or not it is enabled. ``irq_o`` is high while any
bit is set in both registers, and it follows a change of either register
within two cycles.

.. list-table::
   :header-rows: 1
   :widths: 8 24 10 18 40

   * - Bit
     - Cause
     - Reset
     - Built
     - Set by
   * - 0
     - ``ECC_CORRECTED``
     - 0
     - built
     - kind 0, corrected data error
   * - 1
     - ``ECC_CLEAN_UNCORR``
     - 0
     - built
     - kind 1, uncorrectable error on a clean line
   * - 2
     - ``ECC_DIRTY_UNCORR``
     - 0
     - built
     - kind 2, uncorrectable error on a dirty line
   * - 3
     - ``POISON_READ``
     - 0
     - built
     - kind 3, read of a poisoned half
   * - 4
     - ``POISON_FULL``
     - 0
     - built
     - kind 4, poison table full (uncontained error)
   * - 5
     - ``TAG_PARITY``
     - 0
     - built
     - kind 5, tag parity error
   * - 6
     - ``FILL_RESP``
     - 0
     - built
     - kind 6, memory read returned SLVERR or DECERR
   * - 7
     - ``WRITE_THRU_RESP``
     - 0
     - built
     - kind 7, write-through returned SLVERR or DECERR
   * - 8
     - ``WRITE_BACK_RESP``
     - 0
     - built
     - kind 8, write-back returned SLVERR or DECERR
   * - 16
     - ``MAINT_DONE``
     - 0
     - built
     - ``MAINT_STATUS.DONE`` being set

``IRQ_STATUS`` bits are W1C. ``IRQ_ENABLE`` bits are RW with reset 0, so
``irq_o`` is low after reset until software enables a cause. Reserved bits of
both read 0. An event that arrives in the cycle of a clear of its bit sets
the bit again.

A write-back error of a maintenance operation sets bit 8 through the error
log, not bit 16.

Error log
~~~~~~~~~

The log keeps the first error since it was last cleared, and a saturating
count of every kind. Errors reach the log in the order they are detected,
and of two that arrive in one cycle the one from the lower-numbered slice is
the first. A slice passes on one record a cycle. When it detects more errors
in one cycle, the extra ones are counted by kind and sent in later cycles in
which it detects none, each with the fields of the latest error of its kind.
Counts therefore stay exact, but such a record can reach the log after
errors detected later, and its fields can be those of a later error.

With no other error waiting in its slice, an error is in ``ERR_COUNT``,
``IRQ_STATUS`` and, if ``VALID`` was 0, the record within 32 cycles of the
transfer that shows it at a port. That transfer is the R beat or B of the
request that found the error, or for a write-back (kind 8) the memory B
handshake. A slice takes read data ahead of write responses from its memory
port, so kind 8 has one cycle more for every R beat of the same slice that
memory returns from the B handshake until the slice takes the B. The slice
of an R beat is given by the ``s`` bit of its ID (see `Address map`_).

Only ``VALID`` is defined after a clear. The other record fields are
unspecified until the next error is captured, so software reads them only
while ``VALID`` is 1. An error that arrives in the cycle of the clear is
captured.

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 8 10 10 30

   * - Register
     - Bits
     - Field
     - Type
     - Reset
     - Built
     - Meaning
   * - ``ERR_STATUS``
     - 0
     - ``VALID``
     - W1C
     - 0
     - built
     - A first error is recorded. Clearing it re-arms the record.
   * - ``ERR_STATUS``
     - 11:8
     - ``KIND``
     - RO
     - 0
     - built
     - Kind of the first error.
   * - ``ERR_STATUS``
     - 31
     - ``CLEAR_COUNTS``
     - W1S
     - 0
     - built
     - Clears every ``ERR_COUNT``.
   * - ``ERR_ADDR_LO``
     - 31:5
     - ``ADDR``
     - RO
     - 0
     - built
     - Address bits 31:5 of the half (bit 5 is the half).
   * - ``ERR_ADDR_HI``
     - 7:0
     - ``ADDR``
     - RO
     - 0
     - built
     - Address bits 39:32.
   * - ``ERR_LOC``
     - 9:0 (layout 5:0)
     - ``SET``
     - RO
     - 0
     - built
     - Set.
   * - ``ERR_LOC``
     - 19:16
     - ``WAY``
     - RO
     - 0
     - built
     - Way.
   * - ``ERR_LOC``
     - 26:24 (layout 24)
     - ``SLICE``
     - RO
     - 0
     - built
     - Slice.
   * - ``ERR_LOC``
     - 28
     - ``HALF``
     - RO
     - 0
     - built
     - Line half.
   * - ``ERR_INFO``
     - 9:0
     - ``SYNDROME``
     - RO
     - 0
     - built
     - SECDED syndrome.
   * - ``ERR_INFO``
     - 17:16
     - ``RESP``
     - RO
     - 0
     - built
     - Memory response (2 SLVERR, 3 DECERR).
   * - ``ERR_COUNT[k]``
     - 15:0
     - ``COUNT``
     - RO
     - 0
     - built
     - Errors of kind k, saturating at 0xFFFF.

Which record fields are meaningful depends on the kind. The others read 0.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Kind
     - Name
     - Fields recorded
   * - 0
     - ``ECC_CORRECTED``
     - address of the half, slice, set, way, half, syndrome
   * - 1
     - ``ECC_CLEAN_UNCORR``
     - address of the half, slice, set, way, half, syndrome
   * - 2
     - ``ECC_DIRTY_UNCORR``
     - address of the half, slice, set, way, half, syndrome
   * - 3
     - ``POISON_READ``
     - address of the half, slice, set, half
   * - 4
     - ``POISON_FULL``
     - address of the half that could not be entered, slice, set, half
   * - 5
     - ``TAG_PARITY``
     - slice, set, lowest bad way (the address is not known)
   * - 6
     - ``FILL_RESP``
     - line address (bit 5 clear), slice, set, response
   * - 7
     - ``WRITE_THRU_RESP``
     - line address (bit 5 clear), slice, set, response
   * - 8
     - ``WRITE_BACK_RESP``
     - line address (bit 5 clear), slice, set, response

Partition table
~~~~~~~~~~~~~~~

Partition p is the value of AxUSER on the request. There are 16 partitions.

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 8 10 10 30

   * - Register
     - Bits
     - Field
     - Type
     - Reset
     - Built
     - Meaning
   * - ``PART_WAYS[p]``
     - 15:0
     - ``MASK``
     - RW
     - 0xFFFF
     - built
     - Ways in which partition p may allocate.
   * - ``PART_CFG[p]``
     - 14:0
     - ``QUOTA``
     - RW
     - 16384 (layout 1024)
     - built
     - Most lines partition p may hold in one slice. The field is QuotaW
       bits wide (15 full, 11 layout).
   * - ``PART_CFG[p]``
     - 17:16
     - ``INSERT``
     - RW
     - 0
     - built
     - Insertion policy: 0 set dueling, 1 normal, 2 low priority. 3 acts as
       0.

A partition whose way mask is 0, or whose quota is 0, never allocates. Its
reads and writes behave as non-allocating ones. A partition-table write takes
effect for every allocation decided from the fourth cycle after the APB
access completes.

Quotas and insertion
~~~~~~~~~~~~~~~~~~~~

Each slice counts the lines of every partition that it holds. A line counts
from the decision that allocates it, while its fill is still pending, until
the decision that replaces or invalidates it, a failed fill included. A
request finds its partition at quota when the partition's count in the slice
reaches ``QUOTA``, counting as made every allocation that an older request of
the partition still in the slice's pipeline may make. A demand request at
quota may allocate only by replacing one of the partition's own valid lines
in its set, within its way mask and as the victim rules choose among them.
With no such line it does not allocate: a read is served from memory without
install, and a write goes to memory with its strobes as a write-through. A
prefetch at quota is dropped. A partition therefore never holds more than
``QUOTA`` lines in a slice, and while several of its misses are decided in
consecutive cycles it can be refused allocation up to two lines below it.

A line filled under normal insertion has its NRU reference bit set, and one
filled under low-priority insertion has it clear, so it is the first
candidate for replacement in its set. Under set dueling (``INSERT`` 0 or 3) a
set leads for normal insertion when bits 9:5 of its index equal bits 4:0, and
for low-priority insertion when they are their complement (bits 5:3 and 2:0
in the layout build). That makes 32 leader sets of each kind per slice (8 in
the layout build). Each slice keeps a 10-bit saturating selector per
partition, 575 after reset. Every demand piece of the partition counted as a
miss adds one when its set leads for normal insertion and subtracts one when
it leads for low priority. Prefetches never move the selector. In the other
sets a demand fill is low priority while the selector is 512 or more, and
normal otherwise. A prefetch fill under set dueling is normal in the leaders
for normal insertion and low priority in every other set, whatever the
selector holds. ``INSERT`` 1 and 2 apply to demand and prefetch fills alike.

The selector starts 64 above the point where the followers change, so they
insert at low priority until the low leaders have missed 64 more times than
the normal ones. A stream that no prefetch covers misses evenly in both kinds
of leader, and from the midpoint it would set the followers' policy by chance.

Prefetch fills are held at low priority because a stream that the
prefetcher covers makes almost no demand misses. Its fills would otherwise
follow a selector that has seen only a few misses of the stream, spread
evenly over both kinds of leader, and that is as likely to point to normal
insertion as to low priority.

A prefetch fill also sets the line's prefetched bit. The first demand hit on
a prefetched line clears that bit and leaves the reference bit as it is, and
later hits set the reference bit. A demand read that makes that first hit, or
that merges into a prefetch whose fill is pending, gives one prefetch-hit
event to its partition. A read that merges counts as that first use, so the
installed line does not count a second one.

We verify dueling with a cache-fitting class and a stream that share one
partition, which holds two ways of every set. The fitting class sweeps 256 KB
in 64-beat reads from two ports, and after one warming sweep the stream reads
as many new lines from two other ports as the fitting class reads in three
more sweeps, all of them between the first and the second of those sweeps.
Under set dueling the fitting class must hit at least 15
percentage points more often than under forced normal insertion (top-level
test ``duel_fitting_stream``, which also prints its hit rate alone).

A pass that finds a tag entry with bad parity clears it without taking a
line off any count, because the entry's valid and partition bits cannot be
trusted. The partition that held the line then counts one line more than it
holds, so it can be refused allocation one line further below its quota, and
it never holds more than its quota. Each scrub pass recounts the lines of
every partition in its slice. It counts each set's valid entries at the
set's first visit of the pass, follows every later change in the sets already
counted, and replaces the counts with its own at the end of the pass. The
counts are therefore exact from the end of the first pass that starts after
an error is detected, that is within two passes of the detection. While
``SCRUB_CTRL.ENABLE`` is clear no pass runs, and a count left high stays
high.

Per-partition counters
~~~~~~~~~~~~~~~~~~~~~~

Every partition has five 48-bit counters summed over all slices. They are
RO and reset to 0. Counter c of partition p is read at ``CNT_LO`` (bits
31:0) and ``CNT_HI`` (bits 47:32 in bits 15:0, the rest 0), at the offsets
of the summary. Offsets 0x28 to 0x3C within the 64-byte block of each
partition hold no register.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - c
     - Counter
     - Counts
   * - 0
     - ``HIT``
     - Demand line pieces of the partition that found their line in a valid
       way or in the write-back buffer.
   * - 1
     - ``MISS``
     - Demand line pieces of the partition that did not, including those
       that merged into a pending miss or prefetch.
   * - 2
     - ``EVICT``
     - Valid lines of the partition replaced by an allocation, clean or
       dirty. The partition is the one of the line that leaves.
   * - 3
     - ``PREFETCH``
     - Prefetches of the partition that allocated and were sent to memory.
   * - 4
     - ``PF_HIT``
     - Demand read pieces of the partition that made the first demand hit on
       a line filled by a prefetch, counted also in ``HIT``, or that merged
       into a pending prefetch, counted also in ``MISS``.

A line piece is counted once, at its final decision, however often it
replays. Each demand piece, a failed exclusive write included, therefore
adds exactly one to ``HIT`` or ``MISS``. Maintenance, scrub and trim actions
are not counted.

Every slice can report one event of each kind in every cycle, and all slices
can report for one partition in the same cycle. No event is lost. At 600 MHz
a counter that all slices step in every cycle wraps after about 16 hours.
Counters wrap at 2^48.

We read a 48-bit value as ``CNT_LO`` then ``CNT_HI`` of the same counter.
The read of ``CNT_LO`` captures all 48 bits. The capture is kept until the
next ``CNT_LO`` read of any counter or the next clear. A read of ``CNT_HI``
returns the captured upper bits if the latest ``CNT_LO`` read was of the
same counter, and the live upper bits otherwise. A counter read takes two
wait states.

Writing 1 to ``CNT_CTRL.CLEAR`` (bit 0, W1S, built) clears every counter and
drops the capture. Counts lag the pipeline decisions by a few cycles, so
events decided within 8 cycles before the clear may or may not be counted.
Once every R and B has completed and no prefetch, fill or write-back has
been in flight for 32 cycles, every counter is exact.

Maintenance, way disable and trim
---------------------------------

Operations
~~~~~~~~~~

Software writes the operands (``MAINT_FIRST_*``, ``MAINT_LAST_*``,
``MAINT_PART``, ``MAINT_SET_WAY``) and then ``MAINT_CTRL`` with ``OP``,
``SCOPE`` and ``START`` set. The engine copies the operands at the start, so
they may be rewritten while it runs. ``MAINT_STATUS.BUSY`` is set from the
write until completion, and completion sets ``MAINT_STATUS.DONE`` and
``IRQ_STATUS.MAINT_DONE``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Effect on a line in scope
   * - Clean
     - A dirty line is written back and stays valid and clean. A request to
       it waits, while the write-back is in flight, as for an evicted
       victim, and then hits.
   * - Invalidate
     - The line becomes invalid. Dirty data is discarded.
   * - Clean and invalidate
     - A dirty line is written back, then the line becomes invalid.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Scope
     - Lines
   * - 0, address range
     - Every line whose line address L satisfies FIRST <= L <= LAST. A range
       with LAST below FIRST is empty and completes at once.
   * - 1, partition
     - Every valid line whose tag entry holds partition ``MAINT_PART``, in
       every slice.
   * - 2, set and way
     - The line in way ``WAY`` of set ``SET`` of slice ``SLICE``, if valid.
   * - 3, all
     - Every valid line of every slice.

An invalidate, or a clean and invalidate, over an address range also clears
the poison-table entry of every line in the range, cached or not (see Poison
table). The other scopes leave the poison table as it is.

A range of more lines than the cache holds, that is with ``LAST - FIRST + 1``
above 131,072 (2,048 in the layout build), is run as a walk of every set of
every slice instead of line by line. The walk acts on every valid line whose
address lies in the range, and it is ordered with traffic as a walk. A range
walk of an invalidate or a clean and invalidate clears the poison-table
entries of the lines in the range in each slice once that slice has visited
its last set, and before ``DONE`` is set. Its outcome is one that the range
run line by line can also give.

Refused writes
~~~~~~~~~~~~~~

One operation runs at a time, counting maintenance operations, way-disable
walks and trim walks. These writes complete with ``pslverr`` and change
nothing:

- ``MAINT_CTRL`` with ``START`` set while ``MAINT_STATUS.BUSY`` is 1, whatever
  its ``OP`` and ``SCOPE``.
- ``MAINT_CTRL`` with ``START`` set, scope 2, and ``SET`` or ``SLICE`` beyond
  the build's sets or slices.
- Any write to ``WAY_DISABLE`` while ``MAINT_STATUS.BUSY`` is 1.

A partition-table write is never refused. A shrinking one while ``BUSY`` is 1
leaves its trim walk pending, as described under `Trim`_.

Ordering with traffic
~~~~~~~~~~~~~~~~~~~~~

Operations run under traffic. An address-range operation run line by line acts
on each line at its slice like a request, after every request to that line
that reached the slice before it and before every one that reaches the slice
after it. A request reaches its slice when the slice's pipeline takes it from
the slice's input queue, and a write is acknowledged only after that. A walk
(partition, set and way, all, way disable, trim, a range run as a walk) visits the sets of every slice in turn and acts on each set after
every request already in the pipeline for that set. A line with a miss pending
is acted on after its fill. While a range line waits for older requests of its
line, later requests to that line wait at the slice input. While a set pass
waits for a miss pending in its set, misses in that set do not allocate.

An invalidate completes once every line of the scope has been visited.

A clean, or a clean and invalidate, completes only when all of these hold:

- Every line of the scope has been visited.
- Every write-back the operation started has its B.
- Every write-back buffer and write-pending entry that was occupied when the
  operation started has its B.
- Every write-back buffer and write-pending entry that is occupied right
  after the last set has been visited has its B.

The last rule covers a dirty line of the scope that ordinary traffic evicts
while the walk is elsewhere. With it, every write that was acknowledged to
its master before the ``START`` write, to a line of the scope, is in memory
when ``DONE`` is set, unless a later write has overwritten it. A write-back
that the operation waited for and that returned an error sets
``MAINT_STATUS.WB_ERR`` and is logged as kind 8. The operation still
completes. While an operation waits on write-backs, the memory ports drain
writes at once.

Writes acknowledged after the start may or may not be clean when ``DONE`` is
set. A clean of scope all, run with every port quiesced, leaves memory equal
to the reference model.

Way disable
~~~~~~~~~~~

A write to ``WAY_DISABLE`` that sets bits removes those ways from allocation
in every slice, for every decision from the fourth cycle after the access.
It then starts a walk that cleans and invalidates those ways in every set,
with the completion rule of a clean. At completion the bits appear in
``PWR_STATUS.WAYS_OFF``, ``MAINT_STATUS.DONE`` is set, and ``pwr_down_o[g]``
rises for every group g whose ways are all in ``WAYS_OFF``.

A write that clears bits of ways that are not in ``WAYS_OFF`` returns them
to allocation from the fourth cycle after the access. For ways that are in
``WAYS_OFF``, ``pwr_down_o`` of their groups falls by the fifth cycle after
the access, and the ways return to allocation ``PWR_WAKE`` + 1 cycles after
``pwr_down_o`` falls, so the data macros have that long to power up. Ways
re-enabled while an earlier wake is counting restart the count, and every
waking way waits for the new count.

While a way is disabled but not yet walked, its lines still hit and can be
written, and the walk cleans what was written. Once walked, the way holds no
valid line, so no lookup or scrub reads it while it is powered down. A
disabled way is never a victim. With every way disabled, nothing allocates
and every request behaves as non-allocating.

Trim
~~~~

A partition-table write that clears a bit of ``PART_WAYS[p]`` or lowers
``PART_CFG[p].QUOTA`` makes a trim walk of partition p pending.
``TRIM_STATUS.BUSY`` and ``MAINT_STATUS.BUSY`` are set from the write until
no trim is pending or running. A pending trim starts when no other
operation runs, lowest partition first. Another shrinking write to p while
its trim runs makes a second trim of p pending. The
walk cleans and invalidates the lines of p that lie in ways outside its new
mask, and in each slice enough further lines of p to bring it within its new
quota. Which lines go is free. A trim does not set ``DONE`` or raise an
interrupt. A write that only grows the mask or the quota takes effect without
a trim.

No partition holds a line outside its way mask, or more lines in a slice than
its quota, from the end of the trim until the next partition-table write.

Errors
------

Data ECC
~~~~~~~~

Each line half is stored as one 256-bit word with 10 SECDED check bits. A
single flipped bit, in data or check bits, is corrected. Two are detected as
uncorrectable.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Case
     - Outcome
     - Log kind
   * - Single-bit error, any access
     - The corrected data is used. The response is unchanged.
     - 0
   * - Uncorrectable, clean line
     - The line is invalidated and the request is retried as a miss. A read
       gets the memory data with OKAY. A write, partial ones included, is
       carried out as a miss and gets OKAY.
     - 1
   * - Uncorrectable, dirty line, read
     - The beats of that half get SLVERR. The line stays valid and dirty.
     - 2
   * - Uncorrectable, dirty line, write covering the whole half
     - The write replaces the half and removes the error. OKAY. The slice
       does not read a half that a write covers whole, so the error is not
       detected and not logged.
     - none
   * - Uncorrectable, dirty line, partial write to that half
     - The write is dropped for that half and the piece gets SLVERR. Bytes in
       the other half are written.
     - 2
   * - Uncorrectable half of a dirty victim
     - Written back with that half's strobes clear. The half enters the
       poison table.
     - 2
   * - Uncorrectable half of a dirty line written back by a clean or a
       clean and invalidate
     - As for a dirty victim. A clean leaves the line valid and clean.
     - 2
   * - Read of a poisoned half
     - SLVERR on the beat of that half, until a write covers the whole half
       or an address-range invalidate of the line clears the entry.
     - 3
   * - Poison table full
     - The half is not recorded, and a later read returns the older memory
       data with OKAY. This is an uncontained error.
     - 4

Every detection is logged, so one bad half read twice counts twice.

Poison table
~~~~~~~~~~~~

Each slice has a poison table of 8 entries. An entry holds a line address
and which of its halves are poisoned, and a second bad half of a line joins
the entry of the first. A half enters the table a cycle after the dirty
victim's uncorrectable half is read for the write-back, before the write-back
is sent, and a request looking the line up in that cycle already finds it.
Every later request to the line therefore finds it.

A read of a poisoned half gets SLVERR however it is served: from the
write-back buffer, from memory by a miss, non-allocating or not, by merging
into a pending fill, or from the line after it has been fetched again. The
other half is served normally. Each such beat logs one kind-3 record, unless
the data of that half is also uncorrectable, which logs the ECC kind
instead.

A write that covers a whole poisoned half clears that half when the slice
decides it, whether it hits, stashes, merges into a pending fill or goes to
memory as a write-through. A failed exclusive write clears nothing. A partial
write to a poisoned half is carried out on the stale data, whether it merges
into the cached line or goes to memory as a write-through with its own
strobes, and the half stays poisoned. Such a write gets OKAY unless its
write-through returns an error, because the error is reported to every
later read of the half. Kind-3 records carry way 0.

An address-range invalidate or clean-and-invalidate clears the entry of
every line it covers, cached or not. Partition, set-and-way and way-disable
walks leave the table as it is, because a poisoned half need not be cached. An entry frees when both halves are clear. With all 8 entries
in use, a new line's bad half is logged as kind 4 with the address of the
half, and the data of that half becomes the older memory data.

Scrubber
~~~~~~~~

While ``SCRUB_CTRL.ENABLE`` is set, each slice falls due for one scrub visit
every ``SCRUB_INTERVAL`` cycles (0 acts as 1). A visit is the slice's
lowest-priority work and normally goes in a cycle in which no new request
waits at its input. A visit that has been due for ``SCRUB_INTERVAL`` cycles
without going goes ahead of the next new request, except in the cycle right
after a visit that went ahead of one. Fill completions, ECC retries, replayed
requests and maintenance passes still go first. Under unbroken new requests a
slice therefore still makes one visit every ``SCRUB_INTERVAL`` cycles, each
made at most ``SCRUB_INTERVAL`` cycles after it fell due, and at an interval
of 1 one visit every two cycles. A slice owes at most two visits, and a visit
that falls due while two are owed is not made. Like every other source, a
visit also waits while an older request of its set is in the pipeline or the
data-store queue is full.

The scrubber takes the sets of its slice in increasing order, going on from
the last set to set 0, and works on up to eight of them at a time, visiting
them in turn. A visit reads the tags of one set and takes the next valid way
from where the last visit of that set stopped, skipping ways held by a pending
miss. When no such way is left, the set is finished. A pass, in which every
set is finished once, therefore takes at most 1,024 visits plus one per valid
line (64 plus one per line in the layout build). Each line a visit takes is
read in two data-store cycles, so at an interval of 1 a slice holding many
valid lines is held below one visit per cycle by its data store.

Both halves of the chosen way are read and checked as one operation, ordered
with the requests to its line as a write is. The outcome per half is:

- No error: nothing is written.
- Single-bit error: the corrected word is written back, logged as kind 0.
- Uncorrectable, clean line: the line is invalidated by a pass that checks
  its tag again, logged as kind 1. The next access fetches it from memory.
- Uncorrectable, dirty line: logged as kind 2, and the half enters the
  poison table. The line stays valid and dirty, and every later pass logs it
  again until a write covers the half.

A visit also checks the tag parity of its set like any other pass. Scrub work
is not counted by the per-partition counters. A rewrite is booked ahead of
any later fill of its way, so it never lands on a line that replaced the one
it checked.

Tag parity
~~~~~~~~~~

Each tag entry has one parity bit, checked on every pipeline pass that reads
its set. An entry with bad parity takes no part in hit compare and is
treated as invalid. The pass logs one kind-5 record naming the lowest bad way
of the set and rewrites the row with every bad entry cleared, so one pass
adds one to ``ERR_COUNT[5]`` however many entries were bad. If a bad entry
held a dirty line, that data is lost, and reads of the line return the
memory value.

Memory responses
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Event
     - Outcome
     - Log kind
   * - Fill returns SLVERR or DECERR
     - Read pieces waiting on the fill get that response on the beats of the
       half. The line is not installed. Writes merged into the fill go to
       memory as one write-through with their strobes, and each takes the B
       response of that write-through.
     - 6
   * - Write-through returns SLVERR or DECERR
     - That write piece carries the response into its burst's B.
     - 7
   * - Write-back returns SLVERR or DECERR
     - No agent response. Memory contents of the line are whatever the
       memory kept.
     - 8

A prefetch fill that fails installs nothing and is not logged, unless a
demand read has merged into it. A read merges into a prefetch only until the
first fill beat arrives, so both failing beats of such a fill are logged or
neither is. A read that arrives later waits and fetches the line again, and a
failure of that fetch is logged as a demand fill. Writes merged into a failing
prefetch fill do not make it logged.

A fill is logged once for every beat that returns SLVERR or DECERR, because
each beat carries the response of its own half. A fill whose two beats both
fail therefore adds two to ``ERR_COUNT[6]``.

Concurrency
-----------

This section gives the outcome wherever requests can meet on one address or
resource, or says that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Same line from different ports
     - The order in which the pieces reach the line's slice is free. From
       there every piece of that line takes effect in that order. Responses
       to one port leave the slice in that order, and responses to
       different ports may leave it in any order.
   * - Pieces of different sets at one slice
     - The order in which the slice's pipeline takes them is free, within
       two limits. Pieces of one port, and pieces of one set, are taken in
       the order in which they reached the slice. A piece is taken after at
       most four pieces that reached the slice after it, not counting those
       taken while it waits for a range operation on its line or for an ECC
       retry of its set.
   * - Same line from one port, read and write channels
     - Not ordered. The read returns the line as it was either before or
       after the write piece, never a mix within one piece.
   * - Same line from one port, one ID and one channel
     - Pieces take effect in the order of their bursts' handshakes, as AXI4
       requires. For different IDs the order is free.
   * - Same-ID reads spread over slices, one slice's MSHRs full
     - R returns in AR order. The slow slice delays that ID only. Nothing is
       lost or duplicated.
   * - Read of a victim still in the write-back buffer or waiting for its B
     - The read gets the victim's latest data. A read that finds the
       victim's data still in the write-back buffer is served from it, does
       not allocate and counts as a ``HIT``. Once the memory port has taken
       that data, a read waits for the write's B and then misses. A write to
       the line, or any other request that finds the line waiting for its B,
       also waits for that B.
   * - Read while a fill of the same line is pending
     - The read merges into the miss and gets the filled data. If a write
       has already merged, or the first fill beat has already arrived, the
       read waits for the fill to finish and then hits, or fetches again if
       the fill did not install.
   * - Write while a fill of the same line is pending
     - Writes merge into the pending fill, from any ports and in any number,
       until its first fill beat arrives. Their bytes are applied in arrival
       order, and each write is acknowledged once the line is installed,
       dirty. A write that arrives after the first fill beat waits for the
       fill to finish and then hits, or misses again if the fill did not
       install. A write may also wait in this way once its slice holds
       2 * ``NUM_MSHRS`` - 1 merged writes beyond the first write of each
       pending fill (95 in the full build).
   * - Partial write merged into a fill that returns SLVERR
     - The fill's readers get SLVERR. The merged writes, however many, go to
       memory as one write-through carrying the union of their strobes and
       the last written value of each byte. Every merged write then gets its
       own acknowledgement, in arrival order, with that write-through's
       response.
   * - Exclusive write against plain writes from other ports
     - Decided by arrival order at the slice. A plain write that arrives
       first makes the exclusive fail. One that arrives after overwrites the
       exclusive's data.
   * - Maintenance under traffic
     - As in `Ordering with traffic`_.
   * - Way mask shrink under traffic
     - New allocations follow the new mask from the fourth cycle after the
       write. Existing lines stay until the trim removes them.
   * - Way disable under traffic
     - As in `Way disable`_.
   * - Hash mode change under traffic
     - Not allowed. The contents of cache and memory become unpredictable.
   * - ECC error on a read with a write right behind it
     - The write is not lost. The outcome is that of the two pieces in
       arrival order.
   * - Full MSHR file, write-back buffer or write-pending table
     - Requests wait in the slice and complete later. Nothing is dropped.
   * - Master holds ``r_ready`` or ``b_ready`` low
     - Only its own port stops.
   * - Memory holds ``aw_ready``, ``w_ready`` or ``ar_ready`` low
     - Requests that need that memory port wait. Hits, and requests of
       other memory ports, go on as long as the slice's queues have room.

Reference model rules
---------------------

The reference model treats the block as memory and checks each R beat and
each B against these rules.

- Each line piece takes effect at one instant. A read piece takes effect
  between its burst's AR handshake and the handshake of its own first R
  beat. A write piece takes effect between the handshake of its own last W
  beat and its burst's B handshake.
- The pieces of one line take effect in one total order, which matches the
  instants above and keeps the order of the pieces of one port, ID and
  channel.
  A read returns, for every byte, the value of the last write before it in
  that order, or the memory's initial value.
- For accesses that overlap in time the model therefore accepts exactly the
  values that some such order allows. For accesses that do not overlap it
  expects the single answer.
- After an invalidate without clean, a read of a line in scope may return the
  last written value or the last value written back to memory (the last
  cleaned value). The test harness knows the latter from its memory model.
- After a tag parity or uncorrectable error on a dirty line, the same
  applies to the bytes of that line or half.
- After a write-back or write-through error, the line's memory value is
  whatever the harness's memory model kept.
- Response codes follow from the errors the harness injected, by the tables
  of `Errors`_.

The harness also checks the memory side:

- Every read is a two-beat WRAP burst of size 5 starting at a half of one
  line, and every write is a two-beat INCR burst of size 5 at a line base.
- A write-back has every strobe set except those of a poisoned half, and a
  write-through carries exactly the strobes written by its pieces.
- At most one transaction per line is outstanding over all memory ports.
- IDs are unique among the outstanding transactions of a port.

At the end of every test:

- After a clean of scope all with the ports quiesced, memory equals the
  model.
- No line is valid in two ways or owned by two MSHRs.
- No partition exceeds its way mask or its quota (from the end of any trim).

Array formats
-------------

The harness reads the SRAM models and flips bits in them, so it needs the
formats below. None of this is visible at the ports. Instances are under
``g_slice[s].u_slice`` of ``mxl_top``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Array
     - Instance
   * - Tags, one set per word
     - ``u_pipe.u_intake.u_tags.u_ram``
   * - NRU bits of sets 256g to 256g + 255, one set per word
     - ``u_pipe.u_intake.u_nru.g_group[g].u_ram``
   * - Data, line half h
     - ``u_data_side.u_data.g_half[h].u_ram``
   * - MSHR fill data
     - ``u_miss_side.u_mshrs.u_fill_ram``
   * - MSHR merge buffer
     - ``u_miss_side.u_mshrs.u_merge_buf.u_ram``
   * - Write-back buffer data
     - ``u_miss_side.u_wbb.u_ram``
   * - Write-data buffer
     - ``u_data_side.u_wdata_buf.u_ram``

The layout build has only ``g_group[0]`` of the NRU bits, holding its 64
sets.

Tags
~~~~

A tag entry is ``{valid, dirty, partition, tag, parity}``, most significant
bit first. A set is one row, and way w occupies bits ``[E*w+E-1:E*w]`` for an
entry of E bits.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Field
     - Full build (28 bits)
     - Layout build (34 bits)
   * - ``valid``
     - 27
     - 33
   * - ``dirty``
     - 26
     - 32
   * - ``partition``
     - 25:22
     - 31:28
   * - ``tag``
     - 21:1
     - 27:1
   * - ``parity``
     - 0
     - 0

Parity is even. The parity bit is the XOR of the other bits, so the XOR of a
good entry is 0, and an all-zero entry is invalid with good parity.

Data
~~~~

Each half has its own array of 266-bit words, with data in bits 255:0 and
check bits in 265:256. The word address is ``{way, set}``, that is
``way * NumSets + set``.

In one cycle a half is read or written, never both, and one half may be read
in the same cycle as the other is written. Every access to one half of one
way of one set takes effect in the order in which the slice booked it, victim
reads, fills and stash writes included, so a read returns every older write
of that half and no younger one. Accesses to different halves, ways or sets
are not ordered by this rule.

Check bit j is the XOR of the data bits selected by row j of ``CheckRow``,
the generated table of ``mxl_secded_pkg``. On a read the syndrome is the
recomputed check XOR the stored check:

- 0 means no error.
- A flipped data bit i gives column i of ``CheckRow`` (bit j of the syndrome
  is bit i of row j).
- A flipped check bit j gives ``1 << j``.
- Any other nonzero syndrome is uncorrectable.
