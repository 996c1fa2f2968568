# Register offsets
ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATE = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
CTX_JOB = 0x020
CTX_MINSUM = 0x024
CTX_PUSH = 0x038
STAT_POP = 0x040
CNT_JOBS = 0x050
CNT_REFUSED = 0x054
CNT_DISCARDED = 0x058
CNT_EARLY = 0x05C
CODE_SEL = 0x100
CODE_DESC = 0x104
CODE_ENTRY = 0x108
CODE_COMMIT = 0x10C
CODE_STATE = 0x110
CODE_SLOTS = 0x114

REGISTERS = {
    "ID": ID, "BUILD": BUILD, "CTRL": CTRL, "STATE": STATE, "IRQ_STATUS": IRQ_STATUS,
    "IRQ_ENABLE": IRQ_ENABLE, "CTX_JOB": CTX_JOB, "CTX_MINSUM": CTX_MINSUM,
    "CTX_PUSH": CTX_PUSH, "STAT_POP": STAT_POP, "CNT_JOBS": CNT_JOBS,
    "CNT_REFUSED": CNT_REFUSED, "CNT_DISCARDED": CNT_DISCARDED, "CNT_EARLY": CNT_EARLY,
    "CODE_SEL": CODE_SEL, "CODE_DESC": CODE_DESC, "CODE_ENTRY": CODE_ENTRY,
    "CODE_COMMIT": CODE_COMMIT, "CODE_STATE": CODE_STATE, "CODE_SLOTS": CODE_SLOTS,
}
READ_ONLY = {ID, BUILD, STATE, STAT_POP, CODE_STATE, CODE_SLOTS}
WRITE_ONLY = {CTRL, CTX_PUSH, CODE_ENTRY, CODE_COMMIT}

ID_VALUE = 0x474C0100
ADDRESS_BITS = 12

# Fields as (low bit, width)
BUILD_LANES = (0, 7)
BUILD_CTX_DEPTH = (8, 8)
BUILD_STATUS_DEPTH = (16, 8)
BUILD_CODE_SLOTS = (24, 8)

CTRL_ABORT = (0, 1)

STATE_CTX_LEVEL = (0, 5)
STATE_STATUS_LEVEL = (8, 5)
STATE_LOADING = (16, 1)
STATE_DECODING = (17, 1)
STATE_OUTPUT_BUSY = (18, 1)

IRQ_STATUS_READY = 1 << 0
IRQ_PUSH_REFUSED = 1 << 1
IRQ_FRAME_DISCARDED = 1 << 2
IRQ_CODE_INVALID = 1 << 3
IRQ_STICKY = IRQ_PUSH_REFUSED | IRQ_FRAME_DISCARDED | IRQ_CODE_INVALID

CTX_JOB_SLOT = (0, 3)
CTX_JOB_ITERATIONS = (8, 6)
CTX_JOB_EARLY_STOP = (16, 1)
CTX_JOB_TAG = (24, 8)

CTX_MINSUM_SCALE = (0, 5)
CTX_MINSUM_OFFSET = (8, 4)

CODE_SEL_SLOT = (0, 3)

CODE_DESC_Z = (0, 7)
CODE_DESC_NB = (8, 6)
CODE_DESC_MB = (16, 5)
CODE_DESC_P = (24, 2)

CODE_ENTRY_COLUMN = (0, 5)
CODE_ENTRY_SHIFT = (8, 7)
CODE_ENTRY_LAST = (16, 1)

CODE_STATE_STATE = (0, 2)
CODE_STATE_RULE = (4, 4)
CODE_STATE_ENTRIES = (8, 8)
CODE_STATE_JOBS = (16, 6)

CODE_SLOTS_WIDTH = 2  # state of slot i in bits 2i+1:2i

CONTEXT_DEPTH = 16
STATUS_DEPTH = 16
CODE_SLOT_COUNT = 8


def put(field, value):
    """value placed in a field; raises when it does not fit."""
    position, width = field
    if not 0 <= value < 1 << width:
        raise ValueError(f"{value} does not fit a {width}-bit field")
    return value << position


def get(field, word):
    position, width = field
    return (word >> position) & ((1 << width) - 1)


def ctx_job(slot, iterations, early_stop, tag):
    return (put(CTX_JOB_SLOT, slot) | put(CTX_JOB_ITERATIONS, iterations)
            | put(CTX_JOB_EARLY_STOP, int(early_stop)) | put(CTX_JOB_TAG, tag))


def ctx_minsum(scale, offset):
    return put(CTX_MINSUM_SCALE, scale) | put(CTX_MINSUM_OFFSET, offset)


def code_desc(z, nb, mb, p):
    return (put(CODE_DESC_Z, z) | put(CODE_DESC_NB, nb) | put(CODE_DESC_MB, mb)
            | put(CODE_DESC_P, p))


def code_entry(column, shift, last):
    return (put(CODE_ENTRY_COLUMN, column) | put(CODE_ENTRY_SHIFT, shift)
            | put(CODE_ENTRY_LAST, int(last)))


def build_word(lanes, ctx_depth=CONTEXT_DEPTH, status_depth=STATUS_DEPTH,
               code_slots=CODE_SLOT_COUNT):
    return (put(BUILD_LANES, lanes) | put(BUILD_CTX_DEPTH, ctx_depth)
            | put(BUILD_STATUS_DEPTH, status_depth) | put(BUILD_CODE_SLOTS, code_slots))
