"""Interrupt set against clear, replay age, fills across a TLB invalidate and IDLE with table fetches held."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.texture import RGBA8, Descriptor, Sampler, element_address
from model.tmu import OK
from tmu_env.env import (
    CNT_BUS_ERROR,
    REG_COUNTER_IRQ_ENABLE,
    REG_CTRL,
    REG_INVALIDATE,
    REG_IRQ_CLEAR,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_STATUS,
    err_count,
    park_info,
    start_env,
)
from tmu_env.inject import texel_quad
from tmu_env.memory import RESP_SLVERR
from tmu_env.shader import WARP_SLOTS
from tmu_env.stimulus import warp
from tmu_env.timing import NEVER, BurstGate, last_beat_cycle, write_at

IRQ_COUNTER = 2
STATUS_IDLE = 1
INV_TLB = 4
PARK_REPLAY = 1
RESERVED_OP = 4
DESC_IDS = range(0xC0, 0xD0)
SAMP_IDS = range(0xD0, 0xE0)
PAGE = 4096


def results_of(env, warp_id):
    return [r for r in env.monitor.results if r.warp_id == warp_id]


async def wait_until(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return env.clock.now
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"{what} not seen within {limit} cycles")


# COUNTER_CHANGED set and IRQ_CLEAR in one cycle


async def sample_irq(env, first, last, seen):
    """irq as sampled at every rising edge from first to last, keyed by edge."""
    while env.clock.now < last:
        await RisingEdge(env.dut.clk)
        if env.clock.now >= first:
            seen[env.clock.now] = int(env.dut.irq.value)


async def bus_error_round(env, gate, desc, number, clear_offset):
    """One quad on a fresh SLVERR line whose fill is held, let go at a fixed cycle.

    Returns the edges at which irq was sampled high, relative to the release cycle,
    IRQ_STATUS after the round and the cycle of the fill's last beat relative to the release.
    """
    x, y = 8 * (number % 8), 4 * (number // 8)
    va, _ = element_address(desc, 0, 0, x, y)
    pa = env.mmu.translate(va)
    env.memory.add_error(pa & ~127, 128, RESP_SLVERR)
    gate.shut = True
    env.send_warp(warp(number, [texel_quad(desc, x, y)]))
    await wait_until(env, lambda: gate.find(pa & ~127) is not None, 2000, f"fill of round {number}")
    gate.shut = False
    release = env.clock.now + 20
    gate.release(gate.find(pa & ~127), release)
    seen = {}
    sampler = cocotb.start_soon(sample_irq(env, release - 8, release + 40, seen))
    if clear_offset is not None:
        await write_at(env, REG_IRQ_CLEAR, IRQ_COUNTER, release + clear_offset)
    await sampler
    await env.wait_done(2000)
    env.check()
    status = await env.read(REG_IRQ_STATUS)
    done = [cycle for cycle, _, addr, _ in env.memory.completed if addr == pa & ~127]
    high = sorted(edge - release for edge, value in seen.items() if value)
    return high, status, done[-1] - release


@cocotb.test()
async def test_counter_set_and_clear_same_cycle(dut):
    """A COUNTER_CHANGED set event and an IRQ_CLEAR write in the same cycle leave the bit set.

    Control port and registers: "A set event and a clear in the same cycle leave the bit
    set." A BUS_ERROR count (enabled in COUNTER_IRQ_ENABLE) is the set event, from a line
    fill with SLVERR that the L2 model lets go at a fixed cycle. A first round without a
    clear gives the edge E at which irq is first sampled high, so IRQ_STATUS was set at
    edge E - 1. The later rounds write IRQ_CLEAR with its access phase at edges E - 3 to
    E + 1. A write takes effect in the cycle after its access phase, so the write at E - 1
    clears in the cycle that sets.
    """
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=1101, jitter=0)
    gate = BurstGate(env.memory)
    await env.write(REG_COUNTER_IRQ_ENABLE, 1 << CNT_BUS_ERROR)
    await env.write(REG_IRQ_ENABLE, IRQ_COUNTER)

    # tables and TLB entries of the texture are brought in first
    env.send_warp(warp(40, [texel_quad(desc, 4 * n, 60) for n in range(8)]))
    await env.wait_done(5000)
    env.check()

    high, status, last_beat = await bus_error_round(env, gate, desc, 0, None)
    assert last_beat == last_beat_cycle(0), f"fill's last beat {last_beat} cycles after its release"
    assert high and status & IRQ_COUNTER, f"no COUNTER_CHANGED from the SLVERR fill (irq high at {high})"
    set_edge = high[0] - 1
    dut._log.info(f"reference round: last R beat at release + {last_beat}, IRQ_STATUS set at edge release + {set_edge}")
    await env.write(REG_IRQ_CLEAR, IRQ_COUNTER)

    wrong = []
    for number, offset in enumerate(range(set_edge - 2, set_edge + 3), start=1):
        assert not (await env.read(REG_IRQ_STATUS)) & IRQ_COUNTER, "COUNTER_CHANGED not cleared between rounds"
        high, status, last_beat = await bus_error_round(env, gate, desc, number, offset)
        kept = bool(status & IRQ_COUNTER)
        expected = offset <= set_edge
        relation = {-1: "before", 0: "same cycle as", 1: "after"}[(offset > set_edge) - (offset < set_edge)]
        dut._log.info(
            f"round {number}: IRQ_CLEAR access phase at release + {offset}, takes effect {relation} the set"
            f" (edge release + {set_edge}), irq sampled high at {high}, IRQ_STATUS {status:#x}"
        )
        assert last_beat == last_beat_cycle(0), f"round {number}: fill's last beat moved to release + {last_beat}"
        if high:
            assert high[0] == set_edge + 1, f"round {number}: set moved to edge release + {high[0] - 1}"
        if kept != expected:
            wrong.append(
                f"IRQ_CLEAR taking effect {relation} the set event: COUNTER_CHANGED {int(kept)}, expected {int(expected)}"
            )
        await env.write(REG_IRQ_CLEAR, IRQ_COUNTER)

    counted = await env.read(err_count(CNT_BUS_ERROR))
    assert counted == 6, f"BUS_ERROR {counted} after 6 failing fills"
    env.compare_records(await env.drain_faults(), env.fill_records())
    assert not wrong, "; ".join(wrong)
    await env.finish()


# Replay keeps the warp's age


@cocotb.test()
async def test_replay_keeps_age(dut):
    """A replayed warp issues ahead of younger warps that wait with it.

    Ordering and shared resources: "A replayed warp keeps its age", and results leave in
    issue order. Warp A faults on beat 0 and is parked. With CTRL.ENABLE clear, the younger
    warps B and C are accepted and wait, A's page is mapped and A is replayed. Once the
    REPLAY has been carried out (PARK_VALID clear), ENABLE is set, and every result of A
    must come before any result of B, and B's before C's.
    """
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=1102)
    # rows 32 and up of the texture, in the pages that do not hold row 31
    first = (desc.base + 8192 + PAGE - 1) // PAGE * PAGE
    hits = [texel_quad(desc, 3 + 4 * n, 2 + n % 4) for n in range(8)]
    env.send_warp(warp(63, hits))
    await env.wait_done(5000)
    env.check()
    saved = {vpn: env.mmu.pages.pop(vpn) for vpn in range(first // PAGE, (desc.base + 16384 - 1) // PAGE + 1)
             if vpn in env.mmu.pages}

    # fillers take the first slots, so that A sits in a later one
    for warp_id in range(4):
        env.send_warp(warp(10 + warp_id, hits))
    older = warp(1, [texel_quad(desc, 5, 60)] + hits[1:])
    env.send_warp(older)
    for _ in range(200):
        valid = await env.read(REG_PARK_VALID)
        if valid:
            break
        await ClockCycles(dut.clk, 10)
    else:
        raise AssertionError("warp 1 was never parked")
    slot = valid.bit_length() - 1
    info = await env.read(park_info(slot))
    assert (info >> 5) & 0x3F == 1 and (info >> 11) & 7 == 0, f"PARK_INFO {info:#x}, expected warp 1 beat 0"
    await env.write(REG_CTRL, 0)
    await wait_until(env, lambda: all(len(results_of(env, 10 + w)) == 8 for w in range(4)), 2000, "filler results")
    assert not results_of(env, 1), f"warp 1 returned {len(results_of(env, 1))} beats while parked"

    younger = [warp(2, hits[::-1]), warp(3, hits)]
    for beats in younger:
        env.send_warp(beats)
    await wait_until(env, lambda: all(b.accepted_cycle >= 0 for w in younger for b in w), 500, "younger warps accepted")
    accepted = max(b.accepted_cycle for w in younger for b in w)
    env.mmu.pages.update(saved)
    await env.write(REG_PARK_CMD, slot | (PARK_REPLAY << 4))
    for _ in range(200):
        if not await env.read(REG_PARK_VALID):
            break
    else:
        raise AssertionError("REPLAY not carried out with CTRL.ENABLE clear and no beat of warp 1 in flight")
    replayed = env.clock.now
    await ClockCycles(dut.clk, 20)
    assert not results_of(env, 2) and not results_of(env, 3), "a younger warp returned with ENABLE clear"
    await env.write(REG_CTRL, 1)
    enabled = env.clock.now
    await env.wait_done(5000)
    env.check()

    order = [(r.warp_id, r.beat) for r in env.monitor.results if r.warp_id in (1, 2, 3)]
    warp_slot = info & 0x1F
    dut._log.info(
        f"warp 1 parked in park slot {slot} from warp slot {warp_slot}, younger beats accepted by {accepted},"
        f" REPLAY carried out by {replayed}, ENABLE set at {enabled}, result order {order}"
    )
    expected = [(1, n) for n in range(8)] + [(2, n) for n in range(8)] + [(3, n) for n in range(8)]
    assert accepted < replayed < enabled
    assert order == expected, f"results in the order {order}, expected warp 1 (replayed, oldest), then 2, then 3"
    records = await env.drain_faults()
    assert len(records) == 1 and records[0].parked and records[0].warp_id == 1, records
    await env.finish()


# A fill across a TLB invalidate


def line_of(desc, x, y):
    va, _ = element_address(desc, 0, 0, x, y)
    return va & ~127


def move_page(env, va):
    """Maps the page of va to a fresh frame with other bytes; returns the old PA of va's line."""
    old = env.mmu.translate(va)
    _, frame = env.layout._take(PAGE, PAGE)
    data = bytes((b ^ 0x5A) for b in env.memory.read(old & ~(PAGE - 1), PAGE))
    env.memory.write(frame, data)
    env.mmu.map_4k(va & ~(PAGE - 1), frame)
    return old & ~127


async def invalidate_tlb(env, limit=500):
    await env.write(REG_INVALIDATE, INV_TLB)
    for _ in range(limit):
        if not (await env.read(REG_INVALIDATE)) & INV_TLB:
            return env.clock.now
    raise AssertionError(f"TLB invalidate still busy after {limit} reads with only a line fill outstanding")


@cocotb.test()
async def test_fill_keeps_translation_across_tlb_invalidate(dut):
    """A fill whose translation was looked up before a TLB invalidate completes with the old translation.

    Ordering and shared resources, case "an invalidate and traffic in flight": "A fill
    whose translation was looked up before a TLB invalidate completes with the old
    translation." A quad misses on a line of a page not yet in the TLB. Once the walk
    has answered and the fill is on the AR channel (first round, ARREADY held low) or
    accepted with its R beats held (second round), the page is moved to another frame
    with other bytes and the TLB invalidated. The invalidate must complete, the fill must
    read the old frame and the quad must return the model's result for the old mapping.
    A later quad on another line of the page walks again and reads the new frame.
    """
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=1103, jitter=0)
    gate = BurstGate(env.memory)
    env.send_warp(warp(40, [texel_quad(desc, 4 * n, 0) for n in range(8)]))
    await env.wait_done(5000)
    env.check()

    for number, (held_at, row) in enumerate((("AR", 40), ("R", 56))):
        target = texel_quad(desc, 9, row)
        va = line_of(desc, 9, row)
        vpn = va // PAGE
        assert all(v != vpn for _, _, v in env.mmu.walk_log), f"page {vpn:#x} walked before round {number}"
        walks = len(env.mmu.response_log)
        ars = len(env.memory.ar_log)
        if held_at == "AR":
            env.memory.arready_chance = 0.0
        else:
            gate.shut = True
        beats = warp(number, [target])
        env.send_warp(beats)
        await wait_until(env, lambda: any(v == vpn for _, _, v in env.mmu.response_log[walks:]), 2000, "the walk")
        old_pa = env.mmu.translate(va) & ~127
        if held_at == "AR":
            await wait_until(
                env,
                lambda: env.dut.m_axi_arvalid.value == 1 and int(env.dut.m_axi_araddr.value) == old_pa,
                500,
                "the fill on the AR channel",
            )
        else:
            await wait_until(env, lambda: gate.find(old_pa) is not None, 500, "the fill accepted")
        looked_up = env.clock.now
        before = env.model.predict(beats[0])
        assert before.status == OK and before.lines == [va], f"round {number}: quad on {before.lines}, status {before.status}"

        assert move_page(env, va) == old_pa
        after = env.model.predict(beats[0])
        assert after.data != before.data, "the moved page gives the same result"
        env.scoreboard.expect(number, 0, before)
        complete = await invalidate_tlb(env)
        if held_at == "AR":
            assert env.dut.m_axi_arvalid.value == 1 and int(env.dut.m_axi_araddr.value) == old_pa, (
                f"round {number}: the fill left the AR channel during the invalidate"
            )
            env.memory.arready_chance = 1.0
        else:
            gate.shut = False
            gate.release(gate.find(old_pa), env.clock.now + 2)
        await env.wait_done(3000)
        env.check()
        line_fills = [(cycle, addr) for cycle, arid, addr, _ in env.memory.ar_log[ars:] if arid < 0x80]
        dut._log.info(
            f"round {number} ({held_at} held): walk answered, fill on {held_at} by {looked_up}, TLB invalidate"
            f" complete by {complete}, fills of the line {[(c, hex(a)) for c, a in line_fills]}"
        )
        assert [a for _, a in line_fills] == [old_pa], (
            f"round {number}: the line was fetched from {[hex(a) for _, a in line_fills]}, old frame {old_pa:#x}"
        )

        # a new line of the moved page walks again and reads the new frame
        walks = len(env.mmu.walk_log)
        other = texel_quad(desc, 17, row)
        assert line_of(desc, 17, row) // PAGE == vpn
        env.send_warp(warp(20 + number, [other]))
        await env.wait_done(3000)
        env.check()
        assert any(v == vpn for _, _, v in env.mmu.walk_log[walks:]), f"round {number}: no walk of the page after the invalidate"
    await env.finish()


# STATUS.IDLE with only table fetches outstanding


class TableGate:
    """Holds the R beats of every descriptor or sampler fetch whose ARID is in ids."""

    def __init__(self, memory, ids=()):
        self.ids = set(ids)
        self.held = []
        memory.listeners.append(self._observe)

    def _observe(self, kind, burst):
        if kind == "ar" and burst.arid in self.ids:
            burst.ready_cycle = NEVER
            self.held.append(burst)

    def release(self, ids, cycle):
        for burst in [b for b in self.held if b.arid in ids]:
            burst.ready_cycle = cycle
            self.held.remove(burst)


async def expect_busy(env, what, reads=4):
    """STATUS.IDLE must read 0 while only the table fetches named by what are outstanding."""
    others = [b for b in env.memory.pending if b.arid < 0xC0]
    walks = env.mmu.pending + ([env.mmu.current] if env.mmu.current else [])
    assert not others and not walks, f"{what}: other traffic outstanding {others} {walks}"
    assert env.driver.credits == WARP_SLOTS and not env.driver.busy and env.scoreboard.outstanding == 0, (
        f"{what}: {env.driver.credits} request credits back, {env.scoreboard.outstanding} beats in flight"
    )
    # well past the last credit, so a slow IDLE update cannot explain a clear bit
    await ClockCycles(env.dut.clk, 20)
    for _ in range(reads):
        status = await env.read(REG_STATUS)
        assert not status & STATUS_IDLE, f"STATUS {status:#x} reads IDLE at cycle {env.clock.now} with {what} outstanding"
        await ClockCycles(env.dut.clk, 10)
    env.dut._log.info(f"STATUS.IDLE clear at cycle {env.clock.now} with {what} outstanding and no warp slot in use")


async def expect_idle(env, limit=200):
    # the reserved-op records are still queued, so FAULTQ_NONEMPTY may be set
    status = 0
    for _ in range(limit):
        status = await env.read(REG_STATUS)
        if status & STATUS_IDLE:
            return
    raise AssertionError(f"STATUS {status:#x} never read IDLE after the fetches ended")


def reserved_warp(warp_id, desc_index, samp_index):
    """Eight beats with a reserved op: they return DESC_ERROR without a lookup, but still hint their indices."""
    return warp(warp_id, [dict(op=RESERVED_OP, desc=desc_index, samp=samp_index, s=[0.5] * 4, t=[0.5] * 4)] * 8)


@cocotb.test()
async def test_idle_clear_with_table_fetch_outstanding(dut):
    """STATUS.IDLE stays clear while only a descriptor or sampler prefetch is outstanding.

    Control port and registers: "STATUS.IDLE is 1 when no warp slot is in use and no fill,
    refetch, walk, descriptor fetch or sampler fetch is outstanding. A prefetch that is
    waiting to start or in flight counts as outstanding." A warp of reserved-op beats
    returns DESC_ERROR without a lookup, so its slot is free again while the prefetches of
    its indices are still held by the L2 model. STATUS is read with every result and
    request credit back and only the held fetches outstanding: first a descriptor and a
    sampler prefetch with their R beats held, then the sampler prefetch alone, then a
    descriptor prefetch waiting on the AR channel with ARREADY low.
    """
    textures = [Descriptor(fmt=RGBA8, width=16, height=16) for _ in range(3)]
    env = await start_env(dut, textures, [Sampler()] * 3, seed=1104)
    env.send_warp(warp(40, [texel_quad(textures[0], 2, 2)]))
    await env.wait_done(5000)
    env.check()
    await env.finish()
    gate = TableGate(env.memory, DESC_IDS)
    gate.ids |= set(SAMP_IDS)

    # descriptor and sampler prefetch, R beats held
    ars = len(env.memory.ar_log)
    env.send_warp(reserved_warp(1, 1, 1))
    await env.wait_done(2000)
    env.check()
    ids = sorted(arid for _, arid, _, _ in env.memory.ar_log[ars:])
    assert len(ids) == 2 and ids[0] in DESC_IDS and ids[1] in SAMP_IDS, f"prefetch ARIDs {[hex(i) for i in ids]}"
    assert len(gate.held) == 2
    await expect_busy(env, "a descriptor and a sampler prefetch")
    gate.release(DESC_IDS, env.clock.now)
    await wait_until(env, lambda: len(env.memory.pending) == 1, 200, "the descriptor prefetch's end")
    await expect_busy(env, "a sampler prefetch")
    gate.release(SAMP_IDS, env.clock.now)
    await wait_until(env, lambda: not env.memory.pending, 200, "the sampler prefetch's end")
    await expect_idle(env)

    # descriptor prefetch waiting on the AR channel
    gate.ids.clear()
    env.memory.arready_chance = 0.0
    env.send_warp(reserved_warp(2, 2, 0))
    await env.wait_done(2000)
    env.check()
    await wait_until(env, lambda: env.dut.m_axi_arvalid.value == 1, 200, "the descriptor prefetch on AR")
    arid = int(env.dut.m_axi_arid.value)
    assert arid in DESC_IDS, f"ARID {arid:#x} on the AR channel, expected a descriptor fetch"
    await expect_busy(env, "a descriptor prefetch waiting on AR")
    assert env.dut.m_axi_arvalid.value == 1
    ars = len(env.memory.ar_log)
    env.memory.arready_chance = 1.0
    await wait_until(env, lambda: len(env.memory.ar_log) > ars, 50, "the prefetch's AR")
    await wait_until(env, lambda: not env.memory.pending, 200, "the descriptor prefetch's end")
    await expect_idle(env)
    env.compare_records(await env.drain_faults())
    await env.finish()
