import pytest

from gr_model import (GATEWAY, PAYLOAD, job_setup, payload_build, sub_window_lengths,
                      window_read_order)

LEGAL = dict(n=424, p0=11, p1=6, p2=8, p3=2, mask=0x5D7, mask_len=12, iterations=6,
             scale=12, windows=8, log_map=1, crc_mode=1, early_stop=1, reencode=0, tag=3)


def errors(build=PAYLOAD, **changes):
    ctx = dict(LEGAL)
    ctx.update(changes)
    return job_setup(ctx, build).errors


def test_legal_reference_job():
    assert errors() == []


@pytest.mark.parametrize("changes, rule", [
    (dict(n=12, p0=5), "n_range"),
    (dict(n=4100, p0=3, windows=8), ["n_range", "window_length"]),
    (dict(n=426, p0=5), "n_multiple_of_4"),
    (dict(n=420, p0=11), "n_period"),
    (dict(p0=0, p1=3, p2=1, p3=2), "p0"),
    (dict(p0=424, p1=3, p2=1, p3=2), "p0"),
    (dict(p0=12, p1=3, p2=1, p3=2), "p0"),
    (dict(p1=426), "p_range"),
    (dict(p2=500), "p_range"),
    (dict(p1=7), "p_residues"),
    (dict(iterations=0), "iterations"),
    (dict(iterations=17), "iterations"),
    (dict(scale=0), "scale"),
    (dict(scale=17), "scale"),
    (dict(mask_len=0), "mask_len"),
    (dict(mask_len=33), "mask_len"),
    (dict(windows=0), "windows"),
    (dict(windows=9), "windows"),
    (dict(crc_mode=3), "crc_mode"),
])
def test_each_rule(changes, rule):
    assert errors(**changes) == (rule if isinstance(rule, list) else [rule])


def test_window_length_rule_per_build():
    # W = 1: one bank holds the whole block
    assert errors(payload_build(1), n=4092, p0=5, windows=1) == []
    # W = 8: 512 couples a bank
    assert errors(PAYLOAD, n=4092, p0=5, windows=8) == []
    assert errors(PAYLOAD, n=4092, p0=5, windows=7) == ["window_length"]
    assert errors(PAYLOAD, n=2048, p0=5, windows=4) == []
    assert errors(PAYLOAD, n=2052, p0=5, windows=4) == ["window_length"]
    # W = 16: 256 couples a bank
    assert errors(GATEWAY, n=2048, p0=5, windows=7) == ["window_length"]
    assert errors(GATEWAY, n=2048, p0=5, windows=8) == []
    assert errors(GATEWAY, n=4092, p0=5, windows=16) == []
    assert errors(GATEWAY, n=4092, p0=5, windows=15) == ["window_length"]


def test_reencode_needs_encoder():
    assert errors(PAYLOAD, reencode=1) == []
    assert errors(GATEWAY, reencode=1) == ["reencode"]


def test_all_zero_mask_is_legal():
    setup = job_setup(dict(LEGAL, mask=0), PAYLOAD)
    assert setup.legal and setup.soft_count == 0


def test_derived_constants():
    setup = job_setup(LEGAL, PAYLOAD)
    assert (setup.win_len, setup.win_eff, setup.last_len) == (56, 8, 32)
    assert setup.window_lengths == [56] * 7 + [32]
    assert setup.sub_lengths[0] == [24, 32] and setup.sub_lengths[-1] == [32]
    assert (setup.first_sub, setup.first_last) == (24, 32)
    assert setup.soft_count == 4 * 424
    # fewer effective windows than asked for
    small = job_setup(dict(LEGAL, n=16, p0=3, p1=0, p2=0, p3=0), PAYLOAD)
    assert (small.win_len, small.win_eff, small.last_len) == (4, 4, 4)
    odd = job_setup(dict(LEGAL, n=100, p0=3, p1=0, p2=0, p3=0, windows=3), PAYLOAD)
    assert (odd.win_len, odd.win_eff, odd.last_len) == (36, 3, 28)
    assert odd.sub_lengths == [[4, 32], [4, 32], [28]]


def test_sub_windows():
    assert sub_window_lengths(4) == [4]
    assert sub_window_lengths(32) == [32]
    assert sub_window_lengths(36) == [4, 32]
    assert sub_window_lengths(512) == [32] * 16
    assert sub_window_lengths(4092) == [28] + [32] * 127


def test_read_order():
    assert window_read_order(40).tolist() == list(range(7, -1, -1)) + list(range(39, 7, -1))
    setup = job_setup(LEGAL, PAYLOAD)
    natural = setup.read_addresses(1, False)
    assert natural[0] == 56 + 23 and natural[23] == 56 and natural[24] == 56 + 55
    interleaved = setup.read_addresses(1, True)
    assert interleaved.tolist() == setup.pi[natural].tolist()
    every = sorted(a for w in range(setup.win_eff) for a in setup.read_addresses(w, True))
    assert every == list(range(424))
