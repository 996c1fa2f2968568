import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import gr_dmd_model as model
from common.runner import run

RTL_SOURCES = [
    "rtl/demod/gr_dmd_pkg.sv",
    "rtl/demod/gr_dmd_cordic.sv",
    "rtl/demod/gr_dmd_acq_corr.sv",
    "rtl/demod/gr_dmd_acq_peak.sv",
    "rtl/demod/gr_dmd_acq_frac.sv",
    "rtl/demod/gr_dmd_acq_amp.sv",
    "rtl/demod/gr_dmd_acq_est.sv",
    "rtl/demod/gr_dmd_acq_noise.sv",
    "rtl/demod/gr_dmd_acq.sv",
]
TB_SOURCES = ["dv/demod/units/tb/tb_acq.sv"]

CARRIERS = 16
RING_WORDS = 256
SAMPLE_BITS = 12
INDEX_MASK = (1 << 32) - 1
BUDGET = 136  # cycles from the first read to the result at P = 64, H = 16 (specification)
PREAMBLES = 4
PREAMBLE_MAX = 64
SEGMENTS = range(2, 9)
RECOMMENDED_THRESHOLD = 1152
MF_COEFS = model.mf_coefficients()

RSP_FIELDS = ("carrier", "slot", "detected", "position", "fraction", "freq", "phase", "gain",
              "amplitude", "metric")


def unsigned(value, width):
    return int(value) & ((1 << width) - 1)


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def pack_word(even, odd):
    word = 0
    for position, rail in enumerate((even[0], even[1], odd[0], odd[1])):
        word |= unsigned(rail, SAMPLE_BITS) << (SAMPLE_BITS * position)
    return word


def pack_preambles(symbols):
    word = 0
    for preamble in range(PREAMBLES):
        for index, code in enumerate(symbols[preamble]):
            word |= (int(code) & 3) << (2 * (preamble * PREAMBLE_MAX + index))
    return word


def expected_fields(response):
    fields = {name: int(getattr(response, name)) for name in RSP_FIELDS}
    fields["freq"] = signed(fields["freq"], 16)
    return fields


class Region:
    """Filtered samples of one carrier, element i being filtered index base + i."""

    def __init__(self, samples, base=0):
        self.samples = np.asarray(samples, dtype=np.int64)
        self.base = int(base) & INDEX_MASK

    def sample(self, index):
        return self.samples[(index - self.base) & INDEX_MASK]


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.cycle = 0
        self.settings = model.Settings(
            preamble_symbols=[[rng.randrange(4) for _ in range(PREAMBLE_MAX)]
                              for _ in range(PREAMBLES)],
            threshold=RECOMMENDED_THRESHOLD)
        self.latencies = []
        self.checked = 0
        self.detected = 0

    # CLOCK AND RESET

    async def tick(self, count=1):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("mem_we_i", "req_valid_i", "fsample_valid_i", "fsample_outside_i",
                     "noise_write_valid_i", "mem_addr_i", "mem_data_i", "req_carrier_i",
                     "req_slot_i", "req_centre_i", "req_half_window_i", "req_preamble_i",
                     "fsample_carrier_i", "fsample_iq_i", "noise_write_carrier_i",
                     "noise_write_value_i"):
            getattr(dut, name).value = 0
        dut.req_segments_i.value = 2
        dut.noise_shift_i.value = 8
        dut.noise_hold_i.value = (1 << CARRIERS) - 1
        self.apply_settings()
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        await self.tick(3)
        dut.rst_ni.value = 1
        await self.tick()

    def apply_settings(self):
        self.dut.preamble_symbols_i.value = pack_preambles(self.settings.preamble_symbols)
        self.dut.threshold_i.value = int(self.settings.threshold)

    # RING MEMORY AND FLOORS

    async def load(self, carrier, region, first, last):
        """Writes the ring words that hold filtered samples first .. last of a carrier."""
        dut = self.dut
        word = (first & INDEX_MASK) >> 1
        end = (last & INDEX_MASK) >> 1
        count = ((end - word) & (INDEX_MASK >> 1)) + 1
        assert count <= RING_WORDS
        for step in range(count):
            index = ((word + step) & (INDEX_MASK >> 1)) << 1
            dut.mem_we_i.value = 1
            dut.mem_addr_i.value = carrier * RING_WORDS + (word + step) % RING_WORDS
            dut.mem_data_i.value = pack_word(region.sample(index), region.sample(index + 1))
            await self.tick()
        dut.mem_we_i.value = 0

    async def write_floor(self, carrier, value):
        dut = self.dut
        dut.noise_write_valid_i.value = 1
        dut.noise_write_carrier_i.value = carrier
        dut.noise_write_value_i.value = value
        await self.tick()
        dut.noise_write_valid_i.value = 0

    def floor_out(self, carrier):
        return (int(self.dut.noise_floor_o.value) >> (32 * carrier)) & 0xFFFFFFFF

    # SEARCHES

    def read_rsp(self):
        dut = self.dut
        return {
            "carrier": int(dut.rsp_carrier_o.value),
            "slot": int(dut.rsp_slot_o.value),
            "detected": int(dut.rsp_detected_o.value),
            "position": int(dut.rsp_position_o.value),
            "fraction": int(dut.rsp_fraction_o.value),
            "freq": signed(dut.rsp_freq_o.value, 16),
            "phase": int(dut.rsp_phase_o.value),
            "gain": int(dut.rsp_gain_o.value),
            "amplitude": int(dut.rsp_amplitude_o.value),
            "metric": int(dut.rsp_metric_o.value),
        }

    async def issue(self, request):
        """Raises a request in the first cycle in which the engine is ready."""
        dut = self.dut
        while not int(dut.req_ready_o.value):
            await self.tick()
        dut.req_valid_i.value = 1
        dut.req_carrier_i.value = request.carrier
        dut.req_slot_i.value = request.slot
        dut.req_centre_i.value = request.centre & INDEX_MASK
        dut.req_half_window_i.value = request.half_window
        dut.req_preamble_i.value = request.preamble
        dut.req_segments_i.value = request.segments
        floor = self.floor_out(request.carrier)
        await self.tick()
        dut.req_valid_i.value = 0
        return floor

    async def collect(self):
        """Waits for the result; returns it with the cycles from the first read."""
        dut = self.dut
        first_read = None
        for _ in range(400):
            if first_read is None and int(dut.rd_valid_o.value):
                first_read = self.cycle
            if int(dut.rsp_valid_o.value):
                assert first_read is not None, "result without any read"
                return self.read_rsp(), self.cycle - first_read
            await self.tick()
        raise AssertionError("no result within 400 cycles")

    async def search(self, request, region, label=""):
        floor = await self.issue(request)
        actual, latency = await self.collect()
        expected = expected_fields(
            model.acquire(region.samples, request, self.settings, floor, base=region.base))
        where = (f"{label}: c {request.centre} H {request.half_window} G {request.segments} "
                 f"preamble {request.preamble} carrier {request.carrier} floor {floor} "
                 f"threshold {self.settings.threshold}")
        assert actual == expected, f"{where}\n  design {actual}\n  model  {expected}"
        self.latencies.append((request.segments, request.half_window, latency))
        assert latency <= BUDGET, f"{where}: {latency} cycles from the first read"
        self.checked += 1
        self.detected += actual["detected"]
        return actual, latency

    async def load_and_search(self, request, region, label=""):
        h, p = request.half_window, 8 * request.segments
        await self.load(request.carrier, region, request.centre - 2 * h - 4,
                        request.centre + 2 * h + 2 * p + 3)
        return await self.search(request, region, label)


# STIMULUS

def burst_region(rng, segments, half_window, preamble, codes, offset, power_db=-6.0,
                 esn0_db=20.0, freq=None, phase=None):
    """A channel-model burst whose first preamble symbol lies offset samples from c."""
    length = 2 * (8 * segments) + 4 * half_window + 160
    start = 40 + 2 * half_window
    burst = model.random_burst(rng, start, preamble_length=8 * segments, data_symbols=32,
                               timing=offset, freq=freq, phase=phase, ppm=0.0,
                               power_db=power_db, preamble=codes[:8 * segments])
    samples = model.channel_samples(length, burst, rng, esn0_db=esn0_db)
    shift = model.recommended_mf_shift(MF_COEFS, 0.0)
    filtered = model.matched_filter(samples, MF_COEFS, shift)
    centre = start + model.MF_DELAY
    request = model.AcqRequest(centre=centre, half_window=half_window, preamble=preamble,
                               segments=segments)
    return request, Region(filtered)


def uniform_region(rng, request, low, high, base_offset=0):
    """Filtered samples drawn uniformly around the region of a request."""
    h, p = request.half_window, 8 * request.segments
    base = (request.centre - 2 * h - 8 + base_offset) & INDEX_MASK
    samples = rng.integers(low, high + 1, size=(4 * h + 2 * p + 24, 2))
    return Region(samples, base)


async def start_bench(dut, seed):
    bench = Bench(dut, random.Random(seed))
    await bench.start()
    return bench


# TESTS


@cocotb.test()
async def preamble_lengths(dut):
    """Channel-model bursts at every preamble length, timing, frequency and power."""
    bench = await start_bench(dut, 1)
    rng = np.random.default_rng(101)
    for segments in SEGMENTS:
        for trial in range(6):
            half_window = int(rng.choice([0, 16, int(rng.integers(1, 16))]))
            preamble = int(rng.integers(0, PREAMBLES))
            offset = float(rng.uniform(-2 * half_window - 0.5, 2 * half_window + 0.5))
            request, region = burst_region(rng, segments, half_window, preamble,
                                           bench.settings.preamble_symbols[preamble], offset,
                                           power_db=float(rng.uniform(-24, 0)),
                                           esn0_db=float(rng.uniform(0, 30)))
            request.carrier = int(rng.integers(0, CARRIERS))
            request.slot = int(rng.integers(0, 4))
            await bench.write_floor(request.carrier, int(rng.integers(1, 1 << 16)))
            await bench.load_and_search(request, region, f"G {segments} trial {trial}")
    assert bench.detected >= bench.checked - 4, f"{bench.detected} of {bench.checked} found"


@cocotb.test()
async def window_edges(dut):
    """Peaks at both edges of the window and just beyond them, H = 0 and 16 included."""
    bench = await start_bench(dut, 2)
    rng = np.random.default_rng(102)
    for half_window in (0, 1, 8, 16):
        edge = 2 * half_window
        for offset in (-edge - 1.5, -edge - 1.0, -edge - 0.5, -edge, -edge + 0.25,
                       edge - 0.25, edge, edge + 0.5, edge + 1.0, edge + 1.5):
            segments = int(rng.integers(2, 9))
            request, region = burst_region(rng, segments, half_window, 1,
                                           bench.settings.preamble_symbols[1], offset,
                                           esn0_db=40.0)
            request.carrier = 3
            await bench.write_floor(3, 1000)
            actual, _ = await bench.load_and_search(request, region,
                                                    f"H {half_window} offset {offset}")
            assert actual["detected"]
            peak = (actual["position"] - request.centre + (actual["fraction"] >= 1 << 15)) \
                & INDEX_MASK
            peak = peak - (1 << 32) if peak >> 31 else peak
            assert abs(peak) <= edge + 1, f"peak {peak} outside the window of H {half_window}"


@cocotb.test()
async def ties(dut):
    """Equal metrics: constant regions, zero regions and tiny values."""
    bench = await start_bench(dut, 3)
    rng = np.random.default_rng(103)
    symbols = bench.settings.preamble_symbols
    symbols[0] = [0] * PREAMBLE_MAX
    symbols[1] = [3] * PREAMBLE_MAX
    bench.apply_settings()
    for half_window in (0, 3, 16):
        for segments in (2, 5, 8):
            request = model.AcqRequest(centre=int(rng.integers(0, 1 << 32)),
                                       half_window=half_window, preamble=0, segments=segments,
                                       carrier=5)
            for value in ((0, 0), (100, -37), (-2048, -2048), (2047, 2047)):
                region = uniform_region(rng, request, 0, 0)
                region.samples[:, 0] = value[0]
                region.samples[:, 1] = value[1]
                for floor in (0, 5):
                    await bench.write_floor(5, floor)
                    actual, _ = await bench.load_and_search(request, region, f"constant {value}")
                    if value != (0, 0):
                        assert actual["detected"] or floor, "a constant region is found"
            region = uniform_region(rng, request, -1, 1)
            await bench.write_floor(5, 0)
            await bench.load_and_search(request, region, "tiny values")


@cocotb.test()
async def noise_only(dut):
    """Noise without a burst against a settled floor: MISSED with the highest metric."""
    bench = await start_bench(dut, 4)
    rng = np.random.default_rng(104)
    missed = 0
    for trial in range(40):
        segments = 4 if trial % 2 else int(rng.integers(2, 9))
        half_window = 8 if trial % 2 else int(rng.integers(0, 17))
        request = model.AcqRequest(centre=int(rng.integers(0, 1 << 32)),
                                   half_window=half_window, preamble=trial % PREAMBLES,
                                   segments=segments, carrier=trial % CARRIERS)
        sigma = float(rng.uniform(8, 300))
        region = uniform_region(rng, request, 0, 0)
        region.samples[:] = np.clip(np.rint(rng.normal(0, sigma, region.samples.shape)),
                                    -2048, 2047).astype(np.int64)
        floor = int(round(256 * 2 * sigma * sigma))
        await bench.write_floor(request.carrier, floor)
        actual, _ = await bench.load_and_search(request, region, f"noise {trial}")
        missed += not actual["detected"]
    assert missed >= 38, f"only {missed} of 40 noise windows missed"


@cocotb.test()
async def saturated(dut):
    """Samples at the rails' limits, including the largest metric of all."""
    bench = await start_bench(dut, 5)
    rng = np.random.default_rng(105)
    symbols = bench.settings.preamble_symbols
    symbols[2] = [3] * PREAMBLE_MAX
    bench.apply_settings()
    for trial in range(24):
        request = model.AcqRequest(centre=int(rng.integers(0, 1 << 32)),
                                   half_window=int(rng.integers(0, 17)),
                                   preamble=2 if trial < 8 else int(rng.integers(0, 4)),
                                   segments=8 if trial < 8 else int(rng.integers(2, 9)),
                                   carrier=int(rng.integers(0, CARRIERS)))
        region = uniform_region(rng, request, 0, 0)
        if trial < 8:
            region.samples[:] = -2048
        else:
            region.samples[:] = rng.choice([-2048, 2047], size=region.samples.shape)
        await bench.write_floor(request.carrier, int(rng.choice([0, 1, 0xFFFFFFFF])))
        bench.settings.threshold = int(rng.integers(0, 1 << 16))
        bench.apply_settings()
        actual, _ = await bench.load_and_search(request, region, f"saturated {trial}")
        if trial < 8:
            assert actual["metric"] == 11 << 28, "all-saturated region gives the largest metric"


@cocotb.test()
async def random_back_to_back(dut):
    """Random regions, settings and carriers, each request in the first ready cycle."""
    bench = await start_bench(dut, 6)
    rng = np.random.default_rng(106)
    for batch in range(4):
        pending = []
        for carrier in range(CARRIERS):
            # Carriers 0 and 1 have regions across the index wrap
            if carrier == 0:
                centre = int(rng.integers(0, 40))
            elif carrier == 1:
                centre = (1 << 32) - int(rng.integers(1, 200))
            else:
                centre = int(rng.integers(0, 1 << 32))
            request = model.AcqRequest(centre=centre,
                                       half_window=int(rng.integers(0, 17)),
                                       preamble=int(rng.integers(0, 4)),
                                       segments=int(rng.integers(2, 9)), carrier=carrier,
                                       slot=int(rng.integers(0, 4)))
            scale = int(rng.choice([3, 60, 2047]))
            region = uniform_region(rng, request, -scale - 1, scale, int(rng.integers(0, 2)))
            h, p = request.half_window, 8 * request.segments
            await bench.load(carrier, region, request.centre - 2 * h - 4,
                             request.centre + 2 * h + 2 * p + 3)
            await bench.write_floor(carrier, int(rng.integers(0, 1 << 20)))
            pending.append((request, region))
        bench.settings.threshold = int(rng.integers(0, 1 << 16))
        bench.apply_settings()
        for index, (request, region) in enumerate(pending):
            await bench.search(request, region, f"back-to-back {batch}.{index}")
    assert bench.detected not in (0, bench.checked), "threshold decided nothing"


@cocotb.test()
async def budget(dut):
    """Cycles from the first read to the result at P = 64 and H = 16, and below."""
    bench = await start_bench(dut, 7)
    rng = np.random.default_rng(107)
    for trial in range(6):
        request, region = burst_region(rng, 8, 16, 0, bench.settings.preamble_symbols[0],
                                       float(rng.uniform(-32, 32)))
        await bench.write_floor(0, 1)
        actual, _ = await bench.load_and_search(request, region, f"budget {trial}")
        assert actual["detected"]
    for segments in (2, 4):
        for half_window in (0, 8):
            request, region = burst_region(rng, segments, half_window, 0,
                                           bench.settings.preamble_symbols[0], 0.0)
            await bench.load_and_search(request, region, "short")
    worst = {}
    for segments, half_window, latency in bench.latencies:
        key = (8 * segments, half_window)
        worst[key] = max(worst.get(key, 0), latency)
    for (preamble_length, half_window), latency in sorted(worst.items()):
        dut._log.info(f"P = {preamble_length}, H = {half_window}: {latency} cycles "
                      "from the first read to the result")
    assert worst[(64, 16)] <= BUDGET


@cocotb.test()
async def noise_floor(dut):
    """Averaging, NOISE_SHIFT, NOISE_HOLD and register writes, checked every cycle."""
    bench = await start_bench(dut, 8)
    rng = np.random.default_rng(108)
    floors = [0] * CARRIERS
    for carrier in range(CARRIERS):
        assert bench.floor_out(carrier) == 0, "floors reset to zero"
    pending = None  # sample of the previous cycle, averaged at the end of this one
    shift = 8
    hold = 0
    dut.noise_hold_i.value = hold
    for cycle in range(6000):
        if cycle % 500 == 0:
            shift = int(rng.integers(0, 16))
        if rng.random() < 0.01:
            hold ^= 1 << int(rng.integers(0, CARRIERS))
        dut.noise_shift_i.value = shift
        dut.noise_hold_i.value = hold

        write = None
        if rng.random() < 0.02:
            carrier = pending[0] if pending and rng.random() < 0.5 else int(rng.integers(0, 16))
            write = (carrier, int(rng.choice([0, int(rng.integers(0, 1 << 32)), 0xFFFFFFFF])))
        dut.noise_write_valid_i.value = write is not None
        if write:
            dut.noise_write_carrier_i.value = write[0]
            dut.noise_write_value_i.value = write[1]

        sample = None
        if rng.random() < 0.8:
            carrier = int(rng.integers(0, CARRIERS))
            scale = int(rng.choice([2047, 300, 10]))
            iq = (int(rng.integers(-scale - 1, scale + 1)),
                  int(rng.integers(-scale - 1, scale + 1)))
            outside = rng.random() < 0.7
            dut.fsample_valid_i.value = 1
            dut.fsample_carrier_i.value = carrier
            dut.fsample_iq_i.value = (unsigned(iq[1], 12) << 12) | unsigned(iq[0], 12)
            dut.fsample_outside_i.value = int(outside)
            sample = (carrier, iq) if outside else None
        else:
            dut.fsample_valid_i.value = 0
            dut.fsample_outside_i.value = int(rng.random() < 0.5)

        # Effects at the end of this cycle: the previous sample's average, then the write
        if pending and not (hold >> pending[0]) & 1:
            floors[pending[0]] = model.noise_floor_update(floors[pending[0]], pending[1], shift)
        if write:
            floors[write[0]] = write[1]
        pending = sample
        await bench.tick()
        for carrier in range(CARRIERS):
            assert bench.floor_out(carrier) == floors[carrier], \
                f"cycle {cycle} carrier {carrier}: {bench.floor_out(carrier)} != {floors[carrier]}"
    dut.fsample_valid_i.value = 0
    dut.noise_write_valid_i.value = 0


@cocotb.test()
async def reset_mid_search(dut):
    """Reset at random points of a search, then a request in the first cycle after it."""
    bench = await start_bench(dut, 9)
    rng = np.random.default_rng(109)
    for trial in range(8):
        request, region = burst_region(rng, int(rng.integers(2, 9)), int(rng.integers(0, 17)),
                                       0, bench.settings.preamble_symbols[0], 0.0)
        request.carrier = 7
        h, p = request.half_window, 8 * request.segments
        await bench.load(7, region, request.centre - 2 * h - 4, request.centre + 2 * h + 2 * p + 3)
        await bench.write_floor(7, 12345)
        await bench.issue(request)
        await bench.tick(int(rng.integers(0, 120)))

        dut.rst_ni.value = 0
        await Timer(3, unit="ns")
        assert not int(dut.busy_o.value) and not int(dut.rd_valid_o.value)
        assert not int(dut.rsp_valid_o.value)
        await bench.tick(2)
        assert bench.floor_out(7) == 0, "reset clears the floor"
        dut.rst_ni.value = 1

        # First cycle out of reset
        assert int(dut.req_ready_o.value)
        if trial % 2:
            await bench.write_floor(7, 777)
        await bench.search(request, region, f"after reset {trial}")


def test_acq():
    run("demod_acq", "tb_acq", "test_acq", sources=[*RTL_SOURCES, *TB_SOURCES], flist=None,
        seed=1)


# LATE AT THE TAKE

PLAN_ACQ = "tb_plan_acq"
LATE_BEHIND = 480


@cocotb.test(skip=os.environ.get("COCOTB_TOPLEVEL") != PLAN_ACQ)
async def late_at_take(dut):
    """A request held back until its region is 479, 480 or more samples behind at the take."""
    rng = np.random.default_rng(110)
    settings = model.Settings(preamble_symbols=[[int(rng.integers(0, 4)) for _ in range(64)]
                                                for _ in range(PREAMBLES)],
                              preamble_segments=[2, 4, 6, 8], threshold=RECOMMENDED_THRESHOLD)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    for behind in (LATE_BEHIND - 1, LATE_BEHIND, LATE_BEHIND - 2, LATE_BEHIND + 1, 505):
        for name in ("in_valid_i", "in_carrier_i", "fsample_valid_i", "fsample_carrier_i",
                     "fsample_index_i", "mem_we_i", "mem_carrier_i", "mem_word_i", "mem_data_i",
                     "push_valid_i", "push_start_i", "push_carrier_i", "push_half_window_i",
                     "push_preamble_i", "push_modulation_i", "push_data_symbols_i",
                     "push_tag_i"):
            getattr(dut, name).value = 0
        dut.carrier_enable_i.value = 1
        dut.preamble_segments_i.value = sum(segments << (4 * index) for index, segments
                                            in enumerate(settings.preamble_segments))
        dut.preamble_symbols_i.value = pack_preambles(settings.preamble_symbols)
        dut.threshold_i.value = settings.threshold
        dut.hold_i.value = 1
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

        # an entry of carrier 0 with H = 0 and 16 preamble symbols, pushed before its region
        start, tag = 100, behind & 0xFF
        centre = start + model.MF_DELAY
        region_start = centre - 4
        region_end = centre + 2 * 16 + 3
        dut.push_valid_i.value = 1
        dut.push_start_i.value = start
        dut.push_half_window_i.value = 0
        dut.push_data_symbols_i.value = 64
        dut.push_tag_i.value = tag
        await FallingEdge(dut.clk_i)
        assert int(dut.push_ready_o.value), "push refused"
        dut.push_valid_i.value = 0

        # samples every 8 cycles until the region start is behind by the given count
        samples = rng.integers(-300, 300, size=(region_start + behind, 2))
        queued = None
        for index in range(region_start + behind):
            dut.in_valid_i.value = 1
            dut.fsample_valid_i.value = 1
            dut.fsample_index_i.value = index
            if index % 2:
                dut.mem_we_i.value = 1
                dut.mem_word_i.value = index // 2
                dut.mem_data_i.value = pack_word(samples[index - 1], samples[index])
            await FallingEdge(dut.clk_i)
            for name in ("in_valid_i", "fsample_valid_i", "mem_we_i"):
                getattr(dut, name).value = 0
            for _ in range(7):
                if queued is None and int(dut.acq_queue_level_o.value):
                    queued = index
                assert not int(dut.status_valid_o.value), "status before the take"
                await FallingEdge(dut.clk_i)
        # the request waits once the word of the region's last sample is written
        assert queued == region_end | 1, f"request queued at sample {queued}"

        # the take, with the counter still for the cycles around it
        for _ in range(16):
            await FallingEdge(dut.clk_i)
        dut.hold_i.value = 0
        taken = False
        status = None
        start_fields = None
        for _ in range(400):
            await ReadOnly()
            taken = taken or bool(int(dut.req_taken_o.value))
            if int(dut.status_valid_o.value):
                status = {name: int(getattr(dut, f"status_{name}_o").value)
                          for name in ("tag", "carrier", "result", "timing", "freq",
                                       "amplitude", "phase", "metric")}
            if int(dut.trk_start_valid_o.value):
                start_fields = {name: int(getattr(dut, f"trk_{name}_o").value)
                                for name in ("position", "fraction", "freq", "phase", "gain")}
            await FallingEdge(dut.clk_i)
            if status or start_fields:
                break
        if behind >= LATE_BEHIND:
            assert start_fields is None, f"behind {behind}: tracked {start_fields}"
            assert status == {"tag": tag, "carrier": 0, "result": model.LATE, "timing": 0,
                              "freq": 0, "amplitude": 0, "phase": 0, "metric": 0}, (
                f"behind {behind}: status {status}")
        else:
            request = model.AcqRequest(centre=centre, half_window=0, preamble=0, segments=2)
            expected = expected_fields(model.acquire(samples, request, settings, 0))
            assert taken and status is None and start_fields is not None, (
                f"behind {behind}: status {status}, no tracker start")
            assert expected["detected"], "the model misses a region with a floor of zero"
            got = {**start_fields, "freq": signed(start_fields["freq"], 16)}
            want = {name: expected[name] for name in got}
            assert got == want, f"behind {behind}: start {got}, model {want}"
        dut._log.info("behind %d: %s", behind, "LATE" if status else "searched")


def test_acq_late_at_take():
    run("demod_plan_acq", PLAN_ACQ, "test_acq", sources=["dv/demod/units/tb/tb_plan_acq.sv"],
        flist="rtl/demod/demod.f", seed=1, testcase="late_at_take")
