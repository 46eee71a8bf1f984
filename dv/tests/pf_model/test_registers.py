# =============================================================================
# test_registers.py : map, refusals, strobes, read masks and applies
# =============================================================================
import pytest

from pjt_pf_model import Bank, RegisterModel, register_map, write_outcome
from pjt_pf_model.registers import by_name, read_mask

ADDR = {row.name: row.addr for row in register_map(4, 4).values()}


def outcome(name, value, strobe=0xF, current=None, num_calo=2, num_track=2):
    addr = ADDR[name]
    if current is None:
        current = register_map(num_calo, num_track)[addr].reset
    return write_outcome(addr, value, strobe, num_calo, num_track, current)


def test_reset_values_match_bank():
    model = RegisterModel(4, 4)
    assert model.bank(0) == Bank() and model.bank(1) == Bank()
    assert model.read(ADDR["ID"]) == (False, 0x504A5046)
    assert model.read(ADDR["VERSION"]) == (False, 0x00010001)
    assert RegisterModel(3, 2).read(ADDR["SIZE"]) == (False, 0x203)
    assert model.read(ADDR["WEIGHT[63]"]) == (False, 256)
    assert model.read(ADDR["VERTEX_PT_CAP"]) == (False, 0x1FFF)


@pytest.mark.parametrize(
    "name,value,error",
    [
        ("ETA_OFFSET[1]", 114, False),
        ("ETA_OFFSET[1]", 115, True),
        ("WEIGHT[5]", 256, False),
        ("WEIGHT[5]", 257, True),
        ("DR2_LINK", 255, False),
        ("DR2_LINK", 256, True),
        ("DR2_PUPPI", 256, True),
        ("DR2_MIN", 256, True),
        ("DR2_MIN", 0, True),
        ("DR2_MIN", 1, False),
        ("DR2_LINK", 0, False),
        ("VERTEX_MIN", 0, True),
        ("VERTEX_MIN", 0x3FFFFF, False),
        ("NEUTRAL_MIN", 0, True),
        ("PUPPI_MIN", 0, False),
        ("ALPHA_OFFSET", 511, False),
    ],
)
def test_refusals(name, value, error):
    current = register_map(2, 2)[ADDR[name]].reset
    assert outcome(name, value) == ((True, current) if error else (False, value))


def test_bits_above_field_ignored_before_check():
    assert outcome("WEIGHT[0]", 0x200) == (False, 0)
    assert outcome("DR2_LINK", 0x500) == (True, 64)
    assert outcome("DR2_LINK", 0x400 | 17) == (False, 17)
    assert outcome("VERTEX_MIN", 1 << 22) == (True, 1)
    assert outcome("ETA_OFFSET[0]", 0x80 | 5) == (False, 5)


def test_strobes_then_range_check():
    assert outcome("WEIGHT[3]", 0xFF, strobe=0x1) == (True, 256)
    assert outcome("WEIGHT[3]", 0xFFFFFF00, strobe=0x1) == (False, 256)
    assert outcome("WEIGHT[3]", 0x0000FE00, strobe=0x2) == (False, 0)
    assert outcome("WEIGHT[3]", 0x0, strobe=0x2, current=0xFF) == (False, 0xFF)
    assert outcome("WEIGHT[3]", 0x100, strobe=0x2, current=0xFF) == (True, 0xFF)
    assert outcome("DR2_MIN", 0, strobe=0x2) == (False, 1)
    assert outcome("DR2_MIN", 0, strobe=0x1) == (True, 1)
    assert outcome("VERTEX_MIN", 0, strobe=0x1) == (True, 1)
    assert outcome("VERTEX_MIN", 0x00400000, strobe=0x4, current=0x10000) == (True, 0x10000)
    assert outcome("VERTEX_MIN", 0x00410000, strobe=0x4, current=0x10000) == (False, 0x10000)
    assert outcome("VERTEX_MIN", 0, strobe=0x0) == (False, 1)
    assert outcome("ALIGN_DELAY", 0x1234, strobe=0x2, current=0x56) == (False, 0x56)


def test_read_only_and_unmapped():
    for name in ("ID", "VERSION", "SIZE", "STATUS", "CROSSING_COUNT", "PILEUP_COUNT", "CALO_FRAMING_COUNT[0]"):
        assert outcome(name, 0xFFFFFFFF, current=7) == (True, 7)
    model = RegisterModel(2, 2)
    unmapped = (0x00C, 0x01C, 0x05C, 0x068, 0x06C, 0x090, 0x0B8, 0x108, 0x118, 0x128, 0x148, 0x158, 0x168, 0x170)
    for addr in unmapped + (0x500, 0xFFC):
        assert model.read(addr) == (True, 0)
        assert model.write(addr, 1) is True
    assert model.read(0x403) == (False, 256)
    assert model.read(0x4FC | 2) == (False, 256)


def test_read_masks_per_size():
    assert read_mask(ADDR["CALO_MASK"], 1, 3) == 0x1
    assert read_mask(ADDR["TRACK_MASK"], 1, 3) == 0x7
    assert read_mask(ADDR["FRAMING_STICKY"], 2, 3) == 0x703
    assert read_mask(ADDR["CRC_STICKY"], 2, 3) == 0x700
    assert read_mask(ADDR["ALIGN_STICKY"], 4, 1) == 0x10F
    assert read_mask(ADDR["UPSTREAM_STICKY"], 3, 4) == 0x7
    assert read_mask(ADDR["ETA_OFFSET[2]"], 2, 2) == 0
    assert read_mask(ADDR["ETA_OFFSET[2]"], 3, 2) == 0x7F
    assert read_mask(ADDR["TRACK_CRC_COUNT[3]"], 4, 3) == 0
    assert read_mask(ADDR["ORBIT_ERROR_COUNT"], 1, 1) == 0xFFFF
    assert read_mask(ADDR["CONTROL"], 1, 1) == 0x4
    assert read_mask(ADDR["STATUS"], 1, 1) == 0xF

    model = RegisterModel(2, 3)
    assert model.write(ADDR["CALO_MASK"], 0xFFFFFFFF) is False
    assert model.write(ADDR["TRACK_MASK"], 0xFFFFFFFF) is False
    assert model.read(ADDR["CALO_MASK"]) == (False, 0x3)
    assert model.read(ADDR["TRACK_MASK"]) == (False, 0x7)


def test_sticky_write_one_to_clear():
    model = RegisterModel(2, 2)
    model.set_value(ADDR["ALIGN_STICKY"], 0xFFFF)
    assert model.read(ADDR["ALIGN_STICKY"]) == (False, 0x303)
    assert model.write(ADDR["ALIGN_STICKY"], 0x101, strobe=0x1) is False
    assert model.read(ADDR["ALIGN_STICKY"]) == (False, 0x302)
    assert model.write(ADDR["ALIGN_STICKY"], 0x100) is False
    assert model.read(ADDR["ALIGN_STICKY"]) == (False, 0x202)


def test_control_pulses_and_hold():
    model = RegisterModel(2, 2)
    assert model.write(ADDR["CONTROL"], 0x7) is False
    assert model.read(ADDR["CONTROL"]) == (False, 0x4)
    assert model.pulses == [0x3]
    assert model.write(ADDR["CONTROL"], 0x3, strobe=0x2) is False
    assert model.read(ADDR["CONTROL"]) == (False, 0x4) and model.pulses == [0x3]
    assert model.write(ADDR["CONTROL"], 0x1) is False
    assert model.read(ADDR["CONTROL"]) == (False, 0) and model.pulses == [0x3, 0x1]


def test_apply_and_apply_hold():
    model = RegisterModel(2, 2)
    model.write(ADDR["DZ_MAX"], 40)
    model.write(ADDR["WEIGHT[7]"], 100)
    model.write(ADDR["ETA_OFFSET[1]"], 114)
    assert model.bank(0).dz_max == 32 and model.epoch == 0
    assert model.apply() is True
    assert model.epoch == 1
    applied = model.bank(1)
    assert applied.dz_max == 40 and applied.weight[7] == 100 and applied.eta_offset == [0, 114, 0, 0]
    assert model.bank(0) == Bank()

    # Refused writes never reach a bank
    assert model.write(ADDR["DR2_MIN"], 0) is True

    # Held apply keeps the epoch and both banks
    model.write(ADDR["CONTROL"], 0x4)
    model.write(ADDR["DZ_MAX"], 50)
    assert model.apply() is False
    assert model.epoch == 1 and model.bank(1).dz_max == 40 and model.bank(0).dz_max == 32

    # Released, the next apply loads the other bank; a write in the apply cycle waits
    model.write(ADDR["CONTROL"], 0)
    assert model.apply() is True
    model.write(ADDR["PT_MIN"], 9)
    assert model.epoch == 0
    assert model.bank(0).dz_max == 50 and model.bank(0).pt_min == 0 and model.bank(0).dr2_min == 1
    assert model.bank(1).dz_max == 40
    assert model.apply() is True and model.bank(1).pt_min == 9

    model.reset()
    assert model.epoch == 0 and model.bank(0) == Bank() and model.bank(1) == Bank()


def test_register_names_cover_bank():
    fields = {row.field for row in register_map(4, 4).values() if row.field}
    assert fields == set(Bank().__dict__)
    assert by_name("WEIGHT[63]").addr == 0x4FC
    assert by_name("TRACK_ALIGN_COUNT[3]").addr == 0x16C
