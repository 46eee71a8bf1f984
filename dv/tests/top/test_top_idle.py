# =============================================================================
# test_top_idle.py : unmasked links idle from reset, then starting
# =============================================================================
import cocotb

from common import frame_of, tag_build
from pjt_tb import Scenario, run_scenario
from pjt_tb.scoreboard import header_fields
from pjt_tb.stimulus import CROSSING, LINKS, WINDOW

ALL_LINKS = (1 << LINKS) - 1
HUNT_LIMIT = 210

# A link that starts this many cycles before the read of a crossing is in
# sync and writing whole frames in time for it: the hunt, one frame to the
# next slot start, the skew window and the write to read delay.
SETTLE = HUNT_LIMIT + 2 + CROSSING + WINDOW + 2 + 2


class IdleScenario(Scenario):
    """Links held idle from reset until their own start cycle."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.link_start = [0] * LINKS
        self.link_stop = {}

    def active(self, link, cycle):
        stop = self.link_stop.get(link)
        return cycle >= self.link_start[link] and not (stop and stop[0] <= cycle < stop[1])

    def links(self, cycle):
        valid, data = super().links(cycle)
        for link in range(LINKS):
            if not self.active(link, cycle):
                valid &= ~(1 << link)
                data &= ~(0xFFFFFFFF << (32 * link))
        return valid, data


def idle_scenario(dut, name, crossings, **options):
    return IdleScenario(tag_build(dut), crossings, name=name, **options).finalize()


def header_errors(board, crossings, expect):
    """Header of each crossing against expect(n, header), which returns errors."""
    errors = []
    for n in crossings:
        frame = frame_of(board, n)
        if frame is None:
            errors.append(f"crossing {n}: no frame")
            continue
        errors += expect(n, header_fields(frame[1][0]))
    return errors


def mask_bounds(run, n):
    """Links that must be bad and links that must be good for crossing n.

    A link cannot be good before it has sent a whole candidate frame and
    then word 0 two cycles ahead of the read.
    """
    read = run.start(n)
    must_bad = 0
    must_good = 0
    for link in range(LINKS):
        if run.link_start[link] > read - CROSSING - 2:
            must_bad |= 1 << link
        elif run.link_start[link] <= read - SETTLE:
            must_good |= 1 << link
    return must_bad, must_good


def masks_within_bounds(run, crossings):
    def expect(n, header):
        must_bad, must_good = mask_bounds(run, n)
        errors = []
        if header["link_mask"]:
            errors.append(f"crossing {n}: link mask {header['link_mask']:#x}, expected none")
        if header["bad_mask"] & must_bad != must_bad:
            errors.append(f"crossing {n}: bad mask {header['bad_mask']:#x} misses idle links {must_bad:#x}")
        if header["bad_mask"] & must_good:
            errors.append(f"crossing {n}: bad mask {header['bad_mask']:#x} holds running links {must_good:#x}")
        if header["empty"] != int(header["bad_mask"] != 0):
            errors.append(f"crossing {n}: EMPTY {header['empty']} with bad mask {header['bad_mask']:#x}")
        if header["empty"] and header["jet_count"]:
            errors.append(f"crossing {n}: {header['jet_count']} jets in an empty frame")
        return errors

    return lambda board: header_errors(board, crossings, expect)


def full_frames(crossings):
    """Every link good, and jets in the frames, once every link has settled."""

    def check(board):
        jets = []

        def expect(n, header):
            jets.append(header["jet_count"])
            if header["bad_mask"] or header["empty"]:
                return [f"crossing {n}: bad mask {header['bad_mask']:#x}, EMPTY {header['empty']}, "
                        f"expected every link good"]
            return []

        if len(crossings) < 4:
            return [f"only {len(crossings)} crossings run with every link settled"]
        errors = header_errors(board, crossings, expect)
        if not sum(jets):
            errors.append(f"crossings {crossings.start} to {crossings.stop - 1}: no jet reported")
        return errors

    return check


def bad_mask_shrinks(crossings):
    """Links that were good once stay good while every link keeps running."""

    def check(board):
        errors = []
        previous = ALL_LINKS
        for n in crossings:
            frame = frame_of(board, n)
            if frame is None:
                continue
            bad = header_fields(frame[1][0])["bad_mask"]
            if bad & ~previous:
                errors.append(f"crossing {n}: links {bad & ~previous:#x} went bad again")
            previous = bad
        return errors

    return check


@cocotb.test()
async def test_idle_links_from_reset(dut):
    crossings = 48
    run = idle_scenario(dut, "idle_from_reset", crossings, skew=30)

    # Every link idle through the lock and four crossings, then one link
    # every 9 cycles, so the receivers enter sync at scattered phases
    first_start = run.start(4)
    run.link_start = [first_start + 9 * link for link in range(LINKS)]
    all_good = -(-(run.link_start[-1] + SETTLE - run.start(0)) // CROSSING)

    run.checks.append(masks_within_bounds(run, range(crossings)))
    run.checks.append(bad_mask_shrinks(range(crossings)))
    run.checks.append(full_frames(range(all_good, crossings)))
    await run_scenario(dut, run)


@cocotb.test()
async def test_idle_links_late_start(dut):
    crossings = 56
    run = idle_scenario(dut, "idle_late_start", crossings, skew=[0] * LINKS)

    # Links start in reverse order after more than one pass of the four
    # slots, so every slot is read unwritten several times first
    first_start = run.start(10) + 5
    run.link_start = [first_start + 11 * (LINKS - 1 - link) for link in range(LINKS)]
    all_good = -(-(run.link_start[0] + SETTLE - run.start(0)) // CROSSING)

    run.checks.append(masks_within_bounds(run, range(crossings)))
    run.checks.append(bad_mask_shrinks(range(crossings)))
    run.checks.append(full_frames(range(all_good, crossings)))
    await run_scenario(dut, run)


@cocotb.test()
async def test_link_idle_in_sync(dut):
    crossings = 24
    run = idle_scenario(dut, "idle_in_sync", crossings, skew=20)

    # Link 5 drops out for three crossings while in sync. Its slots keep the
    # older frames, which must not reach the clustering.
    stop = (run.start(6) - 10, run.start(9) - 10)
    run.link_stop[5] = stop
    lost = {run.word_index(5, cycle) // CROSSING for cycle in range(*stop)}

    def expect(n, header):
        want = (1 << 5) if n in lost else 0
        if header["bad_mask"] != want:
            return [f"crossing {n}: bad mask {header['bad_mask']:#x}, expected {want:#x}"]
        return []

    run.checks.append(lambda board: header_errors(board, range(crossings), expect))
    await run_scenario(dut, run)


@cocotb.test()
async def test_lost_word_after_reset(dut):
    crossings = 20
    run = idle_scenario(dut, "lost_word_after_reset", crossings, skew=30)

    # Every link sends frame -1 as its first candidate, so frames 0 to 3 are
    # the first that each slot takes after reset. Link 9 starts at frame 6.
    late_link = 9
    first_frame = [-1] * LINKS
    first_frame[late_link] = 6
    run.link_start = [run.origin + CROSSING * first_frame[link] - int(run.offsets[link])
                      for link in range(LINKS)]

    # Lost words under a valid tag, and one lost word 0
    losses = {(2, 0): [6], (5, 0): [12], (7, 1): [13], (11, 2): [1, 2], (5, 3): [4], (16, 3): [0],
              (late_link, 8): [9]}
    for (link, n), words in losses.items():
        run.lose(link, n, words)

    def expect(n, header):
        want = sum(1 << link for (link, frame) in losses if frame == n)
        if n <= first_frame[late_link]:
            want |= 1 << late_link
        errors = []
        if header["bad_mask"] != want:
            errors.append(f"crossing {n}: bad mask {header['bad_mask']:#x}, expected {want:#x}")
        if header["empty"] != int(want != 0):
            errors.append(f"crossing {n}: EMPTY {header['empty']} with bad mask {want:#x}")
        return errors

    run.checks.append(lambda board: header_errors(board, range(crossings), expect))
    run.checks.append(full_frames(range(first_frame[late_link] + 3, crossings)))
    await run_scenario(dut, run)
