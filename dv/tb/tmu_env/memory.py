"""L2 model: cocotbext-axi memory behind a read responder with latency, reordering and errors.

AxiRam answers its bursts in order, so the responder that holds bursts for their
latency, returns them out of order and interleaves beats of different IDs is ours.
The bytes live in the same SparseMemory that AxiRam uses.
"""
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.memory import Memory

BEAT_BYTES = 64
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


@dataclass
class Burst:
    arid: int
    addr: int
    beats: int
    size: int
    ready_cycle: int
    sent: int = 0
    resp: int = RESP_OKAY


class L2Memory(Memory):
    """AXI4 read slave on the m_axi_* ports of the TMU."""

    def __init__(self, dut, clock, latency=20, jitter=0, seed=3, interleave=True, arready_chance=1.0, noise_seed=None):
        super().__init__(size=2**40)
        self.dut = dut
        self.clock = clock
        self.latency = latency
        self.jitter = jitter
        self.interleave = interleave
        self.arready_chance = arready_chance
        self.rng = random.Random(seed)
        self.pending = []
        self.error_ranges = []
        self.ar_log = []
        self.outstanding = 0
        self.max_outstanding = 0
        self.r_beats = 0
        self.first_r_cycle = None
        self.last_r_cycle = None
        self.max_fills = 0
        self.completed = []
        self.cycles = 0
        self.protocol_errors = []
        self.listeners = []
        # line fills held back until this many are outstanding, see hold_line_fills
        self.hold_target = None
        self.hold_release = True
        self.hold_refetch = False
        self.hold_limit = 0
        self.hold_log = []
        self.last_ar_cycle = 0
        # picks the next burst to send a beat of from the eligible ones, in place of the draw
        self.pick = None
        # random R payload in every cycle without a beat, when seeded
        self.noise = None if noise_seed is None else random.Random(noise_seed)
        dut.m_axi_arready.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_rid.value = 0
        dut.m_axi_rdata.value = 0
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = 0
        cocotb.start_soon(self._ar())
        cocotb.start_soon(self._r())

    def reset(self):
        self.pending.clear()
        self.outstanding = 0

    def hold_line_fills(self, target, limit=2000, release=True, refetch=False):
        """Answers no line fill (ARID 0x00 to 0x7F) until target fills are outstanding.

        Descriptor and sampler fetches are answered as usual, and so is the refetch
        (ARID 0x80) unless refetch is set, when it is held with the fills. The hold
        ends when the target is reached (unless release is False), when no AR has come
        for limit cycles, or at a reset. Each end is logged as (cycle, fills, reason).
        """
        self.hold_target = target
        self.hold_release = release
        self.hold_refetch = refetch
        self.hold_limit = limit
        self.last_ar_cycle = self.clock.now

    def line_fills_pending(self):
        return sum(1 for burst in self.pending if burst.arid < 0x80)

    def _end_hold(self, reason):
        self.hold_log.append((self.clock.now, self.line_fills_pending(), reason))
        self.hold_target = None

    def _update_hold(self):
        if self.hold_target is None:
            return
        fills = self.line_fills_pending()
        if fills >= self.hold_target:
            if not self.hold_log or self.hold_log[-1][2] != "reached":
                self.hold_log.append((self.clock.now, fills, "reached"))
            if self.hold_release:
                self.hold_target = None
        elif self.clock.now - self.last_ar_cycle > self.hold_limit:
            self._end_hold("timed out")

    def failed_bursts(self, line_fills):
        """Completed bursts that ended in an error, line fills or table fetches, in completion order."""
        return [
            (cycle, arid, addr)
            for cycle, arid, addr, resp in self.completed
            if resp != RESP_OKAY and (arid <= 0x80) == line_fills
        ]

    def add_error(self, base, size, resp=RESP_SLVERR):
        self.error_ranges.append((base, base + size, resp))

    def clear_errors(self):
        self.error_ranges.clear()

    def publish(self, kind, burst):
        for listener in self.listeners:
            listener(kind, burst)

    def _resp_for(self, addr):
        for low, high, resp in self.error_ranges:
            if low <= addr < high:
                return resp
        return RESP_OKAY

    async def _ar(self):
        # Values read just after the edge are the ones the edge sampled
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            in_reset = dut.rst_n.value != 1
            if in_reset:
                if self.pending:
                    self.publish("reset", None)
                self.pending.clear()
                self.outstanding = 0
                if self.hold_target is not None:
                    self._end_hold("reset")
            if not in_reset and dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1:
                self._accept_ar()
            ready = 0 if in_reset else int(self.rng.random() < self.arready_chance)
            dut.m_axi_arready.value = ready

    def _accept_ar(self):
        dut = self.dut
        arid = int(dut.m_axi_arid.value)
        addr = int(dut.m_axi_araddr.value)
        beats = int(dut.m_axi_arlen.value) + 1
        size = 1 << int(dut.m_axi_arsize.value)
        burst = int(dut.m_axi_arburst.value)
        if burst != 1 or size != BEAT_BYTES:
            self.protocol_errors.append(f"AR id {arid:#x} burst {burst} size {size}")
        if addr % size:
            self.protocol_errors.append(f"AR id {arid:#x} address {addr:#x} not aligned")
        self._check_ar(arid, addr, beats)
        delay = self.latency + (self.rng.randint(0, self.jitter) if self.jitter else 0)
        burst = Burst(arid, addr, beats, size, self.clock.now + delay, resp=self._resp_for(addr))
        self.pending.append(burst)
        self.ar_log.append((self.clock.now, arid, addr, beats))
        self.last_ar_cycle = self.clock.now
        self.publish("ar", burst)
        self.outstanding += 1
        self.max_outstanding = max(self.max_outstanding, self.outstanding)

    def _check_ar(self, arid, addr, beats):
        # ARID map, burst length per kind and one burst per ID
        if any(burst.arid == arid for burst in self.pending):
            self.protocol_errors.append(f"AR id {arid:#x} issued while a burst with that ID is outstanding")
        if arid <= 0x80:
            if beats != 2 or addr % 128:
                self.protocol_errors.append(f"line AR id {arid:#x} address {addr:#x} beats {beats}")
        elif 0xC0 <= arid <= 0xDF:
            if beats != 1:
                self.protocol_errors.append(f"table AR id {arid:#x} beats {beats}")
        else:
            self.protocol_errors.append(f"AR id {arid:#x} outside the ARID map")
        fills = sum(1 for burst in self.pending if burst.arid < 0x80) + (1 if arid < 0x80 else 0)
        self.max_fills = max(self.max_fills, fills)

    def _eligible(self):
        # Bursts of one ID complete in order, bursts of different IDs in any order
        now = self.clock.now
        eligible = []
        seen = set()
        for burst in self.pending:
            if burst.arid in seen:
                continue
            seen.add(burst.arid)
            if self.hold_target is not None and (burst.arid < 0x80 or (self.hold_refetch and burst.arid == 0x80)):
                continue
            if burst.ready_cycle <= now:
                eligible.append(burst)
        return eligible

    async def _r(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(dut.clk)
            in_reset = dut.rst_n.value != 1
            if in_reset:
                current = None
                self._drive_idle()
                continue
            self.cycles += 1
            if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1:
                self.r_beats += 1
                if self.first_r_cycle is None:
                    self.first_r_cycle = self.clock.now
                self.last_r_cycle = self.clock.now
                current.sent += 1
                if current.sent == current.beats:
                    self.completed.append((self.clock.now, current.arid, current.addr, current.resp))
                    self.pending.remove(current)
                    self.outstanding -= 1
                    self.publish("r", current)
                    current = None
                elif self.interleave:
                    current = None
            self._update_hold()
            if current is None:
                eligible = self._eligible()
                if eligible and self.pick is not None:
                    current = self.pick(eligible)
                elif eligible:
                    current = self.rng.choice(eligible) if self.interleave else eligible[0]
            if current is None:
                self._drive_idle()
            else:
                self._drive_beat(current)

    def _drive_idle(self):
        dut = self.dut
        dut.m_axi_rvalid.value = 0
        if self.noise is not None:
            dut.m_axi_rid.value = self.noise.getrandbits(len(dut.m_axi_rid))
            dut.m_axi_rdata.value = self.noise.getrandbits(len(dut.m_axi_rdata))
            dut.m_axi_rresp.value = self.noise.getrandbits(2)
            dut.m_axi_rlast.value = self.noise.getrandbits(1)

    def _drive_beat(self, burst):
        addr = burst.addr + burst.sent * burst.size
        data = self.read(addr, burst.size)
        dut = self.dut
        dut.m_axi_rvalid.value = 1
        dut.m_axi_rid.value = burst.arid
        dut.m_axi_rdata.value = int.from_bytes(bytes(data), "little")
        dut.m_axi_rresp.value = burst.resp
        dut.m_axi_rlast.value = 1 if burst.sent + 1 == burst.beats else 0
