"""cocotb driver that runs the network model against the link pins of several tiles."""

import cocotb
from cocotb.triggers import RisingEdge

from .network import LinkOut


class LinkPins:
    """noc_* and rst_ni of one tile, found by prefix (for example t0_ gives t0_noc_out_valid)."""

    def __init__(self, dut, prefix):
        def pin(name):
            return getattr(dut, f"{prefix}{name}")

        self.out_valid = pin("noc_out_valid")
        self.out_class = pin("noc_out_class")
        self.out_head = pin("noc_out_head")
        self.out_tail = pin("noc_out_tail")
        self.out_poison = pin("noc_out_poison")
        self.out_data = pin("noc_out_data")
        self.out_credit = pin("noc_out_credit")
        self.in_valid = pin("noc_in_valid")
        self.in_class = pin("noc_in_class")
        self.in_head = pin("noc_in_head")
        self.in_tail = pin("noc_in_tail")
        self.in_poison = pin("noc_in_poison")
        self.in_data = pin("noc_in_data")
        self.in_credit = pin("noc_in_credit")
        self.rst_n = pin("rst_ni")

    def idle(self):
        self.in_valid.value = 0
        self.in_class.value = 0
        self.in_head.value = 0
        self.in_tail.value = 0
        self.in_poison.value = 0
        self.in_data.value = 0
        self.out_credit.value = 0

    def sample(self):
        valid = int(self.out_valid.value)
        return LinkOut(
            valid=valid,
            cls=int(self.out_class.value) if valid else 0,
            head=int(self.out_head.value) if valid else 0,
            tail=int(self.out_tail.value) if valid else 0,
            poison=int(self.out_poison.value) if valid else 0,
            data=int(self.out_data.value) if valid else 0,
            in_credit=int(self.in_credit.value),
            rst_n=int(self.rst_n.value),
        )

    def drive(self, link_in):
        self.in_valid.value = link_in.valid
        if link_in.valid:
            self.in_class.value = link_in.cls
            self.in_head.value = link_in.head
            self.in_tail.value = link_in.tail
            self.in_poison.value = link_in.poison
            self.in_data.value = link_in.data
        self.out_credit.value = link_in.out_credit


class NetworkDriver:
    """Steps the network once per clock edge: samples every tile, then drives every tile."""

    def __init__(self, clock, pins, network):
        self.clock = clock
        self.pins = pins  # tile -> LinkPins
        self.network = network
        self.cycle = 0
        self.task = None

    def start(self):
        for pins in self.pins.values():
            pins.idle()
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1
            outs = {tile: pins.sample() for tile, pins in self.pins.items()}
            ins = self.network.step(self.cycle, outs)
            for tile, pins in self.pins.items():
                pins.drive(ins[tile])
