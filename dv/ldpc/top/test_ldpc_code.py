import cocotb
import numpy as np
import pytest

import ldpc_lib
from ldpc_lib import LdpcTb, codes, regs, transaction

RW_MASKS = {
    regs.IRQ_ENABLE: 0x0000000F,
    regs.CTX_JOB: 0xFF013F07,
    regs.CTX_MINSUM: 0x00000F1F,
    regs.CODE_SEL: 0x00000007,
}
WRITE_ONLY = (regs.CTRL, regs.CTX_PUSH, regs.CODE_ENTRY, regs.CODE_COMMIT)
UNMAPPED = (0x018, 0x01C, 0x028, 0x034, 0x03C, 0x044, 0x04C, 0x060, 0x0FC, 0x118, 0x200,
            0x800, 0xFFC)


async def check_reset_values(tb):
    await tb.read_check(regs.ID, regs.ID_VALUE, "ID")
    await tb.read_check(regs.BUILD, regs.build_word(ldpc_lib.LANES), "BUILD")
    for addr in (regs.STATE, regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.CTX_JOB, regs.CTX_MINSUM,
                 regs.CNT_JOBS, regs.CNT_REFUSED, regs.CNT_DISCARDED, regs.CNT_EARLY,
                 regs.CODE_SEL, regs.CODE_SLOTS):
        await tb.read_check(addr, 0)
    for slot in range(regs.CODE_SLOT_COUNT):
        await tb.write(regs.CODE_SEL, slot)
        await tb.read_check(regs.CODE_STATE, 0, f"CODE_STATE of slot {slot}")
        await tb.read_check(regs.CODE_DESC, 0, f"CODE_DESC of slot {slot}")
    await tb.write(regs.CODE_SEL, 0)
    assert int(tb.dut.irq_o.value) == 0, "irq_o high after reset"


@cocotb.test()
async def registers(dut):
    """Reset values, read-back masks, refused accesses and the interrupt."""
    tb = LdpcTb(dut, seed=301, watchdog_cycles=100_000)
    await tb.start(poll=False)
    await check_reset_values(tb)

    # read-back masks
    for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0):
        for addr, mask in RW_MASKS.items():
            await tb.write(addr, pattern)
            await tb.read_check(addr, pattern & mask, f"{addr:#05x} after {pattern:#x}")

    # read-only registers ignore writes, write-only ones read zero
    await tb.write(regs.STAT_POP, 0xFFFFFFFF)
    for addr in (regs.ID, regs.BUILD, regs.STATE, regs.CODE_STATE, regs.CODE_SLOTS):
        await tb.write(addr, 0xFFFFFFFF)
    await tb.read_check(regs.ID, regs.ID_VALUE, "ID after a write")
    await tb.read_check(regs.BUILD, regs.build_word(ldpc_lib.LANES), "BUILD after a write")
    await tb.read_check(regs.STATE, 0, "STATE after a write")
    for addr in WRITE_ONLY:
        await tb.read_check(addr, 0)
    await tb.read(regs.STAT_POP, expect_error=True)

    # unmapped, unaligned and partial-strobe accesses fail and change nothing
    await tb.write(regs.CTX_JOB, 0x12010203)
    for addr in UNMAPPED:
        await tb.read(addr, expect_error=True)
        await tb.write(addr, 0xFFFFFFFF, expect_error=True)
    for addr in (regs.CTX_JOB + 1, regs.CTX_JOB + 2, regs.CTX_JOB + 3):
        await tb.write(addr, 0xFFFFFFFF, expect_error=True)
        await tb.read(addr, expect_error=True)
    for strb in (0x0, 0x1, 0x7, 0xE):
        await tb.write(regs.CTX_JOB, 0xFFFFFFFF, strb=strb, expect_error=True)
    await tb.read_check(regs.CTX_JOB, 0x12010203, "CTX_JOB after refused writes")
    await tb.read(regs.ID + 1, expect_error=True)

    # interrupt: a refused push with PUSH_REFUSED enabled, masked and cleared
    await tb.load_code(0, codes.random_code(np.random.default_rng(301), z=4, nb=3, mb=1))
    job = tb.make_job(0, "noisy", iterations=2)
    await tb.push(job)
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_PUSH_REFUSED)
    await tb.push(tb.make_job(0, None, tag=job.tag), refused=True)
    assert await tb.read(regs.IRQ_STATUS) == regs.IRQ_PUSH_REFUSED
    assert int(dut.irq_o.value) == 1, "irq_o low with PUSH_REFUSED enabled"
    await tb.write(regs.IRQ_ENABLE, 0)
    await tb.cycles(2)
    assert int(dut.irq_o.value) == 0, "irq_o high with PUSH_REFUSED masked"
    await tb.write(regs.IRQ_STATUS, regs.IRQ_PUSH_REFUSED)
    assert await tb.read(regs.IRQ_STATUS) == 0

    # STATUS_READY follows the status FIFO and cannot be cleared
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_STATUS_READY)
    tb.expect(job)
    tb.send_frame(job)
    await tb.wait_state(lambda fields: fields["status"] == 1, what="one status")
    await tb.write(regs.IRQ_STATUS, 0xF)
    assert await tb.read(regs.IRQ_STATUS) == regs.IRQ_STATUS_READY
    await tb.cycles(2)
    assert int(dut.irq_o.value) == 1, "irq_o low with STATUS_READY enabled"
    await tb.pop_statuses()
    await tb.cycles(2)
    assert await tb.read(regs.IRQ_STATUS) == 0
    assert int(dut.irq_o.value) == 0, "irq_o high with the status FIFO empty"
    await tb.drain()
    tb.check()
    await tb.check_counters()

    # counters clear on a write
    await tb.clear_counters()
    await tb.check_counters()


def rule_cases(rng):
    """(rule, descriptor, entries) with each rule broken alone."""
    cases = []
    bases = {rule: codes.random_code(rng, z=int(rng.integers(3, 40)), nb=int(rng.integers(6, 20)),
                                     mb=int(rng.integers(2, 5)))
             for rule in range(1, 11)}
    bases[codes.RULE_DEGREE_HIGH] = codes.random_code(rng, z=11, nb=28, mb=2)
    bases[codes.RULE_ENTRIES] = codes.random_code(rng, z=6, nb=30, mb=12, entries=128)
    for rule, base in bases.items():
        for _ in range(20):
            try:
                cases.append((rule, *codes.break_rule(rng, base, rule)))
                break
            except ValueError:
                continue
        else:
            raise AssertionError(f"could not break rule {rule} alone")
    return cases


@cocotb.test()
async def code_rules(dut):
    """Each rule broken alone, CODE_STATE after every write, then a job on each slot."""
    tb = LdpcTb(dut, seed=302, watchdog_cycles=300_000)
    await tb.start()
    rng = np.random.default_rng(302)
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_CODE_INVALID)

    # every descriptor field out of range
    descriptors = [(0, 6, 2, 0), (97, 6, 2, 0), (127, 6, 2, 0), (8, 1, 1, 0), (8, 33, 2, 0),
                   (8, 40, 2, 0), (8, 6, 0, 0), (8, 20, 17, 0), (8, 6, 6, 0), (8, 6, 7, 0),
                   (8, 6, 3, 3), (8, 4, 2, 2)]
    for descriptor in descriptors:
        fields = await tb.load_raw(0, descriptor, [(0, 0, False), (1, 0, True)])
        assert (fields["state"], fields["rule"]) == (codes.INVALID, codes.RULE_DESCRIPTOR), (
            f"descriptor {descriptor}: {fields}")

    # no descriptor since reset: entries or a commit alone
    fields = await tb.load_raw(6, None, [(0, 0, False), (1, 0, True)], describe=False)
    assert (fields["state"], fields["rule"]) == (codes.INVALID, codes.RULE_DESCRIPTOR), fields
    fields = await tb.load_raw(7, None, [], describe=False)
    assert (fields["state"], fields["rule"]) == (codes.INVALID, codes.RULE_DESCRIPTOR), fields

    # each rule alone, checked after every write
    rejected_slots = []
    for number, (rule, z, nb, mb, p, entries) in enumerate(rule_cases(rng)):
        slot = number % regs.CODE_SLOT_COUNT
        await tb.select(slot)
        await tb.code_write(regs.CODE_DESC, regs.code_desc(z, nb, mb, p))
        await tb.check_slot(slot, what=f"rule {rule}, descriptor")
        for index, (column, shift, last) in enumerate(entries):
            await tb.code_write(regs.CODE_ENTRY, regs.code_entry(column, shift, last))
            if index < 8 or index >= len(entries) - 4 or tb.slots[slot].rule:
                await tb.check_slot(slot, what=f"rule {rule}, entry {index}")
        await tb.code_write(regs.CODE_COMMIT, 0)
        fields = await tb.check_slot(slot, what=f"rule {rule}, commit")
        assert (fields["state"], fields["rule"]) == (codes.INVALID, rule), (
            f"rule {rule} broken alone: {fields}")
        assert await tb.read(regs.IRQ_STATUS) & regs.IRQ_CODE_INVALID
        await tb.write(regs.IRQ_STATUS, regs.IRQ_CODE_INVALID)
        assert not await tb.read(regs.IRQ_STATUS) & regs.IRQ_CODE_INVALID
        if rule == codes.RULE_ENTRIES:
            assert fields["entries"] == codes.MAX_ENTRIES, "entries past 128 stored"
        if slot not in rejected_slots:
            rejected_slots.append(slot)

    # the lowest rule of one entry, and the first rule of several entries
    await tb.load_raw(0, (8, 6, 2, 0), [(7, 9, False)], commit=False)
    assert (await tb.check_slot(0))["rule"] == codes.RULE_COLUMN
    await tb.load_raw(1, (8, 6, 2, 0), [(1, 9, False), (6, 0, False), (1, 0, True)])
    assert (await tb.check_slot(1))["rule"] == codes.RULE_SHIFT

    slots_word = await tb.read(regs.CODE_SLOTS)
    for slot in range(regs.CODE_SLOT_COUNT):
        assert (slots_word >> (2 * slot)) & 3 == tb.slots[slot].state, (
            f"CODE_SLOTS {slots_word:#06x}, slot {slot}")
    await tb.write(regs.IRQ_ENABLE, 0)

    # jobs on the INVALID slots are rejected; a VALID slot made EMPTY by an append too
    code = codes.random_code(rng, z=10, nb=6, mb=2)
    await tb.load_code(7, code)
    await tb.load_code(6, code)
    await tb.select(6)
    await tb.code_write(regs.CODE_ENTRY, regs.code_entry(0, 0, True))
    assert (await tb.check_slot(6))["state"] == codes.EMPTY
    jobs = [tb.make_job(slot, None) for slot in rejected_slots[:6]] + [tb.make_job(6, None)]
    jobs.append(tb.make_job(7, "noisy", iterations=3))
    await tb.run_jobs(jobs, ahead=10)
    await tb.drain()
    tb.check()
    for job in jobs[:-1]:
        assert transaction.status_fields(job.status)["config_error"]


@cocotb.test()
async def code_write_in_use(dut):
    """Writes to a slot with jobs are refused and change nothing; the job count follows."""
    tb = LdpcTb(dut, seed=303, watchdog_cycles=200_000)
    await tb.start()
    rng = np.random.default_rng(303)
    code = codes.random_code(rng, z=24, nb=10, mb=4, p=1)
    other = codes.random_code(rng, z=5, nb=4, mb=2)
    await tb.load_code(2, code)
    await tb.load_code(3, other)

    jobs = [tb.make_job(2, "noisy", iterations=3) for _ in range(3)]
    jobs.append(tb.make_job(2, "noisy", iterations=40))  # CONFIG_ERROR, counted all the same
    for job in jobs:
        await tb.push(job)
        tb.expect_auto(job)
    await tb.select(2)
    before = await tb.check_slot(2, jobs=4, what="with four jobs")
    await tb.code_write(regs.CODE_DESC, regs.code_desc(*other.descriptor()), in_use=True)
    await tb.code_write(regs.CODE_ENTRY, regs.code_entry(0, 0, True), in_use=True)
    await tb.code_write(regs.CODE_COMMIT, 0, in_use=True)
    await tb.read_check(regs.CODE_DESC, regs.code_desc(*code.descriptor()), "CODE_DESC")
    after = await tb.check_slot(2, jobs=4, what="after refused writes")
    assert after == before

    # other slots and CODE_SEL stay writable
    await tb.select(3)
    await tb.check_slot(3, jobs=0)
    await tb.load_code(4, other)
    await tb.select(2)

    for job in jobs[:3]:
        tb.send_frame(job)
    await tb.drain()
    tb.check()
    await tb.select(2)
    await tb.check_slot(2, jobs=0, what="after the statuses")
    await tb.load_code(2, other)
    tb.forget()
    jobs = [tb.make_job(2, "noisy", iterations=2), tb.make_job(4, "noisy", iterations=2)]
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.check()


@cocotb.test()
async def config_errors(dut):
    """CONFIG_ERROR for each cause alone; rejected jobs never touch the stream."""
    tb = LdpcTb(dut, seed=304, watchdog_cycles=200_000)
    await tb.start()
    rng = np.random.default_rng(304)
    await tb.load_code(0, codes.random_code(rng, z=16, nb=8, mb=3))
    await tb.load_raw(1, (16, 8, 3, 0), [(0, 0, True)])  # INVALID, rule 7
    causes = [dict(slot=5), dict(slot=1), dict(iterations=0), dict(iterations=33),
              dict(iterations=63), dict(scale=0), dict(scale=17), dict(scale=31)]
    jobs = []
    for cause in causes:
        fields = dict(slot=0, iterations=3, scale=12)
        fields.update(cause)
        slot = fields.pop("slot")
        job = tb.make_job(0, "noisy", **fields)
        job.slot = slot
        job.note = f"cause {cause}"
        jobs += [job, tb.make_job(0, "noisy", iterations=2)]
    for job in jobs:
        await tb.push(job)
        tb.expect_auto(job)
        if tb.legal(job):
            tb.send_frame(job)
    await tb.drain()
    tb.check()
    await tb.check_counters()
    for job in jobs[::2]:
        fields = transaction.status_fields(job.status)
        assert fields["config_error"] and fields["iterations"] == 0, job.text()


# PYTEST

TESTS = ["registers", "code_rules", "code_write_in_use", "config_errors"]


@pytest.mark.parametrize("testcase", TESTS)
def test_ldpc_code(testcase):
    ldpc_lib.run("test_ldpc_code", testcase)
