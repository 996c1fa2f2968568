import numpy as np

SOFT_SCALE = 8  # soft value LSBs a natural-log unit


def code_rate(code):
    """K over the bits sent, (nb - p) Z."""
    return code.k / code.sent


def esn0_from_ebn0(code, ebn0_db):
    return ebn0_db + 10 * np.log10(code_rate(code))


def channel_llr(rng, code, codeword, ebn0_db=None, esn0_db=None):
    """L = ln(P(1) / P(0)) of the sent bits after BPSK over AWGN, bit 0 sent as +1.

    Give Eb/N0 (rate K / ((nb - p) Z)) or Es/N0 in dB. Returns (nb - p) Z floats in stream
    order; the punctured columns are not sent.
    """
    if (ebn0_db is None) == (esn0_db is None):
        raise ValueError("give exactly one of ebn0_db and esn0_db")
    snr_db = esn0_from_ebn0(code, ebn0_db) if esn0_db is None else esn0_db
    variance = 0.5 / 10 ** (snr_db / 10)
    sent = np.asarray(codeword, dtype=np.uint8)[code.p * code.z:]
    received = 1.0 - 2.0 * sent + np.sqrt(variance) * rng.standard_normal(sent.size)
    return -2.0 * received / variance


def quantize(llr):
    """Soft values v = clip(round(8 L), -128, 127)."""
    return np.clip(np.round(SOFT_SCALE * np.asarray(llr)), -128, 127).astype(np.int32)


def noisy_frame(rng, code, codeword, ebn0_db=None, esn0_db=None):
    """(soft values, float LLRs) of one frame."""
    llr = channel_llr(rng, code, codeword, ebn0_db, esn0_db)
    return quantize(llr), llr


def noiseless_soft(code, codeword, magnitude=127):
    """Soft values of a codeword without noise, +magnitude for a one."""
    sent = np.asarray(codeword, dtype=np.int32)[code.p * code.z:]
    return np.where(sent == 1, magnitude, -magnitude).astype(np.int32)
