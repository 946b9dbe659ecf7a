#!/usr/bin/env python3
import functools
import importlib
import math
import pathlib
import sys

import numpy as np
import py3gpp
import py3gpp.helper

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import model_lib as model  # noqa: E402
import uci_spec as spec  # noqa: E402

K_MAX = 1023
E_MAX = 8192
PAYLOAD_WORDS = 54
INVALID_CODES = {spec.INVALID_A: 1, spec.INVALID_E: 2, spec.INVALID_BANK: 3, spec.INVALID_RATE: 4}
UCI_FUNCTIONS = ("hps_m_uci_payload_from_words", "hps_m_uci_payload_to_words", "hps_m_uci_sizes", "hps_m_uci_c_init",
                 "hps_m_uci_crc", "hps_m_uci_cons", "hps_m_uci_polar_encode", "hps_m_uci_rate_match",
                 "hps_m_uci_channel_interleave", "hps_m_uci_channel_deinterleave_index", "hps_m_encode_uci",
                 "hps_m_uci_rate_recover")
RANDOM_JOBS = 300
PY3GPP_ENCODE_LIMIT = 60  # nrPolarEncode builds G_N on every call
SUBBLOCK = importlib.import_module("py3gpp.nrRateMatchPolar").subblock_interleaving

rng = np.random.default_rng(0x0C1)
passed = 0
failed = 0

# (n_RNTI, n_ID) pairs of the scrambling checks
SCRAMBLING_IDS = [(0, 0), (0, 1023), (0xFFFF, 0), (0xFFFF, 1023), (0x4E21, 301), (0x8000, 512)]
SCRAMBLING_IDS += [(int(rng.integers(0, 1 << 16)), int(rng.integers(0, 1024))) for _ in range(4)]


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
        return check(False, f"{message}: length {actual.size}, expected {expected.size}")
    wrong = np.flatnonzero(actual != expected)
    detail = "" if wrong.size == 0 else f": {wrong.size} differ, first at {wrong[0]} ({actual[wrong[0]]} vs {expected[wrong[0]]})"
    return check(wrong.size == 0, message + detail)


def guarded(function, *arguments, **options):
    # py3gpp calls exit() on inputs it does not cover, which would end this
    # test with status 0. Turn that into an error.
    try:
        return function(*arguments, **options)
    except SystemExit as stop:
        raise RuntimeError(f"{function.__name__} called exit({stop.code})") from None


def section(function):
    # An exception ends its own group of checks as one failure, so the groups
    # that do not need the failing part still run.
    global failed
    try:
        function()
    except Exception as error:
        failed += 1
        print(f"FAIL: {function.__name__}: {type(error).__name__}: {error}")
        return False
    return True


# PY3GPP REFERENCES

def py3gpp_crc(bits, L):
    return guarded(py3gpp.nrCRCEncode, np.asarray(bits, dtype=int), str(L))[:, 0][-L:]


def py3gpp_encode(c, E, n):
    return guarded(py3gpp.nrPolarEncode, np.asarray(c, dtype=int), E, nmax=n, iil=False)


def py3gpp_repeat(d, K, E):
    return guarded(py3gpp.nrRateMatchPolar, np.asarray(d, dtype=int), K, E, ibil=False)


@functools.lru_cache(maxsize=None)
def py3gpp_gold(seed):
    sequence = guarded(py3gpp.nrPRBS, seed, E_MAX).astype(int)
    sequence.setflags(write=False)
    return sequence


def py3gpp_iq(bits):
    symbols = guarded(py3gpp.nrSymbolModulate, np.asarray(bits, dtype=int), "QPSK") * math.sqrt(2) * 8192
    iq = np.empty(2 * symbols.size, dtype=int)
    iq[0::2] = np.rint(symbols.real)
    iq[1::2] = np.rint(symbols.imag)
    return iq


# C MODEL BINDING

def c_model_ready():
    missing = [name for name in UCI_FUNCTIONS if not model.has_symbol(name)]
    if missing:
        raise RuntimeError("C model lacks " + ", ".join(missing))
    matches, detail = model.uci_layout_matches()
    if not matches:
        raise RuntimeError("UCI structures do not match hps_m_gen.h: " + detail)


# CASE HELPERS

def random_payload(A):
    return rng.integers(0, 2, A)


def spec_construction(K, E_r):
    return spec.construct(K, E_r, *spec.parity_counts(K, E_r))


def valid_pair(A, E):
    return not spec.invalid_rules(A, E, 0)


def random_job_size():
    while True:
        if rng.random() < 0.4:
            A = int(round(math.exp(rng.uniform(math.log(spec.A_MIN), math.log(spec.A_MAX)))))
        else:
            A = int(rng.integers(spec.A_MIN, spec.A_MAX + 1))
        if rng.random() < 0.3:
            K = spec.sizes(A, 8192)["K"]
            E = 2 * int(rng.integers(K // 2, min(K + 64, E_MAX // 2) + 1))
        else:
            E = 2 * int(rng.integers(spec.E_MIN // 2, E_MAX // 2 + 1))
        if valid_pair(A, E):
            return A, E


def compare_construction(construction, reference, tag):
    same([construction.n, construction.N, construction.n_pc, construction.n_pc_wm],
         [reference["n"], reference["N"], reference["n_pc"], reference["n_pc_wm"]],
         f"{tag}: n, N, n_PC, n_PC^wm")
    mode = model.MODES.get(construction.mode, construction.mode)
    check(mode == reference["mode"], f"{tag}: mode {mode}, expected {reference['mode']}")
    same(construction.rm_frozen_set(), sorted(reference["frozen"]), f"{tag}: rate-matching frozen set")
    same(construction.pc_set(), reference["parity"], f"{tag}: parity-check positions")
    same(np.flatnonzero(construction.info_map()), reference["information"], f"{tag}: information positions")
    same(construction.info_set(), reference["information"], f"{tag}: info_pos")


def parity_by_residue(u, construction):
    # Each parity-check bit is the XOR of the earlier information bits whose
    # index has its own residue mod 5.
    information = construction["information"]
    expected = [sum(int(u[m]) for m in information if m < n and m % 5 == n % 5) % 2 for n in construction["parity"]]
    return [int(u[n]) for n in construction["parity"]], expected


# SPECIFICATION AGAINST PY3GPP

def spec_against_py3gpp():
    for L in (6, 11):
        for length in list(range(1, 40)) + [int(x) for x in rng.integers(40, 1013, 30)]:
            bits = random_payload(length)
            same(spec.crc(bits, L), py3gpp_crc(bits, L), f"spec CRC{L} of {length} bits against py3gpp")

    for n in range(5, 11):
        N = 2 ** n
        same(spec.subblock_pattern(N), SUBBLOCK(np.arange(N)), f"spec sub-block pattern, N {N}")

    # repetition at every N and no parity-check bits, where py3gpp applies
    for n in range(5, 11):
        N = 2 ** n
        for _ in range(4):
            if n == 5:
                K, E = int(rng.integers(31, 33)), 32
            elif n == 10:
                K, E = int(rng.integers(65, K_MAX + 1)), int(rng.integers(N, E_MAX + 1))
            else:
                E = int(rng.integers(N, N + N // 8 + 1))
                K = int(rng.integers(max(31, N // 16 + 1), math.ceil(9 * E / 16)))
            construction = spec_construction(K, E)
            if not check((construction["N"], construction["mode"]) == (N, "REP"),
                         f"spec K {K} E {E}: N {construction['N']} {construction['mode']}, expected N {N} REP"):
                continue
            c = random_payload(K)
            _, py3gpp_info = py3gpp.helper.generate_5g_ranking(K, N)
            same(construction["information"], py3gpp_info, f"spec information set, K {K} E {E}")
            d = spec.polar_transform(spec.encoder_input(c, construction))
            same(d, py3gpp_encode(c, E, n), f"spec polar encoding against py3gpp, K {K} E {E} N {N}")
            same(spec.rate_match(d, K, E), py3gpp_repeat(d, K, E), f"spec repetition against py3gpp, K {K} E {E}")

    for n_rnti, n_id in SCRAMBLING_IDS:
        seed = spec.c_init(n_rnti, n_id)
        same(spec.gold(seed, E_MAX), py3gpp_gold(seed), f"spec Gold sequence, c_init {seed:#x}")
    bits = random_payload(64)
    check(np.allclose(spec.qpsk(bits), guarded(py3gpp.nrSymbolModulate, bits, "QPSK")), "spec QPSK against py3gpp")


def spec_against_pdcch_model():
    # The PDCCH construction of the release model is the same rule at n_max 9
    # with no parity-check bits, and py3gpp has no puncturing or shortening.
    modes = set()
    for _ in range(1500):
        K = int(rng.integers(1, model.K_MAX + 1))
        E = int(rng.integers(K, model.E_MAX + 1))
        reference = spec.construct(K, E, 0, 0, n_max=9)
        construction = model.cons(K, E)
        if not check(construction is not None, f"PDCCH construction refused K {K} E {E}"):
            continue
        modes.add(reference["mode"])
        ok = (construction.N, construction.mode_name()) == (reference["N"], reference["mode"])
        ok = ok and set(construction.rm_frozen_set().tolist()) == reference["frozen"]
        ok = ok and construction.info_set().tolist() == reference["information"]
        check(ok, f"spec at n_max 9 against the PDCCH construction, K {K} E {E}")
    check(modes == {"REP", "PUNCT", "SHORT"}, f"PDCCH comparison covers the modes {sorted(modes)}")


# C MODEL AGAINST PY3GPP

def c_model_against_py3gpp():
    for L in (6, 11):
        for length in list(range(1, 40)) + [int(x) for x in rng.integers(40, 1013, 60)] + [853, 1012 + 6 - L]:
            bits = random_payload(length)
            same(model.uci_crc(bits, L), py3gpp_crc(bits, L), f"C CRC{L} of {length} bits against py3gpp")

    # N = 1,024 with no rate-matching or parity-check freezing
    for K in [65, 100, 400, 518, 864, 1000, 1023] + [int(x) for x in rng.integers(65, K_MAX + 1, 12)]:
        E = int(rng.integers(max(K, 1024), E_MAX + 1))
        construction = model.uci_cons(K, E, 0, 0)
        if not check(construction is not None, f"C construction refused K {K} E {E}"):
            continue
        check(construction.N == 1024, f"C construction K {K} E {E}: N {construction.N}, expected 1024")
        c = random_payload(K)
        _, d = model.uci_polar_encode(c, construction)
        same(d, py3gpp_encode(c, E, 10), f"C polar encoding at N 1024 against py3gpp, K {K} E {E}")
        same(model.uci_rate_match(d, construction), py3gpp_repeat(d, K, E), f"C repetition against py3gpp, K {K} E {E}")

    # repetition at smaller N
    for K, E in ((18, 32), (18, 8192), (25, 64), (31, 256), (40, 1000), (100, 512), (200, 2000)):
        n_pc, n_pc_wm = spec.parity_counts(K, E)
        construction = model.uci_cons(K, E, n_pc, n_pc_wm)
        if not check(construction is not None, f"C construction refused K {K} E {E}"):
            continue
        d = random_payload(construction.N)
        check(construction.mode_name() == "REP", f"C construction K {K} E {E}: expected repetition")
        same(model.uci_rate_match(d, construction), py3gpp_repeat(d, K, E),
             f"C repetition against py3gpp, K {K} E {E} N {construction.N}")


# C MODEL AGAINST THE SPECIFICATION

def payload_words():
    for A in (12, 19, 20, 31, 32, 33, 359, 360, 1012, 1013, 1705, 1706):
        number = 0
        for _ in range(28):
            number = (number << 62) | int(rng.integers(0, 1 << 62))
        number &= (1 << 1728) - 1
        words = np.array([(number >> (32 * w)) & 0xFFFFFFFF for w in range(PAYLOAD_WORDS)], dtype=np.uint32)
        bits = spec.payload_bits(number, A)
        same(model.uci_payload_from_words(words, A), bits, f"payload bits from words, A {A}, upper bits set")
        low = number & ((1 << A) - 1)
        low_words = np.array([(low >> (32 * w)) & 0xFFFFFFFF for w in range(PAYLOAD_WORDS)], dtype=np.uint32)
        same(model.uci_payload_to_words(bits), low_words, f"payload words from bits, A {A}")


def scrambling_seed():
    for n_rnti, n_id in SCRAMBLING_IDS:
        seed = model.uci_c_init(n_rnti, n_id)
        check(seed == spec.c_init(n_rnti, n_id),
              f"c_init(n_RNTI {n_rnti:#06x}, n_ID {n_id}) = {seed:#x}, expected {spec.c_init(n_rnti, n_id):#x}")


def descriptor_sizes():
    A_edges = [0, 11, 12, 13, 19, 20, 21, 359, 360, 361, 1012, 1013, 1014, 1705, 1706, 1707, 2047]
    E_edges = [0, 16, 17, 18, 19, 20, 21, 22, 64, 208, 1086, 1087, 1088, 1090, 4096, 8190, 8191, 8192, 8193, 8194,
               16382]
    cases = set()
    for A in A_edges:
        for E in E_edges:
            for W in (0, 1, max((8192 - E) // 4, 0), max((8192 - E) // 4, 0) + 1, 2047):
                cases.add((A, E, W))

    # K_r + n_PC against E_r, on both sides, for every A
    for A in range(spec.A_MIN, spec.A_MAX + 1):
        single = spec.sizes(A, 64)
        need = single["K"] + single["n_pc"]
        for E in range(need - 2, need + 3):
            cases.add((A, E, 0))
        if A >= 360:
            need = 2 * (math.ceil(A / 2) + 11)
            for E in range(need - 3, need + 3):
                cases.add((A, E, 0))
    for _ in range(2000):
        cases.add((int(rng.integers(0, 1800)), int(rng.integers(0, 8400)), int(rng.integers(0, 2048))))

    alone = set()
    valid = 0
    mismatches = 0
    for A, E, W in sorted(cases):
        broken = spec.invalid_rules(A, E, W)
        expected_code = INVALID_CODES[broken[0]] if broken else 0
        status, out = model.uci_sizes(A, E, W)
        if len(broken) == 1:
            alone.add(broken[0])
        if status != expected_code:
            mismatches += 1
            if mismatches <= 20:
                check(False, f"hps_m_uci_sizes(A {A}, E {E}, W {W}) returned {status}, expected {expected_code} "
                             f"({'; '.join(broken) if broken else 'valid'})")
            continue
        if broken:
            continue
        valid += 1
        size = spec.sizes(A, E)
        actual = [out.A, out.E, out.W, out.C, out.filler, out.L, out.K, out.E_r]
        expected = [A, E, W, size["C"], size["filler"], size["L"], size["K"], size["E_r"]]
        if actual != expected:
            mismatches += 1
            if mismatches <= 20:
                check(False, f"hps_m_uci_sizes(A {A}, E {E}, W {W}): A E W C filler L K E_r {actual}, "
                             f"expected {expected}")
        elif valid % 20 == 0:
            compare_construction(out.cons, spec_construction(size["K"], size["E_r"]),
                                 f"hps_m_uci_sizes(A {A}, E {E}, W {W}) construction")
    check(mismatches == 0, f"hps_m_uci_sizes differs from the INVALID rules in {mismatches} of {len(cases)} cases")
    check(valid > 1000, f"only {valid} valid descriptors among the size cases")
    check(alone == set(INVALID_CODES), f"size cases break these rules alone: {sorted(alone)}")


def construction_grid():
    pairs = set()
    for _ in range(300):
        K = int(rng.choice([int(rng.integers(18, 26)), int(rng.integers(31, K_MAX + 1))]))
        if rng.random() < 0.5:
            E_r = int(rng.integers(K + 3, min(K + 200, E_MAX) + 1))
        else:
            E_r = int(rng.integers(K + 3, E_MAX + 1))
        pairs.add((K, E_r))

    # n_PC^wm threshold, and K/E exactly 7/16 or 9/16
    for K in range(18, 26):
        pairs |= {(K, K + 188), (K, K + 189), (K, K + 190), (K, K + 3)}
    for E_r in range(32, 1232, 16):
        for K in (7 * E_r // 16, 7 * E_r // 16 + 1, 9 * E_r // 16, 9 * E_r // 16 - 1):
            if (18 <= K <= 25 or 31 <= K <= K_MAX) and K + 3 <= E_r:
                pairs.add((K, E_r))

    # n1 rule at E_r = 9 2^(m - 4) and powers of two
    for m in range(6, 12):
        for E_r in (9 * 2 ** (m - 4) - 1, 9 * 2 ** (m - 4), 9 * 2 ** (m - 4) + 1, 2 ** m - 1, 2 ** m, 2 ** m + 1):
            for K in (18, 25, 31, 40, 64, 65, E_r // 2, 9 * E_r // 16 - 1, 9 * E_r // 16, 9 * E_r // 16 + 1):
                if (18 <= K <= 25 or 31 <= K <= K_MAX) and K + 3 <= E_r <= E_MAX:
                    pairs.add((K, E_r))

    lengths = set()
    modes = set()
    for K, E_r in sorted(pairs):
        reference = spec_construction(K, E_r)
        construction = model.uci_cons(K, E_r, reference["n_pc"], reference["n_pc_wm"])
        if not check(construction is not None, f"C construction refused K {K} E_r {E_r}"):
            continue
        compare_construction(construction, reference, f"construction K {K} E_r {E_r}")
        lengths.add(reference["N"])
        modes.add((reference["N"], reference["mode"]))
    check(lengths == {32, 64, 128, 256, 512, 1024}, f"construction grid reaches N {sorted(lengths)}")
    check({(1024, "PUNCT"), (1024, "SHORT"), (1024, "REP")} <= modes, "construction grid lacks a mode at N 1024")

    # parity-check placement with n_PC^wm forced on either way
    for K, E_r in ((18, 40), (25, 64), (20, 100), (22, 300), (18, 8192)):
        for n_pc_wm in (0, 1):
            reference = spec.construct(K, E_r, 3, n_pc_wm)
            construction = model.uci_cons(K, E_r, 3, n_pc_wm)
            if check(construction is not None, f"C construction refused K {K} E_r {E_r} n_PC^wm {n_pc_wm}"):
                compare_construction(construction, reference, f"construction K {K} E_r {E_r} n_PC^wm {n_pc_wm}")


def block_steps():
    for K, E_r in ((18, 21), (19, 64), (25, 64), (18, 208), (19, 208), (31, 100), (64, 200), (300, 700), (441, 1008),
                   (442, 1008), (518, 520), (864, 4096), (1023, 1024), (600, 1000), (200, 8192)):
        reference = spec_construction(K, E_r)
        construction = model.uci_cons(K, E_r, reference["n_pc"], reference["n_pc_wm"])
        if not check(construction is not None, f"C construction refused K {K} E_r {E_r}"):
            continue
        tag = f"K {K} E_r {E_r} N {reference['N']} {reference['mode']}"
        for _ in range(3):
            c = random_payload(K)
            u = spec.encoder_input(c, reference)
            d = spec.polar_transform(u)
            c_u, c_d = model.uci_polar_encode(c, construction)
            same(c_u, u, f"{tag}: encoder input u")
            same(c_d, d, f"{tag}: codeword")
            seen, expected = parity_by_residue(c_u, reference)
            same(seen, expected, f"{tag}: parity-check bits by residue mod 5")
            e = spec.rate_match(d, K, E_r)
            same(model.uci_rate_match(d, construction), e, f"{tag}: sub-block interleaving and bit selection")
            if reference["mode"] == "SHORT":
                J = spec.subblock_pattern(reference["N"])
                same(d[list(J[E_r:])], np.zeros(reference["N"] - E_r), f"{tag}: shortened bits are zero")


def coded_bit_interleaver():
    lengths = list(range(1, 200)) + [4095, 4096, 4097, 8128, 8129, 8191, 8192]
    for T in (20, 45, 64, 90, 127, 128):
        lengths += [T * (T + 1) // 2 - 1, T * (T + 1) // 2, T * (T + 1) // 2 + 1]
    lengths += [int(x) for x in rng.integers(200, E_MAX + 1, 40)]
    for E_r in sorted(set(x for x in lengths if 1 <= x <= E_MAX)):
        e = random_payload(E_r)
        positions = spec.coded_bit_positions(E_r)
        same(model.uci_channel_interleave(e), e[positions], f"coded-bit interleaver, E_r {E_r}")
        same(model.uci_channel_deinterleave_index(E_r), positions, f"coded-bit deinterleave index, E_r {E_r}")
    check(spec.triangle_size(8192) == 128, "T of E_r 8192 is not 128")


# WHOLE JOBS

def job(A, E, W, n_rnti, n_id, payload, tag, budget):
    reference = spec.encode(payload, E, n_rnti, n_id)
    status, out = model.encode_uci(payload, E, W, n_rnti, n_id)
    if not check(status == 0, f"{tag}: hps_m_encode_uci returned {status}"):
        return reference, None
    construction = reference["construction"]
    C, K, E_r, N = reference["C"], reference["K"], reference["E_r"], construction["N"]

    same([out.A, out.E, out.W, out.C, out.filler, out.L, out.K, out.E_r, out.n_rnti, out.n_id, out.c_init],
         [A, E, W, C, reference["filler"], reference["L"], K, E_r, n_rnti, n_id, reference["c_init"]],
         f"{tag}: A E W C filler L K E_r n_RNTI n_ID c_init")
    compare_construction(out.cons, construction, f"{tag}: construction")

    for r in range(C):
        block = f"{tag} block {r}"
        same(out.block("c", r, K), reference["c"][r], f"{block}: c")
        same(out.block("u", r, N), reference["u"][r], f"{block}: u")
        same(out.block("d", r, N), reference["d"][r], f"{block}: d")
        same(out.block("e", r, E_r), reference["e"][r], f"{block}: e")

        # py3gpp on the same block
        L = reference["L"]
        same(out.block("c", r, K)[K - L:], py3gpp_crc(out.block("c", r, K - L), L), f"{block}: CRC against py3gpp")
        if construction["mode"] == "REP":
            same(out.block("e", r, E_r), py3gpp_repeat(out.block("d", r, N), K, E_r),
                 f"{block}: repetition against py3gpp")
            if N == 1024 and budget["encode"] > 0:
                budget["encode"] -= 1
                same(out.block("d", r, N), py3gpp_encode(out.block("c", r, K), E_r, 10),
                     f"{block}: polar encoding against py3gpp")

    same(out.bits("g", E), reference["g"], f"{tag}: g")
    same(out.bits("f", E), reference["scrambled"], f"{tag}: scrambled f")
    same(out.bits("f", E), out.bits("g", E) ^ py3gpp_gold(out.c_init)[:E], f"{tag}: scrambling against py3gpp")
    expected_iq = np.empty(E, dtype=int)
    expected_iq[0::2] = np.rint(reference["symbols"].real * math.sqrt(2) * 8192)
    expected_iq[1::2] = np.rint(reference["symbols"].imag * math.sqrt(2) * 8192)
    same(out.bits("iq", E), expected_iq, f"{tag}: QPSK")
    same(out.bits("iq", E), py3gpp_iq(out.bits("f", E)), f"{tag}: QPSK against py3gpp")
    rate_recovery_signs(reference, out, tag)
    return reference, out


def rate_recovery_signs(reference, out, tag):
    # Clean +-31 LLRs in the job's range and noise around it. Only signs are
    # checked, because the combining of copies is the project's own choice.
    A, E, W = reference["A"], reference["E"], out.W
    bank = rng.integers(-31, 32, model.BANK_LLRS)
    bank[4 * W:4 * W + E] = 31 * (1 - 2 * out.bits("f", E))
    status, sizes = model.uci_sizes(A, E, W)
    if not check(status == 0, f"{tag}: hps_m_uci_sizes returned {status}"):
        return
    sizes.c_init = out.c_init

    construction = reference["construction"]
    N, K, E_r, mode = construction["N"], reference["K"], reference["E_r"], construction["mode"]
    J = spec.subblock_pattern(N)
    if mode == "REP":
        reached = {J[k % N] for k in range(E_r)}
    elif mode == "PUNCT":
        reached = {J[k + N - E_r] for k in range(E_r)}
    else:
        reached = {J[k] for k in range(E_r)}
    reached = sorted(reached)
    others = sorted(set(range(N)) - set(reached))

    for r in range(reference["C"]):
        llr = model.uci_rate_recover(bank, sizes, r)
        d = reference["d"][r]
        same(np.where(llr[reached] > 0, 0, np.where(llr[reached] < 0, 1, 2)), d[reached],
             f"{tag} block {r}: recovered LLR signs give the codeword")
        if mode == "PUNCT":
            same(llr[others], np.zeros(len(others)), f"{tag} block {r}: punctured positions read zero")
        elif mode == "SHORT":
            check(bool(np.all(llr[others] > 0)), f"{tag} block {r}: shortened positions are not all known zeros")


def boundary_jobs():
    # puncturing against shortening at N = 1,024, one block
    pairs = []
    for E in (600, 768, 800, 1008, 1022):
        for A in range(20, 1013):
            K = A + 11
            if spec.block_count(A, E) != 1 or K + 1 > E:
                continue
            first = spec.construct(K, E, 0, 0)
            second = spec.construct(K + 1, E, 0, 0)
            if first["N"] == second["N"] == 1024 and (first["mode"], second["mode"]) == ("PUNCT", "SHORT"):
                pairs.append((A, E))
                pairs.append((A + 1, E))
    return pairs


def directed_jobs():
    budget = {"encode": PY3GPP_ENCODE_LIMIT // 2}
    n_rnti, n_id = 0x4E21, 301

    # A 19, E 64: parity-check bits at 42, 44 and 49, residues 2, 4, 4
    payload = random_payload(19)
    payload[3], payload[6] = 1, 0
    reference, out = job(19, 64, 0, n_rnti, n_id, payload, "A 19 E 64", budget)
    check(reference["construction"]["parity"] == [42, 44, 49],
          f"A 19 E 64: spec parity-check positions {reference['construction']['parity']}")
    if out is not None:
        u = out.block("u", 0, 64)
        positions = out.cons.pc_set().tolist()
        check(positions == [42, 44, 49], f"A 19 E 64: C parity-check positions {positions}")
        check(u[44] == 1 and u[49] == 1, f"A 19 E 64 with a_3 != a_6: u_44 {u[44]} and u_49 {u[49]}, expected 1 and 1")
        check(u[42] == payload[2], f"A 19 E 64: u_42 {u[42]}, expected a_2 = {payload[2]}")

    # n_PC^wm on both sides of its threshold
    for A, wm in ((13, 0), (12, 1)):
        reference, out = job(A, 208, 5, n_rnti, n_id, random_payload(A), f"A {A} E 208", budget)
        check(reference["n_pc_wm"] == wm, f"A {A} E 208: spec n_PC^wm {reference['n_pc_wm']}, expected {wm}")
        if out is not None:
            check(out.cons.n_pc_wm == wm, f"A {A} E 208: C n_PC^wm {out.cons.n_pc_wm}, expected {wm}")

    # segmentation boundaries, odd A and odd E_r
    for A, E, C in ((359, 1088, 1), (360, 1088, 2), (360, 1086, 1), (1012, 1040, 1), (1013, 1040, 2),
                    (361, 1088, 2), (1705, 1728, 2), (1706, 1728, 2), (1706, 8192, 2), (400, 1090, 2),
                    (1013, 2002, 2), (1013, 8190, 2), (999, 1094, 2)):
        payload = random_payload(A)
        payload[0] = 1
        reference, out = job(A, E, 0, n_rnti, n_id, payload, f"A {A} E {E}", budget)
        check(reference["C"] == C, f"A {A} E {E}: spec C {reference['C']}, expected {C}")
        if out is not None:
            check(out.C == C, f"A {A} E {E}: C model C {out.C}, expected {C}")
            if A % 2 and C == 2:
                check(out.c[0][0] == 0 and out.filler == 1, f"A {A} E {E}: block 0 does not start with the filler")

    # puncturing against shortening at N = 1,024
    pairs = boundary_jobs()
    check(len(pairs) >= 4, f"found {len(pairs) // 2} puncturing and shortening boundaries at N 1024")
    for A, E in pairs:
        job(A, E, 0, n_rnti, n_id, random_payload(A), f"A {A} E {E} (boundary)", budget)

    # most repetition, the smallest E, the last LLR of the bank
    job(12, 8192, 0, n_rnti, n_id, random_payload(12), "A 12 E 8192", budget)
    job(12, 22, 0, n_rnti, n_id, random_payload(12), "A 12 E 22", budget)
    job(20, 32, 2040, 0xFFFF, 1023, random_payload(20), "A 20 E 32 W 2040", budget)
    job(1706, 8192, 0, 0, 0, np.ones(1706, dtype=int), "A 1706 E 8192 all ones", budget)

    # descriptors the model must refuse
    for A, E, W in ((11, 64, 0), (1707, 8192, 0), (12, 21, 0), (12, 20, 0), (20, 8194, 0), (20, 64, 2033),
                    (1013, 1034, 0), (31, 30, 0)):
        status, _ = model.encode_uci(random_payload(max(A, 1)), E, W, n_rnti, n_id)
        check(status != 0, f"hps_m_encode_uci accepted A {A} E {E} W {W}, which breaks {spec.invalid_rules(A, E, W)}")


def random_jobs():
    budget = {"encode": PY3GPP_ENCODE_LIMIT // 2}
    classes = {}
    for index in range(RANDOM_JOBS):
        A, E = random_job_size()
        W = int(rng.integers(0, (8192 - E) // 4 + 1))
        n_rnti, n_id = SCRAMBLING_IDS[index % len(SCRAMBLING_IDS)]
        reference, _ = job(A, E, W, n_rnti, n_id, random_payload(A), f"random job {index}: A {A} E {E} W {W}", budget)
        construction = reference["construction"]
        key = (reference["C"], construction["N"], construction["mode"], construction["n_pc"] > 0)
        classes[key] = classes.get(key, 0) + 1

    segmented = sum(count for key, count in classes.items() if key[0] == 2)
    modes = {key[2] for key in classes}
    check(segmented >= 20, f"only {segmented} of the random jobs are segmented")
    check(modes == {"REP", "PUNCT", "SHORT"}, f"random jobs cover the modes {sorted(modes)}")
    print(f"random jobs by blocks, N, mode and parity-check bits ({RANDOM_JOBS} in all):")
    for (C, N, mode, parity), count in sorted(classes.items()):
        print(f"  C {C} N {N:4d} {mode:5s} {'n_PC 3' if parity else '      '}  {count:3d}")


def main():
    section(spec_against_py3gpp)
    section(spec_against_pdcch_model)
    if section(c_model_ready):
        for group in (c_model_against_py3gpp, payload_words, scrambling_seed, descriptor_sizes, construction_grid,
                      block_steps, coded_bit_interleaver, directed_jobs, random_jobs):
            section(group)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    try:
        status = main()
    except Exception as error:  # a check that cannot run counts as failed
        failed += 1
        print(f"FAIL: {type(error).__name__}: {error}")
        print(f"{passed} passed, {failed} failed")
        status = 1
    sys.exit(status)
