import numpy as np
import pytest

from gr_model import pack_word, siso_window, unpack_word
from gr_model.siso import LUT_LOG_MAP, Arith, METRIC_MASK, llr_tree, exact_max_star

# modulo bound of the specification
SPAN_BOUND = 5642
ACS_DIFF_BOUND = 7183
TB_SUM_BOUND = 7177
GAMMA_SPREAD = 1535


def extreme_window(rng, frames, length, saturated_share=0.5):
    """Saturated and random soft values, exchange words and 12-bit starting vectors."""
    soft = rng.integers(-128, 128, size=(frames, length, 6))
    rails = rng.choice(np.array([-128, 127]), size=soft.shape)
    soft = np.where(rng.random(soft.shape) < saturated_share, rails, soft)
    values = rng.choice(np.array([-512, 511]), size=(frames, length, 3))
    words = pack_word(values[..., 0], values[..., 1], values[..., 2],
                      rng.integers(0, 4, (frames, length)))
    random_words = rng.integers(0, 1 << 32, size=(frames, length), dtype=np.uint64)
    words = np.where(rng.random((frames, length)) < 0.5, words, random_words)
    subs = -(-length // 32)
    inits = dict(
        alpha_init=rng.choice(np.array([-2048, 2047]), size=(frames, 8)),
        beta_edge_init=rng.integers(-2048, 2048, size=(frames, 8)),
        beta_sub_init=rng.choice(np.array([-2048, 2047, 0]), size=(frames, subs - 1, 8)))
    return soft, words, inits


def test_max_star_inverse_and_detects_corruption():
    arith = Arith()
    rng = np.random.default_rng(1)
    x = rng.integers(0, 1 << 14, 20000)
    y = (x + rng.integers(-8191, 8192, 20000)) & METRIC_MASK
    value, delta = arith.max_star(x, y, LUT_LOG_MAP)
    back_x, back_y = arith.unmax(value, delta, LUT_LOG_MAP)
    assert np.array_equal(back_x, x) and np.array_equal(back_y, y)
    # a wrong stored difference rebuilds different metrics
    wrong_x, wrong_y = arith.unmax(value, delta ^ 1, LUT_LOG_MAP)
    assert np.all((wrong_x != x) | (wrong_y != y))


@pytest.mark.parametrize("interleaved", [False, True])
@pytest.mark.parametrize("log_map", [0, 1])
def test_traceback_equals_recursion_across_wrap(interleaved, log_map):
    rng = np.random.default_rng(10 + 2 * interleaved + log_map)
    soft, words, inits = extreme_window(rng, 64, 512)
    kwargs = dict(interleaved=interleaved, first_half=False, first_iter=False, log_map=log_map,
                  scale=13, crc_mode=2, crc_init_ones=True, **inits)
    narrow = siso_window(soft, words, **kwargs)
    assert np.array_equal(narrow.beta_tb, narrow.beta_bwd)

    # exact integers show where the 14-bit metrics wrapped
    wide = siso_window(soft, words, wide=True, **kwargs)
    assert np.array_equal(wide.beta_cur & METRIC_MASK, narrow.beta_cur)
    assert np.array_equal(wide.beta_tb & METRIC_MASK, narrow.beta_tb)
    assert np.array_equal(wide.alpha & METRIC_MASK, narrow.alpha)
    # wrap between beta[k] and beta[k+1] of one couple, which the traceback must cross
    crossed = (wide.beta_cur >> 14) != (wide.beta_bwd >> 14)
    assert crossed.sum() > 1000
    assert np.any((wide.alpha >> 14) != 0)
    for field in ("words", "decisions", "mismatch", "crc", "alpha_end", "beta_start",
                  "beta_sub_start", "diff_metrics", "apo"):
        assert np.array_equal(getattr(narrow, field), getattr(wide, field)), field


@pytest.mark.parametrize("interleaved", [False, True])
def test_modulo_bound_spans(interleaved):
    rng = np.random.default_rng(20 + interleaved)
    soft, words, inits = extreme_window(rng, 128, 256, saturated_share=0.9)
    stats = {}
    for log_map in (0, 1):
        siso_window(soft, words, interleaved=interleaved, first_half=False, first_iter=False,
                    log_map=log_map, scale=16, wide=True, stats=stats, **inits)
    assert 1000 < stats["gamma_spread"] <= GAMMA_SPREAD
    assert stats["gamma_abs"] <= 1024
    assert 4095 <= stats["span"] <= SPAN_BOUND
    assert stats["acs_diff"] <= ACS_DIFF_BOUND
    assert stats["llr_alpha"] <= SPAN_BOUND and stats["llr_beta"] <= SPAN_BOUND
    assert stats["llr_term"] <= 12307
    assert stats["tb_sum"] <= TB_SUM_BOUND
    assert stats["apo"] < 1 << 15
    assert stats["ext_unsat"] < 1 << 16


def test_first_half_and_first_iteration_ignore_inputs():
    rng = np.random.default_rng(3)
    soft, words, inits = extreme_window(rng, 8, 40)
    common = dict(interleaved=False, log_map=1, scale=16)
    ref = siso_window(soft, np.zeros_like(words), first_half=False, first_iter=True, **common)
    got = siso_window(soft, words, first_half=True, first_iter=True, **common, **inits)
    assert np.array_equal(ref.words, got.words)
    changed = siso_window(soft, words, first_half=False, first_iter=True, **common, **inits)
    assert not np.array_equal(ref.words, changed.words)


def test_interleaved_swap_and_fields():
    rng = np.random.default_rng(5)
    soft, words, _ = extreme_window(rng, 16, 36)
    kwargs = dict(interleaved=True, first_half=False, first_iter=True, log_map=1, scale=16)
    result = siso_window(soft, words, **kwargs)
    v01, v10, v11, dec = unpack_word(result.words)
    assert np.array_equal(v11, result.values[..., 2])
    even = np.arange(36) % 2 == 0
    assert np.array_equal(v01[:, even], result.values[:, even, 1])
    assert np.array_equal(v10[:, even], result.values[:, even, 0])
    assert np.array_equal(v01[:, ~even], result.values[:, ~even, 0])
    assert np.array_equal(dec, 2 * result.decisions[..., 0] + result.decisions[..., 1])
    # interleaved half ignores the systematic values
    other = soft.copy()
    other[..., :4] = rng.integers(-128, 128, size=other[..., :4].shape)
    assert np.array_equal(siso_window(other, words, **kwargs).words, result.words)


def test_scaling_rounding_and_saturation():
    rng = np.random.default_rng(9)
    soft, words, _ = extreme_window(rng, 16, 32, saturated_share=0.2)
    for scale in (1, 7, 16):
        result = siso_window(soft, words, interleaved=False, first_half=False, first_iter=True,
                             log_map=0, scale=scale)
        v01 = unpack_word(words)[0]
        intrinsic = soft[..., 1]  # in(01) = vB
        expected = np.clip(np.floor((scale * result.extrinsic[..., 0] + 8) / 16) + intrinsic,
                           -512, 511)
        assert np.array_equal(result.values[..., 0], expected)
        assert np.array_equal(result.extrinsic[..., 0], result.apo[..., 0] - v01 - intrinsic)


def test_decision_tie_goes_to_smallest():
    soft = np.zeros((1, 4, 6), dtype=np.int64)
    result = siso_window(soft, np.zeros((1, 4), dtype=np.uint32), interleaved=False,
                         first_half=True, first_iter=True, log_map=1, scale=16)
    assert np.all(result.apo == 0) and np.all(result.decisions == 0)


def test_llr_tree_order():
    rng = np.random.default_rng(12)
    terms = rng.integers(-40, 40, size=(5000, 8, 4))

    def star(x, y):
        return exact_max_star(x, y, 1)

    t = [terms[:, s] for s in range(8)]
    expected = star(star(star(t[0], t[1]), star(t[2], t[3])),
                    star(star(t[4], t[5]), star(t[6], t[7])))
    assert np.array_equal(llr_tree(terms, 1), expected)
    # the correction makes the order matter, so another order must disagree somewhere
    chain = t[0]
    for s in range(1, 8):
        chain = star(chain, t[s])
    assert np.any(chain != expected)
