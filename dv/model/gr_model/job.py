from dataclasses import dataclass, field

import numpy as np

from .crc import CRC_NONE, CRC_16, CRC_32, x_power_mod
from .encoder import soft_count
from .interleaver import arp_offsets, arp_permutation, permutation_errors
from .trellis import DEFAULT_CODE, Code

N_MAX = 4096
N_MIN = 16
SUB_WINDOW = 32
MAX_ITERATIONS = 16
MAX_SCALE = 16
MAX_MASK_LEN = 32


@dataclass(frozen=True)
class Build:
    windows: int = 8
    n_max: int = N_MAX
    has_encoder: bool = True
    has_dma: bool = False
    code: Code = field(default=DEFAULT_CODE, compare=False)


PAYLOAD = Build(windows=8, has_encoder=True)
GATEWAY = Build(windows=16, has_encoder=False, has_dma=True)


def payload_build(windows):
    return Build(windows=windows, has_encoder=True)


CONTEXT_DEFAULTS = {
    "n": 48, "p0": 7, "p1": 0, "p2": 0, "p3": 0,
    "mask": 0x3F, "mask_len": 6,
    "iterations": 6, "scale": 16, "windows": 1,
    "log_map": 1, "crc_mode": CRC_NONE, "early_stop": 0, "reencode": 0,
    "tag": 0,
}


def full_context(ctx):
    merged = dict(CONTEXT_DEFAULTS)
    merged.update(ctx)
    return merged


def sub_window_lengths(length):
    """First sub-window f = L_w - 32 (S - 1), then S - 1 sub-windows of 32."""
    count = -(-length // SUB_WINDOW)
    return [length - SUB_WINDOW * (count - 1)] + [SUB_WINDOW] * (count - 1)


def window_read_order(length):
    """Window offsets in backward-pass order, sub-windows ascending, each from its end."""
    order = []
    start = 0
    for sub_len in sub_window_lengths(length):
        order += list(range(start + sub_len - 1, start - 1, -1))
        start += sub_len
    return np.array(order, dtype=np.int64)


def window_shape(n, windows):
    """L, W_eff and L_last for N couples over W_job windows."""
    length = 4 * (-(-n // (4 * windows)))
    count = -(-n // length)
    return length, count, n - (count - 1) * length


def to_bank_offset(value, length):
    return divmod(int(value), length)


@dataclass
class JobSetup:
    ctx: dict
    build: Build
    errors: list
    n: int = 0
    win_len: int = 0
    win_eff: int = 0
    last_len: int = 0
    window_lengths: list = field(default_factory=list)
    window_starts: list = field(default_factory=list)
    sub_lengths: list = field(default_factory=list)
    first_sub: int = 0
    first_last: int = 0
    soft_count: int = 0
    crc_factor_full: int = 0
    crc_factor_last: int = 0
    pi: np.ndarray = None
    swap: np.ndarray = None

    @property
    def legal(self):
        return not self.errors

    @property
    def halves_max(self):
        return 2 * self.ctx["iterations"]

    def read_addresses(self, window, interleaved):
        """Couple indices that window reads in one half, in the order of its backward pass."""
        positions = self.window_starts[window] + window_read_order(self.window_lengths[window])
        return self.pi[positions] if interleaved else positions


def job_setup(ctx, build=PAYLOAD):
    """Check every legality rule and derive the job constants; errors is empty for a legal job."""
    ctx = full_context(ctx)
    code = build.code
    n = ctx["n"]
    errors = []

    # block length
    if not N_MIN <= n <= build.n_max:
        errors.append("n_range")
    if n % 4 != 0:
        errors.append("n_multiple_of_4")
    if n % code.period == 0:
        errors.append("n_period")

    # permutation
    if n > 0 and n % 4 == 0:
        errors += permutation_errors(n, ctx["p0"], ctx["p1"], ctx["p2"], ctx["p3"])

    # job fields
    if not 1 <= ctx["iterations"] <= MAX_ITERATIONS:
        errors.append("iterations")
    if not 1 <= ctx["scale"] <= MAX_SCALE:
        errors.append("scale")
    if not 1 <= ctx["mask_len"] <= MAX_MASK_LEN:
        errors.append("mask_len")
    windows_ok = 1 <= ctx["windows"] <= build.windows
    if not windows_ok:
        errors.append("windows")
    if ctx["crc_mode"] not in (CRC_NONE, CRC_16, CRC_32):
        errors.append("crc_mode")
    if ctx["reencode"] and not build.has_encoder:
        errors.append("reencode")

    # bank depth
    if windows_ok and n > 0:
        length, _, _ = window_shape(n, ctx["windows"])
        if length > build.n_max // build.windows:
            errors.append("window_length")

    setup = JobSetup(ctx=ctx, build=build, errors=errors)
    if errors:
        return setup

    length, count, last = window_shape(n, ctx["windows"])
    setup.n = n
    setup.win_len = length
    setup.win_eff = count
    setup.last_len = last
    setup.window_lengths = [length] * (count - 1) + [last]
    setup.window_starts = [w * length for w in range(count)]
    setup.sub_lengths = [sub_window_lengths(lw) for lw in setup.window_lengths]
    setup.first_sub = setup.sub_lengths[0][0]
    setup.first_last = setup.sub_lengths[-1][0]
    setup.soft_count = soft_count(n, ctx["mask"], ctx["mask_len"])
    if ctx["crc_mode"] != CRC_NONE:
        setup.crc_factor_full = x_power_mod(2 * length, ctx["crc_mode"])
        setup.crc_factor_last = x_power_mod(2 * last, ctx["crc_mode"])
    setup.pi, setup.swap = arp_permutation(n, ctx["p0"], ctx["p1"], ctx["p2"], ctx["p3"])
    return setup
