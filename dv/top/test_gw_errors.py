import cocotb

import gw_lib
from gw_lib import (ARID_DESC, ARID_INPUT, AWID_OUTPUT, AWID_STATUS, BEAT_BYTES, CNT_DISCARDED,
                    DECERR, DESC_ERROR, IRQ_DESC_ERROR, IRQ_ENABLE, IRQ_STATUS, OKAY, RING_TAIL,
                    SLVERR, STATE, GwTb, cycles_now, dma, model)
from tb_lib import RATE_HALF_MASK, make_ctx, random_mask

RATE_HALF = dict(mask=RATE_HALF_MASK[0], mask_len=RATE_HALF_MASK[1])
PAGE_BYTES = 4096
INPUT_BURSTS = 4  # input reads outstanding at most


# ADDRESS OFFERS

def offer_mark(tb):
    """Positions in the memory's offer logs, for checks of what is presented from here on."""
    return {"ar": len(tb.mem.ar_offers), "aw": len(tb.mem.aw_offers)}


def select_offers(tb, channel, since=None, first_cycle=0, ids=None, low=0, high=1 << 64):
    """Address requests first presented on channel from the mark since, at or after
    first_cycle, that touch [low, high) with one of ids.

    The memory's handshake logs are not enough for the rules on new addresses, because an
    address that was already waiting when QUIESCE, an abort or a read error arrived may still
    be taken later.
    """
    offers = getattr(tb.mem, f"{channel}_offers")
    start = 0 if since is None else since[channel]
    return [offer for offer in offers[start:]
            if offer.cycle >= first_cycle and (ids is None or offer.id in ids)
            and offer.addr < high and offer.addr + BEAT_BYTES * offer.beats > low]


def describe_offer(offer):
    return f"ID {offer.id}, {offer.beats} beats at {offer.addr:#x}, cycle {offer.cycle}"


# MEMORY TRAFFIC

def busy_memory(tb, read=(2, 40), write=(1, 30), busy=0.3):
    """Random latencies and ready/valid stalls on all five channels."""
    tb.mem.set_read_latency(low=read[0], high=read[1])
    tb.mem.set_write_latency(low=write[0], high=write[1])
    tb.mem.set_stalls(busy)


def owed_after(mem, since, cycle):
    """R beats, W beats and B responses owed after the handshakes of edges up to cycle."""
    def upto(name):
        return [beat for beat in getattr(mem, f"{name}_log")[since[name]:] if beat.cycle <= cycle]
    addr_r = upto("ar")
    addr_w = upto("aw")
    return {"r_beats": sum(beat.beats for beat in addr_r) - len(upto("r")),
            "w_beats": sum(beat.beats for beat in addr_w) - len(upto("w")),
            "b": len(addr_w) - len(upto("b"))}


def waiting_at(tb, since, offers_since, cycle):
    """Addresses presented at edge cycle and not yet taken before it."""
    waiting = {}
    for channel in ("ar", "aw"):
        shown = sum(1 for offer in getattr(tb.mem, f"{channel}_offers")[offers_since[channel]:]
                    if offer.cycle <= cycle)
        taken = sum(1 for beat in getattr(tb.mem, f"{channel}_log")[since[channel]:]
                    if beat.cycle < cycle)
        waiting[channel] = shown - taken
    return waiting


def check_idle_reads(tb, since, offers_since, first_cycle):
    """Every STATE read from first_cycle on that shows DMA_IDLE found nothing owed.

    The read data is sampled at the access's last edge c, so the handshakes of edges up to
    c - 1 must leave nothing owed and no address may be waiting at c. Returns the number of
    reads that showed DMA_IDLE clear.
    """
    busy = 0
    for record in tb.apb.transfers:
        if record.write or record.addr != STATE or record.cycle < first_cycle:
            continue
        if not (record.rdata >> 21) & 1:
            busy += 1
            continue
        owed = owed_after(tb.mem, since, record.cycle - 1)
        waiting = waiting_at(tb, since, offers_since, record.cycle)
        assert not any(owed.values()) and not any(waiting.values()), (
            f"seed {tb.seed}: STATE read at cycle {record.cycle} shows DMA_IDLE with "
            f"{owed} owed and {waiting} addresses waiting")
    return busy


def check_port_settled(tb, since):
    """Every address taken since the mark got all its beats and its response."""
    mem = tb.mem
    owed = mem.owed()
    assert not any(owed.values()) and mem.idle(), f"seed {tb.seed}: memory still owed {owed}"
    for beat in mem.ar_log[since["ar"]:]:
        got = sum(1 for data in mem.r_log[since["r"]:] if data.burst is beat)
        assert got == beat.beats, (
            f"seed {tb.seed}: read of {beat.beats} beats at {beat.addr:#x} (ID {beat.id}, "
            f"cycle {beat.cycle}) took {got} R beats")
    for beat in mem.aw_log[since["aw"]:]:
        sent = sum(1 for data in mem.w_log[since["w"]:] if data.burst is beat)
        answered = sum(1 for resp in mem.b_log[since["b"]:] if resp.burst is beat)
        assert sent == beat.beats and answered == 1, (
            f"seed {tb.seed}: write of {beat.beats} beats at {beat.addr:#x} (ID {beat.id}, "
            f"cycle {beat.cycle}) sent {sent} W beats and got {answered} responses")


def check_read_limits(tb, since, offers_since):
    """One descriptor read outstanding at a time, and at most four input bursts."""
    mem = tb.mem
    ends = {}
    for beat in mem.r_log[since["r"]:]:
        if beat.last:
            ends[id(beat.burst)] = beat.cycle
    reads = [beat for beat in mem.ar_log[since["ar"]:] if beat.id == ARID_DESC]
    offers = select_offers(tb, "ar", offers_since, ids=(ARID_DESC,))
    for previous, offer in zip(reads, offers[1:]):
        end = ends.get(id(previous))
        assert end is not None and offer.cycle > end, (
            f"seed {tb.seed}: descriptor read offered at cycle {offer.cycle} while the one at "
            f"{previous.addr:#x} (cycle {previous.cycle}) ends at cycle {end}")
    spans = [(beat.cycle, ends[id(beat)]) for beat in mem.ar_log[since["ar"]:]
             if beat.id == ARID_INPUT]
    for start, _ in spans:
        count = sum(1 for first, last in spans if first <= start < last)
        assert count <= INPUT_BURSTS, (
            f"seed {tb.seed}: {count} input bursts outstanding at cycle {start}")


# JOBS

def small_ctx(tb, n=None, **fields):
    """A random legal context of at most 200 couples, cheap enough to decode in numbers."""
    rng = tb.rng
    while True:
        length = n if n is not None else rng.choice([m for m in range(16, 204, 4) if m % 7])
        mask, mask_len = random_mask(rng)
        ctx = make_ctx(length, 0, rng, windows=rng.randint(1, tb.windows), mask=mask,
                       mask_len=mask_len, iterations=rng.randint(1, 3),
                       scale=rng.randint(8, 16), log_map=rng.randint(0, 1),
                       crc_mode=rng.randint(0, 2), early_stop=rng.randint(0, 1))
        ctx.update(fields)
        if model.job_setup(ctx, tb.build).legal:
            return ctx


def soft_count(tb, ctx):
    setup = model.job_setup(dict(ctx, reencode=0), tb.build)
    return setup.soft_count if setup.legal else 0


def input_range(job):
    base = dma.beat_base(job.desc.in_addr)
    return base, base + max(job.desc.in_len, 1)


def output_range(job):
    base = dma.beat_base(job.desc.out_addr)
    return base, base + max(job.n // 4, 1)


def natural_bursts(beats):
    """Beat addresses grouped into bursts of up to 16 beats that stop at every 4 KB boundary."""
    bursts = []
    for addr in beats:
        if bursts and len(bursts[-1]) < dma.MAX_BURST_BEATS and addr % PAGE_BYTES \
                and addr == bursts[-1][-1] + BEAT_BYTES:
            bursts[-1].append(addr)
        else:
            bursts.append([addr])
    return bursts


def input_beats_read(tb, job, since=None):
    """R beats of ARID 1 taken inside the job's input range since the mark."""
    low, high = input_range(job)
    start = tb.since["r"] if since is None else since["r"]
    return [beat for beat in tb.mem.r_log[start:]
            if beat.id == ARID_INPUT and low <= beat.addr < high]


def check_status_order(tb, offers_since, jobs):
    """Each job's status address follows every answer of its output writes, in push order."""
    mem = tb.mem
    status_offers = select_offers(tb, "aw", offers_since, ids=(AWID_STATUS,))
    order = [offer.addr for offer in status_offers]
    wanted = [dma.beat_base(job.desc.status_addr) for job in jobs]
    assert order == wanted, (
        f"seed {tb.seed}: status writes at {[hex(a) for a in order[:10]]}, expected "
        f"{[hex(a) for a in wanted[:10]]} (push order)")
    for job, offer in zip(jobs, status_offers):
        low, high = output_range(job)
        answers = [resp.cycle for resp in mem.b_log[tb.since["b"]:]
                   if resp.id == AWID_OUTPUT and low <= resp.burst.addr < high]
        if answers:
            assert offer.cycle > max(answers), (
                f"seed {tb.seed}: status address of job seq {job.seq} offered at cycle "
                f"{offer.cycle}, before its last output response at cycle {max(answers)}")


async def wait_irq_bit(tb, bit, limit=20_000, what="interrupt"):
    start = cycles_now()
    while not (await tb.read(IRQ_STATUS)) & bit:
        assert cycles_now() - start <= limit, f"seed {tb.seed}: {what} not set in {limit} cycles"
        await tb.cycles(8)


# DESCRIPTOR ERRORS

async def expect_desc_error(tb, index, behind, rule, offers_since, done, fetches):
    """A failed read of entry index: no field used, indices held, ring disabled.

    done jobs of the section finish, and fetches descriptor reads are offered in all; the jobs
    in behind (the failed entry's and those after it) are never read.
    """
    await wait_irq_bit(tb, IRQ_DESC_ERROR, what="DESC_ERROR")
    tb.ring_enable = False
    assert rule.hits == 1, f"seed {tb.seed}: error rule fired {rule.hits} times"
    assert await tb.read(DESC_ERROR) == index
    assert await tb.read(RING_TAIL) == index, "RING_TAIL moved past a failed descriptor"
    fields = await tb.state()
    assert not fields["ring_enabled"], f"RING_ENABLE still set after a descriptor error: {fields}"
    await tb.cycles(2)
    assert int(tb.dut.irq_o.value), "irq_o low with DESC_ERROR set and enabled"

    await tb.wait_status_writes(done, limit=40_000)
    await tb.cycles(400)
    assert tb.status_writes() == done, (
        f"seed {tb.seed}: {tb.status_writes()} status writes, expected {done}: the job of the "
        f"failed entry or one behind it ran")
    offered = select_offers(tb, "ar", offers_since, ids=(ARID_DESC,))
    assert len(offered) == fetches, (
        f"seed {tb.seed}: {len(offered)} descriptor reads, expected {fetches}, last "
        f"{describe_offer(offered[-1])}")
    for job in behind:
        low, high = input_range(job)
        read = select_offers(tb, "ar", offers_since, ids=(ARID_INPUT,), low=low, high=high)
        assert not read, (f"seed {tb.seed}: input of an unfetched job read: "
                          f"{describe_offer(read[0])}")


async def retry_ring(tb):
    await tb.write(IRQ_STATUS, IRQ_DESC_ERROR)
    assert not (await tb.read(IRQ_STATUS)) & IRQ_DESC_ERROR, "DESC_ERROR not cleared by a one"
    await tb.cycles(2)
    assert not int(tb.dut.irq_o.value), "irq_o high after DESC_ERROR was cleared"
    await tb.ctrl(enable=True)


@cocotb.test()
async def desc_read_error(dut):
    """SLVERR and DECERR on descriptor reads: no field used, DESC_ERROR, retry on enable."""
    tb = GwTb(dut, seed=1101, watchdog_cycles=200_000)
    await tb.start()
    busy_memory(tb)
    offers_since = offer_mark(tb)
    await tb.write(IRQ_ENABLE, IRQ_DESC_ERROR)
    ring = await tb.setup_ring(8)

    # entry 2 fails on its last beat, then on its first beat, then reads
    jobs = [tb.make_job(small_ctx(tb)) for _ in range(6)]
    entry = ring.entry_addr(2)
    rule = tb.mem.add_error("r", entry + 3 * BEAT_BYTES, entry + 4 * BEAT_BYTES, SLVERR,
                            ids=(ARID_DESC,), count=1)
    await tb.submit(jobs)
    await expect_desc_error(tb, 2, jobs[2:], rule, offers_since, done=2, fetches=3)
    rule = tb.mem.add_error("r", entry, entry + BEAT_BYTES, DECERR, ids=(ARID_DESC,), count=1)
    await retry_ring(tb)
    await expect_desc_error(tb, 2, jobs[2:], rule, offers_since, done=2, fetches=4)
    await retry_ring(tb)
    await tb.wait_status_writes(len(jobs), limit=40_000)
    assert (await tb.state())["ring_enabled"], "RING_ENABLE cleared without an error"
    assert await tb.read(DESC_ERROR) == 2, "DESC_ERROR changed after a good read"
    assert not (await tb.read(IRQ_STATUS)) & IRQ_DESC_ERROR, "DESC_ERROR set by a good read"

    # after the ring wraps, entry 1 fails in mid-descriptor
    more = [tb.make_job(small_ctx(tb)) for _ in range(6)]
    entry = ring.entry_addr(1)
    rule = tb.mem.add_error("r", entry + BEAT_BYTES, entry + 2 * BEAT_BYTES, SLVERR,
                            ids=(ARID_DESC,), count=1)
    await tb.submit(more)
    assert [job.index for job in more] == [6, 7, 0, 1, 2, 3]
    await expect_desc_error(tb, 1, more[3:], rule, offers_since, done=9, fetches=12)
    await retry_ring(tb)

    await tb.drain()
    tb.fill()
    tb.check()
    assert [job.seq for job in tb.jobs] == list(range(12))
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)


# R9: INPUT READ ERRORS

@cocotb.test()
async def r9_read_error_mid_burst(dut):
    """Input read errors in mid-burst, on the first and on the last beat of a job's input."""
    tb = GwTb(dut, seed=1202, watchdog_cycles=300_000)
    await tb.start()
    busy_memory(tb, read=(8, 40))
    offers_since = offer_mark(tb)
    await tb.setup_ring(16)

    long_ctx = make_ctx(1024, 0, tb.rng, windows=tb.windows, iterations=1, **RATE_HALF)
    count = soft_count(tb, long_ctx)
    jobs = [tb.make_job(small_ctx(tb, n=100), note="before")]
    middle = tb.make_job(long_ctx, "random", length=count + 100, note="error in mid-burst, long")
    jobs += [middle, tb.make_job(small_ctx(tb), note="between")]
    first = tb.make_job(long_ctx, "random", length=count // 2 + 3,
                        note="DECERR on the first beat, short")
    jobs += [first, tb.make_job(small_ctx(tb), note="between")]
    last = tb.make_job(small_ctx(tb, n=160, **RATE_HALF), "random",
                       note="error on the last beat")
    pair_ctx = make_ctx(160, 0, tb.rng, windows=min(10, tb.windows), iterations=1, **RATE_HALF)
    pair = [tb.make_job(pair_ctx, "random", note="error in the second burst"),
            tb.make_job(pair_ctx, "random", note="DECERR in the partial last burst")]
    jobs += [last, *pair] + [tb.make_job(small_ctx(tb), note="after") for _ in range(3)]

    # the failing beat of the first victim sits inside its fourth burst
    beats = dma.beat_span(middle.desc.in_addr, count)
    burst = next(burst for burst in natural_bursts(beats)[3:] if len(burst) >= 3)
    victims = {
        middle.note: (middle, burst[len(burst) // 2], SLVERR),
        first.note: (first, dma.beat_span(first.desc.in_addr, 1)[0], DECERR),
        last.note: (last, dma.beat_span(last.desc.in_addr, last.desc.in_len)[-1], SLVERR),
        pair[0].note: (pair[0], dma.beat_span(pair[0].desc.in_addr, 640)[20], SLVERR),
        pair[1].note: (pair[1], dma.beat_span(pair[1].desc.in_addr, 640)[35], DECERR),
    }
    for job, addr, resp in victims.values():
        tb.mem.add_error("r", addr, addr + BEAT_BYTES, resp, ids=(ARID_INPUT,))

    await tb.run_jobs(jobs)
    await tb.drain()
    tb.fill()
    tb.check()

    for name, (job, addr, resp) in victims.items():
        fields = model.unpack_status(job.status)
        assert fields["read_error"] and not fields["input_short"] and not fields["input_long"], (
            f"model gives {fields} for the victim ({name})")
        failed = [beat for beat in input_beats_read(tb, job) if beat.resp != OKAY]
        assert len(failed) == 1 and failed[0].addr == addr and failed[0].resp == resp, (
            f"seed {tb.seed}: {name}: failing beats {[(hex(b.addr), b.resp) for b in failed]}")
        error_cycle = failed[0].cycle
        # an address raised at the edge that took the error was issued before the DMA saw it
        low, high = input_range(job)
        late = select_offers(tb, "ar", offers_since, first_cycle=error_cycle + 2, ids=(ARID_INPUT,),
                             low=low, high=high)
        assert not late, (f"seed {tb.seed}: {name}: input read issued after the error beat at "
                          f"cycle {error_cycle}: {describe_offer(late[0])}")
        if job is middle:
            owner = failed[0].burst
            position = (addr - owner.addr) // BEAT_BYTES
            assert 0 < position < owner.beats - 1, (
                f"error beat {position} of a {owner.beats}-beat burst is not in mid-burst")
            dropped = [beat for beat in input_beats_read(tb, job) if beat.cycle > error_cycle]
            assert dropped, f"{name}: no beat of the job's reads arrived after the error"
            tb.log.info("%s: %d beats dropped after the error beat", name, len(dropped))

    check_status_order(tb, offers_since, jobs)
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)
    assert (await tb.state())["dma_idle"], "DMA_IDLE clear with nothing owed"
    assert await tb.read(CNT_DISCARDED) == 0, "a read error counted as a discarded burst"


# WRITE ERRORS

@cocotb.test()
async def write_errors(dut):
    """SLVERR and DECERR on output and status writes, with and without POST."""
    tb = GwTb(dut, seed=1303, watchdog_cycles=300_000)
    await tb.start()
    busy_memory(tb)
    offers_since = offer_mark(tb)
    await tb.setup_ring(16)

    def big(note, post=True):
        ctx = make_ctx(1196, 0, tb.rng, windows=tb.windows, iterations=1, **RATE_HALF)
        return tb.make_job(ctx, post=post, note=note)

    def fail_output(job, resp, beat=17):
        addr = dma.beat_base(job.desc.out_addr) + BEAT_BYTES * beat
        tb.mem.add_error("b", addr, addr + BEAT_BYTES, resp, ids=(AWID_OUTPUT,))

    def fail_status(job, resp):
        addr = dma.beat_base(job.desc.status_addr)
        tb.mem.add_error("b", addr, addr + BEAT_BYTES, resp, ids=(AWID_STATUS,))

    output_post = big("output SLVERR, POST")
    status_post = tb.make_job(small_ctx(tb), note="status DECERR, POST")
    status_quiet = tb.make_job(small_ctx(tb), post=False, note="status SLVERR, no POST")
    both = big("output DECERR and status SLVERR, POST")
    output_quiet = big("output SLVERR, no POST", post=False)
    fail_output(output_post, SLVERR)
    fail_status(status_post, DECERR)
    fail_status(status_quiet, SLVERR)
    fail_output(both, DECERR, beat=0)
    fail_status(both, SLVERR)
    fail_output(output_quiet, SLVERR, beat=18)

    plain = [tb.make_job(small_ctx(tb), note="good") for _ in range(10)]
    jobs = [output_post, plain[0], status_post, status_quiet, plain[1], both, output_quiet,
            *plain[2:]]
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.fill()
    tb.check()

    for job in (output_post, both, output_quiet):
        assert job.expect.write_error, f"model misses the output error of {job.note}"
    fifo_errors = [word for word in tb.statuses if (word >> 30) & 1]
    assert len(fifo_errors) == 3, f"seed {tb.seed}: {len(fifo_errors)} FIFO words with WRITE_ERROR"
    check_status_order(tb, offers_since, jobs)
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)


# PYTEST

def run(testcase):
    gw_lib.run_gw("test_gw_errors", testcase)


def test_desc_read_error():
    run("desc_read_error")


def test_r9_read_error_mid_burst():
    run("r9_read_error_mid_burst")


def test_write_errors():
    run("write_errors")
