"""Reset in mid-traffic and accesses in the first clock after reset."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from zmdv import channel, framing, regs

from .bench import CLOCK_NS, METRO, TopTest

SEED_RESET = 4401
RESET_CLOCKS = 6


@pyuvm.test()
class ResetMidTraffic(TopTest):
    """Locked traffic, an asynchronous reset, an APB read started during reset and one in the first clock after it."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, **METRO)
    SEED = SEED_RESET
    FORMAT = framing.QPSK
    CLOCKS = 16 * 2048 * 3

    async def body(self):
        bench = self.bench
        dut = bench.dut
        await bench.acquire(frames=4)
        await bench.run_frames(1.5)
        beats_before = bench.decoder.valid_high

        # assert reset between clock edges in mid-traffic
        await RisingEdge(dut.clk)
        await Timer(CLOCK_NS * 0.3, unit="ns")
        dut.rst_n.value = 0
        bench.decoder.reset()
        bench.log(f"reset asserted after {beats_before} LLR beats")
        await ReadOnly()
        assert not int(dut.llr_valid.value), "llr_valid high while reset is asserted"

        # start a read in reset: pready must stay low until the registers leave reset
        read_in_reset = cocotb.start_soon(bench.apb.read(regs.REG_ID))
        for _ in range(RESET_CLOCKS):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert not int(dut.llr_valid.value), "llr_valid high during reset"
            assert not int(dut.pready.value), "pready high while the register file is in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        result = await read_in_reset
        bench.log(f"read started in reset: data 0x{result.data:08x}, {result.wait_states} wait states")
        assert not result.slverr and result.data == regs.ID_VALUE, "read across reset returned wrong data"

        # reset again and access in the first clock after release
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        bench.decoder.reset()
        await ClockCycles(dut.clk, RESET_CLOCKS)
        dut.rst_n.value = 1
        result = await bench.apb.read(regs.REG_ID, aligned=True)
        bench.log(f"read in the first clock after reset: data 0x{result.data:08x}, {result.wait_states} wait states")
        assert not result.slverr and result.data == regs.ID_VALUE, "first read after reset returned wrong data"
        result = await bench.apb.write(regs.REG_IRQ_ENABLE, 0x1, aligned=False)
        assert not result.slverr, "write after reset refused"
        readback = await bench.apb.read_ok(regs.REG_IRQ_ENABLE)
        assert readback & 0x1, f"IRQ_ENABLE reads 0x{readback:08x} after writing 1"

        # the receiver restarts from the reset values and locks again
        ctrl = await bench.apb.read_ok(regs.REG_CTRL)
        reset_ctrl = regs.load()["ZM_RST_CTRL"]
        assert ctrl == reset_ctrl, f"CTRL reads 0x{ctrl:08x} after reset, its reset value is 0x{reset_ctrl:08x}"
        active = await bench.apb.read_ok(regs.REG_SH_CD_BANK + regs.ACTIVE_OFFSET)
        assert active == 0, f"ACT_CD_BANK reads {active} after reset"
        await bench.acquire(frames=4)
        await bench.run_frames(2.2)
        bench.check_decoder(min_frames=1, max_ber=1e-4)
        bench.check_boundaries()
