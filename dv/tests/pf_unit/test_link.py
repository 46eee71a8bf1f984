# =============================================================================
# test_link.py : link unit against the reference link and sums
# =============================================================================
import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import link_reference as ref
from link_reference import Bank, Cluster, Track, Vertex

CROSSING_CLOCKS = 14
CLUSTER_CYCLE = 8
TRACK_CYCLE = 15
VERTEX_CYCLE = 19
CAND_CYCLE = 21
FINISH_CYCLE = 33
FINISH_HOLD = 42
RESET_CYCLES = 4
START_CYCLE = RESET_CYCLES + 4
DRAIN_CYCLES = FINISH_HOLD + 8
REPORT_LIMIT = 20

ETA_BITS = 10
ETA_MAX = (1 << ETA_BITS) - 1
GLOBAL_ETA_MAX = 127
SECTORS = 18
PT_MAX = (1 << 13) - 1
Z0_MIN = -512
Z0_MAX = 511
DZ_MAX_LIMIT = 1023
BC_MOD = 4096

# -----------------------------------------------------------------------------
# Packed records, fields from the most significant bit down
# -----------------------------------------------------------------------------
XING = (("bc", 12), ("orbit_start", 1), ("epoch", 1))
STREAM_CTL = (("valid", 1), ("first", 1), ("last", 1), ("index", 4), ("xing", 14))
CLUSTER = (("present", 1), ("eta", 10), ("phi", 8), ("et", 13))
TRACK = (("present", 1), ("pt", 13), ("vertex_pt", 13), ("eta", 10), ("phi", 8), ("z0", 10), ("charge", 1))
VERTEX = (("valid", 1), ("bin", 5))
CAND = (("reserved", 6), ("index", 7), ("cluster", 5), ("charge", 1), ("z0_weight", 10), ("phi", 8),
        ("eta", 10), ("pt", 14), ("linked", 1), ("neutral", 1), ("valid", 1))
CONTEXT = (("xing", 14), ("vertex", 6), ("pileup_count", 6))
FINISH = (("cluster", 32), ("track_sum", 14), ("puppi_sum", 32))
BANK = (("calo_mask", 4), ("track_mask", 4), ("eta_offset", 28), ("quality_min", 3), ("pt_min", 13),
        ("vertex_pt_cap", 13), ("vertex_min", 22), ("dz_max", 10), ("dr2_link", 10), ("calo_scale", 8),
        ("neutral_min", 14), ("dr2_puppi", 10), ("dr2_min", 10), ("puppi_pt_cap", 8), ("alpha_offset", 9),
        ("puppi_min", 14), ("weight", 576))


def width(layout):
    return sum(bits for _, bits in layout)


def pack(layout, values):
    word = 0
    for name, bits in layout:
        word = word << bits | (int(values.get(name, 0)) & ((1 << bits) - 1))
    return word


def unpack(layout, word):
    values = {}
    for name, bits in reversed(layout):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


def pack_array(words, bits):
    value = 0
    for index, word in enumerate(words):
        value |= word << (bits * index)
    return value


def split_array(value, bits, count):
    mask = (1 << bits) - 1
    return [(value >> (bits * index)) & mask for index in range(count)]


def pack_xing(xing):
    return pack(XING, xing)


def pack_cluster(cluster):
    return pack(CLUSTER, vars(cluster)) if cluster.present else 0


def pack_track(track):
    return pack(TRACK, vars(track)) if track.present else 0


def pack_vertex(vertex):
    return pack(VERTEX, vars(vertex))


def pack_candidate(candidate):
    return pack(CAND, vars(candidate)) if candidate.valid else 0


def pack_finish(finish):
    return pack(FINISH, {"cluster": pack_cluster(finish.cluster), "track_sum": finish.track_sum,
                         "puppi_sum": finish.puppi_sum})


def pack_bank(bank):
    values = dict(bank.other)
    values.update(dz_max=bank.dz_max, dr2_link=bank.dr2_link, dr2_puppi=bank.dr2_puppi, dr2_min=bank.dr2_min,
                  puppi_pt_cap=bank.puppi_pt_cap)
    return pack(BANK, values)


def stream_ctl(index, count, xing):
    return pack(STREAM_CTL, {"valid": 1, "first": index == 0, "last": index == count - 1, "index": index,
                             "xing": pack_xing(xing)})


def describe(layout, word):
    if word is None:
        return "X"
    return " ".join(f"{name}={value:#x}" for name, value in unpack(layout, word).items() if name != "reserved" or value)


# -----------------------------------------------------------------------------
# Random records
# -----------------------------------------------------------------------------
def random_bank(rng):
    other = {name: int.from_bytes(rng.bytes((bits + 7) // 8), "little") % (1 << bits) for name, bits in BANK}
    return Bank(
        dz_max=int(rng.integers(0, 64) if rng.random() < 0.5 else rng.integers(0, DZ_MAX_LIMIT + 1)),
        dr2_link=int(rng.integers(0, ref.DR2_LIMIT_MAX + 1)),
        dr2_puppi=int(rng.integers(0, ref.DR2_LIMIT_MAX + 1)),
        dr2_min=int(rng.choice([1, rng.integers(1, 16), rng.integers(1, ref.DR2_LIMIT_MAX + 1)])),
        puppi_pt_cap=int(rng.integers(0, 256)),
        other=other,
    )


def cluster_at(eta_ring, sector, et):
    return Cluster(1, 8 * eta_ring + 4, 8 * sector + 4, et)


def random_clusters(rng, count, fill):
    """Clusters gathered round one spot so that tracks see several of them."""
    centre_eta = int(rng.integers(0, GLOBAL_ETA_MAX + 1))
    centre_sector = int(rng.integers(0, SECTORS))
    clusters = []
    for _ in range(count):
        if rng.random() >= fill:
            clusters.append(Cluster())
            continue
        if rng.random() < 0.8:
            eta_ring = int(np.clip(centre_eta + rng.integers(-3, 4), 0, GLOBAL_ETA_MAX))
            sector = (centre_sector + int(rng.integers(-2, 3))) % SECTORS
        else:
            eta_ring = int(rng.integers(0, GLOBAL_ETA_MAX + 1))
            sector = int(rng.integers(0, SECTORS))
        clusters.append(cluster_at(eta_ring, sector, int(rng.integers(0, 1 << 13))))
    return clusters


def random_pt(rng):
    mode = rng.random()
    if mode < 0.5:
        return int(rng.integers(0, 300))
    if mode < 0.9:
        return int(rng.integers(0, 2000))
    return int(rng.integers(0, PT_MAX + 1))


def random_track(rng, clusters, vertex, bank, fill):
    if rng.random() >= fill:
        return Track()
    present = [cluster for cluster in clusters if cluster.present]
    if present and rng.random() < 0.85:
        near = present[int(rng.integers(0, len(present)))]
        eta = int(np.clip(near.eta + rng.integers(-20, 21), 0, ETA_MAX))
        phi = (near.phi + int(rng.integers(-20, 21))) % ref.PHI_PERIOD
    else:
        eta = int(rng.integers(0, ETA_MAX + 1))
        phi = int(rng.integers(0, ref.PHI_PERIOD))
    if rng.random() < 0.8:
        reach = bank.dz_max + 8
        z0 = int(np.clip(vertex.z() + rng.integers(-reach, reach + 1), Z0_MIN, Z0_MAX))
    else:
        z0 = int(rng.integers(Z0_MIN, Z0_MAX + 1))
    pt = random_pt(rng)
    vertex_pt = min(pt, int(rng.integers(0, PT_MAX + 1)))
    return Track(1, pt, vertex_pt, eta, phi, z0, int(rng.integers(0, 2)))


def random_vertex(rng):
    return Vertex(int(rng.random() < 0.85), int(rng.integers(0, 32)))


# -----------------------------------------------------------------------------
# Stimulus plan
# -----------------------------------------------------------------------------
class Crossing:
    def __init__(self, number, start, xing, clusters, tracks, vertex, bank):
        self.number = number
        self.start = start
        self.xing = xing
        self.clusters = clusters
        self.tracks = tracks
        self.vertex = vertex
        self.bank = bank
        self.result = ref.crossing(clusters, tracks, vertex, bank)
        self.lost = False


class Plan:
    """Per-cycle inputs of the link and the outputs expected of them."""

    def __init__(self, num_calo, num_track, rng):
        self.num_calo = num_calo
        self.num_track = num_track
        self.num_cluster = ref.CALO_JETS * num_calo
        self.rng = rng
        self.cycle = START_CYCLE
        self.bc = int(rng.integers(0, BC_MOD))
        self.crossings = []
        self.bank_changes = {0: [Bank(), Bank()]}
        self.banks = [Bank(), Bank()]
        self.resets = []

    # Configuration and control
    def set_banks(self, bank0, bank1):
        self.banks = [bank0, bank1]
        self.bank_changes[self.cycle] = list(self.banks)

    def set_bank(self, epoch, bank):
        banks = list(self.banks)
        banks[epoch] = bank
        self.set_banks(*banks)

    def idle(self, cycles):
        self.cycle += cycles

    def reset(self, cycles):
        self.resets.append((self.cycle, self.cycle + cycles))
        for crossing in self.crossings:
            if crossing.start + FINISH_HOLD >= self.cycle:
                crossing.lost = True
        self.cycle += cycles + 2

    # Crossings
    def add(self, clusters, tracks, vertex, epoch=0, orbit_start=None):
        assert len(clusters) == self.num_cluster and len(tracks) == self.num_track
        if orbit_start is None:
            orbit_start = int(self.rng.random() < 0.1)
        xing = {"bc": self.bc, "orbit_start": orbit_start, "epoch": epoch}
        self.bc = (self.bc + 1) % BC_MOD
        crossing = Crossing(len(self.crossings), self.cycle, xing, clusters, tracks, vertex, self.banks[epoch])
        self.crossings.append(crossing)
        self.cycle += CROSSING_CLOCKS
        return crossing

    def add_random(self, count, epoch=0, gaps=None, cluster_fill=None, track_fill=None):
        for b in range(count):
            if gaps is not None:
                self.cycle += int(gaps[b])
            fill = cluster_fill if cluster_fill is not None else float(self.rng.uniform(0.3, 1.0))
            clusters = random_clusters(self.rng, self.num_cluster, fill)
            vertex = random_vertex(self.rng)
            bank = self.banks[epoch]
            fill = track_fill if track_fill is not None else float(self.rng.uniform(0.2, 1.0))
            tracks = [[random_track(self.rng, clusters, vertex, bank, fill) for _ in range(ref.LINK_TRACKS)]
                      for _ in range(self.num_track)]
            self.add(clusters, tracks, vertex, epoch)

    def end(self):
        return self.cycle + DRAIN_CYCLES

    def bank_at(self, cycle):
        return self.bank_changes[max(c for c in self.bank_changes if c <= cycle)]

    def validate(self):
        """A bank must hold still while a crossing of its epoch is in the unit."""
        for crossing in self.crossings:
            epoch = crossing.xing["epoch"]
            for cycle in range(crossing.start, crossing.start + FINISH_HOLD + 1):
                assert self.bank_at(cycle)[epoch] is crossing.bank, \
                    f"plan error: bank {epoch} changes within crossing {crossing.number}"
        starts = [crossing.start for crossing in self.crossings]
        assert all(b - a >= CROSSING_CLOCKS for a, b in zip(starts, starts[1:])), "plan error: crossings overlap"

    # Per-cycle view
    def build(self):
        self.validate()
        cluster_in = {}
        track_in = {}
        found = set()
        vertex_in = {}
        expect_ctl = {}
        expect_cand = {}
        expect_context = {}
        expect_finish = {}
        dont_care = set()
        reset_cycles = {c for begin, end in self.resets for c in range(begin, end)}
        first_reset = {crossing.number: min((b for b, _ in self.resets if b >= crossing.start), default=None)
                       for crossing in self.crossings}
        for crossing in self.crossings:
            s = crossing.start
            stop = first_reset[crossing.number] if crossing.lost else None

            def live(cycle):
                return stop is None or cycle < stop

            for j in range(ref.CALO_JETS):
                if live(s + CLUSTER_CYCLE + j):
                    words = [pack_cluster(crossing.clusters[ref.CALO_JETS * p + j]) for p in range(self.num_calo)]
                    cluster_in[s + CLUSTER_CYCLE + j] = (stream_ctl(j, ref.CALO_JETS, crossing.xing),
                                                         pack_array(words, width(CLUSTER)))
            for k in range(ref.LINK_TRACKS):
                if live(s + TRACK_CYCLE + k):
                    words = [pack_track(crossing.tracks[t][k]) for t in range(self.num_track)]
                    track_in[s + TRACK_CYCLE + k] = (stream_ctl(k, ref.LINK_TRACKS, crossing.xing),
                                                     pack_array(words, width(TRACK)))
            if live(s + VERTEX_CYCLE):
                found.add(s + VERTEX_CYCLE)
                vertex_in[s + VERTEX_CYCLE] = pack_vertex(crossing.vertex)

            if crossing.lost:
                # Outputs up to the cycle in which rst_n falls may be valid but are not compared
                dont_care.update(range(s + CAND_CYCLE, min(s + FINISH_HOLD, stop) + 1))
                continue

            result = crossing.result
            for k in range(ref.LINK_TRACKS):
                cycle = s + CAND_CYCLE + k
                expect_ctl[cycle] = (crossing, stream_ctl(k, ref.LINK_TRACKS, crossing.xing))
                expect_cand[cycle] = [pack_candidate(result.candidates[k][t]) for t in range(self.num_track)]
            expect_context[s + CAND_CYCLE + ref.LINK_TRACKS - 1] = pack(CONTEXT, {
                "xing": pack_xing(crossing.xing), "vertex": pack_vertex(crossing.vertex),
                "pileup_count": result.pileup_count})
            finish = [pack_finish(entry) for entry in result.finish]
            for cycle in range(s + FINISH_CYCLE, s + FINISH_HOLD + 1):
                expect_finish[cycle] = (crossing, pack_xing(crossing.xing), finish)
        return {
            "cluster_in": cluster_in, "track_in": track_in, "found": found, "vertex_in": vertex_in,
            "expect_ctl": expect_ctl, "expect_cand": expect_cand, "expect_context": expect_context,
            "expect_finish": expect_finish, "dont_care": dont_care, "reset": reset_cycles,
        }


# -----------------------------------------------------------------------------
# Driver and checks
# -----------------------------------------------------------------------------
def read(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


def check_widths(dut, num_calo, num_track):
    expected = {
        "cluster_ctl": width(STREAM_CTL), "cluster": num_calo * width(CLUSTER), "track": num_track * width(TRACK),
        "vertex": width(VERTEX), "bank": 2 * width(BANK), "cand_ctl": width(STREAM_CTL),
        "cand": num_track * width(CAND), "crossing_context": width(CONTEXT), "puppi_xing": width(XING),
        "finish": ref.CALO_JETS * num_calo * width(FINISH),
    }
    wrong = [f"{name}: {len(getattr(dut, name))} bits, expected {bits}" for name, bits in expected.items()
             if len(getattr(dut, name)) != bits]
    assert not wrong, "record widths differ from the package: " + ", ".join(wrong)


async def execute(dut, plan):
    view = plan.build()
    seen = {}
    bank_word = None
    vertex_word = 0

    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("cluster_ctl", "cluster", "track_ctl", "track", "vertex_found", "vertex"):
        getattr(dut, name).value = 0
    for cycle in range(plan.end()):
        await FallingEdge(dut.clk)
        dut.rst_n.value = int(cycle >= RESET_CYCLES and cycle not in view["reset"])

        # outputs of this cycle
        seen[cycle] = (read(dut.cand_ctl), read(dut.cand), read(dut.crossing_context), read(dut.puppi_valid),
                       read(dut.puppi_xing), read(dut.finish))

        # inputs of this cycle
        ctl, word = view["cluster_in"].get(cycle, (0, 0))
        dut.cluster_ctl.value = ctl
        dut.cluster.value = word
        ctl, word = view["track_in"].get(cycle, (0, 0))
        dut.track_ctl.value = ctl
        dut.track.value = word
        dut.vertex_found.value = int(cycle in view["found"])
        vertex_word = view["vertex_in"].get(cycle, vertex_word)
        dut.vertex.value = vertex_word
        banks = plan.bank_at(cycle)
        word = pack_bank(banks[1]) << width(BANK) | pack_bank(banks[0])
        if word != bank_word:
            dut.bank.value = word
            bank_word = word
    return view, seen


def crossing_name(crossing):
    return f"crossing {crossing.number} (s={crossing.start}, bc={crossing.xing['bc']}, epoch={crossing.xing['epoch']})"


def track_case(crossing, t, k):
    track = crossing.tracks[t][k]
    clusters = [f"c{c}:{vars(cl)}" for c, cl in enumerate(crossing.clusters) if cl.present]
    return (f"track t={t} k={k} {vars(track)}, vertex {vars(crossing.vertex)}, "
            f"bank dz_max={crossing.bank.dz_max} dr2_link={crossing.bank.dr2_link} "
            f"dr2_puppi={crossing.bank.dr2_puppi} dr2_min={crossing.bank.dr2_min} "
            f"puppi_pt_cap={crossing.bank.puppi_pt_cap}, clusters {clusters}")


def check(dut, plan, view, seen):
    failures = []
    num_track = plan.num_track
    num_cluster = plan.num_cluster
    expect_ctl = view["expect_ctl"]
    expect_finish = view["expect_finish"]
    puppi_pulses = {crossing.start + FINISH_CYCLE for crossing in plan.crossings if not crossing.lost}
    checked_cycles = [cycle for cycle in seen if cycle > RESET_CYCLES]

    for cycle in checked_cycles:
        ctl, cand, context, puppi_valid, puppi_xing, finish = seen[cycle]
        tolerated = cycle in view["dont_care"]

        # schedule
        valid = None if ctl is None else ctl >> (width(STREAM_CTL) - 1)
        if cycle in expect_ctl:
            crossing, expected = expect_ctl[cycle]
            if ctl != expected:
                failures.append(f"cycle {cycle} {crossing_name(crossing)}: link_sort_ctl "
                                f"{describe(STREAM_CTL, ctl)}, expected {describe(STREAM_CTL, expected)}")
        elif valid != 0 and not tolerated:
            failures.append(f"cycle {cycle}: link_sort_ctl {describe(STREAM_CTL, ctl)} with no crossing due")
        pulse = int(cycle in puppi_pulses)
        if puppi_valid != pulse and not (tolerated and puppi_valid == 1):
            failures.append(f"cycle {cycle}: link_puppi_valid {puppi_valid}, expected {pulse}")

        # charged candidates
        if cycle in expect_ctl:
            crossing, _ = expect_ctl[cycle]
            k = cycle - crossing.start - CAND_CYCLE
            words = [None] * num_track if cand is None else split_array(cand, width(CAND), num_track)
            for t, (got, expected) in enumerate(zip(words, view["expect_cand"][cycle])):
                if got != expected:
                    failures.append(f"{crossing_name(crossing)} candidate t={t} k={k}: seen {describe(CAND, got)}, "
                                    f"expected {describe(CAND, expected)}; {track_case(crossing, t, k)}")

        # crossing context
        if cycle in view["expect_context"]:
            expected = view["expect_context"][cycle]
            if context != expected:
                crossing, _ = expect_ctl[cycle]
                failures.append(f"{crossing_name(crossing)} context: seen {describe(CONTEXT, context)}, "
                                f"expected {describe(CONTEXT, expected)}")

        # finish records, held to s + 42
        if cycle in expect_finish:
            crossing, xing, expected = expect_finish[cycle]
            if puppi_xing != xing:
                failures.append(f"cycle {cycle} {crossing_name(crossing)}: link_puppi_xing "
                                f"{describe(XING, puppi_xing)}, expected {describe(XING, xing)}")
            words = [None] * num_cluster if finish is None else split_array(finish, width(FINISH), num_cluster)
            for c, (got, want) in enumerate(zip(words, expected)):
                if got != want:
                    held = f" (held, s+{cycle - crossing.start})" if cycle > crossing.start + FINISH_CYCLE else ""
                    failures.append(f"{crossing_name(crossing)} finish c={c}{held}: seen {describe(FINISH, got)}, "
                                    f"expected {describe(FINISH, want)}")

    lost = sum(crossing.lost for crossing in plan.crossings)
    for begin, end in plan.resets:
        dut._log.info("rst_n low in cycles %d to %d", begin, end - 1)
    for crossing in plan.crossings:
        if crossing.lost:
            dut._log.info("%s lost to the reset", crossing_name(crossing))
    dut._log.info("%d crossings (%d lost to reset), %d cycles checked, %d failures",
                  len(plan.crossings), lost, len(checked_cycles), len(failures))
    for failure in failures[:REPORT_LIMIT]:
        dut._log.error(failure)
    assert plan.crossings, "no crossing ran"
    assert not failures, f"{len(failures)} failures"


def sizes(dut):
    num_calo = len(dut.cluster) // width(CLUSTER)
    num_track = len(dut.track) // width(TRACK)
    check_widths(dut, num_calo, num_track)
    return num_calo, num_track


def make_plan(dut):
    num_calo, num_track = sizes(dut)
    rng = np.random.default_rng(int(cocotb.RANDOM_SEED))
    return Plan(num_calo, num_track, rng)


async def run(dut, plan):
    check(dut, plan, *await execute(dut, plan))


# -----------------------------------------------------------------------------
# Directed crossings
# -----------------------------------------------------------------------------
def empty_crossing(plan):
    clusters = [Cluster() for _ in range(plan.num_cluster)]
    tracks = [[Track() for _ in range(ref.LINK_TRACKS)] for _ in range(plan.num_track)]
    return clusters, tracks


def track_near(cluster, deta, dphi, pt, z0=0, charge=0):
    eta = cluster.eta + deta
    assert 0 <= eta <= ETA_MAX
    return Track(1, pt, pt, eta, (cluster.phi + dphi) % ref.PHI_PERIOD, z0, charge)


def reachable_dr2():
    """Every dr2 that a track can reach, with one (deta, dphi) for each."""
    reach = {}
    for deta in range(ref.DELTA_MAX + 1):
        for dphi in range(ref.DELTA_MAX + 1):
            reach.setdefault(deta * deta + dphi * dphi, (deta, dphi))
    return dict(sorted(reach.items()))


def place(plan, tracks, entries):
    """Put tracks into free (link, clock) places, spread over the links."""
    slots = [(t, k) for k in range(ref.LINK_TRACKS) for t in range(plan.num_track)]
    free = [slot for slot in slots if not tracks[slot[0]][slot[1]].present]
    for track, (t, k) in zip(entries, free):
        tracks[t][k] = track


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_crossings(dut):
    """Back-to-back random crossings, with the epoch and its bank changing every few crossings."""
    plan = make_plan(dut)
    plan.set_banks(random_bank(plan.rng), random_bank(plan.rng))
    epoch = 0
    for _ in range(10):
        plan.add_random(int(plan.rng.integers(4, 8)), epoch)
        epoch ^= 1
        plan.set_bank(epoch, random_bank(plan.rng))
    await run(dut, plan)


@cocotb.test()
async def alternating_epochs(dut):
    """Epochs alternate on consecutive crossings with banks that link and gate differently."""
    plan = make_plan(dut)
    wide = Bank(dz_max=DZ_MAX_LIMIT, dr2_link=255, dr2_puppi=255, dr2_min=1, puppi_pt_cap=255)
    narrow = Bank(dz_max=8, dr2_link=9, dr2_puppi=50, dr2_min=20, puppi_pt_cap=30)
    for first in (wide, narrow):
        plan.set_banks(first, narrow if first is wide else wide)
        for b in range(16):
            plan.add_random(1, b % 2)
        plan.idle(FINISH_HOLD)
    plan.set_banks(random_bank(plan.rng), random_bank(plan.rng))
    for b in range(16):
        plan.add_random(1, b % 2)
    await run(dut, plan)


@cocotb.test()
async def ties_and_wraps(dut):
    """Equal dr2 ties, phi wrap across 143 and 0, eta edges and the delta clamp."""
    plan = make_plan(dut)
    plan.set_banks(Bank(dz_max=DZ_MAX_LIMIT, dr2_link=255), Bank(dz_max=DZ_MAX_LIMIT, dr2_link=64, dr2_min=4))
    vertex = Vertex(1, 16)
    last = plan.num_cluster - 1
    for epoch in (0, 1):
        # ties between neighbours in eta, in phi and on the diagonal
        for deta, dphi in ((1, 0), (0, 1), (1, 1), (2, 3)):
            clusters, tracks = empty_crossing(plan)
            clusters[0] = cluster_at(40, 5, 900)
            clusters[last] = cluster_at(40 + deta, 5 + dphi, 700)
            if plan.num_cluster > 2:
                clusters[1] = cluster_at(40 - deta, 5 - dphi, 300)
            middle = Track(1, 150, 150, 8 * 40 + 4 + 4 * deta, 8 * 5 + 4 + 4 * dphi, 0, 1)
            entries = [middle, track_near(clusters[0], 0, 0, 77), track_near(clusters[last], -1, 0, 33, 5)]
            entries += [Track(1, 10 + i, 10 + i, 8 * 40 + 4 + i, 8 * 5 + 4 + i, -i, i % 2) for i in range(-8, 9)]
            place(plan, tracks, entries)
            plan.add(clusters, tracks, vertex, epoch)

        # phi wrap: sector 0 against sector 17
        clusters, tracks = empty_crossing(plan)
        clusters[0] = cluster_at(60, 0, 500)
        clusters[last] = cluster_at(60, 17, 400)
        entries = [Track(1, 50 + phi, 50, 8 * 60 + 4, phi, 3, 0) for phi in (0, 1, 2, 3, 139, 140, 141, 142, 143)]
        entries += [Track(1, 20, 20, 8 * 60 + 4 + deta, phi, -7, 1)
                    for deta, phi in ((5, 0), (-9, 143), (16, 4), (17, 140))]
        place(plan, tracks, entries)
        plan.add(clusters, tracks, vertex, epoch)

        # eta edges at eta_f 0 and 1023 and the delta clamp at 16
        clusters, tracks = empty_crossing(plan)
        clusters[0] = cluster_at(0, 3, 100)
        clusters[last] = cluster_at(GLOBAL_ETA_MAX, 3, 200)
        if plan.num_cluster > 2:
            clusters[1] = cluster_at(2, 3, 300)
        entries = [Track(1, 100 + eta, 100, eta, 8 * 3 + 4 + dphi, 0, 1)
                   for eta in (0, 1, 19, 20, 21, ETA_MAX - 19, ETA_MAX - 4, ETA_MAX)
                   for dphi in (0, 7)]
        place(plan, tracks, entries)
        plan.add(clusters, tracks, vertex, epoch)
    await run(dut, plan)


@cocotb.test()
async def vertex_cases(dut):
    """Vertex and pile-up tracks in one clock near one cluster, DZ_MAX edges and no vertex."""
    plan = make_plan(dut)
    rng = plan.rng
    for dz_max in (0, 1, 31, 32, 500, DZ_MAX_LIMIT):
        plan.idle(FINISH_HOLD)
        plan.set_banks(Bank(dz_max=dz_max), Bank(dz_max=dz_max, dr2_link=255, dr2_puppi=100, dr2_min=9))
        for epoch in (0, 1):
            for vertex_bin in (0, int(rng.integers(1, 31)), 31):
                vertex = Vertex(1, vertex_bin)
                z = vertex.z()
                clusters = random_clusters(rng, plan.num_cluster, 0.8)
                clusters[0] = cluster_at(50, 9, 1000)
                _, tracks = empty_crossing(plan)
                for k in range(ref.LINK_TRACKS):
                    offset = int(rng.choice([0, dz_max, dz_max + 1, -dz_max, -dz_max - 1]))
                    for t in range(plan.num_track):
                        # link 0 holds a vertex track, the others pile-up tracks, at the same clock
                        z0 = z + offset if t == 0 else z + dz_max + 1 + int(rng.integers(0, 20))
                        z0 = int(np.clip(z0 if t == 0 or rng.random() < 0.5 else z - (z0 - z), Z0_MIN, Z0_MAX))
                        tracks[t][k] = track_near(clusters[0], int(rng.integers(-3, 4)), int(rng.integers(-3, 4)),
                                                  random_pt(rng), z0, int(rng.integers(0, 2)))
                plan.add(clusters, tracks, vertex, epoch)

    # no vertex, with the bin left at random values
    plan.idle(FINISH_HOLD)
    plan.set_banks(Bank(dz_max=DZ_MAX_LIMIT), Bank(dz_max=DZ_MAX_LIMIT))
    for b in range(8):
        clusters = random_clusters(rng, plan.num_cluster, 0.9)
        vertex = Vertex(0, int(rng.integers(0, 32)))
        tracks = [[random_track(rng, clusters, vertex, plan.banks[0], 0.9) for _ in range(ref.LINK_TRACKS)]
                  for _ in range(plan.num_track)]
        plan.add(clusters, tracks, vertex, b % 2)

    # no present track at all, and the vertex toggling between crossings
    for b in range(4):
        clusters, tracks = empty_crossing(plan)
        plan.add(random_clusters(rng, plan.num_cluster, 1.0), tracks, Vertex(b % 2, int(rng.integers(0, 32))))
    await run(dut, plan)


@cocotb.test()
async def saturated_sums(dut):
    """Track sums past 16,383 and PUPPI sums past 2^32 - 1, next to sums just below them."""
    plan = make_plan(dut)
    rng = plan.rng
    plan.set_banks(Bank(dz_max=DZ_MAX_LIMIT, dr2_link=255, dr2_puppi=255, dr2_min=1, puppi_pt_cap=255),
                   Bank(dz_max=DZ_MAX_LIMIT, dr2_link=255, dr2_puppi=255, dr2_min=1, puppi_pt_cap=200))
    vertex = Vertex(1, 16)
    last = plan.num_cluster - 1
    for epoch in (0, 1):
        for pts in ([PT_MAX, PT_MAX, 1], [8191, 8191, 2], [8000, 8000, 383], [8000, 8000, 384], [PT_MAX] * 12):
            clusters, tracks = empty_crossing(plan)
            clusters[0] = cluster_at(30, 4, 4000)
            clusters[last] = cluster_at(31, 4, 4000)
            entries = [track_near(clusters[0], 0, 0, pt, -3, 1) for pt in pts]
            entries.append(track_near(clusters[last], 1, 1, PT_MAX, 400))
            place(plan, tracks, entries)
            plan.add(clusters, tracks, vertex, epoch)

        # a full crossing of hard tracks on one cluster reaches the PUPPI limit when T > 1
        clusters, tracks = empty_crossing(plan)
        clusters[0] = cluster_at(30, 4, 4000)
        clusters[last] = cluster_at(30, 5, 4000)
        for t in range(plan.num_track):
            for k in range(ref.LINK_TRACKS):
                tracks[t][k] = track_near(clusters[0], int(rng.integers(-1, 2)), 0, int(rng.integers(255, PT_MAX + 1)),
                                          int(rng.integers(-8, 9)), k % 2)
        plan.add(clusters, tracks, vertex, epoch)

        # 16 terms of exactly 255^2 x 4096 stay below the limit, 17 pass it
        for count in (16, 17):
            clusters, tracks = empty_crossing(plan)
            clusters[0] = cluster_at(70, 12, 2000)
            entries = [track_near(clusters[0], 0, 0, 255 + i, 0) for i in range(count)]
            place(plan, tracks, entries)
            plan.add(clusters, tracks, vertex, epoch)
    await run(dut, plan)


@cocotb.test()
async def distance_limits(dut):
    """Tracks at and just past DR2_LINK and DR2_PUPPI, and dr2 either side of DR2_MIN."""
    plan = make_plan(dut)
    rng = plan.rng
    reach = reachable_dr2()
    values = list(reach)
    vertex = Vertex(1, 10)
    last = plan.num_cluster - 1
    limits = [0, 1, 2, 64, 250, 255] + [int(x) for x in rng.integers(0, 256, 6)]
    for number, limit in enumerate(limits):
        inside = max(d for d in values if d <= limit)
        outside = min(d for d in values if d > limit)
        dr2_min = int(rng.choice([1, max(1, limit), min(255, outside), int(rng.integers(1, 256))]))
        bank = Bank(dz_max=DZ_MAX_LIMIT, dr2_link=limit, dr2_puppi=int(limits[-1 - number]), dr2_min=dr2_min,
                    puppi_pt_cap=int(rng.integers(0, 256)))
        epoch = number % 2
        plan.idle(FINISH_HOLD)
        plan.set_bank(epoch, bank)
        for puppi in (0, 1):
            if puppi:
                bank = Bank(dz_max=DZ_MAX_LIMIT, dr2_link=int(rng.integers(0, 256)), dr2_puppi=limit,
                            dr2_min=int(rng.choice([1, max(1, inside), min(255, outside), 255])),
                            puppi_pt_cap=int(rng.integers(1, 256)))
                plan.idle(FINISH_HOLD)
                plan.set_bank(epoch, bank)
            clusters, tracks = empty_crossing(plan)
            clusters[0] = cluster_at(64, 8, 3000)
            clusters[last] = cluster_at(66, 8, 3000)
            entries = []
            for d in (inside, outside, bank.dr2_min - 1, bank.dr2_min, bank.dr2_min + 1, 0):
                if d in reach:
                    deta, dphi = reach[d]
                    sign = 1 if rng.random() < 0.5 else -1
                    entries.append(track_near(clusters[0], -deta, sign * dphi, int(rng.integers(1, 400)),
                                              int(rng.integers(-20, 20)), int(rng.integers(0, 2))))
            entries += [track_near(clusters[0], -int(rng.integers(0, 17)), int(rng.integers(-16, 17)),
                                   int(rng.integers(1, 400))) for _ in range(4)]
            place(plan, tracks, entries)
            plan.add(clusters, tracks, vertex, epoch)
    await run(dut, plan)


@cocotb.test()
async def gaps_and_reset(dut):
    """Crossings with idle gaps and a reset in the middle of a crossing; outputs only in their cycles."""
    plan = make_plan(dut)
    plan.set_banks(random_bank(plan.rng), random_bank(plan.rng))
    plan.add_random(12, 0, gaps=plan.rng.integers(0, 30, 12))
    plan.add_random(3, 1)
    plan.idle(20)
    plan.reset(3)
    plan.idle(6)
    plan.add_random(4, 1)

    # reset 10 cycles into the last crossing
    plan.cycle = plan.crossings[-1].start + 10
    plan.reset(2)
    plan.idle(10)
    plan.add_random(8, 0, gaps=plan.rng.integers(0, 4, 8))
    await run(dut, plan)
