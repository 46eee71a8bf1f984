# =============================================================================
# sequences.py : stream and register sequences
# =============================================================================
from pyuvm import uvm_sequence

from .agents import ApbItem, StreamItem
from .stimulus import REGISTER_OFFSETS, ApbOp


class StreamSeq(uvm_sequence):
    """Hands one scenario's pin stream to a stream driver."""

    def __init__(self, name, scenario):
        super().__init__(name)
        self.scenario = scenario

    async def body(self):
        item = StreamItem("stream", self.scenario)
        await self.start_item(item)
        await self.finish_item(item)


class ApbSeq(uvm_sequence):
    """Register accesses in order, timed ones at their own cycle."""

    def __init__(self, name, ops):
        super().__init__(name)
        self.ops = ops

    async def body(self):
        for op in self.ops:
            item = ApbItem(op.label or "access", op)
            await self.start_item(item)
            await self.finish_item(item)


def readback_ops():
    return [ApbOp(False, offset, label="readback") for offset in REGISTER_OFFSETS]
