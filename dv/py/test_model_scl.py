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

Path = model_lib.SclPath
Split = model_lib.SclSplit
Result = model_lib.SclResult


class Node(ctypes.Structure):
    _fields_ = [
        ("type", ctypes.c_uint8),
        ("stage", ctypes.c_uint8),
        ("first", ctypes.c_uint16),
    ]


class Stop(ctypes.Structure):
    _fields_ = [
        ("count", ctypes.c_int),
        ("after", ctypes.c_uint16 * 3),
        ("threshold", ctypes.c_uint16 * 3),
    ]


NODE_NAMES = {0: "rate0", 1: "bit", 2: "rate1", 3: "rep", 4: "spc"}
NODES_FAST = 7
# sizes each kind may take, as stages
NODE_STAGES = {"rate0": range(0, 9), "bit": range(0, 1), "rep": range(1, 6), "rate1": range(1, 6),
               "spc": range(2, 6)}


def bind():
    library = model_lib.load()
    decode = library.hps_m_scl_decode
    decode.restype = ctypes.c_int
    decode.argtypes = [ctypes.POINTER(ctypes.c_int8), ctypes.POINTER(model_lib.Cons), ctypes.c_int,
                       ctypes.POINTER(Result)]
    decode_stop = library.hps_m_scl_decode_stop
    decode_stop.restype = ctypes.c_int
    decode_stop.argtypes = [ctypes.POINTER(ctypes.c_int8), ctypes.POINTER(model_lib.Cons), ctypes.c_int,
                            ctypes.POINTER(Stop), ctypes.POINTER(Result)]
    classify = library.hps_m_scl_classify
    classify.restype = ctypes.c_int
    classify.argtypes = [ctypes.POINTER(model_lib.Cons), ctypes.c_uint, ctypes.POINTER(Node)]
    best = library.hps_m_scl_best
    best.restype = ctypes.c_int
    best.argtypes = [ctypes.POINTER(Result), ctypes.c_uint16]
    return library


def scl_decode(library, llr, construction, A, stop=()):
    llr = np.ascontiguousarray(np.concatenate([llr, np.zeros(model_lib.N_MAX - llr.size)]), dtype=np.int8)
    result = Result()
    pointer = llr.ctypes.data_as(ctypes.POINTER(ctypes.c_int8))
    if stop:
        points = Stop()
        points.count = len(stop)
        for c, (index, threshold) in enumerate(stop):
            points.after[c] = index
            points.threshold[c] = threshold
        live = library.hps_m_scl_decode_stop(pointer, ctypes.byref(construction), A, ctypes.byref(points),
                                             ctypes.byref(result))
    else:
        live = library.hps_m_scl_decode(pointer, ctypes.byref(construction), A, ctypes.byref(result))
    return live, result


def classify(library, construction):
    nodes = (Node * model_lib.N_MAX)()
    count = library.hps_m_scl_classify(ctypes.byref(construction), NODES_FAST, nodes)
    return [(NODE_NAMES[node.type], node.stage, node.first) for node in nodes[:count]]


# LIST DECODER READ FROM THE CODING CONVENTIONS

PM_MAX = 1023
FULL_MAX = 65535
LLR_MAX = 127
NODE_STAGE_MAX = 5


def transform(x):
    x = np.array(x, dtype=np.int64) & 1
    half = 1
    while half < x.size:
        x = x.reshape(-1, 2, half)
        x[:, 0, :] ^= x[:, 1, :]
        x = x.reshape(-1)
        half *= 2
    return x


def node_list(info, n):
    # At each leaf the largest subtree of a known kind that starts there
    nodes = []
    leaf = 0
    N = 1 << n
    while leaf < N:
        top = n if leaf == 0 else min(n, (leaf & -leaf).bit_length() - 1)
        for stage in range(top, -1, -1):
            size = 1 << stage
            block = info[leaf: leaf + size]
            ones = int(block.sum())
            kind = None
            if ones == 0:
                kind = "rate0"
            elif size == 1:
                kind = "bit"
            elif stage <= NODE_STAGE_MAX:
                if ones == size:
                    kind = "rate1"
                elif ones == 1 and block[-1]:
                    kind = "rep"
                elif stage >= 2 and ones == size - 1 and not block[0]:
                    kind = "spc"
            if kind:
                nodes.append((kind, stage, leaf))
                leaf += size
                break
    return nodes


def node_alpha(root, u, n, stage, first):
    # LLRs at the node from the root and the leaves decided so far
    alpha = np.array(root, dtype=np.int64)
    for s in range(n - 1, stage - 1, -1):
        half = 1 << s
        base = (first >> (s + 1)) << (s + 1)
        a, b = alpha[:half], alpha[half:]
        if (first >> s) & 1:
            left = transform(u[base: base + half])
            alpha = np.clip(b + np.where(left == 1, -a, a), -LLR_MAX, LLR_MAX)
        else:
            alpha = np.where((a < 0) != (b < 0), -1, 1) * np.minimum(np.abs(a), np.abs(b))
    return alpha


class RefPath:
    def __init__(self, N, K):
        self.u = np.zeros(N, dtype=np.int64)
        self.bits = np.zeros(K, dtype=np.int64)
        self.metric = 0
        self.word = None
        self.hard = None
        self.order = None
        self.magnitude = None

    def copy(self):
        other = RefPath.__new__(RefPath)
        other.u = self.u.copy()
        other.bits = self.bits.copy()
        other.metric = self.metric
        other.word = None if self.word is None else self.word.copy()
        other.hard = self.hard
        other.order = self.order
        other.magnitude = self.magnitude
        return other


def reference_decode(root, info, A, stop=(), constant=0):
    """Returns (failed flags, full metrics, bit rows) of the eight paths. The
    constant is XORed into every syndrome (PBCH removes the leading ones)."""
    info = np.array(info, dtype=np.int64)
    N = info.size
    n = N.bit_length() - 1
    K = int(info.sum())
    pattern = model_lib.crc_il_pattern(K)
    paths = [RefPath(N, K)] + [None] * (LIST - 1)
    state = {"base": 0}

    def check_value(path, crc_bit):
        c = np.zeros(K, dtype=np.int64)
        c[:A] = path.bits[:A]
        return ((model_lib.syndrome(c, A) ^ constant) >> (23 - crc_bit)) & 1

    def unmasked(j):
        crc_bit = int(pattern[j]) - A
        return crc_bit if 0 <= crc_bit < 8 else -1

    def select(candidates):
        # candidates: (metric, index, new path), ranked by the saturated metric
        ranked = sorted((min(metric, PM_MAX), index, metric, path)
                        for metric, index, path in candidates)[:LIST]
        new = [None] * LIST
        for rank, (_, _, metric, path) in enumerate(ranked):
            path.metric = metric
            new[rank] = path
        if ranked:
            smallest = ranked[0][0]
            for path in new:
                if path is not None:
                    path.metric = min(path.metric - smallest, PM_MAX)
            state["base"] = min(state["base"] + smallest, FULL_MAX)
        return new

    def normalise(paths):
        # metrics hold unsaturated sums; the least live one moves into the base
        live = [p for p in paths if p is not None]
        if live:
            smallest = min(p.metric for p in live)
            for p in live:
                p.metric = min(p.metric - smallest, PM_MAX)
            state["base"] = min(state["base"] + smallest, FULL_MAX)

    def full(path):
        return min(state["base"] + path.metric, FULL_MAX)

    decided = 0
    for kind, stage, first in node_list(info, n):
        size = 1 << stage
        count = {"rate0": 0, "bit": 1, "rep": 1, "rate1": size, "spc": size - 1}[kind]
        if count:
            for index, threshold in stop:
                if decided <= index < decided + count:
                    paths = [p if p is not None and full(p) <= threshold else None for p in paths]
            if all(p is None for p in paths):
                return [1] * LIST, [0] * LIST, [None] * LIST
        alphas = [None if p is None else node_alpha(root, p.u, n, stage, first) for p in paths]

        if kind == "rate0":
            for p, alpha in zip(paths, alphas):
                if p is not None:
                    p.metric += int(-alpha[alpha < 0].sum())
            normalise(paths)
            continue

        if kind in ("bit", "rep"):
            candidates = []
            crc_bit = unmasked(decided)
            for l, (p, alpha) in enumerate(zip(paths, alphas)):
                if p is None:
                    continue
                cost = (int(-alpha[alpha < 0].sum()), int(alpha[alpha > 0].sum()))
                want = check_value(p, crc_bit) if crc_bit >= 0 else None
                for b in (0, 1):
                    if want is not None and b != want:
                        continue
                    child = p.copy()
                    child.bits[pattern[decided]] = b
                    child.u[first + size - 1] = b
                    candidates.append((p.metric + cost[b], 2 * l + b, child))
            paths = select(candidates)
            decided += 1
            continue

        for p, alpha in zip(paths, alphas):
            if p is None:
                continue
            p.hard = (alpha < 0).astype(np.int64)
            p.word = p.hard.copy()
            p.order = sorted(range(size), key=lambda i: (abs(int(alpha[i])), i))
            p.magnitude = np.abs(alpha)
        if kind == "rate1":
            forks = range(min(7, size))
        else:
            forks = range(1, min(8, size))
            for p in paths:
                if p is not None and p.word.sum() % 2:
                    zero = p.order[0]
                    p.word[zero] ^= 1
                    p.metric += int(p.magnitude[zero])
            normalise(paths)
        for t in forks:
            candidates = []
            for l, p in enumerate(paths):
                if p is None:
                    continue
                position = p.order[t]
                penalty = int(p.magnitude[position])
                keep = p.copy()
                flip = p.copy()
                flip.word[position] ^= 1
                if kind == "spc":
                    zero = p.order[0]
                    same = p.word[zero] == p.hard[zero]
                    penalty += int(p.magnitude[zero]) * (1 if same else -1)
                    flip.word[zero] ^= 1
                candidates.append((p.metric, 2 * l, keep))
                candidates.append((p.metric + penalty, 2 * l + 1, flip))
            paths = select(candidates)
        for p in paths:
            if p is None:
                continue
            u = transform(p.word)
            p.u[first: first + size] = u
            leaves = range(size) if kind == "rate1" else range(1, size)
            for offset, leaf in enumerate(leaves):
                p.bits[pattern[decided + offset]] = u[leaf]
        for l, p in enumerate(paths):
            if p is None:
                continue
            for j in range(decided, decided + count):
                crc_bit = unmasked(j)
                if crc_bit >= 0 and check_value(p, crc_bit) != p.bits[pattern[j]]:
                    paths[l] = None
                    break
        decided += count
        if all(p is None for p in paths):
            return [1] * LIST, [0] * LIST, [None] * LIST

    return ([int(p is None) for p in paths], [0 if p is None else full(p) for p in paths],
            [None if p is None else p.bits.copy() for p in paths])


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


def free_construction(info):
    # Any information set works for the decoder, which reads only n, K and the set
    construction = model_lib.Cons()
    N = info.size
    construction.N = N
    construction.n = N.bit_length() - 1
    construction.K = int(info.sum())
    construction.E = N
    for position in range(N):
        construction.info[position] = int(info[position])
    for j, position in enumerate(np.flatnonzero(info)):
        construction.info_pos[j] = int(position)
    return construction


def random_info(rng, N, K, upper=False):
    # Aligned blocks of random kinds, then trimmed or filled to exactly K
    info = np.zeros(N, dtype=np.int64)
    start = N // 2 if upper else 0
    leaf = start
    while leaf < N:
        top = min(6, (leaf & -leaf).bit_length() - 1 if leaf else N.bit_length() - 1)
        size = 1 << int(rng.integers(0, top + 1))
        size = min(size, N - leaf)
        block = np.zeros(size, dtype=np.int64)
        style = rng.integers(0, 5)
        if style == 1:
            block[:] = 1
        elif style == 2:
            block[-1] = 1
        elif style == 3:
            block[1:] = 1
        elif style == 4:
            block = rng.integers(0, 2, size)
        info[leaf: leaf + size] = block
        leaf += size
    ones = np.flatnonzero(info)
    zeros = np.flatnonzero(info[start:] == 0) + start
    if ones.size > K:
        info[rng.choice(ones, ones.size - K, replace=False)] = 0
    elif ones.size < K:
        info[rng.choice(zeros, K - ones.size, replace=False)] = 1
    return info


def codeword(info, A, rng):
    payload = rng.integers(0, 2, A)
    c = model_lib.crc_attach(payload, RNTI)
    u = np.zeros(info.size, dtype=np.int64)
    u[np.flatnonzero(info)] = model_lib.crc_interleave(c)
    return c, transform(u)


def coverage_of(library, construction, A, seen, crc_kinds):
    pattern = model_lib.crc_il_pattern(construction.K)
    decided = 0
    for kind, stage, first in classify(library, construction):
        count = {"rate0": 0, "bit": 1, "rep": 1, "rate1": 1 << stage, "spc": (1 << stage) - 1}[kind]
        seen.add((kind, stage))
        if any(0 <= pattern[j] - A < 8 for j in range(decided, decided + count)):
            crc_kinds.add(kind)
        decided += count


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

    seen = set()
    crc_kinds = set()
    for al in ALS:
        for A in sizes:
            if A + 24 <= 108 * al:
                coverage_of(library, model_lib.cons(A + 24, 108 * al), A, seen, crc_kinds)
    standard = sorted(seen)
    print("node kinds and stages of the standard codes: "
          + ", ".join(f"{kind} {stage}" for kind, stage in standard))

    # clean frames on random information sets, which also meet single bits
    wrong = 0
    frames = 0
    for N in (64, 128, 256, 512):
        for round_index in range(30):
            K = int(rng.integers(36, min(N, 164) + 1))
            A = K - 24
            info = random_info(rng, N, K, upper=(round_index % 5 == 0 and K <= N // 2))
            construction = free_construction(info)
            c, x = codeword(info, A, rng)
            magnitude = (31, 124, 127, 1)[round_index % 4]
            llr = np.where(x == 1, -magnitude, magnitude)
            live, result = scl_decode(library, llr, construction, A)
            best = library.hps_m_scl_best(ctypes.byref(result), RNTI)
            frames += 1
            if (live == 0 or best < 0 or list(result.path[best].bits[:K]) != list(c)
                    or result.path[best].metric != 0):
                wrong += 1
            coverage_of(library, construction, A, seen, crc_kinds)
    counter.check(wrong == 0, f"payload and RNTI back from {frames} clean frames on random information sets"
                              + (f" ({wrong} wrong)" if wrong else ""))

    missing = [f"{kind} {stage}" for kind, stages in NODE_STAGES.items() for stage in stages
               if (kind, stage) not in seen]
    counter.check(not missing, "clean frames meet every node kind at every size"
                               + (f" (missing {', '.join(missing)})" if missing else ""))
    missing = sorted(set(NODE_STAGES) - {"rate0"} - crc_kinds)
    counter.check(not missing, "clean frames meet unmasked CRC bits in single bits, REP, Rate-1 and SPC nodes"
                               + (f" (missing {', '.join(missing)})" if missing else ""))

    # bit for bit against the reading of the rules above
    differ = []
    checked = 0
    stopped = 0
    for round_index in range(64):
        N = (64, 128, 256, 512)[round_index % 4]
        K = int(rng.integers(36, min(N, 164) + 1))
        A = K - 24
        if round_index % 3 == 0:
            E = int(rng.integers(K, 1728 + 1))
            construction = model_lib.cons(K, E)
            info = construction.info_map()
        else:
            info = random_info(rng, N, K)
            construction = free_construction(info)
        _, x = codeword(info, A, rng)
        sign = np.where(x == 1, -1, 1)
        style = round_index % 4
        if style == 0:
            llr = rng.integers(-127, 128, info.size)
        elif style == 1:
            llr = np.clip(np.round(sign * 20 + rng.normal(0, 25, info.size)), -127, 127).astype(int)
        elif style == 2:
            llr = sign * np.where(rng.random(info.size) < 0.1, -1, 1) * 124
        else:
            llr = rng.integers(-4, 5, info.size)
        stop = ()
        if round_index % 2:
            stop = tuple((int((K * m) >> 4), int(rng.integers(0, 2500))) for m in (7, 12, 14))
        failed, metrics, rows = reference_decode(llr, info, A, stop)
        _, result = scl_decode(library, llr, construction, A, stop)
        same = True
        for l in range(LIST):
            path = result.path[l]
            if path.failed != failed[l]:
                same = False
            elif not failed[l]:
                same &= path.metric == metrics[l] and list(path.bits[:K]) == list(rows[l])
                same &= path.syndrome == model_lib.syndrome(rows[l], A)
        checked += 1
        stopped += all(failed)
        if not same:
            differ.append(f"N {info.size} K {K} style {style} stop {bool(stop)}")
    counter.check(not differ, f"model equals the reference reading on {checked} decodes, {stopped} stopped"
                              + (f" (differs: {'; '.join(differ)})" if differ else ""))
    counter.check(0 < stopped < checked, f"the metric stop ended some decodes and not all ({stopped} of {checked})")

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
