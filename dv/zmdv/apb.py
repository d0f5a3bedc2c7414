"""APB4 requester for the zm_top register port."""

from dataclasses import dataclass

from cocotb.triggers import ReadOnly, RisingEdge


@dataclass
class ApbResult:
    addr: int
    write: bool
    data: int
    slverr: bool
    wait_states: int


class ApbDriver:
    """Drives one APB4 transfer at a time; pready may stretch the access phase."""

    def __init__(self, dut, timeout=4096):
        self.dut = dut
        self.timeout = timeout
        self.log = []
        self.idle()

    def idle(self):
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0

    async def transfer(self, addr, write, data=0, strb=0xF, aligned=False):
        """One transfer. With aligned set, the setup phase starts in the current clock."""
        dut = self.dut
        if not aligned:
            await RisingEdge(dut.clk)

        # setup phase
        dut.paddr.value = addr
        dut.pwrite.value = int(write)
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = strb if write else 0
        dut.psel.value = 1
        dut.penable.value = 0
        await RisingEdge(dut.clk)

        # access phase, held until pready
        dut.penable.value = 1
        waits = 0
        while True:
            await ReadOnly()
            if int(dut.pready.value):
                break
            waits += 1
            if waits > self.timeout:
                raise TimeoutError(f"APB {'write' if write else 'read'} 0x{addr:04x}: pready low for {waits} clocks")
            await RisingEdge(dut.clk)
        result = ApbResult(addr, write, int(dut.prdata.value), bool(int(dut.pslverr.value)), waits)
        await RisingEdge(dut.clk)
        self.idle()
        self.log.append(result)
        return result

    async def write(self, addr, data, strb=0xF, aligned=False):
        return await self.transfer(addr, True, data, strb, aligned)

    async def read(self, addr, aligned=False):
        return await self.transfer(addr, False, aligned=aligned)

    async def write_ok(self, addr, data):
        result = await self.write(addr, data)
        assert not result.slverr, f"APB write 0x{addr:04x} = 0x{data:08x} refused"
        return result

    async def read_ok(self, addr):
        result = await self.read(addr)
        assert not result.slverr, f"APB read 0x{addr:04x} refused"
        return result.data
