"""Reset smoke test of the top level"""

import os
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV, DV / "top"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from bsw_runner import build_root, read_filelist, run  # noqa: E402

ID_VALUE = 0x42530100
REG_ID = 0x000
REG_CONFIG = 0x004
SIZES = {
    "full": {"NUM_HARTS": 8, "NUM_SLICES": 4, "NUM_WALK": 4},
    "small": {"NUM_HARTS": 2, "NUM_SLICES": 2, "NUM_WALK": 2, "ITLB_ENTRIES": 8, "DTLB_ENTRIES": 8,
              "L2_ROWS": 16, "L2_WAYS": 2, "L2_CAM": 8, "MSHR_ENTRIES": 8, "PWC_ENTRIES": 8},
}
RESET_CYCLES = 8
CLUSTER_CHECKERS = [
    "bsw_net_sva.sv", "bsw_bind_net.sv", "bsw_shoot_sva.sv", "bsw_bind_shoot.sv", "bsw_top_sva.sv",
    "bsw_bind_top.sv",
]

READY_OUTPUTS = ["treq_ready", "ctx_ready", "fence_ready", "m_axi_rready", "m_axi_bready", "s_apb_pready"]
FLOP_READIES = ["treq_ready", "ctx_ready", "fence_ready", "m_axi_rready", "m_axi_bready"]
FIRST_VA = 0x1234_5678
PA_BITS = 56
VALID_OUTPUTS = ["trsp_valid", "fence_done", "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "pmp_req_valid"]
QUIET_INPUTS = [
    "treq_valid", "trsp_ready", "ctx_valid", "fence_valid", "m_axi_arready", "m_axi_rvalid", "m_axi_awready",
    "m_axi_wready", "m_axi_bvalid", "pmp_req_ready", "pmp_rsp_valid", "pmp_rsp_deny", "s_apb_psel",
    "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata", "s_apb_pstrb", "s_apb_pprot",
]


async def apb_read(dut, address):
    """Read one register with a setup and an access phase; return (data, slverr)."""
    dut.s_apb_paddr.value = address
    dut.s_apb_pwrite.value = 0
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_apb_pready.value):
            data = int(dut.s_apb_prdata.value)
            error = int(dut.s_apb_pslverr.value)
            await Timer(1, unit="ns")
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            return data, error
    raise AssertionError(f"APB read of 0x{address:03x} got no pready within 4 cycles")


async def hold_reset(dut):
    """Start the clock under reset and check that nothing is accepted or driven."""
    for name in QUIET_INPUTS:
        getattr(dut, name).value = 0
    # Give reset a falling edge before the first clock edge. The flops reset on that edge,
    # as an asynchronous reset held from power-on would hold them.
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    dut._log.info("holding reset for %d cycles", RESET_CYCLES)
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in READY_OUTPUTS + VALID_OUTPUTS:
            value = int(getattr(dut, name).value)
            assert value == 0, f"{name} is 0x{value:x} in reset cycle {cycle}"
    dut._log.info("every ready and valid output stayed low in reset")


@cocotb.test()
async def smoke_reset_and_id(dut):
    """Hold reset, then read ID and CONFIG."""
    await hold_reset(dut)
    await Timer(1, unit="ns")
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    data, error = await apb_read(dut, REG_ID)
    dut._log.info("ID reads 0x%08x, pslverr %d", data, error)
    assert error == 0 and data == ID_VALUE, f"ID read 0x{data:08x} with pslverr {error}"

    size = SIZES[os.environ.get("BSW_SMOKE_SIZE", "small")]
    data, error = await apb_read(dut, REG_CONFIG)
    dut._log.info("CONFIG reads 0x%08x, pslverr %d", data, error)
    expected = (size["NUM_WALK"] << 16) | (size["NUM_SLICES"] << 8) | size["NUM_HARTS"]
    assert error == 0 and data == expected, f"CONFIG read 0x{data:08x}, expected 0x{expected:08x}"


@cocotb.test()
async def first_cycle_after_reset(dut):
    """Present a request in the first cycle after reset and expect it taken in the second."""
    await hold_reset(dut)

    # Release reset and present a request on port 0 in the first cycle
    await Timer(1, unit="ns")
    dut.rst_n.value = 1
    dut.treq_va.value = FIRST_VA
    dut.treq_priv.value = 1
    dut.treq_valid.value = 1
    dut.trsp_ready.value = (1 << len(dut.trsp_ready)) - 1
    await ReadOnly()
    for name in FLOP_READIES:
        value = int(getattr(dut, name).value)
        assert value == 0, f"{name} is 0x{value:x} in the first cycle after reset"
    dut._log.info("every ready is still low in the first cycle after reset")

    # Check that every ready is up in the second cycle, which takes the request
    await RisingEdge(dut.clk)
    await ReadOnly()
    for name in FLOP_READIES:
        handle = getattr(dut, name)
        value = int(handle.value)
        assert value == (1 << len(handle)) - 1, f"{name} is 0x{value:x} in the second cycle after reset"
    dut._log.info("every ready is high in the second cycle, the first-cycle request is taken there")
    await RisingEdge(dut.clk)
    dut.treq_valid.value = 0

    # Expect the Bare translation two cycles after acceptance
    await ReadOnly()
    assert int(dut.trsp_valid.value) & 1 == 0, "response presented one cycle after acceptance"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.trsp_valid.value) & 1, "no response two cycles after acceptance"
    pa = int(dut.trsp_pa.value) & ((1 << PA_BITS) - 1)
    fault = int(dut.trsp_fault.value) & 1
    dut._log.info("first-cycle request answered with pa 0x%x, fault %d", pa, fault)
    assert not fault and pa == FIRST_VA & ((1 << PA_BITS) - 1), \
        f"first-cycle request got pa 0x{pa:x} fault {fault}, expected the Bare translation"


def test_top_smoke():
    """Build the top with the cluster checkers and run the reset smoke test."""
    # Run the reduced build unless BSW_SMOKE_SIZE=full asks for the full size, whose
    # C++ compile takes far longer than the test budget. Bind only the cluster-level
    # checkers, and compile without C++ optimization, because a reset and two register
    # reads do not repay a long optimized compile.
    size = os.environ.get("BSW_SMOKE_SIZE", "small")
    print(f"smoke test of the {size} build")
    checkers = [path for path in read_filelist("bsw_sva.f") if path.name in CLUSTER_CHECKERS]
    sources = read_filelist("bsw_full.f") + checkers
    run(f"top_smoke_{size}", "bsw_top", sources, "test_top_smoke", parameters=SIZES[size],
        build_args=["-CFLAGS", "-O0"], extra_env={"BSW_SMOKE_SIZE": size},
        test_dir=str(build_root() / f"top_smoke_{size}_run"))
