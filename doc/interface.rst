==============================
Stralsund-CNI interface
==============================

Stralsund-CNI is the L2 memory of one tile. One banked SRAM array serves at the same time as write-back cache,
as scratchpad, and as the state of a network interface: command buffers that start RDMA transfers, counters
that notify at zero, and multi-reader queues. The local core reaches it through an AXI4 slave, the network
through one credit-based link each way, DRAM through an AXI4 master (cache build only), and software
configures it through APB4 registers.

This note specifies what is seen at those ports: the address map, the region table, the line states and
their event rules, the packets, the ordering of requests that meet, the errors, the reset, and the
registers. A reference model and tests are written from it without the RTL. Where the text says the order
is free, a model must accept every order listed.


Builds and sizes
================

Two builds share the RTL. The cache build (``scn_cache_top``) has cache, scratchpad, event lines, both
network directions and the memory port. The spm build (``scn_spm_top``) has no tag compare, no miss unit,
no reconfiguration and no memory port. Every line of the spm build is scratchpad or event line, and it
reaches DRAM through a memory tile on the network.

The number of sets is a build parameter (``SCN_SETS``). Everything below is written for the full size and
gives the layout size where it differs.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Full size
     - Layout size
   * - sets
     - 512
     - 128
   * - capacity
     - 512 KiB
     - 128 KiB
   * - sets per bank
     - 64
     - 16
   * - span of one way (WayBytes)
     - 32 KiB
     - 8 KiB
   * - set index
     - addr[14:6]
     - addr[12:6]
   * - tag
     - addr[38:15], 24 bits
     - addr[38:13], 26 bits

Fixed for both sizes: 16 ways, eight banks, 64 region table entries,
16 protection domains, 128 tiles, 64 counter slots, 64 transfer slots, 16 MSHRs and eight write-back
lines.


Ports
=====

Clock, reset and tile
---------------------

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Use
   * - ``clk_i``
     - in
     - 1
     - the one clock, shared with the network
   * - ``rst_ni``
     - in
     - 1
     - synchronous reset of the tile, active low
   * - ``mem_rst_ni``
     - in
     - 1
     - cache build only: synchronous reset of the memory port, active low. It is asserted with the system
       reset, together with ``rst_ni``, and stays high through a reset of the tile alone.
   * - ``tile_id_i``
     - in
     - 7
     - this tile's number; held constant while ``rst_ni`` is high

Core port, AXI4 slave
---------------------

The core port has 256-bit data, 3-bit IDs and a 5-bit user field on both address channels. AxUSER[4] is
the privilege bit (1 = privileged) and AxUSER[3:0] the protection domain. AxCACHE and AxPROT play no part.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - ``s_axi_awid``
     - in
     - 3
     - write ID
   * - ``s_axi_awaddr``
     - in
     - 40
     - write address
   * - ``s_axi_awlen``
     - in
     - 8
     - beats minus one
   * - ``s_axi_awsize``
     - in
     - 3
     - bytes per beat, log2 (0 to 5)
   * - ``s_axi_awburst``
     - in
     - 2
     - FIXED 0, INCR 1, WRAP 2
   * - ``s_axi_awlock``
     - in
     - 1
     - exclusive access
   * - ``s_axi_awcache``
     - in
     - 4
     - ignored
   * - ``s_axi_awprot``
     - in
     - 3
     - ignored
   * - ``s_axi_awuser``
     - in
     - 5
     - {privilege, domain[3:0]}
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axi_wdata``
     - in
     - 256
     - write data
   * - ``s_axi_wstrb``
     - in
     - 32
     - byte strobes
   * - ``s_axi_wlast``
     - in
     - 1
     - last beat
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axi_bid``
     - out
     - 3
     - response ID
   * - ``s_axi_bresp``
     - out
     - 2
     - OKAY 0 or SLVERR 2
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axi_arid`` ... ``s_axi_aruser``
     - in
     - as AW
     - read address, same fields as the write address
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axi_rid``
     - out
     - 3
     - read ID
   * - ``s_axi_rdata``
     - out
     - 256
     - read data
   * - ``s_axi_rresp``
     - out
     - 2
     - OKAY 0 or SLVERR 2 per beat
   * - ``s_axi_rlast``
     - out
     - 1
     - last beat
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 1
     - read data handshake

The slave never answers EXOKAY or DECERR.

Memory port, AXI4 master (cache build)
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - ``m_axi_awid``, ``m_axi_arid``
     - out
     - 5
     - transaction ID, unique among the outstanding transactions of its channel
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 40
     - DRAM-space address (bit 39 is 0)
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
     - 1 for a line, up to 15 for a DMA burst of 512 bytes, 0 for a single non-cacheable beat
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3
     - always 5
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_awlock``, ``m_axi_arlock``
     - out
     - 1
     - always 0
   * - ``m_axi_awcache``, ``m_axi_arcache``
     - out
     - 4
     - 4'b0011 for cacheable and DMA traffic, 4'b0000 for non-cacheable beats
   * - ``m_axi_awprot``, ``m_axi_arprot``
     - out
     - 3
     - always 3'b000
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 256, 32, 1
     - write data
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 5, 2
     - write response
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 5, 256, 2, 1
     - read data
   * - valid and ready of each channel
     - 
     - 1
     - standard handshakes

The master never has two reads in flight with one ID, nor two writes. Responses may return in any order
across IDs, and read beats of different IDs may interleave. The miss unit never issues a read of a line
while its own write of that line is outstanding, and no transaction crosses a 4 KiB boundary. A response
other than OKAY is treated as an error of the access that caused it (see the error table). RREADY and BREADY
are high whenever neither reset is active. While ``mem_rst_ni`` is low, ARVALID, AWVALID, WVALID, RREADY and
BREADY are low. A reset of the tile alone keeps to the AXI rules on this port (see Reset of one tile alone).

Addresses and write data leave through one register stage, so each reaches the port one cycle after the
miss unit or NI-out issues it, at the full rate of one per cycle. Responses pass to them in the cycle they
arrive. A write beat can be offered before its address has been taken, as AXI allows.

Memory IDs 0 to 15 belong to the miss unit and IDs 16 to 31 to the DRAM bursts of NI-out, on both channels,
so a burst's ID is 16 plus its burst tag. The miss unit's IDs are fixed by bank b (0 to 7):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - ID
     - Use
   * - read 2b, 2b+1
     - the two MSHRs of bank b: a line refill (two beats) or a non-cacheable load (one beat)
   * - write b
     - the write-back line of bank b (two beats, all strobes)
   * - write 8+b
     - the non-cacheable store of bank b (one beat, the store's strobes), or the stores merged into a failed
       refill of bank b (a line, two beats, the stores' strobes)

The miss unit and NI-out take each address channel in round robin, and write data follows the order of the
write addresses. NI-out asks for a read burst only while it holds room for all of its beats, so read data
never waits for NI-out.

Network link
------------

One link each way carries one 256-bit flit per cycle in either of two classes, request (0) and reply (1).

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - ``noc_out_valid``
     - out
     - 1
     - a flit is sent this cycle
   * - ``noc_out_class``
     - out
     - 1
     - its class
   * - ``noc_out_head``, ``noc_out_tail``
     - out
     - 1
     - first and last flit of a packet (both set on a one-flit packet)
   * - ``noc_out_poison``
     - out
     - 1
     - the flit's data is bad
   * - ``noc_out_data``
     - out
     - 256
     - header or payload
   * - ``noc_out_credit``
     - in
     - 2
     - one credit of class c returned by the network when bit c is high for a cycle
   * - ``noc_in_valid`` ... ``noc_in_data``
     - in
     - as out
     - flit into the tile
   * - ``noc_in_credit``
     - out
     - 2
     - one credit of class c returned to the network when bit c is high for a cycle

There is no ready signal: a flit is sent only against a credit of its class, and the receiver must take it.

Registers and interrupt
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Use
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 12
     - byte address of a register
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``
     - out
     - 1
     - access complete
   * - ``apb_pslverr``
     - out
     - 1
     - access refused
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero

The spm build
-------------

``scn_spm_top`` has exactly the ports of ``scn_cache_top`` without the ``m_axi_*`` group.

The spm build has no tag compare, miss unit, reconfiguration or memory port, and all of its 512 KiB are
scratchpad and event lines. The walk after reset makes every line of every way, way 0 included, a SCRATCHPAD
line with zeroed rows, and region entries only say which way backs which part of the own window. DRAM space
is reached through the memory tile named in ``MEMORY_TILE``: core loads and stores to DRAM are remote ops
to it, and transfers with a DRAM source or destination send it READs and WRITEs (see Transfers). A cacheable
entry is served as non-cacheable. A packet for DRAM space that reaches an spm tile is answered as a denied
access.


Reset and initialisation
========================

``rst_ni`` is sampled on the rising clock edge. While it is low and during the initialisation walk that
follows, no port accepts a transfer:

- ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` are low, ``s_axi_bvalid`` and ``s_axi_rvalid``
  are low;
- ``apb_pready`` is low, so an APB access started in that time completes only after the walk;
- ``noc_in_credit`` returns no credit and ``noc_out_valid`` is low;
- every ``m_axi_*`` valid and ready is low while ``mem_rst_ni`` is also low, as in a system reset;
- ``irq_o`` is low.

The readies are low from the first cycle in which ``rst_ni`` is low. In that cycle a response, credit or
flit registered before the reset may still be offered, and it completes if it is taken at that edge.

In the walk every bank writes all its tag sets, one set per cycle: INVALID in the cache build, SCRATCHPAD
with both data rows zeroed in the spm build. The cache build walk takes one cycle per set of a bank and the
spm walk one cycle per data row of a bank half (1,024 at full size), plus a few cycles of pipeline.
Tests wait for ``STATUS.INIT_DONE`` or for the ports to open and do not count cycles. An access presented
in the first cycle the port opens is served normally.

After the walk the tile returns on ``noc_in_credit`` one credit for every slot of its input buffer in each
class, and its output counts no credit until the network returns some on ``noc_out_credit``. The network may
return at most 31 credits per class.

Every register takes its reset value, every region table entry is invalid, every counter slot, transfer
slot, MSHR and write-back line is free, and the error log is empty. Contents of the data RAM are kept in
the cache build, but no line is valid, so none is visible.

Reset of one tile alone
-----------------------

A tile may be reset while the rest of the system runs. Its reset is also a reset of both of its links:

- The network discards every flit addressed to the tile from the cycle ``rst_ni`` falls to the end of the
  walk, including the rest of a packet whose head had already been delivered. A packet that the tile was
  sending when the reset began is closed by the network with one extra flit (tail set, poison set, head
  clear) so that its receiver sees a whole packet. When the walk ends, the network sets the tile's credits
  to zero and the credit exchange restarts as after power-on.
- The memory port is held to the AXI rules by an isolator in the tile, reset by ``mem_rst_ni`` only. Every
  transaction whose address the tile issued before the reset is old. An address or write beat that is
  offered on the port when the reset comes stays offered, with the same payload, until memory takes it.
  From the cycle ``rst_ni`` is low, the write beats still owed to old bursts are sent in address order
  with zero strobes up to each WLAST. This closes a burst cut by the reset as well as an old address whose
  data had not started. Every R and B of an old transaction is taken and discarded. No new address is
  offered until the last old response has been taken, so a transaction issued after the reset never
  receives an older transaction's data or response. Memory therefore sees every burst complete, and the
  tile sees a memory port with nothing outstanding. Old write beats that had been offered before the
  reset land with their strobes, so a line whose write-back the reset cut holds in memory, byte by byte,
  either its old value or the value being written.
- Other tiles see no difference except a poisoned tail, missing replies (their remote ops time out) and
  replies that arrive later. Replies to requests sent before the reset are dropped by the incarnation rule
  below once software has advanced the tile's incarnation.

Software brings a reset tile back by writing its region table and registers, giving it a new incarnation
(``INCARNATION``), and writing that value into the incarnation table of every other tile. A tile's entry
must be refreshed after the reset and before that tile next names the reset tile as a reply target. Until
then its requests are stamped with the old value, and their replies are dropped at the reset tile.

Requests are not checked against the receiver's incarnation. A request that left its sender before the
receiver's reset can still land after it, so software stops sending requests to a tile, and lets those in
flight land, before it resets that tile.


Address map and geometry
========================

Addresses are 40 bits.

.. list-table::
   :header-rows: 1

   * - Range
     - Meaning
   * - addr[39] = 0
     - DRAM space, cacheable or non-cacheable as the region table says
   * - addr[39] = 1
     - window of tile addr[38:32], 4 GiB per tile
   * - own window, addr[31] = 0
     - scratchpad and event lines, where regions of kind scratchpad are placed
   * - own window, addr[31] = 1
     - control alias of the line at the same address with bit 31 cleared, local core only
   * - another tile's window
     - that tile's memory, reached by packets

A line is 64 bytes and a row 32 bytes (addr[5] selects the row). The set is addr[14:6], the bank addr[8:6],
so consecutive lines fall in consecutive banks and one bank holds every eighth set. Within its bank a set
is addr[14:9]. A cached line's tag is addr[38:15].

A scratchpad region locks one way, named in its table entry, for the sets its addresses map to. Its byte at
address A is held in set A[14:6], row A[5] of that way, and no tag is compared. Because a region is aligned
to its size and no larger than one way's span, its sets are contiguous and never wrap. Two scratchpad
regions of one way whose set ranges overlap share those lines' storage; the table does not check this.

In the cache build each set keeps its unlocked ways as cache, and way 0 is never locked. In the spm build
every way is scratchpad from reset and regions name which way holds which part of the window.


Region table
============

Every access is checked against the region table. An entry holds:

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - entry in use
   * - kind
     - 2
     - 0 cacheable, 1 scratchpad, 2 non-cacheable, 3 reserved
   * - size_log2
     - 6
     - region size is 2^size_log2 bytes
   * - base
     - 30
     - address bits 39:10 of the first byte
   * - way
     - 4
     - locked way (scratchpad only)
   * - owner
     - 4
     - owner protection domain
   * - local_perm
     - 2
     - {read, write} for the local core
   * - remote_perm
     - 2
     - {read, write} for packets

Lookup
------

An address A matches entry i when the entry is valid and A[39:size_log2] equals base[39:size_log2]. The
lowest matching index wins, so a small region can carve an exception out of a larger one. Control alias
addresses are looked up with bit 31 cleared. The address of an access to the own window is served only by a
scratchpad entry: if the winning entry is of another kind, the access faults. An address with no match
faults.

Size and placement rules
------------------------

Software keeps these rules when it writes an entry:

- kind is not reserved;
- size_log2 is between 10 (1 KiB) and 39, and the base has no bit set below size_log2;
- a scratchpad entry lies inside the own window below the alias (addr[39] = 1, addr[38:32] = the tile,
  addr[31] = 0) and its size_log2 is at most 15 (one way's span; 13 at the layout size);
- a scratchpad entry of the cache build does not name way 0;
- a cacheable entry lies in DRAM space, a non-cacheable entry in DRAM space or other tiles' windows.

The table does not check them at commit. An entry that breaks them behaves as follows, and no other outcome
is possible:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Entry
     - Outcome
   * - size_log2 below 10
     - matches as if it were 10
   * - base bits below size_log2 set
     - those bits are ignored
   * - kind reserved
     - every access it wins faults
   * - scratchpad entry winning an address outside the own window, or cacheable entry winning a tile-window
       address
     - the access faults
   * - scratchpad entry larger than one way's span
     - its addresses wrap onto the way's sets, so parts of it share storage
   * - scratchpad entry over lines that are not locked (for example way 0 of the cache build)
     - every access to those lines faults

The table does not check overlap between entries either. In the cache build a scratchpad entry is normally
made by a reconfiguration command, which locks the lines before the entry becomes active. In the spm build a
cacheable entry is served as non-cacheable.

A commit takes effect for lookups in the cycle after the APB access, or one cycle later when it meets a
commit of the reconfiguration walk in the same cycle. An access uses the entry it matched at
its own lookup, so an access already past its lookup completes under the old entry. Software learns when
every access looked up before a commit has been answered from ``ART_COMMIT.DRAINING`` (see Region table
fields), and waits for it before it reuses the lines of a region that it gave to another owner.

Permissions and domains
-----------------------

Domains are system-wide numbers 0 to 15. Permission is granted as follows:

- a privileged core access (AxUSER[4] = 1) needs a matching entry of the right kind and the read bit of
  local_perm for a load or the write bit for a store, whatever the owner;
- an unprivileged core access needs owner = AxUSER[3:0] and the read bit of local_perm for a load or the
  write bit for a store;
- a packet that reads or writes a tile's memory needs, on that tile, a scratchpad entry with owner = the
  header's domain and the read or write bit of remote_perm. This holds for every opcode that lands, replies
  included, and for packets a tile sends to itself. A memory tile has no region table, and its checks are
  those of the memory tile interface.
- the addresses of a command, of a counter's notifications and of a core remote op are checked on the
  sending tile against the local table as an unprivileged access of the command line's owner domain (or of
  the core access's domain and privilege). Another tile's window and DRAM space are reachable only through a
  non-cacheable (or, for DRAM, cacheable) entry that grants it.
- control alias loads need the read bit, control alias stores the write bit of the line's region.


Core port
=========

Kinds of access
---------------

Each beat of a burst is looked up on its own. Its matched entry decides the path:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Matched entry
     - Path
   * - scratchpad, own window
     - the line's bank, locked way, event rules of its line state
   * - control alias
     - the line's tag: state and metadata
   * - cacheable, DRAM space
     - cache build: the line's bank with tag compare, and a miss allocates and refills; spm build: as
       non-cacheable
   * - non-cacheable, DRAM space
     - cache build: a single-beat transaction on the memory port; spm build: a remote op to the memory tile
       named in ``MEMORY_TILE``
   * - non-cacheable, another tile's window
     - a remote op, one packet per beat
   * - none, or a rule broken
     - SLVERR, no side effect, logged

Bursts and sizes
----------------

INCR bursts of 1 to 256 beats and WRAP bursts of 2, 4, 8 or 16 beats are served with AxSIZE from 0 to 5. A
narrow beat carries the bytes of its address range in their byte lanes, as AXI defines, and a write beat
writes the bytes whose strobe is set within that range. Strobes outside the beat's lanes are ignored. A
write beat with no strobe set changes nothing and answers OKAY if its access would be allowed. Only the
beat's own bytes of a read beat are defined.

These answer SLVERR for every beat, change nothing and are logged as a local access error:

- a FIXED burst;
- a burst that crosses a 4 KiB boundary, a WRAP burst with an illegal length or an unaligned address, and
  AxSIZE above 5.

An exclusive access (AxLOCK = 1) never succeeds. An exclusive read is served as a normal read with OKAY; an
exclusive write answers OKAY and writes nothing, which AXI defines as a failed exclusive. An exclusive write
that the region table refuses answers SLVERR and is logged like any refused write. Software must use
counters and queues for synchronisation.

A read burst returns one R beat per beat with its own RRESP. A write burst returns one B response, SLVERR if
any beat failed and OKAY otherwise. Beats of a burst that passed take effect even if another beat failed.

SLVERR means one of: the beat had no matching region or permission, it met a line state that refuses it, a
state change was refused, a full queue refused an enqueue, its read data or the word it modified was uncorrectable, its remote op failed or
timed out, or its memory port transaction failed. Apart from the uncorrectable and timeout cases, a beat
with SLVERR had no effect. A store that meets an uncorrectable word answers SLVERR although its bytes were
merged (see Errors). A remote store that timed out may still land later.

Ordering
--------

- Per ID and channel, responses return in the order the addresses were accepted, as AXI requires. Beats of
  one burst execute in order.
- Bursts are issued in the order of their address handshakes, AR and AW counted together, and a write
  burst goes first when both handshake in one cycle. Every beat of a burst is issued, in burst order,
  before any beat of the next burst, so a write burst whose data has not arrived holds the bursts behind
  it. Two core beats to the same line execute in the order they are issued.
- Beats to different lines, with different IDs or on different channels, execute in a free order.
- A beat that its bank retries holds every younger core beat of that bank, whatever its line, until it
  executes. Beats to other banks go on while the bank's core queue (two beats) has room, and then the
  core port stops issuing until that queue has room again.
- A store answers B only after it took effect in its bank, at the memory port (BRESP received) or, for a
  remote store, at its destination (ACK received). A later read therefore sees it.

The core port keeps one remote op per line in flight. A remote op that has had no reply for
``REMOTE_TIMEOUT`` cycles (never, if the register is 0) completes with SLVERR and is logged. The register's
current value counts, also for an op already waiting, so an op that has waited at least a newly written value
completes at once. Its reply, if it comes, is dropped and logged as a stale reply. From then on, the order of that line's remote ops is no longer
guaranteed: a later remote op to the line may take effect before the timed-out one.

Remote ops in flight are tracked by four line guards, the lowest free one taken first, each with 32
generations. A generation whose op timed out stays out of use until its reply comes. A remote op whose guard
has all 32 generations held that way answers SLVERR at once, sends nothing and is logged as a local access
error at the beat's address.

Remote ops
----------

A read beat becomes a READ of the beat's bytes with the core flag set; its RDATA completes the beat. A write
beat becomes a WRITE of the bytes from its first to its last strobe with the core flag set; its ACK
completes the beat. A write beat whose strobes are not one contiguous run answers SLVERR, sends nothing and is logged as a local
access error at the beat's address.
A failure reply completes the beat with SLVERR.

Memory beats (cache build)
--------------------------

Each bank owns two of the 16 MSHRs and one of the eight write-back lines, so every miss of a line is handled
by its own bank's share. A cacheable core beat is decided in its bank by what its line finds:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Line finds
     - Outcome
   * - a CLEAN or DIRTY way with its tag
     - served in the bank; a store makes the line DIRTY
   * - an open MSHR of its bank holding the line
     - a store merges its bytes into the MSHR's 64-byte line buffer and answers OKAY at once; a load waits in
       the MSHR. A store is retried instead while a load of that line waits in the MSHR.
   * - no way and no MSHR
     - a free MSHR of the bank is taken together with a victim way, and the store merges or the load waits as
       above. With no free MSHR of the bank or no eligible victim, the beat is retried.
   * - an EVICTING way with its tag and no open MSHR, or an MSHR of the line that is closed or serves a
       non-cacheable beat
     - retried

A retried beat keeps its place among the core's beats and holds the younger beats of its bank (see
Ordering).

The victim is chosen among the ways of the set that are INVALID, CLEAN, or DIRTY while the bank's write-back
line is free, and are not blocked by a running reconfiguration of that set. The lowest-numbered INVALID way
is taken first, otherwise the choice of the set's tree pseudo-LRU among the eligible ways. The tree is
walked from its root, and a node whose pointed-to subtree holds no eligible way turns to the other. Locked
and EVICTING ways are never victims. Every hit, victim choice and fill makes its way the most recently used. The victim
becomes EVICTING when it is chosen and stays reserved until its fill. It keeps its old tag when it was CLEAN
or DIRTY, so beats to the old line are retried until then, and it takes the new line's tag when it was
INVALID.

A DIRTY victim is copied out right after it is chosen, in two row reads into the bank's write-back line,
and written to memory as one two-beat burst with all strobes, except the eight strobes of each word that
the copy-out found uncorrectable. Memory keeps its older copy of such a word, and every other byte of the
line is written. The line stays in the write-back line until its write response arrives.

The MSHR reads its line as one two-beat burst. Memory data lands in the line buffer only under bytes that no
store has written. When the burst is complete and a DIRTY victim has been copied out, the MSHR closes. A
beat decided in its bank before the close merges or waits as above, and the fill or the answer carries it.
A beat decided after the close is retried until the fill, and then hits. Every load waiting in the MSHR is
answered from the buffer, in a free order among them, and two fill ops write the rows into the victim way,
row 0 first. Only the fill of row 1 changes the line's state, to CLEAN, or DIRTY when a store merged, so no
beat hits the line before both rows are written. The MSHR is free again when the fill is done and every
waiting load has been answered.

The fill of row 1 writes the whole tag entry of the victim way, with the MSHR's tag and good check bits.
When that entry has turned uncorrectable while the refill was out, the fill therefore writes it good and
installs the line with every store that merged, and waiting loads are answered as above. Each fill op that
meets the bad entry logs ECC_UNCORRECTED at the line's address with the miss unit as source, unless it
takes the entry from the tag write of the op just ahead of it in the bank. Until the fill, other beats
that meet the entry fail as the Errors section says. An entry that turns uncorrectable after the fill of
row 1 is the bad entry of an installed line.

On one line this gives:

- a waiting load returns the bytes of the stores that merged before it, and memory data elsewhere;
- a store younger than a waiting load is retried until the fill and then hits, so the load never returns
  its bytes;
- stores that merge in order leave the younger bytes in the line;
- the refill read of a line, and a non-cacheable beat to it, wait while the bank's write-back line holds that
  line without its write response.

A refill that gets SLVERR or DECERR on any beat answers SLVERR to every load waiting in the MSHR, installs
nothing (the fill of row 1 makes the victim way INVALID after its copy-out, under a good entry) and is
logged. Stores that merged into that MSHR were answered OKAY already, so their bytes are written to memory:
once the MSHR has closed, it sends one two-beat write of the line with ID 8+b whose strobes are exactly the
bytes the stores wrote, and it stays busy until that write's response, so the line is not read again before
its stores are in memory. That write waits while another write with ID 8+b is outstanding, and it is logged
when its response is an error, in which case the stored bytes are lost. A load of the line after the failed
refill misses and refills again. A write-back that gets an error response is logged, and its data is lost.

A non-cacheable DRAM beat also passes its line's bank, which gives it a free MSHR of that bank. It becomes one
single-beat transaction of 32 bytes at the row address: a load reads the row and returns it, a store writes
its own strobes. The beat is retried while any MSHR of the bank holds its line or none is free, and a store
is retried while another non-cacheable store of the bank is outstanding. A store's write also waits while
the write of a failed refill of the bank is outstanding. A load answers when its R beat arrives and a store
when its B arrives, with SLVERR when the response was not OKAY (logged). Loads that waited and non-cacheable
beats are answered through the core port's reorder buffer, so the AXI order per ID holds.

These answers share one return path with the completions of remote ops, and a completion goes first. The
core port has at most four remote ops in flight, and once an answer of the miss unit has been refused it
issues no remote op until that answer is taken. A miss unit answer is therefore refused in at most four
cycles in a row. A remote beat that reaches issue while an answer waits is held there, with the beats
behind it.


Line states
===========

Every line has a 3-bit state in its tag entry. States with bit 2 set are locked: compare and replacement
skip them, and the 24 tag bits (26 at the layout size) hold metadata.

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

   * - State
     - Code
     - Meaning
   * - INVALID
     - 0
     - cache line holding nothing
   * - CLEAN
     - 1
     - cache line equal to memory
   * - DIRTY
     - 2
     - cache line newer than memory
   * - EVICTING
     - 3
     - victim way reserved for a refill, its old line being copied out; core beats matching its tag wait
   * - SCRATCHPAD
     - 4
     - plain data, metadata zero
   * - COMMAND
     - 5
     - command buffer
   * - COUNTER
     - 6
     - counter with notifications
   * - QUEUE
     - 7
     - queue descriptor

Metadata of locked lines, as read at the control alias:

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - State
     - Bits
     - Field
   * - COMMAND
     - [3:0]
     - flag i set when argument word i has been written since the last fire
   * - COUNTER
     - [5:0]
     - counter slot
   * - COUNTER
     - [6]
     - sticky error: a failure acknowledgment, or an RDATA that credited nothing, was aimed at this counter
   * - QUEUE
     - [8:0]
     - head entry
   * - QUEUE
     - [19:9]
     - count, signed: items waiting when positive, parked reads when negative
   * - QUEUE
     - [22:20]
     - size code, entries = 2^(code+3)

All other metadata bits read zero.

Control alias
-------------

Only the local core reaches the control alias of its own window. Every alias beat must be an 8-byte beat
(AxSIZE 3) at an 8-byte aligned address, at any of the line's eight words. A load answers the word
{zero[63:27], state[26:24], metadata[23:0]} at full size ({zero[63:29], state[28:26], metadata[25:0]} at the
layout size). A store must write all eight bytes of its word; the control word written is:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [2:0]
     - new state
   * - [5:3]
     - queue size code, used when the new state is QUEUE
   * - [63:6]
     - ignored

Any alias access to a line that is not locked, an alias beat of another size or alignment, a store that
does not strobe exactly one whole 8-byte word, and a store naming a state below 4 answer SLVERR and change
nothing. Otherwise the store
changes the line's state from any locked state to any locked state:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - New state
     - Effect
   * - SCRATCHPAD
     - both rows are zeroed, metadata zero; also when the line already was SCRATCHPAD
   * - COMMAND
     - the four flags clear; data kept; also when the line already was COMMAND
   * - COUNTER
     - a free counter slot is taken and the sticky error cleared; data kept. With no free slot the store
       answers SLVERR, nothing changes, and the exhaustion is logged. A store that loses the slot to a claim
       of another bank in the same cycle while slots are still free waits and is retried. A line that
       already is COUNTER keeps its slot, and the store answers OKAY and changes nothing.
   * - QUEUE
     - head and count are set to 0 and the size code recorded; data kept. Refused with SLVERR unless the
       size code is at most 6 and the descriptor line and its whole body lie inside the
       descriptor's region.
       A line that already is QUEUE is set up again the same way, and its waiting items and parked reads
       are forgotten.

A QUEUE line leaves QUEUE only while no read is parked (count 0 or above). A store that names another
state while the count is negative answers SLVERR and changes nothing, because a parked read is a finished
request that only the queue can answer. Software first matches the parked reads with enqueues, or sets
the queue up again. With no read parked, a store that leaves QUEUE forgets the waiting items, and their body
entries stay as plain data. The reconfiguration walk treats a QUEUE line with parked reads like a busy
counter: its op is refused and retried until no read is parked.

A queue op leaves work behind it in the queue's tile: the body write of an enqueue or a parked read, and
the row read of a delivery. A store that leaves QUEUE or sets the queue up again waits, and is retried,
while such work of an earlier op on the line is still to be done. Once it answers, every earlier body
write is in the body and every earlier delivery has read its entry, so neither meets the data that the
core or a new queue puts there next. The walk's op on such a line is refused and retried the same way.
Work can wait behind a delivery that the reply output holds, so the store waits as long as the output
is held.

A line that leaves COUNTER frees its slot. While the slot has pending fires, a notification drain in
progress, or an add that has not finished its zero test, the store waits (it is retried until the slot is
idle) and then takes effect.


Event lines
===========

Scratchpad
----------

A SCRATCHPAD line is plain memory. Core and network reads and writes see the bytes as stored.

Command buffer
--------------

Row 0 of a COMMAND line holds four 64-bit arguments. Row 1 is plain data.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Word
     - Argument
     - Contents
   * - 0
     - size
     - bytes to move in [31:0]; [63:32] zero
   * - 1
     - source
     - 40-bit address in [39:0]; [63:40] zero
   * - 2
     - destination
     - 40-bit address in [39:0]; [63:40] zero
   * - 3
     - ack
     - address of the counter line that receives the acknowledgments in [39:0], or 0 for none; [63:40] zero

A core store writes its bytes. An argument word whose eight bytes are all written by one beat sets its flag;
a partial write changes the bytes and not the flag. The beat that sets the last of the four flags fires the
command. The four words as they are after that beat are captured with the line's owner domain, handed to a
transfer slot, and the flags clear in the same step. Arguments may be stored in any order, and one 32-byte
beat may store all four. A store to an argument after the fire starts the next command and does not fire.
The captured command is not affected by later stores.

A firing beat needs a free transfer slot. When none is free it waits and is retried until one frees, and the
line's later beats wait behind it.

Reads of a command line return the stored words. Packets that write a command line fail.

Counter
-------

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Row, word
     - Name
     - Store rule
   * - 0, 0
     - value
     - the 64-bit signed value; a store adds the stored word to it, two's complement
   * - 0, 1
     - set
     - a store writes its bytes into both the set word and the value word, and never fires
   * - 0, 2
     - notification word
     - plain data, sent by every notification
   * - 0, 3
     - status
     - plain data kept for software; the live state is at the control alias
   * - 1, 0..3
     - notification addresses
     - plain data; a nonzero word is a 40-bit address that receives the notification word

A store to the value word must write all its eight bytes, else it answers SLVERR and changes nothing. A beat
that writes both the value word and the set word answers SLVERR and changes nothing. A beat may write the
value word together with words 2 and 3 (the add and the plain writes both happen).

An acknowledgment adds its byte count to the value. A failure acknowledgment adds nothing and sets the sticky
error bit.

A counter fires when an update takes its value from nonzero to zero. Each such update fires exactly once,
and no other update fires. A fire increments the pending count of the counter's slot and never waits. The
pending count saturates at 63; a fire that would overflow it is lost and logged.

While a slot has pending fires the tile drains them one at a time: for each fire it reads the counter's
notification word and four notification addresses as they are at that time, and sends the notification word
as an 8-byte WRITE, with no acknowledgment and the line owner's domain, to each nonzero address. An address
that fails the local check is skipped and logged as a refused command. A notification that its target
discards because the target is in reset is not sent again.

Queue
-----

A QUEUE line is a descriptor. Its body is a ring of 2^(code+3) 8-byte entries (8 to 512, 64 bytes to 4 KiB)
held in the lines that follow the descriptor in the address space, starting at the descriptor address plus
64. Entry e is at descriptor address + 64 + 8e. The body lines must stay SCRATCHPAD lines while the queue
exists, and software must not access them then. The queue reads and writes them as plain data.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Row, word
     - Name
     - Rule
   * - 0, 0
     - enqueue
     - an 8-byte write of an item
   * - 0, 1
     - dequeue
     - an 8-byte write of a response address
   * - 0, 2
     - failure value
     - plain data, delivered to a dequeue that finds the body full of parked reads
   * - 0, 3
     - status
     - plain data kept for software
   * - 1
     - 
     - plain data

A write that touches the enqueue or dequeue word must write exactly the eight bytes of one of them and no
other byte of row 0, else it answers SLVERR (core) or fails (packet) and changes nothing. They do not store
their data in the descriptor. Reads return the stored words. With N entries, head h and count c:

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Op
     - Count
     - Outcome
   * - enqueue item x
     - 0 <= c < N
     - x is stored at entry (h + c) mod N, c becomes c + 1
   * - enqueue item x
     - c < 0
     - the parked read at entry h receives x; h becomes (h + 1) mod N, c becomes c + 1
   * - enqueue item x
     - c = N
     - full: the core store answers SLVERR, a packet gets a failure ACK; nothing changes
   * - dequeue to address r
     - c > 0
     - the item at entry h is delivered to r; h becomes (h + 1) mod N, c becomes c - 1
   * - dequeue to address r
     - -N < c <= 0
     - the read parks at entry (h - c) mod N, c becomes c - 1
   * - dequeue to address r
     - c = -N
     - full of parked reads: the failure value, word 2 as the dequeue finds it, is delivered to r; a core
       dequeue answers OKAY; nothing changes

A response address must lie in a tile window. Its bits [2:0] are ignored, so a delivery fills one aligned
8-byte word. A dequeue whose response address lies outside the tile windows answers SLVERR (core) or fails
(packet) and changes nothing. A parked entry holds the response address in [39:0], the incarnation to reply
with in [47:40] and the domain in [51:48], and its bits [63:52] are zero. A delivery is an 8-byte RDATA reply
to the response address, with no acknowledgment, carrying the dequeue's domain and incarnation (for a parked
read, the ones stored with it). The domain of a local core dequeue is the owner of the queue's region, and
that of a packet is its header's. The delivery of the failure value is a failure reply: it has the failure
flag set and the error flag clear, and its data lands like any delivery, so software finds the failure value
it chose at the response address. Queues therefore match items and reads in FIFO order on both sides.

An enqueue is answered by an ACK to its ack address when it has one (8 bytes, or a failure ACK when the
queue is full) and, when it meets a parked read, also by the delivery to that read. A dequeue is answered by
exactly one reply, the item or the failure value at its response address, and a remote core dequeue also by
the ACK to its core (below). A dequeue carries no ack address. A dequeue packet with a nonzero ack address
breaks the line rule: it changes nothing and gets a failure ACK as an access error.

A remote core may enqueue and dequeue. Its store is a WRITE with the core flag set, and the core's ACK
completes it as for any remote store. An enqueue answers SLVERR when the queue is full. A dequeue gets its
ACK once it has parked, delivered or met a queue full of parked reads, and its delivery goes to the
response address as above. A remote core dequeue whose response address lies outside the tile windows gets
a failure ACK (SLVERR) and changes nothing.

The core store or packet that carries an enqueue or dequeue takes effect in the descriptor's bank, in the
order of the line's ops. Its delivery follows from the queue's tile later. Deliveries caused by ops on one
queue leave that tile in the order of those ops, and the network may reorder them like any replies.

A body row that holds an uncorrectable word is reported by its bank. An item read from such a row is
delivered with its data flit poisoned. A parked read whose entry cannot be read has no address to answer, so
its delivery is lost. An item or parked read that a dequeue or enqueue matched is then used up either way.

A dequeue is stamped with the incarnation of its response address's tile, so its delivery is dropped as
stale if that tile was reset after the stamp was taken. The stamp is taken from an incarnation table, and
the own ``INCARNATION`` stands for the table's own entry:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Dequeue
     - Stamp
   * - local core
     - the queue's tile's table entry for the response tile
   * - packet, response on its source tile
     - the header's, which is the source tile's own ``INCARNATION``
   * - packet, response on another tile
     - the queue's tile's table entry for the response tile

A packet's stamp suits a reply to its source tile only: a remote core dequeue's header carries the stamp
for its ACK, and a WRITE without an ack address carries its source tile's stamp because the sender cannot
tell that it lands on a dequeue word. The queue's tile therefore stamps every delivery that goes elsewhere,
and software that names a third tile in a dequeue keeps the queue's tile's table entry for that tile
current.

A stamp that the queue's tile takes is read as the dequeue issues, before it takes effect. The core port
reads the table entry in the cycle before a local core dequeue leaves for its bank, and the network input
reads it when a dequeue packet takes its follow-on entry, before its write issues. The dequeue carries the
stamp to its delivery, or to its parked entry, and nothing reads the table for it later. A delivery that
waits at a held reply output is therefore dropped as stale when its response tile was reset after the
dequeue issued, even when the table was refreshed before the delivery was sent, and a dequeue that issues
after the refresh lands.


Network
=======

Link and credits
----------------

Each class has its own credit count on each side. The sender may send a flit of class c only while it holds a
credit of class c, and the flit uses that credit. The receiver returns one credit on its credit output for
each input buffer slot it frees. The tile's input buffer holds eight flits per class. Classes are
independent: a full request buffer never blocks replies.

Flits of one packet are sent in order and, within their class, are not interleaved with flits of another
packet. Flits of the two classes may alternate, and a packet's flits may have idle cycles between them.

A packet is a head flit with the header, followed for WRITE and RDATA by one to eight data flits. READ and
ACK are one flit with head and tail both set. A failure RDATA carries either no data flit or exactly the
number its length and target call for.

Data flits carry the payload aligned to the packet's target address: flit k holds the 32-byte aligned row
at floor(target / 32) + k, byte lane i for address bit [4:0] = i. The payload covers the bytes from target to
target + length; other lanes are ignored. The number of data flits follows from the target's lane and the
length. No packet crosses a 256-byte boundary of its target address (for a READ, neither of its target nor
of its return address).

A tile never sends a packet to itself on the link: packets for the own tile loop back inside the tile and are
received with the same rules as any other.

The tile returns its first credits when its initialisation walk ends, eight per class, one per cycle. The
network must not send a flit to a tile before it holds a credit from it, so these first credits also tell the
network that the walk is over. Packets the network holds for a tile that goes into reset, or that arrive
while it is in reset or in its walk, are discarded whole. A packet cut by the sender's reset right after its
head becomes a head and a poisoned tail. Its flit count then does not match its length, and the receiver
treats it as a poisoned packet (logged POISON, failure ACK for a WRITE), not as a malformed one.

Header
------

The head flit's data holds the header (``noc_header_t``). Fields an opcode does not use are sent as zero and
ignored.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - dest_tile
     - [6:0]
     - receiving tile
   * - source_tile
     - [13:7]
     - sending tile
   * - opcode
     - [16:14]
     - 0 WRITE, 1 READ, 2 ACK, 3 RDATA; others malformed
   * - length
     - [25:17]
     - payload bytes minus one (1 to 256 bytes); for an ACK, the bytes credited minus one
   * - domain
     - [29:26]
     - protection domain of the access
   * - target
     - [69:30]
     - address written or read (ACK: the ack address)
   * - ack_addr
     - [109:70]
     - counter to acknowledge (WRITE: on any tile; READ and RDATA: on the tile of the return address), 0 for
       none
   * - return_addr
     - [149:110]
     - READ: where the RDATA goes
   * - core_tag
     - [157:150]
     - core remote op tag, echoed by its reply
   * - incarnation
     - [165:158]
     - incarnation of the tile that receives the reply, echoed by the reply
   * - flags.core
     - [166]
     - request from or reply to a core remote op
   * - flags.error
     - [167]
     - reply: the request failed through an error (access, ECC, poison, malformed target)
   * - flags.failure
     - [168]
     - reply: the request was not carried out (an error, or a full queue)
   * - pad
     - [255:169]
     - zero

A target in a tile window must lie in dest_tile's window, except in a reply to a core remote op, whose target
only places the byte lanes (an RDATA echoes its READ's target, in the sender's window). A nonzero ack address
must lie in a tile window.

Opcodes and classes
-------------------

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Opcode
     - Class
     - Receiver's action
   * - WRITE
     - request
     - write the payload to target under the line rules; then, if flags.core is set, send an ACK to
       source_tile with the core tag and target 0; else if ack_addr is nonzero, send an ACK to ack_addr. The
       ACK carries the WRITE's length, a failure ACK included.
   * - READ
     - request
     - read length bytes at target; if flags.core is set, send them as RDATA to source_tile with the core
       tag, the READ's target as target and ack address 0; else send them to return_addr with this READ's
       ack_addr
   * - ACK
     - reply
     - core flag: complete the core remote store; else add length + 1 to the counter at target (its offset
       bits [5:0] are ignored); a failure ACK adds nothing and sets the counter's sticky error
   * - RDATA
     - reply
     - core flag: complete the core remote load (SLVERR if the RDATA is a failure or poisoned); else write
       the payload to target, then add length + 1 to the counter at ack_addr if nonzero. An RDATA that
       credits nothing (a failure, poison, an error in any of its rows, or a target it may not land on)
       still adds zero to a valid ack counter and sets its sticky error. A failure RDATA writes only the
       data flits it carries (a queue's failure delivery carries them, an error reply none).

Replies echo the request's domain, core tag and incarnation, and a failure RDATA keeps the request's length. A request's reply goes to exactly one tile: the
source tile for a core op, else the ack tile of a WRITE (none if the ack address is 0) or the return tile of
a READ. Every failure reply to a request that failed through an error has both flags.error and
flags.failure set. Only a full queue's failure ACK and failure delivery have flags.failure alone.

The classes make the network free of deadlock with bounded buffers:

- Replies always sink. Handling a reply never waits on a network output.
- A reply lands only on a SCRATCHPAD or COUNTER line (an ACK only on a COUNTER line) in a region whose
  remote write permission the reply's domain holds. Anything else, such as an RDATA to a queue or command
  word, is dropped, logged, and credits nothing, so a reply never causes another packet.
- A request may wait only for reply-class output and follow-on space. Before it issues the request's bank
  ops, NI-in reserves a reply slot for a READ or any request that will be acknowledged, and a follow-on
  entry for any write to a queue word, whether or not that write will match a parked read.
- The tile's request-class output carries WRITEs and READs of transfers, notifications and core remote ops.
  Its reply-class output carries ACKs, RDATAs and queue deliveries.
- A parked queue read is a finished request. The later match sends a reply.

These rules, and the incarnation rules below, were model-checked before the network interface was built.
The protocol models note describes the two models, what they leave out, and the counterexample behind each
rule that came out of them.

Incarnation
-----------

Each tile has an incarnation (``INCARNATION``) that software advances after resetting the tile, and a table
of 128 entries (``INC_TABLE_*``) with the incarnation software believes every tile has. A request is stamped
with the incarnation of the tile that will receive its reply: the own ``INCARNATION`` when that tile is the
sender itself, else the sender's table entry for it. A request that expects no reply (a notification, or a
WRITE without an ack address) carries its source tile's stamp. Replies carry the
stamp of the request they answer. A queue delivery carries its dequeue's stamp, which a parked read keeps
in its entry, and the Queue section says where a dequeue's stamp is taken. A transfer's packet reads the
table when it is scheduled, except that a DRAM-source transfer to another tile (cache build) takes one
stamp for all its packets.

A tile that receives a reply compares its incarnation with its ``INCARNATION`` and drops and logs the reply
as stale when they differ. A stale reply touches nothing: no row is written and no counter is added to or
marked. A core remote op's reply also carries a generation in its core tag, so a reply that arrives after
its op timed out is dropped and logged as stale. Replies to core remote ops skip the region check but not
the stale check.

Receiving errors
----------------

A packet's header is checked at its head flit, and its target (and an RDATA's ack address) is looked up in
the region table then, once for the whole packet. A reconfiguration walk waits until the rows of the packets
looked up before its entry was removed have been answered (see Reconfiguration and maintenance). Network-side errors never
stop the input: the packet is always consumed to its tail. Within an open packet a flit with the head bit set is data. A flit without
the head bit where a head is expected is drained up to its tail and logged as malformed once.

- Malformed: an unknown opcode, an opcode in the wrong class, dest_tile not this tile, a length over 256
  bytes, a payload that crosses a 256-byte boundary, a target outside dest_tile's window (core replies excepted), a nonzero ack
  address outside a tile window, a non-core READ whose return address is not in a tile window or whose ack
  address is on another tile than its return address, or a failure RDATA whose data flit count is neither
  zero nor the count its length calls for. The packet is drained, dropped, logged, and answered by nothing.
- Flit count: data flits are written only while their count and tail bits agree with the length. A packet
  whose tail comes early or late gets no reply and is logged as malformed, unless one of its flits is
  poisoned. It is then a poisoned packet, so a packet cut by a sender's reset and closed by the network
  gets a failure ACK.
- Poison: a packet whose head flit is poisoned is dropped with no reply. A poisoned data flit is not
  written; the other flits of the packet may land. The destination bytes of a poisoned packet are
  therefore unspecified. A poisoned WRITE gets a failure ACK and a poisoned RDATA credits nothing. Logged
  as poison.
- A request that is denied, meets no region, writes a command line, targets a control alias address, or
  breaks a line rule writes nothing in that row and gets a failure reply; a READ gets a failure RDATA with
  no data. An error in any row makes the reply a failure. A WRITE that spans several rows may have landed
  in the rows that passed. Logged as a remote access error. A reply that targets a control alias address
  is dropped and logged as a dropped reply.
- A WRITE that meets an uncorrectable word it does not fully rewrite gets a failure ACK, and the bank logs
  the error. A READ whose source row holds an uncorrectable word sends with poison set exactly the flits
  that hold bytes of that row.

Each packet makes at most one error report. When several errors meet in one packet, the class reported is
the first of malformed, poison, access error (remote access or dropped reply), and a bad ack address of an
RDATA (logged as a dropped reply with the ack address). Uncorrectable words are reported by the bank.

A memory tile is a node of the memory system on the network, outside this block. It serves READ and WRITE
packets whose targets lie in DRAM space from its DRAM with the packet formats above: a READ is answered with
RDATA to its return address, and a WRITE with an ACK to its ack address once the data is written. The
rate of a DRAM stream through a memory tile is the memory tile's, so the DRAM figure holds for the cache
build's memory port only. A tile of either build that receives a request for DRAM space answers it as a
denied access (an access error with a failure reply), and drops and logs a reply for DRAM space.


Transfers
=========

A fired command becomes a transfer. Its source, destination and ack addresses are checked first. The
transfer is refused, nothing is sent and a refused command is logged when one of the rules below is broken.
The address logged is that of the first rule broken, in this order:

- size is 0, or a word has bits set above its field (the source address is logged);
- the source fails the read check (source logged), or the destination the write check (destination
  logged), see Permissions and domains. An address in DRAM space passes with a cacheable or non-cacheable
  entry of the owner domain that grants the local permission;
- the ack address is nonzero and not in a tile window; or the source is another tile or (spm build) DRAM,
  the destination is a tile, and a nonzero ack address lies on another tile than the destination; or
  (cache build) the destination is DRAM, or the source is DRAM and the destination lies in the own window,
  and a nonzero ack address is not on the own tile (the ack address is logged);
- the destination is DRAM and the source is DRAM or another tile; or a DRAM source or destination range,
  from its first byte to its last, does not lie inside the region that holds its first byte (a region
  below 1 KiB counts as 1 KiB). The DRAM address is logged, the source when it is in DRAM, else the
  destination.

The checks of tile-window addresses look at the first byte only, as the receiving tile checks every packet.
Notification addresses in DRAM space are refused in both builds.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Source
     - Destination
     - Packets
   * - own window
     - own or another tile
     - WRITEs to the destination tile, each acknowledged to the ack address
   * - own window
     - DRAM
     - cache build: one write burst on the memory port per packet, then the tile adds the packet's bytes to
       the ack counter itself; spm build: WRITEs to the memory tile, acknowledged after its BRESP
   * - another tile
     - own or a third tile
     - READs to the source tile; RDATAs land at the destination and credit the ack counter there
   * - DRAM
     - own tile
     - cache build: read bursts on the memory port, written into the own banks and credited to the ack
       counter by the tile itself; spm build: READs to the memory tile, whose RDATAs credit the ack counter
   * - DRAM
     - another tile
     - cache build: read bursts on the memory port, then WRITEs as for a local source; spm build: READs to
       the memory tile, whose RDATAs credit the ack counter at the destination
   * - DRAM or another tile
     - DRAM
     - refused (DRAM to DRAM and remote to DRAM)

Transfers are byte granular. Packets carry up to 256 bytes and never cross a 256-byte boundary of their
target (or return) address, and a packet of a local source never crosses the end of its source region.
Packets of one transfer and of different transfers may arrive in any order, and every byte is acknowledged
exactly once, so the ack counter of a transfer of size s gains exactly s when all its packets land without
failure. The tile round-robins between active transfers at packet boundaries. A source row with an
uncorrectable word is sent with its flits poisoned.

A packet or remote op whose address lies in DRAM space goes to the tile in ``MEMORY_TILE``, read when the
packet is built. Software changes ``MEMORY_TILE`` only while no DRAM traffic is in flight.

DRAM source in the cache build
------------------------------

The source is read in bursts on the memory port with IDs 16 to 31. The bursts cover the 32-byte rows from
the row of the first byte to the row of the last byte, in order, and each burst ends at a 512-byte boundary
of the source or at the last row, so a burst has 1 to 16 beats (ARSIZE 5, INCR). Up to 16 bursts are in
flight. A burst is asked for only while the tile holds buffer room for all its beats, and read data is
never held up.

A transfer whose destination lies in another tile's window is sent as packets. The packets are those of a
local source of the same size, cut at 256-byte boundaries of the destination only, with the same header
fields (domain, ack address, incarnation of the ack tile). Their data is sent as
soon as its beats have arrived. A transfer with a DRAM source leaves the round robin when its first packet
is due: such transfers are read one after another, in the order they reach that point, and the bursts of
the next one start while the packets of the one before are still leaving. The reader takes two such
transfers at a time, and a further one waits in the round robin without holding up the others. Their
packets take turns with the packets of other transfers at packet boundaries. The slot frees when the last
packet has left.

A read beat answered with an error response poisons the flits of every packet that carries a byte of its
row, so the receiver answers those packets with failure ACKs and credits none of their bytes. Each failed
burst is logged once as a local access error, with the address of its first row and the source
{NI-out, own tile, owner domain}. The transfer goes on with its other packets.

DRAM source to the own tile in the cache build
----------------------------------------------

A transfer with a DRAM source whose destination's first byte lies in the own window never becomes packets.
Its bursts are those of any DRAM source, and their beats are written into the own banks by the network
output as they arrive. Bursts return in any order and each one's rows are written as soon as they are in,
without waiting for earlier bursts. When source and destination agree in address bits [4:0], each source
row is one bank write of its bytes. Otherwise each source row is written as up to two bank writes, one per
destination row that its bytes fall in, so a destination row may be written by two ops from two source
rows, in either order.

Each burst is checked once, after its first read beat has arrived and before its first write, and a
reconfiguration walk waits for a burst checked before its entry was removed (see Reconfiguration and
maintenance). The
destinations of its first and last byte are looked up in the table as it stands then, and a byte is written
only when the lookup of its 1 KiB block found a SCRATCHPAD entry of the owner domain with remote write
permission, and the byte lies in the own window outside the control alias. These are the rules a WRITE
meets at the network input. A write then meets its line as a WRITE packet would: a SCRATCHPAD line takes the
bytes, a COUNTER line applies the counter rules, and a COMMAND line and a line that is not locked refuse
it. Unlike a WRITE packet, which lands in row 1 and in words 2 and 3 of a QUEUE descriptor, a direct write
is refused by every row of a QUEUE descriptor, because the direct path never enqueues or dequeues. A row
that arrived with an error response is not written, and the other rows of its burst are.

Once every write of a burst has been answered by its bank, and the ack address is nonzero, the tile adds the
burst's byte count (the bytes of the transfer in the burst's rows) to the ack counter. The add is checked
and logged as that of a DRAM destination (an own-window scratchpad region of the owner with local write
permission, a line other than COUNTER changes nothing, a failed check is logged as a dropped reply with the
ack address). A burst with a read beat answered with an error, a failed lookup, or a write that its line
refused or that met an uncorrectable word adds nothing and sets the counter's sticky error. So the counter
gains exactly s for a transfer of size s with no failure, and every byte is acknowledged at most once. A
burst logs at most one error per class: a memory error as a local access error with the address of its first
row, a failed lookup or a refused write as a remote access error with the destination of the burst's first
byte, both with the source {NI-out, own tile, owner domain}. Uncorrectable words are reported by the bank.
No POISON entry is made, as no packet exists. The slot frees when the last burst has been asked for, before
its data lands.

Direct writes meet other ops as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - a direct write and a NI-in write, a core store or another transfer's write on one row
     - bank grant order, which is free. Each bank write is atomic on its row, but a row that the direct
       path writes in two ops can take another op between them
   * - a direct write and a core load of its row
     - the load sees the row before or after the write, in bank grant order. A load issued after the core
       has read the counter at zero sees every byte of the bursts whose adds the counter holds, because a
       burst's add follows the bank's answer to each of its writes
   * - a burst's add and an ACK, an add of another burst or a core store on the same counter
     - the order is free. All add, and each step that takes the value from nonzero to zero fires once
   * - a reset of the tile in mid-transfer
     - the walk after the reset makes every line INVALID, destination and counter lines included, and frees
       every counter slot, so neither the bytes nor the adds of the cut transfer are kept. A counter line
       locked again after the reset starts from zeroed rows, and no add of a burst cut by the reset reaches
       it, because the isolator discards the responses of its bursts
   * - a memory error on a burst
     - the failed rows are not written, the others are, and the burst adds nothing and sets the sticky
       error. The transfer goes on with its other bursts
   * - a destination line or region converted while the transfer runs
     - a burst uses the entries its lookups matched after its first beat arrived, so a region unlocked and
       locked again for another owner while the burst's read is open refuses it. A reconfiguration walk
       waits for a burst checked before its entry was removed until the burst's rows are answered (see
       Reconfiguration and maintenance), so such a burst never writes into the lines of the new owner. A
       write that meets the line after a conversion by other means takes the new state's rule. A refused
       write fails its burst, and a write that landed before the conversion stays
   * - the ack counter converted while the transfer runs
     - the add is checked against the table and meets the line as they stand at the add. An add that meets
       a line other than COUNTER changes nothing

DRAM destination in the cache build
-----------------------------------

The packets are cut as for any destination, at 256-byte boundaries of the DRAM address and at the end of
the source region, and each packet becomes one write burst with IDs 16 to 31: AWADDR is the row of its
first byte, AWLEN the number of rows less one, and WSTRB sets exactly the packet's bytes. The write data of
a burst follows its address, and up to 16 bursts are in flight. A beat whose source row holds an
uncorrectable word is written with no strobe.

When a burst's BRESP has arrived and the ack address is nonzero, the tile adds the packet's byte count to
the ack counter as an ACK would. The add is checked like a store of the owner domain to the ack address
(an own-window scratchpad region of that owner with local write permission). An add that meets a line
other than a COUNTER line changes nothing.
A burst that got an error response, or that carried a poisoned beat, adds nothing and sets the counter's
sticky error. An error response is logged as a local access error with the burst's address. An add that
fails the check is dropped and logged as a dropped reply with the ack address. The slot frees once the last
packet has been built, before its data has left and before its BRESP, as for a transfer over the network.

The memory port's isolator discards the responses of bursts cut by a reset of the tile (see Reset of one
tile alone), so after a reset no response of an older burst reaches the tile and no counter add is made for
it.

DRAM in the spm build
---------------------

The spm build has no memory port. A transfer with a DRAM source sends READs to the memory tile, with the
DRAM address as target and the destination as return address, and the memory tile's RDATAs credit the ack
counter on the destination tile as in any remote pull. A transfer with a DRAM destination sends WRITEs to
the memory tile, which acknowledges each one to the ack address after its BRESP. Core loads and stores to
DRAM space are remote ops to the memory tile (see Core port), with the acknowledgment, timeout, stale reply
and incarnation rules of any other tile.


Where requests meet
===================

Every op on a line, from any source, is executed in its bank in one order, and each op is atomic on the row
it touches. A packet of several rows is not atomic against other ops: each of its rows is.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - same-line ops from different sources (core, packets, transfers, refills)
     - executed in bank grant order, which no port controls: the order is free. Each op sees the effects of
       every op executed before it.
   * - core beats on one line
     - executed in the order the core port issued them (see Ordering); a retried beat keeps its place
   * - an ACK and a core store on one counter in the same cycle
     - the order is free. Both add, and the value ends as the sum either way. Each step that takes the value
       from nonzero to zero fires once. When the value was minus the sum of both adds and both are of one
       sign, exactly one fire happens in either order.
   * - enqueue and dequeue on one queue
     - the order is free; each order gives the table's outcome for that order. At c = 0 either order delivers
       the item to the response address and leaves c = 0. At c = N or c = -N the op that comes second may
       succeed where it would have failed alone.
   * - a command argument stored again after its command fired
     - the store sets that argument's flag and starts the next command; the fired command keeps the value
       captured at its fire
   * - a store that would fire a command and no free transfer slot
     - the store waits and is retried; later core beats of its bank wait behind it (see Ordering)
   * - control alias store and ops on the same line
     - grant order; ops before it see the old state, ops after it the new state
   * - leaving QUEUE, or setting it up again, while earlier queue ops of the line have a body write or a
       delivery read still to do
     - the store waits until that work is done (see Control alias)
   * - leaving COUNTER while the counter has pending fires, a drain, or an add in its zero test
     - the store waits until the slot is idle, so every crossing fires and notifies with the line's addresses
   * - counter slot claims from several banks in one cycle
     - one claim succeeds per cycle, and which one is free; the others are retried (see Control alias)
   * - a write of ``INC_TABLE_DATA`` and a dequeue stamped from that entry
     - the dequeue carries the entry as it stood when the dequeue issued (see Queue). The order of a write
       and a dequeue that issues while the write completes is free
   * - a remote op after an earlier one to its line timed out
     - the order of the two is no longer guaranteed; the timeout is logged
   * - reconfiguration or a commit against in-flight ops
     - an op uses the entry it matched. Ops matched before a removal that find their line no longer locked
       fail (SLVERR or failure reply); ops that still find it locked complete normally. A reconfiguration
       walk sends no line op before the writes matched before its removal or start are answered (see
       Reconfiguration and maintenance), so they land in the old owner's lines or are refused. After a
       register commit, ``ART_COMMIT.DRAINING`` reads 1 until the ops matched before it are answered, so
       an op of the old owner lands before software that waited for it writes the lines (see Region table
       fields). Software that writes the lines earlier meets those ops in grant order
   * - a core beat and an EVICTING line
     - the beat waits until the line is replaced, invalidated or cleaned, unless an open MSHR holds the
       beat's line (see Memory beats)
   * - a DRAM transfer and a cached copy of one of its lines (cache build)
     - transfers never look up the cache. A DRAM source is read from memory as it is, without a dirty
       cached copy that has not been cleaned. A DRAM destination is written in memory only, and a cached
       copy of a destination line stays stale until it is invalidated. Software cleans the source range and
       invalidates the destination range by maintenance before it fires the command, and leaves both alone
       until the transfer's bytes are acknowledged.
   * - a direct write of a DRAM transfer to the own tile and other ops
     - see DRAM source to the own tile in the cache build
   * - a core access and a transfer on one line
     - the order is free. On a scratchpad line each row of a packet or burst and each core beat is atomic
       and they run in bank grant order. On a DRAM line a core store is seen by a transfer that reads the
       line only if the store reached memory before the burst read it, and a transfer that writes the line
       and a core store to it reach memory in a free order.
   * - a load waiting for its refill and a younger core store to its line
     - the store waits until the fill, so the load returns the older data
   * - core stores missing one line
     - they merge into the MSHR in the order the core port issued them; the younger bytes win
   * - misses of two lines of one bank
     - each takes an MSHR of the bank; a third is retried until one is free, and the younger core beats of
       the bank wait behind it whatever their line (see Ordering)
   * - a core beat and the close of an MSHR of its line
     - a beat decided before the close merges its bytes or waits, and the fill or the answer includes it; a
       beat decided after it is retried until the fill
   * - a core beat and the fill of its line
     - the line changes state only with the fill of row 1, so a beat retried around the fill reads or
       writes the line after both rows are in
   * - a refill or non-cacheable beat and the write-back of the same line
     - the read waits for the write response, so it returns the written-back data
   * - a reconfiguration block and a victim choice in its sets
     - a blocked way is never chosen; a victim chosen before the block keeps its MSHR until its fill
   * - maintenance by address and a miss or write-back of its line in flight
     - the op is retried while an MSHR of the line's bank holds the line, and while the bank's write-back
       line holds it without its write response. DONE then reflects the line after its fill, and memory
       holds every store that answered before the command started once a clean is DONE
   * - a lock op and core stores to a DIRTY line of its way
     - the lock's write back leaves the line INVALID, later stores miss into other ways, and the retried op
       locks the line, so the walk ends however often the core stores
   * - an unlock op and a line of its way that is not locked
     - the line is left as it is (INVALID, CLEAN, DIRTY or EVICTING) and the op answers okay, so no dirty
       data is lost by an unlock after an aborted lock
   * - a lock or unlock op and an uncorrectable tag entry of a way that an MSHR of the bank holds for its
       refill, or that the bank's write-back line holds
     - the op is refused and retried until the MSHR is free and the write-back line has let the way go. So no
       fill or copy-out meets a rewritten way, and no second miss takes the way while a fill into it is still
       due. The refill's fill of row 1 writes the entry good with the refilled line, merged stores included
       (see Memory beats), and the retried op treats that line by its state, so a lock writes a DIRTY line
       back first. An entry that is still uncorrectable when the way is free is rewritten (SCRATCHPAD for a
       lock, INVALID for an unlock), and the line in the way is dropped with it. Before that rewrite the op is
       refused and retried until the counter slot of the line in that set and way, if any, is idle and freed,
       so a dropped COUNTER line frees its slot as any walk over a COUNTER line does


Reconfiguration and maintenance
===============================

These are cache-build commands started from registers. In the spm build they are refused.

Cache to scratchpad (lock): software writes the shadow entry (kind scratchpad, its way, owner and permissions)
and starts ``RECONF_CONTROL`` with the index. Allocation into that way in the region's sets stops, and the
walk waits until no MSHR targets it. It then issues one maintenance op by set and way for each line of the way
in the region's sets, which makes the line a zeroed SCRATCHPAD line. An op that finds the line EVICTING, a
COUNTER line whose slot is busy, or a QUEUE line with parked reads, is refused and retried until the line is
replaced, the slot idle or no read parked (a COUNTER line's slot is freed). An op that finds the line DIRTY
starts its write back as a clean does (see below) when the bank's write-back line is free, and is refused. The
write back ends with the line INVALID, so a core store cannot make it DIRTY again. The retry finds the line
EVICTING until the copy is made, and then INVALID, which it locks. The allocation block keeps new misses out
of the way, and a refill that had already chosen a line of the way as victim ends before the walk passes it,
so no dirty data is lost. Finally the walk writes the entry it checked at the start back into the shadow and
commits it, so both tables hold that entry. A shadow write to that index while the walk runs does not reach
the commit and is overwritten by it. Accesses to the region fault until the commit.

Scratchpad to cache (unlock): the active entry at the index is removed first (shadow and active become
invalid), so later accesses fault. The walk then issues one op by set and way per line, which makes a locked
line INVALID and leaves any other line as it is. An op on a COUNTER line is refused and retried until its slot
is idle, and then frees the slot. An op on a QUEUE line is refused and retried while reads are parked. When
every line is done, allocation into the way resumes.

A counter line of the region can still fire after the removal, because adds looked up before it are
answered during the wait. The drain of such a fire, and of any fire still pending, looks up a line that no
active entry holds. A drain whose lookup finds no active entry is matched against the entry removed by the
last unlock walk and takes that entry's owner domain and way, so it reads the counter line and sends its
notification as before the removal. Every fire of the region's counter lines therefore notifies, and the
walk, whose op on each COUNTER line waits until the slot is idle, ends after the last of those drains. The
removed entry is matched for drains only, and only until the next walk starts. After an aborted unlock the
region's remaining COUNTER lines keep draining under it, and software that recovers commits the entry again
before it starts another walk.

An access can look a region up once and reach the banks later. A WRITE or RDATA packet at the network
input looks up its target at the head and writes its rows as the data flits arrive, an RDATA or ACK adds to
its counter after it, a direct DRAM burst looks up after its first beat and writes its rows as the later
beats arrive, and a counter add of a DRAM transfer is made after its lookup. A READ packet looks up its
target at the head and reads its rows once it holds a read slot. NI-out reads the rows of a local transfer
source under the lookup made when the packet was scheduled (for the first packet of a transfer alone in
the table, the fire check's lookup), and a drained counter line under the drain's lookup. When the lookup of a local
source packet fails, the transfer ends there: nothing more is sent, COMMAND_REFUSED is logged at the
packet's first source byte, and the ack counter gains only the bytes of the packets already sent. A core
load or store is looked up one cycle before it issues and may wait there for a bank queue, a read slot or
its write data. A row written after its region was unlocked and locked again would land in the new owner's lines,
and a row read then would return them. The walk therefore waits for these accesses before its first line
op:

- The point of the wait is the cycle in which an unlock removes the active entry, or the cycle after a
  lock's start. When accesses left by a walk aborted in its wait, or looked up before a register commit
  while ``ART_COMMIT.DRAINING`` reads 1, are still unanswered, the unlock's removal and the lock's point
  move to the first cycle in which none is (an abort meanwhile makes the unlock remove its entry at once).
  Lookups up to and including the cycle of the removal use the old entry, and later ones fault as usual.
  A register commit made while the walk waits, or between the move and the removal, extends the wait
  to the accesses looked up until ``ART_COMMIT.DRAINING`` would fall for it.
- The walk issues its first line op only once every access whose lookup was made up to and including the
  cycle of the point has been answered by its bank (read, written or refused). A packet counts from its
  lookup until its last row, and for an RDATA its counter add, is answered. A burst counts from its first
  lookup until its last row is answered. A counter add counts from its lookup until its answer. A
  transfer source counts from its lookup until the last row of its packet is answered, and a drained
  counter line until both of its rows are. A core load or store to a scratchpad region counts from its
  lookup until its answer.
- Accesses looked up after the point are not waited for.

The wait lasts as long as those accesses take: a burst waits on its memory for its remaining beats, a
packet on the network for its remaining data flits (and a head on a job entry or a read slot, which the
replies of the packets before it free), a transfer source on row buffer space, which the request network
frees, a core access on its write data or on a read slot, which the core frees by taking its read data,
and each of them on the banks. Nothing the accesses wait on waits for the walk, so the wait ends.
``RECONF_STATUS.BUSY`` stays high during it. An unlock has removed its entry before it waits.

A lock is checked against the shadow entry at the index, an unlock against the active entry. The start is
refused for way 0, while another reconfiguration runs, and for an entry that is invalid, not of kind
scratchpad, or breaks the size, alignment or window rules of a scratchpad entry (see Size and placement
rules). While one of its lines is refused, ``RECONF_STATUS.BUSY`` stays high. Writing ``RECONF_CONTROL.ABORT``
while a walk waits for looked-up accesses or issues its line ops ends it: no new or retried op is sent, the
ops in flight are answered, and then BUSY falls with ABORTED set and DONE clear. An abort in the wait sends
no line op, and the next walk waits for the accesses it left. The entry is left as the abort found it: a lock
commits nothing, so its region keeps faulting, and lines it already made SCRATCHPAD stay locked; an unlock
leaves its entry removed and its remaining lines locked. The allocation block ends with BUSY, which is safe because lines
already locked are never victims. Software recovers by committing the entry and unlocking it: the unlock walk
makes the locked lines INVALID and leaves the cache lines that the lock had not reached, DIRTY ones included,
as they are. An abort at any other time does nothing, and a start clears ABORTED.

Maintenance cleans, invalidates, or cleans and invalidates one line, named by address (the DRAM line of
``MAINT_ADDR``) or by set and way (set from ``MAINT_ADDR`` bits 14:6, or 12:6 at the layout size, way from
``MAINT_CONTROL.WAY``). The command sends one op to the line's bank, which acts on what it finds:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Line found
     - Clean
     - Invalidate
     - Both
   * - not cached (address form), INVALID, locked, or with an uncorrectable tag
     - nothing
     - nothing
     - nothing
   * - CLEAN
     - nothing
     - INVALID
     - INVALID
   * - DIRTY
     - written back, then CLEAN
     - INVALID, data dropped
     - written back, then INVALID
   * - EVICTING
     - retried
     - retried
     - retried

A write back marks the line EVICTING in the op, copies its two rows into the bank's write-back line and
writes them to memory as one burst. Core beats to the line are retried until the copy has been made and the
line is CLEAN or INVALID. A write back also waits (the op is retried) while the bank's write-back line is
busy. ``MAINT_STATUS.DONE`` is set when the write response of the written-back line has arrived, so memory
holds the data, or when the op found nothing to write. A command by address is retried while an MSHR of
the line's bank holds the line (a refill or non-cacheable beat in flight, with any stores merged into it),
and while the bank's write-back line holds the line without its write response. It then acts on the line
as the fill left it, so after a clean memory holds every store that answered before the command started,
and after an invalidate no fill of older data is still to come. Locked lines are never touched by
maintenance.


Errors
======

Outcomes
--------

.. list-table::
   :header-rows: 1
   :widths: 40 38 22

   * - Case
     - Outcome
     - Class logged
   * - data word with one flipped bit met by a read
     - corrected data returned; the RAM keeps the flipped bit until the scrubber or a write rewrites the row,
       so a later read may find it again
     - ECC_CORRECTED
   * - data word with one flipped bit met by a read-modify-write
     - corrected data used; the op's own write stores the corrected row
     - ECC_CORRECTED
   * - tag entry with one flipped bit
     - op uses the corrected entry, which its tag write stores back
     - ECC_CORRECTED
   * - uncorrectable data word in a row that a read reads, whichever bytes it asks for
     - SLVERR for that beat; poison on the sent flits that hold bytes of the row
     - ECC_UNCORRECTED
   * - uncorrectable data word in a read-modify-write (partial store, counter add, command argument)
     - SLVERR (a packet: failure ACK) unless the op rewrites all eight bytes of every such word of the row,
       in which case it is written good and the op answers OKAY. A word not rewritten keeps bad check bits.
       The bytes of a partial store that answers SLVERR are still written.
       A counter add never rewrites the value word: on a bad value word it neither adds nor fires, and the
       plain words stored with it merge like a store. A firing command whose captured row still holds a bad
       word is dropped (flags cleared, nothing sent)
     - ECC_UNCORRECTED
   * - uncorrectable data word in a DIRTY line written back (eviction, clean, lock walk)
     - the word is sent with its eight strobes off, so memory keeps its older copy of those bytes, and every
       other byte of the line is written. The copy-out's row read reports the word at its RAM location
     - ECC_UNCORRECTED
   * - uncorrectable tag entry met by an op
     - the op fails (SLVERR or failure reply) and changes nothing, control alias stores included; only the
       reconfiguration walk, which locks or unlocks the line, a reset, or the fill of row 1 of a refill into
       the way rewrites the entry. The walk waits while a refill or a write-back holds the way (see Where
       requests meet). The fill writes the refilled line into the way under a good entry, with the stores
       merged into it (see Memory beats). A clean or invalidate command leaves the entry alone
     - ECC_UNCORRECTED
   * - data word or tag entry with one flipped bit found by the scrubber
     - rewritten corrected; the line's state, metadata, counter value and pending fires are kept
     - ECC_CORRECTED
   * - uncorrectable data word or tag entry found by the scrubber
     - left uncorrectable, reported once in each pass of the scrubber that finds it
     - ECC_UNCORRECTED
   * - core access with no region, wrong kind, no permission, refused line state, FIXED or illegal burst,
       or a remote store whose strobes are not one run
     - SLVERR, no side effect
     - LOCAL_ACCESS
   * - memory port response other than OKAY
     - SLVERR to the waiting beats, nothing installed; the bytes of stores merged into a failed refill are
       written to memory under their strobes
     - LOCAL_ACCESS
   * - request denied, unmapped, to a command line or a control alias address, or breaking a line rule
     - row not written; failure reply
     - REMOTE_ACCESS
   * - reply to a line other than SCRATCHPAD or COUNTER, to a control alias address, no region, or denied
     - dropped, no bytes credited
     - REPLY_DROPPED
   * - reply with a stale incarnation or a late core reply
     - dropped, no bytes credited
     - STALE_REPLY
   * - poisoned flit received
     - see Receiving errors
     - POISON
   * - malformed packet
     - drained to its tail, dropped, no reply
     - MALFORMED
   * - remote op without reply for ``REMOTE_TIMEOUT`` cycles
     - SLVERR; the line's remote order no longer guaranteed
     - TIMEOUT
   * - no free counter slot for a line entering COUNTER
     - control alias store answers SLVERR
     - SLOTS_EXHAUSTED
   * - fire that would overflow a pending count
     - fire lost
     - FIRE_OVERFLOW
   * - command or notification refused by the transfer checks
     - nothing sent
     - COMMAND_REFUSED

A full queue is not an error and is not logged. A core beat that the region table passes and its line
refuses is logged once by its bank, at the beat's address (the alias address for a control alias store) and
with the source the core port gives its own refusals, whose domain is the access's. The beat's address is
the first byte the beat names, also when its first strobe lies above it, and the access's domain is that in
AxUSER, also when a privileged access reaches a region of another owner. When such an op also meets a tag
error, only the tag error is logged.

Error log
---------

The log keeps, per class, a sticky status bit, a count of errors (saturating at 65,535) and the address and
source of the first error since the status bit was last cleared. The source is {scrub, requester[1:0],
tile[6:0], domain[3:0]}: requester 0 core, 1 network input, 2 network output, 3 miss unit; tile is the
packet's source tile or the own tile; domain is the access's domain. A core remote op's TIMEOUT is logged
with requester 2 (network output), the own tile and the access's domain. A memory port error (refill, write
back, non-cacheable beat) is logged with requester 3, the own tile, domain 0 and the address of its line.
The scrub bit is set only by the patrol scrubber, whose reports have every other source bit zero. The address is that of the line for tag
errors and of the access otherwise, except for data errors. A data error is reported by its bank with the
RAM location {way, set, row, word, 3'b0} of the word as its address: word in bits [4:3], row in bit 5, the
set in bits [14:6] ([12:6] at the layout size) and the way above it. ``ERR_FIRST_CLASS`` keeps the class of
the first error logged while no status bit was set.

A bank op makes at most one data error report. When its row holds both kinds, the uncorrectable error is
reported and the correctable one is not, and the word reported is the lowest word of that kind. A read
whose row was forwarded from an op ahead of it reports nothing.

The patrol scrubber reports like a bank op, in the classes ECC_CORRECTED and ECC_UNCORRECTED, with source
0x2000 (the scrub bit alone). Its data errors carry the RAM location as above. A tag entry it finds bad is
reported at the RAM location of the line, {way, set, 6'b0}, and never at the line's address. Its reports also count in
``SCRUB_CORRECTED`` and ``SCRUB_UNCORRECTED``, and raise the error interrupt through ``ERR_STATUS`` and
``ERR_IRQ_ENABLE`` like any other report.

Errors reported in the same cycle are all counted. Which of them is captured as the first, per class and in
``ERR_FIRST_CLASS``, is free.


Registers
=========

The registers are 32 bits at word-aligned offsets. Once the tile has initialised, accesses complete with no
wait state, with two exceptions. A read of ``INC_TABLE_DATA`` may wait a few cycles while the network output
reads the table. In the cache build, an access to a region table register (offsets 0x010 to 0x02c) that
directly follows a write of ``RECONF_CONTROL`` with START set waits one cycle while the reconfiguration unit
reads the table. Writes honour ``apb_pstrb``: bytes whose strobe is clear keep their value. An access to an offset
not listed, or not word aligned, and a write to a read-only register answer PSLVERR and change nothing.
Writes to read-only fields of a read-write register are ignored, and reserved bits read 0. ``apb_pprot`` is
ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x5c4e0100
     - block identification
   * - 0x004
     - TILE
     - RO
     - tile_id_i
     - [6:0] tile number
   * - 0x008
     - STATUS
     - RO
     - see fields
     - [0] INIT_DONE, [1] RECONF_BUSY, [2] SPM_BUILD, [3] RECONF_PRESENT, [4] MAINT_PRESENT
   * - 0x010
     - ART_INDEX
     - RW
     - 0
     - [5:0] entry selected for shadow access and active readback
   * - 0x014
     - ART_BASE_LO
     - RW
     - 0
     - [31:10] shadow base, address bits 31:10
   * - 0x018
     - ART_BASE_HI
     - RW
     - 0
     - [7:0] shadow base, address bits 39:32
   * - 0x01c
     - ART_CONTROL
     - RW
     - 0
     - shadow fields, layout below
   * - 0x020
     - ART_COMMIT
     - RW
     - 0
     - [0] COMMIT (write 1, reads 0), [1] DRAINING (read-only)
   * - 0x024
     - ART_ACTIVE_LO
     - RO
     - 0
     - active entry at ART_INDEX, layout of ART_BASE_LO
   * - 0x028
     - ART_ACTIVE_HI
     - RO
     - 0
     - active entry at ART_INDEX, layout of ART_BASE_HI
   * - 0x02c
     - ART_ACTIVE_CTL
     - RO
     - 0
     - active entry at ART_INDEX, layout of ART_CONTROL
   * - 0x040
     - RECONF_CONTROL
     - RW
     - 0
     - [0] START (write 1, reads 0), [1] UNLOCK, [2] ABORT (write 1, reads 0), [13:8] INDEX
   * - 0x044
     - RECONF_STATUS
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] REFUSED, [3] ABORTED
   * - 0x050
     - MAINT_CONTROL
     - RW
     - 0
     - [0] START (write 1, reads 0), [1] CLEAN, [2] INVALIDATE, [3] SET_WAY, [11:8] WAY
   * - 0x054
     - MAINT_ADDR_LO
     - RW
     - 0
     - [31:0] address bits 31:0; bits 5:0 are ignored, and in the set and way form only the set bits
       (14:6) count
   * - 0x058
     - MAINT_ADDR_HI
     - RW
     - 0
     - [7:0] address bits 39:32
   * - 0x05c
     - MAINT_STATUS
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] REFUSED
   * - 0x060
     - SCRUB_CONTROL
     - RW
     - 0x01000000
     - [0] ENABLE, [31:16] INTERVAL
   * - 0x064
     - SCRUB_PROGRESS
     - RO
     - 0
     - [15:0] ROWS visited in the current pass by all banks together, checked or skipped, [31:16] PASSES
       completed, saturating
   * - 0x068
     - SCRUB_CORRECTED
     - RW
     - 0
     - [15:0] corrected words and entries found by the scrubber, saturating; any write clears it
   * - 0x06c
     - SCRUB_UNCORRECTED
     - RW
     - 0
     - [15:0] uncorrectable words and entries found by the scrubber, saturating; any write clears it
   * - 0x080
     - ERR_STATUS
     - W1C
     - 0
     - [11:0] sticky bit per error class
   * - 0x084
     - ERR_IRQ_ENABLE
     - RW
     - 0
     - [11:0] class enables for the error interrupt
   * - 0x088
     - ERR_FIRST_CLASS
     - RO
     - 0
     - [3:0] CLASS, [31] VALID
   * - 0x0c0
     - INCARNATION
     - RW
     - 0
     - [7:0] this tile's incarnation
   * - 0x0c4
     - INC_TABLE_INDEX
     - RW
     - 0
     - [6:0] tile selected in the incarnation table
   * - 0x0c8
     - INC_TABLE_DATA
     - RW
     - 0
     - [7:0] incarnation table entry at INC_TABLE_INDEX
   * - 0x0cc
     - REMOTE_TIMEOUT
     - RW
     - 0
     - [31:0] cycles without reply before a remote op fails, 0 = never
   * - 0x0d0
     - MEMORY_TILE
     - RW
     - 0
     - [6:0] tile that serves DRAM-space packets for this tile
   * - 0x0e0
     - IRQ_STATUS
     - RO
     - 0
     - [0] ERROR: some bit of ERR_STATUS & ERR_IRQ_ENABLE is set
   * - 0x0e4
     - IRQ_ENABLE
     - RW
     - 0
     - [0] ERROR enable
   * - 0x100 + 16c
     - ERR_COUNT(c)
     - RW
     - 0
     - [15:0] errors of class c, saturating; any write clears it
   * - 0x104 + 16c
     - ERR_ADDR_LO(c)
     - RO
     - 0
     - [31:0] address bits 31:0 of the first error of class c
   * - 0x108 + 16c
     - ERR_ADDR_HI(c)
     - RO
     - 0
     - [7:0] address bits 39:32
   * - 0x10c + 16c
     - ERR_SOURCE(c)
     - RO
     - 0
     - [13] SCRUB, [12:11] requester, [10:4] tile, [3:0] domain

Per-class registers exist for classes 0 to 11 (offsets 0x100 to 0x1bc). STATUS reads INIT_DONE = 1 whenever
an access can complete, RECONF_BUSY while a reconfiguration runs, SPM_BUILD = 1 in the spm build, and
RECONF_PRESENT and MAINT_PRESENT = 1 where the reconfiguration unit and the miss unit are built.

Every register exists in both builds. In the spm build the reconfiguration and maintenance registers read
and write as listed, but every start is refused: ``REFUSED`` is set, ``BUSY`` and ``DONE`` stay 0, and
nothing else changes. ``STATUS`` reads SPM_BUILD = 1, RECONF_PRESENT = 0 and MAINT_PRESENT = 0 there.
``MEMORY_TILE`` is used by the spm build for every DRAM access. The cache build reaches DRAM through its
memory port, and the register only holds its value there.

Region table fields
-------------------

``ART_CONTROL`` and ``ART_ACTIVE_CTL``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - VALID
   * - [2:1]
     - KIND (0 cacheable, 1 scratchpad, 2 non-cacheable, 3 reserved)
   * - [8:3]
     - SIZE_LOG2
   * - [12:9]
     - WAY
   * - [16:13]
     - OWNER
   * - [17]
     - LOCAL_READ
   * - [18]
     - LOCAL_WRITE
   * - [19]
     - REMOTE_READ
   * - [20]
     - REMOTE_WRITE

Writes to ``ART_BASE_LO``, ``ART_BASE_HI`` and ``ART_CONTROL`` change only the shadow entry at ``ART_INDEX``;
reads return it. ``ART_COMMIT.COMMIT`` copies the whole shadow entry at ``ART_INDEX`` into the active table
in one step. A lookup sees the old entry or the new one, never a mix.

``ART_COMMIT.DRAINING`` tells software when the accesses looked up before a commit are answered. The
accesses are those that a reconfiguration walk waits for, each counted from its lookup as listed under
Reconfiguration and maintenance: core loads and stores to scratchpad regions, the rows of WRITE, READ and
RDATA packets and of direct DRAM bursts, the counter adds of ACK and RDATA packets and of DRAM transfers,
transfer sources and drained counter lines. The rules are:

- A read of ``ART_COMMIT`` that returns DRAINING = 0 means that every such access whose lookup was made up
  to and including the cycle in which the last commit before the read took effect has been answered by its
  bank (read, written or refused). The first APB access after the write of ``ART_COMMIT.COMMIT`` already
  sees that commit. A commit of the reconfiguration walk counts like a register commit.
- DRAINING may read 1 for accesses looked up after the commit. The table follows two epochs, so a commit
  made while DRAINING reads 1 first waits for the accesses of the earlier commit, and DRAINING then also
  covers the accesses looked up meanwhile.
- The accesses wait on nothing that waits for software (see Reconfiguration and maintenance), so DRAINING
  falls once they are answered, unless further commits are made meanwhile.
- Cacheable and non-cacheable accesses, core remote ops and queue deliveries of parked reads are not
  covered.

DRAINING reads the same in both builds, and a reconfiguration walk's fence sets it as well, so it may read
1 while a walk waits. Writes to it are ignored.

To hand a scratchpad region to a new owner while the old owner's accesses may be in flight, software:

1. writes the entry with the new owner and permissions into the shadow registers and sets
   ``ART_COMMIT.COMMIT``. Once the commit takes effect (see Lookup), unprivileged lookups of the old owner
   fault with SLVERR or a failure reply and a ``LOCAL_ACCESS`` or ``REMOTE_ACCESS`` log entry;
2. reads ``ART_COMMIT`` until DRAINING is 0. The old owner's accesses that had matched the entry land in
   the lines or are answered meanwhile;
3. zeroes or fills the lines, as the new owner or privileged;
4. tells the new owner that the region is its own.

An entry can also be made invalid in step 1 and committed for the new owner after step 3, which keeps
both owners out while the lines are zeroed.

Reconfiguration and maintenance fields
--------------------------------------

``RECONF_CONTROL.UNLOCK`` selects scratchpad to cache (1) or cache to scratchpad (0), and ``INDEX`` the
region entry. ``MAINT_CONTROL.CLEAN`` and ``INVALIDATE`` select clean, invalidate, or both; a start with
neither is refused. ``SET_WAY`` selects the set and way form, with the set from ``MAINT_ADDR_LO`` and the way
from ``MAINT_CONTROL.WAY``.

In the status registers, ``BUSY`` is set while the command runs, ``DONE`` when it finished, and ``REFUSED``
when it was refused. A start clears DONE and REFUSED, and a reconfiguration start also ABORTED, whether the
start is accepted or refused. A start while BUSY is refused and leaves the running command alone. Its
REFUSED stays set when that command ends, beside DONE or ABORTED, and only the next start clears it. A command is refused
when its unit is not built in this build or release, when another command runs, for a reconfiguration
entry that breaks the rules under Reconfiguration and maintenance, and for a maintenance start with neither
operation.

Error log fields
----------------

A class bit of ``ERR_STATUS`` is set by each error of the class and cleared by writing 1 to it. While it is
set, the class's address and source keep the first error; the next error after the clear is captured.
``ERR_FIRST_CLASS.VALID`` is set, and ``CLASS`` taken, by the first error logged while every bit of
``ERR_STATUS`` is clear. VALID clears when the last set bit of ``ERR_STATUS`` is cleared, and the next error
is captured again.

.. list-table::
   :header-rows: 1

   * - Class
     - Name
   * - 0
     - ECC_CORRECTED
   * - 1
     - ECC_UNCORRECTED
   * - 2
     - LOCAL_ACCESS
   * - 3
     - REMOTE_ACCESS
   * - 4
     - REPLY_DROPPED
   * - 5
     - STALE_REPLY
   * - 6
     - POISON
   * - 7
     - MALFORMED
   * - 8
     - TIMEOUT
   * - 9
     - SLOTS_EXHAUSTED
   * - 10
     - FIRE_OVERFLOW
   * - 11
     - COMMAND_REFUSED


Patrol scrubber fields
----------------------

Every bank has a scrubber that checks one data row at a time, in the order {set, way, row}, through the
bank pipeline. It normally takes a cycle in which no request waits for its bank, and it needs no output
space. A scrubber that asks for a slot is granted one within 67 cycles in which its bank is ready and has
room in its output FIFO, even while requests wait for that bank without a break. A check that waits that
long may delay waiting requests by up to seven such cycles, at most once in 64 of them. A check rereads
the row after every write ahead of it, so it never writes back data older than a write in flight. A row is
checked only when its line is valid (any state but INVALID) and its tag entry is good. A way that was
INVALID when a miss took it is EVICTING under the new tag until its refill ends. Its rows are not checked
in that time, because they hold stale data until the refill writes them. The check of row 0
of a line also judges the line's tag entry. A correctable word is written back corrected, and a
correctable entry is written back with the rest of its set, which also corrects any other correctable
entry of the set without a report of its own. An uncorrectable word or entry stays uncorrectable: the
scrubber rewrites it only together with a correctable one, and then with check bits that still fail.

``SCRUB_CONTROL.ENABLE`` starts and stops the scrubbers. After each check a bank waits ``INTERVAL``
cycles before it asks for the next slot, so its checks are at least INTERVAL + 1 cycles apart (0 asks in
every cycle). After reset the scrubbers are off and the interval is 256, the interval at which the bank
throughput figure is measured. A bank that has checked
its last row waits for the other banks, and all of them start the next pass together, which increments
``SCRUB_PROGRESS.PASSES`` and clears ``ROWS``. Stopping and restarting the scrubbers continues the pass.
A pass visits every row of a bank, 2,048 per bank (512 at the layout size).


Figures
=======

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Figure
     - Value
   * - core-port hit
     - 6 cycles from the AR handshake to RVALID, for a single-beat read of a hitting or scratchpad line in an
       idle tile
   * - bank throughput
     - core, network input and network output each offer one 32-byte scratchpad access per cycle to random
       banks for 50,000 cycles; together they complete at least 85% of what they offer
   * - tile-to-tile RDMA
     - a 64 KiB transfer between two tiles over a 20-cycle network sustains at least 28 bytes per cycle, and
       the source counter reaches zero
   * - DRAM to scratchpad
     - a transfer sustains at least 28 bytes per cycle against a 150-cycle AXI memory
   * - remote write latency
     - a 64-byte remote write takes at most 48 cycles over a 4-cycle network, from its last command-buffer
       store to its acknowledgment landing in the source counter
   * - clock
     - 360 MHz in ASAP7, shared with the network

The acknowledgment landing in the counter is not visible at the ports. At the ports we take the cycle of
the first core read of the source counter that returns zero, with such reads issued every two cycles, and
count from the AW handshake of the last argument store. The figure seen this way is at most two cycles late.

The RDMA figure is 64 KiB divided by the cycles from the first data flit of the source tile's first WRITE
to the last flit of its last WRITE, both taken as they leave the source tile on the network. The DRAM
figure is 64 KiB divided by the cycles from the first R beat of a DRAM transfer burst to the last one at
the memory port, so the first burst's memory latency is not in it. For the DRAM transfer we also report
64 KiB divided by the cycles from the firing store to the first read of the counter that returns zero,
which the target does not bound.
