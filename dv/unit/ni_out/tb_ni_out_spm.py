"""NI-out of the spm build: DRAM transfers and core DRAM ops become packets to the memory tile."""

import cocotb

from dv.net.packet import OP_READ, OP_WRITE
from ni_out_model import NiOutModel
from tb_ni_out import OWNER, REMOTE, TILE, Bench, own, remote
from tb_ni_out_dma import DMA_BAD, DMA_GOOD, DMA_REGIONS, dram, random_dram_command

MEMORY_TILE = 77


async def start_spm(dut, seed, **kwargs):
    bench = Bench(dut, seed, regions=DMA_REGIONS, **kwargs)
    bench.model = NiOutModel(TILE, DMA_REGIONS, spm=True, memory_tile=MEMORY_TILE)
    bench.memory_tile = MEMORY_TILE
    await bench.start()
    return bench


@cocotb.test()
async def test_spm_dram_transfers(dut):
    """DRAM sources are pulled from the memory tile and DRAM destinations written to it; refusals as specified."""
    bench = await start_spm(dut, 41)
    rng = bench.rng
    for _ in range(60):
        kind = rng.choice(DMA_GOOD * 3 + DMA_BAD)
        size, source, dest, ack = random_dram_command(rng, kind)
        if kind == "dram_to_remote":
            ack = remote(REMOTE, 0x80)
        bench.command(size, source, dest, ack)
    bench.command(512, dram(0x1000), own(0x8000), remote(REMOTE, 0x40))  # ack off the destination's tile
    await bench.run()
    assert bench.released_total == bench.commands_total, "every slot released"
    bench.check_errors()
    kinds = {(header.opcode, header.dest_tile) for _, header, _ in bench.sent_packets}
    assert (OP_READ, MEMORY_TILE) in kinds and (OP_WRITE, MEMORY_TILE) in kinds


@cocotb.test()
async def test_spm_core_dram_ops(dut):
    """Core remote ops to DRAM addresses are sent to the memory tile."""
    bench = await start_spm(dut, 42)
    rng = bench.rng
    for number in range(24):
        write = number % 2
        bench.core(write, dram(rng.randrange(1 << 20) & ~31), 0xFF << (8 * rng.randrange(4)), rng.getrandbits(256),
                   domain=OWNER, slot=number)
    await bench.run()
    bench.check_errors()
    assert all(header.dest_tile == MEMORY_TILE for _, header, _ in bench.sent_packets)
    assert len(bench.sent_packets) == 24
