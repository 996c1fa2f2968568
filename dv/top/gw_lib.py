import random
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiWSink
from cocotbext.axi.memory import Memory

import tb_lib
from tb_lib import (CLOCK_HZ, CNT_DISCARDED, CNT_EARLY, CNT_JOBS, CNT_REFUSED, CTRL, CTX_CFG,
                    CTX_MASK, CTX_MODE, CTX_N, CTX_P01, CTX_P23, CTX_PUSH, ID, ID_VALUE,
                    IRQ_ENABLE, IRQ_STATUS, IRQ_STATUS_READY, RATE_HALF_MASK, STAT_POP, STATE,
                    cycles_now, describe_ctx, describe_status, model)

dma = model.dma

# REGISTER MAP, GATEWAY

BUILD = tb_lib.BUILD
RING_BASE_LO = 0x080
RING_BASE_HI = 0x084
RING_SIZE = 0x088
RING_HEAD = 0x08C
RING_TAIL = 0x090
DESC_ERROR = 0x094

CTRL_ABORT = 1 << 0
CTRL_RING_ENABLE = 1 << 1
CTRL_QUIESCE = 1 << 2
IRQ_PUSH_REFUSED = tb_lib.IRQ_PUSH_REFUSED
IRQ_BURST_DISCARDED = tb_lib.IRQ_BURST_DISCARDED
IRQ_DESC_ERROR = 1 << 3

# AXI

OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3
ARID_DESC = 0
ARID_INPUT = 1
AWID_OUTPUT = 0
AWID_STATUS = 1
FAILING = (SLVERR, DECERR)  # EXOKAY counts as OKAY
BEAT_BYTES = dma.BEAT_BYTES
CHANNELS = ("aw", "w", "b", "ar", "r")

# Fixed values of the address channels (interface specification, gateway build ports)
ADDR_CONSTANTS = {"size": 4, "burst": 1, "lock": 0, "cache": 0b0011, "prot": 0, "qos": 0,
                  "region": 0}

# Requirements, targets
GATEWAY_MBIT_S = 100.0
GATEWAY_JOB_CYCLES = 2621
LATENCY_CYCLES = tb_lib.LATENCY_CYCLES


def state_fields(word):
    """STATE decoded, gateway bits included."""
    fields = tb_lib.state_fields(word)
    fields["ring_enabled"] = (word >> 20) & 1
    fields["dma_idle"] = (word >> 21) & 1
    return fields


# MEMORY MODEL RECORDS

@dataclass
class AddrBeat:
    """One handshake on AR or AW."""
    cycle: int
    id: int
    addr: int
    len: int                       # beats minus one
    fields: dict = field(default_factory=dict)

    @property
    def beats(self):
        return self.len + 1


@dataclass
class DataBeat:
    """One handshake on R or W (W beats carry the ID of the AW they belong to)."""
    cycle: int
    id: int
    addr: int
    data: int
    last: bool
    resp: int = OKAY               # R only
    strb: int = 0                  # W only
    burst: AddrBeat = None


@dataclass
class RespBeat:
    """One handshake on B."""
    cycle: int
    id: int
    resp: int
    burst: AddrBeat = None


@dataclass
class ErrorRule:
    """Error response for beats in [low, high) on channel 'r' (per beat) or 'b' (per burst).

    ids limits the rule to those AXI IDs (None: any). count limits the number of beats (R) or
    bursts (B) that get the error; None means every one. hits counts how often the rule fired.
    """
    channel: str
    low: int
    high: int
    resp: int = SLVERR
    ids: tuple = None
    count: int = None
    hits: int = 0

    def matches(self, addr, ident):
        if self.count is not None and self.hits >= self.count:
            return False
        return self.low <= addr < self.high and (self.ids is None or ident in self.ids)


class Latency:
    """Cycles from an address (R) or WLAST (B) handshake to the first response handshake."""

    def __init__(self, fixed=None, low=None, high=None, rng=None):
        self.fixed = fixed
        self.low = low
        self.high = high
        self.rng = rng or random.Random(0)

    def draw(self):
        if self.fixed is not None:
            return self.fixed
        return self.rng.randint(self.low, self.high)


# MEMORY MODEL

class AxiMemory(Memory):
    """Sparse AXI4 slave memory of the gateway's master port.

    The address and W channels use cocotbext-axi's channel sinks, so each takes a pause
    generator for ready stalls. R and B are driven here to give a fixed or random latency,
    error responses by address range and beat-by-beat interleaving of the two read IDs. The port
    resets with rst_ni: every queue and response in flight is dropped and its outputs go low.

    Every handshake is logged (ar_log, r_log, aw_log, w_log, b_log), so tests can check
    addresses, order, latency and what was written. ar_offers and aw_offers log each address
    request in the first cycle it was presented, whether it was taken then or later. Protocol
    faults of the master (a constant field, a burst too long or crossing 4 KB, an unaligned
    address, a wrong WLAST) go to errors.
    """

    def __init__(self, dut, clock, reset, prefix="axi", seed=0):
        super().__init__(size=2 ** 63 - BEAT_BYTES)  # len() must fit a signed 64-bit index
        self.dut = dut
        self.clock = clock
        self.reset = reset
        self.rng = random.Random(seed)
        bus = AxiBus.from_prefix(dut, prefix)
        self.bus = bus
        self.aw = _StampedAW(bus.write.aw, clock, reset, reset_active_level=False)
        self.w = _StampedW(bus.write.w, clock, reset, reset_active_level=False)
        self.ar = _StampedAR(bus.read.ar, clock, reset, reset_active_level=False)
        for sink in (self.aw, self.w, self.ar):
            sink.log.setLevel("WARNING")
        self.r_bus = bus.read.r
        self.b_bus = bus.write.b
        self.read_latency = Latency(fixed=1)
        self.write_latency = Latency(fixed=1)
        self.interleave = True
        self.pauses = {name: None for name in ("r", "b")}
        self.rules = []
        self.errors = []
        self.ar_log = []
        self.r_log = []
        self.aw_log = []
        self.w_log = []
        self.b_log = []
        self.ar_offers = []        # first cycle each AR was presented, with its fields
        self.aw_offers = []
        self._presented = {"ar": False, "aw": False}
        self.b_event = Event()
        self.r_event = Event()
        self._reads = []           # bursts taken on AR with beats left, in AR order
        self._writes = []          # bursts taken on AW still owed W beats
        self._responses = []       # completed write bursts waiting for B
        self._processes = []
        self.r_bus.rvalid.value = 0
        self.b_bus.bvalid.value = 0
        cocotb.start_soon(self._watch_reset())

    # configuration

    def set_read_latency(self, fixed=None, low=None, high=None):
        """AR handshake to first R beat: fixed cycles, or a random draw per burst in [low, high].

        Beats of one ID keep their order, so a later burst of the same ID may wait longer.
        """
        self.read_latency = Latency(fixed, low, high, random.Random(self.rng.random()))

    def set_write_latency(self, fixed=None, low=None, high=None):
        """WLAST handshake (or AW, whichever is later) to B handshake, as for reads."""
        self.write_latency = Latency(fixed, low, high, random.Random(self.rng.random()))

    def set_stalls(self, busy, channels=CHANNELS, seed=None):
        """Ready stalls on AW, W and AR and valid gaps on R and B in about busy of the cycles.

        busy = 0 removes the stalls of the named channels.
        """
        rng = random.Random(self.rng.random() if seed is None else seed)
        for name in channels:
            pattern = tb_lib.pause_pattern(random.Random(rng.random()), busy) if busy else None
            if name in ("r", "b"):
                self.pauses[name] = pattern
            else:
                sink = getattr(self, name)
                if pattern is None:
                    sink.clear_pause_generator()
                    sink.pause = False
                else:
                    sink.set_pause_generator(pattern)

    def add_error(self, channel, low, high, resp=SLVERR, ids=None, count=None):
        """Inject error responses; see ErrorRule. Returns the rule, whose hits can be read later."""
        assert channel in ("r", "b"), "errors are injected on R beats or B responses"
        rule = ErrorRule(channel, low, high, resp, None if ids is None else tuple(ids), count)
        self.rules.append(rule)
        return rule

    def clear_errors(self):
        self.rules = []

    def fails(self, channel, addr, ident=None):
        """Whether a beat at addr would fail now (rules without a count limit only)."""
        return any(rule.channel == channel and rule.count is None and rule.resp in FAILING
                   and rule.low <= addr < rule.high
                   and (rule.ids is None or ident is None or ident in rule.ids)
                   for rule in self.rules)

    # state

    def owed(self):
        """What the master is still owed or owes: R beats, W beats and B responses."""
        return {"r_beats": sum(burst["beats"] - burst["sent"] for burst in self._reads),
                "w_beats": sum(burst["beats"] - burst["taken"] for burst in self._writes),
                "b": len(self._responses) + len(self._writes)}

    def idle(self):
        owed = self.owed()
        return not any(owed.values()) and self.ar.empty() and self.aw.empty() and self.w.empty()

    def mark(self):
        """Log positions now, for checks of what happens from here on."""
        return {name: len(getattr(self, f"{name}_log")) for name in CHANNELS}

    def written_bytes(self, since=None):
        """Byte address -> list of (cycle, AWID, value) of every W byte with its strobe set.

        Beats of a burst that got an error response are listed too, although the memory kept
        none of their bytes.
        """
        start = 0 if since is None else since["w"]
        written = {}
        for beat in self.w_log[start:]:
            for lane in range(BEAT_BYTES):
                if (beat.strb >> lane) & 1:
                    written.setdefault(beat.addr + lane, []).append(
                        (beat.cycle, beat.id, (beat.data >> (8 * lane)) & 0xFF))
        return written

    def _sample_offers(self):
        """Log each address request in the first cycle it is presented, taken or not."""
        for channel, prefix, offers in ((self.bus.read.ar, "ar", self.ar_offers),
                                        (self.bus.write.aw, "aw", self.aw_offers)):
            shown = int(getattr(channel, prefix + "valid").value)
            if shown and not self._presented[prefix]:
                offers.append(AddrBeat(
                    cycle=cycles_now(), id=int(getattr(channel, prefix + "id").value),
                    addr=int(getattr(channel, prefix + "addr").value),
                    len=int(getattr(channel, prefix + "len").value)))
            self._presented[prefix] = bool(shown and not int(getattr(channel,
                                                                     prefix + "ready").value))

    # reset

    def _in_reset(self):
        try:
            return not int(self.reset.value)
        except ValueError:
            return True

    async def _watch_reset(self):
        while True:
            if self._in_reset():
                self._drop_all()
                await RisingEdge(self.reset)
            self._processes = [cocotb.start_soon(self._read_address()),
                               cocotb.start_soon(self._drive_r()),
                               cocotb.start_soon(self._write_address()),
                               cocotb.start_soon(self._drive_b())]
            await FallingEdge(self.reset)

    def _drop_all(self):
        for process in self._processes:
            process.cancel()
        self._processes = []
        self._reads = []
        self._writes = []
        self._responses = []
        self.r_bus.rvalid.value = 0
        self.b_bus.bvalid.value = 0

    # read side

    def _check_addr(self, kind, beat, ids):
        if beat.id not in ids:
            self.errors.append(f"{kind} at cycle {beat.cycle}: ID {beat.id}")
        for name, value in ADDR_CONSTANTS.items():
            if beat.fields.get(name, value) != value:
                self.errors.append(f"{kind} at cycle {beat.cycle}: {kind.lower()}{name} "
                                   f"{beat.fields[name]}, expected {value}")
        if not dma.burst_legal(beat.addr, beat.beats):
            self.errors.append(f"{kind} at cycle {beat.cycle}: burst of {beat.beats} beats at "
                               f"{beat.addr:#x} is unaligned, too long or crosses 4 KB")

    async def _read_address(self):
        while True:
            request = await self.ar.recv()
            beat = _addr_beat(request, "ar")
            self.ar_log.append(beat)
            self._check_addr("AR", beat, (ARID_DESC, ARID_INPUT))
            latest = max([burst["due"] for burst in self._reads if burst["id"] == beat.id],
                         default=0)
            due = max(beat.cycle + self.read_latency.draw(), latest + 1)
            self._reads.append({"id": beat.id, "addr": beat.addr, "beats": beat.beats,
                                "sent": 0, "due": due, "burst": beat})

    def _next_read(self, cycle):
        """Burst whose next beat may be presented for a handshake at cycle."""
        heads = {}
        for burst in self._reads:
            heads.setdefault(burst["id"], burst)
        ready = [burst for burst in heads.values() if burst["due"] <= cycle]
        if not ready:
            return None
        if self.interleave:
            return self.rng.choice(ready)
        started = [burst for burst in ready if burst["sent"]]
        return started[0] if started else min(ready, key=lambda burst: burst["due"])

    async def _drive_r(self):
        bus = self.r_bus
        current = None
        pause = self.pauses
        while True:
            await RisingEdge(self.clock)
            cycle = cycles_now()
            self._sample_offers()
            if current is not None and int(bus.rready.value):
                burst, beat = current
                self.r_log.append(DataBeat(cycle=cycle, id=burst["id"], addr=beat["addr"],
                                           data=beat["data"], last=beat["last"],
                                           resp=beat["resp"], burst=burst["burst"]))
                burst["sent"] += 1
                if burst["sent"] == burst["beats"]:
                    self._reads.remove(burst)
                current = None
                self.r_event.set()
            if current is not None:
                continue
            stalled = pause["r"] is not None and next(pause["r"])
            burst = None if stalled else self._next_read(cycle + 1)
            if burst is None:
                bus.rvalid.value = 0
                continue
            addr = burst["addr"] + BEAT_BYTES * burst["sent"]
            resp = OKAY
            for rule in self.rules:
                if rule.channel == "r" and rule.matches(addr, burst["id"]):
                    rule.hits += 1
                    resp = rule.resp
                    break
            data = int.from_bytes(bytes(self.read(addr, BEAT_BYTES)), "little")
            if resp in FAILING:
                data = self.rng.getrandbits(8 * BEAT_BYTES)
            last = burst["sent"] == burst["beats"] - 1
            bus.rid.value = burst["id"]
            bus.rdata.value = data
            bus.rresp.value = resp
            bus.rlast.value = int(last)
            bus.rvalid.value = 1
            current = (burst, {"addr": addr, "data": data, "last": last, "resp": resp})

    # write side

    async def _write_address(self):
        while True:
            request = await self.aw.recv()
            beat = _addr_beat(request, "aw")
            self.aw_log.append(beat)
            self._check_addr("AW", beat, (AWID_OUTPUT, AWID_STATUS))
            resp = OKAY
            for rule in self.rules:
                if rule.channel == "b" and any(
                        rule.matches(beat.addr + BEAT_BYTES * index, beat.id)
                        for index in range(beat.beats)):
                    rule.hits += 1
                    resp = rule.resp
                    break
            burst = {"id": beat.id, "addr": beat.addr, "beats": beat.beats, "taken": 0,
                     "resp": resp, "burst": beat}
            self._writes.append(burst)
            for index in range(beat.beats):
                w = await self.w.recv()
                addr = beat.addr + BEAT_BYTES * index
                data = int(w.wdata)
                strb = int(w.wstrb)
                last = bool(int(w.wlast))
                self.w_log.append(DataBeat(cycle=w.cycle, id=beat.id, addr=addr, data=data,
                                           last=last, strb=strb, burst=beat))
                if last != (index == beat.beats - 1):
                    self.errors.append(f"W at cycle {w.cycle}: WLAST {int(last)} on beat "
                                       f"{index} of a {beat.beats}-beat burst at "
                                       f"{beat.addr:#x}")
                if resp not in FAILING:
                    chunk = data.to_bytes(BEAT_BYTES, "little")
                    for lane in range(BEAT_BYTES):
                        if (strb >> lane) & 1:
                            self.write(addr + lane, chunk[lane:lane + 1])
                burst["taken"] += 1
            self._writes.remove(burst)
            end = max(w.cycle, beat.cycle)
            burst["due"] = end + self.write_latency.draw()
            self._responses.append(burst)

    async def _drive_b(self):
        bus = self.b_bus
        current = None
        pause = self.pauses
        while True:
            await RisingEdge(self.clock)
            cycle = cycles_now()
            if current is not None and int(bus.bready.value):
                self.b_log.append(RespBeat(cycle=cycle, id=current["id"], resp=current["resp"],
                                           burst=current["burst"]))
                self._responses.remove(current)
                current = None
                self.b_event.set()
            if current is not None:
                continue
            stalled = pause["b"] is not None and next(pause["b"])
            due = [burst for burst in self._responses if burst["due"] <= cycle + 1]
            if stalled or not due:
                bus.bvalid.value = 0
                continue
            current = min(due, key=lambda burst: burst["due"])
            bus.bid.value = current["id"]
            bus.bresp.value = current["resp"]
            bus.bvalid.value = 1


class _Stamped:
    """A channel sink that stamps each handshake with its cycle."""

    def _transaction_obj(self):
        obj = super()._transaction_obj()
        obj.cycle = cycles_now()
        return obj


class _StampedAR(_Stamped, AxiARSink):
    pass


class _StampedAW(_Stamped, AxiAWSink):
    pass


class _StampedW(_Stamped, AxiWSink):
    pass


def _addr_beat(request, prefix):
    fields = {}
    for name in ADDR_CONSTANTS:
        if hasattr(request, prefix + name):
            fields[name] = int(getattr(request, prefix + name))
    return AddrBeat(cycle=request.cycle, id=int(getattr(request, prefix + "id")),
                    addr=int(getattr(request, prefix + "addr")),
                    len=int(getattr(request, prefix + "len")), fields=fields)


# ADDRESS LAYOUT

class Layout:
    """Bump allocator of buffers in the 64-bit address space, 16-byte aligned.

    Buffers start at random beats of their page now and then, so bursts cross 4 KB boundaries.
    """

    def __init__(self, rng, base=0x0000_0012_0000_0000):
        self.rng = rng
        self.next = base

    def alloc(self, size, align=BEAT_BYTES, gap=True):
        if gap:
            self.next += BEAT_BYTES * self.rng.choice((0, 0, 1, 3, 17, 250))
        self.next = -(-self.next // align) * align
        start = self.next
        self.next += max(size, 1)
        return start


# JOBS

@dataclass
class GwJob:
    """A descriptor, the input bytes placed for it and, once filled, the model's expectation."""
    ctx: dict
    desc: dma.Descriptor = None
    values: np.ndarray = None       # input bytes at desc.in_addr (desc.in_len of them)
    index: int = None               # ring entry
    seq: int = None
    expect: dma.GatewayExpect = None
    words: list = None              # per half, exchange words in natural index
    halves: int = 0
    win_len: int = 0
    note: str = ""

    @property
    def tag(self):
        return None if self.expect is None else self.expect.tag

    @property
    def n(self):
        return self.ctx["n"]

    @property
    def status(self):
        return None if self.expect is None else self.expect.status


# TESTBENCH

class GwTb(tb_lib.TopTb):
    """The gateway top with its memory, APB driver, status poller and observation monitor.

    Typical use::

        tb = GwTb(dut, seed=7)
        await tb.start()                       # reset, ID check, status FIFO polling
        await tb.setup_ring(16)                # RING_SIZE, RING_BASE, RING_ENABLE
        jobs = [tb.make_job(ctx) for ctx in contexts]
        await tb.run_jobs(jobs)                # descriptors in, wait for every status
        tb.check()                             # model against memory, FIFO, reads, obs

    The window count defaults to the build's, so the tests run on a build of any size. Jobs
    are numbered in ring order from the last reset; seq and the slot tag follow that order.
    Software's view of RING_ENABLE is kept in ring_enable, because every CTRL write sets
    RING_ENABLE to bit 1 of the written value.
    """

    QUIET_OUTPUTS = ("apb_pready", "irq_o", "axi_awvalid", "axi_wvalid", "axi_arvalid",
                     "axi_rready", "axi_bready")
    POLL_INTERVAL = 64

    def __init__(self, dut, seed, windows=None, watchdog_cycles=300_000):
        super().__init__(dut, seed, windows or len(dut.obs_wr_valid), watchdog_cycles)
        self.build = model.Build(windows=self.windows, has_encoder=False, has_dma=True)
        self.mem = AxiMemory(dut, dut.clk_i, dut.rst_ni, seed=seed)
        self.layout = Layout(random.Random(seed + 7))

        self.ring = None               # dma.Ring as software keeps it
        self.ring_enable = False
        self.since = self.mem.mark()   # log positions of the current scoreboard section

    # infrastructure

    def progress(self):
        return (f"{self.status_writes()} of {len(self.jobs)} status writes answered, "
                f"{len(self.statuses)} FIFO words popped, memory owed {self.mem.owed()}")

    def restart(self):
        self.ring = None
        self.ring_enable = False
        self.since = self.mem.mark()

    @property
    def build_word(self):
        """BUILD of the gateway: W, DMA present, queue and status FIFO depths."""
        return self.windows | (1 << 9) | (64 << 16) | (16 << 24)

    async def start(self, poll=True):
        """Reset, check ID and BUILD, and start polling the status FIFO."""
        await super().start(poll=False)
        build = await self.read(BUILD)
        assert build == self.build_word, f"BUILD {build:#x}, expected {self.build_word:#x}"
        if poll:
            self.start_polling()

    # registers

    async def state(self):
        """STATE as a dict, ring_enabled and dma_idle included."""
        return state_fields(await self.read(STATE))

    async def ctrl(self, abort=False, quiesce=False, enable=None):
        """Write CTRL; RING_ENABLE keeps software's last choice unless enable is given."""
        if enable is not None:
            self.ring_enable = bool(enable)
        word = (CTRL_ABORT if abort else 0) | (CTRL_QUIESCE if quiesce else 0) \
            | (CTRL_RING_ENABLE if self.ring_enable else 0)
        await self.write(CTRL, word)

    async def abort(self):
        await self.ctrl(abort=True)

    async def quiesce(self):
        await self.ctrl(quiesce=True)

    async def wait_dma_idle(self, limit=20_000):
        """Poll STATE until DMA_IDLE reads one."""
        return await self.wait_state(lambda fields: fields["dma_idle"], limit, "DMA idle")

    # ring

    async def setup_ring(self, size, base=None, enable=True):
        """Program RING_SIZE and RING_BASE (ring disabled first), then enable it if asked.

        The base defaults to a fresh 64-byte aligned buffer above 4 GB. The accepted RING_SIZE
        write zeroes both indices, so the model's ring starts at 0 as well.
        """
        if self.ring_enable:
            await self.ctrl(enable=False)
        if base is None:
            base = self.layout.alloc(dma.DESC_BYTES * size, align=dma.DESC_BYTES)
        await self.write(RING_BASE_LO, base & 0xFFFFFFC0)
        await self.write(RING_BASE_HI, base >> 32)
        await self.write(RING_SIZE, size)
        self.ring = dma.Ring(size, base)
        if enable:
            await self.ctrl(enable=True)
        return self.ring

    async def ring_tail(self):
        return await self.read(RING_TAIL)

    async def wait_ring_room(self, count=1, limit=200_000):
        """Wait until count entries are free, reading RING_TAIL as software would."""
        start = cycles_now()
        while self.ring.room() < count:
            self.ring.tail = await self.ring_tail()
            if self.ring.room() >= count:
                break
            assert cycles_now() - start <= limit, (
                f"ring room {self.ring.room()} after {limit} cycles, {count} wanted")
            await self.cycles(16)

    def write_descriptor(self, job, index):
        """Place the job's descriptor in ring entry index (ignored bits random)."""
        job.index = index
        self.mem.write(self.ring.entry_addr(index), job.desc.pack(self.rng))

    async def submit(self, jobs, batch=None):
        """Write descriptors at RING_HEAD and advance it, waiting for room as software would.

        batch entries (default: as many as fit) are written before each RING_HEAD write. Jobs
        take their sequence numbers in ring order.
        """
        jobs = list(jobs)
        position = 0
        while position < len(jobs):
            await self.wait_ring_room()
            count = min(self.ring.room(), len(jobs) - position, batch or len(jobs))
            for job in jobs[position:position + count]:
                self.write_descriptor(job, self.ring.head)
                self.ring.advance_head()
                job.seq = self.seq & 0xFF
                self.seq += 1
                self.jobs.append(job)
                self.log.info("descriptor %d seq %d: %s", job.index, job.seq,
                              describe_ctx(job.ctx))
            position += count
            await self.write(RING_HEAD, self.ring.head)

    # jobs

    def make_job(self, ctx, burst="noisy", length=None, post=True, sigma=None, note=""):
        """A job with input bytes of the kind asked for, placed in memory with its buffers.

        burst: a kind of soft_values, an array of values, or None (no input bytes). length is
        the descriptor's input length in bytes (default K); bytes past K up to length are random
        and must never be read. post sets POST.
        """
        ctx = dict(ctx)
        ctx.setdefault("tag", 0)
        setup = model.job_setup(dict(ctx, reencode=0), self.build)
        count = setup.soft_count if setup.legal else 0
        length = count if length is None else length
        if isinstance(burst, np.ndarray):
            values = burst.astype(np.int8)
        elif burst is None or count == 0:
            values = np.zeros(0, dtype=np.int8)
        else:
            values = self.soft_values(ctx, count, burst, sigma)
        stored = np.zeros(max(length, 0), dtype=np.int8)
        used = min(length, values.size)
        stored[:used] = values[:used]
        if length > used:
            stored[used:] = tb_lib.random_soft(self.np_rng, length - used)
        in_addr = self.layout.alloc(length) | self.rng.randrange(BEAT_BYTES)
        self.mem.write(dma.beat_base(in_addr), stored.tobytes())
        out_addr = self.layout.alloc(max(ctx["n"] // 4, 1))
        status_addr = self.layout.alloc(dma.STATUS_BYTES)
        desc = dma.Descriptor(ctx=ctx, in_addr=in_addr, in_len=length, out_addr=out_addr,
                              status_addr=status_addr, post=post)
        return GwJob(ctx=ctx, desc=desc, values=stored, note=note)

    def job_like(self, job, post=None):
        """A job with the same context and input bytes as job, in buffers of its own."""
        twin = self.make_job(job.ctx, burst=job.values, length=job.desc.in_len,
                             post=job.desc.post if post is None else post, note=job.note)
        return twin

    def read_status(self, job):
        """The status word in memory at the job's status address."""
        return int.from_bytes(bytes(self.mem.read(dma.beat_base(job.desc.status_addr), 4)),
                              "little")

    def read_output(self, job):
        """The N/4 bytes in memory at the job's output address."""
        return bytes(self.mem.read(dma.beat_base(job.desc.out_addr), job.n // 4))

    def status_writes(self):
        """Status writes (AWID 1) answered on B in the current section."""
        return sum(1 for beat in self.mem.b_log[self.since["b"]:] if beat.id == AWID_STATUS)

    async def wait_status_writes(self, count, limit=None):
        """Wait until count status writes of the section have been answered."""
        start = cycles_now()
        while self.status_writes() < count:
            self.mem.b_event.clear()
            await self.mem.b_event.wait()
            if limit is not None:
                assert cycles_now() - start <= limit, (
                    f"{self.status_writes()} of {count} status writes after {limit} cycles")

    async def run_jobs(self, jobs, batch=None):
        """Submit jobs (ring refilled as entries free up) and wait for all their statuses."""
        await self.submit(jobs, batch=batch)
        await self.wait_status_writes(len(self.jobs))

    async def drain(self, extra=64, limit=20_000):
        """Wait for every submitted job's status write and FIFO word, then pop the FIFO empty.

        Every job whose descriptor has POST set posts a word, so the FIFO is awaited until that
        many words have been popped, for up to limit cycles; a word still missing then is
        reported by the check.
        """
        await self.wait_status_writes(len(self.jobs))
        posted = sum(1 for job in self.jobs if job.desc.post)
        start = cycles_now()
        while len(self.statuses) < posted and cycles_now() - start < limit:
            await self.cycles(32)
            await self.pop_statuses()
        await self.cycles(extra)
        await self.pop_statuses()

    def forget(self):
        """Start a new scoreboard section; every job so far must have been checked."""
        self.jobs = []
        self.statuses = []
        self.obs.clear()
        self.since = self.mem.mark()

    # expectations

    def fill(self, jobs=None, aborted=(), read_fails=None, write_fails=None, status_fails=None):
        """Model results of the section's jobs (in ring order), with their exchange words.

        Error predicates default to the memory's error rules without a count limit. aborted
        holds positions in jobs of the jobs an abort drops.
        """
        jobs = self.jobs if jobs is None else jobs
        mem = self.mem
        read_fails = read_fails or (lambda addr: mem.fails("r", addr, ARID_INPUT))
        write_fails = write_fails or (lambda addr: mem.fails("b", addr, AWID_OUTPUT))
        status_fails = status_fails or (lambda addr: mem.fails("b", addr, AWID_STATUS))
        seq_start = jobs[0].seq if jobs else 0
        results = dma.expect_gateway([job.desc for job in jobs], self._input_bytes, self.build,
                                     seq_start=seq_start, read_fails=read_fails,
                                     write_fails=write_fails, status_fails=status_fails,
                                     aborted=aborted, record=True)
        for job, result in zip(jobs, results):
            job.expect = result
            job.halves = model.unpack_status(result.status)["halves"]
            if result.job is not None and result.job.result is not None:
                frame = result.frame
                job.words = [record.words[frame].copy() for record in
                             result.job.result.halves_record if record.ran[frame]][:job.halves]
                job.win_len = result.job.setup.win_len
            else:
                job.words = []
        return results

    def _input_bytes(self, addr, length):
        return bytes(self.mem.read(addr, length))

    # checking

    def check(self, exchange=True, reads=True):
        """Everything the section's jobs left behind against the model; raises on a mismatch.

        Checks the status beat of every job in memory, the FIFO words, the output bytes, that
        nothing else was written and nothing twice, the input reads (exactly the expected beats,
        the excess never), the memory port's protocol log, the exchange words of every half and
        APB wait states. Call fill() first when the jobs need more than the defaults.
        """
        if any(job.expect is None for job in self.jobs):
            self.fill()
        self.raise_errors(GwScoreboard(self).run(exchange, reads))


class GwScoreboard(tb_lib.Scoreboard):
    """Memory, FIFO, reads and exchange words of a section against the model."""

    def job_text(self, job):
        return (f"job seq {job.seq} (entry {job.index}, {describe_ctx(job.ctx)}"
                f"{', ' + job.note if job.note else ''})")

    def run(self, exchange=True, reads=True):
        tb = self.tb
        self.errors += [f"AXI: {text}" for text in tb.mem.errors]
        self.check_status_beats()
        posted = [job for job in tb.jobs if job.expect.fifo is not None]
        self.check_statuses(posted, tb.statuses, [job.expect.fifo for job in posted])
        self.check_writes()
        if reads:
            self.check_reads()
        if exchange:
            self.check_exchange([job for job in tb.jobs if job.expect.decoded], tb.obs.events)
        tb.log.info("checked %d jobs, %d FIFO words, %d W beats, %d R beats, %d exchange writes",
                    len(tb.jobs), len(tb.statuses), len(tb.mem.w_log) - tb.since["w"],
                    len(tb.mem.r_log) - tb.since["r"], len(tb.obs.events))
        return self.errors

    def check_status_beats(self):
        written = self.tb.mem.written_bytes(self.tb.since)
        for job in self.tb.jobs:
            expect = job.expect
            addr = dma.beat_base(job.desc.status_addr)
            got = [written.get(addr + lane, []) for lane in range(BEAT_BYTES)]
            if expect.status_write_error:
                continue
            if any(len(values) != 1 for values in got):
                counts = sorted({len(values) for values in got})
                self.errors.append(f"status beat of {self.job_text(job)} written "
                                   f"{counts} times, expected once")
                continue
            data = bytes(values[0][2] for values in got)
            ids = {values[0][1] for values in got}
            if data != expect.status_bytes or ids != {AWID_STATUS}:
                word = int.from_bytes(data[:4], "little")
                self.errors.append(f"status in memory {describe_status(word)} "
                                   f"(bytes {data.hex()}, AWID {sorted(ids)}), expected "
                                   f"{describe_status(expect.status)} for {self.job_text(job)}")

    def check_writes(self):
        tb = self.tb
        written = tb.mem.written_bytes(tb.since)
        allowed = {}
        for job in tb.jobs:
            expect = job.expect
            status_base = dma.beat_base(job.desc.status_addr)
            for lane in range(BEAT_BYTES):
                allowed[status_base + lane] = (job, "status", None)
            if not expect.decoded:
                continue
            for offset, value in enumerate(expect.out_bytes):
                allowed[dma.beat_base(job.desc.out_addr) + offset] = (job, "output", value)
        reported = set()
        for addr in sorted(written):
            entry = allowed.get(addr)
            if entry is None:
                cycle, ident, _ = written[addr][0]
                self.errors.append(f"stray write of byte {addr:#x} (AWID {ident}, cycle {cycle})")
                return
            job, kind, value = entry
            if kind != "output" or job.seq in reported:
                continue
            values = written[addr]
            problem = None
            if len(values) != 1:
                problem = f"written {len(values)} times"
            elif values[0][1] != AWID_OUTPUT:
                problem = f"written with AWID {values[0][1]}"
            elif values[0][2] != value:
                first = (values[0][2] ^ value) & -(values[0][2] ^ value)
                bit = 8 * (addr - dma.beat_base(job.desc.out_addr)) + first.bit_length() - 1
                problem = (f"reads {values[0][2]:#04x}, expected {value:#04x}, first wrong "
                           f"bit b{bit}")
            if problem:
                reported.add(job.seq)
                self.errors.append(f"output byte {addr:#x} of {self.job_text(job)}: {problem}")
        for job in tb.jobs:
            expect = job.expect
            if not expect.decoded or expect.write_error or job.seq in reported:
                continue
            base = dma.beat_base(job.desc.out_addr)
            missing = [offset for offset in range(len(expect.out_bytes))
                       if base + offset not in written]
            if missing:
                self.errors.append(f"{len(missing)} of {len(expect.out_bytes)} output bytes of "
                                   f"{self.job_text(job)} never written, first at offset "
                                   f"{missing[0]}")

    def check_reads(self):
        tb = self.tb
        beats = [beat for beat in tb.mem.r_log[tb.since["r"]:] if beat.id == ARID_INPUT]
        position = 0
        for job in tb.jobs:
            expect = job.expect
            wanted = expect.read_beats
            got = [beat.addr for beat in beats[position:position + len(wanted)]]
            if expect.fields.get("aborted"):
                # a job dropped while loading leaves a prefix of its reads, each beat once
                taken = 0
                while position + taken < len(beats) and taken < len(expect.input_beats) \
                        and beats[position + taken].addr == expect.input_beats[taken]:
                    taken += 1
                position += taken
                continue
            if expect.read_error:
                failed = next((index for index, beat in enumerate(beats[position:])
                               if beat.resp in FAILING), None)
                if failed is None or got[:failed + 1] != wanted[:failed + 1]:
                    self.errors.append(f"input reads of {self.job_text(job)}: no error beat "
                                       f"in the expected order")
                    return
                # beats of reads in flight at the error may follow, up to the expected ones
                taken = failed + 1
                while position + taken < len(beats) and taken < len(wanted) \
                        and beats[position + taken].addr == wanted[taken]:
                    taken += 1
                position += taken
                continue
            if got != wanted:
                index = next((i for i, (a, b) in enumerate(zip(got, wanted)) if a != b),
                             min(len(got), len(wanted)))
                seen = f"{got[index]:#x}" if index < len(got) else "none"
                expected = f"{wanted[index]:#x}" if index < len(wanted) else "none"
                self.errors.append(f"input reads of {self.job_text(job)}: beat {index} of "
                                   f"{len(wanted)} at {seen}, expected {expected}")
                return
            position += len(wanted)
        if position < len(beats):
            beat = beats[position]
            self.errors.append(f"{len(beats) - position} input beats past the last job's, "
                               f"first at {beat.addr:#x}, cycle {beat.cycle}")
        self.check_fetches()

    def check_fetches(self):
        """Descriptor reads are whole ring entries, and the good ones follow the jobs' entries."""
        tb = self.tb
        ring = tb.ring
        failed = {id(beat.burst) for beat in tb.mem.r_log[tb.since["r"]:]
                  if beat.id == ARID_DESC and beat.resp in FAILING}
        fetched = []
        for beat in tb.mem.ar_log[tb.since["ar"]:]:
            if beat.id != ARID_DESC:
                continue
            offset = beat.addr - ring.base if ring else -1
            if ring is None or beat.beats != dma.DESC_BEATS or \
                    not 0 <= offset < dma.DESC_BYTES * ring.size or offset % dma.DESC_BYTES:
                self.errors.append(f"descriptor read of {beat.beats} beats at {beat.addr:#x} "
                                   f"(cycle {beat.cycle}) is not one ring entry")
                return
            if id(beat) not in failed:
                fetched.append(offset // dma.DESC_BYTES)
        expected = [job.index for job in tb.jobs]
        if fetched != expected:
            self.errors.append(f"ring entries fetched without error {fetched[:16]}, expected "
                               f"{expected[:16]}")


# RUNNER

def run_gw(test_module, testcase, windows=16, seed=1):
    """Run one cocotb test on the gateway wrapper of a window count."""
    return tb_lib.run_wrapper(f"gw{windows}", "tb_gateway", test_module, testcase,
                              {"Windows": windows}, flist="rtl/gateway.f", seed=seed)
