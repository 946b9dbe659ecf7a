#!/usr/bin/env python3
import sys

import numpy as np
from py3gpp.nrBCH import nrBCH
from py3gpp.nrBCHDecode import nrBCHDecode
from py3gpp.nrPBCHPRBS import nrPBCHPRBS
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

import model_lib
from test_model_scl import Counter, reference_decode

A = 32
K = 56
E = 864
N = 512
LLR_CLEAN = 31
FULL_MASK = {4: 0x0F, 8: 0xFF, 64: 0xFF}
CLEAN_JOBS = 100
ROUND_TRIP_JOBS = 60
HIGH_SNR_JOBS = 200
REFERENCE_JOBS = 6


# CHANNEL

def gold(cell, nu):
    return np.asarray(nrPBCHPRBS(cell, nu, E), dtype=int)


def clean_llrs(f):
    return np.where(np.asarray(f) == 1, -LLR_CLEAN, LLR_CLEAN)


def noisy_llrs(f, amplitude, sigma, rng):
    # 6-bit channel LLRs, positive for bit 0
    x = amplitude * (1 - 2 * np.asarray(f)) + rng.normal(0.0, sigma, E)
    return np.clip(np.round(x), -LLR_CLEAN, LLR_CLEAN).astype(int)


def random_job(rng, lmax):
    ssb = int(rng.integers(0, lmax))
    kssb = 0 if lmax == 64 else int(rng.integers(0, 2))
    return model_lib.bch_job(mib=int(rng.integers(0, 1 << 24)), sfn4=int(rng.integers(0, 16)),
                             hrf=int(rng.integers(0, 2)), ssb=ssb, kssb=kssb, lmax=lmax,
                             cell=int(rng.integers(0, 1008)))


def encoded(job):
    status, code = model_lib.encode_bch(job)
    if status != model_lib.BCH_VALID:
        raise ValueError(f"hps_m_encode_bch refused the job ({status})")
    return code


# READING OF THE DECODE RULES

def recover_reference(llr, cell, nu):
    # Descrambled from py3gpp's Gold bits, copies summed, then one saturation
    lam = np.where(gold(cell, nu) == 1, -np.asarray(llr), np.asarray(llr))
    return np.clip(nrRateRecoverPolar(lam.astype(float), K, N, False, False), -127, 127).astype(int)


def crc_constant():
    return model_lib.syndrome(np.zeros(K, dtype=int), A)


def reference_job(llr, cell, lmax, mask, missing, stop_pairs, info):
    """Per hypothesis (check, metric, word, failed, metrics, rows), then the job's winner"""
    constant = crc_constant()
    hypotheses = {}
    for nu in range(8):
        if not (mask >> nu) & 1:
            continue
        failed, metrics, rows = reference_decode(recover_reference(llr, cell, nu), info, A, stop_pairs,
                                                 constant=constant)
        candidates = [(metrics[l], l) for l in range(8)
                      if not failed[l] and model_lib.syndrome(rows[l], A) ^ constant == 0]
        best = min(candidates) if candidates else None
        word = 0
        if best is not None:
            for bit in rows[best[1]][:A]:
                word = (word << 1) | int(bit)
        hypotheses[nu] = (best is not None, best[0] if best else 0, word, failed, metrics, rows)
    passing = [(hypotheses[nu][1], nu) for nu in hypotheses if hypotheses[nu][0] and not missing]
    winner = min(passing)[1] if passing else None
    return hypotheses, winner, len(passing)


def bits_of(word):
    return [(word >> (31 - i)) & 1 for i in range(32)]


# CHECK HELPERS

def job_line(job):
    return f"mib 0x{job.mib:06x} sfn4 {job.sfn4} hrf {job.hrf} ssb {job.ssb} kssb {job.kssb} " \
           f"lmax {job.lmax} cell {job.cell}"


def decodes_right(result, code):
    return (result.passes == 1 and result.nu == code.nu and result.payload == code.payload
            and result.scrambled == code.scrambled)


def main():
    counter = Counter()
    try:
        fine, text = model_lib.bch_layout_matches()
        counter.check(fine, f"PBCH result structures match the model headers ({text})" if not fine
                      else "PBCH result structures match the model headers")
        if not fine:
            raise RuntimeError(text)
        stop = model_lib.stop_reset(8, K)
        construction = model_lib.cons(K, E)
    except (OSError, RuntimeError, AttributeError, ValueError) as error:
        counter.check(False, f"model library with the PBCH decode loads ({error})")
        print(f"{counter.passed} passed, {counter.failed} failed")
        return 1
    stop_pairs = tuple((int(stop.after[c]), int(stop.threshold[c])) for c in range(stop.count))
    print("metric stop of the reset table at AL 8, K 56: "
          + ", ".join(f"{threshold} after bit {after}" for after, threshold in stop_pairs))
    info = construction.info_map()
    rng = np.random.default_rng(38212)

    # CLEAN JOBS FROM PY3GPP AT L_MAX 8
    wrong = {"bit-exact": [], "float": [], "py3gpp": []}
    for _ in range(CLEAN_JOBS):
        job = random_job(rng, 8)
        job.kssb = 0  # py3gpp's nrBCH always sends zero for the last three bits
        nu = job.ssb & 7
        mib_bits = np.array(bits_of(job.mib << 8)[:24])
        codeword = np.asarray(nrBCH(mib_bits, job.sfn4, job.hrf, 8, 0, job.cell), dtype=int)
        f = codeword ^ gold(job.cell, nu)
        llr = clean_llrs(f)
        payload = job.mib << 8 | job.sfn4 << 4 | job.hrf << 3

        scrblk, crc, mib_out, sfn_out, hrf_out, last_out = nrBCHDecode(
            (1 - 2 * codeword).astype(float), 8, 8, job.cell)
        ours = (list(mib_out) + list(sfn_out) + [int(hrf_out)] + [0, 0, 0])
        if crc != 0 or ours != bits_of(payload) or last_out != 0:
            wrong["py3gpp"].append(job_line(job))
        scrambled = int("".join(str(int(b)) for b in scrblk), 2)

        status, result = model_lib.bch_decode(llr, job.cell, 8, 0xFF, stop=stop)
        if (status != 0 or result.passes != 1 or result.nu != nu or result.payload != payload
                or result.scrambled != scrambled or result.metric != 0
                or result.cycles != result.hypothesis[nu].result.cycles or result.cycles <= 0):
            wrong["bit-exact"].append(job_line(job))
        status, fresult = model_lib.fbch_decode(llr.astype(float), job.cell, 8, 0xFF)
        if (status != 0 or fresult.passes != 1 or fresult.nu != nu or fresult.payload != payload
                or fresult.scrambled != scrambled or fresult.metric != 0.0):
            wrong["float"].append(job_line(job))
    counter.check(not wrong["py3gpp"], f"py3gpp nrBCHDecode returns the MIB, SFN bits and half-frame bit of "
                                       f"{CLEAN_JOBS} clean L_max 8 jobs from nrBCH with the true nu descrambled"
                                       + (f" (wrong: {wrong['py3gpp'][:3]})" if wrong["py3gpp"] else ""))
    for name in ("bit-exact", "float"):
        counter.check(not wrong[name], f"{name} model: {CLEAN_JOBS} clean L_max 8 jobs from py3gpp nrBCH with the "
                                       f"full mask give the true nu, py3gpp's decoded bits and the payload"
                                       + (f" (wrong: {wrong[name][:3]})" if wrong[name] else ""))

    # ROUND TRIP THROUGH THE MODEL'S GENERATE SIDE, EVERY L_MAX
    wrong = []
    for index in range(ROUND_TRIP_JOBS):
        lmax = (4, 8, 64)[index % 3]
        job = random_job(rng, lmax)
        code = encoded(job)
        llr = clean_llrs(code.bits("f", E))
        mask = FULL_MASK[lmax]
        _, result = model_lib.bch_decode(llr, job.cell, lmax, mask, stop=stop)
        _, fresult = model_lib.fbch_decode(llr.astype(float), job.cell, lmax, mask)
        if not decodes_right(result, code) or not decodes_right(fresult, code):
            wrong.append(job_line(job))
    counter.check(not wrong, f"{ROUND_TRIP_JOBS} clean jobs of L_max 4, 8 and 64 (SSB index and k_SSB bits "
                             f"included) come back with their nu and payload in both models"
                             + (f" (wrong: {wrong[:3]})" if wrong else ""))

    # ALL HYPOTHESES AT HIGH SNR
    # The floating-point model has no metric stop, so a wrong hypothesis runs
    # to the end and passes the sixteen late CRC bits with a chance of about
    # 8 x 2^-16. Its extra passes are counted and bounded rather than excluded.
    wrong = {"bit-exact": [], "float": []}
    extra = {"bit-exact": [], "float": []}
    for _ in range(HIGH_SNR_JOBS):
        job = random_job(rng, 8)
        code = encoded(job)
        llr = noisy_llrs(code.bits("f", E), 8.0, 8.0, rng)
        _, result = model_lib.bch_decode(llr, job.cell, 8, 0xFF, stop=stop)
        _, fresult = model_lib.fbch_decode(llr.astype(float), job.cell, 8, 0xFF)
        for name, outcome in (("bit-exact", result), ("float", fresult)):
            if not decodes_right(outcome, code) or outcome.hypothesis[code.nu].passes != 1:
                wrong[name].append(job_line(job))
            others = [nu for nu in range(8) if nu != code.nu and outcome.hypothesis[nu].passes]
            if others or outcome.passed != 1 + len(others):
                extra[name].append(f"{job_line(job)}: nu {others} passed too")
    counter.check(not wrong["bit-exact"] and not extra["bit-exact"],
                  f"bit-exact model: in {HIGH_SNR_JOBS} jobs at LLR amplitude 8 and noise rms 8 with the full mask "
                  f"only the true nu passes, and it wins"
                  + (f" (wrong: {(wrong['bit-exact'] + extra['bit-exact'])[:3]})"
                     if wrong["bit-exact"] or extra["bit-exact"] else ""))
    counter.check(not wrong["float"], f"float model: in the same jobs the true nu passes and wins"
                                      + (f" (wrong: {wrong['float'][:3]})" if wrong["float"] else ""))
    print(f"float model jobs where a wrong hypothesis passed too: {len(extra['float'])} of {HIGH_SNR_JOBS}"
          + (f" ({'; '.join(extra['float'])})" if extra["float"] else ""))
    counter.check(len(extra["float"]) <= 3, f"float model: a wrong hypothesis passed beside the true one in "
                                            f"{len(extra['float'])} of {HIGH_SNR_JOBS} jobs, at most 3 (about 0.2 "
                                            f"expected from the sixteen late CRC bits)")

    # A SINGLE HYPOTHESIS
    wrong_pass = 0
    right_fail = 0
    decodes = 0
    for _ in range(20):
        job = random_job(rng, 8)
        code = encoded(job)
        llr = clean_llrs(code.bits("f", E))
        for nu in range(8):
            _, result = model_lib.bch_decode(llr, job.cell, 8, 1 << nu, stop=stop)
            _, fresult = model_lib.fbch_decode(llr.astype(float), job.cell, 8, 1 << nu)
            for outcome in (result, fresult):
                if nu == code.nu:
                    right_fail += not decodes_right(outcome, code) or outcome.passed != 1
                else:
                    wrong_pass += outcome.passes != 0 or outcome.passed != 0 or outcome.hypothesis[nu].check != 0
                decodes += 1
    counter.check(wrong_pass == 0, f"a one-hypothesis mask naming a wrong nu fails in both models "
                                   f"({wrong_pass} passed of {decodes * 7 // 8} clean decodes)")
    counter.check(right_fail == 0, f"a one-hypothesis mask naming the true nu passes in both models "
                                   f"({right_fail} wrong of {decodes // 8})")

    # ZERO LLRS, THE ALL-ZERO CODEWORD AND THE MISSING FLAG
    zero = np.zeros(E, dtype=int)
    cases = ((8, 0xFF, 0), (8, 0xF0, 4), (8, 0x28, 3), (4, 0x0C, 2), (64, 0x80, 7))
    for lmax, mask, lowest in cases:
        cell = int(rng.integers(0, 1008))
        made_up = model_lib.bch_unscramble(0, cell, lmax)
        count = bin(mask).count("1")
        _, result = model_lib.bch_decode(zero, cell, lmax, mask, stop=stop)
        _, fresult = model_lib.fbch_decode(zero.astype(float), cell, lmax, mask)
        fine = all(outcome.passes == 1 and outcome.passed == count and outcome.nu == lowest
                   and outcome.metric == 0 and outcome.scrambled == 0 and outcome.payload == made_up
                   for outcome in (result, fresult))
        counter.check(fine, f"zero LLRs, missing flag clear, L_max {lmax} mask 0x{mask:02x}: every hypothesis "
                            f"passes with the all-zero word at metric 0, nu {lowest} wins the tie and the report "
                            f"would carry the made-up payload 0x{made_up:08x}")
        _, result = model_lib.bch_decode(zero, cell, lmax, mask, missing=True, stop=stop)
        _, fresult = model_lib.fbch_decode(zero.astype(float), cell, lmax, mask, missing=True)
        fine = all(outcome.passes == 0 and outcome.passed == 0 and outcome.missing == 1 and outcome.nu == 0
                   and outcome.payload == 0 and outcome.metric == 0
                   and all(outcome.hypothesis[nu].check == ((mask >> nu) & 1) and outcome.hypothesis[nu].passes == 0
                           for nu in range(8))
                   for outcome in (result, fresult))
        counter.check(fine, f"zero LLRs, missing flag set, L_max {lmax} mask 0x{mask:02x}: every hypothesis "
                            f"still checks but none passes, and the job fails with the flag")
    job = random_job(rng, 8)
    code = encoded(job)
    llr = clean_llrs(code.bits("f", E))
    _, result = model_lib.bch_decode(llr, job.cell, 8, 0xFF, missing=True, stop=stop)
    _, fresult = model_lib.fbch_decode(llr.astype(float), job.cell, 8, 0xFF, missing=True)
    counter.check(all(outcome.passes == 0 and outcome.passed == 0 and outcome.hypothesis[code.nu].check == 1
                      for outcome in (result, fresult)),
                  "a clean job with the missing flag set fails although its true nu checks")

    # WINNER RULE ON CONSTRUCTED TIES
    # LLRs are kept only where the Gold bits of two hypotheses agree, so both
    # see the same recovered LLRs and the same decode. A few weak wrong signs
    # make the common metric nonzero.
    for low, high in ((1, 5), (0, 7), (2, 3)):
        job = random_job(rng, 8)
        job.ssb = low
        code = encoded(job)
        e = code.bits("e", E)
        c_low = gold(job.cell, low)
        agree = c_low == gold(job.cell, high)
        llr = np.where(agree, clean_llrs(e ^ c_low), 0)
        flips = rng.choice(np.flatnonzero(agree), 6, replace=False)
        llr[flips] = -np.sign(llr[flips]) * 2
        for name, decode, values in (("bit-exact", lambda *a: model_lib.bch_decode(*a, stop=stop), llr),
                                     ("float", model_lib.fbch_decode, llr.astype(float))):
            _, both = decode(values, job.cell, 8, (1 << low) | (1 << high))
            _, upper = decode(values, job.cell, 8, 1 << high)
            h_low, h_high = both.hypothesis[low], both.hypothesis[high]
            fine = (h_low.passes == 1 and h_high.passes == 1 and h_low.metric == h_high.metric
                    and h_low.metric > 0 and both.passed == 2 and both.nu == low and both.payload == code.payload
                    and upper.passes == 1 and upper.nu == high and upper.payload == code.payload)
            counter.check(fine, f"{name} model: nu {low} and {high} pass with the same metric "
                                f"{h_low.metric}, and nu {low} wins; with nu {high} alone it wins")

    # The positions where the two hypotheses differ carry weak LLRs that agree
    # with the higher nu, so the lower one passes with a larger metric.
    for low, high in ((0, 6), (3, 4)):
        job = random_job(rng, 8)
        job.ssb = high
        code = encoded(job)
        e = code.bits("e", E)
        c_high = gold(job.cell, high)
        agree = gold(job.cell, low) == c_high
        llr = np.where(agree, clean_llrs(e ^ c_high), np.sign(clean_llrs(e ^ c_high)))
        for name, decode, values in (("bit-exact", lambda *a: model_lib.bch_decode(*a, stop=stop), llr),
                                     ("float", model_lib.fbch_decode, llr.astype(float))):
            _, both = decode(values, job.cell, 8, (1 << low) | (1 << high))
            h_low, h_high = both.hypothesis[low], both.hypothesis[high]
            fine = (h_low.passes == 1 and h_high.passes == 1 and h_low.metric > h_high.metric
                    and both.passed == 2 and both.nu == high and both.metric == h_high.metric
                    and both.payload == code.payload)
            counter.check(fine, f"{name} model: nu {low} passes at metric {h_low.metric} and nu {high} at "
                                f"{h_high.metric}, and the higher nu wins on its smaller metric")

    # BIT FOR BIT AGAINST THE READING OF THE RULES
    differ = []
    winners = 0
    stopped = 0
    for index in range(REFERENCE_JOBS):
        job = random_job(rng, 8)
        code = encoded(job)
        amplitude = (4.0, 1.5, 0.0, 2.5, 4.0, 1.0)[index]
        llr = noisy_llrs(code.bits("f", E), amplitude, 4.0, rng)
        missing = index == 4
        mask = 0xFF if index % 2 == 0 else int(rng.integers(1, 256))
        hypotheses, winner, count = reference_job(llr, job.cell, 8, mask, missing, stop_pairs, info)
        _, result = model_lib.bch_decode(llr, job.cell, 8, mask, missing=missing, stop=stop)
        same = result.passed == count and result.passes == (winner is not None)
        for nu in range(8):
            hypothesis = result.hypothesis[nu]
            if nu not in hypotheses:
                same &= hypothesis.tried == 0 and hypothesis.passes == 0
                continue
            check, metric, word, failed, metrics, rows = hypotheses[nu]
            recovered = model_lib.bch_rate_recover(np.concatenate([llr, np.zeros(8192 - E, int)]), 0, job.cell,
                                                   nu, construction)
            same &= np.array_equal(recovered, recover_reference(llr, job.cell, nu))
            same &= hypothesis.tried == 1 and hypothesis.check == check and hypothesis.metric == metric
            same &= hypothesis.passes == (check and not missing) and (not check or hypothesis.scrambled == word)
            for l in range(8):
                path = hypothesis.result.path[l]
                same &= path.failed == failed[l]
                if not failed[l]:
                    same &= path.metric == metrics[l] and list(path.bits[:K]) == list(rows[l])
                    same &= path.syndrome == model_lib.syndrome(rows[l], A) ^ crc_constant()
        if winner is not None:
            same &= result.nu == winner and result.metric == hypotheses[winner][1]
            same &= result.cycles == result.hypothesis[winner].result.cycles
            same &= result.payload == model_lib.bch_unscramble(hypotheses[winner][2], job.cell, 8)
        winners += winner is not None
        stopped += sum(result.hypothesis[nu].result.leaves < N for nu in hypotheses)
        if not same:
            differ.append(f"job {index} ({job_line(job)}, mask 0x{mask:02x})")
        print(f"  reference job {index}: mask 0x{mask:02x}, missing {int(missing)}, passed {count}, "
              f"winner {winner}")
    counter.check(not differ, f"bit-exact model equals the reading of the rules on every hypothesis of "
                              f"{REFERENCE_JOBS} noisy jobs (rate recovery, paths, metrics, bits, syndromes, "
                              f"winner)" + (f" (differs: {differ})" if differ else ""))
    counter.check(winners > 0 and stopped > 0, f"the reference jobs include jobs with a winner ({winners}) and "
                                               f"hypotheses ended early ({stopped})")

    # INVALID JOBS
    invalid = ((1008, 8, 0xFF), (0, 16, 0xFF), (0, 8, 0), (0, 4, 0x10), (0, 8, 0x100))
    refused = 0
    for cell, lmax, mask in invalid:
        status, _ = model_lib.bch_decode(zero, cell, lmax, mask)
        fstatus, _ = model_lib.fbch_decode(zero.astype(float), cell, lmax, mask)
        refused += status == -1 and fstatus == -1
    counter.check(refused == len(invalid), f"both models refuse cell 1008, L_max 16, an empty mask, nu 4 with "
                                           f"L_max 4 and a mask bit above 7 ({refused} of {len(invalid)})")

    print(f"{counter.passed} passed, {counter.failed} failed")
    return 1 if counter.failed else 0


if __name__ == "__main__":
    sys.exit(main())
