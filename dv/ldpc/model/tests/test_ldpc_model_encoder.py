import numpy as np
import pytest

from gr_ldpc_model import REFERENCE_FILES, Encoder, random_code, reference_code


@pytest.mark.parametrize("seed", range(3))
def test_random_codewords_satisfy_h(seed):
    rng = np.random.default_rng(seed)
    for _ in range(25):
        code = random_code(rng)
        encoder = Encoder(code)
        assert encoder.dimension >= code.k
        assert encoder.dimension + encoder.rank == code.n
        assert code.is_codeword(np.zeros(code.n, dtype=np.uint8))
        words = [encoder.random_codeword(rng) for _ in range(3)]
        assert all(code.is_codeword(word) for word in words)
        h = code.expand().astype(np.float32)
        assert not (np.rint(h @ words[0].astype(np.float32)).astype(int) % 2).any()


def test_basis_has_full_rank():
    rng = np.random.default_rng(5)
    code = random_code(rng, lanes=6)
    encoder = Encoder(code)
    basis = encoder.basis()
    assert basis.shape == (encoder.dimension, code.n)
    assert all(code.is_codeword(row) for row in basis)
    assert np.array_equal(basis[:, encoder.free_columns], np.eye(encoder.dimension, dtype=np.uint8))


@pytest.mark.parametrize("rate", REFERENCE_FILES)
def test_reference_codes_are_systematic(rate):
    rng = np.random.default_rng(6)
    code = reference_code(rate)
    encoder = Encoder(code)
    assert encoder.systematic and encoder.dimension == code.k
    info = rng.integers(0, 2, code.k).astype(np.uint8)
    word = encoder.encode(info)
    assert code.is_codeword(word) and np.array_equal(word[:code.k], info)


def test_codewords_are_balanced():
    rng = np.random.default_rng(7)
    code = reference_code("1/2")
    encoder = Encoder(code)
    ones = np.mean([encoder.random_codeword(rng).mean() for _ in range(50)])
    assert abs(ones - 0.5) < 0.02
