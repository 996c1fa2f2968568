import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadWrite

from common.runner import run

APP_WIDTH = 10
MSG_WIDTH = 7
APP_MAX = 511
MAG_MAX = 63
MAX_DEGREE = 24
# Cycles from the read of a layer's last entry to the write of its first, with the write
# phase idle; the microarchitecture specification gives the figure.
LATENCY = 3
TB = ["dv/ldpc/units/tb/tb_cnu.sv"]
SOURCES = ["rtl/ldpc/gr_ldpc_pkg.sv", "rtl/gr_ram_1p.sv", "rtl/gr_ram_2p.sv", "rtl/gr_fifo.sv",
           "rtl/ldpc/gr_ldpc_cnu.sv", *TB]


# REFERENCE ARITHMETIC


def sat(value):
    return max(-APP_MAX, min(APP_MAX, value))


def hard(value):
    return 1 if value < 0 else 0


def reference_layer(reads, z, scale, offset):
    """Layered min-sum of one layer over rows r < z.

    reads holds (a, r_old) per entry in layer order, each a list over the rows. Returns the
    (a_new, r_new, changed) of every entry and whether a row has odd parity.
    """
    degree = len(reads)
    results = [([0] * z, [0] * z, False) for _ in range(degree)]
    parity_fail = False
    for row in range(z):
        q = [sat(a[row] - r_old[row]) for a, r_old in reads]
        min1, idx, min2, sign = MAG_MAX, 0, MAG_MAX, 0
        for k in range(degree):
            m = min(abs(q[k]), MAG_MAX)
            if m < min1:
                min2, min1, idx = min1, m, k
            elif m < min2:
                min2 = m
            sign ^= hard(q[k])
        parity = 0
        for k, (a, _) in enumerate(reads):
            parity ^= hard(a[row])
            mag = min2 if k == idx else min1
            scaled = max(((mag * scale) >> 4) - offset, 0)
            r_new = -scaled if sign ^ hard(q[k]) else scaled
            a_new = sat(q[k] + r_new)
            results[k][0][row] = a_new
            results[k][1][row] = r_new
            if hard(a_new) != hard(a[row]):
                results[k] = (results[k][0], results[k][1], True)
        parity_fail = parity_fail or parity == 1
    return results, parity_fail


# STIMULUS


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (lane * width)
    return word


def unpack(word, lanes, width):
    values = []
    for lane in range(lanes):
        value = (word >> (lane * width)) & ((1 << width) - 1)
        values.append(value - (1 << width) if value >> (width - 1) else value)
    return values


@dataclass
class Layer:
    z: int
    scale: int
    offset: int
    frame: int
    reads: list  # (a, r_old) per entry over every lane
    tags: list = field(default_factory=list)  # tag fields per entry
    gaps: list = field(default_factory=list)  # idle cycles before each entry


STYLES = ("random", "ties", "saturated", "codeword", "first", "zero")


def random_layer(rng, lanes, degree, frame, style=None, z=None):
    style = style or rng.choice(STYLES)
    z = z or rng.choice([lanes, rng.randint(1, lanes), rng.randint(1, min(lanes, 3))])
    scale = rng.choice([1, 16, rng.randint(1, 16)])
    offset = rng.choice([0, 15, rng.randint(0, 15)])
    reads = []
    for _ in range(degree):
        if style == "ties":
            a = [rng.choice([-64, -63, -5, -3, 3, 5, 63, 64, 0]) for _ in range(lanes)]
            r_old = [rng.choice([0, 0, 2, -2]) for _ in range(lanes)]
        elif style == "saturated":
            a = [rng.choice([-APP_MAX, APP_MAX, -500, 500]) for _ in range(lanes)]
            r_old = [rng.choice([-MAG_MAX, MAG_MAX]) for _ in range(lanes)]
        elif style == "codeword":
            a = [rng.choice([-1, 1]) * rng.randint(200, APP_MAX) for _ in range(lanes)]
            r_old = [rng.randint(-10, 10) for _ in range(lanes)]
        elif style == "first":
            a = [rng.randint(-127, 128) for _ in range(lanes)]
            r_old = [0] * lanes
        elif style == "zero":
            a = [rng.choice([0, 0, 1, -1]) for _ in range(lanes)]
            r_old = [rng.choice([0, 1, -1]) for _ in range(lanes)]
        else:
            a = [rng.randint(-APP_MAX, APP_MAX) for _ in range(lanes)]
            r_old = [rng.randint(-MAG_MAX, MAG_MAX) for _ in range(lanes)]
        reads.append((a, r_old))
    if style == "codeword":
        # Even parity on every row, and messages too small to flip a sign.
        last_a = reads[-1][0]
        for row in range(lanes):
            if sum(hard(a[row]) for a, _ in reads) % 2:
                last_a[row] = -last_a[row]
    layer = Layer(z, scale, offset, frame, reads)
    for k in range(degree):
        layer.tags.append(dict(
            frame=frame, column=rng.randrange(32), shift=rng.randrange(z), z=z,
            entry=rng.randrange(128), position=k, first=int(k == 0), last=int(k == degree - 1),
            info=rng.randrange(2), counts=rng.randrange(2), hd_buf=rng.randrange(3),
            scale=scale, offset=offset, iteration=rng.randrange(33), layer=rng.randrange(16)))
    return layer


# BENCH


@dataclass
class Entry:
    layer: int
    position: int
    tag_bits: int
    a_new: list
    r_new: list
    changed: bool
    z: int


class Bench:
    def __init__(self, dut, qfifo_depth, layer_states):
        self.dut = dut
        self.lanes = len(dut.rd_app_i) // APP_WIDTH
        self.qfifo_depth = qfifo_depth
        self.layer_states = layer_states
        self.cycle = 0
        self.pending = deque()  # entries read, not yet written
        self.parities = deque()  # (layer, tag bits, fail, cycle of the last read)
        self.issued = 0
        self.written = 0
        self.layers_open = 0  # layers read, not yet fully written
        self.layers = []  # per layer: last read cycle, first and last write cycle
        self.changed_seen = set()
        self.parity_seen = set()
        self.max_in_flight = 0
        self.max_layers = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive_idle()
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.rd_valid_i.value = 0
        # Garbage on every idle input, which nothing may take.
        for name in ("rd_frame_i", "rd_column_i", "rd_shift_i", "rd_entry_i", "rd_position_i",
                     "rd_first_i", "rd_last_i", "rd_info_i", "rd_counts_i", "rd_hd_buf_i",
                     "rd_offset_i", "rd_iteration_i", "rd_layer_i"):
            handle = getattr(dut, name)
            handle.value = random.getrandbits(len(handle))
        dut.rd_z_i.value = random.randint(1, self.lanes)
        dut.rd_scale_i.value = random.randint(1, 16)
        dut.rd_app_i.value = random.getrandbits(len(dut.rd_app_i))
        dut.rd_msg_i.value = 0

    def observe(self):
        """Check what the outputs show in this cycle."""
        dut = self.dut
        if int(dut.wr_valid_o.value):
            assert self.pending, f"cycle {self.cycle}: write with no entry pending"
            want = self.pending.popleft()
            where = f"cycle {self.cycle}, layer {want.layer} entry {want.position}"
            assert int(dut.wr_tag_o.value) == want.tag_bits, f"{where}: tag out of order"
            z = want.z
            a_new = unpack(int(dut.wr_app_o.value), self.lanes, APP_WIDTH)[:z]
            r_new = unpack(int(dut.wr_msg_o.value), self.lanes, MSG_WIDTH)[:z]
            assert a_new == want.a_new, f"{where}: A_new {a_new}, expected {want.a_new}"
            assert r_new == want.r_new, f"{where}: R_new {r_new}, expected {want.r_new}"
            changed = bool(int(dut.wr_changed_o.value))
            assert changed == want.changed, f"{where}: changed {changed}, expected {want.changed}"
            self.changed_seen.add(changed)
            timing = self.layers[want.layer]
            if want.position == 0:
                timing["first_write"] = self.cycle
            else:
                assert self.cycle == timing["last_write"] + 1, f"{where}: write phase stalled"
            timing["last_write"] = self.cycle
            if want.tag_bits == timing["last_tag"]:
                self.layers_open -= 1
            self.written += 1
        if int(dut.parity_valid_o.value):
            assert self.parities, f"cycle {self.cycle}: parity with no layer pending"
            layer, tag_bits, fail, last_read = self.parities.popleft()
            assert self.cycle == last_read + 1, f"layer {layer}: parity {self.cycle - last_read} " \
                "cycles after its last read"
            assert int(dut.parity_tag_o.value) == tag_bits, f"layer {layer}: parity tag"
            got = bool(int(dut.parity_fail_o.value))
            assert got == fail, f"layer {layer}: parity fail {got}, expected {fail}"
            self.parity_seen.add(fail)

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.observe()

    def room(self, first):
        in_flight = self.issued - self.written
        if in_flight + 1 > self.qfifo_depth:
            return False
        return not first or self.layers_open + 1 <= self.layer_states

    async def send_layer(self, layer, gap_before=0):
        dut = self.dut
        index = len(self.layers)
        timing = dict(last_read=None, first_write=None, last_write=None, last_tag=None)
        self.layers.append(timing)
        results, parity_fail = reference_layer(
            [(a[:layer.z], r_old[:layer.z]) for a, r_old in layer.reads], layer.z, layer.scale,
            layer.offset)
        for k, ((a, r_old), tag) in enumerate(zip(layer.reads, layer.tags)):
            gap = gap_before if k == 0 else (layer.gaps[k] if layer.gaps else 0)
            for _ in range(gap):
                self.drive_idle()
                await self.step()
            while not self.room(k == 0):
                self.drive_idle()
                await self.step()
            dut.rd_valid_i.value = 1
            for name, value in tag.items():
                getattr(dut, f"rd_{name}_i").value = value
            dut.rd_app_i.value = pack(a, APP_WIDTH)
            dut.rd_msg_i.value = pack(r_old, MSG_WIDTH)
            tag_bits = await self.read_tag()
            a_new, r_new, changed = results[k]
            self.pending.append(Entry(index, k, tag_bits, a_new, r_new, changed, layer.z))
            self.issued += 1
            if k == 0:
                self.layers_open += 1
            self.max_in_flight = max(self.max_in_flight, self.issued - self.written)
            self.max_layers = max(self.max_layers, self.layers_open)
            if k == len(layer.reads) - 1:
                timing["last_read"] = self.cycle
                timing["last_tag"] = tag_bits
                self.parities.append((index, tag_bits, parity_fail, self.cycle))
            await self.step()
        self.drive_idle()

    async def send_layer_cut(self, layer, cut):
        """Send the first entries of a layer without its last flag, then idle."""
        dut = self.dut
        for k, tag in enumerate(layer.tags[:cut]):
            dut.rd_valid_i.value = 1
            for name, value in tag.items():
                getattr(dut, f"rd_{name}_i").value = value
            dut.rd_last_i.value = 0
            dut.rd_app_i.value = pack(layer.reads[k][0], APP_WIDTH)
            dut.rd_msg_i.value = pack(layer.reads[k][1], MSG_WIDTH)
            await self.step()
        self.drive_idle()

    def reset_state(self):
        self.pending.clear()
        self.parities.clear()
        self.issued = self.written = self.layers_open = 0
        self.layers = []

    async def read_tag(self):
        # The test top packs the tag fields, so the struct layout stays in the RTL.
        await ReadWrite()
        return int(self.dut.rd_tag_o.value)

    async def drain(self, limit=2000):
        self.drive_idle()
        for _ in range(limit):
            if not self.pending and not self.parities:
                break
            await self.step()
        assert not self.pending, f"{len(self.pending)} entries never written"
        assert not self.parities, f"{len(self.parities)} parities never reported"
        for _ in range(8):
            await self.step()
        assert not int(self.dut.wr_valid_o.value)

    def check_timing(self):
        """Each layer's first write comes LATENCY cycles after its last read, or straight after
        the previous layer's last write."""
        previous_end = -1
        for index, timing in enumerate(self.layers):
            if timing["first_write"] is None:
                continue
            due = max(timing["last_read"] + LATENCY, previous_end + 1)
            assert timing["first_write"] == due, \
                f"layer {index}: first write in cycle {timing['first_write']}, due in {due}"
            previous_end = timing["last_write"]


def config(dut):
    lanes = len(dut.rd_app_i) // APP_WIDTH
    return lanes, int(cocotb.plusargs.get("qfifo_depth", 64)), int(cocotb.plusargs.get(
        "layer_states", 4))


async def start_bench(dut):
    lanes, qfifo_depth, layer_states = config(dut)
    bench = Bench(dut, qfifo_depth, layer_states)
    await bench.start()
    return bench


# TESTS


@cocotb.test()
async def random_layers(dut):
    """Random layers of degree 2 to 24 in every style, two frames alternating, with gaps."""
    rng = random.Random(21)
    random.seed(21)
    bench = await start_bench(dut)
    count = 300 if bench.lanes <= 16 else 80
    for index in range(count):
        layer = random_layer(rng, bench.lanes, rng.randint(2, 24), index % 2)
        layer.gaps = [rng.choice([0, 0, 0, 0, 1, 3]) for _ in layer.reads]
        await bench.send_layer(layer, gap_before=rng.choice([0, 0, 1, 2, 7]))
    await bench.drain()
    bench.check_timing()
    assert bench.changed_seen == {False, True}, f"changed flags seen: {bench.changed_seen}"
    assert bench.parity_seen == {False, True}, f"parity flags seen: {bench.parity_seen}"


@cocotb.test()
async def back_to_back(dut):
    """Layers with no idle cycle, short ones after long ones, as fast as the bounds allow."""
    rng = random.Random(22)
    random.seed(22)
    bench = await start_bench(dut)
    degrees = [24, 2, 2, 2, 3, 24, 24, 2, 5, 2, 24, 3, 2, 2, 2, 2, 13, 2, 24, 24, 2]
    degrees += [rng.randint(2, 24) for _ in range(60 if bench.lanes <= 16 else 20)]
    for index, degree in enumerate(degrees):
        await bench.send_layer(random_layer(rng, bench.lanes, degree, index % 2))
    await bench.drain()
    bench.check_timing()
    assert bench.max_layers == bench.layer_states, \
        f"at most {bench.max_layers} of {bench.layer_states} layer states used"
    if bench.qfifo_depth <= MAX_DEGREE:
        assert bench.max_in_flight == bench.qfifo_depth, \
            f"at most {bench.max_in_flight} of {bench.qfifo_depth} entries in flight"


@cocotb.test()
async def single_layers(dut):
    """Layers alone, each drained before the next: the latency figure and one of each style."""
    rng = random.Random(23)
    random.seed(23)
    bench = await start_bench(dut)
    for style in STYLES:
        for degree in (2, 24):
            for z in (1, bench.lanes):
                await bench.send_layer(random_layer(rng, bench.lanes, degree, 0, style, z))
                await bench.drain()
    bench.check_timing()
    for timing in bench.layers:
        assert timing["first_write"] - timing["last_read"] == LATENCY


@cocotb.test()
async def directed_minimum(dut):
    """Hand-worked rows: ties keep the earlier index, 63 never takes the index, scale and
    offset round down and clip at zero."""
    random.seed(24)
    bench = await start_bench(dut)
    lanes = bench.lanes
    # Row values chosen per lane; the expected numbers are worked from the algorithm by hand.
    cases = [
        # (a per entry, r_old per entry, scale, offset, expected r_new, expected a_new)
        ([10, 20, 10], [0, 0, 0], 16, 0, [10, 10, 10], [20, 30, 20]),
        ([-10, 20, 30], [0, 0, 0], 8, 0, [10, -5, -5], [0, 15, 25]),
        ([100, 100, 100], [0, 0, 0], 16, 0, [63, 63, 63], [163, 163, 163]),
        ([5, 7, 9], [0, 0, 0], 16, 15, [0, 0, 0], [5, 7, 9]),
        ([5, 7, 9], [0, 0, 0], 3, 0, [1, 0, 0], [6, 7, 9]),
        ([511, 511], [-63, -63], 16, 0, [63, 63], [511, 511]),
        ([-511, 3], [63, 0], 16, 1, [2, -62], [-509, -59]),
    ]
    for a_list, r_list, scale, offset, want_r, want_a in cases:
        degree = len(a_list)
        reads = [([a_list[k]] * lanes, [r_list[k]] * lanes) for k in range(degree)]
        results, _ = reference_layer(reads, lanes, scale, offset)
        assert [results[k][1][0] for k in range(degree)] == want_r, \
            f"reference model: R_new {[results[k][1][0] for k in range(degree)]}, want {want_r}"
        assert [results[k][0][0] for k in range(degree)] == want_a
        layer = random_layer(random.Random(degree), lanes, degree, 0, "random", lanes)
        layer.reads, layer.scale, layer.offset = reads, scale, offset
        for tag in layer.tags:
            tag["scale"], tag["offset"] = scale, offset
        await bench.send_layer(layer)
    await bench.drain()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of a layer and of a write phase, then layers right after it."""
    rng = random.Random(25)
    random.seed(25)
    bench = await start_bench(dut)
    lanes = bench.lanes
    for cut in (5, 30):
        for index in range(3):
            await bench.send_layer(random_layer(rng, lanes, 12, index % 2))
        await bench.send_layer_cut(random_layer(rng, lanes, 20, 1), cut)
        bench.dut.rst_ni.value = 0
        await FallingEdge(bench.dut.clk_i)
        assert not int(bench.dut.wr_valid_o.value), "write during reset"
        assert not int(bench.dut.parity_valid_o.value), "parity during reset"
        bench.reset_state()
        bench.dut.rst_ni.value = 1
        for index in range(6):
            await bench.send_layer(random_layer(rng, lanes, rng.randint(2, 24), index % 2))
        await bench.drain()
        bench.check_timing()


def cnu_test(name, lanes, qfifo_depth=64, layer_states=4):
    run(name, "tb_cnu", "test_cnu", sources=SOURCES, flist=None,
        parameters={"Lanes": lanes, "QfifoDepth": qfifo_depth, "LayerStates": layer_states},
        plusargs=[f"+qfifo_depth={qfifo_depth}", f"+layer_states={layer_states}"])


def test_cnu_lanes8():
    cnu_test("ldpc_cnu_8", 8)


def test_cnu_lanes13_shallow():
    # A Q FIFO of 24 entries is just past the RAM threshold at 13 lanes, and with two layer
    # states the feeder waits on both bounds.
    cnu_test("ldpc_cnu_13", 13, qfifo_depth=24, layer_states=2)


def test_cnu_lanes8_flops():
    # The same depths at 8 lanes keep the Q FIFO in flops.
    cnu_test("ldpc_cnu_8_flops", 8, qfifo_depth=24, layer_states=2)


def test_cnu_lanes96():
    cnu_test("ldpc_cnu_96", 96)
