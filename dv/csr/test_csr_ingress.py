# ============================================================================
# test_csr_ingress.py
# Time base writes against commands inside ingress
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from csr_model import OKAY, SLVERR, Geometry, global_address, owner_address
import watchdog

WATCHDOG_CYCLES = 200_000

OPC_STOP = 0x02
ST_STALE = 0x06


def stop_beat(owner, cookie):
    return OPC_STOP | owner << 8 | cookie << 16


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.geometry = Geometry()
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.window = []
        self.responses = []
        self.now_writes = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.s_cmd_tvalid.value = 0
        dut.s_cmd_tdata.value = 0
        dut.m_rsp_tready.value = 0
        dut.order_ingress_cmd_ready.value = 1
        dut.order_ingress_cpl_valid.value = 0
        dut.order_ingress_cpl.value = 0
        dut.root_csr_idle.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.ingress_order_cmd_valid.value) and int(dut.order_ingress_cmd_ready.value):
                self.window.append(int(dut.ingress_order_cmd.value))
            valid = int(dut.m_rsp_tvalid.value)
            ready = int(dut.m_rsp_tready.value)
            if valid & ready & 1:
                self.responses.append(int(dut.m_rsp_tdata.value) & ((1 << 64) - 1))
            if int(dut.csr_root_now_valid.value):
                self.now_writes.append(int(dut.csr_root_now.value))

    async def write(self, address, value):
        result = await self.axil.write(address, value.to_bytes(4, "little"))
        return int(result.resp)

    async def command(self, beat):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.s_cmd_tdata.value = beat
        dut.s_cmd_tvalid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_cmd_tready.value) & 1:
                break
        dut.s_cmd_tvalid.value = 0

    async def complete(self, index):
        """Completes the window command of the given order as STALE."""
        dut = self.dut
        value = self.window[index]
        port_bits = max(1, (self.geometry.ports - 1).bit_length())
        # win_cmd_t: opcode, port, rob, owner, handle, deadline, tag, gate_id
        low = 6 + 12 + 32 + 32 + 6
        rob = (value >> low) & 0xF
        port = (value >> (low + 4)) & ((1 << port_bits) - 1)
        await RisingEdge(dut.clk)
        completion = (port << 4 | rob) << 8 | ST_STALE
        dut.order_ingress_cpl.value = completion << 32
        dut.order_ingress_cpl_valid.value = 1
        await RisingEdge(dut.clk)
        dut.order_ingress_cpl_valid.value = 0


async def cycles(dut, count):
    for _ in range(count):
        await RisingEdge(dut.clk)


@watchdog.test(WATCHDOG_CYCLES)
async def test_now_while_command_inside(dut):
    """A NOW write is refused while a command is inside ingress, in the
    window or held at its port, and accepted once every response has left."""
    bench = Bench(dut)
    await bench.start()
    now = global_address("NOW")
    ctrl = global_address("CTRL")
    assert await bench.write(owner_address(0, "OWNER_CTRL"), 0xFF01) == OKAY
    assert await bench.write(ctrl, 1) == OKAY

    # a STOP waits in the window
    await bench.command(stop_beat(0, 0x11))
    await cycles(dut, 10)
    assert len(bench.window) == 1, "STOP did not reach the window"
    assert await bench.write(ctrl, 0) == OKAY
    assert await bench.write(now, 0x100) == SLVERR, "NOW accepted with a STOP in the window"

    # its response waits at the port
    await bench.complete(0)
    await cycles(dut, 10)
    assert not bench.responses
    assert await bench.write(now, 0x200) == SLVERR, "NOW accepted with a response at the port"
    assert not bench.now_writes

    # every response has left
    dut.m_rsp_tready.value = 1
    await cycles(dut, 4)
    assert len(bench.responses) == 1 and (bench.responses[0] & 0xFF) == ST_STALE
    assert await bench.write(now, 0x300) == OKAY, "NOW refused after every response left"
    await cycles(dut, 2)
    assert bench.now_writes == [0x300]

    # a command refused at ingress is inside until its response leaves
    dut.m_rsp_tready.value = 0
    assert await bench.write(owner_address(0, "OWNER_CTRL"), 0xFF00) == OKAY
    assert await bench.write(ctrl, 1) == OKAY
    await bench.command(stop_beat(0, 0x22))
    assert await bench.write(ctrl, 0) == OKAY
    assert len(bench.window) == 1, "refused STOP reached the window"
    assert await bench.write(now, 0x400) == SLVERR, "NOW accepted with a command inside"
    dut.m_rsp_tready.value = 1
    await cycles(dut, 4)
    assert len(bench.responses) == 2
    assert await bench.write(now, 0x500) == OKAY
    await cycles(dut, 2)
    assert bench.now_writes == [0x300, 0x500]
