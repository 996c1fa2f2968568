import numpy as np
import pytest

from gr_model import (CRC_16, CRC_32, IllegalJob, PAYLOAD, crc_fold, crc_register, decode,
                      float_decode, job_setup, unpack_word)
from model_helpers import awgn_frames, first_legal_p0, noiseless_frames

# one block length per residue of N mod 7
RESIDUE_LENGTHS = {1: 36, 2: 16, 3: 24, 4: 32, 5: 40, 6: 20}


@pytest.mark.parametrize("log_map", [0, 1])
@pytest.mark.parametrize("residue", sorted(RESIDUE_LENGTHS))
def test_noiseless_every_residue(residue, log_map):
    n = RESIDUE_LENGTHS[residue]
    assert n % 7 == residue
    rng = np.random.default_rng(100 * residue + log_map)
    for windows, mask, mask_len in ((1, 0x3F, 6), (2, 0x5D7, 12)):
        setup = job_setup(dict(n=n, p0=first_legal_p0(n), windows=windows, mask=mask,
                               mask_len=mask_len, iterations=4, log_map=log_map, scale=12),
                          PAYLOAD)
        assert setup.legal, setup.errors
        bits, soft = noiseless_frames(setup, 8, rng)
        result = decode(soft, setup)
        assert np.array_equal(result.bits, bits)
        assert np.all(result.halves == 8)


@pytest.mark.parametrize("log_map", [0, 1])
def test_noiseless_long_block(log_map):
    setup = job_setup(dict(n=424, p0=11, p1=6, p2=8, p3=2, windows=8, mask=0x5D7,
                           mask_len=12, iterations=3, log_map=log_map), PAYLOAD)
    bits, soft = noiseless_frames(setup, 4, np.random.default_rng(4 + log_map))
    assert np.array_equal(decode(soft, setup, record=False).bits, bits)


def test_period_multiple_rejected():
    setup = job_setup(dict(n=28, p0=3), PAYLOAD)
    assert setup.errors == ["n_period"]
    with pytest.raises(IllegalJob):
        decode(np.zeros((1, 28, 6)), setup)


@pytest.mark.parametrize("crc_mode", [CRC_16, CRC_32])
def test_early_stop_with_crc(crc_mode):
    setup = job_setup(dict(n=96, p0=5, windows=3, iterations=5, crc_mode=crc_mode,
                           early_stop=1, mask=0x5D7, mask_len=12), PAYLOAD)
    bits, soft = noiseless_frames(setup, 6, np.random.default_rng(crc_mode), crc_mode=crc_mode)
    result = decode(soft, setup)
    assert np.array_equal(result.bits, bits)
    assert np.all(result.early_stop) and np.all(result.crc_pass)
    assert np.all(result.halves == 3)
    assert len(result.halves_record) == 3
    # the fold of the window remainders checked in the stop test
    record = result.halves_record[2]
    assert np.all(record.crc_fold == 0)
    assert np.array_equal(record.crc_fold, crc_register(record.decisions.reshape(6, -1), crc_mode))


def test_no_crc_no_early_stop_without_flag():
    setup = job_setup(dict(n=96, p0=5, windows=3, iterations=3, crc_mode=CRC_16), PAYLOAD)
    bits, soft = noiseless_frames(setup, 3, np.random.default_rng(8), crc_mode=CRC_16)
    result = decode(soft, setup)
    assert np.all(result.halves == 6) and not np.any(result.early_stop)
    assert np.all(result.crc_pass)


def test_all_zero_input_fails_crc():
    setup = job_setup(dict(n=64, p0=5, iterations=2, crc_mode=CRC_32, early_stop=1), PAYLOAD)
    result = decode(np.zeros((1, 64, 6), dtype=np.int8), setup)
    assert not result.crc_pass[0] and not result.early_stop[0]


def test_half_records_consistent():
    setup = job_setup(dict(n=100, p0=3, windows=3, iterations=2, crc_mode=CRC_16, scale=11),
                      PAYLOAD)
    bits, soft, _ = awgn_frames(setup, 5, np.random.default_rng(21), 1.0)
    result = decode(soft, setup)
    assert len(result.halves_record) == 4
    for record in result.halves_record:
        dec = unpack_word(record.words)[3]
        assert np.array_equal(dec, 2 * record.decisions[..., 0] + record.decisions[..., 1])
        if record.half % 2 == 0:
            assert np.array_equal(crc_fold(record.crc, setup.window_lengths, CRC_16),
                                  crc_register(record.decisions.reshape(5, -1), CRC_16))
    assert np.array_equal(result.decisions, result.halves_record[-1].decisions)
    # half 0 reads zeros, so every window with a nonzero decision mismatches
    first = result.halves_record[0]
    for w, start in enumerate(setup.window_starts):
        span = first.decisions[:, start:start + setup.window_lengths[w]]
        assert np.array_equal(first.mismatch[:, w], span.reshape(5, -1).any(axis=1))


def test_windowed_matches_float_at_high_snr():
    setup = job_setup(dict(n=424, p0=11, p1=6, p2=8, p3=2, windows=8, mask=0x5D7, mask_len=12,
                           iterations=4, log_map=1, scale=16), PAYLOAD)
    bits, soft, llr = awgn_frames(setup, 24, np.random.default_rng(33), 3.0)
    fixed = decode(soft, setup, record=False).bits
    reference = float_decode(llr, setup.pi, setup.swap, 4)
    assert np.array_equal(fixed, reference)
    assert np.array_equal(reference, bits)


def test_saturated_long_block_modulo_equals_exact():
    setup = job_setup(dict(n=1024, p0=5, windows=2, iterations=1,
                           log_map=1, crc_mode=CRC_32), PAYLOAD)
    assert setup.win_len == 512
    rng = np.random.default_rng(44)
    soft = rng.choice(np.array([-128, 127]), size=(2, 1024, 6))
    stats = {}
    narrow = decode(soft, setup)
    wide = decode(soft, setup, wide=True, stats=stats)
    for a, b in zip(narrow.halves_record, wide.halves_record):
        assert np.array_equal(a.words, b.words)
        assert np.array_equal(a.alpha_end, b.alpha_end)
        assert np.array_equal(a.beta_start, b.beta_start)
        assert np.array_equal(a.crc, b.crc)
    assert stats["span"] <= 5642 and stats["acs_diff"] <= 7183
