from dataclasses import dataclass

# REGISTER MAP

ID = 0x000
BUILD = 0x004
CTRL = 0x008
CARRIER_EN = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
STATE = 0x018
RATE_ERROR = 0x01C
SF_FLAGS = 0x020
THRESHOLD = 0x024
NOISE_HOLD = 0x028
TIMING_LOOP = 0x02C
PHASE_LOOP = 0x030
PLAN_START = 0x040
PLAN_CFG = 0x044
PLAN_DATA = 0x048
PLAN_PUSH = 0x04C
PLAN_LEVEL0 = 0x050
PLAN_LEVEL1 = 0x054
PRE_LEN = 0x060
STATUS_0 = 0x070
STATUS_POP = 0x080
CNT_RESULT = 0x0A0
CNT_REFUSED = 0x0BC
SF_COUNT = 0x100
SAMPLE_COUNT = 0x140
NOISE_FLOOR = 0x200
MF_COEF = 0x300
PRE_SYM = 0x400

ID_VALUE = 0x47440100

CTRL_RESET = 0x806  # MF_SHIFT 6, NOISE_SHIFT 8

IRQ_STATUS_READY = 1 << 0
IRQ_PUSH_REFUSED = 1 << 1
IRQ_RATE_ERROR = 1 << 2
IRQ_SUPERFRAME = 1 << 3
IRQ_BITS = 0xF

MAX_CARRIERS = 16
PREAMBLES = 4
PREAMBLE_WORDS = 4
MF_COEFS = 17
STATUS_WORDS = 4
RESULTS = 7

# RESULT CODES

DETECTED = 0
MISSED = 1
LATE = 2
CONFIG_ERROR = 3
OVERRUN = 4
RATE_ERROR_RESULT = 5
ABORTED = 6

RESULT_NAMES = {DETECTED: "DETECTED", MISSED: "MISSED", LATE: "LATE",
                CONFIG_ERROR: "CONFIG_ERROR", OVERRUN: "OVERRUN",
                RATE_ERROR_RESULT: "RATE_ERROR", ABORTED: "ABORTED"}

# Results that end a found burst early, closed by a TLAST beat when some beat has left
EARLY_ENDS = (OVERRUN, RATE_ERROR_RESULT, ABORTED)

QPSK, PSK8, QAM16 = 0, 1, 2
BITS_PER_SYMBOL = {QPSK: 2, PSK8: 3, QAM16: 4}

HALF_WINDOW_MAX = 16
DATA_MIN = 32
DATA_MAX = 8192
SEGMENT_LEN = 8
SEGMENTS_MIN = 2
SEGMENTS_MAX = 8


@dataclass(frozen=True)
class BuildConfig:
    """The fields of gr_dmd_cfg_t that a test sees."""

    carriers: int = 16
    counter_width: int = 32
    plan_depth: int = 4
    ring_samples: int = 512
    status_depth: int = 64
    out_depth: int = 32

    @property
    def counter_mask(self):
        return (1 << self.counter_width) - 1

    @property
    def carrier_mask(self):
        return (1 << self.carriers) - 1

    @property
    def build_word(self):
        return (self.carriers | (self.counter_width << 8) | (self.plan_depth << 16)
                | (self.status_depth << 24))


FULL = BuildConfig()
SMALL = BuildConfig(carriers=2, counter_width=16)
SINGLE = BuildConfig(carriers=1)


def cnt_result(code):
    return CNT_RESULT + 4 * code


# Plain read-write registers with their readable bits and reset values
def rw_registers(cfg):
    regs = {
        CTRL: (0x0F0F, CTRL_RESET),
        CARRIER_EN: (cfg.carrier_mask, 0),
        IRQ_ENABLE: (IRQ_BITS, 0),
        THRESHOLD: (0xFFFF, 0),
        NOISE_HOLD: (cfg.carrier_mask, 0),
        TIMING_LOOP: (0x1F1F, 0x0D03),  # KP 3, KI 13
        PHASE_LOOP: (0x07FF1F1F, 0x0F08),  # KP 8, KI 15, LIMIT 0, SOFT 0
        PLAN_START: (0xFFFFFFFF, 0),
        PLAN_CFG: (0x00FF1FFF, 0),
        PLAN_DATA: (0x00FF3FFF, 0),
    }
    for index in range(PREAMBLES):
        regs[PRE_LEN + 4 * index] = (0xF, 0)
    for k in range(MF_COEFS):
        regs[MF_COEF + 4 * k] = (0xFFFF, 0)
    for word in range(PREAMBLES * PREAMBLE_WORDS):
        regs[PRE_SYM + 4 * word] = (0xFFFFFFFF, 0)
    return regs


def mapped(addr):
    """The offset names a register of the map (per-carrier blocks at their full size)."""
    addr &= 0xFFC
    singles = {ID, BUILD, CTRL, CARRIER_EN, IRQ_STATUS, IRQ_ENABLE, STATE, RATE_ERROR, SF_FLAGS,
               THRESHOLD, NOISE_HOLD, TIMING_LOOP, PHASE_LOOP, PLAN_START, PLAN_CFG, PLAN_DATA,
               PLAN_PUSH, PLAN_LEVEL0, PLAN_LEVEL1, STATUS_POP, CNT_REFUSED}
    if addr in singles:
        return True
    ranges = ((PRE_LEN, 4), (STATUS_0, 4), (CNT_RESULT, RESULTS), (SF_COUNT, MAX_CARRIERS),
              (SAMPLE_COUNT, MAX_CARRIERS), (NOISE_FLOOR, MAX_CARRIERS), (MF_COEF, MF_COEFS),
              (PRE_SYM, PREAMBLES * PREAMBLE_WORDS))
    return any(base <= addr < base + 4 * count for base, count in ranges)


def unmapped_samples():
    """Offsets inside the map's gaps and past its end."""
    return (0x034, 0x038, 0x03C, 0x058, 0x05C, 0x084, 0x09C, 0x0C0, 0x0FC, 0x180, 0x1FC, 0x240,
            0x2FC, 0x344, 0x3FC, 0x440, 0x800, 0xFFC)


# PLAN ENTRY REGISTERS

def plan_cfg_word(carrier, half_window, preamble, modulation, tag):
    return ((carrier & 0xF) | ((half_window & 0x1F) << 4) | ((preamble & 0x3) << 9)
            | ((modulation & 0x3) << 11) | ((tag & 0xFF) << 16))


def plan_data_word(data_symbols, llr_scale):
    return (data_symbols & 0x3FFF) | ((llr_scale & 0xFF) << 16)


# STATUS WORDS

def _signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def pack_status(tag, carrier, result, symbols=0, timing=0, freq=0, amplitude=0, phase=0,
                metric=0):
    """The four 32-bit words of a status."""
    word0 = (tag & 0xFF) | ((carrier & 0xF) << 8) | ((result & 0xF) << 12) | (
        (symbols & 0x3FFF) << 16)
    word1 = (timing & 0xFFFF) | ((freq & 0xFFFF) << 16)
    word2 = (amplitude & 0xFFFF) | ((phase & 0xFFFF) << 16)
    word3 = metric & 0xFFFFFFFF
    return (word0, word1, word2, word3)


def unpack_status(words):
    word0, word1, word2, word3 = words
    return {"tag": word0 & 0xFF, "carrier": (word0 >> 8) & 0xF, "result": (word0 >> 12) & 0xF,
            "symbols": (word0 >> 16) & 0x3FFF, "reserved": word0 >> 30,
            "timing": _signed16(word1), "freq": _signed16(word1 >> 16),
            "amplitude": word2 & 0xFFFF, "phase": (word2 >> 16) & 0xFFFF, "metric": word3}


def describe_status(words):
    fields = unpack_status(words)
    name = RESULT_NAMES.get(fields["result"], f"result {fields['result']}")
    return (f"carrier {fields['carrier']} tag {fields['tag']} {name} symbols {fields['symbols']} "
            f"timing {fields['timing']} freq {fields['freq']} amplitude {fields['amplitude']} "
            f"phase {fields['phase']} metric {fields['metric']}")


# STATE REGISTER

def state_fields(word):
    return {"status_level": word & 0x7F, "out_level": (word >> 8) & 0x3F,
            "acq_busy": (word >> 16) & 1, "acq_queue": (word >> 24) & 0xFF}


def plan_level(level0, level1, carrier):
    word = level0 if carrier < 8 else level1
    return (word >> (4 * (carrier % 8))) & 0xF


# PREAMBLE TABLE

def preamble_words(symbols):
    """PRE_SYM words of one preamble from its 64 symbols (bit 0 I sign, bit 1 Q sign)."""
    words = [0] * PREAMBLE_WORDS
    for index, symbol in enumerate(symbols):
        words[index // 16] |= (int(symbol) & 3) << (2 * (index % 16))
    return words


# STATIC REGISTER MODEL

class RegisterModel:
    """Values that software wrote, and the outcome of an access that depends on nothing else.

    read() returns (value, error) with value None where the register follows the block's
    traffic (counters, levels, flags, the status FIFO, estimates).
    """

    DYNAMIC = ("IRQ_STATUS", "STATE", "RATE_ERROR", "SF_FLAGS", "PLAN_LEVEL", "STATUS",
               "CNT", "SF_COUNT", "SAMPLE_COUNT", "NOISE_FLOOR")

    def __init__(self, cfg):
        self.cfg = cfg
        self.reset()

    def reset(self):
        self.masks = {addr: mask for addr, (mask, _) in rw_registers(self.cfg).items()}
        self.values = {addr: value for addr, (_, value) in rw_registers(self.cfg).items()}

    def carrier_of(self, addr, base):
        return (addr - base) // 4

    def write(self, addr, data, strb=0xF):
        """Apply a write; returns the expected PSLVERR (a refused push is not decided here)."""
        addr &= 0xFFC
        if not mapped(addr) or strb != 0xF:
            return True
        if addr in self.masks:
            self.values[addr] = data & self.masks[addr]
        elif NOISE_FLOOR <= addr < NOISE_FLOOR + 4 * MAX_CARRIERS:
            carrier = self.carrier_of(addr, NOISE_FLOOR)
            if carrier < self.cfg.carriers:
                self.values[NOISE_HOLD] |= 1 << carrier
        elif addr == STATUS_POP:
            return None  # fails only when the FIFO is empty
        return False

    def read(self, addr):
        addr &= 0xFFC
        if not mapped(addr):
            return 0, True
        if addr == ID:
            return ID_VALUE, False
        if addr == BUILD:
            return self.cfg.build_word, False
        if addr in self.values:
            return self.values[addr], False
        if addr in (PLAN_PUSH, STATUS_POP):
            return 0, False  # write-only registers read as zero
        for base in (SF_COUNT, SAMPLE_COUNT, NOISE_FLOOR):
            if base <= addr < base + 4 * MAX_CARRIERS and \
                    self.carrier_of(addr, base) >= self.cfg.carriers:
                return 0, False
        return None, False

    # run-time settings

    @property
    def carrier_enable(self):
        return self.values[CARRIER_EN]

    @property
    def mf_shift(self):
        return self.values[CTRL] & 0xF

    @property
    def noise_shift(self):
        return (self.values[CTRL] >> 8) & 0xF

    @property
    def preamble_segments(self):
        return [self.values[PRE_LEN + 4 * index] for index in range(PREAMBLES)]

    @property
    def mf_coef(self):
        return [self.values[MF_COEF + 4 * k] for k in range(MF_COEFS)]

    @property
    def preamble_symbols(self):
        tables = []
        for index in range(PREAMBLES):
            symbols = []
            for word in range(PREAMBLE_WORDS):
                value = self.values[PRE_SYM + 16 * index + 4 * word]
                symbols += [(value >> (2 * m)) & 3 for m in range(16)]
            tables.append(symbols)
        return tables

    @property
    def plan_fields(self):
        cfg_word = self.values[PLAN_CFG]
        data_word = self.values[PLAN_DATA]
        return {"start": self.values[PLAN_START], "carrier": cfg_word & 0xF,
                "half_window": (cfg_word >> 4) & 0x1F, "preamble": (cfg_word >> 9) & 3,
                "modulation": (cfg_word >> 11) & 3, "tag": (cfg_word >> 16) & 0xFF,
                "data_symbols": data_word & 0x3FFF, "llr_scale": (data_word >> 16) & 0xFF}

    def loop_shifts(self):
        timing = self.values[TIMING_LOOP]
        phase = self.values[PHASE_LOOP]
        return {"timing_kp": timing & 0x1F, "timing_ki": (timing >> 8) & 0x1F,
                "phase_kp": phase & 0x1F, "phase_ki": (phase >> 8) & 0x1F,
                "phase_limit": (phase >> 16) & 0xFF, "phase_soft": (phase >> 24) & 0x7}
