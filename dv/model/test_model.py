import logging

import pytest

from dv.model import burst as axb
from dv.model import registers as reg
from dv.model.params import (
    ERR_LOCAL_ACCESS,
    ERR_SLOTS_EXHAUSTED,
    OKAY,
    SLVERR,
    ST_COMMAND,
    ST_COUNTER,
    ST_INVALID,
    ST_QUEUE,
    ST_SCRATCHPAD,
)
from dv.model.registers import Registers
from dv.model.tile import Region, Release, TileModel, region_for

TILE = 5
WINDOW = (1 << 39) | (TILE << 32)
ALIAS = 1 << 31


def locked_tile(sets=128, way=3, owner=2, read=1, write=1, release=Release(reconfig=True)):
    tile = TileModel(TILE, sets, release)
    tile.regions.shadow[0] = region_for(WINDOW, 13 if sets == 128 else 15, way, owner, read, write)
    tile.lock_region(0)
    return tile


def row(data, lane=0):
    lanes = bytearray(32)
    lanes[lane : lane + len(data)] = data
    return bytes(lanes)


def strobes(lane, count):
    return ((1 << count) - 1) << lane


# BURSTS


def test_incr_unaligned_narrow():
    beats = axb.beats(0x1003, 2, 2, axb.INCR)
    assert [(b.addr, b.lane_lo, b.lane_hi) for b in beats] == [(0x1003, 3, 3), (0x1004, 4, 7), (0x1008, 8, 11)]


def test_wrap_small_container():
    beats = axb.beats(0x108, 3, 2, axb.WRAP)
    assert [b.addr for b in beats] == [0x108, 0x10C, 0x100, 0x104]
    assert [b.lane_lo for b in beats] == [8, 12, 0, 4]


def test_wrap_full_width():
    beats = axb.beats(0x1E0, 3, 5, axb.WRAP)
    assert [b.addr for b in beats] == [0x1E0, 0x180, 0x1A0, 0x1C0]


def test_fixed_repeats():
    assert {b.addr for b in axb.beats(0x40, 3, 5, axb.FIXED)} == {0x40}


# REGIONS AND PERMISSION


def test_no_region_faults_and_logs():
    tile = TileModel(TILE, 128)
    assert tile.read_beat(WINDOW + 0x40, 8).resp == SLVERR
    assert tile.errors.status == 1 << ERR_LOCAL_ACCESS
    assert tile.errors.first[ERR_LOCAL_ACCESS].addr == WINDOW + 0x40
    assert tile.errors.first[ERR_LOCAL_ACCESS].source == (0 << 11) | (TILE << 4)


def test_committed_entry_over_unlocked_lines_faults():
    tile = TileModel(TILE, 128)
    tile.regions.shadow[0] = region_for(WINDOW, 13, 3, 0)
    tile.commit(0)
    assert tile.state_of(WINDOW, 3) == ST_INVALID
    assert tile.read_beat(WINDOW, 8).resp == SLVERR


def test_domain_permission_and_privilege():
    tile = locked_tile(owner=2, write=0)
    assert tile.read_beat(WINDOW, 8, domain=2).resp == OKAY
    assert tile.read_beat(WINDOW, 8, domain=1).resp == SLVERR
    assert tile.write_beat(WINDOW, row(b"x"), 1, domain=2) == SLVERR
    assert tile.write_beat(WINDOW, row(b"x"), 1, domain=9, privileged=True) == SLVERR
    assert tile.read_beat(WINDOW, 1, domain=9, privileged=True).resp == OKAY


def test_lowest_index_wins_and_small_sizes_match_as_1k():
    tile = locked_tile(owner=2)
    tile.regions.active[0], tile.regions.active[1] = Region(1, 3, 4, WINDOW, 3, 2, 1, 1), tile.regions.active[0]
    assert tile.read_beat(WINDOW + 0x3FF, 1, domain=2).resp == SLVERR
    assert tile.read_beat(WINDOW + 0x400, 1, domain=2).resp == OKAY


def test_exclusive_write_writes_nothing():
    tile = locked_tile(owner=2)
    assert tile.write_beat(WINDOW, row(b"abc"), 7, domain=2, exclusive=True) == OKAY
    assert tile.read_beat(WINDOW, 3, domain=2).data == bytes(3)


def test_fixed_and_page_crossing_refused():
    tile = locked_tile(owner=2)
    assert all(resp == SLVERR for resp, _, _, _ in tile.read_burst(WINDOW, 3, 5, axb.FIXED, domain=2))
    assert tile.write_burst(WINDOW + 0xFE0, 1, 5, axb.INCR, [(bytes(32), -1)] * 2, domain=2) == SLVERR
    assert tile.read_beat(WINDOW + 0xFE0, 32, domain=2).data == bytes(32)


# CONTROL ALIAS


def test_alias_state_changes():
    tile = locked_tile(owner=2)
    line = WINDOW + 0x80
    tile.write_beat(line, bytes(range(32)), -1 & 0xFFFFFFFF, domain=2)
    assert tile.write_beat(line | ALIAS, row((ST_COMMAND).to_bytes(8, "little")), 0xFF, domain=2) == OKAY
    assert tile.read_beat(line, 4, domain=2).data == bytes([0, 1, 2, 3])
    word = tile.read_beat(line | ALIAS | 8, 8, domain=2).data
    assert int.from_bytes(word, "little") == ST_COMMAND << 26
    tile.write_beat(line | ALIAS, row((ST_SCRATCHPAD).to_bytes(8, "little")), 0xFF, domain=2)
    assert tile.read_beat(line, 32, domain=2).data == bytes(32)


def test_alias_refusals():
    tile = locked_tile(owner=2)
    line = WINDOW + 0x80
    assert tile.write_beat(line | ALIAS | 8, row(b"\x06" + bytes(6), 8), 0x7F00, domain=2) == SLVERR
    assert tile.write_beat(line | ALIAS, row(bytes(8)), 0xFF, domain=2) == SLVERR
    assert tile.write_beat(line | ALIAS | 4, row(bytes(4), 4), 0xF0, domain=2, size=2) == SLVERR
    assert tile.read_beat(line | ALIAS, 16, domain=2, size=4).resp == SLVERR
    assert tile.write_beat(line | ALIAS, row(bytes([ST_QUEUE | 7 << 3]) + bytes(7)), 0xFF, domain=2) == SLVERR
    assert tile.state_of(line, 3) == ST_SCRATCHPAD
    assert tile.write_beat(line | ALIAS | 8, row(b"\x06" + bytes(7), 8), 0xFF00, domain=2) == OKAY
    assert tile.state_of(line, 3) == ST_COUNTER
    assert tile.write_beat(line | ALIAS, row(bytes([ST_QUEUE | 8]) + bytes(7)), 0xFF, domain=2) == OKAY
    assert tile.line(line, 3).meta == 1 << 20
    assert tile.read_beat(line, 8, domain=2).resp == SLVERR


def test_counter_slots_run_out():
    tile = locked_tile(owner=2)
    for index in range(64):
        assert tile.write_beat(WINDOW + 64 * index | ALIAS, row(bytes([ST_COUNTER]) + bytes(7)), 0xFF, domain=2) == OKAY
    assert tile.write_beat(WINDOW + 64 * 64 | ALIAS, row(bytes([ST_COUNTER]) + bytes(7)), 0xFF, domain=2) == SLVERR
    assert tile.errors.first[ERR_SLOTS_EXHAUSTED].addr == (WINDOW + 64 * 64) | ALIAS
    tile.write_beat(WINDOW | ALIAS, row(bytes([ST_SCRATCHPAD]) + bytes(7)), 0xFF, domain=2)
    assert tile.write_beat(WINDOW + 64 * 64 | ALIAS, row(bytes([ST_COUNTER]) + bytes(7)), 0xFF, domain=2) == OKAY
    assert tile.slot_of(WINDOW + 64 * 64, 3) == 0


def test_slots_exhausted_logged_at_the_beat():
    tile = locked_tile(owner=2)
    for index in range(64):
        assert tile.write_beat(WINDOW + 64 * index | ALIAS, row(bytes([ST_COUNTER]) + bytes(7)), 0xFF, domain=2) == OKAY
    beat = (WINDOW + 0x1900) | ALIAS | 0x38
    assert tile.write_beat(beat, row(bytes([ST_COUNTER]) + bytes(7), 24), 0xFF << 24, domain=2) == SLVERR
    assert tile.errors.first[ERR_SLOTS_EXHAUSTED].addr == beat


# EVENT LINES


def test_command_fires_once_on_fourth_flag():
    tile = locked_tile(owner=2)
    line = WINDOW + 0x100
    tile.write_beat(line | ALIAS, row(bytes([ST_COMMAND]) + bytes(7)), 0xFF, domain=2)
    for word in (3, 1, 2):
        tile.write_beat(line, row((word + 10).to_bytes(8, "little"), 8 * word), 0xFF << (8 * word), domain=2)
    tile.write_beat(line, row(b"\x01\x02\x03\x04", 0), 0xF, domain=2)
    assert not tile.commands
    tile.write_beat(line, row((64).to_bytes(8, "little")), 0xFF, domain=2)
    assert len(tile.commands) == 1
    command = tile.commands[0]
    assert (command.size, command.source, command.dest, command.ack, command.owner) == (64, 11, 12, 13, 2)
    assert tile.line(line, 3).meta == 0
    tile.write_beat(line, row(bytes(32)), 0xFFFFFFFF, domain=2)
    assert len(tile.commands) == 2


def test_counter_add_set_and_fire():
    tile = locked_tile(owner=2)
    line = WINDOW + 0x1C0
    tile.write_beat(line | ALIAS, row(bytes([ST_COUNTER]) + bytes(7)), 0xFF, domain=2)
    slot = tile.slot_of(line, 3)
    assert tile.write_beat(line, row((3).to_bytes(8, "little"), 8), 0xFF00, domain=2) == OKAY
    assert tile.read_beat(line, 16, domain=2).data == (3).to_bytes(8, "little") * 2
    assert tile.write_beat(line, row((2**64 - 3).to_bytes(8, "little")), 0xFF, domain=2) == OKAY
    assert tile.pending[slot] == 1
    assert tile.write_beat(line, row(bytes(4)), 0xF, domain=2) == SLVERR
    assert tile.write_beat(line, row(bytes(16)), 0xFFFF, domain=2) == SLVERR
    tile.ack_add(line, 3, 5)
    assert int.from_bytes(tile.read_beat(line, 8, domain=2).data, "little") == 5
    tile.ack_add(line, 3, 0, failure=True)
    assert tile.line(line, 3).meta >> 6 & 1


def test_queue_line_refuses_in_this_release():
    tile = locked_tile(owner=2, release=Release(reconfig=True))
    line = WINDOW + 0x200
    tile.line(line, 3).state = ST_QUEUE
    assert tile.read_beat(line, 8, domain=2).resp == SLVERR
    assert tile.read_beat(line | ALIAS, 8, domain=2).resp == OKAY


def test_reset_keeps_data_and_drops_lines():
    tile = locked_tile(owner=2)
    tile.write_beat(WINDOW, row(b"keep"), 0xF, domain=2)
    tile.reset()
    assert tile.state_of(WINDOW, 3) == ST_INVALID
    assert tile.peek(WINDOW, 3, 4) == b"keep"


# REGISTERS


def test_register_strobes_read_only_and_unlisted():
    registers = Registers(TileModel(TILE, 128))
    assert registers.read(reg.ID) == (0x5C4E0100, 0)
    assert registers.write(reg.ID, 0) == 1
    assert registers.read(0x00C)[1] == 1
    registers.write(reg.REMOTE_TIMEOUT, 0x11223344)
    registers.write(reg.REMOTE_TIMEOUT, 0xAABBCCDD, 0b0101)
    assert registers.read(reg.REMOTE_TIMEOUT)[0] == 0x11BB33DD


def test_register_region_entry_and_commit():
    tile = TileModel(TILE, 128)
    registers = Registers(tile)
    region = region_for(WINDOW + 0x2000, 12, 4, 7, 1, 0)
    registers.write(reg.ART_INDEX, 9)
    registers.write(reg.ART_BASE_LO, region.base & 0xFFFFFFFF)
    registers.write(reg.ART_BASE_HI, region.base >> 32)
    registers.write(reg.ART_CONTROL, reg.control_word(region))
    assert registers.read(reg.ART_ACTIVE_CTL)[0] == 0
    registers.write(reg.ART_COMMIT, 1)
    assert tile.regions.active[9] == region
    assert registers.read(reg.ART_ACTIVE_CTL)[0] == reg.control_word(region)
    assert registers.read(reg.ART_CONTROL)[0] >> 17 & 3 == 1


def test_reconfiguration_refused_when_not_built():
    registers = Registers(TileModel(TILE, 128))
    assert not registers.read(reg.STATUS)[0] & reg.STATUS_RECONF_PRESENT
    registers.write(reg.RECONF_CONTROL, 1)
    assert registers.read(reg.RECONF_STATUS)[0] == reg.COMMAND_REFUSED


def test_unlock_removes_entry_then_invalidates_locked_lines():
    tile = TileModel(TILE, 128, Release(reconfig=True))
    registers = Registers(tile)
    region = region_for(WINDOW + 0x400, 10, 6, 2, 1, 1)
    tile.regions.shadow[4] = region
    registers.write(reg.RECONF_CONTROL, 4 << 8 | 1)
    assert registers.read(reg.RECONF_STATUS)[0] == reg.COMMAND_DONE
    assert tile.write_beat(WINDOW + 0x440, row(b"old"), 7, domain=2) == OKAY
    assert tile.write_beat(WINDOW + 0x440 | ALIAS, row((ST_COUNTER).to_bytes(8, "little")), 0xFF, domain=2) == OKAY
    assert len(tile.slots_used) == 1
    registers.write(reg.RECONF_CONTROL, 4 << 8 | 1 << 1 | 1)
    assert registers.read(reg.RECONF_STATUS)[0] == reg.COMMAND_DONE
    assert not tile.regions.active[4].valid and not tile.regions.shadow[4].valid
    assert tile.state_of(WINDOW + 0x440, 6) == ST_INVALID and not tile.slots_used
    assert tile.read_beat(WINDOW + 0x440, 8, domain=2).resp == SLVERR
    # locked again for another owner: zeroed
    tile.regions.shadow[4] = region_for(WINDOW + 0x400, 10, 6, 9, 1, 1)
    registers.write(reg.RECONF_CONTROL, 4 << 8 | 1)
    assert tile.read_beat(WINDOW + 0x440, 8, domain=9).data == bytes(8)


def test_unlock_checks_the_active_entry():
    tile = TileModel(TILE, 128, Release(reconfig=True))
    registers = Registers(tile)
    tile.regions.shadow[4] = region_for(WINDOW + 0x400, 10, 6, 2)
    registers.write(reg.RECONF_CONTROL, 4 << 8 | 1 << 1 | 1)
    assert registers.read(reg.RECONF_STATUS)[0] == reg.COMMAND_REFUSED
    assert tile.regions.shadow[4].valid


def test_error_log_first_and_clear():
    tile = TileModel(TILE, 128)
    registers = Registers(tile)
    tile.read_beat(WINDOW + 8, 8, domain=4)
    tile.read_beat(WINDOW + 16, 8, domain=4)
    assert registers.read(reg.err_count(ERR_LOCAL_ACCESS))[0] == 2
    assert registers.read(reg.err_addr_lo(ERR_LOCAL_ACCESS))[0] == 8
    assert registers.read(reg.ERR_FIRST_CLASS)[0] == reg.FIRST_CLASS_VALID | ERR_LOCAL_ACCESS
    registers.write(reg.ERR_STATUS, 1 << ERR_LOCAL_ACCESS)
    tile.read_beat(WINDOW + 24, 8, domain=4)
    assert registers.read(reg.err_addr_lo(ERR_LOCAL_ACCESS))[0] == 24
    assert registers.read(reg.err_count(ERR_LOCAL_ACCESS))[0] == 3


# SCOREBOARD


def test_scoreboard_issue_order_write_first_in_one_cycle():
    from dv.top.scoreboard import AddressBeat, CoreScoreboard, Mismatch

    tile = locked_tile(owner=2)
    board = CoreScoreboard(f"scoreboard{id(tile)}", None, tile, logging.getLogger("test"))
    line = WINDOW + 0x40
    nines = int.from_bytes(bytes([9]) * 32, "little")
    board.cycle(10, ar=AddressBeat(10, 2, line, 0, 5, 1, 2, 0), aw=AddressBeat(10, 1, line, 0, 5, 1, 2, 0))
    # the read waits for the write's data, which it must then see
    board.cycle(11, w=(bytes([9]) * 32, 0xFFFFFFFF, 1))
    board.cycle(13, r=(2, nines, OKAY, 1), b=(1, OKAY))
    board.cycle(14, ar=AddressBeat(14, 3, line, 0, 5, 1, 2, 0))
    with pytest.raises(Mismatch):
        board.cycle(16, r=(3, 0, OKAY, 1))


def test_scoreboard_read_answered_before_older_write_data():
    from dv.top.scoreboard import AddressBeat, CoreScoreboard, Mismatch

    tile = locked_tile(owner=2)
    board = CoreScoreboard(f"scoreboard{id(tile)}", None, tile, logging.getLogger("test"))
    board.cycle(10, aw=AddressBeat(10, 1, WINDOW, 0, 5, 1, 2, 0))
    board.cycle(11, ar=AddressBeat(11, 2, WINDOW + 0x1000, 0, 5, 1, 2, 0))
    with pytest.raises(Mismatch):
        board.cycle(14, r=(2, 0, OKAY, 1))


def test_leaving_counter_with_pending_fires_waits_without_network():
    from dv.model.tile import Waits

    tile = locked_tile(owner=2)
    line = WINDOW + 0x80
    tile.write_beat(line | ALIAS, row(bytes([ST_COUNTER]) + bytes(7)), 0xFF, domain=2)
    tile.write_beat(line, row((1).to_bytes(8, "little"), 8), 0xFF00, domain=2)
    tile.write_beat(line, row((2**64 - 1).to_bytes(8, "little")), 0xFF, domain=2)
    with pytest.raises(Waits):
        tile.write_beat(line | ALIAS, row(bytes([ST_SCRATCHPAD]) + bytes(7)), 0xFF, domain=2)
    assert tile.state_of(line, 3) == ST_COUNTER
