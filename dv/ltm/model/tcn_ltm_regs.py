ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
PUSH_RESULT = 0x018
JOBS_DONE = 0x01C
LAST_DONE = 0x020
AXI_ERRORS = 0x02C
ERR_INFO = 0x030
ERR_ADDR_LO = 0x034
ERR_ADDR_HI = 0x038
PROTO_ERRORS = 0x03C

ID_VALUE = 0x54434E4C
VERSION_VALUE = 0x00010000

CTRL_PUSH = 1 << 0
CTRL_ABORT = 1 << 1

STATUS_QUEUE_COUNT_MASK = 0x7
STATUS_BUSY = 1 << 4
STATUS_PASS_SHIFT = 5
STATUS_PASS_MASK = 0x3 << 5
STATUS_LEVEL_SHIFT = 8
STATUS_LEVEL_MASK = 0x7 << 8
STATUS_HALTED = 1 << 12
STATUS_DRAINING = 1 << 13

IRQ_JOB_DONE = 1 << 0
IRQ_AXI_ERROR = 1 << 1
IRQ_ABORTED = 1 << 2
IRQ_PUSH_REFUSED = 1 << 3
IRQ_PROTOCOL_ERROR = 1 << 4
IRQ_ALL = 0x1F

PASS_PYRAMID = 0
PASS_RECON = 1
PASS_APPLY = 2
PASS_FUSED = 3

# descriptor staging
DESC_CTRL = 0x100
DESC_SIZE = 0x104
DESC_JOB_ID = 0x108
DESC_IN_PEDESTAL = 0x10C
DESC_IN_CLIP = 0x110
DESC_OUT = 0x114
DESC_WEIGHT0 = 0x118
DESC_WEIGHT1 = 0x11C
DESC_GAIN_LIMITS = 0x120
DESC_HIST = 0x124
DESC_IN_BASE_LO = 0x130
DESC_IN_BASE_HI = 0x134
DESC_IN_STRIDE = 0x138
DESC_OUT_BASE_LO = 0x140
DESC_OUT_BASE_HI = 0x144
DESC_OUT_STRIDE = 0x148
DESC_LEVEL_BASE_LO = 0x150
DESC_LEVEL_BASE_HI = 0x154
DESC_E_BASE_LO = 0x158
DESC_E_BASE_HI = 0x15C
DESC_GAIN_IN_BASE_LO = 0x160
DESC_GAIN_IN_BASE_HI = 0x164
DESC_GAIN_OUT_BASE_LO = 0x168
DESC_GAIN_OUT_BASE_HI = 0x16C
DESC_HIST_BASE_LO = 0x170
DESC_HIST_BASE_HI = 0x174

# field: (register, shift, width); signed fields are two's complement in their width
FIELDS = {
    "seq": (DESC_CTRL, 0, 1),
    "levels": (DESC_CTRL, 1, 3),
    "bayer": (DESC_CTRL, 4, 2),
    "in_16": (DESC_CTRL, 6, 1),
    "out_14": (DESC_CTRL, 7, 1),
    "gain_in": (DESC_CTRL, 8, 1),
    "hist": (DESC_CTRL, 9, 1),
    "curve_bank": (DESC_CTRL, 10, 1),
    "width": (DESC_SIZE, 0, 14),
    "height": (DESC_SIZE, 16, 13),
    "job_id": (DESC_JOB_ID, 0, 16),
    "p_in": (DESC_IN_PEDESTAL, 0, 20),
    "in_clip": (DESC_IN_CLIP, 0, 20),
    "p_out": (DESC_OUT, 0, 14),
    "shift": (DESC_OUT, 16, 5),
    "weight_r": (DESC_WEIGHT0, 0, 9),
    "weight_gr": (DESC_WEIGHT0, 16, 9),
    "weight_gb": (DESC_WEIGHT1, 0, 9),
    "weight_b": (DESC_WEIGHT1, 16, 9),
    "gain_min": (DESC_GAIN_LIMITS, 0, 16),
    "gain_max": (DESC_GAIN_LIMITS, 16, 16),
    "hist_low": (DESC_HIST, 0, 16),
    "hist_shift": (DESC_HIST, 16, 4),
    "in_stride": (DESC_IN_STRIDE, 0, 24),
    "out_stride": (DESC_OUT_STRIDE, 0, 24),
}
SIGNED_FIELDS = ("gain_min", "gain_max")

# 40-bit addresses split over a LO and a HI register
ADDRESSES = {
    "in_base": DESC_IN_BASE_LO,
    "out_base": DESC_OUT_BASE_LO,
    "level_base": DESC_LEVEL_BASE_LO,
    "e_base": DESC_E_BASE_LO,
    "gain_in_base": DESC_GAIN_IN_BASE_LO,
    "gain_out_base": DESC_GAIN_OUT_BASE_LO,
    "hist_base": DESC_HIST_BASE_LO,
}
ADDRESS_HI_BITS = 8

STAGING = sorted({register for register, _, _ in FIELDS.values()}
                 | set(ADDRESSES.values()) | {lo + 4 for lo in ADDRESSES.values()})

# curve banks
BANK_BASES = (0x800, 0xC00)
BASE_POINTS = 33
DETAIL_CURVES = 4
DETAIL_POINTS = 16
RANGE_POINTS = 16
POINT_MASK = 0xFFFF
RANGE_MASK = 0xFF

# every readable register, and the bits that can read non-zero
READABLE = {
    ID: 0xFFFFFFFF,
    VERSION: 0xFFFFFFFF,
    STATUS: 0x3777,
    IRQ_STATUS: IRQ_ALL,
    IRQ_ENABLE: IRQ_ALL,
    PUSH_RESULT: 0xF,
    JOBS_DONE: 0xFFFFFFFF,
    LAST_DONE: 0xFFFF,
    AXI_ERRORS: 0xFFFFFFFF,
    ERR_INFO: 0xFFFF033F,
    ERR_ADDR_LO: 0xFFFFFFFF,
    ERR_ADDR_HI: 0xFF,
    PROTO_ERRORS: 0xFFFFFFFF,
}
READ_ONLY = (ID, VERSION, STATUS, PUSH_RESULT, JOBS_DONE, LAST_DONE, AXI_ERRORS, ERR_INFO,
             ERR_ADDR_LO, ERR_ADDR_HI, PROTO_ERRORS)


def base_point(bank, i):
    return BANK_BASES[bank] + 4 * i


def detail_point(bank, k, j):
    return BANK_BASES[bank] + 0x100 + 0x40 * (k - 1) + 4 * (j - 1)


def range_point(bank, i):
    return BANK_BASES[bank] + 0x200 + 4 * i


def bank_words(bank):
    words = [base_point(bank, i) for i in range(BASE_POINTS)]
    words += [detail_point(bank, k, j) for k in range(1, DETAIL_CURVES + 1)
              for j in range(1, DETAIL_POINTS + 1)]
    words += [range_point(bank, i) for i in range(RANGE_POINTS)]
    return words


def staging_mask(register):
    mask = 0
    for reg, shift, width in FIELDS.values():
        if reg == register:
            mask |= ((1 << width) - 1) << shift
    for lo in ADDRESSES.values():
        if register == lo:
            mask = 0xFFFFFFFF
        elif register == lo + 4:
            mask = (1 << ADDRESS_HI_BITS) - 1
    return mask


def is_mapped(address):
    address &= 0xFFC
    if address in READABLE or address == CTRL or address in STAGING:
        return True
    for base in BANK_BASES:
        offset = address - base
        if 0 <= offset < 4 * BASE_POINTS:
            return True
        if 0x100 <= offset < 0x100 + 0x40 * DETAIL_CURVES:
            return True
        if 0x200 <= offset < 0x200 + 4 * RANGE_POINTS:
            return True
    return False


def field_bits(name, value):
    register, shift, width = FIELDS[name]
    if name in SIGNED_FIELDS:
        if not -(1 << (width - 1)) <= value < 1 << (width - 1):
            raise ValueError(f"{name} value {value} does not fit {width} signed bits")
        value &= (1 << width) - 1
    elif not 0 <= value < 1 << width:
        raise ValueError(f"{name} value {value} does not fit {width} bits")
    return register, value << shift


def field_value(name, word):
    _, shift, width = FIELDS[name]
    value = (word >> shift) & ((1 << width) - 1)
    if name in SIGNED_FIELDS and value >= 1 << (width - 1):
        value -= 1 << width
    return value


# register values of a descriptor given as a mapping of field names
def staging_words(fields):
    words = {register: 0 for register in STAGING}
    for name in FIELDS:
        register, bits = field_bits(name, int(fields.get(name, 0)))
        words[register] |= bits
    for name, lo in ADDRESSES.items():
        address = int(fields.get(name, 0))
        if not 0 <= address < 1 << 40:
            raise ValueError(f"{name} 0x{address:x} does not fit 40 bits")
        words[lo] = address & 0xFFFFFFFF
        words[lo + 4] = address >> 32
    return words

