import functools
import math
from fractions import Fraction

import numpy as np
import py3gpp.helper

A_MIN = 12
A_MAX = 1706
E_MIN = 18
E_MAX = 8192
BANK_LLRS = 8192
N_MIN_LOG = 5
N_MAX_LOG = 10

CRC_POLYNOMIALS = {
    6: (6, 5, 0),
    11: (11, 10, 9, 5, 0),
}

SUBBLOCK_PATTERN = (0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
                    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31)

# Q_0 to Q_1023 in increasing reliability
RELIABILITY = tuple(int(q) for q in py3gpp.helper.frozen_pos_table)

GOLD_ADVANCE = 1600

INVALID_A = "A outside 12 to 1,706"
INVALID_E = "E odd or outside 18 to 8,192"
INVALID_BANK = "4W + E beyond the bank"
INVALID_RATE = "K_r + n_PC exceeds E_r"


def ceil_log2(value):
    return (value - 1).bit_length()


# SIZES

def crc_length(A):
    return 6 if A <= 19 else 11


def block_count(A, E):
    if A >= 1013 or (A >= 360 and E >= 1088):
        return 2
    return 1


def parity_counts(K, E_r):
    if 18 <= K <= 25:
        return 3, 1 if E_r - K + 3 > 192 else 0
    return 0, 0


def sizes(A, E):
    C = block_count(A, E)
    L = crc_length(A)
    A_padded = math.ceil(A / C) * C
    K = A_padded // C + L
    E_r = E // C
    n_pc, n_pc_wm = parity_counts(K, E_r)
    return {"A": A, "E": E, "C": C, "L": L, "filler": A_padded - A, "K": K, "E_r": E_r,
            "n_pc": n_pc, "n_pc_wm": n_pc_wm}


def invalid_rules(A, E, W):
    broken = []
    if not A_MIN <= A <= A_MAX:
        broken.append(INVALID_A)
    if E % 2 or not E_MIN <= E <= E_MAX:
        broken.append(INVALID_E)
    if 4 * W + E > BANK_LLRS:
        broken.append(INVALID_BANK)
    if A_MIN <= A <= A_MAX and E > 0:
        size = sizes(A, E)
        if size["K"] + size["n_pc"] > size["E_r"]:
            broken.append(INVALID_RATE)
    return broken


# CRC AND SEGMENTATION

def crc(bits, L):
    generator = [0] * (L + 1)
    for power in CRC_POLYNOMIALS[L]:
        generator[L - power] = 1
    remainder = [int(b) for b in bits] + [0] * L
    for i in range(len(bits)):
        if remainder[i]:
            for j in range(L + 1):
                remainder[i + j] ^= generator[j]
    return np.array(remainder[len(bits):], dtype=int)


def segment(payload, E):
    A = len(payload)
    size = sizes(A, E)
    C = size["C"]
    padded = [0] * size["filler"] + [int(b) for b in payload]
    part = len(padded) // C
    blocks = []
    for r in range(C):
        bits = np.array(padded[r * part:(r + 1) * part], dtype=int)
        blocks.append(np.concatenate([bits, crc(bits, size["L"])]))
    return blocks


# CODE CONSTRUCTION

def code_size(K, E, n_max=N_MAX_LOG):
    m = ceil_log2(E)
    if 8 * E <= 9 * 2 ** (m - 1) and 16 * K < 9 * E:
        n1 = m - 1
    else:
        n1 = m
    n2 = ceil_log2(8 * K)
    return max(min(n1, n2, n_max), N_MIN_LOG)


def rate_match_mode(K, E, N):
    if E >= N:
        return "REP"
    return "PUNCT" if 16 * K <= 7 * E else "SHORT"


@functools.lru_cache(maxsize=None)
def subblock_pattern(N):
    group = N // 32
    return tuple(SUBBLOCK_PATTERN[32 * n // N] * group + n % group for n in range(N))


def rate_match_frozen(K, E, N):
    J = subblock_pattern(N)
    mode = rate_match_mode(K, E, N)
    frozen = set()
    if mode == "PUNCT":
        frozen |= {J[n] for n in range(N - E)}
        if 4 * E >= 3 * N:
            T = math.ceil(Fraction(3 * N, 4) - Fraction(E, 2))
        else:
            T = math.ceil(Fraction(9 * N, 16) - Fraction(E, 4))
        frozen |= set(range(T))
    elif mode == "SHORT":
        frozen |= {J[n] for n in range(E, N)}
    return frozen


def row_weight(index):
    return 2 ** bin(index).count("1")


def construct(K, E, n_pc, n_pc_wm, n_max=N_MAX_LOG):
    n = code_size(K, E, n_max)
    N = 2 ** n
    frozen = rate_match_frozen(K, E, N)

    # most reliable K + n_PC of the free positions
    sequence = [q for q in RELIABILITY if q < N]
    free = [q for q in sequence if q not in frozen]
    if len(free) < K + n_pc:
        raise ValueError(f"K {K} + n_PC {n_pc} exceeds the {len(free)} free positions at N {N}, E {E}")
    chosen = free[len(free) - K - n_pc:]

    # parity-check positions
    parity = list(chosen[:n_pc - n_pc_wm])
    if n_pc_wm:
        candidates = chosen[n_pc:]
        lightest = min(row_weight(q) for q in candidates)
        ranked = [q for q in reversed(candidates) if row_weight(q) == lightest]
        parity += ranked[:n_pc_wm]

    information = sorted(set(chosen) - set(parity))
    return {"K": K, "E": E, "n": n, "N": N, "mode": rate_match_mode(K, E, N), "n_pc": n_pc,
            "n_pc_wm": n_pc_wm, "frozen": frozen, "chosen": sorted(chosen), "parity": sorted(parity),
            "information": information}


# ENCODING

def encoder_input(c, construction):
    N = construction["N"]
    chosen = set(construction["chosen"])
    parity = set(construction["parity"])
    u = np.zeros(N, dtype=int)
    register = [0] * 5
    k = 0
    for n in range(N):
        register = register[1:] + register[:1]
        if n in chosen:
            if n in parity:
                u[n] = register[0]
            else:
                u[n] = c[k]
                k += 1
                register[0] ^= u[n]
    return u


@functools.lru_cache(maxsize=None)
def generator_matrix(n):
    G = np.array([[1]], dtype=np.int64)
    for _ in range(n):
        G = np.kron(G, np.array([[1, 0], [1, 1]], dtype=np.int64))
    G.setflags(write=False)
    return G


def polar_transform(u):
    n = ceil_log2(len(u))
    return (np.asarray(u, dtype=np.int64) @ generator_matrix(n)) % 2


# RATE MATCHING

def subblock_interleave(d):
    J = subblock_pattern(len(d))
    return np.array([d[J[n]] for n in range(len(d))], dtype=int)


def bit_select(y, K, E):
    N = len(y)
    mode = rate_match_mode(K, E, N)
    if mode == "REP":
        return np.array([y[k % N] for k in range(E)], dtype=int)
    if mode == "PUNCT":
        return np.array([y[k + N - E] for k in range(E)], dtype=int)
    return np.array([y[k] for k in range(E)], dtype=int)


def triangle_size(E):
    T = 0
    while T * (T + 1) // 2 < E:
        T += 1
    return T


def coded_bit_interleave(e):
    E = len(e)
    T = triangle_size(E)
    v = [[None] * T for _ in range(T)]
    k = 0
    for i in range(T):
        for j in range(T - i):
            if k < E:
                v[i][j] = int(e[k])
            k += 1
    f = []
    for j in range(T):
        for i in range(T - j):
            if v[i][j] is not None:
                f.append(v[i][j])
    return np.array(f, dtype=int)


def coded_bit_positions(E):
    return coded_bit_interleave(np.arange(E))


def rate_match(d, K, E):
    return bit_select(subblock_interleave(d), K, E)


# SCRAMBLING AND MODULATION

def c_init(n_rnti, n_id):
    return n_rnti * 2 ** 15 + n_id


def gold(seed, length):
    total = GOLD_ADVANCE + length
    x1 = [1] + [0] * 30
    x2 = [(seed >> i) & 1 for i in range(31)]
    for n in range(total):
        x1.append((x1[n + 3] + x1[n]) % 2)
        x2.append((x2[n + 3] + x2[n + 2] + x2[n + 1] + x2[n]) % 2)
    return np.array([(x1[n + GOLD_ADVANCE] + x2[n + GOLD_ADVANCE]) % 2 for n in range(length)], dtype=int)


def scramble(b, seed):
    return (np.asarray(b, dtype=int) + gold(seed, len(b))) % 2


def qpsk(b):
    b = np.asarray(b, dtype=int)
    return ((1 - 2 * b[0::2]) + 1j * (1 - 2 * b[1::2])) / math.sqrt(2)


# WHOLE JOB

def payload_bits(number, A):
    return np.array([(number >> (A - 1 - i)) & 1 for i in range(A)], dtype=int)


def encode(payload, E, n_rnti, n_id):
    A = len(payload)
    size = sizes(A, E)
    K = size["K"]
    E_r = size["E_r"]
    construction = construct(K, E_r, size["n_pc"], size["n_pc_wm"])

    c = segment(payload, E)
    u = [encoder_input(block, construction) for block in c]
    d = [polar_transform(block) for block in u]
    e = [rate_match(block, K, E_r) for block in d]
    f = [coded_bit_interleave(block) for block in e]
    g = np.concatenate(f)

    seed = c_init(n_rnti, n_id)
    scrambled = scramble(g, seed)
    return dict(size, construction=construction, c=c, u=u, d=d, e=e, f=f, g=g, c_init=seed,
                scrambled=scrambled, symbols=qpsk(scrambled))
