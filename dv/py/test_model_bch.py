#!/usr/bin/env python3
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

    print(f"jobs against nrBCH and nrPBCH with the last three payload bits zero: {len(jobs)}")
    print(f"jobs with nonzero last bits against the TS 38.212 reference and their cleared twin: {len(last)}")
    print(f"clean-channel decodes in nrBCHDecode at L_max 8: {len(decoded)}")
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
