import random

import numpy as np
import pytest

from gr_model import GATEWAY, crc_append, expect_jobs, job_setup, pack_beats, unpack_status
from gr_model import dma
from gr_model.transaction import status_word

CTX = dict(n=48, p0=5, p1=2, p2=0, p3=2, mask=0x5D7, mask_len=12, iterations=3, scale=12,
           windows=4, log_map=1, crc_mode=0, early_stop=0)


class SparseBytes:
    """Byte memory for the model's reads; untouched bytes read as 0x5A."""

    def __init__(self):
        self.data = {}

    def write(self, addr, values):
        for offset, value in enumerate(bytes(values)):
            self.data[addr + offset] = value

    def read(self, addr, length):
        return bytes(self.data.get(addr + offset, 0x5A) for offset in range(length))


def soft_count(ctx):
    return job_setup(ctx, GATEWAY).soft_count


def place(memory, addr, values):
    memory.write(addr, np.asarray(values, dtype=np.int8).tobytes())


def codeword_values(ctx, rng, amplitude=50, crc_mode=0):
    setup = job_setup(ctx, GATEWAY)
    width = {0: 0, 1: 16, 2: 32}[crc_mode]
    bits = rng.integers(0, 2, size=(1, 2 * ctx["n"] - width)).astype(np.uint8)
    if width:
        bits = crc_append(bits, crc_mode)
    from gr_model import mother_codeword, puncture
    sent = puncture(mother_codeword(bits, (setup.pi, setup.swap)), ctx["mask"], ctx["mask_len"])
    return bits[0], np.where(sent[0] == 1, amplitude, -amplitude).astype(np.int8)


# DESCRIPTOR

def test_descriptor_layout():
    desc = dma.Descriptor(ctx=dict(CTX, tag=0x77, reencode=1), in_addr=0x1234_5678_9ABC_DEF0,
                          in_len=0x1_0203, out_addr=0xFEDC_BA98_7654_3210,
                          status_addr=0x0000_0001_0000_0040, post=True)
    data = desc.pack()
    assert len(data) == 64

    def word(offset, size=4):
        return int.from_bytes(data[offset:offset + size], "little")

    assert word(0x00) == 48
    assert word(0x04) == 5 | (2 << 16)
    assert word(0x08) == 0 | (2 << 16)
    assert word(0x0C) == 0x5D7
    assert word(0x10) == 12 | (3 << 8) | (12 << 16) | (4 << 24)
    assert word(0x14) == 1                      # log-MAP, tag and re-encode cleared
    assert word(0x18, 8) == 0x1234_5678_9ABC_DEF0
    assert word(0x20, 8) == 0x0203              # only bits 15:0 of the length
    assert word(0x28, 8) == 0xFEDC_BA98_7654_3210
    assert word(0x30, 8) == 0x0000_0001_0000_0040
    assert word(0x38, 8) == 1


def test_descriptor_ignored_bits():
    rng = random.Random(3)
    desc = dma.Descriptor(ctx=CTX, in_addr=0x1000, in_len=700, out_addr=0x2000,
                          status_addr=0x3000, post=False)
    seen_noise = False
    for _ in range(20):
        data = desc.pack(rng)
        seen_noise |= data != desc.pack()
        back = dma.Descriptor.unpack(data)
        assert back.in_addr == 0x1000 and back.out_addr == 0x2000
        assert back.status_addr == 0x3000 and back.in_len == 700 and not back.post
        assert {key: back.ctx[key] for key in CTX} == CTX
        assert back.ctx["tag"] == 0 and back.ctx["reencode"] == 0
    assert seen_noise


def test_burst_rules():
    assert dma.burst_legal(0x1000, 16)
    assert dma.burst_legal(0x1F00, 16)
    assert not dma.burst_legal(0x1F10, 16)      # crosses 4 KB
    assert not dma.burst_legal(0x1008, 1)       # not a beat address
    assert not dma.burst_legal(0x1000, 17)
    assert dma.beat_span(0x100F, 17) == [0x1000, 0x1010]
    assert dma.beat_span(0x1000, 0) == []


# RING

def test_ring_indices():
    ring = dma.Ring(4, 0x8000)
    assert ring.room() == 3
    ring.advance_head(3)
    with pytest.raises(ValueError):
        ring.advance_head()
    pushed, failed = ring.fetch()
    assert pushed == [0, 1, 2] and failed is None and ring.tail == 3
    ring.advance_head(2)                        # wraps to 1
    assert ring.head == 1 and ring.entry_addr(ring.tail) == 0x8000 + 3 * 64
    pushed, failed = ring.fetch()
    assert pushed == [3, 0]


def test_ring_descriptor_error_retry():
    ring = dma.Ring(8, 0x4000)
    ring.advance_head(5)
    pushed, failed = ring.fetch(lambda index: index == 2)
    assert pushed == [0, 1] and failed == 2 and ring.tail == 2
    pushed, failed = ring.fetch()
    assert pushed == [2, 3, 4] and failed is None


def test_ring_registers():
    assert [size for size in range(300) if dma.ring_size_legal(size)] == \
        [2, 4, 8, 16, 32, 64, 128, 256]
    assert dma.ring_head_value(0x1FF, 16) == 15
    assert dma.ring_head_value(5, 2) == 1
    with pytest.raises(ValueError):
        dma.Ring(12, 0)


def test_slot_tags_follow_push_count():
    tags = [dma.slot_tag(seq) for seq in range(20)]
    assert tags == [index % 8 for index in range(20)]
    assert dma.slot_tag(256) == 0


# INPUT

def single(desc, memory, **kwargs):
    return dma.expect_gateway([desc], memory.read, **kwargs)[0]


def test_input_exact_length():
    rng = np.random.default_rng(1)
    memory = SparseBytes()
    bits, values = codeword_values(CTX, rng)
    count = soft_count(CTX)
    assert count == values.size == 4 * 48
    place(memory, 0x10000, values)
    result = single(dma.Descriptor(ctx=CTX, in_addr=0x1000B, in_len=count, out_addr=0x20000,
                                   status_addr=0x30000), memory)
    assert result.read_beats == [0x10000 + 16 * index for index in range(count // 16)]
    fields = unpack_status(result.status)
    assert not fields["input_short"] and not fields["input_long"]
    assert np.array_equal(result.soft, values)
    assert np.array_equal(np.unpackbits(np.frombuffer(result.out_bytes, np.uint8),
                                        bitorder="little"), bits)


def test_input_short_long_zero():
    rng = np.random.default_rng(2)
    memory = SparseBytes()
    _, values = codeword_values(CTX, rng)
    count = values.size
    place(memory, 0x10000, values)
    base = dict(ctx=CTX, in_addr=0x10000, out_addr=0x20000, status_addr=0x30000)

    short = single(dma.Descriptor(in_len=count - 21, **base), memory)
    assert unpack_status(short.status)["input_short"] == 1
    assert unpack_status(short.status)["input_long"] == 0
    assert len(short.read_beats) == -(-(count - 21) // 16)
    assert np.array_equal(short.soft[:count - 21], values[:count - 21])
    assert not short.soft[count - 21:].any()

    long = single(dma.Descriptor(in_len=count + 100, **base), memory)
    assert unpack_status(long.status)["input_long"] == 1
    assert unpack_status(long.status)["input_short"] == 0
    assert len(long.read_beats) == count // 16    # the excess is never read
    assert np.array_equal(long.soft, values)

    zero = single(dma.Descriptor(in_len=0, **base), memory)
    assert zero.read_beats == [] and not zero.soft.any() and zero.decoded
    assert unpack_status(zero.status)["input_short"] == 1

    # the same values through the payload's model give the same decoding
    reference = expect_jobs([dict(CTX, tag=0, seq=0)], [short.soft], GATEWAY)[0]
    assert short.out_bytes == dma.output_bytes(reference.bits)


def test_length_field_keeps_sixteen_bits():
    memory = SparseBytes()
    count = soft_count(CTX)
    desc = dma.Descriptor(ctx=CTX, in_addr=0, in_len=0x10000 + 5, out_addr=0x100,
                          status_addr=0x200)
    result = single(desc, memory)
    assert len(result.read_beats) == 1 and count > 5
    assert unpack_status(result.status)["input_short"] == 1


def test_rejected_and_zero_count_jobs_read_nothing():
    memory = SparseBytes()
    rejected = dma.Descriptor(ctx=dict(CTX, p0=4), in_addr=0x1000, in_len=500, out_addr=0x2000,
                              status_addr=0x3000)
    empty_mask = dma.Descriptor(ctx=dict(CTX, mask=0), in_addr=0x1000, in_len=500,
                                out_addr=0x2000, status_addr=0x3000)
    first, second = dma.expect_gateway([rejected, empty_mask], memory.read)
    assert first.read_beats == [] and not first.decoded and first.out_bytes == b""
    assert unpack_status(first.status) == unpack_status(status_word(tag=0, seq=0,
                                                                    config_error=1))
    assert second.read_beats == [] and second.decoded and second.soft.size == 0
    fields = unpack_status(second.status)
    assert fields["tag"] == 1 and fields["seq"] == 1
    assert not fields["input_short"] and not fields["input_long"]
    assert len(second.out_bytes) == 12


def test_reencode_field_ignored_at_gateway():
    memory = SparseBytes()
    result = single(dma.Descriptor(ctx=dict(CTX, reencode=1), in_addr=0, in_len=0,
                                   out_addr=0x100, status_addr=0x200), memory)
    assert result.legal and result.decoded


# ERRORS

def test_read_error():
    rng = np.random.default_rng(4)
    memory = SparseBytes()
    _, values = codeword_values(CTX, rng)
    place(memory, 0x10000, values)
    place(memory, 0x11000, values)
    first = dma.Descriptor(ctx=CTX, in_addr=0x10000, in_len=values.size + 30, out_addr=0x20000,
                           status_addr=0x30000)
    second = dma.Descriptor(ctx=CTX, in_addr=0x11000, in_len=values.size, out_addr=0x21000,
                            status_addr=0x31000)
    results = dma.expect_gateway([first, second], memory.read,
                                 read_fails=lambda addr: addr == 0x10040)
    failed, good = results
    assert failed.read_error and not failed.decoded and failed.out_bytes == b""
    fields = unpack_status(failed.status)
    assert fields["read_error"] and not fields["input_short"] and not fields["input_long"]
    assert fields["halves"] == 0
    alone = dma.expect_gateway([second], memory.read, seq_start=1)[0]
    assert good.status == alone.status and good.out_bytes == alone.out_bytes


def test_write_errors_and_post():
    memory = SparseBytes()
    descs = [dma.Descriptor(ctx=CTX, in_addr=0, in_len=0, out_addr=0x1000 * (index + 1),
                            status_addr=0x100 + 16 * index, post=post)
             for index, post in enumerate((True, False, True, True))]
    results = dma.expect_gateway(descs, memory.read,
                                 write_fails=lambda addr: addr == 0x1000,
                                 status_fails=lambda addr: addr in (0x100 + 16 * 2,
                                                                    0x100 + 16 * 1))
    out_failed, no_post, status_failed, clean = results
    assert out_failed.write_error and out_failed.status & dma.WRITE_ERROR
    assert out_failed.fifo == out_failed.status
    assert no_post.fifo is None and not no_post.status & dma.WRITE_ERROR
    assert not status_failed.status & dma.WRITE_ERROR
    assert status_failed.fifo == status_failed.status | dma.WRITE_ERROR
    assert clean.fifo == clean.status and not clean.status & dma.WRITE_ERROR
    assert dma.fifo_words(results) == [out_failed.fifo, status_failed.fifo, clean.fifo]


def test_aborted_job():
    memory = SparseBytes()
    desc = dma.Descriptor(ctx=CTX, in_addr=0, in_len=100, out_addr=0x100, status_addr=0x200)
    result = dma.expect_gateway([desc, desc], memory.read, aborted={0}, seq_start=9)[0]
    assert result.status == status_word(tag=1, seq=9, aborted=1)
    assert not result.decoded and result.read_beats == []


# OUTPUT

@pytest.mark.parametrize("n", [16, 48, 100, 260])
def test_output_bytes_and_strobes(n):
    rng = np.random.default_rng(n)
    bits = rng.integers(0, 2, 2 * n).astype(np.uint8)
    data = dma.output_bytes(bits)
    assert len(data) == n // 4
    stream = b"".join(word.to_bytes(8, "little")[:bin(keep).count("1")]
                      for word, keep in pack_beats(bits))
    assert data == stream
    beats = dma.output_beats(0x7000_0003, data)
    assert len(beats) == -(-n // 64)
    assert [addr for addr, _, _ in beats] == [0x7000_0000 + 16 * i for i in range(len(beats))]
    assert all(strb == 0xFFFF for _, _, strb in beats[:-1])
    assert beats[-1][2] == (1 << (n // 4 - 16 * (len(beats) - 1))) - 1


def test_status_beat():
    beat = dma.status_beat(0x8123_4567)
    assert beat == bytes([0x67, 0x45, 0x23, 0x81]) + bytes(12)


def test_sequence_numbers_wrap():
    memory = SparseBytes()
    desc = dma.Descriptor(ctx=dict(CTX, p0=4), in_addr=0, in_len=0, out_addr=0, status_addr=0)
    results = dma.expect_gateway([desc] * 3, memory.read, seq_start=255)
    assert [(unpack_status(r.status)["seq"], r.tag) for r in results] == \
        [(255, 7), (0, 0), (1, 1)]


def test_equal_contexts_share_a_decode():
    rng = np.random.default_rng(8)
    memory = SparseBytes()
    descs = []
    for index in range(3):
        _, values = codeword_values(CTX, rng, amplitude=20)
        place(memory, 0x10000 * (index + 1), values)
        descs.append(dma.Descriptor(ctx=CTX, in_addr=0x10000 * (index + 1), in_len=values.size,
                                    out_addr=0x1000 * index, status_addr=0x100 * index))
    results = dma.expect_gateway(descs, memory.read, record=True)
    assert [result.frame for result in results] == [0, 1, 2]
    for result in results:
        alone = dma.expect_gateway([result.desc], memory.read, record=True)[0]
        own = result.job.result.halves_record[0].words[result.frame]
        assert np.array_equal(own, alone.job.result.halves_record[0].words[0])
        assert result.out_bytes == alone.out_bytes
