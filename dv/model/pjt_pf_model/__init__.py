# =============================================================================
# __init__.py : reference model of the particle-flow correlator
# =============================================================================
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
from .registers import RegisterModel, register_map, write_outcome
from .timing import CrossingTimer, first_crossing_start, groups, header_cycle, latency, verdict

__all__ = [
    "Bank",
    "Candidate",
    "CrossingTimer",
    "EventResult",
    "Jet",
    "OutputFrame",
    "RegisterModel",
    "Track",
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
