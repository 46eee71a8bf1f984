# =============================================================================
# __init__.py : reference model of the jet trigger processor
# =============================================================================
from .block import Block, Crossing, Result, Trace, reset_cycles, run_model
from .cluster import RECIPROCAL, cluster, patches
from .crc import CRC, crc_words, encode_frame
from .network import network_layers, network_score, requantize, score

__all__ = [
    "Block",
    "CRC",
    "Crossing",
    "RECIPROCAL",
    "Result",
    "Trace",
    "cluster",
    "crc_words",
    "encode_frame",
    "network_layers",
    "network_score",
    "patches",
    "requantize",
    "reset_cycles",
    "run_model",
    "score",
]
