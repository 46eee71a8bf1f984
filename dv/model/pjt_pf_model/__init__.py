# =============================================================================
# __init__.py : reference model of the particle-flow correlator
# =============================================================================
from .block import Access, Block, BlockResult, CycleInputs, CycleOutputs, Stimulus
from .config import Bank
from .event import EventResult, expected_frame, process_crossing
from .frames import (
    Candidate,
    Jet,
    OutputFrame,
    Track,
    cluster_frame_beats,
    crc16_beats,
    crc16_bytes,
    decode_output_frame,
    encode_output_frame,
    track_frame_beats,
)
from .receivers import ClusterReceiver, TrackReceiver
from .registers import RegisterModel, register_map, write_outcome
from .timing import CrossingTimer, first_crossing_start, groups, header_cycle, latency, verdict

__all__ = [
    "Access",
    "Bank",
    "Block",
    "BlockResult",
    "Candidate",
    "ClusterReceiver",
    "CrossingTimer",
    "CycleInputs",
    "CycleOutputs",
    "EventResult",
    "Jet",
    "OutputFrame",
    "RegisterModel",
    "Stimulus",
    "Track",
    "TrackReceiver",
    "cluster_frame_beats",
    "crc16_beats",
    "crc16_bytes",
    "decode_output_frame",
    "encode_output_frame",
    "expected_frame",
    "first_crossing_start",
    "groups",
    "header_cycle",
    "latency",
    "process_crossing",
    "register_map",
    "track_frame_beats",
    "verdict",
    "write_outcome",
]
