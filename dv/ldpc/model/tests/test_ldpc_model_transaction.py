import numpy as np
import pytest

from gr_ldpc_model import (beat_values, frame_beats, loaded_values, pack_bits, regs,
                           status_fields, status_word, unpack_bits)


def test_frame_beats_layout():
    beats = frame_beats([1, -1, 127, -128, 0, 2, 3, 4, -2, 5])
    assert beats == [0x04030200807FFF01, 0x05FE]
    assert beat_values(beats[0]) == [1, -1, 127, -128, 0, 2, 3, 4]
    assert frame_beats(list(range(8))) == [0x0706050403020100]
    with pytest.raises(ValueError):
        frame_beats([128])


def test_frame_beats_round_trip():
    rng = np.random.default_rng(1)
    values = rng.integers(-128, 128, 2304)
    beats = frame_beats(values)
    assert len(beats) == 288
    assert sum((beat_values(b) for b in beats), []) == values.tolist()


@pytest.mark.parametrize("k, keeps", [
    (15, [0x03]), (8, [0x01]), (64, [0xFF]), (65, [0xFF, 0x01]), (1152, [0xFF] * 18),
    (1920, [0xFF] * 30), (100, [0xFF, 0x1F])])
def test_pack_bits_keep(k, keeps):
    rng = np.random.default_rng(k)
    bits = rng.integers(0, 2, k)
    beats = pack_bits(bits)
    assert [keep for _, keep in beats] == keeps
    assert unpack_bits(beats, k).tolist() == bits.tolist()
    tail = k % 64
    if tail:
        assert beats[-1][0] >> tail == 0


def test_pack_bits_order():
    bits = np.zeros(70, dtype=np.uint8)
    bits[[0, 9, 63, 64, 69]] = 1
    assert pack_bits(bits) == [((1 << 0) | (1 << 9) | (1 << 63), 0xFF), ((1 << 0) | (1 << 5), 0x01)]


def test_status_word_fields():
    assert status_word(0xA5, 0x3C) == 0x3CA5
    assert status_word(0, 0, iterations=32) == 32 << 16
    assert status_word(0, 0, iterations=63) == 0x3F0000
    flags = ["parity_ok", "early_stop", "config_error", "input_short", "input_long", "aborted",
             "input_missing"]
    for bit, name in enumerate(flags, start=22):
        assert status_word(0, 0, **{name: True}) == 1 << bit
    word = status_word(7, 200, 8, True, True)
    assert status_fields(word) == dict(tag=7, seq=200, iterations=8, parity_ok=1, early_stop=1,
                                       config_error=0, input_short=0, input_long=0, aborted=0,
                                       input_missing=0)
    assert status_word(255, 255, 63, *[True] * 7) >> 29 == 0
    with pytest.raises(ValueError):
        status_word(256, 0)


def test_register_helpers():
    assert regs.code_desc(96, 24, 12, 3) == 96 | 24 << 8 | 12 << 16 | 3 << 24
    assert regs.code_entry(31, 95, True) == 31 | 95 << 8 | 1 << 16
    assert regs.ctx_job(7, 32, True, 0xAB) == 7 | 32 << 8 | 1 << 16 | 0xAB << 24
    assert regs.ctx_minsum(16, 15) == 16 | 15 << 8
    assert regs.get(regs.CODE_STATE_RULE, 0xA5) == 0xA
    assert regs.build_word(96) == 96 | 16 << 8 | 16 << 16 | 8 << 24
    offsets = list(regs.REGISTERS.values())
    assert len(set(offsets)) == len(offsets) and all(o % 4 == 0 for o in offsets)


def test_loaded_values():
    assert loaded_values([1, 2, 3], 5).tolist() == [1, 2, 3, 0, 0]
    assert loaded_values(list(range(10)), 4).tolist() == [0, 1, 2, 3]
