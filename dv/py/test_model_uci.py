#!/usr/bin/env python3
import functools
import importlib
import math
import pathlib
import sys
from fractions import Fraction

import numpy as np
import py3gpp
import py3gpp.helper

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import model_lib as model  # noqa: E402

SUBBLOCK = importlib.import_module("py3gpp.nrRateMatchPolar").subblock_interleaving
CRC_POLY = {6: 0b1100001, 11: 0b111000100001}
LLR_MAX = 127
CHAN_LLR_MAX = 31

rng = np.random.default_rng(0x0C1)
passed = 0
failed = 0


def check(condition, message):
    global passed, failed
    if condition:
        passed += 1
    else:
        failed += 1
        print("FAIL:", message)
    return condition


def same(actual, expected, message):
    actual = np.asarray(actual, dtype=int).ravel()
    expected = np.asarray(expected, dtype=int).ravel()
    if actual.shape != expected.shape:
        return check(False, f"{message}: shape {actual.shape}, expected {expected.shape}")
    wrong = np.flatnonzero(actual != expected)
    detail = "" if wrong.size == 0 else f": {wrong.size} differ, first at {wrong[0]} ({actual[wrong[0]]} vs {expected[wrong[0]]})"
    return check(wrong.size == 0, message + detail)


# SEQUENCES

@functools.lru_cache(maxsize=None)
def prbs(seed, length):
    sequence = np.asarray(py3gpp.nrPRBS(seed, length), dtype=int)
    sequence.setflags(write=False)
    return sequence


@functools.lru_cache(maxsize=None)
def subblock_map(N):
    sequence = np.asarray(SUBBLOCK(np.arange(N)), dtype=int)
    sequence.setflags(write=False)
    return sequence


@functools.lru_cache(maxsize=None)
def generator(N):
    G = np.array([[1]], dtype=np.int64)
    for _ in range(int(math.log2(N))):
        G = np.kron(G, np.array([[1, 0], [1, 1]], dtype=np.int64))
    G.setflags(write=False)
    return G


# SIZES FROM TS 38.212 6.3.1

def reference_sizes(A, E, W):
    if not 12 <= A <= 1706:
        return model.UCI_BAD_A
    if E % 2 or not 18 <= E <= 8192:
        return model.UCI_BAD_E
    if W < 0 or 4 * W + E > 8192:
        return model.UCI_BAD_W
    C = 2 if A >= 1013 or (A >= 360 and E >= 1088) else 1
    padded = C * math.ceil(A / C)
    L = 6 if A <= 19 else 11
    K = padded // C + L
    E_r = E // C
    n_pc = 3 if A <= 19 else 0
    n_pc_wm = int(n_pc == 3 and E_r - K + 3 > 192)
    if K + n_pc > E_r:
        return model.UCI_BAD_RATE
    return {"C": C, "filler": padded - A, "L": L, "K": K, "E_r": E_r, "n_pc": n_pc, "n_pc_wm": n_pc_wm}


# CONSTRUCTION FROM TS 38.212 5.3.1 AND 5.4.1.1

def ceil_log2(value):
    return (value - 1).bit_length()


@functools.lru_cache(maxsize=None)
def reliability_order(N):
    # most reliable first
    return [int(q) for q in reversed(py3gpp.helper.frozen_pos_table) if q < N]


@functools.lru_cache(maxsize=None)
def reference_construction(K, E, n_pc, n_pc_wm):
    m = ceil_log2(E)
    if Fraction(E) <= Fraction(9, 8) * 2 ** (m - 1) and Fraction(K, E) < Fraction(9, 16):
        n1 = m - 1
    else:
        n1 = m
    n = max(min(n1, ceil_log2(8 * K), 10), 5)
    N = 2 ** n
    J = subblock_map(N)

    frozen = set()
    if E >= N:
        mode = "REP"
    elif Fraction(K, E) <= Fraction(7, 16):
        mode = "PUNCT"
        frozen |= set(J[:N - E].tolist())
        if Fraction(E) >= Fraction(3 * N, 4):
            T = math.ceil(Fraction(3 * N, 4) - Fraction(E, 2))
        else:
            T = math.ceil(Fraction(9 * N, 16) - Fraction(E, 4))
        frozen |= set(range(T))
    else:
        mode = "SHORT"
        frozen |= set(J[E:].tolist())

    ranked = [q for q in reliability_order(N) if q not in frozen]
    chosen = ranked[: K + n_pc]
    pc = set(chosen[K + n_pc_wm:])
    if n_pc_wm:
        weights = [bin(q).count("1") for q in chosen[:K]]
        pc.add(chosen[weights.index(min(weights))])
    info = sorted(set(chosen) - pc)
    return {"n": n, "N": N, "mode": mode, "frozen": frozen, "pc": pc, "info": info, "J": J}


# CODING STEPS WRITTEN FROM THE DEFINITIONS

def crc_remainder(bits, L):
    # long division of the bits, first bit the highest power
    poly = CRC_POLY[L]
    remainder = 0
    for bit in bits:
        remainder = (remainder << 1) | int(bit)
        if remainder >> L:
            remainder ^= poly
    return remainder


def parity_by_definition(u, info, n):
    value = 0
    for m in info:
        if m < n and (n - m) % 5 == 0:
            value ^= int(u[m])
    return value


def triangle_interleave(e):
    E = len(e)
    T = 0
    while T * (T + 1) // 2 < E:
        T += 1
    v = [[None] * T for _ in range(T)]
    k = 0
    for i in range(T):
        for j in range(T - i):
            v[i][j] = e[k] if k < E else None
            k += 1
    out = []
    for j in range(T):
        for i in range(T - j):
            if v[i][j] is not None:
                out.append(v[i][j])
    return np.array(out, dtype=int)


def reference_rate_match(d, reference, E):
    N = reference["N"]
    y = np.asarray(d)[reference["J"]]
    if reference["mode"] == "PUNCT":
        return y[N - E:]
    if reference["mode"] == "SHORT":
        return y[:E]
    return y[np.arange(E) % N]


def reference_rate_recover(bank, job, block, reference):
    N = reference["N"]
    E_r = job.E_r
    start = 4 * job.W + block * E_r
    gold = prbs(job.c_init, job.E)[block * E_r:(block + 1) * E_r]
    received = np.where(gold == 1, -bank[start:start + E_r].astype(int), bank[start:start + E_r].astype(int))

    # bank order back to selection order, through the triangle
    source = triangle_interleave(np.arange(E_r))
    y = np.zeros(N, dtype=int)
    if reference["mode"] == "SHORT":
        y[E_r:] = LLR_MAX
    for k in range(E_r):
        position = int(source[k])
        if reference["mode"] == "REP":
            position %= N
        elif reference["mode"] == "PUNCT":
            position += N - E_r
        y[position] = max(-LLR_MAX, min(LLR_MAX, y[position] + int(received[k])))
    llr = np.zeros(N, dtype=int)
    llr[reference["J"]] = y
    return llr


# STAND-ALONE CHECKS

def check_layout():
    matches, detail = model.uci_layout_matches()
    return check(matches, "UCI structures of the binding do not match hps_m_gen.h: " + detail)


def check_payload_words():
    for A in (12, 31, 32, 33, 359, 1012, 1013, 1705, 1706):
        number = int.from_bytes(rng.bytes(216), "little")
        words = np.array([(number >> (32 * w)) & 0xFFFFFFFF for w in range(model.UCI_PAYLOAD_WORDS)], dtype=np.uint32)
        bits = [int(b) for b in format(number & ((1 << A) - 1), f"0{A}b")]
        same(model.uci_payload_from_words(words, A), bits, f"UCI payload bits from words, A {A}")
        low = number & ((1 << A) - 1)
        expected = np.array([(low >> (32 * w)) & 0xFFFFFFFF for w in range(model.UCI_PAYLOAD_WORDS)], dtype=np.uint32)
        same(model.uci_payload_to_words(bits), expected, f"UCI payload words from bits, A {A}")
        check(model.uci_payload_from_words(words, A)[0] == (number >> (A - 1)) & 1, f"a_0 is bit A - 1, A {A}")


def check_sizes_table():
    # (A, E, W): code, or (C, filler, L, K_r, E_r, n_PC, n_PC^wm)
    table = [
        (11, 100, 0, model.UCI_BAD_A),
        (1707, 8192, 0, model.UCI_BAD_A),
        (12, 17, 0, model.UCI_BAD_E),
        (12, 8194, 0, model.UCI_BAD_E),
        (40, 101, 0, model.UCI_BAD_E),
        (12, 16, 0, model.UCI_BAD_E),
        (12, 36, 2040, model.UCI_BAD_W),
        (12, 36, -1, model.UCI_BAD_W),
        (1706, 8192, 1, model.UCI_BAD_W),
        (12, 20, 0, model.UCI_BAD_RATE),
        (12, 22, 0, (1, 0, 6, 18, 22, 3, 0)),
        (100, 110, 0, model.UCI_BAD_RATE),
        (100, 112, 0, (1, 0, 11, 111, 112, 0, 0)),
        (12, 36, 2039, (1, 0, 6, 18, 36, 3, 0)),
        (12, 8192, 0, (1, 0, 6, 18, 8192, 3, 1)),
        (13, 208, 0, (1, 0, 6, 19, 208, 3, 0)),
        (12, 208, 0, (1, 0, 6, 18, 208, 3, 1)),
        (19, 64, 0, (1, 0, 6, 25, 64, 3, 0)),
        (20, 64, 0, (1, 0, 11, 31, 64, 0, 0)),
        (359, 1088, 0, (1, 0, 11, 370, 1088, 0, 0)),
        (360, 1088, 0, (2, 0, 11, 191, 544, 0, 0)),
        (360, 1086, 0, (1, 0, 11, 371, 1086, 0, 0)),
        (361, 1090, 0, (2, 1, 11, 192, 545, 0, 0)),
        (1012, 1024, 0, (1, 0, 11, 1023, 1024, 0, 0)),
        (1013, 1036, 0, (2, 1, 11, 518, 518, 0, 0)),
        (1013, 1034, 0, model.UCI_BAD_RATE),
        (1706, 8192, 0, (2, 0, 11, 864, 4096, 0, 0)),
        (200, 1728, 1616, (1, 0, 11, 211, 1728, 0, 0)),
        (401, 1728, 1616, (2, 1, 11, 212, 864, 0, 0)),
    ]
    for A, E, W, expected in table:
        status, job = model.uci_sizes(A, E, W)
        if isinstance(expected, int):
            check(status == expected, f"sizes A {A} E {E} W {W}: status {status}, expected {expected}")
            continue
        got = (job.C, job.filler, job.L, job.K, job.E_r, job.cons.n_pc, job.cons.n_pc_wm)
        check(status == 0 and got == expected, f"sizes A {A} E {E} W {W}: {status} {got}, expected {expected}")
        check(reference_sizes(A, E, W) == dict(zip(("C", "filler", "L", "K", "E_r", "n_pc", "n_pc_wm"), expected)),
              f"sizes table row A {A} E {E} disagrees with the reference rules")

    for _ in range(3000):
        A = int(rng.integers(8, 1720))
        E = int(rng.integers(10, 8200))
        W = int(rng.integers(-2, 2050))
        status, job = model.uci_sizes(A, E, W)
        expected = reference_sizes(A, E, W)
        if isinstance(expected, int):
            check(status == expected, f"sizes A {A} E {E} W {W}: status {status}, expected {expected}")
        else:
            got = dict(C=job.C, filler=job.filler, L=job.L, K=job.K, E_r=job.E_r, n_pc=job.cons.n_pc,
                       n_pc_wm=job.cons.n_pc_wm)
            check(status == 0 and got == expected, f"sizes A {A} E {E} W {W}: {status} {got}, expected {expected}")


def check_construction_reach():
    # Puncturing can leave too few positions only where E_r < N, so every
    # valid (A, E) with E_r below 1,024 must construct.
    refused = []
    count = 0
    for E in range(18, 2048, 2):
        for A in range(12, 1707):
            expected = reference_sizes(A, E, 0)
            if isinstance(expected, int):
                if expected == model.UCI_BAD_RATE and A > 1012:
                    break
                continue
            if expected["E_r"] >= 1024:
                continue
            status, _ = model.uci_sizes(A, E, 0)
            count += 1
            if status != 0:
                refused.append((A, E, status))
    check(not refused, f"valid descriptors without a construction: {refused[:5]}")
    check(count > 100000, f"construction reach covered only {count} descriptors")


def check_construction_grid():
    # Odd E_r and E_r of 2 mod 4 make the ceilings of the puncturing rule
    # bite, and only blocks of a segmented job or a small E reach them.
    count = 0
    for E_r in range(18, 1024):
        limit = 7 * E_r // 16
        picks = {limit, limit + 1, int(rng.integers(18, max(limit, 19)))}
        for K in sorted(k for k in picks if 18 <= k <= E_r - 3):
            n_pc = 3 if K <= 25 else 0
            n_pc_wm = int(n_pc == 3 and E_r - K + 3 > 192)
            cons = model.uci_cons(K, E_r, n_pc, n_pc_wm)
            reference = reference_construction(K, E_r, n_pc, n_pc_wm)
            if not check(cons is not None, f"construction refused K {K} E_r {E_r}"):
                continue
            ok = (cons.n, cons.mode_name()) == (reference["n"], reference["mode"])
            ok = ok and set(cons.rm_frozen_set().tolist()) == reference["frozen"]
            ok = ok and set(cons.pc_set().tolist()) == reference["pc"]
            ok = ok and cons.info_set().tolist() == reference["info"]
            check(ok, f"construction grid K {K} E_r {E_r} n_PC {n_pc} n_PC^wm {n_pc_wm}")
            count += 1
    check(count > 2000, f"construction grid covered only {count} pairs")


def check_c_init():
    for n_rnti, n_id in ((0, 0), (0, 1023), (0xFFFF, 0), (0xFFFF, 1023), (0x4E21, 301), (1, 0)):
        seed = model.uci_c_init(n_rnti, n_id)
        check(seed == n_rnti * 2 ** 15 + n_id, f"UCI c_init({n_rnti:#06x}, {n_id}) = {seed:#x}")


def check_crc():
    for L, length in ((6, 12), (6, 19), (11, 20), (11, 853), (11, 1012)):
        for _ in range(4):
            bits = rng.integers(0, 2, length)
            crc = model.uci_crc(bits, L)
            block = np.concatenate([bits, crc])
            check(crc_remainder(block, L) == 0, f"CRC{L} over {length} bits leaves a remainder")
            flip = int(rng.integers(0, block.size))
            block[flip] ^= 1
            check(crc_remainder(block, L) != 0, f"CRC{L} misses a flip at {flip}")
        # zero initial register: leading zeros do not change the CRC
        bits = rng.integers(0, 2, length)
        same(model.uci_crc(np.concatenate([[0, 0, 0], bits]), L), model.uci_crc(bits, L),
             f"CRC{L} with leading zeros")
        same(model.uci_crc(np.zeros(length, int), L), np.zeros(L, int), f"CRC{L} of zeros")
        encoded = np.asarray(py3gpp.nrCRCEncode(bits, str(L)), dtype=int)[:, 0]
        same(model.uci_crc(bits, L), encoded[-L:], f"CRC{L} against py3gpp, {length} bits")


def check_interleaver_index():
    for E_r in (1, 2, 3, 17, 18, 36, 545, 4096, 8128, 8129, 8192):
        index = model.uci_channel_deinterleave_index(E_r)
        same(np.sort(index), np.arange(E_r), f"interleaver index is a permutation, E_r {E_r}")
        same(index, triangle_interleave(np.arange(E_r)), f"interleaver index, E_r {E_r}")
        e = rng.integers(0, 2, E_r)
        same(model.uci_channel_interleave(e), triangle_interleave(e), f"coded-bit interleaver, E_r {E_r}")


# PER-JOB CHECKS

def check_job(A, E, W, n_rnti, n_id, tag):
    payload = rng.integers(0, 2, A)
    status, job = model.encode_uci(payload, E, W, n_rnti, n_id)
    expected = reference_sizes(A, E, W)
    if not check(status == 0 and isinstance(expected, dict), f"{tag}: encode status {status}, reference {expected}"):
        return None
    C, K, E_r, L = job.C, job.K, job.E_r, job.L
    got = dict(C=C, filler=job.filler, L=L, K=K, E_r=E_r, n_pc=job.cons.n_pc, n_pc_wm=job.cons.n_pc_wm)
    check(got == expected, f"{tag}: sizes {got}, expected {expected}")
    part = K - L
    cons = job.cons
    reference = reference_construction(K, E_r, expected["n_pc"], expected["n_pc_wm"])
    N = reference["N"]

    # construction
    ok = (cons.n, cons.N, cons.mode_name(), cons.K, cons.E) == (reference["n"], N, reference["mode"], K, E_r)
    ok = ok and set(cons.rm_frozen_set().tolist()) == reference["frozen"]
    ok = ok and set(cons.pc_set().tolist()) == reference["pc"]
    ok = ok and cons.info_set().tolist() == reference["info"]
    check(ok, f"{tag}: construction N {cons.N} {cons.mode_name()} pc {cons.pc_set().tolist()}, expected N {N} "
              f"{reference['mode']} pc {sorted(reference['pc'])}")
    check(job.c_init == n_rnti * 2 ** 15 + n_id, f"{tag}: c_init")

    # blocks, filler and CRC
    padded = np.concatenate([np.zeros(job.filler, int), payload])
    for r in range(C):
        c = job.block("c", r, K)
        same(c[:part], padded[r * part:(r + 1) * part], f"{tag}: block {r} payload part")
        check(crc_remainder(c, L) == 0, f"{tag}: block {r} CRC{L} remainder not zero")
        same(model.uci_crc(c[:part], L), c[part:], f"{tag}: block {r} CRC by hps_m_uci_crc")

        # u and d
        u = job.block("u", r, N)
        d = job.block("d", r, N)
        same(u[reference["info"]], c, f"{tag}: block {r} information bits in u")
        for n in reference["pc"]:
            check(u[n] == parity_by_definition(u, reference["info"], n), f"{tag}: block {r} parity-check bit u_{n}")
        others = sorted(set(range(N)) - set(reference["info"]) - reference["pc"])
        check(not u[others].any(), f"{tag}: block {r} frozen bits not zero")
        same(d, (u @ generator(N)) % 2, f"{tag}: block {r} d = u G_N")
        u_again, d_again = model.uci_polar_encode(c, cons)
        same(np.concatenate([u_again, d_again]), np.concatenate([u, d]), f"{tag}: block {r} hps_m_uci_polar_encode")
        if reference["mode"] == "SHORT":
            check(not d[reference["J"][E_r:]].any(), f"{tag}: block {r} shortened codeword bits not zero")

        # selection and coded-bit interleaver
        e = job.block("e", r, E_r)
        same(e, reference_rate_match(d, reference, E_r), f"{tag}: block {r} bit selection")
        same(model.uci_rate_match(d, cons), e, f"{tag}: block {r} hps_m_uci_rate_match")
        same(job.bits("g", E)[r * E_r:(r + 1) * E_r], triangle_interleave(e), f"{tag}: block {r} interleaved")

    # scrambling and mapping over the whole job
    f = job.bits("f", E)
    same(f, job.bits("g", E) ^ prbs(job.c_init, E), f"{tag}: scrambling")
    same(job.bits("iq", E), 8192 * (1 - 2 * f), f"{tag}: QPSK")

    check_recovery(job, reference, f, tag)
    return job


def check_recovery(job, reference, f, tag):
    E, W, E_r, N = job.E, job.W, job.E_r, reference["N"]
    J = reference["J"]
    span = slice(4 * W, 4 * W + E)
    clean = np.zeros(model.BANK_LLRS, np.int8)
    clean[span] = np.where(f == 1, -LLR_MAX, LLR_MAX)
    chan = np.zeros(model.BANK_LLRS, np.int8)
    chan[span] = np.where(f == 1, -CHAN_LLR_MAX, CHAN_LLR_MAX)
    noisy = rng.integers(-32, 32, model.BANK_LLRS).astype(np.int8)
    inside = np.zeros(model.BANK_LLRS, np.int8)
    inside[span] = noisy[span]
    copies = np.bincount(np.arange(E_r) % N, minlength=N) if reference["mode"] == "REP" else None

    for r in range(job.C):
        d = job.block("d", r, N)
        sign = 1 - 2 * d

        # noiseless LLRs at full confidence give d
        llr = model.uci_rate_recover(clean, job, r)
        if reference["mode"] == "REP":
            same(llr, LLR_MAX * sign, f"{tag}: block {r} recovered signs")
        elif reference["mode"] == "PUNCT":
            same(llr[J[:N - E_r]], np.zeros(N - E_r), f"{tag}: block {r} punctured positions")
            same(llr[J[N - E_r:]], LLR_MAX * sign[J[N - E_r:]], f"{tag}: block {r} recovered signs")
        else:
            same(llr[J[E_r:]], np.full(N - E_r, LLR_MAX), f"{tag}: block {r} shortened positions")
            same(llr, LLR_MAX * sign, f"{tag}: block {r} recovered signs")

        # channel-range copies add up
        if copies is not None:
            llr = model.uci_rate_recover(chan, job, r)
            expected = np.zeros(N, int)
            expected[J] = np.minimum(LLR_MAX, CHAN_LLR_MAX * copies)
            same(llr, expected * sign, f"{tag}: block {r} repetition sums")

        same(model.uci_rate_recover(noisy, job, r), reference_rate_recover(noisy, job, r, reference),
             f"{tag}: block {r} rate recovery of random LLRs")
        same(model.uci_rate_recover(inside, job, r), model.uci_rate_recover(noisy, job, r),
             f"{tag}: block {r} reads LLRs outside the job")


def random_job():
    kind = int(rng.integers(0, 3))
    A = int(rng.integers(12, 20) if kind == 0 else rng.integers(20, 360) if kind == 1 else rng.integers(360, 1707))
    while True:
        E = 2 * int(rng.integers(9, 4097))
        if rng.random() < 0.5:
            E = 2 * int(rng.integers(9, 1100))
        if isinstance(reference_sizes(A, E, 0), dict):
            break
    W = int(rng.integers(0, (8192 - E) // 4 + 1))
    return A, E, W


def main():
    if not check_layout():
        print(f"{passed} passed, {failed} failed")
        return 1
    check_payload_words()
    check_sizes_table()
    check_c_init()
    check_crc()
    check_interleaver_index()
    check_construction_grid()
    check_construction_reach()

    directed = [
        (12, 36, 0), (12, 36, 5), (19, 64, 0), (12, 208, 0), (13, 208, 0), (12, 22, 0),
        (359, 1088, 0), (360, 1088, 0), (360, 1086, 0), (361, 1090, 1), (1012, 2048, 0), (1013, 2048, 3),
        (441 - 11, 1008, 0), (442 - 11, 1008, 0), (12, 8192, 0), (1706, 8192, 0), (200, 1728, 1616),
        (1013, 1036, 0), (12, 42, 0), (20, 40, 100), (140, 300, 7), (401, 1728, 1616), (12, 36, 2039),
    ]
    modes = set()
    for A, E, W in directed:
        job = check_job(A, E, W, 0x4E21, 301, f"A {A} E {E} W {W}")
        if job is not None:
            modes.add((job.cons.mode_name(), job.C, job.cons.n_pc_wm))

    # finding of the plan review: 44 and 49 share a residue mod 5
    _, job = model.uci_sizes(19, 64, 0)
    check(job.cons.N == 64 and job.cons.pc_set().tolist() == [42, 44, 49], "A 19 E 64 parity-check positions")
    for _ in range(20):
        payload = rng.integers(0, 2, 19)
        payload[3], payload[6] = 1, 0
        _, job = model.encode_uci(payload, 64, 0, 1, 2)
        check(job.u[0][44] == 1 and job.u[0][49] == 1,
              f"A 19 E 64 with a_3 = 1 and a_6 = 0: u_44 {job.u[0][44]}, u_49 {job.u[0][49]}, both must be 1")

    for index in range(120):
        A, E, W = random_job()
        n_rnti, n_id = int(rng.integers(0, 1 << 16)), int(rng.integers(0, 1024))
        job = check_job(A, E, W, n_rnti, n_id, f"random {index} A {A} E {E} W {W}")
        if job is not None:
            modes.add((job.cons.mode_name(), job.C, job.cons.n_pc_wm))

    for needed in (("REP", 1, 0), ("PUNCT", 1, 0), ("SHORT", 1, 0), ("REP", 2, 0), ("REP", 1, 1), ("PUNCT", 2, 0),
                   ("SHORT", 2, 0)):
        check(needed in modes, f"no job reached {needed}")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
