"""Core port of the spm build: every DRAM beat is a remote op to the memory tile."""

import random

import cocotb
from cocotbext.axi import AxiResp

from tb_core_port import (
    DOMAIN,
    ERR_LOCAL_ACCESS,
    SEED,
    SPM,
    TILE,
    WATCHDOG_NS,
    Env,
    Reference,
    make_master,
    refused_bursts_to_uncached_dram,
    user,
)

CACHEABLE_DRAM = 0x0010_0000
UNCACHED_DRAM = 0x0020_0000


class SpmReference(Reference):
    """DRAM bytes live behind the remote op model, as the remote window's do."""

    def _row(self, addr):
        if not addr >> 39:
            key = addr & ~31
            if key not in self.remote_rows:
                self.remote_rows[key] = bytearray(random.Random(f"r{self.env.seed}:{key}").randbytes(32))
            return self.remote_rows[key]
        return super()._row(addr)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def dram_beats_to_ni_out(dut):
    """Cacheable and non-cacheable DRAM loads and stores leave as remote ops, one a line, none to a bank."""
    env = Env(dut, delay=(0, 4), remote_ready_prob=0.6)
    await env.start()
    ref = SpmReference(env)
    rng = random.Random(SEED + 40)
    master = make_master(dut)
    for base in (CACHEABLE_DRAM, UNCACHED_DRAM):
        for _ in range(6):
            addr = base + rng.randrange(0, 0x800)
            length = rng.randrange(1, 160)
            data = rng.randbytes(length)
            result = await master.write(addr, data, size=5, user=user(DOMAIN))
            assert result.resp == AxiResp.OKAY
            ref.write(addr, data)
            start = addr & ~63
            result = await master.read(start, 192, size=5, user=user(DOMAIN))
            assert result.resp == AxiResp.OKAY and result.data == ref.read(start, 192)
    assert not env.ops, "a DRAM beat reached a bank"
    assert env.remote_ops and all(not op["addr"] >> 39 for op in env.remote_ops)
    assert all(op["domain"] == DOMAIN for op in env.remote_ops)

    # the scratchpad still goes to its bank
    result = await master.read(SPM + 0x80, 32, size=5, user=user(DOMAIN))
    assert result.resp == AxiResp.OKAY and len(env.ops) == 1


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def dram_faults(dut):
    """DRAM without a region or with another domain's region answers SLVERR, logged, with no remote op."""
    env = Env(dut)
    await env.start()
    rng = random.Random(SEED + 41)
    master = make_master(dut)
    for addr, user_bits in ((0x0030_0000, user(DOMAIN)), (CACHEABLE_DRAM + 0x40, user(7))):
        for write in (False, True):
            env.errors.clear()
            if write:
                result = await master.write(addr, rng.randbytes(32), size=5, user=user_bits)
            else:
                result = await master.read(addr, 32, size=5, user=user_bits)
            assert result.resp == AxiResp.SLVERR
            await env.cycles(2)
            assert env.errors == [(ERR_LOCAL_ACCESS, addr, (0 << 11) | (TILE << 4) | (user_bits & 15))]
    assert not env.remote_ops and not env.ops


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def refused_bursts_uncached_dram_spm(dut):
    await refused_bursts_to_uncached_dram(dut)
