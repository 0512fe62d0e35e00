"""Cycle driver, miss-side models and scoreboard for the texel cache bench.

Everything runs in one coroutine. On each falling clock edge it drives the
inputs for the next rising edge, then reads the settled outputs and notes which
handshakes complete on that edge. The miss side is either a Python model of the
miss table, which accepts allocations, returns each line's two fill beats after
a latency (in any order), sets the line READY or ERROR and serves refetches one
at a time, or the miss table itself in front of a Python translation and AXI
read responder. Expected passes come from the line contents the bench chose and
from the status rules of the specification, never from the design.

A case fails at its first mismatch, and also when WATCHDOG_CYCLES cycles pass with
work queued and no progress (a sub-pass taken, a pass, record, allocation, refetch,
fill beat, state update, walk or AXI beat).
"""

import random
from collections import deque

from cocotb.triggers import FallingEdge, ReadOnly

import cache_types as ct

LINE_BYTES = 128
BEAT_BYTES = 64
BANK_BYTES = 16
# Longer than the tag stage's locked-set wait (1,024 cycles) plus a FIFO drain
WATCHDOG_CYCLES = 3000


def line_bytes(line_va):
    rng = random.Random(line_va * 7919 + 17)
    return bytes(rng.getrandbits(8) for _ in range(LINE_BYTES))


def bank_row(line_va, bank):
    data = line_bytes(line_va)
    return int.from_bytes(data[BANK_BYTES * bank:BANK_BYTES * (bank + 1)], "little")


def merge_status(first, second):
    for status in (ct.STATUS_XLATE_FAULT, ct.STATUS_BUS_ERROR, ct.STATUS_DATA_ERROR,
                   ct.STATUS_DESC_ERROR):
        if status in (first, second):
            return status
    return ct.STATUS_OK


class MissModel:
    """Miss table seen through the line interface."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.latency = (8, 40)
        self.alloc_rate = 1.0
        self.capacity = 128
        self.hold = False
        self.reverse = False
        self.bus_vas = set()
        self.xlate_vas = set()
        self.data_vas = set()
        # Lines whose tag parity the test made bad; a bus error on them names no address
        self.bad_tag_vas = set()
        self.corrupt_refetches = 0
        self.corrupt_bank = 0
        self.jobs = []
        self.sequence = 0
        self.allocs = []
        self.refetches = []
        self.refetch_va_bad = []
        self.slot_va = {}
        self.refetch_busy = False

    def alloc_ready(self):
        fills = sum(1 for job in self.jobs if not job["refetch"])
        return fills < self.capacity

    def alloc_spare(self):
        # Like the miss table, promise a second entry only when it exists; the rate
        # holds back some back-to-back allocations
        fills = sum(1 for job in self.jobs if not job["refetch"])
        return fills + 1 < self.capacity and self.rng.random() < self.alloc_rate

    def idle(self):
        # Registered in the miss table: an allocation or refetch taken on the last edge is
        # already a job here, and a job ends with the update driven in its last cycle
        return not self.jobs

    def on_alloc(self, cycle, slot, line_va):
        self.allocs.append((cycle, slot, line_va))
        self.slot_va[slot] = line_va
        self.sequence += 1
        self.jobs.append({"slot": slot, "va": line_va, "refetch": False, "step": "beat0",
                          "due": cycle + self.rng.randint(*self.latency),
                          "sequence": self.sequence})

    def on_refetch(self, cycle, slot, line_va, va_bad=0):
        self.refetches.append((cycle, slot, line_va))
        self.refetch_va_bad.append(va_bad)
        if va_bad:
            # The miss table reads the address recorded for the slot, not the VA it was given
            line_va = self.slot_va[slot]
        self.refetch_busy = True
        self.sequence += 1
        self.jobs.append({"slot": slot, "va": line_va, "refetch": True, "step": "pending",
                          "due": cycle + 3, "sequence": self.sequence})

    def step(self, cycle):
        """One fill beat and one state update at most; returns what to drive."""
        due = [job for job in self.jobs
               if job["due"] <= cycle and not (self.hold and job["step"] != "pending")]
        if not due:
            return None
        if self.reverse:
            job = max(due, key=lambda item: item["sequence"])
        else:
            job = min(due, key=lambda item: (item["due"], item["sequence"]))
        drive = {"slot": job["slot"]}
        kind = "ok"
        if job["va"] in self.xlate_vas:
            kind = "xlate"
        elif job["va"] in self.bus_vas:
            kind = "bus"
        elif job["va"] in self.data_vas and not job["refetch"]:
            kind = "data"
        if job["step"] == "pending":
            drive["update"] = (ct.LINE_PENDING, 0)
            job["step"] = "beat0"
            job["due"] = cycle + self.rng.randint(*self.latency)
        elif job["step"] == "ready":
            drive["update"] = (ct.LINE_READY, 0)
            self.finish(job)
        elif kind == "xlate":
            drive["update"] = (ct.LINE_ERROR, 1)
            self.finish(job)
        elif kind == "bus":
            drive["update"] = (ct.LINE_ERROR, 0)
            self.finish(job)
        elif kind == "data":
            drive["update"] = (ct.LINE_ERROR, 0, 1)
            self.finish(job)
        elif job["step"] == "beat0":
            drive["fill"] = (0, job["va"])
            job["step"] = "beat1"
            job["due"] = cycle + 1
        else:
            drive["fill"] = (1, job["va"])
            if job["refetch"] and self.corrupt_refetches > 0:
                self.corrupt_refetches -= 1
                drive["corrupt"] = True
            # Like the miss table's output register, READY follows the last beat by a cycle
            job["step"] = "ready"
            job["due"] = cycle + 1
        return drive

    def finish(self, job):
        self.jobs.remove(job)
        if job["refetch"]:
            self.refetch_busy = False


class MemoryModel:
    """Translation and AXI read responder behind the real miss table."""

    PAGE_LINES = 32

    def __init__(self, rng):
        self.rng = rng
        self.latency = (10, 60)
        self.walk_latency = (2, 12)
        self.hold = False
        self.ppn_of = {}
        self.vpn_of = {}
        self.walks = []
        self.bursts = []
        self.beat = None
        self.last_beat_cycle = None

    def ppn(self, vpn):
        if vpn not in self.ppn_of:
            self.ppn_of[vpn] = len(self.ppn_of) + 1
            self.vpn_of[self.ppn_of[vpn]] = vpn
        return self.ppn_of[vpn]

    def line_of(self, address):
        vpn = self.vpn_of[address >> 12]
        return vpn * self.PAGE_LINES + ((address >> 7) & (self.PAGE_LINES - 1))

    def busy(self):
        return bool(self.walks or self.bursts)


class CacheBench:
    def __init__(self, dut, seed=1, real_miss=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.real_miss = real_miss
        self.memory = MemoryModel(random.Random(seed + 2))
        self.miss = MissModel(self, random.Random(seed + 1))
        self.subs = deque()
        self.expected = deque()
        self.passes = []
        self.faults = []
        self.cycle = 0
        self.pass_rate = 1.0
        self.corner_rate = 0.1
        self.pass_ready = False
        self.miss_faults = 0
        self.primed = False
        self.sub_driven = False
        self.alloc_ready = False
        self.refetch_ready = False
        self.sub_stalled = 0
        self.errors = [0] * 14
        self.perf = [0] * 5
        self.mismatches = []
        self.pending_flips = []
        self.next_quad = 0
        self.sent = 0
        self.progress = 0
        self.inval_pending = False
        self.inval_done = 0
        self.issues = []

    # Stimulus

    def quad_id(self):
        number = self.next_quad
        self.next_quad += 1
        return {"tag": {"slot": number % 32, "beat": (number // 32) % 8},
                "warp_id": number % 64, "lane_mask": 0xF, "desc_index": (number * 40503 + 7) & 0xFFFF}

    def make_info(self, quad):
        info = ct.blank(ct.PASS_INFO)
        info["id"] = quad
        info["desc_entry"] = self.rng.randrange(64)
        info["samp_entry"] = self.rng.randrange(64)
        info["format"] = 0
        for lane in range(4):
            info["weight"][lane]["active"] = 1
            info["weight"][lane]["alpha"] = self.rng.randrange(256)
        return info

    def make_sub(self, info, lines, texels, first, last, last_pass):
        """A sub-pass whose texels (indices in texels) use the lines {bank: va}."""
        sub = ct.blank(ct.SUBPASS)
        sub["mark"] = {"first_sub": int(first), "last_sub": int(last),
                       "last_pass": int(last_pass), "null_pass": 0}
        sub["info"] = info
        for bank, line_va in lines.items():
            sub["line_valid"] |= 1 << bank
            sub["line_va"][bank] = line_va
        owners = {}
        data_banks = list(range(8))
        self.rng.shuffle(data_banks)
        line_list = sorted(lines)
        for index, data_bank in enumerate(data_banks):
            if line_list and index < 2 * len(line_list):
                owners[data_bank] = line_list[index % len(line_list)]
        for texel in texels:
            ref = ct.blank(ct.TEXEL_REF)
            ref["valid"] = 1
            if not owners or self.rng.random() < 0.1:
                ref["border"] = 1
            elif self.rng.random() < self.corner_rate:
                # A cube corner texel carries no line and a zero bank, as addressing sends it
                ref["corner"] = 1
            else:
                data_bank = self.rng.choice(sorted(owners))
                ref["bank"] = data_bank
                ref["line"] = owners[data_bank]
                ref["word"] = self.rng.randrange(2)
                ref["half"] = self.rng.randrange(2)
            sub["texel"][texel] = ref
        return sub

    def add_pass(self, quad, sub_lines, last_pass, info=None):
        """Queue one pass made of sub-passes, one {bank: va} per sub-pass."""
        info = info or self.make_info(quad)
        order = list(range(16))
        self.rng.shuffle(order)
        count = len(sub_lines)
        shares = [order[index::count] for index in range(count)]
        subs = []
        for index, lines in enumerate(sub_lines):
            used = [texel for texel in shares[index] if self.rng.random() < 0.8]
            subs.append(self.make_sub(info, lines, used, index == 0, index == count - 1,
                                      last_pass))
        for sub in subs:
            self.subs.append(sub)
        self.expected.append(("pass", subs))
        return subs

    def add_null(self, quad, status=ct.STATUS_DESC_ERROR):
        info = ct.blank(ct.PASS_INFO)
        info["id"] = quad
        info["status"] = status
        sub = ct.blank(ct.SUBPASS)
        sub["mark"] = {"first_sub": 1, "last_sub": 1, "last_pass": 1, "null_pass": 1}
        sub["info"] = info
        self.subs.append(sub)
        self.expected.append(("pass", [sub]))

    def add_quad(self, passes):
        """passes: list of passes, each a list of {bank: va} per sub-pass."""
        quad = self.quad_id()
        info = self.make_info(quad)
        out = []
        for index, sub_lines in enumerate(passes):
            out.append(self.add_pass(quad, sub_lines, index == len(passes) - 1, info))
        return quad, out

    def expect_error_quad(self, quad_subs, status=ct.STATUS_DATA_ERROR, xlate_va=None):
        """Replace the quad's expected passes from the failing one on by one pass without data.

        Its status is DATA_ERROR unless a line of those passes has a translation fault (give
        status and the first faulting line's xlate_va) or a bus error (give status).
        """
        first = quad_subs[0][0]
        quad = first["info"]["id"]
        kept = deque()
        replaced = False
        while self.expected:
            kind, subs = self.expected.popleft()
            if kind == "pass" and subs[0]["info"]["id"] == quad and any(
                    subs is item for item in quad_subs):
                if not replaced:
                    kept.append(("error", (subs[-1], status, xlate_va)))
                    replaced = True
                continue
            kept.append((kind, subs))
        self.expected = kept

    # Reference

    def expected_pass(self, subs):
        last = subs[-1]
        out = ct.blank(ct.PASS_RAW)
        out["mark"] = dict(last["mark"])
        out["mark"]["first_sub"] = 1
        out["info"] = {key: value for key, value in last["info"].items()}
        status = ct.STATUS_OK
        xlate_rank = None
        bus_rank = None
        bus_va = 0
        check_raw = {}
        for sub in subs:
            status = merge_status(status, sub["info"]["status"])
            for texel in range(16):
                ref = sub["texel"][texel]
                if ref["valid"]:
                    out["texel"][texel] = ref
                    if not ref["border"] and not ref["corner"]:
                        check_raw[texel] = bank_row(sub["line_va"][ref["line"]], ref["bank"])
            for bank in range(4):
                if not (sub["line_valid"] >> bank) & 1:
                    continue
                line_va = sub["line_va"][bank]
                rank = min([texel for texel in range(16)
                            if sub["texel"][texel]["valid"] and not sub["texel"][texel]["border"]
                            and not sub["texel"][texel]["corner"]
                            and sub["texel"][texel]["line"] == bank] + [16])
                if line_va in self.miss.xlate_vas:
                    status = merge_status(status, ct.STATUS_XLATE_FAULT)
                    if xlate_rank is None or rank < xlate_rank:
                        xlate_rank = rank
                        out["xlate_fault"] = 1
                        out["fault_va"] = line_va << 7
                elif line_va in self.miss.bus_vas:
                    status = merge_status(status, ct.STATUS_BUS_ERROR)
                    if bus_rank is None or rank < bus_rank:
                        bus_rank = rank
                        bus_va = 0 if line_va in self.miss.bad_tag_vas else line_va << 7
                elif line_va in self.miss.data_vas:
                    status = merge_status(status, ct.STATUS_DATA_ERROR)
        out["info"]["status"] = status
        # Without a translation fault the pass carries the first bus-error line, or zero
        if not out["xlate_fault"]:
            out["fault_va"] = bus_va
        return out, check_raw

    def check_pass(self, got):
        before = len(self.mismatches)
        self.compare_pass(got)
        if len(self.mismatches) > before:
            raise AssertionError("mismatch at cycle %d: %s" % (self.cycle, self.mismatches[before]))

    def compare_pass(self, got):
        if not self.expected:
            self.mismatches.append(("unexpected pass", got["info"]["id"]))
            return
        kind, subs = self.expected.popleft()
        if kind == "error":
            last, status, xlate_va = subs
            want = ct.blank(ct.PASS_RAW)
            want["mark"] = {"first_sub": 1, "last_sub": 1, "last_pass": 1, "null_pass": 1}
            want["info"]["id"] = last["info"]["id"]
            want["info"]["desc_entry"] = last["info"]["desc_entry"]
            want["info"]["samp_entry"] = last["info"]["samp_entry"]
            want["info"]["status"] = status
            want["xlate_fault"] = int(xlate_va is not None)
            for field in ("mark", "info", "xlate_fault", "texel"):
                if got[field] != want[field]:
                    self.mismatches.append(("error pass " + field, got[field], want[field]))
            if xlate_va is not None and got["fault_va"] != xlate_va << 7:
                self.mismatches.append(("error pass fault_va", hex(got["fault_va"]), hex(xlate_va << 7)))
            return
        want, check_raw = self.expected_pass(subs)
        for field in ("mark", "info", "xlate_fault", "texel"):
            if got[field] != want[field]:
                self.mismatches.append((field, got["info"]["id"], got[field], want[field]))
        if got["fault_va"] != want["fault_va"]:
            self.mismatches.append(("fault_va", hex(got["fault_va"]), hex(want["fault_va"])))
        if want["info"]["status"] == ct.STATUS_OK:
            for texel, row in check_raw.items():
                if got["raw"][texel] != row:
                    self.mismatches.append(("raw", got["info"]["id"], texel,
                                            hex(got["raw"][texel]), hex(row)))

    # Error injection

    def flip_data(self, slot, bank, bits):
        # A row that still waits in its bank's fill register is flipped there, so that both the
        # RAM and a read that takes the fill register see the error
        store = self.dut.u_data.u_store.g_bank[bank].u_bank
        if int(store.write_q.value) and int(store.row_q.value) == slot:
            handle = store.code_q
        else:
            handle = store.u_ram.mem[slot]
        value = int(handle.value)
        for bit in bits:
            value ^= 1 << bit
        handle.value = value

    def flip_fifo_payload(self, address, bits):
        handle = self.dut.u_fpfifo.u_payload_ram.mem[address]
        value = int(handle.value)
        for bit in bits:
            value ^= 1 << bit
        handle.value = value

    def flip_tag(self, slot, bit):
        bank = slot >> 6
        handle = self.dut.u_tag.g_bank[bank].u_bank.tag_q[slot & 63]
        handle.value = int(handle.value) ^ (1 << bit)

    def flip_state_parity(self, slot):
        handle = self.dut.u_tag.g_bank[slot >> 6].u_bank.state_parity_q
        handle.value = int(handle.value) ^ (1 << (slot & 63))

    def flip_count(self, slot, bits):
        handle = self.dut.u_tag.g_bank[slot >> 6].u_bank.count_code_q[slot & 63]
        value = int(handle.value)
        for bit in bits:
            value ^= 1 << bit
        handle.value = value

    def flip_fifo_side(self, address, bits):
        handle = self.dut.u_fpfifo.u_side_ram.mem[address]
        value = int(handle.value)
        for bit in bits:
            value ^= 1 << bit
        handle.value = value

    def slot_of(self, line_va):
        for _, slot, va in reversed(self.miss.allocs):
            if va == line_va:
                return slot
        raise KeyError(hex(line_va))

    # Cycle loop

    def reset_inputs(self):
        dut = self.dut
        dut.sub_valid.value = 0
        dut.sub_data.value = 0
        dut.pass_ready.value = 0
        dut.fault_ready.value = 0
        dut.alloc_ready.value = 0
        dut.alloc_spare.value = 0
        dut.miss_idle.value = 0
        dut.update_valid.value = 0
        dut.update_slot.value = 0
        dut.update_state.value = 0
        dut.update_xlate.value = 0
        dut.update_data_error.value = 0
        dut.refetch_ready.value = 0
        dut.fill_valid.value = 0
        dut.fill_slot.value = 0
        dut.fill_half.value = 0
        dut.fill_data.value = 0
        dut.texel_inval_pending.value = 0
        dut.use_miss.value = int(self.real_miss)
        dut.xlate_req_ready.value = 0
        dut.xlate_rsp_valid.value = 0
        dut.xlate_rsp_id.value = 0
        dut.xlate_rsp_ppn.value = 0
        dut.xlate_rsp_fault.value = 0
        dut.m_axi_arready.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_rid.value = 0
        dut.m_axi_rdata.value = 0
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = 0

    async def run(self, cycles=None, limit=200000):
        """Run for a number of cycles, or until every queued pass came out.

        The call returns just after the inputs of a cycle were driven, so the test
        can still change inputs or inject errors before that cycle's edge.
        """
        dut = self.dut
        spent = 0
        if self.primed:
            await ReadOnly()
            self.sample()
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            spent += 1
            self.drive()
            self.primed = True
            if cycles is not None and spent >= cycles:
                return
            if cycles is None and self.done():
                return
            if spent > limit:
                raise AssertionError("bench timed out with %d passes expected" % len(self.expected))
            if self.done():
                self.progress = self.cycle
            elif self.cycle - self.progress > WATCHDOG_CYCLES:
                raise AssertionError("no progress for %d cycles with %d passes expected"
                                     % (WATCHDOG_CYCLES, len(self.expected)))
            await ReadOnly()
            self.sample()

    def done(self):
        return (not self.subs and not self.expected and not self.miss.jobs
                and not self.memory.busy())

    def drive(self):
        dut = self.dut
        cycle = self.cycle
        self.sub_driven = bool(self.subs)
        dut.sub_valid.value = int(self.sub_driven)
        if self.sub_driven:
            dut.sub_data.value = ct.pack(ct.SUBPASS, self.subs[0])
        self.pass_ready = self.rng.random() < self.pass_rate
        dut.pass_ready.value = int(self.pass_ready)
        dut.fault_ready.value = 1
        self.alloc_ready = self.miss.alloc_ready()
        dut.alloc_ready.value = int(self.alloc_ready)
        dut.alloc_spare.value = int(self.miss.alloc_spare())
        dut.miss_idle.value = int(self.miss.idle())
        self.refetch_ready = not self.miss.refetch_busy
        dut.refetch_ready.value = int(self.refetch_ready)
        dut.texel_inval_pending.value = int(self.inval_pending)

        for flip in [item for item in self.pending_flips if item[0] <= cycle]:
            self.pending_flips.remove(flip)
            self.flip_data(*flip[1:])

        if self.real_miss:
            self.drive_memory()
            return

        drive = self.miss.step(cycle)
        dut.fill_valid.value = 0
        dut.update_valid.value = 0
        if drive is not None:
            self.progress = cycle
            slot = drive["slot"]
            if "fill" in drive:
                half, line_va = drive["fill"]
                data = line_bytes(line_va)[BEAT_BYTES * half:BEAT_BYTES * (half + 1)]
                dut.fill_valid.value = 1
                dut.fill_slot.value = slot
                dut.fill_half.value = half
                dut.fill_data.value = int.from_bytes(data, "little")
            if "update" in drive:
                state, xlate, data_error = (drive["update"] + (0,))[:3]
                dut.update_valid.value = 1
                dut.update_slot.value = slot
                dut.update_state.value = state
                dut.update_xlate.value = xlate
                dut.update_data_error.value = data_error
            if drive.get("corrupt"):
                # Land after the fill write, before the head can read the row
                self.pending_flips.append((cycle + 1, slot, self.miss.corrupt_bank, [3, 40]))

    def drive_memory(self):
        dut = self.dut
        memory = self.memory
        cycle = self.cycle
        dut.xlate_req_ready.value = 1
        dut.xlate_rsp_valid.value = 0
        due = [walk for walk in memory.walks if walk[0] <= cycle]
        if due:
            walk = self.rng.choice(due)
            memory.walks.remove(walk)
            _, walk_id, vpn = walk
            faults = any(line_va // memory.PAGE_LINES == vpn for line_va in self.miss.xlate_vas)
            dut.xlate_rsp_valid.value = 1
            dut.xlate_rsp_id.value = walk_id
            dut.xlate_rsp_ppn.value = memory.ppn(vpn)
            dut.xlate_rsp_fault.value = int(faults)
        dut.m_axi_arready.value = int(self.rng.random() < 0.9)
        dut.m_axi_rvalid.value = 0
        memory.beat = None
        due = [burst for burst in memory.bursts if burst["due"] <= cycle and not memory.hold]
        if due:
            burst = self.rng.choice(due)
            memory.beat = burst
            data = line_bytes(burst["va"])[BEAT_BYTES * burst["beat"]:BEAT_BYTES * (burst["beat"] + 1)]
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = burst["id"]
            dut.m_axi_rdata.value = int.from_bytes(data, "little")
            dut.m_axi_rresp.value = 2 if burst["va"] in self.miss.bus_vas else 0
            dut.m_axi_rlast.value = int(burst["beat"] == 1)

    def sample_memory(self):
        dut = self.dut
        memory = self.memory
        cycle = self.cycle
        mask = (1 << ct.EVENT_W) - 1
        miss_err = int(dut.miss_err.value)
        for index in range(ct.ERR_COUNTERS):
            self.errors[index] += (miss_err >> (index * ct.EVENT_W)) & mask
        if int(dut.xlate_req_valid.value) or int(dut.m_axi_arvalid.value) or memory.beat is not None:
            self.progress = cycle
        if int(dut.xlate_req_valid.value):
            memory.walks.append((cycle + self.rng.randint(*memory.walk_latency),
                                 int(dut.xlate_req_id.value), int(dut.xlate_req_vpn.value)))
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            address = int(dut.m_axi_araddr.value)
            assert int(dut.m_axi_arlen.value) == 1 and int(dut.m_axi_arsize.value) == 6
            assert address % LINE_BYTES == 0
            memory.bursts.append({"id": int(dut.m_axi_arid.value), "va": memory.line_of(address),
                                  "beat": 0, "due": cycle + self.rng.randint(*memory.latency)})
        burst = memory.beat
        if burst is not None and int(dut.m_axi_rready.value):
            if burst["beat"] == 1:
                memory.last_beat_cycle = cycle
                memory.bursts.remove(burst)
                if burst["id"] == 0x80 and self.miss.corrupt_refetches > 0:
                    # The miss table writes the beat one clock after taking it
                    self.miss.corrupt_refetches -= 1
                    slot = self.miss.refetches[-1][1]
                    self.pending_flips.append((cycle + 2, slot, self.miss.corrupt_bank, [3, 40]))
            else:
                burst["beat"] = 1
        if int(dut.miss_fault_valid.value):
            self.miss_faults += 1

    def sample(self):
        dut = self.dut
        cycle = self.cycle

        # Events of this cycle
        mask = (1 << ct.EVENT_W) - 1
        tag_err = int(dut.tag_err.value)
        data_err = int(dut.data_err.value)
        perf = int(dut.tag_perf.value)
        for index in range(ct.ERR_COUNTERS):
            shift = index * ct.EVENT_W
            self.errors[index] += ((tag_err >> shift) & mask) + ((data_err >> shift) & mask)
        for index in range(ct.PERF_COUNTERS):
            self.perf[index] += (perf >> (index * ct.EVENT_W)) & mask
        if int(dut.texel_inval_done.value):
            # REG drops the request in the cycle after the answer
            self.inval_done += 1
            self.inval_pending = False
            self.progress = cycle
        if int(dut.u_data.issue.value):
            self.issues.append(cycle)

        # Transfers on the coming edge
        if self.sub_driven:
            if int(dut.sub_ready.value):
                self.subs.popleft()
                self.sent += 1
                self.progress = cycle
            else:
                self.sub_stalled += 1
        if int(dut.alloc_accept.value) or int(dut.refetch_accept.value):
            self.progress = cycle
        if int(dut.fault_valid.value):
            self.faults.append(ct.unpack(ct.FAULT_REC, int(dut.fault_data.value)))
            self.progress = cycle
        if self.pass_ready and int(dut.pass_valid.value):
            self.progress = cycle
            self.passes.append(ct.unpack(ct.PASS_RAW, int(dut.pass_data.value)))
            self.check_pass(self.passes[-1])
        if int(dut.alloc_accept.value):
            slot, line_va = int(dut.alloc_slot.value), int(dut.alloc_line_va.value)
            if self.real_miss:
                self.miss.allocs.append((cycle, slot, line_va))
            else:
                self.miss.on_alloc(cycle, slot, line_va)
        if int(dut.refetch_accept.value):
            slot, line_va = int(dut.refetch_slot.value), int(dut.refetch_line_va.value)
            va_bad = int(dut.refetch_va_bad.value)
            if self.real_miss:
                self.miss.refetches.append((cycle, slot, line_va))
                self.miss.refetch_va_bad.append(va_bad)
            else:
                self.miss.on_refetch(cycle, slot, line_va, va_bad)
        if self.real_miss:
            self.sample_memory()

    async def invalidate(self, limit=20000):
        """Drives the invalidate as REG does: the request is held until the tag stage answers.
        Returns the cycles taken."""
        start, done = self.cycle, self.inval_done
        self.inval_pending = True
        while self.inval_done == done:
            await self.run(cycles=1)
            assert self.cycle - start < limit, "the invalidate was never answered"
        assert not self.inval_pending
        return self.cycle - start

    def ref_counts(self):
        counts = {}
        for bank in range(4):
            array = self.dut.u_tag.g_bank[bank].u_bank.count_code_q
            for index in range(64):
                value = int(array[index].value) & 0x3FF
                if value:
                    counts[(bank << 6) | index] = value
        return counts
