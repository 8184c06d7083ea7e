"""Event unit tests against the cycle model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from dv.model.event_model import NUM_BANKS, NUM_SLOTS, NUM_XFER, PENDING_MAX, EventInputs, EventModel, rotate_pick

SLOT_W = 6
WAY_W = 4
PADDR_W = 40
COMMAND_W = 4 + 4 * 64
ERR_FIRE_OVERFLOW = 10


FOLLOW_PINS = (
    "follow_claim",
    "follow_push",
    "follow_record",
    "follow_release",
    "reserve",
    "reserve_bank",
    "drain_ready",
)


def pack(values, width):
    result = 0
    for index, value in enumerate(values):
        result |= (value & ((1 << width) - 1)) << (index * width)
    return result


def line_address(number):
    return (1 << 39) | (number << 6)


class Bench:
    """Drives one EventInputs a cycle and compares every output with the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = EventModel()
        self.cycle = 0
        self.notified = []
        self.commands = []
        self.errors = []
        self.grants = []
        dut.rst_ni.value = 0
        self.drive(EventInputs())
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))

    def drive(self, inputs):
        dut = self.dut
        dut.slot_claim.value = pack(inputs.claim, 1)
        dut.slot_line.value = pack(inputs.line, PADDR_W)
        dut.slot_free.value = pack(inputs.free, 1)
        dut.slot_freed.value = pack(inputs.freed, SLOT_W)
        # The way and set that a T2 op names, and its drop; the model has no drops
        dut.slot_drop.value = pack(getattr(inputs, "drop", [0] * NUM_BANKS), 1)
        dut.follow_query_way.value = pack(getattr(inputs, "way", [0] * NUM_BANKS), WAY_W)
        dut.follow_query_set.value = pack(getattr(inputs, "bank_set", [0] * NUM_BANKS), SET_W - 3)
        dut.busy_slot.value = pack(inputs.busy_slot, SLOT_W)
        dut.xfer_claim.value = pack(inputs.xfer_claim, 1)
        dut.add_d1.value = pack(inputs.add_d1, 1)
        dut.add_d1_slot.value = pack(inputs.add_d1_slot, SLOT_W)
        dut.add_d2.value = pack(inputs.add_d2, 1)
        dut.add_d2_slot.value = pack(inputs.add_d2_slot, SLOT_W)
        dut.fire.value = pack(inputs.fire, 1)
        dut.fire_slot.value = pack(inputs.fire_slot, SLOT_W)
        dut.command_valid.value = pack(inputs.command_valid, 1)
        dut.command_poison.value = pack(inputs.command_poison, 1)
        dut.command.value = pack(inputs.command, COMMAND_W)
        dut.xfer_available.value = inputs.xfer_available
        dut.xfer_released.value = inputs.xfer_released
        dut.notify_ready.value = inputs.notify_ready
        dut.notify_done.value = inputs.notify_done
        dut.notify_done_slot.value = inputs.notify_done_slot
        for name in FOLLOW_PINS:
            getattr(dut, name).value = 0

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        self.drive(EventInputs())
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        self.model.reset()
        self.dut.rst_ni.value = 1

    async def step(self, inputs):
        """Apply inputs for one cycle and check the outputs of that cycle."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        self.drive(inputs)
        await FallingEdge(dut.clk_i)
        expect = self.model.step(inputs)
        where = f"cycle {self.cycle}"

        assert int(dut.slot_none_free.value) == expect["none_free"], f"{where}: none_free"
        assert int(dut.slot_grant.value) == expect["slot_grant"], (
            f"{where}: slot grant {int(dut.slot_grant.value):#x} expected {expect['slot_grant']:#x}"
        )
        if expect["slot_grant"]:
            assert int(dut.slot_granted.value) == expect["slot_granted"], f"{where}: granted slot"
            self.grants.append(expect["slot_granted"])
        assert int(dut.busy.value) == expect["busy"], (
            f"{where}: busy {int(dut.busy.value):#x} expected {expect['busy']:#x}"
        )
        assert int(dut.xfer_grant.value) == expect["xfer_grant"], f"{where}: transfer grant"
        assert int(dut.ni_command_valid.value) == expect["command_valid"], f"{where}: command valid"
        assert int(dut.xfer_claimed.value) == expect["command_valid"], f"{where}: transfer claimed"
        if expect["command_valid"]:
            assert int(dut.ni_command.value) == expect["command"], f"{where}: command contents"
            self.commands.append(expect["command"])
        if expect["notify"] is None:
            assert int(dut.notify_valid.value) == 0, f"{where}: unexpected notification"
        else:
            assert int(dut.notify_valid.value) == 1, f"{where}: notification missing"
            assert (int(dut.notify_slot.value), int(dut.notify_line.value)) == expect["notify"], (
                f"{where}: notification {int(dut.notify_slot.value)} expected {expect['notify']}"
            )
            if inputs.notify_ready:
                self.notified.append(expect["notify"][0])
        if expect["error"] is None:
            assert int(dut.err_valid.value) == 0, f"{where}: unexpected error report"
        else:
            assert int(dut.err_valid.value) == 1, f"{where}: overflow report missing"
            assert int(dut.err_cls.value) == ERR_FIRE_OVERFLOW
            assert int(dut.err_addr.value) == expect["error"], f"{where}: overflow address"
            self.errors.append(expect["error"])
        return expect


async def start(dut, seed):
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


async def claim_slots(bench, count, first_line=0):
    """Claims from all banks until count slots are held; returns slot -> line."""
    held = {}
    number = first_line
    for _ in range(4 * count + 8):
        if len(held) == count:
            return held
        inputs = EventInputs()
        for bank in range(NUM_BANKS):
            if len(held) + bank < count:
                inputs.claim[bank] = 1
                inputs.line[bank] = line_address(number)
                number += 1
        expect = await bench.step(inputs)
        if expect["slot_grant"]:
            winner = expect["slot_grant"].bit_length() - 1
            held[expect["slot_granted"]] = inputs.line[winner]
    raise AssertionError("watchdog: claims did not finish")


def drain_inputs(outstanding):
    """NI-out takes every notification and finishes the oldest one it holds each cycle."""
    inputs = EventInputs()
    inputs.notify_ready = 1
    if outstanding:
        inputs.notify_done = 1
        inputs.notify_done_slot = outstanding.pop(0)
    return inputs


async def idle(bench, cycles, **fields):
    for _ in range(cycles):
        inputs = EventInputs()
        for name, value in fields.items():
            setattr(inputs, name, value)
        await bench.step(inputs)


@cocotb.test()
async def test_eight_banks_claim(dut):
    """All eight banks claim in one cycle: one grant a cycle, rotating, lowest free slot, then none free."""
    bench = await start(dut, 1)
    winners = []
    number = 0
    for _ in range(NUM_SLOTS + 4):
        inputs = EventInputs()
        inputs.claim = [1] * NUM_BANKS
        inputs.line = [line_address(number + bank) for bank in range(NUM_BANKS)]
        number += NUM_BANKS
        expect = await bench.step(inputs)
        if expect["slot_grant"]:
            winners.append(expect["slot_grant"].bit_length() - 1)
    assert bench.grants == list(range(NUM_SLOTS))
    assert winners[:16] == list(range(8)) * 2
    assert int(dut.slot_none_free.value) == 1

    # A freed slot is granted again
    inputs = EventInputs()
    inputs.free[2] = 1
    inputs.freed[2] = 37
    await bench.step(inputs)
    inputs = EventInputs()
    inputs.claim[6] = 1
    inputs.line[6] = line_address(9999)
    await bench.step(inputs)
    assert bench.grants[-1] == 37


@cocotb.test()
async def test_fires_one_slot(dut):
    """Fires from several banks on one slot in one cycle all count; the slot is busy until drained."""
    bench = await start(dut, 2)
    held = await claim_slots(bench, 4)
    slot = sorted(held)[1]

    inputs = EventInputs()
    inputs.fire = [1] * NUM_BANKS
    inputs.fire_slot = [slot] * 6 + [sorted(held)[2]] * 2
    inputs.busy_slot = [slot] * NUM_BANKS
    await bench.step(inputs)

    # NI-out not yet taking notifications: the slot stays busy
    await idle(bench, 5, busy_slot=[slot] * NUM_BANKS)
    assert int(dut.busy.value) == 0xFF
    assert bench.model.pending[slot] == 6

    # Drain with NI-out answering done three cycles after each notification
    outstanding = []
    for _ in range(60):
        inputs = EventInputs()
        inputs.busy_slot = [slot] * NUM_BANKS
        inputs.notify_ready = 1
        if outstanding and outstanding[0][0] <= bench.cycle:
            inputs.notify_done = 1
            inputs.notify_done_slot = outstanding.pop(0)[1]
        offered = bench.model.offer
        await bench.step(inputs)
        if offered is not None:
            outstanding.append((bench.cycle + 3, offered[0]))
    assert int(dut.busy.value) == 0
    assert bench.model.drained == 8
    assert bench.notified.count(slot) == 6


@cocotb.test()
async def test_busy_adds_in_flight(dut):
    """Adds in D1 or D2 and a fire on its way make the queried slot busy."""
    bench = await start(dut, 3)
    held = await claim_slots(bench, 3)
    slots = sorted(held)
    for field in ("add_d1", "add_d2", "fire"):
        for bank in (0, 5):
            inputs = EventInputs()
            getattr(inputs, field)[bank] = 1
            getattr(inputs, field + "_slot")[bank] = slots[1]
            inputs.busy_slot = [slots[1]] * NUM_BANKS
            inputs.busy_slot[3] = slots[2]
            expect = await bench.step(inputs)
            assert expect["busy"] & (1 << bank)
            await idle(bench, 1)
    inputs = EventInputs()
    inputs.busy_slot = [slots[0]] * NUM_BANKS
    expect = await bench.step(inputs)
    assert expect["busy"] == 0


@cocotb.test()
async def test_drain_order(dut):
    """Pending slots are offered in rotating order, one notification per fire."""
    bench = await start(dut, 4)
    await claim_slots(bench, NUM_SLOTS)
    inputs = EventInputs()
    targets = [5, 17, 40, 63, 17, 2, 5, 40]
    inputs.fire = [1] * NUM_BANKS
    inputs.fire_slot = targets
    await bench.step(inputs)
    outstanding = []
    for _ in range(80):
        inputs = drain_inputs(outstanding)
        offered = bench.model.offer
        await bench.step(inputs)
        if offered is not None:
            outstanding.append(offered[0])
    assert bench.notified == [2, 5, 17, 40, 63, 5, 17, 40], bench.notified


@cocotb.test()
async def test_fire_overflow(dut):
    """A pending count past 63 saturates and logs the overflow with the line address."""
    bench = await start(dut, 5)
    held = await claim_slots(bench, 2)
    slot = sorted(held)[1]
    for _ in range(9):
        inputs = EventInputs()
        inputs.fire = [1] * NUM_BANKS
        inputs.fire_slot = [slot] * NUM_BANKS
        await bench.step(inputs)
    await idle(bench, 2)
    assert bench.model.pending[slot] == PENDING_MAX
    assert bench.errors and bench.errors[0] == held[slot]


@cocotb.test()
async def test_transfer_slots_and_commands(dut):
    """One transfer claim a cycle up to the free count; commands pass one a cycle; poison returns a slot."""
    bench = await start(dut, 6)
    granted = 0
    for _ in range(NUM_XFER + 10):
        inputs = EventInputs()
        inputs.xfer_claim = [1] * NUM_BANKS
        expect = await bench.step(inputs)
        granted += bool(expect["xfer_grant"])
    assert granted == NUM_XFER

    for bank in range(NUM_BANKS):
        inputs = EventInputs()
        inputs.command_valid[bank] = 1
        inputs.command_poison[bank] = int(bank == 3)
        inputs.command[bank] = bench.rng.getrandbits(COMMAND_W)
        await bench.step(inputs)
    assert len(bench.commands) == NUM_BANKS - 1

    # The poisoned command's slot and two released slots go out again
    granted = 0
    for cycle in range(8):
        inputs = EventInputs()
        inputs.xfer_claim = [1] * NUM_BANKS
        inputs.xfer_released = int(cycle < 2)
        expect = await bench.step(inputs)
        granted += bool(expect["xfer_grant"])
    assert granted == 3

    # NI-out may hold claims off
    inputs = EventInputs()
    inputs.xfer_released = 1
    await bench.step(inputs)
    inputs = EventInputs()
    inputs.xfer_claim = [1] * NUM_BANKS
    inputs.xfer_available = 0
    expect = await bench.step(inputs)
    assert expect["xfer_grant"] == 0


async def random_traffic(bench, cycles, notify_ready_chance):
    """Claims, frees of idle slots, adds, fires, drains and commands driven from the model's state."""
    rng = bench.rng
    model = bench.model
    outstanding = []
    number = 10_000 + bench.cycle * 16
    for _ in range(cycles):
        inputs = EventInputs()
        owned = [slot for slot in range(NUM_SLOTS) if model.in_use[slot]]
        freeing = set()
        for bank in range(NUM_BANKS):
            if rng.random() < 0.15:
                inputs.claim[bank] = 1
                inputs.line[bank] = line_address(number)
                number += 1
            if owned:
                inputs.busy_slot[bank] = rng.choice(owned)
                if rng.random() < 0.3:
                    inputs.fire[bank] = 1
                    inputs.fire_slot[bank] = rng.choice(owned)
                if rng.random() < 0.2:
                    inputs.add_d1[bank] = 1
                    inputs.add_d1_slot[bank] = rng.choice(owned)
                if rng.random() < 0.2:
                    inputs.add_d2[bank] = 1
                    inputs.add_d2_slot[bank] = rng.choice(owned)
            if rng.random() < 0.1:
                inputs.xfer_claim[bank] = 1
        # Free only slots with nothing pending, nothing draining and no fire this cycle
        for bank in range(NUM_BANKS):
            if owned and rng.random() < 0.05:
                slot = rng.choice(owned)
                firing = any(inputs.fire[other] and inputs.fire_slot[other] == slot for other in range(NUM_BANKS))
                if not model.slot_busy(slot) and not firing and slot not in freeing:
                    inputs.free[bank] = 1
                    inputs.freed[bank] = slot
                    freeing.add(slot)
        if rng.random() < 0.1:
            bank = rng.randrange(NUM_BANKS)
            inputs.command_valid[bank] = 1
            inputs.command_poison[bank] = int(rng.random() < 0.2)
            inputs.command[bank] = rng.getrandbits(COMMAND_W)
        inputs.xfer_released = int(rng.random() < 0.1 and model.xfer_free < NUM_XFER)
        inputs.notify_ready = int(rng.random() < notify_ready_chance)
        if outstanding and outstanding[0][0] <= bench.cycle and rng.random() < 0.7:
            inputs.notify_done = 1
            inputs.notify_done_slot = outstanding.pop(0)[1]
        offered = model.offer
        await bench.step(inputs)
        if offered is not None and inputs.notify_ready:
            outstanding.append((bench.cycle + rng.randrange(1, 6), offered[0]))
    return outstanding


@cocotb.test()
async def test_random_with_reset(dut):
    """Random traffic, a reset in mid-traffic, and a claim in the first cycle after reset."""
    bench = await start(dut, 7)
    await random_traffic(bench, 600, 0.6)
    assert bench.model.fires_in == sum(bench.model.pending) + bench.model.drained + bench.model.fires_lost
    assert bench.model.drained > 50, f"only {bench.model.drained} drains"
    await bench.reset()
    inputs = EventInputs()
    inputs.claim[4] = 1
    inputs.line[4] = line_address(1)
    await bench.step(inputs)
    assert bench.grants[-1] == 0
    await random_traffic(bench, 600, 0.0)
    assert bench.notified, "no notifications"


# LINES DROPPED BY SET AND WAY
def place(line):
    """(bank, set in the bank) of a line address."""
    line_set = (line >> 6) & ((1 << SET_W) - 1)
    return line_set & 7, line_set >> 3


async def loose_step(bench, inputs):
    """One cycle whose slot ownership the model cannot predict, because it has no drops. The model keeps
    its pending counts and drain order; the table's own outputs are returned."""
    dut = bench.dut
    await RisingEdge(dut.clk_i)
    bench.cycle += 1
    bench.drive(inputs)
    await FallingEdge(dut.clk_i)
    bench.model.step(inputs)
    return int(dut.slot_dropped.value), int(dut.slot_none_free.value), int(dut.slot_granted.value)


async def drop_line(bench, line, way, limit, **fields):
    """Drop a line by set and way from its own bank, then wait up to limit cycles for the bank's drop to be
    done. Returns the cycles waited, or None."""
    bank, bank_set = place(line)
    inputs = EventInputs()
    inputs.drop = [int(other == bank) for other in range(NUM_BANKS)]
    inputs.way = [way] * NUM_BANKS
    inputs.bank_set = [bank_set] * NUM_BANKS
    dropped, _, _ = await loose_step(bench, inputs)
    assert dropped & (1 << bank), "the bank's earlier drop was not done"
    for cycle in range(limit):
        inputs = EventInputs()
        for name, value in fields.items():
            setattr(inputs, name, value)
        dropped, _, _ = await loose_step(bench, inputs)
        if dropped & (1 << bank):
            return cycle
    return None


async def claim_line(bench, line, way):
    """One claim of a line of the given way from its own bank, checked against the model."""
    bank, _ = place(line)
    inputs = EventInputs()
    inputs.claim[bank] = 1
    inputs.line[bank] = line
    inputs.way = [way] * NUM_BANKS
    return await bench.step(inputs)


@cocotb.test()
async def test_free_by_line(dut):
    """Interface specification, Where requests meet: a walk drops a line whose tag entry is uncorrectable. The
    slot of that line, named by set and way, is freed once idle, and no other slot is. Every slot is held by
    lines that share their set in pairs of ways 3 and 9."""
    bench = await start(dut, 21)
    owner = {}
    for index in range(NUM_SLOTS):
        line = line_address(index % 32 + (index // 32) * 4096)
        way = 3 if index < 32 else 9
        expect = await claim_line(bench, line, way)
        assert expect["slot_grant"]
        owner[(line & 0x7FC0, way)] = expect["slot_granted"]
    await idle(bench, 1)
    assert int(dut.slot_none_free.value) == 1

    # An idle line: its slot alone is freed, and a claim takes it
    line = line_address(13)
    waited = await drop_line(bench, line, 9, 20)
    assert waited is not None, "drop of an idle line never done"
    free = owner[(line & 0x7FC0, 9)]
    _, none_free, granted = await loose_step(bench, EventInputs())
    assert none_free == 0 and granted == free, f"slot {free} expected free, table gives {granted} (none {none_free})"
    bench.model.in_use[free] = False
    expect = await claim_line(bench, line, 9)
    assert expect["slot_granted"] == free
    await idle(bench, 2)
    assert int(dut.slot_none_free.value) == 1

    # A line holding no slot: the drop is done and every slot stays in use
    waited = await drop_line(bench, line_address(40), 3, 20)
    assert waited is not None, "drop of a line without a slot never done"
    await idle(bench, 3)
    assert int(dut.slot_none_free.value) == 1

    # A line with pending fires: the drop waits for the drain, then frees the slot
    line = line_address(20 + 4096)
    busy = owner[(line & 0x7FC0, 9)]
    inputs = EventInputs()
    inputs.fire = [1, 1, 1, 0, 0, 0, 0, 0]
    inputs.fire_slot = [busy] * NUM_BANKS
    await bench.step(inputs)
    waited = await drop_line(bench, line, 9, 40)
    assert waited is None, "slot freed with fires pending"
    assert int(dut.slot_none_free.value) == 1
    outstanding = []
    done = None
    for _ in range(60):
        inputs = drain_inputs(outstanding)
        offered = bench.model.offer
        dropped, none_free, granted = await loose_step(bench, inputs)
        if offered is not None:
            outstanding.append(offered[0])
        if dropped & (1 << place(line)[0]):
            done = (none_free, granted)
            break
    assert bench.model.drained == 3, f"{bench.model.drained} of 3 fires drained"
    assert done == (0, busy), f"after the drain the table gives {done}, slot {busy} expected free"
    bench.model.in_use[busy] = False
    await idle(bench, 2)


@cocotb.test()
async def test_drops_of_all_banks(dut):
    """Interface specification, Where requests meet: every bank drops a line in one cycle, while the slot of
    bank 0's line has fires to drain. Lines of the even banks hold slots, and those of the odd banks name
    another way and hold none. Every bank's drop is done once the drain ends, and exactly the slots of the
    even banks' lines are freed."""
    bench = await start(dut, 23)
    owner = {}
    for number in range(NUM_BANKS):
        expect = await claim_line(bench, line_address(number), 5)
        assert expect["slot_grant"]
        owner[number] = expect["slot_granted"]
    await idle(bench, 2)

    inputs = EventInputs()
    inputs.fire[0] = 1
    inputs.fire_slot = [owner[0]] * NUM_BANKS
    await bench.step(inputs)

    inputs = EventInputs()
    inputs.drop = [1] * NUM_BANKS
    inputs.way = [5 if bank % 2 == 0 else 6 for bank in range(NUM_BANKS)]
    inputs.bank_set = [place(line_address(bank))[1] for bank in range(NUM_BANKS)]
    dropped, _, _ = await loose_step(bench, inputs)
    assert dropped == (1 << NUM_BANKS) - 1, f"drops open before any was asked: {dropped:#x}"
    outstanding = []
    done = 0
    for _ in range(100):
        inputs = drain_inputs(outstanding)
        offered = bench.model.offer
        dropped, _, _ = await loose_step(bench, inputs)
        if offered is not None:
            outstanding.append(offered[0])
        done = dropped
        if done == (1 << NUM_BANKS) - 1:
            break
    assert done == (1 << NUM_BANKS) - 1, f"drops done {done:#x}"
    assert bench.model.drained == 1, f"{bench.model.drained} of 1 fire drained"

    # The freed slots are the lowest free ones, so claims take them again in order
    freed = sorted(owner[bank] for bank in range(0, NUM_BANKS, 2))
    for slot in freed:
        bench.model.in_use[slot] = False
    await idle(bench, 1)
    for number, slot in enumerate(freed):
        expect = await claim_line(bench, line_address(64 + number), 5)
        assert expect["slot_grant"] and expect["slot_granted"] == slot, f"claim took {expect}, slot {slot} expected"
    await idle(bench, 2)


# QUEUE FOLLOW-ON ENTRIES
FOLLOW_DEPTH = 2
SET_W = 9  # full size
FOLLOW_W = SET_W + 115
WAY_LSB, LINE_SET_LSB = 68, 115


def record_line(record):
    """(way, set) of a record's descriptor line."""
    return (record >> WAY_LSB) & 0xF, record >> LINE_SET_LSB


class FollowModel:
    """Per-bank follow-on entries as the architecture gives them: a count of entries neither claimed
    nor reserved, a FIFO of records, and a rotating drain that holds its pick until taken."""

    def __init__(self):
        self.free = [FOLLOW_DEPTH] * NUM_BANKS
        self.fifo = [[] for _ in range(NUM_BANKS)]
        self.start = 0
        self.held = None

    def pending(self, bank, way, bank_set, engine):
        """A record of the line {way, set} waits in the bank's FIFO or in NI-in's engine."""
        line = (way, bank_set << 3 | bank)
        return any(record_line(record) == line for record in self.fifo[bank]) or engine == line

    def step(self, claim, push, records, release, reserve, reserve_bank, ready):
        reserve_ready = self.free[reserve_bank] > 0
        hit = [int(reserve and reserve_ready and reserve_bank == bank) for bank in range(NUM_BANKS)]
        grant = [int(claim[bank] and self.free[bank] > hit[bank]) for bank in range(NUM_BANKS)]
        if self.held is not None:
            pick = self.held
        else:
            pick = rotate_pick([bool(f) for f in self.fifo], self.start)
            if pick is not None:
                self.start = (pick + 1) % NUM_BANKS
        shown = None if pick is None else self.fifo[pick][0]
        pop = pick is not None and ready
        self.held = None if (pick is None or ready) else pick
        for bank in range(NUM_BANKS):
            self.free[bank] += release[bank] + int(pop and pick == bank) - hit[bank] - grant[bank]
            assert 0 <= self.free[bank] <= FOLLOW_DEPTH, "bench broke the entry protocol"
        if pop:
            self.fifo[pick].pop(0)
        for bank in range(NUM_BANKS):
            if push[bank]:
                self.fifo[bank].append(records[bank])
        return grant, reserve_ready, shown


async def follow_cycle(bench, follow, claim, push, records, release, reserve, reserve_bank, ready, engine=None):
    dut = bench.dut
    rng = bench.query_rng
    await RisingEdge(dut.clk_i)
    bench.drive(EventInputs())
    # Each pipe asks for a line, often one of its own records or the engine's
    queries = []
    for bank in range(NUM_BANKS):
        known = [record_line(record) for record in follow.fifo[bank]]
        if engine is not None and engine[1] & 7 == bank:
            known.append(engine)
        if known and rng.random() < 0.6:
            way, line_set = rng.choice(known)
            queries.append((way, line_set >> 3))
        else:
            queries.append((rng.randrange(16), rng.randrange(1 << (SET_W - 3))))
    dut.follow_query_way.value = pack([way for way, _ in queries], 4)
    dut.follow_query_set.value = pack([bank_set for _, bank_set in queries], SET_W - 3)
    dut.engine_busy.value = int(engine is not None)
    dut.engine_way.value = 0 if engine is None else engine[0]
    dut.engine_set.value = 0 if engine is None else engine[1]
    dut.follow_claim.value = pack(claim, 1)
    dut.follow_push.value = pack(push, 1)
    dut.follow_record.value = pack(records, FOLLOW_W)
    dut.follow_release.value = pack(release, 1)
    dut.reserve.value = int(reserve)
    dut.reserve_bank.value = reserve_bank
    dut.drain_ready.value = int(ready)
    await FallingEdge(dut.clk_i)
    pending = [int(follow.pending(bank, way, bank_set, engine)) for bank, (way, bank_set) in enumerate(queries)]
    assert int(dut.follow_pending.value) == pack(pending, 1), f"pending records {pending}"
    bench.pending_hits += sum(pending)
    grant, reserve_ready, shown = follow.step(claim, push, records, release, reserve, reserve_bank, ready)
    assert int(dut.follow_grant.value) == pack(grant, 1), "follow-on grant"
    assert int(dut.reserve_ready.value) == int(reserve_ready), "reservation ready"
    assert int(dut.drain_valid.value) == int(shown is not None), "drain valid"
    if shown is not None:
        assert int(dut.drain_record.value) == shown, "drain record out of bank order"
    return grant, reserve_ready, shown


@cocotb.test()
async def test_follow_entries(dut):
    """Follow-on entries split per bank: a core claim and an NI-in reservation never take more than
    the bank holds, records drain in each bank's order, and unused reservations come back."""
    bench = await start(dut, 11)
    bench.query_rng = random.Random(12)
    bench.pending_hits = 0
    follow = FollowModel()
    rng = random.Random(11)
    zero = [0] * NUM_BANKS

    # Bank 3 down to one entry, then NI-in and the pipe want it in one cycle: NI-in wins.
    records = [0] * NUM_BANKS
    records[3] = 0x1234
    await follow_cycle(bench, follow, [0, 0, 0, 1, 0, 0, 0, 0], [0, 0, 0, 1, 0, 0, 0, 0], records, zero, 0, 0, 0)
    grant, ready, _ = await follow_cycle(bench, follow, [0, 0, 0, 1, 0, 0, 0, 0], zero, zero, zero, 1, 3, 0)
    assert ready and grant[3] == 0, "the last entry went to both"
    grant, ready, _ = await follow_cycle(bench, follow, [1] * NUM_BANKS, zero, zero, zero, 1, 3, 0)
    assert not ready and grant[3] == 0 and sum(grant) == NUM_BANKS - 1
    # Those seven grants push now; the reservation on bank 3 is given back unused.
    records = [rng.getrandbits(FOLLOW_W) for _ in range(NUM_BANKS)]
    push = [int(bank != 3) for bank in range(NUM_BANKS)]
    release = [int(bank == 3) for bank in range(NUM_BANKS)]
    await follow_cycle(bench, follow, zero, push, records, release, 0, 0, 0)
    for _ in range(40):
        await follow_cycle(bench, follow, zero, zero, zero, zero, 0, 0, 1)
    assert all(not fifo for fifo in follow.fifo) and follow.free == [FOLLOW_DEPTH] * NUM_BANKS

    # Random traffic: pipes push with their claim, reservations push or release later.
    held = [0] * NUM_BANKS
    pushed = 0
    taken = None
    for cycle in range(3000):
        claim = [int(rng.random() < 0.3) for _ in range(NUM_BANKS)]
        reserve = rng.random() < 0.3
        reserve_bank = rng.randrange(NUM_BANKS)
        ready = rng.random() < 0.4
        use = [int(held[bank] and rng.random() < 0.3) for bank in range(NUM_BANKS)]
        release = [int(use[bank] and rng.random() < 0.3) for bank in range(NUM_BANKS)]
        # Predict the grants from the model state so the pushes can ride with them.
        reserve_ready = follow.free[reserve_bank] > 0
        hit = [int(reserve and reserve_ready and reserve_bank == bank) for bank in range(NUM_BANKS)]
        grant = [int(claim[bank] and follow.free[bank] > hit[bank]) for bank in range(NUM_BANKS)]
        # A pipe pushes one record a cycle: its own claim, else a reserved op of NI-in.
        push = [0] * NUM_BANKS
        for bank in range(NUM_BANKS):
            if grant[bank]:
                push[bank] = 1
                release[bank] = 0
            elif use[bank]:
                held[bank] -= 1
                push[bank] = int(not release[bank])
            else:
                release[bank] = 0
        records = [rng.getrandbits(FOLLOW_W) if push[bank] else 0 for bank in range(NUM_BANKS)]
        pushed += sum(push)
        # NI-in works on the record it took last, the descriptor line in the record
        engine = record_line(taken) if taken is not None and rng.random() < 0.7 else None
        _, _, shown = await follow_cycle(bench, follow, claim, push, records, release, reserve, reserve_bank, ready,
                                         engine)
        if shown is not None and ready:
            taken = shown
        for bank in range(NUM_BANKS):
            held[bank] += hit[bank]
    for bank in range(NUM_BANKS):
        release = [0] * NUM_BANKS
        while held[bank]:
            release[bank] = 1
            held[bank] -= 1
            await follow_cycle(bench, follow, zero, zero, zero, release, 0, 0, 1)
    for _ in range(40):
        await follow_cycle(bench, follow, zero, zero, zero, zero, 0, 0, 1)
    assert follow.free == [FOLLOW_DEPTH] * NUM_BANKS, "entries lost"
    assert pushed > 500, f"only {pushed} records pushed"
    assert bench.pending_hits > 200, f"only {bench.pending_hits} queries met a pending record"
