import cocotb
import numpy as np
import pytest
from cocotb.triggers import RisingEdge

import ldpc_lib
from ldpc_lib import SOF, LdpcTb, codes, cycles_now, frame_beats, regs

OFFSETS = range(-2, 5)  # access edge minus the edge the frame's first beat is aimed at
LEAD = 12


async def offer_at(tb, beats, cycle):
    """Queue beats so that the first is offered for the edge cycle (the source is idle)."""
    while cycles_now() < cycle - 2:
        await RisingEdge(tb.dut.clk_i)
    tb.source.send(beats)


async def timed(tb, beats, register, data, offset):
    """Offer beats and complete one write offset edges after the edge the first beat is
    aimed at. Returns (write edge, edge the first beat was taken, record)."""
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
    return record.cycle, tb.source.taken[taken][0], record


@cocotb.test()
async def discard_same_cycle(dut):
    """CNT_DISCARDED cleared and FRAME_DISCARDED written with one in the cycle of a discard."""
    tb = LdpcTb(dut, seed=601, watchdog_cycles=100_000)
    await tb.start(poll=False)
    await tb.load_code(0, codes.random_code(np.random.default_rng(601), z=6, nb=5, mb=2))
    head = tb.make_job(0, "noisy", iterations=2)
    await tb.push(head)
    tb.expect(head)
    stranger = (head.tag + 1) & 0xFF
    await tb.cycles(20)

    same_cycle = {"counter": 0, "irq": 0}
    for kind, register, data in (("counter", regs.CNT_DISCARDED, 0),
                                 ("irq", regs.IRQ_STATUS, regs.IRQ_FRAME_DISCARDED)):
        for offset in OFFSETS:
            await tb.write(regs.CNT_DISCARDED, 0)
            await tb.write(regs.IRQ_STATUS, regs.IRQ_FRAME_DISCARDED)
            beats = [(tb.rng.getrandbits(64), stranger | SOF, True)]
            write, taken, _ = await timed(tb, beats, register, data, offset)
            await tb.cycles(4)
            if kind == "counter":
                value = await tb.read(regs.CNT_DISCARDED)
            else:
                value = (await tb.read(regs.IRQ_STATUS) & regs.IRQ_FRAME_DISCARDED) >> 2
            expected = int(write <= taken)
            assert value == expected, (
                f"{kind}: write at edge {write}, discarded beat taken at edge {taken}: reads "
                f"{value}, expected {expected}")
            same_cycle[kind] += write == taken
    assert all(same_cycle.values()), f"no write met the discard in its cycle: {same_cycle}"

    tb.discarded = await tb.read(regs.CNT_DISCARDED)
    tb.send_frame(head)
    await tb.drain()
    tb.check()
    await tb.check_counters()


@cocotb.test()
async def push_pending_same_cycle(dut):
    """A push with the tag of a job whose frame starts loading in the same cycle is refused."""
    tb = LdpcTb(dut, seed=602, watchdog_cycles=200_000)
    await tb.start(poll=False)
    await tb.load_code(0, codes.random_code(np.random.default_rng(602), z=6, nb=5, mb=2))
    met = 0
    for offset in OFFSETS:
        first = tb.make_job(0, "noisy", iterations=2)
        await tb.push(first)
        tb.expect(first)
        await tb.write(regs.CTX_JOB, regs.ctx_job(0, 2, False, first.tag))
        await tb.write(regs.CTX_MINSUM, regs.ctx_minsum(12, 0))
        await tb.cycles(20)
        beats = frame_beats(first.soft, first.tag, tb.rng)
        write, taken, record = await timed(tb, beats, regs.CTX_PUSH, 0, offset)
        refused = write <= taken
        assert record.slverr == refused, (
            f"push at edge {write}, frame of the same tag taken from edge {taken}: PSLVERR "
            f"{int(record.slverr)}, expected {int(refused)}")
        met += write == taken
        if refused:
            tb.refused += 1
        else:
            second = tb.make_job(0, "noisy", iterations=2, tag=first.tag)
            second.seq = tb.seq
            tb.seq = (tb.seq + 1) & 0xFF
            second.code = first.code
            tb.jobs.append(second)
            tb.expect(second)
            await tb.wait_statuses(1, limit=20_000)
            tb.send_frame(second)
        await tb.drain()
        tb.check()
        tb.forget()
    assert met, "no push met the start of a frame in its cycle"
    await tb.check_counters()


def layer_start(trace, back):
    """Index of the first write-back of the layer back layers from the end of a trace."""
    layers = []
    for index, (iteration, layer, _, _) in enumerate(trace):
        if not layers or layers[-1][0] != (iteration, layer):
            layers.append(((iteration, layer), index))
    return layers[-back][1]


def single_switch(outcomes):
    """True when the outcomes change value exactly once along the sweep."""
    return sum(1 for a, b in zip(outcomes, outcomes[1:]) if a != b) == 1


@cocotb.test()
async def abort_at_finish(dut):
    """Aborts one cycle apart around a frame's last write-back: dropped before, complete
    after, never an abort that lands after the last write-back."""
    tb = LdpcTb(dut, seed=603, watchdog_cycles=200_000)
    await tb.start(poll=False)
    await tb.load_code(0, codes.random_code(np.random.default_rng(603), z=8, nb=6, mb=2))
    outcomes = []
    table = []
    late = []
    for offset in range(32):
        job = tb.make_job(0, "noisy", iterations=2)
        await tb.push(job)
        tb.expect(job)
        tb.send_frame(job)
        start = await tb.wait_writebacks(job.tag, layer_start(job.trace, 2) + 1)
        record = await tb.apb.access_exact(True, regs.CTRL, 1, setup_cycle=start + 2 + offset)
        await tb.wait_statuses(1, limit=20_000)
        decoded = not (tb.statuses[0] >> 27) & 1
        if not decoded:
            tb.expect_aborted(job)
        ends = [event[0] for event in tb.wb.events if event[1] == job.tag]
        outcomes.append(decoded)
        table.append(f"abort edge {record.cycle}, last write-back edge {ends[-1]}: "
                     + ("decoded" if decoded else "ABORTED"))
        late.extend(line for line in table[-1:] if not decoded and record.cycle >= ends[-1])
        await tb.drain()
        tb.check()
        tb.forget()
    assert single_switch(outcomes), "outcomes along the sweep:\n" + "\n".join(table)
    assert not late, ("aborts that land after the last write-back dropped the frame:\n"
                      + "\n".join(late))


@cocotb.test()
async def code_write_at_status(dut):
    """Code writes one cycle apart around a job's status: refused while it is counted,
    accepted after, and a refused write changes nothing."""
    tb = LdpcTb(dut, seed=604, watchdog_cycles=200_000)
    await tb.start(poll=False)
    code = codes.random_code(np.random.default_rng(604), z=8, nb=6, mb=2)
    outcomes = []
    for offset in range(16):
        await tb.load_code(0, code)
        tb.sink.set_hold(True)
        job = tb.make_job(0, "noisy", iterations=2)
        await tb.push(job)
        tb.expect(job)
        tb.send_frame(job)
        await tb.wait_writebacks(job.tag, len(job.trace))
        await tb.cycles(30)
        before = await tb.check_slot(0, jobs=1)
        base = cycles_now()
        writer = cocotb.start_soon(tb.apb.access_exact(
            True, regs.CODE_ENTRY, regs.code_entry(0, 0, True), setup_cycle=base + 3 + offset))
        while cycles_now() < base + 8:
            await RisingEdge(dut.clk_i)
        tb.sink.set_hold(False)
        record = await writer
        if record.slverr:
            await tb.check_slot(0, what="after a refused write")
        else:
            tb.slots[0].append(0, 0, True)
            tb.slot_codes.pop(0, None)
            fields = await tb.check_slot(0, what="after an accepted write")
            assert fields["entries"] == before["entries"] + 1
            assert record.cycle > tb.sink.frames[-1][-1].cycle, (
                f"code write at edge {record.cycle} accepted before the job's last beat at edge "
                f"{tb.sink.frames[-1][-1].cycle}")
        outcomes.append(record.slverr)
        await tb.drain()
        tb.check()
        tb.forget()
    assert single_switch(outcomes), f"refusals along the sweep: {outcomes}"


# PYTEST

TESTS = ["discard_same_cycle", "push_pending_same_cycle", "abort_at_finish",
         "code_write_at_status"]


@pytest.mark.parametrize("testcase", TESTS)
def test_ldpc_same_cycle(testcase):
    ldpc_lib.run("test_ldpc_same_cycle", testcase)
