from dataclasses import dataclass, field

import numpy as np

from .job import GATEWAY, full_context, job_setup
from .transaction import (_decode_key, ctx_to_regs, expect_jobs, regs_to_ctx, status_word,
                          unpack_status)

DESC_BYTES = 64
BEAT_BYTES = 16
DESC_BEATS = DESC_BYTES // BEAT_BYTES
STATUS_BYTES = BEAT_BYTES
SLOTS = 8
MAX_BURST_BEATS = 16
PAGE_BYTES = 4096
LEN_MASK = 0xFFFF
WRITE_ERROR = 1 << 30

CTX_ORDER = ("CTX_N", "CTX_P01", "CTX_P23", "CTX_MASK", "CTX_CFG", "CTX_MODE")
MODE_IGNORED = (0xFF << 8) | (1 << 4)  # tag and re-encode fields of CTX_MODE


def beat_base(addr):
    """Beat address of a descriptor address field (bits 3:0 are ignored)."""
    return int(addr) & ~(BEAT_BYTES - 1) & ((1 << 64) - 1)


def beat_span(addr, count):
    """Addresses of the 16-byte beats holding count bytes from beat_base(addr)."""
    base = beat_base(addr)
    return [base + BEAT_BYTES * index for index in range(-(-count // BEAT_BYTES))]


def burst_legal(addr, beats):
    """An INCR burst of 16-byte beats as the gateway's AXI port may issue it."""
    return (addr % BEAT_BYTES == 0 and 1 <= beats <= MAX_BURST_BEATS
            and addr % PAGE_BYTES + BEAT_BYTES * beats <= PAGE_BYTES)


def slot_tag(seq):
    """Slots are taken in turn from slot 0 after reset, so the tag follows the push count."""
    return seq % SLOTS


# DESCRIPTOR

@dataclass
class Descriptor:
    ctx: dict
    in_addr: int = 0
    in_len: int = 0
    out_addr: int = 0
    status_addr: int = 0
    post: bool = True

    def pack(self, rng=None):
        """The 64 descriptor bytes; rng, when given, sets the bits the DMA ignores at random."""
        regs = ctx_to_regs(dict(full_context(self.ctx), tag=0, reencode=0))
        noise = (lambda bits: rng.getrandbits(bits)) if rng is not None else (lambda bits: 0)
        regs["CTX_MODE"] |= noise(32) & MODE_IGNORED
        words = [regs[name] for name in CTX_ORDER]
        data = bytearray(b"".join(word.to_bytes(4, "little") for word in words))
        data += ((self.in_addr & ~0xF) | noise(4)).to_bytes(8, "little")
        data += ((self.in_len & LEN_MASK) | (noise(48) << 16)).to_bytes(8, "little")
        data += ((self.out_addr & ~0xF) | noise(4)).to_bytes(8, "little")
        data += ((self.status_addr & ~0xF) | noise(4)).to_bytes(8, "little")
        data += (int(self.post) | (noise(63) << 1)).to_bytes(8, "little")
        assert len(data) == DESC_BYTES
        return bytes(data)

    @classmethod
    def unpack(cls, data):
        """The fields the DMA uses, ignored bits dropped."""
        data = bytes(data)
        words = [int.from_bytes(data[4 * index:4 * index + 4], "little") for index in range(6)]
        regs = dict(zip(CTX_ORDER, words))
        regs["CTX_MODE"] &= ~MODE_IGNORED
        field64 = [int.from_bytes(data[offset:offset + 8], "little")
                   for offset in (0x18, 0x20, 0x28, 0x30, 0x38)]
        return cls(ctx=regs_to_ctx(regs), in_addr=beat_base(field64[0]),
                   in_len=field64[1] & LEN_MASK, out_addr=beat_base(field64[2]),
                   status_addr=beat_base(field64[3]), post=bool(field64[4] & 1))


# RING

class Ring:
    """Descriptor ring indices as software and the DMA see them."""

    def __init__(self, size, base):
        if not ring_size_legal(size):
            raise ValueError(f"RING_SIZE {size} is not a power of two from 2 to 256")
        if base % DESC_BYTES:
            raise ValueError("the ring base keeps address bits 63:6 only")
        self.size = size
        self.base = base
        self.head = 0
        self.tail = 0

    def entry_addr(self, index):
        return self.base + DESC_BYTES * (index % self.size)

    def filled(self):
        return (self.head - self.tail) % self.size

    def room(self):
        """Entries software may still fill; one always stays empty."""
        return self.size - 1 - self.filled()

    def advance_head(self, count=1):
        if count > self.room():
            raise ValueError(f"{count} entries do not fit, room {self.room()}")
        self.head = (self.head + count) % self.size
        return self.head

    def fetch(self, fails=None):
        """Entries the DMA takes from tail to head, in order, up to the first failing read.

        fails(index) says whether a beat of the entry's descriptor read returns an error. Returns
        the indices pushed and the index of the failing entry (None when every read succeeds).
        RING_TAIL stays on a failing entry, so enabling the ring again retries it.
        """
        pushed = []
        while self.tail != self.head:
            if fails is not None and fails(self.tail):
                return pushed, self.tail
            pushed.append(self.tail)
            self.tail = (self.tail + 1) % self.size
        return pushed, None


def ring_size_legal(value):
    return 2 <= value <= 256 and value & (value - 1) == 0


def ring_head_value(written, size):
    """RING_HEAD keeps only the bits below log2(RING_SIZE)."""
    return written & (size - 1)


# JOB RESULTS

@dataclass
class GatewayExpect:
    desc: Descriptor
    seq: int
    tag: int
    legal: bool
    soft_count: int                 # K, 0 for a rejected job
    read_beats: list                # input beat addresses the DMA reads, in order
    input_beats: list = None        # what a legal job would read, had it not been dropped
    soft: np.ndarray = None         # values the job loads (zero-filled to K)
    status: int = 0                 # word written to the status address
    fifo: int = None                # word posted in the status FIFO, None without POST
    out_bytes: bytes = b""          # N/4 bytes at the output address
    decoded: bool = False
    read_error: bool = False
    write_error: bool = False
    status_write_error: bool = False
    job: object = None              # transaction.JobExpect of a decoded job
    frame: int = 0                  # the job's frame in job.result, shared by equal contexts
    fields: dict = field(default_factory=dict)

    @property
    def status_bytes(self):
        return status_beat(self.status)

    def out_beats(self):
        """(beat address, 16 data bytes, WSTRB) of every output beat."""
        return output_beats(self.desc.out_addr, self.out_bytes)


def output_bytes(bits):
    """Decoded bits as bytes, b(8i + n) in bit n of byte i."""
    bits = np.asarray(bits, dtype=np.uint8).ravel()
    assert bits.size % 8 == 0
    return np.packbits(bits, bitorder="little").tobytes()


def output_beats(out_addr, data):
    base = beat_base(out_addr)
    beats = []
    for start in range(0, len(data), BEAT_BYTES):
        chunk = data[start:start + BEAT_BYTES]
        strb = (1 << len(chunk)) - 1
        beats.append((base + start, bytes(chunk) + bytes(BEAT_BYTES - len(chunk)), strb))
    return beats


def status_beat(word):
    """The 16-byte status beat: the word in bytes 3:0, every other byte zero."""
    return (word & 0xFFFFFFFF).to_bytes(4, "little") + bytes(STATUS_BYTES - 4)


def expect_gateway(descs, read_memory, build=GATEWAY, seq_start=0, read_fails=None,
                   write_fails=None, status_fails=None, aborted=(), record=False):
    """Expected results of descriptors pushed in this order since reset (or from seq_start).

    read_memory(addr, length) returns the input bytes in memory. read_fails, write_fails and
    status_fails are predicates on a beat address: an input read beat, an output beat or a
    status beat that gets an error response. aborted holds the positions of jobs that an abort
    drops; such a job posts ABORTED only.
    """
    results = []
    decode_ctx = []
    decode_burst = []
    decode_index = []
    aborted = set(aborted)
    for index, desc in enumerate(descs):
        seq = (seq_start + index) & 0xFF
        tag = slot_tag(seq_start + index)
        ctx = dict(full_context(desc.ctx), tag=tag, reencode=0)
        setup = job_setup(ctx, build)
        count = setup.soft_count if setup.legal else 0
        amount = min(desc.in_len & LEN_MASK, count)
        beats = beat_span(desc.in_addr, amount)
        result = GatewayExpect(desc=desc, seq=seq, tag=tag, legal=setup.legal, soft_count=count,
                               read_beats=beats, input_beats=list(beats))
        results.append(result)
        if index in aborted:
            result.read_beats = []
            result.fields = {"tag": tag, "seq": seq, "aborted": 1}
            continue
        if not setup.legal:
            result.read_beats = []
            result.fields = {"tag": tag, "seq": seq, "config_error": 1}
            continue
        if read_fails is not None and any(read_fails(addr) for addr in result.read_beats):
            result.read_error = True
            result.fields = {"tag": tag, "seq": seq, "read_error": 1}
            continue
        values = np.zeros(count, dtype=np.int8)
        if amount:
            raw = bytes(read_memory(beat_base(desc.in_addr), amount))
            values[:amount] = np.frombuffer(raw, dtype=np.int8)
        result.soft = values
        result.decoded = True
        # a job with K = 0 is never read, so its length is unused
        result.fields = {"tag": tag, "seq": seq, "input_short": int(amount < count),
                         "input_long": int(count > 0 and (desc.in_len & LEN_MASK) > count)}
        decode_ctx.append(dict(ctx, seq=seq))
        decode_burst.append(values)
        decode_index.append(index)

    decoded = expect_jobs(decode_ctx, decode_burst, build, record=record) if decode_ctx else []
    frames = {}
    for index, job in zip(decode_index, decoded):
        result = results[index]
        result.job = job
        key = _decode_key(job.ctx)
        result.frame = frames.get(key, 0)
        frames[key] = result.frame + 1
        for name in ("halves", "crc_pass", "early_stop"):
            result.fields[name] = job.fields[name]
        result.out_bytes = output_bytes(job.bits)

    for result in results:
        status = status_word(**result.fields)
        if result.decoded and write_fails is not None:
            result.write_error = any(write_fails(addr) for addr, _, _ in result.out_beats())
        if result.write_error:
            status |= WRITE_ERROR
        result.status = status
        if status_fails is not None:
            result.status_write_error = bool(status_fails(beat_base(result.desc.status_addr)))
        if result.desc.post:
            result.fifo = status | (WRITE_ERROR if result.status_write_error else 0)
    return results


def fifo_words(results):
    """Status FIFO contents in push order: only jobs whose descriptor has POST set."""
    return [result.fifo for result in results if result.fifo is not None]


def describe(result):
    fields = unpack_status(result.status)
    flags = [name for name, value in fields.items() if value and name not in ("tag", "seq",
                                                                                "halves")]
    return (f"seq {result.seq} tag {result.tag} halves {fields['halves']}"
            + (" " + ",".join(flags) if flags else ""))
