import functools

import numpy as np
import py3gpp.helper

MIB_BITS = 24
A = 32
CRC_LEN = 24
K = A + CRC_LEN
E = 864
N_MAX_LOG = 9
N_MIN_LOG = 5
BANK_LLRS = 8192
CELL_MAX = 1007
LMAX_VALUES = (4, 8, 64)
GOLD_ADVANCE = 1600

# TS 38.212 Table 7.1.1-1
PAYLOAD_PATTERN = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
                   9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31)

# first interleaved slot of each payload group
SLOT_SFN = 0
SLOT_HALF_FRAME = 10
SLOT_LAST_THREE = 11
SLOT_OTHER = 14

# payload positions
SFN_MIB_BITS = range(1, 7)
SFN_LSB_BITS = range(MIB_BITS, MIB_BITS + 4)
HALF_FRAME_BIT = MIB_BITS + 4
LAST_THREE_BITS = range(MIB_BITS + 5, MIB_BITS + 8)
SFN_3RD_LSB_BIT = MIB_BITS + 1
SFN_2ND_LSB_BIT = MIB_BITS + 2

# D^24 + D^23 + D^21 + D^20 + D^17 + D^15 + D^13 + D^12 + D^8 + D^4 + D^2 + D + 1
CRC24C_POWERS = (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0)

# TS 38.212 Table 5.4.1.1-1
SUBBLOCK_PATTERN = (0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
                    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31)

# The two constant tables of TS 38.212 (Tables 5.3.1.1-1 and 5.3.1.2-1) are
# taken from py3gpp, as the project's ROMs are; what is done with them is
# written here. With K = K_max the interleaver function returns its table.
CRC_IL_K_MAX = 164
CRC_IL_TABLE = tuple(int(p) for p in py3gpp.helper.polar_precode_interleave(CRC_IL_K_MAX))
RELIABILITY = tuple(int(q) for q in py3gpp.helper.frozen_pos_table)

INVALID_CELL = "N_ID^cell above 1,007"
INVALID_LMAX = "L_max not 4, 8 or 64"
INVALID_SSB = "SSB index not below L_max"
INVALID_KSSB = "k_SSB MSB set with L_max 64"
INVALID_BANK = "4W + 864 beyond the bank"
INVALID_MASK = "mask empty or naming a nu that L_max lacks"


def ceil_log2(value):
    return (value - 1).bit_length()


# WORDS AND BITS
# A 32-bit PBCH word holds bit 0 of a sequence at bit 31.

def bits_from_word(word, length=A):
    return np.array([(word >> (length - 1 - i)) & 1 for i in range(length)], dtype=int)


def word_from_bits(bits):
    word = 0
    for bit in bits:
        word = (word << 1) | int(bit)
    return word


# VALIDITY

def invalid_rules(cell, lmax, ssb, kssb, W):
    broken = []
    if cell > CELL_MAX:
        broken.append(INVALID_CELL)
    if lmax not in LMAX_VALUES:
        broken.append(INVALID_LMAX)
    elif ssb >= lmax:
        broken.append(INVALID_SSB)
    if lmax == 64 and kssb:
        broken.append(INVALID_KSSB)
    if 4 * W + E > BANK_LLRS:
        broken.append(INVALID_BANK)
    return broken


def invalid_decode_rules(cell, lmax, mask, W):
    broken = []
    if cell > CELL_MAX:
        broken.append(INVALID_CELL)
    if lmax not in LMAX_VALUES:
        broken.append(INVALID_LMAX)
    elif mask == 0 or mask >> nu_count(lmax):
        broken.append(INVALID_MASK)
    if 4 * W + E > BANK_LLRS:
        broken.append(INVALID_BANK)
    return broken


# PAYLOAD GENERATION, TS 38.212 7.1.1

def payload(mib, sfn4, hrf, ssb, kssb, lmax):
    bits = list(bits_from_word(mib, MIB_BITS))
    bits += [(sfn4 >> 3) & 1, (sfn4 >> 2) & 1, (sfn4 >> 1) & 1, sfn4 & 1]
    bits.append(hrf & 1)
    if lmax == 64:
        bits += [(ssb >> 5) & 1, (ssb >> 4) & 1, (ssb >> 3) & 1]
    else:
        bits += [kssb & 1, 0, 0]
    return np.array(bits, dtype=int)


def payload_slots():
    # interleaved position of each payload bit
    slots = [0] * A
    j_sfn = SLOT_SFN
    j_last = SLOT_LAST_THREE
    j_other = SLOT_OTHER
    for i in range(A):
        if i in SFN_MIB_BITS or i in SFN_LSB_BITS:
            slots[i] = PAYLOAD_PATTERN[j_sfn]
            j_sfn += 1
        elif i == HALF_FRAME_BIT:
            slots[i] = PAYLOAD_PATTERN[SLOT_HALF_FRAME]
        elif i in LAST_THREE_BITS:
            slots[i] = PAYLOAD_PATTERN[j_last]
            j_last += 1
        else:
            slots[i] = PAYLOAD_PATTERN[j_other]
            j_other += 1
    return slots


def interleave(bits):
    out = np.zeros(A, dtype=int)
    for i, slot in enumerate(payload_slots()):
        out[slot] = bits[i]
    return out


def deinterleave(bits):
    return np.array([bits[slot] for slot in payload_slots()], dtype=int)


# PAYLOAD SCRAMBLING, TS 38.212 7.1.2

@functools.lru_cache(maxsize=256)
def gold(seed, length):
    # c(n) of TS 38.211 5.2.1, n = 0 to length - 1
    total = GOLD_ADVANCE + length
    x1 = np.zeros(total + 31, dtype=np.uint8)
    x2 = np.zeros(total + 31, dtype=np.uint8)
    x1[0] = 1
    for i in range(31):
        x2[i] = (seed >> i) & 1
    for n in range(total):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    c = (x1[GOLD_ADVANCE:total] ^ x2[GOLD_ADVANCE:total]).astype(int)
    c.setflags(write=False)
    return c


def scrambling_period(lmax):
    return A - 6 if lmax == 64 else A - 3


def unscrambled_slots(lmax):
    slots = payload_slots()
    kept = {slots[HALF_FRAME_BIT], slots[SFN_2ND_LSB_BIT], slots[SFN_3RD_LSB_BIT]}
    if lmax == 64:
        kept |= {slots[i] for i in LAST_THREE_BITS}
    return kept


def payload_v(interleaved):
    slots = payload_slots()
    return 2 * int(interleaved[slots[SFN_3RD_LSB_BIT]]) + int(interleaved[slots[SFN_2ND_LSB_BIT]])


def scrambling_mask(interleaved, cell, lmax):
    M = scrambling_period(lmax)
    v = payload_v(interleaved)
    c = gold(cell, v * M + A)
    kept = unscrambled_slots(lmax)
    s = np.zeros(A, dtype=int)
    j = 0
    for i in range(A):
        if i in kept:
            continue
        s[i] = c[j + v * M]
        j += 1
    return s


# CRC ATTACHMENT, TS 38.212 7.1.3 and 5.1

def crc24c(bits):
    generator = np.zeros(CRC_LEN + 1, dtype=int)
    for power in CRC24C_POWERS:
        generator[CRC_LEN - power] = 1
    remainder = np.concatenate([np.asarray(bits, dtype=int), np.zeros(CRC_LEN, dtype=int)])
    for i in range(len(bits)):
        if remainder[i]:
            remainder[i:i + CRC_LEN + 1] ^= generator
    return remainder[len(bits):]


# CHANNEL CODING, TS 38.212 7.1.4 and 5.3.1

@functools.lru_cache(maxsize=None)
def crc_interleave_pattern(length):
    offset = CRC_IL_K_MAX - length
    return tuple(p - offset for p in CRC_IL_TABLE if p >= offset)


def crc_interleave(c):
    return np.array([c[p] for p in crc_interleave_pattern(len(c))], dtype=int)


def code_size(length, rate_matched, n_max=N_MAX_LOG):
    m = ceil_log2(rate_matched)
    if 8 * rate_matched <= 9 * 2 ** (m - 1) and 16 * length < 9 * rate_matched:
        n1 = m - 1
    else:
        n1 = m
    n2 = ceil_log2(8 * length)
    return max(min(n1, n2, n_max), N_MIN_LOG)


@functools.lru_cache(maxsize=None)
def information_set():
    # E >= N, so repetition and no punctured or shortened positions
    N = 2 ** code_size(K, E)
    if E < N:
        raise ValueError("the PBCH code repeats, E must not be below N")
    sequence = [q for q in RELIABILITY if q < N]
    return tuple(sorted(sequence[N - K:]))


def polar_input(c_prime):
    N = 2 ** code_size(K, E)
    u = np.zeros(N, dtype=int)
    u[list(information_set())] = c_prime
    return u


def polar_transform(u):
    # x G_N with G_N the n-th Kronecker power of [[1, 0], [1, 1]]
    d = np.array(u, dtype=int)
    half = 1
    while half < len(d):
        for start in range(0, len(d), 2 * half):
            d[start:start + half] ^= d[start + half:start + 2 * half]
        half *= 2
    return d


# RATE MATCHING, TS 38.212 7.1.5 and 5.4.1

def subblock_interleave(d):
    N = len(d)
    group = N // 32
    return np.array([d[SUBBLOCK_PATTERN[32 * n // N] * group + n % group] for n in range(N)], dtype=int)


def rate_match(d):
    y = subblock_interleave(d)
    return np.array([y[k % len(y)] for k in range(E)], dtype=int)


# SCRAMBLING AND MODULATION, TS 38.211 7.3.3.1 and 5.1.3

def nu_count(lmax):
    return 4 if lmax == 4 else 8


def nu(ssb, lmax):
    return ssb & (nu_count(lmax) - 1)


def channel_scramble(e, cell, nu_value):
    return np.asarray(e, dtype=int) ^ gold(cell, E * (nu_value + 1))[E * nu_value:]


def qpsk_levels(b, amplitude=8192):
    # integer I and Q of each symbol at the symbol stream's amplitude
    b = np.asarray(b, dtype=int)
    return amplitude * (1 - 2 * b[0::2]), amplitude * (1 - 2 * b[1::2])


# WHOLE JOB

def encode(mib=0, sfn4=0, hrf=0, ssb=0, kssb=0, lmax=8, cell=0):
    a_bar = payload(mib, sfn4, hrf, ssb, kssb, lmax)
    a = interleave(a_bar)
    s = scrambling_mask(a, cell, lmax)
    a_prime = a ^ s
    c = np.concatenate([a_prime, crc24c(a_prime)])
    c_prime = crc_interleave(c)
    u = polar_input(c_prime)
    d = polar_transform(u)
    e = rate_match(d)
    nu_value = nu(ssb, lmax)
    b = channel_scramble(e, cell, nu_value)
    i_levels, q_levels = qpsk_levels(b)
    return {"payload": a_bar, "interleaved": a, "mask": s, "scrambled": a_prime, "v": payload_v(a),
            "c": c, "c_prime": c_prime, "u": u, "d": d, "e": e, "nu": nu_value, "b": b,
            "i": i_levels, "q": q_levels}
