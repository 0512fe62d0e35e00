"""Unit tests of the micro-TLB against page tables walked by a Python MMU model.

Expected translations come from the MMU port and micro-TLB rules of the
interface specification: a 4 KiB page gives {ppn, VA[11:0]}, a 64 KiB page
{ppn[27:4], VA[15:0]}, faults are never stored, and walks to one 4 KiB page
are merged.
"""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CNT_TLB_PARITY = 4
CNT_XLATE_FAULT = 9
EVENT_W = 5
WALKS = 8
PAGE_4K = 0
PAGE_64K = 1


# Cycles one case may take before the watchdog fails it
CYCLE_LIMIT = 100000

class Mmu:
    """Page tables, and walks answered after a latency in any order."""

    def __init__(self, rng, latency=(5, 30)):
        self.rng = rng
        self.latency = latency
        self.pages = {}
        self.faults = {}
        self.hold = False
        self.req_ready_chance = 1.0

    def map_4k(self, vpn, ppn):
        self.pages[vpn] = (ppn, PAGE_4K)

    def map_64k(self, vpn, ppn):
        assert vpn % 16 == 0 and ppn % 16 == 0
        for index in range(16):
            self.pages[vpn + index] = (ppn + index, PAGE_64K)

    def walk(self, vpn):
        """What the MMU returns for a walk: ppn, page size, fault code."""
        if vpn in self.faults:
            return self.rng.getrandbits(28), self.rng.getrandbits(1), self.faults[vpn]
        if vpn not in self.pages:
            return 0, PAGE_4K, 1
        ppn, size = self.pages[vpn]
        if size == PAGE_64K:
            # The low four bits of a 64 KiB page's ppn must be ignored
            ppn = (ppn & ~0xF) | self.rng.getrandbits(4)
        return ppn, size, 0

    def expect(self, vpn):
        """Translation the specification gives for a page: (fault, ppn)."""
        if vpn in self.faults or vpn not in self.pages:
            return 1, None
        return 0, self.pages[vpn][0]


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mmu = Mmu(self.rng)
        self.cycle = 0
        self.queue = []
        self.current = None
        self.asked = {}
        self.answers = []
        self.errors = []
        self.walks = []
        self.walking = {}
        self.max_walking = 0
        self.rsp_pending = []
        self.inval_req = 0
        self.inval_done_cycles = []
        self.parity_events = 0
        self.fault_events = 0
        self.fault_walks = 0
        self.req_stall_cycles = 0
        self.expect_override = {}

    async def start(self, clock=True, reset_cycles=4):
        """Resets the TLB. A bench that takes over from another one after a reset in mid-traffic
        keeps the clock running, and its MMU starts with no walk outstanding, as a reset MMU does."""
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("req_valid", "req_id", "req_vpn", "tlb_inval_req", "mmu_req_ready",
                     "mmu_rsp_valid", "mmu_rsp_id", "mmu_rsp_ppn", "mmu_rsp_page_size", "mmu_rsp_fault"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    def request(self, requester, vpn):
        self.queue.append((requester, vpn))

    def free_ids(self):
        used = set(self.asked) | {r for r, _ in self.queue}
        if self.current is not None:
            used.add(self.current[0])
        return [i for i in range(129) if i not in used]

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            # Cycle watchdog, far above the longest case
            assert self.cycle < CYCLE_LIMIT, f"watchdog: case still running after {CYCLE_LIMIT} cycles"

            # Drive this cycle's inputs
            if self.current is None and self.queue:
                self.current = self.queue.pop(0)
            if self.current is not None:
                dut.req_valid.value = 1
                dut.req_id.value = self.current[0]
                dut.req_vpn.value = self.current[1]
            else:
                dut.req_valid.value = 0
            dut.mmu_req_ready.value = int(self.rng.random() < self.mmu.req_ready_chance)
            ready = [w for w in self.rsp_pending if w[2] <= self.cycle] if not self.mmu.hold else []
            answer = self.rng.choice(ready) if ready else None
            if answer is not None:
                walk_id, vpn, _ = answer
                ppn, size, fault = self.mmu.walk(vpn)
                dut.mmu_rsp_valid.value = 1
                dut.mmu_rsp_id.value = walk_id
                dut.mmu_rsp_ppn.value = ppn
                dut.mmu_rsp_page_size.value = size
                dut.mmu_rsp_fault.value = fault
            else:
                dut.mmu_rsp_valid.value = 0
            dut.tlb_inval_req.value = self.inval_req

            await ReadOnly()

            # Sample what happens at the next edge
            if self.current is not None:
                if int(dut.req_ready.value):
                    requester, vpn = self.current
                    self.asked[requester] = vpn
                    self.current = None
                else:
                    self.req_stall_cycles += 1
            if int(dut.mmu_req_valid.value) and int(dut.mmu_req_ready.value):
                walk_id = int(dut.mmu_req_id.value)
                vpn = int(dut.mmu_req_vpn.value)
                if walk_id in self.walking:
                    self.errors.append(f"walk id {walk_id} reused before its response")
                if vpn in self.walking.values():
                    self.errors.append(f"second walk for page {vpn:#x}")
                self.walking[walk_id] = vpn
                self.max_walking = max(self.max_walking, len(self.walking))
                self.walks.append((self.cycle, walk_id, vpn))
                lat = self.rng.randint(*self.mmu.latency)
                self.rsp_pending.append((walk_id, vpn, self.cycle + lat))
            if answer is not None and int(dut.mmu_rsp_ready.value):
                self.fault_walks += int(dut.mmu_rsp_fault.value) != 0
                self.rsp_pending.remove(answer)
                del self.walking[answer[0]]
            if int(dut.rsp_valid.value):
                self._check_answer(int(dut.rsp_id.value), int(dut.rsp_fault.value), int(dut.rsp_ppn.value))
            if int(dut.inval_done.value):
                self.inval_done_cycles.append(self.cycle)
            err = int(dut.err_event.value)
            self.parity_events += (err >> (CNT_TLB_PARITY * EVENT_W)) & ((1 << EVENT_W) - 1)
            self.fault_events += (err >> (CNT_XLATE_FAULT * EVENT_W)) & ((1 << EVENT_W) - 1)

    def _check_answer(self, requester, fault, ppn):
        if requester not in self.asked:
            self.errors.append(f"answer to requester {requester} that has nothing outstanding")
            return
        vpn = self.asked.pop(requester)
        want_fault, want_ppn = self.expect_override.pop(requester, self.mmu.expect(vpn))
        if fault != want_fault or (not fault and ppn != want_ppn):
            self.errors.append(f"requester {requester} page {vpn:#x}: got fault {fault} ppn {ppn:#x}, "
                               f"expected fault {want_fault} ppn {want_ppn}")
        self.answers.append((self.cycle, requester, vpn, fault, ppn))

    async def settle(self, limit=3000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if not self.queue and self.current is None and not self.asked and not self.rsp_pending:
                for _ in range(4):
                    await RisingEdge(self.dut.clk)
                return
        raise AssertionError(f"not settled: {len(self.asked)} unanswered, {len(self.queue)} queued")

    def walk_count(self):
        return len(self.walks)

    def check(self):
        if self.fault_events != self.fault_walks:
            self.errors.append(f"XLATE_FAULT counted {self.fault_events} of {self.fault_walks} faulting walks")
        assert not self.errors, "\n".join(self.errors[:20])


def random_vpn(rng):
    return rng.getrandbits(36)


@cocotb.test()
async def random_start(dut):
    """From random register values, lookups taken from the first cycle after reset walk and answer
    as later ones do. A reset with entries filled and walks outstanding leaves neither behind: the
    same pages walk again, each once, and answer from the page tables as they are after the reset."""
    rng = random.Random(10)
    bench = Bench(dut, seed=10)
    pages = [random_vpn(rng) for _ in range(12)]
    for vpn in pages:
        bench.mmu.map_4k(vpn, rng.getrandbits(28))
    for requester, vpn in enumerate(pages):
        bench.request(requester, vpn)
    await bench.start()
    await bench.settle()
    assert sorted(w[2] for w in bench.walks) == sorted(pages), bench.walks
    assert len(bench.answers) == len(pages)
    bench.check()

    # Two new pages walk slowly, and the reset comes with both walks out
    bench.mmu.latency = (80, 80)
    bench.mmu.map_4k(pages[6] ^ 1, rng.getrandbits(28))
    bench.mmu.map_4k(pages[7] ^ 1, rng.getrandbits(28))
    bench.request(20, pages[6] ^ 1)
    bench.request(21, pages[7] ^ 1)
    for _ in range(30):
        await RisingEdge(dut.clk)
    assert len(bench.walking) == 2, bench.walking
    bench.stop()

    bench = Bench(dut, seed=11)
    for vpn in pages + [pages[6] ^ 1, pages[7] ^ 1]:
        bench.mmu.map_4k(vpn, rng.getrandbits(28))
    for requester, vpn in enumerate(pages + [pages[6] ^ 1, pages[7] ^ 1]):
        bench.request(requester, vpn)
    await bench.start(clock=False, reset_cycles=1)
    await bench.settle()
    assert len(bench.walks) == len(pages) + 2, f"entries or walks outlived the reset: {bench.walks}"
    assert len(bench.answers) == len(pages) + 2
    bench.check()


@cocotb.test()
async def hits_and_page_sizes(dut):
    """A miss walks once, later lookups of the page hit, for 4 KiB and 64 KiB pages."""
    bench = Bench(dut, seed=11)
    await bench.start()
    small = 0x123456789
    big = 0x0ABCDE0
    bench.mmu.map_4k(small, 0x7654321)
    bench.mmu.map_64k(big, 0x1234560)
    bench.request(1, small)
    bench.request(2, big + 5)
    await bench.settle()
    assert bench.walk_count() == 2, bench.walks

    # Every 4 KiB page of the 64 KiB page hits the one entry
    for index in range(16):
        bench.request(10 + index, big + index)
    bench.request(40, small)
    await bench.settle()
    assert bench.walk_count() == 2, f"hits walked again: {bench.walks}"
    assert len(bench.answers) == 19
    bench.check()


@cocotb.test()
async def hit_rate(dut):
    """Back-to-back hits are answered at one per clock."""
    bench = Bench(dut, seed=12)
    await bench.start()
    pages = [0x100 + 16 * n for n in range(4)]
    for n, vpn in enumerate(pages):
        bench.mmu.map_4k(vpn, 0x4000 + n)
        bench.request(n, vpn)
    await bench.settle()
    start = len(bench.answers)
    for n in range(64):
        bench.request(n, pages[n % 4])
    await bench.settle()
    cycles = [a[0] for a in bench.answers[start:]]
    assert len(cycles) == 64
    span = cycles[-1] - cycles[0] + 1
    assert span == 64, f"64 hits took {span} cycles"
    bench.check()


@cocotb.test()
async def merged_walks(dut):
    """Misses to one page while its walk is outstanding wait on it and issue none of their own,
    including more than the sixteen that a walk lists."""
    bench = Bench(dut, seed=13)
    await bench.start()
    bench.mmu.latency = (60, 60)
    vpn = 0xFEDCBA987
    bench.mmu.map_4k(vpn, 0x0C0FFEE)
    for requester in range(20):
        bench.request(requester, vpn)
    await bench.settle()
    assert bench.walk_count() == 1, bench.walks
    assert len(bench.answers) == 20
    bench.check()


@cocotb.test()
async def eight_walks(dut):
    """At most eight distinct pages walk at once; the ninth stalls the request port."""
    bench = Bench(dut, seed=14)
    await bench.start()
    bench.mmu.hold = True
    pages = [0x5000 + 3 * n for n in range(16)]
    for n, vpn in enumerate(pages):
        bench.mmu.map_4k(vpn, 0x900 + n)
        bench.request(n, vpn)
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert len(bench.walking) == WALKS, f"{len(bench.walking)} walks outstanding"
    assert bench.current is not None or bench.queue, "request port did not stall"
    stalled = bench.req_stall_cycles
    bench.mmu.hold = False
    await bench.settle()
    assert bench.max_walking == WALKS
    assert bench.walk_count() == len(pages)
    assert len(bench.answers) == len(pages)
    assert stalled > 50
    bench.check()


@cocotb.test()
async def faults(dut):
    """A faulting walk answers every waiter with a fault and stores nothing."""
    bench = Bench(dut, seed=15)
    await bench.start()
    bench.mmu.latency = (40, 40)
    for code, vpn in ((1, 0x777000), (2, 0x777001), (3, 0x777002)):
        bench.mmu.map_4k(vpn, 0x1000)
        bench.mmu.faults[vpn] = code
        for waiter in range(3):
            bench.request(10 * code + waiter, vpn)
    await bench.settle()
    assert bench.walk_count() == 3
    assert all(a[3] == 1 for a in bench.answers) and len(bench.answers) == 9
    assert bench.fault_events == 3

    # The fault is gone after the page tables are fixed, so nothing was cached
    for vpn in (0x777000, 0x777001, 0x777002):
        del bench.mmu.faults[vpn]
        bench.request(100 + (vpn & 3), vpn)
    await bench.settle()
    assert bench.walk_count() == 6
    assert all(a[3] == 0 for a in bench.answers[9:])
    bench.check()


@cocotb.test()
async def invalidate(dut):
    """Invalidate waits for outstanding walks, then clears every entry."""
    bench = Bench(dut, seed=16)
    await bench.start()
    pages = [0x2000 + n for n in range(6)]
    for n, vpn in enumerate(pages):
        bench.mmu.map_4k(vpn, 0x3000 + n)
        bench.request(n, vpn)
    await bench.settle()
    walks_before = bench.walk_count()

    # One walk outstanding when the invalidate starts, and a new miss behind it
    bench.mmu.latency = (50, 50)
    bench.mmu.map_4k(0x9999, 0x1111)
    bench.request(20, 0x9999)
    for _ in range(8):
        await RisingEdge(dut.clk)
    assert len(bench.walking) == 1
    bench.inval_req = 1
    await RisingEdge(dut.clk)
    bench.mmu.map_4k(0x9A9A, 0x2222)
    bench.request(21, 0x9A9A)
    for _ in range(20):
        await RisingEdge(dut.clk)
    assert bench.walk_count() == walks_before + 1, "new walk started during the invalidate"
    assert not bench.inval_done_cycles, "invalidate finished with a walk outstanding"
    for _ in range(200):
        await RisingEdge(dut.clk)
        if bench.inval_done_cycles:
            break
    assert len(bench.inval_done_cycles) == 1
    bench.inval_req = 0
    await bench.settle()

    # The pages now map elsewhere; without the invalidate the old entries would answer
    for n, vpn in enumerate(pages):
        bench.mmu.map_4k(vpn, 0x5000 + n)
        bench.request(40 + n, vpn)
    await bench.settle()
    assert bench.walk_count() == walks_before + 2 + len(pages)
    bench.check()


@cocotb.test()
async def parity_error(dut):
    """A matching entry with bad parity is dropped, counted and walked again."""
    bench = Bench(dut, seed=17)
    await bench.start()
    vpn = 0x31337
    bench.mmu.map_4k(vpn, 0xABCDE)
    bench.request(1, vpn)
    await bench.settle()
    assert bench.walk_count() == 1

    # Flip one stored PPN bit of entry 0, the only valid entry
    entry = dut.u_utlb.u_unit.entry_q
    entry.value = int(entry.value) ^ (1 << 5)
    await RisingEdge(dut.clk)
    bench.request(2, vpn)
    await bench.settle()
    assert bench.parity_events == 1, bench.parity_events
    assert bench.walk_count() == 2
    bench.request(3, vpn)
    await bench.settle()
    assert bench.walk_count() == 2
    bench.check()


@cocotb.test()
async def random_traffic(dut):
    """Random lookups over mixed page sizes with out-of-order walks and MMU back-pressure."""
    bench = Bench(dut, seed=18)
    await bench.start()
    bench.mmu.latency = (2, 80)
    bench.mmu.req_ready_chance = 0.6
    rng = random.Random(99)
    pages = []
    for _ in range(24):
        vpn = random_vpn(rng) & ~0xF
        if rng.random() < 0.4:
            bench.mmu.map_64k(vpn, rng.getrandbits(28) & ~0xF)
            pages += [vpn + rng.randrange(16) for _ in range(3)]
        else:
            bench.mmu.map_4k(vpn, rng.getrandbits(28))
            pages.append(vpn)
    for _ in range(4):
        vpn = random_vpn(rng)
        bench.mmu.faults[vpn] = rng.randint(1, 3)
        pages.append(vpn)
    sent = 0
    while sent < 3000:
        ids = bench.free_ids()
        if ids and len(bench.queue) < 4:
            bench.request(rng.choice(ids), rng.choice(pages))
            sent += 1
        else:
            await RisingEdge(dut.clk)
    await bench.settle(limit=20000)
    assert len(bench.answers) == 3000
    assert bench.max_walking <= WALKS
    dut._log.info("random traffic: %d walks, at most %d at once", bench.walk_count(), bench.max_walking)
    bench.check()
