"""APB master that can drive random PADDR, PWDATA and PWRITE in every cycle without a transfer."""
import random

from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import ApbMaster
from cocotbext.apb.constants import APBSlvErr
from cocotbext.apb.utils import resolve_x_int


class NoisyApbMaster(ApbMaster):
    """The cocotbext-apb master, with its transfer loop taken over when a noise seed is given.

    Without a seed it is the library's master unchanged. With one, the loop below makes the
    same transfers with the same timing, and in every cycle in which it leaves PSEL low it
    writes random address, data and direction after the deassert, with PENABLE low. A
    test that drives the pins itself sets hold, so the noise leaves them alone.
    """

    def __init__(self, bus, clock, noise_seed=None, **kwargs):
        self.noise = None if noise_seed is None else random.Random(noise_seed)
        self.hold = False
        super().__init__(bus, clock, **kwargs)

    async def _run(self):
        if self.noise is None:
            await super()._run()
            return
        assert not (self.pstrb_present or self.pprot_present or self.multi_device), "noise needs a plain APB port"
        while True:
            if self.queue_tx:
                await self._transfer(*self.queue_tx.popleft())
            else:
                self._idle_noise()
                await RisingEdge(self.clock)

    def _idle_noise(self):
        if self.hold:
            return
        bus = self.bus
        bus.penable.value = 0
        bus.paddr.value = self.noise.getrandbits(self.address_width)
        bus.pwdata.value = self.noise.getrandbits(self.wwidth)
        bus.pwrite.value = self.noise.getrandbits(1)

    async def _transfer(self, write, addr, data, strb, prot, error_expected, device, tx_id):
        bus = self.bus
        if addr < 0 or addr >= 2**self.address_width:
            raise ValueError("Address out of range")

        # Setup phase
        bus.psel.value = 1
        bus.paddr.value = addr
        bus.penable.value = 0
        bus.pwrite.value = int(write)
        if write:
            bus.pwdata.value = int.from_bytes(data, byteorder="little") & self.wdata_mask
        else:
            # a read's PWDATA is not used, so it keeps a random value through the transfer
            bus.pwdata.value = self.noise.getrandbits(self.wwidth)
        await RisingEdge(self.clock)

        # Access phase
        bus.penable.value = 1
        await FallingEdge(self.clock)
        waited = 0
        while not bus.pready.value:
            await FallingEdge(self.clock)
            waited += 1
            if self.timeout_max != -1 and waited >= self.timeout_max:
                raise TimeoutError(f"APB transaction timeout at {addr:#x}")
        if bool(bus.pslverr.value) != error_expected:
            raise APBSlvErr("PSLVERR detected not expected!" if bus.pslverr.value else "PSLVERR expected not detected!")
        if not write:
            value = resolve_x_int(bus.prdata) & self.rdata_mask[0]
            if data != b"" and int.from_bytes(data, byteorder="little") != value:
                raise ValueError(f"Expected 0x{int.from_bytes(data, byteorder='little'):08x} doesn't match 0x{value:08x}")
            self.queue_rx.append((value.to_bytes(self.rbytes[0], "little"), tx_id))
        if not self.queue_tx:
            self._idle.set()
        await RisingEdge(self.clock)

        bus.penable.value = 0
        bus.psel.value = 0
        bus.paddr.value = 0
        bus.pwrite.value = 0
        bus.pwdata.value = 0
