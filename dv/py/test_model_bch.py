#!/usr/bin/env python3
import ctypes
import functools
import pathlib
import sys

import numpy as np
import py3gpp
import py3gpp.helper
from py3gpp.nrRateMatchPolar import subblock_interleaving
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import model_lib as model  # noqa: E402

LMAX_VALUES = (4, 8, 64)
RANDOM_JOBS = 400
DECODED_JOBS = 12
SYMBOL_AMPLITUDE = 8192
rng = np.random.default_rng(0xB0C4)
passed = 0
failed = 0

# Cells are drawn from a pool, so that the Gold sequences, which py3gpp builds
# bit by bit in Python, can be cached.
CELLS = sorted({0, 1, 301, 1007} | {int(cell) for cell in rng.integers(0, 1008, 28)})
GOLD_LENGTH = 8 * 864 + 64


@functools.lru_cache(maxsize=None)
def cached_gold(c_init):
    sequence = GOLD(c_init, GOLD_LENGTH)
    sequence.setflags(write=False)
    return sequence


def gold_prefix(c_init, length):
    if length > GOLD_LENGTH:
        return GOLD(c_init, length)
    return np.array(cached_gold(c_init)[:length])


# nrBCH and nrPBCH reach the Gold generator through nrPBCHPRBS; the cached
# prefix is the same sequence.
GOLD = py3gpp.helper._calc_gold
sys.modules["py3gpp.nrPBCHPRBS"]._calc_gold = gold_prefix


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


def guarded(function, *arguments, **options):
    # Several py3gpp functions call exit() on inputs they do not cover, which
    # would end this test with status 0. Turn that into an error.
    try:
        return function(*arguments, **options)
    except SystemExit as stop:
        raise RuntimeError(f"{function.__name__} called exit({stop.code})") from None


def word_bits(word):
    return np.array([(word >> (31 - i)) & 1 for i in range(32)], dtype=int)


def bits_word(bits):
    word = 0
    for bit in bits:
        word = (word << 1) | int(bit)
    return word


def describe(job):
    return (f"mib 0x{job.mib:06x} sfn4 {job.sfn4} hrf {job.hrf} ssb {job.ssb} kssb {job.kssb} "
            f"lmax {job.lmax} cell {job.cell}")


# REFERENCE FROM TS 38.212 7.1.1 AND 7.1.2
# Only the parts py3gpp leaves out: the last three payload bits, and the
# payload and interleaved words on their own.

PATTERN = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
           9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31)


def reference_payload(job):
    mib = [(job.mib >> (23 - i)) & 1 for i in range(24)]
    sfn = [(job.sfn4 >> (3 - i)) & 1 for i in range(4)]
    if job.lmax == 64:
        last = [(job.ssb >> 5) & 1, (job.ssb >> 4) & 1, (job.ssb >> 3) & 1]
    else:
        last = [job.kssb, 0, 0]
    return np.array(mib + sfn + [job.hrf] + last, dtype=int)


def reference_interleave(a):
    interleaved = np.zeros(32, dtype=int)
    j_sfn, j_last, j_other = 0, 11, 14
    for i, bit in enumerate(a):
        if 1 <= i <= 6 or 24 <= i <= 27:
            interleaved[PATTERN[j_sfn]] = bit
            j_sfn += 1
        elif i == 28:
            interleaved[PATTERN[10]] = bit
        elif i >= 29:
            interleaved[PATTERN[j_last]] = bit
            j_last += 1
        else:
            interleaved[PATTERN[j_other]] = bit
            j_other += 1
    return interleaved


def reference_mask(interleaved, cell, lmax):
    M = 29 if lmax in (4, 8) else 26
    v = 2 * interleaved[PATTERN[7]] + interleaved[PATTERN[8]]
    c = gold_prefix(cell, v * M + M).astype(int)[v * M:]
    kept = {PATTERN[10], PATTERN[7], PATTERN[8]}
    if lmax == 64:
        kept |= {PATTERN[11], PATTERN[12], PATTERN[13]}
    mask = np.zeros(32, dtype=int)
    j = 0
    for position in range(32):
        if position not in kept:
            mask[position] = c[j]
            j += 1
    check(j == M, f"reference mask used {j} Gold bits, expected M = {M}")
    return mask, v


# JOBS

def random_job(lmax, clear_last):
    ssb = int(rng.integers(0, 8 if clear_last and lmax == 64 else lmax))
    kssb = 0 if clear_last or lmax == 64 else int(rng.integers(0, 2))
    return model.bch_job(mib=int(rng.integers(0, 1 << 24)), sfn4=int(rng.integers(0, 16)),
                         hrf=int(rng.integers(0, 2)), ssb=ssb, kssb=kssb, lmax=lmax,
                         cell=CELLS[int(rng.integers(0, len(CELLS)))])


def job_list():
    jobs = []
    # every v with both half-frame values, at every L_max, at the edge cells
    for lmax in LMAX_VALUES:
        for sfn4 in range(16):
            for hrf in (0, 1):
                cell = (0, 1007, 301)[(sfn4 + hrf) % 3]
                jobs.append(model.bch_job(mib=int(rng.integers(0, 1 << 24)), sfn4=sfn4, hrf=hrf,
                                          ssb=sfn4 % min(lmax, 8), lmax=lmax, cell=cell))
    for _ in range(RANDOM_JOBS):
        jobs.append(random_job(LMAX_VALUES[int(rng.integers(0, 3))], clear_last=True))
    return jobs


def last_bits_jobs():
    jobs = [model.bch_job(mib=0xFFFFFF, sfn4=15, hrf=1, ssb=63, lmax=64, cell=1007),
            model.bch_job(mib=0x1A2B3C, sfn4=10, hrf=1, ssb=3, kssb=1, lmax=4, cell=0),
            model.bch_job(mib=0x000001, sfn4=6, hrf=0, ssb=7, kssb=1, lmax=8, cell=1)]
    for _ in range(RANDOM_JOBS // 2):
        jobs.append(random_job(LMAX_VALUES[int(rng.integers(0, 3))], clear_last=False))
    return jobs


# CHECKS

def check_gold():
    for cell in (0, 1, 301, 1007, int(rng.integers(0, 1008))):
        reference = GOLD(cell, 8 * model.BCH_E).astype(int)
        same(gold_prefix(cell, 8 * model.BCH_E), reference, f"cached Gold sequence of cell {cell}")
        for start, length in ((0, 64), (29, 29), (87, 29), (78, 26), (864, 864), (7 * 864, 864), (6000, 912)):
            same(model.gold_at(cell, start, length), reference[start:start + length],
                 f"Gold sequence of cell {cell} from {start}")
        same(model.gold_at(cell, 0, 100), model.gold(cell, 100), f"Gold sequence of cell {cell} from 0 and the PDCCH one")


def check_nu():
    for lmax in LMAX_VALUES:
        for ssb in range(lmax):
            check(model.bch_nu(ssb, lmax) == ssb % (4 if lmax == 4 else 8), f"nu of SSB {ssb} at L_max {lmax}")


def check_rules():
    good = dict(mib=0x123456, sfn4=3, hrf=1, ssb=0, kssb=0, lmax=8, cell=0)
    cases = [
        (dict(), 0, model.BCH_VALID),
        (dict(cell=1007), 0, model.BCH_VALID),
        (dict(cell=1008), 0, model.BCH_BAD_CELL),
        (dict(lmax=16), 0, model.BCH_BAD_LMAX),
        (dict(lmax=3), 0, model.BCH_BAD_LMAX),
        (dict(lmax=4, ssb=3), 0, model.BCH_VALID),
        (dict(lmax=4, ssb=4), 0, model.BCH_BAD_SSB),
        (dict(lmax=8, ssb=8), 0, model.BCH_BAD_SSB),
        (dict(lmax=64, ssb=63), 0, model.BCH_VALID),
        (dict(lmax=64, ssb=64), 0, model.BCH_BAD_SSB),
        (dict(lmax=64, kssb=1), 0, model.BCH_BAD_KSSB),
        (dict(lmax=8, kssb=1), 0, model.BCH_VALID),
        (dict(), 1832, model.BCH_VALID),
        (dict(), 1833, model.BCH_BAD_W),
        (dict(cell=1008, lmax=16), 0, model.BCH_BAD_CELL),
    ]
    for change, W, expected in cases:
        fields = dict(good, **change)
        job = model.bch_job(**fields)
        check(model.bch_check(job, W) == expected, f"generate check of {describe(job)} W {W}: expected {expected}")

    decode = [
        (0, 8, 0xFF, 0, model.BCH_VALID), (1007, 64, 0x80, 1832, model.BCH_VALID),
        (1008, 8, 0xFF, 0, model.BCH_BAD_CELL), (0, 16, 0xFF, 0, model.BCH_BAD_LMAX),
        (0, 4, 0x0F, 0, model.BCH_VALID), (0, 4, 0x10, 0, model.BCH_BAD_MASK),
        (0, 8, 0x00, 0, model.BCH_BAD_MASK), (0, 8, 0x01, 1833, model.BCH_BAD_W),
    ]
    for cell, lmax, mask, W, expected in decode:
        check(model.bch_dec_check(cell, lmax, mask, W) == expected,
              f"decode check of cell {cell} lmax {lmax} mask 0x{mask:02x} W {W}: expected {expected}")


def check_words(job):
    """Payload, interleaving, mask and CRC words against the TS 38.212 reference."""
    payload = model.bch_payload(job)
    a = reference_payload(job)
    ok = same(word_bits(payload), a, f"payload of {describe(job)}")

    interleaved = model.bch_interleave(payload, job.lmax)
    reference = reference_interleave(a)
    ok &= same(word_bits(interleaved), reference, f"interleaving of {describe(job)}")
    ok &= check(model.bch_deinterleave(interleaved, job.lmax) == payload, f"deinterleaving of {describe(job)}")

    mask_bits, _ = reference_mask(reference, job.cell, job.lmax)
    mask = model.bch_mask(interleaved, job.cell, job.lmax)
    ok &= same(word_bits(mask), mask_bits, f"scrambling mask of {describe(job)}")
    ok &= check(model.bch_mask(interleaved ^ mask, job.cell, job.lmax) == mask,
                f"mask of the scrambled word of {describe(job)}")
    ok &= check(model.bch_unscramble(interleaved ^ mask, job.cell, job.lmax) == payload,
                f"unscrambling of {describe(job)}")

    crc = guarded(py3gpp.nrCRCEncode, word_bits(interleaved ^ mask), "24C")[:, 0].astype(int)
    ok &= same(word_bits(model.bch_crc(interleaved ^ mask))[8:], crc[32:], f"CRC24C of {describe(job)}")
    return ok


def check_code(job, code):
    """Every stage of the encoded job against py3gpp, and the whole against nrBCH."""
    tag = describe(job)
    scrambled = word_bits(code.scrambled)
    c = guarded(py3gpp.nrCRCEncode, scrambled, "24C")[:, 0].astype(int)
    ok = same(code.bits("c", model.BCH_K), c, f"payload and CRC of {tag}")
    order = np.asarray(py3gpp.helper.polar_precode_interleave(model.BCH_K), dtype=int)
    ok &= same(code.bits("c_il", model.BCH_K), c[order], f"CRC interleaving of {tag}")
    ok &= same(model.bch_cprime(job), c[order], f"c' of {tag}")

    d = guarded(py3gpp.nrPolarEncode, c, model.BCH_E, nmax=9, iil=True)
    ok &= same(code.bits("d", 512), d, f"polar codeword of {tag}")
    e = guarded(py3gpp.nrRateMatchPolar, d, model.BCH_K, model.BCH_E, ibil=False)
    ok &= same(code.bits("e", model.BCH_E), e, f"rate matching of {tag}")

    nu = model.bch_nu(job.ssb, job.lmax)
    ok &= check(code.nu == nu, f"nu of {tag}")
    f = e ^ guarded(py3gpp.nrPBCHPRBS, job.cell, nu, model.BCH_E).astype(int)
    ok &= same(code.bits("f", model.BCH_E), f, f"channel scrambling of {tag}")

    symbols = guarded(py3gpp.nrPBCH, job.cell, nu, e)
    iq = np.array(code.iq[: model.BCH_E], dtype=float) / (SYMBOL_AMPLITUDE * np.sqrt(2))
    ok &= check(np.allclose(iq[0::2], symbols.real) and np.allclose(iq[1::2], symbols.imag),
                f"QPSK symbols of {tag} against nrPBCH")
    return ok


def check_against_nrbch(job, code):
    mib = np.array([(job.mib >> (23 - i)) & 1 for i in range(24)], dtype=int)
    e = guarded(py3gpp.nrBCH, mib, job.sfn4, job.hrf, job.lmax, 0, job.cell).astype(int)
    return same(code.bits("e", model.BCH_E), e, f"coded bits of {describe(job)} against nrBCH")


def check_rate_recover(job, code):
    # clean LLRs of the job at a random W, with random LLRs around them
    W = int(rng.integers(0, 1833))
    bank = rng.integers(-32, 32, model.BANK_LLRS).astype(np.int8)
    amplitude = rng.integers(1, 32, model.BCH_E)
    bank[4 * W:4 * W + model.BCH_E] = np.where(code.bits("f", model.BCH_E) == 1, -amplitude, amplitude)
    construction = code.cons
    nu = code.nu
    for hypothesis in (nu, (nu + 1) % 8):
        llr = model.bch_rate_recover(bank, W, job.cell, hypothesis, construction)
        c = guarded(py3gpp.nrPBCHPRBS, job.cell, hypothesis, model.BCH_E).astype(int)
        window = bank[4 * W:4 * W + model.BCH_E].astype(int) * (1 - 2 * c)
        expected = np.clip(nrRateRecoverPolar(window, model.BCH_K, 512, False, False), -127, 127).astype(int)
        same(llr, expected, f"rate recovery of {describe(job)} at W {W} for nu {hypothesis}")
        if hypothesis == nu:
            same((llr < 0).astype(int), code.bits("d", 512), f"hard decisions of the clean LLRs of {describe(job)}")


def check_last_bits(job, code, base):
    """Nonzero last payload bits against the job with them cleared: unscrambled
    SSB index bits flip their own positions only, a scrambled k_SSB bit its
    own position through the same mask."""
    flipped = code.interleaved ^ base.interleaved
    expected = 0
    for k in range(3):
        expected |= int(reference_payload(job)[29 + k]) << (31 - PATTERN[11 + k])
    ok = check(flipped == expected, f"last bits of {describe(job)} land at G(11) to G(13)")
    ok &= check(code.mask == base.mask, f"mask of {describe(job)} equals that with the last bits cleared")
    ok &= check(code.scrambled ^ base.scrambled == expected, f"scrambled word of {describe(job)}")
    return ok


def check_decoded(job, code):
    # Clean-channel decode in py3gpp, which descrambles for L_max 8 only
    llr = 1.0 - 2.0 * code.bits("e", model.BCH_E)
    scrambled, crc, mib, sfn, hrf, _ = guarded(py3gpp.nrBCHDecode, llr, 8, job.lmax, job.cell)
    ok = check(int(np.asarray(crc).ravel()[0]) == 0, f"nrBCHDecode CRC of {describe(job)}")
    ok &= check(bits_word(np.asarray(scrambled, dtype=int)) == code.scrambled, f"nrBCHDecode bits of {describe(job)}")
    payload = model.bch_unscramble(code.scrambled, job.cell, job.lmax)
    ok &= check(payload == code.payload, f"model unscrambling of {describe(job)}")
    ok &= check(bits_word(mib) == job.mib and bits_word(sfn) == job.sfn4 and int(hrf) == job.hrf,
                f"nrBCHDecode MIB, SFN bits and half frame of {describe(job)}")
    return ok


# TOP MODEL
# The model's event functions are driven as the testbench drives them, with
# symbols and report beats built here from py3gpp and the report tables, so
# that a model that predicts them wrongly counts errors.

TOP_FUNCTIONS = {
    "hps_top_init": (None, [ctypes.c_int]),
    "hps_top_apb": (ctypes.c_int, [ctypes.c_longlong, ctypes.c_longlong, ctypes.c_int, ctypes.c_int,
                                   ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_int]),
    "hps_top_strobe": (None, [ctypes.c_longlong]),
    "hps_top_dispatch": (None, [ctypes.c_int, ctypes.c_int, ctypes.c_longlong]),
    "hps_top_unit_report": (None, [ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_longlong]),
    "hps_top_chan_beat": (None, [ctypes.c_int, ctypes.c_int, ctypes.c_longlong]),
    "hps_top_sym_beat": (ctypes.c_int, [ctypes.c_longlong, ctypes.c_int, ctypes.c_int, ctypes.c_int]),
    "hps_top_rpt_beat": (ctypes.c_int, [ctypes.c_longlong, ctypes.c_longlong, ctypes.c_int]),
    "hps_top_clear_range": (ctypes.c_int, [ctypes.c_int, ctypes.c_int]),
    "hps_top_report_text": (ctypes.c_char_p, []),
    "hps_top_errors": (ctypes.c_int, []),
    "hps_top_message": (ctypes.c_char_p, []),
    "hps_top_outstanding": (ctypes.c_int, []),
    "hps_top_cover_points": (ctypes.c_int, []),
    "hps_top_cover_name": (ctypes.c_char_p, [ctypes.c_int]),
    "hps_top_cover_count": (ctypes.c_longlong, [ctypes.c_int]),
    "hps_mon_bank_word": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, ctypes.c_int]),
    "hps_mon_bch": (ctypes.c_int, [ctypes.c_int]),
    "hps_mon_get": (ctypes.c_int, [ctypes.c_int]),
}
REG_SLOT_LOAD = 0x014
REG_ABORT = 0x020
REG_IRQ_STATUS = 0x008
REG_GEN_DESC = 0x100
REG_GEN_PUSH = 0x120
REG_SRCH_DESC = 0x140
REG_SRCH_PUSH = 0x170
IRQ_ADDR_ERROR = 0x10
LMAX_CODES = {4: 0, 8: 1, 64: 2}
STATUS_OK, STATUS_ABORTED, STATUS_INVALID = 0, 1, 4


class TopModel:
    def __init__(self):
        self.library = model.load()
        for name, (result, arguments) in TOP_FUNCTIONS.items():
            function = getattr(self.library, name)
            function.restype = result
            function.argtypes = arguments
        self.library.hps_top_init(1)
        self.cycle = 10
        self.gen_seq = 0
        self.slot = 100
        self.write(REG_SLOT_LOAD, 0x80000000 | self.slot)
        self.cycle += 10
        self.library.hps_top_strobe(self.cycle)
        self.cycle += 10

    def tick(self, cycles=1):
        self.cycle += cycles
        return self.cycle

    def write(self, addr, data, pslverr=0):
        end = self.tick(2)
        return self.library.hps_top_apb(end - 1, end, 1, addr, signed(data & 0xFFFFFFFF), 0xF, pslverr, 0)

    def read(self, addr, value):
        end = self.tick(2)
        return self.library.hps_top_apb(end - 1, end, 0, addr, 0, 0, 0, value)

    def errors(self):
        return self.library.hps_top_errors()

    def message(self):
        return (self.library.hps_top_message() or b"").decode()

    def cover(self):
        return {self.library.hps_top_cover_name(i).decode(): self.library.hps_top_cover_count(i)
                for i in range(self.library.hps_top_cover_points())}


def descriptor(job, W, loop, kind=1, snr=None, sym=1):
    words = [0] * 8
    words[0] = job.mib & 0xFFFFFF
    words[5] = (100 | (job.sfn4 & 15) << 16 | (job.hrf & 1) << 20 | (job.ssb & 63) << 21 | (job.kssb & 1) << 27
                | LMAX_CODES.get(job.lmax, 3) << 28)
    words[6] = (job.cell & 0x3FF) | (W & 0x7FF) << 19
    flags = (1 if snr is None else 0) | (loop & 1) << 1 | (sym & 1) << 2
    words[7] = ((snr or 0) & 0xFFFF) | flags << 16 | kind << 30
    return words


def signed(value):
    return value - (1 << 32) if value >= 1 << 31 else value


def top_push(top, words, pslverr=0):
    for index in (0, 5, 6, 7):
        top.write(REG_GEN_DESC + 4 * index, signed(words[index]))
    return top.write(REG_GEN_PUSH, 0, pslverr)


def top_report(top, seq, status, job, W, symbols):
    header = status | seq << 4 | top.slot << 12 | 1 << 61
    beat = symbols | (job.cell & 0x3FF) << 16 | LMAX_CODES.get(job.lmax, 3) << 26 | (job.ssb & 63) << 28 | W << 34
    top.library.hps_top_rpt_beat(top.tick(), header, 0)
    top.library.hps_top_rpt_beat(top.tick(), beat, 1)
    return top.library.hps_top_report_text().decode()


def top_run_job(top, job, W, loop, corrupt=None):
    """One PBCH generate job through the model with py3gpp's symbols."""
    seq = top.gen_seq
    top.gen_seq += 1
    errors = top.errors()
    top_push(top, descriptor(job, W, loop))
    top.library.hps_top_dispatch(0, seq, top.tick(5))
    nu = model.bch_nu(job.ssb, job.lmax)
    mib = np.array([(job.mib >> (23 - i)) & 1 for i in range(24)], dtype=int)
    if job.lmax == 64 and job.ssb >= 8 or job.kssb:
        e = model.encode_bch(job)[1].bits("e", model.BCH_E)
    else:
        e = guarded(py3gpp.nrBCH, mib, job.sfn4, job.hrf, job.lmax, 0, job.cell).astype(int)
    symbols = guarded(py3gpp.nrPBCH, job.cell, nu, e)
    check(top.library.hps_mon_bch(seq) == 0, f"hps_mon_bch of gen seq {seq}")
    for i, symbol in enumerate(symbols):
        top.library.hps_top_chan_beat(seq, i, top.tick())
        value_i = int(round(symbol.real * np.sqrt(2))) * SYMBOL_AMPLITUDE
        value_q = int(round(symbol.imag * np.sqrt(2))) * SYMBOL_AMPLITUDE
        if corrupt == i:
            value_q = -value_q
        tdata = (value_q & 0xFFFF) << 16 | (value_i & 0xFFFF)
        top.library.hps_top_sym_beat(top.tick(), signed(tdata), seq, int(i == len(symbols) - 1))
    top.library.hps_top_unit_report(0, seq, STATUS_OK, top.tick())
    text = top_report(top, seq, STATUS_OK, job, W, len(symbols))
    return top.errors() - errors, text, e, nu


def check_top_model():
    top = TopModel()
    jobs = [model.bch_job(mib=0x1A2B3C, sfn4=10, hrf=1, ssb=5, lmax=8, cell=301),
            model.bch_job(mib=0xFFFFFF, sfn4=6, hrf=0, ssb=63, lmax=64, cell=1007),
            model.bch_job(mib=0x000001, sfn4=3, hrf=1, ssb=2, kssb=1, lmax=4, cell=0)]
    for job, W in zip(jobs, (1024, 1832, 0)):
        errors, text, e, nu = top_run_job(top, job, W, loop=1)
        check(errors == 0, f"top model errors on PBCH job {describe(job)} W {W}: {top.message()}")
        expected = f"kind=pbch pci={job.cell} lmax={job.lmax} ssb={job.ssb} llr={W} symbols=432"
        check(expected in text, f"report text '{text}' lacks '{expected}'")
        # loopback LLRs of a clean job at the reset gain are +31 for a 0 and -31 for a 1
        f = e ^ guarded(py3gpp.nrPBCHPRBS, job.cell, nu, model.BCH_E).astype(int)
        words = [top.library.hps_mon_bank_word(0, word, top.slot) for word in range(W, W + 216)]
        llrs = np.array([[(word >> (6 * j)) & 0x3F for j in range(4)] for word in words]).ravel()
        llrs = np.where(llrs >= 32, llrs - 64, llrs)
        same(llrs, np.where(f == 1, -31, 31), f"loopback LLRs of {describe(job)} at W {W}")

    # a wrong symbol and a wrong report beat are seen
    job = model.bch_job(mib=0x00F00F, sfn4=1, hrf=0, ssb=1, lmax=8, cell=17)
    errors, _, _, _ = top_run_job(top, job, 500, loop=0, corrupt=100)
    check(errors > 0, "top model takes a PBCH symbol with a flipped Q")

    # INVALID at dispatch, no UE read, one rule each
    invalid = [(model.bch_job(cell=1008, lmax=8), 0), (model.bch_job(lmax=0), 0),
               (model.bch_job(lmax=4, ssb=4), 0), (model.bch_job(lmax=64, kssb=1), 0),
               (model.bch_job(lmax=8), 1833)]
    for job, W in invalid:
        seq = top.gen_seq
        top.gen_seq += 1
        errors = top.errors()
        top_push(top, descriptor(job, W, loop=1))
        top.library.hps_top_dispatch(0, seq, top.tick(5))
        top.library.hps_top_unit_report(0, seq, STATUS_INVALID, top.tick())
        top_report(top, seq, STATUS_INVALID, job, W, 0)
        check(top.errors() == errors, f"top model on INVALID PBCH job {describe(job)} W {W}: {top.message()}")

    # a job reported OK although INVALID is an error
    seq = top.gen_seq
    top.gen_seq += 1
    errors = top.errors()
    job = model.bch_job(cell=1008, lmax=8)
    top_push(top, descriptor(job, 0, loop=0, sym=0))
    top.library.hps_top_dispatch(0, seq, top.tick(5))
    top.library.hps_top_unit_report(0, seq, STATUS_OK, top.tick())
    top_report(top, seq, STATUS_OK, job, 0, 432)
    check(top.errors() > errors, "top model takes an OK report of a PBCH job with cell 1,008")

    # an aborted loopback job leaves its words to be cleared
    seq = top.gen_seq
    top.gen_seq += 1
    errors = top.errors()
    job = model.bch_job(mib=0x123456, sfn4=4, lmax=8, ssb=7, cell=5)
    top_push(top, descriptor(job, 600, loop=1))
    top.write(REG_ABORT, top.slot)
    top.library.hps_top_dispatch(0, seq, top.tick(5))
    top.library.hps_top_unit_report(0, seq, STATUS_ABORTED, top.tick())
    check(top.library.hps_top_clear_range(600, 815) == 1, "clear of the aborted PBCH job's words")
    top_report(top, seq, STATUS_ABORTED, job, 600, 0)
    check(top.errors() == errors, f"top model on an aborted PBCH loopback job: {top.message()}")

    # KIND 3 pushes are refused on both queues
    errors = top.errors()
    top_push(top, descriptor(model.bch_job(), 0, loop=0, kind=3), pslverr=1)
    top.write(REG_SRCH_DESC, 100 | 3 << 30)
    top.write(REG_SRCH_PUSH, 0, pslverr=1)
    check(top.errors() == errors, f"refused pushes: {top.message()}")
    top.read(REG_IRQ_STATUS, IRQ_ADDR_ERROR)
    check(top.errors() == errors, f"IRQ_STATUS after the refused pushes: {top.message()}")
    top.write(REG_SRCH_PUSH, 0, pslverr=0)
    check(top.errors() > errors, "top model takes a KIND 3 search push without pslverr")
    check(top.library.hps_top_outstanding() == 0, "jobs left without a report")

    cover = top.cover()
    for name in ("pbch_gen_ok", "pbch_gen_aborted", "pbch_gen_invalid", "pbch_lmax4", "pbch_lmax8",
                 "pbch_lmax64", "pbch_kssb", "pbch_ssb63", "pbch_cell0", "pbch_cell1007", "pbch_invalid_cell",
                 "pbch_invalid_lmax", "pbch_invalid_ssb", "pbch_invalid_kssb", "pbch_invalid_w",
                 "pbch_bank_end", "pbch_loop_aborted", "kind_reserved_refused"):
        check(cover.get(name, 0) > 0, f"cover point {name} not counted by the top model")


def drain(top):
    messages = []
    while True:
        message = top.message()
        if not message:
            return messages
        messages.append(message)


def check_missing_rule():
    """A UCI decode of words nothing wrote in the slot: MISSING0 set and PASS0
    clear is taken, MISSING0 clear is not."""
    A, E, W = 20, 64, 300
    for missing in (1, 0):
        top = TopModel()
        top.write(0x400, 1)
        top.write(0x01C, 101)
        top.library.hps_top_strobe(top.tick(10))
        top.write(REG_SRCH_DESC, 101 | 2 << 30)
        top.write(REG_SRCH_DESC + 4, A | E << 16)
        top.write(REG_SRCH_DESC + 8, W)
        top.write(REG_SRCH_PUSH, 0)
        top.library.hps_top_strobe(top.tick(10))
        top.library.hps_top_dispatch(1, 0, top.tick(5))
        top.library.hps_top_unit_report(1, 0, STATUS_OK, top.tick(50))
        header = 1 << 3 | 101 << 12 | 1 << 32 | 2 << 61
        beats = [header, A | E << 11 | W << 25 | missing << 39, 0, 0]
        for index, beat in enumerate(beats):
            top.library.hps_top_rpt_beat(top.tick(), beat, int(index == len(beats) - 1))
        text = top.library.hps_top_report_text().decode()
        messages = drain(top)
        flagged = [message for message in messages if "MISSING" in message]
        if missing:
            check(not flagged and "missing0=1" in text,
                  f"UCI decode of unwritten words with MISSING0 set: {flagged}, text '{text}'")
            check(top.cover().get("udec_missing", 0) == 1, "cover point udec_missing not counted")
        else:
            check(len(flagged) == 1, f"UCI decode of unwritten words with MISSING0 clear gave {flagged}")
        check(not [message for message in messages if "PASS0" in message],
              f"PASS0 of the decode of unwritten words: {messages}")


# COMMAND TEXT

HPS_CMD_END, HPS_CMD_ERROR, HPS_CMD_BGEN, HPS_CMD_BDEC = 0, -1, 16, 17


def script_commands(text, seed, refused=False):
    library = model.load()
    library.hps_cmd_open.argtypes = [ctypes.c_char_p, ctypes.c_int]
    library.hps_cmd_text.restype = ctypes.c_char_p
    library.hps_cmd_error.restype = ctypes.c_char_p
    library.hps_cmd_get.argtypes = [ctypes.c_char_p, ctypes.c_int]
    path = model.BUILD_DIR / f"bch_script.{seed}.txt"
    path.write_text(text)
    check(library.hps_cmd_open(str(path).encode(), seed) == 0, f"open of {path}")
    commands = []
    while True:
        kind = library.hps_cmd_next()
        if kind == HPS_CMD_END:
            break
        if kind == HPS_CMD_ERROR:
            check(refused, f"command error: {library.hps_cmd_error().decode()}")
            path.unlink()
            return None

        fields = {}
        if kind in (HPS_CMD_BGEN, HPS_CMD_BDEC):
            for key in ("slot", "pci", "lmax", "ssb", "llr", "mib", "sfn4", "hrf", "kssb", "loop", "sym"):
                fields[key] = library.hps_cmd_get(key.encode(), -1)
        commands.append((kind, library.hps_cmd_text().decode(), fields))
    path.unlink()
    check(not refused, f"'{text.strip()}' is not refused")
    return commands


def check_commands():
    examples = script_commands(
        "bgen slot=1200 pci=301 lmax=8 ssb=5 mib=0x1a2b3c sfn4=10 hrf=1 kssb=0 llr=1024 snr_db=1.50 loop=1 sym=0\n"
        "bdec slot=1200 pci=301 lmax=8 ssb=0xff llr=1024\n", 1)
    check([kind for kind, _, _ in examples] == [HPS_CMD_BGEN, HPS_CMD_BDEC], "the bgen and bdec examples parse")
    if len(examples) == 2:
        check(examples[0][2]["mib"] == 0x1A2B3C and examples[0][2]["sfn4"] == 10 and examples[1][2]["ssb"] == 0xFF,
              f"fields of the examples: {examples[0][2]} {examples[1][2]}")
    for bad in ("bgen slot=1 pci=1 lmax=8 ssb=0\n", "bdec slot=1 pci=1 lmax=8 ssb=1 llr=0 mib=1\n"):
        script_commands(bad, 1, refused=True)

    # random traffic: valid fields unless drawn bad, loopback ranges apart
    commands = script_commands("random slots=6 first=40 ues=2 gen=2 search=1 uci=1 pbch=4 pbch_bad=20 pbch_snr=30\n", 7)
    jobs = [fields for kind, _, fields in commands if kind == HPS_CMD_BGEN]
    check(len(jobs) == 24, f"{len(jobs)} bgen jobs in 6 slots of 4")
    bad = 0
    for fields in jobs:
        job = model.bch_job(mib=fields["mib"], sfn4=fields["sfn4"], hrf=fields["hrf"], ssb=fields["ssb"],
                            kssb=fields["kssb"], lmax=fields["lmax"], cell=fields["pci"])
        rule = model.bch_check(job, fields["llr"])
        bad += rule != model.BCH_VALID
        check(rule == model.BCH_VALID or not fields["loop"], f"bad random job with loopback: {fields}")
        check(0 <= fields["sfn4"] < 16 and 0 <= fields["mib"] < 1 << 24 and 0 <= fields["ssb"] < 64,
              f"random job fields in their widths: {fields}")
    check(0 < bad < len(jobs), f"{bad} of {len(jobs)} random jobs INVALID")
    for slot in {fields["slot"] for fields in jobs}:
        used = np.zeros(2048, dtype=int)
        for fields in jobs:
            if fields["slot"] == slot and fields["loop"]:
                used[fields["llr"]:fields["llr"] + 216] += 1
        check(used.max() <= 1, f"loopback PBCH jobs of slot {slot} overlap")


def main():
    check_gold()
    check_nu()
    check_rules()

    v_seen = {lmax: set() for lmax in LMAX_VALUES}
    nu_seen = {lmax: set() for lmax in LMAX_VALUES}
    cells = set()
    jobs = job_list()
    for index, job in enumerate(jobs):
        status, code = model.encode_bch(job)
        if not check(status == model.BCH_VALID, f"encode of {describe(job)} returned {status}"):
            continue
        check_words(job)
        check_code(job, code)
        check_against_nrbch(job, code)
        if index % 8 == 0:
            check_rate_recover(job, code)
        v_seen[job.lmax].add(2 * ((job.sfn4 >> 2) & 1) + ((job.sfn4 >> 1) & 1))
        nu_seen[job.lmax].add(code.nu)
        cells.add(job.cell)

    decoded = [job for job in jobs if job.lmax == 8][:DECODED_JOBS]
    for job in decoded:
        check_decoded(job, model.encode_bch(job)[1])

    last = last_bits_jobs()
    for job in last:
        status, code = model.encode_bch(job)
        if not check(status == model.BCH_VALID, f"encode of {describe(job)} returned {status}"):
            continue
        check_words(job)
        check_code(job, code)
        base_job = model.bch_job(mib=job.mib, sfn4=job.sfn4, hrf=job.hrf, ssb=job.ssb & 7, kssb=0,
                                 lmax=job.lmax, cell=job.cell)
        base_status, base = model.encode_bch(base_job)
        if check(base_status == model.BCH_VALID, f"encode of {describe(base_job)}"):
            check_against_nrbch(base_job, base)
            check_last_bits(job, code, base)

    for lmax in LMAX_VALUES:
        check(v_seen[lmax] == {0, 1, 2, 3}, f"L_max {lmax}: v seen {sorted(v_seen[lmax])}")
        check(nu_seen[lmax] == set(range(4 if lmax == 4 else 8)), f"L_max {lmax}: nu seen {sorted(nu_seen[lmax])}")
    check({0, 1007} <= cells, "cells 0 and 1,007 drawn")
    check_top_model()
    check_missing_rule()
    check_commands()

    print(f"jobs against nrBCH and nrPBCH with the last three payload bits zero: {len(jobs)}")
    print(f"jobs with nonzero last bits against the TS 38.212 reference and their cleared twin: {len(last)}")
    print(f"clean-channel decodes in nrBCHDecode at L_max 8: {len(decoded)}")
    print("top model: PBCH generate jobs, INVALID rules, an abort and refused pushes driven through its events")
    for lmax in LMAX_VALUES:
        print(f"  L_max {lmax:2d}: v {sorted(v_seen[lmax])}, nu {sorted(nu_seen[lmax])}")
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
