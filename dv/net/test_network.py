import random
from collections import deque

import pytest

from dv.net.memory_tile import MemoryTile
from dv.net.network import LinkOut, Network
from dv.net.packet import (
    OP_ACK,
    OP_RDATA,
    OP_READ,
    OP_WRITE,
    REPLY,
    REQUEST,
    Flit,
    Header,
    format_errors,
    make_packet,
    payload_bytes,
    window,
)

WALK = 12


class TileStub:
    """A tile's link as the specification describes it: 8-flit input per class, credits after the walk."""

    def __init__(self, tile, rng, consume=1.0, gaps=0.0, depth=8):
        self.tile = tile
        self.rng = rng
        self.consume = consume  # chance per cycle of freeing an input slot
        self.gaps = gaps  # chance of an idle cycle inside a packet
        self.depth = depth
        self.rst_n = 0
        self.walk = WALK
        self.credits = [0, 0]
        self.to_return = [0, 0]
        self.buffer = [deque(), deque()]
        self.received = []  # (cycle, flit)
        self.send_queue = [deque(), deque()]  # flit lists
        self.sending = [None, None]
        self.sent = []  # (cycle, flit)
        self.cheat = False  # send without credit
        self.cycle = 0

    def reset(self, low):
        self.rst_n = 0 if low else 1
        if low:
            self.walk = WALK
            self.credits = [0, 0]
            self.to_return = [0, 0]
            self.buffer = [deque(), deque()]
            self.send_queue = [deque(), deque()]
            self.sending = [None, None]

    def send(self, flits):
        self.send_queue[flits[0].cls].append(list(flits))

    @property
    def open(self):
        return self.rst_n and self.walk == 0

    def out(self):
        out = LinkOut(rst_n=self.rst_n)
        if not self.rst_n:
            return out
        if self.walk:
            self.walk -= 1
            if self.walk == 0:
                self.to_return = [self.depth, self.depth]
            return out
        for cls in range(2):
            if self.to_return[cls]:
                self.to_return[cls] -= 1
                out.in_credit |= 1 << cls
        classes = [0, 1]
        self.rng.shuffle(classes)
        for cls in classes:
            if self.sending[cls] is None and self.send_queue[cls]:
                self.sending[cls] = self.send_queue[cls].popleft()
            flits = self.sending[cls]
            if not flits or (self.credits[cls] == 0 and not self.cheat):
                continue
            if not flits[0].head and self.rng.random() < self.gaps:
                continue
            flit = flits.pop(0)
            self.credits[cls] -= 1
            self.sent.append((self.cycle, flit))
            out.valid, out.cls, out.head, out.tail = 1, cls, flit.head, flit.tail
            out.poison, out.data = flit.poison, flit.data
            if not flits:
                self.sending[cls] = None
            break
        return out

    def take(self, link_in):
        self.cycle += 1
        if not self.open:
            return
        for cls in range(2):
            self.credits[cls] += link_in.out_credit >> cls & 1
            assert self.credits[cls] <= 31
        if link_in.valid:
            buffer = self.buffer[link_in.cls]
            assert len(buffer) < self.depth, f"tile {self.tile} input class {link_in.cls} overflow"
            flit = Flit(link_in.cls, link_in.head, link_in.tail, link_in.poison, link_in.data)
            buffer.append(flit)
            self.received.append((self.cycle, flit))
        for cls in range(2):
            if self.buffer[cls] and self.rng.random() < self.consume:
                self.buffer[cls].popleft()
                self.to_return[cls] += 1

    def packets(self, cls=None):
        """Received flits grouped into packets per class, checking contiguity."""
        open_packets = {0: None, 1: None}
        done = []
        for _, flit in self.received:
            if cls is not None and flit.cls != cls:
                continue
            current = open_packets[flit.cls]
            if flit.head:
                assert current is None, "head inside an open packet of the same class"
                current = [flit]
            else:
                assert current is not None, "flit outside a packet"
                current.append(flit)
            open_packets[flit.cls] = current
            if flit.tail:
                done.append(current)
                open_packets[flit.cls] = None
        return done


def system(count=4, seed=1, **kwargs):
    rng = random.Random(seed)
    network = Network(range(count), seed=seed, **kwargs)
    stubs = {tile: TileStub(tile, random.Random(seed * 100 + tile)) for tile in range(count)}
    return network, stubs, rng


def run(network, stubs, cycles, start=0, resets=None):
    """resets: cycle -> [(tile, low)]."""
    for cycle in range(start + 1, start + cycles + 1):
        for tile, low in (resets or {}).get(cycle, []):
            stubs[tile].reset(low)
        outs = {tile: stub.out() for tile, stub in stubs.items()}
        ins = network.step(cycle, outs)
        for tile, stub in stubs.items():
            stub.take(ins[tile])
    return start + cycles


def bring_up(network, stubs):
    for stub in stubs.values():
        stub.reset(False)
    return run(network, stubs, WALK + 20)


def write(source, dest, target_offset, nbytes, rng, ack=0):
    header = Header(dest_tile=dest, source_tile=source, opcode=OP_WRITE, length=nbytes - 1,
                    target=window(dest) + target_offset, ack_addr=ack)
    return make_packet(header, bytes(rng.randrange(256) for _ in range(nbytes)))


def ack(source, dest, counter_offset, nbytes):
    header = Header(dest_tile=dest, source_tile=source, opcode=OP_ACK, length=nbytes - 1,
                    target=window(dest) + counter_offset)
    return make_packet(header)


# CREDITS


def test_credits_at_start_up():
    network, stubs, _ = system(depth=8)
    end = bring_up(network, stubs)
    for tile, stub in stubs.items():
        stats = network.stats(tile)
        assert stats.credits_to_tile == [8, 8]
        assert stats.credits_from_tile == [8, 8]
        assert stub.credits == [8, 8]
    assert network.links[0].dest_credits == [8, 8]
    assert not network.violations
    # nothing sent, nothing on the links
    run(network, stubs, 50, end)
    assert network.flits_sent() == 0
    assert all(not stub.received for stub in stubs.values())


def test_credit_accounting_slow_receiver():
    network, stubs, rng = system(depth=6)
    stubs[3].consume = 0.2
    end = bring_up(network, stubs)
    for source in range(3):
        for index in range(20):
            stubs[source].send(write(source, 3, 256 * (index + 20 * source), rng.choice([8, 64, 200, 256]), rng))
            stubs[source].send(ack(source, 3, 64, 64))
    end = run(network, stubs, 6000, end)
    assert not network.violations
    assert not network.format_violations
    assert network.idle()
    stats = network.stats(3)
    assert stats.delivered_packets == [60, 60]
    # every freed slot came back as a credit, so the tile's count equals its buffer again
    for cls in range(2):
        assert stats.credits_from_tile[cls] == stats.delivered_flits[cls] + 8
        assert network.links[3].dest_credits[cls] == 8
    for source in range(3):
        source_stats = network.stats(source)
        for cls in range(2):
            assert source_stats.credits_to_tile[cls] == source_stats.sent_flits[cls] + 6
    # the network's input never held more than its depth: no overflow violation above


def test_flit_without_credit_is_reported():
    network, stubs, rng = system(depth=2, stall=1.0)
    stubs[0].cheat = True
    end = bring_up(network, stubs)
    stubs[0].send(write(0, 1, 0, 256, rng))
    run(network, stubs, 40, end)
    assert any("without a credit" in text for _, text in network.violations)


# LATENCY


@pytest.mark.parametrize("latency", [4, 20])
def test_latency(latency):
    network, stubs, rng = system(latency=latency)
    end = bring_up(network, stubs)
    stubs[0].send(write(0, 1, 0x40, 64, rng))
    run(network, stubs, latency + 40, end)
    packet = network.packets[0]
    assert packet.delivered
    assert [delivered - sent for sent, delivered in zip(packet.sent_cycles, packet.delivered_cycles)] == [
        latency
    ] * 3
    assert len(stubs[1].packets()) == 1


# ORDER AND CONTIGUITY


def test_reordering_within_class_and_contiguity():
    network, stubs, rng = system(seed=7, jitter=24)
    for stub in stubs.values():
        stub.gaps = 0.3
    end = bring_up(network, stubs)
    sent = {REQUEST: [], REPLY: []}
    for index in range(40):
        for source in (0, 1, 2):
            flits = write(source, 3, 256 * (3 * index + source), rng.choice([1, 33, 64, 256]), rng)
            stubs[source].send(flits)
            sent[REQUEST].append(flits)
            flits = ack(source, 3, 64 * index, index + 1)
            stubs[source].send(flits)
            sent[REPLY].append(flits)
    run(network, stubs, 8000, end)
    assert not network.violations
    assert network.idle()
    received = stubs[3].packets()
    for cls in (REQUEST, REPLY):
        got = [packet for packet in received if packet[0].cls == cls]
        assert all(flit.cls == cls for packet in got for flit in packet)
        heads = [packet[0].data for packet in got]
        expected = [packet[0].data for packet in sent[cls]]
        # every packet arrives whole, exactly once
        assert sorted(heads) == sorted(expected)
        by_head = {packet[0].data: packet for packet in sent[cls]}
        for packet in got:
            assert [flit.data for flit in packet] == [flit.data for flit in by_head[packet[0].data]]
        # order across sources and within one source is not kept
        order = [expected.index(head) for head in heads]
        assert order != sorted(order), f"class {cls} was delivered in send order"
        per_source = [expected.index(h) for h in heads if Header.unpack(h).source_tile == 0]
        assert per_source != sorted(per_source)
    # the two classes share the link flit by flit
    classes = [flit.cls for _, flit in stubs[3].received]
    switches = sum(1 for a, b in zip(classes, classes[1:]) if a != b)
    assert switches > 10
    # inside one packet of a class no flit of another packet of that class appears
    stubs[3].packets()


# RESET


def test_sender_reset_closes_packet_with_poisoned_tail():
    network, stubs, rng = system(latency=4)
    stubs[0].gaps = 0.8
    end = bring_up(network, stubs)
    stubs[0].send(write(0, 1, 0, 256, rng))
    # reset tile 0 while its packet is on the link
    for _ in range(200):
        end = run(network, stubs, 1, end)
        if 2 <= len(stubs[0].sent) < 9:
            break
    assert 2 <= len(stubs[0].sent) < 9
    sent_before = len(stubs[0].sent)
    end = run(network, stubs, 60, end, resets={end + 1: [(0, True)]})
    assert network.stats(0).poisoned_tails == 1
    packets = stubs[1].packets()
    assert len(packets) == 1
    packet = packets[0]
    assert len(packet) == sent_before + 1
    closing = packet[-1]
    assert (closing.head, closing.tail, closing.poison) == (0, 1, 1)
    assert not any(flit.poison for flit in packet[:-1])
    # tile 0 comes back and the credit exchange restarts as after power-on
    credits_before = list(network.stats(0).credits_to_tile)
    end = run(network, stubs, WALK + 30, end, resets={end + 1: [(0, False)]})
    assert [after - before for after, before in zip(network.stats(0).credits_to_tile, credits_before)] == [8, 8]
    stubs[0].send(write(0, 1, 0x100, 64, rng))
    run(network, stubs, 60, end)
    assert len(stubs[1].packets()) == 2
    assert not network.violations


def test_receiver_reset_discards_flits_to_it():
    network, stubs, rng = system(latency=20)
    end = bring_up(network, stubs)
    for index in range(4):
        stubs[0].send(write(0, 2, 256 * index, 256, rng))
        stubs[1].send(ack(1, 2, 64, 8))
    # tile 2 resets while packets are in the network and partly delivered
    for _ in range(200):
        end = run(network, stubs, 1, end)
        if stubs[2].received:
            break
    end = run(network, stubs, 2, end)
    end = run(network, stubs, 100, end, resets={end + 1: [(2, True)]})
    stats = network.stats(2)
    assert stats.discarded_flits > 0
    assert stats.delivered_packets[0] + stats.discarded_packets >= 1
    # back out of reset: credits start from zero, new packets arrive whole
    stubs[2].received.clear()
    end = run(network, stubs, WALK + 20, end, resets={end + 1: [(2, False)]})
    assert network.links[2].dest_credits == [8, 8]
    stubs[0].send(write(0, 2, 0x800, 100, rng))
    stubs[1].send(ack(1, 2, 128, 16))
    run(network, stubs, 100, end)
    packets = stubs[2].packets()
    assert len(packets) == 2
    assert all(flit.poison == 0 for packet in packets for flit in packet)
    assert not network.violations


def test_flit_during_reset_is_reported():
    network, stubs, rng = system()
    stubs[1].cheat = True
    stubs[1].walk = 0
    stubs[1].rst_n = 0
    stubs[1].send(write(1, 0, 0, 8, rng))
    # a stub that ignores its reset and drives a flit
    stubs[1].out = lambda: LinkOut(valid=1, head=1, tail=1, rst_n=0)
    run(network, stubs, 3)
    assert any("in reset" in text for _, text in network.violations)


# PACKET RULES AND MEMORY TILE


def test_format_rules():
    rng = random.Random(3)
    good = write(0, 1, 0x40, 64, rng)
    network, stubs, _ = system()
    end = bring_up(network, stubs)
    stubs[0].send(good)
    stubs[0].send(write(0, 0, 0x40, 64, rng))  # to the own tile
    crossing = Header(dest_tile=1, source_tile=0, opcode=OP_WRITE, length=63, target=window(1) + 0xE0)
    stubs[0].send(make_packet(crossing, bytes(64)))
    wrong_class = Header(dest_tile=1, source_tile=0, opcode=OP_ACK, length=7, target=window(1))
    flits = make_packet(wrong_class)
    flits[0].cls = REQUEST
    stubs[0].send(flits)
    run(network, stubs, 200, end)
    broken = {packet.ident: errors for packet, errors in network.format_violations}
    assert 1 not in broken
    assert any("own tile" in text for text in broken.get(2, []))
    assert any("256-byte" in text for text in broken.get(3, []))
    assert any("class" in text for text in broken.get(4, []))
    assert not format_errors(network.packets[0])


def test_memory_tile():
    network = Network(range(2), latency=4, seed=2)
    memory = MemoryTile(latency=10)
    network.attach_model(9, memory)
    stubs = {tile: TileStub(tile, random.Random(tile)) for tile in range(2)}
    end = bring_up(network, stubs)
    data = bytes(range(100))
    header = Header(dest_tile=9, source_tile=0, opcode=OP_WRITE, length=99, target=0x1000_0010,
                    ack_addr=window(0) + 0x80, domain=5, incarnation=3)
    stubs[0].send(make_packet(header, data))
    end = run(network, stubs, 60, end)
    assert memory.read(0x1000_0010, 100) == data
    reply = Header.unpack(stubs[0].packets()[0][0].data)
    assert (reply.opcode, reply.nbytes, reply.target, reply.domain, reply.incarnation) == (
        OP_ACK, 100, window(0) + 0x80, 5, 3)
    assert not reply.failure
    # pull into tile 1, acknowledged there
    header = Header(dest_tile=9, source_tile=1, opcode=OP_READ, length=99, target=0x1000_0010,
                    return_addr=window(1) + 0x200, ack_addr=window(1) + 0x40, domain=5, incarnation=4)
    stubs[1].send(make_packet(header))
    # a core load from tile 0
    header = Header(dest_tile=9, source_tile=0, opcode=OP_READ, length=7, target=0x1000_0018, core=1,
                    core_tag=0x21, domain=2)
    stubs[0].send(make_packet(header))
    run(network, stubs, 80, end)
    rdata = stubs[1].packets()[0]
    reply = Header.unpack(rdata[0].data)
    assert (reply.opcode, reply.target, reply.ack_addr, reply.incarnation) == (
        OP_RDATA, window(1) + 0x200, window(1) + 0x40, 4)
    assert payload_bytes(reply.target, reply.nbytes, rdata[1:])[0] == data
    core = stubs[0].packets()[1]
    reply = Header.unpack(core[0].data)
    assert (reply.opcode, reply.core, reply.core_tag) == (OP_RDATA, 1, 0x21)
    assert payload_bytes(reply.target, 8, core[1:])[0] == data[8:16]
    assert not network.violations
    assert not network.format_violations


# HOLDS AND TESTBENCH PACKETS


def test_hold_delays_until_release_and_reset_drops_held():
    network, stubs, rng = system(seed=5)
    end = bring_up(network, stubs)
    hold = network.hold(lambda header: header.opcode == OP_ACK, limit=1)
    stubs[0].send(ack(0, 1, 64, 8))
    stubs[0].send(ack(0, 1, 128, 8))
    stubs[0].send(write(0, 2, 0x100, 64, rng))
    end = run(network, stubs, 60, end)
    assert len(hold.packets) == 1 and hold.packets[0].header.target == window(1) + 64
    assert not hold.packets[0].delivered
    assert network.idle(), "a held packet counts as in flight"
    assert network.leftovers() == ["1 packets still held"]
    assert len(stubs[1].packets(REPLY)) == 1 and len(stubs[2].packets(REQUEST)) == 1
    released = network.release(hold)
    end = run(network, stubs, 10, end)
    assert released[0].delivered and len(stubs[1].packets(REPLY)) == 2
    assert network.leftovers() == []

    hold = network.hold(lambda header: header.dest_tile == 3)
    stubs[0].send(write(0, 3, 0x200, 32, rng))
    end = run(network, stubs, 40, end)
    assert len(hold.packets) == 1
    end = run(network, stubs, 3, end, resets={end + 1: [(3, True)]})
    assert hold.packets == [] and network.packets[-1].dropped
    assert not stubs[3].received


def test_injected_packet_enters_without_credit():
    network, stubs, _ = system(seed=6, latency=4)
    end = bring_up(network, stubs)
    packet = network.inject(ack(1, 0, 64, 64))
    start = end
    end = run(network, stubs, 20, end)
    assert packet.injected and packet.delivered
    assert packet.delivered_cycles[0] - start <= 4 + 1
    assert network.stats(1).sent_packets == [0, 0] and network.stats(1).credits_to_tile == [8, 8]
    assert not network.violations and network.leftovers() == []


def test_blocked_input_returns_no_credit():
    network, stubs, rng = system(seed=8, depth=4)
    end = bring_up(network, stubs)
    network.links[0].blocked = True
    for index in range(4):
        stubs[0].send(write(0, 1, 256 * index, 64, rng))
    end = run(network, stubs, 100, end)
    assert stubs[0].credits == [0, 4] and not stubs[1].received
    network.links[0].blocked = False
    run(network, stubs, 200, end)
    assert len(stubs[1].packets(REQUEST)) == 4 and stubs[0].credits == [4, 4]


def test_pause_stops_a_packet_partway_and_its_class_behind_it():
    network, stubs, rng = system(seed=9)
    end = bring_up(network, stubs)
    pause = network.pause(lambda header: header.opcode == OP_WRITE and header.dest_tile == 1, after=3)
    stubs[0].send(write(0, 1, 0x100, 256, rng))
    stubs[2].send(write(2, 1, 0x400, 32, rng))
    stubs[2].send(ack(2, 1, 64, 8))
    end = run(network, stubs, 200, end)
    paused = pause.packet
    assert paused is not None and len(paused.delivered_cycles) == 3 and not paused.delivered
    assert len(stubs[1].packets(REQUEST)) == 0 and len(stubs[1].packets(REPLY)) == 1
    network.resume(pause)
    run(network, stubs, 100, end)
    assert paused.delivered and len(stubs[1].packets(REQUEST)) == 2
    assert not network.violations and network.leftovers() == []
