# =============================================================================
# maps.py : synthetic calorimeter region maps
# =============================================================================
import numpy as np

RINGS = 14
SECTORS = 18


class MapMaker:
    """Region maps as (ecal, hcal) pairs of (14, 18) uint8 arrays."""

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)

    @staticmethod
    def empty():
        return np.zeros((RINGS, SECTORS), np.int64), np.zeros((RINGS, SECTORS), np.int64)

    # Pileup noise
    def noise(self, level=4):
        ecal, hcal = self.empty()
        for ring in range(RINGS):
            mean = self.rng.integers(0, level + 1)
            ecal[ring] = self.rng.poisson(mean, SECTORS)
            hcal[ring] = self.rng.poisson(mean // 2 + 1, SECTORS)
        return clip(ecal, hcal)

    # Single shower
    @staticmethod
    def add_shower(ecal, hcal, eta, phi, energy, spread=0.35, hcal_share=0.4):
        for deta in range(-2, 3):
            for dphi in range(-2, 3):
                ring = eta + deta
                if ring < 0 or ring >= RINGS:
                    continue
                weight = spread ** (abs(deta) + abs(dphi))
                value = int(energy * weight)
                sector = (phi + dphi) % SECTORS
                ecal[ring, sector] += int(value * (1 - hcal_share))
                hcal[ring, sector] += int(value * hcal_share)
        return clip(ecal, hcal)

    # Two-prong boosted deposit
    def add_two_prong(self, ecal, hcal, eta, phi, energy):
        deta, dphi = [(0, 1), (1, 0), (1, 1), (1, -1)][self.rng.integers(0, 4)]
        share = self.rng.uniform(0.3, 0.7)
        self.add_shower(ecal, hcal, eta, phi, int(energy * share), spread=0.25)
        ring = min(max(eta + deta, 0), RINGS - 1)
        self.add_shower(ecal, hcal, ring, (phi + dphi) % SECTORS, int(energy * (1 - share)), spread=0.25)
        return clip(ecal, hcal)

    # Random crossing
    def event(self, showers=None, prongs=None):
        ecal, hcal = self.noise(self.rng.integers(1, 8))
        showers = self.rng.integers(0, 6) if showers is None else showers
        prongs = self.rng.integers(0, 3) if prongs is None else prongs
        for _ in range(showers):
            self.add_shower(ecal, hcal, int(self.rng.integers(0, RINGS)), int(self.rng.integers(0, SECTORS)),
                            int(self.rng.integers(20, 500)), spread=self.rng.uniform(0.1, 0.5),
                            hcal_share=self.rng.uniform(0.1, 0.9))
        for _ in range(prongs):
            self.add_two_prong(ecal, hcal, int(self.rng.integers(0, RINGS)), int(self.rng.integers(0, SECTORS)),
                               int(self.rng.integers(60, 500)))
        return ecal, hcal


def clip(ecal, hcal):
    np.clip(ecal, 0, 255, out=ecal)
    np.clip(hcal, 0, 255, out=hcal)
    return ecal, hcal
