# =============================================================================
# test_link.py : link receivers, crossing timer and verdict testbench
# =============================================================================
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

# -----------------------------------------------------------------------------
# Geometry and record layouts
# -----------------------------------------------------------------------------
LINKS = 18
WORDS = 14
SLOTS = 4
BC_MOD = 4096
MASK_ALL = (1 << LINKS) - 1
XING_W = 14
CTL_VALID_BIT = 20
BANK_W = 18 + 9 + 8
DRAIN_CYCLES = 80
RESET_CYCLES = 6

# Register-side inputs carry the register value of the same cycle. The resync
# pulse reaches the unit in the cycle after its write completes, and a stimulus
# resync entry names the completing cycle t. A new bank is driven from the
# apply cycle on, so the unit can mask ring 0 with it.

# Pulse windows after the event, for checks whose exact cycle is left open
VERDICT_FIRST = 13
VERDICT_LAST = 20
COUNT_SLACK = 6


def read_int(handle):
    text = str(handle.value)
    if text.strip("01"):
        return None
    return int(text, 2)


def pack_xing(bc, orbit_start, epoch):
    return (bc << 2) | (orbit_start << 1) | epoch


def pack_ctl(ring, xing):
    return (1 << CTL_VALID_BIT) | (int(ring == 0) << 19) | (int(ring == WORDS - 1) << 18) | (ring << XING_W) | xing


def pack_bank(mask, threshold, fraction):
    return (mask << 17) | (threshold << 8) | fraction


def pack_verdict(xing, empty, bad_mask, link_mask):
    return (xing << 37) | (empty << 36) | (bad_mask << 18) | link_mask


def pack_status(locked, draining, pending, epoch):
    return (locked << 3) | (draining << 2) | (pending << 1) | epoch


# -----------------------------------------------------------------------------
# CRC-16, polynomial 0x1021, initial value 0xFFFF, no reflection
# -----------------------------------------------------------------------------
def crc16(data, crc=0xFFFF):
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


def frame_crc(words):
    data = b"".join(word.to_bytes(4, "big") for word in words[:13])
    return crc16(data + (words[13] & 0xFFFF).to_bytes(2, "big"))


def encode_frame(bc, ecal, hcal, reserved=None, corrupt=False):
    reserved = reserved or [0] * WORDS
    words = []
    for k in range(WORDS):
        low = (hcal[k] << 8) | ecal[k]
        if k == 0:
            high = ((reserved[0] & 0xF) << 12) | bc
        elif k < WORDS - 1:
            high = reserved[k] & 0xFFFF
        else:
            high = 0
        words.append((high << 16) | low)
    crc = frame_crc(words)
    if corrupt:
        crc ^= 1 << random.randrange(16)
    words[13] |= crc << 16
    return words


def crc_good(words):
    return frame_crc(words) == words[13] >> 16


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Stimulus:
    """Pin values for every cycle, built from a source timeline of crossings.

    Source crossing j has its ring 0 read in cycle T0 + 14 j when the timer is
    locked to it, carries bunch counter j mod ORBIT and reaches link l with its
    word 0 in cycle T0 + 14 j - skew.
    """

    def __init__(self, cycles, delay=20, orbit=8, skew=None, orbit_starts=None):
        self.cycles = cycles
        self.delay = [delay] * cycles
        self.orbit = orbit
        self.orbit_starts = orbit_starts
        self.start = 140 + delay
        self.skew = list(skew) if skew else [random.randint(2, 44) for _ in range(LINKS)]
        self.skew_change = {}
        self.lost = set()
        self.corrupt = set()
        self.wrong_bc = {}
        self.dead = set()
        self.silent_until = {}
        self.marker = [0] * cycles
        self.resync = [0] * cycles
        self.block = [0] * cycles
        self.shadow = [pack_bank(0, 16, 64)] * cycles
        self.reserved_random = True

    def time(self, j):
        return self.start + WORDS * j

    def bc(self, j):
        if self.orbit_starts:
            since = [start for start in self.orbit_starts if start <= j]
            if since:
                return (j - since[-1]) % BC_MOD
        return (j % self.orbit) % BC_MOD

    def skew_of(self, link, j):
        value = self.skew[link]
        for since, change in sorted(self.skew_change.get(link, {}).items()):
            if j >= since:
                value = change
        return value

    def orbit_markers(self, first=0):
        """Markers for every source orbit start from crossing index first on."""
        if self.orbit_starts:
            starts = self.orbit_starts
        else:
            starts = range(first, (self.cycles - self.start) // WORDS + 1, self.orbit)
        for j in starts:
            if j >= first and 0 <= self.time(j) - 1 - self.delay[0] < self.cycles:
                self.marker_for(j)

    def marker_for(self, j, delay=None, offset=0):
        delay = self.delay[0] if delay is None else delay
        cycle = self.time(j) - 1 - delay + offset
        self.marker[cycle] = 1
        return cycle

    def set_shadow(self, cycle, mask, threshold=16, fraction=64):
        for c in range(max(cycle, 0), self.cycles):
            self.shadow[c] = pack_bank(mask, threshold, fraction)

    def build_links(self):
        self.valid = [[0] * self.cycles for _ in range(LINKS)]
        self.data = [[0] * self.cycles for _ in range(LINKS)]
        for link in range(LINKS):
            covered = [False] * self.cycles
            j = -(self.start // WORDS) - 5
            while True:
                base = self.time(j) - self.skew_of(link, j)
                if base >= self.cycles:
                    break
                bc = self.wrong_bc.get((link, j), self.bc(j))
                ecal = [random.randrange(256) for _ in range(WORDS)]
                hcal = [random.randrange(256) for _ in range(WORDS)]
                reserved = [random.randrange(1 << 16) if self.reserved_random else 0 for _ in range(WORDS)]
                words = encode_frame(bc, ecal, hcal, reserved, corrupt=(link, j) in self.corrupt)
                for k, word in enumerate(words):
                    cycle = base + k
                    if 0 <= cycle < self.cycles:
                        self.data[link][cycle] = word
                        self.valid[link][cycle] = int((link, j, k) not in self.lost)
                        covered[cycle] = True
                j += 1
            # A slip leaves a cycle with no frame word, which carries an extra word
            for cycle in range(self.cycles):
                if not covered[cycle]:
                    self.data[link][cycle] = random.getrandbits(32)
                    self.valid[link][cycle] = 1
                if link in self.dead or cycle < self.silent_until.get(link, 0):
                    self.valid[link][cycle] = 0
                if not self.valid[link][cycle]:
                    self.data[link][cycle] = random.getrandbits(32)


# -----------------------------------------------------------------------------
# Reference model of the unit, from the interface specification
# -----------------------------------------------------------------------------
class Receiver:
    def __init__(self, link, model):
        self.link = link
        self.model = model
        self.hunting = True
        self.candidate = []
        self.skip = False
        self.word = 0
        self.frame_slot = 0
        self.first_frame = True
        self.words = [None] * WORDS
        self.incomplete = False
        self.frame_start = 0
        self.mismatches = 0
        self.sync_cycles = []
        self.tag = [None] * SLOTS
        self.good = [False] * SLOTS
        self.region = [[None] * WORDS for _ in range(SLOTS)]

    def write(self, cycle, kind, slot, index=None, value=None):
        self.model.writes.setdefault(cycle + 2, []).append((self, kind, slot, index, value))

    def step(self, cycle, valid, word):
        if self.hunting:
            self.hunt(cycle, valid, word)
        else:
            self.receive(cycle, valid, word)

    def hunt(self, cycle, valid, word):
        if self.skip:
            self.skip = False
            return
        if not valid:
            self.candidate = []
            return
        self.candidate.append(word)
        if len(self.candidate) < WORDS:
            return
        if crc_good(self.candidate):
            self.hunting = False
            self.word = 0
            self.first_frame = True
            self.frame_slot = (((self.candidate[0] >> 16) & 0xFFF) + 1) % SLOTS
            self.mismatches = 0
            self.sync_cycles.append(cycle + 1)
        else:
            self.skip = True
        self.candidate = []

    def receive(self, cycle, valid, word):
        k = self.word
        if k == 0:
            if self.first_frame:
                self.first_frame = False
            else:
                self.frame_slot = (self.frame_slot + 1) % SLOTS
            self.write(cycle, "good", self.frame_slot, value=False)
            self.write(cycle, "tag", self.frame_slot, value=((word >> 16) & 0xFFF) if valid else None)
            self.incomplete = False
            self.words = [None] * WORDS
            self.frame_start = cycle
        if valid:
            self.write(cycle, "region", self.frame_slot, k, word & 0xFFFF)
            self.words[k] = word
        else:
            self.incomplete = True
        if k == WORDS - 1:
            if self.incomplete:
                self.model.event("incomplete", self.link, self.frame_start, cycle + COUNT_SLACK)
            elif crc_good(self.words):
                self.write(cycle, "good", self.frame_slot, value=True)
                self.mismatches = 0
            else:
                self.model.event("crc", self.link, cycle, cycle + COUNT_SLACK)
                self.mismatches += 1
                if self.mismatches == 2:
                    self.hunting = True
                    self.candidate = []
                    self.skip = False
        self.word = (k + 1) % WORDS


class LinkModel:
    def __init__(self, stim):
        self.stim = stim
        self.writes = {}
        self.receivers = [Receiver(link, self) for link in range(LINKS)]
        self.events = {kind: [[] for _ in range(LINKS)] for kind in ("crc", "incomplete", "align")}
        self.orbit_events = []
        self.crossings = []
        self.applies = {}
        self.status = {}
        self.bank_drive = []

    def event(self, kind, link, first, last):
        self.events[kind][link].append((first, last))

    def run(self):
        stim = self.stim
        banks = [pack_bank(0, 16, 64), pack_bank(0, 16, 64)]
        epoch = 0
        running = False
        next_start = None
        next_bc = 0
        lock_marker = None
        pending = None
        pending_lock = False
        delay_locked = 0
        drain_until = -1
        active = []

        for cycle in range(stim.cycles):
            if cycle < RESET_CYCLES:
                self.bank_drive.append(banks[0] | (banks[1] << BANK_W))
                self.status[cycle] = 0
                continue

            for receiver, kind, slot, index, value in self.writes.pop(cycle, []):
                if kind == "good":
                    receiver.good[slot] = value
                elif kind == "tag":
                    receiver.tag[slot] = value
                else:
                    receiver.region[slot][index] = value

            # Lock delay sampled one cycle after the marker
            if lock_marker == cycle - 1:
                delay_locked = stim.delay[cycle]
                pending = cycle + delay_locked
                pending_lock = True
                lock_marker = None

            # Crossing start
            start = None
            if pending == cycle:
                if not stim.block[cycle]:
                    epoch ^= 1
                    banks[epoch] = stim.shadow[cycle]
                    self.applies[cycle] = epoch
                start = (0, 1)
                running = True
                pending = None
                pending_lock = False
            elif running and cycle == next_start:
                start = (next_bc, 0)
            if start is not None:
                bc, orbit_start = start
                next_start = cycle + WORDS
                next_bc = (bc + 1) % BC_MOD
                crossing = {
                    "s": cycle,
                    "bc": bc,
                    "xing": pack_xing(bc, orbit_start, epoch),
                    "mask": banks[epoch] >> 17,
                    "tag_first": [False] * LINKS,
                    "good": [False] * LINKS,
                    "align": [False] * LINKS,
                    "regions": [],
                }
                self.crossings.append(crossing)
                active.append(crossing)

            self.bank_drive.append(banks[0] | (banks[1] << BANK_W))
            self.status[cycle] = pack_status(
                int(running), int(cycle <= drain_until), int(pending is not None), epoch)

            # Resync stops the timer after this cycle
            if stim.resync[cycle]:
                running = False
                pending = None
                pending_lock = False
                lock_marker = None
                drain_until = cycle + DRAIN_CYCLES

            # Marker
            elif stim.marker[cycle] and cycle > drain_until:
                if not running and pending is None and lock_marker is None:
                    lock_marker = cycle
                elif pending_lock or pending is not None or lock_marker is not None:
                    self.orbit_events.append((cycle + 1, cycle + COUNT_SLACK))
                else:
                    target = cycle + 1 + delay_locked
                    offset = target - next_start
                    bc = (next_bc + offset // WORDS) % BC_MOD
                    if offset % WORDS == 0 and bc % 4 == 0 and bc >= 8:
                        pending = target
                    else:
                        self.orbit_events.append((cycle + 1, cycle + COUNT_SLACK))

            # Buffer reads
            for crossing in list(active):
                ring = cycle - crossing["s"]
                slot = crossing["bc"] % SLOTS
                row = []
                for receiver in self.receivers:
                    link = receiver.link
                    tag_ok = receiver.tag[slot] == crossing["bc"]
                    if ring == 0:
                        crossing["tag_first"][link] = tag_ok
                    if ring == WORDS - 1:
                        tags = crossing["tag_first"][link] and tag_ok
                        crossing["align"][link] = not tags
                        crossing["good"][link] = tags and receiver.good[slot]
                    row.append(receiver.region[slot][ring])
                crossing["regions"].append(row)
                if ring == WORDS - 1:
                    active.remove(crossing)
                    for link in range(LINKS):
                        if crossing["align"][link]:
                            self.event("align", link, crossing["s"] + 1, crossing["s"] + VERDICT_LAST)
                    bad = sum(1 << link for link in range(LINKS) if not crossing["good"][link])
                    crossing["bad"] = bad
                    crossing["empty"] = int(bool(bad & ~crossing["mask"] & MASK_ALL))
                    crossing["verdict"] = pack_verdict(crossing["xing"], crossing["empty"], bad, crossing["mask"])

            # Receivers
            for link, receiver in enumerate(self.receivers):
                receiver.step(cycle, stim.valid[link][cycle], stim.data[link][cycle])
        return self


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class LinkBench:
    def __init__(self, dut, stim):
        self.dut = dut
        self.stim = stim
        stim.build_links()
        self.model = LinkModel(stim).run()
        self.errors = {}
        self.seen = []

    async def run(self):
        dut = self.dut
        stim = self.stim
        dut.rst_n.value = 0
        for name in ("link_valid", "link_data", "orbit_marker", "regs_link_align_delay", "regs_link_resync",
                     "regs_link_apply_block", "regs_cfg_bank"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await FallingEdge(dut.clk)
        names = (
            "link_ring_ctl_s3", "link_pileup_region_s3", "link_out_verdict_valid", "link_out_verdict",
            "link_regs_status", "link_regs_apply", "link_regs_apply_epoch", "link_regs_crc_error",
            "link_regs_incomplete", "link_regs_align_error", "link_regs_orbit_error",
        )
        handles = [getattr(dut, name) for name in names]
        regions = dut.link_pileup_region_s3
        for cycle in range(stim.cycles):
            dut.rst_n.value = int(cycle >= RESET_CYCLES)
            dut.link_valid.value = sum(stim.valid[link][cycle] << link for link in range(LINKS))
            dut.link_data.value = sum(stim.data[link][cycle] << (32 * link) for link in range(LINKS))
            dut.orbit_marker.value = stim.marker[cycle]
            dut.regs_link_align_delay.value = stim.delay[cycle]
            dut.regs_link_resync.value = stim.resync[cycle - 1] if cycle else 0
            dut.regs_link_apply_block.value = stim.block[cycle]
            dut.regs_cfg_bank.value = self.model.bank_drive[cycle]
            await ReadOnly()
            self.seen.append(dict(zip(names, (read_int(handle) for handle in handles))))
            self.seen[-1]["regions"] = str(regions.value)
            await FallingEdge(dut.clk)
        self.check()

    def fail(self, kind, text):
        self.errors.setdefault(kind, []).append(text)

    def check(self):
        model = self.model
        cycles = self.stim.cycles
        seen = self.seen

        # Ring stream
        ring_at = {}
        for crossing in model.crossings:
            for ring in range(WORDS):
                ring_at[crossing["s"] + ring + 1] = (crossing, ring)
        for cycle in range(RESET_CYCLES, cycles):
            ctl = seen[cycle]["link_ring_ctl_s3"]
            if cycle not in ring_at:
                if ctl is None or ctl >> CTL_VALID_BIT & 1:
                    self.fail("ring", "cycle %d: ring stream valid %s with no crossing" % (cycle, ctl))
                continue
            crossing, ring = ring_at[cycle]
            want = pack_ctl(ring, crossing["xing"])
            if ctl != want:
                self.fail("ring", "cycle %d: bc %d ring %d ctl expected %s seen %s"
                          % (cycle, crossing["bc"], ring, hex(want), None if ctl is None else hex(ctl)))
            regions = seen[cycle]["regions"]
            for link in range(LINKS):
                text = regions[len(regions) - 16 * (link + 1):len(regions) - 16 * link]
                value = None if text.strip("01") else int(text, 2)
                if crossing["mask"] >> link & 1:
                    want = 0
                elif crossing["good"][link]:
                    want = crossing["regions"][ring][link]
                else:
                    continue
                if value != want:
                    self.fail("region", "cycle %d: bc %d ring %d link %d expected %s seen %s"
                              % (cycle, crossing["bc"], ring, link, want, value))

        # Verdict, once per crossing inside its window
        pulses = [c for c in range(RESET_CYCLES, cycles) if seen[c]["link_out_verdict_valid"] != 0]
        claimed = set()
        for crossing in model.crossings:
            first = crossing["s"] + VERDICT_FIRST
            last = crossing["s"] + VERDICT_LAST
            if last >= cycles:
                claimed.update(c for c in pulses if c >= first)
                continue
            inside = [c for c in pulses if first <= c <= last]
            claimed.update(inside)
            if len(inside) != 1:
                self.fail("verdict", "bc %d at s=%d: %d verdict pulses in cycles %d..%d"
                          % (crossing["bc"], crossing["s"], len(inside), first, last))
                continue
            verdict = seen[inside[0]]["link_out_verdict"]
            if verdict != crossing["verdict"]:
                self.fail("verdict", "bc %d at s=%d: verdict expected %s seen %s"
                          % (crossing["bc"], crossing["s"], describe_verdict(crossing["verdict"]),
                             describe_verdict(verdict)))
        for cycle in pulses:
            if cycle not in claimed:
                self.fail("verdict", "cycle %d: verdict pulse %s with no crossing"
                          % (cycle, seen[cycle]["link_out_verdict_valid"]))

        # Status
        for cycle in range(RESET_CYCLES, cycles):
            if seen[cycle]["link_regs_status"] != model.status[cycle]:
                self.fail("status", "cycle %d: status {locked, draining, pending, epoch} expected %s seen %s"
                          % (cycle, format(model.status[cycle], "04b"), fmt_bits(seen[cycle]["link_regs_status"], 4)))

        # Apply pulses
        for cycle in range(RESET_CYCLES, cycles):
            apply = seen[cycle]["link_regs_apply"]
            if cycle in model.applies:
                if apply != 1 or seen[cycle]["link_regs_apply_epoch"] != model.applies[cycle]:
                    self.fail("apply", "cycle %d: apply to epoch %d expected, seen apply %s epoch %s"
                              % (cycle, model.applies[cycle], apply, seen[cycle]["link_regs_apply_epoch"]))
            elif apply != 0:
                self.fail("apply", "cycle %d: apply %s not expected" % (cycle, apply))

        # Error pulses, counted per link within the slack of each event
        end = cycles - 1
        for kind, port in (("crc", "link_regs_crc_error"), ("incomplete", "link_regs_incomplete"),
                           ("align", "link_regs_align_error")):
            for link in range(LINKS):
                count = sum(1 for c in range(RESET_CYCLES, cycles)
                            if seen[c][port] is None or seen[c][port] >> link & 1)
                events = model.events[kind][link]
                low = sum(1 for first, last in events if last <= end)
                high = sum(1 for first, last in events if first <= end)
                if not low <= count <= high:
                    self.fail("count", "%s link %d: %d pulses seen, %d..%d expected (events at %s)"
                              % (kind, link, count, low, high, [first for first, _ in events][:8]))
        count = sum(1 for c in range(RESET_CYCLES, cycles) if seen[c]["link_regs_orbit_error"] != 0)
        low = sum(1 for first, last in model.orbit_events if last <= end)
        high = sum(1 for first, last in model.orbit_events if first <= end)
        if not low <= count <= high:
            self.fail("count", "orbit error: %d pulses seen, %d..%d expected (markers at %s)"
                      % (count, low, high, [first - 1 for first, _ in model.orbit_events]))

    def summary(self):
        log = self.dut._log
        model = self.model
        log.info("%d crossings, first at s=%s, applies at %s, orbit errors at %s",
                 len(model.crossings), model.crossings[0]["s"] if model.crossings else None,
                 sorted(model.applies), [first - 1 for first, _ in model.orbit_events])
        for link, receiver in enumerate(model.receivers):
            good = [c["bc"] for c in model.crossings if c["good"][link]]
            log.debug("link %d: in sync from %s, first good bc %s", link, receiver.sync_cycles,
                      good[0] if good else None)

    def finish(self):
        self.summary()
        for kind, texts in self.errors.items():
            self.dut._log.error("%s: %d mismatches", kind, len(texts))
            for text in texts[:6]:
                self.dut._log.error("  %s", text)
        assert not self.errors, "mismatches in %s" % ", ".join(sorted(self.errors))

    def first_good(self, link):
        for crossing in self.model.crossings:
            if crossing["good"][link]:
                return crossing
        return None


def describe_verdict(value):
    if value is None:
        return "unknown"
    xing = value >> 37
    return "{bc %d, orbit_start %d, epoch %d, empty %d, bad %05x, mask %05x}" % (
        xing >> 2, xing >> 1 & 1, xing & 1, value >> 36 & 1, value >> 18 & MASK_ALL, value & MASK_ALL)


def fmt_bits(value, width):
    return "unknown" if value is None else format(value, "0%db" % width)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def crc_check_values(dut):
    assert crc16(b"123456789") == 0x29B1
    words = [0x01230201] + [((k + 1) << 8) | k for k in range(1, WORDS)]
    assert (frame_crc(words) << 16 | words[13]) == 0xABA70E0D
    try:
        from pjt_model.crc import encode_frame as model_encode
    except ImportError:
        return
    ecal = [random.randrange(256) for _ in range(WORDS)]
    hcal = [random.randrange(256) for _ in range(WORDS)]
    assert list(model_encode(0x5A5, ecal, hcal)) == encode_frame(0x5A5, ecal, hcal)


@cocotb.test()
async def framing_from_reset(dut):
    """Receivers hunt from reset at every phase and lock within 210 cycles."""
    stim = Stimulus(1400, delay=30, orbit=8, skew=[2 + (7 * link) % 43 for link in range(LINKS)])
    stim.start = RESET_CYCLES + 40
    stim.orbit_markers()
    stim.marker[2] = 1
    stim.silent_until = {3: 100, 4: 57}
    bench = LinkBench(dut, stim)
    await bench.run()
    for link, receiver in enumerate(bench.model.receivers):
        began = max(RESET_CYCLES, stim.silent_until.get(link, 0))
        assert receiver.sync_cycles and receiver.sync_cycles[0] - began <= 210, \
            "model: link %d sync at %s" % (link, receiver.sync_cycles)
        first = bench.first_good(link)
        dut._log.info("link %d: in sync in cycle %d, first good crossing bc %s at s=%s", link,
                      receiver.sync_cycles[0], first and first["bc"], first and first["s"])
    bench.finish()


@cocotb.test()
async def link_slip(dut):
    stim = Stimulus(1800, delay=30, orbit=8, skew=[20] * LINKS)
    stim.orbit_markers()
    stim.skew_change = {5: {30: 21}, 6: {40: 19}, 7: {35: 44}}
    bench = LinkBench(dut, stim)
    await bench.run()
    bench.finish()


@cocotb.test()
async def crc_errors(dut):
    stim = Stimulus(1600, delay=30, orbit=8)
    stim.orbit_markers()
    stim.corrupt = {(2, 30), (3, 30), (3, 31), (4, 30), (4, 32), (7, 30), (7, 32), (8, 40), (8, 41), (8, 42)}
    stim.lost = {(7, 31, 5)}
    bench = LinkBench(dut, stim)
    await bench.run()
    for link in (3, 7, 8):
        assert len(bench.model.receivers[link].sync_cycles) == 2, "model: link %d did not hunt" % link
    bench.finish()


@cocotb.test()
async def lost_words(dut):
    stim = Stimulus(1400, delay=30, orbit=8)
    stim.orbit_markers()
    stim.lost = {(1, 30, 0), (2, 30, 13)} | {(3, 30, k) for k in range(7, 14)}
    stim.lost |= {(9, 33, 0), (9, 34, 0)} | {(10, 33, k) for k in range(14)}
    bench = LinkBench(dut, stim)
    await bench.run()
    bench.finish()


@cocotb.test()
async def skew_window_edges(dut):
    skew = [random.randint(2, 44) for _ in range(LINKS)]
    skew[0:4] = [44, 2, 45, 1]
    stim = Stimulus(1400, delay=50, orbit=8, skew=skew)
    stim.orbit_markers()
    stim.set_shadow(0, 1 << 2)
    bench = LinkBench(dut, stim)
    await bench.run()
    late = [c for c in bench.model.crossings if c["s"] > 700 and "verdict" in c]
    assert all(c["good"][0] and c["good"][1] and not c["good"][2] and not c["good"][3] for c in late)
    bench.finish()


@cocotb.test()
async def wrong_bunch_counter(dut):
    stim = Stimulus(1300, delay=30, orbit=8)
    stim.orbit_markers()
    stim.wrong_bc = {(8, 30): 5, (9, 30): 4 + 30 % 8, (9, 31): 0xFFF}
    bench = LinkBench(dut, stim)
    await bench.run()
    bench.finish()


@cocotb.test()
async def dead_link(dut):
    stim = Stimulus(1300, delay=30, orbit=8)
    stim.orbit_markers()
    stim.dead = {10, 11}
    stim.set_shadow(0, 1 << 10)
    stim.set_shadow(700, (1 << 10) | (1 << 11))
    bench = LinkBench(dut, stim)
    await bench.run()
    bench.finish()


@cocotb.test()
async def align_delay_minimum(dut):
    stim = Stimulus(1200, delay=0, orbit=8)
    stim.orbit_markers()
    bench = LinkBench(dut, stim)
    await bench.run()
    bench.finish()


@cocotb.test()
async def align_delay_maximum(dut):
    stim = Stimulus(1300, delay=63, orbit=8)
    stim.orbit_markers()
    bench = LinkBench(dut, stim)
    await bench.run()
    bench.finish()


@cocotb.test()
async def lock_delay_sampled_after_marker(dut):
    stim = Stimulus(1000, delay=12, orbit=8)
    stim.orbit_markers(first=8)
    lock = stim.marker_for(8)
    stim.delay = [40] * (lock + 1) + [12] * (stim.cycles - lock - 1)
    bench = LinkBench(dut, stim)
    await bench.run()
    bench.finish()


@cocotb.test()
async def marker_acceptance(dut):
    stim = Stimulus(3400, delay=40, orbit=104, skew=[random.randint(2, 40) for _ in range(LINKS)])
    stim.orbit_markers()
    lock = stim.marker_for(0)
    stim.marker[lock + 10] = 1
    stim.marker_for(4)
    stim.marker_for(101)
    stim.marker_for(60, offset=3)
    stim.marker_for(105)
    stim.marker_for(120, offset=-1)
    bench = LinkBench(dut, stim)
    await bench.run()
    assert len(bench.model.orbit_events) == 6
    assert len(bench.model.applies) == 3
    bench.finish()


@cocotb.test()
async def short_orbits(dut):
    """Orbits of 8 and 12 crossings are accepted, 4 and 10 are orbit errors."""
    stim = Stimulus(2600, delay=25, orbit=4096, orbit_starts=[0, 8, 16, 28, 48, 56])
    stim.orbit_markers()
    stim.marker_for(32)
    stim.marker_for(42)
    bench = LinkBench(dut, stim)
    await bench.run()
    assert len(bench.model.orbit_events) == 2
    bench.finish()


@cocotb.test()
async def apply_and_epoch(dut):
    stim = Stimulus(1900, delay=30, orbit=8)
    stim.orbit_markers()
    stim.dead = {12}
    for j, mask in ((0, 1 << 12), (8, 0), (16, 1 << 12 | 1 << 3), (24, 1 << 12 | 1 << 5), (32, 0)):
        stim.set_shadow(stim.time(j) - 200, mask, threshold=j, fraction=255 - j)
    start16 = stim.time(16)
    stim.block[start16] = 1
    start24 = stim.time(24)
    stim.block[start24 - 1] = 1
    stim.block[start24 + 1] = 1
    for c in range(stim.time(32) - 20, stim.time(32) + 20):
        stim.block[c] = 1
    bench = LinkBench(dut, stim)
    await bench.run()
    bench.finish()


@cocotb.test()
async def resync(dut):
    stim = Stimulus(3000, delay=30, orbit=8)
    stim.orbit_markers()
    first = stim.time(17) + 5
    stim.resync[first] = 1
    second = stim.time(50)
    stim.resync[second] = 1
    third = stim.marker_for(72) + 10
    stim.resync[third] = 1
    stim.resync[stim.time(150)] = 1
    bench = LinkBench(dut, stim)
    await bench.run()
    starts = [c["s"] for c in bench.model.crossings]
    assert first + 1 not in starts and second in starts
    bench.finish()


@cocotb.test()
async def drain_edges(dut):
    """A marker in the last drain cycle is ignored and the next cycle locks."""
    stim = Stimulus(1600, delay=31, orbit=8)
    stim.orbit_markers()
    relock = stim.marker_for(40)
    stim.resync[relock - 81] = 1
    stim.marker[relock - 1] = 1
    stim.marker[relock - 81] = 1
    bench = LinkBench(dut, stim)
    await bench.run()
    assert relock - 81 + 1 + 31 not in [c["s"] for c in bench.model.crossings]
    assert stim.time(40) in [c["s"] for c in bench.model.crossings]
    assert not bench.model.orbit_events
    bench.finish()
