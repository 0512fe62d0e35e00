"""Front end tests: credits, issue order, the same-warp-id rule, hold, replay and cancel."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from bench_inputs import zero_inputs

WARP_SLOTS = 32
BEATS = 8
LANE_BITS = 10 * 32
STATUS_OK = 0
STATUS_XLATE_FAULT = 3
STATUS_DATA_ERROR = 4
CMD_REPLAY = 1
CMD_CANCEL = 2
FAULT_DATA = 7
CNT_REQ_DBE = 7
PERF_QUADS = 1
EVENT_W = 5


def random_beat(rng, warp_id, beat, mask=None):
    """One request beat with random payload."""
    return {
        "warp_id": warp_id,
        "beat": beat,
        "op": rng.randrange(4),
        "desc": rng.randrange(1 << 16),
        "samp": rng.randrange(1 << 12),
        "mask": rng.randrange(1, 16) if mask is None else mask,
        "s": rng.getrandbits(128),
        "t": rng.getrandbits(128),
        "r": rng.getrandbits(128),
        "lod": rng.getrandbits(128),
        "grad": rng.getrandbits(768),
    }


def lanes_of(beat):
    """Packs the request's lane fields the way the quad carries them (lane_req_t, lane 0 lowest)."""
    value = 0
    for lane in range(4):
        word = 0
        for field in ("s", "t", "r", "lod"):
            word = (word << 32) | ((beat[field] >> (32 * lane)) & 0xFFFFFFFF)
        grad = (beat["grad"] >> (192 * lane)) & ((1 << 192) - 1)
        word = (word << 192) | grad
        value |= word << (LANE_BITS * lane)
    return value


class FeEnv:
    """Drives the front end at falling edges and samples it in the middle of each cycle."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.credits = 0
        self.credit_cycles = []
        self.issued = []
        self.beats = deque()
        self.dones = deque()
        self.hold = None
        self.command = None
        self.ready_prob = 1.0
        self.quads_perf = 0
        self.dbe_events = 0
        self.faults = []
        self.buffered = 0
        self.prefetches = []

    async def reset(self):
        dut = self.dut
        zero_inputs(dut)
        dut.quad_ready.value = 1
        dut.fe_fault_ready.value = 1
        dut.rst_n.value = 0
        dut.clk.value = 0
        # Reset and a low clock come before the clock starts, so that its first edge rises and sees reset
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def send_warp(self, warp_id, masks=None, count=BEATS):
        beats = []
        for beat in range(count):
            mask = None if masks is None else masks[beat]
            beats.append(random_beat(self.rng, warp_id, beat, mask))
        self.beats.extend(beats)
        return beats

    async def tick(self, cycles=1):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1

            # Sample this cycle; a quad moves at the coming edge if the ready driven now is high
            ready = int(self.rng.random() < self.ready_prob)
            if int(dut.req_credit.value):
                self.credits += 1
                self.credit_cycles.append(self.cycle)
            if int(dut.quad_valid.value) and ready:
                self.issued.append({
                    "cycle": self.cycle,
                    "slot": int(dut.quad_slot.value),
                    "beat": int(dut.quad_beat.value),
                    "warp_id": int(dut.quad_warp_id.value),
                    "mask": int(dut.quad_lane_mask.value),
                    "op": int(dut.quad_op.value),
                    "desc": int(dut.quad_desc_index.value),
                    "samp": int(dut.quad_samp_index.value),
                    "null": int(dut.quad_null.value),
                    "status": int(dut.quad_status.value),
                    "lanes": int(dut.quad_lanes.value),
                })
            if int(dut.fe_fault_valid.value) and int(dut.fe_fault_ready.value):
                self.faults.append(int(dut.fe_fault_kind.value))
            self.quads_perf += (int(dut.fe_perf.value) >> (EVENT_W * PERF_QUADS)) & ((1 << EVENT_W) - 1)
            self.dbe_events += (int(dut.fe_err.value) >> (EVENT_W * CNT_REQ_DBE)) & ((1 << EVENT_W) - 1)
            self.buffered += int(dut.u_fe.u_unit.u_reqram.buffer_valid.value)
            if int(dut.prefetch_valid.value):
                self.prefetches.append((int(dut.prefetch_desc_index.value), int(dut.prefetch_samp_index.value)))

            # Drive the next edge
            dut.req_valid.value = 0
            if self.beats:
                beat = self.beats.popleft()
                beat["cycle"] = self.cycle
                dut.req_valid.value = 1
                dut.req_warp_id.value = beat["warp_id"]
                dut.req_beat.value = beat["beat"]
                dut.req_op.value = beat["op"]
                dut.req_desc_index.value = beat["desc"]
                dut.req_samp_index.value = beat["samp"]
                dut.req_lane_mask.value = beat["mask"]
                dut.req_coord_s.value = beat["s"]
                dut.req_coord_t.value = beat["t"]
                dut.req_coord_r.value = beat["r"]
                dut.req_lod.value = beat["lod"]
                dut.req_grad.value = beat["grad"]
            dut.done_valid.value = 0
            if self.dones:
                slot, beat, dropped = self.dones.popleft()
                dut.done_valid.value = 1
                dut.done_slot.value = slot
                dut.done_beat.value = beat
                dut.done_dropped.value = int(dropped)
            dut.hold_valid.value = 0
            if self.hold is not None:
                dut.hold_valid.value = 1
                dut.hold_slot.value, dut.hold_beat.value = self.hold
                self.hold = None
            dut.cmd_valid.value = 0
            if self.command is not None:
                dut.cmd_valid.value = 1
                dut.cmd.value, dut.cmd_slot.value = self.command
                self.command = None
            dut.quad_ready.value = ready

    async def wait_issued(self, count, limit=500):
        for _ in range(limit):
            if len(self.issued) >= count:
                return
            await self.tick()
        raise AssertionError(f"only {len(self.issued)} of {count} quads issued")

    async def wait_idle(self, limit=50):
        for _ in range(limit):
            if not self.beats and not self.dones:
                break
            await self.tick()
        await self.tick(3)


def check_quad(quad, beat, slot=None):
    assert quad["beat"] == beat["beat"], (quad, beat["beat"])
    assert quad["warp_id"] == beat["warp_id"]
    assert quad["mask"] == beat["mask"]
    if slot is not None:
        assert quad["slot"] == slot
    if beat["mask"] == 0:
        assert quad["null"] == 1 and quad["status"] == STATUS_OK
        return
    assert quad["null"] == 0 and quad["status"] == STATUS_OK
    assert quad["op"] == beat["op"]
    assert quad["desc"] == beat["desc"]
    assert quad["samp"] == beat["samp"]
    assert quad["lanes"] == lanes_of(beat), "lane payload differs"


@cocotb.test()
async def credits_after_reset(dut):
    """32 credits on consecutive cycles, the first by the fourth cycle after reset."""
    env = FeEnv(dut)
    await env.reset()
    await env.tick(60)
    assert env.credits == WARP_SLOTS
    first = env.credit_cycles[0]
    assert first <= 4, f"first credit in cycle {first}"
    assert env.credit_cycles == list(range(first, first + WARP_SLOTS))


@cocotb.test()
async def warp_in_and_out(dut):
    """One warp: payload, tags, the empty-mask null quad, idle, quiet and the returned credit."""
    env = FeEnv(dut, seed=2)
    await env.reset()
    await env.tick(40)
    dut.fe_enable.value = 1
    beats = env.send_warp(9, masks=[0xF, 0x1, 0x0, 0xA, 0x6, 0x3, 0x8, 0xC])
    await env.wait_issued(BEATS)
    slot = env.issued[0]["slot"]
    for quad, beat in zip(env.issued, beats):
        check_quad(quad, beat, slot)
    assert not int(dut.quiet.value)
    assert not (int(dut.idle.value) >> slot) & 1

    credits = env.credits
    for beat in range(BEATS - 1):
        env.dones.append((slot, beat, False))
    await env.tick(12)
    assert env.credits == credits, "credit returned before beat 7"
    env.dones.append((slot, BEATS - 1, False))
    await env.tick(1)
    done_cycle = env.cycle
    await env.tick(10)
    assert env.credits == credits + 1
    assert env.credit_cycles[-1] > done_cycle
    assert int(dut.quiet.value) == 1
    assert int(dut.fe_warps_idle.value) == 1
    assert int(dut.idle.value) == (1 << WARP_SLOTS) - 1
    assert env.quads_perf == BEATS


@cocotb.test()
async def oldest_first(dut):
    """Warps waiting with issue disabled leave in acceptance order at one quad per clock."""
    env = FeEnv(dut, seed=3)
    await env.reset()
    await env.tick(40)
    warps = [env.send_warp(warp_id) for warp_id in (1, 2, 3, 4)]
    await env.tick(40)
    assert not env.issued
    assert int(dut.quiet.value) == 1 and int(dut.fe_warps_idle.value) == 0
    dut.fe_enable.value = 1
    await env.wait_issued(4 * BEATS)
    expected = [beat for warp in warps for beat in warp]
    for quad, beat in zip(env.issued, expected):
        check_quad(quad, beat)
    cycles = [quad["cycle"] for quad in env.issued]
    assert cycles == list(range(cycles[0], cycles[0] + 4 * BEATS)), "issue was not one per clock"


@cocotb.test()
async def same_warp_id_waits(dut):
    """A younger warp with the same shader warp id waits until the older one returns beat 7."""
    env = FeEnv(dut, seed=4)
    await env.reset()
    await env.tick(40)
    first = env.send_warp(5)
    second = env.send_warp(5)
    third = env.send_warp(7)
    await env.tick(30)
    dut.fe_enable.value = 1
    await env.wait_issued(2 * BEATS)
    await env.tick(20)
    assert len(env.issued) == 2 * BEATS, "younger warp with the same id was issued"
    for quad, beat in zip(env.issued, first + third):
        check_quad(quad, beat)
    slot = env.issued[0]["slot"]
    for beat in range(BEATS):
        env.dones.append((slot, beat, False))
    await env.tick(BEATS)
    last_done = env.cycle
    await env.wait_issued(3 * BEATS)
    for quad, beat in zip(env.issued[2 * BEATS:], second):
        check_quad(quad, beat)
    assert env.issued[2 * BEATS]["cycle"] > last_done


async def park_warp(env, hold_beat):
    """Issues one warp, returns the beats before hold_beat and parks it there."""
    env.dut.fe_enable.value = 1
    beats = env.send_warp(12)
    await env.wait_issued(BEATS)
    slot = env.issued[0]["slot"]
    for beat in range(hold_beat):
        env.dones.append((slot, beat, False))
    await env.tick(hold_beat + 1)
    env.hold = (slot, hold_beat)
    await env.tick(1)
    for beat in range(hold_beat, BEATS):
        env.dones.append((slot, beat, True))
    await env.tick(BEATS + 10)
    assert len(env.issued) == BEATS, "a held warp was issued"
    assert (int(env.dut.idle.value) >> slot) & 1
    return beats, slot


@cocotb.test()
async def hold_and_replay(dut):
    """A held warp stops, and REPLAY issues it again from the held beat out of the request RAM."""
    env = FeEnv(dut, seed=5)
    await env.reset()
    await env.tick(40)
    beats, slot = await park_warp(env, 3)
    credits = env.credits
    env.command = (CMD_REPLAY, slot)
    await env.wait_issued(BEATS + 5)
    for quad, beat in zip(env.issued[BEATS:], beats[3:]):
        check_quad(quad, beat, slot)
    for beat in range(3, BEATS):
        env.dones.append((slot, beat, False))
    await env.tick(BEATS + 4)
    assert env.credits == credits + 1


async def hold_with_four_beats(env, warp_id):
    """A warp whose first four beats have arrived and issued, held at beat 2 by a fault on it; the other
    beats are returned and not yet sent."""
    await env.reset()
    await env.tick(40)
    env.dut.fe_enable.value = 1
    beats = env.send_warp(warp_id)
    head = [env.beats.popleft() for _ in range(4)]
    tail = list(env.beats)
    env.beats.clear()
    env.beats.extend(head)
    await env.wait_issued(4)
    slot = env.issued[0]["slot"]
    env.dones.extend([(slot, 0, False), (slot, 1, False)])
    env.hold = (slot, 2)
    await env.tick(1)
    env.dones.extend([(slot, 2, True), (slot, 3, True)])
    return beats, tail, slot


@cocotb.test()
async def hold_before_arrival(dut):
    """Beats that arrive while the warp is held wait for REPLAY."""
    env = FeEnv(dut, seed=6)
    beats, tail, slot = await hold_with_four_beats(env, 20)
    env.beats.extend(tail)
    await env.tick(20)
    assert len(env.issued) == 4
    env.command = (CMD_REPLAY, slot)
    await env.wait_issued(10)
    for quad, beat in zip(env.issued[4:], beats[2:]):
        check_quad(quad, beat, slot)


@cocotb.test()
async def cancel_issues_null(dut):
    """CANCEL issues the rest of the warp as null quads with XLATE_FAULT and keeps the tags."""
    env = FeEnv(dut, seed=7)
    await env.reset()
    await env.tick(40)
    beats, slot = await park_warp(env, 4)
    credits = env.credits
    env.command = (CMD_CANCEL, slot)
    await env.wait_issued(BEATS + 4)
    for quad, beat in zip(env.issued[BEATS:], beats[4:]):
        assert quad["slot"] == slot and quad["beat"] == beat["beat"]
        assert quad["warp_id"] == beat["warp_id"] and quad["mask"] == beat["mask"]
        assert quad["null"] == 1 and quad["status"] == STATUS_XLATE_FAULT
    for beat in range(4, BEATS):
        env.dones.append((slot, beat, False))
    await env.tick(BEATS + 4)
    assert env.credits == credits + 1


@cocotb.test()
async def invalidate_stops_issue(dut):
    """A pending descriptor invalidate holds issue and quiet shows nothing in flight; a texel invalidate does not."""
    env = FeEnv(dut, seed=8)
    await env.reset()
    await env.tick(40)
    dut.fe_enable.value = 1
    dut.fe_desc_pending.value = 1
    env.send_warp(1)
    await env.tick(20)
    assert not env.issued
    assert int(dut.quiet.value) == 1
    dut.fe_desc_pending.value = 0
    dut.fe_texel_pending.value = 1
    await env.wait_issued(BEATS)
    assert int(dut.quiet.value) == 0
    dut.fe_texel_pending.value = 0


@cocotb.test()
async def request_ram_double_error(dut):
    """A double-bit error in a stored beat gives a DATA_ERROR null quad, a record and an event."""
    env = FeEnv(dut, seed=9)
    await env.reset()
    await env.tick(40)
    beats = env.send_warp(3, masks=[0xF] * BEATS)
    await env.tick(12)
    # Beat 2 of slot 0 is word 1 of bank 0; flip two data bits of its first code word
    word = dut.u_fe.u_unit.u_reqram.g_bank[0].u_ram.mem[1]
    word.value = int(word.value) ^ 0x11
    # Beat 5 gets one flipped bit, which must be corrected
    word = dut.u_fe.u_unit.u_reqram.g_bank[1].u_ram.mem[2]
    word.value = int(word.value) ^ (1 << 40)
    dut.fe_enable.value = 1
    await env.wait_issued(BEATS)
    await env.tick(5)
    for quad, beat in zip(env.issued, beats):
        if beat["beat"] == 2:
            assert quad["null"] == 1 and quad["status"] == STATUS_DATA_ERROR
            assert quad["mask"] == beat["mask"] and quad["warp_id"] == 3
        else:
            check_quad(quad, beat)
    assert env.dbe_events == 1
    assert env.faults == [FAULT_DATA]


@cocotb.test()
async def random_traffic(dut):
    """Random warps under credits and backpressure, with reused warp ids and in-order returns."""
    env = FeEnv(dut, seed=10)
    env.ready_prob = 0.7
    await env.reset()
    await env.tick(40)
    dut.fe_enable.value = 1
    rng = random.Random(11)
    sent = {}
    order = []
    returned = 0
    credits_used = 0
    total_warps = 80
    next_warp = 0
    pipe = deque()
    while returned < total_warps * BEATS:
        if not env.beats and next_warp < total_warps and credits_used < env.credits and rng.random() < 0.5:
            warp_id = rng.randrange(4)
            beats = env.send_warp(warp_id, masks=[rng.randrange(16) for _ in range(BEATS)])
            sent[next_warp] = beats
            order.append(warp_id)
            credits_used += 1
            next_warp += 1
        before = len(env.issued)
        await env.tick()
        pipe.extend(env.issued[before:])
        if pipe and not env.dones and rng.random() < 0.6 and env.cycle - pipe[0]["cycle"] > 3:
            quad = pipe.popleft()
            env.dones.append((quad["slot"], quad["beat"], False))
            quad["done"] = env.cycle
            returned += 1
        assert env.cycle < 20000, "traffic stalled"
    await env.tick(10)

    # Regroup the quads into warps: each slot's run of beats 0..7 is one warp in issue order of beat 0
    runs = {}
    warps = []
    for quad in env.issued:
        if quad["beat"] == 0:
            runs[quad["slot"]] = [quad]
            warps.append(runs[quad["slot"]])
        else:
            runs[quad["slot"]].append(quad)
    assert len(warps) == total_warps
    by_id = {}
    for index in range(total_warps):
        by_id.setdefault(order[index], []).append(index)
    # Warps with one id are issued in acceptance order, and their payloads match
    for warp_id, indices in by_id.items():
        issued = [warp for warp in warps if warp[0]["warp_id"] == warp_id]
        assert len(issued) == len(indices)
        for warp, index in zip(issued, indices):
            assert [quad["beat"] for quad in warp] == list(range(BEATS))
            for quad, beat in zip(warp, sent[index]):
                check_quad(quad, beat)
        for older, younger in zip(issued, issued[1:]):
            assert younger[0]["cycle"] > older[-1]["done"], "same-id warp issued before the older one returned"
    assert env.credits == WARP_SLOTS + total_warps
    assert int(dut.quiet.value) == 1
    assert env.buffered > 0, "no write met a read on its bank, the write buffer was not exercised"


@cocotb.test()
async def sustained_rate(dut):
    """Back-to-back warps with prompt returns issue at one quad per clock."""
    env = FeEnv(dut, seed=12)
    await env.reset()
    await env.tick(40)
    dut.fe_enable.value = 1
    total_warps = 64
    sent = 0
    credits_used = 0
    returned = 0
    pipe = deque()
    while returned < total_warps * BEATS:
        if not env.beats and sent < total_warps and credits_used < env.credits:
            env.send_warp(sent % 64)
            sent += 1
            credits_used += 1
        before = len(env.issued)
        await env.tick()
        pipe.extend(env.issued[before:])
        if pipe and env.cycle - pipe[0]["cycle"] >= 8:
            quad = pipe.popleft()
            env.dones.append((quad["slot"], quad["beat"], False))
            returned += 1
        assert env.cycle < 5000, "traffic stalled"
    cycles = env.issued[-1]["cycle"] - env.issued[0]["cycle"] + 1
    rate = len(env.issued) / cycles
    dut._log.info(f"{len(env.issued)} quads in {cycles} cycles")
    assert len(env.issued) == total_warps * BEATS
    assert rate >= 0.95, f"issue rate {rate:.3f}"


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset with warps in flight drops them and advertises all 32 credits again."""
    env = FeEnv(dut, seed=13)
    await env.reset()
    await env.tick(40)
    dut.fe_enable.value = 1
    env.send_warp(1)
    env.send_warp(2)
    await env.tick(12)
    assert env.issued
    dut.rst_n.value = 0
    env.beats.clear()
    await env.tick(3)
    dut.rst_n.value = 1
    issued = len(env.issued)
    credits = env.credits
    await env.tick(60)
    assert len(env.issued) == issued, "a quad issued after reset"
    assert env.credits == credits + WARP_SLOTS
    assert int(dut.quiet.value) == 1
    assert int(dut.idle.value) == (1 << WARP_SLOTS) - 1


@cocotb.test()
async def prefetch_hints(dut):
    """Every accepted beat with an active lane gives one hint; empty beats and cancelled warps give none."""
    env = FeEnv(dut, seed=11)
    await env.reset()
    await env.tick(40)
    masks = [0xF, 0, 0x1, 0x8, 0, 0x3, 0xF, 0x2]
    beats = env.send_warp(3, masks=masks)
    await env.tick(BEATS + 4)
    expected = [(beat["desc"], beat["samp"]) for beat in beats if beat["mask"]]
    assert env.prefetches == expected, env.prefetches

    # Beats of a cancelled warp that arrive after the cancel give no hint
    env.prefetches.clear()
    dut.fe_enable.value = 1
    beats = env.send_warp(21)
    head = [env.beats.popleft() for _ in range(4)]
    tail = list(env.beats)
    env.beats.clear()
    env.beats.extend(head)
    await env.wait_issued(BEATS + 4)
    slot = env.issued[-1]["slot"]
    env.dones.extend([(slot, 0, False), (slot, 1, False)])
    env.hold = (slot, 2)
    await env.tick(1)
    env.dones.extend([(slot, 2, True), (slot, 3, True)])
    await env.tick(10)
    env.command = (CMD_CANCEL, slot)
    await env.tick(4)
    assert len(env.prefetches) == 4
    env.beats.extend(tail)
    await env.tick(BEATS + 4)
    assert len(env.prefetches) == 4, "a cancelled warp's later beats must not prefetch"


@cocotb.test()
async def request_ram_errors_wait_for_records(dut):
    """Three beats read with double-bit errors while the fault port is held off: each beat still gets
    its FAULT_DATA record, because no record may be lost while the fault queue has room."""
    env = FeEnv(dut, seed=12)
    await env.reset()
    await env.tick(40)
    beats = env.send_warp(4, masks=[0xF] * BEATS)
    await env.tick(12)
    # Beats 0, 2 and 4 of slot 0 are words 0, 1 and 2 of bank 0
    for index in range(3):
        word = dut.u_fe.u_unit.u_reqram.g_bank[0].u_ram.mem[index]
        word.value = int(word.value) ^ 0x11
    dut.fe_fault_ready.value = 0
    dut.fe_enable.value = 1
    for _ in range(100):
        await env.tick()
    # The port opens at a falling edge, so the record shown now moves at the coming edge
    dut.fe_fault_ready.value = 1
    if int(dut.fe_fault_valid.value):
        env.faults.append(int(dut.fe_fault_kind.value))
    await env.wait_issued(BEATS)
    await env.tick(10)
    bad = [quad for quad in env.issued if quad["status"] == STATUS_DATA_ERROR]
    assert [quad["beat"] for quad in bad] == [0, 2, 4], bad
    assert env.dbe_events == 3
    assert env.faults == [FAULT_DATA] * 3, f"records {env.faults} for three DATA_ERROR beats"


@cocotb.test()
async def cancel_before_arrival(dut):
    """CANCEL of a warp held before its last beats have arrived: the beats that are there issue at once as null
    XLATE_FAULT quads, and each later beat only after it arrives, with its own warp id and lane mask."""
    env = FeEnv(dut, seed=13)
    beats, tail, slot = await hold_with_four_beats(env, 22)
    await env.tick(10)
    credits = env.credits
    env.command = (CMD_CANCEL, slot)
    await env.tick(20)
    assert len(env.issued) == 6, f"{len(env.issued) - 4} cancelled quads issued with two beats there"
    env.beats.extend(tail)
    await env.wait_issued(10)
    for quad, beat in zip(env.issued[4:], beats[2:]):
        assert quad["slot"] == slot and quad["beat"] == beat["beat"]
        assert quad["warp_id"] == beat["warp_id"] and quad["mask"] == beat["mask"]
        assert quad["null"] == 1 and quad["status"] == STATUS_XLATE_FAULT
        assert quad["cycle"] > beat["cycle"], f"beat {beat['beat']} issued before it arrived"
    for beat in range(2, BEATS):
        env.dones.append((slot, beat, False))
    await env.tick(BEATS + 4)
    assert env.credits == credits + 1
    assert env.dbe_events == 0 and not env.faults
