import random

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.common.ram_inject import RamInjector
from dv.model import registers as reg
from dv.model.params import (
    ERR_ECC_UNCORRECTED,
    KIND_NONCACHEABLE,
    OKAY,
    REQ_CORE,
    REQ_NI_IN,
    REQ_NI_OUT,
    SLVERR,
    ST_CLEAN,
    ST_COMMAND,
    ST_COUNTER,
    ST_SCRATCHPAD,
)
from dv.model.tile import Region, region_for
from dv.net.packet import OP_ACK, OP_RDATA, OP_READ, OP_WRITE, Header, data_flits
from dv.net.packet import window as tile_window

from .env import SETS, TILE_ID, window
from .link_env import PEER_TILES
from .tb_busy_slots import PEER, PEER_INDEX
from .tb_cache_memory import UNCACHED_BASE, TransferTest, cached_line
from .tb_cache_top import ALIAS, DOMAIN, WAY_BYTES, WAY_LOG2
from .tb_direct_dram import words
from .tb_slot_drops import ENTRY_FLIPS, BusyDropTest, SlotDrops
from .tb_spm_top import SpmEnv

# Half a way's span placed nine and a half spans into the window, so its lines carry address bits above the
# set that a report built from the set alone would lose
WAY = 5
REGION_INDEX = 4
REGION_OFFSET = 9 * WAY_BYTES + WAY_BYTES // 2
REGION_LOG2 = WAY_LOG2 - 1

COMMAND_OFFSET = 0x040
GOOD_OFFSET = 0x080
PLAIN_OFFSET = 0x1C0
COUNTER_OFFSET = 0x2C0

SENDER = PEER_TILES[1]
SENDER_STAMP = 0x4A
HELD_FIRES = 12
REPLY_WAIT = 4000
QUIET_CYCLES = 300
MAINT_LINE = cached_line(0x25, 3)


def source_of(requester, tile=TILE_ID, domain=DOMAIN):
    return requester << 11 | tile << 4 | domain


class ReportChecks:
    """The first ECC_UNCORRECTED report of each case against the address and source worked out by hand."""

    async def open_region(self):
        env = self.env
        self.problems = []
        self.ram = RamInjector(env.dut, SETS)
        self.region = region_for(window() + REGION_OFFSET, REGION_LOG2, WAY, DOMAIN, 1, 1, 1, 1)
        await env.make_scratchpad(REGION_INDEX, self.region)
        env.require_locked(self.region)
        base = self.region.base
        self.command_line = base + COMMAND_OFFSET
        self.good = base + GOOD_OFFSET
        self.plain = base + PLAIN_OFFSET
        self.counter_line = base + COUNTER_OFFSET

    async def expect_report(self, what, line, source):
        count, first, seen = await self.log_of(ERR_ECC_UNCORRECTED)
        self.env.log.info("%s: ECC_UNCORRECTED count %d, first %#x from %#x", what, count, first, seen)
        wanted = f"at {line:#x} from {source:#x}"
        if count == 0:
            self.problems.append(f"{what}: no ECC_UNCORRECTED report, one {wanted} expected")
        elif (first, seen) != (line, source):
            self.problems.append(f"{what}: ECC_UNCORRECTED first at {first:#x} from {seen:#x}, expected {wanted}")
        await self.clear_log()

    def finish(self):
        assert not self.problems, "\n".join(self.problems)

    async def fire_command(self, size, source, dest, ack=0):
        """One 32-byte store of the four arguments, which fires the command line."""
        answer = await self.write(self.command_line, words(size, source, dest, ack))
        assert answer.resp == OKAY, f"firing store answered {answer.resp}"


# NETWORK TILE


class LinkReports(ReportChecks, BusyDropTest):
    """The region with remote permissions, a non-cacheable entry over the window of PEER, and two lines of the
    region, one SCRATCHPAD and one COUNTER, whose tag entries are made uncorrectable."""

    async def setup(self):
        env = self.env
        await env.reset()
        await self.open_region()
        await env.regs.program(PEER_INDEX, Region(1, KIND_NONCACHEABLE, 32, tile_window(PEER), 0, DOMAIN, 1, 1))
        await env.regs.commit(PEER_INDEX)
        await self.store_word(self.command_line | ALIAS, ST_COMMAND)
        await self.write(self.good, bytes(range(64)))
        await self.write(self.plain, bytes(range(64, 128)))
        await self.counter(self.counter_line, 40)
        await env.settle()

    async def spoil(self, *lines):
        for line in lines:
            await self.bad_entry(line, WAY)
        await self.clear_log()

    async def replies(self, count, what):
        """Packets that reached SENDER, once count have come; the peers' lists are then cleared."""
        env = self.env
        received = env.peers[SENDER].received
        for _ in range(REPLY_WAIT):
            if len(received) >= count:
                break
            await RisingEdge(env.dut.clk_i)
        await ClockCycles(env.dut.clk_i, 20)
        packets = list(received)
        for peer in env.peers.values():
            peer.received.clear()
        if len(packets) != count:
            self.problems.append(f"{what}: {len(packets)} replies, {count} expected: "
                                 + "; ".join(str(packet) for packet in packets))
            return []
        return packets

    async def quiet(self):
        """Lets a packet or transfer finish, then forgets what the model expected it to send."""
        env = self.env
        await ClockCycles(env.dut.clk_i, QUIET_CYCLES)
        env.model.sent.clear()
        for peer in env.peers.values():
            peer.received.clear()

    # CORE

    async def core_access(self, what, addr, access, line):
        answer = await access()
        if answer.resp != SLVERR:
            self.problems.append(f"{what} at {addr:#x} answered {answer.resp}, SLVERR expected")
        await self.expect_report(f"{what} at {addr:#x}", line, source_of(REQ_CORE))

    # PACKETS FROM ANOTHER TILE

    async def network_write(self, target, nbytes, line):
        ack = tile_window(SENDER) + 0x40
        header = Header(dest_tile=TILE_ID, source_tile=SENDER, opcode=OP_WRITE, length=nbytes - 1, domain=DOMAIN,
                        target=target, ack_addr=ack, incarnation=SENDER_STAMP)
        self.env.inject(header, bytes(range(nbytes)))
        what = f"WRITE of {nbytes} at {target:#x} from tile {SENDER}"
        expected = Header(dest_tile=SENDER, source_tile=TILE_ID, opcode=OP_ACK, length=nbytes - 1, domain=DOMAIN,
                          target=ack, incarnation=SENDER_STAMP, error=1, failure=1)
        for packet in await self.replies(1, what):
            if packet.header.pack() != expected.pack():
                self.problems.append(f"{what}: answered {packet.header}, expected {expected}")
        await self.expect_report(what, line, source_of(REQ_NI_IN, SENDER))

    async def network_read(self, target, nbytes, line, check_reply=False):
        """A READ of another tile. Its report is checked, or with check_reply its answer, which must be a failure
        RDATA with both flags and either no data flit or all of them."""
        back = tile_window(SENDER) + 0x1000
        ack = tile_window(SENDER) + 0x80
        header = Header(dest_tile=TILE_ID, source_tile=SENDER, opcode=OP_READ, length=nbytes - 1, domain=DOMAIN,
                        target=target, ack_addr=ack, return_addr=back, incarnation=SENDER_STAMP)
        self.env.inject(header)
        what = f"READ of {nbytes} at {target:#x} from tile {SENDER}"
        packets = await self.replies(1, what)
        if not check_reply:
            await self.expect_report(what, line, source_of(REQ_NI_IN, SENDER))
            return
        expected = Header(dest_tile=SENDER, source_tile=TILE_ID, opcode=OP_RDATA, length=nbytes - 1, domain=DOMAIN,
                          target=back, ack_addr=ack, incarnation=SENDER_STAMP, error=1, failure=1)
        for packet in packets:
            poison = [flit.poison for flit in packet.flits[1:]]
            if packet.header.pack() != expected.pack():
                self.problems.append(f"{what}: answered {packet.header} with data flits poisoned {poison}, "
                                     f"expected {expected}")
            elif len(poison) not in (0, data_flits(back, nbytes)):
                self.problems.append(f"{what}: failure RDATA with {len(poison)} data flits")

    async def reply_in(self, what, header, payload, line):
        self.env.inject(header, payload)
        await self.quiet()
        await self.expect_report(what, line, source_of(REQ_NI_IN, SENDER))


class LoadReportAtLine(LinkReports):
    """Interface specification, Error log: a core load over an uncorrectable tag entry is logged at the address
    of its line with the core's source, for a SCRATCHPAD and a COUNTER line of a region placed away from
    window offset 0."""

    async def body(self):
        await self.setup()
        await self.spoil(self.plain, self.counter_line)
        for line, offset in ((self.plain, 0x28), (self.counter_line, 0x10)):
            await self.core_access("load", line + offset, lambda: self.read(line + offset, 8, size=3), line)
        await self.env.settle()
        self.finish()


class StoreReportAtLine(LinkReports):
    """A partial store into the SCRATCHPAD line and an add to the COUNTER line's value, both over uncorrectable
    entries, answer SLVERR and are logged at their lines with the core's source."""

    async def body(self):
        await self.setup()
        await self.spoil(self.plain, self.counter_line)
        for line, offset in ((self.plain, 0x30), (self.counter_line, 0)):
            await self.core_access("store", line + offset, lambda: self.store_word(line + offset, 5), line)
        await self.env.settle()
        self.finish()


class AliasLoadReportAtAlias(LinkReports):
    """Control alias loads of the two lines are logged at the alias address of the line, bit 31 included."""

    async def body(self):
        await self.setup()
        await self.spoil(self.plain, self.counter_line)
        for line, offset in ((self.plain, 0x18), (self.counter_line, 0x08)):
            alias = line | ALIAS
            await self.core_access("alias load", alias + offset, lambda: self.read(alias + offset, 8, size=3), alias)
        await self.env.settle()
        self.finish()


class AliasStoreReportAtAlias(LinkReports):
    """Control alias stores to the two lines change nothing and are logged at the alias address of the line."""

    async def body(self):
        await self.setup()
        await self.spoil(self.plain, self.counter_line)
        for line, offset, state in ((self.plain, 0x10, ST_COUNTER), (self.counter_line, 0x20, ST_SCRATCHPAD)):
            alias = line | ALIAS
            await self.core_access("alias store", alias + offset, lambda: self.store_word(alias + offset, state),
                                   alias)
        await self.env.settle()
        self.finish()


class WriteReportAtLine(LinkReports):
    """WRITEs of another tile into the two lines get failure ACKs and are logged at the line with the network
    input's requester, the sender's tile and the packet's domain."""

    async def body(self):
        await self.setup()
        await self.spoil(self.plain, self.counter_line)
        await self.network_write(self.plain + 0x10, 16, self.plain)
        await self.network_write(self.counter_line + 0x20, 8, self.counter_line)
        self.finish()


class ReadReportAtLine(LinkReports):
    """READs of another tile from the two lines are logged at the line with the network input's source."""

    async def body(self):
        await self.setup()
        await self.spoil(self.plain, self.counter_line)
        await self.network_read(self.plain + 0x08, 16, self.plain)
        await self.network_read(self.counter_line, 32, self.counter_line)
        self.finish()


class ReadFailureReply(LinkReports):
    """Interface specification, Outcomes and Opcodes and classes: the READs of ReadReportAtLine fail through an
    error, so each is answered by a failure RDATA with flags.error and flags.failure set."""

    async def body(self):
        await self.setup()
        await self.spoil(self.plain, self.counter_line)
        await self.network_read(self.plain + 0x08, 16, self.plain, check_reply=True)
        await self.network_read(self.counter_line, 32, self.counter_line, check_reply=True)
        self.finish()


class AckReportAtLine(LinkReports):
    """An ACK of another tile to the COUNTER line over an uncorrectable entry adds nothing and is logged at the
    counter line with the network input's source."""

    async def body(self):
        await self.setup()
        await self.spoil(self.counter_line)
        header = Header(dest_tile=TILE_ID, source_tile=SENDER, opcode=OP_ACK, length=31, domain=DOMAIN,
                        target=self.counter_line)
        await self.reply_in(f"ACK to {self.counter_line:#x}", header, None, self.counter_line)
        self.finish()


class RdataAddReportAtLine(LinkReports):
    """An RDATA landing in a good line whose ack address is the COUNTER line over an uncorrectable entry: the add
    is logged at the counter line with the network input's source."""

    async def body(self):
        await self.setup()
        await self.spoil(self.counter_line)
        header = Header(dest_tile=TILE_ID, source_tile=SENDER, opcode=OP_RDATA, length=31, domain=DOMAIN,
                        target=self.good, ack_addr=self.counter_line)
        await self.reply_in(f"RDATA add to {self.counter_line:#x}", header, bytes(32), self.counter_line)
        self.finish()


class RdataLandReportAtLine(LinkReports):
    """An RDATA whose row lands in the SCRATCHPAD line over an uncorrectable entry is logged at that line."""

    async def body(self):
        await self.setup()
        await self.spoil(self.plain)
        target = self.plain + 0x20
        header = Header(dest_tile=TILE_ID, source_tile=SENDER, opcode=OP_RDATA, length=31, domain=DOMAIN,
                        target=target)
        await self.reply_in(f"RDATA landing at {target:#x}", header, bytes(32), self.plain)
        self.finish()


class TransferSourceReportAtLine(LinkReports):
    """Interface specification, Transfers: commands of the region's owner copying 32 bytes of each line to
    PEER. The network output's read of the source row meets the uncorrectable entry and is logged at the source
    line with the source {NI-out, own tile, owner domain}."""

    async def body(self):
        await self.setup()
        await self.spoil(self.plain, self.counter_line)
        dest = tile_window(PEER) + 0x2000
        for source, line in ((self.plain + 0x10, self.plain), (self.counter_line, self.counter_line)):
            await self.fire_command(32, source, dest)
            await self.quiet()
            await self.expect_report(f"transfer source {source:#x}", line, source_of(REQ_NI_OUT))
        self.finish()


class TransferDestinationReportAtLine(LinkReports):
    """A command copying 32 bytes of a good line into the SCRATCHPAD line. The destination is in the own window,
    so the WRITE loops back and is received as any other packet: the report is the network input's, with the
    own tile as source tile and the owner's domain, at the destination line. A WRITE into a COUNTER line is
    left to WriteReportAtLine, because the model does not take network writes to counter lines."""

    async def body(self):
        await self.setup()
        await self.spoil(self.plain)
        dest = self.plain + 0x10
        await self.fire_command(32, self.good, dest)
        await self.quiet()
        await self.expect_report(f"transfer destination {dest:#x}", self.plain, source_of(REQ_NI_IN))
        self.finish()


class DrainReportAtLine(LinkReports):
    """Interface specification, Counter and Where requests meet: a counter line whose notifications to PEER
    are held at the output gets twelve fires, then its entry turns uncorrectable. Once the output flows, a
    drain that reads the line meets the entry and is logged at the counter line with the source {NI-out, own
    tile, owner domain}."""

    async def body(self):
        await self.setup()
        line = self.counter_line
        await self.make_counter(line)
        self.hold_output()
        await self.fire(line, HELD_FIRES)
        await self.spoil(line)
        self.release_output()
        await ClockCycles(self.env.dut.clk_i, 2000)
        self.take_some_notifications()
        await self.expect_report(f"drain of {line:#x}", line, source_of(REQ_NI_OUT))
        self.finish()


# BUILDS


class SpmLink:
    env_class = SpmEnv


@pyuvm.test()
class CacheLoadReportAtLine(LoadReportAtLine):
    pass


@pyuvm.test()
class CacheStoreReportAtLine(StoreReportAtLine):
    pass


@pyuvm.test()
class CacheAliasLoadReportAtAlias(AliasLoadReportAtAlias):
    pass


@pyuvm.test()
class CacheAliasStoreReportAtAlias(AliasStoreReportAtAlias):
    pass


@pyuvm.test()
class CacheWriteReportAtLine(WriteReportAtLine):
    pass


@pyuvm.test()
class CacheReadReportAtLine(ReadReportAtLine):
    pass


@pyuvm.test()
class CacheReadFailureReply(ReadFailureReply):
    pass


@pyuvm.test()
class CacheAckReportAtLine(AckReportAtLine):
    pass


@pyuvm.test()
class CacheRdataAddReportAtLine(RdataAddReportAtLine):
    pass


@pyuvm.test()
class CacheRdataLandReportAtLine(RdataLandReportAtLine):
    pass


@pyuvm.test()
class CacheTransferSourceReportAtLine(TransferSourceReportAtLine):
    pass


@pyuvm.test()
class CacheTransferDestinationReportAtLine(TransferDestinationReportAtLine):
    pass


@pyuvm.test()
class CacheDrainReportAtLine(DrainReportAtLine):
    pass


@pyuvm.test()
class SpmLoadReportAtLine(SpmLink, LoadReportAtLine):
    pass


@pyuvm.test()
class SpmStoreReportAtLine(SpmLink, StoreReportAtLine):
    pass


@pyuvm.test()
class SpmAliasLoadReportAtAlias(SpmLink, AliasLoadReportAtAlias):
    pass


@pyuvm.test()
class SpmAliasStoreReportAtAlias(SpmLink, AliasStoreReportAtAlias):
    pass


@pyuvm.test()
class SpmWriteReportAtLine(SpmLink, WriteReportAtLine):
    pass


@pyuvm.test()
class SpmReadReportAtLine(SpmLink, ReadReportAtLine):
    pass


@pyuvm.test()
class SpmReadFailureReply(SpmLink, ReadFailureReply):
    pass


@pyuvm.test()
class SpmAckReportAtLine(SpmLink, AckReportAtLine):
    pass


@pyuvm.test()
class SpmRdataAddReportAtLine(SpmLink, RdataAddReportAtLine):
    pass


@pyuvm.test()
class SpmRdataLandReportAtLine(SpmLink, RdataLandReportAtLine):
    pass


@pyuvm.test()
class SpmTransferSourceReportAtLine(SpmLink, TransferSourceReportAtLine):
    pass


@pyuvm.test()
class SpmTransferDestinationReportAtLine(SpmLink, TransferDestinationReportAtLine):
    pass


@pyuvm.test()
class SpmDrainReportAtLine(SpmLink, DrainReportAtLine):
    pass


# MEMORY PORT (CACHE BUILD)


class MemoryReports(ReportChecks, SlotDrops, TransferTest):
    async def setup(self):
        await self.env.reset()
        await self.open_region()


@pyuvm.test()
class CacheDirectWriteReportAtLine(MemoryReports):
    """Interface specification, DRAM source to the own tile in the cache build: transfers of 32 bytes from DRAM
    into the SCRATCHPAD line and into row 1 of the COUNTER line, both over uncorrectable entries. The network
    output writes the rows itself, so each write that meets a bad entry is logged at its line with the source
    {NI-out, own tile, owner domain}."""

    async def body(self):
        env = self.env
        await self.setup()
        await self.open_dram(cached=False)
        source = UNCACHED_BASE + 0x1000
        env.memory.write(source, bytes(range(32)))
        await self.store_word(self.command_line | ALIAS, ST_COMMAND)
        await self.counter(self.counter_line, 40)
        await env.settle()
        for line in (self.plain, self.counter_line):
            await self.bad_entry(line, WAY)
        await self.clear_log()

        # the cached model is not handed these transfers, so its lines stay as they were
        for dest, line in ((self.plain, self.plain), (self.counter_line + 0x20, self.counter_line)):
            await self.fire_command(32, source, dest)
            await self.memory_quiet()
            await ClockCycles(env.dut.clk_i, QUIET_CYCLES)
            await self.expect_report(f"DRAM transfer to {dest:#x}", line, source_of(REQ_NI_OUT))
        await env.settle()
        self.finish()


@pyuvm.test()
class CacheMaintAddressReportAtLine(MemoryReports):
    """Interface specification, Reconfiguration and maintenance and Error log: a CLEAN DRAM line refilled into
    way 0 gets an uncorrectable entry, and a clean, an invalidate and both by its address each end DONE and
    leave the entry alone. Whether such a command reports the entry is open, but a report is at the line's own
    address, whose tag bits lie above the set."""

    async def body(self):
        env = self.env
        await self.setup()
        await self.open_dram(cached=True, uncached=False)
        line = MAINT_LINE
        self.fill(line, 64, random.Random(env.seed))
        await self.read(line, 64)
        await env.settle()
        # the load may be answered from the line buffer before the fill writes the way
        await self.memory_quiet()
        await ClockCycles(env.dut.clk_i, 20)
        assert self.entry_of(line, 0) == ("clean", ST_CLEAN), f"{line:#x} not refilled CLEAN into way 0"
        self.ram.flip_line_entry(line, 0, list(ENTRY_FLIPS))
        await self.planted()
        assert self.entry_of(line, 0)[0] == "uncorrectable"
        await self.clear_log()

        for clean, invalidate in ((True, False), (False, True), (True, True)):
            what = f"maintenance by address {line:#x}, clean {int(clean)} invalidate {int(invalidate)}"
            status = await self.maintain(line, clean, invalidate)
            if status != reg.COMMAND_DONE:
                self.problems.append(f"{what}: ended {status:#x}")
            count, first, source = await self.log_of(ERR_ECC_UNCORRECTED)
            env.log.info("%s: ECC_UNCORRECTED count %d, first %#x from %#x", what, count, first, source)
            if count and first != line:
                self.problems.append(f"{what}: the entry was logged at {first:#x}, not at the line")
            await self.clear_log()
        if self.entry_of(line, 0)[0] != "uncorrectable":
            self.problems.append("maintenance by address rewrote the bad entry")
        await env.settle()
        self.finish()
