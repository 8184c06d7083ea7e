import pytest

from dv.home.agents_cache import CachingAgent
from dv.home.agents_memory import SLVERR, AxiMemory
from dv.home.agents_network import UnorderedNetwork
from dv.home.agents_scoreboard import CoherenceError, Scoreboard
from dv.home.agents_system import HomeSystem, RandomTraffic
from dv.model.home import HomeModel, HomeModelError
from dv.model.home_messages import (
    ACK,
    DATA,
    ERR_MALFORMED,
    ERR_NOT_HOMED,
    ERR_POISON,
    ERR_PROBE_TIMEOUT,
    ERR_RECOVERY,
    ERR_STALE_REPLY,
    ERR_UNBLOCK_TIMEOUT,
    ERR_UNKNOWN_TILE,
    GETM,
    GETS,
    GRANT_E,
    GRANT_M,
    GRANT_S,
    PROBE_ACK,
    PROBE_INV,
    PROBE_SHARE,
    PUT_ACK,
    PUTM,
    RDATA,
    READ,
    REQUEST,
    UNBLOCK,
    WRITE,
    Message,
    line_message,
    packet_message,
)
from dv.net.packet import Flit, window

HOME = 64
HOME_INC = 7
TILES = (1, 2, 3, 4)
LINE = 0x40000
DMA = 9


def incarnation(tile):
    return 0x10 + tile


class Home:
    """The model acting as the home, driven by hand: DRAM answers at once from a dictionary."""

    def __init__(self, sets=16, caching=TILES, acting=True, recovery=False, probe_timeout=1000,
                 unblock_timeout=1000, configure=True):
        self.model = HomeModel(HOME, sets=sets, acting=acting, seed=3)
        if configure:
            self.model.configure(caching_tiles=caching, incarnation=HOME_INC, probe_timeout=probe_timeout,
                                 unblock_timeout=unblock_timeout, recovery=recovery)
        self.cycle = 0
        self.dram = {}
        self.read_errors = set()
        self.write_errors = set()
        self.writes = []

    def tick(self, cycles=1):
        self.cycle += cycles
        self.model.advance(self.cycle)

    def send(self, message):
        self.cycle += 1
        self.model.packet_in(message, self.cycle)

    def line(self, line):
        return bytes(self.dram.get(line + offset, 0) for offset in range(64))

    def run(self):
        """Performs every action the home may take until it has none; returns the messages it sent."""
        sent = []
        while True:
            self.cycle += 1
            actions = self.model.allowed(self.cycle)
            if not actions:
                return sent
            action = actions[0]
            self.model.perform(action, self.cycle)
            if action.kind == "send":
                sent.append(action.message)
                continue
            access = action.access
            self.cycle += 1
            if access.write:
                failed = any(line in self.write_errors for line in access.lines)
                if not failed:
                    for beat, (data, strobe) in enumerate(zip(access.data, access.strobes)):
                        for lane in range(32):
                            if strobe >> lane & 1:
                                self.dram[access.addr + 32 * beat + lane] = data[lane]
                self.writes.append((access.addr, access.beats, failed))
                self.model.dram_write_response(access.ident, SLVERR if failed else 0, self.cycle)
            else:
                data = [bytes(self.dram.get(access.addr + 32 * beat + lane, 0) for lane in range(32))
                        for beat in range(access.beats)]
                responses = [SLVERR if access.addr + 64 * (beat // 2) in self.read_errors else 0
                             for beat in range(access.beats)]
                self.model.dram_read_data(access.ident, data, responses, self.cycle)


def get(kind, tile, line=LINE, tag=1, gen=1, inc=None):
    return line_message(kind, line, dest_tile=HOME, source_tile=tile, req_tag=tag, req_gen=gen,
                        incarnation=incarnation(tile) if inc is None else inc)


def putm(tile, data, line=LINE, tag=0, gen=1, inc=None, word_poison=0):
    return line_message(PUTM, line, data, dest_tile=HOME, source_tile=tile, req_tag=tag, req_gen=gen,
                        incarnation=incarnation(tile) if inc is None else inc, word_poison=word_poison)


def answer(probe, kept=0, data=None, inc=None, word_poison=0):
    header = probe.header
    tile = header.dest_tile
    return line_message(PROBE_ACK, header.target, data, dest_tile=HOME, source_tile=tile,
                        incarnation=incarnation(tile) if inc is None else inc, home_tag=header.home_tag,
                        home_gen=header.home_gen, home_inc=header.home_inc, kept=kept, dirty=int(data is not None),
                        word_poison=word_poison if data is not None else 0)


def unblock(data):
    header = data.header
    return line_message(UNBLOCK, header.target, dest_tile=HOME, source_tile=header.dest_tile,
                        home_tag=header.home_tag, home_gen=header.home_gen, home_inc=header.home_inc)


def dma_read(addr, nbytes, noncoherent=False, tile=DMA):
    return packet_message(READ, addr, nbytes, dest_tile=HOME, source_tile=tile, incarnation=3,
                          return_addr=window(tile) | 0x1000 | addr % 256, noncoherent=int(noncoherent))


def dma_write(addr, data, noncoherent=False, tile=DMA, ack=True):
    return packet_message(WRITE, addr, len(data), data, dest_tile=HOME, source_tile=tile, incarnation=3,
                          ack_addr=window(tile) | 0x2000 if ack else 0, noncoherent=int(noncoherent))


def kinds(messages):
    return [(message.kind, message.header.dest_tile) for message in messages]


def only(messages, kind):
    found = [message for message in messages if message.kind == kind]
    assert len(found) == 1, kinds(messages)
    return found[0]


def grant(home, kind, tile, line=LINE, tag=1):
    """A Get that the home grants at once (no holder to probe), installed with its UNBLOCK."""
    home.send(get(kind, tile, line, tag))
    data = only(home.run(), DATA)
    home.send(unblock(data))
    assert home.run() == []
    return data


def owned(home, tile, value=0x5A, line=LINE):
    """Line owned M by tile, with DRAM holding value in every byte."""
    home.dram.update({line + offset: value for offset in range(64)})
    grant(home, GETM, tile, line)
    assert home.model.directory(line) == ("O", tile, incarnation(tile))


# DECISIONS: GETS AND GETM


def test_gets_no_entry_is_granted_e():
    home = Home()
    home.dram.update({LINE + offset: offset for offset in range(64)})
    data = grant(home, GETS, 1)
    assert data.header.grant == GRANT_E and data.payload == bytes(range(64))
    assert data.header.incarnation == incarnation(1) and data.header.home_inc == HOME_INC
    assert home.model.directory(LINE) == ("O", 1, incarnation(1))


def test_gets_of_shared_line_adds_a_sharer():
    home = Home()
    grant(home, GETS, 1)
    home.send(get(GETS, 2))
    first = home.run()
    assert kinds(first) == [(PROBE_SHARE, 1)]
    home.send(answer(first[0], kept=1))
    data = only(home.run(), DATA)
    assert data.header.grant == GRANT_S
    home.send(unblock(data))
    home.run()
    assert home.model.directory(LINE) == ("S", {1, 2})
    data = grant(home, GETS, 3)
    assert data.header.grant == GRANT_S
    assert home.model.directory(LINE) == ("S", {1, 2, 3})


def test_gets_owner_dirty_answer_goes_to_requester_and_dram():
    home = Home()
    owned(home, 1)
    home.send(get(GETS, 2))
    probe = only(home.run(), PROBE_SHARE)
    dirty = bytes([0xC3] * 64)
    home.send(answer(probe, kept=1, data=dirty))
    sent = home.run()
    assert only(sent, DATA).payload == dirty and only(sent, DATA).header.grant == GRANT_S
    assert home.line(LINE) == dirty
    home.send(unblock(only(sent, DATA)))
    home.run()
    assert home.model.directory(LINE) == ("S", {1, 2})


def test_gets_owner_not_present_reads_dram():
    home = Home()
    owned(home, 1, value=0x11)
    home.send(get(GETS, 2))
    probe = only(home.run(), PROBE_SHARE)
    home.send(answer(probe, kept=0))
    data = only(home.run(), DATA)
    assert data.payload == bytes([0x11] * 64) and data.header.grant == GRANT_S
    home.send(unblock(data))
    home.run()
    assert home.model.directory(LINE) == ("S", {2})


def test_get_of_own_entry_is_granted_without_probe():
    home = Home()
    grant(home, GETS, 1)
    data = grant(home, GETS, 1, tag=2)
    assert data.header.grant == GRANT_E
    data = grant(home, GETM, 1, tag=3)
    assert data.header.grant == GRANT_M
    assert home.model.directory(LINE) == ("O", 1, incarnation(1))


def test_get_of_own_entry_with_another_incarnation_probes_the_tile():
    home = Home()
    grant(home, GETM, 1)
    home.send(get(GETS, 1, inc=0x55))
    probe = only(home.run(), PROBE_SHARE)
    assert probe.header.dest_tile == 1
    home.send(answer(probe, kept=0, inc=0x55))
    data = only(home.run(), DATA)
    assert data.header.grant == GRANT_S
    home.send(unblock(data))
    home.run()
    assert home.model.directory(LINE) == ("S", {1})


def test_getm_invalidates_every_other_sharer():
    home = Home()
    for tile in (1, 2, 3):
        home.send(get(GETS, tile))
        sent = home.run()
        for probe in [message for message in sent if message.kind == PROBE_SHARE]:
            home.send(answer(probe, kept=1))
            sent += home.run()
        home.send(unblock(only(sent, DATA)))
        home.run()
    assert home.model.directory(LINE) == ("S", {1, 2, 3})
    home.send(get(GETM, 2, tag=4))
    probes = home.run()
    assert sorted(kinds(probes)) == [(PROBE_INV, 1), (PROBE_INV, 3)]
    home.send(answer(probes[0]))
    assert [message.kind for message in home.run()] == []
    home.send(answer(probes[1]))
    data = only(home.run(), DATA)
    assert data.header.grant == GRANT_M
    home.send(unblock(data))
    home.run()
    assert home.model.directory(LINE) == ("O", 2, incarnation(2))


def test_getm_of_owned_line_takes_the_dirty_answer():
    home = Home()
    owned(home, 1)
    home.send(get(GETM, 2))
    probe = only(home.run(), PROBE_INV)
    dirty = bytes(range(100, 164))
    home.send(answer(probe, data=dirty))
    data = only(home.run(), DATA)
    assert data.payload == dirty and data.header.grant == GRANT_M
    assert home.line(LINE) == dirty
    home.send(unblock(data))
    home.run()
    assert home.model.directory(LINE) == ("O", 2, incarnation(2))


def test_dirty_answer_of_another_incarnation_counts_as_clean():
    home = Home()
    owned(home, 1, value=0x22)
    home.send(get(GETM, 2))
    probe = only(home.run(), PROBE_INV)
    home.send(answer(probe, data=bytes([0x99] * 64), inc=0x77))
    data = only(home.run(), DATA)
    assert data.payload == bytes([0x22] * 64)
    assert home.line(LINE) == bytes([0x22] * 64)


# DECISIONS: PUTM, READ AND WRITE


def test_putm_of_owner_writes_then_acknowledges():
    home = Home()
    owned(home, 1)
    home.send(putm(1, bytes([0xAB] * 64)))
    ack = only(home.run(), PUT_ACK)
    assert not ack.header.failure and ack.header.req_tag == 0
    assert home.line(LINE) == bytes([0xAB] * 64)
    assert home.model.directory(LINE) is None


def test_putm_with_poisoned_words_keeps_dram_words():
    home = Home()
    owned(home, 1, value=0x10)
    home.send(putm(1, bytes([0xAB] * 64), word_poison=0x81))
    only(home.run(), PUT_ACK)
    assert home.line(LINE) == bytes([0x10] * 8 + [0xAB] * 48 + [0x10] * 8)


@pytest.mark.parametrize("case", ["no entry", "other owner", "old incarnation"])
def test_stale_putm_is_acknowledged_without_write(case):
    home = Home()
    if case == "other owner":
        owned(home, 2)
    elif case == "old incarnation":
        owned(home, 1)
    home.send(putm(1, bytes([0xAB] * 64), inc=0x66 if case == "old incarnation" else None))
    ack = only(home.run(), PUT_ACK)
    assert not ack.header.failure
    assert home.line(LINE) != bytes([0xAB] * 64)
    assert home.model.counters()["COUNT_PUTM_STALE"] == (1, 1)


def test_read_of_owned_line_returns_dirty_data_and_leaves_sharer():
    home = Home()
    owned(home, 1)
    home.send(dma_read(LINE + 8, 16))
    probe = only(home.run(), PROBE_SHARE)
    dirty = bytes(range(64))
    home.send(answer(probe, kept=1, data=dirty))
    rdata = only(home.run(), RDATA)
    assert rdata.payload == dirty[8:24] and not rdata.header.failure
    assert home.line(LINE) == dirty
    assert home.model.directory(LINE) == ("S", {1})


def test_read_with_bad_word_in_dirty_answer_fails():
    home = Home()
    owned(home, 1)
    home.send(dma_read(LINE, 8))
    probe = only(home.run(), PROBE_SHARE)
    home.send(answer(probe, kept=0, data=bytes(64), word_poison=0x40))
    rdata = only(home.run(), RDATA)
    assert rdata.header.failure and rdata.header.error and rdata.payload is None


def test_write_to_shared_line_invalidates_and_writes_its_bytes():
    home = Home()
    home.dram.update({LINE + offset: 0xEE for offset in range(64)})
    grant(home, GETS, 1)
    home.send(get(GETS, 2))
    probe = only(home.run(), PROBE_SHARE)
    home.send(answer(probe, kept=1))
    home.send(unblock(only(home.run(), DATA)))
    home.run()
    home.send(dma_write(LINE + 4, b"\x01\x02\x03"))
    probes = home.run()
    assert sorted(kinds(probes)) == [(PROBE_INV, 1), (PROBE_INV, 2)]
    for probe in probes:
        home.send(answer(probe))
    ack = only(home.run(), ACK)
    assert ack.header.nbytes == 3 and not ack.header.failure
    assert home.line(LINE)[:8] == bytes([0xEE] * 4 + [1, 2, 3, 0xEE])
    assert home.model.directory(LINE) is None


def test_write_to_owned_line_merges_dirty_answer_under_its_bytes():
    home = Home()
    owned(home, 1)
    home.send(dma_write(LINE + 60, bytes([7] * 8)))
    probe = only(home.run(), PROBE_INV)
    home.send(answer(probe, data=bytes([0x44] * 64)))
    assert only(home.run(), ACK).header.nbytes == 8
    assert home.line(LINE) == bytes([0x44] * 60 + [7] * 4)
    assert home.line(LINE + 64)[:4] == bytes([7] * 4)


def test_packet_of_several_lines_probes_each_and_replies_once():
    home = Home()
    owned(home, 1, line=LINE + 64)
    home.dram.update({LINE + offset: 3 for offset in range(64)})
    home.send(dma_read(LINE + 32, 96))
    probe = only(home.run(), PROBE_SHARE)
    home.send(answer(probe, kept=0, data=bytes([9] * 64)))
    rdata = only(home.run(), RDATA)
    assert rdata.payload == bytes([3] * 32 + [9] * 64)


def test_write_without_ack_address_frees_its_entries():
    home = Home()
    home.send(dma_write(LINE, bytes([5] * 64), ack=False))
    assert home.run() == []
    assert home.line(LINE) == bytes([5] * 64)
    assert not home.model.busy()


# CHAINS


def test_second_get_waits_for_unblock_of_the_first():
    home = Home()
    home.send(get(GETM, 1))
    home.send(get(GETM, 2))
    first = only(home.run(), DATA)
    assert first.header.dest_tile == 1
    assert home.run() == []
    home.send(unblock(first))
    probe = only(home.run(), PROBE_INV)
    assert probe.header.dest_tile == 1


def test_requests_of_one_line_run_in_taken_order():
    home = Home()
    owned(home, 1)
    home.send(putm(1, bytes([0xAB] * 64)))
    home.send(get(GETS, 2))
    sent = home.run()
    assert kinds(sent)[0] == (PUT_ACK, 1)
    assert only(sent, DATA).header.grant == GRANT_E


def test_checker_refuses_a_probe_before_the_chain_allows_it():
    home = Home(acting=False)
    model = home.model
    model.packet_in(get(GETM, 1), 1)
    model.packet_in(get(GETM, 2), 2)
    model.dram_read(0, LINE, 2, 3)
    model.dram_read_data(0, [bytes(32)] * 2, [0, 0], 10)
    data = line_message(DATA, LINE, bytes(64), dest_tile=1, source_tile=HOME, req_tag=1, req_gen=1,
                        incarnation=incarnation(1), home_tag=4, home_gen=1, home_inc=HOME_INC, grant=GRANT_M)
    model.packet_out(data, 12)
    probe = line_message(PROBE_INV, LINE, dest_tile=1, source_tile=HOME, home_tag=5, home_gen=1,
                         home_inc=HOME_INC)
    with pytest.raises(HomeModelError, match="no transaction sends"):
        model.packet_out(probe, 13)
    model.packet_in(unblock(data), 14)
    model.packet_out(probe, 15)


# DIRECTORY EVICTION


def set_lines(count, sets=1):
    return [LINE + 64 * sets * index for index in range(count)]


def test_eviction_probes_victim_holders_and_frees_its_entry():
    home = Home(sets=1)
    lines = set_lines(9)
    for index, line in enumerate(lines[:8]):
        grant(home, GETM, 1 + index % 4, line)
    home.send(get(GETS, 2, lines[8]))
    sent = home.run()
    probe = only(sent, PROBE_INV)
    victim = probe.header.target
    assert victim in lines[:8]
    assert home.model.counters()["COUNT_EVICTIONS"] == (1, 1)
    home.send(answer(probe, data=bytes([0x31] * 64)))
    sent += home.run()
    data = only(sent, DATA)
    home.send(unblock(data))
    home.run()
    assert home.line(victim) == bytes([0x31] * 64)
    assert home.model.directory(victim) is None
    assert home.model.directory(lines[8]) == ("O", 2, incarnation(2))


def test_eviction_waits_while_every_line_of_the_set_is_busy():
    home = Home(sets=1)
    lines = set_lines(10)
    datas = []
    for index, line in enumerate(lines[:8]):
        home.send(get(GETM, 1 + index % 4, line, tag=index))
        datas.append(only(home.run(), DATA))
    home.send(get(GETS, 1, lines[8], tag=9))
    assert home.run() == []
    home.send(get(GETS, 2, lines[9], tag=10))
    assert home.run() == []
    home.send(unblock(datas[3]))
    probe = only(home.run(), PROBE_INV)
    assert probe.header.target == lines[3]


def test_checker_accepts_any_non_busy_victim():
    for victim_index in (0, 5):
        home = Home(sets=1, acting=False)
        model = home.model
        lines = set_lines(9)
        cycle = 0
        for index, line in enumerate(lines[:8]):
            tile = 1 + index % 4
            model.packet_in(get(GETM, tile, line), cycle + 1)
            model.dram_read(0, line, 2, cycle + 2)
            model.dram_read_data(0, [bytes(32)] * 2, [0, 0], cycle + 3)
            data = line_message(DATA, line, bytes(64), dest_tile=tile, source_tile=HOME, req_tag=1, req_gen=1,
                                incarnation=incarnation(tile), home_tag=index, home_gen=1, home_inc=HOME_INC,
                                grant=GRANT_M)
            model.packet_out(data, cycle + 4)
            model.packet_in(unblock(data), cycle + 5)
            cycle += 5
        model.packet_in(get(GETS, 2, lines[8]), 100)
        victim = lines[victim_index]
        owner = 1 + victim_index % 4
        probe = line_message(PROBE_INV, victim, dest_tile=owner, source_tile=HOME, home_tag=20, home_gen=1,
                             home_inc=HOME_INC)
        model.packet_out(probe, 101)
        assert model.counters()["COUNT_EVICTIONS"] == (1, 1)
        stranger = Message(probe.header.copy(dest_tile=owner % 4 + 1))
        with pytest.raises(HomeModelError):
            model.packet_out(stranger, 102)


# RECOVERY MODE, ERRORS AND STALE ANSWERS


def test_recovery_mode_refuses_gets_and_coherent_packets_and_writes_putm():
    home = Home(recovery=True)
    home.send(get(GETS, 1))
    data = only(home.run(), DATA)
    assert data.header.failure and data.header.error and data.payload is None and data.header.grant == 0
    home.send(putm(9, bytes([0x3C] * 64)))
    assert not only(home.run(), PUT_ACK).header.failure
    assert home.line(LINE) == bytes([0x3C] * 64)
    home.send(dma_read(LINE, 8))
    assert only(home.run(), RDATA).header.failure
    home.send(dma_read(LINE, 8, noncoherent=True))
    assert only(home.run(), RDATA).payload == bytes([0x3C] * 8)
    classes = [report.cls for report in home.model.errors()]
    assert classes == [ERR_RECOVERY, ERR_RECOVERY]


def test_home_leaves_reset_in_recovery_mode():
    home = Home()
    owned(home, 1)
    home.model.reset(home.cycle)
    assert home.model.directory(LINE) is None
    assert home.model.write_register("HOME_CONTROL", 1) is False
    home.model.configure(caching_tiles=TILES, incarnation=HOME_INC + 1, recovery=True)
    home.send(get(GETS, 2))
    assert only(home.run(), DATA).header.failure


def test_refusals_in_order_of_the_checks():
    home = Home(caching=(1, 2))
    home.model.write_register("HOME_CONTROL", 0)
    home.model.write_register("HOME_GEOMETRY", (HOME - 1) | 1 << 8 | 1 << 16)
    home.model.write_register("HOME_CONTROL", 1)
    home.send(get(GETS, 7, line=LINE))  # page bit 12 clear: homed at the other memory tile
    home.send(get(GETS, 7, line=LINE + 0x1000))
    home.send(putm(7, bytes(64), line=LINE + 0x1000))
    sent = home.run()
    assert [message.header.failure for message in sent] == [1, 1, 1]
    assert [report.cls for report in home.model.errors()] == [ERR_NOT_HOMED, ERR_UNKNOWN_TILE, ERR_UNKNOWN_TILE]


def test_malformed_and_poisoned_packets_are_dropped():
    home = Home()
    bad = get(GETS, 1)
    bad.header.opcode = 7
    home.send(bad)
    home.send(Message(get(GETS, 1).header.copy(target=LINE + 8)))
    probe_class = get(GETS, 1)
    probe_class.cls = 2
    home.send(probe_class)
    poisoned = get(GETS, 1)
    poisoned.poison = [1]
    home.send(poisoned)
    putm_cut = putm(1, bytes(64))
    putm_cut.poison = [0, 0, 1]
    home.send(putm_cut)
    assert home.run() == []
    assert [report.cls for report in home.model.errors()] == [ERR_MALFORMED] * 3 + [ERR_POISON] * 2
    assert home.model.counters()["COUNT_GETS"] == (0, 0)


def test_write_with_poisoned_flit_writes_other_rows_and_fails():
    home = Home()
    message = dma_write(LINE, bytes([6] * 64), noncoherent=True)
    message.poison = [0, 0, 1]
    home.send(message)
    ack = only(home.run(), ACK)
    assert ack.header.failure and ack.header.nbytes == 64
    assert home.line(LINE) == bytes([6] * 32 + [0] * 32)
    assert [report.cls for report in home.model.errors()] == [ERR_POISON]


def malformed_write(addr, data, extra, noncoherent=False):
    """A WRITE with one data flit too many (extra) or its last data flit left out."""
    flits = dma_write(addr, data, noncoherent=noncoherent).flits()
    if extra:
        flits[-1].tail = 0
        flits.append(Flit(REQUEST, 0, 1, 0, int.from_bytes(bytes([0xEE] * 32), "little")))
    else:
        flits = flits[:-1]
        flits[-1].tail = 1
    return Message.from_flits(flits)


def test_write_with_a_data_flit_too_few_or_too_many_owes_no_reply():
    home = Home()
    home.send(malformed_write(LINE, bytes([4] * 128), extra=False, noncoherent=True))
    home.send(malformed_write(LINE + 0x100, bytes([5] * 96), extra=True))
    assert home.run() == []
    # the acting model lands the rows before the flit that broke the length
    assert home.line(LINE) + home.line(LINE + 0x40) == bytes([4] * 64 + [0] * 64)
    assert home.line(LINE + 0x100) + home.line(LINE + 0x140) == bytes([5] * 64 + [0] * 64)
    assert [report.cls for report in home.model.errors()] == [ERR_MALFORMED] * 2
    assert home.model.counters()["COUNT_WRITES"] == (0, 2)


def test_checker_leaves_the_agreeing_rows_of_a_malformed_write_free():
    for written in (0, 0xFFFFFFFF):
        model = Home(acting=False).model
        model.packet_in(malformed_write(LINE, bytes([4] * 128), extra=False, noncoherent=True), 1)
        model.dram_write(0, LINE, [bytes([4] * 32)] * 4, [written, written, 0, 0], 2)
        model.dram_write_response(0, 0, 3)
        model.check_quiet(4)
    model = Home(acting=False).model
    model.packet_in(malformed_write(LINE, bytes([4] * 128), extra=False, noncoherent=True), 1)
    with pytest.raises(HomeModelError, match="strobes"):
        model.dram_write(0, LINE, [bytes([4] * 32)] * 4, [0xFFFFFFFF] * 3 + [0], 2)


def test_stale_answers_are_logged_and_dropped():
    home = Home()
    owned(home, 1)
    home.send(get(GETS, 2))
    probe = only(home.run(), PROBE_SHARE)
    wrong_gen = answer(probe)
    wrong_gen.header.home_gen ^= 1
    home.send(wrong_gen)
    wrong_inc = answer(probe)
    wrong_inc.header.home_inc ^= 1
    home.send(wrong_inc)
    assert home.run() == []
    home.send(answer(probe, kept=1))
    data = only(home.run(), DATA)
    home.send(unblock(data))
    home.send(unblock(data))
    home.run()
    assert [report.cls for report in home.model.errors()] == [ERR_STALE_REPLY] * 3


def test_probe_and_unblock_timeouts():
    home = Home(probe_timeout=500, unblock_timeout=300)
    owned(home, 1)
    home.send(get(GETM, 2))
    only(home.run(), PROBE_INV)
    home.tick(490)
    assert home.run() == []
    home.tick(10)
    data = only(home.run(), DATA)
    home.tick(300)
    home.send(get(GETS, 3))
    probe = only(home.run(), PROBE_SHARE)
    assert probe.header.dest_tile == 2
    home.send(unblock(data))
    home.run()
    reports = home.model.errors()
    assert [(report.cls, report.tile) for report in reports] == [(ERR_PROBE_TIMEOUT, 1), (ERR_UNBLOCK_TIMEOUT, 2),
                                                                 (ERR_STALE_REPLY, 2)]


def test_dram_read_error_of_get_poisons_the_words_of_its_beat():
    home = Home()
    home.read_errors.add(LINE)
    home.send(get(GETM, 1))
    data = only(home.run(), DATA)
    assert data.header.error and not data.header.failure and data.header.word_poison == 0xFF
    assert data.header.grant == GRANT_M


def test_dram_write_error_of_putm_fails_its_put_ack():
    home = Home()
    owned(home, 1)
    home.write_errors.add(LINE)
    home.send(putm(1, bytes([1] * 64)))
    ack = only(home.run(), PUT_ACK)
    assert ack.header.failure and ack.header.error


def test_register_write_rules():
    model = HomeModel(HOME)
    assert not model.write_register("HOME_CONTROL", 1 | 0)  # RECOVERY set by reset; ENABLE alone is fine
    assert model.config.recovery
    assert model.write_register("HOME_CONTROL", 1 | 2)
    assert not model.write_register("HOME_CONTROL", 1)  # timeouts still 0
    assert not model.write_register("HOME_GEOMETRY", HOME)  # refused while ENABLE is set
    assert model.write_register("CACHING_TILE", 1 << 31 | 5, 0)
    assert not model.write_register("CACHING_TILE", 1 << 31 | 5, 1)  # same tile twice


# CHECKER NEGATIVE CASES


def test_checker_flags_wrong_grant_and_payload():
    home = Home(acting=False)
    model = home.model
    model.packet_in(get(GETS, 1), 1)
    model.dram_read(3, LINE, 2, 2)
    model.dram_read_data(3, [bytes([1] * 32), bytes([2] * 32)], [0, 0], 5)
    good = line_message(DATA, LINE, bytes([1] * 32 + [2] * 32), dest_tile=1, source_tile=HOME, req_tag=1,
                        req_gen=1, incarnation=incarnation(1), home_tag=0, home_gen=1, home_inc=HOME_INC,
                        grant=GRANT_E)
    wrong_grant = Message(good.header.copy(grant=GRANT_S), good.payload)
    with pytest.raises(HomeModelError, match="grant"):
        model.packet_out(wrong_grant, 6)
    wrong_data = Message(good.header.copy(), bytes(64))
    with pytest.raises(HomeModelError, match="payload"):
        model.packet_out(wrong_data, 6)
    model.packet_out(good, 6)


def test_checker_flags_dram_access_on_a_busy_line_and_wrong_write():
    home = Home(acting=False)
    model = home.model
    model.packet_in(putm(1, bytes([8] * 64), inc=0), 1)
    with pytest.raises(HomeModelError, match="no transaction"):
        model.dram_read(0, LINE, 2, 2)
    # the PUTM is stale (no entry), so it writes nothing
    with pytest.raises(HomeModelError):
        model.dram_write(0, LINE, [bytes([8] * 32)] * 2, [0xFFFFFFFF] * 2, 3)


# SYSTEM RUNS WITH THE AGENTS


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_random_traffic_with_evictions_and_replay(seed):
    system = HomeSystem(seed=seed, sets=2, caching=TILES)
    coherent = [0x10000 + 64 * index for index in range(24)]
    noncoherent = [0x80000 + 64 * index for index in range(8)]
    traffic = RandomTraffic(system, coherent, noncoherent, seed=seed)
    traffic.run(1500)
    system.drain()
    assert traffic.completed > 300 and traffic.failed == 0
    assert system.home.counters()["COUNT_EVICTIONS"][0] > 0
    checker = HomeModel(HOME, sets=2)
    checker.configure(caching_tiles=TILES, incarnation=7, probe_timeout=4000, unblock_timeout=4000)
    system.replay(checker)
    assert checker.counters() == system.home.counters()
    assert checker.error_counts() == system.home.error_counts()


@pytest.mark.parametrize("seed", [11, 12])
def test_one_set_under_heavy_traffic_replays_through_the_checker(seed):
    system = HomeSystem(seed=seed, sets=1, entries=8, caching=TILES, probe_delay=(0, 12))
    coherent = [0x10000 + 64 * index for index in range(16)]
    traffic = RandomTraffic(system, coherent, [0x80000 + 64 * index for index in range(4)], seed=seed, rate=0.6,
                            dma_rate=0.2)
    traffic.run(1200)
    system.drain()
    assert system.home.counters()["COUNT_EVICTIONS"][0] > 50
    checker = HomeModel(HOME, sets=1, entries=8)
    checker.configure(caching_tiles=TILES, incarnation=7, probe_timeout=4000, unblock_timeout=4000)
    system.replay(checker)
    assert checker.counters() == system.home.counters()


def test_tile_resets_and_memory_tile_reset_with_recovery():
    system = HomeSystem(seed=5, sets=2, caching=TILES, probe_timeout=3000, unblock_timeout=3000,
                        remote_timeout=60000)
    coherent = [0x10000 + 64 * index for index in range(24)]
    traffic = RandomTraffic(system, coherent, [0x80000 + 64 * index for index in range(8)], seed=5)
    traffic.run(800)
    system.reset_tile(2, 9)
    traffic.run(800)
    system.drain()
    assert system.home.error_counts()[ERR_PROBE_TIMEOUT] + system.home.error_counts()[ERR_UNBLOCK_TIMEOUT] > 0
    traffic.run(300)
    system.reset_home(8)
    traffic.rate = traffic.dma_rate = 0
    system.run(100)
    for agent in system.caches.values():
        for line in list(agent.lines):
            while not agent.evict(line, system.cycle):
                system.step()
    system.drain()
    system.end_recovery()
    traffic.rate, traffic.dma_rate = 0.3, 0.1
    traffic.run(800)
    system.drain()
    checker = HomeModel(HOME, sets=2)
    checker.configure(caching_tiles=TILES, incarnation=7, probe_timeout=3000, unblock_timeout=3000)
    system.replay(checker)


def test_dram_errors_in_traffic():
    system = HomeSystem(seed=7, sets=4, caching=TILES)
    coherent = [0x10000 + 64 * index for index in range(16)]
    traffic = RandomTraffic(system, coherent, [0x80000 + 64 * index for index in range(8)], seed=7)
    for line in coherent[:4] + [0x80000]:
        system.memory.inject_read_error(line, 3)
        system.memory.inject_write_error(line, 2)
    traffic.run(1500)
    system.drain()
    counts = system.home.error_counts()
    assert counts[2] > 0 and counts[3] > 0


# AGENTS, NETWORK AND MEMORY


def test_scoreboard_flags_two_writers_and_a_stale_load():
    board = Scoreboard()
    board.set_state(1, LINE, "S")
    board.set_state(2, LINE, "S")
    with pytest.raises(CoherenceError):
        board.set_state(3, LINE, "M")
    board = Scoreboard()
    board.set_state(1, LINE, "M")
    board.store(1, LINE, b"\x05")
    with pytest.raises(CoherenceError):
        board.check_load(2, LINE, b"\x00")


def test_scoreboard_dma_write_is_current_from_send_to_ack():
    board = Scoreboard()
    board.dma_write_sent("w", LINE, b"\x07")
    board.check_load(1, LINE, b"\x00")
    board.check_load(1, LINE, b"\x07")
    board.dma_write_acked("w", True)
    with pytest.raises(CoherenceError):
        board.check_load(1, LINE, b"\x00")


def test_agent_answers_probe_from_write_back_line_and_drops_stale_data():
    sent = []
    board = Scoreboard()
    agent = CachingAgent(1, lambda message, cycle: sent.append(message) or True, lambda line: HOME, board,
                         incarnation=incarnation(1))
    agent.store(LINE, b"\x42", 0)
    agent.step(1)
    request = only(sent, GETM)
    data = line_message(DATA, LINE, bytes(64), dest_tile=1, source_tile=HOME, req_tag=request.header.req_tag,
                        req_gen=request.header.req_gen, incarnation=incarnation(1), home_tag=3, home_gen=2,
                        home_inc=HOME_INC, grant=GRANT_M)
    agent.receive(data, 2)
    agent.step(3)
    assert agent.state(LINE) == "M" and only(sent, UNBLOCK).header.home_tag == 3
    agent.evict(LINE, 4)
    agent.receive(line_message(PROBE_INV, LINE, dest_tile=1, source_tile=HOME, home_tag=5, home_gen=1,
                               home_inc=HOME_INC), 5)
    agent.step(6)
    ack = only(sent, PROBE_ACK)
    assert ack.header.dirty and ack.payload[0] == 0x42 and ack.header.kept == 0
    agent.receive(data, 7)  # stale now: still unblocked
    agent.step(8)
    assert len(agent.stale) == 1 and len([message for message in sent if message.kind == UNBLOCK]) == 2


def test_network_reorders_within_a_class_and_applies_backpressure():
    network = UnorderedNetwork(depth=8, seed=4)
    got = []
    network.attach(HOME, lambda message, cycle: got.append(message.header.req_tag))
    for tag in range(8):
        assert network.send(get(GETS, 1, tag=tag), 0)
    assert not network.send(get(GETS, 1, tag=9), 0)
    big = dma_write(LINE, bytes(256))
    network.attach(DMA)
    assert network.send(Message(big.header.copy(dest_tile=DMA), big.payload), 0)
    for cycle in range(1, 20):
        network.step(cycle)
    assert sorted(got) == list(range(8)) and got != list(range(8))
    flits = []
    for cycle in range(20, 40):
        item = network.next_flit(DMA, REQUEST, cycle)
        if item:
            flits.append(item)
    assert len(flits) == 9 and flits[-1][1] is not None and flits[0][0].head and flits[-1][0].tail


def test_axi_memory_answers_out_of_order_and_injects_errors():
    memory = AxiMemory(latency=150, seed=2)
    memory.write(0x1000, bytes(range(64)))
    memory.inject_read_error(0x1040)
    memory.address_read(1, 0x1000, 3, 0)
    memory.address_read(2, 0x2000, 1, 1)
    assert memory.read_beat(149) is None
    beats = []
    for cycle in range(150, 200):
        beat = memory.read_beat(cycle)
        if beat is not None:
            beats.append(beat)
            memory.pop_read_beat()
    assert sorted(beat[0] for beat in beats) == [1, 1, 1, 1, 2, 2]
    ident_one = [beat for beat in beats if beat[0] == 1]
    assert ident_one[0][1] == bytes(range(32)) and [beat[2] for beat in ident_one] == [0, 0, SLVERR, SLVERR]
    memory.inject_write_error(0x3000)
    memory.address_write(4, 0x3000, 1, 200)
    memory.write_beat(bytes([1] * 32), 0xFFFFFFFF, 0, 200)
    memory.write_beat(bytes([1] * 32), 0xFFFFFFFF, 1, 201)
    assert memory.write_response(351) == (4, SLVERR)
    memory.pop_write_response()
    assert memory.read(0x3000, 4) == bytes(4)


# BAD WORDS AND THE BYPASS


def test_write_that_partly_rewrites_a_bad_word_fails_and_leaves_the_word():
    home = Home()
    owned(home, 1, value=0x10)
    home.send(dma_write(LINE + 4, bytes([7] * 8)))
    probe = only(home.run(), PROBE_INV)
    home.send(answer(probe, data=bytes([0x44] * 64), word_poison=0x3))
    ack = only(home.run(), ACK)
    assert ack.header.failure and ack.header.error
    assert home.line(LINE)[:16] == bytes([0x10] * 16)

    checker = Home(acting=False)
    model = checker.model
    cycle = 1
    model.packet_in(get(GETM, 1), cycle)
    model.dram_read(0, LINE, 2, 2)
    model.dram_read_data(0, [bytes(32)] * 2, [0, 0], 3)
    data = line_message(DATA, LINE, bytes(64), dest_tile=1, source_tile=HOME, req_tag=1, req_gen=1,
                        incarnation=incarnation(1), home_tag=2, home_gen=1, home_inc=HOME_INC, grant=GRANT_M)
    model.packet_out(data, 4)
    model.packet_in(unblock(data), 5)
    write = dma_write(LINE + 4, bytes([7] * 8))
    model.packet_in(write, 6)
    probe = line_message(PROBE_INV, LINE, dest_tile=1, source_tile=HOME, home_tag=3, home_gen=1, home_inc=HOME_INC)
    model.packet_out(probe, 7)
    model.packet_in(answer(probe, data=bytes([0x44] * 64), word_poison=0x3), 8)
    line = bytearray([0x44] * 64)
    line[4:12] = bytes([7] * 8)
    strobe = 0xFFFF0000 | 0x0FF0
    with pytest.raises(HomeModelError, match="strobes"):
        model.dram_write(1, LINE, [bytes(line[:32]), bytes(line[32:])], [strobe, 0xFFFFFFFF], 9)


def test_noncoherent_write_waits_for_an_entry_taken_before_it():
    home = Home(acting=False)
    model = home.model
    model.packet_in(putm(1, bytes([1] * 64), inc=0x44), 1)  # recovery-free stale PUTM would not write
    model.packet_in(dma_read(LINE, 64), 2)
    model.packet_in(dma_write(LINE, bytes([9] * 64), noncoherent=True), 3)
    with pytest.raises(HomeModelError, match="no transaction or slot"):
        model.dram_write(0, LINE, [bytes([9] * 32)] * 2, [0xFFFFFFFF] * 2, 4)


def test_noncoherent_packets_are_served_beside_coherent_ones():
    home = Home()
    home.send(dma_write(LINE + 0x100, bytes(range(200)), noncoherent=True))
    home.send(dma_read(LINE + 0x100, 200, noncoherent=True))
    home.send(get(GETS, 1))
    sent = home.run()
    assert only(sent, ACK).header.nbytes == 200
    assert only(sent, DATA).header.grant == GRANT_E
    rdata = only(sent, RDATA)
    assert rdata.payload in (bytes(range(200)), bytes(200))


def test_checker_refuses_an_eviction_while_the_set_has_a_free_way():
    home = Home(sets=1, acting=False)
    model = home.model
    lines = set_lines(4)
    for index, line in enumerate(lines[:3]):
        model.packet_in(get(GETM, 1, line), 10 * index + 1)
        model.dram_read(0, line, 2, 10 * index + 2)
        model.dram_read_data(0, [bytes(32)] * 2, [0, 0], 10 * index + 3)
        data = line_message(DATA, line, bytes(64), dest_tile=1, source_tile=HOME, req_tag=1, req_gen=1,
                            incarnation=incarnation(1), home_tag=index, home_gen=1, home_inc=HOME_INC, grant=GRANT_M)
        model.packet_out(data, 10 * index + 4)
        model.packet_in(unblock(data), 10 * index + 5)
    model.packet_in(get(GETS, 2, lines[3]), 500)
    probe = line_message(PROBE_INV, lines[0], dest_tile=1, source_tile=HOME, home_tag=9, home_gen=1,
                         home_inc=HOME_INC)
    with pytest.raises(HomeModelError, match="free way"):
        model.packet_out(probe, 501)


def test_geometry_homes_pages_and_sets_skip_the_interleave_bits():
    model = HomeModel(HOME, sets=16)
    assert model.write_register("HOME_GEOMETRY", (HOME - 2) | 2 << 8 | 2 << 16)
    assert model.homed(0x2000) and model.homed(0x6000 + 0x40)
    assert not model.homed(0x1000) and not model.homed(1 << 39 | 0x2000)
    assert model.set_of(0x2040) == 1 and model.set_of(0x6040) == (1 << 6 | 1) % 16


def test_log_check_accepts_any_first_report_of_a_run():
    home = Home(caching=(1,))
    home.send(get(GETS, 5, line=LINE))
    home.send(get(GETS, 6, line=LINE + 64))
    home.run()
    counts = [0] * 12
    counts[ERR_UNKNOWN_TILE] = 2
    status = 1 << ERR_UNKNOWN_TILE
    assert home.model.check_log(status, counts, ERR_UNKNOWN_TILE, {ERR_UNKNOWN_TILE: (LINE + 64, 6, 0)}) == []
    assert home.model.check_log(status, counts, None, {ERR_UNKNOWN_TILE: (LINE, 7, 0)})
