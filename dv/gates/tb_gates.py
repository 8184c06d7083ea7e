import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

CLOCK_NS = 2
TILE_ID = 5
RESET_CYCLES = 8
OPEN_LIMIT = 20000
# Cycles checked after the core port opens
CHECK_CYCLES = int(os.environ.get("SCN_GATES_CHECK_CYCLES", "200"))
BUILD = os.environ.get("SCN_GATES_BUILD", "cache")

# INPUTS
IDLE_INPUTS = [
    "tile_id_i",
    "s_axi_awid", "s_axi_awaddr", "s_axi_awlen", "s_axi_awsize", "s_axi_awburst", "s_axi_awlock",
    "s_axi_awcache", "s_axi_awprot", "s_axi_awuser", "s_axi_awvalid",
    "s_axi_wdata", "s_axi_wstrb", "s_axi_wlast", "s_axi_wvalid", "s_axi_bready",
    "s_axi_arid", "s_axi_araddr", "s_axi_arlen", "s_axi_arsize", "s_axi_arburst", "s_axi_arlock",
    "s_axi_arcache", "s_axi_arprot", "s_axi_aruser", "s_axi_arvalid", "s_axi_rready",
    "noc_out_credit",
    "noc_in_valid", "noc_in_class", "noc_in_head", "noc_in_tail", "noc_in_poison", "noc_in_data",
    "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot",
]
MEMORY_INPUTS = [
    "m_axi_awready", "m_axi_wready",
    "m_axi_bid", "m_axi_bresp", "m_axi_bvalid",
    "m_axi_arready",
    "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid",
]

# OUTPUTS
# Handshakes, credits and the interrupt must be known in every cycle after reset.
ALWAYS_KNOWN = [
    "s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid",
    "noc_out_valid", "noc_in_credit",
    "apb_pready",
    "irq_o",
]
MEMORY_ALWAYS_KNOWN = ["m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready"]

# Response and framing fields must be known while their valid is high; data may stay unknown.
WHILE_VALID = {
    "s_axi_bvalid": ["s_axi_bid", "s_axi_bresp"],
    "s_axi_rvalid": ["s_axi_rid", "s_axi_rresp", "s_axi_rlast"],
    "noc_out_valid": ["noc_out_class", "noc_out_head", "noc_out_tail", "noc_out_poison"],
    "apb_pready": ["apb_pslverr"],
}
MEMORY_WHILE_VALID = {
    "m_axi_awvalid": ["m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst",
                      "m_axi_awlock", "m_axi_awcache", "m_axi_awprot"],
    "m_axi_wvalid": ["m_axi_wstrb", "m_axi_wlast"],
    "m_axi_arvalid": ["m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst",
                      "m_axi_arlock", "m_axi_arcache", "m_axi_arprot"],
}


def known(handle):
    return set(str(handle.value)) <= {"0", "1"}


def ports():
    inputs = IDLE_INPUTS + (MEMORY_INPUTS if BUILD == "cache" else [])
    always = ALWAYS_KNOWN + (MEMORY_ALWAYS_KNOWN if BUILD == "cache" else [])
    qualified = dict(WHILE_VALID, **(MEMORY_WHILE_VALID if BUILD == "cache" else {}))
    return inputs, always, qualified


@cocotb.test()
async def reset_from_x(dut):
    """From an unknown start, every control output is known from the first cycle after reset on."""
    inputs, always, qualified = ports()
    dut.rst_ni.value = 0
    if BUILD == "cache":
        dut.mem_rst_ni.value = 0
    for name in inputs:
        getattr(dut, name).value = TILE_ID if name == "tile_id_i" else 0
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, RESET_CYCLES)
    dut.rst_ni.value = 1
    if BUILD == "cache":
        dut.mem_rst_ni.value = 1

    # Sampled mid-cycle, from the first cycle after reset
    unknown = {}
    opened = None
    cycle = 0
    while cycle < OPEN_LIMIT and (opened is None or cycle < opened + CHECK_CYCLES):
        await FallingEdge(dut.clk_i)
        for name in always:
            if not known(getattr(dut, name)):
                unknown.setdefault(name, [cycle, cycle])[1] = cycle
        for valid, fields in qualified.items():
            if str(getattr(dut, valid).value) == "1":
                for name in fields:
                    if not known(getattr(dut, name)):
                        unknown.setdefault(name, [cycle, cycle])[1] = cycle
        if opened is None and str(dut.s_axi_arready.value) == "1" and str(dut.s_axi_awready.value) == "1":
            opened = cycle
        cycle += 1
        await RisingEdge(dut.clk_i)

    for name, (first, last) in sorted(unknown.items(), key=lambda item: item[1]):
        cocotb.log.error("%s unknown from cycle %d to cycle %d after reset", name, first, last)
    known_from = max((last + 1 for _, last in unknown.values()), default=0)
    cocotb.log.info("core port open %s cycles after reset, %d cycles checked",
                    "never within" if opened is None else opened, cycle)
    print(f"gates {BUILD}: core port open after {opened} cycles, {cycle} cycles checked, "
          f"{len(unknown)} outputs unknown, all known from cycle {known_from}")
    assert not unknown, f"outputs unknown after reset: {sorted(unknown)}"
    assert opened is not None, f"core port still closed {OPEN_LIMIT} cycles after reset"
