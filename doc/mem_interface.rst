===================================
Stralsund-CNI memory tile interface
===================================

A memory tile is the home of a share of DRAM on the network. Its top, ``scn_mem_top``, has one network
link, a 256-bit AXI4 master to DRAM, APB4 registers and an interrupt. Behind the link sits the home agent.
It keeps a sparse, inclusive directory of the coherent lines that caching tiles hold, serves their GETS,
GETM and PUTM, probes holders before it grants a line, and serves the READ and WRITE packets of transfers
and core remote ops from any tile. READ and WRITE packets with the noncoherent header bit set bypass the
directory and are served from packet slots of their own. The memory tile's RTL is built and tested at its
own bench. The four-tile benches of the tiles still use the testbench's memory tile model, which serves READ
and WRITE only, until the tiles have their side of coherence.

This note covers what is seen at the memory tile's ports and registers where it differs from a tile. The
link, header, packet formats, poison, incarnation and register conventions are those of the interface
specification. The coherence protocol, its messages and the home's decisions are in the coherence
specification.


Sizes and parameters
====================

The number of directory sets is a build parameter (``SCN_DIR_SETS``). The other sizes are module
parameters with the values below in both sizes.

==================================  =========  ===========
Quantity                            Full size  Layout size
==================================  =========  ===========
transaction entries                 32         32
directory sets                      4,096      1,024
directory ways                      8          8
caching-tile table entries          16         16
READ packet slots                   24         24
WRITE packet slots                  24         24
input buffer per class, flits       8          8
AXI ID width                        5          5
==================================  =========  ===========

Each transaction entry holds one line and a 64-byte buffer with a byte mask. A coherent request takes one
entry per line it touches, so a coherent READ or WRITE of 256 bytes takes four, and 32 entries keep at most
eight such packets in flight at once. A READ or WRITE with the noncoherent bit set takes one slot of its
pool instead, and a slot holds a packet of up to 256 bytes.

A line's directory set is found with the home's interleave bits removed. With k the log2 of the
memory-tile count, the line number {addr[38:12+k], addr[11:6]} gives the set in its low 12 bits (10 at the
layout size) and the tag in the bits above. Lines whose numbers agree in those low bits meet in one set.


Ports
=====

Clock, reset and tile
---------------------

==============  ===  =====  ========================================
Signal          Dir  Width  Use
==============  ===  =====  ========================================
``clk_i``       in   1      the one clock, shared with the network
``rst_ni``      in   1      synchronous reset of the memory tile, active low
``mem_rst_ni``  in   1      synchronous reset of the memory port, active low
``tile_id_i``   in   7      this memory tile's number, held constant while ``rst_ni`` is high
==============  ===  =====  ========================================

``mem_rst_ni`` is asserted with the system reset, together with ``rst_ni``, and stays high through a reset
of the memory tile alone, as on the cache top.

Network link
------------

The link has the signals of a tile's link with the class widened to two bits and one credit bit per class.
Class 0 is request, 1 is reply and 2 is probe. Class 3 has no credit, so the network never sends it.

====================================  ===  ======  ========================================
Signal                                Dir  Width   Use
====================================  ===  ======  ========================================
``noc_out_valid``                     out  1       a flit is sent this cycle
``noc_out_class``                     out  2       its class
``noc_out_head``, ``noc_out_tail``    out  1       first and last flit of a packet
``noc_out_poison``                    out  1       the flit's data is bad
``noc_out_data``                      out  256     header or payload
``noc_out_credit``                    in   3       one credit of class c returned by the network when bit c is high for a cycle
``noc_in_valid`` ... ``noc_in_data``  in   as out  flit into the memory tile
``noc_in_credit``                     out  3       one credit of class c returned to the network when bit c is high for a cycle
====================================  ===  ======  ========================================

Memory port, AXI4 master
------------------------

The memory port has the signals of the cache top's memory port, with IDs of the AXI ID width above.

================================================================  ====  ============  ========================================
Signal                                                            Dir   Width         Use
================================================================  ====  ============  ========================================
``m_axi_awid``, ``m_axi_arid``                                    out   5             a free ID of its channel, taken per burst
``m_axi_awaddr``, ``m_axi_araddr``                                out   40            DRAM address of the first line, 64-byte aligned (bit 39 is 0)
``m_axi_awlen``, ``m_axi_arlen``                                  out   8             1, 3, 5 or 7 (one to four lines)
``m_axi_awsize``, ``m_axi_arsize``                                out   3             always 5
``m_axi_awburst``, ``m_axi_arburst``                              out   2             always INCR
``m_axi_awlock``, ``m_axi_arlock``                                out   1             always 0
``m_axi_awcache``, ``m_axi_arcache``                              out   4             always 4'b0011
``m_axi_awprot``, ``m_axi_arprot``                                out   3             always 3'b000
``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``                 out   256, 32, 1    write data
``m_axi_bid``, ``m_axi_bresp``                                    in    5, 2          write response
``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``  in    5, 256, 2, 1  read data
valid and ready of each channel                                   both  1             standard handshakes
================================================================  ====  ============  ========================================

Registers and interrupt
-----------------------

The APB4 port and ``irq_o`` have the signals, widths and uses of a tile's.


Network
=======

The memory tile keeps an input buffer of eight flits and a credit count for each of the three classes. It
follows the link rules of the interface specification (Link and credits): a flit of class c leaves only
against a credit of class c, the flits of one packet stay together within their class, and the classes
may interleave. When its initialisation ends it returns eight credits per class, one per cycle in each
class, and the network may return at most 31 credits per class. The memory tile never sends a packet to
itself.

=======  =============================  ========================
Class    Received                       Sent
=======  =============================  ========================
request  GETS, GETM, PUTM, READ, WRITE  nothing
reply    PROBE_ACK, UNBLOCK             DATA, PUT_ACK, RDATA, ACK
probe    nothing                        PROBE_SHARE, PROBE_INV
=======  =============================  ========================

Credits of the request class that the network returns are counted and not used. The opcodes, the
header fields of the new messages and the class of each opcode are in the coherence specification,
Messages. The memory tile keeps no incarnation table, because every reply it sends echoes the incarnation
carried by its request. PROBE_ACK and UNBLOCK are checked against the home's own ``INCARNATION``.

The home takes a request off its input, in arrival order, when it has the entries that the request needs
(coherence specification, Transactions), or a free slot of its pool for a READ or WRITE with the
noncoherent bit set, and only while ``HOME_CONTROL.ENABLE`` is set. Both kinds share the one input, so a
request at its head that waits for entries or for a slot holds every request behind it, of either kind.
Replies are taken whenever they arrive, whatever ``ENABLE`` holds, and never wait for an entry. The reply
output takes the replies of the entries and of the slots in turn, at packet boundaries.

Receiving errors
----------------

The header checks of the interface specification (Receiving errors) and of the coherence specification
(Receiving) apply, with DRAM space taking the place of the own window. A packet is also malformed at the
memory tile when its opcode is one that only tiles receive, ACK and RDATA included. A flit of class 3 and
any packet of the probe class are malformed too. A malformed packet is drained to its tail, dropped,
logged and answered by nothing. A WRITE whose tail comes early or late is the exception: its data flits are
written while their count and tail bits agree with its length.

A request whose target is not homed here gets a failure reply and is logged as ``NOT_HOMED``. The target is
homed here when addr[39] is 0 and addr[11+k:12] equals ``HOME_GEOMETRY.INDEX`` (every DRAM address when
k is 0).

A flit is poisoned only when the network closes a packet cut by its sender's reset. A packet with a
poisoned head is dropped with no reply. A WRITE with a poisoned data flit writes its other bytes and gets a
failure ACK, as at a tile, and a coherence message with a poisoned flit is dropped whole (coherence
specification, Receiving). Each packet makes at most one report at the input. ``MALFORMED`` goes first,
then ``POISON``, then the request checks in the order of the coherence specification, Transactions.

The outcome of each error for GETS, GETM, PUTM, PROBE_ACK and UNBLOCK is given in the coherence
specification, Errors, resets and timeouts. READ and WRITE are answered as below.


READ and WRITE
==============

The memory tile serves READ and WRITE packets with the formats and reply rules of the interface
specification (Opcodes and classes). A WRITE is acknowledged once its write response has arrived. With the
noncoherent bit clear, the home probes the lines of a READ or WRITE first when caching tiles hold them, and
decides each line as the coherence specification, Decisions, says. With the bit set, the packet is served
from a packet slot without the directory, as the coherence specification, Non-coherent packets, says.

The memory tile has no region table. DRAM packets are checked on the sending tile, against its own region
table (interface specification, Permissions and domains), and the memory tile serves any well-formed
request for an address homed here.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Reply
   * - READ, every read beat OKAY
     - RDATA with the bytes, sent once the data of all its lines is in
   * - READ with a read beat not OKAY, or with a word marked bad in a dirty answer
     - failure RDATA with no data flit (flags.error and flags.failure)
   * - WRITE, write response OKAY
     - ACK carrying the WRITE's length
   * - WRITE with a poisoned data flit
     - the other bytes are written, then a failure ACK
   * - WRITE with a write response not OKAY
     - failure ACK
   * - READ or WRITE not homed here, or coherent and taken in recovery mode
     - failure reply, nothing read or written (a failure RDATA has no data flit)
   * - malformed, or poisoned head
     - none


Memory port
===========

Every access covers whole 64-byte lines of one request. A burst covers a run of consecutive lines, two to
eight beats, under a free ID of its channel that the memory port takes for the burst and frees at its last
read beat or its write response. A GETS or GETM that needs DRAM data reads its line, and a PUTM, a dirty
answer to a probe or a dirty directory victim writes one line. A WRITE writes all its lines in one burst. A
coherent READ reads in one burst per run of its lines that no dirty answer supplied, and a non-coherent READ
reads all its lines in one burst. The port takes the bursts of the entries and of the slots in turn. No
burst crosses a 256-byte boundary, so none crosses 4 KiB.

Write strobes are set on the bytes that the home writes. These are the packet's bytes for a WRITE, or the
whole line where a dirty answer was merged under them, and the whole line for a PUTM, a dirty answer or a
victim. Words marked in a word poison mask have their strobes off, so DRAM keeps its older copy of them.

- The master never has two reads in flight with one ID, nor two writes.
- Two accesses outstanding at once never touch the same line, whether they come from entries or from
  slots. An access to a line is issued only after the responses of all earlier accesses to it have
  arrived, so memory needs to keep no order between IDs.
- Responses may return in any order across IDs, and read beats of different IDs may interleave. RREADY and
  BREADY are high whenever neither reset is active, because a burst's rows, in its entries or its slot,
  are reserved before its address leaves.
- Addresses and write data leave through one register stage at the full rate of one per cycle. A write
  beat can be offered before its address has been taken.
- A response other than OKAY is an error of the access that caused it (``DRAM_READ`` or ``DRAM_WRITE``).
- While ``mem_rst_ni`` is low, ARVALID, AWVALID, WVALID, RREADY and BREADY are low.

A reset of the memory tile alone keeps to the AXI rules on this port as a reset of a tile alone does on
the cache top's memory port, through the same isolator on ``mem_rst_ni`` (interface specification, Reset
of one tile alone).


Reset and initialisation
========================

``rst_ni`` is sampled on the rising clock edge. While it is low and during the directory walk that follows,
no port accepts a transfer:

- ``apb_pready`` is low, so an APB access started in that time completes only after the walk.
- ``noc_in_credit`` returns no credit and ``noc_out_valid`` is low.
- Every ``m_axi_*`` valid and ready is low while ``mem_rst_ni`` is also low, as in a system reset.
- ``irq_o`` is low.

The walk writes each directory set, one per cycle, with all ways invalid, good check bits and cleared
replacement bits. It takes one cycle per set (4,096 at full size, 1,024 at the layout size) plus a few
cycles of pipeline. Tests wait for ``STATUS.INIT_DONE`` or for the ports to open and do not count cycles.
An access presented in the first cycle a port opens is served normally. A request that arrives then
waits in the input buffer until ``HOME_CONTROL.ENABLE`` is set.

After reset the registers have their reset values, the home is in recovery mode with ``ENABLE`` clear,
all transaction entries and packet slots are free, the counters are zero and the error log is empty. The
contents of the entry buffers and slot buffers are kept and never read before they are written.

Reset of the memory tile alone
------------------------------

A memory tile may be reset while the tiles run. Its reset is also a reset of its link, with the network
behaving as for a tile: flits addressed to it are discarded from the cycle ``rst_ni`` falls to the end of
the walk, a packet it was sending is closed with a poisoned tail, and the credit exchange restarts after
the walk. For the work in flight this means:

- The directory, all transactions and every packet slot are lost. DATA, PUT_ACK, RDATA and ACK that were
  not yet sent are not sent. The waiting MSHRs, write-back lines and core remote ops of the tiles end by
  their timeouts, and a transfer's ack counter misses the bytes of its lost packets.
- A DATA cut by the reset reaches its tile as a head and a poisoned tail.
- Memory accesses issued before the reset complete under the isolator. A write cut by the reset leaves
  each byte of its lines at its old or its new value.
- A PROBE_ACK or UNBLOCK for a transaction from before the reset finds no entry waiting and is dropped and
  logged as ``STALE_REPLY``. Software gives the home a new ``INCARNATION`` before it ends recovery mode, so
  such a reply stays stale once new transactions wait.
- Requests arriving after the walk wait for ``ENABLE`` and are then served under recovery mode.

Bring-up and recovery mode
--------------------------

The home leaves every reset in recovery mode, because it cannot tell a power-on from a reset of the memory
tile alone. In recovery mode a GETS, GETM, or a READ or WRITE with the noncoherent bit clear, gets a failure
reply and is logged as ``RECOVERY``, and a PUTM from any tile is written to DRAM and acknowledged. A READ or
WRITE with the bit set is served as in normal mode. The protocol side of recovery mode is in the
coherence specification, Recovery mode. Software brings a memory tile up as follows:

1. It waits for an APB access to complete, or for ``STATUS.INIT_DONE``.
2. It writes ``HOME_GEOMETRY``, the caching-tile table, ``PROBE_TIMEOUT``, ``UNBLOCK_TIMEOUT`` and an
   ``INCARNATION`` that differs from the one the home had before the reset.
3. After a power-on no tile holds a coherent line, so it writes ``HOME_CONTROL`` with ENABLE set and
   RECOVERY clear in one write, and the home serves normally.
4. After a reset of the memory tile alone it sets ENABLE and leaves RECOVERY set. Every caching tile then
   cleans and invalidates its coherent lines homed here. Once the conditions of the coherence
   specification, Recovery mode, hold, software writes 0 to RECOVERY.


Registers
=========

The register conventions are a tile's (interface specification, Registers). Registers are 32 bits at
word-aligned offsets, accesses complete with no wait state once the walk has ended, writes honour
``apb_pstrb``, and an access to an offset not listed, an unaligned access or a write to a read-only
register answers PSLVERR and changes nothing. So does a write that the rules below refuse. Registers
shared with the tile keep its offsets.

===========  ================  ======  ==========  ========================================
Offset       Name              Access  Reset       Contents
===========  ================  ======  ==========  ========================================
0x000        ID                RO      0x5c4e0200  block identification
0x004        TILE              RO      tile_id_i   [6:0] tile number
0x008        STATUS            RO      0           [0] INIT_DONE, [1] IDLE
0x00c        HOME_SIZES        RO      see fields  [7:0] ENTRIES, [11:8] SETS_LOG2, [15:12] WAYS, [20:16] CACHING_TILES
0x010        HOME_CONTROL      RW      0x00000002  [0] ENABLE, [1] RECOVERY
0x014        HOME_GEOMETRY     RW      see fields  [6:0] FIRST_TILE, [9:8] COUNT_LOG2, [18:16] INDEX
0x020        PROBE_TIMEOUT     RW      0           [31:0] cycles without PROBE_ACK before a probe counts as answered not present
0x024        UNBLOCK_TIMEOUT   RW      0           [31:0] cycles without UNBLOCK before a transaction is closed
0x040 + 4i   CACHING_TILE(i)   RW      0           [6:0] TILE, [31] VALID, for i from 0 to 15
0x080        ERR_STATUS        W1C     0           [11:0] sticky bit per error class
0x084        ERR_IRQ_ENABLE    RW      0           [11:0] class enables for the error interrupt
0x088        ERR_FIRST_CLASS   RO      0           [3:0] CLASS, [31] VALID
0x090        COUNT_GETS        RW      0           [31:0] GETS taken
0x094        COUNT_GETM        RW      0           [31:0] GETM taken
0x098        COUNT_PUTM        RW      0           [31:0] PUTM taken, stale ones included
0x09c        COUNT_PUTM_STALE  RW      0           [31:0] PUTM answered as stale
0x0a0        COUNT_PROBES      RW      0           [31:0] probes sent
0x0a4        COUNT_EVICTIONS   RW      0           [31:0] directory entries evicted
0x0a8        COUNT_READS       RW      0           [31:0] READ taken, coherent or not
0x0ac        COUNT_WRITES      RW      0           [31:0] WRITE taken, coherent or not
0x0c0        INCARNATION       RW      0           [7:0] the home's incarnation
0x0e0        IRQ_STATUS        RO      0           [0] ERROR: some bit of ERR_STATUS & ERR_IRQ_ENABLE is set
0x0e4        IRQ_ENABLE        RW      0           [0] ERROR enable
0x100 + 16c  ERR_COUNT(c)      RW      0           [15:0] errors of class c, saturating, cleared by any write
0x104 + 16c  ERR_ADDR_LO(c)    RO      0           [31:0] address bits 31:0 of the first error of class c
0x108 + 16c  ERR_ADDR_HI(c)    RO      0           [7:0] address bits 39:32
0x10c + 16c  ERR_SOURCE(c)     RO      0           [10:4] tile, [3:0] domain
===========  ================  ======  ==========  ========================================

Per-class registers exist for classes 0 to 11 (offsets 0x100 to 0x1bc). ``irq_o`` is high while
``IRQ_STATUS & IRQ_ENABLE`` is nonzero.

Status and sizes
----------------

``STATUS.INIT_DONE`` reads 1 whenever an access can complete. ``IDLE`` reads 1 while no transaction entry
or packet slot is in use and no access is outstanding on the memory port. ``HOME_SIZES`` reads the build's
sizes: 32 entries, SETS_LOG2 12 (10 at the layout size), 8 ways and 16 caching-tile entries.

Control and geometry
--------------------

``HOME_CONTROL.ENABLE`` lets the home take requests off its input, coherent and non-coherent alike. While
it is clear, requests wait in the input and in the network, replies are still taken, and transactions and
packets already started run to their end.
``RECOVERY`` is set by each reset and cleared by writing 0 to it. A write of 1 leaves it as it is, so
recovery mode is entered only through a reset.

``HOME_GEOMETRY`` names the first memory tile, the log2 of the memory-tile count (0 to 3) and this home's
index among them. FIRST_TILE and COUNT_LOG2 hold the values of the fields of the tiles' ``MEMORY_TILE``
register (coherence specification, Tile registers). It resets to FIRST_TILE = ``tile_id_i``, COUNT_LOG2 = 0
and INDEX = 0, which describes a single memory tile at this tile's number. A write is refused with PSLVERR
while ENABLE is set, and also when INDEX is not below 2^COUNT_LOG2 or (FIRST_TILE + INDEX) mod 128 is not
this tile's number.

The timeouts count clock cycles, and their bounds are the coherence specification's (Timeouts). Zero is
not allowed in normal mode. A write of 0 to either timeout while ENABLE is set and RECOVERY clear, and a
write of ``HOME_CONTROL`` that would leave ENABLE set and RECOVERY clear while either timeout is 0, are
refused with PSLVERR. In recovery mode the home sends no probe and waits for no UNBLOCK, so the timeouts
are not used there. Software changes a timeout only while ``STATUS.IDLE`` reads 1. A transaction that is
waiting when the value changes times out after the old or the new value.

Caching-tile table
------------------

Entry i names the tile that sharer bit i and owner index i of the directory stand for. A GETS, GETM or
PUTM from a tile that no valid entry names is refused and logged as ``UNKNOWN_TILE``, except a PUTM in
recovery mode. An invalid entry may be written at any time, so a tile can join while the home runs. A write
to a valid entry is refused with PSLVERR unless RECOVERY is set, because the directory may name it. The
directory is empty in recovery mode, so a tile leaves the table only through a reset of the memory tile.
A write that would give two valid entries the same tile is refused with PSLVERR.

Counters
--------

The counters are 32 bits and saturate at 0xffffffff, and any write clears one. A request is counted when
the home takes it off its input, whatever its outcome. Packets dropped as malformed or for a poisoned head,
and coherence messages dropped for a poisoned data flit, are not counted. A WRITE whose tail comes early
or late is counted. A probe is counted when its head flit leaves, and an eviction when the home chooses the
victim entry. An event in the cycle of a clearing write may be counted before or after the clear.
Timeouts are counted in the error log, in ``ERR_COUNT`` of ``PROBE_TIMEOUT`` and ``UNBLOCK_TIMEOUT``.

Error log
---------

The log behaves as a tile's (interface specification, Error log fields): one sticky status bit, a
saturating count, and the address and source of the first error per class, with ``ERR_FIRST_CLASS``
keeping the class of the first error logged while no status bit was set. Classes that the tile also has
keep its numbers. ``ERR_SOURCE`` holds the tile and domain named below, and its other bits read 0.

=====  ===============  ============  ===========  ========================================
Class  Name             Address       Source       Logged when
=====  ===============  ============  ===========  ========================================
0      DIR_CORRECTED    RAM location  requester    a directory op corrects an entry, which it writes back
1      DIR_UNCORRECTED  RAM location  requester    a directory op meets an entry it cannot correct, which is dropped
2      DRAM_READ        burst         requester    a read beat is not OKAY
3      DRAM_WRITE       burst         data source  a write response is not OKAY
4      UNKNOWN_TILE     target        source tile  a GETS, GETM or PUTM comes from a tile not in the caching-tile table
5      STALE_REPLY      target        source tile  a PROBE_ACK or UNBLOCK matches no waiting entry, generation and incarnation
6      POISON           target        source tile  a poisoned flit is received
7      MALFORMED        target        source tile  a packet breaks a header or flit-count rule
8      PROBE_TIMEOUT    line          probed tile  a probe has no PROBE_ACK within ``PROBE_TIMEOUT``
9      UNBLOCK_TIMEOUT  line          requester    a DATA has no UNBLOCK within ``UNBLOCK_TIMEOUT``
10     RECOVERY         target        source tile  a GETS, GETM, or a coherent READ or WRITE, is refused in recovery mode
11     NOT_HOMED        target        source tile  a request's target is not homed here
=====  ===============  ============  ===========  ========================================

Target is the header's target field as received, line is the line of the transaction, and burst is the
address of the failed burst's first line. The data source of a write is the tile whose PUTM, PROBE_ACK or
WRITE supplied the data. A directory entry is logged at its RAM location {way, set, 6'b0}, with the set
in bits [17:6] ([15:6] at the layout size) and the way in the three bits above, because an uncorrectable
entry has lost its address. The requester is the tile of the request that the op or access serves. The
domain is the header's domain for the classes whose source is the source tile, and 0 for the others.

The input checks make at most one report per packet. Directory, memory, stale and timeout reports come
from the units that find them, and all reports made in one cycle are counted. Which of them is captured as
the first, per class and in ``ERR_FIRST_CLASS``, is free.

A ``DIR_UNCORRECTED`` report is fatal to the coherence of one line, because the home no longer knows which
tiles hold it. Software restores coherence only by resetting the memory tile and bringing it up as after a
reset of the memory tile alone.
