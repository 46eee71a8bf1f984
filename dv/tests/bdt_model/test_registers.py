# =============================================================================
# test_registers.py : access timing, map, table rule and counters
# =============================================================================
import numpy as np

from pjt_bdt_model import Classifier
from stimulus import ADDR, CROSSING, FIRST_ACTIVE, Stimulus, stream, tree_addr

MARKER = 100
DELAY = 20
S0 = MARKER + 1 + DELAY


def run(stim, inputs=2, engines=1):
    return Classifier(inputs, engines).run(stim.record())


def test_identification_and_timing():
    for inputs, engines in ((4, 4), (2, 1), (8, 8)):
        stim = Stimulus(inputs, 100)
        for name in ("ID", "VERSION", "SIZE", "STATUS"):
            stim.read(ADDR[name])
        result = run(stim, inputs, engines)
        assert [r[1] for r in result.apb] == [0x504A4254, 0x00010002, inputs | engines << 8 | 14 * engines << 16, 0x8]
        assert [r[0] - a.setup_cycle for r, a in zip(result.apb, stim.apb)] == [2] * 4
        assert all(r[2] == 0 for r in result.apb)


def test_unmapped_and_read_only():
    stim = Stimulus(2, 200)
    unmapped = [0x000C, 0x0034, 0x0050, 0x0068, 0x008C, 0x00C0, 0x0108, 0x0200, tree_addr(0, 15), tree_addr(14, 0),
                tree_addr(0, 0) + 0x70 * 0x80 // 0x70 * 14, 0x8000]
    for addr in unmapped:
        stim.read(addr)
    for addr in (ADDR["ID"], ADDR["STATUS"], ADDR["CROSSING_COUNT"], 0x0050):
        stim.write(addr, 0xFFFFFFFF)
    result = run(stim)
    assert all(r[1] == 0 and r[2] == 1 for r in result.apb[:len(unmapped)])
    assert all(r[2] == 1 for r in result.apb[len(unmapped):])


def test_strobes_and_masks():
    stim = Stimulus(2, 200)
    stim.write(ADDR["BIAS"], 0xFFFFFFFF, strb=0x5)
    stim.read(ADDR["BIAS"])
    stim.write(ADDR["INPUT_MASK"], 0xFF)
    stim.read(ADDR["INPUT_MASK"])
    stim.write(ADDR["CONTROL"], 0x7, strb=0x2)
    stim.read(ADDR["CONTROL"])
    stim.write(ADDR["CONTROL"], 0x4)
    stim.read(ADDR["CONTROL"])
    stim.read(0x0021)
    result = run(stim)
    reads = [r[1] for r in result.apb if r[1] is not None]
    assert reads == [0x3F00FF & 0x3FFFFF, 0x3, 0, 4, 0x3]


def test_value_limits():
    stim = Stimulus(2, 200)
    stim.write(ADDR["ETA_OFFSET"] + 4, 114)
    stim.write(ADDR["ETA_OFFSET"] + 4, 115)
    stim.write(ADDR["TREE_COUNT"], 14)
    stim.write(ADDR["TREE_COUNT"], 15)
    stim.read(ADDR["ETA_OFFSET"] + 4)
    stim.read(ADDR["TREE_COUNT"])
    result = run(stim)
    assert [r[2] for r in result.apb] == [0, 1, 0, 1, 0, 0]
    assert [r[1] for r in result.apb[4:]] == [114, 14]


def test_table_rule_and_read_wait_states():
    stim = Stimulus(2, 900)
    stim.write(ADDR["ALIGN_DELAY"], DELAY)
    stim.write(tree_addr(3, 2), 0xFFFF_FFFF)
    stim.write(tree_addr(3, 17), 0x1234_8001)
    first_read = stim.read(tree_addr(3, 2))
    stim.next_access += 1
    stim.read(tree_addr(3, 17))
    stim.next_access += 1
    stim.read(tree_addr(5, 0))
    stim.next_access += 1
    stim.write(ADDR["ENABLE"], 1)
    refused = stim.write(tree_addr(3, 2), 0)
    stim.read(tree_addr(3, 2))
    stim.next_access += 1
    stim.write(ADDR["TREE_COUNT"], 3)
    stim.read(ADDR["TREE_COUNT"])
    stim.read(ADDR["STATUS"])
    stim.write(ADDR["ENABLE"], 0, cycle=150)
    stim.read(ADDR["STATUS"], cycle=S0 + 8 * CROSSING + 2)
    stim.read(ADDR["STATUS"], cycle=S0 + 16 * CROSSING + 2)
    stim.marker_at(MARKER)
    stim.marker_at(MARKER + 8 * CROSSING)
    stim.marker_at(MARKER + 16 * CROSSING)
    result = run(stim, 2, 1)
    apb = result.apb
    assert apb[first_read][1] == 0x1F_FFFF and apb[first_read][0] - stim.apb[first_read].setup_cycle == 4
    assert apb[first_read + 1][1] == 0x8001
    assert apb[first_read + 2][1] is None
    assert apb[refused][2] == 1 and apb[refused + 1][2] == 1 and apb[refused + 1][1] == 0
    assert apb[refused + 1][0] - stim.apb[refused + 1].setup_cycle == 4
    assert apb[refused + 2][2] == 1 and apb[refused + 3][1] == 0
    assert apb[refused + 4][1] & 0x8 == 0
    # Two applies with ENABLE clear make the table idle again
    assert [apb[-2][1] & 0x18, apb[-1][1] & 0x18] == [0, 0x8]
    assert result.ensemble.read_word(3, 2) == 0x1F_FFFF


def test_access_first_cycle_after_reset():
    # rst_n low in cycles 50 to 52, so the block runs again from cycle 55
    stim = Stimulus(2, 200)
    stim.reset(50, 52)
    stim.read(ADDR["ID"], cycle=53)
    result = run(stim)
    assert result.apb[0] == (56, 0x504A4254, 0)

    stim = Stimulus(2, 200)
    stim.reset(50, 52)
    stim.write(ADDR["ALIGN_DELAY"], 7, cycle=40)
    stim.read(ADDR["ALIGN_DELAY"], cycle=49)
    stim.read(ADDR["ALIGN_DELAY"], cycle=57)
    result = run(stim)
    assert result.apb[0] == (42, None, 0)
    assert result.apb[1] == (56, 0, 0)
    assert result.apb[2] == (59, 0, 0)
    assert FIRST_ACTIVE == 6
    assert run(Stimulus(2, 20)).apb == []


def counter_stim():
    stim = Stimulus(2, 700)
    stim.write(ADDR["ALIGN_DELAY"], DELAY)
    stim.marker_at(MARKER)
    stream(stim, S0, 4, lambda b, p: [(1, 1, 10, 0, 0)], skew=(0,))
    return stim


def test_counter_clear_and_read_timing():
    stim = counter_stim()
    result = run(stim)
    events = [c for c, kind, index in result.events if kind == "align" and index == 0]
    first = events[0]
    stim = counter_stim()
    # The first access cycle follows the setup cycle
    stim.read(ADDR["ALIGN_COUNT"], cycle=first - 1)
    stim.read(ADDR["ALIGN_COUNT"], cycle=first + 2)
    stim.write(ADDR["CONTROL"], 2, cycle=events[1] - 3)
    stim.read(ADDR["ALIGN_COUNT"], cycle=events[1] - 1)
    stim.read(ADDR["ALIGN_COUNT"], cycle=events[1] + 1)
    stim.read(ADDR["ALIGN_COUNT"], cycle=events[3] - 1)
    result = run(stim)
    values = [r[1] for r in result.apb[1:]]
    # A read in the increment cycle sees the old value, and the clear in
    # cycle events[1] swallows that increment
    assert values == [0, 1, None, 1, 0, 1]


def test_sticky_set_wins_over_clear():
    stim = counter_stim()
    result = run(stim)
    events = [c for c, kind, index in result.events if kind == "align" and index == 0]
    stim = counter_stim()
    stim.write(ADDR["ALIGN_STICKY"], 3, cycle=events[1] - 2)
    stim.read(ADDR["ALIGN_STICKY"], cycle=events[1] - 1)
    stim.write(ADDR["ALIGN_STICKY"], 3, cycle=events[2] - 4)
    stim.read(ADDR["ALIGN_STICKY"], cycle=events[2] - 1)
    result = run(stim)
    assert result.apb[2][1] == 3
    assert result.apb[4][1] == 0
    assert result.registers[ADDR["ALIGN_STICKY"]] == 3
    assert np.all(np.array([r[2] for r in result.apb]) == 0)
