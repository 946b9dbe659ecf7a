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
import scipy.stats

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import model_lib as model  # noqa: E402

AGGREGATION_LEVELS = (1, 2, 4, 8, 16)
BASE_SIZES = (12, 13, 20, 27, 31, 39, 40, 57, 64, 81, 100, 120, 140)
SCL_HEADER = model.MODEL_DIR / "hps_m_scl.h"
MASK32 = 0xFFFFFFFF
CHAN_SEEDS = ([0x6A09E667, 0xBB67AE85, 0x3C6EF372, 0xA54FF53A], [0x510E527F, 0x9B05688C, 0x1F83D9AB, 0x5BE0CD19])
SUBBLOCK = importlib.import_module("py3gpp.nrRateMatchPolar").subblock_interleaving

rng = np.random.default_rng(0x5EED)
passed = 0
failed = 0

# (n_RNTI, n_ID) pairs, shared by the Gold checks and the per-case scrambling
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
    actual = np.asarray(actual, dtype=int)
    expected = np.asarray(expected, dtype=int)
    if actual.shape == expected.shape:
        actual = actual.ravel()
        expected = expected.ravel()
    if actual.shape != expected.shape:
        return check(False, f"{message}: shape {actual.shape}, expected {expected.shape}")
    wrong = np.flatnonzero(actual != expected)
    detail = "" if wrong.size == 0 else f": {wrong.size} differ, first at {wrong[0]} ({actual[wrong[0]]} vs {expected[wrong[0]]})"
    return check(wrong.size == 0, message + detail)


def guarded(function, *arguments, **options):
    # Several py3gpp functions call exit() on inputs they do not cover, which
    # would end this test with status 0. Turn that into an error.
    try:
        return function(*arguments, **options)
    except SystemExit as stop:
        raise RuntimeError(f"{function.__name__} called exit({stop.code})") from None


# CACHED PY3GPP SEQUENCES

@functools.lru_cache(maxsize=None)
def prbs(seed):
    sequence = guarded(py3gpp.nrPRBS, seed, model.E_MAX).astype(int)
    sequence.setflags(write=False)
    return sequence


@functools.lru_cache(maxsize=None)
def subblock_map(N):
    sequence = np.asarray(SUBBLOCK(np.arange(N)), dtype=int)
    sequence.setflags(write=False)
    return sequence


# INDEPENDENT CONSTRUCTION FROM TS 38.212

def ceil_log2(value):
    return (value - 1).bit_length()


def reference_construction_size(K, E):
    m = ceil_log2(E)
    if Fraction(E) <= Fraction(9, 8) * 2 ** (m - 1) and Fraction(K, E) < Fraction(9, 16):
        n1 = m - 1
    else:
        n1 = m
    n2 = ceil_log2(8 * K)
    n = max(min(n1, n2, 9), 5)
    if E >= 2 ** n:
        return n, "REP"
    return n, "PUNCT" if Fraction(K, E) <= Fraction(7, 16) else "SHORT"


@functools.lru_cache(maxsize=None)
def reference_construction(K, E):
    n, mode = reference_construction_size(K, E)
    N = 2 ** n
    J = subblock_map(N)

    frozen = set()
    if mode == "PUNCT":
        frozen |= {int(J[i]) for i in range(N - E)}
        if Fraction(E) >= Fraction(3 * N, 4):
            T = math.ceil(Fraction(3 * N, 4) - Fraction(E, 2))
        else:
            T = math.ceil(Fraction(9 * N, 16) - Fraction(E, 4))
        frozen |= set(range(T))
    elif mode == "SHORT":
        frozen |= {int(J[i]) for i in range(E, N)}

    sequence = [int(q) for q in py3gpp.helper.frozen_pos_table if q < N]
    remaining = [q for q in sequence if q not in frozen]
    info = sorted(remaining[len(remaining) - K:])
    return {"n": n, "N": N, "mode": mode, "frozen": frozen, "info": np.array(info, dtype=int), "J": J}


def reference_encode(c_il, info, N):
    u = np.zeros(N, dtype=int)
    u[info] = c_il
    G = np.array([[1]])
    for _ in range(int(math.log2(N))):
        G = np.kron(G, np.array([[1, 0], [1, 1]]))
    return (u @ G) % 2


def reference_rate_match(d, reference, E):
    N = reference["N"]
    y = np.asarray(d)[reference["J"]]
    if reference["mode"] == "PUNCT":
        return y[N - E:]
    if reference["mode"] == "SHORT":
        return y[:E]
    return y[np.arange(E) % N]


def reference_rate_recover(bank, cce, E, seed, reference):
    N = reference["N"]
    window = np.asarray(bank[108 * cce:108 * cce + E], dtype=int)
    gold = prbs(seed)[:E]
    lam = np.where(gold == 1, -window, window)
    if reference["mode"] == "REP":
        y = np.zeros(N, dtype=int)
        for k in range(E):
            y[k % N] += lam[k]
        y = np.clip(y, -127, 127)
    elif reference["mode"] == "PUNCT":
        y = np.concatenate([np.zeros(N - E, dtype=int), lam])
    else:
        y = np.concatenate([lam, np.full(N - E, 127, dtype=int)])
    llr = np.zeros(N, dtype=int)
    llr[reference["J"]] = y
    return llr


def reference_quantize(x, gain):
    return np.clip((np.asarray(x, dtype=np.int64) * gain + (1 << 15)) >> 16, -31, 31)


def reference_syndrome(bits, A):
    crc = guarded(py3gpp.nrCRCEncode, np.concatenate([np.ones(24, dtype=int), bits[:A]]), "24C")[:, 0][-24:]
    received = np.asarray(bits[A:A + 24], dtype=int)
    return int("".join(str(int(b)) for b in (crc ^ received)), 2)


# SWEEP

def sweep_sizes():
    sizes = set(BASE_SIZES)
    boundary = set()
    for al in AGGREGATION_LEVELS:
        E = 108 * al
        for A in range(model.A_MIN, model.A_MAX):
            K = A + 24
            if K + 1 > E:
                continue
            modes = {reference_construction(K, E)["mode"], reference_construction(K + 1, E)["mode"]}
            if modes == {"PUNCT", "SHORT"}:
                boundary |= {A, A + 1}
    return sorted(sizes | boundary), sorted(boundary)


def scl_decoder():
    if not SCL_HEADER.exists() or "hps_m_scl_decode" not in SCL_HEADER.read_text():
        return None
    if not check(model.has_symbol("hps_m_scl_decode"), "hps_m_scl.h declares hps_m_scl_decode but the library lacks it"):
        return None
    matches, detail = model.scl_layout_matches()
    if not check(matches, "list decoder result binding does not match hps_m_scl.h: " + detail):
        return None
    return model.scl_decode


# STAND-ALONE CHECKS

def check_gold():
    for n_rnti, n_id in SCRAMBLING_IDS:
        seed = model.c_init(n_rnti, n_id)
        check(seed == (n_rnti * 2 ** 16 + n_id) % 2 ** 31, f"c_init({n_rnti:#06x}, {n_id}) = {seed:#x}")
        same(model.gold(seed, model.E_MAX), prbs(seed),
             f"Gold sequence for n_RNTI {n_rnti:#06x} n_ID {n_id}")


def check_quantizer():
    x = np.arange(-32768, 32768, dtype=np.int64)
    for gain in (0, 1, model.GAIN_RESET, 0x0100, 0x1234, 0x7FFF, 0xFFFF):
        same(model.demap(x, gain), reference_quantize(x, gain), f"quantizer, gain {gain:#06x}")
    check(model.quantize(8192, model.GAIN_RESET) == 31 and model.quantize(-8192, model.GAIN_RESET) == -31,
          "reset gain maps +-8192 to +-31")
    for x_value, gain in ((-32768, 0xFFFF), (32767, 0xFFFF), (-1, 1), (-32768, 1), (100, 0x00F8)):
        check(model.quantize(x_value, gain) == int(reference_quantize(x_value, gain)),
              f"quantize({x_value}, {gain:#06x})")

    # unsaturated components up to 22 bits
    edges = [-(1 << 21), (1 << 21) - 1, -1056736, 1056736, 32768, -32769, 40000, -40000, 65536, -65537]
    wide = np.array(edges + rng.integers(-(1 << 21), 1 << 21, 3000).tolist(), dtype=np.int64)
    gains = np.concatenate([np.full(len(edges), 10), rng.integers(0, 64, 1500), rng.integers(0, 1 << 16, 1500)])
    same([model.quantize(v, g) for v, g in zip(wide, gains)], reference_quantize(wide, gains),
         "quantizer on 22-bit components")
    check(model.quantize(40000, 10) == 6 and model.quantize(-40000, 10) == -6,
          "components beyond 16 bits are not saturated before the gain")
    check(model.quantize(1056736, 0xFFFF) == 31 and model.quantize(-1056736, 0xFFFF) == -31,
          "largest component and gain clamp without overflow")


def check_bank_words():
    for index in range(64):
        llrs = rng.integers(-31, 32, 4) if index else np.array([-32, 31, -1, 0])
        word = model.bank_word(llrs)
        expected = sum((int(v) & 0x3F) << (6 * j) for j, v in enumerate(llrs))
        check(word == expected, f"bank word of {llrs.tolist()} is {word:#08x}, expected {expected:#08x}")
        same(model.bank_unword(word), llrs, f"bank word {word:#08x} unpacks")


def check_payload_words():
    for A in (12, 31, 32, 33, 64, 65, 100, 140):
        number = int(rng.integers(0, 1 << 62)) << 80 | int(rng.integers(0, 1 << 62)) << 20 | int(rng.integers(0, 1 << 20))
        number &= (1 << A) - 1
        words = np.array([(number >> (32 * w)) & 0xFFFFFFFF for w in range((A + 31) // 32)], dtype=np.uint32)
        bits = [int(b) for b in format(number, f"0{A}b")]
        same(model.payload_from_words(words, A), bits, f"payload bits from words, A {A}")
        same(model.payload_to_words(bits), words, f"payload words from bits, A {A}")


def check_construction_grid():
    count = 0
    for _ in range(400):
        K = int(rng.integers(1, model.K_MAX + 1))
        E = int(rng.integers(K, model.E_MAX + 1))
        if rng.random() < 0.3:
            E = int(rng.integers(K, min(K + 40, model.E_MAX) + 1))
        reference = reference_construction(K, E)
        cons = model.cons(K, E)
        if not check(cons is not None, f"construction refused K {K} E {E}"):
            continue
        ok = (cons.n, cons.N, cons.mode_name()) == (reference["n"], reference["N"], reference["mode"])
        ok = ok and set(cons.rm_frozen_set().tolist()) == reference["frozen"]
        ok = ok and np.array_equal(cons.info_set(), reference["info"])
        check(ok, f"construction grid K {K} E {E}")
        count += 1
    # Equality cases of the n1 and mode rules need E a multiple of 16, which
    # random pairs rarely hit, so every such E is paired with every K here.
    edges = 0
    edge_lengths = {16 * j for j in range(1, model.E_MAX // 16 + 1)}
    for m in range(5, 12):
        edge_lengths |= {9 * 2 ** (m - 4) - 1, 9 * 2 ** (m - 4), 9 * 2 ** (m - 4) + 1, 2 ** m - 1, 2 ** m + 1}
    for E in sorted(e for e in edge_lengths if 1 <= e <= model.E_MAX):
        for K in range(1, min(model.K_MAX, E) + 1):
            reference = reference_construction_size(K, E)
            cons = model.cons(K, E)
            if cons is None or (cons.n, cons.mode_name()) != reference:
                check(False, f"construction edge K {K} E {E}: got "
                      f"{None if cons is None else (cons.n, cons.mode_name())}, expected {reference}")
            edges += 1
            if 16 * K in (7 * E, 9 * E):
                full = reference_construction(K, E)
                check(np.array_equal(cons.info_set(), full["info"]), f"construction edge K {K} E {E}: information set")
    check(edges > 0, "no construction edge cases")
    lengths = sorted({model.cons(K, E).N for K, E in ((1, 32), (20, 40), (36, 40), (36, 100), (40, 200), (164, 1728))})
    check(lengths == [32, 64, 128, 256, 512], f"construction reaches every N, got {lengths}")
    return count, edges


# NOISE SOURCE REFERENCE

def reference_xoshiro(state):
    def rotl(value, amount):
        return ((value << amount) | (value >> (32 - amount))) & MASK32

    s0, s1, s2, s3 = state
    out = (rotl((s0 + s3) & MASK32, 7) + s0) & MASK32
    t = (s1 << 9) & MASK32
    s2 ^= s0
    s3 ^= s1
    s1 ^= s2
    s0 ^= s3
    s2 ^= t
    s3 = rotl(s3, 11)
    return out, [s0, s1, s2, s3]


def reference_chan_tables():
    def rnd(value):
        return math.floor(value + 0.5)

    ln_base = [rnd(2 ** 24 * 2 * math.log1p(i / 256)) for i in range(257)]
    sqrt_base = [rnd(2 ** 15 * math.sqrt(j / 64)) for j in range(64, 256)] + [65536]
    sin_base = [rnd(2 ** 15 * math.sin(math.pi * i / 512)) for i in range(256)] + [32768]
    shifts = []
    mants = []
    for w in range(101):
        sigma = 8192 * 10 ** (-(w - 20) / 20)
        shift = next(st for st in range(0, 40) if 32768 <= sigma * 2.0 ** (st - 13) < 65536)
        shifts.append(shift)
        mants.append(rnd(sigma * 2.0 ** (shift - 13)))
    return {
        "ln_base": ln_base[:256],
        "ln_slope": [ln_base[i + 1] - ln_base[i] for i in range(256)],
        "ln_exp": [rnd(2 ** 24 * 2 * (z + 1) * math.log(2)) for z in range(33)],
        "sqrt_base": sqrt_base[:192],
        "sqrt_slope": [sqrt_base[k + 1] - sqrt_base[k] for k in range(192)],
        "sin_base": sin_base[:256],
        "sin_slope": [sin_base[i + 1] - sin_base[i] for i in range(256)],
        "sigma_mant": mants,
        "sigma_shift": shifts,
        "sigma_fine": [rnd(2 ** 15 * 10 ** (-h / 2000)) for h in range(100)],
    }


CHAN_ROM = reference_chan_tables()


def lzc(value, width):
    return width - value.bit_length()


def reference_radius(a):
    v = 2 * a + 1
    z = lzc(v, 33)
    f = (v << z) % 2 ** 32
    i = f >> 24
    t = (f >> 8) % 2 ** 16
    e = CHAN_ROM["ln_exp"][z] - CHAN_ROM["ln_base"][i] - ((CHAN_ROM["ln_slope"][i] * t) >> 16)
    assert 1 <= e < 2 ** 30
    q = lzc(e, 30) >> 1
    m = e << (2 * q)
    j = m >> 22
    tq = (m >> 6) % 2 ** 16
    s = CHAN_ROM["sqrt_base"][j - 64] + ((CHAN_ROM["sqrt_slope"][j - 64] * tq) >> 16)
    return s >> q


def reference_sinq(p):
    i = p >> 22
    return CHAN_ROM["sin_base"][i] + ((CHAN_ROM["sin_slope"][i] * (2 * ((p >> 7) % 2 ** 15) + 1)) >> 16)


def reference_normal(a, b):
    r = reference_radius(a)
    quadrant = b >> 30
    p = b % 2 ** 30
    sine = reference_sinq(p)
    cosine = reference_sinq(p ^ (2 ** 30 - 1))
    table = {0: (cosine, 1, sine, 1), 1: (sine, -1, cosine, 1), 2: (cosine, -1, sine, -1), 3: (sine, 1, cosine, -1)}
    mag_i, sign_i, mag_q, sign_q = table[quadrant]
    return sign_i * ((r * mag_i + 2 ** 14) >> 15), sign_q * ((r * mag_q + 2 ** 14) >> 15)


def reference_sigma(snr):
    x = min(max(snr, -2000), 8000) + 2000
    w = x // 100
    h = x - 100 * w
    return (CHAN_ROM["sigma_mant"][w] * CHAN_ROM["sigma_fine"][h]) >> 15, CHAN_ROM["sigma_shift"][w]


def reference_noise(g, mant, shift):
    n = (abs(g) * mant + 2 ** (shift - 1)) >> shift
    return n if g >= 0 else -n


def reference_job(states, clean, snr):
    # Unsaturated components v of a job, advancing the generator states in place
    mant, shift = reference_sigma(snr)
    v = []
    for k in range(0, len(clean), 2):
        a, states[0] = reference_xoshiro(states[0])
        b, states[1] = reference_xoshiro(states[1])
        g_pair = reference_normal(a, b)
        v += [int(clean[k + part]) + reference_noise(g_pair[part], mant, shift) for part in (0, 1)]
    return np.array(v, dtype=int)


def saturate(v):
    return np.clip(v, -32768, 32767)


# NOISE SOURCE CHECKS

def check_noise_source():
    # generators
    seeds = CHAN_SEEDS
    chan = model.chan_new()
    check(list(chan.a) == seeds[0] and list(chan.b) == seeds[1], "generator reset state")
    for label, seed in zip("AB", seeds):
        state = list(seed)
        model_state = list(seed)
        outputs = []
        expected = []
        for _ in range(1000):
            out, model_state = model.chan_xoshiro(model_state)
            outputs.append(out)
            value, state = reference_xoshiro(state)
            expected.append(value)
        same(outputs, expected, f"xoshiro128++ generator {label}, 1000 steps")

    # tables
    tables = model.chan_tables()
    for name, values in CHAN_ROM.items():
        same(tables[name], values, f"noise table {name}")
    for name, width in (("ln_slope", 17), ("sqrt_slope", 8), ("sin_slope", 8)):
        check(0 <= min(tables[name]) and max(tables[name]) < 2 ** width, f"noise table {name} fits {width} bits")
    check(min(tables["sigma_shift"]) == 12 and max(tables["sigma_shift"]) == 29, "sigma shift spans 12 to 29")

    # radius, angle, normal pair against the bit-level reference
    edges = [0, 1, 2, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFE, 0xFFFFFFFF] + [1 << k for k in range(32)]
    draws = [int(v) for v in rng.integers(0, 2 ** 32, 3000, dtype=np.uint64)]
    same([model.chan_radius(a) for a in edges + draws], [reference_radius(a) for a in edges + draws],
         "radius against the bit-level reference")
    angles = [0, 1, 2 ** 30 - 1, 2 ** 30, 2 ** 31 - 1, 2 ** 31, 3 * 2 ** 30, 2 ** 32 - 1] + draws
    same([model.chan_sinq(b % 2 ** 30) for b in angles], [reference_sinq(b % 2 ** 30) for b in angles],
         "quarter-wave sine against the bit-level reference")
    # Angles on the table segment boundaries of both the sine and the mirrored cosine
    segments = [quadrant << 30 | ((k << 22) + offset) % 2 ** 30
                for quadrant in range(4) for k in range(256) for offset in (0, -1)]
    pairs = list(zip(edges + draws, angles[: len(edges)] + draws[::-1]))
    pairs += [(int(rng.integers(0, 2 ** 20)), b) for b in segments]
    same([model.chan_normal(a, b) for a, b in pairs], [reference_normal(a, b) for a, b in pairs],
         "normal pair against the bit-level reference")

    # accuracy of the transform itself
    radius_error = max(abs(model.chan_radius(a) / 8192 - math.sqrt(-2 * math.log((2 * a + 1) / 2 ** 33)))
                       for a in draws)
    check(radius_error < 2e-3, f"radius error {radius_error:.2e} against sqrt(-2 ln u)")
    sine_error = max(abs(model.chan_sinq(b % 2 ** 30) / 32768 - math.sin(math.pi / 2 * ((b % 2 ** 30) + 0.5) / 2 ** 30))
                     for b in draws)
    check(sine_error < 1e-4, f"sine error {sine_error:.2e}")

    # noise amplitude over the whole SNR range
    snrs = list(range(-2100, 8101, 7)) + [-32768, -2001, -2000, 7999, 8000, 8001, 32767]
    same([model.chan_sigma(snr) for snr in snrs], [reference_sigma(snr) for snr in snrs], "sigma mantissa and shift")
    mantissas = [model.chan_sigma(snr)[0] for snr in range(-2000, 8001)]
    check(min(mantissas) == 29238 and max(mantissas) <= 65535, f"sigma mantissa spans {min(mantissas)} to {max(mantissas)}")
    check(max(model.chan_radius(a) for a in edges + draws) < 2 ** 16, "radius fits 16 bits")
    worst = max(abs(mant * 2.0 ** (13 - shift) / (8192 * 10 ** (-snr / 2000)) - 1)
                for snr in range(-2000, 8001, 10) for mant, shift in [model.chan_sigma(snr)])
    check(worst < 1e-3, f"sigma relative error {worst:.2e}")
    scaled = [(int(g), snr) for g in rng.integers(-60000, 60000, 300) for snr in (-2000, 0, 150, 2000, 8000)]
    same([model.chan_scale(g, *model.chan_sigma(snr)) for g, snr in scaled],
         [reference_noise(g, *reference_sigma(snr)) for g, snr in scaled], "noise scaling and rounding")

    # statistics of the standard normal pairs
    chan = model.chan_new()
    g = model.chan_normals(chan, 100000) / 8192.0
    check(chan.draws == 100000, "draw counter")
    check(abs(g.mean()) < 0.01 and abs(g.var() - 1) < 0.02, f"normal mean {g.mean():.4f} variance {g.var():.4f}")
    statistic, p_value = scipy.stats.normaltest(g)
    check(p_value > 1e-3, f"normality of 200000 components, p {p_value:.3g}")

    # noisy symbols, noise off, loopback
    for snr in (710, 1000, 2000):
        chan = model.chan_new()
        clean = np.tile([8192, -8192], 50000)
        noisy, wide = model.chan_job(chan, clean, snr)
        same(noisy, wide, f"no saturation at {snr / 100:.2f} dB")
        sigma = 8192 * 10 ** (-snr / 2000)
        ratio = np.var(noisy - clean) / sigma ** 2
        check(abs(ratio - 1) < 0.02, f"noise variance at {snr / 100:.2f} dB is {ratio:.4f} of programmed")
        check(chan.draws == 50000, f"one draw per symbol at {snr / 100:.2f} dB")

    chan = model.chan_new()
    clean = np.array([8192, -8192, -8192, 8192, 8192, 8192, -8192, -8192])
    noisy, wide = model.chan_job(chan, clean, -500)
    expected = reference_job([list(seed) for seed in seeds], clean, -500)
    same(wide, expected, "noisy components at -5 dB against the reference")
    same(noisy, saturate(expected), "noisy symbols at -5 dB against the reference")
    chan = model.chan_new()
    pairs = [model.chan_symbol(chan, clean[k:k + 2], -500) for k in range(0, clean.size, 2)]
    same(np.concatenate(pairs), saturate(expected), "single-symbol entry point at -5 dB")
    limits = [-(1 << 21), -32769, -32768, -1, 0, 32767, 32768, (1 << 21) - 1]
    same([model.chan_saturate(v) for v in limits], saturate(limits), "16-bit saturation of the symbol stream")
    chan = model.chan_new()
    noisy, wide = model.chan_job(chan, clean, 0, noise_off=True)
    same(noisy, clean, "noise off passes symbols")
    same(wide, clean, "noise off passes components to the quantizer")
    check(chan.draws == clean.size // 2, "noise off still draws")

    # noisy loopback through rate recovery into py3gpp's decoder
    chan = model.chan_new()
    for A, al in ((57, 16), (39, 8), (140, 8)):
        payload = rng.integers(0, 2, A)
        rnti = int(rng.integers(0, 1 << 16))
        dci = model.encode_dci(payload, rnti, 0x4E21, 301, al)
        cce = int(rng.integers(0, model.CCE_COUNT - al + 1))
        bank = np.zeros(model.BANK_LLRS, np.int8)
        _, wide = model.chan_job(chan, dci.bits("iq", dci.E), 1500)
        model.chan_loopback(wide, model.GAIN_RESET, cce, bank)
        same(bank[108 * cce:108 * cce + dci.E], reference_quantize(wide, model.GAIN_RESET),
             f"A {A} AL {al}: loopback LLRs at 15 dB")
        llr = model.rate_recover(bank, cce, al, A, dci.c_init, dci.cons)
        decoded = guarded(py3gpp.nrPolarDecode, llr.astype(float), dci.K, dci.E, 8, nmax=9, iil=True)
        same(decoded, dci.bits("c", dci.K), f"A {A} AL {al}: py3gpp decodes the 15 dB loopback")


def check_low_snr_loopback():
    # At -10 dB about a fifth of the components lie beyond 16 bits. With GAIN
    # near 4 2^16 / sigma the saturated stream would cap every LLR at 5, while
    # the quantizer must see the unsaturated sum.
    snr = -1000
    mant, shift = reference_sigma(snr)
    sigma = mant * 2.0 ** (13 - shift)
    gain = round(4 * 65536 / sigma)
    cap = int(reference_quantize(32767, gain))

    chan = model.chan_new()
    states = [list(seed) for seed in CHAN_SEEDS]
    bank = np.zeros(model.BANK_LLRS, np.int8)
    expected = np.zeros(model.BANK_LLRS, dtype=int)
    from_stream = np.zeros(model.BANK_LLRS, dtype=int)
    steps = []
    clipped = 0
    for cce in (0, 16, 32, 48):
        dci = model.encode_dci(rng.integers(0, 2, 39), 0x4E21, 0x4E21, 301, 16)
        clean = dci.bits("iq", dci.E)
        noisy, wide = model.chan_job(chan, clean, snr)
        reference = reference_job(states, clean, snr)
        same(wide, reference, f"CCE {cce}: noisy components at -10 dB against the reference")
        same(noisy, saturate(reference), f"CCE {cce}: symbol stream at -10 dB keeps the 16-bit saturation")
        clipped += int(np.count_nonzero(saturate(reference) != reference))

        model.chan_loopback(wide, gain, cce, bank)
        window = slice(108 * cce, 108 * cce + dci.E)
        expected[window] = reference_quantize(reference, gain)
        from_stream[window] = reference_quantize(saturate(reference), gain)
        steps.append(bank[window].astype(int) * (1 - 2 * dci.bits("f", dci.E)))

    same(bank, expected, f"loopback LLRs at -10 dB with GAIN {gain} from the unsaturated components")
    check(clipped > 0 and np.any(from_stream != expected),
          f"-10 dB case does not separate the rules ({clipped} components clipped)")
    check(int(np.abs(bank).max()) > cap, f"loopback LLRs stay within {cap}, the cap of the saturated stream")
    steps = np.concatenate(steps)
    mean = 8192 * gain / 65536
    rms = math.sqrt((sigma * gain / 65536) ** 2 + 1 / 12)
    check(abs(steps.mean() - mean) < 0.2, f"LLR mean {steps.mean():.3f} at -10 dB, expected {mean:.3f}")
    check(abs(steps.std() - rms) < 0.15, f"LLR noise {steps.std():.3f} steps rms at -10 dB, expected {rms:.3f}")


# PER-CASE CHECKS

def run_case(A, al, decoder, coverage):
    K = A + 24
    E = 108 * al
    payload = rng.integers(0, 2, A)
    rnti = int(rng.choice([0x0000, 0xFFFF, int(rng.integers(1, 0xFFFF))]))
    n_rnti, n_id = SCRAMBLING_IDS[int(rng.integers(0, len(SCRAMBLING_IDS)))]
    tag = f"A {A} AL {al}"
    dci = model.encode_dci(payload, rnti, n_rnti, n_id, al)
    if not check(dci is not None, f"{tag}: encode refused"):
        return
    cons = dci.cons
    N = cons.N
    covered = []

    # CRC attach and interleaving
    crc_reference = guarded(py3gpp.nrCRCEncode, np.concatenate([np.ones(24, dtype=int), payload]), "24C",
                            mask=rnti)[:, 0][24:]
    c = dci.bits("c", K)
    same(c, crc_reference, f"{tag}: CRC attach with RNTI {rnti:#06x}")
    pattern = py3gpp.helper.polar_precode_interleave(K)
    same(model.crc_il_pattern(K), pattern, f"{tag}: interleaver pattern")
    same(dci.bits("c_il", K), c[pattern], f"{tag}: CRC interleaving")
    same(model.crc_deinterleave(dci.bits("c_il", K)), c, f"{tag}: CRC deinterleaving")

    # syndrome
    check(model.syndrome(c, A) == rnti, f"{tag}: syndrome of the clean block is not the RNTI")
    for flips in (1, 2, 5):
        corrupted = c.copy()
        corrupted[rng.choice(K, flips, replace=False)] ^= 1
        value = model.syndrome(corrupted, A)
        check(value == reference_syndrome(corrupted, A), f"{tag}: syndrome after {flips} flips")
        if flips == 1:
            check(value != rnti, f"{tag}: single flip still hits the RNTI")

    # construction
    reference = reference_construction(K, E)
    check((cons.n, N, cons.mode_name()) == (reference["n"], reference["N"], reference["mode"]),
          f"{tag}: n {cons.n} mode {cons.mode_name()}, expected n {reference['n']} mode {reference['mode']}")
    check(set(cons.rm_frozen_set().tolist()) == reference["frozen"], f"{tag}: rate-matching frozen set")
    same(cons.info_set(), reference["info"], f"{tag}: information set against TS 38.212 construction")
    same(cons.info_map(), np.isin(np.arange(N), reference["info"]), f"{tag}: information bitmap")
    py3gpp_frozen, py3gpp_info = py3gpp.helper.generate_5g_ranking(K, N)
    py3gpp_agrees = reference["frozen"] <= set(int(q) for q in py3gpp_frozen)
    covered.append("construction: reference" + (" + py3gpp" if py3gpp_agrees else ""))
    if py3gpp_agrees:
        same(cons.info_set(), py3gpp_info, f"{tag}: information set against py3gpp")

    # polar encoding
    d = dci.bits("d", N)
    if py3gpp_agrees:
        same(d, guarded(py3gpp.nrPolarEncode, c, E, nmax=cons.n, iil=True), f"{tag}: polar encoding against py3gpp")
        covered.append("encode: py3gpp")
    else:
        same(d, reference_encode(c[pattern], reference["info"], N), f"{tag}: polar encoding against reference")
        covered.append("encode: reference")

    # rate matching
    e = dci.bits("e", E)
    if reference["mode"] == "REP":
        same(e, guarded(py3gpp.nrRateMatchPolar, d, K, E), f"{tag}: rate matching against py3gpp")
        covered.append("rate match: py3gpp")
    else:
        same(e, reference_rate_match(d, reference, E), f"{tag}: rate matching against reference")
        covered.append("rate match: reference")
    same(model.rate_match(d, cons), e, f"{tag}: rate matching entry point")
    if reference["mode"] == "SHORT":
        same(d[reference["J"][E:]], np.zeros(N - E), f"{tag}: shortened codeword bits are zero")

    # scrambling and QPSK
    check(dci.c_init == (n_rnti * 2 ** 16 + n_id) % 2 ** 31, f"{tag}: c_init")
    f = dci.bits("f", E)
    same(f, e ^ prbs(dci.c_init)[:E],
         f"{tag}: scrambling, n_RNTI {n_rnti:#06x} n_ID {n_id}")
    symbols = guarded(py3gpp.nrSymbolModulate, f, "QPSK") * math.sqrt(2) * 8192
    expected_iq = np.empty(E, dtype=int)
    expected_iq[0::2] = np.rint(symbols.real)
    expected_iq[1::2] = np.rint(symbols.imag)
    same(dci.bits("iq", E), expected_iq, f"{tag}: QPSK against py3gpp")

    # rate recovery on random bank contents
    cce = int(rng.integers(0, model.CCE_COUNT - al + 1))
    bank = rng.integers(-31, 32, model.BANK_LLRS)
    bank[rng.random(model.BANK_LLRS) < 0.05] = 0
    same(model.rate_recover(bank, cce, al, A, dci.c_init, cons),
         reference_rate_recover(bank, cce, E, dci.c_init, reference), f"{tag}: rate recovery on random LLRs")
    if reference["mode"] == "REP":
        # Channel LLRs cannot reach the clamp (4 x 31), so wide values are used here.
        wide = rng.integers(-127, 128, model.BANK_LLRS)
        same(model.rate_recover(wide, cce, al, A, dci.c_init, cons),
             reference_rate_recover(wide, cce, E, dci.c_init, reference), f"{tag}: repetition clamp")

    # clean channel
    channel = model.demap(dci.bits("iq", E), model.GAIN_RESET)
    same(channel, 31 * (1 - 2 * f), f"{tag}: clean symbols quantize to +-31")
    bank = rng.integers(-31, 32, model.BANK_LLRS)
    bank[108 * cce:108 * cce + E] = channel
    llr = model.rate_recover(bank, cce, al, A, dci.c_init, cons)
    same(llr, reference_rate_recover(bank, cce, E, dci.c_init, reference), f"{tag}: rate recovery, clean")
    known = llr != 0
    same((llr[known] < 0).astype(int), d[known], f"{tag}: recovered LLR signs give the codeword")

    if N == 512 and py3gpp_agrees:
        decoded = guarded(py3gpp.nrPolarDecode, llr.astype(float), K, E, 8, nmax=9, iil=True)
        same(decoded, c, f"{tag}: py3gpp decode of recovered LLRs")
        check(model.syndrome(decoded, A) == rnti, f"{tag}: py3gpp decode gives the RNTI")
        covered.append("decode: py3gpp")
    else:
        covered.append("decode: none (py3gpp decodes N 512 with its own information set only)")

    if decoder is not None:
        covered.append("decode: list decoder model")
        run_list_decoder(decoder, llr, cons, A, c, rnti, tag)

    coverage.append((A, al, K, E, N, reference["mode"], covered))


def run_list_decoder(decoder, llr, cons, A, c, rnti, tag):
    status, result = decoder(llr, cons, A)
    if not check(status > 0, f"{tag}: list decoder returned {status} live paths"):
        return
    hits = [(result.path[l].metric, l) for l in range(model.SCL_LIST)
            if not result.path[l].failed and result.path[l].syndrome == rnti]
    if not check(len(hits) > 0, f"{tag}: list decoder has no path that hits RNTI {rnti:#06x}"):
        return
    best = result.path[min(hits)[1]]
    same(list(best.bits[: A + 24]), c, f"{tag}: list decoder returns payload and CRC")
    check(model.syndrome(np.array(best.bits[: A + 24]), A) == best.syndrome, f"{tag}: list decoder syndrome")


def main():
    sizes, boundary = sweep_sizes()
    decoder = scl_decoder()

    check_gold()
    check_quantizer()
    check_bank_words()
    check_payload_words()
    grid, edges = check_construction_grid()
    check_noise_source()
    check_low_snr_loopback()

    coverage = []
    skipped = []
    for al in AGGREGATION_LEVELS:
        for A in sizes:
            if A + 24 > 108 * al:
                skipped.append((A, al))
                continue
            run_case(A, al, decoder, coverage)

    repetition = [case for case in coverage if case[5] == "REP" and case[3] > case[4]]
    check(len(repetition) > 0, "sweep holds no repetition case with E > N")
    check(len(boundary) > 0, "sweep holds no puncturing and shortening boundary")

    print(f"sizes A: {sizes}")
    print(f"puncturing and shortening boundary A: {boundary}")
    print(f"skipped (K > E): {', '.join(f'A {A} AL {al}' for A, al in skipped)}")
    print(f"construction: {grid} random (K, E) pairs and {edges} edge pairs against the TS 38.212 reference")
    print("coverage (reference = independent implementation in this test):")
    for A, al, K, E, N, mode, covered in coverage:
        print(f"  A {A:3d} AL {al:2d} K {K:3d} E {E:4d} N {N:3d} {mode:5s}  " + "; ".join(covered))
    by_source = {}
    for *_, covered in coverage:
        for item in covered:
            by_source[item] = by_source.get(item, 0) + 1
    for item in sorted(by_source):
        print(f"  {by_source[item]:3d} cases  {item}")
    if decoder is None:
        print("list decoder model: not run (dv/model/hps_m_scl.h with hps_m_scl_decode not present)")
    else:
        print("list decoder model: run on every case above")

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
