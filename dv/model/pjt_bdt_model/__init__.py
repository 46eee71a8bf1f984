# =============================================================================
# __init__.py : reference model of the trigger classifier
# =============================================================================
from .classifier import ApbAccess, Classifier, Crossing, Record, Result, latency, reset_cycles
from .features import feature_vectors, global_top, jet_sums, mht, pack_jet, pair_mass, phi_distance, unpack_jets
from .registers import Bank, decode
from .tables import COS, MASS, SIN, mass_table, sector_trig
from .trees import Ensemble, decisions, engine_sums, node_word, tree_sums, walk

__all__ = [
    "ApbAccess",
    "Bank",
    "COS",
    "Classifier",
    "Crossing",
    "Ensemble",
    "MASS",
    "Record",
    "Result",
    "SIN",
    "decisions",
    "decode",
    "engine_sums",
    "feature_vectors",
    "global_top",
    "jet_sums",
    "latency",
    "mass_table",
    "mht",
    "node_word",
    "pack_jet",
    "pair_mass",
    "phi_distance",
    "reset_cycles",
    "sector_trig",
    "tree_sums",
    "unpack_jets",
    "walk",
]
