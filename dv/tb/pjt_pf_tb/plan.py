# =============================================================================
# plan.py : cycle plan and predictions of one run
# =============================================================================
import numpy as np
from pjt_pf_model.config import Bank
from pjt_pf_model.event import expected_frame, process_crossing
from pjt_pf_model.frames import Jet, cluster_frame_beats, encode_output_frame, track_frame_beats

from .stimulus import (ALIGN_DELAY, ALIGN_DELAY_MAX, ALIGN_STICKY, APPLY_HOLD, BC_MOD, BLOCK_ID, BLOCK_VERSION,
                       CALO_ALIGN_COUNT, CALO_BEATS, CALO_EARLIEST, CALO_FRAMING_COUNT, CALO_HEADER_JUNK,
                       CALO_LATEST, CALO_MASK, CALO_UPSTREAM_COUNT, CONTROL, COUNTER_CLEAR, CRC_STICKY, CROSSING,
                       CROSSING_COUNT, DRAIN_CYCLES, EMPTY_COUNT, ETA_OFFSET, FRAMING_STICKY, ID, JETS, JET_JUNK,
                       NO_VERTEX_COUNT, ORBIT_ERROR_COUNT, OUT_BEATS, OVERFLOW_COUNT, PILEUP_COUNT, RESET_CYCLES,
                       RESET_START, RESYNC, SHADOW_FIELDS, SIZE, STATUS, SYNC_CYCLES, TRACKS, TRACK_ALIGN_COUNT,
                       TRACK_BEATS, TRACK_CRC_COUNT, TRACK_EARLIEST, TRACK_FRAMING_COUNT, TRACK_HEADER_JUNK,
                       TRACK_JUNK, TRACK_LATEST, TRACK_MASK, TRACK_STICKY_SHIFT, TYPE_NONE, UPSTREAM_STICKY, VERSION,
                       WEIGHT, WEIGHTS, config_writes, header_offset, latency, random_config, random_event, read,
                       register_offsets, reset_config, seal, write)

# Accesses take a setup cycle and two access cycles
ACCESS_CYCLES = 3

# Cycles after the last frame before the read-back
TAIL = 40

# An orbit error is recorded two cycles after its marker
ORBIT_RECORD = 2

CALO = "calo"
TRACK = "track"

STICKIES = (FRAMING_STICKY, CRC_STICKY, ALIGN_STICKY, UPSTREAM_STICKY)


def access_cycles(ops):
    return ACCESS_CYCLES * len(ops)


class InputFrame:
    """One frame of one input as sent, with the fault applied to it.

    beats holds None for a cycle with valid low inside the frame's span.
    """

    def __init__(self, kind, index, b, bc, beats, offset):
        self.kind = kind
        self.index = index
        self.b = b
        self.bc = bc
        self.beats = beats
        self.offset = offset
        self.fault = None
        self.error_at = None

    @property
    def span(self):
        return len(self.beats)

    def __repr__(self):
        fault = f" {self.fault}" if self.fault else ""
        return f"{self.kind} {self.index} crossing {self.b} BC {self.bc}{fault}"


class Prediction:
    """Expected frame of one crossing."""

    def __init__(self, b, start, bc, orbit_start, epoch, bank, good, empty, calo_bad, track_bad, result, frame,
                 beats):
        self.b = b
        self.start = start
        self.bc = bc
        self.orbit_start = orbit_start
        self.epoch = epoch
        self.bank = bank
        self.good = good
        self.empty = empty
        self.calo_bad = calo_bad
        self.track_bad = track_bad
        self.result = result
        self.frame = frame
        self.beats = beats
        self.header_cycle = None
        self.input_last = None


class Scenario:
    """Pins, accesses and expected frames of one run, planned to the cycle.

    Crossing b starts in s(b) = lock + 1 + delay + 14 b. Every input sends
    its header of crossing b at a fixed offset from s(b) inside its arrival
    window, and the latest unmasked input sits at the late edge unless
    extra moves every input earlier.
    """

    def __init__(self, num_calo, num_track, name, seed=1, crossings=24, orbit=24, skew=None, extra=0, delay=None,
                 junk=False, clusters=None, tracks=None, neutral=False, primary_share=0.45, config=None,
                 stop=True):
        self.num_calo = num_calo
        self.num_track = num_track
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.crossings = crossings
        self.orbit = orbit
        self.extra = extra
        self.junk = junk
        self.stop = stop
        rng = self.rng
        # A drawn delay stays short of an orbit, so that the next marker never
        # lands while the lock is still pending and becomes an orbit error.
        self.delay = int(rng.integers(0, min(120, CROSSING * (orbit - 1)))) if delay is None else delay
        assert 0 <= self.delay <= ALIGN_DELAY_MAX and orbit % 4 == 0 and orbit >= 8

        # Header offsets from s(b); one input at the late edge when extra is 0
        calo_room = CALO_LATEST - CALO_EARLIEST - extra
        track_room = TRACK_LATEST - TRACK_EARLIEST - extra
        if skew is None:
            calo_early = [int(rng.integers(0, calo_room + 1)) for _ in range(num_calo)]
            track_early = [int(rng.integers(0, track_room + 1)) for _ in range(num_track)]
            latest = int(rng.integers(0, num_calo + num_track))
            if latest < num_calo:
                calo_early[latest] = 0
            else:
                track_early[latest - num_calo] = 0
        else:
            calo_early, track_early = skew
        self.calo_offsets = [CALO_LATEST - extra - value for value in calo_early]
        self.track_offsets = [TRACK_LATEST - extra - value for value in track_early]
        assert all(CALO_EARLIEST <= value <= CALO_LATEST for value in self.calo_offsets)
        assert all(TRACK_EARLIEST <= value <= TRACK_LATEST for value in self.track_offsets)

        self.config = random_config(rng, num_calo, num_track) if config is None else config
        self.events = [random_event(rng, num_calo, num_track, self.config["eta_offset"], clusters, tracks,
                                    primary_share, neutral=neutral) for _ in range(crossings)]
        self.frames = {}
        self.overrides = {}
        self.shadow_writes = []
        self.holds = set()
        self.clears = []
        self.markers_extra = []
        self.orbit_errors = []
        self.resets = []
        self.gaps = []
        self.setup = []
        self.timed = []
        self.final = []
        self.checks = []
        self.notes = []
        self.lock_cycle = None
        self.end_cycle = None
        self.predictions = []
        self.steps = None

    # -------------------------------------------------------------------------
    # Configuration
    # -------------------------------------------------------------------------
    def mask(self, calo=0, track=0):
        """Mask inputs, moving an unmasked input to the late edge so the delay stays minimal."""
        self.config["calo_mask"] = calo
        self.config["track_mask"] = track
        unmasked = [(CALO, p, self.calo_offsets[p] - CALO_LATEST) for p in range(self.num_calo)
                    if not (calo >> p) & 1]
        unmasked += [(TRACK, t, self.track_offsets[t] - TRACK_LATEST) for t in range(self.num_track)
                     if not (track >> t) & 1]
        if unmasked and max(lag for _, _, lag in unmasked) != -self.extra:
            kind, index, _ = max(unmasked, key=lambda entry: entry[2])
            if kind == CALO:
                self.calo_offsets[index] = CALO_LATEST - self.extra
            else:
                self.track_offsets[index] = TRACK_LATEST - self.extra

    def setup_ops(self):
        ops = [write(ALIGN_DELAY, self.delay, label="align delay")]
        ops += config_writes(self.config, self.num_calo, self.num_track, reset_config(self.num_calo,
                                                                                       self.num_track))
        return ops

    def change_config(self, cycle, updates):
        """Shadow writes from the given setup cycle, taking effect at the next apply."""
        previous = self.config_at(None)
        config = {name: list(value) if isinstance(value, list) else value for name, value in previous.items()}
        config.update(updates)
        ops = config_writes(config, self.num_calo, self.num_track, previous)
        self.at(cycle, *ops)
        self.shadow_writes.append((cycle + access_cycles(ops) - 1, config))
        return ops

    def config_at(self, cycle):
        """Shadow contents after every write completing before the cycle (None for the last)."""
        ends = [first + length for first, length in self.resets if cycle is None or first + length <= cycle]
        config = reset_config(self.num_calo, self.num_track) if ends else self.config
        for complete, values in self.shadow_writes:
            if (cycle is None or complete < cycle) and complete >= max(ends, default=0):
                config = values
        return config

    def hold(self, b):
        """APPLY_HOLD set over the marker of orbit-start crossing b."""
        self.holds.add(b)
        self.at(self.start(b) - 40, write(CONTROL, APPLY_HOLD, label="hold"))
        self.at(self.start(b) + 3, write(CONTROL, 0, label="release hold"))

    # -------------------------------------------------------------------------
    # Timing
    # -------------------------------------------------------------------------
    @property
    def release_cycle(self):
        return RESET_START + RESET_CYCLES

    @property
    def setup_cycle(self):
        return self.release_cycle + SYNC_CYCLES + 2

    def finalize(self, setup=None, lock=None):
        """Fix the set-up accesses, place the lock marker after them, and build the frames."""
        self.setup = self.setup_ops() if setup is None else setup
        busy = self.setup_cycle + access_cycles(self.setup) + 4
        earliest_header = min(self.calo_offsets + self.track_offsets)
        first_input = self.release_cycle + SYNC_CYCLES + 2
        self.lock_cycle = max(busy, first_input - earliest_header - 1 - self.delay) if lock is None else lock
        self.build_frames()
        return self

    def start(self, b):
        return self.lock_cycle + 1 + self.delay + CROSSING * b

    def bc(self, b):
        return b % self.orbit % BC_MOD

    def marker_cycle(self, b):
        return self.start(b) - 1 - self.delay

    def orbit_starts(self):
        return list(range(0, self.crossings, self.orbit))

    def alive(self, b):
        """Crossing b starts and emits its frame."""
        return not any(first <= b < restart for first, restart, _ in self.gaps)

    def applies(self, b):
        """Orbit-start crossings up to b whose marker applied the shadows, since the last reset."""
        floor = max([restart for first, restart, kind in self.gaps if kind == "reset" and restart <= b], default=0)
        return [first for first in self.orbit_starts() if floor <= first <= b and self.alive(first)
                and first not in self.holds]

    def epoch(self, b):
        """Epoch 0 after reset, toggled by every apply up to crossing b."""
        return len(self.applies(b)) % 2

    def bank_config(self, b):
        """Configuration loaded by the last apply at or before crossing b."""
        applied = self.applies(b)
        if not applied:
            return reset_config(self.num_calo, self.num_track)
        return self.config_at(self.start(applied[-1]))

    def resync_cycle(self):
        """Completion cycle of the closing RESYNC write, after the last crossing started."""
        return self.start(self.crossings - 1) + 5

    def reset(self, first, length, restart):
        """rst_n low in cycles first to first + length - 1, locking again at orbit-start crossing restart."""
        lost = min(b for b in range(self.crossings + 1) if b == self.crossings or
                   self.start(b) + header_offset(self.num_calo) + OUT_BEATS > first)
        self.resets.append((first, length))
        self.gaps.append((lost, restart, "reset"))

    def resync(self, cycle, restart):
        """RESYNC written with its setup in the given cycle, locking again at orbit-start crossing restart."""
        self.at(cycle, write(CONTROL, RESYNC, label="resync"))
        complete = cycle + 2
        first = min(b for b in range(self.crossings + 1) if b == self.crossings or self.start(b) > complete)
        self.gaps.append((first, restart, "resync"))
        return complete

    def at(self, cycle, *ops):
        """Accesses issued back to back from the given setup cycle."""
        ops = list(ops)
        ops[0].cycle = cycle
        for op in ops[1:]:
            op.cycle = None
        self.timed.append((cycle, ops))
        self.timed.sort(key=lambda group: group[0])

    def counter_clear(self, cycle):
        """COUNTER_CLEAR written with its setup in the given cycle."""
        self.at(cycle, write(CONTROL, COUNTER_CLEAR, label="counter clear"))
        self.clears.append((cycle + 3, "counters"))

    def sticky_clear(self, cycle, addr, value):
        self.at(cycle, write(addr, value, label="sticky clear"))
        self.clears.append((cycle + 2, (addr, value)))

    def orbit_error(self, cycle):
        """A marker in the given cycle that the timer refuses, recorded two cycles later."""
        self.markers_extra.append(cycle)
        self.orbit_errors.append(cycle + ORBIT_RECORD)

    def ignored_marker(self, cycle):
        """A marker that is neither accepted nor an orbit error (resync, drain)."""
        self.markers_extra.append(cycle)

    # -------------------------------------------------------------------------
    # Frames
    # -------------------------------------------------------------------------
    def header_cycle(self, kind, index, b):
        frame = self.frames.get((kind, index, b))
        offsets = self.calo_offsets if kind == CALO else self.track_offsets
        offset = frame.offset if frame is not None else offsets[index]
        return self.start(b) + offset

    def build_frames(self):

        rng = self.rng
        for b, event in enumerate(self.events):
            for p in range(self.num_calo):
                if (CALO, p, b) in self.frames:
                    continue
                beats = cluster_frame_beats(self.bc(b), event.jets[p])
                if self.junk:
                    beats[0] |= int(rng.integers(0, 1 << 63)) & CALO_HEADER_JUNK
                    for j, jet in enumerate(event.jets[p]):
                        mask = JET_JUNK if jet.valid else ~1 & ((1 << 64) - 1)
                        beats[1 + j] |= int(rng.integers(0, 1 << 63)) << 1 & mask
                self.frames[(CALO, p, b)] = InputFrame(CALO, p, b, self.bc(b), beats, self.calo_offsets[p])
            for t in range(self.num_track):
                if (TRACK, t, b) in self.frames:
                    continue
                beats = track_frame_beats(self.bc(b), event.tracks[t])
                if self.junk:
                    beats[0] |= int(rng.integers(0, 1 << 62)) & TRACK_HEADER_JUNK
                    for k, track in enumerate(event.tracks[t]):
                        mask = TRACK_JUNK if track.valid else TRACK_JUNK | (((1 << 46) - 1) & ~1)
                        beats[1 + k] |= int(rng.integers(0, 1 << 62)) & mask
                    beats = seal(beats)
                self.frames[(TRACK, t, b)] = InputFrame(TRACK, t, b, self.bc(b), beats, self.track_offsets[t])

    def frame(self, kind, index, b):
        if (kind, index, b) not in self.frames:
            self.build_frames()
        return self.frames[(kind, index, b)]

    # -------------------------------------------------------------------------
    # Faults
    # -------------------------------------------------------------------------
    def silence(self, kind, index, first, last):
        """No frame on the input for crossings first to last - 1."""
        self.build_frames()
        for b in range(first, last):
            self.frames[(kind, index, b)] = None

    def crc_error(self, t, b):
        frame = self.frame(TRACK, t, b)
        frame.beats[-1] ^= 1 << int(self.rng.integers(0, 16))
        frame.fault = "crc"
        frame.error_at = TRACK_BEATS - 1

    def wrong_type(self, t, b, position):
        """Track beat at position 1 to 12 sent with type 2'b00."""
        assert 1 <= position <= TRACKS
        frame = self.frame(TRACK, t, b)
        frame.beats[position] = (frame.beats[position] & ((1 << 62) - 1)) | (TYPE_NONE << 62)
        frame.fault = "type"
        frame.error_at = position

    def drop_valid(self, t, b, position):
        """valid low at a frame position, and the frame abandoned there."""
        assert 1 <= position < TRACK_BEATS
        frame = self.frame(TRACK, t, b)
        frame.beats = frame.beats[:position]
        frame.fault = "drop"
        frame.error_at = position

    def valid_hole(self, t, b, position):
        """valid low for one cycle at a frame position while the later beats go on."""
        assert 1 <= position < TRACK_BEATS - 1
        frame = self.frame(TRACK, t, b)
        frame.beats[position] = None
        frame.fault = "hole"
        frame.error_at = position

    def run_length(self, p, b, length):
        """A cluster run of 1 to 6 beats, or of 8 to 13 with random beats after the frame."""
        frame = self.frame(CALO, p, b)
        if length < CALO_BEATS:
            frame.beats = frame.beats[:length]
            frame.error_at = length
        else:
            frame.beats = frame.beats + [int(self.rng.integers(0, 1 << 63)) for _ in range(length - CALO_BEATS)]
            frame.error_at = CALO_BEATS
        frame.fault = "short" if length < CALO_BEATS else "long"

    def break_prefix(self, p, b):
        """A valid jet after an absent one, with JET_COUNT equal to the valid jets."""

        jets = [Jet(True, 1, 2, 300), Jet(False, 0, 0, 0), Jet(True, 3, 4, 200)] + [Jet(False, 0, 0, 0)] * 3
        frame = self.frame(CALO, p, b)
        frame.beats = cluster_frame_beats(self.bc(b), jets, jet_count=2)
        frame.fault = "prefix"
        frame.error_at = CALO_BEATS

    def wrong_count(self, p, b):

        jets = self.events[b].jets[p]
        count = sum(jet.valid for jet in jets)
        frame = self.frame(CALO, p, b)
        frame.beats = cluster_frame_beats(self.bc(b), jets, jet_count=(count + 1) % 8)
        frame.fault = "count"
        frame.error_at = CALO_BEATS

    def upstream_empty(self, p, b):

        frame = self.frame(CALO, p, b)
        frame.beats = cluster_frame_beats(self.bc(b), [Jet(False, 0, 0, 0)] * JETS, empty=True)
        frame.fault = "empty"

    def wrong_bc(self, kind, index, b, bc):
        """Header with another BC of the same slot."""
        assert bc % 4 == self.bc(b) % 4 and bc != self.bc(b)

        frame = self.frame(kind, index, b)
        if kind == CALO:
            frame.beats = cluster_frame_beats(bc, self.events[b].jets[index])
        else:
            frame.beats = track_frame_beats(bc, self.events[b].tracks[index])
        frame.bc = bc
        frame.fault = "bc"

    def move(self, kind, index, b, offset):
        """Header of one frame at another offset from s(b), inside the window."""
        self.frame(kind, index, b).offset = offset

    def occupied(self, kind, index, b):
        """Cycles that frame b of an input holds, with the low cycle that ends a cluster run."""
        frame = self.frames.get((kind, index, b))
        if frame is None:
            return set()
        first = self.header_cycle(kind, index, b)
        return set(range(first, first + frame.span + (1 if kind == CALO else 0)))

    def place(self, kind, index, b, offset):
        """Header of crossing b at any offset from s(b), silencing the neighbours it would meet.

        A header one cycle before the early edge is written after the clear
        of crossing b - 4 and before its second check, so both crossings
        lose the input. Returns the silenced crossings.
        """
        self.build_frames()
        self.frame(kind, index, b).offset = offset
        silenced = []
        for other in range(max(0, b - 4), min(self.crossings, b + 5)):
            if other != b and self.occupied(kind, index, other) & self.occupied(kind, index, b):
                self.frames[(kind, index, other)] = None
                silenced.append(other)
        earliest = CALO_EARLIEST if kind == CALO else TRACK_EARLIEST
        if offset < earliest and b >= 4:
            self.overrides[(kind, index, b - 4)] = (False, "align")
        return silenced

    # -------------------------------------------------------------------------
    # Verdict and error events
    # -------------------------------------------------------------------------
    def outcome(self, kind, index, b):
        """(good, alignment or upstream event) of an input for crossing b."""
        if (kind, index, b) in self.overrides:
            return self.overrides[(kind, index, b)]
        frame = self.frames.get((kind, index, b))
        if frame is None:
            return False, "align"
        earliest, latest = (CALO_EARLIEST, CALO_LATEST) if kind == CALO else (TRACK_EARLIEST, TRACK_LATEST)
        if not earliest <= frame.offset <= latest or frame.fault == "bc":
            return False, "align"
        if frame.fault == "empty":
            return False, "upstream"
        if frame.fault is not None:
            return False, None
        return True, None

    def error_events(self):
        """(cycle, counter, sticky, bit) of every error that the plan causes."""
        events = []
        for (kind, index, b), frame in self.frames.items():
            if frame is None or frame.fault not in ("crc", "type", "drop", "hole", "short", "long", "prefix",
                                                      "count"):
                continue
            cycle = self.header_cycle(kind, index, b) + frame.error_at + 2

            # The beat after a hole is a track beat while idle, a second framing error
            if frame.fault == "hole":
                events.append((cycle + 1, TRACK_FRAMING_COUNT + 4 * index, FRAMING_STICKY,
                               TRACK_STICKY_SHIFT + index))
            if kind == CALO:
                events.append((cycle, CALO_FRAMING_COUNT + 4 * index, FRAMING_STICKY, index))
            elif frame.fault == "crc":
                events.append((cycle, TRACK_CRC_COUNT + 4 * index, CRC_STICKY, TRACK_STICKY_SHIFT + index))
            else:
                events.append((cycle, TRACK_FRAMING_COUNT + 4 * index, FRAMING_STICKY,
                               TRACK_STICKY_SHIFT + index))
        for prediction in self.predictions:
            cycle = prediction.start + CROSSING
            for (kind, index), (good, event) in prediction.good.items():
                if event == "align":
                    counter = CALO_ALIGN_COUNT if kind == CALO else TRACK_ALIGN_COUNT
                    bit = index if kind == CALO else TRACK_STICKY_SHIFT + index
                    events.append((cycle, counter + 4 * index, ALIGN_STICKY, bit))
                elif event == "upstream":
                    events.append((cycle, CALO_UPSTREAM_COUNT + 4 * index, UPSTREAM_STICKY, index))
        return sorted(events)

    # -------------------------------------------------------------------------
    # Predictions
    # -------------------------------------------------------------------------
    def bank(self, config):
        return Bank(**{name: list(value) if isinstance(value, list) else value for name, value in config.items()})

    def predict(self, crossings=None):
        """Expected frame of every crossing that starts, from the model."""
        from pjt_pf_model.frames import encode_output_frame

        self.predictions = []
        self.steps = None
        for b in range(self.crossings) if crossings is None else crossings:
            if not self.alive(b):
                continue
            config = self.bank_config(b)
            bank = self.bank(config)
            good = {}
            calo_read, track_read, calo_bad, track_bad = [], [], 0, 0
            for p in range(self.num_calo):
                good[(CALO, p)] = self.outcome(CALO, p, b)
                ok = good[(CALO, p)][0]
                calo_bad |= (not ok) << p
                calo_read.append(ok and not (config["calo_mask"] >> p) & 1)
            for t in range(self.num_track):
                good[(TRACK, t)] = self.outcome(TRACK, t, b)
                ok = good[(TRACK, t)][0]
                track_bad |= (not ok) << t
                track_read.append(ok and not (config["track_mask"] >> t) & 1)
            empty = bool(calo_bad & ~config["calo_mask"] or track_bad & ~config["track_mask"])
            event = self.events[b]
            result = process_crossing(bank, self.num_calo, self.num_track, event.jets, event.tracks, calo_read,
                                      track_read)
            frame = expected_frame(self.bc(b), b % self.orbit == 0, self.epoch(b), empty, calo_bad, track_bad,
                                   None if empty else result)
            prediction = Prediction(b, self.start(b), self.bc(b), b % self.orbit == 0, self.epoch(b), config,
                                    good, empty, calo_bad, track_bad, result, frame, encode_output_frame(frame))
            prediction.header_cycle = self.start(b) + header_offset(self.num_calo)
            prediction.input_last = self.input_last(b, config)
            self.predictions.append(prediction)
        return self.predictions

    def input_last(self, b, config):
        """Cycle of the last beat of the latest unmasked input frame of crossing b."""
        last = []
        for p in range(self.num_calo):
            if not (config["calo_mask"] >> p) & 1 and self.frames.get((CALO, p, b)) is not None:
                last.append(self.header_cycle(CALO, p, b) + self.frames[(CALO, p, b)].span - 1)
        for t in range(self.num_track):
            if not (config["track_mask"] >> t) & 1 and self.frames.get((TRACK, t, b)) is not None:
                last.append(self.header_cycle(TRACK, t, b) + self.frames[(TRACK, t, b)].span - 1)
        return max(last) if last else None

    def latency(self):
        return latency(self.num_calo) + self.extra

    def expected_registers(self, cycle):
        """Counter and sticky values read with the first access cycle given."""
        since = max([first + length for first, length in self.resets if first + length <= cycle], default=0)

        # Increments lose to a counter clear in their cycle, and sticky sets win over a clear in theirs
        if self.steps is None:
            self.steps = self.register_steps()
        values = {}
        for when, _, kind, item in self.steps:
            if not since <= when < cycle:
                continue
            if kind == "clear" and item == "counters":
                values = {addr: value for addr, value in values.items() if addr in STICKIES}
            elif kind == "clear":
                addr, mask = item
                values[addr] = values.get(addr, 0) & ~mask
            elif kind == "error":
                counter, sticky, bit = item
                values[counter] = min(0xFFFF, values.get(counter, 0) + 1)
                if sticky is not None:
                    values[sticky] = values.get(sticky, 0) | (1 << bit)
            else:
                self.count_frame(values, item)
        return values

    def register_steps(self):
        """Counter and sticky events of the run in the order they act."""
        steps = []
        for prediction in self.predictions:
            steps.append((prediction.header_cycle, 1, "frame", prediction))
        for when, counter, sticky, bit in self.error_events():
            steps.append((when, 1, "error", (counter, sticky, bit)))
        for when in self.orbit_errors:
            steps.append((when, 1, "error", (ORBIT_ERROR_COUNT, None, 0)))
        for when, what in self.clears:
            steps.append((when, 2 if what == "counters" else 0, "clear", what))
        return sorted(steps, key=lambda step: step[:2])

    def expected_final(self, cycle):
        """Every mapped register at a read-back with the given first access cycle, after the closing resync."""
        values = {addr: 0 for addr in register_offsets(self.num_calo, self.num_track)}
        values.update({ID: BLOCK_ID, VERSION: BLOCK_VERSION, SIZE: self.num_calo | (self.num_track << 8)})
        values[ALIGN_DELAY] = self.delay
        config = self.config_at(cycle)
        values[CALO_MASK] = config["calo_mask"]
        values[TRACK_MASK] = config["track_mask"]
        for name, addr, _, _, _, _ in SHADOW_FIELDS:
            values[addr] = config[name]
        for p in range(self.num_calo):
            values[ETA_OFFSET + 4 * p] = config["eta_offset"][p]
        for i in range(WEIGHTS):
            values[WEIGHT + 4 * i] = config["weight"][i]
        started = [prediction for prediction in self.predictions if prediction.start < cycle]
        values[STATUS] = (started[-1].epoch << 3) if started else 0
        values.update(self.expected_registers(cycle))
        return values

    @staticmethod
    def count_frame(values, prediction):
        def bump(addr, amount=1):
            values[addr] = min(0xFFFFFFFF, values.get(addr, 0) + amount)

        bump(CROSSING_COUNT)
        if prediction.empty:
            bump(EMPTY_COUNT)
            return
        result = prediction.result
        if not result.vertex_valid:
            bump(NO_VERTEX_COUNT)
        if result.charged_count + result.neutral_count > 13:
            bump(OVERFLOW_COUNT)
        if result.pileup_count:
            bump(PILEUP_COUNT, result.pileup_count)

    # -------------------------------------------------------------------------
    # Pins
    # -------------------------------------------------------------------------
    def render(self):
        """Packed per-cycle values of every input pin."""
        if not self.predictions:
            self.predict()
        if self.stop:
            self.at(self.resync_cycle() - 2, write(CONTROL, RESYNC, label="resync"))
        last_frame = max([self.header_cycle(kind, index, b) + frame.span for (kind, index, b), frame in
                          self.frames.items() if frame is not None], default=self.lock_cycle)
        last_out = max([p.header_cycle + OUT_BEATS for p in self.predictions], default=0)
        timed_end = max([cycle + access_cycles(ops) for cycle, ops in self.timed], default=0)
        self.end_cycle = max(last_frame, last_out, timed_end) + TAIL
        if self.stop:
            self.end_cycle = max(self.end_cycle, self.resync_cycle() + DRAIN_CYCLES + 4)
        count = self.end_cycle
        calo_valid = [0] * count
        calo_data = [0] * count
        track_valid = [0] * count
        track_data = [0] * count
        owner = {}
        for (kind, index, b), frame in sorted(self.frames.items(), key=lambda item: (item[0][2], item[0][0],
                                                                                        item[0][1])):
            if frame is None:
                continue
            first = self.header_cycle(kind, index, b)
            if first < self.release_cycle + SYNC_CYCLES + 1:
                raise ValueError(f"{self.name}: {frame} starts in cycle {first}, inside reset")
            valid, data = (calo_valid, calo_data) if kind == CALO else (track_valid, track_data)
            guard = 1 if kind == CALO else 0
            for offset in range(-guard, frame.span + guard):
                key = (kind, index, first + offset)
                if key in owner and owner[key] != b:
                    raise ValueError(f"{self.name}: frames {owner[key]} and {b} of {kind} {index} meet in "
                                     f"cycle {first + offset}")
            for offset, beat in enumerate(frame.beats):
                owner[(kind, index, first + offset)] = b
                if beat is None:
                    continue
                valid[first + offset] |= 1 << index
                data[first + offset] |= beat << (64 * index)
        marker = [0] * count
        markers = [self.marker_cycle(b) for b in self.orbit_starts() if self.alive(b)]
        for cycle in markers + self.markers_extra:
            if 0 <= cycle < count:
                marker[cycle] = 1
        rst_n = [1] * count
        for cycle in range(RESET_START, RESET_START + RESET_CYCLES):
            rst_n[cycle] = 0
        for first, length in self.resets:
            for cycle in range(first, first + length):
                rst_n[cycle] = 0
        self.pins = {"rst_n": rst_n, "calo_valid": calo_valid, "calo_data": calo_data,
                     "track_valid": track_valid, "track_data": track_data, "orbit_marker": marker}
        self.final = [read(offset, label="read-back") for offset in register_offsets(self.num_calo,
                                                                                      self.num_track)]
        return self.pins
