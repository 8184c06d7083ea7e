"""Network output reference model: transfer checks, packet split, notifications and core remote ops."""

from dataclasses import dataclass, field

from dv.model.art import KIND_CACHEABLE, KIND_NONCACHEABLE, KIND_SCRATCHPAD
from dv.net.packet import OP_READ, OP_WRITE, Header, tile_of

MAX_PACKET_BYTES = 256
DMA_BURST_BYTES = 512
ALIAS_BIT = 31
ERR_TIMEOUT = 8
ERR_STALE_REPLY = 5
ERR_COMMAND_REFUSED = 11
ERR_LOCAL_ACCESS = 2
REQUESTER_CORE = 0
REQUESTER_NI_OUT = 2
GENERATIONS = 32  # per guard, in the core tag's low five bits


def err_source(tile, domain, requester=REQUESTER_NI_OUT):
    return (requester << 11) | (tile << 4) | domain


@dataclass
class Expected:
    """One packet the model expects, with its payload for WRITEs."""

    header: Header
    payload: bytes = b""
    source: int = None  # first source byte of a WRITE read from the banks


@dataclass
class TransferResult:
    refused: bool
    refused_addr: int = 0
    packets: list = field(default_factory=list)
    stopped: bool = False  # a later packet's source failed its check
    bursts: list = field(default_factory=list)  # DRAM read bursts (address, rows) of a DRAM source


class NiOutModel:
    """What one tile's network output sends, from the specification."""

    def __init__(self, tile, regions, spm=False, memory_tile=0):
        self.tile = tile
        self.spm = spm
        self.memory_tile = memory_tile
        self.regions = regions  # list of dv.model.art.Region, lowest index wins
        self.removed = None  # entry removed by the last unlock, while drains may match it
        self.incarnation = 0
        self.inc_table = [0] * 128

    # REGION CHECKS
    def lookup(self, addr):
        for region in self.regions:
            if region.covers(addr):
                return region
        return None

    def drain_lookup(self, line_addr):
        """A drain that finds no active entry takes the entry removed by the last unlock."""
        region = self.lookup(line_addr)
        if region is None and self.removed is not None and self.removed.covers(line_addr):
            return self.removed
        return region

    def allowed(self, addr, domain, write, dram=False):
        """Unprivileged local check of an address with a domain; DRAM space only where a transfer may use it."""
        tile = tile_of(addr)
        if tile is None and not dram:
            return False
        region = self.lookup(addr)
        if region is None or region.owner != domain:
            return False
        if tile is None:
            if region.kind not in (KIND_CACHEABLE, KIND_NONCACHEABLE):
                return False
        elif tile == self.tile:
            if (addr >> ALIAS_BIT) & 1 or region.kind != KIND_SCRATCHPAD:
                return False
        elif region.kind != KIND_NONCACHEABLE:
            return False
        return bool(region.local_write if write else region.local_read)

    def stamp(self, tile):
        return self.incarnation if tile == self.tile else self.inc_table[tile]

    # TRANSFERS
    def transfer(self, size, source, dest, ack, owner, memory=None):
        """Packets of a fired command in send order, or its refusal with the address logged."""
        words = (size, source, dest, ack)
        malformed = size >> 32 or size == 0 or any(word >> 40 for word in words[1:])
        if malformed:
            return TransferResult(True, source & ((1 << 40) - 1))
        if not self.allowed(source, owner, write=False, dram=True):
            return TransferResult(True, source)
        if not self.allowed(dest, owner, write=True, dram=True):
            return TransferResult(True, dest)
        if ack and tile_of(ack) is None:
            return TransferResult(True, ack)
        source_dram = tile_of(source) is None
        dest_dram = tile_of(dest) is None
        source_other = not source_dram and tile_of(source) != self.tile
        remote = source_other or (self.spm and source_dram)
        stream = source_dram and not self.spm
        if remote and ack and not dest_dram and tile_of(ack) != tile_of(dest):
            return TransferResult(True, ack)
        direct = stream and not dest_dram and tile_of(dest) == self.tile
        if not self.spm and (dest_dram or direct) and ack and tile_of(ack) != self.tile:
            return TransferResult(True, ack)
        dram_addr = source if source_dram else dest
        if dest_dram and (source_dram or source_other):
            return TransferResult(True, dram_addr)
        for addr in (source, dest):
            if tile_of(addr) is None:
                shift = max(self.lookup(addr).size_log2, 10)
                if addr >> shift != (addr + size - 1) >> shift:
                    return TransferResult(True, dram_addr)

        packets = []
        done = 0
        while done < size:
            cur_source = source + done
            cur_dest = dest + done
            length = min(size - done, MAX_PACKET_BYTES - cur_dest % MAX_PACKET_BYTES)
            if not remote and not stream:
                # Every packet of a local source is checked again and stays inside its source region.
                if not self.allowed(cur_source, owner, write=False):
                    return TransferResult(False, cur_source, packets, stopped=True)
                shift = max(self.lookup(cur_source).size_log2, 10)
                region_end = ((cur_source >> shift) + 1) << shift
                length = min(length, region_end - cur_source)
            if remote:
                length = min(length, MAX_PACKET_BYTES - cur_source % MAX_PACKET_BYTES)
                header = Header(
                    dest_tile=self.tile_of(cur_source),
                    source_tile=self.tile,
                    opcode=OP_READ,
                    length=length - 1,
                    domain=owner,
                    target=cur_source,
                    ack_addr=ack,
                    return_addr=cur_dest,
                    incarnation=self.stamp(tile_of(dest)),
                )
                packets.append(Expected(header))
            else:
                reply_tile = tile_of(ack) if ack else self.tile
                header = Header(
                    dest_tile=self.tile_of(cur_dest),
                    source_tile=self.tile,
                    opcode=OP_WRITE,
                    length=length - 1,
                    domain=owner,
                    target=cur_dest,
                    ack_addr=ack,
                    incarnation=self.stamp(reply_tile),
                )
                payload = memory.read(cur_source, length) if memory is not None else b""
                packets.append(Expected(header, payload, cur_source))
            done += length
        bursts = self.read_bursts(source, size) if stream else []
        return TransferResult(False, packets=packets, bursts=bursts)

    def tile_of(self, addr):
        """Tile that receives a packet for addr: DRAM space goes to the memory tile."""
        tile = tile_of(addr)
        return self.memory_tile if tile is None else tile

    @staticmethod
    def read_bursts(source, size):
        """Read bursts of a DRAM source in the cache build: whole rows, ending at 512-byte boundaries."""
        bursts = []
        row = source & ~31
        last_row = (source + size - 1) & ~31
        while row <= last_row:
            end = min((row // DMA_BURST_BYTES + 1) * DMA_BURST_BYTES, last_row + 32)
            bursts.append((row, (end - row) // 32))
            row = end
        return bursts

    # NOTIFICATIONS
    def notify(self, line_addr, memory):
        """(packets, refused addresses) of one drain of the counter line at line_addr."""
        region = self.drain_lookup(line_addr)
        if region is None:
            return [], [line_addr]
        owner = region.owner
        if line_addr in memory.bad_rows or line_addr + 32 in memory.bad_rows:
            return [], []  # an uncorrectable counter line sends nothing; its bank logs the error
        row0 = memory.read(line_addr, 32)
        row1 = memory.read(line_addr + 32, 32)
        word = row0[16:24]
        packets = []
        refused = []
        for index in range(4):
            addr = int.from_bytes(row1[8 * index : 8 * index + 8], "little") & ((1 << 40) - 1)
            if addr == 0:
                continue
            if not self.allowed(addr, owner, write=True) or addr // 256 != (addr + 7) // 256:
                refused.append(addr)
                continue
            header = Header(
                dest_tile=tile_of(addr),
                source_tile=self.tile,
                opcode=OP_WRITE,
                length=7,
                domain=owner,
                target=addr,
                incarnation=self.incarnation,
            )
            packets.append(Expected(header, bytes(word)))
        return packets, refused

    # CORE REMOTE OPS
    def core_op(self, write, addr, domain, strb, data, tag, unanswered):
        """('packet', Expected), ('done', error) for an op answered at once. unanswered counts the generations of
        the op's guard whose op timed out and whose reply has not come; with all of them held the op is refused.
        The expected core tag leaves the generation at 0, because which free one is taken is the unit's choice."""
        lanes = [lane for lane in range(32) if (strb >> lane) & 1]
        if write and not lanes:
            return "done", 0
        if not lanes or lanes[-1] - lanes[0] + 1 != len(lanes) or unanswered >= GENERATIONS:
            return "done", 1
        first = lanes[0]
        target = (addr & ~31) | first
        guard = (tag >> 5) & 3
        core_tag = (write << 7) | (guard << 5)
        header = Header(
            dest_tile=self.tile_of(addr),
            source_tile=self.tile,
            opcode=OP_WRITE if write else OP_READ,
            length=len(lanes) - 1,
            domain=domain,
            target=target,
            core_tag=core_tag,
            incarnation=self.incarnation,
            core=1,
        )
        payload = data.to_bytes(32, "little")[first : first + len(lanes)] if write else b""
        return "packet", Expected(header, payload)
