import numpy as np

import cocotb

import tb_lib
from tb_lib import Tb, make_ctx, model


def random_job_ctx(tb, n, iterations, **fields):
    rng = tb.rng
    mask, mask_len = tb_lib.random_mask(rng)
    ctx = make_ctx(n, tb.new_tag(), rng, windows=1, mask=mask, mask_len=mask_len,
                   iterations=iterations, scale=rng.randint(1, 16), log_map=rng.randint(0, 1),
                   crc_mode=rng.randint(0, 2), early_stop=rng.randint(0, 1))
    ctx.update(fields)
    return ctx


async def check_counters(tb):
    """CNT_JOBS and CNT_EARLY against the expected statuses."""
    fields = [model.unpack_status(job.status) for job in tb.jobs]
    jobs = await tb.read(tb_lib.CNT_JOBS)
    early = await tb.read(tb_lib.CNT_EARLY)
    assert jobs == len(fields), f"CNT_JOBS {jobs}, expected {len(fields)}"
    expected = sum(field["early_stop"] for field in fields)
    assert early == expected, f"CNT_EARLY {early}, expected {expected}"


def spread_lengths(rng, count, small=200):
    """Lengths that cycle through every N mod 7 residue, one in five up to 1200."""
    lengths = []
    for index in range(count):
        residue = index % 6 + 1
        top = small if index % 5 else 1200
        choices = [n for n in range(16, top + 1, 4) if n % 7 == residue]
        lengths.append(rng.choice(choices))
    return lengths


@cocotb.test()
async def random_jobs(dut):
    """Random legal jobs over the parameter range, bit-exact against the model."""
    tb = Tb(dut, seed=101, watchdog_cycles=600_000)
    await tb.start()
    tb.set_input_gaps(0.2)
    tb.set_output_backpressure(0.2)

    rng = tb.rng
    jobs = []
    for n in spread_lengths(rng, 24):
        # bound the work per job so the set stays quick
        iterations = rng.randint(1, 16 if n <= 64 else 6 if n <= 256 else 2)
        burst = "random" if rng.random() < 0.25 else "noisy"
        jobs.append(tb.make_job(random_job_ctx(tb, n, iterations), burst))
    jobs.append(tb.make_job(random_job_ctx(tb, 16, 16, mask=0x3F, mask_len=6), "noisy"))
    jobs.append(tb.make_job(random_job_ctx(tb, 4096, 1, crc_mode=2), "noisy"))
    jobs.append(tb.make_job(random_job_ctx(tb, 424, 3, mask=tb_lib.RATE_HALF_MASK[0],
                                           mask_len=tb_lib.RATE_HALF_MASK[1]), "noisy"))
    converging = random_job_ctx(tb, 300, 6, mask=tb_lib.RATE_HALF_MASK[0],
                                mask_len=tb_lib.RATE_HALF_MASK[1], scale=12, crc_mode=1,
                                early_stop=1)
    jobs.append(tb.make_job(converging, "noisy", sigma=0.7))
    jobs.append(tb.make_job(random_job_ctx(tb, 92, 3, mask=1, mask_len=1, scale=1, log_map=0),
                            "noisy"))

    await tb.run_jobs(jobs, ahead=3)
    await tb.drain()
    tb.check()
    await check_counters(tb)
    check_coverage(tb.jobs)


def check_coverage(jobs):
    """The random set must reach the corners it is meant to span."""
    contexts = [job.ctx for job in jobs]
    fields = [model.unpack_status(job.status) for job in jobs]
    reached = {
        "every N mod 7 residue": {ctx["n"] % 7 for ctx in contexts} == set(range(1, 7)),
        "N = 16 and N = 4096": {16, 4096} <= {ctx["n"] for ctx in contexts},
        "both algorithms": {ctx["log_map"] for ctx in contexts} == {0, 1},
        "every CRC mode": {ctx["crc_mode"] for ctx in contexts} == {0, 1, 2},
        "early stop on and off": {ctx["early_stop"] for ctx in contexts} == {0, 1},
        "1 and 16 iterations": {1, 16} <= {ctx["iterations"] for ctx in contexts},
        "scale 1 and 16": {1, 16} <= {ctx["scale"] for ctx in contexts},
        "mask lengths 1 and 32": {1, 32} <= {ctx["mask_len"] for ctx in contexts},
        "a job stopped early": any(field["early_stop"] for field in fields),
        "a job ran every half with early stop on": any(
            ctx["early_stop"] and not field["early_stop"] and ctx["iterations"] > 1
            for ctx, field in zip(contexts, fields)),
        "a CRC pass and a CRC fail": {field["crc_pass"] for field, ctx in zip(fields, contexts)
                                      if ctx["crc_mode"]} == {0, 1},
    }
    missed = [name for name, hit in reached.items() if not hit]
    assert not missed, f"random set misses: {', '.join(missed)}"


@cocotb.test()
async def back_to_back(dut):
    """Every job switches N, mask, P0..P3, algorithm and iterations, with gaps and backpressure."""
    tb = Tb(dut, seed=202, watchdog_cycles=400_000)
    await tb.start()
    tb.set_input_gaps(0.5)
    tb.set_output_backpressure(0.5)

    rng = tb.rng
    jobs = []
    previous = None
    for index in range(16):
        while True:
            n = rng.choice([n for n in range(16, 161, 4) if n % 7])
            ctx = random_job_ctx(tb, n, rng.randint(1, 4), log_map=index % 2)
            if previous is None or all(ctx[key] != previous[key]
                                       for key in ("n", "p0", "mask", "iterations")):
                break
        previous = ctx
        jobs.append(tb.make_job(ctx, "noisy"))
    await tb.run_jobs(jobs, ahead=6, push_gap=(0, 40))
    await tb.drain()
    tb.check()
    await check_counters(tb)


@cocotb.test()
async def saturated_inputs(dut):
    """Saturated soft values, both algorithms, and an all-zero mask between them."""
    tb = Tb(dut, seed=303, watchdog_cycles=300_000)
    await tb.start()

    jobs = []
    for log_map in (0, 1):
        ctx = make_ctx(200, tb.new_tag(), tb.rng, iterations=4, log_map=log_map, crc_mode=1,
                       early_stop=0, scale=16)
        jobs.append(tb.make_job(ctx, "saturated"))
        count = tb.model.soft_count(ctx)
        signs = tb.np_rng.integers(0, 2, count)
        jobs.append(tb.make_job(dict(ctx, tag=tb.new_tag()),
                                np.where(signs, 127, -128).astype(np.int8)))
        jobs.append(tb.make_job(dict(ctx, tag=tb.new_tag()),
                                np.full(count, -128, dtype=np.int8)))
        ones = make_ctx(116, tb.new_tag(), tb.rng, iterations=4, log_map=log_map, scale=16)
        jobs.append(tb.make_job(ones, np.full(tb.model.soft_count(ones), 127, dtype=np.int8)))
        zero_mask = make_ctx(64, tb.new_tag(), tb.rng, iterations=2, mask=0, mask_len=17,
                             log_map=log_map)
        jobs.append(tb.make_job(zero_mask))
    await tb.run_jobs(jobs, ahead=3)
    await tb.drain()
    tb.check()

    zero_jobs = [job for job in tb.jobs if job.ctx["mask"] == 0]
    assert all(tb.model.soft_count(job.ctx) == 0 for job in zero_jobs)


def illegal_contexts(tb):
    """One context per legality rule; each value fits its register field."""
    base = dict(n=48, p0=7, p1=0, p2=0, p3=0, mask=0x3F, mask_len=6, iterations=2, scale=8,
                windows=1, log_map=1, crc_mode=0, early_stop=0, reencode=0)
    assert tb.model.setup(base).legal
    cases = [
        ("N below 16", dict(n=12, p0=5, p1=0, p2=0, p3=0)),
        ("N above 4096", dict(n=4100, p0=3)),
        ("N not a multiple of 4", dict(n=50)),
        ("N a multiple of 7", dict(n=56, p0=3)),
        ("N a multiple of 7, large", dict(n=4088, p0=3)),
        ("P0 zero", dict(p0=0)),
        ("P0 shares a factor with N", dict(p0=6)),
        ("P0 not below N", dict(p0=49)),
        ("P1 not below N", dict(p1=48)),
        ("P2 not below N", dict(p2=50)),
        ("P3 not below N", dict(p3=4095)),
        ("residues collide", dict(p1=1)),
        ("no iterations", dict(iterations=0)),
        ("17 iterations", dict(iterations=17)),
        ("scale zero", dict(scale=0)),
        ("scale 17", dict(scale=17)),
        ("mask length zero", dict(mask_len=0)),
        ("mask length 33", dict(mask_len=33)),
        ("no windows", dict(windows=0)),
        ("more windows than the build", dict(windows=tb.windows + 1)),
        ("CRC mode 3", dict(crc_mode=3)),
    ]
    contexts = []
    for name, change in cases:
        ctx = dict(base, **change)
        assert not tb.model.setup(ctx).legal, f"{name}: the model accepts {ctx}"
        contexts.append((name, ctx))
    return contexts


@cocotb.test()
async def illegal_jobs(dut):
    """Every legality rule rejected with CONFIG_ERROR in order between two legal jobs."""
    tb = Tb(dut, seed=404, watchdog_cycles=400_000)
    await tb.start()
    tb.set_output_backpressure(0.3)

    jobs = []
    lengths = [16, 20, 24, 32, 36]
    for index, (name, ctx) in enumerate(illegal_contexts(tb)):
        legal = make_ctx(lengths[index % len(lengths)], tb.new_tag(), tb.rng, iterations=1,
                         log_map=index % 2)
        jobs.append(tb.make_job(legal, "noisy"))
        bad = tb.make_job(dict(ctx, tag=tb.new_tag()), burst=None)
        bad.note = name
        jobs.append(bad)
    jobs.append(tb.make_job(make_ctx(4096, tb.new_tag(), tb.rng, iterations=1, windows=1,
                                     mask=tb_lib.RATE_HALF_MASK[0],
                                     mask_len=tb_lib.RATE_HALF_MASK[1]), "noisy"))
    jobs[-1].note = "N = 4096 with W_job = W"
    await tb.run_jobs(jobs, ahead=4)
    await tb.drain()
    tb.check()

    for job, word in zip(tb.jobs, tb.statuses):
        fields = model.unpack_status(word)
        legal = tb.model.setup(job.ctx).legal
        assert fields["config_error"] == (not legal), f"{job.note or 'legal job'}: {word:#x}"
        if not legal:
            assert fields["halves"] == 0, f"{job.note}: rejected job reports halves"


# Specification, Interleaver, worked example
ARP_EXAMPLE_PI = [1, 20, 11, 6, 21, 16, 7, 2, 17, 12, 3, 22,
                  13, 8, 23, 18, 9, 4, 19, 14, 5, 0, 15, 10]


@cocotb.test()
async def arp_example(dut):
    """The worked ARP example, checked through the write addresses of the interleaved halves."""
    tb = Tb(dut, seed=505, watchdog_cycles=100_000)
    await tb.start()

    ctx = make_ctx(24, tb.new_tag(), p0=5, p1=2, p2=0, p3=2, iterations=2, scale=12)
    pi, swap = model.arp_permutation(24, 5, 2, 0, 2)
    assert list(pi) == ARP_EXAMPLE_PI, "model permutation differs from the worked example"
    job = tb.make_job(ctx, "noisy")
    await tb.run_jobs([job])
    await tb.drain()
    tb.check()

    for half in (1, 3):
        writes = [event for event in tb.obs.events if event[1] == half]
        addresses = [bank * 24 + offset for _, _, _, bank, offset, _ in writes]
        assert addresses == ARP_EXAMPLE_PI, (
            f"half {half}: write addresses {addresses}, expected pi {ARP_EXAMPLE_PI}")
    natural = [bank * 24 + offset for _, h, _, bank, offset, _ in tb.obs.events if h == 0]
    assert natural == list(range(24)), f"half 0: write addresses {natural}"


@cocotb.test()
async def crc_all_zero(dut):
    """An all-zero block never passes the CRC, with early stop on."""
    tb = Tb(dut, seed=606, watchdog_cycles=200_000)
    await tb.start()

    jobs = []
    for crc_mode in (1, 2):
        for fill in (0, -128):
            ctx = make_ctx(100, tb.new_tag(), tb.rng, iterations=4, crc_mode=crc_mode,
                           early_stop=1)
            jobs.append(tb.make_job(ctx, np.full(tb.model.soft_count(ctx), fill, dtype=np.int8)))
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.check()
    for job, word in zip(tb.jobs, tb.statuses):
        assert not model.unpack_status(word)["crc_pass"], f"crc_pass, all-zero block: {word:#x}"


@cocotb.test()
async def reencode_jobs(dut):
    """Re-encoded codewords of decoded jobs on m_axis_enc."""
    tb = Tb(dut, seed=707, watchdog_cycles=200_000)
    await tb.start()
    tb.set_output_backpressure(0.3)

    jobs = []
    for n in (16, 52, 100, 236):
        mask, mask_len = tb_lib.random_mask(tb.rng)
        ctx = make_ctx(n, tb.new_tag(), tb.rng, iterations=2, mask=mask, mask_len=mask_len,
                       reencode=1)
        jobs.append(tb.make_job(ctx, "noisy"))
    jobs.append(tb.make_job(make_ctx(40, tb.new_tag(), tb.rng, mask=0, mask_len=9, reencode=1)))
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.check()


# PYTEST

def run(testcase):
    tb_lib.run_top("w1", "test_top_jobs", testcase)


def test_random_jobs():
    run("random_jobs")


def test_back_to_back():
    run("back_to_back")


def test_saturated_inputs():
    run("saturated_inputs")


def test_illegal_jobs():
    run("illegal_jobs")


def test_arp_example():
    run("arp_example")


def test_crc_all_zero():
    run("crc_all_zero")


def test_reencode_jobs():
    run("reencode_jobs")
