from collections import deque

from dv.model.home_messages import ACK, RDATA, READ, WRITE, packet_message
from dv.net.packet import window

RETURN_BASE = 0x1000_0000  # return and ack addresses in the agent's own window
ACK_BASE = 0x2000_0000


class Pending:
    def __init__(self, key, kind, message, callback, expect_failure):
        self.key = key
        self.kind = kind
        self.message = message
        self.callback = callback
        self.expect_failure = expect_failure
        self.abandoned = False  # a reset may have lost its reply


class DmaAgent:
    """A tile that sends READ and WRITE packets to DRAM space (transfers or core remote ops), coherent or
    with the noncoherent bit, and checks each reply: its header against the request, its payload with the
    scoreboard, and exactly one reply per request (none for a WRITE with ack address 0 and no core flag).

    Each outstanding request has its own return or ack address (or core tag), so replies are matched to
    requests whatever order the network gives them. expect_failure=None accepts a reply of either kind,
    True or False insists on one.
    """

    def __init__(self, tile, send, home_of, scoreboard, incarnation=1, domain=0):
        self.tile = tile
        self.send = send
        self.home_of = home_of
        self.scoreboard = scoreboard
        self.incarnation = incarnation
        self.domain = domain
        self.next_key = 0
        self.pending = {}  # key -> Pending
        self.maybe = {}  # key -> Pending whose reply a reset may have lost
        self.outbox = deque()
        self.errors = []
        self.replies = 0
        self.failures = 0

    def idle(self):
        return not self.pending and not self.outbox

    def _key(self):
        self.next_key += 1
        return self.next_key

    def _core_tag(self):
        """A core tag that no outstanding core op of this agent uses."""
        used = {pending.message.header.core_tag for pending in list(self.pending.values()) + list(self.maybe.values())
                if pending.message.header.core}
        tag = self.next_key & 0xFF
        while tag in used:
            tag = (tag + 1) & 0xFF
        return tag

    def read(self, addr, nbytes, cycle, noncoherent=False, core=False, callback=None, expect_failure=False):
        key = self._key()
        fields = dict(dest_tile=self.home_of(addr), source_tile=self.tile, domain=self.domain,
                      incarnation=self.incarnation, noncoherent=int(noncoherent))
        if core:
            fields.update(core=1, core_tag=self._core_tag())
        else:
            fields.update(return_addr=window(self.tile) | RETURN_BASE | (key % 0x10000) * 256 | addr % 256)
        message = packet_message(READ, addr, nbytes, **fields)
        self.pending[key] = Pending(key, READ, message, callback, expect_failure)
        self.scoreboard.dma_read_sent((self.tile, key), addr, nbytes)
        self.outbox.append(message)
        return key

    def write(self, addr, data, cycle, noncoherent=False, core=False, ack=True, callback=None, expect_failure=False,
              poison_flits=()):
        """poison_flits: indexes of data flits (from 1) sent poisoned, as a cut sender's would arrive."""
        key = self._key()
        fields = dict(dest_tile=self.home_of(addr), source_tile=self.tile, domain=self.domain,
                      incarnation=self.incarnation, noncoherent=int(noncoherent))
        if core:
            fields.update(core=1, core_tag=self._core_tag())
        elif ack:
            fields.update(ack_addr=window(self.tile) | ACK_BASE | (key % 0x10000) * 64)
        message = packet_message(WRITE, addr, len(data), data, **fields)
        if poison_flits:
            message.poison = [int(index in poison_flits) for index in range(message.flit_count())]
        if core or ack:
            self.pending[key] = Pending(key, WRITE, message, callback, expect_failure)
            self.scoreboard.dma_write_sent((self.tile, key), addr, data)
        else:
            self.scoreboard.dma_write_sent((self.tile, key), addr, data)
            self.scoreboard.dma_writes.pop((self.tile, key))  # never acknowledged: stays in flight for good
        self.outbox.append(message)
        return key

    def forgive(self):
        """A reset of the memory tile may lose every request in flight: their replies are still checked if
        they come, and are no longer awaited."""
        for key, pending in self.pending.items():
            self.maybe[key] = pending
            self.scoreboard.abandon((self.tile, key))
        self.pending = {}

    def _match(self, header):
        for pending in list(self.pending.values()) + list(self.maybe.values()):
            request = pending.message.header
            if request.core != header.core:
                continue
            if request.core:
                if request.core_tag == header.core_tag and {READ: RDATA, WRITE: ACK}[pending.kind] == header.kind:
                    return pending
            elif pending.kind == READ and header.kind == RDATA and header.target == request.return_addr:
                return pending
            elif pending.kind == WRITE and header.kind == ACK and header.target == request.ack_addr:
                return pending
        return None

    def error(self, text):
        self.errors.append(text)
        raise AssertionError(f"tile {self.tile}: {text}")

    def receive(self, message, cycle):
        header = message.header
        pending = self._match(header)
        if pending is None:
            self.error(f"reply that answers no request: {message}")
        if self.maybe.pop(pending.key, None) is None:
            del self.pending[pending.key]
        else:
            pending.abandoned = True
        request = pending.message.header
        self.replies += 1
        wrong = []
        if header.source_tile != request.dest_tile:
            wrong.append("source_tile")
        for name in ("length", "domain", "incarnation", "core", "core_tag"):
            if getattr(header, name) != getattr(request, name):
                wrong.append(name)
        if pending.kind == READ and not request.core and header.ack_addr != request.ack_addr:
            wrong.append("ack_addr")
        if header.error != header.failure:
            wrong.append("error and failure differ")
        if message.poisoned:
            wrong.append("poisoned flit")
        if wrong:
            self.error(f"{message} for {pending.message} differs in {wrong}")
        failed = bool(header.failure)
        if pending.expect_failure is not None and failed != pending.expect_failure:
            self.error(f"{'failure' if failed else 'good'} reply {message} for {pending.message}")
        if failed:
            self.failures += 1
        key = (self.tile, pending.key)
        if pending.kind == READ:
            if failed and message.payload is not None:
                self.error(f"failure RDATA with data flits: {message}")
            if not failed and (message.payload is None or len(message.payload) != request.nbytes):
                self.error(f"RDATA without its {request.nbytes} bytes: {message}")
            if not pending.abandoned:
                self.scoreboard.dma_read_returned(key, None if failed else message.payload, self.tile)
        else:
            if header.nbytes != request.nbytes:
                self.error(f"ACK credits {header.nbytes} bytes for a WRITE of {request.nbytes}")
            if not pending.abandoned:
                self.scoreboard.dma_write_acked(key, not failed, header.nbytes)
        if pending.callback:
            pending.callback(not failed, message.payload)

    def step(self, cycle):
        while self.outbox:
            if not self.send(self.outbox[0], cycle):
                break
            self.outbox.popleft()
