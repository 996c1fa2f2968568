from dataclasses import dataclass, field

import numpy as np

from .decoder import decode
from .encoder import depuncture, mother_codeword, puncture
from .job import PAYLOAD, full_context, job_setup

LANES = 8
BEAT_BITS = 64

# REGISTER FIELDS

CTX_FIELDS = {
    # register: [(field, low bit, width)]
    "CTX_N": [("n", 0, 13)],
    "CTX_P01": [("p0", 0, 12), ("p1", 16, 12)],
    "CTX_P23": [("p2", 0, 12), ("p3", 16, 12)],
    "CTX_MASK": [("mask", 0, 32)],
    "CTX_CFG": [("mask_len", 0, 6), ("iterations", 8, 5), ("scale", 16, 5), ("windows", 24, 5)],
    "CTX_MODE": [("log_map", 0, 1), ("crc_mode", 1, 2), ("early_stop", 3, 1),
                 ("reencode", 4, 1), ("tag", 8, 8)],
}

STATUS_FIELDS = [
    ("tag", 0, 8), ("seq", 8, 8), ("halves", 16, 6), ("crc_pass", 22, 1),
    ("early_stop", 23, 1), ("config_error", 24, 1), ("input_short", 25, 1),
    ("input_long", 26, 1), ("aborted", 27, 1), ("input_missing", 28, 1),
    ("read_error", 29, 1), ("write_error", 30, 1),
]


def ctx_to_regs(ctx):
    """Register words CTX_N .. CTX_MODE of a context; a field too wide for its register raises."""
    ctx = full_context(ctx)
    regs = {}
    for reg, fields in CTX_FIELDS.items():
        word = 0
        for name, low, width in fields:
            value = int(ctx[name])
            if not 0 <= value < (1 << width):
                raise ValueError(f"{name} = {value} does not fit {reg}")
            word |= value << low
        regs[reg] = word
    return regs


def regs_to_ctx(regs):
    ctx = {}
    for reg, fields in CTX_FIELDS.items():
        for name, low, width in fields:
            ctx[name] = (regs.get(reg, 0) >> low) & ((1 << width) - 1)
    return ctx


def status_word(**fields):
    word = 0
    for name, low, width in STATUS_FIELDS:
        word |= (int(fields.get(name, 0)) & ((1 << width) - 1)) << low
    return word


def unpack_status(word):
    return {name: (word >> low) & ((1 << width) - 1) for name, low, width in STATUS_FIELDS}


# STREAMS

def load_burst(values, count, pad=0):
    """Values a job takes from one burst, with INPUT_SHORT and INPUT_LONG.

    The burst is cut into beats of eight lanes and a partial last beat is filled with pad,
    because the front end takes whole beats. Beats past the one holding value K-1 are
    discarded (INPUT_LONG), and values missing at TLAST are zero (INPUT_SHORT).
    """
    values = np.asarray(values, dtype=np.int64).ravel()
    beats = -(-values.size // LANES)
    lanes = np.full(beats * LANES, pad, dtype=np.int64)
    lanes[:values.size] = values
    needed = -(-count // LANES)
    taken = np.zeros(count, dtype=np.int64)
    used = min(count, lanes.size)
    taken[:used] = lanes[:used]
    return taken.astype(np.int8), beats < needed, beats > needed


def zero_fill(values, count):
    values = np.asarray(values, dtype=np.int64).ravel()[:count]
    return np.concatenate([values, np.zeros(count - values.size, dtype=np.int64)]).astype(np.int8)


def cut(values, count):
    return np.asarray(values, dtype=np.int64).ravel()[:count].astype(np.int8)


def pack_beats(bits):
    """Bits, first bit in bit 0, as (tdata, tkeep) beats of 64 bits."""
    bits = np.asarray(bits, dtype=np.uint8).ravel()
    if bits.size == 0:
        return []
    beats = []
    for start in range(0, bits.size, BEAT_BITS):
        chunk = bits[start:start + BEAT_BITS]
        data = 0
        for index in np.flatnonzero(chunk):
            data |= 1 << int(index)
        used_bytes = -(-chunk.size // 8)
        beats.append((data, (1 << used_bytes) - 1))
    return beats


def unpack_beats(beats, count):
    bits = np.zeros(len(beats) * BEAT_BITS, dtype=np.uint8)
    for index, (data, _) in enumerate(beats):
        for n in range(BEAT_BITS):
            bits[index * BEAT_BITS + n] = (data >> n) & 1
    return bits[:count]


# JOBS

@dataclass
class JobExpect:
    ctx: dict
    seq: int
    status: int
    fields: dict
    dec_beats: list = field(default_factory=list)
    enc_beats: list = field(default_factory=list)
    bits: np.ndarray = None
    soft: np.ndarray = None
    setup: object = None
    result: object = None


def _decode_key(ctx):
    return tuple(ctx[name] for name in ("n", "p0", "p1", "p2", "p3", "mask", "mask_len",
                                        "iterations", "scale", "windows", "log_map",
                                        "crc_mode", "early_stop"))


def expect_jobs(contexts, bursts, build=PAYLOAD, seq_start=0, record=False):
    """Expected status, decoded beats and encoded beats of each job, in push order.

    contexts: dicts of the context register fields (tag included, seq optional).
    bursts: per job the soft values sent (ignored for rejected jobs and jobs with K = 0).
    """
    jobs = []
    groups = {}
    for index, (ctx, burst) in enumerate(zip(contexts, bursts)):
        ctx = full_context(ctx)
        seq = ctx.get("seq", seq_start + index) & 0xFF
        setup = job_setup(ctx, build)
        job = JobExpect(ctx=ctx, seq=seq, status=0, fields={}, setup=setup)
        jobs.append(job)
        if not setup.legal:
            job.fields = {"tag": ctx["tag"], "seq": seq, "config_error": 1}
            job.status = status_word(**job.fields)
            continue
        short = long = False
        if setup.soft_count > 0:
            values = np.zeros(0) if burst is None else burst
            job.soft, short, long = load_burst(values, setup.soft_count)
        else:
            job.soft = np.zeros(0, dtype=np.int8)
        job.fields = {"tag": ctx["tag"], "seq": seq, "input_short": int(short),
                      "input_long": int(long)}
        groups.setdefault(_decode_key(ctx), []).append(job)

    for members in groups.values():
        setup = members[0].setup
        soft = np.stack([depuncture(job.soft[None], setup.n, setup.ctx["mask"],
                                    setup.ctx["mask_len"])[0] for job in members])
        result = decode(soft, setup, build, record=record)
        for frame, job in enumerate(members):
            job.bits = result.bits[frame]
            job.result = result if record else None
            job.fields.update(halves=int(result.halves[frame]),
                              crc_pass=int(result.crc_pass[frame]),
                              early_stop=int(result.early_stop[frame]))
            job.status = status_word(**job.fields)
            job.dec_beats = pack_beats(job.bits)
            if job.ctx["reencode"] and setup.soft_count > 0:
                codeword = mother_codeword(job.bits[None], (setup.pi, setup.swap), build.code)
                sent = puncture(codeword, setup.ctx["mask"], setup.ctx["mask_len"])[0]
                job.enc_beats = pack_beats(sent)
    return jobs


def expect_job(ctx, burst, build=PAYLOAD, seq=0, record=False):
    ctx = dict(ctx)
    ctx.setdefault("seq", seq)
    return expect_jobs([ctx], [burst], build, record=record)[0]
