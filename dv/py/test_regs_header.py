#!/usr/bin/env python3
"""Check sw/hps_regs.h against the register map and widths in rtl/pkg/hps_pkg.sv."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "hps_regs.h"
PACKAGE = ROOT / "rtl" / "pkg" / "hps_pkg.sv"


def sv_literal(text):
    """Value of a SystemVerilog number such as 12'h0FC, 32'h4850_5301 or 64."""
    text = text.replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdbo])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
        return int(match.group(3), base)
    return int(text)


def read_package(path):
    params = {}
    pattern = re.compile(r"localparam\s+(?:int\s+unsigned|int\s+signed|int|logic\s*\[[^\]]*\]|logic)?"
                         r"\s*(\w+)\s*=\s*([^;]+);")
    for line in path.read_text().splitlines():
        line = line.split("//")[0]
        match = pattern.search(line)
        if not match:
            continue
        name, expr = match.group(1), match.group(2).strip()
        expr = re.sub(r"\d*'[hdbo][0-9a-fA-F_]+", lambda m: str(sv_literal(m.group(0))), expr)
        # SystemVerilog divides integer parameters without a remainder
        expr = expr.replace("/", "//")
        try:
            params[name] = eval(expr, {"__builtins__": {}}, dict(params))
        except (NameError, SyntaxError):
            continue
    return params


def read_header(path):
    defines = {}
    for line in path.read_text().splitlines():
        match = re.match(r"#define\s+(\w+)(\(([^)]*)\))?\s+(.+?)\s*(/\*.*)?$", line)
        if not match or match.group(1).endswith("_H"):
            continue
        name, args, body = match.group(1), match.group(3), match.group(4)
        body = re.sub(r"\b(0x[0-9a-fA-F]+|\d+)u(ll)?\b", r"\1", body)
        body = body.replace("/", "//")
        if args is not None:
            arg_names = [arg.strip() for arg in args.split(",")]
            defines[name] = eval("lambda " + ",".join(arg_names) + ": " + body)
        else:
            defines[name] = body
    resolved = {}
    for name, value in defines.items():
        if callable(value):
            resolved[name] = value
    for _ in range(4):
        for name, value in defines.items():
            if not callable(value) and name not in resolved:
                try:
                    resolved[name] = eval(value, {"__builtins__": {}}, dict(resolved))
                except NameError:
                    pass
    return resolved


def read_k_bins(path):
    """Lower K bounds of the metric-stop bins, from stop_k_bin in the package."""
    bounds = re.findall(r"if \(k < KW'\((\d+)\)\) return StopKBinW'\((\d+)\);", path.read_text())
    return [(int(k), int(bin_index)) for k, bin_index in bounds]


def package_k_bin(bounds, k):
    for limit, bin_index in bounds:
        if k < limit:
            return bin_index
    return len(bounds)


def type_width(path, kind, params):
    """Width of a one-bit logic, an enum or a packed struct of the package."""
    if kind == "logic":
        return 1
    text = path.read_text()
    match = re.search(r"typedef enum logic(?:\s*\[([^:\]]+):0\])?\s*\{[^{}]*\}\s*" + kind + r"\s*;", text)
    if match:
        if not match.group(1):
            return 1
        return eval(match.group(1), {"__builtins__": {}}, dict(params)) + 1
    fields = read_struct(path, kind, params)
    if fields is None:
        return None
    return sum(width for _, width in fields.values())


def enum_values(path, name):
    """Values of the members of an enum of the package, by member name."""
    match = re.search(r"typedef enum logic[^{]*\{([^{}]*)\}\s*" + name + r"\s*;", path.read_text())
    if not match:
        return {}
    return {member: int(value) for member, value in
            re.findall(r"(\w+)\s*=\s*\d+'d(\d+)", match.group(1))}


def read_struct(path, name, params):
    """Fields of a packed struct of the package as (name, low bit, width), first field at the top."""
    text = path.read_text()
    match = re.search(r"typedef struct packed \{([^{}]*)\}\s*" + name + r"\s*;", text)
    if not match:
        return None
    fields = []
    for line in match.group(1).splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        field = re.fullmatch(r"(\w+)\s*(?:\[([^:\]]+):0\])?\s*(\w+);", line)
        if not field:
            return None
        kind, top, field_name = field.groups()
        if top is not None:
            width = eval(top.replace("/", "//"), {"__builtins__": {}}, dict(params)) + 1
        else:
            width = type_width(path, kind, params)
        if width is None:
            return None
        fields.append((field_name, width))
    placed = []
    low = sum(width for _, width in fields)
    for field_name, width in fields:
        low -= width
        placed.append((field_name, low, width))
    return {field_name: (low, width) for field_name, low, width in placed}


def bit_count(mask):
    return bin(mask).count("1")


def contiguous(mask):
    if mask == 0:
        return False
    low = mask & -mask
    return ((mask + low) & mask) == 0


class Checker:
    def __init__(self, header, package):
        self.header = header
        self.package = package
        self.used = set()
        self.passed = 0
        self.failed = 0

    def h(self, name):
        self.used.add(name)
        return self.header[name]

    def p(self, name):
        return self.package[name]

    def check(self, what, ok):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {what}")

    def equal(self, what, seen, want):
        self.check(f"{what}: header {seen:#x}, package {want:#x}", seen == want)


def main():
    header = read_header(HEADER)
    package = read_package(PACKAGE)
    c = Checker(header, package)

    # Offsets
    offsets = {
        "HPS_ID": "RegId", "HPS_STATUS": "RegStatus", "HPS_IRQ_STATUS": "RegIrqStatus",
        "HPS_IRQ_ENABLE": "RegIrqEnable", "HPS_SLOT": "RegSlot", "HPS_SLOT_LOAD": "RegSlotLoad",
        "HPS_EPOCH": "RegEpoch", "HPS_COMMIT": "RegCommit", "HPS_ABORT": "RegAbort",
        "HPS_GAIN": "RegGain", "HPS_LLR_DROP_COUNT": "RegLlrDropCount",
        "HPS_OVERRUN_COUNT": "RegOverrunCount", "HPS_LATE_COUNT": "RegLateCount",
        "HPS_SEQUENCE": "RegSequence", "HPS_TABLE_FULL_COUNT": "RegTableFullCount",
        "HPS_HITS_DROPPED_COUNT": "RegHitsDroppedCount", "HPS_GEN_PUSH": "RegGenPush",
        "HPS_SRCH_PUSH": "RegSrchPush",
    }
    for name, param in offsets.items():
        c.equal(name, c.h(name), c.p(param))
    c.equal("HPS_GEN_DESC(0)", c.h("HPS_GEN_DESC")(0), c.p("RegGenDesc"))
    c.equal("HPS_SRCH_DESC(0)", c.h("HPS_SRCH_DESC")(0), c.p("RegSrchDesc"))
    c.equal("HPS_SHADOW_UE(0)", c.h("HPS_SHADOW_UE")(0), c.p("RegShadowUe"))
    c.equal("HPS_ACTIVE_UE(0)", c.h("HPS_ACTIVE_UE")(0), c.p("RegActiveUe"))
    c.equal("UE stride", c.h("HPS_SHADOW_UE")(1) - c.h("HPS_SHADOW_UE")(0), c.p("UeStride"))
    c.equal("active UE stride", c.h("HPS_ACTIVE_UE")(1) - c.h("HPS_ACTIVE_UE")(0), c.p("UeStride"))
    c.equal("GEN_DESC stride", c.h("HPS_GEN_DESC")(1) - c.h("HPS_GEN_DESC")(0), 4)
    c.equal("SRCH_DESC stride", c.h("HPS_SRCH_DESC")(1) - c.h("HPS_SRCH_DESC")(0), 4)
    c.equal("HPS_UCI_PAYLOAD(0)", c.h("HPS_UCI_PAYLOAD")(0), c.p("RegUciPayload"))
    c.equal("UCI_PAYLOAD stride", c.h("HPS_UCI_PAYLOAD")(1) - c.h("HPS_UCI_PAYLOAD")(0), 4)

    # Sizes and fixed values
    c.equal("HPS_GEN_DESC_WORDS", c.h("HPS_GEN_DESC_WORDS"), c.p("GenDescWords"))
    c.equal("HPS_SRCH_DESC_WORDS", c.h("HPS_SRCH_DESC_WORDS"), c.p("SrchDescWords"))
    c.equal("GEN_PUSH after the words", c.h("HPS_GEN_DESC")(c.h("HPS_GEN_DESC_WORDS")),
            c.p("RegGenPush"))
    c.equal("SRCH_PUSH after the words", c.h("HPS_SRCH_DESC")(c.h("HPS_SRCH_DESC_WORDS")),
            c.p("RegSrchPush"))
    c.equal("HPS_UE_COUNT", c.h("HPS_UE_COUNT"), c.p("UeNum"))
    c.equal("HPS_UE_WORDS", c.h("HPS_UE_WORDS"), c.p("UeWords"))
    c.equal("HPS_QUEUE_DEPTH", c.h("HPS_QUEUE_DEPTH"), c.p("QueueDepth"))
    c.equal("HPS_ID_VALUE", c.h("HPS_ID_VALUE"), c.p("IdValue"))
    c.equal("HPS_GAIN_RESET", c.h("HPS_GAIN_RESET"), c.p("GainReset"))
    c.check("UE record fits its stride", c.h("HPS_UE_WORDS") * 4 <= c.p("UeStride"))

    # UCI sizes and the payload staging area
    for name, param in {"HPS_UCI_A_MIN": "UciAMin", "HPS_UCI_A_MAX": "UciAMax",
                        "HPS_UCI_N_MAX": "UciNMax", "HPS_UCI_K_MAX": "UciKMax",
                        "HPS_UCI_E_MIN": "UciEMin", "HPS_UCI_E_MAX": "UciEMax",
                        "HPS_UCI_PAYLOAD_BITS": "UciPayloadBits",
                        "HPS_UCI_PAYLOAD_WORDS": "UciPayloadRegs",
                        "HPS_UCI_PAYLOAD_ENTRIES": "UciPayloadEntries"}.items():
        c.equal(name, c.h(name), c.p(param))
    c.equal("payload words hold the payload bits", c.h("HPS_UCI_PAYLOAD_WORDS") * 32,
            c.h("HPS_UCI_PAYLOAD_BITS"))
    c.check("payload staging holds HPS_UCI_A_MAX bits",
            c.h("HPS_UCI_A_MAX") <= c.h("HPS_UCI_PAYLOAD_BITS"))
    payload_end = c.h("HPS_UCI_PAYLOAD")(c.h("HPS_UCI_PAYLOAD_WORDS"))
    c.check("payload staging lies between the search push and the UE records",
            c.h("HPS_UCI_PAYLOAD")(0) > c.h("HPS_SRCH_PUSH") and payload_end <= c.h("HPS_SHADOW_UE")(0))
    c.check("A, K, E and N fit their package widths",
            c.h("HPS_UCI_A_MAX") < 1 << c.p("UciAW") and c.h("HPS_UCI_K_MAX") < 1 << c.p("UciKW")
            and c.h("HPS_UCI_E_MAX") < 1 << c.p("UciEW")
            and c.h("HPS_UCI_N_MAX") == 1 << c.p("UciNLog2Max"))

    # Metric-stop threshold tables
    shadow_stop = c.h("HPS_SHADOW_STOP")
    active_stop = c.h("HPS_ACTIVE_STOP")
    c.equal("HPS_SHADOW_STOP(0, 0, 0)", shadow_stop(0, 0, 0), c.p("RegShadowStop"))
    c.equal("HPS_ACTIVE_STOP(0, 0, 0)", active_stop(0, 0, 0), c.p("RegActiveStop"))
    for name, table in (("shadow", shadow_stop), ("active", active_stop)):
        c.equal(f"{name} stop AL stride", table(1, 0, 0) - table(0, 0, 0), c.p("StopAlStride"))
        c.equal(f"{name} stop bin stride", table(0, 1, 0) - table(0, 0, 0), c.p("StopBinStride"))
        c.equal(f"{name} stop point stride", table(0, 0, 1) - table(0, 0, 0), 4)
    c.equal("HPS_STOP_AL_CODES", c.h("HPS_STOP_AL_CODES"), c.p("AlNum"))
    c.equal("HPS_STOP_K_BINS", c.h("HPS_STOP_K_BINS"), c.p("StopKBins"))
    c.equal("HPS_STOP_POINTS", c.h("HPS_STOP_POINTS"), c.p("StopPoints"))
    c.equal("HPS_STOP_OFF", c.h("HPS_STOP_OFF"), c.p("StopOff"))
    last_al = c.h("HPS_STOP_AL_CODES") - 1
    last_bin = c.h("HPS_STOP_K_BINS") - 1
    last_point = c.h("HPS_STOP_POINTS") - 1
    c.check("checkpoints fit a bin", 4 * c.h("HPS_STOP_POINTS") <= c.p("StopBinStride"))
    c.check("bins fit an AL code",
            c.h("HPS_STOP_K_BINS") * c.p("StopBinStride") <= c.p("StopAlStride"))
    c.check("shadow table ends before the active table",
            shadow_stop(last_al, last_bin, last_point) < active_stop(0, 0, 0))
    c.check("active table fits the address space",
            active_stop(last_al, last_bin, last_point) + 4 <= 1 << c.p("ApbAddrW"))
    c.check("threshold tables lie above the UE records",
            shadow_stop(0, 0, 0) >= c.h("HPS_ACTIVE_UE")(c.h("HPS_UE_COUNT")))
    bounds = read_k_bins(PACKAGE)
    c.check("stop_k_bin found in the package", len(bounds) == c.p("StopKBins") - 1)
    k_bin = c.h("HPS_STOP_K_BIN")
    wrong = [k for k in range(c.p("KMin"), c.p("KMax") + 1) if k_bin(k) != package_k_bin(bounds, k)]
    c.check(f"HPS_STOP_K_BIN matches stop_k_bin for every K (differs at {wrong[:4]})", not wrong)

    # Interrupt bits
    irq_bits = {
        "HPS_IRQ_PUSH_FULL": "IrqPushFull", "HPS_IRQ_LLR_DROP": "IrqLlrDrop",
        "HPS_IRQ_LATE_COMMIT": "IrqLateCommit", "HPS_IRQ_OVERRUN": "IrqOverrun",
        "HPS_IRQ_ADDR_ERROR": "IrqAddrError", "HPS_IRQ_TABLE_FULL": "IrqTableFull",
        "HPS_IRQ_HITS_DROPPED": "IrqHitsDropped",
    }
    for name, param in irq_bits.items():
        c.equal(name, c.h(name), 1 << c.p(param))
    c.equal("HPS_IRQ_ALL", c.h("HPS_IRQ_ALL"), (1 << c.p("IrqW")) - 1)

    # UE record word offsets
    for name, param in {"HPS_UE_CTRL": "UeCtrl", "HPS_UE_NRNTI": "UeNrnti",
                        "HPS_UE_RNTI01": "UeRnti01", "HPS_UE_RNTI23": "UeRnti23",
                        "HPS_UE_SIZES": "UeSizes", "HPS_UE_UCI": "UeUci"}.items():
        c.equal(name, c.h(name), c.p(param))

    # Field widths: mask name, shift name or None, width in the package
    count_w = c.p("QueueIdxW") + 1
    fields = [
        ("HPS_STATUS_GEN_COUNT_MASK", "HPS_STATUS_GEN_COUNT_SHIFT", count_w),
        ("HPS_STATUS_SRCH_COUNT_MASK", "HPS_STATUS_SRCH_COUNT_SHIFT", count_w),
        ("HPS_SLOT_VALUE_MASK", None, c.p("SlotW")),
        ("HPS_SLOT_LOAD_VALUE_MASK", None, c.p("SlotW")),
        ("HPS_EPOCH_MASK", None, c.p("EpochW")),
        ("HPS_COMMIT_TARGET_MASK", None, c.p("SlotW")),
        ("HPS_ABORT_SLOT_MASK", None, c.p("SlotW")),
        ("HPS_GAIN_MASK", None, c.p("GainW")),
        ("HPS_SEQUENCE_GEN_MASK", "HPS_SEQUENCE_GEN_SHIFT", c.p("SeqW")),
        ("HPS_SEQUENCE_SRCH_MASK", "HPS_SEQUENCE_SRCH_SHIFT", c.p("SeqW")),
        ("HPS_UE_CTRL_RNTI_VALID_MASK", "HPS_UE_CTRL_RNTI_VALID_SHIFT", c.p("RntiNum")),
        ("HPS_UE_CTRL_N_ID_MASK", "HPS_UE_CTRL_N_ID_SHIFT", c.p("NidW")),
        ("HPS_UE_NRNTI_MASK", None, c.p("RntiW")),
        ("HPS_UE_RNTI_LO_MASK", "HPS_UE_RNTI_LO_SHIFT", c.p("RntiW")),
        ("HPS_UE_RNTI_HI_MASK", "HPS_UE_RNTI_HI_SHIFT", c.p("RntiW")),
        ("HPS_UE_SIZE0_MASK", "HPS_UE_SIZE0_SHIFT", c.p("AW")),
        ("HPS_UE_SIZE1_MASK", "HPS_UE_SIZE1_SHIFT", c.p("AW")),
        ("HPS_GEN_W5_SLOT_MASK", "HPS_GEN_W5_SLOT_SHIFT", c.p("SlotW")),
        ("HPS_GEN_W5_A_MASK", "HPS_GEN_W5_A_SHIFT", c.p("AW")),
        ("HPS_GEN_W6_RNTI_MASK", "HPS_GEN_W6_RNTI_SHIFT", c.p("RntiW")),
        ("HPS_GEN_W6_UE_MASK", "HPS_GEN_W6_UE_SHIFT", c.p("UeW")),
        ("HPS_GEN_W6_AL_MASK", "HPS_GEN_W6_AL_SHIFT", c.p("AlCodeW")),
        ("HPS_GEN_W6_CCE_MASK", "HPS_GEN_W6_CCE_SHIFT", c.p("CceW")),
        ("HPS_GEN_W7_SNR_MASK", "HPS_GEN_W7_SNR_SHIFT", c.p("SnrW")),
        ("HPS_SRCH_W0_SLOT_MASK", "HPS_SRCH_W0_SLOT_SHIFT", c.p("SlotW")),
        ("HPS_SRCH_W0_UE_MASK", "HPS_SRCH_W0_UE_SHIFT", c.p("UeW")),
        ("HPS_SRCH_W1_COUNT_MASK", None, c.p("CandCountW")),
        ("HPS_SRCH_CCE_MASK", None, c.p("CceW")),
        ("HPS_STOP_THRESHOLD_MASK", None, c.p("PmBaseW")),
        ("HPS_UE_UCI_RNTI_MASK", "HPS_UE_UCI_RNTI_SHIFT", c.p("RntiW")),
        ("HPS_UE_UCI_NID_MASK", "HPS_UE_UCI_NID_SHIFT", c.p("NidW")),
        ("HPS_UGEN_W5_SLOT_MASK", "HPS_UGEN_W5_SLOT_SHIFT", c.p("SlotW")),
        ("HPS_UGEN_W5_A_MASK", "HPS_UGEN_W5_A_SHIFT", c.p("UciAW")),
        ("HPS_UGEN_W6_E_MASK", "HPS_UGEN_W6_E_SHIFT", c.p("UciEW")),
        ("HPS_UGEN_W6_UE_MASK", "HPS_UGEN_W6_UE_SHIFT", c.p("UeW")),
        ("HPS_UGEN_W6_LLR_WORD_MASK", "HPS_UGEN_W6_LLR_WORD_SHIFT", c.p("WordAddrW")),
        ("HPS_UDEC_W1_A_MASK", "HPS_UDEC_W1_A_SHIFT", c.p("UciAW")),
        ("HPS_UDEC_W1_E_MASK", "HPS_UDEC_W1_E_SHIFT", c.p("UciEW")),
        ("HPS_UDEC_W2_LLR_WORD_MASK", "HPS_UDEC_W2_LLR_WORD_SHIFT", c.p("WordAddrW")),
        ("HPS_GEN_W7_KIND_MASK", "HPS_GEN_W7_KIND_SHIFT", c.p("KindW")),
        ("HPS_SRCH_W0_KIND_MASK", "HPS_SRCH_W0_KIND_SHIFT", c.p("KindW")),
        ("HPS_BGEN_W0_MIB_MASK", "HPS_BGEN_W0_MIB_SHIFT", c.p("PbchMibW")),
        ("HPS_BGEN_W5_SLOT_MASK", "HPS_BGEN_W5_SLOT_SHIFT", c.p("SlotW")),
        ("HPS_BGEN_W5_SFN4_MASK", "HPS_BGEN_W5_SFN4_SHIFT", c.p("PbchSfn4W")),
        ("HPS_BGEN_W5_SSB_MASK", "HPS_BGEN_W5_SSB_SHIFT", c.p("PbchSsbW")),
        ("HPS_BGEN_W5_LMAX_MASK", "HPS_BGEN_W5_LMAX_SHIFT", 2),
        ("HPS_BGEN_W6_CELL_MASK", "HPS_BGEN_W6_CELL_SHIFT", c.p("PbchCellW")),
        ("HPS_BGEN_W6_LLR_WORD_MASK", "HPS_BGEN_W6_LLR_WORD_SHIFT", c.p("WordAddrW")),
        ("HPS_BDEC_W1_CELL_MASK", "HPS_BDEC_W1_CELL_SHIFT", c.p("PbchCellW")),
        ("HPS_BDEC_W1_LMAX_MASK", "HPS_BDEC_W1_LMAX_SHIFT", 2),
        ("HPS_BDEC_W1_MASK_MASK", "HPS_BDEC_W1_MASK_SHIFT", c.p("PbchNuNum")),
        ("HPS_BDEC_W2_LLR_WORD_MASK", "HPS_BDEC_W2_LLR_WORD_SHIFT", c.p("WordAddrW")),
    ]
    for mask_name, shift_name, width in fields:
        mask = c.h(mask_name)
        c.check(f"{mask_name} is contiguous and within 32 bits", contiguous(mask) and mask < 1 << 32)
        c.equal(f"{mask_name} width", bit_count(mask), width)
        if shift_name is not None:
            c.equal(f"{shift_name}", c.h(shift_name), (mask & -mask).bit_length() - 1)

    # UCI report beats against the packed structs of the package
    report_fields = [
        ("rpt_ugen_t", "symbols", "HPS_RPT_UGEN_SYMBOLS_MASK", "HPS_RPT_UGEN_SYMBOLS_SHIFT"),
        ("rpt_ugen_t", "a", "HPS_RPT_UGEN_A_MASK", "HPS_RPT_UGEN_A_SHIFT"),
        ("rpt_ugen_t", "e", "HPS_RPT_UGEN_E_MASK", "HPS_RPT_UGEN_E_SHIFT"),
        ("rpt_ugen_t", "llr_word", "HPS_RPT_UGEN_LLR_WORD_MASK", "HPS_RPT_UGEN_LLR_WORD_SHIFT"),
        ("rpt_udec_t", "a", "HPS_RPT_UDEC_A_MASK", "HPS_RPT_UDEC_A_SHIFT"),
        ("rpt_udec_t", "e", "HPS_RPT_UDEC_E_MASK", "HPS_RPT_UDEC_E_SHIFT"),
        ("rpt_udec_t", "llr_word", "HPS_RPT_UDEC_LLR_WORD_MASK", "HPS_RPT_UDEC_LLR_WORD_SHIFT"),
        ("rpt_udec_t", "two_blocks", "HPS_RPT_UDEC_TWO_BLOCKS", None),
        ("rpt_udec_t", "pass0", "HPS_RPT_UDEC_PASS0", None),
        ("rpt_udec_t", "pass1", "HPS_RPT_UDEC_PASS1", None),
        ("rpt_udec_blocks_t", "metric0", "HPS_RPT_UDEC_METRIC0_MASK", "HPS_RPT_UDEC_METRIC0_SHIFT"),
        ("rpt_udec_blocks_t", "cycles0", "HPS_RPT_UDEC_CYCLES0_MASK", "HPS_RPT_UDEC_CYCLES0_SHIFT"),
        ("rpt_udec_blocks_t", "metric1", "HPS_RPT_UDEC_METRIC1_MASK", "HPS_RPT_UDEC_METRIC1_SHIFT"),
        ("rpt_udec_blocks_t", "cycles1", "HPS_RPT_UDEC_CYCLES1_MASK", "HPS_RPT_UDEC_CYCLES1_SHIFT"),
        ("rpt_udec_t", "missing0", "HPS_RPT_UDEC_MISSING0", None),
        ("rpt_udec_t", "missing1", "HPS_RPT_UDEC_MISSING1", None),
        ("rpt_bgen_t", "symbols", "HPS_RPT_BGEN_SYMBOLS_MASK", "HPS_RPT_BGEN_SYMBOLS_SHIFT"),
        ("rpt_bgen_t", "cell_id", "HPS_RPT_BGEN_CELL_MASK", "HPS_RPT_BGEN_CELL_SHIFT"),
        ("rpt_bgen_t", "lmax", "HPS_RPT_BGEN_LMAX_MASK", "HPS_RPT_BGEN_LMAX_SHIFT"),
        ("rpt_bgen_t", "ssb", "HPS_RPT_BGEN_SSB_MASK", "HPS_RPT_BGEN_SSB_SHIFT"),
        ("rpt_bgen_t", "llr_word", "HPS_RPT_BGEN_LLR_WORD_MASK", "HPS_RPT_BGEN_LLR_WORD_SHIFT"),
        ("rpt_bdec_t", "cell_id", "HPS_RPT_BDEC_CELL_MASK", "HPS_RPT_BDEC_CELL_SHIFT"),
        ("rpt_bdec_t", "lmax", "HPS_RPT_BDEC_LMAX_MASK", "HPS_RPT_BDEC_LMAX_SHIFT"),
        ("rpt_bdec_t", "mask", "HPS_RPT_BDEC_MASK_MASK", "HPS_RPT_BDEC_MASK_SHIFT"),
        ("rpt_bdec_t", "llr_word", "HPS_RPT_BDEC_LLR_WORD_MASK", "HPS_RPT_BDEC_LLR_WORD_SHIFT"),
        ("rpt_bdec_t", "pass", "HPS_RPT_BDEC_PASS", None),
        ("rpt_bdec_t", "nu", "HPS_RPT_BDEC_NU_MASK", "HPS_RPT_BDEC_NU_SHIFT"),
        ("rpt_bdec_t", "passed", "HPS_RPT_BDEC_PASSED_MASK", "HPS_RPT_BDEC_PASSED_SHIFT"),
        ("rpt_bdec_t", "missing", "HPS_RPT_BDEC_MISSING", None),
        ("rpt_bdec_result_t", "metric", "HPS_RPT_BDEC_METRIC_MASK", "HPS_RPT_BDEC_METRIC_SHIFT"),
        ("rpt_bdec_result_t", "cycles", "HPS_RPT_BDEC_CYCLES_MASK", "HPS_RPT_BDEC_CYCLES_SHIFT"),
        ("rpt_bdec_result_t", "payload", "HPS_RPT_BDEC_PAYLOAD_MASK", "HPS_RPT_BDEC_PAYLOAD_SHIFT"),
        ("rpt_header_t", "kind", "HPS_RPT_KIND_MASK", "HPS_RPT_KIND_SHIFT"),
    ]
    structs = {}
    for struct, field, mask_name, shift_name in report_fields:
        if struct not in structs:
            structs[struct] = read_struct(PACKAGE, struct, package)
            c.check(f"{struct} found in the package", structs[struct] is not None)
            if structs[struct] is not None:
                size = sum(width for _, width in structs[struct].values())
                c.equal(f"{struct} fills one report beat", size, c.p("RptW"))
        if structs[struct] is None or field not in structs[struct]:
            c.check(f"{struct}.{field} found in the package", False)
            continue
        low, width = structs[struct][field]
        mask = c.h(mask_name)
        c.equal(f"{mask_name}", mask, ((1 << width) - 1) << low)
        if shift_name is not None:
            c.equal(f"{shift_name}", c.h(shift_name), low)

    # Single-bit fields
    for name in ["HPS_STATUS_COMMIT_ARMED", "HPS_STATUS_SLOT_LOADED", "HPS_STATUS_SLOT_LOAD_ARMED",
                 "HPS_SLOT_LOAD_ARM", "HPS_COMMIT_ARMED", "HPS_UE_CTRL_VALID",
                 "HPS_GEN_W7_NOISE_OFF", "HPS_GEN_W7_LOOPBACK", "HPS_GEN_W7_SYM_OUT"]:
        c.check(f"{name} is one bit", bit_count(c.h(name)) == 1)
    # KIND codes: PDCCH 0, PBCH 1, UCI 2, at DescKindLsb of both descriptors
    for word in ["HPS_GEN_W7", "HPS_SRCH_W0"]:
        c.equal(f"{word}_KIND_SHIFT", c.h(f"{word}_KIND_SHIFT"), c.p("DescKindLsb"))
        c.equal(f"{word}_KIND_MASK", c.h(f"{word}_KIND_MASK"),
                ((1 << c.p("KindW")) - 1) << c.p("DescKindLsb"))
        c.equal(f"{word}_KIND_UCI", c.h(f"{word}_KIND_UCI"), c.h("HPS_KIND_UCI") << c.p("DescKindLsb"))
        c.equal(f"{word}_KIND_PBCH", c.h(f"{word}_KIND_PBCH"),
                c.h("HPS_KIND_PBCH") << c.p("DescKindLsb"))
    kinds = enum_values(PACKAGE, "kind_e")
    for name, member in [("PDCCH", "KindPdcch"), ("PBCH", "KindPbch"), ("UCI", "KindUci")]:
        c.equal(f"HPS_KIND_{name}", c.h(f"HPS_KIND_{name}"), kinds.get(member))
    lmax = enum_values(PACKAGE, "lmax_e")
    for name in ["4", "8", "64"]:
        c.equal(f"HPS_LMAX_{name}", c.h(f"HPS_LMAX_{name}"), lmax.get(f"Lmax{name}"))
    c.equal("HPS_RPT_KIND_UCI", c.h("HPS_RPT_KIND_UCI"), c.h("HPS_KIND_UCI") << c.h("HPS_RPT_KIND_SHIFT"))
    c.equal("HPS_RPT_KIND_PBCH", c.h("HPS_RPT_KIND_PBCH"),
            c.h("HPS_KIND_PBCH") << c.h("HPS_RPT_KIND_SHIFT"))

    # Fields of one register never overlap
    registers = {
        "STATUS": ["HPS_STATUS_GEN_COUNT_MASK", "HPS_STATUS_SRCH_COUNT_MASK",
                   "HPS_STATUS_COMMIT_ARMED", "HPS_STATUS_SLOT_LOADED",
                   "HPS_STATUS_SLOT_LOAD_ARMED"],
        "SLOT_LOAD": ["HPS_SLOT_LOAD_VALUE_MASK", "HPS_SLOT_LOAD_ARM"],
        "COMMIT": ["HPS_COMMIT_TARGET_MASK", "HPS_COMMIT_ARMED"],
        "SEQUENCE": ["HPS_SEQUENCE_GEN_MASK", "HPS_SEQUENCE_SRCH_MASK"],
        "UE_CTRL": ["HPS_UE_CTRL_VALID", "HPS_UE_CTRL_RNTI_VALID_MASK", "HPS_UE_CTRL_N_ID_MASK"],
        "UE_RNTI": ["HPS_UE_RNTI_LO_MASK", "HPS_UE_RNTI_HI_MASK"],
        "UE_SIZES": ["HPS_UE_SIZE0_MASK", "HPS_UE_SIZE1_MASK"],
        "GEN word 5": ["HPS_GEN_W5_SLOT_MASK", "HPS_GEN_W5_A_MASK"],
        "GEN word 6": ["HPS_GEN_W6_RNTI_MASK", "HPS_GEN_W6_UE_MASK", "HPS_GEN_W6_AL_MASK",
                       "HPS_GEN_W6_CCE_MASK"],
        "GEN word 7": ["HPS_GEN_W7_SNR_MASK", "HPS_GEN_W7_NOISE_OFF", "HPS_GEN_W7_LOOPBACK",
                       "HPS_GEN_W7_SYM_OUT", "HPS_GEN_W7_KIND_MASK"],
        "SRCH word 0": ["HPS_SRCH_W0_SLOT_MASK", "HPS_SRCH_W0_UE_MASK", "HPS_SRCH_W0_KIND_MASK"],
        "PBCH GEN word 5": ["HPS_BGEN_W5_SLOT_MASK", "HPS_BGEN_W5_SFN4_MASK", "HPS_BGEN_W5_HRF",
                            "HPS_BGEN_W5_SSB_MASK", "HPS_BGEN_W5_KSSB", "HPS_BGEN_W5_LMAX_MASK"],
        "PBCH GEN word 6": ["HPS_BGEN_W6_CELL_MASK", "HPS_BGEN_W6_LLR_WORD_MASK"],
        "PBCH decode word 1": ["HPS_BDEC_W1_CELL_MASK", "HPS_BDEC_W1_LMAX_MASK", "HPS_BDEC_W1_MASK_MASK"],
        "UE_UCI": ["HPS_UE_UCI_RNTI_MASK", "HPS_UE_UCI_NID_MASK"],
        "UCI GEN word 5": ["HPS_UGEN_W5_SLOT_MASK", "HPS_UGEN_W5_A_MASK"],
        "UCI GEN word 6": ["HPS_UGEN_W6_E_MASK", "HPS_UGEN_W6_UE_MASK", "HPS_UGEN_W6_LLR_WORD_MASK"],
        "UCI decode word 1": ["HPS_UDEC_W1_A_MASK", "HPS_UDEC_W1_E_MASK"],
    }
    for register, names in registers.items():
        seen = 0
        overlap = False
        for name in names:
            mask = c.h(name)
            overlap |= (seen & mask) != 0
            seen |= mask
        c.check(f"{register} fields do not overlap", not overlap)

    # Descriptor geometry
    payload_words = c.h("HPS_GEN_PAYLOAD_WORDS")
    c.check("payload words hold AMax bits and no more words than needed",
            (payload_words - 1) * 32 < c.p("AMax") <= payload_words * 32)
    c.check("generate control words follow the payload", payload_words + 3 == c.h("HPS_GEN_DESC_WORDS"))
    c.equal("HPS_SRCH_STARTS_PER_AL", c.h("HPS_SRCH_STARTS_PER_AL"), c.p("CandPerAl"))
    counts_end = c.h("HPS_SRCH_W1_COUNT_SHIFT")(c.p("AlNum") - 1) + bit_count(c.h("HPS_SRCH_W1_COUNT_MASK"))
    c.check("every AL count fits word 1", counts_end <= 32)
    last_word = c.h("HPS_SRCH_CCE_WORD")(c.p("AlNum") - 1, c.p("CandPerAl") - 1)
    c.equal("last CCE start word", last_word, c.p("SrchDescWords") - 1)
    c.equal("first CCE start word", c.h("HPS_SRCH_CCE_WORD")(0, 0), 2)
    shifts = {c.h("HPS_SRCH_CCE_SHIFT")(start) for start in range(c.p("CandPerAl"))}
    c.check("CCE starts fill distinct bytes", len(shifts) == 4 and
            max(shifts) + bit_count(c.h("HPS_SRCH_CCE_MASK")) <= 32)
    for al_code in range(c.p("AlNum")):
        words = {c.h("HPS_SRCH_CCE_WORD")(al_code, start) for start in range(c.p("CandPerAl"))}
        c.equal(f"CCE start words of AL code {al_code}", len(words), c.p("CandPerAl") // 4)

    # Every definition is checked
    for name in sorted(set(header) - c.used):
        c.check(f"{name} is not checked against the package", False)

    print(f"{c.passed} passed, {c.failed} failed")
    return 0 if c.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
