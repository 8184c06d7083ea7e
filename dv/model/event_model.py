"""Reference model of the event unit, cycle by cycle: counter slots, drains, transfer slots, commands."""

NUM_BANKS = 8
NUM_SLOTS = 64
NUM_XFER = 64
PENDING_MAX = 63


def rotate_pick(requests, start):
    """First requester at or after start, else the first one; None when nobody asks."""
    for index in list(range(start, len(requests))) + list(range(0, start)):
        if requests[index]:
            return index
    return None


class EventInputs:
    def __init__(self):
        self.claim = [0] * NUM_BANKS
        self.line = [0] * NUM_BANKS
        self.free = [0] * NUM_BANKS
        self.freed = [0] * NUM_BANKS
        self.busy_slot = [0] * NUM_BANKS
        self.xfer_claim = [0] * NUM_BANKS
        self.add_d1 = [0] * NUM_BANKS
        self.add_d1_slot = [0] * NUM_BANKS
        self.add_d2 = [0] * NUM_BANKS
        self.add_d2_slot = [0] * NUM_BANKS
        self.fire = [0] * NUM_BANKS
        self.fire_slot = [0] * NUM_BANKS
        self.command_valid = [0] * NUM_BANKS
        self.command_poison = [0] * NUM_BANKS
        self.command = [0] * NUM_BANKS
        self.xfer_available = 1
        self.xfer_released = 0
        self.notify_ready = 0
        self.notify_done = 0
        self.notify_done_slot = 0


class EventModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.in_use = [False] * NUM_SLOTS
        self.line = [0] * NUM_SLOTS
        self.pending = [0] * NUM_SLOTS
        self.draining = [False] * NUM_SLOTS
        self.claim_start = 0
        self.xfer_start = 0
        self.drain_start = 0
        self.offer = None
        self.xfer_free = NUM_XFER
        self.error = None
        self.fires_in = 0
        self.fires_lost = 0
        self.drained = 0

    def slot_busy(self, slot):
        return self.pending[slot] != 0 or self.draining[slot]

    def step(self, inputs):
        """Outputs of this cycle; the state moves to the next cycle."""
        out = {}
        free = [slot for slot in range(NUM_SLOTS) if not self.in_use[slot]]
        out["none_free"] = int(not free)
        out["slot_granted"] = free[0] if free else None
        winner = rotate_pick(inputs.claim, self.claim_start) if free else None
        out["slot_grant"] = 0 if winner is None else 1 << winner

        busy = 0
        for bank in range(NUM_BANKS):
            query = inputs.busy_slot[bank]
            in_flight = ((inputs.add_d1[bank] and inputs.add_d1_slot[bank] == query)
                         or (inputs.add_d2[bank] and inputs.add_d2_slot[bank] == query)
                         or (inputs.fire[bank] and inputs.fire_slot[bank] == query))
            if self.slot_busy(query) or in_flight:
                busy |= 1 << bank
        out["busy"] = busy

        xfer_enabled = self.xfer_free > 0 and inputs.xfer_available
        xfer_winner = rotate_pick(inputs.xfer_claim, self.xfer_start) if xfer_enabled else None
        out["xfer_grant"] = 0 if xfer_winner is None else 1 << xfer_winner

        live = [bank for bank in range(NUM_BANKS) if inputs.command_valid[bank] and not inputs.command_poison[bank]]
        dropped = any(inputs.command_valid[bank] and inputs.command_poison[bank] for bank in range(NUM_BANKS))
        out["command_valid"] = int(bool(live))
        out["command"] = inputs.command[live[0]] if live else None
        out["notify"] = self.offer
        out["error"] = self.error

        # NEXT STATE
        drain_ready = [self.pending[slot] != 0 and not self.draining[slot] for slot in range(NUM_SLOTS)]
        old_line = list(self.line)

        if winner is not None:
            self.in_use[free[0]] = True
            self.line[free[0]] = inputs.line[winner]
            self.claim_start = winner + 1 if winner + 1 < NUM_BANKS else 0
        for bank in range(NUM_BANKS):
            if inputs.free[bank]:
                self.in_use[inputs.freed[bank]] = False

        fires = [0] * NUM_SLOTS
        for bank in range(NUM_BANKS):
            if inputs.fire[bank]:
                fires[inputs.fire_slot[bank]] += 1
                self.fires_in += 1
        overflowed = []
        for slot in range(NUM_SLOTS):
            done = int(bool(inputs.notify_done) and inputs.notify_done_slot == slot)
            total = self.pending[slot] + fires[slot] - done
            if total > PENDING_MAX:
                self.fires_lost += total - PENDING_MAX
                overflowed.append(slot)
                total = PENDING_MAX
            self.pending[slot] = total
        self.error = old_line[overflowed[0]] if overflowed else None

        if inputs.notify_done:
            self.draining[inputs.notify_done_slot] = False
            self.drained += 1
        if self.offer is not None:
            if inputs.notify_ready:
                self.draining[self.offer[0]] = True
                self.offer = None
        else:
            pick = rotate_pick(drain_ready, self.drain_start)
            if pick is not None:
                self.offer = (pick, old_line[pick])
                self.drain_start = pick + 1 if pick + 1 < NUM_SLOTS else 0

        if xfer_winner is not None:
            self.xfer_start = xfer_winner + 1 if xfer_winner + 1 < NUM_BANKS else 0
        self.xfer_free += -int(xfer_winner is not None) + int(bool(inputs.xfer_released)) + int(dropped)
        return out
