import numpy as np
import pytest

from gr_ldpc_model import (Encoder, channel_llr, code_rate, decode, esn0_from_ebn0,
                           float_decode, noisy_frame, quantize, random_code, reference_code)


def test_channel_llr_statistics():
    rng = np.random.default_rng(1)
    code = reference_code("1/2")
    word = np.zeros(code.n, dtype=np.uint8)
    llr = np.concatenate([channel_llr(rng, code, word, esn0_db=2.0) for _ in range(20)])
    variance = 0.5 / 10 ** 0.2
    # L = -2 y / sigma^2, so its mean is -2 / sigma^2 and its variance 4 / sigma^2
    assert abs(llr.mean() + 2 / variance) < 0.05 * 2 / variance
    assert abs(llr.var() / (4 / variance) - 1) < 0.05


def test_rate_counts_only_sent_bits():
    rng = np.random.default_rng(2)
    code = random_code(rng, nb=24, mb=12, p=2, z=10)
    assert code_rate(code) == 120 / 220
    assert esn0_from_ebn0(code, 3.0) == pytest.approx(3.0 + 10 * np.log10(120 / 220))
    assert channel_llr(rng, code, np.zeros(code.n, np.uint8), ebn0_db=3.0).size == 220


def test_quantize():
    assert quantize([0.06, -0.07, 1.0, 20.0, -20.0, 15.874]).tolist() == [0, -1, 8, 127, -128, 127]
    assert quantize([0.0625 * 3]).tolist() == [2]


def test_sign_convention():
    rng = np.random.default_rng(3)
    code = reference_code("5/6")
    word = Encoder(code).random_codeword(rng)
    soft, llr = noisy_frame(rng, code, word, ebn0_db=12.0)
    assert np.array_equal(soft > 0, word == 1)
    assert np.array_equal(llr > 0, word == 1)


@pytest.mark.parametrize("rate, ebn0", [("1/2", 3.5), ("5/6", 5.0)])
def test_float_and_bit_exact_agree_on_easy_frames(rate, ebn0):
    rng = np.random.default_rng(4)
    code = reference_code(rate)
    encoder = Encoder(code)
    for _ in range(8):
        word = encoder.random_codeword(rng)
        soft, llr = noisy_frame(rng, code, word, ebn0_db=ebn0)
        fixed = decode(code, soft, 8, True, 12, 1)
        floating = float_decode(code, llr, 8, early_stop=True)
        assert np.array_equal(fixed.bits, word[:code.k])
        assert np.array_equal(floating.bits, fixed.bits)
        assert fixed.parity_ok and floating.parity_ok


def test_float_decoder_on_a_punctured_code():
    rng = np.random.default_rng(5)
    code = random_code(rng, z=48, nb=24, mb=8, p=2, degree=10)
    word = Encoder(code).random_codeword(rng)
    _, llr = noisy_frame(rng, code, word, ebn0_db=8.0)
    result = float_decode(code, llr, 20, early_stop=True)
    assert result.parity_ok and code.is_codeword((result.app < 0).reshape(-1).astype(np.uint8))
