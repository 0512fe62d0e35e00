"""Unit tests of the miss table and fill engine with a TLB model, an AXI slave model
and a data-store model.

Expected values come from the memory port, ARID map, fault record and counter
rules of the interface specification: a fill reads the 128-byte line at its
physical address with ARLEN 1, ARSIZE 6 and INCR, beat 0 is bytes 0 to 63, an
error response on either beat makes the line an error line with a LINE_BUS
record carrying the line VA, a translation fault makes it an error line with
the translation flag, and a refetch uses ARID 0x80 with the recorded address.
An uncorrectable entry ends its line in ERROR with the data flag and makes no
record here, because the DATA record names a quad and the data store makes it.
"""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

LINE_PENDING = 1
LINE_READY = 2
LINE_ERROR = 3
CNT_BUS_ERROR = 8
CNT_REFETCH = 12
CNT_META_ERROR = 13
PERF_RBEATS = 4
FAULT_LINE_BUS = 5
FAULT_DATA = 7
STATUS_BUS_ERROR = 2
STATUS_DATA_ERROR = 4
ARID_REFETCH = 0x80
REFETCH_REQUESTER = 128
REFETCH_FREE, REFETCH_OWNER, REFETCH_LOOKUP, REFETCH_XLATE_WAIT = 0, 1, 2, 4
REFETCH_AR, REFETCH_DATA, REFETCH_CLOSE = 5, 6, 7
RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR = 0, 1, 2, 3
EVENT_W = 5


def event_count(events, counter):
    """Events of one counter in one cycle, from the flat vector of per-counter counts."""
    return (events >> (counter * EVENT_W)) & ((1 << EVENT_W) - 1)


def line_data(pa_line, beat, version=0):
    return random.Random((pa_line << 8) | (beat << 4) | version).getrandbits(512)


# Cycles one case may take before the watchdog fails it
CYCLE_LIMIT = 50000

class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []

        # Page tables of the TLB model, by 4 KiB page
        self.pages = {}
        self.faults = set()
        self.tlb_latency = (3, 20)
        self.tlb_ready_chance = 1.0
        self.tlb_pending = []
        self.xlate_log = []

        # AXI slave
        self.arready_chance = 1.0
        self.axi_latency = (5, 40)
        self.bus_errors = {}
        self.bursts = []
        self.ar_log = []
        self.open_ids = set()
        self.versions = {}
        self.client_memory = {}

        # Tag stage, data store and the descriptor client
        self.alloc_queue = []
        self.alloc_current = None
        self.refetch_queue = []
        self.refetch_current = None
        self.client_queue = []
        self.client_current = None
        self.client_beats = []
        self.client_open = set()
        # Optional choice among the due bursts, in place of a random one
        self.slave_pick = None
        self.refetch_taken_log = []
        self.fault_ready_chance = 1.0
        self.store = {}
        self.expect = {}
        self.recorded = {}
        self.updates = []
        self.records = []
        self.expected_records = []
        self.alloc_stalls = 0
        self.alloc_log = []
        self.beat_log = []
        # Line VAs of the line bursts that ended with an error response, in the order their last
        # beats arrived, and the cycles of those beats
        self.failed_order = []
        self.failed_cycles = []
        self.events = {CNT_BUS_ERROR: 0, CNT_REFETCH: 0, CNT_META_ERROR: 0}
        self.event_peak = dict.fromkeys(self.events, 0)
        self.rbeats = 0
        self.r_sent = 0
        self.done_lines = 0
        # Cycles in which the idle flag was seen high
        self.idle_cycles = []

    async def start(self, clock=True, reset_cycles=4):
        """Resets the table, with rst_n sampled low at reset_cycles + 1 edges. A bench that takes
        over from another one after a reset in mid-traffic keeps the clock running, and its models
        start empty, as the reset tag stage, data store, TLB and memory do."""
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        self._idle_inputs()
        dut.rst_n.value = 0
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_axi_rready.value) or int(dut.m_axi_arvalid.value):
                self.errors.append("AXI handshake signal high in reset")
        await RisingEdge(dut.clk)
        self.take_over()

    def take_over(self):
        """Starts the models in the first cycle after a reset whose last edge has just passed."""
        self._idle_inputs()
        self.dut.rst_n.value = 1
        self.task = cocotb.start_soon(self._run())

    def _idle_inputs(self):
        for name in ("use_tlb", "mmu_req_ready", "mmu_rsp_valid", "mmu_rsp_id", "mmu_rsp_ppn",
                     "mmu_rsp_page_size", "mmu_rsp_fault", "alloc_valid", "alloc_slot", "alloc_line_va", "refetch_valid", "refetch_slot",
                     "refetch_line_va", "refetch_va_bad", "xlate_req_ready", "xlate_rsp_valid", "xlate_rsp_id",
                     "xlate_rsp_ppn", "xlate_rsp_fault", "client_ar_valid", "client_ar_id",
                     "client_ar_addr", "client_ar_len", "m_axi_arready", "m_axi_rvalid", "m_axi_rid",
                     "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "fault_ready"):
            getattr(self.dut, name).value = 0

    def stop(self):
        self.task.cancel()

    # Stimulus
    def map_page(self, vpn, ppn):
        self.pages[vpn] = ppn

    def translate(self, line_va):
        vpn = line_va >> 5
        if vpn in self.faults or vpn not in self.pages:
            return None
        return (self.pages[vpn] << 5) | (line_va & 31)

    def busy_slots(self):
        busy = {slot for slot, entries in self.expect.items() if entries}
        busy |= {s for s, _ in self.alloc_queue} | {item[0] for item in self.refetch_queue}
        if self.alloc_current:
            busy.add(self.alloc_current[0])
        if self.refetch_current:
            busy.add(self.refetch_current[0])
        return busy

    def allocate(self, slot, line_va):
        self.alloc_queue.append((slot, line_va))

    def refetch(self, slot, line_va, va_bad=0):
        self.refetch_queue.append((slot, line_va, va_bad))

    def fetch_descriptor(self, arid, addr):
        self.client_memory[addr >> 6] = self.rng.getrandbits(512)
        self.client_queue.append((arid, addr))

    def _expect_fill(self, slot, line_va, refetch, va_bad=0):
        entry = {"va": line_va, "refetch": refetch, "pending_seen": not refetch, "ar_seen": False,
                 "va_bad": va_bad, "decided": False}
        if not refetch:
            self.recorded.pop(slot, None)
            self._decide(slot, entry)
        self.expect.setdefault(slot, []).append(entry)

    def _decide(self, slot, entry):
        """Address and outcome of a fill, or of a refetch once it has started."""
        entry["decided"] = True
        if entry["refetch"] and slot in self.recorded:
            pa_line = self.recorded[slot]
        elif entry["va_bad"]:
            # A VA from a bad tag is never translated: the line ends with the data flag
            entry["pa"] = None
            entry["final"] = (LINE_ERROR, 0, 1)
            return
        else:
            pa_line = self.translate(entry["va"])
        entry["pa"] = pa_line
        if pa_line is None:
            entry["final"] = (LINE_ERROR, 1)
        elif pa_line in self.bus_errors:
            entry["final"] = (LINE_ERROR, 0)
            self.expected_records.append((FAULT_LINE_BUS, STATUS_BUS_ERROR, entry["va"] << 7))
        else:
            entry["final"] = (LINE_READY, 0)

    def in_flight(self):
        return [(slot, e) for slot, entries in self.expect.items() for e in entries]

    # Clocked models
    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            # Cycle watchdog: the longest case needs about 6,200 cycles
            assert self.cycle < CYCLE_LIMIT, f"watchdog: case still running after {CYCLE_LIMIT} cycles"

            # Tag stage and data store requests
            if self.alloc_current is None and self.alloc_queue:
                self.alloc_current = self.alloc_queue.pop(0)
            dut.alloc_valid.value = int(self.alloc_current is not None)
            if self.alloc_current:
                dut.alloc_slot.value, dut.alloc_line_va.value = self.alloc_current
            if self.refetch_current is None and self.refetch_queue:
                self.refetch_current = self.refetch_queue.pop(0)
            dut.refetch_valid.value = int(self.refetch_current is not None)
            if self.refetch_current:
                (dut.refetch_slot.value, dut.refetch_line_va.value,
                 dut.refetch_va_bad.value) = self.refetch_current
            if self.client_current is None and self.client_queue:
                self.client_current = self.client_queue.pop(0)
            dut.client_ar_valid.value = int(self.client_current is not None)
            if self.client_current:
                dut.client_ar_id.value, dut.client_ar_addr.value = self.client_current
                dut.client_ar_len.value = 0
            dut.fault_ready.value = int(self.rng.random() < self.fault_ready_chance)

            # TLB model
            dut.xlate_req_ready.value = int(self.rng.random() < self.tlb_ready_chance)
            due = [p for p in self.tlb_pending if p[2] <= self.cycle]
            tlb_answer = self.rng.choice(due) if due else None
            dut.xlate_rsp_valid.value = int(tlb_answer is not None)
            if tlb_answer:
                requester, vpn, _ = tlb_answer
                self.tlb_pending.remove(tlb_answer)
                fault = vpn in self.faults or vpn not in self.pages
                dut.xlate_rsp_id.value = requester
                dut.xlate_rsp_fault.value = int(fault)
                dut.xlate_rsp_ppn.value = self.rng.getrandbits(28) if fault else self.pages[vpn]

            # AXI slave: any due burst may send its next beat
            dut.m_axi_arready.value = int(self.rng.random() < self.arready_chance)
            due = [b for b in self.bursts if b["due"] <= self.cycle]
            if self.slave_pick and due:
                beat = self.slave_pick(due)
            else:
                beat = self.rng.choice(due) if due else None
            dut.m_axi_rvalid.value = int(beat is not None)
            if beat:
                index = beat["sent"]
                dut.m_axi_rid.value = beat["id"]
                dut.m_axi_rdata.value = beat["data"][index]
                dut.m_axi_rresp.value = beat["resp"][index]
                dut.m_axi_rlast.value = int(index == len(beat["data"]) - 1)

            await ReadOnly()

            # The idle flag is high only with no line in flight, taken or still to end, and no
            # record waiting
            if int(dut.miss_idle.value):
                self.idle_cycles.append(self.cycle)
                if self.in_flight():
                    slots = sorted(slot for slot, _ in self.in_flight())
                    self.errors.append(f"idle flag high at cycle {self.cycle} with slots {slots} in flight")
                if int(dut.fault_valid.value):
                    self.errors.append(f"idle flag high at cycle {self.cycle} with a record waiting")

            if self.alloc_current is not None:
                if int(dut.alloc_ready.value):
                    self.alloc_log.append((self.cycle, self.alloc_current[0]))
                    self._expect_fill(*self.alloc_current, refetch=False)
                    self.alloc_current = None
                else:
                    self.alloc_stalls += 1
            if self.refetch_current is not None and int(dut.refetch_ready.value):
                slot, line_va, va_bad = self.refetch_current
                self.refetch_taken_log.append((self.cycle, slot))
                self._expect_fill(slot, line_va, refetch=True, va_bad=va_bad)
                self.refetch_current = None
            if self.client_current is not None and int(dut.client_ar_ready.value):
                self.client_open.add(self.client_current[0])
                self.client_current = None
            if int(dut.xlate_req_valid.value) and int(dut.xlate_req_ready.value):
                requester = int(dut.xlate_req_id.value)
                vpn = int(dut.xlate_req_vpn.value)
                self.xlate_log.append((self.cycle, requester, vpn))
                self.tlb_pending.append((requester, vpn, self.cycle + self.rng.randint(*self.tlb_latency)))
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self._take_ar()
            if beat:
                if not int(dut.m_axi_rready.value):
                    self.errors.append("rready low outside reset")
                else:
                    beat["sent"] += 1
                    self.r_sent += 1
                    self.beat_log.append((self.cycle, beat["id"], beat["sent"] == len(beat["data"])))
                    if beat["sent"] == len(beat["data"]):
                        self.bursts.remove(beat)
                        self.open_ids.discard(beat["id"])
                        if "va" in beat and any(r >= RESP_SLVERR for r in beat["resp"]):
                            self.failed_order.append(beat["va"])
                            self.failed_cycles.append(self.cycle)
            if int(dut.fill_valid.value):
                slot = int(dut.fill_slot.value)
                if not self.expect.get(slot):
                    self.errors.append(f"data store write to slot {slot} with no line in flight")
                self.store.setdefault(slot, [None, None])[int(dut.fill_half.value)] = int(dut.fill_data.value)
            if int(dut.update_valid.value):
                self._check_update(int(dut.update_slot.value), int(dut.update_state.value),
                                   int(dut.update_xlate.value), int(dut.update_data_error.value))
            if int(dut.fault_valid.value) and int(dut.fault_ready.value):
                self.records.append((int(dut.fault_kind.value), int(dut.fault_status.value),
                                     int(dut.fault_address.value)))
            if int(dut.client_r_valid.value):
                self.client_beats.append((int(dut.client_r_id.value), int(dut.client_r_data.value),
                                          int(dut.client_r_resp.value), int(dut.client_r_last.value)))
                if int(dut.client_r_last.value):
                    self.client_open.discard(int(dut.client_r_id.value))
            err = int(dut.err_event.value)
            for counter in self.events:
                self.events[counter] += event_count(err, counter)
                self.event_peak[counter] = max(self.event_peak[counter], event_count(err, counter))
            self.rbeats += event_count(int(dut.perf_event.value), PERF_RBEATS)

    def _take_ar(self):
        dut = self.dut
        arid = int(dut.m_axi_arid.value)
        addr = int(dut.m_axi_araddr.value)
        length = int(dut.m_axi_arlen.value)
        self.ar_log.append((self.cycle, arid, addr, length))
        if int(dut.m_axi_arsize.value) != 6 or int(dut.m_axi_arburst.value) != 1:
            self.errors.append(f"AR {arid:#x} with size {int(dut.m_axi_arsize.value)} burst "
                               f"{int(dut.m_axi_arburst.value)}")
        if arid in self.open_ids:
            self.errors.append(f"ARID {arid:#x} reused while its burst is open")
        self.open_ids.add(arid)
        burst = {"id": arid, "sent": 0, "due": self.cycle + self.rng.randint(*self.axi_latency)}
        if arid >> 6 == 3:
            if length != 0:
                self.errors.append(f"descriptor AR with length {length}")
            burst["data"] = [self.client_memory.get(addr >> 6, 0)]
            burst["resp"] = [RESP_OKAY]
        elif arid <= ARID_REFETCH:
            pa_line = addr >> 7
            if length != 1 or addr & 127:
                self.errors.append(f"line AR {arid:#x} at {addr:#x} length {length}")
            # A refetch's AR may leave before its PENDING is seen. Its PENDING is taken by then, so
            # any fill that owned the slot has ended and the recorded address is final.
            if arid == ARID_REFETCH:
                for s, e in self.in_flight():
                    if e["refetch"] and not e["ar_seen"] and not e["decided"]:
                        self._decide(s, e)
            owners = [(s, e) for s, e in self.in_flight()
                      if e.get("pa") == pa_line and not e["ar_seen"] and e["decided"]
                      and e["refetch"] == (arid == ARID_REFETCH)]
            if not owners:
                self.errors.append(f"AR {arid:#x} for PA line {pa_line:#x} that no line expects")
            else:
                slot, entry = owners[0]
                entry["ar_seen"] = True
                burst["va"] = entry["va"]
                if not entry["refetch"]:
                    self.recorded[slot] = pa_line
            version = self.versions.get(pa_line, 0)
            burst["data"] = [line_data(pa_line, b, version) for b in range(2)]
            burst["resp"] = [self.rng.choice((RESP_OKAY, RESP_EXOKAY)) for _ in range(2)]
            if pa_line in self.bus_errors:
                bad_beat, code = self.bus_errors[pa_line]
                burst["resp"][bad_beat] = code
            burst["pa"] = pa_line
            burst["version"] = version
            for _, entry in self.in_flight():
                if entry.get("pa") == pa_line and entry["ar_seen"] and "version" not in entry:
                    entry["version"] = version
        else:
            self.errors.append(f"ARID {arid:#x} outside the map")
            burst["data"] = [0] * (length + 1)
            burst["resp"] = [RESP_OKAY] * (length + 1)
        self.bursts.append(burst)

    def _check_update(self, slot, state, xlate, data_error=0):
        entries = self.expect.get(slot)
        if not entries:
            self.errors.append(f"update of slot {slot} to {state} with no fill in flight")
            return
        entry = entries[0]
        self.updates.append((self.cycle, slot, state, xlate))
        if not entry["pending_seen"]:
            if state != LINE_PENDING:
                self.errors.append(f"refetch of slot {slot} ended as {state} before PENDING")
            entry["pending_seen"] = True
            if not entry["decided"]:
                self._decide(slot, entry)
            return
        final = (entry["final"] + (0,))[:3]
        if (state, xlate, data_error) != final:
            self.errors.append(f"slot {slot} va {entry['va']:#x}: state {state} xlate {xlate} "
                               f"data {data_error}, expected {final}")
        elif state == LINE_READY:
            want = [line_data(entry["pa"], b, entry.get("version", 0)) for b in range(2)]
            if self.store.get(slot) != want:
                self.errors.append(f"slot {slot} READY with data other than PA line {entry['pa']:#x}")
        if final[1] == 0 and entry["pa"] is not None and not entry["ar_seen"]:
            self.errors.append(f"slot {slot} finished without its AR")
        if final == (LINE_ERROR, 1, 0) and entry["ar_seen"]:
            self.errors.append(f"slot {slot} issued an AR after a translation fault")
        entries.pop(0)
        if not entries:
            del self.expect[slot]
        self.done_lines += 1

    async def settle(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (not any(self.expect.values()) and not self.alloc_queue and self.alloc_current is None
                    and not self.refetch_queue and self.refetch_current is None and not self.bursts
                    and not self.client_queue and self.client_current is None and not self.client_open):
                for _ in range(10):
                    await RisingEdge(self.dut.clk)
                # Records may still wait for the fault manager, so the flag gets its time
                for _ in range(2000):
                    await ReadOnly()
                    if int(self.dut.miss_idle.value):
                        return
                    await RisingEdge(self.dut.clk)
                raise AssertionError("idle flag still low with nothing in flight")
        raise AssertionError(f"not settled: {len(self.expect)} lines in flight, {len(self.bursts)} bursts")

    def check(self):
        if sorted(self.records) != sorted(self.expected_records):
            self.errors.append(f"fault records {self.records} expected {self.expected_records}")
        if self.rbeats != self.r_sent:
            self.errors.append(f"RBEATS counted {self.rbeats} of {self.r_sent} beats")
        assert not self.errors, "\n".join(self.errors[:20])


def random_lines(bench, rng, count, pages=16, fault_pages=0):
    """Lines spread over a few pages; returns (slot, line_va) pairs on distinct slots."""
    vpns = [rng.getrandbits(36) for _ in range(pages + fault_pages)]
    for vpn in vpns[:pages]:
        bench.map_page(vpn, rng.getrandbits(28))
    for vpn in vpns[pages:]:
        bench.faults.add(vpn)
    used = set()
    lines = []
    for slot in rng.sample(range(256), count):
        while True:
            line_va = (rng.choice(vpns) << 5) | rng.getrandbits(5)
            if line_va not in used:
                used.add(line_va)
                break
        lines.append((slot, line_va))
    return lines


async def stream(bench, rng, lines):
    """Allocates lines with their slots, waiting while a slot is still being filled."""
    for slot, line_va in lines:
        while slot in bench.busy_slots():
            await RisingEdge(bench.dut.clk)
        bench.allocate(slot, line_va)
        if rng.random() < 0.3:
            await RisingEdge(bench.dut.clk)


async def wait_refetch(dut, state):
    while int(dut.u_miss.u_unit.u_refetch.state_q.value) != state:
        await RisingEdge(dut.clk)


@cocotb.test()
async def random_start(dut):
    """From random register values, a refetch and fills taken in the first cycle after reset run as
    later ones do. A reset with a refetch in flight leaves its word behind, naming a slot that a
    new fill owns: the word does nothing before the next refetch, also when it fails its check,
    and no recorded address outlives the reset."""
    miss = dut.u_miss.u_unit
    dut._log.info(f"refetch word {int(miss.u_refetch.word_q.value):#x} and slot copy "
                  f"{int(miss.u_refetch.slot_copy_q.value):#x} before reset")
    vpn = 0x0B0A7F00D
    bench = Bench(dut, seed=41)
    bench.map_page(vpn, 0x0135791)

    # Requests in the first cycle after reset, one refetch of a slot that a fill takes then
    bench.allocate(7, (vpn << 5) | 7)
    bench.refetch(7, (vpn << 5) | 7)
    for slot in (9, 11, 12):
        bench.allocate(slot, (vpn << 5) | slot)
    await bench.start()
    await bench.settle()
    assert bench.refetch_taken_log[0][0] == 1 and bench.alloc_log[0][0] == 1
    assert [u[2] for u in bench.updates if u[1] == 7] == [LINE_READY, LINE_PENDING, LINE_READY]
    assert bench.events == {CNT_BUS_ERROR: 0, CNT_REFETCH: 1, CNT_META_ERROR: 0}, bench.events
    bench.check()

    # Reset while a refetch of slot 9 waits for its beats
    bench.axi_latency = (60, 60)
    bench.refetch(9, (vpn << 5) | 9)
    await wait_refetch(dut, REFETCH_DATA)
    bench.stop()

    # The page moves, so a read from an address recorded before the reset fetches the wrong line
    bench = Bench(dut, seed=42)
    bench.map_page(vpn, 0x0864200)
    bench.axi_latency = (40, 40)
    bench.allocate(9, (vpn << 5) | 9)
    await bench.start(clock=False, reset_cycles=0)
    for _ in range(8):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(miss.u_refetch.state_q.value) == REFETCH_FREE
    assert int(miss.refetch_slot.value) == 9 and int(miss.refetch_owned.value) == 1

    # The same word with an uncorrectable error
    await RisingEdge(dut.clk)
    miss.u_refetch.word_q.value = int(miss.u_refetch.word_q.value) ^ 0x60
    for _ in range(8):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(miss.u_refetch.word_bad.value) == 1 and int(miss.refetch_slot.value) == 9
        assert int(miss.refetch_lost.value) == 0 and int(miss.refetch_update_want.value) == 0
    assert 9 in bench.expect and not bench.updates

    # Slot 11 was recorded before the reset and has had no fill since, so its refetch translates
    await RisingEdge(dut.clk)
    bench.refetch(11, (vpn << 5) | 11)
    bench.refetch(9, (vpn << 5) | 9)
    await bench.settle()
    assert [x[1:] for x in bench.xlate_log if x[1] == REFETCH_REQUESTER] == [(REFETCH_REQUESTER, vpn)]
    assert [u[2] for u in bench.updates if u[1] == 9] == [LINE_READY, LINE_PENDING, LINE_READY]
    assert [u[2] for u in bench.updates if u[1] == 11] == [LINE_PENDING, LINE_READY]
    assert bench.events == {CNT_BUS_ERROR: 0, CNT_REFETCH: 2, CNT_META_ERROR: 0}, bench.events
    bench.check()


@cocotb.test()
async def refetch_reset_in_flight(dut):
    """A reset in any state of a refetch leaves nothing of it behind. In the first cycle after the
    reset a refetch of another slot and a fill of the refetched slot are taken, and both end as on
    a fresh table, the refetch translating from the page tables as they are after the reset."""
    vpn = 0x0A11CE000
    slot, other = 20, 21
    bench = Bench(dut, seed=44)
    await bench.start()
    points = (REFETCH_OWNER, REFETCH_LOOKUP, REFETCH_XLATE_WAIT, REFETCH_AR, REFETCH_DATA,
              REFETCH_CLOSE)
    for point, state in enumerate(points):
        bench.map_page(vpn, 0x0313100 + point)
        if state == REFETCH_XLATE_WAIT:
            # A refetch has no recorded address of its own, so this one translates
            bench.tlb_latency = (100, 100)
            bench.refetch(other, (vpn << 5) | 1)
        else:
            if state == REFETCH_OWNER:
                bench.axi_latency = (200, 200)
            bench.allocate(slot, vpn << 5)
            if state != REFETCH_OWNER:
                await bench.settle()
            if state == REFETCH_AR:
                # The refetch waits behind another fill's AR that the memory does not take
                bench.arready_chance = 0.0
                bench.allocate(slot + 2, (vpn << 5) | 2)
                while not int(dut.m_axi_arvalid.value):
                    await RisingEdge(dut.clk)
            if state == REFETCH_DATA:
                bench.axi_latency = (100, 100)
            if state == REFETCH_CLOSE:
                # A bus error whose record the fault manager does not take
                bench.bus_errors[bench.recorded[slot]] = (0, RESP_SLVERR)
                bench.fault_ready_chance = 0.0
            bench.refetch(slot, vpn << 5)
        await wait_refetch(dut, state)
        for _ in range(5 if state != REFETCH_LOOKUP else 0):
            await RisingEdge(dut.clk)
        assert int(dut.u_miss.u_unit.u_refetch.state_q.value) == state
        bench.stop()

        bench = Bench(dut, seed=50 + point)
        bench.map_page(vpn, 0x0424200 + point)
        bench.allocate(slot, vpn << 5)
        bench.refetch(other, (vpn << 5) | 1)
        await bench.start(clock=False, reset_cycles=0)
        await bench.settle()
        assert bench.refetch_taken_log[0][0] == 1 and bench.alloc_log[0][0] == 1
        updates = sorted(u[1:3] for u in bench.updates)
        assert updates == [(slot, LINE_READY), (other, LINE_PENDING), (other, LINE_READY)], (state, updates)
        assert bench.events == {CNT_BUS_ERROR: 0, CNT_REFETCH: 1, CNT_META_ERROR: 0}, (state, bench.events)
        bench.check()


def reset_traffic(bench, rng):
    """Fills with translation faults and bus errors, records the fault manager takes slowly, and
    two refetches of slots no fill uses."""
    lines = random_lines(bench, rng, 24, pages=4, fault_pages=1)
    for _, line_va in lines[:3]:
        pa_line = bench.translate(line_va)
        if pa_line is not None:
            bench.bus_errors[pa_line] = (rng.getrandbits(1), RESP_SLVERR)
    for slot, line_va in lines:
        bench.allocate(slot, line_va)
    spare = [slot for slot in range(256) if slot not in {s for s, _ in lines}]
    for slot in rng.sample(spare, 2):
        bench.refetch(slot, lines[-1][1])
    bench.fault_ready_chance = 0.5
    bench.axi_latency = (2, 30)


@cocotb.test()
async def one_cycle_reset_handshakes(dut):
    """A reset sampled at one edge only, with a port in mid-transfer at that edge. The models drive
    that edge as in normal traffic and start empty after it, so the bound checkers meet past values
    from before the reset, and requests from the first cycle after the reset end as on a fresh
    table. The edges carry a burst's last data store write, a line update, an R beat, an AR, an
    allocation, a refetch request, a translation request and answer, and a record that the fault
    manager has not taken."""
    at_edge = (
        ("burst's last write", lambda: int(dut.fill_valid.value) and int(dut.fill_half.value)),
        ("line update", lambda: int(dut.update_valid.value)),
        ("R beat", lambda: int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value)),
        ("AR", lambda: int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value)),
        ("allocation", lambda: int(dut.alloc_valid.value) and int(dut.alloc_ready.value)),
        ("refetch request", lambda: int(dut.refetch_valid.value) and int(dut.refetch_ready.value)),
        ("translation request", lambda: int(dut.xlate_req_valid.value) and int(dut.xlate_req_ready.value)),
        ("translation answer", lambda: int(dut.xlate_rsp_valid.value)),
        ("held record", lambda: int(dut.fault_valid.value) and not int(dut.fault_ready.value)),
    )
    rng = random.Random(60)
    bench = Bench(dut, seed=60)
    reset_traffic(bench, rng)
    await bench.start()
    for point, (name, seen) in enumerate(at_edge):
        for _ in range(2000):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if seen():
                break
        assert seen(), f"no edge with a {name} before the reset"
        assert not bench.errors, bench.errors

        # rst_n low at the next edge only, with the old models still driving it
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        bench.stop()
        bench = Bench(dut, seed=61 + point)
        reset_traffic(bench, rng)
        bench.take_over()
        await bench.settle()
        assert bench.done_lines == 26, (name, bench.done_lines)
        bench.check()

        # Traffic for the next reset edge
        reset_traffic(bench, rng)


@cocotb.test()
async def fills(dut):
    """Fills translate, issue one two-beat AR each and end READY with the memory's data."""
    bench = Bench(dut, seed=21)
    await bench.start()
    rng = random.Random(1)
    lines = random_lines(bench, rng, 200)
    await stream(bench, rng, lines)
    await bench.settle()
    assert bench.done_lines == 200
    fill_ars = [a for a in bench.ar_log if a[1] < 0x80]
    assert len(fill_ars) == 200
    assert bench.events == {CNT_BUS_ERROR: 0, CNT_REFETCH: 0, CNT_META_ERROR: 0}, bench.events
    bench.check()


@cocotb.test()
async def full_table(dut):
    """128 fills are in flight at once and allocation waits for a free entry."""
    bench = Bench(dut, seed=22)
    await bench.start()
    rng = random.Random(2)
    bench.axi_latency = (300, 300)
    lines = random_lines(bench, rng, 200)
    for slot, line_va in lines:
        bench.allocate(slot, line_va)
    peak = 0
    for _ in range(400):
        await RisingEdge(dut.clk)
        peak = max(peak, len(bench.open_ids))
    assert peak == 128, f"{peak} fills outstanding"
    assert bench.alloc_stalls > 0
    await bench.settle()
    assert bench.done_lines == 200
    bench.check()


@cocotb.test()
async def fill_rate(dut):
    """With translations and memory answering quickly, fills issue at one AR per clock."""
    bench = Bench(dut, seed=23)
    await bench.start()
    rng = random.Random(3)
    bench.tlb_latency = (2, 2)
    bench.axi_latency = (100, 100)
    lines = random_lines(bench, rng, 100)
    for slot, line_va in lines:
        bench.allocate(slot, line_va)
    await bench.settle()
    cycles = [a[0] for a in bench.ar_log]
    span = cycles[-1] - cycles[0] + 1
    assert span <= 110, f"100 ARs took {span} cycles"
    bench.check()


@cocotb.test()
async def translation_faults(dut):
    """A translation fault ends the line in ERROR with the flag, without an AR or a record."""
    bench = Bench(dut, seed=24)
    await bench.start()
    rng = random.Random(4)
    lines = random_lines(bench, rng, 120, pages=8, fault_pages=4)
    await stream(bench, rng, lines)
    await bench.settle()
    faulted = [u for u in bench.updates if u[3] == 1]
    assert faulted and all(u[2] == LINE_ERROR for u in faulted)
    assert len([a for a in bench.ar_log if a[1] < 0x80]) == 120 - len(faulted)
    bench.check()


@cocotb.test()
async def bus_errors(dut):
    """SLVERR or DECERR on either beat makes the line ERROR, with a LINE_BUS record and a count."""
    bench = Bench(dut, seed=25)
    await bench.start()
    rng = random.Random(5)
    lines = random_lines(bench, rng, 100)
    bad = rng.sample(lines, 12)
    for n, (_, line_va) in enumerate(bad):
        bench.bus_errors[bench.translate(line_va)] = (n % 2, (RESP_SLVERR, RESP_DECERR)[(n // 2) % 2])
    bench.fault_ready_chance = 0.5
    await stream(bench, rng, lines)
    await bench.settle()
    assert bench.events[CNT_BUS_ERROR] == 12
    assert len(bench.records) == 12
    bench.check()


@cocotb.test()
async def descriptor_client(dut):
    """Descriptor fetches share the AR channel and get their beats back by ID."""
    bench = Bench(dut, seed=26)
    await bench.start()
    rng = random.Random(6)
    lines = random_lines(bench, rng, 100)
    cocotb.start_soon(stream(bench, rng, lines))
    for n in range(30):
        arid = 0xC0 | (n & 1)
        addr = rng.getrandbits(34) << 6
        bench.fetch_descriptor(arid, addr)
        while bench.client_current is not None or bench.client_queue or arid in bench.client_open:
            await RisingEdge(dut.clk)
    await bench.settle()
    client_ars = [a for a in bench.ar_log if a[1] >= 0xC0]
    assert len(client_ars) == 30 and len(bench.client_beats) == 30
    for (_, arid, addr, _), (rid, data, resp, last) in zip(client_ars, bench.client_beats):
        assert rid == arid and last == 1 and resp == RESP_OKAY
        assert data == bench.client_memory[addr >> 6]
    bench.check()


@cocotb.test()
async def refetches(dut):
    """A refetch marks the line PENDING, reads the recorded address with ARID 0x80 and rewrites it."""
    bench = Bench(dut, seed=27)
    await bench.start()
    rng = random.Random(7)
    lines = random_lines(bench, rng, 40)
    await stream(bench, rng, lines)
    await bench.settle()
    xlates_before = len(bench.xlate_log)
    for slot, line_va in lines[:10]:
        # The data store lost the line, and memory has moved on since the fill
        bench.store[slot] = [None, None]
        pa_line = bench.translate(line_va)
        bench.versions[pa_line] = 1
        bench.refetch(slot, line_va)
        await bench.settle()
    assert bench.events[CNT_REFETCH] == 10
    assert len(bench.xlate_log) == xlates_before, "refetch with a recorded address translated"
    assert len([a for a in bench.ar_log if a[1] == ARID_REFETCH]) == 10
    bench.check()


@cocotb.test()
async def refetch_translates(dut):
    """A slot whose fill never issued has no recorded address, so its refetch translates first."""
    bench = Bench(dut, seed=28)
    await bench.start()
    vpn = 0x123456789
    bench.faults.add(vpn)
    bench.map_page(vpn, 0x0ABCDEF)
    bench.allocate(7, (vpn << 5) | 3)
    await bench.settle()
    assert bench.updates[-1][2:] == (LINE_ERROR, 1)
    bench.faults.discard(vpn)
    bench.refetch(7, (vpn << 5) | 3)
    await bench.settle()
    assert any(x[1] == REFETCH_REQUESTER and x[2] == vpn for x in bench.xlate_log)
    assert bench.updates[-1][2:] == (LINE_READY, 0)
    bench.check()


@cocotb.test()
async def refetch_waits_for_fill(dut):
    """A refetch of a slot that a fill still owns waits for that fill to end before PENDING."""
    bench = Bench(dut, seed=29)
    await bench.start()
    vpn = 0x0FEDCBA98
    bench.map_page(vpn, 0x0555555)
    bench.axi_latency = (80, 80)
    bench.allocate(9, vpn << 5)
    for _ in range(5):
        await RisingEdge(dut.clk)
    bench.refetch(9, vpn << 5)
    await bench.settle()
    states = [u[2] for u in bench.updates]
    assert states == [LINE_READY, LINE_PENDING, LINE_READY], bench.updates
    assert [a[1] for a in bench.ar_log] == [0, ARID_REFETCH]
    bench.check()



async def start_fills(dut, bench, lines):
    """Allocates the lines and waits until each fill has sent its first beat."""
    for slot, line_va in lines:
        bench.allocate(slot, line_va)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        started = [b for b in bench.bursts if b["id"] < ARID_REFETCH and b["sent"] == 1]
        if len(started) == len(lines):
            break
    assert len(started) == len(lines), f"{len(started)} fills sent their first beat"

@cocotb.test()
async def refetch_under_updates(dut):
    """A refetch taken while bursts complete on every cycle sends its AR as a quiet one does.

    The slave first sends the first beat of 100 fills and then their last beats on consecutive
    cycles, with the refetch's beats last. The refetch request comes during that run. Its AR
    must follow the taking of the request by as many cycles as a refetch with no other traffic,
    and its PENDING must still reach the update port before its READY.
    """
    bench = Bench(dut, seed=31)
    await bench.start()
    rng = random.Random(11)
    lines = random_lines(bench, rng, 102)
    quiet, target = lines[0], lines[1]
    for slot, line_va in (quiet, target):
        bench.allocate(slot, line_va)
    await bench.settle()

    # Refetch with no other traffic
    bench.refetch(*quiet)
    await bench.settle()
    quiet_delay = next(a[0] for a in bench.ar_log if a[1] == ARID_REFETCH) - bench.refetch_taken_log[-1][0]

    # First beats only, until every fill has sent one
    bench.axi_latency = (5, 5)
    phase = {"last": False}

    def pick(due):
        fills = [b for b in due if b["id"] < ARID_REFETCH]
        if not phase["last"]:
            firsts = [b for b in fills if b["sent"] == 0]
            return firsts[0] if firsts else None
        lasts = [b for b in fills if b["sent"] == 1]
        return lasts[0] if lasts else due[0]

    bench.slave_pick = pick
    await start_fills(dut, bench, lines[2:])

    # Last beats on consecutive cycles, and the refetch taken during the run
    phase["last"] = True
    for _ in range(20):
        await RisingEdge(dut.clk)
    bench.refetch(*target)
    await bench.settle()
    taken = bench.refetch_taken_log[-1][0]
    ar_cycle = [a[0] for a in bench.ar_log if a[1] == ARID_REFETCH][-1]
    ready_cycles = {u[0] for u in bench.updates if u[2] == LINE_READY and u[1] != target[0]}
    busy = all(cycle in ready_cycles for cycle in range(taken, taken + quiet_delay + 1))
    target_updates = [u for u in bench.updates if u[1] == target[0]][-2:]
    dut._log.info(f"refetch taken at {taken}, AR at {ar_cycle}, quiet delay {quiet_delay};"
                  f" updates of the slot {target_updates}")
    assert busy, "a cycle after the request had no completed burst, the case did not arise"
    assert ar_cycle - taken == quiet_delay, f"AR {ar_cycle - taken} cycles after the request, quiet {quiet_delay}"
    assert [u[2] for u in target_updates] == [LINE_PENDING, LINE_READY], target_updates
    assert bench.events[CNT_REFETCH] == 2
    bench.check()


@cocotb.test()
async def ar_priority(dut):
    """With AR held, the refetch goes first, then the descriptor fetch, then fills."""
    bench = Bench(dut, seed=30)
    await bench.start()
    rng = random.Random(10)
    lines = random_lines(bench, rng, 12)
    for slot, line_va in lines[:2]:
        bench.allocate(slot, line_va)
    await bench.settle()
    bench.arready_chance = 0.0
    for slot, line_va in lines[2:]:
        bench.allocate(slot, line_va)
    for _ in range(60):
        await RisingEdge(dut.clk)
    bench.refetch(*lines[0])
    bench.fetch_descriptor(0xC0, 0x40)
    for _ in range(20):
        await RisingEdge(dut.clk)
    first = len(bench.ar_log)
    bench.arready_chance = 1.0
    await bench.settle()
    order = [a[1] for a in bench.ar_log[first:]]
    # The AR already presented goes first, then the priority order applies
    assert order[1] == ARID_REFETCH and order[2] == 0xC0, [hex(i) for i in order]
    bench.check()


@cocotb.test()
async def entry_word_errors(dut):
    """Single-bit errors in entry fields are corrected; double-bit errors end the line in ERROR."""
    bench = Bench(dut, seed=31)
    await bench.start()
    miss = dut.u_miss.u_unit
    vpn = 0x0AAAA5555
    bench.map_page(vpn, 0x0333333)
    bench.tlb_latency = (40, 40)

    # Single-bit error in the slot flops of entry 0 while it translates
    bench.allocate(1, vpn << 5)
    for _ in range(5):
        await RisingEdge(dut.clk)
    miss.entry_ref_q[0].value = int(miss.entry_ref_q[0].value) ^ 0x4
    await bench.settle()
    assert bench.updates[-1][2:] == (LINE_READY, 0)

    # Double-bit error in the slot flops before the AR: no AR, line ERROR, DATA record
    ars = len(bench.ar_log)
    bench.allocate(2, (vpn << 5) | 1)
    for _ in range(5):
        await RisingEdge(dut.clk)
    miss.entry_ref_q[0].value = int(miss.entry_ref_q[0].value) ^ 0x11
    bench.expect[2][0]["final"] = (LINE_ERROR, 0, 1)
    bench.expect[2][0]["pa"] = None
    await bench.settle()
    assert len(bench.ar_log) == ars
    assert bench.events[CNT_META_ERROR] == 1

    # Double-bit error in the line VA word before translation. An allocation that finds the TLB
    # ready sends its VA at once and never reads the word, so the TLB is held off here.
    bench.tlb_latency = (3, 3)
    bench.tlb_ready_chance = 0.0
    ram = miss.u_word_ram.mem
    bench.allocate(3, (vpn << 5) | 2)
    while 3 not in bench.expect:
        await RisingEdge(dut.clk)
    # Entry 0 took the line at this edge and reads its word at the next one
    ram[0].value = int(ram[0].value) ^ 0x3
    bench.tlb_ready_chance = 1.0
    bench.expect[3][0]["final"] = (LINE_ERROR, 0, 1)
    bench.expect[3][0]["pa"] = None
    await bench.settle()
    assert bench.events[CNT_META_ERROR] == 2

    # Double-bit error in the slot flops after the AR: the beats are dropped, the line is closed
    # through the copy of the slot in the entry word
    bench.axi_latency = (40, 40)
    line_va = (vpn << 5) | 4
    bench.allocate(4, line_va)
    while not bench.expect.get(4) or not bench.expect[4][0]["ar_seen"]:
        await RisingEdge(dut.clk)
    miss.entry_ref_q[0].value = int(miss.entry_ref_q[0].value) ^ 0x30
    fills_before = dict(bench.store)
    bench.expect[4][0]["final"] = (LINE_ERROR, 0, 1)
    await bench.settle()
    assert bench.events[CNT_META_ERROR] == 3
    assert bench.store == fills_before, "dropped fill wrote the data store"
    assert bench.updates[-1][1:] == (4, LINE_ERROR, 0)
    bench.check()


@cocotb.test()
async def refetch_errors(dut):
    """A refetch that faults in translation or gets a bus error ends its line in ERROR."""
    bench = Bench(dut, seed=33)
    await bench.start()
    vpn = 0x0C0DE0C0D
    bench.map_page(vpn, 0x0BEEF00)
    bench.faults.add(vpn)
    bench.allocate(5, vpn << 5)
    await bench.settle()

    # No recorded address and the page still faults
    bench.refetch(5, vpn << 5)
    await bench.settle()
    assert bench.updates[-2:] == [bench.updates[-2][:1] + (5, LINE_PENDING, 0),
                                  bench.updates[-1][:1] + (5, LINE_ERROR, 1)], bench.updates

    # Recorded address, and memory answers the refetch with an error
    bench.faults.discard(vpn)
    bench.allocate(6, (vpn << 5) | 1)
    await bench.settle()
    bench.bus_errors[bench.translate((vpn << 5) | 1)] = (1, RESP_DECERR)
    bench.refetch(6, (vpn << 5) | 1)
    await bench.settle()
    assert bench.updates[-1][1:] == (6, LINE_ERROR, 0)
    assert bench.events[CNT_BUS_ERROR] == 1 and bench.events[CNT_REFETCH] == 2
    assert len(bench.records) == 1
    bench.check()


@cocotb.test()
async def stress(dut):
    """Everything at once: back-pressure, faults, bus errors, refetches and descriptor fetches."""
    bench = Bench(dut, seed=32)
    await bench.start()
    rng = random.Random(12)
    bench.tlb_latency = (1, 60)
    bench.tlb_ready_chance = 0.7
    bench.arready_chance = 0.7
    bench.axi_latency = (1, 200)
    bench.fault_ready_chance = 0.6
    lines = random_lines(bench, rng, 256, pages=24, fault_pages=3)
    for _, line_va in rng.sample(lines, 20):
        pa_line = bench.translate(line_va)
        if pa_line is not None:
            bench.bus_errors[pa_line] = (rng.getrandbits(1), rng.choice((RESP_SLVERR, RESP_DECERR)))
    done = []

    async def descriptors():
        for n in range(40):
            arid = 0xC0 | (n & 1)
            bench.fetch_descriptor(arid, rng.getrandbits(34) << 6)
            while bench.client_current is not None or bench.client_queue or arid in bench.client_open:
                await RisingEdge(dut.clk)
        done.append(1)

    cocotb.start_soon(descriptors())
    for round_index in range(4):
        order = rng.sample(lines, len(lines))
        await stream(bench, rng, order[:200])
        for slot, line_va in order[200:215]:
            while slot in bench.busy_slots():
                await RisingEdge(dut.clk)
            bench.refetch(slot, line_va)
    await bench.settle(limit=100000)
    while not done:
        await RisingEdge(dut.clk)
    await bench.settle()
    dut._log.info("stress: %d lines, %d ARs, %d refetches, %d bus errors", bench.done_lines,
                  len(bench.ar_log), bench.events[CNT_REFETCH], bench.events[CNT_BUS_ERROR])
    assert bench.events[CNT_REFETCH] == 60
    bench.check()


@cocotb.test()
async def refetch_entry_errors(dut):
    """The refetch entry corrects single-bit errors, translates again when its address cannot be
    read, and drops the refetch when its slot and VA cannot be read, closing the line with the
    data flag through its second copy of the slot."""
    bench = Bench(dut, seed=34)
    await bench.start()
    miss = dut.u_miss.u_unit
    refetch_ar, refetch_data = 5, 6
    vpn = 0x0ABCDEF01
    bench.map_page(vpn, 0x0123456)
    for slot in range(4):
        bench.allocate(10 + slot, (vpn << 5) | slot)
    await bench.settle()

    async def wait_state(state):
        while int(miss.u_refetch.state_q.value) != state:
            await RisingEdge(dut.clk)

    # Single-bit error in the slot and VA word while the refetch runs
    bench.axi_latency = (30, 30)
    bench.refetch(10, vpn << 5)
    await wait_state(refetch_data)
    miss.u_refetch.word_q.value = int(miss.u_refetch.word_q.value) ^ (1 << 3)
    await bench.settle()
    assert bench.updates[-1][1:] == (10, LINE_READY, 0)

    # Double-bit error in the recorded address while the refetch waits for the AR channel
    bench.arready_chance = 0.0
    bench.allocate(20, (vpn << 5) | 20)
    for _ in range(30):
        await RisingEdge(dut.clk)
    xlates = len(bench.xlate_log)
    bench.refetch(11, (vpn << 5) | 1)
    await wait_state(refetch_ar)
    miss.u_refetch.pa_q.value = int(miss.u_refetch.pa_q.value) ^ 0x5
    bench.arready_chance = 1.0
    await bench.settle()
    assert [x[1] for x in bench.xlate_log[xlates:]] == [REFETCH_REQUESTER]
    assert bench.updates[-1][1:] == (11, LINE_READY, 0)
    assert bench.events[CNT_META_ERROR] == 0

    # Double-bit error in the slot and VA word with the AR outstanding
    stored = dict(bench.store)
    bench.refetch(12, (vpn << 5) | 2)
    await wait_state(refetch_data)
    miss.u_refetch.word_q.value = int(miss.u_refetch.word_q.value) ^ 0x6
    bench.expect[12][0]["final"] = (LINE_ERROR, 0, 1)
    await bench.settle()
    assert bench.events[CNT_META_ERROR] == 1
    assert bench.store == stored, "dropped refetch wrote the data store"
    assert bench.updates[-1][1:] == (12, LINE_ERROR, 0)

    # The entry is free again
    bench.refetch(13, (vpn << 5) | 3)
    await bench.settle()
    assert bench.updates[-1][1:] == (13, LINE_READY, 0)
    bench.check()


@cocotb.test()
async def refetch_bad_va(dut):
    """A refetch whose VA came from a bad tag uses the recorded address, and without one it
    closes the line with the data flag, never translating."""
    bench = Bench(dut, seed=35)
    await bench.start()
    vpn = 0x0FACE0FAC
    bench.map_page(vpn, 0x0654321)
    bench.allocate(30, vpn << 5)
    await bench.settle()
    assert int(dut.alloc_spare.value) == 1

    # Recorded address: read again from it
    xlates = len(bench.xlate_log)
    bench.refetch(30, (vpn << 5) ^ 0x155, va_bad=1)
    await bench.settle()
    assert bench.updates[-1][1:] == (30, LINE_READY, 0)
    assert len(bench.xlate_log) == xlates

    # No recorded address after a translation fault
    bench.faults.add(vpn + 1)
    bench.allocate(31, (vpn + 1) << 5)
    await bench.settle()
    ars = len(bench.ar_log)
    xlates = len(bench.xlate_log)
    bench.refetch(31, ((vpn + 1) << 5) ^ 0x2AA, va_bad=1)
    await bench.settle()
    assert bench.updates[-1][1:] == (31, LINE_ERROR, 0)
    assert len(bench.xlate_log) == xlates and len(bench.ar_log) == ars
    assert not bench.records
    bench.check()


@cocotb.test()
async def refetch_lost_before_pending(dut):
    """A refetch whose slot and VA word is lost while a fill still owns the slot never marks it
    PENDING: once the fill has ended, the line is closed with the data flag from the second copy
    of the slot, so the data store head waiting on the slot sees it leave READY."""
    bench = Bench(dut, seed=37)
    await bench.start()
    miss = dut.u_miss.u_unit
    vpn = 0x0DEC0DE01
    bench.map_page(vpn, 0x0777777)
    bench.axi_latency = (120, 120)
    bench.allocate(40, vpn << 5)
    for _ in range(5):
        await RisingEdge(dut.clk)
    bench.refetch(40, vpn << 5)
    while bench.refetch_current is not None or bench.refetch_queue:
        await RisingEdge(dut.clk)
    for _ in range(10):
        await RisingEdge(dut.clk)
    assert int(miss.u_refetch.state_q.value) == 1, "refetch is not waiting for the fill"
    miss.u_refetch.word_q.value = int(miss.u_refetch.word_q.value) ^ 0x30
    refetch = bench.expect[40][-1]
    refetch["pending_seen"] = True
    refetch["pa"] = None
    refetch["final"] = (LINE_ERROR, 0, 1)
    await bench.settle()
    states = [u[2:] for u in bench.updates if u[1] == 40]
    assert states == [(LINE_READY, 0), (LINE_ERROR, 0)], bench.updates
    assert not [a for a in bench.ar_log if a[1] == ARID_REFETCH]
    assert bench.events[CNT_META_ERROR] == 1 and bench.events[CNT_REFETCH] == 0
    assert not bench.records

    # A double-bit error in the second copy alone changes nothing
    bench.refetch(40, vpn << 5)
    while bench.refetch_current is not None or bench.refetch_queue:
        await RisingEdge(dut.clk)
    miss.u_refetch.slot_copy_q.value = int(miss.u_refetch.slot_copy_q.value) ^ 0x3
    await bench.settle()
    assert bench.updates[-1][1:] == (40, LINE_READY, 0)
    assert bench.events[CNT_META_ERROR] == 1
    bench.check()


@cocotb.test()
async def refetch_lost_before_translation(dut):
    """A refetch whose slot and VA word is lost after its PENDING and before it translates sends no
    translation. It closes the line with the data flag, and the next refetch, translating the
    line of another page, takes no answer but its own."""
    bench = Bench(dut, seed=43)
    await bench.start()
    miss = dut.u_miss.u_unit
    vpn = 0x0C0FFEE00
    bench.map_page(vpn, 0x0456789)
    bench.map_page(vpn + 8, 0x0987654)
    bench.tlb_latency = (40, 40)

    # No fill since reset, so both refetches translate
    bench.refetch(50, vpn << 5)
    await wait_refetch(dut, REFETCH_LOOKUP)
    miss.u_refetch.word_q.value = int(miss.u_refetch.word_q.value) ^ 0x60
    refetch = bench.expect[50][-1]
    refetch.update(decided=True, pa=None, final=(LINE_ERROR, 0, 1))
    xlates = len(bench.xlate_log)
    await bench.settle()
    assert [u[1:] for u in bench.updates] == [(50, LINE_PENDING, 0), (50, LINE_ERROR, 0)], bench.updates
    assert len(bench.xlate_log) == xlates, f"lost refetch translated: {bench.xlate_log[xlates:]}"

    bench.refetch(51, (vpn + 8) << 5)
    await bench.settle()
    assert bench.updates[-1][1:] == (51, LINE_READY, 0)
    assert bench.events[CNT_META_ERROR] == 1 and bench.events[CNT_REFETCH] == 2
    assert not bench.tlb_pending
    bench.check()


async def held_close_case(dut, seed, translate):
    """Runs a first refetch of one line to its close while a second refetch of the line waits.

    The first refetch's ERROR is taken by the update unit in a quiet cycle of the R channel and
    then held behind completed bursts. Returns the updates of the line, the cycle in which the
    second request was taken and the number of cycles it waited on a free entry.
    """
    bench = Bench(dut, seed=seed)
    await bench.start()
    miss = dut.u_miss.u_unit
    rng = random.Random(seed)
    lines = random_lines(bench, rng, 101)
    target = lines[0]
    if translate:
        # A page of its own that faults, so the line has no recorded address and both
        # refetches translate and fault again
        vpn = 0x0F0F0F0F0
        bench.faults.add(vpn)
        target = (target[0], (vpn << 5) | 1)
    bench.allocate(*target)
    await bench.settle()

    # First beats of 100 fills, then a quiet R channel until the case is set up, then the
    # refetch's beats and the fills' last beats with one quiet cycle in six, so that a close
    # is taken in a quiet cycle and then held behind completed bursts
    bench.axi_latency = (5, 5)
    phase = {"name": "first", "count": 0}

    def pick(due):
        fills = [b for b in due if b["id"] < ARID_REFETCH]
        if phase["name"] == "first":
            firsts = [b for b in fills if b["sent"] == 0]
            return firsts[0] if firsts else None
        if phase["name"] == "quiet":
            return None
        phase["count"] += 1
        if phase["count"] % 6 == 0:
            return None
        refetches = [b for b in due if b["id"] == ARID_REFETCH]
        lasts = [b for b in fills if b["sent"] == 1]
        return (refetches + lasts + due)[0]

    bench.slave_pick = pick
    await start_fills(dut, bench, lines[1:])
    phase["name"] = "quiet"

    # Cycles in which the second request waits on a free entry whose close is still held
    held = {"waits": 0}

    async def watch_held():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if (int(dut.refetch_valid.value) and not int(dut.refetch_ready.value)
                    and int(miss.u_refetch.state_q.value) == 0
                    and int(miss.u_update.close_valid_q.value)):
                held["waits"] += 1

    cocotb.start_soon(watch_held())

    # First refetch: PENDING, then a translation that faults, or its word is lost before its
    # beats; the second refetch of the line is asked for while the first closes
    bench.refetch(*target)
    if translate:
        while int(miss.u_refetch.state_q.value) != 4:
            await RisingEdge(dut.clk)
    else:
        while int(miss.u_refetch.state_q.value) != 6:
            await RisingEdge(dut.clk)
        miss.u_refetch.word_q.value = int(miss.u_refetch.word_q.value) ^ 0x6
        bench.expect[target[0]][-1]["final"] = (LINE_ERROR, 0, 1)
    bench.refetch(*target)
    phase["name"] = "last"
    await bench.settle()

    slot_updates = [u for u in bench.updates if u[1] == target[0]]
    taken = bench.refetch_taken_log[-1][0]
    dut._log.info(f"updates of the slot {slot_updates}, second request taken at {taken},"
                  f" {held['waits']} cycles held")
    bench.check()
    return slot_updates, taken, held["waits"], bench


@cocotb.test()
async def refetch_close_held(dut):
    """A refetch whose word is lost after its PENDING closes the line with the data flag, and that
    ERROR waits in the update unit behind completed bursts while a second refetch of the line is
    already asked for. The second request is taken only in the cycle the ERROR leaves, so its
    PENDING follows that ERROR and cannot be mistaken for the start of the first refetch's close."""
    slot_updates, taken, waits, bench = await held_close_case(dut, 41, translate=False)
    error_cycle = slot_updates[-3][0]
    assert [u[2] for u in slot_updates[-4:]] == [LINE_PENDING, LINE_ERROR, LINE_PENDING,
                                                 LINE_READY], slot_updates
    assert waits > 0, "the first close was never held with the second request waiting"
    assert taken == error_cycle - 1, f"second request taken at {taken}, first ERROR at {error_cycle}"
    assert bench.events[CNT_META_ERROR] == 1 and bench.events[CNT_REFETCH] == 2


@cocotb.test()
async def refetch_fault_close_held(dut):
    """The same order when the first refetch translates and faults: its ERROR with the
    translation flag is held behind completed bursts, and the second refetch of the line is taken
    in the cycle that ERROR leaves."""
    slot_updates, taken, waits, bench = await held_close_case(dut, 43, translate=True)
    error_cycle = slot_updates[-3][0]
    assert [u[2:] for u in slot_updates[-4:]] == [(LINE_PENDING, 0), (LINE_ERROR, 1),
                                                  (LINE_PENDING, 0), (LINE_ERROR, 1)], slot_updates
    assert waits > 0, "the first close was never held with the second request waiting"
    assert taken == error_cycle - 1, f"second request taken at {taken}, first ERROR at {error_cycle}"
    assert bench.events[CNT_META_ERROR] == 0 and bench.events[CNT_REFETCH] == 2


@cocotb.test()
async def meta_errors_together(dut):
    """Two uncorrectable words found in one cycle count META_ERROR twice: a fill whose slot
    reference is lost drops its first beat in the cycle in which the refetch waiting for that fill
    loses its own word. Both then close the line with the data flag."""
    bench = Bench(dut, seed=39)
    await bench.start()
    miss = dut.u_miss.u_unit
    vpn = 0x0BEEFCAFE
    bench.map_page(vpn, 0x0135791)
    bench.axi_latency = (120, 120)
    bench.allocate(50, vpn << 5)
    while not bench.expect.get(50) or not bench.expect[50][0]["ar_seen"]:
        await RisingEdge(dut.clk)
    entry = bench.ar_log[-1][1]
    miss.entry_ref_q[entry].value = int(miss.entry_ref_q[entry].value) ^ 0x30
    fill = bench.expect[50][0]
    fill["final"] = (LINE_ERROR, 0, 1)
    bench.refetch(50, vpn << 5)
    while bench.refetch_current is not None or bench.refetch_queue:
        await RisingEdge(dut.clk)
    refetch = bench.expect[50][-1]
    refetch["pending_seen"] = True
    refetch["pa"] = None
    refetch["final"] = (LINE_ERROR, 0, 1)

    # The first beat is registered at the edge after it is offered and dropped in the next cycle
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rid.value) == entry:
            break
    await RisingEdge(dut.clk)
    assert int(miss.u_refetch.state_q.value) == 1, "refetch is not waiting for the fill"
    miss.u_refetch.word_q.value = int(miss.u_refetch.word_q.value) ^ 0x30
    await bench.settle()
    assert [u[2:] for u in bench.updates if u[1] == 50] == [(LINE_ERROR, 0), (LINE_ERROR, 0)], bench.updates
    assert bench.events[CNT_META_ERROR] == 2 and bench.event_peak[CNT_META_ERROR] == 2, bench.events
    assert not bench.records
    bench.check()


@cocotb.test()
async def spare_entries(dut):
    """The spare flag says that at least two fill entries are free."""
    bench = Bench(dut, seed=36)
    await bench.start()
    vpn = 0x012345678
    bench.map_page(vpn, 0x0ABCDE)
    bench.tlb_latency = (400, 400)
    for slot in range(127):
        bench.allocate(slot, (vpn << 5) | (slot & 31))
    while bench.alloc_queue or bench.alloc_current is not None:
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.alloc_ready.value) == 1 and int(dut.alloc_spare.value) == 0
    bench.allocate(127, vpn << 5)
    while bench.alloc_queue or bench.alloc_current is not None:
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.alloc_ready.value) == 0 and int(dut.alloc_spare.value) == 0
    await bench.settle()
    assert int(dut.alloc_spare.value) == 1
    bench.check()


async def mmu_model(bench, latency=10):
    """Walks for the micro-TLB from the bench's page tables, 4 KiB pages only."""
    dut = bench.dut
    pending = []
    while True:
        await RisingEdge(dut.clk)
        dut.mmu_req_ready.value = 1
        due = [p for p in pending if p[2] <= bench.cycle]
        dut.mmu_rsp_valid.value = int(bool(due))
        if due:
            walk_id, vpn, _ = due[0]
            pending.remove(due[0])
            fault = vpn in bench.faults or vpn not in bench.pages
            dut.mmu_rsp_id.value = walk_id
            dut.mmu_rsp_ppn.value = 0 if fault else bench.pages[vpn]
            dut.mmu_rsp_page_size.value = 0
            dut.mmu_rsp_fault.value = int(fault)
        await ReadOnly()
        if int(dut.mmu_req_valid.value):
            pending.append((int(dut.mmu_req_id.value), int(dut.mmu_req_vpn.value), bench.cycle + latency))


@cocotb.test()
async def miss_latency(dut):
    """With the micro-TLB hitting, a fill's AR is on the bus within 6 cycles of its allocation, the
    architecture's budget for the path from the tag lookup to the AR."""
    bench = Bench(dut, seed=38)
    await bench.start()
    dut.use_tlb.value = 1
    cocotb.start_soon(mmu_model(bench))
    vpn = 0x0ABC0DE12
    bench.map_page(vpn, 0x0246801)
    bench.allocate(0, vpn << 5)
    await bench.settle()
    latencies = []
    ready_latencies = []
    for slot in range(1, 17):
        ars = len(bench.ar_log)
        bench.allocate(slot, (vpn << 5) | slot)
        await bench.settle()
        alloc_cycle = bench.alloc_log[-1][0]
        (ar_cycle, arid, _, _), = bench.ar_log[ars:]
        latencies.append(ar_cycle - alloc_cycle)
        last_beat = max(c for c, i, last in bench.beat_log if i == arid and last)
        ready = [c for c, s, state, _ in bench.updates if s == slot and state == LINE_READY]
        ready_latencies.append(ready[-1] - last_beat)
    dut._log.info("cycles from allocation to ARVALID with a TLB hit: %s", latencies)
    dut._log.info("cycles from the last R beat to the READY update: %s", ready_latencies)
    bench.check()
    assert max(latencies) <= 6, latencies


# Cycles from an allocation to the ERROR update of its line: miss_progress.sby proves that an entry
# frees within 7,647 cycles of its allocation for a micro-TLB that answers within 3 cycles and a
# memory that returns each beat within 3. Of that, 3,102 cycles allow for a refetch PENDING taking
# a cycle from every close ahead. This case sends no refetch, so it holds the bound without that
# term, 4,545 cycles, and the update leaves its register a cycle after the close.
LIVE_BOUND = 4546


@cocotb.test()
async def close_starvation(dut):
    """With an allocation offered in every cycle and every translation faulting the cycle after its
    request, entries that fault again at once cannot hold off an older entry's close: every line is
    set to ERROR with the translation flag, and its entry freed, within the proof's bound."""
    bench = Bench(dut, seed=39)
    await bench.start()
    bench.tlb_latency = (1, 1)
    vpn = 0x0F00D1234
    bench.faults.add(vpn)
    offered = 0
    next_slot = 0
    for _ in range(4000):
        # Keep the allocation port busy: one line waits behind the one on the port
        while len(bench.alloc_queue) < 2:
            while next_slot in bench.busy_slots():
                next_slot = (next_slot + 1) % 256
            bench.allocate(next_slot, (vpn << 5) | (offered & 31))
            next_slot = (next_slot + 1) % 256
            offered += 1
        await RisingEdge(dut.clk)
    bench.alloc_queue.clear()
    await bench.settle()

    starts = {}
    latencies = []
    for cycle, slot in bench.alloc_log:
        starts.setdefault(slot, []).append(cycle)
    for cycle, slot, state, xlate in bench.updates:
        assert (state, xlate) == (LINE_ERROR, 1), (cycle, slot, state, xlate)
        latencies.append(cycle - starts[slot].pop(0))
    assert len(latencies) == len(bench.alloc_log) > 4 * 128, (len(latencies), len(bench.alloc_log))
    dut._log.info("cycles from allocation to the ERROR update: %d to %d", min(latencies),
                  max(latencies))
    assert max(latencies) <= LIVE_BOUND, max(latencies)
    assert not [a for a in bench.ar_log if a[1] < 0x80]
    assert bench.events == {CNT_BUS_ERROR: 0, CNT_REFETCH: 0, CNT_META_ERROR: 0}, bench.events

    # Every entry is free again: 128 slow lines are taken back to back
    bench.tlb_latency = (400, 400)
    stalls = bench.alloc_stalls
    for slot in range(128):
        bench.allocate(slot, (vpn << 5) | (slot & 31))
    await bench.settle()
    assert bench.alloc_stalls == stalls, bench.alloc_stalls - stalls
    bench.check()


@cocotb.test()
async def bus_close_order(dut):
    """LINE_BUS records leave in the order in which the failing bursts' last beats arrived, also when
    those beats come on consecutive cycles, the fault port stalls so that many closes wait,
    translation faults close other entries in between, and refetches end with bus errors among
    them."""
    bench = Bench(dut, seed=40)
    await bench.start()
    rng = random.Random(40)
    lines = random_lines(bench, rng, 200, pages=8, fault_pages=3)
    refetched = [line for line in lines if bench.translate(line[1]) is not None][:4]
    for slot, line_va in refetched:
        bench.allocate(slot, line_va)
    await bench.settle()
    for slot, line_va in refetched:
        bench.bus_errors[bench.translate(line_va)] = (1, RESP_SLVERR)
    rest = [line for line in lines if line not in refetched]
    for _, line_va in rest:
        pa_line = bench.translate(line_va)
        if pa_line is not None and rng.random() < 0.6:
            bench.bus_errors[pa_line] = (rng.randrange(2), rng.choice((RESP_SLVERR, RESP_DECERR)))
    bench.axi_latency = (2, 24)
    bench.fault_ready_chance = 0.15
    peak = 0

    async def watch_queue():
        nonlocal peak
        while True:
            await RisingEdge(dut.clk)
            peak = max(peak, int(dut.u_miss.u_unit.u_close.queue_count.value))

    cocotb.start_soon(watch_queue())
    cocotb.start_soon(stream(bench, rng, rest))
    for slot, line_va in refetched:
        for _ in range(rng.randint(20, 60)):
            await RisingEdge(dut.clk)
        bench.store[slot] = [None, None]
        bench.refetch(slot, line_va)
    await bench.settle()

    refetch_fails = [a for a in bench.ar_log if a[1] == ARID_REFETCH]
    assert len(refetch_fails) == len(refetched)
    bus_records = [address for kind, _, address in bench.records if kind == FAULT_LINE_BUS]
    dut._log.info("%d LINE_BUS records, at most %d bus closes queued", len(bus_records), peak)
    assert bus_records == [line_va << 7 for line_va in bench.failed_order], (
        "LINE_BUS records out of the order of the last beats")
    cycles = bench.failed_cycles
    assert any(b - a == 1 for a, b in zip(cycles, cycles[1:])), "no two failing bursts ended on consecutive cycles"
    assert peak >= 8, peak
    assert any(u[3] == 1 for u in bench.updates), "no translation fault closed an entry"
    bench.check()


@cocotb.test()
async def idle_flag(dut):
    """The idle flag drops in the cycle after an allocation is taken, stays low until the line's
    last update has gone out and, after a bus error, until its record is taken, and then rises."""
    bench = Bench(dut, seed=41)
    await bench.start()
    rng = random.Random(41)
    lines = random_lines(bench, rng, 2)
    for _ in range(5):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.miss_idle.value) == 1, "idle flag low after reset with nothing allocated"

    # A good fill: low from the cycle after the allocation until a cycle after READY
    bench.axi_latency = (60, 60)
    bench.allocate(*lines[0])
    while not bench.alloc_log:
        await RisingEdge(dut.clk)
    taken = bench.alloc_log[-1][0]
    while not bench.updates:
        await RisingEdge(dut.clk)
    ready = bench.updates[-1][0]
    for _ in range(3):
        await RisingEdge(dut.clk)
    seen = [cycle for cycle in bench.idle_cycles if taken < cycle <= ready]
    assert not seen, f"idle flag high at cycles {seen} between allocation and READY"
    assert ready + 1 in bench.idle_cycles, f"idle flag not up the cycle after READY at {ready}"

    # A bus error: the line is ERROR at once, and the flag waits for the record
    bench.fault_ready_chance = 0.0
    bench.bus_errors[bench.translate(lines[1][1])] = (1, RESP_SLVERR)
    bench.allocate(*lines[1])
    while len(bench.updates) < 2:
        await RisingEdge(dut.clk)
    error = bench.updates[-1][0]
    for _ in range(50):
        await RisingEdge(dut.clk)
    seen = [cycle for cycle in bench.idle_cycles if cycle > error]
    assert not seen, f"idle flag high at cycles {seen} with the LINE_BUS record not taken"
    bench.fault_ready_chance = 1.0
    await bench.settle()
    assert len(bench.records) == 1
    bench.check()
