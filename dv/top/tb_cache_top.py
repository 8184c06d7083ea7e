import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBurstType, AxiLockType

from dv.model import burst as axb
from dv.model import registers as reg
from dv.model.params import (
    ERR_LOCAL_ACCESS,
    ERR_SLOTS_EXHAUSTED,
    ID_VALUE,
    NUM_COUNTER_SLOTS,
    OKAY,
    SLVERR,
    ST_COMMAND,
    ST_COUNTER,
    ST_QUEUE,
    ST_SCRATCHPAD,
)
from dv.model.tile import Region, region_for

from .env import SETS, TILE_ID, TopTest, user, window

WAY_BYTES = SETS * 64
WAY_LOG2 = WAY_BYTES.bit_length() - 1
ALIAS = 1 << 31
DOMAIN = 3
QUEUE_REGION_LOG2 = 15


def scratchpad(offset, size_log2, way, owner=DOMAIN, read=1, write=1):
    return region_for(window() + offset, size_log2, way, owner, read, write)


class CoreTest(TopTest):
    """Core accesses whose every response the scoreboard checks."""

    async def read(self, addr, length, ident=0, size=5, burst=AxiBurstType.INCR, domain=DOMAIN,
                   privileged=False, lock=AxiLockType.NORMAL):
        event = self.env.axi.init_read(addr, length, arid=ident, burst=burst, size=size,
                                       user=user(domain, privileged), lock=lock)
        self.env.log.info("read id %d addr %#x length %d size %d burst %d", ident, addr, length, size, burst)
        await self.env.wait_for(event, f"read id {ident} addr {addr:#x} length {length}")
        return event.data

    async def write(self, addr, data, ident=0, size=5, burst=AxiBurstType.INCR, domain=DOMAIN,
                    privileged=False, lock=AxiLockType.NORMAL):
        event = self.env.axi.init_write(addr, data, awid=ident, burst=burst, size=size,
                                        user=user(domain, privileged), lock=lock)
        self.env.log.info("write id %d addr %#x length %d size %d burst %d", ident, addr, len(data), size, burst)
        await self.env.wait_for(event, f"write id {ident} addr {addr:#x} length {len(data)}")
        return event.data

    def issue_read(self, addr, length, ident=0, size=5, burst=AxiBurstType.INCR, domain=DOMAIN, privileged=False):
        return self.env.axi.init_read(addr, length, arid=ident, burst=burst, size=size,
                                      user=user(domain, privileged))

    def issue_write(self, addr, data, ident=0, size=5, burst=AxiBurstType.INCR, domain=DOMAIN, privileged=False):
        return self.env.axi.init_write(addr, data, awid=ident, burst=burst, size=size,
                                       user=user(domain, privileged))

    async def store_word(self, addr, value, **kwargs):
        """One 8-byte store of a 64-bit word."""
        return await self.write(addr, (value & (2**64 - 1)).to_bytes(8, "little"), size=3, **kwargs)

    async def load_word(self, addr, **kwargs):
        answer = await self.read(addr, 8, size=3, **kwargs)
        return int.from_bytes(answer.data, "little"), answer.resp

    async def open_scratchpad(self, index=0, offset=0, size_log2=None, way=1, required=True, **kwargs):
        region = scratchpad(offset, WAY_LOG2 if size_log2 is None else size_log2, way, **kwargs)
        await self.env.make_scratchpad(index, region)
        if required:
            self.env.require_locked(region)
        return region

    async def hit_latencies(self, addrs):
        """Cycles from the AR handshake to the first RVALID of a single-beat read of each address, idle tile."""
        measured = []
        for addr in addrs:
            await ClockCycles(self.env.dut.clk_i, 20)
            await self.read(addr, 32)
            start, first, _ = self.env.scoreboard.latencies[-1]
            measured.append(first - start)
        return measured

    async def check_error_log(self, cls, addr=None, domain=None, count=None, exact_count=True):
        """Registers of one error class against the model, then the log cleared."""
        regs = self.env.regs
        status = await regs.read(reg.ERR_STATUS)
        assert status >> cls & 1, f"ERR_STATUS {status:#x} lacks class {cls}"
        await regs.read(reg.ERR_FIRST_CLASS)
        # Whether a refused burst counts once or once per beat is open, so such checks ask for at least one
        logged = await regs.read(reg.err_count(cls), check=exact_count)
        assert logged >= 1
        await regs.read(reg.err_addr_lo(cls))
        await regs.read(reg.err_addr_hi(cls))
        await regs.read(reg.err_source(cls))
        first = self.env.model.errors.first[cls]
        if addr is not None:
            assert first.addr == addr, f"model first address {first.addr:#x}, test expected {addr:#x}"
        if count is not None:
            assert self.env.model.errors.count[cls] == count
        await regs.write(reg.ERR_STATUS, 0xFFF)
        await regs.read(reg.ERR_FIRST_CLASS)
        await regs.write(reg.err_count(cls), 0)


# BRING-UP


@pyuvm.test()
class BringUp(TopTest):
    """Registers after reset, closed ports during reset, credits returned, quiet memory port."""

    async def body(self):
        env = self.env
        await env.reset()
        regs = env.regs
        assert await regs.read(reg.ID) == ID_VALUE
        assert await regs.read(reg.TILE) == TILE_ID
        status = await regs.read(reg.STATUS)
        assert status & reg.STATUS_INIT_DONE
        for offset in (reg.ART_INDEX, reg.ART_CONTROL, reg.ART_ACTIVE_CTL, reg.ERR_STATUS, reg.IRQ_STATUS,
                       reg.INCARNATION, reg.RECONF_STATUS, reg.MAINT_STATUS, reg.err_count(11)):
            await regs.read(offset)
        # unlisted, unaligned and read-only offsets
        await regs.read(0x00C)
        await regs.read(0x1C0)
        await regs.write(reg.ID, 0x1234)
        await regs.write(0x3F0, 1)
        # strobes keep the unstrobed bytes
        await regs.write(reg.REMOTE_TIMEOUT, 0x11223344)
        await regs.write(reg.REMOTE_TIMEOUT, 0xAABBCCDD, strobes=0b0101)
        await regs.read(reg.REMOTE_TIMEOUT)
        await regs.write(reg.INC_TABLE_INDEX, 9)
        await regs.write(reg.INC_TABLE_DATA, 0x5A)
        await regs.read(reg.INC_TABLE_DATA)
        # MEMORY_TILE only holds its value in the cache build
        await regs.read(reg.MEMORY_TILE)
        await regs.write(reg.MEMORY_TILE, 0xFF)
        await regs.read(reg.MEMORY_TILE)
        await ClockCycles(env.dut.clk_i, 100)
        waits = [entry for entry in env.monitor.apb_wait_states if entry[1] != reg.INC_TABLE_DATA]
        assert not waits, f"APB wait states after initialisation (cycle, offset): {waits[:4]}"
        # Without the network interface in the top no credit is returned
        credits = [8, 8] if env.model.release.network else [0, 0]
        assert env.monitor.credits == credits, f"credits returned after the walk: {env.monitor.credits}"
        assert env.monitor.noc_out_flits == 0
        assert env.monitor.memory_requests == 0
        assert not int(env.dut.irq_o.value)


@pyuvm.test()
class RegionTable(TopTest):
    """Shadow writes, readback of shadow and active entries, commit of one entry."""

    async def body(self):
        env = self.env
        await env.reset()
        regs = env.regs
        rng = random.Random(env.seed)
        for index in (0, 1, 17, 63):
            region = scratchpad(rng.randrange(0, 1 << 20) << 10, rng.randrange(10, WAY_LOG2 + 1),
                                rng.randrange(1, 16), rng.randrange(16), rng.randrange(2), rng.randrange(2))
            await regs.program(index, region)
            for offset in (reg.ART_BASE_LO, reg.ART_BASE_HI, reg.ART_CONTROL,
                           reg.ART_ACTIVE_LO, reg.ART_ACTIVE_HI, reg.ART_ACTIVE_CTL):
                await regs.read(offset)
            await regs.write(reg.ART_COMMIT, 1)
            await regs.read(reg.ART_COMMIT)
            for offset in (reg.ART_ACTIVE_LO, reg.ART_ACTIVE_HI, reg.ART_ACTIVE_CTL):
                await regs.read(offset)
        await regs.write(reg.ART_INDEX, 0xFF)
        await regs.read(reg.ART_INDEX)
        await regs.write(reg.ART_CONTROL, 0xFFFFFFFF)
        await regs.read(reg.ART_CONTROL)
        # reconfiguration starts refused: way 0, a wrong kind, too large, unaligned, outside the window
        refused = [
            scratchpad(0, 10, 0),
            Region(1, 2, 10, window(), 4, DOMAIN, 1, 1, 0, 0),
            scratchpad(0, WAY_LOG2 + 1, 4),
            scratchpad(0x400, 11, 4),
            region_for(window(TILE_ID + 1), 10, 4, DOMAIN),
            Region(),
        ]
        for region in refused:
            await regs.program(20, region)
            await regs.write(reg.RECONF_CONTROL, (20 << 8) | 1)
            await ClockCycles(env.dut.clk_i, 4)
            await regs.read(reg.RECONF_STATUS)
            await regs.read(reg.ART_ACTIVE_CTL)


# ACCESS RULES THAT NEED NO LOCKED LINE


@pyuvm.test()
class FixedAndIllegalBursts(CoreTest):
    """FIXED bursts answer SLVERR on every beat, change nothing and are logged; faults without a region."""

    async def body(self):
        env = self.env
        await env.reset()
        base = window() + 0x400
        answer = await self.read(base, 64, burst=AxiBurstType.FIXED)
        assert answer.resp == SLVERR
        answer = await self.write(base, bytes(range(64)), burst=AxiBurstType.FIXED)
        assert answer.resp == SLVERR
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=base, exact_count=False)
        # no region at all
        answer = await self.read(base, 32)
        assert answer.resp == SLVERR
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=base, count=1)
        answer = await self.write(base + 8, bytes(8), size=3, domain=9)
        assert answer.resp == SLVERR
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=base + 8, count=1)
        # DRAM space without a region
        answer = await self.read(0x1000, 32)
        assert answer.resp == SLVERR
        # the error interrupt follows ERR_STATUS, its class enables and IRQ_ENABLE
        regs = env.regs
        await regs.write(reg.ERR_IRQ_ENABLE, 1 << ERR_LOCAL_ACCESS)
        await regs.read(reg.IRQ_STATUS)
        assert int(env.dut.irq_o.value) == 0
        await regs.write(reg.IRQ_ENABLE, 1)
        await ClockCycles(env.dut.clk_i, 2)
        assert int(env.dut.irq_o.value) == env.registers.irq() == 1
        await regs.write(reg.ERR_STATUS, 1 << ERR_LOCAL_ACCESS)
        await regs.read(reg.IRQ_STATUS)
        await regs.read(reg.ERR_FIRST_CLASS)
        await ClockCycles(env.dut.clk_i, 2)
        assert int(env.dut.irq_o.value) == 0
        # bursts the rules refuse whole: a 4 KiB crossing, WRAP of 3 beats, unaligned WRAP, AxSIZE 6
        page_end = window() + 0x2000
        illegal = [
            (page_end - 32, 1, 5, axb.INCR),
            (page_end - 8, 1, 3, axb.INCR),
            (window() + 0x100, 2, 5, axb.WRAP),
            (window() + 0x104, 3, 3, axb.WRAP),
            (window() + 0x100, 0, 6, axb.INCR),
        ]
        for addr, length, size, burst in illegal:
            resp = await env.raw_read(addr, length, size, burst, ident=2, user_value=user(DOMAIN))
            assert resp == SLVERR
            beats = [(bytes(32), 0xFFFFFFFF)] * (length + 1)
            resp = await env.raw_write(addr, length, size, burst, beats, ident=3, user_value=user(DOMAIN))
            assert resp == SLVERR
            await self.check_error_log(ERR_LOCAL_ACCESS, addr=addr, exact_count=False)
        await env.settle()


@pyuvm.test()
class ProtectionFaults(CoreTest):
    """No region, wrong domain, no write or read permission, wrong kind; privileged ignores owner and bits."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=4, offset=0, size_log2=12, way=2, owner=DOMAIN, read=1, write=0)
        readable = region.base + 0x40
        await self.write(readable, bytes(range(32)), privileged=True)
        cases = [
            ("read wrong domain", self.read(readable, 32, domain=DOMAIN + 1)),
            ("write without permission", self.write(readable, bytes(32))),
            ("write wrong domain", self.write(readable, bytes(32), domain=0)),
            ("read beyond the region", self.read(region.base + (1 << 12), 32)),
        ]
        for name, access in cases:
            answer = await access
            assert answer.resp == SLVERR, name
            await self.check_error_log(ERR_LOCAL_ACCESS)
        answer = await self.read(readable, 32, domain=DOMAIN)
        assert answer.resp == OKAY
        answer = await self.read(readable, 32, domain=11, privileged=True)
        assert answer.resp == OKAY
        # a cacheable entry winning an own-window address, and a reserved kind
        await env.regs.program(0, Region(1, 0, 10, region.base, 3, DOMAIN, 1, 1, 0, 0))
        await env.regs.commit(0)
        answer = await self.read(region.base, 32, privileged=True)
        assert answer.resp == SLVERR
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=region.base)
        await env.regs.program(0, Region(1, 3, 10, region.base, 3, DOMAIN, 1, 1, 0, 0))
        await env.regs.commit(0)
        answer = await self.read(region.base + 32, 32)
        assert answer.resp == SLVERR
        # the rest of the region is untouched by the carve-out
        answer = await self.read(readable + 0x400, 32)
        assert answer.resp == OKAY
        await env.settle()


# SCRATCHPAD DATA


@pyuvm.test()
class ScratchpadSizesAndBursts(CoreTest):
    """Every size 1..32 at every lane, INCR of any length, WRAP 2/4/8/16, narrow and unaligned, partial stores."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=2, way=3)
        rng = random.Random(env.seed + 11)
        base = region.base
        # every byte count at every start lane of a row
        for nbytes in range(1, 33):
            for lane in range(0, 33 - nbytes, 3 if nbytes > 4 else 1):
                addr = base + 0x200 + 64 * (nbytes % 16) + lane
                data = bytes(rng.randrange(256) for _ in range(nbytes))
                await self.write(addr, data, ident=nbytes % 8)
                await self.read(addr, nbytes, ident=(nbytes + 1) % 8)
        # narrow beats, unaligned starts, INCR lengths
        for size in range(6):
            for length in (1, 2, 3, 5, 16, 33):
                offset = rng.randrange(0, WAY_BYTES - 2048)
                nbytes = length * (1 << size) - offset % (1 << size)
                data = bytes(rng.randrange(256) for _ in range(nbytes))
                await self.write(base + offset, data, size=size, ident=size)
                await self.read(base + offset, nbytes, size=size, ident=7 - size)
        # long INCR of 256 beats inside a 4 KiB page... and up to its end
        await self.write(base + 0x1000, bytes(rng.randrange(256) for _ in range(4096)), ident=2)
        await self.read(base + 0x1000, 4096, ident=3)
        # WRAP: every length, containers of at least one row
        for size in range(6):
            for beats in (2, 4, 8, 16):
                container = beats << size
                if container < 32:
                    continue
                start = rng.randrange(0, container >> size) << size
                addr = base + 0x800 + start
                data = bytes(rng.randrange(256) for _ in range(container))
                await self.write(addr, data, size=size, burst=AxiBurstType.WRAP, ident=4)
                await self.read(addr, container, size=size, burst=AxiBurstType.WRAP, ident=5)
                await self.read(base + 0x800, 512, ident=6)
        # partial stores into a full row, then the row back
        row = base + 0x1C0
        await self.write(row, bytes(range(32)))
        for lane in range(0, 32, 5):
            await self.write(row + lane, bytes([0xA0 + lane]), size=0)
        await self.read(row, 32)
        # exclusive write writes nothing, exclusive read reads
        answer = await self.write(row, bytes(32), lock=AxiLockType.EXCLUSIVE)
        assert answer.resp == OKAY
        await self.read(row, 32, lock=AxiLockType.EXCLUSIVE)
        await env.settle()


@pyuvm.test()
class NarrowWrapAndStrobes(CoreTest):
    """WRAP inside one row, chosen strobe patterns, beats with no strobe, counter value with plain words."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=2, way=3)
        rng = random.Random(env.seed + 13)
        base = region.base + 0x600
        domain = user(DOMAIN)
        for size in range(5):
            for beats in (2, 4, 8, 16):
                container = beats << size
                start = base + rng.randrange(0, 256 // container) * container + (rng.randrange(beats) << size)
                wbeats = []
                for beat in axb.beats(start, beats - 1, size, axb.WRAP):
                    data = bytes(rng.randrange(256) for _ in range(32))
                    wbeats.append((data, beat.lane_mask if rng.random() < 0.8 else rng.randrange(1 << 32)))
                await env.raw_write(start, beats - 1, size, axb.WRAP, wbeats, ident=size, user_value=domain)
                await env.raw_read(start, beats - 1, size, axb.WRAP, ident=size + 1, user_value=domain)
                await self.read(base, 256)
        # holes in the strobes, and beats with none
        for strobes in (0xF0F0F0F0, 0x80000001, 0, 0x00FFFF00):
            data = bytes(rng.randrange(256) for _ in range(32))
            resp = await env.raw_write(base, 0, 5, axb.INCR, [(data, strobes)], user_value=domain)
            assert resp == OKAY
            await self.read(base, 32)
        # a counter value stored together with its notification and status words
        line = region.base + 0x7C0
        await self.store_word(line | ALIAS, ST_COUNTER)
        data = (9).to_bytes(8, "little") + bytes(8) + bytes(range(16))
        resp = await env.raw_write(line, 0, 5, axb.INCR, [(data, 0xFFFF00FF)], user_value=domain)
        assert resp == OKAY
        resp = await env.raw_write(line, 0, 5, axb.INCR, [(bytes(32), 0)], user_value=domain)
        await self.read(line, 32)
        # alias words with a partial strobe
        resp = await env.raw_write(line | ALIAS, 0, 3, axb.INCR, [(bytes([4]) + bytes(31), 0x7F)], user_value=domain)
        assert resp == SLVERR
        await self.read(line | ALIAS, 8, size=3)
        await env.settle()


@pyuvm.test()
class ManyIdsInFlight(CoreTest):
    """Eight IDs with several bursts each in flight, per-ID order, random R and B ready."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=1, way=5)
        env.backpressure(0.4)
        rng = random.Random(env.seed + 23)
        for round_index in range(6):
            events = []
            for ident in range(8):
                for _ in range(3):
                    offset = rng.randrange(0, WAY_BYTES // 64) * 64
                    if rng.random() < 0.5:
                        data = bytes(rng.randrange(256) for _ in range(64))
                        events.append(self.issue_write(region.base + offset, data, ident=ident))
                    else:
                        events.append(self.issue_read(region.base + offset, 64, ident=ident))
            for event in events:
                await env.wait_for(event, "access of the round")
        await env.settle()


@pyuvm.test()
class SameLineOrder(CoreTest):
    """A write then a read of one line on different IDs: the read taken after the write's data sees it."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=1, way=6)
        line = region.base + 0x340
        rng = random.Random(env.seed + 5)
        for step in range(40):
            data = bytes(rng.randrange(256) for _ in range(32))
            write = self.issue_write(line + 32 * (step % 2), data, ident=1)
            for _ in range(step % 4):
                await RisingEdge(env.dut.clk_i)
            read = self.issue_read(line, 64, ident=2)
            await env.wait_for(write, "write")
            await env.wait_for(read, "read")
        await env.settle()


# CONTROL ALIAS AND EVENT LINES


@pyuvm.test()
class ControlAlias(CoreTest):
    """State changes through the alias, zeroing on entering SCRATCHPAD, refused stores, queue words, slot exhaustion."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=3, way=7, size_log2=WAY_LOG2)
        base = region.base
        line = base + 0x80
        await self.write(line, bytes(range(64)))
        await self.read(line | ALIAS, 64, size=3)
        for state in (ST_COMMAND, ST_COUNTER, ST_SCRATCHPAD, ST_COUNTER, ST_COMMAND, ST_SCRATCHPAD):
            answer = await self.store_word(line | ALIAS | (8 * state), state)
            assert answer.resp == OKAY
            await self.read(line | ALIAS, 64, size=3)
            await self.read(line, 64)
            await self.write(line + 40, bytes(range(24)), size=3)
        # refused: state below 4, other sizes and alignments, a queue that does not fit, a partial word
        for value in (0, 2, 3, ST_QUEUE | (7 << 3)):
            answer = await self.store_word(line | ALIAS, value)
            assert answer.resp == SLVERR
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=line | ALIAS, count=4)
        await self.write(line | ALIAS, bytes(16), size=4)
        await self.write(line | ALIAS | 4, bytes(4), size=2)
        await self.write(line | ALIAS | 8, bytes(4), size=3)
        await self.read(line | ALIAS | 0x13, 3, size=0)
        await self.read(line | ALIAS, 32)
        end = base + WAY_BYTES - 64 * 8
        answer = await self.store_word(end | ALIAS, ST_QUEUE | (6 << 3))
        assert answer.resp == SLVERR
        # a queue of 16 entries: filled, refused when full, then set up again and left
        answer = await self.store_word(line | ALIAS, ST_QUEUE | (1 << 3))
        assert answer.resp == OKAY
        await self.read(line | ALIAS, 8, size=3)
        await self.read(line, 64)
        for item in range(16):
            answer = await self.store_word(line, 0x1234 + item)
            assert answer.resp == OKAY
        answer = await self.store_word(line, 0x5678)
        assert answer.resp == SLVERR
        await self.read(line | ALIAS, 8, size=3)
        # refused: enqueue and dequeue words together, part of the enqueue word
        answer = await self.write(line, bytes(16), size=4)
        assert answer.resp == SLVERR
        answer = await self.write(line, bytes(4), size=2)
        assert answer.resp == SLVERR
        answer = await self.store_word(line + 16, 0xFA11)
        assert answer.resp == OKAY
        await self.read(line, 64)
        await self.store_word(line | ALIAS, ST_QUEUE | (2 << 3))
        await self.read(line | ALIAS | 56, 8, size=3)
        await self.store_word(line | ALIAS, ST_SCRATCHPAD)
        await self.read(line, 64)
        # forgotten items stay in the body as plain data
        await self.read(line + 64, 64)
        await self.read(line + 128, 64)
        # no permission for the alias, and an alias of a line with no region
        await self.read(line | ALIAS, 8, size=3, domain=DOMAIN + 1)
        await self.read((base + WAY_BYTES * 2) | ALIAS, 8, size=3)
        # every counter slot taken, then one more
        lines = [base + 64 * index for index in range(NUM_COUNTER_SLOTS + 1)]
        for index, addr in enumerate(lines):
            answer = await self.store_word(addr | ALIAS, ST_COUNTER, ident=index % 8)
        assert answer.resp == SLVERR
        await self.check_error_log(ERR_SLOTS_EXHAUSTED, addr=lines[-1] | ALIAS)
        await self.store_word(lines[0] | ALIAS, ST_SCRATCHPAD)
        answer = await self.store_word(lines[-1] | ALIAS, ST_COUNTER)
        assert answer.resp == OKAY
        await self.read(lines[-1] | ALIAS, 8, size=3)
        await env.settle()


@pyuvm.test()
class AliasQueueCodeSeven(CoreTest):
    """A control alias store of QUEUE with size code 7 (the word 0x3f, AWSIZE 3) is refused whatever room its
    region has, here lines at the start of a 32 KiB region, after which a body of 1,024 entries would fit:
    to word 0 of a SCRATCHPAD line and to word 5 of a COMMAND line. Each answers SLVERR, leaves the line's
    state and data as they were, and is logged as a local access error at the beat's alias address."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=3, way=7, size_log2=WAY_LOG2)
        if WAY_LOG2 < QUEUE_REGION_LOG2:
            # One way spans less at the layout size, so the larger entry is committed over the locked lines and
            # its addresses wrap onto the way's sets (interface specification, Size and placement rules)
            region = scratchpad(0, QUEUE_REGION_LOG2, region.way)
            await env.regs.program(3, region)
            await env.regs.commit(3)
        rng = random.Random(env.seed + 17)
        line = region.base
        command = region.base + 0x40
        await self.write(line, bytes(rng.randrange(256) for _ in range(128)))
        await self.store_word(command | ALIAS, ST_COMMAND)
        await self.store_word(command + 8, 0x1234)
        for beat in (line | ALIAS, command | ALIAS | 0x28):
            answer = await self.store_word(beat, ST_QUEUE | 7 << 3)
            assert answer.resp == SLVERR, f"QUEUE with size code 7 at {beat:#x} answered {answer.resp}"
            await self.read(beat & ~0x3F, 8, size=3)
            await self.read(beat & ~(ALIAS | 0x3F), 64)
            await self.check_error_log(ERR_LOCAL_ACCESS, addr=beat, count=1)
        await env.settle()


@pyuvm.test()
class SlotsExhaustedAtBeat(CoreTest):
    """64 lines made COUNTER through their control alias hold every counter slot. An alias store of COUNTER to
    word 7 of a 65th line answers SLVERR, leaves the line as it was, and is logged as SLOTS_EXHAUSTED at the
    beat's alias address, not at word 0 of the line's alias."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=3, way=7, size_log2=WAY_LOG2)
        for index in range(NUM_COUNTER_SLOTS):
            addr = (region.base + 64 * index) | ALIAS | 8 * (index % 8)
            answer = await self.store_word(addr, ST_COUNTER, ident=index % 8)
            assert answer.resp == OKAY, f"COUNTER store {index} at {addr:#x} answered {answer.resp}"
        beat = (region.base + 0x1900) | ALIAS | 0x38
        answer = await self.store_word(beat, ST_COUNTER)
        assert answer.resp == SLVERR, f"COUNTER store with every slot held answered {answer.resp}"
        await self.read(beat & ~0x3F, 8, size=3)
        await self.check_error_log(ERR_SLOTS_EXHAUSTED, addr=beat, count=1)
        await env.settle()


@pyuvm.test()
class AliasBurst(CoreTest):
    """A burst of eight 8-byte alias loads over one line, then alias stores as a burst of words."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=3, way=7)
        line = region.base + 0x80
        await self.read(line | ALIAS, 64, size=3)
        data = b"".join(value.to_bytes(8, "little") for value in (ST_COMMAND, ST_COUNTER, ST_SCRATCHPAD, 2))
        await self.write(line | ALIAS, data, size=3)
        await self.read(line | ALIAS, 64, size=3)
        await env.settle()


@pyuvm.test()
class CommandArguments(CoreTest):
    """Argument flags in any order, partial argument stores, a 32-byte store of all four, row 1 plain."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=5, way=8)
        line = region.base + 0x100
        await self.store_word(line | ALIAS, ST_COMMAND)
        rng = random.Random(env.seed)
        # size 0 makes every fired transfer a refused one, so nothing leaves the tile
        for order in ([3, 2, 1], [0, 2], [1, 1, 3]):
            for word in order:
                value = 0 if word == 0 else rng.randrange(1 << 40)
                await self.store_word(line + 8 * word, value)
                await self.read(line | ALIAS, 8, size=3)
        await self.write(line + 8, bytes(4), size=2)
        await self.read(line | ALIAS, 8, size=3)
        await self.read(line, 64)
        await self.write(line + 32, bytes(range(32)))
        await self.read(line + 32, 32)
        await self.write(line, bytes(32))
        await self.read(line | ALIAS, 8, size=3)
        assert len(env.model.commands) == 2
        await env.settle()


@pyuvm.test()
class CounterRules(CoreTest):
    """Add-on-store, set word, refused partial and mixed stores, plain words, zero crossings."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=6, way=9)
        line = region.base + 0x1C0
        await self.store_word(line | ALIAS, ST_COUNTER)
        await self.store_word(line + 8, 100)
        await self.read(line, 32)
        for amount in (5, -50, 2**63, -(2**63) - 55):
            answer = await self.store_word(line, amount)
            assert answer.resp == OKAY
            await self.read(line, 16)
        # refused: partial value store, value and set together, a whole row
        await self.write(line, bytes(4), size=2)
        await self.write(line, bytes(16), size=4)
        answer = await self.write(line, (1).to_bytes(8, "little") + bytes(24))
        assert answer.resp == SLVERR
        await self.read(line, 32)
        # set word bytes reach the value too, and never fire
        await self.write(line + 9, bytes([7, 7]), size=1)
        await self.read(line, 32)
        await self.write(line + 16, bytes(range(16)), size=4)
        await self.write(line + 32, bytes(range(32)))
        await self.read(line, 64)
        await self.read(line | ALIAS, 8, size=3)
        await env.settle()


# COMMIT AND RESET UNDER TRAFFIC


@pyuvm.test()
class CommitUnderTraffic(CoreTest):
    """Write permission of an entry flips while reads and single-beat writes run: each sees the old or new entry."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=7, way=10)
        rng = random.Random(env.seed + 3)
        env.backpressure(0.2)
        read_only = region_for(region.base, region.size_log2, region.way, DOMAIN, 1, 0)
        rows = WAY_BYTES // 64
        for round_index in range(6):
            new = read_only if round_index % 2 == 0 else region
            await env.regs.program(7, new)
            # every access of the round is in flight when the commit may land, so each may see either entry
            before = list(env.model.regions.active)
            after = list(before)
            after[7] = new
            env.scoreboard.open_window(after)
            events = []
            # writes to row 0 and reads of row 1 of each line, so no read waits on a write still open
            for index in range(48):
                line = region.base + 64 * rng.randrange(rows)
                if index % 3:
                    events.append(self.issue_read(line + 32, 32, ident=index % 8))
                else:
                    data = bytes(rng.randrange(256) for _ in range(32))
                    events.append(self.issue_write(line, data, ident=index % 8))
            await ClockCycles(env.dut.clk_i, rng.randrange(2, 30))
            await env.regs.write(reg.ART_COMMIT, 1)
            env.scoreboard.open_window(before)
            for event in events:
                await env.wait_for(event, "access of the round")
            env.scoreboard.close_window()
        await env.settle()
        await env.regs.commit(7)
        await self.read(region.base, WAY_BYTES // 2)
        await self.read(region.base + WAY_BYTES // 2, WAY_BYTES // 2)


@pyuvm.test()
class ResetInTraffic(CoreTest):
    """Reset while bursts run; ports closed in reset and the walk; accesses in the first open cycle served."""

    async def body(self):
        env = self.env
        dut = env.dut
        await env.reset()
        # Locked lines when the build can make them, else the same traffic faulting
        region = await self.open_scratchpad(index=0, way=4, required=False)
        env.backpressure(0.3)
        rng = random.Random(env.seed + 99)
        for _ in range(24):
            offset = rng.randrange(0, WAY_BYTES // 64) * 64
            self.issue_write(region.base + offset, bytes(64), ident=rng.randrange(8))
            self.issue_read(region.base + offset, 128, ident=rng.randrange(8))
        await ClockCycles(dut.clk_i, rng.randrange(5, 40))
        env.drive_reset(True)
        await ClockCycles(dut.clk_i, 4)
        env.reset_models()
        await ClockCycles(dut.clk_i, 2)
        env.drive_reset(False)
        # an access and an APB read waiting from the first cycle after reset
        env.no_backpressure()
        read = self.issue_read(region.base, 32, ident=3)
        ident = await env.regs.read(reg.ID)
        assert ident == ID_VALUE
        await env.wait_for(read, "read offered in the first cycle after reset")
        assert read.data is not None and read.data.resp == SLVERR, f"first read after reset: {read.data}"
        await env.settle()
        assert not env.monitor.reset_violations
        # the tile works again after the walk
        region = await self.open_scratchpad(index=0, way=4, required=False)
        await self.write(region.base, bytes(range(32)))
        await self.read(region.base, 32)


@pyuvm.test()
class PortsClosedThroughWalk(TopTest):
    """From reset release the core port stays closed at least one cycle per set of a bank."""

    async def body(self):
        env = self.env
        dut = env.dut
        await env.reset(wait_open=False)
        env.drive_reset(True)
        await ClockCycles(dut.clk_i, 3)
        env.drive_reset(False)
        closed = 0
        while not (int(dut.s_axi_arready.value) or int(dut.s_axi_awready.value) or int(dut.apb_pready.value)):
            await RisingEdge(dut.clk_i)
            closed += 1
            assert closed < 20000, "ports never opened"
        assert closed >= SETS // 8, f"ports opened {closed} cycles after reset, before the walk of {SETS // 8} sets"


# TARGET


@pyuvm.test()
class HitLatency(CoreTest):
    """AR handshake to first RVALID of a single-beat read of a scratchpad line in an idle tile."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=0, way=2)
        await self.write(region.base + 0x80, bytes(range(32)))
        await env.settle()
        env.scoreboard.latencies.clear()
        measured = await self.hit_latencies([region.base + offset for offset in (0x80, 0xC0, 0x100, 0x1A0)])
        latency = max(measured)
        cocotb.log.info("core-port hit latency: %d cycles (target 6)", latency)
        print(f"core-port hit latency: {latency} cycles (target 6)")
        assert latency == 6, f"hit latency {measured}, target 6"


# REVIEW ROWS


@pyuvm.test()
class PartialThenFullRow(CoreTest):
    """R1 at the core: a partial store then a full-row store to one row on consecutive cycles, then the row."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=0, way=11)
        rng = random.Random(env.seed + 1)
        for step in range(32):
            row = region.base + 32 * rng.randrange(0, WAY_BYTES // 32)
            partial = self.issue_write(row + rng.randrange(0, 32), bytes([rng.randrange(256)]), size=0,
                                       ident=step % 8)
            full = self.issue_write(row, bytes(rng.randrange(256) for _ in range(32)), ident=(step + 1) % 8)
            await env.wait_for(partial, "partial store")
            await env.wait_for(full, "full-row store")
            await self.read(row, 32, ident=(step + 2) % 8)
        await env.settle()


@pyuvm.test()
class BackToBackPartialStores(CoreTest):
    """Read-modify-write beats to one row on consecutive cycles: a narrow burst of one-byte beats, then the row."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=0, way=3)
        row = region.base + 0xC00
        await self.write(row, bytes(range(32)))
        for count in (2, 3, 4, 8):
            await self.write(row + 13, bytes(range(0xA0, 0xA0 + count)), size=0)
            await self.read(row, 32)
        await env.settle()


@pyuvm.test()
class CounterLeaveAfterCrossing(CoreTest):
    """R2 at the core: after a zero crossing, a store leaving COUNTER waits for the slot, and later ops to the
    line wait behind it while other lines go on. Without the network interface the slot never drains."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=0, way=12)
        line = region.base + 0x240  # bank 1
        other = region.base + 0x400  # bank 0
        await self.store_word(line | ALIAS, ST_COUNTER)
        await self.store_word(line + 8, 1)
        await self.write(other, bytes(range(64)))
        crossing = self.issue_write(line, (2**64 - 1).to_bytes(8, "little"), ident=1, size=3)
        leave = env.axi.init_write(line | ALIAS, ST_SCRATCHPAD.to_bytes(8, "little"), awid=2, size=3,
                                   user=user(DOMAIN))
        # the read's address handshake must come after the store's to be behind it
        await ClockCycles(env.dut.clk_i, 8)
        behind = self.issue_read(line, 64, ident=3)
        beside = self.issue_read(other, 64, ident=4)
        await env.wait_for(crossing, "add that crosses zero")
        await env.wait_for(beside, "read of another line")
        if env.model.release.network:
            await env.wait_for(leave, "store leaving COUNTER")
            await env.wait_for(behind, "read behind it")
            await self.read(line | ALIAS, 8, size=3)
            await env.settle()
            return
        await ClockCycles(env.dut.clk_i, 2000)
        assert not leave.is_set(), "store leaving COUNTER completed although its slot has an undrained fire"
        assert not behind.is_set(), "read of the line completed ahead of the waiting store"
        reads, writes = env.scoreboard.waiting_for_good()
        assert len(reads) == 1 and len(writes) == 1
        # lines of other banks and other IDs still go on; whether the waiting store holds the core's other
        # lines of its own bank is left open by the specification, and the tile holds them
        await self.write(other + 128, bytes(range(32)), ident=5)
        await self.read(other + 128, 32, ident=6)


@pyuvm.test()
class RegionRuleBreaks(CoreTest):
    """Entries committed against the placement rules behave as the Region table section lists: size_log2 below
    10 matches as 10, base bits below the size are ignored, a scratchpad entry past one way's span wraps onto
    the way's sets, and one over lines that are not locked or outside the own window faults."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_scratchpad(index=8, way=6)
        rng = random.Random(env.seed + 41)
        for offset in range(0, WAY_BYTES, 2048):
            await self.write(region.base + offset, bytes(rng.randrange(256) for _ in range(2048)))
        other = DOMAIN + 1
        # size_log2 6 reads as 1 KiB: the read-only carve-out of another owner
        await env.regs.program(4, Region(1, 1, 6, region.base + 0x400, 6, other, 1, 0))
        await env.regs.commit(4)
        await env.regs.read(reg.ART_ACTIVE_CTL)
        for addr in (region.base + 0x400, region.base + 0x7E0):
            assert (await self.read(addr, 32)).resp == SLVERR
            assert (await self.read(addr, 32, domain=other)).resp == OKAY
            assert (await self.write(addr, bytes(32), domain=other)).resp == SLVERR
        await self.check_error_log(ERR_LOCAL_ACCESS, exact_count=False)
        assert (await self.read(region.base + 0x800, 32)).resp == OKAY
        assert (await self.read(region.base + 0x3E0, 32)).resp == OKAY
        # base bit 10 set under a 4 KiB entry is ignored
        await env.regs.program(4, Region(1, 1, 12, region.base + 0x1400, 6, other, 1, 1))
        await env.regs.commit(4)
        await env.regs.read(reg.ART_ACTIVE_LO)
        for addr in (region.base + 0x1000, region.base + 0x1FE0):
            assert (await self.read(addr, 32)).resp == SLVERR
            await self.write(addr, bytes(range(32)), domain=other)
            await self.read(addr, 64, domain=other)
        await self.check_error_log(ERR_LOCAL_ACCESS, exact_count=False)
        assert (await self.read(region.base + 0xC00, 32)).resp == OKAY
        # twice one way's span: the upper half shares the lines of the lower half and of the locked region
        wide = Region(1, 1, WAY_LOG2 + 1, window() + 2 * WAY_BYTES, 6, other, 1, 1)
        await env.regs.program(4, wide)
        await env.regs.commit(4)
        for step in range(8):
            offset = rng.randrange(0, WAY_BYTES // 32) * 32
            await self.write(wide.base + WAY_BYTES + offset, bytes(rng.randrange(256) for _ in range(32)),
                             domain=other)
            await self.read(wide.base + offset, 32, domain=other)
            await self.read(region.base + offset, 32)
        # scratchpad entries over lines that are not locked: way 0, and a way no lock has reached
        for way in (0, 2):
            await env.regs.program(4, Region(1, 1, WAY_LOG2, region.base, way, DOMAIN, 1, 1))
            await env.regs.commit(4)
            assert (await self.read(region.base + 0x40, 32)).resp == SLVERR
            assert (await self.write(region.base + 0x80, bytes(32))).resp == SLVERR
            await self.read(region.base + 0x40 | ALIAS, 8, size=3)
            await self.check_error_log(ERR_LOCAL_ACCESS, addr=region.base + 0x40, exact_count=False)
        # a scratchpad entry in DRAM space
        await env.regs.program(4, Region(1, 1, 12, 0x10_0000, 6, DOMAIN, 1, 1))
        await env.regs.commit(4)
        assert (await self.read(0x10_0040, 32, privileged=True)).resp == SLVERR
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=0x10_0040)
        # the locked region is whole again once the entry goes
        await env.regs.program(4, Region())
        await env.regs.commit(4)
        await self.read(region.base, WAY_BYTES // 2)
        await self.read(region.base + WAY_BYTES // 2, WAY_BYTES // 2)
        await env.settle()


# RANDOM TRAFFIC


class RandomTraffic(CoreTest):
    """Bursts of every kind on eight IDs over two regions and a set of counter lines, random R and B ready."""

    operations = 600

    async def body(self):
        env = self.env
        await env.reset()
        regions = [
            await self.open_scratchpad(index=10, offset=0, way=13),
            await self.open_scratchpad(index=11, offset=WAY_BYTES, size_log2=WAY_LOG2 - 1, way=14, write=0),
        ]
        counters = [regions[0].base + WAY_BYTES - 64 * (index + 1) for index in range(4)]
        for line in counters:
            await self.store_word(line | ALIAS, ST_COUNTER)
        env.backpressure(0.3)
        rng = random.Random(env.seed * 1000 + 7)
        pending = []
        for index in range(self.operations):
            ident = rng.randrange(8)
            domain = DOMAIN if rng.random() < 0.9 else rng.randrange(16)
            choice = rng.random()
            if choice < 0.1:
                line = rng.choice(counters)
                word = rng.choice((0, 0, 0, 1, 2))
                value = rng.choice((1, -1, 2, -2, rng.randrange(1 << 64)))
                data = (value & (2**64 - 1)).to_bytes(8, "little")
                pending.append(env.axi.init_write(line + 8 * word, data, awid=ident, size=3, user=user(domain)))
            elif choice < 0.15:
                line = rng.choice(counters)
                addr = (line | ALIAS) + 8 * rng.randrange(8) if rng.random() < 0.5 else line
                pending.append(env.axi.init_read(addr, 8, arid=ident, size=3, user=user(domain)))
            else:
                pending.append(self._data_access(rng, regions, ident, domain))
            if len(pending) > 24:
                await env.wait_for(pending.pop(0), "random access")
        for event in pending:
            await env.wait_for(event, "random access")
        await env.settle()
        for line in counters:
            await self.read(line, 64)
        cocotb.log.info("random traffic: %d reads and %d writes checked",
                        env.scoreboard.checked_reads, env.scoreboard.checked_writes)

    def _data_access(self, rng, regions, ident, domain):
        env = self.env
        region = rng.choice(regions)
        span = 1 << region.size_log2
        size = rng.randrange(6)
        if rng.random() < 0.15:
            beats = rng.choice((2, 4, 8, 16))
            if beats << size < 32:
                size = 5
            container = beats << size
            offset = rng.randrange(0, span // container) * container + (rng.randrange(beats) << size)
            burst, nbytes = AxiBurstType.WRAP, container
        else:
            # lines near the counters stay clear of them
            offset = rng.randrange(0, span - 512)
            beats = rng.choice((1, 1, 1, 2, 3, 4, 8, 40))
            nbytes = max(1, beats * (1 << size) - offset % (1 << size))
            page_left = 0x1000 - (region.base + offset) % 0x1000
            nbytes = min(nbytes, page_left, span - 512 - offset)
            burst = AxiBurstType.INCR
        addr = region.base + offset
        if burst == AxiBurstType.WRAP and addr + container > region.base + span - 512:
            addr -= 512
        if rng.random() < 0.5:
            data = bytes(rng.randrange(256) for _ in range(nbytes))
            return env.axi.init_write(addr, data, awid=ident, burst=burst, size=size, user=user(domain))
        return env.axi.init_read(addr, nbytes, arid=ident, burst=burst, size=size, user=user(domain))


@pyuvm.test()
class RandomShort(RandomTraffic):
    operations = 500


@pyuvm.test()
class RandomLong(RandomTraffic):
    operations = 20000
    watchdog_cycles = 3000000
