"""Shader side: request driver with credits and result monitor with credits."""
import random
import struct
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

LANES = 4
WARP_SLOTS = 32
# NaN, infinity, zero and denormal words of either sign
SPECIAL_WORDS = (
    0x7FC00000,
    0xFFC00000,
    0x7F800001,
    0xFFBFFFFF,
    0x7F800000,
    0xFF800000,
    0x00000000,
    0x80000000,
    0x00000001,
    0x807FFFFF,
)


def f32_bits(value):
    if isinstance(value, int):
        return value & 0xFFFFFFFF
    return struct.unpack("<I", struct.pack("<f", value))[0]


@dataclass
class Beat:
    warp_id: int
    beat: int
    op: int
    desc_index: int
    samp_index: int
    lane_mask: int
    s: list
    t: list
    r: list = field(default_factory=lambda: [0.0] * LANES)
    lod: list = field(default_factory=lambda: [0.0] * LANES)
    grad: list = field(default_factory=lambda: [[0.0] * 6 for _ in range(LANES)])
    accepted_cycle: int = -1


@dataclass
class Result:
    warp_id: int
    beat: int
    lane_mask: int
    status: int
    data: int
    cycle: int


def noise_word(rng):
    """An FP32 word for a field the block must not use: special, denormal, any bits or an ordinary value."""
    pick = rng.random()
    if pick < 0.3:
        return rng.choice(SPECIAL_WORDS)
    if pick < 0.45:
        return rng.getrandbits(23) | (rng.getrandbits(1) << 31)
    if pick < 0.7:
        return rng.getrandbits(32)
    return f32_bits(rng.uniform(-4.0, 4.0))


def pack_lanes(values):
    word = 0
    for lane, value in enumerate(values):
        word |= f32_bits(value) << (32 * lane)
    return word


def pack_grads(grads):
    word = 0
    for lane in range(LANES):
        for component in range(6):
            word |= f32_bits(grads[lane][component]) << (192 * lane + 32 * component)
    return word


class ShaderDriver:
    """Sends warps of eight beats, spending one request credit per warp."""

    def __init__(self, dut, clock, pause_chance=0.0, seed=1, noise_seed=None):
        self.dut = dut
        self.clock = clock
        self.credits = 0
        self.credit_pulses = 0
        self.pause_chance = pause_chance
        self.rng = random.Random(seed)
        self.queue = []
        self.sent = []
        # (warp_id, beat) pairs held back until a test removes them
        self.blocked = set()
        # warps handed to the sequencer and not yet queued here
        self.pending = 0
        self.generation = 0
        self.listeners = []
        # credit pulses and beat-7 results since the last reset the port showed
        self.pulses_since_reset = 0
        self.warps_returned = 0
        self.protocol_errors = []
        # random data on every idle cycle and on masked lanes, when seeded
        self.noise = None if noise_seed is None else random.Random(noise_seed)
        self.idle_drive()
        cocotb.start_soon(self._count_credits())
        cocotb.start_soon(self._drive())

    def idle_drive(self):
        dut = self.dut
        dut.req_valid.value = 0
        if self.noise is not None:
            self._idle_noise()
            return
        dut.req_warp_id.value = 0
        dut.req_beat.value = 0
        dut.req_op.value = 0
        dut.req_desc_index.value = 0
        dut.req_samp_index.value = 0
        dut.req_lane_mask.value = 0
        dut.req_coord_s.value = 0
        dut.req_coord_t.value = 0
        dut.req_coord_r.value = 0
        dut.req_lod.value = 0
        dut.req_grad.value = 0

    def _idle_noise(self):
        dut = self.dut
        rng = self.noise
        dut.req_warp_id.value = rng.getrandbits(len(dut.req_warp_id))
        dut.req_beat.value = rng.getrandbits(len(dut.req_beat))
        dut.req_op.value = rng.getrandbits(len(dut.req_op))
        dut.req_desc_index.value = rng.getrandbits(len(dut.req_desc_index))
        dut.req_samp_index.value = rng.getrandbits(len(dut.req_samp_index))
        dut.req_lane_mask.value = rng.getrandbits(len(dut.req_lane_mask))
        dut.req_coord_s.value = pack_lanes([noise_word(rng) for _ in range(LANES)])
        dut.req_coord_t.value = pack_lanes([noise_word(rng) for _ in range(LANES)])
        dut.req_coord_r.value = pack_lanes([noise_word(rng) for _ in range(LANES)])
        dut.req_lod.value = pack_lanes([noise_word(rng) for _ in range(LANES)])
        dut.req_grad.value = pack_grads([[noise_word(rng) for _ in range(6)] for _ in range(LANES)])

    def _masked_noise(self, beat):
        """Random words on the lanes outside the mask, kept in the beat so that the model sees what was driven.

        The coordinates of masked lanes still feed the quad's derivatives, so the model must
        take them. Their LOD and gradients must not matter.
        """
        rng = self.noise
        # a beat without an active lane looks nothing up, so its op and indices are free too
        if beat.lane_mask == 0:
            beat.op = rng.getrandbits(4)
            beat.desc_index = rng.getrandbits(16)
            beat.samp_index = rng.getrandbits(12)
        for lane in range(LANES):
            if (beat.lane_mask >> lane) & 1:
                continue
            beat.s[lane] = noise_word(rng)
            beat.t[lane] = noise_word(rng)
            beat.r[lane] = noise_word(rng)
            beat.lod[lane] = noise_word(rng)
            beat.grad[lane] = [noise_word(rng) for _ in range(6)]

    def reset(self):
        # A warp still on its way through the sequencer belongs to the traffic before the reset
        self.generation += 1
        self.pending = 0
        self.credits = 0
        self.queue.clear()

    def send_warp(self, beats):
        assert len(beats) == 8
        self.queue.append(list(beats))

    def take(self, beats, generation):
        """Queues a warp from the sequencer unless a reset came after it was sent."""
        if generation != self.generation:
            return
        self.pending -= 1
        self.send_warp(beats)

    @property
    def busy(self):
        return bool(self.queue) or self.pending > 0

    def publish(self, kind, beat=None):
        for listener in self.listeners:
            listener(kind, beat)

    def note_result(self, result):
        if result.beat == 7:
            self.warps_returned += 1

    async def _count_credits(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.dut.rst_n.value != 1:
                self.pulses_since_reset = 0
                self.warps_returned = 0
                continue
            if self.dut.req_credit.value == 1:
                self.credits += 1
                self.credit_pulses += 1
                self.pulses_since_reset += 1
                # a warp's credit comes back only in the cycle after its beat 7 result
                if self.pulses_since_reset > WARP_SLOTS + self.warps_returned:
                    self.protocol_errors.append(
                        f"cycle {self.clock.now}: request credit {self.pulses_since_reset} since reset"
                        f" with {self.warps_returned} warps returned"
                    )

    async def _drive(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.idle_drive()
            if self.dut.rst_n.value != 1 or not self.queue:
                continue
            warp = self.queue[0]
            position = 8 - len(warp)
            if position == 0 and self.credits == 0:
                if self.listeners:
                    self.publish("credit_stall")
                continue
            if (warp[0].warp_id, warp[0].beat) in self.blocked:
                continue
            if self.pause_chance and self.rng.random() < self.pause_chance:
                continue
            beat = warp.pop(0)
            if position == 0:
                self.credits -= 1
            if self.noise is not None:
                self._masked_noise(beat)
            self._apply(beat)
            beat.accepted_cycle = self.clock.now
            self.sent.append(beat)
            if self.listeners:
                self.publish("beat", beat)
            if not warp:
                self.queue.pop(0)

    def _apply(self, beat):
        dut = self.dut
        dut.req_valid.value = 1
        dut.req_warp_id.value = beat.warp_id
        dut.req_beat.value = beat.beat
        dut.req_op.value = beat.op
        dut.req_desc_index.value = beat.desc_index
        dut.req_samp_index.value = beat.samp_index
        dut.req_lane_mask.value = beat.lane_mask
        dut.req_coord_s.value = pack_lanes(beat.s)
        dut.req_coord_t.value = pack_lanes(beat.t)
        dut.req_coord_r.value = pack_lanes(beat.r)
        dut.req_lod.value = pack_lanes(beat.lod)
        dut.req_grad.value = pack_grads(beat.grad)


class ResultMonitor:
    """Collects result beats and returns result credits at a chosen rate."""

    def __init__(self, dut, clock, buffer_depth=16, credit_chance=1.0, seed=2):
        self.dut = dut
        self.clock = clock
        self.buffer_depth = buffer_depth
        self.credit_chance = credit_chance
        self.rng = random.Random(seed)
        self.results = []
        self.listeners = []
        self.owed = 0
        self.advertise = 0
        # the block's own result credit count as the port shows it
        self.held = 0
        self.credit_listeners = []
        self.protocol_errors = []
        dut.res_credit.value = 0
        cocotb.start_soon(self._collect())
        cocotb.start_soon(self._credit())

    def reset(self):
        self.owed = 0
        self.held = 0
        self.advertise = self.buffer_depth

    async def _collect(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.dut.rst_n.value == 1 and self.dut.res_valid.value == 1:
                result = Result(
                    warp_id=int(self.dut.res_warp_id.value),
                    beat=int(self.dut.res_beat.value),
                    lane_mask=int(self.dut.res_lane_mask.value),
                    status=int(self.dut.res_status.value),
                    data=int(self.dut.res_data.value),
                    cycle=self.clock.now,
                )
                self.results.append(result)
                self.owed += 1
                self.held -= 1
                if self.held < 0:
                    self.protocol_errors.append(f"cycle {self.clock.now}: result beat sent without a result credit")
                    self.held = 0
                if self.held == 0:
                    for listener in self.credit_listeners:
                        listener(result)
                for listener in self.listeners:
                    listener(result)

    async def _credit(self):
        while True:
            await RisingEdge(self.dut.clk)
            pulse = 0
            if self.dut.rst_n.value == 1:
                if self.advertise:
                    self.advertise -= 1
                    pulse = 1
                elif self.owed and self.rng.random() < self.credit_chance:
                    self.owed -= 1
                    pulse = 1
            self.dut.res_credit.value = pulse
            self.held += pulse
