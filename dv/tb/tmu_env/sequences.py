"""Shader traffic as pyuvm sequences of warp items."""
from pyuvm import uvm_sequence

from .agents import WarpItem
from .stimulus import warps_of


class WarpSequence(uvm_sequence):
    """Warps given beat by beat, sent in order."""

    def __init__(self, name="warps", warps=(), generation=0):
        super().__init__(name)
        self.warps = [list(beats) for beats in warps]
        self.generation = generation

    def warp_count(self):
        return len(self.warps)

    async def body(self):
        for beats in self.warps:
            item = WarpItem("warp", beats, self.generation)
            await self.start_item(item)
            await self.finish_item(item)


class QuadSequence(WarpSequence):
    """Quads given as beat() keyword dicts, packed eight to a warp with rising warp ids."""

    def __init__(self, name="quads", quads=(), first_warp_id=0, warp_ids=None, generation=0):
        super().__init__(name, warps_of(list(quads), first_warp_id, warp_ids), generation)
