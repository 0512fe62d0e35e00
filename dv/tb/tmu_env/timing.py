"""Cycle-exact placement of R beats, walk responses, APB writes and reset."""
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

# a ready cycle that is never reached
NEVER = 1 << 60
LINE_ID_LIMIT = 0x80


class BurstGate:
    """Holds the line bursts that the L2 model accepts while the gate is shut.

    A held burst is released for a chosen cycle. With the R channel idle, a burst released
    for cycle n drives its first beat after edge n, so its last beat is taken at edge n + 2.
    """

    def __init__(self, memory):
        self.memory = memory
        self.shut = False
        self.held = []
        memory.listeners.append(self._observe)

    def _observe(self, kind, burst):
        if kind == "reset":
            self.held.clear()
        elif kind == "ar" and self.shut and burst.arid < LINE_ID_LIMIT:
            burst.ready_cycle = NEVER
            self.held.append(burst)

    def find(self, pa):
        return next((burst for burst in self.held if burst.addr == pa), None)

    def release(self, burst, cycle):
        burst.ready_cycle = cycle
        self.held.remove(burst)

    def release_all(self, cycle):
        for burst in list(self.held):
            self.release(burst, cycle)


def last_beat_cycle(release):
    return release + 2


def walk_response_cycle(release):
    return release + 1


def held_walk(mmu, vpn):
    """The pending walk of a page, held until release_walk."""
    for walk in mmu.pending:
        if walk.vpn == vpn:
            walk.ready_cycle = NEVER
            return walk
    return None


def release_walk(walk, cycle):
    """With no other walk due, the response is taken at edge cycle + 1."""
    walk.ready_cycle = cycle


async def falling_at(env, cycle):
    """Waits for the falling edge after rising edge cycle; a value written then is sampled at edge cycle + 1."""
    assert env.clock.now < cycle, f"cycle {cycle} already passed at {env.clock.now}"
    while True:
        await FallingEdge(env.dut.clk)
        if env.clock.now >= cycle:
            assert env.clock.now == cycle, f"missed cycle {cycle}, now {env.clock.now}"
            return


async def write_at(env, address, value, edge):
    """One APB write whose access phase is taken at rising edge edge.

    PREADY is high outside reset, so the access takes one setup and one access cycle. The pins
    are driven just after rising edges, as the APB master does, so the APB monitor stamps the
    write with edge. The master is idle from two cycles after it reports so, as for env.access.
    """
    dut = env.dut
    async with env.apb_lock:
        await env.apb.wait()
        env.apb.hold = True
        await ClockCycles(dut.clk, 2)
        await falling_at(env, edge - 3)
        await RisingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = 1
        dut.paddr.value = address
        dut.pwdata.value = value
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        env.apb.hold = False
    taken = [t.cycle for t in env.apb_agent.monitor.transfers if t.write and t.address == address]
    assert taken and taken[-1] == edge, f"write to {address:#x} taken at {taken[-1:]}, planned for edge {edge}"


async def reset_at(env, edge, cycles=6):
    """Resets the block so that edge is the first rising edge that samples rst_n low."""
    await falling_at(env, edge - 1)
    await env.reset(cycles)
