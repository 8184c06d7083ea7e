import random

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.common.ram_inject import RamInjector
from dv.model.link_tile import LinkTileModel
from dv.model.params import (
    ALIAS_BIT,
    ERR_ECC_CORRECTED,
    ERR_ECC_UNCORRECTED,
    KIND_NONCACHEABLE,
    LINE_BYTES,
    OKAY,
    REQ_CORE,
    REQ_NI_IN,
    REQ_NI_OUT,
    ROW_BYTES,
    ST_COMMAND,
    ST_SCRATCHPAD,
    WORD_BYTES,
)
from dv.model.spm import SpmTileModel
from dv.model.tile import ErrorReport, Region, region_for
from dv.net.packet import FLIT_BYTES, OP_ACK, OP_RDATA, OP_READ, OP_WRITE, Header
from dv.net.packet import window as tile_window

from .env import SETS, TILE_ID, window
from .link_env import PEER_TILES, LinkTest, LinkTopEnv
from .tb_cache_top import ALIAS, DOMAIN, WAY_BYTES, WAY_LOG2, CoreTest
from .tb_refusals import CollectingLinkScoreboard, RefusalChecks
from .tb_spm_top import SpmEnv

WAY = 6
REGION_INDEX = 2
PEER_INDEX = 30  # non-cacheable entry over the window of OUT_PEER
OUT_PEER = PEER_TILES[1]
OTHER_DOMAIN = 9
STAMPS = {9: 0x49, 10: 0x4A, 11: 0x4B}  # what each peer stamps for replies to itself
WORDS = ROW_BYTES // WORD_BYTES
FULL_ROW = (1 << ROW_BYTES) - 1
MASK64 = (1 << 64) - 1
RANDOM_CASES = 100

# Row patterns, one mark a word from word 0: U uncorrectable, C one flipped bit, . clean
KIND = {"U": "uncorrectable", "C": "corrected", ".": "clean"}
PAIRS = [(low, high) for low in range(WORDS) for high in range(low + 1, WORDS)]


def marks(places, mark, base="...."):
    return "".join(mark if word in places else base[word] for word in range(WORDS))


BAD_PAIRS = [marks(pair, "U") for pair in PAIRS]
FLIPPED_PAIRS = [marks(pair, "C") for pair in PAIRS]
MIXED = [marks((bad,), "U", marks((flipped,), "C")) for bad in range(WORDS) for flipped in range(WORDS)
         if bad != flipped]
CROWDED = ["CUCU", "UCUC", "CCUU", "UUCC", "UUUU", "CCCC", "UCCC", "CCCU", "UUUC", "CUUU"]
SINGLES = [marks((word,), mark) for mark in "UC" for word in range(WORDS)]


def poisoned_flits(target, source, nbytes, bad_rows):
    """Data flits of a packet at target whose bytes come from the source rows in bad_rows."""
    return {(target % FLIT_BYTES + index) // FLIT_BYTES for index in range(nbytes)
            if (source + index) - (source + index) % ROW_BYTES in bad_rows}


def covered_words(offset, nbytes):
    """Words of a row that a span of bytes writes whole."""
    return {word for word in range(WORDS) if offset <= WORD_BYTES * word and offset + nbytes >= WORD_BYTES * (word + 1)}


# REFERENCE MODEL WITH FLIPPED BITS
# The tile models keep uncorrectable words only. A word with one flipped bit changes no answer, but every bank
# op that reads its row reports it when the row holds no uncorrectable word (interface specification, Error
# log), a read leaves it in the RAM and a read-modify-write stores the row corrected (Outcomes).


class FlippedWords:
    def reset(self):
        super().reset()
        self.flipped = {}  # (set, way, row) -> words with one flipped bit
        self.unsure = set()  # rows whose flipped words a failed WRITE may have left or rewritten
        self.outgoing = []  # (header, payload, poisoned data flits) of transfer packets
        self.shared = False

    def flip(self, addr, way, word):
        self.flipped.setdefault(self.row_key(addr, way), set()).add(word)

    def row_key(self, addr, way):
        return self.geometry.set_of(addr), way, (addr % LINE_BYTES) // ROW_BYTES

    def report_row(self, addr, way, requester, tile, domain, log=True):
        """The single data error report of a bank op on the row holding addr: the uncorrectable kind before the
        correctable one, at the lowest word of the kind reported. Returns the class, or None."""
        row = (addr % LINE_BYTES) // ROW_BYTES
        bad = self._row_poison(self.line(addr, way), row)
        flipped = sorted(self.flipped.get(self.row_key(addr, way), ()))
        if bad:
            cls, word = ERR_ECC_UNCORRECTED, bad[0]
        elif flipped:
            cls, word = ERR_ECC_CORRECTED, flipped[0]
        else:
            return None
        if log:
            self.errors.report(ErrorReport(cls, self.ram_location(addr, way, row, word), requester, tile, domain))
        return cls

    def _data_way(self, addr, write, domain, privileged):
        """Way of a core beat that reaches the data of a SCRATCHPAD row, else None."""
        if not self.own_window(addr) or (addr >> ALIAS_BIT) & 1:
            return None
        region = self._lookup(addr, write, domain, privileged, False)
        if region is None:
            return None
        line = self.line(addr, region.way)
        if line.state != ST_SCRATCHPAD or line.tag_poison:
            return None
        return region.way

    def read_beat(self, addr, nbytes, domain=0, privileged=False, log=True, size=None):
        answer = super().read_beat(addr, nbytes, domain, privileged, log, size)
        way = self._data_way(addr, False, domain, privileged)
        if answer.resp == OKAY and way is not None:
            self.report_row(addr, way, REQ_CORE, self.tile_id, domain, log)
        return answer

    def write_beat(self, addr, data, strobes, domain=0, privileged=False, exclusive=False, size=None):
        way = None if exclusive or not strobes else self._data_way(addr, True, domain, privileged)
        if way is None:
            return super().write_beat(addr, data, strobes, domain, privileged, exclusive, size)
        key = self.row_key(addr, way)
        clean = not self._row_poison(self.line(addr, way), key[2])
        resp = super().write_beat(addr, data, strobes, domain, privileged, exclusive, size)
        flipped = self.flipped.pop(key, set())
        # a store of the whole row reads nothing
        if flipped and clean and strobes != FULL_ROW:
            self.errors.report(ErrorReport(ERR_ECC_CORRECTED, self.ram_location(addr, way, key[2], min(flipped)),
                                           REQ_CORE, self.tile_id, domain))
        return resp

    # PACKETS OF OTHER TILES

    def network_read(self, header):
        """A READ from another tile: its payload and the source rows holding an uncorrectable word."""
        region = self._network_region(header.target, header.domain, False)
        payload = bytearray()
        bad_rows = set()
        addr, end = header.target, header.target + header.nbytes
        while addr < end:
            stop = min(end, addr - addr % ROW_BYTES + ROW_BYTES)
            cls = self.report_row(addr, region.way, REQ_NI_IN, header.source_tile, header.domain)
            if cls == ERR_ECC_UNCORRECTED:
                bad_rows.add(addr - addr % ROW_BYTES)
            payload += self.peek(addr, region.way, stop - addr)
            addr = stop
        return bytes(payload), bad_rows

    def network_write(self, header, payload):
        """A WRITE from another tile inside one row; True when an uncorrectable word it leaves fails it.
        Whether the bytes of a failed WRITE land is not specified, and its row stays uncorrectable."""
        target = header.target
        region = self._network_region(target, header.domain, True)
        line = self.line(target, region.way)
        key = self.row_key(target, region.way)
        row = key[2]
        for word in covered_words(target % ROW_BYTES, len(payload)):
            line.poison.discard((row, word))
        flipped = self.flipped.pop(key, set())
        bad = self._row_poison(line, row)
        if bad:
            if flipped:
                self.unsure.add(key)
            self.report_row(target, region.way, REQ_NI_IN, header.source_tile, header.domain)
            return True
        if flipped and len(payload) < ROW_BYTES:
            self.errors.report(ErrorReport(ERR_ECC_CORRECTED, self.ram_location(target, region.way, row, min(flipped)),
                                           REQ_NI_IN, header.source_tile, header.domain))
        self._land(line, target, payload)
        return False

    def transfer(self, command):
        """A transfer from the own window: the packets are kept with the data flits that must come poisoned. Each
        packet reads the source rows it carries, and each read reports with the own tile and the command owner's
        domain. A row that two packets carry may be read once or twice, which shared tells."""
        before = len(self.sent)
        super().transfer(command)
        packets = self.sent[before:]
        self.shared = False
        if not packets:
            return
        del self.sent[before:]
        region = self._lookup(command.source, False, command.owner, False, False)
        read = set()
        for sent in packets:
            source = command.source + sent.header.target - command.dest
            bad_rows = set()
            row = source - source % ROW_BYTES
            while row < source + sent.header.nbytes:
                self.shared |= row in read
                read.add(row)
                if self.report_row(row, region.way, REQ_NI_OUT, self.tile_id, command.owner) == ERR_ECC_UNCORRECTED:
                    bad_rows.add(row)
                row += ROW_BYTES
            flits = poisoned_flits(sent.header.target, source, sent.header.nbytes, bad_rows)
            self.outgoing.append((sent.header, sent.payload, flits))


class CacheSourcesModel(FlippedWords, LinkTileModel):
    pass


class SpmSourcesModel(FlippedWords, SpmTileModel):
    pass


class CacheSourcesEnv(LinkTopEnv):
    model_class = CacheSourcesModel
    scoreboard_class = CollectingLinkScoreboard


class SpmSourcesEnv(SpmEnv):
    model_class = SpmSourcesModel
    scoreboard_class = CollectingLinkScoreboard


# CASES


class DataReports(RefusalChecks, LinkTest, CoreTest):
    """One way of scratchpad with remote permissions, filled with random bytes, whose rows get bit flips planted
    by pattern, each row used by one case. Every access is followed by the error log against the model
    (status, count, first address and source of each class, ERR_FIRST_CLASS) and by the RAM row's words judged
    against the model.

    Word w of a row holds the row's bytes 8w to 8w+7, which is the word that bits [4:3] of a RAM location name
    (interface specification, Error log). The RAM injector places word w in data bits [64w+63:64w] of the row
    with its check byte at bit 256 + 8w; each test first confirms this by storing four words through the core
    port and finding each in its place."""

    watchdog_cycles = 600000

    async def open(self, salt):
        env = self.env
        await env.reset()
        self.start_problems()
        self.rng = random.Random(env.seed * 53 + salt)
        self.region = region_for(window() + WAY * WAY_BYTES, WAY_LOG2, WAY, DOMAIN, 1, 1, 1, 1)
        await env.make_scratchpad(REGION_INDEX, self.region)
        env.require_locked(self.region)
        peer_window = Region(1, KIND_NONCACHEABLE, 32, tile_window(OUT_PEER), 0, DOMAIN, 1, 1, 0, 0)
        await env.regs.program(PEER_INDEX, peer_window)
        await env.regs.commit(PEER_INDEX)
        self.ram = RamInjector(env.dut, SETS)
        await self.write(self.region.base, self.rng.randbytes(WAY_BYTES))
        await env.settle()
        self.lines = list(range(self.region.base, self.region.limit, LINE_BYTES))
        self.rng.shuffle(self.lines)
        self.command = None
        await self.word_order(self.lines.pop())
        await self.logged("stores of the word order check")

    async def word_order(self, row):
        values = [self.rng.getrandbits(64) for _ in range(WORDS)]
        for word, value in enumerate(values):
            await self.store_word(row + WORD_BYTES * word, value)
        await self.env.settle()
        code = self.ram.read_row(row, WAY)
        found = [code >> (64 * word) & MASK64 for word in range(WORDS)]
        assert found == values, (
            f"words stored at {row:#x} sit in the RAM row as {[hex(value) for value in found]}, stored "
            f"{[hex(value) for value in values]}, so the injector would flip other words than it names")
        assert self.ram.judge_row(code) == ["clean"] * WORDS, (
            "check bytes of a stored row are not where the injector reads them")

    def finish(self):
        problems = self.env.link_problems()
        self.problems += problems
        # the end of the run checks these again, and they are reported here once
        self.env.model.sent.clear()
        for peer in self.env.peers.values():
            peer.received.clear()
        super().finish()

    # ROWS

    def fresh_line(self):
        return self.lines.pop()

    async def plant(self, row, pattern):
        """Flip bits of a row by pattern: one bit of a word marked C, two of a word marked U, in its data bits or
        its check byte, chosen at random and judged before they are written."""
        env = self.env
        code = self.ram.read_row(row, WAY)
        bits = []
        for word, mark in enumerate(pattern):
            if mark == ".":
                continue
            places = list(range(64 * word, 64 * word + 64)) + list(range(256 + 8 * word, 256 + 8 * word + 8))
            while True:
                chosen = self.rng.sample(places, 1 if mark == "C" else 2)
                trial = code
                for bit in chosen:
                    trial ^= 1 << bit
                if self.ram.judge_row(trial)[word] == KIND[mark]:
                    break
            code = trial
            bits += chosen
            if mark == "U":
                env.model.inject_data(row, WAY, word)
            else:
                env.model.flip(row, WAY, word)
        # One write for all the words: a write through VPI lands at the end of the time step, so a second flip of
        # the row in the same step would read the old row and undo the first.
        self.ram.flip_row(row, WAY, bits)
        await ClockCycles(env.dut.clk_i, 1)
        self.ram_check(row, f"row {pattern} planted")

    def ram_check(self, row, what):
        """The RAM row's words judged as the model holds them."""
        model = self.env.model
        key = model.row_key(row, WAY)
        bad = set(model._row_poison(model.line(row, WAY), key[2]))
        flipped = model.flipped.get(key, set())
        seen = self.ram.judge_row(self.ram.read_row(row, WAY))
        for word in range(WORDS):
            expected = "uncorrectable" if word in bad else "corrected" if word in flipped else "clean"
            loose = key in model.unsure and word not in bad and seen[word] in ("clean", "corrected")
            if seen[word] != expected and not loose:
                self.problems.append(f"{what}: RAM word {word} of {row:#x} is {seen[word]}, model {expected}")

    # CORE ACCESSES

    def load_shapes(self):
        """(offset, bytes, AxSIZE): a narrow load in each word, half a row and the whole row."""
        shapes = []
        for word in range(WORDS):
            size = self.rng.randrange(4)
            nbytes = 1 << size
            shapes.append((WORD_BYTES * word + nbytes * self.rng.randrange(WORD_BYTES // nbytes), nbytes, size))
        shapes.append((16 * self.rng.randrange(2), 16, 4))
        shapes.append((0, 32, 5))
        return shapes

    def store_shape(self, size, pattern):
        """(offset, bytes) of a one-beat store of AxSIZE size that writes no marked word whole, a full beat when
        one fits."""
        width = 1 << size
        marked = {word for word, mark in enumerate(pattern) if mark != "."}
        for attempt in range(400):
            container = width * self.rng.randrange(ROW_BYTES // width)
            if attempt < 20:
                offset, nbytes = container, width
            else:
                offset = container + self.rng.randrange(width)
                nbytes = self.rng.randrange(1, container + width - offset + 1)
            if not covered_words(offset, nbytes) & marked:
                return offset, nbytes
        raise AssertionError(f"no store of AxSIZE {size} leaves the words of {pattern}")

    async def core_load(self, row, pattern, shape, domain=DOMAIN, privileged=False):
        offset, nbytes, size = shape
        await self.read(row + offset, nbytes, size=size, ident=self.rng.randrange(8), domain=domain,
                        privileged=privileged)
        what = f"load of {nbytes} at {row + offset:#x} (AxSIZE {size}), row {pattern}, {who(domain, privileged)}"
        await self.logged(what)
        self.ram_check(row, what)

    async def core_store(self, row, pattern, size, domain=DOMAIN, privileged=False):
        offset, nbytes = self.store_shape(size, pattern)
        await self.write(row + offset, self.rng.randbytes(nbytes), size=size, ident=self.rng.randrange(8),
                         domain=domain, privileged=privileged)
        what = f"store of {nbytes} at {row + offset:#x} (AxSIZE {size}), row {pattern}, {who(domain, privileged)}"
        await self.logged(what)
        self.ram_check(row, what)

    async def core_row(self, pattern, domain=DOMAIN, privileged=False):
        """A fresh row met by loads of every size, then by stores of every size."""
        line = self.fresh_line()
        row = line + ROW_BYTES * self.rng.randrange(2)
        await self.plant(row, pattern)
        for shape in self.load_shapes():
            await self.core_load(row, pattern, shape, domain, privileged)
        for size in range(6):
            await self.core_store(row, pattern, size, domain, privileged)

    async def line_load(self, patterns):
        """A two-beat load over a line whose rows both hold flips: one report a beat, in beat order."""
        line = self.fresh_line()
        for index, pattern in enumerate(patterns):
            await self.plant(line + ROW_BYTES * index, pattern)
        await self.read(line, LINE_BYTES)
        what = f"load of the line {line:#x}, rows {patterns[0]} and {patterns[1]}"
        await self.logged(what)
        for index in range(2):
            self.ram_check(line + ROW_BYTES * index, what)

    # PACKETS FROM OTHER TILES

    async def replies(self, peer, count, what, limit=4000):
        received = self.env.peers[peer].received
        for _ in range(limit):
            if len(received) >= count:
                break
            await RisingEdge(self.env.dut.clk_i)
        await ClockCycles(self.env.dut.clk_i, 20)
        packets = list(received)
        received.clear()
        if len(packets) != count:
            self.problems.append(f"{what}: peer {peer} got {len(packets)} packets, {count} expected: "
                                 + "; ".join(str(packet) for packet in packets))
            return None
        return packets

    def packet_check(self, what, packet, header, payload, poisoned, flags_free=False):
        """Header, poisoned data flits and the bytes of the others; flags_free leaves the error and failure
        flags open."""
        seen = packet.header
        if flags_free:
            seen.error, seen.failure = header.error, header.failure
        if seen.pack() != header.pack():
            self.problems.append(f"{what}: sent {packet.header}, expected {header}")
            return
        flags = [flit.poison for flit in packet.flits[1:]]
        expected = [int(index in poisoned) for index in range(len(flags))]
        if flags != expected:
            self.problems.append(f"{what}: data flits poisoned {flags}, expected {expected}")
            return
        if payload is None:
            return
        data, poison = packet.payload()
        wrong = [index for index in range(len(payload)) if not poison[index] and data[index] != payload[index]]
        if wrong:
            self.problems.append(f"{what}: {len(wrong)} unpoisoned bytes differ, first at payload byte {wrong[0]}")

    async def network_read(self, row, pattern, offset, nbytes, peer):
        """A READ of another tile over bytes of the row's line, answered by an RDATA whose flits that hold bytes of
        an uncorrectable row are poisoned."""
        env = self.env
        target = row - row % LINE_BYTES + offset
        back = tile_window(peer) + 0x1000 + 0x100 * self.rng.randrange(8) + self.rng.randrange(256 - nbytes + 1)
        ack = tile_window(peer) + 0x40 * self.rng.randrange(4)
        header = Header(dest_tile=TILE_ID, source_tile=peer, opcode=OP_READ, length=nbytes - 1, domain=DOMAIN,
                        target=target, ack_addr=ack, return_addr=back, incarnation=STAMPS[peer])
        env.inject(header)
        payload, bad_rows = env.model.network_read(header)
        reply = Header(dest_tile=peer, source_tile=TILE_ID, opcode=OP_RDATA, length=nbytes - 1, domain=DOMAIN,
                       target=back, ack_addr=ack, incarnation=STAMPS[peer])
        what = f"READ of {nbytes} at {target:#x} from tile {peer}, row {pattern}"
        packets = await self.replies(peer, 1, what)
        if packets:
            # the flags of an RDATA with poisoned flits are left open
            poisoned = poisoned_flits(back, target, nbytes, bad_rows)
            self.packet_check(what, packets[0], reply, payload, poisoned, flags_free=bool(poisoned))
        await self.logged(what)
        self.ram_check(row, what)

    async def network_write(self, row, pattern, peer):
        """A WRITE of another tile into the row, writing no marked word whole, acknowledged to the peer."""
        env = self.env
        offset, nbytes = self.store_shape(5, pattern)
        payload = self.rng.randbytes(nbytes)
        ack = tile_window(peer) + 0x40 * self.rng.randrange(4)
        header = Header(dest_tile=TILE_ID, source_tile=peer, opcode=OP_WRITE, length=nbytes - 1, domain=DOMAIN,
                        target=row + offset, ack_addr=ack, incarnation=STAMPS[peer])
        env.inject(header, payload)
        failed = env.model.network_write(header, payload)
        reply = Header(dest_tile=peer, source_tile=TILE_ID, opcode=OP_ACK, length=nbytes - 1, domain=DOMAIN,
                       target=ack, incarnation=STAMPS[peer], error=int(failed), failure=int(failed))
        what = f"WRITE of {nbytes} at {row + offset:#x} from tile {peer}, row {pattern}"
        packets = await self.replies(peer, 1, what)
        if packets:
            self.packet_check(what, packets[0], reply, None, set())
        await self.logged(what)
        self.ram_check(row, what)

    # TRANSFERS FROM THE OWN WINDOW

    async def transfer(self, row, pattern, offset, nbytes):
        """A command of the region's owner copying bytes of the row's line to OUT_PEER, without an ack."""
        env = self.env
        if self.command is None:
            self.command = self.fresh_line()
            await self.store_word(self.command | ALIAS, ST_COMMAND)
        source = row - row % LINE_BYTES + offset
        dest = tile_window(OUT_PEER) + 0x2000 + 0x100 * self.rng.randrange(16) + self.rng.randrange(256)
        for word, value in enumerate((nbytes, source, dest, 0)):
            await self.store_word(self.command + WORD_BYTES * word, value)
        expected = list(env.model.outgoing)
        env.model.outgoing.clear()
        what = f"transfer of {nbytes} from {source:#x} to {dest:#x}, row {pattern}"
        packets = await self.replies(OUT_PEER, len(expected), what)
        if packets:
            keyed = {packet.header.pack(): packet for packet in packets}
            for header, payload, poisoned in expected:
                packet = keyed.get(header.pack())
                if packet is None:
                    self.problems.append(f"{what}: no packet {header}")
                else:
                    self.packet_check(what, packet, header, payload, poisoned)
        # the model counts a read for each packet, the least is one for each row
        await self.logged(what, exact=not env.model.shared)
        self.ram_check(row, what)


def who(domain, privileged):
    return f"{'privileged ' if privileged else ''}domain {domain}"


# DIRECTED


class CoreWords(DataReports):
    """Rows holding every pair of uncorrectable words, every pair of flipped words, one of each kind in every
    two words, more crowded rows and single words, each met by loads of every AxSIZE and then stores of every
    AxSIZE of the region's owner. A load reports the row's uncorrectable word, or else its flipped word, at the
    lowest word of that kind whatever word the beat names, and leaves the flips in the RAM. A store reports the
    same, answers SLVERR while an uncorrectable word stays, and writes the row back with its flipped words
    corrected, so the stores after it report only the uncorrectable word. Two-beat loads of lines whose rows
    both hold flips make one report a row, in beat order, and ERR_FIRST_CLASS takes the first row's class."""

    async def body(self):
        await self.open(1)
        for pattern in BAD_PAIRS + FLIPPED_PAIRS + MIXED + CROWDED + SINGLES:
            await self.core_row(pattern)
        for patterns in (("C.C.", "U..U"), (".UU.", "...C"), ("CU..", "C..U")):
            await self.line_load(patterns)
        await self.unread_log()
        await self.env.settle()
        self.finish()

    async def unread_log(self):
        """Loads of two rows with the log left as it is between them: the counts add up and each class keeps its
        first address and source."""
        rows = {"CC..": self.fresh_line(), ".U.U": self.fresh_line() + ROW_BYTES}
        for pattern, row in rows.items():
            await self.plant(row, pattern)
        order = ["CC..", ".U.U", ".U.U", "CC..", ".U.U"]
        for pattern in order:
            await self.read(rows[pattern] + WORD_BYTES * self.rng.randrange(WORDS), WORD_BYTES, size=3,
                            domain=DOMAIN, privileged=self.rng.random() < 0.5)
        await self.logged(f"loads of rows {' '.join(order)} with no log read between them")


class PrivilegedDomain(DataReports):
    """Rows with one word of the kind reported (one uncorrectable word, or one flipped word, alone or beside
    flipped words) met by privileged loads and stores of a domain other than the region owner's: each report
    carries the access's domain. A privileged access of the owner domain and an unprivileged one of the other
    domain, refused and logged as a local access error with that domain, stand beside them."""

    async def body(self):
        await self.open(2)
        for pattern in SINGLES + ["CU..", "..UC", "C.CU", "U.C."]:
            line = self.fresh_line()
            row = line + ROW_BYTES * self.rng.randrange(2)
            await self.plant(row, pattern)
            # a narrow load of the word reported, then the whole row
            reported = pattern.find("U") if "U" in pattern else pattern.find("C")
            shapes = self.load_shapes()
            for shape in (shapes[reported], shapes[-1]):
                await self.core_load(row, pattern, shape, OTHER_DOMAIN, True)
            for size in (self.rng.randrange(3), 4 + self.rng.randrange(2)):
                await self.core_store(row, pattern, size, OTHER_DOMAIN, True)
        row = self.fresh_line()
        await self.plant(row, "..U.")
        await self.core_load(row, "..U.", (0, 32, 5), DOMAIN, True)
        await self.core_load(row, "..U.", (16, 8, 3), OTHER_DOMAIN, False)
        await self.core_store(row, "..U.", 0, DOMAIN, True)
        await self.env.settle()
        self.finish()


class NetworkWords(DataReports):
    """Rows met by packets of other tiles and by transfers from the own window. A READ reports with the
    network input's requester, the packet's source tile and its domain, and its RDATA poisons exactly the data
    flits that hold bytes of an uncorrectable row. A WRITE that leaves an uncorrectable word gets a failure ACK
    and reports it, one that meets only flipped words is acknowledged and rewrites the row corrected. A
    transfer's read of its source rows reports with the network output's requester, the own tile and the
    command owner's domain, and its WRITEs poison the flits of an uncorrectable row."""

    async def body(self):
        await self.open(3)
        rng = self.rng
        peers = list(PEER_TILES)
        for index, pattern in enumerate(BAD_PAIRS + FLIPPED_PAIRS + MIXED[::2] + SINGLES):
            line = self.fresh_line()
            half = ROW_BYTES * rng.randrange(2)
            await self.plant(line + half, pattern)
            peer = peers[index % len(peers)]
            # the row, a span over two words of it, and the whole line
            start = rng.randrange(1, 20)
            for offset, nbytes in ((half, ROW_BYTES), (half + start, rng.randrange(9, ROW_BYTES - start + 1)),
                                   (0, LINE_BYTES)):
                await self.network_read(line + half, pattern, offset, nbytes, peer)
        for index, pattern in enumerate(BAD_PAIRS + FLIPPED_PAIRS[:3] + MIXED[1::4] + SINGLES[::2]):
            row = self.fresh_line() + ROW_BYTES * rng.randrange(2)
            await self.plant(row, pattern)
            await self.network_write(row, pattern, peers[index % len(peers)])
        for pattern in BAD_PAIRS + FLIPPED_PAIRS[::2] + MIXED[2::4] + SINGLES[1::2]:
            line = self.fresh_line()
            half = ROW_BYTES * rng.randrange(2)
            await self.plant(line + half, pattern)
            start = rng.randrange(ROW_BYTES)
            for offset, nbytes in ((half, ROW_BYTES), (half + start, rng.randrange(1, ROW_BYTES - start + 1)),
                                   (0, LINE_BYTES)):
                await self.transfer(line + half, pattern, offset, nbytes)
        await self.env.settle()
        self.finish()


# RANDOM


class RandomSources(DataReports):
    """Random rows (one to four marked words of random kinds) met by a random requester: a load or store of
    the owner or of a privileged other domain, a READ or WRITE of another tile, or a transfer, with random
    sizes and offsets and random R and B ready on the core port."""

    async def body(self):
        await self.open(4)
        rng = self.rng
        self.env.backpressure(0.3)
        for _ in range(RANDOM_CASES):
            pattern = "".join(rng.choice("UC") if rng.random() < 0.5 else "." for _ in range(WORDS))
            if pattern == "....":
                pattern = marks((rng.randrange(WORDS),), rng.choice("UC"))
            line = self.fresh_line()
            half = ROW_BYTES * rng.randrange(2)
            row = line + half
            await self.plant(row, pattern)
            kind = rng.randrange(6)
            if kind < 2:
                domain, privileged = (DOMAIN, rng.random() < 0.3) if kind == 0 else (OTHER_DOMAIN, True)
                for _ in range(rng.randrange(1, 4)):
                    if rng.random() < 0.6:
                        size = rng.randrange(6)
                        start = rng.randrange(ROW_BYTES >> size) << size
                        offset = start + rng.randrange(1 << size)
                        shape = (offset, rng.randrange(1, start + (1 << size) - offset + 1), size)
                        await self.core_load(row, pattern, shape, domain, privileged)
                    else:
                        await self.core_store(row, pattern, rng.randrange(6), domain, privileged)
            elif kind == 2:
                start = rng.randrange(LINE_BYTES)
                await self.network_read(row, pattern, start, rng.randrange(1, LINE_BYTES - start + 1),
                                        rng.choice(PEER_TILES))
            elif kind == 3:
                await self.network_write(row, pattern, rng.choice(PEER_TILES))
            else:
                start = rng.randrange(LINE_BYTES)
                await self.transfer(row, pattern, start, rng.randrange(1, LINE_BYTES - start + 1))
        await self.env.settle()
        self.env.no_backpressure()
        self.finish()


# BUILDS


class CacheReports:
    env_class = CacheSourcesEnv


class SpmReports:
    env_class = SpmSourcesEnv


@pyuvm.test()
class CacheDataReportsCore(CacheReports, CoreWords):
    pass


@pyuvm.test()
class CacheDataReportsPrivileged(CacheReports, PrivilegedDomain):
    pass


@pyuvm.test()
class CacheDataReportsNetwork(CacheReports, NetworkWords):
    pass


@pyuvm.test()
class CacheDataReportsRandom(CacheReports, RandomSources):
    pass


@pyuvm.test()
class SpmDataReportsCore(SpmReports, CoreWords):
    pass


@pyuvm.test()
class SpmDataReportsPrivileged(SpmReports, PrivilegedDomain):
    pass


@pyuvm.test()
class SpmDataReportsNetwork(SpmReports, NetworkWords):
    pass


@pyuvm.test()
class SpmDataReportsRandom(SpmReports, RandomSources):
    pass
