# =============================================================================
# test_crc.py : link CRC check values
# =============================================================================
from pjt_model import CRC, crc_words, encode_frame


def test_ascii_check_value():
    assert CRC(b"123456789") == 0x29B1


def test_frame_check_value():
    ecal = [1] + list(range(1, 14))
    hcal = [2] + [k + 1 for k in range(1, 14)]
    words = encode_frame(0x123, ecal, hcal)
    assert words[0] == 0x01230201
    assert words[5] == 0x00000605
    assert words[13] == 0xABA70E0D


def test_word_and_byte_forms_agree():
    words = encode_frame(0x7FF, list(range(14)), list(range(100, 114)))
    stream = b"".join(w.to_bytes(4, "big") for w in words[:13]) + (words[13] & 0xFFFF).to_bytes(2, "big")
    assert len(stream) == 54
    assert CRC(stream) == words[13] >> 16 == crc_words(words)


def test_corrupt_frame_mismatches():
    good = encode_frame(5, [3] * 14, [4] * 14)
    bad = encode_frame(5, [3] * 14, [4] * 14, corrupt_crc=True)
    assert good[:13] == bad[:13]
    assert good[13] != bad[13]
    assert crc_words(bad) == good[13] >> 16
