import random
from collections import deque

from dv.model.home_messages import (
    DATA,
    GETM,
    GETS,
    GRANT_E,
    GRANT_M,
    GRANT_S,
    LINE_BYTES,
    LINE_WORDS,
    NUM_CLASSES,
    PROBE_ACK,
    PROBE_INV,
    PROBE_SHARE,
    PUT_ACK,
    PUTM,
    REPLY,
    UNBLOCK,
    WORD_BYTES,
    line_message,
)

GRANT_STATE = {GRANT_S: "S", GRANT_E: "E", GRANT_M: "M"}
MSHR_TAGS = 16
WRITE_BACKS = 8


class LineState:
    I = "I"  # noqa: E741
    S = "S"
    E = "E"
    M = "M"


class Line:
    def __init__(self, state, data, bad_words=0):
        self.state = state
        self.data = bytearray(data)
        self.bad_words = bad_words  # uncorrectable words


class Mshr:
    def __init__(self, tag, gen, line, kind):
        self.tag = tag
        self.gen = gen
        self.line = line
        self.kind = kind
        self.loads = []  # (offset, nbytes, callback)
        self.stores = []  # (offset, data, callback)
        self.buffer = bytearray(LINE_BYTES)
        self.written = [False] * LINE_BYTES
        self.sent = None  # cycle the Get left, None while it waits for the write-back line

    def merge(self, offset, data):
        self.buffer[offset : offset + len(data)] = data
        for index in range(offset, offset + len(data)):
            self.written[index] = True


class WriteBack:
    def __init__(self, index, gen, line, data, bad_words):
        self.index = index
        self.gen = gen
        self.line = line
        self.data = bytes(data)
        self.bad_words = bad_words
        self.sent = None


def _words_of(offset, nbytes):
    first = offset // WORD_BYTES
    last = (offset + nbytes - 1) // WORD_BYTES
    return sum(1 << word for word in range(first, last + 1))


class CachingAgent:
    """A cache-build tile at the protocol level: MESI lines, MSHRs that send GETS and GETM, write-back
    lines that send PUTM, and probe answers by line state.

    send(message, cycle) -> bool puts a message on the network (False: tried again next step). home_of(line)
    gives the line's home tile. load()/store() hit, or miss and wait in an MSHR; completion calls the
    callback with (ok, data). receive() takes DATA, PUT_ACK and probes, step() sends what waits, answers
    probes after their delay and applies REMOTE_TIMEOUT. reset() loses every line, MSHR and write-back line
    and starts a new incarnation. Every state change and store is reported to the scoreboard.

    The agent keeps the tile's rules: a Get of a line waits while the write-back line holds it, a store
    waits in a GETM MSHR and is retried while a GETS MSHR holds the line, DATA is checked stale first (by
    incarnation, tag, generation and line) and gets its UNBLOCK unless it is a failure, and a probe finds
    the line in a way, in the write-back line or not at all.
    """

    def __init__(self, tile, send, home_of, scoreboard, incarnation=1, remote_timeout=0, probe_delay=(0, 0),
                 seed=1, domain=0):
        self.tile = tile
        self.send = send
        self.home_of = home_of
        self.scoreboard = scoreboard
        self.incarnation = incarnation
        self.remote_timeout = remote_timeout
        self.probe_delay = probe_delay
        self.domain = domain
        self.rng = random.Random(seed)
        self.lines = {}
        self.mshrs = [None] * MSHR_TAGS
        self.mshr_gen = [0] * MSHR_TAGS
        self.write_backs = [None] * WRITE_BACKS
        self.write_back_gen = [0] * WRITE_BACKS
        self.outbox = {cls: deque() for cls in range(NUM_CLASSES)}  # one per class: a reply never waits for a request
        self.probes = []  # (cycle to answer, message)
        self.stale = []  # stale DATA and PUT_ACK received
        self.malformed = []
        self.failures = []  # (line, why) of failure DATA, failure PUT_ACK and timeouts
        self.cycle = 0

    # QUERIES

    def state(self, line):
        entry = self.lines.get(line)
        return entry.state if entry else LineState.I

    def data(self, line):
        entry = self.lines.get(line)
        return bytes(entry.data) if entry else None

    def mshr_of(self, line):
        return next((mshr for mshr in self.mshrs if mshr is not None and mshr.line == line), None)

    def write_back_of(self, line):
        return next((entry for entry in self.write_backs if entry is not None and entry.line == line), None)

    def idle(self):
        return (not any(self.outbox.values()) and not self.probes and all(mshr is None for mshr in self.mshrs)
                and all(entry is None for entry in self.write_backs))

    # STATE CHANGES

    def _set(self, line, state, data=None, bad_words=0):
        if state == LineState.I:
            self.lines.pop(line, None)
        elif data is not None:
            self.lines[line] = Line(state, data, bad_words)
        else:
            self.lines[line].state = state
        self.scoreboard.set_state(self.tile, line, state)

    def _post(self, message):
        self.outbox[message.cls].append(message)

    # CORE ACCESSES

    def load(self, addr, nbytes, cycle, callback=None):
        """A core load within one line. Returns False when it must be retried (no free MSHR)."""
        line, offset = addr & ~(LINE_BYTES - 1), addr % LINE_BYTES
        assert offset + nbytes <= LINE_BYTES
        callback = callback or (lambda ok, data: None)
        entry = self.lines.get(line)
        if entry is not None:
            if entry.bad_words & _words_of(offset, nbytes):
                callback(False, None)
                return True
            data = bytes(entry.data[offset : offset + nbytes])
            self.scoreboard.check_load(self.tile, addr, data)
            callback(True, data)
            return True
        mshr = self.mshr_of(line)
        if mshr is None:
            mshr = self._allocate(line, GETS, cycle)
            if mshr is None:
                return False
        mshr.loads.append((offset, nbytes, callback))
        return True

    def store(self, addr, data, cycle, callback=None):
        """A core store within one line. Returns False when it must be retried."""
        line, offset = addr & ~(LINE_BYTES - 1), addr % LINE_BYTES
        assert offset + len(data) <= LINE_BYTES
        callback = callback or (lambda ok, data: None)
        entry = self.lines.get(line)
        if entry is not None and entry.state in (LineState.E, LineState.M):
            if entry.state == LineState.E:
                self._set(line, LineState.M)
            entry.data[offset : offset + len(data)] = data
            self.scoreboard.store(self.tile, addr, data)
            partly = entry.bad_words & _words_of(offset, len(data))
            full = 0
            for word in range(LINE_WORDS):
                if offset <= word * WORD_BYTES and (word + 1) * WORD_BYTES <= offset + len(data):
                    full |= 1 << word
            entry.bad_words &= ~full
            callback(not (partly & ~full), None)
            return True
        mshr = self.mshr_of(line)
        if mshr is not None:
            if mshr.kind == GETS:
                return False
            mshr.merge(offset, data)
            mshr.stores.append((offset, bytes(data), callback))
            return True
        mshr = self._allocate(line, GETM, cycle)
        if mshr is None:
            return False
        if entry is not None:
            # upgrade: the SHARED copy is gone once the way turns EVICTING
            self._set(line, LineState.I)
        mshr.merge(offset, data)
        mshr.stores.append((offset, bytes(data), callback))
        return True

    def _allocate(self, line, kind, cycle):
        free = [tag for tag, mshr in enumerate(self.mshrs) if mshr is None]
        if not free:
            return None
        tag = self.rng.choice(free)
        self.mshr_gen[tag] = (self.mshr_gen[tag] + 1) % 16
        mshr = Mshr(tag, self.mshr_gen[tag], line, kind)
        self.mshrs[tag] = mshr
        if self.write_back_of(line) is None:
            self._send_get(mshr, cycle)
        return mshr

    def _send_get(self, mshr, cycle):
        mshr.sent = cycle
        self._post(line_message(mshr.kind, mshr.line, dest_tile=self.home_of(mshr.line), source_tile=self.tile,
                                incarnation=self.incarnation, req_tag=mshr.tag, req_gen=mshr.gen,
                                domain=self.domain))

    def evict(self, line, cycle):
        """Replacement or clean of a line: S and E drop silently, M goes to a write-back line as PUTM. Returns
        False when it must be retried (no free write-back line)."""
        entry = self.lines.get(line)
        if entry is None:
            return True
        if entry.state != LineState.M:
            self._set(line, LineState.I)
            return True
        free = [index for index, item in enumerate(self.write_backs) if item is None]
        if not free:
            return False
        index = self.rng.choice(free)
        self.write_back_gen[index] = (self.write_back_gen[index] + 1) % 16
        write_back = WriteBack(index, self.write_back_gen[index], line, entry.data, entry.bad_words)
        self.write_backs[index] = write_back
        self._set(line, LineState.I)
        write_back.sent = cycle
        self._post(line_message(PUTM, line, write_back.data, dest_tile=self.home_of(line), source_tile=self.tile,
                                incarnation=self.incarnation, req_tag=index, req_gen=write_back.gen,
                                word_poison=write_back.bad_words, domain=self.domain))
        return True

    # RECEIVING

    def receive(self, message, cycle):
        kind = message.kind
        if message.poisoned:
            self.malformed.append((cycle, "poisoned", message))
        elif kind == DATA:
            self._data(message, cycle)
        elif kind == PUT_ACK:
            self._put_ack(message, cycle)
        elif kind in (PROBE_SHARE, PROBE_INV):
            low, high = self.probe_delay
            self.probes.append((cycle + self.rng.randint(low, high), message))
        else:
            self.malformed.append((cycle, "not for a caching tile", message))

    def _data(self, message, cycle):
        header = message.header
        mshr = self.mshrs[header.req_tag] if header.req_tag < MSHR_TAGS else None
        stale = (header.incarnation != self.incarnation or mshr is None or mshr.gen != header.req_gen
                 or mshr.line != header.target or mshr.sent is None)
        if stale:
            self.stale.append((cycle, message))
            if not header.failure:
                self._unblock(header)
            return
        if header.failure:
            self.mshrs[header.req_tag] = None
            self.failures.append((mshr.line, "failure DATA"))
            for _, _, callback in mshr.loads + mshr.stores:
                callback(False, None)
            return
        fits = {GETS: (GRANT_S, GRANT_E), GETM: (GRANT_M,)}[mshr.kind]
        if header.grant not in fits or message.payload is None or len(message.payload) != LINE_BYTES:
            self.malformed.append((cycle, f"grant {header.grant} for {mshr.kind}", message))
            return
        self.mshrs[header.req_tag] = None
        line = mshr.line
        data = bytearray(message.payload)
        bad = header.word_poison
        checked = [None if bad >> (offset // WORD_BYTES) & 1 else data[offset] for offset in range(LINE_BYTES)]
        for offset in range(LINE_BYTES):
            if mshr.written[offset]:
                data[offset] = mshr.buffer[offset]
        for word in range(LINE_WORDS):
            if all(mshr.written[word * WORD_BYTES : (word + 1) * WORD_BYTES]):
                bad &= ~(1 << word)
        state = GRANT_STATE[header.grant]
        self._set(line, state, data, bad)
        self.scoreboard.check_load(self.tile, line, checked, "fill")
        for offset, stored, _ in mshr.stores:
            self.scoreboard.store(self.tile, line + offset, stored)
        for offset, nbytes, callback in mshr.loads:
            if bad & _words_of(offset, nbytes):
                callback(False, None)
            else:
                loaded = bytes(data[offset : offset + nbytes])
                self.scoreboard.check_load(self.tile, line + offset, loaded)
                callback(True, loaded)
        for offset, stored, callback in mshr.stores:
            callback(not (header.word_poison & _words_of(offset, len(stored)) & bad), None)
        self._unblock(header)

    def _unblock(self, header):
        self._post(line_message(UNBLOCK, header.target, dest_tile=header.source_tile, source_tile=self.tile,
                                home_tag=header.home_tag, home_gen=header.home_gen, home_inc=header.home_inc))

    def _put_ack(self, message, cycle):
        header = message.header
        entry = self.write_backs[header.req_tag] if header.req_tag < WRITE_BACKS else None
        stale = (header.incarnation != self.incarnation or entry is None or entry.gen != header.req_gen
                 or entry.line != header.target)
        if stale:
            self.stale.append((cycle, message))
            return
        self._free_write_back(entry, cycle, lost=bool(header.failure), why="failure PUT_ACK")

    def _free_write_back(self, entry, cycle, lost, why):
        self.write_backs[entry.index] = None
        if lost:
            self.failures.append((entry.line, why))
            self.scoreboard.forget(entry.line, LINE_BYTES)
        for mshr in self.mshrs:
            if mshr is not None and mshr.line == entry.line and mshr.sent is None:
                self._send_get(mshr, cycle)

    # PROBES

    def _probe(self, message):
        header = message.header
        line = header.target
        share = message.kind == PROBE_SHARE
        write_back = self.write_back_of(line)
        entry = self.lines.get(line)
        data = None
        bad = 0
        if write_back is not None:
            kept, data, bad = 0, write_back.data, write_back.bad_words
        elif entry is None:
            kept = 0
        elif entry.state == LineState.M:
            kept, data, bad = int(share), bytes(entry.data), entry.bad_words
            self._set(line, LineState.S if share else LineState.I)
        else:
            kept = int(share)
            self._set(line, LineState.S if share else LineState.I)
        self._post(line_message(PROBE_ACK, line, data, dest_tile=header.source_tile, source_tile=self.tile,
                                incarnation=self.incarnation, home_tag=header.home_tag, home_gen=header.home_gen,
                                home_inc=header.home_inc, kept=kept, dirty=int(data is not None),
                                word_poison=bad if data is not None else 0))

    # TIME

    def step(self, cycle):
        self.cycle = cycle
        ready = [item for item in self.probes if item[0] <= cycle]
        for item in ready:
            self.probes.remove(item)
            self._probe(item[1])
        if self.remote_timeout:
            for tag, mshr in enumerate(self.mshrs):
                if mshr is not None and mshr.sent is not None and cycle - mshr.sent >= self.remote_timeout:
                    self.mshrs[tag] = None
                    self.failures.append((mshr.line, "Get timeout"))
                    for _, _, callback in mshr.loads + mshr.stores:
                        callback(False, None)
            for entry in list(self.write_backs):
                if entry is not None and cycle - entry.sent >= self.remote_timeout:
                    self._free_write_back(entry, cycle, lost=True, why="PUTM timeout")
        for queue in self.outbox.values():
            while queue:
                if not self.send(queue[0], cycle):
                    break
                queue.popleft()

    def reset(self, incarnation, cycle):
        """Reset of the tile alone: every line, MSHR and write-back line is lost, and the tile comes back
        with a new INCARNATION. MODIFIED data is lost, so the scoreboard forgets it."""
        for line, entry in list(self.lines.items()):
            if entry.state == LineState.M:
                self.scoreboard.forget(line, LINE_BYTES)
            self._set(line, LineState.I)
        for mshr in self.mshrs:
            if mshr is not None:
                for _, _, callback in mshr.loads + mshr.stores:
                    callback(False, None)
        for entry in self.write_backs:
            if entry is not None:
                self.scoreboard.forget(entry.line, LINE_BYTES)
        for message in self.outbox[REPLY]:
            if message.kind == PROBE_ACK and message.header.dirty:
                # a dirty answer that the reset cuts is lost with it
                self.scoreboard.forget(message.line, LINE_BYTES)
        self.mshrs = [None] * MSHR_TAGS
        self.write_backs = [None] * WRITE_BACKS
        self.mshr_gen = [0] * MSHR_TAGS
        self.write_back_gen = [0] * WRITE_BACKS
        for queue in self.outbox.values():
            queue.clear()
        self.probes = []
        self.incarnation = incarnation
