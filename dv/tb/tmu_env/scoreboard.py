"""Checks every result beat against the reference model."""
from collections import defaultdict, deque
from dataclasses import dataclass

from model.fp import f16_bits_to_float
from model.tmu import BUS_ERROR, XLATE_FAULT, MemoryView, Prediction

from .memory import RESP_OKAY


class EnvMemory(MemoryView):
    """The model's view of the L2 model and the MMU page tables."""

    def __init__(self, l2, mmu):
        self.l2 = l2
        self.mmu = mmu

    def read(self, pa, length):
        return bytes(self.l2.read(pa, length))

    def bus_error(self, pa):
        return self.l2._resp_for(pa) != RESP_OKAY

    def translate(self, va):
        return self.mmu.translate(va)


@dataclass
class ExpectedRecord:
    record: object
    result_cycle: int


# Results of one warp id return in the order their beats were sent, so expected beats
# wait in one queue per warp id. A beat is predicted when its result arrives, from the
# memory and page tables of that moment, so a test can map a page and replay a parked warp.
class Scoreboard:
    def __init__(self, dut, driver, monitor, model, watchdog=None, log_limit=10, subscribe=True):
        self.dut = dut
        self.driver = driver
        self.model = model
        self.watchdog = watchdog
        self.log_limit = log_limit
        self.queues = defaultdict(deque)
        self.taken = 0
        self.checked = 0
        self.by_status = defaultdict(int)
        self.errors = []
        self.records = []
        self.cancelled = {}
        self.overrides = {}
        self.results = []
        self.mismatch_kinds = defaultdict(int)
        # every checked beat with its result and prediction
        self.checked_listeners = []
        # predictors asked when a status differs from the model's, each (beat, result, expected) -> Prediction or None
        self.alternates = []
        self.alternates_taken = 0
        if subscribe:
            monitor.listeners.append(self.on_result)

    def reset(self):
        """Drops every beat in flight, as a reset of the block does."""
        self._take_sent()
        self.queues.clear()
        self.cancelled.clear()
        self.overrides.clear()

    def _take_sent(self):
        sent = self.driver.sent
        while self.taken < len(sent):
            beat = sent[self.taken]
            self.queues[beat.warp_id].append(beat)
            self.taken += 1

    def cancel(self, warp_id, from_beat):
        """Beats of warp_id from from_beat on are expected as XLATE_FAULT without a record."""
        self.cancelled[warp_id] = from_beat

    def expect(self, warp_id, number, prediction):
        """The next result of beat number of warp_id is expected to be prediction, not the model's."""
        self.overrides[(warp_id, number)] = prediction

    @property
    def outstanding(self):
        self._take_sent()
        return sum(len(queue) for queue in self.queues.values())

    def error(self, message):
        if len(self.errors) < self.log_limit:
            self.dut._log.error(message)
        self.errors.append(message)

    def on_result(self, result):
        self._take_sent()
        if self.watchdog:
            self.watchdog.kick()
        self.results.append(result)
        queue = self.queues[result.warp_id]
        if not queue:
            self.error(f"cycle {result.cycle}: result for warp {result.warp_id} beat {result.beat} with no beat outstanding")
            return
        beat = queue.popleft()
        tag = (
            f"cycle {result.cycle}: warp {result.warp_id} beat {beat.beat}"
            f" (op {beat.op}, descriptor {beat.desc_index}, sampler {beat.samp_index}, mask {beat.lane_mask:#x})"
        )
        if result.beat != beat.beat:
            self.error(f"{tag}: result carries beat {result.beat}")
        if result.lane_mask != beat.lane_mask:
            self.error(f"{tag}: lane mask {result.lane_mask:#x}, sent {beat.lane_mask:#x}")
        cancelled_from = self.cancelled.get(result.warp_id)
        override = self.overrides.pop((result.warp_id, beat.beat), None)
        if override is not None:
            expected = override
            if cancelled_from is not None and beat.beat == 7:
                del self.cancelled[result.warp_id]
        elif cancelled_from is not None and beat.beat >= cancelled_from:
            expected = Prediction(XLATE_FAULT, 0)
            if beat.beat == 7:
                del self.cancelled[result.warp_id]
        else:
            expected = self.model.predict(beat)
            if result.status != expected.status:
                expected = self.alternate(beat, result, expected)
        beat.prediction = expected
        beat.result = result
        for listener in self.checked_listeners:
            listener(beat, result, expected)
        self.checked += 1
        self.by_status[result.status] += 1
        if result.status != expected.status:
            self.error(f"{tag}: status {result.status}, expected {expected.status}")
            return
        if result.data != expected.data:
            if expected.desc is not None:
                desc, samp = expected.desc, expected.samp
                key = f"format {desc.fmt} srgb {desc.srgb} view {desc.view} filters {samp.mag_linear}{samp.min_linear}"
                self.mismatch_kinds[key] += 1
            self.error(f"{tag}: data differs: {describe(result.data, expected)}; {texture(expected)}")
        # a failing fill makes its own record, not one per BUS_ERROR result
        if expected.record is not None and expected.status != BUS_ERROR:
            self.records.append(ExpectedRecord(expected.record, result.cycle))

    def alternate(self, beat, result, expected):
        """The first alternate prediction with the status the block returned, else the model's."""
        for predictor in self.alternates:
            other = predictor(beat, result, expected)
            if other is not None and other.status == result.status:
                self.alternates_taken += 1
                return other
        return expected

    def check(self):
        """Fails the test on any mismatch, on a beat that never returned and on an expectation never used."""
        missing = [
            f"warp {warp_id} beat {beat.beat}" for warp_id, queue in self.queues.items() for beat in queue
        ]
        unused = [f"expected result of warp {w} beat {n} never checked" for w, n in self.overrides]
        unused += [f"warp {w} cancelled from beat {n} never returned beat 7" for w, n in self.cancelled.items()]
        summary = f"{self.checked} results checked, {len(self.errors)} mismatches, {len(missing)} beats without result"
        self.dut._log.info(summary)
        if self.mismatch_kinds:
            self.dut._log.info(f"mismatches by kind: {dict(sorted(self.mismatch_kinds.items()))}")
        assert not self.errors, f"{summary}; first: {self.errors[0]}"
        assert not missing, f"{summary}; first: {missing[0]}"
        assert not unused, f"{summary}; {unused[0]}"


def texture(expected):
    desc, samp = expected.desc, expected.samp
    if desc is None:
        return ""
    return (
        f"texture {desc.width}x{desc.height} layers {desc.layers} levels {desc.levels} format {desc.fmt}"
        f" srgb {desc.srgb} view {desc.view}, sampler mag {samp.mag_linear} min {samp.min_linear}"
        f" mip {samp.mip_mode} address {samp.address_u}/{samp.address_v} aniso {samp.max_aniso}"
    )


def describe(seen, expected):
    parts = []
    for lane in range(4):
        for channel in range(4):
            shift = 64 * lane + 16 * channel
            got = (seen >> shift) & 0xFFFF
            want = (expected.data >> shift) & 0xFFFF
            if got != want:
                plan = expected.lanes[lane].plan if expected.lanes and expected.lanes[lane] else None
                where = f" [level {plan.level} lambda {plan.lam} N {plan.count} blend {plan.frac}]" if plan and channel == 0 else ""
                parts.append(
                    f"lane {lane}{where} {'RGBA'[channel]} {got:#06x} ({f16_bits_to_float(got):.6g})"
                    f" vs {want:#06x} ({f16_bits_to_float(want):.6g})"
                )
    return ", ".join(parts[:6]) + (" ..." if len(parts) > 6 else "")
