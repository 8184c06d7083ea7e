from dv.net.packet import tile_of

from .home_messages import (
    ACK,
    DATA,
    GETM,
    GETS,
    GRANT_E,
    GRANT_M,
    GRANT_S,
    KIND_CODES,
    LINE_BYTES,
    LINE_WORDS,
    PUT_ACK,
    PUTM,
    RDATA,
    READ,
    WORD_BYTES,
    WRITE,
    HomeHeader,
    Message,
)
from .home_parts import (
    CHAINED,
)


class ReplyChecks:
    """Replies of the home: what each request may send, and matching what is seen."""

    def _base_reply(self, request, kind):
        header = request.header
        opcode, sub_op = KIND_CODES[kind]
        reply = HomeHeader(source_tile=self.config.tile, opcode=opcode, sub_op=sub_op,
                           incarnation=header.incarnation)
        if kind in (DATA, PUT_ACK):
            reply.dest_tile = header.source_tile
            reply.target = header.target
            reply.req_tag = header.req_tag
            reply.req_gen = header.req_gen
        elif kind == RDATA:
            reply.length = header.length
            reply.domain = header.domain
            reply.core = header.core
            reply.core_tag = header.core_tag
            if header.core:
                reply.dest_tile = header.source_tile
                reply.target = header.target
            else:
                reply.dest_tile = tile_of(header.return_addr)
                reply.target = header.return_addr
                reply.ack_addr = header.ack_addr
        else:
            reply.length = header.length
            reply.domain = header.domain
            reply.core = header.core
            reply.core_tag = header.core_tag
            if header.core:
                reply.dest_tile = header.source_tile
            else:
                reply.dest_tile = tile_of(header.ack_addr)
                reply.target = header.ack_addr
        return reply

    def _reply_kind(self, request):
        kind = request.kind
        if kind in (GETS, GETM):
            return DATA
        if kind == PUTM:
            return PUT_ACK
        if kind == READ:
            return RDATA
        if request.malformed:
            return None
        if request.header.core or request.header.ack_addr:
            return ACK
        return None

    def _failure_reply(self, request):
        kind = self._reply_kind(request)
        if kind is None:
            return None
        reply = self._base_reply(request, kind)
        reply.error = reply.failure = 1
        return Message(reply, None)

    def _expected_reply(self, request):
        """The reply the request's state calls for now, or None while it is not ready."""
        if request.refusal is not None:
            return request.reply
        kind = self._reply_kind(request)
        if kind is None:
            return None
        if request.noncoherent:
            return self._slot_reply(request, kind)
        parts = request.parts
        if any(part.state == CHAINED for part in parts):
            return None
        if kind == DATA:
            part = parts[0]
            if part.reply_sent or not part.line_probes_resolved() or part.data is None:
                return None
            reply = self._base_reply(request, DATA)
            reply.length = LINE_BYTES - 1
            reply.home_tag, reply.home_gen = part.tag or 0, part.gen or 0
            reply.home_inc = self.config.incarnation
            if request.kind == GETM:
                reply.grant = GRANT_M
            elif part.row in ("none", "Oreq"):
                reply.grant = GRANT_E
            else:
                reply.grant = GRANT_S
            reply.word_poison = part.word_poison
            reply.error = int(part.data_error)
            return Message(reply, part.data)
        if kind == PUT_ACK:
            part = parts[0]
            if part.reply_sent or part.write in ("needed", "issued"):
                return None
            reply = self._base_reply(request, PUT_ACK)
            reply.error = reply.failure = int(part.write_error)
            return Message(reply, None)
        if request.reply_sent:
            return None
        if kind == RDATA:
            if any(part.data is None for part in parts):
                return None
            reply = self._base_reply(request, RDATA)
            failed = any(part.data_error or part.bad_word for part in parts)
            if failed:
                reply.error = reply.failure = 1
                return Message(reply, None)
            return Message(reply, self._packet_bytes(request, {part.line: part.data for part in parts}))
        if any(part.write != "done" for part in parts):
            return None
        reply = self._base_reply(request, ACK)
        if request.failed or any(part.write_error for part in parts):
            reply.error = reply.failure = 1
        return Message(reply, None)

    @staticmethod
    def _packet_bytes(request, lines):
        header = request.header
        out = bytearray()
        for addr in range(header.target, header.target + header.nbytes):
            line = addr & ~(LINE_BYTES - 1)
            out.append(lines[line][addr - line])
        return bytes(out)

    def _reply_candidates(self, header):
        candidates = []
        for request in self.requests:
            if request.reply_sent or (request.parts and request.parts[0].reply_sent):
                continue
            kind = self._reply_kind(request)
            if kind != header.kind:
                continue
            base = self._base_reply(request, kind)
            keys = ("dest_tile", "target", "incarnation", "req_tag", "req_gen", "core_tag", "ack_addr")
            if all(getattr(base, key) == getattr(header, key) for key in keys):
                candidates.append(request)
        return candidates

    def _reply_out(self, message):
        header = message.header
        candidates = self._reply_candidates(header)
        if message.kind == DATA:
            for request in candidates:
                if request.parts:
                    self._settle_eviction_tag(request.parts[0], header)
        if not candidates:
            self.fail(f"reply that answers no request: {message}")
        if not any(self._expected_reply(request) is not None for request in candidates):
            if self._confirm_lines([line for request in candidates for line in request.lines()]):
                candidates = self._reply_candidates(header)
        problems = []
        for request in sorted(candidates, key=lambda item: item.seq):
            expected = self._expected_reply(request)
            if expected is None:
                problems.append(f"{request}: not ready ({self._why_not_ready(request)})")
                continue
            problem = self._compare_reply(request, message, expected)
            if problem is None:
                self._reply_sent(request, message)
                return
            problems.append(f"{request}: {problem}")
        for request in sorted(candidates, key=lambda item: item.seq):
            if request.noncoherent and request.kind == READ and self._swap_slot_data(request, message):
                self._reply_sent(request, message)
                return
        self.fail(f"reply {message} matches no request that may send it:\n  " + "\n  ".join(problems))

    SLOT_READ_FIELDS = ("line_data", "read_error", "accesses_done", "read_issued")

    def _swap_slot(self, first, second):
        for name in self.SLOT_READ_FIELDS:
            value = getattr(first, name)
            setattr(first, name, getattr(second, name))
            setattr(second, name, value)

    def _swap_slot_data(self, request, message):
        """Non-coherent READs of the same lines may take each other's bursts: which slot a burst serves is
        not visible on the memory port."""
        for other in self.requests:
            if other is request or not other.noncoherent or other.kind != READ or other.reply_sent \
                    or other.lines() != request.lines() or not other.accesses_done:
                continue
            self._swap_slot(request, other)
            expected = self._expected_reply(request)
            if expected is not None and self._compare_reply(request, message, expected) is None:
                for access in list(self.outstanding.values()):
                    access.owners = [other if owner is request else request if owner is other else owner
                                     for owner in access.owners]
                return True
            self._swap_slot(request, other)
        return False

    def _compare_reply(self, request, message, expected):
        header = message.header
        ignore = ["home_tag", "home_gen"]
        if request.refusal is not None or expected.header.kind in (DATA, PUT_ACK):
            ignore.append("domain")
        if request.refusal is not None:
            ignore += ["home_inc", "length"] if expected.header.kind == DATA else []
        elif expected.header.kind == DATA:
            part = request.parts[0]
            if part.tag is not None and (header.home_tag, header.home_gen) != (part.tag, part.gen):
                return f"home_tag {header.home_tag}.{header.home_gen}, entry is {part.tag}.{part.gen}"
            if part.tag is None and self.tags.get(header.home_tag) not in (None, part):
                return f"home_tag {header.home_tag} held by {self.tags[header.home_tag]}"
            if part.word_poison and not part.data_error:
                ignore.append("error")
        differences = header.differences(expected.header, ignore)
        if differences:
            return f"fields {differences} differ: expected {expected.header}"
        if (expected.payload is None) != (message.payload is None):
            return "data flits present" if message.payload is not None else "no data flits"
        if expected.payload is not None:
            skip = set()
            if expected.header.kind == DATA:
                for word in range(LINE_WORDS):
                    if expected.header.word_poison >> word & 1:
                        skip.update(range(word * WORD_BYTES, (word + 1) * WORD_BYTES))
            wrong = [offset for offset in range(len(expected.payload))
                     if offset not in skip and message.payload[offset] != expected.payload[offset]]
            if len(message.payload) != len(expected.payload) or wrong:
                first = wrong[0] if wrong else 0
                return (f"payload differs from byte {first}: sent {message.payload[first:first + 8].hex()}, "
                        f"expected {expected.payload[first:first + 8].hex()}")
        return None

    def _why_not_ready(self, request):
        for part in request.parts:
            if part.state == CHAINED:
                return f"{part} waits behind {self.chains.get(part.line, [None])[0]}"
            if not part.probes_resolved():
                return f"{part} waits for probe answers"
            if part.read in ("needed", "issued"):
                return f"{part} waits for its DRAM read"
            if part.write in ("needed", "issued"):
                return f"{part} waits for its DRAM write"
        return "reply already sent"

    def _reply_sent(self, request, message):
        if request.refusal is not None or request.noncoherent or request.kind in (READ, WRITE):
            request.reply_sent = True
        if request.parts and request.kind in (GETS, GETM, PUTM):
            part = request.parts[0]
            if request.kind != PUTM:
                if part.tag is None:
                    self._bind(part, message.header.home_tag, message.header.home_gen)
                part.tentative = False
            part.reply_sent = True
            part.probe_only = False
            part.observed = True
            if request.kind in (GETS, GETM):
                part.data_cycle = self.cycle
                part.unblock = "waiting"
            request.reply_sent = True
        for part in request.parts:
            part.observed = True
            part.probe_only = False
            part.confirmed = True

    def _slot_reply(self, request, kind):
        if not request.accesses_done:
            return None
        reply = self._base_reply(request, kind)
        if kind == RDATA:
            if request.read_error:
                reply.error = reply.failure = 1
                return Message(reply, None)
            return Message(reply, self._packet_bytes(request, request.line_data))
        if request.failed or request.write_error:
            reply.error = reply.failure = 1
        return Message(reply, None)
