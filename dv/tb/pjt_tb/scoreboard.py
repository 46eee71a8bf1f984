# =============================================================================
# scoreboard.py : frame, latency, invariant and register checks
# =============================================================================
import numpy as np
from pyuvm import uvm_component

from .stimulus import (CONTROL, CROSSING, HEADER_DELAY, LATENCY, RESET_CYCLES, RESYNC, RINGS,
                       SECTORS)

BEATS = 7
JETS = 6
STRICT = ((-1, -1), (-1, 0), (-1, 1), (0, -1))
EQUAL = ((0, 1), (1, -1), (1, 0), (1, 1))


# -----------------------------------------------------------------------------
# Beat fields
# -----------------------------------------------------------------------------
def header_fields(beat):
    return {
        "bc": beat & 0xFFF,
        "empty": (beat >> 12) & 1,
        "orbit_start": (beat >> 13) & 1,
        "tag_build": (beat >> 14) & 1,
        "epoch": (beat >> 15) & 1,
        "bad_mask": (beat >> 16) & 0x3FFFF,
        "link_mask": (beat >> 34) & 0x3FFFF,
        "jet_count": (beat >> 52) & 0x7,
        "reserved": beat >> 55,
    }


def jet_fields(beat):
    return {
        "valid": beat & 1,
        "eta": (beat >> 1) & 0xF,
        "phi": (beat >> 5) & 0x1F,
        "et": (beat >> 10) & 0x1FFF,
        "veto": (beat >> 23) & 1,
        "score": (beat >> 24) & 0xFF,
        "reserved": beat >> 32,
    }


def describe(frame):
    cycle, beats = frame
    text = f"cycle {cycle} header {header_fields(beats[0])}"
    for index, beat in enumerate(beats[1:]):
        if beat:
            jet = jet_fields(beat)
            text += (f"\n    jet {index + 1}: eta {jet['eta']} phi {jet['phi']} et {jet['et']}"
                     f" veto {jet['veto']} score {jet['score']}")
    return text


def extract_frames(recorder, errors):
    """Cut the output trace into seven-beat frames."""
    frames = []
    valid = recorder.out_valid
    data = recorder.out_data
    cycle = 1
    count = len(valid)
    while cycle < count:
        if not valid[cycle]:
            if data[cycle]:
                errors.append(f"cycle {cycle}: out_data {data[cycle]:#x} with out_valid low")
            cycle += 1
            continue
        end = cycle
        while end < count and valid[end]:
            if not recorder.rst_n[end] and end > RESET_CYCLES:
                errors.append(f"cycle {end}: out_valid high while rst_n is low")
            end += 1
        # A frame may be cut short by reset, and then it is not completed
        cut_by_reset = end < count and not recorder.rst_n[end]
        if ((end - cycle) % BEATS and not cut_by_reset) or end == count:
            errors.append(f"cycle {cycle}: run of {end - cycle} beats is not whole frames")
        for first in range(cycle, end - BEATS + 1, BEATS):
            frames.append((first, list(data[first:first + BEATS])))
        cycle = end
    return frames


# -----------------------------------------------------------------------------
# Independent clustering checks
# -----------------------------------------------------------------------------
def subtracted_map(ecal, hcal, threshold):
    try:
        from pjt_model.cluster import pileup

        energy = pileup(ecal[None], hcal[None], np.array([threshold]))[0][0]
        return np.asarray(energy, np.int64)
    except ImportError:
        raw = ecal + hcal
        energy = np.zeros_like(raw)
        for ring in range(RINGS):
            below = raw[ring] < threshold
            count = int(below.sum())
            recip = 0 if count == 0 else (8192 + count) // (2 * count)
            mean = (int(raw[ring][below].sum()) * recip + 2048) >> 12
            energy[ring] = np.maximum(0, raw[ring] - mean)
        return energy


def at(energy, eta, phi):
    if eta < 0 or eta >= RINGS:
        return 0
    return int(energy[eta, phi % SECTORS])


def window(energy, eta, phi, half):
    return sum(at(energy, eta + deta, phi + dphi)
               for deta in range(-half, half + 1) for dphi in range(-half, half + 1))


def is_seed(energy, eta, phi, threshold):
    value = at(energy, eta, phi)
    if value < threshold or value == 0:
        return False
    if any(value <= at(energy, eta + deta, phi + dphi) for deta, dphi in STRICT):
        return False
    return all(value >= at(energy, eta + deta, phi + dphi) for deta, dphi in EQUAL)


def check_jets(frame, energy, cfg, tag_build, label):
    """Local maximum, tie rule, sums, veto, order and the top six."""
    errors = []
    beats = frame[1]
    header = header_fields(beats[0])
    threshold = cfg["threshold"]
    fraction = cfg["fraction"]
    jets = [jet_fields(beat) for beat in beats[1:]]
    valid = [jet for jet in jets if jet["valid"]]
    if any(jets[index]["valid"] == 0 and beats[1 + index] for index in range(JETS)):
        errors.append(f"{label}: a jet slot without VALID is not all zero")
    if [jet["valid"] for jet in jets] != [1] * len(valid) + [0] * (JETS - len(valid)):
        errors.append(f"{label}: valid jets are not the leading slots")
    if header["jet_count"] != len(valid):
        errors.append(f"{label}: JET_COUNT {header['jet_count']} with {len(valid)} valid jets")
    positions = set()
    for index, jet in enumerate(valid):
        eta, phi = jet["eta"], jet["phi"]
        where = f"{label} jet {index + 1} at eta {eta} phi {phi}"
        if eta >= RINGS or phi >= SECTORS:
            errors.append(f"{where}: outside the map")
            continue
        if (eta, phi) in positions:
            errors.append(f"{where}: region seeds two jets")
        positions.add((eta, phi))
        if not is_seed(energy, eta, phi, threshold):
            errors.append(f"{where}: not a local maximum under the tie rule (E {at(energy, eta, phi)})")
        sum3 = window(energy, eta, phi, 1)
        sum5 = window(energy, eta, phi, 2)
        if jet["et"] != sum3:
            errors.append(f"{where}: ET {jet['et']}, 3x3 sum {sum3}")
        if jet["veto"] != int(64 * (sum5 - sum3) > fraction * sum3):
            errors.append(f"{where}: veto {jet['veto']} against sums {sum3} {sum5} fraction {fraction}")
        if (not tag_build or index >= 4) and jet["score"]:
            errors.append(f"{where}: score {jet['score']} must be zero")
    seeds = [(window(energy, eta, phi, 1), eta, phi) for eta in range(RINGS) for phi in range(SECTORS)
             if is_seed(energy, eta, phi, threshold)]
    seeds.sort(key=lambda item: (-item[0], item[1], item[2]))
    expected = seeds[:JETS]
    seen = [(jet["et"], jet["eta"], jet["phi"]) for jet in valid]
    if seen != expected:
        errors.append(f"{label}: jets {seen}, sorted top six {expected}")
    return errors


# -----------------------------------------------------------------------------
# Scoreboard
# -----------------------------------------------------------------------------
class Scoreboard(uvm_component):
    def connect_phase(self):
        self.errors = []
        self.notes = []
        self.result = None
        self.frames = []
        self.latencies = set()
        self.jets_checked = 0
        self.registers_compared = 0

    def error(self, text):
        if len(self.errors) < 400:
            self.errors.append(text)

    def check(self, recorder, scenario, readback_from, extra_checks=()):
        from pjt_model import Trace, run_model

        self.recorder = recorder
        self.scenario = scenario
        tag = scenario.tag_build
        frames = extract_frames(recorder, self.errors)
        self.frames = frames

        # Reference model on the recorded trace
        valid, data = recorder.unpack_links()
        trace = Trace(np.array(recorder.rst_n, np.uint8), valid, data,
                      np.array(recorder.marker, np.uint8), list(recorder.writes))
        result = run_model(trace, bool(tag))
        self.result = result
        self.compare_frames(frames, [(int(cycle), [int(beat) for beat in beats])
                                     for cycle, beats in result.frames])

        # Crossing schedule, latency and invariants
        resyncs = [cycle for cycle, addr, value, strobe in recorder.writes
                   if (addr & 0xFFC) == CONTROL and value & RESYNC and strobe & 1]
        expected = scenario.expected_crossings(resyncs, recorder.cycles)
        self.check_schedule(frames, expected)

        # Registers at the end
        self.check_registers(recorder, readback_from, result.registers)

        for extra in extra_checks:
            for text in extra(self) or ():
                self.error(text)
        self.logger.info(f"{len(frames)} frames, {len(expected)} crossings expected, "
                         f"latencies {sorted(self.latencies)}, {self.jets_checked} jets and "
                         f"{self.registers_compared} registers checked")

    def compare_frames(self, frames, model_frames):
        if len(frames) != len(model_frames):
            self.error(f"{len(frames)} frames seen, model has {len(model_frames)}")
        shown = 0
        for index, (seen, model) in enumerate(zip(frames, model_frames)):
            if seen[0] != model[0] or seen[1] != model[1]:
                shown += 1
                if shown <= 6:
                    self.error(f"frame {index} differs\n  seen     {describe(seen)}\n"
                               f"  expected {describe(model)}")
        if shown > 6:
            self.error(f"{shown} frames differ from the model in all")
        if len(frames) != len(model_frames):
            seen_cycles = {frame[0] for frame in frames}
            model_cycles = {frame[0] for frame in model_frames}
            self.error(f"frames only seen at {sorted(seen_cycles - model_cycles)[:10]}, "
                       f"only expected at {sorted(model_cycles - seen_cycles)[:10]}")

    def check_schedule(self, frames, expected):
        scenario = self.scenario
        tag = scenario.tag_build
        if len(frames) != len(expected):
            self.error(f"{len(frames)} frames for {len(expected)} started crossings")
        for index, (frame, (n, bc, start)) in enumerate(zip(frames, expected)):
            header = header_fields(frame[1][0])
            label = f"crossing {n} (bc {bc}, s {start})"
            if header["bc"] != bc:
                self.error(f"{label}: frame {index} carries bc {header['bc']}")
            if frame[0] != start + HEADER_DELAY[tag]:
                self.error(f"{label}: header in cycle {frame[0]}, expected {start + HEADER_DELAY[tag]}")
            if header["tag_build"] != tag:
                self.error(f"{label}: TAG_BUILD bit {header['tag_build']}")
            if header["orbit_start"] != int(n in scenario.orbit_starts):
                self.error(f"{label}: ORBIT_START {header['orbit_start']}")
            if header["reserved"]:
                self.error(f"{label}: reserved header bits set")
            if header["empty"] and any(frame[1][1:]):
                self.error(f"{label}: empty frame with jet beats")
            if header["empty"] != int(bool(header["bad_mask"] & ~header["link_mask"] & 0x3FFFF)):
                self.error(f"{label}: EMPTY {header['empty']} against masks "
                           f"{header['bad_mask']:#x} {header['link_mask']:#x}")
            word13 = scenario.latest_word13(n, header["link_mask"])
            if word13 is not None:
                latency = frame[0] + BEATS - 1 - word13
                self.latencies.add(latency)
                live = [link for link in range(SECTORS) if link not in scenario.dead
                        and not (header["link_mask"] >> link) & 1]
                limit = LATENCY[tag] + scenario.extra + int(min(scenario.offsets[live]))
                if latency != limit:
                    self.error(f"{label}: latency {latency}, expected {limit}")
            if not header["empty"]:
                cfg = scenario.config_of(n)
                ecal, hcal = scenario.raw_map(n, header["link_mask"])
                energy = subtracted_map(ecal, hcal, cfg["threshold"])
                self.jets_checked += header["jet_count"]
                for text in check_jets(frame, energy, cfg, tag, label):
                    self.error(text)
        bcs = [header_fields(frame[1][0])["bc"] for frame in frames]
        for index in range(1, len(frames)):
            gap = frames[index][0] - frames[index - 1][0]
            if gap < CROSSING:
                self.error(f"frames at {frames[index - 1][0]} and {frames[index][0]} overlap")
            if gap == CROSSING and bcs[index] not in ((bcs[index - 1] + 1) % 4096, 0):
                self.error(f"frame at {frames[index][0]}: bc {bcs[index]} after {bcs[index - 1]}")

    def check_registers(self, recorder, readback_from, registers):
        self.registers_compared = len(registers)
        values = {}
        for cycle, addr, value, slverr in recorder.reads:
            if readback_from is not None and cycle >= readback_from:
                values[addr & 0xFFC] = (value, slverr)
        for offset, expected in sorted(registers.items()):
            if offset not in values:
                self.error(f"register {offset:#05x} not read back")
                continue
            value, slverr = values[offset]
            if slverr:
                self.error(f"register {offset:#05x}: PSLVERR on read")
            if value != int(expected):
                self.error(f"register {offset:#05x}: read {value:#x}, model {int(expected):#x}")
