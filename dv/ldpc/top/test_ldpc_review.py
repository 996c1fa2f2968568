import cocotb
import numpy as np
import pytest

import ldpc_lib
from ldpc_lib import LdpcTb, channel, codes, cycles_now, decoder, regs, transaction

ONE_BEAT = dict(z=2, nb=4, mb=1, p=0)  # four columns of two bits, eight values
EARLY_LIMIT = 8


def stop_iteration(result):
    return result.iterations if result.parity_ok else 0


def search_stops(tb, code, wanted, scale=12, offset=0, limit=160):
    """Noisy frames of a code that stop at each wanted iteration with early stop on (0 for
    no stop within the limit), found with the model."""
    encoder = tb.encoder(code)
    found = {}
    levels = np.linspace(6.5, 2.5, 17)
    for attempt in range(limit):
        ebn0 = float(levels[attempt % len(levels)])
        word = encoder.random_codeword(tb.np_rng)
        soft = channel.noisy_frame(tb.np_rng, code, word, ebn0_db=ebn0)[0].astype(np.int64)
        result = decoder.decode(code, soft, EARLY_LIMIT, True, scale, offset)
        found.setdefault(stop_iteration(result), soft)
        if wanted <= set(found):
            return found
    raise AssertionError(f"no frame found that stops at {sorted(wanted - set(found))} "
                         f"in {limit} attempts")


async def settle(tb):
    await tb.wait_statuses(len(tb.jobs), limit=50_000)
    await tb.cycles(16)
    await tb.pop_statuses()


# L1

@cocotb.test()
async def early_stop_each_iteration(dut):
    """Early stop at every iteration from 1 to the limit, always two frames in flight."""
    tb = LdpcTb(dut, seed=201, watchdog_cycles=300_000)
    await tb.start()
    await tb.load_code(0, codes.reference_code("5/6"))
    await tb.load_code(1, codes.reference_code("1/2"))
    stops = search_stops(tb, tb.slot_codes[0], set(range(2, EARLY_LIMIT + 1)) | {0})

    order = [8, 1, 7, 2, 6, 3, 5, 0, 4, 1]
    jobs = []
    for stop in order:
        if stop == 1:
            jobs.append(tb.make_job(1, "clean", iterations=EARLY_LIMIT, early_stop=True))
        else:
            jobs.append(tb.make_job(0, stops[stop], iterations=EARLY_LIMIT, early_stop=True))
    await tb.run_jobs(jobs, ahead=16)
    await tb.drain()
    tb.check()
    await tb.check_counters()

    for job in jobs[:-1]:
        own = [event[0] for event in tb.wb.events if event[1] == job.tag]
        others = [event[0] for event in tb.wb.events
                  if event[1] != job.tag and own[0] < event[0] < own[-1]]
        assert others, f"{job.text()} decoded with no other frame in flight"

    seen = {stop_iteration(job.result) for job in jobs}
    assert seen == set(range(EARLY_LIMIT + 1)), f"stops covered {sorted(seen)}"
    for job, word in zip(jobs, tb.statuses):
        fields = transaction.status_fields(word)
        assert fields["early_stop"] == (0 < stop_iteration(job.result) < EARLY_LIMIT)


# L2

async def abort_sweep(tb, code_slot, offsets, pair):
    """Aborts one cycle apart inside the second iteration, each followed by a one-beat job.

    With one frame in flight the core issues at most one entry a cycle, so consecutive
    offsets over more than a layer and the pipeline depth stop the issue after every count
    of a layer's entries.
    """
    aborted_total = 0
    for offset in offsets:
        victims = [tb.make_job(code_slot, "noisy", ebn0_db=2.0, iterations=6)
                   for _ in range(2 if pair else 1)]
        for job in victims:
            await tb.push(job)
            tb.expect(job)
            tb.send_frame(job)
        first_job = victims[0]
        sync = next(number for number, event in enumerate(first_job.trace) if event[0] == 2)
        await tb.wait_writebacks(first_job.tag, sync + 1)
        record = await tb.apb.access_exact(True, regs.CTRL, 1,
                                           setup_cycle=cycles_now() + 2 + offset)
        assert not record.slverr, "abort write refused"
        for job in victims:
            tb.expect_aborted(job)
            aborted_total += 1

        follow = tb.make_job(7, "noisy", iterations=3)
        await tb.push(follow)
        tb.expect(follow)
        tb.send_frame(follow)
        await settle(tb)
        written = sum(1 for event in tb.wb.events if event[1] == first_job.tag)
        tb.log.info("abort at offset %d: %d of %d write-backs", offset, written,
                    len(first_job.trace))
        tb.check()
        tb.forget()
    return aborted_total


@cocotb.test()
async def abort_in_layer(dut):
    """Abort after every count of entries of a layer, then a one-beat job into the core."""
    tb = LdpcTb(dut, seed=202, watchdog_cycles=400_000)
    await tb.start(poll=False)
    rng = np.random.default_rng(202)
    code = codes.random_code(rng, z=16, nb=12, mb=3, p=0, degree=8)
    await tb.load_code(0, code)
    await tb.load_code(7, codes.random_code(rng, **ONE_BEAT))
    assert tb.slot_codes[7].sent == 8
    degree = max(len(layer) for layer in code.layers)
    await abort_sweep(tb, 0, range(degree + 16), pair=False)
    await abort_sweep(tb, 0, range(0, 16, 3), pair=True)
    await tb.check_counters()


@cocotb.test()
async def early_stop_then_short_job(dut):
    """A frame stops early and a one-beat job takes its frame slot at once."""
    tb = LdpcTb(dut, seed=203, watchdog_cycles=300_000)
    await tb.start()
    rng = np.random.default_rng(203)
    await tb.load_code(0, codes.reference_code("5/6"))
    await tb.load_code(1, codes.reference_code("3/4"))
    await tb.load_code(2, codes.random_code(rng, **ONE_BEAT))
    stops = search_stops(tb, tb.slot_codes[1], {2, 3, 4})

    for stop in (1, 2, 3, 4):
        for busy_other in (True, False):
            jobs = []
            if busy_other:
                jobs.append(tb.make_job(0, "noisy", ebn0_db=2.0, iterations=10))
            if stop == 1:
                jobs.append(tb.make_job(1, "clean", iterations=8, early_stop=True))
            else:
                jobs.append(tb.make_job(1, stops[stop], iterations=8, early_stop=True))
            jobs.append(tb.make_job(2, "noisy", iterations=4))
            jobs.append(tb.make_job(2, "clean", iterations=2, early_stop=True))
            await tb.run_jobs(jobs, ahead=8)
            await tb.drain()
            tb.check()
            tb.forget()
    await tb.check_counters()


# L3

@cocotb.test()
async def descriptor_rewrite(dut):
    """A descriptor write after entries restarts the slot, so only the new entries count."""
    tb = LdpcTb(dut, seed=204, watchdog_cycles=200_000)
    await tb.start()
    rng = np.random.default_rng(204)
    large = codes.random_code(rng, z=40, nb=10, mb=4, p=1)
    small = codes.random_code(rng, z=8, nb=6, mb=2, p=0)

    # rewrite then commit: no entries left
    await tb.load_raw(0, large.descriptor(), large.entries, commit=False)
    await tb.code_write(regs.CODE_DESC, regs.code_desc(*small.descriptor()))
    fields = await tb.check_slot(0, what="after the rewrite")
    assert fields["entries"] == 0 and fields["state"] == codes.EMPTY
    await tb.code_write(regs.CODE_COMMIT, 0)
    fields = await tb.check_slot(0, what="after the commit")
    assert (fields["state"], fields["rule"]) == (codes.INVALID, codes.RULE_OPEN)

    # rewrite then entries that the old descriptor allowed and the new one does not
    await tb.load_raw(1, large.descriptor(), large.entries, commit=False)
    await tb.code_write(regs.CODE_DESC, regs.code_desc(*small.descriptor()))
    for column, shift, last in large.entries[:3]:
        await tb.code_write(regs.CODE_ENTRY, regs.code_entry(column, max(shift, 9), last))
        await tb.check_slot(1, what="after an entry")
    await tb.code_write(regs.CODE_COMMIT, 0)
    fields = await tb.check_slot(1, what="after the commit")
    assert fields["state"] == codes.INVALID and fields["rule"] in (codes.RULE_COLUMN,
                                                                    codes.RULE_SHIFT)

    # rewrite to an illegal descriptor after a VALID code
    await tb.load_code(2, small)
    await tb.code_write(regs.CODE_DESC, regs.code_desc(0, 6, 2, 0))
    await tb.code_write(regs.CODE_COMMIT, 0)
    fields = await tb.check_slot(2, what="after an illegal rewrite")
    assert (fields["state"], fields["rule"]) == (codes.INVALID, codes.RULE_DESCRIPTOR)
    tb.slot_codes.pop(2, None)

    # rewrite then the small code's own entries: the slot decodes the small code
    await tb.load_raw(3, large.descriptor(), large.entries, commit=False)
    await tb.load_code(3, small)

    jobs = [tb.make_job(0, None), tb.make_job(1, None), tb.make_job(2, None),
            tb.make_job(3, "noisy", iterations=4), tb.make_job(3, "clean", iterations=2)]
    await tb.run_jobs(jobs, ahead=8)
    await tb.drain()
    tb.check()
    for job in jobs[:3]:
        assert transaction.status_fields(job.status)["config_error"]


@cocotb.test()
async def commit_open_layer(dut):
    """A commit whose last entry leaves its layer open is INVALID with rule 8."""
    tb = LdpcTb(dut, seed=205, watchdog_cycles=200_000)
    await tb.start()
    rng = np.random.default_rng(205)
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_CODE_INVALID)
    cases = []

    # last flag dropped from the final entry, which is the only use of its column
    code = codes.random_code(rng, z=12, nb=8, mb=3)
    entries = list(code.entries)
    entries[-1] = entries[-1][:2] + (False,)
    cases.append((code.descriptor(), entries))

    # every layer closed, then an open layer that brings the last unused column
    code = codes.random_code(rng, z=9, nb=7, mb=2)
    column = code.entries[-1][0]
    cases.append(((code.z, code.nb + 1, code.mb, code.p),
                  code.entries + [(code.nb, 0, False), (column, 1, False)]))

    for slot, (descriptor, entries) in enumerate(cases):
        fields = await tb.load_raw(slot, descriptor, entries)
        assert (fields["state"], fields["rule"]) == (codes.INVALID, codes.RULE_OPEN), fields
        status = await tb.read(regs.IRQ_STATUS)
        assert status & regs.IRQ_CODE_INVALID, "CODE_INVALID not flagged"
        assert int(dut.irq_o.value) == 1, "irq_o low with CODE_INVALID enabled"
        await tb.write(regs.IRQ_STATUS, regs.IRQ_CODE_INVALID)
        assert not await tb.read(regs.IRQ_STATUS) & regs.IRQ_CODE_INVALID
    await tb.write(regs.IRQ_ENABLE, 0)

    # the slots reject jobs and the stream goes on to the next legal job
    await tb.load_code(5, codes.random_code(rng, z=10, nb=6, mb=2))
    jobs = [tb.make_job(0, None), tb.make_job(1, None), tb.make_job(5, "noisy", iterations=3)]
    await tb.run_jobs(jobs, ahead=4)
    await tb.drain()
    tb.check()


# L5

@cocotb.test()
async def odd_k(dut):
    """K not a multiple of 8 or of 64: TKEEP marks the bytes holding bits, pad bits zero."""
    tb = LdpcTb(dut, seed=206, watchdog_cycles=200_000)
    await tb.start()
    rng = np.random.default_rng(206)
    shapes = [dict(z=5, nb=4, mb=1),      # K 15
              dict(z=1, nb=2, mb=1),      # K 1
              dict(z=5, nb=9, mb=1),      # K 40
              dict(z=7, nb=12, mb=3),     # K 63
              dict(z=13, nb=7, mb=2),     # K 65
              dict(z=64, nb=3, mb=1),     # K 128
              dict(z=95, nb=11, mb=4, p=3)]  # K 665
    tb.sink.busy = 0.3
    for first in range(0, len(shapes), 4):
        jobs = []
        for slot, shape in enumerate(shapes[first:first + 4]):
            code = await tb.load_code(slot, codes.random_code(rng, **shape))
            assert code.k == shape["z"] * (shape["nb"] - shape["mb"])
            jobs += [tb.make_job(slot, "noisy", iterations=3),
                     tb.make_job(slot, "clean", iterations=2, early_stop=True)]
        await tb.run_jobs(jobs, ahead=6)
        await tb.drain()
        tb.check()
        tb.forget()


# PYTEST

TESTS = ["early_stop_each_iteration", "abort_in_layer", "early_stop_then_short_job",
         "descriptor_rewrite", "commit_open_layer", "odd_k"]


@pytest.mark.parametrize("testcase", TESTS)
def test_ldpc_review(testcase):
    ldpc_lib.run("test_ldpc_review", testcase)
