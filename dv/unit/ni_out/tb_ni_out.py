"""Network output unit tests against the NI-out reference model."""

import os
import random
from collections import Counter, deque
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from dv.model.art import KIND_NONCACHEABLE, KIND_SCRATCHPAD, Region
from dv.net.packet import OP_READ, OP_WRITE, Header, data_flits, payload_bytes, tile_of, window
from ni_out_model import (
    ERR_COMMAND_REFUSED,
    ERR_LOCAL_ACCESS,
    REQUESTER_CORE,
    ERR_STALE_REPLY,
    ERR_TIMEOUT,
    NiOutModel,
    err_source,
)

TILE = 5
REMOTE = 9
THIRD = 12
READ_ONLY = 20
OWNER = 2
OTHER_OWNER = 7
SPM_WAY = 3
SPM_WAY_HIGH = 4
TAG_LSB = 15
NUM_XFER = 64
BRSP_OKAY = 0
BRSP_ECC = 2
WATCHDOG = 200000
DEBUG = bool(os.environ.get("NI_OUT_DEBUG"))


def own(offset):
    return window(TILE) | offset


def remote(tile, offset):
    return window(tile) | offset


def region(base, size_log2, kind, owner, way=0, read=1, write=1):
    return Region(
        valid=1,
        kind=kind,
        size_log2=size_log2,
        base=base >> 10,
        way=way,
        owner=owner,
        local_read=read,
        local_write=write,
        remote_read=1,
        remote_write=1,
    )


# The unit sees this table: two 32 KiB scratchpad ways back to back, a small region of another domain, and
# non-cacheable windows of other tiles.
REGIONS = [
    region(own(0x20000), 10, KIND_SCRATCHPAD, OTHER_OWNER, SPM_WAY),
    region(own(0x0000), 15, KIND_SCRATCHPAD, OWNER, SPM_WAY),
    region(own(0x8000), 15, KIND_SCRATCHPAD, OWNER, SPM_WAY_HIGH),
    region(window(REMOTE), 32, KIND_NONCACHEABLE, OWNER),
    region(window(THIRD), 32, KIND_NONCACHEABLE, OWNER),
    region(window(READ_ONLY), 32, KIND_NONCACHEABLE, OWNER, write=0),
    region(window(TILE) | 0x10000, 12, KIND_NONCACHEABLE, OWNER),
    Region(),
]


class Memory:
    """Own-window bytes: a fixed pattern, overwritten where the test stores."""

    def __init__(self, seed):
        self.salt = seed * 0x9E3779B1
        self.stored = {}
        self.bad_rows = set()

    def byte(self, addr):
        if addr in self.stored:
            return self.stored[addr]
        mixed = ((addr ^ self.salt) * 0x9E3779B97F4A7C15) & ((1 << 64) - 1)
        return (mixed ^ (mixed >> 29) ^ (mixed >> 47)) & 0xFF

    def read(self, addr, nbytes):
        return bytes(self.byte(addr + index) for index in range(nbytes))

    def write(self, addr, data):
        for index, value in enumerate(data):
            self.stored[addr + index] = value


class Banks:
    """Bank reads answered in order per bank after a random latency, one row a cycle to the requester."""

    def __init__(self, rng, latency=(4, 12), ready=0.8):
        self.rng = rng
        self.latency = latency
        self.ready = ready
        self.queues = [deque() for _ in range(8)]
        self.last = [0] * 8
        self.turn = 0

    def clear(self):
        self.queues = [deque() for _ in range(8)]
        self.last = [0] * 8

    def push(self, cycle, bank, rtag, resp, data):
        due = max(cycle + self.rng.randint(*self.latency), self.last[bank] + 1)
        self.last[bank] = due
        self.queues[bank].append((due, rtag, resp, data))

    def pop(self, cycle):
        for step in range(8):
            bank = (self.turn + step) % 8
            if self.queues[bank] and self.queues[bank][0][0] <= cycle:
                self.turn = bank + 1
                return self.queues[bank].popleft()
        return None


class Bench:
    def __init__(self, dut, seed, out_ready=0.8, bank_latency=(4, 12), bank_ready=0.8, clock=True, regions=REGIONS):
        self.dut = dut
        self.rng = random.Random(seed)
        self.out_ready = out_ready
        self.memory = Memory(seed)
        self.banks = Banks(self.rng, bank_latency, bank_ready)
        self.regions = regions
        self.model = NiOutModel(TILE, regions)
        self.cycle = 0
        self.clear()
        self.commands = deque()
        self.drains = deque()
        self.core_ops = deque()
        self.errors_expected = []
        self.errors_seen = []
        self.out_log = []  # (cycle, head, tail, valid) of every flit sent
        self.command_cycles = []
        self.sent_packets = []
        self.poisoned_flits = []
        self.core_outcomes = []  # (guard, "packet" or "done") of every core op taken
        self.released_total = 0
        self.commands_total = 0
        self.in_reset = False
        self.release_reset = False
        self.release_reset_done = True
        self.timeouts = []  # (first cycle, value) of every REMOTE_TIMEOUT setting
        if clock:
            cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))

    def clear(self):
        """Everything the unit forgets at reset."""
        self.transfers = {}
        self.transfer_order = []
        self.next_transfer = 0
        self.outstanding = 0
        self.packet = []
        self.drain_active = None
        self.drain_line = None
        self.drain_lookups = 0
        self.drain_done = deque()
        self.notify_expected = deque()
        self.guards = {}  # guard -> dict(op, expected, sent, reply_cycle)
        self.unanswered = [set() for _ in range(4)]  # generations of timed-out ops whose reply has not come
        self.blocked = set()  # cycles in which no timeout can complete
        self.immediate = deque()
        self.replies = {}
        self.completions = deque()
        self.banks.clear()
        self.command_presented = None
        self.notify_presented = None
        self.core_presented = None
        self.sequence = []  # transfer id of every transfer packet in send order

    # SET-UP
    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.tile_id_i.value = TILE
        self.set_timeout(0)
        dut.incarnation_i.value = self.model.incarnation
        self.idle_inputs()
        self.set_removed(None)
        dut.region_we.value = 0
        dut.inc_we.value = 0
        for index, entry in enumerate(self.regions):
            await FallingEdge(dut.clk_i)
            dut.region_we.value = 1
            dut.region_index.value = index
            dut.region_value.value = entry.pack()
        for tile in range(128):
            await FallingEdge(dut.clk_i)
            dut.region_we.value = 0
            dut.inc_we.value = 1
            dut.inc_index.value = tile
            dut.inc_value.value = self.model.inc_table[tile]
        await FallingEdge(dut.clk_i)
        dut.inc_we.value = 0
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def set_timeout(self, value):
        """REMOTE_TIMEOUT from the current cycle on; called between steps, so the unit judges this cycle by it."""
        self.timeouts.append((self.cycle, value))
        self.dut.remote_timeout_i.value = value

    def expiry(self, accepted):
        """First cycle after an op taken in cycle accepted in which it has waited at least the REMOTE_TIMEOUT of
        that cycle, a nonzero one, or None while no setting so far gives one."""
        bounds = [start for start, _ in self.timeouts[1:]] + [None]
        for (start, value), end in zip(self.timeouts, bounds):
            cycle = max(start, accepted + 1, accepted + value)
            if value and (end is None or cycle < end):
                return cycle
        return None

    async def set_incarnation(self, tile, value):
        """Incarnation table entry, or the own incarnation for the own tile; only while the unit is idle."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        if tile == TILE:
            self.model.incarnation = value
            dut.incarnation_i.value = value
        else:
            self.model.inc_table[tile] = value
            dut.inc_we.value = 1
            dut.inc_index.value = tile
            dut.inc_value.value = value
            await FallingEdge(dut.clk_i)
            dut.inc_we.value = 0

    def idle_inputs(self):
        dut = self.dut
        dut.command_valid.value = 0
        dut.command.value = 0
        dut.notify_valid.value = 0
        dut.notify_slot.value = 0
        dut.notify_line.value = 0
        dut.remote_req_valid.value = 0
        dut.remote_req.value = 0
        dut.reply_valid.value = 0
        dut.reply_error.value = 0
        dut.reply_tag.value = 0
        dut.reply_data.value = 0
        dut.bank_req_ready.value = 0
        dut.bank_rsp_valid.value = 0
        dut.bank_rsp_rtag.value = 0
        dut.bank_rsp_resp.value = 0
        dut.bank_rsp_data.value = 0
        dut.out_ready.value = 0
        dut.lookup_epoch.value = getattr(self, "epoch", 0)
        dut.memory_tile_i.value = getattr(self, "memory_tile", 0)
        for name in ("ar_ready", "r_valid", "r_data", "r_tag", "r_last", "r_error", "aw_ready", "w_ready", "b_valid",
                     "b_tag", "b_error"):
            getattr(dut, "dma_" + name).value = 0

    def set_removed(self, entry):
        """Entry of the last unlock as the region table holds it, or None."""
        self.model.removed = entry
        self.dut.removed_valid.value = int(entry is not None)
        self.dut.removed_value.value = entry.pack() if entry is not None else 0

    # TRAFFIC
    def command(self, size, source, dest, ack, owner=OWNER):
        self.commands.append((size, source, dest, ack, owner))

    def drain(self, slot, line):
        self.drains.append((slot, line))

    def core(self, write, addr, strb, data=0, domain=OWNER, slot=0, reply_after=(5, 30), error=0, guard=None):
        self.core_ops.append(dict(write=write, addr=addr, strb=strb, data=data, domain=domain, slot=slot,
                                  reply_after=reply_after, error=error, guard=guard))

    def busy(self):
        return bool(
            self.commands or self.drains or self.core_ops or self.transfers or self.drain_active
            or self.drain_done or self.guards or self.immediate or self.replies or self.packet
            or self.notify_presented or self.command_presented or self.core_presented
        )

    # ONE CYCLE
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        if self.release_reset:
            dut.rst_ni.value = 1
            self.release_reset = False
            self.release_reset_done = True
        self.cycle += 1
        assert self.cycle < WATCHDOG, "watchdog: test did not finish"
        rng = self.rng

        # Commands: the event unit claims only while a slot is free
        if not self.in_reset and not self.release_reset_done:
            assert int(dut.xfer_available.value) == int(self.outstanding < NUM_XFER), (
                f"cycle {self.cycle}: xfer_available with {self.outstanding} slots held")
        self.release_reset_done = False
        dut.command_valid.value = 0
        self.command_presented = None
        if self.commands and self.outstanding < NUM_XFER and not self.in_reset and rng.random() < 0.7:
            size, source, dest, ack, owner = self.commands.popleft()
            dut.command_valid.value = 1
            dut.command.value = (owner << 256) | (ack << 192) | (dest << 128) | (source << 64) | size
            self.command_presented = (size, source, dest, ack, owner)

        # Drains: one offer until taken
        if self.notify_presented is None and self.drains and not self.in_reset and rng.random() < 0.5:
            self.notify_presented = self.drains.popleft()
        dut.notify_valid.value = int(self.notify_presented is not None)
        if self.notify_presented is not None:
            dut.notify_slot.value, dut.notify_line.value = self.notify_presented

        # Core ops: one request until taken, a free guard each, or the op's own guard once it is free
        if self.core_presented is None and self.core_ops and not self.in_reset and rng.random() < 0.5:
            free = [guard for guard in range(4) if guard not in self.guards]
            if self.core_ops[0]["guard"] is not None:
                free = [guard for guard in free if guard == self.core_ops[0]["guard"]]
            if free:
                op = self.core_ops.popleft()
                op["guard"] = rng.choice(free)
                op["tag"] = (op["write"] << 7) | (op["guard"] << 5) | op["slot"]
                self.core_presented = op
        dut.remote_req_valid.value = int(self.core_presented is not None)
        if self.core_presented is not None:
            op = self.core_presented
            dut.remote_req.value = ((op["write"] << 340) | (op["addr"] << 300) | (op["domain"] << 296)
                                    | (op["strb"] << 264) | (op["data"] << 8) | op["tag"])

        # Core replies from NI-in
        reply = self.replies.pop(self.cycle, None)
        dut.reply_valid.value = int(reply is not None)
        if reply is not None:
            dut.reply_error.value, dut.reply_tag.value, dut.reply_data.value = reply

        # Banks
        dut.bank_req_ready.value = int(rng.random() < self.banks.ready)
        row = self.banks.pop(self.cycle)
        dut.bank_rsp_valid.value = int(row is not None)
        if row is not None:
            _, rtag, resp, data = row
            dut.bank_rsp_rtag.value = rtag
            dut.bank_rsp_resp.value = resp
            dut.bank_rsp_data.value = data

        dut.out_ready.value = int(rng.random() < self.out_ready)
        dut.lookup_epoch.value = getattr(self, "epoch", 0)

        await Timer(100, unit="ps")
        if self.in_reset:
            return
        self.sample(reply)

    def sample(self, reply):
        dut = self.dut
        where = f"cycle {self.cycle}"

        if self.command_presented is not None:
            self.accept_command(self.command_presented)

        if self.notify_presented is not None and int(dut.notify_ready.value):
            slot, line = self.notify_presented
            packets, refused = self.model.notify(line, self.memory)
            region = self.model.drain_lookup(line)
            owner = region.owner if region else 0
            for addr in refused:
                self.errors_expected.append((ERR_COMMAND_REFUSED, addr, err_source(TILE, owner)))
            assert self.drain_active is None, f"{where}: second drain taken while one runs"
            self.drain_active = slot
            self.drain_line = line
            self.drain_lookups = 0
            self.notify_expected.extend(packets)
            self.notify_presented = None

        if self.core_presented is not None and int(dut.remote_req_ready.value):
            self.accept_core(self.core_presented)
            self.core_presented = None

        if reply is not None:
            self.reply_arrived(reply)

        if DEBUG:
            inner = dut.u_ni_out
            if int(inner.packet_valid.value) and int(inner.packet_ready.value):
                header = Header.unpack(int(inner.packet_header.value))
                dut._log.info(f"c{self.cycle} push [{header}] source {int(inner.packet_source.value):#x}")

        # Only the drain's lookup of its counter line is marked, once per drain
        if int(dut.lookup_counter_drain.value):
            assert self.drain_active is not None, f"{where}: drain lookup with no drain taken"
            assert int(dut.lookup_addr.value) == self.drain_line & ~63, f"{where}: drain lookup of another address"
            self.drain_lookups += 1

        # Bank reads
        if int(dut.bank_req_valid.value) and int(dut.bank_req_ready.value):
            self.bank_read()

        # Request output
        valid = int(dut.out_valid.value)
        ready = int(dut.out_ready.value)
        if valid:
            head = int(dut.out_head.value)
            tail = int(dut.out_tail.value)
        else:
            head = tail = 0
        self.out_log.append((self.cycle, valid and ready, head, tail))
        if DEBUG and valid:
            self.dut._log.info(f"c{self.cycle} out v{valid} r{ready} h{head} t{tail} p{int(dut.out_poison.value)} "
                               f"{int(dut.out_data.value):064x}")
        if valid and ready:
            assert int(dut.out_cls.value) == 0, f"{where}: flit of the reply class"
            flit = (head, tail, int(dut.out_poison.value), int(dut.out_data.value))
            self.packet.append(flit)
            if tail:
                packet, self.packet = self.packet, []
                self.check_packet(packet)

        if int(dut.xfer_released.value):
            self.outstanding -= 1
            self.released_total += 1
            assert self.outstanding >= 0, f"{where}: slot released with none held"

        if int(dut.notify_done.value):
            assert self.drain_active is not None, f"{where}: drain done with none taken"
            assert not self.notify_expected, f"{where}: drain done before its notifications left"
            assert int(dut.notify_done_slot.value) == self.drain_active, f"{where}: drain done slot"
            assert self.drain_lookups == 1, f"{where}: {self.drain_lookups} drain lookups for one drain"
            self.drain_active = None

        if int(dut.remote_rsp_valid.value):
            self.completion(int(dut.remote_rsp_tag.value), int(dut.remote_rsp_error.value),
                            int(dut.remote_rsp_data.value))

        if int(dut.err_valid.value):
            self.errors_seen.append((int(dut.err_cls.value), int(dut.err_addr.value), int(dut.err_source.value)))

    # COMMANDS
    def accept_command(self, command):
        size, source, dest, ack, owner = command
        self.outstanding += 1
        self.commands_total += 1
        self.command_cycles.append(self.cycle)
        result = self.model.transfer(size, source, dest, ack, owner, self.memory)
        if DEBUG:
            shapes = [(hex(p.header.target), p.header.nbytes, hex(p.source or 0)) for p in result.packets]
            self.dut._log.info(f"c{self.cycle} command {size} {source:#x} -> {dest:#x} ack {ack:#x} refused "
                               f"{result.refused} stopped {result.stopped} packets {shapes}")
        if result.refused:
            self.errors_expected.append((ERR_COMMAND_REFUSED, result.refused_addr, err_source(TILE, owner)))
            return
        if result.stopped:
            self.errors_expected.append((ERR_COMMAND_REFUSED, result.refused_addr, err_source(TILE, owner)))
        ident = self.next_transfer
        self.next_transfer += 1
        self.transfers[ident] = deque(result.packets)
        self.transfer_order.append(ident)
        if not result.packets:
            del self.transfers[ident]

    def check_packet(self, flits):
        header = Header.unpack(flits[0][3])
        where = f"cycle {self.cycle}: packet [{header}]"
        assert flits[0][0] == 1 and all(flit[0] == 0 for flit in flits[1:]), f"{where}: head marks"
        assert header.pad == 0, f"{where}: header pad"
        assert not flits[0][2], f"{where}: poisoned header"
        self.sent_packets.append((self.cycle, header, len(flits)))

        # Rules of the link that hold whatever the model says
        assert header.source_tile == TILE and header.opcode in (OP_WRITE, OP_READ), f"{where}: source or opcode"
        assert self.model.tile_of(header.target) == header.dest_tile, f"{where}: target outside dest_tile's window"
        assert header.target // 256 == (header.target + header.nbytes - 1) // 256, f"{where}: crosses 256 bytes"
        if header.opcode == OP_READ and not header.core:
            last = header.return_addr + header.nbytes - 1
            assert header.return_addr // 256 == last // 256, f"{where}: return range crosses 256 bytes"
            assert not header.ack_addr or tile_of(header.ack_addr) == tile_of(header.return_addr), (
                f"{where}: ack and return address on different tiles")
        if header.opcode == OP_WRITE:
            assert len(flits) == 1 + data_flits(header.target, header.nbytes), f"{where}: data flit count"

        if header.core:
            guard = (header.core_tag >> 5) & 3
            generation = header.core_tag & 31
            entry = self.guards.get(guard)
            assert entry is not None and not entry["sent"], f"{where}: core packet for no waiting op"
            assert generation not in self.unanswered[guard], (
                f"{where}: generation {generation} of guard {guard} still awaits the reply of a timed-out op")
            self.compare(replace(header, core_tag=header.core_tag & ~31), flits, entry["expected"], where)
            entry["sent"] = True
            entry["core_tag"] = header.core_tag
            if entry["reply_cycle"] is not None:
                due = self.cycle + entry["reply_cycle"]
                while due in self.replies:
                    due += 1
                self.replies[due] = (entry["error"], header.core_tag, entry["reply_data"])
            return

        if self.notify_expected and header == self.notify_expected[0].header:
            self.compare(header, flits, self.notify_expected.popleft(), where)
            return

        # Two transfers may write the same destination; their payloads tell them apart.
        candidates = [ident for ident, packets in self.transfers.items() if packets and packets[0].header == header]
        if len(candidates) > 1:
            data = [type("F", (), {"data": flit[3], "poison": flit[2]}) for flit in flits[1:]]
            payload, _ = payload_bytes(header.target, header.nbytes, data)
            matching = [ident for ident in candidates if self.transfers[ident][0].payload == payload]
            candidates = matching or candidates
        if candidates:
            ident = candidates[0]
            packets = self.transfers[ident]
            self.compare(header, flits, packets.popleft(), where)
            self.sequence.append(ident)
            if not packets:
                del self.transfers[ident]
            return
        heads = [str(packets[0].header) for packets in self.transfers.values() if packets]
        notes = [str(p.header) for p in self.notify_expected]
        raise AssertionError(f"{where}: unexpected; transfer heads {heads}; notifications {notes}")

    def compare(self, header, flits, expected, where):
        assert header == expected.header, f"{where}: expected [{expected.header}]"
        if header.opcode != OP_WRITE:
            assert len(flits) == 1, f"{where}: {len(flits) - 1} data flits on a READ"
            return
        nbytes = header.nbytes
        count = (header.target % 32 + nbytes + 31) // 32
        assert len(flits) == 1 + count, f"{where}: {len(flits) - 1} data flits, expected {count}"
        data = [type("F", (), {"data": flit[3], "poison": flit[2]}) for flit in flits[1:]]
        payload, _ = payload_bytes(header.target, nbytes, data)
        if DEBUG and payload != expected.payload:
            for offset in range(0, 0x10000):
                if self.memory.read(own(offset), 16) == payload[:16]:
                    self.dut._log.info(f"payload read from {own(offset):#x}, expected from {expected.source:#x}")
        assert payload == expected.payload, (
            f"{where}: payload {payload.hex()} expected {expected.payload.hex()}")
        for k, flit in enumerate(flits[1:]):
            bad = False
            for lane in range(32):
                offset = (header.target // 32 + k) * 32 + lane - header.target
                if expected.source is not None and 0 <= offset < nbytes:
                    bad |= ((expected.source + offset) & ~31) in self.memory.bad_rows
            assert flit[2] == int(bad), f"{where}: data flit {k} poison {flit[2]} expected {int(bad)}"
            if bad:
                self.poisoned_flits.append((self.cycle, k))

    def bank_read(self):
        dut = self.dut
        where = f"cycle {self.cycle}: bank read"
        bank = int(dut.bank_req_bank.value)
        tag = int(dut.bank_req_tag.value)
        bank_set = int(dut.bank_req_bank_set.value)
        row = int(dut.bank_req_row.value)
        addr = (1 << 39) | (tag << TAG_LSB) | (bank_set << 9) | (bank << 6) | (row << 5)
        assert int(dut.bank_req_op.value) == 0, f"{where}: op is not a read"
        assert int(dut.bank_req_cached.value) == 0, f"{where}: cached read"
        entry = self.model.lookup(addr)
        if entry is None and self.drain_active is not None and addr & ~63 == self.drain_line & ~63:
            entry = self.model.drain_lookup(addr)
        assert entry is not None and entry.kind == KIND_SCRATCHPAD, f"{where}: {addr:#x} outside scratchpad"
        assert int(dut.bank_req_way.value) == entry.way, f"{where}: way of {addr:#x}"
        assert int(dut.bank_req_owner.value) == entry.owner, f"{where}: owner of {addr:#x}"
        data = int.from_bytes(self.memory.read(addr, 32), "little")
        resp = BRSP_ECC if addr in self.memory.bad_rows else BRSP_OKAY
        if DEBUG:
            self.dut._log.info(f"c{self.cycle} bank read {addr:#x} rtag {int(dut.bank_req_rtag.value)}")
        self.banks.push(self.cycle, bank, int(dut.bank_req_rtag.value), resp, data)

    # CORE OPS
    def accept_core(self, op):
        guard = op["guard"]
        kind, result = self.model.core_op(op["write"], op["addr"], op["domain"], op["strb"], op["data"],
                                          op["tag"], len(self.unanswered[guard]))
        self.core_outcomes.append((guard, kind))
        if kind == "done":
            self.immediate.append((op["tag"], result))
            if result:
                # a refused op is logged as the core's access
                self.errors_expected.append(
                    (ERR_LOCAL_ACCESS, op["addr"], err_source(TILE, op["domain"], REQUESTER_CORE)))
            return
        reply_cycle = None if op["reply_after"] is None else self.rng.randint(*op["reply_after"])
        self.guards[guard] = dict(op=op, expected=result, sent=False, reply_cycle=reply_cycle,
                                  error=op["error"], reply_data=self.rng.getrandbits(256),
                                  accepted=self.cycle)
        if op.get("late") is not None:
            # A reply that comes after the timeout is dropped as stale
            self.guards[guard]["reply_cycle"] = op["late"]

    def reply_arrived(self, reply):
        error, tag, data = reply
        guard = (tag >> 5) & 3
        entry = self.guards.get(guard)
        live = entry is not None and entry.get("core_tag") == tag and not entry.get("timed_out")
        if live:
            self.blocked.add(self.cycle)
            self.completions.append((entry["op"]["tag"], error, data if not entry["op"]["write"] else None))
            del self.guards[guard]
        else:
            self.unanswered[guard].discard(tag & 31)
            # The stale report takes the error port in the next cycle, so no timeout completes then
            self.blocked.add(self.cycle + 1)
            self.errors_expected.append((ERR_STALE_REPLY, None, None))

    def timeout(self, guard):
        entry = self.guards[guard]
        op = entry["op"]
        self.errors_expected.append((ERR_TIMEOUT, op["addr"], err_source(TILE, op["domain"])))
        entry["timed_out"] = True
        assert entry["sent"], f"cycle {self.cycle}: op of guard {guard} timed out before its packet left"
        self.unanswered[guard].add(entry["core_tag"] & 31)

    def completion(self, tag, error, data):
        where = f"cycle {self.cycle}: core completion tag {tag:#x}"
        if self.immediate and self.immediate[0][0] == tag:
            _, expected_error = self.immediate.popleft()
            assert error == expected_error, f"{where}: error {error}"
            return
        for index, (expected_tag, expected_error, expected_data) in enumerate(self.completions):
            if expected_tag == tag:
                del self.completions[index]
                assert error == expected_error, f"{where}: error {error} expected {expected_error}"
                if expected_data is not None:
                    assert data == expected_data, f"{where}: load data"
                return
        # A timeout completes with error
        guard = (tag >> 5) & 3
        entry = self.guards.get(guard)
        assert entry is not None and entry["op"]["tag"] == tag, f"{where}: completion of no waiting op"
        assert error == 1, f"{where}: timeout completion without error"
        # The op completes in the cycle after it has waited REMOTE_TIMEOUT cycles without a reply, however the
        # register changed meanwhile, or later when a reply, another timeout or a stale report takes that cycle.
        expiry = self.expiry(entry["accepted"])
        assert expiry is not None, f"{where}: timed out before any REMOTE_TIMEOUT since it was taken had passed"
        due = expiry + 1
        while due in self.blocked:
            due += 1
        assert self.cycle == due, (
            f"{where}: timed out {self.cycle - entry['accepted']} cycles after it was taken, expected "
            f"{due - entry['accepted']}")
        self.blocked.add(self.cycle)
        self.timeout(guard)
        # A reply still to come finds no waiting op and is dropped as stale
        del self.guards[guard]

    # RUNNING
    async def run(self, limit=WATCHDOG):
        start = self.cycle
        while self.busy() or self.completions:
            await self.step()
            assert self.cycle - start < limit, "watchdog: traffic did not drain"
        for _ in range(40):
            await self.step()

    async def reset(self, cycles=4):
        dut = self.dut
        self.in_reset = True
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            await Timer(100, unit="ps")
            assert int(dut.out_valid.value) == 0, "request output valid in reset"
            assert int(dut.bank_req_valid.value) == 0, "bank request in reset"
            assert int(dut.remote_req_ready.value) == 0, "core op taken in reset"
            assert int(dut.notify_ready.value) == 0, "drain taken in reset"
            assert int(dut.xfer_available.value) == 0, "transfer slots offered in reset"
            for name in ("remote_rsp_valid", "notify_done", "xfer_released", "err_valid"):
                assert int(getattr(dut, name).value) == 0, f"{name} in reset"
            self.cycle += 1
        pending_commands = list(self.commands)
        self.clear()
        self.commands = deque(pending_commands)
        self.drains = deque()
        self.core_ops = deque()
        self.errors_expected = []
        self.errors_seen = []
        self.outstanding = 0
        self.release_reset = True
        self.in_reset = False

    def summary(self):
        kinds = Counter()
        for _, header, nflits in self.sent_packets:
            name = "core" if header.core else ("READ" if header.opcode == OP_READ else "WRITE")
            kinds[name] += 1
        poisoned = sum(1 for _ in self.poisoned_flits)
        errors = Counter(cls for cls, _, _ in self.errors_seen)
        self.dut._log.info(f"{self.commands_total} commands, packets {dict(kinds)}, {poisoned} poisoned flits, "
                           f"error reports by class {dict(errors)}, {self.cycle} cycles")

    def check_errors(self):
        self.summary()
        expected = Counter((cls, addr, source) for cls, addr, source in self.errors_expected if addr is not None)
        stale = sum(1 for cls, addr, _ in self.errors_expected if cls == ERR_STALE_REPLY)
        seen = Counter((cls, addr, source) for cls, addr, source in self.errors_seen if cls != ERR_STALE_REPLY)
        seen_stale = sum(1 for cls, _, _ in self.errors_seen if cls == ERR_STALE_REPLY)
        assert seen == expected, f"error reports {sorted(seen.items())} expected {sorted(expected.items())}"
        assert seen_stale == stale, f"{seen_stale} stale reports, expected {stale}"

    def check_round_robin(self):
        """Between two packets of one transfer, every transfer with packets before and after sent one."""
        positions = {}
        for index, ident in enumerate(self.sequence):
            positions.setdefault(ident, []).append(index)
        spans = {ident: (places[0], places[-1]) for ident, places in positions.items()}
        for ident, places in positions.items():
            for first, second in zip(places, places[1:]):
                between = set(self.sequence[first + 1:second])
                for other, (start, end) in spans.items():
                    if other == ident or start > first or end < second:
                        continue
                    assert other in between, (
                        f"transfer {ident} sent packets {first} and {second} while transfer {other} waited")


def epoch_flags(dut):
    value = int(dut.lookup_unlanded.value)
    return value & 1, value >> 1


async def start_bench(dut, seed, **kwargs):
    bench = Bench(dut, seed, **kwargs)
    await bench.start()
    return bench


def random_command(rng, kind):
    """A command of one of the argument combinations; returns (size, source, dest, ack)."""
    size = rng.choice([1, 2, 7, 8, 31, 32, 33, 63, 64, 100, 255, 256, 257, 300, 511, 700, 1024, 1500])
    # A local source running past 0xffff leaves the scratchpad, and its transfer stops there.
    local_offset = rng.randrange(0, 0x10000 - size // 2)
    ack_own = own(0x7F00 + 64 * rng.randrange(4))
    if kind == "local_to_remote":
        return size, own(local_offset), remote(REMOTE, rng.randrange(1 << 24)), ack_own
    if kind == "local_to_local":
        return size, own(local_offset), own(rng.randrange(0x8000, 0x10000 - size)), ack_own
    if kind == "local_no_ack":
        return size, own(local_offset), remote(THIRD, rng.randrange(1 << 24)), 0
    if kind == "remote_to_own":
        return size, remote(REMOTE, rng.randrange(1 << 24)), own(local_offset), ack_own
    if kind == "remote_to_third":
        return size, remote(REMOTE, rng.randrange(1 << 24)), remote(THIRD, rng.randrange(1 << 24)), \
            remote(THIRD, 0x40)
    if kind == "remote_ack_elsewhere":  # refused: R15
        return size, remote(REMOTE, rng.randrange(1 << 24)), own(local_offset), remote(THIRD, 0x40)
    if kind == "read_only_dest":
        return size, own(local_offset), remote(READ_ONLY, 0x100), ack_own
    if kind == "other_domain":
        return size, own(0x20000 + rng.randrange(0x200)), remote(REMOTE, 0x100), ack_own
    if kind == "zero_size":
        return 0, own(local_offset), remote(REMOTE, 0x100), ack_own
    if kind == "high_bits":
        return size | (1 << 40), own(local_offset), remote(REMOTE, 0x100), ack_own
    if kind == "dram":
        return size, 0x1000, remote(REMOTE, 0x100), ack_own
    if kind == "alias":
        return size, own(local_offset | (1 << 31)), remote(REMOTE, 0x100), ack_own
    if kind == "ack_dram":
        return size, own(local_offset), remote(REMOTE, 0x100), 0x4000
    raise ValueError(kind)


KINDS_GOOD = ["local_to_remote", "local_to_local", "local_no_ack", "remote_to_own", "remote_to_third"]
KINDS_BAD = ["remote_ack_elsewhere", "read_only_dest", "other_domain", "zero_size", "high_bits", "dram", "alias",
             "ack_dram"]


@cocotb.test()
async def test_transfers_random(dut):
    """Every argument combination with random sizes and alignments, refusals, backpressure and ECC rows."""
    bench = await start_bench(dut, 11)
    rng = bench.rng
    for _ in range(12):
        bench.memory.bad_rows.add(own(rng.randrange(0, 0xF000)) & ~31)
    for _ in range(160):
        kind = rng.choice(KINDS_GOOD * 3 + KINDS_BAD)
        bench.command(*random_command(rng, kind))
    await bench.run()
    assert bench.released_total == bench.commands_total, "every slot released"
    assert int(dut.xfer_available.value) == 1
    bench.check_errors()
    bench.check_round_robin()


@cocotb.test()
async def test_all_slots(dut):
    """Sixty-four long transfers hold every slot; round robin between them at packet boundaries."""
    bench = await start_bench(dut, 12, out_ready=0.9)
    rng = bench.rng
    for index in range(NUM_XFER + 6):
        source = own(rng.randrange(0, 0xE000))
        bench.command(rng.randrange(600, 1200), source, remote(REMOTE, index << 16), own(0x7F00))
    saw_full = False
    while bench.busy():
        await bench.step()
        if bench.outstanding == NUM_XFER:
            saw_full = True
    assert saw_full, "all transfer slots were never held at once"
    await bench.run()
    bench.check_errors()
    bench.check_round_robin()


def counter_lines(bench, count, base=0x7000):
    """Counter lines with a notification word and up to four addresses, some refused."""
    rng = bench.rng
    lines = []
    for number in range(count):
        line = own(base + 64 * number)
        bench.memory.write(line + 16, rng.getrandbits(64).to_bytes(8, "little"))
        addresses = []
        for _ in range(4):
            choice = rng.random()
            if choice < 0.2:
                addr = 0
            elif choice < 0.35:
                addr = remote(READ_ONLY, 0x80)  # refused: no write permission
            elif choice < 0.45:
                addr = remote(REMOTE, 0xFC)  # refused: crosses a 256-byte boundary
            elif choice < 0.7:
                addr = remote(REMOTE, rng.randrange(1 << 20))
            else:
                addr = own(0x9000 + 8 * rng.randrange(64))
            addresses.append(addr)
        bench.memory.write(line + 32, b"".join(addr.to_bytes(8, "little") for addr in addresses))
        lines.append(line)
    return lines


def random_core_op(bench, number, late=0.15):
    rng = bench.rng
    write = rng.randrange(2)
    addr = remote(rng.choice([REMOTE, THIRD]), rng.randrange(1 << 24) & ~31)
    first = rng.randrange(32)
    last = rng.randrange(first, 32)
    strb = ((1 << (last - first + 1)) - 1) << first
    choice = rng.random()
    if write and choice < 0.08:
        strb = 0
    elif write and choice < 0.16 and last - first > 1:
        strb &= ~(1 << (first + 1))
    bench.core(write, addr, strb, rng.getrandbits(256), slot=number % 32, reply_after=(3, 40),
               error=int(rng.random() < 0.2))
    if rng.random() < late:
        bench.core_ops[-1]["late"] = rng.randrange(90, 130)


async def mixed_traffic(dut, seed, commands, drains, core_ops, clock=True):
    bench = await start_bench(dut, seed, out_ready=0.75, bank_ready=0.7, clock=clock)
    rng = bench.rng
    bench.set_timeout(80)
    for _ in range(16):
        bench.memory.bad_rows.add(own(rng.randrange(0, 0x10000)) & ~31)
    lines = counter_lines(bench, drains)
    for number in range(max(commands, drains, core_ops)):
        if number < commands:
            kind = rng.choice(KINDS_GOOD * 3 + KINDS_BAD)
            bench.command(*random_command(rng, kind))
        if number < drains:
            bench.drain(number % 64, lines[number])
        if number < core_ops:
            random_core_op(bench, number)
    await bench.run()
    assert bench.released_total == bench.commands_total, "every slot released"
    bench.check_errors()
    bench.check_round_robin()


@cocotb.test()
async def test_mixed_seeds(dut):
    """Shorter mixes on four more seeds; NI_OUT_SEEDS=first,count runs others by hand."""
    first, count = (int(value) for value in os.environ.get("NI_OUT_SEEDS", "300,4").split(","))
    for seed in range(first, first + count):
        dut._log.info(f"seed {seed}")
        await mixed_traffic(dut, seed, commands=150, drains=10, core_ops=40, clock=(seed == first))


@cocotb.test()
async def test_mixed_random(dut):
    """Transfers, drains and core ops at once, ECC rows, backpressure everywhere."""
    await mixed_traffic(dut, 21, commands=300, drains=24, core_ops=80)


@cocotb.test()
async def test_mixed_random_second_seed(dut):
    """The same mix on another seed."""
    await mixed_traffic(dut, 22, commands=200, drains=16, core_ops=60)


@cocotb.test()
async def test_notifications(dut):
    """Drains with zero to four addresses, refused addresses, mixed with transfers."""
    bench = await start_bench(dut, 13)
    rng = bench.rng
    lines = counter_lines(bench, 10)
    bench.drain(3, own(0x100000))  # no region: nothing sent, logged
    for number, line in enumerate(lines):
        bench.drain(number, line)
        if number % 3 == 0:
            bench.command(*random_command(rng, "local_to_remote"))
    await bench.run()
    bench.check_errors()


@cocotb.test()
async def test_drains_after_unlock(dut):
    """Counter lines of a region whose entry an unlock removed: a drain takes the removed entry's owner and way,
    reads its line and notifies, while a notification address inside the removed region is refused, as its
    lookup is no drain. A line outside the removed entry, and every line once the entry is dropped at the next
    walk's start, is refused as before."""
    regions = list(REGIONS)
    regions[1] = Region()  # own(0x0000), 32 KiB, removed
    bench = await start_bench(dut, 31, regions=regions)
    bench.set_removed(region(own(0x0000), 15, KIND_SCRATCHPAD, OWNER, way=6))
    lines = counter_lines(bench, 8, base=0x4000)
    special = own(0x7FC0)
    bench.memory.write(special + 16, (0x1122334455667788).to_bytes(8, "little"))
    targets = [remote(REMOTE, 0x40), own(0x0200), 0, own(0x9008)]
    bench.memory.write(special + 32, b"".join(addr.to_bytes(8, "little") for addr in targets))
    for number, line in enumerate(lines + [special]):
        bench.drain(number, line)
    bench.drain(20, own(0x20000))  # active entry of another owner and way
    bench.drain(21, own(0x18040))  # outside the removed entry
    await bench.run()
    bench.check_errors()
    sent = [header for _, header, _ in bench.sent_packets]
    assert any(header.target == remote(REMOTE, 0x40) for header in sent), "drain of the removed region sent nothing"
    expected_refused = (ERR_COMMAND_REFUSED, own(0x0200), err_source(TILE, OWNER))
    assert expected_refused in bench.errors_seen, "address in the removed region was not refused"

    # The next walk's start drops the entry: the same lines are refused
    bench.set_removed(None)
    bench.errors_expected = []
    bench.errors_seen = []
    for number, line in enumerate(lines[:3]):
        bench.drain(number, line)
    await bench.run()
    bench.check_errors()
    assert len(bench.errors_seen) == 3


@cocotb.test()
async def test_core_ops(dut):
    """Core remote stores and loads, strobe cases, timeouts with late replies dropped."""
    bench = await start_bench(dut, 14)
    rng = bench.rng
    bench.set_timeout(60)
    for number in range(60):
        random_core_op(bench, number)
    await bench.run()
    bench.check_errors()


@cocotb.test()
async def test_core_replies_far_late(dut):
    """Loads of one address and one guard, each after the last answered, get their RDATA 1,492 cycles after the
    READ left, with new bytes each time, and then stores get their ACKs 300 to 9,000 cycles late, with a
    timeout of 40. Every op answers SLVERR, at its timeout or at once while every generation of its guard
    waits for a reply, and every reply is dropped and logged as stale, however late it comes."""
    bench = await start_bench(dut, 34)
    rng = bench.rng
    bench.set_timeout(40)
    addr = remote(REMOTE, 0x4A0)
    everything = (1 << 32) - 1
    for number in range(100):
        bench.core(0, addr, everything, slot=number % 32, guard=0)
        bench.core_ops[-1]["late"] = 1492
    for number in range(60):
        bench.core(1, addr, everything, rng.getrandbits(256), slot=number % 32, guard=0)
        bench.core_ops[-1]["late"] = rng.randrange(300, 9001)
    await bench.run()
    bench.check_errors()
    outcomes = [kind for _, kind in bench.core_outcomes]
    sent = outcomes.count("packet")
    stale = sum(1 for cls, _, _ in bench.errors_seen if cls == ERR_STALE_REPLY)
    assert len(outcomes) == 160 and sent > 32, f"{sent} of {len(outcomes)} ops sent"
    assert stale == sent, f"{stale} stale replies logged for {sent} late replies"
    refused = outcomes.count("done")
    assert any(first == "done" and second == "packet" for first, second in zip(outcomes, outcomes[1:])), (
        "no op was sent again after one was refused")
    dut._log.info(f"{sent} ops sent, {refused} refused with every generation of the guard waiting")


async def unanswered_op(bench, write, guard, addr):
    """An op on the given guard whose reply never comes; returns the cycle it was taken."""
    bench.core(write, addr, (1 << 32) - 1, bench.rng.getrandbits(256), slot=guard, reply_after=None, guard=guard)
    while guard not in bench.guards:
        await bench.step()
    return bench.guards[guard]["accepted"]


async def step_until(bench, cycle):
    while bench.cycle < cycle:
        await bench.step()


async def answered_by(bench, guards, cycle, what):
    while bench.cycle < cycle and any(guard in bench.guards for guard in guards):
        await bench.step()
    waiting = [guard for guard in guards if guard in bench.guards]
    assert not waiting, f"{what}: guards {waiting} still wait at cycle {bench.cycle}"


@cocotb.test()
async def test_core_timeout_changed(dut):
    """Ops without reply while REMOTE_TIMEOUT changes. Lowered below the cycles already waited (1,976 to 53
    after 1,100 cycles for a store, 1,419 to 77 after 1,273 for a load), the op answers SLVERR in the next
    cycle. Lowered to a value still ahead, raised, or held at 0 and then set, the op times out by the value it
    reaches. Four ops of different ages expire together, one a cycle, when the register falls below all but
    one of them. Every timeout is logged, and a store in time then completes on the same guard."""
    bench = await start_bench(dut, 35)
    addr = remote(REMOTE, 0x600)
    cases = [  # write, guard, first value, then (cycles after the op is taken, value)
        (1, 0, 1976, (1100, 53)),
        (0, 0, 1419, (1273, 77)),
        (1, 1, 1000, (200, 600)),
        (0, 2, 100, (50, 400)),
        (1, 3, 0, (3000, 20)),
    ]
    for write, guard, first, (after, value) in cases:
        what = f"{'store' if write else 'load'} with REMOTE_TIMEOUT {first}, then {value} after {after} cycles"
        bench.set_timeout(first)
        accepted = await unanswered_op(bench, write, guard, addr)
        await step_until(bench, accepted + after)
        assert guard in bench.guards, f"{what}: answered before the change"
        bench.set_timeout(value)
        await answered_by(bench, [guard], bench.expiry(accepted) + 4, what)

    bench.set_timeout(0)
    for guard in range(4):
        accepted = await unanswered_op(bench, guard % 2, guard, addr + 64 * guard)
        await step_until(bench, accepted + 200)
    bench.set_timeout(300)
    await answered_by(bench, range(4), bench.cycle + 120, "four ops after REMOTE_TIMEOUT fell from 0 to 300")

    bench.set_timeout(2000)
    bench.core(1, addr, (1 << 32) - 1, bench.rng.getrandbits(256), reply_after=(5, 30), guard=0)
    await bench.run()
    bench.check_errors()
    timeouts = sum(1 for cls, _, _ in bench.errors_seen if cls == ERR_TIMEOUT)
    assert timeouts == len(cases) + 4, f"{timeouts} timeouts logged"


@cocotb.test()
async def test_core_timer_stops(dut):
    """The guard timers stop at 2^32 - 1. Two waiting ops have their timers, and the checker's counts of their
    cycles, set 5 and 60 cycles short of that while REMOTE_TIMEOUT is 0. When 0xffffffff is written 20 cycles
    later, the first op, whose timer has stopped, times out at once, and the second only once its timer gets
    there."""
    bench = await start_bench(dut, 36)
    timers = dut.u_ni_out.u_core.timer_q
    counts = dut.u_ni_out.u_ni_out_checker.waited_q
    for guard in range(2):
        await unanswered_op(bench, guard, guard, remote(REMOTE, 0x800 + 64 * guard))
    for _ in range(20):
        await bench.step()
    for guard, short in ((0, 5), (1, 60)):
        timers[guard].value = (1 << 32) - short
        counts[guard].value = (1 << 32) - short - 1
        bench.guards[guard]["accepted"] = bench.cycle - ((1 << 32) - short)
    for _ in range(20):
        await bench.step()
    bench.set_timeout((1 << 32) - 1)
    await answered_by(bench, [0], bench.cycle + 4, "timer stopped at its maximum")
    await answered_by(bench, [1], bench.cycle + 44, "timer short of its maximum")
    await bench.run()
    bench.check_errors()


@cocotb.test()
async def test_incarnation(dut):
    """Requests carry the incarnation of the tile that receives the reply."""
    bench = await start_bench(dut, 15)
    await bench.set_incarnation(TILE, 0x3C)
    await bench.set_incarnation(REMOTE, 0x51)
    await bench.set_incarnation(THIRD, 0xA7)
    rng = bench.rng
    for kind in KINDS_GOOD * 4:
        bench.command(*random_command(rng, kind))
    bench.command(64, own(0x100), remote(REMOTE, 0x200), remote(THIRD, 0x40))  # ack on a third tile
    bench.core(1, remote(REMOTE, 0x400), 0xFF, 0x1234)
    await bench.run()
    bench.check_errors()


@cocotb.test()
async def test_reset_mid_transfer(dut):
    """Reset cuts a packet, a drain and core ops; every port takes an access in the first cycle after it."""
    bench = await start_bench(dut, 16)
    rng = bench.rng
    bench.set_timeout(200)
    lines = counter_lines(bench, 4)
    for _ in range(6):
        bench.command(*random_command(rng, "local_to_remote"))
    bench.command(4096, own(0x1000), remote(REMOTE, 0x10000), own(0x7F00))
    for number in range(3):
        bench.core(1, remote(REMOTE, 0x400 + 64 * number), 0xFF, rng.getrandbits(256), slot=number,
                   reply_after=(150, 160))
    bench.drain(1, lines[0])
    while len(bench.sent_packets) < 6 or not bench.packet or not bench.guards:
        await bench.step()
    old_tags = [entry.get("core_tag", entry["expected"].header.core_tag) for entry in bench.guards.values()]
    await bench.reset()
    assert not bench.packet

    # First cycle after reset: a command, a drain and a core op are presented at once
    bench.commands.appendleft((128, own(0x2000), remote(REMOTE, 0x30000), own(0x7F00), OWNER))
    bench.drain(2, lines[1])
    bench.core(0, remote(THIRD, 0x800), 0xF0, slot=9)
    saved = bench.rng.random
    bench.rng.random = lambda: 0.0
    await bench.step()
    bench.rng.random = saved
    assert bench.command_cycles[-1] == bench.cycle, "command not taken in the first cycle after reset"
    assert bench.drain_active == 2, "drain not taken in the first cycle after reset"
    assert bench.guards, "core op not taken in the first cycle after reset"

    # A reply to an op from before the reset finds no waiting op and is dropped
    busy = {guard for guard in bench.guards}
    stale = [tag for tag in old_tags if ((tag >> 5) & 3) not in busy]
    assert stale
    bench.replies[bench.cycle + 3] = (0, stale[0], 0)
    await bench.run()
    bench.check_errors()


async def measure_rate(dut, seed, bank_latency, bank_ready):
    bench = await start_bench(dut, seed, out_ready=1.0, bank_latency=bank_latency, bank_ready=bank_ready)
    bench.command(65536, own(0x0000), remote(REMOTE, 0x100000), own(0x7F00))
    await bench.run()
    assert len(bench.sent_packets) == 256
    active = [entry for entry in bench.out_log if entry[1]]
    first = [entry for entry in active if not entry[2]][0][0]
    last = active[-1][0]
    idle = sum(1 for cycle, fired, _, _ in bench.out_log if first <= cycle <= last and not fired)
    cycles = last - first + 1
    rate = 65536 / cycles
    dut._log.info(f"64 KiB, bank latency {bank_latency}, bank ready {bank_ready}: {cycles} cycles from first to "
                  f"last data flit, {idle} idle, {rate:.2f} B/cycle")
    return idle, rate


@cocotb.test()
async def test_throughput(dut):
    """64 KiB local source with the output always ready and banks at pipeline latency: no idle cycle."""
    idle, rate = await measure_rate(dut, 17, (4, 4), 1.0)
    assert idle == 0, f"{idle} idle cycles between packets"
    assert rate >= 28.0


@cocotb.test()
async def test_throughput_contended(dut):
    """The same with banks that refuse one request in twenty and answer after 4 to 16 cycles."""
    _, rate = await measure_rate(dut, 23, (4, 16), 0.95)
    assert rate >= 28.0


@cocotb.test()
async def test_latency(dut):
    """Cycles from command_valid to the first header and to the last data flit of a 64-byte transfer."""
    bench = await start_bench(dut, 18, out_ready=1.0, bank_latency=(4, 4), bank_ready=1.0)
    for _ in range(5):
        await bench.step()
    bench.commands.append((64, own(0x1000), remote(REMOTE, 0x2000), own(0x7F00), OWNER))
    saved = bench.rng.random
    bench.rng.random = lambda: 0.0
    await bench.step()
    bench.rng.random = saved
    start = bench.command_cycles[0]
    await bench.run()
    sent = [entry for entry in bench.out_log if entry[1]]
    header = sent[0][0] - start
    last = sent[-1][0] - start
    dut._log.info(f"64-byte transfer: header at +{header}, last data flit at +{last} cycles after command_valid")
    assert last <= 20, f"last data flit {last} cycles after the command"


@cocotb.test()
async def test_pull_rate(dut):
    """A remote pull whose source and destination differ in alignment asks for bytes faster than the link."""
    bench = await start_bench(dut, 19, out_ready=1.0, bank_latency=(4, 4), bank_ready=1.0)
    bench.command(16384, remote(REMOTE, 0x10010), own(0x8000), own(0x7F00))
    await bench.run()
    reads = [(cycle, header) for cycle, header, _ in bench.sent_packets if header.opcode == OP_READ]
    cycles = reads[-1][0] - reads[0][0] + 1
    rate = sum(header.nbytes for _, header in reads[:-1]) / (cycles - 1)
    dut._log.info(f"16 KiB pull: {len(reads)} READs in {cycles} cycles, {rate:.1f} B/cycle requested")
    assert rate >= 28.4, "the pull asks for less than the link carries"


@cocotb.test()
async def test_source_region_end(dut):
    """A local source is split at its region's end and stopped where no region grants the rest."""
    bench = await start_bench(dut, 20)
    bench.command(600, own(0x7F80), remote(REMOTE, 0x40), own(0x7F00))  # way 3 into way 4
    bench.command(100, own(0x7FF0), remote(REMOTE, 0x1234), own(0x7F00))  # 16 bytes, then 84
    bench.command(600, own(0xFF00), remote(REMOTE, 0x5000), own(0x7F00))  # stops at 0x10000
    await bench.run()
    targets = [header.target & 0xFFFF for _, header, _ in bench.sent_packets]
    assert 0x1234 in targets and 0x1244 in targets, "packet not split at the region end"
    assert [cls for cls, _, _ in bench.errors_seen] == [ERR_COMMAND_REFUSED]
    assert bench.errors_seen[0][1] == own(0x10000)
    bench.check_errors()


@cocotb.test()
async def test_source_unlanded_by_epoch(dut):
    """A local source looked up before an epoch change stays unlanded in its epoch while its packets wait
    for the banks and then for their row answers; a transfer looked up after the change counts in the new
    epoch."""
    bench = await start_bench(dut, 33, out_ready=1.0, bank_latency=(40, 40), bank_ready=0.0)

    # Banks held: both packets of the transfer are looked up in epoch 0
    bench.command(512, own(0x0100), remote(REMOTE, 0x2000), own(0x7F00))
    for _ in range(40):
        await bench.step()
    assert not bench.commands and not bench.sent_packets, "transfer not held at the banks"
    bench.epoch = 1
    for _ in range(30):
        await bench.step()
        assert epoch_flags(dut) == (1, 0), f"flags {epoch_flags(dut)} while the source waits for its banks"

    # Rows taken, answered only after the fixed latency
    bench.banks.ready = 1.0
    for _ in range(30):
        await bench.step()
        assert epoch_flags(dut) == (1, 0), f"flags {epoch_flags(dut)} while the rows wait for their answers"
    assert not bench.sent_packets, "rows answered before their latency"

    # A second transfer is looked up in epoch 1
    bench.command(64, own(0x9000), remote(REMOTE, 0x3000), own(0x7F00))
    seen_new = False
    while bench.busy() or bench.completions:
        await bench.step()
        seen_new |= epoch_flags(dut)[1] == 1
    for _ in range(40):
        await bench.step()
    assert seen_new, "the transfer looked up after the change never showed in epoch 1"
    assert epoch_flags(dut) == (0, 0), f"flags {epoch_flags(dut)} after every row answered"
    assert len(bench.sent_packets) == 3
    bench.check_errors()
