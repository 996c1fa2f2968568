from . import dma
from .crc import (CRC_16, CRC_32, CRC_NONE, crc_append, crc_check, crc_fold, crc_register,
                  mul_mod, x_power_mod)
from .decoder import DecodeResult, HalfRecord, IllegalJob, decode
from .encoder import (bits_to_couples, circular_encode, couples_to_bits, depuncture, encode_job,
                      mother_codeword, puncture, sent_positions, soft_count)
from .float_map import float_decode
from .interleaver import arp_permutation, arp_residues, permutation_errors, permutation_legal
from .job import (GATEWAY, PAYLOAD, Build, JobSetup, job_setup, payload_build, sub_window_lengths,
                  window_read_order)
from .siso import (TracebackMismatch, WindowResult, pack_word, siso_window, unpack_word)
from .transaction import (JobExpect, expect_job, expect_jobs, load_burst, pack_beats,
                          regs_to_ctx, ctx_to_regs, status_word, unpack_status)
from .trellis import DEFAULT_CODE, Code, CodeError, Taps
