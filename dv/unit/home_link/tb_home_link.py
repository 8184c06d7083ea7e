"""cocotb tests of scn_home_link: credits each way, whole packets per class, class 3, resets."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

REQUEST, REPLY, PROBE, BAD = 0, 1, 2, 3
CLASSES = 3
BUFFER_FLITS = 8  # input buffer per class (memory tile interface, Network)
MAX_CREDITS = 31  # the network returns at most this many per class
RECEIVERS = ("request_in", "reply_in", "probe_in")
SENDERS = {REPLY: "reply_out", PROBE: "probe_out"}
PERIOD_NS = 10


def packet(rng, cls, number):
    """A packet as (head, tail, poison, data) flits; data carries the class, packet and flit numbers."""
    length = 1 if cls == PROBE else rng.choice([1, 1, 2, 3, 9])
    flits = []
    for index in range(length):
        data = (cls << 248) | (number << 16) | (index << 8) | rng.getrandbits(8)
        flits.append((int(index == 0), int(index == length - 1), int(rng.random() < 0.05), data))
    return flits


class Network:
    """The network's side of both link directions, with the credits it holds and owes."""

    def __init__(self, rng, errors):
        self.rng = rng
        self.errors = errors
        self.held = [0] * CLASSES  # credits the home returned and the network has not used
        self.inject = [deque() for _ in range(CLASSES)]  # flits waiting to enter the home
        self.sending = None  # class whose packet is open on the input link
        self.bad = deque()  # class 3 flits to send
        self.returns = []  # (cycle, class) credits on their way to the home
        self.home_credits = [0] * CLASSES  # credits the network has given the home
        self.received = [[] for _ in range(CLASSES)]
        self.out_open = [False] * CLASSES
        self.rate = 0.7

    def give_initial(self, cycle, per_class):
        for cls in range(CLASSES):
            for _ in range(per_class[cls]):
                self.returns.append((cycle + self.rng.randint(1, 6), cls))

    def credits_now(self, cycle):
        bits = 0
        later = []
        for when, cls in self.returns:
            if when <= cycle and not bits >> cls & 1:
                bits |= 1 << cls
            else:
                later.append((when, cls))
        self.returns = later
        for cls in range(CLASSES):
            if bits >> cls & 1:
                self.home_credits[cls] += 1
                if self.home_credits[cls] > MAX_CREDITS:
                    self.errors.append(f"network gave more than {MAX_CREDITS} class {cls} credits")
        return bits

    def pick_input(self):
        """The flit the network puts on the input link this cycle, or None."""
        if self.bad and self.rng.random() < 0.3:
            return BAD, self.bad.popleft()
        if self.rng.random() > self.rate:
            return None
        order = list(range(CLASSES))
        self.rng.shuffle(order)
        for cls in order:
            if self.inject[cls] and self.held[cls] > 0:
                self.held[cls] -= 1
                return cls, self.inject[cls].popleft()
        return None

    def link_out(self, cycle, cls, flit):
        if cls not in (REPLY, PROBE):
            self.errors.append(f"cycle {cycle}: flit sent in class {cls}")
            return
        if self.home_credits[cls] <= 0:
            self.errors.append(f"cycle {cycle}: class {cls} flit sent without a credit")
        self.home_credits[cls] -= 1
        head, tail = flit[0], flit[1]
        if head == self.out_open[cls]:
            self.errors.append(f"cycle {cycle}: class {cls} packets interleaved on the link")
        self.out_open[cls] = not tail
        self.received[cls].append(flit)
        self.returns.append((cycle + self.rng.randint(1, 8), cls))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.errors = []
        self.cycle = 0
        self.net = Network(random.Random(seed + 1), self.errors)
        self.offers = {cls: deque() for cls in SENDERS}  # flits the home units still have to send
        self.offer = {cls: None for cls in SENDERS}
        self.sent = {cls: [] for cls in SENDERS}  # taken from the senders, in order
        self.expected = [deque() for _ in range(CLASSES)]  # injected and not yet seen at the home side
        self.delivered = [0] * CLASSES
        self.bad_sent = []
        self.bad_seen = []
        self.ready_rate = [0.6, 0.6, 0.6]
        self.send_rate = 0.6
        self.reset = False
        self.init_done = False
        self.first_init_cycle = None
        self.credit_cycles = [[] for _ in range(CLASSES)]
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        dut.noc_out_credit.value = 0
        dut.noc_in_valid.value = 0
        dut.noc_in_class.value = 0
        dut.noc_in_head.value = 0
        dut.noc_in_tail.value = 0
        dut.noc_in_poison.value = 0
        dut.noc_in_data.value = 0
        for name in SENDERS.values():
            getattr(dut, f"{name}_valid").value = 0
            getattr(dut, f"{name}_head").value = 0
            getattr(dut, f"{name}_tail").value = 0
            getattr(dut, f"{name}_poison").value = 0
            getattr(dut, f"{name}_data").value = 0
        for name in RECEIVERS:
            getattr(dut, f"{name}_ready").value = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, PERIOD_NS, unit="ns").start())
        cocotb.start_soon(self.run())

    # STIMULUS
    def queue_output(self, cls, count):
        for _ in range(count):
            self.offers[cls].extend(packet(self.rng, cls, self.rng.getrandbits(24)))

    def queue_input(self, cls, count):
        for _ in range(count):
            flits = packet(self.rng, cls, self.rng.getrandbits(24))
            self.net.inject[cls].extend(flits)
            self.expected[cls].extend(flits)

    def queue_bad(self, count):
        for _ in range(count):
            self.net.bad.append((1, 1, 0, self.rng.getrandbits(256)))

    def drive(self):
        dut = self.dut
        dut.rst_ni.value = int(not self.reset)
        dut.init_done_i.value = int(self.init_done)
        dut.noc_out_credit.value = self.net.credits_now(self.cycle) if not self.reset else 0
        pick = None if self.reset or not self.init_done else self.net.pick_input()
        dut.noc_in_valid.value = int(pick is not None)
        if pick is not None:
            cls, (head, tail, poison, data) = pick
            dut.noc_in_class.value = cls
            dut.noc_in_head.value = head
            dut.noc_in_tail.value = tail
            dut.noc_in_poison.value = poison
            dut.noc_in_data.value = data
            if cls == BAD:
                self.bad_sent.append(data)
        for cls, name in SENDERS.items():
            if self.offer[cls] is None and self.offers[cls] and self.rng.random() < self.send_rate:
                self.offer[cls] = self.offers[cls].popleft()
            flit = self.offer[cls]
            getattr(dut, f"{name}_valid").value = int(flit is not None)
            if flit is not None:
                head, tail, poison, data = flit
                getattr(dut, f"{name}_head").value = head
                getattr(dut, f"{name}_tail").value = tail
                getattr(dut, f"{name}_poison").value = poison
                getattr(dut, f"{name}_data").value = data
        for cls, name in enumerate(RECEIVERS):
            getattr(dut, f"{name}_ready").value = int(self.rng.random() < self.ready_rate[cls])

    def sample(self):
        dut = self.dut
        rst_n = int(dut.rst_ni.value)
        credit = int(dut.noc_in_credit.value)
        if not rst_n:
            if int(dut.noc_out_valid.value) or credit:
                self.errors.append(f"cycle {self.cycle}: link open in reset")
            return
        for cls in range(CLASSES):
            if credit >> cls & 1:
                self.net.held[cls] += 1
                self.credit_cycles[cls].append(self.cycle)
                if self.net.held[cls] > BUFFER_FLITS:
                    self.errors.append(f"cycle {self.cycle}: class {cls} returned more credits than slots")
        if int(dut.noc_out_valid.value):
            flit = (int(dut.noc_out_head.value), int(dut.noc_out_tail.value), int(dut.noc_out_poison.value),
                    int(dut.noc_out_data.value))
            self.net.link_out(self.cycle, int(dut.noc_out_class.value), flit)
        for cls, name in SENDERS.items():
            if self.offer[cls] is not None and int(getattr(dut, f"{name}_ready").value):
                if not self.init_done:
                    self.errors.append(f"cycle {self.cycle}: {name} taken before init was done")
                self.sent[cls].append(self.offer[cls])
                self.offer[cls] = None
        for cls, name in enumerate(RECEIVERS):
            if int(getattr(dut, f"{name}_valid").value) and int(getattr(dut, f"{name}_ready").value):
                flit = (int(getattr(dut, f"{name}_head").value), int(getattr(dut, f"{name}_tail").value),
                        int(getattr(dut, f"{name}_poison").value), int(getattr(dut, f"{name}_data").value))
                want = self.expected[cls].popleft() if self.expected[cls] else None
                if flit != want:
                    self.errors.append(f"cycle {self.cycle}: {name} gave {flit}, expected {want}")
                self.delivered[cls] += 1
        if int(dut.bad_class_o.value):
            self.bad_seen.append(int(dut.bad_class_data.value))

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            self.drive()
            await FallingEdge(self.dut.clk_i)
            self.sample()

    # PHASES
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def bring_up(self, walk=20):
        """Reset, the walk, then the network's first credits to the home."""
        self.reset = True
        self.init_done = False
        await self.cycles(4)
        self.reset = False
        await self.cycles(walk)
        self.init_done = True
        self.first_init_cycle = self.cycle + 1
        self.net.give_initial(self.cycle, [4, BUFFER_FLITS, BUFFER_FLITS])

    async def drain(self, limit=4000):
        for _ in range(limit):
            busy = any(self.expected) or any(self.offers.values()) or any(
                offer is not None for offer in self.offer.values()) or self.net.bad
            if not busy:
                break
            await self.cycles(1)
        await self.cycles(40)

    def lose_state(self):
        """What a reset of the memory tile throws away, on both sides of the link."""
        for cls in range(CLASSES):
            self.expected[cls].clear()
            self.net.inject[cls].clear()
            self.net.held[cls] = 0
            self.net.home_credits[cls] = 0
            self.net.out_open[cls] = False
        self.net.returns = []
        for cls in SENDERS:
            self.offers[cls].clear()
            self.offer[cls] = None
            self.sent[cls] = []
            self.net.received[cls] = []

    def check(self, quiet=True):
        for cls in SENDERS:
            if self.net.received[cls] != self.sent[cls]:
                self.errors.append(f"class {cls}: link carried {len(self.net.received[cls])} flits, "
                                   f"senders gave {len(self.sent[cls])}, or in another order")
        if quiet:
            for cls in range(CLASSES):
                if self.expected[cls]:
                    self.errors.append(f"class {cls}: {len(self.expected[cls])} flits never reached the home")
                if self.net.held[cls] != BUFFER_FLITS:
                    self.errors.append(f"class {cls}: network holds {self.net.held[cls]} credits at rest")
        if self.bad_seen != self.bad_sent:
            self.errors.append(f"class 3 flits reported {len(self.bad_seen)}, sent {len(self.bad_sent)}")
        assert not self.errors, "\n".join(self.errors[:20])


@cocotb.test()
async def test_first_credits(dut):
    """After the walk each class gets its eight credits, one per cycle, and none before."""
    bench = Bench(dut, 1)
    await bench.start()
    await bench.bring_up()
    await bench.cycles(30)
    for cls in range(CLASSES):
        cycles = bench.credit_cycles[cls]
        if len(cycles) != BUFFER_FLITS:
            bench.errors.append(f"class {cls}: {len(cycles)} first credits")
        elif cycles != list(range(cycles[0], cycles[0] + BUFFER_FLITS)) or cycles[0] < bench.first_init_cycle:
            bench.errors.append(f"class {cls}: first credits in cycles {cycles}, init done in {bench.first_init_cycle}")
    bench.check()


async def traffic(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.bring_up()
    for cls in range(CLASSES):
        bench.queue_input(cls, 60)
    for cls in SENDERS:
        bench.queue_output(cls, 80)
    await bench.drain()
    bench.check()
    for cls in range(CLASSES):
        assert bench.delivered[cls] > 0


@cocotb.test()
async def test_traffic(dut):
    """Random packets both ways in every class, with backpressure at the home side."""
    await traffic(dut, 2)


@cocotb.test()
async def test_traffic_again(dut):
    """The same on another seed."""
    await traffic(dut, 3)


@cocotb.test()
async def test_stalls(dut):
    """A home side that takes nothing for a while: the buffers fill and no flit is lost."""
    bench = Bench(dut, 4)
    await bench.start()
    await bench.bring_up()
    bench.ready_rate = [0.0, 0.0, 0.0]
    bench.net.rate = 1.0
    for cls in range(CLASSES):
        bench.queue_input(cls, 20)
    await bench.cycles(200)
    for cls in range(CLASSES):
        assert bench.net.held[cls] == 0, f"class {cls}: network still holds credits with the buffer full"
    bench.ready_rate = [1.0, 0.3, 1.0]
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_class_three(dut):
    """Flits of class 3 take no credit, never reach the home side and are each reported."""
    bench = Bench(dut, 5)
    await bench.start()
    await bench.bring_up()
    bench.queue_bad(12)
    bench.queue_input(REQUEST, 10)
    await bench.drain()
    bench.check()
    assert len(bench.bad_seen) == 12


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset in mid-traffic closes the link at once; after the walk credits restart and traffic runs."""
    bench = Bench(dut, 6)
    await bench.start()
    await bench.bring_up()
    for cls in range(CLASSES):
        bench.queue_input(cls, 40)
    for cls in SENDERS:
        bench.queue_output(cls, 40)
    await bench.cycles(bench.rng.randint(40, 80))
    bench.reset = True
    bench.init_done = False
    await bench.cycles(1)
    bench.lose_state()
    bench.credit_cycles = [[] for _ in range(CLASSES)]
    await bench.cycles(3)
    bench.reset = False
    await bench.cycles(15)
    bench.init_done = True
    bench.first_init_cycle = bench.cycle + 1
    bench.net.give_initial(bench.cycle, [4, BUFFER_FLITS, BUFFER_FLITS])
    for cls in range(CLASSES):
        bench.queue_input(cls, 30)
    for cls in SENDERS:
        bench.queue_output(cls, 30)
    await bench.drain()
    bench.check()
    for cls in range(CLASSES):
        assert bench.credit_cycles[cls][0] >= bench.first_init_cycle


@cocotb.test()
async def test_first_cycle(dut):
    """A flit offered, and one received, in the first cycle each can pass after reset."""
    bench = Bench(dut, 7)
    await bench.start()
    bench.ready_rate = [1.0, 1.0, 1.0]
    bench.send_rate = 1.0
    bench.net.rate = 1.0
    for cls in SENDERS:
        bench.queue_output(cls, 4)
    bench.reset = True
    await bench.cycles(4)
    bench.reset = False
    await bench.cycles(10)
    bench.init_done = True
    bench.net.returns = [(bench.cycle + 1, cls) for cls in range(CLASSES)]
    bench.net.returns += [(bench.cycle + 2 + index, cls) for cls in (REPLY, PROBE) for index in range(7)]
    for cls in range(CLASSES):
        bench.queue_input(cls, 3)
    await bench.drain()
    bench.check()
