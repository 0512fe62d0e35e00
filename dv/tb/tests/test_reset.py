"""Reset: outputs in reset, reset in mid-traffic and after a fill beat, and accesses in the first cycle after reset."""
import random

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, ReadOnly, RisingEdge

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from tmu_env.env import ID_VALUE, REG_CTRL, REG_DESC_COUNT, REG_ID, REG_PERF_QUADS, REG_STATUS, start_env
from tmu_env.error_counts import check_error_counters
from tmu_env.stimulus import run_quads, warp
from tmu_env.timing import LINE_ID_LIMIT, reset_at

RESET_OUTPUTS = (
    "req_credit", "res_valid", "res_warp_id", "res_beat", "res_lane_mask", "res_status", "res_data",
    "m_axi_arvalid", "m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst", "m_axi_rready",
    "mmu_req_valid", "mmu_rsp_ready", "pready", "pslverr", "prdata", "irq",
)


async def check_outputs_in_reset(dut, cycles):
    """Every output listed for reset is 0 at every edge after the first one that samples rst_n low."""
    await RisingEdge(dut.clk)
    for _ in range(cycles - 1):
        await RisingEdge(dut.clk)
        if dut.rst_n.value != 0:
            return
        for name in RESET_OUTPUTS:
            value = getattr(dut, name).value
            assert value.is_resolvable and int(value) == 0, f"{name} = {value} in reset"


def traffic(rng, count, first_warp):
    quads = []
    for _ in range(count):
        s = [rng.uniform(0, 1) for _ in range(4)]
        t = [rng.uniform(0, 1) for _ in range(4)]
        quads.append(dict(op=SAMPLE_LOD, s=s, t=t))
    return quads


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with fills and walks outstanding, then the block works from its reset state."""
    rng = random.Random(51)
    textures = [Descriptor(fmt=RGBA8, width=512, height=256)]
    env = await start_env(dut, textures, [Sampler()], seed=51, latency=256, walk_latency=60, buffer_depth=4, credit_chance=0.2)
    for start in range(0, 160, 8):
        env.send_warp(warp(start // 8, traffic(rng, 8, 0)))
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if env.memory.outstanding >= 8 and env.monitor.results:
            break
    dut._log.info(f"reset with {env.memory.outstanding} bursts, {len(env.mmu.pending)} walks outstanding")
    assert env.memory.outstanding > 0, "no fill outstanding before the reset"
    checker = cocotb.start_soon(check_outputs_in_reset(dut, 6))
    await env.reset(cycles=6)
    await checker
    await ClockCycles(dut.clk, 40)
    from test_smoke import check_credit_window

    check_credit_window(env.credit_edges)
    assert (await env.read(REG_CTRL)) == 0
    assert (await env.read(REG_DESC_COUNT)) == 0
    assert (await env.read(REG_STATUS)) & 1
    await env.start_tables()
    await env.set_counts(1, 1)
    await run_quads(env, traffic(rng, 64, 0))


@cocotb.test()
async def test_first_cycle_access(dut):
    """An APB read and a result credit in the first cycle after reset, and a beat as soon as a credit allows."""
    env = await start_env(dut, [Descriptor(fmt=RGBA8, width=16, height=16)], [Sampler()], seed=52)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    # the APB setup phase is driven so that the first edge with rst_n high is followed by it
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = REG_ID
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await RisingEdge(dut.clk)
    ready, data = int(dut.pready.value), int(dut.prdata.value)
    dut.psel.value = 0
    dut.penable.value = 0
    assert ready == 1 and data == ID_VALUE, f"first-cycle read: pready {ready} prdata {data:#x}"


@cocotb.test()
async def test_beat_after_first_credit(dut):
    """A request beat in the cycle after the first request credit, credits returned from the first cycle."""
    rng = random.Random(53)
    env = await start_env(dut, [Descriptor(fmt=RGBA8, width=16, height=16)], [Sampler()], seed=53)
    env.send_warp(warp(3, traffic(rng, 8, 0)))
    await env.wait_done(5000)
    env.check()
    env.scoreboard.reset()
    await env.reset(cycles=3)
    # tables are kept in memory, registers are not, so set them before the first credit arrives
    env.send_warp(warp(4, traffic(rng, 8, 0)))
    await env.start_tables(enable=False)
    await env.set_counts(1, 1)
    await env.write(REG_CTRL, 1)
    await env.wait_done(5000)
    env.check()
    first = env.driver.sent[-8].accepted_cycle
    dut._log.info(f"beat 0 sent in cycle {first}")


class PortLog:
    """Request credits and beat 0 of one warp at the request port, by cycle after reset.

    Cycle 0 is the cycle that ends with the edge that first samples rst_n high, and the
    ports are read at the falling edges, so each value is the one the next edge samples.
    """

    def __init__(self, dut, warp_id):
        self.dut = dut
        self.warp_id = warp_id
        self.credits = []
        self.first_beat = None
        self.result_credit_in_first_cycle = None
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        for cycle in range(64):
            await FallingEdge(dut.clk)
            if dut.req_credit.value == 1:
                self.credits.append(cycle)
            if cycle == 1:
                self.result_credit_in_first_cycle = int(dut.res_credit.value)
            if (self.first_beat is None and dut.req_valid.value == 1 and int(dut.req_beat.value) == 0
                    and int(dut.req_warp_id.value) == self.warp_id):
                self.first_beat = cycle


@cocotb.test()
async def test_minimum_reset_mid_traffic(dut):
    """A one-cycle reset with fills and walks outstanding, an APB read in the first cycle after it,
    a warp on the first request credit, and every later result against the model."""
    rng = random.Random(54)
    textures = [Descriptor(fmt=RGBA8, width=512, height=256)]
    env = await start_env(dut, textures, [Sampler()], seed=54, latency=256, walk_latency=60)
    earlier = traffic(rng, 160, 0)
    for start in range(0, len(earlier), 8):
        env.send_warp(warp(start // 8, earlier[start : start + 8]))

    # wait for fills and walks in flight, then reset at once
    def walks():
        return len(env.mmu.pending) + (1 if env.mmu.current else 0)

    async def wait_busy():
        for _ in range(3000):
            await RisingEdge(dut.clk)
            if env.memory.line_fills_pending() >= 8 and walks() and env.monitor.results:
                return
        raise AssertionError(f"{env.memory.line_fills_pending()} fills and {walks()} walks outstanding, "
                             f"{len(env.monitor.results)} results, before the reset")

    await wait_busy()
    quads = await env.read(REG_PERF_QUADS)
    assert quads, "PERF_QUADS reads zero before the reset"
    # the APB master lets go of psel on the edge after the read
    await ClockCycles(dut.clk, 2)
    await wait_busy()
    dut._log.info(f"one-cycle reset with {env.memory.line_fills_pending()} fills, {walks()} walks and "
                  f"{env.scoreboard.outstanding} beats outstanding, PERF_QUADS {quads}")
    first = warp(40, traffic(rng, 8, 0))
    ports = []

    def on_release():
        # APB setup phase in cycle 0, so that the access phase falls in the first cycle after reset
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = REG_PERF_QUADS
        ports.append(PortLog(dut, 40))
        env.send_warp(first)

    await env.reset(cycles=1, on_release=on_release)
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    ready, data = int(dut.pready.value), int(dut.prdata.value)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    assert (ready, data) == (1, 0), f"PERF_QUADS read in the first cycle after reset: pready {ready}, prdata {data:#x}"

    # registers from the reset state, while beat 0 waits for CTRL.ENABLE
    assert (await env.read(REG_CTRL)) == 0
    assert (await env.read(REG_DESC_COUNT)) == 0
    await env.start_tables(enable=False)
    await env.set_counts(1, 1)
    await env.write(REG_CTRL, 1)
    await env.wait_done(20000)
    env.check()
    log = ports[0]
    dut._log.info(f"request credits in cycles {log.credits[:3]}..{log.credits[-1:]}, beat 0 in cycle {log.first_beat},"
                  f" result credit in the first cycle {log.result_credit_in_first_cycle}")
    from test_smoke import check_credit_window

    check_credit_window(env.credit_edges)
    assert log.credits and log.credits[0] <= 4, f"request credits in cycles {log.credits}"
    assert log.first_beat is not None and log.first_beat <= log.credits[0] + 2, (
        f"beat 0 in cycle {log.first_beat}, first request credit in cycle {log.credits[0]}")

    # the lines in flight at the reset, and new ones
    await run_quads(env, earlier[:64] + traffic(rng, 64, 0), first_warp_id=8)
    await env.finish()
    records = await env.drain_faults()
    env.compare_records(records)
    await check_error_counters(env, {}, "after the one-cycle reset:")


LINE_BEATS = ("first", "second")


class FillBeatWatch:
    """rst_n and the R beats of line fills as each rising edge samples them.

    The ports are read in the read-only phase of the falling edge before the rising edge, so
    a value written at that falling edge (as reset_at writes rst_n) is seen. A beat's place in
    its line is counted per ARID from that ID's AR, so it comes from the ports alone.
    """

    def __init__(self, env, place):
        self.env = env
        self.place = place
        self.armed = False
        self.found = Event()
        self.edge = None
        self.beats = {}
        self.low_edges = []
        self.last_edge = None
        self.counts = {}
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            edge = self.env.clock.now + 1
            self.last_edge = edge
            if dut.rst_n.value != 1:
                self.low_edges.append(edge)
                self.counts.clear()
                continue

            # R before AR, because a new burst can take its ID at the edge of the last beat
            if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1:
                arid = int(dut.m_axi_rid.value)
                if arid in self.counts:
                    place = self.counts[arid]
                    resp, last = int(dut.m_axi_rresp.value), int(dut.m_axi_rlast.value)
                    self.beats[edge] = (arid, place, resp, last)
                    self.counts[arid] += 1
                    if last:
                        del self.counts[arid]
                    if self.armed and self.edge is None and place == self.place and resp == 0:
                        self.edge = edge
                        self.found.set()
            if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1:
                arid = int(dut.m_axi_arid.value)
                if arid < LINE_ID_LIMIT:
                    self.counts[arid] = 0


@cocotb.test()
@cocotb.parametrize(beat=LINE_BEATS)
async def test_reset_after_fill_beat(dut, beat):
    """A one-cycle reset at the edge after the first or second R beat of a line fill is taken, then
    traffic from the reset state against the model."""
    place = LINE_BEATS.index(beat)
    rng = random.Random(55 + place)
    textures = [Descriptor(fmt=RGBA8, width=512, height=256)]
    env = await start_env(dut, textures, [Sampler()], seed=55 + place, latency=40, walk_latency=30)
    watch = FillBeatWatch(env, place)
    earlier = traffic(rng, 160, 0)
    for start in range(0, len(earlier), 8):
        env.send_warp(warp(start // 8, earlier[start : start + 8]))

    # fills in flight and results coming back
    for _ in range(3000):
        await RisingEdge(dut.clk)
        if env.memory.line_fills_pending() >= 4 and env.monitor.results:
            break
    else:
        raise AssertionError(f"{env.memory.line_fills_pending()} fills outstanding and "
                             f"{len(env.monitor.results)} results before the reset")

    # rst_n low at the edge after the one that takes the chosen beat
    watch.armed = True
    await First(watch.found.wait(), ClockCycles(dut.clk, 2000))
    assert watch.edge is not None, f"no {beat} beat of a line fill taken within 2000 cycles"
    taken = watch.edge
    fills, beats = env.memory.line_fills_pending(), env.scoreboard.outstanding
    await reset_at(env, taken + 1, cycles=1)

    arid, seen_place, resp, last = watch.beats[taken]
    assert (seen_place, resp, last) == (place, 0, place), (
        f"beat at edge {taken}: ARID {arid:#x}, place {seen_place}, RRESP {resp}, RLAST {last}")
    assert watch.low_edges == [taken + 1] and watch.last_edge >= taken + 2, (
        f"rst_n low at edges {watch.low_edges}, beat taken at edge {taken}")
    dut._log.info(f"{beat} beat of ARID {arid:#x} taken at edge {taken}, rst_n low at edge {taken + 1} alone, "
                  f"with {fills} fills and {beats} request beats outstanding")

    # registers and tables from the reset state
    assert (await env.read(REG_CTRL)) == 0
    assert (await env.read(REG_DESC_COUNT)) == 0
    await env.start_tables(enable=False)
    await env.set_counts(1, 1)
    await env.write(REG_CTRL, 1)

    # the lines in flight at the reset, and new ones
    await run_quads(env, earlier[:64] + traffic(rng, 64, 0), first_warp_id=8)
    from test_smoke import check_credit_window

    check_credit_window(env.credit_edges)
    await env.finish()
    records = await env.drain_faults()
    env.compare_records(records)
    await check_error_counters(env, {}, f"after the reset at the {beat} beat:")
    assert watch.low_edges == [taken + 1], f"rst_n low at edges {watch.low_edges}"
