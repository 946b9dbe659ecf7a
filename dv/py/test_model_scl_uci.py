#!/usr/bin/env python3
import ctypes
import os
import subprocess
import sys

import numpy as np

import model_lib
from test_model_scl import LIST, PM_MAX, FULL_MAX, NODE_STAGE_MAX, RefPath, node_alpha, transform

N_RNTI = 0x2A51
N_ID = 517
CHAN_LLR_MAX = 31
SYMBOL_AMPLITUDE = 8192
UCI_N_MAX = model_lib.UCI_N_MAX
UCI_K_MAX = model_lib.UCI_K_MAX
NODE_NAMES = {0: "rate0", 1: "bit", 2: "rate1", 3: "rep", 4: "spc", 5: "pc"}
NODES_FAST = 7


# DECODER BINDINGS

class Node(ctypes.Structure):
    _fields_ = [("type", ctypes.c_uint8), ("stage", ctypes.c_uint8), ("first", ctypes.c_uint16)]


class UciResult(ctypes.Structure):
    _fields_ = [
        ("passed", ctypes.c_uint8),
        ("winner", ctypes.c_int8),
        ("metric", ctypes.c_uint16),
        ("bits", ctypes.c_uint8 * UCI_K_MAX),
        ("failed", ctypes.c_uint8 * LIST),
        ("path_metric", ctypes.c_uint16 * LIST),
        ("crc", ctypes.c_uint16 * LIST),
        ("leaves", ctypes.c_int),
        ("saturations", ctypes.c_int),
        ("cycles", ctypes.c_int),
    ]


class FloatUciResult(ctypes.Structure):
    _fields_ = [
        ("passed", ctypes.c_uint8),
        ("winner", ctypes.c_int8),
        ("metric", ctypes.c_double),
        ("bits", ctypes.c_uint8 * UCI_K_MAX),
        ("failed", ctypes.c_uint8 * LIST),
        ("path_metric", ctypes.c_double * LIST),
        ("crc", ctypes.c_uint16 * LIST),
        ("leaves", ctypes.c_int),
    ]


LAYOUT_PROBE = """#include <stddef.h>
#include <stdio.h>
#include "hps_m_fscl.h"
#define AT(type, field) printf("%s.%s %zu\\n", #type, #field, offsetof(type, field))
int main(void) {
  printf("hps_m_scl_uci_result_t %zu\\nhps_m_fscl_uci_result_t %zu\\n",
         sizeof(hps_m_scl_uci_result_t), sizeof(hps_m_fscl_uci_result_t));
  AT(hps_m_scl_uci_result_t, winner); AT(hps_m_scl_uci_result_t, metric);
  AT(hps_m_scl_uci_result_t, bits); AT(hps_m_scl_uci_result_t, failed);
  AT(hps_m_scl_uci_result_t, path_metric); AT(hps_m_scl_uci_result_t, crc);
  AT(hps_m_scl_uci_result_t, leaves); AT(hps_m_scl_uci_result_t, saturations);
  AT(hps_m_scl_uci_result_t, cycles);
  AT(hps_m_fscl_uci_result_t, winner); AT(hps_m_fscl_uci_result_t, metric);
  AT(hps_m_fscl_uci_result_t, bits); AT(hps_m_fscl_uci_result_t, failed);
  AT(hps_m_fscl_uci_result_t, path_metric); AT(hps_m_fscl_uci_result_t, crc);
  AT(hps_m_fscl_uci_result_t, leaves);
  return 0;
}
"""


def layout_matches():
    # The result structures are mirrored by hand, so they are compared with the headers first.
    model_lib.BUILD_DIR.mkdir(parents=True, exist_ok=True)
    source = model_lib.BUILD_DIR / f"scl_uci_layout.{os.getpid()}.c"
    binary = model_lib.BUILD_DIR / f"scl_uci_layout.{os.getpid()}"
    source.write_text(LAYOUT_PROBE)
    result = subprocess.run(["cc", "-O2", "-I", str(model_lib.MODEL_DIR), "-o", str(binary), str(source)],
                            capture_output=True, text=True)
    source.unlink()
    if result.returncode != 0:
        return False, result.stderr
    output = subprocess.run([str(binary)], capture_output=True, text=True).stdout.split()
    binary.unlink()
    actual = dict(zip(output[::2], (int(value) for value in output[1::2])))
    expected = {"hps_m_scl_uci_result_t": ctypes.sizeof(UciResult),
                "hps_m_fscl_uci_result_t": ctypes.sizeof(FloatUciResult)}
    for name, structure in (("hps_m_scl_uci_result_t", UciResult), ("hps_m_fscl_uci_result_t", FloatUciResult)):
        for field, _ in structure._fields_:
            if f"{name}.{field}" in actual:
                expected[f"{name}.{field}"] = getattr(structure, field).offset
    return actual == expected, f"header layout {actual}, binding {expected}"


def bind():
    library = model_lib.load()
    decode = library.hps_m_scl_decode_uci
    decode.restype = ctypes.c_int
    decode.argtypes = [ctypes.POINTER(ctypes.c_int8), ctypes.POINTER(model_lib.Ucons), ctypes.c_int,
                       ctypes.POINTER(UciResult)]
    fdecode = library.hps_m_fscl_decode_uci
    fdecode.restype = ctypes.c_int
    fdecode.argtypes = [ctypes.POINTER(ctypes.c_double), ctypes.POINTER(model_lib.Ucons), ctypes.c_int,
                        ctypes.POINTER(FloatUciResult)]
    recover = library.hps_m_frate_recover_uci
    recover.restype = ctypes.c_int
    recover.argtypes = [ctypes.POINTER(ctypes.c_double), ctypes.POINTER(model_lib.Uci), ctypes.c_int,
                        ctypes.POINTER(ctypes.c_double)]
    classify = library.hps_m_scl_classify_uci
    classify.restype = ctypes.c_int
    classify.argtypes = [ctypes.POINTER(model_lib.Ucons), ctypes.c_uint, ctypes.POINTER(Node)]
    return library


def scl_decode(library, llr, construction, L):
    llr = np.ascontiguousarray(llr, dtype=np.int8)
    result = UciResult()
    live = library.hps_m_scl_decode_uci(llr.ctypes.data_as(ctypes.POINTER(ctypes.c_int8)),
                                        ctypes.byref(construction), L, ctypes.byref(result))
    return live, result


def fscl_decode(library, llr, construction, L):
    llr = np.ascontiguousarray(llr, dtype=np.float64)
    result = FloatUciResult()
    live = library.hps_m_fscl_decode_uci(llr.ctypes.data_as(ctypes.POINTER(ctypes.c_double)),
                                         ctypes.byref(construction), L, ctypes.byref(result))
    return live, result


def frate_recover(library, channel, job, block):
    channel = np.ascontiguousarray(channel, dtype=np.float64)
    out = np.zeros(UCI_N_MAX, dtype=np.float64)
    status = library.hps_m_frate_recover_uci(channel.ctypes.data_as(ctypes.POINTER(ctypes.c_double)),
                                             ctypes.byref(job), block,
                                             out.ctypes.data_as(ctypes.POINTER(ctypes.c_double)))
    if status != 0:
        raise ValueError("hps_m_frate_recover_uci refused its arguments")
    return out[: job.cons.N]


def classify(library, construction):
    nodes = (Node * UCI_N_MAX)()
    count = library.hps_m_scl_classify_uci(ctypes.byref(construction), NODES_FAST, nodes)
    return [(NODE_NAMES[node.type], node.stage, node.first) for node in nodes[:count]]


# JOBS AND CHANNEL

def job_of(A, E, rng):
    payload = rng.integers(0, 2, A)
    W = int(rng.integers(0, (model_lib.BANK_LLRS - E) // 4 + 1))
    status, job = model_lib.encode_uci(payload, E, W, N_RNTI, N_ID)
    return (job, payload) if status == model_lib.UCI_VALID else (None, payload)


def clean_bank(job):
    # Full-confidence 6-bit channel LLRs, bit j of the job at LLR 4W + j, positive for bit 0
    bank = np.zeros(model_lib.BANK_LLRS, dtype=np.int8)
    f = job.bits("f", job.E)
    bank[4 * job.W: 4 * job.W + job.E] = np.where(f == 1, -CHAN_LLR_MAX, CHAN_LLR_MAX)
    return bank


def quantize(v, gain):
    # The channel unit's quantizer: clamp((v GAIN + 2^15) >>> 16, -31, 31)
    return np.clip((v.astype(np.int64) * gain + (1 << 15)) >> 16, -CHAN_LLR_MAX, CHAN_LLR_MAX)


def noisy_channel(job, sigma, rng):
    # The bank of quantized LLRs and the components v before any saturation
    f = job.bits("f", job.E)
    v = np.round(SYMBOL_AMPLITUDE * (1 - 2 * f) + rng.normal(0.0, sigma * SYMBOL_AMPLITUDE, job.E)).astype(np.int64)
    gain = int(round(4 * 65536 / (sigma * SYMBOL_AMPLITUDE)))
    bank = np.zeros(model_lib.BANK_LLRS, dtype=np.int8)
    bank[4 * job.W: 4 * job.W + job.E] = quantize(v, gain)
    return bank, v, gain


def payload_back(job, blocks):
    # Block parts in order without the filler bit
    part = (job.A + job.filler) // job.C
    bits = np.concatenate([np.array(block[:part]) for block in blocks])
    return bits[job.filler:]


def crc_mismatch(A, E, rng):
    # Block 0 keeps its payload part and takes the CRC of another payload.
    job, _ = job_of(A, E, rng)
    part = (A + job.filler) // job.C
    other = np.concatenate([np.zeros(job.filler, dtype=int), rng.integers(0, 2, A)])[:part]
    c = job.block("c", 0, job.K)
    c[part:] = model_lib.uci_crc(other, job.L)
    if np.array_equal(c, job.block("c", 0, job.K)):
        c[-1] ^= 1
    _, d = model_lib.uci_polar_encode(c, job.cons)
    g = model_lib.uci_channel_interleave(model_lib.uci_rate_match(d, job.cons))
    f = g ^ model_lib.gold(job.c_init, job.E)[: job.E_r]
    bank = clean_bank(job)
    bank[4 * job.W: 4 * job.W + job.E_r] = np.where(f == 1, -CHAN_LLR_MAX, CHAN_LLR_MAX)
    return job, bank, c


# UCI RULES READ FROM THE CODING CONVENTIONS

def node_list_uci(info, pc, n):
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
            if pc[leaf: leaf + size].any():
                kind = "pc" if size == 1 else None
            elif ones == 0:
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


def parity_bit(u, info, position):
    # XOR of the earlier information bits u_m with m = position mod 5
    m = np.arange(position)
    return int(u[:position][(m % 5 == position % 5) & (info[:position] == 1)].sum() % 2)


def crc_checks(bits, L):
    K = bits.size
    return np.array_equal(model_lib.uci_crc(bits[: K - L], L), bits[K - L:])


def reference_uci(root, info, pc, L):
    """Returns (failed flags, full metrics, bit rows, CRC flags, winner, pass) of a UCI block."""
    info = np.array(info, dtype=np.int64)
    pc = np.array(pc, dtype=np.int64)
    N = info.size
    n = N.bit_length() - 1
    K = int(info.sum())
    paths = [RefPath(N, K)] + [None] * (LIST - 1)
    state = {"base": 0}

    def select(candidates):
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
        live = [p for p in paths if p is not None]
        smallest = min(p.metric for p in live)
        for p in live:
            p.metric = min(p.metric - smallest, PM_MAX)
        state["base"] = min(state["base"] + smallest, FULL_MAX)

    decided = 0
    for kind, stage, first in node_list_uci(info, pc, n):
        size = 1 << stage
        alphas = [None if p is None else node_alpha(root, p.u, n, stage, first) for p in paths]

        if kind in ("rate0", "pc"):
            for p, alpha in zip(paths, alphas):
                if p is None:
                    continue
                if kind == "rate0":
                    p.metric += int(-alpha[alpha < 0].sum())
                    continue
                value = parity_bit(p.u, info, first)
                p.u[first] = value
                if value != int(alpha[0] < 0):
                    p.metric += abs(int(alpha[0]))
            normalise(paths)
            continue

        if kind in ("bit", "rep"):
            candidates = []
            for l, (p, alpha) in enumerate(zip(paths, alphas)):
                if p is None:
                    continue
                cost = (int(-alpha[alpha < 0].sum()), int(alpha[alpha > 0].sum()))
                for b in (0, 1):
                    child = p.copy()
                    child.bits[decided] = b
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
        count = size if kind == "rate1" else size - 1
        for p in paths:
            if p is None:
                continue
            u = transform(p.word)
            p.u[first: first + size] = u
            p.bits[decided: decided + count] = u[size - count:]
        decided += count

    checks = [p is not None and crc_checks(p.bits, L) for p in paths]
    live = [l for l, p in enumerate(paths) if p is not None]
    passing = [l for l in live if checks[l]]
    pool = passing or live
    winner = min(pool, key=lambda l: (paths[l].metric, l))
    return ([int(p is None) for p in paths],
            [0 if p is None else min(state["base"] + p.metric, FULL_MAX) for p in paths],
            [None if p is None else p.bits.copy() for p in paths], checks, winner, bool(passing))


def expected_cycles(nodes, n):
    # Decode cycles from the node list: rows of 32 lanes, two idle cycles after
    # a stage of several rows, parity-check leaves timed as Rate-0 rows, no wait
    # for an information order table, four cycles for the winner and the
    # payload walk, and N / 32 cycles of that walk.
    def rows(t):
        return max(1, (1 << t) // 32)

    issue = 3
    cycles = 0
    for kind, stage, first in nodes:
        top = n - 1 if first == 0 else (first & -first).bit_length() - 1
        final = issue + sum(rows(t) + (2 if rows(t) > 1 else 0) for t in range(stage + 1, top + 1)) + rows(stage) - 1
        size = 1 << stage
        forks = {"rate1": min(7, size), "spc": min(8, size) - 1}.get(kind, 0)
        gap, end = {"rate0": (3, 7), "pc": (3, 7), "bit": (6, 9), "rep": (8, 11)}.get(kind, (4 * forks + 7, 4 * forks + 11))
        issue = final + gap
        cycles = final + end
    return cycles + 4 + (1 << n) // 32


# CASES

def clean_sizes(rng):
    # Corners of the (A, E) range, the block and CRC boundaries, then random pairs
    pairs = [(12, 18), (12, 24), (12, 208), (13, 208), (19, 64), (19, 22), (20, 32), (20, 8192), (100, 100),
             (359, 8192), (360, 1086), (360, 1088), (361, 1088), (361, 2000), (500, 1400), (1012, 1100),
             (1012, 8192), (1013, 2050), (1013, 8192), (1706, 1750), (1706, 4000), (1706, 8192),
             (700, 1024), (40, 1024), (200, 2048), (55, 4096)]
    while len(pairs) < 80:
        A = int(rng.choice([rng.integers(12, 20), rng.integers(20, 360), rng.integers(360, 1013),
                            rng.integers(1013, 1707)]))
        E = 2 * int(rng.integers(9, 4097))
        pairs.append((A, E))
    return pairs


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
        return condition


def main():
    counter = Counter()
    try:
        library = bind()
        matches, detail = layout_matches()
    except (OSError, RuntimeError, AttributeError) as error:
        counter.check(False, f"model library with hps_m_scl_decode_uci loads ({error})")
        print(f"{counter.passed} passed, {counter.failed} failed")
        return 1
    if not counter.check(matches, "UCI result bindings match hps_m_scl.h and hps_m_fscl.h" + ("" if matches else f" ({detail})")):
        print(f"{counter.passed} passed, {counter.failed} failed")
        return 1

    rng = np.random.default_rng(0x5C1)

    # clean jobs over the (A, E) range
    wrong = []
    node_wrong = []
    cycle_wrong = []
    seen = {"modes": set(), "C": set(), "filler": set(), "L": set(), "N": set(), "wm": set(), "kinds": set()}
    jobs = 0
    worst = (0, None)
    for A, E in clean_sizes(rng):
        job, payload = job_of(A, E, rng)
        if job is None:
            continue
        jobs += 1
        cons = job.cons
        seen["modes"].add(cons.mode_name())
        seen["C"].add(job.C)
        seen["filler"].add(job.filler)
        seen["L"].add(job.L)
        seen["N"].add(cons.N)
        seen["wm"].add(cons.n_pc_wm)
        nodes = classify(library, cons)
        seen["kinds"].update(kind for kind, _, _ in nodes)
        if nodes != node_list_uci(cons.info_map(), np.array(cons.pc[: cons.N]), cons.n):
            node_wrong.append((A, E))
        bank = clean_bank(job)
        channel = np.where(job.bits("f", E) == 1, -1.0, 1.0)
        blocks = []
        fblocks = []
        for r in range(job.C):
            llr = model_lib.uci_rate_recover(bank, job, r)
            live, result = scl_decode(library, llr, cons, job.L)
            _, fresult = fscl_decode(library, frate_recover(library, channel, job, r), cons, job.L)
            c = job.block("c", r, job.K)
            bits = np.array(result.bits[: job.K])
            fbits = np.array(fresult.bits[: job.K])
            if not (live > 0 and result.passed and result.metric == 0 and np.array_equal(bits, c)
                    and fresult.passed and fresult.metric == 0.0 and np.array_equal(fbits, c)):
                wrong.append((A, E, r))
            blocks.append(bits)
            fblocks.append(fbits)
            if result.cycles != expected_cycles(nodes, cons.n):
                cycle_wrong.append((A, E, result.cycles, expected_cycles(nodes, cons.n)))
            if result.cycles > worst[0]:
                worst = (result.cycles, (A, E, cons.N))
        if not (np.array_equal(payload_back(job, blocks), payload) and np.array_equal(payload_back(job, fblocks), payload)):
            wrong.append((A, E, "payload"))
    counter.check(not wrong, f"clean channel: every block of {jobs} jobs passes with metric 0 and its bits, payload back,"
                             f" in both models" + (f" (wrong: {wrong[:6]})" if wrong else ""))
    counter.check(not node_wrong, "node lists: parity-check bits are leaves of their own, no node spans one"
                                  + (f" (differ at {node_wrong[:6]})" if node_wrong else ""))
    missing = []
    for name, wanted in (("modes", {"REP", "PUNCT", "SHORT"}), ("C", {1, 2}), ("filler", {0, 1}), ("L", {6, 11}),
                         ("N", {32, 64, 1024}), ("wm", {0, 1}), ("kinds", set(NODE_NAMES.values()))):
        if not wanted <= seen[name]:
            missing.append(f"{name} {sorted(wanted - seen[name])}")
    counter.check(not missing, "clean jobs cover every mode, one and two blocks, the filler bit, both CRCs,"
                               " N 32 to 1,024, n_PC^wm and every node kind" + (f" (missing {missing})" if missing else ""))
    counter.check(not cycle_wrong, "decode cycles follow the node list" + (f" (differ: {cycle_wrong[:4]})" if cycle_wrong else ""))
    print(f"worst decode cycles of the clean jobs: {worst[0]} at (A, E, N) = {worst[1]}")

    # bit for bit against the reading of the rules above
    differ = []
    checked = 0
    verdicts = set()
    for index, (A, E) in enumerate([(19, 64), (12, 208), (16, 90), (30, 100), (60, 200), (120, 300), (250, 700),
                                    (400, 1200), (150, 2500), (14, 40)] * 3):
        job, _ = job_of(A, E, rng)
        cons = job.cons
        N = cons.N
        sign = np.where(np.array(job.d[0][:N]) == 1, -1, 1)
        style = index % 4
        if style == 0:
            llr = rng.integers(-127, 128, N)
        elif style == 1:
            llr = np.clip(np.round(sign * 20 + rng.normal(0, 25, N)), -127, 127)
        elif style == 2:
            llr = sign * np.where(rng.random(N) < 0.05, -1, 1) * 100
        else:
            llr = rng.integers(-4, 5, N)
        llr = llr.astype(int)
        failed, metrics, rows, checks, winner, passing = reference_uci(llr, cons.info_map(), np.array(cons.pc[:N]), job.L)
        _, result = scl_decode(library, llr, cons, job.L)
        same = result.winner == winner and bool(result.passed) == passing
        for l in range(LIST):
            if result.failed[l] != failed[l]:
                same = False
            elif not failed[l]:
                same &= result.path_metric[l] == metrics[l] and (result.crc[l] == 0) == checks[l]
        same &= np.array_equal(np.array(result.bits[: job.K]), rows[winner])
        checked += 1
        verdicts.add(passing)
        if not same:
            differ.append(f"A {A} E {E} style {style}")
    counter.check(not differ, f"bit-exact model equals the reference reading on {checked} decodes"
                              + (f" (differs: {'; '.join(differ)})" if differ else ""))
    counter.check(verdicts == {True, False}, "the reference comparison meets both verdicts")

    # parity-check bits are never fed back
    job = None
    while job is None or job.c[0][3] == job.c[0][6] or job.u[0][44] != 1:
        job, payload = job_of(19, 64, rng)
    pc_positions = [int(position) for position in job.cons.pc_set()]
    counter.check(pc_positions == [42, 44, 49] and job.u[0][49] == job.u[0][44],
                  f"A 19 E 64: parity-check bits at {pc_positions}, u_49 repeats u_44")
    llr = model_lib.uci_rate_recover(clean_bank(job), job, 0)
    _, result = scl_decode(library, llr, job.cons, job.L)
    counter.check(result.passed and result.metric == 0 and np.array_equal(np.array(result.bits[:19]), payload),
                  f"A 19 E 64, a_3 {job.c[0][3]} a_6 {job.c[0][6]}: the sent path wins with metric 0 and passes")
    u = np.array(job.u[0][:64])
    u[49] ^= 1
    fed_back = np.where(transform(u) == 1, -CHAN_LLR_MAX, CHAN_LLR_MAX)
    _, control = scl_decode(library, fed_back, job.cons, job.L)
    counter.check(control.metric > 0, f"A 19 E 64: a codeword whose u_49 was fed back costs the decoder "
                                      f"{control.metric} (the check can tell the two rules apart)")

    for A, wm in ((12, 1), (13, 0)):
        wrong = 0
        for _ in range(6):
            job, payload = job_of(A, 208, rng)
            llr = model_lib.uci_rate_recover(clean_bank(job), job, 0)
            _, result = scl_decode(library, llr, job.cons, job.L)
            channel = np.where(job.bits("f", 208) == 1, -1.0, 1.0)
            _, fresult = fscl_decode(library, frate_recover(library, channel, job, 0), job.cons, job.L)
            wrong += not (job.cons.n_pc_wm == wm and result.passed and result.metric == 0 and fresult.passed
                          and np.array_equal(np.array(result.bits[:A]), payload)
                          and np.array_equal(np.array(fresult.bits[:A]), payload))
        counter.check(wrong == 0, f"A {A} E 208: n_PC^wm {wm}, parity-check bits at {[int(p) for p in job.cons.pc_set()]},"
                                  f" 6 clean jobs pass in both models")

    # block 0 carries the CRC of another payload, sent through the whole chain
    for A, E in ((19, 64), (150, 400), (361, 1500), (1101, 2400)):
        job, bank, c = crc_mismatch(A, E, rng)
        if A < model_lib.UCI_A_MIN + 8:
            # A wrong path of a list of eight meets CRC6 often, so draw until the
            # reference reading has no path with a zero CRC register.
            for _ in range(20):
                root = model_lib.uci_rate_recover(bank, job, 0)
                reading = reference_uci(root, job.cons.info_map(), np.array(job.cons.pc[: job.cons.N]), job.L)
                if not reading[5]:
                    break
                job, bank, c = crc_mismatch(A, E, rng)
        channel = bank[4 * job.W: 4 * job.W + job.E].astype(float)
        verdicts = []
        for r in range(job.C):
            _, result = scl_decode(library, model_lib.uci_rate_recover(bank, job, r), job.cons, job.L)
            _, fresult = fscl_decode(library, frate_recover(library, channel, job, r), job.cons, job.L)
            sent = c if r == 0 else job.block("c", r, job.K)
            live = [l for l in range(LIST) if not result.failed[l]]
            least = min(live, key=lambda l: (result.path_metric[l], l))
            verdicts.append(bool(result.passed) == (r == 1) and bool(fresult.passed) == (r == 1)
                            and result.winner == least and result.metric == 0 and fresult.metric == 0.0
                            and np.array_equal(np.array(result.bits[: job.K]), sent)
                            and np.array_equal(np.array(fresult.bits[: job.K]), sent))
        counter.check(all(verdicts), f"A {A} E {E}, {job.C} block(s): another payload's CRC in block 0 fails"
                                     f" with the best-metric path as winner in both models"
                                     + (", block 1 passes" if job.C == 2 else ""))

    # moderate SNR
    job, _ = job_of(40, 160, rng)
    _, v, gain = noisy_channel(job, 1.35, rng)
    counter.check(all(quantize(v[:64], gain) == [model_lib.quantize(x, gain) for x in v[:64]]),
                  "the test's quantizer equals the model's")
    for A, E, sigma, frames in ((19, 64, 1.5, 30), (40, 160, 1.35, 30), (120, 360, 1.2, 20), (400, 1200, 1.1, 12)):
        agree = 0
        passes = [0, 0]
        wrong = 0
        blocks = 0
        for _ in range(frames):
            job, payload = job_of(A, E, rng)
            bank, v, _ = noisy_channel(job, sigma, rng)
            channel = v / SYMBOL_AMPLITUDE
            for r in range(job.C):
                c = job.block("c", r, job.K)
                _, result = scl_decode(library, model_lib.uci_rate_recover(bank, job, r), job.cons, job.L)
                _, fresult = fscl_decode(library, frate_recover(library, channel, job, r), job.cons, job.L)
                blocks += 1
                agree += bool(result.passed) == bool(fresult.passed)
                passes[0] += result.passed
                passes[1] += fresult.passed
                wrong += bool(result.passed) and not np.array_equal(np.array(result.bits[: job.K]), c)
                wrong += bool(fresult.passed) and not np.array_equal(np.array(fresult.bits[: job.K]), c)
        # CRC6 with a list of eight lets wrong paths through, so only CRC11 is held to no wrong payloads.
        counter.check(agree >= 0.8 * blocks and 0 < passes[0] < blocks and (wrong == 0 or job.L == 6),
                      f"A {A} E {E} sigma {sigma}: verdicts agree on {agree} of {blocks} blocks, passed bit-exact"
                      f" {passes[0]}, float {passes[1]}, {wrong} wrong payloads among those passed")

    print(f"{counter.passed} passed, {counter.failed} failed")
    return 1 if counter.failed else 0


if __name__ == "__main__":
    sys.exit(main())
