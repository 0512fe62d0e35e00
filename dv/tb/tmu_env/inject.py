"""Error injection into the RAM simulation models and parity flops of the TMU."""
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from model.sample import SAMPLE_LOD

from .coverage import inject_hook

BANKS = 8
SLOTS = 256
WORD_BITS = 72
DATA_BITS = 64
LINES_PER_TAG_BANK = 64
PPN_BITS = 28

# Error counters
CNT_DATA_SBE = 0
CNT_DATA_DBE = 1
CNT_TAG_PARITY = 2
CNT_STATE_PARITY = 3
CNT_TLB_PARITY = 4
CNT_DESC_PARITY = 5
CNT_FIFO_DBE = 6
CNT_REQ_DBE = 7
CNT_REFETCH = 12
CNT_META_ERROR = 13
REFETCH_ID = 0x80
RECOVERY_LIMIT = 600
# cycles from detection to the refetch AR handshake, with the refetch entry free and ARREADY high
REFETCH_AR_LATENCY = 5
ALL_WORDS = dict(banks=range(BANKS), words=(0, 1))
# the common conditions of the specification's performance targets
TIMING = dict(latency=256, jitter=0, interleave=False, arready_chance=1.0, walk_latency=32, walk_jitter=0,
              mmu_ready_chance=1.0, pause_chance=0.0, buffer_depth=64, credit_chance=1.0, watchdog_cycles=6000)


def texel_quad(desc, x, y, mask=0xF):
    """Every lane at the centre of texel (x, y) of level 0."""
    s = [(x + 0.5) / desc.width] * 4
    t = [(y + 0.5) / desc.height] * 4
    return dict(op=SAMPLE_LOD, s=s, t=t, mask=mask)


def spread_quad(desc, x, y):
    """Four lanes on the four texels of one 2x2 block, all in one line."""
    s = [(x + 0.5 + dx) / desc.width for dx in (0, 1, 0, 1)]
    t = [(y + 0.5 + dy) / desc.height for dy in (0, 0, 1, 1)]
    return dict(op=SAMPLE_LOD, s=s, t=t)


class Line:
    """One 128-byte texture line: its VA, PA and bytes in the L2 model."""

    def __init__(self, env, beat):
        lines = env.model.predict(beat).lines
        assert len(lines) == 1, f"quad reads {len(lines)} lines"
        self.va = lines[0]
        self.pa = env.mmu.translate(self.va)
        self.data = bytes(env.memory.read(self.pa, 128))


async def counters(env, *indices):
    return [await env.read(0x200 + 4 * n) for n in indices]


async def clear_counters(env, *indices):
    for n in indices:
        await env.write(0x200 + 4 * n, 0)


def warp_latency(beats):
    """Cycles from the acceptance of beat 0 to the last result, both counted."""
    first = beats[0].accepted_cycle + 1
    last = max(beat.result.cycle for beat in beats)
    return last - first + 1


async def run_warp(env, beats, limit=20000):
    env.send_warp(beats)
    await env.wait_done(limit)
    return warp_latency(beats)


def handle_int(handle):
    # int() of a 144-bit word is about ten times faster than is_resolvable, which builds every bit
    try:
        return int(handle.value)
    except ValueError:
        return None


def flip(handle, bits, kind=None):
    """Inverts the given bit positions of a RAM word or flop and returns the old value.

    kind names the injected error for the coverage collector. Flips of one handle in one
    time step are composed, so two lines of one parity vector can be flipped together.
    """
    return STEP_WRITES.flip(handle, bits, kind)


class StepWrites:
    """The values written to RAM words in the current time step.

    cocotb holds a write back until the end of the time step and keeps only the last
    write per handle, while a read still returns the old value. Two read-modify-write
    flips of one word in one step (word 0 and word 1 of a bank row, or taking one
    error out and putting another in) would then keep only the second, so every flip
    starts from the value written earlier in the same step, and the write that takes
    effect carries them all.
    """

    def __init__(self):
        self.step = None
        self.values = {}

    def value(self, handle):
        now = get_sim_time("step")
        if now != self.step:
            self.step, self.values = now, {}
        if id(handle) in self.values:
            return self.values[id(handle)][1]
        return handle_int(handle)

    def flip(self, handle, bits, kind=None):
        if kind is not None:
            inject_hook(kind)
        old = self.value(handle)
        if old is None:
            old = 0
        new = old ^ sum(1 << bit for bit in bits)
        handle.value = new
        # the handle is kept with its value so that its id stays unique for the step
        self.values[id(handle)] = (handle, new)
        return old


STEP_WRITES = StepWrites()


def store_word(dut, bank, slot):
    """The stored word of a bank row, or the bank's fill register while it still holds a write of
    that row, so that an error injected as a line lands reaches both the RAM and a read that takes
    the fill register."""
    store = dut.u_data.u_store.g_bank[bank].u_bank
    if handle_int(store.write_q) == 1 and handle_int(store.row_q) == slot:
        return store.code_q
    return store.u_ram.mem[slot]


def tag_bank(dut, bank):
    return dut.u_tag.g_bank[bank].u_bank


def tag_banks(dut):
    banks = []
    for bank in range(16):
        try:
            banks.append(tag_bank(dut, bank))
        except (AttributeError, IndexError, KeyError):
            break
    return banks


def flip_tlb_ppn(dut, ppn, bit=0):
    """Flips one bit of the PPN stored in the micro-TLB entry that holds ppn.

    The entries are searched for the PPN's bit pattern rather than decoded, so the
    test must map the page to a frame whose number no other stored field can hold.
    """
    handle = dut.u_utlb.entry_q
    value = handle_int(handle)
    mask = (1 << PPN_BITS) - 1
    places = [low for low in range(len(handle.value) - PPN_BITS + 1) if (value >> low) & mask == ppn]
    assert len(places) == 1, f"PPN {ppn:#x} found at bits {places} of the micro-TLB entries"
    flip(handle, [places[0] + bit], "tlb_parity")


class DataStore:
    """Finds the slots of a line in the data store and corrupts its words."""

    def __init__(self, dut):
        self.dut = dut

    def bank_words(self, line, bank):
        """The two 64-bit words that bank holds of a 128-byte line."""
        chunk = bytes(line[16 * bank : 16 * bank + 16])
        return int.from_bytes(chunk[:8], "little"), int.from_bytes(chunk[8:], "little")

    def slots_of(self, line):
        """Every (bank, slot) whose stored data equals the line's bytes of that bank."""
        found = []
        for bank in range(BANKS):
            low, high = self.bank_words(line, bank)
            for slot in range(SLOTS):
                word = handle_int(store_word(self.dut, bank, slot))
                if word is None:
                    continue
                if word & ((1 << DATA_BITS) - 1) == low and (word >> WORD_BITS) & ((1 << DATA_BITS) - 1) == high:
                    found.append((bank, slot))
        return found

    def line_slots(self, line):
        """Slots that hold the whole line in every bank (one slot per copy of the line)."""
        by_slot = {}
        for bank, slot in self.slots_of(line):
            by_slot.setdefault(slot, set()).add(bank)
        return sorted(slot for slot, banks in by_slot.items() if len(banks) == BANKS)

    def corrupt(self, bank, slot, word, bits):
        """Flips data bits of word 0 or 1 of one bank row.

        Both words of a row sit in one RAM word, so the flips of one row in one time step
        are composed through STEP_WRITES and none of them is lost.
        """
        STEP_WRITES.flip(store_word(self.dut, bank, slot), [WORD_BITS * word + bit for bit in bits],
                         "data_sbe" if len(bits) == 1 else "data_dbe")

    def word_value(self, bank, slot):
        """The row as it will be after this time step's flips."""
        return STEP_WRITES.value(store_word(self.dut, bank, slot))

    def corrupt_line(self, line, bits, banks=(0,), words=(0,)):
        """Flips bits in every copy of the line, returns the slots hit."""
        slots = self.line_slots(line)
        for slot in slots:
            for bank in banks:
                for word in words:
                    self.corrupt(bank, slot, word, bits)
        return slots

    async def on_landing(self, line, action, slot=None, times=1, limit=5000):
        """Calls action(slot, half) as soon as the store holds each half of the line, times over.

        The store's fill port shows a half one cycle before the banks' fill registers
        hold it, and the line can be read in that cycle, so the action runs in the
        middle of the cycle after the port shows the half, before the banks write it.
        Returns the slot.
        """
        port = self.dut.u_data.u_store
        halves = [int.from_bytes(bytes(line[64 * half : 64 * half + 64]), "little") for half in range(2)]
        for _ in range(times):
            done = [False, False]
            due = []
            for _ in range(limit):
                await FallingEdge(self.dut.clk)
                for target, half in due:
                    action(target, half)
                    done[half] = True
                due = []
                if all(done):
                    break
                if port.fill_valid.value != 1:
                    continue
                target, half = int(port.fill_slot.value), int(port.fill_half.value)
                if (slot is not None and target != slot) or int(port.fill_data.value) != halves[half]:
                    continue
                slot = target
                due.append((target, half))
            else:
                raise AssertionError("the line was never written to the data store")
        return slot

    async def corrupt_landing(self, line, bits, slot=None, times=1, limit=5000):
        """Flips bits in every word of the line as it lands, so its first read fails."""

        def corrupt_half(target, half):
            for bank in range(4 * half, 4 * half + 4):
                for word in range(2):
                    self.corrupt(bank, target, word, bits)

        return await self.on_landing(line, corrupt_half, slot, times, limit)


class RamWatch:
    """Records the order in which the words of a RAM model change, polled every cycle."""

    def __init__(self, dut, ram):
        self.dut = dut
        self.ram = ram
        self.depth = len(ram.mem)
        self.snapshot = [handle_int(ram.mem[i]) for i in range(self.depth)]
        self.changes = []
        self.running = False

    def poll(self, cycle=0):
        for index in range(self.depth):
            value = handle_int(self.ram.mem[index])
            if value != self.snapshot[index]:
                self.snapshot[index] = value
                self.changes.append((cycle, index))

    async def run(self, clock):
        self.running = True
        while self.running:
            await RisingEdge(self.dut.clk)
            self.poll(clock.now)

    def start(self, clock):
        return cocotb.start_soon(self.run(clock))

    def stop(self):
        self.running = False

    def written(self):
        """Indices in order of their first change."""
        order = []
        for _, index in self.changes:
            if index not in order:
                order.append(index)
        return order


def count_snapshot(dut):
    """Every tag bank's reference-count words, as {(bank, line): value}."""
    values = {}
    for bank, unit in enumerate(tag_banks(dut)):
        for line in range(LINES_PER_TAG_BANK):
            values[(bank, line)] = handle_int(unit.count_code_q[line])
    return values


def held_lines(dut, before):
    """Lines whose reference count word differs from the snapshot, so some quad holds them."""
    now = count_snapshot(dut)
    return [key for key, value in now.items() if value != before.get(key)]


async def lines_held_by(env, beats, settle=8, limit=400):
    """Sends a warp and returns the tag lines whose reference counts it raised.

    This only works while the warp's quads wait in the footprint FIFO, so a test
    puts a quad on a line still being filled ahead of it. The lines are taken once
    the set of raised counts has not changed for settle cycles.
    """
    before = count_snapshot(env.dut)
    if beats is not None:
        env.send_warp(beats)
    held, stable = [], 0
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        now = held_lines(env.dut, before)
        stable = stable + 1 if now == held and now else 0
        held = now
        if stable >= settle and (beats is None or beats[-1].accepted_cycle >= 0):
            return held
    return held


def flip_state_parity(dut, bank, line):
    flip(tag_bank(dut, bank).state_parity_q, [line], "state_parity")


def line_state(dut, bank, line):
    """Two-bit state of one tag line as the tag stage holds it (state_q of the tag bank), None while unknown."""
    return handle_int(tag_bank(dut, bank).state_q[line])


def flip_tag_parity(dut, bank, line):
    flip(tag_bank(dut, bank).tag_parity_q, [line], "tag_parity")


def flip_tag_bit(dut, bank, line, bit):
    """Flips one stored tag bit of a line, so that the tag's parity is bad and its address wrong."""
    flip(tag_bank(dut, bank).tag_q[line], [bit], "tag_parity")


def flip_count(dut, bank, line, bits):
    flip(tag_bank(dut, bank).count_code_q[line], bits, "count_error")


def refetch_entry(dut):
    """The reserved miss entry of the refetch (u_refetch of the miss table)."""
    return dut.u_miss.u_refetch


def flip_refetch_word(dut, bits):
    """Flips bits of the refetch entry's own request word (its slot and line VA, word_q)."""
    flip(refetch_entry(dut).word_q, bits, "miss_entry_error")


def flip_fill_entry(dut, entry, bits):
    """Flips bits of the slot reference of fill entry number entry (its ARID), which its R beats use."""
    flip(dut.u_miss.entry_ref_q[entry], bits, "miss_entry_error")


def rewind_probe(dut):
    """High in the cycle in which the data store's check stage decides to rewind (check_rewind of u_data)."""
    return dut.u_data.check_rewind


class RefetchWatch:
    """Detections from the rewind probe and refetch AR handshakes from the port, sampled at falling edges.

    A handshake seen in cycle n is taken at the edge that ends cycle n, so the latency of a
    refetch is its AR cycle minus its detection cycle. Cycles in reset are skipped.
    """

    def __init__(self, env):
        self.env = env
        self.detections = []
        self.refetch_ars = []
        self.unknown = []
        self.running = False

    async def run(self):
        dut = self.env.dut
        probe = rewind_probe(dut)
        self.running = True
        while self.running:
            await FallingEdge(dut.clk)
            if dut.rst_n.value != 1:
                continue
            now = self.env.clock.now
            rewind = handle_int(probe)
            if rewind is None:
                self.unknown.append(now)
            elif rewind:
                self.detections.append(now)
            if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1 and handle_int(dut.m_axi_arid) == REFETCH_ID:
                self.refetch_ars.append((now, handle_int(dut.m_axi_araddr)))

    def start(self):
        return cocotb.start_soon(self.run())

    def marks(self):
        return len(self.detections), len(self.refetch_ars)

    def pairs(self, marks=(0, 0)):
        """(detection, AR cycle, AR address) of every refetch AR since the marks.

        The data store reads nothing after a rewind until its refetch has started or closed, and
        the refetch entry takes one request at a time, so detections and refetch ARs pair in order
        as long as every detection fetches.
        """
        detections = self.detections[marks[0] :]
        ars = self.refetch_ars[marks[1] :]
        assert not self.unknown, f"the rewind probe was unknown in cycles {self.unknown[:8]}"
        assert len(detections) == len(ars), (
            f"{len(detections)} detections in cycles {detections[:16]} against {len(ars)} refetch ARs"
            f" {[(cycle, hex(addr)) for cycle, addr in ars[:16]]}"
        )
        return [(detection, cycle, addr) for detection, (cycle, addr) in zip(detections, ars)]


class RateInjector:
    """Corrupts data-store words of lines at a fixed rate per 64-bit word read.

    The words a warp reads are not visible at the ports, so every word of every line
    the warp touches counts as one read, and the injection is made before the warp is
    sent (resident lines) or as the line lands (lines to be filled).
    """

    def __init__(self, dut, seed, single=1e-3, double=1e-4):
        self.dut = dut
        self.store = DataStore(dut)
        self.rng = random.Random(seed)
        self.single = single
        self.double = double
        self.singles = 0
        self.doubles = 0

    def draw(self):
        """None, or the data bits to flip in one word."""
        roll = self.rng.random()
        if roll < self.double:
            first = self.rng.randrange(DATA_BITS)
            second = (first + self.rng.randrange(1, DATA_BITS)) % DATA_BITS
            return [first, second]
        if roll < self.double + self.single:
            return [self.rng.randrange(DATA_BITS)]
        return None

    async def inject_landing(self, line):
        """Draws for each word of a line that is being filled, as it lands."""

        def draw_half(slot, half):
            for bank in range(4 * half, 4 * half + 4):
                for word in range(2):
                    bits = self.draw()
                    if bits is None:
                        continue
                    self.store.corrupt(bank, slot, word, bits)
                    if len(bits) == 2:
                        self.doubles += 1
                    else:
                        self.singles += 1

        await self.store.on_landing(line, draw_half)

    def inject_line(self, line):
        """Draws for each of the 16 words of a resident line, returns the number of double-bit errors."""
        slots = None
        doubles = 0
        for bank in range(BANKS):
            for word in range(2):
                bits = self.draw()
                if bits is None:
                    continue
                if slots is None:
                    slots = self.store.line_slots(line)
                for slot in slots:
                    self.store.corrupt(bank, slot, word, bits)
                if slots:
                    if len(bits) == 2:
                        self.doubles += 1
                        doubles += 1
                    else:
                        self.singles += 1
        return doubles


TAG_INDEX_BITS = 6
LINE_PENDING = 1
LINE_READY = 2
LINE_ERROR = 3


def line_update(dut, bank, line):
    """The miss table's state update for one tag line as the update register holds it this cycle.

    Returns (state, data flag), or None when the register holds no update for the line. The
    register is read where it leaves the miss table, in the line interface of the top (line).
    """
    port = dut.line
    valid = handle_int(port.update_valid)
    if valid is None or not (valid >> bank) & 1:
        return None
    index = (handle_int(port.update_index) >> (TAG_INDEX_BITS * bank)) & ((1 << TAG_INDEX_BITS) - 1)
    if index != line:
        return None
    state = (handle_int(port.update_state) >> (2 * bank)) & 3
    return state, (handle_int(port.update_data_error) >> bank) & 1


def line_update_causes(dut, bank, line):
    """As line_update, with the translation flag of the update (update_xlate of the line interface) as a third
    element: (state, data flag, translation flag), or None."""
    update = line_update(dut, bank, line)
    if update is None:
        return None
    return (*update, (handle_int(dut.line.update_xlate) >> bank) & 1)


def refetch_request(dut):
    """(valid, ready) of the refetch request from the data store to the miss table (refetch_valid and
    refetch_ready of the line interface). A request seen with both high in cycle n is taken at the edge
    that ends cycle n."""
    return handle_int(dut.line.refetch_valid), handle_int(dut.line.refetch_ready)
