import numpy as np

from gr_model import (GATEWAY, PAYLOAD, crc_append, ctx_to_regs, expect_jobs, job_setup,
                      load_burst, mother_codeword, pack_beats, puncture, regs_to_ctx,
                      status_word, unpack_status)
from gr_model.transaction import cut, unpack_beats, zero_fill

CTX = dict(n=100, p0=3, p1=0, p2=0, p3=0, mask=0x5D7, mask_len=12, iterations=3, scale=14,
           windows=3, log_map=1, crc_mode=1, early_stop=1, reencode=1, tag=0x5A)


def test_register_round_trip():
    regs = ctx_to_regs(CTX)
    assert regs["CTX_N"] == 100
    assert regs["CTX_CFG"] == 12 | (3 << 8) | (14 << 16) | (3 << 24)
    assert regs["CTX_MODE"] == 1 | (1 << 1) | (1 << 3) | (1 << 4) | (0x5A << 8)
    assert regs_to_ctx(regs) == CTX


def test_status_word_layout():
    word = status_word(tag=0x12, seq=0x34, halves=33, crc_pass=1, input_long=1)
    assert word == 0x12 | (0x34 << 8) | (33 << 16) | (1 << 22) | (1 << 26)
    assert unpack_status(word)["halves"] == 33


def test_burst_framing():
    values = np.arange(1, 30)
    soft, short, long = load_burst(values[:20], 20)
    assert not short and not long and np.array_equal(soft, values[:20])
    # a partial last beat still holds value K-1, so extra lanes are ignored
    soft, short, long = load_burst(values[:22], 20)
    assert not short and not long and np.array_equal(soft, values[:20])
    soft, short, long = load_burst(values[:13], 20)
    assert short and not long
    assert np.array_equal(soft[:13], values[:13]) and not soft[13:].any()
    soft, short, long = load_burst(values[:25], 20)
    assert long and not short and np.array_equal(soft, values[:20])
    assert np.array_equal(zero_fill(values[:3], 5), [1, 2, 3, 0, 0])
    assert np.array_equal(cut(values, 4), [1, 2, 3, 4])


def test_beats_and_keep():
    bits = np.random.default_rng(2).integers(0, 2, 200).astype(np.uint8)
    beats = pack_beats(bits)
    assert len(beats) == 4
    assert [keep for _, keep in beats] == [0xFF, 0xFF, 0xFF, 0x01]
    assert beats[0][0] & 1 == bits[0]
    assert np.array_equal(unpack_beats(beats, 200), bits)


def test_jobs_in_push_order():
    rng = np.random.default_rng(6)
    setup = job_setup(CTX, PAYLOAD)
    bits = crc_append(rng.integers(0, 2, size=(1, 184)).astype(np.uint8), 1)
    sent = puncture(mother_codeword(bits, (setup.pi, setup.swap)), CTX["mask"], CTX["mask_len"])
    burst = np.where(sent[0] == 1, 60, -60)
    contexts = [
        CTX,
        dict(CTX, tag=1, p0=4),                        # illegal permutation
        dict(CTX, tag=2, mask=0, reencode=1),          # K = 0
        dict(CTX, tag=3, reencode=0),                  # short burst
    ]
    bursts = [burst, burst, None, burst[:37]]
    jobs = expect_jobs(contexts, bursts, PAYLOAD, seq_start=250)

    good = jobs[0]
    fields = unpack_status(good.status)
    assert fields["tag"] == 0x5A and fields["seq"] == 250
    assert fields["crc_pass"] and fields["early_stop"] and fields["halves"] == 3
    assert np.array_equal(good.bits, bits[0])
    assert good.dec_beats == pack_beats(bits[0])
    assert good.enc_beats == pack_beats(sent[0])
    assert good.enc_beats[-1][1] == 0xFF >> (8 - 2)  # 400 bits leave 16 in the last beat

    rejected = unpack_status(jobs[1].status)
    assert rejected["config_error"] and rejected["halves"] == 0 and rejected["seq"] == 251
    assert jobs[1].dec_beats == [] and jobs[1].enc_beats == []

    empty = jobs[2]
    assert unpack_status(empty.status)["halves"] == 3 * 2
    assert len(empty.dec_beats) == 4 and empty.enc_beats == []

    short = unpack_status(jobs[3].status)
    assert short["input_short"] and not short["input_long"] and short["seq"] == 253
    assert jobs[3].enc_beats == []


def test_gateway_rejects_reencode():
    job = expect_jobs([CTX], [None], GATEWAY)[0]
    assert unpack_status(job.status)["config_error"]
