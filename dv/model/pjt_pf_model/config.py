# =============================================================================
# config.py : shadowed configuration bank of one epoch
# =============================================================================
from dataclasses import dataclass, field

MAX_CALO = 4
MAX_TRACK = 4
WEIGHTS = 64
WEIGHT_ONE = 256
CALO_SCALE_ONE = 128


@dataclass
class Bank:
    """Every RW-S register of 8.2 with its reset value (8.3)."""

    calo_mask: int = 0
    track_mask: int = 0
    eta_offset: list = field(default_factory=lambda: [0] * MAX_CALO)
    quality_min: int = 0
    pt_min: int = 0
    vertex_pt_cap: int = 0x1FFF
    vertex_min: int = 1
    dz_max: int = 32
    dr2_link: int = 64
    calo_scale: int = CALO_SCALE_ONE
    neutral_min: int = 1
    dr2_puppi: int = 255
    dr2_min: int = 1
    puppi_pt_cap: int = 255
    alpha_offset: int = 0
    puppi_min: int = 1
    weight: list = field(default_factory=lambda: [WEIGHT_ONE] * WEIGHTS)

    def copy(self):
        return Bank(**{**self.__dict__, "eta_offset": list(self.eta_offset), "weight": list(self.weight)})
