#!/usr/bin/env python3
import ctypes
import pathlib
import sys

import numpy as np
import py3gpp

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import bch_spec as spec  # noqa: E402
import model_lib as model  # noqa: E402

BCH_FUNCTIONS = ("hps_m_bch_payload", "hps_m_bch_interleave", "hps_m_bch_deinterleave", "hps_m_bch_mask",
                 "hps_m_bch_cprime", "hps_m_bch_nu")
LMAX_CODES = {4: 0, 8: 1, 64: 2}
RANDOM_JOBS = 120

rng = np.random.default_rng(0xB0C4)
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
        return check(False, f"{message}: length {actual.size}, expected {expected.size}")
    wrong = np.flatnonzero(actual != expected)
    detail = "" if wrong.size == 0 else f": {wrong.size} differ, first at {wrong[0]} ({actual[wrong[0]]} vs {expected[wrong[0]]})"
    return check(wrong.size == 0, message + detail)


def same_word(actual, expected, message):
    return check(actual == expected, f"{message}: 0x{actual:08x}, expected 0x{expected:08x}")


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


# C MODEL BINDING
# Only the PBCH functions of the model's header are bound here, with the job
# structure of that header; the rest of the chain uses the PDCCH functions
# that model_lib binds already.

class BchJob(ctypes.Structure):
    _fields_ = [
        ("mib", ctypes.c_uint32),
        ("sfn4", ctypes.c_int),
        ("hrf", ctypes.c_int),
        ("ssb", ctypes.c_int),
        ("kssb", ctypes.c_int),
        ("lmax", ctypes.c_int),
        ("cell", ctypes.c_int),
    ]


_U8P = ctypes.POINTER(ctypes.c_uint8)
_JOBP = ctypes.POINTER(BchJob)
_PROTOTYPES = {
    "hps_m_bch_payload": (ctypes.c_uint32, [_JOBP]),
    "hps_m_bch_interleave": (ctypes.c_uint32, [ctypes.c_uint32, ctypes.c_int]),
    "hps_m_bch_deinterleave": (ctypes.c_uint32, [ctypes.c_uint32, ctypes.c_int]),
    "hps_m_bch_mask": (ctypes.c_uint32, [ctypes.c_uint32, ctypes.c_int, ctypes.c_int]),
    "hps_m_bch_cprime": (None, [_JOBP, _U8P]),
    "hps_m_bch_nu": (ctypes.c_int, [ctypes.c_int, ctypes.c_int]),
}
library = None


def c_model_ready():
    global library
    missing = [name for name in BCH_FUNCTIONS if not model.has_symbol(name)]
    if missing:
        raise RuntimeError("C model lacks " + ", ".join(missing))
    library = model.load()
    for name, (result, arguments) in _PROTOTYPES.items():
        function = getattr(library, name)
        function.restype = result
        function.argtypes = arguments


def c_payload(job):
    return int(library.hps_m_bch_payload(ctypes.byref(job)))


def c_interleave(word, lmax):
    return int(library.hps_m_bch_interleave(word, lmax))


def c_deinterleave(word, lmax):
    return int(library.hps_m_bch_deinterleave(word, lmax))


def c_mask(word, cell, lmax):
    return int(library.hps_m_bch_mask(word, cell, lmax))


def c_cprime(job):
    cprime = np.zeros(spec.K, np.uint8)
    library.hps_m_bch_cprime(ctypes.byref(job), cprime.ctypes.data_as(_U8P))
    return cprime.astype(int)


def c_nu(ssb, lmax):
    return int(library.hps_m_bch_nu(ssb, lmax))


def c_coded_bits(cprime, cell, nu):
    # encoding and rate matching of a PDCCH candidate of K 56 at E 864, then
    # the Gold sequence from c(864 nu)
    construction = model.cons(spec.K, spec.E)
    if construction is None:
        raise RuntimeError(f"hps_m_cons refused K {spec.K} E {spec.E}")
    d = model.polar_encode(cprime, construction)
    e = model.rate_match(d, construction)
    c = model.gold(cell, spec.E * (nu + 1))[spec.E * nu:]
    return construction, d, e, e ^ c


# ONE JOB AGAINST THE MODEL

def job(tag, mib=0, sfn4=0, hrf=0, ssb=0, kssb=0, lmax=8, cell=0):
    reference = spec.encode(mib, sfn4, hrf, ssb, kssb, lmax, cell)
    c_job = BchJob(mib, sfn4, hrf, ssb, kssb, lmax, cell)
    tag = f"{tag} (mib 0x{mib:06x} sfn4 {sfn4} hrf {hrf} ssb {ssb} kssb {kssb} lmax {lmax} cell {cell})"

    payload = c_payload(c_job)
    interleaved = c_interleave(payload, lmax)
    mask = c_mask(interleaved, cell, lmax)
    same_word(payload, spec.word_from_bits(reference["payload"]), f"{tag}: payload")
    same_word(interleaved, spec.word_from_bits(reference["interleaved"]), f"{tag}: interleaved payload")
    same_word(mask, spec.word_from_bits(reference["mask"]), f"{tag}: scrambling mask")
    same_word(interleaved ^ mask, spec.word_from_bits(reference["scrambled"]), f"{tag}: scrambled payload")
    same_word(c_deinterleave(interleaved, lmax), payload, f"{tag}: de-interleaved payload")

    # the mask reads v from unscrambled positions, so the scrambled word gives it too
    same_word(c_mask(interleaved ^ mask, cell, lmax), mask, f"{tag}: mask from the scrambled payload")

    nu = c_nu(ssb, lmax)
    check(nu == reference["nu"], f"{tag}: nu {nu}, expected {reference['nu']}")
    cprime = c_cprime(c_job)
    same(cprime, reference["c_prime"], f"{tag}: c' bits")
    _, d, e, b = c_coded_bits(cprime, cell, nu)
    same(d, reference["d"], f"{tag}: codeword")
    same(e, reference["e"], f"{tag}: rate-matched bits")
    same(b, reference["b"], f"{tag}: scrambled coded bits")
    return reference


def random_mib(sfn_msbs=None):
    mib = int(rng.integers(0, 1 << spec.MIB_BITS))
    if sfn_msbs is not None:
        mib = (mib & ~(0x3F << 17)) | (sfn_msbs << 17)
    return mib


def random_cell():
    return int(rng.integers(0, spec.CELL_MAX + 1))


# SPECIFICATION AGAINST PY3GPP
# nrBCH leaves the last three payload bits at zero and nrPBCH takes nu as v,
# so these cover the spec's chain where py3gpp has it.

def spec_against_py3gpp():
    for index in range(36):
        lmax = spec.LMAX_VALUES[index % 3]
        mib = random_mib(int(rng.integers(1, 64)))
        sfn4 = index % 16
        hrf = (index // 16) % 2
        ssb = int(rng.integers(0, min(lmax, 8)))
        cell = (0, spec.CELL_MAX, random_cell())[index % 3]
        reference = spec.encode(mib, sfn4, hrf, ssb, 0, lmax, cell)
        sfn = (((mib >> 17) & 0x3F) << 4) | sfn4
        tag = f"spec against nrBCH, mib 0x{mib:06x} SFN {sfn} hrf {hrf} lmax {lmax} cell {cell}"
        expected = guarded(py3gpp.nrBCH, spec.bits_from_word(mib, spec.MIB_BITS), sfn, hrf, lmax, 0, cell)
        same(reference["e"], expected, tag)
        symbols = guarded(py3gpp.nrPBCH, cell, reference["nu"], reference["e"]) * np.sqrt(2) * 8192
        same(reference["i"], np.rint(symbols.real), f"{tag}: nrPBCH I, nu {reference['nu']}")
        same(reference["q"], np.rint(symbols.imag), f"{tag}: nrPBCH Q, nu {reference['nu']}")

    for cell in (0, 1, 511, spec.CELL_MAX):
        same(spec.gold(cell, 4000), guarded(py3gpp.nrPRBS, cell, 4000), f"spec Gold sequence, c_init {cell}")
    for _ in range(8):
        bits = rng.integers(0, 2, spec.A)
        same(spec.crc24c(bits), guarded(py3gpp.nrCRCEncode, bits, "24C")[:, 0][-spec.CRC_LEN:],
             "spec CRC24C against nrCRCEncode")


def spec_self_consistency():
    for _ in range(16):
        bits = rng.integers(0, 2, spec.A)
        same(spec.deinterleave(spec.interleave(bits)), bits, "spec de-interleave of the interleaved payload")
    check(sorted(spec.payload_slots()) == list(range(spec.A)), "payload interleaving is a permutation")
    for lmax in spec.LMAX_VALUES:
        kept = len(spec.unscrambled_slots(lmax))
        check(spec.A - kept == spec.scrambling_period(lmax),
              f"L_max {lmax}: {spec.A - kept} scrambled bits, M {spec.scrambling_period(lmax)}")
    check(spec.code_size(spec.K, spec.E) == spec.N_MAX_LOG, "K 56 E 864 gives N 512")


# MODEL AGAINST SPECIFICATION

def information_set():
    construction = model.cons(spec.K, spec.E)
    check(construction is not None, "hps_m_cons takes K 56 E 864")
    if construction is not None:
        check(construction.N == 512 and construction.mode_name() == "REP",
              f"K 56 E 864: N {construction.N} {construction.mode_name()}, expected N 512 REP")
        same(construction.info_set(), spec.information_set(), "information set of K 56 E 864")


def every_nu():
    for ssb in range(4):
        job("L_max 4", mib=random_mib(), sfn4=int(rng.integers(0, 16)), hrf=ssb % 2, ssb=ssb,
            kssb=ssb // 2, lmax=4, cell=random_cell())
    for ssb in range(8):
        job("L_max 8", mib=random_mib(), sfn4=int(rng.integers(0, 16)), hrf=ssb % 2, ssb=ssb,
            kssb=(ssb >> 2) & 1, lmax=8, cell=random_cell())
    for ssb in range(64):
        job("L_max 64", mib=random_mib(), sfn4=int(rng.integers(0, 16)), hrf=ssb % 2, ssb=ssb, lmax=64,
            cell=random_cell())
    for lmax in spec.LMAX_VALUES:
        for ssb in range(lmax):
            check(c_nu(ssb, lmax) == spec.nu(ssb, lmax), f"hps_m_bch_nu({ssb}, {lmax})")


def every_v():
    for lmax in spec.LMAX_VALUES:
        for sfn4 in range(16):
            for hrf in (0, 1):
                ssb = int(rng.integers(0, lmax))
                kssb = int(rng.integers(0, 2)) if lmax != 64 else 0
                reference = job("every v", mib=random_mib(int(rng.integers(1, 64))), sfn4=sfn4, hrf=hrf, ssb=ssb,
                                kssb=kssb, lmax=lmax, cell=random_cell())
                v = ((sfn4 >> 2) & 1) * 2 + ((sfn4 >> 1) & 1)
                check(reference["v"] == v, f"spec v {reference['v']} for SFN4 {sfn4}, expected {v}")


def cells_and_mibs():
    for cell in (0, 1, spec.CELL_MAX, random_cell(), random_cell()):
        for lmax in spec.LMAX_VALUES:
            job("cell", mib=random_mib(), sfn4=int(rng.integers(0, 16)), hrf=int(rng.integers(0, 2)),
                ssb=lmax - 1, kssb=int(lmax != 64), lmax=lmax, cell=cell)
    for mib in (0, 0xFFFFFF, 0x7E0000, 0x01FFFF, 0x1A2B3C, 0x800000):
        for lmax in spec.LMAX_VALUES:
            job("MIB", mib=mib, sfn4=10, hrf=1, ssb=lmax // 2, lmax=lmax, cell=301)


def words_in_isolation():
    # the payload stages taken one at a time on arbitrary words
    for _ in range(64):
        lmax = spec.LMAX_VALUES[int(rng.integers(0, 3))]
        word = int(rng.integers(0, 1 << 32))
        cell = random_cell()
        bits = spec.bits_from_word(word)
        same_word(c_interleave(word, lmax), spec.word_from_bits(spec.interleave(bits)), f"interleave 0x{word:08x}")
        same_word(c_deinterleave(word, lmax), spec.word_from_bits(spec.deinterleave(bits)),
                  f"de-interleave 0x{word:08x}")
        same_word(c_mask(word, cell, lmax), spec.word_from_bits(spec.scrambling_mask(bits, cell, lmax)),
                  f"mask of 0x{word:08x}, cell {cell}, L_max {lmax}")


def random_jobs():
    for index in range(RANDOM_JOBS):
        lmax = spec.LMAX_VALUES[index % 3]
        job(f"random job {index}", mib=random_mib(), sfn4=int(rng.integers(0, 16)), hrf=int(rng.integers(0, 2)),
            ssb=int(rng.integers(0, lmax)), kssb=int(rng.integers(0, 2)) if lmax != 64 else 0, lmax=lmax,
            cell=random_cell())


# WHOLE-JOB FUNCTIONS OF THE MODEL
# The model's own job encoder and descriptor checks, through model_lib.

def whole_job_encoder():
    if not check(hasattr(model, "encode_bch") and hasattr(model, "bch_job"),
                 "model_lib binds no encode_bch and bch_job"):
        return
    for index in range(30):
        lmax = spec.LMAX_VALUES[index % 3]
        params = dict(mib=random_mib(), sfn4=int(rng.integers(0, 16)), hrf=int(rng.integers(0, 2)),
                      ssb=int(rng.integers(0, lmax)), kssb=int(rng.integers(0, 2)) if lmax != 64 else 0, lmax=lmax,
                      cell=random_cell())
        reference = spec.encode(**params)
        status, code = model.encode_bch(model.bch_job(**params))
        tag = f"hps_m_encode_bch {params}"
        if not check(status == 0, f"{tag}: status {status}"):
            continue
        check(code.nu == reference["nu"], f"{tag}: nu {code.nu}")
        same_word(code.payload, spec.word_from_bits(reference["payload"]), f"{tag}: payload")
        same_word(code.interleaved, spec.word_from_bits(reference["interleaved"]), f"{tag}: interleaved")
        same_word(code.mask, spec.word_from_bits(reference["mask"]), f"{tag}: mask")
        same_word(code.scrambled, spec.word_from_bits(reference["scrambled"]), f"{tag}: scrambled")
        same(code.bits("c", spec.K), reference["c"], f"{tag}: c")
        same(code.bits("c_il", spec.K), reference["c_prime"], f"{tag}: c'")
        same(code.bits("d", 512), reference["d"], f"{tag}: d")
        same(code.bits("e", spec.E), reference["e"], f"{tag}: e")
        same(code.bits("f", spec.E), reference["b"], f"{tag}: scrambled coded bits")
        iq = np.array(code.iq[:spec.E], dtype=int)
        same(iq[0::2], reference["i"], f"{tag}: I")
        same(iq[1::2], reference["q"], f"{tag}: Q")


def descriptor_checks():
    if not check(hasattr(model, "bch_check") and hasattr(model, "bch_dec_check"),
                 "model_lib binds no bch_check and bch_dec_check"):
        return
    cases = [(0, 8, 0, 0, 0), (1007, 64, 63, 0, 1832), (1008, 8, 0, 0, 0), (5, 4, 4, 0, 0), (5, 8, 8, 0, 0),
             (5, 64, 64, 0, 0), (5, 64, 3, 1, 0), (5, 8, 3, 1, 0), (5, 4, 3, 1, 1832), (5, 8, 0, 0, 1833),
             (5, 16, 0, 0, 0), (1023, 64, 63, 1, 2047)]
    for cell, lmax, ssb, kssb, W in cases:
        broken = spec.invalid_rules(cell, lmax, ssb, kssb, W)
        status = model.bch_check(model.bch_job(0, 0, 0, ssb, kssb, lmax, cell), W)
        check((status != 0) == bool(broken),
              f"hps_m_bch_check cell {cell} lmax {lmax} ssb {ssb} kssb {kssb} W {W}: status {status}, spec {broken}")
    for cell, lmax, mask, W in [(0, 4, 0x0F, 0), (0, 4, 0x10, 0), (0, 8, 0xFF, 0), (0, 64, 0x80, 1832),
                                (0, 8, 0, 0), (1008, 8, 1, 0), (0, 8, 1, 1833), (0, 16, 1, 0)]:
        broken = spec.invalid_decode_rules(cell, lmax, mask, W)
        status = model.bch_dec_check(cell, lmax, mask, W)
        check((status != 0) == bool(broken),
              f"hps_m_bch_dec_check cell {cell} lmax {lmax} mask 0x{mask:02x} W {W}: status {status}, spec {broken}")


def main():
    section(spec_against_py3gpp)
    section(spec_self_consistency)
    if section(c_model_ready):
        for group in (information_set, every_nu, every_v, cells_and_mibs, words_in_isolation, random_jobs,
                      whole_job_encoder, descriptor_checks):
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
