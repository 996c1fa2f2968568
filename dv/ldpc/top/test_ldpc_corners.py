import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import ldpc_lib
from ldpc_lib import PERIOD_PS, SOF, LdpcTb, codes, cycles_now, frame_beats, regs

ONE_BEAT = dict(z=2, nb=4, mb=1, p=0)  # eight values
OFFSETS = range(-2, 5)  # access edge minus the edge the frame's first beat is aimed at
LEAD = 12


class Pattern:
    """Stands in for a driver's random source, so that TREADY or TVALID follows a fixed cycle."""

    def __init__(self, steps):
        self.steps = steps
        self.index = 0

    def random(self):
        value = self.steps[self.index % len(self.steps)]
        self.index += 1
        return value


def loaded_values(job, beats):
    """Values a short frame loads: every lane of its beats, then zeros."""
    values = np.zeros(job.code.sent, dtype=np.int64)
    lanes = min(8 * beats, job.code.sent)
    values[:lanes] = job.soft[:lanes]
    return values


def push_accepted(tb, job):
    """Book a push that was driven by hand and accepted."""
    job.seq = tb.seq
    tb.seq = (tb.seq + 1) & 0xFF
    job.code = tb.slot_codes.get(job.slot)
    tb.jobs.append(job)


async def offer_at(tb, beats, cycle):
    while cycles_now() < cycle - 2:
        await RisingEdge(tb.dut.clk_i)
    tb.source.send(beats)


async def timed(tb, beats, register, data, offset):
    """Offer beats and complete one write offset edges after the edge the first beat is
    aimed at. Returns the write edge and the edge the first beat was taken."""
    await tb.source.wait_idle()
    taken = len(tb.source.taken)
    aim = cycles_now() + LEAD
    writer = cocotb.start_soon(tb.apb.access_exact(True, register, data,
                                                   setup_cycle=aim + offset - 1))
    await offer_at(tb, beats, aim)
    record = await writer
    while len(tb.source.taken) <= taken:
        await RisingEdge(tb.dut.clk_i)
    assert record.cycle == aim + offset, f"write completed at {record.cycle}, aimed {aim + offset}"
    return record, tb.source.taken[taken][0]


async def wait_taken(tb, count, limit=20_000):
    start = cycles_now()
    while len(tb.source.taken) < count:
        await RisingEdge(tb.dut.clk_i)
        assert cycles_now() - start <= limit, f"{len(tb.source.taken)} of {count} beats taken"


async def loading_at_abort(dut):
    await RisingEdge(dut.u_regs.abort_o)
    return int(dut.u_front.loading_o.value) == 1


# CODE TABLE

async def check_desc(tb, slot):
    expected = regs.code_desc(*tb.slots[slot].descriptor)
    await tb.read_check(regs.CODE_DESC, expected, f"CODE_DESC of slot {slot}")


@cocotb.test()
async def code_counters(dut):
    """Layer and degree counts past their field range, and each table write in each slot
    state."""
    tb = LdpcTb(dut, seed=701, watchdog_cycles=200_000)
    await tb.start(poll=False)

    # Closed layers 33 and 48 would read as mb 1 and 16 if the count wrapped at 32.
    for slot, (nb, mb, layers) in enumerate(((3, 1, 33), (17, 16, 48))):
        await tb.select(slot)
        await tb.code_write(regs.CODE_DESC, regs.code_desc(1, nb, mb, 0))
        for layer in range(layers):
            first = layer % nb
            for column, last in ((first, False), ((first + 1) % nb, True)):
                await tb.code_write(regs.CODE_ENTRY, regs.code_entry(column, 0, last))
            await tb.check_slot(slot, what=f"after layer {layer}")
        await tb.code_write(regs.CODE_COMMIT, 0)
        fields = await tb.check_slot(slot, what="after the commit")
        assert tb.slots[slot].rule == codes.RULE_LAYERS, fields

    # an open layer of 40 entries, then a legal layer behind it
    await tb.select(2)
    await tb.code_write(regs.CODE_DESC, regs.code_desc(5, 32, 2, 0))
    for index in range(40):
        await tb.code_write(regs.CODE_ENTRY, regs.code_entry(index % 32, index % 5, False))
        await tb.check_slot(2, what=f"after open entry {index}")
    for column, last in ((0, True), (1, False), (2, True)):
        await tb.code_write(regs.CODE_ENTRY, regs.code_entry(column, 1, last))
        await tb.check_slot(2)
    await tb.code_write(regs.CODE_COMMIT, 0)
    await tb.check_slot(2, what="after the commit")
    assert tb.slots[2].rule == codes.RULE_DEGREE_HIGH

    # each table write on a slot never described, EMPTY, VALID and INVALID
    rng = np.random.default_rng(701)
    legal = codes.random_code(rng, z=7, nb=5, mb=2, p=1)
    broken = codes.break_rule(rng, legal, codes.RULE_UNUSED)  # (z, nb, mb, p, entries)
    writes = ((regs.CODE_DESC, regs.code_desc(*legal.descriptor())),
              (regs.CODE_ENTRY, regs.code_entry(*legal.entries[0])),
              (regs.CODE_COMMIT, 0))
    slot = 3
    for state in ("never described", "empty", "valid", "invalid"):
        for register, data in writes:
            if state == "empty":
                await tb.load_raw(slot, legal.descriptor(), legal.entries[:3], commit=False)
            elif state == "valid":
                await tb.load_code(slot, legal)
            elif state == "invalid":
                fields = await tb.load_raw(slot, broken[:4], broken[4])
                assert fields["state"] == codes.INVALID, fields
            else:
                await tb.select(slot)
            await tb.code_write(register, data)
            await tb.check_slot(slot, what=f"after a write of {register:#05x} when {state}")
            await check_desc(tb, slot)
            if state == "never described":
                slot += 1
    await tb.read_check(regs.CODE_SLOTS, sum(model.state << (2 * index)
                                             for index, model in tb.slots.items()), "CODE_SLOTS")

    # the table still decodes after all of it
    tb.start_polling()
    await tb.load_code(3, legal)
    jobs = [tb.make_job(3, "noisy", iterations=3) for _ in range(2)]
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.check()
    await tb.check_counters()


# COUNTERS

@cocotb.test()
async def counter_saturation(dut):
    """Each event counter started two below all ones, then counted past it and cleared."""
    tb = LdpcTb(dut, seed=707, watchdog_cycles=200_000)
    await tb.start()
    await tb.load_code(0, codes.random_code(np.random.default_rng(707), **ONE_BEAT))
    top = (1 << 32) - 1
    counters = {regs.CNT_JOBS: "cnt_jobs_q", regs.CNT_REFUSED: "cnt_refused_q",
                regs.CNT_DISCARDED: "cnt_discarded_q", regs.CNT_EARLY: "cnt_early_q"}

    # Reaching the top through the ports takes 2^32 events, so the registers are preset.
    await FallingEdge(dut.clk_i)
    for name in counters.values():
        getattr(dut.u_regs, name).value = top - 1
    await tb.cycles(2)

    for round_number in range(2):
        head = await tb.push(tb.make_job(0, "clean", iterations=4, early_stop=True))
        tb.expect(head)
        for _ in range(3):
            await tb.push(tb.make_job(0, None, tag=head.tag), refused=True)
            tb.source.send([(tb.rng.getrandbits(64), ((head.tag + 1) & 0xFF) | SOF, True)])
            tb.discarded += 1
        await tb.source.wait_idle()
        tb.send_frame(head)
        jobs = [tb.make_job(0, "clean", iterations=4, early_stop=True) for _ in range(2)]
        await tb.run_jobs(jobs)
        await tb.drain()
        tb.check()
        assert tb.posted_early >= 2, "too few early stops to reach the top"
        if round_number == 0:
            expected = {regs.CNT_JOBS: tb.posted, regs.CNT_REFUSED: tb.refused,
                        regs.CNT_DISCARDED: tb.discarded, regs.CNT_EARLY: tb.posted_early}
            for addr, events in expected.items():
                await tb.read_check(addr, min(top - 1 + events, top), counters[addr])
            await tb.clear_counters()
        else:
            await tb.check_counters()
        tb.forget()


# STREAMS

@cocotb.test()
async def every_z(dut):
    """K = Z for every Z from 1 to 96, so every K mod 64 residue and Z mod 8, under fixed
    TVALID and TREADY patterns."""
    tb = LdpcTb(dut, seed=702, watchdog_cycles=1_000_000)
    await tb.start()
    rng = np.random.default_rng(702)
    # 1 is a cycle with TREADY or TVALID high
    sink_patterns = [[1], [1, 0], [0, 0, 1], [1] * 6 + [0], [0, 1, 1]]
    source_patterns = [[1], [0, 1], [1, 1, 1, 0]]
    tb.sink.busy = 0.5
    tb.source.gap = 0.5

    sizes = list(range(1, 97))
    for batch in range(0, len(sizes), 8):
        tb.sink.rng = Pattern(sink_patterns[(batch // 8) % len(sink_patterns)])
        tb.source.rng = Pattern(source_patterns[(batch // 8) % len(source_patterns)])
        jobs = []
        for slot, z in enumerate(sizes[batch:batch + 8]):
            code = await tb.load_code(slot, codes.random_code(rng, z=z, nb=2, mb=1, p=0))
            assert code.k == z
            jobs.append(tb.make_job(slot, "noisy", iterations=int(rng.integers(1, 4)),
                                    early_stop=bool(rng.integers(2))))
        await tb.run_jobs(jobs, ahead=8)
        await tb.drain()
        tb.check()
        tb.forget()


@cocotb.test()
async def punctured_gearbox(dut):
    """Three punctured columns for every Z mod 8, whole, short and long frames."""
    tb = LdpcTb(dut, seed=703, watchdog_cycles=400_000)
    await tb.start()
    rng = np.random.default_rng(703)
    tb.source.gap = 0.3
    tb.sink.busy = 0.3
    for residue in range(8):
        z = 8 * int(rng.integers(1, 12)) + residue
        code = await tb.load_code(0, codes.random_code(rng, z=z, nb=6, mb=2, p=3))
        beats_whole = -(-code.sent // 8)
        for kind in ("whole", "short", "long"):
            job = tb.make_job(0, "noisy", iterations=2, note=f"Z {z}, {kind} frame")
            await tb.push(job)
            beats = frame_beats(job.soft, job.tag, tb.rng)
            if kind == "short":
                count = int(rng.integers(1, beats_whole))
                tb.expect(job, loaded=loaded_values(job, count), input_short=True)
                data, user, _ = beats[count - 1]
                beats = beats[:count - 1] + [(data, user, True)]
            elif kind == "long":
                tb.expect(job, input_long=True)
                data, user, _ = beats[-1]
                beats = beats[:-1] + [(data, user, False), (tb.rng.getrandbits(64), job.tag, True)]
            else:
                tb.expect(job)
            tb.source.send(beats)
        await tb.drain()
        tb.check()
        tb.forget()
    await tb.check_counters()


# CONTEXT QUEUE

@cocotb.test()
async def full_queue_head_leaves(dut):
    """A push with the queue full in the cycles around the head job's frame start."""
    tb = LdpcTb(dut, seed=704, watchdog_cycles=300_000)
    await tb.start(poll=False)
    await tb.load_code(0, codes.random_code(np.random.default_rng(704), **ONE_BEAT))
    met = 0
    for offset in OFFSETS:
        jobs = [tb.make_job(0, "noisy", iterations=1) for _ in range(regs.CONTEXT_DEPTH)]
        for job in jobs:
            await tb.push(job)
            tb.expect(job)
        await tb.cycles(10)
        assert (await tb.state())["queue"] == regs.CONTEXT_DEPTH
        extra = tb.make_job(0, "noisy", iterations=1)
        await tb.write(regs.CTX_JOB, regs.ctx_job(0, 1, False, extra.tag))
        await tb.write(regs.CTX_MINSUM, regs.ctx_minsum(extra.scale, extra.offset))

        beats = frame_beats(jobs[0].soft, jobs[0].tag, tb.rng)
        record, taken = await timed(tb, beats, regs.CTX_PUSH, 0, offset)
        refused = record.cycle <= taken
        assert record.slverr == refused, (
            f"push at edge {record.cycle}, head frame taken at edge {taken}: PSLVERR "
            f"{int(record.slverr)}, expected {int(refused)}")
        met += record.cycle == taken
        if refused:
            tb.refused += 1
        else:
            push_accepted(tb, extra)
            tb.expect(extra)
            jobs.append(extra)
        for job in jobs[1:]:
            tb.send_frame(job)
        await tb.drain()
        tb.check()
        await tb.check_counters()
        tb.forget()
    assert met, "no push met the head's frame start in its cycle"


@cocotb.test()
async def abort_at_head_start(dut):
    """Abort in the cycles around the head job's frame start, when the next queued context
    moves up to the head, then jobs pushed after the abort decode normally."""
    tb = LdpcTb(dut, seed=706, watchdog_cycles=300_000)
    await tb.start()
    await tb.load_code(0, codes.random_code(np.random.default_rng(706), **ONE_BEAT))
    for offset in OFFSETS:
        jobs = [tb.make_job(0, "noisy", iterations=8) for _ in range(4)]
        for job in jobs:
            await tb.push(job)
            tb.expect_aborted(job)
        await tb.cycles(10)

        # The counters are not compared here, because what the pairing rules do with a held
        # start-of-frame beat after the abort is not modelled.
        beats = frame_beats(jobs[0].soft, jobs[0].tag, tb.rng)
        await tb.source.wait_idle()
        aim = cycles_now() + LEAD
        writer = cocotb.start_soon(tb.apb.access_exact(True, regs.CTRL, 1,
                                                       setup_cycle=aim + offset - 1))
        await offer_at(tb, beats, aim)
        record = await writer
        assert record.cycle == aim + offset, f"abort at {record.cycle}, aimed {aim + offset}"
        await tb.cycles(20)
        after = [tb.make_job(0, "noisy", iterations=1) for _ in range(2)]
        for job in after:
            await tb.push(job)
            tb.expect(job)
            tb.send_frame(job)
        await tb.drain()
        tb.check()
        tb.forget()


# ABORT

@cocotb.test()
async def abort_front_states(dut):
    """Abort with contexts queued behind a waiting head, while the excess of a long frame or
    an unknown frame drains, and while a short frame is zero-filled."""
    tb = LdpcTb(dut, seed=705, watchdog_cycles=400_000)
    await tb.start()
    rng = np.random.default_rng(705)
    await tb.load_code(0, codes.reference_code("1/2"))
    await tb.load_code(1, codes.random_code(rng, z=10, nb=6, mb=2))

    async def settle_after(job):
        tb.expect(job)
        tb.send_frame(job)
        await tb.drain()
        tb.check()
        await tb.check_counters()
        tb.forget()

    # head waiting for its frame, four contexts behind it
    waiting = [tb.make_job(1, "noisy", iterations=2) for _ in range(5)]
    for job in waiting:
        await tb.push(job)
    await tb.wait_state(lambda fields: fields["queue"] == 5)
    await tb.abort()
    for job in waiting:
        tb.expect_aborted(job)
    await settle_after(await tb.push(tb.make_job(1, "noisy", iterations=2)))

    # excess of a long frame draining
    long_job = tb.make_job(0, "noisy", iterations=20)
    await tb.push(long_job)
    beats = frame_beats(long_job.soft, long_job.tag, tb.rng)
    data, user, _ = beats[-1]
    excess = [(tb.rng.getrandbits(64), long_job.tag, index == 59) for index in range(60)]
    tb.source.gap = 0.5
    tb.source.send(beats[:-1] + [(data, user, False)] + excess)
    await wait_taken(tb, len(beats) + 20)
    await tb.abort()
    tb.expect_aborted(long_job)
    await tb.source.wait_idle()
    tb.source.gap = 0.0
    await settle_after(await tb.push(tb.make_job(1, "noisy", iterations=2)))

    # unknown frame draining with a job at the head
    head = tb.make_job(1, "noisy", iterations=2)
    await tb.push(head)
    stranger = (head.tag + 1) & 0xFF
    tb.source.gap = 0.5
    tb.source.send([(tb.rng.getrandbits(64), stranger | (SOF if index == 0 else 0), index == 39)
                    for index in range(40)])
    tb.discarded += 1
    await wait_taken(tb, 10)
    await tb.abort()
    tb.expect_aborted(head)
    await tb.source.wait_idle()
    tb.source.gap = 0.0
    await settle_after(await tb.push(tb.make_job(1, "noisy", iterations=2)))

    # one beat of the long code, then abort while its other columns are written as zeros
    short = tb.make_job(0, "noisy", iterations=4)
    await tb.push(short)
    data, user, _ = frame_beats(short.soft, short.tag, tb.rng)[0]
    tb.source.send([(data, user, True)])
    await wait_taken(tb, 1)
    watch = cocotb.start_soon(loading_at_abort(dut))
    await tb.abort()
    assert await watch, "zero fill over before the abort took effect"
    tb.expect_aborted(short)
    await settle_after(await tb.push(tb.make_job(0, "noisy", iterations=2)))


# RESET

@cocotb.test()
async def reset_in_access(dut):
    """Reset asserted during the access phase of a write, which is then abandoned."""
    tb = LdpcTb(dut, seed=706, watchdog_cycles=100_000)
    await tb.start(poll=False)
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_CODE_INVALID)
    for register, data in ((regs.IRQ_ENABLE, 0xF), (regs.CODE_SEL, 6), (regs.CTX_PUSH, 0)):
        count = len(tb.apb.transfers)
        async with tb.apb.lock:
            await RisingEdge(dut.clk_i)
            await FallingEdge(dut.clk_i)
            dut.psel_i.value = 1
            dut.penable_i.value = 0
            dut.pwrite_i.value = 1
            dut.paddr_i.value = register
            dut.pwdata_i.value = data
            dut.pstrb_i.value = 0xF
            await RisingEdge(dut.clk_i)
            await FallingEdge(dut.clk_i)
            dut.penable_i.value = 1
            await Timer(PERIOD_PS // 4, "ps")
            dut.rst_ni.value = 0
            await Timer(1, "ps")
            assert int(dut.pready_o.value) == 0, "PREADY high with reset asserted"
            await RisingEdge(dut.clk_i)
            await FallingEdge(dut.clk_i)
            for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i"):
                getattr(dut, name).value = 0
        assert len(tb.apb.transfers) == count, f"write of {register:#05x} completed in reset"
        await tb.reset()
        await tb.read_check(regs.IRQ_ENABLE, 0, "IRQ_ENABLE")
        await tb.read_check(regs.CODE_SEL, 0, "CODE_SEL")
        await tb.read_check(regs.STATE, 0, "STATE")
        await tb.read_check(regs.CNT_JOBS, 0, "CNT_JOBS")

    # the block takes a job normally afterwards
    await tb.load_code(0, codes.random_code(np.random.default_rng(706), **ONE_BEAT))
    job = await tb.push(tb.make_job(0, "noisy", iterations=2))
    tb.expect(job)
    tb.send_frame(job)
    await tb.drain()
    tb.check()
    await tb.check_counters()


# PYTEST

TESTS = ["code_counters", "counter_saturation", "every_z", "punctured_gearbox",
         "full_queue_head_leaves", "abort_at_head_start", "abort_front_states", "reset_in_access"]


@pytest.mark.parametrize("testcase", TESTS)
def test_ldpc_corners(testcase):
    ldpc_lib.run("test_ldpc_corners", testcase)
