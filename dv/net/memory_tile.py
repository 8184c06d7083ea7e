"""Memory tile on the network: serves DRAM-space WRITE and READ packets from a byte store."""

import logging

from .packet import (
    OP_ACK,
    OP_RDATA,
    OP_READ,
    OP_WRITE,
    TILE_BIT,
    Header,
    make_packet,
    tile_of,
)


class MemoryTile:
    """Replies after a fixed latency; every WRITE is acknowledged as if after its BRESP."""

    def __init__(self, latency=20, allow=None, log=None):
        self.tile = None  # set when attached
        self.latency = latency
        self.allow = allow or (lambda addr, nbytes, write, domain: True)
        self.log = log or logging.getLogger("cocotb.memory_tile")
        self.store = {}
        self.outbox = []
        self.received = []
        self.replies = []
        self.errors = []

    # BYTE STORE

    def write(self, addr, data):
        for offset, value in enumerate(data):
            self.store[addr + offset] = value

    def read(self, addr, nbytes):
        return bytes(self.store.get(addr + offset, 0) for offset in range(nbytes))

    # PACKETS

    def receive(self, packet, cycle):
        header = packet.header
        self.received.append((cycle, packet))
        if packet.closed_by_reset or header.dest_tile != self.tile:
            self.errors.append((cycle, f"dropped {packet}"))
            return
        if header.opcode == OP_WRITE:
            self._write(packet, header, cycle)
        elif header.opcode == OP_READ:
            self._read(header, cycle)
        else:
            self.errors.append((cycle, f"reply at the memory tile: {packet}"))

    def _allowed(self, header, write):
        in_dram = not (header.target >> TILE_BIT) & 1
        return in_dram and self.allow(header.target, header.nbytes, write, header.domain)

    def _write(self, packet, header, cycle):
        failed = packet.poisoned or not self._allowed(header, True)
        if not failed:
            data, _ = packet.payload()
            self.write(header.target, data)
        if header.core:
            self._reply(cycle, Header(dest_tile=header.source_tile, opcode=OP_ACK, length=header.length),
                        header, failed)
        elif header.ack_addr:
            reply = Header(dest_tile=tile_of(header.ack_addr), opcode=OP_ACK, length=header.length,
                           target=header.ack_addr)
            self._reply(cycle, reply, header, failed)

    def _read(self, header, cycle):
        failed = not self._allowed(header, False)
        if header.core:
            reply = Header(dest_tile=header.source_tile, opcode=OP_RDATA, length=header.length,
                           target=header.target)
        else:
            reply = Header(dest_tile=tile_of(header.return_addr), opcode=OP_RDATA, length=header.length,
                           target=header.return_addr, ack_addr=header.ack_addr)
        payload = None if failed else self.read(header.target, header.nbytes)
        self._reply(cycle, reply, header, failed, payload)

    def _reply(self, cycle, reply, request, failed, payload=None):
        reply.source_tile = self.tile
        reply.domain = request.domain
        reply.core = request.core
        reply.core_tag = request.core_tag
        reply.incarnation = request.incarnation
        reply.failure = int(failed)
        reply.error = int(failed)
        if reply.core and reply.opcode == OP_ACK:
            reply.target = 0
        self.replies.append(reply)
        self.outbox.append((cycle + self.latency, make_packet(reply, payload)))

    def poll(self, cycle):
        ready = [flits for when, flits in self.outbox if when <= cycle]
        self.outbox = [(when, flits) for when, flits in self.outbox if when > cycle]
        return ready
