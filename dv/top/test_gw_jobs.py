import cocotb

import gw_lib
import tb_lib
from gw_lib import GwTb, dma, model
from tb_lib import RATE_HALF_MASK, make_ctx

RATE_HALF = dict(mask=RATE_HALF_MASK[0], mask_len=RATE_HALF_MASK[1])


def window_counts(n, build_windows):
    """W_job values whose window fits a bank at this N."""
    depth = model.job.N_MAX // build_windows
    return [windows for windows in range(1, build_windows + 1)
            if 4 * -(-n // (4 * windows)) <= depth]


def random_gw_ctx(tb, n, iterations, windows=None, **fields):
    rng = tb.rng
    mask, mask_len = tb_lib.random_mask(rng)
    windows = windows or rng.choice(window_counts(n, tb.windows) or [tb.windows])
    ctx = make_ctx(n, 0, rng, windows=windows, mask=mask, mask_len=mask_len,
                   iterations=iterations, scale=rng.randint(1, 16), log_map=rng.randint(0, 1),
                   crc_mode=rng.randint(0, 2), early_stop=rng.randint(0, 1))
    ctx.update(fields)
    return ctx


def contended(setup):
    return setup.win_eff * setup.win_len != setup.n


def random_length(rng, count):
    """Input length: K mostly, sometimes short, long or zero."""
    draw = rng.random()
    if draw < 0.7 or count == 0:
        return count
    if draw < 0.8:
        return rng.randrange(0, count)
    if draw < 0.9:
        return count + rng.randint(1, 300)
    return 0


def spread_lengths(rng, count, top=256):
    """Lengths that cycle through every N mod 7 residue."""
    lengths = []
    for index in range(count):
        residue = index % 6 + 1
        lengths.append(rng.choice([n for n in range(16, top + 1, 4) if n % 7 == residue]))
    return lengths


async def start(tb, ring_size, busy=0.2, latency=(2, 40)):
    """Reset, random memory latency and stalls on every channel, ring programmed and enabled."""
    await tb.start()
    tb.mem.set_read_latency(low=latency[0], high=latency[1])
    tb.mem.set_write_latency(low=latency[0], high=latency[1] // 2)
    tb.mem.set_stalls(busy)
    await tb.setup_ring(ring_size)


@cocotb.test()
async def first_jobs(dut):
    """A decoded job, a rejected one and an all-punctured one through a fresh ring."""
    tb = GwTb(dut, seed=2100, watchdog_cycles=60_000)
    await tb.start()
    await tb.setup_ring(4)
    rng = tb.rng
    jobs = [tb.make_job(make_ctx(48, 0, rng, iterations=2, **RATE_HALF), "noisy"),
            tb.make_job(make_ctx(56, 0, rng), "random", length=100, post=False,
                        note="rejected"),
            tb.make_job(make_ctx(32, 0, rng, windows=2, mask=0, mask_len=5), None)]
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.check()


@cocotb.test()
async def random_jobs(dut):
    """Random legal jobs over the whole parameter range, bit-exact against the model."""
    tb = GwTb(dut, seed=2101, watchdog_cycles=900_000)
    await start(tb, 16)
    rng = tb.rng

    contexts = []
    for n in spread_lengths(rng, 30):
        # bound the work per job so the set stays quick
        iterations = rng.randint(1, 16 if n <= 64 else 4)
        contexts.append(random_gw_ctx(tb, n, iterations))
    contexts += [
        random_gw_ctx(tb, 16, 16, windows=1, mask=0x3F, mask_len=6),
        random_gw_ctx(tb, 4096, 1, windows=tb.windows, crc_mode=2),
        random_gw_ctx(tb, 2036, 1, windows=tb.windows, **RATE_HALF),
        random_gw_ctx(tb, 1200, 2, windows=min(5, tb.windows), log_map=0),
        random_gw_ctx(tb, 424, 3, windows=min(8, tb.windows), **RATE_HALF),
        random_gw_ctx(tb, 300, 6, windows=min(3, tb.windows), scale=12, crc_mode=1,
                      early_stop=1, **RATE_HALF),
        random_gw_ctx(tb, 92, 3, windows=2, mask=1, mask_len=1, scale=1, log_map=0),
        random_gw_ctx(tb, 200, 2, windows=min(4, tb.windows), mask=0xFFFFFFFF, mask_len=32,
                      scale=16),
        random_gw_ctx(tb, 64, 2, windows=tb.windows, mask=0, mask_len=17),
    ]

    jobs = []
    for ctx in contexts:
        setup = model.job_setup(ctx, tb.build)
        assert setup.legal, f"illegal context drawn: {tb_lib.describe_ctx(ctx)}"
        kind = "random" if rng.random() < 0.2 else "saturated" if rng.random() < 0.1 else "noisy"
        sigma = 0.7 if ctx["early_stop"] else None
        job = tb.make_job(ctx, kind, length=random_length(rng, setup.soft_count),
                          post=rng.random() < 0.8, sigma=sigma,
                          note=f"W_job {ctx['windows']}, W_eff {setup.win_eff}"
                          + (", contended" if contended(setup) else ""))
        jobs.append(job)

    await tb.run_jobs(jobs, batch=5)
    await tb.drain()
    tb.check()
    check_reached(tb)
    posted = sum(1 for job in tb.jobs if job.desc.post)
    count = await tb.read(gw_lib.CNT_JOBS)
    assert count == posted, f"CNT_JOBS {count}, expected {posted} (jobs with POST)"


def check_reached(tb):
    """The random set must reach the corners it is meant to span."""
    setups = [model.job_setup(dict(job.ctx, reencode=0), tb.build) for job in tb.jobs]
    contexts = [setup.ctx for setup in setups]
    fields = [model.unpack_status(job.status) for job in tb.jobs]
    reached = {
        "every N mod 7 residue": {ctx["n"] % 7 for ctx in contexts} == set(range(1, 7)),
        "N = 16 and N = 4096": {16, 4096} <= {ctx["n"] for ctx in contexts},
        "W_job 1 and W": {1, tb.windows} <= {ctx["windows"] for ctx in contexts},
        "contended and contention-free": {contended(setup) for setup in setups} == {0, 1},
        "mask lengths 1 and 32": {1, 32} <= {ctx["mask_len"] for ctx in contexts},
        "an all-punctured job": any(setup.soft_count == 0 for setup in setups),
        "both algorithms": {ctx["log_map"] for ctx in contexts} == {0, 1},
        "1 and 16 iterations": {1, 16} <= {ctx["iterations"] for ctx in contexts},
        "every CRC mode": {ctx["crc_mode"] for ctx in contexts} == {0, 1, 2},
        "early stop on and off": {ctx["early_stop"] for ctx in contexts} == {0, 1},
        "a job stopped early": any(field["early_stop"] for field in fields),
        "a CRC pass and a CRC fail": {field["crc_pass"] for field, ctx in zip(fields, contexts)
                                      if ctx["crc_mode"]} == {0, 1},
        "INPUT_SHORT and INPUT_LONG": any(field["input_short"] for field in fields)
        and any(field["input_long"] for field in fields),
        "POST set and clear": {job.desc.post for job in tb.jobs} == {True, False},
    }
    missed = [name for name, hit in reached.items() if not hit]
    assert not missed, f"job set misses: {', '.join(missed)}"


async def check_counters(tb):
    """CNT_JOBS and CNT_EARLY count the statuses posted in the FIFO."""
    fields = [model.unpack_status(job.status) for job in tb.jobs if job.desc.post]
    jobs = await tb.read(gw_lib.CNT_JOBS)
    early = await tb.read(gw_lib.CNT_EARLY)
    posted = len(fields)
    expected = sum(field["early_stop"] for field in fields)
    assert (jobs, early) == (posted, expected), (
        f"CNT_JOBS {jobs} and CNT_EARLY {early}, expected {posted} (jobs with POST) and "
        f"{expected} (posted jobs stopped early)")


@cocotb.test()
async def counters(dut):
    """Jobs that stop early count in CNT_EARLY only when their descriptor posts."""
    tb = GwTb(dut, seed=2106, watchdog_cycles=60_000)
    await start(tb, 8, busy=0.1)
    jobs = [tb.make_job(make_ctx(48, 0, tb.rng, iterations=4, early_stop=1,
                                 windows=min(4, tb.windows), **RATE_HALF), "saturated", post=post)
            for post in (True, False, True, False)]
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.check()
    assert all(model.unpack_status(job.status)["early_stop"] for job in jobs), (
        "a clean job did not stop early")
    await check_counters(tb)


SWITCHED = ("n", "mask", "mask_len", "log_map")


@cocotb.test()
async def back_to_back(dut):
    """A two-entry ring refilled as it frees, every job switching N, mask and algorithm."""
    tb = GwTb(dut, seed=2102, watchdog_cycles=400_000)
    await start(tb, 2, busy=0.3)
    rng = tb.rng

    jobs = []
    previous = None
    for index in range(18):
        if index % 5 == 3:
            # rejected: N a multiple of the code period, P0 not coprime, or too long a window
            ctx = rng.choice([make_ctx(56, 0, rng), make_ctx(48, 0, rng, p0=4),
                              make_ctx(2048, 0, rng, windows=7)])
            jobs.append(tb.make_job(ctx, "random", length=rng.randint(0, 600), note="rejected"))
            continue
        while True:
            n = rng.choice([n for n in range(16, 201, 4) if n % 7])
            log_map = 1 - previous["log_map"] if previous else 0
            ctx = random_gw_ctx(tb, n, rng.randint(1, 4), log_map=log_map)
            if previous is None or all(ctx[key] != previous[key] for key in SWITCHED):
                break
        previous = ctx
        jobs.append(tb.make_job(ctx, "noisy", post=rng.random() < 0.7))

    await tb.run_jobs(jobs, batch=1)
    await tb.drain()
    tb.check()
    rejected = [model.unpack_status(job.status)["config_error"] for job in tb.jobs]
    assert sum(rejected) >= 3, f"only {sum(rejected)} rejected jobs in the set"


@cocotb.test()
async def ring_wrap_256(dut):
    """A 256-entry ring passes its end: mostly rejected descriptors with small jobs among them."""
    tb = GwTb(dut, seed=2103, watchdog_cycles=400_000)
    await start(tb, 256, busy=0.1, latency=(2, 12))
    rng = tb.rng

    small = [random_gw_ctx(tb, n, 1, windows=rng.randint(1, 4)) for n in (16, 20, 24, 32)]
    jobs = []
    for index in range(300):
        if index % 10 == 0:
            ctx = small[index // 10 % len(small)]
            jobs.append(tb.make_job(ctx, "noisy", post=rng.random() < 0.5))
        else:
            ctx = make_ctx(16, 0, rng, iterations=rng.choice([0, 17]))
            jobs.append(tb.make_job(ctx, None, length=0, post=rng.random() < 0.3,
                                    note="rejected"))
    await tb.run_jobs(jobs[:200], batch=200)
    await tb.run_jobs(jobs[200:], batch=40)
    await tb.drain()
    tb.check()
    tail = await tb.ring_tail()
    assert tail == 300 % 256, f"RING_TAIL {tail}, expected {300 % 256}"


@cocotb.test()
async def ring_refill(dut):
    """Software refills an eight-entry ring in random batches while the DMA works on it."""
    tb = GwTb(dut, seed=2104, watchdog_cycles=400_000)
    await start(tb, 8, busy=0.2)
    rng = tb.rng

    jobs = [tb.make_job(random_gw_ctx(tb, rng.choice([n for n in range(16, 161, 4) if n % 7]),
                                      rng.randint(1, 3)), "noisy") for _ in range(24)]
    tails = []
    position = 0
    while position < len(jobs):
        count = rng.randint(1, 5)
        await tb.submit(jobs[position:position + count])
        position += count
        await tb.cycles(rng.randint(0, 400))
        tails.append(await tb.ring_tail())
    await tb.wait_status_writes(len(jobs))
    await tb.drain()
    tb.check()
    assert len(set(tails)) > 3, f"RING_TAIL never seen moving: {tails}"


async def abort_in_decode(tb, prefix, dropped, after, kept=()):
    """Submit prefix, a long job and dropped (eight in all), abort once the long job decodes.

    Every descriptor is fetched before the abort, so the long job and the dropped ones must
    post ABORTED in push order, between the statuses of prefix and those of after.
    """
    decoding = tb.make_job(random_gw_ctx(tb, 2048, 6, windows=tb.windows, early_stop=0,
                                         **RATE_HALF), "noisy", note="decoding at the abort")
    first = [*prefix, decoding, *dropped]
    assert len(first) <= dma.SLOTS
    await tb.submit(first)

    await tb.wait_state(lambda fields: fields["decoding"], what="decoding")
    halves = sum(job.n * 2 * job.ctx["iterations"] for job in prefix
                 if model.job_setup(job.ctx, tb.build).legal)
    while len(tb.obs.events) < halves + 3 * decoding.n:
        await tb.cycles(64)
    assert await tb.ring_tail() == tb.ring.head, "descriptors not all fetched before the abort"
    assert (await tb.state())["decoding"], "long job no longer decoding at the abort"
    await tb.abort()

    await tb.submit(after)
    await tb.drain()
    aborted = [position for position, job in enumerate(tb.jobs)
               if job in (decoding, *dropped) and job not in kept]
    tb.fill(aborted=aborted)
    tb.check(exchange=False)
    words = [tb.read_status(job) for job in tb.jobs]
    order = [model.unpack_status(word)["seq"] for word in words]
    assert order == list(range(len(tb.jobs))), (
        f"statuses out of push order: {[gw_lib.describe_status(word) for word in words]}")


@cocotb.test()
async def status_order(dut):
    """R10: rejected and aborted jobs post in push order around a job decoding at the abort."""
    tb = GwTb(dut, seed=2105, watchdog_cycles=400_000)
    await start(tb, 16, busy=0.2)
    rng = tb.rng

    # The loaded job, the one waiting for an input buffer and the one held in setup come
    # first, so that the rejected descriptors are still in the context queue at the abort.
    prefix = [tb.make_job(random_gw_ctx(tb, 40, 2), "noisy"),
              tb.make_job(make_ctx(49, 0, rng, p0=1, p1=0, p2=0, p3=0), "random", length=300,
                          note="rejected")]
    dropped = [tb.make_job(random_gw_ctx(tb, 100, 2), "noisy"),
               tb.make_job(random_gw_ctx(tb, 60, 2), "noisy"),
               tb.make_job(random_gw_ctx(tb, 36, 1), "noisy"),
               tb.make_job(make_ctx(48, 0, rng, p0=6), None, length=0, note="rejected"),
               tb.make_job(make_ctx(4000, 0, rng, windows=tb.windows - 1), None, length=0,
                           note="rejected")]
    after = [tb.make_job(random_gw_ctx(tb, 44, 2), "noisy"),
             tb.make_job(make_ctx(52, 0, rng, p0=8), None, length=0, note="rejected"),
             tb.make_job(random_gw_ctx(tb, 80, 3), "noisy", post=False)]
    await abort_in_decode(tb, prefix, dropped, after)


@cocotb.test()
async def abort_rejected_in_setup(dut):
    """A job that setup has already rejected keeps CONFIG_ERROR through an abort."""
    tb = GwTb(dut, seed=2107, watchdog_cycles=200_000)
    await start(tb, 16, busy=0.1)
    rng = tb.rng
    rejected = tb.make_job(make_ctx(48, 0, rng, p0=6), None, length=0, note="rejected")
    dropped = [tb.make_job(random_gw_ctx(tb, 100, 2), "noisy"),
               tb.make_job(random_gw_ctx(tb, 60, 2), "noisy"),
               rejected,
               tb.make_job(random_gw_ctx(tb, 36, 1), "noisy")]
    after = [tb.make_job(random_gw_ctx(tb, 44, 2), "noisy")]
    await abort_in_decode(tb, [], dropped, after, kept=(rejected,))


# PYTEST

def test_first_jobs():
    gw_lib.run_gw("test_gw_jobs", "first_jobs")


def test_random_jobs():
    gw_lib.run_gw("test_gw_jobs", "random_jobs")


def test_back_to_back():
    gw_lib.run_gw("test_gw_jobs", "back_to_back")


def test_ring_wrap_256():
    gw_lib.run_gw("test_gw_jobs", "ring_wrap_256")


def test_ring_refill():
    gw_lib.run_gw("test_gw_jobs", "ring_refill")


def test_status_order():
    gw_lib.run_gw("test_gw_jobs", "status_order")


def test_counters():
    gw_lib.run_gw("test_gw_jobs", "counters")


def test_abort_rejected_in_setup():
    gw_lib.run_gw("test_gw_jobs", "abort_rejected_in_setup")
