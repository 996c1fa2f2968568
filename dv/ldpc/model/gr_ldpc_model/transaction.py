import numpy as np

SOFT_LANES = 8
BITS_PER_BEAT = 64

# Status word fields (bit position, width)
STATUS_FIELDS = {
    "tag": (0, 8),
    "seq": (8, 8),
    "iterations": (16, 6),
    "parity_ok": (22, 1),
    "early_stop": (23, 1),
    "config_error": (24, 1),
    "input_short": (25, 1),
    "input_long": (26, 1),
    "aborted": (27, 1),
    "input_missing": (28, 1),
}


def frame_beats(soft_values_sent):
    """TDATA words of a frame: value i of a beat in bits 8i+7:8i, unused lanes of the last
    beat zero. The values are 8-bit two's complement (-128 .. 127)."""
    values = np.asarray(soft_values_sent, dtype=np.int64)
    if values.size and (values.min() < -128 or values.max() > 127):
        raise ValueError("soft values outside -128 .. 127")
    beats = -(-values.size // SOFT_LANES)
    lanes = np.zeros(beats * SOFT_LANES, dtype=np.int64)
    lanes[:values.size] = values & 0xFF
    lanes = lanes.reshape(beats, SOFT_LANES)
    return [sum(int(byte) << (8 * i) for i, byte in enumerate(row)) for row in lanes]


def loaded_values(received, sent):
    """The sent values as a frame of received values loads them: the first sent values,
    zero-filled when the frame ended early (INPUT_SHORT). received counts every lane of
    every beat up to the frame's end."""
    values = np.zeros(sent, dtype=np.int32)
    received = np.asarray(received, dtype=np.int32)[:sent]
    values[:received.size] = received
    return values


def beat_values(tdata):
    """The eight signed soft values of one TDATA word."""
    values = [(tdata >> (8 * i)) & 0xFF for i in range(SOFT_LANES)]
    return [v - 256 if v & 0x80 else v for v in values]


def pack_bits(bits):
    """Output beats of K decoded bits as (tdata, tkeep): bit n in bit n mod 64 of beat
    n div 64, TKEEP marking each byte that holds one of the K bits, pad bits zero."""
    bits = np.asarray(bits, dtype=np.uint8)
    beats = []
    for start in range(0, bits.size, BITS_PER_BEAT):
        chunk = bits[start:start + BITS_PER_BEAT]
        tdata = sum(int(bit) << n for n, bit in enumerate(chunk))
        tkeep = (1 << -(-chunk.size // 8)) - 1
        beats.append((tdata, tkeep))
    return beats


def unpack_bits(beats, k):
    """The first k bits of a list of TDATA words (or (tdata, tkeep) pairs)."""
    bits = []
    for beat in beats:
        tdata = beat[0] if isinstance(beat, tuple) else beat
        bits += [(tdata >> n) & 1 for n in range(BITS_PER_BEAT)]
    return np.array(bits[:k], dtype=np.uint8)


def status_word(tag, seq, iterations=0, parity_ok=False, early_stop=False, config_error=False,
                input_short=False, input_long=False, aborted=False, input_missing=False):
    """The 32-bit status word of a job (interface specification, Status)."""
    fields = dict(tag=tag, seq=seq, iterations=iterations, parity_ok=parity_ok,
                  early_stop=early_stop, config_error=config_error, input_short=input_short,
                  input_long=input_long, aborted=aborted, input_missing=input_missing)
    word = 0
    for name, value in fields.items():
        position, width = STATUS_FIELDS[name]
        value = int(value)
        if not 0 <= value < 1 << width:
            raise ValueError(f"status field {name} = {value}")
        word |= value << position
    return word


def decoded_status(result, tag, seq, input_short=False, input_long=False):
    """Status word of a job that was decoded, from its DecodeResult."""
    return status_word(tag, seq, result.iterations, result.parity_ok, result.early_stop,
                       input_short=input_short, input_long=input_long)


def status_fields(word):
    """The fields of a status word as a dict of ints."""
    return {name: (word >> position) & ((1 << width) - 1)
            for name, (position, width) in STATUS_FIELDS.items()}
