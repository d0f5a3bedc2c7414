"""Two-clock reset in mid-traffic with a read in the first clock after it."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from zmdv import channel, framing, regs

from .bench import ACQUISITION_UNITS, METRO, TopTest

SEED_SHORT_RESET = 4402
RESET_CLOCKS = 2
# clocks after the reset in which every control output is checked
WATCH_CLOCKS = 4096
# No lock is possible within one superframe of the reset (2,048 beats at P=8).
NO_LOCK_CLOCKS = 2048


class OutputWatch:
    """Per-clock check of the control outputs from the first clock of a reset on."""

    def __init__(self, dut):
        self.dut = dut
        self.errors = []
        self.synth_strobes = 0
        self.apb_answers = []

    def fail(self, clock, message):
        if len(self.errors) < 20:
            self.errors.append(f"clock {clock} after reset: {message}")

    async def run(self, clocks):
        dut = self.dut
        for clock in range(clocks):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in ("irq", "llr_valid", "llr_sof", "synth_valid", "pready", "pslverr", "psel", "penable"):
                value = getattr(dut, name).value
                if not value.is_resolvable:
                    self.fail(clock, f"{name} is {value}")
            if int(dut.irq.value):
                self.fail(clock, "irq high with IRQ_ENABLE at its reset value")
            if int(dut.llr_sof.value) and not int(dut.llr_valid.value):
                self.fail(clock, "llr_sof high without llr_valid")
            if clock < NO_LOCK_CLOCKS and int(dut.llr_valid.value):
                self.fail(clock, "llr_valid high before the receiver can have locked again")
            self.synth_strobes += int(dut.synth_valid.value)
            if int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value):
                self.apb_answers.append((clock, int(dut.paddr.value), int(dut.prdata.value), int(dut.pslverr.value)))
            elif int(dut.pslverr.value) and int(dut.pready.value):
                self.fail(clock, "pslverr high outside an access phase")


@pyuvm.test()
class ShortResetMidTraffic(TopTest):
    """Locked traffic with interrupts on, a two-clock reset, a read in the first clock after it and a relock."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, **METRO)
    SEED = SEED_SHORT_RESET
    FORMAT = framing.QPSK
    CLOCKS = 16 * 2048 * 3
    # ResetMidTraffic replays every unit across a reset
    PROBE_UNITS = ACQUISITION_UNITS + ("mon",)

    async def body(self):
        bench = self.bench
        dut = bench.dut
        await bench.acquire(frames=4)
        await bench.apb.write_ok(regs.REG_IRQ_ENABLE, 0xFFFFFFFF)
        await bench.run_frames(1.5)
        beats_before = bench.decoder.valid_high
        assert int(dut.llr_valid.value), "not locked before the reset"

        # hold reset for two clocks in mid-traffic
        watch = OutputWatch(dut)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        bench.decoder.reset()
        watching = cocotb.start_soon(watch.run(WATCH_CLOCKS))
        bench.log(f"two-clock reset after {beats_before} LLR beats")
        for _ in range(RESET_CLOCKS):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

        # read in the first clock after the reset
        result = await bench.apb.read(regs.REG_ID, aligned=True)
        bench.log(f"read in the first clock after reset: data 0x{result.data:08x}, {result.wait_states} wait states")
        assert not result.slverr and result.data == regs.ID_VALUE, "first read after reset returned wrong data"
        for name, addr, want in (("IRQ_STATUS", regs.REG_IRQ_STATUS, 0), ("IRQ_ENABLE", regs.REG_IRQ_ENABLE, 0),
                                 ("COMMIT_STATUS", regs.REG_COMMIT_STATUS, 0)):
            value = await bench.apb.read_ok(addr)
            assert value == want, f"{name} reads 0x{value:08x} after reset, expected 0x{want:08x}"
        ctrl = await bench.apb.read_ok(regs.REG_CTRL)
        reset_ctrl = regs.load()["ZM_RST_CTRL"]
        assert ctrl == reset_ctrl, f"CTRL reads 0x{ctrl:08x} after reset, its reset value is 0x{reset_ctrl:08x}"
        await watching
        bench.log(f"{WATCH_CLOCKS} clocks after reset watched: {watch.synth_strobes} synth_valid strobes, "
                  f"APB answers {watch.apb_answers[:2]}")
        assert not watch.errors, "; ".join(watch.errors)

        # the chain relocks and every unit matches its model after the reset
        await bench.acquire(frames=4)
        await bench.run_frames(2.2)
        bench.check_decoder(min_frames=1, max_ber=1e-4)
        bench.check_boundaries()
