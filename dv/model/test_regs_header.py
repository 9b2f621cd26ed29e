"""The register header and the package's address constants against the register tables of
the interface specification."""

from __future__ import annotations

import os
import re
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import fm_model  # noqa: E402

# FM_SPEC_ROOT points the checks at a copy of the repository, to try them on planted faults
ROOT = Path(os.environ.get("FM_SPEC_ROOT", Path(__file__).resolve().parents[2]))


def sources(root: Path = ROOT) -> dict[str, str]:
    return {"doc": (root / "doc/interface.rst").read_text(encoding="utf-8"),
            "header": (root / "sw/fm_mlse_regs.h").read_text(encoding="utf-8"),
            "pkg": (root / "rtl/fm_pkg.sv").read_text(encoding="utf-8")}


# reStructuredText list tables
def list_tables(doc: str) -> list[tuple[str, str, list[list[str]]]]:
    """Every list table as (title, section heading above it, rows of cells)"""
    lines = doc.splitlines()
    tables, section = [], ""
    i = 0
    while i < len(lines):
        line = lines[i]
        if i + 1 < len(lines) and line.strip() and re.fullmatch(r"([-=~^])\1{2,}", lines[i + 1].strip()) \
                and len(lines[i + 1].strip()) >= len(line.strip()):
            section = line.strip()
        m = re.match(r"\.\. list-table::\s*(.*)$", line)
        if not m:
            i += 1
            continue
        title, rows = m.group(1).strip(), []
        i += 1
        while i < len(lines) and (not lines[i].strip() or lines[i].startswith("   ")):
            text = lines[i]
            if text.startswith("   * - "):
                rows.append([text[7:].strip()])
            elif text.startswith("     - "):
                rows[-1].append(text[7:].strip())
            elif text.startswith("       ") and rows:
                rows[-1][-1] += " " + text.strip()
            i += 1
        tables.append((title, section, rows))
    return tables


def table(doc: str, title: str = "", section: str = "", first: str = "") -> list[list[str]]:
    for t, s, rows in list_tables(doc):
        if (not title or t == title) and (not section or s == section) \
                and (not first or rows[0][0] == first):
            return rows[1:]
    raise AssertionError(f"no table {title or section!r} in the interface specification")


def split_fields(text: str) -> list[str]:
    """Split a fields cell at the commas outside parentheses"""
    parts, depth, word = [], 0, ""
    for ch in text:
        depth += (ch == "(") - (ch == ")")
        if ch == "," and depth == 0:
            parts.append(word.strip())
            word = ""
        else:
            word += ch
    parts.append(word.strip())
    return parts


def fields(text: str) -> dict[str, tuple[int, int]]:
    """Bit fields of a cell, {label: (high, low)}. Pieces that do not begin with a bit range
    are notes and are skipped."""
    out = {}
    for part in split_fields(text):
        m = re.match(r"(\d+)(?:\s*:\s*(\d+))?\s+(.+)$", part)
        if not m:
            continue
        high = int(m.group(1))
        low = int(m.group(2)) if m.group(2) else high
        label = re.split(r"\s+\(", m.group(3))[0].strip()
        out[label] = (high, low)
    return out


def mask(high: int, low: int) -> int:
    return ((1 << (high - low + 1)) - 1) << low


# C header
def header_macros(text: str) -> dict[str, tuple[list[str] | None, str]]:
    out = {}
    for m in re.finditer(r"^#define\s+(\w+)(\(([^)]*)\))?[ \t]+(.*)$", text, re.M):
        args = [a.strip() for a in m.group(3).split(",")] if m.group(2) else None
        out[m.group(1)] = (args, m.group(4).strip())
    return out


def c_eval(macros, name: str, *args: int) -> int:
    params, body = macros[name]
    if params is not None:
        assert len(params) == len(args), name
        for p, a in zip(params, args):
            body = re.sub(rf"\b{p}\b", f"({a})", body)
    body = re.sub(r"\(uint32_t\)", "", body)
    body = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]\b", r"\1", body)

    def call(m):
        inner = m.group(2)
        depth, cut = 0, None
        for idx, ch in enumerate(inner):
            depth += (ch == "(") - (ch == ")")
            if depth < 0:
                cut = idx
                break
        arg_text, rest = inner[:cut], inner[cut + 1:]
        values = [int(eval(a, {}, {})) for a in arg_text.split(",")]
        return f"({c_eval(macros, m.group(1), *values)}){rest}"

    while True:
        m = re.search(r"\b(FM_\w+)\((.*)$", body)
        if m and m.group(1) in macros and macros[m.group(1)][0] is not None:
            body = body[:m.start()] + call(m)
            continue
        m = re.search(r"\b(FM_\w+)\b", body)
        if m:
            body = body[:m.start()] + f"({c_eval(macros, m.group(1))})" + body[m.end():]
            continue
        break
    body = body.replace("/", "//")
    return int(eval(body, {}, {}))


def header_field(macros, name: str) -> tuple[int, int]:
    """(mask, shift) of a field or single-bit define of the header"""
    if name + "_MASK" in macros:
        return c_eval(macros, name + "_MASK"), c_eval(macros, name + "_SHIFT")
    value = c_eval(macros, name)
    assert value and value & (value - 1) == 0, f"{name} is not one bit"
    return value, value.bit_length() - 1


# Doc field labels against header names, per register
FIELD_NAMES = {
    "BUILD0": {"states": "FM_BUILD0_STATES", "contexts": "FM_BUILD0_CONTEXTS", "lanes": "FM_BUILD0_LANES"},
    "BUILD1": {"taps": "FM_BUILD1_TAPS", "filter taps": "FM_BUILD1_FF_TAPS", "M_max": "FM_BUILD1_M_MAX",
               "RLS": "FM_BUILD1_RLS", "timing epoch": "FM_BUILD1_TIMING",
               "two-antenna combining": "FM_BUILD1_TWO_ANTENNAS"},
    "GLB_ERR": {"commit refused": "FM_GLB_COMMIT_REFUSED",
                "beat dropped for a context that does not accept samples": "FM_GLB_BEAT_DROPPED",
                "burst error": "FM_GLB_BURST_ERROR", "abort": "FM_GLB_ABORT",
                "saturation": "FM_GLB_SATURATION", "frozen write refused": "FM_GLB_FROZEN_WRITE"},
    "CTRL": {"enable": "FM_CTRL_ENABLE", "reset": "FM_CTRL_RESET", "commit": "FM_CTRL_COMMIT"},
    "STATUS": {"frozen": "FM_STATUS_FROZEN", "active configuration present": "FM_STATUS_ACTIVE",
               "in burst": "FM_STATUS_IN_BURST", "check busy": "FM_STATUS_CHECK_BUSY",
               "reasons of the last refused commit or enable": "FM_STATUS_REASONS"},
    "ERR": {"commit or enable refused": "FM_ERR_REFUSED", "frozen write refused": "FM_ERR_FROZEN_WRITE",
            "short burst": "FM_ERR_SHORT", "odd count": "FM_ERR_ODD", "aborted": "FM_ERR_ABORTED",
            "saturation": "FM_ERR_SATURATION", "sample dropped": "FM_ERR_DROPPED"},
    "TRELLIS": {"log2 M": "FM_TRELLIS_M_LOG", "n": "FM_TRELLIS_N", "k": "FM_TRELLIS_K",
                "Z": "FM_TRELLIS_Z", "ν": "FM_TRELLIS_NU", "L": "FM_TRELLIS_L",
                "init_state": "FM_TRELLIS_INIT_STATE"},
    "EST": {"estimator": "FM_EST_KIND", "bm_shift": "FM_EST_BM_SHIFT", "blind": "FM_EST_BLIND",
            "from_saved": "FM_EST_FROM_SAVED", "two_antennas": "FM_EST_TWO_ANTENNAS",
            "forgetting factor": "FM_EST_FORGET"},
    "MU": {"μ": "FM_MU_MU", "front-filter μ": "FM_MU_FF_MU"},
    "PHASE": {"γ1": "FM_PHASE_G1", "γ2": "FM_PHASE_G2"},
    "FF": {"mode": "FM_FF_MODE", "taps N_f": "FM_FF_TAPS", "base": "FM_FF_BASE", "init": "FM_FF_INIT"},
    "BURST": {"pre_len": "FM_BURST_PRE_LEN", "tail_len": "FM_BURST_TAIL_LEN",
              "tb_depth": "FM_BURST_TB_DEPTH", "sova_win": "FM_BURST_SOVA_WIN"},
    "OUTPUT": {"lock_thr": "FM_OUTPUT_LOCK_THR", "llr_shift": "FM_OUTPUT_LLR_SHIFT"},
    "POOL": {"slot base": "FM_POOL_SLOT_BASE", "RLS base": "FM_POOL_RLS_BASE"},
    "INIT_PHASE": {"θ": "FM_ANGLE"},
    "INIT_FREQ": {"ω": "FM_ANGLE"},
    "TIMING": {"enable": "FM_TIMING_ENABLE"},
    "TIMING_GAIN": {"γ_t1": "FM_TIMING_GAIN_G1", "γ_t2 of the timing loop": "FM_TIMING_GAIN_G2"},
    "INIT_EPOCH": {"τ_0": "FM_EPOCH"},
    "INIT_DRIFT": {"δ_0": "FM_EPOCH"},
    "SAVED_FF": {"the saved state holds filter taps": "FM_SAVED_FF_VALID"},
    "SAVED_TIMING": {"the saved state holds an epoch and a drift": "FM_SAVED_TIMING_VALID"},
    "SAVED_ANTENNAS": {"the saved state was written by a two-antenna burst": "FM_SAVED_TWO_ANTENNAS"},
}

# Registers whose value is 24 bits in bits 23:0, given in words rather than as a field
LOW_24 = {"SAVED_FREQ": "FM_ANGLE", "SAVED_EPOCH": "FM_EPOCH", "SAVED_DRIFT": "FM_EPOCH"}

# Values of enumerated fields: doc register, field, {doc value name: header define}
ENUMS = [("EST", "estimator", {"fixed": "FM_EST_FIXED", "LMS": "FM_EST_LMS", "RLS": "FM_EST_RLS"}),
         ("FF", "mode", {"bypass": "FM_FF_BYPASS", "per survivor": "FM_FF_SURVIVOR",
                         "shared": "FM_FF_SHARED"})]

REASON_NAMES = {8: "FM_REASON_TRELLIS", 9: "FM_REASON_TAPS", 10: "FM_REASON_ESTIMATOR",
                11: "FM_REASON_FILTER", 12: "FM_REASON_BURST", 13: "FM_REASON_TABLE",
                14: "FM_REASON_POOL", 15: "FM_REASON_FEATURE", 16: "FM_REASON_TIMING",
                17: "FM_REASON_ANTENNAS"}

BEAT0_NAMES = {"lock": "FM_BEAT_LOCK", "short": "FM_BEAT_SHORT", "odd count": "FM_BEAT_ODD",
               "aborted": "FM_BEAT_ABORTED", "saturation seen in the burst": "FM_BEAT_SATURATED"}
FLAG_NAMES = {"FM_BEAT_LOCK": "FM_FLAGS_LOCK", "FM_BEAT_SHORT": "FM_FLAGS_SHORT",
              "FM_BEAT_ODD": "FM_FLAGS_ODD", "FM_BEAT_ABORTED": "FM_FLAGS_ABORTED",
              "FM_BEAT_SATURATED": "FM_FLAGS_SATURATED"}

# Header groups whose every define must be matched by the specification
FIELD_PREFIXES = ("FM_BUILD0_", "FM_BUILD1_", "FM_GLB_", "FM_CTRL_", "FM_STATUS_", "FM_REASON_",
                  "FM_ERR_", "FM_TRELLIS_", "FM_EST_", "FM_MU_", "FM_PHASE_", "FM_FF_", "FM_BURST_",
                  "FM_OUTPUT_", "FM_POOL_", "FM_ANGLE_", "FM_TIMING_", "FM_EPOCH_", "FM_SAVED_",
                  "FM_FLAGS_", "FM_BEAT_", "FM_TAP_")

ACCESS = {"RO", "RW", "W1C", "pending", "RW / W"}

# Address constants of fm_pkg whose name does not follow the register name
PKG_NAMES = {"RegIrqEn": "GLB_IRQ_EN", "CtxStats": "BURSTS", "CtxSaved": "SAVED_PHASE"}


def snake(name: str) -> str:
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def offsets(cell: str) -> list[int]:
    return [int(v, 16) for v in re.findall(r"0x[0-9A-Fa-f]+", cell)]


def header_offset(macros, name: str, context: bool, index: int = 0) -> tuple[str, int] | None:
    prefix = "FM_CTX_" if context else "FM_REG_"
    for candidate in (prefix + name, prefix + name[:-1] if name.endswith("S") else None):
        if candidate and candidate in macros:
            args = macros[candidate][0]
            return candidate, c_eval(macros, candidate, *([index] if args else []))
    return None


def problems(src: dict[str, str]) -> list[str]:
    """Every disagreement between the specification, the header and the package"""
    doc, macros, pkg = src["doc"], header_macros(src["header"]), src["pkg"]
    out: list[str] = []
    used: set[str] = set()

    def check_field(where, label, high, low, name):
        if name not in macros and name + "_MASK" not in macros:
            out.append(f"{where}: {label} has no header define {name}")
            return
        used.update({name, name + "_MASK", name + "_SHIFT"})
        field_mask, shift = header_field(macros, name)
        if (field_mask, shift) != (mask(high, low), low):
            out.append(f"{where}: {label} is bits {high}:{low} in the specification, but {name} "
                       f"gives mask {field_mask:#x} shift {shift}")

    # Register tables
    registers = {}
    for context, title in ((False, "Global registers"),
                           (True, "Context registers (offset inside the context block)")):
        for offset_cell, name, access, text in table(doc, title):
            registers[name] = (context, offsets(offset_cell), access, text)
            if access not in ACCESS:
                out.append(f"{name}: access {access!r} is not one of {sorted(ACCESS)}")
            found = header_offset(macros, name, context)
            if found is None:
                out.append(f"{name}: no header offset define")
                continue
            used.add(found[0])
            first = offsets(offset_cell)[0]
            if found[1] != first:
                out.append(f"{name}: offset {first:#x} in the specification, {found[0]} is {found[1]:#x}")
            if len(offsets(offset_cell)) == 2 and macros[found[0]][0]:
                last = offsets(offset_cell)[1]
                if c_eval(macros, found[0], (last - first) // 4) != last:
                    out.append(f"{name}: {found[0]} does not reach {last:#x} in 4-byte words")
            named = FIELD_NAMES.get(name, {})
            for label, (high, low) in fields(text).items():
                if label not in named:
                    if name in FIELD_NAMES:
                        out.append(f"{name}: field {label!r} ({high}:{low}) has no header define")
                    continue
                check_field(name, label, high, low, named[label])
            for label in named:
                if label not in fields(text):
                    out.append(f"{name}: the header field {named[label]} is not in the specification")
            if name in LOW_24:
                if "bits 23:0" not in text:
                    out.append(f"{name}: the specification does not place the value in bits 23:0")
                check_field(name, "value", 23, 0, LOW_24[name])
    for name in list(FIELD_NAMES) + list(LOW_24):
        if name not in registers:
            out.append(f"{name}: missing from the register tables of the specification")

    # Context block placement
    block = re.search(r"context c has a 1 KiB block\s+at ``(0x[0-9A-Fa-f]+) \+ c·(0x[0-9A-Fa-f]+)``", doc)
    if not block:
        out.append("the specification does not give the context block address")
    else:
        base, stride = int(block.group(1), 16), int(block.group(2), 16)
        used.update({"FM_CTX_BASE", "FM_CTX_STRIDE"})
        if (c_eval(macros, "FM_CTX_BASE"), c_eval(macros, "FM_CTX_STRIDE")) != (base, stride):
            out.append("FM_CTX_BASE or FM_CTX_STRIDE differs from the specification")
        if c_eval(macros, "FM_CTX_ADDR", 3, 0x2B8) != base + 3 * stride + 0x2B8:
            out.append("FM_CTX_ADDR does not place a context register as the specification does")

    # Enumerated values
    for reg, label, names in ENUMS:
        text = registers.get(reg, (0, 0, "", ""))[3]
        m = re.search(rf"{re.escape(label)} \(([^)]*)\)", text)
        if not m:
            out.append(f"{reg}: no values listed for {label}")
            continue
        values = dict((v.split(" ", 1)[1], int(v.split(" ", 1)[0])) for v in split_fields(m.group(1)))
        for doc_name, define in names.items():
            used.add(define)
            if values.get(doc_name) != c_eval(macros, define):
                out.append(f"{reg}: {doc_name} is {values.get(doc_name)} in the specification, "
                           f"{define} is {c_eval(macros, define)}")
    forget = re.search(r"forgetting factor w\s+- 16-bit unsigned, 16 fraction bits, (0x[0-9A-F]+) \.\. (0x[0-9A-F]+)",
                       doc)
    used.update({"FM_EST_FORGET_MIN", "FM_EST_FORGET_MAX"})
    if not forget or (int(forget.group(1), 16), int(forget.group(2), 16)) != (
            c_eval(macros, "FM_EST_FORGET_MIN"), c_eval(macros, "FM_EST_FORGET_MAX")):
        out.append("FM_EST_FORGET_MIN or FM_EST_FORGET_MAX differs from the forgetting factor range")

    epoch = re.search(r"timing epoch τ and drift δ\s+- 24-bit signed, (\d+) fraction bits", doc)
    used.add("FM_EPOCH_FRAC")
    if not epoch or int(epoch.group(1)) != c_eval(macros, "FM_EPOCH_FRAC"):
        out.append("FM_EPOCH_FRAC differs from the fraction bits of τ and δ")

    # Build check reasons
    for bit_cell, _ in table(doc, "Build check reasons (STATUS 17:8)"):
        bit = int(bit_cell)
        name = REASON_NAMES.get(bit)
        if name is None or name not in macros:
            out.append(f"reason {bit}: no header define")
            continue
        used.add(name)
        if c_eval(macros, name) != 1 << bit:
            out.append(f"reason {bit}: {name} is {c_eval(macros, name):#x}")
    doc_bits = {int(r[0]) for r in table(doc, "Build check reasons (STATUS 17:8)")}
    if doc_bits != set(REASON_NAMES):
        out.append(f"the reason table lists bits {sorted(doc_bits)}")

    # Stream beats
    data = table(doc, section="Data beats", first="bits")
    for bits, label in data:
        high, low = (int(v) for v in (bits.split(":") + [bits])[:2])
        if label.startswith("symbol label"):
            check_field("data beat", label, high, low, "FM_BEAT_LABEL")
        elif label.startswith("LLR of label bit"):
            bit = int(label.split()[-1])
            used.update({"FM_BEAT_LLR_SHIFT", "FM_BEAT_LLR_MASK"})
            if (c_eval(macros, "FM_BEAT_LLR_SHIFT", bit), c_eval(macros, "FM_BEAT_LLR_MASK", bit)) \
                    != (low, mask(high, low)):
                out.append(f"data beat: LLR of bit {bit} is {high}:{low} in the specification")
    status_rows = table(doc, section="Status beats", first="beat")
    beat0 = dict((r[0], r[1]) for r in status_rows)["0"]
    m = re.match(r"bits (\d+):(\d+) final best metric", beat0)
    if m:
        check_field("status beat 0", "metric", int(m.group(1)), int(m.group(2)), "FM_BEAT_METRIC")
    else:
        out.append("status beat 0: no metric field")
    for bit, label in re.findall(r"bit (\d+) ([a-z ]+?)(?=,|$)", beat0):
        name = BEAT0_NAMES.get(label.strip())
        if name is None:
            out.append(f"status beat 0: bit {bit} {label!r} has no header define")
            continue
        check_field("status beat 0", label, int(bit), int(bit), name)
        flag = FLAG_NAMES[name]
        used.add(flag)
        if c_eval(macros, flag) != c_eval(macros, name) >> 24:
            out.append(f"LAST_FLAGS: {flag} is not bit {int(bit) - 24} (bits 31:24 of status beat 0)")
    last_flags = registers.get("LAST_FLAGS", (0, 0, "", ""))[3]
    if "bits 31:24 of the last status beat 0" not in last_flags:
        out.append("LAST_FLAGS no longer holds bits 31:24 of status beat 0")

    # Status record length
    m = re.search(r"sends (\d+) \+ T status beats, where T is the\s+build's tap count \((\d+) large, (\d+) small\)",
                  doc)
    ff = re.search(r"sends F more, where\s+F is the build's filter length \((\d+) large, (\d+) small\)", doc)
    timing = re.search(r"timing epoch\s+sends (\d+) more", doc)
    if not (m and ff and timing):
        out.append("the status record length is not stated as the checks expect")
    else:
        head, taps_large, taps_small = (int(v) for v in m.groups())
        ff_large, ff_small = (int(v) for v in ff.groups())
        used.update({"FM_STATUS_BEATS", "FM_STATUS_BEATS_FF", "FM_STATUS_BEATS_TIMING", "FM_TIMING_BEATS",
                     "FM_BEAT_EPOCH_INDEX", "FM_LARGE_TAPS", "FM_SMALL_TAPS", "FM_LARGE_FF_TAPS",
                     "FM_SMALL_FF_TAPS"})
        if (c_eval(macros, "FM_LARGE_TAPS"), c_eval(macros, "FM_SMALL_TAPS")) != (taps_large, taps_small):
            out.append("FM_LARGE_TAPS or FM_SMALL_TAPS differs from T of Status beats")
        if (c_eval(macros, "FM_LARGE_FF_TAPS"), c_eval(macros, "FM_SMALL_FF_TAPS")) != (ff_large, ff_small):
            out.append("FM_LARGE_FF_TAPS or FM_SMALL_FF_TAPS differs from F of Status beats")
        for t, f in ((taps_large, ff_large), (taps_small, ff_small)):
            if c_eval(macros, "FM_STATUS_BEATS", t) != head + t \
                    or c_eval(macros, "FM_STATUS_BEATS_FF", t, f) != head + t + f \
                    or c_eval(macros, "FM_STATUS_BEATS_TIMING", t) != head + t + int(timing.group(1)) \
                    or c_eval(macros, "FM_BEAT_EPOCH_INDEX", t) != head + t:
                out.append(f"the status beat count macros differ from Status beats for T = {t}")

    # Builds table
    builds = {r[0]: r[1:] for r in table(doc, section="Builds", first="parameter")}
    for row, large, small in (("contexts", "FM_LARGE_CONTEXTS", "FM_SMALL_CONTEXTS"),
                              ("code table entries (C·U)", "FM_LARGE_TABLE_ENTRIES", "FM_SMALL_TABLE_ENTRIES")):
        used.update({large, small})
        if [int(v) for v in builds.get(row, ["-1", "-1"])] != [c_eval(macros, large), c_eval(macros, small)]:
            out.append(f"{large} or {small} differs from the Builds table")
    for row, large, small in (("channel taps (L + 1)", "FM_LARGE_TAPS", "FM_SMALL_TAPS"),
                              ("T/2 front-filter taps", "FM_LARGE_FF_TAPS", "FM_SMALL_FF_TAPS")):
        cells = builds.get(row, ["", ""])
        if [int(re.sub(r"\D", "", v) or -1) for v in cells] != [c_eval(macros, large), c_eval(macros, small)]:
            out.append(f"{large} or {small} differs from the Builds table")
    pools = re.search(r"The pool has (\d+) rows in the large build and\s+(\d+) in the small build", doc)
    rls_pool = re.search(r"RLS pool, which has (\d+) rows in the large build", doc)
    used.update({"FM_LARGE_POOL_ROWS", "FM_SMALL_POOL_ROWS", "FM_LARGE_RLS_POOL_ROWS", "FM_ID_VALUE"})
    if not pools or (int(pools.group(1)), int(pools.group(2))) != (
            c_eval(macros, "FM_LARGE_POOL_ROWS"), c_eval(macros, "FM_SMALL_POOL_ROWS")):
        out.append("FM_LARGE_POOL_ROWS or FM_SMALL_POOL_ROWS differs from the slot pool")
    if not rls_pool or int(rls_pool.group(1)) != c_eval(macros, "FM_LARGE_RLS_POOL_ROWS"):
        out.append("FM_LARGE_RLS_POOL_ROWS differs from the RLS pool")
    if registers.get("ID", (0, 0, "", ""))[3] != f"{c_eval(macros, 'FM_ID_VALUE'):#010X}".replace("0X", "0x"):
        out.append("FM_ID_VALUE differs from the ID register")
    antennas = builds.get("receive antennas per context", [])
    if antennas != ["1 or 2", "1 or 2"]:
        out.append("the Builds table does not give 1 or 2 antennas in both builds")

    # Tap words of INIT_TAPS, FF_INIT_TAPS, their saved copies and the status beats
    for name in ("INIT_TAPS", "FF_INIT_TAPS"):
        m = re.search(r"re (\d+):(\d+), im (\d+):(\d+)", registers.get(name, (0, 0, "", ""))[3])
        if not m:
            out.append(f"{name}: no re and im fields")
            continue
        check_field(name, "re", int(m.group(1)), int(m.group(2)), "FM_TAP_RE")
        check_field(name, "im", int(m.group(3)), int(m.group(4)), "FM_TAP_IM")
    for name, source in (("SAVED_TAPS", "INIT_TAPS"), ("SAVED_FF_TAPS", "FF_INIT_TAPS")):
        if f"as {source}" not in registers.get(name, (0, 0, "", ""))[3]:
            out.append(f"{name} no longer has the layout of {source}")
    tap_beat = dict((r[0], r[1]) for r in status_rows).get("3 + i", "")
    if "re in bits 15:0, im in bits 31:16" not in tap_beat:
        out.append("the tap beats no longer have the layout of FM_TAP_RE and FM_TAP_IM")

    # KNOWN and SUBSET packing
    used.update({"FM_KNOWN_WORDS", "FM_KNOWN_TAIL_FIRST", "FM_LABELS_PER_WORD", "FM_LABEL_SHIFT",
                 "FM_LABEL_MASK"})
    known = registers.get("KNOWN", (0, [0, 0], "", ""))
    if (known[1][1] - known[1][0]) // 4 + 1 != c_eval(macros, "FM_KNOWN_WORDS"):
        out.append("FM_KNOWN_WORDS differs from the KNOWN window")
    if "64 .. 79 are tail labels" not in known[3] or c_eval(macros, "FM_KNOWN_TAIL_FIRST") != 64:
        out.append("FM_KNOWN_TAIL_FIRST differs from KNOWN")
    if "eight 4-bit labels per word, entry j in bits 4(j mod 8)+3 : 4(j mod 8)" not in known[3] \
            or c_eval(macros, "FM_LABELS_PER_WORD") != 8 or c_eval(macros, "FM_LABEL_MASK") != 0xF \
            or any(c_eval(macros, "FM_LABEL_SHIFT", j) != 4 * (j % 8) for j in range(80)):
        out.append("the label packing of the header differs from KNOWN")

    # Every field define of the header is matched
    for name in macros:
        if name.startswith(FIELD_PREFIXES) and name not in used:
            out.append(f"{name}: a header define that the specification does not give")

    # fm_pkg address constants
    pkg_regs = dict(re.findall(r"localparam logic \[19:0\] (Reg\w+|CtxBase) = 20'h([0-9A-Fa-f_]+);", pkg))
    pkg_ctx = dict(re.findall(r"localparam logic \[9:0\] (Ctx\w+) = 10'h([0-9A-Fa-f_]+);", pkg))
    shift = re.search(r"localparam int unsigned CtxShift = (\d+);", pkg)
    if not pkg_regs or not pkg_ctx or not shift:
        out.append("fm_pkg: no register address constants found")
    else:
        if block and (int(pkg_regs.get("CtxBase", "0").replace("_", ""), 16), 1 << int(shift.group(1))) \
                != (base, stride):
            out.append("fm_pkg: CtxBase or CtxShift differs from the context block of the specification")
        for const, value in list(pkg_regs.items()) + list(pkg_ctx.items()):
            if const == "CtxBase":
                continue
            name = PKG_NAMES.get(const, snake(re.sub(r"^(Reg|Ctx)", "", const)))
            value = int(value.replace("_", ""), 16)
            if name not in registers:
                out.append(f"fm_pkg: {const} names no register of the specification ({name})")
            elif registers[name][1][0] != value or registers[name][0] != const.startswith("Ctx"):
                out.append(f"fm_pkg: {const} is {value:#x}, the specification gives {name} at "
                           f"{registers[name][1][0]:#x}")
        if "SAVED_ANTENNAS" in registers and "CtxSavedAntennas" not in pkg_ctx:
            out.append("fm_pkg: no CtxSavedAntennas")
        width = re.search(r"``s_axis_tdata``\s*\n\s*- in\s*\n\s*- (\d+)", doc)
        in_beat = re.search(r"localparam int unsigned Antennas = (\d+);", pkg)
        sample_w = re.search(r"localparam int unsigned SampleW = (\d+);", pkg)
        if not (width and in_beat and sample_w) \
                or int(width.group(1)) != int(in_beat.group(1)) * 2 * int(sample_w.group(1)):
            out.append("fm_pkg: Antennas·2·SampleW differs from the width of s_axis_tdata")
    return out


def test_specification_header_and_package_agree():
    found = problems(sources())
    assert not found, "\n".join(found)


def test_pending_registers_match_the_model_masks():
    """Pending registers and the union of their documented fields against the model's masks"""
    doc = sources()["doc"]
    rows = table(doc, "Context registers (offset inside the context block)")
    for offset_cell, name, access, text in rows:
        first = offsets(offset_cell)[0]
        if access != "pending":
            assert first not in fm_model.PENDING_MASKS, name
            continue
        assert first in fm_model.PENDING_MASKS, name
        if name in FIELD_NAMES or name in ("INIT_PHASE", "INIT_FREQ", "INIT_EPOCH", "INIT_DRIFT"):
            union = 0
            for high, low in fields(text).values():
                union |= mask(high, low)
            assert union == fm_model.PENDING_MASKS[first], f"{name}: {union:#x}"


def test_every_register_but_the_identification_resets_to_zero():
    doc = sources()["doc"]
    assert "Every register but ID, BUILD0 and BUILD1 resets to 0." in doc
    for build in ("large", "small"):
        model = fm_model.FmModel(build)
        assert model.read(0x000)[0] == fm_model.ID_VALUE
        assert model.read(0x008)[0] >> 26 & 1
        for context, title in ((False, "Global registers"),
                               (True, "Context registers (offset inside the context block)")):
            for offset_cell, name, _, _ in table(doc, title):
                if name in ("ID", "BUILD0", "BUILD1"):
                    continue
                first, last = (offsets(offset_cell) * 2)[:2]
                for offset in range(first, last + 4, 4):
                    addr = offset + (fm_model.CTX_BASE + 0x400 if context else 0)
                    assert model.read(addr) == (0, fm_model.OKAY), (build, name, hex(offset))


# Planted faults, each of which the checks must report
PLANTED = [
    ("header", "#define FM_EST_TWO_ANTENNAS_SHIFT 10u", "#define FM_EST_TWO_ANTENNAS_SHIFT 11u"),
    ("header", "#define FM_EST_TWO_ANTENNAS_MASK 0x00000400u", "#define FM_EST_TWO_ANTENNAS_MASK 0x00000C00u"),
    ("header", "#define FM_BUILD1_TWO_ANTENNAS_MASK 0x04000000u", "#define FM_BUILD1_TWO_ANTENNAS_MASK 0x08000000u"),
    ("header", "#define FM_CTX_SAVED_ANTENNAS 0x2B8u", "#define FM_CTX_SAVED_ANTENNAS 0x2BCu"),
    ("header", "#define FM_SAVED_TWO_ANTENNAS (1u << 0)", "#define FM_SAVED_TWO_ANTENNAS (1u << 1)"),
    ("header", "#define FM_REASON_ANTENNAS (1u << 17)", "#define FM_REASON_ANTENNAS (1u << 18)"),
    ("header", "#define FM_CTX_SAVED_TAP(i) (0x288u + 4u * (i))", "#define FM_CTX_SAVED_TAP(i) (0x28Cu + 4u * (i))"),
    ("header", "#define FM_SMALL_FF_TAPS 8u", "#define FM_SMALL_FF_TAPS 4u"),
    ("header", "#define FM_STATUS_BEATS(taps) (3u + (taps))", "#define FM_STATUS_BEATS(taps) (4u + (taps))"),
    ("header", "#define FM_REASON_ANTENNAS (1u << 17)\n", ""),
    ("header", "#define FM_EST_FORGET_MAX 0xFFC0u\n",
     "#define FM_EST_FORGET_MAX 0xFFC0u\n#define FM_EST_ANTENNA_LIMIT_SHIFT 12u\n"),
    ("doc", "10 two_antennas (0 one antenna, 1 two)", "11 two_antennas (0 one antenna, 1 two)"),
    ("doc", "25 timing epoch, 26 two-antenna\n       combining", "25 timing epoch, 27 two-antenna\n       combining"),
    ("doc", "   * - 0x2B8\n     - SAVED_ANTENNAS", "   * - 0x2BC\n     - SAVED_ANTENNAS"),
    ("doc", "   * - 17\n     - two antennas", "   * - 18\n     - two antennas"),
    ("doc", "sends 3 + T status beats", "sends 4 + T status beats"),
    ("doc", "     - 0 the saved state was written by a two-antenna burst",
     "     - 1 the saved state was written by a two-antenna burst"),
    ("pkg", "CtxSavedAntennas = 10'h2B8", "CtxSavedAntennas = 10'h2BC"),
    ("pkg", "RegBuild1 = 20'h0_0008", "RegBuild1 = 20'h0_000C"),
    ("pkg", "localparam int unsigned Antennas = 2;", "localparam int unsigned Antennas = 1;"),
    ("header", "#define FM_EPOCH_FRAC 22u", "#define FM_EPOCH_FRAC 21u"),
    ("header", "#define FM_TAP_IM_SHIFT 16u", "#define FM_TAP_IM_SHIFT 15u"),
]


@pytest.mark.parametrize("where,old,new", PLANTED)
def test_planted_mismatch_is_reported(where, old, new):
    src = sources()
    assert src[where].count(old) == 1, f"the planted text {old!r} is not in {where} exactly once"
    src[where] = src[where].replace(old, new)
    assert problems(src), f"{where}: {old!r} -> {new!r} went unnoticed"
