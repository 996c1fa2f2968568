"""Bit-exact transaction model of the QC-LDPC decoder.

Codes (codes)
    Code(z, nb, mb, p, entries): entries (column, shift, last) in table order; kb, n, k, sent,
    layers (entry indices of each closed layer), expand(), syndrome(bits), is_codeword(bits),
    four_cycles(), girth_above_4(), legal(lanes)
    check(z, nb, mb, p, entries, lanes=96) -> (state, rule) after descriptor, appends, commit
    Slot(lanes): one code-table slot, describe() / append() / commit(), state, rule, stored
    random_code(rng, lanes=96, z, nb, mb, p, degree, entries) -> a legal Code
    break_rule(rng, code, rule, lanes=96) -> (z, nb, mb, p, entries) breaking rule first
    load_code(path), save_code(code, path, comment), reference_code("1/2" | "2/3" | "3/4" | "5/6")
    EMPTY, VALID, INVALID; RULE_DESCRIPTOR .. RULE_UNUSED (1 .. 10)

Decoder (decoder), bit-exact
    decode(code, soft, iterations, early_stop, scale, offset, trace=False) -> DecodeResult
    (bits, iterations, parity_ok, early_stop, app, trace); soft is the frame's (nb - p) Z
    values or all N values; trace entries are (iteration from 1, layer from 0, column,
    Z new values in natural order) in write-back order
    initial_app(code, soft), check_layer(q, scale, offset), scaled_magnitude(mag, scale, offset),
    config_error(slot_state, iterations, scale): the setup check of a job

Floating-point reference (float_decoder)
    float_decode(code, llr, iterations, early_stop=False) -> FloatResult, layered sum-product
    with the same layer order; llr = ln(P(1) / P(0)) of the sent values

Encoder (encoder), test side only
    Encoder(code): random_codeword(rng), encode(info) for systematic codes, basis(), dimension

Channel (channel)
    BPSK over AWGN, bit 0 sent as +1, punctured columns not sent:
    channel_llr(rng, code, codeword, ebn0_db=None, esn0_db=None) -> L of the sent bits,
    quantize(llr) -> soft values, noisy_frame(...) -> (soft, llr), noiseless_soft(code, word),
    code_rate(code) (K over the bits sent), esn0_from_ebn0(code, ebn0_db)

Streams and status (transaction)
    frame_beats(soft) -> TDATA words, beat_values(tdata), loaded_values(received, sent)
    (zero-filled short frame), pack_bits(bits) -> [(tdata, tkeep)], unpack_bits(beats, k),
    status_word(tag, seq, iterations, parity_ok, early_stop, config_error, input_short,
    input_long, aborted, input_missing), decoded_status(result, tag, seq), status_fields(word)

Registers (regs): offsets, (position, width) fields, field packers
"""

from .codes import (EMPTY, INVALID, LANES, MAX_COLUMNS, MAX_DEGREE, MAX_ENTRIES, MAX_LAYERS,
                    MAX_PUNCTURED, MIN_DEGREE, REFERENCE_DIR, REFERENCE_FILES, RULE_COLUMN,
                    RULE_DEGREE_HIGH, RULE_DEGREE_LOW, RULE_DESCRIPTOR, RULE_ENTRIES,
                    RULE_LAYERS, RULE_NAMES, RULE_OPEN, RULE_REPEAT, RULE_SHIFT, RULE_UNUSED,
                    VALID, Code, Slot, break_rule, check, load_code, random_code,
                    reference_code, save_code)
from .decoder import (APP_LIMIT, MAG_LIMIT, MAX_ITERATIONS, MAX_OFFSET, MAX_SCALE,
                      DecodeResult, check_layer, config_error, decode, initial_app, sat,
                      scaled_magnitude)
from .channel import (channel_llr, code_rate, esn0_from_ebn0, noiseless_soft, noisy_frame,
                      quantize)
from .float_decoder import FloatResult, float_decode
from .encoder import Encoder, random_codeword
from .transaction import (beat_values, decoded_status, frame_beats, loaded_values, pack_bits,
                          status_fields, status_word, unpack_bits)
from . import regs
