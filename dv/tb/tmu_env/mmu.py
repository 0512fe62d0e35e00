"""GPU MMU model: walks Python page tables with 4 KiB and 64 KiB pages."""
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

PAGE_4K = 0
PAGE_64K = 1
FAULT_NONE = 0
FAULT_NOT_MAPPED = 1
FAULT_PERMISSION = 2


@dataclass
class Walk:
    walk_id: int
    vpn: int
    ready_cycle: int


class MmuModel:
    """Answers walks after a latency, in any order, from its page tables."""

    def __init__(self, dut, clock, latency=30, jitter=10, seed=4, req_ready_chance=1.0, noise_seed=None):
        self.dut = dut
        self.clock = clock
        self.latency = latency
        self.jitter = jitter
        self.req_ready_chance = req_ready_chance
        self.rng = random.Random(seed)
        self.pages = {}
        self.faults = {}
        self.pending = []
        # the walk being answered on the response channel
        self.current = None
        self.walk_log = []
        self.response_log = []
        self.max_outstanding = 0
        self.protocol_errors = []
        self.listeners = []
        # random response fields in every cycle without a response, when seeded
        self.noise = None if noise_seed is None else random.Random(noise_seed)
        dut.mmu_req_ready.value = 0
        dut.mmu_rsp_valid.value = 0
        dut.mmu_rsp_id.value = 0
        dut.mmu_rsp_ppn.value = 0
        dut.mmu_rsp_page_size.value = 0
        dut.mmu_rsp_fault.value = 0
        cocotb.start_soon(self._run())

    def map_4k(self, va, pa):
        assert va % 4096 == 0 and pa % 4096 == 0
        self.pages[va >> 12] = (pa >> 12, PAGE_4K)

    def map_64k(self, va, pa):
        assert va % 65536 == 0 and pa % 65536 == 0
        for index in range(16):
            self.pages[(va >> 12) + index] = ((pa >> 12) + index, PAGE_64K)

    def map_range(self, va, pa, size, page=PAGE_4K):
        step = 4096 if page == PAGE_4K else 65536
        for offset in range(0, size, step):
            (self.map_4k if page == PAGE_4K else self.map_64k)(va + offset, pa + offset)

    def unmap(self, va, size=4096):
        for offset in range(0, size, 4096):
            self.pages.pop((va + offset) >> 12, None)

    def set_fault(self, va, code=FAULT_NOT_MAPPED):
        self.faults[va >> 12] = code

    def clear_fault(self, va):
        self.faults.pop(va >> 12, None)

    def translate(self, va):
        entry = self.pages.get(va >> 12)
        if entry is None or (va >> 12) in self.faults:
            return None
        return (entry[0] << 12) | (va & 0xFFF)

    def _answer(self, vpn):
        if vpn in self.faults:
            return 0, PAGE_4K, self.faults[vpn]
        entry = self.pages.get(vpn)
        if entry is None:
            return 0, PAGE_4K, FAULT_NOT_MAPPED
        ppn, size = entry
        if size == PAGE_64K:
            ppn &= ~0xF
        return ppn, size, FAULT_NONE

    def _drive_idle(self):
        dut = self.dut
        dut.mmu_rsp_valid.value = 0
        if self.noise is not None:
            dut.mmu_rsp_id.value = self.noise.getrandbits(len(dut.mmu_rsp_id))
            dut.mmu_rsp_ppn.value = self.noise.getrandbits(len(dut.mmu_rsp_ppn))
            dut.mmu_rsp_page_size.value = self.noise.getrandbits(1)
            dut.mmu_rsp_fault.value = self.noise.getrandbits(2)

    async def _run(self):
        dut = self.dut
        self.current = None
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                self.pending.clear()
                self.current = None
                dut.mmu_req_ready.value = 0
                self._drive_idle()
                continue
            if dut.mmu_req_valid.value == 1 and dut.mmu_req_ready.value == 1:
                walk_id = int(dut.mmu_req_id.value)
                if any(w.walk_id == walk_id for w in self.pending) or (self.current and self.current.walk_id == walk_id):
                    self.protocol_errors.append(f"walk id {walk_id} reused before its response")
                delay = self.latency + (self.rng.randint(0, self.jitter) if self.jitter else 0)
                walk = Walk(walk_id, int(dut.mmu_req_vpn.value), self.clock.now + delay)
                in_flight = self.pending + ([self.current] if self.current else [])
                if any(w.vpn == walk.vpn for w in in_flight):
                    self.protocol_errors.append(f"second walk for VPN {walk.vpn:#x} while one is outstanding")
                self.max_outstanding = max(self.max_outstanding, len(in_flight) + 1)
                self.pending.append(walk)
                self.walk_log.append((self.clock.now, walk.walk_id, walk.vpn))
            if dut.mmu_rsp_valid.value == 1 and dut.mmu_rsp_ready.value == 1 and self.current is not None:
                self.response_log.append((self.clock.now, self.current.walk_id, self.current.vpn))
                for listener in self.listeners:
                    listener(self.current, int(dut.mmu_rsp_fault.value))
                self.current = None
            dut.mmu_req_ready.value = int(self.rng.random() < self.req_ready_chance)
            if self.current is None:
                due = [w for w in self.pending if w.ready_cycle <= self.clock.now]
                if due:
                    self.current = self.rng.choice(due)
                    self.pending.remove(self.current)
            if self.current is None:
                self._drive_idle()
            else:
                ppn, size, fault = self._answer(self.current.vpn)
                dut.mmu_rsp_valid.value = 1
                dut.mmu_rsp_id.value = self.current.walk_id
                dut.mmu_rsp_ppn.value = ppn
                dut.mmu_rsp_page_size.value = size
                dut.mmu_rsp_fault.value = fault
