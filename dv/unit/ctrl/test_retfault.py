"""Result return and fault manager tests: credits, data clearing, parking, commands and the fault queue."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from bench_inputs import zero_inputs

STATUS_OK = 0
STATUS_DESC_ERROR = 1
STATUS_XLATE_FAULT = 3
FAULT_XLATE = 6
CMD_REPLAY = 1
CMD_CANCEL = 2
CNT_FAULTQ_OVERFLOW = 11
EVENT_W = 5
PARK_SLOTS = 16
FAULTQ_DEPTH = 64
REC_W = 93


def pack_record(record):
    """fault_rec_t as a packed vector, first field most significant."""
    value = record["kind"]
    for field, width in (("slot", 5), ("beat", 3), ("warp_id", 6), ("mask", 4), ("id_desc_index", 16),
                         ("status", 3), ("parked", 1), ("park_slot", 4), ("address", 48)):
        value = (value << width) | record.get(field, 0)
    return value


def unpack_record(value):
    record = {}
    for field, width in reversed((("kind", 3), ("slot", 5), ("beat", 3), ("warp_id", 6), ("mask", 4),
                                  ("id_desc_index", 16), ("status", 3), ("parked", 1), ("park_slot", 4),
                                  ("address", 48))):
        record[field] = value & ((1 << width) - 1)
        value >>= width
    return record


def expected_data(result):
    """Result data as the specification defines it: zero for errors and for masked-off lanes."""
    if result["xlate"] or result["status"] != STATUS_OK:
        return 0
    data = 0
    for lane in range(4):
        if (result["mask"] >> lane) & 1:
            data |= result["data"] & (((1 << 64) - 1) << (64 * lane))
    return data


class RetEnv:
    """Drives results, credits, records and commands at falling edges and watches every output."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.results = deque()
        self.records = [deque() for _ in range(4)]
        self.credits = 0
        self.sent = []
        self.dones = []
        self.holds = []
        self.commands = []
        self.overflow_events = 0
        self.cycle = 0
        self.idle = 0
        self.current = None
        self.current_records = [None] * 4
        self.accepted_records = []
        self.result_moved = False
        self.record_moved = [False] * 4

    async def reset(self):
        dut = self.dut
        zero_inputs(dut)
        dut.rst_n.value = 0
        dut.clk.value = 0
        # Reset and a low clock come before the clock starts, so that its first edge rises and sees reset
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def result(self, slot, beat, warp_id=0, mask=0xF, status=STATUS_OK, xlate=False, va=0):
        item = {"slot": slot, "beat": beat, "warp_id": warp_id, "mask": mask, "status": status,
                "xlate": xlate, "va": va, "data": self.rng.getrandbits(256)}
        self.results.append(item)
        return item

    async def tick(self, cycles=1, pop=False, clear=False, command=None):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1

            # Transfers made at the edge just past
            if self.result_moved:
                self.current = None
            for source in range(4):
                if self.record_moved[source]:
                    self.accepted_records.append(self.current_records[source])
                    self.current_records[source] = None

            # Outputs of this cycle
            if int(dut.res_valid.value):
                self.sent.append({"warp_id": int(dut.res_warp_id.value), "beat": int(dut.res_beat.value),
                                  "mask": int(dut.res_lane_mask.value), "status": int(dut.res_status.value),
                                  "data": int(dut.res_data.value), "cycle": self.cycle})
            if int(dut.ret_done_valid.value):
                self.dones.append((int(dut.ret_done_slot.value), int(dut.ret_done_beat.value),
                                   int(dut.ret_done_dropped.value)))
            if int(dut.mgr_hold_valid.value):
                self.holds.append((int(dut.mgr_hold_slot.value), int(dut.mgr_hold_beat.value)))
            if int(dut.mgr_cmd_valid.value):
                self.commands.append((int(dut.mgr_cmd.value), int(dut.mgr_cmd_slot.value), self.cycle))
            self.overflow_events += (int(dut.mgr_err.value) >> (EVENT_W * CNT_FAULTQ_OVERFLOW)) & ((1 << EVENT_W) - 1)

            # Inputs for the coming edge
            if self.current is None and self.results:
                self.current = self.results.popleft()
            dut.result_valid.value = int(self.current is not None)
            if self.current is not None:
                item = self.current
                dut.result_slot.value = item["slot"]
                dut.result_beat.value = item["beat"]
                dut.result_warp_id.value = item["warp_id"]
                dut.result_lane_mask.value = item["mask"]
                dut.result_status.value = item["status"]
                dut.result_xlate_fault.value = int(item["xlate"])
                dut.result_fault_va.value = item["va"]
                dut.result_data.value = item["data"]
            valid = 0
            data = 0
            for source in range(4):
                if self.current_records[source] is None and self.records[source]:
                    self.current_records[source] = self.records[source].popleft()
                if self.current_records[source] is not None:
                    valid |= 1 << source
                    data |= pack_record(self.current_records[source]) << (REC_W * source)
            dut.rec_valid.value = valid
            dut.rec_data.value = data
            dut.res_credit.value = 0
            if self.credits:
                dut.res_credit.value = 1
                self.credits -= 1
            dut.mgr_idle.value = self.idle
            dut.mgr_pop.value = int(pop)
            dut.mgr_clear_overflow.value = int(clear)
            dut.mgr_cmd_in_valid.value = int(command is not None)
            if command is not None:
                dut.mgr_cmd_in.value, dut.mgr_cmd_in_park_slot.value = command
            pop = clear = False
            command = None

            # Readies settle on the inputs just driven
            await ReadOnly()
            self.result_moved = self.current is not None and bool(int(dut.result_ready.value))
            ready = int(dut.rec_ready.value)
            self.record_moved = [self.current_records[source] is not None and bool((ready >> source) & 1)
                                 for source in range(4)]

    async def drain(self, cycles=20):
        await self.tick(cycles)

    def head(self):
        assert int(self.dut.mgr_head_valid.value)
        return unpack_record(int(self.dut.mgr_head.value))


def check_sent(sent, result):
    assert sent["warp_id"] == result["warp_id"] and sent["beat"] == result["beat"]
    assert sent["mask"] == result["mask"]
    status = STATUS_XLATE_FAULT if result["xlate"] else result["status"]
    assert sent["status"] == status
    assert sent["data"] == expected_data(result), "result data not cleared as specified"


@cocotb.test()
async def results_wait_for_credits(dut):
    """No result leaves without a credit, none is lost, and data is cleared by mask and status."""
    env = RetEnv(dut, seed=1)
    await env.reset()
    results = [env.result(slot=3, beat=beat, warp_id=17, mask=env.rng.randrange(16),
                          status=STATUS_DESC_ERROR if beat == 4 else STATUS_OK) for beat in range(8)]
    await env.tick(30)
    assert not env.sent and not env.dones
    env.credits = 3
    await env.tick(30)
    assert len(env.sent) == 3
    env.credits = 10
    await env.tick(30)
    assert len(env.sent) == 8
    for sent, result in zip(env.sent, results):
        check_sent(sent, result)
    assert env.dones == [(3, beat, 0) for beat in range(8)]


@cocotb.test()
async def fault_parks_warp(dut):
    """A faulted beat parks its warp, later beats drop, and REPLAY waits for idle."""
    env = RetEnv(dut, seed=2)
    await env.reset()
    env.credits = 100
    env.idle = 0
    before = [env.result(slot=9, beat=beat, warp_id=33) for beat in range(2)]
    env.result(slot=9, beat=2, warp_id=33, xlate=True, va=0x1234_5678_9A80)
    env.result(slot=9, beat=3, warp_id=33)
    env.result(slot=9, beat=4, warp_id=33, xlate=True, va=0x1111)
    other = env.result(slot=1, beat=0, warp_id=2)
    await env.tick(30)
    assert len(env.sent) == 3
    check_sent(env.sent[0], before[0])
    check_sent(env.sent[1], before[1])
    check_sent(env.sent[2], other)
    assert env.dones == [(9, 0, 0), (9, 1, 0), (9, 2, 1), (9, 3, 1), (9, 4, 1), (1, 0, 0)]
    assert env.holds == [(9, 2)]
    assert int(dut.mgr_parked.value) == 1 << 9
    assert int(dut.mgr_count.value) == 1
    record = env.head()
    park = record["park_slot"]
    assert int(dut.mgr_park_valid.value) == 1 << park
    assert (int(dut.mgr_park_warp_slot.value) >> (5 * park)) & 0x1F == 9
    assert (int(dut.mgr_park_warp_id.value) >> (6 * park)) & 0x3F == 33
    assert (int(dut.mgr_park_beat.value) >> (3 * park)) & 0x7 == 2
    assert (int(dut.mgr_park_va.value) >> (48 * park)) & ((1 << 48) - 1) == 0x1234_5678_9A80
    assert record["kind"] == FAULT_XLATE and record["status"] == STATUS_XLATE_FAULT
    assert record["parked"] == 1
    assert (record["slot"], record["beat"], record["warp_id"]) == (9, 2, 33)
    assert record["address"] == 0x1234_5678_9A80

    # The command waits for idle, then goes out once and frees the park slot
    await env.tick(1, command=(CMD_REPLAY, park))
    await env.tick(20)
    assert not env.commands
    env.idle = 1 << 9
    await env.tick(10)
    assert [command[:2] for command in env.commands] == [(CMD_REPLAY, 9)]
    assert int(dut.mgr_parked.value) == 0 and int(dut.mgr_park_valid.value) == 0

    # A command for an empty park slot is ignored
    await env.tick(1, command=(CMD_CANCEL, park))
    await env.tick(10)
    assert len(env.commands) == 1


@cocotb.test()
async def no_free_park_slot(dut):
    """With all 16 park slots taken, a faulted beat is sent as XLATE_FAULT with an unparked record."""
    env = RetEnv(dut, seed=3)
    await env.reset()
    env.credits = 100
    for slot in range(PARK_SLOTS):
        env.result(slot=slot, beat=0, warp_id=slot, xlate=True, va=0x1000 * slot)
    await env.tick(40)
    assert int(dut.mgr_park_valid.value) == 0xFFFF
    assert not env.sent
    faulted = env.result(slot=20, beat=5, warp_id=7, xlate=True, va=0xABC00)
    await env.tick(20)
    assert len(env.sent) == 1
    check_sent(env.sent[0], faulted)
    assert env.dones[-1] == (20, 5, 0)
    assert int(dut.mgr_count.value) == PARK_SLOTS + 1
    park_of = {}
    for slot in range(PARK_SLOTS):
        record = env.head()
        assert record["parked"] == 1 and record["slot"] == slot
        park_of[slot] = record["park_slot"]
        await env.tick(1, pop=True)
        await env.tick(1)
    assert sorted(park_of.values()) == list(range(PARK_SLOTS))
    record = env.head()
    assert record["parked"] == 0 and record["kind"] == FAULT_XLATE and record["address"] == 0xABC00

    # A second command to a slot whose first one waits is ignored
    await env.tick(1, command=(CMD_CANCEL, park_of[4]))
    await env.tick(1, command=(CMD_REPLAY, park_of[4]))
    env.idle = (1 << 32) - 1
    await env.tick(10)
    assert [command[:2] for command in env.commands] == [(CMD_CANCEL, 4)]


@cocotb.test()
async def queue_order_and_overflow(dut):
    """Records from every source are kept in arrival order up to 64, then dropped with overflow."""
    env = RetEnv(dut, seed=4)
    await env.reset()
    made = []
    for index in range(70):
        record = {"kind": env.rng.randrange(8), "slot": env.rng.randrange(32), "beat": index % 8,
                  "warp_id": index % 64, "mask": env.rng.randrange(16),
                  "id_desc_index": index, "status": env.rng.randrange(5),
                  "parked": 0, "park_slot": 0, "address": env.rng.getrandbits(48)}
        env.records[env.rng.randrange(4)].append(record)
        made.append(record)
    await env.tick(120)
    assert len(env.accepted_records) == 70
    assert int(dut.mgr_count.value) == FAULTQ_DEPTH
    assert int(dut.mgr_overflow.value) == 1
    assert env.overflow_events == 6
    kept = env.accepted_records[:FAULTQ_DEPTH]

    # A record made in the cycle of a pop of a full queue is kept
    extra = dict(made[0], id_desc_index=999)
    env.records[2].append(extra)
    await env.tick(1, pop=True)
    await env.tick(3)
    assert int(dut.mgr_count.value) == FAULTQ_DEPTH
    kept = kept[1:] + [extra]

    await env.tick(1, clear=True)
    await env.tick(2)
    assert int(dut.mgr_overflow.value) == 0
    for index, record in enumerate(kept):
        assert env.head() == record, f"record {index} out of order"
        await env.tick(1, pop=(index % 2 == 0))
        if index % 2:
            await env.tick(1, pop=True)
        await env.tick(1)
    assert int(dut.mgr_count.value) == 0 and int(dut.mgr_head_valid.value) == 0
