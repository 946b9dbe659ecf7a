import ctypes
import os
import pathlib
import subprocess

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL_DIR = ROOT / "dv" / "model"
BUILD_DIR = ROOT / os.environ.get("BUILD", "build") / "model_gen"
LIBRARY = BUILD_DIR / "libhpsm.so"
SOURCE_LIST = BUILD_DIR / "libhpsm.sources"

A_MIN = 12
A_MAX = 140
CRC_LEN = 24
K_MAX = A_MAX + CRC_LEN
N_MAX = 512
LLRS_PER_CCE = 108
E_MAX = LLRS_PER_CCE * 16
CCE_COUNT = 75
BANK_LLRS = 8192
GAIN_RESET = 0x00F8
MODES = {0: "REP", 1: "PUNCT", 2: "SHORT"}

_library = None


# BUILD

def _sources():
    return sorted(MODEL_DIR.glob("*.c"))


def _stale(sources):
    if not LIBRARY.exists() or not SOURCE_LIST.exists():
        return True
    if SOURCE_LIST.read_text() != "\n".join(str(path) for path in sources):
        return True
    built = LIBRARY.stat().st_mtime
    inputs = sources + sorted(MODEL_DIR.glob("*.h"))
    return any(path.stat().st_mtime > built for path in inputs)


def build():
    sources = _sources()
    if not _stale(sources):
        return LIBRARY
    BUILD_DIR.mkdir(parents=True, exist_ok=True)

    # Build under a private name and rename, so that a test running in
    # parallel never loads a half-written library.
    partial = BUILD_DIR / f"libhpsm.{os.getpid()}.so"
    command = ["cc", "-O2", "-shared", "-fPIC", "-o", str(partial)] + [str(path) for path in sources] + ["-lm"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("model build failed:\n" + " ".join(command) + "\n" + result.stderr)
    os.replace(partial, LIBRARY)
    SOURCE_LIST.write_text("\n".join(str(path) for path in sources))
    return LIBRARY


# STRUCTURES

class Cons(ctypes.Structure):
    _fields_ = [
        ("K", ctypes.c_int32),
        ("E", ctypes.c_int32),
        ("n", ctypes.c_int32),
        ("N", ctypes.c_int32),
        ("mode", ctypes.c_int32),
        ("info", ctypes.c_uint8 * N_MAX),
        ("rm_frozen", ctypes.c_uint8 * N_MAX),
        ("info_pos", ctypes.c_uint16 * K_MAX),
    ]

    def info_set(self):
        return np.array(self.info_pos[: self.K], dtype=int)

    def info_map(self):
        return np.array(self.info[: self.N], dtype=int)

    def rm_frozen_set(self):
        return np.flatnonzero(np.array(self.rm_frozen[: self.N]))

    def mode_name(self):
        return MODES[self.mode]


class Dci(ctypes.Structure):
    _fields_ = [
        ("A", ctypes.c_int32),
        ("K", ctypes.c_int32),
        ("E", ctypes.c_int32),
        ("al", ctypes.c_int32),
        ("rnti", ctypes.c_uint16),
        ("n_rnti", ctypes.c_uint16),
        ("n_id", ctypes.c_uint16),
        ("c_init", ctypes.c_uint32),
        ("cons", Cons),
        ("c", ctypes.c_uint8 * K_MAX),
        ("c_il", ctypes.c_uint8 * K_MAX),
        ("d", ctypes.c_uint8 * N_MAX),
        ("e", ctypes.c_uint8 * E_MAX),
        ("f", ctypes.c_uint8 * E_MAX),
        ("iq", ctypes.c_int16 * E_MAX),
    ]

    def bits(self, name, length):
        return np.array(getattr(self, name)[:length], dtype=int)


# LOADER

_U8P = ctypes.POINTER(ctypes.c_uint8)
_I8P = ctypes.POINTER(ctypes.c_int8)
_I16P = ctypes.POINTER(ctypes.c_int16)
_U32P = ctypes.POINTER(ctypes.c_uint32)

_PROTOTYPES = {
    "hps_m_payload_from_words": (None, [_U32P, ctypes.c_int, _U8P]),
    "hps_m_payload_to_words": (None, [_U8P, ctypes.c_int, _U32P]),
    "hps_m_crc_attach": (None, [_U8P, ctypes.c_int, ctypes.c_uint16, _U8P]),
    "hps_m_crc_il_pattern": (ctypes.c_int, [ctypes.c_int, _U8P]),
    "hps_m_crc_interleave": (None, [_U8P, ctypes.c_int, _U8P]),
    "hps_m_crc_deinterleave": (None, [_U8P, ctypes.c_int, _U8P]),
    "hps_m_syndrome": (ctypes.c_uint32, [_U8P, ctypes.c_int]),
    "hps_m_subblock_index": (ctypes.c_int, [ctypes.c_int, ctypes.c_int]),
    "hps_m_cons": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, ctypes.POINTER(Cons)]),
    "hps_m_polar_encode": (None, [_U8P, ctypes.POINTER(Cons), _U8P]),
    "hps_m_c_init": (ctypes.c_uint32, [ctypes.c_uint16, ctypes.c_uint16]),
    "hps_m_gold": (None, [ctypes.c_uint32, ctypes.c_int, _U8P]),
    "hps_m_rate_match": (ctypes.c_int, [_U8P, ctypes.POINTER(Cons), ctypes.c_int, _U8P]),
    "hps_m_scramble": (None, [_U8P, ctypes.c_int, ctypes.c_uint32, _U8P]),
    "hps_m_qpsk": (None, [_U8P, ctypes.c_int, _I16P]),
    "hps_m_encode_dci": (
        ctypes.c_int,
        [_U8P, ctypes.c_int, ctypes.c_uint16, ctypes.c_uint16, ctypes.c_uint16, ctypes.c_int,
         ctypes.POINTER(Dci)],
    ),
    "hps_m_quantize": (ctypes.c_int8, [ctypes.c_int32, ctypes.c_uint16]),
    "hps_m_demap": (None, [_I16P, ctypes.c_int, ctypes.c_uint16, _I8P]),
    "hps_m_bank_word": (ctypes.c_uint32, [_I8P]),
    "hps_m_bank_unword": (None, [ctypes.c_uint32, _I8P]),
    "hps_m_rate_recover": (
        ctypes.c_int,
        [_I8P, ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_uint32,
         ctypes.POINTER(Cons), _I8P],
    ),
}


def load():
    global _library
    if _library is None:
        library = ctypes.CDLL(str(build()))
        for name, (result, arguments) in _PROTOTYPES.items():
            function = getattr(library, name)
            function.restype = result
            function.argtypes = arguments
        _library = library
    return _library


# ARRAY HELPERS

def _u8(values, length=None):
    array = np.ascontiguousarray(values, dtype=np.uint8)
    if length is not None and array.size < length:
        array = np.concatenate([array, np.zeros(length - array.size, np.uint8)])
    return array


def _ptr(array, kind):
    return array.ctypes.data_as(ctypes.POINTER(kind))


# WRAPPERS

def payload_from_words(words, A):
    library = load()
    words = np.ascontiguousarray(words, dtype=np.uint32)
    bits = np.zeros(A, np.uint8)
    library.hps_m_payload_from_words(_ptr(words, ctypes.c_uint32), A, _ptr(bits, ctypes.c_uint8))
    return bits.astype(int)


def payload_to_words(bits):
    library = load()
    bits = _u8(bits)
    words = np.zeros((bits.size + 31) // 32, np.uint32)
    library.hps_m_payload_to_words(_ptr(bits, ctypes.c_uint8), bits.size, _ptr(words, ctypes.c_uint32))
    return words


def crc_attach(payload, rnti):
    library = load()
    payload = _u8(payload)
    c = np.zeros(payload.size + CRC_LEN, np.uint8)
    library.hps_m_crc_attach(_ptr(payload, ctypes.c_uint8), payload.size, rnti, _ptr(c, ctypes.c_uint8))
    return c.astype(int)


def crc_il_pattern(K):
    library = load()
    pattern = np.zeros(K_MAX, np.uint8)
    count = library.hps_m_crc_il_pattern(K, _ptr(pattern, ctypes.c_uint8))
    return pattern[: max(count, 0)].astype(int)


def crc_interleave(c):
    library = load()
    c = _u8(c)
    c_il = np.zeros(c.size, np.uint8)
    library.hps_m_crc_interleave(_ptr(c, ctypes.c_uint8), c.size, _ptr(c_il, ctypes.c_uint8))
    return c_il.astype(int)


def crc_deinterleave(c_il):
    library = load()
    c_il = _u8(c_il)
    c = np.zeros(c_il.size, np.uint8)
    library.hps_m_crc_deinterleave(_ptr(c_il, ctypes.c_uint8), c_il.size, _ptr(c, ctypes.c_uint8))
    return c.astype(int)


def syndrome(c, A):
    library = load()
    c = _u8(c)
    return int(library.hps_m_syndrome(_ptr(c, ctypes.c_uint8), A))


def cons(K, E):
    library = load()
    result = Cons()
    status = library.hps_m_cons(K, E, ctypes.byref(result))
    return result if status == 0 else None


def polar_encode(c_il, construction):
    library = load()
    c_il = _u8(c_il)
    d = np.zeros(N_MAX, np.uint8)
    library.hps_m_polar_encode(_ptr(c_il, ctypes.c_uint8), ctypes.byref(construction), _ptr(d, ctypes.c_uint8))
    return d[: construction.N].astype(int)


def c_init(n_rnti, n_id):
    return int(load().hps_m_c_init(n_rnti, n_id))


def gold(seed, length):
    library = load()
    c = np.zeros(length, np.uint8)
    library.hps_m_gold(seed, length, _ptr(c, ctypes.c_uint8))
    return c.astype(int)


def rate_match(d, construction):
    library = load()
    d = _u8(d, N_MAX)
    e = np.zeros(E_MAX, np.uint8)
    status = library.hps_m_rate_match(
        _ptr(d, ctypes.c_uint8), ctypes.byref(construction), construction.E, _ptr(e, ctypes.c_uint8)
    )
    if status != 0:
        raise ValueError("hps_m_rate_match refused its arguments")
    return e[: construction.E].astype(int)


def scramble(e, seed):
    library = load()
    e = _u8(e)
    f = np.zeros(e.size, np.uint8)
    library.hps_m_scramble(_ptr(e, ctypes.c_uint8), e.size, seed, _ptr(f, ctypes.c_uint8))
    return f.astype(int)


def qpsk(f):
    library = load()
    f = _u8(f)
    iq = np.zeros(f.size, np.int16)
    library.hps_m_qpsk(_ptr(f, ctypes.c_uint8), f.size, _ptr(iq, ctypes.c_int16))
    return iq.astype(int)


def encode_dci(payload, rnti, n_rnti, n_id, al):
    library = load()
    payload = _u8(payload)
    result = Dci()
    status = library.hps_m_encode_dci(
        _ptr(payload, ctypes.c_uint8), payload.size, rnti, n_rnti, n_id, al, ctypes.byref(result)
    )
    return result if status == 0 else None


def quantize(v, gain):
    return int(load().hps_m_quantize(int(v), int(gain)))


def demap(iq, gain):
    library = load()
    iq = np.ascontiguousarray(iq, dtype=np.int16)
    llr = np.zeros(iq.size, np.int8)
    library.hps_m_demap(_ptr(iq, ctypes.c_int16), iq.size, gain, _ptr(llr, ctypes.c_int8))
    return llr.astype(int)


def bank_word(llrs):
    llrs = np.ascontiguousarray(llrs, dtype=np.int8)
    return int(load().hps_m_bank_word(_ptr(llrs, ctypes.c_int8)))


def bank_unword(word):
    llrs = np.zeros(4, np.int8)
    load().hps_m_bank_unword(word, _ptr(llrs, ctypes.c_int8))
    return llrs.astype(int)


def rate_recover(bank, cce, al, A, seed, construction):
    library = load()
    bank = np.ascontiguousarray(bank, dtype=np.int8)
    if bank.size != BANK_LLRS:
        raise ValueError("a bank holds 8192 LLRs")
    llr = np.zeros(N_MAX, np.int8)
    status = library.hps_m_rate_recover(
        _ptr(bank, ctypes.c_int8), cce, al, construction.K, A, seed, ctypes.byref(construction),
        _ptr(llr, ctypes.c_int8)
    )
    if status != 0:
        raise ValueError("hps_m_rate_recover refused its arguments")
    return llr[: construction.N].astype(int)


def has_symbol(name):
    return hasattr(load(), name)


# NOISE SOURCE

class Chan(ctypes.Structure):
    _fields_ = [
        ("a", ctypes.c_uint32 * 4),
        ("b", ctypes.c_uint32 * 4),
        ("draws", ctypes.c_uint64),
    ]


class Sigma(ctypes.Structure):
    _fields_ = [("mant", ctypes.c_uint32), ("shift", ctypes.c_int32)]


class ChanTables(ctypes.Structure):
    _fields_ = [
        ("ln_base", ctypes.c_uint32 * 256),
        ("ln_slope", ctypes.c_uint32 * 256),
        ("ln_exp", ctypes.c_uint32 * 33),
        ("sqrt_base", ctypes.c_uint32 * 192),
        ("sqrt_slope", ctypes.c_uint32 * 192),
        ("sin_base", ctypes.c_uint32 * 256),
        ("sin_slope", ctypes.c_uint32 * 256),
        ("sigma_mant", ctypes.c_uint32 * 101),
        ("sigma_shift", ctypes.c_int32 * 101),
        ("sigma_fine", ctypes.c_uint32 * 100),
    ]


_I32P = ctypes.POINTER(ctypes.c_int32)
_CHANP = ctypes.POINTER(Chan)

_PROTOTYPES.update({
    "hps_m_chan_tables": (ctypes.POINTER(ChanTables), []),
    "hps_m_chan_reset": (None, [_CHANP]),
    "hps_m_chan_xoshiro": (ctypes.c_uint32, [_U32P]),
    "hps_m_chan_radius": (ctypes.c_uint32, [ctypes.c_uint32]),
    "hps_m_chan_sinq": (ctypes.c_uint32, [ctypes.c_uint32]),
    "hps_m_chan_normal": (None, [ctypes.c_uint32, ctypes.c_uint32, _I32P, _I32P]),
    "hps_m_chan_sigma": (None, [ctypes.c_int, ctypes.POINTER(Sigma)]),
    "hps_m_chan_scale": (ctypes.c_int32, [ctypes.c_int32, ctypes.POINTER(Sigma)]),
    "hps_m_chan_draw": (None, [_CHANP, _I32P, _I32P]),
    "hps_m_chan_saturate": (ctypes.c_int16, [ctypes.c_int32]),
    "hps_m_chan_symbol": (None, [_CHANP, ctypes.POINTER(Sigma), ctypes.c_int, _I16P, _I16P]),
    "hps_m_chan_job": (None, [_CHANP, _I16P, ctypes.c_int, ctypes.c_int, ctypes.c_int, _I16P, _I32P]),
    "hps_m_chan_loopback": (ctypes.c_int, [_I32P, ctypes.c_int, ctypes.c_uint16, ctypes.c_int, _I8P]),
    "hps_m_chan_normals": (None, [_CHANP, ctypes.c_int, _I32P]),
})


def chan_new():
    chan = Chan()
    load().hps_m_chan_reset(ctypes.byref(chan))
    return chan


def chan_tables():
    tables = load().hps_m_chan_tables().contents
    return {name: list(getattr(tables, name)) for name, _ in ChanTables._fields_}


def chan_xoshiro(state):
    words = (ctypes.c_uint32 * 4)(*state)
    out = load().hps_m_chan_xoshiro(words)
    return int(out), list(words)


def chan_radius(a):
    return int(load().hps_m_chan_radius(a))


def chan_sinq(p):
    return int(load().hps_m_chan_sinq(p))


def chan_normal(a, b):
    g_i = ctypes.c_int32()
    g_q = ctypes.c_int32()
    load().hps_m_chan_normal(a, b, ctypes.byref(g_i), ctypes.byref(g_q))
    return g_i.value, g_q.value


def chan_sigma(snr):
    sigma = Sigma()
    load().hps_m_chan_sigma(snr, ctypes.byref(sigma))
    return sigma.mant, sigma.shift


def chan_scale(g, mant, shift):
    return int(load().hps_m_chan_scale(g, ctypes.byref(Sigma(mant, shift))))


def chan_normals(chan, count):
    g = np.zeros(2 * count, np.int32)
    load().hps_m_chan_normals(ctypes.byref(chan), count, _ptr(g, ctypes.c_int32))
    return g.astype(int)


def chan_saturate(v):
    return int(load().hps_m_chan_saturate(v))


def chan_symbol(chan, x, snr, noise_off=False):
    x = np.ascontiguousarray(x, dtype=np.int16)
    y = np.zeros(2, np.int16)
    sigma = Sigma()
    library = load()
    library.hps_m_chan_sigma(snr, ctypes.byref(sigma))
    library.hps_m_chan_symbol(ctypes.byref(chan), ctypes.byref(sigma), int(noise_off), _ptr(x, ctypes.c_int16),
                              _ptr(y, ctypes.c_int16))
    return y.astype(int)


def chan_job(chan, iq, snr, noise_off=False):
    # Returns the symbol stream y and the unsaturated components v
    iq = np.ascontiguousarray(iq, dtype=np.int16)
    y = np.zeros(iq.size, np.int16)
    v = np.zeros(iq.size, np.int32)
    load().hps_m_chan_job(ctypes.byref(chan), _ptr(iq, ctypes.c_int16), iq.size, snr, int(noise_off),
                          _ptr(y, ctypes.c_int16), _ptr(v, ctypes.c_int32))
    return y.astype(int), v.astype(int)


def chan_loopback(v, gain, cce, bank):
    v = np.ascontiguousarray(v, dtype=np.int32)
    if bank.dtype != np.int8 or bank.size != BANK_LLRS or not bank.flags["C_CONTIGUOUS"]:
        raise ValueError("the bank must be a contiguous int8 array of 8192 LLRs")
    status = load().hps_m_chan_loopback(_ptr(v, ctypes.c_int32), v.size, gain, cce, _ptr(bank, ctypes.c_int8))
    if status != 0:
        raise ValueError("hps_m_chan_loopback refused its arguments")


# LIST DECODER

SCL_LIST = 8


class SclPath(ctypes.Structure):
    _fields_ = [
        ("failed", ctypes.c_uint8),
        ("metric", ctypes.c_uint16),
        ("syndrome", ctypes.c_uint32),
        ("bits", ctypes.c_uint8 * K_MAX),
    ]


class SclSplit(ctypes.Structure):
    _fields_ = [
        ("selection", ctypes.c_int),
        ("leaf", ctypes.c_int),
        ("base", ctypes.c_uint32),
        ("prior", ctypes.c_uint32),
        ("least", ctypes.c_uint16),
        ("live", ctypes.c_uint8 * (2 * SCL_LIST)),
        ("wide", ctypes.c_uint16 * (2 * SCL_LIST)),
    ]


class SclResult(ctypes.Structure):
    _fields_ = [
        ("path", SclPath * SCL_LIST),
        ("leaves", ctypes.c_int),
        ("terminated", ctypes.c_int),
        ("saturations", ctypes.c_int),
        ("cycles", ctypes.c_int),
        ("split", SclSplit),
    ]


_LAYOUT_PROBE = """#include <stddef.h>
#include <stdio.h>
#include "hps_m_scl.h"
int main(void) {
  printf("%zu %zu %zu %zu %zu %zu %zu %zu %zu\\n", sizeof(hps_m_scl_result_t), sizeof(hps_m_scl_path_t),
         offsetof(hps_m_scl_path_t, failed), offsetof(hps_m_scl_path_t, metric),
         offsetof(hps_m_scl_path_t, syndrome), offsetof(hps_m_scl_path_t, bits),
         offsetof(hps_m_scl_result_t, leaves), offsetof(hps_m_scl_result_t, terminated),
         offsetof(hps_m_scl_result_t, saturations));
  return 0;
}
"""


def scl_layout_matches():
    # The result structures are mirrored here by hand, so their layout is
    # compared against the header before the decoder is called.
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    source = BUILD_DIR / f"scl_layout.{os.getpid()}.c"
    binary = BUILD_DIR / f"scl_layout.{os.getpid()}"
    source.write_text(_LAYOUT_PROBE)
    result = subprocess.run(["cc", "-O2", "-I", str(MODEL_DIR), "-o", str(binary), str(source)],
                            capture_output=True, text=True)
    source.unlink()
    if result.returncode != 0:
        return False, result.stderr
    output = subprocess.run([str(binary)], capture_output=True, text=True).stdout.split()
    binary.unlink()
    expected = [ctypes.sizeof(SclResult), ctypes.sizeof(SclPath), SclPath.failed.offset, SclPath.metric.offset,
                SclPath.syndrome.offset, SclPath.bits.offset, SclResult.leaves.offset,
                SclResult.terminated.offset, SclResult.saturations.offset]
    actual = [int(value) for value in output]
    return actual == expected, f"header layout {actual}, binding {expected}"


def scl_decode(llr, construction, A):
    library = load()
    function = library.hps_m_scl_decode
    function.restype = ctypes.c_int
    function.argtypes = [_I8P, ctypes.POINTER(Cons), ctypes.c_int, ctypes.POINTER(SclResult)]
    llr = np.ascontiguousarray(np.concatenate([llr, np.zeros(N_MAX - len(llr))]), dtype=np.int8)
    result = SclResult()
    status = function(_ptr(llr, ctypes.c_int8), ctypes.byref(construction), A, ctypes.byref(result))
    return status, result


# PBCH DECODE

BCH_HYPOTHESES = 8
BCH_DECODE_A = 32
STOP_POINTS = 3


class SclStop(ctypes.Structure):
    _fields_ = [
        ("count", ctypes.c_int),
        ("after", ctypes.c_uint16 * STOP_POINTS),
        ("threshold", ctypes.c_uint16 * STOP_POINTS),
    ]


class BchHypothesis(ctypes.Structure):
    _fields_ = [
        ("tried", ctypes.c_uint8),
        ("check", ctypes.c_uint8),
        ("passes", ctypes.c_uint8),
        ("winner", ctypes.c_int8),
        ("metric", ctypes.c_uint16),
        ("scrambled", ctypes.c_uint32),
        ("result", SclResult),
    ]


class BchResult(ctypes.Structure):
    _fields_ = [
        ("passes", ctypes.c_uint8),
        ("nu", ctypes.c_uint8),
        ("passed", ctypes.c_uint8),
        ("missing", ctypes.c_uint8),
        ("metric", ctypes.c_uint16),
        ("cycles", ctypes.c_int),
        ("scrambled", ctypes.c_uint32),
        ("payload", ctypes.c_uint32),
        ("hypothesis", BchHypothesis * BCH_HYPOTHESES),
    ]


class FbchHypothesis(ctypes.Structure):
    _fields_ = [
        ("tried", ctypes.c_uint8),
        ("check", ctypes.c_uint8),
        ("passes", ctypes.c_uint8),
        ("winner", ctypes.c_int8),
        ("metric", ctypes.c_double),
        ("scrambled", ctypes.c_uint32),
        ("leaves", ctypes.c_int),
    ]


class FbchResult(ctypes.Structure):
    _fields_ = [
        ("passes", ctypes.c_uint8),
        ("nu", ctypes.c_uint8),
        ("passed", ctypes.c_uint8),
        ("missing", ctypes.c_uint8),
        ("metric", ctypes.c_double),
        ("scrambled", ctypes.c_uint32),
        ("payload", ctypes.c_uint32),
        ("hypothesis", FbchHypothesis * BCH_HYPOTHESES),
    ]


class FsclPath(ctypes.Structure):
    _fields_ = [
        ("failed", ctypes.c_uint8),
        ("metric", ctypes.c_double),
        ("syndrome", ctypes.c_uint32),
        ("bits", ctypes.c_uint8 * K_MAX),
    ]


class FsclResult(ctypes.Structure):
    _fields_ = [
        ("path", FsclPath * SCL_LIST),
        ("leaves", ctypes.c_int),
        ("terminated", ctypes.c_int),
    ]


_BCH_LAYOUT_PROBE = """#include <stddef.h>
#include <stdio.h>
#include "hps_m_fscl.h"
#define AT(type, field) printf("%s.%s %zu\\n", #type, #field, offsetof(type, field))
#define SIZE(type) printf("%s %zu\\n", #type, sizeof(type))
int main(void) {
  SIZE(hps_m_scl_stop_t); SIZE(hps_m_bch_hypothesis_t); SIZE(hps_m_bch_result_t);
  SIZE(hps_m_fbch_hypothesis_t); SIZE(hps_m_fbch_result_t); SIZE(hps_m_fscl_path_t); SIZE(hps_m_fscl_result_t);
  AT(hps_m_scl_stop_t, threshold);
  AT(hps_m_bch_hypothesis_t, winner); AT(hps_m_bch_hypothesis_t, metric);
  AT(hps_m_bch_hypothesis_t, scrambled); AT(hps_m_bch_hypothesis_t, result);
  AT(hps_m_bch_result_t, metric); AT(hps_m_bch_result_t, cycles); AT(hps_m_bch_result_t, scrambled);
  AT(hps_m_bch_result_t, payload); AT(hps_m_bch_result_t, hypothesis);
  AT(hps_m_fbch_hypothesis_t, metric); AT(hps_m_fbch_hypothesis_t, scrambled); AT(hps_m_fbch_hypothesis_t, leaves);
  AT(hps_m_fbch_result_t, metric); AT(hps_m_fbch_result_t, scrambled); AT(hps_m_fbch_result_t, payload);
  AT(hps_m_fbch_result_t, hypothesis);
  AT(hps_m_fscl_path_t, metric); AT(hps_m_fscl_path_t, syndrome); AT(hps_m_fscl_path_t, bits);
  AT(hps_m_fscl_result_t, leaves); AT(hps_m_fscl_result_t, terminated);
  return 0;
}
"""

_BCH_MIRRORS = {
    "hps_m_scl_stop_t": SclStop, "hps_m_bch_hypothesis_t": BchHypothesis, "hps_m_bch_result_t": BchResult,
    "hps_m_fbch_hypothesis_t": FbchHypothesis, "hps_m_fbch_result_t": FbchResult,
    "hps_m_fscl_path_t": FsclPath, "hps_m_fscl_result_t": FsclResult,
}


def bch_layout_matches():
    # Compared with the headers, as for the list decoder result
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    source = BUILD_DIR / f"bch_layout.{os.getpid()}.c"
    binary = BUILD_DIR / f"bch_layout.{os.getpid()}"
    source.write_text(_BCH_LAYOUT_PROBE)
    result = subprocess.run(["cc", "-O2", "-I", str(MODEL_DIR), "-o", str(binary), str(source)],
                            capture_output=True, text=True)
    source.unlink()
    if result.returncode != 0:
        return False, result.stderr
    output = subprocess.run([str(binary)], capture_output=True, text=True).stdout.split()
    binary.unlink()
    actual = {name: int(value) for name, value in zip(output[::2], output[1::2])}
    expected = {}
    for name in actual:
        type_name, _, field = name.partition(".")
        mirror = _BCH_MIRRORS[type_name]
        expected[name] = getattr(mirror, field).offset if field else ctypes.sizeof(mirror)
    return bool(actual) and actual == expected, f"header layout {actual}, binding {expected}"


def _bind_bch(library):
    table = (
        ("hps_m_scl_decode_bch", ctypes.c_int,
         [_I8P, ctypes.POINTER(Cons), ctypes.POINTER(SclStop), ctypes.POINTER(SclResult)]),
        ("hps_m_bch_decode", ctypes.c_int,
         [_I8P, ctypes.c_int, ctypes.c_int, ctypes.c_uint, ctypes.c_int, ctypes.POINTER(SclStop),
          ctypes.POINTER(BchResult)]),
        ("hps_m_fbch_decode", ctypes.c_int,
         [ctypes.POINTER(ctypes.c_double), ctypes.c_int, ctypes.c_int, ctypes.c_uint, ctypes.c_int,
          ctypes.POINTER(FbchResult)]),
        ("hps_m_frate_recover_bch", None,
         [ctypes.POINTER(ctypes.c_double), ctypes.c_int, ctypes.c_int, ctypes.POINTER(Cons),
          ctypes.POINTER(ctypes.c_double)]),
        ("hps_m_fscl_decode_bch", ctypes.c_int,
         [ctypes.POINTER(ctypes.c_double), ctypes.POINTER(Cons), ctypes.POINTER(FsclResult)]),
        ("hps_m_stop_setup", None,
         [ctypes.POINTER(ctypes.c_uint16), ctypes.c_int, ctypes.c_int, ctypes.POINTER(SclStop)]),
    )
    for name, result, arguments in table:
        function = getattr(library, name)
        function.restype = result
        function.argtypes = arguments
    return library


def stop_reset(al, K):
    """The metric stop of the reset threshold table for (AL, K)"""
    library = _bind_bch(load())
    table = (ctypes.c_uint16 * (5 * 4 * STOP_POINTS)).in_dll(library, "hps_m_stop_reset")
    stop = SclStop()
    library.hps_m_stop_setup(table, al, K, ctypes.byref(stop))
    return stop


def scl_decode_bch(llr, construction, stop=None):
    library = _bind_bch(load())
    llr = np.ascontiguousarray(np.concatenate([llr, np.zeros(N_MAX - len(llr))]), dtype=np.int8)
    result = SclResult()
    live = library.hps_m_scl_decode_bch(_ptr(llr, ctypes.c_int8), ctypes.byref(construction),
                                        ctypes.byref(stop) if stop is not None else None, ctypes.byref(result))
    return live, result


def bch_decode(llr, cell, lmax, mask, missing=False, stop=None):
    """llr: the job's 864 LLRs as read; returns the status and the result"""
    library = _bind_bch(load())
    llr = np.ascontiguousarray(llr, dtype=np.int8)
    if llr.size != 864:
        raise ValueError("a PBCH job reads 864 LLRs")
    result = BchResult()
    status = library.hps_m_bch_decode(_ptr(llr, ctypes.c_int8), cell, lmax, mask, int(bool(missing)),
                                      ctypes.byref(stop) if stop is not None else None, ctypes.byref(result))
    return status, result


def fbch_decode(llr, cell, lmax, mask, missing=False):
    library = _bind_bch(load())
    llr = np.ascontiguousarray(llr, dtype=np.float64)
    if llr.size != 864:
        raise ValueError("a PBCH job reads 864 LLRs")
    result = FbchResult()
    status = library.hps_m_fbch_decode(_ptr(llr, ctypes.c_double), cell, lmax, mask, int(bool(missing)),
                                       ctypes.byref(result))
    return status, result


def frate_recover_bch(llr, cell, nu, construction):
    library = _bind_bch(load())
    llr = np.ascontiguousarray(llr, dtype=np.float64)
    out = np.zeros(N_MAX, np.float64)
    library.hps_m_frate_recover_bch(_ptr(llr, ctypes.c_double), cell, nu, ctypes.byref(construction),
                                    _ptr(out, ctypes.c_double))
    return out[: construction.N]


def fscl_decode_bch(llr, construction):
    library = _bind_bch(load())
    llr = np.ascontiguousarray(np.concatenate([llr, np.zeros(N_MAX - len(llr))]), dtype=np.float64)
    result = FsclResult()
    live = library.hps_m_fscl_decode_bch(_ptr(llr, ctypes.c_double), ctypes.byref(construction),
                                         ctypes.byref(result))
    return live, result


# UCI CODING

UCI_A_MIN = 12
UCI_A_MAX = 1706
UCI_K_MAX = 1023
UCI_N_MAX = 1024
UCI_E_MIN = 18
UCI_E_MAX = 8192
UCI_PAYLOAD_WORDS = 54
UCI_VALID, UCI_BAD_A, UCI_BAD_E, UCI_BAD_W, UCI_BAD_RATE = range(5)


class Ucons(ctypes.Structure):
    _fields_ = [
        ("K", ctypes.c_int32),
        ("E", ctypes.c_int32),
        ("n", ctypes.c_int32),
        ("N", ctypes.c_int32),
        ("mode", ctypes.c_int32),
        ("n_pc", ctypes.c_int32),
        ("n_pc_wm", ctypes.c_int32),
        ("info", ctypes.c_uint8 * UCI_N_MAX),
        ("pc", ctypes.c_uint8 * UCI_N_MAX),
        ("rm_frozen", ctypes.c_uint8 * UCI_N_MAX),
        ("info_pos", ctypes.c_uint16 * UCI_K_MAX),
    ]

    def info_set(self):
        return np.array(self.info_pos[: self.K], dtype=int)

    def info_map(self):
        return np.array(self.info[: self.N], dtype=int)

    def pc_set(self):
        return np.flatnonzero(np.array(self.pc[: self.N]))

    def rm_frozen_set(self):
        return np.flatnonzero(np.array(self.rm_frozen[: self.N]))

    def mode_name(self):
        return MODES[self.mode]


class Uci(ctypes.Structure):
    _fields_ = [
        ("A", ctypes.c_int32),
        ("E", ctypes.c_int32),
        ("W", ctypes.c_int32),
        ("C", ctypes.c_int32),
        ("filler", ctypes.c_int32),
        ("L", ctypes.c_int32),
        ("K", ctypes.c_int32),
        ("E_r", ctypes.c_int32),
        ("n_rnti", ctypes.c_uint16),
        ("n_id", ctypes.c_uint16),
        ("c_init", ctypes.c_uint32),
        ("cons", Ucons),
        ("c", (ctypes.c_uint8 * UCI_K_MAX) * 2),
        ("u", (ctypes.c_uint8 * UCI_N_MAX) * 2),
        ("d", (ctypes.c_uint8 * UCI_N_MAX) * 2),
        ("e", (ctypes.c_uint8 * UCI_E_MAX) * 2),
        ("g", ctypes.c_uint8 * UCI_E_MAX),
        ("f", ctypes.c_uint8 * UCI_E_MAX),
        ("iq", ctypes.c_int16 * UCI_E_MAX),
    ]

    def block(self, name, r, length):
        return np.array(getattr(self, name)[r][:length], dtype=int)

    def bits(self, name, length):
        return np.array(getattr(self, name)[:length], dtype=int)


_PROTOTYPES.update({
    "hps_m_uci_payload_from_words": (None, [_U32P, ctypes.c_int, _U8P]),
    "hps_m_uci_payload_to_words": (None, [_U8P, ctypes.c_int, _U32P]),
    "hps_m_uci_sizes": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.POINTER(Uci)]),
    "hps_m_uci_c_init": (ctypes.c_uint32, [ctypes.c_uint16, ctypes.c_uint16]),
    "hps_m_uci_crc": (None, [_U8P, ctypes.c_int, ctypes.c_int, _U8P]),
    "hps_m_uci_cons": (
        ctypes.c_int, [ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.POINTER(Ucons)]
    ),
    "hps_m_uci_polar_encode": (None, [_U8P, ctypes.POINTER(Ucons), _U8P, _U8P]),
    "hps_m_uci_rate_match": (ctypes.c_int, [_U8P, ctypes.POINTER(Ucons), _U8P]),
    "hps_m_uci_channel_interleave": (None, [_U8P, ctypes.c_int, _U8P]),
    "hps_m_uci_channel_deinterleave_index": (None, [ctypes.c_int, _I32P]),
    "hps_m_encode_uci": (
        ctypes.c_int,
        [_U8P, ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_uint16, ctypes.c_uint16, ctypes.POINTER(Uci)],
    ),
    "hps_m_uci_rate_recover": (ctypes.c_int, [_I8P, ctypes.POINTER(Uci), ctypes.c_int, _I8P]),
})


_UCI_LAYOUT_PROBE = """#include <stddef.h>
#include <stdio.h>
#include "hps_m_gen.h"
#define AT(type, field) printf("%s %zu\\n", #field, offsetof(type, field))
int main(void) {
  printf("ucons %zu\\nuci %zu\\n", sizeof(hps_m_ucons_t), sizeof(hps_m_uci_t));
  AT(hps_m_ucons_t, n_pc_wm); AT(hps_m_ucons_t, info); AT(hps_m_ucons_t, pc);
  AT(hps_m_ucons_t, rm_frozen); AT(hps_m_ucons_t, info_pos);
  AT(hps_m_uci_t, E_r); AT(hps_m_uci_t, n_rnti); AT(hps_m_uci_t, n_id); AT(hps_m_uci_t, c_init);
  AT(hps_m_uci_t, cons); AT(hps_m_uci_t, c); AT(hps_m_uci_t, u); AT(hps_m_uci_t, d); AT(hps_m_uci_t, e);
  AT(hps_m_uci_t, g); AT(hps_m_uci_t, f); AT(hps_m_uci_t, iq);
  return 0;
}
"""


def uci_layout_matches():
    # Compared with the header, as for the list decoder result
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    source = BUILD_DIR / f"uci_layout.{os.getpid()}.c"
    binary = BUILD_DIR / f"uci_layout.{os.getpid()}"
    source.write_text(_UCI_LAYOUT_PROBE)
    result = subprocess.run(["cc", "-O2", "-I", str(MODEL_DIR), "-o", str(binary), str(source)],
                            capture_output=True, text=True)
    source.unlink()
    if result.returncode != 0:
        return False, result.stderr
    output = subprocess.run([str(binary)], capture_output=True, text=True).stdout.split()
    binary.unlink()
    actual = {name: int(value) for name, value in zip(output[::2], output[1::2])}
    expected = {"ucons": ctypes.sizeof(Ucons), "uci": ctypes.sizeof(Uci)}
    for structure in (Ucons, Uci):
        for name, _ in structure._fields_:
            if name in actual and name not in expected:
                expected[name] = getattr(structure, name).offset
    return actual == expected, f"header layout {actual}, binding {expected}"


def uci_payload_from_words(words, A):
    library = load()
    words = np.ascontiguousarray(words, dtype=np.uint32)
    bits = np.zeros(A, np.uint8)
    library.hps_m_uci_payload_from_words(_ptr(words, ctypes.c_uint32), A, _ptr(bits, ctypes.c_uint8))
    return bits.astype(int)


def uci_payload_to_words(bits):
    library = load()
    bits = _u8(bits)
    words = np.zeros(UCI_PAYLOAD_WORDS, np.uint32)
    library.hps_m_uci_payload_to_words(_ptr(bits, ctypes.c_uint8), bits.size, _ptr(words, ctypes.c_uint32))
    return words


def uci_sizes(A, E, W):
    result = Uci()
    status = load().hps_m_uci_sizes(A, E, W, ctypes.byref(result))
    return status, result


def uci_c_init(n_rnti, n_id):
    return int(load().hps_m_uci_c_init(n_rnti, n_id))


def uci_crc(bits, L):
    bits = _u8(bits)
    crc = np.zeros(L, np.uint8)
    load().hps_m_uci_crc(_ptr(bits, ctypes.c_uint8), bits.size, L, _ptr(crc, ctypes.c_uint8))
    return crc.astype(int)


def uci_cons(K, E_r, n_pc=0, n_pc_wm=0):
    result = Ucons()
    status = load().hps_m_uci_cons(K, E_r, n_pc, n_pc_wm, ctypes.byref(result))
    return result if status == 0 else None


def uci_polar_encode(c, construction):
    c = _u8(c, UCI_K_MAX)
    u = np.zeros(UCI_N_MAX, np.uint8)
    d = np.zeros(UCI_N_MAX, np.uint8)
    load().hps_m_uci_polar_encode(_ptr(c, ctypes.c_uint8), ctypes.byref(construction), _ptr(u, ctypes.c_uint8),
                                  _ptr(d, ctypes.c_uint8))
    return u[: construction.N].astype(int), d[: construction.N].astype(int)


def uci_rate_match(d, construction):
    d = _u8(d, UCI_N_MAX)
    e = np.zeros(UCI_E_MAX, np.uint8)
    status = load().hps_m_uci_rate_match(_ptr(d, ctypes.c_uint8), ctypes.byref(construction),
                                         _ptr(e, ctypes.c_uint8))
    if status != 0:
        raise ValueError("hps_m_uci_rate_match refused its arguments")
    return e[: construction.E].astype(int)


def uci_channel_interleave(e):
    e = _u8(e)
    g = np.zeros(e.size, np.uint8)
    load().hps_m_uci_channel_interleave(_ptr(e, ctypes.c_uint8), e.size, _ptr(g, ctypes.c_uint8))
    return g.astype(int)


def uci_channel_deinterleave_index(E_r):
    index = np.zeros(E_r, np.int32)
    load().hps_m_uci_channel_deinterleave_index(E_r, _ptr(index, ctypes.c_int32))
    return index.astype(int)


def encode_uci(payload, E, W, n_rnti, n_id):
    payload = _u8(payload)
    result = Uci()
    status = load().hps_m_encode_uci(_ptr(payload, ctypes.c_uint8), payload.size, E, W, n_rnti, n_id,
                                     ctypes.byref(result))
    return status, result


def uci_rate_recover(bank, job, block):
    bank = np.ascontiguousarray(bank, dtype=np.int8)
    if bank.size != BANK_LLRS:
        raise ValueError("a bank holds 8192 LLRs")
    llr = np.zeros(UCI_N_MAX, np.int8)
    status = load().hps_m_uci_rate_recover(_ptr(bank, ctypes.c_int8), ctypes.byref(job), block,
                                           _ptr(llr, ctypes.c_int8))
    if status != 0:
        raise ValueError("hps_m_uci_rate_recover refused its arguments")
    return llr[: job.cons.N].astype(int)


# PBCH CODING

BCH_A = 32
BCH_K = BCH_A + CRC_LEN
BCH_E = 864
BCH_CELL_MAX = 1007
(BCH_VALID, BCH_BAD_CELL, BCH_BAD_LMAX, BCH_BAD_SSB, BCH_BAD_KSSB, BCH_BAD_MASK,
 BCH_BAD_W) = range(7)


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


class BchCode(ctypes.Structure):
    _fields_ = [
        ("nu", ctypes.c_int32),
        ("payload", ctypes.c_uint32),
        ("interleaved", ctypes.c_uint32),
        ("mask", ctypes.c_uint32),
        ("scrambled", ctypes.c_uint32),
        ("cons", Cons),
        ("c", ctypes.c_uint8 * BCH_K),
        ("c_il", ctypes.c_uint8 * BCH_K),
        ("d", ctypes.c_uint8 * N_MAX),
        ("e", ctypes.c_uint8 * BCH_E),
        ("f", ctypes.c_uint8 * BCH_E),
        ("iq", ctypes.c_int16 * BCH_E),
    ]

    def bits(self, name, length):
        return np.array(getattr(self, name)[:length], dtype=int)


_PROTOTYPES.update({
    "hps_m_gold_at": (None, [ctypes.c_uint32, ctypes.c_int, ctypes.c_int, _U8P]),
    "hps_m_bch_check": (ctypes.c_int, [ctypes.POINTER(BchJob), ctypes.c_int]),
    "hps_m_bch_dec_check": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_int]),
    "hps_m_bch_payload": (ctypes.c_uint32, [ctypes.POINTER(BchJob)]),
    "hps_m_bch_interleave": (ctypes.c_uint32, [ctypes.c_uint32, ctypes.c_int]),
    "hps_m_bch_deinterleave": (ctypes.c_uint32, [ctypes.c_uint32, ctypes.c_int]),
    "hps_m_bch_mask": (ctypes.c_uint32, [ctypes.c_uint32, ctypes.c_int, ctypes.c_int]),
    "hps_m_bch_crc": (ctypes.c_uint32, [ctypes.c_uint32]),
    "hps_m_bch_cprime": (None, [ctypes.POINTER(BchJob), _U8P]),
    "hps_m_bch_nu": (ctypes.c_int, [ctypes.c_int, ctypes.c_int]),
    "hps_m_encode_bch": (ctypes.c_int, [ctypes.POINTER(BchJob), ctypes.POINTER(BchCode)]),
    "hps_m_bch_unscramble": (ctypes.c_uint32, [ctypes.c_uint32, ctypes.c_int, ctypes.c_int]),
    "hps_m_bch_rate_recover": (
        ctypes.c_int,
        [_I8P, ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.POINTER(Cons), _I8P],
    ),
})


def bch_job(mib=0, sfn4=0, hrf=0, ssb=0, kssb=0, lmax=8, cell=0):
    return BchJob(mib, sfn4, hrf, ssb, kssb, lmax, cell)


def gold_at(seed, start, length):
    c = np.zeros(length, np.uint8)
    load().hps_m_gold_at(seed, start, length, _ptr(c, ctypes.c_uint8))
    return c.astype(int)


def bch_check(job, W):
    return int(load().hps_m_bch_check(ctypes.byref(job), W))


def bch_dec_check(cell, lmax, mask, W):
    return int(load().hps_m_bch_dec_check(cell, lmax, mask, W))


def bch_payload(job):
    return int(load().hps_m_bch_payload(ctypes.byref(job)))


def bch_interleave(payload, lmax):
    return int(load().hps_m_bch_interleave(payload, lmax))


def bch_deinterleave(interleaved, lmax):
    return int(load().hps_m_bch_deinterleave(interleaved, lmax))


def bch_mask(interleaved, cell, lmax):
    return int(load().hps_m_bch_mask(interleaved, cell, lmax))


def bch_crc(scrambled):
    return int(load().hps_m_bch_crc(scrambled))


def bch_cprime(job):
    cprime = np.zeros(BCH_K, np.uint8)
    load().hps_m_bch_cprime(ctypes.byref(job), _ptr(cprime, ctypes.c_uint8))
    return cprime.astype(int)


def bch_nu(ssb, lmax):
    return int(load().hps_m_bch_nu(ssb, lmax))


def encode_bch(job):
    result = BchCode()
    status = load().hps_m_encode_bch(ctypes.byref(job), ctypes.byref(result))
    return status, result


def bch_unscramble(scrambled, cell, lmax):
    return int(load().hps_m_bch_unscramble(scrambled, cell, lmax))


def bch_rate_recover(bank, W, cell, nu, construction):
    bank = np.ascontiguousarray(bank, dtype=np.int8)
    if bank.size != BANK_LLRS:
        raise ValueError("a bank holds 8192 LLRs")
    llr = np.zeros(N_MAX, np.int8)
    status = load().hps_m_bch_rate_recover(_ptr(bank, ctypes.c_int8), W, cell, nu, ctypes.byref(construction),
                                           _ptr(llr, ctypes.c_int8))
    if status != 0:
        raise ValueError("hps_m_bch_rate_recover refused its arguments")
    return llr[: construction.N].astype(int)
