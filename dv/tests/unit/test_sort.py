# =============================================================================
# test_sort.py : streaming top-six sort unit testbench
# =============================================================================
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

# -----------------------------------------------------------------------------
# Record layouts
# -----------------------------------------------------------------------------
JETS = 6
ET_W = 13
PHI_W = 5
RING_W = 4
JET_W = 1 + RING_W + PHI_W + ET_W
XING_W = 12 + 1 + 1
ET_MAX = (1 << ET_W) - 1

# Result of ring 13 leaves six cycles after ring 13 is on the input
SORT_LATENCY = 6


def pack_jet(jet):
    if jet is None:
        return 0
    et, eta, phi = jet
    return (1 << (JET_W - 1)) | (eta << (PHI_W + ET_W)) | (phi << ET_W) | et


def pack_xing(xing):
    bc, orbit_start, epoch = xing
    return (bc << 2) | (orbit_start << 1) | epoch


def pack_ctl(valid, first, last, ring, xing):
    return (
        (valid << (2 + RING_W + XING_W))
        | (first << (1 + RING_W + XING_W))
        | (last << (RING_W + XING_W))
        | (ring << XING_W)
        | pack_xing(xing)
    )


def pack_top(xing, jets):
    word = pack_xing(xing) << (JETS * JET_W)
    for slot, jet in enumerate(jets):
        word |= pack_jet(jet) << (slot * JET_W)
    return word


def unpack_top(word):
    jets = []
    for slot in range(JETS):
        field = (word >> (slot * JET_W)) & ((1 << JET_W) - 1)
        jets.append(
            (
                field >> (JET_W - 1),
                (field >> (PHI_W + ET_W)) & 0xF,
                (field >> ET_W) & 0x1F,
                field & ET_MAX,
            )
        )
    xing = word >> (JETS * JET_W)
    return (xing >> 2, (xing >> 1) & 1, xing & 1), jets


def expected_top(crossing):
    jets = [jet for ring in crossing["rings"] for jet in ring if jet is not None]
    ordered = sorted(jets, key=lambda jet: (-jet[0], jet[1], jet[2]))[:JETS]
    return pack_top(crossing["xing"], ordered + [None] * (JETS - len(ordered)))


def read_int(handle):
    text = str(handle.value)
    if text.strip("01"):
        return None
    return int(text, 2)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class SortBench:
    def __init__(self, dut):
        self.dut = dut
        self.candidates = len(dut.seed_sort_cand_s10) // JET_W
        self.rings = self._rings()
        self.cycle = 0
        self.errors = []

    def _rings(self):
        try:
            return int(self.dut.NUM_RINGS.value)
        except (AttributeError, TypeError, ValueError):
            return int(os.environ.get("PJT_NUM_RINGS", "14"))

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.seed_sort_ctl_s10.value = 0
        dut.seed_sort_cand_s10.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    # One crossing is NUM_RINGS lists of NUM_CANDIDATES entries, None or (et, eta, phi)
    def random_crossing(self, occupancy, et_pool=None, bc=None):
        rings = []
        for ring in range(self.rings):
            cands = []
            for index in range(self.candidates):
                if random.random() < occupancy:
                    et = random.choice(et_pool) if et_pool else random.randint(1, ET_MAX)
                    cands.append((et, ring, 2 * index + random.randint(0, 1)))
                else:
                    cands.append(None)
            rings.append(cands)
        xing = (
            random.randrange(4096) if bc is None else bc,
            random.randint(0, 1),
            random.randint(0, 1),
        )
        return {"rings": rings, "xing": xing}

    def crossing_with(self, jets):
        # jets: list of (et, eta, phi), at most one per sector pair and ring
        rings = [[None] * self.candidates for _ in range(self.rings)]
        for et, eta, phi in jets:
            assert rings[eta][phi // 2] is None
            rings[eta][phi // 2] = (et, eta, phi)
        xing = (random.randrange(4096), random.randint(0, 1), random.randint(0, 1))
        return {"rings": rings, "xing": xing}

    async def run(self, schedule, tail=SORT_LATENCY + 8):
        """Drive a schedule of crossings and gaps (int = idle cycles), check every cycle."""
        dut = self.dut
        stream = []
        expected = {}
        for item in schedule:
            if isinstance(item, int):
                stream.extend([(0, 0)] * item)
                continue
            for ring, cands in enumerate(item["rings"]):
                ctl = pack_ctl(1, int(ring == 0), int(ring == self.rings - 1), ring, item["xing"])
                word = 0
                for index, jet in enumerate(cands):
                    word |= pack_jet(jet) << (index * JET_W)
                stream.append((ctl, word))
            expected[len(stream) - 1 + SORT_LATENCY] = expected_top(item)
        stream.extend([(0, 0)] * tail)

        pulses = 0
        for step, (ctl, word) in enumerate(stream):
            valid = read_int(dut.sort_out_valid_s16)
            top = read_int(dut.sort_out_top_s16)
            want = expected.get(step)
            if valid is None:
                self.fail(step, "sort_out_valid_s16 is unknown")
            elif want is None and valid:
                self.fail(step, "unexpected valid pulse")
            elif want is not None and not valid:
                self.fail(step, "missing valid pulse")
            elif want is not None:
                pulses += 1
                if top != want:
                    self.fail(step, "top mismatch\n  expected %s\n  seen     %s"
                              % (self.describe(want), self.describe(top)))
            dut.seed_sort_ctl_s10.value = ctl
            dut.seed_sort_cand_s10.value = word
            await FallingEdge(dut.clk)
        if pulses != len(expected):
            self.fail(len(stream), "%d of %d results seen" % (pulses, len(expected)))

    def describe(self, word):
        if word is None:
            return "unknown"
        xing, jets = unpack_top(word)
        return "xing=%s jets=%s" % (xing, jets)

    def fail(self, step, text):
        self.errors.append("step %d: %s" % (step, text))
        self.dut._log.error("step %d: %s", step, text)

    def finish(self):
        assert not self.errors, "%d mismatches, first: %s" % (len(self.errors), self.errors[0])


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_crossings(dut):
    bench = SortBench(dut)
    await bench.reset()
    schedule = [bench.random_crossing(random.choice([0.1, 0.3, 0.7, 1.0])) for _ in range(40)]
    await bench.run(schedule)
    bench.finish()


@cocotb.test()
async def equal_et(dut):
    bench = SortBench(dut)
    await bench.reset()
    schedule = []
    for pool in ([500], [7, 8], [100, 100, 101], [1, 2, 3], [4095, 4096, 4097]):
        for occupancy in (0.2, 0.5, 1.0):
            schedule.append(bench.random_crossing(occupancy, et_pool=pool))

    # Ties inside one ring and across rings, decided by eta then phi
    last = bench.rings - 1
    schedule.append(bench.crossing_with([(50, last, 2 * c + 1) for c in range(bench.candidates)]))
    schedule.append(bench.crossing_with(
        [(50, eta, 0) for eta in range(bench.rings)] + [(50, 0, 3), (50, last, 2)]))
    schedule.append(bench.crossing_with(
        [(9, last, 1), (9, last, 2), (9, 0, 2 * bench.candidates - 1), (10, last, 2 * bench.candidates - 2)]))
    await bench.run(schedule)
    bench.finish()


@cocotb.test()
async def all_invalid(dut):
    bench = SortBench(dut)
    await bench.reset()
    full = bench.random_crossing(1.0)
    empty = [bench.random_crossing(0.0) for _ in range(3)]
    await bench.run(empty + [full] + empty + [full, empty[0]])
    bench.finish()


@cocotb.test()
async def fewer_than_six(dut):
    bench = SortBench(dut)
    await bench.reset()
    schedule = []
    for count in (1, 2, 3, 4, 5, 6, 5, 1):
        slots = random.sample(
            [(eta, c) for eta in range(bench.rings) for c in range(bench.candidates)], count)
        schedule.append(bench.crossing_with(
            [(random.randint(1, ET_MAX), eta, 2 * c + random.randint(0, 1)) for eta, c in slots]))
    # Single jets on the first and on the last ring
    schedule.append(bench.crossing_with([(3, 0, 0)]))
    schedule.append(bench.crossing_with([(3, bench.rings - 1, 2 * bench.candidates - 1)]))
    await bench.run(schedule)
    bench.finish()


@cocotb.test()
async def saturated_et(dut):
    bench = SortBench(dut)
    await bench.reset()
    schedule = [
        bench.random_crossing(1.0, et_pool=[ET_MAX]),
        bench.random_crossing(0.5, et_pool=[ET_MAX, ET_MAX - 1, 1]),
        bench.random_crossing(1.0, et_pool=[ET_MAX]),
        bench.random_crossing(0.3, et_pool=[ET_MAX, 0x1000, 0x0FFF]),
    ]
    await bench.run(schedule)
    bench.finish()


@cocotb.test()
async def back_to_back(dut):
    """A crossing of large ETs followed by crossings of small ETs must not leak."""
    bench = SortBench(dut)
    await bench.reset()
    schedule = []
    for _ in range(6):
        schedule.append(bench.random_crossing(1.0, et_pool=list(range(8000, 8192))))
        schedule.append(bench.random_crossing(0.2, et_pool=list(range(1, 20))))
        schedule.append(bench.random_crossing(0.0))
        schedule.append(bench.crossing_with([(1, 0, 0)]))
    await bench.run(schedule)
    bench.finish()


@cocotb.test()
async def gap_between_crossings(dut):
    bench = SortBench(dut)
    await bench.reset()
    schedule = []
    for gap in (1, 2, 5, bench.rings - 1, bench.rings, 20, 3):
        schedule.append(bench.random_crossing(0.6))
        schedule.append(gap)
    schedule.append(bench.random_crossing(0.6))
    schedule.append(bench.random_crossing(0.6))
    await bench.run(schedule, tail=40)
    bench.finish()
