import cocotb
from cocotb.triggers import RisingEdge

import gw_lib
from gw_lib import (ARID_DESC, ARID_INPUT, AWID_OUTPUT, BUILD, CNT_DISCARDED, CNT_JOBS,
                    CNT_REFUSED, CTRL, CTRL_ABORT, CTRL_QUIESCE, CTRL_RING_ENABLE, CTX_PUSH,
                    DESC_ERROR, ID, ID_VALUE, IRQ_BURST_DISCARDED, IRQ_ENABLE, IRQ_PUSH_REFUSED,
                    IRQ_STATUS, IRQ_STATUS_READY, RING_BASE_HI, RING_BASE_LO, RING_HEAD, RING_SIZE,
                    RING_TAIL, STAT_POP, GwScoreboard, GwTb, cycles_now, dma, model)
from tb_lib import CTX_REGS, make_ctx
from test_gw_errors import (RATE_HALF, busy_memory, check_idle_reads, check_port_settled,
                            check_read_limits, check_status_order, describe_offer,
                            input_beats_read, input_range, offer_mark, output_range,
                            select_offers, small_ctx, soft_count)

COUNTERS = (CNT_JOBS, CNT_REFUSED, CNT_DISCARDED)


def traffic_jobs(tb, count, low=200, high=600):
    """Jobs whose input and output take many beats but decode quickly."""
    jobs = []
    for _ in range(count):
        n = tb.rng.choice([m for m in range(low, high, 4) if m % 7])
        ctx = make_ctx(n, 0, tb.rng, windows=tb.windows, iterations=1, **RATE_HALF)
        jobs.append(tb.make_job(ctx))
    return jobs


def check_dropped_reads(tb, jobs, dropped, loaded=()):
    """Input reads in push order: exact for every job, a prefix for the job cut by an abort.

    Jobs in loaded were dropped after their whole input had been read.
    """
    beats = [beat for beat in tb.mem.r_log[tb.since["r"]:] if beat.id == ARID_INPUT]
    position = 0
    for job in jobs:
        wanted = job.expect.read_beats
        if job in dropped or job in loaded:
            wanted = dma.beat_span(job.desc.in_addr,
                                   min(job.desc.in_len, soft_count(tb, job.ctx)))
        got = []
        while position < len(beats) and len(got) < len(wanted) \
                and beats[position].addr == wanted[len(got)]:
            got.append(beats[position].addr)
            position += 1
        if job in dropped:
            assert len(got) < len(wanted), (
                f"seed {tb.seed}: job seq {job.seq} read its whole input before the abort")
            continue
        assert len(got) == len(wanted), (
            f"seed {tb.seed}: job seq {job.seq} ({job.note}): {len(got)} of {len(wanted)} input "
            f"beats in order, next read at "
            + (f"{beats[position].addr:#x}" if position < len(beats) else "none"))
    assert position == len(beats), (
        f"seed {tb.seed}: {len(beats) - position} input beats past the last job's, first at "
        f"{beats[position].addr:#x}")


async def check_cleared(tb):
    fields = await tb.state()
    assert fields == {"queue": 0, "status": 0, "loading": 0, "decoding": 0, "output": 0,
                      "ring_enabled": 0, "dma_idle": 1}, f"STATE after reset: {fields}"
    for addr in (IRQ_ENABLE, IRQ_STATUS, *COUNTERS):
        value = await tb.read(addr)
        assert value == 0, f"register {addr:#05x} reads {value:#x} after reset"
    await tb.read(STAT_POP, expect_error=True)


async def wait_cycles_until(tb, predicate, limit, what):
    start = cycles_now()
    while not predicate():
        assert cycles_now() - start <= limit, (
            f"seed {tb.seed}: {what} not reached in {limit} cycles")
        await RisingEdge(tb.dut.clk_i)


# RING REGISTERS

@cocotb.test()
async def ring_registers(dut):
    """RING_SIZE legality and refusal while enabled, index reset, RING_HEAD modulo, CTX_PUSH."""
    tb = GwTb(dut, seed=2101, watchdog_cycles=150_000)
    await tb.start(poll=False)
    busy_memory(tb)
    fields = await tb.state()
    assert fields["dma_idle"] and not fields["ring_enabled"], f"STATE at rest: {fields}"

    # RING_SIZE takes powers of two from 2 to 256 only
    for shift in range(1, 9):
        await tb.write(RING_SIZE, 1 << shift)
        assert await tb.read(RING_SIZE) == 1 << shift
    for value in (0, 1, 3, 6, 96, 255, 257, 384, 512, 1 << 16, 0x80000002, 0xFFFFFFFF):
        await tb.write(RING_SIZE, value, expect_error=True)
        size = await tb.read(RING_SIZE)
        assert size == 256, f"refused RING_SIZE write of {value:#x} left {size}"

    await tb.write(RING_BASE_LO, 0xFFFFFFFF)
    assert await tb.read(RING_BASE_LO) == 0xFFFFFFC0
    await tb.write(RING_BASE_HI, 0xA5A5A5A5)
    assert await tb.read(RING_BASE_HI) == 0xA5A5A5A5

    # RING_HEAD keeps the bits below log2(RING_SIZE), an accepted RING_SIZE write zeroes it
    await tb.write(RING_SIZE, 8)
    for written in (5, 13, 0xFFFFFFFF, 0x100):
        await tb.write(RING_HEAD, written)
        head = await tb.read(RING_HEAD)
        assert head == written & 7, f"RING_HEAD write of {written:#x} reads {head}"
    await tb.write(RING_SIZE, 16)
    assert await tb.read(RING_HEAD) == 0, "RING_SIZE write left RING_HEAD"
    await tb.write(RING_HEAD, 9)
    await tb.write(RING_SIZE, 12, expect_error=True)
    assert await tb.read(RING_HEAD) == 9, "refused RING_SIZE write changed RING_HEAD"
    await tb.write(RING_HEAD, 0)

    # read-only indices
    for addr in (RING_TAIL, DESC_ERROR):
        await tb.write(addr, 0x3)
        value = await tb.read(addr)
        assert value == 0, f"read-only register {addr:#05x} reads {value:#x} after a write"

    # CTX_PUSH is refused in the gateway; the context registers keep their values
    regs = model.ctx_to_regs(dict(small_ctx(tb), tag=0x5A))
    for name, word in regs.items():
        await tb.write(CTX_REGS[name], word)
    await tb.write(CTX_PUSH, 0, expect_error=True)
    assert await tb.read(CNT_REFUSED) == 1
    assert (await tb.read(IRQ_STATUS)) & IRQ_PUSH_REFUSED, "PUSH_REFUSED not flagged"
    for name, word in regs.items():
        value = await tb.read(CTX_REGS[name])
        assert value == word, f"{name} reads {value:#x} after a refused push, wrote {word:#x}"
    assert (await tb.state())["queue"] == 0, "refused push reached the context queue"

    # an enabled empty ring fetches nothing
    tb.start_polling()
    since = offer_mark(tb)
    ring = await tb.setup_ring(16)
    await tb.cycles(300)
    assert not select_offers(tb, "ar", since), "AXI read with an empty ring"
    assert not select_offers(tb, "aw", since), "AXI write with an empty ring"
    for addr, value in ((RING_SIZE, 8), (RING_BASE_LO, 0x1000), (RING_BASE_HI, 0x1)):
        before = await tb.read(addr)
        await tb.write(addr, value, expect_error=True)
        assert await tb.read(addr) == before, f"{addr:#05x} written while the ring is enabled"

    # head written with bits above the ring size; a valid decoy sits past the head
    jobs = [tb.make_job(small_ctx(tb)) for _ in range(5)]
    for job in jobs:
        tb.write_descriptor(job, tb.ring.head)
        tb.ring.advance_head()
        job.seq = tb.seq
        tb.seq += 1
        tb.jobs.append(job)
    decoy = tb.make_job(small_ctx(tb))
    tb.mem.write(ring.entry_addr(5), decoy.desc.pack(tb.rng))
    await tb.write(RING_HEAD, 16 + 5)
    assert await tb.read(RING_HEAD) == 5
    await tb.drain()
    await tb.cycles(300)
    assert await tb.read(RING_TAIL) == 5
    tb.fill()
    tb.check()

    # while enabled even a legal RING_SIZE write is refused and the indices stay
    await tb.write(RING_SIZE, 16, expect_error=True)
    assert (await tb.read(RING_HEAD), await tb.read(RING_TAIL)) == (5, 5)

    # an abort with bit 1 clear turns the ring off and, while idle, does nothing else
    await tb.write(CTRL, CTRL_ABORT)
    tb.ring_enable = False
    await tb.cycles(200)
    assert not (await tb.state())["ring_enabled"], "CTRL write with bit 1 clear left the ring on"
    assert await tb.read(CNT_JOBS) == 5 and not tb.statuses[5:], "abort while idle posted a status"

    # disabled, RING_SIZE zeroes both indices and the DMA starts again at entry 0
    await tb.write(RING_SIZE, 4)
    assert (await tb.read(RING_HEAD), await tb.read(RING_TAIL)) == (0, 0)
    tb.forget()
    tb.ring = dma.Ring(4, ring.base)
    await tb.ctrl(enable=True)
    more = [tb.make_job(small_ctx(tb)) for _ in range(6)]
    await tb.run_jobs(more)
    await tb.drain()
    tb.fill()
    tb.check()
    assert [job.index for job in more] == [0, 1, 2, 3, 0, 1]
    assert await tb.read(CNT_JOBS) == 11


@cocotb.test()
async def ring_enable_unsized(dut):
    """RING_ENABLE with RING_SIZE still zero fetches nothing, then a sized ring runs a job."""
    tb = GwTb(dut, seed=2107, watchdog_cycles=150_000)
    await tb.start()
    busy_memory(tb)
    since = offer_mark(tb)

    # legal descriptors wait at the entries a fetch would read
    base = 0x0000123456789000
    decoys = dma.Ring(4, base)
    for index in range(3):
        decoy = tb.make_job(small_ctx(tb))
        tb.mem.write(decoys.entry_addr(index), decoy.desc.pack(tb.rng))
    await tb.write(RING_BASE_LO, base & 0xFFFFFFFF)
    await tb.write(RING_BASE_HI, base >> 32)
    await tb.write(RING_HEAD, 3)
    assert await tb.read(RING_SIZE) == 0, "RING_SIZE after reset"
    assert await tb.read(RING_HEAD) == 3, "RING_HEAD with no ring size"
    await tb.ctrl(enable=True)
    assert (await tb.state())["ring_enabled"], "RING_ENABLE not set"

    await tb.cycles(4000)
    ar = select_offers(tb, "ar", since)
    assert not ar, f"descriptor read with RING_SIZE zero at {ar[0].addr:#x}"
    assert not select_offers(tb, "aw", since), "AXI write with RING_SIZE zero"
    assert await tb.read(RING_TAIL) == 0, "RING_TAIL moved with RING_SIZE zero"
    fields = await tb.state()
    assert fields["queue"] == 0 and fields["dma_idle"], f"STATE with RING_SIZE zero: {fields}"
    assert await tb.read(CNT_JOBS) == 0, "job counted with RING_SIZE zero"
    await tb.pop_statuses()
    assert not tb.statuses, "status posted with RING_SIZE zero"

    # a legal size, written with the ring disabled, zeroes both indices
    await tb.setup_ring(4, base=base)
    assert (await tb.read(RING_HEAD), await tb.read(RING_TAIL)) == (0, 0)
    job = tb.make_job(small_ctx(tb))
    await tb.run_jobs([job])
    await tb.drain()
    tb.fill()
    tb.check()
    assert job.index == 0 and await tb.read(RING_TAIL) == 1
    assert await tb.read(CNT_JOBS) == 1


# S2 AND DESCRIPTOR FIELDS

@cocotb.test()
async def s2_rejected_descriptor(dut):
    """Rejected and K = 0 descriptors with full-length inputs never read, no hang behind them."""
    tb = GwTb(dut, seed=2202, watchdog_cycles=300_000)
    await tb.start()
    busy_memory(tb)
    offers_since = offer_mark(tb)
    await tb.setup_ring(16)

    def rejected(ctx, note, length=None):
        full = model.soft_count(ctx["n"], ctx["mask"], ctx["mask_len"])
        job = tb.make_job(ctx, "random", length=full if length is None else length, note=note)
        assert not model.job_setup(dict(ctx, reencode=0), tb.build).legal, note
        return job

    rng = tb.rng
    over = rejected(make_ctx(4100, 0, rng, p0=1, p1=0, p2=0, p3=0), "N over 4,096")
    even = rejected(make_ctx(400, 0, rng, p0=2, p1=0, p2=0, p3=0), "P0 shares a factor with N")
    wide = rejected(make_ctx(400, 0, rng, windows=17), "17 windows")
    zero_iterations = rejected(make_ctx(96, 0, rng, iterations=0), "no iterations", length=0xFFFF)
    past_bank = 4 * (model.job.N_MAX // tb.windows // 4 + 1)
    one_window = rejected(make_ctx(past_bank, 0, rng, windows=1), "window past the bank",
                          length=0xFFFF)
    empty = tb.make_job(make_ctx(64, 0, rng, mask=0, mask_len=6), "random", length=4096,
                        note="K = 0")
    assert soft_count(tb, empty.ctx) == 0 and model.job_setup(empty.ctx, tb.build).legal

    good = [tb.make_job(small_ctx(tb), note="good") for _ in range(6)]
    big = tb.make_job(make_ctx(1196, 0, rng, windows=tb.windows, iterations=2, **RATE_HALF),
                       note="good")
    jobs = [good[0], over, good[1], even, wide, zero_iterations, one_window, big, empty,
            *good[2:]]
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.fill()
    tb.check()

    for job in (over, even, wide, zero_iterations, one_window, empty):
        low, high = input_range(job)
        read = select_offers(tb, "ar", offers_since, ids=(ARID_INPUT,), low=low, high=high)
        assert not read, (f"seed {tb.seed}: input of the {job.note} job read: "
                          f"{describe_offer(read[0])}")
    for job in (over, even, wide, zero_iterations, one_window):
        assert model.unpack_status(job.status)["config_error"]
    check_status_order(tb, offers_since, jobs)
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)


@cocotb.test()
async def desc_lengths(dut):
    """Zero, odd, short and long input lengths; bytes past the length and past K never used."""
    tb = GwTb(dut, seed=2303, watchdog_cycles=300_000)
    await tb.start()
    busy_memory(tb)
    await tb.setup_ring(32)

    jobs = []
    for shape in range(4):
        ctx = small_ctx(tb, n=[100, 52, 164, 36][shape])
        count = soft_count(tb, ctx)
        lengths = sorted({0, 1, 15, 17, count - 7, count - 1, count, count + 1, count + 33,
                          0xFFFF} if shape == 0 else {count - 1 - 2 * shape, count + 2 * shape + 1})
        for index, length in enumerate(lengths):
            if length < 0:
                continue
            job = tb.make_job(dict(ctx, scale=16 - index), length=length,
                              note=f"length {length} for K = {count}")
            # garbage after the last byte in the same beat must not reach the job
            tail = -length % dma.BEAT_BYTES
            if tail and length < count:
                junk = bytes(tb.rng.randrange(1, 256) for _ in range(tail))
                tb.mem.write(dma.beat_base(job.desc.in_addr) + length, junk)
            jobs.append(job)
    tb.rng.shuffle(jobs)
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.fill()
    tb.check()

    flags = {(model.unpack_status(job.status)["input_short"],
              model.unpack_status(job.status)["input_long"]) for job in jobs}
    assert flags >= {(1, 0), (0, 1), (0, 0)}, f"length cases reach only {flags}"


@cocotb.test()
async def post_clear(dut):
    """A status without POST goes to memory only: no FIFO word, no STATUS_READY, no count."""
    tb = GwTb(dut, seed=2404, watchdog_cycles=200_000)
    await tb.start(poll=False)
    busy_memory(tb)
    await tb.setup_ring(16)

    quiet = [tb.make_job(small_ctx(tb), post=False) for _ in range(4)]
    await tb.run_jobs(quiet)
    await tb.cycles(200)
    fields = await tb.state()
    assert fields["status"] == 0, f"status FIFO holds {fields['status']} words without POST"
    assert not (await tb.read(IRQ_STATUS)) & IRQ_STATUS_READY, "STATUS_READY without POST"
    assert await tb.read(CNT_JOBS) == 0, "CNT_JOBS counts statuses that were not posted"

    mixed = [tb.make_job(small_ctx(tb), post=bool(index % 2)) for index in range(8)]
    await tb.run_jobs(mixed)
    await tb.cycles(200)
    assert (await tb.state())["status"] == 4
    assert await tb.read(CNT_JOBS) == 4
    await tb.pop_statuses()
    tb.fill()
    tb.check()
    assert len(tb.statuses) == 4


@cocotb.test()
async def status_fifo_full(dut):
    """Nobody pops: a job waits to post with its slot taken, and fetches stop at eight slots."""
    tb = GwTb(dut, seed=2909, watchdog_cycles=200_000)
    await tb.start(poll=False)
    busy_memory(tb)
    offers_since = offer_mark(tb)
    await tb.setup_ring(32)
    jobs = [tb.make_job(small_ctx(tb, n=tb.rng.choice((16, 20, 24, 32, 36, 40)), iterations=1))
            for _ in range(30)]
    await tb.submit(jobs)
    await tb.wait_state(lambda fields: fields["status"] == 16, limit=100_000,
                        what="status FIFO full")
    await tb.cycles(1500)
    assert (await tb.state())["status"] == 16
    tail = await tb.read(RING_TAIL)
    assert tail == 24, f"seed {tb.seed}: RING_TAIL {tail} with 16 posted and 8 slots held"
    assert await tb.read(CNT_JOBS) == 16
    written = tb.status_writes()
    assert 17 <= written <= 24, f"seed {tb.seed}: {written} status writes with the FIFO full"

    tb.start_polling()
    await tb.drain()
    tb.fill()
    tb.check()
    assert await tb.read(CNT_JOBS) == 30
    check_status_order(tb, offers_since, jobs)
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)


# S5: QUIESCE BEFORE RESET

async def wait_traffic_in_flight(tb, limit=40_000):
    """Wait for an edge with read beats owed and a write burst partly sent."""
    await wait_cycles_until(tb, lambda: partial_write(tb, tb.since, None), limit,
                            "reads owed with a write burst partly sent")
    return tb.mem.owed()


def partial_write(tb, since, offers_since):
    owed = tb.mem.owed()
    w_log = tb.mem.w_log
    return owed["r_beats"] and owed["w_beats"] and len(w_log) > since["w"] \
        and not w_log[-1].last


def addresses_waiting(tb, since, offers_since):
    dut = tb.dut
    return all(int(getattr(dut, f"axi_{channel}valid").value)
               and not int(getattr(dut, f"axi_{channel}ready").value) for channel in ("ar", "aw"))


def last_descriptor_read(tb, since):
    reads = [beat for beat in tb.mem.ar_log[since["ar"]:] if beat.id == ARID_DESC]
    return reads[-1] if reads else None


def descriptor_in_flight(tb, since, offers_since):
    """A descriptor read taken in the last few cycles, so that its beats are still to come."""
    last = last_descriptor_read(tb, since)
    return last is not None and tb.status_writes() >= 1 and cycles_now() - last.cycle < 8


def taken_after(tb, since, offers_since, channel, cycle):
    """Addresses presented up to cycle and handed over after it."""
    offers = getattr(tb.mem, f"{channel}_offers")[offers_since[channel]:]
    taken = getattr(tb.mem, f"{channel}_log")[since[channel]:]
    return [(offer, beat) for offer, beat in zip(offers, taken)
            if offer.cycle <= cycle < beat.cycle]


# name, trigger, AR and AW held not ready from the first status until QUIESCE
QUIESCE_ROUNDS = (
    ("reads owed and a write burst partly sent", partial_write, False),
    ("read and write addresses waiting for their handshake", addresses_waiting, True),
    ("a descriptor read in flight", descriptor_in_flight, False),
)


async def quiesce_round(tb, name, trigger, hold):
    """Traffic, QUIESCE at the trigger, DMA_IDLE, checks, reset. Returns the jobs' buffers."""
    busy_memory(tb, read=(20, 60), write=(10, 40))
    tb.mem.set_stalls(0.75, channels=("w",))
    since = dict(tb.since)
    offers_since = offer_mark(tb)
    await tb.setup_ring(16)
    jobs = traffic_jobs(tb, 14)
    await tb.submit(jobs)
    await tb.wait_status_writes(1, limit=60_000)
    if hold:
        for channel in ("ar", "aw"):
            tb.mem.set_stalls(0, channels=(channel,))
            getattr(tb.mem, channel).pause = True
        await tb.cycles(2)
    await wait_cycles_until(tb, lambda: trigger(tb, since, offers_since), 40_000, name)

    owed = tb.mem.owed()
    record = await tb.write(CTRL, CTRL_QUIESCE | CTRL_RING_ENABLE)
    quiesced = record.cycle
    if hold:
        await tb.cycles(4)
        tb.mem.set_stalls(0.3, channels=("ar", "aw"))
    await tb.wait_dma_idle(limit=20_000)
    tb.log.info("QUIESCE with %s at cycle %d, %s owed, DMA idle after %d cycles", name,
                quiesced, owed, cycles_now() - quiesced)

    # no new address from the cycle after the write, and every owed beat completed
    for channel in ("ar", "aw"):
        late = select_offers(tb, channel, offers_since, first_cycle=quiesced + 2)
        assert not late, (f"seed {tb.seed}, {name}: {channel.upper()} issued after QUIESCE at "
                          f"cycle {quiesced}: {describe_offer(late[0])}")
        shown = len(getattr(tb.mem, f"{channel}_offers")) - offers_since[channel]
        taken = len(getattr(tb.mem, f"{channel}_log")) - since[channel]
        assert shown == taken, f"{name}: {shown} {channel.upper()} addresses shown, {taken} taken"
    check_port_settled(tb, since)
    busy_reads = check_idle_reads(tb, since, offers_since, quiesced)
    assert busy_reads, f"{name}: DMA_IDLE never read clear although beats were owed at QUIESCE"

    # the case the round is named for did happen
    if hold:
        held = [taken_after(tb, since, offers_since, channel, quiesced + 1)
                for channel in ("ar", "aw")]
        assert all(held), f"{name}: no AR and AW address waited over QUIESCE: {held}"
    if trigger is descriptor_in_flight:
        last = last_descriptor_read(tb, since)
        ends = [beat.cycle for beat in tb.mem.r_log[since["r"]:] if beat.burst is last]
        assert last.cycle <= quiesced < max(ends), (
            f"{name}: descriptor read at cycle {last.cycle} ended at {max(ends)}, QUIESCE at "
            f"{quiesced}")

    # QUIESCE holds until reset, whatever CTRL says, although the ring is not empty
    await tb.ctrl(enable=True)
    await tb.cycles(400)
    for channel in ("ar", "aw"):
        late = select_offers(tb, channel, offers_since, first_cycle=quiesced + 2)
        assert not late, (f"{name}: {channel.upper()} issued after QUIESCE: "
                          f"{describe_offer(late[0])}")
    assert await tb.read(RING_TAIL) != tb.ring.head, f"{name}: ring empty, nothing held back"

    await tb.reset()
    await check_cleared(tb)
    buffers = []
    for job in jobs:
        buffers += [input_range(job), output_range(job),
                    (dma.beat_base(job.desc.status_addr),
                     dma.beat_base(job.desc.status_addr) + dma.STATUS_BYTES)]
    return buffers


@cocotb.test()
async def s5_quiesce_before_reset(dut):
    """QUIESCE with reads, writes, waiting addresses or a descriptor read owed, then reset."""
    tb = GwTb(dut, seed=2505, watchdog_cycles=300_000)
    await tb.start(poll=False)
    old = []
    for name, trigger, hold in QUIESCE_ROUNDS:
        old += await quiesce_round(tb, name, trigger, hold)

    # a new ring elsewhere; nothing of the old jobs may come back
    busy_memory(tb)
    tb.start_polling()
    offers_since = offer_mark(tb)
    await tb.setup_ring(8)
    jobs = [tb.make_job(small_ctx(tb)) for _ in range(4)] + traffic_jobs(tb, 4)
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.fill()
    tb.check()
    assert [job.seq for job in jobs] == list(range(len(jobs)))
    for low, high in old:
        touched = select_offers(tb, "ar", offers_since, low=low, high=high) \
            + select_offers(tb, "aw", offers_since, low=low, high=high)
        assert not touched, (f"seed {tb.seed}: old buffer used after reset: "
                             f"{describe_offer(touched[0])}")
    check_status_order(tb, offers_since, jobs)
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)


# ABORT

@cocotb.test()
async def abort_mid_load(dut):
    """Abort while a long input loads: its reads stop, queued jobs go, ABORTED in order."""
    tb = GwTb(dut, seed=2606, watchdog_cycles=300_000)
    await tb.start()
    busy_memory(tb, read=(20, 60))
    tb.mem.set_stalls(0.6, channels=("r",))
    offers_since = offer_mark(tb)
    await tb.setup_ring(16)

    first = tb.make_job(small_ctx(tb, n=48, iterations=1), note="done before the abort")
    loading = tb.make_job(make_ctx(2000, 0, tb.rng, windows=tb.windows, iterations=2, **RATE_HALF),
                          note="loading at the abort")
    queued = [tb.make_job(small_ctx(tb), note="queued at the abort") for _ in range(2)]
    await tb.submit([first, loading, *queued])
    await tb.wait_status_writes(1, limit=60_000)
    wanted = len(dma.beat_span(loading.desc.in_addr, soft_count(tb, loading.ctx)))
    await wait_cycles_until(tb, lambda: len(input_beats_read(tb, loading)) >= wanted // 4,
                            60_000, "a quarter of the input read")
    assert await tb.read(RING_TAIL) == 4, "descriptors not all pushed before the abort"
    assert (await tb.state())["loading"], "no job loading at the abort"

    record = await tb.write(CTRL, CTRL_ABORT | CTRL_RING_ENABLE)
    aborted = record.cycle
    after = [tb.make_job(small_ctx(tb), note="after the abort") for _ in range(3)]
    after.append(tb.make_job(make_ctx(1196, 0, tb.rng, windows=tb.windows, iterations=2,
                                      **RATE_HALF),
                             note="after the abort"))
    await tb.run_jobs(after)
    await tb.drain()
    jobs = [first, loading, *queued, *after]
    tb.fill(aborted=(1, 2, 3))
    tb.check()
    check_dropped_reads(tb, jobs, [loading])

    low, high = input_range(loading)
    late = select_offers(tb, "ar", offers_since, first_cycle=aborted + 2, ids=(ARID_INPUT,),
                         low=low, high=high)
    assert not late, (f"seed {tb.seed}: input read of the dropped job after the abort at cycle "
                      f"{aborted}: {describe_offer(late[0])}")
    check_status_order(tb, offers_since, jobs)
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)
    assert await tb.read(CNT_DISCARDED) == 0, "tail of an aborted input counted as discarded"
    assert not (await tb.read(IRQ_STATUS)) & IRQ_BURST_DISCARDED


@cocotb.test()
async def abort_mid_decode(dut):
    """Abort with the output held by W backpressure, one job decoding, one loaded, one queued."""
    tb = GwTb(dut, seed=2707, watchdog_cycles=300_000)
    await tb.start()
    busy_memory(tb)
    offers_since = offer_mark(tb)
    await tb.setup_ring(16)

    held = tb.make_job(small_ctx(tb, n=64), note="output held")
    decoding = tb.make_job(make_ctx(2000, 0, tb.rng, windows=tb.windows, iterations=6, **RATE_HALF),
                           note="decoding at the abort")
    loaded = tb.make_job(make_ctx(300, 0, tb.rng, windows=min(8, tb.windows), iterations=2),
                         note="loaded")
    queued = tb.make_job(small_ctx(tb), note="queued")
    tb.mem.set_stalls(0, channels=("w",))
    tb.mem.w.pause = True
    await tb.submit([held, decoding, loaded, queued])

    # held's output is waiting, decoding is in decode, loaded has all its input
    out_low, out_high = dma.beat_base(held.desc.out_addr), dma.beat_base(held.desc.out_addr) + 16
    await wait_cycles_until(tb, lambda: select_offers(tb, "aw", offers_since, low=out_low,
                                                      high=out_high), 60_000, "held output")
    need = len(dma.beat_span(loaded.desc.in_addr, soft_count(tb, loaded.ctx)))
    await wait_cycles_until(tb, lambda: len(input_beats_read(tb, loaded)) == need, 60_000,
                            "third job loaded")
    fields = await tb.state()
    assert fields["decoding"] and await tb.read(RING_TAIL) == 4, (
        f"not set up for the abort: {fields}")

    record = await tb.write(CTRL, CTRL_ABORT | CTRL_RING_ENABLE)
    aborted = record.cycle
    await tb.cycles(300)
    late = [event for event in tb.obs.events if event[0] > aborted + 1]
    assert not late, (f"seed {tb.seed}: exchange write at cycle {late[0][0]} after the abort at "
                      f"cycle {aborted}")

    # slots of dropped jobs stay taken until their statuses are written
    after = [tb.make_job(small_ctx(tb), note="after the abort") for _ in range(8)]
    await tb.submit(after)
    await tb.cycles(600)
    assert tb.status_writes() == 0, "a status was written while the first output is held"
    tail = await tb.read(RING_TAIL)
    assert tail == 8, f"seed {tb.seed}: RING_TAIL {tail} with four slots held by dropped jobs"
    fetched = select_offers(tb, "ar", offers_since, ids=(ARID_DESC,))
    assert len(fetched) == 8, f"{len(fetched)} descriptor reads with every slot taken"

    tb.mem.w.pause = False
    tb.mem.set_stalls(0.3, channels=("w",))
    await tb.drain()
    jobs = [held, decoding, loaded, queued, *after]
    tb.fill(aborted=(1, 2, 3))
    tb.check(exchange=False)
    check_dropped_reads(tb, jobs, [], loaded=[decoding, loaded])
    check_status_order(tb, offers_since, jobs)
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)

    # exchange words of the held job before the abort, of the later jobs after it
    board = GwScoreboard(tb)
    events = tb.obs.events
    board.check_exchange([held], events[:held.n * held.halves])
    board.check_exchange([job for job in after if job.expect.decoded],
                         [event for event in events if event[0] > aborted + 300])
    assert not board.errors, f"seed {tb.seed}: " + "\n".join(board.errors[:6])


@cocotb.test()
async def abort_random(dut):
    """Aborts at random points of job batches: a prefix completes, the rest posts ABORTED."""
    tb = GwTb(dut, seed=3010, watchdog_cycles=400_000)
    await tb.start()
    busy_memory(tb)
    offers_since = offer_mark(tb)
    await tb.setup_ring(32)

    aborted = []
    for _ in range(5):
        batch = [tb.make_job(small_ctx(tb)) for _ in range(3)] + traffic_jobs(tb, 2)
        tb.rng.shuffle(batch)
        await tb.submit(batch)
        start = cycles_now()
        while await tb.read(RING_TAIL) != tb.ring.head:
            assert cycles_now() - start <= 20_000, "descriptors of the batch not fetched"
            await tb.cycles(4)
        await tb.cycles(tb.rng.randint(0, 2500))
        record = await tb.write(CTRL, CTRL_ABORT | CTRL_RING_ENABLE)
        cut = record.cycle
        await tb.wait_status_writes(len(tb.jobs), limit=60_000)

        # jobs finish decoding in push order, so the dropped ones are a suffix of the batch
        words = [tb.read_status(job) for job in batch]
        dropped = [bool((word >> 27) & 1) for word in words]
        first = dropped.index(True) if True in dropped else len(batch)
        assert all(dropped[first:]), (
            f"seed {tb.seed}: statuses of a batch aborted at cycle {cut}: "
            f"{[hex(word) for word in words]}")
        for position, job in enumerate(batch):
            low, high = output_range(job)
            started = select_offers(tb, "aw", offers_since, ids=(AWID_OUTPUT,), low=low,
                                     high=high)
            if started and started[0].cycle <= cut:
                assert position < first, (
                    f"seed {tb.seed}: job seq {job.seq} was writing its output at the abort "
                    f"(cycle {cut}) and was dropped")
            wanted = len(dma.beat_span(job.desc.in_addr,
                                       min(job.desc.in_len, soft_count(tb, job.ctx))))
            loaded = [beat for beat in input_beats_read(tb, job) if beat.cycle <= cut]
            if len(loaded) < wanted:
                assert position >= first, (
                    f"seed {tb.seed}: job seq {job.seq} had {len(loaded)} of {wanted} input "
                    f"beats at the abort (cycle {cut}) and was not dropped")
            if position >= first:
                low, high = input_range(job)
                late = select_offers(tb, "ar", offers_since, first_cycle=cut + 2,
                                     ids=(ARID_INPUT,), low=low, high=high)
                assert not late, (f"seed {tb.seed}: dropped job seq {job.seq} read after the "
                                  f"abort at cycle {cut}: {describe_offer(late[0])}")
                aborted.append(tb.jobs.index(job))
        tb.log.info("abort at cycle %d dropped %d of %d jobs", cut, len(batch) - first,
                    len(batch))

    after = [tb.make_job(small_ctx(tb)) for _ in range(3)]
    await tb.run_jobs(after)
    await tb.drain()
    tb.fill(aborted=aborted)
    tb.check(exchange=False)
    assert 0 < len(aborted) < len(tb.jobs) - len(after), f"aborts dropped {len(aborted)} jobs"
    check_status_order(tb, offers_since, tb.jobs)
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)


# RESET

@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with reads and writes in flight and an APB read held over it, then a new ring."""
    tb = GwTb(dut, seed=2808, watchdog_cycles=300_000)
    await tb.start()
    busy_memory(tb, read=(10, 50), write=(5, 30))
    tb.mem.set_stalls(0.6, channels=("w",))
    await tb.setup_ring(16)
    old = traffic_jobs(tb, 10)
    await tb.submit(old)
    await tb.wait_status_writes(1, limit=60_000)
    await wait_traffic_in_flight(tb)
    old_ranges = [input_range(job) for job in old]

    # an APB read started during reset completes in the first cycle after it
    resetting = cocotb.start_soon(tb.reset(cycles=6))
    await wait_cycles_until(tb, lambda: not int(dut.rst_ni.value), 2_000, "reset")
    await tb.cycles(2)
    held = cocotb.start_soon(tb.apb.access(False, ID))
    await resetting
    record = await held
    assert record.rdata == ID_VALUE, f"held read returned {record.rdata:#x}"
    assert record.waits > 0, "held read completed without waiting"
    assert record.cycle == tb.apb.reset_end + 1, (
        f"held read completed at cycle {record.cycle}, reset ended at {tb.apb.reset_end}")
    await check_cleared(tb)

    # traffic again, and the next reset cuts a descriptor read
    tb.start_polling()
    since = dict(tb.since)
    offers_since = offer_mark(tb)
    await tb.setup_ring(16)
    cut = traffic_jobs(tb, 10)
    await tb.submit(cut)
    await wait_cycles_until(tb, lambda: descriptor_in_flight(tb, since, offers_since), 40_000,
                            "a descriptor read in flight")
    old_ranges += [input_range(job) for job in cut]

    # an access in the first cycle after that reset, then a ring on it
    started = {}

    async def first_cycle():
        started["apb"] = cocotb.start_soon(tb.apb.access(True, RING_SIZE, 8))

    await tb.reset(cycles=4, on_release=first_cycle)
    record = await started["apb"]
    assert not record.slverr and record.waits == 0 and record.cycle == tb.apb.reset_end + 2, (
        f"access after reset completed at cycle {record.cycle} with {record.waits} waits, "
        f"PSLVERR {int(record.slverr)}, reset ended at {tb.apb.reset_end}")
    assert await tb.read(RING_SIZE) == 8
    assert await tb.read(BUILD) == tb.build_word

    tb.start_polling()
    offers_since = offer_mark(tb)
    await tb.setup_ring(8)
    jobs = [tb.make_job(small_ctx(tb)) for _ in range(4)] + traffic_jobs(tb, 3)
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.fill()
    tb.check()
    for low, high in old_ranges:
        read = select_offers(tb, "ar", offers_since, low=low, high=high)
        assert not read, f"seed {tb.seed}: old input read after reset: {describe_offer(read[0])}"
    check_status_order(tb, offers_since, jobs)
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)


# PYTEST

def run(testcase):
    gw_lib.run_gw("test_gw_control", testcase)


def test_ring_registers():
    run("ring_registers")


def test_ring_enable_unsized():
    run("ring_enable_unsized")


def test_s2_rejected_descriptor():
    run("s2_rejected_descriptor")


def test_desc_lengths():
    run("desc_lengths")


def test_post_clear():
    run("post_clear")


def test_status_fifo_full():
    run("status_fifo_full")


def test_s5_quiesce_before_reset():
    run("s5_quiesce_before_reset")


def test_abort_mid_load():
    run("abort_mid_load")


def test_abort_mid_decode():
    run("abort_mid_decode")


def test_abort_random():
    run("abort_random")


def test_reset_mid_traffic():
    run("reset_mid_traffic")
