import numpy as np

import cocotb

import tb_lib
from tb_lib import Tb, make_ctx, model

VARIANT = "w1"
WINDOWS = tb_lib.TOPS[VARIANT]

RATE_HALF = tb_lib.RATE_HALF_MASK
RATE_THIRD = (0x3F, 6)
RATE_TWO_THIRDS = (0x4C7, 12)   # A, B and Y1 of even couples, A, B and Y2 of odd ones
ONE_IN_FIVE = (0x1B, 5)         # every fifth position punctured, systematic bits included
ONE_IN_SEVEN = (0x77, 7)

# Channel noise per puncture pattern, well inside the model's error-free region at these
# lengths. Each noisy frame is decoded by the model before it is sent.
SIGMA = {RATE_THIRD: 0.8, RATE_HALF: 0.62, RATE_TWO_THIRDS: 0.45, ONE_IN_FIVE: 0.65,
         ONE_IN_SEVEN: 0.68}

# N, puncture mask, W_job, CRC mode; N covers every residue mod 7
CASES = [
    (64, RATE_HALF, 8, 1),
    (100, RATE_THIRD, 5, 1),
    (136, ONE_IN_FIVE, 8, 2),
    (424, RATE_HALF, 8, 2),
    (208, RATE_TWO_THIRDS, 3, 1),
    (244, ONE_IN_SEVEN, 6, 1),
]


def windows_for(count):
    """W_job cut to the build's window count."""
    return min(count, WINDOWS)


def clean_ctx(tb, n, puncture, windows, crc_mode):
    """Noiseless job that decodes the data and re-encodes it."""
    mask, mask_len = puncture
    return make_ctx(n, tb.new_tag(), tb.rng, windows=windows_for(windows), mask=mask,
                    mask_len=mask_len, iterations=3, scale=12, log_map=1, crc_mode=crc_mode,
                    early_stop=0, reencode=1)


def noisy_ctx(tb, clean):
    """The same code with more iterations and the CRC stop test on."""
    return dict(clean, tag=tb.new_tag(), iterations=8, early_stop=1)


def position(jobs, job):
    return next(index for index, other in enumerate(jobs) if other is job)


def stream_bits(tb, job, frames):
    """The K sent bits of a job on m_axis_enc, located by its position among re-encoding jobs."""
    encoding = [other for other in tb.jobs if other.enc_beats]
    frame = frames[position(encoding, job)]
    return tb_lib.frame_bits(frame, tb.model.soft_count(job.ctx))


def case_text(job):
    ctx = job.ctx
    return (f"N {ctx['n']}, mask {ctx['mask']:#x}/{ctx['mask_len']}, W_job {ctx['windows']}, "
            f"CRC mode {ctx['crc_mode']}" + ("" if job.seq is None else f", seq {job.seq}"))


@cocotb.test()
async def loopback(dut):
    """Data re-encoded by the block, sent back through AWGN, decoded to the same data."""
    tb = Tb(dut, seed=2101, windows=WINDOWS, watchdog_cycles=200_000)
    await tb.start()
    tb.set_input_gaps(0.2)
    tb.set_output_backpressure(0.2)

    # noiseless pass
    data = []
    clean_jobs = []
    for n, puncture, windows, crc_mode in CASES:
        ctx = clean_ctx(tb, n, puncture, windows, crc_mode)
        bits = tb_lib.data_bits(tb.np_rng, n, crc_mode)
        assert model.crc_check(bits[None], crc_mode)[0], "data CRC does not check"
        job = tb.make_job(ctx, tb_lib.saturated_soft(tb_lib.sent_codeword(ctx, bits)))
        data.append(bits)
        clean_jobs.append(job)
    await tb.run_jobs(clean_jobs, ahead=3)
    await tb.drain()
    tb.check()

    for job, bits in zip(clean_jobs, data):
        assert np.array_equal(job.expect.bits, bits), (
            f"model does not decode the noiseless codeword ({case_text(job)})")
    errors = []
    for job, bits, frame in zip(clean_jobs, data, tb.dec_frames):
        decoded = tb_lib.frame_bits(frame, 2 * job.n)
        if not np.array_equal(decoded, bits):
            first = int(np.flatnonzero(decoded != bits)[0])
            errors.append(f"noiseless decode, {case_text(job)}: first wrong "
                          f"bit b{first} (couple {first // 2})")
    sent = []
    for job, bits in zip(clean_jobs, data):
        stream = stream_bits(tb, job, tb.enc_frames)
        reference = tb_lib.sent_codeword(job.ctx, bits)
        if not np.array_equal(stream, reference):
            first = int(np.flatnonzero(stream != reference)[0])
            errors.append(f"m_axis_enc, {case_text(job)}: first wrong bit "
                          f"{first} of {reference.size} against the model encoder")
        sent.append(stream)
    assert not errors, f"seed {tb.seed}: " + "\n".join(errors)
    tb.forget()

    # the block's own codewords through the channel
    noisy_jobs = []
    for clean, bits, stream in zip(clean_jobs, data, sent):
        ctx = noisy_ctx(tb, clean.ctx)
        puncture = (ctx["mask"], ctx["mask_len"])
        job = tb.make_job(ctx, tb_lib.noisy_soft(tb.np_rng, stream, SIGMA[puncture]))
        expect = model.expect_job(ctx, job.burst, tb.model.build)
        assert np.array_equal(expect.bits, bits), (
            f"model loses the noisy frame at sigma {SIGMA[puncture]} "
            f"({case_text(job)}); pick another sigma")
        job.note = f"sigma {SIGMA[puncture]}"
        noisy_jobs.append(job)
    await tb.run_jobs(noisy_jobs, ahead=3)
    await tb.drain()
    tb.check()

    for job, bits, frame in zip(noisy_jobs, data, tb.dec_frames):
        decoded = tb_lib.frame_bits(frame, 2 * job.n)
        if not np.array_equal(decoded, bits):
            first = int(np.flatnonzero(decoded != bits)[0])
            errors.append(f"noisy decode, {case_text(job)}: first wrong "
                          f"bit b{first} (couple {first // 2})")
        status = model.unpack_status(tb.statuses[position(tb.jobs, job)])
        if not status["crc_pass"]:
            errors.append(f"noisy decode, {case_text(job)}: CRC fails")
    for job, stream in zip(noisy_jobs, sent):
        again = stream_bits(tb, job, tb.enc_frames)
        if not np.array_equal(again, stream):
            errors.append(f"second re-encoding differs, {case_text(job)}")
    assert not errors, f"seed {tb.seed}: " + "\n".join(errors)

    stopped = [model.unpack_status(word)["early_stop"] for word in tb.statuses]
    assert any(stopped), "no noisy job stopped early on its CRC"


@cocotb.test()
async def encoder_backpressure(dut):
    """m_axis_enc held while later jobs decode; two copies buffered, both streams in order."""
    tb = Tb(dut, seed=2102, windows=WINDOWS, watchdog_cycles=150_000)
    await tb.start()
    tb_lib.set_pauses(tb.dec_sink, tb.rng, 0.2)
    tb.enc_sink.pause = True

    # re-encoding jobs 0 and 3 fill both copies, job 5 needs a third
    plan = [(200, 1), (152, 0), (64, 0), (300, 1), (96, 0), (120, 1), (80, 0)]
    jobs = []
    for index, (n, reencode) in enumerate(plan):
        mask, mask_len = (RATE_HALF if index % 2 else tb_lib.random_mask(tb.rng))
        ctx = make_ctx(n, tb.new_tag(), tb.rng, windows=windows_for(1 + index % 8), mask=mask,
                       mask_len=mask_len, iterations=1 + index % 3, log_map=index % 2,
                       crc_mode=index % 3, reencode=reencode)
        jobs.append(tb.make_job(ctx, "noisy"))
    for job in jobs:
        await tb.push(job)
        tb.model.fill(job)
        tb.send_burst(job)

    # every job up to the second re-encoding one must leave m_axis_dec while m_axis_enc is held
    unblocked = 4
    start = tb_lib.cycles_now()
    while len(tb.dec_frames) < unblocked:
        assert tb_lib.cycles_now() - start < 40_000, (
            f"seed {tb.seed}: {len(tb.dec_frames)} of {unblocked} decoded frames while "
            f"m_axis_enc is held, expected the first {unblocked} jobs to pass")
        await tb.cycles(32)
    await tb.cycles(3000)
    assert int(tb.dut.m_axis_enc_tvalid.value), "m_axis_enc not offering a beat while held"
    assert not tb.enc_frames, "m_axis_enc delivered a frame while held"
    held = len(tb.dec_frames)
    tb.log.info("%d of %d decoded frames out while m_axis_enc was held", held, len(jobs))

    tb.enc_sink.pause = False
    await tb.drain()
    tb.check()


# PYTEST

def test_loopback():
    tb_lib.run_top(VARIANT, "test_top_loopback", "loopback")


def test_encoder_backpressure():
    tb_lib.run_top(VARIANT, "test_top_loopback", "encoder_backpressure")
