"""Functional cover points of the top-level tests, sampled from the port agents."""
import json
from collections import Counter
from pathlib import Path

from pyuvm import uvm_component, uvm_subscriber

from model.sample import SAMPLE_LOD
from model.texture import (
    BC6H_SF16,
    BC7,
    BC7_SUBSETS,
    BPTC_FORMATS,
    FORMAT_NAMES,
    MIP_LINEAR,
    VIEW_CUBE,
    bc6h_mode,
    bc7_header,
    decode_bptc,
)

from .registers import (
    REG_ERR_COUNT,
    REG_FAULTQ_HEAD0,
    REG_INVALIDATE,
    REG_PARK_CMD,
)

FILTERS = ("nearest", "linear", "trilinear")
ADDRESS_MODES = ("wrap", "mirror", "clamp", "border")
VIEWS = ("2d", "2d_array", "cube")
STATUS_NAMES = ("ok", "desc_error", "bus_error", "xlate_fault", "data_error")
COUNTER_NAMES = (
    "data_sbe",
    "data_dbe",
    "tag_parity",
    "state_parity",
    "tlb_parity",
    "desc_parity",
    "fifo_dbe",
    "req_dbe",
    "bus_error",
    "xlate_fault",
    "desc_error",
    "faultq_overflow",
    "refetch",
    "meta_error",
)
# Kinds that only the injection helpers know about, reported through inject_hook()
INJECTED_KINDS = (
    "data_sbe",
    "data_dbe",
    "tag_parity",
    "state_parity",
    "tlb_parity",
    "desc_parity",
    "fifo_dbe",
    "req_dbe",
    "count_error",
    "miss_entry_error",
)
# Conditions inside the block that a test reports through event_hook()
REPORTED_EVENTS = ("locked_set", "footprint_fifo_full")
PARK_COMMANDS = {1: "replay", 2: "cancel"}
PARK_SLOTS = 16
REG_PARK_INFO = 0x100
INVALIDATES = ("texel_cache", "desc_cache", "tlb")
FILL_LIMIT = 128
LINE_ID_LIMIT = 0x80
RESP_SLVERR = 2
RESP_DECERR = 3
RESULT_FILE = "cover_points.json"
BC6H_NEG_INF = 0xFC00


def bptc_points():
    points = [f"bc7/mode{mode}/subsets{BC7_SUBSETS[mode]}" for mode in range(8)] + ["bc7/reserved"]
    points += [f"bc7/subsets{subsets}/partition{shape}" for subsets in (2, 3) for shape in range(64)]
    points += [f"bc7/mode4/rotation{rotation}" for rotation in range(4)]
    points += [f"bc7/mode4/index_selection{selection}" for selection in range(2)]
    points += [f"bc7/mode5/rotation{rotation}" for rotation in range(4)]
    for name in ("uf16", "sf16"):
        points += [f"bc6h/{name}/mode{mode}" for mode in range(1, 15)] + [f"bc6h/{name}/reserved"]
    points += ["bc6h/neg_inf/whole_block", "bc6h/neg_inf/part_of_block"]
    return points


def cover_points():
    """Every cover point name, in the order of the test plan."""
    points = []
    for fmt in FORMAT_NAMES:
        for filt in FILTERS:
            points += [f"sample/{fmt}/{filt}/{mode}/{view}" for mode in ADDRESS_MODES for view in VIEWS[:2]]
            points.append(f"sample/{fmt}/{filt}/seams/cube")
    points += bptc_points()
    points += [f"aniso/N{count}" for count in range(1, 17)]
    points += [f"status/{name}" for name in STATUS_NAMES]
    points += ["park/parked", "park/parked_in_traffic"]
    for command in PARK_COMMANDS.values():
        points += [f"park/{command}", f"park/{command}_in_traffic"]
    points += [f"invalidate/{name}" for name in INVALIDATES]
    points += [f"inject/{kind}" for kind in INJECTED_KINDS]
    points += ["inject/bus_slverr_fill", "inject/bus_decerr_fill", "inject/bus_error_table"]
    points += ["inject/xlate_not_mapped", "inject/xlate_permission"]
    points += [f"counter/{name}" for name in COUNTER_NAMES]
    points += [f"resource/{name}" for name in REPORTED_EVENTS]
    points += ["resource/fills_128"]
    points += ["credits/request_exhausted", "credits/result_exhausted"]
    points += ["reset/mid_traffic"]
    return points


POINTS = cover_points()
# Counts of every test of this simulation, so the file written last holds them all
TOTALS = Counter()


def hit(name, count=1):
    if name not in POINTS:
        raise KeyError(f"no cover point {name}")
    TOTALS[name] += count


def inject_hook(kind):
    """Called by an injection helper for every error it places in the block."""
    hit(f"inject/{kind}")


def event_hook(name):
    """Called by a test when it has brought about a condition that no port shows."""
    hit(f"resource/{name}")


def flush(path=RESULT_FILE):
    Path(path).write_text(json.dumps({name: TOTALS[name] for name in POINTS}, indent=0) + "\n")


def bc7_block_points(block):
    header = bc7_header(block)
    if header.mode is None:
        return ["bc7/reserved"]
    points = [f"bc7/mode{header.mode}/subsets{header.subsets}"]
    if header.subsets > 1:
        points.append(f"bc7/subsets{header.subsets}/partition{header.partition}")
    if header.mode in (4, 5):
        points.append(f"bc7/mode{header.mode}/rotation{header.rotation}")
    if header.mode == 4:
        points.append(f"bc7/mode4/index_selection{header.index_selection}")
    return points


def bc6h_block_points(fmt, block):
    mode = bc6h_mode(block)
    name = "sf16" if fmt == BC6H_SF16 else "uf16"
    return [f"bc6h/{name}/reserved" if mode is None else f"bc6h/{name}/mode{mode}"]


def neg_inf_point(fmt, block, n):
    """The -Inf point of a texel that decoded to -Inf, by whether its channel is -Inf over the whole block."""
    texel = decode_bptc(fmt, block, n)
    for channel in range(3):
        if texel[channel] == BC6H_NEG_INF:
            every = all(decode_bptc(fmt, block, other)[channel] == BC6H_NEG_INF for other in range(16))
            return "bc6h/neg_inf/whole_block" if every else "bc6h/neg_inf/part_of_block"
    return None


def bptc_hits(fmt, texels):
    """Points of the BC6H and BC7 texels a checked result read, each block counted once."""
    blocks = {}
    for block, n in texels:
        blocks.setdefault(block, set()).add(n)
    for block, indices in blocks.items():
        points = bc7_block_points(block) if fmt == BC7 else bc6h_block_points(fmt, block)
        if fmt == BC6H_SF16:
            points += {point for point in (neg_inf_point(fmt, block, n) for n in indices) if point}
        for point in points:
            hit(point)


def filter_mode(samp):
    if samp.mip_mode == MIP_LINEAR:
        return "trilinear"
    if samp.mag_linear or samp.min_linear:
        return "linear"
    return "nearest"


class CoverageCollector(uvm_component):
    """Subscribes to the agents' analysis ports and counts the cover points."""

    def build_phase(self):
        self.results_export = uvm_subscriber.uvm_AnalysisImp("results_export", self, self.write_checked)
        self.request_export = uvm_subscriber.uvm_AnalysisImp("request_export", self, self.write_request)
        self.credit_export = uvm_subscriber.uvm_AnalysisImp("credit_export", self, self.write_credit)
        self.memory_export = uvm_subscriber.uvm_AnalysisImp("memory_export", self, self.write_memory)
        self.walk_export = uvm_subscriber.uvm_AnalysisImp("walk_export", self, self.write_walk)
        self.apb_export = uvm_subscriber.uvm_AnalysisImp("apb_export", self, self.write_apb)
        # beats sent and not yet answered per warp id, from the scoreboard
        self.outstanding = dict
        self.fills = set()
        self.slot_warps = {}

    def in_flight(self, other_than=None):
        return sum(count for warp_id, count in self.outstanding().items() if warp_id != other_than)

    def report_phase(self):
        flush()

    # Results

    def write_checked(self, checked):
        beat, result, expected = checked
        if result.status < len(STATUS_NAMES):
            hit(f"status/{STATUS_NAMES[result.status]}")
        if result.status != 0 or expected.desc is None or not beat.lane_mask:
            return
        desc, samp = expected.desc, expected.samp
        if desc.fmt < len(FORMAT_NAMES) and samp.address_u < len(ADDRESS_MODES) and desc.view < len(VIEWS):
            # Cube faces join without address modes
            mode = "seams" if desc.view == VIEW_CUBE else ADDRESS_MODES[samp.address_u]
            hit(f"sample/{FORMAT_NAMES[desc.fmt]}/{filter_mode(samp)}/{mode}/{VIEWS[desc.view]}")
        if desc.fmt in BPTC_FORMATS:
            bptc_hits(desc.fmt, (expected.blocks or {}).values())
        if beat.op == SAMPLE_LOD:
            return
        for lane, prediction in enumerate(expected.lanes or []):
            plan = getattr(prediction, "plan", None)
            if beat.lane_mask >> lane & 1 and plan is not None and 1 <= plan.count <= 16:
                hit(f"aniso/N{plan.count}")

    def write_request(self, event):
        if event.kind == "credit_stall":
            hit("credits/request_exhausted")

    def write_credit(self, event):
        if self.in_flight() > 0:
            hit("credits/result_exhausted")

    # Memory side

    def write_memory(self, event):
        burst = event.burst
        if event.kind == "reset":
            hit("reset/mid_traffic")
            self.fills.clear()
            return
        line_fill = burst.arid < LINE_ID_LIMIT
        if event.kind == "ar":
            if line_fill:
                self.fills.add(burst.arid)
                if len(self.fills) >= FILL_LIMIT:
                    hit("resource/fills_128")
            return
        self.fills.discard(burst.arid)
        if burst.resp in (RESP_SLVERR, RESP_DECERR):
            if burst.arid > LINE_ID_LIMIT:
                hit("inject/bus_error_table")
            elif line_fill:
                hit("inject/bus_slverr_fill" if burst.resp == RESP_SLVERR else "inject/bus_decerr_fill")

    def write_walk(self, event):
        if event.fault == 1:
            hit("inject/xlate_not_mapped")
        elif event.fault == 2:
            hit("inject/xlate_permission")

    # Registers

    def write_apb(self, transfer):
        address = transfer.address & 0xFFC
        if transfer.error:
            return
        if transfer.write:
            if address == REG_PARK_CMD:
                self.park_command(transfer.data & 0xF, (transfer.data >> 4) & 3)
            elif address == REG_INVALIDATE:
                for bit, name in enumerate(INVALIDATES):
                    if transfer.data >> bit & 1:
                        hit(f"invalidate/{name}")
            return
        if address == REG_FAULTQ_HEAD0 and transfer.data >> 31 & 1 and transfer.data >> 24 & 1:
            self.parked(transfer.data >> 20 & 0xF, transfer.data >> 11 & 0x3F)
        elif REG_PARK_INFO <= address < REG_PARK_INFO + 16 * PARK_SLOTS and address % 16 == 0:
            if transfer.data >> 31 & 1:
                self.parked((address - REG_PARK_INFO) // 16, transfer.data >> 5 & 0x3F)
        index = (address - REG_ERR_COUNT) // 4
        if address >= REG_ERR_COUNT and index < len(COUNTER_NAMES) and transfer.data:
            hit(f"counter/{COUNTER_NAMES[index]}")

    # A park or a command counts as in traffic when another warp has beats in flight
    def parked(self, slot, warp_id):
        self.slot_warps[slot] = warp_id
        hit("park/parked")
        if self.in_flight(other_than=warp_id):
            hit("park/parked_in_traffic")

    def park_command(self, slot, command):
        name = PARK_COMMANDS.get(command)
        if name is None:
            return
        hit(f"park/{name}")
        warp_id = self.slot_warps.pop(slot, None)
        if warp_id is not None and self.in_flight(other_than=warp_id):
            hit(f"park/{name}_in_traffic")

    def reset_seen(self):
        if self.in_flight() > 0:
            hit("reset/mid_traffic")
