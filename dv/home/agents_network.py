import random

from dv.model.home_messages import NUM_CLASSES


class Hold:
    def __init__(self, predicate):
        self.predicate = predicate
        self.messages = []
        self.active = True


class InFlight:
    def __init__(self, message, cycle, ready):
        self.message = message
        self.flits = message.flits()
        self.sent = cycle
        self.ready = ready
        self.delivered = 0  # flits handed to a pulling destination


class UnorderedNetwork:
    """Packet network with one queue per destination and class, reordering within a class.

    Each destination has an input of depth flits per class. A sender may send a packet of class c to a
    destination only while that input has room for all its flits, or is empty (send() returns False
    otherwise, and the sender tries again later: backpressure). Packets of one class may be delivered in
    any order, and a packet is delivered whole, so its flits stay together.

    Endpoints are attached with a receive callback. A destination with a flit-level consumer (the bench's
    link driver into the memory tile) is attached with receive=None and pulls flits with next_flit().
    """

    def __init__(self, depth=8, seed=1, reorder=True, stall=0.0, latency=1, jitter=0):
        self.depth = depth
        self.rng = random.Random(seed)
        self.reorder = reorder
        self.stall = stall  # chance per cycle that a destination's class does not drain
        self.latency = latency
        self.jitter = jitter
        self.endpoints = {}
        self.queues = {}  # (dest, cls) -> list of InFlight
        self.current = {}  # (dest, cls) -> InFlight being pulled flit by flit
        self.holds = []
        self.down = {}  # tile -> cycle its reset and walk end; packets for it are discarded until then
        self.discarded = []
        self.sent = []  # every message accepted, in order
        self.delivered_count = 0
        self.on_deliver = []

    def attach(self, tile, receive=None, accepts=None):
        """receive(message, cycle) is called for each delivered packet. accepts(cls) -> bool, when given,
        says whether the endpoint takes a packet of that class now (its credits)."""
        self.endpoints[tile] = (receive, accepts)
        for cls in range(NUM_CLASSES):
            self.queues[(tile, cls)] = []

    def _used(self, dest, cls):
        return sum(len(item.flits) - item.delivered for item in self.queues[(dest, cls)])

    def can_send(self, message):
        dest = message.header.dest_tile
        if dest not in self.endpoints:
            raise KeyError(f"no endpoint at tile {dest} for {message}")
        used = self._used(dest, message.cls)
        return used == 0 or used + message.flit_count() <= self.depth

    def send(self, message, cycle):
        """Queue a message for its header's dest_tile. Returns False (nothing queued) while its input is full."""
        if not self.can_send(message):
            return False
        self.sent.append(message)
        for hold in self.holds:
            if hold.active and hold.predicate(message):
                hold.messages.append((message, cycle))
                return True
        self._enqueue(message, cycle)
        return True

    def _enqueue(self, message, cycle):
        delay = self.latency + (self.rng.randint(0, self.jitter) if self.jitter else 0)
        self.queues[(message.header.dest_tile, message.cls)].append(InFlight(message, cycle, cycle + delay))

    def _ready(self, dest, cls, cycle):
        return [item for item in self.queues[(dest, cls)] if item.ready <= cycle and item.delivered == 0]

    def _pick(self, ready):
        return self.rng.choice(ready) if self.reorder else min(ready, key=lambda item: item.sent)

    def step(self, cycle):
        """Delivers at most one packet per destination and class, chosen at random among the ready ones."""
        for (dest, cls), queue in self.queues.items():
            receive, accepts = self.endpoints[dest]
            if receive is None or not queue:
                continue
            if self.stall and self.rng.random() < self.stall:
                continue
            if accepts is not None and not accepts(cls):
                continue
            ready = self._ready(dest, cls, cycle)
            if not ready:
                continue
            item = self._pick(ready)
            queue.remove(item)
            if self.down.get(dest, -1) >= cycle:
                self.discarded.append(item.message)
                continue
            self.delivered_count += 1
            for listener in self.on_deliver:
                listener(item.message, cycle)
            receive(item.message, cycle)

    def next_flit(self, dest, cls, cycle):
        """Flit-level delivery for a pulled destination: the next flit of class cls, or None. A started
        packet finishes before another packet of that class starts. The message is returned with its last
        flit as (flit, message); earlier flits come as (flit, None)."""
        item = self.current.get((dest, cls))
        if item is None:
            if self.stall and self.rng.random() < self.stall:
                return None
            ready = self._ready(dest, cls, cycle)
            if not ready:
                return None
            item = self._pick(ready)
            self.current[(dest, cls)] = item
        flit = item.flits[item.delivered]
        item.delivered += 1
        if item.delivered < len(item.flits):
            return flit, None
        del self.current[(dest, cls)]
        self.queues[(dest, cls)].remove(item)
        self.delivered_count += 1
        for listener in self.on_deliver:
            listener(item.message, cycle)
        return flit, item.message

    def reset_tile(self, tile, until=None):
        """Tile reset: packets queued or held for it are discarded, and so are packets that reach it until
        cycle until (its walk). A packet part-way into a pulled destination is left to the bench."""
        if until is not None:
            self.down[tile] = until
        dropped = []
        for cls in range(NUM_CLASSES):
            queue = self.queues[(tile, cls)]
            keep = [item for item in queue if item.delivered]
            dropped += [item.message for item in queue if not item.delivered]
            queue[:] = keep
        for hold in self.holds:
            dropped += [message for message, _ in hold.messages if message.header.dest_tile == tile]
            hold.messages = [(message, cycle) for message, cycle in hold.messages if message.header.dest_tile != tile]
        self.discarded += dropped
        return dropped

    def hold(self, predicate):
        """Keep back packets whose message matches until release(hold)."""
        hold = Hold(predicate)
        self.holds.append(hold)
        return hold

    def release(self, hold, cycle=0):
        hold.active = False
        for message, _ in hold.messages:
            self._enqueue(message, cycle)
        hold.messages = []
        self.holds.remove(hold)

    def idle(self):
        return not any(self.queues.values()) and not any(hold.messages for hold in self.holds)

    def pending(self):
        return [item.message for queue in self.queues.values() for item in queue]
