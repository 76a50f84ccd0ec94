"""Registers, Bare translation and reset at the top level"""

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from top_build import run_top
from env.bsw_config import (
    ACC_EXEC,
    ACC_READ,
    ACC_WRITE,
    ATP_SV39,
    CTX_SATP,
    FENCE_SFENCE_VMA,
    ID_VALUE,
    PRIV_M,
    PRIV_S,
    PRIV_U,
    REG_BCAST_EN,
    REG_CONFIG,
    REG_ID,
    REG_L2_HITS,
    REG_SHOOT_MAX,
    REG_SLICE_BASE,
    REG_SLICE_STRIDE,
    REG_SPACE,
    make_satp,
)
from env.bsw_core import CoreRequest
from env.bsw_env import CLOCK_NS
from env.bsw_tests import TopTest


@pyuvm.test()
class RegisterMap(TopTest):
    """Reset values, read/write fields, strobes and unmapped addresses."""

    async def scenario(self):
        cfg = self.cfg
        expect = {
            REG_ID: ID_VALUE,
            REG_CONFIG: cfg.num_harts | (cfg.num_slices << 8) | (cfg.num_walk << 16),
            REG_BCAST_EN: 0,
            REG_SPACE: sum(hart << (3 * hart) for hart in range(cfg.num_harts)),
        }
        for address, value in expect.items():
            seen = await self.reg_read(address)
            self.logger.info(f"register {address:#05x} reads {seen:#x}, expected {value:#x}")
            self.expect(seen == value, f"register {address:#x} reads {seen:#x}, expected {value:#x}")

        # read-only registers ignore writes
        await self.reg_write(REG_ID, 0)
        self.expect(await self.reg_read(REG_ID) == ID_VALUE, "ID changed by a write")

        # writable fields and the bits above the last hart
        all_harts = (1 << cfg.num_harts) - 1
        await self.reg_write(REG_BCAST_EN, 0xFFFFFFFF)
        seen = await self.reg_read(REG_BCAST_EN)
        self.expect(seen == all_harts, f"BCAST_EN reads {seen:#x} after writing ones, expected {all_harts:#x}")
        await self.reg_write(REG_BCAST_EN, 0)
        space_mask = (1 << (3 * cfg.num_harts)) - 1
        await self.reg_write(REG_SPACE, 0xFFFFFFFF)
        seen = await self.reg_read(REG_SPACE)
        self.expect(seen == space_mask & 0xFFFFFFFF, f"SPACE reads {seen:#x} after writing ones")
        await self.apb.write(REG_SPACE, 0, strb=0x1)
        seen = await self.reg_read(REG_SPACE)
        self.expect(seen == space_mask & 0xFFFFFF00, f"SPACE reads {seen:#x} after a one-byte write of zero")
        await self.reg_write(REG_SPACE, expect[REG_SPACE])

        # unmapped and unaligned addresses
        for address in (0x010, 0x0FC, REG_SLICE_BASE + 0x1C, REG_SLICE_BASE + cfg.num_slices * REG_SLICE_STRIDE,
                        REG_ID + 2):
            seen = await self.reg_read(address, error_expected=True)
            self.expect(seen == 0, f"unmapped address {address:#x} reads {seen:#x}")
        self.logger.info("unmapped addresses answered with PSLVERR")

        # per-slice counters clear on a write
        for index in range(cfg.num_slices):
            base = REG_SLICE_BASE + index * REG_SLICE_STRIDE
            await self.reg_write(base + REG_L2_HITS, 0)
            await self.reg_write(base + REG_SHOOT_MAX, 0)
            seen = await self.reg_read(base + REG_L2_HITS)
            self.expect(seen == 0, f"slice {index} L2_HITS reads {seen} after a clear on an idle block")


@pyuvm.test()
class BareAndMachine(TopTest):
    """Bare and M-mode translation with every access type and the two-cycle latency."""

    async def scenario(self):
        requests = []
        for port in range(self.cfg.num_l1):
            for priv, acc in ((PRIV_M, ACC_READ), (PRIV_M, ACC_WRITE), (PRIV_S, ACC_EXEC), (PRIV_U, ACC_WRITE)):
                va = self.rng.randrange(1 << 56) & ~7
                requests.append(await self.translate(port, va, priv=priv, acc=acc))
        for va in (1 << 56, (1 << 64) - 8, 0xFF00_0000_0000_1000):
            requests.append(await self.translate(1, va, priv=PRIV_S, acc=ACC_READ))
            requests.append(await self.translate(0, va, priv=PRIV_M, acc=ACC_EXEC))

        # M-mode ignores satp
        await self.write_context(0, CTX_SATP, make_satp(ATP_SV39, 0x80000, asid=3))
        await self.edges(2)
        requests.append(await self.translate(1, 0x1234_5678, priv=PRIV_M, acc=ACC_WRITE))
        await self.write_context(0, CTX_SATP, 0)
        await self.edges(2)

        latencies = sorted({item.latency for item in requests})
        self.logger.info(f"Bare latencies seen: {latencies}")
        self.expect(latencies == [2], f"Bare translation latency {latencies}, expected 2")

        # back-to-back requests, one per cycle
        items = [CoreRequest(va=0x1000 * index, priv=PRIV_M) for index in range(12)]
        self.core(0).driver.set_max_stall(0)
        self.send(0, items)
        for item in items:
            await self.wait_answer(item)
        accepts = [item.accept_edge for item in items]
        gaps = {later - earlier for earlier, later in zip(accepts, accepts[1:])}
        self.logger.info(f"back-to-back accept spacing {sorted(gaps)}")
        self.expect(gaps == {1}, f"back-to-back Bare requests were accepted with spacing {sorted(gaps)}")


@pyuvm.test()
class ResetUnderTraffic(TopTest):
    """Reset in mid-traffic with a fence outstanding, then drain and map again, three times."""

    async def scenario(self):
        await self.map_identity_sv39()
        for round_number in range(3):
            traffic = [self.random_traffic(port, 40, self.sv39_pages, max_gap=2) for port in range(self.cfg.num_l1)]
            await self.fence(0, FENCE_SFENCE_VMA, wait=False)
            await self.edges(150 + 37 * round_number)
            busy = not all(core.idle for core in self.env.cores)
            self.logger.info(f"round {round_number}: reset at edge {self.edge} with traffic busy={busy}")
            self.sample_reset(busy)
            await self.reset(3 + round_number)
            await self.stop_traffic(traffic)
            await self.drain()
            await self.map_identity_sv39()


@pyuvm.test()
class FirstCycleAfterReset(TopTest):
    """Requests and a fence presented through a reset release are taken in the second cycle after it."""

    async def scenario(self):
        await self.map_identity_sv39()

        # Present requests and a fence through the release. The readies are flops that rise at the
        # first edge after the release, so everything is taken at the second edge.
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 2)
        first = [CoreRequest(va=0x4000 + 0x10 * port, priv=PRIV_S) for port in range(self.cfg.num_l1)]
        for port, item in enumerate(first):
            self.send(port, [item])
        fence = await self.fence(1 % self.cfg.num_harts, FENCE_SFENCE_VMA, wait=False)
        await ClockCycles(self.dut.clk, 2)
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_n.value = 1
        release_edge = self.edge + 1
        accept_edge = release_edge + 1
        await RisingEdge(self.dut.clk)
        for item in first:
            await self.wait_answer(item)
        await self.wait_fence(fence)
        for item in first:
            self.logger.info(f"first-cycle request {item} accepted at edge {item.accept_edge}, latency {item.latency}")
            self.expect(item.accept_edge == accept_edge,
                        f"port {item.port} request was accepted at edge {item.accept_edge}, not {accept_edge}")
            self.expect(item.latency == 2, f"first-cycle request latency {item.latency}, expected 2")
            self.expect(not item.response["fault"] and item.response["pa"] == item.va,
                        f"first-cycle request got {item}, expected the Bare translation")
        self.expect(fence.accept_edge == accept_edge,
                    f"fence accepted at edge {fence.accept_edge}, not {accept_edge}")
        self.logger.info(f"fence presented across reset done after {fence.latency} cycles")


def test_top_basic():
    run_top(__file__)
