import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster

from common.runner import run

# Register offsets and fields of the interface specification
ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATE = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
CTX_N = 0x020
CTX_P01 = 0x024
CTX_P23 = 0x028
CTX_MASK = 0x02C
CTX_CFG = 0x030
CTX_MODE = 0x034
CTX_PUSH = 0x038
STAT_POP = 0x040
CNT_JOBS = 0x050
CNT_REFUSED = 0x054
CNT_DISCARDED = 0x058
CNT_EARLY = 0x05C
GATEWAY_REGS = [0x080, 0x084, 0x088, 0x08C, 0x090, 0x094]
MAPPED = [ID, BUILD, CTRL, STATE, IRQ_STATUS, IRQ_ENABLE, CTX_N, CTX_P01, CTX_P23, CTX_MASK, CTX_CFG,
          CTX_MODE, CTX_PUSH, STAT_POP, CNT_JOBS, CNT_REFUSED, CNT_DISCARDED, CNT_EARLY, *GATEWAY_REGS]
CONTEXT_MASKS = {
    CTX_N: 0x1FFF,
    CTX_P01: 0x0FFF0FFF,
    CTX_P23: 0x0FFF0FFF,
    CTX_MASK: 0xFFFFFFFF,
    CTX_CFG: 0x1F1F1F3F,
    CTX_MODE: 0xFF1F,
}
QUEUE_DEPTH = 64
STATUS_DEPTH = 16

# ctx_t fields from the least significant bit up
CTX_FIELDS = [("n", 13), ("p0", 12), ("p1", 12), ("p2", 12), ("p3", 12), ("mask", 32), ("mask_len", 6),
              ("iterations", 5), ("scale", 5), ("windows", 5), ("log_map", 1), ("crc_mode", 2),
              ("early_stop", 1), ("reencode", 1), ("tag", 8)]


def unpack_ctx(value):
    fields = {}
    for name, width in CTX_FIELDS:
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def context_words(tag, rng):
    """Register words of a random context and the fields they should produce."""
    fields = dict(n=rng.randrange(1 << 13), p0=rng.randrange(4096), p1=rng.randrange(4096),
                  p2=rng.randrange(4096), p3=rng.randrange(4096), mask=rng.getrandbits(32),
                  mask_len=rng.randrange(64), iterations=rng.randrange(32), scale=rng.randrange(32),
                  windows=rng.randrange(32), log_map=rng.randrange(2), crc_mode=rng.randrange(4),
                  early_stop=rng.randrange(2), reencode=rng.randrange(2), tag=tag)
    # Reserved bits are written with ones and must be dropped.
    words = {
        CTX_N: fields["n"] | 0xFFFFE000,
        CTX_P01: fields["p0"] | fields["p1"] << 16 | 0xF000F000,
        CTX_P23: fields["p2"] | fields["p3"] << 16 | 0xF000F000,
        CTX_MASK: fields["mask"],
        CTX_CFG: fields["mask_len"] | fields["iterations"] << 8 | fields["scale"] << 16
        | fields["windows"] << 24 | 0xE0E0E0C0,
        CTX_MODE: fields["log_map"] | fields["crc_mode"] << 1 | fields["early_stop"] << 3
        | fields["reencode"] << 4 | tag << 8 | 0xFFFF00E0,
    }
    return words, fields


def status_word(rng, early=None):
    word = rng.getrandbits(31)
    if early is not None:
        word = (word & ~(1 << 23)) | (int(early) << 23)
    return word


class Bench:
    def __init__(self, dut):
        self.dut = dut
        bus = Apb4Bus(dut, signals={name: f"apb_{name}" for name in
                                    ["psel", "penable", "pwrite", "paddr", "pwdata", "pready",
                                     "prdata", "pstrb", "pprot", "pslverr"]})
        self.apb = ApbMaster(bus, dut.clk_i)
        self.apb.return_int = True
        self.rng = random.Random(5)

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, error=False, strb=-1):
        await self.apb.write(addr, data, strb=strb, error_expected=error)

    async def push_context(self, tag, error=False):
        words, fields = context_words(tag, self.rng)
        for addr, word in words.items():
            await self.write(addr, word)
        await self.write(CTX_PUSH, self.rng.getrandbits(32), error=error)
        return fields

    async def pop_queue(self):
        """Takes the queue head as setup would and returns (ctx fields, seq, aborted)."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        for _ in range(10):
            if int(dut.ctx_valid_o.value):
                break
            await FallingEdge(dut.clk_i)
        assert int(dut.ctx_valid_o.value), "queue head not shown"
        entry = (unpack_ctx(int(dut.ctx_o.value)), int(dut.seq_o.value), int(dut.ctx_aborted_o.value))
        dut.ctx_ready_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.ctx_ready_i.value = 0
        return entry

    async def pulse(self, name, value=None, tag_name=None):
        dut = self.dut
        await FallingEdge(self.dut.clk_i)
        getattr(dut, name).value = 1
        if tag_name is not None:
            getattr(dut, tag_name).value = value
        await FallingEdge(self.dut.clk_i)
        getattr(dut, name).value = 0

    async def post_status(self, word):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.status_valid_i.value = 1
        dut.status_i.value = word
        await RisingEdge(dut.clk_i)
        while not int(dut.status_ready_o.value):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.status_valid_i.value = 0

    async def pending(self, tag):
        self.dut.query_tag_i.value = tag
        await FallingEdge(self.dut.clk_i)
        return int(self.dut.query_pending_o.value)


async def start(dut):
    dut.rst_ni.value = 0
    for name in ["ctx_ready_i", "setup_release_i", "setup_release_tag_i", "setup_handoff_i",
                 "load_release_i", "load_release_tag_i", "query_tag_i", "status_valid_i", "status_i",
                 "discard_i", "busy_i", "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr",
                 "apb_pwdata", "apb_pstrb", "apb_pprot"]:
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    return Bench(dut)


@cocotb.test()
async def register_map(dut):
    """ID, BUILD, context registers with reserved bits, read-only writes, unmapped offsets and bad strobes."""
    bench = await start(dut)
    assert await bench.read(ID) == 0x47520100
    assert await bench.read(BUILD) == 8 | 1 << 8 | QUEUE_DEPTH << 16 | STATUS_DEPTH << 24

    for addr, mask in CONTEXT_MASKS.items():
        assert await bench.read(addr) == 0, f"context register {addr:#x} not cleared by reset"
        value = bench.rng.getrandbits(32)
        await bench.write(addr, value)
        assert await bench.read(addr) == value & mask, f"context register {addr:#x}"

    # Read-only registers ignore writes without error, write-only ones read zero.
    await bench.write(ID, 0)
    await bench.write(BUILD, 0)
    await bench.write(STATE, 0xFFFFFFFF)
    assert await bench.read(ID) == 0x47520100
    assert await bench.read(CTRL) == 0
    assert await bench.read(CTX_PUSH) == 0
    assert int(dut.ctx_valid_o.value) == 0, "read of CTX_PUSH pushed a context"

    # Gateway registers read zero and ignore writes in the payload build.
    for addr in GATEWAY_REGS:
        await bench.write(addr, 0xFFFFFFC0)
        assert await bench.read(addr) == 0, f"gateway register {addr:#x}"

    # Unmapped and unaligned offsets fail with zero data.
    unmapped = [0x018, 0x01C, 0x03C, 0x044, 0x04C, 0x060, 0x07C, 0x098, 0xFFC, 0x021, 0x036]
    unmapped += [bench.rng.randrange(0x100, 0x1000) & ~3 for _ in range(10)]
    for addr in unmapped:
        assert addr not in MAPPED
        assert await bench.read(addr, error=True) == 0, f"unmapped read {addr:#x}"
        await bench.write(addr, 0xFFFFFFFF, error=True)

    # A write with partial strobes fails and changes nothing.
    before = await bench.read(CTX_MASK)
    for strb in (0x0, 0x1, 0x7, 0xE):
        await bench.write(CTX_MASK, ~before & 0xFFFFFFFF, error=True, strb=strb)
    assert await bench.read(CTX_MASK) == before
    await bench.write(CTX_PUSH, 0, error=True, strb=0x3)
    assert await bench.read(STATE) & 0x7F == 0, "partial-strobe push reached the queue"


@cocotb.test()
async def push_and_pending(dut):
    """Push copies the context, sequence numbers count accepted pushes, refusals for pending tags and a full queue."""
    bench = await start(dut)
    seq = 0
    fields = await bench.push_context(tag=7)
    ctx, got_seq, aborted = await bench.pop_queue()
    assert ctx == fields and got_seq == seq and not aborted
    seq += 1
    assert await bench.pending(7) == 1

    # Same tag while pending: refused, counted, flagged, sequence untouched.
    await bench.push_context(tag=7, error=True)
    assert await bench.read(CNT_REFUSED) == 1
    assert await bench.read(IRQ_STATUS) & 0x2
    assert await bench.read(STATE) & 0x7F == 0

    # The loader releases it and the push goes through with the next sequence number.
    await bench.pulse("load_release_i", 7, "load_release_tag_i")
    assert await bench.pending(7) == 0
    fields = await bench.push_context(tag=7)
    ctx, got_seq, _ = await bench.pop_queue()
    assert ctx == fields and got_seq == seq
    seq += 1

    # Setup rejects it and releases the tag.
    await bench.pulse("setup_release_i", 7, "setup_release_tag_i")
    await bench.pulse("setup_handoff_i")
    assert await bench.pending(7) == 0

    # Fill the queue, then one more push is refused.
    tags = list(range(100, 100 + QUEUE_DEPTH))
    for tag in tags:
        await bench.push_context(tag)
    assert await bench.read(STATE) & 0x7F == QUEUE_DEPTH
    await bench.push_context(tag=250, error=True)
    assert await bench.read(CNT_REFUSED) == 2
    assert await bench.pending(250) == 0
    for index, tag in enumerate(tags):
        ctx, got_seq, aborted = await bench.pop_queue()
        assert ctx["tag"] == tag and got_seq == (seq + index) & 0xFF and not aborted
        await bench.pulse("setup_handoff_i")
    assert await bench.read(STATE) & 0x7F == 0

    # Counter write clears it, IRQ_STATUS bit 1 clears on one.
    await bench.write(CNT_REFUSED, 0x1234)
    assert await bench.read(CNT_REFUSED) == 0
    await bench.write(IRQ_STATUS, 0x2)
    assert await bench.read(IRQ_STATUS) & 0x2 == 0


@cocotb.test()
async def status_pop(dut):
    """STAT_POP on an empty FIFO, statuses in order, STATUS_READY, interrupt, job and early-stop counters."""
    bench = await start(dut)
    assert await bench.read(STAT_POP, error=True) == 0
    assert await bench.read(IRQ_STATUS) == 0
    assert int(dut.irq_o.value) == 0

    words = [status_word(bench.rng, early=index % 3 == 0) for index in range(STATUS_DEPTH)]
    for word in words:
        await bench.post_status(word)
    assert (await bench.read(STATE) >> 8) & 0x1F == STATUS_DEPTH
    assert int(dut.status_ready_o.value) == 0, "status FIFO takes a word when full"
    assert await bench.read(IRQ_STATUS) == 0x1
    await bench.write(IRQ_STATUS, 0x1)
    assert await bench.read(IRQ_STATUS) == 0x1, "STATUS_READY cleared by a write"
    assert int(dut.irq_o.value) == 0
    await bench.write(IRQ_ENABLE, 0x1)
    await ClockCycles(dut.clk_i, 3)
    assert int(dut.irq_o.value) == 1
    assert await bench.read(CNT_JOBS) == STATUS_DEPTH
    assert await bench.read(CNT_EARLY) == sum(1 for word in words if word >> 23 & 1)

    for word in words:
        assert await bench.read(STAT_POP) == word
    assert await bench.read(STAT_POP, error=True) == 0
    await ClockCycles(dut.clk_i, 3)
    assert int(dut.irq_o.value) == 0
    assert await bench.read(IRQ_STATUS) == 0

    # Discarded bursts: counter, sticky flag and interrupt.
    for _ in range(3):
        await bench.pulse("discard_i")
    assert await bench.read(CNT_DISCARDED) == 3
    assert await bench.read(IRQ_STATUS) == 0x4
    await bench.write(IRQ_ENABLE, 0x4)
    await ClockCycles(dut.clk_i, 3)
    assert int(dut.irq_o.value) == 1
    await bench.write(IRQ_STATUS, 0xF)
    await ClockCycles(dut.clk_i, 3)
    assert int(dut.irq_o.value) == 0
    assert await bench.read(IRQ_ENABLE) == 0x4


@cocotb.test()
async def counters_saturate(dut):
    """Counters stop at all ones."""
    bench = await start(dut)
    dut.u_regs.cnt_discarded_q.value = 0xFFFFFFFE
    await ClockCycles(dut.clk_i, 1)
    for _ in range(3):
        await bench.pulse("discard_i")
    assert await bench.read(CNT_DISCARDED) == 0xFFFFFFFF
    await bench.write(CNT_DISCARDED, 0)
    assert await bench.read(CNT_DISCARDED) == 0


@cocotb.test()
async def abort_marks_queue(dut):
    """CTRL.ABORT marks every queued context, clears pending tags and ignores setup releases of stale records."""
    bench = await start(dut)
    for tag in (1, 2, 3):
        await bench.push_context(tag)
    # setup holds context 1
    ctx, seq, aborted = await bench.pop_queue()
    assert ctx["tag"] == 1 and not aborted

    await bench.write(CTRL, 0x1)
    await ClockCycles(dut.clk_i, 2)
    assert await bench.pending(2) == 0 and await bench.pending(3) == 0 and await bench.pending(1) == 0

    # Software reuses tags 1 and 2 at once.
    await bench.push_context(1)
    await bench.push_context(2)

    # Setup drops its record and releases tag 1, which must not touch the new context's tag.
    await bench.pulse("setup_release_i", 1, "setup_release_tag_i")
    await bench.pulse("setup_handoff_i")
    assert await bench.pending(1) == 1, "stale release cleared a tag pushed after the abort"

    expected = [(2, True), (3, True), (1, False), (2, False)]
    for tag, marked in expected:
        ctx, seq, aborted = await bench.pop_queue()
        assert (ctx["tag"], bool(aborted)) == (tag, marked), f"tag {ctx['tag']} aborted {aborted}"
        if marked:
            await bench.pulse("setup_release_i", tag, "setup_release_tag_i")
        await bench.pulse("setup_handoff_i")
    assert await bench.pending(1) == 1 and await bench.pending(2) == 1
    assert await bench.pending(3) == 0

    # An abort with nothing queued has no effect on later pushes.
    await bench.write(CTRL, 0x1)
    await bench.push_context(9)
    ctx, seq, aborted = await bench.pop_queue()
    assert ctx["tag"] == 9 and not aborted


@cocotb.test()
async def state_and_reset(dut):
    """STATE busy bits, PREADY low in reset, and an access started in reset completing after it."""
    bench = await start(dut)
    for value in (0x1, 0x2, 0x4, 0x8, 0xF):
        dut.busy_i.value = value
        assert (await bench.read(STATE) >> 16) & 0x3F == value
    dut.busy_i.value = 0
    await bench.write(IRQ_ENABLE, 0xF)
    await bench.write(CTX_MASK, 0x55AA55AA)
    await bench.push_context(20)

    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ReadOnly()
    assert int(dut.apb_pready.value) == 0
    assert int(dut.irq_o.value) == 0
    await RisingEdge(dut.clk_i)
    read_task = cocotb.start_soon(bench.read(CTX_MASK))
    await ClockCycles(dut.clk_i, 4)
    assert not read_task.done(), "access completed during reset"
    dut.rst_ni.value = 1
    assert await read_task == 0, "context register not cleared by reset"
    assert await bench.read(STATE) == 0
    assert await bench.read(IRQ_ENABLE) == 0
    assert await bench.pending(20) == 0
    await bench.push_context(20)
    ctx, seq, _ = await bench.pop_queue()
    assert seq == 0, "sequence number not reset"


def test_apb_regs():
    run(
        name="fe_regs",
        toplevel="tb_fe_regs",
        test_module="test_apb_regs",
        testcase=",".join(PAYLOAD_TESTS),
        flist=None,
        sources=[
            "rtl/gr_ctc_pkg.sv",
            "rtl/gr_ram_2p.sv",
            "rtl/gr_fifo.sv",
            "rtl/gr_apb_regs.sv",
            "rtl/gr_ctx_queue.sv",
            "dv/units/tb/tb_fe_regs.sv",
        ],
        seed=3,
    )


# GATEWAY RING REGISTERS

RING_BASE_LO = 0x080
RING_BASE_HI = 0x084
RING_SIZE = 0x088
RING_HEAD = 0x08C
RING_TAIL = 0x090
DESC_ERROR = 0x094
RING_ENABLE = 1 << 1
QUIESCE = 1 << 2
STATE_RING_ENABLED = 1 << 20
STATE_DMA_IDLE = 1 << 21
IRQ_DESC_ERROR = 1 << 3
LEGAL_SIZES = [1 << bit for bit in range(1, 9)]
ILLEGAL_SIZES = [0, 1, 3, 6, 12, 96, 255, 257, 384, 512, 1024, 0x102, 0x10004, 0x80000002, 0xFFFFFFFF]

RING_TESTS = ["ring_size_rules", "ring_setup_locked", "ring_head_bits", "ring_gateway_misc"]
PAYLOAD_TESTS = ["register_map", "push_and_pending", "status_pop", "counters_saturate",
                 "abort_marks_queue", "state_and_reset"]


class RingBench(Bench):
    def __init__(self, dut):
        super().__init__(dut)
        self.pulses = {"ring_reset_o": 0, "quiesce_o": 0}
        cocotb.start_soon(self.count_pulses())

    async def count_pulses(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            for name in self.pulses:
                self.pulses[name] += int(getattr(self.dut, name).value)

    async def settle(self):
        await ClockCycles(self.dut.clk_i, 2)
        return dict(self.pulses)

    async def ring_state(self):
        return dict(size=await self.read(RING_SIZE), head=await self.read(RING_HEAD),
                    base_lo=await self.read(RING_BASE_LO), base_hi=await self.read(RING_BASE_HI))


async def start_ring(dut):
    dut.rst_ni.value = 0
    for name in ["ring_tail_i", "desc_error_index_i", "desc_error_i", "dma_idle_i", "status_valid_i",
                 "status_i", "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
                 "apb_pstrb", "apb_pprot"]:
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    return RingBench(dut)


@cocotb.test()
async def ring_size_rules(dut):
    """RING_SIZE takes a power of two from 2 to 256, and an accepted write zeroes RING_HEAD and resets the tail."""
    bench = await start_ring(dut)
    for size in LEGAL_SIZES:
        await bench.write(RING_HEAD, 0xFF)
        before = await bench.settle()
        await bench.write(RING_SIZE, size)
        after = await bench.settle()
        assert await bench.read(RING_SIZE) == size
        assert await bench.read(RING_HEAD) == 0, f"RING_HEAD kept after RING_SIZE {size}"
        assert after["ring_reset_o"] - before["ring_reset_o"] == 1, "no single ring reset pulse"
        assert int(dut.ring_size_o.value) == size

    # Refused writes: PSLVERR, no change, no reset of the indices
    await bench.write(RING_SIZE, 64)
    await bench.write(RING_HEAD, 45)
    before = await bench.settle()
    for value in ILLEGAL_SIZES:
        await bench.write(RING_SIZE, value, error=True)
    await bench.write(RING_SIZE, 8, error=True, strb=0x1)
    after = await bench.settle()
    assert await bench.read(RING_SIZE) == 64
    assert await bench.read(RING_HEAD) == 45
    assert after["ring_reset_o"] == before["ring_reset_o"], "a refused RING_SIZE write reset the ring"

    # The same size written again is still an accepted write.
    await bench.write(RING_SIZE, 64)
    assert await bench.read(RING_HEAD) == 0
    assert (await bench.settle())["ring_reset_o"] == after["ring_reset_o"] + 1


@cocotb.test()
async def ring_setup_locked(dut):
    """While RING_ENABLE is set, RING_SIZE and RING_BASE writes are refused; RING_HEAD writes go through."""
    bench = await start_ring(dut)
    await bench.write(RING_SIZE, 16)
    await bench.write(RING_BASE_LO, 0x1234567F)
    await bench.write(RING_BASE_HI, 0xDEADBEEF)
    await bench.write(RING_HEAD, 5)
    expected = dict(size=16, head=5, base_lo=0x12345640, base_hi=0xDEADBEEF)
    assert await bench.ring_state() == expected
    assert int(dut.ring_base_o.value) << 6 == 0xDEADBEEF_12345640

    await bench.write(CTRL, RING_ENABLE)
    assert await bench.read(STATE) & STATE_RING_ENABLED
    assert int(dut.ring_enable_o.value) == 1
    before = await bench.settle()
    await bench.write(RING_SIZE, 32, error=True)
    await bench.write(RING_SIZE, 3, error=True)
    await bench.write(RING_BASE_LO, 0xFFFFFFC0, error=True)
    await bench.write(RING_BASE_HI, 0x0, error=True)
    assert await bench.ring_state() == expected
    assert (await bench.settle())["ring_reset_o"] == before["ring_reset_o"]

    await bench.write(RING_HEAD, 0x1F7)
    assert await bench.read(RING_HEAD) == 7
    assert await bench.read(STATE) & STATE_RING_ENABLED, "a RING_HEAD write changed RING_ENABLE"

    # Any CTRL write sets RING_ENABLE to its bit 1, so the setup opens again.
    await bench.write(CTRL, 0)
    assert not await bench.read(STATE) & STATE_RING_ENABLED
    await bench.write(RING_BASE_HI, 0x1)
    await bench.write(RING_SIZE, 128)
    assert await bench.ring_state() == dict(size=128, head=0, base_lo=0x12345640, base_hi=0x1)

    # A descriptor read error clears RING_ENABLE, flags DESC_ERROR, and the setup opens again.
    await bench.write(CTRL, RING_ENABLE | QUIESCE)
    await bench.write(RING_SIZE, 2, error=True)
    dut.desc_error_index_i.value = 77
    await bench.pulse("desc_error_i")
    assert not await bench.read(STATE) & STATE_RING_ENABLED
    assert await bench.read(IRQ_STATUS) & IRQ_DESC_ERROR
    assert await bench.read(DESC_ERROR) == 77
    await bench.write(RING_SIZE, 2)
    assert await bench.read(RING_SIZE) == 2
    assert (await bench.settle())["quiesce_o"] == 1, "QUIESCE is one pulse a write"


@cocotb.test()
async def ring_head_bits(dut):
    """RING_HEAD keeps only the bits below log2(RING_SIZE), for every size."""
    bench = await start_ring(dut)
    for size in LEGAL_SIZES:
        await bench.write(RING_SIZE, size)
        for _ in range(6):
            value = bench.rng.getrandbits(32)
            await bench.write(RING_HEAD, value)
            assert await bench.read(RING_HEAD) == value & (size - 1), f"size {size}, wrote {value:#x}"
            assert int(dut.ring_head_o.value) == value & (size - 1)
    for tail in (0, 1, 0x80, 0xFF):
        dut.ring_tail_i.value = tail
        assert await bench.read(RING_TAIL) == tail
    await bench.write(RING_TAIL, 0x55)
    await bench.write(DESC_ERROR, 0x55)
    assert await bench.read(RING_TAIL) == 0xFF


@cocotb.test()
async def ring_gateway_misc(dut):
    """Gateway BUILD word, DMA_IDLE, CTX_PUSH refused, posted statuses counted, reset of the ring state."""
    bench = await start_ring(dut)
    assert await bench.read(BUILD) == 16 | 1 << 9 | QUEUE_DEPTH << 16 | STATUS_DEPTH << 24
    for idle in (0, 1):
        dut.dma_idle_i.value = idle
        assert bool(await bench.read(STATE) & STATE_DMA_IDLE) == bool(idle)

    await bench.write(CTX_PUSH, 0, error=True)
    assert await bench.read(CNT_REFUSED) == 1
    assert await bench.read(IRQ_STATUS) & 0x2
    assert int(dut.push_valid_o.value) == 0

    word = status_word(bench.rng) | 1 << 30
    await bench.post_status(word)
    assert await bench.read(CNT_JOBS) == 1
    assert await bench.read(STAT_POP) == word

    await bench.write(RING_SIZE, 32)
    await bench.write(RING_HEAD, 9)
    await bench.write(CTRL, RING_ENABLE)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    assert not await bench.read(STATE) & STATE_RING_ENABLED, "RING_ENABLE survived reset"
    assert await bench.read(RING_HEAD) == 0
    await bench.write(RING_SIZE, 4)
    assert await bench.read(RING_SIZE) == 4


def test_apb_regs_ring():
    run(
        name="ring_regs",
        toplevel="tb_ring_regs",
        test_module="test_apb_regs",
        testcase=",".join(RING_TESTS),
        flist=None,
        sources=[
            "rtl/gr_ctc_pkg.sv",
            "rtl/gr_ram_2p.sv",
            "rtl/gr_fifo.sv",
            "rtl/gr_apb_regs.sv",
            "dv/units/tb/tb_ring_regs.sv",
        ],
        seed=3,
    )
