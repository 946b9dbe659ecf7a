#!/usr/bin/env python3
import ctypes
import sys

import numpy as np
from py3gpp import nrPolarDecode
from py3gpp.helper import generate_5g_ranking

import model_lib

RNTI = 0x4E21
N_RNTI = 0x4E21
N_ID = 301
CCE = 3
ALS = (1, 2, 4, 8, 16)
A_SWEEP = (12, 13, 20, 27, 31, 39, 40, 57, 64, 81, 100, 120, 140)
LIST = 8


# DECODER BINDINGS

class Path(ctypes.Structure):
    _fields_ = [
        ("failed", ctypes.c_uint8),
        ("metric", ctypes.c_uint16),
        ("syndrome", ctypes.c_uint32),
        ("bits", ctypes.c_uint8 * model_lib.K_MAX),
    ]


class Result(ctypes.Structure):
    _fields_ = [
        ("path", Path * LIST),
        ("leaves", ctypes.c_int),
        ("terminated", ctypes.c_int),
        ("saturations", ctypes.c_int),
    ]


def bind():
    library = model_lib.load()
    decode = library.hps_m_scl_decode
    decode.restype = ctypes.c_int
    decode.argtypes = [ctypes.POINTER(ctypes.c_int8), ctypes.POINTER(model_lib.Cons), ctypes.c_int,
                       ctypes.POINTER(Result)]
    best = library.hps_m_scl_best
    best.restype = ctypes.c_int
    best.argtypes = [ctypes.POINTER(Result), ctypes.c_uint16]
    return library


def scl_decode(library, llr, construction, A):
    llr = np.ascontiguousarray(np.concatenate([llr, np.zeros(model_lib.N_MAX - llr.size)]), dtype=np.int8)
    result = Result()
    live = library.hps_m_scl_decode(llr.ctypes.data_as(ctypes.POINTER(ctypes.c_int8)),
                                    ctypes.byref(construction), A, ctypes.byref(result))
    return live, result


# CASES

def boundary_sizes():
    # A values whose (K, E) sit on either side of 16K = 7E, and repetition cases
    sizes = set()
    for al in ALS:
        E = 108 * al
        for K in range(36, 165):
            if 16 * K <= 7 * E < 16 * (K + 1):
                sizes.update({K - 24, K + 1 - 24})
    return sorted(A for A in sizes if model_lib.A_MIN <= A <= model_lib.A_MAX)


def received(dci, al, noise, rng):
    # Clean symbols at the reset gain give +/-31. Noise is added to the LLRs.
    llr = model_lib.demap(np.array(dci.iq[: dci.E]), model_lib.GAIN_RESET)
    if noise:
        llr = np.clip(np.round(llr + rng.normal(0.0, noise, llr.size)), -31, 31).astype(int)
    bank = np.zeros(model_lib.BANK_LLRS, dtype=int)
    bank[108 * CCE: 108 * CCE + dci.E] = llr
    return model_lib.rate_recover(bank, CCE, al, dci.A, dci.c_init, dci.cons)


class Counter:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, text):
        print(("PASS " if condition else "FAIL ") + text)
        if condition:
            self.passed += 1
        else:
            self.failed += 1


def main():
    counter = Counter()
    try:
        library = bind()
    except (OSError, RuntimeError, AttributeError) as error:
        counter.check(False, f"model library with hps_m_scl_decode loads ({error})")
        print(f"{counter.passed} passed, {counter.failed} failed")
        return 1

    rng = np.random.default_rng(7)
    sizes = sorted(set(A_SWEEP) | set(boundary_sizes()))

    # payload and RNTI on clean frames
    for al in ALS:
        wrong = []
        cases = 0
        for A in sizes:
            if A + 24 > 108 * al:
                continue
            payload = rng.integers(0, 2, A)
            dci = model_lib.encode_dci(payload, RNTI, N_RNTI, N_ID, al)
            llr = received(dci, al, 0.0, rng)
            live, result = scl_decode(library, llr, dci.cons, A)
            best = library.hps_m_scl_best(ctypes.byref(result), RNTI)
            other = library.hps_m_scl_best(ctypes.byref(result), RNTI ^ 0x0101)
            path = result.path[best] if best >= 0 else None
            good = (
                live > 0
                and path is not None
                and list(path.bits[:A]) == list(payload)
                and list(path.bits[: A + 24]) == list(dci.c[: A + 24])
                and path.syndrome == RNTI
                and path.metric == 0
                and result.leaves == dci.cons.N
                and other != best
            )
            cases += 1
            if not good:
                wrong.append(A)
        counter.check(not wrong, f"AL {al:2d}: payload and RNTI back from {cases} clean frames"
                                 + (f" (wrong for A = {wrong})" if wrong else ""))

    # py3gpp where its N = 512 and information set equal ours
    covered = []
    skipped = []
    for al in ALS:
        for A in A_SWEEP:
            K = A + 24
            if K > 108 * al:
                continue
            construction = model_lib.cons(K, 108 * al)
            _, info_pos = generate_5g_ranking(K, 512)
            if construction.N != 512 or not np.array_equal(construction.info_set(), np.sort(info_pos)):
                skipped.append((A, al))
                continue
            disagree = 0
            for noise in (0.0, 0.0, 6.0, 9.0):
                payload = rng.integers(0, 2, A)
                dci = model_lib.encode_dci(payload, RNTI, N_RNTI, N_ID, al)
                llr = received(dci, al, noise, rng)
                reference = nrPolarDecode(llr.astype(float), K, 108 * al, LIST, nmax=9, iil=True)
                _, result = scl_decode(library, llr, construction, A)
                best = library.hps_m_scl_best(ctypes.byref(result), RNTI)
                truth = np.array(dci.c[:K])
                ours = np.array(result.path[best].bits[:K]) if best >= 0 else None
                # py3gpp decodes by plain SC, so a noisy frame counts only where SC got it right
                if noise == 0.0 or np.array_equal(reference, truth):
                    if ours is None or not np.array_equal(ours, reference):
                        disagree += 1
            covered.append((A, al))
            counter.check(disagree == 0, f"A {A:3d} AL {al:2d}: agrees with py3gpp nrPolarDecode")
    print("py3gpp comparison covered (A, AL): " + ", ".join(f"({A}, {al})" for A, al in covered))
    print("not covered, N or information set differ from py3gpp's: "
          + ", ".join(f"({A}, {al})" for A, al in skipped))
    counter.check(len(covered) > 0, f"py3gpp comparison ran on {len(covered)} cases")

    print(f"{counter.passed} passed, {counter.failed} failed")
    return 1 if counter.failed else 0


if __name__ == "__main__":
    sys.exit(main())
