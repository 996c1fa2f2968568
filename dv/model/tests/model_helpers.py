import numpy as np

from gr_model import crc_append, depuncture, mother_codeword, permutation_legal, puncture


def first_legal_p0(n, start=3):
    for p0 in range(start, n):
        if permutation_legal(n, p0, 0, 0, 0):
            return p0
    raise ValueError(n)


def noiseless_frames(setup, frames, rng, amplitude=40, crc_mode=0):
    """Random data (with CRC when asked), its soft codeword at +-amplitude, depunctured."""
    n = setup.n
    width = {0: 0, 1: 16, 2: 32}[crc_mode]
    data = rng.integers(0, 2, size=(frames, 2 * n - width)).astype(np.uint8)
    bits = crc_append(data, crc_mode) if crc_mode else data
    codeword = mother_codeword(bits, (setup.pi, setup.swap), setup.build.code)
    sent = puncture(codeword, setup.ctx["mask"], setup.ctx["mask_len"])
    soft = np.where(sent == 1, amplitude, -amplitude).astype(np.int8)
    return bits, depuncture(soft, n, setup.ctx["mask"], setup.ctx["mask_len"])


def awgn_frames(setup, frames, rng, ebn0_db):
    n = setup.n
    bits = rng.integers(0, 2, size=(frames, 2 * n)).astype(np.uint8)
    codeword = mother_codeword(bits, (setup.pi, setup.swap), setup.build.code)
    sent = puncture(codeword, setup.ctx["mask"], setup.ctx["mask_len"])
    rate = 2 * n / sent.shape[1]
    sigma = np.sqrt(1.0 / (2.0 * rate * 10 ** (ebn0_db / 10)))
    received = (2.0 * sent - 1.0) + sigma * rng.standard_normal(sent.shape)
    llr = 2.0 * received / sigma ** 2
    soft = np.clip(np.round(8 * llr), -128, 127).astype(np.int8)
    mask, mask_len = setup.ctx["mask"], setup.ctx["mask_len"]
    return bits, depuncture(soft, n, mask, mask_len), depuncture(llr, n, mask, mask_len)
